const
  EPOCHS: 2;            -- epochs after the first marker
  BEATS: 2;             -- beats per epoch, also the largest release count
  QUEUE: 2;             -- ingress FIFO depth
  ROLLBACK_LIMIT: 1;    -- rollbacks without a commit before the controller stops
  RETIRE_THRESHOLD: 2;
  MAX_FAULT: 1;         -- first fault, at any point
  MAX_SECOND: 1;        -- second fault, only during a rollback or resync
  FAULT_CORRUPT: true;  -- fault kinds a run allows
  FAULT_LOST: true;
  FAULT_INSERT: true;
  FAULT_STALL: true;
  FAULT_MUTE: true;
  MAX_READMIT: 1;
  MAX_RESTART: 1;
  START_LIVE: 3;        -- 2 starts with replica 2 retired
  -- Rules that a variant run turns off to show that they are needed
  RULE_FLUSH_ON_REQUEST: true;  -- the rising request flushes the ingress FIFO
  RULE_HOLD_AFTER_ACK: true;    -- discard only until acknowledge rises, then hold
  RULE_RESYNC_RETRY: true;      -- a resync timeout is retried from the other source
  RULE_LONE_HEAD_DISSENT: true; -- with three in sync a lone head is the dissent
  RULE_RESTART_RESYNC: true;    -- a restart resyncs readmitted replicas
  RULE_START_ALIGN: true;       -- before the first commit an older marker is dropped
  RULE_CANCEL: true;            -- a dropped request waits for the replica to see it low

  PERIOD: BEATS + 1;
  LAST: EPOCHS * (BEATS + 1);   -- position of the last marker

type
  replica_t: 0..2;
  position_t: 0..LAST;          -- markers at multiples of PERIOD
  next_t: 0..LAST + 1;
  offset_t: 0..BEATS;
  slot_t: 0..QUEUE - 1;
  epoch_t: 0..EPOCHS;

  beat_t: record
    position: position_t;
    bad: boolean;               -- corrupted or inserted, never equal to another beat
    stale: boolean;             -- checker only, sent before a restore
  end;

  fifo_t: record
    count: 0..QUEUE;
    entry: array [slot_t] of beat_t;
  end;

  mode_t: enum { START, RUN, ROLLBACK, RESYNC, STOPPED };
  handshake_t: enum { IDLE, REQUEST, RELEASE, CANCEL };
  command_t: enum { CMD_ROLLBACK, CMD_RESYNC };
  ingress_mode_t: enum { ACCEPT, SEEK, DISCARD, HOLD };

var
  -- REPLICAS
  next_position: array [replica_t] of next_t;
  restored: array [replica_t] of boolean;      -- restored, acknowledge high
  ack: array [replica_t] of boolean;
  request_seen: array [replica_t] of boolean;  -- request as the replica sees it
  stalled: array [replica_t] of boolean;
  mute: array [replica_t] of boolean;
  wire_valid: array [replica_t] of boolean;
  wire: array [replica_t] of beat_t;           -- undefined when not valid

  -- INGRESS
  fifo: array [replica_t] of fifo_t;
  seek: array [replica_t] of boolean;          -- discard up to the first marker

  -- RECOVERY
  mode: mode_t;
  live: array [replica_t] of boolean;
  in_sync: array [replica_t] of boolean;
  readmit: array [replica_t] of boolean;
  timed_out: array [replica_t] of boolean;
  dissent: array [replica_t] of 0..RETIRE_THRESHOLD;
  handshake: array [replica_t] of handshake_t;
  ack_seen: array [replica_t] of boolean;
  command: array [replica_t] of command_t;    -- undefined when idle
  source: array [replica_t] of replica_t;     -- resync only
  tries: array [replica_t] of 0..2;            -- resync only
  again: array [replica_t] of boolean;         -- re-request once the cancel ends
  committed: boolean;
  epoch: epoch_t;                              -- last committed, undefined before
  rollbacks: 0..ROLLBACK_LIMIT;

  -- EPOCH BUFFER
  write_count: offset_t;                       -- write pointer minus commit pointer
  release_count: offset_t;
  buffer: array [0..BEATS - 1] of position_t;  -- undefined above write_count

  -- FAULTS AND SOFTWARE
  fault_left: 0..MAX_FAULT;
  second_left: 0..MAX_SECOND;
  readmit_left: 0..MAX_READMIT;
  restart_left: 0..MAX_RESTART;

  -- CHECKER STATE
  next_release: next_t;                        -- next beat of the fault-free stream
  faulty: array [replica_t] of boolean;
  fault_count: 0..2;
  started_three: boolean;
  fault_since_rollback: boolean;
  stall_timeout: boolean;                      -- a stall timed out since the last rollback
  lost_at: next_t;                             -- first lost beat, LAST + 1 for none
  lost_by: replica_t;
  after_restart: boolean;
  usable_at_restart: 0..3;

-- STREAM
function is_marker(p: position_t): boolean;
begin
  return p % PERIOD = 0;
end;

function restore_position(e: epoch_t): next_t;
begin
  return e * PERIOD + 1;
end;

function next_beat(p: position_t): next_t;
begin
  if p = LAST then return LAST + 1; end;
  if is_marker(p + 1) then
    if p + 2 > LAST then return LAST + 1; end;
    return p + 2;
  end;
  return p + 1;
end;

-- SETS
function count_live(): 0..3;
var n: 0..3;
begin
  n := 0;
  for r: replica_t do
    if live[r] then n := n + 1; end;
  end;
  return n;
end;

function voting(r: replica_t): boolean;
begin
  return live[r] & in_sync[r];
end;

function head_equal(a: replica_t; b: replica_t): boolean;
begin
  return fifo[a].entry[0].position = fifo[b].entry[0].position &
         !fifo[a].entry[0].bad & !fifo[b].entry[0].bad;
end;

function busy(): boolean;
begin
  return exists r: replica_t do handshake[r] != IDLE end;
end;

function first_source(target: replica_t): replica_t;
var found: replica_t;
begin
  found := target;
  for r: replica_t do
    if r != target & voting(r) & found = target then found := r; end;
  end;
  return found;
end;

function can_fault(): boolean;
begin
  return fault_left > 0 | (second_left > 0 & (mode = ROLLBACK | mode = RESYNC));
end;

procedure use_fault(r: replica_t);
begin
  if fault_left > 0 then
    fault_left := fault_left - 1;
  else
    second_left := second_left - 1;
  end;
  faulty[r] := true;
  fault_count := fault_count + 1;
  fault_since_rollback := true;
end;

-- FIFO
procedure push(r: replica_t; b: beat_t);
begin
  assert fifo[r].count < QUEUE "ingress FIFO overflow";
  fifo[r].entry[fifo[r].count] := b;
  fifo[r].count := fifo[r].count + 1;
end;

procedure pop(r: replica_t);
begin
  for i: slot_t do
    if i + 1 < fifo[r].count then fifo[r].entry[i] := fifo[r].entry[i + 1]; end;
  end;
  fifo[r].count := fifo[r].count - 1;
  undefine fifo[r].entry[fifo[r].count];
end;

procedure flush(r: replica_t);
begin
  fifo[r].count := 0;
  undefine fifo[r].entry;
end;

function ingress_mode(r: replica_t): ingress_mode_t;
begin
  if mode = STOPPED then return HOLD; end;
  if handshake[r] = REQUEST | handshake[r] = CANCEL then return DISCARD; end;
  if handshake[r] = RELEASE then
    if RULE_HOLD_AFTER_ACK then return HOLD; end;
    return DISCARD;
  end;
  if !live[r] | !in_sync[r] then return DISCARD; end;
  if seek[r] then return SEEK; end;
  return ACCEPT;
end;

-- HANDSHAKE END
procedure cancel(r: replica_t; retry: boolean);
begin
  if RULE_CANCEL then
    handshake[r] := CANCEL;
    again[r] := retry;
  elsif retry then
    if RULE_FLUSH_ON_REQUEST then flush(r); end;
  else
    handshake[r] := IDLE;
    tries[r] := 0;
  end;
end;

-- STOP
procedure stop();
begin
  assert fault_count = 2 | stall_timeout "stop with fewer than two faults";
  assert !(after_restart & !fault_since_rollback & !stall_timeout & usable_at_restart >= 2)
    "restart stopped with two usable replicas and no new fault";
  mode := STOPPED;
  for r: replica_t do
    if handshake[r] = REQUEST then
      cancel(r, false);
    end;
    timed_out[r] := false;
  end;
end;

procedure check_live();
begin
  if count_live() < 2 & mode != STOPPED then stop(); end;
end;

procedure retire(r: replica_t);
begin
  if handshake[r] = IDLE then next_position[r] := 0; end;
  live[r] := false;
  in_sync[r] := false;
  readmit[r] := false;
  timed_out[r] := false;
  flush(r);
end;

-- A replica leaves sync on a dissent or a timeout, and its count may retire it
procedure leave_sync(r: replica_t);
begin
  in_sync[r] := false;
  timed_out[r] := false;
  flush(r);
  if dissent[r] + 1 >= RETIRE_THRESHOLD then
    dissent[r] := RETIRE_THRESHOLD;
    retire(r);
  else
    dissent[r] := dissent[r] + 1;
  end;
end;

-- HANDSHAKES
procedure request(r: replica_t; c: command_t; s: replica_t);
begin
  assert handshake[r] = IDLE "request while a handshake is open";
  handshake[r] := REQUEST;
  command[r] := c;
  timed_out[r] := false;
  if c = CMD_RESYNC then
    assert s != r & live[s] "resync without a live source";
    source[r] := s;
    tries[r] := 1;
  end;
  if RULE_FLUSH_ON_REQUEST then flush(r); end;
end;

procedure start_resyncs();
begin
  for r: replica_t do
    if (live[r] & !in_sync[r]) | readmit[r] then
      request(r, CMD_RESYNC, first_source(r));
    end;
  end;
  if busy() then mode := RESYNC; else mode := RUN; end;
end;

-- A rollback ends with the resync of the readmitted replicas from a restored source
procedure resume();
begin
  if !busy() then
    if mode = ROLLBACK & RULE_RESTART_RESYNC & count_live() >= 1 &
       (exists r: replica_t do readmit[r] end) then
      start_resyncs();
    else
      mode := RUN;
    end;
    if mode = RUN then check_live(); end;
  end;
end;

function head_epoch(r: replica_t): epoch_t;
begin
  return fifo[r].entry[0].position / PERIOD;
end;

-- Drop the head and every beat up to the next marker
procedure reseek(r: replica_t);
begin
  pop(r);
  for i: slot_t do
    if fifo[r].count > 0 then
      if !is_marker(fifo[r].entry[0].position) & !fifo[r].entry[0].bad then pop(r); end;
    end;
  end;
  seek[r] := fifo[r].count = 0;
end;

-- Before the first commit the markers carry their epoch. A head of an older epoch than
-- another is dropped, which aligns replicas that are a marker apart.
function start_aligns(): boolean;
begin
  return RULE_START_ALIGN &
    exists a: replica_t do exists b: replica_t do
      voting(a) & voting(b) & fifo[a].count > 0 & fifo[b].count > 0 &
      head_epoch(a) < head_epoch(b)
    end end;
end;

procedure align();
var top: epoch_t;
begin
  top := 0;
  for r: replica_t do
    if voting(r) & fifo[r].count > 0 & head_epoch(r) > top then top := head_epoch(r); end;
  end;
  for r: replica_t do
    if voting(r) & fifo[r].count > 0 & head_epoch(r) < top then reseek(r); end;
  end;
end;

procedure rollback();
begin
  if !committed & start_aligns() then
    align();
    return;
  end;
  assert fault_since_rollback | stall_timeout "split without a new fault";
  if rollbacks = ROLLBACK_LIMIT then
    stop();
    return;
  end;
  rollbacks := rollbacks + 1;
  fault_since_rollback := false;
  stall_timeout := false;
  write_count := 0;
  if !committed then
    for r: replica_t do
      if live[r] then
        flush(r);
        seek[r] := true;
        in_sync[r] := true;
        timed_out[r] := false;
      end;
    end;
    mode := START;
    return;
  end;
  for r: replica_t do
    if live[r] then request(r, CMD_ROLLBACK, r); end;
  end;
  mode := ROLLBACK;
end;

-- EPOCH BUFFER AND COMMIT
procedure commit(p: position_t);
begin
  if committed then
    assert p = restore_position(epoch) + BEATS "commit of an epoch out of order";
    assert write_count = BEATS & release_count = BEATS "commit before every beat was released";
    assert next_release = p + 1 | p = LAST "commit before every beat was released";
  else
    next_release := next_beat(p);
  end;
  committed := true;
  epoch := p / PERIOD;
  write_count := 0;
  release_count := 0;
  undefine buffer;
  rollbacks := 0;
  after_restart := false;
  for r: replica_t do
    if voting(r) & dissent[r] > 0 then dissent[r] := dissent[r] - 1; end;
  end;
  start_resyncs();
end;

procedure agreed_beat(p: position_t; support: 0..3);
begin
  assert support >= 2 "beat released without two in-sync replicas";
  assert write_count < BEATS "epoch overflow";
  if write_count < release_count then
    if buffer[write_count] = p then
      write_count := write_count + 1;
    else
      stop();
    end;
  else
    assert committed "release before the first commit";
    assert next_release = p "beat released twice, out of order or lost";
    buffer[write_count] := p;
    write_count := write_count + 1;
    release_count := release_count + 1;
    next_release := next_beat(p);
  end;
end;

procedure agreed(p: position_t; support: 0..3);
begin
  if is_marker(p) then
    commit(p);
  else
    agreed_beat(p, support);
  end;
end;

-- VOTER
function can_vote(): boolean;
begin
  if mode != RUN & mode != START then return false; end;
  if !(exists r: replica_t do voting(r) & fifo[r].count > 0 end) then return false; end;
  return forall r: replica_t do !voting(r) | fifo[r].count > 0 | timed_out[r] end;
end;

procedure vote();
var in_count: 0..3;
var head_count: 0..3;
var a: replica_t;
var b: replica_t;
var c: replica_t;
var p: position_t;
begin
  in_count := 0;
  head_count := 0;
  for r: replica_t do
    if voting(r) then
      in_count := in_count + 1;
      if fifo[r].count > 0 then
        head_count := head_count + 1;
        assert !fifo[r].entry[0].stale "beat sent before a restore was voted";
      end;
    end;
  end;

  if in_count = 3 & head_count = 3 then
    if head_equal(0, 1) & head_equal(1, 2) then
      p := fifo[0].entry[0].position;
      pop(0); pop(1); pop(2);
      agreed(p, 3);
    elsif head_equal(0, 1) | head_equal(0, 2) | head_equal(1, 2) then
      if head_equal(0, 1) then a := 0; b := 1; c := 2;
      elsif head_equal(0, 2) then a := 0; b := 2; c := 1;
      else a := 1; b := 2; c := 0;
      end;
      p := fifo[a].entry[0].position;
      pop(a); pop(b);
      leave_sync(c);
      agreed(p, 2);
    else
      rollback();
    end;
  elsif in_count = 3 & head_count = 2 then
    for r: replica_t do
      if fifo[r].count = 0 then c := r; end;
    end;
    a := (c + 1) % 3;
    b := (c + 2) % 3;
    if head_equal(a, b) then
      p := fifo[a].entry[0].position;
      pop(a); pop(b);
      leave_sync(c);
      agreed(p, 2);
    else
      rollback();
    end;
  elsif in_count = 3 & head_count = 1 & RULE_LONE_HEAD_DISSENT then
    for r: replica_t do
      if fifo[r].count > 0 then a := r; end;
    end;
    leave_sync(a);
    for r: replica_t do timed_out[r] := false; end;
  elsif in_count = 2 & head_count = 2 then
    for r: replica_t do
      if voting(r) then b := r; end;
    end;
    for r: replica_t do
      if voting(r) & r != b then a := r; end;
    end;
    if head_equal(a, b) then
      p := fifo[a].entry[0].position;
      pop(a); pop(b);
      agreed(p, 2);
    else
      rollback();
    end;
  else
    rollback();
  end;
  if mode != STOPPED then check_live(); end;
end;

startstate
begin
  undefine wire;
  undefine fifo;
  undefine command;
  undefine source;
  undefine epoch;
  undefine buffer;
  for r: replica_t do
    next_position[r] := 0;
    restored[r] := false;
    ack[r] := false;
    request_seen[r] := false;
    again[r] := false;
    stalled[r] := false;
    mute[r] := false;
    wire_valid[r] := false;
    fifo[r].count := 0;
    seek[r] := r < START_LIVE;
    live[r] := r < START_LIVE;
    in_sync[r] := r < START_LIVE;
    readmit[r] := false;
    timed_out[r] := false;
    dissent[r] := 0;
    handshake[r] := IDLE;
    ack_seen[r] := false;
    tries[r] := 0;
    faulty[r] := false;
  end;
  mode := START;
  committed := false;
  rollbacks := 0;
  write_count := 0;
  release_count := 0;
  fault_left := MAX_FAULT;
  second_left := MAX_SECOND;
  readmit_left := MAX_READMIT;
  restart_left := MAX_RESTART;
  next_release := 1;
  fault_since_rollback := false;
  stall_timeout := false;
  after_restart := false;
  usable_at_restart := 0;
  fault_count := 0;
  lost_at := LAST + 1;
  lost_by := 0;
  started_three := START_LIVE = 3;
end;

-- REPLICA
ruleset r: replica_t do
  -- A retired replica is held at the stream start until it is readmitted, because its
  -- beats are discarded anyway and its position would only multiply the states.
  rule "replica sends"
    !restored[r] & !stalled[r] & !wire_valid[r] & next_position[r] <= LAST &
    (live[r] | readmit[r] | handshake[r] != IDLE)
  ==>
  begin
    wire_valid[r] := true;
    wire[r].position := next_position[r];
    wire[r].bad := false;
    wire[r].stale := false;
    next_position[r] := next_position[r] + 1;
  end;

  -- The replica cannot take back a beat it has offered, so it restores only once the
  -- discarding ingress has taken it.
  rule "replica samples request"
    request_seen[r] != (handshake[r] = REQUEST)
  ==>
  begin
    request_seen[r] := handshake[r] = REQUEST;
  end;

  rule "replica restores"
    request_seen[r] & !ack[r] & !restored[r] & !mute[r] & !wire_valid[r] &
    (command[r] = CMD_ROLLBACK | !stalled[source[r]])
  ==>
  begin
    assert handshake[r] = REQUEST | handshake[r] = CANCEL "request seen after the handshake ended";
    next_position[r] := restore_position(epoch);
    stalled[r] := false;
    restored[r] := true;
    ack[r] := true;
    for i: slot_t do
      if i < fifo[r].count then fifo[r].entry[i].stale := true; end;
    end;
  end;

  rule "replica sees request low"
    restored[r] & !request_seen[r]
  ==>
  begin
    restored[r] := false;
    ack[r] := false;
  end;
end;

-- INGRESS
ruleset r: replica_t do
  rule "ingress takes beat"
    wire_valid[r] & ingress_mode(r) != HOLD &
    !(ingress_mode(r) = ACCEPT & fifo[r].count = QUEUE) &
    !(ingress_mode(r) = SEEK & fifo[r].count = QUEUE)
  ==>
  var b: beat_t;
  begin
    b := wire[r];
    wire_valid[r] := false;
    undefine wire[r];
    switch ingress_mode(r)
    case ACCEPT:
      push(r, b);
      timed_out[r] := false;
    case SEEK:
      if is_marker(b.position) | b.bad then
        push(r, b);
        seek[r] := false;
        timed_out[r] := false;
      end;
    else
    end;
  end;
end;

-- VOTER AND SKEW TIMER
rule "voter"
  can_vote()
==>
begin
  vote();
end;

-- A replica times out only when it is stalled or has nothing left to send. A healthy
-- replica is taken to keep within the skew limit. Before the first commit a replica can
-- run to the end of the finite stream while its beats are discarded, which a real stream
-- never does, so the checks count that timeout like a stall.
ruleset r: replica_t do
  rule "skew timeout"
    (mode = RUN | mode = START) & voting(r) & !timed_out[r] & fifo[r].count = 0 &
    !wire_valid[r] & (stalled[r] | next_position[r] > LAST) &
    (exists o: replica_t do o != r & voting(o) & fifo[o].count > 0 end)
  ==>
  begin
    timed_out[r] := true;
    if stalled[r] | !committed then stall_timeout := true; end;
  end;
end;

-- RECOVERY
ruleset r: replica_t do
  rule "controller sees acknowledge change"
    ack[r] != ack_seen[r]
  ==>
  begin
    ack_seen[r] := ack[r];
    if ack[r] then
      assert handshake[r] = REQUEST | handshake[r] = CANCEL "acknowledge rose without a request";
      if handshake[r] = REQUEST then handshake[r] := RELEASE; end;
    elsif handshake[r] = CANCEL then
    else
      assert handshake[r] = RELEASE "acknowledge fell outside a handshake";
      handshake[r] := IDLE;
      in_sync[r] := true;
      timed_out[r] := false;
      if command[r] = CMD_RESYNC then
        live[r] := true;
        readmit[r] := false;
        seek[r] := false;
      end;
      seek[r] := false;
      tries[r] := 0;
      undefine command[r];
      undefine source[r];
      if mode != STOPPED then resume(); end;
    end;
  end;

  -- The acknowledge wins over a timeout in the same cycle, so a replica whose
  -- acknowledge has risen is never timed out.
  rule "acknowledge timeout"
    handshake[r] = REQUEST & !ack[r] &
    (mute[r] | (command[r] = CMD_RESYNC & stalled[source[r]]))
  ==>
  var other: replica_t;
  begin
    if command[r] = CMD_RESYNC & tries[r] = 1 & RULE_RESYNC_RETRY &
       (exists s: replica_t do s != r & s != source[r] & voting(s) end) then
      for s: replica_t do
        if s != r & s != source[r] & voting(s) then other := s; end;
      end;
      source[r] := other;
      tries[r] := 2;
      cancel(r, true);
    else
      assert mute[r] | tries[r] = 2 |
        !(exists s: replica_t do s != r & s != source[r] & voting(s) end)
        "replica retired for a stalled resync source";
      cancel(r, false);
      retire(r);
      check_live();
      if handshake[r] = IDLE & mode != STOPPED then resume(); end;
    end;
  end;

  -- A replica can act on a request in the cycle in which the controller drops it, so a
  -- dropped request waits until the replica has seen it low and its acknowledge is low.
  rule "cancel ends"
    handshake[r] = CANCEL & !request_seen[r] & !ack[r] & !ack_seen[r]
  ==>
  begin
    if again[r] & mode != STOPPED then
      again[r] := false;
      handshake[r] := REQUEST;
      if RULE_FLUSH_ON_REQUEST then flush(r); end;
    else
      again[r] := false;
      handshake[r] := IDLE;
      undefine command[r];
      undefine source[r];
      tries[r] := 0;
      if !live[r] & !readmit[r] then next_position[r] := 0; end;
      if mode != STOPPED then resume(); end;
    end;
  end;
end;

-- SOFTWARE
ruleset r: replica_t do
  rule "software readmits"
    !live[r] & !readmit[r] & readmit_left > 0 & handshake[r] = IDLE
  ==>
  begin
    readmit[r] := true;
    dissent[r] := 0;
    readmit_left := readmit_left - 1;
  end;
end;

-- A restart before the first commit only returns every ingress to its seek, and is left
-- out, because the finite stream of the model can run out before the replicas realign.
rule "software restarts"
  mode = STOPPED & restart_left > 0 & !busy() & count_live() >= 1 & committed
==>
var usable: 0..3;
begin
  restart_left := restart_left - 1;
  rollbacks := 0;
  fault_since_rollback := false;
  stall_timeout := false;
  usable := 0;
  for r: replica_t do
    if (live[r] | readmit[r]) & !mute[r] & !stalled[r] then usable := usable + 1; end;
  end;
  after_restart := true;
  usable_at_restart := usable;
  write_count := 0;
  for r: replica_t do
    if live[r] then
      in_sync[r] := true;
      request(r, CMD_ROLLBACK, r);
    end;
  end;
  mode := ROLLBACK;
end;

-- FAULTS
ruleset r: replica_t do
  rule "fault: corrupted beat or marker"
    FAULT_CORRUPT & can_fault() & wire_valid[r] & !wire[r].bad & (live[r] | readmit[r])
  ==>
  begin
    wire[r].bad := true;
    use_fault(r);
  end;

  -- Two replicas that lose the same beat agree on a wrong stream, which no voter can
  -- see, so that pair of faults is left out.
  rule "fault: lost beat"
    FAULT_LOST & can_fault() & wire_valid[r] & (live[r] | readmit[r]) &
    !(lost_at = wire[r].position & lost_by != r)
  ==>
  begin
    if lost_at > LAST then
      lost_at := wire[r].position;
      lost_by := r;
    end;
    wire_valid[r] := false;
    undefine wire[r];
    use_fault(r);
  end;

  rule "fault: inserted beat"
    FAULT_INSERT & can_fault() & !wire_valid[r] & !restored[r] & (live[r] | readmit[r])
  ==>
  begin
    wire_valid[r] := true;
    wire[r].position := 0;
    wire[r].bad := true;
    wire[r].stale := false;
    use_fault(r);
  end;

  rule "fault: stall"
    FAULT_STALL & can_fault() & !stalled[r] & (live[r] | readmit[r])
  ==>
  begin
    stalled[r] := true;
    use_fault(r);
  end;

  rule "fault: no acknowledge"
    FAULT_MUTE & can_fault() & !mute[r] & (live[r] | readmit[r])
  ==>
  begin
    mute[r] := true;
    use_fault(r);
  end;

  rule "stall ends"
    stalled[r]
  ==>
  begin
    stalled[r] := false;
  end;
end;

function settled(): boolean;
begin
  return mode = STOPPED | (committed & epoch = EPOCHS & mode = RUN);
end;

rule "settled"
  settled()
==>
begin
end;

-- PROPERTIES
invariant "one fault in three replicas is masked"
  !started_three | fault_count > 1 |
  (mode != ROLLBACK & mode != STOPPED &
   forall r: replica_t do faulty[r] | (live[r] & in_sync[r]) end);

liveness "every epoch commits or the controller stops"
  settled();
