-- Sync and Follow_Up pairing on a slave port

const
  SEQ_MOD: 16;
  SEQ_HALF: 8;
  GEN_MOD: 8;
  CHAN_MAX: 3;
  LAG_MAX: 1;
  TIMEOUT_SYNCS: 3;

type
  seq_t: 0..SEQ_MOD-1;
  gen_t: 0..GEN_MOD-1;
  src_t: 0..1;
  kind_t: enum { SYNC, FOLLOW_UP };
  msg_t: record
    kind: kind_t;
    seq: seq_t;
    src: src_t;
    gen: gen_t;
  end;
  slot_t: 0..CHAN_MAX-1;
  count_t: 0..CHAN_MAX;
  chan_t: array [slot_t] of msg_t;

var
  chan: chan_t;
  chan_count: count_t;

  -- upstream master
  tx_seq: seq_t;
  tx_src: src_t;
  tx_gen: gen_t;
  tx_fu_due: boolean;
  tx_started: boolean;

  -- slave port
  last_valid: boolean;
  last_seq: seq_t;
  last_gen: gen_t;
  src_valid: boolean;
  src_seen: src_t;
  pend_valid: boolean;
  pend_seq: seq_t;
  pend_src: src_t;
  pend_gen: gen_t;
  missed: 0..TIMEOUT_SYNCS;
  samples: 0..1;

  -- ghost state for the recovery bound
  fresh_counted: boolean;
  fresh_discards: 0..SEQ_MOD;

-- Tell whether a is newer than b in sequence order
function newer(a: seq_t; b: seq_t): boolean;
begin
  return ((a + SEQ_MOD - b) % SEQ_MOD) >= 1 & ((a + SEQ_MOD - b) % SEQ_MOD) < SEQ_HALF;
end;

-- Tell whether a message is within the transit lag of the sender
function in_window(g: gen_t): boolean;
begin
  return ((tx_gen + GEN_MOD - g) % GEN_MOD) <= LAG_MAX;
end;

-- Tell whether every message in transit can still lag one more Sync
function lag_ok(): boolean;
begin
  for i: slot_t do
    if i < chan_count then
      if ((tx_gen + 1 + GEN_MOD - chan[i].gen) % GEN_MOD) > LAG_MAX then
        return false;
      end;
    end;
  end;
  return true;
end;

procedure push_msg(m: msg_t);
begin
  chan[chan_count] := m;
  chan_count := chan_count + 1;
end;

-- Remove a message and close the gap, so idle slots stay undefined
procedure pop_msg(n: slot_t);
begin
  for i: slot_t do
    if i >= n & i + 1 < chan_count then
      chan[i] := chan[i + 1];
    end;
  end;
  chan_count := chan_count - 1;
  undefine chan[chan_count];
end;

procedure clear_pending();
begin
  pend_valid := false;
  undefine pend_seq;
  undefine pend_src;
  undefine pend_gen;
end;

procedure receipt_timeout();
begin
  last_valid := false;
  undefine last_seq;
  undefine last_gen;
  src_valid := false;
  undefine src_seen;
  clear_pending();
  missed := 0;
end;

startstate
begin
  undefine chan;
  chan_count := 0;
  tx_seq := 0;
  tx_src := 0;
  tx_gen := 0;
  tx_fu_due := false;
  tx_started := false;
  last_valid := false;
  undefine last_seq;
  undefine last_gen;
  src_valid := false;
  undefine src_seen;
  clear_pending();
  missed := 0;
  samples := 0;
  fresh_counted := false;
  fresh_discards := 0;
end;

-- Send the next Sync, one interval later
rule "send sync"
  !tx_fu_due & chan_count < CHAN_MAX & lag_ok()
==>
var
  m: msg_t;
begin
  if tx_started then
    tx_seq := (tx_seq + 1) % SEQ_MOD;
    tx_gen := (tx_gen + 1) % GEN_MOD;
  end;
  tx_started := true;
  m.kind := SYNC;
  m.seq := tx_seq;
  m.src := tx_src;
  m.gen := tx_gen;
  push_msg(m);
  tx_fu_due := true;
  fresh_counted := false;

  -- Expire a Sync still waiting for its Follow_Up after one interval
  clear_pending();

  -- Advance the receipt timer, which only an accepted Sync restarts
  if missed + 1 >= TIMEOUT_SYNCS then
    receipt_timeout();
  else
    missed := missed + 1;
  end;
end;

-- Send the Follow_Up of the last Sync
rule "send follow_up"
  tx_fu_due & chan_count < CHAN_MAX
==>
var
  m: msg_t;
begin
  m.kind := FOLLOW_UP;
  m.seq := tx_seq;
  m.src := tx_src;
  m.gen := tx_gen;
  push_msg(m);
  tx_fu_due := false;
end;

-- Lose the Follow_Up at the source
rule "skip follow_up"
  tx_fu_due
==>
begin
  tx_fu_due := false;
end;

-- Restart the neighbour, whose reset outlasts any frame in transit
ruleset s: src_t do
  rule "restart neighbour"
    chan_count = 0
  ==>
  begin
    tx_src := s;
    tx_seq := SEQ_MOD - 1;
    tx_fu_due := false;
  end;
end;

-- Lose, duplicate or deliver any message in any order
ruleset i: slot_t do
  rule "lose"
    i < chan_count
  ==>
  begin
    pop_msg(i);
  end;

  rule "duplicate"
    i < chan_count & chan_count < CHAN_MAX
  ==>
  begin
    push_msg(chan[i]);
  end;

  rule "deliver"
    i < chan_count
  ==>
  var
    m: msg_t;
  begin
    m := chan[i];
    pop_msg(i);

    if m.kind = SYNC then
      -- Forget the sequence of another source
      if src_valid & m.src != src_seen then
        last_valid := false;
        undefine last_seq;
        undefine last_gen;
      end;

      if last_valid & !newer(m.seq, last_seq) then
        -- Discard a duplicate or stale Sync
        if m.gen = tx_gen & !(last_valid & last_gen = tx_gen) & !fresh_counted then
          fresh_counted := true;
          if fresh_discards < SEQ_MOD then
            fresh_discards := fresh_discards + 1;
          end;
        end;
      else
        -- Accept, replacing any pending Sync
        last_valid := true;
        last_seq := m.seq;
        last_gen := m.gen;
        src_valid := true;
        src_seen := m.src;
        pend_valid := true;
        pend_seq := m.seq;
        pend_src := m.src;
        pend_gen := m.gen;
        missed := 0;
        fresh_discards := 0;
      end;

    elsif m.kind = FOLLOW_UP then
      if pend_valid & m.seq = pend_seq & m.src = pend_src then
        assert m.gen = pend_gen "Follow_Up paired with the Sync of another interval";
        samples := 1;
        clear_pending();
      else
        -- Discard a Follow_Up without a pending Sync
        samples := samples;
      end;

    else
      error "message kind without a rule";
    end;
  end;
end;

invariant "restarted neighbour accepted within the receipt timeout"
  fresh_discards <= TIMEOUT_SYNCS;

invariant "pending Sync is the accepted one"
  pend_valid -> (last_valid & pend_seq = last_seq & pend_gen = last_gen);
