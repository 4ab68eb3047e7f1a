-- Two-step egress pipeline of one port, cycle by cycle

const
  NUM_DOM: 2;
  TICKET_MOD: 2;
  EPOCH_MOD: 2;
  FIFO_DEPTH: 2;
  FRAME_BEATS: 3;
  PHASE_MAX: 2;

type
  dom_t: 0..NUM_DOM-1;
  ticket_t: 0..TICKET_MOD-1;
  epoch_t: 0..EPOCH_MOD-1;
  -- pending entries: 0 and 1 are the sync domains, 2 Pdelay_Req, 3 Pdelay_Resp
  owner_t: 0..3;
  engine_t: enum { PDELAY, SYNC };
  state_t: enum { FREE, POSTED, SENT };
  handle_t: record
    engine: engine_t;
    owner: owner_t;
    dom: dom_t;
  end;
  pending_t: record
    state: state_t;
    ticket: ticket_t;
  end;
  rec_t: record
    handle: handle_t;
    ticket: ticket_t;
    port_epoch: epoch_t;
    dom_epoch: epoch_t;
  end;
  fifo_index_t: 0..FIFO_DEPTH-1;
  fifo_count_t: 0..FIFO_DEPTH;

var
  pending: array [owner_t] of pending_t;
  sync_line_busy: boolean;

  -- builder and TSU capture
  busy: boolean;
  beats_left: 0..FRAME_BEATS;
  cap_valid: boolean;
  cap_wait: 0..PHASE_MAX;
  cap: rec_t;

  -- two-step FIFO
  fifo: array [fifo_index_t] of rec_t;
  fifo_count: fifo_count_t;

  port_epoch: epoch_t;
  dom_epoch: array [dom_t] of epoch_t;

function engine_of(o: owner_t): engine_t;
begin
  if o < NUM_DOM then
    return SYNC;
  else
    return PDELAY;
  end;
end;

function dom_of(o: owner_t): dom_t;
begin
  if o < NUM_DOM then
    return o;
  else
    return 0;
  end;
end;

-- Line priority: Pdelay_Resp, Sync, Pdelay_Req
function line_rank(o: owner_t): 0..2;
begin
  if o = 3 then
    return 0;
  elsif o < NUM_DOM then
    return 1;
  else
    return 2;
  end;
end;

procedure free_pending(o: owner_t);
begin
  pending[o].state := FREE;
end;

procedure clear_fifo();
begin
  undefine fifo;
  fifo_count := 0;
end;

procedure pop_fifo();
begin
  if fifo_count = 2 then
    fifo[0] := fifo[1];
  end;
  fifo_count := fifo_count - 1;
  undefine fifo[fifo_count];
end;

-- Tell whether an item of domain d still carries the epoch that one more reset would reuse
function epoch_in_use(d: dom_t): boolean;
var
  wrap: epoch_t;
begin
  wrap := (dom_epoch[d] + 1) % EPOCH_MOD;
  if cap_valid & cap.handle.engine = SYNC & cap.handle.dom = d & cap.dom_epoch = wrap then
    return true;
  end;
  for i: fifo_index_t do
    if i < fifo_count then
      if fifo[i].handle.engine = SYNC & fifo[i].handle.dom = d & fifo[i].dom_epoch = wrap then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Tell whether a capture or record of an owner is still in the pipeline
function in_flight(o: owner_t): boolean;
begin
  if cap_valid & cap.handle.owner = o then
    return true;
  end;
  for i: fifo_index_t do
    if i < fifo_count then
      if fifo[i].handle.owner = o then
        return true;
      end;
    end;
  end;
  return false;
end;

startstate
begin
  for o: owner_t do
    free_pending(o);
    pending[o].ticket := 0;
  end;
  sync_line_busy := false;
  busy := false;
  beats_left := 0;
  cap_valid := false;
  cap_wait := 0;
  undefine cap;
  clear_fifo();
  port_epoch := 0;
  for d: dom_t do
    dom_epoch[d] := 0;
  end;
end;

-- One clock cycle with every input chosen freely
ruleset post: 0..4; phase_now: boolean; pop: boolean; expire: 0..4; reset_sel: 0..3 do
  rule "cycle"
    (reset_sel != 2 | !epoch_in_use(0)) & (reset_sel != 3 | !epoch_in_use(1)) &
    (post = 4 | (pending[post].state = FREE & (post >= NUM_DOM | !sync_line_busy))) &
    (!phase_now | (cap_valid & cap_wait < PHASE_MAX)) &
    (!pop | fifo_count > 0) &
    (expire = 4 | (pending[expire].state = SENT & !in_flight(expire)))
  ==>
  var
    pick: 0..4;
    rank: 0..3;
    head: rec_t;
    hit: boolean;
    o: owner_t;
  begin
    -- Drop every port item on a port reset
    if reset_sel = 1 then
      for k: owner_t do
        free_pending(k);
      end;
      sync_line_busy := false;
      busy := false;
      beats_left := 0;
      cap_valid := false;
      cap_wait := 0;
      undefine cap;
      clear_fifo();
      port_epoch := (port_epoch + 1) % EPOCH_MOD;
      return;
    end;

    -- Clear the sync state of a domain on its reset
    if reset_sel >= 2 then
      if pending[reset_sel - 2].state = POSTED then
        sync_line_busy := false;
      end;
      free_pending(reset_sel - 2);
      dom_epoch[reset_sel - 2] := (dom_epoch[reset_sel - 2] + 1) % EPOCH_MOD;
    end;

    -- Route the FIFO head to its owner, which checks handle and epochs
    if fifo_count > 0 & pop then
      head := fifo[0];
      pop_fifo();
      o := head.handle.owner;
      hit := pending[o].state = SENT & engine_of(o) = head.handle.engine &
             head.port_epoch = port_epoch &
             (head.handle.engine = PDELAY | head.dom_epoch = dom_epoch[head.handle.dom]);
      if hit then
        assert head.ticket = pending[o].ticket "timestamp of another frame taken";
        free_pending(o);
      end;
    end;

    -- Push the capture when its phase returns, dropping it when the FIFO is full
    if cap_valid & (phase_now | cap_wait = PHASE_MAX) then
      if fifo_count < FIFO_DEPTH then
        fifo[fifo_count] := cap;
        fifo_count := fifo_count + 1;
      end;
      cap_valid := false;
      cap_wait := 0;
      undefine cap;
    elsif cap_valid then
      cap_wait := cap_wait + 1;
    end;

    -- Finish the frame on the line
    if busy then
      beats_left := beats_left - 1;
      if beats_left = 0 then
        busy := false;
      end;
    end;

    -- Start the highest-priority posted request at a frame boundary
    if !busy then
      pick := 4;
      rank := 3;
      for k: owner_t do
        if pending[k].state = POSTED & line_rank(k) < rank then
          pick := k;
          rank := line_rank(k);
        end;
      end;
      if pick != 4 then
        assert !cap_valid "second capture while a phase is outstanding";
        busy := true;
        beats_left := FRAME_BEATS;
        pending[pick].state := SENT;
        pending[pick].ticket := (pending[pick].ticket + 1) % TICKET_MOD;
        if pick < NUM_DOM then
          sync_line_busy := false;
        end;
        cap_valid := true;
        cap_wait := 0;
        cap.handle.engine := engine_of(pick);
        cap.handle.owner := pick;
        cap.handle.dom := dom_of(pick);
        cap.ticket := pending[pick].ticket;
        cap.port_epoch := port_epoch;
        cap.dom_epoch := dom_epoch[dom_of(pick)];
      end;
    end;

    -- Give up a request whose record never came
    if expire < 4 then
      if pending[expire].state = SENT then
        free_pending(expire);
      end;
    end;

    -- Post a new request; the two domains share one Sync line
    if post < 4 then
      if pending[post].state = FREE & (post >= NUM_DOM | !sync_line_busy) then
        pending[post].state := POSTED;
        if post < NUM_DOM then
          sync_line_busy := true;
        end;
      end;
    end;
  end;
end;

invariant "a current record carries the ticket of its owner's request"
  forall i: fifo_index_t do
    (i < fifo_count & fifo[i].port_epoch = port_epoch &
     (fifo[i].handle.engine = PDELAY | fifo[i].dom_epoch = dom_epoch[fifo[i].handle.dom]) &
     pending[fifo[i].handle.owner].state = SENT)
    -> fifo[i].ticket = pending[fifo[i].handle.owner].ticket
  end;

invariant "a record names the engine that owns it"
  forall i: fifo_index_t do
    i < fifo_count -> fifo[i].handle.engine = engine_of(fifo[i].handle.owner)
  end;
