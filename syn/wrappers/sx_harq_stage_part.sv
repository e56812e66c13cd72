// HARQ column staging bit-plane layout part

module sx_harq_stage_part
  import sx_pkg::*;
  import sx_harq_pkg::*;
#(
    // Depth of the staging queue in sx_harq_pass
    localparam int ST_DEPTH = 6,
    localparam int META_W = $bits(stage_meta_t),
    localparam int QUEUE_W = META_W + LLR_BEAT,
    localparam int PLANE = 0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Plan table entry as the planner fills it
    input  logic                                 plan_fill_valid,
    input  logic        [            PLAN_W-1:0] plan_fill_index,
    input  stage_plan_t                          plan_fill,
    // Combined beats into the pass's staging queue, one bit of every LLR
    input  logic                                 st_push,
    input  stage_meta_t                          st_meta,
    input  logic        [          LLR_BEAT-1:0] st_bits,
    output logic        [$clog2(ST_DEPTH+1)-1:0] st_count,
    // Bank claim
    output logic                                 load_claim_valid,
    input  logic                                 load_claim_ready,
    output zc_t                                  load_claim_zc,
    // Columns, one bit of every LLR
    output logic                                 load_col_valid,
    input  logic                                 load_col_ready,
    output col_t                                 load_col,
    output logic        [            ZC_MAX-1:0] load_col_bits,
    // Load complete
    output logic                                 load_done_valid,
    input  logic                                 load_done_ready,
    output decode_cb_t                           load_done_cb,
    // Plan no longer needed
    output logic                                 free_valid,
    output logic        [            PLAN_W-1:0] free_index
);

  sx_load_if load ();

  stage_plan_t               plan_entry         [PLANS];
  stage_beat_t               st_beat;
  logic                      st_valid;
  logic                      st_ready;
  logic        [QUEUE_W-1:0] st_head;
  logic                      unused_st_in_ready;

  // Hold the plan table in flops, as the planner does, so that paths from
  // the plans start at a register as in the unit
  always_ff @(posedge clk) begin
    if (plan_fill_valid) begin
      plan_entry[plan_fill_index] <= plan_fill;
    end
  end

  // Queue the beats as the combine pass does, so that the column step of
  // the staging runs from the queue's flops to its read pointer as in the
  // unit, instead of from port to port.
  sx_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(ST_DEPTH)
  ) u_st_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (st_push),
      .in_ready (unused_st_in_ready),
      .in_data  ({st_meta, st_bits}),
      .out_valid(st_valid),
      .out_ready(st_ready),
      .out_data (st_head),
      .count    (st_count)
  );

  // Carry one bit plane of the LLRs. The other planes are tied to zero, so
  // synthesis removes their rotates and staging registers, which repeat the
  // kept plane bit for bit.
  always_comb begin
    st_beat.meta = stage_meta_t'(st_head[LLR_BEAT+:META_W]);
    st_beat.data = '0;
    for (int lane = 0; lane < LLR_BEAT; lane++) begin
      st_beat.data[lane][PLANE] = st_head[lane];
    end
    for (int lane = 0; lane < ZC_MAX; lane++) begin
      load_col_bits[lane] = load.col_data[lane][PLANE];
    end
  end

  // Store side
  assign load_claim_valid = load.claim_valid;
  assign load.claim_ready = load_claim_ready;
  assign load_claim_zc    = load.claim_zc;
  assign load_col_valid   = load.col_valid;
  assign load.col_ready   = load_col_ready;
  assign load_col         = load.col;
  assign load_done_valid  = load.done_valid;
  assign load.done_ready  = load_done_ready;
  assign load_done_cb     = load.done_cb;

  sx_harq_stage u_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .plans     (plan_entry),
      .st_valid  (st_valid),
      .st_ready  (st_ready),
      .st_beat   (st_beat),
      .load      (load),
      .free_valid(free_valid),
      .free_index(free_index)
  );

endmodule
