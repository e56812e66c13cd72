// Column loads from the combine pass into the LLR store

interface sx_load_if
  import sx_pkg::*;
();
  // Bank claim; the store clears the bank it grants
  logic                               claim_valid;
  logic                               claim_ready;
  zc_t                                claim_zc;

  // Column write in logical lanes, one column per cycle
  logic                               col_valid;
  logic                               col_ready;
  col_t                               col;
  logic       [ZC_MAX-1:0][LLR_W-1:0] col_data;

  // Load complete, with the parameters the decoder needs
  logic                               done_valid;
  logic                               done_ready;
  decode_cb_t                         done_cb;

  modport loader(
      output claim_valid,
      input claim_ready,
      output claim_zc,
      output col_valid,
      input col_ready,
      output col,
      output col_data,
      output done_valid,
      input done_ready,
      output done_cb
  );

  modport store(
      input claim_valid,
      output claim_ready,
      input claim_zc,
      input col_valid,
      output col_ready,
      input col,
      input col_data,
      input done_valid,
      output done_ready,
      input done_cb
  );
endinterface
