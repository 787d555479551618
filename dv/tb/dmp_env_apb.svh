// =============================================================================
// dmp_env_apb.svh : APB3 master bus-functional model
// =============================================================================

class dmp_apb_request;
  bit          write;
  int unsigned addr;
  int unsigned wdata;
  int unsigned rdata;
  bit          slverr;
  bit          done;
  longint      setup_cycle;
  longint      done_cycle;
  longint      not_before  = 0;
  bit          in_reset_ok;   // setup phase may lie in reset
endclass

class dmp_apb;
  typedef enum {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  localparam int ACCESS_LIMIT = 2000;

  dmp_env_cfg     cfg;
  dmp_rng         rng;
  int             access_limit = ACCESS_LIMIT;
  dmp_apb_request queue[$];
  dmp_apb_request current;
  apb_state_e     state = APB_IDLE;
  int             gap;
  longint         access_cycles;
  longint         writes;
  longint         reads;
  longint         refused;
  longint         waits_seen;
  int             errors;

  function new(dmp_env_cfg cfg, dmp_rng rng);
    this.cfg = cfg;
    this.rng = rng;
  endfunction

  function dmp_apb_request post(bit write, int unsigned addr, int unsigned wdata);
    dmp_apb_request request = new();
    request.write = write;
    request.addr  = addr;
    request.wdata = wdata;
    queue.push_back(request);
    return request;
  endfunction

  function bit busy();
    return state != APB_IDLE || queue.size() > 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive, for the cycle that begins
  // ---------------------------------------------------------------------------
  function void drive(virtual dmp_eoc_if vif, longint cycle, bit rst_n);
    case (state)
      APB_IDLE: begin
        vif.psel    = 1'b0;
        vif.penable = 1'b0;
        if (gap > 0) begin
          gap--;
        end else if (queue.size() > 0 && cycle >= queue[0].not_before &&
                     (rst_n || queue[0].in_reset_ok)) begin
          current             = queue.pop_front();
          current.setup_cycle = cycle;
          vif.psel            = 1'b1;
          vif.pwrite          = current.write;
          vif.paddr           = current.addr[19:0];
          vif.pwdata          = current.write ? current.wdata : 32'(rng.next());
          state               = APB_SETUP;
        end
      end
      APB_SETUP: begin
        vif.penable   = 1'b1;
        access_cycles = 0;
        state         = APB_ACCESS;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Sample, at the end of the cycle
  // ---------------------------------------------------------------------------
  // Returns 1 when the access completed in this cycle.
  function bit sample(virtual dmp_eoc_if vif, longint cycle, bit rst_n);
    if (state != APB_ACCESS) return 1'b0;
    access_cycles++;
    if (access_cycles == access_limit) begin
      errors++;
      $display("ERROR apb: no o_pready %0d cycles after the access to %05h", access_limit, current.addr);
    end
    if (!rst_n || vif.pready !== 1'b1) begin
      if (rst_n) waits_seen++;
      return 1'b0;
    end
    if (access_cycles == 1) begin
      errors++;
      $display("ERROR apb: access to %05h completed without a wait state", current.addr);
    end
    current.rdata      = vif.prdata;
    current.slverr     = (vif.pslverr === 1'b1);
    current.done_cycle = cycle;
    current.done       = 1'b1;
    if (current.write) writes++;
    else reads++;
    if (current.slverr) refused++;
    state = APB_IDLE;
    gap   = int'(rng.range(0, cfg.apb_gap_max));
    return 1'b1;
  endfunction
endclass
