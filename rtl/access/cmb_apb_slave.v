// APB4 slave onto the register bus. The setup phase starts the register
// access, and the access phase waits with PREADY low until the bus answers.
// A write with a partial strobe and an access phase without its setup phase
// complete with PSLVERR and touch nothing. While rst_n is asserted every
// transfer completes with PSLVERR. PREADY and PSLVERR leave flops, and rst_n
// is the retimed warm reset, so both change only after a clock edge.
module cmb_apb_slave (
    input clk,
    input rst_n,

    input psel,
    input penable,
    input pwrite,
    input [15:0] paddr,
    input [31:0] pwdata,
    input [3:0] pstrb,
    // Every register is open to every protection level.
    /* verilator lint_off UNUSEDSIGNAL */
    input [2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output [31:0] prdata,
    output pready,
    output pslverr,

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
  localparam [3:0] STRB_FULL = 4'b1111;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_RESPOND = 2'd2;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg valid_reg;
  reg valid_next;
  reg write_reg;
  reg write_next;
  reg [ADDR_WIDTH-1:0] addr_reg;
  reg [ADDR_WIDTH-1:0] addr_next;
  reg [DATA_WIDTH-1:0] wdata_reg;
  reg [DATA_WIDTH-1:0] wdata_next;
  reg ready_reg;
  reg ready_next;
  reg slverr_reg;
  reg slverr_next;
  reg [DATA_WIDTH-1:0] prdata_reg;
  reg [DATA_WIDTH-1:0] prdata_next;

  wire setup = psel && !penable;
  wire access = psel && penable;
  wire strobe_error = pwrite && pstrb != STRB_FULL;

  always @* begin
    state_next  = state_reg;
    valid_next  = valid_reg;
    write_next  = write_reg;
    addr_next   = addr_reg;
    wdata_next  = wdata_reg;
    ready_next  = 1'b0;
    slverr_next = 1'b0;
    prdata_next = prdata_reg;
    case (state_reg)
      ST_WAIT: begin
        if (m_reg_done) begin
          valid_next  = 1'b0;
          ready_next  = 1'b1;
          slverr_next = m_reg_error;
          prdata_next = (m_reg_error || write_reg) ? {DATA_WIDTH{1'b0}} : m_reg_rdata;
          state_next  = ST_RESPOND;
        end
      end
      // IDLE and RESPOND. PREADY is high in RESPOND, so the access phase on
      // the bus then is the one that completes. A setup phase meets RESPOND
      // only in the first cycle after reset, whose error answer leaves us in
      // RESPOND, and is taken as in IDLE.
      default: begin
        state_next  = ST_IDLE;
        prdata_next = {DATA_WIDTH{1'b0}};
        if (setup) begin
          write_next = pwrite;
          addr_next  = paddr;
          wdata_next = pwdata;
          if (strobe_error) begin
            ready_next  = 1'b1;
            slverr_next = 1'b1;
            state_next  = ST_RESPOND;
          end else begin
            valid_next = 1'b1;
            state_next = ST_WAIT;
          end
        end else if (access && state_reg == ST_IDLE) begin
          ready_next  = 1'b1;
          slverr_next = 1'b1;
          state_next  = ST_RESPOND;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= ST_RESPOND;
      valid_reg  <= 1'b0;
      write_reg  <= 1'b0;
      addr_reg   <= {ADDR_WIDTH{1'b0}};
      wdata_reg  <= {DATA_WIDTH{1'b0}};
      ready_reg  <= 1'b1;
      slverr_reg <= 1'b1;
      prdata_reg <= {DATA_WIDTH{1'b0}};
    end else begin
      state_reg  <= state_next;
      valid_reg  <= valid_next;
      write_reg  <= write_next;
      addr_reg   <= addr_next;
      wdata_reg  <= wdata_next;
      ready_reg  <= ready_next;
      slverr_reg <= slverr_next;
      prdata_reg <= prdata_next;
    end
  end

  // In reset both flops hold the error response, so no transfer hangs or lands
  // while the register space is held in reset
  assign pready = ready_reg;
  assign pslverr = slverr_reg;
  assign prdata = prdata_reg;

  assign m_reg_valid = valid_reg;
  assign m_reg_write = write_reg;
  assign m_reg_addr = addr_reg;
  assign m_reg_wdata = wdata_reg;

endmodule
