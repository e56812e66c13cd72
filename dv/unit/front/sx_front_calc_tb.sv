// Parameter calculator testbench

module sx_front_calc_tb;
  import sx_pkg::*;

  localparam int WATCHDOG = 2000000;
  localparam int JOBS_MAX = 8192;

  logic      clk = 1'b0;
  logic      rst_n;
  logic      in_valid;
  logic      in_ready;
  job_t      in_job;
  logic      out_valid;
  logic      out_ready;
  job_t      out_job;

  job_desc_t descs          [JOBS_MAX];
  int        job_count;
  int        sent;
  int        received;
  int        stall;
  longint    cycle;
  longint    sent_cycle     [JOBS_MAX];
  longint    latency_min;
  longint    latency_max;
  longint    interval_min;
  longint    interval_max;
  longint    last_out_cycle;
  int        result_file;

  always #1 clk = ~clk;

  sx_front_calc dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_job   (in_job),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_job  (out_job)
  );

  // Load the descriptors: tbs bg rv new_data lbrm g qm nl tbs_lbrm slot max_iter tag
  task automatic load_descriptors(string path);
    int file;
    int fields[12];
    int count;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "calc_tb: cannot open %s", path);
    job_count = 0;
    while (!$feof(
        file
    ) && job_count < JOBS_MAX) begin
      count = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d %d %d\n",
          fields[0],
          fields[1],
          fields[2],
          fields[3],
          fields[4],
          fields[5],
          fields[6],
          fields[7],
          fields[8],
          fields[9],
          fields[10],
          fields[11]
      );
      if (count != 12) break;
      descs[job_count].tbs      = TBS_W'(fields[0]);
      descs[job_count].bg       = bg_e'(fields[1]);
      descs[job_count].rv       = RV_W'(fields[2]);
      descs[job_count].new_data = fields[3][0];
      descs[job_count].lbrm     = fields[4][0];
      descs[job_count].g        = G_W'(fields[5]);
      descs[job_count].qm       = QM_W'(fields[6]);
      descs[job_count].nl       = NL_W'(fields[7]);
      descs[job_count].tbs_lbrm = G_W'(fields[8]);
      descs[job_count].slot     = SLOT_W'(fields[9]);
      descs[job_count].max_iter = ITER_W'(fields[10]);
      descs[job_count].host_tag = HOST_TAG_W'(fields[11]);
      job_count++;
    end
    $fclose(file);
    $display("calc_tb: %0d descriptors from %s", job_count, path);
  endtask

  // Feed jobs, with random gaps when stalling
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      sent     <= 0;
    end else begin
      if (in_valid && in_ready) begin
        sent_cycle[sent] = cycle;
        sent <= sent + 1;
      end
      if (!in_valid || in_ready) begin
        automatic int next = sent + int'(in_valid && in_ready);
        in_valid <= (next < job_count) && (stall == 0 || $urandom_range(99) < 50);
        in_job   <= '0;
        if (next < job_count) begin
          in_job.desc   <= descs[next];
          in_job.handle <= HANDLE_W'(next);
          in_job.offset <= OFFSET_W'(next);
        end
      end
    end
  end

  // Collect results and timing
  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
      received  <= 0;
    end else begin
      out_ready <= (stall == 0) || ($urandom_range(99) < 40);
      if (out_valid && out_ready) begin
        longint latency;
        latency = cycle - sent_cycle[received];
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        if (received > 0) begin
          if (cycle - last_out_cycle < interval_min) interval_min = cycle - last_out_cycle;
          if (cycle - last_out_cycle > interval_max) interval_max = cycle - last_out_cycle;
        end
        last_out_cycle = cycle;
        if (out_job.handle != HANDLE_W'(received) || out_job.offset != OFFSET_W'(received)
            || out_job.desc != descs[received]) begin
          $display("calc_tb: job %0d came out with the wrong identity", received);
        end
        $fdisplay(
            result_file,
            "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            received, latency, out_job.reject, out_job.tb_crc24, out_job.c, out_job.kprime,
            out_job.zc, out_job.ils, out_job.zc_exp, out_job.filler, out_job.ncb, out_job.ncb_eff,
            out_job.k0, out_job.e_low, out_job.e_high, out_job.r_high, out_job.row_len_low,
            out_job.row_len_high, out_job.cover_low.full, out_job.cover_low.first_col,
            out_job.cover_low.last_col, out_job.cover_high.full, out_job.cover_high.first_col,
            out_job.cover_high.last_col);
        received <= received + 1;
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    string descs_path;
    string results_path;
    if (!$value$plusargs("descs=%s", descs_path)) $fatal(1, "calc_tb: +descs= missing");
    if (!$value$plusargs("results=%s", results_path)) $fatal(1, "calc_tb: +results= missing");
    if (!$value$plusargs("stall=%d", stall)) stall = 0;
    load_descriptors(descs_path);
    result_file = $fopen(results_path, "w");
    latency_min = 64'h7fffffff;
    latency_max = 0;
    interval_min = 64'h7fffffff;
    interval_max = 0;
    cycle = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (received < job_count && cycle < WATCHDOG) @(posedge clk);
    $fclose(result_file);
    if (received < job_count) begin
      $display("calc_tb: watchdog after %0d cycles, %0d of %0d jobs", cycle, received, job_count);
      $display("FAIL calc_watchdog");
    end else begin
      $display("calc_tb: %0d jobs in %0d cycles", received, cycle);
      $display("calc_tb: latency %0d to %0d cycles, interval %0d to %0d cycles", latency_min,
               latency_max, interval_min, interval_max);
      $display("TIMING latency_min=%0d latency_max=%0d interval_min=%0d interval_max=%0d",
               latency_min, latency_max, interval_min, interval_max);
    end
    $finish;
  end

endmodule
