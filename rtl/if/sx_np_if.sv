// Node-processor array operations from the layer sequencer

interface sx_np_if
  import sx_pkg::*;
();
  // Phase 1, valid in the cycle the shifted column reaches the array
  // (read issue + BANK_LAT + SHIFT_STAGES)
  logic                   p1_valid;
  logic [            1:0] p1_slot;
  logic                   p1_first;
  logic                   p1_last;
  // The array takes the index a cycle ahead, and testbench monitors read it
  // here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      DEG_W-1:0] p1_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        ROW_W:0] p1_row;
  logic [       EDGE_W:0] p1_edge;
  logic [QRAM_ADDR_W-1:0] p1_qaddr;
  logic                   p1_iter0;

  // Phase 1 a cycle ahead, for the check-store and sign-store reads
  logic                   p1_next_valid;
  logic                   p1_next_first;
  // The check store and the sign store take the row and edge two cycles
  // ahead, and the array's checker reads them here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        ROW_W:0] p1_next_row;
  logic [       EDGE_W:0] p1_next_edge;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   p1_next_iter0;
  logic [      DEG_W-1:0] p1_next_index;
  logic [            1:0] p1_next_slot;

  // Phase 1 two cycles ahead, for the check-store and sign-store address
  // registers
  logic                   p1_early_valid;
  logic                   p1_early_first;
  logic [        ROW_W:0] p1_early_row;
  logic [       EDGE_W:0] p1_early_edge;
  logic                   p1_early_iter0;

  // Phase 2, in write order
  logic                   p2_valid;
  logic [            1:0] p2_slot;
  logic                   p2_first;
  logic                   p2_last;
  logic [      DEG_W-1:0] p2_index;
  logic [QRAM_ADDR_W-1:0] p2_qaddr;
  logic [BANK_ADDR_W-1:0] p2_addr;
  // Read-only pass after the last iteration: report the layer, change nothing
  logic                   p2_read_only;

  // Phase 2 a cycle ahead, for the Q RAM read registers
  logic                   p2_next_valid;
  logic [QRAM_ADDR_W-1:0] p2_next_qaddr;

  // Layer parameters
  zc_t                    zc;
  logic [   OFFSET_W-1:0] offset;

  // Per layer outcome, valid once after the layer's last phase 2 write
  logic                   done_valid;
  logic [            1:0] done_slot;
  logic                   parity_fail;
  logic                   hard_changed;

  modport sequencer(
      output p1_valid,
      output p1_slot,
      output p1_first,
      output p1_last,
      output p1_index,
      output p1_row,
      output p1_edge,
      output p1_qaddr,
      output p1_iter0,
      output p1_next_valid,
      output p1_next_first,
      output p1_next_row,
      output p1_next_edge,
      output p1_next_iter0,
      output p1_next_index,
      output p1_next_slot,
      output p1_early_valid,
      output p1_early_first,
      output p1_early_row,
      output p1_early_edge,
      output p1_early_iter0,
      output p2_valid,
      output p2_slot,
      output p2_first,
      output p2_last,
      output p2_index,
      output p2_qaddr,
      output p2_addr,
      output p2_read_only,
      output p2_next_valid,
      output p2_next_qaddr,
      output zc,
      output offset,
      input done_valid,
      input done_slot,
      input parity_fail,
      input hard_changed
  );

  modport array(
      input p1_valid,
      input p1_slot,
      input p1_first,
      input p1_last,
      input p1_index,
      input p1_row,
      input p1_edge,
      input p1_qaddr,
      input p1_iter0,
      input p1_next_valid,
      input p1_next_first,
      input p1_next_row,
      input p1_next_edge,
      input p1_next_iter0,
      input p1_next_index,
      input p1_next_slot,
      input p1_early_valid,
      input p1_early_first,
      input p1_early_row,
      input p1_early_edge,
      input p1_early_iter0,
      input p2_valid,
      input p2_slot,
      input p2_first,
      input p2_last,
      input p2_index,
      input p2_qaddr,
      input p2_addr,
      input p2_read_only,
      input p2_next_valid,
      input p2_next_qaddr,
      input zc,
      input offset,
      output done_valid,
      output done_slot,
      output parity_fail,
      output hard_changed
  );
endinterface
