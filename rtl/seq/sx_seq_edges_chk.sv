// Column read stream checker

module sx_seq_edges_chk #(
    parameter  int DEPTH   = 16,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               run,
    input logic               push,
    input logic               room,
    input logic               pop,
    input logic [COUNT_W-1:0] credits,
    input logic [COUNT_W-1:0] count
);

  // Credits keep the read queue from overflowing
  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n || !run) push |-> room);

  // Free credits, reads in the pipeline and queued reads add up to the depth
  a_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !run)
      (COUNT_W + 1)'(credits) + (COUNT_W + 1)'(count) <= (COUNT_W + 1)'(DEPTH));

endmodule

bind sx_seq_edges sx_seq_edges_chk #(
    .DEPTH(READ_QUEUE_DEPTH)
) u_sx_seq_edges_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .run    (run),
    .push   (push),
    .room   (u_read_queue.in_ready),
    .pop    (credit_return),
    .credits(credits),
    .count  (u_read_queue.count)
);
