// Unit test of the scheduler and global register window
module tb_scheduler;

  localparam int CONTROLLERS = 5;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam realtime HALF_PERIOD = 1.111ns;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_SCHED_CTRL = 12'h004;
  localparam logic [11:0] REG_SCHED_STATUS = 12'h008;
  localparam logic [11:0] REG_BUDGET = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_DEMAND0 = 12'h020;
  localparam logic [11:0] REG_WEIGHT0 = 12'h100;

  localparam logic [31:0] CTRL_START = 32'h1;
  localparam logic [31:0] CTRL_ABORT = 32'h2;
  localparam logic [31:0] CTRL_PARALLEL = 32'h4;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  initial forever #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic                   s_reg_valid = 1'b0;
  logic                   s_reg_write = 1'b0;
  logic [           11:0] s_reg_addr = '0;
  logic [           31:0] s_reg_wdata = '0;
  wire                    s_reg_done;
  wire                    s_reg_error;
  wire  [           31:0] s_reg_rdata;
  wire  [CONTROLLERS-1:0] ctrl_start;
  wire  [CONTROLLERS-1:0] ctrl_abort;
  wire                    cfg_locked;
  logic [CONTROLLERS-1:0] ctrl_busy;
  logic [CONTROLLERS-1:0] ctrl_done;
  logic [CONTROLLERS-1:0] ctrl_fail;
  logic [CONTROLLERS-1:0] ctrl_error;
  logic [           65:0] seq_collar_enable = '1;
  logic [            3:0] seq_sequential = '0;
  logic [            1:0] flash_bank_enable = 2'b11;
  logic                   flash_parallel = 1'b1;
  logic [            1:0] flash_test = 2'b00;
  logic                   repair_busy = 1'b0;
  logic                   repair_loaded = 1'b0;
  wire                    bist_busy;
  wire                    bist_done;
  wire                    bist_fail;
  wire                    irq;
  wire  [           31:0] summary_status;

  cmb_scheduler u_scheduler (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_reg_valid      (s_reg_valid),
      .s_reg_write      (s_reg_write),
      .s_reg_addr       (s_reg_addr),
      .s_reg_wdata      (s_reg_wdata),
      .s_reg_done       (s_reg_done),
      .s_reg_error      (s_reg_error),
      .s_reg_rdata      (s_reg_rdata),
      .ctrl_start       (ctrl_start),
      .ctrl_abort       (ctrl_abort),
      .cfg_locked       (cfg_locked),
      .ctrl_busy        (ctrl_busy),
      .ctrl_done        (ctrl_done),
      .ctrl_fail        (ctrl_fail),
      .ctrl_error       (ctrl_error),
      .seq_collar_enable(seq_collar_enable),
      .seq_sequential   (seq_sequential),
      .flash_bank_enable(flash_bank_enable),
      .flash_parallel   (flash_parallel),
      .flash_test       (flash_test),
      .repair_busy      (repair_busy),
      .repair_loaded    (repair_loaded),
      .bist_busy        (bist_busy),
      .bist_done        (bist_done),
      .bist_fail        (bist_fail),
      .irq              (irq),
      .summary_status   (summary_status)
  );

  // Abstract controllers: a run takes run_length cycles and ends with the
  // programmed result, and an abort ends it two cycles later with an error.
  int unsigned      run_length      [CONTROLLERS];
  logic             run_fails       [CONTROLLERS];
  int unsigned      remaining       [CONTROLLERS];
  logic             abort_seen      [CONTROLLERS];
  int unsigned      start_count     [CONTROLLERS];
  int unsigned      abort_count     [CONTROLLERS];
  longint unsigned  start_cycle     [CONTROLLERS];
  int unsigned      most_running;

  always @(posedge clk) begin
    int unsigned running_now;
    running_now = 0;
    for (int c = 0; c < CONTROLLERS; c++) begin
      ctrl_done[c] <= 1'b0;
      if (!rst_n) begin
        ctrl_busy[c]  <= 1'b0;
        ctrl_fail[c]  <= 1'b0;
        ctrl_error[c] <= 1'b0;
      end else if (ctrl_start[c]) begin
        ctrl_busy[c]   <= 1'b1;
        ctrl_fail[c]   <= 1'b0;
        ctrl_error[c]  <= 1'b0;
        remaining[c]   = run_length[c];
        abort_seen[c]  = ctrl_abort[c];
        start_count[c] = start_count[c] + 1;
        start_cycle[c] = cycle;
      end else if (ctrl_busy[c]) begin
        if (ctrl_abort[c] && !abort_seen[c]) begin
          abort_seen[c] = 1'b1;
          remaining[c]  = (remaining[c] > 2) ? 2 : remaining[c];
        end
        if (remaining[c] <= 1) begin
          ctrl_busy[c]  <= 1'b0;
          ctrl_done[c]  <= 1'b1;
          ctrl_fail[c]  <= run_fails[c];
          ctrl_error[c] <= abort_seen[c];
        end else begin
          remaining[c] = remaining[c] - 1;
        end
      end
      if (ctrl_busy[c] && rst_n) running_now++;
    end
    if (running_now > most_running) most_running = running_now;
  end

  // Cycles of the last start write (W), abort write (A), each controller's
  // done and the rise of bist_done, as seen at the ports
  longint unsigned  write_cycle;
  longint unsigned  abort_cycle;
  longint unsigned  done_cycle      [CONTROLLERS];
  longint unsigned  end_cycle;
  logic             done_past = 1'b0;

  always @(posedge clk) begin
    if (s_reg_valid && s_reg_write && s_reg_addr == REG_SCHED_CTRL && !bist_busy
        && s_reg_wdata[0] && !s_reg_wdata[1] && !repair_busy)
      write_cycle = cycle;
    if (s_reg_valid && s_reg_write && s_reg_addr == REG_SCHED_CTRL && bist_busy
        && s_reg_wdata[1] && !s_reg_wdata[0])
      abort_cycle = cycle;
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (ctrl_done[c]) done_cycle[c] = cycle;
      if (ctrl_abort[c]) abort_count[c]++;
    end
    if (bist_done && !done_past) end_cycle = cycle;
    done_past <= bist_done;
  end

  // Release cycles of the flash banks, the first cycle with fl_test low
  longint unsigned  release_cycle   [2];
  logic [1:0]       test_past = 2'b00;

  always @(posedge clk) begin
    for (int b = 0; b < 2; b++) if (test_past[b] && !flash_test[b]) release_cycle[b] = cycle;
    test_past <= flash_test;
  end

  // Register port
  task automatic reg_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(posedge clk);
    s_reg_valid <= 1'b1;
    s_reg_write <= write;
    s_reg_addr  <= addr;
    s_reg_wdata <= wdata;
    @(posedge clk);
    s_reg_valid <= 1'b0;
    while (!s_reg_done) @(posedge clk);
    rdata = s_reg_rdata;
    error = s_reg_error;
  endtask

  task automatic fail(input string reason);
    $display("TEST FAILED %s (cycle %0d)", reason, cycle);
    $finish;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error) fail($sformatf("write of %h to %h refused", wdata, addr));
  endtask

  task automatic write_refused(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (!error) fail($sformatf("write of %h to %h accepted", wdata, addr));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    logic        error;
    reg_access(1'b0, addr, 32'd0, rdata, error);
    if (error) fail($sformatf("read of %h refused", addr));
    if (rdata !== expected) fail($sformatf("read %h: %h, expected %h", addr, rdata, expected));
  endtask

  task automatic wait_run_end;
    while (!bist_done) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic reset_controllers;
    for (int c = 0; c < CONTROLLERS; c++) begin
      run_length[c]  = 20;
      run_fails[c]   = 1'b0;
      start_count[c] = 0;
      start_cycle[c] = 0;
      done_cycle[c]  = 0;
      abort_count[c] = 0;
    end
    most_running = 0;
  endtask

  task automatic expect_cycle(input string what, input longint unsigned seen, input longint unsigned expected);
    if (seen != expected) fail($sformatf("%s in cycle %0d, expected %0d", what, seen, expected));
  endtask

  function automatic longint unsigned last_done();
    last_done = 0;
    for (int c = 0; c < CONTROLLERS; c++) if (start_count[c] != 0 && done_cycle[c] > last_done) last_done = done_cycle[c];
  endfunction

  // Start on the register port, then an abort a given number of cycles
  // after the start's request cycle, with no answer waited for in between
  task automatic start_then_abort(input logic [31:0] start_value, input int gap);
    @(posedge clk);
    s_reg_valid <= 1'b1;
    s_reg_write <= 1'b1;
    s_reg_addr  <= REG_SCHED_CTRL;
    s_reg_wdata <= start_value;
    @(posedge clk);
    s_reg_valid <= 1'b0;
    repeat (gap - 1) @(posedge clk);
    s_reg_valid <= 1'b1;
    s_reg_wdata <= CTRL_ABORT;
    @(posedge clk);
    s_reg_valid <= 1'b0;
  endtask

  function automatic logic [31:0] status_word(input logic [4:0] done_bits, input logic [4:0] fail_bits,
                                              input logic [4:0] error_bits);
    status_word = {3'b000, error_bits, 3'b000, fail_bits, 3'b000, done_bits, 4'b0000, |error_bits,
                   (|fail_bits) | (|error_bits), 1'b1, 1'b0};
  endfunction

  // Flash demand under every bank enable, in both flash modes. Banks 0 and 1
  // take weights 3 and 5 in the low bytes of WEIGHT16. Every controller runs,
  // so the flash starts whatever its demand.
  task automatic flash_bank_demand();
    write_ok(REG_BUDGET, 32'hFFFF);
    write_ok(REG_WEIGHT0 + 12'h40, 32'h0101_0503);
    for (int banks = 0; banks < 4; banks++) begin
      for (int parallel = 0; parallel < 2; parallel++) begin
        int unsigned weight0;
        int unsigned weight1;
        int unsigned demand;

        reset_controllers();
        flash_bank_enable = 2'(banks);
        flash_parallel = parallel[0];
        write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h1F00);
        wait_run_end();

        weight0 = banks[0] ? 3 : 0;
        weight1 = banks[1] ? 5 : 0;
        demand = parallel != 0 ? weight0 + weight1 : (weight0 > weight1 ? weight0 : weight1);
        if (start_count[4] != 1) fail($sformatf("flash not started with banks %b", 2'(banks)));
        expect_read(REG_DEMAND0 + 12'd16, demand);
      end
    end

    flash_bank_enable = 2'b11;
    flash_parallel = 1'b1;
    write_ok(REG_WEIGHT0 + 12'h40, 32'h0101_0101);
  endtask

  // A write to the global window whose cycle at the port is also the first
  // cycle with fl_test low
  task automatic write_at_release(input logic [11:0] addr, input logic [31:0] wdata, input logic refused);
    @(posedge clk);
    s_reg_valid <= 1'b1;
    s_reg_write <= 1'b1;
    s_reg_addr  <= addr;
    s_reg_wdata <= wdata;
    flash_test  <= 2'b00;
    @(posedge clk);
    s_reg_valid <= 1'b0;
    while (!s_reg_done) @(posedge clk);
    if (s_reg_error != refused) fail($sformatf("write of %h to %h in the release cycle: error %b", wdata, addr,
                                               s_reg_error));
  endtask

  // A write to the global window in the cycle after the first cycle with
  // fl_test low
  task automatic write_after_release(input logic [11:0] addr, input logic [31:0] wdata);
    @(posedge clk);
    flash_test <= 2'b00;
    write_ok(addr, wdata);
  endtask

  task automatic hold_banks(input logic [1:0] banks);
    @(posedge clk);
    flash_test <= banks;
    repeat (2) @(posedge clk);
  endtask

  // Flash demand with held banks. Banks 0 and 1 weigh 3 and 5, and the flash
  // controller runs alone.
  task automatic held_flash_demand();
    write_ok(REG_WEIGHT0 + 12'h40, 32'h0101_0503);
    for (int held = 0; held < 4; held++) begin
      for (int banks = 0; banks < 4; banks++) begin
        for (int parallel = 0; parallel < 2; parallel++) begin
          logic [1:0] covered;
          int unsigned demand;

          reset_controllers();
          hold_banks(2'(held));
          flash_bank_enable = 2'(banks);
          flash_parallel = parallel[0];
          write_ok(REG_SCHED_CTRL, CTRL_START | 32'h1000);
          wait_run_end();

          covered = 2'(banks) | 2'(held);
          if (parallel != 0 || held != 0) demand = (covered[0] ? 3 : 0) + (covered[1] ? 5 : 0);
          else demand = covered[1] ? 5 : (covered[0] ? 3 : 0);
          expect_read(REG_DEMAND0 + 12'd16, demand);
          expect_cycle("flash start", start_cycle[4], write_cycle + 4);
        end
      end
    end
    hold_banks(2'b00);
    flash_bank_enable = 2'b11;
    flash_parallel = 1'b1;
  endtask

  // Controller 3 waits beside held bank 0 (weight 10, BUDGET 12) while the
  // flash controller, with bank 1 enabled, runs. Bank 0 is released
  // release_delay cycles after the cycle following the flash done, or before
  // that done when release_delay is negative.
  task automatic flash_beside_held(input int release_delay);
    reset_controllers();
    run_length[4] = 30;
    flash_bank_enable = 2'b10;
    hold_banks(2'b01);
    write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h1800);
    if (release_delay < 0) begin
      while (!(ctrl_busy[4] && remaining[4] == 10)) @(posedge clk);
      @(posedge clk);
      flash_test <= 2'b00;
    end else begin
      while (!ctrl_done[4]) @(posedge clk);
      repeat (release_delay) @(posedge clk);
      flash_test <= 2'b00;
    end
    wait_run_end();
    expect_read(REG_DEMAND0 + 12'd16, 32'd11);
    expect_cycle("flash start", start_cycle[4], write_cycle + 4);
    if (release_delay < 0) expect_cycle("controller 3 start", start_cycle[3], done_cycle[4] + 3);
    else expect_cycle("controller 3 start", start_cycle[3], release_cycle[0] + 3);
    if (release_cycle[0] != done_cycle[4] + 1 + longint'(release_delay) && release_delay >= 0)
      fail($sformatf("bank released in %0d, flash done in %0d", release_cycle[0], done_cycle[4]));
    expect_read(REG_SCHED_STATUS, status_word(5'h18, 5'h00, 5'h00));
    flash_bank_enable = 2'b11;
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog");
  end

  // Scenarios
  initial begin
    reset_controllers();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    expect_read(REG_ID, 32'hC3B1_0103);
    expect_read(REG_SCHED_STATUS, 32'd0);
    expect_read(REG_BUDGET, 32'h0000_FFFF);
    expect_read(REG_WEIGHT0 + 12'h40, 32'h0101_0101);

    if ($test$plusargs("held")) begin
      // Bank 0 is held at weight 10. BUDGET cannot go below it, and its
      // weight byte cannot change while it is held.
      write_ok(REG_WEIGHT0 + 12'h40, 32'h0101_010A);
      hold_banks(2'b01);
      write_refused(REG_BUDGET, 32'd9);
      write_ok(REG_BUDGET, 32'd10);
      write_refused(REG_WEIGHT0 + 12'h40, 32'h0101_010B);
      write_ok(REG_WEIGHT0 + 12'h40, 32'h0302_070A);
      expect_read(REG_WEIGHT0 + 12'h40, 32'h0302_070A);
      write_ok(REG_BUDGET, 32'd17);
      hold_banks(2'b11);
      write_refused(REG_WEIGHT0 + 12'h40, 32'h0302_080A);
      write_refused(REG_BUDGET, 32'd16);
      write_ok(REG_BUDGET, 32'd17);
      write_ok(REG_WEIGHT0 + 12'h40, 32'h0101_070A);
      expect_read(REG_WEIGHT0 + 12'h40, 32'h0101_070A);
      expect_read(REG_BUDGET, 32'd17);

      // The write is judged on fl_test in the cycle before it reaches the
      // port, so a write in the release cycle is still refused
      write_at_release(REG_BUDGET, 32'd9, 1'b1);
      hold_banks(2'b01);
      write_at_release(REG_WEIGHT0 + 12'h40, 32'h0101_0109, 1'b1);
      write_ok(REG_BUDGET, 32'd9);
      write_ok(REG_WEIGHT0 + 12'h40, 32'h0101_0109);
      write_ok(REG_WEIGHT0 + 12'h40, 32'h0101_010A);
      write_ok(REG_BUDGET, 32'd12);

      // Controller 3 (demand 8) fits BUDGET but not beside the held bank. It
      // launches in R + 2 of the release and starts in R + 3.
      reset_controllers();
      hold_banks(2'b01);
      write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h0800);
      repeat (60) @(posedge clk);
      if (start_count[3] != 0) fail("controller 3 launched beside the held bank");
      flash_test <= 2'b00;
      wait_run_end();
      expect_read(REG_DEMAND0 + 12'd12, 32'd8);
      expect_cycle("controller 3 start", start_cycle[3], release_cycle[0] + 3);
      expect_read(REG_SCHED_STATUS, status_word(5'h08, 5'h00, 5'h00));

      // Series mode waits for the release with the lowest pending
      // controller, and the flash controller behind it does not overtake
      reset_controllers();
      flash_bank_enable = 2'b10;
      hold_banks(2'b01);
      write_ok(REG_SCHED_CTRL, CTRL_START | 32'h1F00);
      repeat (40) @(posedge clk);
      if (start_count[0] != 0 || start_count[4] != 0) fail("series run launched beside the held bank");
      flash_test <= 2'b00;
      wait_run_end();
      expect_cycle("controller 0 start", start_cycle[0], release_cycle[0] + 3);
      for (int c = 1; c < CONTROLLERS; c++)
        expect_cycle($sformatf("controller %0d start", c), start_cycle[c], done_cycle[c-1] + 3);
      expect_read(REG_DEMAND0 + 12'd16, 32'd11);
      flash_bank_enable = 2'b11;

      // A bank that is never released keeps the controller pending until
      // an abort rejects it
      reset_controllers();
      hold_banks(2'b01);
      write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h0800);
      repeat (200) @(posedge clk);
      if (!bist_busy || start_count[3] != 0) fail("pending controller lost beside the held bank");
      write_ok(REG_SCHED_CTRL, CTRL_ABORT);
      wait_run_end();
      expect_read(REG_SCHED_STATUS, status_word(5'h00, 5'h00, 5'h08));
      flash_test <= 2'b00;

      // The flash controller fits beside its own held bank, and the held
      // bank is charged again from D + 2 of its done until R + 1
      for (int release_delay = -1; release_delay <= 3; release_delay++) flash_beside_held(release_delay);

      // Sequencers one at a time beside held bank 0. BUDGET 20 takes two of
      // them (demand 8), and beside the bank only one fits, so each launches
      // when the one before ends and returns its demand.
      reset_controllers();
      write_ok(REG_BUDGET, 32'd20);
      hold_banks(2'b01);
      write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h0F00);
      wait_run_end();
      if (most_running != 1) fail($sformatf("%0d sequencers ran at once beside the held bank", most_running));
      expect_cycle("controller 0 start", start_cycle[0], write_cycle + 4);
      for (int c = 1; c < 4; c++)
        expect_cycle($sformatf("controller %0d start", c), start_cycle[c], done_cycle[c-1] + 3);
      expect_read(REG_SCHED_STATUS, status_word(5'h0F, 5'h00, 5'h00));
      hold_banks(2'b00);

      // Flash demand with held banks
      write_ok(REG_BUDGET, 32'hFFFF);
      held_flash_demand();

      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("flash_held")) begin
      // Both banks held (weights 3 and 5). A refused write leaves its
      // register as it was, and a write one cycle after the release is
      // judged on fl_test low.
      write_ok(REG_WEIGHT0 + 12'h40, 32'h0101_0503);
      write_ok(REG_BUDGET, 32'd12);
      hold_banks(2'b11);
      write_refused(REG_BUDGET, 32'd7);
      expect_read(REG_BUDGET, 32'd12);
      write_refused(REG_WEIGHT0 + 12'h40, 32'h0101_0504);
      expect_read(REG_WEIGHT0 + 12'h40, 32'h0101_0503);
      write_refused(REG_WEIGHT0 + 12'h40, 32'h0101_0603);
      expect_read(REG_WEIGHT0 + 12'h40, 32'h0101_0503);
      write_ok(REG_BUDGET, 32'd8);
      expect_read(REG_BUDGET, 32'd8);
      write_after_release(REG_BUDGET, 32'd7);
      expect_read(REG_BUDGET, 32'd7);
      write_ok(REG_BUDGET, 32'd12);

      // Controller 3 (demand 8) beside both banks. Releasing bank 0 leaves
      // 8 + 5 over 12, so it waits for bank 1.
      reset_controllers();
      hold_banks(2'b11);
      write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h0800);
      repeat (30) @(posedge clk);
      flash_test <= 2'b10;
      repeat (30) @(posedge clk);
      if (start_count[3] != 0) fail("controller 3 launched beside held bank 1");
      flash_test <= 2'b00;
      wait_run_end();
      expect_cycle("controller 3 start", start_cycle[3], release_cycle[1] + 3);
      if (release_cycle[1] <= release_cycle[0]) fail("bank 1 released before bank 0");

      // Releasing bank 1 first leaves 8 + 3 within 12
      reset_controllers();
      hold_banks(2'b11);
      write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h0800);
      repeat (30) @(posedge clk);
      flash_test <= 2'b01;
      wait_run_end();
      expect_cycle("controller 3 start", start_cycle[3], release_cycle[1] + 3);
      if (flash_test != 2'b01) fail("bank 0 released early");
      flash_test <= 2'b00;

      // Bank 0 held (weight 10), flash on bank 1 (DEMAND4 11), sequencer 0
      // sequential at weight 5 and controller 3 at 8, BUDGET 20. Controller
      // 0 launches first, controller 3 does not fit beside it and the held
      // bank, and the flash controller does. Once 0 ends, controller 3 fits
      // beside the flash demand, which covers the bank up to D + 1 of the
      // flash done, so it starts in D + 3 of controller 0. With 0 ending one
      // cycle before the flash, that decision is D + 1 of the flash done,
      // the last one in which the bank is not charged.
      write_ok(REG_WEIGHT0 + 12'h40, 32'h0101_010A);
      write_ok(REG_WEIGHT0, 32'h0101_0105);
      write_ok(REG_BUDGET, 32'd20);
      seq_sequential = 4'b0001;
      flash_bank_enable = 2'b10;
      for (int length = 20; length <= 100; length += 80) begin
        reset_controllers();
        run_length[0] = length;
        run_length[4] = 100;
        hold_banks(2'b01);
        write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h1900);
        wait_run_end();
        expect_read(REG_DEMAND0, 32'd5);
        expect_read(REG_DEMAND0 + 12'd12, 32'd8);
        expect_read(REG_DEMAND0 + 12'd16, 32'd11);
        expect_cycle("controller 0 start", start_cycle[0], write_cycle + 4);
        expect_cycle("controller 4 start", start_cycle[4], write_cycle + 5);
        expect_cycle("controller 3 start", start_cycle[3], done_cycle[0] + 3);
        if (length == 100) expect_cycle("controller 0 done", done_cycle[0], done_cycle[4] - 1);
        else if (start_cycle[3] >= done_cycle[4]) fail("controller 3 did not start during the flash run");
        expect_cycle("run end", end_cycle, (done_cycle[3] > done_cycle[4] ? done_cycle[3] : done_cycle[4]) + 2);
        expect_read(REG_SCHED_STATUS, status_word(5'h19, 5'h00, 5'h00));
        if (flash_test != 2'b01) fail("bank 0 released early");
      end
      flash_test <= 2'b00;

      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("abort_early")) begin
      // An abort A cycles after the start. In W + 2 it rejects everything,
      // from W + 3 on the controllers started by A are aborted in A + 1 and
      // the others rejected. Every demand fits, so the starts fall in
      // W + 4 to W + 8 in parallel mode.
      for (int gap = 2; gap <= 10; gap++) begin
        for (int parallel = 0; parallel < 2; parallel++) begin
          logic [4:0] started;
          reset_controllers();
          for (int c = 0; c < CONTROLLERS; c++) run_length[c] = 40;
          start_then_abort((parallel != 0 ? CTRL_PARALLEL : 32'd0) | CTRL_START | 32'h1F00, gap);
          wait_run_end();
          expect_cycle("abort write", abort_cycle, write_cycle + longint'(gap));
          started = '0;
          for (int c = 0; c < CONTROLLERS; c++) begin
            logic expect_start;
            expect_start = (parallel != 0) ? (write_cycle + 4 + longint'(c) <= abort_cycle)
                                           : (c == 0 && write_cycle + 4 <= abort_cycle);
            if (start_count[c] != (expect_start ? 1 : 0))
              fail($sformatf("gap %0d parallel %0d: controller %0d started %0d times", gap, parallel, c,
                             start_count[c]));
            if (expect_start) begin
              started[c] = 1'b1;
              expect_cycle($sformatf("controller %0d start", c), start_cycle[c],
                           write_cycle + 4 + ((parallel != 0) ? longint'(c) : 0));
            end
          end
          if (started == '0) expect_cycle("run end", end_cycle, abort_cycle + 2);
          else expect_cycle("run end", end_cycle, last_done() + 2);
          expect_read(REG_SCHED_STATUS, status_word(started, 5'h00, 5'h1F));
        end
      end

      // An abort from two cycles before a controller's done to two cycles
      // after it reaches the controller only while its done is still ahead
      for (int offset = -1; offset <= 3; offset++) begin
        reset_controllers();
        run_length[0] = 12;
        for (int c = 1; c < CONTROLLERS; c++) run_length[c] = 60;
        start_then_abort(CTRL_START | CTRL_PARALLEL | 32'h1F00, 4 + 12 + offset);
        wait_run_end();
        if (abort_count[0] != ((abort_cycle < done_cycle[0]) ? 1 : 0))
          fail($sformatf("controller 0 got %0d aborts (abort %0d, done %0d)", abort_count[0], abort_cycle,
                         done_cycle[0]));
        for (int c = 1; c < CONTROLLERS; c++) begin
          if (abort_count[c] != 1) fail($sformatf("controller %0d got %0d aborts", c, abort_count[c]));
        end
        expect_cycle("run end", end_cycle, last_done() + 2);
      end
      $display("TEST PASSED");
      $finish;
    end

    // Parallel launch with headroom. Every collar and bank is enabled at
    // weight 1, so the sequencers demand 8 each and the flash 2.
    write_ok(REG_BUDGET, 32'd18);
    write_ok(REG_IRQ_ENABLE, 32'd1);
    run_length[0] = 30;
    run_length[1] = 30;
    run_length[2] = 10;
    run_length[3] = 10;
    run_length[4] = 10;
    write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h1F00);
    if (!bist_busy) fail("not busy after start");

    // Locked registers during the run
    write_refused(REG_BUDGET, 32'd100);
    write_refused(REG_WEIGHT0, 32'h0505_0505);
    write_refused(REG_SCHED_CTRL, CTRL_START);
    write_refused(REG_SCHED_CTRL, CTRL_PARALLEL);
    expect_read(REG_BUDGET, 32'd18);
    expect_read(REG_WEIGHT0, 32'h0101_0101);
    wait_run_end();

    expect_read(REG_SCHED_STATUS, status_word(5'h1F, 5'h00, 5'h00));
    for (int c = 0; c < 4; c++) expect_read(REG_DEMAND0 + 12'(4 * c), 32'd8);
    expect_read(REG_DEMAND0 + 12'd16, 32'd2);
    if (bist_fail) fail("bist_fail on a passing run");
    if (!irq) fail("no irq at the end of the run");
    if (most_running != 3) fail($sformatf("%0d controllers ran at once, expected 3", most_running));
    if (start_cycle[4] > start_cycle[2]) fail("flash waited behind sequencer 2");

    // Controllers 0, 1 and 4 on the first three decisions, then 2 and 3 as
    // 0 and 1 end and free their demand
    expect_cycle("controller 0 start", start_cycle[0], write_cycle + 4);
    expect_cycle("controller 1 start", start_cycle[1], write_cycle + 5);
    expect_cycle("controller 4 start", start_cycle[4], write_cycle + 6);
    expect_cycle("controller 2 start", start_cycle[2], done_cycle[0] + 3);
    expect_cycle("controller 3 start", start_cycle[3], done_cycle[1] + 3);
    expect_cycle("run end", end_cycle, last_done() + 2);
    write_ok(REG_IRQ_STATUS, 32'd1);
    @(posedge clk);
    if (irq) fail("irq still high after clearing");

    // Over budget: the sequencers are rejected and the flash runs
    reset_controllers();
    write_ok(REG_BUDGET, 32'd7);
    write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h1F00);
    wait_run_end();
    for (int c = 0; c < 4; c++) begin
      if (start_count[c] != 0) fail($sformatf("sequencer %0d started over budget", c));
    end
    if (start_count[4] != 1) fail("flash not started");
    expect_cycle("flash start after rejections", start_cycle[4], write_cycle + 4);
    expect_read(REG_SCHED_STATUS, status_word(5'h10, 5'h00, 5'h0F));
    if (!bist_fail) fail("bist_fail low with rejected controllers");

    // Weights change the demand. Group 2 collar 9 at weight 5 makes its
    // type E sum 12.
    reset_controllers();
    write_ok(REG_BUDGET, 32'hFFFF);
    write_ok(REG_WEIGHT0 + 12'h24, 32'h0101_0501);
    seq_sequential = 4'b0001;
    flash_parallel = 1'b0;
    write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h1F00);
    wait_run_end();
    expect_read(REG_DEMAND0, 32'd1);
    expect_read(REG_DEMAND0 + 12'd8, 32'd12);
    expect_read(REG_DEMAND0 + 12'd16, 32'd1);
    seq_sequential = 4'b0000;
    flash_parallel = 1'b1;
    write_ok(REG_WEIGHT0 + 12'h24, 32'h0101_0101);

    // The TCAMs, bus positions 64 and 65, take weights 66 and 67 in the upper
    // bytes of WEIGHT16 and form group 2's type H sum
    reset_controllers();
    write_ok(REG_WEIGHT0 + 12'h40, 32'h0905_0303);
    expect_read(REG_WEIGHT0 + 12'h40, 32'h0905_0303);
    write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h1F00);
    wait_run_end();
    expect_read(REG_DEMAND0 + 12'd8, 32'd14);
    expect_read(REG_DEMAND0 + 12'd16, 32'd6);
    reset_controllers();
    seq_collar_enable[65] = 1'b0;
    write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h1F00);
    wait_run_end();
    expect_read(REG_DEMAND0 + 12'd8, 32'd8);
    reset_controllers();
    seq_collar_enable[65] = 1'b1;
    seq_sequential = 4'b0100;
    write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h1F00);
    wait_run_end();
    expect_read(REG_DEMAND0 + 12'd8, 32'd9);
    expect_read(REG_DEMAND0 + 12'd12, 32'd8);
    seq_sequential = 4'b0000;
    write_ok(REG_WEIGHT0 + 12'h40, 32'h0101_0101);

    // Series mode with one failing controller
    reset_controllers();
    run_fails[2] = 1'b1;
    write_ok(REG_SCHED_CTRL, CTRL_START | 32'h1F00);
    wait_run_end();
    if (most_running != 1) fail("series mode overlapped controllers");
    expect_cycle("controller 0 start", start_cycle[0], write_cycle + 4);
    for (int c = 1; c < CONTROLLERS; c++)
      expect_cycle($sformatf("controller %0d start", c), start_cycle[c], done_cycle[c-1] + 3);
    expect_cycle("run end", end_cycle, done_cycle[4] + 2);
    for (int c = 1; c < CONTROLLERS; c++) begin
      if (start_cycle[c] <= start_cycle[c-1]) fail("series mode out of order");
    end
    expect_read(REG_SCHED_STATUS, status_word(5'h1F, 5'h04, 5'h00));
    if (!bist_fail) fail("bist_fail low with a failing controller");

    // Abort with two running and three waiting for headroom
    reset_controllers();
    write_ok(REG_BUDGET, 32'd16);
    for (int c = 0; c < CONTROLLERS; c++) run_length[c] = 200;
    write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h1F00);
    repeat (20) @(posedge clk);
    write_refused(REG_SCHED_CTRL, CTRL_ABORT | CTRL_START);
    write_ok(REG_SCHED_CTRL, CTRL_ABORT);
    wait_run_end();
    if (start_count[2] != 0 || start_count[3] != 0 || start_count[4] != 0)
      fail("a waiting controller started after the abort");
    expect_read(REG_SCHED_STATUS, status_word(5'h03, 5'h00, 5'h1F));

    // Series mode over budget: the sequencers are rejected and the flash runs
    reset_controllers();
    write_ok(REG_BUDGET, 32'd7);
    write_ok(REG_SCHED_CTRL, CTRL_START | 32'h1F00);
    wait_run_end();
    for (int c = 0; c < 4; c++) begin
      if (start_count[c] != 0) fail($sformatf("sequencer %0d started over budget in series mode", c));
    end
    if (start_count[4] != 1) fail("flash not started in series mode");
    expect_cycle("flash start after rejections in series mode", start_cycle[4], write_cycle + 4);
    expect_read(REG_SCHED_STATUS, status_word(5'h10, 5'h00, 5'h0F));
    write_ok(REG_BUDGET, 32'hFFFF);

    // Abort in the cycle a controller ends: only the others are aborted.
    // The abort is swept over the last cycles of controller 0.
    for (int cycles_left = 1; cycles_left <= 4; cycles_left++) begin
      reset_controllers();
      for (int c = 1; c < CONTROLLERS; c++) run_length[c] = 200;
      run_length[0] = 40;
      write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h1F00);
      while (!(ctrl_busy[0] && remaining[0] == cycles_left)) @(posedge clk);
      write_ok(REG_SCHED_CTRL, CTRL_ABORT);
      wait_run_end();
    end

    // Start refusals
    repair_busy = 1'b1;
    write_refused(REG_SCHED_CTRL, CTRL_START | 32'h1F00);
    repair_busy = 1'b0;
    write_refused(REG_SCHED_CTRL, CTRL_START | CTRL_ABORT);
    write_refused(REG_SCHED_STATUS, 32'd0);
    if (bist_busy) fail("refused start made the scheduler busy");

    // Flash demand with banks disabled
    flash_bank_demand();

    $display("TEST PASSED");
    $finish;
  end

endmodule
