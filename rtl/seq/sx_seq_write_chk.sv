// Phase 2 write issue checker

module sx_seq_write_chk
  import sx_pkg::*;
  import sx_seq_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       run,
    input logic       layer_valid,
    input logic       layer_room,
    input logic       order_valid,
    input logic       order_room,
    input logic       go,
    input logic       head_valid,
    input logic       head_first,
    input logic       head_last,
    input logic       head_iter_first,
    input logic       head_read_only,
    input logic       released,
    input logic       release_iteration,
    input logic [2:0] ready_layers,
    input logic       reads_done,
    input logic       p2_valid,
    input logic       p2_last
);

  logic in_layer;

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      in_layer <= 1'b0;
    end else if (go) begin
      in_layer <= !head_last;
    end
  end

  // Queues never drop an entry
  a_layer_room :
  assert property (@(posedge clk) disable iff (!rst_n || !run) layer_valid |-> layer_room);

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n || !run) order_valid |-> order_room);

  // A write goes only for a layer whose reads are done and, at an iteration's
  // start, once the previous syndrome asked for it. The read-only pass is
  // never held and reports a cycle after its last phase 1.
  a_go_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !run)
      go |-> head_valid && (ready_layers != '0 || reads_done && !head_read_only) &&
      (!(head_first && head_iter_first) || head_read_only || released || release_iteration));

  a_read_only_single :
  assert property (@(posedge clk) disable iff (!rst_n || !run)
      go && head_read_only |-> head_first && head_last);

  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !run) ready_layers <= 3'(FLIGHT_SLOTS));

  // A layer's writes go back to back
  a_layer_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || !run) p2_valid && !p2_last |=> p2_valid);

  a_layer_framing :
  assert property (@(posedge clk) disable iff (!rst_n || !run) go |-> head_first == !in_layer);

endmodule

bind sx_seq_write sx_seq_write_chk u_sx_seq_write_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .run              (run),
    .layer_valid      (layer_valid),
    .layer_room       (u_layer_queue.in_ready),
    .order_valid      (order_valid),
    .order_room       (u_op_queue.in_ready),
    .go               (go),
    .head_valid       (head_valid),
    .head_first       (head.first),
    .head_last        (head.last),
    .head_iter_first  (head.iter_first),
    .head_read_only   (head.read_only),
    .released         (released),
    .release_iteration(release_iteration),
    .ready_layers     (3'(ready_layers)),
    .reads_done       (reads_done),
    .p2_valid         (p2_valid),
    .p2_last          (p2_last)
);
