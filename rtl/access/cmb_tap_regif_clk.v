// clk side of the TAP register-access crossing. We perform an access only when
// armed, and we arm only after seeing the request low outside rst_n, so a
// request that is high while we are unarmed is answered with the error bit and
// never performed. rst_n clears armed, but the handshake itself resets on por_n
// only, so a warm reset can neither repeat an acknowledge nor replay a request.
// An access in flight waits through rst_n for the arbiter, which answers it in
// the first reset cycle.
module cmb_tap_regif_clk (
    input clk,
    input por_rst_n,
    input rst_n,

    input access_req,
    input status_req,
    input command_write,
    input [15:0] command_addr,
    input [31:0] command_wdata,
    output access_ack,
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

  wire sync_settled;
  wire access_req_sync;
  wire status_req_sync;

  reg armed_reg;
  reg armed_next;
  reg access_ack_reg;
  reg access_ack_next;
  reg valid_reg;
  reg valid_next;
  reg status_ack_reg;
  reg status_ack_next;

  // Data only. The command is taken when the access starts, and the result
  // and status registers carry no reset, so no reset can change them while
  // the TCK side may be copying them.
  reg write_reg;
  reg [ADDR_WIDTH-1:0] addr_reg;
  reg [DATA_WIDTH-1:0] wdata_reg;
  reg result_error_reg;
  reg [DATA_WIDTH-1:0] result_rdata_reg;
  reg [DATA_WIDTH-1:0] status_hold_reg;

  // Synchronizers from TCK
  // The constant bit rises when the other bits first show sampled levels.
  // Arming waits for it, because the reset value of the request would
  // otherwise read as a low level and arm us under a request left high.
  cmb_sync_2ff #(
      .WIDTH(3),
      .RESET_VALUE(3'b000)
  ) u_sync_from_tck (
      .clk(clk),
      .rst_n(por_rst_n),
      .d({1'b1, access_req, status_req}),
      .q({sync_settled, access_req_sync, status_req_sync})
  );

  wire request_open = !valid_reg && access_req_sync && !access_ack_reg;
  wire start = request_open && armed_reg && rst_n;
  wire complete = valid_reg && m_reg_done;
  wire refuse = request_open && !(armed_reg && rst_n);
  wire sample_status = status_req_sync && !status_ack_reg;

  // Access handshake
  always @* begin
    armed_next = armed_reg;
    access_ack_next = access_ack_reg;
    valid_next = valid_reg;
    if (valid_reg) begin
      if (complete) begin
        valid_next = 1'b0;
        access_ack_next = 1'b1;
      end
    end else if (access_req_sync) begin
      if (!access_ack_reg) begin
        armed_next = 1'b0;
        valid_next = start;
        access_ack_next = refuse;
      end
    end else begin
      access_ack_next = 1'b0;
      armed_next = sync_settled;
    end
    if (!rst_n) begin
      armed_next = 1'b0;
    end
  end

  // Status handshake
  always @* begin
    status_ack_next = status_ack_reg;
    if (sample_status) begin
      status_ack_next = 1'b1;
    end else if (!status_req_sync) begin
      status_ack_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!por_rst_n) begin
      armed_reg <= 1'b0;
      access_ack_reg <= 1'b0;
      valid_reg <= 1'b0;
      status_ack_reg <= 1'b0;
    end else begin
      armed_reg <= armed_next;
      access_ack_reg <= access_ack_next;
      valid_reg <= valid_next;
      status_ack_reg <= status_ack_next;
    end
  end

  // Command and results
  // A refused access sets only the error bit. The TCK side may be
  // sampling the data while an unarmed answer is made, and a single bit is
  // safe to sample. The data can then be still unwritten after por_n, which
  // is harmless because the TCK side shows zero data with an error.
  always @(posedge clk) begin
    if (start) begin
      write_reg <= command_write;
      addr_reg  <= command_addr;
      wdata_reg <= command_wdata;
    end
    if (complete) begin
      result_error_reg <= m_reg_error;
      result_rdata_reg <= (m_reg_error || write_reg) ? {DATA_WIDTH{1'b0}} : m_reg_rdata;
    end else if (refuse) begin
      result_error_reg <= 1'b1;
    end
    if (sample_status) begin
      status_hold_reg <= summary_status;
    end
  end

  assign access_ack   = access_ack_reg;
  assign result_error = result_error_reg;
  assign result_rdata = result_rdata_reg;
  assign status_ack   = status_ack_reg;
  assign status_hold  = status_hold_reg;
  assign m_reg_valid  = valid_reg;
  assign m_reg_write  = write_reg;
  assign m_reg_addr   = addr_reg;
  assign m_reg_wdata  = wdata_reg;

endmodule
