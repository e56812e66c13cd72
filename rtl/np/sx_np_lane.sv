// Node-processor lane

module sx_np_lane
  import sx_pkg::*;
  import sx_np_pkg::*;
(
    input logic clk,

    // Phase 1 arrival
    input post_t                 column,
    input logic   [ INDEX_W-1:0] a_index,
    input logic                  a_iter0,
    input logic                  a_fresh,
    input logic   [OFFSET_W-1:0] a_offset,
    input check_t                stored,
    input logic                  own_state,

    // Phase 1 update
    input  logic                   b_update,
    input  logic                   b_first,
    input  logic                   b_iter0,
    input  logic    [ INDEX_W-1:0] b_index,
    input  flight_t                b_slot,
    input  logic    [OFFSET_W-1:0] b_offset,
    input  logic                   sign_old,
    output q_word_t                q_word,

    // Phase 2
    input  q_source_e               c_source,
    input  q_word_t                 q_ram,
    input  logic      [INDEX_W-1:0] c_index,
    input  flight_t                 c_slot,
    input  logic                    c_follow,
    input  result_e                 result_select,
    output logic                    q_sign,
    output post_t                   result,
    output logic                    flag,

    // Layer state
    input  flight_t store_slot,
    output check_t  store_state,
    input  flight_t parity_slot,
    output logic    parity
);

  localparam int FLIGHTS = LAYERS_IN_FLIGHT;

  typedef logic signed [POST_W:0] wide_t;

  // Clamp to the posterior range
  function automatic post_t saturate(wide_t value);
    if (value > wide_t'(POST_MAX)) begin
      return POST_MAX;
    end
    if (value < wide_t'(POST_MIN)) begin
      return POST_MIN;
    end
    return value[POST_W-1:0];
  endfunction

  // Message magnitude of a Q: min(|Q|, 63) less the offset, floored at zero.
  // The negated sum comes from its own adder to keep the negation off the path.
  function automatic mag_t message(wide_t value, wide_t negated, logic [OFFSET_W-1:0] offset);
    wide_t absolute;
    mag_t  clipped;
    absolute = value[POST_W] ? negated : value;
    clipped  = (absolute > wide_t'(MAG_MAX)) ? MAG_MAX : absolute[MAG_W-1:0];
    return (clipped > mag_t'(offset)) ? clipped - mag_t'(offset) : '0;
  endfunction

  // Slot state
  mag_t                  min1_q            [FLIGHTS];
  mag_t                  min2_q            [FLIGHTS];
  logic    [INDEX_W-1:0] index_q           [FLIGHTS];
  logic    [FLIGHTS-1:0] sign_q;
  logic    [FLIGHTS-1:0] hard_q;

  // Old check state of the layer in phase 1
  check_t                old_q;
  check_t                fresh;
  check_t                old_view;

  // Arrival stage
  mag_t                  a_magnitude;
  wide_t                 a_minus;
  wide_t                 a_plus;
  wide_t                 a_minus_negated;
  wide_t                 a_plus_negated;
  post_t                 column_q;
  logic                  hard_read_q;
  post_t                 minus_q;
  post_t                 plus_q;
  mag_t                  minus_magnitude_q;
  mag_t                  plus_magnitude_q;
  logic                  old_sign_q;

  // Update stage
  logic                  negative;
  mag_t                  first_magnitude;
  logic                  first_negative;
  wide_t                 first_sum;
  wide_t                 first_negated;
  post_t                 q_value;
  mag_t                  magnitude;
  logic                  take_min1;
  mag_t                  next_min1;
  mag_t                  next_min2;
  logic    [INDEX_W-1:0] next_index;
  logic                  next_sign;
  logic                  next_hard;
  q_word_t               last_q;

  // Write stage
  q_word_t               q_entry;
  mag_t                  view_min1;
  mag_t                  view_min2;
  logic    [INDEX_W-1:0] view_index;
  logic                  view_sign;
  mag_t                  new_magnitude;
  wide_t                 new_sum;
  post_t                 new_value;

  // Pick the old check state. A group test reads slot 0 in place of the store.
  assign fresh = own_state ?
      '{min1: min1_q[0], min2: min2_q[0], index: index_q[0], sign: sign_q[0]}
      : stored;
  assign old_view = a_fresh ? fresh : old_q;

  // Form Q for both signs of the old message, whose sign arrives a cycle later
  assign a_magnitude = a_iter0 ? '0 : ((a_index == old_view.index) ? old_view.min2 : old_view.min1);
  assign a_minus = wide_t'(signed'(column)) - wide_t'(a_magnitude);
  assign a_plus = wide_t'(signed'(column)) + wide_t'(a_magnitude);
  assign a_minus_negated = wide_t'(a_magnitude) - wide_t'(signed'(column));
  assign a_plus_negated = -wide_t'(signed'(column)) - wide_t'(a_magnitude);

  always_ff @(posedge clk) begin
    column_q          <= column;
    hard_read_q       <= column[POST_W-1];
    minus_q           <= saturate(a_minus);
    plus_q            <= saturate(a_plus);
    minus_magnitude_q <= message(a_minus, a_minus_negated, a_offset);
    plus_magnitude_q  <= message(a_plus, a_plus_negated, a_offset);
    old_sign_q        <= old_view.sign;
  end

  // Form the first column of a layer in one step, from the fresh state
  assign first_magnitude = b_iter0 ? '0 : ((b_index == fresh.index) ? fresh.min2 : fresh.min1);
  assign first_negative = !b_iter0 && (fresh.sign ^ sign_old);
  assign first_sum = first_negative ? wide_t'(signed'(column_q)) + wide_t'(first_magnitude) :
      wide_t'(signed'(column_q)) - wide_t'(first_magnitude);
  assign first_negated = first_negative ? -wide_t'(signed'(column_q)) - wide_t'(first_magnitude) :
      wide_t'(first_magnitude) - wide_t'(signed'(column_q));

  // Select Q by the old message sign
  assign negative = old_sign_q ^ sign_old;

  always_comb begin
    if (b_first) begin
      q_value   = saturate(first_sum);
      magnitude = message(first_sum, first_negated, b_offset);
    end else begin
      q_value   = negative ? plus_q : minus_q;
      magnitude = negative ? plus_magnitude_q : minus_magnitude_q;
    end
  end

  assign q_word = {hard_read_q, q_value};

  // Fold the column into the slot's two minima and parities
  assign take_min1 = magnitude < min1_q[b_slot];
  assign next_min1 = take_min1 ? magnitude : min1_q[b_slot];
  assign next_min2 = take_min1 ? min1_q[b_slot] :
      ((magnitude < min2_q[b_slot]) ? magnitude : min2_q[b_slot]);
  assign next_index = take_min1 ? b_index : index_q[b_slot];
  assign next_sign = sign_q[b_slot] ^ q_value[POST_W-1];
  assign next_hard = hard_q[b_slot] ^ hard_read_q;

  always_ff @(posedge clk) begin
    if (b_update) begin
      if (b_first) begin
        min1_q[b_slot]  <= magnitude;
        min2_q[b_slot]  <= MAG_MAX;
        index_q[b_slot] <= b_index;
        sign_q[b_slot]  <= q_value[POST_W-1];
        hard_q[b_slot]  <= hard_read_q;
      end else begin
        min1_q[b_slot]  <= next_min1;
        min2_q[b_slot]  <= next_min2;
        index_q[b_slot] <= next_index;
        sign_q[b_slot]  <= next_sign;
        hard_q[b_slot]  <= next_hard;
      end
    end
  end

  // Keep the old state for the rest of the layer
  always_ff @(posedge clk) begin
    if (b_first) begin
      old_q <= fresh;
    end
  end

  // Keep the last Q written, which the RAM cannot return in the next cycle
  always_ff @(posedge clk) begin
    last_q <= q_word;
  end

  // Find Q for phase 2
  always_comb begin
    case (c_source)
      Q_LAST:  q_entry = last_q;
      Q_NOW:   q_entry = q_word;
      Q_TEST:  q_entry = {hard_read_q, column_q};
      default: q_entry = q_ram;
    endcase
  end

  // View the slot's final state, still being updated when its last column
  // arrived in the cycle before
  always_comb begin
    if (c_follow) begin
      view_min1  = next_min1;
      view_min2  = next_min2;
      view_index = next_index;
      view_sign  = next_sign;
    end else begin
      view_min1  = min1_q[c_slot];
      view_min2  = min2_q[c_slot];
      view_index = index_q[c_slot];
      view_sign  = sign_q[c_slot];
    end
  end

  // Add the new message
  assign new_magnitude = (c_index == view_index) ? view_min2 : view_min1;
  assign new_sum = (view_sign ^ q_entry[POST_W-1]) ?
      wide_t'(signed'(q_entry[POST_W-1:0])) - wide_t'(new_magnitude) :
      wide_t'(signed'(q_entry[POST_W-1:0])) + wide_t'(new_magnitude);
  assign new_value = saturate(new_sum);
  assign q_sign = q_entry[POST_W-1];

  always_ff @(posedge clk) begin
    case (result_select)
      RESULT_COLUMN: begin
        result <= q_value;
        flag   <= hard_read_q;
      end
      RESULT_PASS: begin
        result <= column_q;
        flag   <= hard_read_q;
      end
      default: begin
        result <= new_value;
        flag   <= new_value[POST_W-1] ^ q_entry[POST_W];
      end
    endcase
  end

  // Read the layer state
  assign store_state = '{
          min1: min1_q[store_slot],
          min2: min2_q[store_slot],
          index: index_q[store_slot],
          sign: sign_q[store_slot]
      };
  assign parity = hard_q[parity_slot];

endmodule
