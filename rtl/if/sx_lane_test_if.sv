// Stored-vector group test access to the shift network and array

interface sx_lane_test_if
  import sx_pkg::*;
();
  localparam int LEG_LEVEL_W = 4;
  localparam int NP_CONTROL_W = 10;

  // Test drive, overriding the repair map for the group under test. Vectors
  // enter at the input of one shift stage (stage 0 is the network input) so
  // that no other group's columns lie in the tested path.
  logic                                active;
  logic [     GROUP_W-1:0]             group;
  logic                                valid;
  logic [             1:0]             stage;
  logic [     SHIFT_W-1:0]             rotate;
  logic [ GROUP_LANES-1:0][POST_W-1:0] data;
  logic [             1:0]             np_op;
  logic [NP_CONTROL_W-1:0]             np_control;

  // Fold the group's check state and parity into the column test's responses
  logic                                state_view;

  // Sub-test of a grant. A leg sub-test drives one level of the group under
  // test from the source group's columns, or tests the source's own path.
  // start marks the first response window of each sub-test, and the leg
  // fields name the sub-test whose responses follow it. The beat fields
  // come with each beat and steer the network.
  // The bank step writes the results of its beats marked beat_store into the
  // store's test row, and bank marks its window.
  // Only testbench monitors read start, bank and the sub-test's source, level
  // and side, so the design leaves them unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                start;
  logic                                bank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                leg;
  logic                                leg_self;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     GROUP_W-1:0]             leg_source;
  logic [ LEG_LEVEL_W-1:0]             leg_level;
  logic                                leg_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                leg_far;
  logic [     GROUP_W-1:0]             beat_source;
  logic                                beat_store;
  logic [ LEG_LEVEL_W-1:0]             beat_level;
  logic                                beat_low;

  // The beat fields that steer the shift network, a cycle ahead, so that
  // each group can register its own selects. The network rotates within a
  // group and leaves the upper rotation bits unread.
  logic                                next_valid;
  logic [             1:0]             next_stage;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     SHIFT_W-1:0]             next_rotate;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     GROUP_W-1:0]             next_beat_source;
  logic [ LEG_LEVEL_W-1:0]             next_beat_level;
  logic                                next_beat_low;

  // Response of the group under test
  logic                                resp_valid;
  logic [ GROUP_LANES-1:0][POST_W-1:0] resp_data;
  logic [ GROUP_LANES-1:0]             resp_flags;

  modport tester(
      output active,
      output group,
      output valid,
      output stage,
      output rotate,
      output data,
      output np_op,
      output np_control,
      output state_view,
      output start,
      output bank,
      output leg,
      output leg_self,
      output leg_source,
      output leg_level,
      output leg_low,
      output leg_far,
      output beat_source,
      output beat_store,
      output beat_level,
      output beat_low,
      output next_valid,
      output next_stage,
      output next_rotate,
      output next_beat_source,
      output next_beat_level,
      output next_beat_low,
      input resp_valid,
      input resp_data,
      input resp_flags
  );

  modport dut(
      input active,
      input group,
      input valid,
      input stage,
      input rotate,
      input data,
      input np_op,
      input np_control,
      input state_view,
      input start,
      input bank,
      input leg,
      input leg_self,
      input leg_source,
      input leg_level,
      input leg_low,
      input leg_far,
      input beat_source,
      input beat_store,
      input beat_level,
      input beat_low,
      output resp_valid,
      output resp_data,
      output resp_flags
  );

  // Shift network: sees the stimulus, returns nothing
  modport shifter(
      input active,
      input group,
      input valid,
      input stage,
      input rotate,
      input data,
      input np_op,
      input start,
      input leg,
      input leg_self,
      input leg_source,
      input leg_level,
      input leg_low,
      input leg_far,
      input beat_source,
      input beat_level,
      input beat_low,
      input next_valid,
      input next_stage,
      input next_rotate,
      input next_beat_source,
      input next_beat_level,
      input next_beat_low
  );
endinterface
