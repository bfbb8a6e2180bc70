-- delivery protocol between one requester and one responder

const
  PSN_SPACE: 16;
  PSN_HALF: 8;
  BLOCK: 2;
  MPR_MIN: 2;
  MPR_MAX: 4;
  MESSAGE: 2;
  SPAN_LIMIT: 5;
  NORMAL_DONE: 12;
  SEQ_SPACE: 4;
  SEQ_HALF: 2;
  RETRY_LIMIT: 1;
  WRITE_DEPTH: 1;
  FAULT_LIMIT: 1;
  REQUEST_SLOTS: 2;
  REPLY_SLOTS: 2;
  BLOCKS: 8;
  RUN_LIMIT: 2;
  PATHS: 2;
  ROTATE_EVERY: 2;
  CHECK_LOST_REPORT: false;

type
  psn_t: 0..PSN_SPACE - 1;
  seq_t: 0..SEQ_SPACE - 1;
  mpr_t: MPR_MIN..MPR_MAX;
  attempt_t: 0..RETRY_LIMIT;
  bit_t: 0..BLOCK - 1;
  block_t: 0..BLOCKS - 1;
  run_t: 0..RUN_LIMIT - 1;
  path_t: 0..PATHS - 1;
  turn_t: 0..ROTATE_EVERY - 1;
  write_index_t: 0..WRITE_DEPTH - 1;
  request_slot_t: scalarset(REQUEST_SLOTS);
  reply_slot_t: scalarset(REPLY_SLOTS);

  request_kind_t: enum { DATA, PROBE };
  reply_kind_t: enum { SACK, NACK, NACK_REMOTE };

  request_t: record
    kind: request_kind_t;
    path: path_t;
    psn: psn_t;
    attempt: attempt_t;
  end;

  reply_t: record
    kind: reply_kind_t;
    path: path_t;
    psn: psn_t;
    attempt: attempt_t;
    cack: psn_t;
    placed: psn_t;
    base: psn_t;
    mask: array [bit_t] of boolean;
    mpr: mpr_t;
    seq: seq_t;
  end;

  write_t: record
    psn: psn_t;
    marked: boolean;
    mark_cack: psn_t;
  end;

var
  -- requester
  req_next: psn_t;
  req_cack: psn_t;
  req_placed: psn_t;
  req_done: psn_t;
  req_edge: psn_t;
  req_mpr: mpr_t;
  req_seq: seq_t;
  req_sacked: array [psn_t] of boolean;
  req_attempt: array [psn_t] of attempt_t;
  req_pending: array [psn_t] of boolean;
  req_timeouts: 0..RETRY_LIMIT;
  req_error: boolean;
  req_stop: boolean;

  -- responder
  rsp_cack: psn_t;
  rsp_placed: psn_t;
  rsp_edge: psn_t;
  rsp_mpr: mpr_t;
  rsp_shrunk: boolean;
  rsp_received: array [psn_t] of boolean;
  rsp_pending: array [block_t] of boolean;
  rsp_rotate: run_t;
  rsp_turn: turn_t;
  rsp_writes: array [write_index_t] of write_t;
  rsp_write_count: 0..WRITE_DEPTH;
  rsp_error: boolean;
  rsp_fault: boolean;

  -- fabric
  path_dead: array [path_t] of boolean;
  faults: 0..FAULT_LIMIT;
  request_channel: array [request_slot_t] of request_t;
  reply_channel: array [reply_slot_t] of reply_t;

  -- checker
  placed: array [psn_t] of boolean;
  written: array [psn_t] of boolean;
  completed: array [psn_t] of boolean;
  reported: array [psn_t] of boolean;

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

function seq_newer(old: seq_t; new: seq_t): boolean;
begin
  return (new - old + SEQ_SPACE) % SEQ_SPACE >= 1
    & (new - old + SEQ_SPACE) % SEQ_SPACE < SEQ_HALF;
end;

function block_start(p: psn_t): psn_t;
begin
  return p - p % BLOCK;
end;

function edge_of(edge: psn_t; cack: psn_t; mpr: mpr_t): psn_t;
var candidate: psn_t;
begin
  candidate := step(block_start(cack), mpr);
  if before(edge, candidate) then
    return candidate;
  end;
  return edge;
end;

function block_of(p: psn_t): block_t;
begin
  return p / BLOCK;
end;

-- The run holds the cumulative ack's block and every block up to the
-- highest arrival above it.
function run_length(): 0..RUN_LIMIT;
var length: 0..RUN_LIMIT;
begin
  length := 0;
  for p: psn_t do
    if !isundefined(rsp_received[p]) then
      assert distance(block_start(rsp_cack), p) < RUN_LIMIT * BLOCK "arrival beyond the run";
      if distance(block_start(rsp_cack), p) / BLOCK + 1 > length then
        length := distance(block_start(rsp_cack), p) / BLOCK + 1;
      end;
    end;
  end;
  return length;
end;

function mask_clear(): boolean;
begin
  return forall b: block_t do isundefined(rsp_pending[b]) end;
end;

function peer_dead(): boolean;
begin
  return forall path: path_t do path_dead[path] end;
end;

function is_last(p: psn_t): boolean;
begin
  return p % MESSAGE = MESSAGE - 1;
end;

-- fabric

function request_room(): boolean;
begin
  return exists slot: request_slot_t do isundefined(request_channel[slot].kind) end;
end;

function reply_room(): boolean;
begin
  return exists slot: reply_slot_t do isundefined(reply_channel[slot].kind) end;
end;

-- Timers expire once nothing is in flight and the mask is clear, because
-- the coalescing timeout is the shortest. A per-packet timer may also
-- expire early while its own request is still in the fabric, and that
-- counts against the fault budget.
function quiet(): boolean;
begin
  return rsp_write_count = 0 & mask_clear()
    & forall slot: request_slot_t do isundefined(request_channel[slot].kind) end
    & forall slot: reply_slot_t do isundefined(reply_channel[slot].kind) end;
end;

function in_fabric(p: psn_t): boolean;
begin
  return exists slot: request_slot_t do
    !isundefined(request_channel[slot].kind)
    & request_channel[slot].kind = DATA & request_channel[slot].psn = p
  end;
end;

procedure count_expiry();
begin
  if !quiet() then
    faults := faults + 1;
  end;
end;

-- Senders wait for room, so the fabric loses nothing except through the
-- fault budget and a failed path.
procedure send_request(message: request_t);
var sent: boolean;
begin
  sent := path_dead[message.path];
  for slot: request_slot_t do
    if !sent & isundefined(request_channel[slot].kind) then
      request_channel[slot] := message;
      sent := true;
    end;
  end;
  assert sent "request fabric full";
end;

-- Replies take a path that is up, as the responder's control frames take
-- only planes whose link is up. The lowest such path stands for the choice.
procedure send_reply(message: reply_t);
var sent: boolean;
    routed: reply_t;
begin
  routed := message;
  routed.path := 0;
  if path_dead[0] then
    routed.path := PATHS - 1;
  end;
  sent := peer_dead();
  for slot: reply_slot_t do
    if !sent & isundefined(reply_channel[slot].kind) then
      reply_channel[slot] := routed;
      sent := true;
    end;
  end;
  assert sent "reply fabric full";
end;

-- Requests and replies older than half the psn space leave the fabric, so
-- serial comparisons stay exact. Called each time req_next moves.
procedure age_fabric();
var oldest: psn_t;
begin
  oldest := step(req_next, -PSN_HALF);
  for slot: request_slot_t do
    if !isundefined(request_channel[slot].kind) then
      if request_channel[slot].kind = DATA & request_channel[slot].psn = oldest then
        undefine request_channel[slot];
      end;
    end;
  end;
  for slot: reply_slot_t do
    if !isundefined(reply_channel[slot].kind) then
      if reply_channel[slot].kind = SACK then
        if reply_channel[slot].placed = oldest then
          undefine reply_channel[slot];
        end;
      elsif reply_channel[slot].psn = oldest then
        undefine reply_channel[slot];
      end;
    end;
  end;
end;

-- state normalization

procedure rotate(var p: psn_t; amount: psn_t);
begin
  if !isundefined(p) then
    p := step(p, amount);
  end;
end;

-- Rotating every psn by an even amount gives an equivalent state, so states
-- are stored with the oldest incomplete message at NORMAL_DONE. At 12, any
-- span of more than four psns crosses the wrap from 15 to 0.
procedure normalize_psn();
var amount: psn_t;
    q: psn_t;
    sacked: array [psn_t] of boolean;
    attempt: array [psn_t] of attempt_t;
    pending: array [psn_t] of boolean;
    received: array [psn_t] of boolean;
    was_placed: array [psn_t] of boolean;
    was_written: array [psn_t] of boolean;
    was_completed: array [psn_t] of boolean;
    was_reported: array [psn_t] of boolean;
    blocks: array [block_t] of boolean;
begin
  amount := distance(req_done, NORMAL_DONE);
  if amount != 0 then
    sacked := req_sacked;
    attempt := req_attempt;
    pending := req_pending;
    received := rsp_received;
    was_reported := reported;
    blocks := rsp_pending;
    was_placed := placed;
    was_written := written;
    was_completed := completed;
    undefine req_sacked;
    undefine req_attempt;
    undefine req_pending;
    undefine rsp_received;
    undefine reported;
    undefine rsp_pending;
    for b: block_t do
      if !isundefined(blocks[b]) then
        rsp_pending[block_of(step(b * BLOCK, amount))] := blocks[b];
      end;
    end;
    for p: psn_t do
      q := step(p, amount);
      if !isundefined(sacked[p]) then
        req_sacked[q] := sacked[p];
      end;
      if !isundefined(attempt[p]) then
        req_attempt[q] := attempt[p];
      end;
      if !isundefined(pending[p]) then
        req_pending[q] := pending[p];
      end;
      if !isundefined(received[p]) then
        rsp_received[q] := received[p];
      end;
      if !isundefined(was_reported[p]) then
        reported[q] := was_reported[p];
      end;
      placed[q] := was_placed[p];
      written[q] := was_written[p];
      completed[q] := was_completed[p];
    end;

    rotate(req_next, amount);
    rotate(req_cack, amount);
    rotate(req_placed, amount);
    rotate(req_done, amount);
    rotate(req_edge, amount);
    rotate(rsp_cack, amount);
    rotate(rsp_placed, amount);
    rotate(rsp_edge, amount);
    for index: write_index_t do
      rotate(rsp_writes[index].psn, amount);
      rotate(rsp_writes[index].mark_cack, amount);
    end;
    for slot: request_slot_t do
      rotate(request_channel[slot].psn, amount);
    end;
    for slot: reply_slot_t do
      rotate(reply_channel[slot].psn, amount);
      rotate(reply_channel[slot].cack, amount);
      rotate(reply_channel[slot].placed, amount);
      rotate(reply_channel[slot].base, amount);
    end;
  end;
end;

-- requester

-- After the requester's qp error the model stops, to keep the state count
-- down, so requests still in flight are not followed to the responder.
procedure requester_error();
begin
  undefine req_next;
  undefine req_cack;
  undefine req_placed;
  undefine req_done;
  undefine req_edge;
  undefine req_mpr;
  undefine req_seq;
  undefine req_sacked;
  undefine req_attempt;
  undefine req_pending;
  undefine req_timeouts;
  undefine req_stop;
  undefine rsp_cack;
  undefine rsp_placed;
  undefine rsp_edge;
  undefine rsp_mpr;
  undefine rsp_shrunk;
  undefine rsp_received;
  undefine rsp_pending;
  undefine rsp_rotate;
  undefine rsp_turn;
  undefine reported;
  undefine rsp_writes;
  undefine rsp_write_count;
  undefine rsp_error;
  undefine rsp_fault;
  undefine path_dead;
  undefine faults;
  undefine request_channel;
  undefine reply_channel;
  undefine placed;
  undefine written;
  undefine completed;
  req_error := true;
end;

procedure send_data(p: psn_t; attempt: attempt_t);
var message: request_t;
begin
  assert before(p, req_edge) "psn at or beyond the requester edge";
  assert before(p, rsp_cack) | before(p, rsp_edge) "psn at or beyond the responder edge";
  assert distance(req_cack, p) < MPR_MAX "psn at or beyond cumulative ack plus largest mpr";
  -- packets alternate over the paths, and a retransmit takes the other one
  message.kind := DATA;
  message.path := (p + attempt) % PATHS;
  message.psn := p;
  message.attempt := attempt;
  send_request(message);
end;

procedure send_probe();
var message: request_t;
begin
  undefine message;
  message.kind := PROBE;
  message.path := req_timeouts % PATHS;
  send_request(message);
end;

procedure send_retransmit(p: psn_t);
begin
  undefine req_pending[p];
  if req_attempt[p] = RETRY_LIMIT then
    requester_error();
  else
    req_attempt[p] := req_attempt[p] + 1;
    send_data(p, req_attempt[p]);
  end;
end;

procedure schedule_retransmit(p: psn_t);
begin
  if request_room() then
    send_retransmit(p);
  else
    req_pending[p] := true;
  end;
end;

procedure free_entry(p: psn_t);
begin
  undefine req_attempt[p];
  undefine req_pending[p];
end;

procedure complete_messages();
var p: psn_t;
    last: psn_t;
    found: boolean;
    scanning: boolean;
begin
  scanning := true;
  while scanning do
    found := false;
    p := req_done;
    while !found & p != req_next do
      if is_last(p) then
        found := true;
        last := p;
      else
        p := step(p, 1);
      end;
    end;
    if found & before(last, req_placed) then
      p := req_done;
      while p != step(last, 1) do
        assert written[p] "success completion for data not in memory";
        assert !completed[p] "message completed twice";
        completed[p] := true;
        p := step(p, 1);
      end;
      req_done := step(last, 1);
    else
      scanning := false;
    end;
  end;
end;

function ack_timer_armed(): boolean;
begin
  return req_cack != req_next | req_placed != req_next;
end;

procedure receive_sack(message: reply_t);
var p: psn_t;
    progress: boolean;
    newest: boolean;
begin
  if distance(message.cack, req_next) >= PSN_HALF then
    error "sack acknowledges a psn never sent";
  end;
  if distance(message.placed, message.cack) >= PSN_HALF then
    error "sack placed-through ahead of its cumulative ack";
  end;
  progress := false;
  newest := seq_newer(req_seq, message.seq);

  -- cumulative ack
  if before(req_cack, message.cack) then
    while req_cack != message.cack do
      undefine req_sacked[req_cack];
      free_entry(req_cack);
      req_cack := step(req_cack, 1);
    end;
    progress := true;

    -- A sack that moves the cumulative ack is newer than every sack applied
    -- so far, even when its sequence number has wrapped past half the space.
    newest := true;
  end;

  -- bitmask
  -- Bits at or above the cumulative ack apply from any sack, stale or
  -- reordered, because received state only grows.
  for index: bit_t do
    if message.mask[index] then
      p := step(message.base, index);
      if !before(p, req_next) then
        error "sack bit for a psn never sent";
      end;
      if !before(p, req_cack) & !req_sacked[p] then
        req_sacked[p] := true;
        free_entry(p);
      end;
    end;
  end;

  -- window fields
  if newest then
    req_seq := message.seq;
    req_mpr := message.mpr;
  end;
  req_edge := edge_of(req_edge, req_cack, req_mpr);

  -- placed-through
  if before(req_placed, message.placed) then
    req_placed := message.placed;
    progress := true;
    complete_messages();
  end;

  if progress then
    req_timeouts := 0;
  end;
  normalize_psn();
end;

procedure receive_nack(message: reply_t);
var p: psn_t;
begin
  p := message.psn;
  if !before(p, req_next) then
    error "nack for a psn never sent";
  end;

  -- A remote error is applied by psn against the placed-through psn,
  -- because its entry is usually freed by the cumulative ack already.
  if message.kind = NACK_REMOTE then
    if before(p, req_placed) then
      error "remote error for a psn already placed";
    end;
    requester_error();
    return;
  end;

  if before(p, req_cack) then
    return;
  end;
  if req_sacked[p] then
    return;
  end;
  if message.attempt > req_attempt[p] then
    error "nack for an attempt never sent";
  end;
  if message.attempt = req_attempt[p] & isundefined(req_pending[p]) then
    schedule_retransmit(p);
  end;
end;

-- responder

-- The rotation pointer and the count of sacks toward the next rotation turn
-- matter only while the run holds both blocks, so they are kept only then.
procedure fix_rotation();
begin
  if run_length() < RUN_LIMIT then
    undefine rsp_rotate;
    undefine rsp_turn;
  elsif isundefined(rsp_rotate) then
    rsp_rotate := 0;
    rsp_turn := 0;
  end;
end;

-- The model's pending mask is indexed by absolute block, so a freed block
-- must lose its bit here or it would be read again one lap later.
procedure release_blocks();
begin
  for b: block_t do
    if before(b * BLOCK, block_start(rsp_cack)) then
      undefine rsp_pending[b];
    end;
  end;

  -- idle release
  if forall p: psn_t do isundefined(rsp_received[p]) end then
    undefine rsp_pending;
  end;
  fix_rotation();
end;

-- A sack reports one block: the lowest pending one at or above the
-- cumulative ack's block, or else the next block of the run in rotation.
-- Every fourth sack takes the rotation block even while blocks are pending;
-- the model rotates on every second to keep its state count down.
procedure send_sack();
var message: reply_t;
    base: psn_t;
    found: boolean;
    turn: boolean;
    p: psn_t;
begin
  -- Sequence numbers are stored relative to the responder's own, which
  -- stays 0, so older ones move back by one on every sack.
  req_seq := (req_seq - 1 + SEQ_SPACE) % SEQ_SPACE;
  for slot: reply_slot_t do
    if !isundefined(reply_channel[slot].kind) then
      if reply_channel[slot].kind = SACK then
        reply_channel[slot].seq := (reply_channel[slot].seq - 1 + SEQ_SPACE) % SEQ_SPACE;
        if reply_channel[slot].seq = SEQ_SPACE - SEQ_HALF then
          undefine reply_channel[slot];
        end;
      end;
    end;
  end;

  undefine message;
  message.kind := SACK;
  message.cack := rsp_cack;
  message.placed := rsp_placed;
  found := false;
  turn := !isundefined(rsp_turn) & rsp_turn = ROTATE_EVERY - 1;
  if !isundefined(rsp_turn) then
    rsp_turn := (rsp_turn + 1) % ROTATE_EVERY;
  end;
  for index: run_t do
    if !found & !turn then
      base := step(block_start(rsp_cack), index * BLOCK);
      if !isundefined(rsp_pending[block_of(base)]) then
        found := true;
        undefine rsp_pending[block_of(base)];
      end;
    end;
  end;
  if !found then
    base := block_start(rsp_cack);
    if !isundefined(rsp_rotate) then
      base := step(base, rsp_rotate * BLOCK);
      rsp_rotate := (rsp_rotate + 1) % RUN_LIMIT;
    end;
    undefine rsp_pending[block_of(base)];
  end;
  -- The model counts toward the next turn only while blocks stay pending,
  -- which moves the turn but not the bound, and merges idle states.
  if !isundefined(rsp_turn) & mask_clear() then
    rsp_turn := 0;
  end;
  message.base := base;
  for index: bit_t do
    p := step(base, index);
    message.mask[index] := !isundefined(rsp_received[p]);
    if !isundefined(rsp_received[p]) then
      reported[p] := true;
    end;
  end;
  message.mpr := rsp_mpr;
  message.seq := 0;
  send_reply(message);
end;

-- A probe marks every block that holds a received psn pending before its
-- sack, so the sacks that answer it report them all. The model sends the
-- first here and the rest by the coalescing rule, which runs before any
-- timer because timers wait for a clear mask.
procedure answer_probe();
begin
  for p: psn_t do
    if !isundefined(rsp_received[p]) then
      rsp_pending[block_of(p)] := true;
    end;
  end;
  send_sack();
end;

procedure send_nack(kind: reply_kind_t; p: psn_t; attempt: attempt_t);
var message: reply_t;
begin
  undefine message;
  message.kind := kind;
  message.psn := p;
  message.attempt := attempt;
  send_reply(message);
end;

procedure receive_data(message: request_t; trimmed: boolean);
var p: psn_t;
begin
  p := message.psn;
  if trimmed then
    send_nack(NACK, p, message.attempt);
    return;
  end;

  -- The receive buffer holds the payload of one packet until its placement
  -- write completes, so a packet that finds it taken has no buffer and gets
  -- a resource nack ahead of the duplicate check.
  if rsp_write_count = WRITE_DEPTH then
    send_nack(NACK, p, message.attempt);
    return;
  end;

  -- duplicate
  if before(p, rsp_cack) | !isundefined(rsp_received[p]) then
    assert placed[p] "duplicate of a packet never placed";
    if run_length() > 0 & !before(p, block_start(rsp_cack)) then
      rsp_pending[block_of(p)] := true;
    end;
    send_sack();
    return;
  end;

  -- beyond edge
  if !before(p, rsp_edge) then
    send_nack(NACK, p, message.attempt);
    return;
  end;

  -- new packet
  assert !placed[p] "packet placed twice";
  placed[p] := true;
  rsp_received[p] := true;
  reported[p] := false;
  rsp_pending[block_of(p)] := true;
  rsp_writes[rsp_write_count].psn := p;
  rsp_writes[rsp_write_count].marked := false;
  if p = rsp_cack then
    while !isundefined(rsp_received[rsp_cack]) do
      undefine rsp_received[rsp_cack];
      undefine reported[rsp_cack];
      rsp_cack := step(rsp_cack, 1);
    end;
    rsp_writes[rsp_write_count].marked := true;
    rsp_writes[rsp_write_count].mark_cack := rsp_cack;
  end;
  if rsp_writes[rsp_write_count].marked then
    rsp_write_count := rsp_write_count + 1;
  else
    -- A write that leaves the cumulative ack in place never moves the
    -- placed-through psn, so the model completes it at once.
    written[p] := true;
    undefine rsp_writes[rsp_write_count];
  end;

  release_blocks();

  -- A new arrival waits for the coalescing timer, except one that grants
  -- the larger mpr.
  if rsp_mpr = MPR_MIN & block_start(p) = block_start(step(rsp_edge, -1)) then
    rsp_mpr := MPR_MAX;
    rsp_edge := edge_of(rsp_edge, rsp_cack, rsp_mpr);
    send_sack();
  end;
  rsp_edge := edge_of(rsp_edge, rsp_cack, rsp_mpr);
end;

procedure pop_write();
begin
  for index: write_index_t do
    if index < WRITE_DEPTH - 1 then
      rsp_writes[index] := rsp_writes[index + 1];
    end;
  end;
  undefine rsp_writes[WRITE_DEPTH - 1];
  rsp_write_count := rsp_write_count - 1;
end;

startstate "reset"
begin
  req_next := NORMAL_DONE;
  req_cack := NORMAL_DONE;
  req_placed := NORMAL_DONE;
  req_done := NORMAL_DONE;
  req_mpr := MPR_MAX;
  req_edge := step(NORMAL_DONE, MPR_MAX);
  req_seq := 0;
  undefine req_sacked;
  undefine req_attempt;
  undefine req_pending;
  req_timeouts := 0;
  req_error := false;
  req_stop := false;

  rsp_cack := NORMAL_DONE;
  rsp_placed := NORMAL_DONE;
  rsp_mpr := MPR_MAX;
  rsp_shrunk := false;
  rsp_edge := step(NORMAL_DONE, MPR_MAX);
  undefine rsp_received;
  undefine rsp_pending;
  undefine rsp_rotate;
  undefine rsp_turn;
  undefine reported;
  undefine rsp_writes;
  rsp_write_count := 0;
  rsp_error := false;
  rsp_fault := false;

  for path: path_t do
    path_dead[path] := false;
  end;
  faults := 0;
  undefine request_channel;
  undefine reply_channel;

  -- every psn counts as placed and completed in the lap before the first
  for p: psn_t do
    placed[p] := true;
    written[p] := true;
    completed[p] := true;
  end;
end;

-- requester rules

rule "send new psn"
  !req_error & !req_stop & before(req_next, req_edge)
  & distance(req_done, req_next) < SPAN_LIMIT & request_room()
==>
begin
  placed[req_next] := false;
  written[req_next] := false;
  completed[req_next] := false;
  req_sacked[req_next] := false;
  req_attempt[req_next] := 0;
  send_data(req_next, 0);
  req_next := step(req_next, 1);
  age_fabric();
end;

rule "host stops posting"
  !req_error & !req_stop & req_next % MESSAGE = 0
==>
begin
  req_stop := true;
end;

rule "retransmit oldest pending psn"
  !req_error & request_room()
  & exists p: psn_t do !isundefined(req_pending[p]) end
==>
var p: psn_t;
begin
  p := req_cack;
  while isundefined(req_pending[p]) do
    p := step(p, 1);
  end;
  send_retransmit(p);
end;

-- Every psn below the next one that is not sacked has its own timer, and
-- its expiry is a loss wherever the psn lies in the window.
ruleset p: psn_t do
  rule "per-packet timeout"
    !req_error & !isundefined(req_sacked[p]) & !req_sacked[p]
    & isundefined(req_pending[p])
    & request_room() & (quiet() | faults < FAULT_LIMIT & in_fabric(p))
  ==>
  begin
    if quiet() & placed[p] & !peer_dead() & !rsp_error then
      if !before(p, rsp_cack) & !reported[p] then
        error "received psn never reported";
      end;
      if CHECK_LOST_REPORT then
        error "delivered psn retransmitted after its report was lost";
      end;
    end;
    count_expiry();
    send_retransmit(p);
  end;
end;

rule "ack timeout"
  !req_error & ack_timer_armed() & quiet()
==>
begin
  if req_timeouts = RETRY_LIMIT then
    requester_error();
  else
    req_timeouts := req_timeouts + 1;
    send_probe();
    if req_cack != req_next & isundefined(req_pending[req_cack]) then
      schedule_retransmit(req_cack);
    end;
  end;
end;

-- responder rules

rule "placement write completes"
  !req_error & !rsp_error & rsp_write_count > 0
  & (!rsp_writes[0].marked | reply_room())
==>
begin
  written[rsp_writes[0].psn] := true;
  if rsp_writes[0].marked then
    rsp_placed := rsp_writes[0].mark_cack;
    send_sack();
  end;
  pop_write();
end;

rule "placement write fails"
  !req_error & !rsp_error & !rsp_fault & !peer_dead() & rsp_write_count > 0
  & reply_room()
==>
begin
  rsp_fault := true;
  rsp_error := true;
  send_nack(NACK_REMOTE, rsp_writes[0].psn, 0);
  undefine rsp_writes;
  rsp_write_count := 0;
  undefine rsp_received;
  undefine reported;
  undefine rsp_pending;
  undefine rsp_rotate;
  undefine rsp_turn;
end;

rule "mpr shrink on idle"
  !req_error & !rsp_error & !rsp_shrunk & reply_room()
  & forall p: psn_t do isundefined(rsp_received[p]) end
==>
begin
  rsp_mpr := MPR_MIN;
  rsp_shrunk := true;
  send_sack();
end;

rule "coalescing timer"
  !req_error & !rsp_error & !mask_clear() & reply_room()
==>
begin
  send_sack();
end;

-- fabric rules

ruleset slot: request_slot_t do
  rule "deliver request"
    !req_error & !isundefined(request_channel[slot].kind) & reply_room()
  ==>
  var message: request_t;
  begin
    message := request_channel[slot];
    undefine request_channel[slot];
    if !rsp_error then
      if message.kind = PROBE then
        answer_probe();
      else
        receive_data(message, false);
      end;
    end;
  end;

  rule "deliver request trimmed"
    !req_error & !isundefined(request_channel[slot].kind) & reply_room()
    & faults < FAULT_LIMIT
  ==>
  var message: request_t;
  begin
    faults := faults + 1;
    message := request_channel[slot];
    undefine request_channel[slot];
    if !rsp_error & message.kind = DATA then
      receive_data(message, true);
    end;
  end;

  rule "drop request"
    !req_error & !isundefined(request_channel[slot].kind) & faults < FAULT_LIMIT
  ==>
  begin
    faults := faults + 1;
    undefine request_channel[slot];
  end;
end;

ruleset slot: reply_slot_t do
  rule "deliver reply"
    !req_error & !isundefined(reply_channel[slot].kind)
  ==>
  var message: reply_t;
  begin
    message := reply_channel[slot];
    undefine reply_channel[slot];
    if message.kind = SACK then
      receive_sack(message);
    else
      receive_nack(message);
    end;
  end;

  rule "drop reply"
    !req_error & !isundefined(reply_channel[slot].kind) & faults < FAULT_LIMIT
  ==>
  begin
    faults := faults + 1;
    undefine reply_channel[slot];
  end;
end;

-- One path fails for good and loses what it carries.
ruleset path: path_t do
  rule "path fails"
    !req_error & !rsp_fault & forall other: path_t do !path_dead[other] end
  ==>
  begin
    path_dead[path] := true;
    for slot: request_slot_t do
      if !isundefined(request_channel[slot].kind) then
        if request_channel[slot].path = path then
          undefine request_channel[slot];
        end;
      end;
    end;
    for slot: reply_slot_t do
      if !isundefined(reply_channel[slot].kind) then
        if reply_channel[slot].path = path then
          undefine reply_channel[slot];
        end;
      end;
    end;
  end;
end;

-- Both paths fail together.
rule "peer dies"
  !req_error & !peer_dead() & !rsp_fault
==>
begin
  for path: path_t do
    path_dead[path] := true;
  end;
  undefine request_channel;
  undefine reply_channel;
end;

-- properties

invariant "requester edge within responder edge"
  req_error | !before(rsp_edge, req_edge);

invariant "acknowledgment pointers ordered"
  req_error | (!before(req_cack, req_placed) & !before(req_placed, req_done)
    & !before(req_next, req_cack) & !before(rsp_cack, req_cack)
    & !before(rsp_placed, req_placed) & !before(rsp_cack, rsp_placed));

invariant "pending mask within the run"
  req_error | forall b: block_t do
    isundefined(rsp_pending[b])
    | distance(block_start(rsp_cack), b * BLOCK) < RUN_LIMIT * BLOCK
  end;

liveness "quiescent or qp error"
  req_error | (req_stop & req_done = req_next & mask_clear());

cover "window crosses the wrap"
  !req_error & req_next < req_cack;

cover "last sack lost"
  !req_error & req_cack = req_next & req_placed != req_next
  & rsp_placed = req_next & quiet();

cover "remote error after cumulative ack"
  !req_error & rsp_fault
  & exists slot: reply_slot_t do
    !isundefined(reply_channel[slot].kind) & reply_channel[slot].kind = NACK_REMOTE
    & before(reply_channel[slot].psn, req_cack)
  end;

cover "dead peer with data outstanding"
  !req_error & peer_dead() & req_cack != req_next;

cover "one path failed with data outstanding"
  !req_error & path_dead[0] != path_dead[1] & req_cack != req_next;

cover "shrink with psn beyond new edge"
  !req_error & rsp_mpr = MPR_MIN & req_cack != req_next
  & distance(block_start(rsp_cack), step(req_next, -1)) >= MPR_MIN;

cover "stale sack in flight"
  !req_error
  & exists slot: reply_slot_t do
    !isundefined(reply_channel[slot].kind) & reply_channel[slot].kind = SACK
    & !seq_newer(req_seq, reply_channel[slot].seq)
  end;

cover "sack reports a block above the cumulative ack's block"
  !req_error
  & exists slot: reply_slot_t do
    !isundefined(reply_channel[slot].kind) & reply_channel[slot].kind = SACK
    & reply_channel[slot].base != block_start(reply_channel[slot].cack)
    & exists index: bit_t do reply_channel[slot].mask[index] end
  end;

cover "loss above the cumulative ack"
  !req_error
  & exists p: psn_t do !isundefined(req_pending[p]) & p != req_cack end;

cover "trimmed retransmission"
  !req_error
  & exists slot: reply_slot_t do
    !isundefined(reply_channel[slot].kind) & reply_channel[slot].kind = NACK
    & reply_channel[slot].attempt > 0
  end;
