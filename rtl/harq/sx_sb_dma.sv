// Soft-buffer DMA and slot buffer

module sx_sb_dma
  import sx_pkg::*;
  import sx_harq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sx_axi_if.manager sb,

    // Plans, walked in job order
    input walk_plan_t             plans     [PLANS],
    input logic       [PLANS-1:0] plan_valid,

    // Drain tracker allocation by the planner
    input  logic                  track_valid,
    output logic                  track_ready,
    output logic    [TRACK_W-1:0] track_index,
    input  handle_t               track_handle,
    input  epoch_t                track_epoch,
    input  slot_t                 track_slot,

    // Oldest reserved slot buffer, for the combine pass
    output logic                        head_valid,
    output item_t                       head_item,
    output logic                        head_error,
    output logic  [     SLOT_BUF_W-1:0] head_slot,
    output logic  [     AXI_ADDR_W-1:0] head_addr,
    input  logic                        head_pop,
    input  logic                        slot_rd_en,
    input  logic  [SLOT_RAM_ADDR_W-1:0] slot_rd_addr,
    output beat_t                       slot_rd_data,

    // Writes from the combine pass
    input  logic    aw_push,
    output logic    aw_room,
    input  aw_req_t aw_req,
    input  logic    w_valid,
    output logic    w_ready,
    input  beat_t   w_data,
    input  logic    w_last,

    // Job completion and errors
           sx_drain_if.reporter  drain,
           sx_status_if.reporter status,
    output logic                 ctx_wr_err_valid,
    output slot_t                ctx_wr_err_slot,

    // Write error flag of the pending half a job reads in place
    output slot_t ctx_flag_slot,
    input  logic  ctx_flag_wr_err
);

  localparam int SLOTS_BUF = SB_SLOT_BUFFERS;
  localparam int IDS = SB_READS_OUT;
  localparam int RING_COUNT_W = $clog2(SLOTS_BUF + 1);
  localparam int TRACK_COUNT_W = $clog2(TRACKS + 1);
  localparam int OUT_W = $clog2(WRITES_OUT_MAX + 1);
  localparam int AW_DEPTH = 4;
  localparam int EVENT_DEPTH = 4;
  localparam int EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int HIGH_W = AXI_ADDR_W - 15;
  localparam int HIGH_LOW_W = 13;
  localparam logic [1:0] JOB_ERRORS_CODE = 2'd1;
  localparam int SLOT_ROW_DEPTH = 128;
  localparam int SLOT_ROW_ADDR_W = $clog2(SLOT_ROW_DEPTH);
  localparam int SLOT_ROWS = SLOT_RAM_DEPTH / SLOT_ROW_DEPTH;
  localparam int SLOT_ROW_SEL_W = SLOT_RAM_ADDR_W - SLOT_ROW_ADDR_W;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_GATE,
    WALK_SHIFT,
    WALK_ADD_LOW,
    WALK_ADD_HIGH,
    WALK_INC,
    WALK_ITEMS
  } walk_state_e;

  logic                                 live;

  logic                                 live_q;

  // Drain tracker
  logic        [            TRACKS-1:0] trk_valid;
  handle_t                              trk_handle             [   TRACKS];
  epoch_t                               trk_epoch              [   TRACKS];
  slot_t                                trk_slot               [   TRACKS];
  logic        [             OUT_W-1:0] trk_writes             [   TRACKS];
  logic        [            TRACKS-1:0] trk_aw_done;
  logic        [            TRACKS-1:0] trk_rd_err;
  logic        [            TRACKS-1:0] trk_wr_err;
  logic        [           TRACK_W-1:0] trk_head;
  logic        [           TRACK_W-1:0] trk_tail;
  logic        [     TRACK_COUNT_W-1:0] trk_count;
  logic                                 trk_drain;
  logic        [             OUT_W-1:0] writes_out;

  // Walker
  walk_state_e                          walk_state;
  logic        [            PLAN_W-1:0] walk_plan;
  logic        [             PLANS-1:0] walked;
  walk_plan_t                           plan;
  cb_t                                  walk_r;
  logic        [           BURST_W-1:0] cursor;
  logic                                 cb_first;
  logic        [            HIGH_W-1:0] cb_offset;
  logic        [            HIGH_W-1:0] rd_high;
  logic        [            HIGH_W-1:0] wr_high;
  logic        [            HIGH_W-1:0] rd_high_inc;
  logic        [            HIGH_W-1:0] wr_high_inc;
  logic                                 rd_carry;
  logic                                 wr_carry;
  burst_mask_t                          remaining;
  burst_mask_t                          later;
  logic        [           BURST_W-1:0] burst;
  logic                                 burst_found;
  logic                                 cb_done;
  logic                                 gate_open;
  logic                                 gate_pass;
  logic                                 inherit;
  logic                                 inherit_push;
  logic                                 erase;
  logic                                 id_free;
  logic        [          AXI_ID_W-1:0] id_pick;
  item_t                                item;
  logic        [        AXI_ADDR_W-1:0] item_rd_addr;
  logic        [        AXI_ADDR_W-1:0] item_wr_addr;
  logic                                 issue;
  logic                                 ar_load;
  pos_t                                 bank_left;
  pos_t                                 sb_left;

  // Ring of slot buffers
  item_t                                ring_item              [SLOTS_BUF];
  logic        [        AXI_ADDR_W-1:0] ring_addr              [SLOTS_BUF];
  logic        [         SLOTS_BUF-1:0] ring_ready;
  logic        [         SLOTS_BUF-1:0] ring_err;
  logic        [        SLOT_BUF_W-1:0] ring_head;
  logic        [        SLOT_BUF_W-1:0] ring_tail;
  logic        [      RING_COUNT_W-1:0] ring_count;

  // Reads in flight
  logic        [               IDS-1:0] id_busy;
  logic        [        SLOT_BUF_W-1:0] id_slot                [      IDS];
  logic        [           TRACK_W-1:0] id_track               [      IDS];
  logic        [            BEAT_W-1:0] id_beat                [      IDS];
  logic                                 ar_valid;
  logic        [          AXI_ID_W-1:0] ar_id;
  logic        [        AXI_ADDR_W-1:0] ar_addr;
  logic        [            BEAT_W-1:0] ar_len;

  // Registered read data
  logic                                 r_valid;
  logic        [          AXI_ID_W-1:0] r_id;
  beat_t                                r_data;
  logic                                 r_err;
  logic                                 r_last;
  logic        [        SLOT_BUF_W-1:0] r_slot;
  logic        [           TRACK_W-1:0] r_track;
  logic                                 r_fire;
  logic        [   SLOT_RAM_ADDR_W-1:0] land_addr;

  // Slot RAM rows
  logic        [         SLOT_ROWS-1:0] row_rd_en;
  logic        [         SLOT_ROWS-1:0] row_wr_en;
  logic        [         SLOT_ROWS-1:0] row_rd_sel;
  beat_t                                row_rd_data            [SLOT_ROWS];

  // Writes
  logic                                 aw_valid;
  aw_req_t                              aw_head;
  logic                                 aw_fire;
  logic        [$clog2(AW_DEPTH+1)-1:0] unused_aw_count;
  logic                                 b_fire;
  logic                                 b_err;

  // Error events
  logic                                 rd_evt_push;
  logic                                 rd_evt_valid;
  logic                                 rd_evt_pop;
  handle_t                              rd_evt_in;
  handle_t                              rd_evt_out;
  logic        [     EVENT_COUNT_W-1:0] rd_evt_count;
  logic                                 unused_rd_evt_in_ready;
  logic                                 wr_evt_push;
  logic                                 wr_evt_b_push;
  logic                                 wr_evt_valid;
  logic                                 wr_evt_pop;
  logic                                 wr_evt_in_ready;
  handle_t                              wr_evt_in;
  handle_t                              wr_evt_out;
  logic        [     EVENT_COUNT_W-1:0] unused_wr_evt_count;

  // Offer and take nothing while in reset, from its first cycle on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign live = rst_n && live_q;

  // ---------------------------------------------------------------------------
  // Drain tracker

  assign track_ready = live && (trk_count != TRACK_COUNT_W'(TRACKS));
  assign track_index = trk_tail;
  assign trk_drain = trk_valid[trk_head] && trk_aw_done[trk_head] && (trk_writes[trk_head] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk_valid <= '0;
      trk_aw_done <= '0;
      trk_rd_err <= '0;
      trk_wr_err <= '0;
      trk_head <= '0;
      trk_tail <= '0;
      trk_count <= '0;
      writes_out <= '0;
      for (int t = 0; t < TRACKS; t++) begin
        trk_writes[t] <= '0;
        trk_handle[t] <= '0;
        trk_epoch[t]  <= '0;
        trk_slot[t]   <= '0;
      end
    end else begin
      // Allocate
      if (track_valid && track_ready) begin
        trk_valid[trk_tail] <= 1'b1;
        trk_handle[trk_tail] <= track_handle;
        trk_epoch[trk_tail] <= track_epoch;
        trk_slot[trk_tail] <= track_slot;
        trk_aw_done[trk_tail] <= 1'b0;
        trk_rd_err[trk_tail] <= 1'b0;
        trk_wr_err[trk_tail] <= 1'b0;
        trk_tail <= trk_tail + 1'b1;
      end

      // Count writes in flight
      for (int t = 0; t < TRACKS; t++) begin
        logic up;
        logic down;
        up   = aw_fire && (aw_head.track == TRACK_W'(t));
        down = b_fire && (trk_head == TRACK_W'(t));
        trk_writes[t] <= trk_writes[t] + OUT_W'(up) - OUT_W'(down);
        if (up && aw_head.job_last) begin
          trk_aw_done[t] <= 1'b1;
        end
      end
      writes_out <= writes_out + OUT_W'(aw_fire) - OUT_W'(b_fire);

      // Errors
      if (r_valid && r_err) begin
        trk_rd_err[r_track] <= 1'b1;
      end
      if (b_fire && b_err) begin
        trk_wr_err[trk_head] <= 1'b1;
      end
      if (inherit_push) begin
        trk_wr_err[plan.track] <= 1'b1;
      end

      // Drain the oldest job
      if (trk_drain) begin
        trk_valid[trk_head] <= 1'b0;
        trk_head <= trk_head + 1'b1;
      end
      trk_count <= trk_count + TRACK_COUNT_W'(track_valid && track_ready) -
          TRACK_COUNT_W'(trk_drain);
    end
  end

  assign drain.valid  = live && trk_drain;
  assign drain.handle = trk_handle[trk_head];
  assign drain.epoch  = trk_epoch[trk_head];

  // A read waits for every write of an older job to the same slot
  always_comb begin
    logic [TRACK_W-1:0] own_age;
    own_age   = plan.track - trk_head;
    gate_open = 1'b1;
    for (int t = 0; t < TRACKS; t++) begin
      logic [TRACK_W-1:0] age;
      age = TRACK_W'(t) - trk_head;
      if (trk_valid[t] && (age < own_age) && (trk_slot[t] == plan.slot)) begin
        gate_open = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walker

  assign plan = plans[walk_plan];

  // Find the next burst of the code block
  always_comb begin
    remaining = plan.walk & ~((burst_mask_t'(1) << cursor) - burst_mask_t'(1));
    burst = '0;
    burst_found = 1'b0;
    for (int b = BURSTS - 1; b >= 0; b--) begin
      if (remaining[b]) begin
        burst = BURST_W'(b);
        burst_found = 1'b1;
      end
    end
    later = remaining & ~(burst_mask_t'(1) << burst);
  end

  assign cb_done   = (later == '0);
  assign bank_left = plan.extent - pos_t'({burst, BURST_SHIFT'(0)});
  assign sb_left   = plan.ncb - pos_t'({burst, BURST_SHIFT'(0)});

  always_comb begin
    item = '0;
    item.plan = walk_plan;
    item.track = plan.track;
    item.r = walk_r;
    item.burst = burst;
    item.rd = plan.rd[burst] && !erase;
    item.wr = plan.wr[burst];
    if (bank_left >= pos_t'(BURST_BEATS * LLR_BEAT)) begin
      item.bank_beats = (BEAT_W + 1)'(BURST_BEATS);
    end else begin
      item.bank_beats = (BEAT_W + 1)'((bank_left + pos_t'(LLR_BEAT - 1)) >> BEAT_SHIFT);
    end

    // End the soft-buffer burst at the beat that holds position Ncb - 1
    if (sb_left >= pos_t'(BURST_BEATS * LLR_BEAT)) begin
      item.sb_beats = (BEAT_W + 1)'(BURST_BEATS);
    end else begin
      item.sb_beats = (BEAT_W + 1)'((sb_left + pos_t'(LLR_BEAT - 1)) >> BEAT_SHIFT);
    end
    item.next_walk = (int'(burst) < BURSTS - 1) && plan.walk[burst+1];
    item.cb_first = cb_first;
    item.cb_last = cb_done;
    item.job_last = cb_done && (walk_r == plan.c - 1'b1);
    item.wr_job_last = plan.wr[burst] && (walk_r == plan.c - 1'b1) &&
        ((plan.wr & ~((burst_mask_t'(2) << burst) - burst_mask_t'(1))) == '0);
  end

  // Compose the burst addresses from the code-block base
  always_comb begin
    logic [5:0] rd_low;
    logic [5:0] wr_low;
    rd_low = 6'(plan.rd_base[14:10]) + 6'(burst);
    wr_low = 6'(plan.wr_base[14:10]) + 6'(burst);
    item_rd_addr = {rd_low[5] ? rd_high_inc : rd_high, rd_low[4:0], 10'b0};
    item_wr_addr = {wr_low[5] ? wr_high_inc : wr_high, wr_low[4:0], 10'b0};
  end

  // Free read ID
  always_comb begin
    id_free = 1'b0;
    id_pick = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_free = 1'b1;
        id_pick = AXI_ID_W'(i);
      end
    end
  end

  assign ar_load = !ar_valid || sb.arready;
  assign issue = (walk_state == WALK_ITEMS) && burst_found &&
      (ring_count != RING_COUNT_W'(SLOTS_BUF)) &&
      (!item.rd || (gate_open && id_free && ar_load));

  // A plan is walked once, and stays walked until the column staging frees it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walked <= '0;
    end else begin
      for (int p = 0; p < PLANS; p++) begin
        if (!plan_valid[p]) begin
          walked[p] <= 1'b0;
        end else if (issue && item.job_last && (walk_plan == PLAN_W'(p))) begin
          walked[p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_state <= WALK_IDLE;
      walk_plan <= '0;
      walk_r <= '0;
      cursor <= '0;
      cb_first <= 1'b0;
    end else begin
      case (walk_state)
        WALK_IDLE: begin
          if (plan_valid[walk_plan] && !walked[walk_plan] && live) begin
            walk_state <= WALK_GATE;
            walk_r <= '0;
          end
        end
        WALK_GATE: begin
          if (gate_pass) begin
            walk_state <= WALK_SHIFT;
          end
        end
        WALK_SHIFT: walk_state <= WALK_ADD_LOW;
        WALK_ADD_LOW: walk_state <= WALK_ADD_HIGH;
        WALK_ADD_HIGH: walk_state <= WALK_INC;
        WALK_INC: begin
          walk_state <= WALK_ITEMS;
          cursor <= '0;
          cb_first <= 1'b1;
        end
        default: begin
          if (issue) begin
            cb_first <= 1'b0;
            cursor   <= burst + 1'b1;
            if (cb_done) begin
              if (item.job_last) begin
                walk_state <= WALK_IDLE;
                walk_plan  <= walk_plan + 1'b1;
              end else begin
                walk_state <= WALK_SHIFT;
                walk_r <= walk_r + 1'b1;
              end
            end
          end
        end
      endcase
    end
  end

  // A job that reads a pending half in place waits for the earlier writes to
  // that half. If one of them failed, the stored values are not trusted: the
  // job reads nothing and reports the write error itself.
  assign ctx_flag_slot = plan.slot;
  assign inherit = plan.in_place && ctx_flag_wr_err;
  assign inherit_push = (walk_state == WALK_GATE) && gate_open && inherit &&
      !wr_evt_b_push && wr_evt_in_ready;
  assign gate_pass = (walk_state == WALK_GATE) &&
      (!plan.in_place || (gate_open && (!inherit || inherit_push)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      erase <= 1'b0;
    end else if (gate_pass) begin
      erase <= inherit;
    end
  end

  // Base of the code block in both halves, above the burst offset
  always_ff @(posedge clk) begin
    case (walk_state)
      WALK_SHIFT: begin
        cb_offset <= HIGH_W'(AXI_ADDR_W'(walk_r) << plan.cb_shift >> 15);
      end
      WALK_ADD_LOW: begin
        {rd_carry, rd_high[HIGH_LOW_W-1:0]} <= plan.rd_base[15+:HIGH_LOW_W] +
            cb_offset[HIGH_LOW_W-1:0];
        {wr_carry, wr_high[HIGH_LOW_W-1:0]} <= plan.wr_base[15+:HIGH_LOW_W] +
            cb_offset[HIGH_LOW_W-1:0];
      end
      WALK_ADD_HIGH: begin
        rd_high[HIGH_W-1:HIGH_LOW_W] <= plan.rd_base[AXI_ADDR_W-1:15+HIGH_LOW_W] +
            cb_offset[HIGH_W-1:HIGH_LOW_W] + (HIGH_W - HIGH_LOW_W)'(rd_carry);
        wr_high[HIGH_W-1:HIGH_LOW_W] <= plan.wr_base[AXI_ADDR_W-1:15+HIGH_LOW_W] +
            cb_offset[HIGH_W-1:HIGH_LOW_W] + (HIGH_W - HIGH_LOW_W)'(wr_carry);
      end
      WALK_INC: begin
        rd_high_inc <= rd_high + 1'b1;
        wr_high_inc <= wr_high + 1'b1;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Ring of slot buffers and read issue

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_head <= '0;
      ring_tail <= '0;
      ring_count <= '0;
      ring_ready <= '0;
      ring_err <= '0;
      id_busy <= '0;
      ar_valid <= 1'b0;
      ar_id <= '0;
      ar_addr <= '0;
      ar_len <= '0;
      for (int i = 0; i < IDS; i++) begin
        id_beat[i]  <= '0;
        id_slot[i]  <= '0;
        id_track[i] <= '0;
      end
    end else begin
      // Reserve a slot buffer
      if (issue) begin
        ring_ready[ring_tail] <= !item.rd;
        ring_err[ring_tail] <= 1'b0;
        ring_tail <= (ring_tail == SLOT_BUF_W'(SLOTS_BUF - 1)) ? '0 : ring_tail + 1'b1;
      end
      if (head_pop) begin
        ring_head <= (ring_head == SLOT_BUF_W'(SLOTS_BUF - 1)) ? '0 : ring_head + 1'b1;
      end
      ring_count <= ring_count + RING_COUNT_W'(issue) - RING_COUNT_W'(head_pop);

      // Issue the read
      if (sb.arvalid && sb.arready) begin
        ar_valid <= 1'b0;
      end
      if (issue && item.rd) begin
        ar_valid <= 1'b1;
        ar_id <= id_pick;
        ar_addr <= item_rd_addr;
        ar_len <= BEAT_W'(item.sb_beats - 1'b1);
        id_busy[id_pick] <= 1'b1;
        id_slot[id_pick] <= ring_tail;
        id_track[id_pick] <= plan.track;
      end

      // Count the beats of each read as they are taken
      if (r_fire) begin
        id_beat[sb.rid] <= sb.rlast ? '0 : id_beat[sb.rid] + 1'b1;
      end

      // Land read data
      if (r_valid) begin
        if (r_err) begin
          ring_err[r_slot] <= 1'b1;
        end
        if (r_last) begin
          ring_ready[r_slot] <= 1'b1;
          id_busy[r_id] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ring_item[ring_tail] <= item;
      ring_addr[ring_tail] <= item_wr_addr;
    end
  end

  assign head_valid = (ring_count != '0) && ring_ready[ring_head];
  assign head_item = ring_item[ring_head];
  assign head_error = ring_err[ring_head];
  assign head_slot = ring_head;
  assign head_addr = ring_addr[ring_head];

  assign sb.arvalid = live && ar_valid;
  assign sb.arid = ar_id;
  assign sb.araddr = ar_addr;
  assign sb.arlen = AXI_LEN_W'(ar_len);
  assign sb.arsize = 3'd6;
  assign sb.arburst = 2'b01;
  assign sb.arcache = 4'b0011;
  assign sb.arprot = 3'b000;

  // ---------------------------------------------------------------------------
  // Read data into the slot buffer

  assign sb.rready = live && (rd_evt_count < EVENT_COUNT_W'(EVENT_DEPTH - 1));
  assign r_fire = sb.rvalid && sb.rready;
  assign land_addr = {id_slot[sb.rid], id_beat[sb.rid]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= r_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      r_id <= sb.rid;
      r_data <= beat_t'(sb.rdata);
      r_err <= sb.rresp[1];
      r_last <= sb.rlast;
      r_slot <= id_slot[sb.rid];
      r_track <= id_track[sb.rid];
    end
  end

  // Slot RAM in rows of eight macros. Each row registers its own enables and
  // addresses beside its macros, so that no gate drives more than eight macro
  // pins. The write is registered from the AXI handshake and still lands with
  // r_data, while the read data comes two cycles after the pass's request.
  if (SLOT_RAM_DEPTH % SLOT_ROW_DEPTH != 0) begin : g_row_check
    $error("sx_sb_dma: the slot RAM must fill whole rows");
  end

  for (genvar row = 0; row < SLOT_ROWS; row++) begin : g_slot_row
    (* keep *)logic                       rd_en_q;
    (* keep *)logic [SLOT_ROW_ADDR_W-1:0] rd_addr_q;
    (* keep *)logic                       wr_en_q;
    (* keep *)logic [SLOT_ROW_ADDR_W-1:0] wr_addr_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_en_q <= 1'b0;
        wr_en_q <= 1'b0;
      end else begin
        rd_en_q <= slot_rd_en &&
            (slot_rd_addr[SLOT_RAM_ADDR_W-1-:SLOT_ROW_SEL_W] == SLOT_ROW_SEL_W'(row));
        wr_en_q <= r_fire && (land_addr[SLOT_RAM_ADDR_W-1-:SLOT_ROW_SEL_W] == SLOT_ROW_SEL_W'(row));
      end
    end

    always_ff @(posedge clk) begin
      rd_addr_q <= slot_rd_addr[SLOT_ROW_ADDR_W-1:0];
      wr_addr_q <= land_addr[SLOT_ROW_ADDR_W-1:0];
    end

    assign row_rd_en[row] = rd_en_q;
    assign row_wr_en[row] = wr_en_q;

    sx_ram_1r1w #(
        .DEPTH(SLOT_ROW_DEPTH),
        .WIDTH($bits(beat_t))
    ) u_slot_ram (
        .clk    (clk),
        .rd_en  (rd_en_q),
        .rd_addr(rd_addr_q),
        .rd_data(row_rd_data[row]),
        .wr_en  (wr_en_q),
        .wr_addr(wr_addr_q),
        .wr_data(r_data)
    );
  end

  // Select the row of the last read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_rd_sel <= '0;
    end else begin
      row_rd_sel <= row_rd_en;
    end
  end

  always_comb begin
    slot_rd_data = '0;
    for (int row = 0; row < SLOT_ROWS; row++) begin
      slot_rd_data = slot_rd_data | (row_rd_data[row] & {$bits(beat_t) {row_rd_sel[row]}});
    end
  end

  // ---------------------------------------------------------------------------
  // Write channels

  sx_fifo #(
      .WIDTH($bits(aw_req_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (aw_room),
      .in_data  (aw_req),
      .out_valid(aw_valid),
      .out_ready(aw_fire),
      .out_data (aw_head),
      .count    (unused_aw_count)
  );

  assign sb.awvalid = live && aw_valid && (writes_out != OUT_W'(WRITES_OUT_MAX));
  assign aw_fire = sb.awvalid && sb.awready;
  assign sb.awid = '0;
  assign sb.awaddr = aw_head.addr;
  assign sb.awlen = AXI_LEN_W'(aw_head.len);
  assign sb.awsize = 3'd6;
  assign sb.awburst = 2'b01;
  assign sb.awcache = 4'b0011;
  assign sb.awprot = 3'b000;

  assign sb.wvalid = live && w_valid;
  assign w_ready = live && sb.wready;
  assign sb.wdata = w_data;
  assign sb.wlast = w_last;
  assign sb.wstrb = '1;

  // Write responses belong to the oldest job with writes in flight. Hold
  // them while the oldest job has none, because it drains that cycle and a
  // response taken then would be charged to it instead of the next job.
  assign sb.bready = live && wr_evt_in_ready && (trk_writes[trk_head] != '0);
  assign b_fire = sb.bvalid && sb.bready;
  assign b_err = sb.bresp[1];
  assign ctx_wr_err_valid = b_fire && b_err;
  assign ctx_wr_err_slot = trk_slot[trk_head];

  // ---------------------------------------------------------------------------
  // Error events, the first of each kind per job

  assign rd_evt_push = r_valid && r_err && !trk_rd_err[r_track];
  assign rd_evt_in = trk_handle[r_track];
  assign wr_evt_b_push = b_fire && b_err && !trk_wr_err[trk_head];
  assign wr_evt_push = wr_evt_b_push || inherit_push;
  assign wr_evt_in = wr_evt_b_push ? trk_handle[trk_head] : trk_handle[plan.track];

  sx_fifo #(
      .WIDTH($bits(handle_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_rd_evt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_evt_push),
      .in_ready (unused_rd_evt_in_ready),
      .in_data  (rd_evt_in),
      .out_valid(rd_evt_valid),
      .out_ready(rd_evt_pop),
      .out_data (rd_evt_out),
      .count    (rd_evt_count)
  );

  sx_fifo #(
      .WIDTH($bits(handle_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_wr_evt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_evt_push),
      .in_ready (wr_evt_in_ready),
      .in_data  (wr_evt_in),
      .out_valid(wr_evt_valid),
      .out_ready(wr_evt_pop),
      .out_data (wr_evt_out),
      .count    (unused_wr_evt_count)
  );

  assign rd_evt_pop = rd_evt_valid;
  assign wr_evt_pop = wr_evt_valid && !rd_evt_valid;

  always_comb begin
    status.valid = live && (rd_evt_valid || wr_evt_valid);
    // Write the event code through a concatenation, because a type taken from
    // the interface port does not resolve in every tool once the port is
    // passed down the hierarchy.
    {status.kind} = JOB_ERRORS_CODE;
    status.handle = rd_evt_valid ? rd_evt_out : wr_evt_out;
    status.r = '0;
    status.cb_ok = 1'b0;
    status.iterations = '0;
    status.errors = '0;
    status.errors.sb_read_error = rd_evt_valid;
    status.errors.sb_write_error = !rd_evt_valid;
  end

endmodule
