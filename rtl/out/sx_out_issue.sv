// Readout column schedule

module sx_out_issue
  import sx_pkg::*;
  import sx_out_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Code block to read
    input  logic                             start,
    input  zc_t                              zc,
    input  logic                [  KP_W-1:0] kprime,
    input  logic                             split,
    input  info_rot_t                        rotation,
    input  logic                [FILL_W-1:0] fill,
    output logic                             busy,
    // Bank reads and what each carries downstream
           sx_readout_if.reader              readout,
    output logic                             issued,
    output column_meta_t                     meta
);

  // Half width keeps the odd lanes of column c at c + ODD_OFFSET
  localparam int ODD_OFFSET = COLS_MAX;
  localparam int COLUMN_W = $clog2(BG1_KB + 1);

  logic                            split_q;
  zc_t                             zc_q;
  logic         [          ZC_W:0] zc_double_q;
  info_rot_t                       rotation_q;
  logic         [    COLUMN_W-1:0] column;
  logic         [          KP_W:0] remaining;
  logic         [      FILL_W-1:0] fill_q;
  logic                            last;
  logic         [             1:0] wait_count;
  logic                            second;
  column_meta_t                    second_meta;
  logic         [ BANK_ADDR_W-1:0] second_addr;

  logic         [     SHIFT_W-1:0] shift;
  logic         [     SHIFT_W-1:0] count;
  logic         [       SHIFT_W:0] sum;
  logic         [WORD_COUNT_W-1:0] words;
  logic         [WORD_COUNT_W-1:0] cycles;
  logic                            issue;
  column_meta_t                    column_meta;

  // Size the next column and the cycles the packer spends on it
  assign shift = (int'(column) < BG1_KB) ? rotation_q[column] : '0;
  assign count = last ? SHIFT_W'(remaining) : SHIFT_W'(zc_q);
  assign sum   = {2'b00, fill_q} + {1'b0, count};

  always_comb begin
    words = WORD_COUNT_W'(sum >> FILL_W);
    if (last && sum[FILL_W-1:0] != '0) begin
      words = words + 1'b1;
    end
    cycles = words;
    if (split_q && cycles < WORD_COUNT_W'(2)) begin
      cycles = WORD_COUNT_W'(2);
    end else if (cycles == '0) begin
      cycles = WORD_COUNT_W'(1);
    end
  end

  always_comb begin
    column_meta       = '0;
    column_meta.done  = !split_q;
    column_meta.swap  = shift[0];
    column_meta.shift = shift;
    column_meta.back  = SHIFT_W'(zc_q) - shift;
    column_meta.count = count;
    column_meta.fill  = fill_q;
    column_meta.words = words;
    column_meta.last  = last;
  end

  assign issue = busy && !second && (wait_count == '0);

  // Walk the information columns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      second     <= 1'b0;
      wait_count <= '0;
      column     <= '0;
      remaining  <= '0;
      fill_q     <= '0;
      last       <= 1'b0;
    end else if (start) begin
      busy       <= 1'b1;
      second     <= 1'b0;
      wait_count <= '0;
      column     <= '0;
      remaining  <= {1'b0, kprime};
      fill_q     <= fill;
      last       <= ({1'b0, kprime} <= (KP_W + 1)'(zc));
    end else if (second) begin
      second     <= 1'b0;
      wait_count <= wait_count - 1'b1;
      if (second_meta.last) begin
        busy <= 1'b0;
      end
    end else if (issue) begin
      column     <= column + 1'b1;
      remaining  <= remaining - (KP_W + 1)'(zc_q);
      fill_q     <= sum[FILL_W-1:0];
      last       <= (remaining <= (KP_W + 1)'(zc_double_q));
      wait_count <= 2'(cycles - 1'b1);
      second     <= split_q;
      if (last && !split_q) begin
        busy <= 1'b0;
      end
    end else if (wait_count != '0) begin
      wait_count <= wait_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      split_q     <= split;
      zc_q        <= zc;
      zc_double_q <= {zc, 1'b0};
      rotation_q  <= rotation;
    end
  end

  // Keep the column for its odd read
  always_ff @(posedge clk) begin
    if (issue) begin
      second_meta      <= column_meta;
      second_meta.done <= 1'b1;
      second_meta.odd  <= 1'b1;
      second_addr      <= BANK_ADDR_W'(column) + BANK_ADDR_W'(ODD_OFFSET);
    end
  end

  // Give the store each read a cycle ahead, because it registers the address
  // beside its macros. The column data stays one cycle behind the address.
  assign readout.rd_en   = rst_n && (issue || (busy && second));
  assign readout.rd_addr = second ? second_addr : BANK_ADDR_W'(column);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= 1'b0;
    end else begin
      issued <= readout.rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      meta <= column_meta;
    end else if (second) begin
      meta <= second_meta;
    end
  end

endmodule
