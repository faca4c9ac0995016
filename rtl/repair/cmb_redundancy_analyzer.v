// Redundancy analyser of one repairable collar
module cmb_redundancy_analyzer (
    clk,
    rst_n,
    run_start,
    run_analysis,
    applied,
    collar_active,
    fail_flag,
    fail_bits,
    shadow_bank,
    shadow_row,
    pass_end,
    load_pending,
    busy,
    result,
    pending,
    unrepairable,
    status
);

  parameter integer MEM_TYPE = 0;

  `include "cmb_memory_map.vh"

  localparam integer DW = cmb_type_width(MEM_TYPE);

  input clk;
  input rst_n;
  input run_start;
  input run_analysis;
  input [41:0] applied;
  input collar_active;
  input fail_flag;
  input [DW-1:0] fail_bits;
  input [1:0] shadow_bank;
  input [9:0] shadow_row;
  input pass_end;
  input load_pending;
  output busy;
  output [41:0] result;
  output pending;
  output unrepairable;
  output [19:0] status;

  reg pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else if (load_pending) begin
      pending_reg <= 1'b0;
    end
  end

  assign busy = 1'b0;
  assign result = 42'd0;
  assign pending = pending_reg;
  assign unrepairable = 1'b0;
  assign status = 20'd0;

endmodule
