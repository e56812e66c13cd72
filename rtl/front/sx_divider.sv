// Sequential divider

module sx_divider #(
    parameter int DIVIDEND_W = 24,
    parameter int DIVISOR_W = 8,
    parameter int QUOTIENT_W = 24,
    localparam int COUNT_W = $clog2(QUOTIENT_W + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic [DIVIDEND_W-1:0] dividend,
    input  logic [ DIVISOR_W-1:0] divisor,
    output logic                  busy,
    output logic                  done,
    output logic [QUOTIENT_W-1:0] quotient,
    output logic [ DIVISOR_W-1:0] remainder,
    output logic                  overflow
);

  localparam int HIGH_W = (DIVIDEND_W > QUOTIENT_W) ? DIVIDEND_W - QUOTIENT_W : 1;

  logic [  COUNT_W-1:0] count;
  logic [  DIVISOR_W:0] trial;
  logic [  DIVISOR_W:0] difference;
  logic                 fits;
  logic [   HIGH_W-1:0] dividend_high;
  logic [DIVISOR_W-1:0] divisor_q;
  logic [DIVISOR_W-1:0] preload;

  // Split off the bits above the quotient
  if (DIVIDEND_W > QUOTIENT_W) begin : g_high
    assign dividend_high = dividend[DIVIDEND_W-1:QUOTIENT_W];
  end else begin : g_no_high
    assign dividend_high = '0;
  end

  if (HIGH_W >= DIVISOR_W) begin : g_preload_cut
    assign preload = dividend_high[DIVISOR_W-1:0];
  end else begin : g_preload_extend
    assign preload = {{(DIVISOR_W - HIGH_W) {1'b0}}, dividend_high};
  end

  // Trial subtraction of one quotient bit
  assign trial      = {remainder, quotient[QUOTIENT_W-1]};
  assign difference = trial - {1'b0, divisor_q};
  assign fits       = !difference[DIVISOR_W];

  // Iteration count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      busy  <= 1'b0;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        count <= COUNT_W'(QUOTIENT_W);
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

  // Preload the partial remainder, then shift in one quotient bit a cycle.
  // A preload at or above the divisor cannot give a quotient of QUOTIENT_W
  // bits, so it is flagged and the quotient left meaningless.
  always_ff @(posedge clk) begin
    if (start) begin
      remainder <= preload;
      quotient  <= dividend[QUOTIENT_W-1:0];
      divisor_q <= divisor;
      overflow  <= ({{DIVISOR_W{1'b0}}, dividend_high} >= {{HIGH_W{1'b0}}, divisor});
    end else if (busy) begin
      remainder <= fits ? difference[DIVISOR_W-1:0] : trial[DIVISOR_W-1:0];
      quotient  <= {quotient[QUOTIENT_W-2:0], fits};
    end
  end

endmodule
