`timescale 1ps / 1ps

// RAM group testbench, one build per -GGROUP and -GCOLLARS, with TCAM models
// on the collars of type H
// Model arithmetic runs on int and narrows into register fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_group #(
    parameter int GROUP = 2,
    parameter int COLLARS = 1
);

  import cmb_ref_pkg::*;
  import cmb_ref_repair_pkg::*;

  `include "cmb_memory_map.vh"

  localparam int CLK_HALF_PS = 1111;
  localparam int REPAIR_SLOTS = 8;
  localparam int REPAIR_COLLARS = COLLARS < REPAIR_SLOTS ? COLLARS : REPAIR_SLOTS;

  // The group's buses hold its collars' fields in collar order, as the top
  // gathers them from the bus positions
  function automatic int addr_at(int collar);
    addr_at = 0;
    for (int c = 0; c < collar; c++) addr_at += cmb_type_addr_bits(cmb_collar_type(GROUP, c));
  endfunction

  function automatic int data_at(int collar);
    data_at = 0;
    for (int c = 0; c < collar; c++) data_at += cmb_type_width(cmb_collar_type(GROUP, c));
  endfunction

  function automatic int waddr_at(int collar);
    waddr_at = 0;
    for (int c = 0; c < collar; c++)
      if (cmb_type_two_port(cmb_collar_type(GROUP, c)) != 0) waddr_at += cmb_type_addr_bits(cmb_collar_type(GROUP, c));
  endfunction

  function automatic int mask_at(int collar);
    mask_at = 0;
    for (int c = 0; c < collar; c++)
      if (cmb_type_bit_mask(cmb_collar_type(GROUP, c)) != 0) mask_at += cmb_type_width(cmb_collar_type(GROUP, c));
  endfunction

  function automatic int search_at(int collar);
    search_at = 0;
    for (int c = 0; c < collar; c++) if (cmb_type_search(cmb_collar_type(GROUP, c)) != 0) search_at++;
  endfunction

  localparam int ROW_COLLARS = cmb_group_collars(GROUP);
  localparam int FIRST = cmb_inst_position(GROUP, 0);
  localparam int ADDR_SPAN = addr_at(COLLARS);
  localparam int DATA_SPAN = data_at(COLLARS);
  localparam int WADDR_SPAN = waddr_at(COLLARS);
  localparam int MASK_SPAN = mask_at(COLLARS);
  localparam int SEARCHES = search_at(COLLARS);
  localparam int WADDR_SPAN_PORT = WADDR_SPAN > 0 ? WADDR_SPAN : 1;
  localparam int MASK_SPAN_PORT = MASK_SPAN > 0 ? MASK_SPAN : 1;
  localparam int SEARCH_PORT = SEARCHES > 0 ? SEARCHES : 1;

  // Clock and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic por_rst_n = 1'b0;

  // Retimed copy of rst_n, as the top's reset synchronizer makes it
  logic retimed_reg = 1'b0;
  wire retimed_rst_n = retimed_reg || rst_n;

  always @(posedge clk) retimed_reg <= rst_n;

  always #(CLK_HALF_PS) clk = ~clk;

  always @(posedge clk) cmb_tb_pkg::cycle <= cmb_tb_pkg::cycle + 1;

  // Register and controller ports
  logic        reg_valid = 1'b0;
  logic        reg_write = 1'b0;
  logic [11:0] reg_addr = '0;
  logic [31:0] reg_wdata = '0;
  wire         reg_done;
  wire         reg_error;
  wire  [31:0] reg_rdata;
  logic        ctrl_start = 1'b0;
  logic        ctrl_abort = 1'b0;
  logic        cfg_locked = 1'b0;
  wire         ctrl_busy;
  wire         ctrl_done;
  wire         ctrl_fail;
  wire         ctrl_error;
  wire  [ROW_COLLARS-1:0] seq_collar_enable;
  wire         seq_sequential;

  // Memory side
  wire [COLLARS-1:0] mem_me;
  wire [COLLARS-1:0] mem_we;
  wire [ADDR_SPAN-1:0] mem_addr;
  wire [WADDR_SPAN_PORT-1:0] mem_waddr;
  wire [DATA_SPAN-1:0] mem_wdata;
  wire [MASK_SPAN_PORT-1:0] mem_bmask;
  wire [DATA_SPAN-1:0] mem_rdata;
  wire [COLLARS-1:0] mem_test;
  wire [SEARCH_PORT-1:0] mem_search;
  wire [SEARCH_PORT*CMB_KEY_W-1:0] mem_key;
  wire [SEARCH_PORT-1:0] mem_hit;
  wire [SEARCH_PORT-1:0] mem_multi_hit;
  wire [SEARCH_PORT*CMB_INDEX_W-1:0] mem_index;

  // Repair side, with the repair controller held idle
  wire [REPAIR_SLOTS*CMB_REPAIR_W-1:0] mem_repair;
  wire [REPAIR_SLOTS*CMB_REPAIR_W-1:0] analysis_result;
  wire [REPAIR_SLOTS*20-1:0] analysis_status;
  wire [REPAIR_SLOTS-1:0] analysis_pending;
  wire [REPAIR_SLOTS-1:0] analysis_unrepairable;
  wire repair_chain_so;

  cmb_ram_group #(
      .GROUP          (GROUP),
      .COLLARS        (COLLARS),
      .REPAIR_SLOTS   (REPAIR_SLOTS),
      .REPAIR_W       (CMB_REPAIR_W),
      .SEARCH_PORT    (SEARCH_PORT),
      .KEY_W          (CMB_KEY_W),
      .INDEX_W        (CMB_INDEX_W),
      .ADDR_SPAN      (ADDR_SPAN),
      .WADDR_SPAN_PORT(WADDR_SPAN_PORT),
      .DATA_SPAN      (DATA_SPAN),
      .MASK_SPAN_PORT (MASK_SPAN_PORT)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .retimed_rst_n        (retimed_rst_n),
      .por_rst_n            (por_rst_n),
      .s_reg_valid          (reg_valid),
      .s_reg_write          (reg_write),
      .s_reg_addr           (reg_addr),
      .s_reg_wdata          (reg_wdata),
      .s_reg_done           (reg_done),
      .s_reg_error          (reg_error),
      .s_reg_rdata          (reg_rdata),
      .ctrl_start           (ctrl_start),
      .ctrl_abort           (ctrl_abort),
      .cfg_locked           (cfg_locked),
      .ctrl_busy            (ctrl_busy),
      .ctrl_done            (ctrl_done),
      .ctrl_fail            (ctrl_fail),
      .ctrl_error           (ctrl_error),
      .seq_collar_enable    (seq_collar_enable),
      .seq_sequential       (seq_sequential),
      .func_me              ('0),
      .func_we              ('0),
      .func_addr            ('0),
      .func_waddr           ('0),
      .func_wdata           ('0),
      .func_bmask           ('0),
      .mem_me               (mem_me),
      .mem_we               (mem_we),
      .mem_addr             (mem_addr),
      .mem_waddr            (mem_waddr),
      .mem_wdata            (mem_wdata),
      .mem_bmask            (mem_bmask),
      .mem_rdata            (mem_rdata),
      .mem_test             (mem_test),
      .func_search          ('0),
      .func_key             ('0),
      .mem_search           (mem_search),
      .mem_key              (mem_key),
      .mem_hit              (mem_hit),
      .mem_multi_hit        (mem_multi_hit),
      .mem_index            (mem_index),
      .mem_repair           (mem_repair),
      .repair_busy          (1'b0),
      .repair_chain_si      (1'b0),
      .repair_chain_so      (repair_chain_so),
      .repair_capture       (1'b0),
      .repair_shift         (1'b0),
      .repair_update        (1'b0),
      .repair_apply         (1'b0),
      .repair_clear         (1'b0),
      .repair_mask          ('0),
      .analysis_result      (analysis_result),
      .analysis_status      (analysis_status),
      .analysis_pending     (analysis_pending),
      .analysis_unrepairable(analysis_unrepairable)
  );

  // Memory models, numbered by their bus positions in the whole block
  for (genvar k = 0; k < COLLARS; k++) begin : g_mem
    localparam int INST = cmb_inst_position(GROUP, k);
    localparam int TYPE = cmb_collar_type(GROUP, k);
    localparam int W = cmb_type_width(TYPE);
    localparam int AW = cmb_type_addr_bits(TYPE);
    localparam int A_AT = addr_at(k);
    localparam int D_AT = data_at(k);

    if (cmb_type_search(TYPE) != 0) begin : g_tcam
      localparam int S_AT = search_at(k);

      cmb_tcam_model #(
          .INST(INST)
      ) u_mem (
          .clk      (clk),
          .me       (mem_me[k]),
          .we       (mem_we[k]),
          .addr     (mem_addr[A_AT+:AW]),
          .wdata    (mem_wdata[D_AT+:W]),
          .rdata    (mem_rdata[D_AT+:W]),
          .test     (mem_test[k]),
          .search   (mem_search[S_AT]),
          .key      (mem_key[CMB_KEY_W*S_AT+:CMB_KEY_W]),
          .hit      (mem_hit[S_AT]),
          .multi_hit(mem_multi_hit[S_AT]),
          .index    (mem_index[CMB_INDEX_W*S_AT+:CMB_INDEX_W])
      );
    end else begin : g_sram
      wire [AW-1:0] waddr_pins;
      wire [W-1:0] bmask_pins;
      wire [41:0] repair_pins;

      if (cmb_type_two_port(TYPE) != 0) begin : g_waddr
        assign waddr_pins = mem_waddr[waddr_at(k)+:AW];
      end else begin : g_no_waddr
        assign waddr_pins = '0;
      end

      if (cmb_type_bit_mask(TYPE) != 0) begin : g_bmask
        assign bmask_pins = mem_bmask[mask_at(k)+:W];
      end else begin : g_no_bmask
        assign bmask_pins = '1;
      end

      if (cmb_type_repairable(TYPE) != 0) begin : g_repair
        assign repair_pins = mem_repair[CMB_REPAIR_W*k+:CMB_REPAIR_W];
      end else begin : g_no_repair
        assign repair_pins = '0;
      end

      cmb_sram_model #(
          .INST(INST)
      ) u_mem (
          .clk   (clk),
          .me    (mem_me[k]),
          .we    (mem_we[k]),
          .addr  (mem_addr[A_AT+:AW]),
          .waddr (waddr_pins),
          .wdata (mem_wdata[D_AT+:W]),
          .bmask (bmask_pins),
          .rdata (mem_rdata[D_AT+:W]),
          .test  (mem_test[k]),
          .repair(repair_pins)
      );
    end
  end

  // A group without a TCAM ties its search stubs
  if (SEARCHES == 0) begin : g_no_search
    assign mem_hit = '0;
    assign mem_multi_hit = '0;
    assign mem_index = '0;
  end

  // Results
  string test_name = "";
  int unsigned seed = 1;
  int failures = 0;
  string first_failure = "";

  function automatic void fail_case(string what, string expected, string seen);
    failures++;
    $display("case: test %s, seed %0d, cycle %0d, %s: expected %s, seen %s", test_name, seed,
             cmb_tb_pkg::cycle, what, expected, seen);
    if (first_failure == "")
      first_failure = $sformatf("%s: expected %s, seen %s", what, expected, seen);
  endfunction

  function automatic void check(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) fail_case(what, $sformatf("'h%0h", expected), $sformatf("'h%0h", seen));
  endfunction

  function automatic void check_true(string what, bit condition);
    if (!condition) fail_case(what, "true", "false");
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Models
  repair_model repair;
  group_model model;

  // Sequencer window
  localparam bit [11:0] SEQ_STATUS = 12'h000;
  localparam bit [11:0] RUN_CFG = 12'h004;
  localparam bit [11:0] COLLAR_EN = 12'h008;
  localparam bit [11:0] PROG_LENGTH = 12'h00C;
  localparam bit [11:0] DONE_MAP = 12'h010;
  localparam bit [11:0] FAIL_MAP = 12'h014;
  localparam bit [11:0] INVALID_MAP = 12'h018;
  localparam bit [11:0] CYCLE_LO = 12'h020;
  localparam bit [11:0] CYCLE_HI = 12'h024;
  localparam bit [11:0] PROG_SUMMARY = 12'h028;
  localparam bit [11:0] PAUSE0 = 12'h040;
  localparam bit [11:0] RING_CTRL = 12'h080;
  localparam bit [11:0] RING_DATA_LO = 12'h084;
  localparam bit [11:0] RING_DATA_HI = 12'h088;
  localparam bit [11:0] USER_BG_A = 12'h100;
  localparam bit [11:0] USER_BG_B = 12'h120;
  localparam bit [11:0] USER_MASK = 12'h140;
  localparam bit [11:0] ELEM_BASE = 12'h400;
  localparam bit [11:0] DLOG_HEAD0 = 12'h800;
  localparam bit [11:0] DLOG_POP = 12'h820;
  localparam bit [11:0] DLOG_STATUS = 12'h824;
  localparam bit [11:0] DLOG_PUSHED = 12'h828;
  localparam bit [11:0] DLOG_DROPPED = 12'h82C;
  localparam bit [11:0] DLOG_STALLS = 12'h830;
  localparam bit [11:0] DLOG_DROP_MASK = 12'h834;
  localparam bit [11:0] RESUME_CFG = 12'h840;
  localparam bit [11:0] RESUME_CYCLE_LO = 12'h844;
  localparam bit [11:0] RESUME_CYCLE_HI = 12'h848;
  localparam bit [11:0] SYN_BASE = 12'hA00;
  localparam bit [11:0] SYN_STATUS = 12'hA80;
  localparam bit [11:0] SYN_OVERFLOW = 12'hA84;
  localparam bit [11:0] SYN_OUTSIDE = 12'hA88;
  localparam bit [11:0] SYN_RANGE = 12'hA8C;

  // Register port. The window answers at least one cycle after the request
  // pulse. A pop takes effect in the cycle of its answer, which the capture
  // model needs for its credit count. One process makes every access,
  // because Verilator expands a task with timing at each call site.
  localparam int REG_TIMEOUT = 64;

  bit request_write;
  bit [11:0] request_addr;
  bit [31:0] request_wdata;
  bit [31:0] reply_rdata;
  bit reply_error;
  int unsigned accesses_requested = 0;
  int unsigned accesses_served = 0;

  initial begin
    forever begin
      int waited;
      wait (accesses_requested != accesses_served);
      waited = 0;
      @(negedge clk);
      reg_valid = 1'b1;
      reg_write = request_write;
      reg_addr = request_addr;
      reg_wdata = request_wdata;
      @(negedge clk);
      reg_valid = 1'b0;
      while (reg_done !== 1'b1 && waited < REG_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      reply_rdata = reg_rdata;
      reply_error = reg_error;
      if (reg_done !== 1'b1) begin
        fail_case($sformatf("access 0x%03h", request_addr), "done", "no answer");
        reply_error = 1'b1;
      end else if (request_write && request_addr == DLOG_POP && !reply_error) begin
        model.capture.add_pop(cmb_tb_pkg::cycle);
      end
      accesses_served++;
    end
  end

  task automatic access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                        output bit error);
    request_write = write;
    request_addr = addr;
    request_wdata = wdata;
    accesses_requested++;
    wait (accesses_served == accesses_requested);
    rdata = reply_rdata;
    error = reply_error;
  endtask

  task automatic write_reg(bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit error;
    access(1, addr, data, unused, error);
    if (error) fail_case($sformatf("write 0x%03h", addr), "no error", "error");
  endtask

  task automatic read_reg(bit [11:0] addr, output bit [31:0] data);
    bit error;
    access(0, addr, 0, data, error);
    if (error) fail_case($sformatf("read 0x%03h", addr), "no error", "error");
  endtask

  task automatic check_reg(string what, bit [11:0] addr, bit [31:0] expected);
    bit [31:0] data;
    read_reg(addr, data);
    check(what, data, expected);
  endtask

  // Controller port, driven as the scheduler does: the configuration is
  // locked from the start until the cycle after done
  bit done_seen = 0;
  bit done_fail;
  bit done_error;
  longint unsigned start_cycle;
  longint unsigned done_cycle;
  bit [ROW_COLLARS-1:0] enable_seen;
  bit [COLLARS-1:0] test_seen;

  always @(negedge clk) begin
    if (ctrl_done === 1'b1 && !done_seen) begin
      done_seen = 1;
      done_fail = ctrl_fail;
      done_error = ctrl_error;
      done_cycle = cmb_tb_pkg::cycle;
    end
    if (cfg_locked) enable_seen |= seq_collar_enable;
    test_seen |= mem_test;
  end

  task automatic start_run();
    @(negedge clk);
    done_seen = 0;
    enable_seen = '0;
    test_seen = '0;
    ctrl_start = 1'b1;
    cfg_locked = 1'b1;
    start_cycle = cmb_tb_pkg::cycle;
    @(negedge clk);
    ctrl_start = 1'b0;
  endtask

  // Polls the end, draining the datalog meanwhile when asked
  task automatic wait_run(bit drain, int unsigned limit_cycles);
    int unsigned waited = 0;
    while (!done_seen && waited < limit_cycles) begin
      wait_cycles(500);
      waited += 500;
      if (drain) drain_datalog();
    end
    if (!done_seen) begin
      fail_case("run end", "ctrl_done", "still running");
      return;
    end
    @(negedge clk);
    cfg_locked = 1'b0;
    if (drain) drain_datalog();
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    por_rst_n = 1'b0;
    wait_cycles(8);
    rst_n = 1'b1;
    por_rst_n = 1'b1;
    wait_cycles(4);
  endtask

  `include "tb_group_tests.svh"

endmodule

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
