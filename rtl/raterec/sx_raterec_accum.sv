// Intake buffers with saturating accumulation

module sx_raterec_accum
  import sx_pkg::*;
  import sx_raterec_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         piece_valid,
    input  piece_t                       piece,
    input  rank_maps_t                   rank_map,
    output logic                         done_valid,
    output full_t                        done,
    input  logic                         rd_en,
    input  logic                         rd_buffer,
    input  logic       [IBUF_ADDR_W-1:0] rd_word,
    output word_t                        rd_data,
    input  logic                         release_valid,
    input  logic                         release_buffer
);

  localparam int IBUF_BANK_WORDS = IBUF_WORDS / IBUF_BANKS;
  localparam int LANE_LIMIT_W = LANE_SEL_W + 1;

  // Rank word index of a combiner read, where -1 means no word
  typedef logic signed [IBUF_ADDR_W:0] rank_word_t;

  // Read stage
  logic                                           x_valid;
  piece_t                                         x;
  logic        [ IBUF_ADDR_W-1:0]                 x_word;
  logic        [ RUN_COUNT_W-1:0]                 x_end;
  logic                                           x_spill;
  logic        [  IBUF_BANKS-1:0]                 x_en;
  bank_addr_t  [  IBUF_BANKS-1:0]                 x_addr;
  lane_mask_t  [  IBUF_BANKS-1:0]                 x_mask;
  logic        [  IBUF_BANKS-1:0]                 x_written;
  logic        [  IBUF_BANKS-1:0]                 x_match_c;
  logic        [  IBUF_BANKS-1:0]                 x_match_w;
  word_t                                          x_rotated;
  lane_mask_t                                     first_lanes;
  lane_mask_t                                     second_lanes;

  // Add stage
  logic                                           c_valid;
  logic                                           c_buffer;
  logic        [  IBUF_BANKS-1:0]                 c_en;
  bank_addr_t  [  IBUF_BANKS-1:0]                 c_addr;
  lane_mask_t  [  IBUF_BANKS-1:0]                 c_mask;
  logic        [  IBUF_BANKS-1:0]                 c_written;
  logic        [  IBUF_BANKS-1:0]                 c_from_w;
  logic        [  IBUF_BANKS-1:0]                 c_from_w2;
  word_t                                          c_llr;
  logic                                           c_end;
  cb_tag_t                                        c_tag;
  bank_words_t                                    c_base;
  bank_words_t                                    c_sum;

  // Write stage and the word written the cycle before
  logic                                           w_valid;
  logic                                           w_buffer;
  logic        [  IBUF_BANKS-1:0]                 w_en;
  bank_addr_t  [  IBUF_BANKS-1:0]                 w_addr;
  bank_words_t                                    w_data;
  logic                                           w_end;
  cb_tag_t                                        w_tag;
  bank_words_t                                    w2_data;

  // Valid flags and RAM ports
  logic        [IBUF_BUFFERS-1:0][IBUF_WORDS-1:0] written;
  logic        [IBUF_BUFFERS-1:0][IBUF_BANKS-1:0] ram_rd_en;
  bank_addr_t  [IBUF_BUFFERS-1:0][IBUF_BANKS-1:0] ram_rd_addr;
  word_t       [IBUF_BUFFERS-1:0][IBUF_BANKS-1:0] ram_rd_data;
  logic        [IBUF_BUFFERS-1:0][IBUF_BANKS-1:0] ram_wr_en;

  // Combiner read
  rank_map_t                                      p_map;
  pos_t                                           p_pos;
  logic                                           p_shifted;
  logic signed [         NCB_W:0]                 p_base;
  rank_word_t                                     p_lower;
  rank_word_t                                     p_upper;
  bank_addr_t  [  IBUF_BANKS-1:0]                 p_addr;
  logic                                           q_valid;
  logic                                           q_buffer;
  logic                                           q_lower_bank;
  logic        [             1:0]                 q_written;
  logic                                           q_shifted;
  logic        [  LANE_SEL_W-1:0]                 q_rotate;
  logic        [LANE_LIMIT_W-1:0]                 q_ncb_limit;
  logic        [LANE_LIMIT_W-1:0]                 q_fill_from;
  logic        [LANE_LIMIT_W-1:0]                 q_fill_to;
  word_t                                          q_lower;
  word_t                                          q_upper;
  word_t                                          q_window;
  word_t                                          q_data;

  // Register the piece
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_valid <= 1'b0;
    end else begin
      x_valid <= piece_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (piece_valid) begin
      x <= piece;
    end
  end

  // Split the piece over the two banks
  assign x_word  = x.pos[NCB_W-1:LANE_SEL_W];
  assign x_end   = RUN_COUNT_W'(x.pos[LANE_SEL_W-1:0]) + x.count;
  assign x_spill = x_end > RUN_COUNT_W'(SB_POS_PER_BEAT);

  always_comb begin
    for (int lane = 0; lane < SB_POS_PER_BEAT; lane++) begin
      first_lanes[lane] = (LANE_SEL_W'(lane) >= x.pos[LANE_SEL_W-1:0]) &&
          (RUN_COUNT_W'(lane) < x_end);
      second_lanes[lane] = x_spill && (LANE_SEL_W'(lane) < x_end[LANE_SEL_W-1:0]);
    end
  end

  always_comb begin
    for (int bank = 0; bank < IBUF_BANKS; bank++) begin
      if (x_word[0] == 1'(bank)) begin
        x_en[bank]   = x_valid;
        x_mask[bank] = first_lanes;
      end else begin
        x_en[bank]   = x_valid && x_spill;
        x_mask[bank] = second_lanes;
      end
    end
    x_addr[1] = x_word[IBUF_ADDR_W-1:1];
    x_addr[0] = x_word[IBUF_ADDR_W-1:1] + bank_addr_t'(x_word[0]);
  end

  // Rotate the run onto position lanes
  assign x_rotated = rotate_lanes(x.llr, x.offset - x.pos[LANE_SEL_W-1:0]);

  // Look up valid flags and pieces still in flight
  always_comb begin
    for (int bank = 0; bank < IBUF_BANKS; bank++) begin
      x_written[bank] = written[x.buffer][{x_addr[bank], 1'(bank)}];
      x_match_c[bank] = c_valid && c_en[bank] && (c_buffer == x.buffer) &&
          (c_addr[bank] == x_addr[bank]);
      x_match_w[bank] = w_valid && w_en[bank] && (w_buffer == x.buffer) &&
          (w_addr[bank] == x_addr[bank]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= x_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (x_valid) begin
      c_buffer  <= x.buffer;
      c_en      <= x_en;
      c_addr    <= x_addr;
      c_mask    <= x_mask;
      c_written <= x_written;
      c_from_w  <= x_match_c;
      c_from_w2 <= x_match_w;
      c_llr     <= x_rotated;
      c_end     <= x.cb_end;
      c_tag     <= x.tag;
    end
  end

  // Add with saturation, taking the newest copy of each word
  always_comb begin
    for (int bank = 0; bank < IBUF_BANKS; bank++) begin
      if (c_from_w[bank]) begin
        c_base[bank] = w_data[bank];
      end else if (c_from_w2[bank]) begin
        c_base[bank] = w2_data[bank];
      end else if (c_written[bank]) begin
        c_base[bank] = ram_rd_data[c_buffer][bank];
      end else begin
        c_base[bank] = '0;
      end
      for (int lane = 0; lane < SB_POS_PER_BEAT; lane++) begin
        logic signed [LLR_W:0] total;
        total = (LLR_W + 1)'($signed(c_base[bank][lane])) + (LLR_W + 1)'($signed(c_llr[lane]));
        if (!c_mask[bank][lane]) begin
          c_sum[bank][lane] = c_base[bank][lane];
        end else if (total > (LLR_W + 1)'(LLR_MAX)) begin
          c_sum[bank][lane] = LLR_MAX;
        end else if (total < (LLR_W + 1)'(LLR_MIN)) begin
          c_sum[bank][lane] = LLR_MIN;
        end else begin
          c_sum[bank][lane] = total[LLR_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
    end else begin
      w_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid) begin
      w_buffer <= c_buffer;
      w_en     <= c_en;
      w_addr   <= c_addr;
      w_data   <= c_sum;
      w_end    <= c_end;
      w_tag    <= c_tag;
    end
    if (w_valid) begin
      w2_data <= w_data;
    end
  end

  assign done_valid  = w_valid && w_end;
  assign done.buffer = w_buffer;
  assign done.tag    = w_tag;

  // Set valid flags on write and clear a buffer on release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      for (int buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin
        if (release_valid && (release_buffer == 1'(buffer))) begin
          written[buffer] <= '0;
        end else begin
          for (int bank = 0; bank < IBUF_BANKS; bank++) begin
            if (ram_wr_en[buffer][bank]) begin
              written[buffer][{w_addr[bank], 1'(bank)}] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Map the combiner's position word onto one or two rank words. A word with
  // positions past the filler reads shift ranks lower, so it straddles two
  // rank words, one in each bank.
  assign p_map = rank_map[rd_buffer];
  assign p_pos = pos_t'({rd_word, LANE_SEL_W'(0)});
  assign p_shifted = (p_map.shift != '0) &&
      ((p_pos + pos_t'(SB_POS_PER_BEAT - 1)) >= p_map.fill_end);
  assign p_base = (NCB_W + 1)'(p_pos) - (p_shifted ? (NCB_W + 1)'(p_map.shift) : '0);
  assign p_lower = rank_word_t'(p_base >>> LANE_SEL_W);
  assign p_upper = p_lower + 1'b1;
  assign p_addr[1] = bank_addr_t'(p_lower >>> 1);
  assign p_addr[0] = bank_addr_t'((p_lower >>> 1) + rank_word_t'(p_lower[0]));

  // Share each read port between accumulation and the combiner
  always_comb begin
    for (int buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin
      for (int bank = 0; bank < IBUF_BANKS; bank++) begin
        logic combiner;
        combiner = rd_en && (rd_buffer == 1'(buffer));
        ram_rd_en[buffer][bank] = combiner || (x_en[bank] && (x.buffer == 1'(buffer)));
        ram_rd_addr[buffer][bank] = combiner ? p_addr[bank] : x_addr[bank];
        ram_wr_en[buffer][bank] = w_valid && w_en[bank] && (w_buffer == 1'(buffer));
      end
    end
  end

  for (genvar buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < IBUF_BANKS; bank++) begin : g_bank
      sx_ram_1r1w #(
          .DEPTH(IBUF_BANK_WORDS),
          .WIDTH($bits(word_t))
      ) u_ram (
          .clk    (clk),
          .rd_en  (ram_rd_en[buffer][bank]),
          .rd_addr(ram_rd_addr[buffer][bank]),
          .rd_data(ram_rd_data[buffer][bank]),
          .wr_en  (ram_wr_en[buffer][bank]),
          .wr_addr(w_addr[bank]),
          .wr_data(w_data[bank])
      );
    end
  end

  // Lane limits within the position word
  function automatic logic [LANE_LIMIT_W-1:0] lane_limit(pos_t bound, pos_t start);
    if (bound <= start) begin
      return '0;
    end
    if (bound - start >= pos_t'(SB_POS_PER_BEAT)) begin
      return LANE_LIMIT_W'(SB_POS_PER_BEAT);
    end
    return LANE_LIMIT_W'(bound - start);
  endfunction

  // Look up the valid flag of a rank word. A word outside the buffer was
  // never written.
  function automatic logic word_written(logic buffer, rank_word_t word);
    if ((word < 0) || (word >= rank_word_t'(IBUF_WORDS))) begin
      return 1'b0;
    end
    return written[buffer][IBUF_ADDR_W'(word)];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_valid <= 1'b0;
    end else begin
      q_valid <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      q_buffer     <= rd_buffer;
      q_lower_bank <= p_lower[0];
      q_written[0] <= word_written(rd_buffer, p_lower);
      q_written[1] <= word_written(rd_buffer, p_upper);
      q_shifted    <= p_shifted;
      q_rotate     <= p_base[LANE_SEL_W-1:0];
      q_ncb_limit  <= lane_limit(p_map.ncb, p_pos);
      q_fill_from  <= lane_limit(p_map.fill_start, p_pos);
      q_fill_to    <= lane_limit(p_map.fill_end, p_pos);
    end
  end

  // Return combiner reads two cycles later. Unwritten words read as zero, and
  // so do filler positions and positions past Ncb.
  assign q_lower  = q_written[0] ? ram_rd_data[q_buffer][q_lower_bank] : '0;
  assign q_upper  = q_written[1] ? ram_rd_data[q_buffer][!q_lower_bank] : '0;
  assign q_window = window_lanes(q_lower, q_upper, q_rotate);

  always_comb begin
    for (int lane = 0; lane < SB_POS_PER_BEAT; lane++) begin
      if (LANE_LIMIT_W'(lane) >= q_ncb_limit) begin
        q_data[lane] = '0;
      end else if (LANE_LIMIT_W'(lane) >= q_fill_to) begin
        q_data[lane] = q_window[lane];
      end else if (LANE_LIMIT_W'(lane) >= q_fill_from) begin
        q_data[lane] = '0;
      end else if (q_shifted) begin
        q_data[lane] = q_upper[lane];
      end else begin
        q_data[lane] = q_window[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (q_valid) begin
      rd_data <= q_data;
    end
  end

endmodule
