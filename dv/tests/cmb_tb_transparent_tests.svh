// Transparent runs, included in cmb_tb_tests

  localparam int REG_PREDICTION = 6;
  localparam bit [3:0] OP_R0_UNCOMPARED = 4'b0001;
  localparam bit [3:0] OP_MASKED = 4'b1000;

  // Contents found by the last transparent run, by instance
  cmb_tb_pkg::word_t found_contents[cmb_tb_pkg::CMB_INSTANCES][];

  // Random contents in every memory of the groups, kept for the check after the run
  task automatic fill_groups(run_config cfgs[$]);
    foreach (cfgs[k])
      for (int c = 0; c < collar_count(cfgs[k].group); c++) begin
        int inst = instance_of(cfgs[k].group, c);
        cmb_tb_pkg::mem_fill_random(inst);
        cmb_tb_pkg::mem_dump(inst, found_contents[inst]);
      end
  endtask

  // Every memory of the group against the contents found and against the model's
  task automatic check_transparent_contents(run_plan plan);
    int g = plan.cfg.group;
    for (int c = 0; c < collar_count(g); c++) begin
      int inst = instance_of(g, c);
      word_t predicted[];
      string difference;
      int count;
      count = cmb_tb_pkg::mem_compare(inst, found_contents[inst], difference);
      if (count != 0)
        fail_case($sformatf("contents of instance %0d", inst), "as found",
                  $sformatf("%0d words changed, first %s", count, difference));
      models[g].predict_contents(plan, c, found_contents[inst], predicted);
      count = cmb_tb_pkg::mem_compare(inst, predicted, difference);
      if (count != 0)
        fail_case($sformatf("contents of instance %0d", inst), "as the model predicts",
                  $sformatf("%0d words differ, first %s", count, difference));
    end
  endtask

  task automatic check_transparent_group(run_plan plan);
    int g = plan.cfg.group;
    for (int c = 0; c < collar_count(g); c++) begin
      bit [63:0] wide;
      if (!plan.cfg.collar_en[c]) continue;
      ring_read(g, c, REG_PREDICTION, wide);
      check($sformatf("PREDICTION group %0d collar %0d", g, c), wide,
            models[g].collars[c].prediction);
    end
    check_transparent_contents(plan);
  endtask

  task automatic run_transparent(run_config cfgs[$], bit expect_fail, output run_plan plans[$]);
    foreach (cfgs[k]) cfgs[k].transparent = 1;
    fill_groups(cfgs);
    run_groups(cfgs, 1, expect_fail, plans);
    foreach (plans[k]) check_transparent_group(plans[k]);
  endtask

  function automatic void check_all_passed(run_plan plans[$]);
    foreach (plans[k])
      for (int c = 0; c < collar_count(plans[k].cfg.group); c++)
        if (plans[k].cfg.collar_en[c])
          check_true($sformatf("group %0d collar %0d passed", plans[k].cfg.group, c),
                     models[plans[k].cfg.group].collars[c].passed);
  endfunction

  // An ideal sequencer and collar in place of the RTL: the plan's operations
  // go straight into the memory models and the pin logs, so the model can be
  // checked against itself without a run
  task automatic play_plan(run_plan plan);
    data_table table_ = new();
    word_t base[cmb_tb_pkg::CMB_COLLARS_MAX];
    table_.build(plan.cfg);
    cmb_tb_pkg::clear_pin_log();
    foreach (plan.passes[p]) begin
      longint unsigned issue = plan.passes[p].begin_cycle + 3;
      int mem_type = plan.passes[p].mem_type;
      word_t all = width_mask(type_shape(mem_type).width);
      foreach (plan.passes[p].slots[k]) begin
        slot_t s = plan.passes[p].slots[k];
        if (s.pause) begin
          issue += s.count;
          continue;
        end
        for (int c = 0; c < collar_count(plan.cfg.group); c++) begin
          int inst = instance_of(plan.cfg.group, c);
          pin_expect_t x = pin_expect(table_, plan.cfg, mem_type, s);
          cmb_tb_pkg::pin_op_t op;
          if (!plan.passes[p].active[c]) continue;
          op = '{default: 0};
          op.cycle = issue + 1;
          op.write = s.write;
          op.addr = x.addr;
          if (s.write) begin
            op.wdata = plan.passes[p].transparent ? base[c] ^ (s.polarity ? all : '0) : x.wdata;
            op.mask = plan.passes[p].transparent ? all : x.mask;
            cmb_tb_pkg::array_write(inst, op.addr, op.wdata, op.mask, op.cycle);
          end else begin
            op.has_rdata = 1;
            op.rdata = cmb_tb_pkg::array_read(inst, op.addr, op.cycle);
            if (s.first) base[c] = op.rdata ^ (s.polarity ? all : '0);
          end
          cmb_tb_pkg::pin_log[inst].push_back(op);
        end
        issue++;
      end
    end
  endtask

  // One transparent run of the ideal design, checked as a real one
  task automatic play_transparent(string what, run_config cfg, bit expect_fail);
    run_config cfgs[$];
    run_plan plan;
    data_table table_ = new();
    cfg.transparent = 1;
    cfgs.push_back(cfg);
    fill_groups(cfgs);
    plan = new(cfg);
    table_.build(cfg);
    play_plan(plan);
    cmb_scoreboard::test_name = test_name;
    cmb_scoreboard::seed = seed;
    if (!cmb_scoreboard::check_run(plan, models[cfg.group], table_))
      fail_case({what, ": stream of the ideal design"}, "predicted stream", cmb_scoreboard::mismatch);
    for (int c = 0; c < collar_count(cfg.group); c++) begin
      collar_model collar = models[cfg.group].collars[c];
      if (!plan.valid_map[c]) continue;
      check({what, $sformatf(": collar %0d fail", c)}, collar.fail, expect_fail);
      check({what, $sformatf(": collar %0d signature_fail", c)}, collar.signature_fail, expect_fail);
      check({what, $sformatf(": collar %0d altered", c)}, collar.altered, 0);
      if (!expect_fail) check({what, $sformatf(": collar %0d SIGNATURE", c)}, collar.signature,
                              collar.prediction);
      $display("%s: collar %0d SIGNATURE 'h%08h PREDICTION 'h%08h STATUS 'h%04h", what, c,
               collar.signature, collar.prediction, models[cfg.group].collar_status(c));
    end
    if (!expect_fail) check_transparent_contents(plan);
    cmb_tb_pkg::clear_pin_log();
  endtask

  // Model against the figures of the specification, and the reset values
  task automatic test_transparent_model_check();
    int gaps[TYPES] = '{5, 4, 2, 3, 3, 7, 2, 4};
    element_t program_elements[$];
    run_config cfg;
    run_plan plan;
    bit [31:0] data;

    foreach (gaps[t])
      check($sformatf("gap of (r0,w1) on type %s", type_shape(t).name),
            transparent_gap(t, element('{OP_R0, OP_W1})), gaps[t]);

    cfg = single_collar(0, 0, 0);
    cfg.transparent = 1;
    plan = new(cfg);
    check("type A passes", plan.passes.size(), 2);
    check("type A prediction slots", plan.passes[0].slot_count, 81_920);
    check("type A test slots", plan.passes[1].slot_count, 475_137);
    check("type A test pass begins after the prediction pass's fail return",
          plan.passes[1].begin_cycle, plan.passes[0].begin_cycle + 3 + 81_920 - 1 + 4 + 3 + 1);

    // Program check examples
    default_program(0, program_elements);
    check("March C- transparent form", transparent_ok(program_elements, 1), 1);
    check("March C- with its element 0", transparent_ok(program_elements, 0), 0);
    default_program(1, program_elements);
    check("diagnosis sequence", transparent_ok(program_elements, 0), 0);
    default_program(3, program_elements);
    check("TCAM sequence", transparent_ok(program_elements, 0), 0);
    program_elements = '{element('{OP_R0, OP_W1}), element('{OP_R0, OP_W0})};
    check("(r0,w1) (r0,w0)", transparent_ok(program_elements), 0);
    program_elements = '{element('{OP_R0, OP_W1}, 0, 0, 0, 0, 2), element('{OP_R1, OP_W0})};
    check("(r0,w1) twice, (r1,w0)", transparent_ok(program_elements), 0);
    program_elements = '{element('{OP_R0, OP_W1})};
    check("(r0,w1) alone", transparent_ok(program_elements), 0);
    program_elements = '{element('{OP_R0, OP_W1}), pause_element(1, 3), element('{OP_R1, OP_W0})};
    check("(r0,w1) pause (r1,w0)", transparent_ok(program_elements), 1);

    // The ideal design on small memories: March C- and a user program pass
    // and leave the contents, and a stuck cell fails the signature check
    cfg = new(3, 0);
    cfg.collar_en = 16'h3000;
    play_transparent("ideal March C- on G", cfg, 0);
    cfg = new(0, 2);
    cfg.collar_en = 16'h0300;
    valid_user_program(cfg);
    play_transparent("ideal user program on C", cfg, 0);
    cfg = new(3, 0);
    cfg.collar_en = 16'h1000;
    cmb_tb_pkg::add_fault_text("60 saf 0 17 40 1");
    play_transparent("ideal March C- on G with a stuck cell", cfg, 1);
    cmb_tb_pkg::clear_faults();

    read_reg(ID, data);
    check("ID", data, 32'hC3B1_0103);
    for (int g = 0; g < GROUPS; g++)
      check_reg($sformatf("PROG_SUMMARY reset group %0d", g), seq_reg(g, PROG_SUMMARY),
                32'h0001_0500);
  endtask

  // Transparent March C- on every group and every memory type, fault-free
  function automatic void transparent_groups(bit sequential, ref run_config cfgs[$]);
    bit [15:0] collars[GROUPS];
    cfgs.delete();
    if (sequential) collars = '{16'h0040, 16'h0104, 16'h0202, 16'h2022};
    else collars = '{16'h0113, 16'h0220, 16'h0301, 16'h1111};
    for (int g = 0; g < GROUPS; g++) begin
      run_config cfg = new(g, 0);
      cfg.collar_en = collars[g];
      cfg.sequential = sequential;
      cfgs.push_back(cfg);
    end
  endfunction

  task automatic test_transparent_marchc(bit sequential);
    run_config cfgs[$];
    run_plan plans[$];
    transparent_groups(sequential, cfgs);
    run_transparent(cfgs, 0, plans);
    check_all_passed(plans);
  endtask

  // Span of a transparent (r0,w1) element on type A, measured as
  // element_timing_a measures an ordinary one
  task automatic test_transparent_timing_a();
    run_config cfg = single_collar(0, 0, 2);
    run_config cfgs[$];
    run_plan plans[$];
    element_t program_elements[$];
    int first = 0;
    int count, n, k, gap;
    longint unsigned span;
    shape_t a = type_shape(0);
    program_elements.push_back(element('{OP_R0, OP_W1}));
    program_elements.push_back(element('{OP_R1, OP_W0}));
    set_program(cfg, program_elements);
    cfgs.push_back(cfg);
    run_transparent(cfgs, 0, plans);
    check_all_passed(plans);

    // Element 0 of the test pass follows the prediction pass's reads
    n = words(0);
    k = 2;
    gap = transparent_gap(0, program_elements[0]);
    foreach (plans[0].passes[0].slots[s]) if (!plans[0].passes[0].slots[s].pause) first++;
    count = 0;
    foreach (plans[0].passes[1].slots[s])
      if (!plans[0].passes[1].slots[s].pause && plans[0].passes[1].slots[s].element == 0) count++;
    check("element 0 operations in the test pass", count, k * n);
    if (first + count > cmb_tb_pkg::pin_log[0].size()) begin
      fail_case("element 0 at the pins", "all operations", "missing");
      return;
    end
    span = cmb_tb_pkg::pin_log[0][first+count-1].cycle - cmb_tb_pkg::pin_log[0][first].cycle + 1
        + 3 + a.in_stages + a.out_stages;
    $display("RESULT transparent element timing type A: k=%0d g=%0d N=%0d span=%0d cycles (formula (k+g)*N+6 = %0d)",
             k, gap, n, span, (k + gap) * n + 6);
    check("gap", gap, 5);
    check("transparent element span", span, 7 * 16_384 + 6);
  endtask

  // Programs that break the program check: refused for every enabled collar
  task automatic run_refused(string what, run_config cfg);
    run_config cfgs[$];
    run_plan plans[$];
    bit [31:0] data;
    cfgs.push_back(cfg);
    $display("refused program: %s", what);
    run_transparent(cfgs, 0, plans);
    check({what, ": planned invalid"}, plans[0].invalid_map, cfg.collar_en);
    check({what, ": INVALID_MAP"}, models[cfg.group].invalid_map, cfg.collar_en);
    read_reg(seq_reg(cfg.group, PROG_SUMMARY), data);
    check({what, ": PROG_SUMMARY[16]"}, data[16], 0);
    read_reg(seq_reg(cfg.group, SEQ_STATUS), data);
    check({what, ": SEQ_STATUS invalid"}, data[4], 1);
    for (int c = 0; c < collar_count(cfg.group); c++) begin
      bit [63:0] wide;
      if (!cfg.collar_en[c]) continue;
      check({what, $sformatf(": pin operations of collar %0d", c)},
            cmb_tb_pkg::pin_log[instance_of(cfg.group, c)].size(), 0);
      ring_read(cfg.group, c, REG_STATUS, wide);
      check({what, $sformatf(": STATUS of collar %0d", c)}, wide, 16'h0009);
    end
  endtask

  function automatic run_config refused_config(element_t program_elements[$]);
    run_config cfg = new(0, 2);
    cfg.collar_en = 16'h0111;
    cfg.pause[0] = 20;
    cfg.user_mask = random_word();
    set_program(cfg, program_elements);
    return cfg;
  endfunction

  // A valid program with repeats, pauses, both directions, element
  // polarity, other address modes and a read without compare
  function automatic void valid_user_program(run_config cfg);
    element_t program_elements[$];
    element_t e;
    e = element('{OP_R0, OP_R0, OP_W1, OP_R1}, 0, 0, 1);
    e.pause = 2;
    program_elements.push_back(e);
    program_elements.push_back(pause_element(1, 3));
    e = element('{OP_R1, OP_W0, OP_R0_UNCOMPARED, OP_W1}, 1, 0, 2, 0, 2);
    e.mode = 1;
    program_elements.push_back(e);
    e = element('{OP_R0, OP_W1}, 0, 0, 0, 1);
    e.mode = 2;
    e.stride = 2;
    e.pause = 3;
    program_elements.push_back(e);
    program_elements.push_back(element('{OP_R0, OP_R0_UNCOMPARED}, 1, 0, 0, 0, 2));
    set_program(cfg, program_elements);
    cfg.pause = '{11, 7, 5};
  endfunction

  task automatic test_transparent_programs();
    element_t e;
    run_config cfg;
    run_config cfgs[$];
    run_plan plans[$];

    run_refused("(r0,w1) (r0,w0)", refused_config('{element('{OP_R0, OP_W1}),
                                                   element('{OP_R0, OP_W0})}));
    run_refused("(r0,w1) with two repeats, (r1,w0)",
                refused_config('{element('{OP_R0, OP_W1}, 0, 0, 0, 0, 2),
                                 element('{OP_R1, OP_W0})}));
    run_refused("masked operation", refused_config('{element('{OP_R0, OP_W1 | OP_MASKED}),
                                                    element('{OP_R1, OP_W0})}));
    e = element('{OP_R1, OP_W0});
    e.diagnosis = 1;
    run_refused("diagnosis element", refused_config('{element('{OP_R0, OP_W1}), e}));
    run_refused("element beginning with a write", refused_config('{element('{OP_W0}),
                                                                 element('{OP_R0, OP_W1}),
                                                                 element('{OP_R1, OP_W0})}));
    cfg = new(0, 1);
    cfg.collar_en = 16'h0111;
    run_refused("diagnosis sequence", cfg);

    // Valid program on one collar of each group
    cfgs.delete();
    for (int g = 0; g < GROUPS; g++) begin
      cfg = new(g, 2);
      cfg.collar_en = g == 0 ? 16'h0100 : g == 1 ? 16'h0010 : g == 2 ? 16'h0200 : 16'h1000;
      valid_user_program(cfg);
      cfgs.push_back(cfg);
    end
    run_transparent(cfgs, 0, plans);
    check_all_passed(plans);
  endtask

  // Abort in the test pass of the first of two collars in a sequential run.
  // The first collar keeps altered with its contents partly complemented, the
  // second one never started.
  task automatic test_transparent_abort();
    run_config cfg = new(3, 0);
    run_config cfgs[$];
    run_plan plan;
    word_t predicted[];
    string difference;
    bit [31:0] status;
    bit [63:0] wide;
    longint signed offset;
    longint unsigned last_issue;
    int inst = instance_of(3, 12);
    int n = words(6);
    int count;
    cfg.collar_en = 16'h3000;
    cfg.sequential = 1;
    cfg.transparent = 1;
    cfgs.push_back(cfg);
    fill_groups(cfgs);
    plan = new(cfg);
    configure(cfg);
    cmb_tb_pkg::clear_pin_log();
    write_reg(SCHED_CTRL, {19'b0, 5'b01000, 8'h05});
    do cmb_tb_top.wait_cycles(50);
    while (cmb_tb_pkg::pin_log[inst].size() < 5 * n + 600);
    write_reg(SCHED_CTRL, 32'h0000_0002);
    do begin
      cmb_tb_top.wait_cycles(100);
      read_reg(SCHED_STATUS, status);
    end while (!status[1]);

    read_reg(seq_reg(3, SEQ_STATUS), status);
    check("SEQ_STATUS done and aborted", status[3:0], 4'b1010);
    check_reg("DONE_MAP", seq_reg(3, DONE_MAP), 0);
    ring_read(3, 12, REG_STATUS, wide);
    check("STATUS of the aborted collar", wide, 16'h0100);
    ring_read(3, 13, REG_STATUS, wide);
    check("STATUS of the collar that never started", wide, 16'h0000);
    check("operations of the collar that never started", cmb_tb_pkg::pin_log[inst+1].size(), 0);

    // Writes up to the last operation at the pins, against the model
    offset = longint'(cmb_tb_pkg::pin_log[inst][0].cycle) - longint'(plan.passes[0].begin_cycle + 4);
    last_issue = cmb_tb_pkg::pin_log[inst][$].cycle - 1 - offset;
    $display("abort: %0d operations of collar 12, the last issued in plan cycle %0d",
             cmb_tb_pkg::pin_log[inst].size(), last_issue);
    models[3].predict_contents(plan, 12, found_contents[inst], predicted, last_issue + 1);
    count = cmb_tb_pkg::mem_compare(inst, predicted, difference);
    if (count != 0)
      fail_case("contents of the aborted collar", "as the model predicts",
                $sformatf("%0d words differ, first %s", count, difference));
    count = cmb_tb_pkg::mem_compare(inst, found_contents[inst], difference);
    check_true("aborted collar partly complemented", count > 0 && count < n);
    count = cmb_tb_pkg::mem_compare(inst + 1, found_contents[inst+1], difference);
    check("words changed in the collar that never started", count, 0);

    // The STATUS clear ends altered
    ring_write(3, 12, REG_STATUS, 64'h40);
    ring_read(3, 12, REG_STATUS, wide);
    check("STATUS after the clear", wide, 16'h0000);
  endtask

  `CMB_LISTED_TEST("transparent_model_check", test_transparent_model_check())
  `CMB_LISTED_TEST("transparent_marchc_parallel", test_transparent_marchc(0))
  `CMB_LISTED_TEST("transparent_marchc_sequential", test_transparent_marchc(1))
  `CMB_LISTED_TEST("transparent_timing_a", test_transparent_timing_a())
  `CMB_LISTED_TEST("transparent_programs", test_transparent_programs())
  `CMB_LISTED_TEST("transparent_abort", test_transparent_abort())
