// Collar unit test: one collar of every memory type, with the group widths
module tb_collar #(
    // One bit an environment, A, B, C, D, E of 72 bits, F, E of 128 bits, G
    parameter bit [7:0] ENABLE = 8'hFF
);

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

  if (ENABLE[0]) begin : g_type_a
    tb_collar_env #(
        .GROUP (0),
        .COLLAR(0)
    ) u_type_a (
        .clk(clk),
        .finished(finished[0]),
        .errors(errors[0])
    );
  end else begin : g_type_a_off
    assign finished[0] = 1'b1;
    assign errors[0] = 0;
  end

  if (ENABLE[1]) begin : g_type_b
    tb_collar_env #(
        .GROUP (0),
        .COLLAR(4)
    ) u_type_b (
        .clk(clk),
        .finished(finished[1]),
        .errors(errors[1])
    );
  end else begin : g_type_b_off
    assign finished[1] = 1'b1;
    assign errors[1] = 0;
  end

  if (ENABLE[2]) begin : g_type_c
    tb_collar_env #(
        .GROUP (0),
        .COLLAR(9)
    ) u_type_c (
        .clk(clk),
        .finished(finished[2]),
        .errors(errors[2])
    );
  end else begin : g_type_c_off
    assign finished[2] = 1'b1;
    assign errors[2] = 0;
  end

  if (ENABLE[3]) begin : g_type_d
    tb_collar_env #(
        .GROUP (2),
        .COLLAR(3)
    ) u_type_d (
        .clk(clk),
        .finished(finished[3]),
        .errors(errors[3])
    );
  end else begin : g_type_d_off
    assign finished[3] = 1'b1;
    assign errors[3] = 0;
  end

  if (ENABLE[4]) begin : g_type_e_72
    tb_collar_env #(
        .GROUP (2),
        .COLLAR(15)
    ) u_type_e_72 (
        .clk(clk),
        .finished(finished[4]),
        .errors(errors[4])
    );
  end else begin : g_type_e_72_off
    assign finished[4] = 1'b1;
    assign errors[4] = 0;
  end

  if (ENABLE[5]) begin : g_type_f
    tb_collar_env #(
        .GROUP (3),
        .COLLAR(1)
    ) u_type_f (
        .clk(clk),
        .finished(finished[5]),
        .errors(errors[5])
    );
  end else begin : g_type_f_off
    assign finished[5] = 1'b1;
    assign errors[5] = 0;
  end

  if (ENABLE[6]) begin : g_type_e_128
    tb_collar_env #(
        .GROUP (3),
        .COLLAR(6)
    ) u_type_e_128 (
        .clk(clk),
        .finished(finished[6]),
        .errors(errors[6])
    );
  end else begin : g_type_e_128_off
    assign finished[6] = 1'b1;
    assign errors[6] = 0;
  end

  if (ENABLE[7]) begin : g_type_g
    tb_collar_env #(
        .GROUP (3),
        .COLLAR(8)
    ) u_type_g (
        .clk(clk),
        .finished(finished[7]),
        .errors(errors[7])
    );
  end else begin : g_type_g_off
    assign finished[7] = 1'b1;
    assign errors[7] = 0;
  end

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
