// Soft-buffer DMA layout part

module sx_sb_dma_part
  import sx_pkg::*;
  import sx_harq_pkg::*;
#(
    localparam int WALK_W = $bits(walk_plan_t)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Soft-buffer AXI
    output logic        [       AXI_ID_W-1:0]             sb_awid,
    output logic        [     AXI_ADDR_W-1:0]             sb_awaddr,
    output logic        [                7:0]             sb_awlen,
    output logic        [                2:0]             sb_awsize,
    output logic        [                1:0]             sb_awburst,
    output logic        [                3:0]             sb_awcache,
    output logic        [                2:0]             sb_awprot,
    output logic                                          sb_awvalid,
    input  logic                                          sb_awready,
    output logic        [     AXI_DATA_W-1:0]             sb_wdata,
    output logic        [     AXI_STRB_W-1:0]             sb_wstrb,
    output logic                                          sb_wlast,
    output logic                                          sb_wvalid,
    input  logic                                          sb_wready,
    input  logic        [       AXI_ID_W-1:0]             sb_bid,
    input  logic        [                1:0]             sb_bresp,
    input  logic                                          sb_bvalid,
    output logic                                          sb_bready,
    output logic        [       AXI_ID_W-1:0]             sb_arid,
    output logic        [     AXI_ADDR_W-1:0]             sb_araddr,
    output logic        [                7:0]             sb_arlen,
    output logic        [                2:0]             sb_arsize,
    output logic        [                1:0]             sb_arburst,
    output logic        [                3:0]             sb_arcache,
    output logic        [                2:0]             sb_arprot,
    output logic                                          sb_arvalid,
    input  logic                                          sb_arready,
    input  logic        [       AXI_ID_W-1:0]             sb_rid,
    input  logic        [     AXI_DATA_W-1:0]             sb_rdata,
    input  logic        [                1:0]             sb_rresp,
    input  logic                                          sb_rlast,
    input  logic                                          sb_rvalid,
    output logic                                          sb_rready,
    // Plan table
    input  logic        [          PLANS-1:0][WALK_W-1:0] plans,
    input  logic        [          PLANS-1:0]             plan_valid,
    // Drain tracker allocation
    input  logic                                          track_valid,
    output logic                                          track_ready,
    output logic        [        TRACK_W-1:0]             track_index,
    input  handle_t                                       track_handle,
    input  epoch_t                                        track_epoch,
    input  slot_t                                         track_slot,
    // Oldest slot buffer
    output logic                                          head_valid,
    output item_t                                         head_item,
    output logic                                          head_error,
    output logic        [     SLOT_BUF_W-1:0]             head_slot,
    output logic        [     AXI_ADDR_W-1:0]             head_addr,
    input  logic                                          head_pop,
    input  logic                                          slot_rd_en,
    input  logic        [SLOT_RAM_ADDR_W-1:0]             slot_rd_addr,
    output beat_t                                         slot_rd_data,
    // Writes from the combine pass
    input  logic                                          aw_push,
    output logic                                          aw_room,
    input  aw_req_t                                       aw_req,
    input  logic                                          w_valid,
    output logic                                          w_ready,
    input  beat_t                                         w_data,
    input  logic                                          w_last,
    // Drain
    output logic                                          drain_valid,
    output handle_t                                       drain_handle,
    output epoch_t                                        drain_epoch,
    // Status
    output logic                                          status_valid,
    output logic        [                1:0]             status_kind,
    output handle_t                                       status_handle,
    output cb_t                                           status_r,
    output logic                                          status_cb_ok,
    output logic        [         ITER_W-1:0]             status_iterations,
    output job_errors_t                                   status_errors,
    // Context table
    output logic                                          ctx_wr_err_valid,
    output slot_t                                         ctx_wr_err_slot,
    output slot_t                                         ctx_flag_slot,
    input  logic                                          ctx_flag_wr_err
);

  sx_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W)
  ) sb ();
  sx_drain_if drain ();
  sx_status_if status ();

  walk_plan_t plan_entry[PLANS];

  // Unpack the plan table
  always_comb begin
    for (int plan = 0; plan < PLANS; plan++) begin
      plan_entry[plan] = walk_plan_t'(plans[plan]);
    end
  end

  // Soft-buffer AXI
  assign sb_awid           = sb.awid;
  assign sb_awaddr         = sb.awaddr;
  assign sb_awlen          = sb.awlen;
  assign sb_awsize         = sb.awsize;
  assign sb_awburst        = sb.awburst;
  assign sb_awcache        = sb.awcache;
  assign sb_awprot         = sb.awprot;
  assign sb_awvalid        = sb.awvalid;
  assign sb.awready        = sb_awready;
  assign sb_wdata          = sb.wdata;
  assign sb_wstrb          = sb.wstrb;
  assign sb_wlast          = sb.wlast;
  assign sb_wvalid         = sb.wvalid;
  assign sb.wready         = sb_wready;
  assign sb.bid            = sb_bid;
  assign sb.bresp          = sb_bresp;
  assign sb.bvalid         = sb_bvalid;
  assign sb_bready         = sb.bready;
  assign sb_arid           = sb.arid;
  assign sb_araddr         = sb.araddr;
  assign sb_arlen          = sb.arlen;
  assign sb_arsize         = sb.arsize;
  assign sb_arburst        = sb.arburst;
  assign sb_arcache        = sb.arcache;
  assign sb_arprot         = sb.arprot;
  assign sb_arvalid        = sb.arvalid;
  assign sb.arready        = sb_arready;
  assign sb.rid            = sb_rid;
  assign sb.rdata          = sb_rdata;
  assign sb.rresp          = sb_rresp;
  assign sb.rlast          = sb_rlast;
  assign sb.rvalid         = sb_rvalid;
  assign sb_rready         = sb.rready;

  // Drain
  assign drain_valid       = drain.valid;
  assign drain_handle      = drain.handle;
  assign drain_epoch       = drain.epoch;

  // Status
  assign status_valid      = status.valid;
  assign status_kind       = status.kind;
  assign status_handle     = status.handle;
  assign status_r          = status.r;
  assign status_cb_ok      = status.cb_ok;
  assign status_iterations = status.iterations;
  assign status_errors     = status.errors;

  sx_sb_dma u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .sb              (sb),
      .plans           (plan_entry),
      .plan_valid      (plan_valid),
      .track_valid     (track_valid),
      .track_ready     (track_ready),
      .track_index     (track_index),
      .track_handle    (track_handle),
      .track_epoch     (track_epoch),
      .track_slot      (track_slot),
      .head_valid      (head_valid),
      .head_item       (head_item),
      .head_error      (head_error),
      .head_slot       (head_slot),
      .head_addr       (head_addr),
      .head_pop        (head_pop),
      .slot_rd_en      (slot_rd_en),
      .slot_rd_addr    (slot_rd_addr),
      .slot_rd_data    (slot_rd_data),
      .aw_push         (aw_push),
      .aw_room         (aw_room),
      .aw_req          (aw_req),
      .w_valid         (w_valid),
      .w_ready         (w_ready),
      .w_data          (w_data),
      .w_last          (w_last),
      .drain           (drain),
      .status          (status),
      .ctx_wr_err_valid(ctx_wr_err_valid),
      .ctx_wr_err_slot (ctx_wr_err_slot),
      .ctx_flag_slot   (ctx_flag_slot),
      .ctx_flag_wr_err (ctx_flag_wr_err)
  );

endmodule
