// Bound checker for cmb_ring_master
module cmb_ring_master_checker #(
    parameter int COLLARS = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic               busy,
    input logic               done,
    input logic               write_dropped,
    input logic [COLLARS-1:0] collar_test,
    input logic [        4:0] collar_reg,
    input logic               repair_busy,
    input logic               resource_update,
    input logic [        1:0] ring_cmd,
    input logic [        2:0] ring_reg
);

  localparam logic [1:0] CMD_IDLE = 2'd0;
  localparam logic [1:0] CMD_CAPTURE = 2'd1;
  localparam logic [1:0] CMD_SHIFT = 2'd2;
  localparam logic [1:0] CMD_UPDATE = 2'd3;
  localparam logic [2:0] REG_RESOURCE = 3'd5;

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    armed <= 1'b1;
  end

  start_when_idle :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) start |-> !busy);

  // The two sequences over two cycles take their first cycle from a
  // register, because each sequence became a state machine that calls into
  // the runtime at every edge. The registers take the sampled values, and
  // each property fails in the same cycles as its sequence.
  logic done_last = 1'b0;
  logic capture_last = 1'b0;

  always_ff @(posedge clk) begin
    if (!armed || !rst_n) begin
      done_last    <= 1'b0;
      capture_last <= 1'b0;
    end else begin
      done_last    <= $sampled(done && !busy);
      capture_last <= $sampled(ring_cmd == CMD_CAPTURE && ring_reg != 3'd0);
    end
  end

  // done |-> !busy ##1 !done
  done_pulse :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) done |-> !busy && !done_last);

  // Commands: a capture names a register, an update ends a shift, and
  // nothing moves while the master is idle
  // (ring_cmd == CMD_CAPTURE |-> ring_reg != 3'd0 ##1 ring_cmd == CMD_SHIFT)
  capture_names_register :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !(ring_cmd == CMD_CAPTURE && ring_reg == 3'd0) && !(capture_last && ring_cmd != CMD_SHIFT));

  update_after_shift :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) ring_cmd == CMD_UPDATE |-> $past(
      ring_cmd
  ) == CMD_SHIFT);

  idle_when_not_busy :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) !busy && !$past(
      busy
  ) |-> ring_cmd == CMD_IDLE);

  // The master reports a drop exactly when the collar refuses its update
  logic [31:0] test_wide;
  logic addressed_in_test;
  assign test_wide = 32'(collar_test);
  assign addressed_in_test = test_wide[collar_reg];

  dropped_with_done :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) write_dropped |-> done);

  dropped_when_refused :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      ring_cmd == CMD_UPDATE && ring_reg != 3'd0 |=> done && write_dropped == $past(
      addressed_in_test
  ));

  // A RESOURCE update follows an idle repair controller, inside the window
  // that holds off LOAD and STORE
  resource_update_after_idle_repair :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      ring_cmd == CMD_UPDATE && ring_reg == REG_RESOURCE |-> !$past(
      repair_busy
  ));

  resource_update_held :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      ring_cmd == CMD_UPDATE && ring_reg == REG_RESOURCE |-> resource_update && $past(
      resource_update
  ));

  // Scan lengths: two stages a collar while selecting, then every other
  // collar's select and bypass stage around the addressed register
  int shifts = 0;
  logic [2:0] scan_reg = 3'd0;

  always_ff @(posedge clk) begin
    if (!rst_n || ring_cmd != CMD_SHIFT) shifts <= 0;
    else shifts <= shifts + 1;
    if (ring_cmd == CMD_SHIFT) scan_reg <= ring_reg;
  end

  function automatic int scan_length(logic [2:0] register);
    case (register)
      3'd0: return 2 * COLLARS;
      3'd1: return 2 * COLLARS - 1 + 16;
      3'd4, 3'd6: return 2 * COLLARS - 1 + 32;
      default: return 2 * COLLARS - 1 + 64;
    endcase
  endfunction

  scan_length_of_group :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      ring_cmd != CMD_SHIFT && shifts != 0 |-> shifts == scan_length(scan_reg));

  register_stable_in_scan :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) ring_cmd == CMD_SHIFT && $past(
      ring_cmd
  ) == CMD_SHIFT |-> ring_reg == $past(
      ring_reg
  ));

endmodule

bind cmb_ring_master cmb_ring_master_checker #(
    .COLLARS(COLLARS)
) u_cmb_ring_master_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .busy           (busy),
    .done           (done),
    .write_dropped  (write_dropped),
    .collar_test    (collar_test),
    .collar_reg     (collar_reg),
    .repair_busy    (repair_busy),
    .resource_update(resource_update),
    .ring_cmd       (ring_cmd),
    .ring_reg       (ring_reg)
);
