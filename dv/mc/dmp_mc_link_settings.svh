// =============================================================================
// dmp_mc_link_settings.svh : link registers in force
// =============================================================================

class dmp_mc_link_settings;
  int frame_max;
  int flush;
  int link_window;
  int replay_timeout;
  int replay_limit;
  int restart_quiet;

  // largest values in force since the last reset, for bounds under writes
  int frame_max_bound;
  int window_bound;

  function new();
    reset();
  endfunction

  function void reset();
    frame_max       = LINK_FRAME_MAX_RESET;
    flush           = LINK_FLUSH_RESET;
    link_window     = LINK_WINDOW_RESET;
    replay_timeout  = LINK_TIMEOUT_RESET;
    replay_limit    = LINK_LIMIT_RESET;
    restart_quiet   = LINK_QUIET_RESET;
    frame_max_bound = frame_max;
    window_bound    = link_window;
  endfunction

  // Refused values, as the register map lists them
  static function bit refused(int unsigned addr, int unsigned data);
    case (addr)
      LINK_ADDR_FRAME_MAX: return data[4:0] < 1 || data[4:0] > LINK_PAYLOAD_MAX;
      LINK_ADDR_FLUSH:     return data[7:0] == 0;
      LINK_ADDR_WINDOW:    return data[5:0] == 0;
      LINK_ADDR_TIMEOUT:   return data[15:0] == 0;
      LINK_ADDR_LIMIT:     return data[7:0] == 0;
      LINK_ADDR_QUIET:     return data[15:0] == 0;
      default:             return 1'b0;
    endcase
  endfunction

  // a write answered without o_pslverr, in force from the next cycle
  function void written(int unsigned addr, int unsigned data);
    case (addr)
      LINK_ADDR_FRAME_MAX: frame_max = int'(data[4:0]);
      LINK_ADDR_FLUSH:     flush = int'(data[7:0]);
      LINK_ADDR_WINDOW:    link_window = int'(data[5:0]);
      LINK_ADDR_TIMEOUT:   replay_timeout = int'(data[15:0]);
      LINK_ADDR_LIMIT:     replay_limit = int'(data[7:0]);
      LINK_ADDR_QUIET:     restart_quiet = int'(data[15:0]);
      default: ;
    endcase
    if (frame_max > frame_max_bound) frame_max_bound = frame_max;
    if (link_window > window_bound) window_bound = link_window;
  endfunction
endclass
