// Flash bank placeholder: the flash BIST must leave the bank alone
module cmb_flash_bank_model #(
    parameter int BANK = 0
) (
    input  logic        clk,
    input  logic        check_enable,
    input  logic        cmd_valid,
    input  logic [ 2:0] cmd,
    input  logic [15:0] addr,
    input  logic [63:0] wdata,
    input  logic        pulse,
    input  logic        test,
    output logic [63:0] rdata,
    output logic        busy
);

  assign rdata = '0;
  assign busy = 1'b0;

  always @(posedge clk) begin
    if (check_enable && test !== 1'b0)
      $error("flash bank %0d: fl_test is %b, the flash BIST is not built", BANK, test);
  end

endmodule
