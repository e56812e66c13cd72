-- Epoch, commit and abort messages

const
  SLOT_COUNT: 2;
  TX_COUNT: 3;
  QUEUE_DEPTH: 2;
  JOB_SLOTS: 2;
  EPOCH_IDS: 4;
  EPOCH_LIMIT: 2;
  EPOCH_JOBS: 2;
  OUT_DEPTH: 2;
  GROUP_COUNT: 2;
  BREAK_LIMIT: 1;
  ERROR_LIMIT: 1;
  FIFO_DEPTH: 6;

type
  slot_t: scalarset(SLOT_COUNT);
  tx_t: 0..TX_COUNT-1;
  tx_count_t: 0..TX_COUNT;
  half_t: 0..1;
  epoch_t: 0..EPOCH_IDS-1;
  epoch_count_t: 0..EPOCH_IDS;
  group_t: 0..GROUP_COUNT-1;
  group_count_t: 0..GROUP_COUNT;
  queue_count_t: 0..QUEUE_DEPTH;
  job_index_t: 0..JOB_SLOTS-1;
  job_count_t: 0..JOB_SLOTS;
  epoch_job_t: 0..EPOCH_JOBS-1;
  epoch_job_count_t: 0..EPOCH_JOBS;
  out_count_t: 0..OUT_DEPTH;
  fifo_count_t: 0..FIFO_DEPTH;
  hits_t: 0..2;

  -- soft-buffer contents as transmissions counted in
  content_t: record
    hits: array [tx_t] of hits_t;
    bad: boolean;
    taint: boolean;
  end;

  context_t: record
    has_committed: boolean;
    committed: half_t;
    pending: boolean;
    pend_epoch: epoch_t;
    pend_error: boolean;
    pend_new: boolean;
  end;

  phase_t: enum { P_STARTED, P_COMBINED, P_DECODED };
  write_t: enum { W_NONE, W_PENDING, W_OK, W_ERROR };

  job_t: record
    tx: tx_t;
    epoch: epoch_t;
    phase: phase_t;
    in_place: boolean;
    reads: boolean;
    read_half: half_t;
    write_half: half_t;
    buf: content_t;
    write: write_t;
    sent: boolean;
    failed: boolean;
    taint: boolean;
    ghost_index: epoch_job_t;
  end;

  epoch_state_t: enum { E_OPEN, E_CLOSED, E_COMMITTED, E_ABORTED };

  ghost_job_t: record
    tx: tx_t;
    read_error: boolean;
    write_error: boolean;
  end;

  epoch_rec_t: record
    state: epoch_state_t;
    jobs: epoch_job_count_t;
    qual: boolean;
    worked: boolean;
    ghost: array [epoch_job_t] of ghost_job_t;
  end;

  queue_entry_t: record
    tx: tx_t;
    cancel: boolean;
  end;

  msg_kind_t: enum { M_RESULT, M_CANCEL, M_COMMIT, M_ABORT };

  msg_t: record
    kind: msg_kind_t;
    tx: tx_t;
    epoch: epoch_t;
    taint: boolean;
  end;

  group_state_t: enum { G_OK, G_BROKEN, G_FAILED };
  front_mode_t: enum { F_NORMAL, F_ABORTING, F_ACK_WAIT };

  unresolved_state_t: enum { U_SENT, U_DONE, U_RESEND };

  unresolved_t: record
    tx: tx_t;
    state: unresolved_state_t;
    epoch: epoch_t;
    taint: boolean;
  end;

  instance_t: record
    tx: tx_t;
    cancel: boolean;
  end;

var
  -- transmissions the MAC has made up
  tx_count: tx_count_t;
  tx_slot: array [tx_t] of slot_t;
  tx_new: array [tx_t] of boolean;
  tx_block: array [tx_t] of tx_t;

  -- MAC
  mac_has_block: array [slot_t] of boolean;
  mac_block: array [slot_t] of tx_t;
  unresolved: array [tx_t] of unresolved_t;
  unresolved_count: tx_count_t;
  inflight: array [0..FIFO_DEPTH-1] of instance_t;
  inflight_count: fifo_count_t;
  abort_seen: boolean;
  tx_committed: array [tx_t] of boolean;

  -- front end
  queue: array [0..QUEUE_DEPTH-1] of queue_entry_t;
  queue_count: queue_count_t;
  front_mode: front_mode_t;

  -- epochs, oldest first
  epochs: array [epoch_t] of epoch_rec_t;
  epoch_count: epoch_count_t;
  open: boolean;

  -- core
  jobs: array [job_index_t] of job_t;
  job_count: job_count_t;
  context: array [slot_t] of context_t;
  memory: array [slot_t] of array [half_t] of content_t;
  errors: 0..ERROR_LIMIT;

  -- test engine
  groups: array [group_t] of group_state_t;
  breaks: 0..BREAK_LIMIT;
  sweep_running: boolean;
  sweep_group: group_count_t;

  -- output stream
  out: array [0..OUT_DEPTH-1] of msg_t;
  out_count: out_count_t;

  -- reference contents of every committed buffer
  ghost: array [slot_t] of content_t;

-- helpers

function array_broken(): boolean;
begin
  return exists g: group_t do groups[g] != G_OK end;
end;

function empty_content(): content_t;
var c: content_t;
begin
  for t: tx_t do
    c.hits[t] := 0;
  end;
  c.bad := false;
  c.taint := false;
  return c;
end;

function idle_half(s: slot_t): half_t;
begin
  if context[s].has_committed then
    return 1 - context[s].committed;
  else
    return 0;
  end;
end;

function uncommitted(): epoch_count_t;
var n: epoch_count_t;
begin
  n := 0;
  for e: epoch_t do
    if e < epoch_count then
      if epochs[e].state = E_OPEN | epochs[e].state = E_CLOSED then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function epoch_busy(e: epoch_t): boolean;
begin
  return exists j: job_index_t do j < job_count & jobs[j].epoch = e end;
end;

-- free a job once its result is out and its writes have responses
procedure free_job(j: job_index_t);
begin
  for k: job_index_t do
    if k >= j & k + 1 < job_count then
      jobs[k] := jobs[k + 1];
    end;
  end;
  undefine jobs[job_count - 1];
  job_count := job_count - 1;
end;

function out_free(): boolean;
begin
  return out_count < OUT_DEPTH;
end;

procedure emit(m: msg_t);
begin
  out[out_count] := m;
  out_count := out_count + 1;
end;

procedure mark_worked(e: epoch_t);
begin
  epochs[e].worked := true;
end;

-- add one transmission with saturation so that a double count shows
procedure add_tx(var c: content_t; t: tx_t);
begin
  if c.hits[t] < 2 then
    c.hits[t] := c.hits[t] + 1;
  end;
end;

function same_hits(a: content_t; b: content_t): boolean;
begin
  return forall t: tx_t do a.hits[t] = b.hits[t] end;
end;

-- renumber every epoch reference after the oldest epoch is freed
function older(e: epoch_t): epoch_t;
begin
  return (e + EPOCH_IDS - 1) % EPOCH_IDS;
end;

procedure retire_oldest();
begin
  for e: epoch_t do
    if e + 1 < epoch_count then
      epochs[e] := epochs[e + 1];
    end;
  end;
  undefine epochs[epoch_count - 1];
  epoch_count := epoch_count - 1;

  for j: job_index_t do
    if j < job_count then
      jobs[j].epoch := older(jobs[j].epoch);
    end;
  end;
  for s: slot_t do
    if context[s].pending then
      context[s].pend_epoch := older(context[s].pend_epoch);
    end;
  end;
  for i: 0..OUT_DEPTH-1 do
    if i < out_count then
      if out[i].kind = M_RESULT | out[i].kind = M_COMMIT then
        out[i].epoch := older(out[i].epoch);
      end;
    end;
  end;
  for u: tx_t do
    if u < unresolved_count then
      if unresolved[u].state = U_DONE then
        unresolved[u].epoch := older(unresolved[u].epoch);
      end;
    end;
  end;
end;

-- apply one committed epoch to the reference buffers in job order
procedure ghost_commit(e: epoch_t; s: slot_t);
var touched: boolean;
var write_error: boolean;
var new_data: boolean;
var t: tx_t;
begin
  touched := false;
  write_error := false;
  new_data := false;
  for k: epoch_job_t do
    if k < epochs[e].jobs then
      if tx_slot[epochs[e].ghost[k].tx] = s then
        touched := true;
        write_error := write_error | epochs[e].ghost[k].write_error;
        new_data := new_data | tx_new[epochs[e].ghost[k].tx];
      end;
    end;
  end;

  if touched then
    if write_error then
      if new_data then
        ghost[s] := empty_content();
      end;
    else
      for k: epoch_job_t do
        if k < epochs[e].jobs then
          t := epochs[e].ghost[k].tx;
          if tx_slot[t] = s then
            if tx_new[t] | epochs[e].ghost[k].read_error then
              ghost[s] := empty_content();
            end;
            add_tx(ghost[s], t);
          end;
        end;
      end;
    end;
  end;
end;

-- flip the contexts of one epoch at commit
procedure commit_epoch(e: epoch_t);
var old: half_t;
begin
  assert !epochs[e].worked "epoch worked after the qualifying sweep started";
  for s: slot_t do
    if context[s].pending then
      if context[s].pend_epoch = e then
        if context[s].pend_error then
          if context[s].pend_new then
            context[s].has_committed := false;
            undefine context[s].committed;
            undefine memory[s];
          else
            undefine memory[s][idle_half(s)];
          end;
        else
          old := idle_half(s);
          if context[s].has_committed then
            undefine memory[s][context[s].committed];
          end;
          context[s].has_committed := true;
          context[s].committed := old;
        end;
        context[s].pending := false;
        undefine context[s].pend_epoch;
        undefine context[s].pend_error;
        undefine context[s].pend_new;
      end;
    end;
    ghost_commit(e, s);
  end;
  epochs[e].state := E_COMMITTED;
  epochs[e].qual := false;
  undefine epochs[e].worked;
end;

startstate "reset"
begin
  tx_count := 0;
  undefine tx_slot;
  undefine tx_new;
  undefine tx_block;

  for s: slot_t do
    mac_has_block[s] := false;
  end;
  undefine mac_block;
  undefine unresolved;
  unresolved_count := 0;
  undefine inflight;
  inflight_count := 0;
  abort_seen := false;
  for t: tx_t do
    tx_committed[t] := false;
  end;

  undefine queue;
  queue_count := 0;
  front_mode := F_NORMAL;

  undefine epochs;
  epoch_count := 0;
  open := false;

  undefine jobs;
  job_count := 0;
  for s: slot_t do
    context[s].has_committed := false;
    undefine context[s].committed;
    context[s].pending := false;
    undefine context[s].pend_epoch;
    undefine context[s].pend_error;
    undefine context[s].pend_new;
    ghost[s] := empty_content();
  end;
  undefine memory;
  errors := 0;

  for g: group_t do
    groups[g] := G_OK;
  end;
  breaks := 0;
  sweep_running := false;
  undefine sweep_group;

  undefine out;
  out_count := 0;
end;

-- MAC: push a fresh transmission

ruleset s: slot_t; fresh: boolean do
  rule "mac push"
    tx_count < TX_COUNT & !abort_seen & queue_count < QUEUE_DEPTH
    & (fresh | mac_has_block[s])
    & !(exists u: tx_t do u < unresolved_count & unresolved[u].state = U_RESEND end)
  ==>
  var t: tx_t;
  begin
    t := tx_count;
    tx_count := tx_count + 1;
    tx_slot[t] := s;
    tx_new[t] := fresh;
    if fresh then
      mac_has_block[s] := true;
      mac_block[s] := t;
    end;
    tx_block[t] := mac_block[s];

    unresolved[unresolved_count].tx := t;
    unresolved[unresolved_count].state := U_SENT;
    unresolved_count := unresolved_count + 1;
    inflight[inflight_count].tx := t;
    inflight[inflight_count].cancel := false;
    inflight_count := inflight_count + 1;

    queue[queue_count].tx := t;
    queue[queue_count].cancel := front_mode != F_NORMAL;
    queue_count := queue_count + 1;
  end;
end;

-- MAC: resubmit dropped and cancelled jobs in their first order

rule "mac resubmit"
  !abort_seen & queue_count < QUEUE_DEPTH
  & exists u: tx_t do u < unresolved_count & unresolved[u].state = U_RESEND end
==>
var found: boolean;
var t: tx_t;
begin
  found := false;
  for u: tx_t do
    if !found & u < unresolved_count then
      if unresolved[u].state = U_RESEND then
        found := true;
        t := unresolved[u].tx;
        unresolved[u].state := U_SENT;
      end;
    end;
  end;
  assert inflight_count < FIFO_DEPTH "in-flight list full";
  inflight[inflight_count].tx := t;
  inflight[inflight_count].cancel := false;
  inflight_count := inflight_count + 1;

  queue[queue_count].tx := t;
  queue[queue_count].cancel := front_mode != F_NORMAL;
  queue_count := queue_count + 1;
end;

-- MAC: acknowledge the abort message

rule "mac abort ack"
  abort_seen
==>
begin
  assert front_mode = F_ACK_WAIT "ABORT_ACK write not expected";
  front_mode := F_NORMAL;
  abort_seen := false;
end;

-- MAC: take the next output message

rule "mac receive"
  out_count > 0
==>
var m: msg_t;
var found: boolean;
var n: tx_count_t;
begin
  m := out[0];
  for i: 0..OUT_DEPTH-2 do
    if i + 1 < out_count then
      out[i] := out[i + 1];
    end;
  end;
  undefine out[out_count - 1];
  out_count := out_count - 1;

  switch m.kind
  case M_RESULT:
    assert inflight_count > 0 "result with nothing in flight";
    assert inflight[0].tx = m.tx "result out of job order";
    assert !inflight[0].cancel "result for a job that must be cancelled";
    found := false;
    for u: tx_t do
      if u < unresolved_count then
        if unresolved[u].tx = m.tx then
          assert unresolved[u].state = U_SENT "result for a job not in flight";
          unresolved[u].state := U_DONE;
          unresolved[u].epoch := m.epoch;
          unresolved[u].taint := m.taint;
          found := true;
        end;
      end;
    end;
    assert found "result for an unknown job";
    for i: 0..FIFO_DEPTH-2 do
      if i + 1 < inflight_count then
        inflight[i] := inflight[i + 1];
      end;
    end;
    undefine inflight[inflight_count - 1];
    inflight_count := inflight_count - 1;

  case M_CANCEL:
    assert inflight_count > 0 "cancel with nothing in flight";
    assert inflight[0].tx = m.tx "cancel out of job order";
    assert inflight[0].cancel "cancel for a job pushed after the acknowledge";
    for i: 0..FIFO_DEPTH-2 do
      if i + 1 < inflight_count then
        inflight[i] := inflight[i + 1];
      end;
    end;
    undefine inflight[inflight_count - 1];
    inflight_count := inflight_count - 1;

  case M_COMMIT:
    assert exists u: tx_t do
      u < unresolved_count & unresolved[u].state = U_DONE
      & unresolved[u].epoch = m.epoch
    end "commit for an epoch with no result";
    n := 0;
    for u: tx_t do
      if u < unresolved_count then
        if unresolved[u].state = U_DONE & unresolved[u].epoch = m.epoch then
          assert !unresolved[u].taint "committed result used a broken lane";
          assert !tx_committed[unresolved[u].tx] "result committed twice";
          tx_committed[unresolved[u].tx] := true;
        else
          unresolved[n] := unresolved[u];
          n := n + 1;
        end;
      end;
    end;
    for u: tx_t do
      if u >= n then
        undefine unresolved[u];
      end;
    end;
    unresolved_count := n;

  case M_ABORT:
    assert !abort_seen "second abort before the acknowledge";
    for u: tx_t do
      if u < unresolved_count then
        unresolved[u].state := U_RESEND;
        undefine unresolved[u].epoch;
        undefine unresolved[u].taint;
      end;
    end;
    for i: 0..FIFO_DEPTH-1 do
      if i < inflight_count then
        inflight[i].cancel := true;
      end;
    end;
    abort_seen := true;
  end;
end;

-- front end: start the head job

function can_start(): boolean;
var s: slot_t;
begin
  if front_mode != F_NORMAL | queue_count = 0 | job_count = JOB_SLOTS then
    return false;
  end;
  if queue[0].cancel then
    return false;
  end;
  s := tx_slot[queue[0].tx];

  -- wait for an older epoch that still holds the slot
  if context[s].pending then
    if !open | context[s].pend_epoch != epoch_count - 1 then
      return false;
    end;
  end;

  -- stop at the uncommitted-epoch limit
  return uncommitted() < EPOCH_LIMIT & (open | epoch_count < EPOCH_IDS);
end;

function epoch_referenced(e: epoch_t): boolean;
begin
  return (exists i: 0..OUT_DEPTH-1 do
            i < out_count & (out[i].kind = M_RESULT | out[i].kind = M_COMMIT)
            & out[i].epoch = e end)
         | (exists u: tx_t do
              u < unresolved_count & unresolved[u].state = U_DONE
              & unresolved[u].epoch = e end);
end;

function head_can_join(e: epoch_t): boolean;
var s: slot_t;
begin
  if queue_count = 0 then
    return false;
  end;
  s := tx_slot[queue[0].tx];
  if context[s].pending then
    if context[s].pend_epoch != e then
      return false;
    end;
  end;
  return uncommitted() < EPOCH_LIMIT;
end;

rule "start job"
  can_start()
==>
var t: tx_t;
var s: slot_t;
var e: epoch_t;
var j: job_index_t;
begin
  t := queue[0].tx;
  s := tx_slot[t];

  -- open an epoch
  if !open then
    e := epoch_count;
    assert !epoch_referenced(e) "epoch number reused while still referenced";
    epoch_count := epoch_count + 1;
    epochs[e].state := E_OPEN;
    epochs[e].jobs := 0;
    epochs[e].qual := false;
    epochs[e].worked := false;
    open := true;
  end;
  e := epoch_count - 1;

  -- read the context and mark the slot pending in one step
  j := job_count;
  job_count := job_count + 1;
  jobs[j].tx := t;
  jobs[j].epoch := e;
  jobs[j].phase := P_STARTED;
  jobs[j].write_half := idle_half(s);
  if context[s].pending then
    jobs[j].in_place := true;
    jobs[j].reads := !tx_new[t];
    if jobs[j].reads then
      jobs[j].read_half := idle_half(s);
    end;
  else
    jobs[j].in_place := false;
    jobs[j].reads := !tx_new[t] & context[s].has_committed;
    if jobs[j].reads then
      jobs[j].read_half := context[s].committed;
    end;
    context[s].pending := true;
    context[s].pend_epoch := e;
    context[s].pend_error := false;
    context[s].pend_new := false;
  end;
  context[s].pend_new := context[s].pend_new | tx_new[t];
  jobs[j].write := W_NONE;
  jobs[j].sent := false;
  jobs[j].failed := false;
  jobs[j].ghost_index := epochs[e].jobs;

  epochs[e].ghost[epochs[e].jobs].tx := t;
  epochs[e].ghost[epochs[e].jobs].read_error := false;
  epochs[e].ghost[epochs[e].jobs].write_error := false;
  epochs[e].jobs := epochs[e].jobs + 1;
  mark_worked(e);

  -- pop the queue
  for i: 0..QUEUE_DEPTH-2 do
    if i + 1 < queue_count then
      queue[i] := queue[i + 1];
    end;
  end;
  undefine queue[queue_count - 1];
  queue_count := queue_count - 1;

  -- close the epoch when it is full or no queued job could join it
  if epochs[e].jobs = EPOCH_JOBS | !head_can_join(e) then
    epochs[e].state := E_CLOSED;
    open := false;
  end;
end;

-- front end: drain a cancelled job after the abort message

rule "cancel job"
  queue_count > 0 & front_mode != F_ABORTING & job_count = 0 & out_free()
  & queue[0].cancel
==>
var m: msg_t;
begin
  m.kind := M_CANCEL;
  m.tx := queue[0].tx;
  emit(m);
  for i: 0..QUEUE_DEPTH-2 do
    if i + 1 < queue_count then
      queue[i] := queue[i + 1];
    end;
  end;
  undefine queue[queue_count - 1];
  queue_count := queue_count - 1;
end;

-- combiner: read, combine and write one job, in job order

function can_combine(j: job_index_t): boolean;
var s: slot_t;
begin
  if j >= job_count then
    return false;
  end;
  if jobs[j].phase != P_STARTED then
    return false;
  end;
  s := tx_slot[jobs[j].tx];
  for k: job_index_t do
    if k < j then
      if jobs[k].phase = P_STARTED then
        return false;
      end;

      -- wait for earlier writes to the slot
      if tx_slot[jobs[k].tx] = s & jobs[k].write = W_PENDING then
        return false;
      end;
    end;
  end;
  return true;
end;

ruleset j: job_index_t; read_error: boolean do
  rule "combine"
    can_combine(j)
    & (!read_error | (jobs[j].reads & errors < ERROR_LIMIT))
  ==>
  var t: tx_t;
  var s: slot_t;
  var src: content_t;
  begin
    t := jobs[j].tx;
    s := tx_slot[t];

    -- check that the job owns the half it reads
    src := empty_content();
    if jobs[j].reads then
      if jobs[j].in_place then
        assert context[s].pending & context[s].pend_epoch = jobs[j].epoch
               & jobs[j].read_half = idle_half(s)
               "in-place read of a half the epoch does not own";
        if context[s].pend_error then
          jobs[j].failed := true;
        end;
      else
        assert context[s].has_committed & jobs[j].read_half = context[s].committed
               "read of a half that is not committed";
      end;
      assert !isundefined(memory[s][jobs[j].read_half].bad) "read of a half with no data";
      if read_error then
        errors := errors + 1;
        jobs[j].failed := true;
        epochs[jobs[j].epoch].ghost[jobs[j].ghost_index].read_error := true;
      else
        src := memory[s][jobs[j].read_half];
      end;
    end;

    -- combine and issue the write
    jobs[j].buf := src;
    if tx_new[t] then
      jobs[j].buf := empty_content();
    end;
    add_tx(jobs[j].buf, t);
    jobs[j].buf.taint := src.taint | array_broken();
    jobs[j].phase := P_COMBINED;
    jobs[j].write := W_PENDING;
    mark_worked(jobs[j].epoch);
  end;
end;

-- memory: write response, in issue order

ruleset write_error: boolean do
  rule "write response"
    (exists j: job_index_t do j < job_count & jobs[j].write = W_PENDING end)
    & (!write_error | errors < ERROR_LIMIT)
  ==>
  var j: job_index_t;
  var found: boolean;
  var s: slot_t;
  begin
    found := false;
    for k: job_index_t do
      if !found & k < job_count then
        if jobs[k].write = W_PENDING then
          j := k;
          found := true;
        end;
      end;
    end;
    s := tx_slot[jobs[j].tx];
    assert context[s].pending & context[s].pend_epoch = jobs[j].epoch
           & jobs[j].write_half = idle_half(s)
           "write to a half the job does not own";
    if write_error then
      errors := errors + 1;
      memory[s][jobs[j].write_half] := empty_content();
      memory[s][jobs[j].write_half].bad := true;
      context[s].pend_error := true;
      jobs[j].failed := true;
      jobs[j].write := W_ERROR;
      epochs[jobs[j].epoch].ghost[jobs[j].ghost_index].write_error := true;
    else
      memory[s][jobs[j].write_half] := jobs[j].buf;
      jobs[j].write := W_OK;
    end;
    if jobs[j].phase = P_DECODED then
      undefine jobs[j].buf;
    end;
    mark_worked(jobs[j].epoch);
    if jobs[j].sent then
      free_job(j);
    end;
  end;
end;

-- decoder: decode the oldest combined job

rule "decode"
  exists j: job_index_t do j < job_count & jobs[j].phase = P_COMBINED end
==>
var j: job_index_t;
var found: boolean;
begin
  found := false;
  for k: job_index_t do
    if !found & k < job_count then
      if jobs[k].phase = P_COMBINED then
        j := k;
        found := true;
      end;
    end;
  end;
  jobs[j].taint := jobs[j].buf.taint | array_broken();
  jobs[j].phase := P_DECODED;
  if jobs[j].write != W_PENDING then
    undefine jobs[j].buf;
  end;
  mark_worked(jobs[j].epoch);
end;

-- output: send the results in job order

function next_result(): job_count_t;
var n: job_count_t;
begin
  n := job_count;
  for k: job_index_t do
    if n = job_count & k < job_count then
      if !jobs[k].sent then
        n := k;
      end;
    end;
  end;
  return n;
end;

function result_ready(): boolean;
var n: job_count_t;
begin
  n := next_result();
  if n = job_count then
    return false;
  end;
  return jobs[n].phase = P_DECODED;
end;

rule "read out"
  result_ready() & out_free()
==>
var m: msg_t;
var j: job_index_t;
begin
  j := next_result();
  m.kind := M_RESULT;
  m.tx := jobs[j].tx;
  m.epoch := jobs[j].epoch;
  m.taint := jobs[j].taint;
  emit(m);
  mark_worked(jobs[j].epoch);
  jobs[j].sent := true;
  if jobs[j].write != W_PENDING then
    free_job(j);
  end;
end;

-- output: send the commit message of the oldest committed epoch

rule "commit message"
  epoch_count > 0 & out_free() & epochs[0].state = E_COMMITTED
==>
var m: msg_t;
begin
  assert !epoch_busy(0) "commit message before the last result";
  m.kind := M_COMMIT;
  m.epoch := 0;
  emit(m);
  retire_oldest();
end;

-- test engine: a lane group breaks

ruleset g: group_t do
  rule "lane breaks"
    groups[g] = G_OK & breaks < BREAK_LIMIT
  ==>
  begin
    groups[g] := G_BROKEN;
    breaks := breaks + 1;
  end;
end;

-- test engine: start a sweep and note the epochs it qualifies

-- A sweep that can neither qualify an epoch nor find a broken group only
-- delays the next one, so the model does not start it.

function sweep_useful(): boolean;
begin
  return (exists g: group_t do groups[g] = G_BROKEN end)
         | exists e: epoch_t do
             e < epoch_count & epochs[e].state = E_CLOSED & !epoch_busy(e)
           end;
end;

rule "sweep start"
  !sweep_running & sweep_useful()
==>
var ok: boolean;
begin
  sweep_running := true;
  sweep_group := 0;
  ok := true;
  for e: epoch_t do
    if e < epoch_count then
      if epochs[e].state = E_CLOSED | epochs[e].state = E_OPEN then
        ok := ok & epochs[e].state = E_CLOSED & !epoch_busy(e);
        epochs[e].qual := ok;
        epochs[e].worked := false;
      end;
    end;
  end;
end;

-- test engine: test the next group

rule "group test passes"
  sweep_running & sweep_group < GROUP_COUNT
  & groups[sweep_group] != G_BROKEN
==>
begin
  sweep_group := sweep_group + 1;
end;

rule "group test fails"
  sweep_running & sweep_group < GROUP_COUNT
  & groups[sweep_group] = G_BROKEN
==>
var g: group_t;
var abort: boolean;
begin
  g := sweep_group;
  groups[g] := G_FAILED;
  sweep_running := false;
  undefine sweep_group;
  abort := false;
  for e: epoch_t do
    if e < epoch_count then
      if epochs[e].state = E_OPEN | epochs[e].state = E_CLOSED then
        epochs[e].state := E_ABORTED;
        epochs[e].qual := false;
        abort := true;
      end;
    end;
  end;
  if abort then
    open := false;
    front_mode := F_ABORTING;
    for i: 0..QUEUE_DEPTH-1 do
      if i < queue_count then
        queue[i].cancel := true;
      end;
    end;
  elsif front_mode != F_ABORTING then
    -- repair at once because the array is idle
    assert job_count = 0 "failing sweep with a busy array and nothing to abort";
    groups[g] := G_OK;
  end;
end;

-- test engine: pass the sweep and commit what it qualified

rule "sweep pass"
  sweep_running & sweep_group = GROUP_COUNT
==>
begin
  sweep_running := false;
  undefine sweep_group;
  for e: epoch_t do
    if e < epoch_count then
      if epochs[e].state = E_CLOSED | epochs[e].state = E_OPEN then
        if epochs[e].qual then
          commit_epoch(e);
        end;
      end;
    end;
  end;
end;

-- abort: clear the aborted epochs once the array is idle

function commit_waiting(): boolean;
begin
  return exists e: epoch_t do e < epoch_count & epochs[e].state = E_COMMITTED end;
end;

rule "abort cleanup"
  front_mode = F_ABORTING & job_count = 0 & out_free() & !commit_waiting()
==>
var m: msg_t;
begin
  for s: slot_t do
    if context[s].pending then
      assert epochs[context[s].pend_epoch].state = E_ABORTED "pending entry of a live epoch at abort";
      undefine memory[s][idle_half(s)];
      context[s].pending := false;
      undefine context[s].pend_epoch;
      undefine context[s].pend_error;
      undefine context[s].pend_new;
    end;
  end;
  for e: epoch_t do
    if e < epoch_count then
      assert epochs[e].state = E_ABORTED "live epoch at abort cleanup";
    end;
  end;
  while epoch_count > 0 do
    retire_oldest();
  end;
  for g: group_t do
    if groups[g] = G_FAILED then
      groups[g] := G_OK;
    end;
  end;
  m.kind := M_ABORT;
  emit(m);
  front_mode := F_ACK_WAIT;
end;

-- properties

function finished(): boolean;
begin
  return tx_count = TX_COUNT & unresolved_count = 0 & inflight_count = 0
         & out_count = 0 & queue_count = 0 & job_count = 0 & epoch_count = 0
         & front_mode = F_NORMAL & !abort_seen;
end;

-- Hold the end of the run so that only an unfinished state counts as stuck.
rule "run complete"
  finished()
==>
begin
end;

invariant "every transmission commits exactly once"
  finished() -> forall t: tx_t do tx_committed[t] end;

invariant "committed buffer matches the reference"
  forall s: slot_t do
    context[s].has_committed
      -> (same_hits(memory[s][context[s].committed], ghost[s])
          & !memory[s][context[s].committed].bad)
  end;

invariant "committed buffer used no broken lane"
  forall s: slot_t do
    context[s].has_committed -> !memory[s][context[s].committed].taint
  end;

invariant "empty slot matches the reference"
  forall s: slot_t do
    !context[s].has_committed -> forall t: tx_t do ghost[s].hits[t] = 0 end
  end;

invariant "no transmission applied twice"
  forall s: slot_t do forall t: tx_t do ghost[s].hits[t] <= 1 end end;

invariant "committed buffer holds one transport block"
  forall s: slot_t do
    forall t: tx_t do forall u: tx_t do
      (ghost[s].hits[t] > 0 & ghost[s].hits[u] > 0) -> tx_block[t] = tx_block[u]
    end end
  end;

invariant "soft buffer holds one transport block"
  forall s: slot_t do
    context[s].has_committed
      -> forall t: tx_t do forall u: tx_t do
           (memory[s][context[s].committed].hits[t] > 0
            & memory[s][context[s].committed].hits[u] > 0)
           -> tx_block[t] = tx_block[u]
         end end
  end;

invariant "epoch limit"
  uncommitted() <= EPOCH_LIMIT;

liveness "all transmissions commit"
  finished();
