// Sweep engine checker

module sx_test_sweep_chk (
    input logic clk,
    input logic rst_n,
    input logic test_request,
    input logic test_grant,
    input logic active,
    input logic valid
);

  // Drive the group only while the array is granted
  a_active_granted :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> test_request && test_grant);

  a_valid_active :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> active);

  // Keep the request until the group test ends
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) active |=> test_request || !active);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !test_request && !active);

endmodule

bind sx_test_sweep sx_test_sweep_chk u_sweep_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .test_request(request_q),
    .test_grant  (sweep.test_grant),
    .active      (active_q),
    .valid       (beat_valid_q)
);
