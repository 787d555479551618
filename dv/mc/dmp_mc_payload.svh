// =============================================================================
// dmp_mc_payload.svh : payload events by their counts, and the uplink monitor
// =============================================================================

// -----------------------------------------------------------------------------
// Event as parsed from the payload stream
// -----------------------------------------------------------------------------
class dmp_mc_payload_event;
  bit [31:0] words[$];
  int        block_start[$];
  longint    tag;
  longint    records;

  // words of block b, chip header first
  function void block(int b, ref bit [31:0] out[$]);
    int last;
    out  = {};
    last = b + 1 < block_start.size() ? block_start[b+1] : words.size();
    for (int i = block_start[b]; i < last; i++) out.push_back(words[i]);
  endfunction
endclass

class dmp_mc_payload_parser;
  typedef enum {
    WANT_EVENT,
    WANT_BLOCK,
    WANT_CROSSING,
    WANT_RECORD
  } parse_state_e;

  parse_state_e        state = WANT_EVENT;
  dmp_mc_payload_event current;
  int                  blocks_left;
  int                  crossings_left;
  int                  records_left;

  // words of an event cut short, dropped at a restart
  function int clear();
    int words;
    words = current == null ? 0 : current.words.size();
    current = null;
    state   = WANT_EVENT;
    return words;
  endfunction

  function bit idle();
    return state == WANT_EVENT;
  endfunction

  // returns the event that this word completes
  function dmp_mc_payload_event feed(bit [31:0] word, longint tag);
    dmp_mc_payload_event done;
    done = null;
    case (state)
      WANT_EVENT: begin
        current     = new();
        blocks_left = int'(word[3:0]);
        current.words.push_back(word);
        if (blocks_left == 0) done = current;
        else state = WANT_BLOCK;
      end
      WANT_BLOCK: begin
        current.block_start.push_back(current.words.size());
        current.words.push_back(word);
        crossings_left = int'(word[3:1]);
        if (crossings_left == 0) done = block_done();
        else state = WANT_CROSSING;
      end
      WANT_CROSSING: begin
        current.words.push_back(word);
        records_left = int'(word[17:10]);
        if (records_left == 0) done = crossing_done();
        else state = WANT_RECORD;
      end
      default: begin
        current.words.push_back(word);
        current.records++;
        records_left--;
        if (records_left == 0) done = crossing_done();
      end
    endcase
    if (done != null) begin
      done.tag = tag;
      current  = null;
      state    = WANT_EVENT;
    end
    return done;
  endfunction

  function dmp_mc_payload_event crossing_done();
    crossings_left--;
    if (crossings_left > 0) begin
      state = WANT_CROSSING;
      return null;
    end
    return block_done();
  endfunction

  function dmp_mc_payload_event block_done();
    blocks_left--;
    if (blocks_left > 0) begin
      state = WANT_BLOCK;
      return null;
    end
    return current;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Uplink monitor
// -----------------------------------------------------------------------------
// Frames are written to the replay buffer before they are sent, so an event
// was built before the cycle in which the header of the frame holding its
// last word is first offered. The monitor reads new data frames in SEQ order
// and gives the model that bound.
class dmp_mc_uplink_monitor;
  dmp_mc_model          model;
  dmp_mc_payload_parser parser;
  bit [31:0]            words[$];
  bit                   in_frame;
  longint               offered = -1;
  int                   next_seq = 1;
  int                   events_seen;
  longint               new_frames;
  longint               other_frames;
  longint               payload_words;

  function new(dmp_mc_model model);
    this.model = model;
    parser     = new();
  endfunction

  function void sample(longint cycle, bit rst_n, logic valid, logic ready, logic [31:0] data, logic first,
                       logic last);
    if (!rst_n) begin
      words       = {};
      in_frame    = 1'b0;
      offered     = -1;
      next_seq    = 1;
      events_seen = 0;
      void'(parser.clear());
      return;
    end
    if (valid !== 1'b1) return;
    if (!in_frame && first === 1'b1 && offered < 0) offered = cycle;
    if (ready !== 1'b1) return;
    if (first === 1'b1) begin
      words    = {};
      in_frame = 1'b1;
    end
    if (!in_frame) return;
    words.push_back(data);
    if (last === 1'b1) begin
      frame_done();
      in_frame = 1'b0;
      offered  = -1;
    end
  endfunction

  function void frame_done();
    if (words.size() < 2 || words[0][27] || int'(words[0][7:0]) != next_seq) begin
      other_frames++;
      return;
    end
    new_frames++;
    next_seq = (next_seq + 1) % 256;
    for (int i = 1; i < words.size() - 1; i++) begin
      dmp_mc_payload_event done;
      payload_words++;
      done = parser.feed(words[i], offered);
      if (done != null) begin
        model.built_by(events_seen, done.tag);
        events_seen++;
      end
    end
  endfunction
endclass
