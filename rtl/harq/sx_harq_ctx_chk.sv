// HARQ context table checker

module sx_harq_ctx_chk
  import sx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input logic blocked,
    input logic mismatch,
    input logic start,
    input logic apply_valid,
    input logic snap_room,
    input logic commit_ready,
    input logic [SLOTS-1:0] pending,
    input logic [SLOTS-1:0] committed_valid,
    input slot_t slot
);

  logic [SLOTS-1:0] new_written;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !ready && !commit_ready);

  // A start never meets a commit or abort being applied
  a_start_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid && ready && apply_valid));

  a_snap_room :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> snap_room);

  a_answer_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) valid && ready |-> !(blocked && mismatch));

  // Reset empties every context
  a_reset_empty :
  assert property (@(posedge clk) rst_n && $past(
      !rst_n
  ) |-> (pending == '0) && (committed_valid == '0));


  // Mark the slots whose new-data flag was written since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_written <= '0;
    end else if (start) begin
      new_written[slot] <= 1'b1;
    end
  end

  // The new-data flag (pend_new) is read only while its slot is pending, and a
  // start writes it, so its reset value is never seen. make proof-harq-ctx
  // proves the same expression by induction.
  a_pend_new_written :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & ~new_written) == '0);

endmodule

bind sx_harq_ctx sx_harq_ctx_chk u_sx_harq_ctx_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid          (ctx.valid),
    .ready          (ctx.ready),
    .blocked        (ctx.blocked),
    .mismatch       (ctx.mismatch),
    .start          (start),
    .apply_valid    (apply_valid),
    .snap_room      (snap_in_ready),
    .commit_ready   (commit.ready),
    .pending        (pending),
    .committed_valid(committed_valid),
    .slot           (ctx.slot)
);
