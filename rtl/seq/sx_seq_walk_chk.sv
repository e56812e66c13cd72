// Layer walker checker

module sx_seq_walk_chk
  import sx_pkg::*;
  import sx_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic push,
    input logic room,
    input logic closing,
    input logic row_valid
);

  // Credits keep the layer queue from overflowing
  a_layer_room :
  assert property (@(posedge clk) disable iff (!rst_n || !run) push |-> room);

  // The gap after an order's last entry leaves the closing cycle free
  a_closing_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !run) closing |-> !row_valid);

endmodule

bind sx_seq_walk sx_seq_walk_chk u_sx_seq_walk_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .run      (run),
    .push     (push),
    .room     (u_layer_queue.in_ready),
    .closing  (closing),
    .row_valid(row_valid)
);
