// Fuse controller placeholder: no repair chain transfer is expected yet
module cmb_fuse_model (
    input  logic clk,
    input  logic check_enable,
    input  logic req,
    input  logic write,
    input  logic shift,
    input  logic sdo,
    output logic ack,
    output logic sdi
);

  assign ack = 1'b0;
  assign sdi = 1'b0;

  // Every fuse output stays at its idle value while no transfer can run
  always @(posedge clk) begin
    if (check_enable && {req, write, shift, sdo} !== 4'b0000)
      $error("fuse port req %b write %b shift %b sdo %b, the repair controller is not built",
             req, write, shift, sdo);
  end

endmodule
