// Bound checker for cmb_addr_gen
module cmb_addr_gen_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] bank_bits,
    input logic [3:0] row_bits,
    input logic [1:0] col_bits,
    input logic       restart,
    input logic       advance,
    input logic       last,
    input logic [1:0] bank,
    input logic [9:0] row,
    input logic [2:0] col
);

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    armed <= 1'b1;
  end

  restart_or_advance :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) !(restart && advance));

  no_advance_past_last :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) advance |-> !last);

  // Coordinates inside the pass's shape
  bank_in_shape :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) (32'(bank) >> bank_bits) == 0);

  row_in_shape :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) (32'(row) >> row_bits) == 0);

  col_in_shape :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) (32'(col) >> col_bits) == 0);

endmodule

bind cmb_addr_gen cmb_addr_gen_checker u_cmb_addr_gen_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .bank_bits(bank_bits),
    .row_bits (row_bits),
    .col_bits (col_bits),
    .restart  (restart),
    .advance  (advance),
    .last     (last),
    .bank     (bank),
    .row      (row),
    .col      (col)
);
