// Lookaside result writer layout part

module sx_out_dma_part
  import sx_pkg::*;
#(
    localparam int JOB_DEPTH   = 4,
    localparam int CPL_SLOTS   = 4,
    localparam int BURST_DEPTH = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // Result buffers in queue order
    input  logic                  job_valid,
    output logic                  job_ready,
    input  logic [AXI_ADDR_W-1:5] job_addr,
    input  logic [          31:0] job_size,
    input  logic [HOST_TAG_W-1:0] job_tag,
    // LLR packets passed on, with their read errors
    input  logic                  packet_done,
    input  logic                  packet_error,
    // Result packets from the output unit
    input  logic                  res_tvalid,
    output logic                  res_tready,
    input  logic [ RES_BUS_W-1:0] res_tdata,
    input  logic                  res_tlast,
    // Completion ring
    input  logic [AXI_ADDR_W-1:5] cpl_base,
    input  logic [           3:0] cpl_log2,
    input  logic [          10:0] cpl_tail,
    output logic [          10:0] cpl_head,
    output logic                  cpl_written,
    output logic [           2:0] entry_landed,
    // Host write address
    output logic [  AXI_ID_W-1:0] host_awid,
    output logic [AXI_ADDR_W-1:0] host_awaddr,
    output logic [           7:0] host_awlen,
    output logic [           2:0] host_awsize,
    output logic [           1:0] host_awburst,
    output logic [           3:0] host_awcache,
    output logic [           2:0] host_awprot,
    output logic                  host_awvalid,
    input  logic                  host_awready,
    // Host write data
    output logic [AXI_DATA_W-1:0] host_wdata,
    output logic [AXI_STRB_W-1:0] host_wstrb,
    output logic                  host_wlast,
    output logic                  host_wvalid,
    input  logic                  host_wready,
    // Host write response
    input  logic [  AXI_ID_W-1:0] host_bid,
    input  logic [           1:0] host_bresp,
    input  logic                  host_bvalid,
    output logic                  host_bready
);

  sx_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W)
  ) host ();
  sx_axis_if #(.DATA_W(RES_BUS_W)) res_in ();

  // Write channels. The writer drives constants on its read channels, so
  // they are left unconnected.
  assign host_awid     = host.awid;
  assign host_awaddr   = host.awaddr;
  assign host_awlen    = host.awlen;
  assign host_awsize   = host.awsize;
  assign host_awburst  = host.awburst;
  assign host_awcache  = host.awcache;
  assign host_awprot   = host.awprot;
  assign host_awvalid  = host.awvalid;
  assign host.awready  = host_awready;
  assign host_wdata    = host.wdata;
  assign host_wstrb    = host.wstrb;
  assign host_wlast    = host.wlast;
  assign host_wvalid   = host.wvalid;
  assign host.wready   = host_wready;
  assign host.bid      = host_bid;
  assign host.bresp    = host_bresp;
  assign host.bvalid   = host_bvalid;
  assign host_bready   = host.bready;
  assign host.arready  = 1'b0;
  assign host.rid      = '0;
  assign host.rdata    = '0;
  assign host.rresp    = '0;
  assign host.rlast    = 1'b0;
  assign host.rvalid   = 1'b0;

  // Result stream
  assign res_in.tvalid = res_tvalid;
  assign res_tready    = res_in.tready;
  assign res_in.tdata  = res_tdata;
  assign res_in.tlast  = res_tlast;

  // Writer with 4 jobs, completion slots and bursts queued instead of 32, 8 and 8
  sx_out_dma #(
      .JOB_DEPTH  (JOB_DEPTH),
      .CPL_SLOTS  (CPL_SLOTS),
      .BURST_DEPTH(BURST_DEPTH)
  ) u_dma (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job_addr    (job_addr),
      .job_size    (job_size),
      .job_tag     (job_tag),
      .packet_done (packet_done),
      .packet_error(packet_error),
      .res_in      (res_in),
      .cpl_base    (cpl_base),
      .cpl_log2    (cpl_log2),
      .cpl_tail    (cpl_tail),
      .cpl_head    (cpl_head),
      .cpl_written (cpl_written),
      .entry_landed(entry_landed),
      .host        (host)
  );

endmodule
