// Diagnosis capture tests, included in cmb_tb_tests

  // Datalog and syndrome registers
  localparam bit [11:0] DLOG_PUSHED = 12'h828;
  localparam bit [11:0] DLOG_DROPPED = 12'h82C;
  localparam bit [11:0] DLOG_DROP_MASK = 12'h834;
  localparam bit [11:0] RESUME_CFG = 12'h840;
  localparam bit [11:0] RESUME_CYCLE_LO = 12'h844;
  localparam bit [11:0] RESUME_CYCLE_HI = 12'h848;
  localparam bit [11:0] SYN_BASE = 12'hA00;
  localparam bit [11:0] SYN_STATUS = 12'hA80;
  localparam bit [11:0] SYN_OVERFLOW = 12'hA84;
  localparam bit [11:0] SYN_OUTSIDE = 12'hA88;
  localparam bit [11:0] SYN_RANGE = 12'hA8C;
  localparam bit [31:0] SYN_RANGE_RESET = 32'hFFFF_0000;

  // Pop cycles
  // A pop takes effect when the datalog page answers, two cycles before
  // pready because the arbiter and the APB slave each add a register.
  // Refused pops change nothing.
  wire [3:0] apb_window = cmb_tb_top.paddr[15:12];

  always @(negedge cmb_tb_top.clk)
    if (cmb_tb_top.psel && cmb_tb_top.penable && cmb_tb_top.pready === 1'b1
        && cmb_tb_top.pwrite && cmb_tb_top.pslverr !== 1'b1
        && cmb_tb_top.paddr[11:0] == DLOG_POP && apb_window >= 1 && apb_window <= GROUPS)
      models[apb_window-1].capture.add_pop(cmb_tb_pkg::cycle - 2);

  task automatic configure_capture(run_config cfg);
    int g = cfg.group;
    write_reg(seq_reg(g, RESUME_CFG), {23'b0, cfg.suppress, 3'b0, 5'(cfg.resume_collar)});
    write_reg(seq_reg(g, RESUME_CYCLE_LO), cfg.resume_cycle[31:0]);
    write_reg(seq_reg(g, RESUME_CYCLE_HI), {30'b0, cfg.resume_cycle[33:32]});
    write_reg(seq_reg(g, SYN_RANGE), cfg.syn_range);
  endtask

  // Stall cycles before the first group of a pass other than the first
  longint unsigned boundary_stalls;

  // A log drained through the TAP has no pop cycles at the ports, so its
  // stalls are taken from the pins instead of predicted from the pops
  bit log_untimed = 0;

  // APB setup phases, so a TAP-only test can show that APB stayed idle
  int unsigned apb_setups = 0;

  always @(posedge cmb_tb_top.clk)
    if (cmb_tb_top.psel === 1'b1 && cmb_tb_top.penable !== 1'b1) apb_setups++;

  // Issue schedule with credit stalls
  // Walks the plan against the pin log of a logging run like the scoreboard,
  // but predicts every stall from the credit rule and the pops the test made,
  // and feeds each compared read to the capture model at its issue cycle.
  function automatic void check_capture_stream(run_plan plan, data_table table_);
    int g = plan.cfg.group;
    capture_model cap = models[g].capture;
    int next[cmb_tb_pkg::CMB_COLLARS_MAX];
    int loggable_ops[$];
    longint unsigned issue = plan.passes.size() != 0 ? plan.passes[0].begin_cycle + 3 : 0;
    longint signed offset = 0;
    bit aligned = 0;
    string where = $sformatf("logging stream of group %0d", g);

    if (!has_diagnosis(plan.program_elements)) return;
    if (!use_apb && !log_untimed) begin
      fail_case(where, "pops made through APB", "register access through the TAP");
      return;
    end
    cap.start_run(plan);
    boundary_stalls = 0;
    foreach (plan.program_elements[e]) loggable_ops.push_back(loggable_count(plan.program_elements[e]));
    foreach (next[c]) next[c] = 0;

    foreach (plan.passes[p]) begin
      pass_t pass = plan.passes[p];
      int mem_type = pass.mem_type;
      word_t all = width_mask(type_shape(mem_type).width);
      longint unsigned test_cycle = 0;
      longint unsigned last_op = 0;
      longint unsigned last_slot = 0;
      longint unsigned pass_end;
      bit first_group = 1;

      cap.start_pass();
      foreach (pass.slots[k]) begin
        slot_t s = pass.slots[k];
        pin_expect_t x;
        int n;
        if (s.pause) begin
          issue += s.count;
          last_slot = issue - 1;
          test_cycle += s.count;
          continue;
        end
        x = pin_expect(table_, plan.cfg, mem_type, s);
        n = s.operation == 0 ? loggable_ops[s.element] : 0;
        for (int c = 0; c < collar_count(g); c++) begin
          int inst = instance_of(g, c);
          cmb_tb_pkg::pin_op_t op;
          word_t bits = '0;
          if (!pass.active[c]) continue;
          if (next[c] >= cmb_tb_pkg::pin_log[inst].size()) begin
            fail_case(where, $sformatf("instance %0d e%0d o%0d n%0d addr 'h%0h at cycle %0d",
                                       inst, s.element, s.operation, s.repeat_index, x.addr,
                                       longint'(issue) + offset + 1), "no operation");
            return;
          end
          op = cmb_tb_pkg::pin_log[inst][next[c]];
          next[c]++;
          if (!aligned) begin
            offset = longint'(op.cycle) - 1 - longint'(issue);
            aligned = 1;
          end
          if (n > 0) begin
            longint unsigned nominal = longint'(issue) + offset;
            longint unsigned granted;
            if (log_untimed) begin
              granted = op.cycle > nominal + 1 ? op.cycle - 1 : nominal;
              cap.stalls += granted - nominal;
            end else begin
              granted = cap.group_issue(nominal, n);
            end
            if (granted == 0) begin
              fail_case(where, "no pop can end the stall", $sformatf("stall from cycle %0d", nominal));
              return;
            end
            issue += granted - nominal;
            if (first_group && p > 0) boundary_stalls += granted - nominal;
            first_group = 0;
            n = 0;
          end
          if (op.cycle != longint'(issue) + offset + 1 || !cmb_scoreboard::op_matches(op, x)) begin
            fail_case(where, $sformatf("instance %0d %s at cycle %0d", inst,
                                       cmb_scoreboard::expect_text(s, x),
                                       longint'(issue) + offset + 1),
                      cmb_scoreboard::pin_text(op));
            return;
          end
          if (s.compare) begin
            bits = cmb_scoreboard::observed_fail_bits(op, x, type_shape(mem_type).width) & all;
            cap.read_result(s, mem_type, c, longint'(issue) + offset, test_cycle, x.addr, bits);
          end
        end
        last_op = issue;
        last_slot = issue;
        issue++;
        test_cycle++;
      end

      // Next pass starts the cycle after this one's last fail return register
      pass_end = last_op + 4 + latency(mem_type);
      if (last_slot > pass_end) pass_end = last_slot;
      issue = pass_end + 4;
    end
    // Without pops the credit model sees a full buffer, which is no error here
    if (cap.model_error && !log_untimed) fail_case(where, "a consistent model", cap.model_error_text);
    $display("logging stream of group %0d: %0d records predicted, %0d kept, %0d dropped, %0d stall cycles, %0d pops",
             g, cap.all.size(), cap.kept.size(), cap.dropped, cap.stalls, cap.pops.size());
  endfunction

  // Datalog counts after a run, with every popped record taken off the buffer
  task automatic check_log_counts(int g);
    capture_model cap = models[g].capture;
    int held = cap.kept.size() - (log_untimed ? logged[g].size() : cap.pops.size());
    check_reg($sformatf("DLOG_STATUS group %0d", g), seq_reg(g, DLOG_STATUS), cap.status_word(held));
    check_reg($sformatf("DLOG_PUSHED group %0d", g), seq_reg(g, DLOG_PUSHED), cap.kept.size());
    check_reg($sformatf("DLOG_DROPPED group %0d", g), seq_reg(g, DLOG_DROPPED),
              saturate32(cap.dropped));
    check_reg($sformatf("DLOG_STALLS group %0d", g), seq_reg(g, DLOG_STALLS), saturate32(cap.stalls));
    check_reg($sformatf("DLOG_DROP_MASK group %0d", g), seq_reg(g, DLOG_DROP_MASK), cap.drop_mask);
  endtask

  task automatic check_syndromes(int g);
    capture_model cap = models[g].capture;
    for (int k = 0; k < SYNDROME_ENTRIES; k++) begin
      bit [63:0] syndrome = cap.syn_word(k);
      check_reg($sformatf("SYN_LOW[%0d] group %0d", k, g), seq_reg(g, SYN_BASE + 16 * k), syndrome[31:0]);
      check_reg($sformatf("SYN_HIGH[%0d] group %0d", k, g), seq_reg(g, SYN_BASE + 16 * k + 4),
                syndrome[63:32]);
      check_reg($sformatf("SYN_KEY[%0d] group %0d", k, g), seq_reg(g, SYN_BASE + 16 * k + 8),
                cap.syn_key_word(k));
    end
    check_reg($sformatf("SYN_STATUS group %0d", g), seq_reg(g, SYN_STATUS), cap.syn_status_word());
    check_reg($sformatf("SYN_OVERFLOW group %0d", g), seq_reg(g, SYN_OVERFLOW),
              saturate32(cap.overflow_count));
    check_reg($sformatf("SYN_OUTSIDE group %0d", g), seq_reg(g, SYN_OUTSIDE),
              saturate32(cap.outside_count));
  endtask

  // Run control with pops chosen by the test
  task automatic start_logging(run_config cfg, output run_plan plan);
    int g = cfg.group;
    plan = new(cfg);
    configure(cfg);
    seed_signatures(cfg);
    logged[g].delete();
    models[g].capture.pops.delete();
    cmb_tb_pkg::clear_pin_log();
    write_reg(SCHED_CTRL, {19'b0, 5'(1 << g), 8'h05});
  endtask

  task automatic pop_records(int g, int count);
    repeat (count) begin
      bit [DLOG_WORDS*32-1:0] record;
      for (int w = 0; w < DLOG_WORDS; w++) read_reg(seq_reg(g, DLOG_HEAD0 + 4 * w), record[32*w+:32]);
      write_reg(seq_reg(g, DLOG_POP), 32'h0);
      logged[g].push_back(record);
    end
  endtask

  task automatic wait_log_status(int g, int bit_index, int limit_cycles);
    bit [31:0] status;
    int waited = 0;
    do begin
      read_reg(seq_reg(g, DLOG_STATUS), status);
      if (status[bit_index]) return;
      cmb_tb_top.wait_cycles(20);
      waited += 20;
    end while (waited < limit_cycles);
    fail_case($sformatf("DLOG_STATUS[%0d] group %0d", bit_index, g), "set", "still clear");
  endtask

  task automatic finish_logging(run_plan plan);
    int g = plan.cfg.group;
    bit [31:0] status;
    int polls = 0;
    do begin
      cmb_tb_top.wait_cycles(500);
      read_reg(SCHED_STATUS, status);
      drain_datalog(g);
      polls++;
    end while (!status[1] && polls < 10000);
    if (!status[1]) fail_case("run end", "done", "still running");
    drain_datalog(g);
    check_group(plan, 1);
  endtask

  // Tests

  // Stuck-at-1 cells on the last address of two elements, types A and F
  task automatic test_last_address();
    run_config cfgs[$];
    run_plan plans[$];
    element_t program_elements[$];
    int groups[2] = '{0, 3};
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0, OP_W1}));
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0}));
    program_elements[1].diagnosis = 1;
    program_elements[3].diagnosis = 1;
    foreach (groups[k]) begin
      run_config cfg = single_collar(groups[k], 0, 2);
      set_program(cfg, program_elements);
      cfgs.push_back(cfg);
    end
    cmb_tb_pkg::load_fault_file("dv/tests/cases/last_address.flt");
    run_groups(cfgs, 1, 1, plans);
    foreach (plans[k]) begin
      int g = plans[k].cfg.group;
      int t = collar_type(g, 0);
      shape_t shape = type_shape(t);
      capture_model cap = models[g].capture;
      int unsigned last = phys_to_log(t, (1 << shape.bank_bits) - 1, (1 << shape.row_bits) - 1,
                                      (1 << shape.col_bits) - 1);
      check($sformatf("group %0d records", g), cap.all.size(), 2);
      foreach (cap.all[r])
        check($sformatf("group %0d record %0d address", g, r), cap.all[r].laddr, last);
      if (cap.all.size() == 2) begin
        check($sformatf("group %0d first record element", g), cap.all[0].element, 1);
        check($sformatf("group %0d last record on the pass's last slot", g), cap.all[1].test_cycle,
              plans[k].passes[0].slot_count - 1);
      end
    end
  endtask

  // Both reads of element 1 fail at every address, so the buffer fills in
  // mid-element and the test frees it a few records at a time
  task automatic test_stall_mid_element();
    run_config cfg = single_collar(0, 8, 2);
    run_plan plan;
    element_t program_elements[$];
    bit [31:0] data;
    int g = 0;
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R1, OP_W1, OP_R0}));
    program_elements[1].diagnosis = 1;
    set_program(cfg, program_elements);
    start_logging(cfg, plan);

    wait_log_status(g, 9, 20000);
    cmb_tb_top.wait_cycles(40);
    read_reg(seq_reg(g, SEQ_STATUS), data);
    check("SEQ_STATUS.stalled with a full buffer", data[8], 1);
    read_reg(seq_reg(g, DLOG_STATUS), data);
    check("DLOG_STATUS with a full buffer", data[9:0], {1'b1, 1'b0, 3'b0, 5'(datalog_depth(g))});

    // One pop leaves one credit, less than the group's two
    pop_records(g, 1);
    cmb_tb_top.wait_cycles(60);
    read_reg(seq_reg(g, SEQ_STATUS), data);
    check("SEQ_STATUS.stalled after one pop", data[8], 1);
    read_reg(seq_reg(g, DLOG_STATUS), data);
    check("DLOG_STATUS after one pop", data[4:0], datalog_depth(g) - 1);
    pop_records(g, 1);
    for (int round = 0; round < 24; round++) begin
      cmb_tb_top.wait_cycles(13 + 7 * (round % 5));
      pop_records(g, 1 + round % 3);
    end
    finish_logging(plan);
    check_true("stalls predicted", models[g].capture.stalls > 0);
    $display("RESULT stall test: %0d stall cycles over %0d records",
             models[g].capture.stalls, models[g].capture.kept.size());
  endtask

  // The last 18 words of collar 8 fail once each, so the buffer is still
  // full when the pass of collar 9 starts. The program is one element that
  // writes and reads each word, so the pass's first group needs credits.
  task automatic test_stall_pass_boundary();
    run_config cfg = new(0, 2);
    run_plan plan;
    element_t program_elements[$];
    bit [31:0] data;
    int g = 0;
    for (int row = 494; row < 512; row++) cmb_tb_pkg::add_fault_text($sformatf("8 saf 0 %0d 5 1", row));
    cfg.collar_en = 16'h0300;
    program_elements.push_back(element('{OP_W0, OP_R0, OP_W1, OP_R1}));
    program_elements[0].diagnosis = 1;
    set_program(cfg, program_elements);
    start_logging(cfg, plan);

    // Pass of collar 8 stalls before its last address
    wait_log_status(g, 4, 20000);
    cmb_tb_top.wait_cycles(200);
    read_reg(seq_reg(g, SEQ_STATUS), data);
    check("SEQ_STATUS.stalled before the last address", data[8], 1);
    pop_records(g, 1);
    cmb_tb_top.wait_cycles(300);
    read_reg(seq_reg(g, SEQ_STATUS), data);
    check("SEQ_STATUS.stalled at the start of the next pass", data[8], 1);
    for (int round = 0; round < 6; round++) begin
      cmb_tb_top.wait_cycles(31 + 11 * round);
      pop_records(g, 1);
    end
    finish_logging(plan);
    check_true("stall at the pass boundary", boundary_stalls > 0);
    $display("RESULT pass boundary: %0d stall cycles in all, %0d before the first group of the second pass",
             models[g].capture.stalls, boundary_stalls);
  endtask

  // Drop policy with pops in mid-pass, then a resume run from the last
  // record held
  task automatic test_drop_resume();
    run_config cfg = single_collar(0, 8, 1);
    run_plan plan;
    datalog_record_t full_log[$];
    bit [DLOG_WORDS*32-1:0] first_run[$];
    bit [DLOG_WORDS*32-1:0] joined[$];
    bit [31:0] data;
    longint unsigned resume_from;
    int g = 0;
    cfg.pause[0] = 64;
    cfg.drop = 1;
    cmb_tb_pkg::load_fault_file("dv/tests/cases/drop_resume.flt");
    start_logging(cfg, plan);
    wait_log_status(g, 10, 40000);
    pop_records(g, 4);
    finish_logging(plan);
    check_syndromes(g);
    read_reg(seq_reg(g, SEQ_STATUS), data);
    check("SEQ_STATUS.log_overflow", data[6], 1);
    full_log = models[g].capture.all;
    first_run = logged[g];
    check_true("records dropped", models[g].capture.dropped > 0);
    check("records predicted", full_log.size(), 28);
    if (first_run.size() == 0) begin
      fail_case("records of the original run", "some", "none");
      return;
    end

    // Resume from the test cycle of the last record held
    resume_from = {first_run[$][65:64], first_run[$][31:0]};
    cfg.resume = 1;
    cfg.resume_collar = 8;
    cfg.suppress = 1;
    cfg.resume_cycle = resume_from;
    start_logging(cfg, plan);
    finish_logging(plan);
    check_syndromes(g);
    check("resume run drops", models[g].capture.dropped, 0);
    read_reg(seq_reg(g, DLOG_STATUS), data);
    check("DLOG_STATUS.repair_changed", data[12], 0);

    joined = first_run;
    foreach (logged[g][k]) joined.push_back(logged[g][k]);
    check("records of both runs", joined.size(), full_log.size());
    foreach (full_log[k]) begin
      if (k >= joined.size()) break;
      if (joined[k] !== record_bits(full_log[k]))
        fail_case($sformatf("joined record %0d", k), $sformatf("'h%0h", record_bits(full_log[k])),
                  $sformatf("'h%0h", joined[k]));
    end
    $display("RESULT drop and resume: %0d records, %0d from the original run, %0d from the resume run",
             full_log.size(), first_run.size(), logged[g].size());
  endtask

  // Bitmap mode on one collar of every type
  task automatic test_bitmap();
    run_config cfgs[$];
    run_plan plans[$];
    element_t program_elements[$];
    collar_mask_t collars[3] = '{18'h0111, 18'h1_0101, 18'h0111};
    int groups[3] = '{0, 2, 3};
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0}));
    program_elements[1].diagnosis = 1;
    foreach (groups[k]) begin
      run_config cfg = new(groups[k], 2);
      cfg.collar_en = collars[k];
      cfg.bitmap = 1;
      set_program(cfg, program_elements);
      cfgs.push_back(cfg);
    end
    cmb_tb_pkg::load_fault_file("dv/tests/cases/bitmap.flt");
    run_groups(cfgs, 1, 1, plans);
    foreach (plans[k]) begin
      int g = plans[k].cfg.group;
      capture_model cap = models[g].capture;
      check_syndromes(g);
      foreach (cap.all[r]) begin
        int t = collar_type(g, cap.all[r].collar);
        int bank, row, col;
        log_to_phys(t, cap.all[r].laddr, bank, row, col);
        check($sformatf("group %0d record %0d bitmap coordinate", g, r), cap.all[r].addr,
              bitmap_coordinate(bank, row, col));
        $display("bitmap group %0d collar %0d type %s: logical 'h%0h at bank %0d row %0d column %0d",
                 g, cap.all[r].collar, type_shape(t).name, cap.all[r].laddr, bank, row, col);
      end
      check($sformatf("group %0d records", g), cap.all.size(), $countones(collars[k]));
    end
  endtask

  // Broken bit line on type B, its syndromes collected over ranges that
  // are halved until no piece overflows
  task automatic test_syndrome_range();
    run_config cfg;
    run_plan plan;
    element_t program_elements[$];
    int unsigned ranges[$];
    bit [2:0] collected[int unsigned];
    int failing_words[$];
    int runs = 0;
    int g = 0;
    int collar = 4;
    int line = 77;
    int first_row = 992;

    for (int row = first_row; row < 1024; row++)
      cmb_tb_pkg::add_fault_text($sformatf("%0d saf 0 %0d %0d 1", collar, row, line));
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0, OP_R0}));
    program_elements.push_back(element('{OP_R0}));
    program_elements[1].diagnosis = 1;

    ranges.push_back(32'h0FFF_0000);
    while (ranges.size() != 0 && runs < 40) begin
      bit [31:0] range = ranges.pop_front();
      bit [31:0] status;
      capture_model cap;
      cfg = single_collar(g, collar, 2);
      set_program(cfg, program_elements);
      cfg.drop = 1;
      cfg.syn_range = range;
      run_one(cfg, 1, plan);
      check_syndromes(g);
      runs++;
      cap = models[g].capture;
      read_reg(seq_reg(g, SYN_STATUS), status);
      $display("syndrome range 'h%03h to 'h%03h: %0d entries, overflow %0d, outside %0d", range[15:0],
               range[31:16], status[3:0], status[8], cap.outside_count);
      if (status[8]) begin
        int unsigned low = range[15:0];
        int unsigned high = range[31:16];
        int unsigned middle = low + (high - low) / 2;
        check_true("overflowing range can be split", high > low);
        if (high <= low) break;
        ranges.push_back({16'(middle), 16'(low)});
        ranges.push_back({16'(high), 16'(middle + 1)});
        continue;
      end
      foreach (cap.entries[k]) begin
        if (collected.exists(cap.entries[k].addr))
          fail_case($sformatf("syndrome of 'h%0h", cap.entries[k].addr), "collected once", "twice");
        collected[cap.entries[k].addr] = cap.entries[k].syndrome[2:0];
      end
    end
    check_true("ranges exhausted", ranges.size() == 0);

    // Every word on the broken segment has syndrome 3'b111
    for (int row = first_row; row < 1024; row++) begin
      int col = line % 4;
      int unsigned addr = phys_to_log(1, 0, row, col);
      if (!collected.exists(addr)) fail_case($sformatf("syndrome of 'h%0h", addr), "collected", "missing");
      else check($sformatf("syndrome of 'h%0h", addr), collected[addr], 3'b111);
    end
    check("syndromes collected", collected.num(), 1024 - first_row);
    $display("RESULT syndrome ranges: %0d runs, %0d words with their syndromes", runs, collected.num());
  endtask

  // More than 64 compared reads, with and without a failing read past 63
  task automatic test_syndrome_truncation();
    run_config cfg;
    run_plan plan;
    element_t program_elements[$];
    int g = 0;
    cmb_tb_pkg::add_fault_text("8 saf 0 100 3 1");
    for (int pass_reads = 0; pass_reads < 2; pass_reads++) begin
      program_elements.delete();
      program_elements.push_back(element('{OP_W0}));
      for (int e = 0; e < 8; e++)
        program_elements.push_back(element('{OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0}));
      if (pass_reads == 0) program_elements.push_back(element('{OP_R0, OP_R0}));
      else program_elements.push_back(element('{OP_W1, OP_R1, OP_R1}));
      foreach (program_elements[e]) if (e > 0) program_elements[e].diagnosis = 1;
      cfg = single_collar(g, 8, 2);
      set_program(cfg, program_elements);
      run_one(cfg, 1, plan);
      check_syndromes(g);
      check($sformatf("SYN_STATUS[10], run %0d", pass_reads), models[g].capture.late_fail,
            pass_reads == 0);
      check($sformatf("SYN_STATUS[9], run %0d", pass_reads), models[g].capture.many_reads, 1);
      check($sformatf("syndrome entry, run %0d", pass_reads), models[g].capture.syn_word(0), '1);
    end
  endtask

  // The diagnosis sequence on two type C collars with four faulty cells,
  // and every register access through the TAP. The TAP drains the buffer
  // far slower than the cells fail, so the run stalls on the credits that
  // its pops return. The records, their order and the counts come from the
  // model, the stalls from the pins.
  task automatic test_tap_drain();
    run_config cfg = new(0, 1);
    run_plan plan;
    capture_model cap;
    int unsigned apb_before;
    int g = 0;
    cfg.collar_en = 16'h0300;
    cfg.pause[0] = 64;
    cmb_tb_pkg::load_fault_file("dv/tests/cases/tap_drain.flt");
    use_apb = 0;
    log_untimed = 1;
    apb_before = apb_setups;
    start_logging(cfg, plan);
    finish_logging(plan);
    check("APB setup phases during the run and drain", apb_setups - apb_before, 0);
    cap = models[g].capture;
    check_true("at least five records predicted", cap.kept.size() >= 5);
    check_true("more records than the buffer holds", cap.kept.size() > datalog_depth(g));
    check_true("the run stalled at the pins", cap.stalls > 0);
    check("records drained through the TAP", logged[g].size(), cap.kept.size());
    $display("RESULT TAP drain: %0d records read through the TAP, %0d stall cycles at the pins",
             logged[g].size(), cap.stalls);
    log_untimed = 0;
    use_apb = 1;
  endtask

  // Fault-free logging run with 8-read elements on the deepest type of each
  // group, which in group 2 is type H of collar 16
  task automatic test_no_stall();
    run_config cfgs[$];
    run_plan plans[$];
    element_t program_elements[$];
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0}));
    program_elements[1].diagnosis = 1;
    for (int g = 0; g < GROUPS; g++) begin
      run_config cfg = single_collar(g, g == 2 ? 16 : 0, 2);
      set_program(cfg, program_elements);
      cfgs.push_back(cfg);
    end
    run_groups(cfgs, 1, 0, plans);
    for (int g = 0; g < GROUPS; g++) begin
      check_reg($sformatf("DLOG_STALLS group %0d", g), seq_reg(g, DLOG_STALLS), 0);
      check($sformatf("predicted stalls group %0d", g), models[g].capture.stalls, 0);
    end
  endtask

  // A reset alone while records are held, then an access in the first cycle
  // after the reset ends
  task automatic reset_in_log(bit power_on, bit pop_first);
    run_config cfg = single_collar(0, 8, 2);
    run_plan plan;
    element_t program_elements[$];
    bit [31:0] data;
    bit error;
    int g = 0;
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R1, OP_W1, OP_R0}));
    program_elements[1].diagnosis = 1;
    set_program(cfg, program_elements);
    cfg.resume_collar = 8;
    cfg.suppress = 1;
    cfg.resume_cycle = 34'h2_0000_0123;
    cfg.syn_range = 32'h0FFF_0010;
    start_logging(cfg, plan);
    wait_log_status(g, 9, 20000);

    fork
      if (power_on) begin
        @(negedge cmb_tb_top.clk);
        cmb_tb_top.por_n = 1'b0;
        repeat (40) @(negedge cmb_tb_top.clk);
        cmb_tb_top.por_n = 1'b1;
      end else begin
        cmb_tb_top.warm_reset(40);
      end
      begin
        cmb_tb_top.wait_cycles(3);
        check("mem_test in reset", cmb_tb_top.mem_test, 0);
      end
    join
    cmb_tb_top.wait_cycles(2);
    if (pop_first) begin
      cmb_tb_top.u_apb.write(seq_reg(g, DLOG_POP), 32'h0, error);
      check("pop right after reset, error", error, 1);
    end else begin
      cmb_tb_top.u_apb.read(seq_reg(g, DLOG_HEAD0), data, error);
      check("head read right after reset, error", error, 0);
      check("head read right after reset, data", data, 0);
    end

    models[g].reset();
    for (int w = 0; w < DLOG_WORDS; w++)
      check_reg($sformatf("DLOG_HEAD%0d after reset", w), seq_reg(g, DLOG_HEAD0 + 4 * w), 0);
    check_log_counts(g);
    check_syndromes(g);
    check_reg("RESUME_CFG after reset", seq_reg(g, RESUME_CFG), 0);
    check_reg("RESUME_CYCLE_LO after reset", seq_reg(g, RESUME_CYCLE_LO), 0);
    check_reg("RESUME_CYCLE_HI after reset", seq_reg(g, RESUME_CYCLE_HI), 0);
    check_reg("SYN_RANGE after reset", seq_reg(g, SYN_RANGE), SYN_RANGE_RESET);
    read_reg(seq_reg(g, SEQ_STATUS), data);
    check("SEQ_STATUS after reset", data & 32'hFFFF_FFDF, 0);
  endtask

  task automatic test_reset_in_log(bit power_on);
    run_config cfg = single_collar(0, 8, 2);
    run_plan plan;
    element_t program_elements[$];
    reset_in_log(power_on, 0);
    reset_in_log(power_on, 1);

    // A fresh logging run keeps nothing of the old one
    cmb_tb_pkg::add_fault_text("8 saf 0 77 4 1");
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0, OP_W1, OP_R1}));
    program_elements[1].diagnosis = 1;
    set_program(cfg, program_elements);
    run_one(cfg, 1, plan);
    check_syndromes(0);
    check("records after reset", models[0].capture.kept.size(), 1);
  endtask

  // Access rules of the datalog and syndrome windows
  task automatic expect_error(bit write, bit [15:0] addr, bit [31:0] wdata, string what);
    bit [31:0] data;
    bit error;
    access(write, addr, wdata, data, error);
    check($sformatf("%s 0x%04h, error", what, addr), error, 1);
    if (!write) check($sformatf("%s 0x%04h, data", what, addr), data, 0);
  endtask

  task automatic test_register_rules();
    bit [11:0] read_only[$];
    bit [11:0] unlisted[$] = '{12'h838, 12'h83C, 12'h84C, 12'h850, 12'h900, 12'h9FC, 12'hA90,
                               12'hA94, 12'hAC0, 12'hAFC};
    bit [11:0] locked[$] = '{RESUME_CFG, RESUME_CYCLE_LO, RESUME_CYCLE_HI, SYN_RANGE};
    int groups[3] = '{0, 2, 3};
    int running[2] = '{0, 3};
    bit [31:0] status;
    for (int w = 0; w < DLOG_WORDS; w++) read_only.push_back(DLOG_HEAD0 + 4 * w);
    read_only.push_back(DLOG_STATUS);
    read_only.push_back(DLOG_PUSHED);
    read_only.push_back(DLOG_DROPPED);
    read_only.push_back(DLOG_STALLS);
    read_only.push_back(DLOG_DROP_MASK);
    for (int k = 0; k < SYNDROME_ENTRIES; k += 7)
      for (int w = 0; w < 4; w++) read_only.push_back(SYN_BASE + 16 * k + 4 * w);
    read_only.push_back(SYN_STATUS);
    read_only.push_back(SYN_OVERFLOW);
    read_only.push_back(SYN_OUTSIDE);

    foreach (groups[k]) begin
      int g = groups[k];
      expect_error(1, seq_reg(g, DLOG_POP), 32'h0, "pop of an empty buffer");
      check_reg($sformatf("DLOG_STATUS group %0d", g), seq_reg(g, DLOG_STATUS), 32'h0000_0100);
      check_reg($sformatf("DLOG_POP read group %0d", g), seq_reg(g, DLOG_POP), 0);
      check_reg($sformatf("reserved syndrome word group %0d", g), seq_reg(g, SYN_BASE + 12), 0);
      foreach (read_only[r])
        expect_error(1, seq_reg(g, read_only[r]), 32'hFFFF_FFFF, "write to a read-only register");
      foreach (unlisted[r]) begin
        expect_error(0, seq_reg(g, unlisted[r]), 0, "read of an unlisted offset");
        expect_error(1, seq_reg(g, unlisted[r]), 32'hFFFF_FFFF, "write to an unlisted offset");
      end

      // Writable fields
      write_reg(seq_reg(g, RESUME_CFG), 32'hFFFF_FFFF);
      check_reg("RESUME_CFG fields", seq_reg(g, RESUME_CFG), 32'h0000_011F);
      write_reg(seq_reg(g, RESUME_CYCLE_LO), 32'hA5C3_0F96);
      check_reg("RESUME_CYCLE_LO", seq_reg(g, RESUME_CYCLE_LO), 32'hA5C3_0F96);
      write_reg(seq_reg(g, RESUME_CYCLE_HI), 32'hFFFF_FFFF);
      check_reg("RESUME_CYCLE_HI fields", seq_reg(g, RESUME_CYCLE_HI), 32'h3);
      write_reg(seq_reg(g, SYN_RANGE), 32'h1234_5678);
      check_reg("SYN_RANGE", seq_reg(g, SYN_RANGE), 32'h1234_5678);
      for (int r = 0; r < 5; r++) check_reg("RO registers unchanged", seq_reg(g, read_only[r]), 0);
    end

    // Locked while the scheduler runs, whichever sequencer runs
    write_reg(seq_reg(0, RUN_CFG), 32'h0);
    write_reg(seq_reg(0, COLLAR_EN), 32'h0000_0100);
    write_reg(SCHED_CTRL, 32'h0000_0105);
    foreach (locked[r])
      foreach (running[k]) expect_error(1, seq_reg(running[k], locked[r]), 32'h0, "locked write while running");
    read_reg(SCHED_STATUS, status);
    check("scheduler busy during the locked writes", status[0], 1);
    do begin
      cmb_tb_top.wait_cycles(500);
      read_reg(SCHED_STATUS, status);
    end while (!status[1]);
    foreach (running[k]) begin
      int g = running[k];
      check_reg("RESUME_CFG kept", seq_reg(g, RESUME_CFG), 32'h0000_011F);
      check_reg("RESUME_CYCLE_LO kept", seq_reg(g, RESUME_CYCLE_LO), 32'hA5C3_0F96);
      check_reg("RESUME_CYCLE_HI kept", seq_reg(g, RESUME_CYCLE_HI), 32'h3);
      check_reg("SYN_RANGE kept", seq_reg(g, SYN_RANGE), 32'h1234_5678);
    end
  endtask

  // A resume run flags a repair register written since the original run.
  // The configuration is a handle, so we hand it back set for an original run.
  task automatic resume_once(run_config cfg, bit changed, string when);
    run_plan plan;
    bit [31:0] data;
    cfg.resume = 1;
    cfg.resume_collar = cfg.collar_en == 0 ? 0 : $clog2(cfg.collar_en);
    cfg.suppress = 0;
    run_one(cfg, 1, plan);
    cfg.resume = 0;
    read_reg(seq_reg(cfg.group, DLOG_STATUS), data);
    check($sformatf("DLOG_STATUS[12] %s", when), data[12], changed);
  endtask

  // RESOURCE write and read-back against the repair model
  task automatic set_resource(int group, int collar, bit [41:0] value);
    const int resource = 5;
    group_model model = models[group];
    int r = cmb_ref_repair_pkg::repair_index(group, collar);
    bit [63:0] data;
    ring_write(group, collar, resource, {6'b0, value, 16'b0});
    model.repair.resource_write(r, value);
    ring_read(group, collar, resource, data);
    check($sformatf("RESOURCE group %0d collar %0d", group, collar), data,
          model.collars[collar].resource_word(model.repair.registers[r]));
  endtask

  // DLOG_STATUS after a run that did not log
  task automatic check_log_status(int g, string when);
    check_reg($sformatf("DLOG_STATUS group %0d %s", g, when), seq_reg(g, DLOG_STATUS),
              models[g].capture.status_word(0));
  endtask

  task automatic test_resume_after_repair();
    run_config cfg = single_collar(0, 4, 2);
    run_plan plan;
    element_t program_elements[$];
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0}));
    program_elements[1].diagnosis = 1;
    set_program(cfg, program_elements);
    cfg.drop = 1;
    cmb_tb_pkg::add_fault_text("4 saf 0 300 40 1");

    run_one(cfg, 1, plan);
    resume_once(cfg, 0, "with the repair register untouched");

    // Spare row 0 on row 5, away from the faulty row
    set_resource(0, 4, 42'h15);
    resume_once(cfg, 1, "after a RESOURCE write");
    resume_once(cfg, 1, "on a second resume");

    // A March C- start clears the flag but leaves the tracking alone
    run_one(single_collar(0, 4, 0), 1, plan);
    check_log_status(0, "after March C-");
    resume_once(cfg, 1, "after March C-");

    run_one(cfg, 1, plan);
    resume_once(cfg, 0, "after a new original run");

    set_resource(0, 4, 42'h0);
    cmb_tb_top.warm_reset(20);
    cmb_tb_top.wait_cycles(4);
    models[0].reset();
    resume_once(cfg, 0, "after a warm reset");
  endtask

  // RUN_CFG[5] with March C-, which has no diagnosis element, is an ordinary
  // run of every enabled collar. The resume collar 4 carries a RESOURCE write,
  // so the resumes around it show DLOG_STATUS[12] set.
  task automatic test_resume_without_log();
    run_config cfg = single_collar(0, 4, 2);
    run_config march = new(0, 0);
    run_plan plan;
    element_t program_elements[$];
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0}));
    program_elements[1].diagnosis = 1;
    set_program(cfg, program_elements);
    cfg.drop = 1;
    cmb_tb_pkg::add_fault_text("4 saf 0 300 40 1");
    cmb_tb_pkg::add_fault_text("5 saf 0 200 10 1");
    cmb_tb_pkg::add_fault_text("8 saf 0 77 4 1");

    run_one(cfg, 1, plan);
    set_resource(0, 4, 42'h15);
    resume_once(cfg, 1, "before March C-");

    // Collars 4 and 5 share the type B pass and collar 8 has the type C one
    march.collar_en = 16'h0130;
    march.resume = 1;
    march.resume_collar = 4;
    march.suppress = 1;
    march.resume_cycle = 34'h10;
    march.analysis = 1;
    run_one(march, 1, plan);
    check("collars run with RUN_CFG[5] set", models[0].done_map, 16'h0130);
    check("collars failing with RUN_CFG[5] set", models[0].fail_map, 16'h0130);
    check_log_status(0, "after March C- with RUN_CFG[5] set");
    check_repair_registers("after March C- with RUN_CFG[5] set", 24'h00_00FF);
    check_collar_repair("after March C- with RUN_CFG[5] set", 0, 16'h0030);
    check("analyser of collar 5 fed", models[0].repair.analysers[5].fed, 1);

    resume_once(cfg, 1, "after March C-");
  endtask

// One process per test, so that each test's expanded body is its own
// function in the C++ model
`CMB_LISTED_TEST("diag_last_address", test_last_address())
`CMB_LISTED_TEST("diag_stall_mid_element", test_stall_mid_element())
`CMB_LISTED_TEST("diag_stall_pass_boundary", test_stall_pass_boundary())
`CMB_LISTED_TEST("diag_drop_resume", test_drop_resume())
`CMB_LISTED_TEST("diag_bitmap", test_bitmap())
`CMB_LISTED_TEST("syndrome_range", test_syndrome_range())
`CMB_LISTED_TEST("syndrome_truncation", test_syndrome_truncation())
`CMB_LISTED_TEST("diag_no_stall", test_no_stall())
`CMB_LISTED_TEST("diag_reset_rst", test_reset_in_log(0))
`CMB_LISTED_TEST("diag_reset_por", test_reset_in_log(1))
`CMB_LISTED_TEST("diag_register_rules", test_register_rules())
`CMB_LISTED_TEST("diag_resume_after_repair", test_resume_after_repair())
`CMB_LISTED_TEST("diag_resume_without_log", test_resume_without_log())
`CMB_LISTED_TEST("diag_tap_drain", test_tap_drain())
