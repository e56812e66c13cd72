// Multiplier checker

module sx_front_multiplier_chk #(
    parameter int MULTIPLICAND_W = 15,
    parameter int MULTIPLIER_W = 6,
    localparam int PRODUCT_W = MULTIPLICAND_W + MULTIPLIER_W
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      start,
    input logic [MULTIPLICAND_W-1:0] multiplicand,
    input logic [  MULTIPLIER_W-1:0] multiplier,
    input logic                      busy,
    input logic                      done,
    input logic [     PRODUCT_W-1:0] product
);

  logic [PRODUCT_W-1:0] expected;

  always_ff @(posedge clk) begin
    if (start) expected <= PRODUCT_W'(multiplicand) * PRODUCT_W'(multiplier);
  end

  // No start while a product runs
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // The product is exact when it is done
  a_exact :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> product == expected);

endmodule

bind sx_front_multiplier sx_front_multiplier_chk #(
    .MULTIPLICAND_W(MULTIPLICAND_W),
    .MULTIPLIER_W  (MULTIPLIER_W)
) u_sx_front_multiplier_chk (.*);
