// Bound checker for cmb_repair_register
module cmb_repair_register_checker (
    input logic        clk,
    input logic        por_rst_n,
    input logic [41:0] keep_mask,
    input logic        chain_update,
    input logic        clear,
    input logic        take_result,
    input logic        resource_write,
    input logic [41:0] repair_value,
    input logic        repair_written
);

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!por_rst_n) armed <= 1'b1;
  end

  wire load = chain_update || clear || take_result || resource_write;

  // The register moves only on a load, and every load pulses repair_written
  change_needs_load :
  assert property (@(posedge clk) disable iff (!armed || !por_rst_n)
    $past(por_rst_n) && repair_value != $past(repair_value) |-> $past(load));

  written_follows_load :
  assert property (@(posedge clk) disable iff (!armed || !por_rst_n)
    $past(por_rst_n) |-> repair_written == $past(load));

  upper_bits_zero :
  assert property (@(posedge clk) disable iff (!armed || !por_rst_n)
    (repair_value & ~keep_mask) == 42'd0);

endmodule

bind cmb_repair_register cmb_repair_register_checker u_cmb_repair_register_checker (
    .clk           (clk),
    .por_rst_n     (por_rst_n),
    .keep_mask     (KEEP_MASK),
    .chain_update  (chain_update),
    .clear         (clear),
    .take_result   (take_result),
    .resource_write(resource_write),
    .repair_value  (repair_value),
    .repair_written(repair_written)
);
