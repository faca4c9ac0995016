// Release review cases, included in cmb_tb_tests

  // Group 0 sequencer's controller port
  wire release_pass_end = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.pass_end;
  wire release_abort = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.ctrl_abort;
  wire release_done = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.ctrl_done;

  task automatic release_wait_idle(output bit [31:0] status);
    int polls = 0;
    do begin
      cmb_tb_top.wait_cycles(200);
      read_reg(SCHED_STATUS, status);
      polls++;
    end while (!status[1] && polls < 10000);
    if (!status[1]) fail_case("run end", "done", "still running");
  endtask

  // An abort that reaches the sequencer while the analyser of its last pass
  // still walks. Collar 5 holds five isolated points that no order covers,
  // so the walk takes all 25 cycles after pass_end.
  task automatic test_release_abort_in_walk();
    run_config cfg = single_collar(0, 5, 0);
    bit [31:0] status;
    bit [31:0] seq_status;
    longint unsigned pass_end_seen;
    longint unsigned abort_seen = 0;
    longint unsigned done_seen = 0;
    cmb_tb_pkg::load_fault_file("dv/tests/cases/repair_unrepairable.flt");
    configure(cfg);
    write_reg(seq_reg(0, RUN_CFG), cfg.run_cfg_word() | RUN_ANALYSIS);
    write_reg(SCHED_CTRL, {19'b0, 5'b00001, 8'h05});

    do @(negedge cmb_tb_top.clk); while (!release_pass_end);
    pass_end_seen = cmb_tb_pkg::cycle;
    fork
      write_reg(SCHED_CTRL, 32'h0000_0002);
      for (int k = 0; k < 100; k++) begin
        @(negedge cmb_tb_top.clk);
        if (release_abort && abort_seen == 0) abort_seen = cmb_tb_pkg::cycle;
        if (release_done && done_seen == 0) done_seen = cmb_tb_pkg::cycle;
      end
    join
    release_wait_idle(status);
    read_reg(seq_reg(0, SEQ_STATUS), seq_status);
    $display("RESULT abort in walk: pass_end %0d, ctrl_abort %0d, ctrl_done %0d, SEQ_STATUS 0x%08h, SCHED_STATUS 0x%08h",
             pass_end_seen, abort_seen, done_seen, seq_status, status);

    if (abort_seen == 0 || done_seen == 0 || abort_seen >= done_seen) begin
      fail_case("abort at the sequencer before ctrl_done", "abort first",
                $sformatf("abort %0d, done %0d", abort_seen, done_seen));
      return;
    end
    // Group 0 has I + O = 3 at its deepest, so done falls in A + 8
    check("ctrl_done cycle after the abort", done_seen - abort_seen, 8);
    check("SEQ_STATUS.aborted", seq_status[3], 1);
    check("SCHED_STATUS ctrl_error of sequencer 0", status[24], 1);
  endtask

  `CMB_LISTED_TEST("release_abort_in_walk", begin repair.power_on(); test_release_abort_in_walk(); end)
