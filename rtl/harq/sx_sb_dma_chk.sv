// Soft-buffer DMA checker

module sx_sb_dma_chk
  import sx_pkg::*;
  import sx_harq_pkg::*;
#(
    parameter int SLOT_ROWS = 3,
    parameter int SLOT_ROW_SEL_W = 2
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 arvalid,
    input logic                                 arready,
    input logic [                 AXI_ID_W-1:0] arid,
    input logic [               AXI_ADDR_W-1:0] araddr,
    input logic [                AXI_LEN_W-1:0] arlen,
    input logic                                 awvalid,
    input logic                                 awready,
    input logic [               AXI_ADDR_W-1:0] awaddr,
    input logic [                AXI_LEN_W-1:0] awlen,
    input logic                                 wvalid,
    input logic                                 wready,
    input logic [               AXI_DATA_W-1:0] wdata,
    input logic                                 wlast,
    input logic                                 rvalid,
    input logic                                 rready,
    input logic [                 AXI_ID_W-1:0] rid,
    input logic                                 bvalid,
    input logic                                 bready,
    input logic [             SB_READS_OUT-1:0] id_busy,
    input logic [                   TRACKS-1:0] trk_valid,
    input logic [                  TRACK_W-1:0] trk_head,
    input logic [ $clog2(WRITES_OUT_MAX+1)-1:0] head_writes,
    input logic [$clog2(SB_SLOT_BUFFERS+1)-1:0] ring_count,
    input logic                                 walking,
    input logic                                 burst_found,
    input logic                                 head_pop,
    input logic                                 head_valid,
    input logic                                 rd_evt_push,
    input logic                                 rd_evt_room,
    input logic                                 wr_evt_push,
    input logic                                 wr_evt_room,
    input logic [               SLOT_BUF_W-1:0] ring_head,
    input logic [          SB_SLOT_BUFFERS-1:0] ring_ready,
    input logic                                 r_valid,
    input logic [               SLOT_BUF_W-1:0] r_slot,
    input logic                                 slot_rd_en,
    input logic [          SLOT_RAM_ADDR_W-1:0] slot_rd_addr,
    input logic [                SLOT_ROWS-1:0] row_rd_en,
    input logic [                SLOT_ROWS-1:0] row_wr_en
);

  // Nothing is offered or taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid && !rready && !bready);

  // Requests hold until taken
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arid
  ) && $stable(
      arlen
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  ));

  // Read data belongs to a read in flight
  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready |-> id_busy[rid]);

  // Write responses belong to the oldest job with writes in flight
  a_b_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid && bready |-> trk_valid[trk_head] && (head_writes != '0));

  // Slot buffers stay within the ring
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= $bits(
      ring_count
  )'(SB_SLOT_BUFFERS));

  // Every walked code block has a burst left to issue
  a_walk_progress :
  assert property (@(posedge clk) disable iff (!rst_n) walking |-> burst_found);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);

  // Error events always find room
  a_rd_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_evt_push |-> rd_evt_room);

  a_wr_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_evt_push |-> wr_evt_room);

  // Read data lands only in a slot buffer reserved for it and not yet given
  // to the combine pass. make formal proves the same expression by
  // k-induction (dv/formal/harq/sx_sb_dma_slot_prop.sv).
  logic [SLOT_BUF_W-1:0] landing_offset;

  assign landing_offset = (r_slot >= ring_head) ? r_slot - ring_head :
      SLOT_BUF_W'(r_slot + SB_SLOT_BUFFERS - ring_head);

  a_read_lands_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid |-> (r_slot < SLOT_BUF_W'(SB_SLOT_BUFFERS)) &&
      ($bits(
      ring_count
  )'(landing_offset) < ring_count) && !ring_ready[r_slot]);

  // Each slot RAM access enables exactly the row that holds its address
  logic [SLOT_ROW_SEL_W-1:0] read_row;

  assign read_row = slot_rd_addr[SLOT_RAM_ADDR_W-1-:SLOT_ROW_SEL_W];

  a_slot_read_row :
  assert property (@(posedge clk) disable iff (!rst_n) slot_rd_en |=> row_rd_en[$past(read_row)]);

  a_slot_read_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(row_rd_en));

  a_slot_write_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid |-> row_wr_en[r_slot[SLOT_BUF_W-1-:SLOT_ROW_SEL_W]]);

  a_slot_write_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(row_wr_en));

  a_slot_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) (|row_wr_en) |-> r_valid);

endmodule

bind sx_sb_dma sx_sb_dma_chk #(
    .SLOT_ROWS     (SLOT_ROWS),
    .SLOT_ROW_SEL_W(SLOT_ROW_SEL_W)
) u_sx_sb_dma_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .arvalid     (sb.arvalid),
    .arready     (sb.arready),
    .arid        (sb.arid),
    .araddr      (sb.araddr),
    .arlen       (sb.arlen),
    .awvalid     (sb.awvalid),
    .awready     (sb.awready),
    .awaddr      (sb.awaddr),
    .awlen       (sb.awlen),
    .wvalid      (sb.wvalid),
    .wready      (sb.wready),
    .wdata       (sb.wdata),
    .wlast       (sb.wlast),
    .rvalid      (sb.rvalid),
    .rready      (sb.rready),
    .rid         (sb.rid),
    .bvalid      (sb.bvalid),
    .bready      (sb.bready),
    .id_busy     (id_busy),
    .trk_valid   (trk_valid),
    .trk_head    (trk_head),
    .head_writes (trk_writes[trk_head]),
    .ring_count  (ring_count),
    .walking     (walk_state == WALK_ITEMS),
    .burst_found (burst_found),
    .head_pop    (head_pop),
    .head_valid  (head_valid),
    .rd_evt_push (rd_evt_push),
    .rd_evt_room (unused_rd_evt_in_ready),
    .wr_evt_push (wr_evt_push),
    .wr_evt_room (wr_evt_in_ready),
    .ring_head   (ring_head),
    .ring_ready  (ring_ready),
    .r_valid     (r_valid),
    .r_slot      (r_slot),
    .slot_rd_en  (slot_rd_en),
    .slot_rd_addr(slot_rd_addr),
    .row_rd_en   (row_rd_en),
    .row_wr_en   (row_wr_en)
);
