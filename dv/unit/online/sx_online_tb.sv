// Online test unit testbench

module sx_online_tb;
  import sx_pkg::*;

  localparam int JOBS_MAX = 4096;
  localparam int EPOCHS_MAX = 1024;
  localparam int BEATS = sx_sweep_pkg::SWEEP_BEATS;
  localparam int CONTROL_W = sx_sweep_pkg::SWEEP_CONTROL_W;
  localparam int BEAT_W = CONTROL_W + 4 + SHIFT_W + GROUP_LANES * POST_W;
  localparam int RESP_W = 176;
  localparam int RESP_LAG = 6;
  localparam int SWEEP_LIMIT = 250000;

  // Job outcomes
  localparam int FATE_NONE = 0;
  localparam int FATE_COMMITTED = 1;
  localparam int FATE_ABORTED = 2;
  localparam int FATE_CANCELLED = 3;
  localparam int FATE_FAILED = 4;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  sx_epoch_if epoch_bus ();
  sx_commit_if ctx_bus ();
  sx_commit_if msg_bus ();
  sx_drain_if comb_drain ();
  sx_drain_if out_drain ();
  sx_repair_if repair_bus ();
  sx_lane_test_if test_bus ();
  sx_cfg_if cfg_bus ();
  sx_sweep_if sweep_bus ();

  sx_online_test dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch         (epoch_bus),
      .ctx_commit    (ctx_bus),
      .msg           (msg_bus),
      .drain_combiner(comb_drain),
      .drain_output  (out_drain),
      .repair        (repair_bus),
      .lane_test     (test_bus),
      .cfg           (cfg_bus),
      .sweep         (sweep_bus)
  );

  // ---------------------------------------------------------------------------
  // Knobs and state of the running case

  string case_name;
  int errors;
  int case_errors;
  int passed_cases = 0;
  int failed_cases = 0;

  int cb_min, cb_max;  // decode cycles of a code block
  int cbs_max;  // code blocks per job
  int ready_pct;  // ready probability of the commit and message ports
  int front_hold;  // jobs do not leave the queue (CTRL.ENABLE low)
  int ack_delay;  // host acknowledge of an abort
  int resubmit;  // host resubmits aborted and cancelled jobs
  int start_slow;  // context table answers late
  int start_busy;  // context table holds every other start for thousands of cycles
  int block_job;  // job whose slot is pending in the epoch of block_on_job
  int block_on_job;

  // Jobs
  int job_epoch[JOBS_MAX];
  int job_cbs[JOBS_MAX];
  int job_fate[JOBS_MAX];
  longint job_drain_time[JOBS_MAX];
  int job_combined[JOBS_MAX];
  int job_output[JOBS_MAX];
  int jobs_pushed;
  int jobs_started;
  int waiting[$];  // queued job numbers, oldest first
  int resend[$];

  // Epochs as seen by the testbench
  int epoch_jobs_seen[EPOCHS_MAX];
  int epoch_results[EPOCHS_MAX];
  longint epoch_drain_time[EPOCHS_MAX];
  int epoch_state[EPOCHS_MAX];  // 0 none, 1 uncommitted, 2 committed, 3 aborted
  int epochs_opened;  // absolute count of epochs that took a job
  int next_commit;  // absolute number of the next epoch to commit
  int next_commit_message;  // and of the next commit message
  int last_abs_epoch;

  // Sweeps
  longint sweep_start_time;
  longint sweep_pass_time;
  int sweeps_passed;
  int sweeps_failed;
  int group_tests;
  logic sweep_active_q;
  int broken[GROUPS];  // 1: column response, 2: bank write path
  int failed_expect[GROUPS];

  // Stream of results and messages at the output
  int stream_kind[$];  // 0 result, 1 commit, 2 abort, 3 cancelled, 4 failed
  int stream_value[$];

  // Load measurement
  longint busy_cycles;
  longint measured_cycles;
  int measuring;

  // ---------------------------------------------------------------------------
  // Helpers

  function automatic int abs_epoch(int e8);
    // The epoch number wraps at 256; map it near the last one seen
    int base;
    base = last_abs_epoch - (last_abs_epoch % 256);
    if (base + e8 < last_abs_epoch - 128) return base + 256 + e8;
    if (base + e8 > last_abs_epoch + 128) return base - 256 + e8;
    return base + e8;
  endfunction

  task automatic fail(string text);
    $display("[%0d] %s: error: %s", cycle, case_name, text);
    errors++;
  endtask

  function automatic int uncommitted_count();
    int n = 0;
    for (int e = 0; e < EPOCHS_MAX; e++) if (epoch_state[e] == 1) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Front end model: starts, epochs and cancellation

  logic req_pending;
  int   req_epoch;
  int   req_delay;
  int   gap;
  logic started_r;
  logic blocked_r;
  int   blocked_count;
  int   started_job;
  logic queue_empty_r;
  logic close_r;
  logic ack_r;
  int   ack_timer;

  assign epoch_bus.start_pending = req_pending;
  assign epoch_bus.job_started = started_r;
  assign epoch_bus.start_blocked = blocked_r;
  assign epoch_bus.queue_empty = queue_empty_r;
  assign epoch_bus.close_request = close_r;
  assign epoch_bus.abort_ack = ack_r;

  // Refuse the start of the head while its slot is pending in an older,
  // uncommitted epoch
  function automatic bit head_refused();
    int e;
    if (waiting.size() == 0 || waiting[0] != block_job) return 0;
    e = job_epoch[block_on_job];
    return e >= 0 && epoch_state[e] == 1 && e != abs_epoch(req_epoch);
  endfunction

  always @(posedge clk) begin
    started_r <= 1'b0;
    blocked_r <= 1'b0;
    ack_r     <= 1'b0;
    if (!rst_n) begin
      req_pending   <= 1'b0;
      gap           <= 0;
      queue_empty_r <= 1'b1;
      ack_timer     <= -1;
    end else begin
      queue_empty_r <= (waiting.size() == 0) || epoch_bus.cancel_active ||
          (epoch_bus.mode == MODE_FAILED);

      // Start at the head of the queue
      if (gap > 0) gap <= gap - 1;
      if (req_pending) begin
        if (req_delay == 0 && head_refused()) begin
          blocked_r <= 1'b1;
          blocked_count++;
          req_pending <= 1'b0;
          gap <= 2;
        end else if (req_delay == 0) begin
          int j;
          int e;
          j = waiting.pop_front();
          e = abs_epoch(req_epoch);
          last_abs_epoch = e;
          job_epoch[j] = e;
          started_job <= j;
          started_r   <= 1'b1;
          jobs_started++;
          req_pending <= 1'b0;
          gap <= 2;
          if (epoch_state[e] == 0) begin
            if (uncommitted_count() >= EPOCHS_OPEN_MAX) fail("fifth uncommitted epoch opened");
            if (e != epochs_opened) fail($sformatf("epoch %0d opened out of order", e));
            epoch_state[e] = 1;
            epochs_opened++;
          end else if (epoch_state[e] != 1) begin
            fail($sformatf("job started in finished epoch %0d", e));
          end
          epoch_jobs_seen[e]++;
          if (epoch_jobs_seen[e] > int'(cfg_bus.epoch_jobs)) fail("epoch over EPOCH_JOBS");
          combiner_in.push_back(j);
        end else begin
          req_delay <= req_delay - 1;
        end
      end else if (gap == 0 && waiting.size() > 0 && !front_hold && epoch_bus.start_allowed &&
                   !epoch_bus.cancel_active && epoch_bus.mode != MODE_FAILED) begin
        if (uncommitted_count() >= EPOCHS_OPEN_MAX)
          fail("start allowed at four uncommitted epochs");
        req_pending <= 1'b1;
        req_epoch <= int'(epoch_bus.epoch);
        req_delay <= start_busy ? $urandom_range(
            60, 600
        ) : start_slow ? $urandom_range(
            1, 40
        ) : $urandom_range(
            1, 3
        );
      end

      // Cancel the queue on abort, complete it as failed in failed mode
      if (epoch_bus.abort_valid) begin
        ack_timer <= ack_delay;
        if (req_pending) fail("start request pending at the abort");
        while (waiting.size() > 0) begin
          int j;
          j = waiting.pop_front();
          job_fate[j] = FATE_CANCELLED;
          stream_kind.push_back(3);
          stream_value.push_back(j);
          resend.push_back(j);
        end
      end
      if (epoch_bus.mode == MODE_FAILED && !req_pending) begin
        while (waiting.size() > 0) begin
          int j;
          j = waiting.pop_front();
          job_fate[j] = FATE_FAILED;
          stream_kind.push_back(4);
          stream_value.push_back(j);
        end
      end

      // Host acknowledge
      if (ack_timer == 0) ack_r <= 1'b1;
      if (ack_timer >= 0) ack_timer <= ack_timer - 1;
    end
  end

  task automatic push_jobs(int count);
    for (int i = 0; i < count; i++) begin
      int j;
      j = jobs_pushed++;
      job_cbs[j] = $urandom_range(1, cbs_max);
      job_fate[j] = FATE_NONE;
      job_combined[j] = 0;
      job_output[j] = 0;
      job_epoch[j] = -1;
      waiting.push_back(j);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Combiner model: combine, bank load, write responses and drain

  int combiner_in[$];
  int comb_job;
  int comb_cb;
  int comb_timer;
  int writes[$];
  longint write_due[$];
  int comb_drain_q[$];
  logic loaded;
  int loaded_job;
  int loaded_last;

  assign sweep_bus.bank_waiting   = loaded;
  assign sweep_bus.sb_writes_idle = (writes.size() == 0) && (comb_job < 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      comb_job   <= -1;
      loaded     <= 1'b0;
      comb_timer <= 0;
    end else begin
      // Combine one code block at a time into the free bank
      if (comb_job < 0 && combiner_in.size() > 0) begin
        comb_job   <= combiner_in.pop_front();
        comb_cb    <= 0;
        comb_timer <= $urandom_range(20, 80);
      end else if (comb_job >= 0) begin
        if (comb_timer > 0) begin
          comb_timer <= comb_timer - 1;
        end else if (!loaded && !taking) begin
          loaded      <= 1'b1;
          loaded_job  <= comb_job;
          loaded_last <= (comb_cb + 1 == job_cbs[comb_job]);
          if (comb_cb + 1 == job_cbs[comb_job]) begin
            writes.push_back(comb_job);
            write_due.push_back(cycle + $urandom_range(5, 60));
            comb_job <= -1;
          end else begin
            comb_cb    <= comb_cb + 1;
            comb_timer <= $urandom_range(20, 80);
          end
        end
      end
      if (taking) loaded <= 1'b0;

      // Write responses in order
      if (writes.size() > 0 && cycle >= write_due[0]) begin
        comb_drain_q.push_back(writes.pop_front());
        void'(write_due.pop_front());
      end
    end
  end

  // Drain pulses, one a cycle
  always @(posedge clk) begin
    comb_drain.valid <= 1'b0;
    if (rst_n && comb_drain_q.size() > 0) begin
      int j;
      j = comb_drain_q.pop_front();
      comb_drain.valid  <= 1'b1;
      comb_drain.handle <= HANDLE_W'(j);
      comb_drain.epoch  <= EPOCH_W'(job_epoch[j]);
      job_combined[j] = 1;
      if (job_output[j] && cycle + 1 > job_drain_time[j]) job_drain_time[j] = cycle + 1;
      if (!job_output[j]) job_drain_time[j] = cycle + 1;
      note_drain(j);
    end
  end

  // Context table commit port
  always @(posedge clk) begin
    if (!rst_n) ctx_bus.ready <= 1'b0;
    else ctx_bus.ready <= ($urandom_range(0, 99) < ready_pct);
  end

  // ---------------------------------------------------------------------------
  // Sequencer model: code blocks, grants and readout

  typedef enum int {
    DEC_IDLE,
    DEC_GRANT,
    DEC_RUN
  } dec_e;

  dec_e dec_state;
  int dec_timer;
  int dec_job;
  int dec_last;
  logic taking;
  int out_pending[$];
  longint out_due[$];

  assign taking = rst_n && dec_state == DEC_IDLE && !sweep_bus.test_request && loaded;
  assign sweep_bus.decoder_idle = (dec_state != DEC_RUN);
  assign sweep_bus.test_grant = rst_n && (dec_state == DEC_GRANT);

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_state <= DEC_IDLE;
    end else begin
      case (dec_state)
        DEC_IDLE: begin
          if (sweep_bus.test_request) begin
            dec_state <= DEC_GRANT;
          end else if (loaded) begin
            dec_state <= DEC_RUN;
            dec_timer <= $urandom_range(cb_min, cb_max);
            dec_job   <= loaded_job;
            dec_last  <= loaded_last;
          end
        end
        DEC_GRANT: begin
          if (!sweep_bus.test_request) dec_state <= DEC_IDLE;
        end
        default: begin
          if (dec_timer > 1) begin
            dec_timer <= dec_timer - 1;
          end else begin
            dec_state <= DEC_IDLE;
            if (dec_last) begin
              out_pending.push_back(dec_job);
              out_due.push_back(cycle + 10);
            end
          end
        end
      endcase
      if (measuring) begin
        measured_cycles++;
        if (dec_state == DEC_RUN) busy_cycles++;
      end
    end
  end

  // Output drain and result queue
  always @(posedge clk) begin
    out_drain.valid <= 1'b0;
    if (rst_n && out_pending.size() > 0 && cycle >= out_due[0]) begin
      int j;
      j = out_pending.pop_front();
      void'(out_due.pop_front());
      out_drain.valid  <= 1'b1;
      out_drain.handle <= HANDLE_W'(j);
      out_drain.epoch  <= EPOCH_W'(job_epoch[j]);
      job_output[j] = 1;
      if (cycle + 1 > job_drain_time[j] || !job_combined[j]) job_drain_time[j] = cycle + 1;
      stream_kind.push_back(0);
      stream_value.push_back(j);
      epoch_results[job_epoch[j]]++;
      note_drain(j);
    end
  end

  task automatic note_drain(int j);
    int e;
    e = job_epoch[j];
    if (job_combined[j] && job_output[j] && job_drain_time[j] > epoch_drain_time[e]) begin
      epoch_drain_time[e] = job_drain_time[j];
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) msg_bus.ready <= 1'b0;
    else msg_bus.ready <= ($urandom_range(0, 99) < ready_pct);
  end

  // ---------------------------------------------------------------------------
  // Array test response from the stored model

  localparam int LEG_BEATS = sx_sweep_pkg::SWEEP_LEG_BEATS;
  localparam int LEG_TESTS = sx_sweep_pkg::SWEEP_LEG_TESTS;
  localparam int LEG_DATA_W = GROUP_LANES * POST_W;

  logic [BEAT_W-1:0] beats_rom[BEATS];
  logic [RESP_W-1:0] resp_rom[BEATS];
  logic [RESP_W-1:0] leg_resp_rom[(LEG_TESTS+1)*LEG_BEATS];
  logic [LEG_DATA_W-1:0] leg_vector_rom[LEG_BEATS];
  int beat_count;
  bit sub_open;
  int leg_beat;
  bit sub_leg;
  int sub_group;
  logic [RESP_LAG-1:0] resp_valid_pipe;
  logic [RESP_W-1:0] resp_pipe[RESP_LAG];
  logic test_active_q;
  bit sub_bank;
  int bank_beats;
  int bank_steps;

  // Store model of the bank step: each read-back is due a fixed time after
  // its write, three cycles after its read (load leg one read, decode leg
  // two, in the write cycle and the next)
  logic [LEG_DATA_W-1:0] bank_due[longint];
  logic bank_read_valid_q;
  logic [LEG_DATA_W-1:0] bank_read_data_q;

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    $readmemh({path, "/beats.hex"}, beats_rom);
    $readmemh({path, "/responses.hex"}, resp_rom);
    $readmemh({path, "/leg_responses.hex"}, leg_resp_rom);
    $readmemh({path, "/leg_vectors.hex"}, leg_vector_rom);
  end

  // Leg faults of the array model, one of each kind at most. A stem fault of
  // a source tap fails every reader of that tap but not the source's own
  // path, a path fault fails the source's self test too, and a branch fault
  // fails one receiver's leg of one kind only.
  int stem_group, stem_level, stem_low;
  int path_group, path_level;
  int branch_group, branch_level, branch_low, branch_far;
  int leg_subtests;

  function automatic bit leg_fault_hit();
    if (!test_bus.leg) return 0;
    if (!test_bus.leg_self && int'(test_bus.beat_source) == stem_group &&
        int'(test_bus.beat_level) == stem_level && int'(test_bus.beat_low) == stem_low)
      return 1;
    if (int'(test_bus.beat_source) == path_group && int'(test_bus.beat_level) == path_level)
      return 1;
    if (!test_bus.leg_self && int'(test_bus.group) == branch_group &&
        int'(test_bus.beat_level) == branch_level && int'(test_bus.beat_low) == branch_low &&
        int'(test_bus.leg_far) == branch_far)
      return 1;
    return 0;
  endfunction

  // Close a sub-test: a column test has the whole program, a leg sub-test four beats
  task automatic close_subtest();
    if (!sub_open) return;
    sub_open = 0;
    if (sub_bank) begin
      if (bank_beats != 2) fail($sformatf("bank step of %0d beats", bank_beats));
      bank_steps++;
      return;
    end
    if (!sub_leg && beat_count != BEATS && !broken[sub_group]) begin
      fail($sformatf("group test of %0d beats", beat_count));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_pipe <= '0;
      test_active_q   <= 1'b0;
      beat_count = 0;
      sub_open   = 0;
    end else begin
      logic [RESP_W-1:0] answer;
      test_active_q <= test_bus.active;
      if (test_bus.active && !sweep_bus.test_grant) fail("group test without the grant");
      if (test_bus.active && !test_active_q) leg_beat = 0;
      if (test_bus.active && test_bus.start) begin
        close_subtest();
        sub_open = 1;
        sub_leg = test_bus.leg;
        sub_bank = test_bus.bank;
        sub_group = int'(test_bus.group);
        beat_count = 0;
        bank_beats = 0;
      end
      if (!test_bus.active && test_active_q) begin
        group_tests++;
        close_subtest();
      end
      answer = 'x;
      if (test_bus.active && test_bus.valid && !sub_open) fail("beat outside a sub-test");
      if (test_bus.active && test_bus.valid && test_bus.beat_store) begin
        // Bank step beat: pass a vector at stage 0 and write it to the test row
        if (!sub_bank) fail("bank beat outside a bank step");
        if (test_bus.stage != 2'd0 || test_bus.rotate != '0 || test_bus.np_op != 2'd0 ||
            test_bus.np_control != sx_sweep_pkg::SWEEP_CONTROL_PASS)
          fail("bank beat is not a pass at stage 0");
        answer = '0;
        answer[LEG_DATA_W-1:0] = test_bus.data;
        bank_schedule(cycle + 7, test_bus.data);
        bank_schedule(cycle + 8, test_bus.data);
        bank_beats++;
      end else if (test_bus.active && test_bus.valid && test_bus.leg) begin
        logic [BEAT_W-1:0] want;
        logic [BEAT_W-1:0] got;
        int id;
        int stage;
        stage = test_bus.beat_level >= 6 ? 2 : (test_bus.beat_level >= 3 ? 1 : 0);
        // Beats of a sub-test come in program order, back to back in a stream
        want = '0;
        want[LEG_DATA_W-1:0] = leg_vector_rom[leg_beat];
        want[BEAT_W-CONTROL_W-1-:2] = 2'(stage);
        want[BEAT_W-1-:CONTROL_W] = sx_sweep_pkg::SWEEP_CONTROL_PASS;
        got = {test_bus.np_control, test_bus.stage, test_bus.np_op, test_bus.rotate, test_bus.data};
        if (got !== want) fail($sformatf("leg beat %0d differs from the leg program", beat_count));
        if (test_bus.state_view) fail("leg beat with the check state folded into the response");
        if (int'(test_bus.beat_source) == int'(test_bus.group) && !test_bus.leg_self)
          fail("leg sub-test with its receiver as source");
        if (leg_beat == 0) leg_subtests++;
        id = test_bus.leg_self ? LEG_TESTS :
            4 * int'(test_bus.beat_level) + 2 * int'(test_bus.beat_low) + int'(test_bus.leg_far);
        answer = leg_resp_rom[id*LEG_BEATS+leg_beat];
        if (leg_fault_hit() && leg_beat == 1) answer[21] = ~answer[21];
        leg_beat = (leg_beat + 1) % LEG_BEATS;
      end else if (test_bus.active && test_bus.valid) begin
        logic [BEAT_W-1:0] want;
        logic [BEAT_W-1:0] got;
        int k;
        k = beat_count;
        want = beats_rom[k%BEATS];
        got = {test_bus.np_control, test_bus.stage, test_bus.np_op, test_bus.rotate, test_bus.data};
        if (got !== want) fail($sformatf("group test beat %0d differs from the program", k));
        if (!test_bus.state_view) fail("column test beat without the check state folded in");
        answer = resp_rom[k%BEATS];
        // A broken group flips one response bit
        if (broken[test_bus.group] == 1 && k == 40) answer[37] = ~answer[37];
        beat_count = k + 1;
      end
      resp_valid_pipe <= {resp_valid_pipe[RESP_LAG-2:0], test_bus.active && test_bus.valid};
      resp_pipe[0] <= answer;
      for (int i = 1; i < RESP_LAG; i++) resp_pipe[i] <= resp_pipe[i-1];
    end
  end

  task automatic bank_schedule(longint due, logic [LEG_DATA_W-1:0] data);
    if (bank_due.exists(due)) fail("two bank read-backs due in one cycle");
    // A broken bank write path holds one bit of lane 9 high
    if (broken[int'(sweep_bus.bank_group)] == 2) data[9*POST_W+8] = 1'b1;
    bank_due[due] = data;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_due.delete();
      bank_read_valid_q <= 1'b0;
    end else begin
      if (sweep_bus.bank_load) begin
        if (!sweep_bus.bank_hold) fail("bank load write without the hold");
        bank_schedule(cycle + 4, sweep_bus.bank_load_data);
      end
      bank_read_valid_q <= bank_due.exists(cycle + 1);
      if (bank_due.exists(cycle + 1)) begin
        bank_read_data_q <= bank_due[cycle+1];
        bank_due.delete(cycle + 1);
      end
    end
  end

  assign sweep_bus.bank_read_valid = bank_read_valid_q;
  assign sweep_bus.bank_read_data = bank_read_data_q;

  assign test_bus.resp_valid = resp_valid_pipe[RESP_LAG-1];
  assign test_bus.resp_data = resp_pipe[RESP_LAG-1][GROUP_LANES*POST_W-1:0];
  assign test_bus.resp_flags = resp_pipe[RESP_LAG-1][RESP_W-1-:GROUP_LANES];

  // ---------------------------------------------------------------------------
  // Scoreboard: sweeps, commits, aborts and the message order

  int abort_newest;
  longint abort_started;
  int aborted_any;
  int last_newest;
  int abort_window;

  always @(posedge clk) begin
    if (rst_n) begin
      sweep_active_q <= cfg_bus.sweep_active;
      if (cfg_bus.sweep_active && !sweep_active_q) sweep_start_time = cycle;
      if (cfg_bus.sweep_passed) begin
        sweeps_passed++;
        sweep_pass_time = cycle;
      end
      if (cfg_bus.sweep_failed) begin
        sweeps_failed++;
        abort_started = cycle;
      end

      // Commit and abort of contexts
      if (ctx_bus.valid && ctx_bus.ready) begin
        int e;
        e = abs_epoch(int'(ctx_bus.epoch));
        if (logic'(ctx_bus.action) == 1'b0) begin
          if (e != next_commit)
            fail($sformatf("context commit of %0d, expected %0d", e, next_commit));
          if (epoch_state[e] != 1)
            fail($sformatf("commit of epoch %0d in state %0d", e, epoch_state[e]));
          if (epoch_results[e] != epoch_jobs_seen[e])
            fail($sformatf("commit of undrained epoch %0d", e));
          if (!(sweep_start_time > epoch_drain_time[e] && sweep_pass_time > sweep_start_time)) begin
            fail($sformatf("commit of epoch %0d without a sweep started after its drain", e));
          end
        end else begin
          if (e != epochs_opened - 1)
            fail($sformatf("abort names epoch %0d, newest is %0d", e, epochs_opened - 1));
          if (jobs_started != 0 && (!sweep_bus.sb_writes_idle || dec_state == DEC_RUN || loaded)) begin
            fail("abort while the array is busy");
          end
          for (int a = next_commit; a < epochs_opened; a++) begin
            if (epoch_results[a] != epoch_jobs_seen[a])
              fail($sformatf("abort before epoch %0d drained", a));
          end
          last_newest = e;
        end
      end

      // Messages to the output
      if (msg_bus.valid && msg_bus.ready) begin
        int e;
        e = abs_epoch(int'(msg_bus.epoch));
        if (logic'(msg_bus.action) == 1'b0) begin
          if (e != next_commit_message)
            fail($sformatf("commit message for %0d, expected %0d", e, next_commit_message));
          next_commit_message = e + 1;
          stream_kind.push_back(1);
          stream_value.push_back(e);
        end else begin
          if (e != last_newest) fail("abort message names another epoch than the context abort");
          stream_kind.push_back(2);
          stream_value.push_back(e);
        end
      end

      // Commit pulse to the status table
      if (epoch_bus.commit_valid) begin
        int e;
        e = abs_epoch(int'(epoch_bus.commit_epoch));
        if (e != next_commit) fail($sformatf("commit pulse for %0d, expected %0d", e, next_commit));
        epoch_state[e] = 2;
        next_commit = e + 1;
        for (int j = 0; j < jobs_pushed; j++) if (job_epoch[j] == e) job_fate[j] = FATE_COMMITTED;
      end

      // Abort pulse
      if (epoch_bus.abort_valid) begin
        for (int a = next_commit; a < epochs_opened; a++) begin
          epoch_state[a] = 3;
          for (int j = 0; j < jobs_pushed; j++) begin
            if (job_epoch[j] == a) begin
              job_fate[j] = FATE_ABORTED;
              resend.push_back(j);
            end
          end
        end
        next_commit = epochs_opened;
        next_commit_message = epochs_opened;
        aborted_any = 1;
      end

      // No start from the context abort to the abort pulse
      if (ctx_bus.valid && ctx_bus.ready && logic'(ctx_bus.action)) abort_window = 1;
      if (epoch_bus.abort_valid) abort_window = 0;
      if (started_r && abort_window) fail("job started during the abort");
    end
  end

  // Check the output stream: every message after the results it covers
  task automatic check_stream();
    int seen_results[EPOCHS_MAX];
    int cancelled_after_abort;
    for (int e = 0; e < EPOCHS_MAX; e++) seen_results[e] = 0;
    for (int i = 0; i < stream_kind.size(); i++) begin
      case (stream_kind[i])
        0: seen_results[job_epoch[stream_value[i]]]++;
        1: begin
          if (seen_results[stream_value[i]] != epoch_jobs_seen[stream_value[i]]) begin
            fail($sformatf("commit message of %0d before its last result", stream_value[i]));
          end
        end
        2: begin
          for (int e = 0; e <= stream_value[i]; e++) begin
            if (seen_results[e] != epoch_jobs_seen[e])
              fail("abort message before an aborted result");
          end
        end
        default: ;
      endcase
    end
  endtask

  // Expected repair map from the failed groups
  task automatic check_repair();
    int count;
    int low;
    int high;
    int first;
    int last;
    int take;
    int mode_want;
    int high_want;
    int n;
    count = 0;
    low   = 0;
    high  = 0;
    for (int g = 0; g < GROUPS; g++) begin
      if (failed_expect[g]) begin
        count++;
        if (g <= HALF_LOW_LAST) low++;
        if (g >= HALF_HIGH_FIRST) high++;
      end
    end
    high_want = 0;
    first = 0;
    last = GROUPS - 1;
    take = LOGICAL_GROUPS;
    if (count <= 1) mode_want = MODE_FULL;
    else if (low <= 1) begin
      mode_want = MODE_HALF;
      last = HALF_LOW_LAST;
      take = LOGICAL_GROUPS / 2;
    end else if (high <= 1) begin
      mode_want = MODE_HALF;
      high_want = 1;
      first = HALF_HIGH_FIRST;
      take = LOGICAL_GROUPS / 2;
    end else mode_want = MODE_FAILED;

    if (int'(repair_bus.mode) != mode_want)
      fail($sformatf("mode %0d, expected %0d", repair_bus.mode, mode_want));
    if (int'(cfg_bus.failed_groups) != failed_mask()) fail("FAILED_GROUPS differs");
    for (int g = 0; g < GROUPS; g++) begin
      if (repair_bus.group_enable[g] != !failed_expect[g]) fail($sformatf("group %0d enable", g));
    end
    if (mode_want == MODE_FAILED) return;
    if (int'(repair_bus.half_high) != high_want) fail("half_high differs");
    n = 0;
    for (int g = first; g <= last && n < take; g++) begin
      if (!failed_expect[g]) begin
        if (int'(repair_bus.logical_to_physical[n]) != g) begin
          fail($sformatf(
               "logical group %0d on %0d, expected %0d", n, repair_bus.logical_to_physical[n], g));
        end
        n++;
      end
    end
    if (n != take) fail("too few healthy groups for the mode");
  endtask

  function automatic int failed_mask();
    int m = 0;
    for (int g = 0; g < GROUPS; g++) if (failed_expect[g]) m |= 1 << g;
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Case control

  task automatic reset_case(string name);
    case_name = name;
    errors = 0;
    rst_n = 1'b0;
    jobs_pushed = 0;
    jobs_started = 0;
    waiting.delete();
    resend.delete();
    combiner_in.delete();
    writes.delete();
    write_due.delete();
    comb_drain_q.delete();
    out_pending.delete();
    out_due.delete();
    stream_kind.delete();
    stream_value.delete();
    for (int e = 0; e < EPOCHS_MAX; e++) begin
      epoch_jobs_seen[e] = 0;
      epoch_results[e] = 0;
      epoch_drain_time[e] = 0;
      epoch_state[e] = 0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      broken[g] = 0;
      failed_expect[g] = 0;
    end
    stem_group = -1;
    stem_level = -1;
    stem_low = -1;
    path_group = -1;
    path_level = -1;
    branch_group = -1;
    branch_level = -1;
    branch_low = -1;
    branch_far = -1;
    leg_subtests = 0;
    epochs_opened = 0;
    next_commit = 0;
    next_commit_message = 0;
    last_abs_epoch = 0;
    sweep_start_time = -1;
    sweep_pass_time = -1;
    sweeps_passed = 0;
    sweeps_failed = 0;
    group_tests = 0;
    abort_started = -1;
    aborted_any = 0;
    last_newest = -1;
    abort_window = 0;
    measuring = 0;
    busy_cycles = 0;
    measured_cycles = 0;
    cb_min = 100;
    cb_max = 400;
    cbs_max = 2;
    ready_pct = 70;
    front_hold = 0;
    ack_delay = 40;
    resubmit = 1;
    start_slow = 0;
    start_busy = 0;
    block_job = -1;
    block_on_job = -1;
    blocked_count = 0;
    cfg_bus.epoch_jobs = 6'd4;
    cfg_bus.sweep_force = 24'h1000;
    cfg_bus.sweep_now = 1'b0;
    close_r = 1'b0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("[%0d] case %s", cycle, name);
  endtask

  task automatic finish_case();
    check_stream();
    for (int j = 0; j < jobs_pushed; j++) begin
      if (job_fate[j] == FATE_NONE) fail($sformatf("job %0d never reached a final state", j));
    end
    if (errors == 0) begin
      $display("PASS %s", case_name);
      passed_cases++;
    end else begin
      $display("FAIL %s (%0d errors)", case_name, errors);
      failed_cases++;
    end
  endtask

  // Wait until every job is final, or fail at the cycle limit
  task automatic settle(int limit);
    int spent = 0;
    while (spent < limit) begin
      int open_jobs = 0;
      @(posedge clk);
      spent++;
      if (resubmit && ack_r) begin
        // Resubmit after the acknowledge, in the first order
        resend.sort();
        while (resend.size() > 0) begin
          void'(resend.pop_front());
          push_jobs(1);
        end
      end
      for (int j = 0; j < jobs_pushed; j++) if (job_fate[j] == FATE_NONE) open_jobs++;
      if (open_jobs == 0 && waiting.size() == 0 && !dut.u_sweep.request_q &&
          !cfg_bus.sweep_active && uncommitted_count() == 0)
        return;
    end
    fail($sformatf("watchdog: not settled after %0d cycles", limit));
  endtask

  task automatic break_group(int g);
    broken[g] = 1;
    failed_expect[g] = 1;
  endtask

  task automatic break_bank(int g);
    broken[g] = 2;
    failed_expect[g] = 1;
  endtask

  // Wait for the abort of a broken group and check the map after it
  task automatic wait_repair(int limit);
    int spent = 0;
    while (spent < limit && !(dut.u_repair.done)) begin
      @(posedge clk);
      spent++;
    end
    if (spent >= limit) begin
      fail("watchdog: no repair");
      return;
    end
    @(posedge clk);
    check_repair();
  endtask

  // ---------------------------------------------------------------------------
  // Cases

  task automatic case_epochs();
    reset_case("epoch_open_close");
    cfg_bus.epoch_jobs = 6'd3;
    push_jobs(7);
    settle(200000);
    if (epochs_opened < 3) fail($sformatf("%0d epochs for 7 jobs of 3", epochs_opened));
    for (int e = 0; e < epochs_opened; e++)
      if (epoch_state[e] != 2) fail($sformatf("epoch %0d not committed", e));
    finish_case();
  endtask

  task automatic case_queue_empty();
    reset_case("epoch_close_on_empty");
    cfg_bus.epoch_jobs = 6'd32;
    push_jobs(1);
    repeat (3000) @(posedge clk);
    push_jobs(2);
    settle(200000);
    if (epochs_opened != 2) fail($sformatf("%0d epochs, expected 2", epochs_opened));
    finish_case();
  endtask

  task automatic case_close_request();
    reset_case("epoch_close_request");
    cfg_bus.epoch_jobs = 6'd32;
    start_slow = 1;
    push_jobs(3);
    // Hold the queue after the first starts, as with CTRL.ENABLE low
    wait (jobs_started == 2);
    front_hold = 1;
    repeat (200) @(posedge clk);
    if (epoch_state[0] != 1) fail("epoch 0 not open");
    close_r <= 1'b1;
    @(posedge clk);
    close_r <= 1'b0;
    for (int i = 0; i < 40000 && epoch_state[0] != 2; i++) @(posedge clk);
    if (epoch_state[0] != 2) fail("epoch 0 did not commit after EPOCH_CLOSE");
    if (epochs_opened != 1) fail("a job started while the queue was held");
    front_hold = 0;
    settle(200000);
    if (epochs_opened != 2) fail($sformatf("%0d epochs, expected 2", epochs_opened));
    finish_case();
  endtask

  task automatic case_limit();
    int peak = 0;
    reset_case("four_epoch_limit");
    cfg_bus.epoch_jobs = 6'd1;
    cb_min = 2000;
    cb_max = 3000;
    cbs_max = 1;
    push_jobs(12);
    for (int i = 0; i < 20000; i++) begin
      @(posedge clk);
      if (uncommitted_count() > peak) peak = uncommitted_count();
      if (uncommitted_count() == EPOCHS_OPEN_MAX && epoch_bus.start_allowed &&
          !started_r && !req_pending && gap == 0) begin
        fail("start_allowed high at four uncommitted epochs");
      end
    end
    if (peak != EPOCHS_OPEN_MAX) fail($sformatf("peak of %0d uncommitted epochs", peak));
    settle(400000);
    finish_case();
  endtask

  task automatic case_random_commit();
    reset_case("commit_order_random");
    cfg_bus.epoch_jobs = 6'd2;
    ready_pct = 30;
    cb_min = 20;
    cb_max = 600;
    cbs_max = 3;
    for (int burst = 0; burst < 6; burst++) begin
      push_jobs($urandom_range(1, 8));
      repeat ($urandom_range(100, 4000)) @(posedge clk);
      if (burst == 2) begin
        cfg_bus.sweep_now = 1'b1;
        @(posedge clk);
        cfg_bus.sweep_now = 1'b0;
      end
    end
    settle(400000);
    finish_case();
  endtask

  task automatic case_abort();
    reset_case("abort_sequence");
    cfg_bus.epoch_jobs = 6'd3;
    push_jobs(10);
    wait (jobs_started == 4);
    break_group(5);
    wait_repair(200000);
    settle(400000);
    if (!aborted_any) fail("no abort message");
    if (sweeps_failed != 1) fail($sformatf("%0d failing sweeps", sweeps_failed));
    for (int j = 0; j < jobs_pushed; j++) begin
      if (job_fate[j] == FATE_FAILED) fail("job completed as array failed");
    end
    finish_case();
  endtask

  task automatic case_repair();
    reset_case("repair_one_two_three");
    cfg_bus.epoch_jobs = 6'd4;
    push_jobs(6);
    wait (jobs_started == 2);
    break_group(12);
    wait_repair(200000);
    if (repair_bus.mode != MODE_FULL) fail("one failure left full width");
    settle(400000);

    push_jobs(6);
    wait (jobs_started >= 10);
    break_group(5);
    wait_repair(200000);
    if (repair_bus.mode != MODE_HALF || !repair_bus.half_high)
      fail("two failures not half width high");
    settle(400000);

    push_jobs(6);
    wait (jobs_started >= 18);
    break_group(20);
    wait_repair(200000);
    if (repair_bus.mode != MODE_FAILED) fail("three failures not failed");
    repeat (2000) @(posedge clk);
    if (epoch_bus.start_allowed) fail("start allowed in failed mode");
    push_jobs(3);
    resubmit = 0;
    settle(100000);
    for (int j = jobs_pushed - 3; j < jobs_pushed; j++) begin
      if (job_fate[j] != FATE_FAILED) fail("queued job not completed as array failed");
    end
    finish_case();
  endtask

  task automatic case_half_low();
    reset_case("repair_half_low_then_high");
    push_jobs(4);
    wait (jobs_started >= 1);
    break_group(3);
    wait_repair(200000);
    settle(400000);
    push_jobs(4);
    wait (jobs_started >= 6);
    break_group(17);
    wait_repair(200000);
    if (repair_bus.mode != MODE_HALF || repair_bus.half_high) fail("expected half width low");
    settle(400000);
    push_jobs(4);
    wait (jobs_started >= 11);
    break_group(8);
    wait_repair(200000);
    if (repair_bus.mode != MODE_HALF || !repair_bus.half_high) fail("expected half width high");
    settle(400000);
    finish_case();
  endtask

  // Start one job into an empty queue and wait for its epoch to close
  task automatic start_alone(int epochs_before);
    push_jobs(1);
    for (int i = 0; i < 2000 && int'(epoch_bus.epoch) != epochs_before + 1; i++) @(posedge clk);
    if (int'(epoch_bus.epoch) != epochs_before + 1) fail("epoch did not close on an empty queue");
  endtask

  // The start that opens the fourth uncommitted epoch closes it, and the
  // next job waits for a commit and runs in the epoch after it
  task automatic case_close_at_limit();
    reset_case("epoch_close_at_limit");
    cfg_bus.epoch_jobs = 6'd8;
    cbs_max = 1;
    cb_min = 6000;
    cb_max = 6000;
    for (int e = 0; e < 3; e++) start_alone(e);
    if (uncommitted_count() != 3) fail("three one-job epochs not uncommitted");
    front_hold = 1;
    push_jobs(2);
    front_hold = 0;
    wait (jobs_started == 5);
    if (job_epoch[3] != 3) fail($sformatf("job 3 in epoch %0d, expected 3", job_epoch[3]));
    if (job_epoch[4] != 4) fail($sformatf("job 4 in epoch %0d, expected 4", job_epoch[4]));
    settle(400000);
    finish_case();
  endtask

  // A head job refused for an older epoch closes the open epoch, so it runs
  // in the next one once the older epoch commits
  task automatic case_close_head_blocked();
    reset_case("epoch_close_head_blocked");
    cfg_bus.epoch_jobs = 6'd8;
    cbs_max = 1;
    cb_min = 6000;
    cb_max = 6000;
    start_alone(0);
    block_job = 2;
    block_on_job = 0;
    front_hold = 1;
    push_jobs(2);
    front_hold = 0;
    wait (jobs_started == 3);
    if (blocked_count == 0) fail("the retransmission was never refused");
    if (job_epoch[1] != 1) fail($sformatf("job 1 in epoch %0d, expected 1", job_epoch[1]));
    if (job_epoch[2] != 2) fail($sformatf("job 2 in epoch %0d, expected 2", job_epoch[2]));
    settle(400000);
    finish_case();
  endtask

  // EPOCH_JOBS lowered below the open epoch's count closes it with the jobs
  // already started, before the next start
  task automatic case_epoch_jobs_lowered();
    reset_case("epoch_jobs_lowered");
    cfg_bus.epoch_jobs = 6'd8;
    cbs_max = 1;
    cb_min = 300;
    cb_max = 600;
    front_hold = 1;
    push_jobs(12);
    front_hold = 0;
    wait (jobs_started == 4);
    @(posedge clk);
    cfg_bus.epoch_jobs = 6'd2;
    settle(400000);
    if (epoch_jobs_seen[0] != 4)
      fail($sformatf("epoch 0 took %0d jobs, expected 4", epoch_jobs_seen[0]));
    for (int e = 1; e < epochs_opened; e++) begin
      if (epoch_jobs_seen[e] < 1 || epoch_jobs_seen[e] > 2)
        fail($sformatf("epoch %0d took %0d jobs", e, epoch_jobs_seen[e]));
    end
    finish_case();
  endtask

  // Every other start waits thousands of cycles at the context table, while
  // EPOCH_CLOSE arrives and while a failing sweep aborts
  task automatic case_start_busy();
    reset_case("start_waits_at_table");
    cfg_bus.epoch_jobs = 6'd3;
    start_busy = 1;
    cb_min = 20;
    cb_max = 200;
    push_jobs(2);
    wait (jobs_started == 1);
    wait (req_pending);
    repeat (20) @(posedge clk);
    if (epoch_state[0] != 1) fail("epoch 0 not open");
    close_r <= 1'b1;
    @(posedge clk);
    close_r <= 1'b0;
    wait (jobs_started == 2);
    push_jobs(2);
    wait (jobs_started == 3);
    wait (req_pending);
    break_group(0);
    cfg_bus.sweep_now = 1'b1;
    @(posedge clk);
    cfg_bus.sweep_now = 1'b0;
    wait_repair(400000);
    settle(600000);
    push_jobs(3);
    settle(600000);
    if (!aborted_any) fail("no abort message");
    finish_case();
  endtask

  // Leg faults: each charges exactly one group and later sweeps pass
  task automatic run_leg_case(int expect_group);
    failed_expect[expect_group] = 1;
    cfg_bus.sweep_now = 1'b1;
    @(posedge clk);
    cfg_bus.sweep_now = 1'b0;
    wait_repair(200000);
    push_jobs(5);
    settle(400000);
    if (leg_subtests == 0) fail("no leg sub-test ran");
    $display("[%0d] %s: %0d leg sub-tests", cycle, case_name, leg_subtests);
    finish_case();
  endtask

  task automatic case_legs();
    // Stem of a level-4 low tap: receivers 10 near and 11 far both fail
    reset_case("leg_stem_level4_low");
    stem_group = 9;
    stem_level = 4;
    stem_low   = 1;
    run_leg_case(9);

    // Stem of a level-7 high tap: receivers 1 near and 0 far both fail
    reset_case("leg_stem_level7_high");
    stem_group = 9;
    stem_level = 7;
    stem_low   = 0;
    run_leg_case(9);

    // One receiver's branch: its partner passes
    reset_case("leg_branch_receiver");
    branch_group = 10;
    branch_level = 4;
    branch_low   = 1;
    branch_far   = 0;
    run_leg_case(10);

    // Source path with no partner (receiver 0 reads group 8 at level 7): the
    // self test of the source fails too
    reset_case("leg_path_no_partner");
    path_group = 8;
    path_level = 7;
    run_leg_case(8);

    // Stem with no partner: the source's own path passes, the receiver is
    // charged and no reader of the stem is left
    reset_case("leg_stem_no_partner");
    stem_group = 8;
    stem_level = 7;
    stem_low   = 0;
    run_leg_case(0);
  endtask

  // A stuck bit on one lane's bank write path passes the column test, fails
  // the bank step and maps the group out like any other failure
  task automatic case_bank_write();
    reset_case("bank_write_path");
    bank_steps = 0;
    push_jobs(6);
    wait (jobs_started == 2);
    break_bank(11);
    wait_repair(200000);
    if (repair_bus.mode != MODE_FULL) fail("one failure left full width");
    settle(400000);
    if (bank_steps == 0) fail("no bank step ran");
    $display("bank_write_path: %0d bank steps", bank_steps);
    finish_case();
  endtask

  task automatic case_idle_failure();
    reset_case("failure_with_no_epoch");
    cfg_bus.sweep_now = 1'b1;
    break_group(24);
    @(posedge clk);
    cfg_bus.sweep_now = 1'b0;
    wait_repair(50000);
    if (aborted_any) fail("abort message with no uncommitted epoch");
    push_jobs(5);
    settle(200000);
    finish_case();
  endtask

  task automatic case_sweep_time();
    int arrivals;
    longint next_arrival;
    int sweeps_seen;
    int worst;
    real load;
    reset_case("sweep_time_75_load");
    cfg_bus.epoch_jobs = 6'd8;
    cbs_max = 1;
    cb_min = 1400;
    cb_max = 4200;
    ready_pct = 90;
    measuring = 1;
    next_arrival = cycle;
    sweeps_seen = 0;
    worst = 0;
    for (int i = 0; i < 900000 && sweeps_seen < 6; i++) begin
      @(posedge clk);
      // Bursts of 8 code blocks of 2800 cycles on average, every 23,000
      // cycles on average. Long code blocks leave each epoch's sweep room
      // beside the decoding.
      if (cycle >= next_arrival) begin
        if (waiting.size() < 24) push_jobs(8);
        next_arrival = cycle + $urandom_range(12000, 34000);
      end
      if (cfg_bus.sweep_passed) begin
        sweeps_seen++;
        @(posedge clk);
        if (int'(cfg_bus.sweep_cycles) > worst) worst = int'(cfg_bus.sweep_cycles);
        $display("[%0d] sweep %0d took %0d cycles", cycle, sweeps_seen, cfg_bus.sweep_cycles);
      end
    end
    measuring = 0;
    load = real'(busy_cycles) / real'(measured_cycles);
    $display("sweep_time: decoder load %0.3f, longest sweep %0d cycles, limit %0d", load, worst,
             SWEEP_LIMIT);
    if (sweeps_seen < 6) fail("fewer than six sweeps completed");
    if (worst > SWEEP_LIMIT) fail("sweep over the limit");
    if (load < 0.72) fail($sformatf("measured load %0.3f below 75 %%", load));
    settle(400000);
    finish_case();
  endtask

  initial begin
    case_epochs();
    case_queue_empty();
    case_close_request();
    case_limit();
    case_random_commit();
    case_abort();
    case_repair();
    case_half_low();
    case_idle_failure();
    case_bank_write();
    case_legs();
    case_sweep_time();
    case_start_busy();
    case_close_at_limit();
    case_close_head_blocked();
    case_epoch_jobs_lowered();
    $display("online: %0d passed, %0d failed", passed_cases, failed_cases);
    $finish;
  end

  // Overall watchdog
  initial begin
    #40000000;
    $display("FAIL watchdog (case %s)", case_name);
    $finish;
  end

endmodule
