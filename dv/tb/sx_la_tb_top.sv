// Lookaside top-level testbench

module sx_la_tb_top;
  import sx_tb_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int RESET_MIN = 4;

  // Lookaside register map for the register checks
  localparam logic [11:0] REG_RING_SIZE = 12'h068;
  localparam logic [11:0] REG_RING_HEAD = 12'h06C;
  localparam logic [11:0] REG_RING_TAIL = 12'h070;
  localparam logic [11:0] REG_CPL_SIZE = 12'h07C;
  localparam logic [11:0] REG_CPL_HEAD = 12'h080;
  localparam logic [11:0] REG_CPL_TAIL = 12'h084;
  localparam int LOG2_MAX = 10;

  logic clk;
  logic rst_n;
  logic rst_n_next;
  logic irq;

  sx_apb_if apb_if ();
  sx_axi_if sb_if ();
  sx_axi_if host_if ();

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

  // Models leave reset one cycle ahead of the block and enter it one cycle
  // ahead, as in the inline testbench.
  sx_la_host_model u_host (
      .clk  (clk),
      .rst_n(rst_n_next),
      .irq  (irq),
      .apb  (apb_if),
      .host (host_if)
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
  bit intake;
  bit reset_test;
  string reset_kind;
  int reset_count;
  int reset_delay;
  longint unsigned timeout;
  longint unsigned rng;
  bit ended;
  bit write_faults;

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

  // Nothing issued on a manager port before its cause, counted from the
  // block's own reset
  bit head_written;
  bit descriptor_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_written <= 0;
      descriptor_read <= 0;
    end else begin
      if (u_host.head_count > 0) head_written <= 1;
      if (host_if.arvalid && host_if.arready && u_host.u_mem.region_name(host_if.araddr) == "ring")
        descriptor_read <= 1;
      if (!head_written && (host_if.arvalid || host_if.awvalid || host_if.wvalid))
        note_error("m_host request before RING_HEAD was written");
      if (!descriptor_read && (sb_if.awvalid || sb_if.arvalid || sb_if.wvalid))
        note_error("m_sb request before any descriptor was read");
    end
  end

  // Check that every host burst of the reset runs lies in regions the host
  // gave for its direction. The memory checks a write beat only once it meets
  // its address, so a burst cut by reset before its data is checked here.
  function automatic void check_burst_regions(logic [39:0] address, logic [7:0] len, bit is_write);
    for (int beat = 0; beat <= int'(len); beat++) begin
      logic [39:0] beat_address;
      int index;
      beat_address = address + 40'(beat) * 40'd64;
      index = u_host.u_mem.region_of(beat_address);
      if (index < 0 || (is_write ? !u_host.u_mem.regions[index].writable
                                 : !u_host.u_mem.regions[index].readable)) begin
        note_error($sformatf(
                   "host %s burst at 0x%h, beat %0d of %0d outside the %s regions",
                   is_write ? "write" : "read",
                   address,
                   beat,
                   int'(len) + 1,
                   is_write ? "writable" : "readable"
                   ));
        return;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && reset_test) begin
      if (host_if.awvalid && host_if.awready) check_burst_regions(host_if.awaddr, host_if.awlen, 1);
      if (host_if.arvalid && host_if.arready) check_burst_regions(host_if.araddr, host_if.arlen, 0);
    end
  end

  // Testbench faults for the negative runs (+break=NAME): a dropped host
  // write address, or a result buffer beat changed in host memory
  string break_name;
  bit broken;

  initial begin
    if (!$value$plusargs("break=%s", break_name)) break_name = "";
    broken = 0;
  end

  always @(posedge clk) begin
    if (rst_n && !broken && break_name == "host_aw_drop" && u_dut.m_host_awvalid
        && !u_dut.m_host_awready) begin
      broken = 1;
      force u_dut.m_host_awvalid = 1'b0;
      @(posedge clk);
      release u_dut.m_host_awvalid;
    end
  end

  // Lane faults come from the shared injector (+faultN, dv/tb/sx_fault_inject.sv)
  bit lane_fault;
  int expect_failed;
  int expect_mode;
  int expect_aborts;

  function automatic void read_lane_fault();
    lane_fault = $test$plusargs("fault1=") || $test$plusargs("fault2=") ||
        $test$plusargs("fault3=");
    if (!$value$plusargs("expect_failed=%h", expect_failed)) expect_failed = -1;
    expect_mode   = plusarg_int("expect_mode", -1);
    expect_aborts = plusarg_int("expect_aborts", -1);
  endfunction

  // Repair state at the end of a lane-fault run, read over APB
  task automatic check_repair();
    logic [31:0] value;
    bit error;
    u_host.u_apb.read(REG_FAILED_GROUPS, value, error);
    if (expect_failed >= 0 && (error || value != 32'(expect_failed)))
      note_error($sformatf("FAILED_GROUPS 0x%h, expected 0x%h", value, expect_failed));
    if (!lane_fault && value != '0)
      note_error($sformatf("FAILED_GROUPS 0x%h with no lane fault", value));
    $display("repair: FAILED_GROUPS 0x%h, %0d aborts, %0d cancelled", value, u_host.aborts,
             u_host.cancels);
    u_host.u_apb.read(REG_STATUS, value, error);
    if (expect_mode >= 0 && int'(value[9:8]) != expect_mode)
      note_error($sformatf("STATUS.MODE %0d, expected %0d", value[9:8], expect_mode));
    if (expect_aborts >= 0 && u_host.aborts < expect_aborts)
      note_error($sformatf("%0d abort entries, expected at least %0d", u_host.aborts, expect_aborts
                 ));
  endtask

  // The block idle at the end: nothing outstanding on either manager port,
  // and no new request over a quiet window
  localparam int QUIET_CYCLES = 2000;

  task automatic check_idle();
    int unsigned host_requests;
    int unsigned sb_requests;
    logic [31:0] head;
    logic [31:0] tail;
    logic [31:0] head_after;
    logic [31:0] tail_after;
    bit error;
    host_requests = u_host.u_mem.ar_accepted + u_host.u_mem.aw_accepted;
    sb_requests   = u_mem.ar_accepted + u_mem.aw_accepted;
    u_host.u_apb.read(REG_RING_TAIL, tail, error);
    u_host.u_apb.read(REG_CPL_HEAD, head, error);
    repeat (QUIET_CYCLES) @(posedge clk);
    u_host.u_apb.read(REG_RING_TAIL, tail_after, error);
    u_host.u_apb.read(REG_CPL_HEAD, head_after, error);
    if (u_host.u_mem.outstanding() != 0 || u_mem.outstanding() != 0)
      note_error($sformatf(
                 "%0d host and %0d soft-buffer transfers outstanding at the end",
                 u_host.u_mem.outstanding(),
                 u_mem.outstanding()
                 ));
    if (u_host.u_mem.ar_accepted + u_host.u_mem.aw_accepted != host_requests
        || u_mem.ar_accepted + u_mem.aw_accepted != sb_requests)
      note_error($sformatf("host or soft-buffer requests within %0d cycles of the end", QUIET_CYCLES
                 ));
    if (head_after != head || tail_after != tail)
      note_error($sformatf(
                 "ring indices moved at the end: RING_TAIL %0d to %0d, CPL_HEAD %0d to %0d",
                 tail,
                 tail_after,
                 head,
                 head_after
                 ));
    $display("[%0d] idle: no transfer outstanding and no request for %0d cycles", cycle,
             QUIET_CYCLES);
  endtask

  // Print STATUS and RING_TAIL every +status_every=N cycles while jobs run
  task automatic status_loop(int period);
    logic [31:0] status;
    logic [31:0] tail;
    bit error;
    if (period <= 0) forever @(posedge clk);
    forever begin
      repeat (period) @(posedge clk);
      u_host.u_apb.read(REG_STATUS, status, error);
      u_host.u_apb.read(REG_RING_TAIL, tail, error);
      $display(
          "[%0d] STATUS 0x%h (%0d handles, epoch %0d, %0d uncommitted, sweep %0d), RING_TAIL %0d",
          cycle, status, status[5:0], status[23:16], status[14:12], status[11], tail);
    end
  endtask

  // Stop on the first error or at the watchdog limit
  always @(posedge clk) begin
    if (!ended && error_count > 0) begin
      if (intake) report_intake();
      finish_fail(first_error);
    end
    if (!ended && cycle >= timeout)
      finish_fail($sformatf(
                  "watchdog: no completion after %0d cycles (%0d of %0d jobs released, %0d entries taken)",
                  cycle,
                  u_host.released,
                  u_host.expected_jobs(),
                  u_host.entries_seen
                  ));
  end

  function automatic void print_statistics();
    $display(
        "soft buffer: %0d writes (%0d SLVERR), %0d reads (%0d SLVERR), %0d reordered, %0d interleaved, %0d reads outstanding at most, %0d unwritten beats read",
        u_mem.writes_done, u_mem.write_errors, u_mem.reads_done, u_mem.read_errors,
        u_mem.reordered, u_mem.interleaved, u_mem.reads_outstanding_max, u_mem.unwritten_beats);
    $display(
        "host: %0d writes (%0d SLVERR), %0d reads (%0d SLVERR), %0d reads outstanding at most, %0d unwritten beats read",
        u_host.u_mem.writes_done, u_host.u_mem.write_errors, u_host.u_mem.reads_done,
        u_host.u_mem.read_errors, u_host.u_mem.reads_outstanding_max, u_host.u_mem.unwritten_beats);
    foreach (u_host.u_mem.regions[i])
    $display(
        "host region %s: %0d beats read, %0d beats written",
        u_host.u_mem.regions[i].name,
        u_host.u_mem.regions[i].read_beats,
        u_host.u_mem.regions[i].write_beats
    );
    $display(
        "host model: %0d descriptors written, %0d read, %0d entries taken, %0d released, %0d commits, %0d APB transfers",
        u_host.head_count, u_host.desc_read_count, u_host.entries_seen, u_host.released,
        u_host.commits, u_host.u_apb.transfers);
  endfunction

  function automatic void finish_fail(string message);
    ended = 1;
    print_statistics();
    $display("FAIL %s %s", case_label, message);
    $finish;
  endfunction

  // Reset control

  task automatic enter_reset(int cycles);
    @(posedge clk);
    rst_n_next <= 0;
    repeat (cycles) @(posedge clk);
    u_host.clear();
  endtask

  // Leave reset with an APB read in the block's first cycle; both memories
  // hold their AW, W and AR readies high in that cycle
  task automatic leave_reset();
    logic [31:0] id;
    bit error;
    fork
      begin
        @(posedge clk);
        rst_n_next <= 1;
      end
      u_host.u_apb.read(REG_ID, id, error);
    join
    if (error || id != ID_VALUE)
      note_error($sformatf("first-cycle read of ID: 0x%h, PSLVERR %0d", id, error));
    $display("[%0d] out of reset, first-cycle ID read 0x%h", cycle, id);
  endtask

  task automatic expect_access(bit is_write, logic [11:0] addr, logic [31:0] data, bit expect_error,
                               logic [31:0] expect_value);
    logic [31:0] value;
    bit error;
    if (is_write) u_host.u_apb.write(addr, data, error);
    else u_host.u_apb.read(addr, value, error);
    if (error != expect_error || (!is_write && !expect_error && value != expect_value))
      note_error($sformatf(
                 "APB %s of 0x%h: 0x%h with PSLVERR %0d, expected 0x%h with PSLVERR %0d",
                 is_write ? "write" : "read",
                 addr,
                 is_write ? data : value,
                 error,
                 expect_value,
                 expect_error
                 ));
  endtask

  // Register rules of the lookaside variant, then a reset
  task automatic check_registers();
    // Job registers are refused for reads and writes
    for (int w = 0; w < 4; w++) begin
      expect_access(1, REG_JOB_DESC0 + 12'(4 * w), 32'h1234_5678, 1, 0);
      expect_access(0, REG_JOB_DESC0 + 12'(4 * w), 0, 1, 0);
    end
    expect_access(1, REG_JOB_PUSH, 32'h1, 1, 0);
    expect_access(0, REG_JOB_PUSH, 0, 1, 0);

    // Indices written by the block are read-only
    expect_access(1, REG_RING_TAIL, 32'h3, 1, 0);
    expect_access(1, REG_CPL_HEAD, 32'h3, 1, 0);
    expect_access(0, REG_RING_TAIL, 0, 0, 0);
    expect_access(0, REG_CPL_HEAD, 0, 0, 0);

    // A LOG2 above 10 is stored as 10, and the host indices keep LOG2 + 1 bits
    expect_access(1, REG_RING_SIZE, 32'd15, 0, 0);
    expect_access(0, REG_RING_SIZE, 0, 0, 32'(LOG2_MAX));
    expect_access(1, REG_CPL_SIZE, 32'd2, 0, 0);
    expect_access(0, REG_CPL_SIZE, 0, 0, 32'd2);
    expect_access(1, REG_CPL_TAIL, 32'hFFFF_FFFF, 0, 0);
    expect_access(0, REG_CPL_TAIL, 0, 0, 32'h7);
    expect_access(1, REG_CPL_TAIL, 32'h0, 0, 0);
    expect_access(1, REG_RING_SIZE, 32'd0, 0, 0);
    repeat (200) @(posedge clk);
    if (u_host.u_mem.ar_accepted + u_host.u_mem.aw_accepted + u_mem.ar_accepted
        + u_mem.aw_accepted != 0)
      note_error("host or soft-buffer traffic with no descriptor in the ring");
    $display("[%0d] register checks done", cycle);
  endtask

  // Stop the run once LLRs are read and memory traffic is outstanding
  task automatic stop_mid_traffic();
    int delay;
    while (u_host.llr_beats_read == 0 && !u_host.finished) @(posedge clk);
    for (
        int i = 0;
        i < 2000 && (u_host.u_mem.outstanding() == 0 || u_mem.outstanding() == 0)
         && !u_host.finished;
        i++
    )
      @(posedge clk);
    delay = int'(rng_draw(rng, 16));
    repeat (delay) @(posedge clk);
    u_host.stop_request = 1;
  endtask

  // Register state after reset, per the reset column of the register map. The
  // job registers are refused in this variant, and every status entry reads free.
  task automatic expect_reset_value(string name, logic [11:0] addr, logic [31:0] expected);
    logic [31:0] value;
    bit error;
    u_host.u_apb.read(addr, value, error);
    if (error || value != expected)
      note_error($sformatf(
                 "after reset %s reads 0x%h with PSLVERR %0d, reset value 0x%h",
                 name,
                 value,
                 error,
                 expected
                 ));
    if (irq) note_error($sformatf("irq high after reset, during the read of %s", name));
  endtask

  task automatic check_reset_state();
    expect_reset_value("ID", sx_regs_pkg::ADDR_ID, sx_regs_pkg::RESET_ID);
    expect_reset_value("CTRL", sx_regs_pkg::ADDR_CTRL, sx_regs_pkg::RESET_CTRL);
    expect_reset_value("STATUS", sx_regs_pkg::ADDR_STATUS, sx_regs_pkg::RESET_STATUS);
    expect_reset_value("IRQ_STATUS", sx_regs_pkg::ADDR_IRQ_STATUS, sx_regs_pkg::RESET_IRQ_STATUS);
    expect_reset_value("IRQ_ENABLE", sx_regs_pkg::ADDR_IRQ_ENABLE, sx_regs_pkg::RESET_IRQ_ENABLE);
    expect_reset_value("DECODE_CFG", sx_regs_pkg::ADDR_DECODE_CFG, sx_regs_pkg::RESET_DECODE_CFG);
    expect_reset_value("EPOCH_JOBS", sx_regs_pkg::ADDR_EPOCH_JOBS, sx_regs_pkg::RESET_EPOCH_JOBS);
    expect_reset_value("SWEEP_FORCE", sx_regs_pkg::ADDR_SWEEP_FORCE,
                       sx_regs_pkg::RESET_SWEEP_FORCE);
    expect_reset_value("SB_BASE_LO", sx_regs_pkg::ADDR_SB_BASE_LO, sx_regs_pkg::RESET_SB_BASE_LO);
    expect_reset_value("SB_BASE_HI", sx_regs_pkg::ADDR_SB_BASE_HI, sx_regs_pkg::RESET_SB_BASE_HI);
    expect_reset_value("SB_LAYOUT", sx_regs_pkg::ADDR_SB_LAYOUT, sx_regs_pkg::RESET_SB_LAYOUT);
    expect_reset_value("JOB_HANDLE", sx_regs_pkg::ADDR_JOB_HANDLE, sx_regs_pkg::RESET_JOB_HANDLE);
    expect_reset_value("FAILED_GROUPS", sx_regs_pkg::ADDR_FAILED_GROUPS,
                       sx_regs_pkg::RESET_FAILED_GROUPS);
    expect_reset_value("SWEEP_COUNT", sx_regs_pkg::ADDR_SWEEP_COUNT,
                       sx_regs_pkg::RESET_SWEEP_COUNT);
    expect_reset_value("SWEEP_CYCLES", sx_regs_pkg::ADDR_SWEEP_CYCLES,
                       sx_regs_pkg::RESET_SWEEP_CYCLES);
    expect_reset_value("DECODE_CYCLES", sx_regs_pkg::ADDR_DECODE_CYCLES,
                       sx_regs_pkg::RESET_DECODE_CYCLES);
    expect_reset_value("RING_BASE_LO", sx_regs_pkg::ADDR_RING_BASE_LO,
                       sx_regs_pkg::RESET_RING_BASE_LO);
    expect_reset_value("RING_BASE_HI", sx_regs_pkg::ADDR_RING_BASE_HI,
                       sx_regs_pkg::RESET_RING_BASE_HI);
    expect_reset_value("RING_SIZE", sx_regs_pkg::ADDR_RING_SIZE, sx_regs_pkg::RESET_RING_SIZE);
    expect_reset_value("RING_HEAD", sx_regs_pkg::ADDR_RING_HEAD, sx_regs_pkg::RESET_RING_HEAD);
    expect_reset_value("RING_TAIL", sx_regs_pkg::ADDR_RING_TAIL, sx_regs_pkg::RESET_RING_TAIL);
    expect_reset_value("CPL_BASE_LO", sx_regs_pkg::ADDR_CPL_BASE_LO,
                       sx_regs_pkg::RESET_CPL_BASE_LO);
    expect_reset_value("CPL_BASE_HI", sx_regs_pkg::ADDR_CPL_BASE_HI,
                       sx_regs_pkg::RESET_CPL_BASE_HI);
    expect_reset_value("CPL_SIZE", sx_regs_pkg::ADDR_CPL_SIZE, sx_regs_pkg::RESET_CPL_SIZE);
    expect_reset_value("CPL_HEAD", sx_regs_pkg::ADDR_CPL_HEAD, sx_regs_pkg::RESET_CPL_HEAD);
    expect_reset_value("CPL_TAIL", sx_regs_pkg::ADDR_CPL_TAIL, sx_regs_pkg::RESET_CPL_TAIL);
    for (int w = 0; w < 4; w++) expect_access(0, REG_JOB_DESC0 + 12'(4 * w), 0, 1, 0);
    expect_access(0, REG_JOB_PUSH, 0, 1, 0);
    for (int handle = 0; handle < JOBS; handle++)
      for (int w = 0; w < 8; w++)
        expect_reset_value($sformatf("JOB_STATUS handle %0d word %0d", handle, w),
                           sx_regs_pkg::ADDR_JOB_STATUS + 12'(32 * handle + 4 * w),
                           sx_regs_pkg::RESET_JOB_STATUS);

    // Nothing issued on either manager port while RING_HEAD is still zero
    if (u_host.u_mem.ar_accepted + u_host.u_mem.aw_accepted + u_mem.ar_accepted
        + u_mem.aw_accepted != 0)
      note_error("host or soft-buffer requests after reset before RING_HEAD was written");
    $display("[%0d] reset state: every register at its reset value, every status entry free",
             cycle);
  endtask

  // Reset at a chosen point of the host write traffic (+reset_at=KIND,COUNT,DELAY).
  // Each cycle is judged at the falling edge, where the handshakes that the
  // next rising edge takes are already settled. When the point is due,
  // rst_n_next falls at once: the memories and the host enter reset at the
  // next rising edge and drop what it transfers, while the block still takes
  // it and sees rst_n low from the edge after. KIND names the event:
  //   cpl_aw        AW of a completion entry taken while its W beat is not
  //   cpl_w         W beat of a completion entry taken after its AW
  //   cpl_b         B of a completion entry taken
  //   result_w      W beat of a result burst taken after its AW, with beats to come
  //   result_wlast  last W beat of a result burst taken after its AW
  //   result_b      B of a result burst taken
  // COUNT picks the COUNT-th such event, and DELAY moves the reset that many
  // cycles later.
  localparam int ENTRY_KIND_LSB = 248;

  task automatic reset_at_point();
    string region[$];
    int length[$];
    int kind[$];
    int aw_bursts;
    int w_bursts;
    int w_beats;
    int b_bursts;
    int seen;
    int target;
    int countdown;
    int beats_taken;
    bit w_done;
    bit b_done;
    region.delete();
    length.delete();
    kind.delete();
    aw_bursts = 0;
    w_bursts = 0;
    w_beats = 0;
    b_bursts = 0;
    seen = 0;
    target = -1;
    countdown = reset_delay;
    forever begin
      bit aw;
      bit w;
      bit wlast;
      bit b;
      bit hit;
      int burst;
      @(negedge clk);
      if (u_host.finished) return;

      // Take this cycle's handshakes, bursts counted in issue order from reset
      aw = host_if.awvalid && host_if.awready;
      w = host_if.wvalid && host_if.wready;
      wlast = w && host_if.wlast;
      b = host_if.bvalid && host_if.bready;
      if (aw) begin
        region.push_back(u_host.u_mem.region_name(host_if.awaddr));
        length.push_back(int'(host_if.awlen) + 1);
      end
      if (wlast && |host_if.wstrb[63:32])
        kind.push_back(int'(host_if.wdata[256+ENTRY_KIND_LSB+:4]));
      else if (wlast) kind.push_back(int'(host_if.wdata[ENTRY_KIND_LSB+:4]));

      // Find the event
      if (target < 0) begin
        hit   = 0;
        burst = -1;
        case (reset_kind)
          "cpl_aw": begin
            burst = aw_bursts;
            hit   = aw && region[burst] == "completions" && w_bursts + int'(wlast) <= burst;
          end
          "cpl_w": begin
            burst = w_bursts;
            hit   = wlast && burst < region.size() && region[burst] == "completions";
          end
          "result_w", "result_wlast": begin
            burst = w_bursts;
            hit = w && burst < region.size() && region[burst] == "results"
                && wlast == (reset_kind == "result_wlast");
          end
          "cpl_b", "result_b": begin
            burst = b_bursts;
            hit = b && burst < region.size()
                && region[burst] == (reset_kind == "cpl_b" ? "completions" : "results");
          end
          default: begin
            note_error($sformatf("+reset_at: unknown event %s", reset_kind));
            return;
          end
        endcase
        if (hit && ++seen == reset_count) target = burst;
      end

      aw_bursts += int'(aw);
      w_bursts += int'(wlast);
      w_beats = wlast ? 0 : w_beats + int'(w);
      b_bursts += int'(b);
      if (target < 0) continue;
      if (countdown > 0) begin
        countdown--;
        continue;
      end

      // Reset now, and say where the burst stood at the block's last edge
      rst_n_next <= 0;
      u_host.stop_now = 1;
      w_done = w_bursts > target;
      b_done = b_bursts > target;
      beats_taken = w_done ? length[target] : (w_bursts == target ? w_beats : 0);
      $display(
          "[%0d] reset at %0s %0d +%0d: host write burst %0d (%0s, %0d beats%0s), by the block's last edge AW %0s, %0d W beats, B %0s; %0d LLR beats read, %0d entries taken",
          cycle, reset_kind, reset_count, reset_delay, target, region[target], length[target],
          w_done && region[target] == "completions" ? $sformatf(", kind %0d", kind[target]) : "",
          aw_bursts > target ? "taken" : "not taken", beats_taken, b_done ? "taken" : "not taken",
          u_host.llr_beats_read, u_host.entries_seen);
      case (reset_kind)
        "cpl_aw":
        if (w_done)
          note_error("reset point cpl_aw missed: the entry's W beat was taken before the reset");
        "result_w":
        if (w_done)
          note_error(
              "reset point result_w missed: the burst's last W beat was taken before the reset");
        "cpl_w", "result_wlast":
        if (b_done)
          note_error($sformatf(
                     "reset point %0s missed: the burst's B was taken before the reset", reset_kind
                     ));
        default: ;
      endcase

      // Show irq in the block's last cycle before reset
      @(negedge clk);
      $display("[%0d] irq %0d in the block's last cycle before reset", cycle, irq);
      return;
    end
  endtask

  // Intake rate, measured as in the inline testbench: LLRs of the intake jobs
  // over the cycles from the first to the last beat of those jobs taken at the
  // core's LLR input, which the LLR reader drives in place of s_llr. The rate
  // of the LLR beats taken on the host R channel is reported beside it.
  longint unsigned core_start[$];
  longint unsigned core_end[$];
  longint unsigned core_idle[$];
  bit core_in_packet;
  bit reported;

  initial begin
    reported = 0;
    core_in_packet = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      core_in_packet = 0;
      core_start.delete();
      core_end.delete();
      core_idle.delete();
      u_host.core_packets = 0;
    end else begin
      if (u_dut.llr_in.tvalid && u_dut.llr_in.tready) begin
        if (!core_in_packet) core_start.push_back(cycle);
        core_in_packet = !u_dut.llr_in.tlast;
        if (u_dut.llr_in.tlast) core_end.push_back(cycle);
        u_host.core_packets = core_end.size();
      end
      if (intake && core_start.size() > 0 && !u_dut.llr_in.tvalid) core_idle.push_back(cycle);
    end
  end

  function automatic void report_intake();
    longint unsigned llrs;
    longint unsigned first;
    longint unsigned last;
    longint unsigned host_first;
    longint unsigned host_last;
    int timed;
    int idle;
    bit epochs_split;
    real rate;
    if (reported) return;
    epochs_split = 0;
    reported = 1;
    llrs = 0;
    first = 0;
    last = 0;
    host_first = 0;
    host_last = 0;
    timed = 0;
    for (int inst = 0; inst < core_end.size() && inst < u_host.inst_job.size(); inst++) begin
      int job;
      longint unsigned count;
      job   = u_host.inst_job[inst];
      count = longint'(u_host.desc1[job][23:0]);
      $display("MEASURE intake job %0d: %0d LLRs in %0d cycles at the core, %.2f LLRs per clock",
               job, count, core_end[inst] - core_start[inst] + 1,
               real'(count) / real'(core_end[inst] - core_start[inst] + 1));
      if (!u_host.intake_jobs.exists(job)) continue;
      if (timed == 0) begin
        first = core_start[inst];
        host_first = u_host.llr_start[job];
      end
      last = core_end[inst];
      host_last = u_host.llr_end[job];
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
    foreach (core_idle[i]) if (core_idle[i] >= first && core_idle[i] <= last) idle++;
    rate = real'(llrs) / real'(last - first + 1);

    // The intake cases put every job in one epoch, so that no job waits for a commit
    foreach (u_host.job_epoch[job]) begin
      if (u_host.job_epoch[job] != u_host.job_epoch[0]) begin
        $display("MEASURE intake %s: job %0d ran in epoch %0d and job 0 in epoch %0d", case_label,
                 job, u_host.job_epoch[job], u_host.job_epoch[0]);
        epochs_split = 1;
      end
    end
    $display(
        "MEASURE intake %s: %0d LLRs of %0d jobs in %0d cycles at the core, the LLR reader offered nothing in %0d of them",
        case_label, llrs, timed, last - first + 1, idle);
    $display(
        "MEASURE host reads %s: the same LLRs in %0d cycles on the host R channel, %.2f LLRs per clock",
        case_label, host_last - host_first + 1, real'(llrs) / real'(host_last - host_first + 1));
    if (epochs_split && u_host.enable_when_queued) begin
      $display("TARGET intake %s MISSED not measured as stated: the jobs ran in several epochs",
               case_label);
      return;
    end
    $display("TARGET intake %s %s %.2f LLRs per clock over %0d LLRs, target 64", case_label,
             rate >= 64.0 ? "MET" : "MISSED", rate, llrs);
  endfunction

  // A reset point implies the reset passes
  function automatic void read_reset_point();
    string text;
    string fields[$];
    reset_kind = "";
    if (!$value$plusargs("reset_at=%s", text)) return;
    split_commas(text, fields);
    if (fields.size() != 3) begin
      note_error($sformatf("+reset_at=%s: expected KIND,COUNT,DELAY", text));
      return;
    end
    reset_kind  = fields[0];
    reset_count = fields[1].atoi();
    reset_delay = fields[2].atoi();
    if (reset_count < 1 || reset_delay < 0)
      note_error($sformatf("+reset_at=%s: COUNT must be at least 1 and DELAY at least 0", text));
    reset_test = 1;
  endfunction

  // Main sequence
  initial begin
    clear_errors();
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "";
    case_label = case_dir;
    void'($value$plusargs("label=%s", case_label));
    seed = plusarg_int("seed", 1);
    backpressure = plusarg_int("backpressure", 0);
    latency = plusarg_int("latency", 200);
    intake = plusarg_int("intake", 0) != 0;
    reset_test = plusarg_int("reset_test", 0) != 0;
    read_reset_point();
    timeout = longint'(plusarg_int("timeout", 2000000));
    rng = rng_seed(seed, 98);
    read_lane_fault();
    $display(
        "sx_la_tb_top: case %s, seed %0d, backpressure %0d%%, read latency %0d, intake %0d, reset test %0d",
        case_dir, seed, backpressure, latency, intake, reset_test);
    if (case_dir == "") begin
      $display("FAIL unnamed no +case=DIR given");
      $finish;
    end

    // Load the case and its soft-buffer faults
    u_host.load_case(case_dir);
    u_host.corrupt_result = break_name == "result_data";
    u_host.lane_fault = lane_fault;
    write_faults = 0;
    foreach (u_host.fault_kind[i]) begin
      if (u_host.fault_kind[i] == "read") u_mem.add_read_fault(u_host.fault_addr[i]);
      else begin
        u_mem.add_write_fault(u_host.fault_addr[i]);
        write_faults = 1;
      end
    end

    // Intake runs: host memory at a fixed latency with no stalls, and only
    // the soft-buffer write data channel stalled. Every job is queued before
    // CTRL.ENABLE is set, because descriptors that trickle in at the host read
    // latency let the core close an epoch early, and a retransmission in the
    // next epoch then waits for the commit of its first transmission.
    if (intake) begin
      u_host.produce_whole = 1;
      u_host.enable_when_queued = plusarg_int("enable_when_queued", 1) != 0;
      u_host.u_mem.configure(latency, 0, plusarg_int("write_latency", 16), 0, 0);
      u_host.u_mem.set_fixed_latency(latency);
      u_mem.configure(latency, 0, plusarg_int("write_latency", 16), 0, 0);
      u_mem.set_stalls(0, backpressure, 0, 0, 0);
    end

    // Passes of the reset test: register rules, a run cut by reset, a full run
    enter_reset(RESET_CYCLES);
    for (int pass = reset_test ? 0 : 2; pass < 3; pass++) begin
      leave_reset();
      if (reset_test) check_reset_state();
      if (pass == 0) begin
        check_registers();
      end else begin
        $display("[%0d] running %0d jobs", cycle, u_host.desc0.size());
        fork
          begin
            fork
              u_host.run();
              status_loop(plusarg_int("status_every", 0));
            join_any
            disable fork;
          end
          if (pass == 1 && reset_kind != "") reset_at_point();
          else if (pass == 1) stop_mid_traffic();
        join
      end
      if (pass == 1) begin
        if (u_host.finished) note_error("reset test: the case ended before the reset point");
        $display(
            "[%0d] reset in mid-traffic: %0d LLR beats read, %0d host and %0d soft-buffer transfers outstanding, %0d entries taken",
            cycle, u_host.llr_beats_read, u_host.u_mem.outstanding(), u_mem.outstanding(),
            u_host.entries_seen);
      end
      if (pass < 2) begin
        enter_reset(RESET_MIN + int'(rng_draw(rng, 5)));
        u_mem.clear_statistics();
        u_host.u_mem.clear_statistics();
      end
    end
    $display("[%0d] all %0d expected jobs released", cycle, u_host.released);

    // Report the measurement first, so that a failing closing check keeps it
    report_intake();
    u_host.closing_checks(u_mem.read_errors + u_mem.write_errors > 0);
    u_host.check_packet_waits(core_end);
    check_repair();
    check_idle();
    if (u_mem.unwritten_beats > 0 && !write_faults)
      note_error($sformatf(
                 "%0d soft-buffer beats read that were never written", u_mem.unwritten_beats));
    if (u_host.u_mem.unwritten_beats > 0)
      note_error($sformatf(
                 "%0d host beats read that were never written", u_host.u_mem.unwritten_beats));
    if (break_name == "result_data") broken = u_host.corrupted;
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
