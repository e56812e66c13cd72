// Column read stream

module sx_seq_edges
  import sx_pkg::*;
  import sx_seq_pkg::*;
  import sx_layer_order_pkg::EDGE_ADDR_W;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Code block, stable while run is high
    input  logic                         run,
    input  bg_e                          bg,
    input  logic       [      ILS_W-1:0] ils,
    input  zc_t                          zc,
    input  logic       [   ZC_EXP_W-1:0] zc_exp,
    input  logic                         split,
    // Layers in issue order
    input  logic                         layer_valid,
    output logic                         layer_ready,
    input  seq_layer_t                   layer,
    // Layer ROM read order port
    output logic                         read_order_en,
    output logic       [EDGE_ADDR_W-1:0] read_order_addr,
    input  logic       [      DEG_W-1:0] read_order_index,
    // Base-graph ROM edge port
    output logic                         edge_en,
    output bg_e                          edge_bg,
    output edge_t                        edge_index,
    output logic       [      ILS_W-1:0] edge_ils,
    input  col_t                         edge_column,
    input  logic       [    SHIFT_W-1:0] edge_shift,
    // Reads in issue order
    output logic                         read_valid,
    input  logic                         read_ready,
    output seq_read_t                    read
);

  import sx_lift_pkg::SET_BASE;

  localparam int READ_QUEUE_DEPTH = 16;
  localparam int CREDIT_W = $clog2(READ_QUEUE_DEPTH + 1);
  localparam int ROW_OFFSET = BG1_ROWS;
  localparam int EDGE_OFFSET = sx_bg_tables_pkg::EDGES_MAX;
  localparam int RADIX_STAGES = 4;
  localparam int REM_W = SHIFT_W;
  localparam int MULT_W = SHIFT_W + 4;

  // Fields known when the read is generated
  typedef struct packed {
    logic           first;
    logic           last;
    logic           odd_pass;
    logic [ROW_W:0] row;
    seq_layer_tag_t tag;
  } meta_t;

  logic      [   CREDIT_W-1:0]              credits;
  logic                                     issue;
  logic      [      DEG_W-1:0]              position;
  logic                                     pass;
  logic                                     layer_end;
  meta_t                                    meta_next;

  // Stage registers
  logic                                     address_valid;
  meta_t                                    address_meta;
  edge_t                                    address_start;
  logic      [       EDGE_W:0]              address_start_pass;
  logic      [EDGE_ADDR_W-1:0]              address;

  logic                                     order_valid;
  meta_t                                    order_meta;
  edge_t                                    order_start;
  logic      [       EDGE_W:0]              order_start_pass;

  logic                                     lookup_valid;
  meta_t                                    lookup_meta;
  logic      [      DEG_W-1:0]              lookup_index;
  logic      [       EDGE_W:0]              lookup_edge;
  edge_t                                    lookup_graph_edge;

  logic                                     table_valid;
  meta_t                                    table_meta;
  logic      [      DEG_W-1:0]              table_index;
  logic      [       EDGE_W:0]              table_edge;

  logic                                     reduce_valid;
  meta_t                                    reduce_meta;
  logic      [      DEG_W-1:0]              reduce_index;
  logic      [       EDGE_W:0]              reduce_edge;
  col_t                                     reduce_column;
  logic      [      REM_W-1:0]              reduce_quotient;
  logic      [    SHIFT_W-1:0]              reduce_low;

  logic      [ RADIX_STAGES:0]              radix_valid;
  meta_t     [ RADIX_STAGES:0]              radix_meta;
  logic      [ RADIX_STAGES:0][  DEG_W-1:0] radix_index;
  logic      [ RADIX_STAGES:0][   EDGE_W:0] radix_edge;
  col_t      [ RADIX_STAGES:0]              radix_column;
  logic      [ RADIX_STAGES:0][  REM_W-1:0] radix_rem;
  logic      [ RADIX_STAGES:0][SHIFT_W-1:0] radix_low;

  logic                                     shift_valid;
  meta_t                                    shift_meta;
  logic      [      DEG_W-1:0]              shift_index;
  logic      [       EDGE_W:0]              shift_edge;
  col_t                                     shift_column;
  logic      [    SHIFT_W-1:0]              shift_value;

  logic                                     record_valid;
  meta_t                                    record_meta;
  logic      [      DEG_W-1:0]              record_index;
  logic      [       EDGE_W:0]              record_edge;
  col_t                                     record_column;
  logic      [BANK_ADDR_W-1:0]              record_addr;
  logic                                     record_odd;
  logic      [    SHIFT_W-1:0]              record_shift;
  logic      [    SHIFT_W-1:0]              record_previous;

  logic                                     unused_read_room;
  logic      [   CREDIT_W-1:0]              unused_read_count;
  logic      [     MULT_W-1:0]              factor;
  logic      [     MULT_W-1:0]              factor_triple;
  logic      [    SHIFT_W-1:0]              low_mask;
  logic      [    SHIFT_W-1:0]              rotation           [COLS_MAX];
  logic                                     shift_odd;
  logic      [      SHIFT_W:0]              plain;
  logic      [    SHIFT_W-1:0]              wrapped;
  logic                                     push;
  seq_read_t                                push_read;
  logic                                     credit_return;

  // Register the odd factor of Zc, its triple and the low mask; they hold for the code block
  always_ff @(posedge clk) begin
    factor        <= MULT_W'(SET_BASE[ils]);
    factor_triple <= MULT_W'(SET_BASE[ils]) * MULT_W'(3);
    low_mask      <= (SHIFT_W'(1) << zc_exp) - 1'b1;
  end

  // Generate reads while the issue queue has room for them
  assign issue = run && layer_valid && (credits != '0);
  assign layer_end = (position == layer.degree - 1'b1);
  assign layer_ready = issue && layer_end && (pass || !split);

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      credits  <= CREDIT_W'(READ_QUEUE_DEPTH);
      position <= '0;
      pass     <= 1'b0;
    end else begin
      credits <= credits - CREDIT_W'(issue) + CREDIT_W'(credit_return);
      if (issue) begin
        if (layer_end) begin
          position <= '0;
          pass     <= split && !pass;
        end else begin
          position <= position + 1'b1;
        end
      end
    end
  end

  always_comb begin
    meta_next                = '0;
    meta_next.first          = (position == '0);
    meta_next.last           = layer_end;
    meta_next.odd_pass       = pass;
    meta_next.row            = {1'b0, layer.row} + ((ROW_W + 1)'(pass) * (ROW_W + 1)'(ROW_OFFSET));
    meta_next.tag.order_base = layer.order_base;
    meta_next.tag.degree     = layer.degree;
    meta_next.tag.iter0      = layer.iter0;
    meta_next.tag.read_only  = layer.read_only;
    meta_next.tag.iter_first = layer.iter_first && !pass;
    meta_next.tag.iter_last  = layer.iter_last && (pass || !split);
  end

  // Form the read order address
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      address_valid <= 1'b0;
    end else begin
      address_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      address_meta       <= meta_next;
      address_start      <= layer.row_start;
      address_start_pass <= {1'b0, layer.row_start} + (pass ? (EDGE_W + 1)'(EDGE_OFFSET) : '0);
      address            <= layer.order_base + EDGE_ADDR_W'(position);
    end
  end

  // Read the read order
  assign read_order_en   = address_valid;
  assign read_order_addr = address;

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      order_valid <= 1'b0;
    end else begin
      order_valid <= address_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (address_valid) begin
      order_meta       <= address_meta;
      order_start      <= address_start;
      order_start_pass <= address_start_pass;
    end
  end

  // Form the edge index
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      lookup_valid <= 1'b0;
    end else begin
      lookup_valid <= order_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (order_valid) begin
      lookup_meta       <= order_meta;
      lookup_index      <= read_order_index;
      lookup_edge       <= order_start_pass + (EDGE_W + 1)'(read_order_index);
      lookup_graph_edge <= order_start + edge_t'(read_order_index);
    end
  end

  // Read the edge
  assign edge_en    = lookup_valid;
  assign edge_bg    = bg;
  assign edge_index = lookup_graph_edge;
  assign edge_ils   = ils;

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      table_valid <= 1'b0;
    end else begin
      table_valid <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      table_meta  <= lookup_meta;
      table_index <= lookup_index;
      table_edge  <= lookup_edge;
    end
  end

  // Split V into the part above and below the power of two of Zc
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      reduce_valid <= 1'b0;
    end else begin
      reduce_valid <= table_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (table_valid) begin
      reduce_meta     <= table_meta;
      reduce_index    <= table_index;
      reduce_edge     <= table_edge;
      reduce_column   <= edge_column;
      reduce_quotient <= edge_shift >> zc_exp;
      reduce_low      <= edge_shift & low_mask;
    end
  end

  // Reduce the quotient modulo the odd factor, two quotient bits per stage
  assign radix_valid[0]  = reduce_valid;
  assign radix_meta[0]   = reduce_meta;
  assign radix_index[0]  = reduce_index;
  assign radix_edge[0]   = reduce_edge;
  assign radix_column[0] = reduce_column;
  assign radix_rem[0]    = reduce_quotient;
  assign radix_low[0]    = reduce_low;

  for (genvar stage = 0; stage < RADIX_STAGES; stage++) begin : g_radix
    localparam int WEIGHT = 2 * (RADIX_STAGES - 1 - stage);

    logic [MULT_W-1:0] one;
    logic [MULT_W-1:0] two;
    logic [MULT_W-1:0] three;
    logic [MULT_W-1:0] rem_wide;
    logic [ REM_W-1:0] rem_next;

    assign one      = factor << WEIGHT;
    assign two      = factor << (WEIGHT + 1);
    assign three    = factor_triple << WEIGHT;
    assign rem_wide = MULT_W'(radix_rem[stage]);

    // Subtract the largest multiple that fits
    always_comb begin
      if (rem_wide >= three) begin
        rem_next = REM_W'(rem_wide - three);
      end else if (rem_wide >= two) begin
        rem_next = REM_W'(rem_wide - two);
      end else if (rem_wide >= one) begin
        rem_next = REM_W'(rem_wide - one);
      end else begin
        rem_next = radix_rem[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !run) begin
        radix_valid[stage+1] <= 1'b0;
      end else begin
        radix_valid[stage+1] <= radix_valid[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (radix_valid[stage]) begin
        radix_meta[stage+1]   <= radix_meta[stage];
        radix_index[stage+1]  <= radix_index[stage];
        radix_edge[stage+1]   <= radix_edge[stage];
        radix_column[stage+1] <= radix_column[stage];
        radix_rem[stage+1]    <= rem_next;
        radix_low[stage+1]    <= radix_low[stage];
      end
    end
  end

  // Put the power of two back
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      shift_valid <= 1'b0;
    end else begin
      shift_valid <= radix_valid[RADIX_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (radix_valid[RADIX_STAGES]) begin
      shift_meta   <= radix_meta[RADIX_STAGES];
      shift_index  <= radix_index[RADIX_STAGES];
      shift_edge   <= radix_edge[RADIX_STAGES];
      shift_column <= radix_column[RADIX_STAGES];
      shift_value  <= (radix_rem[RADIX_STAGES] << zc_exp) | radix_low[RADIX_STAGES];
    end
  end

  // Swap the bank half when the shift is odd, so each pass reads and writes one address
  assign shift_odd = split && (shift_value[0] ^ shift_meta.odd_pass);

  // Record the shift of the last use of every column; the second pass uses the same record.
  // A read-only read leaves the column as it was written, so it keeps the record.
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      record_valid <= 1'b0;
      for (int c = 0; c < COLS_MAX; c++) begin
        rotation[c] <= '0;
      end
    end else begin
      record_valid <= shift_valid;
      if (shift_valid && !shift_meta.tag.read_only && (shift_meta.odd_pass || !split)) begin
        rotation[shift_column] <= shift_value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift_valid) begin
      record_meta     <= shift_meta;
      record_index    <= shift_index;
      record_edge     <= shift_edge;
      record_column   <= shift_column;
      record_addr     <= bank_address(shift_column, shift_odd);
      record_odd      <= shift_odd;
      record_shift    <= shift_value;
      record_previous <= rotation[shift_column];
    end
  end

  // Rotate by the difference to the last use, modulo Zc
  assign plain   = {1'b0, record_shift} - {1'b0, record_previous};
  assign wrapped = record_shift + SHIFT_W'(zc) - record_previous;

  always_comb begin
    push_read            = '0;
    push_read.addr       = record_addr;
    push_read.column     = record_column;
    push_read.odd        = record_odd;
    push_read.shift      = record_shift;
    push_read.rotate     = plain[SHIFT_W] ? wrapped : SHIFT_W'(plain);
    push_read.index      = record_index;
    push_read.row        = record_meta.row;
    push_read.edge_index = record_edge;
    push_read.odd_pass   = record_meta.odd_pass;
    push_read.first      = record_meta.first;
    push_read.last       = record_meta.last;
    push_read.tag        = record_meta.tag;
  end

  assign push = record_valid;

  // Queue the reads; the credits above keep it from overflowing
  sx_fifo #(
      .WIDTH($bits(seq_read_t)),
      .DEPTH(READ_QUEUE_DEPTH)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n && run),
      .in_valid (push),
      .in_ready (unused_read_room),
      .in_data  (push_read),
      .out_valid(read_valid),
      .out_ready(read_ready),
      .out_data (read),
      .count    (unused_read_count)
  );

  assign credit_return = read_valid && read_ready;

endmodule
