// Sequential shift-add multiplier

module sx_front_multiplier #(
    parameter int MULTIPLICAND_W = 15,
    parameter int MULTIPLIER_W = 6,
    localparam int PRODUCT_W = MULTIPLICAND_W + MULTIPLIER_W,
    localparam int COUNT_W = $clog2(MULTIPLIER_W + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic [MULTIPLICAND_W-1:0] multiplicand,
    input  logic [  MULTIPLIER_W-1:0] multiplier,
    output logic                      busy,
    output logic                      done,
    output logic [     PRODUCT_W-1:0] product
);

  logic [       COUNT_W-1:0] count;
  logic [MULTIPLICAND_W-1:0] multiplicand_q;
  logic [  MULTIPLICAND_W:0] partial;

  // Add the multiplicand when the low multiplier bit is set
  assign partial = {1'b0, product[PRODUCT_W-1:MULTIPLIER_W]}
                 + (product[0] ? {1'b0, multiplicand_q} : '0);

  // Iteration count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      busy  <= 1'b0;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        count <= COUNT_W'(MULTIPLIER_W);
        busy  <= 1'b1;
      end else if (busy) begin
        count <= count - 1'b1;
        if (count == COUNT_W'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // Accumulate in the high half while the multiplier shifts out of the low half
  always_ff @(posedge clk) begin
    if (start) begin
      product        <= {{MULTIPLICAND_W{1'b0}}, multiplier};
      multiplicand_q <= multiplicand;
    end else if (busy) begin
      product <= {partial, product[MULTIPLIER_W-1:1]};
    end
  end

endmodule
