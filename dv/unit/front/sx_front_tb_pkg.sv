// Front end testbench types

package sx_front_tb_pkg;
  import sx_pkg::*;

  // A job record as one consumer took it
  typedef struct {
    job_t   job;
    epoch_t epoch;
    logic   decode;
    longint cycle;
  } record_t;
endpackage
