// Node-processor group

module sx_np_group
  import sx_pkg::*;
  import sx_np_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Phase 1 arrival
    input logic                   a_valid,
    input logic                   a_enable,
    input logic                   a_first,
    input logic                   a_iter0,
    input logic    [ INDEX_W-1:0] a_index,
    input flight_t                a_slot,
    input logic    [OFFSET_W-1:0] a_offset,
    input result_e                a_result,
    input logic                   own_state,
    input post_t                  column   [GROUP_LANES],
    input check_t                 stored   [GROUP_LANES],

    // Phase 1 update
    input  logic    [GROUP_LANES-1:0] sign_old,
    output q_word_t                   q_word  [GROUP_LANES],

    // Phase 2 issue and data
    input  q_source_e                   c_source,
    input  logic      [    INDEX_W-1:0] c_index,
    input  flight_t                     c_slot,
    input  logic                        c_follow,
    input  q_word_t                     q_ram   [GROUP_LANES],
    output logic      [GROUP_LANES-1:0] q_sign,
    output post_t                       result  [GROUP_LANES],
    output logic      [GROUP_LANES-1:0] flag,

    // Layer state
    input  flight_t                   store_slot,
    output check_t                    store_state[GROUP_LANES],
    input  flight_t                   parity_slot,
    output logic    [GROUP_LANES-1:0] parity
);

  // Group copy of the stage controls
  logic                     update_q;
  logic                     first_q;
  logic                     iter0_q;
  logic      [ INDEX_W-1:0] index_q;
  flight_t                  slot_q;
  logic      [OFFSET_W-1:0] offset_q;
  result_e                  result_q;
  q_source_e                source_q;
  logic      [ INDEX_W-1:0] write_index_q;
  flight_t                  write_slot_q;
  logic                     follow_q;
  logic                     own_state_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_q    <= 1'b0;
      first_q     <= 1'b0;
      own_state_q <= 1'b0;
      result_q    <= RESULT_WRITE;
      follow_q    <= 1'b0;
    end else begin
      update_q    <= a_valid && a_enable;
      first_q     <= a_valid && a_first;
      own_state_q <= own_state;
      result_q    <= a_result;
      follow_q    <= c_follow;
    end
  end

  always_ff @(posedge clk) begin
    iter0_q       <= a_iter0;
    index_q       <= a_index;
    slot_q        <= a_slot;
    offset_q      <= a_offset;
    source_q      <= c_source;
    write_index_q <= c_index;
    write_slot_q  <= c_slot;
  end

  for (genvar i = 0; i < GROUP_LANES; i++) begin : g_lane
    sx_np_lane u_lane (
        .clk          (clk),
        .column       (column[i]),
        .a_index      (a_index),
        .a_iter0      (a_iter0),
        .a_fresh      (a_valid && a_first),
        .a_offset     (a_offset),
        .stored       (stored[i]),
        .own_state    (own_state_q),
        .sign_old     (sign_old[i]),
        .b_update     (update_q),
        .b_first      (first_q),
        .b_index      (index_q),
        .b_slot       (slot_q),
        .b_iter0      (iter0_q),
        .b_offset     (offset_q),
        .q_word       (q_word[i]),
        .c_source     (source_q),
        .q_ram        (q_ram[i]),
        .c_index      (write_index_q),
        .c_slot       (write_slot_q),
        .c_follow     (follow_q),
        .result_select(result_q),
        .q_sign       (q_sign[i]),
        .result       (result[i]),
        .flag         (flag[i]),
        .store_slot   (store_slot),
        .store_state  (store_state[i]),
        .parity_slot  (parity_slot),
        .parity       (parity[i])
    );
  end

endmodule
