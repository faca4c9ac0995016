// Reset synchronizer: asynchronous assertion, synchronous release
module cmb_reset_sync (
    input  clk,
    input  rst_in_n,
    output rst_out_n
);

  reg meta_reg;
  reg sync_reg;

  // Besides trst_n at the TAP, this is the only asynchronous reset. Assertion must reach
  // the flops without a running clock, and release is retimed through two
  // flops so every flop downstream can use rst_out_n synchronously.
  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      meta_reg <= 1'b0;
      sync_reg <= 1'b0;
    end else begin
      meta_reg <= 1'b1;
      sync_reg <= meta_reg;
    end
  end

  assign rst_out_n = sync_reg;

endmodule
