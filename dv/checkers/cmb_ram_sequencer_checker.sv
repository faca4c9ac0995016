// Bound checker for cmb_ram_sequencer
module cmb_ram_sequencer_checker #(
    parameter int CREDIT_DEPTH = 18,
    parameter int COLLARS = 16,
    parameter int MAX_LATENCY = 5
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_reg_valid,
    input logic        s_reg_done,
    input logic        s_reg_error,
    input logic        s_reg_write,
    input logic [31:0] s_reg_rdata,
    input logic        ctrl_start,
    input logic        ctrl_abort,
    input logic        ctrl_busy,
    input logic        ctrl_done,
    input logic        ctrl_error,
    input logic        run_start,
    input logic        tb_valid,
    input logic [COLLARS-1:0] collar_test,
    input logic [COLLARS-1:0] collar_active,
    input logic        pass_end,
    input logic        fail_flag,
    input logic [COLLARS-1:0] collar_fail,
    input logic [COLLARS-1:0] fail_map,
    input logic        shadow_valid,
    input logic        slot,
    input logic        pass_setup,
    input logic        stall,
    input logic        group_head,
    input logic [33:0] test_cycle,
    input logic [ 7:0] credits,
    input logic [ 7:0] credit_take,
    input logic [ 1:0] credit_return,
    input logic        sequential,
    input logic [COLLARS-1:0] collar_invalid,
    input logic        tb_write,
    input logic        tb_masked,
    input logic        issue,
    input logic        in_pause,
    input logic        has_ops,
    input logic [ 1:0] order,
    input logic [ 1:0] mode,
    input logic [ 3:0] stride,
    input logic [ 2:0] background,
    input logic [ 3:0] repeat_last,
    input logic        tb_compare,
    input logic        tb_first,
    input logic        tb_sigcheck,
    input logic        run_transparent,
    input logic        pass_predict,
    input logic        run_logging,
    input logic        run_resume,
    input logic        run_analysis,
    input logic        run_apply_end,
    input logic [COLLARS-1:0] analysis_busy,
    input logic [ 2:0] run_state,
    input logic        in_gap,
    input logic        in_check,
    input logic        fail_uncorrectable,
    input logic [COLLARS-1:0] collar_uncorrectable,
    input logic        return_fail,
    input logic        return_uncorrectable,
    input logic        corrected,
    input logic        ctrl_fail,
    input logic        run_ecc,
    input logic        tb_grade,
    input logic [ 3:0] tb_repeat,
    input logic        tb_search,
    input logic        tb_dont_care,
    input logic        tb_later,
    input logic        tb_polarity,
    input logic        direction,
    input logic [ 2:0] pass_type
);

  initial begin
    assert (CREDIT_DEPTH >= 8)
    else $fatal(1, "cmb_ram_sequencer: datalog depth %0d holds no full address", CREDIT_DEPTH);
  end

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    armed <= 1'b1;
  end

  // The sequences over several cycles are checked against registers of the
  // attempts in flight, because each sequence became a state machine that
  // calls into the runtime at every edge. The registers take the sampled
  // values, and each property fails in the same cycles as its sequence.
  logic [1:0] answer_pipe = '0;

  always_ff @(posedge clk) begin
    if (!armed || !rst_n) answer_pipe <= '0;
    else answer_pipe <= {answer_pipe[0], $sampled(s_reg_valid)};
  end

  // Register port: one answer, two cycles after each request
  // (s_reg_valid |-> ##2 s_reg_done)
  register_answer :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) answer_pipe[1] |-> s_reg_done);

  register_no_spurious_answer :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) s_reg_done |-> $past(
      s_reg_valid, 2
  ));

  register_write_no_data :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) s_reg_done && ($past(
      s_reg_write, 2
  ) || s_reg_error) |-> s_reg_rdata == 32'd0);

  // Test bus only inside a pass, to collars under test
  issue_in_pass :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      tb_valid |-> ctrl_busy && collar_active != '0 && (collar_active & ~collar_test) == '0);

  shadow_in_run :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) shadow_valid |-> ctrl_busy);

  // Per-collar fail return
  collar_fail_matches_flag :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) fail_flag == |collar_fail);

  collar_uncorrectable_matches_line :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      fail_uncorrectable == |collar_uncorrectable);

  uncorrectable_is_failing :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      (collar_uncorrectable & ~collar_fail) == '0);

  // Outside ECC runs the two lines are one
  uncorrectable_outside_ecc :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !run_ecc |-> fail_uncorrectable == fail_flag);

  corrected_from_fail_return :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) $rose(
      corrected
  ) |-> $past(
      return_fail && !return_uncorrectable
  ));

  fail_map_under_test :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      ctrl_busy |-> (fail_map & ~collar_test) == '0);

  // Run framing
  run_start_follows_start :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) run_start |-> $past(
      ctrl_start
  ) && ctrl_busy);

  // ctrl_done |-> !ctrl_busy ##1 !ctrl_done
  logic done_last = 1'b0;

  always_ff @(posedge clk) begin
    if (!armed || !rst_n) done_last <= 1'b0;
    else done_last <= $sampled(ctrl_done && !ctrl_busy);
  end

  done_ends_run :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      ctrl_done |-> !ctrl_busy && !done_last);

  pass_end_in_run :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      pass_end |-> collar_active != '0 && (ctrl_busy || ctrl_done));

  no_pass_end_after_done :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) ctrl_done |=> !pass_end);

  // Abort: done in a + 5 + I + O, whatever the analysers do
  logic aborting;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_done) aborting <= 1'b0;
    else if (ctrl_abort && ctrl_busy) aborting <= 1'b1;
  end

  // ctrl_abort && ctrl_busy && !aborting |-> ##(MAX_LATENCY + 5) ctrl_done && ctrl_error
  localparam int ABORT_CYCLES = MAX_LATENCY + 5;

  logic [ABORT_CYCLES-1:0] abort_pipe = '0;

  always_ff @(posedge clk) begin
    if (!armed || !rst_n) abort_pipe <= '0;
    else abort_pipe <= {abort_pipe[ABORT_CYCLES-2:0], $sampled(ctrl_abort && ctrl_busy && !aborting)};
  end

  abort_ends_run :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      abort_pipe[ABORT_CYCLES-1] |-> ctrl_done && ctrl_error);

  // Only the walks of the run's own analysed passes hold ctrl_done. A walk
  // starts with the pass_end of its pass, so that cycle's collars count at
  // once.
  localparam logic [2:0] RUN_OVER = 3'd6;

  logic [COLLARS-1:0] own_walks;

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) own_walks <= '0;
    else if (pass_end && run_analysis) own_walks <= own_walks | collar_active;
  end

  wire [COLLARS-1:0] walk_hold = analysis_busy
      & (own_walks | (pass_end && run_analysis ? collar_active : '0));

  done_after_own_walks :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      ctrl_done && !ctrl_error |-> walk_hold == '0);

  end_waits_for_nothing_else :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      run_state == RUN_OVER && walk_hold == '0 |-> ctrl_done);

  // A run with no pass ends in S + 2, whatever the analysers do
  no_pass_run_ends :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      run_start && collar_test == '0 && !ctrl_abort |=> ctrl_done);

  cover_end_held_by_walk :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      run_state == RUN_OVER && walk_hold != '0);

  cover_end_past_other_walk :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      ctrl_done && analysis_busy != '0 && walk_hold == '0);

  // Test cycle counts slots, not stalls
  test_cycle_step :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      slot && !pass_setup |=> test_cycle == $past(
      test_cycle
  ) + 34'd1);

  test_cycle_hold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !slot && !pass_setup |=> test_cycle == $past(
      test_cycle
  ));

  // Credits
  stall_at_address_boundary :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) stall |-> group_head);

  credits_never_negative :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) credit_take <= credits);

  credits_within_depth :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) int'(credits) <= CREDIT_DEPTH);

  credit_return_legal :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) credit_return != 2'd3);

  // Transparent runs
  transparent_run_flags :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      run_transparent |-> !run_logging && !run_resume && !run_analysis && !run_apply_end);

  predict_in_transparent_run :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) pass_predict |-> run_transparent);

  predict_reads_uncompared :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      tb_valid && pass_predict |-> !tb_write && !tb_compare && !tb_masked);

  first_read_uncompared :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      tb_valid && tb_first |-> run_transparent && !tb_write && !tb_compare);

  sigcheck_not_operation :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      tb_sigcheck |-> !tb_valid && run_transparent && !pass_predict && collar_active != '0);

  // The signature check is the test pass's last slot, and every completed
  // test pass has one
  logic check_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || pass_end || run_start) check_seen <= 1'b0;
    else if (tb_sigcheck) check_seen <= 1'b1;
  end

  nothing_after_sigcheck :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      check_seen |-> !tb_valid && !tb_sigcheck);

  test_pass_checked :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      pass_end && run_transparent && !pass_predict |-> check_seen);

  ordinary_run_plain :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !run_transparent |-> !pass_predict && !tb_sigcheck && !(tb_valid && tb_first));

  check_slot_in_test_pass :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      in_check |-> run_transparent && !pass_predict);

  // ECC runs
  run_ecc_per_run :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) $changed(run_ecc) |-> run_start);

  grade_on_first_read :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      tb_grade |-> tb_valid && tb_first && run_ecc && run_transparent && !pass_predict
      && tb_repeat == 4'd0);

  cover_corrected_run :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      ctrl_done && run_ecc && corrected && !ctrl_fail);

  cover_graded_read :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) tb_grade);

  cover_transparent_gap :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) in_gap);

  cover_signature_check_fail :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) check_seen && fail_flag);

  cover_predict_pass_end :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) pass_end && pass_predict);

  cover_transparent_abort :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      ctrl_abort && ctrl_busy && run_transparent);

  // Search elements run only on TCAM collars, never in a transparent or
  // ECC run, and the key and later-match flags belong to them
  localparam logic [2:0] TYPE_H = 3'd7;

  search_on_tcam :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      tb_valid && tb_search |-> pass_type == TYPE_H && !run_transparent && !run_ecc);

  dont_care_on_hit_search :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      tb_valid && tb_dont_care |-> tb_search && !tb_write && !tb_masked);

  later_in_search :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      tb_valid && tb_later |-> tb_search);

  cover_dont_care_search :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) tb_valid && tb_dont_care);

  cover_later_search :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      tb_valid && tb_later && !tb_write && !tb_masked);

  cover_walking_key_search :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      tb_valid && tb_search && !tb_write && tb_masked);

  cover_dont_care_write :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      tb_valid && tb_search && tb_write && tb_masked);

  // Forms and plain keys of hit searches. The bus carries no direction, so
  // the element's direction is kept from the issue cycle.
  localparam logic DIRECTION_DOWN = 1'b1;

  logic tb_direction = 1'b0;

  always_ff @(posedge clk) begin
    if (issue) tb_direction <= direction;
  end

  wire hit_search = tb_valid && tb_search && !tb_write && !tb_masked;
  wire plain_key_search = hit_search && !tb_dont_care;

  cover_search_up_form :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      hit_search && tb_direction != DIRECTION_DOWN);

  cover_search_down_form :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      hit_search && tb_direction == DIRECTION_DOWN);

  cover_search_key_zero :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) plain_key_search && !tb_polarity);

  cover_search_key_one :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) plain_key_search && tb_polarity);

  // Cover points of the test plan
  localparam logic [1:0] ORDER_COLUMN_FAST = 2'd1;
  localparam logic [1:0] ORDER_BANK_FAST = 2'd2;
  localparam logic [1:0] MODE_COMPLEMENT = 2'd1;
  localparam logic [1:0] MODE_STRIDE = 2'd2;

  // The test map leaves out the invalid collars of the run
  wire run_with_skip = ctrl_busy && collar_invalid != '0 && collar_test != '0;

  // Customer corner case
  cover_one_collar_invalid_sequential :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) $rose(
      run_with_skip && sequential && $onehot(collar_invalid)
  ));

  cover_pass_skipped_parallel :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) $rose(
      run_with_skip && !sequential
  ));

  logic masked_write_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) masked_write_seen <= 1'b0;
    else if (tb_valid && tb_masked && tb_write) masked_write_seen <= 1'b1;
  end

  cover_masked_read_after_masked_write :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      tb_valid && tb_masked && !tb_write && masked_write_seen);

  // Program fields, counted per issued operation
  cover_column_fast :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) issue && order == ORDER_COLUMN_FAST);

  cover_bank_fast :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) issue && order == ORDER_BANK_FAST);

  cover_complement :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) issue && mode == MODE_COMPLEMENT);

  cover_stride :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      issue && mode == MODE_STRIDE && stride != 4'd0);

  cover_repeat :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) issue && repeat_last != 4'd0);

  cover_pure_pause :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) in_pause && !has_ops);

  // Backgrounds, one point each
  cover_background_solid :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) issue && background == 3'd0);

  cover_background_checkerboard :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) issue && background == 3'd1);

  cover_background_row_stripe :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) issue && background == 3'd2);

  cover_background_column_stripe :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) issue && background == 3'd3);

  cover_background_user_a :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) issue && background == 3'd4);

  cover_background_user_b :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) issue && background == 3'd5);

endmodule

bind cmb_ram_sequencer cmb_ram_sequencer_checker #(
    .CREDIT_DEPTH(CREDIT_DEPTH),
    .COLLARS     (COLLARS),
    .MAX_LATENCY (cmb_group_max_latency(GROUP))
) u_cmb_ram_sequencer_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_reg_valid   (s_reg_valid),
    .s_reg_done    (s_reg_done),
    .s_reg_error   (s_reg_error),
    .s_reg_write   (s_reg_write),
    .s_reg_rdata   (s_reg_rdata),
    .ctrl_start    (ctrl_start),
    .ctrl_abort    (ctrl_abort),
    .ctrl_busy     (ctrl_busy),
    .ctrl_done     (ctrl_done),
    .ctrl_error    (ctrl_error),
    .run_start     (run_start),
    .tb_valid      (tb_valid),
    .collar_test   (collar_test),
    .collar_active (collar_active),
    .pass_end      (pass_end),
    .fail_flag     (fail_flag),
    .collar_fail   (collar_fail),
    .fail_map      (u_pass.fail_map_reg),
    .shadow_valid  (shadow_valid),
    .slot          (u_issue.slot),
    .pass_setup    (u_issue.pass_setup),
    .stall         (u_issue.stall),
    .group_head    (u_issue.group_head),
    .test_cycle    (u_issue.cycle_reg),
    .credits       (u_issue.credits_reg),
    .credit_take   (u_issue.credit_take),
    .credit_return (credit_return),
    .sequential    (seq_sequential),
    .collar_invalid(collar_invalid),
    .tb_write      (tb_write),
    .tb_masked     (tb_masked),
    .issue         (u_issue.issue),
    .in_pause      (u_issue.in_pause),
    .has_ops       (u_issue.cur_has_ops),
    .order         (u_issue.cur_order),
    .mode          (u_issue.cur_mode),
    .stride        (u_issue.cur_stride),
    .background    (u_issue.cur_background),
    .repeat_last   (u_issue.cur_repeat_last),
    .tb_compare    (tb_compare),
    .tb_first      (tb_first),
    .tb_sigcheck   (tb_sigcheck),
    .run_transparent(run_transparent),
    .pass_predict  (pass_predict),
    .run_logging   (run_logging),
    .run_resume    (run_resume),
    .run_analysis  (run_analysis),
    .run_apply_end (run_apply_end),
    .analysis_busy (analysis_busy),
    .run_state     (u_pass.state_reg),
    .in_gap        (u_issue.in_gap),
    .in_check      (u_issue.in_check),
    .fail_uncorrectable(fail_uncorrectable),
    .collar_uncorrectable(collar_uncorrectable),
    .return_fail   (u_issue.return_fail),
    .return_uncorrectable(u_issue.return_uncorrectable),
    .corrected     (u_pass.corrected_reg),
    .ctrl_fail     (ctrl_fail),
    .run_ecc       (run_ecc),
    .tb_grade      (tb_grade),
    .tb_repeat     (tb_repeat),
    .tb_search     (tb_search),
    .tb_dont_care  (tb_dont_care),
    .tb_later      (tb_later),
    .tb_polarity   (tb_polarity),
    .direction     (u_issue.cur_direction),
    .pass_type     (u_pass.pass_type_reg)
);
