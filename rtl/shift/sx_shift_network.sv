// Cyclic shift network

module sx_shift_network
  import sx_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          sx_bank_if.datapath_in bank,
          sx_shift_if.network    shift,
          sx_repair_if.user      repair,
          sx_lane_test_if.dut    test,
          sx_lanes_if.source     lanes
);

  localparam int LEVELS = SHIFT_W;
  localparam int LEVELS_PER_STAGE = LEVELS / SHIFT_STAGES;
  localparam int LANE_BITS = $clog2(GROUP_LANES);

  // Source distances in whole groups are 0, 1, 2, 4, 8 and 16, one class each
  localparam int CLASSES = 6;
  localparam logic [GROUP_W-1:0] TEST_GROUPS = GROUP_W'(1);
  localparam int TEST_ZC = GROUP_LANES;
  localparam int LEG_LEVEL_W = 4;
  localparam int LEG_OWN_LEVELS = LANE_BITS;

  // Group offset class of the source of a level, for a lane of a group
  function automatic int high_class(int lane, int level);
    if (level < LANE_BITS) begin
      return (lane + (1 << level) >= GROUP_LANES) ? 1 : 0;
    end
    return level - LANE_BITS + 1;
  endfunction

  function automatic int low_class(int lane, int level);
    if (level < LANE_BITS) begin
      return (lane < (1 << level)) ? 1 : 0;
    end
    return level - LANE_BITS + 1;
  endfunction

  function automatic int class_offset(int index);
    return (index == 0) ? 0 : (1 << (index - 1));
  endfunction

  // Repair map decode, first register
  logic [     GROUPS-1:0]                              map_used;
  logic [     GROUPS-1:0][                GROUP_W-1:0] map_logical;
  logic [    GROUP_W-1:0]                              map_groups;
  logic [    GROUP_W-1:0]                              map_gap;
  logic                                                map_gap_valid;

  logic [     GROUPS-1:0]                              used_q;
  logic [     GROUPS-1:0][                GROUP_W-1:0] logical_q;
  logic [    GROUP_W-1:0]                              groups_q;
  logic [    GROUP_W-1:0]                              gap_q;
  logic                                                gap_valid_q;

  // Per group source classes, second register
  logic [     GROUPS-1:0][                CLASSES-1:0] high_far_class;
  logic [     GROUPS-1:0][                CLASSES-1:0] high_none_class;
  logic [     GROUPS-1:0][                CLASSES-1:0] low_far_class;
  logic [     GROUPS-1:0][                CLASSES-1:0] low_none_class;
  logic [     GROUPS-1:0][                CLASSES-1:0] high_far_q;
  logic [     GROUPS-1:0][                CLASSES-1:0] high_none_q;
  logic [     GROUPS-1:0][                CLASSES-1:0] low_far_q;
  logic [     GROUPS-1:0][                CLASSES-1:0] low_none_q;
  logic [     GROUPS-1:0]                              group_used_q;
  logic [     GROUPS-1:0][                GROUP_W-1:0] group_logical_q;

  // Rotation control
  logic                                                test_early;
  logic                                                half_split;
  zc_t                                                 zc_eff;
  logic [    SHIFT_W-1:0]                              rotate_eff;
  logic [    SHIFT_W-1:0]                              rotate_low;

  logic [     GROUPS-1:0][                 LEVELS-1:0] high_shift;
  logic [     GROUPS-1:0][                 LEVELS-1:0] low_shift;
  logic [     GROUPS-1:0][            GROUP_LANES-1:0] take_high;

  logic [     GROUPS-1:0][LEVELS-LEVELS_PER_STAGE-1:0] high_first_q;
  logic [     GROUPS-1:0][LEVELS-LEVELS_PER_STAGE-1:0] low_first_q;
  logic [     GROUPS-1:0][                SHIFT_W-1:0] bound_first_q;
  logic [     GROUPS-1:0][                SHIFT_W-1:0] bound;
  logic [     GROUPS-1:0][       LEVELS_PER_STAGE-1:0] high_second;
  logic [     GROUPS-1:0][       LEVELS_PER_STAGE-1:0] low_second;
  logic [     GROUPS-1:0][       LEVELS_PER_STAGE-1:0] high_second_q;
  logic [     GROUPS-1:0][       LEVELS_PER_STAGE-1:0] low_second_q;
  logic [     GROUPS-1:0]                              merge_below_q;
  logic [     GROUPS-1:0]                              merge_equal_q;
  logic [     GROUPS-1:0][            GROUP_LANES-1:0] merge_lanes_q;

  logic                                                valid_first_q;
  logic                                                valid_second_q;
  logic                                                valid_out_q;

  // Leg sub-tests. The receiver and the far or near kind hold for a whole
  // phase; level, side and source come with each beat and follow it down
  // the stages.
  logic                                                leg_q;
  logic                                                leg_self_q;
  logic [    GROUP_W-1:0]                              leg_group_q;
  logic                                                leg_far_q;
  logic [     GROUPS-1:0]                              leg_receiver;
  logic [     GROUPS-1:0]                              leg_load;
  logic [SHIFT_STAGES-1:0]                             beat_leg;
  logic [SHIFT_STAGES-1:0][LEG_LEVEL_W-1:0]            beat_level;
  logic [SHIFT_STAGES-1:0]                             beat_low;
  logic [SHIFT_STAGES-1:0]                             beat_receiver;
  logic [SHIFT_STAGES-1:0][    GROUP_W-1:0]            beat_group;
  logic [SHIFT_STAGES-1:0][     LEVELS-1:0]            beat_select;

  // Group test injection
  logic [     GROUPS-1:0]                              inject;
  logic [     GROUPS-1:0]                              load_first;
  logic [     GROUPS-1:0]                              load_second_q;
  logic                                                test_late_q;
  logic [  LANE_BITS-1:0]                              test_rotate_late_q;
  logic [GROUP_LANES-1:0][                 POST_W-1:0] test_data_late_q;

  // Decode the repair map, or the group under test
  always_comb begin
    map_used = '0;
    map_logical = '0;
    map_gap = '0;
    map_gap_valid = 1'b0;
    map_groups    = (repair.mode == MODE_HALF) ? GROUP_W'(LOGICAL_GROUPS / 2) :
        GROUP_W'(LOGICAL_GROUPS);

    if (test.active) begin
      map_groups = TEST_GROUPS;
      for (int q = 0; q < GROUPS; q++) begin
        map_used[q] = (test.group == GROUP_W'(q));
      end
    end else begin
      for (int q = 0; q < GROUPS; q++) begin
        for (int g = 0; g < LOGICAL_GROUPS; g++) begin
          if (GROUP_W'(g) < map_groups && repair.logical_to_physical[g] == GROUP_W'(q)) begin
            map_used[q]    = 1'b1;
            map_logical[q] = GROUP_W'(g);
          end
        end
      end

      // Never use a disabled group, nor one outside the active half
      for (int q = 0; q < GROUPS; q++) begin
        if (!repair.group_enable[q]) begin
          map_used[q] = 1'b0;
        end
        if (repair.mode == MODE_HALF && (repair.half_high ? q < HALF_HIGH_FIRST : q > HALF_LOW_LAST)) begin
          map_used[q] = 1'b0;
        end
      end

      // Find the first logical group that follows a skipped group
      for (int g = LOGICAL_GROUPS - 1; g >= 1; g--) begin
        if (GROUP_W'(g) < map_groups &&
            repair.logical_to_physical[g] != repair.logical_to_physical[g-1] + 1'b1) begin
          map_gap       = GROUP_W'(g);
          map_gap_valid = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q      <= '0;
      logical_q   <= '0;
      groups_q    <= '0;
      gap_q       <= '0;
      gap_valid_q <= 1'b0;
    end else begin
      used_q      <= map_used;
      logical_q   <= map_logical;
      groups_q    <= map_groups;
      gap_q       <= map_gap;
      gap_valid_q <= map_gap_valid;
    end
  end

  // Classify each group's sources. A source beyond the logical groups is
  // cut off, and one past the skipped group takes the wire 16 lanes further.
  always_comb begin
    for (int q = 0; q < GROUPS; q++) begin
      for (int c = 0; c < CLASSES; c++) begin
        int above;
        int below;
        above                 = int'(logical_q[q]) + class_offset(c);
        below                 = int'(logical_q[q]) - class_offset(c);
        high_far_class[q][c]  = gap_valid_q && logical_q[q] < gap_q && above >= int'(gap_q);
        high_none_class[q][c] = !used_q[q] || above >= int'(groups_q);
        low_far_class[q][c]   = gap_valid_q && logical_q[q] >= gap_q && below < int'(gap_q);
        low_none_class[q][c]  = !used_q[q] || below < 0;

        // Open every class of a leg receiver, far legs for the crossing ones
        if (leg_receiver[q]) begin
          high_far_class[q][c]  = leg_far_q && c > 0;
          high_none_class[q][c] = 1'b0;
          low_far_class[q][c]   = leg_far_q && c > 0;
          low_none_class[q][c]  = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_far_q      <= '0;
      high_none_q     <= '1;
      low_far_q       <= '0;
      low_none_q      <= '1;
      group_used_q    <= '0;
      group_logical_q <= '0;
    end else begin
      high_far_q      <= high_far_class;
      high_none_q     <= high_none_class;
      low_far_q       <= low_far_class;
      low_none_q      <= low_none_class;
      group_used_q    <= used_q;
      group_logical_q <= logical_q;
    end
  end

  // Reduce the rotation. In half width above 192 lanes the column holds one
  // parity of lanes, and a rotation by s moves it by s / 2, plus one on the
  // second pass when s is odd.
  assign test_early = test.active && test.valid && (test.stage == 2'd0 || test.stage == 2'd1);
  assign half_split = (repair.mode == MODE_HALF) && (shift.zc > ZC_W'(ZC_HALF_MAX));

  always_comb begin
    if (test_early) begin
      zc_eff     = ZC_W'(TEST_ZC);
      rotate_eff = SHIFT_W'(test.rotate[LANE_BITS-1:0]);
    end else if (half_split) begin
      zc_eff     = shift.zc >> 1;
      rotate_eff = (shift.rotate >> 1) + SHIFT_W'(shift.odd_pass && shift.rotate[0]);
    end else begin
      zc_eff     = shift.zc;
      rotate_eff = shift.rotate;
    end
    rotate_low = SHIFT_W'(zc_eff) - rotate_eff;
  end

  // Register the later stages' selects, one copy per group
  always_ff @(posedge clk) begin
    for (int q = 0; q < GROUPS; q++) begin
      high_first_q[q]  <= rotate_eff[LEVELS-1:LEVELS_PER_STAGE];
      low_first_q[q]   <= rotate_low[LEVELS-1:LEVELS_PER_STAGE];
      bound_first_q[q] <= rotate_low;
    end
  end

  // Pick the merge boundary, or the test rotation entering at the last stage
  always_comb begin
    for (int q = 0; q < GROUPS; q++) begin
      if (test_late_q) begin
        bound[q]       = SHIFT_W'(TEST_ZC) - SHIFT_W'(test_rotate_late_q);
        high_second[q] = '0;
        low_second[q]  = '0;
      end else begin
        bound[q]       = bound_first_q[q];
        high_second[q] = high_first_q[q][LEVELS-LEVELS_PER_STAGE-1:LEVELS_PER_STAGE];
        low_second[q]  = low_first_q[q][LEVELS-LEVELS_PER_STAGE-1:LEVELS_PER_STAGE];
      end
    end
  end

  // Register the last stage's selects and the merge boundary
  always_ff @(posedge clk) begin
    for (int q = 0; q < GROUPS; q++) begin
      high_second_q[q] <= high_second[q];
      low_second_q[q]  <= low_second[q];
      merge_below_q[q] <= group_logical_q[q] < bound[q][SHIFT_W-1:LANE_BITS];
      merge_equal_q[q] <= group_logical_q[q] == bound[q][SHIFT_W-1:LANE_BITS];
      for (int i = 0; i < GROUP_LANES; i++) begin
        merge_lanes_q[q][i] <= LANE_BITS'(i) < bound[q][LANE_BITS-1:0];
      end
    end
  end

  // Assemble each group's level selects. A leg sub-test selects one level
  // of its receiver and leaves every other group on pass-through.
  always_comb begin
    for (int q = 0; q < GROUPS; q++) begin
      high_shift[q] = {
        high_second_q[q], high_first_q[q][LEVELS_PER_STAGE-1:0], rotate_eff[LEVELS_PER_STAGE-1:0]
      };
      low_shift[q] = {
        low_second_q[q], low_first_q[q][LEVELS_PER_STAGE-1:0], rotate_low[LEVELS_PER_STAGE-1:0]
      };
      for (int i = 0; i < GROUP_LANES; i++) begin
        take_high[q][i] = merge_below_q[q] || (merge_equal_q[q] && merge_lanes_q[q][i]);
      end
      for (int s = 0; s < SHIFT_STAGES; s++) begin
        if (beat_leg[s]) begin
          for (int k = s * LEVELS_PER_STAGE; k < (s + 1) * LEVELS_PER_STAGE; k++) begin
            high_shift[q][k] = beat_group[s] == GROUP_W'(q) && !beat_low[s] && beat_select[s][k];
            low_shift[q][k]  = beat_group[s] == GROUP_W'(q) && beat_low[s] && beat_select[s][k];
          end
        end
      end
      if (beat_leg[SHIFT_STAGES-1]) begin
        take_high[q] = {GROUP_LANES{!beat_low[SHIFT_STAGES-1]}};
      end
    end
  end

  // Track the column through the stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_first_q  <= 1'b0;
      valid_second_q <= 1'b0;
      valid_out_q    <= 1'b0;
    end else begin
      valid_first_q  <= shift.valid;
      valid_second_q <= valid_first_q;
      valid_out_q    <= valid_second_q;
    end
  end

  assign lanes.valid = valid_out_q;

  // Register the leg sub-test fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leg_q <= 1'b0;
    end else begin
      leg_q <= test.active && test.leg;
    end
  end

  always_ff @(posedge clk) begin
    leg_self_q  <= test.leg_self;
    leg_group_q <= test.group;
    leg_far_q   <= test.leg_far;
  end

  // Carry each leg beat's receiver, level and side along the stages. A self
  // test of a source has no receiver and leaves every select at zero.
  assign beat_leg[0]      = test.active && test.valid && test.leg;
  assign beat_receiver[0] = !test.leg_self;
  assign beat_level[0]    = test.beat_level;
  assign beat_low[0]      = test.beat_low;
  assign beat_group[0]    = test.group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_leg[SHIFT_STAGES-1:1] <= '0;
    end else begin
      beat_leg[SHIFT_STAGES-1:1] <= beat_leg[SHIFT_STAGES-2:0];
    end
  end

  always_ff @(posedge clk) begin
    beat_level[SHIFT_STAGES-1:1] <= beat_level[SHIFT_STAGES-2:0];
    beat_low[SHIFT_STAGES-1:1]      <= beat_low[SHIFT_STAGES-2:0];
    beat_receiver[SHIFT_STAGES-1:1] <= beat_receiver[SHIFT_STAGES-2:0];
    beat_group[SHIFT_STAGES-1:1] <= beat_group[SHIFT_STAGES-2:0];
  end

  always_comb begin
    for (int s = 0; s < SHIFT_STAGES; s++) begin
      for (int k = 0; k < LEVELS; k++) begin
        beat_select[s][k] = beat_receiver[s] && beat_level[s] == LEG_LEVEL_W'(k);
      end
    end
  end

  // Decode the receiver of the phase, and the groups that load a beat's
  // vector. The source always loads it. The receiver loads it only below
  // level 4, where its own lanes are sources too, so that above it a select
  // stuck on pass-through returns zero.
  always_comb begin
    for (int q = 0; q < GROUPS; q++) begin
      leg_receiver[q] = leg_q && !leg_self_q && leg_group_q == GROUP_W'(q);
      leg_load[q] = test.leg && (test.beat_source == GROUP_W'(q) ||
          (!test.leg_self && test.group == GROUP_W'(q) &&
           test.beat_level < LEG_LEVEL_W'(LEG_OWN_LEVELS)));
    end
  end

  // Steer test vectors into the stage input of the group under test
  always_comb begin
    for (int q = 0; q < GROUPS; q++) begin
      logic target;
      target = test.leg ? leg_load[q] : test.group == GROUP_W'(q);
      inject[q] = test.active && test.valid && test.stage == 2'd0 && target;
      load_first[q] = test.active && test.valid && test.stage == 2'd1 && target;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_second_q <= '0;
      test_late_q   <= 1'b0;
    end else begin
      test_late_q <= test.active && test.valid && test.stage == 2'd2;
      for (int q = 0; q < GROUPS; q++) begin
        load_second_q[q] <= test.active && test.valid && test.stage == 2'd2 &&
            (test.leg ? leg_load[q] : test.group == GROUP_W'(q));
      end
    end
  end

  always_ff @(posedge clk) begin
    test_rotate_late_q <= test.rotate[LANE_BITS-1:0];
    test_data_late_q   <= test.data;
  end

  // The shifter does not answer group tests itself. Its output for the group
  // under test goes on to the node processors, which return the response.

  // Lane slices. Each lane keeps its own taps, so that every source of a
  // level lies in another variable and the level chain stays acyclic.
  for (genvar p = 0; p < LANES; p++) begin : g_lane
    localparam int Q = p / GROUP_LANES;
    localparam int I = p % GROUP_LANES;

    post_t              high_tap     [LEVELS];
    post_t              low_tap      [LEVELS];
    post_t              high_near    [LEVELS];
    post_t              high_far_data[LEVELS];
    post_t              low_near     [LEVELS];
    post_t              low_far_data [LEVELS];
    logic  [LEVELS-1:0] high_far;
    logic  [LEVELS-1:0] high_none;
    logic  [LEVELS-1:0] low_far;
    logic  [LEVELS-1:0] low_none;

    for (genvar k = 0; k < LEVELS; k++) begin : g_source
      localparam int NEAR_UP = p + (1 << k);
      localparam int FAR_UP = p + (1 << k) + GROUP_LANES;
      localparam int NEAR_DOWN = p - (1 << k);
      localparam int FAR_DOWN = p - (1 << k) - GROUP_LANES;

      assign high_far[k]  = high_far_q[Q][high_class(I, k)];
      assign high_none[k] = high_none_q[Q][high_class(I, k)];
      assign low_far[k]   = low_far_q[Q][low_class(I, k)];
      assign low_none[k]  = low_none_q[Q][low_class(I, k)];

      if (NEAR_UP < LANES) begin : g_near_up
        assign high_near[k] = g_lane[NEAR_UP].high_tap[k];
      end else begin : g_near_up_none
        assign high_near[k] = '0;
      end
      if (FAR_UP < LANES) begin : g_far_up
        assign high_far_data[k] = g_lane[FAR_UP].high_tap[k];
      end else begin : g_far_up_none
        assign high_far_data[k] = '0;
      end
      if (NEAR_DOWN >= 0) begin : g_near_down
        assign low_near[k] = g_lane[NEAR_DOWN].low_tap[k];
      end else begin : g_near_down_none
        assign low_near[k] = '0;
      end
      if (FAR_DOWN >= 0) begin : g_far_down
        assign low_far_data[k] = g_lane[FAR_DOWN].low_tap[k];
      end else begin : g_far_down_none
        assign low_far_data[k] = '0;
      end
    end

    sx_shift_slice #(
        .LEVELS          (LEVELS),
        .LEVELS_PER_STAGE(LEVELS_PER_STAGE)
    ) u_slice (
        .clk           (clk),
        .in_data       (bank.rd_data[p]),
        .used          (group_used_q[Q]),
        .high_far      (high_far),
        .high_none     (high_none),
        .low_far       (low_far),
        .low_none      (low_none),
        .high_shift    (high_shift[Q]),
        .low_shift     (low_shift[Q]),
        .take_high     (take_high[Q][I]),
        .inject        (inject[Q]),
        .load_first    (load_first[Q]),
        .load_second   (load_second_q[Q]),
        .test_data     (test.data[I]),
        .test_data_late(test_data_late_q[I]),
        .high_tap      (high_tap),
        .low_tap       (low_tap),
        .high_near     (high_near),
        .high_far_data (high_far_data),
        .low_near      (low_near),
        .low_far_data  (low_far_data),
        .out_data      (lanes.data[p])
    );
  end

endmodule
