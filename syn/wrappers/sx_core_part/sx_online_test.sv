// Online test stand-in of the core layout part

module sx_online_test (
    input logic clk,
    input logic rst_n,

    sx_epoch_if.manager    epoch,
    sx_commit_if.manager   ctx_commit,
    sx_commit_if.manager   msg,
    sx_drain_if.manager    drain_combiner,
    sx_drain_if.manager    drain_output,
    sx_repair_if.manager   repair,
    sx_lane_test_if.tester lane_test,
    sx_cfg_if.tester       cfg,
    sx_sweep_if.tester     sweep
);

  // Pass the soft-buffer idle flag on toward a port of the part, through
  // the output stand-in
  assign msg.valid = sweep.sb_writes_idle;

endmodule
