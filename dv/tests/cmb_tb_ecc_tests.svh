// ECC runs, included in cmb_tb_tests

  localparam bit [3:0] OP_W0_MASKED = 4'b1000;

  function automatic void check_word(string what, word_t seen, word_t expected);
    if (seen !== expected) fail_case(what, $sformatf("'h%0h", expected), $sformatf("'h%0h", seen));
  endfunction

  // Summary after a run, from the model that check_group compared
  function automatic void show_ecc_registers(run_plan plan);
    int g = plan.cfg.group;
    for (int c = 0; c < collar_count(g); c++)
      if (plan.cfg.collar_en[c])
        $display("group %0d collar %0d: STATUS 'h%04h ECC 'h%016h", g, c, models[g].collar_status(c),
                 models[g].collars[c].ecc_word());
  endfunction

  // Every write at the pins holds a codeword in each slice, by the
  // testbench's own encoder. Transparent writes are left out, because they
  // carry the contents as found and their complements.
  function automatic void check_pin_codewords(run_plan plan);
    if (plan.transparent) return;
    for (int c = 0; c < collar_count(plan.cfg.group); c++) begin
      int inst = instance_of(plan.cfg.group, c);
      int checked = 0;
      if (!plan.valid_map[c] || cmb_tb_ecc_pkg::ecc_slices(inst) == 0) continue;
      foreach (cmb_tb_pkg::pin_log[inst][k]) begin
        cmb_tb_pkg::pin_op_t op = cmb_tb_pkg::pin_log[inst][k];
        bit bad = 0;
        if (!op.write) continue;
        for (int s = 0; s < cmb_tb_ecc_pkg::ecc_slices(inst); s++)
          if (cmb_tb_ecc_pkg::ecc_slice_syndrome(op.wdata[72*s+:72]) != 0) bad = 1;
        if (bad) begin
          fail_case($sformatf("write data of instance %0d at cycle %0d", inst, op.cycle),
                    "a codeword in every slice", $sformatf("'h%0h", op.wdata));
          break;
        end
        checked++;
      end
      $display("instance %0d: %0d writes at the pins, each a codeword", inst, checked);
    end
  endfunction

  task automatic run_ecc(run_config cfgs[$], bit expect_fail, output run_plan plans[$]);
    foreach (cfgs[k]) cfgs[k].ecc = 1;
    run_groups(cfgs, 1, expect_fail, plans);
    foreach (plans[k]) begin
      check_pin_codewords(plans[k]);
      show_ecc_registers(plans[k]);
    end
  endtask

  task automatic check_seq_corrected(int group, bit expected);
    bit [31:0] data;
    read_reg(seq_reg(group, SEQ_STATUS), data);
    check($sformatf("SEQ_STATUS corrected group %0d", group), data[9], expected);
  endtask

  // Programs
  function automatic void march_c_background(run_config cfg, int background);
    element_t program_elements[$];
    program_elements.push_back(element('{OP_W0}, 0, 0, background));
    program_elements.push_back(element('{OP_R0, OP_W1}, 0, 0, background));
    program_elements.push_back(element('{OP_R1, OP_W0}, 0, 0, background));
    program_elements.push_back(element('{OP_R0, OP_W1}, 1, 0, background));
    program_elements.push_back(element('{OP_R1, OP_W0}, 1, 0, background));
    program_elements.push_back(element('{OP_R0}, 0, 0, background));
    set_program(cfg, program_elements);
    cfg.user_bg_a = random_word();
    cfg.user_bg_b = random_word();
  endfunction

  function automatic void short_program(run_config cfg);
    element_t program_elements[$];
    program_elements.push_back(element('{OP_W0}, 0, 0, 1));
    program_elements.push_back(element('{OP_R0, OP_W1}, 0, 0, 1));
    program_elements.push_back(element('{OP_R1}, 1, 0, 1));
    set_program(cfg, program_elements);
  endfunction

  // Stuck cells against what the fault list itself gives: the word, the
  // slice of the first event and its syndrome by the testbench's encoder.
  // Every stuck cell of an instance sits in one word and shows on the same
  // reads, so the first event holds all of them.
  function automatic void check_stuck_outcome(string what, int group, int collar,
                                              int corrected_reads, int failing_reads);
    int inst = instance_of(group, collar);
    collar_model model = models[group].collars[collar];
    word_t error = '0;
    int unsigned addr = 0;
    int event_class = failing_reads > 0 ? ECC_FAILING : ECC_CORRECTED;
    int slice = -1;
    bit [7:0] syndrome = '0;
    foreach (cmb_tb_pkg::faults[inst][k]) begin
      addr = cmb_tb_pkg::memory_engine::index_to_log(inst, cmb_tb_pkg::faults[inst][k].index);
      error[cmb_tb_pkg::faults[inst][k].bit_index] = 1'b1;
    end
    for (int s = 0; s < cmb_tb_ecc_pkg::ecc_slices(inst) && slice < 0; s++) begin
      int count = $countones(error[72*s+:72]);
      if ((event_class == ECC_FAILING) == (count >= 2) && count != 0) begin
        slice = s;
        syndrome = cmb_tb_ecc_pkg::ecc_slice_syndrome(error[72*s+:72]);
      end
    end
    check({what, ": corrected reads"}, model.ecc_corrected, corrected_reads);
    check({what, ": failing reads"}, model.ecc_failing, failing_reads);
    check({what, ": event captured"}, model.ecc_valid, 1);
    check({what, ": event class"}, model.ecc_class, event_class);
    check({what, ": event slice"}, model.ecc_slice, slice);
    check({what, ": event syndrome"}, model.ecc_syndrome, syndrome);
    check({what, ": event address"}, model.ecc_addr, addr);
    check({what, ": event latent"}, model.ecc_latent, 0);
    check({what, ": fail"}, model.fail, failing_reads > 0);
    check({what, ": pass"}, model.passed, failing_reads == 0);
    check({what, ": corrected"}, model.corrected, failing_reads == 0);
    $display("%s: address 'h%0h, error bits 'h%0h, slice %0d, syndrome 'h%02h, %0d corrected, %0d failing",
             what, addr, error, slice, syndrome, corrected_reads, failing_reads);
  endfunction

  // The plan's operations on ideal memories and collars, checked as a run
  task automatic play_ecc(string what, run_config cfg, output run_plan plan);
    data_table table_ = new();
    cfg.ecc = 1;
    plan = new(cfg);
    table_.build(cfg);
    play_plan(plan);
    cmb_scoreboard::test_name = test_name;
    cmb_scoreboard::seed = seed;
    if (!cmb_scoreboard::check_run(plan, models[cfg.group], table_))
      fail_case({what, ": stream of the ideal design"}, "predicted stream", cmb_scoreboard::mismatch);
    check_pin_codewords(plan);
    cmb_tb_pkg::clear_pin_log();
  endtask

  // Codewords in the ECC memories of a group, random words elsewhere, kept
  // for the contents check of a transparent run
  task automatic fill_codewords(int group);
    for (int c = 0; c < collar_count(group); c++) begin
      int inst = instance_of(group, c);
      if (cmb_tb_ecc_pkg::ecc_slices(inst) != 0) cmb_tb_ecc_pkg::mem_fill_codewords(inst);
      else cmb_tb_pkg::mem_fill_random(inst);
      cmb_tb_pkg::mem_dump(inst, found_contents[inst]);
    end
  endtask

  // Latent errors in type B instance inst: one bit, two bits, and three
  // check bits whose syndrome 8'h07 is the column of data bit 0
  int unsigned latent_addr[3] = '{'h010, 'h020, 'h030};

  task automatic flip_latent(int inst);
    word_t bits[3];
    bits[0] = word_t'(1) << 3;
    bits[1] = (word_t'(1) << 3) | (word_t'(1) << 9);
    bits[2] = word_t'(7) << 64;
    foreach (bits[k]) cmb_tb_ecc_pkg::mem_flip_bits(inst, latent_addr[k], bits[k]);
    cmb_tb_pkg::mem_dump(inst, found_contents[inst]);
  endtask

  // Transparent March C- row-fast reaches 'h010 first, so it holds the first event
  function automatic void check_latent_outcome(string what, int group, int collar);
    collar_model model = models[group].collars[collar];
    check({what, ": corrected reads"}, model.ecc_corrected, 2);
    check({what, ": failing reads"}, model.ecc_failing, 1);
    check({what, ": event captured"}, model.ecc_valid, 1);
    check({what, ": event latent"}, model.ecc_latent, 1);
    check({what, ": event class"}, model.ecc_class, ECC_CORRECTED);
    check({what, ": event slice"}, model.ecc_slice, 0);
    check({what, ": event address"}, model.ecc_addr, latent_addr[0]);
    check({what, ": event syndrome"}, model.ecc_syndrome,
          cmb_tb_ecc_pkg::ecc_check_bits(64'h8));
    check({what, ": pass"}, model.passed, 1);
    check({what, ": corrected"}, model.corrected, 0);
    check({what, ": signature fail"}, model.signature_fail, 0);
  endfunction

  // Code, encoders and grading against the specification, then the model
  // against ideal runs
  task automatic test_ecc_model_check();
    bit [7:0] seen[int];
    int row_ones[8] = '{default: 0};
    run_config cfg;
    run_plan plan;
    data_table table_ = new();
    slot_t s;
    pin_expect_t x;
    word_t word;
    ecc_grade_t g;
    bit [31:0] seq_status;

    // Code table
    for (int b = 0; b < ECC_SLICE_W; b++) begin
      bit [7:0] column = ecc_column(b);
      check_true($sformatf("column of bit %0d odd", b), $countones(column) % 2 == 1);
      check_true($sformatf("column of bit %0d distinct", b), !seen.exists(column));
      seen[column] = 1;
      if (b < ECC_DATA_W) for (int j = 0; j < 8; j++) row_ones[j] += column[j];
      check($sformatf("column of bit %0d, testbench encoder", b),
            cmb_tb_ecc_pkg::ecc_slice_syndrome(72'(1) << b), column);
    end
    foreach (row_ones[j]) check($sformatf("ones in row %0d", j), row_ones[j], 26);
    check("enc(all ones)", ecc_encode('1), 8'h00);
    check("testbench enc(all ones)", cmb_tb_ecc_pkg::ecc_check_bits('1), 8'h00);
    for (int k = 0; k < 200; k++) begin
      bit [63:0] data = {$urandom, $urandom};
      check("enc(~d)", ecc_encode(~data), ecc_encode(data));
      check($sformatf("encoders on 'h%016h", data), ecc_encode(data),
            cmb_tb_ecc_pkg::ecc_check_bits(data));
      check("syndrome of a codeword", ecc_syndrome_of({ecc_encode(data), data}), 0);
    end

    // Classes
    check("no error", ecc_grade_error(1, '0).read_class, ECC_CLEAN);
    check("one error", ecc_grade_error(1, word_t'(1) << 70).read_class, ECC_CORRECTED);
    check("two errors", ecc_grade_error(1, word_t'(3)).read_class, ECC_FAILING);
    g = ecc_grade_error(1, word_t'(7));
    check("three errors with a column syndrome", g.read_class, ECC_FAILING);
    check("their syndrome", g.syndrome, ecc_column(56));
    g = ecc_grade_error(0, (word_t'(1) << 80) | (word_t'(1) << 5));
    check("one error in each slice", g.read_class, ECC_CORRECTED);
    check("slice of the first event", g.slice, 0);
    g = ecc_grade_error(0, (word_t'(3) << 100) | (word_t'(1) << 5));
    check("slice of a failing read", g.slice, 1);
    check("its syndrome", g.syndrome, ecc_column(28) ^ ecc_column(29));
    word = ecc_encode_word(1, {8'h00, 64'h0123_4567_89AB_CDEF});
    check("word as found, a codeword", ecc_grade_word(1, word).read_class, ECC_CLEAN);
    check("its complement", ecc_grade_word(1, ~word & width_mask(72)).read_class, ECC_FAILING);
    check("the complement's syndrome", ecc_grade_word(1, ~word & width_mask(72)).syndrome, 8'hFF);
    check("word as found, three check bits off", ecc_grade_word(1, word ^ (word_t'(7) << 64)).read_class,
          ECC_CORRECTED);

    // Solid background at polarity 1 on type B: data all ones, check bits 0
    cfg = single_collar(0, 4, 0);
    cfg.ecc = 1;
    table_.build(cfg);
    s = '{default: 0};
    s.write = 1;
    s.polarity = 1;
    s.row = 6;
    s.col = 1;
    x = pin_expect(table_, cfg, 1, s);
    check_word("solid at polarity 1, type B", x.wdata, {8'h00, 64'hFFFF_FFFF_FFFF_FFFF});
    check_word("expected word", x.expected, x.wdata);
    check("RUN_CFG", cfg.run_cfg_word(), 32'h0000_0200);

    // Validity
    cfg = new(0, 0);
    cfg.collar_en = 16'h0311;
    cfg.ecc = 1;
    plan = new(cfg);
    check("group 0 invalid collars", plan.invalid_map, 16'h0300);
    check("group 0 passes", plan.passes.size(), 2);
    cfg = new(3, 0);
    cfg.ecc = 1;
    plan = new(cfg);
    check("group 3 valid collars", plan.valid_map, 0);
    cfg = new(2, 2);
    cfg.collar_en = 16'h0101;
    set_program(cfg, '{element('{OP_W0 | OP_W0_MASKED}), element('{OP_R0})});
    cfg.ecc = 1;
    plan = new(cfg);
    check("masked program, invalid collars", plan.invalid_map, 16'h0101);
    cfg.ecc = 0;
    plan = new(cfg);
    check("masked program without ECC, invalid collars", plan.invalid_map, 16'h0000);

    // Ideal runs with the stuck cells of the fault files
    cmb_tb_pkg::load_fault_file("dv/tests/cases/ecc_single_bit.flt");
    play_ecc("ideal, stuck data bit", single_collar(0, 4, 0), plan);
    check_stuck_outcome("ideal, stuck data bit", 0, 4, 3, 0);
    play_ecc("ideal, stuck check bit", single_collar(2, 1, 0), plan);
    check_stuck_outcome("ideal, stuck check bit", 2, 1, 5, 0);
    cmb_tb_pkg::clear_faults();
    cmb_tb_pkg::load_fault_file("dv/tests/cases/ecc_multi_bit.flt");
    cfg = new(0, 0);
    cfg.collar_en = 16'h00C0;
    play_ecc("ideal, stuck bits", cfg, plan);
    check_stuck_outcome("ideal, two stuck bits", 0, 6, 0, 3);
    check_stuck_outcome("ideal, three stuck bits", 0, 7, 0, 3);
    check("ideal, stuck bits, FAIL_MAP", models[0].fail_map, 16'h00C0);
    cmb_tb_pkg::clear_faults();
    cmb_tb_pkg::load_fault_file("dv/tests/cases/ecc_type_a_slices.flt");
    play_ecc("ideal, stuck bit in each slice", single_collar(0, 0, 0), plan);
    check_stuck_outcome("ideal, stuck bit in each slice", 0, 0, 3, 0);
    seq_status = models[0].seq_status();
    check("ideal, SEQ_STATUS corrected", seq_status[9], 1);
    cmb_tb_pkg::clear_faults();

    // Ideal transparent run over latent errors
    cfg = single_collar(0, 5, 0);
    cfg.transparent = 1;
    fill_codewords(0);
    flip_latent(5);
    play_ecc("ideal transparent", cfg, plan);
    check_latent_outcome("ideal transparent", 0, 5);
    check_transparent_contents(plan);
  endtask

  // Fault-free March C- with each background on types A, B and D. Each
  // type runs in a group of its own, so the three runs overlap.
  task automatic test_ecc_marchc_backgrounds(int first, int last);
    for (int background = first; background <= last; background++) begin
      run_config cfgs[$];
      run_plan plans[$];
      run_config cfg = single_collar(0, 0, 2);
      march_c_background(cfg, background);
      cfgs.push_back(cfg);
      cfg = single_collar(1, 4, 2);
      march_c_background(cfg, background);
      cfgs.push_back(cfg);
      cfg = single_collar(2, 0, 2);
      march_c_background(cfg, background);
      cfgs.push_back(cfg);
      $display("background %0d", background);
      run_ecc(cfgs, 0, plans);
      check_all_passed(plans);
      foreach (plans[k]) begin
        int g = plans[k].cfg.group;
        check_seq_corrected(g, 0);
        for (int c = 0; c < collar_count(g); c++)
          if (plans[k].cfg.collar_en[c])
            check($sformatf("background %0d, group %0d collar %0d ECC", background, g, c),
                  models[g].collars[c].ecc_word(), 0);
      end
      if (failures != 0) break;
    end
  endtask

  // A stuck data bit on type B and a stuck check bit on type D, corrected.
  // The second run starts from the first run's counts, which its start clears.
  task automatic test_ecc_single_bit();
    run_config cfgs[$];
    run_plan plans[$];
    bit [63:0] wide;
    cmb_tb_pkg::load_fault_file("dv/tests/cases/ecc_single_bit.flt");
    cfgs.push_back(single_collar(0, 4, 0));
    cfgs.push_back(single_collar(2, 1, 0));
    for (int run = 0; run < 2; run++) begin
      run_ecc(cfgs, 0, plans);
      check_stuck_outcome($sformatf("run %0d, stuck data bit", run), 0, 4, 3, 0);
      check_stuck_outcome($sformatf("run %0d, stuck check bit", run), 2, 1, 5, 0);
      check_seq_corrected(0, 1);
      check_seq_corrected(2, 1);
    end

    // A ring write clears the register whatever its data, the STATUS clear
    // clears corrected
    ring_write(0, 4, REG_ECC, 64'hFFFF_FFFF_FFFF_FFFF);
    models[0].collars[4].ecc_clear();
    ring_read(0, 4, REG_ECC, wide);
    check("ECC after a ring write", wide, 0);
    ring_write(2, 1, REG_STATUS, 64'h40);
    ring_read(2, 1, REG_STATUS, wide);
    check("STATUS after the clear", wide, 0);
    ring_read(2, 1, REG_ECC, wide);
    check("ECC after the STATUS clear", wide, models[2].collars[1].ecc_word());
  endtask

  // Two stuck bits in one slice, and three whose syndrome is a column: both fail
  task automatic test_ecc_multi_bit();
    run_config cfgs[$];
    run_plan plans[$];
    run_config cfg = new(0, 0);
    cfg.collar_en = 16'h00C0;
    cfgs.push_back(cfg);
    cmb_tb_pkg::load_fault_file("dv/tests/cases/ecc_multi_bit.flt");
    run_ecc(cfgs, 1, plans);
    check_stuck_outcome("two stuck bits", 0, 6, 0, 3);
    check_stuck_outcome("three stuck bits", 0, 7, 0, 3);
    check("FAIL_MAP", models[0].fail_map, 16'h00C0);
    check_seq_corrected(0, 0);
  endtask

  // One stuck bit in each slice of a type A word: corrected
  task automatic test_ecc_type_a_slices();
    run_config cfgs[$];
    run_plan plans[$];
    cfgs.push_back(single_collar(0, 0, 0));
    cmb_tb_pkg::load_fault_file("dv/tests/cases/ecc_type_a_slices.flt");
    run_ecc(cfgs, 0, plans);
    check_stuck_outcome("stuck bit in each slice", 0, 0, 3, 0);
    check_seq_corrected(0, 1);
  endtask

  // Group 0 with two type C collars: skipped as invalid, A and B tested
  task automatic test_ecc_group0(bit sequential);
    run_config cfgs[$];
    run_plan plans[$];
    run_config cfg = new(0, 2);
    bit [31:0] data;
    bit [63:0] wide;
    cfg.collar_en = 16'h0311;
    cfg.sequential = sequential;
    short_program(cfg);
    cfgs.push_back(cfg);
    run_ecc(cfgs, 0, plans);
    check("INVALID_MAP", models[0].invalid_map, 16'h0300);
    check("passes", plans[0].passes.size(), 2);
    read_reg(seq_reg(0, SEQ_STATUS), data);
    check("SEQ_STATUS invalid", data[4], 1);
    foreach (plans[0].passes[p])
      check($sformatf("pass %0d type", p), plans[0].passes[p].mem_type, p);
    for (int c = 8; c < 10; c++) begin
      ring_read(0, c, REG_STATUS, wide);
      check($sformatf("STATUS of type C collar %0d", c), wide, 16'h0009);
      check($sformatf("pin operations of type C collar %0d", c), cmb_tb_pkg::pin_log[c].size(), 0);
    end
    check_true("type A collar 0 passed", models[0].collars[0].passed);
    check_true("type B collar 4 passed", models[0].collars[4].passed);

    // Type C ignores a write to register 7
    ring_write(0, 8, REG_ECC, 64'h0000_0001_0001_0001);
    ring_read(0, 8, REG_ECC, wide);
    check("ECC of type C after a write", wide, 0);
  endtask

  // A masked operation makes the run invalid for every enabled collar
  task automatic test_ecc_masked_invalid();
    run_config cfgs[$];
    run_plan plans[$];
    run_config cfg = new(0, 2);
    cfg.collar_en = 16'h0111;
    cfg.user_mask = random_word();
    set_program(cfg, '{element('{OP_W0}), element('{OP_R0, OP_W1 | OP_W0_MASKED}),
                       element('{OP_R1}, 1)});
    cfgs.push_back(cfg);
    run_ecc(cfgs, 0, plans);
    check("INVALID_MAP", models[0].invalid_map, 16'h0111);
    check("passes", plans[0].passes.size(), 0);
    for (int c = 0; c < collar_count(0); c++) begin
      bit [63:0] wide;
      if (!cfg.collar_en[c]) continue;
      ring_read(0, c, REG_STATUS, wide);
      check($sformatf("STATUS of collar %0d", c), wide, 16'h0009);
      check($sformatf("pin operations of collar %0d", c), cmb_tb_pkg::pin_log[c].size(), 0);
    end
  endtask

  // Element span on type A in an ECC run, measured as element_timing_a does
  task automatic test_ecc_element_timing_a();
    run_config cfg = single_collar(0, 0, 2);
    run_config cfgs[$];
    run_plan plans[$];
    element_t program_elements[$];
    int first, count, k, n;
    longint unsigned span;
    shape_t a = type_shape(0);
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0, OP_W1, OP_R1}));
    set_program(cfg, program_elements);
    cfgs.push_back(cfg);
    run_ecc(cfgs, 0, plans);
    check_all_passed(plans);

    k = 3;
    n = words(0);
    first = first_op_of_element(0, 1, plans[0]);
    count = ops_of_element(plans[0], 0, 1);
    check("element 1 operations", count, k * n);
    if (first < 0 || first + count > cmb_tb_pkg::pin_log[0].size()) begin
      fail_case("element 1 at the pins", "all operations", "missing");
      return;
    end
    span = cmb_tb_pkg::pin_log[0][first+count-1].cycle - cmb_tb_pkg::pin_log[0][first].cycle + 1
        + 3 + a.in_stages + a.out_stages;
    $display("RESULT ECC element timing type A: k=%0d N=%0d span=%0d cycles (limit k*N+6)", k, n,
             span);
    check("ECC element span", span, k * n + 6);
  endtask

  // Transparent March C- over latent errors in type B: graded once each,
  // counted with latent set, and the run passes with the contents as found
  task automatic test_ecc_transparent_latent();
    run_config cfgs[$];
    run_plan plans[$];
    run_config cfg = single_collar(0, 5, 0);
    cfg.transparent = 1;
    cfgs.push_back(cfg);
    fill_codewords(0);
    flip_latent(5);
    run_ecc(cfgs, 0, plans);
    check_transparent_group(plans[0]);
    check_latent_outcome("latent errors", 0, 5);
    check_seq_corrected(0, 0);
  endtask

  `CMB_LISTED_TEST("ecc_model_check", test_ecc_model_check())
  `CMB_LISTED_TEST("ecc_marchc_backgrounds_1", test_ecc_marchc_backgrounds(0, 2))
  `CMB_LISTED_TEST("ecc_marchc_backgrounds_2", test_ecc_marchc_backgrounds(3, 5))
  `CMB_LISTED_TEST("ecc_single_bit", test_ecc_single_bit())
  `CMB_LISTED_TEST("ecc_multi_bit", test_ecc_multi_bit())
  `CMB_LISTED_TEST("ecc_type_a_slices", test_ecc_type_a_slices())
  `CMB_LISTED_TEST("ecc_group0_parallel", test_ecc_group0(0))
  `CMB_LISTED_TEST("ecc_group0_sequential", test_ecc_group0(1))
  `CMB_LISTED_TEST("ecc_masked_invalid", test_ecc_masked_invalid())
  `CMB_LISTED_TEST("ecc_element_timing_a", test_ecc_element_timing_a())
  `CMB_LISTED_TEST("ecc_transparent_latent", test_ecc_transparent_latent())
