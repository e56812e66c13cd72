// Job front end testbench

module sx_job_front_tb;
  import sx_pkg::*;
  import sx_regs_pkg::*;

  localparam int TEST_WATCHDOG = 150000;
  localparam int CONSUMERS = 4;
  localparam logic [11:0] STATUS_BASE = 12'h400;

  // Status table word 0 fields
  localparam int STATE_LSB = 0;
  localparam int REJECT_LSB = 4;
  localparam int EPOCH_LSB = 8;
  localparam int ERRORS_LSB = 16;
  localparam int C_LSB = 24;

  logic   clk = 1'b0;
  logic   rst_n;
  logic   irq;
  longint cycle;

  sx_apb_if apb ();
  sx_job_if job_intake ();
  sx_job_if job_raterec ();
  sx_job_if job_combiner ();
  sx_job_if job_output ();
  sx_ctx_if ctx ();
  sx_epoch_if ep ();
  sx_status_if st_intake ();
  sx_status_if st_combiner ();
  sx_status_if st_output ();
  sx_status_if st_front ();
  sx_packet_if packet ();
  sx_cfg_if cfg ();

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  sx_job_front dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb            (apb),
      .job_intake     (job_intake),
      .job_raterec    (job_raterec),
      .job_combiner   (job_combiner),
      .job_output     (job_output),
      .ctx            (ctx),
      .epoch          (ep),
      .status_intake  (st_intake),
      .status_combiner(st_combiner),
      .status_output  (st_output),
      .status_front   (st_front),
      .packet_intake  (packet),
      .cfg            (cfg),
      .irq            (irq)
  );

  sx_front_tb_consumer u_intake (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_intake)
  );

  sx_front_tb_consumer u_raterec (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_raterec)
  );

  sx_front_tb_consumer u_combiner (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_combiner)
  );

  sx_front_tb_consumer u_output (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_output)
  );

  // ---------------------------------------------------------------------
  // Intake packet model

  // Report each record the intake takes as a whole packet, in order, after
  // a random delay of up to packet_delay cycles, unless packet_hold is set
  handle_t packet_queue [$];
  longint  packet_due   [$];
  int      packet_delay;
  logic    packet_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      packet.valid <= 1'b0;
      packet_queue.delete();
      packet_due.delete();
    end else begin
      if (job_intake.valid && job_intake.ready) begin
        packet_queue.push_back(job_intake.job.handle);
        packet_due.push_back(cycle + longint'($urandom_range(packet_delay)));
      end
      packet.valid <= 1'b0;
      if (!packet_hold && packet_queue.size() > 0 && packet_due[0] <= cycle) begin
        packet.valid  <= 1'b1;
        packet.handle <= packet_queue.pop_front();
        void'(packet_due.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------
  // Context table model

  typedef struct {
    handle_t handle;
    epoch_t  epoch;
    slot_t   slot;
    logic    new_data;
    bg_e     bg;
    zc_t     zc;
    cb_t     c;
    logic    blocked;
    logic    mismatch;
    longint  cycle;
  } ctx_record_t;

  ctx_record_t            ctx_log           [   $];
  int                     ctx_ready_percent;
  int                     block_count       [JOBS];
  logic        [JOBS-1:0] mismatch_mask;

  assign ctx.blocked  = (block_count[ctx.handle] > 0);
  assign ctx.mismatch = mismatch_mask[ctx.handle] && !ctx.blocked;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx.ready <= 1'b0;
    end else begin
      if (ctx.valid && ctx.ready) begin
        ctx_log.push_back('{ctx.handle, ctx.epoch, ctx.slot, ctx.new_data, ctx.bg, ctx.zc, ctx.c,
                          ctx.blocked, ctx.mismatch, cycle});
        if (block_count[ctx.handle] > 0) block_count[ctx.handle] <= block_count[ctx.handle] - 1;
      end
      ctx.ready <= ($urandom_range(99) < 32'(ctx_ready_percent));
    end
  end

  // Request held stable until taken
  logic    ctx_held;
  handle_t ctx_held_handle;
  epoch_t  ctx_held_epoch;
  int      ctx_protocol_errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_held <= 1'b0;
    end else begin
      if (ctx_held && (!ctx.valid || ctx.handle != ctx_held_handle || ctx.epoch != ctx_held_epoch)) begin
        ctx_protocol_errors++;
        $display("ctx: request withdrawn or changed before it was taken");
      end
      ctx_held        <= ctx.valid && !ctx.ready;
      ctx_held_handle <= ctx.handle;
      ctx_held_epoch  <= ctx.epoch;
    end
  end

  // ---------------------------------------------------------------------
  // Epoch manager and statistics sources

  int     started_count;
  int     blocked_pulses;
  longint started_cycle   [$];
  epoch_t started_epoch   [$];
  int     close_count;
  int     ack_count;
  int     sweep_now_count;
  int     pulse_errors;
  logic   close_q;
  logic   ack_q;
  logic   sweep_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      close_q <= 1'b0;
      ack_q   <= 1'b0;
      sweep_q <= 1'b0;
    end else begin
      if (ep.job_started) begin
        started_count++;
        started_cycle.push_back(cycle);
      end
      if (ep.start_blocked) blocked_pulses++;
      if (ep.close_request) close_count++;
      if (ep.abort_ack) ack_count++;
      if (cfg.sweep_now) sweep_now_count++;
      if ((ep.close_request && close_q) || (ep.abort_ack && ack_q) || (cfg.sweep_now && sweep_q)) begin
        pulse_errors++;
        $display("epoch: a write-one pulse lasted more than one cycle");
      end
      close_q <= ep.close_request;
      ack_q   <= ep.abort_ack;
      sweep_q <= cfg.sweep_now;
    end
  end

  // Push reports to the output unit
  handle_t front_opens       [$];
  int      front_kind_errors;

  always @(posedge clk) begin
    if (rst_n && st_front.valid) begin
      front_opens.push_back(st_front.handle);
      if (st_front.kind != st_front.EVENT_JOB_OPEN) front_kind_errors++;
    end
  end

  // ---------------------------------------------------------------------
  // Checks

  string test_name;
  int    errors;

  // Messages are printed by functions kept out of line, to keep the test
  // processes small
  function automatic void report(string message);
    /*verilator no_inline_task*/
    $display("  %s", message);
  endfunction

  function automatic int mismatch(string what, longint got, longint expected);
    /*verilator no_inline_task*/
    if (got == expected) return 0;
    $display("  %s is 0x%0h, expected 0x%0h", what, got, expected);
    return 1;
  endfunction

  task automatic fail(string message);
    errors++;
    report(message);
  endtask

  task automatic expect_equal(string what, longint got, longint expected);
    errors += mismatch(what, got, expected);
  endtask

  // ---------------------------------------------------------------------
  // APB requester, driven on the falling edge and sampled just before the
  // rising edge that ends the access phase

  logic        apb_write;
  logic [11:0] apb_addr;
  logic [31:0] apb_wdata;
  logic [31:0] apb_rdata;
  logic        apb_error;
  logic        apb_late;
  event        apb_go;
  event        apb_done;

  // One driver process serves every access
  initial begin
    forever begin
      @(apb_go);
      @(negedge clk);
      apb.psel    = 1'b1;
      apb.penable = 1'b0;
      apb.pwrite  = apb_write;
      apb.paddr   = apb_addr;
      apb.pwdata  = apb_wdata;
      apb.pstrb   = 4'($urandom_range(15));
      apb.pprot   = 3'($urandom_range(7));
      @(negedge clk);
      apb.penable = 1'b1;
      #4;
      apb_late  = !apb.pready;
      apb_rdata = apb.prdata;
      apb_error = apb.pslverr;
      @(negedge clk);
      apb.psel    = 1'b0;
      apb.penable = 1'b0;
      apb.pwrite  = 1'b0;
      ->apb_done;
    end
  end

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    apb_write = write;
    apb_addr  = addr;
    apb_wdata = wdata;
    ->apb_go;
    @(apb_done);
    if (apb_late) fail($sformatf("pready low in the access phase at 0x%03h", addr));
    rdata = apb_rdata;
    error = apb_error;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    apb_access(1'b1, addr, data, rdata, error);
    if (error) fail($sformatf("write to 0x%03h completed with PSLVERR", addr));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_access(1'b0, addr, '0, data, error);
    if (error) fail($sformatf("read of 0x%03h completed with PSLVERR", addr));
  endtask

  task automatic check_reg(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr, data);
    expect_equal($sformatf("register 0x%03h", addr), data, expected);
  endtask

  task automatic read_status(input handle_t handle, input int word, output logic [31:0] data);
    read_reg(STATUS_BASE + 12'(32 * handle) + 12'(4 * word), data);
  endtask

  task automatic status_field(input handle_t handle, input int lsb, input int width,
                              output int value);
    logic [31:0] data;
    read_status(handle, lsb / 32, data);
    value = int'((data >> (lsb % 32)) & ((32'd1 << width) - 1));
  endtask

  task automatic check_state(input handle_t handle, input job_state_e expected);
    int value;
    status_field(handle, STATE_LSB, 3, value);
    if (value != int'(expected)) begin
      fail($sformatf("handle %0d in state %0d, expected %0d", handle, value, expected));
    end
  endtask

  // ---------------------------------------------------------------------
  // Jobs

  handle_t tail;
  int      pushed;

  function automatic job_desc_t short_desc(int tag);
    job_desc_t desc;
    desc          = '0;
    desc.tbs      = 20;
    desc.bg       = BG1;
    desc.qm       = 2;
    desc.nl       = 1;
    desc.g        = 200;
    desc.new_data = 1'b1;
    desc.slot     = slot_t'(tag * 7);
    desc.max_iter = 1;
    desc.host_tag = HOST_TAG_W'(tag);
    return desc;
  endfunction

  task automatic write_desc(input job_desc_t desc);
    write_reg(ADDR_JOB_DESC0, {3'b0, desc.lbrm, desc.new_data, desc.rv, desc.bg, 3'b0, desc.tbs});
    write_reg(ADDR_JOB_DESC1, {1'b0, desc.nl, desc.qm, desc.g});
    write_reg(ADDR_JOB_DESC2, {8'b0, desc.tbs_lbrm});
    write_reg(ADDR_JOB_DESC3, {desc.host_tag, 2'b0, desc.max_iter, desc.slot});
  endtask

  task automatic push_only(output handle_t handle, output logic error);
    logic [31:0] rdata;
    apb_access(1'b1, ADDR_JOB_PUSH, $urandom, rdata, error);
    handle = tail;
    if (!error) begin
      tail = tail + 1'b1;
      pushed++;
    end
  endtask

  task automatic push_job(input job_desc_t desc, output handle_t handle);
    logic error;
    write_desc(desc);
    push_only(handle, error);
    if (error) fail("push completed with PSLVERR");
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until every consumer holds at least count records
  task automatic wait_taken(input int count);
    while (u_intake.records.size() < count || u_raterec.records.size() < count
           || u_combiner.records.size() < count || u_output.records.size() < count) begin
      @(posedge clk);
    end
    wait_cycles(2);
  endtask

  task automatic wait_outstanding(input int count);
    logic [31:0] data;
    for (int i = 0; i < 200; i++) begin
      read_reg(ADDR_STATUS, data);
      if (int'(data[5:0]) == count) return;
    end
    fail($sformatf("jobs outstanding stayed at %0d, expected %0d", data[5:0], count));
  endtask

  // ---------------------------------------------------------------------
  // Status events

  task automatic set_event(input int source, input int kind, input handle_t handle, input cb_t r,
                           input logic ok, input logic [ITER_W-1:0] iterations,
                           input job_errors_t event_errors);
    case (source)
      0: begin
        st_intake.valid = 1'b1;
        st_intake.kind = (kind == 0) ? st_intake.EVENT_CB_RESULT
                       : (kind == 1) ? st_intake.EVENT_JOB_ERRORS : st_intake.EVENT_JOB_DONE;
        st_intake.handle = handle;
        st_intake.r = r;
        st_intake.cb_ok = ok;
        st_intake.iterations = iterations;
        st_intake.errors = event_errors;
      end
      1: begin
        st_combiner.valid = 1'b1;
        st_combiner.kind = (kind == 0) ? st_combiner.EVENT_CB_RESULT
                         : (kind == 1) ? st_combiner.EVENT_JOB_ERRORS : st_combiner.EVENT_JOB_DONE;
        st_combiner.handle = handle;
        st_combiner.r = r;
        st_combiner.cb_ok = ok;
        st_combiner.iterations = iterations;
        st_combiner.errors = event_errors;
      end
      default: begin
        st_output.valid = 1'b1;
        st_output.kind = (kind == 0) ? st_output.EVENT_CB_RESULT
                       : (kind == 1) ? st_output.EVENT_JOB_ERRORS : st_output.EVENT_JOB_DONE;
        st_output.handle = handle;
        st_output.r = r;
        st_output.cb_ok = ok;
        st_output.iterations = iterations;
        st_output.errors = event_errors;
      end
    endcase
  endtask

  task automatic clear_events();
    st_intake.valid   = 1'b0;
    st_combiner.valid = 1'b0;
    st_output.valid   = 1'b0;
  endtask

  task automatic send_event(input int source, input int kind, input handle_t handle, input cb_t r,
                            input logic ok, input logic [ITER_W-1:0] iterations,
                            input job_errors_t event_errors);
    @(negedge clk);
    set_event(source, kind, handle, r, ok, iterations, event_errors);
    @(negedge clk);
    clear_events();
  endtask

  task automatic job_done(input handle_t handle);
    send_event(2, 2, handle, '0, 1'b1, '0, '0);
  endtask

  task automatic pulse_commit(input epoch_t epoch);
    @(negedge clk);
    ep.commit_valid = 1'b1;
    ep.commit_epoch = epoch;
    @(negedge clk);
    ep.commit_valid = 1'b0;
  endtask

  task automatic pulse_abort();
    @(negedge clk);
    ep.abort_valid = 1'b1;
    @(negedge clk);
    ep.abort_valid = 1'b0;
  endtask

  // Finish every job taken so far and commit the open epoch
  task automatic retire_all(input int first, input int count, input epoch_t epoch);
    for (int i = first; i < first + count; i++) job_done(handle_t'(i));
    pulse_commit(epoch);
  endtask

  // ---------------------------------------------------------------------
  // Reset

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    packet_hold = 1'b0;
    packet_delay = 8;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
    clear_events();
    ep.start_allowed = 1'b1;
    ep.epoch = '0;
    ep.commit_valid = 1'b0;
    ep.commit_epoch = '0;
    ep.abort_valid = 1'b0;
    ep.cancel_active = 1'b0;
    ep.mode = MODE_FULL;
    cfg.failed_groups = '0;
    cfg.sweep_active = 1'b0;
    cfg.sweep_passed = 1'b0;
    cfg.sweep_failed = 1'b0;
    cfg.sweep_cycles = '0;
    cfg.decoder_busy = 1'b0;
    ctx_ready_percent = 100;
    mismatch_mask = '0;
    for (int h = 0; h < JOBS; h++) block_count[h] = 0;
    ctx_log.delete();
    u_intake.records.delete();
    u_raterec.records.delete();
    u_combiner.records.delete();
    u_output.records.delete();
    u_intake.ready_percent = 100;
    u_raterec.ready_percent = 100;
    u_combiner.ready_percent = 100;
    u_output.ready_percent = 100;
    started_count = 0;
    blocked_pulses = 0;
    started_cycle.delete();
    front_opens.delete();
    front_kind_errors = 0;
    close_count = 0;
    ack_count = 0;
    sweep_now_count = 0;
    tail = '0;
    pushed = 0;

    // Nothing is offered or accepted while reset is held
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      if (i > 0) begin
        if (apb.pready !== 1'b0) fail("pready not low in reset");
        if (irq !== 1'b0) fail("irq not low in reset");
        if (ctx.valid !== 1'b0 || job_intake.valid !== 1'b0 || job_raterec.valid !== 1'b0
            || job_combiner.valid !== 1'b0 || job_output.valid !== 1'b0) begin
          fail("a valid output is not low in reset");
        end
      end
    end
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Register map

  task automatic test_reg_reset();
    logic [31:0] data;
    check_reg(ADDR_ID, RESET_ID);
    check_reg(ADDR_CTRL, 32'h0);
    check_reg(ADDR_STATUS, 32'h0);
    check_reg(ADDR_IRQ_STATUS, 32'h0);
    check_reg(ADDR_IRQ_ENABLE, 32'h0);
    check_reg(ADDR_DECODE_CFG, 32'h00000801);
    check_reg(ADDR_EPOCH_JOBS, 32'h8);
    check_reg(ADDR_SWEEP_FORCE, 32'h1000);
    check_reg(ADDR_SB_BASE_LO, 32'h0);
    check_reg(ADDR_SB_BASE_HI, 32'h0);
    check_reg(ADDR_SB_LAYOUT, 32'h00191810);
    check_reg(ADDR_JOB_DESC0, 32'h0);
    check_reg(ADDR_JOB_DESC1, 32'h0);
    check_reg(ADDR_JOB_DESC2, 32'h0);
    check_reg(ADDR_JOB_DESC3, 32'h0);
    check_reg(ADDR_JOB_PUSH, 32'h0);
    check_reg(ADDR_JOB_HANDLE, 32'h0);
    check_reg(ADDR_FAILED_GROUPS, 32'h0);
    check_reg(ADDR_SWEEP_COUNT, 32'h0);
    check_reg(ADDR_SWEEP_CYCLES, 32'h0);
    check_reg(ADDR_DECODE_CYCLES, 32'h0);
    for (int h = 0; h < JOBS; h++) begin
      for (int w = 0; w < 8; w++) begin
        read_status(handle_t'(h), w, data);
        expect_equal($sformatf("status %0d word %0d", h, w), data, 0);
      end
    end
    expect_equal("cfg.sb_base", cfg.sb_base, 0);
    expect_equal("cfg.cb_shift", cfg.cb_shift, 16);
    expect_equal("cfg.half_shift", cfg.half_shift, 24);
    expect_equal("cfg.slot_shift", cfg.slot_shift, 25);
    expect_equal("cfg.epoch_jobs", cfg.epoch_jobs, 8);
    expect_equal("cfg.sweep_force", cfg.sweep_force, 32'h1000);
    expect_equal("epoch.queue_empty", ep.queue_empty, 1);
    expect_equal("irq", irq, 0);
  endtask

  // SB_LAYOUT as stored: each shift raised to its minimum
  function automatic logic [31:0] layout_model(logic [31:0] value);
    int cb;
    int half;
    int slot;
    cb   = int'(value[4:0]);
    half = int'(value[12:8]);
    slot = int'(value[20:16]);
    if (cb < 15) cb = 15;
    if (cb > 22) cb = 22;
    if (half < cb + 8) half = cb + 8;
    if (half > 30) half = 30;
    if (slot < half + 1) slot = half + 1;
    return {11'b0, 5'(slot), 3'b0, 5'(half), 3'b0, 5'(cb)};
  endfunction

  task automatic test_reg_access();
    logic [31:0] value;
    logic [31:0] data;
    logic [31:0] rw_addr[12];
    logic [31:0] rw_mask[12];
    rw_addr = '{
        ADDR_CTRL,
        ADDR_IRQ_ENABLE,
        ADDR_DECODE_CFG,
        ADDR_EPOCH_JOBS,
        ADDR_SWEEP_FORCE,
        ADDR_SB_BASE_LO,
        ADDR_SB_BASE_HI,
        ADDR_JOB_DESC0,
        ADDR_JOB_DESC1,
        ADDR_JOB_DESC2,
        ADDR_JOB_DESC3,
        ADDR_SB_LAYOUT
    };
    rw_mask = '{
        32'h1,
        32'h7f,
        32'h3f0f,
        32'h3f,
        32'hffffff,
        32'hfffffc00,
        32'hff,
        32'h1f1fffff,
        32'h7fffffff,
        32'hffffff,
        32'hffff3fff,
        32'h001f1f1f
    };

    // Write and read back every read-write register
    for (int i = 0; i < 12; i++) begin
      for (int n = 0; n < 24; n++) begin
        value = (n == 0) ? 32'h0 : (n == 1) ? 32'hffffffff : $urandom;
        write_reg(12'(rw_addr[i]), value);
        read_reg(12'(rw_addr[i]), data);
        if (rw_addr[i] == 32'(ADDR_EPOCH_JOBS) && value[5:0] == 0) value = 32'h1;
        if (rw_addr[i] == 32'(ADDR_SB_LAYOUT)) value = layout_model(value);
        if (rw_addr[i] == 32'(ADDR_CTRL)) value = value & 32'h1;
        expect_equal($sformatf("read-back of 0x%03h", rw_addr[i]), data, value & rw_mask[i]);
      end
    end

    // Configuration outputs follow the registers
    write_reg(ADDR_SB_BASE_LO, 32'h89abcdef);
    write_reg(ADDR_SB_BASE_HI, 32'h000000a5);
    write_reg(ADDR_SB_LAYOUT, 32'h001a1311);
    write_reg(ADDR_EPOCH_JOBS, 32'h00000020);
    write_reg(ADDR_SWEEP_FORCE, 32'h12345678);
    expect_equal("cfg.sb_base", cfg.sb_base, 40'ha589abcc00);
    expect_equal("cfg.cb_shift", cfg.cb_shift, 17);
    expect_equal("cfg.half_shift", cfg.half_shift, 25);
    expect_equal("cfg.slot_shift", cfg.slot_shift, 26);
    expect_equal("cfg.epoch_jobs", cfg.epoch_jobs, 32);
    expect_equal("cfg.sweep_force", cfg.sweep_force, 24'h345678);

    // Write-one fields read as zero and pulse once
    wait_cycles(2);
    close_count = 0;
    ack_count = 0;
    sweep_now_count = 0;
    write_reg(ADDR_CTRL, 32'h0000000e);
    wait_cycles(2);
    check_reg(ADDR_CTRL, 32'h0);
    expect_equal("close_request pulses", close_count, 1);
    expect_equal("abort_ack pulses", ack_count, 1);
    expect_equal("sweep_now pulses", sweep_now_count, 1);
    write_reg(ADDR_CTRL, 32'h00000003);
    wait_cycles(2);
    check_reg(ADDR_CTRL, 32'h1);
    expect_equal("close_request pulses", close_count, 2);
    expect_equal("abort_ack pulses", ack_count, 1);

    // Write-only push reads as zero
    check_reg(ADDR_JOB_PUSH, 32'h0);
    if (pulse_errors != 0) fail("write-one pulse longer than a cycle");
  endtask

  task automatic test_reg_pslverr();
    logic [31:0] data;
    logic error;
    logic [11:0] unmapped[10];
    logic [11:0] read_only[8];
    unmapped = '{
        12'h02c,
        12'h058,
        12'h05c,
        12'h060,
        12'h084,
        12'h3fc,
        12'h800,
        12'hffc,
        12'h001,
        12'h406
    };
    read_only = '{
        ADDR_ID,
        ADDR_STATUS,
        ADDR_JOB_HANDLE,
        ADDR_FAILED_GROUPS,
        ADDR_SWEEP_COUNT,
        ADDR_SWEEP_CYCLES,
        ADDR_DECODE_CYCLES,
        12'h4e4
    };

    // Unmapped addresses fail both ways and change nothing
    write_reg(ADDR_IRQ_ENABLE, 32'h15);
    for (int i = 0; i < 10; i++) begin
      apb_access(1'b0, unmapped[i], '0, data, error);
      if (!error) fail($sformatf("read of unmapped 0x%03h without PSLVERR", unmapped[i]));
      apb_access(1'b1, unmapped[i], 32'hffffffff, data, error);
      if (!error) fail($sformatf("write to unmapped 0x%03h without PSLVERR", unmapped[i]));
    end
    check_reg(ADDR_IRQ_ENABLE, 32'h15);

    // Read-only registers refuse writes and keep their value
    cfg.failed_groups = 25'h0123456;
    cfg.sweep_cycles  = 32'hcafe0042;
    for (int i = 0; i < 8; i++) begin
      apb_access(1'b1, read_only[i], 32'hffffffff, data, error);
      if (!error) fail($sformatf("write to read-only 0x%03h without PSLVERR", read_only[i]));
    end
    check_reg(ADDR_ID, RESET_ID);
    check_reg(ADDR_STATUS, 32'h0);
    check_reg(ADDR_JOB_HANDLE, 32'h0);
    check_reg(ADDR_FAILED_GROUPS, 32'h0123456);
    check_reg(ADDR_SWEEP_CYCLES, 32'hcafe0042);
    check_reg(ADDR_DECODE_CYCLES, 32'h0);
    check_reg(12'h4e4, 32'h0);

    // Nothing pushed by a refused write
    if (dut.u_queue.outstanding != 0) fail("a refused write changed the queue");
  endtask

  // ---------------------------------------------------------------------
  // Same-cycle rules

  task automatic write_with_event(input logic [11:0] addr, input logic [31:0] value,
                                  input int which, input handle_t handle = '0);
    logic [31:0] rdata;
    logic error;
    fork
      apb_access(1'b1, addr, value, rdata, error);
      begin
        // Raise the hardware event in the setup cycle so that it lands in the
        // register in the same cycle as the write
        @(negedge clk);
        case (which)
          0: set_event(2, 2, handle, '0, 1'b1, '0, '0);
          1: begin
            ep.commit_valid = 1'b1;
            ep.commit_epoch = 8'd77;
          end
          default: ep.abort_valid = 1'b1;
        endcase
        @(negedge clk);
        clear_events();
        ep.commit_valid = 1'b0;
        ep.abort_valid  = 1'b0;
      end
    join
  endtask

  task automatic test_irq_w1c_race();
    logic [31:0] data;
    handle_t handle;
    write_reg(ADDR_IRQ_ENABLE, 32'h3f);

    // Two running jobs to finish during the races
    write_reg(ADDR_CTRL, 32'h1);
    push_job(short_desc(1), handle);
    push_job(short_desc(2), handle);
    wait_taken(2);

    // Hardware sets COMMIT
    pulse_commit(8'd1);
    wait_cycles(2);
    check_reg(ADDR_IRQ_STATUS, 32'h2);
    if (irq !== 1'b1) fail("irq low with an enabled status bit");

    // Clearing without a race clears
    write_reg(ADDR_IRQ_STATUS, 32'h2);
    check_reg(ADDR_IRQ_STATUS, 32'h0);
    wait_cycles(1);
    if (irq !== 1'b0) fail("irq high with no status bit");

    // Set and clear in one cycle: the bit stays set
    pulse_commit(8'd2);
    wait_cycles(2);
    write_with_event(ADDR_IRQ_STATUS, 32'h2, 1);
    check_reg(ADDR_IRQ_STATUS, 32'h2);

    // Clearing one bit while hardware sets another
    write_with_event(ADDR_IRQ_STATUS, 32'h2, 0, 0);
    check_reg(ADDR_IRQ_STATUS, 32'h1);
    write_with_event(ADDR_IRQ_STATUS, 32'h1, 0, 1);
    check_reg(ADDR_IRQ_STATUS, 32'h1);
    write_reg(ADDR_IRQ_STATUS, 32'hffffffff);
    check_reg(ADDR_IRQ_STATUS, 32'h0);

    // An acknowledge written in the cycle an abort arrives wins
    pulse_abort();
    wait_cycles(2);
    read_reg(ADDR_STATUS, data);
    if (!data[10]) fail("STATUS[10] not set by an abort");
    write_reg(ADDR_CTRL, 32'h4);
    read_reg(ADDR_STATUS, data);
    if (data[10]) fail("STATUS[10] not cleared by ABORT_ACK");
    write_with_event(ADDR_CTRL, 32'h4, 2);
    read_reg(ADDR_STATUS, data);
    if (data[10]) fail("an abort in the cycle of ABORT_ACK left STATUS[10] set");
    read_reg(ADDR_IRQ_STATUS, data);
    if (!data[2]) fail("IRQ_STATUS.ABORT not set");
  endtask

  // A status read returns the entry as it was at the end of the previous cycle
  task automatic test_status_read_timing();
    handle_t handle;
    logic [31:0] rdata;
    logic error;
    write_reg(ADDR_CTRL, 32'h1);
    push_job(short_desc(9), handle);
    wait_taken(1);
    check_state(handle, JOB_RUNNING);
    fork
      apb_access(1'b0, STATUS_BASE + 12'(32 * handle), '0, rdata, error);
      begin
        @(negedge clk);
        set_event(2, 2, handle, '0, 1'b1, '0, '0);
        @(negedge clk);
        clear_events();
      end
    join
    expect_equal("state read in the update cycle", rdata[2:0], JOB_RUNNING);
    check_state(handle, JOB_DONE);
  endtask

  // ---------------------------------------------------------------------
  // Queue

  task automatic test_queue_full();
    handle_t handle;
    logic error;
    logic [31:0] data;
    write_desc(short_desc(0));
    for (int i = 0; i < JOBS; i++) begin
      write_reg(ADDR_JOB_DESC3, {16'(100 + i), 2'b0, 6'd3, 8'(i)});
      push_only(handle, error);
      if (error) fail($sformatf("push %0d refused", i));
      check_reg(ADDR_JOB_HANDLE, 32'h100 | 32'(i));
      read_reg(ADDR_STATUS, data);
      expect_equal("jobs outstanding", data[5:0], i + 1);
      expect_equal("queue full", data[6], (i == JOBS - 1) ? 1 : 0);
    end

    // The 33rd push fails and changes nothing
    push_only(handle, error);
    if (!error) fail("33rd push accepted");
    check_reg(ADDR_JOB_HANDLE, 32'h100 | 32'(JOBS - 1));
    read_reg(ADDR_STATUS, data);
    expect_equal("jobs outstanding after the refused push", data[5:0], JOBS);
    expect_equal("queue full after the refused push", data[6], 1);

    // Every entry is queued with its own tag and slot
    for (int h = 0; h < JOBS; h++) begin
      check_state(handle_t'(h), JOB_QUEUED);
      read_status(handle_t'(h), 1, data);
      expect_equal("tag and slot", data[23:0], {8'(h), 16'(100 + h)});
    end

    // Nothing starts while CTRL.ENABLE is clear
    wait_cycles(50);
    expect_equal("ctx requests", ctx_log.size(), 0);
    expect_equal("records offered", u_intake.records.size(), 0);
    expect_equal("epoch.queue_empty", ep.queue_empty, 0);
  endtask

  // Handles in order across two laps of the ring, each job to every consumer
  task automatic test_queue_handles();
    handle_t handle;
    int total;
    int next_epoch;
    total = 0;
    next_epoch = 10;
    write_reg(ADDR_CTRL, 32'h1);
    for (int lap = 0; lap < 3; lap++) begin
      int batch = (lap == 1) ? 32 : 20;
      ep.epoch = 8'(next_epoch);
      for (int i = 0; i < batch; i++) begin
        push_job(short_desc(1000 + total + i), handle);
        expect_equal("handle", handle, handle_t'(total + i));
      end
      wait_taken(total + batch);
      for (int i = total; i < total + batch; i++) job_done(handle_t'(i));
      pulse_commit(8'(next_epoch));
      total += batch;
      next_epoch++;
      wait_outstanding(0);
    end

    // Check order and content at every consumer and at the context table
    expect_equal("ctx requests", ctx_log.size(), total);
    expect_equal("jobs started", started_count, total);
    for (int i = 0; i < total; i++) begin
      expect_equal("ctx handle", ctx_log[i].handle, handle_t'(i));
      expect_equal("ctx slot", ctx_log[i].slot, slot_t'((1000 + i) * 7));
      expect_equal("ctx zc", ctx_log[i].zc, 2);
      expect_equal("ctx c", ctx_log[i].c, 1);
    end
    for (int k = 0; k < CONSUMERS; k++) begin
      for (int i = 0; i < total; i++) begin
        sx_front_tb_pkg::record_t record;
        case (k)
          0: record = u_intake.records[i];
          1: record = u_raterec.records[i];
          2: record = u_combiner.records[i];
          default: record = u_output.records[i];
        endcase
        expect_equal("record handle", record.job.handle, handle_t'(i));
        expect_equal("record tag", record.job.desc.host_tag, 16'(1000 + i));
        expect_equal("record decode", record.decode, 1);
        expect_equal("record epoch", record.epoch, ctx_log[i].epoch);
        expect_equal("record reject", record.job.reject, REJ_NONE);
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Dispatch

  task automatic test_dispatch_blocked();
    handle_t handle;
    int blocked;
    int accepted;
    block_count[0] = 5;
    ctx_ready_percent = 60;
    write_reg(ADDR_CTRL, 32'h1);
    for (int i = 0; i < 3; i++) push_job(short_desc(i), handle);

    // The head waits while blocked and nothing behind it passes
    wait_cycles(40);
    wait_taken(3);
    blocked  = 0;
    accepted = 0;
    foreach (ctx_log[i]) begin
      if (ctx_log[i].blocked) begin
        blocked++;
        if (ctx_log[i].handle != 0) fail("a job other than the head was blocked");
        if (accepted != 0) fail("blocked after a later job started");
      end else begin
        expect_equal("start order", ctx_log[i].handle, accepted);
        accepted++;
      end
    end
    expect_equal("blocked answers", blocked, 5);
    expect_equal("start_blocked pulses", blocked_pulses, 5);
    expect_equal("accepted starts", accepted, 3);
    expect_equal("jobs started", started_count, 3);
    for (int i = 0; i < 3; i++) begin
      expect_equal("record order", u_intake.records[i].job.handle, i);
      expect_equal("record decode", u_intake.records[i].decode, 1);
    end

    // A cancel while blocked cancels the head instead of starting it
    block_count[3] = 1000;
    push_job(short_desc(3), handle);
    wait_cycles(60);
    expect_equal("records while blocked", u_output.records.size(), 3);
    ep.cancel_active = 1'b1;
    wait_taken(4);
    ep.cancel_active = 1'b0;
    expect_equal("cancelled head decode", u_output.records[3].decode, 0);
    expect_equal("cancelled head reject", u_output.records[3].job.reject, REJ_NONE);
    expect_equal("jobs started", started_count, 3);
  endtask

  task automatic test_dispatch_mismatch();
    handle_t handle;
    logic [31:0] data;
    int value;
    mismatch_mask[1]  = 1'b1;
    ctx_ready_percent = 70;
    write_reg(ADDR_IRQ_ENABLE, 32'h20);
    write_reg(ADDR_CTRL, 32'h1);
    for (int i = 0; i < 3; i++) push_job(short_desc(i), handle);
    wait_taken(3);
    expect_equal("jobs started", started_count, 2);
    for (int k = 0; k < CONSUMERS; k++) begin
      sx_front_tb_pkg::record_t record;
      case (k)
        0: record = u_intake.records[1];
        1: record = u_raterec.records[1];
        2: record = u_combiner.records[1];
        default: record = u_output.records[1];
      endcase
      expect_equal("mismatch decode", record.decode, 0);
      expect_equal("mismatch reject", record.job.reject, REJ_HARQ_MISMATCH);
    end
    expect_equal("decode after a mismatch", u_output.records[2].decode, 1);
    status_field(1, REJECT_LSB, 4, value);
    expect_equal("status reject", value, REJ_HARQ_MISMATCH);
    check_state(1, JOB_QUEUED);
    read_reg(ADDR_IRQ_STATUS, data);
    if (!data[5]) fail("IRQ_STATUS.REJECT not set");
    if (irq !== 1'b1) fail("irq low with REJECT enabled");
    job_done(1);
    check_state(1, JOB_REJECTED);
    check_state(0, JOB_RUNNING);
  endtask

  task automatic test_dispatch_reject();
    handle_t handle;
    job_desc_t desc;
    int value;

    // Descriptor rejects leave at once, even with starts held
    ep.start_allowed = 1'b0;
    write_reg(ADDR_CTRL, 32'h1);
    desc = short_desc(0);
    desc.qm = 3;
    push_job(desc, handle);
    push_job(short_desc(1), handle);
    desc = short_desc(2);
    desc.tbs = 0;
    push_job(desc, handle);
    wait_taken(1);
    wait_cycles(300);
    expect_equal("records before the start", u_output.records.size(), 1);
    expect_equal("reject decode", u_output.records[0].decode, 0);
    expect_equal("reject code", u_output.records[0].job.reject, REJ_QM);
    expect_equal("ctx requests", ctx_log.size(), 0);

    // Starting the valid job releases the reject behind it
    wait_cycles(20);
    expect_equal("ctx requests with start_allowed low", ctx_log.size(), 0);
    ep.start_allowed = 1'b1;
    wait_taken(3);
    expect_equal("ctx requests", ctx_log.size(), 1);
    expect_equal("valid job decode", u_output.records[1].decode, 1);
    expect_equal("second reject code", u_output.records[2].job.reject, REJ_TBS_RANGE);
    status_field(0, REJECT_LSB, 4, value);
    expect_equal("status reject 0", value, REJ_QM);
    status_field(2, REJECT_LSB, 4, value);
    expect_equal("status reject 2", value, REJ_TBS_RANGE);

    // A zero iteration limit after DEFAULT_ITER
    write_reg(ADDR_DECODE_CFG, 32'h00000003);
    desc = short_desc(3);
    desc.max_iter = 0;
    push_job(desc, handle);
    wait_taken(4);
    expect_equal("max-iter reject", u_output.records[3].job.reject, REJ_MAX_ITER);
  endtask

  // Jobs that complete without decoding stay queued while CTRL.ENABLE is clear
  task automatic test_enable_holds_bypass();
    handle_t handle;
    job_desc_t desc;
    logic [31:0] data;
    write_reg(ADDR_IRQ_ENABLE, 32'h20);
    desc = short_desc(0);
    desc.qm = 3;
    push_job(desc, handle);
    push_job(short_desc(1), handle);
    desc = short_desc(2);
    desc.tbs = 0;
    push_job(desc, handle);
    wait_cycles(300);
    expect_equal("records of rejected jobs with ENABLE clear", u_intake.records.size(), 0);
    for (int h = 0; h < 3; h++) check_state(handle_t'(h), JOB_QUEUED);
    read_reg(ADDR_STATUS, data);
    expect_equal("STATUS.OUTSTANDING", data[5:0], 3);
    read_reg(ADDR_IRQ_STATUS, data);
    if (data[5]) fail("IRQ_STATUS.REJECT set with ENABLE clear");

    // Cancelled jobs stay too
    pulse_abort();
    wait_cycles(300);
    expect_equal("records of cancelled jobs with ENABLE clear", u_intake.records.size(), 0);
    check_state(1, JOB_QUEUED);

    // ENABLE releases them in order, with no start request
    write_reg(ADDR_CTRL, 32'h1);
    wait_taken(3);
    expect_equal("first reject code", u_output.records[0].job.reject, REJ_QM);
    expect_equal("cancelled decode", u_output.records[1].decode, 0);
    expect_equal("cancelled reject", u_output.records[1].job.reject, REJ_NONE);
    expect_equal("second reject code", u_output.records[2].job.reject, REJ_TBS_RANGE);
    expect_equal("ctx requests", ctx_log.size(), 0);

    // Array-failed jobs stay while ENABLE is clear
    write_reg(ADDR_CTRL, 32'h0);
    ep.mode = MODE_FAILED;
    push_job(short_desc(3), handle);
    wait_cycles(300);
    expect_equal("records of array-failed jobs with ENABLE clear", u_intake.records.size(), 3);
    check_state(3, JOB_QUEUED);
    write_reg(ADDR_CTRL, 32'h1);
    wait_taken(4);
    expect_equal("array-failed decode", u_output.records[3].decode, 0);
    expect_equal("jobs started", started_count, 0);
  endtask

  // Offset and iteration limit are latched at the push
  task automatic test_push_latch();
    handle_t   handle;
    job_desc_t desc;
    write_reg(ADDR_DECODE_CFG, 32'h00000c05);
    desc = short_desc(4);
    desc.max_iter = 0;
    push_job(desc, handle);
    desc.max_iter = 9;
    push_job(desc, handle);
    write_reg(ADDR_DECODE_CFG, 32'h00000709);
    write_reg(ADDR_CTRL, 32'h1);
    wait_taken(2);
    expect_equal("resolved limit", u_combiner.records[0].job.desc.max_iter, 12);
    expect_equal("latched offset", u_combiner.records[0].job.offset, 5);
    expect_equal("own limit", u_combiner.records[1].job.desc.max_iter, 9);
    expect_equal("latched offset", u_combiner.records[1].job.offset, 5);
  endtask

  // ---------------------------------------------------------------------
  // Cancel and abort

  task automatic test_cancel_abort();
    handle_t handle;
    logic [31:0] data;
    write_reg(ADDR_IRQ_ENABLE, 32'h04);
    write_reg(ADDR_CTRL, 32'h1);
    ep.epoch = 8'd40;
    for (int i = 0; i < 4; i++) push_job(short_desc(i), handle);
    wait_taken(4);
    job_done(0);
    job_done(1);
    check_state(0, JOB_DONE);

    // Two more wait at the head
    ep.start_allowed = 1'b0;
    push_job(short_desc(4), handle);
    push_job(short_desc(5), handle);
    wait_cycles(300);
    expect_equal("records while starts are held", u_output.records.size(), 4);

    // Abort: done jobs abort now, running ones at their result, queued ones cancel
    pulse_abort();
    wait_taken(6);
    check_state(0, JOB_ABORTED);
    check_state(1, JOB_ABORTED);
    check_state(2, JOB_RUNNING);
    for (int i = 4; i < 6; i++) begin
      expect_equal("cancelled decode", u_output.records[i].decode, 0);
      expect_equal("cancelled reject", u_output.records[i].job.reject, REJ_NONE);
    end
    read_reg(ADDR_STATUS, data);
    if (!data[10]) fail("STATUS[10] not set after an abort");
    read_reg(ADDR_IRQ_STATUS, data);
    if (!data[2]) fail("IRQ_STATUS.ABORT not set");
    if (irq !== 1'b1) fail("irq low with ABORT enabled");
    job_done(2);
    job_done(3);
    job_done(4);
    job_done(5);
    check_state(2, JOB_ABORTED);
    check_state(3, JOB_ABORTED);
    check_state(4, JOB_CANCELLED);
    check_state(5, JOB_CANCELLED);

    // Pushed before the acknowledge: cancelled even with starts allowed
    ep.start_allowed = 1'b1;
    push_job(short_desc(6), handle);
    wait_taken(7);
    expect_equal("pushed before ABORT_ACK", u_output.records[6].decode, 0);
    write_reg(ADDR_CTRL, 32'h5);
    wait_cycles(2);
    expect_equal("abort_ack pulses", ack_count, 1);
    read_reg(ADDR_STATUS, data);
    if (data[10]) fail("STATUS[10] still set after ABORT_ACK");

    // Pushed after it: starts in the new epoch
    ep.epoch = 8'd41;
    push_job(short_desc(7), handle);
    wait_taken(8);
    expect_equal("pushed after ABORT_ACK", u_output.records[7].decode, 1);
    expect_equal("new epoch", u_output.records[7].epoch, 41);

    // cancel_active cancels the head and reports nothing startable
    ep.cancel_active = 1'b1;
    wait_cycles(2);
    expect_equal("queue_empty while cancelling", ep.queue_empty, 1);
    push_job(short_desc(8), handle);
    wait_taken(9);
    expect_equal("cancelled while cancel_active", u_output.records[8].decode, 0);
    ep.cancel_active = 1'b0;
    expect_equal("jobs started", started_count, 5);
    if (ctx_protocol_errors != 0) fail("ctx protocol error");
  endtask

  task automatic test_array_failed();
    handle_t handle;
    logic [31:0] data;
    int value;
    write_reg(ADDR_IRQ_ENABLE, 32'h08);
    write_reg(ADDR_CTRL, 32'h1);
    push_job(short_desc(0), handle);
    wait_taken(1);
    ep.mode = MODE_FAILED;
    wait_cycles(2);
    expect_equal("queue_empty with the array failed", ep.queue_empty, 1);
    push_job(short_desc(1), handle);
    push_job(short_desc(2), handle);
    wait_taken(3);
    expect_equal("jobs started", started_count, 1);
    for (int i = 1; i < 3; i++) begin
      expect_equal("array-failed decode", u_output.records[i].decode, 0);
      expect_equal("array-failed reject", u_output.records[i].job.reject, REJ_NONE);
      status_field(handle_t'(i), ERRORS_LSB + 4, 1, value);
      expect_equal("array-failed error bit", value, 1);
    end
    read_reg(ADDR_STATUS, data);
    expect_equal("STATUS mode", data[9:8], 3);
    read_reg(ADDR_IRQ_STATUS, data);
    if (!data[3]) fail("IRQ_STATUS.ARRAY_FAILED not set");
    if (irq !== 1'b1) fail("irq low with ARRAY_FAILED enabled");
    job_done(1);
    check_state(1, JOB_CANCELLED);
  endtask

  // ---------------------------------------------------------------------
  // Status events and commit

  task automatic test_status_events();
    handle_t handle;
    logic [31:0] data;
    logic [159:0] cb_ok;
    job_desc_t desc;
    job_errors_t err;
    write_reg(ADDR_IRQ_ENABLE, 32'h11);
    write_reg(ADDR_CTRL, 32'h1);
    ep.epoch = 8'd200;

    // A job of 100 code blocks
    desc = short_desc(5);
    desc.tbs = 21'(100 * 8424 - 24);
    desc.g = 24'(100 * 2 * 64);
    push_job(desc, handle);
    push_job(short_desc(6), handle);
    wait_taken(2);

    // Code-block results across the bitmap words
    cb_ok = '0;
    send_event(2, 0, 0, 8'd0, 1'b1, 6'd3, '0);
    send_event(2, 0, 0, 8'd31, 1'b1, 6'd17, '0);
    send_event(2, 0, 0, 8'd32, 1'b0, 6'd20, '0);
    send_event(2, 0, 0, 8'd99, 1'b1, 6'd2, '0);
    send_event(2, 0, 0, 8'd64, 1'b0, 6'd5, '0);
    cb_ok[0]  = 1'b1;
    cb_ok[31] = 1'b1;
    cb_ok[99] = 1'b1;

    // Three reporters in one cycle on one entry
    @(negedge clk);
    err = '0;
    err.length_short = 1'b1;
    set_event(0, 1, 0, '0, 1'b0, '0, err);
    err = '0;
    err.sb_read_error = 1'b1;
    set_event(1, 1, 0, '0, 1'b0, '0, err);
    set_event(2, 0, 0, 8'd5, 1'b1, 6'd9, '0);
    @(negedge clk);
    clear_events();
    cb_ok[5] = 1'b1;

    // Three reporters in one cycle on two entries
    @(negedge clk);
    err = '0;
    err.length_long = 1'b1;
    set_event(0, 1, 1, '0, 1'b0, '0, err);
    err = '0;
    err.sb_write_error = 1'b1;
    set_event(1, 1, 0, '0, 1'b0, '0, err);
    set_event(2, 0, 1, 8'd159, 1'b1, 6'd4, '0);
    @(negedge clk);
    clear_events();
    send_event(2, 2, 0, '0, 1'b1, '0, '0);

    // Entry 0
    read_status(0, 0, data);
    expect_equal("word 0 state", data[2:0], JOB_DONE);
    expect_equal("word 0 reject", data[7:4], 0);
    expect_equal("word 0 epoch", data[15:8], 200);
    expect_equal("word 0 errors", data[20:16], 5'b01101);
    expect_equal("word 0 C", data[31:24], 100);
    read_status(0, 1, data);
    expect_equal("word 1", data, {2'b0, 6'd20, 8'(desc.slot), desc.host_tag});
    for (int w = 0; w < 5; w++) begin
      read_status(0, 2 + w, data);
      expect_equal($sformatf("CB_OK word %0d", w), data, cb_ok[w*32+:32]);
    end
    read_status(0, 7, data);
    expect_equal("word 7", data, {16'b0, 8'd2, 7'b0, 1'b1});

    // Entry 1
    read_status(1, 0, data);
    expect_equal("entry 1 errors", data[20:16], 5'b00010);
    expect_equal("entry 1 state", data[2:0], JOB_RUNNING);
    read_status(1, 6, data);
    expect_equal("entry 1 CB_OK[159]", data, 32'h80000000);
    read_status(1, 1, data);
    expect_equal("entry 1 iterations", data[29:24], 4);

    read_reg(ADDR_IRQ_STATUS, data);
    expect_equal("IRQ_STATUS", data & 32'h11, 32'h11);
  endtask

  task automatic test_commit();
    handle_t handle;
    logic [31:0] data;
    write_reg(ADDR_CTRL, 32'h1);
    ep.epoch = 8'd5;
    push_job(short_desc(0), handle);
    push_job(short_desc(1), handle);
    wait_taken(2);
    ep.epoch = 8'd6;
    push_job(short_desc(2), handle);
    push_job(short_desc(3), handle);
    wait_taken(4);
    read_reg(ADDR_STATUS, data);
    expect_equal("uncommitted epochs", data[14:12], 2);
    expect_equal("open epoch", data[23:16], 6);
    for (int i = 0; i < 3; i++) job_done(handle_t'(i));

    // Commit of epoch 5 leaves epoch 6 alone
    pulse_commit(8'd5);
    wait_cycles(2);
    check_state(0, JOB_COMMITTED);
    check_state(1, JOB_COMMITTED);
    check_state(2, JOB_DONE);
    check_state(3, JOB_RUNNING);
    read_reg(ADDR_STATUS, data);
    expect_equal("uncommitted epochs", data[14:12], 1);
    expect_equal("jobs outstanding", data[5:0], 2);

    // A commit that arrives before the last result of its epoch
    pulse_commit(8'd6);
    wait_cycles(2);
    check_state(2, JOB_COMMITTED);
    check_state(3, JOB_RUNNING);
    job_done(3);
    check_state(3, JOB_COMMITTED);
    wait_outstanding(0);
    read_reg(ADDR_STATUS, data);
    expect_equal("uncommitted epochs", data[14:12], 0);
  endtask

  // ---------------------------------------------------------------------
  // Consumers at their own pace

  task automatic test_consumer_pace();
    handle_t handle;
    int total;
    u_intake.ready_percent = 15;
    u_raterec.ready_percent = 50;
    u_combiner.ready_percent = 80;
    u_output.ready_percent = 5;
    ctx_ready_percent = 40;
    write_reg(ADDR_CTRL, 32'h1);
    total = 0;
    for (int lap = 0; lap < 3; lap++) begin
      ep.epoch = 8'(lap);
      for (int i = 0; i < 24; i++) begin
        job_desc_t desc;
        desc = short_desc(total + i);
        if ((total + i) % 5 == 3) desc.qm = 5;
        push_job(desc, handle);
      end
      wait_taken(total + 24);
      for (int i = total; i < total + 24; i++) job_done(handle_t'(i));
      pulse_commit(8'(lap));
      total += 24;
      wait_outstanding(0);
    end
    for (int i = 0; i < total; i++) begin
      logic reject;
      reject = (i % 5 == 3);
      if (u_intake.records[i].job != u_output.records[i].job
          || u_raterec.records[i].job != u_output.records[i].job
          || u_combiner.records[i].job != u_output.records[i].job) begin
        fail($sformatf("consumers got different records for job %0d", i));
      end
      expect_equal("paced handle", u_output.records[i].job.handle, handle_t'(i));
      expect_equal("paced tag", u_output.records[i].job.desc.host_tag, 16'(i));
      expect_equal("paced decode", u_output.records[i].decode, !reject);
    end
    if (u_intake.protocol_errors + u_raterec.protocol_errors + u_combiner.protocol_errors
        + u_output.protocol_errors != 0) begin
      fail("a consumer saw a record change before it was taken");
    end
  endtask

  // A handle is freed only when every consumer took it
  task automatic test_free_after_take();
    handle_t handle;
    u_output.ready_percent = 0;
    write_reg(ADDR_CTRL, 32'h1);
    push_job(short_desc(0), handle);
    wait_cycles(300);
    expect_equal("records at the slow consumer", u_output.records.size(), 0);
    job_done(0);
    pulse_commit(8'd0);
    wait_cycles(10);
    check_state(0, JOB_COMMITTED);
    expect_equal("outstanding before the last take", dut.u_queue.outstanding, 1);
    u_output.ready_percent = 100;
    wait_taken(1);
    wait_cycles(4);
    expect_equal("outstanding after the last take", dut.u_queue.outstanding, 0);
  endtask


  // A rejected job's handle stays in use until the intake has taken its whole
  // packet, and a push into it fails until then
  task automatic test_packet_hold();
    handle_t handle;
    job_desc_t desc;
    logic error;
    logic [31:0] data;
    int value;
    write_reg(ADDR_CTRL, 32'h1);
    packet_hold = 1'b1;
    desc = short_desc(0);
    desc.qm = 3;
    for (int i = 0; i < JOBS; i++) begin
      write_desc(desc);
      push_only(handle, error);
      if (error) fail($sformatf("push %0d refused", i));
    end
    wait_taken(JOBS);
    for (int h = 0; h < JOBS; h++) job_done(handle_t'(h));
    wait_cycles(20);
    check_state(0, JOB_REJECTED);
    read_reg(ADDR_STATUS, data);
    expect_equal("jobs outstanding with every packet held", data[5:0], JOBS);

    // The next push fails and changes nothing while handle 0's packet is held
    write_desc(short_desc(1));
    push_only(handle, error);
    if (!error) fail("push into a handle whose packet is held accepted");
    check_state(0, JOB_REJECTED);

    // Release the packets one at a time; the push takes handle 0 once its
    // packet is reported
    packet_hold = 1'b0;
    wait_cycles(4);
    push_only(handle, error);
    if (error) fail("push refused after the packet was taken");
    expect_equal("handle of the new push", handle, 0);
    wait_cycles(4);
    status_field(0, REJECT_LSB, 4, value);
    expect_equal("new job in handle 0 accepted", value, REJ_NONE);
  endtask

  // A code-block result that lands in the setup cycle of a read is seen, one
  // that arrives in the setup cycle is not
  task automatic test_bitmap_read_timing();
    handle_t handle;
    logic [31:0] rdata;
    logic error;
    write_reg(ADDR_CTRL, 32'h1);
    push_job(short_desc(4), handle);
    push_job(short_desc(5), handle);
    wait_taken(2);
    fork
      apb_access(1'b0, STATUS_BASE + 12'(32 * 1) + 12'd8, '0, rdata, error);
      begin
        set_event(2, 0, 1, 8'd3, 1'b1, 6'd2, '0);
        @(negedge clk);
        clear_events();
      end
    join
    expect_equal("CB_OK written in the setup cycle", rdata, 32'h8);
    fork
      apb_access(1'b0, STATUS_BASE + 12'(32 * 1) + 12'd8, '0, rdata, error);
      begin
        @(negedge clk);
        set_event(2, 0, 1, 8'd4, 1'b1, 6'd2, '0);
        @(negedge clk);
        clear_events();
      end
    join
    expect_equal("CB_OK while a result arrives", rdata, 32'h8);
    read_status(1, 2, rdata);
    expect_equal("CB_OK after the result", rdata, 32'h18);

    // Results of another handle leave the row alone, and a push clears it
    send_event(2, 0, 0, 8'd40, 1'b1, 6'd1, '0);
    read_status(1, 2, rdata);
    expect_equal("CB_OK of handle 1", rdata, 32'h18);
    read_status(0, 3, rdata);
    expect_equal("CB_OK of handle 0", rdata, 32'h100);
    job_done(0);
    job_done(1);
    pulse_commit(8'd0);
    wait_outstanding(0);
    for (int i = 2; i < JOBS + 2; i++) push_job(short_desc(i), handle);
    read_status(1, 2, rdata);
    expect_equal("CB_OK after the handle is pushed again", rdata, 0);
    read_status(0, 3, rdata);
    expect_equal("CB_OK of handle 0 pushed again", rdata, 0);
  endtask

  // A start waits at the context table with start_pending set
  task automatic test_start_pending();
    handle_t handle;
    int waited;
    ctx_ready_percent = 0;
    write_reg(ADDR_CTRL, 32'h1);
    push_job(short_desc(3), handle);
    waited = 0;
    while (!ctx.valid && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (!ctx.valid) fail("no start request");
    for (int i = 0; i < 400; i++) begin
      @(negedge clk);
      if (ep.start_pending !== 1'b1) begin
        fail("start_pending low while a request waits");
        break;
      end
    end
    expect_equal("jobs started while the table is busy", started_count, 0);
    ctx_ready_percent = 100;
    wait_taken(1);
    expect_equal("jobs started", started_count, 1);
    expect_equal("start_pending after the start", ep.start_pending, 0);
  endtask

  // Every push is reported to the output unit
  task automatic test_push_report();
    handle_t handle;
    for (int i = 0; i < 5; i++) push_job(short_desc(i), handle);
    wait_cycles(4);
    expect_equal("push reports", front_opens.size(), 5);
    foreach (front_opens[i]) expect_equal("reported handle", front_opens[i], i);
    expect_equal("report kinds", front_kind_errors, 0);
  endtask

  // A rejected job frees its handle ahead of a running one, and a push waits
  // for the next handle in order
  task automatic test_free_out_of_order();
    handle_t handle;
    job_desc_t bad;
    logic [31:0] data;
    logic error;
    bad = short_desc(1);
    bad.qm = 3;
    write_reg(ADDR_CTRL, 32'h1);
    push_job(short_desc(0), handle);
    for (int i = 1; i < JOBS; i++) push_job(bad, handle);
    wait_taken(JOBS);
    for (int i = 1; i < JOBS; i++) job_done(handle_t'(i));
    wait_cycles(2);
    read_reg(ADDR_STATUS, data);
    expect_equal("handles in use", data[5:0], 1);
    expect_equal("queue full", data[6], 1);
    write_desc(short_desc(40));
    push_only(handle, error);
    if (!error) fail("push into a handle still in use accepted");
    job_done(0);
    pulse_commit(8'd0);
    check_state(0, JOB_COMMITTED);
    read_reg(ADDR_STATUS, data);
    expect_equal("handles in use after the commit", data[5:0], 0);
    expect_equal("queue full after the commit", data[6], 0);
    push_only(handle, error);
    if (error) fail("push refused with every handle free");
    expect_equal("handle of the push", handle, 0);
  endtask

  // ---------------------------------------------------------------------
  // Interrupt pin and statistics

  task automatic test_irq_pin();
    handle_t handle;
    job_desc_t desc;
    logic [31:0] data;

    // Status bits without their enable leave irq low
    pulse_commit(8'd3);
    write_reg(ADDR_CTRL, 32'h1);
    desc = short_desc(0);
    desc.nl = 0;
    push_job(desc, handle);
    wait_taken(1);
    wait_cycles(4);
    read_reg(ADDR_IRQ_STATUS, data);
    expect_equal("IRQ_STATUS", data, 32'h22);
    if (irq !== 1'b0) fail("irq high with no enable");

    // Each enable alone
    write_reg(ADDR_IRQ_ENABLE, 32'h01);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq high for a disabled bit");
    write_reg(ADDR_IRQ_ENABLE, 32'h20);
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq low for REJECT");
    write_reg(ADDR_IRQ_STATUS, 32'h20);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq high after REJECT was cleared");
    write_reg(ADDR_IRQ_ENABLE, 32'h02);
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq low for COMMIT");
    write_reg(ADDR_IRQ_ENABLE, 32'h00);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq high with enables cleared");
  endtask

  task automatic test_statistics();
    logic [31:0] data;

    // Sweep counts from single-cycle pulses
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      cfg.sweep_passed = 1'b1;
      @(negedge clk);
      cfg.sweep_passed = 1'b0;
    end
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      cfg.sweep_failed = 1'b1;
      @(negedge clk);
      cfg.sweep_failed = 1'b0;
    end
    check_reg(ADDR_SWEEP_COUNT, 32'h00030005);

    // Saturation of the passing count
    @(negedge clk);
    cfg.sweep_passed = 1'b1;
    repeat (65540) @(negedge clk);
    cfg.sweep_passed = 1'b0;
    check_reg(ADDR_SWEEP_COUNT, 32'h0003ffff);

    // Busy cycles and the values passed through
    @(negedge clk);
    cfg.decoder_busy = 1'b1;
    repeat (123) @(negedge clk);
    cfg.decoder_busy = 1'b0;
    check_reg(ADDR_DECODE_CYCLES, 32'd123);
    cfg.sweep_cycles = 32'd4242;
    cfg.failed_groups = 25'h1000001;
    cfg.sweep_active = 1'b1;
    ep.mode = MODE_HALF;
    ep.epoch = 8'd99;
    check_reg(ADDR_SWEEP_CYCLES, 32'd4242);
    check_reg(ADDR_FAILED_GROUPS, 32'h1000001);
    read_reg(ADDR_STATUS, data);
    expect_equal("STATUS sweep in progress", data[11], 1);
    expect_equal("STATUS mode", data[9:8], 1);
    expect_equal("STATUS epoch", data[23:16], 99);
  endtask

  // Starts of back-to-back short jobs, against the shortest possible decode
  int short_budget;

  task automatic test_short_jobs();
    handle_t handle;
    logic error;
    longint interval;
    longint worst;
    write_reg(ADDR_CTRL, 32'h1);
    write_desc(short_desc(0));
    for (int i = 0; i < JOBS; i++) begin
      push_only(handle, error);
      if (error) fail("short-job push refused");
    end
    wait_taken(JOBS);
    worst = 0;
    for (int i = 1; i < JOBS; i++) begin
      interval = started_cycle[i] - started_cycle[i-1];
      if (interval > worst) worst = interval;
    end
    $display("%s: %0d short jobs started, widest interval between starts %0d cycles (budget %0d)",
             test_name, started_count, worst, short_budget);
    $display("TIMING short_start_interval=%0d", worst);
    if (worst > longint'(short_budget)) fail("a short job waited for the calculator");
  endtask

  // ---------------------------------------------------------------------
  // Records against the reference, from a descriptor file

  task automatic test_records();
    string descs_path;
    string out_path;
    int file;
    int out;
    int fields[12];
    job_desc_t descs[$];
    handle_t handle;
    int total;
    if (!$value$plusargs("descs=%s", descs_path) || !$value$plusargs("records=%s", out_path)) begin
      fail("+descs= and +records= are needed");
      return;
    end
    file = $fopen(descs_path, "r");
    if (file == 0) begin
      fail("cannot open the descriptor file");
      return;
    end
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d %d\n",
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4],
        fields[5],
        fields[6],
        fields[7],
        fields[8],
        fields[9],
        fields[10],
        fields[11]
    ) == 12) begin
      job_desc_t desc;
      desc.tbs = TBS_W'(fields[0]);
      desc.bg = bg_e'(fields[1]);
      desc.rv = RV_W'(fields[2]);
      desc.new_data = fields[3][0];
      desc.lbrm = fields[4][0];
      desc.g = G_W'(fields[5]);
      desc.qm = QM_W'(fields[6]);
      desc.nl = NL_W'(fields[7]);
      desc.tbs_lbrm = G_W'(fields[8]);
      desc.slot = slot_t'(fields[9]);
      desc.max_iter = ITER_W'(fields[10]);
      desc.host_tag = HOST_TAG_W'(fields[11]);
      descs.push_back(desc);
    end
    $fclose(file);
    out = $fopen(out_path, "w");
    write_reg(ADDR_CTRL, 32'h1);
    total = 0;
    while (total < descs.size()) begin
      int batch = (descs.size() - total > 30) ? 30 : descs.size() - total;
      for (int i = 0; i < batch; i++) push_job(descs[total+i], handle);
      wait_taken(total + batch);
      for (int i = total; i < total + batch; i++) job_done(handle_t'(i));
      pulse_commit(8'd0);
      total += batch;
      wait_outstanding(0);
    end
    foreach (u_combiner.records[i]) begin
      job_t job;
      job = u_combiner.records[i].job;
      if (descs[i].max_iter == '0) descs[i].max_iter = ITER_W'(ITER_DEFAULT);
      $fdisplay(
          out,
          "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
          i, job.desc == descs[i], u_combiner.records[i].decode, job.reject, job.tb_crc24, job.c,
          job.kprime, job.zc, job.ils, job.zc_exp, job.filler, job.ncb, job.ncb_eff, job.k0,
          job.e_low, job.e_high, job.r_high, job.row_len_low, job.row_len_high, job.cover_low.full,
          job.cover_low.first_col, job.cover_low.last_col, job.cover_high.full,
          job.cover_high.first_col, job.cover_high.last_col);
    end
    $fclose(out);
    expect_equal("records", u_combiner.records.size(), descs.size());
  endtask

  // ---------------------------------------------------------------------
  // Runner. Every test runs in its own process, so that each compiles to a
  // function of its own.

  int    passed_count;
  int    failed_count;
  string current;
  event  test_start;
  event  test_done;

  `define SX_FRONT_TEST(NAME, TASK) \
    initial begin \
      forever begin \
        @(test_start); \
        if (current == NAME) begin \
          TASK(); \
          ->test_done; \
        end \
      end \
    end

  `SX_FRONT_TEST("reg_reset", test_reg_reset)
  `SX_FRONT_TEST("reg_access", test_reg_access)
  `SX_FRONT_TEST("reg_pslverr", test_reg_pslverr)
  `SX_FRONT_TEST("irq_w1c_race", test_irq_w1c_race)
  `SX_FRONT_TEST("status_read_timing", test_status_read_timing)
  `SX_FRONT_TEST("queue_full", test_queue_full)
  `SX_FRONT_TEST("queue_handles", test_queue_handles)
  `SX_FRONT_TEST("dispatch_blocked", test_dispatch_blocked)
  `SX_FRONT_TEST("dispatch_mismatch", test_dispatch_mismatch)
  `SX_FRONT_TEST("dispatch_reject", test_dispatch_reject)
  `SX_FRONT_TEST("enable_holds_bypass", test_enable_holds_bypass)
  `SX_FRONT_TEST("push_latch", test_push_latch)
  `SX_FRONT_TEST("cancel_abort", test_cancel_abort)
  `SX_FRONT_TEST("array_failed", test_array_failed)
  `SX_FRONT_TEST("status_events", test_status_events)
  `SX_FRONT_TEST("commit", test_commit)
  `SX_FRONT_TEST("consumer_pace", test_consumer_pace)
  `SX_FRONT_TEST("free_after_take", test_free_after_take)
  `SX_FRONT_TEST("bitmap_read_timing", test_bitmap_read_timing)
  `SX_FRONT_TEST("start_pending", test_start_pending)
  `SX_FRONT_TEST("push_report", test_push_report)
  `SX_FRONT_TEST("free_out_of_order", test_free_out_of_order)
  `SX_FRONT_TEST("irq_pin", test_irq_pin)
  `SX_FRONT_TEST("statistics", test_statistics)
  `SX_FRONT_TEST("short_jobs", test_short_jobs)
  `SX_FRONT_TEST("records", test_records)
  `SX_FRONT_TEST("packet_hold", test_packet_hold)

  `undef SX_FRONT_TEST

  // Run one test; a watchdog ends the whole run, since a stuck test leaves
  // its process behind
  task automatic run_one(string name, output logic stuck);
    logic finished;
    test_name = name;
    errors = 0;
    pulse_errors = 0;
    ctx_protocol_errors = 0;
    finished = 1'b0;
    reset_all();
    $display("%s: running", name);
    current = name;
    fork
      begin
        ->test_start;
        @(test_done);
        finished = 1'b1;
      end
      begin
        repeat (TEST_WATCHDOG) @(posedge clk);
      end
    join_any
    stuck = !finished;
    if (stuck) fail($sformatf("watchdog after %0d cycles", TEST_WATCHDOG));
    if (ctx_protocol_errors != 0) fail("ctx request changed before it was taken");
    if (u_intake.protocol_errors + u_raterec.protocol_errors + u_combiner.protocol_errors
        + u_output.protocol_errors != 0) begin
      fail("job record changed before it was taken");
    end
    if (errors == 0) begin
      passed_count++;
      $display("PASS %s", name);
    end else begin
      failed_count++;
      $display("FAIL %s", name);
    end
  endtask

  initial begin
    string only;
    string names [$];
    logic  stuck;
    names = '{
        "reg_reset",
        "reg_access",
        "reg_pslverr",
        "irq_w1c_race",
        "status_read_timing",
        "queue_full",
        "queue_handles",
        "dispatch_blocked",
        "dispatch_mismatch",
        "dispatch_reject",
        "enable_holds_bypass",
        "push_latch",
        "cancel_abort",
        "array_failed",
        "status_events",
        "commit",
        "consumer_pace",
        "free_after_take",
        "bitmap_read_timing",
        "start_pending",
        "push_report",
        "free_out_of_order",
        "irq_pin",
        "statistics",
        "short_jobs",
        "records",
        "packet_hold"
    };
    if (!$value$plusargs("short_budget=%d", short_budget)) short_budget = 0;
    rst_n = 1'b0;
    cycle = 0;
    if ($value$plusargs("test=%s", only)) names = '{only};
    stuck = 1'b0;
    foreach (names[i]) begin
      if (stuck) begin
        failed_count++;
        $display("FAIL %s", names[i]);
      end else begin
        run_one(names[i], stuck);
      end
    end
    $display("front_tb: %0d passed, %0d failed", passed_count, failed_count);
    $finish;
  end

endmodule
