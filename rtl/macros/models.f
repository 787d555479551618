// =============================================================================
// models.f : simulation models of the ASAP7 SRAM macros
// =============================================================================
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x256.sv
