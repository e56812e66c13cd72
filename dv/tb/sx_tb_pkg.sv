// Testbench shared definitions

package sx_tb_pkg;

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_DECODE_CFG = 12'h014;
  localparam logic [11:0] REG_EPOCH_JOBS = 12'h018;
  localparam logic [11:0] REG_SWEEP_FORCE = 12'h01C;
  localparam logic [11:0] REG_SB_BASE_LO = 12'h020;
  localparam logic [11:0] REG_SB_BASE_HI = 12'h024;
  localparam logic [11:0] REG_SB_LAYOUT = 12'h028;
  localparam logic [11:0] REG_JOB_DESC0 = 12'h030;
  localparam logic [11:0] REG_JOB_PUSH = 12'h040;
  localparam logic [11:0] REG_JOB_HANDLE = 12'h044;
  localparam logic [11:0] REG_FAILED_GROUPS = 12'h048;
  localparam logic [11:0] REG_SWEEP_COUNT = 12'h04C;
  localparam logic [11:0] REG_SWEEP_CYCLES = 12'h050;
  localparam logic [11:0] REG_DECODE_CYCLES = 12'h054;
  localparam logic [11:0] REG_JOB_STATUS = 12'h400;

  localparam logic [31:0] ID_VALUE = 32'h5358_0100;

  // Register fields
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_EPOCH_CLOSE = 1;
  localparam int CTRL_ABORT_ACK = 2;
  localparam int CTRL_SWEEP_NOW = 3;
  localparam int IRQ_RESULT = 0;
  localparam int IRQ_COMMIT = 1;
  localparam int IRQ_ABORT = 2;
  localparam int IRQ_ARRAY_FAILED = 3;
  localparam int IRQ_SB_ERROR = 4;
  localparam int IRQ_REJECT = 5;
  localparam int STATUS_QUEUE_FULL = 6;
  localparam int STATUS_ABORT_WAIT = 10;

  // Result packet fields
  localparam int KIND_RESULT = 1;
  localparam int KIND_COMMIT = 2;
  localparam int KIND_ABORT = 3;
  localparam int OUTCOME_DECODED = 0;
  localparam int OUTCOME_REJECTED = 1;
  localparam int OUTCOME_CANCELLED = 2;
  localparam int OUTCOME_ARRAY_FAILED = 3;
  localparam int ERROR_SB_READ = 2;
  localparam int ERROR_SB_WRITE = 3;

  // Status table states
  localparam int STATE_FREE = 0;
  localparam int STATE_COMMITTED = 4;
  localparam int STATE_ABORTED = 5;
  localparam int STATE_CANCELLED = 6;
  localparam int STATE_REJECTED = 7;

  localparam int JOBS = 32;
  localparam int RES_W = 256;
  localparam int LLR_BUS_W = 512;
  localparam int LLRS_PER_BEAT = 64;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Code blocks seen by the iteration monitor, one entry per code block
  int iter_cb_handle[$];
  int iter_cb_r[$];
  int iter_cb_startup[$];
  int iter_cb_read_only[$];
  int iter_cb_readout[$];
  int iter_cb_first[$];
  int iter_cb_count[$];
  int iter_cb_abandoned[$];
  int iter_cycles[$];
  bit iter_flush;

  // Error log and run state
  int unsigned error_count;
  string first_error;
  string error_log[$];
  longint unsigned cycle;

  function automatic void note_error(string message);
    if (error_count == 0) first_error = message;
    error_count++;
    if (error_log.size() < 64) error_log.push_back(message);
    $display("ERROR [%0d] %s", cycle, message);
  endfunction

  function automatic void clear_errors();
    error_count = 0;
    first_error = "";
    error_log.delete();
  endfunction

  // True when a logged error starts with the given name
  function automatic bit error_logged(string name);
    foreach (error_log[i]) begin
      if (error_log[i].len() >= name.len() && error_log[i].substr(0, name.len() - 1) == name)
        return 1;
    end
    return 0;
  endfunction

  // Seeded generators
  // Every model keeps its own xorshift state, so one model's traffic does not
  // shift another's. Verilator 5.052 ignores a seed given to $urandom, and it
  // loses the write-back of an inout argument bound to a module variable in an
  // always block, so each model steps its state by assignment.
  function automatic longint unsigned rng_seed(int unsigned seed, int unsigned salt);
    longint unsigned z;
    z = {32'(seed), 32'(salt)} + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    if (z == 0) z = 64'h1;
    return z;
  endfunction

  function automatic longint unsigned rng_step(longint unsigned state);
    longint unsigned x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    return x;
  endfunction

  // Fields of a comma-separated plusarg value
  function automatic void split_commas(string text, ref string fields[$]);
    int start;
    fields.delete();
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        fields.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // Draw below SPAN from a generator, advancing its state
  function automatic int unsigned rng_draw(ref longint unsigned state, input int unsigned span);
    state = rng_step(state);
    return span == 0 ? 0 : state[63:32] % span;
  endfunction

  function automatic bit rng_chance(ref longint unsigned state, input int unsigned percent);
    return rng_draw(state, 100) < percent;
  endfunction

  // Read a plusarg with a default
  function automatic int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Read a plusarg of the form PUSH,VALUE with defaults
  // A value without exactly two fields is logged as an error and leaves the
  // defaults, and VALUE_NAME names the second field in that message.
  function automatic void plusarg_pair(string name, string value_name, int fallback_push,
                                       int fallback_value, output int push, output int value);
    string text;
    string fields[$];
    push  = fallback_push;
    value = fallback_value;
    if (!$value$plusargs({name, "=%s"}, text)) return;
    split_commas(text, fields);
    if (fields.size() != 2) begin
      note_error($sformatf("%s=%s: expected a push and a %s", name, text, value_name));
      return;
    end
    push  = fields[0].atoi();
    value = fields[1].atoi();
  endfunction

endpackage
