// Bound checker for cmb_rf_1r1w
module cmb_rf_1r1w_checker #(
    parameter int DEPTH      = 16,
    parameter int ADDR_WIDTH = 4
) (
    input logic                  clk,
    input logic                  wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr,
    input logic                  rd_en,
    input logic [ADDR_WIDTH-1:0] rd_addr
);

  // Parameters
  initial begin
    assert (DEPTH >= 1 && DEPTH <= (1 << ADDR_WIDTH))
    else $fatal(1, "cmb_rf_1r1w: DEPTH %0d does not fit ADDR_WIDTH %0d", DEPTH, ADDR_WIDTH);
  end

  // The register file has no reset, so its enables are random until the
  // first clock edge has reset the logic that drives them. We arm the checks
  // after that edge.
  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    armed <= 1'b1;
  end

  // Addresses in range
  write_address_in_range :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> int'(wr_addr) < DEPTH);

  read_address_in_range :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> int'(rd_addr) < DEPTH);

endmodule

bind cmb_rf_1r1w cmb_rf_1r1w_checker #(
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_cmb_rf_1r1w_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
