// Combine pass

module sx_harq_pass
  import sx_pkg::*;
  import sx_harq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input pass_plan_t plans[PLANS],

    // Oldest slot buffer
    input  logic                        head_valid,
    input  item_t                       head_item,
    input  logic                        head_error,
    input  logic  [     SLOT_BUF_W-1:0] head_slot,
    input  logic  [     AXI_ADDR_W-1:0] head_addr,
    output logic                        head_pop,
    output logic                        slot_rd_en,
    output logic  [SLOT_RAM_ADDR_W-1:0] slot_rd_addr,
    input  beat_t                       slot_rd_data,

    sx_ibuf_if.reader ibuf,

    // Writes to the soft buffer
    output logic    aw_push,
    input  logic    aw_room,
    output aw_req_t aw_req,
    output logic    w_valid,
    input  logic    w_ready,
    output beat_t   w_data,
    output logic    w_last,

    // Beats for the column staging
    output logic        st_valid,
    input  logic        st_ready,
    output stage_beat_t st_beat
);

  localparam int OUT_DEPTH = 6;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int LANE_LIMIT_W = BEAT_SHIFT + 1;

  // Beat as it leaves the combine pass
  typedef struct packed {
    logic        wr;
    logic        bank;
    logic        w_last;
    stage_meta_t meta;
  } out_info_t;

  // Beat while the intake word is read
  typedef struct packed {
    logic      stored;
    logic      fresh;
    logic      release_buffer;
    logic      buffer;
    out_info_t out;
  } add_info_t;

  // Beat while the stored word is read
  typedef struct packed {
    logic [LANE_LIMIT_W-1:0] ncb_limit;
    logic [LANE_LIMIT_W-1:0] fill_from;
    logic [LANE_LIMIT_W-1:0] fill_to;
    add_info_t               add;
  } beat_info_t;

  logic                         live;

  logic                         live_q;
  pass_plan_t                   plan;
  logic       [     BEAT_W-1:0] beat;
  logic       [       BEAT_W:0] beats;
  logic                         last_beat;
  logic                         beat_write;
  logic                         beat_bank;
  pos_t                         position;
  logic                         cb_open;
  logic                         buffer;
  logic                         need_buffer;
  logic                         use_buffer;
  logic                         credit_w;
  logic                         credit_st;
  logic                         issue;
  beat_info_t                   info_p0;

  // Pipeline
  logic                         valid_p1;
  logic                         valid_p2;
  logic                         valid_p3;
  beat_info_t                   info_p1;
  add_info_t                    info_p2;
  out_info_t                    info_p3;
  beat_t                        stored_p2;
  logic       [   LLR_BEAT-1:0] ncb_mask_p2;
  logic       [   LLR_BEAT-1:0] fill_mask_p2;
  beat_t                        ddr_p3;
  beat_t                        bank_p3;
  beat_t                        ddr_next;
  beat_t                        bank_next;

  // Output queues and their credits
  logic       [OUT_COUNT_W-1:0] w_count;
  logic       [OUT_COUNT_W-1:0] st_count;
  logic       [OUT_COUNT_W-1:0] w_flight;
  logic       [OUT_COUNT_W-1:0] st_flight;
  logic                         w_push;
  logic                         st_push;
  logic                         unused_w_in_ready;
  logic                         unused_st_in_ready;
  logic       [$bits(beat_t):0] w_entry;

  // Offer and take nothing while in reset, from its first cycle on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign live = rst_n && live_q;

  // Current beat of the oldest slot buffer
  assign plan = plans[head_item.plan];
  assign beats = head_item.bank_beats;
  assign last_beat = ((BEAT_W + 1)'(beat) == beats - 1'b1);
  assign beat_write = head_item.wr && ((BEAT_W + 1)'(beat) < head_item.sb_beats);
  assign beat_bank = ((BEAT_W + 1)'(beat) < head_item.bank_beats);
  assign position = pos_t'({head_item.burst, beat, BEAT_SHIFT'(0)});

  // Intake buffer of the code block
  assign need_buffer = head_item.cb_first && (beat == '0) && !cb_open;
  assign ibuf.full_ready = live && head_valid && need_buffer && issue_ok();
  assign use_buffer = need_buffer ? ibuf.full_buffer : buffer;

  assign credit_w = (w_count + w_flight) < OUT_COUNT_W'(OUT_DEPTH);
  assign credit_st = (st_count + st_flight) < OUT_COUNT_W'(OUT_DEPTH);

  function automatic logic issue_ok();
    return (!beat_write || credit_w) && (!beat_bank || credit_st) &&
        (!(head_item.wr && (beat == '0)) || aw_room);
  endfunction

  assign issue = live && head_valid && issue_ok() && (!need_buffer || ibuf.full_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
      cb_open <= 1'b0;
      buffer <= 1'b0;
    end else if (issue) begin
      beat <= last_beat ? '0 : beat + 1'b1;
      if (need_buffer) begin
        cb_open <= 1'b1;
        buffer  <= ibuf.full_buffer;
      end
      if (last_beat && head_item.cb_last) begin
        cb_open <= 1'b0;
      end
    end
  end

  assign head_pop = issue && last_beat;

  // Read the stored beat and the new one
  assign slot_rd_en = issue && head_item.rd;
  assign slot_rd_addr = {head_slot, beat};
  assign ibuf.rd_en = issue && (position < plan.ncb);
  assign ibuf.rd_buffer = use_buffer;
  assign ibuf.rd_word = IBUF_ADDR_W'(position >> BEAT_SHIFT);

  // Start the write burst
  assign aw_push = issue && head_item.wr && (beat == '0);
  assign aw_req = '{
          addr: head_addr,
          len: BEAT_W'(head_item.sb_beats - 1'b1),
          track: head_item.track,
          job_last: head_item.wr_job_last
      };

  // Lane limits within the beat
  function automatic logic [LANE_LIMIT_W-1:0] lane_limit(pos_t bound, pos_t start);
    if (bound <= start) begin
      return '0;
    end
    if (bound - start >= pos_t'(LLR_BEAT)) begin
      return LANE_LIMIT_W'(LLR_BEAT);
    end
    return LANE_LIMIT_W'(bound - start);
  endfunction

  always_comb begin
    info_p0 = '0;
    info_p0.add.stored = head_item.rd && !head_error;
    info_p0.ncb_limit = lane_limit(plan.ncb, position);
    info_p0.fill_from = lane_limit(plan.fill_lo, position);
    info_p0.fill_to = lane_limit(plan.fill_hi, position);
    info_p0.add.fresh = (position < plan.ncb);
    info_p0.add.release_buffer = last_beat && head_item.cb_last;
    info_p0.add.buffer = use_buffer;
    info_p0.add.out.wr = beat_write;
    info_p0.add.out.bank = beat_bank;
    info_p0.add.out.w_last = ((BEAT_W + 1)'(beat) == head_item.sb_beats - 1'b1);
    info_p0.add.out.meta.plan = head_item.plan;
    info_p0.add.out.meta.r = head_item.r;
    info_p0.add.out.meta.seg_start = (beat == '0);
    info_p0.add.out.meta.col = plan.burst_col[head_item.burst];
    info_p0.add.out.meta.lane = plan.burst_lane[head_item.burst];
    info_p0.add.out.meta.gap_after = !(((BEAT_W + 1)'(beat) + 1'b1 < head_item.bank_beats) ||
        ((beat == BEAT_W'(BURST_BEATS - 1)) && head_item.next_walk));
    info_p0.add.out.meta.cb_first = head_item.cb_first && (beat == '0);
    info_p0.add.out.meta.cb_last = head_item.cb_last &&
        ((BEAT_W + 1)'(beat) == head_item.bank_beats - 1'b1);
    info_p0.add.out.meta.job_last = head_item.job_last &&
        ((BEAT_W + 1)'(beat) == head_item.bank_beats - 1'b1);
  end

  // Pipeline valid bits and credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_p1  <= 1'b0;
      valid_p2  <= 1'b0;
      valid_p3  <= 1'b0;
      w_flight  <= '0;
      st_flight <= '0;
    end else begin
      valid_p1  <= issue;
      valid_p2  <= valid_p1;
      valid_p3  <= valid_p2;
      w_flight  <= w_flight + OUT_COUNT_W'(issue && beat_write) - OUT_COUNT_W'(w_push);
      st_flight <= st_flight + OUT_COUNT_W'(issue && beat_bank) - OUT_COUNT_W'(st_push);
    end
  end

  always_ff @(posedge clk) begin
    info_p1 <= info_p0;
    info_p2 <= info_p1.add;
    info_p3 <= info_p2.out;
  end

  // Build the lane masks
  always_ff @(posedge clk) begin
    for (int i = 0; i < LLR_BEAT; i++) begin
      ncb_mask_p2[i] <= (LANE_LIMIT_W'(i) < info_p1.ncb_limit);
      fill_mask_p2[i] <= (LANE_LIMIT_W'(i) >= info_p1.fill_from) &&
          (LANE_LIMIT_W'(i) < info_p1.fill_to);
    end
  end

  // Take the stored beat. The slot RAM registers its read request beside
  // its macros, so the beat arrives with the intake word and is added
  // without a register of its own.
  assign stored_p2 = info_p2.stored ? slot_rd_data : '0;

  // Add with saturation and force fillers
  function automatic llr_t add_sat(llr_t a, llr_t b);
    logic signed [LLR_W:0] sum;
    sum = (LLR_W + 1)'(a) + (LLR_W + 1)'(b);
    if (sum > (LLR_W + 1)'(LLR_MAX)) begin
      return LLR_MAX;
    end
    if (sum < (LLR_W + 1)'(LLR_MIN)) begin
      return LLR_MIN;
    end
    return llr_t'(sum);
  endfunction

  always_comb begin
    for (int i = 0; i < LLR_BEAT; i++) begin
      llr_t fresh;
      fresh = info_p2.fresh ? llr_t'(ibuf.rd_data[i]) : '0;
      if (!ncb_mask_p2[i]) begin
        ddr_next[i] = '0;
      end else if (fill_mask_p2[i]) begin
        ddr_next[i] = LLR_FILLER;
      end else begin
        ddr_next[i] = add_sat(llr_t'(stored_p2[i]), fresh);
      end
      bank_next[i] = fill_mask_p2[i] ? LLR_FILLER : ddr_next[i];
    end
  end

  always_ff @(posedge clk) begin
    ddr_p3  <= ddr_next;
    bank_p3 <= bank_next;
  end

  // Release the intake buffer once its last word is back
  assign ibuf.release_valid = live && valid_p2 && info_p2.release_buffer;
  assign ibuf.release_buffer = info_p2.buffer;

  // Queue the beat for the write channel and the column staging
  assign w_push = valid_p3 && info_p3.wr;
  assign st_push = valid_p3 && info_p3.bank;

  sx_fifo #(
      .WIDTH($bits(beat_t) + 1),
      .DEPTH(OUT_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (unused_w_in_ready),
      .in_data  ({info_p3.w_last, ddr_p3}),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data (w_entry),
      .count    (w_count)
  );

  assign w_last = w_entry[$bits(beat_t)];
  assign w_data = w_entry[$bits(beat_t)-1:0];

  stage_beat_t st_in;

  assign st_in = '{meta: info_p3.meta, data: bank_p3};

  sx_fifo #(
      .WIDTH($bits(stage_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_st_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (st_push),
      .in_ready (unused_st_in_ready),
      .in_data  (st_in),
      .out_valid(st_valid),
      .out_ready(st_ready),
      .out_data (st_beat),
      .count    (st_count)
  );

endmodule
