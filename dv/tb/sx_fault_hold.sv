// Handshake holds and soft-buffer order checks

`ifndef SX_TB_DUT

// Bench paths: the inline bench, or the lookaside bench with SX_TB_LOOKASIDE
`ifdef SX_TB_LOOKASIDE
`define SX_FAULT_TB sx_la_tb_top
`define SX_FAULT_MODEL sx_la_tb_top.u_host
`define SX_FAULT_PUSHES sx_la_tb_top.u_host.head_count
`define SX_FAULT_RESULTS sx_la_tb_top.u_host.next_inst
`else
`define SX_FAULT_TB sx_tb_top
`define SX_FAULT_MODEL sx_tb_top.u_mac
`define SX_FAULT_PUSHES sx_tb_top.u_mac.pushes
`define SX_FAULT_RESULTS sx_tb_top.u_mac.results
`endif

module sx_fault_hold (
    input logic clk
);
  import sx_pkg::*;
  import sx_tb_pkg::*;

  localparam int HOLDS = 3;
  localparam int BURST_BYTES = 1024;

  typedef enum int {
    CHANNEL_NONE,
    CHANNEL_B,
    CHANNEL_W,
    CHANNEL_RES
  } channel_e;

  typedef enum int {
    AFTER_START,
    AFTER_CYCLE,
    AFTER_COMMIT,
    AFTER_ABORT,
    AFTER_PUSH,
    AFTER_RESULT,
    AFTER_AW,
    AFTER_RLAST,
    AFTER_PASSED
  } after_e;

  typedef enum int {
    WAITING,
    ARMED,
    HOLDING,
    RELEASED
  } phase_e;

  // Hold list from the plusargs
  string hold_text[HOLDS];
  channel_e hold_channel[HOLDS];
  after_e hold_after[HOLDS];
  int hold_count[HOLDS];
  int hold_delay[HOLDS];
  int hold_length[HOLDS];
  phase_e hold_phase[HOLDS];
  longint unsigned hold_due[HOLDS];
  longint unsigned hold_begin[HOLDS];
  longint unsigned hold_end[HOLDS];
  int holds;

  // Port events counted for the triggers
  int aw_count;
  int rlast_count;

  // Writes awaiting their B response, in issue order
  logic [AXI_ADDR_W-1:0] write_pending[$];

  // Sweep request and commit qualification around the first hold
  int sweep_now_delay;
  bit sweep_now_sent;
  bit qualify_check;
  bit qualify_done;
  bit sweep_in_hold;
  int commits_at_hold;
  bit checked;

  function automatic channel_e channel_of(string name);
    case (name)
      "b": return CHANNEL_B;
      "w": return CHANNEL_W;
`ifndef SX_TB_LOOKASIDE
"res": return CHANNEL_RES;
`endif
      default: return CHANNEL_NONE;
    endcase
  endfunction

  function automatic int after_of(string name);
    case (name)
      "start": return AFTER_START;
      "cycle": return AFTER_CYCLE;
      "commit": return AFTER_COMMIT;
      "abort": return AFTER_ABORT;
      "push": return AFTER_PUSH;
      "result": return AFTER_RESULT;
      "aw": return AFTER_AW;
      "rlast": return AFTER_RLAST;
      "passed": return AFTER_PASSED;
      default: return -1;
    endcase
  endfunction

  // Read +holdN=CHANNEL,AFTER,COUNT,DELAY,LENGTH
  initial begin
    string fields[$];
    holds = 0;
    aw_count = 0;
    rlast_count = 0;
    sweep_now_sent = 0;
    qualify_done = 0;
    sweep_in_hold = 0;
    commits_at_hold = 0;
    checked = 0;
    sweep_now_delay = plusarg_int("hold_sweep_now", -1);
    qualify_check = plusarg_int("hold_qualify", 0) != 0;
    for (int h = 0; h < HOLDS; h++) begin
      int after;
      hold_channel[h] = CHANNEL_NONE;
      hold_phase[h] = WAITING;
      hold_due[h] = 0;
      hold_begin[h] = 0;
      hold_end[h] = 0;
      if (!$value$plusargs($sformatf("hold%0d=%%s", h + 1), hold_text[h])) continue;
      split_commas(hold_text[h], fields);
      if (fields.size() != 5) begin
        note_error($sformatf("hold%0d=%s: expected 5 fields", h + 1, hold_text[h]));
        continue;
      end
      after = after_of(fields[1]);
      hold_count[h] = fields[2].atoi();
      hold_delay[h] = fields[3].atoi();
      hold_length[h] = fields[4].atoi();
      if (channel_of(fields[0]) == CHANNEL_NONE || after < 0 || hold_length[h] < 0) begin
        note_error($sformatf("hold%0d=%s cannot be placed", h + 1, hold_text[h]));
        continue;
      end
      hold_channel[h] = channel_of(fields[0]);
      hold_after[h]   = after_e'(after);
      holds++;
      $display("fault_hold: hold%0d %s", h + 1, hold_text[h]);
    end
  end

  // Count the port events that triggers use
  always @(posedge clk) begin
    if (`SX_FAULT_TB.rst_n) begin
      if (`SX_FAULT_TB.sb_if.awvalid && `SX_FAULT_TB.sb_if.awready) aw_count++;
      if (`SX_FAULT_TB.sb_if.rvalid && `SX_FAULT_TB.sb_if.rready && `SX_FAULT_TB.sb_if.rlast)
        rlast_count++;
    end
  end

  function automatic bit reached(int h);
    case (hold_after[h])
      AFTER_START: return 1;
      AFTER_CYCLE: return cycle >= longint'(hold_count[h]);
      AFTER_COMMIT: return `SX_FAULT_MODEL.commits >= hold_count[h];
      AFTER_ABORT: return `SX_FAULT_MODEL.aborts >= hold_count[h];
      AFTER_PUSH: return `SX_FAULT_PUSHES >= hold_count[h];
      AFTER_RESULT: return `SX_FAULT_RESULTS >= hold_count[h];
      AFTER_AW: return aw_count >= hold_count[h];
      AFTER_RLAST: return rlast_count >= hold_count[h];
      AFTER_PASSED: return `SX_FAULT_TB.u_fault_inject.u_sweep_mon.passes >= hold_count[h];
      default: return 0;
    endcase
  endfunction

  // Report whether a channel has no transfer offered, so that a hold can
  // start without taking back a valid that was already seen
  function automatic bit channel_quiet(channel_e channel);
    case (channel)
      CHANNEL_B: return !`SX_FAULT_TB.sb_if.bvalid;
      CHANNEL_W: return !`SX_FAULT_TB.sb_if.wvalid;
`ifndef SX_TB_LOOKASIDE
      CHANNEL_RES: return !`SX_FAULT_TB.res_if.tvalid;
`endif
      default: return 0;
    endcase
  endfunction

  // Start and end holds between clock edges, so that no edge sees half a hold
  always @(negedge clk) begin
    for (int h = 0; h < HOLDS; h++) begin
      if (hold_channel[h] == CHANNEL_NONE || !`SX_FAULT_TB.rst_n) continue;
      case (hold_phase[h])
        WAITING:
        if (reached(h)) begin
          hold_phase[h] = ARMED;
          hold_due[h]   = cycle + longint'(hold_delay[h]);
        end
        ARMED:
        if (cycle >= hold_due[h] && channel_quiet(hold_channel[h])) begin
          case (hold_channel[h])
            CHANNEL_B: begin
              force `SX_FAULT_TB.sb_if.bvalid = 1'b0;
              force `SX_FAULT_TB.sb_if.bready = 1'b0;
            end
            CHANNEL_W: begin
              force `SX_FAULT_TB.sb_if.wvalid = 1'b0;
              force `SX_FAULT_TB.sb_if.wready = 1'b0;
            end
`ifndef SX_TB_LOOKASIDE
            CHANNEL_RES: begin
              force `SX_FAULT_TB.res_if.tvalid = 1'b0;
              force `SX_FAULT_TB.res_if.tready = 1'b0;
            end
`endif
            default: ;
          endcase
          hold_phase[h] = HOLDING;
          hold_begin[h] = cycle;
          if (h == 0) commits_at_hold = `SX_FAULT_MODEL.commits;
          $display("[%0d] fault_hold: hold%0d %s begins", cycle, h + 1, hold_text[h]);
        end
        HOLDING: begin
          bit done;
          if (hold_length[h] > 0) done = cycle >= hold_begin[h] + longint'(hold_length[h]);
          else done = `SX_FAULT_TB.u_fault_inject.u_sweep_mon.failures > 0;
          if (done) begin
            case (hold_channel[h])
              // The memory model sets bvalid once per response, so a
              // response shown during the hold is put back on the net
              CHANNEL_B: begin
                release `SX_FAULT_TB.sb_if.bvalid;
                release `SX_FAULT_TB.sb_if.bready;
                `SX_FAULT_TB.sb_if.bvalid = `SX_FAULT_TB.u_mem.b_shown;
              end
              CHANNEL_W: begin
                release `SX_FAULT_TB.sb_if.wvalid;
                release `SX_FAULT_TB.sb_if.wready;
              end
`ifndef SX_TB_LOOKASIDE
              CHANNEL_RES: begin
                release `SX_FAULT_TB.res_if.tvalid;
                release `SX_FAULT_TB.res_if.tready;
              end
`endif
              default: ;
            endcase
            hold_phase[h] = RELEASED;
            hold_end[h]   = cycle;
            $display("[%0d] fault_hold: hold%0d released after %0d cycles", cycle, h + 1,
                     cycle - hold_begin[h]);
          end
        end
        default: ;
      endcase
    end

    // Ask the MAC for a sweep while the first hold is on
    if (sweep_now_delay >= 0 && !sweep_now_sent && hold_phase[0] == HOLDING
        && cycle >= hold_begin[0] + longint'(sweep_now_delay)) begin
      sweep_now_sent = 1;
`ifdef SX_TB_LOOKASIDE
      note_error("hold_sweep_now needs the inline bench");
`else
      `SX_FAULT_MODEL.sweep_request = 1;
`endif
      $display("[%0d] fault_hold: requesting a sweep during hold1", cycle);
    end
  end

  // Soft-buffer order: one write ID, and no read of a burst whose write
  // still awaits its response
  always @(posedge clk) begin
    if (!`SX_FAULT_TB.rst_n) begin
      write_pending.delete();
    end else begin
      if (`SX_FAULT_TB.sb_if.arvalid && `SX_FAULT_TB.sb_if.arready) begin
        foreach (write_pending[i]) begin
          if (write_pending[i] == `SX_FAULT_TB.sb_if.araddr) begin
            note_error($sformatf(
                       "read of burst 0x%h issued while its write awaits the B response",
                       `SX_FAULT_TB.sb_if.araddr
                       ));
            break;
          end
        end
      end
      if (`SX_FAULT_TB.sb_if.bvalid && `SX_FAULT_TB.sb_if.bready) begin
        if (write_pending.size() == 0) note_error("B response with no write outstanding");
        else void'(write_pending.pop_front());
      end
      if (`SX_FAULT_TB.sb_if.awvalid && `SX_FAULT_TB.sb_if.awready) begin
        if (`SX_FAULT_TB.sb_if.awid != '0)
          note_error($sformatf("soft-buffer write with AWID %0d", `SX_FAULT_TB.sb_if.awid));
        write_pending.push_back(`SX_FAULT_TB.sb_if.awaddr);
      end
    end
  end

  // A commit after the first hold must follow a sweep that started after it
  always @(posedge clk) begin
    if (hold_phase[0] == HOLDING && `SX_FAULT_TB.u_fault_inject.u_sweep_mon.sweeping)
      sweep_in_hold = 1;
    if (qualify_check && !qualify_done && hold_phase[0] != WAITING && hold_phase[0] != ARMED
        && `SX_FAULT_MODEL.commits > commits_at_hold) begin
      qualify_done = 1;
      if (hold_phase[0] == HOLDING
          || `SX_FAULT_TB.u_fault_inject.u_sweep_mon.last_start <= hold_end[0])
        note_error($sformatf(
                   "commit at cycle %0d follows no sweep started after hold1 ended at %0d",
                   cycle,
                   hold_end[0]
                   ));
      else
        $display(
            "[%0d] fault_hold: first commit after hold1 follows the sweep started at %0d",
            cycle,
            `SX_FAULT_TB.u_fault_inject.u_sweep_mon.last_start
        );
    end
  end

  // Closing checks once every job is released
  always @(posedge clk) begin
    if (!checked && `SX_FAULT_MODEL.finished) begin
      checked = 1;
      for (int h = 0; h < HOLDS; h++) begin
        if (hold_channel[h] != CHANNEL_NONE && hold_phase[h] != RELEASED)
          note_error($sformatf(
                     "hold%0d %s was never %0s",
                     h + 1,
                     hold_text[h],
                     hold_phase[h] == HOLDING ? "released" : "applied"
                     ));
      end
      if (sweep_now_delay >= 0 && !sweep_now_sent)
        note_error("the sweep request during hold1 was never made");
      if (qualify_check && !qualify_done) note_error("no commit followed hold1");
      if (qualify_check && !sweep_in_hold)
        note_error("no sweep ran during hold1, so no sweep could have qualified early");
      if (holds > 0)
        $display(
            "fault_hold: %0d holds applied, %0d writes and %0d read bursts seen",
            holds,
            aw_count,
            rlast_count
        );
    end
  end

endmodule

`undef SX_FAULT_MODEL
`undef SX_FAULT_PUSHES
`undef SX_FAULT_RESULTS
`undef SX_FAULT_TB

`endif
