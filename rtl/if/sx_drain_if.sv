// Per job drain reports to the epoch manager

interface sx_drain_if
  import sx_pkg::*;
();
  logic    valid;
  handle_t handle;
  epoch_t  epoch;

  modport reporter(output valid, output handle, output epoch);

  modport manager(input valid, input handle, input epoch);
endinterface
