// Base-graph ROM checker

module sx_bg_rom_chk
  import sx_pkg::*;
(
    input logic                clk,
    input logic                edge_en,
    input bg_e                 edge_bg,
    input edge_t               edge_index,
    input logic  [  ILS_W-1:0] edge_ils,
    input col_t                edge_column,
    input logic  [SHIFT_W-1:0] edge_shift,
    input logic                row_en,
    input bg_e                 row_bg,
    input row_t                row_index,
    input edge_t               row_start,
    input logic  [  DEG_W-1:0] row_degree,
    input col_t                row_parity_column
);

  import sx_bg_tables_pkg::*;

  logic edge_known;
  logic edge_good;
  logic row_known;
  logic row_good;

  // Addresses are known and inside the selected graph
  assign edge_known = !$isunknown({edge_bg, edge_index, edge_ils});
  assign edge_good  = edge_known && (int'(edge_index) < EDGE_COUNT[edge_bg]);
  assign row_known  = !$isunknown({row_bg, row_index});
  assign row_good   = row_known && (int'(row_index) < ROW_COUNT[row_bg]);

  // Each check starts one edge late because the reader's enables are reset
  // only at the first edge.
  a_edge_in_range :
  assert property (@(posedge clk) 1'b1 |=> !edge_en || edge_good);

  a_row_in_range :
  assert property (@(posedge clk) 1'b1 |=> !row_en || row_good);

endmodule

bind sx_bg_rom sx_bg_rom_chk u_sx_bg_rom_chk (.*);
