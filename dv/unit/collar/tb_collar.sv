// Collar unit test: one collar of every memory type, with the group widths
module tb_collar;

  localparam realtime HALF_PERIOD = 1.111ns;
  localparam int ENVS = 8;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk;
  int   seed;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  bit finished[ENVS];
  int errors  [ENVS];

  tb_collar_env #(
      .GROUP (0),
      .COLLAR(0)
  ) u_type_a (
      .clk(clk),
      .finished(finished[0]),
      .errors(errors[0])
  );
  tb_collar_env #(
      .GROUP (0),
      .COLLAR(4)
  ) u_type_b (
      .clk(clk),
      .finished(finished[1]),
      .errors(errors[1])
  );
  tb_collar_env #(
      .GROUP (0),
      .COLLAR(9)
  ) u_type_c (
      .clk(clk),
      .finished(finished[2]),
      .errors(errors[2])
  );
  tb_collar_env #(
      .GROUP (2),
      .COLLAR(3)
  ) u_type_d (
      .clk(clk),
      .finished(finished[3]),
      .errors(errors[3])
  );
  tb_collar_env #(
      .GROUP (2),
      .COLLAR(15)
  ) u_type_e_72 (
      .clk(clk),
      .finished(finished[4]),
      .errors(errors[4])
  );
  tb_collar_env #(
      .GROUP (3),
      .COLLAR(1)
  ) u_type_f (
      .clk(clk),
      .finished(finished[5]),
      .errors(errors[5])
  );
  tb_collar_env #(
      .GROUP (3),
      .COLLAR(6)
  ) u_type_e_128 (
      .clk(clk),
      .finished(finished[6]),
      .errors(errors[6])
  );
  tb_collar_env #(
      .GROUP (3),
      .COLLAR(8)
  ) u_type_g (
      .clk(clk),
      .finished(finished[7]),
      .errors(errors[7])
  );

  initial begin
    int cycles;
    int total;
    bit all_finished;
    cycles = 0;
    total  = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    do begin
      @(posedge clk);
      cycles++;
      all_finished = 1;
      for (int env = 0; env < ENVS; env++) all_finished &= finished[env];
    end while (!all_finished && cycles < WATCHDOG_CYCLES);
    for (int env = 0; env < ENVS; env++) total += errors[env];
    if (!all_finished) $display("TEST FAILED watchdog after %0d cycles", cycles);
    else if (total != 0) $display("TEST FAILED %0d errors", total);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
