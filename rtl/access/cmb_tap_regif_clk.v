// clk side of the TAP register-access crossing. A request is taken only
// when the side is armed, which needs the synchronized request seen low after
// reset and after every answer, so a request left high across a reset on
// either side is answered with an error and never performed. A resync from
// the TCK side is answered only once no access is in flight.
module cmb_tap_regif_clk (
    input clk,
    input rst_n,

    input tck_rst_n,
    input access_req,
    input resync_req,
    input status_req,
    input command_write,
    input [15:0] command_addr,
    input [31:0] command_wdata,
    output access_ack,
    output flush_ack,
    output result_error,
    output [31:0] result_rdata,
    output status_ack,
    output [31:0] status_hold,

    input [31:0] summary_status,

    output m_reg_valid,
    output m_reg_write,
    output [15:0] m_reg_addr,
    output [31:0] m_reg_wdata,
    input m_reg_done,
    input m_reg_error,
    input [31:0] m_reg_rdata
);

  localparam ADDR_WIDTH = 16;
  localparam DATA_WIDTH = 32;

  // Link states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ACCESS = 2'd1;
  localparam [1:0] ST_ACK = 2'd2;
  localparam [1:0] ST_FLUSH = 2'd3;

  wire tck_ready_sync;
  wire access_req_sync;
  wire resync_req_sync;
  wire status_req_sync;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg armed_reg;
  reg armed_next;
  reg access_ack_reg;
  reg access_ack_next;
  reg flush_ack_reg;
  reg flush_ack_next;
  reg valid_reg;
  reg valid_next;
  reg write_reg;
  reg write_next;
  reg [ADDR_WIDTH-1:0] addr_reg;
  reg [ADDR_WIDTH-1:0] addr_next;
  reg [DATA_WIDTH-1:0] wdata_reg;
  reg [DATA_WIDTH-1:0] wdata_next;
  reg status_ack_reg;
  reg status_ack_next;

  // The result and status holding registers have no reset, so a clk reset
  // never changes them while the TCK side may be copying them.
  reg result_error_reg;
  reg [DATA_WIDTH-1:0] result_rdata_reg;
  reg [DATA_WIDTH-1:0] status_hold_reg;

  // Synchronizers from TCK
  cmb_sync_2ff #(
      .WIDTH(4),
      .RESET_VALUE(4'b0000)
  ) u_sync_from_tck (
      .clk(clk),
      .rst_n(rst_n),
      .d({tck_rst_n, access_req, resync_req, status_req}),
      .q({tck_ready_sync, access_req_sync, resync_req_sync, status_req_sync})
  );

  wire accept = state_reg == ST_IDLE && tck_ready_sync && !resync_req_sync && access_req_sync;
  wire answer = state_reg == ST_ACCESS && m_reg_done;

  // Access link
  always @* begin
    state_next = state_reg;
    armed_next = armed_reg;
    access_ack_next = access_ack_reg;
    flush_ack_next = flush_ack_reg;
    valid_next = valid_reg;
    write_next = write_reg;
    addr_next = addr_reg;
    wdata_next = wdata_reg;
    case (state_reg)
      ST_IDLE: begin
        if (!tck_ready_sync) begin
          armed_next = 1'b0;
        end else if (resync_req_sync) begin
          armed_next = 1'b0;
          flush_ack_next = 1'b1;
          state_next = ST_FLUSH;
        end else if (access_req_sync) begin
          armed_next = 1'b0;
          access_ack_next = !armed_reg;
          valid_next = armed_reg;
          write_next = command_write;
          addr_next = command_addr;
          wdata_next = command_wdata;
          state_next = armed_reg ? ST_ACCESS : ST_ACK;
        end else begin
          armed_next = 1'b1;
        end
      end
      ST_ACCESS: begin
        if (m_reg_done) begin
          valid_next = 1'b0;
          access_ack_next = 1'b1;
          state_next = ST_ACK;
        end
      end
      ST_ACK: begin
        if (!access_req_sync) begin
          access_ack_next = 1'b0;
          armed_next = 1'b1;
          state_next = ST_IDLE;
        end
      end
      default: begin
        if (!resync_req_sync) begin
          flush_ack_next = 1'b0;
          state_next = ST_IDLE;
        end
      end
    endcase
  end

  // Status channel
  always @* begin
    status_ack_next = status_ack_reg;
    if (status_req_sync && !status_ack_reg && tck_ready_sync) begin
      status_ack_next = 1'b1;
    end else if (!status_req_sync) begin
      status_ack_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      armed_reg <= 1'b0;
      access_ack_reg <= 1'b0;
      flush_ack_reg <= 1'b0;
      valid_reg <= 1'b0;
      write_reg <= 1'b0;
      addr_reg <= {ADDR_WIDTH{1'b0}};
      wdata_reg <= {DATA_WIDTH{1'b0}};
      status_ack_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      armed_reg <= armed_next;
      access_ack_reg <= access_ack_next;
      flush_ack_reg <= flush_ack_next;
      valid_reg <= valid_next;
      write_reg <= write_next;
      addr_reg <= addr_next;
      wdata_reg <= wdata_next;
      status_ack_reg <= status_ack_next;
    end
  end

  // Results
  always @(posedge clk) begin
    if (accept && !armed_reg) begin
      result_error_reg <= 1'b1;
      result_rdata_reg <= {DATA_WIDTH{1'b0}};
    end else if (answer) begin
      result_error_reg <= m_reg_error;
      result_rdata_reg <= (m_reg_error || write_reg) ? {DATA_WIDTH{1'b0}} : m_reg_rdata;
    end
    if (status_req_sync && !status_ack_reg && tck_ready_sync) begin
      status_hold_reg <= summary_status;
    end
  end

  assign access_ack = access_ack_reg;
  assign flush_ack = flush_ack_reg;
  assign result_error = result_error_reg;
  assign result_rdata = result_rdata_reg;
  assign status_ack = status_ack_reg;
  assign status_hold = status_hold_reg;
  assign m_reg_valid = valid_reg;
  assign m_reg_write = write_reg;
  assign m_reg_addr = addr_reg;
  assign m_reg_wdata = wdata_reg;

endmodule
