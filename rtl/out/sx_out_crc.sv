// CRC over one word

module sx_out_crc
  import sx_out_pkg::*;
#(
    parameter logic [CRC_W-1:0] POLY   = '0,
    parameter int               LENGTH = CRC_W
) (
    input  logic [ CRC_W-1:0] state,
    input  logic [WORD_W-1:0] data,
    output logic [ CRC_W-1:0] next
);

  // Bit 0 of the word goes in first. The register is linear in the state
  // and the data, so each output bit is the parity of the inputs in its row.
  typedef logic [CRC_W-1:0][CRC_W-1:0] state_rows_t;
  typedef logic [CRC_W-1:0][WORD_W-1:0] data_rows_t;

  function automatic logic [CRC_W-1:0] run(logic [CRC_W-1:0] start, logic [WORD_W-1:0] word);
    logic [CRC_W-1:0] value;
    value = start;
    for (int i = 0; i < WORD_W; i++) begin
      value = crc_bit(value, word[i], POLY, LENGTH);
    end
    return value;
  endfunction

  function automatic state_rows_t state_rows();
    state_rows_t             rows;
    logic        [CRC_W-1:0] column;
    rows = '0;
    for (int k = 0; k < LENGTH; k++) begin
      column = run(CRC_W'(1) << k, '0);
      for (int j = 0; j < CRC_W; j++) begin
        rows[j][k] = column[j];
      end
    end
    return rows;
  endfunction

  function automatic data_rows_t data_rows();
    data_rows_t             rows;
    logic       [CRC_W-1:0] column;
    rows = '0;
    for (int i = 0; i < WORD_W; i++) begin
      column = run('0, WORD_W'(1) << i);
      for (int j = 0; j < CRC_W; j++) begin
        rows[j][i] = column[j];
      end
    end
    return rows;
  endfunction

  localparam state_rows_t STATE_ROWS = state_rows();
  localparam data_rows_t DATA_ROWS = data_rows();

  for (genvar j = 0; j < CRC_W; j++) begin : g_row
    assign next[j] = ^(state & STATE_ROWS[j]) ^ ^(data & DATA_ROWS[j]);
  end

endmodule
