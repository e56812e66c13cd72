// Intake buffer RAM slice checker

module sx_raterec_accum_chk
  import sx_pkg::*;
  import sx_raterec_pkg::*;
#(
    parameter int RAM_SLICES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic rd_en,
    input logic rd_buffer,
    input bank_addr_t [IBUF_BANKS-1:0] p_addr,
    input logic [ACCUM_PORTS-1:0][IBUF_BANKS-1:0] piece_en,
    input logic [ACCUM_PORTS-1:0] piece_buffer,
    input logic [ACCUM_PORTS-1:0][IBUF_BANKS-1:0] x_en,
    input logic [ACCUM_PORTS-1:0] x_buffer,
    input bank_addr_t [ACCUM_PORTS-1:0][IBUF_BANKS-1:0] x_addr,
    input logic [IBUF_BUFFERS-1:0][IBUF_BANKS-1:0] ram_wr_en,
    input bank_addr_t [IBUF_BUFFERS-1:0][IBUF_BANKS-1:0] ram_wr_addr,
    input logic [IBUF_BUFFERS-1:0][IBUF_BANKS-1:0][RAM_SLICES-1:0] slice_read_en,
    input bank_addr_t [IBUF_BUFFERS-1:0][IBUF_BANKS-1:0][RAM_SLICES-1:0] slice_read_addr,
    input logic [IBUF_BUFFERS-1:0][IBUF_BANKS-1:0][RAM_SLICES-1:0] slice_write_en,
    input bank_addr_t [IBUF_BUFFERS-1:0][IBUF_BANKS-1:0][RAM_SLICES-1:0] slice_write_addr
);

  for (genvar buffer = 0; buffer < IBUF_BUFFERS; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < IBUF_BANKS; bank++) begin : g_bank
      logic                         combiner;
      logic       [ACCUM_PORTS-1:0] piece_read;

      logic                         combiner_q;
      bank_addr_t                   combiner_addr_q;

      assign combiner = rd_en && (rd_buffer == 1'(buffer));

      // Keep the combiner request for the cycle in which the slices hold it
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          combiner_q <= 1'b0;
        end else begin
          combiner_q <= combiner;
        end
      end

      always_ff @(posedge clk) begin
        combiner_addr_q <= p_addr[bank];
      end

      for (genvar port = 0; port < ACCUM_PORTS; port++) begin : g_port
        assign piece_read[port] = piece_en[port][bank] && (piece_buffer[port] == 1'(buffer));
      end

      // The combiner and the two accumulation ports never read one RAM in
      // the same cycle, because the slices keep no second request
      a_one_read_request :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0({combiner, piece_read}));

      for (genvar slice = 0; slice < RAM_SLICES; slice++) begin : g_slice
        // Each slice reads the word of a piece in its read stage
        for (genvar port = 0; port < ACCUM_PORTS; port++) begin : g_port
          a_slice_piece_read :
          assert property (@(posedge clk) disable iff (!rst_n)
              x_en[port][bank] && (x_buffer[port] == 1'(buffer)) |->
              slice_read_en[buffer][bank][slice] &&
              (slice_read_addr[buffer][bank][slice] == x_addr[port][bank]));
        end

        // Each slice reads the word of a combiner request in the next cycle
        a_slice_combiner_read :
        assert property (@(posedge clk) disable iff (!rst_n)
            combiner_q |-> slice_read_en[buffer][bank][slice] &&
            (slice_read_addr[buffer][bank][slice] == combiner_addr_q));

        // Each slice writes exactly the words of the write stage
        a_slice_write :
        assert property (@(posedge clk) disable iff (!rst_n)
            (slice_write_en[buffer][bank][slice] == ram_wr_en[buffer][bank]) &&
            (!ram_wr_en[buffer][bank] ||
             (slice_write_addr[buffer][bank][slice] == ram_wr_addr[buffer][bank])));
      end
    end
  end

endmodule

bind sx_raterec_accum sx_raterec_accum_chk #(
    .RAM_SLICES(RAM_SLICES)
) u_sx_raterec_accum_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_en           (rd_en),
    .rd_buffer       (rd_buffer),
    .p_addr          (p_addr),
    .piece_en        (piece_en),
    .piece_buffer    ({piece[1].buffer, piece[0].buffer}),
    .x_en            (x_en),
    .x_buffer        ({x[1].buffer, x[0].buffer}),
    .x_addr          (x_addr),
    .ram_wr_en       (ram_wr_en),
    .ram_wr_addr     (ram_wr_addr),
    .slice_read_en   (slice_read_en),
    .slice_read_addr (slice_read_addr),
    .slice_write_en  (slice_write_en),
    .slice_write_addr(slice_write_addr)
);
