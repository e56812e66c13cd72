// CRC and output definitions

package sx_out_pkg;

  import sx_pkg::*;

  // Packed bit stream, 128 bits a cycle
  localparam int WORD_W = 128;
  localparam int FILL_W = 7;
  localparam int PACK_WORDS = 4;
  localparam int PACK_W = PACK_WORDS * WORD_W;
  localparam int WORD_COUNT_W = 3;
  localparam int CB_WORD_W = 7;

  // Payload buffer: two banks of 128-bit words make one result beat
  localparam int PAYLOAD_WORDS = 256;
  localparam int PAYLOAD_DEPTH = PAYLOAD_WORDS / 2;
  localparam int PAYLOAD_ADDR_W = 7;
  localparam int WORD_PTR_W = 9;
  localparam int BEAT_PTR_W = 8;

  // A check may touch up to ceil((127 + 8448) / 128) words after its start
  localparam int CB_WORDS_MAX = 68;

  // Transport-block bit counts and word indices
  localparam int TB_BITS_W = TBS_W;
  localparam int TB_WORD_W = TBS_W - FILL_W + 1;
  localparam int TB_BEAT_W = TBS_W - 8 + 1;

  localparam int CRC_W = 24;
  localparam int CB_CRC_BITS = 24;
  localparam int CB_OK_W = 160;

  // Queues
  localparam int JOB_QUEUE_DEPTH = 8;
  localparam int CHECK_QUEUE_DEPTH = 8;
  localparam int DONE_QUEUE_DEPTH = 4;
  localparam int MESSAGE_QUEUE_DEPTH = 4;
  localparam int OUT_QUEUE_DEPTH = 4;
  localparam int SEQUENCE_W = 6;

  // One bank read of the readout and what its column needs downstream
  typedef struct packed {
    logic                    done;
    logic                    odd;
    logic                    swap;
    logic [SHIFT_W-1:0]      shift;
    logic [SHIFT_W-1:0]      back;
    logic [SHIFT_W-1:0]      count;
    logic [FILL_W-1:0]       fill;
    logic [WORD_COUNT_W-1:0] words;
    logic                    last;
  } column_meta_t;

  // A job as the packet sender needs it
  typedef struct packed {
    handle_t               handle;
    epoch_t                epoch;
    logic [HOST_TAG_W-1:0] tag;
    slot_t                 slot;
    logic [TBS_W-1:0]      tbs;
    logic [TB_BEAT_W-1:0]  beats;
    cb_t                   c;
    logic                  decode;
    outcome_e              outcome;
    reject_e               reject;
  } send_job_t;

  // A decoded job as the readout needs it: its payload words and the words
  // its beats take in the buffer
  typedef struct packed {
    handle_t               handle;
    epoch_t                epoch;
    logic [TB_WORD_W-1:0]  words;
    logic [WORD_PTR_W-1:0] span;
  } check_job_t;

  // A decoded job's results, ready for its trailer
  typedef struct packed {
    logic               tb_ok;
    cb_t                failed;
    logic [ITER_W-1:0]  iterations;
    logic [CB_OK_W-1:0] cb_ok;
  } job_done_t;

  // Commit or abort message, placed behind the jobs queued before it
  typedef struct packed {
    logic                  is_abort;
    epoch_t                epoch;
    logic [SEQUENCE_W-1:0] position;
  } message_t;

  // CRC register after one bit, the register zero at the start and the
  // generator given without its top term
  function automatic logic [CRC_W-1:0] crc_bit(logic [CRC_W-1:0] state, logic data,
                                               logic [CRC_W-1:0] poly, int length);
    logic feedback;
    feedback = state[length-1] ^ data;
    return ((state << 1) ^ (feedback ? poly : '0)) & CRC_W'((1 << length) - 1);
  endfunction

endpackage
