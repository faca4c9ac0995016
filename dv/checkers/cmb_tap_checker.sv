// Bound checker for cmb_tap
module cmb_tap_checker (
    input logic       tck,
    input logic       trst_n,
    input logic       tck_rst_n,
    input logic       tms,
    input logic [3:0] state_reg,
    input logic [3:0] ir_reg,
    input logic [3:0] ir_shift_reg,
    input logic       tdo_en
);

  // Flops start random, so the checks wait for the first clock edge, which
  // has applied the reset.
  logic tck_armed = 1'b0;

  always_ff @(posedge tck) begin
    tck_armed <= 1'b1;
  end

  localparam logic [3:0] ST_TEST_LOGIC_RESET = 4'h0;
  localparam logic [3:0] ST_RUN_TEST_IDLE = 4'h1;
  localparam logic [3:0] ST_SHIFT_DR = 4'h4;
  localparam logic [3:0] ST_SHIFT_IR = 4'hB;
  localparam logic [3:0] ST_CAPTURE_IR = 4'hA;
  localparam logic [3:0] ST_UPDATE_IR = 4'hF;
  localparam logic [3:0] IR_IDCODE = 4'b0001;
  localparam logic [3:0] IR_CAPTURE = 4'b0101;

  // Reset
  reset_forces_test_logic_reset :
  assert property (@(posedge tck) disable iff (!tck_armed) !trst_n |-> state_reg == ST_TEST_LOGIC_RESET);

  // TMS alone moves the controller, also while the TCK-side reset synchronizer
  // is still releasing
  leaves_test_logic_reset_on_tms :
  assert property (@(posedge tck) disable iff (!tck_armed || !trst_n)
                   state_reg == ST_TEST_LOGIC_RESET && !tms |=> state_reg == ST_RUN_TEST_IDLE);

  idcode_in_test_logic_reset :
  assert property (@(posedge tck) disable iff (!tck_armed)
                   state_reg == ST_TEST_LOGIC_RESET |-> ir_reg == IR_IDCODE);

  // Instruction register
  capture_ir_value :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_rst_n)
                   state_reg == ST_CAPTURE_IR |=> ir_shift_reg == IR_CAPTURE);

  instruction_changes_on_update :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_rst_n) ir_reg != $past(
      ir_reg
  ) |-> $past(
      state_reg
  ) == ST_UPDATE_IR || state_reg == ST_TEST_LOGIC_RESET);

  // TDO enable follows the shift states, half a period late
  tdo_enable_in_shift_only :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_rst_n)
                   tdo_en == (state_reg == ST_SHIFT_DR || state_reg == ST_SHIFT_IR));

  // Cover points of the test plan
  wire shifting = state_reg == ST_SHIFT_DR || state_reg == ST_SHIFT_IR;

  // Customer corner case, both ways of resetting the TAP
  cover_tms_reset_in_shift :
  cover property (@(posedge tck) disable iff (!tck_armed || !trst_n)
                  shifting && tms ##1 tms [* 4] ##1 state_reg == ST_TEST_LOGIC_RESET);

  // The assertion of trst_n resets the state at once, so its sampled value
  // still shows the shift state
  cover_trst_in_shift :
  cover property (@(negedge trst_n) tck_armed && shifting);

endmodule

bind cmb_tap cmb_tap_checker u_cmb_tap_checker (
    .tck(tck),
    .trst_n(trst_n),
    .tck_rst_n(tck_rst_n),
    .tms(tms),
    .state_reg(state_reg),
    .ir_reg(ir_reg),
    .ir_shift_reg(ir_shift_reg),
    .tdo_en(tdo_en)
);
