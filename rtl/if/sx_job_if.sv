// Job record hand-off from the front end to one consumer

interface sx_job_if
  import sx_pkg::*;
();
  logic valid;
  logic ready;
  job_t job;
  epoch_t epoch;
  // Clear for a job that completes without decoding (rejected, cancelled
  // or array failed); its LLR packet is still drained and its result sent.
  logic decode;
  // 0 decoded, 1 rejected, 2 cancelled, 3 array failed, as in the trailer
  logic [1:0] outcome;

  modport source(
      output valid,
      input ready,
      output job,
      output epoch,
      output decode,
      output outcome
  );

  modport sink(input valid, output ready, input job, input epoch, input decode, input outcome);
endinterface
