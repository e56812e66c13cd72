// Job delivery stand-in of the status layout part

module sx_front_deliver
  import sx_pkg::*;
  import sx_front_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // Push clears an entry
    input  logic                push,
    input  handle_t             push_handle,
    // Computed records
    input  logic                record_write,
    input  job_t                record,
    // Dispatch decisions
    input  logic                dispatch_valid,
    input  handle_t             dispatch_handle,
    input  outcome_e            dispatch_kind,
    input  reject_e             dispatch_reject,
    input  epoch_t              dispatch_epoch,
    // Consumers
    output logic                out_valid      [CONSUMERS],
    input  logic                out_ready      [CONSUMERS],
    output job_t                out_job        [CONSUMERS],
    output epoch_t              out_epoch      [CONSUMERS],
    output logic                out_decode     [CONSUMERS],
    output outcome_e            out_outcome    [CONSUMERS],
    // Packets the intake has taken whole
    input  logic                packet_valid,
    input  handle_t             packet_handle,
    // Entries every consumer has taken
    output logic     [JOBS-1:0] taken_all
);

  localparam int CONSUMER_W = 1 + $bits(job_t) + $bits(epoch_t) + 1 + $bits(outcome_e);
  localparam int INPUT_W = 1 + HANDLE_W + 1 + $bits(
      job_t
  ) + 1 + HANDLE_W + $bits(
      outcome_e
  ) + $bits(
      reject_e
  ) + $bits(
      epoch_t
  ) + CONSUMERS + 1 + HANDLE_W;
  localparam int OUTPUT_W = CONSUMERS * CONSUMER_W + JOBS;
  localparam int SPAN = (INPUT_W > OUTPUT_W) ? INPUT_W : OUTPUT_W;

  logic [  INPUT_W-1:0] inputs;
  logic [  INPUT_W-1:0] inputs_q;
  logic [ OUTPUT_W-1:0] outputs;
  logic [CONSUMERS-1:0] ready;

  // Gather every input
  always_comb begin
    for (int k = 0; k < CONSUMERS; k++) ready[k] = out_ready[k];
  end

  assign inputs = {
    push,
    push_handle,
    record_write,
    record,
    dispatch_valid,
    dispatch_handle,
    dispatch_kind,
    dispatch_reject,
    dispatch_epoch,
    ready,
    packet_valid,
    packet_handle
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

  always_comb begin
    for (int k = 0; k < CONSUMERS; k++) begin
      {out_valid[k], out_job[k], out_epoch[k], out_decode[k], out_outcome[k]} =
          outputs[k*CONSUMER_W+:CONSUMER_W];
    end
  end

  assign taken_all = outputs[CONSUMERS*CONSUMER_W+:JOBS];

endmodule
