// Release review cases, included in cmb_tb_tests

  // Group 0 sequencer's controller port
  wire release_pass_end = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.pass_end;
  wire release_abort = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.ctrl_abort;
  wire release_done = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.ctrl_done;
  wire release_busy = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.ctrl_busy;
  wire [15:0] release_active = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.collar_active;
  wire [1:0] release_ring_cmd = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.ring_cmd;
  wire [2:0] release_ring_reg = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.ring_reg;
  wire release_run_start = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.run_start;
  wire [15:0] release_collar_test = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.collar_test;

  // Repair registers of group 0 collars 4 and 5 at the pins
  wire [41:0] release_repair4 = cmb_tb_top.mem_repair[42*4+:42];
  wire [41:0] release_repair5 = cmb_tb_top.mem_repair[42*5+:42];

  task automatic release_wait_idle(output bit [31:0] status);
    int polls = 0;
    do begin
      cmb_tb_top.wait_cycles(200);
      read_reg(SCHED_STATUS, status);
      polls++;
    end while (!status[1] && polls < 10000);
    if (!status[1]) fail_case("run end", "done", "still running");
  endtask

  // An abort that reaches the sequencer while the analysers of its last pass
  // still walk. Collar 5 holds points that no order covers, so its walk
  // takes all 25 cycles after pass_end, and collar 4 has one stuck cell that
  // a spare row repairs.
  task automatic test_release_abort_in_walk();
    run_config cfg = march_run(0, 16'h0030);
    bit [31:0] status;
    bit [31:0] seq_status;
    bit [31:0] pending;
    longint unsigned pass_end_seen;
    longint unsigned abort_seen = 0;
    longint unsigned done_seen = 0;
    cmb_tb_pkg::add_fault_text("4 saf 0 100 12 1");
    for (int k = 1; k <= 5; k++) cmb_tb_pkg::add_fault_text($sformatf("5 saf 0 %0d %0d 1", 2 * k, 4 * k));
    configure(cfg);
    write_reg(seq_reg(0, RUN_CFG), cfg.run_cfg_word() | RUN_ANALYSIS | RUN_APPLY_END);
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
    read_reg(REPAIR_PENDING, pending);
    $display("RESULT abort in walk: pass_end %0d, ctrl_abort %0d, ctrl_done %0d, SEQ_STATUS 0x%08h, SCHED_STATUS 0x%08h",
             pass_end_seen, abort_seen, done_seen, seq_status, status);
    $display("RESULT abort in walk: repair register 4 0x%011h, REPAIR_PENDING 0x%06h",
             release_repair4, pending[23:0]);

    if (abort_seen == 0 || done_seen == 0 || abort_seen >= done_seen) begin
      fail_case("abort at the sequencer before ctrl_done", "abort first",
                $sformatf("abort %0d, done %0d", abort_seen, done_seen));
      return;
    end
    // Group 0 has I + O = 3 at its deepest, so done falls in A + 8
    check("ctrl_done cycle after the abort", done_seen - abort_seen, 8);
    check("SEQ_STATUS.aborted", seq_status[3], 1);
    check("SCHED_STATUS ctrl_error of sequencer 0", status[24], 1);
    check("repair register 4 after an aborted run with apply at end", release_repair4, 0);
    check("REPAIR_PENDING[4] after an aborted run", pending[4], 1);
  endtask

  // The same abort on a fault-free collar, where the walk of an empty list
  // holds ctrl_done for two cycles after pass_end. A first run measures
  // pass_end from the start write's setup phase, and the second run puts the
  // abort at the sequencer in its pass_end cycle.
  task automatic test_release_abort_at_pass_end();
    run_config cfg = march_run(0, 16'h0010);
    bit [31:0] status;
    bit [31:0] seq_status;
    bit error;
    bit abort_error;
    longint unsigned pass_end_offset;
    longint unsigned pass_end_seen;
    longint unsigned abort_seen = 0;
    longint unsigned done_seen = 0;
    int gap;
    configure(cfg);
    write_reg(seq_reg(0, RUN_CFG), cfg.run_cfg_word() | RUN_ANALYSIS);

    sched_ctrl_setups.delete();
    write_reg(SCHED_CTRL, {19'b0, 5'b00001, 8'h05});
    do @(negedge cmb_tb_top.clk); while (!release_pass_end);
    pass_end_offset = cmb_tb_pkg::cycle - sched_ctrl_setups[0];
    release_wait_idle(status);
    check("SCHED_STATUS of the fault-free run", status[3:0], 4'b0010);

    // The abort's setup phase comes 6 + gap cycles after the start's, and the
    // sequencer sees it 3 cycles after its own setup phase
    gap = int'(pass_end_offset) - 9;
    sched_ctrl_setups.delete();
    fork
      cmb_tb_top.u_apb.write_pair(SCHED_CTRL, {19'b0, 5'b00001, 8'h05}, SCHED_CTRL, 32'h0000_0002,
                                  gap, error, abort_error);
      begin
        do @(negedge cmb_tb_top.clk); while (!release_pass_end);
        pass_end_seen = cmb_tb_pkg::cycle;
        for (int k = 0; k < 40; k++) begin
          if (release_abort && abort_seen == 0) abort_seen = cmb_tb_pkg::cycle;
          if (release_done && done_seen == 0) done_seen = cmb_tb_pkg::cycle;
          @(negedge cmb_tb_top.clk);
        end
      end
    join
    release_wait_idle(status);
    read_reg(seq_reg(0, SEQ_STATUS), seq_status);
    $display("RESULT abort at pass_end: start write error %0d, abort write error %0d, pass_end %0d, ctrl_abort %0d, ctrl_done %0d, SEQ_STATUS 0x%08h, SCHED_STATUS 0x%08h",
             error, abort_error, pass_end_seen, abort_seen, done_seen, seq_status, status);
    if (error || abort_error || abort_seen != pass_end_seen || done_seen <= abort_seen) begin
      fail_case("abort in the pass_end cycle, before ctrl_done", "accepted writes, abort first",
                $sformatf("abort %0d, pass_end %0d, done %0d", abort_seen, pass_end_seen, done_seen));
      return;
    end
    check("SEQ_STATUS.aborted", seq_status[3], 1);
    check("SCHED_STATUS fail after an accepted abort", status[2], 1);
    check("SCHED_STATUS ctrl_error of sequencer 0", status[24], 1);
  endtask

  // A RESOURCE write started on the ring just before a run. The start is
  // accepted because the sequencer is idle, but the ring update comes about
  // a hundred cycles later, when the collar is already in test.
  task automatic test_release_ring_write_into_run();
    run_config cfg = march_run(0, 16'h0010);
    bit [31:0] status;
    bit [31:0] ring_ctrl;
    bit [31:0] unused;
    bit error;
    longint unsigned start_seen = 0;
    longint unsigned update_seen = 0;
    configure(cfg);
    write_reg(seq_reg(0, RING_DATA_LO), 32'h0015_0000);
    write_reg(seq_reg(0, RING_DATA_HI), 32'h0);
    access(1, seq_reg(0, RING_CTRL), {22'b0, 1'b1, 1'b1, 1'b0, 3'd5, 4'd4}, unused, error);
    write_reg(SCHED_CTRL, {19'b0, 5'b00001, 8'h05});

    do @(negedge cmb_tb_top.clk); while (!release_busy);
    start_seen = cmb_tb_pkg::cycle;
    while (release_busy) begin
      @(negedge cmb_tb_top.clk);
      if (release_ring_cmd == 2'd3 && release_ring_reg == 3'd5 && update_seen == 0)
        update_seen = cmb_tb_pkg::cycle;
    end
    release_wait_idle(status);
    read_reg(seq_reg(0, RING_CTRL), ring_ctrl);
    $display("RESULT ring write into run: RING_CTRL write error %0d, run from cycle %0d, RESOURCE update in cycle %0d, RING_CTRL 0x%08h, repair register 4 0x%011h",
             error, start_seen, update_seen, ring_ctrl, release_repair4);
    check("RING_CTRL write error", error, 0);
    check_true("RESOURCE update of collar 4 inside its run", update_seen > start_seen);
    check_true("RESOURCE write of collar 4 landed or reported refused",
               release_repair4 == 42'h15 || ring_ctrl[17]);
  endtask

  // A resume run tests the collar named in RESUME_CFG, here one that
  // COLLAR_EN leaves out, and we write its RESOURCE on the ring in mid-run.
  task automatic test_release_resume_ring_write();
    run_config cfg = single_collar(0, 0, 1);
    bit [31:0] status;
    bit [31:0] unused;
    bit [31:0] ring_ctrl;
    bit error;
    int polls = 0;
    cfg.resume = 1;
    cfg.resume_collar = 5;
    configure(cfg);
    write_reg(SCHED_CTRL, {19'b0, 5'b00001, 8'h05});

    do @(negedge cmb_tb_top.clk); while (!release_active[5]);
    write_reg(seq_reg(0, RING_DATA_LO), 32'h0015_0000);
    write_reg(seq_reg(0, RING_DATA_HI), 32'h0);
    access(1, seq_reg(0, RING_CTRL), {22'b0, 1'b1, 1'b1, 1'b0, 3'd5, 4'd5}, unused, error);
    do begin
      read_reg(seq_reg(0, RING_CTRL), ring_ctrl);
      polls++;
    end while (ring_ctrl[16] && polls < 1000);
    check_true("collar 5 still in its resume pass after the ring access", release_active[5]);
    $display("RESULT resume ring write: RING_CTRL write error %0d, RING_CTRL 0x%08h, repair register 5 0x%011h",
             error, ring_ctrl, release_repair5);
    release_wait_idle(status);
    check_true("RESOURCE write of the resume collar landed or reported refused",
               error || ring_ctrl[17] || release_repair5 == 42'h15);
  endtask

  // A RESOURCE write started on the ring, then a STORE while the ring
  // access is still shifting. Both are accepted, because the repair
  // controller is idle at the RING_CTRL write and the collar is not in test.
  task automatic test_release_ring_write_into_store();
    bit [31:0] status;
    bit [31:0] unused;
    bit ring_error;
    bit store_error;
    bit [41:0] fused;
    write_reg(seq_reg(0, RING_DATA_LO), 32'h0015_0000);
    write_reg(seq_reg(0, RING_DATA_HI), 32'h0);
    access(1, seq_reg(0, RING_CTRL), {22'b0, 1'b1, 1'b1, 1'b0, 3'd5, 4'd4}, unused, ring_error);
    access(1, REPAIR_CMD, {28'b0, CMD_STORE}, unused, store_error);
    wait_repair_idle(20000, status);
    fused = cmb_tb_top.u_fuse.image[16+42*4+:42];
    $display("RESULT ring write into STORE: RING_CTRL write error %0d, STORE error %0d, REPAIR_STATUS 0x%08h, repair register 4 0x%011h, stored 0x%011h",
             ring_error, store_error, status, release_repair4, fused);
    check("RING_CTRL write error", ring_error, 0);
    check("STORE error", store_error, 0);
    check("repair register 4 stored by the STORE that followed its RESOURCE write", fused,
          release_repair4);
  endtask

  function automatic bit release_covers_row(bit [41:0] value, int row);
    return value[0] && row_field(value, 0) == row || value[1] && row_field(value, 1) == row;
  endfunction

  // Sweep range in cycles from the ring update
  localparam int RELEASE_FIRST_OFFSET = -3;
  localparam int RELEASE_LAST_OFFSET = 3;

  // A RESOURCE write of collar 4 that puts spare row 1 over its stuck cell in
  // row 100, with the start of a March C- run of collar 4 (analysis and apply
  // at end) moved across the write's ring update one cycle at a time. The
  // offset is the first cycle with collar 4 in test minus the update cycle.
  // The first point starts the run right behind the RING_CTRL write, far
  // ahead of the update, and its offset gives the gap for every other point.
  task automatic test_release_ring_write_at_start();
    run_config cfg = march_run(0, 16'h0010);
    run_plan plan;
    bit [41:0] value = bundle(2'b10, 0, 100, 2'b00, 0, 0);
    bit [63:0] resource = {6'b0, value, 16'b0};
    longint probe_offset = 0;
    bit seen_dropped = 0;
    bit seen_landed = 0;
    bit seen_next = 0;
    int gap;
    int target;
    longint unsigned update_at;
    longint unsigned test_at;
    longint unsigned start_at;
    longint unsigned changed_at;
    longint offset;
    bit done_seen;
    bit [41:0] at_start;
    bit [41:0] changed_to;
    bit ring_error;
    bit start_error;
    bit dropped;
    bit covered;
    bit [31:0] status;
    bit [31:0] ring_ctrl;
    string label;
    cmb_tb_pkg::add_fault_text("4 saf 0 100 12 1");
    configure(cfg);

    for (int point = 0; point <= RELEASE_LAST_OFFSET - RELEASE_FIRST_OFFSET + 1; point++) begin
      target = RELEASE_FIRST_OFFSET + point - 1;
      gap = point == 0 ? 0 : int'(target - probe_offset);
      if (gap < 0) begin
        fail_case($sformatf("gap for offset %0d", target), "0 or more", $sformatf("%0d", gap));
        return;
      end
      plan = new(cfg);
      update_at = 0;
      test_at = 0;
      start_at = 0;
      changed_at = 0;
      done_seen = 0;

      // Fresh repair register and run setup
      command(CMD_CLEAR);
      write_reg(seq_reg(0, RUN_CFG), cfg.run_cfg_word() | RUN_ANALYSIS | RUN_APPLY_END);
      write_reg(seq_reg(0, RING_DATA_LO), resource[31:0]);
      write_reg(seq_reg(0, RING_DATA_HI), resource[63:32]);
      cmb_tb_pkg::clear_pin_log();

      // Ring write, then the run start gap cycles behind it. Apply at end
      // loads the register in the ctrl_done cycle, so we watch the pins for a
      // change only up to the cycle before it.
      fork
        cmb_tb_top.u_apb.write_pair(seq_reg(0, RING_CTRL), {22'b0, 1'b1, 1'b1, 1'b0, 3'd5, 4'd4},
                                    SCHED_CTRL, {19'b0, 5'b00001, 8'h05}, gap, ring_error,
                                    start_error);
        for (int k = 0; k < 200000 && !done_seen; k++) begin
          @(negedge cmb_tb_top.clk);
          if (release_ring_cmd == 2'd3 && release_ring_reg == 3'd5 && update_at == 0)
            update_at = cmb_tb_pkg::cycle;
          if (release_collar_test[4] && test_at == 0) test_at = cmb_tb_pkg::cycle;
          if (release_run_start && start_at == 0) begin
            start_at = cmb_tb_pkg::cycle;
            at_start = release_repair4;
          end
          if (start_at != 0 && release_done) done_seen = 1;
          else if (start_at != 0 && release_repair4 != at_start && changed_at == 0) begin
            changed_at = cmb_tb_pkg::cycle;
            changed_to = release_repair4;
          end
        end
      join
      release_wait_idle(status);
      read_reg(seq_reg(0, RING_CTRL), ring_ctrl);
      if (ring_error || start_error || update_at == 0 || test_at == 0 || start_at == 0
          || !done_seen) begin
        fail_case($sformatf("ring write and run start %0d cycles apart", gap),
                  "both accepted, RESOURCE update, run start and end seen",
                  $sformatf("write error %0d, start error %0d, update %0d, in test %0d, run_start %0d, done %0d",
                            ring_error, start_error, update_at, test_at, start_at, done_seen));
        return;
      end
      offset = longint'(test_at) - longint'(update_at);
      label = $sformatf("offset %0d", offset);
      if (point == 0) probe_offset = offset;
      else if (offset != target)
        fail_case($sformatf("offset at gap %0d", gap), $sformatf("%0d", target),
                  $sformatf("%0d", offset));

      // The model takes the write only if the collar was out of test at the update
      dropped = offset <= 0;
      if (!dropped) repair.resource_write(4, value);
      covered = release_covers_row(repair.registers[4], 100);
      check({label, ": repair register 4 at run_start"}, at_start, repair.registers[4]);
      if (changed_at != 0)
        fail_case({label, ": repair register 4 in the run"}, $sformatf("'h%0h until ctrl_done", at_start),
                  $sformatf("'h%0h from cycle %0d", changed_to, changed_at));
      check_run(plan, RUN_ANALYSIS | RUN_APPLY_END, status);
      check({label, ": RING_CTRL error and busy"}, ring_ctrl[17:16], {dropped, 1'b0});
      check({label, ": collar 4 failed"}, models[0].collars[4].fail, !covered);
      check_repair_registers(label, 24'h00_0010);
      check_collar_repair(label, 0, 16'h0010);
      $display("RESULT ring write at start: gap %0d, update %0d, run_start %0d, in test from %0d, offset %0d, RING_CTRL 0x%08h, collar 4 %s, repair register 4 0x%011h",
               gap, update_at, start_at, test_at, offset, ring_ctrl,
               models[0].collars[4].fail ? "failed" : "passed", release_repair4);

      // Rerun on the repair that the run left
      covered = release_covers_row(repair.registers[4], 100);
      repair_run(cfg, 0, plan);
      check({label, ": collar 4 failed in the rerun"}, models[0].collars[4].fail, !covered);
      $display("RESULT ring write at start: offset %0d, rerun %s", offset,
               models[0].collars[4].fail ? "failed" : "passed");

      if (dropped) seen_dropped = 1;
      else seen_landed = 1;
      if (offset == 1) seen_next = 1;
    end

    check_true("a write dropped at a run's start", seen_dropped);
    check_true("a write landed before a run's start", seen_landed);
    check_true("collar in test from the cycle after the update", seen_next);
  endtask

  // A run with no pass started while the walk of an aborted run still goes
  // on. Group 2 collar 0 runs (w0), (r0) with analysis on five stuck cells
  // that no order covers, so the walk takes all 25 cycles. The abort reaches
  // the sequencer in its pass_end cycle or one cycle later, and COLLAR_EN = 0
  // and the next start follow the end of the run as closely as APB allows.
  // Only the abort in the pass_end cycle puts that start far enough inside
  // the walk for a late ctrl_done to show at the pins.
  task automatic test_release_restart_in_walk();
    run_config cfg = new(2, 2);
    element_t program_elements[$];
    run_plan plan;
    bit [7:0] ones[cmb_ref_sched_pkg::MEMORIES];
    bit [31:0] start_word = {19'b0, 5'b00100, 8'h05};
    bit [31:0] status;
    bit error;
    bit second_error;

    foreach (ones[i]) ones[i] = 8'd1;
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0}));
    set_program(cfg, program_elements);
    cfg.collar_en = 1;
    cfg.analysis = 1;
    check("RUN_CFG of the aborted runs", cfg.run_cfg_word(), 32'h082);
    plan = new(cfg);

    for (int offset = 0; offset <= 1; offset++) begin
      string what = $sformatf("abort at pass_end + %0d", offset);
      longint abort_write;
      longint pass_end;
      longint restart_write;
      // S = W + 4 and pass_end = S + end_cycle + 1. The abort write reaches
      // the register port in A = W + 6 + gap and the sequencer in A + 1.
      int gap = int'(plan.passes[0].end_cycle) + offset - 2;

      configure(cfg);
      sched_ctrl_setups.delete();
      power_open({what, ", aborted run"}, ones, 16'hFFFF);
      cmb_tb_top.u_apb.write_pair(SCHED_CTRL, start_word, SCHED_CTRL, 32'h0000_0002, gap, error,
                                  second_error);
      check({what, ": start and abort writes, errors"}, {error, second_error}, 2'b00);
      while (cmb_tb_top.bist_done !== 1'b1) @(negedge cmb_tb_top.clk);
      if (sched_ctrl_setups.size() != 2) begin
        fail_case({what, ": SCHED_CTRL setup phases of the aborted run"}, "2",
                  $sformatf("%0d", sched_ctrl_setups.size()));
        return;
      end
      abort_write = sched_ctrl_setups[1] + 2;
      pass_end = sched_ctrl_setups[0] + 2 + 4 + plan.passes[0].end_cycle + 1;

      // COLLAR_EN = 0 and the next start, back to back
      sched_ctrl_setups.delete();
      cmb_tb_top.u_apb.write_pair(seq_reg(2, COLLAR_EN), 32'h0, SCHED_CTRL, start_word, 0, error,
                                  second_error);
      check({what, ": COLLAR_EN and start writes, errors"}, {error, second_error}, 2'b00);
      cmb_tb_top.u_power.close();
      check({what, ": abort at the sequencer, cycles after pass_end"}, abort_write + 1 - pass_end,
            offset);
      check({what, ": end of the aborted run, cycles after the abort write"},
            cmb_tb_top.u_power.done_rise - abort_write,
            1 + 5 + cmb_ref_sched_pkg::group_latency(2) + cmb_ref_sched_pkg::END_AFTER_DONE);
      if (sched_ctrl_setups.size() != 1) begin
        fail_case({what, ": SCHED_CTRL setup phases of the run with no pass"}, "1",
                  $sformatf("%0d", sched_ctrl_setups.size()));
        return;
      end
      restart_write = sched_ctrl_setups[0] + 2;
      power_open({what, ", run with no pass"}, ones, 16'hFFFF);
      while (cmb_tb_top.u_power.done_rise < 0) @(negedge cmb_tb_top.clk);
      cmb_tb_top.wait_cycles(4);
      cmb_tb_top.u_power.close();
      $display("RESULT restart in walk, %s: pass_end %0d, abort write %0d, next start write %0d (pass_end + %0d), bist_done %0d after it",
               what, pass_end, abort_write, restart_write, restart_write - pass_end,
               cmb_tb_top.u_power.done_rise - restart_write);

      // S = W + 4, D = S + 2 and the run ends in D + 2
      check({what, ": end of the run with no pass, cycles after its start write"},
            cmb_tb_top.u_power.done_rise - restart_write,
            cmb_ref_sched_pkg::FIRST_DECISION + 1 + 2 + cmb_ref_sched_pkg::END_AFTER_DONE);
      read_reg(SCHED_STATUS, status);
      check({what, ": SCHED_STATUS of the run with no pass"}, status & 32'h1F1F_1F0F,
            32'h0000_0402);
      read_reg(seq_reg(2, SEQ_STATUS), status);
      check({what, ": SEQ_STATUS[3:0] of the run with no pass"}, status[3:0], 4'b0010);
      cmb_tb_top.wait_cycles(100);
    end
  endtask

  `CMB_LISTED_TEST("release_abort_in_walk", begin repair.power_on(); test_release_abort_in_walk(); end)
  `CMB_LISTED_TEST("release_ring_write_into_run", begin repair.power_on(); test_release_ring_write_into_run(); end)
  `CMB_LISTED_TEST("release_resume_ring_write", begin repair.power_on(); test_release_resume_ring_write(); end)
  `CMB_LISTED_TEST("release_ring_write_into_store", begin repair.power_on(); test_release_ring_write_into_store(); end)
  `CMB_LISTED_TEST("release_abort_at_pass_end", begin repair.power_on(); test_release_abort_at_pass_end(); end)
  `CMB_LISTED_TEST("release_ring_write_at_start", begin repair.power_on(); test_release_ring_write_at_start(); end)
  `CMB_LISTED_TEST("release_restart_in_walk", begin repair.power_on(); test_release_restart_in_walk(); end)
