// Release review cases, included in cmb_tb_tests

  // Group 0 sequencer's controller port
  wire release_pass_end = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.pass_end;
  wire release_abort = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.ctrl_abort;
  wire release_done = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.ctrl_done;
  wire release_busy = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.ctrl_busy;
  wire [15:0] release_active = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.collar_active;
  wire [1:0] release_ring_cmd = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.ring_cmd;
  wire [2:0] release_ring_reg = cmb_tb_top.u_dut.g_group[0].u_group.u_sequencer.ring_reg;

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

  `CMB_LISTED_TEST("release_abort_in_walk", begin repair.power_on(); test_release_abort_in_walk(); end)
  `CMB_LISTED_TEST("release_ring_write_into_run", begin repair.power_on(); test_release_ring_write_into_run(); end)
  `CMB_LISTED_TEST("release_resume_ring_write", begin repair.power_on(); test_release_resume_ring_write(); end)
  `CMB_LISTED_TEST("release_ring_write_into_store", begin repair.power_on(); test_release_ring_write_into_store(); end)
