// Code-block check and transport-block assembly

module sx_out_block
  import sx_pkg::*;
  import sx_out_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Check requests from the sequencer
           sx_check_if.output_unit                    check,
    input  array_mode_e                               mode,
    // Decoded job whose code blocks are being checked
    input  logic                                      job_valid,
    input  check_job_t                                job,
    output logic                                      job_pop,
    // Room for the payload and the job result
    input  logic                   [  WORD_PTR_W-1:0] read_word,
    input  logic                                      done_space,
    // Readout schedule
    output logic                                      issue_start,
    output logic                   [      FILL_W-1:0] issue_fill,
    output logic                                      issue_split,
    output zc_t                                       issue_zc,
    output logic                   [        KP_W-1:0] issue_kprime,
    output info_rot_t                                 issue_rotation,
    // Packed words of the code block
    input  logic                                      word_valid,
    input  logic                   [      WORD_W-1:0] word,
    input  logic                   [   CB_WORD_W-1:0] word_index,
    input  logic                                      word_last,
    // Payload writes and the committed end
    output logic                                      payload_write,
    output logic                   [PAYLOAD_ADDR_W:0] payload_word,
    output logic                   [      WORD_W-1:0] payload_data,
    output logic                   [  WORD_PTR_W-1:0] commit_word,
    // Job results
    output logic                                      done_push,
    output job_done_t                                 done_entry,
    output logic                                      cb_event,
    output handle_t                                   cb_event_handle,
    output cb_t                                       cb_event_r,
    output logic                                      cb_event_ok,
    output logic                   [      ITER_W-1:0] cb_event_iterations,
    output logic                                      drain_valid,
    output handle_t                                   drain_handle,
    output epoch_t                                    drain_epoch
);

  typedef enum logic [2:0] {
    CHECK_IDLE   = 3'd0,
    CHECK_SETUP  = 3'd1,
    CHECK_PLACE  = 3'd2,
    CHECK_RUN    = 3'd3,
    CHECK_FINAL  = 3'd4,
    CHECK_RESP   = 3'd5,
    CHECK_SETTLE = 3'd6
  } check_state_e;

  check_state_e                  state;

  // Request
  cb_tag_t                       tag_q;
  logic                          tb_check_q;
  logic                          tb_crc24_q;
  logic                          final_q;
  logic                          syndrome_q;
  logic         [    ITER_W-1:0] iterations_q;
  logic         [      KP_W-1:0] keep_bits;

  // Committed transport-block state of the job
  logic         [ TB_BITS_W-1:0] tb_bits;
  logic         [     CRC_W-1:0] tb_commit;
  logic         [    WORD_W-1:0] residue_commit;
  logic         [WORD_PTR_W-1:0] base;
  logic         [   CB_OK_W-1:0] ok_bits;
  cb_t                           failed;
  logic         [    ITER_W-1:0] iterations_max;

  // Placement of this code block's words
  logic         [ TB_BITS_W-1:0] end_bits;
  logic         [ TB_WORD_W-1:0] first_word;
  logic         [ TB_WORD_W-1:0] write_limit;
  logic         [WORD_PTR_W-1:0] start_word;
  logic         [ CB_WORD_W-1:0] end_index;
  logic                          end_partial;
  logic         [    WORD_W-1:0] end_mask;
  logic         [ CB_WORD_W-1:0] write_index;

  // Speculative state
  logic         [     CRC_W-1:0] cb_crc;
  logic         [     CRC_W-1:0] tb_spec;
  logic         [    WORD_W-1:0] residue_spec;
  logic         [    WORD_W-1:0] tb_word;
  logic         [    WORD_W-1:0] tb_input;
  logic         [     CRC_W-1:0] tb_next;
  logic                          crc_ok_q;
  logic                          tb_zero_q;

  logic                          accept;
  logic                          keep;
  logic                          pass;
  logic                          space_ok;
  logic         [WORD_PTR_W-1:0] space_need;
  logic         [     CRC_W-1:0] cb_next;
  logic         [     CRC_W-1:0] tb24_next;
  logic         [     CRC_W-1:0] tb16_next;

  // Take a request once the job, payload room and a result slot are there
  assign check.req_ready = rst_n && (state == CHECK_IDLE) && job_valid && done_space && space_ok;
  assign accept = check.req_valid && check.req_ready;

  // Room for every word the check can write
  assign space_need = base + WORD_PTR_W'(tb_bits >> FILL_W) + WORD_PTR_W'(CB_WORDS_MAX) - read_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      space_ok <= 1'b0;
    end else begin
      space_ok <= (space_need <= WORD_PTR_W'(PAYLOAD_WORDS));
    end
  end

  // Step through the check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CHECK_IDLE;
    end else begin
      case (state)
        CHECK_IDLE:  if (accept) state <= CHECK_SETUP;
        CHECK_SETUP: state <= CHECK_PLACE;
        CHECK_PLACE: state <= CHECK_RUN;
        CHECK_RUN:   if (word_valid && word_last) state <= CHECK_FINAL;
        CHECK_FINAL: state <= CHECK_RESP;
        CHECK_RESP:  state <= CHECK_SETTLE;
        default:     state <= CHECK_IDLE;
      endcase
    end
  end

  // Latch the request
  always_ff @(posedge clk) begin
    if (accept) begin
      tag_q <= check.req_cb.tag;
      tb_check_q <= check.req_cb.check_tb_crc;
      tb_crc24_q <= check.req_cb.tb_crc24;
      issue_zc <= check.req_cb.zc;
      issue_kprime <= check.req_cb.kprime;
      issue_rotation <= check.req_rot;
      final_q <= check.req_final;
      syndrome_q <= check.req_syndrome_ok;
      iterations_q <= check.req_iterations;
      keep_bits <= check.req_cb.kprime - (check.req_cb.check_tb_crc ? '0 : KP_W'(CB_CRC_BITS));
      issue_split <= (mode == MODE_HALF) && (check.req_cb.zc > zc_t'(ZC_HALF_MAX));
    end
  end

  // Place the code block's kept bits behind the bits already committed
  always_ff @(posedge clk) begin
    if (state == CHECK_SETUP) begin
      end_bits    <= tb_bits + TB_BITS_W'(keep_bits);
      first_word  <= TB_WORD_W'(tb_bits >> FILL_W);
      write_limit <= job.words - TB_WORD_W'(tb_bits >> FILL_W);
      start_word  <= base + WORD_PTR_W'(tb_bits >> FILL_W);
      issue_fill  <= tb_bits[FILL_W-1:0];
    end
    if (state == CHECK_PLACE) begin
      end_index   <= CB_WORD_W'(TB_WORD_W'(end_bits >> FILL_W) - first_word);
      end_partial <= (end_bits[FILL_W-1:0] != '0);
      end_mask    <= ~({WORD_W{1'b1}} << end_bits[FILL_W-1:0]);
      if (write_limit > TB_WORD_W'(CB_WORDS_MAX)) begin
        write_index <= CB_WORD_W'(CB_WORDS_MAX);
      end else begin
        write_index <= CB_WORD_W'(write_limit);
      end
    end
  end

  assign issue_start = (state == CHECK_PLACE);

  // Transport-block word: the committed partial word goes into the first
  // word, and bits past the kept ones are cleared
  always_comb begin
    tb_word = word;
    if (word_index == '0) begin
      tb_word = tb_word | residue_commit;
    end
    if (word_index == end_index) begin
      tb_word = tb_word & end_mask;
    end
  end

  assign tb_input = (state == CHECK_FINAL) ? residue_spec : tb_word;
  assign tb_next  = tb_crc24_q ? tb24_next : tb16_next;

  sx_out_crc #(
      .POLY  (sx_crc_pkg::CRC24B_POLY),
      .LENGTH(sx_crc_pkg::CRC24B_LENGTH)
  ) u_cb_crc (
      .state(cb_crc),
      .data (word),
      .next (cb_next)
  );

  sx_out_crc #(
      .POLY  (sx_crc_pkg::CRC24A_POLY),
      .LENGTH(sx_crc_pkg::CRC24A_LENGTH)
  ) u_tb24_crc (
      .state(tb_spec),
      .data (tb_input),
      .next (tb24_next)
  );

  sx_out_crc #(
      .POLY  (CRC_W'(sx_crc_pkg::CRC16_POLY)),
      .LENGTH(sx_crc_pkg::CRC16_LENGTH)
  ) u_tb16_crc (
      .state(tb_spec),
      .data (tb_input),
      .next (tb16_next)
  );

  // Run both CRCs over the words
  always_ff @(posedge clk) begin
    if (state == CHECK_SETUP) begin
      cb_crc       <= '0;
      tb_spec      <= tb_commit;
      residue_spec <= '0;
    end else if (state == CHECK_RUN && word_valid) begin
      cb_crc <= cb_next;
      if (word_index < end_index) begin
        tb_spec <= tb_next;
      end
      if (word_index == end_index) begin
        residue_spec <= tb_word;
      end
    end
  end

  // A C = 1 block is checked with the transport-block CRC, partial word included
  always_ff @(posedge clk) begin
    if (state == CHECK_FINAL) begin
      tb_zero_q <= (tb_next == '0);
      crc_ok_q  <= tb_check_q ? (tb_next == '0) : (cb_crc == '0);
    end
  end

  // Write the full words of the transport block to the payload buffer
  always_comb begin
    payload_write = 1'b0;
    payload_word  = (PAYLOAD_ADDR_W + 1)'(start_word + WORD_PTR_W'(word_index));
    payload_data  = tb_word;
    if (state == CHECK_RUN) begin
      payload_write = word_valid && (word_index < end_index) && (word_index < write_index);
    end else if (state == CHECK_RESP) begin
      // Flush the last partial word when the job ends
      payload_word  = (PAYLOAD_ADDR_W + 1)'(start_word + WORD_PTR_W'(end_index));
      payload_data  = residue_spec;
      payload_write = keep && tag_q.last_cb && end_partial && (end_index < write_index);
    end
  end

  // Answer, and keep the bits when the CRC passed or decoding ends anyway
  assign check.resp_valid  = (state == CHECK_RESP);
  assign check.resp_crc_ok = crc_ok_q;
  assign keep              = crc_ok_q || final_q;
  assign pass              = crc_ok_q && syndrome_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tb_bits        <= '0;
      tb_commit      <= '0;
      residue_commit <= '0;
      base           <= '0;
      commit_word    <= '0;
      ok_bits        <= '0;
      failed         <= '0;
      iterations_max <= '0;
    end else if (state == CHECK_RESP && keep) begin
      if (tag_q.last_cb) begin
        tb_bits        <= '0;
        tb_commit      <= '0;
        residue_commit <= '0;
        base           <= base + job.span;
        commit_word    <= base + job.span;
        ok_bits        <= '0;
        failed         <= '0;
        iterations_max <= '0;
      end else begin
        tb_bits        <= end_bits;
        tb_commit      <= tb_spec;
        residue_commit <= residue_spec;
        commit_word    <= start_word + WORD_PTR_W'(end_index);
        if (pass && int'(tag_q.r) < CB_OK_W) begin
          ok_bits[tag_q.r] <= 1'b1;
        end
        failed <= failed + cb_t'(!pass);
        if (iterations_q > iterations_max) begin
          iterations_max <= iterations_q;
        end
      end
    end
  end

  // Close the job with its last code block
  always_comb begin
    done_entry            = '0;
    done_entry.tb_ok      = tb_zero_q;
    done_entry.failed     = failed + cb_t'(!pass);
    done_entry.iterations = (iterations_q > iterations_max) ? iterations_q : iterations_max;
    done_entry.cb_ok      = ok_bits;
    if (pass && int'(tag_q.r) < CB_OK_W) begin
      done_entry.cb_ok[tag_q.r] = 1'b1;
    end
  end

  assign done_push           = (state == CHECK_RESP) && keep && tag_q.last_cb;
  assign job_pop             = done_push;
  assign cb_event            = (state == CHECK_RESP) && keep;
  assign cb_event_handle     = tag_q.handle;
  assign cb_event_r          = tag_q.r;
  assign cb_event_ok         = pass;
  assign cb_event_iterations = iterations_q;

  assign drain_valid         = done_push;
  assign drain_handle        = job.handle;
  assign drain_epoch         = job.epoch;

endmodule
