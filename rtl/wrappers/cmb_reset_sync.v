// Reset synchronizer: asynchronous assertion, synchronous release
module cmb_reset_sync (
    input  clk,
    input  rst_in_n,
    output rst_out_n,
    output retimed_rst_n
);

  reg meta_reg;
  reg sync_reg;
  reg retimed_reg;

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

  // Retimed copy
  // rst_out_n falls between clock edges. This copy has no asynchronous reset,
  // so it falls at the next edge and every flop that reads it sees the same
  // value. Taken from the first stage, it rises at the same edge as rst_out_n.
  always @(posedge clk) begin
    retimed_reg <= meta_reg;
  end

  assign rst_out_n = sync_reg;
  assign retimed_rst_n = retimed_reg;

endmodule
