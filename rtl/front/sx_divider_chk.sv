// Divider checker

module sx_divider_chk #(
    parameter int DIVIDEND_W = 24,
    parameter int DIVISOR_W  = 8,
    parameter int QUOTIENT_W = 24
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic [DIVIDEND_W-1:0] dividend,
    input logic [ DIVISOR_W-1:0] divisor,
    input logic                  busy,
    input logic                  done,
    input logic [QUOTIENT_W-1:0] quotient,
    input logic [ DIVISOR_W-1:0] remainder,
    input logic                  overflow
);

  localparam int WIDE_W = QUOTIENT_W + DIVISOR_W + 1;

  logic [DIVIDEND_W-1:0] dividend_q;
  logic [ DIVISOR_W-1:0] divisor_q;
  logic [    WIDE_W-1:0] rebuilt;
  logic                  busy_q;

  always_ff @(posedge clk) begin
    busy_q <= busy;
    if (start) begin
      dividend_q <= dividend;
      divisor_q  <= divisor;
    end
  end

  assign rebuilt = WIDE_W'(quotient) * WIDE_W'(divisor_q) + WIDE_W'(remainder);

  // No start while a division runs
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // Done follows the last iteration
  a_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy_q && !busy);

  // Quotient times divisor plus remainder gives the dividend back
  a_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !overflow |-> (rebuilt == WIDE_W'(dividend_q)) && (remainder < divisor_q));

endmodule

bind sx_divider sx_divider_chk #(
    .DIVIDEND_W(DIVIDEND_W),
    .DIVISOR_W (DIVISOR_W),
    .QUOTIENT_W(QUOTIENT_W)
) u_sx_divider_chk (.*);
