// Rate recovery setup proof harness

module sx_raterec_setup_formal
  import sx_pkg::*;
  import sx_raterec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      in_valid,
    input walk_job_t in_job
);

  // Largest Ncb, lifting size and row of the proof, the row in multiples
  // of Ncb'
  localparam int NCB_LIMIT = 192;
  localparam int ZC_LIMIT = 8;
  localparam int ROW_WRAPS = 16;
  localparam int WIDE_W = E_W + 1;

  logic                   started_q = 1'b0;
  logic                   in_ready;
  logic                   out_valid;
  walk_ctx_t              out_ctx;
  logic      [QM_MAX-1:0] out_rows;
  walk_job_t              job_q;
  walk_job_t              job_given;
  pos_t                   fill_start;
  pos_t                   fill_end;
  pos_t                   ncb_eff;
  pos_t                   start_rank;
  logic                   fillers_below;

  sx_raterec_setup u_setup (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_job   (job_given),
      .out_valid(out_valid),
      .out_ctx  (out_ctx),
      .out_rows (out_rows)
  );

  // Count the positions below x that are not fillers
  function automatic pos_t kept_below(walk_job_t job_in, pos_t x);
    pos_t first;
    pos_t cut;
    first = pos_t'(job_in.kprime) - pos_t'({job_in.zc, 1'b0});
    cut   = '0;
    if (x > first) begin
      cut = ((x - first) > pos_t'(job_in.filler)) ? pos_t'(job_in.filler) : (x - first);
    end
    return x - cut;
  endfunction

  // Give the setup the front end's Ncb', and keep the job it took
  always_comb begin
    job_given         = in_job;
    job_given.ncb_eff = kept_below(in_job, in_job.ncb);
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      job_q <= job_given;
    end
  end

  // Place the filler range and the first rank as the walk defines them
  assign fill_start = pos_t'(job_q.kprime) - pos_t'({job_q.zc, 1'b0});
  assign fill_end = fill_start + pos_t'(job_q.filler);
  assign fillers_below = (job_q.filler != '0) && (fill_start < job_q.ncb);
  assign ncb_eff = job_q.ncb_eff;
  assign start_rank = (kept_below(job_q, job_q.k0) == ncb_eff) ? '0 : kept_below(job_q, job_q.k0);

  // Test whether a row's start lies one row length past the row before it,
  // modulo Ncb'
  function automatic logic follows(walk_t earlier, walk_t later, logic [E_W-1:0] row_len);
    logic [WIDE_W-1:0] gap;
    logic              multiple;
    gap = WIDE_W'(earlier.pos) + WIDE_W'(row_len) - WIDE_W'(later.pos);
    multiple = 1'b0;
    for (int wraps = 0; wraps <= ROW_WRAPS; wraps++) begin
      if (gap == WIDE_W'(wraps) * WIDE_W'(ncb_eff)) begin
        multiple = 1'b1;
      end
    end
    return multiple && (WIDE_W'(earlier.pos) + WIDE_W'(row_len) >= WIDE_W'(later.pos));
  endfunction

  // Start the trace in reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The front end gives a job at least one non-filler position below Ncb, a
  // start below Ncb and a filler range that starts at or above zero
  walk_job_t job_held_q;

  always_ff @(posedge clk) begin
    job_held_q <= in_job;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (in_job == job_held_q);
    end
    assume ((in_job.zc >= ZC_W'(2)) && (in_job.zc <= ZC_W'(ZC_LIMIT)));
    assume (in_job.kprime >= KP_W'({in_job.zc, 1'b0}));
    assume ((in_job.ncb != '0) && (in_job.ncb <= pos_t'(NCB_LIMIT)));
    assume (in_job.kprime + in_job.filler <= KP_W'(NCB_LIMIT));
    assume (in_job.k0 < in_job.ncb);
    assume (job_given.ncb_eff != '0);
    assume ((in_job.row_len_low != '0) &&
            (in_job.row_len_low < E_W'(ROW_WRAPS) * E_W'(job_given.ncb_eff)));
    assume ((in_job.row_len_high != '0) &&
            (in_job.row_len_high < E_W'(ROW_WRAPS) * E_W'(job_given.ncb_eff)));
  end

  // Every row of both E sets starts at the rank of k0 plus its row number
  // times the row length, modulo Ncb', and has the rest of Ncb' as room. The
  // rank map places the fillers that lie below Ncb.
  logic map_ok;
  logic first_ok;
  logic room_ok;
  logic rows_ok;

  always_comb begin
    map_ok = (out_ctx.ncb_eff == ncb_eff) && (out_ctx.map.ncb == job_q.ncb) &&
        (out_ctx.map.fill_start == (fillers_below ? fill_start : job_q.ncb)) &&
        (out_ctx.map.fill_end == (fillers_below ? fill_end : job_q.ncb)) &&
        (out_ctx.map.shift == (fillers_below ? pos_t'(job_q.filler) : '0)) &&
        (out_ctx.r_high == job_q.r_high);
    first_ok = 1'b1;
    room_ok = 1'b1;
    rows_ok = 1'b1;
    for (int set = 0; set < E_SETS; set++) begin
      if (out_ctx.start[set][0].pos != start_rank) begin
        first_ok = 1'b0;
      end
      for (int row = 0; row < QM_MAX; row++) begin
        if ((out_ctx.start[set][row].pos >= ncb_eff) ||
            (out_ctx.start[set][row].room != ncb_eff - out_ctx.start[set][row].pos)) begin
          room_ok = 1'b0;
        end
      end
      for (int row = 0; row + 1 < QM_MAX; row++) begin
        if (!follows(
                out_ctx.start[set][row],
                out_ctx.start[set][row+1],
                (set == 0) ? job_q.row_len_low : job_q.row_len_high
            )) begin
          rows_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && out_valid) begin
      a_setup_map : assert (map_ok);
      a_setup_first : assert (first_ok);
      a_setup_room : assert (room_ok);
      a_setup_rows : assert (rows_ok);
    end
  end

endmodule
