// Read issue with hazard scoreboard

module sx_seq_issue
  import sx_pkg::*;
  import sx_seq_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               run,
    input  logic                               run_end,
    input  logic                               freeze,
    // Reads in issue order
    input  logic                               read_valid,
    output logic                               read_ready,
    input  seq_read_t                          read,
    // Writes issued and layers finished by the write side
    input  logic                               clear_valid,
    input  logic             [BANK_ADDR_W-1:0] clear_addr,
    input  logic                               free_valid,
    input  logic             [   FLIGHT_W-1:0] free_slot,
    // Bank read, given a cycle ahead of the read
    output logic                               rd_en,
    output logic             [BANK_ADDR_W-1:0] rd_addr,
    // Shift network rotation in the cycle of the read, ahead of its data
    output logic             [    SHIFT_W-1:0] shift_next_rotate,
    output logic                               shift_next_odd_pass,
    // Shift network control, one cycle after the read
    output logic                               shift_valid,
    output logic             [    SHIFT_W-1:0] shift_rotate,
    output logic                               shift_odd_pass,
    // Phase 1, four cycles after the read
    output logic                               p1_valid,
    output logic             [   FLIGHT_W-1:0] p1_slot,
    output logic                               p1_first,
    output logic                               p1_last,
    output logic             [      DEG_W-1:0] p1_index,
    output logic             [        ROW_W:0] p1_row,
    output logic             [       EDGE_W:0] p1_edge,
    output logic             [QRAM_ADDR_W-1:0] p1_qaddr,
    output logic                               p1_iter0,
    // Phase 1 a cycle ahead, for the array's state reads
    output logic                               p1_next_valid,
    output logic                               p1_next_first,
    output logic             [        ROW_W:0] p1_next_row,
    output logic             [       EDGE_W:0] p1_next_edge,
    output logic                               p1_next_iter0,
    output logic             [      DEG_W-1:0] p1_next_index,
    output logic             [   FLIGHT_W-1:0] p1_next_slot,
    // Phase 1 two cycles ahead, for the array's check-store address
    output logic                               p1_early_valid,
    output logic                               p1_early_first,
    output logic             [        ROW_W:0] p1_early_row,
    output logic             [       EDGE_W:0] p1_early_edge,
    output logic                               p1_early_iter0,
    // Layer handed to the write side at its first read
    output logic                               layer_valid,
    output seq_write_layer_t                   layer,
    // Edge column and shift for the write side
    output logic                               edge_valid,
    output logic             [   FLIGHT_W-1:0] edge_slot,
    output logic             [      DEG_W-1:0] edge_index,
    output seq_edge_slot_t                     edge_entry,
    // Layer whose last phase 1 issues in the next cycle
    output logic                               reads_done,
    // First read of an iteration or of the read-only pass, in the cycle it issues
    output logic                               iteration_start,
    output logic                               iteration_read_only
);

  localparam int P1_DELAY = BANK_LAT + SHIFT_STAGES;

  // Operation carried from the read to phase 1
  typedef struct packed {
    logic [FLIGHT_W-1:0]    slot;
    logic                   first;
    logic                   last;
    logic [DEG_W-1:0]       index;
    logic [ROW_W:0]         row;
    logic [EDGE_W:0]        edge_index;
    logic [QRAM_ADDR_W-1:0] qaddr;
    logic                   iter0;
  } p1_op_t;

  logic                           head_valid;
  seq_read_t                      head;
  logic                           fire;
  logic         [ BANK_DEPTH-1:0] pending;
  flight_mask_t                   busy;
  logic         [   FLIGHT_W-1:0] slot;
  logic         [QRAM_ADDR_W-1:0] qaddr;

  logic                           issued;
  // The store takes the address a cycle ahead, so the issued copy keeps an
  // address field that nothing reads
  /* verilator lint_off UNUSEDSIGNAL */
  seq_read_t                      issued_read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [   FLIGHT_W-1:0] issued_slot;
  logic         [QRAM_ADDR_W-1:0] issued_qaddr;

  logic         [     P1_DELAY:1] delay_valid;
  p1_op_t       [     P1_DELAY:1] delay_op;
  logic         [    SHIFT_W-1:0] delay_rotate;
  logic                           delay_odd_pass;

  // Refill the head register from the read queue
  assign read_ready = !head_valid || fire;

  // Issue the head read once every earlier write to its address has issued and,
  // for a layer's first read, once its slot has finished writing
  assign fire = head_valid && !freeze && !pending[head.addr] && (!head.first || !busy[slot]);

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      head_valid <= 1'b0;
    end else if (read_ready) begin
      head_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid && read_ready) begin
      head <= read;
    end
  end

  // Track the writes still owed to every bank address
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      pending <= '0;
    end else begin
      for (int a = 0; a < BANK_DEPTH; a++) begin
        if (fire && !head.tag.read_only && head.addr == BANK_ADDR_W'(a)) begin
          pending[a] <= 1'b1;
        end else if (clear_valid && clear_addr == BANK_ADDR_W'(a)) begin
          pending[a] <= 1'b0;
        end
      end
    end
  end

  // Give each layer the next slot in turn
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      busy <= '0;
      slot <= '0;
    end else begin
      for (int s = 0; s < FLIGHT_SLOTS; s++) begin
        if (fire && head.first && slot == FLIGHT_W'(s)) begin
          busy[s] <= 1'b1;
        end else if (free_valid && free_slot == FLIGHT_W'(s)) begin
          busy[s] <= 1'b0;
        end
      end
      if (fire && head.last) begin
        slot <= (slot == FLIGHT_W'(FLIGHT_SLOTS - 1)) ? '0 : slot + 1'b1;
      end
    end
  end

  assign qaddr = qram_address(slot, head.index);

  // Register the read
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      issued <= 1'b0;
    end else begin
      issued <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      issued_read  <= head;
      issued_slot  <= slot;
      issued_qaddr <= qaddr;
    end
  end

  // The store registers the read address near its macros, so the read leaves
  // here in the cycle it fires and is taken with issued
  assign rd_en             = fire && run;
  assign rd_addr           = head.addr;

  // Hand the layer and its edges to the write side
  assign layer_valid       = issued && issued_read.first;
  assign layer.slot        = issued_slot;
  assign layer.order_base  = issued_read.tag.order_base;
  assign layer.degree      = issued_read.tag.degree;
  assign layer.read_only   = issued_read.tag.read_only;
  assign layer.iter_first  = issued_read.tag.iter_first;
  assign layer.iter_last   = issued_read.tag.iter_last;

  assign edge_valid        = issued;
  assign edge_slot         = issued_slot;
  assign edge_index        = issued_read.index;
  assign edge_entry.column = issued_read.column;
  assign edge_entry.odd    = issued_read.odd;
  assign edge_entry.shift  = issued_read.shift;

  // Carry the operation to the shift network and the array
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[P1_DELAY-1:1], issued};
    end
  end

  always_ff @(posedge clk) begin
    if (issued) begin
      delay_op[1].slot       <= issued_slot;
      delay_op[1].first      <= issued_read.first;
      delay_op[1].last       <= issued_read.last;
      delay_op[1].index      <= issued_read.index;
      delay_op[1].row        <= issued_read.row;
      delay_op[1].edge_index <= issued_read.edge_index;
      delay_op[1].qaddr      <= issued_qaddr;
      delay_op[1].iter0      <= issued_read.tag.iter0;
      delay_rotate           <= issued_read.rotate;
      delay_odd_pass         <= issued_read.odd_pass;
    end
    for (int d = 2; d <= P1_DELAY; d++) begin
      if (delay_valid[d-1]) begin
        delay_op[d] <= delay_op[d-1];
      end
    end
  end

  // Give the network the rotation a cycle ahead, straight from the issue register
  assign shift_next_rotate   = issued_read.rotate;
  assign shift_next_odd_pass = issued_read.odd_pass;

  assign shift_valid         = delay_valid[1];
  assign shift_rotate        = delay_rotate;
  assign shift_odd_pass      = delay_odd_pass;

  assign p1_valid            = delay_valid[P1_DELAY];
  assign p1_slot             = delay_op[P1_DELAY].slot;
  assign p1_first            = delay_op[P1_DELAY].first;
  assign p1_last             = delay_op[P1_DELAY].last;
  assign p1_index            = delay_op[P1_DELAY].index;
  assign p1_row              = delay_op[P1_DELAY].row;
  assign p1_edge             = delay_op[P1_DELAY].edge_index;
  assign p1_qaddr            = delay_op[P1_DELAY].qaddr;
  assign p1_iter0            = delay_op[P1_DELAY].iter0;

  assign p1_next_valid       = delay_valid[P1_DELAY-1] && run;
  assign p1_next_first       = delay_op[P1_DELAY-1].first;
  assign p1_next_row         = delay_op[P1_DELAY-1].row;
  assign p1_next_edge        = delay_op[P1_DELAY-1].edge_index;
  assign p1_next_iter0       = delay_op[P1_DELAY-1].iter0;
  assign p1_next_index       = delay_op[P1_DELAY-1].index;
  assign p1_next_slot        = delay_op[P1_DELAY-1].slot;

  // Mask the early valid with the end of the run, which clears the delay line
  assign p1_early_valid      = delay_valid[P1_DELAY-2] && run && !run_end;
  assign p1_early_first      = delay_op[P1_DELAY-2].first;
  assign p1_early_row        = delay_op[P1_DELAY-2].row;
  assign p1_early_edge       = delay_op[P1_DELAY-2].edge_index;
  assign p1_early_iter0      = delay_op[P1_DELAY-2].iter0;

  // Mark the first read of each pass over the layers
  assign iteration_start     = issued && issued_read.first && issued_read.tag.iter_first;
  assign iteration_read_only = issued_read.tag.read_only;

  // A write may issue in the cycle of its layer's last phase 1
  assign reads_done          = delay_valid[P1_DELAY-1] && delay_op[P1_DELAY-1].last;

endmodule
