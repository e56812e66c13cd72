-- HARQ combiner pipeline

const
  SLOT_COUNT: 2;
  JOB_COUNT: 3;
  BURSTS: 2;
  BEATS: 2;
  BUFFER_SLOTS: 3;
  READ_LIMIT: 2;
  WRITE_LIMIT: 2;
  JOB_LIMIT: 2;
  EPOCH_LIMIT: 2;
  EPOCH_JOBS: 2;
  ERROR_LIMIT: 1;

type
  slot_t: 0..SLOT_COUNT-1;
  job_t: 0..JOB_COUNT-1;
  job_count_t: 0..JOB_COUNT;
  burst_t: 0..BURSTS-1;
  burst_count_t: 0..BURSTS;
  beat_t: 0..BEATS-1;
  half_t: 0..1;
  epoch_t: 0..EPOCH_LIMIT-1;
  epoch_count_t: 0..EPOCH_LIMIT;
  entry_t: 0..BUFFER_SLOTS-1;
  entry_count_t: 0..BUFFER_SLOTS;
  write_index_t: 0..WRITE_LIMIT-1;
  write_count_t: 0..WRITE_LIMIT;
  drain_t: 0..BUFFER_SLOTS+WRITE_LIMIT;
  hits_t: 0..2;

  content_t: record
    hits: array [job_t] of hits_t;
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

  job_state_t: enum { J_WAIT, J_RUN, J_RETIRED, J_DONE, J_CANCELLED };

  job_rec_t: record
    state: job_state_t;
    epoch: epoch_t;
    in_place: boolean;
    reads: boolean;
    read_half: half_t;
    write_half: half_t;
    issued: burst_count_t;
    written: burst_count_t;
    read_error: array [burst_t] of boolean;
    write_error: boolean;
    taint: boolean;
  end;

  entry_state_t: enum { S_READING, S_READY };

  buffer_entry_t: record
    job: job_t;
    burst: burst_t;
    state: entry_state_t;
    beats: beat_t;
    data: content_t;
  end;

  write_rec_t: record
    job: job_t;
    burst: burst_t;
    data: content_t;
  end;

  epoch_state_t: enum { E_OPEN, E_CLOSED, E_ABORTED };

  epoch_rec_t: record
    state: epoch_state_t;
    jobs: 0..EPOCH_JOBS;
    qual: boolean;
    worked: boolean;
  end;

  state_t: record
    -- job script and job records
    job_slot: array [job_t] of slot_t;
    job_new: array [job_t] of boolean;
    job_block: array [job_t] of job_t;
    jobs: array [job_t] of job_rec_t;
    next_job: job_count_t;
    split: boolean;

    -- context table and slot drain counters
    context: array [slot_t] of context_t;
    slot_writes: array [slot_t] of drain_t;

    -- slot buffer, oldest reservation first
    buffer: array [entry_t] of buffer_entry_t;
    buffer_count: entry_count_t;

    -- writes waiting for B, in issue order
    writes: array [write_index_t] of write_rec_t;
    write_count: write_count_t;

    -- epochs, oldest first
    epochs: array [epoch_t] of epoch_rec_t;
    epoch_count: epoch_count_t;
    open: boolean;
    aborting: boolean;

    -- test engine
    sweep_running: boolean;
    sweep_tested: boolean;
    broken: boolean;
    breaks: 0..1;

    -- soft buffer in DDR
    memory: array [slot_t] of array [half_t] of array [burst_t] of content_t;
    errors: 0..ERROR_LIMIT;

    -- reference contents of every committed buffer
    ghost: array [slot_t] of array [burst_t] of content_t;
  end;

var
  st: state_t;

-- helpers

function empty_content(): content_t;
var c: content_t;
begin
  for j: job_t do
    c.hits[j] := 0;
  end;
  c.bad := false;
  c.taint := false;
  return c;
end;

procedure add_job(var c: content_t; j: job_t);
begin
  if c.hits[j] < 2 then
    c.hits[j] := c.hits[j] + 1;
  end;
end;

function idle_half(var o: state_t; s: slot_t): half_t;
begin
  if o.context[s].has_committed then
    return 1 - o.context[s].committed;
  else
    return 0;
  end;
end;

function reads_out(var o: state_t): entry_count_t;
var n: entry_count_t;
begin
  n := 0;
  for i: entry_t do
    if i < o.buffer_count then
      if o.buffer[i].state = S_READING then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function writes_to(var o: state_t; s: slot_t): drain_t;
var n: drain_t;
begin
  n := 0;
  for i: entry_t do
    if i < o.buffer_count then
      if o.job_slot[o.buffer[i].job] = s then
        n := n + 1;
      end;
    end;
  end;
  for w: write_index_t do
    if w < o.write_count then
      if o.job_slot[o.writes[w].job] = s then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function returning(var o: state_t; i: entry_t): boolean;
begin
  if i >= o.buffer_count then
    return false;
  end;
  return o.buffer[i].state = S_READING;
end;

function can_write(var o: state_t): boolean;
begin
  if o.buffer_count = 0 then
    return false;
  end;
  if o.buffer[0].state != S_READY then
    return false;
  end;
  return o.buffer[0].beats < BEATS - 1 | o.write_count < WRITE_LIMIT;
end;

function epoch_busy(var o: state_t; e: epoch_t): boolean;
begin
  return exists j: job_t do o.jobs[j].state = J_RUN & o.jobs[j].epoch = e end;
end;

procedure mark_worked(e: epoch_t);
begin
  if st.epochs[e].state != E_ABORTED then
    st.epochs[e].worked := true;
  end;
end;

-- drop the oldest epoch and renumber the rest
procedure retire_oldest();
begin
  for e: epoch_t do
    if e + 1 < st.epoch_count then
      st.epochs[e] := st.epochs[e + 1];
    end;
  end;
  undefine st.epochs[st.epoch_count - 1];
  st.epoch_count := st.epoch_count - 1;
  for j: job_t do
    if st.jobs[j].state = J_RUN | st.jobs[j].state = J_RETIRED then
      if st.jobs[j].epoch = 0 then
        assert st.jobs[j].state = J_RETIRED "epoch retired with a running job";
        undefine st.jobs[j];
        st.jobs[j].state := J_DONE;
      else
        st.jobs[j].epoch := st.jobs[j].epoch - 1;
      end;
    end;
  end;
  for s: slot_t do
    if st.context[s].pending then
      assert st.context[s].pend_epoch != 0 "pending entry left by a retired epoch";
      st.context[s].pend_epoch := st.context[s].pend_epoch - 1;
    end;
  end;
end;

-- apply the oldest epoch to the reference buffers in job order
procedure ghost_commit(s: slot_t);
var touched: boolean;
var write_error: boolean;
var new_data: boolean;
begin
  touched := false;
  write_error := false;
  new_data := false;
  for j: job_t do
    if st.jobs[j].state = J_RETIRED & st.job_slot[j] = s then
      if st.jobs[j].epoch = 0 then
        touched := true;
        write_error := write_error | st.jobs[j].write_error;
        new_data := new_data | st.job_new[j];
      end;
    end;
  end;
  if !touched then
    return;
  end;

  if write_error then
    if new_data then
      for b: burst_t do
        st.ghost[s][b] := empty_content();
      end;
    end;
    return;
  end;

  for j: job_t do
    if st.jobs[j].state = J_RETIRED & st.job_slot[j] = s then
      if st.jobs[j].epoch = 0 then
        for b: burst_t do
          if st.job_new[j] | st.jobs[j].read_error[b] then
            st.ghost[s][b] := empty_content();
          end;
          add_job(st.ghost[s][b], j);
        end;
      end;
    end;
  end;
end;

-- commit the oldest epoch and flip its contexts
procedure commit_oldest();
var written: half_t;
begin
  assert !st.epochs[0].worked "epoch worked after the qualifying sweep started";
  for j: job_t do
    if st.jobs[j].state = J_RETIRED then
      if st.jobs[j].epoch = 0 then
        assert !st.jobs[j].taint "committed result used a broken lane";
      end;
    end;
  end;
  for s: slot_t do
    if st.context[s].pending then
      if st.context[s].pend_epoch = 0 then
        written := idle_half(st, s);
        if st.context[s].pend_error then
          if st.context[s].pend_new then
            st.context[s].has_committed := false;
            undefine st.context[s].committed;
            undefine st.memory[s];
          else
            undefine st.memory[s][written];
          end;
        else
          if st.context[s].has_committed then
            undefine st.memory[s][st.context[s].committed];
          end;
          st.context[s].has_committed := true;
          st.context[s].committed := written;
        end;
        st.context[s].pending := false;
        undefine st.context[s].pend_epoch;
        undefine st.context[s].pend_error;
        undefine st.context[s].pend_new;
      end;
    end;
    ghost_commit(s);
  end;
  retire_oldest();
end;

-- pipeline stages, each reading the state as it was at the clock edge

function can_start(var o: state_t): boolean;
var s: slot_t;
var running: job_count_t;
begin
  if o.aborting | o.next_job = JOB_COUNT then
    return false;
  end;
  running := 0;
  for k: job_t do
    if o.jobs[k].state = J_RUN then
      running := running + 1;
    end;
  end;
  if running = JOB_LIMIT then
    return false;
  end;
  s := o.job_slot[o.next_job];

  -- hold the job while an older epoch owns its slot
  if o.context[s].pending then
    if !o.open | o.context[s].pend_epoch != o.epoch_count - 1 then
      return false;
    end;
  end;

  -- stop at the uncommitted-epoch limit
  return o.epoch_count < EPOCH_LIMIT;
end;

function next_can_join(e: epoch_t): boolean;
var s: slot_t;
begin
  if st.next_job = JOB_COUNT then
    return false;
  end;
  s := st.job_slot[st.next_job];
  if st.context[s].pending then
    if st.context[s].pend_epoch != e then
      return false;
    end;
  end;
  return st.epoch_count < EPOCH_LIMIT;
end;

procedure start_stage(var o: state_t);
var j: job_t;
var s: slot_t;
var e: epoch_t;
begin
  j := o.next_job;
  s := o.job_slot[j];
  if !o.open then
    e := st.epoch_count;
    st.epoch_count := st.epoch_count + 1;
    st.epochs[e].state := E_OPEN;
    st.epochs[e].jobs := 0;
    st.epochs[e].qual := false;
    st.epochs[e].worked := false;
    st.open := true;
  end;
  e := st.epoch_count - 1;

  -- read the context and set pending in the same cycle
  st.jobs[j].state := J_RUN;
  st.jobs[j].epoch := e;
  st.jobs[j].write_half := idle_half(o, s);
  if o.context[s].pending then
    st.jobs[j].in_place := true;
    st.jobs[j].reads := !o.job_new[j];
    if st.jobs[j].reads then
      st.jobs[j].read_half := idle_half(o, s);
    end;
  else
    st.jobs[j].in_place := false;
    st.jobs[j].reads := !o.job_new[j] & o.context[s].has_committed;
    if st.jobs[j].reads then
      st.jobs[j].read_half := o.context[s].committed;
    end;
    st.context[s].pending := true;
    st.context[s].pend_epoch := e;
    st.context[s].pend_error := false;
    st.context[s].pend_new := false;
  end;
  st.context[s].pend_new := st.context[s].pend_new | o.job_new[j];
  st.jobs[j].issued := 0;
  st.jobs[j].written := 0;
  for b: burst_t do
    st.jobs[j].read_error[b] := false;
  end;
  st.jobs[j].write_error := false;
  st.jobs[j].taint := false;
  st.next_job := st.next_job + 1;

  st.epochs[e].jobs := st.epochs[e].jobs + 1;
  mark_worked(e);

  -- close when full, on the register request, or when no queued job could join
  if st.epochs[e].jobs = EPOCH_JOBS | (j = 0 & o.split) | !next_can_join(e) then
    st.epochs[e].state := E_CLOSED;
    st.open := false;
  end;
end;

-- reserve a slot-buffer entry and issue the read of the next burst
procedure issue_stage(var o: state_t);
var found: boolean;
var j: job_t;
var s: slot_t;
var b: burst_t;
var i: entry_t;
begin
  found := false;
  for k: job_t do
    if !found & o.jobs[k].state = J_RUN then
      if o.jobs[k].issued < BURSTS then
        j := k;
        found := true;
      end;
    end;
  end;
  if !found | o.buffer_count = BUFFER_SLOTS then
    return;
  end;
  s := o.job_slot[j];
  b := o.jobs[j].issued;
  if o.jobs[j].reads then
    if reads_out(o) = READ_LIMIT then
      return;
    end;

    -- hold the first read until earlier writes to the slot have B responses
    if b = 0 & o.slot_writes[s] != 0 then
      return;
    end;
  end;

  i := st.buffer_count;
  st.buffer_count := st.buffer_count + 1;
  st.buffer[i].job := j;
  st.buffer[i].burst := b;
  st.buffer[i].beats := 0;
  if o.jobs[j].reads then
    if o.jobs[j].in_place then
      assert o.context[s].pending & o.context[s].pend_epoch = o.jobs[j].epoch
             & o.jobs[j].read_half = idle_half(o, s)
             "in-place read of a half the epoch does not own";
    else
      assert o.context[s].has_committed & o.jobs[j].read_half = o.context[s].committed
             "read of a half that is not committed";
    end;
    assert !isundefined(o.memory[s][o.jobs[j].read_half][b].bad) "read of a burst with no data";
    st.buffer[i].state := S_READING;
    st.buffer[i].data := o.memory[s][o.jobs[j].read_half][b];
  else
    st.buffer[i].state := S_READY;
    st.buffer[i].data := empty_content();
    add_job(st.buffer[i].data, j);
    st.buffer[i].data.taint := o.broken;
  end;
  st.slot_writes[s] := st.slot_writes[s] + 1;
  st.jobs[j].issued := st.jobs[j].issued + 1;
  mark_worked(o.jobs[j].epoch);
end;

-- merge returning read data into its reserved entry
procedure read_stage(var o: state_t; i: entry_t; failed: boolean);
var j: job_t;
begin
  j := o.buffer[i].job;
  if failed then
    st.errors := st.errors + 1;
    st.buffer[i].data := empty_content();
    st.jobs[j].read_error[o.buffer[i].burst] := true;
  end;
  add_job(st.buffer[i].data, j);
  st.buffer[i].data.taint := st.buffer[i].data.taint | o.broken;
  st.buffer[i].state := S_READY;
  mark_worked(o.jobs[j].epoch);
end;

-- send the oldest entry on W and free it after its last beat
procedure write_stage(var o: state_t);
var w: write_index_t;
begin
  if o.buffer[0].beats < BEATS - 1 then
    st.buffer[0].beats := o.buffer[0].beats + 1;
    return;
  end;

  w := st.write_count;
  st.write_count := st.write_count + 1;
  st.writes[w].job := o.buffer[0].job;
  st.writes[w].burst := o.buffer[0].burst;
  st.writes[w].data := o.buffer[0].data;
  st.jobs[o.buffer[0].job].taint := st.jobs[o.buffer[0].job].taint | o.buffer[0].data.taint | o.broken;
  mark_worked(o.jobs[o.buffer[0].job].epoch);

  -- shift with the entries that other stages updated this cycle
  for k: entry_t do
    if k + 1 < st.buffer_count then
      st.buffer[k] := st.buffer[k + 1];
    end;
  end;
  undefine st.buffer[st.buffer_count - 1];
  st.buffer_count := st.buffer_count - 1;
end;

-- take the B response of the oldest write
procedure response_stage(var o: state_t; failed: boolean);
var j: job_t;
var s: slot_t;
var b: burst_t;
var h: half_t;
begin
  if o.write_count = 0 then
    return;
  end;
  j := o.writes[0].job;
  s := o.job_slot[j];
  b := o.writes[0].burst;
  h := o.jobs[j].write_half;
  assert o.context[s].pending & o.context[s].pend_epoch = o.jobs[j].epoch
         & h = idle_half(o, s)
         "write to a half the job does not own";
  if failed then
    st.errors := st.errors + 1;
    st.memory[s][h][b] := empty_content();
    st.memory[s][h][b].bad := true;
    st.context[s].pend_error := true;
    st.jobs[j].write_error := true;
  else
    st.memory[s][h][b] := o.writes[0].data;
  end;
  st.slot_writes[s] := st.slot_writes[s] - 1;
  st.jobs[j].written := st.jobs[j].written + 1;
  mark_worked(o.jobs[j].epoch);

  for k: write_index_t do
    if k + 1 < st.write_count then
      st.writes[k] := st.writes[k + 1];
    end;
  end;
  undefine st.writes[st.write_count - 1];
  st.write_count := st.write_count - 1;

  -- retire the job after its last response
  if st.jobs[j].written = BURSTS then
    st.jobs[j].state := J_RETIRED;
    undefine st.jobs[j].in_place;
    undefine st.jobs[j].reads;
    undefine st.jobs[j].read_half;
    undefine st.jobs[j].write_half;
    undefine st.jobs[j].issued;
    undefine st.jobs[j].written;
  end;
end;

-- A sweep that can neither qualify an epoch nor find the broken group only
-- delays the next one, so the model does not start it.
function sweep_useful(): boolean;
begin
  return st.broken
         | exists e: epoch_t do
             e < st.epoch_count & st.epochs[e].state = E_CLOSED & !epoch_busy(st, e)
           end;
end;

-- start a sweep and note the epochs it qualifies
procedure sweep_start(var o: state_t);
var ok: boolean;
begin
  st.sweep_running := true;
  st.sweep_tested := false;
  ok := true;
  for e: epoch_t do
    if e < o.epoch_count then
      if o.epochs[e].state != E_ABORTED then
        ok := ok & o.epochs[e].state = E_CLOSED & !epoch_busy(o, e);
        st.epochs[e].qual := ok;
        st.epochs[e].worked := false;
      end;
    end;
  end;
end;

-- test the lane group, which fails when it broke before the test
procedure sweep_test(var o: state_t);
begin
  if !o.broken then
    st.sweep_tested := true;
    return;
  end;
  st.sweep_running := false;
  if st.epoch_count = 0 then
    -- repair at once because nothing was started
    assert !(exists j: job_t do st.jobs[j].state = J_RUN end) "busy array with no epoch";
    st.broken := false;
    return;
  end;

  -- abort every uncommitted epoch and cancel the queued jobs
  for e: epoch_t do
    if e < st.epoch_count then
      st.epochs[e].state := E_ABORTED;
      st.epochs[e].qual := false;
    end;
  end;
  st.open := false;
  for j: job_t do
    if st.jobs[j].state = J_WAIT then
      st.jobs[j].state := J_CANCELLED;
    end;
  end;
  st.next_job := JOB_COUNT;
  st.aborting := true;
end;

-- pass the sweep and commit the epochs it qualified
procedure sweep_pass();
var more: boolean;
begin
  st.sweep_running := false;
  st.sweep_tested := false;
  more := st.epoch_count > 0;
  while more do
    if st.epochs[0].qual then
      commit_oldest();
      more := st.epoch_count > 0;
    else
      more := false;
    end;
  end;
end;

-- clear the aborted epochs once every write has its response
procedure abort_cleanup(var o: state_t);
begin
  if !o.aborting | o.buffer_count != 0 | o.write_count != 0 then
    return;
  end;
  if exists j: job_t do o.jobs[j].state = J_RUN end then
    return;
  end;
  for s: slot_t do
    if st.context[s].pending then
      undefine st.memory[s][idle_half(st, s)];
      st.context[s].pending := false;
      undefine st.context[s].pend_epoch;
      undefine st.context[s].pend_error;
      undefine st.context[s].pend_new;
    end;
  end;
  while st.epoch_count > 0 do
    retire_oldest();
  end;
  st.aborting := false;
  st.broken := false;
end;

-- job scripts: the first job is on slot 0 because the slots are alike

ruleset slot1: slot_t; slot2: slot_t; new0: boolean; new1: boolean; new2: boolean;
        split: boolean do
  startstate "reset"
  var slots: array [job_t] of slot_t;
  var news: array [job_t] of boolean;
  begin
    undefine st;
    slots[0] := 0;
    slots[1] := slot1;
    slots[2] := slot2;
    news[0] := new0;
    news[1] := new1;
    news[2] := new2;
    for j: job_t do
      st.job_slot[j] := slots[j];
      st.job_new[j] := news[j];
      st.job_block[j] := j;
      if !news[j] then
        for k: job_t do
          if k < j & slots[k] = slots[j] then
            st.job_block[j] := st.job_block[k];
          end;
        end;
      end;
      st.jobs[j].state := J_WAIT;
    end;
    st.next_job := 0;
    st.split := split;

    for s: slot_t do
      st.context[s].has_committed := false;
      st.context[s].pending := false;
      st.slot_writes[s] := 0;
      for b: burst_t do
        st.ghost[s][b] := empty_content();
      end;
    end;
    st.buffer_count := 0;
    st.write_count := 0;
    st.epoch_count := 0;
    st.open := false;
    st.aborting := false;
    st.sweep_running := false;
    st.sweep_tested := false;
    st.broken := false;
    st.breaks := 0;
    st.errors := 0;
  end;
end;

-- one clock cycle, with every input the memory and the test engine can give

ruleset read_return: 0..2*BUFFER_SLOTS; w_ready: boolean; b_valid: 0..2;
        sweep: 0..3; breaks: boolean do
  rule "clock"
    (read_return < 2*BUFFER_SLOTS -> returning(st, read_return % BUFFER_SLOTS))
    & (read_return >= BUFFER_SLOTS & read_return < 2*BUFFER_SLOTS -> st.errors < ERROR_LIMIT)
    & (b_valid > 0 -> st.write_count > 0)
    & (b_valid = 2 -> st.errors < ERROR_LIMIT
                      & !(read_return >= BUFFER_SLOTS & read_return < 2*BUFFER_SLOTS))
    & (w_ready -> can_write(st))
    & (sweep = 1 -> !st.sweep_running & !st.aborting & sweep_useful())
    & (sweep = 2 -> st.sweep_running & !st.sweep_tested)
    & (sweep = 3 -> st.sweep_running & st.sweep_tested)
    & (breaks -> st.breaks = 0)
  ==>
  var o: state_t;
  begin
    o := st;

    -- a sweep that starts in this cycle sees the jobs of this cycle as later
    if sweep = 1 then
      sweep_start(o);
    end;

    if can_start(o) then
      start_stage(o);
    end;
    issue_stage(o);
    if read_return < 2*BUFFER_SLOTS then
      read_stage(o, read_return % BUFFER_SLOTS, read_return >= BUFFER_SLOTS);
    end;
    if w_ready then
      write_stage(o);
    end;
    if b_valid > 0 then
      response_stage(o, b_valid = 2);
    end;
    if sweep = 2 then
      sweep_test(o);
    end;
    if sweep = 3 then
      sweep_pass();
    end;
    abort_cleanup(o);
    if breaks then
      st.broken := true;
      st.breaks := 1;
    end;
  end;
end;

-- properties

function finished(): boolean;
begin
  return st.next_job = JOB_COUNT & st.epoch_count = 0 & !st.aborting
         & st.buffer_count = 0 & st.write_count = 0
         & forall j: job_t do st.jobs[j].state = J_DONE | st.jobs[j].state = J_CANCELLED end;
end;

-- Hold the end of the run so that only an unfinished state counts as stuck.
rule "run complete"
  finished()
==>
begin
end;

invariant "committed buffer matches the reference"
  forall s: slot_t do forall b: burst_t do
    st.context[s].has_committed
      -> (forall j: job_t do
            st.memory[s][st.context[s].committed][b].hits[j] = st.ghost[s][b].hits[j]
          end
          & !st.memory[s][st.context[s].committed][b].bad)
  end end;

invariant "committed buffer used no broken lane"
  forall s: slot_t do forall b: burst_t do
    st.context[s].has_committed -> !st.memory[s][st.context[s].committed][b].taint
  end end;

invariant "empty slot matches the reference"
  forall s: slot_t do forall b: burst_t do
    !st.context[s].has_committed -> forall j: job_t do st.ghost[s][b].hits[j] = 0 end
  end end;

invariant "no job applied twice"
  forall s: slot_t do forall b: burst_t do forall j: job_t do
    st.ghost[s][b].hits[j] <= 1
  end end end;

invariant "soft buffer holds one transport block"
  forall s: slot_t do forall b: burst_t do
    st.context[s].has_committed
      -> forall j: job_t do forall k: job_t do
           (st.memory[s][st.context[s].committed][b].hits[j] > 0
            & st.memory[s][st.context[s].committed][b].hits[k] > 0)
           -> st.job_block[j] = st.job_block[k]
         end end
  end end;

invariant "drain counter matches the writes in flight"
  forall s: slot_t do st.slot_writes[s] = writes_to(st, s) end;

invariant "outstanding reads within the limit"
  reads_out(st) <= READ_LIMIT;

liveness "every job retires or is cancelled"
  finished();
