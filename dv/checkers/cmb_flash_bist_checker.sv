// Bound checkers for the flash controller, its engines and the flash collar
module cmb_flash_engine_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic        abort_request,
    input logic [23:0] prog_pulse,
    input logic [23:0] erase_pulse,
    input logic        test_reg,
    input logic        cmd_valid_reg,
    input logic [ 2:0] cmd_reg,
    input logic        pulse_reg,
    input logic        bank_busy,
    input logic        fail_valid,
    input logic [ 1:0] fail_kind
);

  localparam logic [2:0] CMD_READ = 3'd0;
  localparam logic [2:0] CMD_ERASE = 3'd2;
  localparam logic [1:0] KIND_BLANK = 2'd3;

  // Flops are undefined until an edge has seen rst_n low. The reset
  // synchronizer can power up with rst_n high for the first edge, so we
  // check nothing until a reset has been seen.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Busy as the engine may know it. After a PROGRAM or ERASE_SECTOR command
  // or a pulse edge leaves the engine, the bank can be busy until a busy
  // sample taken from the fourth cycle on reads low. A new segment allows
  // samples from the second cycle after its start.
  logic       pulse_last;
  logic [2:0] age;
  logic       cleared;
  logic [23:0] width;
  logic       cut;

  wire edge_out = (cmd_valid_reg && cmd_reg != CMD_READ) || (pulse_last && !pulse_reg);
  wire rise = pulse_reg && !pulse_last;
  wire fall = pulse_last && !pulse_reg;
  wire [23:0] expected = (cmd_reg == CMD_ERASE) ? erase_pulse : prog_pulse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_last <= 1'b0;
      age        <= 3'd0;
      cleared    <= 1'b0;
      width      <= '0;
      cut        <= 1'b0;
    end else begin
      pulse_last <= pulse_reg;
      if (start) begin
        age     <= 3'd2;
        cleared <= 1'b0;
      end else if (edge_out) begin
        age     <= 3'd1;
        cleared <= 1'b0;
      end else begin
        if (age != 3'd7) age <= age + 3'd1;
        if (age >= 3'd4 && !bank_busy) cleared <= 1'b1;
      end
      width <= pulse_reg ? width + 24'd1 : '0;
      if (rise) cut <= 1'b0;
      if (abort_request) cut <= 1'b1;
    end
  end

  a_command_not_busy :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) cmd_valid_reg |-> cleared)
  else $error("flash engine: command while the bank may be busy");

  a_pulse_not_busy :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rise |-> cleared)
  else $error("flash engine: pulse rises while the bank may be busy");

  a_command_not_in_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(cmd_valid_reg && pulse_reg))
  else $error("flash engine: command while the pulse is high");

  a_pulse_width :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      (fall && !cut) |-> width == expected)
  else $error("flash engine: pulse of %0d cycles, expected %0d", width, expected);

  a_quiet_outside_test :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      !test_reg |-> !cmd_valid_reg && !pulse_reg)
  else $error("flash engine: command or pulse without the bank in test");

  // Cover points of the test plan. The command register keeps the armed
  // command through its pulse and the busy wait after it.
  wire erase_armed = cmd_reg == CMD_ERASE;

  // Customer corner case
  cover_abort_in_erase_pulse :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      abort_request && pulse_reg && erase_armed);

  cover_abort_in_erase_busy :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      abort_request && !pulse_reg && erase_armed && bank_busy);

  cover_blank_check_failure :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      fail_valid && fail_kind == KIND_BLANK);

  cover_reset_in_pulse :
  cover property (@(posedge clk) disable iff (!reset_seen) rst_n && pulse_reg ##1 !rst_n);

endmodule

module cmb_flash_collar_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        flf_cmd_valid,
    input logic [ 2:0] flf_cmd,
    input logic [15:0] flf_addr,
    input logic [63:0] flf_wdata,
    input logic        flf_pulse,
    input logic        fl_cmd_valid,
    input logic [ 2:0] fl_cmd,
    input logic [15:0] fl_addr,
    input logic [63:0] fl_wdata,
    input logic        fl_pulse,
    input logic        fl_test
);

  a_pass_through :
  assert property (@(posedge clk) !fl_test |->
      {fl_cmd_valid, fl_cmd, fl_addr, fl_wdata, fl_pulse}
      == {flf_cmd_valid, flf_cmd, flf_addr, flf_wdata, flf_pulse})
  else $error("flash collar: functional side not passed through");

  a_test_cleared_in_reset :
  assert property (@(posedge clk) !rst_n |=> !fl_test)
  else $error("flash collar: fl_test high after a reset edge");

endmodule

module cmb_flash_bist_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       ctrl_start,
    input logic       ctrl_abort,
    input logic       ctrl_busy,
    input logic       ctrl_done,
    input logic       series,
    input logic [1:0] bank_enable,
    input logic [1:0] timeout_event,
    input logic [1:0] engine_running,
    input logic [1:0] bank_test
);

  // Nothing is checked before the first reset, as in the engine checker
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Bank 1 of a series run
  logic stopped;
  logic stopped_early;
  logic handed_over;
  logic bank0_last;
  logic bank1_last;

  wire series_run = ctrl_busy && series && (&bank_enable);
  wire stop_now = ctrl_abort || timeout_event[0];
  wire bank0_fall = bank0_last && !bank_test[0];
  wire bank1_rise = bank_test[1] && !bank1_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped       <= 1'b0;
      stopped_early <= 1'b0;
      handed_over   <= 1'b0;
      bank0_last    <= 1'b0;
      bank1_last    <= 1'b0;
    end else begin
      bank0_last <= bank_test[0];
      bank1_last <= bank_test[1];
      if (ctrl_start) begin
        stopped       <= 1'b0;
        stopped_early <= 1'b0;
        handed_over   <= 1'b0;
      end else if (series_run) begin
        if (stop_now) stopped <= 1'b1;
        if (stop_now && !handed_over) stopped_early <= 1'b1;
        if (bank0_fall) handed_over <= 1'b1;
      end
    end
  end

  // bank_test leads fl_test by a cycle, so a rise in the abort cycle itself
  // would still start bank 1 at the port after the abort
  a_series_bank1_stays_off :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      series_run && (stopped || stop_now) |-> !bank1_rise)
  else $error("flash controller: bank 1 of a series run starts after an abort or a timeout");

  // Bank 1 starts at the port in the cycle after bank_test[0] falls. A stop
  // before that must leave its engine idle, also when the bank is held from
  // an earlier timeout and so shows no rise.
  a_series_bank1_left_alone :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      series_run && stopped_early |-> !engine_running[1])
  else $error("flash controller: bank 1 of a series run runs after a stop before its start");

  // Done comes from the port release, two cycles behind the engines
  a_done_with_engines_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ctrl_done |-> engine_running == 2'b00)
  else $error("flash controller: done while a bank engine still runs");

endmodule

bind cmb_flash_bist cmb_flash_bist_checker u_cmb_flash_bist_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_start    (ctrl_start),
    .ctrl_abort    (ctrl_abort),
    .ctrl_busy     (ctrl_busy),
    .ctrl_done     (ctrl_done),
    .series        (series),
    .bank_enable   (bank_enable),
    .timeout_event (timeout_event),
    .engine_running(engine_running),
    .bank_test     (bank_test)
);

bind cmb_flash_engine cmb_flash_engine_checker u_cmb_flash_engine_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .abort_request(abort_request),
    .prog_pulse   (prog_pulse),
    .erase_pulse  (erase_pulse),
    .test_reg     (test_reg),
    .cmd_valid_reg(cmd_valid_reg),
    .cmd_reg      (cmd_reg),
    .pulse_reg    (pulse_reg),
    .bank_busy    (bank_busy),
    .fail_valid   (fail_valid),
    .fail_kind    (fail_kind)
);

bind cmb_flash_collar cmb_flash_collar_checker u_cmb_flash_collar_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flf_cmd_valid(flf_cmd_valid),
    .flf_cmd      (flf_cmd),
    .flf_addr     (flf_addr),
    .flf_wdata    (flf_wdata),
    .flf_pulse    (flf_pulse),
    .fl_cmd_valid (fl_cmd_valid),
    .fl_cmd       (fl_cmd),
    .fl_addr      (fl_addr),
    .fl_wdata     (fl_wdata),
    .fl_pulse     (fl_pulse),
    .fl_test      (fl_test)
);
