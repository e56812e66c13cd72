// Rotation control for the shift network

interface sx_shift_if
  import sx_pkg::*;
();
  // Valid in the cycle the bank read data arrives (read issue + BANK_LAT)
  logic                 valid;
  logic [SHIFT_W-1:0]   rotate;
  zc_t                  zc;
  // Half width: second pass over the odd sub-vector
  logic                 odd_pass;

  modport control(output valid, output rotate, output zc, output odd_pass);

  modport network(input valid, input rotate, input zc, input odd_pass);
endinterface
