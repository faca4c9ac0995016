// REG_ACCESS data register and the TCK side of the crossing to clk. An
// Update-DR leaves the command pending, and it is committed to the crossing
// only in Run-Test/Idle, Capture-DR or Capture-IR, so a scan cut short by a
// TAP reset issues nothing. A four-phase request carries the command across,
// and a second one keeps the STATUS snapshot fresh. After a TCK-side reset or
// Test-Logic-Reset we run a resync handshake before the next request, because
// the clk side may still be finishing the access that was abandoned.
module cmb_tap_regif (
    input tck,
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

  // Link states
  localparam [1:0] LINK_RESYNC = 2'd0;
  localparam [1:0] LINK_DRAIN = 2'd1;
  localparam [1:0] LINK_READY = 2'd2;
  localparam [1:0] LINK_REQUEST = 2'd3;

  wire access_ack_sync;
  wire flush_ack_sync;
  wire status_ack_sync;
  wire clk_ready_sync;
  wire access_ack;
  wire flush_ack;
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
  reg [1:0] link_reg;
  reg [1:0] link_next;
  reg access_req_reg;
  reg access_req_next;
  reg resync_req_reg;
  reg fault_reg;
  reg fault_next;
  reg done_reg;
  reg done_next;
  reg error_reg;
  reg error_next;
  reg [DATA_WIDTH-1:0] rdata_reg;
  reg [DATA_WIDTH-1:0] rdata_next;
  reg status_req_reg;
  reg status_req_next;
  reg [DATA_WIDTH-1:0] snapshot_reg;
  reg [DATA_WIDTH-1:0] snapshot_next;

  // Command registers are data only and carry no reset. The crossing copy
  // changes only when a request is raised, never while the clk side may
  // sample it.
  reg pending_write_reg;
  reg [ADDR_WIDTH-1:0] pending_addr_reg;
  reg [DATA_WIDTH-1:0] pending_wdata_reg;
  reg command_write_reg;
  reg [ADDR_WIDTH-1:0] command_addr_reg;
  reg [DATA_WIDTH-1:0] command_wdata_reg;

  // Synchronizers from clk
  cmb_sync_2ff #(
      .WIDTH(4),
      .RESET_VALUE(4'b0000)
  ) u_sync_from_clk (
      .clk(tck),
      .rst_n(tck_rst_n),
      .d({rst_n, access_ack, flush_ack, status_ack}),
      .q({clk_ready_sync, access_ack_sync, flush_ack_sync, status_ack_sync})
  );

  wire busy = pending_reg || issue_reg || link_reg == LINK_REQUEST;
  wire capture_access = reg_access_select && tap_capture_dr;
  wire shift_access = reg_access_select && tap_shift_dr;
  wire update_access = reg_access_select && tap_update_dr && !capture_busy_reg;
  wire commit = pending_reg && (tap_idle || tap_capture_dr || tap_capture_ir);
  wire raise = issue_reg && clk_ready_sync && link_reg == LINK_READY && !access_ack_sync;
  wire complete = link_reg == LINK_REQUEST && access_ack_sync;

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

  // Access control
  always @* begin
    pending_next = pending_reg;
    issue_next = issue_reg;
    link_next = link_reg;
    access_req_next = access_req_reg;
    fault_next = fault_reg;
    done_next = done_reg;
    error_next = error_reg;
    rdata_next = rdata_reg;

    // Pending, then committed
    if (update_access) begin
      pending_next = 1'b1;
    end else if (commit) begin
      pending_next = 1'b0;
      if (clk_ready_sync) begin
        issue_next = 1'b1;
      end else begin
        done_next  = 1'b1;
        error_next = 1'b1;
        rdata_next = {DATA_WIDTH{1'b0}};
      end
    end

    // Committed, then raised
    if (issue_reg && !clk_ready_sync) begin
      issue_next = 1'b0;
      done_next  = 1'b1;
      error_next = 1'b1;
      rdata_next = {DATA_WIDTH{1'b0}};
    end else if (raise) begin
      issue_next = 1'b0;
      access_req_next = 1'b1;
      fault_next = 1'b0;
      link_next = LINK_REQUEST;
    end

    case (link_reg)
      LINK_RESYNC: begin
        if (flush_ack_sync) begin
          link_next = LINK_DRAIN;
        end
      end
      LINK_DRAIN: begin
        if (!flush_ack_sync) begin
          link_next = LINK_READY;
        end
      end
      LINK_REQUEST: begin
        // A clk reset seen while the request is out makes the access fail,
        // whatever the answer says.
        if (!clk_ready_sync) begin
          fault_next = 1'b1;
        end
        if (complete) begin
          access_req_next = 1'b0;
          link_next = LINK_READY;
          done_next = 1'b1;
          error_next = result_error || fault_reg || !clk_ready_sync;
          rdata_next = error_next ? {DATA_WIDTH{1'b0}} : result_rdata;
        end
      end
      default: ;
    endcase
  end

  // Status snapshot channel
  always @* begin
    status_req_next = status_req_reg;
    snapshot_next   = snapshot_reg;
    if (status_req_reg && status_ack_sync) begin
      status_req_next = 1'b0;
      snapshot_next   = status_hold;
    end else if (!status_req_reg && !status_ack_sync && clk_ready_sync) begin
      status_req_next = 1'b1;
    end
  end

  // Test-Logic-Reset drops the request and discards the pending and
  // outstanding access, the same as trst_n.
  always @(posedge tck) begin
    if (!tck_rst_n || tap_reset) begin
      capture_busy_reg <= 1'b0;
      pending_reg <= 1'b0;
      issue_reg <= 1'b0;
      link_reg <= LINK_RESYNC;
      access_req_reg <= 1'b0;
      resync_req_reg <= 1'b1;
      fault_reg <= 1'b0;
      done_reg <= 1'b0;
      error_reg <= 1'b0;
      rdata_reg <= {DATA_WIDTH{1'b0}};
    end else begin
      capture_busy_reg <= capture_busy_next;
      pending_reg <= pending_next;
      issue_reg <= issue_next;
      link_reg <= link_next;
      access_req_reg <= access_req_next;
      resync_req_reg <= link_next == LINK_RESYNC;
      fault_reg <= fault_next;
      done_reg <= done_next;
      error_reg <= error_next;
      rdata_reg <= rdata_next;
    end
  end

  always @(posedge tck) begin
    if (!tck_rst_n) begin
      shift_reg <= {ACCESS_WIDTH{1'b0}};
      status_req_reg <= 1'b0;
      snapshot_reg <= {DATA_WIDTH{1'b0}};
    end else begin
      shift_reg <= shift_next;
      status_req_reg <= status_req_next;
      snapshot_reg <= snapshot_next;
    end
  end

  always @(posedge tck) begin
    if (update_access) begin
      pending_write_reg <= shift_reg[0];
      pending_addr_reg  <= shift_reg[ADDR_LSB+:ADDR_WIDTH];
      pending_wdata_reg <= shift_reg[WDATA_LSB+:DATA_WIDTH];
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
      .rst_n(rst_n),
      .tck_rst_n(tck_rst_n),
      .access_req(access_req_reg),
      .resync_req(resync_req_reg),
      .status_req(status_req_reg),
      .command_write(command_write_reg),
      .command_addr(command_addr_reg),
      .command_wdata(command_wdata_reg),
      .access_ack(access_ack),
      .flush_ack(flush_ack),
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
