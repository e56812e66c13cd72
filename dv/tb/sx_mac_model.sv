// MAC and host model

module sx_mac_model #(
    parameter int SALT = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               irq,
          sx_apb_if.requester apb,
          sx_axis_if.source   llr,
          sx_axis_if.sink     res
);
  import sx_tb_pkg::*;
  import sx_tb_case_pkg::*;

  localparam int STATE_QUEUED = 1;
  localparam int ENABLE_POLL = 128;
  localparam int START_POLLS = 4000;
  localparam int EARLY_MARGIN = 64;
  localparam int STATUS_POLLS = 64;
  localparam int HOLD_POLL = 32;

  // A hold that looks for a failing sweep ends this long after it
  localparam longint unsigned HOLD_AFTER_FAILURE = 4000;

  typedef logic [LLR_BUS_W-1:0] llr_beat_t;
  typedef logic [RES_W-1:0] res_beat_t;

  typedef enum int {
    SENT,
    DONE,
    RELEASED,
    RESEND,
    CANCELLED
  } inst_state_e;

  sx_apb_bfm u_apb (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb)
  );

  sx_axis_src_bfm #(
      .DATA_W(LLR_BUS_W),
      .SALT  (SALT + 1)
  ) u_llr (
      .clk  (clk),
      .rst_n(rst_n),
      .axis (llr)
  );

  sx_axis_sink_bfm #(
      .DATA_W(RES_W),
      .SALT  (SALT + 2)
  ) u_res (
      .clk  (clk),
      .rst_n(rst_n),
      .axis (res)
  );

  // Case contents
  logic [11:0] config_addr[$];
  logic [31:0] config_data[$];
  logic [31:0] desc0[$];
  logic [31:0] desc1[$];
  logic [31:0] desc2[$];
  logic [31:0] desc3[$];
  llr_beat_t llr_data[$];
  bit llr_last[$];
  int llr_first[$];
  int llr_beats[$];
  res_beat_t exp_data[$];
  int exp_first[$];
  int exp_beats[$];
  string fault_kind[$];
  logic [39:0] fault_addr[$];
  int circulants[int];
  int iterations[int];
  int cb_circulants[longint];
  string points[int];
  bit intake_jobs[int];
  string pairs[int];

  // Job instances, one per push
  int inst_job[$];
  int inst_handle[$];
  inst_state_e inst_state[$];
  int inst_epoch[$];
  int inst_outcome[$];
  bit inst_cancel[$];
  int inst_rx_first[$];
  int inst_rx_beats[$];
  longint unsigned inst_llr_start[$];
  longint unsigned inst_llr_end[$];
  longint unsigned inst_decode_start[$];
  longint unsigned inst_decode_end[$];
  int inflight[$];
  int unresolved[$];
  int submit[$];
  res_beat_t rx_data[$];
  int job_inst[$];

  // Run state
  bit stop_request;
  bit finished;
  bit hold;
  bit push_lock;
  bit serial;
  int live;
  int pushes;
  int released;
  int commits;
  int aborts;
  int cancels;
  int prestaged;
  int packets_seen;
  bit ctrl_enable;
  logic [31:0] irq_enable;
  longint unsigned now;
  int sweep_kick;
  longint unsigned last_message;
  bit saw_result;
  bit memory_errors;
  bit saw_reject;
  int last_commit;
  bit seen_epochs[int];
  int results;

  // Abort race and epoch script options
  int race_pushes;
  int race_gap;
  int race_pushed;
  int push_limit;
  bit close_after[int];
  int wait_inst;
  int wait_commits;
  int same_first;
  int same_second;
  int sweep_now_push;
  int acks;
  int ack_push;
  int abort_newest;
  longint unsigned race_rng;
  bit sweep_request;

  // Refused pushes, retried as a MAC driver would until the handle is free
  int retry_limit;
  int retry_gap;
  int refused_pushes;
  int refusals;
  int refused_streaming;
  int early_reuses;
  int expect_refused;
  longint unsigned retry_longest;

  // Result stream held after a number of pushes or abort messages
  string sink_hold_event;
  int sink_hold_count;
  int sink_hold_length;
  int sink_stall;
  bit sink_holding;
  bit sink_hold_done;
  int sink_hold_aborts;
  int sink_hold_failures;
  int sink_hold_passes;
  bit expect_held_failure;
  longint unsigned sink_hold_begin;

  // Holds that end once the packet of push sink_hold_until has been taken,
  // or that look for a failing sweep, poll SWEEP_COUNT while they last
  int sink_hold_until;
  bit expect_held_window;
  longint unsigned sink_hold_end;
  longint unsigned held_failure_at;
  int held_window_cancels;
  bit rx_partial;

  // LLR stream paused at the packet of push llr_pause_push, so that the job
  // has started and the decoder waits for its LLRs
  int llr_pause_push;
  int llr_pause_length;

  // Repair status read after each ABORT_ACK
  bit repair_read;
  logic [31:0] repair_groups;
  logic [31:0] repair_status;

  // CTRL.ENABLE cleared before push enable_clear_at and set again
  // enable_hold cycles after push enable_set_at, with the jobs pushed in
  // between checked as queued; epochs expected per push, and EPOCH_JOBS
  // lowered once push lower_push has started
  int enable_clear_at;
  int enable_set_at;
  int enable_hold;
  int hold_sweep_every;
  int expect_hold_mode;
  int expect_uncommitted;
  bit expect_hold_abort;
  bit held_handle[JOBS];
  bit wait_running[int];
  int expect_epoch[$];
  int lower_push;
  int lower_value;
  int lower_queued;
  bit lower_done;
  int lower_first_epoch;
  int lower_counts[int];
  bit cancel_errors;
  bit res_in_packet;
  int pause_push;
  int pause_hold;

  // Length flags checked in the status table, and results that left before
  // their packets were taken, whose trailers may lack a flag seen later
  bit status_flags;
  bit early_result[int];
  int res_kind;
  int res_handle;
  longint unsigned trailer_at[JOBS];

  // Host faults for the negative runs: a wrong tag or inverted LLRs on job 0
  string break_name;

  initial begin
    string close_text;
    serial = 0;
    if (!$value$plusargs("break=%s", break_name)) break_name = "";
    sweep_kick = plusarg_int("sweep_kick", 0);

    // Read the abort race and epoch script options
    race_pushes = plusarg_int("abort_race", 0);
    race_gap = plusarg_int("race_gap", 0);
    push_limit = plusarg_int("push_limit", 0);
    wait_inst = plusarg_int("wait_push", -1);
    wait_commits = plusarg_int("wait_commits", 1);
    same_first = plusarg_int("same_epoch_first", -1);
    same_second = plusarg_int("same_epoch_second", -1);
    sweep_now_push = plusarg_int("sweep_now_push", -1);
    race_rng = rng_seed(plusarg_int("seed", 1), SALT + 5);
    retry_limit = plusarg_int("push_retry_limit", 200000);
    retry_gap = plusarg_int("push_retry_gap", 16);
    expect_refused = plusarg_int("expect_refused", 0);
    expect_held_failure = plusarg_int("expect_held_failure", 0) != 0;
    sink_hold_until = plusarg_int("sink_hold_until", -1);
    expect_held_window = plusarg_int("expect_held_window", 0) != 0;
    plusarg_pair("llr_pause", "length", -1, 0, llr_pause_push, llr_pause_length);
    read_sink_hold();
    read_enable_script();
    if ($value$plusargs("close_after=%s", close_text)) begin
      string fields[$];
      split_commas(close_text, fields);
      foreach (fields[i]) close_after[fields[i].atoi()] = 1;
    end
    now = 0;
    clear();
  end

  always @(posedge clk) now++;

  // Forget every instance, keep the loaded case
  function automatic void clear();
    inst_job.delete();
    inst_handle.delete();
    inst_state.delete();
    inst_epoch.delete();
    inst_outcome.delete();
    inst_cancel.delete();
    inst_rx_first.delete();
    inst_rx_beats.delete();
    inst_llr_start.delete();
    inst_llr_end.delete();
    inst_decode_start.delete();
    inst_decode_end.delete();
    inflight.delete();
    repair_read   = 0;
    repair_groups = '0;
    repair_status = '0;
    unresolved.delete();
    submit.delete();
    rx_data.delete();
    job_inst.delete();
    for (int j = 0; j < desc0.size(); j++) begin
      submit.push_back(j);
      job_inst.push_back(-1);
    end
    stop_request = 0;
    finished = 0;
    hold = 0;
    push_lock = 0;
    live = 0;
    pushes = 0;
    released = 0;
    commits = 0;
    aborts = 0;
    cancels = 0;
    prestaged = -1;
    packets_seen = 0;
    ctrl_enable = 0;
    irq_enable = '0;
    last_message = 0;
    saw_result = 0;
    memory_errors = 0;
    saw_reject = 0;
    last_commit = -1;
    seen_epochs.delete();
    results = 0;
    sweep_request = 0;
    race_pushed = 0;
    refused_pushes = 0;
    refusals = 0;
    refused_streaming = 0;
    early_reuses = 0;
    retry_longest = 0;
    sink_holding = 0;
    sink_hold_done = 0;
    sink_hold_aborts = 0;
    sink_hold_failures = 0;
    sink_hold_passes = 0;
    sink_hold_begin = 0;
    sink_hold_end = 0;
    held_failure_at = 0;
    held_window_cancels = 0;
    rx_partial = 0;
    acks = 0;
    ack_push = -1;
    abort_newest = -1;
    foreach (held_handle[h]) held_handle[h] = 0;
    lower_queued = -1;
    lower_done = 0;
    lower_first_epoch = -1;
    lower_counts.delete();
    res_in_packet = 0;
    early_result.delete();
    u_llr.flush();
    u_res.flush();
  endfunction

  // Case loading
  function automatic void load_case(string dir);
    case_beat_t wide_data[$];
    bit last_flags[$];
    read_config(dir, config_addr, config_data);
    read_jobs(dir, desc0, desc1, desc2, desc3);
    read_beats(dir, "llr.hex", LLR_BUS_W / 4, llr_data, llr_last, llr_first, llr_beats);
    read_beats(dir, "expected.hex", RES_W / 4, wide_data, last_flags, exp_first, exp_beats);
    exp_data.delete();
    foreach (wide_data[i]) exp_data.push_back(wide_data[i][RES_W-1:0]);
    if (llr_first.size() != desc0.size())
      note_error($sformatf("llr.hex holds %0d packets for %0d jobs", llr_first.size(), desc0.size()
                 ));
    if (exp_first.size() != desc0.size())
      note_error($sformatf(
                 "expected.hex holds %0d packets for %0d jobs", exp_first.size(), desc0.size()));
    read_faults(dir, fault_kind, fault_addr);
    read_meta(dir, points, intake_jobs, circulants, iterations, cb_circulants);
    read_meta_pairs(dir, pairs);
    $display("case %s: %0d jobs, %0d LLR beats, %0d result beats, %0d faults, %0d config writes",
             dir, desc0.size(), llr_data.size(), exp_data.size(), fault_kind.size(),
             config_addr.size());
    clear();
  endfunction

  // First job whose expected outcome is decoded, or -1
  function automatic int first_decodable();
    foreach (exp_first[job]) begin
      if (exp_data[exp_first[job]+exp_beats[job]-1][1:0] == 2'(OUTCOME_DECODED)) return job;
    end
    return -1;
  endfunction

  // Configuration, then CTRL.ENABLE
  task automatic apply_config();
    bit ctrl_written;
    ctrl_written = 0;
    foreach (config_addr[i]) begin
      logic [31:0] data;
      data = config_data[i];
      if (config_addr[i] == REG_CTRL && enable_clear_at == 0) data[CTRL_ENABLE] = 0;
      u_apb.write_expect(config_addr[i], data, 0);
      if (config_addr[i] == REG_CTRL) begin
        ctrl_written = 1;
        ctrl_enable  = data[CTRL_ENABLE];
      end
      if (config_addr[i] == REG_IRQ_ENABLE) irq_enable = config_data[i];
    end
    if (!ctrl_written) begin
      ctrl_enable = enable_clear_at != 0;
      u_apb.write_expect(REG_CTRL, 32'(ctrl_enable) << CTRL_ENABLE, 0);
    end
    if (!ctrl_enable) $display("[%0d] CTRL.ENABLE left clear", now);
  endtask

  // Queue a job's packet on the LLR stream
  function automatic void stream_packet(int job);
    for (int b = 0; b < llr_beats[job]; b++) begin
      llr_beat_t data;
      data = llr_data[llr_first[job]+b];
      if (break_name == "llr_sign" && job == 0) begin
        for (int i = 0; i < LLRS_PER_BEAT; i++) data[8*i+:8] = -data[8*i+:8];
      end
      u_llr.push(data, llr_last[llr_first[job]+b]);
    end
  endfunction

  // Put the first job's packet on the stream before any push
  function automatic void prestage_first();
    if (submit.size() == 0) return;
    stream_packet(submit[0]);
    prestaged = submit[0];
  endfunction

  task automatic take_lock();
    while (push_lock) @(posedge clk);
    push_lock = 1;
  endtask

  // Push jobs while handles are free
  task automatic push_loop();
    forever begin
      while (submit.size() == 0 || hold || live >= JOBS || (serial && inflight.size() > 0)
             || (push_limit > 0 && aborts == 0 && pushes >= push_limit)) begin
        @(posedge clk);
      end
      take_lock();
      if (submit.size() == 0 || hold || live >= JOBS) begin
        push_lock = 0;
        continue;
      end
      if (inst_job.size() == enable_clear_at && ctrl_enable) begin
        u_apb.write_expect(REG_CTRL, 32'h0, 0);
        ctrl_enable = 0;
        $display("[%0d] CTRL.ENABLE cleared before push %0d", now, enable_clear_at);
      end
      push_one(0);
      push_lock = 0;
    end
  endtask

  // Push the next submitted job; a job pushed while an abort awaits its
  // acknowledge must come back cancelled
  task automatic push_one(input bit cancel);
    int job;
    int inst;
    logic [31:0] value;
    job = submit[0];
    u_apb.write_expect(REG_JOB_DESC0, desc0[job], 0);
    u_apb.write_expect(REG_JOB_DESC0 + 12'h4, desc1[job], 0);
    u_apb.write_expect(REG_JOB_DESC0 + 12'h8, desc2[job], 0);
    u_apb.write_expect(REG_JOB_DESC0 + 12'hC,
                       desc3[job] ^ (break_name == "desc_tag" && job == 0 ? 32'h0001_0000 : 32'h0),
                       0);
    if (prestaged == job) prestaged = -1;
    else stream_packet(job);
    inst = inst_job.size();
    inst_job.push_back(job);
    inst_handle.push_back(pushes % JOBS);
    inst_state.push_back(SENT);
    inst_epoch.push_back(-1);
    inst_outcome.push_back(-1);
    inst_cancel.push_back(cancel);
    inst_rx_first.push_back(0);
    inst_rx_beats.push_back(0);
    inst_llr_start.push_back(0);
    inst_llr_end.push_back(0);
    inst_decode_start.push_back(0);
    inst_decode_end.push_back(0);
    if (serial) begin
      u_apb.read_ok(REG_DECODE_CYCLES, value);
      inst_decode_start[inst] = 64'(value);
    end
    push_until_taken(inst);
    pushes++;
    live++;
    inflight.push_back(inst);
    if (!cancel) unresolved.push_back(inst);
    void'(submit.pop_front());
    u_apb.read_ok(REG_JOB_HANDLE, value);
    if (value[4:0] != 5'(inst_handle[inst]) || !value[8])
      note_error($sformatf(
                 "JOB_HANDLE 0x%h after push %0d, expected handle %0d",
                 value,
                 pushes - 1,
                 inst_handle[inst]
                 ));
    $display("[%0d] push job %0d as handle %0d%0s", now, job, inst_handle[inst],
             cancel ? " before ABORT_ACK" : "");
    if (!ctrl_enable && enable_set_at >= 0) held_handle[inst_handle[inst]] = 1;
    if (wait_running.exists(inst)) wait_started(inst);

    // Close the epoch or request a sweep after chosen pushes. The close
    // waits for the job to start, because EPOCH_CLOSE closes the open epoch
    // and a job still queued belongs to none yet.
    if (close_after.exists(inst)) begin
      logic [31:0] word;
      int polls;
      polls = 0;
      do begin
        u_apb.read_ok(REG_JOB_STATUS + 12'(32 * inst_handle[inst]), word);
        polls++;
      end while (word[2:0] == 3'(STATE_QUEUED) && polls < 4000);
      if (word[2:0] == 3'(STATE_QUEUED))
        note_error($sformatf("push %0d never left the queue before EPOCH_CLOSE", inst));
      u_apb.write_expect(REG_CTRL, (32'(ctrl_enable) << CTRL_ENABLE) | (32'h1 << CTRL_EPOCH_CLOSE),
                         0);
      $display("[%0d] EPOCH_CLOSE written after push %0d", now, inst);
    end
    if (inst == sweep_now_push) begin
      u_apb.write_expect(REG_CTRL, (32'(ctrl_enable) << CTRL_ENABLE) | (32'h1 << CTRL_SWEEP_NOW),
                         0);
      $display("[%0d] SWEEP_NOW written after push %0d", now, inst);
    end
  endtask

  // Read +sink_hold=EVENT,COUNT,LENGTH
  function automatic void read_sink_hold();
    string text;
    string fields[$];
    sink_hold_event = "";
    if (!$value$plusargs("sink_hold=%s", text)) return;
    split_commas(text, fields);
    if (fields.size() != 3 || !(fields[0] inside {"push", "abort"})) begin
      note_error($sformatf("sink_hold=%s: expected push or abort, a count and a length", text));
      return;
    end
    sink_hold_event  = fields[0];
    sink_hold_count  = fields[1].atoi();
    sink_hold_length = fields[2].atoi();
  endfunction

  // Offer no LLR beat for a while once the first beat of push
  // llr_pause_push has been taken, so that the intake has reached the job
  task automatic llr_pause_loop();
    int gap;
    if (llr_pause_push < 0) return;
    while (inst_job.size() <= llr_pause_push || inst_llr_start[llr_pause_push] == 0) @(posedge clk);
    gap = u_llr.gap;
    u_llr.set_gap(100);
    $display("[%0d] LLR stream paused for %0d cycles at the packet of push %0d", now,
             llr_pause_length, llr_pause_push);
    repeat (llr_pause_length) @(posedge clk);
    u_llr.set_gap(gap);
    $display("[%0d] LLR stream resumed", now);
  endtask

  // Read the ENABLE script and the epoch expectations
  function automatic void read_enable_script();
    string text;
    string fields[$];
    enable_clear_at = plusarg_int("enable_clear_at", -1);
    plusarg_pair("enable_set_at", "length", -1, 0, enable_set_at, enable_hold);
    if (enable_clear_at >= 0 && enable_set_at < 0)
      note_error("enable_clear_at given without enable_set_at");
    expect_uncommitted = plusarg_int("expect_uncommitted", -1);
    hold_sweep_every = plusarg_int("hold_sweep_every", 0);
    expect_hold_mode = plusarg_int("expect_hold_mode", -1);
    expect_hold_abort = plusarg_int("expect_hold_abort", 0) != 0;
    cancel_errors = plusarg_int("cancel_errors", 0) != 0;
    status_flags = plusarg_int("status_flags", 0) != 0;
    plusarg_pair("pause_after_start", "length", -1, 0, pause_push, pause_hold);
    wait_running.delete();
    if ($value$plusargs("wait_running=%s", text)) begin
      split_commas(text, fields);
      foreach (fields[i]) wait_running[fields[i].atoi()] = 1;
    end
    expect_epoch.delete();
    if ($value$plusargs("expect_epochs=%s", text)) begin
      split_commas(text, fields);
      foreach (fields[i]) expect_epoch.push_back(fields[i].atoi());
    end
    plusarg_pair("epoch_jobs_at", "value", -1, 0, lower_push, lower_value);
  endfunction

  // Poll the status entry of push INST until it leaves QUEUED
  task automatic wait_started(int inst);
    logic [31:0] word;
    int polls;
    polls = 0;
    do begin
      u_apb.read_ok(REG_JOB_STATUS + 12'(32 * inst_handle[inst]), word);
      polls++;
    end while (word[2:0] == 3'(STATE_QUEUED) && polls < START_POLLS);
    if (word[2:0] == 3'(STATE_QUEUED))
      note_error($sformatf("push %0d (job %0d) never left the queue", inst, inst_job[inst]));
    else
      $display(
          "[%0d] push %0d (job %0d) reads state %0d, epoch %0d",
          now,
          inst,
          inst_job[inst],
          word[2:0],
          word[15:8]
      );
  endtask

  // The latest push that took HANDLE
  function automatic int inst_of_handle(int handle);
    for (int i = inst_handle.size() - 1; i >= 0; i--) if (inst_handle[i] == handle) return i;
    return -1;
  endfunction

  // Jobs pushed while ENABLE is clear read QUEUED and count as outstanding,
  // and no rejected result has raised IRQ_STATUS.REJECT
  task automatic check_held();
    logic [31:0] status;
    logic [31:0] irq_status;
    int held;
    held = 0;
    foreach (held_handle[handle]) begin
      logic [31:0] word;
      int inst;
      if (!held_handle[handle]) continue;
      held++;
      inst = inst_of_handle(handle);
      u_apb.read_ok(REG_JOB_STATUS + 12'(32 * handle), word);
      if (word[2:0] != 3'(STATE_QUEUED))
        note_error($sformatf(
                   "status of handle %0d (job %0d) is state %0d with errors 0x%h while CTRL.ENABLE is clear, expected queued",
                   handle,
                   inst_job[inst],
                   word[2:0],
                   word[21:16]
                   ));
    end
    u_apb.read_ok(REG_STATUS, status);
    if (int'(status[5:0]) < held)
      note_error($sformatf(
                 "STATUS.OUTSTANDING %0d with %0d jobs pushed while CTRL.ENABLE is clear",
                 status[5:0],
                 held
                 ));
    u_apb.read_ok(REG_IRQ_STATUS, irq_status);
    if (irq_status[IRQ_REJECT] && !saw_reject)
      note_error($sformatf(
                 "IRQ_STATUS 0x%h has REJECT set while CTRL.ENABLE is clear and no rejected result was received",
                 irq_status
                 ));
  endtask

  // Keep CTRL.ENABLE clear for enable_hold cycles once enable_set_at jobs are
  // pushed, checking the held jobs as it goes, then set it
  task automatic enable_loop();
    logic [31:0] status;
    int waited;
    if (enable_set_at < 0) return;
    while (pushes < enable_set_at) @(posedge clk);
    waited = 0;
    forever begin
      take_lock();
      if (waited == 0)
        $display(
            "[%0d] CTRL.ENABLE kept clear for %0d cycles after push %0d",
            now,
            enable_hold,
            enable_set_at - 1
        );
      check_held();

      // Request sweeps while held, so that a forced fault can fail them
      if (hold_sweep_every > 0 && waited % hold_sweep_every == 0 && waited < enable_hold) begin
        u_apb.write_expect(REG_CTRL, 32'h1 << CTRL_SWEEP_NOW, 0);
        $display("[%0d] CTRL.SWEEP_NOW written with CTRL.ENABLE clear", now);
      end
      push_lock = 0;
      if (waited >= enable_hold) break;
      repeat (ENABLE_POLL) @(posedge clk);
      waited += ENABLE_POLL;
    end
    take_lock();
    u_apb.read_ok(REG_STATUS, status);
    if (expect_uncommitted >= 0 && int'(status[14:12]) != expect_uncommitted)
      note_error($sformatf(
                 "setup not reached: STATUS.UNCOMMITTED %0d before CTRL.ENABLE is set, expected %0d",
                 status[14:12],
                 expect_uncommitted
                 ));
    if (expect_hold_abort && aborts == 0)
      note_error("setup not reached: no abort message while CTRL.ENABLE was clear");
    if (expect_hold_mode >= 0 && int'(status[9:8]) != expect_hold_mode)
      note_error($sformatf(
                 "setup not reached: STATUS.MODE %0d before CTRL.ENABLE is set, expected %0d",
                 status[9:8],
                 expect_hold_mode
                 ));
    u_apb.write_expect(REG_CTRL, 32'h1 << CTRL_ENABLE, 0);
    ctrl_enable = 1;
    foreach (held_handle[handle]) held_handle[handle] = 0;
    push_lock = 0;
    $display("[%0d] CTRL.ENABLE set, STATUS 0x%h before it, %0d commits and %0d aborts so far",
             now, status, commits, aborts);
  endtask

  // Lower EPOCH_JOBS once push lower_push has started, and find the first
  // push that had not started when the write completed
  task automatic lower_loop();
    logic [31:0] word;
    int polls;
    if (lower_push < 0) return;
    while (inst_job.size() <= lower_push || !ctrl_enable) @(posedge clk);
    take_lock();
    polls = 0;
    do begin
      u_apb.read_ok(REG_JOB_STATUS + 12'(32 * inst_handle[lower_push]), word);
      polls++;
    end while (word[2:0] == 3'(STATE_QUEUED) && polls < START_POLLS);
    u_apb.write_expect(REG_EPOCH_JOBS, 32'(lower_value), 0);
    lower_queued = inst_job.size();
    for (int i = lower_push + 1; i < inst_job.size(); i++) begin
      u_apb.read_ok(REG_JOB_STATUS + 12'(32 * inst_handle[i]), word);
      if (word[2:0] == 3'(STATE_QUEUED)) begin
        lower_queued = i;
        break;
      end
    end
    lower_done = 1;
    push_lock  = 0;
    $display(
        "[%0d] EPOCH_JOBS written to %0d after push %0d started, push %0d still queued after it",
        now, lower_value, lower_push, lower_queued);
  endtask

  // Clear CTRL.ENABLE once push pause_push has started, so that the jobs
  // behind it wait for ENABLE alone, and set it again pause_hold cycles later
  task automatic pause_loop();
    logic [31:0] word;
    int queued;
    int waited;
    if (pause_push < 0) return;
    while (inst_job.size() <= pause_push || !ctrl_enable) @(posedge clk);
    take_lock();
    wait_started(pause_push);
    u_apb.write_expect(REG_CTRL, 32'h0, 0);
    ctrl_enable = 0;
    queued = 0;
    for (int i = pause_push + 1; i < inst_job.size(); i++) begin
      u_apb.read_ok(REG_JOB_STATUS + 12'(32 * inst_handle[i]), word);
      if (word[2:0] != 3'(STATE_QUEUED)) continue;
      held_handle[inst_handle[i]] = 1;
      queued++;
    end
    if (queued == 0)
      note_error($sformatf(
                 "setup not reached: no job queued behind push %0d when CTRL.ENABLE was cleared",
                 pause_push
                 ));
    push_lock = 0;
    $display("[%0d] CTRL.ENABLE cleared after push %0d started, %0d jobs queued behind it", now,
             pause_push, queued);
    waited = 0;
    forever begin
      take_lock();
      check_held();
      push_lock = 0;
      if (waited >= pause_hold) break;
      repeat (ENABLE_POLL) @(posedge clk);
      waited += ENABLE_POLL;
    end
    take_lock();
    u_apb.write_expect(REG_CTRL, 32'h1 << CTRL_ENABLE, 0);
    ctrl_enable = 1;
    foreach (held_handle[handle]) held_handle[handle] = 0;
    push_lock = 0;
    $display("[%0d] CTRL.ENABLE set again", now);
  endtask

  // Epoch of a decoded result against the expectations
  function automatic void check_epoch(int inst);
    int epoch;
    epoch = inst_epoch[inst];
    if (inst < expect_epoch.size() && expect_epoch[inst] >= 0 && epoch != expect_epoch[inst])
      note_error($sformatf(
                 "push %0d (job %0d) ran in epoch %0d, expected epoch %0d",
                 inst,
                 inst_job[inst],
                 epoch,
                 expect_epoch[inst]
                 ));
    if (lower_push < 0) return;
    if (inst == 0) lower_first_epoch = epoch;
    if (!lower_done) begin
      note_error($sformatf("push %0d finished before EPOCH_JOBS was lowered", inst));
      return;
    end
    if (inst <= lower_push && epoch != lower_first_epoch)
      note_error($sformatf(
                 "push %0d (job %0d), started before EPOCH_JOBS was lowered, ran in epoch %0d, not in epoch %0d of push 0",
                 inst,
                 inst_job[inst],
                 epoch,
                 lower_first_epoch
                 ));
    if (inst >= lower_queued && epoch == lower_first_epoch)
      note_error($sformatf(
                 "push %0d (job %0d), still queued after EPOCH_JOBS was lowered to %0d, ran in epoch %0d of push 0",
                 inst,
                 inst_job[inst],
                 lower_value,
                 epoch
                 ));
    if (epoch == lower_first_epoch) return;
    if (!lower_counts.exists(epoch)) lower_counts[epoch] = 0;
    lower_counts[epoch]++;
    if (lower_counts[epoch] > lower_value)
      note_error($sformatf(
                 "epoch %0d holds %0d jobs (push %0d the last) after EPOCH_JOBS was lowered to %0d",
                 epoch,
                 lower_counts[epoch],
                 inst,
                 lower_value
                 ));
  endfunction

  // No result of a held job leaves while ENABLE is clear. Note the cycle in
  // which each result's trailer leaves.
  always @(posedge clk) begin
    if (!rst_n) res_in_packet <= 0;
    else if (res.tvalid && res.tready) begin
      if (!res_in_packet) begin
        res_kind   = int'(res.tdata[3:0]);
        res_handle = int'(res.tdata[12:8]);
        if (res_kind == KIND_RESULT && !ctrl_enable && held_handle[res_handle])
          note_error($sformatf(
                     "result of handle %0d (job %0d) sent while CTRL.ENABLE is clear",
                     res_handle,
                     inst_job[inst_of_handle(
                         res_handle
                     )]
                     ));
      end
      if (res.tlast && res_kind == KIND_RESULT) trailer_at[res_handle] = now;
      res_in_packet <= !res.tlast;
    end
  end

  // Packet of push INST fully taken on s_llr
  function automatic bit packet_taken(int inst);
    return inst < packets_seen;
  endfunction

  // Check after a refused push that it changed nothing: JOB_HANDLE still
  // names the last queued job, and the handle's status entry still shows the
  // job that holds it
  task automatic check_refusal(int inst);
    int occupant;
    logic [31:0] value;
    logic [31:0] word0;
    logic [31:0] word1;
    occupant = inst - JOBS;
    if (occupant < 0) begin
      note_error($sformatf(
                 "push %0d (job %0d) refused, but handle %0d was never used since reset",
                 inst,
                 inst_job[inst],
                 inst_handle[inst]
                 ));
      return;
    end
    u_apb.read_ok(REG_JOB_HANDLE, value);
    if (value[4:0] != 5'(inst_handle[inst-1]) || !value[8])
      note_error($sformatf(
                 "JOB_HANDLE 0x%h after a refused push, expected handle %0d of the last push",
                 value,
                 inst_handle[inst-1]
                 ));
    u_apb.read_ok(REG_JOB_STATUS + 12'(32 * inst_handle[inst]), word0);
    u_apb.read_ok(REG_JOB_STATUS + 12'(32 * inst_handle[inst] + 4), word1);
    if (word1[15:0] != desc3[inst_job[occupant]][31:16])
      note_error($sformatf(
                 "status of handle %0d shows tag 0x%h after a refused push, expected job %0d",
                 inst_handle[inst],
                 word1[15:0],
                 inst_job[occupant]
                 ));
    if (inst_state[occupant] == CANCELLED && word0[2:0] != 3'(STATE_CANCELLED))
      note_error($sformatf(
                 "status of handle %0d is state %0d after a refused push, expected cancelled",
                 inst_handle[inst],
                 word0[2:0]
                 ));
    $display("[%0d] push of job %0d into handle %0d refused, held by job %0d (%0s, packet %0s)",
             now, inst_job[inst], inst_handle[inst], inst_job[occupant],
             inst_state[occupant].name(), packet_taken(occupant) ? "taken" : "still streamed");
  endtask

  // Write JOB_PUSH until the block takes the job. A push is refused while the
  // next handle is in use, and the descriptor registers keep the job, so only
  // JOB_PUSH is written again. Refusal past the retry limit is a hang.
  task automatic push_until_taken(int inst);
    int occupant;
    bit refused;
    bit streaming;
    longint unsigned first_refusal;
    logic [31:0] word1;
    occupant = inst - JOBS;
    u_apb.write(REG_JOB_PUSH, 32'h1, refused);
    if (refused) begin
      refused_pushes++;
      first_refusal = now;
      streaming = occupant >= 0 && !packet_taken(occupant);
      check_refusal(inst);
      while (refused) begin
        refusals++;
        if (now - first_refusal > longint'(retry_limit)) begin
          note_error($sformatf(
                     "hang: push of job %0d into handle %0d refused for %0d cycles, held by job %0d (%0s, packet %0s)",
                     inst_job[inst],
                     inst_handle[inst],
                     now - first_refusal,
                     occupant >= 0 ? inst_job[occupant] : -1,
                     occupant >= 0 ? inst_state[occupant].name() : "none",
                     occupant >= 0 && packet_taken(
                         occupant
                     ) ? "taken" : "still streamed"
                     ));
          return;
        end
        repeat (retry_gap) @(posedge clk);
        u_apb.write(REG_JOB_PUSH, 32'h1, refused);
      end
      if (streaming && inst_cancel[occupant]) refused_streaming++;
      if (now - first_refusal > retry_longest) retry_longest = now - first_refusal;
      $display("[%0d] push of job %0d into handle %0d taken after %0d cycles", now, inst_job[inst],
               inst_handle[inst], now - first_refusal);

      // Show the new job in the handle's status entry
      u_apb.read_ok(REG_JOB_STATUS + 12'(32 * inst_handle[inst] + 4), word1);
      if (word1[15:0] != desc3[inst_job[inst]][31:16] || word1[23:16] != desc3[inst_job[inst]][7:0])
        note_error($sformatf(
                   "status of handle %0d shows tag 0x%h slot %0d after the push of job %0d",
                   inst_handle[inst],
                   word1[15:0],
                   word1[23:16],
                   inst_job[inst]
                   ));
    end

    // Fail a handle taken while its last job's packet is still drained,
    // because the handle stays in use until the intake has taken the packet
    if (occupant >= 0 && !packet_taken(occupant)) begin
      early_reuses++;
      note_error($sformatf(
                 "push of job %0d into handle %0d taken while job %0d's packet is still drained",
                 inst_job[inst],
                 inst_handle[inst],
                 inst_job[occupant]
                 ));
    end
  endtask

  // Hold the result stream for a while after the chosen event, and count the
  // failing sweeps in the hold
  task automatic sink_hold_loop();
    logic [31:0] count;
    if (sink_hold_event == "" || sink_hold_done) return;
    if (sink_hold_event == "push") while (pushes < sink_hold_count) @(posedge clk);
    else while (aborts < sink_hold_count) @(posedge clk);
    sink_stall = u_res.stall;
    u_res.set_stall(100);
    sink_holding = 1;
    sink_hold_begin = now;
    sink_hold_aborts = aborts;
    u_apb.read_ok(REG_SWEEP_COUNT, count);
    sink_hold_failures = int'(count[31:16]);
    sink_hold_passes   = int'(count[15:0]);
    if (sink_hold_until >= 0) begin
      $display("[%0d] result stream held after %0s %0d until the packet of push %0d is taken", now,
               sink_hold_event, sink_hold_count, sink_hold_until);
      poll_hold(sink_hold_failures);
    end else if (expect_held_window) begin
      $display("[%0d] result stream held for %0d cycles after %0s %0d", now, sink_hold_length,
               sink_hold_event, sink_hold_count);
      poll_hold(sink_hold_failures);
    end else begin
      $display("[%0d] result stream held for %0d cycles after %0s %0d", now, sink_hold_length,
               sink_hold_event, sink_hold_count);
      repeat (sink_hold_length) @(posedge clk);
    end
    u_apb.read_ok(REG_SWEEP_COUNT, count);
    sink_hold_failures = int'(count[31:16]) - sink_hold_failures;
    sink_hold_passes   = int'(count[15:0]) - sink_hold_passes;
    release_sink();
  endtask

  // Poll SWEEP_COUNT while the stream is held, until the hold's packet is
  // taken, LENGTH cycles have passed, or a hold that looks for a failing
  // sweep has run on for HOLD_AFTER_FAILURE cycles. At the first failing
  // sweep, note how many jobs cancelled by an earlier abort still have their
  // results in the block: those in flight less the packets that the sink
  // holds unread.
  task automatic poll_hold(int failures_before);
    logic [31:0] count;
    while (now - sink_hold_begin < longint'(sink_hold_length)
           && !(sink_hold_until >= 0 && packet_taken(
        sink_hold_until
    ))) begin
      repeat (HOLD_POLL) @(posedge clk);
      if (held_failure_at != 0) begin
        if (expect_held_window && now - held_failure_at >= HOLD_AFTER_FAILURE) break;
        continue;
      end
      u_apb.read_ok(REG_SWEEP_COUNT, count);
      if (int'(count[31:16]) > failures_before) begin
        held_failure_at = now;
        held_window_cancels = cancelled_in_flight() - sink_packets() - int'(rx_partial);
        $display(
            "[%0d] failing sweep seen in the hold, %0d cancelled results of an earlier abort not yet sent",
            now, held_window_cancels);
      end
    end
    if (sink_hold_until >= 0 && !packet_taken(sink_hold_until))
      note_error($sformatf(
                 "hang: the packet of push %0d (job %0d) not taken %0d cycles into the result stream hold, %0d of %0d packets taken",
                 sink_hold_until,
                 sink_hold_until < inst_job.size() ? inst_job[sink_hold_until] : -1,
                 now - sink_hold_begin,
                 packets_seen,
                 inst_job.size()
                 ));
  endtask

  function automatic int cancelled_in_flight();
    int count;
    count = 0;
    foreach (inflight[i]) if (inst_cancel[inflight[i]]) count++;
    return count;
  endfunction

  // Whole packets taken by the sink and not yet read
  function automatic int sink_packets();
    int count;
    count = 0;
    foreach (u_res.last_queue[i]) if (u_res.last_queue[i]) count++;
    return count;
  endfunction

  function automatic void release_sink();
    if (!sink_holding) return;
    u_res.set_stall(sink_stall);
    sink_holding   = 0;
    sink_hold_done = 1;
    sink_hold_end  = now;
    $display(
        "[%0d] result stream released after %0d cycles, %0d passing and %0d failing sweeps in the hold",
        now, now - sink_hold_begin, sink_hold_passes, sink_hold_failures);
  endfunction

  // Keep a job queued until enough commits have arrived
  task automatic wait_loop();
    logic [31:0] word;
    if (wait_inst < 0) return;
    while (inst_job.size() <= wait_inst) @(posedge clk);
    while (commits < wait_commits && aborts == 0) begin
      repeat (64) @(posedge clk);
      take_lock();
      u_apb.read_ok(REG_JOB_STATUS + 12'(32 * inst_handle[wait_inst]), word);
      push_lock = 0;
      if (commits < wait_commits && aborts == 0 && word[2:0] != 3'(STATE_QUEUED)) begin
        note_error($sformatf(
                   "push %0d (job %0d) is in state %0d after %0d commits, expected queued",
                   wait_inst,
                   inst_job[wait_inst],
                   word[2:0],
                   commits
                   ));
        return;
      end
    end
    $display("[%0d] push %0d stayed queued until commit %0d", now, wait_inst, commits);
  endtask

  // Result packets

  task automatic receive_packet(output int first, output int beats);
    res_beat_t data;
    bit last;
    first = rx_data.size();
    beats = 0;
    do begin
      u_res.get_beat(data, last);
      rx_partial = !last;
      rx_data.push_back(data);
      beats++;
    end while (!last);
    last_message = now;
  endtask

  // Compare a released result with the expected packet
  function automatic void release_result(int inst);
    int job;
    int first;
    job = inst_job[inst];
    inst_state[inst] = RELEASED;
    live--;
    if (job_inst[job] >= 0) begin
      note_error($sformatf("job %0d released twice", job));
      return;
    end
    job_inst[job] = inst;
    released++;
    first = inst_rx_first[inst];
    if (inst_rx_beats[inst] != exp_beats[job]) begin
      note_error($sformatf(
                 "job %0d: %0d result beats, expected %0d", job, inst_rx_beats[inst], exp_beats[job]
                 ));
      return;
    end
    for (int b = 0; b < exp_beats[job]; b++) begin
      res_beat_t expected;
      res_beat_t got;
      res_beat_t mask;
      expected = exp_data[exp_first[job]+b];
      got = rx_data[first+b];
      mask = result_mask(b, exp_beats[job]);
      if (b == exp_beats[job] - 1 && early_result.exists(inst)) begin
        mask[9:8] = '0;
        if ((got[9:8] & ~expected[9:8]) != '0)
          note_error($sformatf(
                     "job %0d trailer length flags 0x%h, expected at most 0x%h",
                     job,
                     got[9:8],
                     expected[9:8]
                     ));
      end
      if ((expected & mask) != (got & mask)) begin
        note_error($sformatf(
                   "job %0d beat %0d expected %h got %h", job, b, expected & mask, got & mask));
        return;
      end
    end
    $display("[%0d] job %0d released, handle %0d, epoch %0d, outcome %0d", now, job,
             inst_handle[inst], inst_epoch[inst], inst_outcome[inst]);
  endfunction

  function automatic void remove_unresolved(int inst);
    foreach (unresolved[i]) begin
      if (unresolved[i] == inst) begin
        unresolved.delete(i);
        return;
      end
    end
  endfunction

  task automatic take_result(int first, int beats);
    int inst;
    int job;
    res_beat_t header;
    res_beat_t trailer;
    logic [31:0] value;
    if (inflight.size() == 0) begin
      note_error("result packet with no job in flight");
      return;
    end
    inst = inflight.pop_front();
    job = inst_job[inst];
    header = rx_data[first];
    trailer = rx_data[first+beats-1];
    inst_rx_first[inst] = first;
    inst_rx_beats[inst] = beats;
    inst_epoch[inst] = int'(header[23:16]);
    inst_outcome[inst] = int'(trailer[1:0]);
    seen_epochs[inst_epoch[inst]] = 1;
    saw_result = 1;
    results++;
    if (inst == same_second && same_first >= 0 && inst_epoch[same_first] != inst_epoch[inst])
      note_error($sformatf(
                 "push %0d ran in epoch %0d and push %0d in epoch %0d, expected one epoch",
                 same_first,
                 inst_epoch[same_first],
                 inst,
                 inst_epoch[inst]
                 ));
    if (header[12:8] != 5'(inst_handle[inst]))
      note_error($sformatf(
                 "result for job %0d carries handle %0d, pushed as %0d",
                 job,
                 header[12:8],
                 inst_handle[inst]
                 ));
    if (header[47:32] != desc3[job][31:16])
      note_error($sformatf(
                 "result carries tag 0x%h, expected job %0d with tag 0x%h",
                 header[47:32],
                 job,
                 desc3[job][31:16]
                 ));
    if (serial) begin
      u_apb.read_ok(REG_DECODE_CYCLES, value);
      inst_decode_end[inst] = 64'(value);
    end

    if (trailer[1:0] == 2'(OUTCOME_DECODED)) check_epoch(inst);
    if (status_flags && (!packet_taken(
            inst
        ) || inst_llr_end[inst] + EARLY_MARGIN > trailer_at[inst_handle[inst]]))
      early_result[inst] = 1;
    if (inst_cancel[inst] && cancel_errors
        && trailer[9:8] != exp_data[exp_first[job]+exp_beats[job]-1][9:8])
      note_error($sformatf(
                 "cancelled job %0d (push %0d) trailer errors 0x%h, expected length flags 0x%h of its packet",
                 job,
                 inst,
                 trailer[12:8],
                 exp_data[exp_first[job]+exp_beats[job]-1][9:8]
                 ));

    // Jobs pending when an abort arrived come back cancelled
    if (inst_cancel[inst]) begin
      if (trailer[1:0] != 2'(OUTCOME_CANCELLED))
        note_error(
            $sformatf(
            "job %0d pushed before ABORT_ACK returned outcome %0d, not cancelled", job, trailer[1:0]
            ));
      inst_state[inst] = CANCELLED;
      cancels++;
      live--;
      $display("[%0d] job %0d cancelled, handle %0d", now, job, inst_handle[inst]);
      return;
    end

    case (int'(trailer[1:0]))
      OUTCOME_DECODED: begin
        inst_state[inst] = DONE;
        if (ack_push >= 0 && inst >= ack_push && 8'(inst_epoch[inst] - abort_newest - 1) >= 8'd128)
          note_error($sformatf(
                     "job %0d pushed after ABORT_ACK ran in epoch %0d, not after aborted epoch %0d",
                     job,
                     inst_epoch[inst],
                     abort_newest
                     ));
        if (inst_epoch[inst] == last_commit)
          note_error($sformatf("job %0d result in epoch %0d after its commit", job, last_commit));
      end
      OUTCOME_CANCELLED: note_error($sformatf("job %0d cancelled with no abort message", job));
      default: begin
        if (trailer[1:0] == 2'(OUTCOME_REJECTED)) saw_reject = 1;
        remove_unresolved(inst);
        release_result(inst);
      end
    endcase
  endtask

  task automatic take_commit(int first);
    int epoch;
    int kept  [$];
    bit found;
    epoch = int'(rx_data[first][23:16]);
    found = 0;
    foreach (unresolved[i]) begin
      int inst;
      inst = unresolved[i];
      if (inst_state[inst] == DONE && inst_epoch[inst] == epoch) begin
        release_result(inst);
        found = 1;
      end else begin
        if (!found && inst_state[inst] == DONE)
          note_error($sformatf("commit of epoch %0d before older epoch %0d", epoch, inst_epoch[inst]
                     ));
        kept.push_back(inst);
      end
    end
    unresolved = kept;

    // Every committed epoch carried a result
    if (!found && !seen_epochs.exists(epoch))
      note_error($sformatf("commit of epoch %0d, which no result carried", epoch));
    commits++;
    last_commit = epoch;
    $display("[%0d] commit epoch %0d", now, epoch);
  endtask

  task automatic take_abort(int first);
    int newest;
    int oldest;
    int resend[$];
    logic [31:0] status;
    newest = int'(rx_data[first][23:16]);
    oldest = int'(rx_data[first][39:32]);
    aborts++;
    $display("[%0d] abort epochs %0d to %0d", now, oldest, newest);

    // A job cancelled by an earlier abort sends its result ahead of this message
    foreach (inflight[i]) begin
      if (inst_cancel[inflight[i]])
        note_error($sformatf(
                   "abort of epochs %0d to %0d sent ahead of the result of job %0d (push %0d), cancelled by an earlier abort",
                   oldest,
                   newest,
                   inst_job[inflight[i]],
                   inflight[i]
                   ));
    end

    // Stop pushing, then let a push in progress finish
    hold = 1;
    take_lock();

    // Drop the aborted results and expect the rest cancelled
    foreach (unresolved[i]) begin
      int inst;
      inst = unresolved[i];
      if (inst_state[inst] == DONE) begin
        if (8'(inst_epoch[inst] - oldest) > 8'(newest - oldest))
          note_error($sformatf(
                     "abort of epochs %0d to %0d drops job %0d of epoch %0d",
                     oldest,
                     newest,
                     inst_job[inst],
                     inst_epoch[inst]
                     ));
        live--;
      end else begin
        inst_cancel[inst] = 1;
      end
      inst_state[inst] = RESEND;
      resend.push_back(inst_job[inst]);
    end
    unresolved.delete();

    // Push a few more jobs before the acknowledge, which must come back cancelled
    if (race_pushes > 0) begin
      int count;
      count = 1 + int'(rng_draw(race_rng, race_pushes));
      for (int i = 0; i < count && submit.size() > 0 && live < JOBS; i++) begin
        repeat (rng_draw(race_rng, race_gap + 1)) @(posedge clk);
        resend.push_back(submit[0]);
        push_one(1);
        race_pushed++;
      end
      repeat (rng_draw(race_rng, race_gap + 1)) @(posedge clk);
    end

    // Acknowledge, then resubmit in the original order
    u_apb.read_ok(REG_STATUS, status);
    if (!status[STATUS_ABORT_WAIT])
      note_error($sformatf("STATUS 0x%h after an abort message", status));
    u_apb.write_expect(REG_CTRL, (32'(ctrl_enable) << CTRL_ENABLE) | (32'h1 << CTRL_ABORT_ACK), 0);
    u_apb.read_ok(REG_STATUS, status);
    if (status[STATUS_ABORT_WAIT]) note_error($sformatf("STATUS 0x%h after ABORT_ACK", status));
    repair_status = status;
    u_apb.read_ok(REG_FAILED_GROUPS, repair_groups);
    repair_read = 1;
    acks++;
    ack_push = inst_job.size();
    abort_newest = newest;
    for (int i = resend.size() - 1; i >= 0; i--) submit.push_front(resend[i]);
    $display("[%0d] ABORT_ACK written, %0d jobs to resubmit", now, resend.size());
    hold = 0;
    push_lock = 0;
  endtask

  task automatic receive_loop();
    forever begin
      int first;
      int beats;
      receive_packet(first, beats);
      case (int'(rx_data[first][3:0]))
        KIND_RESULT: take_result(first, beats);
        KIND_COMMIT: begin
          if (beats != 1) note_error("commit message longer than one beat");
          take_commit(first);
        end
        KIND_ABORT: begin
          if (beats != 1) note_error("abort message longer than one beat");
          take_abort(first);
        end
        default: note_error($sformatf("packet of unknown kind %0d", rx_data[first][3:0]));
      endcase
      if (released == desc0.size() && inflight.size() == 0 && unresolved.size() == 0
          && submit.size() == 0)
        finished = 1;
    end
  endtask

  // Request a sweep when results wait long for a commit, or when the
  // testbench asks for one
  task automatic kick_loop();
    forever begin
      @(posedge clk);
      if (sweep_request) begin
        take_lock();
        u_apb.write_expect(REG_CTRL, (32'(ctrl_enable) << CTRL_ENABLE) | (32'h1 << CTRL_SWEEP_NOW),
                           0);
        push_lock = 0;
        sweep_request = 0;
        $display("[%0d] CTRL.SWEEP_NOW written on request", now);
      end
      if (sweep_kick > 0 && unresolved.size() > 0 && inflight.size() == 0
          && now - last_message > longint'(sweep_kick)) begin
        $display("[%0d] no commit for %0d cycles, writing CTRL.SWEEP_NOW", now, sweep_kick);
        u_apb.write_expect(REG_CTRL, (32'(ctrl_enable) << CTRL_ENABLE) | (32'h1 << CTRL_SWEEP_NOW),
                           0);
        last_message = now;
      end
    end
  endtask

  // Track packets accepted on the LLR stream
  always @(posedge clk) begin
    if (rst_n && llr.tvalid && llr.tready) begin
      if (packets_seen < inst_job.size()) begin
        if (inst_llr_start[packets_seen] == 0) inst_llr_start[packets_seen] = now;
        inst_llr_end[packets_seen] = now;
      end
      if (llr.tlast) packets_seen++;
    end
  end

  // Whether a soft-buffer read of ADDRESS can come from one job only, and that
  // job has LLRs taken. Only retransmissions read, so the read belongs to the
  // single retransmission of its slot pushed and without a result.
  function automatic bit read_owner_started(logic [39:0] address);
    int slot;
    int owners;
    bit started;
    slot = slot_of_address(address, config_addr, config_data);
    owners = 0;
    started = 0;
    foreach (inflight[i]) begin
      int job;
      job = inst_job[inflight[i]];
      if (desc0[job][27] || int'(desc3[job][7:0]) != slot) continue;
      owners++;
      started = inst_llr_start[inflight[i]] != 0;
    end
    return owners == 1 && started;
  endfunction

  // Whether a decoded result waits for the commit of its epoch
  function automatic bit epoch_results_waiting();
    foreach (unresolved[i]) if (inst_state[unresolved[i]] == DONE) return 1;
    return 0;
  endfunction

  // Run the case until every job is released or a stop is requested
  task automatic run();
    apply_config();
    fork
      begin
        fork
          push_loop();
          receive_loop();
          kick_loop();
          begin
            wait_loop();
            forever @(posedge clk);
          end
          begin
            sink_hold_loop();
            forever @(posedge clk);
          end
          begin
            llr_pause_loop();
            forever @(posedge clk);
          end
          begin
            enable_loop();
            forever @(posedge clk);
          end
          begin
            lower_loop();
            forever @(posedge clk);
          end
          begin
            pause_loop();
            forever @(posedge clk);
          end
          while (!finished && !stop_request) @(posedge clk);
        join_any
        disable fork;
      end
    join
    if (push_lock) push_lock = 0;
    release_sink();
  endtask

  // Closing checks

  task automatic check_status_table();
    int first_inst;
    first_inst = inst_job.size() > JOBS ? inst_job.size() - JOBS : 0;
    for (int inst = first_inst; inst < inst_job.size(); inst++) begin
      logic [31:0] word[8];
      res_beat_t trailer;
      string mismatch;
      int expected_state;
      int job;
      job = inst_job[inst];
      for (int w = 0; w < 8; w++) begin
        u_apb.read_ok(REG_JOB_STATUS + 12'(32 * inst_handle[inst] + 4 * w), word[w]);
      end

      // An array-failed job has no final state of its own in the status table
      case (inst_state[inst])
        CANCELLED: expected_state = STATE_CANCELLED;
        RESEND: expected_state = STATE_ABORTED;
        default: begin
          expected_state = STATE_COMMITTED;
          if (inst_outcome[inst] == OUTCOME_REJECTED) expected_state = STATE_REJECTED;
          if (inst_outcome[inst] == OUTCOME_ARRAY_FAILED) expected_state = int'(word[0][2:0]);
        end
      endcase
      if (word[0][2:0] != 3'(expected_state)) begin
        note_error($sformatf(
                   "status of handle %0d (job %0d) is state %0d, expected %0d",
                   inst_handle[inst],
                   job,
                   word[0][2:0],
                   expected_state
                   ));
        continue;
      end
      if (inst_state[inst] == CANCELLED && cancel_errors
          && word[0][17:16] != exp_data[exp_first[job]+exp_beats[job]-1][9:8])
        note_error($sformatf(
                   "status of handle %0d (cancelled job %0d) has errors 0x%h, expected length flags 0x%h of its packet",
                   inst_handle[inst],
                   job,
                   word[0][21:16],
                   exp_data[exp_first[job]+exp_beats[job]-1][9:8]
                   ));
      if (inst_state[inst] == RELEASED && status_flags
          && (word[0][17:16] & exp_data[exp_first[job]+exp_beats[job]-1][9:8])
          != exp_data[exp_first[job]+exp_beats[job]-1][9:8])
        note_error($sformatf(
                   "status of handle %0d (job %0d) has errors 0x%h after the run, expected length flags 0x%h of its packet",
                   inst_handle[inst],
                   job,
                   word[0][21:16],
                   exp_data[exp_first[job]+exp_beats[job]-1][9:8]
                   ));
      if (inst_state[inst] != RELEASED) continue;
      trailer  = rx_data[inst_rx_first[inst]+inst_rx_beats[inst]-1];
      mismatch = status_mismatch(word, trailer, inst_epoch[inst], desc3[job]);
      if (mismatch != "")
        note_error($sformatf("status of handle %0d (job %0d) %s", inst_handle[inst], job, mismatch
                   ));
    end
  endtask

  task automatic check_interrupts();
    logic [31:0] status;
    logic [31:0] expected;
    u_apb.read_ok(REG_IRQ_STATUS, status);
    expected = '0;
    expected[IRQ_RESULT] = saw_result;
    expected[IRQ_COMMIT] = commits > 0;
    expected[IRQ_ABORT] = aborts > 0;
    expected[IRQ_SB_ERROR] = memory_errors;
    expected[IRQ_REJECT] = saw_reject;
    if ((status & 32'h37) != expected)
      note_error($sformatf(
                 "IRQ_STATUS 0x%h, expected 0x%h in bits 5, 4, 2, 1 and 0", status, expected));
    @(posedge clk);
    if (irq != |(status & irq_enable))
      note_error($sformatf(
                 "irq %0d with IRQ_STATUS 0x%h and IRQ_ENABLE 0x%h", irq, status, irq_enable));
    u_apb.write_expect(REG_IRQ_STATUS, status, 0);
    u_apb.read_ok(REG_IRQ_STATUS, status);
    if (status != '0) note_error($sformatf("IRQ_STATUS 0x%h after clearing", status));
    repeat (2) @(posedge clk);
    if (irq) note_error("irq high with IRQ_STATUS clear");
  endtask

  // Every push ends in a final state, every job has one compared result, and
  // every packet went both ways
  function automatic void check_final_states();
    foreach (inst_state[inst]) begin
      if (!(inst_state[inst] inside {RELEASED, CANCELLED, RESEND}))
        note_error($sformatf(
                   "push %0d (job %0d, handle %0d) ended %0s, not in a final state",
                   inst,
                   inst_job[inst],
                   inst_handle[inst],
                   inst_state[inst].name()
                   ));
    end
    foreach (job_inst[job]) begin
      if (job_inst[job] < 0) note_error($sformatf("job %0d has no compared result", job));
    end
    if (results != inst_job.size())
      note_error($sformatf("%0d result packets for %0d pushes", results, inst_job.size()));
    if (packets_seen != inst_job.size() || u_llr.pending() != 0)
      note_error($sformatf(
                 "%0d of %0d LLR packets taken, %0d beats left on s_llr",
                 packets_seen,
                 inst_job.size(),
                 u_llr.pending()
                 ));
    if (u_res.available() != 0)
      note_error($sformatf("%0d result beats after the last packet", u_res.available()));
  endfunction

  // Wait for the packets that the block drains after their results, as it
  // does for cancelled, rejected and array-failed jobs, with a bound of 20
  // cycles a beat
  task automatic wait_packets();
    longint unsigned limit;
    limit = now + 2000 + 20 * longint'(u_llr.pending());
    while ((packets_seen < inst_job.size() || u_llr.pending() != 0) && now < limit) @(posedge clk);
  endtask

  // Directed expectations: refused pushes and the held result stream
  function automatic void check_expectations();
    if (refused_streaming < expect_refused)
      note_error($sformatf(
                 "%0d pushes refused while a cancelled job's packet held the handle, expected at least %0d",
                 refused_streaming,
                 expect_refused
                 ));
    if (sink_hold_event != "" && !sink_hold_done)
      note_error($sformatf(
                 "result stream hold after %0s %0d was never %0s",
                 sink_hold_event,
                 sink_hold_count,
                 sink_holding ? "released" : "applied"
                 ));
    if (sink_hold_until >= 0) check_held_drain();
    if (expect_held_window && held_window_cancels <= 0)
      note_error($sformatf(
                 "no failing sweep seen in the result stream hold while a job cancelled by an earlier abort still had its result in the block (%0d at the first failure)",
                 held_window_cancels
                 ));
    if (expect_held_failure && (sink_hold_failures == 0 || aborts <= sink_hold_aborts))
      note_error($sformatf(
                 "%0d failing sweeps while the result stream was held and %0d abort messages after it began, expected an abort",
                 sink_hold_failures,
                 aborts - sink_hold_aborts
                 ));
  endfunction

  // The packet that ended the hold belongs to a cancelled or rejected job and
  // was taken whole while the stream was held, after the failing sweep that
  // cancelled it
  function automatic void check_held_drain();
    int inst;
    int drained;
    inst = sink_hold_until;
    if (inst >= inst_job.size() || !packet_taken(inst)) begin
      note_error($sformatf("the packet of push %0d was never taken", inst));
      return;
    end
    if (!(inst_outcome[inst] inside {OUTCOME_CANCELLED, OUTCOME_REJECTED}))
      note_error($sformatf(
                 "push %0d (job %0d) ended with outcome %0d, expected cancelled or rejected",
                 inst,
                 inst_job[inst],
                 inst_outcome[inst]
                 ));
    if (inst_llr_end[inst] < sink_hold_begin || inst_llr_end[inst] > sink_hold_end)
      note_error($sformatf(
                 "the last beat of push %0d was taken at cycle %0d, outside the hold from %0d to %0d",
                 inst,
                 inst_llr_end[inst],
                 sink_hold_begin,
                 sink_hold_end
                 ));
    if (inst_outcome[inst] == OUTCOME_CANCELLED
        && (held_failure_at == 0 || inst_llr_end[inst] <= held_failure_at))
      note_error($sformatf(
                 "the last beat of cancelled push %0d was taken at cycle %0d, not after a failing sweep seen in the hold (cycle %0d)",
                 inst,
                 inst_llr_end[inst],
                 held_failure_at
                 ));
    drained = 0;
    foreach (inst_job[i]) begin
      if (inst_outcome[i] inside {OUTCOME_CANCELLED, OUTCOME_REJECTED} && packet_taken(
              i
          ) && inst_llr_end[i] >= sink_hold_begin && inst_llr_end[i] <= sink_hold_end)
        drained++;
    end
    $display(
        "held stream: push %0d (job %0d, outcome %0d) taken whole at cycle %0d, hold %0d to %0d, failing sweep seen at %0d, %0d cancelled or rejected packets ended in the hold",
        inst, inst_job[inst], inst_outcome[inst], inst_llr_end[inst], sink_hold_begin,
        sink_hold_end, held_failure_at, drained);
  endfunction

  // Handles never pushed since reset read as free
  task automatic check_free_handles();
    for (int handle = inst_job.size(); handle < JOBS; handle++) begin
      logic [31:0] word;
      u_apb.read_ok(REG_JOB_STATUS + 12'(32 * handle), word);
      if (word[2:0] != 3'(STATE_FREE))
        note_error($sformatf("status of handle %0d, never pushed, is state %0d", handle, word[2:0]
                   ));
    end
  endtask

  // No handle in use, no abort pending and no epoch uncommitted
  function automatic bit status_settled(logic [31:0] status);
    return status[5:0] == 0 && !status[STATUS_QUEUE_FULL] && !status[STATUS_ABORT_WAIT]
        && status[14:12] == 0;
  endfunction

  task automatic closing_checks();
    logic [31:0] status;
    wait_packets();
    check_final_states();
    check_expectations();

    // Poll STATUS, because the last handle frees only once the intake has
    // taken its packet, a few cycles after the packet's last beat
    for (int read = 0; read < STATUS_POLLS; read++) begin
      u_apb.read_ok(REG_STATUS, status);
      if (status_settled(status)) break;
    end
    if (!status_settled(status))
      note_error(
          $sformatf(
          "STATUS 0x%h at the end: handles in use, an abort pending or epochs uncommitted", status
          ));
    check_status_table();
    check_free_handles();
    check_interrupts();
  endtask

endmodule
