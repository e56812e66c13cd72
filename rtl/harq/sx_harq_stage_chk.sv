// Column staging checker

module sx_harq_stage_chk
  import sx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic claim_valid,
    input logic claim_ready,
    input logic col_valid,
    input logic col_ready,
    input col_t col,
    input logic done_valid,
    input logic done_ready
);

  col_t last_col;
  logic any_col;

  // Track the columns of the code block being loaded
  always_ff @(posedge clk) begin
    if (!rst_n || (claim_valid && claim_ready)) begin
      any_col  <= 1'b0;
      last_col <= '0;
    end else if (col_valid && col_ready) begin
      any_col  <= 1'b1;
      last_col <= col;
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !claim_valid && !col_valid && !done_valid);

  a_claim_stable :
  assert property (@(posedge clk) disable iff (!rst_n) claim_valid && !claim_ready |=> claim_valid);

  a_col_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_valid && !col_ready |=> col_valid && $stable(
      col
  ));

  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !done_ready |=> done_valid);

  // Columns of a code block go out once each, in increasing order, never 0 or 1
  a_col_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_valid && col_ready |-> (col >= col_t'(2)) && (col < col_t'(COLS_MAX)) &&
      (!any_col || (col > last_col)));

endmodule

bind sx_harq_stage sx_harq_stage_chk u_sx_harq_stage_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .claim_valid(load.claim_valid),
    .claim_ready(load.claim_ready),
    .col_valid  (load.col_valid),
    .col_ready  (load.col_ready),
    .col        (load.col),
    .done_valid (load.done_valid),
    .done_ready (load.done_ready)
);
