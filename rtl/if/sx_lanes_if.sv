// Column of posteriors on the physical lanes

interface sx_lanes_if
  import sx_pkg::*;
();
  logic                         valid;
  logic [LANES-1:0][POST_W-1:0] data;

  modport source(output valid, output data);

  modport sink(input valid, input data);
endinterface
