// Job start against the HARQ context table

interface sx_ctx_if
  import sx_pkg::*;
();
  // Start request, accepted in the cycle valid and ready are both high.
  // The context is read and the slot marked pending in that same cycle.
  logic    valid;
  logic    ready;
  handle_t handle;
  epoch_t  epoch;
  slot_t   slot;
  logic    new_data;
  bg_e     bg;
  zc_t     zc;
  cb_t     c;

  // Response, valid with the accepting cycle
  logic    mismatch;

  // Slot is pending in an older uncommitted epoch, so the job must wait
  logic    blocked;

  modport requester(
      output valid,
      input ready,
      output handle,
      output epoch,
      output slot,
      output new_data,
      output bg,
      output zc,
      output c,
      input mismatch,
      input blocked
  );

  modport holder(
      input valid,
      output ready,
      input handle,
      input epoch,
      input slot,
      input new_data,
      input bg,
      input zc,
      input c,
      output mismatch,
      output blocked
  );
endinterface
