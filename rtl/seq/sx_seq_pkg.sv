// Layer sequencer definitions

package sx_seq_pkg;

  import sx_pkg::*;
  import sx_layer_order_pkg::EDGE_ADDR_W;

  // Layers in flight and their Q RAM regions
  localparam int FLIGHT_SLOTS = LAYERS_IN_FLIGHT;
  localparam int FLIGHT_W = 2;
  localparam int QRAM_STRIDE = 20;

  // Half width keeps the odd sub-vector of column c at c + ODD_OFFSET
  localparam int ODD_OFFSET = COLS_MAX;

  // Columns whose rotation goes to the readout
  localparam int SYSTEMATIC = BG1_KB;

  typedef logic [FLIGHT_SLOTS-1:0] flight_mask_t;
  typedef logic [SYSTEMATIC-1:0][SHIFT_W-1:0] stored_shift_t;

  // Q RAM address of an edge of the layer in a slot
  function automatic logic [QRAM_ADDR_W-1:0] qram_address(logic [FLIGHT_W-1:0] slot,
                                                          logic [DEG_W-1:0] index);
    return QRAM_ADDR_W'(slot) * QRAM_ADDR_W'(QRAM_STRIDE) + QRAM_ADDR_W'(index);
  endfunction

  // Bank address of a column or of its odd sub-vector
  function automatic logic [BANK_ADDR_W-1:0] bank_address(col_t column, logic odd);
    return BANK_ADDR_W'(column) + (odd ? BANK_ADDR_W'(ODD_OFFSET) : '0);
  endfunction

  // One layer of an iteration or of the read-only pass
  typedef struct packed {
    row_t                   row;
    logic [EDGE_ADDR_W-1:0] order_base;
    edge_t                  row_start;
    logic [DEG_W-1:0]       degree;
    logic                   iter0;
    logic                   read_only;
    logic                   iter_first;
    logic                   iter_last;
  } seq_layer_t;

  // Layer fields that travel with every column read
  typedef struct packed {
    logic [EDGE_ADDR_W-1:0] order_base;
    logic [DEG_W-1:0]       degree;
    logic                   iter0;
    logic                   read_only;
    logic                   iter_first;
    logic                   iter_last;
  } seq_layer_tag_t;

  // One column read in issue order
  typedef struct packed {
    logic [BANK_ADDR_W-1:0] addr;
    col_t                   column;
    logic                   odd;
    logic [SHIFT_W-1:0]     shift;
    logic [SHIFT_W-1:0]     rotate;
    logic [DEG_W-1:0]       index;
    logic [ROW_W:0]         row;
    logic [EDGE_W:0]        edge_index;
    logic                   odd_pass;
    logic                   first;
    logic                   last;
    seq_layer_tag_t         tag;
  } seq_read_t;

  // Layer handed from the read side to the write side
  typedef struct packed {
    logic [FLIGHT_W-1:0]    slot;
    logic [EDGE_ADDR_W-1:0] order_base;
    logic [DEG_W-1:0]       degree;
    logic                   read_only;
    logic                   iter_first;
    logic                   iter_last;
  } seq_write_layer_t;

  // One phase 2 operation in write order
  typedef struct packed {
    logic [FLIGHT_W-1:0] slot;
    logic [DEG_W-1:0]    index;
    logic                first;
    logic                last;
    logic                read_only;
    logic                iter_first;
    logic                iter_last;
  } seq_write_t;

  // Column and shift of every edge of a layer in flight
  typedef struct packed {
    col_t               column;
    logic               odd;
    logic [SHIFT_W-1:0] shift;
  } seq_edge_slot_t;

  // Layer outcome still to come from the array
  typedef struct packed {
    logic read_only;
    logic iter_last;
  } seq_done_t;

endpackage
