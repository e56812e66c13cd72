// Array hand-over between decoding and the test engine

interface sx_sweep_if;
  // Sequencer: no code block in decode, and the array granted to the tester
  logic decoder_idle;
  logic test_grant;

  // Store: a loaded bank waits for the decoder
  logic bank_waiting;

  // Combiner: every soft-buffer write has its response
  logic sb_writes_idle;

  // Tester: wants the array at the next code-block boundary
  logic test_request;

  modport sequencer(output decoder_idle, output test_grant, input test_request);

  modport store(output bank_waiting);

  modport combiner(output sb_writes_idle);

  modport tester(
      input decoder_idle,
      input test_grant,
      input bank_waiting,
      input sb_writes_idle,
      output test_request
  );
endinterface
