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
  outcome_e outcome;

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
