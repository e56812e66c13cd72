// Front-end multiplier unit test

module sx_front_multiplier_tb;

  localparam int MULTIPLICAND_W = 15;
  localparam int MULTIPLIER_W = 6;
  localparam int PRODUCT_W = MULTIPLICAND_W + MULTIPLIER_W;
  localparam int PRODUCTS = 2000;
  localparam int LATENCY = MULTIPLIER_W;
  localparam int WATCHDOG_CYCLES = LATENCY + 8;
  localparam int RESET_CYCLES = 4;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      start = 1'b0;
  logic [MULTIPLICAND_W-1:0] multiplicand = '0;
  logic [  MULTIPLIER_W-1:0] multiplier = '0;
  logic                      busy;
  logic                      done;
  logic [     PRODUCT_W-1:0] product;

  int                        cycle = 0;
  int                        product_errors = 0;
  int                        timing_errors = 0;
  int                        stray_errors = 0;
  int                        watchdog_errors = 0;
  int                        checked = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  sx_front_multiplier #(
      .MULTIPLICAND_W(MULTIPLICAND_W),
      .MULTIPLIER_W  (MULTIPLIER_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .multiplicand(multiplicand),
      .multiplier  (multiplier),
      .busy        (busy),
      .done        (done),
      .product     (product)
  );

  // Count a done pulse that no product asked for
  logic expecting = 1'b0;

  always @(posedge clk) begin
    if (rst_n && done && !expecting) begin
      stray_errors++;
      if (stray_errors <= 5) $display("multiplier: cycle %0d: done with no product running", cycle);
    end
  end

  // Run one product and check its result and timing; drive and sample on the falling edge
  task automatic multiply(input logic [MULTIPLICAND_W-1:0] a, input logic [MULTIPLIER_W-1:0] b,
                          input int gap);
    logic [PRODUCT_W-1:0] expected;
    int                   waited;
    int                   started;
    expected = PRODUCT_W'(a) * PRODUCT_W'(b);
    repeat (gap) @(negedge clk);
    start        = 1'b1;
    multiplicand = a;
    multiplier   = b;
    @(negedge clk);
    started      = cycle;
    start        = 1'b0;
    multiplicand = $urandom();
    multiplier   = $urandom();
    expecting    = 1'b1;
    if (!busy) begin
      timing_errors++;
      if (timing_errors <= 5) $display("multiplier: cycle %0d: busy not raised after start", cycle);
    end
    waited = 0;
    while (!done && waited < WATCHDOG_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (!done) begin
      watchdog_errors++;
      if (watchdog_errors <= 5) begin
        $display("multiplier: watchdog, no done %0d cycles after the start at cycle %0d",
                 WATCHDOG_CYCLES, started);
      end
    end else begin
      if (waited != LATENCY) begin
        timing_errors++;
        if (timing_errors <= 5) begin
          $display("multiplier: done %0d cycles after busy, expected %0d", waited, LATENCY);
        end
      end
      if (busy) begin
        timing_errors++;
        if (timing_errors <= 5) $display("multiplier: cycle %0d: busy still high with done", cycle);
      end
      if (product !== expected) begin
        product_errors++;
        if (product_errors <= 5) begin
          $display("multiplier: %0d x %0d gave %0d, expected %0d", a, b, product, expected);
        end
      end
      checked++;
      @(negedge clk);
      if (done) begin
        timing_errors++;
        if (timing_errors <= 5) $display("multiplier: cycle %0d: done longer than a cycle", cycle);
      end
    end
    expecting = 1'b0;
  endtask

  initial begin
    logic [MULTIPLICAND_W-1:0] a;
    logic [  MULTIPLIER_W-1:0] b;

    // Reset
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (busy || done) begin
      timing_errors++;
      $display("multiplier: busy or done set after reset");
    end

    // Corner operands, then random ones with and without idle cycles between
    $display("multiplier: corner operands");
    multiply('0, '0, 0);
    multiply('1, '1, 0);
    multiply('1, 1, 1);
    multiply(1, '1, 0);
    multiply('0, '1, 2);
    $display("multiplier: %0d random products", PRODUCTS);
    for (int k = 0; k < PRODUCTS; k++) begin
      a = $urandom();
      b = $urandom();
      multiply(a, b, $urandom_range(0, 2));
    end

    // Report one line per check
    $display("multiplier: %0d products checked", checked);
    $display("%s multiplier_products", (product_errors == 0 && checked > 0) ? "PASS" : "FAIL");
    $display("%s multiplier_done_timing", (timing_errors == 0 && checked > 0) ? "PASS" : "FAIL");
    $display("%s multiplier_no_stray_done", (stray_errors == 0) ? "PASS" : "FAIL");
    $display("%s multiplier_watchdog", (watchdog_errors == 0) ? "PASS" : "FAIL");
    $finish;
  end

endmodule
