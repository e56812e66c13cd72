// Node-processor array unit test

module sx_np_tb;
  import sx_pkg::*;

  localparam int MAX_CYCLES = 16384;
  localparam int MAX_CASES = 64;
  localparam int MAX_BANK = 1024;
  localparam int MAX_WRITES = 8192;
  localparam int MAX_DONES = 1024;

  // Group test beats of the reference model read and update slot 0 and take
  // the column as the phase 2 Q
  localparam sx_np_pkg::np_test_t TEST_PASS = '{
      sign: 1'b0,
      follow: 1'b0,
      source: sx_np_pkg::Q_TEST,
      parity_slot: '0,
      state_slot: '0,
      slot: '0
  };
  localparam int MAX_RESPONSES = 1024;
  localparam int COLUMNS = 136;
  localparam int DATA_W = LANES * POST_W;
  localparam int GROUP_W_BITS = GROUP_LANES * POST_W;

  typedef struct packed {
    logic                   p2_read_only;
    logic                   state_view;
    logic [9:0]             test_control;
    logic                   reset;
    logic [7:0]             index;
    logic [11:0]            source_index;
    logic [1:0]             source;
    logic [SHIFT_W-1:0]     test_rotate;
    logic [1:0]             test_op;
    logic [GROUP_W-1:0]     test_group;
    logic                   test_valid;
    logic                   test_active;
    logic [BANK_ADDR_W-1:0] p2_addr;
    logic [5:0]             p2_qaddr;
    logic [DEG_W-1:0]       p2_index;
    logic                   p2_last;
    logic                   p2_first;
    logic [1:0]             p2_slot;
    logic                   p2_valid;
    logic                   p1_iter0;
    logic [5:0]             p1_qaddr;
    logic [EDGE_W:0]        p1_edge;
    logic [ROW_W:0]         p1_row;
    logic [DEG_W-1:0]       p1_index;
    logic                   p1_last;
    logic                   p1_first;
    logic [1:0]             p1_slot;
    logic                   p1_valid;
  } cycle_t;

  typedef struct packed {
    logic [OFFSET_W-1:0]                    offset;
    zc_t                                    zc;
    logic [LOGICAL_GROUPS-1:0][GROUP_W-1:0] logical_to_physical;
    group_mask_t                            group_enable;
    logic                                   half_high;
    array_mode_e                            mode;
  } case_t;

  localparam int CYCLE_BITS = $bits(cycle_t);
  localparam int CASE_BITS = $bits(case_t);
  localparam logic [1:0] SOURCE_BANK = 2'd1;
  localparam logic [1:0] SOURCE_VECTOR = 2'd2;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     dut_reset_q;

  logic   [          127:0] cycle_mem      [   MAX_CYCLES];
  logic   [          191:0] case_mem       [    MAX_CASES];
  logic   [         4039:0] bank_mem       [     MAX_BANK];
  logic   [         4015:0] write_mem      [   MAX_WRITES];
  logic   [           11:0] done_mem       [    MAX_DONES];
  logic   [          191:0] response_mem   [MAX_RESPONSES];
  logic   [     DATA_W-1:0] vector_mem     [MAX_RESPONSES];
  logic   [     DATA_W-1:0] bank           [      COLUMNS];
  string                    names          [    MAX_CASES];
  int                       errors         [    MAX_CASES];
  int                       checks         [    MAX_CASES];
  int                       cycles;
  int                       cases;
  int                       bank_count;
  int                       write_count;
  int                       done_count;
  int                       response_count;
  int                       vector_count;
  int                       now;
  int                       bank_next;
  int                       write_next;

  // Bank write address, a cycle ahead of its data
  logic                     write_en_q;
  logic   [BANK_ADDR_W-1:0] write_addr_q;
  int                       done_next;
  int                       response_next;
  cycle_t                   current;
  cycle_t                   following;
  case_t                    setup;

  always #1 clk = ~clk;

  sx_np_if np_if ();
  sx_lanes_if lanes_if ();
  sx_bank_if bank_if ();
  sx_repair_if repair_if ();
  sx_lane_test_if test_if ();

  sx_np_array dut (
      .clk   (clk),
      .rst_n (rst_n && !dut_reset_q),
      .np    (np_if.array),
      .lanes (lanes_if.sink),
      .bank  (bank_if.datapath_out),
      .repair(repair_if.user),
      .test  (test_if.dut)
  );

  // Load the files written by np_ref.py
  initial begin
    string folder;
    int    file;
    if (!$value$plusargs("vectors=%s", folder)) begin
      $display("np: no +vectors= folder given");
      $display("FAIL np_vectors");
      $finish;
    end
    file = $fopen({folder, "/count.txt"}, "r");
    if (file == 0 || $fscanf(
            file,
            "%d %d %d %d %d %d %d",
            cycles,
            cases,
            bank_count,
            write_count,
            done_count,
            response_count,
            vector_count
        ) != 7) begin
      $display("np: cannot read %s/count.txt", folder);
      $display("FAIL np_vectors");
      $finish;
    end
    $fclose(file);
    if (cycles > MAX_CYCLES || cases > MAX_CASES || bank_count > MAX_BANK ||
        write_count > MAX_WRITES || done_count > MAX_DONES || response_count > MAX_RESPONSES) begin
      $display("np: the vectors exceed the testbench size");
      $display("FAIL np_vectors");
      $finish;
    end
    $readmemh({folder, "/cycles.hex"}, cycle_mem, 0, cycles - 1);
    $readmemh({folder, "/cases.hex"}, case_mem, 0, cases - 1);
    $readmemh({folder, "/bank.hex"}, bank_mem, 0, bank_count - 1);
    $readmemh({folder, "/writes.hex"}, write_mem, 0, write_count - 1);
    $readmemh({folder, "/dones.hex"}, done_mem, 0, done_count - 1);
    if (response_count > 0) begin
      $readmemh({folder, "/responses.hex"}, response_mem, 0, response_count - 1);
      $readmemh({folder, "/vectors.hex"}, vector_mem, 0, vector_count - 1);
    end
    file = $fopen({folder, "/names.txt"}, "r");
    for (int c = 0; c < cases; c++) begin
      void'($fscanf(file, "%s", names[c]));
      errors[c] = 0;
      checks[c] = 0;
    end
    $fclose(file);
    $display("np: %0d cycles, %0d cases, %0d writes, %0d layers, %0d test responses", cycles,
             cases, write_count, done_count, response_count);
  end

  assign current = cycle_t'(cycle_mem[(now<cycles)?now : cycles-1][CYCLE_BITS-1:0]);
  assign following = cycle_t'(cycle_mem[(now+1<cycles)?now+1 : cycles-1][CYCLE_BITS-1:0]);
  assign setup = case_t'(case_mem[current.index][CASE_BITS-1:0]);

  // Give phase 1 of the next cycle ahead, as the sequencer does
  assign np_if.p1_next_valid = rst_n && (now < cycles) && current.p1_valid;
  assign np_if.p1_next_first = current.p1_first;
  assign np_if.p1_next_row = current.p1_row;
  assign np_if.p1_next_edge = current.p1_edge;
  assign np_if.p1_next_iter0 = current.p1_iter0;
  assign np_if.p1_next_index = current.p1_index;
  assign np_if.p1_next_slot = current.p1_slot;

  // Give phase 2 of the next cycle ahead, for the Q RAM read registers
  assign np_if.p2_next_valid = rst_n && (now < cycles) && current.p2_valid;
  assign np_if.p2_next_qaddr = current.p2_qaddr;

  // And two cycles ahead, for the check-store address
  assign np_if.p1_early_valid = rst_n && (now + 1 < cycles) && following.p1_valid;
  assign np_if.p1_early_first = following.p1_first;
  assign np_if.p1_early_row = following.p1_row;
  assign np_if.p1_early_edge = following.p1_edge;
  assign np_if.p1_early_iter0 = following.p1_iter0;

  // Play the schedule, keep the bank, and compare every write, layer and response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now                <= 0;
      bank_next          <= 0;
      write_next         <= 0;
      write_en_q         <= 1'b0;
      done_next          <= 0;
      response_next      <= 0;
      np_if.p1_valid     <= 1'b0;
      np_if.p2_valid     <= 1'b0;
      np_if.p2_read_only <= 1'b0;
      test_if.active     <= 1'b0;
      test_if.valid      <= 1'b0;
      test_if.state_view <= 1'b0;
      dut_reset_q        <= 1'b0;
    end else begin
      int                  writes_seen;
      int                  bank_seen;
      cycle_t              record;
      logic   [DATA_W-1:0] data;

      // Check a write and apply it to the bank
      write_en_q   <= bank_if.wr_en;
      write_addr_q <= bank_if.wr_addr;
      writes_seen = write_next;
      if (write_en_q) begin
        if (write_next >= write_count) begin
          $display("np: unexpected write to %0d", write_addr_q);
          errors[0]++;
        end else begin
          int expected_case;
          expected_case = int'(write_mem[write_next][4015:4008]);
          checks[expected_case]++;
          if (write_addr_q !== write_mem[write_next][4007:4000] ||
              bank_if.wr_data !== write_mem[write_next][DATA_W-1:0]) begin
            if (errors[expected_case] < 4) begin
              $display("np: %s write %0d to %0d differs (expected address %0d)",
                       names[expected_case], write_next, write_addr_q,
                       write_mem[write_next][4007:4000]);
              for (int p = 0; p < LANES; p++) begin
                if (bank_if.wr_data[p] !== write_mem[write_next][p*POST_W+:POST_W]) begin
                  $display("np:   lane %0d got %0d expected %0d", p, $signed(bank_if.wr_data[p]),
                           $signed(write_mem[write_next][p*POST_W+:POST_W]));
                  break;
                end
              end
            end
            errors[expected_case]++;
          end
        end
        bank[write_addr_q] = bank_if.wr_data;
        writes_seen++;
      end
      write_next <= writes_seen;

      // Check a layer outcome
      if (np_if.done_valid) begin
        if (done_next >= done_count) begin
          $display("np: unexpected layer outcome");
          errors[0]++;
        end else begin
          int expected_case;
          expected_case = int'(done_mem[done_next][11:4]);
          checks[expected_case]++;
          if ({np_if.done_slot, np_if.parity_fail, np_if.hard_changed} !==
              done_mem[done_next][3:0]) begin
            $display("np: %s layer %0d slot %0d parity %b changed %b, expected %h",
                     names[expected_case], done_next, np_if.done_slot, np_if.parity_fail,
                     np_if.hard_changed, done_mem[done_next][3:0]);
            errors[expected_case]++;
          end
        end
        done_next <= done_next + 1;
      end

      // Check a group test response
      if (test_if.resp_valid) begin
        if (response_next >= response_count) begin
          $display("np: unexpected test response");
          errors[0]++;
        end else begin
          int expected_case;
          expected_case = int'(response_mem[response_next][191:176]);
          checks[expected_case]++;
          if (test_if.resp_data !== response_mem[response_next][GROUP_W_BITS-1:0] ||
              test_if.resp_flags !== response_mem[response_next][175:160]) begin
            if (errors[expected_case] < 4) begin
              $display("np: %s response %0d differs", names[expected_case], response_next);
            end
            errors[expected_case]++;
          end
        end
        response_next <= response_next + 1;
      end

      // Load the bank at the start of a case
      bank_seen = bank_next;
      while (bank_seen < bank_count && int'(bank_mem[bank_seen][4039:4008]) == now) begin
        bank[bank_mem[bank_seen][4007:4000]] = bank_mem[bank_seen][DATA_W-1:0];
        bank_seen++;
      end
      bank_next <= bank_seen;

      // Drive this cycle
      record = current;
      if (now < cycles) begin
        now <= now + 1;
      end else begin
        record = '0;
      end
      data = {LANES{10'h2a5}} ^ DATA_W'({$urandom, $urandom});
      if (record.source == SOURCE_BANK) begin
        data = bank[record.source_index];
      end else if (record.source == SOURCE_VECTOR) begin
        data = vector_mem[record.source_index];
      end
      dut_reset_q                   <= record.reset;
      np_if.p1_valid                <= record.p1_valid;
      np_if.p1_slot                 <= record.p1_slot;
      np_if.p1_first                <= record.p1_first;
      np_if.p1_last                 <= record.p1_last;
      np_if.p1_index                <= record.p1_index;
      np_if.p1_row                  <= record.p1_row;
      np_if.p1_edge                 <= record.p1_edge;
      np_if.p1_qaddr                <= record.p1_qaddr;
      np_if.p1_iter0                <= record.p1_iter0;
      np_if.p2_valid                <= record.p2_valid;
      np_if.p2_slot                 <= record.p2_slot;
      np_if.p2_first                <= record.p2_first;
      np_if.p2_last                 <= record.p2_last;
      np_if.p2_index                <= record.p2_index;
      np_if.p2_qaddr                <= record.p2_qaddr;
      np_if.p2_addr                 <= record.p2_addr;
      np_if.p2_read_only            <= record.p2_read_only;
      np_if.zc                      <= setup.zc;
      np_if.offset                  <= setup.offset;
      repair_if.mode                <= setup.mode;
      repair_if.group_enable        <= setup.group_enable;
      repair_if.half_high           <= setup.half_high;
      repair_if.logical_to_physical <= setup.logical_to_physical;
      test_if.active                <= record.test_active;
      test_if.valid                 <= record.test_valid;
      test_if.group                 <= record.test_group;
      test_if.np_op                 <= record.test_op;
      test_if.rotate                <= record.test_rotate;
      test_if.stage                 <= 2'd0;
      test_if.data                  <= '0;
      test_if.np_control            <= record.state_view ? record.test_control : TEST_PASS;
      test_if.state_view            <= record.state_view;
      lanes_if.valid                <= record.p1_valid;
      lanes_if.data                 <= data;
    end
  end

  // Count the pipeline corners that the schedule reached
  int covered_now;
  int covered_last;
  int covered_follow;
  int covered_store_wait;
  int covered_overlap;
  int covered_read_only;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      covered_now        <= 0;
      covered_last       <= 0;
      covered_follow     <= 0;
      covered_store_wait <= 0;
      covered_overlap    <= 0;
      covered_read_only  <= 0;
    end else begin
      if (np_if.p2_valid && dut.c_source == sx_np_pkg::Q_NOW) covered_now <= covered_now + 1;
      if (np_if.p2_valid && dut.c_source == sx_np_pkg::Q_LAST) covered_last <= covered_last + 1;
      if (dut.c_follow) covered_follow <= covered_follow + 1;
      if (dut.store_pending_q) covered_store_wait <= covered_store_wait + 1;
      if (np_if.p1_valid && np_if.p2_valid && np_if.p1_slot != np_if.p2_slot) begin
        covered_overlap <= covered_overlap + 1;
      end
      if (np_if.p2_valid && np_if.p2_read_only) covered_read_only <= covered_read_only + 1;
    end
  end

  // Run, with a cycle watchdog
  initial begin
    int failures;
    int cycle;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (
        cycle = 0; cycle < MAX_CYCLES + 100 && !(now >= cycles && cycle > cycles + 40); cycle++
    ) begin
      @(posedge clk);
      if (cycle % 2000 == 0) $display("np: cycle %0d of %0d", cycle, cycles);
    end
    failures = 0;
    if (cycle >= MAX_CYCLES + 100) begin
      $display("np: watchdog after %0d cycles", cycle);
      $display("FAIL np_watchdog");
      failures++;
    end
    if (write_next != write_count || done_next != done_count || response_next != response_count)
    begin
      $display("np: saw %0d of %0d writes, %0d of %0d layers, %0d of %0d responses", write_next,
               write_count, done_next, done_count, response_next, response_count);
      $display("FAIL np_completion");
      failures++;
    end
    $display("np: Q from the arriving column %0d, from the last write %0d, state followed %0d",
             covered_now, covered_last, covered_follow);
    $display("np: check store writes delayed %0d, phases overlapping %0d, read-only operations %0d",
             covered_store_wait, covered_overlap, covered_read_only);
    if (covered_now == 0 || covered_last == 0 || covered_follow == 0 || covered_store_wait == 0 ||
        covered_overlap == 0 || covered_read_only == 0) begin
      $display("FAIL np_pipeline_corners");
      failures++;
    end else begin
      $display("PASS np_pipeline_corners");
    end
    for (int c = 0; c < cases; c++) begin
      if (errors[c] == 0 && checks[c] > 0) begin
        $display("PASS %s", names[c]);
      end else begin
        $display("FAIL %s (%0d errors, %0d checks)", names[c], errors[c], checks[c]);
        failures++;
      end
    end
    $display("np: %0d writes, %0d layers, %0d responses checked, %0d failing cases", write_next,
             done_next, response_next, failures);
    $finish;
  end

endmodule
