// Calculator stage: CRC length, code-block count and LLRs per layer

module sx_front_calc_segment
  import sx_pkg::*;
  import sx_front_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    output logic       in_ready,
    input  calc_work_t in_work,
    output logic       out_valid,
    input  logic       out_ready,
    output calc_work_t out_work
);

  localparam int CB_DIVISOR_W = $clog2(KCB_BG1);
  localparam int CB_QUOTIENT_W = CB_W;
  localparam logic [B_W-1:0] CB_LIMIT_BG1 = B_W'(CB_MAX * (KCB_BG1 - CB_CRC_LENGTH));
  localparam logic [B_W-1:0] CB_LIMIT_BG2 = B_W'(CB_MAX * (KCB_BG2 - CB_CRC_LENGTH));

  typedef enum logic [2:0] {
    IDLE,
    PREPARE,
    START,
    DIVIDE,
    FINISH,
    HOLD
  } state_e;

  state_e                         state;
  calc_work_t                     work;
  logic                           start;
  logic                           segmented;
  logic       [ CB_DIVISOR_W-1:0] cb_divisor;
  logic                           cb_busy;
  logic                           cb_done;
  logic       [CB_QUOTIENT_W-1:0] cb_quotient;
  logic       [ CB_DIVISOR_W-1:0] cb_remainder;
  logic                           cb_overflow;
  logic                           q_busy;
  logic                           q_done;
  logic       [          G_W-1:0] q_quotient;
  logic       [       NLQM_W-1:0] q_remainder;
  logic                           q_overflow;

  assign in_ready  = (state == IDLE);
  assign out_valid = (state == HOLD);
  assign out_work  = work;
  assign start     = (state == START);

  // Stage sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
    end else begin
      case (state)
        IDLE:    if (in_valid) state <= PREPARE;
        PREPARE: state <= START;
        START:   state <= DIVIDE;
        DIVIDE:  if (!cb_busy && !q_busy) state <= FINISH;
        FINISH:  state <= HOLD;
        HOLD:    if (out_ready) state <= IDLE;
        default: state <= IDLE;
      endcase
    end
  end

  // Code blocks of Kcb - 24 bits, rounded up
  assign cb_divisor = (work.job.desc.bg == BG1) ? CB_DIVISOR_W'(KCB_BG1 - CB_CRC_LENGTH)
                                       : CB_DIVISOR_W'(KCB_BG2 - CB_CRC_LENGTH);

  sx_divider #(
      .DIVIDEND_W(B_W),
      .DIVISOR_W (CB_DIVISOR_W),
      .QUOTIENT_W(CB_QUOTIENT_W)
  ) u_cb_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .dividend (work.b),
      .divisor  (cb_divisor),
      .busy     (cb_busy),
      .done     (cb_done),
      .quotient (cb_quotient),
      .remainder(cb_remainder),
      .overflow (cb_overflow)
  );

  // LLRs per layer and modulation symbol
  sx_divider #(
      .DIVIDEND_W(G_W),
      .DIVISOR_W (NLQM_W),
      .QUOTIENT_W(G_W)
  ) u_q_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .dividend (work.job.desc.g),
      .divisor  (work.nlqm),
      .busy     (q_busy),
      .done     (q_done),
      .quotient (q_quotient),
      .remainder(q_remainder),
      .overflow (q_overflow)
  );

  // Work record
  always_ff @(posedge clk) begin
    case (state)
      IDLE: begin
        if (in_valid) work <= in_work;
      end

      // Add the TB CRC and check the fields that need no division
      PREPARE: begin
        work.job.tb_crc24 <= (work.job.desc.tbs > TBS_W'(TB_CRC_SHORT_MAX_A));
        work.b <= B_W'(work.job.desc.tbs) + ((work.job.desc.tbs > TBS_W'(TB_CRC_SHORT_MAX_A)) ?
                                    B_W'(TB_CRC_LONG) : B_W'(TB_CRC_SHORT));
        work.nlqm <= NLQM_W'(work.job.desc.nl) * NLQM_W'(work.job.desc.qm);
        work.rows.qm <= !(work.job.desc.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8});
        work.rows.nl <= !(work.job.desc.nl inside {3'd1, 3'd2, 3'd3, 3'd4});
        work.rows.max_iter <= (work.job.desc.max_iter == '0);
      end

      // Check the code-block count limit on B
      START: begin
        work.rows.tbs_range <= (work.job.desc.tbs == '0)
            || (work.b > ((work.job.desc.bg == BG1) ? CB_LIMIT_BG1 : CB_LIMIT_BG2));
      end

      // Round C up, and C = 1 without segmentation
      FINISH: begin
        work.job.c <= segmented ? cb_quotient + CB_W'(cb_remainder != '0) : CB_W'(1);
        work.q <= q_quotient;
        work.rows.g_multiple <= (q_remainder != '0) || q_overflow;
      end

      default: ;
    endcase
  end

  assign segmented = (work.b > ((work.job.desc.bg == BG1) ? B_W'(KCB_BG1) : B_W'(KCB_BG2)));

  // Results the stage does not use
  logic unused;
  assign unused = cb_done ^ q_done ^ cb_overflow;

endmodule
