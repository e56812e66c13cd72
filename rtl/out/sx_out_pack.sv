// Column packer into 128-bit words

module sx_out_pack
  import sx_pkg::*;
  import sx_out_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic                    column_valid,
    input  logic [      ZC_MAX-1:0] column_bits,
    input  logic [      FILL_W-1:0] column_fill,
    input  logic [WORD_COUNT_W-1:0] column_words,
    input  logic                    column_last,
    output logic                    word_valid,
    output logic [      WORD_W-1:0] word,
    output logic [   CB_WORD_W-1:0] word_index,
    output logic                    word_last
);

  logic                                shifted_new;
  logic [  PACK_WORDS-1:0][WORD_W-1:0] shifted;
  logic [WORD_COUNT_W-1:0]             shifted_words;
  logic                                shifted_last;
  logic [      WORD_W-1:0]             carry;
  logic [WORD_COUNT_W-1:0]             left;
  logic [             1:0]             position;
  logic                                emit;
  logic [             1:0]             emit_position;
  logic                                emit_final;
  logic [      WORD_W-1:0]             emit_word;
  logic [      WORD_W-1:0]             next_word;
  logic [   CB_WORD_W-1:0]             count;

  // Place the column behind the bits already in the carry word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shifted_new <= 1'b0;
    end else begin
      shifted_new <= column_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (column_valid) begin
      shifted       <= PACK_W'(column_bits) << column_fill;
      shifted_words <= column_words;
      shifted_last  <= column_last;
    end
  end

  // Emit the column's full words over the next cycles; the last column of a
  // code block also emits its partial word
  always_comb begin
    emit          = 1'b0;
    emit_position = position;
    emit_final    = 1'b0;
    if (shifted_new) begin
      emit          = (shifted_words != '0);
      emit_position = '0;
      emit_final    = (shifted_words == WORD_COUNT_W'(1));
    end else if (left != '0) begin
      emit       = 1'b1;
      emit_final = (left == WORD_COUNT_W'(1));
    end
    emit_word = shifted[emit_position];
    if (emit_position == '0) begin
      emit_word = emit_word | carry;
    end
    next_word = (emit_position == 2'(PACK_WORDS - 1)) ? '0 : shifted[emit_position+1'b1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      left     <= '0;
      position <= '0;
      carry    <= '0;
      count    <= '0;
    end else begin
      if (shifted_new) begin
        left     <= (shifted_words == '0) ? '0 : shifted_words - 1'b1;
        position <= 2'd1;
        if (shifted_words == '0) begin
          carry <= carry | shifted[0];
        end
      end else if (left != '0) begin
        left     <= left - 1'b1;
        position <= position + 1'b1;
      end
      if (emit) begin
        count <= count + 1'b1;
      end
      if (emit && emit_final) begin
        carry <= shifted_last ? '0 : next_word;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
    end else begin
      word_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      word       <= emit_word;
      word_index <= count;
      word_last  <= emit_final && shifted_last;
    end
  end

endmodule
