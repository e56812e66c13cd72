// Node-processor check-store layout part

module sx_np_check_part
  import sx_pkg::*;
  import sx_np_pkg::*;
#(
    // The results of lanes 0 to 41 reach ports. They read the first slice
    // of the check store, which holds lanes 0 to 41 and 12 bits of lane 42.
    localparam int COLUMN_LANES = 43,
    localparam int RESULT_LANES = 42
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Sequencer operations
    input  logic                                    p1_valid,
    input  logic [                 1:0]             p1_slot,
    input  logic                                    p1_first,
    input  logic                                    p1_last,
    input  logic [           DEG_W-1:0]             p1_index,
    input  logic [             ROW_W:0]             p1_row,
    input  logic [            EDGE_W:0]             p1_edge,
    input  logic [     QRAM_ADDR_W-1:0]             p1_qaddr,
    input  logic                                    p1_iter0,
    input  logic                                    p1_next_valid,
    input  logic                                    p1_next_first,
    input  logic [             ROW_W:0]             p1_next_row,
    input  logic [            EDGE_W:0]             p1_next_edge,
    input  logic                                    p1_next_iter0,
    input  logic [           DEG_W-1:0]             p1_next_index,
    input  logic [                 1:0]             p1_next_slot,
    input  logic                                    p1_early_valid,
    input  logic                                    p1_early_first,
    input  logic [             ROW_W:0]             p1_early_row,
    input  logic [            EDGE_W:0]             p1_early_edge,
    input  logic                                    p1_early_iter0,
    input  logic                                    p2_valid,
    input  logic [                 1:0]             p2_slot,
    input  logic                                    p2_first,
    input  logic                                    p2_last,
    input  logic [           DEG_W-1:0]             p2_index,
    input  logic [     QRAM_ADDR_W-1:0]             p2_qaddr,
    input  logic [     BANK_ADDR_W-1:0]             p2_addr,
    input  logic                                    p2_read_only,
    input  logic                                    p2_next_valid,
    input  logic [     QRAM_ADDR_W-1:0]             p2_next_qaddr,
    input  zc_t                                     zc,
    input  logic [        OFFSET_W-1:0]             offset,
    // Column lanes that reach the held RAM slices
    input  logic [    COLUMN_LANES-1:0][POST_W-1:0] column,
    // Results of the lanes in every held slice
    output logic [    RESULT_LANES-1:0][POST_W-1:0] result,
    // Group test
    input  logic                                    test_active,
    input  logic [         GROUP_W-1:0]             test_group,
    input  logic                                    test_valid,
    input  logic [         SHIFT_W-1:0]             test_rotate,
    input  logic [                 1:0]             test_np_op,
    input  logic [$bits(np_test_t)-1:0]             test_np_control,
    input  logic                                    test_state_view,
    input  logic                                    test_beat_store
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

  // Drive the column lanes of the held slices and tie the others, so that
  // synthesis removes the other slices' write data
  always_comb begin
    lanes_if.valid = 1'b0;
    lanes_if.data = '0;
    lanes_if.data[COLUMN_LANES-1:0] = column;
  end

  // Bring out the results of the held slices' lanes. The array's layer
  // report, posterior write control, lane mask and test response are left
  // open, and the repair map that only the mask reads is tied.
  assign result = bank_if.wr_data[RESULT_LANES-1:0];

  always_comb begin
    repair_if.mode                = MODE_FULL;
    repair_if.group_enable        = '0;
    repair_if.half_high           = 1'b0;
    repair_if.logical_to_physical = '0;
  end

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
