// Node-processor group stand-in of the array control layout part

module sx_np_group
  import sx_pkg::*;
  import sx_np_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Phase 1 arrival, a cycle ahead
    input logic                next_valid,
    input logic                next_enable,
    input logic                next_fresh,
    input logic                next_iter0,
    input logic                next_normal,
    input logic [OFFSET_W-1:0] next_offset,

    // Column fields, a cycle ahead
    input logic    [INDEX_W-1:0] next_index,
    input flight_t               next_slot,
    input logic                  next_test_sign,

    // Phase 1 arrival
    input result_e a_result,
    input logic    own_state,
    // Only the first lane's column and none of the RAM read data is read, so
    // that synthesis removes the macros
    /* verilator lint_off UNUSEDSIGNAL */
    input post_t   column   [GROUP_LANES],
    input check_t  stored   [GROUP_LANES],

    // Phase 1 update
    input  logic    [GROUP_LANES-1:0] sign_old,
    /* verilator lint_on UNUSEDSIGNAL */
    output q_word_t                   q_word  [GROUP_LANES],

    // Phase 2 issue and data
    input  q_source_e                   c_source,
    input  logic      [    INDEX_W-1:0] c_index,
    input  flight_t                     c_slot,
    input  logic                        c_follow,
    /* verilator lint_off UNUSEDSIGNAL */
    input  q_word_t                     q_ram   [GROUP_LANES],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [GROUP_LANES-1:0] q_sign,
    output post_t                       result  [GROUP_LANES],
    output logic      [GROUP_LANES-1:0] flag,

    // Layer state, slots a cycle ahead
    input  flight_t                   next_store_slot,
    output check_t                    store_state     [GROUP_LANES],
    input  flight_t                   next_parity_slot,
    output logic    [GROUP_LANES-1:0] parity
);

  // Lanes 0, 4, 8 and 12 drive their result and check state. Lane i of
  // the test response folds in the state of lanes i + 8 and i + 4, so these
  // four response lanes are whole.
  localparam int LIVE_STEP = 4;
  localparam int LIVE_LANES = GROUP_LANES / LIVE_STEP;
  localparam int LIVE_STAGES = 3 * LIVE_LANES;
  localparam int REST_W = $bits(check_t) - POST_W;

  // Group registers as in sx_np_group. Nothing reads them here, so they are
  // kept by attribute to end the array's paths into the group.
  (* keep *)logic                     arrive_valid_q;
  (* keep *)logic                     arrive_enable_q;
  (* keep *)logic                     arrive_fresh_q;
  (* keep *)logic                     arrive_iter0_q;
  (* keep *)logic                     arrive_normal_q;
  (* keep *)logic      [OFFSET_W-1:0] arrive_offset_q;
  (* keep *)logic      [ INDEX_W-1:0] arrive_index_q;
  (* keep *)flight_t                  arrive_slot_q;
  (* keep *)logic                     arrive_test_sign_q;
  (* keep *)logic                     own_state_q;
  (* keep *)result_e                  result_q;
  (* keep *)logic                     follow_q;
  (* keep *)q_source_e                source_q;
  (* keep *)logic      [ INDEX_W-1:0] write_index_q;
  (* keep *)flight_t                  write_slot_q;
  (* keep *)flight_t                  store_slot_q;
  (* keep *)flight_t                  parity_slot_q;

  // Lane outputs
  post_t                    chain_q            [LIVE_STAGES];
  logic      [         1:0] mark_q             [GROUP_LANES];

  // Register the group's inputs as the group does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive_valid_q     <= 1'b0;
      arrive_enable_q    <= 1'b0;
      arrive_fresh_q     <= 1'b0;
      arrive_iter0_q     <= 1'b0;
      arrive_normal_q    <= 1'b0;
      arrive_offset_q    <= '0;
      arrive_index_q     <= '0;
      arrive_slot_q      <= '0;
      arrive_test_sign_q <= 1'b0;
      store_slot_q       <= '0;
      parity_slot_q      <= '0;
      own_state_q        <= 1'b0;
      result_q           <= RESULT_WRITE;
      follow_q           <= 1'b0;
    end else begin
      arrive_valid_q     <= next_valid;
      arrive_enable_q    <= next_enable;
      arrive_fresh_q     <= next_fresh;
      arrive_iter0_q     <= next_iter0;
      arrive_normal_q    <= next_normal;
      arrive_offset_q    <= next_offset;
      arrive_index_q     <= next_index;
      arrive_slot_q      <= next_slot;
      arrive_test_sign_q <= next_test_sign;
      store_slot_q       <= next_store_slot;
      parity_slot_q      <= next_parity_slot;
      own_state_q        <= own_state;
      result_q           <= a_result;
      follow_q           <= c_follow;
    end
  end

  always_ff @(posedge clk) begin
    source_q      <= c_source;
    write_index_q <= c_index;
    write_slot_q  <= c_slot;
  end

  // Shift the first lane's column along the group. Each lane output bit
  // gets a flop of its own, so that the array's paths from the lanes start
  // at registers and no two of its lane selects are merged.
  always_ff @(posedge clk) begin
    chain_q[0] <= column[0];
    for (int s = 1; s < LIVE_STAGES; s++) begin
      chain_q[s] <= chain_q[s-1];
    end
    mark_q[0] <= chain_q[LIVE_STAGES-1][1:0];
    for (int i = 1; i < GROUP_LANES; i++) begin
      mark_q[i] <= mark_q[i-1];
    end
  end

  // Drive every lane's flag and parity, and the result and check state of
  // the four lanes
  always_comb begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      result[i]      = '0;
      store_state[i] = '0;
      flag[i]        = mark_q[i][1];
      parity[i]      = mark_q[i][0];
      q_word[i]      = '0;
    end
    for (int j = 0; j < LIVE_LANES; j++) begin
      result[LIVE_STEP*j]      = chain_q[3*j];
      store_state[LIVE_STEP*j] = check_t'({chain_q[3*j+1], chain_q[3*j+2][REST_W-1:0]});
    end
  end

  assign q_sign = '0;

endmodule
