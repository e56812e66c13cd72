// LLR intake types

package sx_intake_pkg;

  import sx_pkg::*;

  // Beat and chunk geometry
  localparam int LANE_SEL_W = $clog2(LLR_BEAT);
  localparam int QM_MAX = 8;
  localparam int SLOT_SEL_W = $clog2(QM_MAX);
  localparam int RUN_COUNT_W = LANE_SEL_W + 1;
  localparam int CHUNK_W = E_W - LANE_SEL_W;
  localparam int CHUNK_BUFFERS = 2;
  localparam int ROW_SEL_W = 3;

  // Packets a job may have opened ahead of the splitter
  localparam int PACKET_CREDIT_W = 2;

  // Beat index within a packet
  localparam int PACKET_BEAT_W = G_W - LANE_SEL_W;

  typedef logic [LLR_BUS_W-1:0] beat_data_t;
  typedef logic [CHUNK_BUFFERS-1:0] buffer_mask_t;
  typedef logic [PACKET_CREDIT_W-1:0] packet_credit_t;

  typedef struct packed {
    logic       last;
    beat_data_t data;
  } beat_t;

  // Job fields the splitter uses
  typedef struct packed {
    handle_t               handle;
    cb_t                   c;
    logic [QM_W-1:0]       qm;
    logic [E_W-1:0]        e_low;
    logic [E_W-1:0]        e_high;
    cb_t                   r_high;
    logic [LANE_SEL_W-1:0] tail_low;
    logic [LANE_SEL_W-1:0] tail_high;
    logic                  partial_low;
    logic                  partial_high;
    logic                  short_low;
    logic                  short_high;
    logic [E_W-1:0]        before_low;
    logic [E_W-1:0]        before_high;
  } intake_job_t;

  typedef struct packed {
    logic                     decode;
    logic [PACKET_BEAT_W-1:0] last_beat;
    intake_job_t              job;
  } queued_job_t;

  // Part of a beat that lands in one code block, written to at most two slots
  typedef struct packed {
    beat_data_t             data;
    logic [LANE_SEL_W-1:0]  rotate;
    logic                   first_buffer;
    logic [SLOT_SEL_W-1:0]  first_slot;
    logic [LANE_SEL_W-1:0]  first_lane;
    logic [RUN_COUNT_W-1:0] first_end;
    logic                   first_tail;
    logic                   second;
    logic                   second_buffer;
    logic [SLOT_SEL_W-1:0]  second_slot;
    logic [LANE_SEL_W-1:0]  second_end;
    logic                   second_tail;
    logic                   next;
    logic                   next_buffer;
    logic [LANE_SEL_W-1:0]  next_rotate;
    logic [LANE_SEL_W-1:0]  next_end;
  } segment_t;

  // Chunk description handed to the emitter when the chunk is sealed
  typedef struct packed {
    cb_tag_t                tag;
    logic [QM_W-1:0]        qm;
    logic [CHUNK_W-1:0]     chunk;
    logic [RUN_COUNT_W-1:0] count;
    logic                   last;
  } chunk_meta_t;

  typedef chunk_meta_t [CHUNK_BUFFERS-1:0] chunk_metas_t;

  // One row run as it leaves the unit
  typedef struct packed {
    cb_tag_t                        tag;
    logic [ROW_SEL_W-1:0]           row;
    logic [E_W-1:0]                 j_start;
    logic [RUN_COUNT_W-1:0]         count;
    logic [LLR_BEAT-1:0][LLR_W-1:0] llr;
    logic                           last_of_cb;
  } run_word_t;

  // Tail description handed to the emitter when the tail is sealed
  typedef struct packed {
    cb_tag_t                tag;
    logic                   first;
    logic [QM_W-1:0]        qm;
    logic [RUN_COUNT_W-1:0] count;
  } tail_meta_t;

  // One row of a partial last chunk as it leaves the unit
  typedef struct packed {
    cb_tag_t                        tag;
    logic                           first;
    logic [ROW_SEL_W-1:0]           row;
    logic                           last;
    logic [RUN_COUNT_W-1:0]         count;
    logic [LLR_BEAT-1:0][LLR_W-1:0] llr;
  } tail_word_t;

  // Rotate toward lane 0 in log2(lanes) stages: lane l takes lane l + amount.
  // An indexed part-select per lane would build a full mux for every lane.
  function automatic beat_data_t rotate_lanes(beat_data_t data, logic [LANE_SEL_W-1:0] amount);
    beat_data_t stage;
    stage = data;
    for (int bit_index = 0; bit_index < LANE_SEL_W; bit_index++) begin
      if (amount[bit_index]) begin
        stage = beat_data_t'({stage, stage} >> (LLR_W << bit_index));
      end
    end
    return stage;
  endfunction

endpackage
