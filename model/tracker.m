-- requester scheduler and tracker pipeline, one rule firing per clock

const
  ENTRIES: 2;
  BLOCKS: 2;
  PSN_SPACE: 8;
  PSN_HALF: 4;
  BLOCK: 2;
  MPR: 2;
  MAP_SLOTS: 2;
  RETRY_LIMIT: 1;
  COPY_DEPTH: 2;

type
  qp_t: scalarset(2);
  entry_t: scalarset(ENTRIES);
  block_t: scalarset(BLOCKS);
  psn_t: 0..PSN_SPACE - 1;
  block_number_t: 0..PSN_SPACE / BLOCK - 1;
  map_index_t: 0..MAP_SLOTS - 1;
  generation_t: 0..1;
  attempt_t: 0..RETRY_LIMIT;
  copy_index_t: 0..COPY_DEPTH - 1;
  copy_count_t: 0..COPY_DEPTH;
  sack_offset_t: 0..MPR;

  copy_kind_t: enum { NEW, RETRANSMIT, RELEASE, MARKER };
  operation_kind_t: enum { COPY, SACK, TIMER };
  scheduler_action_t: enum { IDLE, SEND, RESEND };
  source_t: enum { FROM_TIMER, FROM_COPY, FROM_SACK, FROM_NONE };

  -- commit copy, from the scheduler commit stage to the tracker
  copy_t: record
    kind: copy_kind_t;
    qp: qp_t;
    psn: psn_t;
    new_block: boolean;
    entry: entry_t;
    generation: generation_t;
    attempt: attempt_t;
    confirmed: boolean;
  end;

  retransmit_t: record
    psn: psn_t;
    entry: entry_t;
    generation: generation_t;
    attempt: attempt_t;
  end;

  sack_t: record
    qp: qp_t;
    cack: psn_t;
    selective: boolean;
  end;

  -- tracker per-qp state, read in one cycle and written back in the next
  qp_state_t: record
    cack: psn_t;
    next: psn_t;
    failed: boolean;
    map: array [map_index_t] of block_t;
    sacked: array [psn_t] of boolean;
    slot: array [psn_t] of entry_t;
  end;

  entry_state_t: record
    valid: boolean;
    qp: qp_t;
    psn: psn_t;
    generation: generation_t;
    attempt: attempt_t;
  end;

  timer_node_t: record
    linked: boolean;
    generation: generation_t;
  end;

  timer_event_t: record
    entry: entry_t;
    generation: generation_t;
  end;

  operation_t: record
    kind: operation_kind_t;
    qp: qp_t;
    copy: copy_t;
    sack: sack_t;
    entry: entry_t;
  end;

var
  -- scheduler
  sched_next: array [qp_t] of psn_t;
  sched_edge: array [qp_t] of psn_t;
  sched_has_block: array [qp_t] of boolean;
  sched_closed: array [qp_t] of boolean;
  sched_entry_credits: 0..ENTRIES;
  sched_block_credits: 0..BLOCKS;
  sched_retransmit: array [qp_t] of retransmit_t;
  sched_release: array [qp_t] of psn_t;
  sched_error_event: array [qp_t] of boolean;

  -- commit-copy path
  copies: array [copy_index_t] of copy_t;
  copy_count: copy_count_t;

  -- tracker
  qp_ram: array [qp_t] of qp_state_t;
  entries: array [entry_t] of entry_state_t;
  timer_node: array [entry_t] of timer_node_t;
  block_owner: array [block_t] of qp_t;
  block_number: array [block_t] of block_number_t;
  write_operation: operation_t;
  write_state: qp_state_t;
  write_entry: entry_state_t;
  entry_return: 0..ENTRIES;
  block_return: 0..BLOCKS;

  -- inputs waiting for the tracker port
  sack_input: sack_t;
  timer_input: timer_event_t;

  -- checker
  freed: array [qp_t] of array [psn_t] of boolean;

-- serial arithmetic

function step(p: psn_t; n: -PSN_SPACE..PSN_SPACE): psn_t;
begin
  return (p + n + 2 * PSN_SPACE) % PSN_SPACE;
end;

function distance(a: psn_t; b: psn_t): psn_t;
begin
  return (b - a + PSN_SPACE) % PSN_SPACE;
end;

function before(a: psn_t; b: psn_t): boolean;
begin
  return distance(a, b) >= 1 & distance(a, b) < PSN_HALF;
end;

function block_of(p: psn_t): block_number_t;
begin
  return p / BLOCK;
end;

function map_index(p: psn_t): map_index_t;
begin
  return (p / BLOCK) % MAP_SLOTS;
end;

function edge_of(edge: psn_t; cack: psn_t): psn_t;
var candidate: psn_t;
begin
  candidate := step(cack - cack % BLOCK, MPR);
  if before(edge, candidate) then
    return candidate;
  end;
  return edge;
end;

-- scheduler

function copy_room(): boolean;
begin
  return copy_count < COPY_DEPTH;
end;

function error_waiting(): boolean;
begin
  return exists q: qp_t do sched_error_event[q] end;
end;

function scheduler_event_waiting(): boolean;
begin
  return exists q: qp_t do
    sched_error_event[q] | !isundefined(sched_release[q])
  end;
end;

function can_resend(q: qp_t): boolean;
begin
  return !sched_closed[q] & !isundefined(sched_retransmit[q].psn)
    & copy_room() & !error_waiting();
end;

-- admission order: error, retransmit, release, new data
function retransmit_ready(): boolean;
begin
  return exists q: qp_t do can_resend(q) end;
end;

function retransmit_waiting(): boolean;
begin
  return exists q: qp_t do
    !sched_closed[q] & !isundefined(sched_retransmit[q].psn)
  end;
end;

function can_send(q: qp_t): boolean;
begin
  return !retransmit_waiting() & !sched_closed[q] & before(sched_next[q], sched_edge[q])
    & sched_entry_credits > 0
    & (sched_has_block[q] | sched_block_credits > 0)
    & copy_room() & !scheduler_event_waiting();
end;

procedure push_copy(copy: copy_t);
begin
  assert copy_room() "commit-copy path overflow";
  copies[copy_count] := copy;
  copy_count := copy_count + 1;
end;

procedure pop_copy(var copy: copy_t);
begin
  copy := copies[0];
  for index: copy_index_t do
    if index < COPY_DEPTH - 1 then
      copies[index] := copies[index + 1];
    end;
  end;
  undefine copies[COPY_DEPTH - 1];
  copy_count := copy_count - 1;
end;

procedure scheduler_step(q: qp_t; action: scheduler_action_t);
var copy: copy_t;
    done: boolean;
begin
  -- credit returns from the previous cycle
  sched_entry_credits := sched_entry_credits + entry_return;
  sched_block_credits := sched_block_credits + block_return;
  entry_return := 0;
  block_return := 0;
  done := false;

  -- qp error: close the qp and send the marker behind its commits
  for r: qp_t do
    if !done & sched_error_event[r] then
      if sched_closed[r] then
        sched_error_event[r] := false;
      elsif copy_room() then
        sched_error_event[r] := false;
        sched_closed[r] := true;
        undefine sched_retransmit[r];
        undefine sched_release[r];
        undefine copy;
        copy.kind := MARKER;
        copy.qp := r;
        push_copy(copy);
        done := true;
      end;
    end;
  end;

  -- A closed qp can still raise release and retransmit requests until its
  -- marker reaches the tracker. They are dropped, because the marker
  -- releases everything.
  for r: qp_t do
    if sched_closed[r] then
      undefine sched_release[r];
      undefine sched_retransmit[r];
    end;
  end;

  if !done & action = RESEND then
    assert can_resend(q) "retransmit without a request";
    -- The psn may have been acknowledged since the request, which leaves it
    -- up to two windows below the edge. Serial comparison needs that to
    -- stay under half the psn space.
    assert distance(sched_retransmit[q].psn, sched_edge[q]) >= 1
      & distance(sched_retransmit[q].psn, sched_edge[q]) <= 2 * MPR
      "retransmit at or beyond the edge";
    undefine copy;
    copy.kind := RETRANSMIT;
    copy.qp := q;
    copy.psn := sched_retransmit[q].psn;
    copy.entry := sched_retransmit[q].entry;
    copy.generation := sched_retransmit[q].generation;
    copy.attempt := sched_retransmit[q].attempt;
    undefine sched_retransmit[q];
    push_copy(copy);
    done := true;
  end;

  -- idle release, confirmed only if nothing was committed since, and
  -- dropped otherwise
  for r: qp_t do
    if !done & !isundefined(sched_release[r]) & copy_room() then
      undefine copy;
      copy.kind := RELEASE;
      copy.qp := r;
      copy.psn := sched_release[r];
      copy.confirmed := sched_next[r] = sched_release[r] & sched_has_block[r];
      if copy.confirmed then
        sched_has_block[r] := false;
        push_copy(copy);
      end;
      undefine sched_release[r];
      done := true;
    end;
  end;

  if !done & action = SEND then
    assert can_send(q) "commit without credit";
    undefine copy;
    copy.kind := NEW;
    copy.qp := q;
    copy.psn := sched_next[q];
    copy.new_block := !sched_has_block[q];
    sched_entry_credits := sched_entry_credits - 1;
    if !sched_has_block[q] then
      sched_block_credits := sched_block_credits - 1;
      sched_has_block[q] := true;
    end;
    sched_next[q] := step(sched_next[q], 1);
    if sched_next[q] % BLOCK = 0 then
      sched_has_block[q] := false;
    end;
    push_copy(copy);
  end;
end;

-- tracker write-back stage

-- Re-arming a linked node only moves its deadline.
procedure link_timer(e: entry_t);
begin
  timer_node[e].linked := true;
  timer_node[e].generation := entries[e].generation;
end;

procedure free_psn(q: qp_t; p: psn_t; var state: qp_state_t);
var e: entry_t;
begin
  e := state.slot[p];
  assert entries[e].valid & entries[e].qp = q & entries[e].psn = p
    "acknowledgment frees an entry it does not own";
  assert !freed[q][p] "psn freed twice";
  freed[q][p] := true;
  entries[e].valid := false;
  undefine entries[e].qp;
  undefine entries[e].psn;
  undefine entries[e].attempt;
  undefine state.slot[p];
  entry_return := entry_return + 1;
end;

procedure free_block(b: block_t; var state: qp_state_t);
begin
  undefine state.map[map_index(block_number[b] * BLOCK)];
  undefine block_owner[b];
  undefine block_number[b];
  block_return := block_return + 1;
end;

procedure write_new(copy: copy_t; var state: qp_state_t);
var e: entry_t;
    found: boolean;
    index: map_index_t;
begin
  assert !state.failed "commit copy after the error marker";
  assert state.next = copy.psn "commit copies out of order";

  -- in-flight entry
  found := false;
  for candidate: entry_t do
    if !found & !entries[candidate].valid then
      found := true;
      e := candidate;
    end;
  end;
  assert found "credited commit finds no entry";
  entries[e].valid := true;
  entries[e].qp := copy.qp;
  entries[e].psn := copy.psn;
  entries[e].generation := 1 - entries[e].generation;
  entries[e].attempt := 0;
  link_timer(e);
  state.slot[copy.psn] := e;
  state.sacked[copy.psn] := false;
  freed[copy.qp][copy.psn] := false;

  -- block
  index := map_index(copy.psn);
  if copy.new_block then
    found := false;
    for b: block_t do
      if !found & isundefined(block_owner[b]) then
        found := true;
        assert isundefined(state.map[index]) "block map slot already taken";
        block_owner[b] := copy.qp;
        block_number[b] := block_of(copy.psn);
        state.map[index] := b;
      end;
    end;
    assert found "credited commit finds no block";
  else
    assert !isundefined(state.map[index]) "commit without its block";
    assert block_number[state.map[index]] = block_of(copy.psn) "commit into another block";
  end;
  state.next := step(copy.psn, 1);
end;

procedure write_retransmit(copy: copy_t);
var e: entry_t;
begin
  e := copy.entry;
  if entries[e].valid & entries[e].generation = copy.generation then
    assert entries[e].qp = copy.qp & entries[e].psn = copy.psn
      "retransmit write-back lands on another packet";
    assert entries[e].attempt < copy.attempt "retransmit write-back goes backwards";
    entries[e].attempt := copy.attempt;
    link_timer(e);
  end;
end;

procedure write_release(copy: copy_t; var state: qp_state_t);
var index: map_index_t;
begin
  index := map_index(copy.psn);
  assert state.cack = copy.psn & state.next = copy.psn "release of a block in use";
  assert !isundefined(state.map[index]) "release of a block not held";
  free_block(state.map[index], state);
end;

procedure release_qp(q: qp_t; var state: qp_state_t);
begin
  for e: entry_t do
    if entries[e].valid & entries[e].qp = q then
      entries[e].valid := false;
      undefine entries[e].qp;
      undefine entries[e].psn;
      undefine entries[e].attempt;
      entry_return := entry_return + 1;
    end;
  end;
  for b: block_t do
    if !isundefined(block_owner[b]) then
      if block_owner[b] = q then
        free_block(b, state);
      end;
    end;
  end;
  undefine state;
  state.failed := true;
end;

procedure write_marker(q: qp_t; var state: qp_state_t);
begin
  release_qp(q, state);

  -- nothing of a failed qp is used again
  undefine sched_next[q];
  undefine sched_edge[q];
  undefine sched_has_block[q];
  for p: psn_t do
    freed[q][p] := true;
  end;
end;

procedure write_sack(sack: sack_t; var state: qp_state_t);
var p: psn_t;
begin
  if state.failed then
    return;
  end;
  if before(state.next, sack.cack) then
    error "sack beyond the recorded psn";
  end;

  -- cumulative ack
  if before(state.cack, sack.cack) then
    while state.cack != sack.cack do
      if !state.sacked[state.cack] then
        free_psn(sack.qp, state.cack, state);
      end;
      undefine state.sacked[state.cack];
      state.cack := step(state.cack, 1);
    end;
  end;

  -- selective bit
  p := step(sack.cack, 1);
  if sack.selective & !before(p, state.cack) & before(p, state.next) then
    if !state.sacked[p] then
      state.sacked[p] := true;
      free_psn(sack.qp, p, state);
    end;
  end;

  -- blocks passed by the cumulative ack
  for index: map_index_t do
    if !isundefined(state.map[index]) then
      if before(step(block_number[state.map[index]] * BLOCK, BLOCK - 1), state.cack) then
        free_block(state.map[index], state);
      end;
    end;
  end;

  -- edge event and idle release request, repeated on every sack that finds
  -- the qp idle with its block
  sched_edge[sack.qp] := edge_of(sched_edge[sack.qp], state.cack);
  if state.cack = state.next & !isundefined(state.map[map_index(state.cack)]) then
    sched_release[sack.qp] := state.cack;
  end;
end;

procedure write_timer(e: entry_t; snapshot: entry_state_t; var state: qp_state_t);
var q: qp_t;
begin
  q := snapshot.qp;
  if state.failed | isundefined(state.slot[snapshot.psn]) then
    return;
  end;
  if state.slot[snapshot.psn] != e then
    return;
  end;
  if snapshot.attempt = RETRY_LIMIT then
    sched_error_event[q] := true;
  elsif isundefined(sched_retransmit[q].psn) then
    sched_retransmit[q].psn := snapshot.psn;
    sched_retransmit[q].entry := e;
    sched_retransmit[q].generation := snapshot.generation;
    sched_retransmit[q].attempt := snapshot.attempt + 1;
  else
    -- retransmit queue busy, so the wheel takes the node again later
    link_timer(e);
  end;
end;

procedure tracker_write();
var state: qp_state_t;
    q: qp_t;
begin
  if !isundefined(write_operation.kind) then
    q := write_operation.qp;
    state := write_state;
    switch write_operation.kind
    case COPY:
      switch write_operation.copy.kind
      case NEW:
        write_new(write_operation.copy, state);
      case RETRANSMIT:
        write_retransmit(write_operation.copy);
      case RELEASE:
        write_release(write_operation.copy, state);
      case MARKER:
        write_marker(q, state);
      end;
    case SACK:
      write_sack(write_operation.sack, state);
    case TIMER:
      write_timer(write_operation.entry, write_entry, state);
    end;
    qp_ram[q] := state;
    undefine write_operation;
    undefine write_state;
    undefine write_entry;
  end;
end;

-- tracker read stage

-- The port takes an expiry first, then a commit copy, then a sack. The
-- engine serves its sources round robin, which bounds an expiry's wait to a
-- few operations. With an unbounded wait an entry can be reallocated until
-- a stale expiry's generation matches again.
function source_ready(source: source_t; copy_ready: boolean): boolean;
begin
  switch source
  case FROM_TIMER:
    return !isundefined(timer_input.entry);
  case FROM_COPY:
    return isundefined(timer_input.entry) & copy_ready;
  case FROM_SACK:
    return isundefined(timer_input.entry) & !copy_ready & !isundefined(sack_input.qp);
  else
    return isundefined(timer_input.entry) & !copy_ready & isundefined(sack_input.qp);
  end;
end;

procedure tracker_read(source: source_t);
var copy: copy_t;
    e: entry_t;
begin
  undefine write_operation;
  switch source
  case FROM_TIMER:
    -- an expiry for an earlier owner of the entry is dropped
    e := timer_input.entry;
    if entries[e].valid & entries[e].generation = timer_input.generation then
      write_operation.kind := TIMER;
      write_operation.qp := entries[e].qp;
      write_operation.entry := e;
      write_entry := entries[e];
    end;
    undefine timer_input;
  case FROM_COPY:
    pop_copy(copy);
    write_operation.kind := COPY;
    write_operation.qp := copy.qp;
    write_operation.copy := copy;
  case FROM_SACK:
    write_operation.kind := SACK;
    write_operation.qp := sack_input.qp;
    write_operation.sack := sack_input;
    undefine sack_input;
  end;

  -- The write-back of this cycle is already in qp_ram, which is the
  -- forwarding of the newest value to an operation on the same qp.
  if !isundefined(write_operation.kind) then
    write_state := qp_ram[write_operation.qp];
  end;
end;

startstate "reset"
begin
  for q: qp_t do
    sched_next[q] := 0;
    sched_edge[q] := MPR;
    sched_has_block[q] := false;
    sched_closed[q] := false;
    undefine sched_retransmit[q];
    undefine sched_release[q];
    sched_error_event[q] := false;
    undefine qp_ram[q];
    qp_ram[q].cack := 0;
    qp_ram[q].next := 0;
    qp_ram[q].failed := false;
    for p: psn_t do
      freed[q][p] := true;
    end;
  end;
  sched_entry_credits := ENTRIES;
  sched_block_credits := BLOCKS;
  undefine copies;
  copy_count := 0;
  for e: entry_t do
    undefine entries[e];
    entries[e].valid := false;
    entries[e].generation := 0;
    timer_node[e].linked := false;
  end;
  undefine block_owner;
  undefine block_number;
  undefine write_operation;
  undefine write_state;
  undefine write_entry;
  entry_return := 0;
  block_return := 0;
  undefine sack_input;
  undefine timer_input;
end;

-- state normalization

procedure rotate(var p: psn_t; amount: psn_t);
begin
  if !isundefined(p) then
    p := step(p, amount);
  end;
end;

procedure rotate_state(var state: qp_state_t; amount: psn_t);
var sacked: array [psn_t] of boolean;
    slot: array [psn_t] of entry_t;
    map: array [map_index_t] of block_t;
begin
  rotate(state.cack, amount);
  rotate(state.next, amount);
  sacked := state.sacked;
  slot := state.slot;
  map := state.map;
  undefine state.sacked;
  undefine state.slot;
  undefine state.map;
  for p: psn_t do
    if !isundefined(sacked[p]) then
      state.sacked[step(p, amount)] := sacked[p];
    end;
    if !isundefined(slot[p]) then
      state.slot[step(p, amount)] := slot[p];
    end;
  end;
  for index: map_index_t do
    if !isundefined(map[index]) then
      state.map[map_index(step(index * BLOCK, amount))] := map[index];
    end;
  end;
end;

-- Rotating every psn of one qp by a whole number of blocks gives an
-- equivalent state, so each qp is stored with its cumulative ack in the
-- first block. Block numbers and map slots move with it.
procedure normalize_qp(q: qp_t);
var amount: psn_t;
    was_freed: array [psn_t] of boolean;
begin
  if !qp_ram[q].failed & qp_ram[q].cack >= BLOCK then
    amount := PSN_SPACE - (qp_ram[q].cack - qp_ram[q].cack % BLOCK);

    rotate(sched_next[q], amount);
    rotate(sched_edge[q], amount);
    rotate(sched_retransmit[q].psn, amount);
    rotate(sched_release[q], amount);
    for index: copy_index_t do
      if !isundefined(copies[index].kind) then
        if copies[index].qp = q then
          rotate(copies[index].psn, amount);
        end;
      end;
    end;
    if !isundefined(write_operation.kind) then
      if write_operation.qp = q then
        rotate(write_operation.copy.psn, amount);
        rotate(write_operation.sack.cack, amount);
        rotate_state(write_state, amount);
      end;
    end;
    if !isundefined(write_entry.qp) then
      if write_entry.qp = q then
        rotate(write_entry.psn, amount);
      end;
    end;
    if !isundefined(sack_input.qp) then
      if sack_input.qp = q then
        rotate(sack_input.cack, amount);
      end;
    end;
    rotate_state(qp_ram[q], amount);
    for e: entry_t do
      if entries[e].valid then
        if entries[e].qp = q then
          rotate(entries[e].psn, amount);
        end;
      end;
    end;
    for b: block_t do
      if !isundefined(block_owner[b]) then
        if block_owner[b] = q then
          block_number[b] := block_of(step(block_number[b] * BLOCK, amount));
        end;
      end;
    end;
    was_freed := freed[q];
    for p: psn_t do
      freed[q][step(p, amount)] := was_freed[p];
    end;
  end;
end;

-- one clock

ruleset q: qp_t do
  ruleset action: scheduler_action_t do
    ruleset source: source_t do
      rule "clock"
        (action = IDLE & !retransmit_ready() | action = SEND & can_send(q)
         | action = RESEND & can_resend(q))
        & source_ready(source, copy_count > 0)
      ==>
      begin
        -- a commit copy reaches the tracker a cycle after the commit at the earliest
        scheduler_step(q, action);
        tracker_write();
        tracker_read(source);
        for r: qp_t do
          normalize_qp(r);
        end;
      end;
    end;
  end;
end;

-- inputs

ruleset q: qp_t do
  ruleset offset: sack_offset_t do
    ruleset selective: boolean do
      rule "sack arrives"
        isundefined(sack_input.qp) & !qp_ram[q].failed
        & offset <= distance(qp_ram[q].cack, qp_ram[q].next)
      ==>
      begin
        sack_input.qp := q;
        sack_input.cack := step(qp_ram[q].cack, offset);
        sack_input.selective := selective;
      end;
    end;
  end;
end;

ruleset e: entry_t do
  rule "per-packet timer reached"
    isundefined(timer_input.entry) & timer_node[e].linked
  ==>
  begin
    timer_input.entry := e;
    timer_input.generation := timer_node[e].generation;
    timer_node[e].linked := false;
    undefine timer_node[e].generation;
  end;
end;

-- properties

invariant "entry owned by one psn"
  forall e: entry_t do
    entries[e].valid ->
      (!qp_ram[entries[e].qp].failed
       & !isundefined(qp_ram[entries[e].qp].slot[entries[e].psn])
       & qp_ram[entries[e].qp].slot[entries[e].psn] = e)
  end;

invariant "slot names its own entry"
  forall q: qp_t do
    forall p: psn_t do
      !isundefined(qp_ram[q].slot[p]) ->
        (entries[qp_ram[q].slot[p]].valid
         & entries[qp_ram[q].slot[p]].qp = q
         & entries[qp_ram[q].slot[p]].psn = p)
    end
  end;

invariant "block owned by one qp"
  forall b: block_t do
    !isundefined(block_owner[b]) ->
      (!isundefined(qp_ram[block_owner[b]].map[map_index(block_number[b] * BLOCK)])
       & qp_ram[block_owner[b]].map[map_index(block_number[b] * BLOCK)] = b)
  end;

invariant "map names an owned block"
  forall q: qp_t do
    forall index: map_index_t do
      !isundefined(qp_ram[q].map[index]) ->
        (!isundefined(block_owner[qp_ram[q].map[index]])
         & block_owner[qp_ram[q].map[index]] = q)
    end
  end;

function credits_in_copies(new_block_only: boolean): 0..COPY_DEPTH + 1;
var count: 0..COPY_DEPTH + 1;
begin
  count := 0;
  for index: copy_index_t do
    if index < copy_count then
      if copies[index].kind = NEW & (!new_block_only | copies[index].new_block) then
        count := count + 1;
      end;
    end;
  end;
  if !isundefined(write_operation.kind) then
    if write_operation.kind = COPY then
      if write_operation.copy.kind = NEW
         & (!new_block_only | write_operation.copy.new_block) then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function entries_held(): 0..ENTRIES;
var count: 0..ENTRIES;
begin
  count := 0;
  for e: entry_t do
    if entries[e].valid then
      count := count + 1;
    end;
  end;
  return count;
end;

function blocks_held(): 0..BLOCKS;
var count: 0..BLOCKS;
begin
  count := 0;
  for b: block_t do
    if !isundefined(block_owner[b]) then
      count := count + 1;
    end;
  end;
  return count;
end;

invariant "entry credits conserved"
  sched_entry_credits + entry_return + credits_in_copies(false) + entries_held() = ENTRIES;

invariant "block credits conserved"
  sched_block_credits + block_return + credits_in_copies(true) + blocks_held() = BLOCKS;

liveness "quiescent with every credit home"
  copy_count = 0 & isundefined(write_operation.kind)
  & isundefined(sack_input.qp) & isundefined(timer_input.entry)
  & sched_entry_credits = ENTRIES & sched_block_credits = BLOCKS
  & forall q: qp_t do
      isundefined(sched_retransmit[q].psn) & isundefined(sched_release[q])
      & !sched_error_event[q]
    end;

cover "retransmit write-back to a freed entry"
  !isundefined(write_operation.kind) & write_operation.kind = COPY
  & write_operation.copy.kind = RETRANSMIT
  & !entries[write_operation.copy.entry].valid;

cover "retransmit write-back to a reused entry"
  !isundefined(write_operation.kind) & write_operation.kind = COPY
  & write_operation.copy.kind = RETRANSMIT
  & entries[write_operation.copy.entry].valid
  & (entries[write_operation.copy.entry].qp != write_operation.copy.qp
     | entries[write_operation.copy.entry].psn != write_operation.copy.psn);

cover "release request racing a commit"
  exists r: qp_t do
    !isundefined(sched_release[r]) & sched_next[r] != sched_release[r]
  end;

cover "commit ahead of its qp marker"
  copy_count > 0 & copies[0].kind = NEW & sched_closed[copies[0].qp];

cover "back-to-back sacks on one qp"
  !isundefined(write_operation.kind) & write_operation.kind = SACK
  & !isundefined(sack_input.qp) & sack_input.qp = write_operation.qp
  & copy_count = 0;
