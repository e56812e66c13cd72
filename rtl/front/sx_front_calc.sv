// Job parameter calculator

module sx_front_calc
  import sx_pkg::*;
  import sx_front_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  job_t in_job,
    output logic out_valid,
    input  logic out_ready,
    output job_t out_job
);

  localparam int STAGES = 5;

  logic       valid[STAGES+1];
  logic       ready[STAGES+1];
  calc_work_t work [STAGES+1];

  // Start every derived field from zero
  always_comb begin
    work[0]            = '0;
    work[0].job.desc   = in_job.desc;
    work[0].job.handle = in_job.handle;
    work[0].job.offset = in_job.offset;
  end

  assign valid[0] = in_valid;
  assign in_ready = ready[0];
  assign out_valid = valid[STAGES];
  assign ready[STAGES] = out_ready;
  assign out_job = work[STAGES].job;

  sx_front_calc_segment u_segment (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid[0]),
      .in_ready (ready[0]),
      .in_work  (work[0]),
      .out_valid(valid[1]),
      .out_ready(ready[1]),
      .out_work (work[1])
  );

  sx_front_calc_split u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid[1]),
      .in_ready (ready[1]),
      .in_work  (work[1]),
      .out_valid(valid[2]),
      .out_ready(ready[2]),
      .out_work (work[2])
  );

  sx_front_calc_lift u_lift (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid[2]),
      .in_ready (ready[2]),
      .in_work  (work[2]),
      .out_valid(valid[3]),
      .out_ready(ready[3]),
      .out_work (work[3])
  );

  sx_front_calc_offset u_offset (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid[3]),
      .in_ready (ready[3]),
      .in_work  (work[3]),
      .out_valid(valid[4]),
      .out_ready(ready[4]),
      .out_work (work[4])
  );

  sx_front_calc_cover u_cover (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid[4]),
      .in_ready (ready[4]),
      .in_work  (work[4]),
      .out_valid(valid[5]),
      .out_ready(ready[5]),
      .out_work (work[5])
  );

  // Fields the calculator recomputes
  logic unused;
  assign unused = ^{in_job.tb_crc24, in_job.c, in_job.kprime, in_job.zc, in_job.ils,
                    in_job.zc_exp, in_job.filler, in_job.ncb, in_job.ncb_eff, in_job.k0,
                    in_job.e_low, in_job.e_high, in_job.r_high, in_job.row_len_low,
                    in_job.row_len_high, in_job.cover_low, in_job.cover_high, in_job.reject,
                    work[STAGES].rows, work[STAGES].b, work[STAGES].nlqm, work[STAGES].q,
                    work[STAGES].q_per_cb, work[STAGES].ncb_lbrm, work[STAGES].ncb_lbrm_over,
                    work[STAGES].k, work[STAGES].n, work[STAGES].kq,
                    work[STAGES].filler_start, work[STAGES].filler_end};

endmodule
