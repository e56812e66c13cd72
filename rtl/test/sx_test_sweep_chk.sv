// Sweep engine checker

module sx_test_sweep_chk
  import sx_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               test_request,
    input logic               test_grant,
    input logic               active,
    input logic               valid,
    input logic [        1:0] stage,
    input logic [SHIFT_W-1:0] rotate,
    input logic [GROUP_W-1:0] beat_source,
    input logic [        3:0] beat_level,
    input logic               beat_low,
    input logic               next_valid,
    input logic [        1:0] next_stage,
    input logic [SHIFT_W-1:0] next_rotate,
    input logic [GROUP_W-1:0] next_beat_source,
    input logic [        3:0] next_beat_level,
    input logic               next_beat_low
);

  // Drive the group only while the array is granted
  a_active_granted :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> test_request && test_grant);

  a_valid_active :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> active);

  // Keep the request until the group test ends
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) active |=> test_request || !active);

  // Foresee each beat's shift network steering a cycle ahead
  a_next_valid :
  assert property (@(posedge clk) disable iff (!rst_n) active |=> valid == $past(next_valid));

  a_next_stage :
  assert property (@(posedge clk) disable iff (!rst_n) active && next_valid |=> stage == $past(
      next_stage
  ));

  a_next_rotate :
  assert property (@(posedge clk) disable iff (!rst_n) active && next_valid |=> rotate == $past(
      next_rotate
  ));

  a_next_beat_source :
  assert property (@(posedge clk) disable iff (!rst_n) active && next_valid |=> beat_source == $past(
      next_beat_source
  ));

  a_next_beat_level :
  assert property (@(posedge clk) disable iff (!rst_n) active && next_valid |=> beat_level == $past(
      next_beat_level
  ));

  a_next_beat_low :
  assert property (@(posedge clk) disable iff (!rst_n) active && next_valid |=> beat_low == $past(
      next_beat_low
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !test_request && !active);

endmodule

bind sx_test_sweep sx_test_sweep_chk u_sweep_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .test_request    (request_q),
    .test_grant      (sweep.test_grant),
    .active          (active_q),
    .valid           (beat_valid_q),
    .stage           (lane_test.stage),
    .rotate          (lane_test.rotate),
    .beat_source     (lane_test.beat_source),
    .beat_level      (lane_test.beat_level),
    .beat_low        (lane_test.beat_low),
    .next_valid      (lane_test.next_valid),
    .next_stage      (lane_test.next_stage),
    .next_rotate     (lane_test.next_rotate),
    .next_beat_source(lane_test.next_beat_source),
    .next_beat_level (lane_test.next_beat_level),
    .next_beat_low   (lane_test.next_beat_low)
);
