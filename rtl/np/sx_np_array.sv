// Node-processor array

module sx_np_array
  import sx_pkg::*;
  import sx_np_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          sx_np_if.array          np,
          sx_lanes_if.sink        lanes,
          sx_bank_if.datapath_out bank,
          sx_repair_if.user       repair,
          sx_lane_test_if.dut     test
);

  localparam int CHECK_DEPTH = 2 * ROWS_MAX;
  localparam int CHECK_ADDR_W = $clog2(CHECK_DEPTH);
  localparam int CHECK_W = $bits(check_t);
  localparam int SIGN_DEPTH = 2 * sx_bg_tables_pkg::EDGES_MAX;
  localparam int EDGE_ADDR_W = EDGE_W + 1;
  localparam int Q_WIDTH = LANES * WORD_W;
  localparam int LANE_BITS = $clog2(GROUP_LANES);
  localparam int TEST_DELAY = SHIFT_STAGES;
  localparam int OFFSET_LOW = SHIFT_W - OFFSET_W;
  localparam int CHECK_STORE_W = LANES * CHECK_W;
  localparam int CHECK_SLICE_W = 768;
  localparam int CHECK_SLICES = (CHECK_STORE_W + CHECK_SLICE_W - 1) / CHECK_SLICE_W;
  localparam int EXTRA_W = CHECK_W + 1;
  localparam int QRAM_SLICE_W = 384;
  localparam int QRAM_SLICES = (Q_WIDTH + QRAM_SLICE_W - 1) / QRAM_SLICE_W;
  localparam int SIGN_SLICE_W = 64;
  localparam int SIGN_SLICES = (LANES + SIGN_SLICE_W - 1) / SIGN_SLICE_W;
  localparam logic [QRAM_ADDR_W-1:0] TEST_QADDR = '0;

  // Lane mask
  logic      [          GROUPS-1:0]               map_used;
  logic      [          GROUPS-1:0][ GROUP_W-1:0] map_logical;
  logic      [         GROUP_W-1:0]               map_groups;
  logic      [          GROUPS-1:0]               used_q;
  logic      [          GROUPS-1:0][ GROUP_W-1:0] logical_q;
  zc_t                                            zc_eff_q;
  logic      [           LANES-1:0]               mask_q;

  // Group test beats, aligned with the shifted vectors
  logic      [      TEST_DELAY-1:0]               valid_delay_q;
  logic      [      TEST_DELAY-1:0]               store_delay_q;
  logic                                           store_write_q;
  logic      [      TEST_DELAY-1:0][         1:0] op_delay_q;
  logic      [      TEST_DELAY-1:0][ GROUP_W-1:0] group_delay_q;
  logic      [      TEST_DELAY-1:0][OFFSET_W-1:0] offset_delay_q;
  np_test_t  [      TEST_DELAY-1:0]               control_delay_q;
  logic                                           test_column_next;
  logic                                           test_ram_read_next;
  flight_t                                        next_parity_slot;
  logic                                           test_beat;
  np_op_e                                         test_op;
  logic      [         GROUP_W-1:0]               test_group;
  logic                                           test_write;
  logic      [         INDEX_W-1:0]               test_index_q;
  logic                                           test_hold;
  logic                                           early_beat;
  np_op_e                                         early_op;
  logic      [         GROUP_W-1:0]               early_group;
  logic                                           early_column;
  logic                                           run_next;
  np_op_e                                         run_op_next;
  logic      [         INDEX_W-1:0]               run_index_next;
  logic      [         INDEX_W-1:0]               test_index_next;
  logic                                           run_q;
  np_op_e                                         run_op_q;
  logic      [         INDEX_W-1:0]               run_index_q;
  logic                                           own_state_q;
  logic                                           test_store_read_next;
  logic                                           test_store_write_next;
  logic      [    CHECK_ADDR_W-1:0]               test_row_next;
  logic      [                 1:0]               response_delay_q;
  logic      [                 1:0][ GROUP_W-1:0] response_group_q;

  // Arrival controls, a cycle ahead for the group registers
  logic                                           next_valid;
  logic                                           next_fresh;
  logic                                           next_iter0;
  logic      [        OFFSET_W-1:0]               next_offset;
  logic      [         INDEX_W-1:0]               next_index;
  flight_t                                        next_slot;
  logic      [          GROUPS-1:0]               next_enable;
  flight_t                                        next_store_slot;
  flight_t                                        decode_store_slot;
  flight_t                                        a_slot;
  result_e                                        a_result;
  logic                                           check_read;
  logic                                           sign_read_next;

  // Update stage
  logic                                           column_normal_q;
  flight_t                                        column_slot_q;
  logic      [     QRAM_ADDR_W-1:0]               column_qaddr_q;
  logic      [     EDGE_ADDR_W-1:0]               column_edge_q;
  logic      [    CHECK_ADDR_W-1:0]               row_q                 [LAYERS_IN_FLIGHT];

  // Write stages
  q_source_e                                      c_source;
  logic                                           c_follow;
  logic      [         INDEX_W-1:0]               c_index;
  flight_t                                        c_slot;
  logic                                           write_q;
  logic                                           write_first_q;
  logic                                           write_last_q;
  flight_t                                        write_slot_q;
  logic      [     BANK_ADDR_W-1:0]               write_addr_q;
  logic      [     EDGE_ADDR_W-1:0]               ram_edge;
  logic      [     EDGE_ADDR_W-1:0]               write_edge_next;
  logic                                           edge_forward_q;
  logic      [     EDGE_ADDR_W-1:0]               edge_forward_value_q;
  logic                                           sign_write_next;
  logic                                           out_q;
  logic                                           out_first_q;
  logic                                           out_last_q;
  flight_t                                        out_slot_q;
  logic                                           parity_fail_q;
  logic      [LAYERS_IN_FLIGHT-1:0]               changed_q;
  logic                                           changed_now;
  logic                                           store_pending_q;
  flight_t                                        store_pending_slot_q;
  logic                                           store_request;
  logic                                           store_pending_next;
  logic                                           write_keep_q;
  logic                                           done_q;
  flight_t                                        done_slot_q;
  logic                                           done_parity_q;
  logic                                           done_changed_q;

  // Check-store access of the next cycle
  logic                                           check_read_next;
  logic                                           store_request_next;
  logic                                           store_write_next;
  logic      [    CHECK_ADDR_W-1:0]               store_row_next;
  logic      [    CHECK_ADDR_W-1:0]               check_addr_next;

  // RAM ports
  logic      [           LANES-1:0][ CHECK_W-1:0] check_rd_data;
  logic      [           LANES-1:0][ CHECK_W-1:0] check_wr_data;
  logic      [   CHECK_STORE_W-1:0]               check_rd_bits;
  logic      [   CHECK_STORE_W-1:0]               check_wr_bits;
  logic      [           LANES-1:0]               sign_rd_data;
  logic      [           LANES-1:0]               sign_wr_data;
  logic      [         Q_WIDTH-1:0]               q_rd_data;
  logic      [         Q_WIDTH-1:0]               q_wr_data;

  // Lane connections
  post_t                                          lane_column           [           LANES];
  check_t                                         lane_stored           [           LANES];
  q_word_t                                        lane_q_word           [           LANES];
  q_word_t                                        lane_q_ram            [           LANES];
  logic      [           LANES-1:0]               lane_q_sign;
  post_t                                          lane_result           [           LANES];
  logic      [           LANES-1:0]               lane_flag;
  check_t                                         lane_state            [           LANES];
  logic      [           LANES-1:0]               lane_parity;

  // Response
  logic                                           response_valid_q;
  logic      [     GROUP_LANES-1:0][  POST_W-1:0] response_data_q;
  logic      [     GROUP_LANES-1:0]               response_flags_q;
  logic                                           view_q;
  logic      [     GROUP_LANES-1:0][ EXTRA_W-1:0] extra;
  logic      [     GROUP_LANES-1:0][  POST_W-1:0] fold;

  // Decode the repair map into used groups and their logical order
  always_comb begin
    map_used = '0;
    map_logical = '0;
    map_groups  = (repair.mode == MODE_HALF) ? GROUP_W'(LOGICAL_GROUPS / 2) :
        GROUP_W'(LOGICAL_GROUPS);
    for (int q = 0; q < GROUPS; q++) begin
      for (int g = 0; g < LOGICAL_GROUPS; g++) begin
        if (GROUP_W'(g) < map_groups && repair.logical_to_physical[g] == GROUP_W'(q)) begin
          map_used[q]    = 1'b1;
          map_logical[q] = GROUP_W'(g);
        end
      end
      if (!repair.group_enable[q]) begin
        map_used[q] = 1'b0;
      end
      if (repair.mode == MODE_HALF && (repair.half_high ? q < HALF_HIGH_FIRST : q > HALF_LOW_LAST)) begin
        map_used[q] = 1'b0;
      end
    end
  end

  // Mask the lanes that carry a check lane below Zc
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q    <= '0;
      logical_q <= '0;
      zc_eff_q  <= '0;
      mask_q    <= '0;
    end else begin
      used_q    <= map_used;
      logical_q <= map_logical;
      zc_eff_q  <= (repair.mode == MODE_HALF && np.zc > ZC_W'(ZC_HALF_MAX)) ? np.zc >> 1 : np.zc;
      for (int p = 0; p < LANES; p++) begin
        mask_q[p] <= used_q[p/GROUP_LANES] &&
            {logical_q[p/GROUP_LANES], LANE_BITS'(p % GROUP_LANES)} < (GROUP_W + LANE_BITS)'(zc_eff_q);
      end
    end
  end

  // Delay group test beats by the shift network's stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay_q <= '0;
      store_delay_q <= '0;
    end else begin
      valid_delay_q <= {valid_delay_q[TEST_DELAY-2:0], test.active && test.valid};
      store_delay_q <= {
        store_delay_q[TEST_DELAY-2:0], test.active && test.valid && test.beat_store
      };
    end
  end

  always_ff @(posedge clk) begin
    op_delay_q     <= {op_delay_q[TEST_DELAY-2:0], test.np_op};
    group_delay_q  <= {group_delay_q[TEST_DELAY-2:0], test.group};
    offset_delay_q <= {offset_delay_q[TEST_DELAY-2:0], test.rotate[SHIFT_W-1:OFFSET_LOW]};
  end

  always_ff @(posedge clk) begin
    control_delay_q <= {control_delay_q[TEST_DELAY-2:0], np_test_t'(test.np_control)};
  end

  assign test_beat    = valid_delay_q[TEST_DELAY-1];
  assign test_op      = np_op_e'(op_delay_q[TEST_DELAY-1]);
  assign test_group   = group_delay_q[TEST_DELAY-1];
  assign test_write   = test_beat && test_op == NP_WRITE;

  // Look at each beat a stage before it reaches the lanes
  assign early_beat   = valid_delay_q[TEST_DELAY-2];
  assign early_op     = np_op_e'(op_delay_q[TEST_DELAY-2]);
  assign early_group  = group_delay_q[TEST_DELAY-2];
  assign early_column = early_beat && (early_op == NP_FIRST || early_op == NP_NEXT);

  // Hold the test path selected while a test runs and its beats drain
  assign test_hold    = test.active || (|valid_delay_q);

  // Number the beats of a run of one operation as the edges of a layer. The
  // number is formed from the run state a cycle ahead and registered, so
  // that the groups see it straight from a register.
  always_comb begin
    run_next       = run_q;
    run_op_next    = run_op_q;
    run_index_next = run_index_q;
    if (!rst_n || !test.active) begin
      run_next       = 1'b0;
      run_op_next    = NP_PASS;
      run_index_next = '0;
    end else if (test_beat) begin
      run_next       = 1'b1;
      run_op_next    = test_op;
      run_index_next = test_index_q;
    end
    test_index_next = (run_next && early_op == run_op_next) ? run_index_next + 1'b1 : '0;
  end

  // Decode the store step of a column test. A pass beat with the RAM source
  // writes the check state of its state slot into the row its offset field
  // names, a cycle ahead of the lanes. A layer's head with the RAM source
  // reads row 0 two cycles ahead, and its lanes take their old state from
  // the store in place of their slots.
  function automatic logic [CHECK_ADDR_W-1:0] store_row(logic [OFFSET_W-1:0] code);
    return (code == '0) ? '0 : CHECK_ADDR_W'(1) << (code - 1'b1);
  endfunction

  assign test_store_read_next = valid_delay_q[0] && np_op_e'(op_delay_q[0]) == NP_NEXT &&
      control_delay_q[0].source == Q_RAM;
  assign test_store_write_next = early_beat && early_op == NP_PASS &&
      control_delay_q[TEST_DELAY-2].source == Q_RAM;
  assign test_row_next = test_store_write_next ? store_row(offset_delay_q[TEST_DELAY-2]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_state_q <= 1'b0;
    end else begin
      own_state_q <= test.active && !test_store_read_next;
    end
  end

  always_ff @(posedge clk) begin
    run_q        <= run_next;
    run_op_q     <= run_op_next;
    run_index_q  <= run_index_next;
    test_index_q <= test_index_next;
  end

  // Merge phase 1 operations and test columns a cycle ahead. The sequencer's
  // next fields become its phase 1 fields in the following cycle.
  always_comb begin
    if (np.p1_next_valid) begin
      next_valid = 1'b1;
      next_fresh = np.p1_next_first;
      next_iter0 = np.p1_next_iter0;
    end else begin
      next_valid = early_column;
      next_fresh = early_column && test_index_next == '0;
      next_iter0 = (early_op == NP_FIRST);
    end

    // Take the offset by mode, which holds for a code block or a group test
    next_offset = test_hold ? offset_delay_q[TEST_DELAY-2] : np.offset;

    next_index  = np.p1_next_valid ? np.p1_next_index : test_index_next;
    next_slot   = np.p1_next_valid ? np.p1_next_slot : control_delay_q[TEST_DELAY-2].slot;

    for (int q = 0; q < GROUPS; q++) begin
      next_enable[q] = np.p1_next_valid || (early_group == GROUP_W'(q));
    end
  end

  assign a_slot = np.p1_valid ? np.p1_slot : '0;

  always_comb begin
    a_result = RESULT_WRITE;
    if (test_beat && test_op == NP_PASS) begin
      a_result = RESULT_PASS;
    end else if (test_beat && (test_op == NP_FIRST || test_op == NP_NEXT)) begin
      a_result = RESULT_COLUMN;
    end
  end

  // Read the old check state for a layer's first column, and each edge's sign,
  // a cycle ahead so that both reach the lanes with the column
  assign check_read     = np.p1_next_valid && np.p1_next_first && !np.p1_next_iter0;
  assign sign_read_next = np.p1_early_valid && !np.p1_early_iter0;

  always_ff @(posedge clk) begin
    if (np.p1_valid && np.p1_first) begin
      row_q[np.p1_slot] <= np.p1_row;
    end
  end

  // Track the column in the update stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_normal_q <= 1'b0;
    end else begin
      column_normal_q <= np.p1_valid;
    end
  end

  always_ff @(posedge clk) begin
    column_slot_q  <= a_slot;
    column_qaddr_q <= np.p1_qaddr;
    column_edge_q  <= np.p1_edge;
  end

  // Find each phase 2 operation's Q: in the RAM, in the column written in
  // this cycle, whose write the RAM does not return yet, or in the column
  // arriving now, written in the next cycle
  always_comb begin
    c_source = Q_RAM;
    if (test_write) begin
      c_source = control_delay_q[TEST_DELAY-1].source;
    end else if (np.p1_valid && np.p1_slot == np.p2_slot && np.p1_qaddr == np.p2_qaddr) begin
      c_source = Q_NOW;
    end else if (column_normal_q && column_slot_q == np.p2_slot && column_qaddr_q == np.p2_qaddr) begin
      c_source = Q_LAST;
    end
    c_follow = np.p2_valid && np.p1_valid && !np.p1_first && np.p1_slot == np.p2_slot;
    c_index  = np.p2_valid ? np.p2_index : test_index_q;
    c_slot   = np.p2_valid ? np.p2_slot : control_delay_q[TEST_DELAY-1].slot;
    if (test_beat && control_delay_q[TEST_DELAY-1].follow) begin
      c_follow = 1'b1;
    end
  end

  // Register the write stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q   <= 1'b0;
      out_q     <= 1'b0;
      done_q    <= 1'b0;
      changed_q <= '0;
    end else begin
      write_q <= np.p2_valid;
      out_q   <= write_q;
      done_q  <= out_q && out_last_q;
      if (out_q) begin
        changed_q[out_slot_q] <= (!out_first_q && changed_q[out_slot_q]) || changed_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    write_first_q <= np.p2_first;
    write_last_q  <= np.p2_last;
    write_slot_q  <= np.p2_slot;
    write_addr_q  <= np.p2_addr;
    write_keep_q  <= np.p2_read_only;
    out_first_q   <= write_first_q;
    out_last_q    <= write_last_q;
    out_slot_q    <= write_slot_q;
  end

  // Keep each Q RAM entry's edge in flops beside the Q RAM, read a cycle
  // ahead of the Q RAM, so that the sign-store write address can be
  // registered beside its macros. The Q RAM read of the next cycle sees the
  // column written in this cycle, so that write is forwarded.
  sx_ram_1r1w #(
      .DEPTH(QRAM_DEPTH),
      .WIDTH(EDGE_ADDR_W)
  ) u_edge_ram (
      .clk    (clk),
      .rd_en  (np.p2_next_valid),
      .rd_addr(np.p2_next_qaddr),
      .rd_data(ram_edge),
      .wr_en  (column_normal_q),
      .wr_addr(column_qaddr_q),
      .wr_data(column_edge_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_forward_q <= 1'b0;
    end else begin
      edge_forward_q <= column_normal_q && column_qaddr_q == np.p2_next_qaddr;
    end
  end

  always_ff @(posedge clk) begin
    edge_forward_value_q <= column_edge_q;
  end

  // Take the edge of the entry for the sign store, a cycle ahead of the write
  always_comb begin
    case (c_source)
      Q_NOW:   write_edge_next = np.p1_edge;
      Q_LAST:  write_edge_next = column_edge_q;
      default: write_edge_next = edge_forward_q ? edge_forward_value_q : ram_edge;
    endcase
  end

  assign sign_write_next = np.p2_valid && !np.p2_read_only;

  // Reduce the layer's parity as its last write issues
  always_ff @(posedge clk) begin
    if (write_q && write_last_q) begin
      parity_fail_q <= |(lane_parity & mask_q);
    end
  end

  assign changed_now = |(lane_flag & mask_q);

  // Report the layer after its last write
  always_ff @(posedge clk) begin
    done_slot_q    <= out_slot_q;
    done_parity_q  <= parity_fail_q;
    done_changed_q <= (!out_first_q && changed_q[out_slot_q]) || changed_now;
  end

  assign np.done_valid   = done_q;
  assign np.done_slot    = done_slot_q;
  assign np.parity_fail  = done_parity_q;
  assign np.hard_changed = done_changed_q;

  // Store the compressed state after the layer's last write issues. A read
  // for a new layer takes the port first, and the write follows a cycle later.
  assign store_request = write_q && write_last_q && !write_keep_q;
  assign store_pending_next = (store_request || store_pending_q) && check_read;

  // Form the store slot of the next cycle
  always_comb begin
    decode_store_slot = np.p2_slot;
    if (store_pending_next) begin
      decode_store_slot = store_request ? write_slot_q : store_pending_slot_q;
    end
  end

  // Let a group test name the slot whose state the lanes show. The
  // check-store address is formed from the decoder's slot alone, so that the
  // test's slot select stays apart from the store.
  assign next_store_slot = test_hold ? control_delay_q[TEST_DELAY-2].state_slot : decode_store_slot;

  assign next_parity_slot = test_hold ? control_delay_q[TEST_DELAY-2].parity_slot : np.p2_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_pending_q <= 1'b0;
    end else begin
      store_pending_q <= store_pending_next;
    end
  end

  always_ff @(posedge clk) begin
    if (store_request) begin
      store_pending_slot_q <= write_slot_q;
    end
  end

  // Form the check-store access of the next cycle from the sequencer's
  // fields two cycles ahead and the write stage, a row written in this cycle
  // forwarded
  assign check_read_next = np.p1_early_valid && np.p1_early_first && !np.p1_early_iter0;
  assign store_request_next = np.p2_valid && np.p2_last && !np.p2_read_only;
  assign store_write_next = store_pending_next || (store_request_next && !check_read_next);

  always_comb begin
    store_row_next = row_q[decode_store_slot];
    if (np.p1_valid && np.p1_first && np.p1_slot == decode_store_slot) begin
      store_row_next = np.p1_row;
    end
    check_addr_next = check_read_next ? np.p1_early_row : store_row_next;
  end

  // Check store, in slices of three macro columns. Each slice registers its
  // own enable and address, so that no register drives more than six macros.
  for (genvar c = 0; c < CHECK_SLICES; c++) begin : g_check
    localparam int FIRST = c * CHECK_SLICE_W;
    localparam int SLICE_W = (CHECK_STORE_W - FIRST < CHECK_SLICE_W) ? CHECK_STORE_W - FIRST :
        CHECK_SLICE_W;

    (* keep *)logic                    slice_en_q;
    (* keep *)logic                    slice_write_q;
    (* keep *)logic [CHECK_ADDR_W-1:0] slice_addr_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slice_en_q    <= 1'b0;
        slice_write_q <= 1'b0;
      end else begin
        slice_en_q <= check_read_next || store_write_next || test_store_read_next ||
            test_store_write_next;
        slice_write_q <= !check_read_next && !test_store_read_next;
      end
    end

    always_ff @(posedge clk) begin
      slice_addr_q <= (test_store_read_next || test_store_write_next) ? test_row_next :
          check_addr_next;
    end

    sx_ram_1rw #(
        .DEPTH(CHECK_DEPTH),
        .WIDTH(SLICE_W)
    ) u_check_store (
        .clk    (clk),
        .en     (slice_en_q),
        .wr_en  (slice_write_q),
        .addr   (slice_addr_q),
        .wr_data(check_wr_bits[FIRST+:SLICE_W]),
        .rd_data(check_rd_bits[FIRST+:SLICE_W])
    );
  end

  assign check_wr_bits = check_wr_data;
  assign check_rd_data = check_rd_bits;

  // Sign store, in slices of one macro column. Each slice registers its own
  // enables and addresses a cycle ahead, so that no register drives more than
  // five macros.
  for (genvar c = 0; c < SIGN_SLICES; c++) begin : g_sign
    localparam int FIRST = c * SIGN_SLICE_W;
    localparam int SLICE_W = (LANES - FIRST < SIGN_SLICE_W) ? LANES - FIRST : SIGN_SLICE_W;

    (* keep *)logic                   read_en_q;
    (* keep *)logic [EDGE_ADDR_W-1:0] read_edge_q;
    (* keep *)logic                   write_en_q;
    (* keep *)logic [EDGE_ADDR_W-1:0] write_edge_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_en_q  <= 1'b0;
        write_en_q <= 1'b0;
      end else begin
        read_en_q  <= sign_read_next;
        write_en_q <= sign_write_next;
      end
    end

    always_ff @(posedge clk) begin
      read_edge_q  <= np.p1_early_edge;
      write_edge_q <= write_edge_next;
    end

    sx_ram_1r1w #(
        .DEPTH(SIGN_DEPTH),
        .WIDTH(SLICE_W)
    ) u_sign_store (
        .clk    (clk),
        .rd_en  (read_en_q),
        .rd_addr(read_edge_q),
        .rd_data(sign_rd_data[FIRST+:SLICE_W]),
        .wr_en  (write_en_q),
        .wr_addr(write_edge_q),
        .wr_data(sign_wr_data[FIRST+:SLICE_W])
    );
  end

  // Write a group test column's Q to a fixed entry in its update stage, and
  // read it back for a test write that takes its Q from the RAM
  assign test_column_next = test_beat && (test_op == NP_FIRST || test_op == NP_NEXT);

  // Find the test read a cycle ahead, from the beat a stage before the lanes
  assign test_ram_read_next = early_beat && early_op == NP_WRITE &&
      control_delay_q[TEST_DELAY-2].source == Q_RAM;

  // Q RAM, one entry per edge in flight, in slices of six macro columns.
  // Each slice registers its own enables and addresses a cycle ahead, the
  // read from the phase 2 operation and the write from the arriving column,
  // so that no gate drives an enable or address of every macro.
  for (genvar c = 0; c < QRAM_SLICES; c++) begin : g_q_ram
    localparam int FIRST = c * QRAM_SLICE_W;
    localparam int SLICE_W = (Q_WIDTH - FIRST < QRAM_SLICE_W) ? Q_WIDTH - FIRST : QRAM_SLICE_W;

    (* keep *)logic                   read_en_q;
    (* keep *)logic [QRAM_ADDR_W-1:0] read_addr_q;
    (* keep *)logic                   write_en_q;
    (* keep *)logic [QRAM_ADDR_W-1:0] write_entry_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_en_q  <= 1'b0;
        write_en_q <= 1'b0;
      end else begin
        read_en_q  <= np.p2_next_valid || test_ram_read_next;
        write_en_q <= np.p1_valid || test_column_next;
      end
    end

    always_ff @(posedge clk) begin
      read_addr_q   <= test_ram_read_next ? TEST_QADDR : np.p2_next_qaddr;
      write_entry_q <= test_column_next ? TEST_QADDR : np.p1_qaddr;
    end

    sx_ram_1r1w #(
        .DEPTH(QRAM_DEPTH),
        .WIDTH(SLICE_W)
    ) u_q_ram (
        .clk    (clk),
        .rd_en  (read_en_q),
        .rd_addr(read_addr_q),
        .rd_data(q_rd_data[FIRST+:SLICE_W]),
        .wr_en  (write_en_q),
        .wr_addr(write_entry_q),
        .wr_data(q_wr_data[FIRST+:SLICE_W])
    );
  end

  // Spread the RAM words over the lanes
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      lane_column[p] = lanes.data[p];
      lane_stored[p] = check_t'(check_rd_data[p]);
      lane_q_ram[p]  = q_rd_data[p*WORD_W+:WORD_W];
    end
  end

  // Gather the lanes' RAM writes
  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      check_wr_data[p] = lane_state[p];
    end
  end

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      sign_wr_data[p] = lane_q_sign[p];
    end
  end

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      q_wr_data[p*WORD_W+:WORD_W] = lane_q_word[p];
    end
  end

  // Groups
  for (genvar q = 0; q < GROUPS; q++) begin : g_group
    sx_np_group u_group (
        .clk             (clk),
        .rst_n           (rst_n),
        .next_valid      (next_valid),
        .next_enable     (next_enable[q]),
        .next_fresh      (next_fresh),
        .next_iter0      (next_iter0),
        .next_normal     (np.p1_next_valid),
        .next_offset     (next_offset),
        .next_index      (next_index),
        .next_slot       (next_slot),
        .next_test_sign  (control_delay_q[TEST_DELAY-2].sign),
        .a_result        (a_result),
        .own_state       (own_state_q),
        .column          (lane_column[q*GROUP_LANES:q*GROUP_LANES+GROUP_LANES-1]),
        .stored          (lane_stored[q*GROUP_LANES:q*GROUP_LANES+GROUP_LANES-1]),
        .sign_old        (sign_rd_data[q*GROUP_LANES+:GROUP_LANES]),
        .q_word          (lane_q_word[q*GROUP_LANES:q*GROUP_LANES+GROUP_LANES-1]),
        .c_source        (c_source),
        .c_index         (c_index),
        .c_slot          (c_slot),
        .c_follow        (c_follow),
        .q_ram           (lane_q_ram[q*GROUP_LANES:q*GROUP_LANES+GROUP_LANES-1]),
        .q_sign          (lane_q_sign[q*GROUP_LANES+:GROUP_LANES]),
        .result          (lane_result[q*GROUP_LANES:q*GROUP_LANES+GROUP_LANES-1]),
        .flag            (lane_flag[q*GROUP_LANES+:GROUP_LANES]),
        .next_store_slot (next_store_slot),
        .store_state     (lane_state[q*GROUP_LANES:q*GROUP_LANES+GROUP_LANES-1]),
        .next_parity_slot(next_parity_slot),
        .parity          (lane_parity[q*GROUP_LANES+:GROUP_LANES])
    );
  end

  // Write the posteriors back. The store registers the enable and address
  // beside its macros, so they leave here a cycle ahead of the data.
  always_comb begin
    bank.wr_en   = write_q && !write_keep_q;
    bank.wr_addr = write_addr_q;
    for (int p = 0; p < LANES; p++) begin
      bank.wr_data[p] = lane_result[p];
    end
  end

  // Write a bank step beat's results into the store's test row, the enable a
  // cycle ahead of the results as for the posteriors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_write_q <= 1'b0;
    end else begin
      store_write_q <= store_delay_q[TEST_DELAY-1];
    end
  end

  assign bank.wr_test = store_write_q;

  // Return the group under test's results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_delay_q <= '0;
      response_valid_q <= 1'b0;
    end else begin
      response_delay_q <= {response_delay_q[0], test_beat};
      response_valid_q <= response_delay_q[1];
    end
  end

  always_ff @(posedge clk) begin
    response_group_q <= {response_group_q[0], test_group};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view_q <= 1'b0;
    end else begin
      view_q <= test.active && test.state_view;
    end
  end

  // Fold the check state and parity of the group's lanes into the column
  // test's response, lane i taking those of lanes i + 8 (low ten bits) and
  // i + 4 (high nine bits). A fault in one lane reaches three distinct
  // response lanes, so it cannot cancel itself.
  always_comb begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      extra[i] = {
        lane_parity[int'(response_group_q[1])*GROUP_LANES+i],
        lane_state[int'(response_group_q[1])*GROUP_LANES+i]
      };
    end
    for (int i = 0; i < GROUP_LANES; i++) begin
      fold[i] = '0;
      if (view_q) begin
        fold[i] = extra[(i+8)%GROUP_LANES][POST_W-1:0] ^
            POST_W'(extra[(i+4)%GROUP_LANES][EXTRA_W-1:POST_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      response_data_q[i]  <= lane_result[int'(response_group_q[1])*GROUP_LANES+i] ^ fold[i];
      response_flags_q[i] <= lane_flag[int'(response_group_q[1])*GROUP_LANES+i];
    end
  end

  assign test.resp_valid = response_valid_q;
  assign test.resp_data  = response_data_q;
  assign test.resp_flags = response_flags_q;

endmodule
