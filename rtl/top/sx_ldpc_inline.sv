// Inline variant top level

module sx_ldpc_inline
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

    // LLR stream
    input  logic                 s_llr_tvalid,
    output logic                 s_llr_tready,
    input  logic [LLR_BUS_W-1:0] s_llr_tdata,
    input  logic                 s_llr_tlast,

    // Result stream
    output logic                 m_res_tvalid,
    input  logic                 m_res_tready,
    output logic [RES_BUS_W-1:0] m_res_tdata,
    output logic                 m_res_tlast,

    // Soft-buffer write address
    output logic [  AXI_ID_W-1:0] m_sb_awid,
    output logic [AXI_ADDR_W-1:0] m_sb_awaddr,
    output logic [           7:0] m_sb_awlen,
    output logic [           2:0] m_sb_awsize,
    output logic [           1:0] m_sb_awburst,
    output logic [           3:0] m_sb_awcache,
    output logic [           2:0] m_sb_awprot,
    output logic                  m_sb_awvalid,
    input  logic                  m_sb_awready,

    // Soft-buffer write data
    output logic [AXI_DATA_W-1:0] m_sb_wdata,
    output logic [AXI_STRB_W-1:0] m_sb_wstrb,
    output logic                  m_sb_wlast,
    output logic                  m_sb_wvalid,
    input  logic                  m_sb_wready,

    // Soft-buffer write response
    input  logic [AXI_ID_W-1:0] m_sb_bid,
    input  logic [         1:0] m_sb_bresp,
    input  logic                m_sb_bvalid,
    output logic                m_sb_bready,

    // Soft-buffer read address
    output logic [  AXI_ID_W-1:0] m_sb_arid,
    output logic [AXI_ADDR_W-1:0] m_sb_araddr,
    output logic [           7:0] m_sb_arlen,
    output logic [           2:0] m_sb_arsize,
    output logic [           1:0] m_sb_arburst,
    output logic [           3:0] m_sb_arcache,
    output logic [           2:0] m_sb_arprot,
    output logic                  m_sb_arvalid,
    input  logic                  m_sb_arready,

    // Soft-buffer read data
    input  logic [  AXI_ID_W-1:0] m_sb_rid,
    input  logic [AXI_DATA_W-1:0] m_sb_rdata,
    input  logic [           1:0] m_sb_rresp,
    input  logic                  m_sb_rlast,
    input  logic                  m_sb_rvalid,
    output logic                  m_sb_rready
);

  sx_apb_if apb ();
  sx_axis_if #(.DATA_W(LLR_BUS_W)) llr_in ();
  sx_axis_if #(.DATA_W(RES_BUS_W)) res_out ();
  sx_axi_if #(
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W)
  ) sb ();

  // Register bus
  assign apb.paddr      = apb_paddr;
  assign apb.psel       = apb_psel;
  assign apb.penable    = apb_penable;
  assign apb.pwrite     = apb_pwrite;
  assign apb.pwdata     = apb_pwdata;
  assign apb.pstrb      = apb_pstrb;
  assign apb.pprot      = apb_pprot;
  assign apb_prdata     = apb.prdata;
  assign apb_pready     = apb.pready;
  assign apb_pslverr    = apb.pslverr;

  // Streams
  assign llr_in.tvalid  = s_llr_tvalid;
  assign llr_in.tdata   = s_llr_tdata;
  assign llr_in.tlast   = s_llr_tlast;
  assign s_llr_tready   = llr_in.tready;
  assign m_res_tvalid   = res_out.tvalid;
  assign m_res_tdata    = res_out.tdata;
  assign m_res_tlast    = res_out.tlast;
  assign res_out.tready = m_res_tready;

  // Soft-buffer manager
  assign m_sb_awid      = sb.awid;
  assign m_sb_awaddr    = sb.awaddr;
  assign m_sb_awlen     = sb.awlen;
  assign m_sb_awsize    = sb.awsize;
  assign m_sb_awburst   = sb.awburst;
  assign m_sb_awcache   = sb.awcache;
  assign m_sb_awprot    = sb.awprot;
  assign m_sb_awvalid   = sb.awvalid;
  assign sb.awready     = m_sb_awready;
  assign m_sb_wdata     = sb.wdata;
  assign m_sb_wstrb     = sb.wstrb;
  assign m_sb_wlast     = sb.wlast;
  assign m_sb_wvalid    = sb.wvalid;
  assign sb.wready      = m_sb_wready;
  assign sb.bid         = m_sb_bid;
  assign sb.bresp       = m_sb_bresp;
  assign sb.bvalid      = m_sb_bvalid;
  assign m_sb_bready    = sb.bready;
  assign m_sb_arid      = sb.arid;
  assign m_sb_araddr    = sb.araddr;
  assign m_sb_arlen     = sb.arlen;
  assign m_sb_arsize    = sb.arsize;
  assign m_sb_arburst   = sb.arburst;
  assign m_sb_arcache   = sb.arcache;
  assign m_sb_arprot    = sb.arprot;
  assign m_sb_arvalid   = sb.arvalid;
  assign sb.arready     = m_sb_arready;
  assign sb.rid         = m_sb_rid;
  assign sb.rdata       = m_sb_rdata;
  assign sb.rresp       = m_sb_rresp;
  assign sb.rlast       = m_sb_rlast;
  assign sb.rvalid      = m_sb_rvalid;
  assign m_sb_rready    = sb.rready;

  sx_ldpc_core u_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb    (apb.completer),
      .llr_in (llr_in.sink),
      .res_out(res_out.source),
      .sb     (sb.manager),
      .irq    (irq)
  );

endmodule
