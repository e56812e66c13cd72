// One bank of posterior memory

module sx_store_bank
  import sx_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               clear,
    input  logic                               wr_en,
    input  logic [BANK_ADDR_W-1:0]             wr_addr,
    input  logic [      LANES-1:0][POST_W-1:0] wr_data,
    input  logic                               rd_en,
    input  logic [BANK_ADDR_W-1:0]             rd_addr,
    output logic [      LANES-1:0][POST_W-1:0] rd_data,
    output logic                               rd_written
);

  // One flag per column address; a claim clears them instead of the RAM
  logic [BANK_DEPTH-1:0] written;
  logic [BANK_DEPTH-1:0] read_select;

  for (genvar a = 0; a < BANK_DEPTH; a++) begin : g_flag
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        written[a] <= 1'b0;
      end else if (wr_en && wr_addr == BANK_ADDR_W'(a)) begin
        written[a] <= 1'b1;
      end
    end

    assign read_select[a] = (rd_addr == BANK_ADDR_W'(a));
  end

  // Sample the flag with the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_written <= 1'b0;
    end else if (rd_en) begin
      rd_written <= |(written & read_select);
    end
  end

  sx_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(LANES * POST_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

endmodule
