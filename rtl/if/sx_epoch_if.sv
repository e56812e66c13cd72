// Epoch control between the online test unit and the front end

interface sx_epoch_if
  import sx_pkg::*;
();
  // Front end to epoch manager. A start is pending from the cycle its
  // request reaches the context table until the table answers it.
  // start_blocked pulses a cycle after the table refuses the head's start
  // because its slot is pending in an older epoch.
  logic        start_pending;
  logic        job_started;
  logic        start_blocked;
  logic        queue_empty;
  logic        close_request;
  logic        abort_ack;

  // Epoch manager to front end
  logic        start_allowed;
  epoch_t      epoch;
  logic        commit_valid;
  epoch_t      commit_epoch;
  logic        abort_valid;
  logic        cancel_active;
  array_mode_e mode;

  modport front(
      output start_pending,
      output job_started,
      output start_blocked,
      output queue_empty,
      output close_request,
      output abort_ack,
      input start_allowed,
      input epoch,
      input commit_valid,
      input commit_epoch,
      input abort_valid,
      input cancel_active,
      input mode
  );

  modport manager(
      input start_pending,
      input job_started,
      input start_blocked,
      input queue_empty,
      input close_request,
      input abort_ack,
      output start_allowed,
      output epoch,
      output commit_valid,
      output commit_epoch,
      output abort_valid,
      output cancel_active,
      output mode
  );
endinterface
