// Layer sequencer with flat ports

module sx_seq_top
  import sx_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Store
    input  logic                                          bank_loaded_valid,
    output logic                                          bank_loaded_ready,
    input  decode_cb_t                                    bank_loaded_cb,
    output logic                                          bank_rd_en,
    output logic        [   BANK_ADDR_W-1:0]              bank_rd_addr,
    output logic                                          bank_finish_valid,
    input  logic                                          bank_finish_ready,
    // Shift network
    output logic                                          shift_valid,
    output logic        [       SHIFT_W-1:0]              shift_rotate,
    output zc_t                                           shift_zc,
    output logic                                          shift_odd_pass,
    // Node-processor array
    output logic                                          np_p1_valid,
    output logic        [               1:0]              np_p1_slot,
    output logic                                          np_p1_first,
    output logic                                          np_p1_last,
    output logic        [         DEG_W-1:0]              np_p1_index,
    output logic        [           ROW_W:0]              np_p1_row,
    output logic        [          EDGE_W:0]              np_p1_edge,
    output logic        [   QRAM_ADDR_W-1:0]              np_p1_qaddr,
    output logic                                          np_p1_iter0,
    output logic                                          np_p1_next_valid,
    output logic                                          np_p1_next_first,
    output logic        [           ROW_W:0]              np_p1_next_row,
    output logic        [          EDGE_W:0]              np_p1_next_edge,
    output logic                                          np_p1_next_iter0,
    output logic        [         DEG_W-1:0]              np_p1_next_index,
    output logic        [               1:0]              np_p1_next_slot,
    output logic                                          np_p1_early_valid,
    output logic                                          np_p1_early_first,
    output logic        [           ROW_W:0]              np_p1_early_row,
    output logic        [          EDGE_W:0]              np_p1_early_edge,
    output logic                                          np_p1_early_iter0,
    output logic                                          np_p2_valid,
    output logic        [               1:0]              np_p2_slot,
    output logic                                          np_p2_first,
    output logic                                          np_p2_last,
    output logic        [         DEG_W-1:0]              np_p2_index,
    output logic        [   QRAM_ADDR_W-1:0]              np_p2_qaddr,
    output logic        [   BANK_ADDR_W-1:0]              np_p2_addr,
    output logic                                          np_p2_read_only,
    output logic                                          np_p2_next_valid,
    output logic        [   QRAM_ADDR_W-1:0]              np_p2_next_qaddr,
    output zc_t                                           np_zc,
    output logic        [      OFFSET_W-1:0]              np_offset,
    input  logic                                          np_done_valid,
    input  logic        [               1:0]              np_done_slot,
    input  logic                                          np_parity_fail,
    input  logic                                          np_hard_changed,
    // Output unit
    output logic                                          check_req_valid,
    input  logic                                          check_req_ready,
    output decode_cb_t                                    check_req_cb,
    output info_rot_t                                     check_req_rot,
    output logic                                          check_req_final,
    output logic                                          check_req_syndrome_ok,
    output logic        [        ITER_W-1:0]              check_req_iterations,
    input  logic                                          check_resp_valid,
    input  logic                                          check_resp_crc_ok,
    // Test engine, registers and repair map
    output logic                                          sweep_decoder_idle,
    output logic                                          sweep_test_grant,
    input  logic                                          sweep_test_request,
    output logic                                          cfg_decoder_busy,
    input  array_mode_e                                   repair_mode,
    input  group_mask_t                                   repair_group_enable,
    input  logic                                          repair_half_high,
    input  logic        [LOGICAL_GROUPS-1:0][GROUP_W-1:0] repair_logical_to_physical
);

  sx_bank_if bank_if ();
  sx_shift_if shift_if ();
  sx_np_if np_if ();
  sx_check_if check_if ();
  sx_sweep_if sweep_if ();
  sx_cfg_if cfg_if ();
  sx_repair_if repair_if ();

  // Connect the flat ports
  assign bank_if.loaded_valid          = bank_loaded_valid;
  assign bank_loaded_ready             = bank_if.loaded_ready;
  assign bank_if.loaded_cb             = bank_loaded_cb;
  assign bank_rd_en                    = bank_if.rd_en;
  assign bank_rd_addr                  = bank_if.rd_addr;
  assign bank_finish_valid             = bank_if.finish_valid;
  assign bank_if.finish_ready          = bank_finish_ready;

  assign shift_valid                   = shift_if.valid;
  assign shift_rotate                  = shift_if.rotate;
  assign shift_zc                      = shift_if.zc;
  assign shift_odd_pass                = shift_if.odd_pass;

  assign np_p1_valid                   = np_if.p1_valid;
  assign np_p1_slot                    = np_if.p1_slot;
  assign np_p1_first                   = np_if.p1_first;
  assign np_p1_last                    = np_if.p1_last;
  assign np_p1_index                   = np_if.p1_index;
  assign np_p1_row                     = np_if.p1_row;
  assign np_p1_edge                    = np_if.p1_edge;
  assign np_p1_qaddr                   = np_if.p1_qaddr;
  assign np_p1_iter0                   = np_if.p1_iter0;
  assign np_p1_next_valid              = np_if.p1_next_valid;
  assign np_p1_next_first              = np_if.p1_next_first;
  assign np_p1_next_row                = np_if.p1_next_row;
  assign np_p1_next_edge               = np_if.p1_next_edge;
  assign np_p1_next_iter0              = np_if.p1_next_iter0;
  assign np_p1_next_index              = np_if.p1_next_index;
  assign np_p1_next_slot               = np_if.p1_next_slot;
  assign np_p1_early_valid             = np_if.p1_early_valid;
  assign np_p1_early_first             = np_if.p1_early_first;
  assign np_p1_early_row               = np_if.p1_early_row;
  assign np_p1_early_edge              = np_if.p1_early_edge;
  assign np_p1_early_iter0             = np_if.p1_early_iter0;
  assign np_p2_valid                   = np_if.p2_valid;
  assign np_p2_slot                    = np_if.p2_slot;
  assign np_p2_first                   = np_if.p2_first;
  assign np_p2_last                    = np_if.p2_last;
  assign np_p2_index                   = np_if.p2_index;
  assign np_p2_qaddr                   = np_if.p2_qaddr;
  assign np_p2_addr                    = np_if.p2_addr;
  assign np_zc                         = np_if.zc;
  assign np_offset                     = np_if.offset;
  assign np_if.done_valid              = np_done_valid;
  assign np_if.done_slot               = np_done_slot;
  assign np_if.parity_fail             = np_parity_fail;
  assign np_if.hard_changed            = np_hard_changed;

  assign check_req_valid               = check_if.req_valid;
  assign check_if.req_ready            = check_req_ready;
  assign check_req_cb                  = check_if.req_cb;
  assign check_req_rot                 = check_if.req_rot;
  assign check_req_final               = check_if.req_final;
  assign check_req_syndrome_ok         = check_if.req_syndrome_ok;
  assign check_req_iterations          = check_if.req_iterations;
  assign check_if.resp_valid           = check_resp_valid;
  assign check_if.resp_crc_ok          = check_resp_crc_ok;

  assign sweep_decoder_idle            = sweep_if.decoder_idle;
  assign sweep_test_grant              = sweep_if.test_grant;
  assign sweep_if.test_request         = sweep_test_request;
  assign cfg_decoder_busy              = cfg_if.decoder_busy;

  assign repair_if.mode                = repair_mode;
  assign repair_if.group_enable        = repair_group_enable;
  assign repair_if.half_high           = repair_half_high;
  assign repair_if.logical_to_physical = repair_logical_to_physical;

  sx_layer_seq u_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .bank  (bank_if.sequencer),
      .shift (shift_if.control),
      .np    (np_if.sequencer),
      .check (check_if.sequencer),
      .sweep (sweep_if.sequencer),
      .cfg   (cfg_if.decoder),
      .repair(repair_if.user)
  );

  assign np_p2_read_only  = np_if.p2_read_only;
  assign np_p2_next_valid = np_if.p2_next_valid;
  assign np_p2_next_qaddr = np_if.p2_next_qaddr;

endmodule
