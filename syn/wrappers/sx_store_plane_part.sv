// LLR store bit-plane layout part

module sx_store_plane_part
  import sx_pkg::*;
#(
    localparam int LLR_PLANE  = LLR_W - 1,
    localparam int POST_PLANE = POST_W - 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Loads from the combiner, the sign bit of every LLR
    input  logic                                          load_claim_valid,
    output logic                                          load_claim_ready,
    input  zc_t                                           load_claim_zc,
    input  logic                                          load_col_valid,
    output logic                                          load_col_ready,
    input  col_t                                          load_col,
    input  logic        [        ZC_MAX-1:0]              load_col_bits,
    input  logic                                          load_done_valid,
    output logic                                          load_done_ready,
    input  decode_cb_t                                    load_done_cb,
    // Banks to the decoder, the sign bit of every lane
    output logic                                          bank_loaded_valid,
    input  logic                                          bank_loaded_ready,
    output decode_cb_t                                    bank_loaded_cb,
    input  logic                                          bank_rd_en,
    input  logic        [   BANK_ADDR_W-1:0]              bank_rd_addr,
    output logic        [         LANES-1:0]              bank_rd_bits,
    input  logic                                          bank_wr_en,
    input  logic        [   BANK_ADDR_W-1:0]              bank_wr_addr,
    input  logic        [         LANES-1:0]              bank_wr_bits,
    input  logic                                          bank_wr_test,
    input  logic                                          bank_finish_valid,
    output logic                                          bank_finish_ready,
    // Hard-decision readout
    input  logic                                          readout_rd_en,
    input  logic        [   BANK_ADDR_W-1:0]              readout_rd_addr,
    output logic        [         LANES-1:0]              readout_rd_hard,
    // Repair map
    input  array_mode_e                                   repair_mode,
    input  group_mask_t                                   repair_group_enable,
    input  logic                                          repair_half_high,
    input  logic        [LOGICAL_GROUPS-1:0][GROUP_W-1:0] repair_logical_to_physical,
    // Test engine, the sign bit of every test lane
    output logic                                          sweep_bank_waiting,
    input  logic                                          sweep_bank_hold,
    input  logic                                          sweep_bank_select,
    input  logic        [       GROUP_W-1:0]              sweep_bank_group,
    input  logic                                          sweep_bank_load,
    input  logic        [   GROUP_LANES-1:0]              sweep_bank_load_bits,
    output logic                                          sweep_bank_read_valid,
    output logic        [   GROUP_LANES-1:0]              sweep_bank_read_bits
);

  sx_load_if load ();
  sx_bank_if bank ();
  sx_readout_if readout ();
  sx_repair_if repair ();
  sx_sweep_if sweep ();

  // Carry the sign plane of the lanes. The other planes are tied to zero or
  // left open, so synthesis removes their registers, scatter picks and read
  // selects, which repeat the kept plane bit for bit. The scatter widens the
  // sign of an LLR into the top three bits of a lane, so only the top bit
  // of the read data is brought out.
  always_comb begin
    load.col_data        = '0;
    bank.wr_data         = '0;
    sweep.bank_load_data = '0;
    for (int lane = 0; lane < ZC_MAX; lane++) begin
      load.col_data[lane][LLR_PLANE] = load_col_bits[lane];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      bank.wr_data[lane][POST_PLANE] = bank_wr_bits[lane];
      bank_rd_bits[lane]             = bank.rd_data[lane][POST_PLANE];
    end
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      sweep.bank_load_data[lane][POST_PLANE] = sweep_bank_load_bits[lane];
      sweep_bank_read_bits[lane]             = sweep.bank_read_data[lane][POST_PLANE];
    end
  end

  // Loads from the combiner
  assign load.claim_valid           = load_claim_valid;
  assign load_claim_ready           = load.claim_ready;
  assign load.claim_zc              = load_claim_zc;
  assign load.col_valid             = load_col_valid;
  assign load_col_ready             = load.col_ready;
  assign load.col                   = load_col;
  assign load.done_valid            = load_done_valid;
  assign load_done_ready            = load.done_ready;
  assign load.done_cb               = load_done_cb;

  // Banks to the decoder
  assign bank_loaded_valid          = bank.loaded_valid;
  assign bank.loaded_ready          = bank_loaded_ready;
  assign bank_loaded_cb             = bank.loaded_cb;
  assign bank.rd_en                 = bank_rd_en;
  assign bank.rd_addr               = bank_rd_addr;
  assign bank.wr_en                 = bank_wr_en;
  assign bank.wr_addr               = bank_wr_addr;
  assign bank.wr_test               = bank_wr_test;
  assign bank.finish_valid          = bank_finish_valid;
  assign bank_finish_ready          = bank.finish_ready;

  // Hard-decision readout
  assign readout.rd_en              = readout_rd_en;
  assign readout.rd_addr            = readout_rd_addr;
  assign readout_rd_hard            = readout.rd_hard;

  // Repair map
  assign repair.mode                = repair_mode;
  assign repair.group_enable        = repair_group_enable;
  assign repair.half_high           = repair_half_high;
  assign repair.logical_to_physical = repair_logical_to_physical;

  // Test engine
  assign sweep_bank_waiting         = sweep.bank_waiting;
  assign sweep.bank_hold            = sweep_bank_hold;
  assign sweep.bank_select          = sweep_bank_select;
  assign sweep.bank_group           = sweep_bank_group;
  assign sweep.bank_load            = sweep_bank_load;
  assign sweep_bank_read_valid      = sweep.bank_read_valid;

  sx_llr_store u_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (load),
      .bank   (bank),
      .readout(readout),
      .repair (repair),
      .sweep  (sweep)
  );

endmodule
