// RAM wrapper stand-in that keeps only its lowest words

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

  // Keep the words that the proof's sizes reach. Every other word reads
  // as free data, so a write that strays there is lost to the reads.
  localparam int KEPT_WORDS = 2;

  logic [WIDTH-1:0] kept      [KEPT_WORDS];
  logic [WIDTH-1:0] free_data;

  // Write port
  always_ff @(posedge clk) begin
    for (int word = 0; word < KEPT_WORDS; word++) begin
      if (wr_en && (wr_addr == ADDR_W'(word))) begin
        kept[word] <= wr_data;
      end
    end
  end

  // Registered read; a read of the address being written returns old data
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= (rd_addr < ADDR_W'(KEPT_WORDS)) ? kept[rd_addr[$clog2(KEPT_WORDS)-1:0]] :
          free_data;
    end
  end

endmodule
