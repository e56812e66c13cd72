// Sweep engine with its signature register

module sx_test_sweep
  import sx_pkg::*;
  import sx_sweep_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sx_sweep_if.tester     sweep,
    sx_lane_test_if.tester lane_test,

    // Configuration
    input logic        sweep_now,
    input logic [23:0] sweep_force,

    // Epoch manager and repair map
    input  logic                      sweep_wanted,
    input  logic                      sweep_hold,
    input  group_mask_t               failed,
    output logic                      sweep_start,
    output logic                      sweep_pass,
    output logic                      sweep_fail,
    output logic        [GROUP_W-1:0] fail_group,

    // Statistics
    output logic        sweep_active,
    output logic [31:0] sweep_cycles
);

  localparam int SETTLE_CYCLES = 4;
  localparam int RESP_TIMEOUT = 16;
  localparam int BEAT_INDEX_W = $clog2(SWEEP_BEATS + 1);
  localparam int TIMER_W = 5;
  localparam int CHUNKS = 8;
  localparam int CHUNK_W = SWEEP_MISR_W / CHUNKS;
  localparam int DATA_W = GROUP_LANES * POST_W;

  typedef enum logic [2:0] {
    SWEEP_IDLE,
    SWEEP_PICK,
    SWEEP_REQUEST,
    SWEEP_SETTLE,
    SWEEP_DRIVE,
    SWEEP_COLLECT,
    SWEEP_COMPARE,
    SWEEP_DECIDE
  } sweep_state_e;

  sweep_state_e                    state;
  logic         [     GROUP_W-1:0] group;
  logic         [     TIMER_W-1:0] timer;
  logic         [            31:0] cycles;

  // Forced slots
  logic         [            23:0] busy_count;
  logic                            force_due;
  logic                            now_pending;

  // Array hand-over
  logic                            request_q;
  logic                            active_q;
  logic                            granted;

  // Program fetch and drive
  logic         [BEAT_INDEX_W-1:0] fetch_index;
  logic         [SWEEP_BEAT_W-1:0] beat_q;
  logic                            beat_valid_q;

  // Responses
  logic         [SWEEP_MISR_W-1:0] misr_q;
  logic         [SWEEP_RESP_W-1:0] response;
  logic         [BEAT_INDEX_W-1:0] resp_count;
  logic         [      CHUNKS-1:0] chunk_equal_q;
  logic                            count_equal_q;
  logic                            group_ok;

  assign granted = request_q && sweep.test_grant;

  // Count busy cycles since the last group test
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_count <= '0;
      force_due  <= 1'b0;
    end else begin
      if (state == SWEEP_DECIDE) begin
        busy_count <= '0;
      end else if (!sweep.decoder_idle && busy_count != '1) begin
        busy_count <= busy_count + 1'b1;
      end
      force_due <= (busy_count >= sweep_force);
    end
  end

  // Keep a sweep request from the host until a sweep starts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_pending <= 1'b0;
    end else if (sweep_start) begin
      now_pending <= 1'b0;
    end else if (sweep_now) begin
      now_pending <= 1'b1;
    end
  end

  // Start no sweep in the cycle that reports the last one, because the epoch
  // manager has not yet taken its commits
  assign sweep_start = (state == SWEEP_IDLE) && !sweep_hold && !sweep_pass && !sweep_fail &&
      (sweep_wanted || now_pending || force_due);

  // Walk the groups, one test per grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= SWEEP_IDLE;
      group      <= '0;
      timer      <= '0;
      sweep_pass <= 1'b0;
      sweep_fail <= 1'b0;
      fail_group <= '0;
    end else begin
      sweep_pass <= 1'b0;
      sweep_fail <= 1'b0;
      case (state)
        SWEEP_IDLE: begin
          group <= '0;
          if (sweep_start) state <= SWEEP_PICK;
        end
        SWEEP_PICK: begin
          if (group == GROUP_W'(GROUPS)) begin
            sweep_pass <= 1'b1;
            state      <= SWEEP_IDLE;
          end else if (failed[group]) begin
            group <= group + 1'b1;
          end else begin
            state <= SWEEP_REQUEST;
          end
        end
        SWEEP_REQUEST: begin
          timer <= '0;
          if (granted) state <= SWEEP_SETTLE;
        end
        SWEEP_SETTLE: begin
          timer <= timer + 1'b1;
          if (timer == TIMER_W'(SETTLE_CYCLES - 1)) state <= SWEEP_DRIVE;
        end
        SWEEP_DRIVE: begin
          timer <= '0;
          if (fetch_index == BEAT_INDEX_W'(SWEEP_BEATS - 1)) state <= SWEEP_COLLECT;
        end
        SWEEP_COLLECT: begin
          timer <= lane_test.resp_valid ? '0 : timer + 1'b1;
          if (resp_count == BEAT_INDEX_W'(SWEEP_BEATS) || timer == TIMER_W'(RESP_TIMEOUT)) begin
            state <= SWEEP_COMPARE;
          end
        end
        SWEEP_COMPARE: begin
          state <= SWEEP_DECIDE;
        end
        default: begin
          if (group_ok) begin
            group <= group + 1'b1;
            state <= SWEEP_PICK;
          end else begin
            sweep_fail <= 1'b1;
            fail_group <= group;
            state      <= SWEEP_IDLE;
          end
        end
      endcase
    end
  end

  // Ask for the array when no loaded code block waits, or when forced
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      active_q  <= 1'b0;
    end else begin
      if (state == SWEEP_REQUEST && !granted) begin
        request_q <= (sweep.decoder_idle && !sweep.bank_waiting) || force_due;
      end else if (state == SWEEP_DECIDE || state == SWEEP_IDLE) begin
        request_q <= 1'b0;
      end
      active_q <= (state == SWEEP_REQUEST && granted) ||
          (active_q && state != SWEEP_DECIDE && state != SWEEP_IDLE);
    end
  end

  assign sweep.test_request = request_q;

  // Fetch the stored beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_index <= '0;
    end else begin
      if (state == SWEEP_DRIVE) begin
        fetch_index <= fetch_index + 1'b1;
      end else begin
        fetch_index <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= (state == SWEEP_DRIVE);
    end
  end

  always_ff @(posedge clk) begin
    if (state == SWEEP_DRIVE) beat_q <= SWEEP_PROGRAM[fetch_index];
  end

  // Drive the group under test
  assign lane_test.active = active_q;
  assign lane_test.group = group;
  assign lane_test.valid = beat_valid_q;
  assign lane_test.data = beat_q[DATA_W-1:0];
  assign lane_test.rotate = beat_q[DATA_W+:SHIFT_W];
  assign lane_test.np_op = beat_q[DATA_W+SHIFT_W+:2];
  assign lane_test.stage = beat_q[DATA_W+SHIFT_W+2+:2];

  // Compact the responses
  assign response = {lane_test.resp_flags, lane_test.resp_data};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      misr_q     <= '0;
      resp_count <= '0;
    end else if (state == SWEEP_SETTLE) begin
      misr_q     <= '0;
      resp_count <= '0;
    end else if (active_q && lane_test.resp_valid) begin
      misr_q <= {misr_q[SWEEP_MISR_W-2:0], 1'b0} ^
          (misr_q[SWEEP_MISR_W-1] ? SWEEP_MISR_POLY : '0) ^ response;
      if (resp_count != '1) resp_count <= resp_count + 1'b1;
    end
  end

  // Compare with the signature in two steps
  always_ff @(posedge clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_equal_q[c] <= misr_q[c*CHUNK_W+:CHUNK_W] == SWEEP_SIGNATURE[c*CHUNK_W+:CHUNK_W];
    end
    count_equal_q <= (resp_count == BEAT_INDEX_W'(SWEEP_BEATS));
  end

  assign group_ok = (&chunk_equal_q) && count_equal_q;

  // Sweep time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles       <= '0;
      sweep_cycles <= '0;
      sweep_active <= 1'b0;
    end else begin
      if (sweep_start) begin
        cycles <= 32'd1;
      end else if (cycles != '1) begin
        cycles <= cycles + 1'b1;
      end
      if (state == SWEEP_PICK && group == GROUP_W'(GROUPS)) sweep_cycles <= cycles;
      sweep_active <= (state != SWEEP_IDLE) || sweep_start;
    end
  end

  // Unused sweep fields
  logic unused;
  assign unused = sweep.sb_writes_idle;

endmodule
