// Test plan cover points

module sx_cover_points
  import sx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Jobs entering the combiner
    input logic job_valid,
    input logic job_ready,
    input logic job_decode,
    input job_t job,

    // Core result stream
    input logic                 res_tvalid,
    input logic                 res_tready,
    input logic [RES_BUS_W-1:0] res_tdata,
    input logic                 res_tlast,

    // Repair map
    input array_mode_e mode,
    input group_mask_t group_enable,
    input logic        half_high
);

  typedef enum logic [2:0] {
    REPAIR_FULL,
    REPAIR_SPARE,
    REPAIR_HALF_LOW,
    REPAIR_HALF_HIGH,
    REPAIR_FAILED
  } repair_e;

  logic    job_take;
  logic    res_take;
  logic    trailer;
  logic    packet_start;
  logic    packet_result;
  logic    bg_valid;
  bg_e     bg_last;
  logic    bg_switched;
  logic    bg_switch_again;
  repair_e repair_state;
  repair_e repair_state_q;
  logic    repair_seen;
  pos_t    span;
  pos_t    filler_start;
  pos_t    filler_end;
  pos_t    ncb_full;
  logic    rv3_wrap;
  logic    ncb_cut_filler;

  assign job_take = job_valid && job_ready && job_decode;
  assign res_take = res_tvalid && res_tready;

  // Job parameters
  covergroup job_cg with function sample (
      logic [QM_W-1:0] qm,
      logic [NL_W-1:0] layers,
      logic [RV_W-1:0] rv,
      logic lbrm,
      logic new_data,
      bg_e bg,
      logic [ILS_W-1:0] ils
  );
    qm_cp: coverpoint qm {
      bins qm1 = {1}; bins qm2 = {2}; bins qm4 = {4}; bins qm6 = {6}; bins qm8 = {8};
    }
    layers_cp: coverpoint layers {
      bins layers1 = {1}; bins layers2 = {2}; bins layers3 = {3}; bins layers4 = {4};
    }
    rv_cp: coverpoint rv {bins rv0 = {0}; bins rv1 = {1}; bins rv2 = {2}; bins rv3 = {3};}
    lbrm_cp: coverpoint lbrm {bins lbrm_off = {0}; bins lbrm_on = {1};}
    data_cp: coverpoint new_data {bins retransmission = {0}; bins new_data = {1};}
    bg_cp: coverpoint bg {bins bg1 = {BG1}; bins bg2 = {BG2};}
    ils_cp: coverpoint ils {
      bins ils0 = {0};
      bins ils1 = {1};
      bins ils2 = {2};
      bins ils3 = {3};
      bins ils4 = {4};
      bins ils5 = {5};
      bins ils6 = {6};
      bins ils7 = {7};
    }
    bg_ils_cx: cross bg_cp, ils_cp;
  endgroup

  // Result trailers
  covergroup trailer_cg with function sample (outcome_e outcome, job_errors_t errors);
    outcome_cp: coverpoint outcome {
      bins decoded = {OUTCOME_DECODED};
      bins rejected = {OUTCOME_REJECTED};
      bins cancelled = {OUTCOME_CANCELLED};
      bins array_failed = {OUTCOME_ARRAY_FAILED};
    }
    short_cp: coverpoint errors.length_short {bins flag = {1};}
    long_cp: coverpoint errors.length_long {bins flag = {1};}
    sb_read_cp: coverpoint errors.sb_read_error {bins flag = {1};}
    sb_write_cp: coverpoint errors.sb_write_error {bins flag = {1};}
    array_failed_cp: coverpoint errors.array_failed {bins flag = {1};}
  endgroup

  // Repair modes as they are entered
  covergroup repair_cg with function sample (repair_e state);
    repair_cp: coverpoint state {
      bins full = {REPAIR_FULL};
      bins spare = {REPAIR_SPARE};
      bins half_low = {REPAIR_HALF_LOW};
      bins half_high = {REPAIR_HALF_HIGH};
      bins failed = {REPAIR_FAILED};
    }
  endgroup

  job_cg     jobs = new();
  trailer_cg trailers = new();
  repair_cg  repairs = new();

  // Sample the parameters of each decoded job
  always_ff @(posedge clk) begin
    if (rst_n && job_take) begin
      jobs.sample(job.desc.qm, job.desc.nl, job.desc.rv, job.desc.lbrm, job.desc.new_data,
                  job.desc.bg, job.ils);
    end
  end

  // Find the trailer of each result packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_start  <= 1'b1;
      packet_result <= 1'b0;
    end else if (res_take) begin
      packet_start <= res_tlast;
      if (packet_start) packet_result <= (res_tdata[3:0] == PKT_RESULT);
    end
  end

  assign trailer = res_take && res_tlast && !packet_start && packet_result;

  always_ff @(posedge clk) begin
    if (rst_n && trailer)
      trailers.sample(outcome_e'(res_tdata[1:0]), job_errors_t'(res_tdata[12:8]));
  end

  // Name the repair state
  always_comb begin
    if (mode == MODE_FAILED) begin
      repair_state = REPAIR_FAILED;
    end else if (mode == MODE_HALF) begin
      repair_state = half_high ? REPAIR_HALF_HIGH : REPAIR_HALF_LOW;
    end else if (&group_enable) begin
      repair_state = REPAIR_FULL;
    end else begin
      repair_state = REPAIR_SPARE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_seen    <= 1'b0;
      repair_state_q <= REPAIR_FULL;
    end else begin
      repair_seen    <= 1'b1;
      repair_state_q <= repair_state;
      if (!repair_seen || repair_state != repair_state_q) repairs.sample(repair_state);
    end
  end

  // Track base-graph switches between decoded jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bg_valid    <= 1'b0;
      bg_last     <= BG1;
      bg_switched <= 1'b0;
    end else if (job_take) begin
      bg_valid    <= 1'b1;
      bg_last     <= job.desc.bg;
      bg_switched <= bg_valid && (job.desc.bg != bg_last);
    end
  end

  assign bg_switch_again = job_take && bg_valid && (job.desc.bg != bg_last) && bg_switched;

  // Place the wrap and the filler range on the circular buffer
  assign span = job.ncb - job.k0;
  assign filler_start = NCB_W'(job.kprime) - NCB_W'({job.zc, 1'b0});
  assign filler_end = filler_start + NCB_W'(job.filler);
  assign ncb_full = (job.desc.bg == BG1) ? NCB_W'(66 * job.zc) : NCB_W'(50 * job.zc);
  assign rv3_wrap       = (job.desc.rv == 2'd3) && (job.k0 < job.ncb)
      && (((job.r_high != '0) && (job.e_low > E_W'(span)))
          || ((job.r_high < job.c) && (job.e_high > E_W'(span))));
  assign ncb_cut_filler = (job.ncb < ncb_full) && (filler_start < job.ncb) && (job.ncb < filler_end);

  // Corner cases
  c_zc_two :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && job.zc == ZC_W'(2));

  c_zc_odd :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && job.zc[0]);

  c_rv3_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && rv3_wrap);

  c_ncb_cut_filler :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && ncb_cut_filler);

  c_bg_switch_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) bg_switch_again);

endmodule
