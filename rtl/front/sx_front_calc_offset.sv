// Calculator stage: Ncb' and k0

module sx_front_calc_offset
  import sx_pkg::*;
  import sx_front_pkg::*;
  import sx_front_k0_pkg::K0_FRACTION;
  import sx_front_k0_pkg::K0_FRACTION_W;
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

  localparam int PRODUCT_W = NCB_W + KQ_W;

  typedef enum logic [3:0] {
    IDLE,
    PREPARE,
    SCALE,
    START_DIVIDE,
    DIVIDE,
    START_OFFSET,
    OFFSET,
    FINISH,
    HOLD
  } state_e;

  state_e                         state;
  calc_work_t                     work;
  logic       [K0_FRACTION_W-1:0] fraction;
  pos_t                           fillers_below;
  logic                           multiply_start;
  pos_t                           multiplicand;
  logic       [         KQ_W-1:0] multiplier;
  logic                           multiply_busy;
  logic                           multiply_done;
  logic       [    PRODUCT_W-1:0] product;
  logic                           divide_busy;
  logic                           divide_done;
  logic       [         KQ_W-1:0] divide_quotient;
  pos_t                           divide_remainder;
  logic                           divide_overflow;

  assign in_ready  = (state == IDLE);
  assign out_valid = (state == HOLD);
  assign out_work  = work;

  // Stage sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
    end else begin
      case (state)
        IDLE:         if (in_valid) state <= PREPARE;
        PREPARE:      state <= SCALE;
        SCALE:        if (!multiply_busy) state <= START_DIVIDE;
        START_DIVIDE: state <= DIVIDE;
        DIVIDE:       if (!divide_busy) state <= START_OFFSET;
        START_OFFSET: state <= OFFSET;
        OFFSET:       if (!multiply_busy) state <= FINISH;
        FINISH:       state <= HOLD;
        HOLD:         if (out_ready) state <= IDLE;
        default:      state <= IDLE;
      endcase
    end
  end

  // x Ncb first, then floor(x Ncb / N) Zc on the same multiplier
  assign fraction       = K0_FRACTION[work.job.desc.bg][work.job.desc.rv];
  assign multiply_start = (state == PREPARE) || (state == START_OFFSET);
  assign multiplicand   = (state == PREPARE) ? work.job.ncb : NCB_W'(work.job.zc);
  assign multiplier     = (state == PREPARE) ? fraction : divide_quotient;

  sx_front_multiplier #(
      .MULTIPLICAND_W(NCB_W),
      .MULTIPLIER_W  (KQ_W)
  ) u_multiplier (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (multiply_start),
      .multiplicand(multiplicand),
      .multiplier  (multiplier),
      .busy        (multiply_busy),
      .done        (multiply_done),
      .product     (product)
  );

  sx_divider #(
      .DIVIDEND_W(PRODUCT_W),
      .DIVISOR_W (NCB_W),
      .QUOTIENT_W(KQ_W)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (state == START_DIVIDE),
      .dividend (product),
      .divisor  (work.n),
      .busy     (divide_busy),
      .done     (divide_done),
      .quotient (divide_quotient),
      .remainder(divide_remainder),
      .overflow (divide_overflow)
  );

  // Fillers below Ncb, from the clipped filler range
  assign fillers_below = ((work.filler_end < work.job.ncb) ? work.filler_end : work.job.ncb)
                       - ((work.filler_start < work.job.ncb) ? work.filler_start : work.job.ncb);

  // Work record
  always_ff @(posedge clk) begin
    case (state)
      IDLE: begin
        if (in_valid) work <= in_work;
      end

      // Filler range in punctured positions
      PREPARE: begin
        work.filler_start <= NCB_W'(work.job.kprime) - NCB_W'({work.job.zc, 1'b0});
        work.filler_end   <= NCB_W'(work.k) - NCB_W'({work.job.zc, 1'b0});
      end

      SCALE: begin
        work.job.ncb_eff <= work.job.ncb - fillers_below;
      end

      START_OFFSET: begin
        work.kq <= divide_quotient;
        work.rows.ncb_short <= (work.job.ncb_eff == '0);
      end

      FINISH: begin
        work.job.k0 <= NCB_W'(product);
      end

      default: ;
    endcase
  end

  // Results the stage does not use
  logic unused;
  assign unused = multiply_done ^ divide_done ^ divide_overflow ^ (^divide_remainder)
                ^ (^product[PRODUCT_W-1:NCB_W]);

endmodule
