-- =============================================================================
-- uplink_pipeline.m : cycle model of the framer and send pipeline
-- =============================================================================
-- Scaled down: 3 slots of 2 rows of 2 words, LINK_WINDOW 1 or 2, SEQ range 6
-- and FRAME_MAX 1 or 2, so that a frame may fill a row and spill its CRC word
-- into the next. Left out: the RESTART phase (the model starts after the RESTART
-- acknowledgement; the message model covers it), the return word's decode
-- stage (a word acts in the cycle it is decoded), REPLAY_LIMIT, and ACK and
-- NAK outside the unacknowledged frames, which change nothing. ACK, NAK and
-- timeout may arrive in any cycle with any SEQ in range, whether or not the
-- frame was sent, so the slot rules are checked without trusting the DAQ end.

const
  SLOTS     : 3;
  ROWS      : 2;
  ROW_WORDS : 2;
  WINDOW    : 2;
  SEQ_RANGE : 6;
  FRAME_MAX : 2;

  -- cycles in a row in which the sender has work and room at the output but
  -- pushes no word
  STALL_MAX : 3;

type
  seq_t   : 0..SEQ_RANGE-1;
  tag_t   : 0..SEQ_RANGE;       -- SEQ of the frame a row holds, or GARBAGE
  row_t   : 0..ROWS-1;
  pos_t   : 0..ROW_WORDS-1;
  len_t   : 1..FRAME_MAX;
  count_t : 0..FRAME_MAX;
  words_t : 0..ROW_WORDS;
  index_t : 0..FRAME_MAX+1;
  stall_t : 0..STALL_MAX+1;

  framer_phase_t : enum { F_IDLE, F_OPEN, F_TRAILER, F_COMMIT };

  length_entry_t : record
    len : len_t;
    tag : tag_t;
  end;

  ret_t : enum { R_NONE, R_TIMEOUT, R_ACK, R_NAK };

const
  GARBAGE : SEQ_RANGE;

var
  -- Settings, fixed in a run
  cfg_window    : 1..WINDOW;
  cfg_frame_max : len_t;

  -- Replay buffer rows and the per-slot length registers (the header)
  ram    : array [0..SLOTS-1] of array [row_t] of tag_t;
  length : array [0..SLOTS-1] of length_entry_t;

  -- Framer
  f_phase     : framer_phase_t;
  f_count     : count_t;
  f_write     : boolean;
  f_write_row : row_t;

  -- Link pointers
  base : seq_t;
  hi   : seq_t;
  send : seq_t;
  top  : seq_t;

  -- Reader: rows of the frame being read
  rd_active : boolean;
  rd_seq    : seq_t;
  rd_row    : row_t;
  rd_len    : len_t;

  -- Read in flight, landing in this cycle
  ld_valid : boolean;
  ld_tag   : tag_t;
  ld_row   : row_t;
  ld_words : words_t;
  ld_last  : boolean;

  -- Row register
  r_count : words_t;
  r_pos   : pos_t;
  r_tag   : tag_t;
  r_row   : row_t;
  r_last  : boolean;

  -- Header waiting for the output
  h_pending : boolean;
  h_seq     : seq_t;
  h_len     : len_t;

  -- Output register and skid entry
  q_count : 0..2;

  -- Checks: frame on the output, stall counter
  o_seq   : seq_t;
  o_len   : len_t;
  o_index : index_t;
  stall   : stall_t;
  wrote   : boolean;

-- -----------------------------------------------------------------------------
-- Arithmetic
-- -----------------------------------------------------------------------------
function seq_add(a : seq_t; b : 0..SEQ_RANGE) : seq_t;
begin
  return (a + b) % SEQ_RANGE;
end;

function seq_diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_RANGE - b) % SEQ_RANGE;
end;

-- a is behind b by 1 to SEQ_RANGE / 2
function behind(a : seq_t; b : seq_t) : boolean;
begin
  return seq_diff(b, a) >= 1 & seq_diff(b, a) <= SEQ_RANGE / 2;
end;

function slot(s : seq_t) : 0..SLOTS-1;
begin
  return s % SLOTS;
end;

function rows_of(len : len_t) : 1..ROWS;
begin
  return (len + 1 + ROW_WORDS - 1) / ROW_WORDS;
end;

-- A row may be written when it holds nothing, or a frame that is released
-- and no longer read.
function row_dead(t : tag_t) : boolean;
begin
  if t = GARBAGE then
    return true;
  end;
  return behind(t, base) & !(rd_active & rd_seq = t);
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- offer: the merge offers a payload word. flush: FLUSH idle cycles have passed.
-- ready: the uplink takes a word. ret and k: return event and its SEQ offset
-- from base.
ruleset offer : boolean; flush : boolean; ready : boolean;
        ret : ret_t; k : 0..WINDOW do
rule "cycle"
  (flush -> (!offer & f_phase = F_OPEN)) &
  (ret = R_TIMEOUT -> (hi != base & k = 0)) &
  (ret = R_ACK -> k < seq_diff(hi, base)) &
  (ret = R_NAK -> k <= seq_diff(hi, base)) &
  (ret = R_NONE -> k = 0)
==>
var
  retire      : seq_t;
  in_use      : 0..SEQ_RANGE-1;
  free_cur    : boolean;
  free_next   : boolean;
  accept      : boolean;
  pop         : boolean;
  room        : boolean;
  push_h      : boolean;
  push_r      : boolean;
  push_b      : boolean;
  r_empty     : boolean;
  can_commit  : boolean;
  issue       : boolean;
  commit      : boolean;
  rows        : 1..ROWS;
  read_row    : row_t;
  read_tag    : tag_t;
  word_row    : row_t;
  word_pos    : pos_t;
  word_last   : boolean;
  word_tag    : tag_t;
  index       : 0..FRAME_MAX;
  send_c      : seq_t;
  hi_c        : seq_t;
  base_n      : seq_t;
  send_n      : seq_t;
  work        : boolean;
  nxt_phase   : framer_phase_t;
  nxt_count   : count_t;
  nxt_write   : boolean;
  nxt_row     : row_t;
begin
  -- Slot of the framer's frame, free once released and no longer read
  if rd_active & behind(rd_seq, base) then
    retire := rd_seq;
  else
    retire := base;
  end;
  in_use := seq_diff(top, retire);
  free_cur := in_use < SLOTS;
  free_next := in_use + 1 < SLOTS;

  -- Framer input
  switch f_phase
  case F_IDLE:    accept := offer & free_cur;
  case F_OPEN:    accept := offer;
  case F_TRAILER: accept := false;
  case F_COMMIT:  accept := offer & free_next;
  end;

  -- Output pushes: header, row register, or word 0 of the landing row
  pop := ready & q_count > 0;
  room := q_count <= 1;
  push_h := h_pending & room;
  push_r := !h_pending & r_count > 0 & room;
  push_b := !h_pending & r_count = 0 & ld_valid & room;

  if ld_valid then
    r_empty := push_b & ld_words = 1;
  else
    r_empty := r_count = 0 | (r_count = 1 & push_r);
  end;

  -- Reads share the port with the framer, whose writes go first
  can_commit := !rd_active & send != top &
                (send != hi | seq_diff(hi, base) < cfg_window);
  issue := !f_write & r_empty & (rd_active | can_commit);
  commit := issue & !rd_active;

  -- Stall check
  work := h_pending | r_count > 0 | ld_valid | rd_active | can_commit;
  if work & room & !(push_h | push_r | push_b) then
    stall := stall + 1;
    assert stall <= STALL_MAX "sender stalled with work and room at the output";
  else
    stall := 0;
  end;

  -- Inside a frame only a framer write can delay a row read
  assert !(o_index > 0 & room & !(push_h | push_r | push_b)) | wrote
    "bubble inside a frame without a framer write before it";
  wrote := f_write;

  -- Words pushed to the output, checked against the frame on the output
  if push_h then
    assert o_index = 0 "header pushed inside a frame";
    o_seq := h_seq;
    o_len := h_len;
    o_index := 1;
    h_pending := false;
    undefine h_seq;
    undefine h_len;
  elsif push_r | push_b then
    if push_r then
      word_tag := r_tag;
      word_row := r_row;
      word_pos := r_pos;
      word_last := r_last & r_count = 1;
    else
      word_tag := ld_tag;
      word_row := ld_row;
      word_pos := 0;
      word_last := ld_last & ld_words = 1;
    end;
    assert o_index > 0 "word pushed outside a frame";
    assert word_tag = o_seq "word of another frame sent";
    index := word_row * ROW_WORDS + word_pos;
    assert index = o_index - 1 "word sent out of place";
    assert word_last = (index = o_len) "last word flag wrong";
    if word_last then
      o_index := 0;
      undefine o_seq;
      undefine o_len;
    else
      o_index := o_index + 1;
    end;
  end;

  -- Row register
  if ld_valid then
    r_tag := ld_tag;
    r_row := ld_row;
    r_last := ld_last;
    if push_b then
      r_pos := 1 % ROW_WORDS;
      r_count := ld_words - 1;
    else
      r_pos := 0;
      r_count := ld_words;
    end;
  elsif push_r then
    r_count := r_count - 1;
    if r_count > 0 then
      r_pos := r_pos + 1;
    end;
  end;
  if r_count = 0 then
    undefine r_pos;
    undefine r_tag;
    undefine r_row;
    undefine r_last;
  end;

  -- Replay buffer read, landing in the next cycle
  send_c := send;
  hi_c := hi;
  if issue then
    if commit then
      assert length[slot(send)].tag = send "length of another frame read";
      rd_seq := send;
      rd_len := length[slot(send)].len;
      read_row := 0;
      h_pending := true;
      h_seq := send;
      h_len := rd_len;
      if send = hi then
        hi_c := seq_add(hi, 1);
      end;
      send_c := seq_add(send, 1);
    else
      read_row := rd_row;
    end;
    rows := rows_of(rd_len);
    read_tag := ram[slot(rd_seq)][read_row];
    ld_valid := true;
    ld_tag := read_tag;
    ld_row := read_row;
    ld_last := read_row = rows - 1;
    if ld_last then
      ld_words := rd_len % ROW_WORDS + 1;
    else
      ld_words := ROW_WORDS;
    end;
    if read_row + 1 < rows then
      rd_active := true;
      rd_row := read_row + 1;
    else
      rd_active := false;
      undefine rd_seq;
      undefine rd_row;
      undefine rd_len;
    end;
  else
    ld_valid := false;
    undefine ld_tag;
    undefine ld_row;
    undefine ld_words;
    undefine ld_last;
  end;

  q_count := q_count - (pop ? 1 : 0) + ((push_h | push_r | push_b) ? 1 : 0);

  -- Framer row write, whole rows; the first write of a frame takes the slot
  if f_write then
    if f_write_row = 0 then
      for r : row_t do
        assert row_dead(ram[slot(top)][r]) "slot written while unacknowledged or read";
        ram[slot(top)][r] := GARBAGE;
      end;
    else
      assert ram[slot(top)][f_write_row] = GARBAGE "row written twice";
    end;
    ram[slot(top)][f_write_row] := top;
  end;

  -- Framer state; a word or the CRC word at a row's last position fills it
  nxt_phase := f_phase;
  if f_phase = F_IDLE then
    nxt_count := 0;
  else
    nxt_count := f_count;
  end;
  nxt_write := false;
  nxt_row := 0;
  switch f_phase
  case F_IDLE:
    if accept then
      nxt_phase := (cfg_frame_max = 1) ? F_TRAILER : F_OPEN;
      nxt_count := 1;
      nxt_write := ROW_WORDS = 1;
      nxt_row := 0;
    end;
  case F_OPEN:
    if accept then
      nxt_count := f_count + 1;
      nxt_write := f_count % ROW_WORDS = ROW_WORDS - 1;
      nxt_row := f_count / ROW_WORDS;
      if nxt_count = cfg_frame_max then
        nxt_phase := F_TRAILER;
      end;
    elsif flush then
      nxt_phase := F_TRAILER;
    end;
  case F_TRAILER:
    nxt_phase := F_COMMIT;
    nxt_write := true;
    nxt_row := f_count / ROW_WORDS;
  case F_COMMIT:
    -- header written with the last row
    assert f_write "frame committed without its last row";
    assert row_dead(length[slot(top)].tag) | length[slot(top)].tag = top
      "header of an unacknowledged frame overwritten";
    length[slot(top)].len := f_count;
    length[slot(top)].tag := top;
    top := seq_add(top, 1);
    if accept then
      nxt_phase := (cfg_frame_max = 1) ? F_TRAILER : F_OPEN;
      nxt_count := 1;
      nxt_write := ROW_WORDS = 1;
    else
      nxt_phase := F_IDLE;
      nxt_count := 0;
    end;
  end;
  f_phase := nxt_phase;
  f_count := nxt_count;
  f_write := nxt_write;
  if nxt_write then
    f_write_row := nxt_row;
  else
    undefine f_write_row;
  end;
  if nxt_phase = F_IDLE then
    undefine f_count;
  end;

  -- Return events act on the pointers after this cycle's read
  base_n := base;
  send_n := send_c;
  switch ret
  case R_NONE:
  case R_TIMEOUT:
    send_n := base;
  case R_ACK:
    base_n := seq_add(base, k + 1);
    if behind(send_c, base_n) then
      send_n := base_n;
    end;
  case R_NAK:
    base_n := seq_add(base, k);
    send_n := base_n;
  end;
  base := base_n;
  send := send_n;
  hi := hi_c;
end;
end;

-- -----------------------------------------------------------------------------
-- Start, after the RESTART acknowledgement
-- -----------------------------------------------------------------------------
ruleset window : 1..WINDOW; frame_max : len_t do
startstate "data phase"
begin
  cfg_window := window;
  cfg_frame_max := frame_max;

  for s : 0..SLOTS-1 do
    for r : row_t do
      ram[s][r] := GARBAGE;
    end;
    length[s].len := 1;
    length[s].tag := GARBAGE;
  end;

  f_phase := F_IDLE;
  undefine f_count;
  f_write := false;
  undefine f_write_row;

  base := 1;
  hi := 1;
  send := 1;
  top := 1;

  rd_active := false;
  undefine rd_seq;
  undefine rd_row;
  undefine rd_len;

  ld_valid := false;
  undefine ld_tag;
  undefine ld_row;
  undefine ld_words;
  undefine ld_last;

  r_count := 0;
  undefine r_pos;
  undefine r_tag;
  undefine r_row;
  undefine r_last;

  h_pending := false;
  undefine h_seq;
  undefine h_len;

  q_count := 0;

  undefine o_seq;
  undefine o_len;
  o_index := 0;
  stall := 0;
  wrote := false;
end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "window never above LINK_WINDOW"
  seq_diff(hi, base) <= cfg_window;

invariant "pointers in order"
  seq_diff(send, base) <= seq_diff(hi, base) &
  seq_diff(hi, base) <= seq_diff(top, base) &
  seq_diff(top, base) <= SLOTS;

-- Frames framed and not yet released hold their rows.
invariant "unacknowledged frames keep their rows"
  forall i : 0..SLOTS-1 do
    i < seq_diff(top, base) ->
      (ram[slot(seq_add(base, i))][0] = seq_add(base, i) &
       length[slot(seq_add(base, i))].tag = seq_add(base, i))
  end;

liveness "framer and sender drain"
  f_phase = F_IDLE & !rd_active & !ld_valid & r_count = 0 & !h_pending &
  q_count = 0 & base = top;
