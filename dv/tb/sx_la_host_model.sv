// Lookaside host model

module sx_la_host_model #(
    parameter int SALT = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 irq,
          sx_apb_if.requester   apb,
          sx_axi_if.subordinate host
);
  import sx_tb_pkg::*;
  import sx_tb_case_pkg::*;

  typedef logic [LLR_BUS_W-1:0] beat_t;
  typedef logic [RES_W-1:0] res_beat_t;
  typedef logic [39:0] addr_t;

  // Ring registers and fields of the lookaside variant
  localparam logic [11:0] REG_RING_BASE_LO = 12'h060;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h064;
  localparam logic [11:0] REG_RING_SIZE = 12'h068;
  localparam logic [11:0] REG_RING_HEAD = 12'h06C;
  localparam logic [11:0] REG_RING_TAIL = 12'h070;
  localparam logic [11:0] REG_CPL_BASE_LO = 12'h074;
  localparam logic [11:0] REG_CPL_BASE_HI = 12'h078;
  localparam logic [11:0] REG_CPL_SIZE = 12'h07C;
  localparam logic [11:0] REG_CPL_HEAD = 12'h080;
  localparam logic [11:0] REG_CPL_TAIL = 12'h084;
  localparam int IRQ_DESC_ERROR = 6;
  localparam int IRQ_COMPLETION = 7;
  localparam int FLAG_SHORT = 8;
  localparam int FLAG_TRUNCATED = 17;
  localparam int FLAG_WRITE_ERROR = 18;
  localparam int ENTRY_TAG_LSB = 232;
  localparam int ENTRY_KIND_LSB = 248;
  localparam int TRAILER_EPOCH_LSB = 224;
  localparam int DESC_BYTES = 64;
  localparam int ENTRY_BYTES = 32;
  localparam int LLR_BEAT_BYTES = 64;

  // An entry written this soon after its packet's last beat was held by it
  localparam longint unsigned ENTRY_WAIT_CYCLES = 64;

  // A completion pause that looks for a failing sweep ends this long after it
  localparam longint unsigned PAUSE_AFTER_FAILURE = 4000;

  // Host memory map: each ring crosses a 4 KiB boundary after four entries
  localparam addr_t RING_BASE = 40'h01_0000_0F00;
  localparam addr_t CPL_BASE = 40'h01_0010_0F80;
  localparam addr_t LLR_BASE = 40'h02_0000_0000;
  localparam addr_t RESULT_BASE = 40'h03_0000_0000;
  localparam longint unsigned AREA_BYTES = 64'h1_0000_0000;

  sx_apb_bfm u_apb (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb)
  );

  sx_axi_mem_bfm #(
      .SALT    (SALT + 1),
      .ID_REUSE(1)
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (host)
  );

  // Case contents
  logic [11:0] config_addr[$];
  logic [31:0] config_data[$];
  logic [31:0] desc0[$];
  logic [31:0] desc1[$];
  logic [31:0] desc2[$];
  logic [31:0] desc3[$];
  beat_t llr_data[$];
  int llr_first[$];
  int llr_beats[$];
  res_beat_t exp_data[$];
  int exp_first[$];
  int exp_beats[$];
  string fault_kind[$];
  addr_t fault_addr[$];
  bit intake_jobs[int];

  // Lookaside settings of the case
  int ring_log2;
  int cpl_log2;
  bit hold_enable;
  int cpl_delay;
  int result_size_given[int];
  int llr_fault_job[$];
  int llr_fault_beat[$];
  int result_fault_job[$];
  int result_fault_beat[$];
  int desc_fault;
  int completion_fault;

  // Host memory layout per job
  addr_t llr_addr[$];
  addr_t result_addr[$];
  int result_size[$];
  bit result_write_fault[int];

  // Run state
  bit stop_request;
  bit stop_now;
  bit finished;
  bit ctrl_enable;
  logic [31:0] irq_enable;
  int produced;
  int head_count;
  int tail_seen;
  int entries_seen;
  int cpl_tail_count;
  int next_inst;
  int released;
  int commits;
  int rejects;
  int lost_entries;
  int lost_unresolved;
  bit lost_flag_pending;
  int lost_flags;
  int waiting_inst[$];
  int waiting_epoch[$];
  res_beat_t waiting_entry[$];
  bit job_released[int];

  // Ring entries in push order, each with the job it carries
  int inst_job[$];
  int submit[$];

  // Abort handling: a lane fault forced by the testbench lets the block
  // abort, and the host then resubmits the dropped and cancelled jobs
  bit lane_fault;
  bit produce_hold;
  bit abort_pending;
  int abort_oldest;
  int abort_newest;
  bit first_after_abort;
  int aborts;
  int cancels;
  int resend[$];
  int aborted_inst[$];
  bit cancel_expected[int];
  bit aborted_epoch[256];
  bit abort_waiting;
  int abort_wait_entries;

  // Descriptors written between an abort entry and ABORT_ACK (+abort_race=N,
  // up to N of them, +race_gap cycles apart at most), which come back cancelled
  int race_pushes;
  int race_gap;
  int race_pushed;

  // Repair status read after each ABORT_ACK
  bit repair_read;
  logic [31:0] repair_groups;
  logic [31:0] repair_status;

  // Ring entries whose JOB_STATUS word 0 is read after their result entry
  int status_inst[$];
  int last_commit;
  bit saw_result;
  bit saw_commit;
  bit sb_errors;
  longint unsigned now;
  longint unsigned rng;

  // Traffic seen on the host port, counted from reset
  int desc_read_count;
  int cpl_write_count;
  int llr_inst;
  int llr_beat;
  int read_inst[$];
  longint unsigned llr_start[int];
  longint unsigned llr_end[int];
  int unsigned llr_beats_read;

  // Each ring entry's packet read whole, and the first cycle of each result
  // entry's write, by ring entry, in the testbench's cycle count
  int llr_returned[int];
  longint unsigned llr_done[int];
  longint unsigned entry_write[int];
  longint unsigned result_first_write[int];
  int result_writes;
  bit aw_completion[$];
  longint unsigned aw_time[$];
  res_beat_t w_entry[$];
  longint unsigned w_time[$];
  bit w_in_burst;
  longint unsigned w_burst_start;

  // Ring entries seen queued by the RING_TAIL watch, and when
  bit watch_pushes;
  longint unsigned queued_at[int];
  int queued_seen;
  int expect_waits;
  int expect_reuses;
  int expect_reject_waits;
  int expect_handle_waits;
  int expect_full_abort;
  int expect_wait_entries;

  // Cycle at which each ring entry's descriptor was written, abort entries
  // taken from a full completion ring, and entries taken between abort
  // entries and ABORT_ACK
  longint unsigned written_at[int];
  int full_aborts;
  int wait_entries;

  // Descriptors written before the first abort entry, 0 for no limit
  int push_limit;

  // Completion entries held back: none taken until the packet of ring entry
  // cpl_hold_until has passed into the core (core_packets, counted by the
  // bench), at most cpl_hold_limit cycles, and none for cpl_pause cycles
  // after the first ABORT_ACK
  int cpl_hold_until;
  int cpl_hold_limit;
  int cpl_pause;
  int expect_window;
  int core_packets;
  bit cpl_hold_done;
  longint unsigned cpl_hold_end;
  bit paused;
  longint unsigned window_failure_at;
  int window_results;
  int window_written;

  // Final state and completion entry of each ring entry; STATE_ANY_FINAL
  // where the spec names no state (array failed, or the entry lost)
  localparam int STATE_ANY_FINAL = -1;
  int inst_final[int];
  res_beat_t inst_entry[int];

  // Jobs whose final result was compared with the model, and those whose
  // completion entry was lost to a write error
  bit job_compared[int];
  bit job_lost[int];

  // Descriptor junk written into the ignored fields
  bit junk;

  // Write every descriptor that fits at once, and queue every job of the case
  // before CTRL.ENABLE is set
  bit produce_whole;
  bit enable_when_queued;
  int job_epoch[int];

  // Negative run: change one payload byte of the first result buffer in
  // host memory before it is compared
  bit corrupt_result;
  bit corrupted;

  // Scripted runs: the steps of lookaside.txt write the descriptors and
  // CTRL.ENABLE in place of the free-running producer
  localparam int STATE_QUEUED = 1;
  localparam int STATE_RUNNING = 2;
  localparam longint unsigned STEP_LIMIT = 400000;
  string step_kind[$];
  int step_first[$];
  int step_second[$];
  bit scripted;
  bit enable_held;
  int held_first;
  int later_first[$];
  int later_second[$];
  int lowered_inst;
  int lowered_jobs;
  int lowered_low;
  int lowered_high;

  initial begin
    now = 0;
    rng = rng_seed(plusarg_int("seed", 1), SALT);
    junk = plusarg_int("junk", 1) != 0;
    produce_whole = 0;
    enable_when_queued = 0;
    lane_fault = 0;
    corrupt_result = 0;
    corrupted = 0;
    ring_log2 = 4;
    cpl_log2 = 4;
    race_pushes = plusarg_int("abort_race", 0);
    race_gap = plusarg_int("race_gap", 0);
    scripted = 0;
    clear();
  end

  always @(posedge clk) now++;

  function automatic logic [31:0] random_word();
    rng = rng_step(rng);
    return rng[63:32];
  endfunction

  function automatic int ring_size();
    return 1 << ring_log2;
  endfunction

  function automatic int cpl_size();
    return 1 << cpl_log2;
  endfunction

  // Forget the run, keep the loaded case
  function automatic void clear();
    stop_request = 0;
    stop_now = 0;
    finished = 0;
    ctrl_enable = 0;
    irq_enable = '0;
    produced = 0;
    head_count = 0;
    tail_seen = 0;
    entries_seen = 0;
    cpl_tail_count = 0;
    next_inst = 0;
    released = 0;
    commits = 0;
    rejects = 0;
    lost_entries = 0;
    lost_unresolved = 0;
    lost_flag_pending = 0;
    lost_flags = 0;
    waiting_inst.delete();
    waiting_epoch.delete();
    waiting_entry.delete();
    job_released.delete();
    job_epoch.delete();
    inst_job.delete();
    submit.delete();
    foreach (desc0[job]) submit.push_back(job);
    produce_hold = 0;
    abort_pending = 0;
    abort_oldest = 0;
    abort_newest = 0;
    first_after_abort = 0;
    aborts = 0;
    cancels = 0;
    resend.delete();
    aborted_inst.delete();
    cancel_expected.delete();
    foreach (aborted_epoch[e]) aborted_epoch[e] = 0;
    abort_waiting = 0;
    abort_wait_entries = 0;
    race_pushed = 0;
    repair_read = 0;
    repair_groups = '0;
    repair_status = '0;
    status_inst.delete();
    last_commit = -1;
    saw_result = 0;
    saw_commit = 0;
    sb_errors = 0;
    desc_read_count = 0;
    cpl_write_count = 0;
    llr_inst = 0;
    llr_beat = 0;
    read_inst.delete();
    llr_start.delete();
    llr_end.delete();
    llr_beats_read = 0;
    clear_port_history();
    queued_at.delete();
    queued_seen = 0;
    inst_final.delete();
    inst_entry.delete();
    written_at.delete();
    full_aborts = 0;
    wait_entries = 0;
    cpl_hold_done = 0;
    cpl_hold_end = 0;
    paused = 0;
    window_failure_at = 0;
    window_results = -1;
    window_written = 0;
    job_compared.delete();
    job_lost.delete();
    enable_held = scripted;
    held_first  = 0;
    later_first.delete();
    later_second.delete();
    lowered_inst = -1;
    lowered_jobs = 0;
    lowered_low  = 0;
    lowered_high = 0;
  endfunction

  // Forget the host port traffic
  function automatic void clear_port_history();
    llr_returned.delete();
    llr_done.delete();
    entry_write.delete();
    result_first_write.delete();
    result_writes = 0;
    aw_completion.delete();
    aw_time.delete();
    w_entry.delete();
    w_time.delete();
    w_in_burst = 0;
  endfunction

  // Jobs whose results the case expects; a descriptor error stops the rest
  function automatic int expected_jobs();
    return exp_first.size();
  endfunction

  // Ring entries the block queues: all written, or those before a failing descriptor
  function automatic int queued_count();
    return desc_fault >= 0 ? desc_fault : inst_job.size();
  endfunction

  // Case loading

  function automatic void load_settings(string dir);
    int fd;
    int number;
    string line;
    ring_log2 = 4;
    cpl_log2 = 4;
    hold_enable = 0;
    cpl_delay = 0;
    desc_fault = -1;
    completion_fault = -1;
    watch_pushes = 0;
    push_limit = 0;
    expect_waits = 0;
    expect_reuses = 0;
    expect_reject_waits = 0;
    expect_handle_waits = 0;
    expect_full_abort = 0;
    expect_wait_entries = 0;
    cpl_hold_until = -1;
    cpl_hold_limit = 50000;
    cpl_pause = 0;
    expect_window = 0;
    step_kind.delete();
    step_first.delete();
    step_second.delete();
    result_size_given.delete();
    llr_fault_job.delete();
    llr_fault_beat.delete();
    result_fault_job.delete();
    result_fault_beat.delete();
    fd = open_case_file(dir, "lookaside.txt", 1);
    number = 0;
    forever begin
      string key;
      string kind;
      int first;
      int second;
      int fields;
      if (fd == 0 || $fgets(line, fd) == 0) break;
      number++;
      if (skip_line(line)) continue;
      // The simulator's $sscanf counts no field when the line ends early, so each
      // form is scanned with its own field count
      if ($sscanf(line, "%s", key) != 1) begin
        note_error($sformatf("lookaside.txt line %0d not parsed", number));
        continue;
      end
      if (key == "host_fault") begin
        fields = $sscanf(line, "%s %s %d %d", key, kind, first, second);
        if (fields == 4 && kind == "llr") begin
          llr_fault_job.push_back(first);
          llr_fault_beat.push_back(second);
        end else if (fields == 4 && kind == "result") begin
          result_fault_job.push_back(first);
          result_fault_beat.push_back(second);
        end else if (fields == 4 && kind == "desc") begin
          desc_fault = first;
        end else if (fields == 4 && kind == "completion") begin
          completion_fault = first;
        end else begin
          note_error($sformatf("lookaside.txt line %0d not parsed", number));
        end
      end else if (key == "step") begin
        if ($sscanf(line, "%s %s %d %d", key, kind, first, second) == 4) begin
          step_kind.push_back(kind);
          step_first.push_back(first);
          step_second.push_back(second);
        end else begin
          note_error($sformatf("lookaside.txt line %0d not parsed", number));
        end
      end else if (key == "result_size") begin
        if ($sscanf(line, "%s %d %d", key, first, second) == 3) result_size_given[first] = second;
        else note_error($sformatf("lookaside.txt line %0d not parsed", number));
      end else begin
        fields = $sscanf(line, "%s %d", key, first);
        if (fields == 2 && key == "ring_log2") ring_log2 = first;
        else if (fields == 2 && key == "cpl_log2") cpl_log2 = first;
        else if (fields == 2 && key == "hold_enable") hold_enable = first != 0;
        else if (fields == 2 && key == "cpl_delay") cpl_delay = first;
        else if (fields == 2 && key == "push_limit") push_limit = first;
        else if (fields == 2 && key == "expect_waits") expect_waits = first;
        else if (fields == 2 && key == "expect_reuses") expect_reuses = first;
        else if (fields == 2 && key == "expect_reject_waits") expect_reject_waits = first;
        else if (fields == 2 && key == "expect_handle_waits") expect_handle_waits = first;
        else if (fields == 2 && key == "expect_full_abort") expect_full_abort = first;
        else if (fields == 2 && key == "expect_wait_entries") expect_wait_entries = first;
        else if (fields == 2 && key == "cpl_hold_until") cpl_hold_until = first;
        else if (fields == 2 && key == "cpl_hold_limit") cpl_hold_limit = first;
        else if (fields == 2 && key == "cpl_pause") cpl_pause = first;
        else if (fields == 2 && key == "expect_window") expect_window = first;
        else note_error($sformatf("lookaside.txt line %0d not parsed", number));
      end
    end
    if (fd != 0) $fclose(fd);

    // Ring sizes given on the command line replace the case's own
    void'($value$plusargs("ring_log2=%d", ring_log2));
    void'($value$plusargs("cpl_log2=%d", cpl_log2));
    void'($value$plusargs("push_limit=%d", push_limit));
    watch_pushes = expect_reuses > 0 || expect_handle_waits > 0;
    scripted = step_kind.size() > 0;
  endfunction

  function automatic void load_case(string dir);
    int fd;
    string line;
    case_beat_t wide_data[$];
    bit last_flags[$];
    intake_jobs.delete();
    read_config(dir, config_addr, config_data);
    read_jobs(dir, desc0, desc1, desc2, desc3);
    read_beats(dir, "llr.hex", LLR_BUS_W / 4, llr_data, last_flags, llr_first, llr_beats);
    read_beats(dir, "expected.hex", RES_W / 4, wide_data, last_flags, exp_first, exp_beats);
    exp_data.delete();
    foreach (wide_data[i]) exp_data.push_back(wide_data[i][RES_W-1:0]);
    read_faults(dir, fault_kind, fault_addr);
    load_settings(dir);
    if (llr_first.size() != desc0.size())
      note_error($sformatf("llr.hex holds %0d packets for %0d jobs", llr_first.size(), desc0.size()
                 ));
    if (exp_first.size() != (desc_fault >= 0 ? desc_fault : desc0.size()))
      note_error($sformatf(
                 "expected.hex holds %0d packets for %0d jobs", exp_first.size(), desc0.size()));

    // Intake jobs
    fd = open_case_file(dir, "meta.txt", 0);
    forever begin
      string word;
      string key;
      string name;
      int job;
      if (fd == 0 || $fgets(line, fd) == 0) break;
      if ($sscanf(line, "%s %d %s %s", word, job, key, name) != 4 || word != "job") continue;
      if (key == "intake") intake_jobs[job] = 1;
    end
    if (fd != 0) $fclose(fd);

    lay_out();
    $display(
        "case %s: %0d jobs, %0d expected, %0d LLR beats, rings of %0d and %0d entries, %0d host faults",
        dir, desc0.size(), exp_first.size(), llr_data.size(), ring_size(), cpl_size(),
        llr_fault_job.size() + result_fault_job.size() + (desc_fault >= 0));
    clear();
  endfunction

  // Place packets and result buffers, and map the regions of host memory
  function automatic void lay_out();
    addr_t llr_next;
    addr_t result_next;
    llr_addr.delete();
    result_addr.delete();
    result_size.delete();
    result_write_fault.delete();
    u_mem.clear_regions();
    u_mem.clear_faults();

    // Packets start at random beats so that bursts meet 4 KiB boundaries
    llr_next = LLR_BASE;
    result_next = RESULT_BASE;
    foreach (desc0[job]) begin
      int beats;
      llr_next += addr_t'(rng_draw(rng, 64)) * LLR_BEAT_BYTES;

      // Start a faulted packet on a 1 KiB boundary, where its bursts start
      if (llr_faulted(job)) llr_next = (llr_next + addr_t'(1023)) & ~addr_t'(1023);
      llr_addr.push_back(llr_next);
      llr_next += addr_t'(llr_beats[job]) * LLR_BEAT_BYTES;

      // Every other buffer starts in the upper half of a beat
      beats = job < exp_beats.size() ? exp_beats[job] : 4;
      result_size.push_back(result_size_given.exists(job
                            ) ? result_size_given[job] : beats * ENTRY_BYTES);
      result_next += addr_t'(job % 2) * ENTRY_BYTES;
      result_addr.push_back(result_next);
      result_next += addr_t'(result_size[job]) + 2 * LLR_BEAT_BYTES;
      result_next = (result_next + 63) & ~addr_t'(63);
    end
    u_mem.add_region("ring", RING_BASE, longint'(DESC_BYTES) << ring_log2, 1, 0);
    u_mem.add_region("completions", CPL_BASE, longint'(ENTRY_BYTES) << cpl_log2, 0, 1);
    u_mem.add_region("llr", LLR_BASE, AREA_BYTES, 1, 0);
    u_mem.add_region("results", RESULT_BASE, AREA_BYTES, 0, 1);

    // Host faults
    foreach (llr_fault_job[i])
    u_mem.add_read_beat_fault(
        llr_addr[llr_fault_job[i]] + addr_t'(llr_fault_beat[i]) * LLR_BEAT_BYTES);
    foreach (result_fault_job[i]) begin
      u_mem.add_write_beat_fault(
          result_addr[result_fault_job[i]] + addr_t'(result_fault_beat[i]) * ENTRY_BYTES);
      result_write_fault[result_fault_job[i]] = 1;
    end
    if (desc_fault >= 0)
      u_mem.add_read_beat_fault(RING_BASE + addr_t'(desc_fault % ring_size()) * DESC_BYTES);
    if (completion_fault >= 0)
      u_mem.add_write_beat_fault(CPL_BASE + addr_t'(completion_fault % cpl_size()) * ENTRY_BYTES);
  endfunction

  // Fill host memory for a pass: packets in, result buffers and rings erased
  function automatic void prepare_memory();
    foreach (desc0[job]) begin
      for (int b = 0; b < llr_beats[job]; b++)
      u_mem.poke(llr_addr[job] + addr_t'(b) * LLR_BEAT_BYTES, llr_data[llr_first[job]+b]);
      u_mem.erase(result_addr[job] - ENTRY_BYTES, longint'(result_size[job]) + 4 * ENTRY_BYTES);
    end
    u_mem.erase(RING_BASE, longint'(DESC_BYTES) << ring_log2);
    u_mem.erase(CPL_BASE, longint'(ENTRY_BYTES) << cpl_log2);
  endfunction

  // 32-byte views of host memory
  function automatic res_beat_t peek_entry(addr_t address);
    beat_t beat;
    beat = u_mem.peek(address);
    return address[5] ? beat[511:256] : beat[255:0];
  endfunction

  function automatic res_beat_t fill_entry(addr_t address);
    beat_t beat;
    beat = u_mem.fill_pattern(address >> 6);
    return address[5] ? beat[511:256] : beat[255:0];
  endfunction

  function automatic bit entry_written(addr_t address);
    return u_mem.written(address) && peek_entry(address) != fill_entry(address);
  endfunction

  // Configuration, rings and interrupt enables, then CTRL.ENABLE
  task automatic apply_config();
    bit ctrl_written;
    ctrl_written = 0;
    foreach (config_addr[i]) begin
      if (config_addr[i] == REG_CTRL) begin
        ctrl_written = 1;
        if (hold_enable || enable_when_queued || scripted) continue;
      end
      u_apb.write_expect(config_addr[i], config_data[i], 0);
      if (config_addr[i] == REG_IRQ_ENABLE) irq_enable = config_data[i];
    end
    u_apb.write_expect(REG_RING_BASE_LO, RING_BASE[31:0], 0);
    u_apb.write_expect(REG_RING_BASE_HI, 32'(RING_BASE[39:32]), 0);
    u_apb.write_expect(REG_RING_SIZE, 32'(ring_log2), 0);
    u_apb.write_expect(REG_CPL_BASE_LO, CPL_BASE[31:0], 0);
    u_apb.write_expect(REG_CPL_BASE_HI, 32'(CPL_BASE[39:32]), 0);
    u_apb.write_expect(REG_CPL_SIZE, 32'(cpl_log2), 0);
    irq_enable[IRQ_COMPLETION] = 1;
    u_apb.write_expect(REG_IRQ_ENABLE, irq_enable, 0);
    ctrl_enable = !scripted;
    if (!hold_enable && !enable_when_queued && !scripted && !ctrl_written)
      u_apb.write_expect(REG_CTRL, 32'h1 << CTRL_ENABLE, 0);
  endtask

  // Descriptor of a job, with junk in every ignored field
  function automatic beat_t descriptor(int job);
    beat_t beat;
    logic [63:0] llr_word;
    logic [63:0] result_word;
    beat = '0;
    if (junk) for (int i = 0; i < LLR_BUS_W / 32; i++) beat[32*i+:32] = random_word();
    llr_word = 64'(llr_addr[job]);
    result_word = 64'(result_addr[job]);
    if (junk) begin
      llr_word[63:40] = 24'(rng_draw(rng, 1 << 24));
      llr_word[5:0] = 6'(rng_draw(rng, 64));
      result_word[63:40] = 24'(rng_draw(rng, 1 << 24));
      result_word[4:0] = 5'(rng_draw(rng, 32));
    end
    beat[31:0] = desc0[job];
    beat[63:32] = desc1[job];
    beat[95:64] = desc2[job];
    beat[127:96] = desc3[job];
    beat[191:128] = llr_word;
    beat[255:192] = result_word;
    beat[287:256] = 32'(result_size[job]);
    return beat;
  endfunction

  // Write descriptors while the ring has room, then advance RING_HEAD
  task automatic produce_loop();
    int modulus;
    modulus = 2 << ring_log2;
    forever begin
      logic [31:0] tail;
      int free;
      int count;
      if (submit.size() == 0 || produce_hold) begin
        @(posedge clk);
        continue;
      end
      u_apb.read_ok(REG_RING_TAIL, tail);
      tail_seen += (int'(tail) - tail_seen % modulus + modulus) % modulus;
      if (tail_seen > head_count)
        note_error($sformatf("RING_TAIL %0d passes RING_HEAD %0d", tail, head_count % modulus));

      // An abort entry taken during the read holds the ring
      if (produce_hold) continue;
      free  = ring_size() - (head_count - tail_seen);
      count = free;
      if (count > submit.size()) count = submit.size();
      if (push_limit > 0 && aborts == 0 && count > push_limit - produced)
        count = push_limit - produced;
      if (count > 1 && !produce_whole && rng_draw(rng, 2) == 0)
        count = 1 + int'(rng_draw(rng, count));
      if (count > 0) begin
        for (int i = 0; i < count; i++) begin
          written_at[produced+i] = now;
          inst_job.push_back(submit.pop_front());
          u_mem.poke(RING_BASE + addr_t'((produced + i) % ring_size()) * DESC_BYTES, descriptor(
                     inst_job[produced+i]));
        end
        produced += count;
        head_count = produced;
        u_apb.write_expect(REG_RING_HEAD, 32'(head_count % modulus), 0);
      end
      repeat (10 + rng_draw(rng, 60)) @(posedge clk);
    end
  endtask

  // A job with a failing LLR burst
  function automatic bit llr_faulted(int job);
    foreach (llr_fault_job[i]) if (llr_fault_job[i] == job) return 1;
    return 0;
  endfunction

  // Expected trailer: a decoded job with a failing LLR burst is marked short
  function automatic res_beat_t expected_trailer(int job);
    res_beat_t trailer;
    trailer = exp_data[exp_first[job]+exp_beats[job]-1];
    if (llr_faulted(job) && trailer[1:0] == 2'(OUTCOME_DECODED)) trailer[FLAG_SHORT] = 1'b1;
    return trailer;
  endfunction

  // Expected completion entry of a result
  function automatic res_beat_t expected_entry(int job);
    res_beat_t entry;
    entry = expected_trailer(job);
    entry[FLAG_TRUNCATED] = exp_beats[job] * ENTRY_BYTES > result_size[job];
    entry[FLAG_WRITE_ERROR] = result_write_fault.exists(job);
    entry[ENTRY_TAG_LSB+:16] = desc3[job][31:16];
    entry[ENTRY_KIND_LSB+:4] = 4'(KIND_RESULT);
    return entry;
  endfunction

  // Compare a result buffer and its completion entry with the expected packet
  function automatic void check_result(int inst, res_beat_t entry);
    int job;
    res_beat_t expected;
    res_beat_t mask;
    int keep;
    addr_t start;
    addr_t after;
    job = inst_job[inst];
    if (job_compared.exists(job)) note_error($sformatf("job %0d compared twice", job));
    job_compared[job] = 1;
    expected = expected_entry(job);
    mask = '1;
    mask[TRAILER_EPOCH_LSB+:8] = '0;
    if ((entry & mask) != (expected & mask)) begin
      note_error($sformatf(
                 "job %0d completion entry expected %h got %h", job, expected & mask, entry & mask
                 ));
      return;
    end
    keep = result_size[job] / ENTRY_BYTES;
    if (keep > exp_beats[job]) keep = exp_beats[job];
    start = result_addr[job];
    if (corrupt_result && !corrupted && keep > 2) begin
      beat_t beat;
      beat = u_mem.peek(start + ENTRY_BYTES);
      beat[(start[5]?0 : 256)+3] ^= 1'b1;
      u_mem.poke(start + ENTRY_BYTES, beat);
      corrupted = 1;
    end
    for (int b = 0; b < keep; b++) begin
      res_beat_t got;
      addr_t address;
      address = start + addr_t'(b) * ENTRY_BYTES;
      expected = (b == exp_beats[job] - 1) ? expected_trailer(job) : exp_data[exp_first[job]+b];
      got = peek_entry(address);
      mask = result_mask(b, exp_beats[job]);

      // A faulted write leaves its 64-byte beat undefined
      if (result_write_fault.exists(job)) begin
        bit faulted;
        faulted = 0;
        foreach (result_fault_job[i])
        if (result_fault_job[i] == job
              && ((start + addr_t'(result_fault_beat[i]) * ENTRY_BYTES) >> 6) == (address >> 6))
          faulted = 1;
        if (faulted) continue;
      end
      if ((got & mask) != (expected & mask)) begin
        note_error($sformatf(
                   "job %0d result beat %0d expected %h got %h", job, b, expected & mask, got & mask
                   ));
        return;
      end
      if (b == 0 && got[12:8] != 5'(inst))
        note_error($sformatf(
                   "job %0d result carries handle %0d, queued as %0d", job, got[12:8], inst % JOBS
                   ));
    end

    // No byte written around the buffer's written beats
    if (start[5] && entry_written(start - ENTRY_BYTES))
      note_error($sformatf("job %0d: the 32 bytes before the result buffer were written", job));
    after = start + addr_t'(keep) * ENTRY_BYTES;
    if (entry_written(
            after
        ) || entry_written(
            after + ENTRY_BYTES
        ) || entry_written(
            after + 2 * ENTRY_BYTES
        ))
      note_error($sformatf(
                 "job %0d: bytes written past beat %0d of its result buffer of %0d bytes",
                 job,
                 keep,
                 result_size[job]
                 ));
  endfunction

  // The packet of a cancelled job in its result buffer: a header with no
  // payload, then the trailer of its completion entry
  function automatic void check_cancelled_buffer(int inst, res_beat_t entry);
    int job;
    res_beat_t header;
    res_beat_t trailer;
    res_beat_t expected;
    job = inst_job[inst];
    if (result_size[job] < 2 * ENTRY_BYTES) return;
    header = peek_entry(result_addr[job]);
    trailer = peek_entry(result_addr[job] + ENTRY_BYTES);
    expected = '0;
    expected[3:0] = 4'(KIND_RESULT);
    expected[12:8] = 5'(inst % JOBS);
    expected[23:16] = header[23:16];
    expected[47:32] = desc3[job][31:16];
    expected[55:48] = desc3[job][7:0];
    if (header != expected)
      note_error($sformatf(
                 "cancelled job %0d result header expected %h got %h (epoch not compared)",
                 job,
                 expected,
                 header
                 ));
    expected = entry;
    expected[255:ENTRY_TAG_LSB] = '0;
    expected[FLAG_WRITE_ERROR:FLAG_TRUNCATED] = '0;
    if (trailer != expected)
      note_error($sformatf(
                 "cancelled job %0d result trailer expected %h got %h", job, expected, trailer));
  endfunction

  function automatic void release_job(int job, int epoch);
    if (job_released.exists(job)) begin
      note_error($sformatf("job %0d released twice", job));
      return;
    end
    job_released[job] = 1;
    released++;
    $display("[%0d] job %0d released, epoch %0d", now, job, epoch);
  endfunction

  // Abort entry: drop the results of the aborted epochs, expect every ring
  // entry without a result to come back cancelled, and hold the ring
  function automatic void take_abort(res_beat_t entry);
    int kept_inst[$];
    int kept_epoch[$];
    res_beat_t kept_entry[$];
    int dropped[$];
    if (abort_waiting) begin
      note_error($sformatf("abort entry %h while an abort awaits ABORT_ACK", entry));
      return;
    end
    abort_newest = int'(entry[23:16]);
    abort_oldest = int'(entry[39:32]);
    if (!lane_fault) begin
      note_error($sformatf(
                 "abort entry for epochs %0d to %0d with no lane fault", abort_oldest, abort_newest
                 ));
      return;
    end
    if (entry[255:224] != {4'd0, 4'(KIND_ABORT), 24'd0} || entry[223:40] != '0
        || entry[31:24] != '0 || entry[15:4] != '0)
      note_error($sformatf("abort entry %h has nonzero reserved bits", entry));
    aborts++;
    $display("[%0d] abort epochs %0d to %0d", now, abort_oldest, abort_newest);

    // A job cancelled by an earlier abort has its result entry ahead of this one
    for (int inst = next_inst; inst < inst_job.size(); inst++) begin
      if (cancel_expected.exists(inst))
        note_error($sformatf(
                   "abort entry of epochs %0d to %0d ahead of the result entry of ring entry %0d (job %0d), cancelled by an earlier abort",
                   abort_oldest,
                   abort_newest,
                   inst,
                   inst_job[inst]
                   ));
    end
    for (int e = abort_oldest;; e = (e + 1) % 256) begin
      aborted_epoch[e] = 1;
      if (e == abort_newest) break;
    end

    // Results of the aborted epochs are dropped; none may be older
    foreach (waiting_inst[i]) begin
      if (8'(waiting_epoch[i] - abort_oldest) > 8'(abort_newest - abort_oldest)) begin
        note_error($sformatf(
                   "abort of epochs %0d to %0d leaves job %0d of epoch %0d uncommitted",
                   abort_oldest,
                   abort_newest,
                   inst_job[waiting_inst[i]],
                   waiting_epoch[i]
                   ));
        kept_inst.push_back(waiting_inst[i]);
        kept_epoch.push_back(waiting_epoch[i]);
        kept_entry.push_back(waiting_entry[i]);
      end else begin
        dropped.push_back(waiting_inst[i]);
        aborted_inst.push_back(waiting_inst[i]);
        inst_final[waiting_inst[i]] = STATE_ABORTED;
        $display("[%0d] job %0d of aborted epoch %0d dropped", now, inst_job[waiting_inst[i]],
                 waiting_epoch[i]);
      end
    end
    waiting_inst  = kept_inst;
    waiting_epoch = kept_epoch;
    waiting_entry = kept_entry;

    // Every ring entry written so far without a result is cancelled
    produce_hold  = 1;
    for (int inst = next_inst; inst < inst_job.size(); inst++) begin
      cancel_expected[inst] = 1;
      dropped.push_back(inst);
    end
    dropped.sort();
    foreach (dropped[i]) resend.push_back(inst_job[dropped[i]]);
    abort_pending = 1;
  endfunction

  // After an abort entry: check the status registers, wait until the block
  // has queued every written descriptor, acknowledge and resubmit. Entries are
  // taken throughout the wait, because the block queues the last descriptors
  // only once cancelled jobs free their handles, and it writes no entry into
  // a full completion ring.
  task automatic acknowledge_abort();
    logic [31:0] value;
    int modulus;
    modulus = 2 << ring_log2;
    abort_pending = 0;
    abort_waiting = 1;
    abort_wait_entries = 0;

    // Aborted jobs keep STATE aborted until their handles are pushed again
    foreach (aborted_inst[i]) begin
      int inst;
      inst = aborted_inst[i];
      if (inst_job.size() - inst > JOBS) continue;
      u_apb.read_ok(REG_JOB_STATUS + 12'(32 * (inst % JOBS)), value);
      if (int'(value[2:0]) != STATE_ABORTED)
        note_error($sformatf(
                   "job %0d of an aborted epoch: JOB_STATUS word 0 0x%h, expected STATE %0d",
                   inst_job[inst],
                   value,
                   STATE_ABORTED
                   ));
    end
    aborted_inst.delete();
    u_apb.read_ok(REG_STATUS, value);
    if (!value[STATUS_ABORT_WAIT])
      note_error($sformatf("STATUS 0x%h after an abort entry, ABORT_PENDING clear", value));
    u_apb.read_ok(REG_SWEEP_COUNT, value);
    if (value[31:16] == 0) note_error("abort entry with no failing sweep in SWEEP_COUNT");

    // Write a few more descriptors, which are queued before the acknowledge
    if (race_pushes > 0) race_push();

    // Descriptors written before ABORT_ACK are queued, and so cancelled
    forever begin
      u_apb.read_ok(REG_RING_TAIL, value);
      if (int'(value) == head_count % modulus) break;
      take_pending_entries(abort_wait_entries);
      repeat (16) @(posedge clk);
    end
    u_apb.write_expect(REG_CTRL, (32'(ctrl_enable) << CTRL_ENABLE) | (32'h1 << CTRL_ABORT_ACK), 0);
    u_apb.read_ok(REG_STATUS, value);
    if (value[STATUS_ABORT_WAIT])
      note_error($sformatf("STATUS 0x%h after ABORT_ACK, ABORT_PENDING set", value));
    repair_status = value;
    u_apb.read_ok(REG_FAILED_GROUPS, repair_groups);
    repair_read = 1;
    $display("[%0d] ABORT_ACK written, %0d jobs to resubmit, %0d entries taken while waiting", now,
             resend.size(), abort_wait_entries);
    for (int i = resend.size() - 1; i >= 0; i--) submit.push_front(resend[i]);
    resend.delete();
    wait_entries += abort_wait_entries;
    first_after_abort = 1;
    abort_waiting = 0;
    produce_hold = 0;
  endtask

  // Wait a number of cycles, taking completion entries meanwhile
  task automatic wait_taking(int cycles);
    int taken;
    taken = 0;
    while (cycles > 0) begin
      int step;
      step = cycles < 16 ? cycles : 16;
      repeat (step) @(posedge clk);
      cycles -= step;
      take_pending_entries(taken);
    end
    abort_wait_entries += taken;
  endtask

  // Descriptors written between the abort entry and ABORT_ACK: each is queued
  // before the acknowledge, so it comes back cancelled and is written again
  task automatic race_push();
    int count;
    int modulus;
    modulus = 2 << ring_log2;
    count   = 1 + int'(rng_draw(rng, race_pushes));
    for (int i = 0; i < count && submit.size() > 0; i++) begin
      logic [31:0] tail;
      int inst;
      wait_taking(int'(rng_draw(rng, race_gap + 1)));
      u_apb.read_ok(REG_RING_TAIL, tail);
      tail_seen += (int'(tail) - tail_seen % modulus + modulus) % modulus;
      if (head_count - tail_seen >= ring_size()) break;
      inst = produced;
      written_at[inst] = now;
      inst_job.push_back(submit.pop_front());
      u_mem.poke(RING_BASE + addr_t'(inst % ring_size()) * DESC_BYTES, descriptor(inst_job[inst]));
      produced++;
      head_count = produced;
      u_apb.write_expect(REG_RING_HEAD, 32'(head_count % modulus), 0);
      cancel_expected[inst] = 1;
      resend.push_back(inst_job[inst]);
      race_pushed++;
      $display("[%0d] job %0d written as ring entry %0d before ABORT_ACK", now, inst_job[inst],
               inst);
    end
    wait_taking(int'(rng_draw(rng, race_gap + 1)));
  endtask

  // JOB_STATUS word 0 of the jobs of an LLR fault case: a decoded job whose
  // packet met a read error shows the LLR read error (bit 21) and the short
  // packet (bit 16), and every other job shows no LLR read error
  task automatic check_llr_status();
    while (status_inst.size() > 0) begin
      logic [31:0] value;
      int inst;
      int job;
      bit decoded;
      inst = status_inst.pop_front();
      job  = inst_job[inst];
      if (inst_job.size() - inst > JOBS) continue;
      u_apb.read_ok(REG_JOB_STATUS + 12'(32 * (inst % JOBS)), value);
      decoded = int'(value[2:0]) inside {2, 3, 4, 5};
      if (llr_faulted(job) && decoded && (!value[21] || !value[16]))
        note_error($sformatf(
                   "job %0d with an LLR read error: JOB_STATUS word 0 0x%h, expected bits 21 and 16 set",
                   job,
                   value
                   ));
      if ((!llr_faulted(job) || !decoded) && value[21])
        note_error($sformatf("job %0d: JOB_STATUS word 0 0x%h shows an LLR read error", job, value
                   ));
    end
  endtask

  // Handle one completion entry
  function automatic void take_entry(res_beat_t entry);
    int kind;
    int epoch;
    kind  = int'(entry[ENTRY_KIND_LSB+:4]);
    epoch = int'(entry[23:16]);

    // An entry whose write answered SLVERR is not in memory; the next result
    // entry written after that response carries the write-error flag
    if (completion_fault >= 0 && entries_seen < cpl_size()
        && ((CPL_BASE + addr_t'(entries_seen) * ENTRY_BYTES) >> 6)
        == ((CPL_BASE + addr_t'(completion_fault % cpl_size()) * ENTRY_BYTES) >> 6)) begin
      $display("[%0d] completion entry %0d lost to its write error", now, entries_seen);
      entries_seen++;
      lost_entries++;
      lost_unresolved++;
      lost_flag_pending = 1;
      return;
    end
    entries_seen++;
    case (kind)
      KIND_RESULT: begin
        int inst;
        int job;
        int outcome;
        inst = next_inst++;
        saw_result = 1;

        // Results whose entries were lost
        while (lost_unresolved > 0 && inst < queued_count()
               && entry[ENTRY_TAG_LSB+:16] != desc3[inst_job[inst]][31:16]) begin
          $display("[%0d] job %0d: its completion entry was lost", now, inst_job[inst]);
          job_lost[inst_job[inst]] = 1;
          inst_final[inst] = STATE_ANY_FINAL;
          release_job(inst_job[inst], -1);
          inst = next_inst++;
          lost_unresolved--;
        end
        if (inst >= queued_count()) begin
          note_error($sformatf(
                     "completion of a result with no job expected (entry %0d)", entries_seen - 1));
          return;
        end
        job = inst_job[inst];
        outcome = int'(entry[1:0]);
        job_epoch[job] = int'(entry[TRAILER_EPOCH_LSB+:8]);
        if (llr_fault_job.size() > 0) status_inst.push_back(inst);
        $display("[%0d] result entry of job %0d, outcome %0d, epoch %0d", now, job, outcome,
                 entry[TRAILER_EPOCH_LSB+:8]);
        if (lost_flag_pending && entry[FLAG_WRITE_ERROR] && !result_write_fault.exists(job)) begin
          lost_flag_pending = 0;
          lost_flags++;
          entry[FLAG_WRITE_ERROR] = 0;
        end
        if (entry[ENTRY_TAG_LSB+:16] != desc3[job][31:16]) begin
          note_error($sformatf(
                     "result entry carries tag 0x%h, expected job %0d with tag 0x%h",
                     entry[ENTRY_TAG_LSB+:16],
                     job,
                     desc3[job][31:16]
                     ));
          return;
        end

        // Ring entries queued when an abort entry arrived come back cancelled
        if (cancel_expected.exists(inst)) begin
          if (outcome != OUTCOME_CANCELLED)
            note_error(
                $sformatf(
                "job %0d queued before ABORT_ACK returned outcome %0d, not cancelled", job, outcome
                ));
          else if (entry[15:4] != '0 || entry[16] || entry[TRAILER_EPOCH_LSB-1:32] != '0)
            note_error($sformatf("cancelled job %0d entry %h carries decoding results", job, entry
                       ));
          else check_cancelled_buffer(inst, entry);
          inst_final[inst] = STATE_CANCELLED;
          inst_entry[inst] = entry;
          cancels++;
          $display("[%0d] job %0d cancelled, ring entry %0d", now, job, inst);
          return;
        end
        if (outcome == OUTCOME_CANCELLED) begin
          note_error($sformatf("job %0d cancelled with no abort entry", job));
          return;
        end
        if (outcome == OUTCOME_DECODED) begin
          int result_epoch;
          result_epoch = int'(entry[TRAILER_EPOCH_LSB+:8]);
          if (first_after_abort && result_epoch != (abort_newest + 1) % 256)
            note_error($sformatf(
                       "first epoch after the abort of epochs %0d to %0d is %0d",
                       abort_oldest,
                       abort_newest,
                       result_epoch
                       ));
          first_after_abort = 0;
          if (aborted_epoch[result_epoch])
            note_error($sformatf(
                       "decoded result of job %0d in aborted epoch %0d after its abort entry",
                       job,
                       result_epoch
                       ));

          // A decoded result of an epoch that may still abort is compared at its commit
          if (!lane_fault) check_result(inst, entry);
          inst_entry[inst] = entry;
          waiting_inst.push_back(inst);
          waiting_epoch.push_back(result_epoch);
          waiting_entry.push_back(entry);
          if (result_epoch == last_commit)
            note_error($sformatf("job %0d result in epoch %0d after its commit", job, last_commit));
        end else begin
          check_result(inst, entry);
          if (outcome == OUTCOME_REJECTED) begin
            rejects++;
            inst_final[inst] = STATE_REJECTED;
            inst_entry[inst] = entry;
          end else begin
            inst_final[inst] = STATE_ANY_FINAL;
          end
          release_job(job, -1);
        end
      end
      KIND_COMMIT: begin
        int kept_inst[$];
        int kept_epoch[$];
        res_beat_t kept_entry[$];
        bit found;
        bit older_released;
        found = 0;
        older_released = 0;
        saw_commit = 1;
        commits++;
        if (entry[255:224] != {4'd0, 4'(KIND_COMMIT), 24'd0} || entry[223:24] != '0)
          note_error($sformatf("commit entry %h has nonzero reserved bits", entry));
        if (aborted_epoch[epoch])
          note_error($sformatf("commit entry names aborted epoch %0d", epoch));
        foreach (waiting_inst[i]) begin
          if (waiting_epoch[i] == epoch || (!found && lost_unresolved > 0)) begin
            // An older epoch released here had its commit entry lost
            if (lane_fault) check_result(waiting_inst[i], waiting_entry[i]);
            release_job(inst_job[waiting_inst[i]], waiting_epoch[i]);
            inst_final[waiting_inst[i]] = STATE_COMMITTED;
            if (waiting_epoch[i] == epoch) found = 1;
            else older_released = 1;
          end else begin
            if (!found)
              note_error($sformatf(
                         "commit of epoch %0d before older epoch %0d", epoch, waiting_epoch[i]));
            kept_inst.push_back(waiting_inst[i]);
            kept_epoch.push_back(waiting_epoch[i]);
            kept_entry.push_back(waiting_entry[i]);
          end
        end
        waiting_inst  = kept_inst;
        waiting_epoch = kept_epoch;
        waiting_entry = kept_entry;
        if (older_released) lost_unresolved--;
        last_commit = epoch;
        $display("[%0d] commit epoch %0d", now, epoch);
      end
      KIND_ABORT: take_abort(entry);
      default: note_error($sformatf("completion entry of unknown kind %0d: %h", kind, entry));
    endcase
  endfunction

  // Take every entry up to CPL_HEAD, then advance CPL_TAIL
  task automatic take_pending_entries(inout int taken);
    logic [31:0] head;
    int pending;
    int modulus;
    modulus = 2 << cpl_log2;
    u_apb.read_ok(REG_CPL_HEAD, head);
    pending = (int'(head) - cpl_tail_count % modulus + modulus) % modulus;
    check_pending(head, pending);
    if (pending == 0) return;
    for (int i = 0; i < pending; i++) begin
      int aborts_before;
      aborts_before = aborts;
      take_entry(peek_entry(CPL_BASE + addr_t'((cpl_tail_count + i) % cpl_size()) * ENTRY_BYTES));
      if (aborts != aborts_before && pending == cpl_size()) begin
        full_aborts++;
        $display("[%0d] abort entry taken from a full completion ring", now);
      end
    end
    cpl_tail_count += pending;
    taken += pending;
    u_apb.write_expect(REG_CPL_TAIL, 32'(cpl_tail_count % modulus), 0);
    check_llr_status();
  endtask

  function automatic void check_pending(logic [31:0] head, int pending);
    if (pending > cpl_size())
      note_error($sformatf(
                 "CPL_HEAD %0d is %0d entries ahead of CPL_TAIL %0d",
                 head,
                 pending,
                 cpl_tail_count % (2 << cpl_log2)
                 ));
  endfunction

  // Read completion entries up to CPL_HEAD, then advance CPL_TAIL
  task automatic consume_loop();
    int modulus;
    int taken;
    longint unsigned first_pending;
    modulus = 2 << cpl_log2;
    first_pending = 0;
    taken = 0;
    forever begin
      logic [31:0] head;
      int pending;
      repeat (8 + rng_draw(rng, 40)) @(posedge clk);
      if (cpl_hold_until >= 0 && !cpl_hold_done) hold_completions();

      // A slow host drains a full ring only after a delay, and a ring that
      // is not full after four times that delay, so that the last entries of
      // a run are taken too
      if (cpl_delay > 0) begin
        u_apb.read_ok(REG_CPL_HEAD, head);
        pending = (int'(head) - cpl_tail_count % modulus + modulus) % modulus;
        check_pending(head, pending);
        if (pending == 0) continue;
        if (first_pending == 0) first_pending = now;
        if (now - first_pending < longint'(cpl_delay)) continue;
        if (pending < cpl_size() && now - first_pending < 4 * longint'(cpl_delay)) continue;
        first_pending = 0;
      end
      take_pending_entries(taken);
      if (abort_pending) begin
        acknowledge_abort();
        if (cpl_pause > 0 && !paused) pause_completions();
      end
      if (released == expected_jobs() && waiting_inst.size() == 0 && submit.size() == 0)
        finished = 1;
    end
  endtask

  // Take no entry until the packet of ring entry cpl_hold_until has passed
  // into the core. The completion ring must then be full, so that the core's
  // output was held while the packet streamed in.
  task automatic hold_completions();
    logic [31:0] head;
    int pending;
    longint unsigned start;
    start = now;
    $display(
        "[%0d] taking no completion entries until the packet of ring entry %0d has passed into the core",
        now, cpl_hold_until);
    while (core_packets <= cpl_hold_until && now - start < longint'(cpl_hold_limit)) @(posedge clk);
    cpl_hold_done = 1;
    cpl_hold_end  = now;
    if (core_packets <= cpl_hold_until) begin
      note_error($sformatf(
                 "hang: the packet of ring entry %0d has not passed into the core %0d cycles into the completion hold, %0d packets passed",
                 cpl_hold_until,
                 now - start,
                 core_packets
                 ));
      return;
    end
    u_apb.read_ok(REG_CPL_HEAD, head);
    pending = (int'(head) - cpl_tail_count % (2 << cpl_log2) + (2 << cpl_log2)) % (2 << cpl_log2);
    $display(
        "[%0d] packet of ring entry %0d passed into the core after %0d cycles with %0d of %0d completion entries untaken",
        now, cpl_hold_until, now - start, pending, cpl_size());
    if (pending != cpl_size())
      note_error($sformatf(
                 "%0d of %0d completion entries untaken when the packet of ring entry %0d passed into the core, expected a full ring",
                 pending,
                 cpl_size(),
                 cpl_hold_until
                 ));
  endtask

  // Take no entry for cpl_pause cycles after the first ABORT_ACK, or until
  // PAUSE_AFTER_FAILURE cycles after a failing sweep, and poll SWEEP_COUNT.
  // At the first failing sweep, count the jobs cancelled by the
  // first abort whose result entries have not been written. At most eight
  // packets wait for their entries outside the core, so nine or more show a
  // cancelled result still in the core when the sweep failed.
  task automatic pause_completions();
    logic [31:0] count;
    int failures_before;
    longint unsigned start;
    paused = 1;
    start  = now;
    u_apb.read_ok(REG_SWEEP_COUNT, count);
    failures_before = int'(count[31:16]);
    $display("[%0d] taking no completion entries for %0d cycles", now, cpl_pause);
    while (now - start < longint'(cpl_pause)) begin
      repeat (32) @(posedge clk);
      if (window_failure_at != 0) begin
        if (now - window_failure_at >= PAUSE_AFTER_FAILURE) break;
        continue;
      end
      u_apb.read_ok(REG_SWEEP_COUNT, count);
      if (int'(count[31:16]) > failures_before) begin
        window_failure_at = now;
        window_results = 0;
        window_written = 0;
        foreach (cancel_expected[inst]) begin
          if (entry_write.exists(inst)) continue;
          window_results++;
          if (result_first_write.exists(inst_job[inst])) window_written++;
        end
        $display(
            "[%0d] failing sweep seen in the pause, %0d cancelled results without an entry, %0d of them written to their result buffers",
            now, window_results, window_written);
      end
    end
    $display("[%0d] taking completion entries again", now);
  endtask

  // Every job of the case queued with CTRL.ENABLE clear, then enabled, so that
  // the jobs start as back to back as the inline MAC pushes them
  task automatic enable_loop();
    logic [31:0] tail;
    int modulus;
    modulus = 2 << ring_log2;
    if (desc0.size() > ring_size() || desc0.size() > JOBS)
      note_error($sformatf(
                 "%0d jobs do not fit a ring of %0d entries and %0d handles",
                 desc0.size(),
                 ring_size(),
                 JOBS
                 ));
    forever begin
      while (produced < desc0.size()) @(posedge clk);
      u_apb.read_ok(REG_RING_TAIL, tail);
      if (int'(tail) == produced % modulus) break;
      repeat (16) @(posedge clk);
    end
    $display("[%0d] all %0d jobs queued with CTRL.ENABLE clear, enabling", now, produced);
    u_apb.write_expect(REG_CTRL, 32'h1 << CTRL_ENABLE, 0);
  endtask

  // Full descriptor ring: 32 jobs queued with CTRL.ENABLE clear, the ring full
  task automatic hold_loop();
    logic [31:0] tail;
    if (enable_when_queued) begin
      enable_loop();
      forever @(posedge clk);
    end
    if (!hold_enable) forever @(posedge clk);
    while (produced < JOBS + ring_size()) @(posedge clk);
    repeat (400) @(posedge clk);
    u_apb.read_ok(REG_RING_TAIL, tail);
    if (int'(tail) != JOBS % (2 << ring_log2) || head_count - JOBS != ring_size())
      note_error($sformatf(
                 "full ring with CTRL.ENABLE clear: RING_TAIL %0d, %0d descriptors written, expected tail %0d and %0d waiting",
                 tail,
                 head_count,
                 JOBS % (2 << ring_log2),
                 ring_size()
                 ));
    if (entries_seen != 0) note_error("completion entries with CTRL.ENABLE clear");
    $display("[%0d] descriptor ring full: %0d queued, %0d waiting, enabling", now, int'(tail),
             head_count - JOBS);
    u_apb.write_expect(REG_CTRL, 32'h1 << CTRL_ENABLE, 0);
    forever @(posedge clk);
  endtask

  // Traffic on the host port
  wire ar_take = host.arvalid && host.arready;
  wire aw_take = host.awvalid && host.awready;
  wire r_take = host.rvalid && host.rready;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_read_count = 0;
      cpl_write_count = 0;
      llr_inst = 0;
      llr_beat = 0;
      read_inst.delete();
      clear_port_history();
    end else begin
      if (ar_take) begin
        string region;
        int beats;
        region = u_mem.region_name(host.araddr);
        beats  = int'(host.arlen) + 1;
        if (region == "ring") begin
          // Descriptors are read in ring order and never past RING_HEAD
          if (host.araddr != RING_BASE + addr_t'(desc_read_count % ring_size()) * DESC_BYTES)
            note_error($sformatf(
                       "descriptor read at 0x%h, expected entry %0d",
                       host.araddr,
                       desc_read_count % ring_size()
                       ));
          if (desc_read_count + beats > head_count)
            note_error($sformatf(
                       "descriptor read of entries %0d to %0d with RING_HEAD at %0d",
                       desc_read_count,
                       desc_read_count + beats - 1,
                       head_count
                       ));
          $display("[%0d] descriptor read of ring entries %0d to %0d", now, desc_read_count,
                   desc_read_count + beats - 1);
          desc_read_count += beats;
          for (int i = 0; i < beats; i++) read_inst.push_back(-1);
        end else if (region == "llr") begin
          int job;
          int beat;
          job  = llr_inst < inst_job.size() ? inst_job[llr_inst] : -1;
          beat = llr_beat;

          // Every packet is read whole and in ring order, also after a read error
          if (llr_inst >= queued_count())
            note_error(
                $sformatf(
                "LLR read at 0x%h for ring entry %0d, which is never queued", host.araddr, llr_inst
                ));
          else if (host.araddr != llr_addr[job] + addr_t'(beat) * LLR_BEAT_BYTES
                   || beat + beats > llr_beats[job])
            note_error($sformatf(
                       "LLR read at 0x%h of %0d beats, expected job %0d beat %0d",
                       host.araddr,
                       beats,
                       job,
                       beat
                       ));
          for (int i = 0; i < beats; i++) read_inst.push_back(job >= 0 ? llr_inst : -1);
          beat += beats;
          if (job >= 0 && beat >= llr_beats[job]) begin
            llr_inst++;
            beat = 0;
          end
          llr_beat = beat;
        end else begin
          for (int i = 0; i < beats; i++) read_inst.push_back(-1);
        end
      end

      // Completion entries go to the next slot, never into a full ring
      if (aw_take && u_mem.region_name(host.awaddr) == "completions") begin
        addr_t slot;
        slot = CPL_BASE + addr_t'(cpl_write_count % cpl_size()) * ENTRY_BYTES;
        if (host.awaddr != (slot & ~addr_t'(63)))
          note_error($sformatf(
                     "completion write at 0x%h, expected entry %0d at 0x%h",
                     host.awaddr,
                     cpl_write_count % cpl_size(),
                     slot
                     ));
        if (cpl_write_count + 1 - cpl_tail_count > cpl_size())
          note_error($sformatf(
                     "completion entry %0d written with CPL_TAIL at %0d in a ring of %0d",
                     cpl_write_count,
                     cpl_tail_count,
                     cpl_size()
                     ));
        cpl_write_count++;
      end

      // Time the LLR beats of each job, and note when each packet is read whole
      if (r_take) begin
        int inst;
        if (read_inst.size() == 0) begin
          note_error("host R beat with no read outstanding");
        end else begin
          inst = read_inst.pop_front();
          if (inst >= 0) begin
            int job;
            job = inst_job[inst];
            if (!llr_start.exists(job)) llr_start[job] = now;
            llr_end[job] = now;
            llr_beats_read++;
            llr_returned[inst] = llr_returned.exists(inst) ? llr_returned[inst] + 1 : 1;
            if (llr_returned[inst] == llr_beats[job]) llr_done[inst] = cycle;
          end
        end
      end

      // Time the first write into each result buffer
      if (aw_take && u_mem.region_name(host.awaddr) == "results") begin
        foreach (result_addr[job]) begin
          if (host.awaddr + addr_t'(LLR_BEAT_BYTES) > result_addr[job]
              && host.awaddr < result_addr[job] + addr_t'(result_size[job])
              && !result_first_write.exists(
                  job
              ))
            result_first_write[job] = cycle;
        end
      end

      // Pair each write burst with its address, in order, because write data
      // can lead its address
      if (aw_take) begin
        aw_completion.push_back(u_mem.region_name(host.awaddr) == "completions");
        aw_time.push_back(cycle);
      end
      if (host.wvalid && host.wready) begin
        if (!w_in_burst) w_burst_start = cycle;
        w_in_burst = !host.wlast;
        if (host.wlast) begin
          w_entry.push_back(|host.wstrb[63:32] ? host.wdata[511:256] : host.wdata[255:0]);
          w_time.push_back(w_burst_start);
        end
      end
      while (aw_completion.size() > 0 && w_entry.size() > 0) begin
        longint unsigned first;
        res_beat_t entry;
        first = aw_time[0] < w_time[0] ? aw_time[0] : w_time[0];
        entry = w_entry[0];
        if (aw_completion[0]) check_entry_write(entry, first);
        void'(aw_completion.pop_front());
        void'(aw_time.pop_front());
        void'(w_entry.pop_front());
        void'(w_time.pop_front());
      end
    end
  end

  // A result entry goes out only after its job's packet has been read whole
  function automatic void check_entry_write(res_beat_t entry, longint unsigned first);
    int inst;
    if (enable_held && int'(entry[ENTRY_KIND_LSB+:4]) == KIND_RESULT)
      for (int held = held_first; held < produced; held++)
      if (entry[ENTRY_TAG_LSB+:16] == desc3[inst_job[held]][31:16])
        note_error($sformatf(
                   "result entry %h of ring entry %0d (job %0d), queued with CTRL.ENABLE clear, written at cycle %0d before CTRL.ENABLE was set",
                   entry,
                   held,
                   inst_job[held],
                   first
                   ));
    if (int'(entry[ENTRY_KIND_LSB+:4]) != KIND_RESULT) return;
    inst = result_writes++;
    entry_write[inst] = first;
    if (inst >= inst_job.size()) return;
    if (!llr_done.exists(inst) || llr_done[inst] >= first)
      note_error($sformatf(
                 "result entry of ring entry %0d (job %0d) written at cycle %0d before its LLR packet was read whole",
                 inst,
                 inst_job[inst],
                 first
                 ));
  endfunction

  // Watch RING_TAIL to time the queueing of each ring entry
  task automatic push_watch_loop();
    int modulus;
    if (!watch_pushes) forever @(posedge clk);
    modulus = 2 << ring_log2;
    forever begin
      logic [31:0] tail;
      int count;
      repeat (8) @(posedge clk);
      u_apb.read_ok(REG_RING_TAIL, tail);
      count = (int'(tail) - queued_seen % modulus + modulus) % modulus;
      for (int i = 0; i < count; i++) queued_at[queued_seen+i] = cycle;
      queued_seen += count;
    end
  endtask

  // Every result entry is written after its packet has passed into the core
  // (CORE_END, the cycle of each packet's last beat at the core's LLR input).
  // Report how long each cancelled entry waited for its packet, and each
  // handle pushed again while the packet of its last job was still read. A
  // reuse tests the push sequence bit when only the old packet has a read error.
  function automatic void check_packet_waits(longint unsigned core_end[$]);
    int waits;
    int reuses;
    int reject_waits;
    int handle_waits;
    waits = 0;
    reuses = 0;
    reject_waits = 0;
    handle_waits = 0;
    foreach (entry_write[inst]) begin
      if (inst >= core_end.size() || entry_write[inst] <= core_end[inst])
        note_error($sformatf(
                   "result entry of ring entry %0d written at cycle %0d before its packet passed into the core",
                   inst,
                   entry_write[inst]
                   ));
    end
    foreach (inst_final[inst]) begin
      if (inst_final[inst] != STATE_CANCELLED || !entry_write.exists(
              inst
          ) || inst >= core_end.size())
        continue;
      $display(
          "cancelled ring entry %0d (job %0d): packet read whole at %0d and passed into the core at %0d, entry written at %0d",
          inst, inst_job[inst], llr_done[inst], core_end[inst], entry_write[inst]);
      if (entry_write[inst] > core_end[inst] && entry_write[inst] - core_end[inst] <= ENTRY_WAIT_CYCLES)
        waits++;
    end
    foreach (queued_at[inst]) begin
      bit tested;
      if (!queued_at.exists(inst + JOBS) || !llr_done.exists(inst)) continue;
      if (queued_at[inst+JOBS] >= llr_done[inst]) continue;
      tested = llr_faulted(inst_job[inst]) && !llr_faulted(inst_job[inst+JOBS]);
      $display(
          "ring entry %0d (job %0d) took handle %0d by cycle %0d, while the packet of ring entry %0d (job %0d) was read until %0d%0s",
          inst + JOBS, inst_job[inst+JOBS], (inst + JOBS) % JOBS, queued_at[inst+JOBS], inst,
          inst_job[inst], llr_done[inst], tested ? ", which had a read error" : "");
      if (tested) reuses++;
    end

    // A descriptor into the handle of a cancelled job is queued only once
    // that job's packet has passed into the core, because the handle stays in
    // use until every unit has taken the job
    if (expect_handle_waits > 0) begin
      foreach (inst_final[inst]) begin
        int later;
        later = inst + JOBS;
        if (inst_final[inst] != STATE_CANCELLED || inst >= core_end.size() || !queued_at.exists(
                later
            ) || !written_at.exists(
                later
            ))
          continue;
        $display(
            "ring entry %0d (job %0d) written at %0d and seen queued at %0d, into handle %0d of cancelled ring entry %0d, whose packet was read whole at %0d and passed into the core at %0d",
            later, inst_job[later], written_at[later], queued_at[later], later % JOBS, inst,
            llr_done.exists(inst) ? llr_done[inst] : 0, core_end[inst]);
        if (queued_at[later] < core_end[inst])
          note_error($sformatf(
                     "ring entry %0d was queued into handle %0d by cycle %0d, before the packet of its cancelled job (ring entry %0d) had passed into the core at cycle %0d",
                     later,
                     later % JOBS,
                     queued_at[later],
                     inst,
                     core_end[inst]
                     ));
        else if (written_at[later] < core_end[inst]) handle_waits++;
      end
    end

    // A rejected job's result is written to its buffer as soon as it leaves
    // the core, and its entry waits for the job's packet
    foreach (inst_final[inst]) begin
      int job;
      job = inst_job[inst];
      if (inst_final[inst] != STATE_REJECTED || !entry_write.exists(
              inst
          ) || !llr_done.exists(
              inst
          ) || !result_first_write.exists(
              job
          ) || inst >= core_end.size())
        continue;
      $display(
          "rejected ring entry %0d (job %0d): result buffer written from %0d, packet read whole at %0d and passed into the core at %0d, entry written at %0d",
          inst, job, result_first_write[job], llr_done[inst], core_end[inst], entry_write[inst]);
      if (result_first_write[job] < llr_done[inst]) reject_waits++;
    end
    $display(
        "%0d cancelled entries written within %0d cycles of their packet's end at the core, %0d handles pushed again during an old packet with a read error, %0d rejected results sent while their packets were read",
        waits, ENTRY_WAIT_CYCLES, reuses, reject_waits);
    if (expect_handle_waits > 0)
      $display(
          "%0d descriptors into the handles of cancelled jobs waited for their packets",
          handle_waits
      );
    if (handle_waits < expect_handle_waits)
      note_error($sformatf(
                 "%0d descriptors waited for the packets of cancelled jobs on their handles, expected at least %0d",
                 handle_waits,
                 expect_handle_waits
                 ));
    $display(
        "%0d abort entries taken from a full completion ring, %0d entries taken while ABORT_ACK waited",
        full_aborts, wait_entries);
    if (full_aborts < expect_full_abort)
      note_error($sformatf(
                 "%0d abort entries taken from a full completion ring, expected at least %0d",
                 full_aborts,
                 expect_full_abort
                 ));
    if (wait_entries < expect_wait_entries)
      note_error($sformatf(
                 "%0d entries taken while ABORT_ACK waited for RING_TAIL, expected at least %0d",
                 wait_entries,
                 expect_wait_entries
                 ));
    if (cpl_hold_until >= 0) begin
      if (!inst_final.exists(
              cpl_hold_until
          ) || !(inst_final[cpl_hold_until] inside {STATE_CANCELLED, STATE_REJECTED}))
        note_error($sformatf(
                   "ring entry %0d, whose packet ended the completion hold, was not cancelled or rejected",
                   cpl_hold_until
                   ));
      else if (cpl_hold_until < core_end.size())
        $display(
            "ring entry %0d (job %0d, state %0d): packet passed into the core at %0d with the completion ring full, hold ended at %0d",
            cpl_hold_until,
            inst_job[cpl_hold_until],
            inst_final[cpl_hold_until],
            core_end[cpl_hold_until],
            cpl_hold_end
        );
    end
    if (expect_window > 0 && window_results < 9)
      note_error($sformatf(
                 "%0d jobs cancelled by the first abort had no result entry at the first failing sweep of the pause, expected at least 9",
                 window_results
                 ));
    if (reject_waits < expect_reject_waits)
      note_error($sformatf(
                 "%0d rejected results left the core while their packets were read, expected at least %0d",
                 reject_waits,
                 expect_reject_waits
                 ));
    if (waits < expect_waits)
      note_error($sformatf(
                 "%0d cancelled entries waited for their packets, expected at least %0d",
                 waits,
                 expect_waits
                 ));
    if (reuses < expect_reuses)
      note_error($sformatf(
                 "%0d handles pushed again during an old packet with a read error, expected at least %0d",
                 reuses,
                 expect_reuses
                 ));
  endfunction

  // Whether a soft-buffer read of ADDRESS can come from one job only, and that
  // job has LLRs returned. Only retransmissions read, so the read belongs to
  // the single retransmission of its slot in the ring without a result entry.
  function automatic bit read_owner_started(logic [39:0] address);
    int slot;
    int owners;
    bit started;
    slot = slot_of_address(address, config_addr, config_data);
    owners = 0;
    started = 0;
    for (int inst = next_inst; inst < inst_job.size(); inst++) begin
      int job;
      job = inst_job[inst];
      if (desc0[job][27] || int'(desc3[job][7:0]) != slot) continue;
      owners++;
      started = llr_returned.exists(inst);
    end
    return owners == 1 && started;
  endfunction

  // Whether a decoded result waits for the commit of its epoch
  function automatic bit epoch_results_waiting();
    return waiting_inst.size() > 0;
  endfunction

  // Scripted runs

  // Word 0 of the status entry of a ring entry's handle
  task automatic read_status(int inst, output logic [31:0] value);
    u_apb.read_ok(REG_JOB_STATUS + 12'(32 * (inst % JOBS)), value);
  endtask

  // Write the next descriptors and advance RING_HEAD over them
  task automatic push_descriptors(int count);
    int modulus;
    modulus = 2 << ring_log2;
    if (count > submit.size()) begin
      note_error($sformatf("step push %0d with %0d jobs left to write", count, submit.size()));
      count = submit.size();
    end
    for (int i = 0; i < count; i++) begin
      logic [31:0] tail;
      forever begin
        u_apb.read_ok(REG_RING_TAIL, tail);
        tail_seen += (int'(tail) - tail_seen % modulus + modulus) % modulus;
        if (produced - tail_seen < ring_size()) break;
        repeat (16) @(posedge clk);
      end
      written_at[produced] = now;
      inst_job.push_back(submit.pop_front());
      u_mem.poke(RING_BASE + addr_t'(produced % ring_size()) * DESC_BYTES, descriptor(
                 inst_job[produced]));
      produced++;
    end
    head_count = produced;
    u_apb.write_expect(REG_RING_HEAD, 32'(head_count % modulus), 0);
    $display("[%0d] step: RING_HEAD advanced over ring entries 0 to %0d", now, produced - 1);
  endtask

  // Wait until RING_TAIL has passed every descriptor written
  task automatic wait_queued();
    logic [31:0] tail;
    longint unsigned start;
    start = now;
    forever begin
      u_apb.read_ok(REG_RING_TAIL, tail);
      if (int'(tail) == produced % (2 << ring_log2)) break;
      if (now - start > STEP_LIMIT) begin
        note_error($sformatf(
                   "hang: RING_TAIL %0d after %0d cycles, %0d descriptors written",
                   tail,
                   now - start,
                   produced
                   ));
        return;
      end
      repeat (16) @(posedge clk);
    end
    $display("[%0d] step: all %0d descriptors queued", now, produced);
  endtask

  // Wait until a ring entry's status reads STATE or a later state
  task automatic wait_state(int inst, int state);
    logic [31:0] value;
    longint unsigned start;
    start = now;
    forever begin
      read_status(inst, value);
      if (int'(value[2:0]) >= state) break;
      if (now - start > STEP_LIMIT) begin
        note_error($sformatf(
                   "hang: ring entry %0d reads state %0d after %0d cycles, waiting for %0d",
                   inst,
                   value[2:0],
                   now - start,
                   state
                   ));
        return;
      end
    end
    $display("[%0d] step: ring entry %0d reads state %0d", now, inst, value[2:0]);
  endtask

  // Wait until a ring entry has its final entry taken: a result that is
  // final when sent, or the commit of its epoch
  task automatic wait_final(int inst);
    longint unsigned start;
    start = now;
    while (!inst_final.exists(
        inst
    )) begin
      if (now - start > STEP_LIMIT) begin
        note_error($sformatf("hang: ring entry %0d not final after %0d cycles", inst, now - start));
        return;
      end
      @(posedge clk);
    end
    $display("[%0d] step: ring entry %0d final in state %0d", now, inst, inst_final[inst]);
  endtask

  // Write CTRL.ENABLE. No completion entry may be written while it is clear,
  // because no job leaves the queue, and the descriptors written from here
  // on stay queued.
  task automatic set_enable(bit value);
    if (value) enable_held = 0;
    ctrl_enable = value;
    u_apb.write_expect(REG_CTRL, 32'(value) << CTRL_ENABLE, 0);
    if (!value) begin
      enable_held = 1;
      held_first  = produced;
    end
    $display("[%0d] step: CTRL.ENABLE %0d", now, value);
  endtask

  // Hold CTRL.ENABLE clear for some cycles: the jobs written since it was
  // cleared stay queued, their handles in use, and no job is rejected
  task automatic hold_quiet(int cycles);
    logic [31:0] value;
    logic [31:0] head;
    int outstanding;
    bit reported;
    longint unsigned start;
    if (!enable_held) note_error("step quiet with CTRL.ENABLE set");
    outstanding = produced - held_first;
    u_apb.read_ok(REG_CPL_HEAD, head);
    reported = 0;
    start = now;
    while (now - start < longint'(cycles)) begin
      repeat (32) @(posedge clk);
      u_apb.read_ok(REG_STATUS, value);
      if (int'(value[5:0]) != outstanding && !reported) begin
        note_error($sformatf(
                   "STATUS.OUTSTANDING %0d %0d cycles into the hold with CTRL.ENABLE clear, expected %0d",
                   value[5:0],
                   now - start,
                   outstanding
                   ));
        reported = 1;
      end
    end
    for (int inst = held_first; inst < produced; inst++) begin
      read_status(inst, value);
      if (int'(value[2:0]) != STATE_QUEUED)
        note_error($sformatf(
                   "ring entry %0d (job %0d, handle %0d) reads state %0d (word 0 0x%h) after %0d cycles with CTRL.ENABLE clear, expected %0d",
                   inst,
                   inst_job[inst],
                   inst % JOBS,
                   value[2:0],
                   value,
                   cycles,
                   STATE_QUEUED
                   ));
    end
    u_apb.read_ok(REG_CPL_HEAD, value);
    if (value != head)
      note_error($sformatf("CPL_HEAD moved from %0d to %0d with CTRL.ENABLE clear", head, value));
    u_apb.read_ok(REG_IRQ_STATUS, value);
    if (rejects == 0 && value[IRQ_REJECT])
      note_error($sformatf("IRQ_STATUS 0x%h: REJECT set with CTRL.ENABLE clear", value));
    $display("[%0d] step: %0d cycles with CTRL.ENABLE clear and %0d jobs queued", now, cycles,
             outstanding);
  endtask

  // Lower EPOCH_JOBS once a ring entry reads RUNNING. The open epoch closes
  // with the jobs started when the write completes, which are those seen
  // started before the write at least and those seen after it at most.
  task automatic lower_epoch_jobs(int inst, int jobs);
    logic [31:0] value;
    u_apb.read_ok(REG_EPOCH_JOBS, value);
    wait_state(inst, STATE_RUNNING);
    count_started(inst + 1, lowered_low);
    u_apb.write_expect(REG_EPOCH_JOBS, 32'(jobs), 0);
    count_started(lowered_low, lowered_high);
    if (lowered_low >= int'(value[5:0]))
      note_error($sformatf(
                 "case not reached: %0d jobs started before EPOCH_JOBS %0d was lowered to %0d",
                 lowered_low,
                 value[5:0],
                 jobs
                 ));
    lowered_inst = inst;
    lowered_jobs = jobs;
    $display(
        "[%0d] step: EPOCH_JOBS %0d written with ring entries 0 to %0d started, %0d by the read after",
        now, jobs, lowered_low - 1, lowered_high - 1);
  endtask

  task automatic count_started(int first, output int count);
    count = first;
    while (count < produced) begin
      logic [31:0] value;
      read_status(count, value);
      if (int'(value[2:0]) < STATE_RUNNING) break;
      count++;
    end
  endtask

  // Once a ring entry reads RUNNING, the uncommitted epochs must be at the limit of four
  task automatic expect_limit(int inst);
    logic [31:0] value;
    wait_state(inst, STATE_RUNNING);
    u_apb.read_ok(REG_STATUS, value);
    if (int'(value[14:12]) != 4)
      note_error($sformatf(
                 "case not reached: STATUS 0x%h shows %0d uncommitted epochs when ring entry %0d reads RUNNING, the case needs 4",
                 value,
                 value[14:12],
                 inst
                 ));
    $display("[%0d] step: ring entry %0d started with %0d uncommitted epochs", now, inst,
             value[14:12]);
  endtask

  // Once a ring entry reads RUNNING, another must still wait for its epoch's commit
  task automatic expect_uncommitted(int inst, int older);
    logic [31:0] value;
    wait_state(inst, STATE_RUNNING);
    read_status(older, value);
    if (!(int'(value[2:0]) inside {STATE_RUNNING, 3}))
      note_error($sformatf(
                 "case not reached: ring entry %0d reads state %0d when ring entry %0d reads RUNNING, the case needs it uncommitted",
                 older,
                 value[2:0],
                 inst
                 ));
    $display("[%0d] step: ring entry %0d started with ring entry %0d in state %0d", now, inst,
             older, value[2:0]);
  endtask

  task automatic script_loop();
    foreach (step_kind[i]) begin
      case (step_kind[i])
        "push": push_descriptors(step_first[i]);
        "queued": wait_queued();
        "state": wait_state(step_first[i], step_second[i]);
        "final": wait_final(step_first[i]);
        "enable": set_enable(step_first[i] != 0);
        "quiet": hold_quiet(step_first[i]);
        "epoch_jobs": lower_epoch_jobs(step_first[i], step_second[i]);
        "limit": expect_limit(step_first[i]);
        "uncommitted": expect_uncommitted(step_first[i], step_second[i]);
        "later": begin
          later_first.push_back(step_first[i]);
          later_second.push_back(step_second[i]);
        end
        default: note_error($sformatf("unknown step %s", step_kind[i]));
      endcase
    end
    if (submit.size() > 0)
      note_error($sformatf("%0d jobs never written by the steps", submit.size()));
    if (!ctrl_enable) note_error("the steps end with CTRL.ENABLE clear");
    forever @(posedge clk);
  endtask

  // Epochs of the scripted runs, from the result entries
  function automatic int entry_epoch(int inst);
    if (!job_epoch.exists(inst_job[inst])) return -1;
    return job_epoch[inst_job[inst]];
  endfunction

  function automatic void check_script_epochs();
    foreach (later_first[i]) begin
      int first;
      int second;
      first  = entry_epoch(later_first[i]);
      second = entry_epoch(later_second[i]);
      if (first < 0 || second < 0 || !(((second - first + 256) % 256) inside {[1 : 127]}))
        note_error($sformatf(
                   "ring entry %0d (job %0d) ran in epoch %0d, expected an epoch after the epoch %0d of ring entry %0d",
                   later_second[i],
                   inst_job[later_second[i]],
                   second,
                   first,
                   later_first[i]
                   ));
    end
    if (lowered_inst >= 0) begin
      int first_epoch;
      int count;
      int start;
      int previous;
      first_epoch = entry_epoch(0);
      count = 0;
      while (count < produced && entry_epoch(count) == first_epoch) count++;
      if (count < lowered_low || count > lowered_high)
        note_error($sformatf(
                   "epoch %0d holds ring entries 0 to %0d, expected it to close with the %0d to %0d jobs started when EPOCH_JOBS %0d was written",
                   first_epoch,
                   count - 1,
                   lowered_low,
                   lowered_high,
                   lowered_jobs
                   ));

      // Later epochs in ring order, none above the lowered EPOCH_JOBS
      start = count;
      previous = first_epoch;
      while (start < produced) begin
        int epoch;
        int last;
        epoch = entry_epoch(start);
        if (!(((epoch - previous + 256) % 256) inside {[1 : 127]}))
          note_error($sformatf(
                     "ring entry %0d ran in epoch %0d, after ring entry %0d in epoch %0d",
                     start,
                     epoch,
                     start - 1,
                     previous
                     ));
        previous = epoch;
        last = start;
        while (last + 1 < produced && entry_epoch(last + 1) == epoch) last++;
        if (last - start + 1 > lowered_jobs)
          note_error($sformatf(
                     "epoch %0d holds ring entries %0d to %0d, above EPOCH_JOBS %0d",
                     epoch,
                     start,
                     last,
                     lowered_jobs
                     ));
        start = last + 1;
      end
    end
  endfunction

  // Run the case until every expected job is released or a stop is requested
  task automatic run();
    prepare_memory();
    apply_config();
    fork
      begin
        fork
          if (scripted) script_loop();
          else produce_loop();
          consume_loop();
          hold_loop();
          push_watch_loop();
          while (!finished && !stop_request) @(posedge clk);

          // Stop at once, ahead of a reset that the testbench applies at the next edge
          wait (stop_now);
        join_any
        disable fork;
      end
    join
  endtask

  // Closing checks

  // Status table: every handle free or final, the final state of the last
  // ring entry of each handle, the LLR read error bit, and the fields of
  // every result entry taken
  task automatic check_status_table();
    int first;
    first = queued_count() > JOBS ? queued_count() - JOBS : 0;
    for (int handle = 0; handle < JOBS; handle++) begin
      logic [31:0] value;
      u_apb.read_ok(REG_JOB_STATUS + 12'(32 * handle), value);
      if (!(int'(value[2:0]) inside {STATE_FREE, STATE_COMMITTED, STATE_ABORTED, STATE_CANCELLED,
                                     STATE_REJECTED}))
        note_error(
            $sformatf(
            "status of handle %0d is state %0d at the end, not free or final", handle, value[2:0]));
      if (handle >= queued_count() && int'(value[2:0]) != STATE_FREE)
        note_error($sformatf("status of handle %0d, never pushed, is state %0d", handle, value[2:0]
                   ));
    end
    for (int inst = first; inst < queued_count(); inst++) begin
      logic [31:0] word[8];
      string mismatch;
      int job;
      bit decoded;
      job = inst_job[inst];
      if (!inst_final.exists(inst)) begin
        note_error($sformatf(
                   "ring entry %0d (job %0d, handle %0d) has no final state", inst, job, inst % JOBS
                   ));
        continue;
      end
      for (int w = 0; w < 8; w++)
      u_apb.read_ok(REG_JOB_STATUS + 12'(32 * (inst % JOBS) + 4 * w), word[w]);
      if (inst_final[inst] == STATE_ANY_FINAL) begin
        if (int'(word[0][2:0]) < STATE_COMMITTED)
          note_error($sformatf(
                     "status of handle %0d (ring entry %0d, job %0d) is state %0d, expected a final state",
                     inst % JOBS,
                     inst,
                     job,
                     word[0][2:0]
                     ));
        continue;
      end
      if (int'(word[0][2:0]) != inst_final[inst]) begin
        note_error($sformatf(
                   "status of handle %0d (ring entry %0d, job %0d) is state %0d, expected %0d",
                   inst % JOBS,
                   inst,
                   job,
                   word[0][2:0],
                   inst_final[inst]
                   ));
        continue;
      end
      decoded = inst_final[inst] == STATE_COMMITTED || inst_final[inst] == STATE_ABORTED;
      if (word[0][21] != (decoded && llr_faulted(job)))
        note_error($sformatf(
                   "status of handle %0d (ring entry %0d, job %0d) word 0 0x%h: LLR read error bit %0d, expected %0d",
                   inst % JOBS,
                   inst,
                   job,
                   word[0],
                   word[0][21],
                   decoded && llr_faulted(
                       job
                   )
                   ));
      if (inst_final[inst] != STATE_COMMITTED && inst_final[inst] != STATE_REJECTED) continue;
      mismatch = status_mismatch(word, inst_entry[inst],
                                 int'(inst_entry[inst][TRAILER_EPOCH_LSB+:8]), desc3[job]);
      if (mismatch != "")
        note_error(
            $sformatf(
            "status of handle %0d (ring entry %0d, job %0d) %s", inst % JOBS, inst, job, mismatch));
    end
  endtask

  // Every expected job released once, with its final result compared with
  // the model unless its completion entry was lost
  function automatic void check_jobs_final();
    int uncompared;
    uncompared = 0;
    for (int job = 0; job < expected_jobs(); job++) begin
      if (!job_released.exists(job)) note_error($sformatf("job %0d never released", job));
      else if (!job_compared.exists(job) && !job_lost.exists(job)) uncompared++;
    end
    if (uncompared > 0)
      note_error($sformatf(
                 "%0d released jobs never had their result compared with the model", uncompared));
    for (int inst = 0; inst < queued_count(); inst++)
    if (!inst_final.exists(inst))
      note_error($sformatf("ring entry %0d (job %0d) reached no final state", inst, inst_job[inst]
                 ));
    $display(
        "closing: %0d jobs released, %0d compared with the model, %0d entries lost, %0d ring entries final",
        released, job_compared.size(), job_lost.size(), inst_final.size());
  endfunction

  task automatic closing_checks(bit memory_errors);
    logic [31:0] value;
    logic [31:0] expected;
    int ring_modulus;
    int cpl_modulus;
    ring_modulus = 2 << ring_log2;
    cpl_modulus  = 2 << cpl_log2;

    // Take entries written after the last release, which may only be commits
    repeat (500) @(posedge clk);
    u_apb.read_ok(REG_CPL_HEAD, value);
    for (
        int i = 0; i < (int'(value) - cpl_tail_count % cpl_modulus + cpl_modulus) % cpl_modulus; i++
    ) begin
      take_entry(peek_entry(CPL_BASE + addr_t'((cpl_tail_count + i) % cpl_size()) * ENTRY_BYTES));
    end
    cpl_tail_count += (int'(value) - cpl_tail_count % cpl_modulus + cpl_modulus) % cpl_modulus;
    u_apb.write_expect(REG_CPL_TAIL, 32'(cpl_tail_count % cpl_modulus), 0);
    if (waiting_inst.size() != 0)
      note_error($sformatf("%0d decoded results wait for a commit at the end", waiting_inst.size()
                 ));
    if (completion_fault >= 0)
      $display(
          "completion write errors: %0d entries lost, %0d write-error flags seen",
          lost_entries,
          lost_flags
      );
    if (completion_fault >= 0 && lost_entries == 0)
      note_error("the faulted completion slot was never written");

    // Rings: a descriptor error leaves RING_TAIL at the failing entry, and
    // JOB_HANDLE at the job before it
    if (desc_fault > 0) begin
      u_apb.read_ok(REG_JOB_HANDLE, value);
      if (value[4:0] != 5'((desc_fault - 1) % JOBS) || !value[8])
        note_error($sformatf(
                   "JOB_HANDLE 0x%h after a descriptor error at ring entry %0d", value, desc_fault
                   ));
    end
    u_apb.read_ok(REG_RING_TAIL, value);
    if (int'(value) != queued_count() % ring_modulus)
      note_error($sformatf(
                 "RING_TAIL %0d at the end, expected %0d", value, queued_count() % ring_modulus));
    u_apb.read_ok(REG_CPL_HEAD, value);
    if (int'(value) != cpl_tail_count % cpl_modulus)
      note_error($sformatf("CPL_HEAD %0d at the end, %0d entries taken", value, cpl_tail_count));
    if (lost_unresolved != 0)
      note_error($sformatf(
                 "%0d lost completion entries matched no result or commit", lost_unresolved));
    if (next_inst != queued_count())
      note_error($sformatf(
                 "%0d result entries for %0d queued ring entries", next_inst, queued_count()));
    if (released != expected_jobs())
      note_error($sformatf("%0d of %0d expected jobs released", released, expected_jobs()));

    // Packets of every queued job read whole
    if (llr_inst != queued_count() || llr_beat != 0)
      note_error($sformatf(
                 "LLR reads end at ring entry %0d beat %0d, expected the %0d packets read whole",
                 llr_inst,
                 llr_beat,
                 queued_count()
                 ));
    u_apb.read_ok(REG_STATUS, value);
    if (value[5:0] != 0 || value[14:12] != 0 || value[STATUS_QUEUE_FULL] || value[STATUS_ABORT_WAIT])
      note_error($sformatf("STATUS 0x%h at the end: jobs, epochs or an abort outstanding", value));
    check_jobs_final();
    check_status_table();
    check_script_epochs();

    // Interrupt status of both variants' bits and the lookaside bits
    u_apb.read_ok(REG_IRQ_STATUS, value);
    expected = '0;
    expected[IRQ_RESULT] = saw_result;
    expected[IRQ_COMMIT] = saw_commit;
    expected[IRQ_ABORT] = aborts > 0;
    expected[IRQ_SB_ERROR] = memory_errors;
    expected[IRQ_REJECT] = rejects > 0;
    expected[IRQ_DESC_ERROR] = desc_fault >= 0;
    expected[IRQ_COMPLETION] = entries_seen > 0;
    if ((value & 32'hF7) != expected)
      note_error($sformatf(
                 "IRQ_STATUS 0x%h, expected 0x%h in bits 7 to 4 and 2 to 0", value, expected));
    @(posedge clk);
    if (irq != |(value & irq_enable))
      note_error($sformatf(
                 "irq %0d with IRQ_STATUS 0x%h and IRQ_ENABLE 0x%h", irq, value, irq_enable));
    u_apb.write_expect(REG_IRQ_STATUS, value, 0);
    u_apb.read_ok(REG_IRQ_STATUS, value);
    if (value != '0) note_error($sformatf("IRQ_STATUS 0x%h after clearing", value));
    repeat (2) @(posedge clk);
    if (irq) note_error("irq high with IRQ_STATUS clear");
  endtask

endmodule
