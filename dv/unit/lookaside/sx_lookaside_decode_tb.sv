// Lookaside top decoding through the rings

module sx_lookaside_decode_tb;
  import sx_tb_pkg::*;
  import sx_regs_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int ENTRY_BYTES = 32;
  localparam int DESC_BYTES = 64;
  localparam int POLL_CYCLES = 32;
  localparam logic [39:0] RING_BASE = 40'h00_0010_0000;
  localparam logic [39:0] CPL_BASE = 40'h00_0011_0000;
  localparam logic [39:0] LLR_BASE = 40'h00_1000_0000;
  localparam logic [39:0] RES_BASE = 40'h00_2000_0000;
  localparam logic [255:0] GUARD = {8{32'hDEAD_BEEF}};
  localparam int KIND_SHIFT = 248;
  localparam int TAG_SHIFT = 232;

  typedef logic [511:0] beat_t;
  typedef logic [255:0] half_t;

  logic clk;
  logic rst_n;
  logic rst_n_next;
  logic irq;

  sx_apb_if apb_if ();
  sx_axi_if sb_if ();
  sx_axi_if host_if ();

  // Case loader; its ports drive nothing that reaches the block
  sx_apb_if loader_apb ();
  sx_axis_if #(.DATA_W(LLR_BUS_W)) loader_llr ();
  sx_axis_if #(.DATA_W(RES_W)) loader_res ();

  sx_ldpc_lookaside u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .irq           (irq),
      .apb_paddr     (apb_if.paddr),
      .apb_psel      (apb_if.psel),
      .apb_penable   (apb_if.penable),
      .apb_pwrite    (apb_if.pwrite),
      .apb_pwdata    (apb_if.pwdata),
      .apb_pstrb     (apb_if.pstrb),
      .apb_pprot     (apb_if.pprot),
      .apb_prdata    (apb_if.prdata),
      .apb_pready    (apb_if.pready),
      .apb_pslverr   (apb_if.pslverr),
      .m_sb_awid     (sb_if.awid),
      .m_sb_awaddr   (sb_if.awaddr),
      .m_sb_awlen    (sb_if.awlen),
      .m_sb_awsize   (sb_if.awsize),
      .m_sb_awburst  (sb_if.awburst),
      .m_sb_awcache  (sb_if.awcache),
      .m_sb_awprot   (sb_if.awprot),
      .m_sb_awvalid  (sb_if.awvalid),
      .m_sb_awready  (sb_if.awready),
      .m_sb_wdata    (sb_if.wdata),
      .m_sb_wstrb    (sb_if.wstrb),
      .m_sb_wlast    (sb_if.wlast),
      .m_sb_wvalid   (sb_if.wvalid),
      .m_sb_wready   (sb_if.wready),
      .m_sb_bid      (sb_if.bid),
      .m_sb_bresp    (sb_if.bresp),
      .m_sb_bvalid   (sb_if.bvalid),
      .m_sb_bready   (sb_if.bready),
      .m_sb_arid     (sb_if.arid),
      .m_sb_araddr   (sb_if.araddr),
      .m_sb_arlen    (sb_if.arlen),
      .m_sb_arsize   (sb_if.arsize),
      .m_sb_arburst  (sb_if.arburst),
      .m_sb_arcache  (sb_if.arcache),
      .m_sb_arprot   (sb_if.arprot),
      .m_sb_arvalid  (sb_if.arvalid),
      .m_sb_arready  (sb_if.arready),
      .m_sb_rid      (sb_if.rid),
      .m_sb_rdata    (sb_if.rdata),
      .m_sb_rresp    (sb_if.rresp),
      .m_sb_rlast    (sb_if.rlast),
      .m_sb_rvalid   (sb_if.rvalid),
      .m_sb_rready   (sb_if.rready),
      .m_host_awid   (host_if.awid),
      .m_host_awaddr (host_if.awaddr),
      .m_host_awlen  (host_if.awlen),
      .m_host_awsize (host_if.awsize),
      .m_host_awburst(host_if.awburst),
      .m_host_awcache(host_if.awcache),
      .m_host_awprot (host_if.awprot),
      .m_host_awvalid(host_if.awvalid),
      .m_host_awready(host_if.awready),
      .m_host_wdata  (host_if.wdata),
      .m_host_wstrb  (host_if.wstrb),
      .m_host_wlast  (host_if.wlast),
      .m_host_wvalid (host_if.wvalid),
      .m_host_wready (host_if.wready),
      .m_host_bid    (host_if.bid),
      .m_host_bresp  (host_if.bresp),
      .m_host_bvalid (host_if.bvalid),
      .m_host_bready (host_if.bready),
      .m_host_arid   (host_if.arid),
      .m_host_araddr (host_if.araddr),
      .m_host_arlen  (host_if.arlen),
      .m_host_arsize (host_if.arsize),
      .m_host_arburst(host_if.arburst),
      .m_host_arcache(host_if.arcache),
      .m_host_arprot (host_if.arprot),
      .m_host_arvalid(host_if.arvalid),
      .m_host_arready(host_if.arready),
      .m_host_rid    (host_if.rid),
      .m_host_rdata  (host_if.rdata),
      .m_host_rresp  (host_if.rresp),
      .m_host_rlast  (host_if.rlast),
      .m_host_rvalid (host_if.rvalid),
      .m_host_rready (host_if.rready)
  );

  sx_apb_bfm u_apb (
      .clk  (clk),
      .rst_n(rst_n_next),
      .apb  (apb_if)
  );

  sx_axi_mem_bfm u_sb_mem (
      .clk  (clk),
      .rst_n(rst_n_next),
      .axi  (sb_if)
  );

  sx_la_host_mem u_host_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (host_if)
  );

  sx_mac_model u_case (
      .clk  (clk),
      .rst_n(1'b0),
      .irq  (1'b0),
      .apb  (loader_apb),
      .llr  (loader_llr),
      .res  (loader_res)
  );

  // Run options
  string case_dir;
  string case_label;
  int seed;
  int backpressure;
  int host_latency;
  int host_stall;
  int ring_log2;
  int cpl_log2;
  int llr_fault_job;
  int res_fault_job;
  logic [39:0] res_fault_addr;
  bit intake;
  longint unsigned timeout;
  longint unsigned rng;
  bit ended;

  // Host layout and progress
  logic [39:0] llr_addr[$];
  logic [39:0] res_addr[$];
  int res_size[$];
  int next_job;
  int completed;
  int commits;
  int decoded;
  bit committed[int];
  int pending_epoch[$];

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

  function automatic int unsigned draw(int unsigned span);
    rng = rng_step(rng);
    return span == 0 ? 0 : rng[63:32] % span;
  endfunction

  function automatic void finish_fail(string message);
    ended = 1;
    print_statistics();
    $display("FAIL %s %s", case_label, message);
    $finish;
  endfunction

  function automatic void print_statistics();
    $display(
        "soft buffer: %0d writes (%0d SLVERR), %0d reads (%0d SLVERR), %0d reordered, %0d reads outstanding at most, %0d unwritten beats read",
        u_sb_mem.writes_done, u_sb_mem.write_errors, u_sb_mem.reads_done, u_sb_mem.read_errors,
        u_sb_mem.reordered, u_sb_mem.reads_outstanding_max, u_sb_mem.unwritten_beats);
    $display("host: %0d reads outstanding at most, %0d protocol errors; %0d of %0d jobs completed, %0d commits",
             u_host_mem.reads_open_max, u_host_mem.errors, completed, u_case.desc0.size(), commits);
  endfunction

  // Stop on the first error or at the watchdog limit
  always @(posedge clk) begin
    if (!ended && error_count > 0) begin
      if (intake) report_intake();
      finish_fail(first_error);
    end
    if (!ended && cycle >= timeout)
      finish_fail($sformatf("watchdog: %0d of %0d jobs completed after %0d cycles", completed,
                            u_case.desc0.size(), cycle));
  end

  // Register access
  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    bit error;
    u_apb.write(addr, data, error);
    if (error) note_error($sformatf("write of 0x%h to 0x%h completed with PSLVERR", data, addr));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    bit error;
    u_apb.read(addr, data, error);
    if (error) note_error($sformatf("read of 0x%h completed with PSLVERR", addr));
  endtask

  // Host memory holds 64-byte beats; entries and result beats are 32 bytes
  function automatic half_t peek_half(logic [39:0] address);
    beat_t beat;
    beat = u_host_mem.peek({address[39:6], 6'b0});
    return address[5] ? beat[511:256] : beat[255:0];
  endfunction

  function automatic void poke_half(logic [39:0] address, half_t value);
    beat_t beat;
    beat = u_host_mem.peek({address[39:6], 6'b0});
    if (address[5]) beat[511:256] = value;
    else beat[255:0] = value;
    u_host_mem.poke({address[39:6], 6'b0}, beat);
  endfunction

  // Place every packet and result buffer in host memory
  function automatic void place_jobs();
    logic [39:0] llr_cursor;
    logic [39:0] res_cursor;
    llr_cursor = LLR_BASE;
    res_cursor = RES_BASE;
    for (int job = 0; job < u_case.desc0.size(); job++) begin
      int g;
      int beats;
      int skew;
      g = int'(u_case.desc1[job][23:0]);
      beats = g == 0 ? 1 : (g + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
      if (beats != u_case.llr_beats[job])
        note_error($sformatf(
                   "job %0d: the case packet has %0d beats, a descriptor with G %0d reads %0d",
                   job, u_case.llr_beats[job], g, beats));

      // Start packets at varied beats, so bursts split at 4 KiB pages
      skew = int'(draw(16));
      llr_cursor += 40'(skew * 64);
      llr_addr.push_back(llr_cursor);
      for (int b = 0; b < beats; b++)
        u_host_mem.poke(llr_cursor + 40'(b * 64), u_case.llr_data[u_case.llr_first[job]+b]);
      llr_cursor += 40'(beats * 64);

      // Result buffers at 32-byte offsets, a guard beat after each
      res_cursor += draw(2) == 1 ? 40'(ENTRY_BYTES) : 40'd0;
      res_addr.push_back(res_cursor);
      res_size.push_back(u_case.exp_beats[job] * ENTRY_BYTES + int'(draw(3)) * ENTRY_BYTES);
      for (int b = 0; b < u_case.exp_beats[job]; b++) poke_half(res_cursor + 40'(b * ENTRY_BYTES), '0);
      poke_half(res_cursor + 40'(res_size[job]), GUARD);
      res_cursor += 40'(res_size[job] + 2 * ENTRY_BYTES);
    end
  endfunction

  function automatic beat_t descriptor(int job);
    beat_t beat;
    beat = '0;
    beat[31:0] = u_case.desc0[job];
    beat[63:32] = u_case.desc1[job];
    beat[95:64] = u_case.desc2[job];
    beat[127:96] = u_case.desc3[job];
    beat[128+:64] = 64'(llr_addr[job]);
    beat[192+:64] = 64'(res_addr[job]);
    beat[256+:32] = 32'(res_size[job]);
    return beat;
  endfunction

  // Keep the descriptor ring filled as the block takes jobs
  task automatic produce();
    int ring_entries;
    int index_mask;
    int head;
    int job;
    logic [31:0] tail;
    ring_entries = 1 << ring_log2;
    index_mask = (2 << ring_log2) - 1;
    head = 0;
    job = 0;
    while (job < u_case.desc0.size() && !ended) begin
      int added;
      reg_read(ADDR_RING_TAIL, tail);
      added = 0;
      while (job < u_case.desc0.size() && ((head - int'(tail)) & index_mask) < ring_entries) begin
        u_host_mem.poke(RING_BASE + 40'((head & (ring_entries - 1)) * DESC_BYTES), descriptor(job));
        head = (head + 1) & index_mask;
        job++;
        added++;
      end
      if (added > 0) reg_write(ADDR_RING_HEAD, 32'(head));
      else repeat (POLL_CYCLES) @(posedge clk);
    end
    $display("[%0d] all %0d descriptors placed", cycle, job);
  endtask

  // Check one result packet against the model
  function automatic void check_result(int job, half_t entry);
    half_t trailer;
    int beats;
    beats = u_case.exp_beats[job];
    if (entry[TAG_SHIFT+:16] != u_case.desc3[job][31:16])
      note_error($sformatf("job %0d: completion entry tag 0x%h, descriptor tag 0x%h", job,
                           entry[TAG_SHIFT+:16], u_case.desc3[job][31:16]));
    for (int b = 0; b < beats; b++) begin
      half_t expected;
      half_t got;
      half_t mask;
      expected = u_case.exp_data[u_case.exp_first[job]+b];
      got = peek_half(res_addr[job] + 40'(b * ENTRY_BYTES));

      // A refused write leaves the buffer as it was
      if (job == res_fault_job && ((res_addr[job] + 40'(b * ENTRY_BYTES)) >> 6) == (res_fault_addr >> 6))
        continue;
      mask = '1;
      if (b == 0) begin
        mask[12:8]  = '0;
        mask[23:16] = '0;
      end
      if (b == beats - 1) mask[231:224] = '0;

      // A failed LLR burst marks a decoded job short and can change its
      // iteration count, so only the bits and CRC results are compared
      if (job == llr_fault_job && b == beats - 1) begin
        if (expected[1:0] == 2'(OUTCOME_DECODED)) expected[8] = 1'b1;
        mask[53:48] = '0;
      end
      if ((expected & mask) != (got & mask)) begin
        note_error($sformatf("job %0d beat %0d expected %h got %h", job, b, expected & mask,
                             got & mask));
        return;
      end
    end
    if (peek_half(res_addr[job] + 40'(res_size[job])) != GUARD)
      note_error($sformatf("job %0d: the result write passed the buffer end", job));

    // The entry is the trailer with its kind, tag and flags
    trailer = peek_half(res_addr[job] + 40'((beats - 1) * ENTRY_BYTES));
    trailer[KIND_SHIFT+:4] = 4'(KIND_RESULT);
    trailer[TAG_SHIFT+:16] = u_case.desc3[job][31:16];
    if (job == res_fault_job) trailer[18] = 1'b1;
    if (entry != trailer)
      note_error($sformatf("job %0d: completion entry %h, trailer %h", job, entry, trailer));
    if (trailer[1:0] == 2'(OUTCOME_DECODED)) begin
      pending_epoch.push_back(int'(trailer[231:224]));
      decoded++;
    end
  endfunction

  // Read completion entries as they arrive
  task automatic consume();
    int entries;
    int index_mask;
    int tail;
    logic [31:0] head;
    entries = 1 << cpl_log2;
    index_mask = (2 << cpl_log2) - 1;
    tail = 0;
    while (!ended && (completed < u_case.desc0.size() || pending_epoch.size() > 0)) begin
      reg_read(ADDR_CPL_HEAD, head);
      if (int'(head) == tail) begin
        repeat (POLL_CYCLES) @(posedge clk);
        continue;
      end
      while (tail != int'(head)) begin
        half_t entry;
        int kind;
        entry = peek_half(CPL_BASE + 40'((tail & (entries - 1)) * ENTRY_BYTES));
        kind = int'(entry[KIND_SHIFT+:4]);
        if (kind == KIND_RESULT) begin
          if (next_job >= u_case.desc0.size()) note_error("a result entry beyond the last job");
          else check_result(next_job, entry);
          next_job++;
          completed++;
        end else if (kind == KIND_COMMIT) begin
          committed[int'(entry[23:16])] = 1;
          commits++;
          while (pending_epoch.size() > 0 && committed.exists(pending_epoch[0]))
            void'(pending_epoch.pop_front());
        end else begin
          note_error($sformatf("completion entry of kind %0d: %h", kind, entry));
        end
        tail = (tail + 1) & index_mask;
      end
      reg_write(ADDR_CPL_TAIL, 32'(tail));
    end
  endtask

  // Intake rate at the core's LLR stream, fed by the LLR reader
  longint unsigned job_start[$];
  longint unsigned job_end[$];
  longint unsigned idle_cycles[$];
  bit in_packet;

  initial in_packet = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.llr_in.tvalid && u_dut.llr_in.tready) begin
      if (!in_packet) job_start.push_back(cycle);
      in_packet = !u_dut.llr_in.tlast;
      if (u_dut.llr_in.tlast) job_end.push_back(cycle);
    end
    if (rst_n && intake && job_start.size() > 0 && !u_dut.llr_in.tvalid)
      idle_cycles.push_back(cycle);
  end

  function automatic void report_intake();
    longint unsigned llrs;
    longint unsigned first;
    longint unsigned last;
    int timed;
    int idle;
    real rate;
    llrs = 0;
    first = 0;
    last = 0;
    timed = 0;
    for (int job = 0; job < job_end.size(); job++) begin
      longint unsigned count;
      count = longint'(u_case.desc1[job][23:0]);
      $display("MEASURE intake job %0d: %0d LLRs in %0d cycles, %.2f LLRs per clock", job, count,
               job_end[job] - job_start[job] + 1,
               real'(count) / real'(job_end[job] - job_start[job] + 1));
      if (!u_case.intake_jobs.exists(job)) continue;
      if (timed == 0) first = job_start[job];
      last = job_end[job];
      llrs += count;
      timed++;
    end
    if (timed == 0) begin
      $display("TARGET intake %s MISSED not measured: no intake job of the case was timed",
               case_label);
      return;
    end
    idle = 0;
    foreach (idle_cycles[i]) if (idle_cycles[i] >= first && idle_cycles[i] <= last) idle++;
    rate = real'(llrs) / real'(last - first + 1);
    $display(
        "MEASURE intake %s: %0d LLRs of %0d jobs in %0d cycles, the LLR reader offered nothing in %0d of them",
        case_label, llrs, timed, last - first + 1, idle);
    $display("TARGET intake %s %s %.2f LLRs per clock over %0d LLRs, target 64", case_label,
             rate >= 64.0 ? "MET" : "MISSED", rate, llrs);
  endfunction

  // Main sequence
  initial begin
    clear_errors();
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "";
    case_label = case_dir;
    void'($value$plusargs("label=%s", case_label));
    seed = plusarg_int("seed", 1);
    backpressure = plusarg_int("backpressure", 0);
    host_latency = plusarg_int("host_latency", 200);
    host_stall = plusarg_int("host_stall", 0);
    ring_log2 = plusarg_int("ring_log2", 3);
    cpl_log2 = plusarg_int("cpl_log2", 3);
    llr_fault_job = plusarg_int("llr_fault_job", -1);
    res_fault_job = plusarg_int("res_fault_job", -1);
    intake = plusarg_int("intake", 0) != 0;
    timeout = longint'(plusarg_int("timeout", 2000000));
    rng = rng_seed(seed, 77);
    next_job = 0;
    completed = 0;
    commits = 0;
    decoded = 0;
    $display(
        "sx_lookaside_decode_tb: case %s, seed %0d, soft-buffer backpressure %0d%%, host latency %0d, host stall %0d%%, rings of %0d and %0d entries, intake %0d",
        case_dir, seed, backpressure, host_latency, host_stall, 1 << ring_log2, 1 << cpl_log2,
        intake);
    if (case_dir == "") begin
      $display("FAIL unnamed no +case=DIR given");
      $finish;
    end

    // Load the case and lay it out in host memory
    u_case.load_case(case_dir);
    if (u_case.fault_kind.size() > 0) note_error("case has soft-buffer faults, not run here");
    place_jobs();

    // Fail the first LLR burst of one job; its burst arrives as zeros
    if (llr_fault_job >= 0) begin
      if (llr_fault_job >= u_case.desc0.size() || u_case.exp_beats[llr_fault_job] < 2)
        note_error($sformatf("+llr_fault_job=%0d names no job with a result", llr_fault_job));
      else u_host_mem.read_fault[llr_addr[llr_fault_job]>>6] = 1;
    end

    // Fail the write of the 64 bytes that hold result beat 1 of one job
    if (res_fault_job >= 0) begin
      if (res_fault_job >= u_case.desc0.size() || u_case.exp_beats[res_fault_job] < 4)
        note_error($sformatf("+res_fault_job=%0d names no job with 4 result beats", res_fault_job));
      else begin
        res_fault_addr = res_addr[res_fault_job] + 40'(ENTRY_BYTES);
        u_host_mem.write_fault[res_fault_addr>>6] = 1;
      end
    end
    u_host_mem.latency = host_latency;
    u_host_mem.stall = host_stall;
    u_host_mem.seed = 32'(seed);

    // Intake runs stall the soft-buffer write data channel alone
    if (intake) begin
      u_sb_mem.configure(host_latency, 0, plusarg_int("write_latency", 16), 0, 0);
      u_sb_mem.set_stalls(0, backpressure, 0, 0, 0);
    end

    // Leave reset and configure
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n_next <= 1;
    repeat (2) @(posedge clk);
    begin
      bit ctrl_written;
      ctrl_written = 0;
      foreach (u_case.config_addr[i]) begin
        reg_write(u_case.config_addr[i], u_case.config_data[i]);
        if (u_case.config_addr[i] == ADDR_CTRL) ctrl_written = 1;
      end
      reg_write(ADDR_RING_BASE_LO, RING_BASE[31:0]);
      reg_write(ADDR_RING_BASE_HI, 32'(RING_BASE[39:32]));
      reg_write(ADDR_RING_SIZE, 32'(ring_log2));
      reg_write(ADDR_CPL_BASE_LO, CPL_BASE[31:0]);
      reg_write(ADDR_CPL_BASE_HI, 32'(CPL_BASE[39:32]));
      reg_write(ADDR_CPL_SIZE, 32'(cpl_log2));
      reg_write(ADDR_IRQ_ENABLE, 32'h80);
      if (!ctrl_written) reg_write(ADDR_CTRL, 32'h1);
    end
    $display("[%0d] running %0d jobs", cycle, u_case.desc0.size());

    fork
      produce();
      consume();
    join
    $display("[%0d] %0d jobs completed, %0d decoded, %0d commits", cycle, completed, decoded,
             commits);
    if (intake) report_intake();

    // Closing checks
    begin
      logic [31:0] value;
      reg_read(ADDR_RING_TAIL, value);
      if (int'(value) != (u_case.desc0.size() & ((2 << ring_log2) - 1)))
        note_error($sformatf("RING_TAIL is %0d after %0d jobs", value, u_case.desc0.size()));
      reg_read(ADDR_IRQ_STATUS, value);
      if (!value[7] || !irq) note_error("COMPLETION interrupt missing");
    end
    if (job_end.size() != u_case.desc0.size())
      note_error($sformatf("%0d LLR packets reached the core for %0d jobs", job_end.size(),
                           u_case.desc0.size()));
    if (u_host_mem.errors != 0) note_error("host memory protocol errors");
    if (u_sb_mem.unwritten_beats > 0) note_error("soft-buffer beats read that were never written");
    repeat (4) @(posedge clk);
    if (error_count > 0) finish_fail(first_error);
    ended = 1;
    print_statistics();
    $display("PASS %s", case_label);
    $finish;
  end

endmodule
