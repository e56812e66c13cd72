// Rotation control for the shift network

interface sx_shift_if
  import sx_pkg::*;
();
  // Rotation of the next column, valid in the cycle before its bank read
  // data arrives (the read issue cycle). The network registers its level
  // selects from these.
  logic [SHIFT_W-1:0] next_rotate;
  logic               next_odd_pass;

  // Column control, valid in the cycle the bank read data arrives (read
  // issue + BANK_LAT). The network reads only valid, and checkers and
  // testbench monitors read the rotation of the column here.
  logic               valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SHIFT_W-1:0] rotate;
  /* verilator lint_on UNUSEDSIGNAL */
  zc_t                zc;
  // Half width: second pass over the odd sub-vector
  /* verilator lint_off UNUSEDSIGNAL */
  logic               odd_pass;
  /* verilator lint_on UNUSEDSIGNAL */

  modport control(
      output next_rotate,
      output next_odd_pass,
      output valid,
      output rotate,
      output zc,
      output odd_pass
  );

  modport network(
      input next_rotate,
      input next_odd_pass,
      input valid,
      input rotate,
      input zc,
      input odd_pass
  );
endinterface
