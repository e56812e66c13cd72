// Shift network proof harness

module sx_shift_network_formal
  import sx_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic        [  LANES-1:0] in_bits,
    input logic                      valid,
    input logic        [SHIFT_W-1:0] rotate,
    input zc_t                       zc,
    input logic        [GROUP_W-1:0] gap,
    input group_mask_t               group_enable,
    input logic        [   ZC_W-1:0] lane
);

  localparam int DEPTH = SHIFT_STAGES;
  localparam int SETTLE = DEPTH + 1;

  logic                                                      started_q = 1'b0;
  logic        [         LANES-1:0][ POST_W-1:0]             in_data;
  logic        [       SHIFT_W-1:0]                          rotate_q;
  zc_t                                                       zc_q;
  logic        [       GROUP_W-1:0]                          gap_q;
  group_mask_t                                               group_enable_q;
  logic        [          ZC_W-1:0]                          lane_q;
  logic        [          SETTLE:0]                          valid_history;
  logic        [           DEPTH:0][  LANES-1:0][POST_W-1:0] in_history;
  logic        [LOGICAL_GROUPS-1:0][GROUP_W-1:0]             logical_to_physical;
  logic        [            ZC_W:0]                          sum;
  logic        [          ZC_W-1:0]                          source;
  logic        [        LANE_W-1:0]                          out_lane;
  logic        [        LANE_W-1:0]                          in_lane;
  logic                                                      settled;

  sx_bank_if bank ();
  sx_shift_if shift ();
  sx_repair_if repair ();
  sx_lane_test_if test ();
  sx_lanes_if lanes ();

  // Start the trace in reset
  always_ff @(posedge clk) begin
    started_q      <= 1'b1;
    rotate_q       <= rotate;
    zc_q           <= zc;
    gap_q          <= gap;
    group_enable_q <= group_enable;
    lane_q         <= lane;
  end

  // Hold one full-width code block: its lifting size, rotation and repair
  // map stay, the map skips at most one group, and every mapped group is enabled
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rotate == rotate_q);
      assume (zc == zc_q);
      assume (gap == gap_q);
      assume (group_enable == group_enable_q);
      assume (lane == lane_q);
    end
    assume (zc >= ZC_W'(2));
    assume (zc <= ZC_W'(ZC_MAX));
    assume (rotate < SHIFT_W'(zc));
    assume (lane < zc);
    assume (gap <= GROUP_W'(LOGICAL_GROUPS));
    for (int g = 0; g < LOGICAL_GROUPS; g++) begin
      assume (group_enable[logical_to_physical[g]]);
    end
  end

  // Every bit of a lane takes the same selects, so one bit a lane stands
  // for the whole word, and the upper bits are tied to zero
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      in_data[p] = POST_W'(in_bits[p]);
    end
  end

  always_comb begin
    for (int g = 0; g < LOGICAL_GROUPS; g++) begin
      logical_to_physical[g] = (GROUP_W'(g) < gap) ? GROUP_W'(g) : GROUP_W'(g + 1);
    end
  end

  assign bank.rd_data = in_data;
  assign shift.next_rotate = rotate;
  assign shift.next_odd_pass = 1'b0;
  assign shift.valid = valid;
  assign shift.rotate = rotate;
  assign shift.zc = zc;
  assign shift.odd_pass = 1'b0;
  assign repair.mode = MODE_FULL;
  assign repair.group_enable = group_enable;
  assign repair.half_high = 1'b0;
  assign repair.logical_to_physical = logical_to_physical;
  assign test.active = 1'b0;
  assign test.group = '0;
  assign test.valid = 1'b0;
  assign test.stage = '0;
  assign test.rotate = '0;
  assign test.data = '0;
  assign test.np_op = '0;
  assign test.start = 1'b0;
  assign test.bank = 1'b0;
  assign test.leg = 1'b0;
  assign test.leg_self = 1'b0;
  assign test.leg_source = '0;
  assign test.leg_level = '0;
  assign test.leg_low = 1'b0;
  assign test.leg_far = 1'b0;
  assign test.beat_source = '0;
  assign test.beat_store = 1'b0;
  assign test.beat_level = '0;
  assign test.beat_low = 1'b0;
  assign test.next_valid = 1'b0;
  assign test.next_stage = '0;
  assign test.next_rotate = '0;
  assign test.next_beat_source = '0;
  assign test.next_beat_level = '0;
  assign test.next_beat_low = 1'b0;

  sx_shift_network u_network (
      .clk   (clk),
      .rst_n (rst_n),
      .bank  (bank),
      .shift (shift),
      .repair(repair),
      .test  (test),
      .lanes (lanes)
  );

  // Keep the columns in flight, and count the settled cycles after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[SETTLE-1:0], 1'b1};
    end
    in_history <= {in_history[DEPTH-1:0], in_data};
  end

  // Output lane z of the column takes input lane (z + rotate) mod Zc, both
  // placed on the physical lanes of the repair map
  assign sum = {1'b0, lane} + {1'b0, rotate[ZC_W-1:0]};
  assign source = (sum >= {1'b0, zc}) ? ZC_W'(sum - {1'b0, zc}) : ZC_W'(sum);
  assign out_lane = LANE_W'(logical_to_physical[lane >> 4]) * LANE_W'(GROUP_LANES) +
      LANE_W'(lane[3:0]);
  assign in_lane = LANE_W'(logical_to_physical[source >> 4]) * LANE_W'(GROUP_LANES) +
      LANE_W'(source[3:0]);
  assign settled = valid_history[SETTLE];

  // Same expression as a_bijection in sx_shift_network_chk, for one lane
  always_comb begin
    if (rst_n && settled && lanes.valid) begin
      a_rotation : assert (lanes.data[out_lane] == in_history[DEPTH-1][in_lane]);
    end
  end

endmodule
