// Test plan cover points on bench events

`ifdef SX_TB_LOOKASIDE
`define SX_COVER_TB sx_la_tb_top
`define SX_COVER_MODEL sx_la_tb_top.u_host
`else
`define SX_COVER_TB sx_tb_top
`define SX_COVER_MODEL sx_tb_top.u_mac
`endif

module sx_cover_tb_points (
    input logic clk,
    input logic rst_n
);
  import sx_pkg::*;
  import sx_tb_pkg::*;

  localparam int READ_IDS = 16;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [11:0] STATUS_TABLE_END = 12'h800;
  localparam int LLR_READ_ERROR_BIT = 21;

  logic [READ_IDS-1:0] read_mid_job;
  logic read_error_mid_job;
  logic fault_after_spare;
  logic llr_read_error_read;

  // Note at each read address whether one started retransmission owns it
  always @(posedge clk) begin
    if (!rst_n) begin
      read_mid_job <= '0;
    end else if (`SX_COVER_TB.sb_if.arvalid && `SX_COVER_TB.sb_if.arready) begin
      read_mid_job[`SX_COVER_TB.sb_if.arid] <=
          `SX_COVER_MODEL.read_owner_started(`SX_COVER_TB.sb_if.araddr);
    end
  end

  assign read_error_mid_job = `SX_COVER_TB.sb_if.rvalid && `SX_COVER_TB.sb_if.rready
      && `SX_COVER_TB.sb_if.rresp == RESP_SLVERR && read_mid_job[`SX_COVER_TB.sb_if.rid];

  // Check the spare in the last repair status read and a result waiting for
  // commit when the injector forces a fault
  always @(posedge clk) begin
    fault_after_spare <= rst_n && `SX_COVER_TB.u_fault_inject.fire && `SX_COVER_MODEL.repair_read
        && $countones(`SX_COVER_MODEL.repair_groups) == 1 && `SX_COVER_MODEL.repair_status[9:8] ==
        2'(MODE_FULL) && `SX_COVER_MODEL.epoch_results_waiting();
  end

  c_read_slverr_mid_job :
  cover property (@(posedge clk) disable iff (!rst_n) read_error_mid_job);

  c_lane_fail_after_spare :
  cover property (@(posedge clk) disable iff (!rst_n) fault_after_spare);

`ifdef SX_TB_LOOKASIDE
  // Take JOB_STATUS word 0 reads at the APB ports
  assign llr_read_error_read = `SX_COVER_TB.apb_if.psel && `SX_COVER_TB.apb_if.penable
      && `SX_COVER_TB.apb_if.pready && !`SX_COVER_TB.apb_if.pwrite
      && !`SX_COVER_TB.apb_if.pslverr && `SX_COVER_TB.apb_if.paddr >= REG_JOB_STATUS
      && `SX_COVER_TB.apb_if.paddr < STATUS_TABLE_END && `SX_COVER_TB.apb_if.paddr[4:0] == '0
      && `SX_COVER_TB.apb_if.prdata[LLR_READ_ERROR_BIT];

  c_la_llr_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) llr_read_error_read);
`else
  assign llr_read_error_read = 1'b0;
`endif

endmodule

`ifdef SX_TB_LOOKASIDE
bind sx_la_tb_top sx_cover_tb_points u_sx_cover_tb_points (
    .clk  (clk),
    .rst_n(rst_n)
);
`else
bind sx_tb_top sx_cover_tb_points u_sx_cover_tb_points (
    .clk  (clk),
    .rst_n(rst_n)
);
`endif

`undef SX_COVER_MODEL
`undef SX_COVER_TB
