`timescale 1ps / 1ps
// Unit testbench for test access: TAP, crossing, arbiter and APB slave
module cmb_access_tb;

  localparam logic [31:0] IDCODE_VALUE = 32'h1C3B_1001;
  localparam int CLK_HALF_PS = 1111;
  localparam int BLOCK_COUNT = 7;
  localparam int REGISTER_COUNT = 64;
  localparam int ACCESS_WIDTH = 49;

  // Instructions
  localparam logic [3:0] IR_IDCODE = 4'b0001;
  localparam logic [3:0] IR_REG_ACCESS = 4'b1000;
  localparam logic [3:0] IR_STATUS = 4'b1001;
  localparam logic [3:0] IR_BYPASS = 4'b1111;
  localparam logic [3:0] IR_CAPTURE = 4'b0101;

  // Model offsets
  localparam logic [11:0] OFFSET_POP = 12'h100;
  localparam logic [11:0] OFFSET_ID = 12'h104;
  localparam logic [11:0] OFFSET_ERROR = 12'h200;
  localparam logic [11:0] OFFSET_HANG = 12'h800;
  localparam logic [31:0] ID_BASE = 32'hB10C_0000;
  localparam logic [15:0] ADDRESS_NOP = 16'h0104;

  // Summary status fields used by the STATUS test
  localparam int SUMMARY_DONE = 0;
  localparam int SUMMARY_FAIL = 1;
  localparam int SUMMARY_BUSY = 2;

  // Clocks and resets
  logic clk = 1'b0;
  logic rst_in_n = 1'b1;
  logic por_in_n = 1'b1;
  logic rst_n;
  logic retimed_rst_n;
  logic por_rst_n;
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tck_rst_n;
  logic tck_por_rst_n;
  logic tdo;
  logic tdo_en;
  logic [31:0] summary_status = 32'h0;

  always #(CLK_HALF_PS) clk = ~clk;

  // As in the top, por_n also asserts the warm reset, and the register path
  // resets on the retimed copy while the blocks reset on rst_n itself
  logic unused_por_retimed_rst_n;
  logic unused_tck_retimed_rst_n;
  logic unused_tck_por_retimed_rst_n;

  cmb_reset_sync u_clk_reset (
      .clk(clk),
      .rst_in_n(rst_in_n && por_in_n),
      .rst_out_n(rst_n),
      .retimed_rst_n(retimed_rst_n)
  );

  cmb_reset_sync u_por_reset (
      .clk(clk),
      .rst_in_n(por_in_n),
      .rst_out_n(por_rst_n),
      .retimed_rst_n(unused_por_retimed_rst_n)
  );

  cmb_reset_sync u_tck_reset (
      .clk(tck),
      .rst_in_n(trst_n),
      .rst_out_n(tck_rst_n),
      .retimed_rst_n(unused_tck_retimed_rst_n)
  );

  cmb_reset_sync u_tck_por_reset (
      .clk(tck),
      .rst_in_n(por_in_n),
      .rst_out_n(tck_por_rst_n),
      .retimed_rst_n(unused_tck_por_retimed_rst_n)
  );

  // The scheduler clears its summary in reset
  logic [31:0] summary_in_reset;
  assign summary_in_reset = rst_n ? summary_status : 32'h0;

  // TAP and crossing
  logic tap_reset;
  logic tap_idle;
  logic tap_capture_ir;
  logic tap_capture_dr;
  logic tap_shift_dr;
  logic tap_update_dr;
  logic reg_access_select;
  logic reg_access_tdo;
  logic [31:0] status_snapshot;

  logic tap_valid;
  logic tap_write;
  logic [15:0] tap_addr;
  logic [31:0] tap_wdata;
  logic tap_done;
  logic tap_error;
  logic [31:0] tap_rdata;

  cmb_tap #(
      .IDCODE_VALUE(IDCODE_VALUE)
  ) u_tap (
      .tck(tck),
      .trst_n(trst_n),
      .tck_rst_n(tck_rst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .tap_reset(tap_reset),
      .tap_idle(tap_idle),
      .tap_capture_ir(tap_capture_ir),
      .tap_capture_dr(tap_capture_dr),
      .tap_shift_dr(tap_shift_dr),
      .tap_update_dr(tap_update_dr),
      .reg_access_select(reg_access_select),
      .reg_access_tdo(reg_access_tdo),
      .status_snapshot(status_snapshot)
  );

  cmb_tap_regif u_regif (
      .tck(tck),
      .tck_por_rst_n(tck_por_rst_n),
      .tck_rst_n(tck_rst_n),
      .tdi(tdi),
      .tap_reset(tap_reset),
      .tap_idle(tap_idle),
      .tap_capture_ir(tap_capture_ir),
      .tap_capture_dr(tap_capture_dr),
      .tap_shift_dr(tap_shift_dr),
      .tap_update_dr(tap_update_dr),
      .reg_access_select(reg_access_select),
      .reg_access_tdo(reg_access_tdo),
      .status_snapshot(status_snapshot),
      .clk(clk),
      .por_rst_n(por_rst_n),
      .rst_n(retimed_rst_n),
      .summary_status(summary_in_reset),
      .m_reg_valid(tap_valid),
      .m_reg_write(tap_write),
      .m_reg_addr(tap_addr),
      .m_reg_wdata(tap_wdata),
      .m_reg_done(tap_done),
      .m_reg_error(tap_error),
      .m_reg_rdata(tap_rdata)
  );

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic apb_valid;
  logic apb_write;
  logic [15:0] apb_addr;
  logic [31:0] apb_wdata;
  logic apb_done;
  logic apb_error;
  logic [31:0] apb_rdata;

  cmb_apb_slave u_apb (
      .clk(clk),
      .rst_n(retimed_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_reg_valid(apb_valid),
      .m_reg_write(apb_write),
      .m_reg_addr(apb_addr),
      .m_reg_wdata(apb_wdata),
      .m_reg_done(apb_done),
      .m_reg_error(apb_error),
      .m_reg_rdata(apb_rdata)
  );

  // Arbiter and blocks
  logic [BLOCK_COUNT-1:0] blk_valid;
  logic blk_write;
  logic [11:0] blk_addr;
  logic [31:0] blk_wdata;
  logic [BLOCK_COUNT-1:0] blk_done;
  logic [BLOCK_COUNT-1:0] blk_error;
  logic [BLOCK_COUNT*32-1:0] blk_rdata;

  cmb_reg_arbiter u_arbiter (
      .clk(clk),
      .rst_n(retimed_rst_n),
      .s_tap_valid(tap_valid),
      .s_tap_write(tap_write),
      .s_tap_addr(tap_addr),
      .s_tap_wdata(tap_wdata),
      .s_tap_done(tap_done),
      .s_tap_error(tap_error),
      .s_tap_rdata(tap_rdata),
      .s_apb_valid(apb_valid),
      .s_apb_write(apb_write),
      .s_apb_addr(apb_addr),
      .s_apb_wdata(apb_wdata),
      .s_apb_done(apb_done),
      .s_apb_error(apb_error),
      .s_apb_rdata(apb_rdata),
      .m_blk_valid(blk_valid),
      .m_blk_write(blk_write),
      .m_blk_addr(blk_addr),
      .m_blk_wdata(blk_wdata),
      .s_blk_done(blk_done),
      .s_blk_error(blk_error),
      .s_blk_rdata(blk_rdata)
  );

  cmb_access_block_model #(
      .BLOCK_COUNT(BLOCK_COUNT),
      .RETIMED_BLOCKS(7'b100_0000)
  ) u_blocks (
      .clk(clk),
      .rst_n(rst_n),
      .retimed_rst_n(retimed_rst_n),
      .blk_valid(blk_valid),
      .blk_write(blk_write),
      .blk_addr(blk_addr),
      .blk_wdata(blk_wdata),
      .blk_done(blk_done),
      .blk_error(blk_error),
      .blk_rdata(blk_rdata)
  );

  // Drivers
  cmb_tap_bfm tap (
      .tck(tck),
      .tms(tms),
      .tdi(tdi),
      .trst_n(trst_n),
      .tdo(tdo),
      .tdo_en(tdo_en)
  );

  cmb_apb_bfm apb (
      .clk(clk),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // Bookkeeping
  int errors = 0;
  longint clk_count = 0;
  longint max_cycles = 4_000_000;
  int seed = 1;
  string test_name = "tap_basic";

  always @(posedge clk) begin
    clk_count++;
    if (clk_count > max_cycles) begin
      $display("TEST FAILED %s: cycle watchdog after %0d cycles", test_name, clk_count);
      $finish;
    end
  end

  function automatic void fail(input string message);
    $display("TEST FAILED %s: %s (time %0t)", test_name, message, $time);
    errors++;
  endfunction

  task automatic clk_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Expected register contents, from the block rules
  logic [31:0] expected_registers[BLOCK_COUNT][REGISTER_COUNT];
  int expected_pops[BLOCK_COUNT];

  function automatic void predict(input logic write, input logic [15:0] address,
                                  input logic [31:0] wdata, output logic error,
                                  output logic [31:0] rdata);
    int window = int'(address[15:12]);
    logic [11:0] offset = address[11:0];
    error = 1'b1;
    rdata = 32'h0;
    if (window >= BLOCK_COUNT || address[1:0] != 2'b00) return;
    if (offset < 12'h100) begin
      error = 1'b0;
      if (write) expected_registers[window][offset[7:2]] = wdata;
      else rdata = expected_registers[window][offset[7:2]];
    end else if (offset == OFFSET_POP) begin
      error = 1'b0;
      if (write) expected_pops[window]++;
      else rdata = expected_pops[window];
    end else if (offset == OFFSET_ID && !write) begin
      error = 1'b0;
      rdata = ID_BASE | window;
    end
  endfunction

  function automatic int total_requests();
    return u_blocks.requests;
  endfunction

  // Take the pop counts from the model after a test step whose effect is
  // allowed to be zero or one pop, and check that bound.
  function automatic void accept_pops(input int window, input int pops_before, input int most);
    int delta = u_blocks.pops[window] - pops_before;
    if (delta < 0 || delta > most) fail($sformatf("window %0d popped %0d times", window, delta));
    expected_pops[window] = u_blocks.pops[window];
  endfunction

  function automatic void check_pops();
    for (int window = 0; window < BLOCK_COUNT; window++) begin
      if (u_blocks.pops[window] != expected_pops[window]) begin
        fail($sformatf(
             "window %0d pops %0d, expected %0d",
             window,
             u_blocks.pops[window],
             expected_pops[window]
             ));
      end
    end
  endfunction

  function automatic void check_registers();
    for (int window = 0; window < BLOCK_COUNT; window++) begin
      for (int word = 0; word < REGISTER_COUNT; word++) begin
        if (u_blocks.registers[window][word] !== expected_registers[window][word]) begin
          fail($sformatf(
               "window %0d register %0d is 0x%08h, expected 0x%08h",
               window,
               word,
               u_blocks.registers[window][word],
               expected_registers[window][word]
               ));
        end
      end
    end
  endfunction

  // REG_ACCESS expectations
  // last is the result of the latest issued access and previous the one
  // before it. A capture with busy set shows previous, one without shows last.
  bit tap_have_last = 0;
  logic tap_last_error;
  logic [31:0] tap_last_rdata;
  bit tap_have_previous = 0;
  logic tap_previous_error;
  logic [31:0] tap_previous_rdata;
  bit tap_outstanding = 0;
  bit tap_abandoned = 0;
  bit tap_last_unknown = 0;
  int tap_issued = 0;
  int tap_busy_captures = 0;

  // After a TAP reset an abandoned access may still hold the handshake, so
  // captures may report busy until it has completed.
  function automatic void tap_forget();
    tap_abandoned = tap_abandoned || tap_outstanding;
    tap_have_last = 0;
    tap_have_previous = 0;
    tap_outstanding = 0;
  endfunction

  function automatic void tap_expect_error();
    tap_last_error = 1'b1;
    tap_last_rdata = 32'h0;
  endfunction

  typedef struct packed {
    logic busy;
    logic done;
    logic error;
    logic [31:0] rdata;
  } capture_t;

  task automatic access_scan(input logic write, input logic [15:0] address,
                             input logic [31:0] wdata, input bit to_idle,
                             output capture_t captured);
    logic [63:0] data_out;
    logic expected_error;
    logic [31:0] expected_rdata;
    tap.dr_scan(ACCESS_WIDTH, {15'd0, wdata, address, write}, to_idle, data_out);
    captured.busy  = data_out[0];
    captured.done  = data_out[1];
    captured.error = data_out[2];
    captured.rdata = data_out[48:17];
    if (data_out[16:3] != 14'd0) fail("REG_ACCESS capture padding not zero");
    if (captured.busy) begin
      tap_busy_captures++;
      if (!tap_outstanding && !tap_abandoned) fail("busy with nothing outstanding");
      if (captured.done) fail("done together with busy");
      if (tap_have_previous) begin
        if (captured.error !== tap_previous_error || captured.rdata !== tap_previous_rdata) begin
          fail($sformatf(
               "busy capture holds %b/0x%08h, expected the earlier %b/0x%08h",
               captured.error,
               captured.rdata,
               tap_previous_error,
               tap_previous_rdata
               ));
        end
      end else if (captured.error || captured.rdata != 0) begin
        fail("busy capture after reset holds a result");
      end
    end else begin
      tap_outstanding = 0;
      tap_abandoned   = 0;
      if (tap_last_unknown) begin
        if (!captured.done) fail("capture after an unknown result is not done");
      end else if (tap_have_last) begin
        if (!captured.done || captured.error !== tap_last_error ||
            captured.rdata !== tap_last_rdata) begin
          fail($sformatf(
               "capture done %b error %b data 0x%08h, expected error %b data 0x%08h",
               captured.done,
               captured.error,
               captured.rdata,
               tap_last_error,
               tap_last_rdata
               ));
        end
      end else if (captured.done || captured.error || captured.rdata != 0) begin
        fail("capture after reset is not all zero");
      end

      // This scan is issued
      predict(write, address, wdata, expected_error, expected_rdata);
      tap_have_previous = tap_have_last;
      tap_previous_error = captured.error;
      tap_previous_rdata = captured.rdata;
      tap_have_last = 1;
      tap_last_unknown = 0;
      tap_last_error = expected_error;
      tap_last_rdata = expected_rdata;
      tap_outstanding = 1;
      tap_issued++;
    end
  endtask

  // One access with the rescan loop, then a side-effect-free read to fetch
  // its result
  task automatic tap_access(input logic write, input logic [15:0] address, input logic [31:0] wdata,
                            output logic error, output logic [31:0] rdata);
    capture_t captured;
    do begin
      access_scan(write, address, wdata, 1'b1, captured);
      if (captured.busy) tap.idle($urandom_range(6));
    end while (captured.busy);
    do begin
      access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured);
      if (captured.busy) tap.idle($urandom_range(6));
    end while (captured.busy);
    error = captured.error;
    rdata = captured.rdata;
  endtask

  task automatic tap_select(input logic [3:0] instruction);
    logic [3:0] captured;
    tap.ir_scan(instruction, captured);
    if (captured !== IR_CAPTURE) fail($sformatf("IR captured %b", captured));
  endtask

  task automatic check_idcode(input string when);
    logic [63:0] data_out;
    tap.dr_scan(32, 64'h0, 1'b1, data_out);
    if (data_out[31:0] !== IDCODE_VALUE) begin
      fail($sformatf("IDCODE 0x%08h %s", data_out[31:0], when));
    end
  endtask

  // Clock the TAP in Run-Test/Idle so that a pending access commits and its
  // answer is taken, then let the clk side drain
  task automatic settle();
    tap.idle(4);
    clk_cycles(200);
  endtask

  // Random address for the register-space rules
  function automatic logic [15:0] random_address(input int owner);
    int window;
    int word;
    int kind = $urandom_range(99);
    window = $urandom_range(BLOCK_COUNT - 1);
    word   = $urandom_range(REGISTER_COUNT / 2 - 1) * 2 + owner;
    if (kind < 80) return {window[3:0], 4'h0, word[5:0], 2'b00};
    if (kind < 88) return {4'($urandom_range(15, 7)), 12'(word * 4)};
    if (kind < 92) return {window[3:0], 4'h0, word[5:0], 2'($urandom_range(3, 1))};
    if (kind < 96) return {window[3:0], OFFSET_ERROR};
    return {window[3:0], OFFSET_ID};
  endfunction

  // -------------------------------------------------------------------------
  // TAP basics
  task automatic test_tap_basic();
    logic [63:0] data_out;
    logic [63:0] pattern;
    check_idcode("after trst_n");

    // IDCODE passes TDI through after 32 bits
    pattern = {$urandom, $urandom};
    tap.dr_scan(64, pattern, 1'b1, data_out);
    if (data_out[31:0] !== IDCODE_VALUE || data_out[63:32] !== pattern[31:0]) begin
      fail("IDCODE does not pass TDI through");
    end

    // Every code other than IDCODE, REG_ACCESS and STATUS is BYPASS
    for (int code = 0; code < 16; code++) begin
      if (4'(code) == IR_IDCODE || 4'(code) == IR_REG_ACCESS || 4'(code) == IR_STATUS) continue;
      tap_select(4'(code));
      pattern = {$urandom, $urandom};
      tap.dr_scan(40, pattern, 1'b1, data_out);
      if (data_out[0] !== 1'b0 || data_out[39:1] !== pattern[38:0]) begin
        fail($sformatf("code %b is not a one-bit bypass", code[3:0]));
      end
    end

    // IDCODE after five TMS-high clocks, from BYPASS and from REG_ACCESS
    tap_select(IR_BYPASS);
    tap.reset_tms();
    check_idcode("after TMS reset from BYPASS");
    tap_select(IR_REG_ACCESS);
    tap.reset_tms();
    check_idcode("after TMS reset from REG_ACCESS");
    tap_select(IR_IDCODE);
    check_idcode("after IDCODE instruction");

    // Pause states keep the shift
    tap.step(1'b1);
    tap.step(1'b0);
    tap.step(1'b0);
    begin
      logic [63:0] first;
      logic [63:0] second;
      tap.shift(16, 64'h0, first);
      tap.step(1'b0);
      tap.step(1'b0);
      tap.step(1'b1);
      tap.step(1'b0);
      tap.shift(16, 64'h0, second);
      tap.step(1'b1);
      tap.step(1'b0);
      if ({second[15:0], first[15:0]} !== IDCODE_VALUE) fail("shift through Pause-DR broke IDCODE");
    end
  endtask

  // -------------------------------------------------------------------------
  // REG_ACCESS reads, writes and errors
  task automatic test_reg_access();
    logic error;
    logic [31:0] rdata;
    logic [15:0] address;
    logic [31:0] wdata;
    capture_t captured;

    tap_select(IR_REG_ACCESS);

    // Plain traffic
    for (int index = 0; index < 60; index++) begin
      u_blocks.max_latency = $urandom_range(30, 1);
      address = random_address($urandom_range(1));
      wdata = $urandom;
      if ($urandom_range(1) == 1) begin
        tap_access(1'b1, address, wdata, error, rdata);
      end else begin
        tap_access(1'b0, address, 32'h0, error, rdata);
      end
    end

    // Window and decode errors
    tap_access(1'b1, 16'h7000, 32'h1, error, rdata);
    if (!error) fail("0x7000 answered");
    tap_access(1'b0, 16'hFFFC, 32'h0, error, rdata);
    if (!error) fail("0xFFFC answered");
    tap_access(1'b1, 16'h1002, 32'h1, error, rdata);
    if (!error) fail("unaligned write answered");
    tap_access(1'b1, 16'h2104, 32'h1, error, rdata);
    if (!error) fail("write to a read-only register answered");

    // Watchdog
    tap_access(1'b0, {4'h3, OFFSET_HANG}, 32'h0, error, rdata);
    if (!error || rdata != 0) fail("hung block did not complete with error");

    // Slow block with the rescan loop
    u_blocks.min_latency = 60;
    u_blocks.max_latency = 64;
    for (int index = 0; index < 4; index++) begin
      tap_access(1'b1, {4'h1, OFFSET_POP}, 32'h0, error, rdata);
      if (error || rdata != 0) fail("slow pop failed or returned data");
    end
    u_blocks.min_latency = 1;
    u_blocks.max_latency = 8;
    settle();
    check_pops();

    // Back-to-back scans on the shortest path
    for (int chain = 2; chain <= 6; chain++) begin
      bit issued_before = 0;
      for (int index = 0; index < chain; index++) begin
        access_scan(1'b1, {4'h2, OFFSET_POP}, 32'h0, 1'b0, captured);
        if (issued_before && !captured.busy) fail("back-to-back capture did not report busy");
        issued_before = !captured.busy;
      end
      tap.idle(2);
      do begin
        access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured);
        if (captured.busy) tap.idle(2);
      end while (captured.busy);
      settle();
      check_pops();
    end
    tap_access(1'b0, {4'h2, OFFSET_POP}, 32'h0, error, rdata);
    if (error || rdata != expected_pops[2]) fail("pop count read back wrong");

    settle();
    check_registers();
    check_pops();
  endtask

  // -------------------------------------------------------------------------
  // TAP resets in mid-scan issue nothing
  task automatic shift_partial(input logic write, input logic [15:0] address, input int bits);
    logic [63:0] data;
    logic unused;
    data = {15'd0, 32'h0, address, write};
    tap.step(1'b1);
    tap.step(1'b0);
    tap.step(1'b0);
    for (int bit_index = 0; bit_index < bits; bit_index++) begin
      tap.clock(1'b0, data[bit_index], 1'b1, unused);
    end
  endtask

  task automatic check_clean_capture();
    capture_t captured;
    tap_select(IR_REG_ACCESS);
    tap_forget();
    access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured);
  endtask

  task automatic test_tap_reset();
    logic error;
    logic [31:0] rdata;
    logic unused;
    int requests;
    tap_select(IR_REG_ACCESS);
    tap_access(1'b1, 16'h0010, 32'h1234_5678, error, rdata);
    settle();

    for (int round = 0; round < 4; round++) begin
      // Five TMS-high clocks in mid-shift
      settle();
      requests = total_requests();
      shift_partial(1'b1, {4'h4, OFFSET_POP}, $urandom_range(40, 1));
      tap.clock(1'b1, 1'b0, 1'b1, unused);
      repeat (4) tap.step(1'b1);
      tap.step(1'b0);
      tap_forget();
      settle();
      if (total_requests() != requests) fail("TMS reset in mid-shift issued an access");
      check_idcode("after TMS reset in mid-shift");
      check_clean_capture();

      // Five TMS-high clocks that pass through Update-DR
      settle();
      requests = total_requests();
      shift_partial(1'b1, {4'h4, OFFSET_POP}, ACCESS_WIDTH - 1);
      tap.clock(1'b1, 1'b0, 1'b1, unused);
      repeat (4) tap.step(1'b1);
      tap.step(1'b0);
      tap_forget();
      settle();
      if (total_requests() != requests) fail("TMS reset through Update-DR issued an access");
      check_idcode("after TMS reset through Update-DR");

      // trst_n in mid-shift with TCK stopped
      tap_select(IR_REG_ACCESS);
      settle();
      requests = total_requests();
      shift_partial(1'b1, {4'h4, OFFSET_POP}, $urandom_range(48, 1));
      #($urandom_range(30000, 1000));
      tap.reset_trst($urandom_range(50000, 100));
      #($urandom_range(30000, 1000));
      tap.idle(3);
      tap_forget();
      settle();
      if (total_requests() != requests) fail("trst_n in mid-shift issued an access");
      check_idcode("after trst_n in mid-shift");

      // trst_n between Update-DR and the commit
      tap_select(IR_REG_ACCESS);
      settle();
      requests = total_requests();
      shift_partial(1'b1, {4'h4, OFFSET_POP}, ACCESS_WIDTH - 1);
      tap.clock(1'b1, 1'b0, 1'b1, unused);
      tap.step(1'b1);
      tap.step(1'b1);
      #($urandom_range(30000, 1000));
      tap.reset_trst($urandom_range(50000, 100));
      tap.idle(3);
      tap_forget();
      settle();
      if (total_requests() != requests) fail("trst_n after Update-DR issued an access");
      check_idcode("after trst_n after Update-DR");
      check_clean_capture();
    end
    check_pops();

    // Normal traffic afterwards
    tap_access(1'b1, 16'h4020, 32'hCAFE_0001, error, rdata);
    tap_access(1'b0, 16'h4020, 32'h0, error, rdata);
    if (error || rdata != 32'hCAFE_0001) fail("read after TAP resets failed");
    tap_access(1'b0, 16'h0010, 32'h0, error, rdata);
    if (error || rdata != 32'h1234_5678) fail("register lost across TAP resets");
    settle();
    check_pops();
    check_registers();
  endtask

  // -------------------------------------------------------------------------
  // The controller obeys TMS from the first TCK after trst_n rises, while the
  // rest of the TCK side is still in its synchronized reset
  task automatic test_trst_release();
    logic error;
    logic [31:0] rdata;
    for (int round = 0; round < 4; round++) begin
      tap.reset_trst($urandom_range(50000, 100));
      #($urandom_range(20000, 0));
      tap.step(1'b0);
      if (!tap_idle) fail("TMS low on the first TCK after trst_n did not reach Run-Test/Idle");
      check_idcode("scanned from the first TCK after trst_n");

      // TMS high first, then the walk to REG_ACCESS and an access
      tap.reset_trst($urandom_range(50000, 100));
      tap.step(1'b1);
      if (!tap_reset) fail("TMS high on the first TCK after trst_n left Test-Logic-Reset");
      tap.step(1'b0);
      if (!tap_idle) fail("TMS low on the second TCK after trst_n did not reach Run-Test/Idle");
      tap_select(IR_REG_ACCESS);
      tap_forget();
      tap_access(1'b1, 16'h2030, 32'hA5A5_0000 | round, error, rdata);
      tap_access(1'b0, 16'h2030, 32'h0, error, rdata);
      if (error || rdata !== (32'hA5A5_0000 | round)) fail("access right after trst_n failed");
    end
    settle();
    check_pops();
    check_registers();
  endtask

  // -------------------------------------------------------------------------
  // clk reset with an access outstanding
  task automatic pulse_clk_reset(input int low_cycles);
    @(posedge clk);
    rst_in_n <= 1'b0;
    clk_cycles(low_cycles);
    rst_in_n <= 1'b1;
  endtask

  // Check a pop whose result is known only from its capture: success means
  // it was performed once, and nothing lands after the result was reported.
  task automatic check_reported_pop(input int window, input int pops_before,
                                    input capture_t captured);
    int pops_reported = u_blocks.pops[window];
    if (!captured.error && pops_reported != pops_before + 1) begin
      fail($sformatf("window %0d pop reported done but not performed", window));
    end
    if (captured.error && pops_reported != pops_before) begin
      fail($sformatf("window %0d pop reported failed but performed", window));
    end
    if (captured.error && captured.rdata != 0) fail("failed pop returned data");
    settle();
    tap.idle(20);
    settle();
    if (u_blocks.pops[window] != pops_reported) begin
      fail($sformatf("window %0d pop performed after its result was reported", window));
    end
    accept_pops(window, pops_before, 1);
  endtask

  task automatic test_clk_reset();
    logic error;
    logic [31:0] rdata;
    capture_t captured;
    int pops_before;
    tap_select(IR_REG_ACCESS);

    // Outstanding access, TCK running
    for (int round = 0; round < 12; round++) begin
      u_blocks.min_latency = 20;
      u_blocks.max_latency = 40;
      pops_before = u_blocks.pops[1];
      do access_scan(1'b1, {4'h1, OFFSET_POP}, 32'h0, 1'b1, captured); while (captured.busy);
      fork
        tap.idle(40);
        begin
          wait (tap_valid);
          clk_cycles($urandom_range(50));
          pulse_clk_reset($urandom_range(12, 1));
        end
      join
      tap_last_unknown = 1;
      do access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured); while (captured.busy);
      check_reported_pop(1, pops_before, captured);
    end
    u_blocks.min_latency = 1;
    u_blocks.max_latency = 8;

    // Reset in the cycle of the block's answer
    // The pop has landed by then, so it must report success.
    for (int round = 0; round < 6; round++) begin
      pops_before = u_blocks.pops[1];
      do access_scan(1'b1, {4'h1, OFFSET_POP}, 32'h0, 1'b1, captured); while (captured.busy);
      fork
        tap.idle(40);
        begin
          wait (u_blocks.blk_done[1]);
          rst_in_n <= 1'b0;
          clk_cycles($urandom_range(12, 1));
          rst_in_n <= 1'b1;
        end
      join
      tap_last_unknown = 1;
      do access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured); while (captured.busy);
      if (captured.error) fail("pop answered in the first reset cycle reported an error");
      check_reported_pop(1, pops_before, captured);
    end

    // Reset just before the edge at which a window performs a pop. The repair
    // window resets on the retimed reset, so it still performs the pop there,
    // and the arbiter passes its answer on one edge later. Window 1 is
    // cleared at that edge and must report an error.
    for (int round = 0; round < 8; round++) begin
      int window = round % 2 == 0 ? 6 : 1;
      pops_before = u_blocks.pops[window];
      do access_scan(1'b1, {4'(window), OFFSET_POP}, 32'h0, 1'b1, captured); while (captured.busy);
      fork
        tap.idle(40);
        begin
          wait (u_blocks.busy && u_blocks.countdown == 1);
          rst_in_n <= 1'b0;
          clk_cycles($urandom_range(12, 1));
          rst_in_n <= 1'b1;
        end
      join
      tap_last_unknown = 1;
      do access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured); while (captured.busy);
      if (window == 6 && captured.error) fail("repair window pop at the first reset edge failed");
      if (window == 1 && !captured.error) fail("pop cleared at the first reset edge succeeded");
      check_reported_pop(window, pops_before, captured);
    end

    // Request left high by a stopped TCK across the clk reset
    for (int round = 0; round < 12; round++) begin
      pops_before = u_blocks.pops[1];
      access_scan(1'b1, {4'h1, OFFSET_POP}, 32'h0, 1'b1, captured);
      if (captured.busy) fail("stopped-TCK round started busy");
      tap.step(1'b0);
      tap.step(1'b0);
      clk_cycles($urandom_range(14));
      pulse_clk_reset($urandom_range(12, 1));
      clk_cycles($urandom_range(100, 20));
      tap_last_unknown = 1;
      do access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured); while (captured.busy);
      check_reported_pop(1, pops_before, captured);
    end

    // New access while the clk side is held in reset. The refusal takes the
    // whole handshake, and 8 TCKs in Run-Test/Idle are enough for it when clk
    // is at least four times faster than TCK.
    @(posedge clk);
    rst_in_n <= 1'b0;
    clk_cycles(10);
    begin
      int requests = total_requests();
      access_scan(1'b1, 16'h0020, 32'h1, 1'b1, captured);
      expected_registers[0][8] = u_blocks.registers[0][8];
      tap_expect_error();
      tap.idle(8);
      do begin
        access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured);
        if (captured.busy) begin
          if (tap.half_period_ps >= 4 * CLK_HALF_PS) begin
            fail("access during clk reset still busy after 8 TCKs");
          end
          tap.idle(2);
        end
      end while (captured.busy);
      tap_expect_error();
      tap.idle(8);
      if (total_requests() != requests) fail("access during clk reset reached a block");

      // The repair window keeps its state through rst_n, and a write to it
      // made during the reset is refused all the same
      begin
        logic [31:0] kept = expected_registers[6][9];
        access_scan(1'b1, 16'h6024, ~kept, 1'b1, captured);
        expected_registers[6][9] = kept;
        tap_expect_error();
        tap.idle(8);
        do begin
          access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured);
          if (captured.busy) tap.idle(2);
        end while (captured.busy);
        tap_expect_error();
        tap.idle(8);
      end
      if (total_requests() != requests) fail("repair window write during clk reset reached a block");
      check_registers();
    end
    rst_in_n <= 1'b1;
    clk_cycles(10);
    tap.idle(10);

    // Normal traffic afterwards
    tap_access(1'b1, 16'h1030, 32'hFEED_0002, error, rdata);
    tap_access(1'b0, 16'h1030, 32'h0, error, rdata);
    if (error || rdata != 32'hFEED_0002) fail("access after clk reset failed");
    settle();
    check_pops();
    check_registers();
  endtask

  // -------------------------------------------------------------------------
  // trst_n while TCK is stopped
  task automatic test_trst_stopped();
    logic error;
    logic [31:0] rdata;
    int requests;
    int pops_before;
    tap_select(IR_REG_ACCESS);
    for (int round = 0; round < 8; round++) begin
      // Nothing outstanding
      requests = total_requests();
      #($urandom_range(50000, 1000));
      tap.reset_trst($urandom_range(80000, 100));
      #($urandom_range(50000, 1000));
      tap.idle(3);
      tap_forget();
      clk_cycles(400);
      if (total_requests() != requests) fail("trst_n with TCK stopped invented an access");
      check_idcode("after trst_n with TCK stopped");

      // Request high when TCK stops
      tap_select(IR_REG_ACCESS);
      pops_before = u_blocks.pops[6];
      u_blocks.min_latency = $urandom_range(40, 1);
      u_blocks.max_latency = u_blocks.min_latency + 5;
      begin
        capture_t captured;
        access_scan(1'b1, {4'h6, OFFSET_POP}, 32'h0, 1'b1, captured);
      end
      tap.step(1'b0);
      tap.step(1'b0);
      #($urandom_range(80000, 0));
      tap.reset_trst($urandom_range(80000, 100));
      #($urandom_range(50000, 1000));
      tap.idle(3);
      tap_forget();
      clk_cycles(400);
      accept_pops(6, pops_before, 1);
      check_idcode("after trst_n with a request out");
      tap_select(IR_REG_ACCESS);
      tap_access(1'b1, 16'h6040, round, error, rdata);
      tap_access(1'b0, 16'h6040, 32'h0, error, rdata);
      if (error || rdata != round) fail("access after trst_n failed");
    end
    u_blocks.min_latency = 1;
    u_blocks.max_latency = 8;
    settle();
    check_pops();
    check_registers();
  endtask

  // -------------------------------------------------------------------------
  // trst_n falling around each of the first TCK edges after the Update-DR of
  // a write, where the access is committed and raised. Whether or not the
  // write is performed, it lands whole and once, and its result is never
  // shown. The access before it is a read elsewhere, so a command half
  // loaded over it would land as a write to another register.
  task automatic test_trst_raise();
    int half = tap.half_period_ps;
    int before_edge[4] = '{1, 10, half / 2, -1};
    int performed_rounds = 0;
    int rounds = 0;
    tap_select(IR_REG_ACCESS);
    for (int edge_index = 0; edge_index < 3; edge_index++) begin
      foreach (before_edge[k]) begin
        capture_t captured;
        logic [63:0] data_out;
        int word = rounds % 32 * 2;
        logic [31:0] old_value = u_blocks.registers[5][word];
        logic [31:0] new_value = ~old_value ^ 32'(rounds << 8);
        int requests;
        int performed;
        logic error;
        logic [31:0] rdata;
        tap_access(1'b0, {4'h2, OFFSET_ID}, 32'hFFFF_FFFF, error, rdata);
        settle();
        requests = total_requests();

        // Issue the write and stop in Update-DR, then run TCK on in
        // Run-Test/Idle with trst_n falling near edge edge_index
        do begin
          tap.dr_scan(ACCESS_WIDTH, {15'd0, new_value, 4'h5, 4'h0, 6'(word), 2'b00, 1'b1}, 1'b0,
                      data_out);
          if (data_out[0]) tap.idle(4);
        end while (data_out[0]);
        fork
          tap.idle(4);
          begin
            #((2 * edge_index + 1) * half - before_edge[k]);
            tap.trst_n = 1'b0;
          end
        join
        tap.tms = 1'b1;
        #(half);
        tap.trst_n = 1'b1;
        #(half);
        tap.idle(3);
        tap_forget();
        tap_abandoned = 1;
        settle();

        performed = total_requests() - requests;
        if (performed > 1) fail($sformatf("write near TCK edge %0d performed %0d times",
                                          edge_index, performed));
        if (u_blocks.registers[5][word] === new_value) begin
          performed_rounds++;
          expected_registers[5][word] = new_value;
        end else if (u_blocks.registers[5][word] !== old_value || performed != 0) begin
          fail($sformatf("write near TCK edge %0d, %0d ps before it: register 0x%08h, old 0x%08h, new 0x%08h, %0d requests",
                         edge_index, before_edge[k], u_blocks.registers[5][word], old_value,
                         new_value, performed));
        end
        check_registers();
        check_pops();

        // The first capture without busy shows no result
        check_idcode("after trst_n near the raise");
        tap_select(IR_REG_ACCESS);
        do begin
          access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured);
          if (captured.busy) tap.idle(2);
        end while (captured.busy);
        rounds++;
      end
    end
    $display("%0d of %0d writes near the raise were performed", performed_rounds, rounds);
    if (performed_rounds == 0 || performed_rounds == rounds)
      fail("trst_n timing never fell on both sides of the raise");
    settle();
    check_pops();
    check_registers();
  endtask

  // -------------------------------------------------------------------------
  // A TAP reset abandons a write that the clk side is still serving. The write
  // may land once, its result is dropped, and the next access waits for it
  // and then gets its own result. TCK runs faster than clk here so that the
  // next scan comes while the slow block is still busy.
  task automatic test_abandon();
    capture_t captured;
    int waited_rounds = 0;
    tap.half_period_ps = 700;
    for (int round = 0; round < 36; round++) begin
      int kind = round % 3;
      int word = round % 16;
      logic [15:0] first_address = 16'h1000 + 16'(word) * 4;
      logic [15:0] second_address = 16'h2000 + 16'(word) * 4;
      logic [31:0] first_old;
      logic [31:0] first_new = $urandom;
      logic [31:0] second_value = $urandom | 32'h1;
      int first_performed;
      int second_performed;
      int first_at_issue;
      bit waited = 0;
      tap_select(IR_REG_ACCESS);
      settle();
      u_blocks.registers[2][word] = second_value;
      expected_registers[2][word] = second_value;
      first_old = u_blocks.registers[1][word];
      first_performed = u_blocks.performed[1];
      second_performed = u_blocks.performed[2];

      // Abandon the first write
      u_blocks.min_latency = 56;
      u_blocks.max_latency = 64;
      do access_scan(1'b1, first_address, first_new, 1'b1, captured); while (captured.busy);
      tap.idle($urandom_range(5, 2));
      case (kind)
        0: tap.reset_tms();
        1: begin
          tap.reset_trst($urandom_range(3000, 100));
          tap.idle(3);
        end
        default: begin
          #($urandom_range(150000));
          tap.reset_trst($urandom_range(80000, 100));
          #($urandom_range(20000));
          tap.idle(3);
        end
      endcase
      tap_forget();
      u_blocks.min_latency = 1;
      u_blocks.max_latency = 4;

      // The second access waits for the first
      tap_select(IR_REG_ACCESS);
      do begin
        access_scan(1'b0, second_address, 32'h0, 1'b1, captured);
        if (captured.busy) begin
          waited = 1;
          tap.idle($urandom_range(3));
        end
      end while (captured.busy);
      first_at_issue = u_blocks.performed[1] - first_performed;
      if (kind == 0 && !waited) fail("scan after a TMS reset did not wait for the abandoned write");
      waited_rounds += int'(waited);

      // Its own result, never the abandoned one's
      do begin
        access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured);
        if (captured.busy) tap.idle(2);
      end while (captured.busy);
      settle();
      if (first_at_issue > 1) fail("abandoned write performed twice");
      if (u_blocks.performed[1] - first_performed != first_at_issue) begin
        fail("abandoned write performed after the next access was issued");
      end
      if (u_blocks.performed[2] - second_performed != 1) fail("next access not performed once");
      expected_registers[1][word] = first_at_issue == 1 ? first_new : first_old;
      check_registers();
    end
    $display("%0d of 36 rounds waited for the abandoned write", waited_rounds);
    check_pops();
  endtask

  // -------------------------------------------------------------------------
  // Two rst_n pulses close together around the acknowledge of pop A, while
  // the TAP issues pop C as soon as A's result is shown. Neither pop lands
  // twice, and neither lands after it was reported failed.
  task automatic test_ack_reset();
    tap_select(IR_REG_ACCESS);
    for (int round = 0; round < 48; round++) begin
      capture_t captured;
      int first_before = u_blocks.pops[1];
      int second_before = u_blocks.pops[2];
      capture_t first_result;
      capture_t second_result;
      int first_reported;
      int second_reported;
      u_blocks.min_latency = 4;
      u_blocks.max_latency = 12;
      fork
        begin
          do access_scan(1'b1, {4'h1, OFFSET_POP}, 32'h0, 1'b1, captured); while (captured.busy);
          tap_last_unknown = 1;
          do begin
            access_scan(1'b1, {4'h2, OFFSET_POP}, 32'h0, 1'b1, captured);
            if (captured.busy) tap.idle($urandom_range(2));
          end while (captured.busy);
          first_result = captured;
          first_reported = u_blocks.pops[1];
          tap_last_unknown = 1;
          do begin
            access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured);
            if (captured.busy) tap.idle($urandom_range(2));
          end while (captured.busy);
          second_result   = captured;
          second_reported = u_blocks.pops[2];
        end
        begin
          wait (tap_valid);
          clk_cycles($urandom_range(20));
          pulse_clk_reset($urandom_range(3, 1));
          clk_cycles($urandom_range(40));
          pulse_clk_reset($urandom_range(3, 1));
        end
      join
      tap.idle(20);
      settle();
      if (!first_result.error && first_reported != first_before + 1) begin
        fail("pop A reported done but not performed");
      end
      if (!second_result.error && second_reported != second_before + 1) begin
        fail("pop C reported done but not performed");
      end
      if (u_blocks.pops[1] != first_reported) fail("pop A performed after its result was shown");
      if (u_blocks.pops[2] != second_reported) fail("pop C performed after its result was shown");
      accept_pops(1, first_before, 1);
      accept_pops(2, second_before, 1);
    end
    u_blocks.min_latency = 1;
    u_blocks.max_latency = 8;
    check_pops();
  endtask

  // -------------------------------------------------------------------------
  // A request stranded by a stopped TCK, answered or not, is not performed
  // again by rst_n pulses
  task automatic test_stranded_reset();
    capture_t captured;
    tap_select(IR_REG_ACCESS);
    for (int round = 0; round < 24; round++) begin
      int pops_before = u_blocks.pops[1];
      int pops_answered;
      u_blocks.min_latency = 1;
      u_blocks.max_latency = 20;
      do access_scan(1'b1, {4'h1, OFFSET_POP}, 32'h0, 1'b1, captured); while (captured.busy);
      tap.step(1'b0);
      tap.step(1'b0);
      clk_cycles($urandom_range(60));
      repeat ($urandom_range(
          4, 1
      )) begin
        pulse_clk_reset($urandom_range(6, 1));
        clk_cycles($urandom_range(30));
      end
      clk_cycles(60);
      pops_answered = u_blocks.pops[1];
      if (pops_answered - pops_before > 1) fail("stranded pop performed twice");
      repeat ($urandom_range(
          3, 1
      )) begin
        pulse_clk_reset($urandom_range(6, 1));
        clk_cycles($urandom_range(30));
      end
      clk_cycles(60);
      if (u_blocks.pops[1] != pops_answered) fail("stranded pop performed again after reset");
      tap_last_unknown = 1;
      do access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured); while (captured.busy);
      check_reported_pop(1, pops_before, captured);
    end
    u_blocks.max_latency = 8;
    check_pops();
  endtask

  // -------------------------------------------------------------------------
  // STATUS never shows done without fail while rst_n pulses during snapshot
  // copies. The summary is done and fail together, or clear in reset.
  task automatic test_status_reset();
    logic [63:0] data_out;
    logic [31:0] final_word = {$urandom, 3'b011} & 32'hFFFF_FFFB;
    int cleared = 0;
    int shown = 0;
    tap_select(IR_STATUS);
    @(posedge clk);
    summary_status <= final_word;
    clk_cycles(20);
    fork
      begin
        for (int poll = 0; poll < 300; poll++) begin
          tap.dr_scan(32, 64'h0, 1'b1, data_out);
          if (data_out[31:0] == 32'h0) cleared++;
          else if (data_out[31:0] == final_word) shown++;
          else fail($sformatf("STATUS 0x%08h is neither the summary nor clear", data_out[31:0]));
          if (data_out[SUMMARY_DONE] && !data_out[SUMMARY_FAIL]) begin
            fail("STATUS shows done without fail");
          end
          if ($urandom_range(7) == 0) #($urandom_range(30000));
        end
      end
      begin
        repeat (200) begin
          clk_cycles($urandom_range(40));
          pulse_clk_reset($urandom_range(4, 1));
        end
      end
    join
    $display("STATUS clear %0d times, summary %0d times", cleared, shown);
    if (cleared == 0 || shown == 0) fail("STATUS polls did not see both values");
    summary_status <= 32'h0;
  endtask

  // -------------------------------------------------------------------------
  // por_n alone: with TCK running and idle, with an access in flight, and with
  // a request left high by a stopped TCK. Nothing lands after por_n.
  task automatic pulse_por(input int low_cycles);
    @(posedge clk);
    por_in_n <= 1'b0;
    clk_cycles(low_cycles);
    por_in_n <= 1'b1;
  endtask

  task automatic test_por_reset();
    capture_t captured;
    logic error;
    logic [31:0] rdata;
    tap_select(IR_REG_ACCESS);
    tap_access(1'b1, 16'h3010, 32'h0BAD_CAFE, error, rdata);
    for (int round = 0; round < 18; round++) begin
      int kind = round % 3;
      int pops_before = u_blocks.pops[1];
      int pops_released;
      u_blocks.min_latency = 10;
      u_blocks.max_latency = 30;
      if (kind == 0) begin
        fork
          tap.idle(20);
          pulse_por($urandom_range(10, 1));
        join
      end else begin
        do access_scan(1'b1, {4'h1, OFFSET_POP}, 32'h0, 1'b1, captured); while (captured.busy);
        if (kind == 1) begin
          fork
            tap.idle(30);
            begin
              wait (tap_valid);
              clk_cycles($urandom_range(20));
              pulse_por($urandom_range(10, 1));
            end
          join
        end else begin
          tap.step(1'b0);
          tap.step(1'b0);
          clk_cycles($urandom_range(40));
          pulse_por($urandom_range(10, 1));
          clk_cycles($urandom_range(60, 5));
        end
      end
      clk_cycles(3);
      pops_released = u_blocks.pops[1];
      tap.idle(4);
      tap_forget();
      clk_cycles(100);
      if (u_blocks.pops[1] != pops_released) fail("pop performed after por_n");
      accept_pops(1, pops_before, 1);

      // Normal traffic afterwards
      u_blocks.min_latency = 1;
      u_blocks.max_latency = 8;
      tap_access(1'b1, 16'h3014, 32'(round), error, rdata);
      tap_access(1'b0, 16'h3014, 32'h0, error, rdata);
      if (error || rdata != 32'(round)) fail("access after por_n failed");
    end
    tap_access(1'b0, 16'h3010, 32'h0, error, rdata);
    if (error || rdata != 32'h0BAD_CAFE) fail("register lost across por_n");
    settle();
    check_pops();
    check_registers();
  endtask

  // -------------------------------------------------------------------------
  // STATUS snapshot
  task automatic test_status();
    logic [63:0] data_out;
    logic [31:0] previous_final = 32'h0;
    tap_select(IR_STATUS);
    for (int round = 1; round <= 40; round++) begin
      logic [31:0] running;
      logic [31:0] final_word;
      bit fail_bit = 1'($urandom_range(1));
      bit seen_final = 0;
      int polls = 0;
      running = {12'(round), 17'($urandom), 1'b1, 1'b0, 1'b0};
      final_word = running;
      final_word[SUMMARY_BUSY] = 1'b0;
      final_word[SUMMARY_DONE] = 1'b1;
      final_word[SUMMARY_FAIL] = fail_bit;
      @(posedge clk);
      summary_status <= running;
      fork
        begin
          clk_cycles($urandom_range(600));
          summary_status <= final_word;
        end
        begin
          while (!seen_final) begin
            #($urandom_range(20000));
            tap.dr_scan(32, 64'h0, 1'b1, data_out);
            polls++;
            if (data_out[31:0] == final_word) begin
              seen_final = 1;
            end else if (data_out[31:0] != running && data_out[31:0] != previous_final) begin
              fail($sformatf("STATUS 0x%08h is no summary word", data_out[31:0]));
            end
            if (fail_bit && data_out[SUMMARY_DONE] && !data_out[SUMMARY_FAIL] &&
                data_out[31:20] == 12'(round)) begin
              fail("STATUS shows done without fail");
            end
            if (polls > 200) begin
              fail("STATUS never showed the final summary");
              seen_final = 1;
            end
          end
        end
      join
      previous_final = final_word;
    end
  endtask

  // -------------------------------------------------------------------------
  // APB
  task automatic apb_check(input logic write, input logic [15:0] address, input logic [31:0] wdata,
                           input logic [3:0] strobe);
    logic [31:0] rdata;
    logic error;
    logic expected_error;
    logic [31:0] expected_rdata;
    int cycles;
    apb.transfer(write, address, wdata, strobe, 1'b0, rdata, error, cycles);
    if (write && strobe != 4'hF) begin
      expected_error = 1'b1;
      expected_rdata = 32'h0;
    end else begin
      predict(write, address, wdata, expected_error, expected_rdata);
    end
    if (error !== expected_error || rdata !== expected_rdata) begin
      fail($sformatf(
           "APB %s 0x%04h: error %b data 0x%08h, expected %b 0x%08h",
           write ? "write" : "read",
           address,
           error,
           rdata,
           expected_error,
           expected_rdata
           ));
    end
  endtask

  task automatic test_apb();
    logic [31:0] rdata;
    logic error;
    int cycles;
    int requests;

    // Traffic with random wait states
    for (int index = 0; index < 200; index++) begin
      u_blocks.max_latency = $urandom_range(40, 1);
      if ($urandom_range(9) == 0) begin
        apb_check(1'b1, random_address(1), $urandom, 4'($urandom_range(14)));
      end else begin
        apb_check(1'($urandom), random_address($urandom_range(1)), $urandom, 4'hF);
      end
    end
    u_blocks.max_latency = 8;

    // Decode errors touch no block
    requests = total_requests();
    apb_check(1'b1, 16'h7010, 32'h1, 4'hF);
    apb_check(1'b0, 16'h8000, 32'h0, 4'hF);
    apb_check(1'b1, 16'h0011, 32'h1, 4'hF);
    apb_check(1'b1, 16'h0010, 32'h1, 4'h3);
    if (total_requests() != requests) fail("APB error transfer reached a block");

    // Watchdog
    apb.transfer(1'b1, {4'h0, OFFSET_HANG}, 32'h1, 4'hF, 1'b0, rdata, error, cycles);
    if (!error || cycles < 64) fail($sformatf("hung block answered after %0d cycles", cycles));

    // Access phase without setup
    requests = total_requests();
    apb.access_only(16'h0014, error);
    if (!error) fail("access phase without setup did not fail");
    if (total_requests() != requests) fail("access phase without setup reached a block");

    // During reset
    @(posedge clk);
    rst_in_n <= 1'b0;
    clk_cycles(3);
    requests = total_requests();
    apb.transfer(1'b1, 16'h0018, 32'h1, 4'hF, 1'b0, rdata, error, cycles);
    if (!error || cycles != 1) fail("APB write during reset did not fail at once");
    apb.transfer(1'b0, 16'h0018, 32'h1, 4'hF, 1'b0, rdata, error, cycles);
    if (!error || cycles != 1) fail("APB read during reset did not fail at once");
    apb.transfer(1'b1, 16'h6018, 32'h4, 4'hF, 1'b0, rdata, error, cycles);
    if (!error || cycles != 1) fail("APB write to the repair window during reset did not fail at once");
    if (total_requests() != requests) fail("APB transfer during reset reached a block");

    // Setup in the last reset cycle, access phase after it
    @(posedge clk);
    rst_in_n <= 1'b1;
    @(posedge clk);
    apb.transfer(1'b1, 16'h0018, 32'h2, 4'hF, 1'b1, rdata, error, cycles);
    if (!error) fail("transfer set up in reset did not fail");
    if (total_requests() != requests) fail("transfer set up in reset reached a block");

    // Setup in the first cycle after reset
    @(posedge clk);
    rst_in_n <= 1'b0;
    clk_cycles(3);
    rst_in_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    #1;
    if (!rst_n) fail("reset release timing assumption broken");
    begin
      logic expected_error;
      logic [31:0] expected_rdata;
      apb.transfer(1'b1, 16'h001C, 32'h3, 4'hF, 1'b1, rdata, error, cycles);
      predict(1'b1, 16'h001C, 32'h3, expected_error, expected_rdata);
      if (error !== expected_error) fail("transfer in the first cycle after reset failed");
    end

    // Reset in mid-transfer
    for (int round = 0; round < 8; round++) begin
      int pops_before = u_blocks.pops[3];
      u_blocks.min_latency = 30;
      u_blocks.max_latency = 40;
      fork
        apb.transfer(1'b1, {4'h3, OFFSET_POP}, 32'h0, 4'hF, 1'b0, rdata, error, cycles);
        begin
          clk_cycles($urandom_range(45, 2));
          pulse_clk_reset($urandom_range(5, 1));
        end
      join
      clk_cycles(60);
      accept_pops(3, pops_before, 1);
      if (!error && u_blocks.pops[3] != pops_before + 1) fail("completed pop not performed");
    end
    u_blocks.min_latency = 1;
    u_blocks.max_latency = 8;
    clk_cycles(10);

    // Pops once each
    for (int index = 0; index < 20; index++) apb_check(1'b1, {4'h4, OFFSET_POP}, 32'h0, 4'hF);
    apb_check(1'b0, {4'h4, OFFSET_POP}, 32'h0, 4'hF);
    settle();
    check_pops();
    check_registers();
  endtask

  // -------------------------------------------------------------------------
  // TAP and APB requests in the same cycle
  int   ties = 0;
  bit   tie_open = 0;
  logic tap_valid_previous = 1'b0;
  logic apb_valid_previous = 1'b0;
  event committed;

  always @(posedge clk) begin
    if (!rst_n || clk_count < 4) tie_open = 0;
    if (tie_open && apb_done) fail("APB served first in a tie");
    if (tie_open && tap_done) tie_open = 0;
    if (rst_n && clk_count >= 4 && tap_valid && !tap_valid_previous && apb_valid &&
        !apb_valid_previous) begin
      ties++;
      tie_open = 1;
    end
    tap_valid_previous <= tap_valid;
    apb_valid_previous <= apb_valid;
  end

  task automatic test_tie();
    capture_t captured;
    logic error;
    logic [31:0] rdata;
    tap_select(IR_REG_ACCESS);
    for (int round = 0; round < 96; round++) begin
      int offset = round % 32;
      u_blocks.max_latency = $urandom_range(8, 1);
      fork
        begin
          do begin
            access_scan(1'b1, 16'h1000 + 16'(offset) * 8, $urandom, 1'b1, captured);
          end while (captured.busy);
          ->committed;
          tap.idle(10);
          do begin
            access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured);
            if (captured.busy) tap.idle(2);
          end while (captured.busy);
        end
        begin
          @(committed);
          clk_cycles(offset);
          apb_check(1'b1, 16'h1004 + 16'(offset) * 8, $urandom, 4'hF);
        end
      join
    end
    if (ties == 0) fail("no tie was produced");
    $display("%0d ties seen", ties);
    tap_access(1'b0, 16'h1000, 32'h0, error, rdata);
    if (error || rdata != expected_registers[1][0]) fail("read after the ties failed");
    settle();
    check_registers();
  endtask

  // -------------------------------------------------------------------------
  // Random TAP and APB traffic
  task automatic test_random();
    int tap_count = 150;
    int apb_count = 600;
    void'($value$plusargs("tap_count=%d", tap_count));
    void'($value$plusargs("apb_count=%d", apb_count));
    tap_select(IR_REG_ACCESS);
    fork
      begin
        capture_t captured;
        for (int index = 0; index < tap_count; index++) begin
          int kind = $urandom_range(9);
          logic [15:0] address = random_address(0);
          if (kind < 2) begin
            access_scan(1'b1, {4'($urandom_range(4)), OFFSET_POP}, 32'h0, 1'($urandom_range(1)),
                        captured);
          end else if (kind < 6) begin
            access_scan(1'b1, address, $urandom, 1'($urandom_range(1)), captured);
          end else begin
            access_scan(1'b0, address, 32'h0, 1'($urandom_range(1)), captured);
          end
          if ($urandom_range(3) == 0) tap.idle($urandom_range(8));
          if ($urandom_range(7) == 0) #($urandom_range(40000));
        end
        tap.idle(2);
        do begin
          access_scan(1'b0, ADDRESS_NOP, 32'h0, 1'b1, captured);
          if (captured.busy) tap.idle(2);
        end while (captured.busy);
      end
      begin
        for (int index = 0; index < apb_count; index++) begin
          int kind = $urandom_range(9);
          u_blocks.max_latency = $urandom_range(20, 1);
          if (kind < 2) apb_check(1'b1, {4'($urandom_range(4)), OFFSET_POP}, 32'h0, 4'hF);
          else if (kind < 6) apb_check(1'b1, random_address(1), $urandom, 4'hF);
          else apb_check(1'b0, random_address(1), 32'h0, 4'hF);
          if ($urandom_range(3) == 0) clk_cycles($urandom_range(20));
        end
      end
    join
    $display("TAP issued %0d, busy captures %0d", tap_issued, tap_busy_captures);
    settle();
    check_pops();
    check_registers();
  endtask

  // -------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("tck_half_ps=%d", tap.half_period_ps));
    void'($urandom(seed));
    for (int window = 0; window < BLOCK_COUNT; window++) begin
      expected_pops[window] = 0;
      for (int word = 0; word < REGISTER_COUNT; word++) expected_registers[window][word] = 32'h0;
    end

    // Power-up with every reset asserted and TCK stopped. The falling edges
    // start the asynchronous reset of the synchronizers, whose flops start
    // random, so the TCK side comes up with a random request.
    #1 rst_in_n = 1'b0;
    por_in_n = 1'b0;
    #($urandom_range(40000, 20000));
    tap.trst_n = 1'b1;
    clk_cycles($urandom_range(30, 5));
    rst_in_n <= 1'b1;
    por_in_n <= 1'b1;
    clk_cycles(4);
    tap.idle(4);

    case (test_name)
      "tap_basic": test_tap_basic();
      "reg_access": test_reg_access();
      "tap_reset": test_tap_reset();
      "clk_reset": test_clk_reset();
      "trst_stopped": test_trst_stopped();
      "trst_release": test_trst_release();
      "abandon": test_abandon();
      "trst_raise": test_trst_raise();
      "ack_reset": test_ack_reset();
      "stranded_reset": test_stranded_reset();
      "status_reset": test_status_reset();
      "por_reset": test_por_reset();
      "status": test_status();
      "apb": test_apb();
      "tie": test_tie();
      "random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    errors += tap.errors + apb.errors;
    if (errors == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else $display("TEST FAILED %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
