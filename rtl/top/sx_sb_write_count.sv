// Open soft-buffer writes

module sx_sb_write_count #(
    parameter int COUNT_W = 8
) (
    input  logic clk,
    input  logic rst_n,
    // Soft-buffer write channels
    input  logic aw_valid,
    input  logic aw_ready,
    input  logic w_valid,
    input  logic b_valid,
    input  logic b_ready,
    // No write issued or awaiting its response
    output logic idle
);

  logic [COUNT_W-1:0] open_q;

  // Count writes awaiting their response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + COUNT_W'(aw_valid && aw_ready) - COUNT_W'(b_valid && b_ready);
    end
  end

  assign idle = (open_q == '0) && !aw_valid && !w_valid;

endmodule
