// Commit and abort of HARQ contexts, and the matching output messages

interface sx_commit_if
  import sx_pkg::*;
();
  typedef enum logic {
    ACTION_COMMIT = 1'b0,
    ACTION_ABORT  = 1'b1
  } action_e;

  // Abort applies to every uncommitted epoch up to and including epoch
  logic    valid;
  logic    ready;
  action_e action;
  epoch_t  epoch;

  modport manager(output valid, input ready, output action, output epoch);

  modport follower(input valid, output ready, input action, input epoch);
endinterface
