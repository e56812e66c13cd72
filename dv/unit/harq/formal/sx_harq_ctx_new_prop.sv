// New-data flag property of the HARQ context table

module sx_harq_ctx_new_prop
  import sx_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              start,
    input slot_t             slot,
    input logic  [SLOTS-1:0] pending
);

  logic [SLOTS-1:0] new_written;

  // Mark the slots whose new-data flag was written since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_written <= '0;
    end else if (start) begin
      new_written[slot] <= 1'b1;
    end
  end

  // Same expression as a_pend_new_written in sx_harq_ctx_chk, whose other
  // assertions use implications that Yosys does not read
  a_pend_new_written :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & ~new_written) == '0);

endmodule

bind sx_harq_ctx sx_harq_ctx_new_prop u_sx_harq_ctx_new_prop (
    .clk    (clk),
    .rst_n  (rst_n),
    .start  (start),
    .slot   (ctx.slot),
    .pending(pending)
);
