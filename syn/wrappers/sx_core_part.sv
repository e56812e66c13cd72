// Decoder core layout part

module sx_core_part
  import sx_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    // Soft-buffer write handshakes, the valids and ready from the combiner
    input  logic sb_awvalid,
    input  logic sb_awready,
    input  logic sb_wvalid,
    input  logic sb_bvalid,
    input  logic sb_bready,
    // Write count result to the online test
    output logic sb_writes_idle
);

  sx_apb_if apb ();
  sx_axis_if #(.DATA_W(LLR_BUS_W)) llr_in ();
  sx_axis_if #(.DATA_W(RES_BUS_W)) res_out ();
  sx_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W)
  ) sb ();

  // Drive the write handshakes. The combiner stand-in takes the valids and
  // the response ready from the low read data bits, because a port of the
  // core that the part drove as well would have two drivers.
  always_comb begin
    sb.rdata    = '0;
    sb.rdata[0] = sb_awvalid;
    sb.rdata[1] = sb_wvalid;
    sb.rdata[2] = sb_bready;
  end

  assign sb.awready     = sb_awready;
  assign sb.bvalid      = sb_bvalid;

  // Take the idle flag, which the online test and output stand-ins pass to
  // the result stream
  assign sb_writes_idle = res_out.tvalid;

  sx_ldpc_core u_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb    (apb.completer),
      .llr_in (llr_in.sink),
      .res_out(res_out.source),
      .sb     (sb.manager),
      .irq    ()
  );

endmodule
