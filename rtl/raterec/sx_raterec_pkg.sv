// Rate recovery types

package sx_raterec_pkg;

  import sx_pkg::*;

  // Intake buffer geometry
  localparam int IBUF_BUFFERS = 2;
  localparam int IBUF_BANKS = 2;
  localparam int IBUF_BANK_ADDR_W = IBUF_ADDR_W - 1;
  localparam int LANE_SEL_W = $clog2(SB_POS_PER_BEAT);
  localparam int RUN_COUNT_W = LANE_SEL_W + 1;
  localparam int QM_MAX = 8;
  localparam int ROW_SEL_W = 3;
  localparam int E_SETS = 2;

  // Accumulation ports, one for runs and one for tail runs
  localparam int ACCUM_PORTS = 2;

  typedef logic [SB_POS_PER_BEAT-1:0][LLR_W-1:0] word_t;
  typedef logic [IBUF_BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [ROW_SEL_W-1:0] row_sel_t;
  typedef logic [IBUF_BUFFERS-1:0] ibuf_mask_t;

  // Walk state of one row, its rank and the ranks left before the wrap
  typedef struct packed {
    pos_t pos;
    pos_t room;
  } walk_t;

  // Job fields the setup uses
  typedef struct packed {
    cb_t             r_high;
    pos_t            ncb;
    pos_t            ncb_eff;
    pos_t            k0;
    logic [KP_W-1:0] kprime;
    zc_t             zc;
    logic [KP_W-1:0] filler;
    logic [E_W-1:0]  row_len_low;
    logic [E_W-1:0]  row_len_high;
  } walk_job_t;

  // Position map of a buffer kept by rank. Below fill_start a position is its
  // own rank, and from fill_end on it sits shift ranks lower.
  typedef struct packed {
    pos_t ncb;
    pos_t fill_start;
    pos_t fill_end;
    pos_t shift;
  } rank_map_t;

  typedef rank_map_t [IBUF_BUFFERS-1:0] rank_maps_t;

  // Per-job walk parameters and the first rank of every row
  typedef struct packed {
    cb_t                            r_high;
    pos_t                           ncb_eff;
    rank_map_t                      map;
    walk_t [E_SETS-1:0][QM_MAX-1:0] start;
  } walk_ctx_t;

  // Contiguous ranks of one run, accumulated in one cycle, and the ranks from
  // zero on of a run that crosses the wrap
  typedef struct packed {
    logic                   buffer;
    pos_t                   pos;
    logic [RUN_COUNT_W-1:0] count;
    logic [LANE_SEL_W-1:0]  offset;
    logic [RUN_COUNT_W-1:0] wrap_count;
    logic [LANE_SEL_W-1:0]  wrap_offset;
    word_t                  llr;
    logic                   cb_end;
    cb_tag_t                tag;
  } piece_t;

  // Hand-over record
  typedef struct packed {
    logic    buffer;
    cb_tag_t tag;
  } full_t;

endpackage
