// One bank of posterior memory

module sx_store_bank
  import sx_pkg::*;
#(
    parameter int DEPTH = BANK_DEPTH
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               clear,
    // Write and read taken in the next cycle
    input  logic                               wr_en_next,
    input  logic                               wr_load_next,
    input  logic [BANK_ADDR_W-1:0]             wr_addr_next,
    input  logic                               rd_en_next,
    input  logic [BANK_ADDR_W-1:0]             rd_addr_next,
    // Write data in the write cycle, from the load or the decoder
    input  logic [      LANES-1:0][POST_W-1:0] load_data,
    input  logic [      LANES-1:0][POST_W-1:0] decode_data,
    // Read data the cycle after the read
    output logic [      LANES-1:0][POST_W-1:0] rd_data,
    output logic                               rd_written
);

  // Each macro group is two lane groups wide (320 bits, five macro columns),
  // so that its own address registers drive no more than ten macros.
  localparam int STORE_GROUP_LANES = 2 * GROUP_LANES;
  localparam int STORE_GROUPS = (LANES + STORE_GROUP_LANES - 1) / STORE_GROUP_LANES;

  // Flag copy of the write and read
  logic                   wr_en;
  logic [BANK_ADDR_W-1:0] wr_addr;
  logic                   rd_en;
  logic [BANK_ADDR_W-1:0] rd_addr;

  // One flag per column address; a claim clears them instead of the RAM
  logic [      DEPTH-1:0] written;
  logic [      DEPTH-1:0] read_select;

  // Register the flag copy. Each copy is marked keep, because synthesis merges
  // registers with equal inputs and would undo the split of the fanout.
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en <= 1'b0;
      rd_en <= 1'b0;
    end else begin
      wr_en <= wr_en_next;
      rd_en <= rd_en_next;
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    wr_addr <= wr_addr_next;
    rd_addr <= rd_addr_next;
  end

  for (genvar a = 0; a < DEPTH; a++) begin : g_flag
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        written[a] <= 1'b0;
      end else if (wr_en && wr_addr == BANK_ADDR_W'(a)) begin
        written[a] <= 1'b1;
      end
    end

    assign read_select[a] = (rd_addr == BANK_ADDR_W'(a));
  end

  // Sample the flag with the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_written <= 1'b0;
    end else if (rd_en) begin
      rd_written <= |(written & read_select);
    end
  end

  // Macro groups
  for (genvar g = 0; g < STORE_GROUPS; g++) begin : g_group
    localparam int FIRST = g * STORE_GROUP_LANES;
    localparam int COUNT = (LANES - FIRST < STORE_GROUP_LANES) ? LANES - FIRST : STORE_GROUP_LANES;

    logic                               group_wr_en;
    logic                               group_wr_load;
    logic [BANK_ADDR_W-1:0]             group_wr_addr;
    logic                               group_rd_en;
    logic [BANK_ADDR_W-1:0]             group_rd_addr;
    logic [      COUNT-1:0][POST_W-1:0] group_wr_data;
    logic [      COUNT-1:0][POST_W-1:0] group_rd_data;

    // Register the group's own write and read
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_wr_en <= 1'b0;
        group_rd_en <= 1'b0;
      end else begin
        group_wr_en <= wr_en_next;
        group_rd_en <= rd_en_next;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      group_wr_load <= wr_load_next;
      group_wr_addr <= wr_addr_next;
      group_rd_addr <= rd_addr_next;
    end

    // Pick the write data of each lane
    always_comb begin
      for (int i = 0; i < COUNT; i++) begin
        if (group_wr_load) begin
          group_wr_data[i] = load_data[FIRST+i];
        end else begin
          group_wr_data[i] = decode_data[FIRST+i];
        end
      end
    end

    sx_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(COUNT * POST_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (group_rd_en),
        .rd_addr(group_rd_addr),
        .rd_data(group_rd_data),
        .wr_en  (group_wr_en),
        .wr_addr(group_wr_addr),
        .wr_data(group_wr_data)
    );

    assign rd_data[FIRST+:COUNT] = group_rd_data;
  end

endmodule
