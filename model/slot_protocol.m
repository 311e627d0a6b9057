-- =============================================================================
-- slot_protocol.m : slot, epoch and sense-data protocol model
-- =============================================================================

-- =============================================================================
-- Sizes and switches
-- =============================================================================

const
  NUM_SLOTS       : 2;
  NUM_QUEUES      : 2;
  NUM_JOBS        : 3;
  NUM_READS       : 2;      -- hard read and one strobe per stage
  NUM_STAGES      : 2;
  NUM_EPOCHS      : 4;      -- 2-bit epoch
  CHANNEL_DEPTH   : 4;
  MAX_STARTS      : 4;      -- stage starts per job: stages, parity and fault
  EVENT_BUDGET    : 2;      -- faults, parity errors, expiries and aborts per run
  DUP_BUDGET      : 0;      -- channel duplicates per run, 0 trusts the channel
  DRAIN           : true;   -- a stage starts only with no read outstanding
  ABORT_WAITS     : true;   -- a stop waits for the engine or output to let go
  END_CANCELS     : true;   -- leaving a stage early clears the expectation
  END_CHECK       : true;   -- the last beat checks the expectation again

-- =============================================================================
-- Types
-- =============================================================================

type
  slot_t   : 0..NUM_SLOTS-1;
  queue_t  : 0..NUM_QUEUES-1;
  job_t    : 1..NUM_JOBS;
  epoch_t  : 0..NUM_EPOCHS-1;
  strobe_t : 0..NUM_READS-1;
  stage_t  : 0..NUM_STAGES-1;
  start_t  : 0..MAX_STARTS;
  count_t  : 0..CHANNEL_DEPTH+1;
  budget_t : 0..3;
  list_t   : 0..NUM_SLOTS;

  status_t : enum {ST_OK, ST_UNCORRECTABLE, ST_CRC_MISMATCH, ST_ABORTED,
                   ST_TIMEOUT, ST_BUF_PARITY, ST_CTRL_FAULT, ST_DMA_ERROR};

  phase_t  : enum {R_IDLE, R_START, R_SENSE, R_QUEUED, R_VERDICT, R_ENDED};

  kind_t   : enum {K_MERGE, K_STALE, K_DUP};

  result_t : enum {D_CONVERGED, D_FAILED, D_PARITY, D_ABORTED};

  verdict_t : enum {V_OK, V_CRC, V_DMA};

  job_state_t : enum {J_QUEUED, J_ADMITTED, J_ENDED};

  -- one read in flight on the channel, with ghost fields of its issuer
  packet_t : record
    valid  : boolean;
    slot   : slot_t;
    epoch  : epoch_t;
    strobe : strobe_t;
    job    : job_t;
    start  : start_t;
    copy   : boolean;
  end;

  retry_slot_t : record
    phase        : phase_t;
    job          : job_t;
    queue        : queue_t;
    stage        : stage_t;
    decodes      : start_t;
    parity_seen  : boolean;
    fault_seen   : boolean;
    stop_pending : boolean;
    stop_status  : status_t;
    end_queued   : boolean;
    record_done  : boolean;
    starts       : start_t;
    epoch        : epoch_t;   -- kept across jobs
    count        : count_t;   -- reads outstanding, kept across jobs
  end;

  expect_t : record
    valid : boolean;
    epoch : epoch_t;
    got   : array [strobe_t] of boolean;
  end;

  current_t : record
    busy   : boolean;
    packet : packet_t;
    kind   : kind_t;
  end;

  entry_t : record
    slot  : slot_t;
    epoch : epoch_t;
  end;

  ready_list_t : record
    length : list_t;
    entry  : array [0..NUM_SLOTS-1] of entry_t;
  end;

  bank_t : record
    valid   : boolean;
    slot    : slot_t;
    epoch   : epoch_t;
    stopped : boolean;
  end;

  result_msg_t : record
    valid : boolean;
    slot  : slot_t;
    epoch : epoch_t;
    kind  : result_t;
  end;

  unload_t : record
    valid : boolean;
    slot  : slot_t;
    epoch : epoch_t;
  end;

  ghost_job_t : record
    state   : job_state_t;
    ends    : 0..2;
    records : 0..2;
    written : boolean;
    slot    : slot_t;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  queue_head    : array [queue_t] of 0..NUM_JOBS;
  queue_enabled : array [queue_t] of boolean;
  slot_free     : array [slot_t] of boolean;
  sched_queue   : array [slot_t] of queue_t;
  cancelled     : array [slot_t] of boolean;
  ready_list    : array [queue_t] of ready_list_t;
  retry         : array [slot_t] of retry_slot_t;
  expect        : array [slot_t] of expect_t;
  current       : current_t;
  channel       : array [0..CHANNEL_DEPTH-1] of packet_t;
  loaded        : bank_t;
  active        : bank_t;
  result        : result_msg_t;
  unload        : unload_t;
  record_busy   : boolean;
  record_slot   : slot_t;
  ghost         : array [job_t] of ghost_job_t;
  events        : budget_t;
  duplicates    : budget_t;
  final_tick    : boolean;

-- =============================================================================
-- Functions
-- =============================================================================

function job_queue(j : job_t) : queue_t;
begin
  return (j - 1) % NUM_QUEUES;
end;

-- head job of a queue, 0 when the queue is empty
function head_job(q : queue_t) : 0..NUM_JOBS;
begin
  if q + 1 + NUM_QUEUES * queue_head[q] <= NUM_JOBS then
    return q + 1 + NUM_QUEUES * queue_head[q];
  end;
  return 0;
end;

function packet_key(p : packet_t) : 0..1000;
begin
  if !p.valid then
    return 1000;
  end;
  return ((p.slot * NUM_EPOCHS + p.epoch) * NUM_READS + p.strobe) * 20
         + (p.job - 1) * 5 + p.start + (p.copy ? 15 : 0);
end;

-- keep the channel sorted so that equal contents give one state
procedure channel_sort();
var swap : packet_t;
begin
  for pass : 0..CHANNEL_DEPTH-2 do
    for i : 0..CHANNEL_DEPTH-2 do
      if packet_key(channel[i]) > packet_key(channel[i + 1]) then
        swap := channel[i];
        channel[i] := channel[i + 1];
        channel[i + 1] := swap;
      end;
    end;
  end;
end;

function channel_used() : count_t;
var n : count_t;
begin
  n := 0;
  for i : 0..CHANNEL_DEPTH-1 do
    if channel[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure channel_put(p : packet_t);
var placed : boolean;
begin
  placed := false;
  for i : 0..CHANNEL_DEPTH-1 do
    if !placed & !channel[i].valid then
      channel[i] := p;
      placed := true;
    end;
  end;
  assert placed "channel model too shallow";
  channel_sort();
end;

procedure clear_packet(var p : packet_t);
begin
  p.valid := false;
  undefine p.slot;
  undefine p.epoch;
  undefine p.strobe;
  undefine p.job;
  undefine p.start;
  undefine p.copy;
end;

-- reads of a slot really in flight, on the channel or in the assembler
function in_flight(s : slot_t) : count_t;
var n : count_t;
begin
  n := 0;
  for i : 0..CHANNEL_DEPTH-1 do
    if channel[i].valid & channel[i].slot = s then
      if !channel[i].copy then
        n := n + 1;
      end;
    end;
  end;
  if current.busy & current.packet.slot = s then
    if !current.packet.copy then
      n := n + 1;
    end;
  end;
  return n;
end;

function nothing_outstanding(s : slot_t) : boolean;
begin
  return retry[s].count = 0;
end;

function on_ready_list(s : slot_t) : boolean;
begin
  for q : queue_t do
    for k : 0..NUM_SLOTS-1 do
      if k < ready_list[q].length then
        if ready_list[q].entry[k].slot = s then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

procedure clear_expect(s : slot_t);
begin
  expect[s].valid := false;
  undefine expect[s].epoch;
  undefine expect[s].got;
end;

-- =============================================================================
-- Retry sequencer actions
-- =============================================================================

procedure end_job(s : slot_t; status : status_t);
var j : job_t;
begin
  j := retry[s].job;
  assert ghost[j].state = J_ADMITTED "job ended twice";
  assert ghost[j].ends = 0 "job ended twice";
  ghost[j].state := J_ENDED;
  ghost[j].ends := ghost[j].ends + 1;
  if status = ST_OK | status = ST_DMA_ERROR then
    assert ghost[j].written "success without a data write";
  else
    assert !ghost[j].written "data written for a failed job";
  end;
  retry[s].phase := R_ENDED;
  retry[s].end_queued := true;
  retry[s].record_done := false;
end;

-- leave the stage without its sense done
procedure cancel_stage(s : slot_t);
begin
  if END_CANCELS then
    clear_expect(s);
  end;
end;

procedure next_stage_or_end(s : slot_t; status : status_t);
begin
  if retry[s].stop_pending then
    end_job(s, retry[s].stop_status);
  elsif retry[s].stage = NUM_STAGES - 1 then
    end_job(s, status);
  else
    retry[s].stage := retry[s].stage + 1;
    retry[s].phase := R_START;
  end;
end;

procedure stop_job(s : slot_t; status : status_t);
begin
  switch retry[s].phase
  case R_START:
    end_job(s, status);
  case R_SENSE:
    cancel_stage(s);
    end_job(s, status);
  case R_QUEUED:
    if ABORT_WAITS then
      retry[s].stop_pending := true;
      retry[s].stop_status := status;
      -- one pulse seen by the scheduler and the engine in the same cycle
      -- nobody takes it while its decode result is on the way back
      if loaded.valid & loaded.slot = s & loaded.epoch = retry[s].epoch then
        loaded.stopped := true;
      elsif active.valid & active.slot = s & active.epoch = retry[s].epoch then
        active.stopped := true;
      elsif on_ready_list(s) then
        cancelled[s] := true;
      end;
    else
      end_job(s, status);
    end;
  case R_VERDICT:
    retry[s].stop_pending := true;
    retry[s].stop_status := status;
  else
  end;
end;

-- =============================================================================
-- Admission
-- =============================================================================

ruleset q : queue_t; s : slot_t do
  rule "admit"
    queue_enabled[q] & head_job(q) != 0 & slot_free[s]
    & forall t : slot_t do t < s -> !slot_free[t] end
  ==>
  var j : job_t;
  begin
    j := head_job(q);
    assert retry[s].phase = R_IDLE "slot holds a job";
    slot_free[s] := false;
    sched_queue[s] := q;
    queue_head[q] := queue_head[q] + 1;
    retry[s].phase := R_START;
    retry[s].job := j;
    retry[s].queue := q;
    retry[s].stage := 0;
    retry[s].decodes := 0;
    retry[s].parity_seen := false;
    retry[s].fault_seen := false;
    retry[s].stop_pending := false;
    undefine retry[s].stop_status;
    retry[s].end_queued := false;
    retry[s].record_done := false;
    retry[s].starts := 0;
    ghost[j].state := J_ADMITTED;
    ghost[j].slot := s;
  end;
endruleset;

-- =============================================================================
-- Stage start and read issue
-- =============================================================================

ruleset s : slot_t do
  rule "stage start"
    retry[s].phase = R_START & (!DRAIN | nothing_outstanding(s))
    & channel_used() + NUM_READS <= CHANNEL_DEPTH
  ==>
  var p : packet_t;
  begin
    retry[s].epoch := (retry[s].epoch + 1) % NUM_EPOCHS;
    retry[s].starts := retry[s].starts + 1;
    retry[s].count := retry[s].count + NUM_READS;
    expect[s].valid := true;
    expect[s].epoch := retry[s].epoch;
    for k : strobe_t do
      expect[s].got[k] := false;
    end;
    for k : strobe_t do
      p.valid := true;
      p.slot := s;
      p.epoch := retry[s].epoch;
      p.strobe := k;
      p.job := retry[s].job;
      p.start := retry[s].starts;
      p.copy := false;
      channel_put(p);
    end;
    retry[s].phase := R_SENSE;
  end;

  -- an illegal FSM state while the stage is issued restarts it
  rule "retry fault"
    retry[s].phase = R_SENSE & events < EVENT_BUDGET
  ==>
  begin
    events := events + 1;
    cancel_stage(s);
    if retry[s].fault_seen then
      end_job(s, ST_CTRL_FAULT);
    else
      retry[s].fault_seen := true;
      retry[s].phase := R_START;
    end;
  end;
endruleset;

-- =============================================================================
-- Channel
-- =============================================================================

ruleset i : 0..CHANNEL_DEPTH-1 do
  rule "sense packet begins"
    channel[i].valid & !current.busy
  ==>
  var s : slot_t;
  begin
    s := channel[i].slot;
    current.busy := true;
    current.packet := channel[i];
    if !expect[s].valid then
      current.kind := K_STALE;
    elsif expect[s].epoch != channel[i].epoch then
      current.kind := K_STALE;
    elsif expect[s].got[channel[i].strobe] then
      current.kind := K_DUP;
    else
      current.kind := K_MERGE;
    end;
    clear_packet(channel[i]);
    channel_sort();
  end;

  rule "channel duplicates a packet"
    channel[i].valid & duplicates < DUP_BUDGET
    & channel_used() < CHANNEL_DEPTH
  ==>
  var copy : packet_t;
  begin
    duplicates := duplicates + 1;
    copy := channel[i];
    copy.copy := true;
    channel_put(copy);
  end;
endruleset;

-- =============================================================================
-- Assembler packet end and report
-- =============================================================================

rule "sense packet ends"
  current.busy
==>
var s : slot_t;
var merged : boolean;
var all_got : boolean;
begin
  s := current.packet.slot;
  merged := false;

  -- the expectation may have changed since the first beat
  if current.kind = K_MERGE & !END_CHECK then
    merged := true;
  elsif current.kind = K_MERGE & expect[s].valid then
    if expect[s].epoch = current.packet.epoch
       & !expect[s].got[current.packet.strobe] then
      merged := true;
    end;
  end;

  if merged then
    assert retry[s].job = current.packet.job
      "packet merged into another job";
    assert retry[s].starts = current.packet.start
      "packet merged into another stage";
    assert retry[s].phase = R_SENSE "packet merged outside a stage";
    expect[s].got[current.packet.strobe] := true;
  end;

  -- report to the retry sequencer
  -- a packet of the present epoch is a return while reads are outstanding
  if current.packet.epoch = retry[s].epoch & retry[s].count > 0 then
    retry[s].count := retry[s].count - 1;
  else
    assert DUP_BUDGET > 0 | !DRAIN "report for no outstanding read";
  end;

  -- sense done
  if merged then
    all_got := true;
    for k : strobe_t do
      if !expect[s].got[k] then
        all_got := false;
      end;
    end;
    if all_got then
      assert retry[s].phase = R_SENSE "unexpected sense done";
      assert retry[s].epoch = expect[s].epoch "sense done for an old epoch";
      clear_expect(s);
      retry[s].phase := R_QUEUED;
      ready_list[retry[s].queue].entry[ready_list[retry[s].queue].length].slot := s;
      ready_list[retry[s].queue].entry[ready_list[retry[s].queue].length].epoch := retry[s].epoch;
      ready_list[retry[s].queue].length := ready_list[retry[s].queue].length + 1;
    end;
  end;

  current.busy := false;
  clear_packet(current.packet);
  undefine current.kind;
end;

-- =============================================================================
-- Scheduler dispatch, revoke and drop
-- =============================================================================

procedure pop_head(q : queue_t);
begin
  for k : 0..NUM_SLOTS-2 do
    ready_list[q].entry[k] := ready_list[q].entry[k + 1];
  end;
  undefine ready_list[q].entry[NUM_SLOTS - 1];
  ready_list[q].length := ready_list[q].length - 1;
end;

ruleset q : queue_t do
  rule "dispatch"
    ready_list[q].length > 0 & !loaded.valid
    & !cancelled[ready_list[q].entry[0].slot]
  ==>
  begin
    loaded.valid := true;
    loaded.slot := ready_list[q].entry[0].slot;
    loaded.epoch := ready_list[q].entry[0].epoch;
    loaded.stopped := false;
    pop_head(q);
  end;

  rule "drop cancelled entry"
    ready_list[q].length > 0 & cancelled[ready_list[q].entry[0].slot]
  ==>
  var s : slot_t;
  begin
    s := ready_list[q].entry[0].slot;
    cancelled[s] := false;
    pop_head(q);
    assert retry[s].phase = R_QUEUED & retry[s].stop_pending
      "unexpected drop";
    end_job(s, retry[s].stop_status);
  end;
endruleset;

rule "revoke"
  loaded.valid & active.valid & !loaded.stopped
==>
var q : queue_t;
begin
  q := sched_queue[loaded.slot];
  for k : 1..NUM_SLOTS-1 do
    ready_list[q].entry[NUM_SLOTS - k] := ready_list[q].entry[NUM_SLOTS - 1 - k];
  end;
  ready_list[q].entry[0].slot := loaded.slot;
  ready_list[q].entry[0].epoch := loaded.epoch;
  ready_list[q].length := ready_list[q].length + 1;
  loaded.valid := false;
  undefine loaded.slot;
  undefine loaded.epoch;
  undefine loaded.stopped;
end;

-- =============================================================================
-- Engine
-- =============================================================================

rule "decode starts"
  loaded.valid & !loaded.stopped & !active.valid
==>
begin
  active := loaded;
  loaded.valid := false;
  undefine loaded.slot;
  undefine loaded.epoch;
  undefine loaded.stopped;
end;

rule "loaded job stopped"
  loaded.valid & loaded.stopped & !result.valid
==>
begin
  result.valid := true;
  result.slot := loaded.slot;
  result.epoch := loaded.epoch;
  result.kind := D_ABORTED;
  loaded.valid := false;
  undefine loaded.slot;
  undefine loaded.epoch;
  undefine loaded.stopped;
end;

ruleset k : result_t do
  rule "decode ends"
    active.valid & !result.valid
    & (k = D_ABORTED) = active.stopped
    & (k != D_PARITY | events < EVENT_BUDGET)
    & (k != D_CONVERGED | !unload.valid)
  ==>
  begin
    if k = D_PARITY then
      events := events + 1;
    end;
    result.valid := true;
    result.slot := active.slot;
    result.epoch := active.epoch;
    result.kind := k;
    if k = D_CONVERGED then
      unload.valid := true;
      unload.slot := active.slot;
      unload.epoch := active.epoch;
    end;
    active.valid := false;
    undefine active.slot;
    undefine active.epoch;
    undefine active.stopped;
  end;
endruleset;

-- =============================================================================
-- Retry sequencer decisions
-- =============================================================================

rule "decode result"
  result.valid
==>
var s : slot_t;
begin
  s := result.slot;
  assert retry[s].phase = R_QUEUED "unexpected decode result";
  assert retry[s].epoch = result.epoch "decode result for an old epoch";
  retry[s].decodes := retry[s].decodes + 1;
  switch result.kind
  case D_CONVERGED:
    retry[s].phase := R_VERDICT;
  case D_FAILED:
    next_stage_or_end(s, ST_UNCORRECTABLE);
  case D_PARITY:
    if retry[s].stop_pending then
      end_job(s, retry[s].stop_status);
    elsif retry[s].parity_seen then
      end_job(s, ST_BUF_PARITY);
    else
      retry[s].parity_seen := true;
      retry[s].phase := R_START;
    end;
  case D_ABORTED:
    assert retry[s].stop_pending "abort result without a stop";
    end_job(s, retry[s].stop_status);
  end;
  result.valid := false;
  undefine result.slot;
  undefine result.epoch;
  undefine result.kind;
end;

ruleset v : verdict_t do
  rule "verdict"
    unload.valid & retry[unload.slot].phase != R_QUEUED
  ==>
  var s : slot_t;
  begin
    s := unload.slot;
    assert retry[s].phase = R_VERDICT "unexpected unload";
    assert retry[s].epoch = unload.epoch "verdict for an old epoch";
      switch v
      case V_OK:
        ghost[retry[s].job].written := true;
        end_job(s, ST_OK);
      case V_DMA:
        ghost[retry[s].job].written := true;
        end_job(s, ST_DMA_ERROR);
      case V_CRC:
        next_stage_or_end(s, ST_CRC_MISMATCH);
    end;
    unload.valid := false;
    undefine unload.slot;
    undefine unload.epoch;
  end;
endruleset;

-- =============================================================================
-- Output records and slot release
-- =============================================================================

ruleset s : slot_t do
  rule "record accepted"
    retry[s].phase = R_ENDED & retry[s].end_queued & !record_busy
  ==>
  begin
    retry[s].end_queued := false;
    record_busy := true;
    record_slot := s;
  end;

  rule "release slot"
    retry[s].phase = R_ENDED & retry[s].record_done
    & nothing_outstanding(s)
  ==>
  var j : job_t;
  begin
    j := retry[s].job;
    assert !slot_free[s] "slot freed twice";
    assert in_flight(s) = 0 "slot freed with a read in flight";
    assert !(loaded.valid & loaded.slot = s) "slot freed while loaded";
    assert !(active.valid & active.slot = s) "slot freed while decoding";
    assert !(unload.valid & unload.slot = s) "slot freed while unloading";
    assert !(result.valid & result.slot = s) "slot freed with a result due";
    assert !cancelled[s] "slot freed on a ready list";
    slot_free[s] := true;
    retry[s].phase := R_IDLE;
    undefine retry[s].job;
    undefine retry[s].queue;
    undefine retry[s].stage;
    undefine retry[s].decodes;
    undefine retry[s].parity_seen;
    undefine retry[s].fault_seen;
    undefine retry[s].stop_pending;
    undefine retry[s].stop_status;
    undefine retry[s].end_queued;
    undefine retry[s].record_done;
    undefine retry[s].starts;
    undefine sched_queue[s];
  end;

  rule "watchdog expiry"
    retry[s].phase != R_IDLE & retry[s].phase != R_ENDED
    & events < EVENT_BUDGET
  ==>
  begin
    events := events + 1;
    stop_job(s, ST_TIMEOUT);
  end;
endruleset;

rule "record written"
  record_busy
==>
var j : job_t;
begin
  j := retry[record_slot].job;
  assert ghost[j].records = 0 "second record";
  ghost[j].records := ghost[j].records + 1;
  retry[record_slot].record_done := true;
  record_busy := false;
  undefine record_slot;
end;

ruleset q : queue_t do
  rule "queue abort"
    queue_enabled[q] & events < EVENT_BUDGET
  ==>
  begin
    events := events + 1;
    queue_enabled[q] := false;

    -- queued descriptors end at intake with their own record
    while head_job(q) != 0 do
      ghost[head_job(q)].state := J_ENDED;
      ghost[head_job(q)].ends := 1;
      ghost[head_job(q)].records := 1;
      queue_head[q] := queue_head[q] + 1;
    end;

    for s : slot_t do
      if retry[s].phase != R_IDLE then
        if retry[s].queue = q then
          stop_job(s, ST_ABORTED);
        end;
      end;
    end;
  end;
endruleset;

-- =============================================================================
-- Start state
-- =============================================================================

startstate "reset"
begin
  for q : queue_t do
    queue_head[q] := 0;
    queue_enabled[q] := true;
    ready_list[q].length := 0;
    undefine ready_list[q].entry;
  end;
  for s : slot_t do
    slot_free[s] := true;
    undefine sched_queue[s];
    cancelled[s] := false;
    retry[s].phase := R_IDLE;
    undefine retry[s].job;
    undefine retry[s].queue;
    undefine retry[s].stage;
    undefine retry[s].decodes;
    undefine retry[s].parity_seen;
    undefine retry[s].fault_seen;
    undefine retry[s].stop_pending;
    undefine retry[s].stop_status;
    undefine retry[s].end_queued;
    undefine retry[s].record_done;
    undefine retry[s].starts;
    retry[s].epoch := 0;
    retry[s].count := 0;
    clear_expect(s);
  end;
  current.busy := false;
  clear_packet(current.packet);
  undefine current.kind;
  for i : 0..CHANNEL_DEPTH-1 do
    clear_packet(channel[i]);
  end;
  loaded.valid := false;
  undefine loaded.slot;
  undefine loaded.epoch;
  undefine loaded.stopped;
  active.valid := false;
  undefine active.slot;
  undefine active.epoch;
  undefine active.stopped;
  result.valid := false;
  undefine result.slot;
  undefine result.epoch;
  undefine result.kind;
  unload.valid := false;
  undefine unload.slot;
  undefine unload.epoch;
  record_busy := false;
  undefine record_slot;
  for j : job_t do
    ghost[j].state := J_QUEUED;
    ghost[j].ends := 0;
    ghost[j].records := 0;
    ghost[j].written := false;
    undefine ghost[j].slot;
  end;
  events := 0;
  duplicates := 0;
  final_tick := false;
end;

-- =============================================================================
-- Properties
-- =============================================================================

function all_finished() : boolean;
begin
  for j : job_t do
    if ghost[j].ends != 1 | ghost[j].records != 1 then
      return false;
    end;
  end;
  for s : slot_t do
    if !slot_free[s] then
      return false;
    end;
  end;
  return channel_used() = 0 & !current.busy;
end;

-- the final state ticks, so only a state with no way forward is a deadlock
rule "quiescent"
  all_finished()
==>
begin
  final_tick := !final_tick;
end;

invariant "slot ownership"
  forall s : slot_t do
    (slot_free[s] -> retry[s].phase = R_IDLE)
    & (retry[s].phase != R_IDLE -> !slot_free[s])
  end;

invariant "one slot per job"
  forall j : job_t do
    ghost[j].state = J_ADMITTED -> retry[ghost[j].slot].phase != R_IDLE
                                   & retry[ghost[j].slot].job = j
  end;

invariant "read count covers the reads in flight"
  !DRAIN | DUP_BUDGET > 0 | forall s : slot_t do
    retry[s].count = in_flight(s)
  end;

invariant "ready entry belongs to a queued job"
  forall q : queue_t do
    forall k : 0..NUM_SLOTS-1 do
      k < ready_list[q].length ->
        retry[ready_list[q].entry[k].slot].phase = R_QUEUED
        & retry[ready_list[q].entry[k].slot].epoch = ready_list[q].entry[k].epoch
    end
  end;
