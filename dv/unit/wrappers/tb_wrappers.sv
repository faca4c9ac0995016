// Smoke test of the synchronizer, reset synchronizer and register file wrappers
module tb_wrappers;

  localparam int SYNC_WIDTH = 3;
  localparam logic [SYNC_WIDTH-1:0] SYNC_RESET_VALUE = 3'b101;
  localparam int RF_DEPTH = 12;
  localparam int RF_WIDTH = 16;
  localparam int RF_ADDR_WIDTH = 4;
  localparam int RANDOM_CYCLES = 4000;
  localparam realtime HALF_PERIOD = 1.111ns;

  // Clocks
  logic clk;
  logic reset_sync_clk_en;
  wire  reset_sync_clk = clk & reset_sync_clk_en;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Devices under test
  logic                     rst_n;
  logic [   SYNC_WIDTH-1:0] sync_d;
  wire  [   SYNC_WIDTH-1:0] sync_q;
  logic                     rst_in_n;
  wire                      rst_out_n;
  wire                      retimed_rst_n;
  logic                     rf_wr_en;
  logic [RF_ADDR_WIDTH-1:0] rf_wr_addr;
  logic [     RF_WIDTH-1:0] rf_wr_data;
  logic                     rf_rd_en;
  logic [RF_ADDR_WIDTH-1:0] rf_rd_addr;
  wire  [     RF_WIDTH-1:0] rf_rd_data;

  cmb_sync_2ff #(
      .WIDTH      (SYNC_WIDTH),
      .RESET_VALUE(SYNC_RESET_VALUE)
  ) u_sync_2ff (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sync_d),
      .q    (sync_q)
  );

  cmb_reset_sync u_reset_sync (
      .clk      (reset_sync_clk),
      .rst_in_n     (rst_in_n),
      .rst_out_n    (rst_out_n),
      .retimed_rst_n(retimed_rst_n)
  );

  cmb_rf_1r1w #(
      .DEPTH     (RF_DEPTH),
      .WIDTH     (RF_WIDTH),
      .ADDR_WIDTH(RF_ADDR_WIDTH)
  ) u_rf_1r1w (
      .clk    (clk),
      .wr_en  (rf_wr_en),
      .wr_addr(rf_wr_addr),
      .wr_data(rf_wr_data),
      .rd_en  (rf_rd_en),
      .rd_addr(rf_rd_addr),
      .rd_data(rf_rd_data)
  );

  // Error counting
  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  // Synchronizer reference: d delayed by two edges, reset value while in reset
  logic [SYNC_WIDTH-1:0] sync_expect_first;
  logic [SYNC_WIDTH-1:0] sync_expect;
  bit                    sync_expect_known = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_expect_first <= SYNC_RESET_VALUE;
      sync_expect       <= SYNC_RESET_VALUE;
      sync_expect_known <= 1'b1;
    end else begin
      sync_expect_first <= sync_d;
      sync_expect       <= sync_expect_first;
    end
  end

  always @(negedge clk) begin
    if (sync_expect_known) begin
      check(sync_q == sync_expect, $sformatf("sync q %b, expected %b", sync_q, sync_expect));
    end
  end

  // Register file reference: read data is the word before this cycle's write
  logic [RF_WIDTH-1:0] rf_model               [RF_DEPTH];
  bit                  rf_written             [RF_DEPTH];
  logic [RF_WIDTH-1:0] rf_expect;
  bit                  rf_expect_known = 1'b0;
  int                  rf_reads = 0;
  int                  rf_collisions = 0;

  always @(posedge clk) begin
    if (rf_rd_en) begin
      rf_expect       <= rf_model[rf_rd_addr];
      rf_expect_known <= rf_written[rf_rd_addr];
      rf_reads++;
      if (rf_wr_en && rf_wr_addr == rf_rd_addr) begin
        rf_collisions++;
      end
    end
    if (rf_wr_en) begin
      rf_model[rf_wr_addr]   <= rf_wr_data;
      rf_written[rf_wr_addr] <= 1'b1;
    end
  end

  always @(negedge clk) begin
    if (rf_expect_known) begin
      check(rf_rd_data == rf_expect, $sformatf("rf read data %h, expected %h", rf_rd_data, rf_expect
            ));
    end
  end

  // Reset synchronizer sequence
  task automatic run_reset_sync();
    int edges;

    reset_sync_clk_en = 1'b1;
    rst_in_n = 1'b0;
    repeat (2) @(posedge clk);
    #(HALF_PERIOD / 2);
    check(rst_out_n == 1'b0, "reset output not asserted under reset");
    check(retimed_rst_n == 1'b0, "retimed reset not asserted under reset");

    // Release takes exactly two edges, for both outputs
    for (int attempt = 0; attempt < 3; attempt++) begin
      @(negedge clk);
      rst_in_n = 1'b1;
      edges = 0;
      while (rst_out_n == 1'b0 && edges < 5) begin
        @(posedge clk);
        edges++;
        #(HALF_PERIOD / 2);
        check(retimed_rst_n == rst_out_n, "retimed reset released on another edge");
      end
      check(edges == 2, $sformatf("reset released after %0d edges, expected 2", edges));

      // Assertion between edges: the retimed copy follows at the next edge
      @(negedge clk);
      rst_in_n = 1'b0;
      #(HALF_PERIOD / 4);
      check(rst_out_n == 1'b0, "reset output not asserted at once");
      check(retimed_rst_n == 1'b1, "retimed reset asserted before a clock edge");
      @(posedge clk);
      #(HALF_PERIOD / 2);
      check(retimed_rst_n == 1'b0, "retimed reset not asserted at the next edge");
      @(negedge clk);
      rst_in_n = 1'b1;
      repeat (2) @(posedge clk);
      #(HALF_PERIOD / 2);
      check(rst_out_n && retimed_rst_n, "reset not released after the assertion between edges");

      // Assertion without a clock edge
      reset_sync_clk_en = 1'b0;
      #(HALF_PERIOD * 3);
      rst_in_n = 1'b0;
      #(HALF_PERIOD / 4);
      check(rst_out_n == 1'b0, "reset output not asserted while the clock is stopped");
      #(HALF_PERIOD * 3);
      check(retimed_rst_n == 1'b1, "retimed reset asserted without a clock edge");
      @(negedge clk);
      reset_sync_clk_en = 1'b1;
      @(posedge clk);
      #(HALF_PERIOD / 2);
      check(retimed_rst_n == 1'b0, "retimed reset not asserted at the first edge");
    end
  endtask

  // Random traffic on the synchronizer and register file
  task automatic drive_random();
    @(negedge clk);
    sync_d = SYNC_WIDTH'($urandom);
    rf_wr_en = ($urandom_range(3) != 0);
    rf_wr_addr = RF_ADDR_WIDTH'($urandom_range(RF_DEPTH - 1));
    rf_wr_data = RF_WIDTH'($urandom);
    rf_rd_en = ($urandom_range(2) != 0);
    rf_rd_addr = ($urandom_range(3) == 0) ? rf_wr_addr :
        RF_ADDR_WIDTH'($urandom_range(RF_DEPTH - 1));
  endtask

  int unsigned seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d", seed);

    rst_n = 1'b0;
    sync_d = '0;
    rf_wr_en = 1'b0;
    rf_wr_addr = '0;
    rf_wr_data = '0;
    rf_rd_en = 1'b0;
    rf_rd_addr = '0;
    reset_sync_clk_en = 1'b1;
    rst_in_n = 1'b0;

    run_reset_sync();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fill the register file, then random traffic with a reset in the middle
    for (int address = 0; address < RF_DEPTH; address++) begin
      @(negedge clk);
      rf_wr_en   = 1'b1;
      rf_wr_addr = RF_ADDR_WIDTH'(address);
      rf_wr_data = RF_WIDTH'($urandom);
    end

    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      drive_random();
      if (cycle == RANDOM_CYCLES / 2) begin
        rst_n = 1'b0;
      end else if (cycle == RANDOM_CYCLES / 2 + 3) begin
        rst_n = 1'b1;
      end
    end

    @(negedge clk);
    rf_wr_en = 1'b0;
    rf_rd_en = 1'b0;
    repeat (3) @(negedge clk);

    check(rf_reads > RANDOM_CYCLES / 4, $sformatf("only %0d register file reads", rf_reads));
    check(rf_collisions > 0, "no read of the address being written");
    $display("%0d checks, %0d reads, %0d read-write collisions", checks, rf_reads, rf_collisions);

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
