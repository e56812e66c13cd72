// Job front end definitions

package sx_front_pkg;

  import sx_pkg::*;

  // Transport-block arithmetic constants
  localparam int KCB_BG1 = 8448;
  localparam int KCB_BG2 = 3840;
  localparam int CB_CRC_LENGTH = 24;
  localparam int TB_CRC_LONG = 24;
  localparam int TB_CRC_SHORT = 16;
  localparam int TB_CRC_SHORT_MAX_A = 3824;
  localparam int PUNCTURED_COLUMNS = 2;
  localparam int BG1_CODE_COLUMNS = BG1_COLS - PUNCTURED_COLUMNS;
  localparam int BG2_CODE_COLUMNS = BG2_COLS - PUNCTURED_COLUMNS;

  // BG2 information columns by B
  localparam int BG2_KB_B_HIGH = 640;
  localparam int BG2_KB_B_MID = 560;
  localparam int BG2_KB_B_LOW = 192;
  localparam int BG2_KB_HIGH = BG2_KB;
  localparam int BG2_KB_MID = 9;
  localparam int BG2_KB_LOW = 8;
  localparam int BG2_KB_MIN = 6;

  // Working widths
  localparam int B_W = TBS_W + 1;
  localparam int NLQM_W = QM_W + NL_W;
  localparam int KB_W = 5;
  localparam int ZC_MIN_W = 10;
  localparam int TBS3_W = G_W + 2;
  localparam int KQ_W = 6;
  localparam int CONSUMERS = 4;
  localparam int STATUS_SOURCES = 3;

  // Rows of the rejection table in table order
  typedef struct packed {
    logic tbs_range;
    logic qm;
    logic nl;
    logic g_multiple;
    logic g_short;
    logic cb_divisible;
    logic no_lifting;
    logic lbrm_zero;
    logic ncb_short;
    logic max_iter;
  } reject_rows_t;

  // Job record on its way through the calculator stages
  typedef struct packed {
    job_t              job;
    reject_rows_t      rows;
    logic [B_W-1:0]    b;
    logic [NLQM_W-1:0] nlqm;
    logic [G_W-1:0]    q;
    logic [G_W-1:0]    q_per_cb;
    pos_t              ncb_lbrm;
    logic              ncb_lbrm_over;
    logic [KP_W-1:0]   k;
    pos_t              n;
    logic [KQ_W-1:0]   kq;
    pos_t              filler_start;
    pos_t              filler_end;
  } calc_work_t;

  // Head-of-queue information for the job start
  typedef struct packed {
    handle_t handle;
    reject_e reject;
    slot_t   slot;
    logic    new_data;
    bg_e     bg;
    zc_t     zc;
    cb_t     c;
  } start_info_t;

  // First matching row of the rejection table
  function automatic reject_e reject_code(reject_rows_t rows);
    reject_e code;
    code = REJ_NONE;
    if (rows.tbs_range) code = REJ_TBS_RANGE;
    else if (rows.qm) code = REJ_QM;
    else if (rows.nl) code = REJ_NL;
    else if (rows.g_multiple) code = REJ_G_MULTIPLE;
    else if (rows.g_short) code = REJ_G_SHORT;
    else if (rows.cb_divisible) code = REJ_CB_DIVISIBLE;
    else if (rows.no_lifting) code = REJ_NO_LIFTING;
    else if (rows.lbrm_zero) code = REJ_LBRM_ZERO;
    else if (rows.ncb_short) code = REJ_NCB_SHORT;
    else if (rows.max_iter) code = REJ_MAX_ITER;
    return code;
  endfunction

endpackage
