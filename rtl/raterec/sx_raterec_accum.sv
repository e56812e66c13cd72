// Intake buffers with saturating accumulation

module sx_raterec_accum
  import sx_pkg::*;
  import sx_raterec_pkg::*;
#(
    parameter int WORD_LANES = SB_POS_PER_BEAT,
    localparam int WORD_LANE_W = $clog2(WORD_LANES),
    localparam int WORD_COUNT_W = WORD_LANE_W + 1,
    localparam type buffer_word_t = logic [WORD_LANES-1:0][LLR_W-1:0],
    // Same fields as piece_t, at the word size of this instance
    localparam type accum_piece_t = struct packed {
      logic                    buffer;
      pos_t                    pos;
      logic [WORD_COUNT_W-1:0] count;
      logic [WORD_LANE_W-1:0]  offset;
      logic [WORD_COUNT_W-1:0] wrap_count;
      logic [WORD_LANE_W-1:0]  wrap_offset;
      buffer_word_t            llr;
      logic                    cb_end;
      cb_tag_t                 tag;
    }
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic         [ACCUM_PORTS-1:0] piece_valid,
    input  accum_piece_t [ACCUM_PORTS-1:0] piece,
    input  rank_maps_t                     rank_map,
    output logic                           done_valid,
    output full_t                          done,
    input  logic                           rd_en,
    input  logic                           rd_buffer,
    input  logic         [IBUF_ADDR_W-1:0] rd_word,
    output buffer_word_t                   rd_data,
    input  logic                           release_valid,
    input  logic                           release_buffer
);

  localparam int IBUF_BANK_WORDS = IBUF_WORDS / IBUF_BANKS;
  localparam int LANE_LIMIT_W = WORD_LANE_W + 1;
  localparam int PORTS = ACCUM_PORTS;

  // Split each RAM into slices of four macro columns (32 lanes), so that the
  // registered enable and address of a slice reach at most eight macros
  localparam int RAM_SLICE_LANES = 32;
  localparam int RAM_SLICES = (WORD_LANES + RAM_SLICE_LANES - 1) / RAM_SLICE_LANES;

  typedef logic [WORD_LANES-1:0] word_mask_t;
  typedef buffer_word_t [IBUF_BANKS-1:0] bank_data_t;

  // Refuse a word that is not a power of two lanes, which the rotates and the
  // lane select of a position assume
  if (WORD_LANES != (1 << WORD_LANE_W)) begin : g_word_lanes_check
    $error("sx_raterec_accum: WORD_LANES must be a power of two");
  end

  // Rank word index of a combiner read, where -1 means no word
  typedef logic signed [IBUF_ADDR_W:0] rank_word_t;

  // Bank access of each arriving piece, a cycle ahead of its read
  logic         [       PORTS-1:0][ IBUF_ADDR_W-1:0]                 piece_word;
  logic         [       PORTS-1:0][WORD_COUNT_W-1:0]                 piece_end;
  logic         [       PORTS-1:0][  IBUF_BANKS-1:0]                 piece_en;
  bank_addr_t   [       PORTS-1:0][  IBUF_BANKS-1:0]                 piece_addr;

  // Read stage
  logic         [       PORTS-1:0]                                   x_valid;
  accum_piece_t [       PORTS-1:0]                                   x;
  logic         [       PORTS-1:0][ IBUF_ADDR_W-1:0]                 x_word;
  logic         [       PORTS-1:0][WORD_COUNT_W-1:0]                 x_end;
  logic         [       PORTS-1:0]                                   x_spill;
  logic         [       PORTS-1:0][  IBUF_BANKS-1:0]                 x_en;
  bank_addr_t   [       PORTS-1:0][  IBUF_BANKS-1:0]                 x_addr;
  word_mask_t   [       PORTS-1:0][  IBUF_BANKS-1:0]                 x_mask;
  logic         [       PORTS-1:0][  IBUF_BANKS-1:0]                 x_written;
  logic         [       PORTS-1:0][  IBUF_BANKS-1:0]                 x_match_c;
  logic         [       PORTS-1:0][  IBUF_BANKS-1:0]                 x_match_w;
  buffer_word_t [       PORTS-1:0]                                   x_rotated;
  word_mask_t   [       PORTS-1:0]                                   first_lanes;
  word_mask_t   [       PORTS-1:0]                                   second_lanes;
  logic         [       PORTS-1:0]                                   x_at_zero;
  logic         [       PORTS-1:0]                                   x_zero_en;
  word_mask_t   [       PORTS-1:0]                                   x_zero_mask;
  buffer_word_t [       PORTS-1:0]                                   x_zero_llr;

  // Add stage
  logic         [       PORTS-1:0]                                   c_valid;
  logic         [       PORTS-1:0]                                   c_buffer;
  logic         [       PORTS-1:0][  IBUF_BANKS-1:0]                 c_en;
  bank_addr_t   [       PORTS-1:0][  IBUF_BANKS-1:0]                 c_addr;
  word_mask_t   [       PORTS-1:0][  IBUF_BANKS-1:0]                 c_mask;
  logic         [       PORTS-1:0][  IBUF_BANKS-1:0]                 c_written;
  logic         [       PORTS-1:0][  IBUF_BANKS-1:0]                 c_from_w;
  logic         [       PORTS-1:0][  IBUF_BANKS-1:0]                 c_from_w2;
  buffer_word_t [       PORTS-1:0]                                   c_llr;
  logic         [       PORTS-1:0]                                   c_end;
  cb_tag_t      [       PORTS-1:0]                                   c_tag;
  bank_data_t   [       PORTS-1:0]                                   c_base;
  bank_data_t   [       PORTS-1:0]                                   c_sum;

  // Write stage and the word written the cycle before
  logic         [       PORTS-1:0]                                   w_valid;
  logic         [       PORTS-1:0]                                   w_buffer;
  logic         [       PORTS-1:0][  IBUF_BANKS-1:0]                 w_en;
  bank_addr_t   [       PORTS-1:0][  IBUF_BANKS-1:0]                 w_addr;
  bank_data_t   [       PORTS-1:0]                                   w_data;
  logic         [       PORTS-1:0]                                   w_end;
  cb_tag_t      [       PORTS-1:0]                                   w_tag;
  bank_data_t   [       PORTS-1:0]                                   w2_data;
  logic         [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0]                 ram_wr_port;

  // Rank word zero of each buffer, kept in flops
  logic         [       PORTS-1:0]                                   c_zero_en;
  word_mask_t   [       PORTS-1:0]                                   c_zero_mask;
  buffer_word_t [       PORTS-1:0]                                   c_zero_llr;
  buffer_word_t [       PORTS-1:0]                                   c_zero_sum;
  buffer_word_t [IBUF_BUFFERS-1:0]                                   zero_word;
  logic         [IBUF_BUFFERS-1:0]                                   zero_written;
  buffer_word_t [IBUF_BUFFERS-1:0]                                   zero_value;

  // Valid flags and RAM ports
  logic         [IBUF_BUFFERS-1:0][  IBUF_WORDS-1:0]                 written;
  buffer_word_t [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0]                 ram_rd_data;
  logic         [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0]                 ram_wr_en;
  bank_addr_t   [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0]                 ram_wr_addr;
  buffer_word_t [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0]                 ram_wr_data;
  logic         [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0]                 read_next_en;
  bank_addr_t   [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0]                 read_next_addr;
  logic         [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0]                 write_next_port;
  logic         [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0]                 write_next_en;
  bank_addr_t   [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0]                 write_next_addr;

  // Registered enables and addresses of the RAM slices. The checker binds to
  // these names, so nothing in the design reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0][RAM_SLICES-1:0] slice_read_en;
  bank_addr_t   [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0][RAM_SLICES-1:0] slice_read_addr;
  logic         [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0][RAM_SLICES-1:0] slice_write_en;
  bank_addr_t   [IBUF_BUFFERS-1:0][  IBUF_BANKS-1:0][RAM_SLICES-1:0] slice_write_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Combiner read
  rank_map_t                                                         p_map;
  pos_t                                                              p_pos;
  logic                                                              p_shifted;
  logic signed  [         NCB_W:0]                                   p_base;
  rank_word_t                                                        p_lower;
  rank_word_t                                                        p_upper;
  bank_addr_t   [  IBUF_BANKS-1:0]                                   p_addr;
  logic                                                              q_valid;
  logic                                                              q_buffer;
  logic                                                              q_lower_bank;
  logic         [             1:0]                                   q_written;
  logic                                                              q_lower_zero;
  logic                                                              q_upper_zero;
  logic                                                              q_shifted;
  logic         [ WORD_LANE_W-1:0]                                   q_rotate;
  logic         [LANE_LIMIT_W-1:0]                                   q_ncb_limit;
  logic         [LANE_LIMIT_W-1:0]                                   q_fill_from;
  logic         [LANE_LIMIT_W-1:0]                                   q_fill_to;
  logic                                                              q_zero_written;
  logic                                                              r_buffer;
  logic                                                              r_lower_bank;
  logic         [             1:0]                                   r_written;
  logic                                                              r_lower_zero;
  logic                                                              r_upper_zero;
  logic                                                              r_zero_written;
  logic                                                              r_shifted;
  logic         [ WORD_LANE_W-1:0]                                   r_rotate;
  logic         [LANE_LIMIT_W-1:0]                                   r_ncb_limit;
  logic         [LANE_LIMIT_W-1:0]                                   r_fill_from;
  logic         [LANE_LIMIT_W-1:0]                                   r_fill_to;
  buffer_word_t                                                      r_zero;
  buffer_word_t                                                      r_lower;
  buffer_word_t                                                      r_upper;
  buffer_word_t                                                      r_window;

  // Run one pipeline per port. The two ports never hold the same buffer, so
  // each forwards only from its own stages.
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    // Register the piece
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        x_valid[port] <= 1'b0;
      end else begin
        x_valid[port] <= piece_valid[port];
      end
    end

    always_ff @(posedge clk) begin
      if (piece_valid[port]) begin
        x[port] <= piece[port];
      end
    end

    // Find the bank words of the piece a cycle ahead, so that the RAM slices
    // can register their read enables and addresses
    assign piece_word[port] = piece[port].pos[WORD_LANE_W+:IBUF_ADDR_W];
    assign piece_end[port]  = WORD_COUNT_W'(piece[port].pos[WORD_LANE_W-1:0]) + piece[port].count;

    always_comb begin
      for (int bank = 0; bank < IBUF_BANKS; bank++) begin
        if (piece_word[port][0] == 1'(bank)) begin
          piece_en[port][bank] = piece_valid[port] && (piece_word[port] != '0);
        end else begin
          piece_en[port][bank] = piece_valid[port] && (piece_end[port] > WORD_COUNT_W'(WORD_LANES));
        end
      end
      piece_addr[port][1] = piece_word[port][IBUF_ADDR_W-1:1];
      piece_addr[port][0] = piece_word[port][IBUF_ADDR_W-1:1] + bank_addr_t'(piece_word[port][0]);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        x_en[port] <= '0;
      end else begin
        x_en[port] <= piece_en[port];
      end
    end

    always_ff @(posedge clk) begin
      if (piece_valid[port]) begin
        x_addr[port] <= piece_addr[port];
      end
    end

    // Split the piece over the two banks
    assign x_word[port]  = x[port].pos[WORD_LANE_W+:IBUF_ADDR_W];
    assign x_end[port]   = WORD_COUNT_W'(x[port].pos[WORD_LANE_W-1:0]) + x[port].count;
    assign x_spill[port] = x_end[port] > WORD_COUNT_W'(WORD_LANES);

    always_comb begin
      for (int lane = 0; lane < WORD_LANES; lane++) begin
        first_lanes[port][lane] = (WORD_LANE_W'(lane) >= x[port].pos[WORD_LANE_W-1:0]) &&
            (WORD_COUNT_W'(lane) < x_end[port]);
        second_lanes[port][lane] = x_spill[port] &&
            (WORD_LANE_W'(lane) < x_end[port][WORD_LANE_W-1:0]);
      end
    end

    // Send rank word zero to its flops instead of bank 0, together with the
    // part of a run that continues past the wrap
    assign x_at_zero[port] = (x_word[port] == '0);

    always_comb begin
      for (int lane = 0; lane < WORD_LANES; lane++) begin
        x_zero_mask[port][lane] = x_at_zero[port] ? first_lanes[port][lane] :
            (WORD_COUNT_W'(lane) < x[port].wrap_count);
      end
    end

    assign x_zero_en[port] = x_valid[port] && (x_at_zero[port] || (x[port].wrap_count != '0));
    assign x_zero_llr[port] = x_at_zero[port] ? x_rotated[port] : rotate_lanes(
        x[port].llr, x[port].wrap_offset
    );

    always_comb begin
      for (int bank = 0; bank < IBUF_BANKS; bank++) begin
        x_mask[port][bank] = (x_word[port][0] == 1'(bank)) ? first_lanes[port] : second_lanes[port];
      end
    end

    // Rotate the run onto position lanes
    assign x_rotated[port] = rotate_lanes(
        x[port].llr, x[port].offset - x[port].pos[WORD_LANE_W-1:0]
    );

    // Look up valid flags and pieces still in flight
    always_comb begin
      for (int bank = 0; bank < IBUF_BANKS; bank++) begin
        x_written[port][bank] = written[x[port].buffer][{x_addr[port][bank], 1'(bank)}];
        x_match_c[port][bank] = c_valid[port] && c_en[port][bank] &&
            (c_buffer[port] == x[port].buffer) && (c_addr[port][bank] == x_addr[port][bank]);
        x_match_w[port][bank] = w_valid[port] && w_en[port][bank] &&
            (w_buffer[port] == x[port].buffer) && (w_addr[port][bank] == x_addr[port][bank]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        c_valid[port] <= 1'b0;
      end else begin
        c_valid[port] <= x_valid[port];
      end
    end

    always_ff @(posedge clk) begin
      if (x_valid[port]) begin
        c_buffer[port]    <= x[port].buffer;
        c_en[port]        <= x_en[port];
        c_addr[port]      <= x_addr[port];
        c_mask[port]      <= x_mask[port];
        c_written[port]   <= x_written[port];
        c_from_w[port]    <= x_match_c[port];
        c_from_w2[port]   <= x_match_w[port];
        c_llr[port]       <= x_rotated[port];
        c_end[port]       <= x[port].cb_end;
        c_tag[port]       <= x[port].tag;
        c_zero_en[port]   <= x_zero_en[port];
        c_zero_mask[port] <= x_zero_mask[port];
        c_zero_llr[port]  <= x_zero_llr[port];
      end
    end

    // Add with saturation, taking the newest copy of each word
    always_comb begin
      for (int bank = 0; bank < IBUF_BANKS; bank++) begin
        if (c_from_w[port][bank]) begin
          c_base[port][bank] = w_data[port][bank];
        end else if (c_from_w2[port][bank]) begin
          c_base[port][bank] = w2_data[port][bank];
        end else if (c_written[port][bank]) begin
          c_base[port][bank] = ram_rd_data[c_buffer[port]][bank];
        end else begin
          c_base[port][bank] = '0;
        end
        c_sum[port][bank] = add_lanes(c_base[port][bank], c_llr[port], c_mask[port][bank]);
      end
    end

    assign c_zero_sum[port] = add_lanes(
        zero_value[c_buffer[port]], c_zero_llr[port], c_zero_mask[port]
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        w_valid[port] <= 1'b0;
      end else begin
        w_valid[port] <= c_valid[port];
      end
    end

    always_ff @(posedge clk) begin
      if (c_valid[port]) begin
        w_buffer[port] <= c_buffer[port];
        w_en[port]     <= c_en[port];
        w_addr[port]   <= c_addr[port];
        w_data[port]   <= c_sum[port];
        w_end[port]    <= c_end[port];
        w_tag[port]    <= c_tag[port];
      end
      if (w_valid[port]) begin
        w2_data[port] <= w_data[port];
      end
    end
  end

  // Update rank word zero in the add stage, so that the next piece sees it.
  // The two ports never add into the same buffer.
  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin
      for (int port = 0; port < PORTS; port++) begin
        if (c_valid[port] && c_zero_en[port] && (c_buffer[port] == 1'(buffer))) begin
          zero_word[buffer] <= c_zero_sum[port];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_written <= '0;
    end else begin
      for (int buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin
        if (release_valid && (release_buffer == 1'(buffer))) begin
          zero_written[buffer] <= 1'b0;
        end else begin
          for (int port = 0; port < PORTS; port++) begin
            if (c_valid[port] && c_zero_en[port] && (c_buffer[port] == 1'(buffer))) begin
              zero_written[buffer] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin
      zero_value[buffer] = zero_written[buffer] ? zero_word[buffer] : '0;
    end
  end

  // Hand over in issue order. Rate recovery never ends two code blocks in
  // one cycle.
  assign done_valid  = (w_valid[0] && w_end[0]) || (w_valid[1] && w_end[1]);
  assign done.buffer = (w_valid[1] && w_end[1]) ? w_buffer[1] : w_buffer[0];
  assign done.tag    = (w_valid[1] && w_end[1]) ? w_tag[1] : w_tag[0];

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
              written[buffer][{ram_wr_addr[buffer][bank], 1'(bank)}] <= 1'b1;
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
  assign p_pos = pos_t'({rd_word, WORD_LANE_W'(0)});
  assign p_shifted = (p_map.shift != '0) && ((p_pos + pos_t'(WORD_LANES - 1)) >= p_map.fill_end);
  assign p_base = (NCB_W + 1)'(p_pos) - (p_shifted ? (NCB_W + 1)'(p_map.shift) : '0);
  assign p_lower = rank_word_t'(p_base >>> WORD_LANE_W);
  assign p_upper = p_lower + 1'b1;
  assign p_addr[1] = bank_addr_t'(p_lower >>> 1);
  // Widen the odd bit through a concatenation, because Yosys's slang front end
  // sign-extends a one-bit select of a signed word cast to a signed type
  assign p_addr[0] = bank_addr_t'((p_lower >>> 1) + rank_word_t'({1'b0, p_lower[0]}));

  // Share each read port between accumulation and the combiner a cycle
  // ahead of the read. A buffer is either filled or read by the combiner,
  // never both, so at most one request meets a RAM.
  always_comb begin
    for (int buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin
      for (int bank = 0; bank < IBUF_BANKS; bank++) begin
        logic combiner;
        logic tail_read;
        combiner = rd_en && (rd_buffer == 1'(buffer));
        tail_read = piece_en[1][bank] && (piece[1].buffer == 1'(buffer));
        read_next_en[buffer][bank] = combiner || tail_read ||
            (piece_en[0][bank] && (piece[0].buffer == 1'(buffer)));
        if (combiner) begin
          read_next_addr[buffer][bank] = p_addr[bank];
        end else if (tail_read) begin
          read_next_addr[buffer][bank] = piece_addr[1][bank];
        end else begin
          read_next_addr[buffer][bank] = piece_addr[0][bank];
        end
      end
    end
  end

  // Give each write port to the accumulation port that holds the buffer, a
  // cycle ahead from the add stage and again in the write stage for the data
  // and the valid flags
  always_comb begin
    for (int buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin
      for (int bank = 0; bank < IBUF_BANKS; bank++) begin
        write_next_port[buffer][bank] = c_valid[1] && c_en[1][bank] && (c_buffer[1] == 1'(buffer));
        write_next_en[buffer][bank] = write_next_port[buffer][bank] ||
            (c_valid[0] && c_en[0][bank] && (c_buffer[0] == 1'(buffer)));
        write_next_addr[buffer][bank] = write_next_port[buffer][bank] ? c_addr[1][bank] :
            c_addr[0][bank];
        ram_wr_port[buffer][bank] = w_valid[1] && w_en[1][bank] && (w_buffer[1] == 1'(buffer));
        ram_wr_en[buffer][bank] = ram_wr_port[buffer][bank] ||
            (w_valid[0] && w_en[0][bank] && (w_buffer[0] == 1'(buffer)));
        ram_wr_addr[buffer][bank] = ram_wr_port[buffer][bank] ? w_addr[1][bank] : w_addr[0][bank];
        ram_wr_data[buffer][bank] = ram_wr_port[buffer][bank] ? w_data[1][bank] : w_data[0][bank];
      end
    end
  end

  // Build each RAM from slices that register their own enables and
  // addresses. The copies are kept, so that synthesis does not merge them
  // into one register that drives every macro of the RAM.
  for (genvar buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < IBUF_BANKS; bank++) begin : g_bank
      for (genvar slice = 0; slice < RAM_SLICES; slice++) begin : g_slice
        localparam int FIRST = slice * RAM_SLICE_LANES;
        localparam int SLICE_LANES = (WORD_LANES - FIRST < RAM_SLICE_LANES) ? WORD_LANES - FIRST :
            RAM_SLICE_LANES;

        (* keep *)logic       read_en_q;
        (* keep *)bank_addr_t read_addr_q;
        (* keep *)logic       write_en_q;
        (* keep *)bank_addr_t write_addr_q;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            read_en_q  <= 1'b0;
            write_en_q <= 1'b0;
          end else begin
            read_en_q  <= read_next_en[buffer][bank];
            write_en_q <= write_next_en[buffer][bank];
          end
        end

        always_ff @(posedge clk) begin
          read_addr_q  <= read_next_addr[buffer][bank];
          write_addr_q <= write_next_addr[buffer][bank];
        end

        assign slice_read_en[buffer][bank][slice]    = read_en_q;
        assign slice_read_addr[buffer][bank][slice]  = read_addr_q;
        assign slice_write_en[buffer][bank][slice]   = write_en_q;
        assign slice_write_addr[buffer][bank][slice] = write_addr_q;

        sx_ram_1r1w #(
            .DEPTH(IBUF_BANK_WORDS),
            .WIDTH(SLICE_LANES * LLR_W)
        ) u_ram (
            .clk    (clk),
            .rd_en  (read_en_q),
            .rd_addr(read_addr_q),
            .rd_data(ram_rd_data[buffer][bank][FIRST+:SLICE_LANES]),
            .wr_en  (write_en_q),
            .wr_addr(write_addr_q),
            .wr_data(ram_wr_data[buffer][bank][FIRST+:SLICE_LANES])
        );
      end
    end
  end

  // Rotate toward lane 0 in log2(lanes) stages: lane l takes lane l + amount.
  // An indexed part-select per lane would build a full mux for every lane.
  function automatic buffer_word_t rotate_lanes(buffer_word_t data, logic [WORD_LANE_W-1:0] amount);
    buffer_word_t stage;
    stage = data;
    for (int bit_index = 0; bit_index < WORD_LANE_W; bit_index++) begin
      if (amount[bit_index]) begin
        stage = buffer_word_t'({stage, stage} >> (LLR_W << bit_index));
      end
    end
    return stage;
  endfunction

  // Take a word of lanes from two adjacent words, starting at lane amount of
  // the lower
  function automatic buffer_word_t window_lanes(buffer_word_t lower, buffer_word_t upper,
                                                logic [WORD_LANE_W-1:0] amount);
    logic [2*WORD_LANES*LLR_W-1:0] stage;
    stage = {upper, lower};
    for (int bit_index = 0; bit_index < WORD_LANE_W; bit_index++) begin
      if (amount[bit_index]) begin
        stage = stage >> (LLR_W << bit_index);
      end
    end
    return stage[WORD_LANES*LLR_W-1:0];
  endfunction

  // Add the lanes of a mask with saturation
  function automatic buffer_word_t add_lanes(buffer_word_t base, buffer_word_t llr,
                                             word_mask_t mask);
    buffer_word_t sum;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      logic signed [LLR_W:0] total;
      total = (LLR_W + 1)'($signed(base[lane])) + (LLR_W + 1)'($signed(llr[lane]));
      if (!mask[lane]) begin
        sum[lane] = base[lane];
      end else if (total > (LLR_W + 1)'(LLR_MAX)) begin
        sum[lane] = LLR_MAX;
      end else if (total < (LLR_W + 1)'(LLR_MIN)) begin
        sum[lane] = LLR_MIN;
      end else begin
        sum[lane] = total[LLR_W-1:0];
      end
    end
    return sum;
  endfunction

  // Lane limits within the position word
  function automatic logic [LANE_LIMIT_W-1:0] lane_limit(pos_t bound, pos_t start);
    if (bound <= start) begin
      return '0;
    end
    if (bound - start >= pos_t'(WORD_LANES)) begin
      return LANE_LIMIT_W'(WORD_LANES);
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
      q_buffer       <= rd_buffer;
      q_lower_bank   <= p_lower[0];
      q_written[0]   <= word_written(rd_buffer, p_lower);
      q_written[1]   <= word_written(rd_buffer, p_upper);
      q_lower_zero   <= (p_lower == '0);
      q_upper_zero   <= (p_upper == '0);
      q_shifted      <= p_shifted;
      q_rotate       <= p_base[WORD_LANE_W-1:0];
      q_ncb_limit    <= lane_limit(p_map.ncb, p_pos);
      q_fill_from    <= lane_limit(p_map.fill_start, p_pos);
      q_fill_to      <= lane_limit(p_map.fill_end, p_pos);
      q_zero_written <= zero_written[rd_buffer];
    end
  end

  // Follow the read to the cycle in which its RAM slices return the words
  always_ff @(posedge clk) begin
    if (q_valid) begin
      r_buffer       <= q_buffer;
      r_lower_bank   <= q_lower_bank;
      r_written      <= q_written;
      r_lower_zero   <= q_lower_zero;
      r_upper_zero   <= q_upper_zero;
      r_zero_written <= q_zero_written;
      r_shifted      <= q_shifted;
      r_rotate       <= q_rotate;
      r_ncb_limit    <= q_ncb_limit;
      r_fill_from    <= q_fill_from;
      r_fill_to      <= q_fill_to;
    end
  end

  // Return combiner reads two cycles later, straight from the RAM slices,
  // because the slices' address registers take the cycle that the output
  // register took before. Unwritten words read as zero, and so do filler
  // positions and positions past Ncb.
  assign r_zero = r_zero_written ? zero_word[r_buffer] : '0;

  always_comb begin
    if (r_lower_zero) begin
      r_lower = r_zero;
    end else if (r_written[0]) begin
      r_lower = ram_rd_data[r_buffer][r_lower_bank];
    end else begin
      r_lower = '0;
    end
    if (r_upper_zero) begin
      r_upper = r_zero;
    end else if (r_written[1]) begin
      r_upper = ram_rd_data[r_buffer][!r_lower_bank];
    end else begin
      r_upper = '0;
    end
  end
  assign r_window = window_lanes(r_lower, r_upper, r_rotate);

  always_comb begin
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      if (LANE_LIMIT_W'(lane) >= r_ncb_limit) begin
        rd_data[lane] = '0;
      end else if (LANE_LIMIT_W'(lane) >= r_fill_to) begin
        rd_data[lane] = r_window[lane];
      end else if (LANE_LIMIT_W'(lane) >= r_fill_from) begin
        rd_data[lane] = '0;
      end else if (r_shifted) begin
        rd_data[lane] = r_upper[lane];
      end else begin
        rd_data[lane] = r_window[lane];
      end
    end
  end

endmodule
