// Read issue checker

module sx_seq_issue_chk
  import sx_pkg::*;
  import sx_seq_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           run,
    input logic                           fire,
    input logic                           head_first,
    input logic                           head_read_only,
    input logic         [BANK_ADDR_W-1:0] head_addr,
    input logic         [ BANK_DEPTH-1:0] pending,
    input flight_mask_t                   busy,
    input logic         [   FLIGHT_W-1:0] slot,
    input logic                           clear_valid,
    input logic         [BANK_ADDR_W-1:0] clear_addr,
    input logic                           free_valid,
    input logic         [   FLIGHT_W-1:0] free_slot
);

  // A read issues only with no write owed to its address and a free slot for a new layer
  a_fire_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !run)
      fire |-> !pending[head_addr] && (!head_first || !busy[slot]));

  // Every write pays a write owed to its address, and every freed slot was busy
  a_clear_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !run)
      clear_valid |-> pending[clear_addr] && !(fire && !head_read_only && head_addr == clear_addr));

  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !run)
      free_valid |-> busy[free_slot] && free_slot < FLIGHT_W'(FLIGHT_SLOTS));

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n || !run) slot < FLIGHT_W'(FLIGHT_SLOTS));

endmodule

bind sx_seq_issue sx_seq_issue_chk u_sx_seq_issue_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .run           (run),
    .fire          (fire),
    .head_first    (head.first),
    .head_read_only(head.tag.read_only),
    .head_addr     (head.addr),
    .pending       (pending),
    .busy          (busy),
    .slot          (slot),
    .clear_valid   (clear_valid),
    .clear_addr    (clear_addr),
    .free_valid    (free_valid),
    .free_slot     (free_slot)
);
