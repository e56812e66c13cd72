// Cover point binding, in both tops through their core

bind sx_ldpc_core sx_cover_points u_sx_cover_points (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_valid   (job_combiner.valid),
    .job_ready   (job_combiner.ready),
    .job_decode  (job_combiner.decode),
    .job         (job_combiner.job),
    .res_tvalid  (res_out.tvalid),
    .res_tready  (res_out.tready),
    .res_tdata   (res_out.tdata),
    .res_tlast   (res_out.tlast),
    .mode        (repair.mode),
    .group_enable(repair.group_enable),
    .half_high   (repair.half_high)
);
