// Top of analyzer_equiv.sby: both analysers of the miter get the same free
// inputs, are reset together in the first cycle, and must agree in every
// output and register from the second cycle on. DW is the word width of the
// type, given with -D.
module analyzer_equiv_top (
    input clk,
    input rst_n,
    input run_start,
    input run_analysis,
    input [41:0] applied,
    input collar_active,
    input fail_flag,
    input [`DW-1:0] fail_bits,
    input [1:0] shadow_bank,
    input [9:0] shadow_row,
    input pass_end,
    input load_pending
);

  wire trigger;

  miter u_miter (
      .in_clk          (clk),
      .in_rst_n        (rst_n),
      .in_run_start    (run_start),
      .in_run_analysis (run_analysis),
      .in_applied      (applied),
      .in_collar_active(collar_active),
      .in_fail_flag    (fail_flag),
      .in_fail_bits    (fail_bits),
      .in_shadow_bank  (shadow_bank),
      .in_shadow_row   (shadow_row),
      .in_pass_end     (pass_end),
      .in_load_pending (load_pending),
      .trigger         (trigger)
  );

  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assert (!trigger);
    end
  end

endmodule
