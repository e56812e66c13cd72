// Lookaside LLR reader with flat ports

module sx_intake_dma_flat
  import sx_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // Jobs in queue order
    input  logic                  job_valid,
    output logic                  job_ready,
    input  logic [AXI_ADDR_W-1:6] job_addr,
    input  logic [       G_W-1:0] job_g,
    // Host read address
    output logic [  AXI_ID_W-1:0] host_arid,
    output logic [AXI_ADDR_W-1:0] host_araddr,
    output logic [           7:0] host_arlen,
    output logic [           2:0] host_arsize,
    output logic [           1:0] host_arburst,
    output logic [           3:0] host_arcache,
    output logic [           2:0] host_arprot,
    output logic                  host_arvalid,
    input  logic                  host_arready,
    // Host read data
    input  logic [  AXI_ID_W-1:0] host_rid,
    input  logic [AXI_DATA_W-1:0] host_rdata,
    input  logic [           1:0] host_rresp,
    input  logic                  host_rlast,
    input  logic                  host_rvalid,
    output logic                  host_rready,
    // LLR packets into the intake
    output logic                  llr_tvalid,
    input  logic                  llr_tready,
    output logic [ LLR_BUS_W-1:0] llr_tdata,
    output logic                  llr_tlast,
    output logic                  packet_done,
    output logic                  packet_error
);

  sx_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W)
  ) host ();
  sx_axis_if #(.DATA_W(LLR_BUS_W)) llr_out ();

  // Read channels. The reader drives constants on its write channels, so
  // they are left unconnected.
  assign host_arid      = host.arid;
  assign host_araddr    = host.araddr;
  assign host_arlen     = host.arlen;
  assign host_arsize    = host.arsize;
  assign host_arburst   = host.arburst;
  assign host_arcache   = host.arcache;
  assign host_arprot    = host.arprot;
  assign host_arvalid   = host.arvalid;
  assign host.arready   = host_arready;
  assign host.rid       = host_rid;
  assign host.rdata     = host_rdata;
  assign host.rresp     = host_rresp;
  assign host.rlast     = host_rlast;
  assign host.rvalid    = host_rvalid;
  assign host_rready    = host.rready;
  assign host.awready   = 1'b0;
  assign host.wready    = 1'b0;
  assign host.bid       = '0;
  assign host.bresp     = '0;
  assign host.bvalid    = 1'b0;

  // LLR stream
  assign llr_tvalid     = llr_out.tvalid;
  assign llr_out.tready = llr_tready;
  assign llr_tdata      = llr_out.tdata;
  assign llr_tlast      = llr_out.tlast;

  // Reader
  sx_intake_dma u_dma (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job_addr    (job_addr),
      .job_g       (job_g),
      .host        (host),
      .llr_out     (llr_out),
      .packet_done (packet_done),
      .packet_error(packet_error)
  );

endmodule
