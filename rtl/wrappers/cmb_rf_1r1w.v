// Flop-based register file, one write and one registered read port
module cmb_rf_1r1w #(
    parameter DEPTH      = 16,
    parameter WIDTH      = 32,
    parameter ADDR_WIDTH = 4
) (
    input                   clk,
    input                   wr_en,
    input  [ADDR_WIDTH-1:0] wr_addr,
    input  [     WIDTH-1:0] wr_data,
    input                   rd_en,
    input  [ADDR_WIDTH-1:0] rd_addr,
    output [     WIDTH-1:0] rd_data
);

  // Data only, so neither the array nor the read register is reset
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) begin
      mem_reg[wr_addr] <= wr_data;
    end
  end

  // A read of the address written in the same cycle returns the old word
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem_reg[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;

endmodule
