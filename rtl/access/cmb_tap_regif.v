// REG_ACCESS data register and the TCK side of the crossing to clk. An
// Update-DR leaves the command pending, and it is committed to the crossing
// only in Run-Test/Idle, Capture-DR or Capture-IR, so a scan cut short by a
// TAP reset issues nothing. A four-phase request carries the command across,
// and a second one keeps the STATUS snapshot fresh. A TAP reset never ends a
// handshake. It marks the outstanding access unwanted, and we drop its result
// when the acknowledge arrives.
module cmb_tap_regif (
    input tck,
    input tck_por_rst_n,
    input tck_rst_n,
    input tdi,

    input tap_reset,
    input tap_idle,
    input tap_capture_ir,
    input tap_capture_dr,
    input tap_shift_dr,
    input tap_update_dr,
    input reg_access_select,
    output reg_access_tdo,
    output [31:0] status_snapshot,

    input clk,
    input por_rst_n,
    input rst_n,
    input [31:0] summary_status,

    output m_reg_valid,
    output m_reg_write,
    output [15:0] m_reg_addr,
    output [31:0] m_reg_wdata,
    input m_reg_done,
    input m_reg_error,
    input [31:0] m_reg_rdata
);

  // REG_ACCESS fields
  localparam ACCESS_WIDTH = 49;
  localparam ADDR_WIDTH = 16;
  localparam DATA_WIDTH = 32;
  localparam ADDR_LSB = 1;
  localparam WDATA_LSB = 17;
  localparam CAPTURE_PAD_WIDTH = 14;

  wire sync_settled;
  wire access_ack_sync;
  wire status_ack_sync;
  wire access_ack;
  wire status_ack;
  wire result_error;
  wire [DATA_WIDTH-1:0] result_rdata;
  wire [DATA_WIDTH-1:0] status_hold;

  reg [ACCESS_WIDTH-1:0] shift_reg;
  reg [ACCESS_WIDTH-1:0] shift_next;
  reg capture_busy_reg;
  reg capture_busy_next;
  reg pending_reg;
  reg pending_next;
  reg issue_reg;
  reg issue_next;
  reg answered_reg;
  reg answered_next;
  reg done_reg;
  reg done_next;
  reg error_reg;
  reg error_next;
  reg [DATA_WIDTH-1:0] rdata_reg;
  reg [DATA_WIDTH-1:0] rdata_next;
  reg access_req_reg;
  reg access_req_next;
  reg wanted_reg;
  reg wanted_next;
  reg status_req_reg;
  reg status_req_next;
  reg [DATA_WIDTH-1:0] snapshot_reg;
  reg [DATA_WIDTH-1:0] snapshot_next;

  // Command and answer registers are data only and carry no reset. The
  // crossing copy changes only when a request is raised, never while the clk
  // side may sample it.
  reg answer_error_reg;
  reg [DATA_WIDTH-1:0] answer_rdata_reg;
  reg pending_write_reg;
  reg [ADDR_WIDTH-1:0] pending_addr_reg;
  reg [DATA_WIDTH-1:0] pending_wdata_reg;
  reg command_write_reg;
  reg [ADDR_WIDTH-1:0] command_addr_reg;
  reg [DATA_WIDTH-1:0] command_wdata_reg;

  // Synchronizers from clk
  // The constant bit rises when the other bits first show sampled levels, so
  // a request is never raised on the reset value of an acknowledge.
  cmb_sync_2ff #(
      .WIDTH(3),
      .RESET_VALUE(3'b000)
  ) u_sync_from_clk (
      .clk(tck),
      .rst_n(tck_por_rst_n),
      .d({1'b1, access_ack, status_ack}),
      .q({sync_settled, access_ack_sync, status_ack_sync})
  );

  // trst_n, Test-Logic-Reset and power-on clear the TAP side only. trst_n
  // asserts tap_clear between TCK edges, so it acts only as the reset of the
  // flops below and never reaches the request or the command enable.
  wire tap_clear = !tck_rst_n || !tck_por_rst_n || tap_reset;

  wire busy = pending_reg || issue_reg || access_req_reg || access_ack_sync || answered_reg;
  wire capture_access = reg_access_select && tap_capture_dr;
  wire shift_access = reg_access_select && tap_shift_dr;
  wire update_access = reg_access_select && tap_update_dr && !capture_busy_reg;
  wire commit = pending_reg && (tap_idle || tap_capture_dr || tap_capture_ir);
  wire raise = issue_reg && sync_settled && !access_req_reg && !access_ack_sync;
  wire complete = access_req_reg && access_ack_sync;
  wire finish = answered_reg && !access_ack_sync;

  // Shift register
  always @* begin
    capture_busy_next = capture_busy_reg;
    shift_next = shift_reg;
    if (capture_access) begin
      capture_busy_next = busy;
      shift_next = {rdata_reg, {CAPTURE_PAD_WIDTH{1'b0}}, error_reg, done_reg && !busy, busy};
    end else if (shift_access) begin
      shift_next = {tdi, shift_reg[ACCESS_WIDTH-1:1]};
    end
  end

  // Pending, committed, raised, then answered
  // The answer is copied while the acknowledge is seen high, which is when
  // the clk side holds it still. It is shown only once that view has fallen,
  // because a capture reports busy until then and must show the result of
  // the access before. busy also covers the edge that moves the answer
  // across, so no capture can see the old result with busy clear.
  always @* begin
    pending_next = pending_reg;
    issue_next = issue_reg;
    answered_next = answered_reg;
    done_next = done_reg;
    error_next = error_reg;
    rdata_next = rdata_reg;
    if (update_access) begin
      pending_next = 1'b1;
    end else if (commit) begin
      pending_next = 1'b0;
      issue_next   = 1'b1;
    end
    if (raise) begin
      issue_next = 1'b0;
    end
    if (complete && wanted_reg) begin
      answered_next = 1'b1;
    end else if (finish) begin
      answered_next = 1'b0;
      done_next = 1'b1;
      error_next = answer_error_reg;
      rdata_next = answer_error_reg ? {DATA_WIDTH{1'b0}} : answer_rdata_reg;
    end
  end

  // Access handshake
  always @* begin
    access_req_next = access_req_reg;
    wanted_next = wanted_reg;
    if (raise) begin
      access_req_next = 1'b1;
      wanted_next = 1'b1;
    end else if (complete) begin
      access_req_next = 1'b0;
    end
  end

  // Status snapshot handshake
  always @* begin
    status_req_next = status_req_reg;
    snapshot_next   = snapshot_reg;
    if (status_req_reg && status_ack_sync) begin
      status_req_next = 1'b0;
      snapshot_next   = status_hold;
    end else if (!status_req_reg && !status_ack_sync && sync_settled) begin
      status_req_next = 1'b1;
    end
  end

  always @(posedge tck) begin
    if (tap_clear) begin
      capture_busy_reg <= 1'b0;
      pending_reg <= 1'b0;
      issue_reg <= 1'b0;
      wanted_reg <= 1'b0;
      answered_reg <= 1'b0;
      done_reg <= 1'b0;
      error_reg <= 1'b0;
      rdata_reg <= {DATA_WIDTH{1'b0}};
    end else begin
      capture_busy_reg <= capture_busy_next;
      pending_reg <= pending_next;
      issue_reg <= issue_next;
      wanted_reg <= wanted_next;
      answered_reg <= answered_next;
      done_reg <= done_next;
      error_reg <= error_next;
      rdata_reg <= rdata_next;
    end
  end

  always @(posedge tck) begin
    if (!tck_rst_n || !tck_por_rst_n) begin
      shift_reg <= {ACCESS_WIDTH{1'b0}};
    end else begin
      shift_reg <= shift_next;
    end
  end

  // The handshakes reset on power-on only, because a TAP reset that lowered
  // a request could let the clk side perform it after the TCK side had moved
  // on to the next access.
  always @(posedge tck) begin
    if (!tck_por_rst_n) begin
      access_req_reg <= 1'b0;
      status_req_reg <= 1'b0;
      snapshot_reg   <= {DATA_WIDTH{1'b0}};
    end else begin
      access_req_reg <= access_req_next;
      status_req_reg <= status_req_next;
      snapshot_reg   <= snapshot_next;
    end
  end

  always @(posedge tck) begin
    if (update_access) begin
      pending_write_reg <= shift_reg[0];
      pending_addr_reg  <= shift_reg[ADDR_LSB+:ADDR_WIDTH];
      pending_wdata_reg <= shift_reg[WDATA_LSB+:DATA_WIDTH];
    end
    if (complete) begin
      answer_error_reg <= result_error;
      answer_rdata_reg <= result_rdata;
    end
    if (raise) begin
      command_write_reg <= pending_write_reg;
      command_addr_reg  <= pending_addr_reg;
      command_wdata_reg <= pending_wdata_reg;
    end
  end

  assign reg_access_tdo  = shift_reg[0];
  assign status_snapshot = snapshot_reg;

  // clk side
  cmb_tap_regif_clk u_clk_side (
      .clk(clk),
      .por_rst_n(por_rst_n),
      .rst_n(rst_n),
      .access_req(access_req_reg),
      .status_req(status_req_reg),
      .command_write(command_write_reg),
      .command_addr(command_addr_reg),
      .command_wdata(command_wdata_reg),
      .access_ack(access_ack),
      .result_error(result_error),
      .result_rdata(result_rdata),
      .status_ack(status_ack),
      .status_hold(status_hold),
      .summary_status(summary_status),
      .m_reg_valid(m_reg_valid),
      .m_reg_write(m_reg_write),
      .m_reg_addr(m_reg_addr),
      .m_reg_wdata(m_reg_wdata),
      .m_reg_done(m_reg_done),
      .m_reg_error(m_reg_error),
      .m_reg_rdata(m_reg_rdata)
  );

endmodule
