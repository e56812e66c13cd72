// Output sender layout part

module sx_out_sender_part
  import sx_pkg::*;
  import sx_out_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Job queue heads
    input  logic                           job_valid,
    input  send_job_t                      job,
    input  job_errors_t                    job_errors,
    output logic                           job_pop,
    input  logic                           done_valid,
    input  job_done_t                      done,
    output logic                           done_pop,
    input  logic                           message_valid,
    input  message_t                       message,
    output logic                           message_pop,
    // Payload writes and the committed end
    input  logic                           payload_write,
    input  logic        [PAYLOAD_ADDR_W:0] payload_word,
    input  logic        [      WORD_W-1:0] payload_wdata,
    input  logic        [  WORD_PTR_W-1:0] commit_word,
    output logic        [  WORD_PTR_W-1:0] read_word,
    // Result stream
    output logic                           res_tvalid,
    input  logic                           res_tready,
    output logic        [   RES_BUS_W-1:0] res_tdata,
    output logic                           res_tlast,
    // Trailer report
    output logic                           sent_valid,
    output handle_t                        sent_handle,
    output logic                           sent_tb_ok,
    output job_errors_t                    sent_errors
);

  logic                                  payload_read;
  logic [PAYLOAD_ADDR_W-1:0]             payload_addr;
  logic [               1:0][WORD_W-1:0] payload_rdata;

  sx_axis_if #(.DATA_W(RES_BUS_W)) res ();

  assign res_tvalid = res.tvalid;
  assign res.tready = res_tready;
  assign res_tdata  = res.tdata;
  assign res_tlast  = res.tlast;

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
      .job_valid    (job_valid),
      .job          (job),
      .job_errors   (job_errors),
      .job_pop      (job_pop),
      .done_valid   (done_valid),
      .done         (done),
      .done_pop     (done_pop),
      .message_valid(message_valid),
      .message      (message),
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

endmodule
