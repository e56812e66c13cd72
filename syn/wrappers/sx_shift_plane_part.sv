// Shift network bit-plane layout part

module sx_shift_plane_part
  import sx_pkg::*;
#(
    localparam int PLANE = POST_W - 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Store read data, one bit of every lane
    input  logic        [         LANES-1:0]              bank_rd_bits,
    // Rotation
    input  logic        [       SHIFT_W-1:0]              shift_next_rotate,
    input  logic                                          shift_next_odd_pass,
    input  logic                                          shift_valid,
    input  logic        [       SHIFT_W-1:0]              shift_rotate,
    input  zc_t                                           shift_zc,
    input  logic                                          shift_odd_pass,
    // Repair map
    input  array_mode_e                                   repair_mode,
    input  group_mask_t                                   repair_group_enable,
    input  logic                                          repair_half_high,
    input  logic        [LOGICAL_GROUPS-1:0][GROUP_W-1:0] repair_logical_to_physical,
    // Group test, one bit of every test lane
    input  logic                                          test_active,
    input  logic        [       GROUP_W-1:0]              test_group,
    input  logic                                          test_valid,
    input  logic        [               1:0]              test_stage,
    input  logic        [       SHIFT_W-1:0]              test_rotate,
    input  logic        [   GROUP_LANES-1:0]              test_bits,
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
    // Lanes to the array, one bit of every lane
    output logic                                          lanes_valid,
    output logic        [         LANES-1:0]              lanes_bits
);

  logic [      LANES-1:0][POST_W-1:0] bank_rd_data;
  logic [GROUP_LANES-1:0][POST_W-1:0] test_data;
  logic [      LANES-1:0][POST_W-1:0] lanes_data;

  // Carry one bit plane of the lanes. The other planes are tied to zero, so
  // synthesis removes their level muxes and stage registers, which repeat
  // the kept plane bit for bit under the same selects.
  always_comb begin
    bank_rd_data = '0;
    test_data    = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      bank_rd_data[lane][PLANE] = bank_rd_bits[lane];
      lanes_bits[lane]          = lanes_data[lane][PLANE];
    end
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      test_data[lane][PLANE] = test_bits[lane];
    end
  end

  sx_shift_top u_unit (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .bank_rd_data              (bank_rd_data),
      .shift_next_rotate         (shift_next_rotate),
      .shift_next_odd_pass       (shift_next_odd_pass),
      .shift_valid               (shift_valid),
      .shift_rotate              (shift_rotate),
      .shift_zc                  (shift_zc),
      .shift_odd_pass            (shift_odd_pass),
      .repair_mode               (repair_mode),
      .repair_group_enable       (repair_group_enable),
      .repair_half_high          (repair_half_high),
      .repair_logical_to_physical(repair_logical_to_physical),
      .test_active               (test_active),
      .test_group                (test_group),
      .test_valid                (test_valid),
      .test_stage                (test_stage),
      .test_rotate               (test_rotate),
      .test_data                 (test_data),
      .test_leg                  (test_leg),
      .test_leg_self             (test_leg_self),
      .test_leg_source           (test_leg_source),
      .test_leg_level            (test_leg_level),
      .test_leg_low              (test_leg_low),
      .test_leg_far              (test_leg_far),
      .test_next_valid           (test_next_valid),
      .test_next_stage           (test_next_stage),
      .test_next_rotate          (test_next_rotate),
      .test_next_leg_source      (test_next_leg_source),
      .test_next_leg_level       (test_next_leg_level),
      .test_next_leg_low         (test_next_leg_low),
      .lanes_valid               (lanes_valid),
      .lanes_data                (lanes_data)
  );

endmodule
