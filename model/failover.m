const
  RB_SLOTS: 2;
  LANE: 1;
  HOST_QUEUE: 4;
  OPS: 6;
  DEAD_SLOTS: 4;
  DOWNS: 1;
  RETURNS: 1;
  -- 0 the whole program, 1 the short one, 2 three writes ahead of F and R
  PROGRAM: 0;

type
  path_t: 0..1;
  op_t: 0..OPS-1;
  rb_index_t: 0..RB_SLOTS-1;
  dead_index_t: 0..DEAD_SLOTS-1;
  lane_index_t: 0..LANE-1;
  host_index_t: 0..HOST_QUEUE-1;
  bytes_t: 0..2;
  value_t: 0..3;

  kind_t: enum { WRITE, READ, ATOMIC, PEER_CPL };

  tlp_t: record
    kind: kind_t;
    op: op_t;
    bytes: bytes_t;
  end;

  rb_entry_t: record
    tlp: tlp_t;
    at_host: boolean;
  end;

  cpl_t: record
    op: op_t;
    bytes: bytes_t;
    data: value_t;
    abort: boolean;
    path: path_t;
  end;

  status_t: enum { WAITING, QUEUED, GRANTED, SENT, DONE };
  entry_state_t: enum { FREE, RESERVED, OPEN, QUARANTINE };

  entry_t: record
    state: entry_state_t;
    path: path_t;
    remaining: bytes_t;
    extra: boolean;
    written_off: boolean;
  end;

  stage_t: record
    full: boolean;
    cpl: cpl_t;
    hit: boolean;
    entry: op_t;
  end;

  step_t: enum { IDLE, DRAIN, TRANSFER, REISSUE, WRITEOFF };
  source_t: enum { DS0, DS1 };

var
  -- links
  link_up: array [path_t] of boolean;
  downs_left: 0..DOWNS;
  returns_left: 0..RETURNS;
  credit_posted: array [path_t] of 0..1;
  credit_nonposted: array [path_t] of 0..1;

  -- egress and replay buffers
  egress_busy: array [path_t] of boolean;
  egress_tlp: array [path_t] of tlp_t;
  replay: array [path_t] of array [rb_index_t] of rb_entry_t;
  replay_fill: array [path_t] of 0..RB_SLOTS;
  dead: array [path_t] of array [dead_index_t] of rb_entry_t;
  dead_fill: array [path_t] of 0..DEAD_SLOTS;
  last_link: array [path_t] of 0..DEAD_SLOTS;
  died: array [path_t] of boolean;

  -- sources
  status: array [op_t] of status_t;
  peer_cpl_queued: 0..3;
  bind: array [source_t] of path_t;
  hold_posted: array [source_t] of boolean;
  hold_nonposted: array [source_t] of boolean;

  -- request tracker, one entry per non-posted op
  entry: array [op_t] of entry_t;

  -- ingress completion pipeline
  lane: array [path_t] of array [lane_index_t] of cpl_t;
  lane_fill: array [path_t] of 0..LANE;
  open_stage: array [path_t] of stage_t;
  write_stage: array [path_t] of stage_t;

  -- failover engine
  step: step_t;
  last_link_first: boolean;
  stranded: array [path_t] of boolean;
  current: path_t;
  target: path_t;

  -- host
  memory: value_t;
  landed: array [op_t] of boolean;
  atomic_runs: 0..1;
  host_queue: array [host_index_t] of cpl_t;
  host_fill: 0..HOST_QUEUE;
  reflect_pending: array [path_t] of 0..1;

-- programs of DS0
--   0: W1 R1(peer) R1b(two parts) F W2 R2(reuses the F tag)
--   1: W1 R1b F W2
--   2: W1 W2 W3 F R

function op_used(o: op_t): boolean;
begin
  if PROGRAM = 1 then return o != 1 & o != 5; end;
  if PROGRAM = 2 then return o != 5; end;
  return true;
end;

function op_kind(o: op_t): kind_t;
begin
  if PROGRAM = 2 then
    switch o
      case 0, 1, 2: return WRITE;
      case 3: return ATOMIC;
    else
      return READ;
    end;
  end;
  switch o
    case 0, 4: return WRITE;
    case 3: return ATOMIC;
  else
    return READ;
  end;
end;

function op_tag(o: op_t): 0..2;
begin
  if PROGRAM = 2 & o = 4 then return 1; end;
  switch o
    case 1: return 0;
    case 2: return 1;
  else
    return 2;
  end;
end;

function op_parts(o: op_t): bytes_t;
begin
  if op_kind(o) = WRITE then return 0; end;
  if o = 2 & PROGRAM = 0 then return 2; end;
  return 1;
end;

function op_value(o: op_t): value_t;
begin
  if PROGRAM = 2 then return o + 1; end;
  if o = 4 then return 2; end;
  return 1;
end;

function last_value(): value_t;
begin
  if PROGRAM = 2 then return 3; end;
  return 2;
end;

-- value a read must see at least
function op_floor(o: op_t): value_t;
begin
  if PROGRAM = 2 then return 3; end;
  if o >= 5 then return 2; end;
  return 1;
end;

function op_after(o: op_t): op_t;
begin
  if PROGRAM != 2 & o = 5 then return 3; end;
  return o;
end;

function op_reflected(o: op_t): boolean;
begin
  return PROGRAM != 2 & o = 1;
end;

function other(p: path_t): path_t;
begin
  return 1 - p;
end;

-- helpers

procedure rb_push(p: path_t; t: tlp_t);
begin
  assert replay_fill[p] < RB_SLOTS "replay buffer overflow";
  replay[p][replay_fill[p]].tlp := t;
  replay[p][replay_fill[p]].at_host := false;
  replay_fill[p] := replay_fill[p] + 1;
end;

procedure rb_pop(p: path_t);
begin
  for i: rb_index_t do
    if i < replay_fill[p] - 1 then
      replay[p][i] := replay[p][i + 1];
    end;
  end;
  replay_fill[p] := replay_fill[p] - 1;
  undefine replay[p][replay_fill[p]];
end;

procedure lane_push(p: path_t; c: cpl_t);
begin
  assert lane_fill[p] < LANE "lane overflow";
  lane[p][lane_fill[p]] := c;
  lane_fill[p] := lane_fill[p] + 1;
end;

procedure lane_pop(p: path_t);
begin
  for i: lane_index_t do
    if i < lane_fill[p] - 1 then
      lane[p][i] := lane[p][i + 1];
    end;
  end;
  lane_fill[p] := lane_fill[p] - 1;
  undefine lane[p][lane_fill[p]];
end;

procedure host_push(c: cpl_t);
begin
  assert host_fill < HOST_QUEUE "host queue overflow";
  host_queue[host_fill] := c;
  host_fill := host_fill + 1;
end;

procedure host_pop();
begin
  for i: host_index_t do
    if i < host_fill - 1 then
      host_queue[i] := host_queue[i + 1];
    end;
  end;
  host_fill := host_fill - 1;
  undefine host_queue[host_fill];
end;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.full := false;
end;

function key_busy(o: op_t): boolean;
begin
  for e: op_t do
    if op_kind(e) != WRITE & e != o & op_tag(e) = op_tag(o) & entry[e].state != FREE then
      return true;
    end;
  end;
  return false;
end;

function older_unissued(o: op_t; posted_only: boolean): boolean;
begin
  for e: op_t do
    if e < o & (status[e] = WAITING | status[e] = QUEUED) then
      if !posted_only | op_kind(e) = WRITE then
        return true;
      end;
    end;
  end;
  return false;
end;

function copy_exists(o: op_t): boolean;
begin
  for p: path_t do
    for i: rb_index_t do
      if i < replay_fill[p] & replay[p][i].tlp.op = o & replay[p][i].tlp.kind != PEER_CPL then
        return true;
      end;
    end;
    for i: dead_index_t do
      if i < dead_fill[p] & dead[p][i].tlp.op = o & dead[p][i].tlp.kind != PEER_CPL then
        return true;
      end;
    end;
    for i: lane_index_t do
      if i < lane_fill[p] & lane[p][i].op = o then return true; end;
    end;
    if open_stage[p].full & open_stage[p].cpl.op = o then return true; end;
    if write_stage[p].full & write_stage[p].cpl.op = o then return true; end;
    if egress_busy[p] & egress_tlp[p].op = o & egress_tlp[p].kind != PEER_CPL then
      return true;
    end;
    if op_reflected(o) & reflect_pending[p] > 0 then return true; end;
  end;
  for i: host_index_t do
    if i < host_fill & host_queue[i].op = o then return true; end;
  end;
  return false;
end;

-- a copy of the write is still on its way to the host
function write_owed(w: op_t): boolean;
begin
  if status[w] = QUEUED | status[w] = GRANTED then return true; end;
  for p: path_t do
    for i: rb_index_t do
      if i < replay_fill[p] & replay[p][i].tlp.op = w & replay[p][i].tlp.kind = WRITE
         & !replay[p][i].at_host then
        return true;
      end;
    end;
    for i: dead_index_t do
      if i < dead_fill[p] & dead[p][i].tlp.op = w & dead[p][i].tlp.kind = WRITE then
        return true;
      end;
    end;
  end;
  return false;
end;

-- the failover stream has strict priority only while it transfers
-- an entry is locked while a hit on it sits in any ingress stage
function locked(e: op_t): boolean;
begin
  for p: path_t do
    if open_stage[p].full & open_stage[p].hit & open_stage[p].entry = e then return true; end;
    if write_stage[p].full & write_stage[p].hit & write_stage[p].entry = e then return true; end;
  end;
  return false;
end;

function engine_holds(p: path_t): boolean;
begin
  return step = TRANSFER & target = p;
end;

procedure release(posted_too: boolean);
begin
  for s: source_t do
    if posted_too & hold_posted[s] then
      bind[s] := target;
      hold_posted[s] := false;
    end;
    if !posted_too & hold_nonposted[s] & !hold_posted[s] then
      hold_nonposted[s] := false;
    end;
  end;
end;

procedure next_stranded();
begin
  stranded[current] := false;
  if stranded[other(current)] then
    current := other(current);
    step := DRAIN;
  else
    release(false);
    step := IDLE;
    undefine current;
    undefine target;
  end;
end;

startstate "both paths up"
begin
  for p: path_t do
    link_up[p] := true;
    credit_posted[p] := 1;
    credit_nonposted[p] := 1;
    egress_busy[p] := false;
    undefine egress_tlp[p];
    undefine replay[p];
    replay_fill[p] := 0;
    undefine dead[p];
    dead_fill[p] := 0;
    last_link[p] := 0;
    died[p] := false;
    undefine lane[p];
    lane_fill[p] := 0;
    clear_stage(open_stage[p]);
    clear_stage(write_stage[p]);
    stranded[p] := false;
    reflect_pending[p] := 0;
  end;
  downs_left := DOWNS;
  returns_left := RETURNS;
  for o: op_t do
    if op_after(o) != o then
      status[o] := WAITING;
    else
      status[o] := QUEUED;
    end;
    if !op_used(o) then
      status[o] := DONE;
    end;
    landed[o] := false;
    undefine entry[o];
    entry[o].state := FREE;
  end;
  peer_cpl_queued := 0;
  for s: source_t do
    bind[s] := 0;
    hold_posted[s] := false;
    hold_nonposted[s] := false;
  end;
  step := IDLE;
  last_link_first := false;
  undefine current;
  undefine target;
  memory := 0;
  atomic_runs := 0;
  undefine host_queue;
  host_fill := 0;
end;

-- requester

ruleset o: op_t do
  rule "tag free again, request enters its queue"
    status[o] = WAITING & status[op_after(o)] = DONE
  ==>
  begin
    status[o] := QUEUED;
  end;
end;

-- egress grant and commit

ruleset p: path_t; o: op_t do
  rule "egress grants a DS0 request"
    link_up[p] & !egress_busy[p] & !engine_holds(p) & bind[DS0] = p
    & status[o] = QUEUED
    & (op_kind(o) = WRITE -> (!hold_posted[DS0] & credit_posted[p] > 0 & !older_unissued(o, true)))
    & (op_kind(o) != WRITE -> (!hold_nonposted[DS0] & !hold_posted[DS0] & credit_nonposted[p] > 0
                               & !older_unissued(o, false) & !key_busy(o)))
  ==>
  begin
    egress_busy[p] := true;
    egress_tlp[p].kind := op_kind(o);
    egress_tlp[p].op := o;
    egress_tlp[p].bytes := op_parts(o);
    status[o] := GRANTED;
    if op_kind(o) = WRITE then
      credit_posted[p] := credit_posted[p] - 1;
    else
      credit_nonposted[p] := credit_nonposted[p] - 1;
      entry[o].state := RESERVED;
      entry[o].path := p;
    end;
  end;
end;

ruleset p: path_t do
  rule "egress grants a DS1 completion"
    link_up[p] & !egress_busy[p] & !engine_holds(p) & bind[DS1] = p
    & peer_cpl_queued > 0 & !hold_posted[DS1]
  ==>
  begin
    egress_busy[p] := true;
    egress_tlp[p].kind := PEER_CPL;
    egress_tlp[p].op := 1;
    egress_tlp[p].bytes := 0;
    peer_cpl_queued := peer_cpl_queued - 1;
  end;

  rule "egress commits into the replay buffer"
    link_up[p] & egress_busy[p] & replay_fill[p] < RB_SLOTS
  ==>
  var o: op_t;
  begin
    o := egress_tlp[p].op;
    rb_push(p, egress_tlp[p]);
    if egress_tlp[p].kind != PEER_CPL then
      status[o] := SENT;
      if op_kind(o) = WRITE then
        status[o] := DONE;
      else
        entry[o].state := OPEN;
        entry[o].path := p;
        entry[o].remaining := op_parts(o);
        entry[o].extra := false;
        entry[o].written_off := false;
      end;
    end;
    egress_busy[p] := false;
    undefine egress_tlp[p];
  end;
end;

-- host

ruleset p: path_t do
  rule "host receives a tlp"
    link_up[p] & host_fill <= HOST_QUEUE - 2
    & exists i: rb_index_t do i < replay_fill[p] & !replay[p][i].at_host end
  ==>
  var i: rb_index_t;
      t: tlp_t;
      c: cpl_t;
  begin
    i := 0;
    while replay[p][i].at_host do i := i + 1; end;
    replay[p][i].at_host := true;
    t := replay[p][i].tlp;
    switch t.kind
      case WRITE:
        landed[t.op] := true;
        memory := op_value(t.op);
        credit_posted[p] := 1;
      case ATOMIC:
        assert atomic_runs = 0 "AtomicOp executed twice";
        atomic_runs := 1;
        c.op := t.op; c.bytes := 1; c.data := memory; c.abort := false; c.path := p;
        host_push(c);
        credit_nonposted[p] := 1;
      case READ:
        if op_reflected(t.op) then
          reflect_pending[p] := 1;
          peer_cpl_queued := peer_cpl_queued + 1;
        else
          for b := 2 to 1 by -1 do
            if b <= t.bytes then
              c.op := t.op; c.bytes := b; c.data := memory; c.abort := false; c.path := p;
              host_push(c);
            end;
          end;
          credit_nonposted[p] := 1;
        end;
      case PEER_CPL:
        for q: path_t do
          if reflect_pending[q] > 0 then
            reflect_pending[q] := 0;
            c.op := 1; c.bytes := 1; c.data := memory; c.abort := false; c.path := q;
            host_push(c);
            if link_up[q] then credit_nonposted[q] := 1; end;
          end;
        end;
    end;
  end;

  rule "host acknowledges"
    link_up[p] & replay_fill[p] > 0 & replay[p][0].at_host
  ==>
  begin
    rb_pop(p);
  end;

  -- completions go back on the request's own path while it is up
  rule "host returns a completion"
    link_up[p] & host_fill > 0 & lane_fill[p] < LANE
    & (host_queue[0].path = p | !link_up[host_queue[0].path])
  ==>
  begin
    lane_push(p, host_queue[0]);
    host_pop();
  end;
end;

-- ingress completion pipeline

ruleset p: path_t do
  rule "ingress header lookup"
    lane_fill[p] > 0 & !open_stage[p].full
  ==>
  var c: cpl_t;
      remaining: bytes_t;
      blocked: boolean;
  begin
    c := lane[p][0];
    blocked := false;
    open_stage[p].hit := false;
    for e: op_t do
      if op_kind(e) != WRITE & op_tag(e) = op_tag(c.op) & entry[e].state = OPEN then
        remaining := entry[e].remaining;
        if write_stage[p].full & write_stage[p].hit & write_stage[p].entry = e then
          remaining := write_stage[p].cpl.bytes - 1;
        elsif locked(e) then
          blocked := true;
        end;
        if !blocked & remaining = c.bytes & remaining > 0 then
          open_stage[p].hit := true;
          open_stage[p].entry := e;
        end;
      end;
    end;
    if !blocked then
      lane_pop(p);
      open_stage[p].full := true;
      open_stage[p].cpl := c;
      if !open_stage[p].hit then
        undefine open_stage[p].entry;
      end;
    else
      undefine open_stage[p].hit;
    end;
  end;

  rule "ingress completion closes good"
    open_stage[p].full & !write_stage[p].full
  ==>
  begin
    write_stage[p] := open_stage[p];
    clear_stage(open_stage[p]);
  end;

  rule "ingress completion closes bad"
    open_stage[p].full & !open_stage[p].cpl.abort & lane_fill[p] < LANE
  ==>
  begin
    if link_up[p] then
      for i: lane_index_t do
        if i > 0 & i <= lane_fill[p] then
          lane[p][i] := lane[p][i - 1];
        end;
      end;
      lane[p][0] := open_stage[p].cpl;
      lane_fill[p] := lane_fill[p] + 1;
    end;
    clear_stage(open_stage[p]);
  end;

  rule "ingress writes the tracker update"
    write_stage[p].full
  ==>
  var e: op_t;
      c: cpl_t;
  begin
    c := write_stage[p].cpl;
    if write_stage[p].hit then
      e := write_stage[p].entry;
      assert c.op = e "completion delivered to the wrong request";
      assert status[e] = SENT "completion for a finished request";
      if c.abort then
        assert op_kind(e) = ATOMIC "read written off";
      elsif op_kind(e) = READ then
        assert c.data >= op_floor(e) "read passed an earlier write";
      end;
      entry[e].remaining := c.bytes - 1;

      if entry[e].remaining = 0 then
        status[e] := DONE;
        if entry[e].extra then
          entry[e].state := QUARANTINE;
        else
          undefine entry[e];
          entry[e].state := FREE;
        end;
      end;
    end;
    clear_stage(write_stage[p]);
  end;
end;

-- quarantine ends after the host's maximum completion time, modelled as
-- no copy of the request left anywhere
ruleset e: op_t do
  rule "quarantine timer expires"
    entry[e].state = QUARANTINE & !copy_exists(e)
  ==>
  begin
    undefine entry[e];
    entry[e].state := FREE;
  end;
end;

-- link events

ruleset p: path_t do
  rule "path goes DL-down"
    link_up[p] & downs_left > 0 & (downs_left = DOWNS | step != IDLE)
  ==>
  var o: op_t;
      split: boolean;
      kept: 0..DEAD_SLOTS;
      held: array [dead_index_t] of rb_entry_t;
      lane_kept: 0..LANE;
      lane_new: array [lane_index_t] of cpl_t;
  begin
    downs_left := downs_left - 1;
    link_up[p] := false;
    died[p] := true;

    -- A path that came back still holding TLPs keeps them behind the
    -- unacknowledged TLPs of its replay buffer, which are older. The host
    -- has acknowledged nothing that is kept.
    split := dead_fill[p] > 0;
    kept := replay_fill[p] + dead_fill[p];
    assert kept <= DEAD_SLOTS "held range overflow";
    held := dead[p];
    for i: dead_index_t do
      if i >= replay_fill[p] & i < kept then
        dead[p][i] := held[i - replay_fill[p]];
      end;
    end;
    for i: rb_index_t do
      if i < replay_fill[p] then
        dead[p][i] := replay[p][i];
      end;
    end;
    dead_fill[p] := kept;
    if split then
      last_link[p] := replay_fill[p];
    else
      last_link[p] := 0;
    end;
    undefine replay[p];
    replay_fill[p] := 0;
    credit_posted[p] := 0;
    credit_nonposted[p] := 0;

    -- completions on the link are lost, and injected Completer Aborts stay
    lane_kept := 0;
    for i: lane_index_t do
      if i < lane_fill[p] & lane[p][i].abort then
        lane_new[lane_kept] := lane[p][i];
        lane_kept := lane_kept + 1;
      end;
    end;
    undefine lane[p];
    for i: lane_index_t do
      if i < lane_kept then
        lane[p][i] := lane_new[i];
      end;
    end;
    lane_fill[p] := lane_kept;
    if open_stage[p].full & !open_stage[p].cpl.abort then
      clear_stage(open_stage[p]);
    end;

    -- rollback of the uncommitted grant
    if egress_busy[p] then
      o := egress_tlp[p].op;
      if egress_tlp[p].kind = PEER_CPL then
        peer_cpl_queued := peer_cpl_queued + 1;
      else
        status[o] := QUEUED;
        if op_kind(o) != WRITE then
          undefine entry[o];
          entry[o].state := FREE;
        end;
      end;
      egress_busy[p] := false;
      undefine egress_tlp[p];
    end;

    for s: source_t do
      if bind[s] = p then
        hold_posted[s] := true;
        hold_nonposted[s] := true;
      end;
    end;

    stranded[p] := true;
    -- An interrupted transfer left the older TLPs in this buffer, so it
    -- goes first and the rest of the earlier dead buffer follows. When the
    -- other path's buffer was going first and this path still holds TLPs
    -- from before its return, only the copies of its last link go first,
    -- because the TLPs that the other path still holds lie between the two.
    if step = IDLE | target = p then
      last_link_first := step != IDLE & current = other(p) & split & dead_fill[other(p)] > 0;
      current := p;
      step := DRAIN;
      target := other(p);
    end;

    -- The source of the running failover came back and died again, so the
    -- run starts again. Its write-offs are not made again, because their
    -- Completer Aborts stay in its ingress.
    if step != IDLE & current = p then
      step := DRAIN;
    end;
  end;

  -- A path that still holds TLPs comes up only while the other path does
  -- not, so the two never send held TLPs on two links. Otherwise it stays
  -- down and its TLPs are failed over onto the other path.
  rule "path comes back"
    !link_up[p] & returns_left > 0
    & !(dead_fill[p] > 0 & link_up[other(p)] & dead_fill[other(p)] > 0)
  ==>
  begin
    returns_left := returns_left - 1;
    link_up[p] := true;
    credit_posted[p] := 1;
    credit_nonposted[p] := 1;
    if step != IDLE & !link_up[target] then
      target := p;
    end;
  end;
end;

-- failover engine

rule "step 3: dead ingress drained"
  step = DRAIN & link_up[target]
  & !open_stage[current].full & !write_stage[current].full
  & (lane_fill[current] = 0 | !link_up[current])
==>
begin
  step := TRANSFER;
end;

rule "step 4: transfer one tlp"
  step = TRANSFER & link_up[target] & !egress_busy[target]
  & dead_fill[current] > 0 & !(last_link_first & last_link[current] = 0)
  & replay_fill[target] < RB_SLOTS
  & (dead[current][0].tlp.kind != WRITE | credit_posted[target] > 0)
==>
var t: tlp_t;
begin
  t := dead[current][0].tlp;
  for i: dead_index_t do
    if i < dead_fill[current] - 1 then
      dead[current][i] := dead[current][i + 1];
    end;
  end;
  dead_fill[current] := dead_fill[current] - 1;
  undefine dead[current][dead_fill[current]];
  if last_link[current] > 0 then
    last_link[current] := last_link[current] - 1;
  end;
  if t.kind = WRITE | t.kind = PEER_CPL then
    if t.kind = WRITE then
      credit_posted[target] := credit_posted[target] - 1;
    end;
    rb_push(target, t);
  end;
end;

-- Both held buffers are sent before any re-issue, so the other dead path's
-- transfer follows at once and this path's re-issues wait for next_stranded.
rule "step 4 done"
  step = TRANSFER & link_up[target]
  & (dead_fill[current] = 0 | (last_link_first & last_link[current] = 0))
==>
begin
  if last_link_first then
    last_link_first := false;
    current := other(current);
    step := DRAIN;
  elsif stranded[other(current)] & dead_fill[other(current)] > 0 then
    current := other(current);
    step := DRAIN;
  else
    release(true);
    step := REISSUE;
  end;
end;

ruleset e: op_t do
  rule "step 5: re-issue one read"
    step = REISSUE & link_up[target] & !egress_busy[target]
    & op_kind(e) = READ & entry[e].state = OPEN & entry[e].path = current
    & !locked(e) & replay_fill[target] < RB_SLOTS & credit_nonposted[target] > 0
  ==>
  var t: tlp_t;
  begin
    t.kind := READ;
    t.op := e;
    t.bytes := entry[e].remaining;
    rb_push(target, t);
    credit_nonposted[target] := credit_nonposted[target] - 1;
    entry[e].path := target;
    entry[e].extra := true;
  end;

  rule "step 6: write off one AtomicOp"
    step = WRITEOFF & op_kind(e) = ATOMIC & entry[e].state = OPEN
    & entry[e].path = current & !entry[e].written_off & lane_fill[current] < LANE
  ==>
  var c: cpl_t;
  begin
    c.op := e;
    c.bytes := entry[e].remaining;
    c.data := 0;
    c.abort := true;
    c.path := current;
    lane_push(current, c);
    entry[e].written_off := true;
    entry[e].extra := true;
  end;
end;

rule "step 5 done"
  step = REISSUE
  & !exists e: op_t do op_kind(e) = READ & entry[e].state = OPEN & entry[e].path = current end
==>
begin
  step := WRITEOFF;
end;

rule "step 7: release"
  step = WRITEOFF & link_up[target]
  & !exists e: op_t do op_kind(e) = ATOMIC & entry[e].state = OPEN
                       & entry[e].path = current & !entry[e].written_off end
==>
begin
  next_stranded();
end;

rule "finished"
  forall o: op_t do status[o] = DONE & entry[o].state = FREE end
  & host_fill = 0 & replay_fill[0] = 0 & replay_fill[1] = 0
  & dead_fill[0] = 0 & dead_fill[1] = 0
==>
begin
end;

invariant "never both paths up holding TLPs"
  !(link_up[0] & link_up[1] & dead_fill[0] > 0 & dead_fill[1] > 0);

invariant "a written-off request is never an open read"
  forall e: op_t do entry[e].state = OPEN & entry[e].written_off -> op_kind(e) = ATOMIC end;

invariant "final memory is the last write"
  (forall o: op_t do status[o] = DONE end & replay_fill[0] = 0 & replay_fill[1] = 0
   & dead_fill[0] = 0 & dead_fill[1] = 0)
  -> memory = last_value();

liveness "every request completes and every entry is freed"
  forall o: op_t do status[o] = DONE & entry[o].state = FREE end;

invariant "posted writes land first in their original order"
  forall w: op_t do
    forall o: op_t do
      (op_kind(w) = WRITE & op_kind(o) = WRITE & o < w & landed[w]) -> landed[o]
    end
  end;

invariant "a re-sent write lands before any later write"
  forall w: op_t do
    (op_kind(w) = WRITE & landed[w] & !write_owed(w)) -> memory >= op_value(w)
  end;

-- a cover that needs more DL-downs than the run allows counts as hit

cover "a read re-issued"
  exists e: op_t do op_kind(e) = READ & entry[e].state = OPEN & entry[e].extra end;

cover "an AtomicOp written off"
  exists e: op_t do entry[e].state = OPEN & entry[e].written_off end;

cover "the survivor dies during a transfer"
  DOWNS < 2 | (!link_up[0] & !link_up[1] & dead_fill[0] > 0 & dead_fill[1] > 0);

cover "a path dies in its own run with copies ahead of its held TLPs"
  DOWNS < 3
  | (step != IDLE & !last_link_first & last_link[current] > 0
     & dead_fill[current] > last_link[current] & dead_fill[other(current)] > 0);

cover "a path dies taking the other path's TLPs with copies ahead of its held TLPs"
  DOWNS < 3
  | (step != IDLE & last_link_first & last_link[current] > 0
     & dead_fill[current] > last_link[current] & dead_fill[other(current)] > 0);
