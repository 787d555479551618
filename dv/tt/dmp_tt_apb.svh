// =============================================================================
// dmp_tt_apb.svh : APB3 master bus-functional model
// =============================================================================

class dmp_tt_apb_request;
  bit          write;
  int unsigned addr;
  int unsigned wdata;
  int unsigned rdata;
  bit          slverr;
  bit          done;
  longint      not_before;
  longint      setup_cycle = -1;
  longint      done_cycle  = -1;
  bit          in_reset_ok;
endclass

class dmp_tt_apb;
  typedef enum {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  localparam int ACCESS_LIMIT = 200;

  dmp_tt_rng         rng;
  dmp_tt_apb_request queue[$];
  dmp_tt_apb_request current;
  apb_state_e        state = APB_IDLE;
  int                access_cycles;
  longint            first_access_cycle = -1;
  longint            writes;
  longint            reads;
  longint            refused;
  longint            wait_cycles;
  longint            across_reset;
  int                errors;

  function new(dmp_tt_rng rng);
    this.rng = rng;
  endfunction

  function void fail(longint cycle, string msg);
    errors++;
    if (errors <= 20) $display("ERROR apb: cycle %0d: %s", cycle, msg);
  endfunction

  function dmp_tt_apb_request post(bit write, int unsigned addr, int unsigned wdata,
                                   longint not_before = 0);
    dmp_tt_apb_request request = new();
    request.write      = write;
    request.addr       = addr;
    request.wdata      = wdata;
    request.not_before = not_before;
    queue.push_back(request);
    return request;
  endfunction

  function bit busy();
    return state != APB_IDLE || queue.size() > 0;
  endfunction

  // Access cycle of the cycle now driven, 0 outside an access phase. The
  // first access cycle is the one after setup, counted out of reset.
  function int access_cycle_of(longint cycle);
    if (state != APB_ACCESS || first_access_cycle < 0) return 0;
    return int'(cycle - first_access_cycle) + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive, for the cycle that begins
  // ---------------------------------------------------------------------------
  function void drive(virtual dmp_tt_if vif, longint cycle, bit rst_n);
    case (state)
      APB_IDLE: begin
        vif.psel    = 1'b0;
        vif.penable = 1'b0;
        vif.pwrite  = rng.next() >= 64'h8000_0000_0000_0000;
        vif.paddr   = 20'(rng.next());
        vif.pwdata  = 32'(rng.next());
        if (queue.size() > 0 && cycle >= queue[0].not_before && (rst_n || queue[0].in_reset_ok)) begin
          current             = queue.pop_front();
          current.setup_cycle = cycle;
          vif.psel            = 1'b1;
          vif.pwrite          = current.write;
          vif.paddr           = current.addr[19:0];
          vif.pwdata          = current.write ? current.wdata : 32'(rng.next());
          access_cycles       = 0;
          state               = APB_SETUP;
        end
      end
      APB_SETUP: begin
        vif.penable        = 1'b1;
        state              = APB_ACCESS;
        first_access_cycle = rst_n ? cycle : -1;
      end
      default: if (first_access_cycle < 0 && rst_n) first_access_cycle = cycle;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Sample, at the end of the cycle
  // ---------------------------------------------------------------------------
  // Returns the request answered in this cycle. Access cycles count from the
  // first one out of reset, so a request may span a reset.
  function dmp_tt_apb_request sample(virtual dmp_tt_if vif, longint cycle, bit rst_n);
    dmp_tt_apb_request answered;

    if (!rst_n) begin
      if (vif.pready !== 1'b0 || vif.pslverr !== 1'b0) fail(cycle, "o_pready or o_pslverr high in reset");
      if (state != APB_IDLE) begin
        if (access_cycles > 0) across_reset++;
        access_cycles      = 0;
        first_access_cycle = -1;
      end
      return null;
    end
    if (vif.pslverr === 1'b1 && vif.pready !== 1'b1) fail(cycle, "o_pslverr without o_pready");
    if (state != APB_ACCESS) begin
      if (vif.pready !== 1'b0) fail(cycle, "o_pready outside an access phase");
      return null;
    end

    access_cycles++;
    if (vif.pready !== 1'b1) begin
      wait_cycles++;
      if (access_cycles == TT_APB_WAITS + 1)
        fail(cycle, $sformatf("no answer in the fourth access cycle to %05h", current.addr));
      if (access_cycles == ACCESS_LIMIT) begin
        fail(cycle, $sformatf("access to %05h not answered, abandoned", current.addr));
        state = APB_IDLE;
      end
      return null;
    end
    if (access_cycles != TT_APB_WAITS + 1)
      fail(cycle, $sformatf("access to %05h answered in access cycle %0d", current.addr, access_cycles));

    current.rdata      = vif.prdata;
    current.slverr     = (vif.pslverr === 1'b1);
    current.done_cycle = cycle;
    current.done       = 1'b1;
    if (current.write) writes++;
    else reads++;
    if (current.slverr) refused++;
    answered           = current;
    state              = APB_IDLE;
    first_access_cycle = -1;
    return answered;
  endfunction
endclass
