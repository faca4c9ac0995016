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

  always @(posedge clk) begin
    if (check_enable && req !== 1'b0)
      $error("fuse_req is %b, the repair controller is not built", req);
  end

endmodule
