// Replay with analysis on, and flash aborts at the first cycle of a pulse, in cmb_tb_tests

  // Analyser view of one repair index
  localparam int VIEW_WORDS = 7;

  task automatic read_analyser_view(int r, output bit [VIEW_WORDS*32-1:0] view);
    bit [15:0] addrs[VIEW_WORDS];
    addrs = '{REPAIR_PENDING, REPAIR_UNREP, REPAIR_REG_BASE + 8 * r, REPAIR_REG_BASE + 8 * r + 4,
              RESULT_BASE + 8 * r, RESULT_BASE + 8 * r + 4, ANALYSIS_BASE + 4 * r};
    foreach (addrs[k]) read_reg(addrs[k], view[32*k+:32]);
  endtask

  // A diagnosis run with drops and analysis on collar 4 of group 0, then a
  // replay of the collar with analysis still on. Before the replay we add a
  // failing word in row 300, so the replay's reads differ from the
  // original run's. Records dropped in the original run would not do,
  // because the analyser sees every failing read whether it is logged or not.
  task automatic test_resume_replay_analysis();
    const int r = 4;
    const bit [23:0] index_bit = 24'(1) << r;
    string names[VIEW_WORDS] = '{
        "REPAIR_PENDING",
        "REPAIR_UNREP",
        "REPAIR_REG_LO",
        "REPAIR_REG_HI",
        "RESULT_LO",
        "RESULT_HI",
        "ANALYSIS"
    };
    run_config cfg = single_collar(0, 4, 2);
    run_plan plan;
    data_table table_ = new();
    element_t program_elements[$];
    bit [DLOG_WORDS*32-1:0] first_run[$];
    bit [VIEW_WORDS*32-1:0] original;
    bit [VIEW_WORDS*32-1:0] replayed;
    bit [VIEW_WORDS*32-1:0] applied;
    analyser_model kept;
    analyser_model fed;
    bit [31:0] data;

    // Six logged reads of every failing word, 24 in all against a buffer of 18
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0}));
    program_elements[1].diagnosis = 1;
    set_program(cfg, program_elements);
    cfg.drop = 1;
    cfg.analysis = 1;

    // Three I/Os in row 10 and a point in row 200, all in even rows
    cmb_tb_pkg::add_fault_text("4 saf 0 10 12 1");
    cmb_tb_pkg::add_fault_text("4 saf 0 10 161 1");
    cmb_tb_pkg::add_fault_text("4 saf 0 10 166 1");
    cmb_tb_pkg::add_fault_text("4 saf 0 200 20 1");

    // Original run
    start_logging(cfg, plan);
    wait_log_status(0, 10, 40000);
    pop_records(0, 4);
    finish_logging(plan);
    first_run = logged[0];
    check_true("records dropped in the original run", models[0].capture.dropped > 0);
    check_true("analyser fed in the original run", repair.analysers[r].fed);
    check("result pending after the original run", repair.analysers[r].pending, 1);
    check_repair_registers("after the original run", index_bit);
    check_collar_repair("after the original run", 0, 16'h0010);
    read_analyser_view(r, original);
    $display("RESULT original run: %0d records, %0d dropped, analyser %s",
             models[0].capture.all.size(), models[0].capture.dropped, repair.analysers[r].text());
    if (first_run.size() == 0) begin
      fail_case("records of the original run", "some", "none");
      return;
    end

    // Replay from the last record held, with three new I/Os in row 300
    cmb_tb_pkg::add_fault_text("4 saf 0 300 24 1");
    cmb_tb_pkg::add_fault_text("4 saf 0 300 28 1");
    cmb_tb_pkg::add_fault_text("4 saf 0 300 32 1");
    cfg.resume = 1;
    cfg.resume_collar = 4;
    cfg.suppress = 1;
    cfg.resume_cycle = {first_run[$][65:64], first_run[$][31:0]};
    start_logging(cfg, plan);
    finish_logging(plan);
    read_reg(seq_reg(0, DLOG_STATUS), data);
    check("DLOG_STATUS[12] after the replay", data[12], 0);
    check_repair_registers("after the replay", index_bit);
    check_collar_repair("after the replay", 0, 16'h0010);
    read_analyser_view(r, replayed);
    foreach (names[k])
      check($sformatf("%s after the replay, against the original run", names[k]),
            replayed[32*k+:32], original[32*k+:32]);

    // What the analyser would hold had the replay fed it
    table_.build(plan.cfg);
    kept = repair.analysers[r];
    repair.analysers[r] = new(repair_type(r));
    analyse_collar(plan, table_, 4);
    fed = repair.analysers[r];
    repair.analysers[r] = kept;
    $display("RESULT replay reads, if fed: %s", fed.text());
    check_true("the replay's reads change the analysis when fed",
               fed.result() != kept.result() || fed.analysis_word() != kept.analysis_word());

    // APPLY loads the original run's result
    command(CMD_APPLY);
    check_repair_registers("after APPLY", index_bit);
    check_collar_repair("after APPLY", 0, 16'h0010);
    read_analyser_view(r, applied);
    check("repair register after APPLY, against the original RESULT",
          applied[32*2+:64] & 64'h3FF_FFFF_FFFF, original[32*4+:64] & 64'h3FF_FFFF_FFFF);
  endtask

  // Cycles in which a bank handed back to the functional side shows busy.
  // No bank is held in these runs, so any such cycle means a bank was
  // released before its busy had ended.
  int unsigned busy_after_release[cmb_tb_flash_pkg::BANKS];

  always @(posedge cmb_tb_top.clk)
    for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++)
      if (cmb_tb_top.fl_test[b] === 1'b0 && cmb_tb_top.fl_busy[b] === 1'b1) busy_after_release[b]++;

  function automatic longint flash_first_pulse(flash_run_model model, int bank, int command_code);
    bit armed = 0;
    foreach (model.engines[bank].events[k]) begin
      flash_event_t e = model.engines[bank].events[k];
      if (e.kind == cmb_tb_flash_pkg::EVENT_COMMAND) armed = e.command == command_code;
      else if (e.kind == cmb_tb_flash_pkg::EVENT_PULSE_RISE && armed) return e.cycle;
    end
    return -1;
  endfunction

  // Width of the pulse that rises in cycle rise, or 0 when none does
  function automatic int flash_width_at(flash_run_model model, int bank, longint rise);
    longint fall = -1;
    foreach (model.engines[bank].events[k]) begin
      flash_event_t e = model.engines[bank].events[k];
      if (e.kind == cmb_tb_flash_pkg::EVENT_PULSE_RISE && e.cycle == rise) fall = 0;
      else if (e.kind == cmb_tb_flash_pkg::EVENT_PULSE_FALL && fall == 0)
        return int'(e.cycle - rise);
    end
    return 0;
  endfunction

  // ERASE of sector 0 and PROGRAM of words 0 and 1 on both banks, with
  // the abort seen in cycle p + offset, where p is the first high cycle of
  // the chosen bank's first erase or program pulse. The banks differ in
  // busy latency and setup, so the other bank is at another point then.
  task automatic flash_first_cycle_run(int bank, bit prog, bit one_cycle, int offset);
    string kind = prog ? string'("program") : string'("erase");
    string sign = offset < 0 ? string'("") : string'("+");
    string what = $sformatf("bank %0d, %s pulse of %0d cycles, abort at p%s%0d", bank, kind,
                            one_cycle ? 1 : prog ? 5 : 12, sign, offset);
    flash_config cfg = flash_short_config(3'b011);
    flash_timing_t bank_timing[cmb_tb_flash_pkg::BANKS];
    flash_run_model baseline;
    flash_run_model model;
    longint rise;
    longint release_cycle;
    int length;

    bank_timing[0] = flash_timing(3, 2, 2, 4, 4, 10);
    bank_timing[1] = flash_timing(2, 1, 0, 6, 4, 10);
    flash_fresh_banks();
    for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++)
      cmb_tb_flash_pkg::set_timing(b, bank_timing[b]);
    if (one_cycle) begin
      cfg.prog_pulse = 1;
      cfg.erase_pulse = 1;
    end
    cfg.range[0] = cmb_ref_flash_pkg::range_word(0, 1);
    cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_ERASE);
    cfg.steps[1] = flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_ZEROS);

    flash_show_timing();
    baseline = new(cfg);
    baseline.run();
    rise = flash_first_pulse(baseline, bank,
                             prog ? cmb_tb_flash_pkg::CMD_PROGRAM : cmb_tb_flash_pkg::CMD_ERASE);
    if (rise < 6) begin
      fail_case({what, ": model pulse without abort"}, "a pulse after cycle 5",
                $sformatf("%0d", rise));
      return;
    end
    model = new(cfg);
    model.abort_at = rise + offset;
    model.run();

    // Pulse length and release by the abort rule and rules 2 and 3
    length = prog ? cfg.prog_pulse : cfg.erase_pulse;
    if (offset + 2 < length) length = offset + 2;
    if (length == 0) begin
      release_cycle = rise;
    end else begin
      release_cycle = rise + length + bank_timing[bank].busy_latency + bank_timing[bank].recovery;
      if (release_cycle < rise + length + 2) release_cycle = rise + length + 2;
      release_cycle += 3;
    end
    $display("flash %s: p = %0d, pulse of %0d cycles, release at %0d", what, rise, length,
             release_cycle);
    check({what, ": model pulse width"}, flash_width_at(model, bank, rise), length);
    check({what, ": model release cycle"}, model.engines[bank].release_cycle, release_cycle);
    check({what, ": model aborted flag"}, model.engines[bank].aborted, 1);
    check({what, ": model result"}, model.result, cmb_ref_flash_pkg::RESULT_ABORTED);

    flash_abort_drive(what, cfg, baseline, model);
  endtask

  task automatic test_flash_abort_first_cycle();
    foreach (busy_after_release[b]) busy_after_release[b] = 0;
    for (int one_cycle = 0; one_cycle < 2; one_cycle++)
      for (int bank = 0; bank < cmb_tb_flash_pkg::BANKS; bank++)
        for (int prog = 0; prog < 2; prog++)
          for (int offset = -2; offset <= 1; offset++)
            flash_first_cycle_run(bank, prog, one_cycle, offset);
    foreach (busy_after_release[b])
      check($sformatf("cycles with bank %0d released and busy", b), busy_after_release[b], 0);
  endtask

  `CMB_LISTED_TEST("diag_resume_replay_analysis", begin repair.power_on(); test_resume_replay_analysis(); end)
  `CMB_LISTED_TEST("flash_abort_first_cycle", begin flash_show_timing(); test_flash_abort_first_cycle(); flash_check_model(); end)
