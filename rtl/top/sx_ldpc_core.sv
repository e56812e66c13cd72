// Decoder core shared by both variants

module sx_ldpc_core
  import sx_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           sx_apb_if.completer apb,
           sx_axis_if.sink     llr_in,
           sx_axis_if.source   res_out,
           sx_axi_if.manager   sb,
    output logic               irq
);

  // Job records, one hand-off per consumer
  sx_job_if job_intake ();
  sx_job_if job_raterec ();
  sx_job_if job_combiner ();
  sx_job_if job_output ();

  // Load path
  sx_ctx_if ctx ();
  sx_run_if runs ();
  sx_ibuf_if ibuf ();
  sx_load_if load ();

  // Decode loop
  sx_bank_if bank ();
  sx_shift_if shift ();
  sx_lanes_if lanes ();
  sx_np_if np ();
  sx_check_if check ();
  sx_readout_if readout ();

  // Status, epochs and repair
  sx_status_if status_intake ();
  sx_status_if status_combiner ();
  sx_status_if status_output ();
  sx_status_if status_front ();
  sx_epoch_if epoch ();
  sx_commit_if ctx_commit ();
  sx_commit_if msg ();
  sx_drain_if drain_combiner ();
  sx_drain_if drain_output ();
  sx_packet_if packet_intake ();
  sx_repair_if repair ();
  sx_lane_test_if lane_test ();
  sx_sweep_if sweep ();
  sx_cfg_if cfg ();

  // Job front end
  sx_job_front u_front (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb            (apb),
      .job_intake     (job_intake.source),
      .job_raterec    (job_raterec.source),
      .job_combiner   (job_combiner.source),
      .job_output     (job_output.source),
      .ctx            (ctx.requester),
      .epoch          (epoch.front),
      .status_intake  (status_intake.collector),
      .status_combiner(status_combiner.collector),
      .status_output  (status_output.collector),
      .status_front   (status_front.reporter),
      .packet_intake  (packet_intake.collector),
      .cfg            (cfg.registers),
      .irq            (irq)
  );

  // LLR intake
  sx_llr_intake u_intake (
      .clk   (clk),
      .rst_n (rst_n),
      .llr_in(llr_in),
      .job   (job_intake.sink),
      .runs  (runs.source),
      .status(status_intake.reporter),
      .packet(packet_intake.reporter)
  );

  // Rate recovery
  sx_rate_recovery u_raterec (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_raterec.sink),
      .runs (runs.sink),
      .ibuf (ibuf.writer)
  );

  // HARQ combiner and soft-buffer DMA
  sx_harq_combiner u_combiner (
      .clk   (clk),
      .rst_n (rst_n),
      .job   (job_combiner.sink),
      .ctx   (ctx.holder),
      .ibuf  (ibuf.reader),
      .sb    (sb),
      .load  (load.loader),
      .commit(ctx_commit.follower),
      .drain (drain_combiner.reporter),
      .status(status_combiner.reporter),
      .cfg   (cfg.soft_buffer)
  );

  // Code-block LLR store
  sx_llr_store u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (load.store),
      .bank   (bank.store),
      .readout(readout.store),
      .repair (repair.user),
      .sweep  (sweep.store)
  );

  // Layer sequencer
  sx_layer_seq u_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .bank  (bank.sequencer),
      .shift (shift.control),
      .np    (np.sequencer),
      .check (check.sequencer),
      .sweep (sweep.sequencer),
      .cfg   (cfg.decoder),
      .repair(repair.user)
  );

  // Cyclic shift network
  sx_shift_network u_shift (
      .clk   (clk),
      .rst_n (rst_n),
      .bank  (bank.datapath_in),
      .shift (shift.network),
      .repair(repair.user),
      .test  (lane_test.shifter),
      .lanes (lanes.source)
  );

  // Node-processor array
  sx_np_array u_array (
      .clk   (clk),
      .rst_n (rst_n),
      .np    (np.array),
      .lanes (lanes.sink),
      .bank  (bank.datapath_out),
      .repair(repair.user),
      .test  (lane_test.dut)
  );

  // CRC and output, with the error flags of the intake and the combiner for
  // the trailers
  sx_crc_output u_output (
      .clk            (clk),
      .rst_n          (rst_n),
      .job            (job_output.sink),
      .check          (check.output_unit),
      .readout        (readout.reader),
      .repair         (repair.user),
      .res            (res_out),
      .status         (status_output.reporter),
      .status_front   (status_front.collector),
      .status_intake  (status_intake.collector),
      .status_combiner(status_combiner.collector),
      .drain          (drain_output.reporter),
      .msg            (msg.follower)
  );

  // Online test and repair
  sx_online_test u_online (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch         (epoch.manager),
      .ctx_commit    (ctx_commit.manager),
      .msg           (msg.manager),
      .drain_combiner(drain_combiner.manager),
      .drain_output  (drain_output.manager),
      .repair        (repair.manager),
      .lane_test     (lane_test.tester),
      .cfg           (cfg.tester),
      .sweep         (sweep.tester)
  );

  // Count soft-buffer writes awaiting their response. The epoch manager
  // also waits for every started job's drain report, which covers writes
  // the combiner has queued but not yet issued.
  sx_sb_write_count u_sb_writes (
      .clk     (clk),
      .rst_n   (rst_n),
      .aw_valid(sb.awvalid),
      .aw_ready(sb.awready),
      .w_valid (sb.wvalid),
      .b_valid (sb.bvalid),
      .b_ready (sb.bready),
      .idle    (sweep.sb_writes_idle)
  );

endmodule
