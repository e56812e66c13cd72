// Job calculator stand-in of the status layout part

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

  localparam int INPUT_W = 1 + $bits(job_t) + 1;
  localparam int OUTPUT_W = 1 + 1 + $bits(job_t);
  localparam int SPAN = (INPUT_W > OUTPUT_W) ? INPUT_W : OUTPUT_W;

  logic [ INPUT_W-1:0] inputs;
  logic [ INPUT_W-1:0] inputs_q;
  logic [OUTPUT_W-1:0] outputs;

  // Gather every input
  assign inputs = {in_valid, in_job, out_ready};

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

  assign {in_ready, out_valid, out_job} = outputs;

endmodule
