// Calculator stage: K', the E split and the limited-buffer size

module sx_front_calc_split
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

  localparam int KPRIME_QUOTIENT_W = KP_W;
  localparam int LBRM_DIVISOR_W = CB_W + 1;

  typedef enum logic [2:0] {
    IDLE,
    PREPARE,
    START,
    DIVIDE,
    FINISH,
    HOLD
  } state_e;

  state_e                             state;
  calc_work_t                         work;
  logic                               start;
  logic       [           TBS3_W-1:0] tbs3;
  logic       [   LBRM_DIVISOR_W-1:0] c2;
  logic                               kprime_busy;
  logic                               kprime_done;
  logic       [KPRIME_QUOTIENT_W-1:0] kprime_quotient;
  logic       [             CB_W-1:0] kprime_remainder;
  logic                               kprime_overflow;
  logic                               share_busy;
  logic                               share_done;
  logic       [              G_W-1:0] share_quotient;
  logic       [             CB_W-1:0] share_remainder;
  logic                               share_overflow;
  logic                               lbrm_busy;
  logic                               lbrm_done;
  pos_t                               lbrm_quotient;
  logic       [   LBRM_DIVISOR_W-1:0] lbrm_remainder;
  logic                               lbrm_overflow;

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
        DIVIDE:  if (!kprime_busy && !share_busy && !lbrm_busy) state <= FINISH;
        FINISH:  state <= HOLD;
        HOLD:    if (out_ready) state <= IDLE;
        default: state <= IDLE;
      endcase
    end
  end

  // Divisors and the limited-buffer dividend
  always_ff @(posedge clk) begin
    if (state == PREPARE) begin
      tbs3 <= {work.job.desc.tbs_lbrm, 1'b0} + TBS3_W'(work.job.desc.tbs_lbrm);
      c2   <= {work.job.c, 1'b0};
    end
  end

  // B / C, before the code-block CRCs are added
  sx_divider #(
      .DIVIDEND_W(B_W),
      .DIVISOR_W (CB_W),
      .QUOTIENT_W(KPRIME_QUOTIENT_W)
  ) u_kprime_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .dividend (work.b),
      .divisor  (work.job.c),
      .busy     (kprime_busy),
      .done     (kprime_done),
      .quotient (kprime_quotient),
      .remainder(kprime_remainder),
      .overflow (kprime_overflow)
  );

  // q / C, the rows of a low code block and the count of high ones
  sx_divider #(
      .DIVIDEND_W(G_W),
      .DIVISOR_W (CB_W),
      .QUOTIENT_W(G_W)
  ) u_share_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .dividend (work.q),
      .divisor  (work.job.c),
      .busy     (share_busy),
      .done     (share_done),
      .quotient (share_quotient),
      .remainder(share_remainder),
      .overflow (share_overflow)
  );

  // 3 TBS_LBRM / 2C; an overflow means more than any N
  sx_divider #(
      .DIVIDEND_W(TBS3_W),
      .DIVISOR_W (LBRM_DIVISOR_W),
      .QUOTIENT_W(NCB_W)
  ) u_lbrm_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .dividend (tbs3),
      .divisor  (c2),
      .busy     (lbrm_busy),
      .done     (lbrm_done),
      .quotient (lbrm_quotient),
      .remainder(lbrm_remainder),
      .overflow (lbrm_overflow)
  );

  // Work record
  always_ff @(posedge clk) begin
    case (state)
      IDLE: begin
        if (in_valid) work <= in_work;
      end

      FINISH: begin
        work.job.kprime <= kprime_quotient + ((work.job.c > CB_W'(1)) ? KP_W'(CB_CRC_LENGTH) : '0);
        work.job.r_high <= work.job.c - share_remainder;
        work.q_per_cb <= share_quotient;
        work.ncb_lbrm <= lbrm_quotient;
        work.ncb_lbrm_over <= lbrm_overflow;
        work.rows.cb_divisible <= (work.job.c > CB_W'(1))
            && ((kprime_remainder != '0) || kprime_overflow);
        work.rows.g_short <= (work.q < G_W'(work.job.c));
      end

      default: ;
    endcase
  end

  // Results the stage does not use
  logic unused;
  assign unused = kprime_done ^ share_done ^ share_overflow ^ lbrm_done ^ (^lbrm_remainder);

endmodule
