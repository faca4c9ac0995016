// Unit test of the flash BIST controller with both collars and two banks
module tb_flash;

  localparam realtime HALF_PERIOD = 1.111ns;
  localparam int WATCHDOG_CYCLES = 400000;

  // Offsets
  localparam logic [11:0] FL_CTRL = 12'h000;
  localparam logic [11:0] FL_PROG_PULSE = 12'h004;
  localparam logic [11:0] FL_ERASE_PULSE = 12'h008;
  localparam logic [11:0] FL_READ_WAIT = 12'h00C;
  localparam logic [11:0] FL_PAUSE = 12'h010;
  localparam logic [11:0] FL_BUSY_TIMEOUT = 12'h014;
  localparam logic [11:0] FL_PULSE_LIMIT = 12'h018;
  localparam logic [11:0] FL_USER_LOW = 12'h01C;
  localparam logic [11:0] FL_USER_HIGH = 12'h020;
  localparam logic [11:0] FL_RANGE0 = 12'h024;
  localparam logic [11:0] FL_RANGE1 = 12'h028;
  localparam logic [11:0] FL_STEP = 12'h040;
  localparam logic [11:0] FL_STATUS = 12'h080;
  localparam logic [11:0] FL_FAIL_COUNT = 12'h084;
  localparam logic [11:0] FL_CYCLE_LOW = 12'h088;
  localparam logic [11:0] FL_CYCLE_HIGH = 12'h08C;
  localparam logic [11:0] FL_BANK_STATUS = 12'h090;
  localparam logic [11:0] FL_ENDURANCE = 12'h094;
  localparam logic [11:0] FL_PROG_PULSES = 12'h098;
  localparam logic [11:0] FL_ERASE_PULSES = 12'h09C;
  localparam logic [11:0] FL_LOG = 12'h100;

  // Step ops, patterns and flags
  localparam logic [2:0] OP_END = 3'd0;
  localparam logic [2:0] OP_ERASE = 3'd1;
  localparam logic [2:0] OP_PROGRAM = 3'd2;
  localparam logic [2:0] OP_READ = 3'd3;
  localparam logic [2:0] OP_PAUSE = 3'd4;
  localparam logic [2:0] OP_LOOP = 3'd5;
  localparam logic [2:0] ONES = 3'd0;
  localparam logic [2:0] ZEROS = 3'd1;
  localparam logic [2:0] CHECKER = 3'd2;
  localparam logic [2:0] USER = 3'd4;
  localparam bit DOWN = 1'b1;
  localparam bit VERIFY = 1'b1;
  localparam bit BLANK = 1'b1;
  localparam int KIND_BLANK = 3;

  // Results
  localparam int PASS = 2;
  localparam int FAIL = 3;
  localparam int TIMEOUT = 4;
  localparam int ABORTED = 5;
  localparam int CONFIG_ERROR = 6;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  initial forever #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic          s_reg_valid = 1'b0;
  logic          s_reg_write = 1'b0;
  logic [  11:0] s_reg_addr = '0;
  logic [  31:0] s_reg_wdata = '0;
  wire           s_reg_done;
  wire           s_reg_error;
  wire  [  31:0] s_reg_rdata;
  logic          ctrl_start = 1'b0;
  logic          ctrl_abort = 1'b0;
  logic          cfg_locked = 1'b0;

  // Register and control port values as the tests set them. The block below
  // passes each change on to the port as a nonblocking assignment in the
  // same time step. Nonblocking assignments in the tests' own tasks cost
  // most of the run time, because each copy that Verilator expands at a
  // call site has a commit check of its own at every clock edge.
  logic          port_valid = 1'b0;
  logic          port_write = 1'b0;
  logic [  11:0] port_addr = '0;
  logic [  31:0] port_wdata = '0;
  logic          port_start = 1'b0;
  logic          port_abort = 1'b0;
  logic          port_locked = 1'b0;

  always @(port_valid or port_write or port_addr or port_wdata or port_start or port_abort
           or port_locked) begin
    s_reg_valid <= port_valid;
    s_reg_write <= port_write;
    s_reg_addr  <= port_addr;
    s_reg_wdata <= port_wdata;
    ctrl_start  <= port_start;
    ctrl_abort  <= port_abort;
    cfg_locked  <= port_locked;
  end

  wire           ctrl_busy;
  wire           ctrl_done;
  wire           ctrl_fail;
  wire           ctrl_error;
  wire  [   1:0] flash_bank_enable;
  wire           flash_parallel;

  wire  [   1:0] bank_test;
  wire  [   1:0] bank_cmd_valid;
  wire  [   5:0] bank_cmd;
  wire  [  31:0] bank_addr;
  wire  [ 127:0] bank_wdata;
  wire  [   1:0] bank_pulse;
  wire  [ 127:0] bank_rdata;
  wire  [   1:0] bank_busy;

  logic [   1:0] flf_cmd_valid = '0;
  logic [   5:0] flf_cmd = '0;
  logic [  31:0] flf_addr = '0;
  logic [ 127:0] flf_wdata = '0;
  logic [   1:0] flf_pulse = '0;
  wire  [   1:0] fl_cmd_valid;
  wire  [   5:0] fl_cmd;
  wire  [  31:0] fl_addr;
  wire  [ 127:0] fl_wdata;
  wire  [   1:0] fl_pulse;
  wire  [   1:0] fl_test;
  wire  [ 127:0] fl_rdata;
  wire  [   1:0] fl_busy;

  cmb_flash_bist u_dut (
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
      .flash_bank_enable(flash_bank_enable),
      .flash_parallel   (flash_parallel),
      .bank_test        (bank_test),
      .bank_cmd_valid   (bank_cmd_valid),
      .bank_cmd         (bank_cmd),
      .bank_addr        (bank_addr),
      .bank_wdata       (bank_wdata),
      .bank_pulse       (bank_pulse),
      .bank_rdata       (bank_rdata),
      .bank_busy        (bank_busy)
  );

  for (genvar b = 0; b < 2; b++) begin : g_bank
    cmb_flash_collar u_collar (
        .clk          (clk),
        .rst_n        (rst_n),
        .test         (bank_test[b]),
        .cmd_valid    (bank_cmd_valid[b]),
        .cmd          (bank_cmd[3*b+:3]),
        .addr         (bank_addr[16*b+:16]),
        .wdata        (bank_wdata[64*b+:64]),
        .pulse        (bank_pulse[b]),
        .rdata        (bank_rdata[64*b+:64]),
        .busy         (bank_busy[b]),
        .flf_cmd_valid(flf_cmd_valid[b]),
        .flf_cmd      (flf_cmd[3*b+:3]),
        .flf_addr     (flf_addr[16*b+:16]),
        .flf_wdata    (flf_wdata[64*b+:64]),
        .flf_pulse    (flf_pulse[b]),
        .fl_cmd_valid (fl_cmd_valid[b]),
        .fl_cmd       (fl_cmd[3*b+:3]),
        .fl_addr      (fl_addr[16*b+:16]),
        .fl_wdata     (fl_wdata[64*b+:64]),
        .fl_pulse     (fl_pulse[b]),
        .fl_test      (fl_test[b]),
        .fl_rdata     (fl_rdata[64*b+:64]),
        .fl_busy      (fl_busy[b])
    );

    tb_flash_bank #(
        .BANK(b)
    ) u_bank (
        .clk         (clk),
        .check_enable(rst_n),
        .cmd_valid   (fl_cmd_valid[b]),
        .cmd         (fl_cmd[3*b+:3]),
        .addr        (fl_addr[16*b+:16]),
        .wdata       (fl_wdata[64*b+:64]),
        .pulse       (fl_pulse[b]),
        .test        (fl_test[b]),
        .rdata       (fl_rdata[64*b+:64]),
        .busy        (fl_busy[b])
    );
  end

  // Port trace, in cycles from the start cycle 0
  typedef struct {
    longint cycle;
    int bank;
    string kind;
    int addr;
  } event_t;

  event_t trace[$];
  longint start_cycle = 0;
  longint done_cycle = -1;
  logic [1:0] last_pulse = '0;
  logic [1:0] last_test = '0;
  logic [1:0] last_busy = '0;
  int errors = 0;

  function automatic void note(input int bank, input string kind, input int addr);
    event_t item;
    item.cycle = cycle - start_cycle;
    item.bank = bank;
    item.kind = kind;
    item.addr = addr;
    trace.push_back(item);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 2; b++) begin
        if (fl_test[b] && fl_cmd_valid[b]) begin
          case (fl_cmd[3*b+:3])
            3'd0: note(b, "READ", fl_addr[16*b+:16]);
            3'd1: note(b, "PROGRAM", fl_addr[16*b+:16]);
            3'd2: note(b, "ERASE", fl_addr[16*b+:16]);
            default: note(b, "RESERVED", fl_addr[16*b+:16]);
          endcase
        end
        if (fl_pulse[b] && !last_pulse[b]) note(b, "PULSE", 0);
        if (!fl_pulse[b] && last_pulse[b]) note(b, "PULSE_LOW", 0);
        if (fl_test[b] && !last_test[b]) note(b, "TEST", 0);
        if (!fl_test[b] && last_test[b]) note(b, "RELEASE", 0);
        if (fl_busy[b] && !last_busy[b]) note(b, "BUSY", 0);
        if (!fl_busy[b] && last_busy[b]) note(b, "BUSY_LOW", 0);
      end
      if (ctrl_done) done_cycle = cycle - start_cycle;
    end
    last_pulse <= fl_pulse;
    last_test  <= fl_test;
    last_busy  <= fl_busy;
  end

  function automatic void fail(input string text);
    errors++;
    $display("TEST FAILED: %s", text);
  endfunction

  function automatic void check(input string what, input longint got, input longint want);
    if (got != want) fail($sformatf("%s is %0d, expected %0d", what, got, want));
  endfunction

  // The n-th event of a kind on a bank, counted from 0, or -1
  function automatic longint find(input int bank, input string kind, input int n = 0,
                                  input longint after = -1000);
    int seen = 0;
    foreach (trace[i]) begin
      if (trace[i].bank == bank && trace[i].kind == kind && trace[i].cycle > after) begin
        if (seen == n) return trace[i].cycle;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic int find_addr(input int bank, input string kind, input int n = 0);
    int seen = 0;
    foreach (trace[i]) begin
      if (trace[i].bank == bank && trace[i].kind == kind) begin
        if (seen == n) return trace[i].addr;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic int count(input int bank, input string kind);
    int seen = 0;
    foreach (trace[i]) if (trace[i].bank == bank && trace[i].kind == kind) seen++;
    return seen;
  endfunction

  function automatic void show_trace(input int bank);
    foreach (trace[i]) begin
      if (trace[i].bank == bank) begin
        $display("  bank %0d %6d %-9s %04h", bank, trace[i].cycle, trace[i].kind, trace[i].addr);
      end
    end
  endfunction

  // Register port
  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output bit error);
    @(posedge clk);
    port_valid = 1'b1;
    port_write = write;
    port_addr  = addr;
    port_wdata = wdata;
    @(posedge clk);
    port_valid = 1'b0;
    while (!s_reg_done) @(posedge clk);
    rdata = s_reg_rdata;
    error = s_reg_error;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] wdata,
                           input bit want_error = 1'b0);
    logic [31:0] rdata;
    bit error;
    access(1'b1, addr, wdata, rdata, error);
    if (error != want_error) fail($sformatf("write of %03h answered error %0d", addr, error));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] rdata,
                          input bit want_error = 1'b0);
    bit error;
    access(1'b0, addr, 32'd0, rdata, error);
    if (error != want_error) fail($sformatf("read of %03h answered error %0d", addr, error));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] rdata;
    read_reg(addr, rdata);
    if (rdata !== want) fail($sformatf("%s reads %08h, expected %08h", what, rdata, want));
  endtask

  function automatic logic [31:0] step(input logic [2:0] op, input logic [2:0] pattern = 3'd0,
                                       input bit range = 1'b0, input bit down = 1'b0,
                                       input bit verify = 1'b0, input logic [3:0] target = 4'd0,
                                       input logic [15:0] count = 16'd0, input bit blank = 1'b0);
    return {count, target, 2'b00, blank, verify, down, range, pattern, op};
  endfunction

  task automatic program_steps(input logic [31:0] steps[$]);
    for (int i = 0; i < 16; i++) begin
      write_reg(FL_STEP + 12'(4 * i), (i < steps.size()) ? steps[i] : 32'd0);
    end
  endtask

  task automatic set_range(input int index, input int first, input int last);
    write_reg(index ? FL_RANGE1 : FL_RANGE0, {16'(last), 16'(first)});
  endtask

  task automatic bank_timing(input int bank, input int a, input int b, input int setup,
                             input int recovery, input int tprog, input int terase);
    if (bank == 0) begin
      g_bank[0].u_bank.access_time = a;
      g_bank[0].u_bank.busy_latency = b;
      g_bank[0].u_bank.setup_time = setup;
      g_bank[0].u_bank.recovery_time = recovery;
      g_bank[0].u_bank.program_time = tprog;
      g_bank[0].u_bank.erase_time = terase;
    end else begin
      g_bank[1].u_bank.access_time = a;
      g_bank[1].u_bank.busy_latency = b;
      g_bank[1].u_bank.setup_time = setup;
      g_bank[1].u_bank.recovery_time = recovery;
      g_bank[1].u_bank.program_time = tprog;
      g_bank[1].u_bank.erase_time = terase;
    end
    $display("bank %0d: A = %0d, B = %0d, Tsetup = %0d, Trec = %0d, Tprog = %0d, Terase = %0d",
             bank, a, b, setup, recovery, tprog, terase);
  endtask

  // Run control
  task automatic start_run();
    trace.delete();
    done_cycle = -1;
    @(posedge clk);
    port_locked = 1'b1;
    @(posedge clk);
    port_start = 1'b1;
    @(posedge clk);
    start_cycle = cycle;
    port_start = 1'b0;
  endtask

  task automatic abort_at(input longint at);
    while (cycle - start_cycle < at - 1) @(posedge clk);
    port_abort = 1'b1;
    @(posedge clk);
    port_abort = 1'b0;
  endtask

  task automatic wait_done(input int limit = WATCHDOG_CYCLES);
    int waited = 0;
    while (done_cycle < 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (done_cycle < 0) fail("run did not end");
    @(posedge clk);
    port_locked = 1'b0;
    @(posedge clk);
  endtask

  task automatic expect_result(input int result, input string what);
    logic [31:0] status;
    read_reg(FL_STATUS, status);
    if (status[5:0] != 6'(32 + result)) begin
      fail($sformatf("%s: FL_STATUS %08h, expected result %0d and done", what, status, result));
    end
  endtask

  task automatic defaults();
    write_reg(FL_CTRL, 32'h1);
    write_reg(FL_PROG_PULSE, 32'd4);
    write_reg(FL_ERASE_PULSE, 32'd6);
    write_reg(FL_READ_WAIT, 32'd2);
    write_reg(FL_PAUSE, 32'd0);
    write_reg(FL_BUSY_TIMEOUT, 32'd1000);
    write_reg(FL_PULSE_LIMIT, 32'h0404);
    set_range(0, 0, 3);
    set_range(1, 0, 3);
    for (int b = 0; b < 2; b++) bank_timing(b, 2, 1, 0, 3, 4, 6);
  endtask

  // Tests
  task automatic test_program_example();
    longint c;
    defaults();
    bank_timing(0, 2, 1, 0, 3, 4, 6);
    g_bank[0].u_bank.slow_program[16'h0040] = 2;
    set_range(0, 16'h0040, 16'h0041);
    program_steps('{step(OP_PROGRAM, ZEROS, 0, 0, VERIFY), step(OP_END)});
    start_run();
    wait_done();
    show_trace(0);
    c = find(0, "PROGRAM");
    check("bank start", find(0, "TEST"), 2);
    check("first command", c, 6);
    check("first pulse", find(0, "PULSE") - c, 5);
    check("first pulse end", find(0, "PULSE_LOW") - c, 9);
    check("busy rise", find(0, "BUSY") - c, 6);
    check("busy fall", find(0, "BUSY_LOW") - c, 13);
    check("first read", find(0, "READ") - c, 16);
    check("second program", find(0, "PROGRAM", 1) - c, 21);
    check("second pulse", find(0, "PULSE", 1) - c, 26);
    check("second pulse end", find(0, "PULSE_LOW", 1) - c, 30);
    check("second busy rise", find(0, "BUSY", 1) - c, 27);
    check("second busy fall", find(0, "BUSY_LOW", 1) - c, 34);
    check("second read", find(0, "READ", 1) - c, 37);
    check("next word", find(0, "PROGRAM", 2) - c, 42);
    check("next word address", find_addr(0, "PROGRAM", 2), 16'h0041);
    expect_result(PASS, "program example");
    expect_reg(FL_PROG_PULSES, 32'd3, "FL_PROG_PULSES");
    expect_reg(FL_FAIL_COUNT, 32'd0, "FL_FAIL_COUNT");
  endtask

  task automatic test_erase_example();
    longint c;
    defaults();
    bank_timing(0, 2, 2, 2, 1, 4, 6);
    g_bank[0].u_bank.memory[16'h0A03] = 64'd0;
    g_bank[0].u_bank.erase_resist[16'h0A03] = 1;
    set_range(0, 16'h0A00, 16'h0A00);
    program_steps('{step(OP_ERASE, ONES, 0, 0, VERIFY), step(OP_END)});
    start_run();
    wait_done();
    c = find(0, "ERASE");
    check("first command", c, 6);
    check("busy after command", find(0, "BUSY") - c, 2);
    check("busy fall after command", find(0, "BUSY_LOW") - c, 4);
    check("pulse", find(0, "PULSE") - c, 7);
    check("pulse end", find(0, "PULSE_LOW") - c, 13);
    check("busy after pulse", find(0, "BUSY", 1) - c, 9);
    check("busy fall after pulse", find(0, "BUSY_LOW", 1) - c, 16);
    check("read 0x0A00", find(0, "READ") - c, 19);
    check("read 0x0A01", find(0, "READ", 1) - c, 24);
    check("read 0x0A02", find(0, "READ", 2) - c, 29);
    check("read 0x0A03", find(0, "READ", 3) - c, 34);
    check("second erase", find(0, "ERASE", 1) - c, 39);
    check("second busy", find(0, "BUSY", 2) - c, 41);
    check("second busy fall", find(0, "BUSY_LOW", 2) - c, 43);
    check("second pulse", find(0, "PULSE", 1) - c, 46);
    check("second pulse end", find(0, "PULSE_LOW", 1) - c, 52);
    check("third busy", find(0, "BUSY", 3) - c, 48);
    check("third busy fall", find(0, "BUSY_LOW", 3) - c, 55);
    check("read 0x0A03 again", find(0, "READ", 4) - c, 58);
    check("read 0x0A03 address", find_addr(0, "READ", 4), 16'h0A03);
    check("read 0x0A04", find(0, "READ", 5) - c, 63);
    check("read 0x0A04 address", find_addr(0, "READ", 5), 16'h0A04);
    check("reads", count(0, "READ"), 513);
    expect_result(PASS, "erase example");
    expect_reg(FL_ERASE_PULSES, 32'd2, "FL_ERASE_PULSES");
  endtask

  task automatic test_blank_example();
    longint c;
    logic [31:0] value;
    defaults();
    bank_timing(0, 2, 1, 0, 3, 4, 6);
    g_bank[0].u_bank.word_line_disturb[16'h0041] = 64'h20;
    set_range(0, 16'h0040, 16'h0041);
    program_steps('{step(OP_PROGRAM, ZEROS, 0, 0, VERIFY, 0, 0, BLANK), step(OP_END)});
    start_run();
    wait_done();
    show_trace(0);
    c = find(0, "READ");
    check("first command", c, 6);
    check("first blank check address", find_addr(0, "READ"), 16'h0040);
    check("first program", find(0, "PROGRAM") - c, 5);
    check("first pulse", find(0, "PULSE") - c, 10);
    check("first pulse end", find(0, "PULSE_LOW") - c, 14);
    check("first busy rise", find(0, "BUSY") - c, 11);
    check("first busy fall", find(0, "BUSY_LOW") - c, 18);
    check("first verify", find(0, "READ", 1) - c, 21);
    check("second blank check", find(0, "READ", 2) - c, 26);
    check("second blank check address", find_addr(0, "READ", 2), 16'h0041);
    check("second program", find(0, "PROGRAM", 1) - c, 31);
    check("second program address", find_addr(0, "PROGRAM", 1), 16'h0041);
    check("second pulse", find(0, "PULSE", 1) - c, 36);
    check("second pulse end", find(0, "PULSE_LOW", 1) - c, 40);
    check("second busy rise", find(0, "BUSY", 1) - c, 37);
    check("second busy fall", find(0, "BUSY_LOW", 1) - c, 44);
    check("second verify", find(0, "READ", 3) - c, 47);
    check("reads", count(0, "READ"), 4);
    check("release", find(0, "RELEASE") - c, 53);
    check("done", done_cycle, 59);
    expect_result(FAIL, "blank check example");
    expect_reg(FL_FAIL_COUNT, 32'd1, "FL_FAIL_COUNT");
    expect_reg(FL_PROG_PULSES, 32'd2, "FL_PROG_PULSES");
    expect_reg(FL_CYCLE_LOW, 32'd59, "FL_CYCLE_LOW");
    expect_reg(FL_LOG, 32'd34, "log cycle");
    read_reg(FL_LOG + 12'h004, value);
    check("log kind", value[22:21], KIND_BLANK);
    check("log step", value[19:16], 0);
    check("log bank", value[20], 0);
    check("log cycle high", value[15:0], 0);
    expect_reg(FL_LOG + 12'h008, 32'h0000_0041, "log address");
    expect_reg(FL_LOG + 12'h00C, 32'h0000_0020, "log failing bits low");
    expect_reg(FL_LOG + 12'h010, 32'h0000_0000, "log failing bits high");
    expect_reg(FL_LOG + 12'h014, 32'hFFFF_FFDF, "log read data low");
    expect_reg(FL_LOG + 12'h018, 32'hFFFF_FFFF, "log read data high");
    expect_reg(FL_LOG + 12'h020, 32'd0, "log entry 1");
    expect_reg(FL_BANK_STATUS, 32'h0000_0019, "FL_BANK_STATUS");
    if (!ctrl_fail || ctrl_error) fail("blank-check failure does not hold fail alone");

    // Without verify the next blank check takes the place of the next PROGRAM
    g_bank[0].u_bank.memory.delete();
    program_steps('{step(OP_PROGRAM, ZEROS, 0, 0, 0, 0, 0, BLANK), step(OP_END)});
    start_run();
    wait_done();
    c = find(0, "READ");
    check("no verify: first command", c, 6);
    check("no verify: program", find(0, "PROGRAM") - c, 5);
    check("no verify: pulse", find(0, "PULSE") - c, 10);
    check("no verify: second blank check", find(0, "READ", 1) - c, 21);
    check("no verify: second program", find(0, "PROGRAM", 1) - c, 26);
    check("no verify: release", find(0, "RELEASE") - c, 43);
    check("no verify: reads", count(0, "READ"), 2);
    expect_result(FAIL, "blank check without verify");
    expect_reg(FL_LOG, 32'd6 + 32'd23, "no verify: log cycle");
  endtask

  // A word that fails its blank check is still programmed and verified
  task automatic test_blank_log();
    logic [31:0] value;
    defaults();
    write_reg(FL_CTRL, 32'h3);
    set_range(0, 16'h0100, 16'h0103);
    set_range(1, 16'h0200, 16'h0203);
    write_reg(FL_USER_LOW, 32'h0F0F_0000);
    write_reg(FL_USER_HIGH, 32'h0000_00FF);
    g_bank[0].u_bank.memory[16'h0102] = 64'hFFFF_FFFF_FFFF_FF00;
    g_bank[1].u_bank.memory[16'h0201] = 64'h7FFF_FFFF_FFFF_FFFF;
    program_steps('{step(OP_PROGRAM, ZEROS, 0, 0, VERIFY, 0, 0, BLANK),
                    step(OP_PROGRAM, USER, 1, DOWN, VERIFY, 0, 0, BLANK), step(OP_END)});
    start_run();
    wait_done();
    show_trace(1);
    expect_result(FAIL, "blank-check log");
    expect_reg(FL_FAIL_COUNT, 32'd2, "FL_FAIL_COUNT");
    check("bank 0 programs", count(0, "PROGRAM"), 8);
    check("bank 0 reads", count(0, "READ"), 16);
    check("bank 0 word 0x0102 programmed", g_bank[0].u_bank.word(16'h0102) == 64'd0, 1);
    check("bank 1 word 0x0201 programmed",
          g_bank[1].u_bank.word(16'h0201) == 64'h0000_00FF_0F0F_0000, 1);

    // Both banks run both steps. Bank 0 fails at 0x0102 in step 0, and bank 1
    // at 0x0201 in step 1, its third word on the way down.
    read_reg(FL_LOG + 12'h004, value);
    check("log 0 kind", value[22:21], KIND_BLANK);
    check("log 0 bank", value[20], 0);
    expect_reg(FL_LOG + 12'h008, 32'h0000_0102, "log 0 address");
    expect_reg(FL_LOG + 12'h00C, 32'h0000_00FF, "log 0 failing bits low");
    expect_reg(FL_LOG + 12'h014, 32'hFFFF_FF00, "log 0 read data low");
    read_reg(FL_LOG + 12'h024, value);
    check("log 1 kind", value[22:21], KIND_BLANK);
    check("log 1 bank", value[20], 1);
    check("log 1 step", value[19:16], 1);
    expect_reg(FL_LOG + 12'h028, 32'h0000_0201, "log 1 address");
    expect_reg(FL_LOG + 12'h030, 32'h8000_0000, "log 1 failing bits high");
    expect_reg(FL_LOG + 12'h034, 32'hFFFF_FFFF, "log 1 read data low");
    expect_reg(FL_LOG + 12'h038, 32'h7FFF_FFFF, "log 1 read data high");
    read_reg(FL_LOG, value);
    check("log 0 cycle", value, find(0, "READ", 4) + 2);
    read_reg(FL_LOG + 12'h020, value);
    check("log 1 cycle", value, find(1, "READ", 12) + 2);
  endtask

  // A word-line program disturbance that a READ sweep before the PROGRAM
  // step misses and a blank check catches
  task automatic test_blank_disturb();
    logic [31:0] value;
    defaults();
    set_range(0, 16'h0040, 16'h0047);
    g_bank[0].u_bank.word_line_disturb[16'h0045] = 64'h0000_0100_0000_0000;
    program_steps('{step(OP_READ, ONES), step(OP_PROGRAM, ZEROS, 0, 0, VERIFY),
                    step(OP_READ, ZEROS), step(OP_END)});
    start_run();
    wait_done();
    expect_result(PASS, "READ sweep, then PROGRAM with verify");
    expect_reg(FL_FAIL_COUNT, 32'd0, "FL_FAIL_COUNT without blank check");

    g_bank[0].u_bank.memory.delete();
    program_steps('{step(OP_PROGRAM, ZEROS, 0, 0, VERIFY, 0, 0, BLANK), step(OP_READ, ZEROS),
                    step(OP_END)});
    start_run();
    wait_done();
    expect_result(FAIL, "PROGRAM with blank check");
    expect_reg(FL_FAIL_COUNT, 32'd1, "FL_FAIL_COUNT with blank check");
    read_reg(FL_LOG + 12'h004, value);
    check("disturb log kind", value[22:21], KIND_BLANK);
    expect_reg(FL_LOG + 12'h008, 32'h0000_0045, "disturb log address");
    expect_reg(FL_LOG + 12'h010, 32'h0000_0100, "disturb log failing bits high");

    // In a down step the words above the victim disturb it first
    g_bank[0].u_bank.memory.delete();
    g_bank[0].u_bank.word_line_disturb.delete();
    g_bank[0].u_bank.word_line_disturb[16'h0042] = 64'h1;
    program_steps('{step(OP_PROGRAM, ZEROS, 0, DOWN, VERIFY, 0, 0, BLANK), step(OP_END)});
    start_run();
    wait_done();
    expect_result(FAIL, "down step");
    expect_reg(FL_LOG + 12'h008, 32'h0000_0042, "down step log address");
  endtask

  task automatic test_blank_abort();
    defaults();
    set_range(0, 16'h0040, 16'h0047);
    program_steps('{step(OP_PROGRAM, ZEROS, 0, 0, VERIFY, 0, 0, BLANK), step(OP_END)});
    // The first blank-check READ is at 6 and its data at 8, so an abort at 8 drops it
    g_bank[0].u_bank.memory[16'h0040] = 64'd0;
    start_run();
    abort_at(8);
    wait_done();
    check("release in a blank check", find(0, "RELEASE"), 10);
    check("no program after the abort", count(0, "PROGRAM"), 0);
    expect_result(ABORTED, "abort in a blank check");
    expect_reg(FL_FAIL_COUNT, 32'd0, "blank check dropped by the abort");
  endtask

  task automatic test_pulse_width();
    defaults();
    write_reg(FL_PROG_PULSE, 32'd1);
    write_reg(FL_ERASE_PULSE, 32'd2);
    bank_timing(0, 2, 2, 1, 2, 1, 2);
    set_range(0, 16'h0200, 16'h0201);
    program_steps('{step(OP_ERASE, ONES, 0, 0, VERIFY), step(OP_PROGRAM, ZEROS, 0, 0, VERIFY),
                    step(OP_READ, ZEROS), step(OP_END)});
    start_run();
    wait_done();
    $display("RESULT flash pulse: FL_ERASE_PULSE 2 and FL_PROG_PULSE 1, pulses high %0d and %0d cycles",
             find(0, "PULSE_LOW") - find(0, "PULSE"), find(0, "PULSE_LOW", 1) - find(0, "PULSE", 1));
    check("erase pulse width", find(0, "PULSE_LOW") - find(0, "PULSE"), 2);
    check("program pulse width", find(0, "PULSE_LOW", 1) - find(0, "PULSE", 1), 1);
    check("second program pulse width", find(0, "PULSE_LOW", 2) - find(0, "PULSE", 2), 1);
    expect_result(PASS, "pulse widths");
    expect_reg(FL_ENDURANCE, 32'd1, "FL_ENDURANCE");
  endtask

  task automatic pause_gap(input int pause, output longint gap);
    write_reg(FL_PAUSE, pause);
    start_run();
    wait_done();
    gap = find(0, "READ", 1) - find(0, "READ");
  endtask

  task automatic test_pause();
    longint gap0;
    longint gap1;
    longint gap_loop;
    defaults();
    set_range(0, 5, 5);
    program_steps('{step(OP_READ, ONES), step(OP_PAUSE), step(OP_READ, ONES), step(OP_END)});
    pause_gap(0, gap0);
    pause_gap(1, gap1);
    // RW + 3, then entry of the pause, one cycle and entry of the next step
    check("gap with pause 0", gap0, 2 + 3 + 3);
    check("gap with pause 1", gap1, 2 + 3 + 4);
    program_steps('{step(OP_READ, ONES), step(OP_LOOP, 0, 0, 0, 0, 4'd0, 16'd1), step(OP_END)});
    start_run();
    wait_done();
    gap_loop = find(0, "READ", 1) - find(0, "READ");
    check("gap over a loop", gap_loop, 2 + 3 + 3);
    check("release after the loop", find(0, "RELEASE") - find(0, "READ", 1), 2 + 3 + 3);
    check("done at release", done_cycle, find(0, "RELEASE"));

    // An abort in a pause leaves the pause as the current step
    program_steps('{step(OP_READ, ONES), step(OP_PAUSE), step(OP_READ, ONES), step(OP_END)});
    write_reg(FL_PAUSE, 32'd100);
    start_run();
    abort_at(40);
    wait_done();
    check("release in a pause", find(0, "RELEASE"), 42);
    expect_reg(FL_BANK_STATUS, 32'h0000_001C, "FL_BANK_STATUS after an abort in a pause");
    expect_result(ABORTED, "abort in a pause");
  endtask

  // Longest pause. The wait is event driven, because a cycle loop in the
  // testbench would dominate the 2^24-cycle run.
  task automatic test_pause_max();
    longint gap;
    defaults();
    set_range(0, 5, 5);
    write_reg(FL_PAUSE, 32'hFF_FFFF);
    program_steps('{step(OP_READ, ONES), step(OP_PAUSE), step(OP_READ, ONES), step(OP_END)});
    start_run();
    @(posedge ctrl_done);
    wait_done();
    gap = find(0, "READ", 1) - find(0, "READ");
    $display("RESULT flash pause: FL_PAUSE %0d, READ to READ %0d cycles (RW + 6 + FL_PAUSE)",
             24'hFF_FFFF, gap);
    check("gap over the longest pause", gap, 2 + 6 + 24'hFF_FFFF);
  endtask

  task automatic config_case(input string what, input logic [11:0] addr, input logic [31:0] value,
                             input logic [31:0] steps[$]);
    logic [31:0] old;
    read_reg(addr, old);
    write_reg(addr, value);
    program_steps(steps);
    start_run();
    wait_done(100);
    check({what, ": done cycle"}, done_cycle, 1);
    check({what, ": fl_test rises"}, count(0, "TEST") + count(1, "TEST"), 0);
    expect_result(CONFIG_ERROR, what);
    write_reg(addr, old);
  endtask

  task automatic test_config_error();
    logic [31:0] good[$];
    defaults();
    write_reg(FL_CTRL, 32'h3);
    good = '{step(OP_READ, ONES), step(OP_END)};
    config_case("program pulse 0", FL_PROG_PULSE, 0, good);
    config_case("erase pulse 0", FL_ERASE_PULSE, 0, good);
    config_case("read wait 0", FL_READ_WAIT, 0, good);
    config_case("busy timeout 0", FL_BUSY_TIMEOUT, 0, good);
    config_case("program limit 0", FL_PULSE_LIMIT, 32'h0400, good);
    config_case("erase limit 0", FL_PULSE_LIMIT, 32'h0004, good);
    config_case("reserved op", FL_PAUSE, 0, '{step(OP_READ, ONES), step(3'd6), step(OP_END)});
    config_case("reserved pattern", FL_PAUSE, 0, '{step(OP_PROGRAM, 3'd5), step(OP_END)});
    config_case("loop target", FL_PAUSE, 0, '{step(OP_READ), step(OP_LOOP, 0, 0, 0, 0, 4'd1)});
    config_case("range", FL_RANGE1, {16'd4, 16'd5}, '{step(OP_READ), step(OP_READ, 0, 1)});
    config_case("blank check on ERASE", FL_PAUSE, 0,
                '{step(OP_ERASE, ONES, 0, 0, 0, 0, 0, BLANK), step(OP_END)});
    config_case("blank check on READ", FL_PAUSE, 0,
                '{step(OP_READ, ONES, 0, 0, 0, 0, 0, BLANK), step(OP_END)});
    config_case("blank check on PAUSE", FL_PAUSE, 0,
                '{step(OP_PAUSE, ONES, 0, 0, 0, 0, 0, BLANK), step(OP_END)});
    config_case("blank check on LOOP", FL_PAUSE, 0,
                '{step(OP_READ), step(OP_LOOP, 0, 0, 0, 0, 4'd0, 16'd1, BLANK), step(OP_END)});
    config_case("blank check on END", FL_PAUSE, 0,
                '{step(OP_READ), step(OP_END, 0, 0, 0, 0, 0, 0, BLANK)});
    config_case("reserved op with no end", FL_PAUSE, 0,
                '{step(OP_READ), step(OP_READ), step(OP_READ), step(OP_READ), step(OP_READ),
                  step(OP_READ), step(OP_READ), step(OP_READ), step(OP_READ), step(OP_READ),
                  step(OP_READ), step(OP_READ), step(OP_READ), step(OP_READ), step(OP_READ),
                  step(3'd7)});

    // Nothing past the first END is checked
    program_steps('{step(OP_READ, ONES), step(OP_END), step(3'd7), step(OP_LOOP, 0, 0, 0, 0, 4'd9),
                    step(OP_READ, ONES, 0, 0, 0, 0, 0, BLANK)});
    start_run();
    wait_done();
    expect_result(PASS, "reserved step after END");

    // No bank enabled
    write_reg(FL_CTRL, 32'h0);
    start_run();
    wait_done(100);
    check("empty run done cycle", done_cycle, 1);
    expect_result(PASS, "empty run");
    expect_reg(FL_CYCLE_LOW, 32'd1, "FL_CYCLE_LOW of an empty run");
  endtask

  task automatic test_timeout();
    logic [31:0] value;
    longint hold_end;
    defaults();
    write_reg(FL_CTRL, 32'h3);
    write_reg(FL_BUSY_TIMEOUT, 32'd20);
    set_range(1, 0, 40);
    program_steps('{step(OP_READ, ONES, 1), step(OP_END)});
    g_bank[0].u_bank.stuck_busy = 1'b1;
    start_run();
    // Samples 2 to 21 are high, so bank 0 times out and bank 1 is aborted at 22
    while (cycle - start_cycle < 60) @(posedge clk);
    check("bank 1 reads before the abort", count(1, "READ"), 4);
    check("bank 1 release", find(1, "RELEASE"), 24);
    check("done at the later of the two", done_cycle, 24);
    check("bank 0 still held", fl_test[0], 1);
    check("bank 0 drives nothing", count(0, "READ") + count(0, "PULSE"), 0);
    hold_end = cycle - start_cycle;
    g_bank[0].u_bank.stuck_busy = 1'b0;
    @(posedge clk);
    wait_done();
    repeat (8) @(posedge clk);
    show_trace(0);
    check("bank 0 release after busy falls", find(0, "RELEASE") - find(0, "BUSY_LOW"), 3);
    expect_result(TIMEOUT, "timeout");
    read_reg(FL_BANK_STATUS, value);
    check("bank 0 timed out and released", value[3:0], 4'b1010);
    read_reg(FL_BANK_STATUS + 12'h010, value);
    check("bank 1 aborted and released", value[3:0], 4'b1100);
    if (!ctrl_fail || !ctrl_error) fail("timeout does not hold fail and error");

    // Alone, the timed-out bank ends the run at k0 + T while it is still held
    write_reg(FL_CTRL, 32'h1);
    g_bank[0].u_bank.stuck_busy = 1'b1;
    start_run();
    while (cycle - start_cycle < 40) @(posedge clk);
    check("done the cycle after the timeout", done_cycle, 23);
    g_bank[0].u_bank.stuck_busy = 1'b0;
    wait_done();
    expect_reg(FL_CYCLE_LOW, 32'd23, "FL_CYCLE_LOW after a timeout");
    expect_result(TIMEOUT, "timeout alone");
    if (!ctrl_fail || !ctrl_error) fail("timeout alone does not hold fail and error");

    // Bank 0 of a series run times out, so bank 1 never starts
    write_reg(FL_CTRL, 32'h7);
    g_bank[0].u_bank.stuck_busy = 1'b1;
    start_run();
    while (cycle - start_cycle < 40) @(posedge clk);
    check("series timeout done", done_cycle, 23);
    check("series timeout leaves bank 1 alone", count(1, "TEST"), 0);
    g_bank[0].u_bank.stuck_busy = 1'b0;
    wait_done();
    expect_result(TIMEOUT, "series timeout");

    // An abort in the timeout cycle comes before done, so the run is aborted
    write_reg(FL_CTRL, 32'h1);
    g_bank[0].u_bank.stuck_busy = 1'b1;
    start_run();
    abort_at(22);
    while (cycle - start_cycle < 40) @(posedge clk);
    check("done after a timeout and an abort", done_cycle, 23);
    g_bank[0].u_bank.stuck_busy = 1'b0;
    wait_done();
    expect_result(ABORTED, "abort in the timeout cycle");
    read_reg(FL_BANK_STATUS, value);
    check("bank 0 timed out", value[1], 1);
    check("bank 0 aborted in its timeout cycle", value[2], 1);

    // An abort in the done cycle itself has no effect
    g_bank[0].u_bank.stuck_busy = 1'b1;
    start_run();
    abort_at(23);
    while (cycle - start_cycle < 40) @(posedge clk);
    g_bank[0].u_bank.stuck_busy = 1'b0;
    wait_done();
    expect_result(TIMEOUT, "abort in the done cycle");
  endtask

  task automatic test_abort_pulse();
    longint p;
    longint a;
    defaults();
    write_reg(FL_ERASE_PULSE, 32'd100);
    bank_timing(0, 2, 2, 2, 1, 4, 100);
    g_bank[0].u_bank.memory[16'h0010] = 64'd0;
    set_range(0, 16'h0010, 16'h0010);
    program_steps('{step(OP_ERASE), step(OP_END)});
    start_run();
    while (find(0, "PULSE") < 0) @(posedge clk);
    p = find(0, "PULSE");
    a = p + 50;
    abort_at(a);
    wait_done();
    check("pulse end", find(0, "PULSE_LOW"), a + 2);
    check("release", find(0, "RELEASE"), a + 8);
    check("done", done_cycle, a + 8);
    expect_result(ABORTED, "abort in a pulse");
    if (g_bank[0].u_bank.word(16'h0010) !== 64'd0) fail("aborted erase changed the bank");
    expect_reg(FL_BANK_STATUS, 32'h0000_000C, "FL_BANK_STATUS after abort");

    // Abort while the busy after the pulse is high
    write_reg(FL_ERASE_PULSE, 32'd6);
    bank_timing(0, 2, 2, 2, 20, 4, 6);
    start_run();
    while (find(0, "PULSE_LOW") < 0) @(posedge clk);
    abort_at(find(0, "PULSE_LOW") + 3);
    wait_done();
    check("release after busy wait", find(0, "RELEASE") - find(0, "BUSY_LOW", 1), 3);
    check("no action after the abort", count(0, "READ") + count(0, "ERASE"), 1);
    expect_result(ABORTED, "abort in a busy wait");

    // Abort while reading
    bank_timing(0, 2, 1, 0, 3, 4, 6);
    set_range(0, 0, 100);
    program_steps('{step(OP_READ, ONES), step(OP_END)});
    start_run();
    abort_at(40);
    wait_done();
    check("release while reading", find(0, "RELEASE"), 42);
    expect_result(ABORTED, "abort while reading");

    // One READ and END release the bank at 12. An abort at 11 finds it no
    // longer running, and an abort at 10 still reaches it.
    set_range(0, 5, 5);
    start_run();
    abort_at(11);
    wait_done();
    check("release after END with an abort at 11", find(0, "RELEASE"), 12);
    check("done after END with an abort at 11", done_cycle, 12);
    expect_result(ABORTED, "abort at 11");
    expect_reg(FL_BANK_STATUS, 32'h0000_0018, "FL_BANK_STATUS after an abort at 11");
    start_run();
    abort_at(10);
    wait_done();
    check("release with an abort at 10", find(0, "RELEASE"), 12);
    expect_result(ABORTED, "abort at 10");
    expect_reg(FL_BANK_STATUS, 32'h0000_001C, "FL_BANK_STATUS after an abort at 10");
  endtask

  task automatic test_loops();
    defaults();
    write_reg(FL_CTRL, 32'h1);
    set_range(0, 16'h0400, 16'h0403);
    program_steps('{step(OP_ERASE), step(OP_PROGRAM, ZEROS, 0, 0, VERIFY),
                    step(OP_LOOP, 0, 0, 0, 0, 4'd0, 16'd3), step(OP_END)});
    start_run();
    wait_done();
    expect_result(PASS, "endurance loop");
    expect_reg(FL_ENDURANCE, 32'd4, "FL_ENDURANCE");
    expect_reg(FL_ERASE_PULSES, 32'd4, "FL_ERASE_PULSES");
    expect_reg(FL_PROG_PULSES, 32'd16, "FL_PROG_PULSES");

    // Nested loops: the inner counter starts again each time round the outer loop
    program_steps('{step(OP_READ, ONES), step(OP_LOOP, 0, 0, 0, 0, 4'd0, 16'd2),
                    step(OP_LOOP, 0, 0, 0, 0, 4'd0, 16'd1), step(OP_END)});
    set_range(0, 0, 0);
    start_run();
    wait_done();
    check("nested loop reads", count(0, "READ"), 6);
    expect_result(PASS, "nested loops");

    // Two programs without an erase between count once
    program_steps('{step(OP_ERASE), step(OP_PROGRAM, ONES), step(OP_PROGRAM, ONES), step(OP_END)});
    start_run();
    wait_done();
    expect_reg(FL_ENDURANCE, 32'd1, "FL_ENDURANCE without a second erase");
    program_steps('{step(OP_ERASE), step(OP_PROGRAM, ONES, 0, 0, VERIFY),
                    step(OP_PROGRAM, ONES, 0, 0, VERIFY), step(OP_END)});
    start_run();
    wait_done();
    expect_reg(FL_ENDURANCE, 32'd1, "FL_ENDURANCE of verified programs without a second erase");
  endtask

  task automatic test_log();
    logic [31:0] value;
    defaults();
    write_reg(FL_CTRL, 32'h3);
    set_range(0, 16'h0100, 16'h0102);
    set_range(1, 16'h0100, 16'h0102);
    write_reg(FL_USER_LOW, 32'h1234_5678);
    write_reg(FL_USER_HIGH, 32'h9ABC_DEF0);
    program_steps('{step(OP_READ, USER, 0), step(OP_READ, USER, 1, DOWN), step(OP_END)});
    start_run();
    wait_done();
    expect_result(FAIL, "log");
    expect_reg(FL_FAIL_COUNT, 32'd12, "FL_FAIL_COUNT");
    expect_reg(FL_STATUS, 32'h0000_0123, "FL_STATUS with overflow");
    // Both banks compare in the same cycles, bank 0 first
    for (int n = 0; n < 4; n++) begin
      read_reg(FL_LOG + 12'(32 * n + 4), value);
      check($sformatf("log %0d bank", n), value[20], n % 2);
      check($sformatf("log %0d step", n), value[19:16], 0);
      check($sformatf("log %0d kind", n), value[22:21], 0);
      read_reg(FL_LOG + 12'(32 * n), value);
      check($sformatf("log %0d cycle", n), value, find(n % 2, "READ", n / 2) + 2);
      read_reg(FL_LOG + 12'(32 * n + 8), value);
      check($sformatf("log %0d address", n), value, 16'h0100 + n / 2);
      expect_reg(FL_LOG + 12'(32 * n + 12), ~32'h1234_5678, "failing bits low");
      expect_reg(FL_LOG + 12'(32 * n + 16), ~32'h9ABC_DEF0, "failing bits high");
      expect_reg(FL_LOG + 12'(32 * n + 20), 32'hFFFF_FFFF, "read data low");
      expect_reg(FL_LOG + 12'(32 * n + 28), 32'd0, "word 7");
    end
    expect_reg(FL_BANK_STATUS, 32'h0000_0029, "FL_BANK_STATUS 0");
    if (!ctrl_fail || ctrl_error) fail("FAIL result does not hold fail alone");
  endtask

  task automatic test_series();
    longint handoff;
    defaults();
    write_reg(FL_CTRL, 32'h7);
    set_range(1, 16'h0010, 16'h0011);
    program_steps('{step(OP_READ, ONES, 1), step(OP_END)});
    g_bank[1].u_bank.busy_latency = 2;
    start_run();
    wait_done();
    handoff = find(0, "RELEASE");
    check("bank 1 starts as bank 0 is released", find(1, "TEST"), find(0, "RELEASE"));
    check("bank 1 first read", find(1, "READ") - find(1, "TEST"), 4);
    check("done at bank 1 release", done_cycle, find(1, "RELEASE"));
    expect_result(PASS, "series run");
    expect_reg(FL_BANK_STATUS + 12'h010, 32'h0000_0018, "bank 1 status");
    if (flash_parallel) fail("series run shows parallel");

    // Aborts around the hand-over. Bank 1 is started two cycles ahead of the
    // port, so an abort one cycle before it must still keep it off.
    for (int offset = -2; offset <= 0; offset++) begin
      string what = $sformatf("series abort at hand-over %0d", offset);
      start_run();
      abort_at(handoff + offset);
      wait_done();
      check({what, ": bank 0 release"}, find(0, "RELEASE"), handoff);
      expect_result(ABORTED, what);
      expect_reg(FL_BANK_STATUS, offset < -1 ? 32'h0000_001C : 32'h0000_0018,
                 {what, ": bank 0 status"});
      if (offset < 0) begin
        check({what, ": bank 1 not started"}, count(1, "TEST"), 0);
        check({what, ": done at bank 0 release"}, done_cycle, handoff);
        expect_reg(FL_BANK_STATUS + 12'h010, 32'd0, {what, ": bank 1 status"});
      end else begin
        check({what, ": bank 1 starts"}, find(1, "TEST"), handoff);
        check({what, ": bank 1 release"}, find(1, "RELEASE"), handoff + 3);
        check({what, ": done at bank 1 release"}, done_cycle, handoff + 3);
        expect_reg(FL_BANK_STATUS + 12'h010, 32'h0000_000C, {what, ": bank 1 status"});
      end
    end

    // An abort before bank 1 starts leaves it alone
    set_range(1, 0, 100);
    start_run();
    abort_at(30);
    wait_done();
    check("bank 1 not started", count(1, "TEST"), 0);
    expect_result(ABORTED, "series abort");

    // A start that enables bank 0 alone clears the step of bank 1
    write_reg(FL_CTRL, 32'h1);
    start_run();
    wait_done();
    expect_reg(FL_BANK_STATUS + 12'h010, 32'd0, "bank 1 status after a run without it");
  endtask

  // Series hand-over with bank 1 still held after a timeout of the run
  // before. An abort one cycle before bank 1 would start leaves it in its
  // hold with no command and no flag, and the run ends at bank 0's release.
  // An abort in the hand-over cycle finds it in its first busy wait.
  task automatic test_series_held();
    localparam int TIMEOUT_CYCLES = 20;
    longint handoff;
    defaults();
    write_reg(FL_BUSY_TIMEOUT, TIMEOUT_CYCLES);
    program_steps('{step(OP_READ, ONES), step(OP_END)});
    start_run();
    wait_done();
    handoff = find(0, "RELEASE");

    for (int offset = -1; offset <= 0; offset++) begin
      string what = $sformatf("held bank 1, abort at hand-over %0d", offset);

      // Bank 1 alone times out and stays held
      write_reg(FL_CTRL, 32'h2);
      g_bank[1].u_bank.stuck_busy = 1'b1;
      start_run();
      wait_done();
      expect_result(TIMEOUT, {what, ": earlier run"});
      if (fl_test[1] !== 1'b1) fail({what, ": bank 1 not held after the earlier run"});

      write_reg(FL_CTRL, 32'h7);
      start_run();
      abort_at(handoff + offset);
      wait_done();
      check({what, ": bank 0 release"}, find(0, "RELEASE"), handoff);
      expect_result(ABORTED, what);
      if (offset < 0) begin
        check({what, ": done at bank 0 release"}, done_cycle, handoff);
        expect_reg(FL_BANK_STATUS + 12'h010, 32'd0, {what, ": bank 1 status while held"});
      end else begin
        check({what, ": done after bank 1 times out"}, done_cycle, handoff + TIMEOUT_CYCLES + 1);
        expect_reg(FL_BANK_STATUS + 12'h010, 32'h0000_0006, {what, ": bank 1 status while held"});
      end
      if (fl_test[1] !== 1'b1) fail({what, ": bank 1 let go while busy"});

      // Busy falls, and bank 1 lets go three cycles after it
      g_bank[1].u_bank.stuck_busy = 1'b0;
      repeat (10) @(posedge clk);
      check({what, ": bank 1 release after busy falls"},
            find(1, "RELEASE") - find(1, "BUSY_LOW"), 3);
      check({what, ": bank 1 commands"}, count(1, "READ") + count(1, "PULSE"), 0);
      check({what, ": bank 1 test rise"}, count(1, "TEST"), 0);
      expect_reg(FL_BANK_STATUS + 12'h010, offset < 0 ? 32'd0 : 32'h0000_000E,
                 {what, ": bank 1 status after its release"});
    end

    // Busy falls while bank 0 runs, so bank 1 lets go and then starts at the
    // hand-over as usual. The run ends at its second release.
    write_reg(FL_CTRL, 32'h2);
    g_bank[1].u_bank.stuck_busy = 1'b1;
    start_run();
    wait_done();
    write_reg(FL_CTRL, 32'h7);
    start_run();
    while (cycle - start_cycle < 10) @(posedge clk);
    g_bank[1].u_bank.stuck_busy = 1'b0;
    wait_done();
    check("held bank 1 lets go during bank 0", find(1, "RELEASE") - find(1, "BUSY_LOW"), 3);
    check("held bank 1 starts at the hand-over", find(1, "TEST"), handoff);
    check("held bank 1 reads after the hand-over", find(1, "READ") - handoff, 4);
    check("done at the second release of bank 1", done_cycle, find(1, "RELEASE", 1));
    expect_result(PASS, "held bank 1 let go during bank 0");
    expect_reg(FL_BANK_STATUS + 12'h010, 32'h0000_0018, "bank 1 status after its own run");
  endtask

  task automatic test_registers();
    logic [31:0] value;
    expect_reg(FL_CTRL, 32'h3, "FL_CTRL");
    expect_reg(FL_PROG_PULSE, 32'd4500, "FL_PROG_PULSE");
    expect_reg(FL_ERASE_PULSE, 32'd450000, "FL_ERASE_PULSE");
    expect_reg(FL_READ_WAIT, 32'd12, "FL_READ_WAIT");
    expect_reg(FL_PAUSE, 32'd0, "FL_PAUSE");
    expect_reg(FL_BUSY_TIMEOUT, 32'hFF_FFFF, "FL_BUSY_TIMEOUT");
    expect_reg(FL_PULSE_LIMIT, 32'h1008, "FL_PULSE_LIMIT");
    expect_reg(FL_RANGE0, 32'hFFFF_0000, "FL_RANGE0");
    expect_reg(FL_RANGE1, 32'hFFFF_0000, "FL_RANGE1");
    expect_reg(FL_STATUS, 32'd0, "FL_STATUS");
    write_reg(FL_STEP + 12'h3C, 32'hFFFF_FFFF);
    expect_reg(FL_STEP + 12'h3C, 32'hFFFF_F3FF, "FL_STEP[15] with its zero bits");
    write_reg(FL_PROG_PULSE, 32'hFFFF_FFFF);
    expect_reg(FL_PROG_PULSE, 32'h00FF_FFFF, "FL_PROG_PULSE upper bits");
    write_reg(FL_STATUS, 32'd1, 1'b1);
    write_reg(FL_LOG, 32'd1, 1'b1);
    write_reg(FL_ENDURANCE, 32'd1, 1'b1);
    read_reg(12'h030, value, 1'b1);
    read_reg(12'h0B0, value, 1'b1);
    read_reg(12'h180, value, 1'b1);
    read_reg(12'h002, value, 1'b1);

    // Offsets that are not a multiple of four are unlisted everywhere,
    // also inside the step store, the bank registers and the log
    write_reg(FL_STEP + 12'h002, 32'h0000_0003, 1'b1);
    expect_reg(FL_STEP, 32'd0, "FL_STEP[0] after a write to FL_STEP + 2");
    read_reg(FL_BANK_STATUS + 12'h001, value, 1'b1);
    read_reg(FL_LOG + 12'h003, value, 1'b1);
    port_locked = 1'b1;
    write_reg(FL_PAUSE, 32'd7, 1'b1);
    write_reg(FL_STEP, 32'd1, 1'b1);
    read_reg(FL_PAUSE, value);
    port_locked = 1'b0;
    check("locked write", value, 0);
  endtask

  task automatic test_reset();
    logic [31:0] value;
    defaults();
    write_reg(FL_CTRL, 32'h3);
    write_reg(FL_PROG_PULSE, 32'd200);
    bank_timing(0, 2, 1, 0, 3, 200, 6);
    bank_timing(1, 2, 1, 0, 3, 200, 6);
    program_steps('{step(OP_PROGRAM, ZEROS), step(OP_END)});
    start_run();
    while (find(0, "PULSE") < 0) @(posedge clk);
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    #(HALF_PERIOD / 2);
    if (fl_test !== 2'b00 || fl_pulse !== 2'b00) fail("reset does not release both banks at once");
    repeat (2) @(posedge clk);
    port_locked = 1'b0;

    // A write in the first cycle after the reset
    @(posedge clk);
    rst_n <= 1'b1;
    port_valid = 1'b1;
    port_write = 1'b1;
    port_addr = FL_PAUSE;
    port_wdata = 32'd9;
    @(posedge clk);
    port_valid = 1'b0;
    @(posedge clk);
    if (!s_reg_done || s_reg_error) fail("write in the first cycle after reset not served");
    expect_reg(FL_PAUSE, 32'd9, "FL_PAUSE written in the first cycle after reset");
    read_reg(FL_PROG_PULSE, value);
    check("FL_PROG_PULSE after reset", value, 4500);
    expect_reg(FL_STATUS, 32'd0, "FL_STATUS after reset");
    if (g_bank[0].u_bank.word(0) !== '1) fail("cut pulse programmed the word");
  endtask

  // Collar pass-through while fl_test is low
  task automatic test_functional();
    for (int i = 0; i < 50; i++) begin
      @(posedge clk);
      flf_cmd_valid <= 2'($urandom);
      flf_cmd <= 6'($urandom);
      flf_addr <= $urandom;
      flf_wdata <= {$urandom, $urandom, $urandom, $urandom};
      flf_pulse <= 2'($urandom);
      #(HALF_PERIOD / 2);
      if (fl_test !== 2'b00) fail("fl_test high without a run");
      if ({fl_cmd_valid, fl_cmd, fl_addr, fl_wdata, fl_pulse}
          !== {flf_cmd_valid, flf_cmd, flf_addr, flf_wdata, flf_pulse}) begin
        fail("functional side not passed through");
      end
    end
    @(posedge clk);
    flf_cmd_valid <= '0;
    flf_pulse <= '0;
  endtask

  // Reset of the controller, collars and banks between tests of one run
  task automatic reset_all();
    @(posedge clk);
    rst_n <= 1'b0;
    port_locked = 1'b0;
    repeat (3) @(posedge clk);
    for (int b = 0; b < 2; b++) begin
      if (b == 0) begin
        g_bank[0].u_bank.memory.delete();
        g_bank[0].u_bank.slow_program.delete();
        g_bank[0].u_bank.erase_resist.delete();
        g_bank[0].u_bank.word_line_disturb.delete();
        g_bank[0].u_bank.stuck_busy = 1'b0;
      end else begin
        g_bank[1].u_bank.memory.delete();
        g_bank[1].u_bank.slow_program.delete();
        g_bank[1].u_bank.erase_resist.delete();
        g_bank[1].u_bank.word_line_disturb.delete();
        g_bank[1].u_bank.stuck_busy = 1'b0;
      end
    end
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic run_test(input string name);
    case (name)
      "program_example": test_program_example();
      "erase_example": test_erase_example();
      "pulse_width": test_pulse_width();
      "pause": test_pause();
      "config_error": test_config_error();
      "timeout": test_timeout();
      "abort": test_abort_pulse();
      "loops": test_loops();
      "log": test_log();
      "series": test_series();
      "series_held": test_series_held();
      "registers": test_registers();
      "reset": test_reset();
      "functional": test_functional();
      "pause_max": test_pause_max();
      "blank_example": test_blank_example();
      "blank_log": test_blank_log();
      "blank_disturb": test_blank_disturb();
      "blank_abort": test_blank_abort();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  string test_name;
  string all_tests[] = '{"registers", "functional", "program_example", "erase_example",
                         "pulse_width", "pause", "config_error", "timeout", "abort", "loops",
                         "log", "series", "series_held", "reset", "blank_example", "blank_log",
                         "blank_disturb", "blank_abort"};

  initial begin
    string run_list[$];
    if (!$value$plusargs("test=%s", test_name)) test_name = "program_example";
    $display("test %s", test_name);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    // One call site, because Verilator expands run_test wherever it is called
    if (test_name == "all") foreach (all_tests[i]) run_list.push_back(all_tests[i]);
    else run_list.push_back(test_name);
    foreach (run_list[i]) begin
      if (test_name == "all") $display("test %s", run_list[i]);
      run_test(run_list[i]);
      if (test_name == "all") reset_all();
    end
    repeat (4) @(posedge clk);
    errors += g_bank[0].u_bank.errors + g_bank[1].u_bank.errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    string name;
    longint limit = WATCHDOG_CYCLES * 4;
    if ($value$plusargs("test=%s", name) && name == "pause_max") limit = 40_000_000;
    #(2 * HALF_PERIOD * limit);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
