// Bank step of the group test

module sx_test_bank
  import sx_pkg::*;
  import sx_sweep_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sweep engine
    input  logic                          start,
    input  logic [           GROUP_W-1:0] group,
    output logic                          beat,
    output logic                          beat_ahead,
    output logic [GROUP_LANES*POST_W-1:0] beat_data,
    output logic                          done,
    output logic                          pass,

    // Store
    output logic                          hold,
    output logic                          select,
    output logic [           GROUP_W-1:0] read_group,
    output logic                          load,
    output logic [GROUP_LANES*POST_W-1:0] load_data,
    input  logic                          read_valid,
    input  logic [GROUP_LANES*POST_W-1:0] read_data
);

  localparam int STEP_W = 3;
  localparam int QUIET_W = 5;
  localparam int READ_W = $clog2(SWEEP_BANK_READS + 1);
  localparam int RESP_TIMEOUT = 16;

  // Issue slots, counted from the cycle the hold is first seen by the store.
  // The two cycles before the first write let a column taken just before the
  // hold finish its write, the odd half of a split column included.
  localparam int LOAD_FIRST = 2;
  localparam int LOAD_SECOND = 4;
  localparam int DECODE_FIRST = 4;
  localparam int DECODE_SECOND = 6;
  localparam int ISSUE_LAST = DECODE_SECOND;

  typedef enum logic [1:0] {
    BANK_IDLE,
    BANK_RUN,
    BANK_CHECK
  } bank_state_e;

  bank_state_e                    state;
  logic        [      STEP_W-1:0] step;
  logic        [      READ_W-1:0] reads;
  logic        [     QUIET_W-1:0] quiet;
  logic        [SWEEP_MISR_W-1:0] misr_q;
  logic                           select_q;
  logic                           collected;
  logic                           equal_q;

  assign collected = (reads == READ_W'(SWEEP_BANK_READS)) || (quiet == QUIET_W'(RESP_TIMEOUT));

  // Hold the load from the start to the check, and walk the issue slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state    <= BANK_IDLE;
      step     <= '0;
      select_q <= 1'b0;
      done     <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        BANK_IDLE: begin
          step <= '0;
          if (start) state <= BANK_RUN;
        end
        BANK_RUN: begin
          if (step != STEP_W'(ISSUE_LAST + 1)) step <= step + 1'b1;
          if (collected && step > STEP_W'(ISSUE_LAST)) state <= BANK_CHECK;
        end
        default: begin
          // Test the other bank next time
          done     <= 1'b1;
          select_q <= !select_q;
          state    <= BANK_IDLE;
        end
      endcase
    end
  end

  // Write the load-leg vectors from here and the decode-leg vectors through
  // the node processors
  assign load = (state == BANK_RUN) &&
      (step == STEP_W'(LOAD_FIRST) || step == STEP_W'(LOAD_SECOND));
  assign load_data = (step == STEP_W'(LOAD_FIRST)) ? SWEEP_BANK_VECTORS[0] : SWEEP_BANK_VECTORS[1];
  assign beat = (state == BANK_RUN) &&
      (step == STEP_W'(DECODE_FIRST) || step == STEP_W'(DECODE_SECOND));
  assign beat_ahead = (state == BANK_RUN) &&
      (step == STEP_W'(DECODE_FIRST - 1) || step == STEP_W'(DECODE_SECOND - 1));
  assign beat_data = (step == STEP_W'(DECODE_FIRST)) ?
      SWEEP_BANK_VECTORS[SWEEP_BANK_LOAD_WRITES] : SWEEP_BANK_VECTORS[SWEEP_BANK_LOAD_WRITES+1];

  assign hold = (state != BANK_IDLE);
  assign select = select_q;
  assign read_group = group;

  // Compact the read-back; a step whose reads stop ends at the time-out
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      quiet <= '0;
    end else if (read_valid) begin
      quiet <= '0;
    end else if (step > STEP_W'(ISSUE_LAST) && quiet != QUIET_W'(RESP_TIMEOUT)) begin
      quiet <= quiet + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      misr_q <= '0;
      reads  <= '0;
    end else if (state == BANK_RUN && read_valid) begin
      misr_q <= {misr_q[SWEEP_MISR_W-2:0], 1'b0} ^
          (misr_q[SWEEP_MISR_W-1] ? SWEEP_MISR_POLY : '0) ^ SWEEP_MISR_W'(read_data);
      if (reads != '1) reads <= reads + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    equal_q <= (misr_q == SWEEP_BANK_SIGNATURE) && (reads == READ_W'(SWEEP_BANK_READS));
  end

  assign pass = equal_q;

endmodule
