// Calculator stage: lifting size, K, N, Ncb and the E values

module sx_front_calc_lift
  import sx_pkg::*;
  import sx_front_pkg::*;
  import sx_lift_pkg::LIFT_SIZES;
  import sx_lift_pkg::LIFT_SIZE;
  import sx_lift_pkg::LIFT_SET;
  import sx_lift_pkg::LIFT_EXPONENT;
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

  typedef enum logic [3:0] {
    IDLE,
    PREPARE,
    START,
    DIVIDE,
    ROUND,
    COMPARE,
    SELECT,
    SIZE,
    BUFFER,
    HOLD
  } state_e;

  state_e                      state;
  calc_work_t                  work;
  logic                        start;
  logic       [      KB_W-1:0] kb;
  logic       [  ZC_MIN_W-1:0] zc_min;
  logic       [LIFT_SIZES-1:0] fits;
  logic       [LIFT_SIZES-1:0] first_fit;
  zc_t                         select_zc;
  logic       [     ILS_W-1:0] select_ils;
  logic       [  ZC_EXP_W-1:0] select_exp;
  logic                        zc_busy;
  logic                        zc_done;
  logic       [  ZC_MIN_W-1:0] zc_quotient;
  logic       [      KB_W-1:0] zc_remainder;
  logic                        zc_overflow;
  logic                        rows_busy;
  logic                        rows_done;
  logic       [  G_W+NL_W-1:0] rows_product;
  logic                        llrs_busy;
  logic                        llrs_done;
  logic       [G_W+NLQM_W-1:0] llrs_product;
  pos_t                        ncb_limited;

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
        DIVIDE:  if (!zc_busy && !rows_busy && !llrs_busy) state <= ROUND;
        ROUND:   state <= COMPARE;
        COMPARE: state <= SELECT;
        SELECT:  state <= SIZE;
        SIZE:    state <= BUFFER;
        BUFFER:  state <= HOLD;
        HOLD:    if (out_ready) state <= IDLE;
        default: state <= IDLE;
      endcase
    end
  end

  // Information columns
  always_ff @(posedge clk) begin
    if (state == PREPARE) begin
      if (work.job.desc.bg == BG1) kb <= KB_W'(BG1_KB);
      else if (work.b > B_W'(BG2_KB_B_HIGH)) kb <= KB_W'(BG2_KB_HIGH);
      else if (work.b > B_W'(BG2_KB_B_MID)) kb <= KB_W'(BG2_KB_MID);
      else if (work.b > B_W'(BG2_KB_B_LOW)) kb <= KB_W'(BG2_KB_LOW);
      else kb <= KB_W'(BG2_KB_MIN);
    end
  end

  // Smallest Zc with Kb Zc >= K', before rounding to a lifting size
  sx_divider #(
      .DIVIDEND_W(KP_W),
      .DIVISOR_W (KB_W),
      .QUOTIENT_W(ZC_MIN_W)
  ) u_zc_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .dividend (work.job.kprime),
      .divisor  (kb),
      .busy     (zc_busy),
      .done     (zc_done),
      .quotient (zc_quotient),
      .remainder(zc_remainder),
      .overflow (zc_overflow)
  );

  // Rows of a low code block, Nl floor(q / C)
  sx_front_multiplier #(
      .MULTIPLICAND_W(G_W),
      .MULTIPLIER_W  (NL_W)
  ) u_rows_multiplier (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .multiplicand(work.q_per_cb),
      .multiplier  (work.job.desc.nl),
      .busy        (rows_busy),
      .done        (rows_done),
      .product     (rows_product)
  );

  // LLRs of a low code block, Nl Qm floor(q / C)
  sx_front_multiplier #(
      .MULTIPLICAND_W(G_W),
      .MULTIPLIER_W  (NLQM_W)
  ) u_llrs_multiplier (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .multiplicand(work.q_per_cb),
      .multiplier  (work.nlqm),
      .busy        (llrs_busy),
      .done        (llrs_done),
      .product     (llrs_product)
  );

  // Compare every lifting size at once; the sizes are sorted, so the first
  // one that fits is where the compare vector turns from zero to one
  always_ff @(posedge clk) begin
    if (state == COMPARE) begin
      for (int i = 0; i < LIFT_SIZES; i++) begin
        fits[i] <= (ZC_MIN_W'(LIFT_SIZE[i]) >= zc_min);
      end
    end
  end

  assign first_fit = fits & ~{fits[LIFT_SIZES-2:0], 1'b0};

  always_comb begin
    select_zc  = '0;
    select_ils = '0;
    select_exp = '0;
    for (int i = 0; i < LIFT_SIZES; i++) begin
      select_zc  = select_zc | (first_fit[i] ? LIFT_SIZE[i] : '0);
      select_ils = select_ils | (first_fit[i] ? LIFT_SET[i] : '0);
      select_exp = select_exp | (first_fit[i] ? LIFT_EXPONENT[i] : '0);
    end
  end

  // Limited buffer
  assign ncb_limited = (work.job.desc.lbrm && !work.ncb_lbrm_over && (work.ncb_lbrm < work.n))
                     ? work.ncb_lbrm : work.n;

  // Work record
  always_ff @(posedge clk) begin
    case (state)
      IDLE: begin
        if (in_valid) work <= in_work;
      end

      ROUND: begin
        zc_min <= zc_quotient + ZC_MIN_W'(zc_remainder != '0);
        work.rows.lbrm_zero <= work.job.desc.lbrm && (work.job.desc.tbs_lbrm == '0);
        work.job.row_len_low <= rows_product[E_W-1:0];
        // Equal shares leave no high code block, so the high E is the low E
        work.job.row_len_high <= rows_product[E_W-1:0] +
            ((work.job.r_high != work.job.c) ? E_W'(work.job.desc.nl) : '0);
        work.job.e_low <= llrs_product[E_W-1:0];
        work.job.e_high <= llrs_product[E_W-1:0] +
            ((work.job.r_high != work.job.c) ? E_W'(work.nlqm) : '0);
      end

      SELECT: begin
        work.job.zc <= select_zc;
        work.job.ils <= select_ils;
        work.job.zc_exp <= select_exp;
        work.rows.no_lifting <= !fits[LIFT_SIZES-1] || zc_overflow;
      end

      SIZE: begin
        if (work.job.desc.bg == BG1) begin
          work.k <= KP_W'(work.job.zc) * KP_W'(BG1_KB);
          work.n <= NCB_W'(work.job.zc) * NCB_W'(BG1_CODE_COLUMNS);
        end else begin
          work.k <= KP_W'(work.job.zc) * KP_W'(BG2_KB);
          work.n <= NCB_W'(work.job.zc) * NCB_W'(BG2_CODE_COLUMNS);
        end
      end

      BUFFER: begin
        work.job.filler <= work.k - work.job.kprime;
        work.job.ncb <= ncb_limited;
      end

      default: ;
    endcase
  end

  // Results the stage does not use
  logic unused;
  assign unused = zc_done ^ rows_done ^ llrs_done ^ (^rows_product[G_W+NL_W-1:E_W])
                ^ (^llrs_product[G_W+NLQM_W-1:E_W]);

endmodule
