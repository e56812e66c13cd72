// Shift network with flat ports

module sx_shift_top
  import sx_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic        [         LANES-1:0][ POST_W-1:0] bank_rd_data,
    input  logic        [       SHIFT_W-1:0]              shift_next_rotate,
    input  logic                                          shift_next_odd_pass,
    input  logic                                          shift_valid,
    input  logic        [       SHIFT_W-1:0]              shift_rotate,
    input  zc_t                                           shift_zc,
    input  logic                                          shift_odd_pass,
    input  array_mode_e                                   repair_mode,
    input  group_mask_t                                   repair_group_enable,
    input  logic                                          repair_half_high,
    input  logic        [LOGICAL_GROUPS-1:0][GROUP_W-1:0] repair_logical_to_physical,
    input  logic                                          test_active,
    input  logic        [       GROUP_W-1:0]              test_group,
    input  logic                                          test_valid,
    input  logic        [               1:0]              test_stage,
    input  logic        [       SHIFT_W-1:0]              test_rotate,
    input  logic        [   GROUP_LANES-1:0][ POST_W-1:0] test_data,
    input  logic                                          test_leg,
    input  logic                                          test_leg_self,
    input  logic        [       GROUP_W-1:0]              test_leg_source,
    input  logic        [               3:0]              test_leg_level,
    input  logic                                          test_leg_low,
    input  logic                                          test_leg_far,
    input  logic                                          test_next_valid,
    input  logic        [               1:0]              test_next_stage,
    input  logic        [       SHIFT_W-1:0]              test_next_rotate,
    input  logic        [       GROUP_W-1:0]              test_next_leg_source,
    input  logic        [               3:0]              test_next_leg_level,
    input  logic                                          test_next_leg_low,
    output logic                                          lanes_valid,
    output logic        [         LANES-1:0][ POST_W-1:0] lanes_data
);

  sx_bank_if bank_if ();
  sx_shift_if shift_if ();
  sx_repair_if repair_if ();
  sx_lane_test_if test_if ();
  sx_lanes_if lanes_if ();

  // Connect the flat ports
  assign bank_if.rd_data               = bank_rd_data;
  assign shift_if.next_rotate          = shift_next_rotate;
  assign shift_if.next_odd_pass        = shift_next_odd_pass;
  assign shift_if.valid                = shift_valid;
  assign shift_if.rotate               = shift_rotate;
  assign shift_if.zc                   = shift_zc;
  assign shift_if.odd_pass             = shift_odd_pass;
  assign repair_if.mode                = repair_mode;
  assign repair_if.group_enable        = repair_group_enable;
  assign repair_if.half_high           = repair_half_high;
  assign repair_if.logical_to_physical = repair_logical_to_physical;
  assign test_if.active                = test_active;
  assign test_if.group                 = test_group;
  assign test_if.valid                 = test_valid;
  assign test_if.stage                 = test_stage;
  assign test_if.rotate                = test_rotate;
  assign test_if.data                  = test_data;
  assign test_if.leg                   = test_leg;
  assign test_if.leg_self              = test_leg_self;
  assign test_if.beat_source           = test_leg_source;
  assign test_if.beat_level            = test_leg_level;
  assign test_if.beat_low              = test_leg_low;
  assign test_if.leg_source            = test_leg_source;
  assign test_if.leg_level             = test_leg_level;
  assign test_if.leg_low               = test_leg_low;
  assign test_if.leg_far               = test_leg_far;
  assign test_if.next_valid            = test_next_valid;
  assign test_if.next_stage            = test_next_stage;
  assign test_if.next_rotate           = test_next_rotate;
  assign test_if.next_beat_source      = test_next_leg_source;
  assign test_if.next_beat_level       = test_next_leg_level;
  assign test_if.next_beat_low         = test_next_leg_low;
  assign lanes_valid                   = lanes_if.valid;
  assign lanes_data                    = lanes_if.data;

  // The node processors answer group tests, so nothing does here
  assign test_if.np_op                 = '0;
  assign test_if.start                 = 1'b0;

  sx_shift_network u_network (
      .clk   (clk),
      .rst_n (rst_n),
      .bank  (bank_if.datapath_in),
      .shift (shift_if.network),
      .repair(repair_if.user),
      .test  (test_if.shifter),
      .lanes (lanes_if.source)
  );

endmodule
