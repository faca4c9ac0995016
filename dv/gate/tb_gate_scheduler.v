// Scheduler netlist from power-up X through reset
`timescale 1ns / 1ps

module tb_gate_scheduler;

  localparam integer CONTROLLERS = 5;
  localparam integer RESET_CYCLES = 2;
  localparam integer IDLE_CYCLES = 8;

  reg clk;
  reg rst_n;

  reg s_reg_valid;
  reg s_reg_write;
  reg [11:0] s_reg_addr;
  reg [31:0] s_reg_wdata;
  wire s_reg_done;
  wire s_reg_error;
  wire [31:0] s_reg_rdata;

  wire [CONTROLLERS-1:0] ctrl_start;
  wire [CONTROLLERS-1:0] ctrl_abort;
  wire cfg_locked;
  reg [CONTROLLERS-1:0] ctrl_busy;
  reg [CONTROLLERS-1:0] ctrl_done;
  reg [CONTROLLERS-1:0] ctrl_fail;
  reg [CONTROLLERS-1:0] ctrl_error;
  reg [63:0] seq_collar_enable;
  reg [3:0] seq_sequential;
  reg [1:0] flash_bank_enable;
  reg flash_parallel;
  reg repair_busy;
  reg repair_loaded;

  wire bist_busy;
  wire bist_done;
  wire bist_fail;
  wire irq;
  wire [31:0] summary_status;

  integer errors;
  integer cycle;

  cmb_scheduler dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_reg_valid(s_reg_valid),
      .s_reg_write(s_reg_write),
      .s_reg_addr(s_reg_addr),
      .s_reg_wdata(s_reg_wdata),
      .s_reg_done(s_reg_done),
      .s_reg_error(s_reg_error),
      .s_reg_rdata(s_reg_rdata),
      .ctrl_start(ctrl_start),
      .ctrl_abort(ctrl_abort),
      .cfg_locked(cfg_locked),
      .ctrl_busy(ctrl_busy),
      .ctrl_done(ctrl_done),
      .ctrl_fail(ctrl_fail),
      .ctrl_error(ctrl_error),
      .seq_collar_enable(seq_collar_enable),
      .seq_sequential(seq_sequential),
      .flash_bank_enable(flash_bank_enable),
      .flash_parallel(flash_parallel),
      .repair_busy(repair_busy),
      .repair_loaded(repair_loaded),
      .bist_busy(bist_busy),
      .bist_done(bist_done),
      .bist_fail(bist_fail),
      .irq(irq),
      .summary_status(summary_status)
  );

  // 450 MHz
  initial begin
    clk = 1'b0;
    forever #1.111 clk = ~clk;
  end

  // One output group, failing when any bit is not 0 or 1
  task check_known;
    input [8*16-1:0] name;
    input [63:0] value;
    input integer width;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          $display("FAIL cycle %0d: %0s[%0d] is %b", cycle, name, bit_index, value[bit_index]);
          errors = errors + 1;
        end
      end
    end
  endtask

  task check_outputs;
    begin
      check_known("s_reg_done", {63'd0, s_reg_done}, 1);
      check_known("s_reg_error", {63'd0, s_reg_error}, 1);
      check_known("ctrl_start", {59'd0, ctrl_start}, CONTROLLERS);
      check_known("ctrl_abort", {59'd0, ctrl_abort}, CONTROLLERS);
      check_known("cfg_locked", {63'd0, cfg_locked}, 1);
      check_known("bist_busy", {63'd0, bist_busy}, 1);
      check_known("bist_done", {63'd0, bist_done}, 1);
      check_known("bist_fail", {63'd0, bist_fail}, 1);
      check_known("irq", {63'd0, irq}, 1);
      check_known("summary_status", {32'd0, summary_status}, 32);
      check_known("s_reg_rdata", {32'd0, s_reg_rdata}, 32);
    end
  endtask

  // The netlist starts with every flop at X. The inputs are idle and known.
  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    s_reg_valid = 1'b0;
    s_reg_write = 1'b0;
    s_reg_addr = 12'd0;
    s_reg_wdata = 32'd0;
    ctrl_busy = {CONTROLLERS{1'b0}};
    ctrl_done = {CONTROLLERS{1'b0}};
    ctrl_fail = {CONTROLLERS{1'b0}};
    ctrl_error = {CONTROLLERS{1'b0}};
    seq_collar_enable = 64'd0;
    seq_sequential = 4'd0;
    flash_bank_enable = 2'd0;
    flash_parallel = 1'b0;
    repair_busy = 1'b0;
    repair_loaded = 1'b0;

    // Reset for the two edges of the reset synchronizer
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    #0.5;
    check_outputs;
    rst_n = 1'b1;

    // Idle after the release
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      cycle = cycle + 1;
      #0.5;
      check_outputs;
      if (ctrl_start !== {CONTROLLERS{1'b0}} || bist_busy !== 1'b0 || irq !== 1'b0) begin
        $display("FAIL cycle %0d: scheduler not idle after reset", cycle);
        errors = errors + 1;
      end
    end

    if (errors == 0) begin
      $display("PASS gate_scheduler: every output known after %0d reset cycles", RESET_CYCLES);
    end else begin
      $display("FAIL gate_scheduler: %0d unknown or wrong output bits", errors);
    end
    $finish;
  end

endmodule
