// Node-processor group stand-in of the Q RAM layout part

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
    input post_t   column   [GROUP_LANES],
    // The check-store read data is left unread, so that synthesis removes
    // the check store
    /* verilator lint_off UNUSEDSIGNAL */
    input check_t  stored   [GROUP_LANES],
    /* verilator lint_on UNUSEDSIGNAL */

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

    // Layer state, slots a cycle ahead
    input  flight_t                   next_store_slot,
    output check_t                    store_state     [GROUP_LANES],
    input  flight_t                   next_parity_slot,
    output logic    [GROUP_LANES-1:0] parity
);

  // Group registers as in sx_np_group. Nothing reads them here, so they are
  // kept by attribute to end the array's paths into the group.
  (* keep *)logic                        arrive_valid_q;
  (* keep *)logic                        arrive_enable_q;
  (* keep *)logic                        arrive_fresh_q;
  (* keep *)logic                        arrive_iter0_q;
  (* keep *)logic                        arrive_normal_q;
  (* keep *)logic      [   OFFSET_W-1:0] arrive_offset_q;
  (* keep *)logic      [    INDEX_W-1:0] arrive_index_q;
  (* keep *)flight_t                     arrive_slot_q;
  (* keep *)logic                        arrive_test_sign_q;
  (* keep *)logic                        own_state_q;
  (* keep *)result_e                     result_q;
  (* keep *)logic                        follow_q;
  (* keep *)q_source_e                   source_q;
  (* keep *)logic      [    INDEX_W-1:0] write_index_q;
  (* keep *)flight_t                     write_slot_q;
  (* keep *)flight_t                     store_slot_q;
  (* keep *)flight_t                     parity_slot_q;

  // Lane registers
  post_t                       value_q            [GROUP_LANES];
  logic      [GROUP_LANES-1:0] hard_q;
  post_t                       lane_result_q      [GROUP_LANES];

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

  // Register each lane's column as the Q and hard decision that the lane
  // writes to the Q RAM
  always_ff @(posedge clk) begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      value_q[i] <= column[i];
      hard_q[i]  <= value_q[i][POST_W-1];
    end
  end

  always_comb begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      q_word[i]      = {hard_q[i], value_q[i]};
      store_state[i] = '0;
    end
  end

  // Take the Q sign for the sign store from the Q RAM, as a lane does for a
  // Q that the RAM holds
  always_comb begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      q_sign[i] = q_ram[i][POST_W-1];
    end
  end

  // Register every Q RAM and sign-store read bit on the lane's result, so
  // that each one reaches a port of the part
  always_ff @(posedge clk) begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      lane_result_q[i] <= q_ram[i][POST_W-1:0] ^ {sign_old[i], q_ram[i][POST_W], (POST_W - 2)'(0)};
    end
  end

  always_comb begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      result[i] = lane_result_q[i];
    end
  end

  assign flag   = '0;
  assign parity = '0;

endmodule
