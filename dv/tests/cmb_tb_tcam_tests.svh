// Ternary CAM tests, included in cmb_tb_tests

  localparam int TCAM_FIRST = 16;
  localparam int TCAM_ENTRIES = 256;
  localparam int TCAM_TYPE = 7;
  localparam int TCAM_PROGRAM = 3;
  localparam int TCAM_SLOTS = 7168;
  localparam int TCAM_SEARCHES = 2560;
  localparam bit [31:0] TCAM_SUMMARY = 32'h000E_0F00;
  localparam bit [17:0] TCAM_BOTH = 18'h3_0000;
  localparam bit [11:0] DEMAND2 = 12'h028;
  localparam bit [15:0] WEIGHT16 = 16'h0140;

  // TCAM index on the search buses, and bus position
  function automatic int tcam_index(int collar);
    return collar - TCAM_FIRST;
  endfunction

  function automatic int tcam_instance(int collar);
    return instance_of(TCAM_GROUP, collar);
  endfunction

  // Search pins, watched at every falling edge. The results must equal the
  // macro's in every cycle, because they pass through the block unflopped.
  longint unsigned tcam_searches[2][$];
  longint unsigned tcam_accesses[2][$];
  longint unsigned tcam_test_searches[2][$];
  longint unsigned tcam_test_accesses[2][$];
  bit [cmb_tb_pkg::CMB_INSTANCES-1:0] tests_seen = '0;
  int unsigned result_mismatches = 0;
  int unsigned idle_key_changes = 0;
  bit [63:0] last_key = '0;
  bit [1:0] last_test = '0;

  always @(negedge cmb_tb_top.clk) begin
    for (int t = 0; t < 2; t++) begin
      automatic int inst = cmb_tb_pkg::CMB_SRAMS + t;
      if (cmb_tb_top.mem_search[t] === 1'b1) tcam_searches[t].push_back(cmb_tb_pkg::cycle);
      if (cmb_tb_top.mem_search[t] === 1'b1 || cmb_tb_top.mem_me[inst] === 1'b1)
        tcam_accesses[t].push_back(cmb_tb_pkg::cycle);
      if (cmb_tb_top.mem_test[inst] === 1'b1) begin
        if (cmb_tb_top.mem_search[t] === 1'b1) tcam_test_searches[t].push_back(cmb_tb_pkg::cycle);
        if (cmb_tb_top.mem_search[t] === 1'b1 || cmb_tb_top.mem_me[inst] === 1'b1)
          tcam_test_accesses[t].push_back(cmb_tb_pkg::cycle);
      end
      if (last_test[t] && cmb_tb_top.mem_test[inst] === 1'b1 && cmb_tb_top.mem_search[t] !== 1'b1
          && cmb_tb_top.mem_key[32*t+:32] !== last_key[32*t+:32])
        idle_key_changes++;
      last_test[t] = cmb_tb_top.mem_test[inst] === 1'b1;
    end
    last_key = cmb_tb_top.mem_key;
    tests_seen |= cmb_tb_top.mem_test;
    if (cmb_tb_top.func_hit !== cmb_tb_top.mem_hit
        || cmb_tb_top.func_multi_hit !== cmb_tb_top.mem_multi_hit
        || cmb_tb_top.func_index !== cmb_tb_top.mem_index)
      result_mismatches++;
  end

  function automatic void clear_tcam_watch();
    for (int t = 0; t < 2; t++) begin
      tcam_searches[t].delete();
      tcam_accesses[t].delete();
      tcam_test_searches[t].delete();
      tcam_test_accesses[t].delete();
    end
    tests_seen = '0;
  endfunction

  function automatic void check_tcam_watch(string what);
    check({what, ": search results at the functional side"}, result_mismatches, 0);
    check({what, ": key changes without a search in test"}, idle_key_changes, 0);
  endfunction

  // Entry words and an independent search over them
  typedef struct {
    bit [31:0] value;
    bit [31:0] care;
    bit valid;
  } tcam_entry_t;

  typedef struct {
    bit hit;
    bit multi_hit;
    bit [7:0] index;
  } lookup_t;

  function automatic word_t tcam_word(tcam_entry_t e);
    word_t w = '0;
    w[31:0] = e.value;
    w[63:32] = e.care;
    w[64] = e.valid;
    return w;
  endfunction

  function automatic tcam_entry_t tcam_entry_of(word_t w);
    tcam_entry_t e;
    e.value = w[31:0];
    e.care = w[63:32];
    e.valid = w[64];
    return e;
  endfunction

  function automatic lookup_t search_entries(tcam_entry_t entries[TCAM_ENTRIES], bit [31:0] key);
    lookup_t o = '{default: 0};
    int count = 0;
    for (int e = TCAM_ENTRIES - 1; e >= 0; e--)
      if (entries[e].valid && ((entries[e].value ^ key) & entries[e].care) == 0) begin
        count++;
        o.index = e;
      end
    o.hit = count > 0;
    o.multi_hit = count > 1;
    return o;
  endfunction

  function automatic void tcam_contents(int collar, output tcam_entry_t entries[TCAM_ENTRIES]);
    for (int e = 0; e < TCAM_ENTRIES; e++)
      entries[e] = tcam_entry_of(cmb_tb_pkg::mem_peek(tcam_instance(collar), e));
  endfunction

  // Functional search through the testbench top, against the contents the
  // memory model holds
  task automatic functional_search(string what, int collar, bit [31:0] key,
                                   tcam_entry_t entries[TCAM_ENTRIES]);
    lookup_t expected = search_entries(entries, key);
    lookup_t seen;
    cmb_tb_top.func_lookup(tcam_instance(collar), key, seen.hit, seen.multi_hit, seen.index);
    check($sformatf("%s: collar %0d key 'h%08h hit", what, collar, key), seen.hit, expected.hit);
    check($sformatf("%s: collar %0d key 'h%08h multi-hit", what, collar, key), seen.multi_hit,
          expected.multi_hit);
    check($sformatf("%s: collar %0d key 'h%08h index", what, collar, key), seen.index,
          expected.index);
    check($sformatf("%s: collar %0d key 'h%08h, TCAM model's outcome", what, collar, key),
          cmb_scoreboard::predict_search(tcam_instance(collar), key),
          outcome_word(expected.hit, expected.multi_hit, expected.index));
  endtask

  // Programs
  function automatic element_t tcam_shaped(bit [3:0] ops[$], bit down, bit later, int background);
    element_t e = tcam_element(ops, down, later);
    e.background = background;
    return e;
  endfunction

  // The TCAM sequence as a user program, every element in diagnosis mode
  function automatic void tcam_diagnosis_program(ref element_t program_elements[$]);
    default_program(TCAM_PROGRAM, program_elements);
    foreach (program_elements[e]) program_elements[e].diagnosis = 1'b1;
  endfunction

  function automatic run_config tcam_run(bit [17:0] collars, int program_select,
                                         bit sequential = 0);
    run_config cfg = new(TCAM_GROUP, program_select);
    cfg.collar_en = collars;
    cfg.sequential = sequential;
    cfg.user_mask = '0;
    cfg.user_bg_a = '0;
    cfg.user_bg_b = '0;
    return cfg;
  endfunction

  // Collars of group 2 that an invalid run must leave alone
  task automatic check_untouched(string what, bit [17:0] collars);
    for (int c = 0; c < collar_count(TCAM_GROUP); c++) begin
      int inst = instance_of(TCAM_GROUP, c);
      if (!collars[c]) continue;
      check($sformatf("%s: operations at the pins of collar %0d", what, c),
            cmb_tb_pkg::pin_log[inst].size(), 0);
      check($sformatf("%s: mem_test of collar %0d", what, c), tests_seen[inst], 0);
      if (c >= TCAM_FIRST)
        check($sformatf("%s: accesses and searches of collar %0d", what, c),
              tcam_accesses[tcam_index(c)].size(), 0);
    end
  endtask

  task automatic check_collar_status(string what, int collar, bit [15:0] expected);
    bit [63:0] wide;
    ring_read(TCAM_GROUP, collar, REG_STATUS, wide);
    check($sformatf("%s: STATUS of collar %0d", what, collar), wide, expected);
  endtask

  // Tests

  // Program 3 on both TCAMs with collars of types D and E enabled beside
  // them. The D and E collars are invalid (rule 7) and stay functional.
  task automatic test_tcam_program(bit sequential);
    bit [17:0] sram_collars = 18'h0_8181;
    run_config cfg = tcam_run(TCAM_BOTH | sram_collars, TCAM_PROGRAM, sequential);
    run_plan plan;
    bit [31:0] data;
    string what = sequential ? "sequential TCAM sequence" : "parallel TCAM sequence";
    // The sequence is exact for any USER_MASK, so the parallel run takes a random one
    if (!sequential) cfg.user_mask = random_word();
    clear_tcam_watch();
    run_one(cfg, 1, plan);

    check({what, ": INVALID_MAP prediction"}, plan.invalid_map, sram_collars);
    check_reg({what, ": INVALID_MAP"}, seq_reg(TCAM_GROUP, INVALID_MAP), sram_collars);
    check_reg({what, ": DONE_MAP"}, seq_reg(TCAM_GROUP, DONE_MAP), TCAM_BOTH | sram_collars);
    check_reg({what, ": FAIL_MAP"}, seq_reg(TCAM_GROUP, FAIL_MAP), 0);
    check_reg({what, ": PROG_SUMMARY"}, seq_reg(TCAM_GROUP, PROG_SUMMARY), TCAM_SUMMARY);
    check_reg({what, ": CYCLE_LO"}, seq_reg(TCAM_GROUP, CYCLE_LO), TCAM_SLOTS);
    read_reg(seq_reg(TCAM_GROUP, SEQ_STATUS), data);
    check({what, ": SEQ_STATUS done, invalid and no fail"}, data[4:0], 5'b10010);
    check({what, ": SEQ_STATUS type"}, data[22:20], TCAM_TYPE);
    if (sequential) begin
      check({what, ": SEQ_STATUS collar"}, data[19:16], 17 & 15);
      check({what, ": SEQ_STATUS collar_high"}, data[23], 1);
    end
    for (int c = TCAM_FIRST; c < TCAM_FIRST + 2; c++) begin
      check_true($sformatf("%s: collar %0d passed", what, c), models[TCAM_GROUP].collars[c].passed);
      check_collar_status(what, c, 16'h0003);
      check($sformatf("%s: searches at the pins of collar %0d", what, c),
            tcam_searches[tcam_index(c)].size(), TCAM_SEARCHES);
    end
    for (int c = 0; c < TCAM_FIRST; c++) if (sram_collars[c]) check_collar_status(what, c, 16'h0009);
    check_untouched(what, sram_collars);

    // A parallel pass searches both TCAMs in the same cycles
    if (!sequential && tcam_searches[0].size() == tcam_searches[1].size())
      foreach (tcam_searches[0][k])
        if (tcam_searches[0][k] != tcam_searches[1][k]) begin
          fail_case($sformatf("%s: search %0d of both TCAMs", what, k), "same cycle",
                    $sformatf("cycles %0d and %0d", tcam_searches[0][k], tcam_searches[1][k]));
          break;
        end
    if (sequential && tcam_searches[0].size() != 0 && tcam_searches[1].size() != 0)
      check_true({what, ": collar 17 searches after collar 16"},
                 tcam_searches[1][0] > tcam_searches[0][$]);
    check_tcam_watch(what);
  endtask

  // Fault tests. Each fault file puts one fault on each TCAM. Program 3 runs
  // in parallel and is checked against the model and against the first
  // failing search that the TCAM sequence gives for the fault, then the
  // sequence in diagnosis mode logs every failing search of both collars.
  typedef struct {
    int collar;
    bit detected;
    int element;
    int operation;
    int address;
    int low_bit;
    int bit_count;
  } first_fail_t;

  // The model's DIAGNOSIS of a collar against the expected first failure
  function automatic void check_model_first_fail(string what, first_fail_t f);
    collar_model collar = models[TCAM_GROUP].collars[f.collar];
    check($sformatf("%s: collar %0d detected", what, f.collar), collar.fail, f.detected);
    if (!f.detected || f.element < 0) return;
    check($sformatf("%s: first failing element, collar %0d", what, f.collar), collar.diag_element,
          f.element);
    check($sformatf("%s: first failing operation, collar %0d", what, f.collar),
          collar.diag_operation, f.operation);
    check($sformatf("%s: first failing entry, collar %0d", what, f.collar), collar.diag_addr,
          f.address);
    check($sformatf("%s: low failing bit, collar %0d", what, f.collar), collar.diag_low_bit,
          f.low_bit);
    check($sformatf("%s: failing bit count, collar %0d", what, f.collar), collar.diag_bit_count,
          f.bit_count);
  endfunction

  task automatic check_first_fail(string what, first_fail_t f);
    collar_model collar = models[TCAM_GROUP].collars[f.collar];
    bit [63:0] wide;
    check($sformatf("%s: collar %0d detected", what, f.collar), collar.fail, f.detected);
    $display("%s: collar %0d %s", what, f.collar, collar.fail ? "detected" : "not detected");
    if (!f.detected || f.element < 0) return;
    ring_read(TCAM_GROUP, f.collar, REG_DIAG, wide);
    check($sformatf("%s: DIAGNOSIS valid, collar %0d", what, f.collar), wide[0], 1);
    check($sformatf("%s: first failing element, collar %0d", what, f.collar), wide[5:1], f.element);
    check($sformatf("%s: first failing operation, collar %0d", what, f.collar), wide[8:6],
          f.operation);
    check($sformatf("%s: first failing entry, collar %0d", what, f.collar), wide[28:13], f.address);
    check($sformatf("%s: low failing bit, collar %0d", what, f.collar), wide[36:29], f.low_bit);
    check($sformatf("%s: failing bit count, collar %0d", what, f.collar), wide[44:37], f.bit_count);
  endtask

  task automatic tcam_fault_runs(string what, string fault_file, first_fail_t expected[$]);
    run_config cfg;
    run_plan plan;
    element_t program_elements[$];
    bit saw_last = 0;
    int last_element;
    cmb_tb_pkg::clear_faults();
    cmb_tb_pkg::load_fault_file(fault_file);

    cfg = tcam_run(TCAM_BOTH, TCAM_PROGRAM);
    clear_tcam_watch();
    run_groups_one(cfg, 1, plan);
    foreach (expected[k]) check_first_fail(what, expected[k]);

    // Diagnosis run, logging every failing search of both passes
    cfg = tcam_run(TCAM_BOTH, 2);
    tcam_diagnosis_program(program_elements);
    set_program(cfg, program_elements);
    last_element = program_elements.size() - 1;
    run_groups_one(cfg, 1, plan);
    check_true({what, ": records logged"}, logged[TCAM_GROUP].size() > 0);
    foreach (logged[TCAM_GROUP][k]) begin
      bit [DLOG_WORDS*32-1:0] r = logged[TCAM_GROUP][k];
      if (r[40:36] == last_element && r[63:48] == TCAM_ENTRIES - 1) saw_last = 1;
      check($sformatf("%s: record %0d collar_high", what, k), r[67], 1);
      if (r[40:36] >= 6)
        check($sformatf("%s: record %0d failing bits above the outcome", what, k),
              r[96+10+:WORD_W-10], 0);
    end
    check_true({what, ": a failure at entry 255 in the last element"}, saw_last);
    $display("%s: %0d records logged", what, logged[TCAM_GROUP].size());
    check_tcam_watch(what);
  endtask

  // A failing run through the same path as run_one
  task automatic run_groups_one(run_config cfg, bit expect_fail, output run_plan plan);
    run_config cfgs[$];
    run_plan plans[$];
    cfgs.push_back(cfg);
    run_groups(cfgs, 1, expect_fail, plans);
    plan = plans[0];
  endtask

  // Fault files and the first failing search of each collar under program 3
  typedef struct {
    string name;
    string path;
    first_fail_t expected[2];
  } fault_group_t;

  function automatic void fault_groups(ref fault_group_t groups[$]);
    groups = '{
        '{"comparator faults", "dv/tests/cases/tcam_comparator.flt",
          '{'{16, 1, 9, 0, 5, 0, 1}, '{17, 1, 10, 0, 254, 1, 1}}},
        '{"match line faults", "dv/tests/cases/tcam_match_line.flt",
          '{'{16, 1, 6, 0, 0, 0, 1}, '{17, 1, 7, 1, 255, 0, 9}}},
        '{"index faults", "dv/tests/cases/tcam_index.flt",
          '{'{16, 1, 7, 1, 254, 2, 1}, '{17, 1, 7, 1, 255, 9, 1}}},
        '{"multi-hit faults", "dv/tests/cases/tcam_multi_hit.flt",
          '{'{16, 1, 7, 1, 254, 1, 1}, '{17, 1, 6, 0, 0, 1, 1}}},
        '{"stored-cell faults", "dv/tests/cases/tcam_cells.flt",
          '{'{16, 1, 1, 0, 10, 3, 1}, '{17, 1, -1, 0, 0, 0, 0}}}
    };
  endfunction

  // Comparator of entry 37 bit 5 stuck at match: the walking key of entry 5
  // of element 9 hits entry 37. Comparator of entry 255 bit 31 stuck at
  // mismatch: in element 10 entry 254 is then the only match, so multi-hit
  // is missing there.
  //
  // Match line of entry 100 stuck at match: the first walking key of element
  // 6 hits. Match line of entry 255 stuck at mismatch: the first search of
  // element 7 misses, which fails the hit and the whole index.
  //
  // Index bit 0 stuck at 1 fails first at entry 254 of element 7, index bit
  // 7 stuck at 0 at entry 255. Multi-hit stuck at 0 fails first at entry 254
  // of element 7, stuck at 1 at the first walking key of element 6.
  //
  // Of the stored-cell primitives, the value bit 3 of entry 10 stuck at 1 is
  // the first failing read of collar 16, in the r0 of element 1. Collar 17's
  // first failure is left to the model.
  task automatic test_tcam_faults(int index);
    fault_group_t groups[$];
    first_fail_t expected[$];
    fault_groups(groups);
    foreach (groups[index].expected[k]) expected.push_back(groups[index].expected[k]);
    tcam_fault_runs(groups[index].name, groups[index].path, expected);
  endtask

  // The model and the TCAM model against the figures of the specification,
  // with each fault file's first failure played on an ideal design
  task automatic play_tcam(string what, run_config cfg, output run_plan plan);
    data_table table_ = new();
    plan = new(cfg);
    table_.build(cfg);
    cmb_scoreboard::play_plan(plan, table_);
    cmb_scoreboard::test_name = test_name;
    cmb_scoreboard::seed = seed;
    if (!cmb_scoreboard::check_run(plan, models[TCAM_GROUP], table_))
      fail_case({what, ": stream of the ideal design"}, "predicted stream", cmb_scoreboard::mismatch);
    cmb_tb_pkg::clear_pin_log();
  endtask

  task automatic test_tcam_model_check();
    element_t program_elements[$];
    element_t shaped[$];
    bit shaped_valid[$];
    fault_group_t groups[$];
    run_plan plan;

    default_program(TCAM_PROGRAM, program_elements);
    check("TCAM sequence elements", program_elements.size(), 16);
    check("TCAM sequence summary", prog_summary(program_elements, TCAM_PROGRAM), TCAM_SUMMARY);
    check("TCAM sequence reads and searches", compare_read_count(program_elements), 15);
    check("TCAM sequence valid on type H", program_valid(TYPE_H, program_elements), 1);
    check("TCAM sequence valid on type D", program_valid(3, program_elements), 0);
    check("TCAM sequence valid on type E", program_valid(4, program_elements), 0);
    plan = new(tcam_run(TCAM_BOTH | 18'h0_8181, TCAM_PROGRAM));
    check("parallel plan passes", plan.passes.size(), 1);
    check("parallel plan invalid collars", plan.invalid_map, 18'h0_8181);
    if (plan.passes.size() != 0) check("TCAM sequence slots", plan.passes[0].slot_count, TCAM_SLOTS);
    plan = new(tcam_run(TCAM_BOTH, TCAM_PROGRAM, 1));
    check("sequential plan passes", plan.passes.size(), 2);
    check("type H latency", latency(TYPE_H), 2);
    check("group 2 datalog depth", datalog_depth(TCAM_GROUP), 17);
    check("weight number of collar 17", weight_number(TCAM_GROUP, 17), 67);

    // Element forms with the array polarity 0 that an exact w0 leaves
    shaped = '{tcam_element('{OP_S0, OP_W1}, 0, 1), tcam_element('{OP_W1, OP_S1}, 1, 1),
               tcam_element('{OP_S0, OP_W1}, 1, 1), tcam_element('{OP_W1, OP_S1}, 0, 1),
               tcam_shaped('{OP_W0, OP_N0}, 0, 0, 1), tcam_shaped('{OP_W0, OP_N0}, 0, 0, 2),
               tcam_shaped('{OP_W0, OP_N0}, 0, 0, 3), tcam_element('{OP_N1, OP_N0})};
    shaped_valid = '{1, 1, 0, 0, 0, 0, 1, 1};
    foreach (shaped[k]) begin
      element_t candidate[$];
      candidate.push_back(tcam_element('{OP_W0}));
      candidate.push_back(shaped[k]);
      check($sformatf("element form %0d on type H", k), program_valid(TYPE_H, candidate),
            shaped_valid[k]);
    end

    // Each fault file on an ideal design
    fault_groups(groups);
    foreach (groups[g]) begin
      cmb_tb_pkg::clear_faults();
      cmb_tb_pkg::load_fault_file(groups[g].path);
      play_tcam({"ideal, ", groups[g].name}, tcam_run(TCAM_BOTH, TCAM_PROGRAM), plan);
      foreach (groups[g].expected[k]) begin
        collar_model collar = models[TCAM_GROUP].collars[groups[g].expected[k].collar];
        check_model_first_fail({"ideal, ", groups[g].name}, groups[g].expected[k]);
        $display("ideal, %s: collar %0d %s, first at element %0d operation %0d entry %0d, bits %0d from %0d",
                 groups[g].name, groups[g].expected[k].collar, collar.fail ? "fails" : "passes",
                 collar.diag_element, collar.diag_operation, collar.diag_addr,
                 collar.diag_bit_count, collar.diag_low_bit);
      end
    end
    cmb_tb_pkg::clear_faults();
    play_tcam("ideal, fault-free", tcam_run(TCAM_BOTH, TCAM_PROGRAM), plan);
    for (int c = TCAM_FIRST; c < TCAM_FIRST + 2; c++)
      check_true($sformatf("ideal, fault-free: collar %0d passed", c),
                 models[TCAM_GROUP].collars[c].passed);

    // The user programs of the timing, form and stall tests
    begin
      run_config cfg;
      element_t timing[$];
      element_t stall[$];
      first_fail_t first_miss = '{16, 1, 1, 0, 0, 0, 2};
      timing = '{tcam_element('{OP_W0}), tcam_element('{OP_S0, OP_W1, OP_N1}, 0, 1)};
      cfg = tcam_run(18'h1_0000, 2);
      set_program(cfg, timing);
      play_tcam("ideal, timing program", cfg, plan);
      check_true("ideal, timing program passed", models[TCAM_GROUP].collars[16].passed);
      for (int k = 0; k < 2; k++) begin
        element_t form[$];
        form = '{tcam_element('{OP_W0}), shaped[k]};
        cfg = tcam_run(TCAM_BOTH, 2);
        set_program(cfg, form);
        play_tcam($sformatf("ideal, element form %0d", k), cfg, plan);
        check_true($sformatf("ideal, element form %0d passed", k),
                   models[TCAM_GROUP].collars[17].passed);
      end
      stall = '{element('{OP_W0}), tcam_element('{OP_S0, OP_W1}, 0, 1)};
      stall[1].diagnosis = 1;
      cfg = tcam_run(18'h1_0000, 2);
      set_program(cfg, stall);
      play_tcam("ideal, searches over invalid entries", cfg, plan);
      check_model_first_fail("ideal, searches over invalid entries", first_miss);
    end
  endtask

  // A search element of three operations measured from its first issue to
  // its last compare register. Element 0 leaves exact entries of value 0.
  task automatic test_tcam_element_timing();
    run_config cfg = tcam_run(18'h1_0000, 2);
    run_plan plan;
    element_t program_elements[$];
    int k = 3;
    longint unsigned span;
    program_elements.push_back(tcam_element('{OP_W0}));
    program_elements.push_back(tcam_element('{OP_S0, OP_W1, OP_N1}, 0, 1));
    set_program(cfg, program_elements);
    clear_tcam_watch();
    run_one(cfg, 1, plan);
    check_true("element timing run passed", models[TCAM_GROUP].collars[16].passed);
    if (tcam_accesses[0].size() != TCAM_ENTRIES + k * TCAM_ENTRIES) begin
      fail_case("operations of the search element at the pins", $sformatf("%0d", k * TCAM_ENTRIES),
                $sformatf("%0d", tcam_accesses[0].size() - TCAM_ENTRIES));
      return;
    end
    for (int j = TCAM_ENTRIES + 1; j < tcam_accesses[0].size(); j++)
      if (tcam_accesses[0][j] != tcam_accesses[0][j-1] + 1) begin
        fail_case($sformatf("operation %0d of the search element", j - TCAM_ENTRIES),
                  $sformatf("cycle %0d", tcam_accesses[0][j-1] + 1),
                  $sformatf("cycle %0d", tcam_accesses[0][j]));
        break;
      end
    // Issue is one cycle before the pins, the compare register 3 + I + O after issue
    span = tcam_accesses[0][$] - tcam_accesses[0][TCAM_ENTRIES] + 1 + 3 + 2;
    $display("RESULT element timing type H: k=%0d N=%0d span=%0d cycles (k*N+5, limit k*N+6)", k,
             TCAM_ENTRIES, span);
    check("search element span", span, k * TCAM_ENTRIES + 5);
    check("searches of the element", tcam_searches[0].size(), 2 * TCAM_ENTRIES);
  endtask

  // Refused shapes and operations: each program is invalid on type H and
  // moves no pin. The valid forms run first, so the refusals are not the
  // program's other elements.
  task automatic tcam_shape_run(string what, element_t shaped, bit valid, bit ordinary_first = 0);
    run_config cfg = tcam_run(TCAM_BOTH, 2);
    run_plan plan;
    element_t program_elements[$];
    if (ordinary_first) program_elements.push_back(element('{OP_W0}));
    else program_elements.push_back(tcam_element('{OP_W0}));
    program_elements.push_back(shaped);
    set_program(cfg, program_elements);
    clear_tcam_watch();
    run_one(cfg, 1, plan);
    check({what, ": INVALID_MAP"}, models[TCAM_GROUP].invalid_map, valid ? 18'h0 : TCAM_BOTH);
    check({what, ": INVALID_MAP prediction"}, plan.invalid_map, valid ? 18'h0 : TCAM_BOTH);
    for (int c = TCAM_FIRST; c < TCAM_FIRST + 2; c++)
      check_collar_status(what, c, valid ? 16'h0003 : 16'h0009);
    if (!valid) check_untouched(what, TCAM_BOTH);
    check_tcam_watch(what);
  endtask

  task automatic test_tcam_refused_shapes();
    element_t e;
    bit [31:0] summary;

    // Accepted forms with A = 0: up with the search first, down with the write first
    tcam_shape_run("up form", tcam_element('{OP_S0, OP_W1}, 0, 1), 1);
    tcam_shape_run("down form", tcam_element('{OP_W1, OP_S1}, 1, 1), 1);

    e = tcam_element('{OP_S0, OP_W1}, 0, 1);
    e.mode = 2;
    e.stride = 1;
    tcam_shape_run("stride mode", e, 0);
    e = tcam_element('{OP_S0, OP_W1}, 0, 1);
    e.mode = 1;
    tcam_shape_run("complement mode", e, 0);
    e = tcam_element('{OP_S0, OP_W1}, 0, 1);
    e.repeats = 2;
    tcam_shape_run("two repeats", e, 0);
    tcam_shape_run("down element with the search first",
                   tcam_element('{OP_S0, OP_W1}, 1, 1), 0);
    tcam_shape_run("checkerboard background", tcam_shaped('{OP_W0, OP_N0}, 0, 0, 1), 0);
    tcam_shape_run("row stripe background", tcam_shaped('{OP_W0, OP_N0}, 0, 0, 2), 0);
    tcam_shape_run("ordinary masked write", element('{OP_W0 | OP_MASKED, OP_R0}), 0, 1);
    summary = models[TCAM_GROUP].summary;
    check("PROG_SUMMARY of the masked write, masked in an ordinary element", summary[2], 1);
    check("PROG_SUMMARY of the masked write, no search element", summary[17], 0);

    // Program 3 refused in a transparent run on every enabled collar, and
    // invalid on type H and D in an ECC run
    begin
      bit [17:0] enabled = TCAM_BOTH | 18'h0_0001;
      run_config cfg = tcam_run(enabled, TCAM_PROGRAM);
      run_plan plan;
      cfg.transparent = 1;
      clear_tcam_watch();
      run_one(cfg, 1, plan);
      check("transparent program 3: INVALID_MAP", models[TCAM_GROUP].invalid_map, enabled);
      check_reg("transparent program 3: INVALID_MAP register", seq_reg(TCAM_GROUP, INVALID_MAP),
                enabled);
      check_reg("transparent program 3: PROG_SUMMARY", seq_reg(TCAM_GROUP, PROG_SUMMARY), TCAM_SUMMARY);
      check_untouched("transparent program 3", enabled);
      cfg = tcam_run(enabled, TCAM_PROGRAM);
      cfg.ecc = 1;
      clear_tcam_watch();
      run_one(cfg, 1, plan);
      check("ECC program 3: INVALID_MAP", models[TCAM_GROUP].invalid_map, enabled);
      check_reg("ECC program 3: INVALID_MAP register", seq_reg(TCAM_GROUP, INVALID_MAP), enabled);
      for (int c = TCAM_FIRST; c < TCAM_FIRST + 2; c++)
        check_collar_status("ECC program 3", c, 16'h0009);
      check_untouched("ECC program 3", enabled);
    end
  endtask

  // March C- and transparent March C- on both TCAMs in parallel
  task automatic test_tcam_march();
    run_config cfg = tcam_run(TCAM_BOTH, 0);
    run_config cfgs[$];
    run_plan plan;
    run_plan plans[$];
    clear_tcam_watch();
    run_one(cfg, 1, plan);
    for (int c = TCAM_FIRST; c < TCAM_FIRST + 2; c++) begin
      check_true($sformatf("March C- collar %0d passed", c), models[TCAM_GROUP].collars[c].passed);
      check($sformatf("March C- searches of collar %0d", c), tcam_searches[tcam_index(c)].size(), 0);
    end

    cfg = tcam_run(TCAM_BOTH, 0);
    cfgs.push_back(cfg);
    clear_tcam_watch();
    run_transparent(cfgs, 0, plans);
    for (int c = TCAM_FIRST; c < TCAM_FIRST + 2; c++) begin
      check_true($sformatf("transparent March C- collar %0d passed", c),
                 models[TCAM_GROUP].collars[c].passed);
      check_collar_status("transparent March C-", c, 16'h0003);
    end
    check_tcam_watch("March C-");
  endtask

  // A full datalog under the stall policy. Element 0 is an ordinary w0, so
  // every entry is invalid while the array polarity is 0, and each hit
  // search of element 1 misses: hit, multi-hit and the index bits of the
  // entry fail. The test pops slowly, so the buffer fills again and again.
  task automatic test_tcam_stall();
    run_config cfg = tcam_run(18'h1_0000, 2);
    run_plan plan;
    element_t program_elements[$];
    bit [31:0] data;
    int g = TCAM_GROUP;
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(tcam_element('{OP_S0, OP_W1}, 0, 1));
    program_elements[1].diagnosis = 1;
    set_program(cfg, program_elements);
    clear_tcam_watch();
    start_logging(cfg, plan);

    wait_log_status(g, 9, 20000);
    cmb_tb_top.wait_cycles(40);
    read_reg(seq_reg(g, SEQ_STATUS), data);
    check("SEQ_STATUS.stalled with a full buffer", data[8], 1);
    read_reg(seq_reg(g, DLOG_STATUS), data);
    check("DLOG_STATUS with a full buffer", data[9:0], {1'b1, 1'b0, 3'b0, 5'd17});
    for (int round = 0; round < 40; round++) begin
      cmb_tb_top.wait_cycles(11 + 9 * (round % 4));
      pop_records(g, 1 + round % 2);
    end
    finish_logging(plan);
    check("records", logged[g].size(), TCAM_ENTRIES);
    foreach (logged[g][k]) begin
      bit [9:0] bits = {8'(k), k != TCAM_ENTRIES - 1, 1'b1};
      if (k >= TCAM_ENTRIES) break;
      check($sformatf("record %0d entry", k), logged[g][k][63:48], k);
      check($sformatf("record %0d collar", k), {logged[g][k][67], logged[g][k][35:32]}, 16);
      check($sformatf("record %0d element and operation", k), logged[g][k][43:36], {3'd0, 5'd1});
      check($sformatf("record %0d failing bits", k), logged[g][k][96+:64], bits);
    end
    check_true("stalls predicted", models[g].capture.stalls > 0);
    $display("RESULT TCAM stall test: %0d stall cycles over %0d records", models[g].capture.stalls,
             models[g].capture.kept.size());

    // The TCAM sequence in diagnosis mode on a fault-free TCAM never stalls
    cfg = tcam_run(TCAM_BOTH, 2);
    tcam_diagnosis_program(program_elements);
    set_program(cfg, program_elements);
    run_one(cfg, 1, plan);
    check_reg("DLOG_STALLS of the fault-free diagnosis run", seq_reg(g, DLOG_STALLS), 0);
    check_reg("DLOG_PUSHED of the fault-free diagnosis run", seq_reg(g, DLOG_PUSHED), 0);
    check("predicted stalls of the fault-free diagnosis run", models[g].capture.stalls, 0);
    for (int c = TCAM_FIRST; c < TCAM_FIRST + 2; c++)
      check_true($sformatf("diagnosis run collar %0d passed", c), models[g].collars[c].passed);
    check_tcam_watch("stall test");
  endtask

  // Functional searches outside test, then a run with the functional search
  // port held busy
  task automatic fill_entries(int collar, output tcam_entry_t entries[TCAM_ENTRIES]);
    int inst = tcam_instance(collar);
    for (int e = 0; e < TCAM_ENTRIES; e++) begin
      entries[e].value = $urandom;
      entries[e].care = $urandom_range(3) == 0 ? 32'hFFFF_FFFF : $urandom | $urandom;
      entries[e].valid = $urandom_range(7) != 0;
    end
    // A few entries through the functional port, the rest through the backdoor
    for (int e = 0; e < TCAM_ENTRIES; e++)
      if (e % 37 == 0) cmb_tb_top.func_write(inst, e, tcam_word(entries[e]));
      else cmb_tb_pkg::mem_poke(inst, e, tcam_word(entries[e]));
    // The last functional write reaches the array after the input stage
    cmb_tb_top.wait_cycles(4);
  endtask

  function automatic bit [31:0] key_for(tcam_entry_t entries[TCAM_ENTRIES], int target);
    return (entries[target].value & entries[target].care) | ($urandom & ~entries[target].care);
  endfunction

  task automatic test_tcam_functional();
    tcam_entry_t entries[2][TCAM_ENTRIES];
    tcam_entry_t held[TCAM_ENTRIES];
    run_config cfg;
    run_plan plan;
    bit running = 1;
    for (int c = TCAM_FIRST; c < TCAM_FIRST + 2; c++) begin
      int t = tcam_index(c);
      fill_entries(c, entries[t]);
      tcam_contents(c, held);
      foreach (held[e])
        if (tcam_word(held[e]) !== tcam_word(entries[t][e])) begin
          fail_case($sformatf("collar %0d entry %0d as written", c, e),
                    $sformatf("'h%0h", tcam_word(entries[t][e])), $sformatf("'h%0h", tcam_word(held[e])));
          break;
        end
      for (int k = 0; k < 64; k++) begin
        int target = $urandom_range(TCAM_ENTRIES - 1);
        bit [31:0] key = k % 4 == 3 ? $urandom : key_for(entries[t], target);
        functional_search("functional search", c, key, entries[t]);
      end
      // Entry 255 alone, then no entry at all
      foreach (entries[t][e]) entries[t][e].valid = e == TCAM_ENTRIES - 1;
      foreach (entries[t][e]) cmb_tb_pkg::mem_poke(tcam_instance(c), e, tcam_word(entries[t][e]));
      functional_search("only entry 255 valid", c, key_for(entries[t], 255), entries[t]);
      entries[t][255].valid = 0;
      cmb_tb_pkg::mem_poke(tcam_instance(c), 255, tcam_word(entries[t][255]));
      functional_search("no valid entry", c, $urandom, entries[t]);
    end

    // Program 3 on collar 16 with functional searches of both TCAMs all
    // through the run. Collar 16 must take none of them, and collar 17,
    // which stays functional, must answer each.
    fill_entries(17, entries[1]);
    cfg = tcam_run(18'h1_0000, TCAM_PROGRAM);
    clear_tcam_watch();
    fork
      begin
        run_one(cfg, 1, plan);
        running = 0;
      end
      while (running) begin
        lookup_t ignored;
        int target = $urandom_range(TCAM_ENTRIES - 1);
        cmb_tb_top.func_lookup(tcam_instance(16), $urandom, ignored.hit, ignored.multi_hit,
                               ignored.index);
        functional_search("collar 17 beside a run", 17, key_for(entries[1], target), entries[1]);
      end
    join
    check_true("collar 16 passed with functional searches", models[TCAM_GROUP].collars[16].passed);
    check("searches at the pins of collar 16 in test", tcam_test_searches[0].size(), TCAM_SEARCHES);
    check_tcam_watch("functional searches");
  endtask

  // An abort or a clk reset in element 7, a search element, then a
  // functional search and a new run as early as each is allowed
  task automatic wait_searches(int collar, int count);
    int waited = 0;
    while (tcam_searches[tcam_index(collar)].size() < count && waited < 100000) begin
      cmb_tb_top.wait_cycles(1);
      waited++;
    end
    if (waited >= 100000) fail_case("searches before the interruption", $sformatf("%0d", count),
                                     $sformatf("%0d", tcam_searches[tcam_index(collar)].size()));
  endtask

  // bist_busy falls, by the cycle convention of the SCHED_CTRL setup phases
  longint busy_falls[$];
  bit busy_before = 0;

  always @(posedge cmb_tb_top.clk) begin
    if (busy_before && cmb_tb_top.bist_busy === 1'b0) busy_falls.push_back(longint'(cmb_tb_pkg::cycle));
    busy_before = cmb_tb_top.bist_busy === 1'b1;
  end

  task automatic test_tcam_interrupt(bit reset);
    run_config cfg = tcam_run(18'h1_0000, TCAM_PROGRAM);
    run_plan plan;
    tcam_entry_t entries[TCAM_ENTRIES];
    bit [31:0] data;
    bit [63:0] wide;
    bit error;
    string what = reset ? "rst_n in a search element" : "abort in a search element";
    configure(cfg);
    seed_signatures(cfg);
    clear_tcam_watch();
    cmb_tb_pkg::clear_pin_log();
    write_reg(SCHED_CTRL, 32'h0000_0405);
    // Element 6 takes the first 256 searches, so this is inside element 7
    wait_searches(16, TCAM_ENTRIES + 100);

    if (!reset) begin
      longint setup;
      sched_ctrl_setups.delete();
      busy_falls.delete();
      cmb_tb_top.u_apb.write(SCHED_CTRL, ABORT_WORD, error);
      check({what, ": abort write error"}, error, 0);
      setup = sched_ctrl_setups.size() != 0 ? sched_ctrl_setups[$] : 0;
      while (busy_falls.size() == 0) @(posedge cmb_tb_top.clk);
      // The register port takes the abort in P + 2 and the sequencer in
      // P + 3. It ends 5 + I + O later with I + O = 2 for group 2, and
      // bist_busy falls two cycles after that.
      check({what, ": bist_busy fall after the abort setup phase"}, busy_falls[0] - setup, 12);
      check({what, ": bist_fail"}, cmb_tb_top.bist_fail, 1);
      check({what, ": bist_done"}, cmb_tb_top.bist_done, 1);
      check_true({what, ": searches in element 7 before the abort"},
                 tcam_test_searches[0].size() > TCAM_ENTRIES + 100);
      check_true({what, ": no TCAM operation after the abort took effect"},
                 tcam_test_accesses[0].size() != 0
                 && longint'(tcam_test_accesses[0][$]) <= setup + 4);
      // Every operation issued before the abort completed, so the aborted
      // run's reads and searches at the pins carry SIGNATURE on from its seed
      begin
        collar_model collar = models[TCAM_GROUP].collars[16];
        foreach (cmb_tb_pkg::pin_log[tcam_instance(16)][k]) begin
          cmb_tb_pkg::pin_op_t op = cmb_tb_pkg::pin_log[tcam_instance(16)][k];
          if (op.write) continue;
          collar.signature = signature_step(collar.signature,
                                            op.search ? word_t'(op.rdata[OUTCOME_W-1:0]) : op.rdata,
                                            type_shape(TYPE_H).width);
        end
      end
      fork
        begin
          tcam_contents(16, entries);
          functional_search({what, ", first cycle after the run"}, 16, key_for(entries, 200), entries);
        end
        begin
          cmb_tb_pkg::clear_pin_log();
          cmb_tb_top.u_apb.write(SCHED_CTRL, 32'h0000_0405, error);
          check({what, ": start in the first idle cycle, error"}, error, 0);
        end
      join
      plan = new(cfg);
    end else begin
      fork
        cmb_tb_top.warm_reset(20);
        begin
          cmb_tb_top.wait_cycles(2);
          check({what, ": mem_test in reset"}, cmb_tb_top.mem_test, 0);
          tcam_contents(16, entries);
          functional_search({what, ", during the reset"}, 16, key_for(entries, 37), entries);
        end
      join
      // The block leaves reset two edges after the pin. The new run's first
      // register write and a functional search go in the first cycle after.
      cmb_tb_top.wait_cycles(2);
      fork
        begin
          tcam_contents(16, entries);
          functional_search({what, ", first cycle after the reset"}, 16, key_for(entries, 3),
                            entries);
        end
        begin
          cmb_tb_top.u_apb.write(seq_reg(TCAM_GROUP, RUN_CFG), cfg.run_cfg_word(), error);
          check({what, ": first write after the reset, error"}, error, 0);
        end
      join
      models[TCAM_GROUP].reset();
      read_reg(seq_reg(TCAM_GROUP, SEQ_STATUS), data);
      check({what, ": SEQ_STATUS after the reset"}, data & 32'hFFFF_FFDF, 0);
      ring_read(TCAM_GROUP, 16, REG_STATUS, wide);
      check({what, ": collar 16 STATUS after the reset"}, wide, 0);
      configure(cfg);
      seed_signatures(cfg);
      plan = new(cfg);
      clear_tcam_watch();
      cmb_tb_pkg::clear_pin_log();
      write_reg(SCHED_CTRL, 32'h0000_0405);
    end
    do begin
      cmb_tb_top.wait_cycles(500);
      read_reg(SCHED_STATUS, data);
    end while (!data[1]);
    check_group(plan, 0);
    check_true({what, ": new run passed"}, models[TCAM_GROUP].collars[16].passed);
    check_tcam_watch(what);
  endtask

  // Scheduler: the TCAM weights in the upper bytes of WEIGHT16, the demand
  // of a parallel and a sequential run, and a budget one short of it
  task automatic test_tcam_budget();
    run_config cfg;
    run_plan plan;
    element_t program_elements[$];
    bit [31:0] status;
    weight_table_t weights;
    int parallel_demand;
    int sequential_demand;
    check_reg("WEIGHT16 reset", WEIGHT16, 32'h0101_0101);
    foreach (weights[i]) weights[i] = 8'd1;
    weights[instance_weight(2, 0)] = 10;
    weights[instance_weight(2, 8)] = 12;
    weights[instance_weight(2, 16)] = 23;
    weights[instance_weight(2, 17)] = 41;
    check("weight number of collar 16", instance_weight(2, 16), 66);
    check("weight number of collar 17", instance_weight(2, 17), 67);
    for (int w = 0; w < 17; w++)
      write_reg(16'h0100 + 4 * w, {weights[4*w+3], weights[4*w+2], weights[4*w+1], weights[4*w]});
    check_reg("WEIGHT16 with the TCAM weights", WEIGHT16, 32'h2917_0101);

    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0}));
    parallel_demand = 23 + 41;
    sequential_demand = 41;
    for (int sequential = 0; sequential < 2; sequential++) begin
      int demand = sequential ? sequential_demand : parallel_demand;
      cfg = tcam_run(TCAM_BOTH | 18'h0_0101, 2, sequential);
      set_program(cfg, program_elements);
      check($sformatf("model demand, sequential %0d", sequential),
            cmb_ref_sched_pkg::sequencer_demand(2, cfg.collar_en, sequential, weights), demand);

      // One short of the demand: rejected, nothing moves
      write_reg(BUDGET, demand - 1);
      configure(cfg);
      clear_tcam_watch();
      cmb_tb_pkg::clear_pin_log();
      write_reg(SCHED_CTRL, 32'h0000_0405);
      do begin
        cmb_tb_top.wait_cycles(50);
        read_reg(SCHED_STATUS, status);
      end while (!status[1]);
      check_reg($sformatf("DEMAND2, sequential %0d", sequential), DEMAND2, demand);
      check($sformatf("SCHED_STATUS over the budget, sequential %0d", sequential),
            status & 32'hFFFF_FFCF, 32'h0400_000E);
      check_untouched($sformatf("over the budget, sequential %0d", sequential), cfg.collar_en);

      // At the demand it runs, and the TCAMs' test power stays within it
      write_reg(BUDGET, demand);
      power_open($sformatf("TCAM budget, sequential %0d", sequential), weights, demand);
      run_one(cfg, 1, plan);
      cmb_tb_top.u_power.close();
      check($sformatf("largest summed weight, sequential %0d", sequential),
            cmb_tb_top.u_power.span_max, demand);
      check($sformatf("cycle over the budget, sequential %0d", sequential),
            cmb_tb_top.u_power.over_cycle, -1);
      check_reg($sformatf("DEMAND2 at the budget, sequential %0d", sequential), DEMAND2, demand);
      for (int c = TCAM_FIRST; c < TCAM_FIRST + 2; c++)
        check_true($sformatf("collar %0d passed at the budget", c), models[2].collars[c].passed);
    end
    write_reg(BUDGET, 32'h0000_FFFF);
  endtask

  // Weight number of a collar: the bus position, and two more for the TCAMs
  function automatic int instance_weight(int group, int collar);
    return cmb_tb_pkg::cmb_inst_weight(instance_of(group, collar));
  endfunction

  // Ring accesses of collars 16 and 17, whose select scan is 36 bits long
  task automatic test_tcam_ring();
    bit [63:0] wide;
    bit [31:0] data;
    bit error;
    bit [31:0] signature[2];

    // RESOURCE of each type of group 2: type, bit mask, repairable, bank, row and column bits
    ring_read(2, 0, REG_RESOURCE, wide);
    check("RESOURCE of collar 0 (D) type fields", wide[15:0], 16'h2A73);
    ring_read(2, 15, REG_RESOURCE, wide);
    check("RESOURCE of collar 15 (E) type fields", wide[15:0], 16'h3814);
    for (int c = TCAM_FIRST; c < TCAM_FIRST + 2; c++) begin
      ring_read(2, c, REG_RESOURCE, wide);
      check($sformatf("RESOURCE of collar %0d", c), wide, 64'h0000_0000_0000_0807);
      ring_read(2, c, REG_ECC, wide);
      check($sformatf("ECC of collar %0d", c), wide, 0);
      ring_write(2, c, REG_ECC, 64'hFFFF_FFFF_FFFF_FFFF);
      ring_read(2, c, REG_ECC, wide);
      check($sformatf("ECC of collar %0d after a write", c), wide, 0);
    end

    // SIGNATURE of each collar holds its own value
    foreach (signature[k]) begin
      signature[k] = $urandom;
      ring_write(2, TCAM_FIRST + k, REG_SIGNATURE, {32'b0, signature[k]});
    end
    ring_write(2, 15, REG_SIGNATURE, 64'h0000_0000_1234_5678);
    foreach (signature[k]) begin
      ring_read(2, TCAM_FIRST + k, REG_SIGNATURE, wide);
      check($sformatf("SIGNATURE of collar %0d", TCAM_FIRST + k), wide, signature[k]);
    end
    ring_read(2, 15, REG_SIGNATURE, wide);
    check("SIGNATURE of collar 15", wide, 64'h1234_5678);

    // STATUS clear, a run, and STATUS and EXEC_STATUS read back
    ring_write(2, 17, REG_STATUS, 64'h40);
    ring_read(2, 17, REG_STATUS, wide);
    check("STATUS of collar 17 after a clear", wide, 0);

    // Collars the group does not have: error, RING_CTRL.error left alone
    access(1, seq_reg(2, RING_CTRL), {22'b0, 1'b1, 1'b0, 1'b1, 3'(REG_STATUS), 4'd2}, data, error);
    check("ring start of collar 18, error", error, 1);
    access(1, seq_reg(0, RING_CTRL), {22'b0, 1'b1, 1'b0, 1'b1, 3'(REG_STATUS), 4'd0}, data, error);
    check("ring start of collar 16 in group 0, error", error, 1);
    read_reg(seq_reg(2, RING_CTRL), data);
    check("RING_CTRL.error after the refused start", data[17], 0);
    ring_read(2, 17, REG_RESOURCE, wide);
    check("RESOURCE of collar 17 after the refused starts", wide, 64'h0807);
  endtask

  `CMB_LISTED_TEST("tcam_program_parallel", test_tcam_program(0))
  `CMB_LISTED_TEST("tcam_program_sequential", test_tcam_program(1))
  `CMB_LISTED_TEST("tcam_model_check", test_tcam_model_check())
  `CMB_LISTED_TEST("tcam_faults_comparator", test_tcam_faults(0))
  `CMB_LISTED_TEST("tcam_faults_match_line", test_tcam_faults(1))
  `CMB_LISTED_TEST("tcam_faults_index", test_tcam_faults(2))
  `CMB_LISTED_TEST("tcam_faults_multi_hit", test_tcam_faults(3))
  `CMB_LISTED_TEST("tcam_faults_cells", test_tcam_faults(4))
  `CMB_LISTED_TEST("tcam_element_timing", test_tcam_element_timing())
  `CMB_LISTED_TEST("tcam_refused_shapes", test_tcam_refused_shapes())
  `CMB_LISTED_TEST("tcam_march", test_tcam_march())
  `CMB_LISTED_TEST("tcam_stall", test_tcam_stall())
  `CMB_LISTED_TEST("tcam_functional", test_tcam_functional())
  `CMB_LISTED_TEST("tcam_abort", test_tcam_interrupt(0))
  `CMB_LISTED_TEST("tcam_reset", test_tcam_interrupt(1))
  `CMB_LISTED_TEST("tcam_budget", test_tcam_budget())
  `CMB_LISTED_TEST("tcam_ring", test_tcam_ring())
