// Layer sequencer

module sx_layer_seq
  import sx_pkg::*;
  import sx_seq_pkg::*;
  import sx_layer_order_pkg::LAYER_ADDR_W;
  import sx_layer_order_pkg::EDGE_ADDR_W;
(
    input logic                 clk,
    input logic                 rst_n,
          sx_bank_if.sequencer  bank,
          sx_shift_if.control   shift,
          sx_np_if.sequencer    np,
          sx_check_if.sequencer check,
          sx_sweep_if.sequencer sweep,
          sx_cfg_if.decoder     cfg,
          sx_repair_if.user     repair
);

  // Phase 2 of the read-only pass: no bank write and no state update
  logic np_p2_read_only;

  assign np.p2_read_only = np_p2_read_only;

  localparam int DONE_QUEUE_DEPTH = 4;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_GRANT,
    SEQ_RUN,
    SEQ_REQUEST,
    SEQ_RESPONSE,
    SEQ_FINISH
  } seq_state_e;

  seq_state_e                                          state;
  decode_cb_t                                          cb;
  logic                                                split;
  logic                                                run;
  logic                                                run_end;
  logic                                                freeze;
  logic                                                accept;

  // Layer ROM
  logic                                                order_en;
  bg_e                                                 order_bg;
  row_t                                                order_rows;
  logic                                                order_gap;
  row_t                                                order_gap_start;
  row_t                                                order_gap_end;
  logic             [                LAYER_ADDR_W-1:0] order_base;
  logic                                                layer_en;
  logic             [                LAYER_ADDR_W-1:0] layer_addr;
  row_t                                                layer_row;
  logic             [                 EDGE_ADDR_W-1:0] layer_edge_base;
  logic                                                read_order_en;
  logic             [                 EDGE_ADDR_W-1:0] read_order_addr;
  logic             [                       DEG_W-1:0] read_order_index;
  logic                                                write_order_en;
  logic             [                 EDGE_ADDR_W-1:0] write_order_addr;
  logic             [                       DEG_W-1:0] write_order_index;

  // Base-graph ROM
  logic                                                edge_en;
  bg_e                                                 edge_bg;
  edge_t                                               edge_index;
  logic             [                       ILS_W-1:0] edge_ils;
  col_t                                                edge_column;
  logic             [                     SHIFT_W-1:0] edge_shift;
  logic                                                row_en;
  bg_e                                                 row_bg;
  row_t                                                row_index;
  edge_t                                               row_start;
  logic             [                       DEG_W-1:0] row_degree;
  col_t                                                unused_parity_column;

  // Streams between the stages
  logic                                                walk_valid;
  logic                                                walk_ready;
  seq_layer_t                                          walk_layer;
  logic                                                read_valid;
  logic                                                read_ready;
  seq_read_t                                           read;
  logic                                                clear_valid;
  logic             [                 BANK_ADDR_W-1:0] clear_addr;
  logic                                                free_valid;
  logic             [                    FLIGHT_W-1:0] free_slot;
  logic                                                write_layer_valid;
  seq_write_layer_t                                    write_layer;
  logic                                                edge_valid;
  logic             [                    FLIGHT_W-1:0] edge_slot;
  logic             [                       DEG_W-1:0] edge_slot_index;
  seq_edge_slot_t                                      edge_entry;
  logic                                                reads_done;
  logic                                                release_iteration;
  logic                                                done_push;
  seq_done_t                                           done_entry;
  stored_shift_t                                       stored_shift;

  // Syndrome
  logic                                                done_valid;
  logic                                                unused_done_room;
  logic             [$clog2(DONE_QUEUE_DEPTH + 1)-1:0] unused_done_count;
  logic                                                layer_done;
  seq_done_t                                           done_head;
  logic                                                layer_fail;
  logic                                                iteration_fail;
  logic                                                iteration_end;
  logic                                                pass_end;
  logic                                                failed;
  logic                                                read_only_failed;
  logic             [                      ITER_W-1:0] iterations;
  logic                                                resume;
  logic                                                final_request;
  logic                                                syndrome_ok;
  logic             [                      ITER_W-1:0] request_iterations;

  // Iteration probe. A testbench monitor binds to these names, so nothing in
  // the design reads the decision fields.
  logic                                                iteration_start;
  logic                                                iteration_read_only;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                iteration_decision;
  logic                                                iteration_zero;
  logic             [                      ITER_W-1:0] iteration_index;
  logic             [                      ITER_W-1:0] iteration_decision_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [                      ITER_W-1:0] started;

  // Take a code block unless the test engine has asked for the array, also in
  // the cycle the previous bank is handed on. The handshake outputs are gated
  // with rst_n so that none completes in reset.
  assign bank.loaded_ready = rst_n && !sweep.test_request &&
      ((state == SEQ_IDLE) || ((state == SEQ_FINISH) && bank.finish_ready));
  assign accept = bank.loaded_valid && bank.loaded_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cb    <= '0;
      split <= 1'b0;
    end else if (accept) begin
      cb    <= bank.loaded_cb;
      split <= (repair.mode == MODE_HALF) && (bank.loaded_cb.zc > zc_t'(ZC_HALF_MAX));
    end
  end

  // Layer outcomes come back in write order
  sx_fifo #(
      .WIDTH($bits(seq_done_t)),
      .DEPTH(DONE_QUEUE_DEPTH)
  ) u_done_queue (
      .clk      (clk),
      .rst_n    (rst_n && run),
      .in_valid (done_push),
      .in_ready (unused_done_room),
      .in_data  (done_entry),
      .out_valid(done_valid),
      .out_ready(np.done_valid),
      .out_data (done_head),
      .count    (unused_done_count)
  );

  assign layer_fail        = np.parity_fail || np.hard_changed;
  assign layer_done        = np.done_valid && done_valid;
  assign iteration_end     = layer_done && !done_head.read_only && done_head.iter_last;
  assign pass_end          = layer_done && done_head.read_only && done_head.iter_last;
  assign iteration_fail    = failed || layer_fail;

  // Let the next iteration write as soon as this one is known to need it
  assign release_iteration = ((state == SEQ_RUN) && iteration_end && iteration_fail) || resume;

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      failed           <= 1'b0;
      read_only_failed <= 1'b0;
      iterations       <= '0;
    end else if (layer_done) begin
      if (done_head.read_only) begin
        read_only_failed <= read_only_failed || np.parity_fail;
      end else if (done_head.iter_last) begin
        failed     <= 1'b0;
        iterations <= iterations + 1'b1;
      end else begin
        failed <= failed || layer_fail;
      end
    end
  end

  // Number the passes as their first reads issue
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      started <= '0;
    end else if (iteration_start && !iteration_read_only) begin
      started <= started + 1'b1;
    end
  end

  // Report each syndrome decision with the pass it closes
  assign iteration_decision = iteration_end || pass_end;
  assign iteration_zero = pass_end ? !(read_only_failed || np.parity_fail) : !iteration_fail;
  assign iteration_index = iteration_start ? started : iterations;
  assign iteration_decision_index = iterations;

  // Run the code block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state              <= SEQ_IDLE;
      resume             <= 1'b0;
      final_request      <= 1'b0;
      syndrome_ok        <= 1'b0;
      request_iterations <= '0;
    end else begin
      resume <= 1'b0;
      case (state)
        SEQ_IDLE: begin
          if (sweep.test_request) begin
            state <= SEQ_GRANT;
          end else if (accept) begin
            state <= SEQ_RUN;
          end
        end
        SEQ_GRANT: begin
          if (!sweep.test_request) begin
            state <= SEQ_IDLE;
          end
        end
        SEQ_RUN: begin
          if (iteration_end && !iteration_fail) begin
            state              <= SEQ_REQUEST;
            final_request      <= (iterations + 1'b1 == cb.max_iter);
            syndrome_ok        <= 1'b1;
            request_iterations <= iterations + 1'b1;
          end else if (pass_end) begin
            state              <= SEQ_REQUEST;
            final_request      <= 1'b1;
            syndrome_ok        <= !(read_only_failed || np.parity_fail);
            request_iterations <= cb.max_iter;
          end
        end
        SEQ_REQUEST: begin
          if (check.req_ready) begin
            state <= SEQ_RESPONSE;
          end
        end
        SEQ_RESPONSE: begin
          if (check.resp_valid) begin
            if (final_request || check.resp_crc_ok) begin
              state <= SEQ_FINISH;
            end else begin
              state  <= SEQ_RUN;
              resume <= 1'b1;
            end
          end
        end
        SEQ_FINISH: begin
          if (accept) begin
            state <= SEQ_RUN;
          end else if (bank.finish_ready) begin
            state <= SEQ_IDLE;
          end
        end
        default: begin
          state <= SEQ_IDLE;
        end
      endcase
    end
  end

  assign run = (state == SEQ_RUN) || (state == SEQ_REQUEST) || (state == SEQ_RESPONSE);

  // Tell the issue stage that run drops in the next cycle
  assign run_end = (state == SEQ_RESPONSE) && check.resp_valid &&
      (final_request || check.resp_crc_ok);

  // Keep the bank read port free for the readout while the CRC is checked. A
  // read issued in the decision cycle still lands, because the output unit
  // takes several cycles from the request to its first read.
  assign freeze = (state == SEQ_REQUEST) || (state == SEQ_RESPONSE);

  // Ask for the readout
  assign check.req_valid = rst_n && (state == SEQ_REQUEST);
  assign check.req_cb = cb;
  assign check.req_rot = stored_shift;
  assign check.req_final = final_request;
  assign check.req_syndrome_ok = syndrome_ok;
  assign check.req_iterations = request_iterations;

  // Hand the bank on
  assign bank.finish_valid = rst_n && (state == SEQ_FINISH);

  // Report to the test engine and the registers
  assign sweep.decoder_idle = (state == SEQ_IDLE) || (state == SEQ_GRANT);
  assign sweep.test_grant = rst_n && (state == SEQ_GRANT);
  assign cfg.decoder_busy = !((state == SEQ_IDLE) || (state == SEQ_GRANT));

  // Layer parameters
  assign shift.zc = cb.zc;
  assign np.zc = cb.zc;
  assign np.offset = cb.offset;

  // ROMs
  sx_layer_rom u_layer_rom (
      .clk              (clk),
      .order_en         (order_en),
      .order_bg         (order_bg),
      .order_rows       (order_rows),
      .order_gap        (order_gap),
      .order_gap_start  (order_gap_start),
      .order_gap_end    (order_gap_end),
      .order_base       (order_base),
      .layer_en         (layer_en),
      .layer_addr       (layer_addr),
      .layer_row        (layer_row),
      .layer_edge_base  (layer_edge_base),
      .read_order_en    (read_order_en),
      .read_order_addr  (read_order_addr),
      .read_order_index (read_order_index),
      .write_order_en   (write_order_en),
      .write_order_addr (write_order_addr),
      .write_order_index(write_order_index)
  );

  sx_bg_rom u_bg_rom (
      .clk              (clk),
      .edge_en          (edge_en),
      .edge_bg          (edge_bg),
      .edge_index       (edge_index),
      .edge_ils         (edge_ils),
      .edge_column      (edge_column),
      .edge_shift       (edge_shift),
      .row_en           (row_en),
      .row_bg           (row_bg),
      .row_index        (row_index),
      .row_start        (row_start),
      .row_degree       (row_degree),
      .row_parity_column(unused_parity_column)
  );

  // Layers
  sx_seq_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .bg             (cb.bg),
      .active_rows    (cb.active_rows),
      .max_iter       (cb.max_iter),
      .order_en       (order_en),
      .order_bg       (order_bg),
      .order_rows     (order_rows),
      .order_gap      (order_gap),
      .order_gap_start(order_gap_start),
      .order_gap_end  (order_gap_end),
      .order_base     (order_base),
      .layer_en       (layer_en),
      .layer_addr     (layer_addr),
      .layer_row      (layer_row),
      .layer_edge_base(layer_edge_base),
      .row_en         (row_en),
      .row_bg         (row_bg),
      .row_index      (row_index),
      .row_start      (row_start),
      .row_degree     (row_degree),
      .layer_valid    (walk_valid),
      .layer_ready    (walk_ready),
      .layer          (walk_layer)
  );

  // Column reads
  sx_seq_edges u_edges (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .bg              (cb.bg),
      .ils             (cb.ils),
      .zc              (cb.zc),
      .zc_exp          (cb.zc_exp),
      .split           (split),
      .layer_valid     (walk_valid),
      .layer_ready     (walk_ready),
      .layer           (walk_layer),
      .read_order_en   (read_order_en),
      .read_order_addr (read_order_addr),
      .read_order_index(read_order_index),
      .edge_en         (edge_en),
      .edge_bg         (edge_bg),
      .edge_index      (edge_index),
      .edge_ils        (edge_ils),
      .edge_column     (edge_column),
      .edge_shift      (edge_shift),
      .read_valid      (read_valid),
      .read_ready      (read_ready),
      .read            (read)
  );

  // Read issue
  sx_seq_issue u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .run                (run),
      .run_end            (run_end),
      .freeze             (freeze),
      .read_valid         (read_valid),
      .read_ready         (read_ready),
      .read               (read),
      .clear_valid        (clear_valid),
      .clear_addr         (clear_addr),
      .free_valid         (free_valid),
      .free_slot          (free_slot),
      .rd_en              (bank.rd_en),
      .rd_addr            (bank.rd_addr),
      .shift_next_rotate  (shift.next_rotate),
      .shift_next_odd_pass(shift.next_odd_pass),
      .shift_valid        (shift.valid),
      .shift_rotate       (shift.rotate),
      .shift_odd_pass     (shift.odd_pass),
      .p1_valid           (np.p1_valid),
      .p1_slot            (np.p1_slot),
      .p1_first           (np.p1_first),
      .p1_last            (np.p1_last),
      .p1_index           (np.p1_index),
      .p1_row             (np.p1_row),
      .p1_edge            (np.p1_edge),
      .p1_qaddr           (np.p1_qaddr),
      .p1_iter0           (np.p1_iter0),
      .p1_next_valid      (np.p1_next_valid),
      .p1_next_first      (np.p1_next_first),
      .p1_next_row        (np.p1_next_row),
      .p1_next_edge       (np.p1_next_edge),
      .p1_next_iter0      (np.p1_next_iter0),
      .p1_next_index      (np.p1_next_index),
      .p1_next_slot       (np.p1_next_slot),
      .p1_early_valid     (np.p1_early_valid),
      .p1_early_first     (np.p1_early_first),
      .p1_early_row       (np.p1_early_row),
      .p1_early_edge      (np.p1_early_edge),
      .p1_early_iter0     (np.p1_early_iter0),
      .layer_valid        (write_layer_valid),
      .layer              (write_layer),
      .edge_valid         (edge_valid),
      .edge_slot          (edge_slot),
      .edge_index         (edge_slot_index),
      .edge_entry         (edge_entry),
      .reads_done         (reads_done),
      .iteration_start    (iteration_start),
      .iteration_read_only(iteration_read_only)
  );

  // Write issue
  sx_seq_write u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run),
      .layer_valid      (write_layer_valid),
      .layer            (write_layer),
      .edge_valid       (edge_valid),
      .edge_slot        (edge_slot),
      .edge_index       (edge_slot_index),
      .edge_entry       (edge_entry),
      .reads_done       (reads_done),
      .release_iteration(release_iteration),
      .write_order_en   (write_order_en),
      .write_order_addr (write_order_addr),
      .write_order_index(write_order_index),
      .p2_valid         (np.p2_valid),
      .p2_slot          (np.p2_slot),
      .p2_first         (np.p2_first),
      .p2_last          (np.p2_last),
      .p2_index         (np.p2_index),
      .p2_qaddr         (np.p2_qaddr),
      .p2_addr          (np.p2_addr),
      .p2_read_only     (np_p2_read_only),
      .p2_next_valid    (np.p2_next_valid),
      .p2_next_qaddr    (np.p2_next_qaddr),
      .clear_valid      (clear_valid),
      .clear_addr       (clear_addr),
      .free_valid       (free_valid),
      .free_slot        (free_slot),
      .done_push        (done_push),
      .done_entry       (done_entry),
      .stored_shift     (stored_shift)
  );

endmodule
