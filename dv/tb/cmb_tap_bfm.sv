// TAP driver with a free-running TCK and a remote_bitbang bridge for OpenOCD
module cmb_tap_bfm (
    output logic tck,
    output logic tms,
    output logic tdi,
    output logic trst_n,
    input  logic tdo,
    input  logic tdo_en
);

  timeunit 1ps; timeprecision 1ps;

  typedef enum int {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  localparam logic [3:0] IR_IDCODE = 4'b0001;
  localparam logic [3:0] IR_REG_ACCESS = 4'b1000;
  localparam logic [3:0] IR_STATUS = 4'b1001;
  localparam int REG_ACCESS_LENGTH = 49;

  int half_period_ps = 10000;
  int access_poll_limit = 64;
  int access_wait_tcks = 8;
  bit check_tdo_en = 1;
  bit running = 1;
  bit bitbang_mode = 0;
  tap_state_e state = TEST_LOGIC_RESET;
  logic [3:0] current_ir = IR_IDCODE;
  logic [3:0] ir_capture;
  longint unsigned tck_count = 0;
  int errors = 0;

  initial begin
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    trst_n = 1'b0;
  end

  // TCK
  initial begin
    forever begin
      if (running && !bitbang_mode) begin
        #(half_period_ps) tck = 1'b1;
        #(half_period_ps) tck = 1'b0;
      end else begin
        wait (running && !bitbang_mode);
      end
    end
  end

  function automatic tap_state_e next_state(tap_state_e from, logic tms_value);
    case (from)
      TEST_LOGIC_RESET: return tms_value ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE: return tms_value ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR: return tms_value ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR: return tms_value ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: return tms_value ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: return tms_value ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR: return tms_value ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: return tms_value ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR: return tms_value ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR: return tms_value ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR: return tms_value ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: return tms_value ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: return tms_value ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR: return tms_value ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: return tms_value ? UPDATE_IR : SHIFT_IR;
      default: return tms_value ? SELECT_DR : RUN_TEST_IDLE;
    endcase
  endfunction

  // State tracker, whoever drives the pins
  logic [3:0] ir_shift;
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state <= TEST_LOGIC_RESET;
      current_ir <= IR_IDCODE;
    end else begin
      tck_count <= tck_count + 1;
      if (check_tdo_en && tdo_en !== (state == SHIFT_DR || state == SHIFT_IR)) begin
        $error("tdo_en is %b in TAP state %s", tdo_en, state.name());
        errors++;
      end
      if (state == SHIFT_IR) ir_shift <= {tdi, ir_shift[3:1]};
      if (state == UPDATE_IR) current_ir <= ir_shift;
      if (next_state(state, tms) == TEST_LOGIC_RESET) current_ir <= IR_IDCODE;
      state <= next_state(state, tms);
    end
  end

  function automatic bit tck_stopped();
    if (!running || bitbang_mode) begin
      $error("TAP task called with TCK stopped");
      errors++;
      return 1;
    end
    return 0;
  endfunction

  // Rising TCK edges since the last trst_n release, and which of them the
  // first step after it used
  int edges_since_trst = 0;
  int first_step_edge = -1;

  always @(posedge tck) if (trst_n === 1'b1) edges_since_trst <= edges_since_trst + 1;

  // One TCK: TMS and TDI change after the falling edge, TDO is taken at the rising edge
  task automatic do_clock(input logic tms_value, input logic tdi_value, output logic tdo_value);
    tdo_value = 1'b0;
    if (tck_stopped()) return;
    @(negedge tck);
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
    if (first_step_edge < 0) first_step_edge = edges_since_trst + 1;
    tdo_value = tdo;
    #1;
  endtask

  task automatic do_step(input logic tms_value);
    logic unused;
    do_clock(tms_value, 1'b0, unused);
  endtask

  // TMS is held high while trst_n rises, as 1149.1 asks. With TCK running
  // the pulse covers two rising edges and ends a quarter period before a
  // falling edge, where the next task sets TMS, so that task's first step
  // is the first rising TCK after the release.
  task automatic do_trst_reset();
    trst_n = 1'b0;
    tms = 1'b1;
    if (!running || bitbang_mode) begin
      #(4 * half_period_ps);
      trst_n = 1'b1;
      return;
    end
    repeat (2) @(posedge tck);
    #(half_period_ps / 2);
    trst_n = 1'b1;
    edges_since_trst = 0;
    first_step_edge = -1;
  endtask

  task automatic do_tms_reset();
    repeat (5) do_step(1'b1);
  endtask

  task automatic do_goto_idle();
    int guard = 0;
    while (state != RUN_TEST_IDLE && guard < 16) begin
      case (state)
        TEST_LOGIC_RESET, SELECT_DR, SELECT_IR, UPDATE_DR, UPDATE_IR: do_step(1'b0);
        default: do_step(1'b1);
      endcase
      guard++;
    end
  endtask

  task automatic do_idle(input int n);
    do_goto_idle();
    repeat (n) do_step(1'b0);
  endtask

  task automatic do_stop_tck();
    if (running) @(negedge tck);
    running = 0;
  endtask

  task automatic do_start_tck();
    running = 1;
  endtask

  // Shift from Shift-IR or Shift-DR, leaving in Exit1
  task automatic do_shift(input int len, input logic [63:0] din, output logic [63:0] dout);
    dout = '0;
    for (int index = 0; index < len; index++) do_clock(index == len - 1, din[index], dout[index]);
  endtask

  task automatic do_ir_scan(input logic [3:0] ir);
    logic [63:0] dout;
    if (state != UPDATE_DR && state != UPDATE_IR) do_goto_idle();
    do_step(1'b1);
    do_step(1'b1);
    do_step(1'b0);
    do_step(1'b0);
    do_shift(4, {60'd0, ir}, dout);
    ir_capture = dout[3:0];
    if (ir_capture !== 4'b0101) begin
      $error("Capture-IR gave %b, expected 0101", ir_capture);
      errors++;
    end
    do_step(1'b1);
    do_step(1'b0);
  endtask

  // DR scan from Run-Test/Idle or an Update state, ending in Update-DR
  task automatic do_dr_scan_to_update(input int len, input logic [63:0] din,
                                      output logic [63:0] dout);
    if (state != UPDATE_DR && state != UPDATE_IR) do_goto_idle();
    do_step(1'b1);
    do_step(1'b0);
    do_step(1'b0);
    do_shift(len, din, dout);
    do_step(1'b1);
  endtask

  task automatic do_dr_scan(input int len, input logic [63:0] din, output logic [63:0] dout);
    do_dr_scan_to_update(len, din, dout);
    do_step(1'b0);
  endtask

  // Two scans on the shortest path: Update-DR, Select-DR-Scan, Capture-DR
  task automatic do_dr_scan_pair(input int len, input logic [63:0] din_first,
                                 input logic [63:0] din_second, output logic [63:0] dout_first,
                                 output logic [63:0] dout_second);
    do_dr_scan_to_update(len, din_first, dout_first);
    do_dr_scan_to_update(len, din_second, dout_second);
    do_step(1'b0);
  endtask

  // Shift part of a DR scan, then five TCKs with TMS high
  task automatic do_dr_scan_abort(input int len, input logic [63:0] din, input int shifted);
    logic unused;
    do_goto_idle();
    do_step(1'b1);
    do_step(1'b0);
    do_step(1'b0);
    for (int index = 0; index < shifted && index < len; index++) do_clock(1'b0, din[index], unused);
    do_tms_reset();
  endtask

  function automatic logic [63:0] reg_access_word(bit write, logic [15:0] addr,
                                                  logic [31:0] wdata);
    return {15'd0, wdata, addr, write};
  endfunction

  task automatic do_select_reg_access();
    if (current_ir !== IR_REG_ACCESS || state == TEST_LOGIC_RESET) do_ir_scan(IR_REG_ACCESS);
  endtask

  // Register access through REG_ACCESS. The command is scanned until a
  // capture shows busy low, which means its Update-DR issued it. The result
  // is then polled with reads of the same address, which have no side effect.
  task automatic do_reg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    logic [63:0] dout;
    int polls;
    bit issued = 0;
    rdata = '0;
    error = 1;
    do_select_reg_access();

    for (polls = 0; polls < access_poll_limit && !issued; polls++) begin
      do_dr_scan(REG_ACCESS_LENGTH, reg_access_word(write, addr, wdata), dout);
      issued = !dout[0];
      if (!issued) do_idle(access_wait_tcks);
    end
    if (!issued) begin
      $display("TEST FAILED TAP access to 0x%04h never issued, busy stayed high", addr);
      errors++;
      return;
    end

    for (polls = 0; polls < access_poll_limit; polls++) begin
      do_idle(access_wait_tcks);
      do_dr_scan(REG_ACCESS_LENGTH, reg_access_word(1'b0, addr, 32'd0), dout);
      if (!dout[0] && dout[1]) begin
        error = dout[2];
        rdata = dout[48:17];
        return;
      end
      if (!dout[0] && !dout[1]) begin
        $display("TEST FAILED TAP access to 0x%04h lost, neither busy nor done", addr);
        errors++;
        return;
      end
    end
    $display("TEST FAILED TAP access to 0x%04h never completed", addr);
    errors++;
  endtask

  task automatic do_read_idcode(output logic [31:0] idcode);
    logic [63:0] dout;
    do_ir_scan(IR_IDCODE);
    do_dr_scan(32, 64'd0, dout);
    idcode = dout[31:0];
  endtask

  task automatic do_read_status(output logic [31:0] status);
    logic [63:0] dout;
    do_ir_scan(IR_STATUS);
    do_dr_scan(32, 64'd0, dout);
    status = dout[31:0];
  endtask

  // remote_bitbang bridge
  import "DPI-C" function int cmb_bitbang_start(input string config_path);
  import "DPI-C" function int cmb_bitbang_next(input int timeout_ms);
  import "DPI-C" function void cmb_bitbang_reply(input int value);
  import "DPI-C" function int cmb_bitbang_finish(input int timeout_ms);
  import "DPI-C" function string cmb_bitbang_result();

  // Hands the pins to OpenOCD until it quits. Every pin write advances time
  // by half a TCK period, so OpenOCD's TCK runs at 50 MHz in simulated time.
  task automatic do_bitbang_session(input string config_path, input int timeout_ms,
                                 output int exit_status, output string result_line);
    int command;
    int reset_code;
    int commands = 0;
    exit_status = -1;
    result_line = "";
    if (cmb_bitbang_start(config_path) < 0) begin
      $display("TEST FAILED remote_bitbang server or openocd did not start");
      return;
    end
    do_stop_tck();
    bitbang_mode = 1;
    forever begin
      command = cmb_bitbang_next(timeout_ms);
      if (command < 0) break;
      commands++;
      case (command)
        "0", "1", "2", "3", "4", "5", "6", "7": begin
          tck = command[2];
          tms = command[1];
          tdi = command[0];
          #(half_period_ps);
        end
        "R": cmb_bitbang_reply(tdo === 1'b1 ? "1" : "0");
        "r", "s", "t", "u": begin
          reset_code = command - "r";
          trst_n = !reset_code[1];
          #(half_period_ps);
        end
        "B", "b": ;
        "Q": break;
        default: begin
          $display("TEST FAILED remote_bitbang command 0x%02h not handled", command);
          errors++;
        end
      endcase
    end
    if (command == -1) $display("TEST FAILED remote_bitbang timed out after %0d commands", commands);
    exit_status = cmb_bitbang_finish(timeout_ms);
    result_line = cmb_bitbang_result();
    tck = 1'b0;
    trst_n = 1'b1;
    bitbang_mode = 0;
    do_start_tck();
  endtask

  // Requests. Verilator inlines a task at every call site, so the public
  // tasks only post a request and wait, and one process runs the scans.
  typedef enum int {
    REQ_TRST_RESET,
    REQ_TMS_RESET,
    REQ_GOTO_IDLE,
    REQ_IDLE,
    REQ_STOP_TCK,
    REQ_START_TCK,
    REQ_IR_SCAN,
    REQ_DR_SCAN,
    REQ_DR_SCAN_PAIR,
    REQ_DR_SCAN_ABORT,
    REQ_SELECT_REG_ACCESS,
    REQ_REG_ACCESS,
    REQ_READ_IDCODE,
    REQ_READ_STATUS,
    REQ_BITBANG
  } request_kind_e;

  typedef struct {
    request_kind_e kind;
    int            count;
    logic [63:0]   first;
    logic [63:0]   second;
    bit            write;
    logic [15:0]   addr;
    logic [31:0]   wdata;
    string         text;
  } request_t;

  request_t requests[$];
  int unsigned posted = 0;
  int unsigned served = 0;
  logic [63:0] result_first;
  logic [63:0] result_second;
  bit result_error;
  int result_status;
  string result_text;

  task automatic post(input request_t request);
    int unsigned ticket;
    requests.push_back(request);
    posted++;
    ticket = posted;
    wait (served == ticket);
  endtask

  function automatic request_t make(request_kind_e kind);
    request_t request;
    request = '{kind: kind, text: "", default: 0};
    return request;
  endfunction

  always begin
    request_t request;
    logic [31:0] word;
    wait (posted != served);
    request = requests.pop_front();
    case (request.kind)
      REQ_TRST_RESET: do_trst_reset();
      REQ_TMS_RESET: do_tms_reset();
      REQ_GOTO_IDLE: do_goto_idle();
      REQ_IDLE: do_idle(request.count);
      REQ_STOP_TCK: do_stop_tck();
      REQ_START_TCK: do_start_tck();
      REQ_IR_SCAN: do_ir_scan(request.first[3:0]);
      REQ_DR_SCAN: do_dr_scan(request.count, request.first, result_first);
      REQ_DR_SCAN_PAIR:
      do_dr_scan_pair(request.count, request.first, request.second, result_first, result_second);
      REQ_DR_SCAN_ABORT: do_dr_scan_abort(request.count, request.first, int'(request.second));
      REQ_SELECT_REG_ACCESS: do_select_reg_access();
      REQ_REG_ACCESS: begin
        do_reg_access(request.write, request.addr, request.wdata, word, result_error);
        result_first = {32'd0, word};
      end
      REQ_READ_IDCODE: begin
        do_read_idcode(word);
        result_first = {32'd0, word};
      end
      REQ_READ_STATUS: begin
        do_read_status(word);
        result_first = {32'd0, word};
      end
      default: do_bitbang_session(request.text, request.count, result_status, result_text);
    endcase
    served++;
  end

  task automatic trst_reset();
    post(make(REQ_TRST_RESET));
  endtask

  task automatic tms_reset();
    post(make(REQ_TMS_RESET));
  endtask

  task automatic goto_idle();
    post(make(REQ_GOTO_IDLE));
  endtask

  task automatic idle(input int n);
    request_t request = make(REQ_IDLE);
    request.count = n;
    post(request);
  endtask

  task automatic stop_tck();
    post(make(REQ_STOP_TCK));
  endtask

  task automatic start_tck();
    post(make(REQ_START_TCK));
  endtask

  task automatic ir_scan(input logic [3:0] ir);
    request_t request = make(REQ_IR_SCAN);
    request.first = {60'd0, ir};
    post(request);
  endtask

  task automatic dr_scan(input int len, input logic [63:0] din, output logic [63:0] dout);
    request_t request = make(REQ_DR_SCAN);
    request.count = len;
    request.first = din;
    post(request);
    dout = result_first;
  endtask

  task automatic dr_scan_pair(input int len, input logic [63:0] din_first,
                              input logic [63:0] din_second, output logic [63:0] dout_first,
                              output logic [63:0] dout_second);
    request_t request = make(REQ_DR_SCAN_PAIR);
    request.count = len;
    request.first = din_first;
    request.second = din_second;
    post(request);
    dout_first = result_first;
    dout_second = result_second;
  endtask

  task automatic dr_scan_abort(input int len, input logic [63:0] din, input int shifted);
    request_t request = make(REQ_DR_SCAN_ABORT);
    request.count = len;
    request.first = din;
    request.second = 64'(shifted);
    post(request);
  endtask

  task automatic select_reg_access();
    post(make(REQ_SELECT_REG_ACCESS));
  endtask

  task automatic reg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    request_t request = make(REQ_REG_ACCESS);
    request.write = write;
    request.addr = addr;
    request.wdata = wdata;
    post(request);
    rdata = result_first[31:0];
    error = result_error;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] wdata, output bit error);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, unused, error);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] rdata, output bit error);
    reg_access(1'b0, addr, 32'd0, rdata, error);
  endtask

  task automatic read_idcode(output logic [31:0] idcode);
    post(make(REQ_READ_IDCODE));
    idcode = result_first[31:0];
  endtask

  task automatic read_status(output logic [31:0] status);
    post(make(REQ_READ_STATUS));
    status = result_first[31:0];
  endtask

  task automatic bitbang_session(input string config_path, input int timeout_ms,
                                 output int exit_status, output string result_line);
    request_t request = make(REQ_BITBANG);
    request.text = config_path;
    request.count = timeout_ms;
    post(request);
    exit_status = result_status;
    result_line = result_text;
  endtask

endmodule
