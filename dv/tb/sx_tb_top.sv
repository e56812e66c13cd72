// Inline top-level testbench

module sx_tb_top;
  import sx_tb_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int RESET_MIN = 4;

  logic clk;
  logic rst_n;
  logic rst_n_next;
  logic irq;

  sx_apb_if apb_if ();
  sx_axis_if #(.DATA_W(LLR_BUS_W)) llr_if ();
  sx_axis_if #(.DATA_W(RES_W)) res_if ();
  sx_axi_if sb_if ();

  sx_ldpc_inline u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .irq         (irq),
      .apb_paddr   (apb_if.paddr),
      .apb_psel    (apb_if.psel),
      .apb_penable (apb_if.penable),
      .apb_pwrite  (apb_if.pwrite),
      .apb_pwdata  (apb_if.pwdata),
      .apb_pstrb   (apb_if.pstrb),
      .apb_pprot   (apb_if.pprot),
      .apb_prdata  (apb_if.prdata),
      .apb_pready  (apb_if.pready),
      .apb_pslverr (apb_if.pslverr),
      .s_llr_tvalid(llr_if.tvalid),
      .s_llr_tdata (llr_if.tdata),
      .s_llr_tlast (llr_if.tlast),
      .s_llr_tready(llr_if.tready),
      .m_res_tvalid(res_if.tvalid),
      .m_res_tdata (res_if.tdata),
      .m_res_tlast (res_if.tlast),
      .m_res_tready(res_if.tready),
      .m_sb_awid   (sb_if.awid),
      .m_sb_awaddr (sb_if.awaddr),
      .m_sb_awlen  (sb_if.awlen),
      .m_sb_awsize (sb_if.awsize),
      .m_sb_awburst(sb_if.awburst),
      .m_sb_awcache(sb_if.awcache),
      .m_sb_awprot (sb_if.awprot),
      .m_sb_awvalid(sb_if.awvalid),
      .m_sb_awready(sb_if.awready),
      .m_sb_wdata  (sb_if.wdata),
      .m_sb_wstrb  (sb_if.wstrb),
      .m_sb_wlast  (sb_if.wlast),
      .m_sb_wvalid (sb_if.wvalid),
      .m_sb_wready (sb_if.wready),
      .m_sb_bid    (sb_if.bid),
      .m_sb_bresp  (sb_if.bresp),
      .m_sb_bvalid (sb_if.bvalid),
      .m_sb_bready (sb_if.bready),
      .m_sb_arid   (sb_if.arid),
      .m_sb_araddr (sb_if.araddr),
      .m_sb_arlen  (sb_if.arlen),
      .m_sb_arsize (sb_if.arsize),
      .m_sb_arburst(sb_if.arburst),
      .m_sb_arcache(sb_if.arcache),
      .m_sb_arprot (sb_if.arprot),
      .m_sb_arvalid(sb_if.arvalid),
      .m_sb_arready(sb_if.arready),
      .m_sb_rid    (sb_if.rid),
      .m_sb_rdata  (sb_if.rdata),
      .m_sb_rresp  (sb_if.rresp),
      .m_sb_rlast  (sb_if.rlast),
      .m_sb_rvalid (sb_if.rvalid),
      .m_sb_rready (sb_if.rready)
  );

  // Models leave reset one cycle ahead of the block, so that they can drive
  // every port in the block's first cycle out of reset, and enter it one
  // cycle ahead, so that nothing is offered while the block is in reset.
  sx_mac_model u_mac (
      .clk  (clk),
      .rst_n(rst_n_next),
      .irq  (irq),
      .apb  (apb_if),
      .llr  (llr_if),
      .res  (res_if)
  );

  sx_axi_mem_bfm u_mem (
      .clk  (clk),
      .rst_n(rst_n_next),
      .axi  (sb_if)
  );

  // Run options
  string case_dir;
  string case_label;
  int seed;
  int backpressure;
  int latency;
  bit measure;
  bit intake;
  bit reset_test;
  longint unsigned timeout;
  longint unsigned rng;
  bit ended;
  bit write_faults;
  bit queued_any;

  // Clock, reset and cycle count
  initial begin
    clk = 0;
    rst_n = 0;
    rst_n_next = 0;
    ended = 0;
    cycle = 0;
  end

  always #2 clk = ~clk;

  always @(posedge clk) begin
    rst_n <= rst_n_next;
    cycle <= cycle + 1;
  end

  // Nothing taken or issued before a job is queued
  always @(posedge clk) begin
    if (!rst_n) begin
      queued_any <= 0;
    end else begin
      if (u_mac.pushes > 0) queued_any <= 1;
      if (!queued_any && llr_if.tvalid && llr_if.tready)
        note_error("s_llr accepted a beat before any job was queued");
      if (!queued_any && (sb_if.awvalid || sb_if.arvalid || sb_if.wvalid))
        note_error("m_sb request before any job was queued");
    end
  end

  // Stop on the first error or at the watchdog limit
  always @(posedge clk) begin
    if (!ended && error_count > 0) begin
      if (measure || intake) report_once();
      finish_fail(first_error);
    end
    if (!ended && cycle >= timeout)
      finish_fail($sformatf(
                  "watchdog: no completion after %0d cycles (%0d of %0d jobs released)",
                  cycle,
                  u_mac.released,
                  u_mac.desc0.size()
                  ));
  end

  function automatic void print_statistics();
    $display(
        "memory: %0d writes (%0d SLVERR), %0d reads (%0d SLVERR), %0d reordered, %0d interleaved, %0d reads outstanding at most, %0d unwritten beats read",
        u_mem.writes_done, u_mem.write_errors, u_mem.reads_done, u_mem.read_errors,
        u_mem.reordered, u_mem.interleaved, u_mem.reads_outstanding_max, u_mem.unwritten_beats);
    $display(
        "streams: %0d LLR beats sent, %0d result beats received, %0d write and %0d read bursts accepted",
        u_mac.u_llr.beats_sent, u_mac.u_res.beats_received, u_mem.aw_accepted, u_mem.ar_accepted);
    $display(
        "mac: %0d pushes, %0d released, %0d commits, %0d aborts, %0d cancelled, %0d APB transfers",
        u_mac.pushes, u_mac.released, u_mac.commits, u_mac.aborts, u_mac.cancels,
        u_mac.u_apb.transfers);
    $display(
        "mac: %0d pushes refused (%0d while a cancelled packet streamed), %0d refusals, longest wait %0d cycles, %0d handles taken while the last packet was drained",
        u_mac.refused_pushes, u_mac.refused_streaming, u_mac.refusals, u_mac.retry_longest,
        u_mac.early_reuses);
  endfunction

  function automatic void finish_fail(string message);
    ended = 1;
    print_statistics();
    $display("FAIL %s %s", case_label, message);
    $finish;
  endfunction

  // Idle check at the end of a run: no port offers a transfer, no decode
  // cycle is counted and no interrupt status is set
  localparam int IDLE_CYCLES = 1000;

  bit idle_watch;
  bit idle_broken;

  initial begin
    idle_watch  = 0;
    idle_broken = 0;
  end

  always @(posedge clk) begin
    if (idle_watch && rst_n && !idle_broken
        && (sb_if.awvalid || sb_if.wvalid || sb_if.arvalid || res_if.tvalid
            || (llr_if.tvalid && llr_if.tready))) begin
      idle_broken = 1;
      note_error($sformatf(
                 "port traffic after the last job (awvalid %0d wvalid %0d arvalid %0d m_res_tvalid %0d)",
                 sb_if.awvalid,
                 sb_if.wvalid,
                 sb_if.arvalid,
                 res_if.tvalid
                 ));
    end
  end

  task automatic check_idle();
    logic [31:0] decode_first;
    logic [31:0] decode_last;
    logic [31:0] irq_status;
    if (u_mem.outstanding() != 0)
      note_error($sformatf("%0d soft-buffer transfers outstanding at the end", u_mem.outstanding()
                 ));
    u_mac.u_apb.read_ok(REG_DECODE_CYCLES, decode_first);
    idle_watch = 1;
    repeat (IDLE_CYCLES) @(posedge clk);
    idle_watch = 0;
    u_mac.u_apb.read_ok(REG_DECODE_CYCLES, decode_last);
    if (decode_last != decode_first)
      note_error($sformatf(
                 "DECODE_CYCLES moved from %0d to %0d in %0d idle cycles",
                 decode_first,
                 decode_last,
                 IDLE_CYCLES
                 ));
    u_mac.u_apb.read_ok(REG_IRQ_STATUS, irq_status);
    if (irq_status != '0)
      note_error($sformatf("IRQ_STATUS 0x%h set in %0d idle cycles", irq_status, IDLE_CYCLES));
    $display("[%0d] block idle for %0d cycles after the last job", cycle, IDLE_CYCLES);
  endtask

  // Reset control

  task automatic enter_reset(int cycles);
    @(posedge clk);
    rst_n_next <= 0;
    repeat (cycles) @(posedge clk);
    u_mac.clear();
  endtask

  // Leave reset with an APB read and a stream beat in the block's first cycle
  task automatic leave_reset();
    logic [31:0] id;
    bit error;
    u_mac.prestage_first();
    fork
      begin
        @(posedge clk);
        rst_n_next <= 1;
      end
      u_mac.u_apb.read(REG_ID, id, error);
    join
    if (error || id != ID_VALUE)
      note_error($sformatf("first-cycle read of ID: 0x%h, PSLVERR %0d", id, error));
    $display("[%0d] out of reset, first-cycle ID read 0x%h", cycle, id);
  endtask

  // Register and queue limits, then a reset
  task automatic check_registers();
    logic [31:0] value;
    bit error;
    int job;
    u_mac.u_apb.write(REG_ID, 32'h0, error);
    if (!error) note_error("write to ID completed without PSLVERR");
    u_mac.u_apb.read(12'h100, value, error);
    if (!error) note_error("read of unmapped offset 0x100 completed without PSLVERR");
    u_mac.u_apb.read(REG_JOB_PUSH, value, error);
    if (error || value != 0)
      note_error($sformatf("read of JOB_PUSH: 0x%h, PSLVERR %0d", value, error));

    // Fill every handle with a decodable job and the block disabled, so that
    // no job may start and none is rejected
    job = u_mac.first_decodable();
    if (job < 0) begin
      note_error("reset test: the case has no job that decodes");
      return;
    end
    for (int i = 0; i <= JOBS; i++) begin
      u_mac.u_apb.write(REG_JOB_DESC0, u_mac.desc0[job], error);
      u_mac.u_apb.write(REG_JOB_DESC0 + 12'h4, u_mac.desc1[job], error);
      u_mac.u_apb.write(REG_JOB_DESC0 + 12'h8, u_mac.desc2[job], error);
      u_mac.u_apb.write(REG_JOB_DESC0 + 12'hC, u_mac.desc3[job], error);
      u_mac.u_apb.write(REG_JOB_PUSH, 32'h1, error);
      queued_any = 1;
      if (error != (i == JOBS))
        note_error($sformatf(
                   "push %0d of %0d with the block disabled: PSLVERR %0d", i + 1, JOBS + 1, error));
      if (i == JOBS - 1) begin
        u_mac.u_apb.read(REG_STATUS, value, error);
        if (value[5:0] != 6'(JOBS) || !value[STATUS_QUEUE_FULL])
          note_error($sformatf("STATUS 0x%h with %0d jobs queued", value, JOBS));
      end
    end
    u_mac.u_apb.read(REG_JOB_HANDLE, value, error);
    if (value[8:0] != {1'b1, 8'(JOBS - 1)})
      note_error($sformatf("JOB_HANDLE 0x%h after a refused push", value));

    // Check that no job starts while ENABLE is clear
    repeat (200) @(posedge clk);
    if (u_mem.aw_accepted + u_mem.ar_accepted + u_mac.u_res.beats_received != 0)
      note_error("soft-buffer or result traffic with CTRL.ENABLE clear");
    $display("[%0d] register checks done, queue full at %0d jobs", cycle, JOBS);
  endtask

  // Stop the run once a job streams and memory traffic is outstanding
  task automatic stop_mid_traffic();
    int delay;
    while (u_mac.u_llr.beats_sent == 0 && !u_mac.finished) @(posedge clk);
    for (int i = 0; i < 500 && u_mem.outstanding() == 0 && !u_mac.finished; i++) @(posedge clk);
    delay = int'(rng_draw(rng, 16));
    repeat (delay) @(posedge clk);
    u_mac.stop_request = 1;
  endtask

  // Measurements against the targets

  // Record the cycles in which the LLR source offers nothing
  longint unsigned source_idle[$];
  always @(posedge clk) begin
    if (rst_n && intake && u_mac.packets_seen > 0 && !llr_if.tvalid)
      source_idle.push_back(u_mac.now);
  end

  function automatic void report_intake();
    longint unsigned llrs;
    longint unsigned first;
    longint unsigned last;
    int timed;
    int idle;
    real rate;
    llrs  = 0;
    first = 0;
    last  = 0;
    timed = 0;
    for (int job = 0; job < u_mac.desc0.size(); job++) begin
      int inst;
      longint unsigned count;
      longint unsigned cycles;
      inst = u_mac.job_inst[job];
      if (inst < 0 || u_mac.inst_llr_start[inst] == 0) continue;
      count  = longint'(u_mac.desc1[job][23:0]);
      cycles = u_mac.inst_llr_end[inst] - u_mac.inst_llr_start[inst] + 1;
      $display("MEASURE intake job %0d: %0d LLRs in %0d cycles, %.2f LLRs per clock", job, count,
               cycles, real'(count) / real'(cycles));
      if (!u_mac.intake_jobs.exists(job)) continue;
      if (timed == 0 || u_mac.inst_llr_start[inst] < first) first = u_mac.inst_llr_start[inst];
      if (u_mac.inst_llr_end[inst] > last) last = u_mac.inst_llr_end[inst];
      llrs += count;
      timed++;
    end
    if (!intake) return;
    if (timed == 0) begin
      $display("TARGET intake %s MISSED not measured: no intake job of the case was timed",
               case_label);
      return;
    end
    idle = 0;
    foreach (source_idle[i]) if (source_idle[i] >= first && source_idle[i] <= last) idle++;
    rate = real'(llrs) / real'(last - first + 1);
    $display("MEASURE intake %s: %0d LLRs of %0d jobs in %0d cycles, %.2f LLRs per clock",
             case_label, llrs, timed, last - first + 1, rate);
    if (idle > 0) begin
      $display("TARGET intake %s MISSED not measured as stated: the source idled %0d cycles",
               case_label, idle);
      return;
    end
    $display("TARGET intake %s %s %.2f LLRs per clock over %0d LLRs, target 64", case_label,
             rate >= 64.0 ? "MET" : "MISSED", rate, llrs);
  endfunction

  // Report the measurements once, also when a measurement run fails early
  bit reported;

  initial reported = 0;

  task automatic report_once();
    if (reported) return;
    reported   = 1;
    iter_flush = 1;
    repeat (2) @(posedge clk);
    iter_flush = 0;
    report_intake();
    report_iterations();
    report_pairs();
  endtask

  // DECODE_CYCLES of a job run alone, or -1 when it was not timed
  function automatic longint job_decode_cycles(int job);
    for (int inst = u_mac.inst_job.size() - 1; inst >= 0; inst--) begin
      if (u_mac.inst_job[inst] != job) continue;
      if (u_mac.inst_decode_end[inst] == 0) return -1;
      return longint'(32'(u_mac.inst_decode_end[inst] - u_mac.inst_decode_start[inst]));
    end
    return -1;
  endfunction

  // Iteration time from two jobs that differ only in their iteration limit:
  // the difference of their DECODE_CYCLES over the difference of iterations
  function automatic void report_pairs();
    int first [string];
    int second[string];
    foreach (u_mac.pairs[job]) begin
      if (!first.exists(u_mac.pairs[job])) first[u_mac.pairs[job]] = job;
      else second[u_mac.pairs[job]] = job;
    end
    foreach (first[name]) begin
      int low;
      int high;
      int steps;
      longint cycles_low;
      longint cycles_high;
      real per_iteration;
      real target;
      low = first[name];
      if (!second.exists(name)) begin
        $display("TARGET iteration %s MISSED not measured: the case names one job of the pair",
                 name);
        continue;
      end
      high = second[name];
      if (!measure) begin
        $display("TARGET iteration %s MISSED not measured: the jobs did not run one at a time",
                 name);
        continue;
      end
      cycles_low = job_decode_cycles(low);
      cycles_high = job_decode_cycles(high);
      steps = u_mac.iterations.exists(high) && u_mac.iterations.exists(low) ?
          u_mac.iterations[high] - u_mac.iterations[low] : 0;
      if (cycles_low < 0 || cycles_high < 0 || steps <= 0 || !u_mac.circulants.exists(
              high
          ) || u_mac.circulants[high] != u_mac.circulants[low]) begin
        $display(
            "TARGET iteration %s MISSED not measured: jobs %0d and %0d give %0d and %0d cycles, %0d iterations apart, or differ in circulants",
            name, low, high, cycles_low, cycles_high, steps);
        continue;
      end
      per_iteration = real'(cycles_high - cycles_low) / real'(steps);
      target = 1.1 * real'(u_mac.circulants[high]) + 16.0;
      $display(
          "MEASURE iteration pair %s: jobs %0d and %0d took %0d and %0d DECODE_CYCLES for %0d and %0d iterations",
          name, low, high, cycles_low, cycles_high, u_mac.iterations[low], u_mac.iterations[high]);
      $display(
          "TARGET iteration %s %s %.1f cycles per iteration from DECODE_CYCLES, %0d circulants, target %.1f",
          name, per_iteration <= target ? "MET" : "MISSED", per_iteration, u_mac.circulants[high],
          target);
    end
  endfunction

  // Per-iteration figures of every code block the monitor closed
  function automatic void report_iterations();
    int point_worst[string];
    real point_sum[string];
    int point_count[string];
    real point_target[string];
    bit point_missed[string];
    int last_inst;
`ifdef SX_ITER_PROBE
    last_inst = -1;
    foreach (iter_cb_handle[k]) begin
      int inst;
      int job;
      int worst;
      real sum;
      real target;
      longint key;
      inst = -1;

      // Match the code block to its job: first blocks open the next push with the handle
      if (iter_cb_r[k] == 0) begin
        for (int i = last_inst + 1; i < u_mac.inst_job.size() && inst < 0; i++) begin
          if (u_mac.inst_handle[i] == iter_cb_handle[k]) inst = i;
        end
      end else if (last_inst >= 0 && u_mac.inst_handle[last_inst] == iter_cb_handle[k]) begin
        inst = last_inst;
      end
      if (inst < 0) begin
        $display("MEASURE iteration: code block %0d of handle %0d matches no pushed job",
                 iter_cb_r[k], iter_cb_handle[k]);
        continue;
      end
      last_inst = inst;
      job = u_mac.inst_job[inst];
      key = longint'(job) * 1024 + iter_cb_r[k];
      worst = 0;
      sum = 0.0;
      for (int i = 0; i < iter_cb_count[k]; i++) begin
        int cycles;
        cycles = iter_cycles[iter_cb_first[k]+i];
        if (cycles > worst) worst = cycles;
        sum += real'(cycles);
      end
      $display(
          "MEASURE overhead job %0d cb %0d: start-up %0d cycles, read-only pass %0d cycles, readout %0d cycles, %0d iteration starts abandoned",
          job, iter_cb_r[k], iter_cb_startup[k], iter_cb_read_only[k], iter_cb_readout[k],
          iter_cb_abandoned[k]);
      if (!u_mac.cb_circulants.exists(key) || iter_cb_count[k] == 0) begin
        $display("MEASURE iteration job %0d cb %0d: %0d iterations, no circulant count", job,
                 iter_cb_r[k], iter_cb_count[k]);
        continue;
      end
      target = 1.1 * real'(u_mac.cb_circulants[key]) + 16.0;
      $display(
          "MEASURE iteration job %0d cb %0d: %0d iterations, worst %0d, mean %.1f cycles, %0d circulants, target %.1f",
          job, iter_cb_r[k], iter_cb_count[k], worst, sum / real'(iter_cb_count[k]),
          u_mac.cb_circulants[key], target);
      if (!u_mac.points.exists(job)) continue;
      if (!point_count.exists(u_mac.points[job])) begin
        point_worst[u_mac.points[job]] = 0;
        point_sum[u_mac.points[job]] = 0.0;
        point_count[u_mac.points[job]] = 0;
        point_target[u_mac.points[job]] = target;
        point_missed[u_mac.points[job]] = 0;
      end
      if (worst > point_worst[u_mac.points[job]]) point_worst[u_mac.points[job]] = worst;
      point_sum[u_mac.points[job]] += sum;
      point_count[u_mac.points[job]] += iter_cb_count[k];
      if (real'(worst) > target) point_missed[u_mac.points[job]] = 1;
      if (target < point_target[u_mac.points[job]]) point_target[u_mac.points[job]] = target;
    end
    if (!measure) return;
    foreach (u_mac.points[job]) begin
      string name;
      name = u_mac.points[job];
      if (!point_count.exists(name)) begin
        $display("TARGET iteration %s MISSED not measured: no iteration of job %0d was seen", name,
                 job);
        continue;
      end
      $display(
          "TARGET iteration %s %s worst %0d mean %.1f cycles per iteration over %0d iterations, target %.1f",
          name, point_missed[name] ? "MISSED" : "MET", point_worst[name],
          point_sum[name] / real'(point_count[name]), point_count[name], point_target[name]);
    end
`else
    if (!measure) return;
    foreach (u_mac.points[job]) begin
      $display(
          "TARGET iteration %s MISSED not measured: the iteration probe of sx_layer_seq is absent from this build",
          u_mac.points[job]);
    end
`endif
  endfunction

  // Testbench faults for the negative runs (+break=NAME). Each breaks one
  // protocol rule at a port, or hangs the memory, so that its check must fire.
  string break_name;
  bit broken;
  logic apb_psel_last;

  always @(posedge clk) apb_psel_last <= apb_if.psel;

  initial begin
    if (!$value$plusargs("break=%s", break_name)) break_name = "";
    broken = 0;
  end

  always @(posedge clk) begin
    if (rst_n && !broken && queued_any) begin
      case (break_name)
        "llr_drop":
        if (llr_if.tvalid && !llr_if.tready) begin
          broken = 1;
          force llr_if.tvalid = 1'b0;
          @(posedge clk);
          release llr_if.tvalid;
        end
        "res_drop":
        if (u_dut.m_res_tvalid && !u_dut.m_res_tready) begin
          broken = 1;
          force u_dut.m_res_tvalid = 1'b0;
          @(posedge clk);
          release u_dut.m_res_tvalid;
        end
        "aw_drop":
        if (u_dut.m_sb_awvalid && !u_dut.m_sb_awready) begin
          broken = 1;
          force u_dut.m_sb_awvalid = 1'b0;
          @(posedge clk);
          release u_dut.m_sb_awvalid;
        end
        "apb_enable":
        if (!apb_if.psel && !apb_psel_last) begin
          broken = 1;
          force apb_if.penable = 1'b1;
          @(posedge clk);
          release apb_if.penable;
        end
        "b_never": begin
          broken = 1;
          force sb_if.bvalid = 1'b0;
        end
        default: ;
      endcase
    end
  end

  // Main sequence
  initial begin
    clear_errors();
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "";
    case_label = case_dir;
    void'($value$plusargs("label=%s", case_label));
    seed = plusarg_int("seed", 1);
    backpressure = plusarg_int("backpressure", 0);
    latency = plusarg_int("latency", 200);
    measure = plusarg_int("measure", 0) != 0;
    intake = plusarg_int("intake", 0) != 0;
    reset_test = plusarg_int("reset_test", 0) != 0;
    timeout = longint'(plusarg_int("timeout", 2000000));
    rng = rng_seed(seed, 99);
    $display(
        "sx_tb_top: case %s, seed %0d, backpressure %0d%%, read latency %0d, measure %0d, intake %0d, reset test %0d",
        case_dir, seed, backpressure, latency, measure, intake, reset_test);
    if (case_dir == "") begin
      $display("FAIL unnamed no +case=DIR given");
      $finish;
    end

    // Load the case and its faults
    u_mac.load_case(case_dir);
    write_faults = 0;
    foreach (u_mac.fault_kind[i]) begin
      if (u_mac.fault_kind[i] == "read") u_mem.add_read_fault(u_mac.fault_addr[i]);
      else begin
        u_mem.add_write_fault(u_mac.fault_addr[i]);
        write_faults = 1;
      end
    end

    // Measurement runs stall only the write channel
    if (measure) begin
      u_mac.serial = 1;
      u_mac.u_llr.set_gap(0);
      u_mac.u_res.set_stall(0);
      u_mem.configure(latency, 0, plusarg_int("write_latency", 16), 0, 0);
      u_mem.set_stalls(backpressure, backpressure, 0, 0, 0);
    end

    // Intake runs stream back to back and stall the write data channel alone
    if (intake) begin
      u_mac.u_llr.set_gap(0);
      u_mac.u_res.set_stall(0);
      u_mem.configure(latency, 0, plusarg_int("write_latency", 16), 0, 0);
      u_mem.set_stalls(0, backpressure, 0, 0, 0);
    end

    // Passes of the reset test: register limits, a run cut by reset, a full run
    enter_reset(RESET_CYCLES);
    for (int pass = reset_test ? 0 : 2; pass < 3; pass++) begin
      leave_reset();
      if (pass == 0) begin
        check_registers();
      end else begin
        $display("[%0d] running %0d jobs", cycle, u_mac.desc0.size());
        fork
          u_mac.run();
          if (pass == 1) stop_mid_traffic();
        join
      end
      if (pass == 1) begin
        if (u_mac.finished) note_error("reset test: the case ended before the reset point");
        $display(
            "[%0d] reset in mid-traffic: %0d LLR beats taken, %0d memory transfers outstanding, %0d result beats received",
            cycle, u_mac.u_llr.beats_sent, u_mem.outstanding(), u_mac.u_res.beats_received);
      end
      if (pass < 2) begin
        enter_reset(RESET_MIN + int'(rng_draw(rng, 5)));
        u_mem.clear_statistics();
      end
    end
    $display("[%0d] all %0d jobs released", cycle, u_mac.released);
    u_mac.memory_errors = u_mem.read_errors + u_mem.write_errors > 0;

    // Report the measurements first, so that a failing closing check keeps them
    report_once();
    u_mac.closing_checks();
    check_idle();
    if (u_mem.unwritten_beats > 0 && !write_faults)
      note_error($sformatf(
                 "%0d soft-buffer beats read that were never written", u_mem.unwritten_beats));
    // Fail a negative run whose fault never found its moment
    if (break_name != "" && !broken)
      note_error($sformatf("testbench fault %s was never applied", break_name));
    repeat (4) @(posedge clk);
    if (error_count > 0) finish_fail(first_error);
    ended = 1;
    print_statistics();
    $display("PASS %s", case_label);
    $finish;
  end

  sx_fault_inject u_fault_inject ();
endmodule
