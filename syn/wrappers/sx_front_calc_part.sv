// Job calculator layout part

module sx_front_calc_part
  import sx_pkg::*;
  import sx_front_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    output logic       in_ready,
    input  job_t       in_job,
    // Work record after the lifting stage
    output logic       out_valid,
    input  logic       out_ready,
    output calc_work_t out_work
);

  localparam int STAGES = 3;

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

  assign valid[0]      = in_valid;
  assign in_ready      = ready[0];
  assign out_valid     = valid[STAGES];
  assign ready[STAGES] = out_ready;
  assign out_work      = work[STAGES];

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

  // Fields the calculator recomputes
  logic unused;
  assign unused = ^{in_job.tb_crc24, in_job.c, in_job.kprime, in_job.zc, in_job.ils,
                    in_job.zc_exp, in_job.filler, in_job.ncb, in_job.ncb_eff, in_job.k0,
                    in_job.e_low, in_job.e_high, in_job.r_high, in_job.row_len_low,
                    in_job.row_len_high, in_job.cover_low, in_job.cover_high, in_job.reject};

endmodule
