-- =============================================================================
-- uplink_messages.m : message model of the uplink retry protocol
-- =============================================================================
-- Left out: REPLAY_LIMIT and LINK_FAIL (a status flag that changes no
-- message), timer values (every timeout and the ACK delay may fire at any
-- time), the frame on the wire finishing after a rewind (frames are whole
-- messages here), and losses anywhere but at the head of a channel.

const
  WINDOW       : 2;
  SEQ_RANGE    : 4;
  ACK_INTERVAL : 2;
  FWD_DEPTH    : 4;
  RET_DEPTH    : 3;
  DATA_RANGE   : 2 * SEQ_RANGE;

  -- Set to false to let the RESTART frame go out before old return words have
  -- drained, which a stale RESTART acknowledgement then breaks.
  QUIET_DRAINS : true;

type
  seq_t      : 0..SEQ_RANGE-1;
  data_t     : 0..DATA_RANGE-1;
  count_t    : 0..WINDOW;
  interval_t : 0..ACK_INTERVAL-1;

  frame_kind_t : enum { F_DATA, F_RESTART, F_BAD };
  word_kind_t  : enum { W_ACK, W_NAK, W_RESTART_ACK };
  phase_t      : enum { QUIET, RESTART, DATA };

  -- The old flag marks what was sent before the latest reset of the sender.
  -- It and the data are seen by the checks only.
  frame_t : record
    kind : frame_kind_t;
    seq  : seq_t;
    data : data_t;
    old  : boolean;
  end;

  word_t : record
    kind : word_kind_t;
    seq  : seq_t;
    old  : boolean;
  end;

var
  -- Sender
  s_phase       : phase_t;
  s_base        : seq_t;
  s_base_data   : data_t;
  s_count       : count_t;
  s_sent        : count_t;
  s_restart_due : boolean;

  -- Receiver
  r_expected : seq_t;
  r_nak_sent : boolean;
  r_unacked  : interval_t;

  -- Delivery check
  c_valid : boolean;
  c_old   : boolean;
  c_data  : data_t;

  -- Faults stop for good once healed is set, so that progress is judged on
  -- a working link.
  healed : boolean;

  -- Channels
  fwd   : array [0..FWD_DEPTH-1] of frame_t;
  fwd_n : 0..FWD_DEPTH;
  ret   : array [0..RET_DEPTH-1] of word_t;
  ret_n : 0..RET_DEPTH;

-- -----------------------------------------------------------------------------
-- Channels
-- -----------------------------------------------------------------------------
procedure fwd_push(f : frame_t);
begin
  assert fwd_n < FWD_DEPTH "forward channel overflow";
  fwd[fwd_n] := f;
  fwd_n := fwd_n + 1;
end;

procedure fwd_pop();
begin
  for i : 0..FWD_DEPTH-2 do
    if i + 1 < fwd_n then
      fwd[i] := fwd[i + 1];
    end;
  end;
  fwd_n := fwd_n - 1;
  undefine fwd[fwd_n];
end;

-- A word that finds the return channel full is lost, as any other may be.
procedure ret_push(kind : word_kind_t; seq : seq_t; old : boolean);
begin
  if ret_n < RET_DEPTH then
    ret[ret_n].kind := kind;
    ret[ret_n].seq := seq;
    ret[ret_n].old := old;
    ret_n := ret_n + 1;
  end;
end;

procedure ret_pop();
begin
  for i : 0..RET_DEPTH-2 do
    if i + 1 < ret_n then
      ret[i] := ret[i + 1];
    end;
  end;
  ret_n := ret_n - 1;
  undefine ret[ret_n];
end;

function seq_add(a : seq_t; b : 0..SEQ_RANGE) : seq_t;
begin
  return (a + b) % SEQ_RANGE;
end;

function seq_diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_RANGE - b) % SEQ_RANGE;
end;

function data_add(a : data_t; b : 0..DATA_RANGE) : data_t;
begin
  return (a + b) % DATA_RANGE;
end;

function data_diff(a : data_t; b : data_t) : data_t;
begin
  return (a + DATA_RANGE - b) % DATA_RANGE;
end;

-- -----------------------------------------------------------------------------
-- Sender
-- -----------------------------------------------------------------------------
procedure sender_idle();
begin
  undefine s_base;
  undefine s_base_data;
  undefine s_count;
  undefine s_sent;
end;

procedure release(frames : count_t);
begin
  s_base := seq_add(s_base, frames);
  s_base_data := data_add(s_base_data, frames);
  s_count := s_count - frames;
  if s_sent > frames then
    s_sent := s_sent - frames;
  else
    s_sent := 0;
  end;
end;

rule "sender reset"
  !healed & s_phase != QUIET
==>
begin
  s_phase := QUIET;
  sender_idle();
  undefine s_restart_due;
  for i : 0..FWD_DEPTH-1 do
    if i < fwd_n then
      fwd[i].old := true;
    end;
  end;
  for i : 0..RET_DEPTH-1 do
    if i < ret_n then
      ret[i].old := true;
    end;
  end;
  if c_valid then
    c_old := true;
  end;
end;

rule "quiet time over"
  s_phase = QUIET & (!QUIET_DRAINS | (fwd_n = 0 & ret_n = 0))
==>
begin
  s_phase := RESTART;
  s_restart_due := true;
end;

rule "send RESTART"
  s_phase = RESTART & s_restart_due & fwd_n < FWD_DEPTH
==>
var f : frame_t;
begin
  f.kind := F_RESTART;
  f.seq := 0;
  undefine f.data;
  f.old := false;
  fwd_push(f);
  s_restart_due := false;
end;

rule "RESTART timeout"
  s_phase = RESTART & !s_restart_due
==>
begin
  s_restart_due := true;
end;

rule "send frame"
  s_phase = DATA & fwd_n < FWD_DEPTH & (s_sent < s_count | s_count < WINDOW)
==>
var f : frame_t;
begin
  f.kind := F_DATA;
  f.seq := seq_add(s_base, s_sent);
  f.data := data_add(s_base_data, s_sent);
  f.old := false;
  fwd_push(f);
  if s_sent = s_count then
    s_count := s_count + 1;
  end;
  s_sent := s_sent + 1;
end;

rule "replay timeout"
  s_phase = DATA & s_sent > 0
==>
begin
  s_sent := 0;
end;

rule "return word arrives"
  ret_n > 0
==>
var w : word_t; offset : seq_t;
begin
  w := ret[0];
  ret_pop();

  switch s_phase
  case QUIET:
    -- ignored and counted

  case RESTART:
    if w.kind = W_RESTART_ACK then
      assert !w.old "RESTART acknowledgement from before the reset accepted";
      s_phase := DATA;
      s_base := 1;
      s_base_data := 0;
      s_count := 0;
      s_sent := 0;
      undefine s_restart_due;
    elsif w.kind = W_ACK then
      assert w.old "ACK before the RESTART acknowledgement";
    end;

  case DATA:
    assert !w.old "return word from before the reset in the data phase";
    offset := seq_diff(w.seq, s_base);
    switch w.kind
    case W_ACK:
      if offset < s_count then
        release(offset + 1);
      else
        -- ACK(expected - 1) for a frame sent again
        assert offset = SEQ_RANGE - 1 "ACK outside the unacknowledged frames";
      end;
    case W_NAK:
      assert offset <= s_count "NAK outside the unacknowledged frames";
      release(offset);
      s_sent := 0;
    case W_RESTART_ACK:
      -- answer to a repeated RESTART, ignored and counted
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Channel faults
-- -----------------------------------------------------------------------------
rule "faults end"
  !healed
==>
begin
  healed := true;
end;

rule "frame lost"
  !healed & fwd_n > 0
==>
begin
  fwd_pop();
end;

rule "frame corrupted"
  !healed & fwd_n > 0 & fwd[0].kind != F_BAD
==>
begin
  fwd[0].kind := F_BAD;
  undefine fwd[0].seq;
  undefine fwd[0].data;
end;

rule "return word lost"
  !healed & ret_n > 0
==>
begin
  ret_pop();
end;

-- -----------------------------------------------------------------------------
-- Receiver
-- -----------------------------------------------------------------------------
procedure send_nak(old : boolean);
begin
  if !r_nak_sent then
    ret_push(W_NAK, r_expected, old);
    r_nak_sent := true;
  end;
end;

rule "frame arrives"
  fwd_n > 0
==>
var f : frame_t; offset : seq_t;
begin
  f := fwd[0];
  fwd_pop();

  switch f.kind
  case F_BAD:
    send_nak(f.old);

  case F_RESTART:
    assert !(c_valid & !c_old & !f.old & c_data != 0) "RESTART accepted after a delivery";
    c_valid := true;
    c_old := f.old;
    c_data := 0;
    r_expected := 1;
    r_nak_sent := false;
    r_unacked := 0;
    ret_push(W_RESTART_ACK, 0, f.old);

  case F_DATA:
    offset := seq_diff(f.seq, r_expected);
    if offset = 0 then
      assert c_valid "frame delivered before any RESTART";
      assert f.old = c_old "frame of another sender reset delivered";
      assert f.data = c_data "frame delivered out of order or with other data";
      c_data := data_add(c_data, 1);
      r_expected := seq_add(r_expected, 1);
      r_nak_sent := false;
      if r_unacked = ACK_INTERVAL - 1 then
        ret_push(W_ACK, seq_diff(r_expected, 1), f.old);
        r_unacked := 0;
      else
        r_unacked := r_unacked + 1;
      end;
    elsif offset >= SEQ_RANGE - SEQ_RANGE / 2 then
      -- behind the expected SEQ
      ret_push(W_ACK, seq_diff(r_expected, 1), f.old);
      r_unacked := 0;
    else
      send_nak(f.old);
    end;
  end;
end;

rule "ACK delay"
  r_unacked > 0
==>
begin
  ret_push(W_ACK, seq_diff(r_expected, 1), c_old);
  r_unacked := 0;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
startstate "after reset"
begin
  s_phase := RESTART;
  s_restart_due := true;
  sender_idle();

  r_expected := 1;
  r_nak_sent := false;
  r_unacked := 0;

  c_valid := false;
  c_old := false;
  undefine c_data;

  healed := false;

  fwd_n := 0;
  undefine fwd;
  ret_n := 0;
  undefine ret;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "window never above WINDOW"
  s_phase = DATA -> (s_count <= WINDOW & s_sent <= s_count);

-- Released frames were delivered, and nothing was delivered that was not sent.
invariant "receiver inside the sender's window"
  s_phase = DATA ->
    (c_valid & !c_old &
     data_diff(c_data, s_base_data) <= s_count &
     r_expected = (c_data + 1) % SEQ_RANGE);

-- A frame in flight carries its own SEQ and lies within a window of the
-- receiver, so that the data check above cannot alias.
invariant "frames in flight near the receiver"
  forall i : 0..FWD_DEPTH-1 do
    (i < fwd_n & fwd[i].kind = F_DATA & !fwd[i].old & s_phase = DATA) ->
      (fwd[i].seq = (fwd[i].data + 1) % SEQ_RANGE &
       data_diff(data_add(fwd[i].data, WINDOW), c_data) < 2 * WINDOW)
  end;

-- Once faults end, the link can always reach a state in which every frame sent
-- is delivered and released, without a fault's help.
liveness "every frame released on a working link"
  healed & s_phase = DATA & s_count = 0 & fwd_n = 0 & ret_n = 0;
