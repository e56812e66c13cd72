// APB registers, interrupt and statistics

module sx_front_regs
  import sx_pkg::*;
  import sx_regs_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // APB completer
    input  logic        [APB_ADDR_W-1:0] paddr,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    input  logic        [APB_DATA_W-1:0] pwdata,
    output logic        [APB_DATA_W-1:0] prdata,
    output logic                         pready,
    output logic                         pslverr,
    // Job queue
    output logic                         push,
    output job_desc_t                    push_desc,
    output logic        [  OFFSET_W-1:0] push_offset,
    input  handle_t                      push_handle,
    input  logic        [    HANDLE_W:0] outstanding,
    input  logic                         queue_full,
    output logic                         abort_pending,
    output logic                         enable,
    // Status table window
    output logic                         status_fetch,
    output handle_t                      status_fetch_handle,
    output handle_t                      status_handle,
    output logic        [           2:0] status_word,
    input  logic        [APB_DATA_W-1:0] status_data,
    // Events for the interrupt and the epoch count
    input  logic                         result_sent,
    input  logic                         sb_error,
    input  logic                         rejected,
    input  logic                         job_started,
    input  epoch_t                       job_epoch,
    // Epoch manager
    input  epoch_t                       open_epoch,
    input  logic                         commit_valid,
    input  logic                         abort_valid,
    input  array_mode_e                  mode,
    output logic                         close_request,
    output logic                         abort_ack,
    // Configuration and statistics
    output logic        [AXI_ADDR_W-1:0] sb_base,
    output logic        [           4:0] cb_shift,
    output logic        [           4:0] half_shift,
    output logic        [           4:0] slot_shift,
    output logic        [           5:0] epoch_jobs,
    output logic        [          23:0] sweep_force,
    output logic                         sweep_now,
    input  group_mask_t                  failed_groups,
    input  logic                         sweep_active,
    input  logic                         sweep_passed,
    input  logic                         sweep_failed,
    input  logic        [          31:0] sweep_cycles,
    input  logic                         decoder_busy,
    output logic                         irq
);

  localparam int IRQ_BITS = 6;
  localparam int IRQ_ENABLE_BITS = 7;
  localparam int SB_BASE_LOW_BIT = 10;
  localparam int COUNT_W = 16;
  localparam logic [4:0] CB_SHIFT_MIN = 5'd15;
  localparam logic [4:0] CB_SHIFT_MAX = 5'd22;
  localparam logic [4:0] HALF_GAP = 5'd8;
  localparam logic [4:0] SHIFT_MAX = 5'd31;
  localparam logic [2:0] UNCOMMITTED_MAX = 3'd7;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_DECODE_CFG,
    REG_EPOCH_JOBS,
    REG_SWEEP_FORCE,
    REG_SB_BASE_LO,
    REG_SB_BASE_HI,
    REG_SB_LAYOUT,
    REG_JOB_DESC0,
    REG_JOB_DESC1,
    REG_JOB_DESC2,
    REG_JOB_DESC3,
    REG_JOB_PUSH,
    REG_JOB_HANDLE,
    REG_FAILED_GROUPS,
    REG_SWEEP_COUNT,
    REG_SWEEP_CYCLES,
    REG_DECODE_CYCLES,
    REG_JOB_STATUS
  } reg_e;

  // IRQ_STATUS bits
  typedef struct packed {
    logic reject;
    logic sb_error;
    logic array_failed;
    logic aborted;
    logic commit;
    logic result;
  } irq_bits_t;

  reg_e                            decode;
  reg_e                            select;
  logic                            read_only;
  logic                            access;
  logic                            write;
  logic                            error;
  logic                            ready_q;

  // Register contents
  logic      [       IRQ_BITS-1:0] irq_status;
  logic      [IRQ_ENABLE_BITS-1:0] irq_enable;
  irq_bits_t                       irq_set;
  logic      [       OFFSET_W-1:0] offset;
  logic      [         ITER_W-1:0] default_iter;
  logic      [ 31:SB_BASE_LOW_BIT] sb_base_lo;
  logic      [                7:0] sb_base_hi;
  job_desc_t                       desc;
  handle_t                         last_handle;
  logic                            any_pushed;
  logic      [        COUNT_W-1:0] sweeps_passed;
  logic      [        COUNT_W-1:0] sweeps_failed;
  logic      [               31:0] decode_cycles;
  logic                            mode_failed_q;
  logic      [                4:0] layout_cb;
  logic      [                4:0] layout_half;
  logic      [                4:0] layout_slot;
  logic      [                5:0] half_floor;
  logic      [                5:0] slot_floor;

  // Uncommitted epochs
  epoch_t                          last_started;
  logic                            started_any;
  logic                            new_epoch;
  logic      [                2:0] uncommitted;

  // Decode the address in the setup phase
  always_comb begin
    decode = REG_NONE;
    if (paddr[1:0] == 2'b00) begin
      if (paddr[APB_ADDR_W-1:10] == ADDR_JOB_STATUS[APB_ADDR_W-1:10]) begin
        decode = REG_JOB_STATUS;
      end else begin
        case (paddr)
          ADDR_ID:            decode = REG_ID;
          ADDR_CTRL:          decode = REG_CTRL;
          ADDR_STATUS:        decode = REG_STATUS;
          ADDR_IRQ_STATUS:    decode = REG_IRQ_STATUS;
          ADDR_IRQ_ENABLE:    decode = REG_IRQ_ENABLE;
          ADDR_DECODE_CFG:    decode = REG_DECODE_CFG;
          ADDR_EPOCH_JOBS:    decode = REG_EPOCH_JOBS;
          ADDR_SWEEP_FORCE:   decode = REG_SWEEP_FORCE;
          ADDR_SB_BASE_LO:    decode = REG_SB_BASE_LO;
          ADDR_SB_BASE_HI:    decode = REG_SB_BASE_HI;
          ADDR_SB_LAYOUT:     decode = REG_SB_LAYOUT;
          ADDR_JOB_DESC0:     decode = REG_JOB_DESC0;
          ADDR_JOB_DESC1:     decode = REG_JOB_DESC1;
          ADDR_JOB_DESC2:     decode = REG_JOB_DESC2;
          ADDR_JOB_DESC3:     decode = REG_JOB_DESC3;
          ADDR_JOB_PUSH:      decode = REG_JOB_PUSH;
          ADDR_JOB_HANDLE:    decode = REG_JOB_HANDLE;
          ADDR_FAILED_GROUPS: decode = REG_FAILED_GROUPS;
          ADDR_SWEEP_COUNT:   decode = REG_SWEEP_COUNT;
          ADDR_SWEEP_CYCLES:  decode = REG_SWEEP_CYCLES;
          ADDR_DECODE_CYCLES: decode = REG_DECODE_CYCLES;
          default:            decode = REG_NONE;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select        <= REG_NONE;
      status_handle <= '0;
      status_word   <= '0;
    end else if (psel && !penable) begin
      select        <= decode;
      status_handle <= paddr[9:5];
      status_word   <= paddr[4:2];
    end
  end

  // Fetch the status row of a read in its setup phase
  assign status_fetch = psel && !penable && !pwrite && (decode == REG_JOB_STATUS);
  assign status_fetch_handle = paddr[9:5];

  assign read_only = (select inside {REG_ID, REG_STATUS, REG_JOB_HANDLE, REG_FAILED_GROUPS,
                                     REG_SWEEP_COUNT, REG_SWEEP_CYCLES, REG_DECODE_CYCLES,
                                     REG_JOB_STATUS});

  // Access phase: ready as soon as reset is over
  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign pready = ready_q;
  assign access = psel && penable && ready_q;
  assign error   = (select == REG_NONE) || (pwrite && read_only)
                 || (pwrite && (select == REG_JOB_PUSH) && queue_full);
  assign pslverr = access && error;
  assign write = access && pwrite && !error;
  assign push = write && (select == REG_JOB_PUSH);

  // Read data from the register contents as they are in the access phase
  always_comb begin
    prdata = '0;
    case (select)
      REG_ID:            prdata = RESET_ID;
      REG_CTRL:          prdata = {31'b0, enable};
      REG_STATUS: begin
        prdata[5:0]   = outstanding;
        prdata[6]     = queue_full;
        prdata[9:8]   = mode;
        prdata[10]    = abort_pending;
        prdata[11]    = sweep_active;
        prdata[14:12] = uncommitted;
        prdata[23:16] = open_epoch;
      end
      REG_IRQ_STATUS:    prdata = 32'(irq_status);
      REG_IRQ_ENABLE:    prdata = 32'(irq_enable);
      REG_DECODE_CFG:    prdata = {18'b0, default_iter, 4'b0, offset};
      REG_EPOCH_JOBS:    prdata = 32'(epoch_jobs);
      REG_SWEEP_FORCE:   prdata = 32'(sweep_force);
      REG_SB_BASE_LO:    prdata = {sb_base_lo, 10'b0};
      REG_SB_BASE_HI:    prdata = 32'(sb_base_hi);
      REG_SB_LAYOUT:     prdata = {11'b0, slot_shift, 3'b0, half_shift, 3'b0, cb_shift};
      REG_JOB_DESC0: begin
        prdata[20:0] = desc.tbs;
        prdata[24] = desc.bg;
        prdata[26:25] = desc.rv;
        prdata[27] = desc.new_data;
        prdata[28] = desc.lbrm;
      end
      REG_JOB_DESC1:     prdata = {1'b0, desc.nl, desc.qm, desc.g};
      REG_JOB_DESC2:     prdata = 32'(desc.tbs_lbrm);
      REG_JOB_DESC3:     prdata = {desc.host_tag, 2'b0, desc.max_iter, desc.slot};
      REG_JOB_HANDLE:    prdata = {23'b0, any_pushed, 3'b0, last_handle};
      REG_FAILED_GROUPS: prdata = 32'(failed_groups);
      REG_SWEEP_COUNT:   prdata = {sweeps_failed, sweeps_passed};
      REG_SWEEP_CYCLES:  prdata = sweep_cycles;
      REG_DECODE_CYCLES: prdata = decode_cycles;
      REG_JOB_STATUS:    prdata = status_data;
      default:           prdata = '0;
    endcase
  end

  // Clamp the layout shifts to their minimum, and below the top of the field
  assign layout_cb = (pwdata[4:0] < CB_SHIFT_MIN) ? CB_SHIFT_MIN
                   : (pwdata[4:0] > CB_SHIFT_MAX) ? CB_SHIFT_MAX : pwdata[4:0];
  assign half_floor = 6'(layout_cb) + 6'(HALF_GAP);
  assign layout_half = (6'(pwdata[12:8]) < half_floor) ? half_floor[4:0]
                     : (pwdata[12:8] == SHIFT_MAX) ? SHIFT_MAX - 5'd1 : pwdata[12:8];
  assign slot_floor = 6'(layout_half) + 6'd1;
  assign layout_slot = (6'(pwdata[20:16]) < slot_floor) ? slot_floor[4:0] : pwdata[20:16];

  // Software-written registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable       <= RESET_CTRL[0];
      irq_enable   <= RESET_IRQ_ENABLE[IRQ_ENABLE_BITS-1:0];
      offset       <= RESET_DECODE_CFG[3:0];
      default_iter <= RESET_DECODE_CFG[13:8];
      epoch_jobs   <= RESET_EPOCH_JOBS[5:0];
      sweep_force  <= RESET_SWEEP_FORCE[23:0];
      sb_base_lo   <= RESET_SB_BASE_LO[31:SB_BASE_LOW_BIT];
      sb_base_hi   <= RESET_SB_BASE_HI[7:0];
      cb_shift     <= RESET_SB_LAYOUT[4:0];
      half_shift   <= RESET_SB_LAYOUT[12:8];
      slot_shift   <= RESET_SB_LAYOUT[20:16];
      desc         <= '0;
    end else if (write) begin
      case (select)
        REG_CTRL:        enable <= pwdata[0];
        REG_IRQ_ENABLE:  irq_enable <= pwdata[IRQ_ENABLE_BITS-1:0];
        REG_DECODE_CFG: begin
          offset       <= pwdata[3:0];
          default_iter <= pwdata[13:8];
        end
        REG_EPOCH_JOBS:  epoch_jobs <= (pwdata[5:0] == '0) ? 6'd1 : pwdata[5:0];
        REG_SWEEP_FORCE: sweep_force <= pwdata[23:0];
        REG_SB_BASE_LO:  sb_base_lo <= pwdata[31:SB_BASE_LOW_BIT];
        REG_SB_BASE_HI:  sb_base_hi <= pwdata[7:0];
        REG_SB_LAYOUT: begin
          cb_shift   <= layout_cb;
          half_shift <= layout_half;
          slot_shift <= layout_slot;
        end
        REG_JOB_DESC0: begin
          desc.tbs      <= pwdata[20:0];
          desc.bg       <= bg_e'(pwdata[24]);
          desc.rv       <= pwdata[26:25];
          desc.new_data <= pwdata[27];
          desc.lbrm     <= pwdata[28];
        end
        REG_JOB_DESC1: begin
          desc.g  <= pwdata[23:0];
          desc.qm <= pwdata[27:24];
          desc.nl <= pwdata[30:28];
        end
        REG_JOB_DESC2:   desc.tbs_lbrm <= pwdata[23:0];
        REG_JOB_DESC3: begin
          desc.slot     <= pwdata[7:0];
          desc.max_iter <= pwdata[13:8];
          desc.host_tag <= pwdata[31:16];
        end
        default:         ;
      endcase
    end
  end

  assign sb_base = {sb_base_hi, sb_base_lo, {SB_BASE_LOW_BIT{1'b0}}};

  // Push with the offset and iteration limit of this moment
  always_comb begin
    push_desc = desc;
    push_desc.max_iter = (desc.max_iter == '0) ? default_iter : desc.max_iter;
  end
  assign push_offset = offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_handle <= '0;
      any_pushed  <= 1'b0;
    end else if (push) begin
      last_handle <= push_handle;
      any_pushed  <= 1'b1;
    end
  end

  // Write-one pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_request <= 1'b0;
      abort_ack     <= 1'b0;
      sweep_now     <= 1'b0;
    end else begin
      close_request <= write && (select == REG_CTRL) && pwdata[1];
      abort_ack     <= write && (select == REG_CTRL) && pwdata[2];
      sweep_now     <= write && (select == REG_CTRL) && pwdata[3];
    end
  end

  // Abort awaiting its acknowledge; the write wins a same-cycle abort
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_pending <= 1'b0;
    end else if (write && (select == REG_CTRL) && pwdata[2]) begin
      abort_pending <= 1'b0;
    end else if (abort_valid) begin
      abort_pending <= 1'b1;
    end
  end

  // Interrupt status: a bit set by hardware in the cycle software clears it stays set
  always_ff @(posedge clk) begin
    if (!rst_n) mode_failed_q <= 1'b0;
    else mode_failed_q <= (mode == MODE_FAILED);
  end

  always_comb begin
    irq_set              = '0;
    irq_set.result       = result_sent;
    irq_set.commit       = commit_valid;
    irq_set.aborted      = abort_valid;
    irq_set.array_failed = (mode == MODE_FAILED) && !mode_failed_q;
    irq_set.sb_error     = sb_error;
    irq_set.reject       = rejected;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~((write && (select == REG_IRQ_STATUS))
                                    ? pwdata[IRQ_BITS-1:0] : '0)) | IRQ_BITS'(irq_set);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) irq <= 1'b0;
    else irq <= |(irq_status & irq_enable[IRQ_BITS-1:0]);
  end

  // Statistics
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeps_passed <= '0;
      sweeps_failed <= '0;
      decode_cycles <= '0;
    end else begin
      if (sweep_passed && (sweeps_passed != '1)) sweeps_passed <= sweeps_passed + 1'b1;
      if (sweep_failed && (sweeps_failed != '1)) sweeps_failed <= sweeps_failed + 1'b1;
      if (decoder_busy) decode_cycles <= decode_cycles + 1'b1;
    end
  end

  // Count the epochs that started a job and have not committed. Epochs
  // commit in order and an abort takes every uncommitted one.
  assign new_epoch = job_started && (!started_any || (job_epoch != last_started));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_started <= '0;
      started_any  <= 1'b0;
      uncommitted  <= '0;
    end else begin
      if (job_started) last_started <= job_epoch;
      if (abort_valid) begin
        started_any <= 1'b0;
        uncommitted <= '0;
      end else begin
        if (job_started) started_any <= 1'b1;
        if (new_epoch && !(commit_valid && (uncommitted != '0))) begin
          if (uncommitted != UNCOMMITTED_MAX) uncommitted <= uncommitted + 1'b1;
        end else if (!new_epoch && commit_valid && (uncommitted != '0)) begin
          uncommitted <= uncommitted - 1'b1;
        end
      end
    end
  end

  // Unused parts of the flag vectors
  logic unused;
  assign unused = irq_enable[IRQ_ENABLE_BITS-1];

endmodule
