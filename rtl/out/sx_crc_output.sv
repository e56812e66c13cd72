// CRC and output

module sx_crc_output
  import sx_pkg::*;
  import sx_out_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          sx_job_if.sink          job,
          sx_check_if.output_unit check,
          sx_readout_if.reader    readout,
          sx_repair_if.user       repair,
          sx_axis_if.source       res,
          sx_status_if.reporter   status,
          sx_status_if.collector  status_front,
          sx_status_if.collector  status_intake,
          sx_status_if.collector  status_combiner,
          sx_drain_if.reporter    drain,
          sx_commit_if.follower   msg
);

  // Event codes of the status interface, written and compared through
  // concatenations, because a type taken from an interface port does not
  // resolve in every tool
  localparam logic [1:0] CB_RESULT_EVENT = 2'd0;
  localparam logic [1:0] JOB_DONE_EVENT = 2'd2;
  localparam logic [1:0] JOB_OPEN_EVENT = 2'd3;

  localparam int JOB_COUNT_W = $clog2(JOB_QUEUE_DEPTH + 1);
  localparam int CHECK_COUNT_W = $clog2(CHECK_QUEUE_DEPTH + 1);
  localparam int DONE_COUNT_W = $clog2(DONE_QUEUE_DEPTH + 1);
  localparam int MESSAGE_COUNT_W = $clog2(MESSAGE_QUEUE_DEPTH + 1);

  // Job queues
  logic                                           job_take;
  logic         [     SEQUENCE_W-1:0]             sequence_in;
  send_job_t                                      send_in;
  check_job_t                                     check_in;
  logic                                           send_ready;
  logic                                           send_valid;
  send_job_t                                      send_head;
  logic                                           send_pop;
  logic                                           check_ready;
  logic                                           check_valid;
  check_job_t                                     check_head;
  logic                                           check_pop;
  logic         [    JOB_COUNT_W-1:0]             unused_send_count;
  logic         [  CHECK_COUNT_W-1:0]             unused_check_count;

  // Messages and job results
  message_t                                       message_in;
  logic                                           message_ready;
  logic                                           message_valid;
  message_t                                       message_head;
  logic                                           message_pop;
  logic         [MESSAGE_COUNT_W-1:0]             unused_message_count;
  logic                                           done_ready;
  logic                                           done_push;
  job_done_t                                      done_in;
  logic                                           done_valid;
  job_done_t                                      done_head;
  logic                                           done_pop;
  logic         [   DONE_COUNT_W-1:0]             unused_done_count;

  // Readout path
  logic                                           issue_start;
  logic         [         FILL_W-1:0]             issue_fill;
  logic                                           issue_split;
  zc_t                                            issue_zc;
  logic         [           KP_W-1:0]             issue_kprime;
  info_rot_t                                      issue_rotation;
  logic                                           unused_issue_busy;
  logic                                           read_issued;
  column_meta_t                                   read_meta;
  logic                                           column_valid;
  logic         [         ZC_MAX-1:0]             column_bits;
  logic         [         FILL_W-1:0]             column_fill;
  logic         [   WORD_COUNT_W-1:0]             column_words;
  logic                                           column_last;
  logic                                           word_valid;
  logic         [         WORD_W-1:0]             word;
  logic         [      CB_WORD_W-1:0]             word_index;
  logic                                           word_last;

  // Payload buffer
  logic                                           payload_write;
  logic         [   PAYLOAD_ADDR_W:0]             payload_word;
  logic         [         WORD_W-1:0]             payload_wdata;
  logic         [     WORD_PTR_W-1:0]             commit_word;
  logic         [     WORD_PTR_W-1:0]             read_word;
  logic                                           payload_read;
  logic         [ PAYLOAD_ADDR_W-1:0]             payload_addr;
  logic         [                1:0][WORD_W-1:0] payload_rdata;

  // Error flags of every handle, for the trailers
  job_errors_t                                    handle_errors        [JOBS];
  job_errors_t                                    send_errors;
  logic                                           job_open;

  // Status events
  logic                                           cb_event;
  handle_t                                        cb_event_handle;
  cb_t                                            cb_event_r;
  logic                                           cb_event_ok;
  logic         [         ITER_W-1:0]             cb_event_iterations;
  logic                                           sent_valid;
  handle_t                                        sent_handle;
  logic                                           sent_tb_ok;
  job_errors_t                                    sent_errors;
  logic                                           sent_pending;
  handle_t                                        pending_handle;
  logic                                           pending_tb_ok;
  job_errors_t                                    pending_errors;

  // Collect the length and soft-buffer errors of every handle from the
  // intake and the combiner. A push of the handle starts it afresh, after
  // any late write response of the job that held it before.
  assign job_open = status_front.valid && ({status_front.kind} == JOB_OPEN_EVENT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int h = 0; h < JOBS; h++) handle_errors[h] <= '0;
    end else begin
      for (int h = 0; h < JOBS; h++) begin
        if (job_open && (status_front.handle == HANDLE_W'(h))) begin
          handle_errors[h] <= '0;
        end else begin
          handle_errors[h] <= handle_errors[h]
              | ((status_intake.valid && (status_intake.handle == HANDLE_W'(h)))
                 ? status_intake.errors : '0)
              | ((status_combiner.valid && (status_combiner.handle == HANDLE_W'(h)))
                 ? status_combiner.errors : '0);
        end
      end
    end
  end

  assign send_errors = handle_errors[send_head.handle];

  // Take every job; decoded ones also wait for their code blocks
  assign job.ready = rst_n && send_ready && check_ready;
  assign job_take = job.valid && job.ready;

  always_comb begin
    send_in = '0;
    send_in.handle = job.job.handle;
    send_in.epoch = job.epoch;
    send_in.tag = job.job.desc.host_tag;
    send_in.slot = job.job.desc.slot;
    send_in.tbs = job.job.desc.tbs;
    send_in.beats = TB_BEAT_W'(((TB_BEAT_W + 8)'(job.job.desc.tbs) + (TB_BEAT_W + 8)'(255)) >> 8);
    send_in.c = job.job.c;
    send_in.decode = job.decode;
    send_in.reject = job.job.reject;
    send_in.outcome = job.outcome;

    check_in = '0;
    check_in.handle = job.job.handle;
    check_in.epoch = job.epoch;
    check_in.words  = TB_WORD_W'(((TB_WORD_W + 7)'(job.job.desc.tbs) + (TB_WORD_W + 7)'(127)) >> FILL_W);
    check_in.span = WORD_PTR_W'({send_in.beats, 1'b0});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sequence_in <= '0;
    end else if (job_take) begin
      sequence_in <= sequence_in + 1'b1;
    end
  end

  sx_fifo #(
      .WIDTH($bits(send_job_t)),
      .DEPTH(JOB_QUEUE_DEPTH)
  ) u_send_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_take),
      .in_ready (send_ready),
      .in_data  (send_in),
      .out_valid(send_valid),
      .out_ready(send_pop),
      .out_data (send_head),
      .count    (unused_send_count)
  );

  sx_fifo #(
      .WIDTH($bits(check_job_t)),
      .DEPTH(CHECK_QUEUE_DEPTH)
  ) u_check_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_take && job.decode),
      .in_ready (check_ready),
      .in_data  (check_in),
      .out_valid(check_valid),
      .out_ready(check_pop),
      .out_data (check_head),
      .count    (unused_check_count)
  );

  // Place each message behind the jobs already taken
  assign msg.ready = rst_n && message_ready;

  always_comb begin
    message_in          = '0;
    // ACTION_ABORT is the set bit of the action
    message_in.is_abort = logic'(msg.action);
    message_in.epoch    = msg.epoch;
    message_in.position = sequence_in;
  end

  sx_fifo #(
      .WIDTH($bits(message_t)),
      .DEPTH(MESSAGE_QUEUE_DEPTH)
  ) u_message_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (msg.valid && msg.ready),
      .in_ready (message_ready),
      .in_data  (message_in),
      .out_valid(message_valid),
      .out_ready(message_pop),
      .out_data (message_head),
      .count    (unused_message_count)
  );

  // Read, gather, un-rotate and pack the information columns
  sx_out_block u_block (
      .clk                (clk),
      .rst_n              (rst_n),
      .check              (check),
      .mode               (repair.mode),
      .job_valid          (check_valid),
      .job                (check_head),
      .job_pop            (check_pop),
      .read_word          (read_word),
      .done_space         (done_ready),
      .issue_start        (issue_start),
      .issue_fill         (issue_fill),
      .issue_split        (issue_split),
      .issue_zc           (issue_zc),
      .issue_kprime       (issue_kprime),
      .issue_rotation     (issue_rotation),
      .word_valid         (word_valid),
      .word               (word),
      .word_index         (word_index),
      .word_last          (word_last),
      .payload_write      (payload_write),
      .payload_word       (payload_word),
      .payload_data       (payload_wdata),
      .commit_word        (commit_word),
      .done_push          (done_push),
      .done_entry         (done_in),
      .cb_event           (cb_event),
      .cb_event_handle    (cb_event_handle),
      .cb_event_r         (cb_event_r),
      .cb_event_ok        (cb_event_ok),
      .cb_event_iterations(cb_event_iterations),
      .drain_valid        (drain.valid),
      .drain_handle       (drain.handle),
      .drain_epoch        (drain.epoch)
  );

  sx_out_issue u_issue (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (issue_start),
      .zc      (issue_zc),
      .kprime  (issue_kprime),
      .split   (issue_split),
      .rotation(issue_rotation),
      .fill    (issue_fill),
      .busy    (unused_issue_busy),
      .readout (readout),
      .issued  (read_issued),
      .meta    (read_meta)
  );

  sx_out_gather u_gather (
      .clk                (clk),
      .rst_n              (rst_n),
      .mode               (repair.mode),
      .logical_to_physical(repair.logical_to_physical),
      .read               (read_issued),
      .read_meta          (read_meta),
      .hard               (readout.rd_hard),
      .column_valid       (column_valid),
      .column_bits        (column_bits),
      .column_fill        (column_fill),
      .column_words       (column_words),
      .column_last        (column_last)
  );

  sx_out_pack u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (issue_start),
      .column_valid(column_valid),
      .column_bits (column_bits),
      .column_fill (column_fill),
      .column_words(column_words),
      .column_last (column_last),
      .word_valid  (word_valid),
      .word        (word),
      .word_index  (word_index),
      .word_last   (word_last)
  );

  sx_fifo #(
      .WIDTH($bits(job_done_t)),
      .DEPTH(DONE_QUEUE_DEPTH)
  ) u_done_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push),
      .in_ready (done_ready),
      .in_data  (done_in),
      .out_valid(done_valid),
      .out_ready(done_pop),
      .out_data (done_head),
      .count    (unused_done_count)
  );

  // Payload buffer, even and odd words side by side
  for (genvar b = 0; b < 2; b++) begin : g_payload
    sx_ram_1r1w #(
        .DEPTH(PAYLOAD_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (payload_read),
        .rd_addr(payload_addr),
        .rd_data(payload_rdata[b]),
        .wr_en  (payload_write && (payload_word[0] == 1'(b))),
        .wr_addr(payload_word[PAYLOAD_ADDR_W:1]),
        .wr_data(payload_wdata)
    );
  end

  sx_out_sender u_sender (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (send_valid),
      .job          (send_head),
      .job_errors   (send_errors),
      .job_pop      (send_pop),
      .done_valid   (done_valid),
      .done         (done_head),
      .done_pop     (done_pop),
      .message_valid(message_valid),
      .message      (message_head),
      .message_pop  (message_pop),
      .commit_word  (commit_word),
      .read_word    (read_word),
      .payload_read (payload_read),
      .payload_addr (payload_addr),
      .payload_data (payload_rdata),
      .res          (res),
      .sent_valid   (sent_valid),
      .sent_handle  (sent_handle),
      .sent_tb_ok   (sent_tb_ok),
      .sent_errors  (sent_errors)
  );

  // Report code-block results at once and trailers as they leave; a trailer
  // that meets a code-block result waits one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.valid <= 1'b0;
      sent_pending <= 1'b0;
    end else begin
      status.valid <= cb_event || sent_valid || sent_pending;
      sent_pending <= cb_event && (sent_valid || sent_pending);
    end
  end

  always_ff @(posedge clk) begin
    if (sent_valid) begin
      pending_handle <= sent_handle;
      pending_tb_ok  <= sent_tb_ok;
      pending_errors <= sent_errors;
    end
    status.r          <= cb_event_r;
    status.iterations <= cb_event_iterations;
    if (cb_event) begin
      {status.kind} <= CB_RESULT_EVENT;
      status.handle <= cb_event_handle;
      status.cb_ok  <= cb_event_ok;
      status.errors <= '0;
    end else if (sent_pending) begin
      {status.kind} <= JOB_DONE_EVENT;
      status.handle <= pending_handle;
      status.cb_ok  <= pending_tb_ok;
      status.errors <= pending_errors;
    end else begin
      {status.kind} <= JOB_DONE_EVENT;
      status.handle <= sent_handle;
      status.cb_ok  <= sent_tb_ok;
      status.errors <= sent_errors;
    end
  end

endmodule
