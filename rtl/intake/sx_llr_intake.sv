// LLR intake

module sx_llr_intake
  import sx_pkg::*;
  import sx_intake_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          sx_axis_if.sink       llr_in,
          sx_job_if.sink        job,
          sx_run_if.source      runs,
          sx_status_if.reporter status,
          sx_packet_if.reporter packet
);

  localparam logic [LLR_W-1:0] LLR_IN_MIN = 8'h80;
  localparam int JOB_FIFO_DEPTH = 2;

  // The first runs of a stream wait up to six cycles for the row starts of
  // their job's setup in rate recovery. Eight beats hold the stream's beats
  // meanwhile, so that tready stays high.
  localparam int BEAT_FIFO_DEPTH = 8;
  localparam int BEAT_WORD_W = $bits(beat_t);
  localparam int BEAT_LOW_W = BEAT_WORD_W / 2;
  localparam int BEAT_HIGH_W = BEAT_WORD_W - BEAT_LOW_W;

  typedef status.event_e status_event_e;

  // The event enum lives in the status interface, so its code is cast here
  localparam status_event_e JOB_ERRORS_EVENT = status_event_e'(1);

  typedef enum logic [2:0] {
    SPLIT_IDLE,
    SPLIT_RUN,
    SPLIT_PAD,
    SPLIT_SKIP,
    SPLIT_DRAIN
  } split_state_e;

  // Input side
  beat_data_t                         beat_in;
  logic                               beat_fifo_ready;
  logic                               beat_ready_low;
  logic                               beat_ready_high;
  logic                               head_valid_low;
  logic                               head_valid_high;
  logic           [  BEAT_WORD_W-1:0] beat_word_in;
  logic           [  BEAT_WORD_W-1:0] beat_word_out;
  logic                               head_valid;
  logic                               head_pop;
  beat_t                              head;
  packet_credit_t                     packet_credit;
  logic                               packet_open;
  logic                               job_push;
  logic                               packet_end;
  logic                               job_end;
  queued_job_t                        job_in;
  logic                               job_head_valid;
  logic                               job_head_pop;
  queued_job_t                        job_head;

  // Splitter state
  split_state_e                       state;
  intake_job_t                        current;
  cb_t                                r;
  logic                               last_cb;
  logic           [          E_W-1:0] cb_left;
  logic           [   LANE_SEL_W-1:0] tail;
  logic                               has_tail;
  logic           [            E_W:0] before_tail;
  logic           [      CHUNK_W-1:0] chunk;
  logic           [   LANE_SEL_W-1:0] chunk_lane;
  logic           [   SLOT_SEL_W-1:0] chunk_slot;
  logic                               cur_buffer;
  logic           [   LANE_SEL_W-1:0] beat_lane;
  logic           [PACKET_BEAT_W-1:0] skip_left;

  // Splitter step
  logic           [  RUN_COUNT_W-1:0] avail;
  logic                               ends_cb;
  logic           [  RUN_COUNT_W-1:0] seg_len;
  logic           [  RUN_COUNT_W-1:0] end_pos;
  logic                               fills_slot;
  logic                               crosses;
  logic                               last_slot;
  logic                               next_touched;
  logic                               seal_current;
  logic                               seal_following;
  logic                               beat_done;
  logic                               job_done;
  logic           [  RUN_COUNT_W-1:0] last_count;
  logic                               have_data;
  logic                               permit;
  logic                               fire;
  logic                               next_high;
  logic                               start_next;
  logic                               short_event;
  logic                               in_tail;
  logic                               second_tail;
  logic                               seal_current_chunk;
  logic                               seal_following_chunk;
  logic                               seal_tail;
  logic                               next_buffer;
  logic                               next_short;
  logic           [          E_W-1:0] next_e;
  logic           [          E_W-1:0] next_before;
  logic           [  RUN_COUNT_W-1:0] next_len;
  logic                               straddle;
  logic                               beat_used;
  logic                               long_event;
  logic                               run_short;
  logic                               run_long;
  logic                               skip_short;
  logic                               skip_long;

  // Chunk store side
  segment_t                           segment;
  buffer_mask_t                       seal;
  chunk_metas_t                       seal_meta;
  buffer_mask_t                       writable;
  logic                               tail_writable;
  tail_meta_t                         meta_tail;
  chunk_meta_t                        meta_current;
  chunk_meta_t                        meta_following;
  run_word_t                          run_word;
  tail_word_t                         tail_word;

  // Map -128 to -127
  always_comb begin
    for (int lane = 0; lane < LLR_BEAT; lane++) begin
      if (llr_in.tdata[LLR_W*lane+:LLR_W] == LLR_IN_MIN) begin
        beat_in[LLR_W*lane+:LLR_W] = LLR_MIN;
      end else begin
        beat_in[LLR_W*lane+:LLR_W] = llr_in.tdata[LLR_W*lane+:LLR_W];
      end
    end
  end

  // Accept beats only for packets whose job has arrived, and none in reset
  assign packet_open   = (packet_credit != '0);
  assign llr_in.tready = rst_n && packet_open && beat_fifo_ready;
  assign packet_end    = llr_in.tvalid && llr_in.tready && llr_in.tlast;
  assign job_push      = job.valid && job.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_credit <= '0;
    end else begin
      packet_credit <= packet_credit + PACKET_CREDIT_W'(job_push) - PACKET_CREDIT_W'(packet_end);
    end
  end

  // Split the beat FIFO into two slices of bits, each within the flow's
  // limit for an array in flops. Both slices push and pop together.
  sx_fifo #(
      .WIDTH(BEAT_LOW_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo_low (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (llr_in.tvalid && packet_open),
      .in_ready (beat_ready_low),
      .in_data  (beat_word_in[BEAT_LOW_W-1:0]),
      .out_valid(head_valid_low),
      .out_ready(head_pop),
      .out_data (beat_word_out[BEAT_LOW_W-1:0]),
      .count    ()
  );

  sx_fifo #(
      .WIDTH(BEAT_HIGH_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo_high (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (llr_in.tvalid && packet_open),
      .in_ready (beat_ready_high),
      .in_data  (beat_word_in[BEAT_WORD_W-1:BEAT_LOW_W]),
      .out_valid(head_valid_high),
      .out_ready(head_pop),
      .out_data (beat_word_out[BEAT_WORD_W-1:BEAT_LOW_W]),
      .count    ()
  );

  assign beat_word_in    = {llr_in.tlast, beat_in};
  assign beat_fifo_ready = beat_ready_low && beat_ready_high;
  assign head_valid      = head_valid_low && head_valid_high;
  assign head            = beat_t'(beat_word_out);

  // Queue the job fields the splitter needs
  always_comb begin
    job_in.decode = job.decode;
    job_in.last_beat = (job.job.desc.g == '0) ? '0 :
        PACKET_BEAT_W'((job.job.desc.g - 1'b1) >> LANE_SEL_W);
    job_in.job.handle = job.job.handle;
    job_in.job.c = job.job.c;
    job_in.job.qm = job.job.desc.qm;
    job_in.job.e_low = job.job.e_low;
    job_in.job.e_high = job.job.e_high;
    job_in.job.r_high = job.job.r_high;
    job_in.job.tail_low = job.job.row_len_low[LANE_SEL_W-1:0];
    job_in.job.tail_high = job.job.row_len_high[LANE_SEL_W-1:0];
    job_in.job.partial_low = (job.job.row_len_low[LANE_SEL_W-1:0] != '0);
    job_in.job.partial_high = (job.job.row_len_high[LANE_SEL_W-1:0] != '0);
    job_in.job.short_low = (job.job.row_len_low < E_W'(LLR_BEAT));
    job_in.job.short_high = (job.job.row_len_high < E_W'(LLR_BEAT));
    job_in.job.before_low = job.job.e_low -
        E_W'(job.job.row_len_low[LANE_SEL_W-1:0]) * E_W'(job.job.desc.qm);
    job_in.job.before_high = job.job.e_high -
        E_W'(job.job.row_len_high[LANE_SEL_W-1:0]) * E_W'(job.job.desc.qm);
  end

  sx_fifo #(
      .WIDTH($bits(queued_job_t)),
      .DEPTH(JOB_FIFO_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job.valid),
      .in_ready (job.ready),
      .in_data  (job_in),
      .out_valid(job_head_valid),
      .out_ready(job_head_pop),
      .out_data (job_head),
      .count    ()
  );

  // Size the next segment
  assign avail = RUN_COUNT_W'(LLR_BEAT) - RUN_COUNT_W'(beat_lane);
  assign ends_cb = (cb_left <= E_W'(avail));
  assign seg_len = ends_cb ? RUN_COUNT_W'(cb_left) : avail;
  assign end_pos = ends_cb ? RUN_COUNT_W'(chunk_lane) + RUN_COUNT_W'(cb_left) :
      RUN_COUNT_W'(chunk_lane) + avail;
  assign fills_slot = end_pos[LANE_SEL_W];
  assign crosses = fills_slot && (end_pos[LANE_SEL_W-1:0] != '0);
  assign last_slot = (chunk_slot == SLOT_SEL_W'(current.qm - 1'b1));
  assign next_touched = crosses && last_slot;
  assign seal_current = (last_slot && fills_slot) || (ends_cb && !next_touched);
  assign seal_following = ends_cb && next_touched;
  assign beat_done = !ends_cb || (RUN_COUNT_W'(cb_left) == avail);
  assign job_done = ends_cb && last_cb;
  assign last_count = (tail == '0) ? RUN_COUNT_W'(LLR_BEAT) : RUN_COUNT_W'(tail);
  assign next_high = ((r + 1'b1) >= current.r_high);

  // Write only into buffers the emitter has finished with
  assign have_data = ((state == SPLIT_RUN) && head_valid) || (state == SPLIT_PAD);
  // Keep a partial last chunk in the tail store. Its LLRs start where no
  // more than the tail's LLRs are left, and a segment that fills the last
  // slot of the chunk before it crosses into it.
  assign in_tail = has_tail && ($signed(before_tail) <= 0);
  assign second_tail = in_tail ? crosses : has_tail && next_touched &&
      (before_tail == (E_W + 1)'(RUN_COUNT_W'(LLR_BEAT) - RUN_COUNT_W'(chunk_lane)));
  assign seal_current_chunk = seal_current && !in_tail;
  assign seal_following_chunk = seal_following && !second_tail;
  assign seal_tail = ends_cb && has_tail;
  assign next_buffer = cur_buffer ^ seal_current_chunk ^ seal_following_chunk;

  // Start the next code block in the same cycle when the rest of the beat
  // fits its first chunk and a chunk buffer is free for it
  assign next_e = next_high ? current.e_high : current.e_low;
  assign next_before = next_high ? current.before_high : current.before_low;
  assign next_short = next_high ? current.short_high : current.short_low;

  // Size the start of the next code block from the registers alone, since it
  // is used only where the segment ends the code block
  assign next_len = avail - RUN_COUNT_W'(cb_left);
  assign straddle = (state == SPLIT_RUN) && ends_cb && !beat_done && !last_cb && !next_short &&
      !(!in_tail && next_touched && !second_tail) && writable[next_buffer];
  assign beat_used = beat_done || straddle;

  assign permit = (in_tail ? tail_writable : writable[cur_buffer]) &&
      (!next_touched || (second_tail ? tail_writable : writable[!cur_buffer]));
  assign fire = have_data && permit;

  // Pick up the next job at the end of a packet
  always_comb begin
    start_next = 1'b0;
    case (state)
      SPLIT_IDLE:  start_next = 1'b1;
      SPLIT_RUN:   start_next = fire && job_done && head.last;
      SPLIT_PAD:   start_next = fire && job_done;
      SPLIT_SKIP:  start_next = head_valid && head.last;
      SPLIT_DRAIN: start_next = head_valid && head.last;
      default:     start_next = 1'b0;
    endcase
  end

  assign job_head_pop = start_next && job_head_valid;

  always_comb begin
    head_pop = 1'b0;
    if (state == SPLIT_RUN) begin
      head_pop = fire && (beat_used || job_done);
    end else if ((state == SPLIT_SKIP) || (state == SPLIT_DRAIN)) begin
      head_pop = head_valid;
    end
  end

  // Flag short and long packets. A job that is not decoded counts its beats
  // against max(1, ceil(G / 64)), since no code block length applies to it.
  assign run_short   = (state == SPLIT_RUN) && fire && !job_done && beat_used && head.last;
  assign run_long    = (state == SPLIT_RUN) && fire && job_done && !head.last;
  assign skip_short  = (state == SPLIT_SKIP) && head_valid && head.last && (skip_left != '0);
  assign skip_long   = (state == SPLIT_SKIP) && head_valid && !head.last && (skip_left == '0);
  assign short_event = run_short || skip_short;
  assign long_event  = run_long || skip_long;

  // Step through each packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SPLIT_IDLE;
    end else if (job_head_pop) begin
      state <= job_head.decode ? SPLIT_RUN : SPLIT_SKIP;
    end else if (start_next) begin
      state <= SPLIT_IDLE;
    end else if (long_event) begin
      state <= SPLIT_DRAIN;
    end else if (run_short) begin
      state <= SPLIT_PAD;
    end
  end

  // Count down the beats of a packet that is skipped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_left <= '0;
    end else if (job_head_pop) begin
      skip_left <= job_head.last_beat;
    end else if ((state == SPLIT_SKIP) && head_valid) begin
      skip_left <= skip_left - 1'b1;
    end
  end

  // Toggle the chunk buffer on every seal
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_buffer <= 1'b0;
    end else if (fire) begin
      cur_buffer <= next_buffer;
    end
  end

  // Hold the job fields
  always_ff @(posedge clk) begin
    if (job_head_pop) begin
      current <= job_head.job;
    end
  end

  // Advance through code blocks, chunks and beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r           <= '0;
      last_cb     <= 1'b0;
      cb_left     <= '0;
      tail        <= '0;
      has_tail    <= 1'b0;
      before_tail <= '0;
      chunk       <= '0;
      chunk_lane  <= '0;
      chunk_slot  <= '0;
      beat_lane   <= '0;
    end else if (job_head_pop) begin
      r <= '0;
      last_cb <= (job_head.job.c == cb_t'(1));
      cb_left <= (job_head.job.r_high == '0) ? job_head.job.e_high : job_head.job.e_low;
      tail <= (job_head.job.r_high == '0) ? job_head.job.tail_high : job_head.job.tail_low;
      has_tail <= (job_head.job.r_high == '0) ? job_head.job.partial_high : job_head.job.partial_low;
      before_tail <= (E_W + 1)'((job_head.job.r_high == '0) ? job_head.job.before_high :
                                 job_head.job.before_low);
      chunk <= '0;
      chunk_lane <= '0;
      chunk_slot <= '0;
      beat_lane <= '0;
    end else if (fire) begin
      if (ends_cb) begin
        r          <= r + 1'b1;
        last_cb    <= ((r + 1'b1) == (current.c - 1'b1));
        tail       <= next_high ? current.tail_high : current.tail_low;
        has_tail   <= next_high ? current.partial_high : current.partial_low;
        chunk      <= '0;
        chunk_slot <= '0;
        if (straddle) begin
          cb_left     <= next_e - E_W'(next_len);
          before_tail <= (E_W + 1)'(next_before - E_W'(next_len));
          chunk_lane  <= next_len[LANE_SEL_W-1:0];
        end else begin
          cb_left     <= next_e;
          before_tail <= (E_W + 1)'(next_before);
          chunk_lane  <= '0;
        end
      end else begin
        cb_left    <= cb_left - E_W'(seg_len);
        before_tail <= before_tail - (E_W + 1)'(seg_len);
        chunk_lane <= end_pos[LANE_SEL_W-1:0];
        if (fills_slot) begin
          if (last_slot) begin
            chunk_slot <= '0;
            chunk      <= chunk + 1'b1;
          end else begin
            chunk_slot <= chunk_slot + 1'b1;
          end
        end
      end
      beat_lane <= straddle ? '0 : beat_lane + seg_len[LANE_SEL_W-1:0];
    end
  end

  // Describe the segment and the chunks it seals
  always_comb begin
    segment.data          = (state == SPLIT_PAD) ? '0 : head.data;
    segment.rotate        = beat_lane - chunk_lane;
    segment.first_buffer  = cur_buffer;
    segment.first_slot    = chunk_slot;
    segment.first_lane    = chunk_lane;
    segment.first_end     = fills_slot ? RUN_COUNT_W'(LLR_BEAT) : end_pos;
    segment.second        = crosses;
    segment.second_buffer = last_slot ? !cur_buffer : cur_buffer;
    segment.second_slot   = last_slot ? '0 : chunk_slot + 1'b1;
    segment.second_end    = end_pos[LANE_SEL_W-1:0];
    segment.first_tail    = in_tail;
    segment.second_tail   = second_tail;
    segment.next          = straddle;
    segment.next_buffer   = next_buffer;
    segment.next_rotate   = beat_lane + cb_left[LANE_SEL_W-1:0];
    segment.next_end      = next_len[LANE_SEL_W-1:0];
  end

  always_comb begin
    meta_current.tag.handle  = current.handle;
    meta_current.tag.r       = r;
    meta_current.tag.last_cb = last_cb;
    meta_current.qm          = current.qm;
    meta_current.chunk       = chunk;
    meta_current.count       = (ends_cb && !next_touched) ? last_count : RUN_COUNT_W'(LLR_BEAT);
    meta_current.last        = ends_cb && !next_touched;

    meta_following           = meta_current;
    meta_following.chunk     = chunk + 1'b1;
    meta_following.count     = last_count;
    meta_following.last      = 1'b1;

    meta_tail.tag            = meta_current.tag;
    meta_tail.first          = in_tail && (chunk == '0);
    meta_tail.qm             = current.qm;
    meta_tail.count          = last_count;
  end

  always_comb begin
    for (int buffer = 0; buffer < CHUNK_BUFFERS; buffer++) begin
      if (cur_buffer == 1'(buffer)) begin
        seal[buffer]      = fire && seal_current_chunk;
        seal_meta[buffer] = meta_current;
      end else begin
        seal[buffer]      = fire && seal_following_chunk;
        seal_meta[buffer] = meta_following;
      end
    end
  end

  sx_intake_chunks u_chunks (
      .clk           (clk),
      .rst_n         (rst_n),
      .segment_valid (fire),
      .segment       (segment),
      .seal          (seal),
      .seal_meta     (seal_meta),
      .tail_seal     (fire && seal_tail),
      .tail_seal_meta(meta_tail),
      .writable      (writable),
      .tail_writable (tail_writable),
      .run_valid     (runs.valid),
      .run_ready     (runs.ready),
      .run_word      (run_word),
      .tail_valid    (runs.tail_valid),
      .tail_ready    (runs.tail_ready),
      .tail_word     (tail_word)
  );

  assign runs.tag        = run_word.tag;
  assign runs.row        = run_word.row;
  assign runs.j_start    = run_word.j_start;
  assign runs.count      = run_word.count;
  assign runs.llr        = run_word.llr;
  assign runs.last_of_cb = run_word.last_of_cb;
  assign runs.tail_tag   = tail_word.tag;
  assign runs.tail_first = tail_word.first;
  assign runs.tail_row   = tail_word.row;
  assign runs.tail_last  = tail_word.last;
  assign runs.tail_count = tail_word.count;
  assign runs.tail_llr   = tail_word.llr;

  // Report packet length errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.valid <= 1'b0;
    end else begin
      status.valid <= short_event || long_event;
    end
  end

  always_ff @(posedge clk) begin
    if (short_event || long_event) begin
      status.handle <= current.handle;
      status.errors <= '{length_short: short_event, length_long: long_event, default: 1'b0};
    end
  end

  // Report each job once its whole packet has been taken, so that the front
  // end keeps the handle in use while the packet of a cancelled or rejected
  // job still streams in
  assign job_end = start_next && (state != SPLIT_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet.valid <= 1'b0;
    end else begin
      packet.valid <= job_end;
    end
  end

  always_ff @(posedge clk) begin
    if (job_end) begin
      packet.handle <= current.handle;
    end
  end

  assign status.kind       = JOB_ERRORS_EVENT;
  assign status.r          = '0;
  assign status.cb_ok      = 1'b0;
  assign status.iterations = '0;

endmodule
