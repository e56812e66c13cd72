// Job status table

module sx_front_status
  import sx_pkg::*;
  import sx_front_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Push
    input  logic                         push,
    input  handle_t                      push_handle,
    input  logic        [HOST_TAG_W-1:0] push_tag,
    input  slot_t                        push_slot,
    // Dispatch decisions
    input  logic                         dispatch_valid,
    input  handle_t                      dispatch_handle,
    input  outcome_e                     dispatch_kind,
    input  reject_e                      dispatch_reject,
    input  epoch_t                       dispatch_epoch,
    input  cb_t                          dispatch_c,
    // Status events, registered at the unit boundary
    input  logic                         event_valid     [STATUS_SOURCES],
    input  logic        [           1:0] event_kind      [STATUS_SOURCES],
    input  handle_t                      event_handle    [STATUS_SOURCES],
    input  cb_t                          event_r         [STATUS_SOURCES],
    input  logic                         event_cb_ok     [STATUS_SOURCES],
    input  logic        [    ITER_W-1:0] event_iterations[STATUS_SOURCES],
    input  job_errors_t                  event_errors    [STATUS_SOURCES],
    // Epoch outcomes, registered at the unit boundary
    input  logic                         commit_valid,
    input  epoch_t                       commit_epoch,
    input  logic                         abort_valid,
    // Table window: the bitmap row is fetched in the setup phase and the
    // word is selected in the access phase
    input  logic                         fetch,
    input  handle_t                      fetch_handle,
    input  handle_t                      read_handle,
    input  logic        [           2:0] read_word,
    output logic        [APB_DATA_W-1:0] read_data,
    // Ring and interrupt
    output logic        [      JOBS-1:0] final_state,
    output logic                         result_sent,
    output logic                         sb_error
);

  localparam int CB_OK_W = 160;
  localparam int CB_OK_WORDS = CB_OK_W / APB_DATA_W;
  localparam int CB_OK_FIRST_WORD = 2;
  localparam int OUTPUT_SOURCE = 2;
  localparam logic [1:0] KIND_CB_RESULT = 2'd0;
  localparam logic [1:0] KIND_JOB_ERRORS = 2'd1;
  localparam logic [1:0] KIND_JOB_DONE = 2'd2;
  localparam int FAIL_ADD_W = 2;

  // Outcome seen while a started job still runs
  typedef enum logic [1:0] {
    PENDING_NONE   = 2'd0,
    PENDING_COMMIT = 2'd1,
    PENDING_ABORT  = 2'd2
  } pending_e;

  job_state_e                   state            [          JOBS];
  reject_e                      reject           [          JOBS];
  epoch_t                       epoch            [          JOBS];
  job_errors_t                  errors           [          JOBS];
  cb_t                          code_blocks      [          JOBS];
  logic        [HOST_TAG_W-1:0] tag              [          JOBS];
  slot_t                        slot             [          JOBS];
  logic        [    ITER_W-1:0] iterations       [          JOBS];
  logic                         tb_ok            [          JOBS];
  cb_t                          failed           [          JOBS];
  pending_e                     pending          [          JOBS];

  logic        [   CB_OK_W-1:0] cb_bit           [STATUS_SOURCES];
  logic                         is_cb            [STATUS_SOURCES];

  // Code-block bitmap rows
  logic        [      JOBS-1:0] row_written;
  logic                         row_event;
  handle_t                      row_event_handle;
  handle_t                      row_handle;
  logic        [   CB_OK_W-1:0] row;
  logic        [   CB_OK_W-1:0] row_next;
  logic                         row_continues;
  logic        [   CB_OK_W-1:0] fetched_ram;
  logic        [   CB_OK_W-1:0] fetched_row;
  logic                         bypass_q;
  logic        [   CB_OK_W-1:0] bypass_row_q;
  logic                         is_errors        [STATUS_SOURCES];
  logic                         is_done          [STATUS_SOURCES];

  // Decode each event once
  for (genvar s = 0; s < STATUS_SOURCES; s++) begin : g_source
    assign is_cb[s]     = event_valid[s] && (event_kind[s] == KIND_CB_RESULT);
    assign is_errors[s] = event_valid[s] && (event_kind[s] == KIND_JOB_ERRORS);
    assign is_done[s]   = event_valid[s] && (event_kind[s] == KIND_JOB_DONE);
    always_comb begin
      cb_bit[s] = '0;
      if (int'(event_r[s]) < CB_OK_W) cb_bit[s][event_r[s]] = event_cb_ok[s];
    end
  end

  // Entries
  for (genvar h = 0; h < JOBS; h++) begin : g_entry
    logic                         pushed;
    logic                         dispatched;
    logic                         done;
    logic                         done_tb_ok;
    logic        [FAIL_ADD_W-1:0] fail_add;
    logic        [    ITER_W-1:0] iteration_max;
    job_errors_t                  error_set;
    logic                         committing;

    assign pushed     = push && (push_handle == HANDLE_W'(h));
    assign dispatched = dispatch_valid && (dispatch_handle == HANDLE_W'(h));
    assign committing = commit_valid && (epoch[h] == commit_epoch);

    // Merge the events that hit this entry
    always_comb begin
      done          = 1'b0;
      done_tb_ok    = 1'b0;
      fail_add      = '0;
      iteration_max = iterations[h];
      error_set     = '0;
      for (int s = 0; s < STATUS_SOURCES; s++) begin
        if (event_handle[s] == HANDLE_W'(h)) begin
          if (is_cb[s]) begin
            fail_add = fail_add + FAIL_ADD_W'(!event_cb_ok[s]);
            if (event_iterations[s] > iteration_max) iteration_max = event_iterations[s];
          end
          if (is_errors[s] || is_done[s]) error_set = error_set | event_errors[s];
          if (is_done[s]) begin
            done       = 1'b1;
            done_tb_ok = event_cb_ok[s];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[h]       <= JOB_FREE;
        reject[h]      <= REJ_NONE;
        epoch[h]       <= '0;
        errors[h]      <= '0;
        code_blocks[h] <= '0;
        tag[h]         <= '0;
        slot[h]        <= '0;
        iterations[h]  <= '0;
        tb_ok[h]       <= 1'b0;
        failed[h]      <= '0;
        pending[h]     <= PENDING_NONE;
      end else if (pushed) begin
        state[h]       <= JOB_QUEUED;
        reject[h]      <= REJ_NONE;
        epoch[h]       <= '0;
        errors[h]      <= '0;
        code_blocks[h] <= '0;
        tag[h]         <= push_tag;
        slot[h]        <= push_slot;
        iterations[h]  <= '0;
        tb_ok[h]       <= 1'b0;
        failed[h]      <= '0;
        pending[h]     <= PENDING_NONE;
      end else begin
        // Results
        failed[h]     <= failed[h] + CB_W'(fail_add);
        iterations[h] <= iteration_max;
        errors[h]     <= errors[h] | error_set;
        if (done) tb_ok[h] <= done_tb_ok;

        // Leaving the head of the queue
        if (dispatched) begin
          epoch[h] <= dispatch_epoch;
          case (dispatch_kind)
            OUTCOME_DECODED: begin
              state[h]       <= JOB_RUNNING;
              code_blocks[h] <= dispatch_c;
            end
            OUTCOME_REJECTED: reject[h] <= dispatch_reject;
            OUTCOME_ARRAY_FAILED: errors[h].array_failed <= 1'b1;
            default: ;
          endcase
        end

        // Outcomes that arrive while the job runs wait for its result
        if (state[h] == JOB_RUNNING) begin
          if (abort_valid) pending[h] <= PENDING_ABORT;
          else if (committing && (pending[h] == PENDING_NONE)) pending[h] <= PENDING_COMMIT;
        end

        // Final states
        case (state[h])
          JOB_QUEUED: begin
            if (done) state[h] <= (reject[h] != REJ_NONE) ? JOB_REJECTED : JOB_CANCELLED;
          end
          JOB_RUNNING: begin
            if (done) begin
              if (abort_valid || (pending[h] == PENDING_ABORT)) state[h] <= JOB_ABORTED;
              else if (committing || (pending[h] == PENDING_COMMIT)) state[h] <= JOB_COMMITTED;
              else state[h] <= JOB_DONE;
            end
          end
          JOB_DONE: begin
            if (abort_valid) state[h] <= JOB_ABORTED;
            else if (committing) state[h] <= JOB_COMMITTED;
          end
          default: ;
        endcase
      end
    end

    assign final_state[h] = state[h][2];
  end

  // The output reports the code blocks of one job together, so the row of
  // the job it works on is kept in flops and written through to the RAM at
  // every result. The rows of other handles are read from the RAM.
  assign row_event        = is_cb[OUTPUT_SOURCE];
  assign row_event_handle = event_handle[OUTPUT_SOURCE];
  assign row_continues    = row_written[row_event_handle] && (row_handle == row_event_handle);
  assign row_next         = (row_continues ? row : '0) | cb_bit[OUTPUT_SOURCE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_written <= '0;
      row_handle  <= '0;
    end else begin
      for (int h = 0; h < JOBS; h++) begin
        if (push && (push_handle == HANDLE_W'(h))) row_written[h] <= 1'b0;
        else if (row_event && (row_event_handle == HANDLE_W'(h))) row_written[h] <= 1'b1;
      end
      if (row_event) row_handle <= row_event_handle;
    end
  end

  always_ff @(posedge clk) begin
    if (row_event) row <= row_next;
  end

  sx_ram_1r1w #(
      .DEPTH(JOBS),
      .WIDTH(CB_OK_W)
  ) u_bitmap_ram (
      .clk    (clk),
      .rd_en  (fetch),
      .rd_addr(fetch_handle),
      .rd_data(fetched_ram),
      .wr_en  (row_event),
      .wr_addr(row_event_handle),
      .wr_data(row_next)
  );

  // Forward a row written in the fetch cycle, which the RAM returns old
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else if (fetch) begin
      bypass_q <= row_event && (row_event_handle == fetch_handle);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) bypass_row_q <= row_next;
  end

  assign fetched_row = bypass_q ? bypass_row_q : fetched_ram;

  // Interrupt sources
  always_comb begin
    result_sent = 1'b0;
    sb_error    = 1'b0;
    for (int s = 0; s < STATUS_SOURCES; s++) begin
      result_sent = result_sent || is_done[s];
      if (is_errors[s] || is_done[s]) begin
        sb_error = sb_error || event_errors[s].sb_read_error || event_errors[s].sb_write_error;
      end
    end
  end

  // Table window
  always_comb begin
    read_data = '0;
    case (read_word)
      3'd0: begin
        read_data[2:0]   = state[read_handle];
        read_data[7:4]   = reject[read_handle];
        read_data[15:8]  = epoch[read_handle];
        read_data[16]    = errors[read_handle].length_short;
        read_data[17]    = errors[read_handle].length_long;
        read_data[18]    = errors[read_handle].sb_read_error;
        read_data[19]    = errors[read_handle].sb_write_error;
        read_data[20]    = errors[read_handle].array_failed;
        read_data[31:24] = code_blocks[read_handle];
      end
      3'd1: begin
        read_data[15:0]  = tag[read_handle];
        read_data[23:16] = slot[read_handle];
        read_data[29:24] = iterations[read_handle];
      end
      3'd7: begin
        read_data[0]    = tb_ok[read_handle];
        read_data[15:8] = failed[read_handle];
      end
      default: begin
        for (int w = 0; w < CB_OK_WORDS; w++) begin
          if (row_written[read_handle] && (read_word == 3'(w + CB_OK_FIRST_WORD))) begin
            read_data = fetched_row[w*APB_DATA_W+:APB_DATA_W];
          end
        end
      end
    endcase
  end

endmodule
