// Node-processor array control layout part

module sx_np_ctrl_part
  import sx_pkg::*;
  import sx_np_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Sequencer operations
    input  logic                                            p1_valid,
    input  logic        [                 1:0]              p1_slot,
    input  logic                                            p1_first,
    input  logic                                            p1_last,
    input  logic        [           DEG_W-1:0]              p1_index,
    input  logic        [             ROW_W:0]              p1_row,
    input  logic        [            EDGE_W:0]              p1_edge,
    input  logic        [     QRAM_ADDR_W-1:0]              p1_qaddr,
    input  logic                                            p1_iter0,
    input  logic                                            p1_next_valid,
    input  logic                                            p1_next_first,
    input  logic        [             ROW_W:0]              p1_next_row,
    input  logic        [            EDGE_W:0]              p1_next_edge,
    input  logic                                            p1_next_iter0,
    input  logic        [           DEG_W-1:0]              p1_next_index,
    input  logic        [                 1:0]              p1_next_slot,
    input  logic                                            p1_early_valid,
    input  logic                                            p1_early_first,
    input  logic        [             ROW_W:0]              p1_early_row,
    input  logic        [            EDGE_W:0]              p1_early_edge,
    input  logic                                            p1_early_iter0,
    input  logic                                            p2_valid,
    input  logic        [                 1:0]              p2_slot,
    input  logic                                            p2_first,
    input  logic                                            p2_last,
    input  logic        [           DEG_W-1:0]              p2_index,
    input  logic        [     QRAM_ADDR_W-1:0]              p2_qaddr,
    input  logic        [     BANK_ADDR_W-1:0]              p2_addr,
    input  logic                                            p2_read_only,
    input  logic                                            p2_next_valid,
    input  logic        [     QRAM_ADDR_W-1:0]              p2_next_qaddr,
    input  zc_t                                             zc,
    input  logic        [        OFFSET_W-1:0]              offset,
    output logic                                            done_valid,
    output logic        [                 1:0]              done_slot,
    output logic                                            parity_fail,
    output logic                                            hard_changed,
    // First lane of each group's column
    input  logic                                            lanes_valid,
    input  logic        [          GROUPS-1:0][ POST_W-1:0] group_column,
    // Posterior write, without its data
    output logic                                            wr_en,
    output logic        [     BANK_ADDR_W-1:0]              wr_addr,
    output logic                                            wr_test,
    // Repair map
    input  array_mode_e                                     repair_mode,
    input  group_mask_t                                     repair_group_enable,
    input  logic                                            repair_half_high,
    input  logic        [  LOGICAL_GROUPS-1:0][GROUP_W-1:0] repair_logical_to_physical,
    // Group test
    input  logic                                            test_active,
    input  logic        [         GROUP_W-1:0]              test_group,
    input  logic                                            test_valid,
    input  logic        [         SHIFT_W-1:0]              test_rotate,
    input  logic        [                 1:0]              test_np_op,
    input  logic        [$bits(np_test_t)-1:0]              test_np_control,
    input  logic                                            test_state_view,
    input  logic                                            test_beat_store,
    output logic                                            resp_valid,
    output logic        [     GROUP_LANES-1:0][ POST_W-1:0] resp_data,
    output logic        [     GROUP_LANES-1:0]              resp_flags
);

  sx_np_if np_if ();
  sx_lanes_if lanes_if ();
  sx_bank_if bank_if ();
  sx_repair_if repair_if ();
  sx_lane_test_if test_if ();

  // Sequencer operations
  assign np_if.p1_valid       = p1_valid;
  assign np_if.p1_slot        = p1_slot;
  assign np_if.p1_first       = p1_first;
  assign np_if.p1_last        = p1_last;
  assign np_if.p1_index       = p1_index;
  assign np_if.p1_row         = p1_row;
  assign np_if.p1_edge        = p1_edge;
  assign np_if.p1_qaddr       = p1_qaddr;
  assign np_if.p1_iter0       = p1_iter0;
  assign np_if.p1_next_valid  = p1_next_valid;
  assign np_if.p1_next_first  = p1_next_first;
  assign np_if.p1_next_row    = p1_next_row;
  assign np_if.p1_next_edge   = p1_next_edge;
  assign np_if.p1_next_iter0  = p1_next_iter0;
  assign np_if.p1_next_index  = p1_next_index;
  assign np_if.p1_next_slot   = p1_next_slot;
  assign np_if.p1_early_valid = p1_early_valid;
  assign np_if.p1_early_first = p1_early_first;
  assign np_if.p1_early_row   = p1_early_row;
  assign np_if.p1_early_edge  = p1_early_edge;
  assign np_if.p1_early_iter0 = p1_early_iter0;
  assign np_if.p2_valid       = p2_valid;
  assign np_if.p2_slot        = p2_slot;
  assign np_if.p2_first       = p2_first;
  assign np_if.p2_last        = p2_last;
  assign np_if.p2_index       = p2_index;
  assign np_if.p2_qaddr       = p2_qaddr;
  assign np_if.p2_addr        = p2_addr;
  assign np_if.p2_read_only   = p2_read_only;
  assign np_if.p2_next_valid  = p2_next_valid;
  assign np_if.p2_next_qaddr  = p2_next_qaddr;
  assign np_if.zc             = zc;
  assign np_if.offset         = offset;
  assign done_valid           = np_if.done_valid;
  assign done_slot            = np_if.done_slot;
  assign parity_fail          = np_if.parity_fail;
  assign hard_changed         = np_if.hard_changed;

  // Place each group's first column lane and tie the others, which the group
  // stand-in does not read
  always_comb begin
    lanes_if.valid = lanes_valid;
    lanes_if.data  = '0;
    for (int q = 0; q < GROUPS; q++) begin
      lanes_if.data[q*GROUP_LANES] = group_column[q];
    end
  end

  // The write data leaves the lanes' result registers for the store without
  // logic in the array, so it is left open
  assign wr_en                         = bank_if.wr_en;
  assign wr_addr                       = bank_if.wr_addr;
  assign wr_test                       = bank_if.wr_test;

  // Repair map
  assign repair_if.mode                = repair_mode;
  assign repair_if.group_enable        = repair_group_enable;
  assign repair_if.half_high           = repair_half_high;
  assign repair_if.logical_to_physical = repair_logical_to_physical;

  // Group test fields that the array reads; the shift network's are tied
  always_comb begin
    test_if.active           = test_active;
    test_if.group            = test_group;
    test_if.valid            = test_valid;
    test_if.stage            = '0;
    test_if.rotate           = test_rotate;
    test_if.data             = '0;
    test_if.np_op            = test_np_op;
    test_if.np_control       = test_np_control;
    test_if.state_view       = test_state_view;
    test_if.start            = 1'b0;
    test_if.bank             = 1'b0;
    test_if.leg              = 1'b0;
    test_if.leg_self         = 1'b0;
    test_if.leg_source       = '0;
    test_if.leg_level        = '0;
    test_if.leg_low          = 1'b0;
    test_if.leg_far          = 1'b0;
    test_if.beat_source      = '0;
    test_if.beat_store       = test_beat_store;
    test_if.beat_level       = '0;
    test_if.beat_low         = 1'b0;
    test_if.next_valid       = 1'b0;
    test_if.next_stage       = '0;
    test_if.next_rotate      = '0;
    test_if.next_beat_source = '0;
    test_if.next_beat_level  = '0;
    test_if.next_beat_low    = 1'b0;
  end

  assign resp_valid = test_if.resp_valid;
  assign resp_data  = test_if.resp_data;
  assign resp_flags = test_if.resp_flags;

  sx_np_array u_array (
      .clk   (clk),
      .rst_n (rst_n),
      .np    (np_if.array),
      .lanes (lanes_if.sink),
      .bank  (bank_if.datapath_out),
      .repair(repair_if.user),
      .test  (test_if.dut)
  );

endmodule
