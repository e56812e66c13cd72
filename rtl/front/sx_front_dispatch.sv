// Job start and dispatch at the head of the queue

module sx_front_dispatch
  import sx_pkg::*;
  import sx_front_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // Head of the jobs not yet dispatched
    input  logic        head_valid,
    output logic        head_ready,
    input  start_info_t head,
    input  logic        head_cancel,
    input  logic        enable,
    // Epoch manager
    input  logic        start_allowed,
    input  epoch_t      open_epoch,
    input  logic        cancel_active,
    input  array_mode_e mode,
    output logic        job_started,
    output epoch_t      job_epoch,
    output logic        start_blocked,
    // Context start request
    output logic        ctx_valid,
    input  logic        ctx_ready,
    output handle_t     ctx_handle,
    output epoch_t      ctx_epoch,
    output slot_t       ctx_slot,
    output logic        ctx_new_data,
    output bg_e         ctx_bg,
    output zc_t         ctx_zc,
    output cb_t         ctx_c,
    input  logic        ctx_mismatch,
    input  logic        ctx_blocked,
    // Dispatch decision
    output logic        dispatch_valid,
    output handle_t     dispatch_handle,
    output outcome_e    dispatch_kind,
    output reject_e     dispatch_reject,
    output epoch_t      dispatch_epoch,
    output cb_t         dispatch_c
);

  // Cycles after a start or a blocked answer before the next request, so
  // that the epoch manager has seen job_started or start_blocked and updated
  // the open epoch
  localparam int START_GAP = 2;
  localparam int GAP_W = $clog2(START_GAP + 1);

  logic                 bypass;
  outcome_e             bypass_kind;
  logic                 can_request;
  logic                 accepted;
  logic                 started;
  logic                 refused;
  logic     [GAP_W-1:0] gap;

  // Jobs that complete without decoding never touch the context table
  always_comb begin
    bypass      = 1'b1;
    bypass_kind = OUTCOME_REJECTED;
    if (head.reject != REJ_NONE) bypass_kind = OUTCOME_REJECTED;
    else if (mode == MODE_FAILED) bypass_kind = OUTCOME_ARRAY_FAILED;
    else if (cancel_active || head_cancel) bypass_kind = OUTCOME_CANCELLED;
    else bypass = 1'b0;
  end

  assign can_request = head_valid && !bypass && !ctx_valid && enable && start_allowed
                     && (gap == '0);
  assign accepted = ctx_valid && ctx_ready;
  assign started = accepted && !ctx_blocked && !ctx_mismatch;
  assign refused = accepted && ctx_blocked;
  assign head_ready = (head_valid && bypass && !ctx_valid && enable) || (accepted && !ctx_blocked);

  // Start request, held until the context table takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid <= 1'b0;
    end else if (accepted) begin
      ctx_valid <= 1'b0;
    end else if (can_request) begin
      ctx_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (can_request) begin
      ctx_handle   <= head.handle;
      ctx_epoch    <= open_epoch;
      ctx_slot     <= head.slot;
      ctx_new_data <= head.new_data;
      ctx_bg       <= head.bg;
      ctx_zc       <= head.zc;
      ctx_c        <= head.c;
    end
  end

  // Spacing between starts
  always_ff @(posedge clk) begin
    if (!rst_n) gap <= '0;
    else if (started || refused) gap <= GAP_W'(START_GAP);
    else if (gap != '0) gap <= gap - 1'b1;
  end

  // Decisions, one a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch_valid <= 1'b0;
      job_started    <= 1'b0;
      start_blocked  <= 1'b0;
    end else begin
      dispatch_valid <= head_ready;
      job_started    <= started;
      start_blocked  <= refused;
    end
  end

  always_ff @(posedge clk) begin
    if (head_ready) begin
      dispatch_handle <= head.handle;
      dispatch_c      <= head.c;
      if (accepted) begin
        dispatch_kind   <= ctx_mismatch ? OUTCOME_REJECTED : OUTCOME_DECODED;
        dispatch_reject <= ctx_mismatch ? REJ_HARQ_MISMATCH : REJ_NONE;
        dispatch_epoch  <= ctx_epoch;
      end else begin
        dispatch_kind   <= bypass_kind;
        dispatch_reject <= head.reject;
        dispatch_epoch  <= open_epoch;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started) job_epoch <= ctx_epoch;
  end

endmodule
