// Calculator stage handshake checker

module sx_front_stage_chk
  import sx_front_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic       in_ready,
    input calc_work_t in_work,
    input logic       out_valid,
    input logic       out_ready,
    input calc_work_t out_work
);

  // An offered result holds until the next stage takes it
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_work
  ));

  // A stage takes a job only when it has nothing to offer
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> !out_valid);

  // The handle and descriptor pass through unchanged
  logic              [sx_pkg::HANDLE_W-1:0] handle_q;
  sx_pkg::job_desc_t                        desc_q;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      handle_q <= in_work.job.handle;
      desc_q   <= in_work.job.desc;
    end
  end

  a_identity :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_work.job.handle == handle_q) && (out_work.job.desc == desc_q));

endmodule

bind sx_front_calc_segment sx_front_stage_chk u_sx_front_stage_chk (.*);
bind sx_front_calc_split sx_front_stage_chk u_sx_front_stage_chk (.*);
bind sx_front_calc_lift sx_front_stage_chk u_sx_front_stage_chk (.*);
bind sx_front_calc_offset sx_front_stage_chk u_sx_front_stage_chk (.*);
bind sx_front_calc_cover sx_front_stage_chk u_sx_front_stage_chk (.*);
