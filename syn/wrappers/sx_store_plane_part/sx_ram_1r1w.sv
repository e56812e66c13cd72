// RAM stand-in of the store bit-plane layout part

module sx_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  logic [ WIDTH-1:0] word;
  logic [ADDR_W-1:0] word_addr;

  // Keep the last written word and its address
  always_ff @(posedge clk) begin
    if (wr_en) begin
      word      <= wr_data;
      word_addr <= wr_addr;
    end
  end

  // Return the word on a read of its address and zero on any other read.
  // The read data is registered, as at the macro's output.
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= (rd_addr == word_addr) ? word : '0;
    end
  end

endmodule
