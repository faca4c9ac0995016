// Group tests, included in tb_group

  localparam int REG_STATUS = 1;
  localparam int REG_EXEC = 2;
  localparam int REG_DIAG = 3;
  localparam int REG_SIGNATURE = 4;
  localparam int REG_RESOURCE = 5;
  localparam int REG_PREDICTION = 6;
  localparam int REG_ECC = 7;

  localparam int DLOG_WORDS = 8;
  localparam collar_mask_t ALL_COLLARS = collar_mask_t'((1 << COLLARS) - 1);
  localparam longint DEFAULT_MAX_CYCLES = 3_000_000;

  bit [DLOG_WORDS*32-1:0] logged[$];

  // Ring window
  task automatic ring_start(int collar, int register, bit write, output bit error);
    bit [31:0] unused;
    access(1, RING_CTRL, ring_ctrl_word(collar, register, write), unused, error);
  endtask

  task automatic ring_access_now(int collar, int register, bit write, bit [63:0] wdata,
                             output bit [63:0] rdata);
    bit [31:0] ctrl;
    bit [31:0] low, high;
    bit error;
    int polls = 0;
    rdata = '0;
    if (write) begin
      write_reg(RING_DATA_LO, wdata[31:0]);
      write_reg(RING_DATA_HI, wdata[63:32]);
    end
    ring_start(collar, register, write, error);
    if (error) begin
      fail_case($sformatf("ring start collar %0d register %0d", collar, register), "accepted",
                "error");
      return;
    end
    do begin
      read_reg(RING_CTRL, ctrl);
      polls++;
    end while (ctrl[16] && polls < 1000);
    if (ctrl[16] || ctrl[17]) begin
      fail_case($sformatf("ring access collar %0d register %0d", collar, register), "completed",
                ctrl[16] ? "busy" : "refused");
      return;
    end
    if (write) return;
    read_reg(RING_DATA_LO, low);
    read_reg(RING_DATA_HI, high);
    rdata = {high, low};
  endtask

  int ring_collar;
  int ring_register;
  bit ring_write_request;
  bit [63:0] ring_wdata;
  bit [63:0] ring_rdata;
  int unsigned rings_requested = 0;
  int unsigned rings_served = 0;

  initial begin
    forever begin
      wait (rings_requested != rings_served);
      ring_access_now(ring_collar, ring_register, ring_write_request, ring_wdata, ring_rdata);
      rings_served++;
    end
  end

  task automatic ring_access(int collar, int register, bit write, bit [63:0] wdata,
                             output bit [63:0] rdata);
    ring_collar = collar;
    ring_register = register;
    ring_write_request = write;
    ring_wdata = wdata;
    rings_requested++;
    wait (rings_served == rings_requested);
    rdata = ring_rdata;
  endtask

  task automatic ring_read(int collar, int register, output bit [63:0] data);
    ring_access(collar, register, 0, '0, data);
  endtask

  task automatic ring_write(int collar, int register, bit [63:0] data);
    bit [63:0] unused;
    ring_access(collar, register, 1, data, unused);
  endtask

  // Run setup
  function automatic run_config group_config(int program_select);
    run_config cfg = new(GROUP, program_select);
    cfg.collars = COLLARS;
    cfg.collar_en = ALL_COLLARS;
    return cfg;
  endfunction

  function automatic element_t element(bit [3:0] ops[$], bit down = 0);
    element_t e = decode_element('0, '0);
    e.op_count = ops.size();
    e.down = down;
    foreach (ops[k]) e.ops[k] = ops[k];
    return e;
  endfunction

  function automatic void set_program(run_config cfg, element_t program_elements[$]);
    cfg.program_select = 2;
    cfg.prog_length = program_elements.size();
    foreach (program_elements[e]) cfg.set_element(e, program_elements[e]);
  endfunction

  task automatic configure(run_config cfg);
    write_reg(RUN_CFG, cfg.run_cfg_word());
    write_reg(RESUME_CFG, {23'b0, cfg.suppress, 3'b0, 5'(cfg.resume_collar)});
    write_reg(RESUME_CYCLE_LO, cfg.resume_cycle[31:0]);
    write_reg(RESUME_CYCLE_HI, {30'b0, cfg.resume_cycle[33:32]});
    write_reg(SYN_RANGE, cfg.syn_range);
    write_reg(COLLAR_EN, 32'(cfg.collar_en));
    for (int p = 0; p < 3; p++) write_reg(PAUSE0 + 4 * p, cfg.pause[p]);
    for (int k = 0; k < (group_width(GROUP) + 31) / 32; k++) begin
      write_reg(USER_BG_A + 4 * k, cfg.user_bg_a[32*k+:32]);
      write_reg(USER_BG_B + 4 * k, cfg.user_bg_b[32*k+:32]);
      write_reg(USER_MASK + 4 * k, cfg.user_mask[32*k+:32]);
    end
    if (cfg.program_select == 2) begin
      write_reg(PROG_LENGTH, cfg.prog_length);
      for (int e = 0; e < cfg.prog_length; e++) begin
        write_reg(ELEM_BASE + 8 * e, cfg.elem_cfg[e]);
        write_reg(ELEM_BASE + 8 * e + 4, cfg.elem_ops[e]);
      end
    end
  endtask

  task automatic seed_signatures(run_config cfg);
    for (int c = 0; c < COLLARS; c++) begin
      bit [31:0] value;
      if (!cfg.collar_en[c]) continue;
      value = $urandom;
      ring_write(c, REG_SIGNATURE, {32'b0, value});
      model.collars[c].signature = value;
    end
  endtask

  // Datalog
  task automatic drain_datalog();
    bit [31:0] status;
    read_reg(DLOG_STATUS, status);
    repeat (status[4:0]) begin
      bit [DLOG_WORDS*32-1:0] record;
      for (int w = 0; w < DLOG_WORDS; w++) read_reg(DLOG_HEAD0 + 4 * w, record[32*w+:32]);
      write_reg(DLOG_POP, 32'h0);
      logged.push_back(record);
    end
  endtask

  function automatic bit [DLOG_WORDS*32-1:0] record_bits(datalog_record_t r);
    return record_word(r, GROUP);
  endfunction

  // Walks a logging run against the pin logs, predicts every credit stall
  // from the pops that were made and feeds each compared read to the
  // capture model at its issue cycle
  function automatic void check_capture(run_plan plan, data_table table_);
    capture_model cap = model.capture;
    int next[COLLARS_MAX];
    int loggable_ops[$];
    longint unsigned issue = plan.passes.size() != 0 ? plan.passes[0].begin_cycle + 3 : 0;
    longint signed offset = 0;
    bit aligned = 0;

    cap.start_run(plan);
    foreach (plan.program_elements[e])
      loggable_ops.push_back(loggable_count(plan.program_elements[e]));
    foreach (next[c]) next[c] = 0;

    foreach (plan.passes[p]) begin
      pass_t pass = plan.passes[p];
      int mem_type = pass.mem_type;
      longint unsigned test_cycle = 0;
      longint unsigned last_op = 0;
      longint unsigned last_slot = 0;
      longint unsigned pass_end;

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
        for (int c = 0; c < COLLARS; c++) begin
          cmb_tb_pkg::pin_op_t op;
          int position = inst_position(GROUP, c);
          if (!pass.active[c]) continue;
          if (next[c] >= cmb_tb_pkg::pin_log[position].size()) begin
            fail_case("logging stream", $sformatf("collar %0d e%0d o%0d n%0d addr 'h%0h", c,
                                                  s.element, s.operation, s.repeat_index, x.addr),
                      "no operation");
            return;
          end
          op = cmb_tb_pkg::pin_log[position][next[c]];
          next[c]++;
          if (!aligned) begin
            offset = longint'(op.cycle) - 1 - longint'(issue);
            aligned = 1;
          end
          if (n > 0) begin
            longint unsigned nominal = longint'(issue) + offset;
            longint unsigned granted = cap.group_issue(nominal, n);
            if (granted == 0) begin
              fail_case("logging stream", "no pop can end the stall",
                        $sformatf("stall from cycle %0d", nominal));
              return;
            end
            issue += granted - nominal;
            n = 0;
          end
          if (op.cycle != longint'(issue) + offset + 1 || !cmb_scoreboard::op_matches(op, x)) begin
            fail_case("logging stream", $sformatf("collar %0d %s at cycle %0d", c,
                                                  cmb_scoreboard::expect_text(s, x),
                                                  longint'(issue) + offset + 1),
                      cmb_scoreboard::pin_text(op));
            return;
          end
          if (s.compare)
            cap.read_result(s, mem_type, c, longint'(issue) + offset, test_cycle, x.addr,
                            cmb_scoreboard::observed_fail_bits(op, x, type_shape(mem_type).width));
        end
        last_op = issue;
        last_slot = issue;
        issue++;
        test_cycle++;
      end

      // The next pass starts the cycle after this one's last fail return register
      pass_end = last_op + 4 + latency(mem_type);
      if (last_slot > pass_end) pass_end = last_slot;
      issue = pass_end + 4;
    end
    if (cap.model_error) fail_case("logging stream", "a consistent model", cap.model_error_text);
    $display("logging stream: %0d records predicted, %0d kept, %0d dropped, %0d stall cycles, %0d pops",
             cap.all.size(), cap.kept.size(), cap.dropped, cap.stalls, cap.pops.size());
  endfunction

  // Failing words of one collar in issue order, into its analyser model
  function automatic void analyse_collar(run_plan plan, data_table table_, int c);
    int r = repair_index(GROUP, c);
    int next = 0;
    repair.start_pass(r);
    foreach (plan.passes[p]) begin
      shape_t shape = type_shape(plan.passes[p].mem_type);
      if (!plan.passes[p].active[c]) continue;
      foreach (plan.passes[p].slots[k]) begin
        slot_t s = plan.passes[p].slots[k];
        pin_expect_t x;
        cmb_tb_pkg::pin_op_t op;
        word_t diff;
        if (s.pause) continue;
        if (next >= cmb_tb_pkg::pin_log[inst_position(GROUP, c)].size()) return;
        op = cmb_tb_pkg::pin_log[inst_position(GROUP, c)][next];
        next++;
        if (s.write || !s.compare) continue;
        x = pin_expect(table_, plan.cfg, plan.passes[p].mem_type, s);
        diff = (op.rdata ^ x.expected) & width_mask(shape.width);
        if (diff != 0) repair.analysers[r].feed((s.bank << shape.row_bits) + s.row, diff);
      end
    end
    repair.finish_pass(r);
  endfunction

  // Everything a run leaves visible, against the models
  task automatic check_run_now(run_plan plan);
    data_table table_ = new();
    bit logging = has_diagnosis(plan.program_elements);
    bit resume = resume_run(plan.cfg, plan.program_elements);
    collar_mask_t enables = resume ? collar_mask_t'(plan.cfg.resume_collar < COLLARS ?
                                                   1 << plan.cfg.resume_collar : 0)
                                   : plan.cfg.collar_en & ALL_COLLARS;
    bit [31:0] data;
    bit [63:0] wide;
    bit [31:0] status_mask = 32'hFFFF_FFFF;

    table_.build(plan.cfg);
    cmb_scoreboard::test_name = test_name;
    cmb_scoreboard::seed = seed;
    if (!cmb_scoreboard::check_run(plan, model, table_))
      fail_case("pin stream", "predicted stream", cmb_scoreboard::mismatch);
    if (logging) check_capture(plan, table_);
    if (plan.cfg.analysis && !resume)
      for (int c = 0; c < REPAIR_COLLARS; c++)
        if (repair_index(GROUP, c) >= 0 && plan.valid_map[c]) analyse_collar(plan, table_, c);
    if (plan.cfg.apply_end && !logging)
      for (int c = 0; c < REPAIR_COLLARS; c++)
        if (repair_index(GROUP, c) >= 0) repair.load_pending(repair_index(GROUP, c));

    // Controller port
    check("ctrl_fail", done_fail, model.fail);
    check("ctrl_error", done_error, 0);
    check("seq_collar_enable during the run", enable_seen, enables);
    check("mem_test during the run", test_seen, plan.valid_map[COLLARS-1:0]);
    $display("run of %0d passes: ctrl_done %0d cycles after ctrl_start", plan.passes.size(),
             done_cycle - start_cycle);

    // Sequencer window. The collar and type fields name only a sequential pass.
    if (plan.passes.size() == 0) status_mask[23:16] = '0;
    else if (!plan.sequential) begin
      status_mask[19:16] = '0;
      status_mask[23] = 1'b0;
    end
    read_reg(SEQ_STATUS, data);
    check("SEQ_STATUS", data & status_mask, model.seq_status() & status_mask);
    check_reg("DONE_MAP", DONE_MAP, model.done_map);
    check_reg("FAIL_MAP", FAIL_MAP, model.fail_map);
    check_reg("INVALID_MAP", INVALID_MAP, model.invalid_map);
    check_reg("PROG_SUMMARY", PROG_SUMMARY, model.summary);
    if (plan.passes.size() != 0) begin
      check_reg("CYCLE_LO", CYCLE_LO, model.cycle_count[31:0]);
      check_reg("CYCLE_HI", CYCLE_HI, model.cycle_count[33:32]);
    end

    // Collar registers
    for (int c = 0; c < COLLARS; c++) begin
      if (!plan.cfg.collar_en[c]) continue;
      ring_read(c, REG_STATUS, wide);
      check($sformatf("STATUS collar %0d", c), wide, model.collar_status(c));
      ring_read(c, REG_EXEC, wide);
      check($sformatf("EXEC_STATUS collar %0d", c), wide, model.collars[c].exec_word());
      ring_read(c, REG_DIAG, wide);
      check($sformatf("DIAGNOSIS collar %0d", c), wide, model.collars[c].diag_word());
      ring_read(c, REG_SIGNATURE, wide);
      check($sformatf("SIGNATURE collar %0d", c), wide, model.collars[c].signature);
      ring_read(c, REG_PREDICTION, wide);
      check($sformatf("PREDICTION collar %0d", c), wide, model.collars[c].prediction);
    end

    // Analysers and repair registers
    for (int c = 0; c < REPAIR_COLLARS; c++) begin
      int r = repair_index(GROUP, c);
      if (r < 0) continue;
      check($sformatf("mem_repair collar %0d", c), mem_repair[CMB_REPAIR_W*c+:CMB_REPAIR_W],
            repair.registers[r]);
      check($sformatf("analysis_pending collar %0d", c), analysis_pending[c],
            repair.analysers[r].pending);
      check($sformatf("analysis_unrepairable collar %0d", c), analysis_unrepairable[c],
            repair.analysers[r].unrepairable);
      if (!repair.analysers[r].analysed) continue;
      check($sformatf("analysis_result collar %0d", c), analysis_result[CMB_REPAIR_W*c+:CMB_REPAIR_W],
            repair.analysers[r].result());
      check($sformatf("analysis_status collar %0d", c), analysis_status[20*c+:20],
            repair.analysers[r].analysis_word() & 32'h000F_FFFF);
    end

    // Datalog, counts and syndromes
    if (logging) begin
      capture_model cap = model.capture;
      check("datalog records", logged.size(), cap.kept.size());
      foreach (cap.kept[k]) begin
        if (k >= logged.size()) break;
        if (logged[k] !== record_bits(cap.kept[k]))
          fail_case($sformatf("datalog record %0d", k), $sformatf("'h%0h", record_bits(cap.kept[k])),
                    $sformatf("'h%0h", logged[k]));
      end
      check_reg("DLOG_STATUS", DLOG_STATUS, cap.status_word(cap.kept.size() - cap.pops.size()));
      check_reg("DLOG_PUSHED", DLOG_PUSHED, cap.kept.size());
      check_reg("DLOG_DROPPED", DLOG_DROPPED, saturate32(cap.dropped));
      check_reg("DLOG_STALLS", DLOG_STALLS, saturate32(cap.stalls));
      check_reg("DLOG_DROP_MASK", DLOG_DROP_MASK, cap.drop_mask);
      for (int k = 0; k < SYNDROME_ENTRIES; k++) begin
        bit [63:0] syndrome = cap.syn_word(k);
        check_reg($sformatf("SYN_LOW[%0d]", k), SYN_BASE + 16 * k, syndrome[31:0]);
        check_reg($sformatf("SYN_HIGH[%0d]", k), SYN_BASE + 16 * k + 4, syndrome[63:32]);
        check_reg($sformatf("SYN_KEY[%0d]", k), SYN_BASE + 16 * k + 8, cap.syn_key_word(k));
      end
      check_reg("SYN_STATUS", SYN_STATUS, cap.syn_status_word());
      check_reg("SYN_OVERFLOW", SYN_OVERFLOW, saturate32(cap.overflow_count));
      check_reg("SYN_OUTSIDE", SYN_OUTSIDE, saturate32(cap.outside_count));
    end
  endtask

  run_plan check_plan;
  int unsigned checks_requested = 0;
  int unsigned checks_served = 0;

  initial begin
    forever begin
      wait (checks_requested != checks_served);
      check_run_now(check_plan);
      checks_served++;
    end
  end

  task automatic check_run(run_plan plan);
    check_plan = plan;
    checks_requested++;
    wait (checks_served == checks_requested);
  endtask

  task automatic start_configured(run_config cfg, output run_plan plan);
    plan = new(cfg);
    configure(cfg);
    seed_signatures(cfg);
    logged.delete();
    model.capture.pops.delete();
    cmb_tb_pkg::clear_pin_log();
    start_run();
  endtask

  task automatic run_and_check(run_config cfg, output run_plan plan);
    start_configured(cfg, plan);
    wait_run(has_diagnosis(plan.program_elements), 2 * plan.done_cycle + 20_000);
    check_run(plan);
  endtask

  function automatic bit all_passed(run_config cfg);
    for (int c = 0; c < COLLARS; c++)
      if (cfg.collar_en[c] && !model.collars[c].passed) return 0;
    return 1;
  endfunction

  // Tests

  // COLLAR_EN keeps only the group's own bits, then March C- passes in one
  // pass a type and, for a dedicated collar, in a sequential run too
  task automatic test_march();
    run_config cfg;
    run_plan plan;
    int types = 0;
    check_reg("COLLAR_EN at reset", COLLAR_EN, ALL_COLLARS);
    check("seq_collar_enable at reset", seq_collar_enable, ALL_COLLARS);
    write_reg(COLLAR_EN, 32'hFFFF_FFFF);
    check_reg("COLLAR_EN with every bit written", COLLAR_EN, ALL_COLLARS);
    write_reg(COLLAR_EN, 32'h0000_0000);
    check_reg("COLLAR_EN cleared", COLLAR_EN, 0);
    check("seq_collar_enable cleared", seq_collar_enable, 0);

    cfg = group_config(0);
    run_and_check(cfg, plan);
    for (int t = 0; t < TYPES; t++)
      for (int c = 0; c < COLLARS; c++)
        if (collar_type(GROUP, c) == t) begin
          types++;
          break;
        end
    check("parallel passes", plan.passes.size(), types);
    check_true("every collar passed in parallel", all_passed(cfg));

    if (COLLARS == 1) begin
      cfg = group_config(0);
      cfg.sequential = 1;
      run_and_check(cfg, plan);
      check("sequential passes", plan.passes.size(), 1);
      check_true("collar 0 passed in a sequential run", all_passed(cfg));
    end
  endtask

  // Default diagnosis program on the collars of the fault file
  task automatic test_diagnosis();
    run_config cfg = group_config(1);
    run_plan plan;
    cfg.collar_en = COLLARS == 1 ? 16'h0001 : 16'h0180;
    cfg.pause[0] = 64;
    run_and_check(cfg, plan);
    check_true("records predicted", model.capture.kept.size() != 0);
    for (int c = 0; c < COLLARS; c++)
      if (cfg.collar_en[c])
        $display("collar %0d type %s: %s", c, type_shape(collar_type(GROUP, c)).name,
                 model.collars[c].fail ? "failed" : "passed");
    $display("RESULT diagnosis: %0d records read, %0d predicted", logged.size(),
             model.capture.kept.size());
  endtask

  // March C- with analysis and apply at end, then a plain rerun
  task automatic test_repair();
    run_config cfg = group_config(0);
    run_plan plan;
    int applied = 0;
    cfg.analysis = 1;
    cfg.apply_end = 1;
    run_and_check(cfg, plan);
    check_true("first run failed", model.fail);
    for (int c = 0; c < REPAIR_COLLARS; c++) begin
      int r = repair_index(GROUP, c);
      if (r < 0) continue;
      if (repair.registers[r] != 0) applied++;
      $display("collar %0d: repair register 'h%011h, %s", c, repair.registers[r],
               repair.analysers[r].text());
    end
    check_true("a repair applied", applied != 0);

    cfg = group_config(0);
    run_and_check(cfg, plan);
    check_true("rerun passed", !model.fail);
    check_true("every collar passed on the rerun", all_passed(cfg));
    $display("RESULT repair: %0d collars repaired, rerun %s", applied,
             model.fail ? "failed" : "passed");
  endtask

  // Transparent March C- in parallel and, for a dedicated collar, in a
  // sequential run. With a fault file the signature checks must fail.
  task automatic test_transparent();
    run_config cfg = group_config(0);
    run_plan plan;
    bit faults = $test$plusargs("faults=");
    cfg.transparent = 1;
    run_and_check(cfg, plan);
    check("transparent passes", plan.passes.size() % 2, 0);
    if (faults) check_true("transparent run failed on the faults", model.fail);
    else check_true("every collar passed a transparent run", all_passed(cfg));

    if (COLLARS == 1) begin
      cfg = group_config(0);
      cfg.transparent = 1;
      cfg.sequential = 1;
      run_and_check(cfg, plan);
      check("sequential transparent passes", plan.passes.size(), 2);
      if (!faults) check_true("collar 0 passed a sequential transparent run", all_passed(cfg));
    end
    $display("RESULT transparent: %0d passes, run %s", plan.passes.size(),
             model.fail ? "failed" : "passed");
  endtask

  // Each collar alone through the ring, then the starts the ring must refuse
  task automatic test_ring();
    bit [31:0] values[COLLARS];
    bit [63:0] wide;
    bit [31:0] ctrl;
    bit error;
    run_config cfg;
    run_plan plan;
    element_t program_elements[$];
    int missing[$];
    missing.push_back(COLLARS);
    if (COLLARS < 15) missing.push_back(15);

    // Every collar keeps its own signature, so each access reached only its collar
    foreach (values[c]) begin
      values[c] = $urandom;
      ring_write(c, REG_SIGNATURE, {32'b0, values[c]});
      model.collars[c].signature = values[c];
    end
    foreach (values[c]) begin
      ring_read(c, REG_SIGNATURE, wide);
      check($sformatf("SIGNATURE collar %0d", c), wide, values[c]);
      ring_read(c, REG_RESOURCE, wide);
      check($sformatf("RESOURCE collar %0d", c), wide,
            model.collars[c].resource_word(repair_index(GROUP, c) >= 0 ?
                                           repair.registers[repair_index(GROUP, c)] : '0));
      ring_read(c, REG_STATUS, wide);
      check($sformatf("STATUS collar %0d after reset", c), wide, 0);
      ring_read(c, REG_ECC, wide);
      check($sformatf("ECC collar %0d after reset", c), wide, 0);
    end

    // A failing run sets STATUS, and a STATUS clear takes it back. During
    // the run a STATUS write of an enabled collar is refused and sets
    // RING_CTRL.error, and a start naming a missing collar leaves it set.
    cfg = group_config(2);
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R1}));
    set_program(cfg, program_elements);
    start_configured(cfg, plan);
    wait_cycles(200);
    write_reg(RING_DATA_LO, 32'h40);
    write_reg(RING_DATA_HI, 32'h0);
    ring_start(0, REG_STATUS, 1, error);
    check("STATUS write in a run, error", error, 1);
    read_reg(RING_CTRL, ctrl);
    check("RING_CTRL after a refused start", ctrl[17:16], 2'b10);
    ring_start(COLLARS - 1, REG_ECC, 1, error);
    check("ECC write in a run, error", error, 1);
    read_reg(RING_CTRL, ctrl);
    check("RING_CTRL after a refused ECC write", ctrl[17:16], 2'b10);
    foreach (missing[k]) begin
      ring_start(missing[k], REG_SIGNATURE, 0, error);
      check($sformatf("read start of missing collar %0d, error", missing[k]), error, 1);
      read_reg(RING_CTRL, ctrl);
      check($sformatf("RING_CTRL after missing collar %0d", missing[k]), ctrl[17:16], 2'b10);
    end
    ring_start(0, 0, 0, error);
    check("start with register 0, error", error, 1);
    read_reg(RING_CTRL, ctrl);
    check("RING_CTRL after register 0", ctrl[17:16], 2'b10);
    check_true("run still going", !done_seen);
    wait_run(0, 2 * plan.done_cycle + 20_000);
    check_run(plan);
    read_reg(RING_CTRL, ctrl);
    check("RING_CTRL error cleared by an accepted start", ctrl[17:16], 2'b00);

    foreach (values[c]) begin
      check_true($sformatf("collar %0d failed", c), model.collars[c].fail);
      ring_write(c, REG_STATUS, 64'h40);
      model.collars[c].clear();
      ring_read(c, REG_STATUS, wide);
      check($sformatf("STATUS collar %0d after clear", c), wide, model.collar_status(c));
      ring_read(c, REG_EXEC, wide);
      check($sformatf("EXEC_STATUS collar %0d after clear", c), wide, model.collars[c].exec_word());
      ring_read(c, REG_DIAG, wide);
      check($sformatf("DIAGNOSIS collar %0d after clear", c), wide, model.collars[c].diag_word());

      // An ordinary run leaves ECC alone, and a write of any data clears it
      ring_read(c, REG_ECC, wide);
      check($sformatf("ECC collar %0d after an ordinary run", c), wide, 0);
      ring_write(c, REG_ECC, {$urandom, $urandom});
      ring_read(c, REG_ECC, wide);
      check($sformatf("ECC collar %0d after a write", c), wide, 0);
    end

    // Missing collars after the run too
    ring_start(COLLARS, REG_STATUS, 1, error);
    check("write start of a missing collar, error", error, 1);
    read_reg(RING_CTRL, ctrl);
    check("RING_CTRL after a missing collar, idle", ctrl[17:16], 2'b00);
  endtask

  // Resume runs that name a collar the group lacks: no pass, done only
  task automatic test_resume_missing();
    run_config cfg;
    run_plan plan;
    element_t program_elements[$];
    bit [31:0] data;
    int missing[$];
    missing.push_back(COLLARS);
    if (COLLARS < 15) missing.push_back(15);

    // A short passing run first, so the maps have something to clear
    cfg = group_config(2);
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0}));
    set_program(cfg, program_elements);
    run_and_check(cfg, plan);
    check_true("first run passed", all_passed(cfg));

    // A resume of the last collar clears only that collar's status
    cfg = group_config(1);
    cfg.resume = 1;
    cfg.resume_collar = COLLARS - 1;
    cfg.pause[0] = 64;
    run_and_check(cfg, plan);
    check("passes of a resume of the last collar", plan.passes.size(), 1);

    foreach (missing[k]) begin
      cfg = group_config(1);
      cfg.resume = 1;
      cfg.resume_collar = missing[k];
      cfg.suppress = 1;
      cfg.resume_cycle = 5;
      run_and_check(cfg, plan);
      check($sformatf("passes of a resume of collar %0d", missing[k]), plan.passes.size(), 0);
      read_reg(SEQ_STATUS, data);
      check($sformatf("SEQ_STATUS[4:0] after a resume of collar %0d", missing[k]), data[4:0],
            5'b00010);
      check_reg("DONE_MAP", DONE_MAP, 0);
      check_reg("INVALID_MAP", INVALID_MAP, 0);
      check_reg("DLOG_STATUS", DLOG_STATUS, 32'h100);
      $display("RESULT resume of collar %0d: SEQ_STATUS 'h%08h, ctrl_done after %0d cycles",
               missing[k], data, done_cycle - start_cycle);
    end
  endtask

  // TCAM collars of the bench
  function automatic collar_mask_t tcam_collars();
    collar_mask_t tcams = '0;
    for (int c = 0; c < COLLARS; c++) if (type_search(collar_type(GROUP, c))) tcams[c] = 1'b1;
    return tcams;
  endfunction

  function automatic element_t search_of(bit [3:0] ops[$], bit down = 0, bit later = 0,
                                         bit diagnosis = 0);
    element_t e = element(ops, down);
    e.search = 1'b1;
    e.later_match = later;
    e.diagnosis = diagnosis;
    return e;
  endfunction

  function automatic bit tcams_passed(collar_mask_t tcams);
    for (int c = 0; c < COLLARS; c++) if (tcams[c] && !model.collars[c].passed) return 0;
    return 1;
  endfunction

  // The TCAM sequence with every collar enabled, in parallel and sequential
  // runs: the TCAMs pass and every other collar reads invalid with no pin
  // activity
  task automatic test_tcam_program();
    run_config cfg;
    run_plan plan;
    collar_mask_t tcams = tcam_collars();
    check_true("the bench has TCAM collars", tcams != 0);
    for (int sequential = 0; sequential < 2; sequential++) begin
      cfg = group_config(3);
      cfg.sequential = sequential;
      run_and_check(cfg, plan);
      check("PROG_SUMMARY of program 3", model.summary, 32'h000E_0F00);
      check("valid collars", plan.valid_map, tcams);
      check("invalid collars", plan.invalid_map, ALL_COLLARS & ~tcams);
      check("passes", plan.passes.size(), sequential ? $countones(tcams) : 1);
      foreach (plan.passes[p]) check("slots of a pass", plan.passes[p].slot_count, 7168);
      check_true("every TCAM passed", tcams_passed(tcams));
      check_true("run passed", !model.fail);
      $display("RESULT tcam_program %s: %0d passes, ctrl_done %0d cycles after ctrl_start",
               sequential ? "sequential" : "parallel", plan.passes.size(), done_cycle - start_cycle);
    end
  endtask

  // Search elements in diagnosis mode on the TCAMs. With a fault file the
  // failing searches make records, and without one the run passes with no
  // record and no stall.
  task automatic test_tcam_diagnosis();
    run_config cfg = group_config(2);
    run_plan plan;
    element_t program_elements[$];
    collar_mask_t tcams = tcam_collars();
    bit faults = $test$plusargs("faults=");
    program_elements.push_back(search_of('{OP_W0}));
    program_elements.push_back(search_of('{OP_S0, OP_W1}, 0, 1, 1));
    program_elements.push_back(search_of('{OP_N1}, 0, 0, 1));
    program_elements.push_back(search_of('{OP_W0, OP_S0}, 1, 1, 1));
    set_program(cfg, program_elements);
    cfg.collar_en = tcams;
    run_and_check(cfg, plan);
    check("valid collars", plan.valid_map, tcams);
    check("PROG_SUMMARY", model.summary, 32'h000E_0308);
    if (faults) begin
      check_true("records predicted", model.capture.kept.size() != 0);
      check_true("run failed", model.fail);
    end else begin
      check("records", model.capture.all.size(), 0);
      check("predicted stalls", model.capture.stalls, 0);
      check_reg("DLOG_STALLS", DLOG_STALLS, 0);
      check_true("every TCAM passed", tcams_passed(tcams));
    end
    for (int c = 0; c < COLLARS; c++)
      if (tcams[c])
        $display("collar %0d: %s, DIAGNOSIS 'h%016h", c, model.collars[c].fail ? "failed" : "passed",
                 model.collars[c].diag_word());
    $display("RESULT tcam_diagnosis: %0d records read, %0d predicted, %0d stall cycles",
             logged.size(), model.capture.kept.size(), model.capture.stalls);
  endtask

  // Walking-key searches over don't-care entries of care 0, which match
  // every key, so every search of the first TCAM fails. The buffer fills,
  // and the stall policy holds issue between entries until the drain pops.
  task automatic test_tcam_full_log();
    run_config cfg = group_config(2);
    run_plan plan;
    element_t program_elements[$];
    collar_mask_t tcams = tcam_collars();
    int first = -1;
    for (int c = COLLARS - 1; c >= 0; c--) if (tcams[c]) first = c;
    program_elements.push_back(search_of('{OP_D0}));
    program_elements.push_back(search_of('{OP_N0}, 0, 0, 1));
    set_program(cfg, program_elements);
    cfg.collar_en = collar_mask_t'(1) << first;
    cfg.user_mask = '0;
    start_configured(cfg, plan);
    wait_run(1, 400_000);
    check_run(plan);
    check("records", model.capture.kept.size(), 256);
    check_true("issue stalled", model.capture.stalls != 0);
    check_true("run failed", model.fail);
    $display("RESULT tcam_full_log: %0d records read, %0d predicted, %0d stall cycles", logged.size(),
             model.capture.kept.size(), model.capture.stalls);
  endtask

  // A run with no pass started six cycles after the end of a run aborted one
  // to three cycles after its pass_end. The fault files leave four list
  // entries for the final allocation, which its first order covers, or five,
  // which no order covers, so that the walk takes all 25 cycles and still
  // runs at the next start.
  localparam int RESTART_GAP = 6;
  localparam int RESTART_LIMIT = 200;

  function automatic int deepest_latency();
    int deepest = 0;
    for (int c = 0; c < group_collars(GROUP); c++)
      if (latency(collar_type(GROUP, c)) > deepest) deepest = latency(collar_type(GROUP, c));
    return deepest;
  endfunction

  // The analyser model of collar 0 fed from the pin log of the run
  function automatic analyser_model analysed_collar(run_plan plan);
    data_table table_ = new();
    table_.build(plan.cfg);
    analyse_collar(plan, table_, 0);
    return repair.analysers[repair_index(GROUP, 0)];
  endfunction

  task automatic wait_until(longint unsigned target);
    while (cmb_tb_pkg::cycle < target) @(negedge clk);
  endtask

  task automatic wait_done(int limit);
    int waited = 0;
    while (!done_seen && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic restart_in_walk_run(run_config cfg, int offset);
    string what = $sformatf("abort at pass_end + %0d", offset);
    run_plan plan;
    longint unsigned pass_end;
    longint unsigned abort_cycle;
    longint unsigned first_done;
    bit [31:0] status;
    analyser_model analysed;

    start_configured(cfg, plan);
    pass_end = start_cycle + plan.passes[0].end_cycle + 1;
    wait_until(pass_end + offset);
    ctrl_abort = 1'b1;
    abort_cycle = cmb_tb_pkg::cycle;
    @(negedge clk);
    ctrl_abort = 1'b0;
    wait_done(RESTART_LIMIT);
    if (!done_seen) begin
      fail_case({what, ": ctrl_done of the aborted run"}, "seen", "never");
      return;
    end
    first_done = done_cycle;
    check({what, ": ctrl_done of the aborted run, cycles after the abort"},
          first_done - abort_cycle, 5 + deepest_latency());
    check({what, ": ctrl_error of the aborted run"}, done_error, 1);
    analysed = analysed_collar(plan);

    // Scheduler idle again, COLLAR_EN cleared, then the next start
    @(negedge clk);
    cfg_locked = 1'b0;
    write_reg(COLLAR_EN, 32'h0);
    check_true({what, ": COLLAR_EN written before the next start"},
               cmb_tb_pkg::cycle < first_done + RESTART_GAP);
    wait_until(first_done + RESTART_GAP);
    done_seen = 0;
    ctrl_start = 1'b1;
    cfg_locked = 1'b1;
    start_cycle = cmb_tb_pkg::cycle;
    @(negedge clk);
    ctrl_start = 1'b0;
    wait_done(RESTART_LIMIT);
    if (!done_seen) begin
      fail_case({what, ": ctrl_done of the run with no pass"}, "seen", "never");
      return;
    end
    $display("RESULT restart in walk, %s: pass_end %0d, abort %0d, done %0d, next start %0d, done %0d",
             what, pass_end, abort_cycle, first_done, start_cycle, done_cycle);
    check({what, ": ctrl_done of the run with no pass, cycles after ctrl_start"},
          done_cycle - start_cycle, 2);
    check({what, ": ctrl_fail of the run with no pass"}, done_fail, 0);
    check({what, ": ctrl_error of the run with no pass"}, done_error, 0);
    @(negedge clk);
    cfg_locked = 1'b0;
    wait_cycles(RESTART_LIMIT);
    read_reg(SEQ_STATUS, status);
    check({what, ": SEQ_STATUS[3:0] after the run with no pass"}, status[3:0], 4'b0010);
    check_reg({what, ": DONE_MAP"}, DONE_MAP, 0);

    // The walk of the aborted run finished on its own
    check({what, ": analysis_result of collar 0"}, analysis_result[CMB_REPAIR_W-1:0],
          analysed.result());
    check({what, ": analysis_unrepairable of collar 0"}, analysis_unrepairable[0],
          analysed.unrepairable);
    $display("%s: %s", what, analysed.text());
  endtask

  task automatic test_restart_in_walk();
    run_config cfg = group_config(2);
    element_t program_elements[$];
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0}));
    set_program(cfg, program_elements);
    cfg.collar_en = 1;
    cfg.analysis = 1;
    check("RUN_CFG of the aborted runs", cfg.run_cfg_word(), 32'h082);
    for (int offset = 1; offset <= 3; offset++) restart_in_walk_run(cfg, offset);
  endtask

  // Test selection
  longint unsigned max_cycles = DEFAULT_MAX_CYCLES;

  always @(posedge clk) begin
    if (cmb_tb_pkg::cycle >= max_cycles) begin
      $display("TEST FAILED watchdog");
      $fatal(1, "no end after %0d cycles", max_cycles);
    end
  end

  initial begin
    string fault_path;
    longint value;
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    repair = new();
    model = new(GROUP, repair);
    if (!$value$plusargs("test=%s", test_name)) begin
      $display("TEST FAILED no +test=NAME given");
      $finish;
    end
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cmb_tb_pkg::init_arrays();
    if ($value$plusargs("faults=%s", fault_path)) cmb_tb_pkg::load_fault_file(fault_path);
    reset_block();
    cmb_tb_pkg::clear_pin_log();
    $display("test %s, seed %0d, group %0d with %0d collars", test_name, seed, GROUP, COLLARS);
    case (test_name)
      "march": test_march();
      "diagnosis": test_diagnosis();
      "repair": test_repair();
      "ring": test_ring();
      "resume_missing": test_resume_missing();
      "transparent": test_transparent();
      "tcam_program": test_tcam_program();
      "tcam_diagnosis": test_tcam_diagnosis();
      "tcam_full_log": test_tcam_full_log();
      "restart_in_walk": test_restart_in_walk();
      default: fail_case("test name", "a listed test", test_name);
    endcase
    if (cmb_tb_pkg::protocol_errors != 0)
      fail_case("memory protocol errors", "0", $sformatf("%0d", cmb_tb_pkg::protocol_errors));
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED %s (%0d cases)", first_failure, failures);
    $finish;
  end
