// Bound checker for cmb_reg_arbiter
module cmb_reg_arbiter_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       s_tap_valid,
    input logic       s_tap_done,
    input logic       s_apb_valid,
    input logic       s_apb_done,
    input logic [6:0] m_blk_valid,
    input logic [6:0] s_blk_done,
    input logic       state_reg,
    input logic [6:0] window_reg,
    input logic [6:0] watchdog_reg,
    input logic       grant_tap,
    input logic       grant_apb
);

  // Flops start random. The retimed warm reset that we take reaches us one
  // edge after the synchronizer clears, so the checks wait for the second
  // clock edge.
  logic [1:0] clk_edges = 2'b00;
  wire clk_armed = clk_edges[1];

  always_ff @(posedge clk) begin
    clk_edges <= {clk_edges[0], 1'b1};
  end

  localparam logic ST_IDLE = 1'b0;
  localparam logic ST_WAIT = 1'b1;

  // Block side
  block_valid_one_hot :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) $onehot0(m_blk_valid));

  block_valid_pulse :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) m_blk_valid != 0 |=> m_blk_valid == 0);

  one_access_outstanding :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) m_blk_valid != 0 |-> $past(
      state_reg == ST_IDLE
  ));

  block_done_expected :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   s_blk_done != 0 |->
                   state_reg == ST_WAIT && (s_blk_done & ~window_reg) == 0 && m_blk_valid == 0);

  watchdog_bound :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) state_reg == ST_WAIT |-> watchdog_reg <= 64);

  // Master side
  done_pulses :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   (s_tap_done |=> !s_tap_done) and (s_apb_done |=> !s_apb_done));

  dones_exclusive :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) !(s_tap_done && s_apb_done));

  done_answers_valid :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   (s_tap_done |-> s_tap_valid) and (s_apb_done |-> s_apb_valid));

  // A TAP access in flight is answered in the first cycle of rst_n, and the
  // APB slave answers its own master
  reset_answers_tap :
  assert property (@(posedge clk) disable iff (!clk_armed)
                   !rst_n && s_tap_valid && !s_tap_done |=> s_tap_done);

  reset_leaves_apb :
  assert property (@(posedge clk) disable iff (!clk_armed) !rst_n |=> !s_apb_done);

  // Arbitration
  tap_wins_tie :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) state_reg == ST_IDLE && $rose(
      s_tap_valid
  ) && $rose(
      s_apb_valid
  ) |-> grant_tap);

  apb_after_tap :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) s_tap_done && s_apb_valid |-> grant_apb);

  tap_after_apb :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) s_apb_done && s_tap_valid |-> grant_tap);

endmodule

bind cmb_reg_arbiter cmb_reg_arbiter_checker u_cmb_reg_arbiter_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_tap_valid(s_tap_valid),
    .s_tap_done(s_tap_done),
    .s_apb_valid(s_apb_valid),
    .s_apb_done(s_apb_done),
    .m_blk_valid(m_blk_valid),
    .s_blk_done(s_blk_done),
    .state_reg(state_reg),
    .window_reg(window_reg),
    .watchdog_reg(watchdog_reg),
    .grant_tap(grant_tap),
    .grant_apb(grant_apb)
);
