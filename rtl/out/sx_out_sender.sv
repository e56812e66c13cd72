// Result and message packets

module sx_out_sender
  import sx_pkg::*;
  import sx_out_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    // Jobs in order, their results and the epoch messages
    input  logic                                              job_valid,
    input  send_job_t                                         job,
    input  job_errors_t                                       job_errors,
    output logic                                              job_pop,
    input  logic                                              done_valid,
    input  job_done_t                                         done,
    output logic                                              done_pop,
    input  logic                                              message_valid,
    input  message_t                                          message,
    output logic                                              message_pop,
    // Payload buffer
    input  logic             [    WORD_PTR_W-1:0]             commit_word,
    output logic             [    WORD_PTR_W-1:0]             read_word,
    output logic                                              payload_read,
    output logic             [PAYLOAD_ADDR_W-1:0]             payload_addr,
    input  logic             [               1:0][WORD_W-1:0] payload_data,
    // Result stream and the trailer report
           sx_axis_if.source                                  res,
    output logic                                              sent_valid,
    output handle_t                                           sent_handle,
    output logic                                              sent_tb_ok,
    output job_errors_t                                       sent_errors
);

  localparam int BEAT_W = RES_BUS_W;
  localparam int COUNT_W = $clog2(OUT_QUEUE_DEPTH + 1);
  localparam int HALF_EPOCHS = 128;

  typedef enum logic [1:0] {
    SEND_IDLE    = 2'd0,
    SEND_PAYLOAD = 2'd1,
    SEND_TRAILER = 2'd2
  } send_state_e;

  typedef enum logic [1:0] {
    BEAT_FIXED   = 2'd0,
    BEAT_PAYLOAD = 2'd1
  } beat_kind_e;

  typedef struct packed {
    logic              trailer;
    handle_t           handle;
    logic              last;
    logic [BEAT_W-1:0] data;
  } out_entry_t;

  send_state_e                  state;
  logic        [SEQUENCE_W-1:0] sequence_out;
  logic        [BEAT_PTR_W-1:0] read_beat;
  logic        [ TB_BEAT_W-1:0] beats_left;
  logic        [    BEAT_W-1:0] last_mask;
  logic                         uncovered;
  epoch_t                       uncovered_epoch;
  epoch_t                       oldest;

  // Decision and its registered beat
  logic                         credit;
  logic                         message_due;
  epoch_t                       epoch_gap;
  logic                         cancel_ahead;
  logic                         held;
  logic                         send_message;
  logic                         send_header;
  logic                         send_payload;
  logic                         send_trailer;
  logic                         payload_ready;
  logic        [WORD_PTR_W-1:0] committed_ahead;

  logic                         stage_valid;
  beat_kind_e                   stage_kind;
  out_entry_t                   stage_entry;
  logic                         stage_masked;

  logic                         out_push;
  out_entry_t                   out_in;
  out_entry_t                   out_head;
  logic                         out_valid;
  logic        [   COUNT_W-1:0] out_count;
  logic                         unused_out_ready;

  logic        [    BEAT_W-1:0] header_beat;
  logic        [    BEAT_W-1:0] trailer_beat;
  logic        [    BEAT_W-1:0] message_beat;

  // Keep one beat of room for the beat in the stage
  assign credit = (out_count + COUNT_W'(stage_valid)) < COUNT_W'(OUT_QUEUE_DEPTH);

  // A message goes after the jobs queued before it. A cancelled job carries
  // the epoch that opens after its abort, so it waits until the abort message
  // of the epochs before that one has gone. A job that ends as array failed
  // waits while a decoded result still lacks its commit or abort. A held job
  // lets the next message go ahead of its position.
  assign epoch_gap = job.epoch - oldest;
  assign cancel_ahead = (epoch_gap != '0) && (epoch_gap < epoch_t'(HALF_EPOCHS));
  assign message_due = message_valid && (message.position == sequence_out);
  assign held = job_valid && (((job.outcome == OUTCOME_CANCELLED) && cancel_ahead) ||
                              ((job.outcome == OUTCOME_ARRAY_FAILED) && uncovered));

  assign read_word = {read_beat, 1'b0};
  assign committed_ahead = commit_word - read_word;
  assign payload_ready   = (committed_ahead >= WORD_PTR_W'(2)) &&
      (committed_ahead <= WORD_PTR_W'(PAYLOAD_WORDS));

  always_comb begin
    send_message = 1'b0;
    send_header  = 1'b0;
    send_payload = 1'b0;
    send_trailer = 1'b0;
    if (credit) begin
      case (state)
        SEND_IDLE: begin
          if (message_due || (held && message_valid)) begin
            send_message = 1'b1;
          end else if (job_valid && !held) begin
            send_header = 1'b1;
          end
        end
        SEND_PAYLOAD: send_payload = payload_ready;
        default: send_trailer = !job.decode || done_valid;
      endcase
    end
  end

  assign message_pop  = send_message;
  assign job_pop      = send_trailer;
  assign done_pop     = send_trailer && job.decode;
  assign payload_read = send_payload;
  assign payload_addr = read_beat[PAYLOAD_ADDR_W-1:0];

  // Walk each packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= SEND_IDLE;
      sequence_out <= '0;
      read_beat    <= '0;
      beats_left   <= '0;
    end else begin
      case (state)
        SEND_IDLE: begin
          if (send_header) begin
            state      <= job.decode ? SEND_PAYLOAD : SEND_TRAILER;
            beats_left <= job.beats;
          end
        end
        SEND_PAYLOAD: begin
          if (send_payload) begin
            read_beat  <= read_beat + 1'b1;
            beats_left <= beats_left - 1'b1;
            if (beats_left == TB_BEAT_W'(1)) begin
              state <= SEND_TRAILER;
            end
          end
        end
        default: begin
          if (send_trailer) begin
            state        <= SEND_IDLE;
            sequence_out <= sequence_out + 1'b1;
          end
        end
      endcase
    end
  end

  // Clear the bits past the transport block in its last beat
  always_ff @(posedge clk) begin
    if (send_header) begin
      last_mask <= {BEAT_W{1'b1}} >> (8'hff - 8'(job.tbs - 1'b1));
    end
  end

  // Track the oldest uncommitted epoch and the last decoded result's epoch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uncovered       <= 1'b0;
      uncovered_epoch <= '0;
      oldest          <= '0;
    end else if (send_message) begin
      oldest <= message.epoch + 1'b1;
      if (message.is_abort || (message.epoch - uncovered_epoch < epoch_t'(HALF_EPOCHS))) begin
        uncovered <= 1'b0;
      end
    end else if (send_header && job.decode) begin
      uncovered       <= 1'b1;
      uncovered_epoch <= job.epoch;
    end
  end

  // Build the fixed beats
  always_comb begin
    header_beat           = '0;
    header_beat[3:0]      = PKT_RESULT;
    header_beat[12:8]     = job.handle;
    header_beat[23:16]    = job.epoch;
    header_beat[47:32]    = job.tag;
    header_beat[55:48]    = job.slot;
    header_beat[84:64]    = job.decode ? job.tbs : '0;

    trailer_beat          = '0;
    trailer_beat[1:0]     = job.outcome;
    trailer_beat[7:4]     = job.reject;
    trailer_beat[8]       = job_errors.length_short;
    trailer_beat[9]       = job_errors.length_long;
    trailer_beat[10]      = job_errors.sb_read_error;
    trailer_beat[11]      = job_errors.sb_write_error;
    trailer_beat[12]      = job_errors.array_failed || (job.outcome == OUTCOME_ARRAY_FAILED);
    trailer_beat[255:224] = 32'(job.epoch);
    if (job.decode) begin
      trailer_beat[16]     = done.tb_ok;
      trailer_beat[39:32]  = job.c;
      trailer_beat[47:40]  = done.failed;
      trailer_beat[53:48]  = done.iterations;
      trailer_beat[223:64] = done.cb_ok;
    end

    message_beat        = '0;
    message_beat[3:0]   = message.is_abort ? PKT_ABORT : PKT_COMMIT;
    message_beat[23:16] = message.epoch;
    if (message.is_abort) begin
      message_beat[39:32] = oldest;
    end
  end

  // Register the beat; payload data arrives from the buffer a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= send_message || send_header || send_payload || send_trailer;
    end
  end

  always_ff @(posedge clk) begin
    stage_kind          <= send_payload ? BEAT_PAYLOAD : BEAT_FIXED;
    stage_masked        <= send_payload && (beats_left == TB_BEAT_W'(1));
    stage_entry.trailer <= send_trailer;
    stage_entry.handle  <= job.handle;
    stage_entry.last    <= send_message || send_trailer;
    if (send_message) begin
      stage_entry.data <= message_beat;
    end else if (send_header) begin
      stage_entry.data <= header_beat;
    end else begin
      stage_entry.data <= trailer_beat;
    end
  end

  always_comb begin
    out_in = stage_entry;
    if (stage_kind == BEAT_PAYLOAD) begin
      out_in.data = {payload_data[1], payload_data[0]};
      if (stage_masked) begin
        out_in.data = out_in.data & last_mask;
      end
    end
  end

  assign out_push = stage_valid;

  sx_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_QUEUE_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (unused_out_ready),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(res.tready),
      .out_data (out_head),
      .count    (out_count)
  );

  assign res.tvalid = out_valid;
  assign res.tlast  = out_head.last;

  // Drive the stream bit by bit, which leaves a wider default instance of
  // the interface with its upper bits open when the unit is linted alone
  for (genvar i = 0; i < BEAT_W; i++) begin : g_data
    assign res.tdata[i] = out_head.data[i];
  end

  // Report each trailer as it leaves
  assign sent_valid  = out_valid && res.tready && out_head.trailer;
  assign sent_handle = out_head.handle;
  assign sent_tb_ok  = out_head.data[16];

  always_comb begin
    sent_errors                = '0;
    sent_errors.length_short   = out_head.data[8];
    sent_errors.length_long    = out_head.data[9];
    sent_errors.sb_read_error  = out_head.data[10];
    sent_errors.sb_write_error = out_head.data[11];
    sent_errors.array_failed   = out_head.data[12];
  end

endmodule
