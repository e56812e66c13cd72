// Node-processor array checker

module sx_np_array_chk
  import sx_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   p1_valid,
    input logic [            1:0] p1_slot,
    input logic                   p1_first,
    input logic                   p1_last,
    input logic                   p1_iter0,
    input logic                   p2_valid,
    input logic [            1:0] p2_slot,
    input logic                   p2_first,
    input logic                   p2_last,
    input logic                   p2_read_only,
    input logic                   lanes_valid,
    input logic                   done_valid,
    input logic                   test_active,
    input logic                   check_read,
    input logic                   store_request,
    input logic                   store_pending,
    input logic                   p1_next_valid,
    input logic                   p1_next_iter0,
    input logic                   p1_next_first,
    input logic [        ROW_W:0] p1_next_row,
    input logic                   p1_early_valid,
    input logic                   p1_early_first,
    input logic                   p1_early_iter0,
    input logic [        ROW_W:0] p1_early_row,
    input logic                   check_en,
    input logic                   check_write,
    input logic [        ROW_W:0] check_addr,
    input logic                   slice_en,
    input logic                   slice_write,
    input logic [        ROW_W:0] slice_addr,
    input logic [   OFFSET_W-1:0] offset,
    input logic                   test_hold,
    input logic [        ROW_W:0] check_row,
    input logic [        ROW_W:0] store_row,
    input logic                   sign_read,
    input logic                   sign_write,
    input logic [       EDGE_W:0] sign_read_edge,
    input logic [       EDGE_W:0] sign_write_edge,
    input logic                   sign_read_now,
    input logic [       EDGE_W:0] sign_read_edge_now,
    input logic                   sign_write_now,
    input logic                   column_normal,
    input logic                   store_write,
    input logic                   test_column_next,
    input logic                   test_ram_read,
    input logic                   p2_next_valid,
    input logic [QRAM_ADDR_W-1:0] p2_qaddr,
    input logic [QRAM_ADDR_W-1:0] p2_next_qaddr,
    input logic                   qram_read_en,
    input logic [QRAM_ADDR_W-1:0] qram_read_addr,
    input logic [QRAM_ADDR_W-1:0] column_qaddr,
    input logic                   qram_write_en,
    input logic [QRAM_ADDR_W-1:0] qram_write_addr,
    input logic                   test_store_read,
    input logic                   test_store_write
);

  localparam int DEGREE_MIN = 3;
  localparam int FLIGHTS = LAYERS_IN_FLIGHT;

  logic               p1_open_q;
  logic [        1:0] p1_slot_q;
  int                 p1_count_q;
  logic               p2_open_q;
  logic [        1:0] p2_slot_q;
  int                 p2_count_q;
  logic [FLIGHTS-1:0] busy_q;
  logic [FLIGHTS-1:0] read_done_q;
  logic               iter0_q;
  logic               block_start;
  logic               test_column;

  // A code block that ends on a zero syndrome abandons the speculative layers
  // of the next iteration after their reads. The first read of iteration 0
  // after any later-iteration read starts a new block and frees every slot.
  assign block_start = p1_valid && p1_first && p1_iter0 && !iter0_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iter0_q <= 1'b1;
    end else if (p1_valid) begin
      iter0_q <= p1_iter0;
    end
  end

  // Track the group test's column write, a cycle after its beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_column <= 1'b0;
    end else begin
      test_column <= test_column_next;
    end
  end

  // Follow each layer through its two phases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_open_q   <= 1'b0;
      p2_open_q   <= 1'b0;
      p1_count_q  <= 0;
      p2_count_q  <= 0;
      busy_q      <= '0;
      read_done_q <= '0;
    end else begin
      if (block_start) begin
        busy_q      <= '0;
        read_done_q <= '0;
      end
      if (p1_valid) begin
        p1_open_q  <= !p1_last;
        p1_slot_q  <= p1_slot;
        p1_count_q <= p1_first ? 1 : p1_count_q + 1;
        if (p1_first) begin
          busy_q[p1_slot] <= 1'b1;
        end
        if (p1_last) begin
          read_done_q[p1_slot] <= 1'b1;
        end
      end
      if (p2_valid) begin
        p2_open_q  <= !p2_last;
        p2_slot_q  <= p2_slot;
        p2_count_q <= p2_first ? 1 : p2_count_q + 1;
        if (p2_last) begin
          busy_q[p2_slot]      <= 1'b0;
          read_done_q[p2_slot] <= 1'b0;
        end
      end
    end
  end

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p1_valid |-> int'(p1_slot) < FLIGHTS) and (p2_valid |-> int'(p2_slot) < FLIGHTS));

  // A layer's reads, and its writes, come without another layer's in between
  a_reads_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid && !block_start |-> (p1_open_q ? (!p1_first && p1_slot == p1_slot_q) : p1_first));

  a_writes_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid |-> (p2_open_q ? (!p2_first && p2_slot == p2_slot_q) : p2_first));

  // Rows have at least three edges
  a_read_degree :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid && p1_last |-> (p1_first ? 1 : p1_count_q + 1) >= DEGREE_MIN);

  a_write_degree :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid && p2_last && !p2_read_only |-> (p2_first ? 1 : p2_count_q + 1) >= DEGREE_MIN);

  // A slot takes a new layer only after its last write issued, and its
  // writes start no earlier than the cycle of its last read
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid && p1_first && !block_start |-> !busy_q[p1_slot]);

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid |-> read_done_q[p2_slot] || (p1_valid && p1_last && p1_slot == p2_slot));

  // The layer's parity report and check-state store read the lanes' slot
  // registers a cycle after its last write, and these take a column a cycle
  // after it arrives. So the last write comes at least a cycle after the last
  // read. Only a read-only layer, with fewer than three writes, can break this.
  a_last_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid && p2_last |-> read_done_q[p2_slot]);

  // The shifted column comes with its operation
  a_column_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid |-> lanes_valid);

  // A layer reports three cycles after its last write issued
  a_done_timing :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(
      p2_valid && p2_last, 3
  ));

  a_done_follows :
  assert property (@(posedge clk) disable iff (!rst_n) p2_valid && p2_last |-> ##3 done_valid);

  // A delayed check store write always finds the port free a cycle later
  a_store_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(store_pending && (store_request || check_read)));

  // The state reads of a column issue a cycle ahead of it
  a_state_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid && !p1_iter0 |-> $past(
      p1_next_valid && !p1_next_iter0
  ));

  // The groups register the arrival controls from the next fields, so these
  // must turn into the phase 1 fields a cycle later
  a_next_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> p1_valid == $past(
      p1_next_valid
  ));

  a_next_fields :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid |-> p1_first == $past(
      p1_next_first
  ) && p1_iter0 == $past(
      p1_next_iter0
  ));

  // The check store registers its access from the early fields, so these
  // must turn into the next fields a cycle later
  a_early_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> p1_next_valid == $past(
      p1_early_valid
  ));

  a_early_fields :
  assert property (@(posedge clk) disable iff (!rst_n) p1_next_valid |-> p1_next_first == $past(
      p1_early_first
  ) && p1_next_iter0 == $past(
      p1_early_iter0
  ) && p1_next_row == $past(
      p1_early_row
  ));

  // Every slice's registered access equals the access formed in its cycle
  a_check_access :
  assert property (@(posedge clk) disable iff (!rst_n) slice_en == check_en &&
      (!check_en || (slice_write == check_write && slice_addr == check_addr)));

  // The offset register follows the mode, not the column
  a_offset_steady :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid |-> !$past(
      test_hold
  ) && offset == $past(
      offset
  ));

  // A state read never meets the write of the same row or edge, whose old
  // value the RAM would return
  a_check_read_after_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(check_read && store_request && check_row == store_row));

  a_sign_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sign_read && sign_write && sign_read_edge == sign_write_edge));

  // Group tests run while the array is idle
  a_test_alone :
  assert property (@(posedge clk) disable iff (!rst_n) test_active |-> !p1_valid && !p2_valid);

  // A group test's writes and reads of Q RAM entry 0 never meet a decoder
  // access, and no check-store access runs while a test holds the array
  a_test_hold_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_hold |-> !column_normal && !p2_valid && !check_read && !store_write);

  // In a group test only the store step reaches the check store, and its
  // read and write never meet on the one port
  a_test_hold_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      test_hold |-> slice_en == (test_store_read || test_store_write));

  a_test_store_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(test_store_read && test_store_write));

  a_test_ram_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(test_ram_read && test_column));

  // The Q RAM registers its read from the phase 2 fields a cycle ahead, so
  // these must turn into the phase 2 fields a cycle later
  a_p2_next_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> p2_valid == $past(
      p2_next_valid
  ));

  a_p2_next_qaddr :
  assert property (@(posedge clk) disable iff (!rst_n) p2_valid |-> p2_qaddr == $past(
      p2_next_qaddr
  ));

  // Every Q RAM slice's registered read equals the read of its cycle
  a_qram_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      qram_read_en == (p2_valid || test_ram_read) &&
      (!qram_read_en || qram_read_addr == (test_ram_read ? QRAM_ADDR_W'(0) : p2_qaddr)));

  // Every slice's registered write equals the column write of its cycle
  a_qram_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      qram_write_en == (column_normal || test_column) &&
      (!qram_write_en || qram_write_addr == (test_column ? QRAM_ADDR_W'(0) : column_qaddr)));

  // The sign store registers its reads from phase 1 two cycles ahead, so
  // every read that a column needs must be in the registers a cycle later
  a_sign_read_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      sign_read_now |-> sign_read && sign_read_edge == sign_read_edge_now);

  a_sign_write_registered :
  assert property (@(posedge clk) disable iff (!rst_n) sign_write == sign_write_now);

endmodule

bind sx_np_array sx_np_array_chk u_sx_np_array_chk (
    .clk(clk),
    .rst_n(rst_n),
    .p1_valid(np.p1_valid),
    .p1_slot(np.p1_slot),
    .p1_first(np.p1_first),
    .p1_last(np.p1_last),
    .p1_iter0(np.p1_iter0),
    .p2_valid(np.p2_valid),
    .p2_slot(np.p2_slot),
    .p2_first(np.p2_first),
    .p2_last(np.p2_last),
    .p2_read_only(np.p2_read_only),
    .lanes_valid(lanes.valid),
    .done_valid(np.done_valid),
    .test_active(test.active),
    .check_read(check_read),
    .store_request(store_request),
    .store_pending(store_pending_q),
    .p1_next_valid(np.p1_next_valid),
    .p1_next_iter0(np.p1_next_iter0),
    .p1_next_first(np.p1_next_first),
    .p1_next_row(np.p1_next_row),
    .p1_early_valid(np.p1_early_valid),
    .p1_early_first(np.p1_early_first),
    .p1_early_iter0(np.p1_early_iter0),
    .p1_early_row(np.p1_early_row),
    .check_en(check_read || store_pending_q || (store_request && !check_read) ||
        (valid_delay_q[1] && op_delay_q[1] == NP_NEXT && control_delay_q[1].source == Q_RAM) ||
        (test_beat && test_op == NP_PASS && control_delay_q[2].source == Q_RAM)),
    .check_write(!check_read &&
        !(valid_delay_q[1] && op_delay_q[1] == NP_NEXT && control_delay_q[1].source == Q_RAM)),
    .check_addr     ((test_beat && test_op == NP_PASS && control_delay_q[2].source == Q_RAM) ?
        (ROW_W + 1)'(store_row(
        offset_delay_q[2]
    )) : (valid_delay_q[1] && op_delay_q[1] == NP_NEXT && control_delay_q[1].source == Q_RAM) ? '0 :
        check_read ?
        np.p1_next_row : (ROW_W + 1)'(row_q[store_pending_q?store_pending_slot_q : write_slot_q])),
    .slice_en(g_check[0].slice_en_q),
    .slice_write(g_check[0].slice_write_q),
    .slice_addr((ROW_W + 1)'(g_check[0].slice_addr_q)),
    .offset(np.offset),
    .test_hold(test_hold),
    .check_row(np.p1_next_row),
    .store_row(row_q[write_slot_q]),
    .sign_read(g_sign[0].read_en_q),
    .sign_write(g_sign[0].write_en_q),
    .sign_read_edge(g_sign[0].read_edge_q),
    .sign_write_edge(g_sign[0].write_edge_q),
    .sign_read_now(np.p1_next_valid && !np.p1_next_iter0),
    .sign_read_edge_now(np.p1_next_edge),
    .sign_write_now(write_q && !write_keep_q),
    .column_normal(column_normal_q),
    .store_write(store_pending_q || (store_request && !check_read)),
    .test_column_next(test_column_next),
    .test_ram_read(test_write && control_delay_q[TEST_DELAY-1].source == Q_RAM),
    .p2_next_valid(np.p2_next_valid),
    .p2_qaddr(np.p2_qaddr),
    .p2_next_qaddr(np.p2_next_qaddr),
    .qram_read_en(g_q_ram[QRAM_SLICES-1].read_en_q),
    .qram_read_addr(g_q_ram[QRAM_SLICES-1].read_addr_q),
    .column_qaddr(column_qaddr_q),
    .qram_write_en(g_q_ram[QRAM_SLICES-1].write_en_q),
    .qram_write_addr(g_q_ram[QRAM_SLICES-1].write_entry_q),
    .test_store_read(valid_delay_q[1] && op_delay_q[1] == NP_NEXT &&
        control_delay_q[1].source == Q_RAM),
    .test_store_write(test_beat && test_op == NP_PASS && control_delay_q[2].source == Q_RAM)
);
