// Bound checker for cmb_tap_regif and its clk side
module cmb_tap_regif_checker (
    input logic        tck,
    input logic        tck_por_rst_n,
    input logic        tap_clear,
    input logic        access_req,
    input logic        access_ack_sync,
    input logic        wanted,
    input logic        pending,
    input logic        issue,
    input logic        answered,
    input logic        done,
    input logic [48:0] command,
    input logic        status_req,
    input logic        status_ack_sync,
    input logic [31:0] snapshot,

    input logic        clk,
    input logic        por_rst_n,
    input logic        rst_n,
    input logic        armed,
    input logic        access_req_sync,
    input logic        access_ack,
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

  // Flops start random. The retimed warm reset that we take reaches us one
  // edge after the synchronizer clears, so the checks wait for the second
  // clock edge.
  logic [1:0] clk_edges = 2'b00;
  wire clk_armed = clk_edges[1];

  always_ff @(posedge clk) begin
    clk_edges <= {clk_edges[0], 1'b1};
  end

  // TCK side handshake
  // No TAP reset may end a handshake, so these are disabled by power-on only.
  // A TAP reset clears issue and never blocks a raise by itself, so a raise
  // in the cycle of the reset goes out unwanted.
  request_raised_when_idle :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_por_rst_n) $rose(
      access_req
  ) |-> $past(
      issue && !access_ack_sync
  ));

  request_dropped_on_ack_only :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_por_rst_n) $fell(
      access_req
  ) |-> $past(
      access_ack_sync
  ));

  command_stable_under_request :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_por_rst_n) access_req && $past(
      access_req
  ) |-> $stable(
      command
  ));

  pending_only_when_idle :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_por_rst_n)
                   pending |-> !issue && !access_req);

  unwanted_after_tap_reset :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_por_rst_n) tap_clear |=> !wanted);

  answer_only_when_wanted :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_por_rst_n) $rose(
      answered
  ) |-> $past(
      access_req && access_ack_sync && wanted && !tap_clear
  ));

  result_shown_when_idle :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_por_rst_n) $rose(
      done
  ) |-> $past(
      answered && !access_ack_sync && !tap_clear
  ));

  status_request_on_low_ack :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_por_rst_n) $rose(
      status_req
  ) |-> $past(
      !status_ack_sync
  ));

  snapshot_changes_on_ack :
  assert property (@(posedge tck) disable iff (!tck_armed || !tck_por_rst_n) $changed(
      snapshot
  ) |-> $past(
      status_req && status_ack_sync
  ));

  // clk side handshake
  // rst_n may not touch the handshake either, so only por_rst_n disables.
  access_only_when_armed :
  assert property (@(posedge clk) disable iff (!clk_armed || !por_rst_n) $rose(
      m_reg_valid
  ) |-> $past(
      armed && rst_n && access_req_sync && !access_ack
  ));

  never_armed_with_ack :
  assert property (@(posedge clk) disable iff (!clk_armed || !por_rst_n) !(armed && access_ack));

  reset_disarms :
  assert property (@(posedge clk) disable iff (!clk_armed || !por_rst_n) !rst_n |=> !armed);

  ack_after_access_or_refusal :
  assert property (@(posedge clk) disable iff (!clk_armed || !por_rst_n) $rose(
      access_ack
  ) |-> $past(
      m_reg_valid && m_reg_done || !m_reg_valid && access_req_sync && !(armed && rst_n)
  ));

  ack_held_until_low_request :
  assert property (@(posedge clk) disable iff (!clk_armed || !por_rst_n) $fell(
      access_ack
  ) |-> $past(
      !access_req_sync
  ));

  result_stable_under_ack :
  assert property (@(posedge clk) disable iff (!clk_armed || !por_rst_n) access_ack && $past(
      access_ack
  ) |-> $stable(
      {result_error, result_rdata}
  ));

  result_data_from_completion_only :
  assert property (@(posedge clk) disable iff (!clk_armed || !por_rst_n) $changed(
      result_rdata
  ) |-> $past(
      m_reg_valid && m_reg_done
  ));

  status_stable_under_ack :
  assert property (@(posedge clk) disable iff (!clk_armed || !por_rst_n) status_ack && $past(
      status_ack
  ) |-> $stable(
      status_hold
  ));

  // Register bus master
  // The arbiter answers an access in flight in the first cycle of rst_n
  reset_answered_next_cycle :
  assert property (@(posedge clk) disable iff (!clk_armed || !por_rst_n)
                   m_reg_valid && !m_reg_done && !rst_n |=> m_reg_valid && m_reg_done);

  valid_held_until_done :
  assert property (@(posedge clk) disable iff (!clk_armed || !por_rst_n)
                   m_reg_valid && !m_reg_done |=>
                   m_reg_valid && $stable(
      {m_reg_write, m_reg_addr, m_reg_wdata}
  ));

  valid_dropped_after_done :
  assert property (@(posedge clk) disable iff (!clk_armed || !por_rst_n) m_reg_valid && m_reg_done |=> !m_reg_valid);

endmodule

bind cmb_tap_regif cmb_tap_regif_checker u_cmb_tap_regif_checker (
    .tck(tck),
    .tck_por_rst_n(tck_por_rst_n),
    .tap_clear(tap_clear),
    .access_req(access_req_reg),
    .access_ack_sync(access_ack_sync),
    .wanted(wanted_reg),
    .pending(pending_reg),
    .issue(issue_reg),
    .answered(answered_reg),
    .done(done_reg),
    .command({command_wdata_reg, command_addr_reg, command_write_reg}),
    .status_req(status_req_reg),
    .status_ack_sync(status_ack_sync),
    .snapshot(snapshot_reg),
    .clk(clk),
    .por_rst_n(por_rst_n),
    .rst_n(rst_n),
    .armed(u_clk_side.armed_reg),
    .access_req_sync(u_clk_side.access_req_sync),
    .access_ack(u_clk_side.access_ack_reg),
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
