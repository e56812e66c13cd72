// Register block checker

module sx_front_regs_chk
  import sx_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       psel,
    input logic       penable,
    input logic       pready,
    input logic       pslverr,
    input logic       push,
    input logic       queue_full,
    input logic [5:0] irq_status,
    input logic [6:0] irq_enable,
    input logic       irq,
    input logic       close_request,
    input logic       abort_ack,
    input logic       sweep_now
);

  logic rst_n_q;
  logic irq_expected;
  logic pulse_q;

  always_ff @(posedge clk) begin
    rst_n_q      <= rst_n;
    irq_expected <= |(irq_status & irq_enable[5:0]);
    pulse_q      <= close_request || abort_ack || sweep_now;
  end

  // Every access takes two cycles once reset is over
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> pready);

  // An error is signalled only in the access phase
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  // A push never lands in a full queue
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !queue_full);

  // The interrupt is the registered OR of enabled status bits
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> irq == irq_expected);

  // Write-one outputs are single-cycle pulses, since a write takes two cycles
  a_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_q |-> !(close_request || abort_ack || sweep_now));

endmodule

bind sx_front_regs sx_front_regs_chk u_sx_front_regs_chk (.*);
