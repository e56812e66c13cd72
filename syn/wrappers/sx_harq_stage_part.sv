// HARQ column staging bit-plane layout part

module sx_harq_stage_part
  import sx_pkg::*;
  import sx_harq_pkg::*;
#(
    localparam int STAGE_W = $bits(stage_plan_t),
    localparam int PLANE   = 0
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Plan table
    input  logic        [   PLANS-1:0][STAGE_W-1:0] plans,
    // Combined beats, one bit of every LLR
    input  logic                                    st_valid,
    output logic                                    st_ready,
    input  stage_meta_t                             st_meta,
    input  logic        [LLR_BEAT-1:0]              st_bits,
    // Bank claim
    output logic                                    load_claim_valid,
    input  logic                                    load_claim_ready,
    output zc_t                                     load_claim_zc,
    // Columns, one bit of every LLR
    output logic                                    load_col_valid,
    input  logic                                    load_col_ready,
    output col_t                                    load_col,
    output logic        [  ZC_MAX-1:0]              load_col_bits,
    // Load complete
    output logic                                    load_done_valid,
    input  logic                                    load_done_ready,
    output decode_cb_t                              load_done_cb,
    // Plan no longer needed
    output logic                                    free_valid,
    output logic        [  PLAN_W-1:0]              free_index
);

  sx_load_if load ();

  stage_plan_t plan_entry[PLANS];
  stage_beat_t st_beat;

  // Unpack the plan table
  always_comb begin
    for (int plan = 0; plan < PLANS; plan++) begin
      plan_entry[plan] = stage_plan_t'(plans[plan]);
    end
  end

  // Carry one bit plane of the LLRs. The other planes are tied to zero, so
  // synthesis removes their rotates and staging registers, which repeat the
  // kept plane bit for bit.
  always_comb begin
    st_beat.meta = st_meta;
    st_beat.data = '0;
    for (int lane = 0; lane < LLR_BEAT; lane++) begin
      st_beat.data[lane][PLANE] = st_bits[lane];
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
