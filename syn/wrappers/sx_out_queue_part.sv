// Output packer and queue layout part

module sx_out_queue_part
  import sx_pkg::*;
  import sx_out_pkg::*;
#(
    localparam int JOB_COUNT_W = $clog2(JOB_QUEUE_DEPTH + 1),
    localparam int CHECK_COUNT_W = $clog2(CHECK_QUEUE_DEPTH + 1),
    localparam int DONE_COUNT_W = $clog2(DONE_QUEUE_DEPTH + 1),
    localparam int MESSAGE_COUNT_W = $clog2(MESSAGE_QUEUE_DEPTH + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Packer
    input  logic                             pack_start,
    input  logic                             column_valid,
    input  logic       [         ZC_MAX-1:0] column_bits,
    input  logic       [         FILL_W-1:0] column_fill,
    input  logic       [   WORD_COUNT_W-1:0] column_words,
    input  logic                             column_last,
    output logic                             word_valid,
    output logic       [         WORD_W-1:0] word,
    output logic       [      CB_WORD_W-1:0] word_index,
    output logic                             word_last,
    // Send queue
    input  logic                             send_push,
    output logic                             send_ready,
    input  send_job_t                        send_in,
    output logic                             send_valid,
    input  logic                             send_pop,
    output send_job_t                        send_head,
    output logic       [    JOB_COUNT_W-1:0] send_count,
    // Check queue
    input  logic                             check_push,
    output logic                             check_ready,
    input  check_job_t                       check_in,
    output logic                             check_valid,
    input  logic                             check_pop,
    output check_job_t                       check_head,
    output logic       [  CHECK_COUNT_W-1:0] check_count,
    // Message queue
    input  logic                             message_push,
    output logic                             message_ready,
    input  message_t                         message_in,
    output logic                             message_valid,
    input  logic                             message_pop,
    output message_t                         message_head,
    output logic       [MESSAGE_COUNT_W-1:0] message_count,
    // Done queue
    input  logic                             done_push,
    output logic                             done_ready,
    input  job_done_t                        done_in,
    output logic                             done_valid,
    input  logic                             done_pop,
    output job_done_t                        done_head,
    output logic       [   DONE_COUNT_W-1:0] done_count
);

  sx_out_pack u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (pack_start),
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
      .WIDTH($bits(send_job_t)),
      .DEPTH(JOB_QUEUE_DEPTH)
  ) u_send_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send_push),
      .in_ready (send_ready),
      .in_data  (send_in),
      .out_valid(send_valid),
      .out_ready(send_pop),
      .out_data (send_head),
      .count    (send_count)
  );

  sx_fifo #(
      .WIDTH($bits(check_job_t)),
      .DEPTH(CHECK_QUEUE_DEPTH)
  ) u_check_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_push),
      .in_ready (check_ready),
      .in_data  (check_in),
      .out_valid(check_valid),
      .out_ready(check_pop),
      .out_data (check_head),
      .count    (check_count)
  );

  sx_fifo #(
      .WIDTH($bits(message_t)),
      .DEPTH(MESSAGE_QUEUE_DEPTH)
  ) u_message_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (message_push),
      .in_ready (message_ready),
      .in_data  (message_in),
      .out_valid(message_valid),
      .out_ready(message_pop),
      .out_data (message_head),
      .count    (message_count)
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
      .count    (done_count)
  );

endmodule
