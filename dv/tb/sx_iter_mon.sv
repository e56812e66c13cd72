// Iteration-time monitor on the layer sequencer

module sx_iter_mon
  import sx_pkg::*;
  import sx_tb_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              iteration_start,
    input logic              iteration_read_only,
    input logic              iteration_decision,
    input logic              iteration_zero,
    input logic [ITER_W-1:0] iteration_index,
    input decode_cb_t        loaded_cb,
    input logic              loaded_valid,
    input logic              loaded_ready,
    input logic              check_valid,
    input logic              check_ready,
    input logic              check_response
);
  localparam int NONE = -1;

  // Events of the code block being decoded
  bit active;
  int handle;
  int r;
  longint unsigned handover;
  longint unsigned start_cycle[$];
  int start_index[$];
  bit start_read_only[$];
  longint unsigned decision_cycle[$];
  int decision_index[$];
  bit decision_after_read_only[$];
  longint unsigned check_since;
  bit checking;
  int readout;
  bit saw_read_only;
  longint unsigned now;

  initial begin
    active = 0;
    now = 0;
  end

  // Close the code block and hand its figures to the testbench
  function automatic void close_cb();
    int first;
    int count;
    int abandoned;
    int startup;
    int read_only;
    if (!active) return;
    first = iter_cycles.size();
    count = 0;
    abandoned = 0;
    startup = start_cycle.size() > 0 ? int'(start_cycle[0] - handover) : NONE;
    read_only = NONE;
    foreach (start_cycle[i]) begin
      longint unsigned finish;
      bit found;
      found = 0;
      if (start_read_only[i]) begin
        foreach (decision_cycle[d]) begin
          if (!found && decision_after_read_only[d] && decision_cycle[d] >= start_cycle[i]) begin
            read_only = int'(decision_cycle[d] - start_cycle[i]);
            found = 1;
          end
        end
        continue;
      end

      // Time an iteration up to the next start, or to its own decision
      if (i + 1 < start_cycle.size()) begin
        finish = start_cycle[i+1];
        found  = 1;
      end else begin
        foreach (decision_cycle[d]) begin
          if (!found && !decision_after_read_only[d] && decision_index[d] == start_index[i]
              && decision_cycle[d] >= start_cycle[i]) begin
            finish = decision_cycle[d];
            found  = 1;
          end
        end
      end
      if (found && has_decision(start_index[i])) begin
        iter_cycles.push_back(int'(finish - start_cycle[i]));
        count++;
      end else begin
        abandoned++;
      end
    end
    iter_cb_handle.push_back(handle);
    iter_cb_r.push_back(r);
    iter_cb_startup.push_back(startup);
    iter_cb_read_only.push_back(read_only);
    iter_cb_readout.push_back(readout);
    iter_cb_first.push_back(first);
    iter_cb_count.push_back(count);
    iter_cb_abandoned.push_back(abandoned);
    active = 0;
  endfunction

  function automatic bit has_decision(int index);
    foreach (decision_cycle[d]) begin
      if (!decision_after_read_only[d] && decision_index[d] == index) return 1;
    end
    return 0;
  endfunction

  function automatic void open_cb(decode_cb_t cb);
    active = 1;
    handle = int'(cb.tag.handle);
    r = int'(cb.tag.r);
    handover = now;
    start_cycle.delete();
    start_index.delete();
    start_read_only.delete();
    decision_cycle.delete();
    decision_index.delete();
    decision_after_read_only.delete();
    checking = 0;
    readout = 0;
    saw_read_only = 0;
  endfunction

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      active   = 0;
      checking = 0;
    end else begin
      if (iter_flush) close_cb();
      if (loaded_valid && loaded_ready) begin
        close_cb();
        open_cb(loaded_cb);
      end
      if (active && iteration_start) begin
        start_cycle.push_back(now);
        start_index.push_back(int'(iteration_index));
        start_read_only.push_back(iteration_read_only);
        if (iteration_read_only) saw_read_only = 1;
      end
      if (active && iteration_decision) begin
        decision_cycle.push_back(now);
        decision_index.push_back(int'(iteration_index));
        decision_after_read_only.push_back(saw_read_only);
      end

      // Readout time, from each check request to its response
      if (active && check_valid && !checking) begin
        checking = 1;
        check_since = now;
      end
      if (active && checking && check_response) begin
        checking = 0;
        readout += int'(now - check_since);
      end
    end
  end

endmodule
