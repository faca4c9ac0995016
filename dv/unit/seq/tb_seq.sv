// Sequencer unit testbench, one group a build (-GGROUP, -GCOLLARS)
module tb_seq #(
    parameter int GROUP = 0,
    parameter int COLLARS = 16
);

  import tb_seq_pkg::*;

  `include "cmb_memory_map.vh"

  localparam int W = cmb_group_width(GROUP);
  localparam realtime HALF_PERIOD = 1.111ns;

  logic clk = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  tb_seq_if #(.W(W)) bus (.clk(clk));

  // The bus keeps 18 collar bits, and the group's own collars are the low ones
  localparam int ROW_COLLARS = cmb_group_collars(GROUP);

  logic [COLLARS-1:0] collar_test;
  logic [COLLARS-1:0] collar_invalid;
  logic [COLLARS-1:0] collar_active;
  logic [ROW_COLLARS-1:0] seq_collar_enable;

  assign bus.collar_test = 18'(collar_test);
  assign bus.collar_invalid = 18'(collar_invalid);
  assign bus.collar_active = 18'(collar_active);
  assign bus.seq_collar_enable = 18'(seq_collar_enable);

  // Analysers as the group wires them: busy from pass_end of an analysed
  // pass, then for the walk that the test's model plays out. Collars
  // without an analyser keep their busy line low.
  function automatic logic [17:0] analyser_collars();
    logic [17:0] collars = '0;
    for (int c = 0; c < COLLARS; c++) collars[c] = cmb_type_repairable(cmb_collar_type(GROUP, c)) != 0;
    return collars;
  endfunction

  assign bus.analysis_busy = bus.walk_busy
      | ({18{bus.pass_end && bus.run_analysis}} & bus.collar_active & analyser_collars());

  cmb_ram_sequencer #(
      .GROUP  (GROUP),
      .COLLARS(COLLARS)
  ) u_dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .s_reg_valid(bus.s_reg_valid),
      .s_reg_write(bus.s_reg_write),
      .s_reg_addr(bus.s_reg_addr),
      .s_reg_wdata(bus.s_reg_wdata),
      .s_reg_done(bus.s_reg_done),
      .s_reg_error(bus.s_reg_error),
      .s_reg_rdata(bus.s_reg_rdata),
      .ctrl_start(bus.ctrl_start),
      .ctrl_abort(bus.ctrl_abort),
      .cfg_locked(bus.cfg_locked),
      .ctrl_busy(bus.ctrl_busy),
      .ctrl_done(bus.ctrl_done),
      .ctrl_fail(bus.ctrl_fail),
      .ctrl_error(bus.ctrl_error),
      .seq_collar_enable(seq_collar_enable),
      .seq_sequential(bus.seq_sequential),
      .analysis_busy(bus.analysis_busy[COLLARS-1:0]),
      .repair_busy(1'b0),
      .tb_valid(bus.tb_valid),
      .tb_write(bus.tb_write),
      .tb_compare(bus.tb_compare),
      .tb_masked(bus.tb_masked),
      .tb_bank(bus.tb_bank),
      .tb_row(bus.tb_row),
      .tb_col(bus.tb_col),
      .tb_background(bus.tb_background),
      .tb_polarity(bus.tb_polarity),
      .tb_element(bus.tb_element),
      .tb_operation(bus.tb_operation),
      .tb_repeat(bus.tb_repeat),
      .tb_first(bus.tb_first),
      .tb_sigcheck(bus.tb_sigcheck),
      .tb_grade(bus.tb_grade),
      .tb_search(bus.tb_search),
      .tb_dont_care(bus.tb_dont_care),
      .tb_later(bus.tb_later),
      .run_start(bus.run_start),
      .collar_test(collar_test),
      .collar_invalid(collar_invalid),
      .collar_active(collar_active),
      .pass_end(bus.pass_end),
      .run_logging(bus.run_logging),
      .run_drop(bus.run_drop),
      .run_bitmap(bus.run_bitmap),
      .run_resume(bus.run_resume),
      .run_analysis(bus.run_analysis),
      .run_apply_end(bus.run_apply_end),
      .run_transparent(bus.run_transparent),
      .run_ecc(bus.run_ecc),
      .pass_predict(bus.pass_predict),
      .program_long(bus.program_long),
      .user_bg_a(bus.user_bg_a),
      .user_bg_b(bus.user_bg_b),
      .user_mask(bus.user_mask),
      .fail_flag(bus.fail_flag),
      .fail_bits(bus.fail_bits),
      .collar_fail(bus.collar_fail[COLLARS-1:0]),
      .fail_uncorrectable(bus.fail_uncorrectable),
      .collar_uncorrectable(bus.collar_uncorrectable[COLLARS-1:0]),
      .credit_return(bus.credit_return),
      .credit_stall(),
      .resume_collar(bus.resume_collar),
      .log_overflow(1'b0),
      .syn_overflow(1'b0),
      .shadow_valid(bus.shadow_valid),
      .shadow_loggable(bus.shadow_loggable),
      .shadow_cycle(bus.shadow_cycle),
      .shadow_element(bus.shadow_element),
      .shadow_operation(bus.shadow_operation),
      .shadow_repeat(bus.shadow_repeat),
      .shadow_read_index(),
      .shadow_bank(bus.shadow_bank),
      .shadow_row(bus.shadow_row),
      .shadow_col(bus.shadow_col),
      .shadow_collar(bus.shadow_collar),
      .shadow_fail_bits(bus.shadow_fail_bits),
      .shadow_fail(bus.shadow_fail),
      .ring_cmd(bus.ring_cmd),
      .ring_reg(bus.ring_reg),
      .ring_si(bus.ring_si),
      .ring_so(bus.ring_so)
  );

  initial begin
    tb_seq_env #(
        .GROUP  (GROUP),
        .COLLARS(COLLARS)
    ) env;
    string test_name;
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "march_parallel";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env = new;
    env.vif = bus;
    env.run(test_name, seed);
    if (env.errors != 0) begin
      $display("TEST FAILED %s group %0d of %0d collars: %0d errors", test_name, GROUP, COLLARS,
               env.errors);
    end else begin
      $display("TEST PASSED %s group %0d of %0d collars (seed %0d, %0d cycles)", test_name, GROUP,
               COLLARS, seed, env.cycle);
    end
    $finish;
  end

endmodule
