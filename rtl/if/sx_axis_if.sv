// AXI4-Stream channel

interface sx_axis_if #(
    parameter int DATA_W = 512
) ();
  logic              tvalid;
  logic              tready;
  logic [DATA_W-1:0] tdata;
  logic              tlast;

  modport source(output tvalid, input tready, output tdata, output tlast);

  modport sink(input tvalid, output tready, input tdata, input tlast);
endinterface
