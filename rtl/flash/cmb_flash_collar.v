// Flash collar: one register stage each way in test, a plain mux otherwise
module cmb_flash_collar (
    input wire clk,
    input wire rst_n,

    // From the flash BIST engine
    input  wire        test,
    input  wire        cmd_valid,
    input  wire [ 2:0] cmd,
    input  wire [15:0] addr,
    input  wire [63:0] wdata,
    input  wire        pulse,
    output reg  [63:0] rdata,
    output reg         busy,

    // Functional side
    input wire        flf_cmd_valid,
    input wire [ 2:0] flf_cmd,
    input wire [15:0] flf_addr,
    input wire [63:0] flf_wdata,
    input wire        flf_pulse,

    // Bank
    output wire        fl_cmd_valid,
    output wire [ 2:0] fl_cmd,
    output wire [15:0] fl_addr,
    output wire [63:0] fl_wdata,
    output wire        fl_pulse,
    output wire        fl_test,
    input  wire [63:0] fl_rdata,
    input  wire        fl_busy
);

  reg        test_reg;
  reg        cmd_valid_reg;
  reg [ 2:0] cmd_reg;
  reg [15:0] addr_reg;
  reg [63:0] wdata_reg;
  reg        pulse_reg;

  // Output stage
  always @(posedge clk) begin
    if (!rst_n) begin
      test_reg      <= 1'b0;
      cmd_valid_reg <= 1'b0;
      cmd_reg       <= 3'd0;
      addr_reg      <= 16'd0;
      wdata_reg     <= 64'd0;
      pulse_reg     <= 1'b0;
    end else begin
      test_reg      <= test;
      cmd_valid_reg <= cmd_valid && test;
      cmd_reg       <= cmd;
      addr_reg      <= addr;
      wdata_reg     <= wdata;
      pulse_reg     <= pulse && test;
    end
  end

  // Input stage
  always @(posedge clk) begin
    if (!rst_n) begin
      rdata <= 64'd0;
      busy  <= 1'b0;
    end else begin
      rdata <= fl_rdata;
      busy  <= fl_busy;
    end
  end

  // Functional pass-through
  assign fl_test      = test_reg;
  assign fl_cmd_valid = test_reg ? cmd_valid_reg : flf_cmd_valid;
  assign fl_cmd       = test_reg ? cmd_reg : flf_cmd;
  assign fl_addr      = test_reg ? addr_reg : flf_addr;
  assign fl_wdata     = test_reg ? wdata_reg : flf_wdata;
  assign fl_pulse     = test_reg ? pulse_reg : flf_pulse;

endmodule
