// Collar unit test: one collar of every memory type, with the group widths
module tb_collar #(
    // One bit an environment, A, B, C, D, E of 72 bits, F, E of 128 bits, G, H
    parameter bit [8:0] ENABLE = 9'h1FF
);

  localparam realtime HALF_PERIOD = 1.111ns;
  localparam int ENVS = 9;
  // The ECC tests saturate both counts of the ECC register
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int ECC_WATCHDOG_CYCLES = 600000;

  logic clk;
  int   seed;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  bit finished[ENVS];
  int errors  [ENVS];

  // Group and collar of each environment's memory type
  localparam int ENV_GROUP[ENVS] = '{0, 0, 0, 2, 2, 3, 3, 3, 2};
  localparam int ENV_COLLAR[ENVS] = '{0, 4, 9, 3, 15, 1, 6, 8, 16};

  for (genvar env = 0; env < ENVS; env++) begin : g_env
    if (ENABLE[env]) begin : g_on
      tb_collar_env #(
          .GROUP (ENV_GROUP[env]),
          .COLLAR(ENV_COLLAR[env])
      ) u_env (
          .clk(clk),
          .finished(finished[env]),
          .errors(errors[env])
      );
    end else begin : g_off
      assign finished[env] = 1'b1;
      assign errors[env] = 0;
    end
  end

  initial begin
    int cycles;
    int total;
    bit all_finished;
    int watchdog;
    cycles = 0;
    total  = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    watchdog = $test$plusargs("ecc") ? ECC_WATCHDOG_CYCLES : WATCHDOG_CYCLES;
    do begin
      @(posedge clk);
      cycles++;
      all_finished = 1;
      for (int env = 0; env < ENVS; env++) all_finished &= finished[env];
    end while (!all_finished && cycles < watchdog);
    for (int env = 0; env < ENVS; env++) total += errors[env];
    if (!all_finished) $display("TEST FAILED watchdog after %0d cycles", cycles);
    else if (total != 0) $display("TEST FAILED %0d errors", total);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
