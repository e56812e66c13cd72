// Intake chunk store and row emitter

module sx_intake_chunks
  import sx_pkg::*;
  import sx_intake_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         segment_valid,
    input  segment_t     segment,
    input  buffer_mask_t seal,
    input  chunk_metas_t seal_meta,
    output buffer_mask_t writable,
    output logic         run_valid,
    input  logic         run_ready,
    output run_word_t    run_word
);

  localparam int CHUNK_LLRS = QM_MAX * LLR_BEAT;

  // One slot of read-ahead beyond the run in flight keeps one run a cycle
  localparam int RUN_FIFO_DEPTH = 3;
  localparam int RUN_FIFO_COUNT_W = $clog2(RUN_FIFO_DEPTH + 1);

  typedef logic [QM_MAX-1:0][LLR_BEAT-1:0][LLR_W-1:0] chunk_t;

  // Flops, not RAM, because every row reads across all slots of a chunk
  chunk_t       [   CHUNK_BUFFERS-1:0]            store;

  logic                                           s1_valid;
  segment_t                                       s1;
  logic         [        LLR_BEAT-1:0][LLR_W-1:0] rotated;
  logic         [        LLR_BEAT-1:0]            first_lanes;
  logic         [        LLR_BEAT-1:0]            second_lanes;

  buffer_mask_t                                   busy;
  chunk_metas_t                                   meta;
  logic                                           emit_buffer;
  logic         [       ROW_SEL_W-1:0]            emit_row;
  chunk_meta_t                                    emit_meta;
  logic                                           emit_last_row;
  logic                                           issue;
  logic         [RUN_FIFO_COUNT_W-1:0]            run_fifo_count;

  logic                                           r_valid;
  logic                                           r_buffer;
  logic         [       ROW_SEL_W-1:0]            r_row;
  chunk_meta_t                                    r_meta;
  llr_t         [      CHUNK_LLRS-1:0]            r_chunk;
  run_word_t                                      r_word;

  // Register the segment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= segment_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (segment_valid) begin
      s1 <= segment;
    end
  end

  // Rotate the beat onto chunk lanes
  assign rotated = rotate_lanes(s1.data, s1.rotate);

  // Select the lanes of each part
  always_comb begin
    for (int lane = 0; lane < LLR_BEAT; lane++) begin
      first_lanes[lane] = (LANE_SEL_W'(lane) >= s1.first_lane) &&
          (RUN_COUNT_W'(lane) < s1.first_end);
      second_lanes[lane] = s1.second && (LANE_SEL_W'(lane) < s1.second_end);
    end
  end

  // Write the chunk store
  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < CHUNK_BUFFERS; buffer++) begin
      for (int slot = 0; slot < QM_MAX; slot++) begin
        for (int lane = 0; lane < LLR_BEAT; lane++) begin
          if (s1_valid && ((first_lanes[lane] && (s1.first_buffer == 1'(buffer)) &&
                            (s1.first_slot == SLOT_SEL_W'(slot))) ||
                           (second_lanes[lane] && (s1.second_buffer == 1'(buffer)) &&
                            (s1.second_slot == SLOT_SEL_W'(slot))))) begin
            store[buffer][slot][lane] <= rotated[lane];
          end
        end
      end
    end
  end

  // Issue one row a cycle while the run FIFO has room for it
  assign emit_meta = meta[emit_buffer];
  assign emit_last_row = (emit_row == ROW_SEL_W'(emit_meta.qm - 1'b1));
  assign issue = busy[emit_buffer] &&
      ((run_fifo_count + RUN_FIFO_COUNT_W'(r_valid)) < RUN_FIFO_COUNT_W'(RUN_FIFO_DEPTH));

  // A buffer may take writes again in the cycle its last row issues, because
  // the read of that row sees the store before the write lands.
  always_comb begin
    for (int buffer = 0; buffer < CHUNK_BUFFERS; buffer++) begin
      writable[buffer] = !busy[buffer] || (issue && emit_last_row && (emit_buffer == 1'(buffer)));
    end
  end

  // Track sealed chunks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= '0;
      emit_buffer <= 1'b0;
      emit_row    <= '0;
    end else begin
      if (issue) begin
        if (emit_last_row) begin
          emit_buffer <= !emit_buffer;
          emit_row    <= '0;
        end else begin
          emit_row <= emit_row + 1'b1;
        end
      end
      for (int buffer = 0; buffer < CHUNK_BUFFERS; buffer++) begin
        if (seal[buffer]) begin
          busy[buffer] <= 1'b1;
        end else if (issue && emit_last_row && (emit_buffer == 1'(buffer))) begin
          busy[buffer] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < CHUNK_BUFFERS; buffer++) begin
      if (seal[buffer]) begin
        meta[buffer] <= seal_meta[buffer];
      end
    end
  end

  // Register the row read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      r_buffer <= emit_buffer;
      r_row    <= emit_row;
      r_meta   <= emit_meta;
    end
  end

  // Gather one row of the chunk
  assign r_chunk = store[r_buffer];

  always_comb begin
    r_word.tag        = r_meta.tag;
    r_word.row        = r_row;
    r_word.j_start    = {r_meta.chunk, LANE_SEL_W'(0)};
    r_word.count      = r_meta.count;
    r_word.last_of_cb = r_meta.last && (r_row == ROW_SEL_W'(r_meta.qm - 1'b1));
    for (int lane = 0; lane < LLR_BEAT; lane++) begin
      llr_t pick1;
      llr_t pick2;
      llr_t pick4;
      llr_t pick6;
      llr_t pick8;
      pick1 = r_chunk[lane];
      pick2 = '0;
      pick4 = '0;
      pick6 = '0;
      pick8 = '0;
      for (int row = 0; row < QM_MAX; row++) begin
        if (r_row == ROW_SEL_W'(row)) begin
          if (row < 2) pick2 = r_chunk[2*lane+row];
          if (row < 4) pick4 = r_chunk[4*lane+row];
          if (row < 6) pick6 = r_chunk[6*lane+row];
          pick8 = r_chunk[8*lane+row];
        end
      end
      if (RUN_COUNT_W'(lane) >= r_meta.count) begin
        r_word.llr[lane] = '0;
      end else begin
        case (r_meta.qm)
          QM_W'(1): r_word.llr[lane] = pick1;
          QM_W'(2): r_word.llr[lane] = pick2;
          QM_W'(4): r_word.llr[lane] = pick4;
          QM_W'(6): r_word.llr[lane] = pick6;
          default:  r_word.llr[lane] = pick8;
        endcase
      end
    end
  end

  // Queue rows for the output
  sx_fifo #(
      .WIDTH($bits(run_word_t)),
      .DEPTH(RUN_FIFO_DEPTH)
  ) u_run_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_valid),
      .in_ready (),
      .in_data  (r_word),
      .out_valid(run_valid),
      .out_ready(run_ready),
      .out_data (run_word),
      .count    (run_fifo_count)
  );

endmodule
