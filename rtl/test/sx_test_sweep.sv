// Sweep engine with its signature register

module sx_test_sweep
  import sx_pkg::*;
  import sx_sweep_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sx_sweep_if.tester     sweep,
    sx_lane_test_if.tester lane_test,

    // Configuration
    input logic        sweep_now,
    input logic [23:0] sweep_force,

    // Epoch manager and repair map
    input  logic                      sweep_wanted,
    input  logic                      sweep_hold,
    input  group_mask_t               failed,
    input  array_mode_e               mode,
    input  logic                      half_high,
    output logic                      sweep_start,
    output logic                      sweep_pass,
    output logic                      sweep_fail,
    output logic        [GROUP_W-1:0] fail_group,

    // Statistics
    output logic        sweep_active,
    output logic [31:0] sweep_cycles
);

  localparam int SETTLE_CYCLES = 4;
  localparam int RESP_TIMEOUT = 16;
  localparam int BEAT_INDEX_W = $clog2(SWEEP_BEATS + 1);
  localparam int TIMER_W = 5;
  localparam int CHUNKS = 8;
  localparam int CHUNK_W = SWEEP_MISR_W / CHUNKS;
  localparam int DATA_W = GROUP_LANES * POST_W;
  localparam int LEG_LEVEL_W = 4;
  localparam int LEG_OWN_LEVELS = 4;
  localparam int LEG_LEVELS = SWEEP_LEG_TESTS / 4;
  localparam int LEG_PAIRS = 2 * LEG_LEVELS;
  localparam int PAIR_W = $clog2(LEG_PAIRS + 1);
  localparam int LEG_BEAT_W = $clog2(SWEEP_LEG_BEATS);
  localparam int LEVELS_PER_STAGE = SHIFT_W / SHIFT_STAGES;
  localparam int SOURCE_W = GROUP_W + 2;
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam logic [1:0] NP_OP_PASS = 2'd0;
  localparam int OP_LOW = DATA_W + SHIFT_W;
  localparam int STAGE_LOW = OP_LOW + 2;
  localparam int CONTROL_LOW = STAGE_LOW + 2;
  localparam int DRIVE_W = CONTROL_LOW + SWEEP_CONTROL_W;
  localparam int VECTOR_LOW = SHIFT_W + 4;
  localparam int PROGRAM_CONTROL_LOW = VECTOR_LOW + SWEEP_VECTOR_W;

  typedef enum logic [3:0] {
    SWEEP_IDLE,
    SWEEP_PICK,
    SWEEP_REQUEST,
    SWEEP_SETTLE,
    SWEEP_DRIVE,
    SWEEP_COLLECT,
    SWEEP_COMPARE,
    SWEEP_DECIDE,
    SWEEP_STREAM,
    SWEEP_DRAIN,
    SWEEP_ARBITRATE,
    SWEEP_BANK
  } sweep_state_e;

  // A failing leg sub-test is followed by the other receiver of the same tap,
  // or by the source alone when that receiver cannot be tested
  typedef enum logic [1:0] {
    ROLE_PRIMARY,
    ROLE_PARTNER,
    ROLE_SELF
  } leg_role_e;

  sweep_state_e                                 state;
  logic         [     GROUP_W-1:0]              group;
  logic         [     GROUP_W-1:0]              test_group;
  logic         [     TIMER_W-1:0]              timer;
  logic         [            31:0]              cycles;

  // Forced slots
  logic         [            23:0]              busy_count;
  logic                                         force_due;
  logic                                         now_pending;

  // Array hand-over
  logic                                         request_q;
  logic                                         active_q;
  logic                                         granted;
  logic                                         leaving;
  logic                                         yielding;
  logic                                         column_pass;
  logic                                         bank_start;
  logic                                         bank_open_q;
  logic                                         bank_beat;
  logic         [      DATA_W-1:0]              bank_beat_data;
  logic                                         bank_done;
  logic                                         bank_pass;
  logic                                         near_done;
  logic                                         far_done;
  logic                                         start_phase;
  logic                                         next_far;
  logic                                         group_done;
  logic                                         phase_first_q;

  // Leg phases of the group under test: near legs, then far legs
  logic                                         leg_q;
  logic                                         streaming;
  logic                                         far_phase;
  leg_role_e                                    role;
  logic         [     GROUP_W-1:0]              leg_source_q;
  logic         [ LEG_LEVEL_W-1:0]              leg_level_q;
  logic                                         leg_low_q;
  logic                                         leg_far_q;
  logic         [   LEG_PAIRS-1:0]              pair_usable;
  logic         [   LEG_PAIRS-1:0]              near_usable;
  logic         [   LEG_PAIRS-1:0]              far_usable;
  logic         [   LEG_PAIRS-1:0][GROUP_W-1:0] pair_source;
  logic         [      PAIR_W-1:0]              next_pair;
  logic         [      PAIR_W-1:0]              named_pair;
  logic         [    SOURCE_W-1:0]              partner;
  logic                                         partner_ok;
  logic                                         charge;
  logic         [     GROUP_W-1:0]              charge_group;

  // Stream issue
  logic         [      PAIR_W-1:0]              issue_pair;
  logic         [  LEG_BEAT_W-1:0]              issue_beat;
  logic         [      PAIR_W-1:0]              issue_pair_next;
  logic         [  LEG_BEAT_W-1:0]              issue_beat_next;
  logic                                         issue_now;
  logic                                         issue_last;
  logic         [ LEG_LEVEL_W-1:0]              issue_level;
  logic                                         issue_low;

  // Stream responses: pairs in flight, oldest at the head
  logic         [ QUEUE_DEPTH-1:0][ PAIR_W-1:0] queue;
  logic         [     QUEUE_W-1:0]              queue_head;
  logic         [     QUEUE_W-1:0]              queue_tail;
  logic         [       QUEUE_W:0]              queue_count;
  logic         [       QUEUE_W:0]              queue_count_next;
  logic         [  LEG_BEAT_W-1:0]              resp_beat;
  logic         [      PAIR_W-1:0]              head_pair;
  logic                                         resp_last;
  logic         [SWEEP_MISR_W-1:0]              stream_misr;
  logic                                         check_q;
  logic         [SWEEP_MISR_W-1:0]              check_misr_q;
  logic         [      PAIR_W-1:0]              check_pair_q;
  logic                                         stream_fail_q;
  logic                                         stream_fail_next;
  logic                                         check_fail;
  logic                                         stream_start;
  logic         [      PAIR_W-1:0]              fail_pair_q;

  // Program fetch and drive
  logic         [BEAT_INDEX_W-1:0]              fetch_index;
  logic         [BEAT_INDEX_W-1:0]              fetch_next;
  logic         [BEAT_INDEX_W-1:0]              beats;
  logic         [SWEEP_BEAT_W-1:0]              program_beat;
  logic         [     DRIVE_W-1:0]              beat_q;
  logic                                         beat_valid_q;
  logic         [ LEG_LEVEL_W-1:0]              beat_level_q;
  logic                                         beat_low_q;
  logic         [     GROUP_W-1:0]              beat_source_q;
  logic                                         beat_store_q;

  // Shift network steering of the beat after next, registered a cycle ahead
  // of the beat itself
  logic                                         drive_ahead;
  logic                                         stream_ahead;
  logic                                         issue_ahead;
  logic                                         bank_beat_ahead;
  logic         [             1:0]              program_stage_ahead;
  logic         [     SHIFT_W-1:0]              program_rotate_ahead;
  logic         [             1:0]              stage_ahead;
  logic         [     SHIFT_W-1:0]              rotate_ahead;
  logic         [ LEG_LEVEL_W-1:0]              level_ahead;
  logic                                         low_ahead;
  logic         [     GROUP_W-1:0]              source_ahead;
  logic                                         next_valid_q;
  logic         [             1:0]              next_stage_q;
  logic         [     SHIFT_W-1:0]              next_rotate_q;
  logic         [ LEG_LEVEL_W-1:0]              next_level_q;
  logic                                         next_low_q;
  logic         [     GROUP_W-1:0]              next_source_q;

  // Responses
  logic         [SWEEP_MISR_W-1:0]              misr_q;
  logic         [SWEEP_RESP_W-1:0]              response;
  logic         [BEAT_INDEX_W-1:0]              resp_count;
  logic         [SWEEP_MISR_W-1:0]              signature;
  logic         [      CHUNKS-1:0]              chunk_equal_q;
  logic                                         count_equal_q;
  logic                                         group_ok;

  assign granted = request_q && sweep.test_grant;

  // Count busy cycles since the last group test
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_count <= '0;
      force_due  <= 1'b0;
    end else begin
      if (leaving) begin
        busy_count <= '0;
      end else if (!sweep.decoder_idle && busy_count != '1) begin
        busy_count <= busy_count + 1'b1;
      end
      force_due <= (busy_count >= sweep_force);
    end
  end

  // Keep a sweep request from the host until a sweep starts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_pending <= 1'b0;
    end else if (sweep_start) begin
      now_pending <= 1'b0;
    end else if (sweep_now) begin
      now_pending <= 1'b1;
    end
  end

  // Start no sweep in the cycle that reports the last one, because the epoch
  // manager has not yet taken its commits
  assign sweep_start = (state == SWEEP_IDLE) && !sweep_hold && !sweep_pass && !sweep_fail &&
      (sweep_wanted || now_pending || force_due);

  // Leg sources of the group under test, one per level and side: 2^(k-4)
  // groups away above level 3, one group below it, one further for a far leg.
  // A leg is tested only when its source is in use: inside the array, not
  // failed, and in half width in the active half, as the receiver is.
  function automatic logic in_active_half(logic [SOURCE_W-1:0] candidate);
    if (mode != MODE_HALF) return 1'b1;
    return half_high ? candidate >= SOURCE_W'(HALF_HIGH_FIRST) :
        candidate <= SOURCE_W'(HALF_LOW_LAST);
  endfunction

  function automatic logic usable(logic [SOURCE_W-1:0] candidate);
    if (candidate[SOURCE_W-1] || candidate >= SOURCE_W'(GROUPS)) return 1'b0;
    return !failed[candidate[GROUP_W-1:0]] && in_active_half(candidate);
  endfunction

  always_comb begin
    for (int n = 0; n < LEG_PAIRS; n++) begin
      logic [SOURCE_W-1:0] distance;
      logic [SOURCE_W-1:0] near_source;
      logic [SOURCE_W-1:0] far_source;
      distance = SOURCE_W'(n / 2 >= LEG_OWN_LEVELS ? 1 << (n / 2 - LEG_OWN_LEVELS) : 1);
      near_source = (n % 2 == 1) ? SOURCE_W'(group) - distance : SOURCE_W'(group) + distance;
      far_source = (n % 2 == 1) ? near_source - 1'b1 : near_source + 1'b1;
      near_usable[n] = usable(near_source) && in_active_half(SOURCE_W'(group));
      far_usable[n] = usable(far_source) && in_active_half(SOURCE_W'(group));
      pair_source[n] = far_phase ? far_source[GROUP_W-1:0] : near_source[GROUP_W-1:0];
    end
    pair_usable = far_phase ? far_usable : near_usable;
  end

  // Find the next pair the stream will issue
  always_comb begin
    next_pair = PAIR_W'(LEG_PAIRS);
    for (int n = LEG_PAIRS - 1; n >= 0; n--) begin
      if (pair_usable[n] && PAIR_W'(n) >= issue_pair) next_pair = PAIR_W'(n);
    end
  end

  // Find the other receiver of the failing sub-test's tap
  always_comb begin
    partner    = (leg_low_q ^ leg_far_q) ? SOURCE_W'(group) + 1'b1 : SOURCE_W'(group) - 1'b1;
    partner_ok = usable(partner);
  end

  // Charge a failure: a column test or a bank step to its group, a leg to the
  // source when the second reader or the source's own path fails too, else
  // to the receiver
  assign charge = ((state == SWEEP_DECIDE) && (leg_q ? role != ROLE_PRIMARY : !group_ok)) ||
      ((state == SWEEP_BANK) && bank_done && !bank_pass);
  assign charge_group = (leg_q && !group_ok) ? leg_source_q : group;
  // A grant that was not forced hands the array back between its column
  // test and each leg phase when a loaded bank waits, so that a code block
  // waits at most one part of a group test
  assign yielding = sweep.bank_waiting && !force_due;
  assign bank_start = (state == SWEEP_DECIDE) && !leg_q && group_ok;
  assign column_pass = (state == SWEEP_BANK) && bank_done && bank_pass;
  assign near_done   = (state == SWEEP_DRAIN) && queue_count == '0 && !check_q && !stream_fail_q &&
      !far_phase;
  assign far_done    = (state == SWEEP_DRAIN) && queue_count == '0 && !check_q && !stream_fail_q &&
      far_phase;

  // Start the next phase that has a usable pair, or end the group
  assign next_far = !(column_pass && near_usable != '0);
  assign start_phase = (column_pass && (near_usable != '0 || far_usable != '0)) ||
      (near_done && far_usable != '0);
  assign group_done  = (column_pass && near_usable == '0 && far_usable == '0) ||
      (near_done && far_usable == '0) || far_done;
  assign leaving = charge || group_done || (start_phase && yielding);

  // Issue the stream: every usable level and side of the phase, its beats
  // back to back, the fields of each beat travelling with it
  assign issue_level = LEG_LEVEL_W'(issue_pair >> 1);
  assign issue_low = issue_pair[0];
  assign issue_now   = (state == SWEEP_STREAM) && (issue_pair < PAIR_W'(LEG_PAIRS)) &&
      !stream_fail_q && pair_usable[issue_pair] && queue_count < (QUEUE_W + 1)'(QUEUE_DEPTH - 1);
  assign issue_last = issue_now && (issue_beat == LEG_BEAT_W'(SWEEP_LEG_BEATS - 1));

  always_comb begin
    issue_pair_next = issue_pair;
    issue_beat_next = issue_beat;
    if (state != SWEEP_STREAM) begin
      issue_pair_next = '0;
      issue_beat_next = '0;
    end else if (issue_pair < PAIR_W'(LEG_PAIRS) && !pair_usable[issue_pair]) begin
      issue_pair_next = issue_pair + 1'b1;
    end else if (issue_now) begin
      issue_beat_next = issue_last ? '0 : issue_beat + 1'b1;
      if (issue_last) issue_pair_next = issue_pair + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_pair <= '0;
      issue_beat <= '0;
    end else begin
      issue_pair <= issue_pair_next;
      issue_beat <= issue_beat_next;
    end
  end

  // Queue the pairs in flight and compact each one's responses on its own
  assign head_pair = queue[queue_head];
  assign resp_last = streaming && lane_test.resp_valid &&
      (resp_beat == LEG_BEAT_W'(SWEEP_LEG_BEATS - 1));
  assign stream_misr = {(resp_beat == '0) ? '0 : misr_q[SWEEP_MISR_W-2:0], 1'b0} ^
      ((resp_beat != '0 && misr_q[SWEEP_MISR_W-1]) ? SWEEP_MISR_POLY : '0) ^ response;

  assign queue_count_next = (state == SWEEP_SETTLE) ? '0 :
      queue_count + (QUEUE_W + 1)'(issue_last) - (QUEUE_W + 1)'(resp_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
      resp_beat   <= '0;
    end else if (state == SWEEP_SETTLE) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= queue_count_next;
      resp_beat   <= '0;
    end else begin
      if (issue_last) begin
        queue[queue_tail] <= issue_pair;
        queue_tail        <= queue_tail + 1'b1;
      end
      if (streaming && lane_test.resp_valid) begin
        resp_beat <= resp_last ? '0 : resp_beat + 1'b1;
      end
      if (resp_last) queue_head <= queue_head + 1'b1;
      queue_count <= queue_count_next;
    end
  end

  // Check each pair one cycle after its last response; keep the first failure
  assign stream_fail_next = (state != SWEEP_SETTLE) && (stream_fail_q || check_fail ||
      (state == SWEEP_DRAIN && timer == TIMER_W'(RESP_TIMEOUT) && queue_count != '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q       <= 1'b0;
      stream_fail_q <= 1'b0;
      fail_pair_q   <= '0;
    end else if (state == SWEEP_SETTLE) begin
      check_q       <= 1'b0;
      stream_fail_q <= stream_fail_next;
    end else begin
      check_q       <= resp_last;
      stream_fail_q <= stream_fail_next;
      if (check_fail) begin
        fail_pair_q <= check_pair_q;
      end
      if (state == SWEEP_DRAIN && timer == TIMER_W'(RESP_TIMEOUT) && queue_count != '0 &&
          !stream_fail_q) begin
        fail_pair_q <= head_pair;
      end
    end
  end

  always_ff @(posedge clk) begin
    check_misr_q <= stream_misr;
    check_pair_q <= head_pair;
  end

  assign check_fail = check_q && !stream_fail_q && check_misr_q !=
      SWEEP_LEG_SIGNATURE[{LEG_LEVEL_W'(check_pair_q >> 1), check_pair_q[0], far_phase}];

  // Mark the first response of each streamed pair. After a failure the
  // responses still in flight stay in the failing pair's window.
  assign stream_start = streaming && lane_test.resp_valid && resp_beat == '0 && !stream_fail_q &&
      !check_fail && !phase_first_q;

  // The settle cycle opens the window of a phase's first pair
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_first_q <= 1'b0;
    end else if (state == SWEEP_SETTLE && timer == '0) begin
      phase_first_q <= streaming;
    end else if (streaming && lane_test.resp_valid) begin
      phase_first_q <= 1'b0;
    end
  end

  // Walk the groups, one grant per group for its column test and legs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= SWEEP_IDLE;
      group        <= '0;
      test_group   <= '0;
      timer        <= '0;
      sweep_pass   <= 1'b0;
      sweep_fail   <= 1'b0;
      fail_group   <= '0;
      leg_q        <= 1'b0;
      streaming    <= 1'b0;
      far_phase    <= 1'b0;
      role         <= ROLE_PRIMARY;
      leg_source_q <= '0;
      leg_level_q  <= '0;
      leg_low_q    <= 1'b0;
      leg_far_q    <= 1'b0;
    end else begin
      sweep_pass <= 1'b0;
      sweep_fail <= 1'b0;
      case (state)
        SWEEP_IDLE: begin
          group     <= '0;
          leg_q     <= 1'b0;
          streaming <= 1'b0;
          if (sweep_start) state <= SWEEP_PICK;
        end
        SWEEP_PICK: begin
          leg_q     <= 1'b0;
          streaming <= 1'b0;
          far_phase <= 1'b0;
          role      <= ROLE_PRIMARY;
          if (group == GROUP_W'(GROUPS)) begin
            sweep_pass <= 1'b1;
            state      <= SWEEP_IDLE;
          end else if (failed[group]) begin
            group <= group + 1'b1;
          end else begin
            test_group <= group;
            state      <= SWEEP_REQUEST;
          end
        end
        SWEEP_REQUEST: begin
          timer <= '0;
          if (granted) state <= SWEEP_SETTLE;
        end
        SWEEP_SETTLE: begin
          timer <= timer + 1'b1;
          if (timer == TIMER_W'(SETTLE_CYCLES - 1)) begin
            state <= streaming ? SWEEP_STREAM : SWEEP_DRIVE;
          end
        end
        SWEEP_DRIVE: begin
          timer <= '0;
          if (fetch_index == beats - 1'b1) state <= SWEEP_COLLECT;
        end
        SWEEP_COLLECT: begin
          timer <= lane_test.resp_valid ? '0 : timer + 1'b1;
          if (resp_count == beats || timer == TIMER_W'(RESP_TIMEOUT)) begin
            state <= SWEEP_COMPARE;
          end
        end
        SWEEP_COMPARE: begin
          state <= SWEEP_DECIDE;
        end
        SWEEP_DECIDE: begin
          timer <= '0;
          if (charge) begin
            sweep_fail <= 1'b1;
            fail_group <= charge_group;
            state      <= SWEEP_IDLE;
          end else begin
            // Column test passed: write and read back the bank in this grant
            state <= SWEEP_BANK;
          end
        end
        SWEEP_BANK: begin
          timer <= '0;
          if (charge) begin
            sweep_fail <= 1'b1;
            fail_group <= charge_group;
            state      <= SWEEP_IDLE;
          end else if (group_done) begin
            group <= group + 1'b1;
            state <= SWEEP_PICK;
          end else if (column_pass) begin
            // Bank step passed: start the legs, in a new grant if the array
            // is handed back
            far_phase  <= next_far;
            leg_q      <= 1'b1;
            streaming  <= 1'b1;
            leg_far_q  <= next_far;
            role       <= ROLE_PRIMARY;
            test_group <= group;
            state      <= yielding ? SWEEP_REQUEST : SWEEP_SETTLE;
          end
        end
        SWEEP_STREAM: begin
          timer <= '0;
          if (issue_pair == PAIR_W'(LEG_PAIRS) || stream_fail_q) state <= SWEEP_DRAIN;
        end
        SWEEP_ARBITRATE: begin
          timer <= '0;
          if (partner_ok) begin
            role       <= ROLE_PARTNER;
            test_group <= partner[GROUP_W-1:0];
            leg_far_q  <= !leg_far_q;
          end else begin
            role       <= ROLE_SELF;
            test_group <= leg_source_q;
          end
          state <= SWEEP_SETTLE;
        end
        default: begin
          // Drain the stream, then arbitrate a failure or take the next phase.
          // A pair whose responses stop coming fails at the time-out.
          timer <= lane_test.resp_valid ? '0 : timer + 1'b1;
          if ((queue_count == '0 && !check_q) || timer == TIMER_W'(RESP_TIMEOUT + 1)) begin
            timer     <= '0;
            streaming <= 1'b0;
            if (stream_fail_q) begin
              leg_level_q  <= LEG_LEVEL_W'(fail_pair_q >> 1);
              leg_low_q    <= fail_pair_q[0];
              leg_source_q <= pair_source[fail_pair_q];
              state        <= SWEEP_ARBITRATE;
            end else if (start_phase) begin
              far_phase <= 1'b1;
              leg_far_q <= 1'b1;
              streaming <= 1'b1;
              state     <= yielding ? SWEEP_REQUEST : SWEEP_SETTLE;
            end else begin
              leg_q <= 1'b0;
              group <= group + 1'b1;
              state <= SWEEP_PICK;
            end
          end
        end
      endcase
    end
  end

  // Ask for the array when no loaded code block waits, or when forced
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      active_q  <= 1'b0;
    end else begin
      if (state == SWEEP_REQUEST && !granted) begin
        request_q <= (sweep.decoder_idle && !sweep.bank_waiting) || force_due;
      end else if (leaving || state == SWEEP_IDLE) begin
        request_q <= 1'b0;
      end
      active_q <= (state == SWEEP_REQUEST && granted) ||
          (active_q && !leaving && state != SWEEP_IDLE);
    end
  end

  assign sweep.test_request = request_q;

  // Fetch the stored beats
  assign beats = leg_q ? BEAT_INDEX_W'(SWEEP_LEG_BEATS) : BEAT_INDEX_W'(SWEEP_BEATS);

  assign fetch_next = (state == SWEEP_DRIVE) ? fetch_index + 1'b1 : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_index <= '0;
    end else begin
      fetch_index <= fetch_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= (state == SWEEP_DRIVE) || issue_now || bank_beat;
    end
  end

  // A leg beat enters at the stage that holds its level, with no rotation
  function automatic logic [1:0] stage_of(logic [LEG_LEVEL_W-1:0] level);
    if (level >= LEG_LEVEL_W'(2 * LEVELS_PER_STAGE)) return 2'd2;
    if (level >= LEG_LEVEL_W'(LEVELS_PER_STAGE)) return 2'd1;
    return 2'd0;
  endfunction

  // Expand a stored beat with its vector from the table
  assign program_beat = SWEEP_PROGRAM[fetch_index];

  always_ff @(posedge clk) begin
    beat_store_q <= bank_beat;
    if (bank_beat) begin
      beat_q                               <= '0;
      beat_q[DATA_W-1:0]                   <= bank_beat_data;
      beat_q[OP_LOW+:2]                    <= NP_OP_PASS;
      beat_q[CONTROL_LOW+:SWEEP_CONTROL_W] <= SWEEP_CONTROL_PASS;
    end else if (issue_now) begin
      beat_q                               <= '0;
      beat_q[DATA_W-1:0]                   <= SWEEP_LEG_VECTORS[issue_beat];
      beat_q[OP_LOW+:2]                    <= NP_OP_PASS;
      beat_q[STAGE_LOW+:2]                 <= stage_of(issue_level);
      beat_q[CONTROL_LOW+:SWEEP_CONTROL_W] <= SWEEP_CONTROL_PASS;
      beat_level_q                         <= issue_level;
      beat_low_q                           <= issue_low;
      beat_source_q                        <= pair_source[issue_pair];
    end else if (state == SWEEP_DRIVE) begin
      if (leg_q) begin
        beat_q                               <= '0;
        beat_q[DATA_W-1:0]                   <= SWEEP_LEG_VECTORS[fetch_index[LEG_BEAT_W-1:0]];
        beat_q[OP_LOW+:2]                    <= NP_OP_PASS;
        beat_q[STAGE_LOW+:2]                 <= stage_of(leg_level_q);
        beat_q[CONTROL_LOW+:SWEEP_CONTROL_W] <= SWEEP_CONTROL_PASS;
      end else begin
        beat_q[DATA_W-1:0] <= SWEEP_VECTOR_TABLE[program_beat[VECTOR_LOW+:SWEEP_VECTOR_W]];
        beat_q[DATA_W+:SHIFT_W] <= program_beat[SHIFT_W-1:0];
        beat_q[OP_LOW+:2] <= program_beat[SHIFT_W+:2];
        beat_q[STAGE_LOW+:2] <= program_beat[SHIFT_W+2+:2];
        beat_q[CONTROL_LOW+:SWEEP_CONTROL_W] <= program_beat[PROGRAM_CONTROL_LOW+:SWEEP_CONTROL_W];
      end
      beat_level_q  <= leg_level_q;
      beat_low_q    <= leg_low_q;
      beat_source_q <= leg_source_q;
    end
  end

  // Foresee the beat of the next cycle from the next state of the drive,
  // the stream issue and the bank step. A drive or a stream starts only at
  // the end of a settle, and the leg fields and phase never change in the
  // cycle before one of its beats, so their present values stand for the
  // next ones.
  assign drive_ahead = (state == SWEEP_SETTLE && timer == TIMER_W'(SETTLE_CYCLES - 1) &&
      !streaming) || (state == SWEEP_DRIVE && fetch_index != beats - 1'b1);
  assign stream_ahead = (state == SWEEP_SETTLE && timer == TIMER_W'(SETTLE_CYCLES - 1) &&
      streaming) || (state == SWEEP_STREAM && issue_pair != PAIR_W'(LEG_PAIRS) && !stream_fail_q);
  assign issue_ahead = stream_ahead && (issue_pair_next < PAIR_W'(LEG_PAIRS)) && !stream_fail_next &&
      pair_usable[issue_pair_next] && queue_count_next < (QUEUE_W + 1)'(QUEUE_DEPTH - 1);
  assign program_stage_ahead = SWEEP_PROGRAM[fetch_next][SHIFT_W+2+:2];
  assign program_rotate_ahead = SWEEP_PROGRAM[fetch_next][SHIFT_W-1:0];

  always_comb begin
    stage_ahead  = next_stage_q;
    rotate_ahead = next_rotate_q;
    level_ahead  = next_level_q;
    low_ahead    = next_low_q;
    source_ahead = next_source_q;
    if (bank_beat_ahead) begin
      stage_ahead  = '0;
      rotate_ahead = '0;
    end else if (issue_ahead) begin
      stage_ahead  = stage_of(LEG_LEVEL_W'(issue_pair_next >> 1));
      rotate_ahead = '0;
      level_ahead  = LEG_LEVEL_W'(issue_pair_next >> 1);
      low_ahead    = issue_pair_next[0];
      source_ahead = pair_source[issue_pair_next];
    end else if (drive_ahead) begin
      if (leg_q) begin
        stage_ahead  = stage_of(leg_level_q);
        rotate_ahead = '0;
      end else begin
        stage_ahead  = program_stage_ahead;
        rotate_ahead = program_rotate_ahead;
      end
      level_ahead  = leg_level_q;
      low_ahead    = leg_low_q;
      source_ahead = leg_source_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid_q  <= 1'b0;
      next_stage_q  <= '0;
      next_rotate_q <= '0;
      next_level_q  <= '0;
      next_low_q    <= 1'b0;
      next_source_q <= '0;
    end else begin
      next_valid_q  <= drive_ahead || issue_ahead || bank_beat_ahead;
      next_stage_q  <= stage_ahead;
      next_rotate_q <= rotate_ahead;
      next_level_q  <= level_ahead;
      next_low_q    <= low_ahead;
      next_source_q <= source_ahead;
    end
  end

  // Drive the group under test
  assign lane_test.active = active_q;
  assign lane_test.group = test_group;
  assign lane_test.valid = beat_valid_q;
  assign lane_test.data = beat_q[DATA_W-1:0];
  assign lane_test.rotate = beat_q[DATA_W+:SHIFT_W];
  assign lane_test.np_op = beat_q[OP_LOW+:2];
  assign lane_test.stage = beat_q[STAGE_LOW+:2];
  assign lane_test.np_control = beat_q[CONTROL_LOW+:SWEEP_CONTROL_W];
  assign lane_test.state_view = !leg_q && (state == SWEEP_DRIVE || state == SWEEP_COLLECT);
  assign lane_test.start = ((state == SWEEP_SETTLE) && (timer == '0)) || stream_start ||
      bank_open_q;
  assign lane_test.bank = (state == SWEEP_BANK);
  assign lane_test.beat_store = beat_store_q;
  assign lane_test.leg = leg_q;
  assign lane_test.leg_self = (role == ROLE_SELF);
  assign lane_test.leg_far = leg_far_q;
  assign lane_test.beat_source = beat_source_q;
  assign lane_test.beat_level = beat_level_q;
  assign lane_test.beat_low = beat_low_q;
  assign lane_test.next_valid = next_valid_q;
  assign lane_test.next_stage = next_stage_q;
  assign lane_test.next_rotate = next_rotate_q;
  assign lane_test.next_beat_source = next_source_q;
  assign lane_test.next_beat_level = next_level_q;
  assign lane_test.next_beat_low = next_low_q;

  // Name the sub-test whose responses come next: the oldest pair in flight
  // in a stream, else the one being driven
  always_comb begin
    named_pair = (queue_count != '0) ? head_pair : next_pair;
    if (streaming) begin
      lane_test.leg_source = pair_source[named_pair];
      lane_test.leg_level  = LEG_LEVEL_W'(named_pair >> 1);
      lane_test.leg_low    = named_pair[0];
    end else begin
      lane_test.leg_source = leg_source_q;
      lane_test.leg_level  = leg_level_q;
      lane_test.leg_low    = leg_low_q;
    end
  end

  // Write and read back the test row of a bank after the column test. The
  // first cycle of the step opens its window for the monitors.
  sx_test_bank u_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (bank_start),
      .group     (group),
      .beat      (bank_beat),
      .beat_ahead(bank_beat_ahead),
      .beat_data (bank_beat_data),
      .done      (bank_done),
      .pass      (bank_pass),
      .hold      (sweep.bank_hold),
      .select    (sweep.bank_select),
      .read_group(sweep.bank_group),
      .load      (sweep.bank_load),
      .load_data (sweep.bank_load_data),
      .read_valid(sweep.bank_read_valid),
      .read_data (sweep.bank_read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_open_q <= 1'b0;
    end else begin
      bank_open_q <= bank_start;
    end
  end

  // Compact the responses of the column test or of one arbitration sub-test
  assign response = {lane_test.resp_flags, lane_test.resp_data};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      misr_q     <= '0;
      resp_count <= '0;
    end else if (state == SWEEP_SETTLE) begin
      misr_q     <= '0;
      resp_count <= '0;
    end else if (active_q && lane_test.resp_valid) begin
      misr_q <= streaming ? stream_misr : {misr_q[SWEEP_MISR_W-2:0], 1'b0} ^
          (misr_q[SWEEP_MISR_W-1] ? SWEEP_MISR_POLY : '0) ^ response;
      if (resp_count != '1) resp_count <= resp_count + 1'b1;
    end
  end

  // Compare with the signature of the sub-test in two steps
  always_comb begin
    if (!leg_q) begin
      signature = SWEEP_SIGNATURE;
    end else if (role == ROLE_SELF) begin
      signature = SWEEP_LEG_SELF_SIGNATURE;
    end else begin
      signature = SWEEP_LEG_SIGNATURE[{leg_level_q, leg_low_q, leg_far_q}];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_equal_q[c] <= misr_q[c*CHUNK_W+:CHUNK_W] == signature[c*CHUNK_W+:CHUNK_W];
    end
    count_equal_q <= (resp_count == beats);
  end

  assign group_ok = (&chunk_equal_q) && count_equal_q;

  // Sweep time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles       <= '0;
      sweep_cycles <= '0;
      sweep_active <= 1'b0;
    end else begin
      if (sweep_start) begin
        cycles <= 32'd1;
      end else if (cycles != '1) begin
        cycles <= cycles + 1'b1;
      end
      if (state == SWEEP_PICK && group == GROUP_W'(GROUPS)) sweep_cycles <= cycles;
      sweep_active <= (state != SWEEP_IDLE) || sweep_start;
    end
  end

  // Unused sweep fields
  logic unused;
  assign unused = sweep.sb_writes_idle;

endmodule
