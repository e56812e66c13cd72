// HARQ combine pass lane-group layout part

module sx_harq_pass_part
  import sx_pkg::*;
  import sx_harq_pkg::*;
#(
    localparam int PASS_W = $bits(pass_plan_t),
    localparam int KEPT_LANES = 16
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Plan table
    input  logic        [          PLANS-1:0][PASS_W-1:0] plans,
    // Oldest slot buffer, one lane group of the stored beat
    input  logic                                          head_valid,
    input  item_t                                         head_item,
    input  logic                                          head_error,
    input  logic        [     SLOT_BUF_W-1:0]             head_slot,
    input  logic        [     AXI_ADDR_W-1:0]             head_addr,
    output logic                                          head_pop,
    output logic                                          slot_rd_en,
    output logic        [SLOT_RAM_ADDR_W-1:0]             slot_rd_addr,
    input  logic        [     KEPT_LANES-1:0][ LLR_W-1:0] slot_rd_data,
    // Intake buffer, one lane group of the new beat
    input  logic                                          ibuf_full_valid,
    output logic                                          ibuf_full_ready,
    input  logic                                          ibuf_full_buffer,
    output logic                                          ibuf_rd_en,
    output logic                                          ibuf_rd_buffer,
    output logic        [    IBUF_ADDR_W-1:0]             ibuf_rd_word,
    input  logic        [     KEPT_LANES-1:0][ LLR_W-1:0] ibuf_rd_data,
    output logic                                          ibuf_release_valid,
    output logic                                          ibuf_release_buffer,
    // Writes to the soft buffer, one lane group of the beat
    output logic                                          aw_push,
    input  logic                                          aw_room,
    output aw_req_t                                       aw_req,
    output logic                                          w_valid,
    input  logic                                          w_ready,
    output logic        [     KEPT_LANES-1:0][ LLR_W-1:0] w_data,
    output logic                                          w_last,
    // Beats for the column staging, one lane group of the beat
    output logic                                          st_valid,
    input  logic                                          st_ready,
    output stage_meta_t                                   st_meta,
    output logic        [     KEPT_LANES-1:0][ LLR_W-1:0] st_data
);

  sx_ibuf_if ibuf ();

  pass_plan_t  plan_entry[PLANS];
  beat_t       slot_beat;
  beat_t       w_beat;
  stage_beat_t st_beat;

  // Unpack the plan table
  always_comb begin
    for (int plan = 0; plan < PLANS; plan++) begin
      plan_entry[plan] = pass_plan_t'(plans[plan]);
    end
  end

  // Carry the first lane group of every beat. The other lanes are tied to
  // zero at the inputs and left open at the outputs, so synthesis removes
  // their adders, pipeline and queue entries, which repeat the kept group.
  always_comb begin
    slot_beat = '0;
    ibuf.rd_data = '0;
    for (int lane = 0; lane < KEPT_LANES; lane++) begin
      slot_beat[lane] = slot_rd_data[lane];
      ibuf.rd_data[lane] = ibuf_rd_data[lane];
      w_data[lane] = w_beat[lane];
      st_data[lane] = st_beat.data[lane];
    end
  end

  assign st_meta             = st_beat.meta;

  // Intake buffer
  assign ibuf.full_valid     = ibuf_full_valid;
  assign ibuf_full_ready     = ibuf.full_ready;
  assign ibuf.full_buffer    = ibuf_full_buffer;
  assign ibuf.full_tag       = '0;
  assign ibuf_rd_en          = ibuf.rd_en;
  assign ibuf_rd_buffer      = ibuf.rd_buffer;
  assign ibuf_rd_word        = ibuf.rd_word;
  assign ibuf_release_valid  = ibuf.release_valid;
  assign ibuf_release_buffer = ibuf.release_buffer;

  sx_harq_pass u_pass (
      .clk         (clk),
      .rst_n       (rst_n),
      .plans       (plan_entry),
      .head_valid  (head_valid),
      .head_item   (head_item),
      .head_error  (head_error),
      .head_slot   (head_slot),
      .head_addr   (head_addr),
      .head_pop    (head_pop),
      .slot_rd_en  (slot_rd_en),
      .slot_rd_addr(slot_rd_addr),
      .slot_rd_data(slot_beat),
      .ibuf        (ibuf),
      .aw_push     (aw_push),
      .aw_room     (aw_room),
      .aw_req      (aw_req),
      .w_valid     (w_valid),
      .w_ready     (w_ready),
      .w_data      (w_beat),
      .w_last      (w_last),
      .st_valid    (st_valid),
      .st_ready    (st_ready),
      .st_beat     (st_beat)
  );

endmodule
