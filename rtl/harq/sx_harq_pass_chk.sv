// Combine pass checker

module sx_harq_pass_chk
  import sx_pkg::*;
  import sx_harq_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      head_valid,
    input logic                      head_pop,
    input item_t                     head_item,
    input logic                      full_valid,
    input logic                      full_ready,
    input cb_tag_t                   full_tag,
    input logic                      rd_en,
    input logic    [IBUF_ADDR_W-1:0] rd_word,
    input logic                      w_push,
    input logic                      w_room,
    input logic                      st_push,
    input logic                      st_room
);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);

  // The intake buffer handed over is the code block about to be combined
  a_buffer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      full_valid && full_ready |-> head_item.cb_first && (full_tag.r == head_item.r));

  a_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> int'(rd_word) < IBUF_WORDS);

  // Credits keep both output queues from overflowing
  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n) w_push |-> w_room);

  a_st_room :
  assert property (@(posedge clk) disable iff (!rst_n) st_push |-> st_room);

endmodule

bind sx_harq_pass sx_harq_pass_chk u_sx_harq_pass_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .head_valid(head_valid),
    .head_pop  (head_pop),
    .head_item (head_item),
    .full_valid(ibuf.full_valid),
    .full_ready(ibuf.full_ready),
    .full_tag  (ibuf.full_tag),
    .rd_en     (ibuf.rd_en),
    .rd_word   (ibuf.rd_word),
    .w_push    (w_push),
    .w_room    (unused_w_in_ready),
    .st_push   (st_push),
    .st_room   (unused_st_in_ready)
);
