// Lookaside glue layout part

module sx_lookaside_part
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

    // Core LLR stream
    output logic                 llr_tvalid,
    input  logic                 llr_tready,
    output logic [LLR_BUS_W-1:0] llr_tdata,
    output logic                 llr_tlast,

    // Core result stream
    input  logic                 res_tvalid,
    output logic                 res_tready,
    input  logic [RES_BUS_W-1:0] res_tdata,
    input  logic                 res_tlast
);

  sx_apb_if apb ();
  sx_apb_if core_apb ();
  sx_axis_if #(.DATA_W(LLR_BUS_W)) llr_in ();
  sx_axis_if #(.DATA_W(RES_BUS_W)) res_out ();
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
  logic [AXI_ADDR_W-1:5]       cpl_base;
  logic [           3:0]       cpl_log2;
  logic [          10:0]       cpl_tail;
  logic [          10:0]       cpl_head;
  logic                        cpl_written;
  logic [           2:0]       entry_landed;
  logic                        push_valid;
  logic [           3:0][31:0] push_words;
  logic                        push_done;
  logic [AXI_ADDR_W-1:6]       llr_addr;
  logic [       G_W-1:0]       llr_g;
  logic [AXI_ADDR_W-1:5]       res_addr;
  logic [          31:0]       res_size;
  logic [HOST_TAG_W-1:0]       res_tag;
  logic                        llr_room;
  logic                        res_room;
  logic                        packet_done;
  logic                        packet_error;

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
  assign llr_tvalid       = llr_in.tvalid;
  assign llr_in.tready    = llr_tready;
  assign llr_tdata        = llr_in.tdata;
  assign llr_tlast        = llr_in.tlast;
  assign res_out.tvalid   = res_tvalid;
  assign res_tready       = res_out.tready;
  assign res_out.tdata    = res_tdata;
  assign res_out.tlast    = res_tlast;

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

  // LLR reader
  sx_intake_dma u_llr_dma (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (push_done),
      .job_ready   (llr_room),
      .job_addr    (llr_addr),
      .job_g       (llr_g),
      .host        (host_llr.manager),
      .llr_out     (llr_in.source),
      .packet_done (packet_done),
      .packet_error(packet_error)
  );

  // Result and completion writer
  sx_out_dma u_res_dma (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (push_done),
      .job_ready   (res_room),
      .job_addr    (res_addr),
      .job_size    (res_size),
      .job_tag     (res_tag),
      .packet_done (packet_done),
      .packet_error(packet_error),
      .res_in      (res_out.sink),
      .cpl_base    (cpl_base),
      .cpl_log2    (cpl_log2),
      .cpl_tail    (cpl_tail),
      .cpl_head    (cpl_head),
      .cpl_written (cpl_written),
      .entry_landed(entry_landed),
      .host        (host_res.manager)
  );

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
