`timescale 1ps / 1ps
// TAP driver for the unit testbench
module cmb_tap_bfm (
    output logic tck,
    output logic tms,
    output logic tdi,
    output logic trst_n,
    input  logic tdo,
    input  logic tdo_en
);

  int half_period_ps = 10000;
  int errors = 0;

  initial begin
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    trst_n = 1'b1;
    #1 trst_n = 1'b0;
  end

  // One TCK period. TCK runs only inside these tasks, so a test stops it by
  // calling none, and every task leaves it low.
  task automatic clock(input logic tms_value, input logic tdi_value, input logic expect_shift,
                       output logic tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #(half_period_ps);
    tdo_value = tdo;
    if (tdo_en !== expect_shift) begin
      $display("TEST FAILED tdo_en %b, expected %b", tdo_en, expect_shift);
      errors++;
    end
    tck = 1'b1;
    #(half_period_ps);
    tck = 1'b0;
  endtask

  task automatic step(input logic tms_value);
    logic unused;
    clock(tms_value, 1'b0, 1'b0, unused);
  endtask

  task automatic idle(input int count);
    repeat (count) step(1'b0);
  endtask

  // Five TMS-high clocks, then Run-Test/Idle
  task automatic reset_tms();
    repeat (5) step(1'b1);
    step(1'b0);
  endtask

  // trst_n pulse with TCK stopped and TMS high across the release
  task automatic reset_trst(input int low_ps);
    tms = 1'b1;
    trst_n = 1'b0;
    #(low_ps);
    trst_n = 1'b1;
  endtask

  // Shift from Shift-IR or Shift-DR, leaving in Exit1
  task automatic shift(input int width, input logic [63:0] data_in, output logic [63:0] data_out);
    data_out = '0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      clock(bit_index == width - 1, data_in[bit_index], 1'b1, data_out[bit_index]);
    end
  endtask

  // IR scan from Run-Test/Idle to Run-Test/Idle
  task automatic ir_scan(input logic [3:0] instruction, output logic [3:0] captured);
    logic [63:0] data_out;
    step(1'b1);
    step(1'b1);
    step(1'b0);
    step(1'b0);
    shift(4, {60'd0, instruction}, data_out);
    captured = data_out[3:0];
    step(1'b1);
    step(1'b0);
  endtask

  // DR scan from Run-Test/Idle or Update-DR, ending in Update-DR, and in
  // Run-Test/Idle when to_idle is set
  task automatic dr_scan(input int width, input logic [63:0] data_in, input bit to_idle,
                         output logic [63:0] data_out);
    step(1'b1);
    step(1'b0);
    step(1'b0);
    shift(width, data_in, data_out);
    step(1'b1);
    if (to_idle) step(1'b0);
  endtask

endmodule
