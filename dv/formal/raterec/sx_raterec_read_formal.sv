// Intake buffer read proof harness

module sx_raterec_read_formal
  import sx_pkg::*;
  import sx_raterec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [ACCUM_PORTS-1:0] piece_valid,
    input piece_t     [ACCUM_PORTS-1:0] piece,
    input rank_maps_t                   rank_map,
    input logic                         rd_en,
    input logic                         rd_buffer,
    input logic       [IBUF_ADDR_W-1:0] rd_word,
    input logic                         release_valid,
    input logic                         release_buffer
);

  logic                         started_q = 1'b0;
  word_t                        rd_data;
  rank_maps_t                   map_q;
  logic                         read_q;
  logic                         read_qq;
  logic       [IBUF_ADDR_W-1:0] word_q;
  logic       [IBUF_ADDR_W-1:0] word_qq;
  logic                         buffer_q;
  logic                         buffer_qq;
  logic                         zero_ok;

  sx_raterec_accum u_accum (
      .clk           (clk),
      .rst_n         (rst_n),
      .piece_valid   (piece_valid),
      .piece         (piece),
      .rank_map      (rank_map),
      .done_valid    (),
      .done          (),
      .rd_en         (rd_en),
      .rd_buffer     (rd_buffer),
      .rd_word       (rd_word),
      .rd_data       (rd_data),
      .release_valid (release_valid),
      .release_buffer(release_buffer)
  );

  // Start the trace in reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    map_q     <= rank_map;
  end

  // Follow each combiner read to its data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q  <= 1'b0;
      read_qq <= 1'b0;
    end else begin
      read_q  <= rd_en;
      read_qq <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    word_q    <= rd_word;
    word_qq   <= word_q;
    buffer_q  <= rd_buffer;
    buffer_qq <= buffer_q;
  end

  // Give each buffer a rank map as the setup forms it, held while the
  // combiner reads: no filler below Ncb, or a filler range that starts below
  // Ncb and may run past it. Pieces, releases and RAM data are free.
  function automatic logic map_legal(rank_map_t map);
    return (map.ncb != '0) && (map.ncb <= pos_t'(NCB_MAX)) &&
        (((map.shift == '0) && (map.fill_start == map.ncb) && (map.fill_end == map.ncb)) ||
         ((map.shift != '0) && (map.fill_start < map.ncb) &&
          (map.fill_end == map.fill_start + map.shift) && (map.fill_end <= pos_t'(NCB_MAX))));
  endfunction

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (rank_map == map_q);
    end
    for (int buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin
      assume (map_legal(rank_map[buffer]));
    end
  end

  // Every lane of a combiner read that holds a filler position or a
  // position at or past Ncb reads zero
  always_comb begin
    rank_map_t map;
    map     = rank_map[buffer_qq];
    zero_ok = 1'b1;
    for (int lane = 0; lane < SB_POS_PER_BEAT; lane++) begin
      pos_t position;
      position = pos_t'({word_qq, LANE_SEL_W'(lane)});
      if (((position >= map.ncb) || ((position >= map.fill_start) && (position < map.fill_end))) &&
          (rd_data[lane] != '0)) begin
        zero_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && started_q && read_qq) begin
      a_filler_zero : assert (zero_ok);
    end
  end

endmodule
