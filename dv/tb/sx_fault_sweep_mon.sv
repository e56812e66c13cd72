// Group test signature and sweep time monitor

`ifndef SX_TB_DUT

// Bench paths: the inline bench, or the lookaside bench with SX_TB_LOOKASIDE
`ifdef SX_TB_LOOKASIDE
`define SX_FAULT_TB sx_la_tb_top
`define SX_FAULT_MODEL sx_la_tb_top.u_host
`else
`define SX_FAULT_TB sx_tb_top
`define SX_FAULT_MODEL sx_tb_top.u_mac
`endif
`define SX_FAULT_CORE `SX_FAULT_TB.u_dut.u_core

module sx_fault_sweep_mon (
    input logic clk
);
  import sx_pkg::*;
  import sx_tb_pkg::*;
  import sx_sweep_pkg::*;

  localparam real TARGET_CYCLES = 250000.0;
  localparam int LOAD_SWEEPS_MAX = 256;
  localparam real LOAD_LOW = 70.0;
  localparam real LOAD_HIGH = 80.0;

  // Per group results
  int tested[GROUPS];
  int matched[GROUPS];
  int mismatched[GROUPS];
  logic [SWEEP_MISR_W-1:0] last_signature[GROUPS];

  // Group test in progress
  bit testing;
  int test_group;
  int beats;
  logic [SWEEP_MISR_W-1:0] state;

  // Leg sub-tests: the window in progress, the grant's receiver, a failing
  // primary awaiting its arbiter, and the groups the charge rule names
  bit window_leg;
  bit window_bank;
  bit window_self;
  int window_source;
  int window_index;
  int grant_group;
  bit primary_failed;
  int primary_group;
  int primary_source;
  int leg_windows;
  int leg_missed;
  int bank_windows;
  int bank_missed;
  bit charged[GROUPS];

  // Sweeps and decoder load
  bit sweeping;
  bit pass_seen;
  longint unsigned sweep_start;
  longint unsigned busy_in_sweep;
  longint unsigned sweep_length[$];
  longint unsigned sweep_busy[$];
  bit sweep_passed[$];
  bit measure;
  bit need_all;
  int passes;
  int failures;
  longint unsigned last_start;
  bit passed_last;
  bit failed_last;

  initial begin
    foreach (tested[g]) begin
      tested[g] = 0;
      matched[g] = 0;
      mismatched[g] = 0;
      last_signature[g] = '0;
    end
    testing = 0;
    test_group = 0;
    beats = 0;
    state = '0;
    window_leg = 0;
    window_self = 0;
    window_source = 0;
    window_index = 0;
    grant_group = -1;
    primary_failed = 0;
    primary_group = 0;
    primary_source = 0;
    leg_windows = 0;
    leg_missed = 0;
    bank_windows = 0;
    bank_missed = 0;
    window_bank = 0;
    foreach (charged[g]) charged[g] = 0;
    sweeping = 0;
    pass_seen = 0;
    sweep_start = 0;
    busy_in_sweep = 0;
    passes = 0;
    failures = 0;
    last_start = 0;
    passed_last = 0;
    failed_last = 0;
    measure = plusarg_int("sweep_target", 0) != 0;
    need_all = plusarg_int("sweep_check", 0) != 0;
  end

  function automatic logic [SWEEP_MISR_W-1:0] misr_step(logic [SWEEP_MISR_W-1:0] current,
                                                        logic [SWEEP_RESP_W-1:0] word);
    logic [SWEEP_MISR_W-1:0] next;
    next = {current[SWEEP_MISR_W-2:0], 1'b0} ^ word;
    if (current[SWEEP_MISR_W-1]) next = next ^ SWEEP_MISR_POLY;
    return next;
  endfunction

  // Compact the responses of each sub-test; every start pulse clears the
  // MISR and opens a new window
  always @(posedge clk) begin
    if (!`SX_FAULT_TB.rst_n) begin
      testing = 0;
      grant_group = -1;
      primary_failed = 0;
    end else begin
      bit active;
      bit start;
      active = `SX_FAULT_CORE.lane_test.active;
      start  = `SX_FAULT_CORE.lane_test.start;
      if (active && (start || !testing)) begin
        if (testing) finish_window();
        if (grant_group < 0) grant_group = int'(`SX_FAULT_CORE.lane_test.group);
        testing = 1;
        test_group = int'(`SX_FAULT_CORE.lane_test.group);
        window_leg = `SX_FAULT_CORE.lane_test.leg;
        window_bank = `SX_FAULT_CORE.lane_test.bank;
        window_self = `SX_FAULT_CORE.lane_test.leg_self;
        window_source = int'(`SX_FAULT_CORE.lane_test.leg_source);
        window_index = int'(`SX_FAULT_CORE.lane_test.leg_level) * 4
            + int'(`SX_FAULT_CORE.lane_test.leg_low) * 2 + int'(`SX_FAULT_CORE.lane_test.leg_far);
        beats = 0;
        state = '0;
      end
      // A bank step compacts the store's read-back of its test row, not the
      // array's responses to its beats
      if (testing && window_bank && `SX_FAULT_CORE.sweep.bank_read_valid) begin
        state = misr_step(state, SWEEP_RESP_W'(`SX_FAULT_CORE.sweep.bank_read_data));
        beats++;
      end
      if (testing && !window_bank && `SX_FAULT_CORE.lane_test.resp_valid) begin
        state = misr_step(
            state, {`SX_FAULT_CORE.lane_test.resp_flags, `SX_FAULT_CORE.lane_test.resp_data});
        beats++;
      end
      if (testing && !active && !`SX_FAULT_CORE.lane_test.resp_valid) begin
        finish_window();
        if (primary_failed) charge(primary_group, "no arbiter followed the failing leg sub-test");
        primary_failed = 0;
        grant_group = -1;
      end
    end
  end

  // Close one window: the column test counts for its group, a leg window
  // goes through the charge rule
  function automatic void finish_window();
    bit match;
    if (window_bank) begin
      testing = 0;
      window_bank = 0;
      bank_windows++;
      if (beats != SWEEP_BANK_READS || state != SWEEP_BANK_SIGNATURE) begin
        bank_missed++;
        $display("[%0d] sweep_mon: bank step of group %0d gave %h after %0d read-backs, stored %h",
                 cycle, test_group, state, beats, SWEEP_BANK_SIGNATURE);
        charge(test_group, "bank step failed");
      end
      return;
    end
    if (!window_leg) begin
      finish_test();
      return;
    end
    testing = 0;
    leg_windows++;
    if (window_self) match = beats == SWEEP_LEG_BEATS && state == SWEEP_LEG_SELF_SIGNATURE;
    else match = beats == SWEEP_LEG_BEATS && state == SWEEP_LEG_SIGNATURE[window_index];
    if (!match) begin
      leg_missed++;
      $display(
          "[%0d] sweep_mon: %0s sub-test of group %0d from source %0d (entry %0d) gave %h after %0d responses",
          cycle, window_self ? "self" : "leg", test_group, window_source, window_index, state,
          beats);
    end

    // Arbitrate a failing primary with the next window
    if (primary_failed) begin
      primary_failed = 0;
      charge(match ? primary_group : primary_source, match ? "arbiter passed" : "arbiter failed");
      return;
    end
    if (!match && !window_self && test_group == grant_group) begin
      primary_failed = 1;
      primary_group  = test_group;
      primary_source = window_source;
    end else if (!match) begin
      note_error($sformatf(
                 "%0s sub-test of group %0d failed with no failing primary before it",
                 window_self ? "self" : "partner",
                 test_group
                 ));
    end
  endfunction

  function automatic void charge(int group, string reason);
    if (group < 0 || group >= GROUPS) begin
      note_error($sformatf("leg charge rule names group %0d", group));
      return;
    end
    charged[group] = 1;
    $display("[%0d] sweep_mon: sub-tests charge group %0d (%0s)", cycle, group, reason);
  endfunction


  // Close a group test once its last response is in
  function automatic void finish_test();
    testing = 0;
    if (test_group < 0 || test_group >= GROUPS) begin
      note_error($sformatf("group test of group %0d", test_group));
      return;
    end
    tested[test_group]++;
    last_signature[test_group] = state;
    if (beats == SWEEP_BEATS && state == SWEEP_SIGNATURE) begin
      matched[test_group]++;
    end else begin
      mismatched[test_group]++;
      $display("[%0d] sweep_mon: group %0d gave signature %h after %0d responses, stored %h",
               cycle, test_group, state, beats, SWEEP_SIGNATURE);
    end
  endfunction

  // Time each sweep and count decoder busy cycles inside it
  always @(posedge clk) begin
    if (`SX_FAULT_TB.rst_n) begin
      if (sweeping && `SX_FAULT_CORE.cfg.decoder_busy) busy_in_sweep++;
      if (sweeping && `SX_FAULT_CORE.cfg.sweep_passed) pass_seen = 1;
      if (`SX_FAULT_CORE.cfg.sweep_passed && !passed_last) passes++;
      if (`SX_FAULT_CORE.cfg.sweep_failed && !failed_last) failures++;
      passed_last = `SX_FAULT_CORE.cfg.sweep_passed;
      failed_last = `SX_FAULT_CORE.cfg.sweep_failed;
      if (!sweeping && `SX_FAULT_CORE.cfg.sweep_active) begin
        sweeping = 1;
        sweep_start = cycle;
        last_start = cycle;
        busy_in_sweep = 0;
        pass_seen = 0;
      end else if (sweeping && !`SX_FAULT_CORE.cfg.sweep_active) begin
        sweeping = 0;
        if (sweep_length.size() < LOAD_SWEEPS_MAX) begin
          sweep_length.push_back(cycle - sweep_start);
          sweep_busy.push_back(busy_in_sweep);
          sweep_passed.push_back(pass_seen || `SX_FAULT_CORE.cfg.sweep_passed);
        end
      end
    end
  end

  // Closing report, called once every job is released
  function automatic void report(group_mask_t forced, group_mask_t failed);
    int covered;
    covered = 0;
    for (int g = 0; g < GROUPS; g++) begin
      if (matched[g] > 0) covered++;
      if (mismatched[g] > 0 && !forced[g])
        note_error($sformatf(
                   "group %0d has no forced fault and gave signature %h, stored %h",
                   g,
                   last_signature[g],
                   SWEEP_SIGNATURE
                   ));
      if (mismatched[g] > 0 && !failed[g])
        note_error($sformatf("group %0d missed the stored signature but is not marked failed", g));
      if (charged[g] && !forced[g])
        note_error($sformatf("sub-tests charge group %0d, which has no forced fault", g));
      if (charged[g] && !failed[g])
        note_error($sformatf("sub-tests charge group %0d, which is not marked failed", g));
      if (failed[g] && mismatched[g] == 0 && !charged[g])
        note_error($sformatf("group %0d is marked failed but matched the stored signature", g));
      if (need_all && !forced[g] && matched[g] == 0)
        note_error($sformatf("group %0d was never tested with a matching signature", g));
    end
    $display("sweep_mon: %0d of %0d groups reproduced the stored signature %h", covered, GROUPS,
             SWEEP_SIGNATURE);
    $display("sweep_mon: %0d leg sub-tests, %0d missed their stored signature", leg_windows,
             leg_missed);
    $display("sweep_mon: %0d bank steps, %0d missed their stored signature", bank_windows,
             bank_missed);
    for (int g = 0; g < GROUPS; g++) begin
      $display("sweep_mon: group %0d tested %0d times, %0d matched, %0d missed", g, tested[g],
               matched[g], mismatched[g]);
    end
    if (need_all)
      $display(
          "TARGET signature %0s %0s %0d of %0d groups match the stored signature",
          `SX_FAULT_TB.case_label,
          covered == GROUPS ? "MET" : "MISSED",
          covered,
          GROUPS
      );
    report_sweeps();
  endfunction

  // Sweep time at the stated load, from the sweeps whose own load is near it
  function automatic void report_sweeps();
    longint unsigned longest;
    real longest_load;
    int near;
    for (int i = 0; i < sweep_length.size(); i++) begin
      $display("MEASURE sweep %0d: %0d cycles, decoder busy %0d cycles (%.1f %%), %0s", i,
               sweep_length[i], sweep_busy[i], load_of(i),
               sweep_passed[i] ? "passed" : "ended without a pass");
    end
    if (!measure) return;
    longest = 0;
    longest_load = 0.0;
    near = 0;
    for (int i = 0; i < sweep_length.size(); i++) begin
      if (load_of(i) < LOAD_LOW || load_of(i) > LOAD_HIGH) continue;
      near++;
      if (sweep_length[i] > longest) begin
        longest = sweep_length[i];
        longest_load = load_of(i);
      end
    end
    if (near == 0) begin
      $display(
          "TARGET sweep_time %0s MISSED not measured: no sweep ran at %.0f to %.0f %% decoder load",
          `SX_FAULT_TB.case_label, LOAD_LOW, LOAD_HIGH);
      return;
    end
    $display("TARGET sweep_time %0s %0s %0d cycles at %.1f %% decoder load, target 250000 at 75 %%",
             `SX_FAULT_TB.case_label, real'(longest) <= TARGET_CYCLES ? "MET" : "MISSED", longest,
             longest_load);
  endfunction

  function automatic real load_of(int index);
    if (sweep_length[index] == 0) return 0.0;
    return 100.0 * real'(sweep_busy[index]) / real'(sweep_length[index]);
  endfunction

endmodule

`undef SX_FAULT_CORE
`undef SX_FAULT_MODEL
`undef SX_FAULT_TB

`endif
