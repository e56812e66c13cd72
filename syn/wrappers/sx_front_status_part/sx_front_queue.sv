// Job queue stand-in of the status layout part

module sx_front_queue
  import sx_pkg::*;
  import sx_front_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Push from the registers
    input  logic                       push,
    input  job_desc_t                  push_desc,
    input  logic        [OFFSET_W-1:0] push_offset,
    output handle_t                    push_handle,
    output logic        [  HANDLE_W:0] outstanding,
    output logic                       full,
    input  logic                       abort_pending,
    // Epoch manager
    input  logic                       abort_valid,
    input  logic                       cancel_active,
    input  array_mode_e                mode,
    output logic                       queue_empty,
    // Calculator
    output logic                       calc_in_valid,
    input  logic                       calc_in_ready,
    output job_t                       calc_in_job,
    input  logic                       calc_out_valid,
    output logic                       calc_out_ready,
    input  job_t                       calc_out_job,
    // Computed records to the job table
    output logic                       record_write,
    output job_t                       record,
    // Head of the jobs not yet dispatched
    output logic                       head_valid,
    input  logic                       head_ready,
    output start_info_t                head,
    output logic                       head_cancel,
    // Dispatch decisions
    input  logic                       dispatch_valid,
    input  handle_t                    dispatch_handle,
    // Freeing handles
    input  logic        [    JOBS-1:0] final_state,
    input  logic        [    JOBS-1:0] taken_all
);

  localparam int INPUT_W = 1 + $bits(
      job_desc_t
  ) + OFFSET_W + 1 + 1 + 1 + $bits(
      array_mode_e
  ) + 1 + 1 + $bits(
      job_t
  ) + 1 + 1 + HANDLE_W + JOBS + JOBS;
  localparam int OUTPUT_W = HANDLE_W + (HANDLE_W + 1) + 1 + 1 + 1 + $bits(
      job_t
  ) + 1 + 1 + $bits(
      job_t
  ) + 1 + $bits(
      start_info_t
  ) + 1;
  localparam int SPAN = (INPUT_W > OUTPUT_W) ? INPUT_W : OUTPUT_W;

  logic [ INPUT_W-1:0] inputs;
  logic [ INPUT_W-1:0] inputs_q;
  logic [OUTPUT_W-1:0] outputs;

  // Gather every input
  assign inputs = {
    push,
    push_desc,
    push_offset,
    abort_pending,
    abort_valid,
    cancel_active,
    mode,
    calc_in_ready,
    calc_out_valid,
    calc_out_job,
    head_ready,
    dispatch_valid,
    dispatch_handle,
    final_state,
    taken_all
  };

  // Register them
  always_ff @(posedge clk) begin
    if (!rst_n) inputs_q <= '0;
    else inputs_q <= inputs;
  end

  // Spread the registered inputs over the outputs
  always_comb begin
    outputs = '0;
    for (int i = 0; i < SPAN; i++) outputs[i%OUTPUT_W] = outputs[i%OUTPUT_W] ^ inputs_q[i%INPUT_W];
  end

  assign {
    push_handle,
    outstanding,
    full,
    queue_empty,
    calc_in_valid,
    calc_in_job,
    calc_out_ready,
    record_write,
    record,
    head_valid,
    head,
    head_cancel
  } = outputs;

endmodule
