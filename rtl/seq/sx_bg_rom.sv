// Base-graph ROM

module sx_bg_rom
  import sx_pkg::*;
(
    input  logic                clk,
    // Edge port
    input  logic                edge_en,
    input  bg_e                 edge_bg,
    input  edge_t               edge_index,
    input  logic  [  ILS_W-1:0] edge_ils,
    output col_t                edge_column,
    output logic  [SHIFT_W-1:0] edge_shift,
    // Row port
    input  logic                row_en,
    input  bg_e                 row_bg,
    input  row_t                row_index,
    output edge_t               row_start,
    output logic  [  DEG_W-1:0] row_degree,
    output col_t                row_parity_column
);

  import sx_bg_tables_pkg::*;

  logic                edge_valid;
  logic                row_valid;
  col_t                edge_column_d;
  logic  [SHIFT_W-1:0] edge_shift_d;
  edge_t               row_start_d;
  logic  [  DEG_W-1:0] row_degree_d;
  col_t                row_parity_column_d;

  // Look up the edge
  assign edge_valid = (int'(edge_index) < EDGES_MAX);

  always_comb begin
    edge_column_d = '0;
    edge_shift_d  = '0;
    if (edge_valid) begin
      edge_column_d = EDGE_COLUMN[edge_bg][edge_index];
      edge_shift_d  = EDGE_SHIFT[edge_bg][edge_ils][edge_index];
    end
  end

  // Look up the row
  assign row_valid = (int'(row_index) < ROWS_MAX);

  always_comb begin
    row_start_d         = '0;
    row_degree_d        = '0;
    row_parity_column_d = PARITY_NONE;
    if (row_valid) begin
      row_start_d         = ROW_START[row_bg][row_index];
      row_degree_d        = ROW_DEGREE[row_bg][row_index];
      row_parity_column_d = PARITY_COLUMN[row_bg][row_index];
    end
  end

  // Register the outputs
  always_ff @(posedge clk) begin
    if (edge_en) begin
      edge_column <= edge_column_d;
      edge_shift  <= edge_shift_d;
    end
  end

  always_ff @(posedge clk) begin
    if (row_en) begin
      row_start         <= row_start_d;
      row_degree        <= row_degree_d;
      row_parity_column <= row_parity_column_d;
    end
  end

endmodule
