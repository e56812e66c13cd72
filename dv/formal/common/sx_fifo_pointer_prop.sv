// Pointer property of the FIFO

module sx_fifo_pointer_prop #(
    parameter int DEPTH   = 4,
    parameter int PTR_W   = 2,
    parameter int COUNT_W = 3
) (
    input logic               rst_n,
    input logic [  PTR_W-1:0] rd_ptr,
    input logic [  PTR_W-1:0] wr_ptr,
    input logic [COUNT_W-1:0] count
);

  // Keep the stored entries from the read pointer to the write pointer
  always_comb begin
    if (rst_n) begin
      a_fifo_pointers :
      assert ((int'(count) <= DEPTH) && (int'(rd_ptr) < DEPTH) &&
          (int'(wr_ptr) == (int'(rd_ptr) + int'(count)) % DEPTH));
    end
  end

endmodule

bind sx_fifo sx_fifo_pointer_prop #(
    .DEPTH  (DEPTH),
    .PTR_W  (PTR_W),
    .COUNT_W(COUNT_W)
) u_sx_fifo_pointer_prop (
    .rst_n (rst_n),
    .rd_ptr(rd_ptr),
    .wr_ptr(wr_ptr),
    .count (count)
);
