// Job queue: handle ring, descriptor store and calculator feed

module sx_front_queue
  import sx_pkg::*;
  import sx_front_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Push from the registers
    input  logic                       push,
    input  job_desc_t                  push_desc,
    input  logic        [OFFSET_W-1:0] push_offset,
    output handle_t                    push_handle,
    output logic        [  HANDLE_W:0] outstanding,
    output logic                       full,
    input  logic                       abort_pending,
    // Epoch manager
    input  logic                       abort_valid,
    input  logic                       cancel_active,
    input  array_mode_e                mode,
    output logic                       queue_empty,
    // Calculator
    output logic                       calc_in_valid,
    input  logic                       calc_in_ready,
    output job_t                       calc_in_job,
    input  logic                       calc_out_valid,
    output logic                       calc_out_ready,
    input  job_t                       calc_out_job,
    // Computed records to the job table
    output logic                       record_write,
    output job_t                       record,
    // Head of the jobs not yet dispatched
    output logic                       head_valid,
    input  logic                       head_ready,
    output start_info_t                head,
    output logic                       head_cancel,
    // Dispatch decisions
    input  logic                       dispatch_valid,
    input  handle_t                    dispatch_handle,
    // Freeing handles
    input  logic        [    JOBS-1:0] final_state,
    input  logic        [    JOBS-1:0] taken_all
);

  localparam int DESC_W = $bits(job_desc_t) + OFFSET_W;
  localparam int HEAD_DEPTH = 4;

  handle_t                                tail;
  handle_t                                feed;
  logic        [              HANDLE_W:0] to_feed;
  logic        [                JOBS-1:0] free;
  logic        [                JOBS-1:0] in_use;
  logic        [                JOBS-1:0] waiting;
  logic        [                JOBS-1:0] cancel;
  logic        [                JOBS-1:0] no_start;
  logic                                   read;
  logic                                   read_pending;
  logic                                   hold_valid;
  logic        [              DESC_W-1:0] read_data;
  logic                                   head_in_ready;
  start_info_t                            head_in;
  logic        [$clog2(HEAD_DEPTH+1)-1:0] head_count;

  // A push takes the next handle in order once that handle is free again
  assign full        = in_use[tail];
  assign push_handle = tail;

  always_ff @(posedge clk) begin
    if (!rst_n) tail <= '0;
    else if (push) tail <= tail + 1'b1;
  end

  // Free a handle once its job is final and every consumer took its record.
  // Rejected and cancelled jobs end before the decoded jobs ahead of them, so
  // handles are freed in any order.
  assign free = in_use & final_state & taken_all;

  always_comb begin
    outstanding = '0;
    for (int h = 0; h < JOBS; h++) outstanding = outstanding + (HANDLE_W + 1)'(in_use[h]);
  end

  // Entry flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use   <= '0;
      waiting  <= '0;
      cancel   <= '0;
      no_start <= '0;
    end else begin
      for (int h = 0; h < JOBS; h++) begin
        if (push && (tail == HANDLE_W'(h))) begin
          in_use[h]   <= 1'b1;
          waiting[h]  <= 1'b1;
          cancel[h]   <= abort_pending || abort_valid || cancel_active;
          no_start[h] <= 1'b0;
        end else begin
          if (free[h]) in_use[h] <= 1'b0;
          if (dispatch_valid && (dispatch_handle == HANDLE_W'(h))) waiting[h] <= 1'b0;
          if (abort_valid && waiting[h]) cancel[h] <= 1'b1;
          if (record_write && (record.handle == HANDLE_W'(h))) begin
            no_start[h] <= (record.reject != REJ_NONE);
          end
        end
      end
    end
  end

  // Nothing queued could start
  always_ff @(posedge clk) begin
    if (!rst_n) queue_empty <= 1'b1;
    else
      queue_empty <= cancel_active || (mode == MODE_FAILED) || !(|(waiting & ~cancel & ~no_start));
  end

  // Descriptor store, read in push order for the calculator
  sx_ram_1r1w #(
      .DEPTH(JOBS),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk    (clk),
      .rd_en  (read),
      .rd_addr(feed),
      .rd_data(read_data),
      .wr_en  (push),
      .wr_addr(tail),
      .wr_data({push_desc, push_offset})
  );

  assign read = (to_feed != '0) && !read_pending && !hold_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed         <= '0;
      to_feed      <= '0;
      read_pending <= 1'b0;
      hold_valid   <= 1'b0;
    end else begin
      if (read) feed <= feed + 1'b1;
      to_feed <= to_feed + (HANDLE_W + 1)'(push) - (HANDLE_W + 1)'(read);
      read_pending <= read;
      if (read_pending) hold_valid <= 1'b1;
      else if (calc_in_ready) hold_valid <= 1'b0;
    end
  end

  // Hold the read until the calculator takes it
  always_ff @(posedge clk) begin
    if (read_pending) begin
      calc_in_job        <= '0;
      calc_in_job.desc   <= read_data[DESC_W-1:OFFSET_W];
      calc_in_job.offset <= read_data[OFFSET_W-1:0];
      calc_in_job.handle <= feed - 1'b1;
    end
  end

  assign calc_in_valid  = hold_valid;

  // Computed records go to the job table and, in order, to the head FIFO
  assign calc_out_ready = head_in_ready;
  assign record_write   = calc_out_valid && calc_out_ready;
  assign record         = calc_out_job;

  always_comb begin
    head_in          = '0;
    head_in.handle   = calc_out_job.handle;
    head_in.reject   = calc_out_job.reject;
    head_in.slot     = calc_out_job.desc.slot;
    head_in.new_data = calc_out_job.desc.new_data;
    head_in.bg       = calc_out_job.desc.bg;
    head_in.zc       = calc_out_job.zc;
    head_in.c        = calc_out_job.c;
  end

  sx_fifo #(
      .WIDTH($bits(start_info_t)),
      .DEPTH(HEAD_DEPTH)
  ) u_head_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (calc_out_valid),
      .in_ready (head_in_ready),
      .in_data  (head_in),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .count    (head_count)
  );

  assign head_cancel = cancel[head.handle];

  // Head FIFO occupancy is not needed
  logic unused;
  assign unused = ^head_count;

endmodule
