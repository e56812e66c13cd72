// Rate recovery

module sx_rate_recovery
  import sx_pkg::*;
  import sx_raterec_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          sx_job_if.sink    job,
          sx_run_if.sink    runs,
          sx_ibuf_if.writer ibuf
);

  // One job walks while the next one is set up
  localparam int CONTEXTS = 2;

  // Job contexts
  logic                         setup_valid;
  logic                         setup_ready;
  logic                         setup_done;
  walk_job_t                    setup_job;
  walk_ctx_t                    setup_ctx;
  walk_ctx_t  [   CONTEXTS-1:0] ctx;
  logic       [   CONTEXTS-1:0] ctx_valid;
  logic                         setup_ptr;
  logic                         use_ptr;
  walk_ctx_t                    active;

  // Run head
  logic                         head_valid;
  cb_tag_t                      head_tag;
  row_sel_t                     head_row;
  logic                         head_first_chunk;
  logic                         head_last;
  word_t                        head_llr;
  logic       [RUN_COUNT_W-1:0] n_left;
  logic       [ LANE_SEL_W-1:0] offset;
  logic                         started;

  // Row walk
  walk_t      [     QM_MAX-1:0] counter;
  walk_t                        cur;
  walk_t                        next;
  logic                         first;
  logic                         high_set;
  logic                         new_cb;
  logic                         issue;
  logic                         last_piece;
  logic       [RUN_COUNT_W-1:0] take;
  logic                         reaches;
  logic                         fill_buffer;
  ibuf_mask_t                   buffer_busy;
  rank_maps_t                   rank_map;
  piece_t                       piece;

  // Hand-over
  logic                         done_valid;
  full_t                        done;
  full_t                        full_head;

  // Accept jobs into a free context
  assign setup_valid = job.valid && job.decode && !ctx_valid[setup_ptr];
  assign job.ready   = setup_ready && !ctx_valid[setup_ptr];

  always_comb begin
    setup_job.r_high       = job.job.r_high;
    setup_job.ncb          = job.job.ncb;
    setup_job.ncb_eff      = job.job.ncb_eff;
    setup_job.k0           = job.job.k0;
    setup_job.kprime       = job.job.kprime;
    setup_job.zc           = job.job.zc;
    setup_job.filler       = job.job.filler;
    setup_job.row_len_low  = job.job.row_len_low;
    setup_job.row_len_high = job.job.row_len_high;
  end

  sx_raterec_setup u_setup (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (setup_valid),
      .in_ready (setup_ready),
      .in_job   (setup_job),
      .out_valid(setup_done),
      .out_ctx  (setup_ctx)
  );

  always_ff @(posedge clk) begin
    if (setup_done) begin
      ctx[setup_ptr] <= setup_ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid <= '0;
      setup_ptr <= 1'b0;
      use_ptr   <= 1'b0;
    end else begin
      if (setup_done) begin
        setup_ptr <= !setup_ptr;
      end
      if (issue && last_piece && head_last && head_tag.last_cb) begin
        use_ptr <= !use_ptr;
      end
      for (int slot = 0; slot < CONTEXTS; slot++) begin
        if (setup_done && (setup_ptr == 1'(slot))) begin
          ctx_valid[slot] <= 1'b1;
        end else if (issue && last_piece && head_last && head_tag.last_cb &&
                     (use_ptr == 1'(slot))) begin
          ctx_valid[slot] <= 1'b0;
        end
      end
    end
  end

  assign active = ctx[use_ptr];

  // Hold the run until its last piece issues
  assign runs.ready = !head_valid || (issue && last_piece);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (runs.ready) begin
      head_valid <= runs.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (runs.valid && runs.ready) begin
      head_tag         <= runs.tag;
      head_row         <= runs.row;
      head_first_chunk <= (runs.j_start == '0);
      head_last        <= runs.last_of_cb;
      head_llr         <= runs.llr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_left  <= '0;
      offset  <= '0;
      started <= 1'b0;
    end else if (runs.valid && runs.ready) begin
      n_left  <= runs.count;
      offset  <= '0;
      started <= 1'b0;
    end else if (issue) begin
      // Only a piece that stops short of the run's end gets here with the run
      // still held, and such a piece takes all of its room.
      n_left  <= n_left - RUN_COUNT_W'(cur.room);
      offset  <= offset + LANE_SEL_W'(cur.room);
      started <= 1'b1;
    end
  end

  // Start each row of a code block from its setup position
  assign first      = !started && head_first_chunk;
  assign high_set   = (head_tag.r >= active.r_high);
  assign cur        = first ? active.start[high_set][head_row] : counter[head_row];
  assign new_cb     = first && (head_row == '0);
  assign issue      = head_valid && ctx_valid[use_ptr] && (!new_cb || !buffer_busy[fill_buffer]);

  // Cut the run at the wrap. The buffer is kept by rank, so the filler
  // positions never split a run. The step past the piece is formed from
  // n_left in parallel with the compare, to keep the loop short.
  assign last_piece = (cur.room >= pos_t'(n_left));
  assign reaches    = (cur.room <= pos_t'(n_left));
  assign take       = reaches ? RUN_COUNT_W'(cur.room) : n_left;

  always_comb begin
    if (!reaches) begin
      next.pos  = cur.pos + pos_t'(n_left);
      next.room = cur.room - pos_t'(n_left);
    end else begin
      next.pos  = '0;
      next.room = active.ncb_eff;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter <= '0;
    end else if (issue) begin
      counter[head_row] <= next;
    end
  end

  // Alternate buffers per code block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_buffer <= 1'b0;
      buffer_busy <= '0;
    end else begin
      if (issue && last_piece && head_last) begin
        fill_buffer <= !fill_buffer;
      end
      for (int buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin
        if (issue && new_cb && (fill_buffer == 1'(buffer))) begin
          buffer_busy[buffer] <= 1'b1;
        end else if (ibuf.release_valid && (ibuf.release_buffer == 1'(buffer))) begin
          buffer_busy[buffer] <= 1'b0;
        end
      end
    end
  end

  // Keep the rank map of each buffer for the combiner's reads
  always_ff @(posedge clk) begin
    if (issue && new_cb) begin
      rank_map[fill_buffer] <= active.map;
    end
  end

  always_comb begin
    piece.buffer = fill_buffer;
    piece.pos    = cur.pos;
    piece.count  = take;
    piece.offset = offset;
    piece.llr    = head_llr;
    piece.cb_end = last_piece && head_last;
    piece.tag    = head_tag;
  end

  sx_raterec_accum u_accum (
      .clk           (clk),
      .rst_n         (rst_n),
      .piece_valid   (issue),
      .piece         (piece),
      .rank_map      (rank_map),
      .done_valid    (done_valid),
      .done          (done),
      .rd_en         (ibuf.rd_en),
      .rd_buffer     (ibuf.rd_buffer),
      .rd_word       (ibuf.rd_word),
      .rd_data       (ibuf.rd_data),
      .release_valid (ibuf.release_valid),
      .release_buffer(ibuf.release_buffer)
  );

  // Hand filled buffers over in code-block order
  sx_fifo #(
      .WIDTH($bits(full_t)),
      .DEPTH(IBUF_BUFFERS)
  ) u_full_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid),
      .in_ready (),
      .in_data  (done),
      .out_valid(ibuf.full_valid),
      .out_ready(ibuf.full_ready),
      .out_data (full_head),
      .count    ()
  );

  assign ibuf.full_buffer = full_head.buffer;
  assign ibuf.full_tag    = full_head.tag;

endmodule
