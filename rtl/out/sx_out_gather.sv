// Hard-decision gather and un-rotation

module sx_out_gather
  import sx_pkg::*;
  import sx_out_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  array_mode_e                                    mode,
    input  logic         [LOGICAL_GROUPS-1:0][GROUP_W-1:0] logical_to_physical,
    // Bank reads, hard bits one cycle after the request
    input  logic                                           read,
    input  column_meta_t                                   read_meta,
    input  logic         [         LANES-1:0]              hard,
    // Columns in codeword lane order
    output logic                                           column_valid,
    output logic         [        ZC_MAX-1:0]              column_bits,
    output logic         [        FILL_W-1:0]              column_fill,
    output logic         [  WORD_COUNT_W-1:0]              column_words,
    output logic                                           column_last
);

  // Logical group g sits on physical group g, g + 1, g + 12 or g + 13
  localparam int CANDIDATES = 4;
  localparam int LOW_LEVELS = 5;

  function automatic int candidate_offset(int index);
    case (index)
      0: return 0;
      1: return 1;
      2: return HALF_HIGH_FIRST;
      default: return HALF_HIGH_FIRST + 1;
    endcase
  endfunction

  logic         [  LOGICAL_GROUPS-1:0][CANDIDATES-1:0] select_q;
  logic         [         GROUP_W-1:0]                 active_groups;

  logic                                                valid1;
  column_meta_t                                        meta1;
  logic         [          ZC_MAX-1:0]                 gathered;

  logic                                                valid2;
  column_meta_t                                        meta2;
  logic         [          ZC_MAX-1:0]                 logical2;
  logic         [          ZC_MAX-1:0]                 even_q;
  logic         [          ZC_MAX-1:0]                 merged;

  logic                                                valid3;
  logic         [         SHIFT_W-1:0]                 shift3;
  logic         [         SHIFT_W-1:0]                 back3;
  logic         [         SHIFT_W-1:0]                 count3;
  logic         [          FILL_W-1:0]                 fill3;
  logic         [    WORD_COUNT_W-1:0]                 words3;
  logic                                                last3;
  logic         [          ZC_MAX-1:0]                 rotated3;

  logic                                                valid4;
  logic         [SHIFT_W-1:LOW_LEVELS]                 shift4;
  logic         [SHIFT_W-1:LOW_LEVELS]                 back4;
  logic         [          FILL_W-1:0]                 fill4;
  logic         [    WORD_COUNT_W-1:0]                 words4;
  logic                                                last4;
  logic         [          ZC_MAX-1:0]                 low4;
  logic         [          ZC_MAX-1:0]                 high4;
  logic         [          ZC_MAX-1:0]                 below_shift4;
  logic         [          ZC_MAX-1:0]                 below_count4;
  logic         [          ZC_MAX-1:0]                 low_full;
  logic         [          ZC_MAX-1:0]                 high_full;

  // Decode the map into one-hot selects
  assign active_groups = (mode == MODE_HALF) ? GROUP_W'(LOGICAL_GROUPS / 2) :
      GROUP_W'(LOGICAL_GROUPS);

  for (genvar g = 0; g < LOGICAL_GROUPS; g++) begin : g_select
    for (genvar c = 0; c < CANDIDATES; c++) begin : g_candidate
      localparam int PHYSICAL = g + candidate_offset(c);

      if (PHYSICAL < GROUPS) begin : g_used
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            select_q[g][c] <= 1'b0;
          end else begin
            select_q[g][c] <= (GROUP_W'(g) < active_groups) &&
                (logical_to_physical[g] == GROUP_W'(PHYSICAL));
          end
        end
      end else begin : g_none
        assign select_q[g][c] = 1'b0;
      end
    end
  end

  // Gather the physical lanes into logical order
  for (genvar g = 0; g < LOGICAL_GROUPS; g++) begin : g_gather
    for (genvar i = 0; i < GROUP_LANES; i++) begin : g_lane
      logic [CANDIDATES-1:0] pick;

      for (genvar c = 0; c < CANDIDATES; c++) begin : g_candidate
        localparam int PHYSICAL = g + candidate_offset(c);

        if (PHYSICAL < GROUPS) begin : g_used
          assign pick[c] = select_q[g][c] && hard[PHYSICAL*GROUP_LANES+i];
        end else begin : g_none
          assign pick[c] = 1'b0;
        end
      end

      assign gathered[g*GROUP_LANES+i] = |pick;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
      valid2 <= 1'b0;
      valid3 <= 1'b0;
      valid4 <= 1'b0;
      column_valid <= 1'b0;
    end else begin
      valid1 <= read;
      valid2 <= valid1;
      valid3 <= valid2 && meta2.done;
      valid4 <= valid3;
      column_valid <= valid4;
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      meta1 <= read_meta;
    end
    if (valid1) begin
      meta2    <= meta1;
      logical2 <= gathered;
    end
  end

  // Interleave a split column's halves back into one rotated column
  always_comb begin
    merged = logical2;
    if (meta2.odd) begin
      for (int k = 0; k < ZC_HALF_MAX; k++) begin
        merged[2*k]   = meta2.swap ? logical2[k] : even_q[k];
        merged[2*k+1] = meta2.swap ? even_q[k] : logical2[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid2 && !meta2.done) begin
      even_q <= logical2;
    end
    if (valid2 && meta2.done) begin
      shift3   <= meta2.shift;
      back3    <= meta2.back;
      count3   <= meta2.count;
      fill3    <= meta2.fill;
      words3   <= meta2.words;
      last3    <= meta2.last;
      rotated3 <= merged;
    end
  end

  // Undo the rotation, low shift bits first: lane n takes lane n - s, or
  // lane n + Zc - s below s
  always_ff @(posedge clk) begin
    if (valid3) begin
      shift4 <= shift3[SHIFT_W-1:LOW_LEVELS];
      back4 <= back3[SHIFT_W-1:LOW_LEVELS];
      fill4 <= fill3;
      words4 <= words3;
      last4 <= last3;
      low4 <= rotated3 << shift3[LOW_LEVELS-1:0];
      high4 <= rotated3 >> back3[LOW_LEVELS-1:0];
      below_shift4 <= ~({ZC_MAX{1'b1}} << shift3);
      below_count4 <= ~({ZC_MAX{1'b1}} << count3);
    end
  end

  assign low_full  = low4 << {shift4, LOW_LEVELS'(0)};
  assign high_full = high4 >> {back4, LOW_LEVELS'(0)};

  always_ff @(posedge clk) begin
    if (valid4) begin
      column_fill  <= fill4;
      column_words <= words4;
      column_last  <= last4;
      column_bits  <= ((below_shift4 & high_full) | (~below_shift4 & low_full)) & below_count4;
    end
  end

endmodule
