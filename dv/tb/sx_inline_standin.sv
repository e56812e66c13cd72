// Behavioural stand-in for the inline top

module sx_inline_standin (
    input  logic         clk,
    input  logic         rst_n,
    output logic         irq,
    input  logic [ 11:0] apb_paddr,
    input  logic         apb_psel,
    input  logic         apb_penable,
    input  logic         apb_pwrite,
    input  logic [ 31:0] apb_pwdata,
    input  logic [  3:0] apb_pstrb,
    input  logic [  2:0] apb_pprot,
    output logic [ 31:0] apb_prdata,
    output logic         apb_pready,
    output logic         apb_pslverr,
    input  logic         s_llr_tvalid,
    input  logic [511:0] s_llr_tdata,
    input  logic         s_llr_tlast,
    output logic         s_llr_tready,
    output logic         m_res_tvalid,
    output logic [255:0] m_res_tdata,
    output logic         m_res_tlast,
    input  logic         m_res_tready,
    output logic [  3:0] m_sb_awid,
    output logic [ 39:0] m_sb_awaddr,
    output logic [  7:0] m_sb_awlen,
    output logic [  2:0] m_sb_awsize,
    output logic [  1:0] m_sb_awburst,
    output logic [  3:0] m_sb_awcache,
    output logic [  2:0] m_sb_awprot,
    output logic         m_sb_awvalid,
    input  logic         m_sb_awready,
    output logic [511:0] m_sb_wdata,
    output logic [ 63:0] m_sb_wstrb,
    output logic         m_sb_wlast,
    output logic         m_sb_wvalid,
    input  logic         m_sb_wready,
    input  logic [  3:0] m_sb_bid,
    input  logic [  1:0] m_sb_bresp,
    input  logic         m_sb_bvalid,
    output logic         m_sb_bready,
    output logic [  3:0] m_sb_arid,
    output logic [ 39:0] m_sb_araddr,
    output logic [  7:0] m_sb_arlen,
    output logic [  2:0] m_sb_arsize,
    output logic [  1:0] m_sb_arburst,
    output logic [  3:0] m_sb_arcache,
    output logic [  2:0] m_sb_arprot,
    output logic         m_sb_arvalid,
    input  logic         m_sb_arready,
    input  logic [  3:0] m_sb_rid,
    input  logic [511:0] m_sb_rdata,
    input  logic [  1:0] m_sb_rresp,
    input  logic         m_sb_rlast,
    input  logic         m_sb_rvalid,
    output logic         m_sb_rready
);
  import sx_tb_pkg::*;

  localparam int BURST_BYTES = 1024;
  localparam int BURST_BEATS = 16;
  localparam int SLOT_BYTES = 1 << 16;
  localparam int EPOCHS_OPEN = 4;

  typedef struct {
    int          handle;
    logic [31:0] desc[4];
    bit          cancel;
  } job_t;

  // Registers
  bit ctrl_enable;
  logic [5:0] irq_status;
  logic [31:0] irq_enable;
  logic [31:0] decode_cfg;
  logic [31:0] epoch_jobs;
  logic [31:0] sweep_force;
  logic [31:0] sb_base_lo;
  logic [31:0] sb_base_hi;
  logic [31:0] sb_layout;
  logic [31:0] desc[4];
  logic [31:0] job_handle;
  logic [31:0] decode_cycles;
  logic [31:0] status_table[JOBS][8];

  // Job flow
  job_t queue[$];
  int in_use;
  int next_handle;
  bit abort_wait;
  bit epoch_open;
  int open_epoch;
  int next_epoch;
  int epoch_started;
  int closed_epochs[$];
  longint unsigned closed_at[$];
  int epoch_handles[int][$];
  int results_sent;
  int fail_after;
  int commit_delay;
  int corrupt_tag;
  bit skip_commit;
  bit drop_valid;
  bit res_lock;
  bit busy;
  longint unsigned now;

  // Port registers
  bit llr_ready;
  bit res_valid;
  logic [255:0] res_data;
  bit res_last;
  bit aw_valid;
  logic [39:0] aw_addr;
  bit w_valid;
  logic [511:0] w_data;
  bit w_last;
  bit ar_valid;
  logic [39:0] ar_addr;
  logic [3:0] ar_id;

  // Soft-buffer traffic of the running job
  logic [7:0] buffer[];
  int b_count;
  bit b_error;
  bit write_failed[int];
  bit [15:0] id_busy;
  int id_burst[16];
  int id_beat[16];
  bit read_error;
  int reads_done;

  // Outputs, held quiet in reset
  // Outputs stay low in the cycle after a clock edge with rst_n low
  logic live_q;
  logic out_live;

  always @(posedge clk) live_q <= rst_n;

  assign out_live = rst_n && live_q;

  assign irq = out_live && |(32'(irq_status) & irq_enable);
  assign apb_pready = out_live && apb_psel && apb_penable;
  assign s_llr_tready = out_live && llr_ready;
  assign m_res_tvalid = out_live && res_valid;
  assign m_res_tdata = res_data;
  assign m_res_tlast = res_last;
  assign m_sb_awid = '0;
  assign m_sb_awaddr = aw_addr;
  assign m_sb_awlen = 8'(BURST_BEATS - 1);
  assign m_sb_awsize = 3'd6;
  assign m_sb_awburst = 2'b01;
  assign m_sb_awcache = 4'b0011;
  assign m_sb_awprot = 3'b000;
  assign m_sb_awvalid = out_live && aw_valid;
  assign m_sb_wdata = w_data;
  assign m_sb_wstrb = '1;
  assign m_sb_wlast = w_last;
  assign m_sb_wvalid = out_live && w_valid;
  assign m_sb_bready = out_live;
  assign m_sb_arid = ar_id;
  assign m_sb_araddr = ar_addr;
  assign m_sb_arlen = 8'(BURST_BEATS - 1);
  assign m_sb_arsize = 3'd6;
  assign m_sb_arburst = 2'b01;
  assign m_sb_arcache = 4'b0011;
  assign m_sb_arprot = 3'b000;
  assign m_sb_arvalid = out_live && ar_valid;
  assign m_sb_rready = out_live;

  initial begin
    fail_after = plusarg_int("standin_fail_after", 0);
    commit_delay = plusarg_int("standin_commit_delay", 40);

    // Deliberate faults for the testbench's own tests
    corrupt_tag = plusarg_int("standin_corrupt_tag", -1);
    skip_commit = plusarg_int("standin_skip_commit", 0) != 0;
    drop_valid = plusarg_int("standin_drop_valid", 0) != 0;
    now = 0;
    reset_state();
  end

  function automatic void reset_state();
    ctrl_enable = 0;
    irq_status  = '0;
    irq_enable  = '0;
    decode_cfg  = 32'h0000_0801;
    epoch_jobs  = 32'h8;
    sweep_force = 32'h1000;
    sb_base_lo  = '0;
    sb_base_hi  = '0;
    sb_layout   = 32'h0018_1710;
    foreach (desc[i]) desc[i] = '0;
    job_handle = '0;
    decode_cycles = '0;
    foreach (status_table[h, w]) status_table[h][w] = '0;
    queue.delete();
    in_use = 0;
    next_handle = 0;
    abort_wait = 0;
    epoch_open = 0;
    open_epoch = 0;
    next_epoch = 0;
    epoch_started = 0;
    closed_epochs.delete();
    closed_at.delete();
    epoch_handles.delete();
    results_sent = 0;
    res_lock = 0;
    busy = 0;
    llr_ready = 0;
    res_valid = 0;
    res_data = '0;
    res_last = 0;
    aw_valid = 0;
    aw_addr = '0;
    w_valid = 0;
    w_data = '0;
    w_last = 0;
    ar_valid = 0;
    ar_addr = '0;
    ar_id = '0;
    b_count = 0;
    b_error = 0;
    write_failed.delete();
    id_busy = '0;
    read_error = 0;
    reads_done = 0;
  endfunction

  // Register reads

  function automatic bit read_only(logic [11:0] addr);
    return addr == REG_ID || addr == REG_STATUS || addr == REG_JOB_HANDLE
        || addr == REG_FAILED_GROUPS || addr == REG_SWEEP_COUNT || addr == REG_SWEEP_CYCLES
        || addr == REG_DECODE_CYCLES || addr >= REG_JOB_STATUS;
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    return addr <= REG_SB_LAYOUT || (addr >= REG_JOB_DESC0 && addr <= REG_DECODE_CYCLES)
        || addr >= REG_JOB_STATUS;
  endfunction

  function automatic logic [31:0] read_register(logic [11:0] addr);
    case (addr)
      REG_ID: return ID_VALUE;
      REG_CTRL: return 32'(ctrl_enable);
      REG_STATUS:
      return 32'(in_use) | (32'(in_use == JOBS) << STATUS_QUEUE_FULL)
          | (32'(abort_wait) << STATUS_ABORT_WAIT)
          | (32'(closed_epochs.size() + int'(epoch_open)) << 12) | (32'(open_epoch & 8'hFF) << 16);
      REG_IRQ_STATUS: return 32'(irq_status);
      REG_IRQ_ENABLE: return irq_enable;
      REG_DECODE_CFG: return decode_cfg;
      REG_EPOCH_JOBS: return epoch_jobs;
      REG_SWEEP_FORCE: return sweep_force;
      REG_SB_BASE_LO: return sb_base_lo;
      REG_SB_BASE_HI: return sb_base_hi;
      REG_SB_LAYOUT: return sb_layout;
      REG_JOB_DESC0, REG_JOB_DESC0 + 12'h4, REG_JOB_DESC0 + 12'h8, REG_JOB_DESC0 + 12'hC:
      return desc[addr[3:2]];
      REG_JOB_HANDLE: return job_handle;
      REG_DECODE_CYCLES: return decode_cycles;
      default: begin
        if (addr >= REG_JOB_STATUS) return status_table[addr[9:5]][addr[4:2]];
        return '0;
      end
    endcase
  endfunction

  assign apb_prdata = rst_n && apb_psel && apb_penable && !apb_pwrite ? read_register(
      apb_paddr
  ) : '0;
  assign apb_pslverr = rst_n && apb_psel && apb_penable && (!mapped(
      apb_paddr
  ) || (apb_pwrite && read_only(
      apb_paddr
  )) || (apb_paddr == REG_JOB_PUSH && apb_pwrite && in_use == JOBS));

  // Register writes and pushes
  function automatic void write_register(logic [11:0] addr, logic [31:0] data);
    case (addr)
      REG_CTRL: begin
        ctrl_enable = data[CTRL_ENABLE];
        if (data[CTRL_ABORT_ACK]) abort_wait = 0;
        if (data[CTRL_EPOCH_CLOSE]) close_epoch();
      end
      REG_IRQ_STATUS: irq_status = irq_status & ~data[5:0];
      REG_IRQ_ENABLE: irq_enable = data;
      REG_DECODE_CFG: decode_cfg = data;
      REG_EPOCH_JOBS: epoch_jobs = data;
      REG_SWEEP_FORCE: sweep_force = data;
      REG_SB_BASE_LO: sb_base_lo = {data[31:10], 10'b0};
      REG_SB_BASE_HI: sb_base_hi = {24'b0, data[7:0]};
      REG_SB_LAYOUT: sb_layout = data;
      REG_JOB_DESC0, REG_JOB_DESC0 + 12'h4, REG_JOB_DESC0 + 12'h8, REG_JOB_DESC0 + 12'hC:
      desc[addr[3:2]] = data;
      REG_JOB_PUSH: push_job();
      default: ;
    endcase
  endfunction

  function automatic void push_job();
    job_t job;
    job.handle = next_handle;
    job.desc   = desc;
    job.cancel = abort_wait;
    queue.push_back(job);
    status_table[next_handle][0] = 32'h1;
    for (int w = 1; w < 8; w++) status_table[next_handle][w] = '0;
    status_table[next_handle][1] = {8'b0, desc[3][7:0], desc[3][31:16]};
    job_handle = 32'h100 | 32'(next_handle);
    next_handle = (next_handle + 1) % JOBS;
    in_use++;
  endfunction

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      reset_state();
    end else begin
      if (busy) decode_cycles <= decode_cycles + 1;
      if (apb_psel && apb_penable && apb_pwrite && !apb_pslverr)
        write_register(apb_paddr, apb_pwdata);
      if (m_sb_bvalid && m_sb_bready) begin
        if (m_sb_bresp != RESP_OKAY) begin
          write_failed[b_count] = 1;
          b_error = 1;
          irq_status[IRQ_SB_ERROR] = 1;
        end
        b_count++;
      end
      if (m_sb_rvalid && m_sb_rready) take_read_beat();
    end
  end

  // Store one R beat in the job buffer
  function automatic void take_read_beat();
    int burst;
    int beat;
    burst = id_burst[m_sb_rid];
    beat  = id_beat[m_sb_rid];
    if (m_sb_rresp != RESP_OKAY) begin
      read_error = 1;
      irq_status[IRQ_SB_ERROR] = 1;
    end
    for (int i = 0; i < 64; i++) begin
      int index;
      index = burst * BURST_BYTES + beat * 64 + i;
      if (index < buffer.size())
        buffer[index] = m_sb_rresp != RESP_OKAY ? 8'h0 : m_sb_rdata[8*i+:8];
    end
    id_beat[m_sb_rid] = beat + 1;
    if (m_sb_rlast) begin
      id_busy[m_sb_rid] = 0;
      reads_done++;
    end
  endfunction

  // Epochs

  function automatic void close_epoch();
    if (!epoch_open) return;
    epoch_open = 0;
    closed_epochs.push_back(open_epoch);
    closed_at.push_back(now);
  endfunction

  // Send one packet on m_res
  // The job processes change port registers on the falling edge, so they
  // never race the models that sample on the rising edge.
  task automatic send_packet(logic [255:0] beats[$]);
    while (res_lock) @(posedge clk);
    res_lock = 1;
    @(negedge clk);
    foreach (beats[b]) begin
      res_valid = 1;
      res_data  = beats[b];
      res_last  = b == beats.size() - 1;
      do begin
        @(posedge clk);
        if (drop_valid && !m_res_tready) begin
          @(negedge clk);
          res_valid  = 0;
          drop_valid = 0;
          @(negedge clk);
          res_valid = 1;
        end
      end while (!(m_res_tvalid && m_res_tready));
      @(negedge clk);
    end
    res_valid = 0;
    res_lock  = 0;
  endtask

  // Take one LLR packet, keeping the first G values
  task automatic take_packet(int g, output bit short_packet, output bit long_packet);
    int beats;
    bit done;
    buffer = new[g];
    foreach (buffer[i]) buffer[i] = '0;
    beats = 0;
    done  = 0;
    @(negedge clk);
    llr_ready = 1;
    while (!done) begin
      @(posedge clk);
      if (s_llr_tvalid && s_llr_tready) begin
        for (int i = 0; i < LLRS_PER_BEAT; i++) begin
          if (beats * LLRS_PER_BEAT + i < g) buffer[beats*LLRS_PER_BEAT+i] = s_llr_tdata[8*i+:8];
        end
        beats++;
        done = s_llr_tlast;
      end
    end
    @(negedge clk);
    llr_ready = 0;
    short_packet = beats * LLRS_PER_BEAT < g;
    long_packet = beats > (g + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
  endtask

  function automatic logic [39:0] burst_address(job_t job, int burst);
    return {sb_base_hi[7:0], sb_base_lo} + 40'(job.desc[3][7:0]) * 40'(SLOT_BYTES)
        + 40'(burst * BURST_BYTES);
  endfunction

  // Write the buffer out and read it back
  task automatic round_trip(job_t job);
    int bursts;
    bursts  = (buffer.size() + BURST_BYTES - 1) / BURST_BYTES;
    b_count = 0;
    b_error = 0;
    write_failed.delete();
    @(negedge clk);
    for (int burst = 0; burst < bursts; burst++) begin
      aw_valid = 1;
      aw_addr  = burst_address(job, burst);
      do @(posedge clk); while (!(m_sb_awvalid && m_sb_awready));
      @(negedge clk);
      aw_valid = 0;
      for (int beat = 0; beat < BURST_BEATS; beat++) begin
        logic [511:0] data;
        for (int i = 0; i < 64; i++) begin
          int index;
          index = burst * BURST_BYTES + beat * 64 + i;
          data[8*i+:8] = index < buffer.size() ? buffer[index] : 8'h0;
        end
        w_valid = 1;
        w_data  = data;
        w_last  = beat == BURST_BEATS - 1;
        do @(posedge clk); while (!(m_sb_wvalid && m_sb_wready));
        @(negedge clk);
      end
      w_valid = 0;
    end
    while (b_count < bursts) @(posedge clk);

    // Read back with up to 16 bursts in flight
    read_error = 0;
    reads_done = 0;
    busy = 1;
    @(negedge clk);
    for (int burst = 0; burst < bursts; burst++) begin
      int id;
      id = -1;
      while (id < 0) begin
        for (int i = 0; i < 16; i++) if (!id_busy[i] && id < 0) id = i;
        if (id < 0) @(negedge clk);
      end
      id_busy[id] = 1;
      id_burst[id] = burst;
      id_beat[id] = 0;
      ar_valid = 1;
      ar_id = 4'(id);
      ar_addr = burst_address(job, burst);
      do @(posedge clk); while (!(m_sb_arvalid && m_sb_arready));
      @(negedge clk);
      ar_valid = 0;
    end
    while (reads_done < bursts) @(posedge clk);
    busy = 0;

    // A failed write leaves an erasure
    foreach (write_failed[burst])
      for (int i = burst * BURST_BYTES; i < (burst + 1) * BURST_BYTES && i < buffer.size(); i++)
        buffer[i] = '0;
  endtask

  function automatic void finish_job(int handle, int state);
    status_table[handle][0][2:0] = 3'(state);
    in_use--;
  endfunction

  // Result packet of one job
  task automatic send_result(job_t job, int outcome, int reject, int epoch, logic [4:0] errors);
    logic [255:0] beats[$];
    logic [255:0] beat;
    int bits;
    bit ok;
    bits = outcome == OUTCOME_DECODED ? int'(job.desc[0][20:0]) : 0;
    ok = outcome == OUTCOME_DECODED && !errors[ERROR_SB_READ] && !errors[ERROR_SB_WRITE];
    beat = '0;
    beat[3:0] = 4'(KIND_RESULT);
    beat[12:8] = 5'(job.handle);
    beat[23:16] = 8'(epoch);
    beat[47:32] = job.desc[3][31:16];
    beat[55:48] = job.desc[3][7:0];
    beat[84:64] = 21'(bits);
    beats.push_back(beat);
    for (int b = 0; b < (bits + 255) / 256; b++) begin
      beat = '0;
      for (int i = 0; i < 256; i++) begin
        if (b * 256 + i < bits && b * 256 + i < buffer.size()) beat[i] = buffer[b*256+i][7];
      end
      if (b == 0 && int'(job.desc[3][31:16]) == corrupt_tag) beat[0] = !beat[0];
      beats.push_back(beat);
    end
    beat = '0;
    beat[1:0] = 2'(outcome);
    beat[7:4] = 4'(reject);
    beat[12:8] = errors;
    beat[16] = ok;
    if (outcome == OUTCOME_DECODED) begin
      beat[39:32] = 8'd1;
      beat[47:40] = 8'(!ok);
      beat[53:48] = 6'd1;
      beat[64] = ok;
    end
    beat[231:224] = 8'(epoch);
    beats.push_back(beat);
    send_packet(beats);
    irq_status[IRQ_RESULT] = 1;
    status_table[job.handle][0] = {beat[39:32], 3'b0, errors, 8'(epoch), 4'(reject), 4'b0};
    status_table[job.handle][1][29:24] = beat[53:48];
    status_table[job.handle][2] = 32'(ok);
    status_table[job.handle][7] = {16'b0, beat[47:40], 7'b0, ok};
  endtask

  // Fail the sweep: abort every uncommitted epoch
  task automatic abort_epochs();
    logic [255:0] beats[$];
    logic [255:0] beat;
    int oldest;
    int newest;
    while (res_lock) @(posedge clk);
    res_lock = 1;
    close_epoch();
    if (closed_epochs.size() == 0) begin
      res_lock = 0;
      return;
    end
    oldest = closed_epochs[0];
    newest = closed_epochs[$];
    foreach (closed_epochs[i])
      foreach (epoch_handles[closed_epochs[i]][j])
        finish_job(epoch_handles[closed_epochs[i]][j], STATE_ABORTED);
    closed_epochs.delete();
    closed_at.delete();
    foreach (queue[i]) queue[i].cancel = 1;
    abort_wait = 1;
    irq_status[IRQ_ABORT] = 1;
    res_lock = 0;
    beat = '0;
    beat[3:0] = 4'(KIND_ABORT);
    beat[23:16] = 8'(newest);
    beat[39:32] = 8'(oldest);
    beats.push_back(beat);
    send_packet(beats);
  endtask

  // The head job may start, or drain when cancelled
  function automatic bit job_ready();
    if (queue.size() == 0) return 0;
    return queue[0].cancel || (ctrl_enable && !abort_wait && closed_epochs.size() < EPOCHS_OPEN);
  endfunction

  // Run queued jobs in order
  task automatic job_loop();
    forever begin
      job_t job;
      bit short_packet;
      bit long_packet;
      logic [4:0] errors;
      int epoch;
      while (!job_ready()) @(posedge clk);
      job = queue.pop_front();

      // Cancelled and rejected jobs drain their packets
      if (job.cancel || job.desc[0][20:0] == 0) begin
        take_packet(int'(job.desc[1][23:0]), short_packet, long_packet);
        if (job.cancel) begin
          send_result(job, OUTCOME_CANCELLED, 0, 0, '0);
          finish_job(job.handle, STATE_CANCELLED);
        end else begin
          send_result(job, OUTCOME_REJECTED, 8, 0, '0);
          irq_status[IRQ_REJECT] = 1;
          finish_job(job.handle, STATE_REJECTED);
        end
        continue;
      end

      // Start in the open epoch
      if (!epoch_open) begin
        epoch_open = 1;
        open_epoch = next_epoch;
        next_epoch = (next_epoch + 1) % 256;
        epoch_started = 0;
        epoch_handles[open_epoch] = {};
      end
      epoch = open_epoch;
      epoch_started++;
      epoch_handles[epoch].push_back(job.handle);
      status_table[job.handle][0] = {16'b0, 8'(epoch), 8'h2};

      // Take the packet, write it out, read it back
      take_packet(int'(job.desc[1][23:0]), short_packet, long_packet);
      round_trip(job);
      errors = {1'b0, b_error, read_error, long_packet, short_packet};
      send_result(job, OUTCOME_DECODED, 0, epoch, errors);
      status_table[job.handle][0][2:0] = 3'd3;
      results_sent++;
      if (epoch_open && (epoch_started >= int'(epoch_jobs[5:0]) || queue.size() == 0))
        close_epoch();
      if (fail_after > 0 && results_sent == fail_after) abort_epochs();
    end
  endtask

  function automatic bit commit_due();
    if (skip_commit || closed_epochs.size() == 0) return 0;
    return now >= closed_at[0] + longint'(commit_delay);
  endfunction

  // Commit each closed epoch after a sweep's worth of cycles
  task automatic commit_loop();
    forever begin
      logic [255:0] beats[$];
      logic [255:0] beat;
      int epoch;
      while (!commit_due()) @(posedge clk);
      while (res_lock) @(posedge clk);
      if (closed_epochs.size() == 0) continue;
      res_lock = 1;
      epoch = closed_epochs.pop_front();
      void'(closed_at.pop_front());
      foreach (epoch_handles[epoch][j]) finish_job(epoch_handles[epoch][j], STATE_COMMITTED);
      irq_status[IRQ_COMMIT] = 1;
      res_lock = 0;
      beat = '0;
      beat[3:0] = 4'(KIND_COMMIT);
      beat[23:16] = 8'(epoch);
      beats.push_back(beat);
      send_packet(beats);
    end
  endtask

  // Restart the job flow after every reset
  initial begin
    forever begin
      @(posedge clk);
      while (!rst_n) @(posedge clk);
      fork
        begin
          fork
            job_loop();
            commit_loop();
            while (rst_n) @(posedge clk);
          join_any
          disable fork;
        end
      join
    end
  end

endmodule
