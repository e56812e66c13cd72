// Dispatch checker

module sx_front_dispatch_chk
  import sx_pkg::*;
  import sx_front_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        head_valid,
    input logic        head_ready,
    input start_info_t head,
    input logic        enable,
    input logic        start_allowed,
    input logic        cancel_active,
    input logic        ctx_valid,
    input logic        ctx_ready,
    input handle_t     ctx_handle,
    input epoch_t      ctx_epoch,
    input slot_t       ctx_slot,
    input logic        ctx_new_data,
    input bg_e         ctx_bg,
    input zc_t         ctx_zc,
    input cb_t         ctx_c,
    input logic        ctx_mismatch,
    input logic        ctx_blocked,
    input logic        job_started,
    input logic        start_blocked,
    input logic        dispatch_valid,
    input outcome_e    dispatch_kind,
    input reject_e     dispatch_reject
);

  logic ctx_valid_q;
  logic raise_ok_q;
  logic start_ok_q;

  always_ff @(posedge clk) begin
    ctx_valid_q <= ctx_valid;
    raise_ok_q  <= enable && start_allowed && !cancel_active;
    start_ok_q  <= ctx_valid && ctx_ready && !ctx_blocked && !ctx_mismatch;
  end

  // A start request holds with its payload until the context table takes it
  a_ctx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid && !ctx_ready |=> ctx_valid
      && $stable(
      {ctx_handle, ctx_epoch, ctx_slot, ctx_new_data, ctx_bg, ctx_zc, ctx_c}
  ));

  // A request is raised only under the start conditions
  a_ctx_raise :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid && !ctx_valid_q |-> raise_ok_q);

  // The request is for the head of the queue
  a_ctx_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid |-> head_valid && (head.handle == ctx_handle));

  // A job starts only when taken without a block or mismatch
  a_started :
  assert property (@(posedge clk) disable iff (!rst_n) job_started |-> start_ok_q);

  // A start carries no reject code and a rejection always carries one
  a_reject_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_valid |-> ((dispatch_kind == OUTCOME_REJECTED) == (dispatch_reject != REJ_NONE)));

  // Jobs leave the queue only while CTRL.ENABLE is set, and a request
  // raised while it was set completes
  a_leave_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_ready && !(ctx_valid && ctx_ready) |-> enable);

  // A blocked answer is reported to the epoch manager, and no request
  // follows until it has closed the open epoch
  a_blocked_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid && ctx_ready && ctx_blocked |=> start_blocked && !ctx_valid ##1 !ctx_valid);

  // A blocked answer leaves the head in place
  a_blocked_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid && ctx_ready && ctx_blocked |-> !head_ready);

endmodule

bind sx_front_dispatch sx_front_dispatch_chk u_sx_front_dispatch_chk (.*);
