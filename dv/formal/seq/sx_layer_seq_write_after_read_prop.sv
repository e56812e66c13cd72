// Write-after-read property of the layer sequencer

module sx_layer_seq_write_after_read_prop
  import sx_pkg::*;
  import sx_seq_pkg::*;
#(
    parameter int EDGE_STAGES       = 11,
    parameter int READ_QUEUE_DEPTH  = 16,
    parameter int WALK_QUEUE_DEPTH  = 6,
    parameter int OP_QUEUE_DEPTH    = 6,
    parameter int LAYER_QUEUE_DEPTH = FLIGHT_SLOTS + 1,
    parameter int P1_DELAY          = BANK_LAT + SHIFT_STAGES
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // Array port
    input logic       p1_valid,
    input logic [1:0] p1_slot,
    input logic       p1_first,
    input logic       p1_last,
    input logic       p2_valid,
    input logic [1:0] p2_slot,
    input logic       p2_first,
    input logic       p2_last,
    input logic       p2_read_only,

    // Read issue
    input logic                                      fire,
    input logic                                      read_head_valid,
    input seq_read_t                                 read_head,
    input logic         [FLIGHT_W-1:0]               issue_slot,
    input flight_mask_t                              busy,
    input logic                                      issued,
    input seq_read_t                                 issued_read,
    input logic         [FLIGHT_W-1:0]               issued_slot,
    input logic         [  P1_DELAY:1]               delay_valid,
    input logic         [  P1_DELAY:1]               delay_last,
    input logic         [  P1_DELAY:1][FLIGHT_W-1:0] delay_slot,
    input logic                                      reads_done,
    input logic                                      free_valid,
    input logic         [FLIGHT_W-1:0]               free_slot,

    // Write issue
    input logic                                            go,
    input logic                                            write_head_valid,
    input seq_write_t                                      write_head,
    input logic             [                         2:0] ready_layers,
    input logic             [                   DEG_W-1:0] write_position,
    input logic                                            address_valid,
    input seq_write_t                                      address_op,
    input logic                                            order_valid,
    input seq_write_t                                      order_op,
    input logic             [      $bits(seq_write_t)-1:0] op_entries      [   OP_QUEUE_DEPTH],
    input logic             [                         2:0] op_rd_ptr,
    input logic             [                         2:0] op_count,
    input logic                                            layer_push,
    input seq_write_layer_t                                layer_push_data,
    input logic             [$bits(seq_write_layer_t)-1:0] layer_entries   [LAYER_QUEUE_DEPTH],
    input logic             [                         1:0] layer_rd_ptr,
    input logic             [                         2:0] layer_count,

    // Column reads, stages oldest first
    input logic [            DEG_W-1:0]            edge_position,
    input logic [      EDGE_STAGES-1:0]            stage_valid,
    input logic [      EDGE_STAGES-1:0]            stage_first,
    input logic [      EDGE_STAGES-1:0]            stage_last,
    input logic [      EDGE_STAGES-1:0][DEG_W-1:0] stage_degree,
    input logic [                  4:0]            credits,
    input logic [$bits(seq_read_t)-1:0]            read_entries [READ_QUEUE_DEPTH],
    input logic [                  3:0]            read_rd_ptr,
    input logic [                  4:0]            read_count,

    // Layer walk
    input logic                          row_valid,
    input logic [             DEG_W-1:0] row_degree,
    input logic                          hold_valid,
    input logic [             DEG_W-1:0] hold_degree,
    input logic [$bits(seq_layer_t)-1:0] walk_entries[WALK_QUEUE_DEPTH],
    input logic [                   2:0] walk_rd_ptr,
    input logic [                   2:0] walk_count
);

  // Layers of a run are numbered modulo twice the slot count, so that a
  // number gives the layer's slot and tells apart the at most three layers
  // that hold a slot
  localparam int NUMBERS = 2 * FLIGHT_SLOTS;
  localparam int OPS = OP_QUEUE_DEPTH + 3;

  typedef logic [2:0] number_t;

  function automatic number_t next_number(number_t k);
    return (k == number_t'(NUMBERS - 1)) ? '0 : k + 1'b1;
  endfunction

  function automatic number_t previous_number(number_t k);
    return (k == '0) ? number_t'(NUMBERS - 1) : k - 1'b1;
  endfunction

  function automatic number_t distance(number_t to, number_t from);
    return (to >= from) ? number_t'(to - from) : number_t'(to + number_t'(NUMBERS) - from);
  endfunction

  function automatic logic [1:0] slot_of(number_t k);
    return (k >= number_t'(FLIGHT_SLOTS)) ? 2'(k - number_t'(FLIGHT_SLOTS)) : 2'(k);
  endfunction

  // Slots of the layers numbered from, up to and without to
  function automatic logic [3:0] slots_between(number_t from, number_t to);
    logic [3:0] mask;
    number_t    k;
    mask = '0;
    k    = from;
    for (int i = 0; i < FLIGHT_SLOTS; i++) begin
      if (number_t'(i) < distance(to, from)) begin
        mask[slot_of(k)] = 1'b1;
      end
      k = next_number(k);
    end
    return mask;
  endfunction

  logic       [    3:0] read_done_q;
  logic       [    3:0] read_last;
  logic       [    3:0] read_first;
  logic       [    3:0] write_last;

  number_t              first_fired_q;
  number_t              last_fired_q;
  number_t              reads_done_q;
  number_t              written_q;
  logic                 writing_q;
  number_t              read_before;
  number_t              written_before;
  number_t              freed_before;
  number_t              live_layers;
  logic                 counts_ordered;

  logic       [OPS-1:0] op_valid;
  seq_write_t [OPS-1:0] ops;
  logic                 write_order;
  logic                 op_shapes;
  logic                 write_opens;
  number_t              write_next;
  logic       [    3:0] write_layers;
  logic                 write_end;
  logic                 reads_in_flight;
  logic                 read_framing;
  logic                 degrees;
  logic                 write_position_kept;
  logic                 edge_position_kept;
  logic                 credits_kept;

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      read_last[s]  = p1_valid && p1_last && (p1_slot == 2'(s));
      read_first[s] = p1_valid && p1_first && (p1_slot == 2'(s));
      write_last[s] = p2_valid && p2_last && (p2_slot == 2'(s));
    end
  end

  // Note each slot whose layer has had its last read, until its last write,
  // the next first read in the slot or the end of the run
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      read_done_q <= '0;
    end else begin
      read_done_q <= read_last | (read_done_q & ~read_first & ~write_last);
    end
  end

  // Count the layers of the run through each step
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      first_fired_q <= '0;
      last_fired_q  <= '0;
      reads_done_q  <= '0;
      written_q     <= '0;
      writing_q     <= 1'b0;
    end else begin
      if (fire && read_head.first) begin
        first_fired_q <= next_number(first_fired_q);
      end
      if (fire && read_head.last) begin
        last_fired_q <= next_number(last_fired_q);
      end
      if (reads_done) begin
        reads_done_q <= next_number(reads_done_q);
      end
      if (go) begin
        writing_q <= !write_head.last;
        if (write_head.last) begin
          written_q <= next_number(written_q);
        end
      end
    end
  end

  // Take off the layers whose last read, last write or slot release is on
  // the port in this cycle
  assign read_before = (p1_valid && p1_last) ? previous_number(reads_done_q) : reads_done_q;
  assign written_before = (p2_valid && p2_last) ? previous_number(written_q) : written_q;
  assign freed_before = free_valid ? previous_number(written_before) : written_before;
  assign live_layers = distance(first_fired_q, written_q);

  // Order the counts from the oldest busy slot
  always_comb begin
    number_t to_written;
    number_t to_read_before;
    number_t to_read;
    number_t to_last;
    number_t to_first;
    to_written = distance(written_q, freed_before);
    to_read_before = distance(read_before, freed_before);
    to_read = distance(reads_done_q, freed_before);
    to_last = distance(last_fired_q, freed_before);
    to_first = distance(first_fired_q, freed_before);
    counts_ordered = (first_fired_q < number_t'(NUMBERS)) &&
        (last_fired_q < number_t'(NUMBERS)) && (reads_done_q < number_t'(NUMBERS)) &&
        (written_q < number_t'(NUMBERS)) &&
        (distance(written_before, freed_before) <= to_read_before) && (to_read_before <= to_read) &&
        (to_written <= to_read) && (to_read <= to_last) && (to_last <= to_first) &&
        (to_first <= to_last + 1'b1) && (to_first <= number_t'(FLIGHT_SLOTS)) &&
        (!writing_q || (reads_done_q != written_q));
  end

  // Line up the operations of the write side, oldest first
  always_comb begin
    logic [2:0] index;
    op_valid[0] = write_head_valid;
    ops[0]      = write_head;
    for (int i = 0; i < OP_QUEUE_DEPTH; i++) begin
      index         = 3'((int'(op_rd_ptr) + i) % OP_QUEUE_DEPTH);
      op_valid[i+1] = (3'(i) < op_count);
      ops[i+1]      = seq_write_t'(op_entries[index]);
    end
    op_valid[OPS-2] = order_valid;
    ops[OPS-2]      = order_op;
    op_valid[OPS-1] = address_valid;
    ops[OPS-1]      = address_op;
  end

  // Follow the write side from its oldest operation to the layer handed over
  // in this cycle. Every layer that has had its first read is there once, in
  // read order and in its own slot.
  always_comb begin
    number_t                expected;
    logic                   opens;
    logic             [3:0] layers;
    logic             [1:0] index;
    seq_write_layer_t       layer;
    expected    = written_q;
    opens       = !writing_q;
    layers      = '0;
    write_order = 1'b1;
    op_shapes   = 1'b1;
    for (int i = 0; i < OPS; i++) begin
      if (op_valid[i]) begin
        write_order = write_order && (ops[i].slot == slot_of(expected)) && (ops[i].first == opens);
        // A read-only layer has one operation, any other at least two
        op_shapes = op_shapes && (ops[i].read_only ? (ops[i].first && ops[i].last) :
                                                     !(ops[i].first && ops[i].last));
        opens = ops[i].last;
        if (ops[i].last) begin
          expected = next_number(expected);
          layers   = layers + 1'b1;
        end
      end
    end

    // The oldest queued layer may have had some operations fetched
    for (int i = 0; i < LAYER_QUEUE_DEPTH; i++) begin
      index = 2'((int'(layer_rd_ptr) + i) % LAYER_QUEUE_DEPTH);
      layer = seq_write_layer_t'(layer_entries[index]);
      if (3'(i) < layer_count) begin
        write_order = write_order && (layer.slot == slot_of(expected)) &&
            ((i == 0) ? ((write_position == '0) == opens) : opens);
        opens = 1'b1;
        expected = next_number(expected);
        layers = layers + 1'b1;
      end
    end
    if (layer_push) begin
      write_order = write_order && (layer_push_data.slot == slot_of(expected)) && opens;
      expected = next_number(expected);
      layers = layers + 1'b1;
    end
    write_opens  = opens;
    write_next   = expected;
    write_layers = layers;
  end

  assign write_end = write_opens && (write_next == first_fired_q) &&
      (write_layers == 4'(live_layers));

  // Follow the reads from their issue to the array port, oldest first. A
  // read that is not its layer's last leaves the layer open.
  always_comb begin
    number_t expected;
    logic    open;
    expected = reads_done_q;
    open = delay_valid[P1_DELAY] && !delay_last[P1_DELAY];
    reads_in_flight = !delay_valid[P1_DELAY] ||
        (delay_slot[P1_DELAY] ==
         slot_of(delay_last[P1_DELAY] ? previous_number(expected) : expected));
    for (int d = P1_DELAY - 1; d >= 1; d--) begin
      if (delay_valid[d]) begin
        reads_in_flight = reads_in_flight && (delay_slot[d] == slot_of(expected));
        expected = delay_last[d] ? next_number(expected) : expected;
        open = !delay_last[d];
      end
    end
    if (issued) begin
      reads_in_flight = reads_in_flight && (issued_slot == slot_of(expected));
      expected = issued_read.last ? next_number(expected) : expected;
      open = !issued_read.last;
    end
    reads_in_flight = reads_in_flight && (expected == last_fired_q) &&
        (!open || (first_fired_q == next_number(last_fired_q))) &&
        (issue_slot == slot_of(last_fired_q));
  end

  // Follow the reads still to issue, from the issue head to the next read
  // that the column stream forms, oldest first
  always_comb begin
    logic            opens;
    logic      [3:0] index;
    seq_read_t       read;
    opens        = (first_fired_q == last_fired_q);
    read_framing = 1'b1;
    if (read_head_valid) begin
      read_framing = read_framing && (read_head.first == opens);
      opens = read_head.last;
    end
    for (int i = 0; i < READ_QUEUE_DEPTH; i++) begin
      index = 4'((int'(read_rd_ptr) + i) % READ_QUEUE_DEPTH);
      read  = seq_read_t'(read_entries[index]);
      if (5'(i) < read_count) begin
        read_framing = read_framing && (read.first == opens);
        opens = read.last;
      end
    end
    for (int i = 0; i < EDGE_STAGES; i++) begin
      if (stage_valid[i]) begin
        read_framing = read_framing && (stage_first[i] == opens);
        opens = stage_last[i];
      end
    end
    read_framing = read_framing && ((edge_position == '0) == opens);
  end

  // Carry the row degree from the base-graph ROM to the write side. No row
  // of either graph has a single edge, and unused rows read zero.
  always_comb begin
    logic             [3:0] read_index;
    logic             [2:0] walk_index;
    logic             [1:0] layer_index;
    seq_read_t              read;
    seq_layer_t             walk_layer;
    seq_write_layer_t       layer;
    degrees = (!row_valid || (row_degree != DEG_W'(1))) &&
        (!hold_valid || (hold_degree != DEG_W'(1))) &&
        (!read_head_valid || (read_head.tag.degree != DEG_W'(1))) &&
        (!issued || (issued_read.tag.degree != DEG_W'(1)));
    for (int i = 0; i < WALK_QUEUE_DEPTH; i++) begin
      walk_index = 3'((int'(walk_rd_ptr) + i) % WALK_QUEUE_DEPTH);
      walk_layer = seq_layer_t'(walk_entries[walk_index]);
      if (3'(i) < walk_count) begin
        degrees = degrees && (walk_layer.degree != DEG_W'(1));
      end
    end
    for (int i = 0; i < EDGE_STAGES; i++) begin
      if (stage_valid[i]) begin
        degrees = degrees && (stage_degree[i] != DEG_W'(1));
      end
    end
    for (int i = 0; i < READ_QUEUE_DEPTH; i++) begin
      read_index = 4'((int'(read_rd_ptr) + i) % READ_QUEUE_DEPTH);
      read = seq_read_t'(read_entries[read_index]);
      if (5'(i) < read_count) begin
        degrees = degrees && (read.tag.degree != DEG_W'(1));
      end
    end
    for (int i = 0; i < LAYER_QUEUE_DEPTH; i++) begin
      layer_index = 2'((int'(layer_rd_ptr) + i) % LAYER_QUEUE_DEPTH);
      layer = seq_write_layer_t'(layer_entries[layer_index]);
      if (3'(i) < layer_count) begin
        degrees = degrees && (layer.degree != DEG_W'(1));
      end
    end
  end

  // Keep the fetch and read positions inside their layers
  always_comb begin
    seq_write_layer_t layer_out;
    seq_layer_t       walk_layer;
    layer_out = seq_write_layer_t'(layer_entries[layer_rd_ptr]);
    walk_layer = seq_layer_t'(walk_entries[walk_rd_ptr]);
    write_position_kept = (write_position == '0) || ((layer_count != '0) &&
        !layer_out.read_only && ((layer_out.degree == '0) || (write_position < layer_out.degree)));
    edge_position_kept = (edge_position == '0) || ((walk_count != '0) &&
        ((walk_layer.degree == '0) || (edge_position < walk_layer.degree)));
  end

  // Count every credit of the column stream once: free, in a stage or queued
  always_comb begin
    int held;
    held = int'(credits) + int'(read_count);
    for (int i = 0; i < EDGE_STAGES; i++) begin
      held += int'(stage_valid[i]);
    end
    credits_kept = (held == READ_QUEUE_DEPTH);
  end

  // The first two are the array's write-after-read rules and the third its
  // read-only rule. The others make them inductive.
  always_comb begin
    if (rst_n) begin
      a_write_after_read : assert (!p2_valid || read_done_q[p2_slot] || read_last[p2_slot]);
      a_last_write_after_read : assert (!(p2_valid && p2_last) || read_done_q[p2_slot]);
      a_read_only_single : assert (!(p2_valid && p2_read_only) || (p2_first && p2_last));

      a_counts_ordered : assert (counts_ordered);
      a_ready_layers : assert (ready_layers == 3'(distance(reads_done_q, written_q)));
      a_read_done_slots : assert (read_done_q == slots_between(written_before, read_before));
      a_busy_slots : assert (busy == slots_between(freed_before, first_fired_q) [FLIGHT_SLOTS-1:0]);
      a_write_slot :
      assert (!p2_valid || (p2_slot == slot_of(p2_last ? previous_number(written_q) : written_q)));
      a_free_slot : assert (!free_valid || (free_slot == slot_of(freed_before)));
      a_write_order : assert (write_order && write_end);
      a_op_shapes : assert (op_shapes);
      a_op_room :
      assert (int'(op_count) + int'(address_valid) + int'(order_valid) +
          int'(write_head_valid) <= OP_QUEUE_DEPTH);
      a_reads_in_flight : assert (reads_in_flight);
      a_read_framing : assert (read_framing);
      a_degrees : assert (degrees);
      a_write_position : assert (write_position_kept);
      a_edge_position : assert (edge_position_kept);
      a_credits : assert (credits_kept);
    end
  end

endmodule

bind sx_layer_seq sx_layer_seq_write_after_read_prop u_sx_layer_seq_write_after_read_prop (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .p1_valid(np.p1_valid),
    .p1_slot(np.p1_slot),
    .p1_first(np.p1_first),
    .p1_last(np.p1_last),
    .p2_valid(np.p2_valid),
    .p2_slot(np.p2_slot),
    .p2_first(np.p2_first),
    .p2_last(np.p2_last),
    .p2_read_only(np_p2_read_only),
    .fire(u_issue.fire),
    .read_head_valid(u_issue.head_valid),
    .read_head(u_issue.head),
    .issue_slot(u_issue.slot),
    .busy(u_issue.busy),
    .issued(u_issue.issued),
    .issued_read(u_issue.issued_read),
    .issued_slot(u_issue.issued_slot),
    .delay_valid(u_issue.delay_valid),
    .delay_last({
      u_issue.delay_op[4].last,
      u_issue.delay_op[3].last,
      u_issue.delay_op[2].last,
      u_issue.delay_op[1].last
    }),
    .delay_slot({
      u_issue.delay_op[4].slot,
      u_issue.delay_op[3].slot,
      u_issue.delay_op[2].slot,
      u_issue.delay_op[1].slot
    }),
    .reads_done(reads_done),
    .free_valid(free_valid),
    .free_slot(free_slot),
    .go(u_write.go),
    .write_head_valid(u_write.head_valid),
    .write_head(u_write.head),
    .ready_layers(u_write.ready_layers),
    .write_position(u_write.position),
    .address_valid(u_write.address_valid),
    .address_op(u_write.address_op),
    .order_valid(u_write.order_valid),
    .order_op(u_write.order_op),
    .op_entries(u_write.u_op_queue.entries),
    .op_rd_ptr(u_write.u_op_queue.rd_ptr),
    .op_count(u_write.u_op_queue.count),
    .layer_push(write_layer_valid),
    .layer_push_data(write_layer),
    .layer_entries(u_write.u_layer_queue.entries),
    .layer_rd_ptr(u_write.u_layer_queue.rd_ptr),
    .layer_count(u_write.u_layer_queue.count),
    .edge_position(u_edges.position),
    .stage_valid({
      u_edges.address_valid,
      u_edges.order_valid,
      u_edges.lookup_valid,
      u_edges.table_valid,
      u_edges.reduce_valid,
      u_edges.radix_valid[1],
      u_edges.radix_valid[2],
      u_edges.radix_valid[3],
      u_edges.radix_valid[4],
      u_edges.shift_valid,
      u_edges.record_valid
    }),
    .stage_first({
      u_edges.address_meta.first,
      u_edges.order_meta.first,
      u_edges.lookup_meta.first,
      u_edges.table_meta.first,
      u_edges.reduce_meta.first,
      u_edges.radix_meta[1].first,
      u_edges.radix_meta[2].first,
      u_edges.radix_meta[3].first,
      u_edges.radix_meta[4].first,
      u_edges.shift_meta.first,
      u_edges.record_meta.first
    }),
    .stage_last({
      u_edges.address_meta.last,
      u_edges.order_meta.last,
      u_edges.lookup_meta.last,
      u_edges.table_meta.last,
      u_edges.reduce_meta.last,
      u_edges.radix_meta[1].last,
      u_edges.radix_meta[2].last,
      u_edges.radix_meta[3].last,
      u_edges.radix_meta[4].last,
      u_edges.shift_meta.last,
      u_edges.record_meta.last
    }),
    .stage_degree({
      u_edges.address_meta.tag.degree,
      u_edges.order_meta.tag.degree,
      u_edges.lookup_meta.tag.degree,
      u_edges.table_meta.tag.degree,
      u_edges.reduce_meta.tag.degree,
      u_edges.radix_meta[1].tag.degree,
      u_edges.radix_meta[2].tag.degree,
      u_edges.radix_meta[3].tag.degree,
      u_edges.radix_meta[4].tag.degree,
      u_edges.shift_meta.tag.degree,
      u_edges.record_meta.tag.degree
    }),
    .credits(u_edges.credits),
    .read_entries(u_edges.u_read_queue.entries),
    .read_rd_ptr(u_edges.u_read_queue.rd_ptr),
    .read_count(u_edges.u_read_queue.count),
    .row_valid(u_walk.row_valid),
    .row_degree(row_degree),
    .hold_valid(u_walk.hold_valid),
    .hold_degree(u_walk.hold.degree),
    .walk_entries(u_walk.u_layer_queue.entries),
    .walk_rd_ptr(u_walk.u_layer_queue.rd_ptr),
    .walk_count(u_walk.u_layer_queue.count)
);
