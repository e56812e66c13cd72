// Repair map

module sx_test_repair
  import sx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sx_repair_if.manager repair,

    // Failed groups, marked at once and mapped out on update
    input  logic                      mark_valid,
    input  logic        [GROUP_W-1:0] mark_group,
    output group_mask_t               failed,

    input  logic        update,
    output logic        done,
    output array_mode_e mode,
    output logic        half_high
);

  localparam int COUNT_W = GROUP_W;

  typedef enum logic [2:0] {
    MAP_IDLE,
    MAP_COUNT,
    MAP_DECIDE,
    MAP_WALK,
    MAP_FILL,
    MAP_APPLY
  } map_state_e;

  map_state_e                                    state;
  logic        [       GROUP_W-1:0]              cursor;
  logic        [       COUNT_W-1:0]              failed_total;
  logic        [       COUNT_W-1:0]              failed_low;
  logic        [       COUNT_W-1:0]              failed_high;
  array_mode_e                                   next_mode;
  logic                                          next_high;
  logic        [       GROUP_W-1:0]              walk_last;
  logic        [       GROUP_W-1:0]              logical;
  logic        [       GROUP_W-1:0]              logical_count;
  logic        [LOGICAL_GROUPS-1:0][GROUP_W-1:0] next_map;

  logic        [LOGICAL_GROUPS-1:0][GROUP_W-1:0] map_q;
  group_mask_t                                   enable_q;
  logic                                          half_high_q;
  array_mode_e                                   mode_q;

  // Mark failed groups
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed <= '0;
    end else if (mark_valid) begin
      failed[mark_group] <= 1'b1;
    end
  end

  // Build the next map one group a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= MAP_IDLE;
      cursor        <= '0;
      failed_total  <= '0;
      failed_low    <= '0;
      failed_high   <= '0;
      next_mode     <= MODE_FULL;
      next_high     <= 1'b0;
      walk_last     <= '0;
      logical       <= '0;
      logical_count <= '0;
    end else begin
      case (state)
        MAP_IDLE: begin
          cursor       <= '0;
          failed_total <= '0;
          failed_low   <= '0;
          failed_high  <= '0;
          if (update) state <= MAP_COUNT;
        end

        // Count the failed groups of each half
        MAP_COUNT: begin
          cursor <= cursor + 1'b1;
          if (failed[cursor]) begin
            failed_total <= failed_total + 1'b1;
            if (cursor <= GROUP_W'(HALF_LOW_LAST)) failed_low <= failed_low + 1'b1;
            if (cursor >= GROUP_W'(HALF_HIGH_FIRST)) failed_high <= failed_high + 1'b1;
          end
          if (cursor == GROUP_W'(GROUPS - 1)) state <= MAP_DECIDE;
        end

        // Pick the mode and the groups to walk. The low half wins when both
        // halves hold at most one failed group.
        MAP_DECIDE: begin
          logical <= '0;
          state   <= MAP_WALK;
          if (failed_total <= COUNT_W'(1)) begin
            next_mode     <= MODE_FULL;
            next_high     <= 1'b0;
            cursor        <= '0;
            walk_last     <= GROUP_W'(GROUPS - 1);
            logical_count <= GROUP_W'(LOGICAL_GROUPS);
          end else if (failed_low <= COUNT_W'(1)) begin
            next_mode     <= MODE_HALF;
            next_high     <= 1'b0;
            cursor        <= '0;
            walk_last     <= GROUP_W'(HALF_LOW_LAST);
            logical_count <= GROUP_W'(LOGICAL_GROUPS / 2);
          end else if (failed_high <= COUNT_W'(1)) begin
            next_mode     <= MODE_HALF;
            next_high     <= 1'b1;
            cursor        <= GROUP_W'(HALF_HIGH_FIRST);
            walk_last     <= GROUP_W'(GROUPS - 1);
            logical_count <= GROUP_W'(LOGICAL_GROUPS / 2);
          end else begin
            next_mode <= MODE_FAILED;
            next_high <= 1'b0;
            state     <= MAP_APPLY;
          end
        end

        // Give the logical groups to the healthy groups in order
        MAP_WALK: begin
          cursor <= cursor + 1'b1;
          if (!failed[cursor] && logical != logical_count) begin
            logical <= logical + 1'b1;
          end
          if (cursor == walk_last) state <= MAP_FILL;
        end

        MAP_FILL: begin
          state <= MAP_APPLY;
        end

        default: begin
          state <= MAP_IDLE;
        end
      endcase
    end
  end

  // Write the walked entries, then repeat the last one over unused entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < LOGICAL_GROUPS; g++) next_map[g] <= GROUP_W'(g);
    end else if (state == MAP_WALK) begin
      if (!failed[cursor] && logical != logical_count) next_map[logical] <= cursor;
    end else if (state == MAP_FILL) begin
      for (int g = LOGICAL_GROUPS / 2; g < LOGICAL_GROUPS; g++) begin
        if (logical_count == GROUP_W'(LOGICAL_GROUPS / 2)) begin
          next_map[g] <= next_map[LOGICAL_GROUPS/2-1];
        end
      end
    end
  end

  // Apply the new map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < LOGICAL_GROUPS; g++) map_q[g] <= GROUP_W'(g);
      enable_q    <= '1;
      half_high_q <= 1'b0;
      mode_q      <= MODE_FULL;
      done        <= 1'b0;
    end else begin
      done <= (state == MAP_APPLY);
      if (state == MAP_APPLY) begin
        enable_q    <= ~failed;
        half_high_q <= next_high;
        mode_q      <= next_mode;
        if (next_mode != MODE_FAILED) map_q <= next_map;
      end
    end
  end

  assign repair.mode                = mode_q;
  assign repair.group_enable        = enable_q;
  assign repair.half_high           = half_high_q;
  assign half_high                  = half_high_q;
  assign repair.logical_to_physical = map_q;
  assign mode                       = mode_q;

endmodule
