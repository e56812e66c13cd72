// Lookaside front layout part

module sx_lookaside_front_part
  import sx_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic irq,

    // Register bus
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // Host write address
    output logic [  AXI_ID_W-1:0] m_host_awid,
    output logic [AXI_ADDR_W-1:0] m_host_awaddr,
    output logic [           7:0] m_host_awlen,
    output logic [           2:0] m_host_awsize,
    output logic [           1:0] m_host_awburst,
    output logic [           3:0] m_host_awcache,
    output logic [           2:0] m_host_awprot,
    output logic                  m_host_awvalid,
    input  logic                  m_host_awready,

    // Host write data
    output logic [AXI_DATA_W-1:0] m_host_wdata,
    output logic [AXI_STRB_W-1:0] m_host_wstrb,
    output logic                  m_host_wlast,
    output logic                  m_host_wvalid,
    input  logic                  m_host_wready,

    // Host write response
    input  logic [AXI_ID_W-1:0] m_host_bid,
    input  logic [         1:0] m_host_bresp,
    input  logic                m_host_bvalid,
    output logic                m_host_bready,

    // Host read address
    output logic [  AXI_ID_W-1:0] m_host_arid,
    output logic [AXI_ADDR_W-1:0] m_host_araddr,
    output logic [           7:0] m_host_arlen,
    output logic [           2:0] m_host_arsize,
    output logic [           1:0] m_host_arburst,
    output logic [           3:0] m_host_arcache,
    output logic [           2:0] m_host_arprot,
    output logic                  m_host_arvalid,
    input  logic                  m_host_arready,

    // Host read data
    input  logic [  AXI_ID_W-1:0] m_host_rid,
    input  logic [AXI_DATA_W-1:0] m_host_rdata,
    input  logic [           1:0] m_host_rresp,
    input  logic                  m_host_rlast,
    input  logic                  m_host_rvalid,
    output logic                  m_host_rready,

    // Core register bus
    output logic [APB_ADDR_W-1:0] core_paddr,
    output logic                  core_psel,
    output logic                  core_penable,
    output logic                  core_pwrite,
    output logic [APB_DATA_W-1:0] core_pwdata,
    output logic [           3:0] core_pstrb,
    output logic [           2:0] core_pprot,
    input  logic [APB_DATA_W-1:0] core_prdata,
    input  logic                  core_pready,
    input  logic                  core_pslverr,
    input  logic                  core_irq,

    // Jobs pushed to the DMA engines
    output logic                  push_done,
    output logic [AXI_ADDR_W-1:6] llr_addr,
    output logic [       G_W-1:0] llr_g,
    output logic [AXI_ADDR_W-1:5] res_addr,
    output logic [          31:0] res_size,
    output logic [HOST_TAG_W-1:0] res_tag,
    input  logic                  llr_room,
    input  logic                  res_room,
    input  logic                  packet_done,
    input  logic                  packet_error,

    // Completion ring
    output logic [AXI_ADDR_W-1:5] cpl_base,
    output logic [           3:0] cpl_log2,
    output logic [          10:0] cpl_tail,
    input  logic [          10:0] cpl_head,
    input  logic                  cpl_written,
    input  logic [           2:0] entry_landed,

    // LLR reader read channels
    input  logic [AXI_ADDR_W-1:0] llr_araddr,
    input  logic [           7:0] llr_arlen,
    input  logic                  llr_arvalid,
    output logic                  llr_arready,
    output logic [  AXI_ID_W-1:0] llr_rid,
    output logic [AXI_DATA_W-1:0] llr_rdata,
    output logic [           1:0] llr_rresp,
    output logic                  llr_rlast,
    output logic                  llr_rvalid,
    input  logic                  llr_rready,

    // Result writer write channels
    input  logic [AXI_ADDR_W-1:0] res_awaddr,
    input  logic [           7:0] res_awlen,
    input  logic                  res_awvalid,
    output logic                  res_awready,
    input  logic [AXI_DATA_W-1:0] res_wdata,
    input  logic [AXI_STRB_W-1:0] res_wstrb,
    input  logic                  res_wlast,
    input  logic                  res_wvalid,
    output logic                  res_wready,
    output logic [  AXI_ID_W-1:0] res_bid,
    output logic [           1:0] res_bresp,
    output logic                  res_bvalid,
    input  logic                  res_bready
);

  sx_apb_if apb ();
  sx_apb_if core_apb ();
  sx_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W)
  ) host ();
  sx_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W)
  ) host_desc ();
  sx_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W)
  ) host_llr ();
  sx_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W)
  ) host_res ();

  logic [AXI_ADDR_W-1:6]       ring_base;
  logic [           3:0]       ring_log2;
  logic [          10:0]       ring_head;
  logic [          10:0]       ring_tail;
  logic                        desc_error;
  logic                        push_valid;
  logic [           3:0][31:0] push_words;

  // Register bus
  assign apb.paddr        = apb_paddr;
  assign apb.psel         = apb_psel;
  assign apb.penable      = apb_penable;
  assign apb.pwrite       = apb_pwrite;
  assign apb.pwdata       = apb_pwdata;
  assign apb.pstrb        = apb_pstrb;
  assign apb.pprot        = apb_pprot;
  assign apb_prdata       = apb.prdata;
  assign apb_pready       = apb.pready;
  assign apb_pslverr      = apb.pslverr;

  // Host manager
  assign m_host_awid      = host.awid;
  assign m_host_awaddr    = host.awaddr;
  assign m_host_awlen     = host.awlen;
  assign m_host_awsize    = host.awsize;
  assign m_host_awburst   = host.awburst;
  assign m_host_awcache   = host.awcache;
  assign m_host_awprot    = host.awprot;
  assign m_host_awvalid   = host.awvalid;
  assign host.awready     = m_host_awready;
  assign m_host_wdata     = host.wdata;
  assign m_host_wstrb     = host.wstrb;
  assign m_host_wlast     = host.wlast;
  assign m_host_wvalid    = host.wvalid;
  assign host.wready      = m_host_wready;
  assign host.bid         = m_host_bid;
  assign host.bresp       = m_host_bresp;
  assign host.bvalid      = m_host_bvalid;
  assign m_host_bready    = host.bready;
  assign m_host_arid      = host.arid;
  assign m_host_araddr    = host.araddr;
  assign m_host_arlen     = host.arlen;
  assign m_host_arsize    = host.arsize;
  assign m_host_arburst   = host.arburst;
  assign m_host_arcache   = host.arcache;
  assign m_host_arprot    = host.arprot;
  assign m_host_arvalid   = host.arvalid;
  assign host.arready     = m_host_arready;
  assign host.rid         = m_host_rid;
  assign host.rdata       = m_host_rdata;
  assign host.rresp       = m_host_rresp;
  assign host.rlast       = m_host_rlast;
  assign host.rvalid      = m_host_rvalid;
  assign m_host_rready    = host.rready;

  // Core side
  assign core_paddr       = core_apb.paddr;
  assign core_psel        = core_apb.psel;
  assign core_penable     = core_apb.penable;
  assign core_pwrite      = core_apb.pwrite;
  assign core_pwdata      = core_apb.pwdata;
  assign core_pstrb       = core_apb.pstrb;
  assign core_pprot       = core_apb.pprot;
  assign core_apb.prdata  = core_prdata;
  assign core_apb.pready  = core_pready;
  assign core_apb.pslverr = core_pslverr;

  // Lookaside registers and job push
  sx_front_ring_regs u_ring_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .host        (apb.completer),
      .core        (core_apb.requester),
      .core_irq    (core_irq),
      .irq         (irq),
      .ring_base   (ring_base),
      .ring_log2   (ring_log2),
      .ring_head   (ring_head),
      .ring_tail   (ring_tail),
      .desc_error  (desc_error),
      .cpl_base    (cpl_base),
      .cpl_log2    (cpl_log2),
      .cpl_tail    (cpl_tail),
      .cpl_head    (cpl_head),
      .cpl_written (cpl_written),
      .entry_landed(entry_landed),
      .packet_done (packet_done),
      .packet_error(packet_error),
      .push_valid  (push_valid),
      .push_words  (push_words),
      .push_done   (push_done)
  );

  // Descriptor ring reader
  sx_front_ring u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .ring_base (ring_base),
      .ring_log2 (ring_log2),
      .ring_head (ring_head),
      .ring_tail (ring_tail),
      .desc_error(desc_error),
      .host      (host_desc.manager),
      .push_valid(push_valid),
      .push_words(push_words),
      .push_done (push_done),
      .llr_addr  (llr_addr),
      .llr_g     (llr_g),
      .res_addr  (res_addr),
      .res_size  (res_size),
      .res_tag   (res_tag),
      .llr_room  (llr_room),
      .res_room  (res_room)
  );

  // LLR reader side, with the constants the reader drives on its write channels
  assign host_llr.arid    = '0;
  assign host_llr.araddr  = llr_araddr;
  assign host_llr.arlen   = llr_arlen;
  assign host_llr.arsize  = 3'd6;
  assign host_llr.arburst = 2'b01;
  assign host_llr.arcache = 4'b0011;
  assign host_llr.arprot  = 3'b000;
  assign host_llr.arvalid = llr_arvalid;
  assign llr_arready      = host_llr.arready;
  assign llr_rid          = host_llr.rid;
  assign llr_rdata        = host_llr.rdata;
  assign llr_rresp        = host_llr.rresp;
  assign llr_rlast        = host_llr.rlast;
  assign llr_rvalid       = host_llr.rvalid;
  assign host_llr.rready  = llr_rready;
  assign host_llr.awid    = '0;
  assign host_llr.awaddr  = '0;
  assign host_llr.awlen   = '0;
  assign host_llr.awsize  = '0;
  assign host_llr.awburst = '0;
  assign host_llr.awcache = '0;
  assign host_llr.awprot  = '0;
  assign host_llr.awvalid = 1'b0;
  assign host_llr.wdata   = '0;
  assign host_llr.wstrb   = '0;
  assign host_llr.wlast   = 1'b0;
  assign host_llr.wvalid  = 1'b0;
  assign host_llr.bready  = 1'b0;

  // Result writer side, with the constants the writer drives on its read channels
  assign host_res.awid    = '0;
  assign host_res.awaddr  = res_awaddr;
  assign host_res.awlen   = res_awlen;
  assign host_res.awsize  = 3'd6;
  assign host_res.awburst = 2'b01;
  assign host_res.awcache = 4'b0011;
  assign host_res.awprot  = 3'b000;
  assign host_res.awvalid = res_awvalid;
  assign res_awready      = host_res.awready;
  assign host_res.wdata   = res_wdata;
  assign host_res.wstrb   = res_wstrb;
  assign host_res.wlast   = res_wlast;
  assign host_res.wvalid  = res_wvalid;
  assign res_wready       = host_res.wready;
  assign res_bid          = host_res.bid;
  assign res_bresp        = host_res.bresp;
  assign res_bvalid       = host_res.bvalid;
  assign host_res.bready  = res_bready;
  assign host_res.arid    = '0;
  assign host_res.araddr  = '0;
  assign host_res.arlen   = '0;
  assign host_res.arsize  = '0;
  assign host_res.arburst = '0;
  assign host_res.arcache = '0;
  assign host_res.arprot  = '0;
  assign host_res.arvalid = 1'b0;
  assign host_res.rready  = 1'b0;

  // Host manager arbiter
  sx_host_arbiter u_host_arbiter (
      .clk  (clk),
      .rst_n(rst_n),
      .desc (host_desc.subordinate),
      .llr  (host_llr.subordinate),
      .res  (host_res.subordinate),
      .host (host.manager)
  );

endmodule
