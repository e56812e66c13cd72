// Status table checker

module sx_front_status_chk
  import sx_pkg::*;
  import sx_front_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input handle_t               push_handle,
    input job_state_e            state           [          JOBS],
    input logic                  is_done         [STATUS_SOURCES],
    input logic                  is_cb           [STATUS_SOURCES],
    input handle_t               event_handle    [STATUS_SOURCES],
    input logic                  row_event,
    input handle_t               row_event_handle,
    input handle_t               row_handle,
    input logic       [JOBS-1:0] row_written
);

  localparam int OUTPUT_SOURCE = 2;

  // Only the output reports code-block results
  for (genvar s = 0; s < STATUS_SOURCES; s++) begin : g_cb_source
    if (s != OUTPUT_SOURCE) begin : g_other
      a_cb_from_output :
      assert property (@(posedge clk) disable iff (!rst_n) !is_cb[s]);
    end
  end

  // The code-block results of a job arrive together, so a row once left is
  // never written again before its handle is pushed again
  a_row_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_event && row_written[row_event_handle] |-> row_handle == row_event_handle);

  for (genvar s = 0; s < STATUS_SOURCES; s++) begin : g_source
    // A job finishes only once it left the head of the queue
    a_done_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        is_done[s] |-> state[event_handle[s]] inside {JOB_QUEUED, JOB_RUNNING});
  end

  for (genvar h = 0; h < JOBS; h++) begin : g_entry
    job_state_e entry_state;
    job_state_e entry_state_q;
    logic       entry_push;
    logic       entry_push_q;

    assign entry_state = state[h];
    assign entry_push  = push && (push_handle == HANDLE_W'(h));

    logic rst_n_q;

    always_ff @(posedge clk) begin
      rst_n_q       <= rst_n;
      entry_state_q <= entry_state;
      entry_push_q  <= entry_push;
    end

    // A final state holds until the handle is pushed again
    a_final_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && entry_state_q[2] && !entry_push_q |-> entry_state == entry_state_q);

    // Only a push makes an entry queued
    a_queued_by_push :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && (entry_state == JOB_QUEUED) && (entry_state_q != JOB_QUEUED)
        |-> entry_push_q);
  end

endmodule

bind sx_front_status sx_front_status_chk u_sx_front_status_chk (.*);
