-- Pdelay exchange of an initiator facing one or two responders

const
  SEQ_MOD: 4;
  GEN_MOD: 4;
  CHAN_MAX: 4;

type
  seq_t: 0..SEQ_MOD-1;
  gen_t: 0..GEN_MOD-1;
  resp_t: 0..1;
  kind_t: enum { RESP, RESP_FU };
  phase_t: enum { IDLE, WAIT, DONE, ABANDONED };
  msg_t: record
    kind: kind_t;
    seq: seq_t;
    src: resp_t;
    gen: gen_t;
  end;
  slot_t: 0..CHAN_MAX-1;
  count_t: 0..CHAN_MAX;
  chan_t: array [slot_t] of msg_t;

var
  chan: chan_t;
  chan_count: count_t;

  -- responders, B is present only in some runs
  second_present: boolean;
  resp_gen: array [resp_t] of gen_t;
  fu_due: array [resp_t] of boolean;
  fu_seq: array [resp_t] of seq_t;
  answered: array [resp_t] of boolean;

  -- initiator
  phase: phase_t;
  cur_seq: seq_t;
  got_resp: boolean;
  got_src: resp_t;
  got_gen: gen_t;
  measurements: 0..1;

-- Tell whether every message in transit belongs to the current or the previous exchange
function lag_ok(): boolean;
begin
  for i: slot_t do
    if i < chan_count then
      if chan[i].seq != cur_seq then
        return false;
      end;
    end;
  end;
  return true;
end;

-- Tell whether a message is the oldest of its responder, because one link never reorders
function first_of_source(n: slot_t): boolean;
begin
  for i: slot_t do
    if i < n then
      if chan[i].src = chan[n].src then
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

procedure forget_response();
begin
  got_resp := false;
  undefine got_src;
  undefine got_gen;
end;

startstate
begin
  undefine chan;
  chan_count := 0;
  second_present := false;
  for r: resp_t do
    resp_gen[r] := 0;
    fu_due[r] := false;
    undefine fu_seq[r];
    answered[r] := false;
  end;
  phase := IDLE;
  cur_seq := 0;
  forget_response();
  measurements := 0;
end;

-- Attach or remove the second responder
rule "toggle second responder"
  chan_count = 0 & !fu_due[1]
==>
begin
  second_present := !second_present;
end;

-- Send the next Pdelay_Req after the previous exchange ended
rule "send pdelay_req"
  phase != WAIT & lag_ok() & !fu_due[0] & !fu_due[1]
==>
begin
  cur_seq := (cur_seq + 1) % SEQ_MOD;
  phase := WAIT;
  forget_response();
  for r: resp_t do
    answered[r] := false;
  end;
end;

-- Abandon an exchange at its timeout
rule "response timeout"
  phase = WAIT
==>
begin
  phase := ABANDONED;
  forget_response();
end;

-- Answer the current request once, because a responder ignores a repeated request
ruleset r: resp_t do
  rule "send pdelay_resp"
    phase = WAIT & (r = 0 | second_present) & !answered[r] & !fu_due[r] & chan_count < CHAN_MAX
  ==>
  var
    m: msg_t;
  begin
    resp_gen[r] := (resp_gen[r] + 1) % GEN_MOD;
    m.kind := RESP;
    m.seq := cur_seq;
    m.src := r;
    m.gen := resp_gen[r];
    push_msg(m);
    fu_due[r] := true;
    fu_seq[r] := cur_seq;
    answered[r] := true;
  end;

  rule "send pdelay_resp_follow_up"
    fu_due[r] & chan_count < CHAN_MAX
  ==>
  var
    m: msg_t;
  begin
    m.kind := RESP_FU;
    m.seq := fu_seq[r];
    m.src := r;
    m.gen := resp_gen[r];
    push_msg(m);
    fu_due[r] := false;
    undefine fu_seq[r];
  end;

  rule "skip pdelay_resp_follow_up"
    fu_due[r]
  ==>
  begin
    fu_due[r] := false;
    undefine fu_seq[r];
  end;
end;

ruleset i: slot_t do
  rule "lose"
    i < chan_count
  ==>
  begin
    pop_msg(i);
  end;

  rule "duplicate"
    i + 1 = chan_count & chan_count < CHAN_MAX
  ==>
  begin
    push_msg(chan[i]);
  end;

  rule "deliver"
    i < chan_count & first_of_source(i)
  ==>
  var
    m: msg_t;
  begin
    m := chan[i];
    pop_msg(i);

    if m.kind = RESP then
      if phase = WAIT & m.seq = cur_seq & !got_resp then
        -- Take the first response
        got_resp := true;
        got_src := m.src;
        got_gen := m.gen;
      elsif phase = WAIT & m.seq = cur_seq & got_resp then
        -- Abandon an exchange with a second response
        phase := ABANDONED;
        forget_response();
      elsif phase != WAIT & m.seq = cur_seq then
        -- Count a late second response of an ended exchange
        phase := phase;
      else
        -- Discard a response to another request
        phase := phase;
      end;

    elsif m.kind = RESP_FU then
      if phase = WAIT & m.seq = cur_seq & got_resp & m.src = got_src then
        assert m.gen = got_gen "t2 and t3 from different responses";
        measurements := 1;
        phase := DONE;
        forget_response();
      else
        -- Discard a follow-up that matches no response
        phase := phase;
      end;

    else
      error "message kind without a rule";
    end;
  end;
end;

invariant "a response is held only while the exchange waits"
  got_resp -> phase = WAIT;
