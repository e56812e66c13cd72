// Rate recovery setup proof harness

module sx_raterec_setup_formal
  import sx_pkg::*;
  import sx_raterec_pkg::*;
#(
    parameter int ZC_LIMIT  = ZC_MAX,
    parameter int K_LIMIT   = BG1_KB * ZC_MAX,
    parameter int NCB_LIMIT = NCB_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic      in_valid,
    input walk_job_t in_job
);

  // Setup states, in the order of setup_state_e
  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] BOUNDS = 3'd1;
  localparam logic [2:0] LIMITS = 3'd2;
  localparam logic [2:0] START = 3'd3;
  localparam logic [2:0] STEP = 3'd4;
  localparam logic [2:0] MODULO = 3'd5;
  localparam logic [2:0] ROWS = 3'd6;
  localparam logic [2:0] DONE = 3'd7;

  // Rows that the setup walks, with its two cycles of pipeline
  localparam int WALK_ROWS = QM_MAX + 3;
  localparam int WIDE_W = E_W + 1;

  logic                            started_q = 1'b0;
  logic                            in_ready;
  logic                            out_valid;
  walk_ctx_t                       out_ctx;
  logic      [QM_MAX-1:0]          out_rows;
  walk_job_t                       job_given;
  walk_job_t                       job_q;
  logic      [       2:0]          state;
  pos_t                            fill_start;
  pos_t                            fill_end;
  pos_t                            ncb_eff;
  pos_t                            k0_rank;
  pos_t                            start_rank;
  logic                            fillers_below;
  logic      [E_SETS-1:0][E_W-1:0] row_len;
  pos_t      [E_SETS-1:0]          row_step;
  logic      [QM_MAX-1:0]          rows_before;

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

  assign state = 3'(u_setup.state);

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
  assign k0_rank = kept_below(job_q, job_q.k0);
  assign start_rank = (k0_rank == ncb_eff) ? '0 : k0_rank;
  assign row_len[0] = job_q.row_len_low;
  assign row_len[1] = job_q.row_len_high;

  // Advance a rank by a step below Ncb', modulo Ncb'. The row step is the
  // row length modulo Ncb', one subtraction for rows shorter than 2 Ncb'.
  function automatic pos_t next_walk(pos_t rank, pos_t step);
    logic [NCB_W:0] next;
    next = (NCB_W + 1)'(rank) + (NCB_W + 1)'(step);
    return (next >= (NCB_W + 1)'(ncb_eff)) ? pos_t'(next - (NCB_W + 1)'(ncb_eff)) : pos_t'(next);
  endfunction

  always_comb begin
    for (int set = 0; set < E_SETS; set++) begin
      row_step[set] = (row_len[set] >= E_W'(ncb_eff)) ? pos_t'(row_len[set] - E_W'(ncb_eff)) :
          pos_t'(row_len[set]);
    end
  end

  // Rows written before this cycle of the row walk
  always_comb begin
    rows_before = '0;
    for (int row = 0; row < QM_MAX; row++) begin
      if ((row == 0) || (32'(u_setup.row_count) >= 32'(row + 3))) begin
        rows_before[row] = 1'b1;
      end
    end
  end

  // Start the trace in reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The front end gives a job a lifting size, a filler range below K, a start
  // below Ncb and at least one non-filler position below Ncb. Rows shorter
  // than 2 Ncb' keep the setup on its one-subtraction row step.
  function automatic logic legal(walk_job_t job_in);
    return (job_in.zc >= ZC_W'(2)) && (job_in.zc <= ZC_W'(ZC_LIMIT)) &&
        (job_in.kprime >= KP_W'({job_in.zc, 1'b0})) &&
        ((job_in.kprime + job_in.filler) <= KP_W'(K_LIMIT)) && (job_in.ncb != '0) &&
        (job_in.ncb <= pos_t'(NCB_LIMIT)) && (job_in.k0 < job_in.ncb) &&
        (job_in.ncb_eff == kept_below(job_in, job_in.ncb)) && (job_in.ncb_eff != '0) &&
        (job_in.row_len_low != '0) && (job_in.row_len_low < E_W'({job_in.ncb_eff, 1'b0})) &&
        (job_in.row_len_high != '0) && (job_in.row_len_high < E_W'({job_in.ncb_eff, 1'b0}));
  endfunction

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (legal(job_given));
    if (state != IDLE) begin
      assume (legal(job_q));
    end
  end

  // Rows already written start one row length after the row before them
  logic rows_written_ok;

  always_comb begin
    rows_written_ok = 1'b1;
    for (int set = 0; set < E_SETS; set++) begin
      if (out_ctx.start[set][0].pos != start_rank) begin
        rows_written_ok = 1'b0;
      end
      for (int row = 0; row < QM_MAX; row++) begin
        if (((state == DONE) || rows_before[row]) &&
            ((out_ctx.start[set][row].pos >= ncb_eff) ||
             (out_ctx.start[set][row].room != ncb_eff - out_ctx.start[set][row].pos) ||
             ((row > 0) && (out_ctx.start[set][row].pos !=
                            next_walk(
                out_ctx.start[set][row-1].pos, row_step[set]
            ))))) begin
          rows_written_ok = 1'b0;
        end
      end
    end
  end

  // Link the walk registers to the last row written
  logic walk_ok;

  always_comb begin
    int count;
    count   = 32'(u_setup.row_count);
    walk_ok = (count <= QM_MAX + 2);
    for (int set = 0; set < E_SETS; set++) begin
      walk_ok = walk_ok && (u_setup.rank[set] < ncb_eff);
      if (count == 0) begin
        walk_ok = walk_ok && (u_setup.rank[set] == start_rank);
      end else begin
        walk_ok = walk_ok && (u_setup.a_rank[set] < ncb_eff) &&
            (u_setup.rank[set] == next_walk(u_setup.a_rank[set], row_step[set])) &&
            (32'(u_setup.a_row) == ((count - 1) % QM_MAX));
      end
      if (count == 1) begin
        walk_ok = walk_ok && (u_setup.a_rank[set] == start_rank);
      end
      if (count >= 2) begin
        walk_ok = walk_ok && (u_setup.b_rank[set] < ncb_eff) &&
            (u_setup.a_rank[set] == next_walk(u_setup.b_rank[set], row_step[set])) &&
            (32'(u_setup.b_row) == ((count - 2) % QM_MAX));
      end
      if (count == 2) begin
        walk_ok = walk_ok && (u_setup.b_rank[set] == start_rank);
      end
      if ((count >= 3) && (count <= QM_MAX + 1)) begin
        walk_ok = walk_ok &&
            (u_setup.b_rank[set] == next_walk(out_ctx.start[set][count-3].pos, row_step[set]));
      end
    end
    walk_ok = walk_ok && (u_setup.a_valid == ((count != 0) && (count <= QM_MAX))) &&
        (u_setup.b_valid == ((count >= 2) && (count <= QM_MAX + 1))) && (out_rows == rows_before);
  end

  // Keep the setup's own copies in step with the job and the walk, so that
  // k-induction needs no long trace
  always_comb begin
    if (rst_n && started_q && (state != IDLE)) begin
      a_held_job :
      assert ((u_setup.ncb == job_q.ncb) && (u_setup.ncb_eff == ncb_eff) &&
              (u_setup.k0 == job_q.k0) && (u_setup.kprime == pos_t'(job_q.kprime)) &&
              (u_setup.twice_zc == pos_t'({job_q.zc, 1'b0})) &&
              (u_setup.filler == pos_t'(job_q.filler)) && (u_setup.row_len[0] == row_len[0]) &&
              (u_setup.row_len[1] == row_len[1]) && (out_ctx.r_high == job_q.r_high));
    end
    if (rst_n && started_q && (state >= LIMITS)) begin
      a_held_fill_start : assert (u_setup.fill_start == fill_start);
    end
    if (rst_n && started_q && (state >= START)) begin
      a_held_fill_end :
      assert ((u_setup.fill_end == fill_end) && (u_setup.has_break == fillers_below));
    end
    if (rst_n && started_q && (state == STEP)) begin
      a_held_k0_rank : assert (u_setup.rank0 == k0_rank);
    end
    if (rst_n && started_q && (state >= BOUNDS) && (state <= MODULO)) begin
      a_held_no_rows : assert (out_rows == '0);
    end
    if (rst_n && started_q && (state >= MODULO)) begin
      a_held_start : assert ((u_setup.rank0 == start_rank) && (u_setup.need_div == '0));
      a_held_step : assert (u_setup.step == row_step);
    end
    if (rst_n && started_q && (state != ROWS)) begin
      a_held_idle_walk :
      assert (!u_setup.a_valid && !u_setup.b_valid &&
              (u_setup.row_count == ((state == DONE) ? 4'(QM_MAX + 3) : '0)));
    end
    if (rst_n && started_q && (state == ROWS)) begin
      a_held_walk : assert (walk_ok);
    end
    if (rst_n && started_q && ((state == ROWS) || (state == DONE))) begin
      a_held_rows : assert (rows_written_ok);
    end
  end

  // Every row of both E sets starts at the rank of k0 plus its row number
  // times the row length, modulo Ncb', with the rest of Ncb' as its room, and
  // the rank map places the fillers that lie below Ncb
  logic map_ok;
  logic rows_ok;

  always_comb begin
    map_ok = (out_ctx.ncb_eff == ncb_eff) && (out_ctx.map.ncb == job_q.ncb) &&
        (out_ctx.map.fill_start == (fillers_below ? fill_start : job_q.ncb)) &&
        (out_ctx.map.fill_end == (fillers_below ? fill_end : job_q.ncb)) &&
        (out_ctx.map.shift == (fillers_below ? pos_t'(job_q.filler) : '0)) &&
        (out_ctx.r_high == job_q.r_high);
    rows_ok = (out_rows == '1);
    for (int set = 0; set < E_SETS; set++) begin
      if (out_ctx.start[set][0].pos != start_rank) begin
        rows_ok = 1'b0;
      end
      for (int row = 0; row < QM_MAX; row++) begin
        if ((out_ctx.start[set][row].pos >= ncb_eff) ||
            (out_ctx.start[set][row].room != ncb_eff - out_ctx.start[set][row].pos) ||
            ((row > 0) && (out_ctx.start[set][row].pos !=
                           next_walk(
                out_ctx.start[set][row-1].pos, row_step[set]
            )))) begin
          rows_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && started_q && (state >= STEP)) begin
      a_setup_map : assert (map_ok);
    end
    if (rst_n && started_q && out_valid) begin
      a_setup_rows : assert (rows_ok);
    end
  end

endmodule
