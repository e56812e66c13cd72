// Rate recovery checker

module sx_rate_recovery_chk
  import sx_pkg::*;
  import sx_raterec_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run_valid,
    input logic run_ready,
    input logic [6:0] run_count,
    input logic tail_run_valid,
    input logic tail_run_ready,
    input logic [6:0] tail_run_count,
    input logic [2:0] tail_run_row,
    input logic full_valid,
    input logic full_ready,
    input logic full_buffer,
    input cb_tag_t full_tag,
    input logic full_push,
    input logic full_push_ready,
    input logic rd_en,
    input logic rd_buffer,
    input logic release_valid,
    input logic release_buffer,
    input logic piece_valid,
    input logic piece_buffer,
    input logic tail_valid,
    input logic tail_buffer,
    input logic tail_last_piece,
    input logic tail_reaches,
    input logic hand_over,
    input logic [ACCUM_PORTS-1:0] end_valid,
    input logic write_valid,
    input logic write_buffer,
    input logic last_piece,
    input logic at_limit,
    input logic wrap_whole,
    input logic add_valid,
    input logic [IBUF_BANKS-1:0] from_write,
    input logic [IBUF_BANKS-1:0] from_written,
    input logic read_valid,
    input logic read_shifted,
    input logic read_before_filler,
    input logic job_valid,
    input logic job_ready,
    input logic job_decode,
    input job_t job_record,
    input cb_tag_t run_tag,
    input logic [2:0] run_row,
    input logic [E_W-1:0] run_j_start,
    input word_t run_llr,
    input cb_tag_t tail_run_tag,
    input logic tail_run_first,
    input word_t tail_run_llr,
    input logic [IBUF_ADDR_W-1:0] rd_word,
    input word_t rd_data,
    input logic [ACCUM_PORTS-1:0] stage_valid,
    input logic [ACCUM_PORTS-1:0] stage_buffer,
    input logic [ACCUM_PORTS-1:0] stage_zero_en,
    input logic [ACCUM_PORTS-1:0][SB_POS_PER_BEAT-1:0] stage_zero_mask,
    input logic [ACCUM_PORTS-1:0][IBUF_BANKS-1:0] stage_en,
    input bank_addr_t [ACCUM_PORTS-1:0][IBUF_BANKS-1:0] stage_addr,
    input logic [ACCUM_PORTS-1:0][IBUF_BANKS-1:0][SB_POS_PER_BEAT-1:0] stage_mask,
    input rank_maps_t rank_map
);

  logic [IBUF_BUFFERS-1:0] handed;

  // Track which buffers the combiner holds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed <= '0;
    end else begin
      for (int buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin
        if (full_valid && full_ready && (full_buffer == 1'(buffer))) begin
          handed[buffer] <= 1'b1;
        end else if (release_valid && (release_buffer == 1'(buffer))) begin
          handed[buffer] <= 1'b0;
        end
      end
    end
  end

  // Runs carry one to 64 LLRs
  a_run_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid |-> (run_count != '0) && (run_count <= 7'(SB_POS_PER_BEAT)));

  // Tail runs carry one to 63 LLRs and hold until taken
  a_tail_run_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_run_valid |-> (tail_run_count != '0) && (tail_run_count < 7'(SB_POS_PER_BEAT)));

  a_tail_run_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_run_valid && !tail_run_ready |=> tail_run_valid && $stable(
      tail_run_count
  ) && $stable(
      tail_run_row
  ));

  // The two accumulation ports never share a buffer
  a_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_valid && tail_valid |-> (piece_buffer != tail_buffer));

  a_tail_not_handed :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid |-> !handed[tail_buffer]);

  // Code blocks end one at a time, so the hand-over keeps their order
  a_one_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(&end_valid));

  // The hand-over holds until taken
  a_full_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      full_valid && !full_ready |=> full_valid && $stable(
      full_buffer
  ) && $stable(
      full_tag
  ));

  // At most two code blocks wait for hand-over
  a_full_room :
  assert property (@(posedge clk) disable iff (!rst_n) full_push |-> full_push_ready);

  // The combiner reads and releases only buffers it holds, and may read a
  // buffer in the cycle it takes it
  a_read_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en |-> handed[rd_buffer] || (full_valid && full_ready && (full_buffer == rd_buffer)));

  a_release_handed :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> handed[release_buffer]);

  // Accumulation stays out of buffers the combiner holds
  a_piece_not_handed :
  assert property (@(posedge clk) disable iff (!rst_n) piece_valid |-> !handed[piece_buffer]);

  a_write_not_handed :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !handed[write_buffer]);

  // Expected content of every code block's positions. Each LLR taken at the
  // run ports is added, in the order taken, to the position that the walk
  // from k0 reaches at its index e = row E/Qm + j. Runs may be taken before
  // the job reaches rate recovery, so they wait here for its parameters.
  localparam int CB_SLOTS = 8;
  localparam int CB_KEY_W = HANDLE_W + CB_W;

  typedef struct {
    cb_tag_t        tag;
    logic           tail;
    logic           opens;
    logic [2:0]     row;
    logic [E_W-1:0] j_start;
    logic [6:0]     count;
    word_t          llr;
  } taken_run_t;

  taken_run_t                   waiting          [           $];
  job_t                         job_param        [        JOBS];
  logic                         job_known        [        JOBS];
  int                           slot_of_cb       [logic          [CB_KEY_W-1:0]];
  llr_t                         shadow           [    CB_SLOTS]                  [NCB_MAX];
  pos_t                         slot_ncb         [    CB_SLOTS];
  int                           next_slot;
  int                           buffer_slot      [IBUF_BUFFERS];
  logic       [            1:0] read_pipe;
  logic       [            1:0] read_buffer_pipe;
  logic       [IBUF_ADDR_W-1:0] read_word_pipe   [           2];
  logic                         read_check;
  word_t                        read_expected;

  // Count the positions below x that are not fillers
  function automatic int kept_below(job_t job_in, int x);
    int fill_start;
    int cut;
    fill_start = int'(job_in.kprime) - 2 * int'(job_in.zc);
    cut = x - fill_start;
    if (cut < 0) cut = 0;
    if (cut > int'(job_in.filler)) cut = int'(job_in.filler);
    return x - cut;
  endfunction

  // Rank of k0, or of the first position after the fillers when k0 is one
  function automatic int first_rank(job_t job_in);
    int start_rank;
    start_rank = kept_below(job_in, int'(job_in.k0));
    return (start_rank == int'(job_in.ncb_eff)) ? 0 : start_rank;
  endfunction

  // Position of the LLR with index e
  function automatic int walk_position(job_t job_in, int e);
    int fill_start;
    int rank;
    fill_start = int'(job_in.kprime) - 2 * int'(job_in.zc);
    rank = (first_rank(job_in) + e) % int'(job_in.ncb_eff);
    return (rank < fill_start) ? rank : rank + int'(job_in.filler);
  endfunction

  function automatic llr_t add_saturated(llr_t base, llr_t llr);
    int total;
    total = int'(base) + int'(llr);
    if (total > int'(LLR_MAX)) return LLR_MAX;
    if (total < int'(LLR_MIN)) return LLR_MIN;
    return llr_t'(total);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting.delete();
      slot_of_cb.delete();
      for (int handle = 0; handle < JOBS; handle++) job_known[handle] = 1'b0;
      next_slot = 0;
      read_pipe <= '0;
    end else begin
      // Note each job's parameters as rate recovery takes it
      if (job_valid && job_ready && job_decode) begin
        job_param[job_record.handle] = job_record;
        job_known[job_record.handle] = 1'b1;
      end

      // Queue the runs taken in this cycle
      if (tail_run_valid && tail_run_ready) begin
        waiting.push_back('{tail_run_tag, 1'b1, tail_run_first && (tail_run_row == '0),
                          tail_run_row, '0, tail_run_count, tail_run_llr});
      end
      if (run_valid && run_ready) begin
        waiting.push_back('{run_tag, 1'b0, (run_j_start == '0) && (run_row == '0), run_row,
                          run_j_start, run_count, run_llr});
      end

      // Add the runs whose job is known
      while ((waiting.size() != 0) && job_known[waiting[0].tag.handle]) begin
        taken_run_t run;
        job_t job_in;
        logic [CB_KEY_W-1:0] key;
        int row_len;
        int j_first;
        int slot;
        run = waiting.pop_front();
        job_in = job_param[run.tag.handle];
        key = {run.tag.handle, run.tag.r};
        row_len = int'((run.tag.r >= job_in.r_high) ? job_in.row_len_high : job_in.row_len_low);
        if (run.opens) begin
          slot = next_slot;
          next_slot = (next_slot + 1) % CB_SLOTS;
          slot_of_cb[key] = slot;
          slot_ncb[slot] = job_in.ncb;
          for (int position = 0; position < int'(job_in.ncb); position++) begin
            shadow[slot][position] = '0;
          end
        end
        slot = slot_of_cb.exists(key) ? slot_of_cb[key] : 0;
        j_first = run.tail ? ((row_len / SB_POS_PER_BEAT) * SB_POS_PER_BEAT) : int'(run.j_start);
        for (int lane = 0; lane < int'(run.count); lane++) begin
          int position;
          position = walk_position(job_in, int'(run.row) * row_len + j_first + lane);
          shadow[slot][position] = add_saturated(shadow[slot][position], run.llr[lane]);
        end
      end

      // Follow each code block into the buffer it is handed over in
      if (full_valid && full_ready) begin
        buffer_slot[full_buffer] = slot_of_cb[{full_tag.handle, full_tag.r}];
        slot_of_cb.delete({full_tag.handle, full_tag.r});
        if (full_tag.last_cb) job_known[full_tag.handle] = 1'b0;
      end

      read_pipe         <= {read_pipe[0], rd_en};
      read_buffer_pipe  <= {read_buffer_pipe[0], rd_buffer};
      read_word_pipe[0] <= rd_word;
      read_word_pipe[1] <= read_word_pipe[0];
    end
  end

  // Expect each read word to hold its positions' sums, and zero at fillers
  // and past Ncb
  assign read_check = read_pipe[1];

  always_comb begin
    int slot;
    slot = buffer_slot[read_buffer_pipe[1]];
    for (int lane = 0; lane < SB_POS_PER_BEAT; lane++) begin
      int position;
      position = int'(read_word_pipe[1]) * SB_POS_PER_BEAT + lane;
      read_expected[lane] = (position < int'(slot_ncb[slot])) ? shadow[slot][position] : '0;
    end
  end

  a_position_once :
  assert property (@(posedge clk) disable iff (!rst_n) read_check |-> (rd_data == read_expected));

  // Every lane of a combiner read that holds a filler position or a position
  // at or past Ncb reads zero
  rank_map_t read_map_pipe[2];
  logic      filler_ok;

  always_ff @(posedge clk) begin
    read_map_pipe[0] <= rank_map[rd_buffer];
    read_map_pipe[1] <= read_map_pipe[0];
  end

  always_comb begin
    filler_ok = 1'b1;
    for (int lane = 0; lane < SB_POS_PER_BEAT; lane++) begin
      int position;
      position = int'(read_word_pipe[1]) * SB_POS_PER_BEAT + lane;
      if (((position >= int'(read_map_pipe[1].ncb)) ||
           ((position >= int'(read_map_pipe[1].fill_start)) &&
            (position < int'(read_map_pipe[1].fill_end)))) && (rd_data[lane] != '0)) begin
        filler_ok = 1'b0;
      end
    end
  end

  a_filler_zero :
  assert property (@(posedge clk) disable iff (!rst_n) read_check |-> filler_ok);

  // Count the LLRs that the add stage of either port places on each rank of
  // each buffer, and compare every rank with the walk when the buffer is
  // handed over. A rank below Ncb' at circular distance d from the first rank
  // takes floor(E / Ncb') LLRs, and one more when d < E mod Ncb'. Ranks from
  // Ncb' on take none.
  localparam int RANKS = IBUF_WORDS * SB_POS_PER_BEAT;

  int   rank_count  [IBUF_BUFFERS][RANKS];
  logic count_check;
  logic count_ok;

  function automatic logic ranks_counted(logic buffer, cb_tag_t tag);
    job_t job_in;
    int   e_total;
    int   ncb_eff;
    int   start_rank;
    int   laps;
    int   extra;
    job_in = job_param[tag.handle];
    e_total = int'((tag.r >= job_in.r_high) ? job_in.e_high : job_in.e_low);
    ncb_eff = int'(job_in.ncb_eff);
    start_rank = first_rank(job_in);
    laps = e_total / ncb_eff;
    extra = e_total % ncb_eff;
    for (int rank = 0; rank < RANKS; rank++) begin
      int expected;
      expected = 0;
      if (rank < ncb_eff) begin
        expected = laps + ((((rank - start_rank + ncb_eff) % ncb_eff) < extra) ? 1 : 0);
      end
      if (rank_count[buffer][rank] != expected) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin
        for (int rank = 0; rank < RANKS; rank++) rank_count[buffer][rank] = 0;
      end
      count_check <= 1'b0;
      count_ok    <= 1'b1;
    end else begin
      // Check a buffer's ranks as it is handed over
      count_check <= full_valid && full_ready;
      if (full_valid && full_ready) begin
        count_ok <= ranks_counted(full_buffer, full_tag);
      end

      // Start a released buffer from zero
      if (release_valid) begin
        for (int rank = 0; rank < RANKS; rank++) rank_count[release_buffer][rank] = 0;
      end

      // Count the lanes added in this cycle
      for (int port = 0; port < ACCUM_PORTS; port++) begin
        if (stage_valid[port]) begin
          for (int lane = 0; lane < SB_POS_PER_BEAT; lane++) begin
            if (stage_zero_en[port] && stage_zero_mask[port][lane]) begin
              rank_count[stage_buffer[port]][lane]++;
            end
            for (int bank = 0; bank < IBUF_BANKS; bank++) begin
              if (stage_en[port][bank] && stage_mask[port][bank][lane]) begin
                rank_count[stage_buffer[port]][(2*int'(stage_addr[port][bank])+bank)*SB_POS_PER_BEAT+lane]++;
              end
            end
          end
        end
      end
    end
  end

  a_rank_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_check |-> count_ok);

  // Cover run splits and forwarding
  c_run_split :
  cover property (@(posedge clk) disable iff (!rst_n) piece_valid && !last_piece);

  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) piece_valid && at_limit);

  c_wrap_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) piece_valid && wrap_whole);

  c_forward_write :
  cover property (@(posedge clk) disable iff (!rst_n) add_valid && (from_write != '0));

  c_forward_written :
  cover property (@(posedge clk) disable iff (!rst_n) add_valid && (from_written != '0));

  // Cover tail runs alongside runs, and a tail run cut at the wrap
  c_tail_alongside :
  cover property (@(posedge clk) disable iff (!rst_n) piece_valid && tail_valid);

  c_tail_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      tail_valid && tail_reaches && !tail_last_piece);

  c_tail_hand_over :
  cover property (@(posedge clk) disable iff (!rst_n) hand_over);

  // Cover a read that holds positions on both sides of the filler
  c_read_across_filler :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_shifted && read_before_filler);

endmodule

bind sx_rate_recovery sx_rate_recovery_chk u_sx_rate_recovery_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .run_valid         (runs.valid),
    .run_ready         (runs.ready),
    .run_count         (runs.count),
    .tail_run_valid    (runs.tail_valid),
    .tail_run_ready    (runs.tail_ready),
    .tail_run_count    (runs.tail_count),
    .tail_run_row      (runs.tail_row),
    .full_valid        (ibuf.full_valid),
    .full_ready        (ibuf.full_ready),
    .full_buffer       (ibuf.full_buffer),
    .full_tag          (ibuf.full_tag),
    .full_push         (done_valid),
    .full_push_ready   (u_full_fifo.in_ready),
    .rd_en             (ibuf.rd_en),
    .rd_buffer         (ibuf.rd_buffer),
    .release_valid     (ibuf.release_valid),
    .release_buffer    (ibuf.release_buffer),
    .piece_valid       (issue),
    .piece_buffer      (run_buffer),
    .tail_valid        (tail_issue),
    .tail_buffer       (tail_buffer),
    .tail_last_piece   (tail_last_piece),
    .tail_reaches      (tail_reaches),
    .hand_over         (hand_over),
    .end_valid         (u_accum.w_valid & u_accum.w_end),
    .write_valid       (u_accum.w_valid[0]),
    .write_buffer      (u_accum.w_buffer[0]),
    .last_piece        (last_piece),
    .at_limit          (reaches),
    .wrap_whole        (wrap_whole),
    .add_valid         (u_accum.c_valid[0]),
    .from_write        (u_accum.c_from_w[0]),
    .from_written      (u_accum.c_from_w2[0]),
    .read_valid        (u_accum.q_valid),
    .read_shifted      (u_accum.q_shifted),
    .read_before_filler(u_accum.q_fill_from != '0),
    .job_valid         (job.valid),
    .job_ready         (job.ready),
    .job_decode        (job.decode),
    .job_record        (job.job),
    .run_tag           (runs.tag),
    .run_row           (runs.row),
    .run_j_start       (runs.j_start),
    .run_llr           (runs.llr),
    .tail_run_tag      (runs.tail_tag),
    .tail_run_first    (runs.tail_first),
    .tail_run_llr      (runs.tail_llr),
    .rd_word           (ibuf.rd_word),
    .rd_data           (ibuf.rd_data),
    .stage_valid       (u_accum.c_valid),
    .stage_buffer      (u_accum.c_buffer),
    .stage_zero_en     (u_accum.c_zero_en),
    .stage_zero_mask   (u_accum.c_zero_mask),
    .stage_en          (u_accum.c_en),
    .stage_addr        (u_accum.c_addr),
    .stage_mask        (u_accum.c_mask),
    .rank_map          (rank_map)
);
