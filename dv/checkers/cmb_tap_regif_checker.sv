// Bound checker for cmb_tap_regif and its clk side
module cmb_tap_regif_checker (
    input logic        tck,
    input logic        tck_rst_n,
    input logic        tap_reset,
    input logic        access_req,
    input logic        access_ack_sync,
    input logic [ 1:0] link,
    input logic        pending,
    input logic        issue,
    input logic [48:0] command,
    input logic        status_req,
    input logic        status_ack_sync,
    input logic [31:0] snapshot,

    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] clk_state,
    input logic        armed,
    input logic        access_req_sync,
    input logic        access_ack,
    input logic        flush_ack,
    input logic        result_error,
    input logic [31:0] result_rdata,
    input logic        status_ack,
    input logic [31:0] status_hold,
    input logic        m_reg_valid,
    input logic        m_reg_write,
    input logic [15:0] m_reg_addr,
    input logic [31:0] m_reg_wdata,
    input logic        m_reg_done
);

  // Flops start random, so the checks wait for the first clock edge, which
  // has applied the reset.
  logic tck_armed = 1'b0;

  always_ff @(posedge tck) begin
    tck_armed <= 1'b1;
  end

  logic clk_armed = 1'b0;

  always_ff @(posedge clk) begin
    clk_armed <= 1'b1;
  end

  localparam logic [1:0] LINK_READY = 2'd2;
  localparam logic [1:0] LINK_REQUEST = 2'd3;
  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_ACCESS = 2'd1;

  // TCK side handshake
  request_raised_on_idle_link :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_rst_n) $rose(
      access_req
  ) |-> $past(
      !access_ack_sync && link == LINK_READY
  ));

  request_dropped_on_ack_or_reset :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_rst_n) $fell(
      access_req
  ) |-> $past(
      access_ack_sync || tap_reset
  ));

  command_stable_under_request :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_rst_n) access_req && $past(
      access_req
  ) |-> $stable(
      command
  ));

  pending_only_when_idle :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_rst_n)
                   pending |-> !issue && link != LINK_REQUEST);

  status_request_on_low_ack :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_rst_n) $rose(
      status_req
  ) |-> $past(
      !status_ack_sync
  ));

  snapshot_changes_on_ack :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_rst_n) $changed(
      snapshot
  ) |-> $past(
      status_req && status_ack_sync
  ));

  // clk side handshake
  access_only_when_armed :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) $rose(
      m_reg_valid
  ) |-> $past(
      armed && clk_state == ST_IDLE
  ));

  ack_after_access_or_unarmed :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) $rose(
      access_ack
  ) |-> $past(
      clk_state == ST_ACCESS && m_reg_done || clk_state == ST_IDLE && access_req_sync && !armed
  ));

  ack_dropped_on_low_request :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) $fell(
      access_ack
  ) |-> $past(
      !access_req_sync
  ));

  acks_exclusive :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) !(access_ack && flush_ack));

  result_stable_under_ack :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) access_ack && $past(
      access_ack
  ) |-> $stable(
      {result_error, result_rdata}
  ));

  status_stable_under_ack :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) status_ack && $past(
      status_ack
  ) |-> $stable(
      status_hold
  ));

  // Register bus master
  valid_held_until_done :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   m_reg_valid && !m_reg_done |=>
                   m_reg_valid && $stable(
      {m_reg_write, m_reg_addr, m_reg_wdata}
  ));

  valid_dropped_after_done :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) m_reg_valid && m_reg_done |=> !m_reg_valid);

endmodule

bind cmb_tap_regif cmb_tap_regif_checker u_cmb_tap_regif_checker (
    .tck(tck),
    .tck_rst_n(tck_rst_n),
    .tap_reset(tap_reset),
    .access_req(access_req_reg),
    .access_ack_sync(access_ack_sync),
    .link(link_reg),
    .pending(pending_reg),
    .issue(issue_reg),
    .command({command_wdata_reg, command_addr_reg, command_write_reg}),
    .status_req(status_req_reg),
    .status_ack_sync(status_ack_sync),
    .snapshot(snapshot_reg),
    .clk(clk),
    .rst_n(rst_n),
    .clk_state(u_clk_side.state_reg),
    .armed(u_clk_side.armed_reg),
    .access_req_sync(u_clk_side.access_req_sync),
    .access_ack(u_clk_side.access_ack_reg),
    .flush_ack(u_clk_side.flush_ack_reg),
    .result_error(u_clk_side.result_error_reg),
    .result_rdata(u_clk_side.result_rdata_reg),
    .status_ack(u_clk_side.status_ack_reg),
    .status_hold(u_clk_side.status_hold_reg),
    .m_reg_valid(m_reg_valid),
    .m_reg_write(m_reg_write),
    .m_reg_addr(m_reg_addr),
    .m_reg_wdata(m_reg_wdata),
    .m_reg_done(m_reg_done)
);
