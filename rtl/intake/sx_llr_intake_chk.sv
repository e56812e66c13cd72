// LLR intake checker

module sx_llr_intake_chk
  import sx_pkg::*;
  import sx_intake_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           llr_tvalid,
    input logic           llr_tready,
    input logic           job_valid,
    input logic           job_ready,
    input packet_credit_t packet_credit,
    input logic           packet_end,
    input logic           run_valid,
    input logic           run_ready,
    input run_word_t      run_word,
    input buffer_mask_t   busy,
    input buffer_mask_t   seal,
    input logic           segment_valid,
    input segment_t       segment,
    input logic           tail_seal,
    input logic           tail_writable,
    input buffer_mask_t   writable,
    input logic           status_valid,
    input job_errors_t    status_errors,
    input logic           skip_short,
    input logic           skip_long
);

  // No beat is taken in reset
  a_tready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !llr_tready);

  // Runs hold until taken
  a_run_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid && !run_ready |=> run_valid && $stable(
      run_word
  ));

  // Runs carry one to 64 LLRs
  a_run_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid |-> (run_word.count != '0) && (run_word.count <= RUN_COUNT_W'(LLR_BEAT)));

  // Packet credits stay in range
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (packet_credit == '1) |-> !(job_valid && job_ready) || packet_end);

  // Segments write only into buffers the emitter has released
  a_segment_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      segment_valid |->
      (segment.first_tail ? tail_writable : writable[segment.first_buffer]) &&
      (!segment.second ||
       (segment.second_tail ? tail_writable : writable[segment.second_buffer])));

  // The start of the next code block goes to a free chunk of its own
  a_next_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      segment_valid && segment.next |-> writable[segment.next_buffer] &&
      (segment.first_tail || (segment.next_buffer != segment.first_buffer)) &&
      (!segment.second || segment.second_tail || (segment.next_buffer != segment.second_buffer)));

  // A tail is not sealed again before its last row is taken
  a_tail_seal_once :
  assert property (@(posedge clk) disable iff (!rst_n) tail_seal |-> tail_writable);

  // A sealed chunk is not sealed again before it is emitted
  a_seal_once :
  assert property (@(posedge clk) disable iff (!rst_n) (seal & busy & ~writable) == '0);

  // A status event carries exactly one length flag
  a_status_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid |-> (status_errors.length_short != status_errors.length_long));

  // Cover the split cases
  c_short_packet :
  cover property (@(posedge clk) disable iff (!rst_n) status_valid && status_errors.length_short);

  c_long_packet :
  cover property (@(posedge clk) disable iff (!rst_n) status_valid && status_errors.length_long);

  c_skipped_short_packet :
  cover property (@(posedge clk) disable iff (!rst_n) skip_short);

  c_skipped_long_packet :
  cover property (@(posedge clk) disable iff (!rst_n) skip_long);

  c_segment_into_next_chunk :
  cover property (@(posedge clk) disable iff (!rst_n)
      segment_valid && segment.second && (segment.second_buffer != segment.first_buffer));

  c_two_seals :
  cover property (@(posedge clk) disable iff (!rst_n) seal == '1);

  c_write_as_emitter_finishes :
  cover property (@(posedge clk) disable iff (!rst_n) segment_valid && ((busy & writable) != '0));

endmodule

bind sx_llr_intake sx_llr_intake_chk u_sx_llr_intake_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .llr_tvalid   (llr_in.tvalid),
    .llr_tready   (llr_in.tready),
    .job_valid    (job.valid),
    .job_ready    (job.ready),
    .packet_credit(packet_credit),
    .packet_end   (packet_end),
    .run_valid    (runs.valid),
    .run_ready    (runs.ready),
    .run_word     (run_word),
    .busy         (u_chunks.busy),
    .seal         (seal),
    .segment_valid(fire),
    .segment      (segment),
    .tail_seal    (u_chunks.tail_seal),
    .tail_writable(tail_writable),
    .writable     (writable),
    .status_valid (status.valid),
    .status_errors(status.errors),
    .skip_short   (skip_short),
    .skip_long    (skip_long)
);
