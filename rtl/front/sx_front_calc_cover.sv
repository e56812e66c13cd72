// Calculator stage: covered column arcs and the reject code

module sx_front_calc_cover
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

  localparam int COLUMN_QUOTIENT_W = COL_W;
  localparam int ARCS = 2;

  typedef enum logic [3:0] {
    IDLE,
    SPAN,
    FILL,
    REMAIN,
    SEGMENT,
    STEP,
    POSITION,
    START,
    DIVIDE,
    FINISH,
    HOLD
  } state_e;

  state_e                             state;
  calc_work_t                         work;
  logic       [              E_W-1:0] llrs            [ARCS];
  pos_t                               low_bound;
  pos_t                               span;
  pos_t                               filler_end_clip;
  pos_t                               fill;
  pos_t                               first_lap;
  logic                               full            [ARCS];
  logic                               wrap            [ARCS];
  pos_t                               steps           [ARCS];
  pos_t                               last_step       [ARCS];
  pos_t                               last            [ARCS];
  logic                               start;
  logic                               divide_busy     [ARCS];
  logic                               divide_done     [ARCS];
  logic       [COLUMN_QUOTIENT_W-1:0] divide_quotient [ARCS];
  logic       [             ZC_W-1:0] divide_remainder[ARCS];
  logic                               divide_overflow [ARCS];
  cover_arc_t                         arc             [ARCS];

  assign in_ready  = (state == IDLE);
  assign out_valid = (state == HOLD);
  assign out_work  = work;
  assign start     = (state == START);
  assign llrs[0]   = work.job.e_low;
  assign llrs[1]   = work.job.e_high;

  // Stage sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
    end else begin
      case (state)
        IDLE:     if (in_valid) state <= SPAN;
        SPAN:     state <= FILL;
        FILL:     state <= REMAIN;
        REMAIN:   state <= SEGMENT;
        SEGMENT:  state <= STEP;
        STEP:     state <= POSITION;
        POSITION: state <= START;
        START:    state <= DIVIDE;
        DIVIDE:   if (!divide_busy[0] && !divide_busy[1]) state <= FINISH;
        FINISH:   state <= HOLD;
        HOLD:     if (out_ready) state <= IDLE;
        default:  state <= IDLE;
      endcase
    end
  end

  // Non-filler positions from k0 up to Ncb
  always_ff @(posedge clk) begin
    case (state)
      SPAN: begin
        low_bound <= (work.filler_start > work.job.k0) ? work.filler_start : work.job.k0;
        span <= work.job.ncb - work.job.k0;
        filler_end_clip <= (work.filler_end < work.job.ncb) ? work.filler_end : work.job.ncb;
      end
      FILL: begin
        fill <= (filler_end_clip > low_bound) ? filler_end_clip - low_bound : '0;
      end
      REMAIN: begin
        first_lap <= span - fill;
      end
      default: ;
    endcase
  end

  // Walk each E to its last position: the first lap from k0, or a second
  // lap from zero when E passes Ncb. A full arc covers all of [0, Ncb).
  for (genvar a = 0; a < ARCS; a++) begin : g_arc
    always_ff @(posedge clk) begin
      case (state)
        SEGMENT: begin
          full[a]  <= (llrs[a] >= E_W'(work.job.ncb_eff));
          wrap[a]  <= (llrs[a] > E_W'(first_lap));
          steps[a] <= (llrs[a] > E_W'(first_lap)) ? NCB_W'(llrs[a]) - first_lap : NCB_W'(llrs[a]);
        end
        STEP: begin
          last_step[a] <= (wrap[a] ? '0 : work.job.k0) + steps[a] - NCB_W'(1);
        end
        POSITION: begin
          if (full[a]) begin
            last[a] <= work.job.ncb - NCB_W'(1);
          end else if (!wrap[a] && (work.job.k0 >= work.filler_start)
                       && (work.job.k0 < work.filler_end)) begin
            last[a] <= last_step[a] + (work.filler_end - work.job.k0);
          end else if ((wrap[a] || (work.job.k0 < work.filler_start))
                       && (last_step[a] >= work.filler_start)) begin
            last[a] <= last_step[a] + NCB_W'(work.job.filler);
          end else begin
            last[a] <= last_step[a];
          end
        end
        default: ;
      endcase
    end

    // Column of the last position
    sx_divider #(
        .DIVIDEND_W(NCB_W),
        .DIVISOR_W (ZC_W),
        .QUOTIENT_W(COLUMN_QUOTIENT_W)
    ) u_column_divider (
        .clk      (clk),
        .rst_n    (rst_n),
        .start    (start),
        .dividend (last[a]),
        .divisor  (work.job.zc),
        .busy     (divide_busy[a]),
        .done     (divide_done[a]),
        .quotient (divide_quotient[a]),
        .remainder(divide_remainder[a]),
        .overflow (divide_overflow[a])
    );

    assign arc[a].full = full[a];
    assign arc[a].first_col = full[a] ? COL_W'(PUNCTURED_COLUMNS)
                                      : COL_W'(PUNCTURED_COLUMNS) + COL_W'(work.kq);
    assign arc[a].last_col = COL_W'(PUNCTURED_COLUMNS) + divide_quotient[a];
  end

  // Work record
  always_ff @(posedge clk) begin
    case (state)
      IDLE: begin
        if (in_valid) work <= in_work;
      end
      FINISH: begin
        work.job.cover_low <= arc[0];
        work.job.cover_high <= arc[1];
        work.job.reject <= reject_code(work.rows);
      end
      default: ;
    endcase
  end

  // Results the stage does not use
  logic unused;
  assign unused = divide_done[0] ^ divide_done[1] ^ divide_overflow[0] ^ divide_overflow[1]
                ^ (^divide_remainder[0]) ^ (^divide_remainder[1]);

endmodule
