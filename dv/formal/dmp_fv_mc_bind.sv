// =============================================================================
// dmp_fv_mc_bind.sv : proved concentrator checks bound for simulation
// =============================================================================

`include "dv/formal/dmp_fv_mc_merge_bind.sv"
`include "dv/formal/dmp_fv_mc_rx_bind.sv"
`include "dv/formal/dmp_fv_mc_link_bind.sv"
