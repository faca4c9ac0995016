`timescale 1ps / 1ps

// Reference model against the figures of the specification, and played runs on the TCAM model
// Model arithmetic runs on int and narrows into register fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_ref_model;

  import cmb_ref_pkg::*;

  localparam int TCAM_FIRST = 16;
  localparam int TCAM_POSITION = 64;
  localparam collar_mask_t TCAMS = 18'h3_0000;
  localparam collar_mask_t GROUP2_ALL = 18'h3_FFFF;

  string test_name = "";
  int unsigned seed = 1;
  int failures = 0;
  string first_failure = "";

  function automatic void fail_case(string what, string expected, string seen);
    failures++;
    $display("case: test %s, seed %0d, %s: expected %s, seen %s", test_name, seed, what, expected,
             seen);
    if (first_failure == "") first_failure = $sformatf("%s: expected %s, seen %s", what, expected, seen);
  endfunction

  function automatic void check(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) fail_case(what, $sformatf("'h%0h", expected), $sformatf("'h%0h", seen));
  endfunction

  function automatic void check_true(string what, bit condition);
    if (!condition) fail_case(what, "true", "false");
  endfunction

  // Plans
  function automatic run_config user_config(int group, element_t program_elements[$],
                                            collar_mask_t enabled);
    run_config cfg = new(group, 2);
    cfg.set_program(program_elements);
    cfg.collar_en = enabled;
    return cfg;
  endfunction

  function automatic collar_mask_t valid_of(int group, element_t program_elements[$],
                                            collar_mask_t enabled);
    run_plan plan = new(user_config(group, program_elements, enabled));
    return plan.valid_map;
  endfunction

  function automatic bit [31:0] summary_of(element_t program_elements[$]);
    return prog_summary(program_elements, 2);
  endfunction

  // A program with an ordinary write first, which leaves the array polarity
  // at its value
  function automatic void with_polarity(bit polarity, element_t e, ref element_t program_elements[$]);
    program_elements.delete();
    program_elements.push_back(user_element(polarity ? '{OP_W1} : '{OP_W0}));
    program_elements.push_back(e);
  endfunction

  // Release 1.3 figures
  task automatic test_figures();
    run_config cfg;
    run_plan plan;
    element_t program_elements[$];
    element_t e;
    datalog_record_t r;
    bit [RECORD_W-1:0] record;
    cmb_ref_repair_pkg::repair_model repair = new();
    group_model model = new(2, repair);
    cmb_ref_sched_pkg::weight_table_t weight;

    // Inventory and positions
    check("types", TYPES, 8);
    check("collars of group 2", group_collars(2), 18);
    check("collars of group 3", group_collars(3), 16);
    check("COLLAR_EN reset of group 2", collar_en_reset(2), 18'h3_FFFF);
    check("COLLAR_EN reset of group 1", collar_en_reset(1), 18'h0_FFFF);
    check("type of collar 16", collar_type(2, 16), TYPE_H);
    check("type of collar 15", collar_type(2, 15), 4);
    check("position of collar 16", inst_position(2, 16), 64);
    check("position of collar 17", inst_position(2, 17), 65);
    check("position of group 3 collar 15", inst_position(3, 15), 63);
    check("weight of collar 16", weight_number(2, 16), 66);
    check("weight of collar 17", weight_number(2, 17), 67);
    check("words of type H", words(TYPE_H), 256);
    check("latency of type H", latency(TYPE_H), 2);
    check("type H value bit 0", pcol(TYPE_H, 0, 0), 0);
    check("type H value bit 31", pcol(TYPE_H, 31, 0), 62);
    check("type H care bit 0", pcol(TYPE_H, 32, 0), 1);
    check("type H care bit 31", pcol(TYPE_H, 63, 0), 63);
    check("type H valid", pcol(TYPE_H, 64, 0), 64);
    for (int entry = 0; entry < 256; entry += 51) begin
      int bank, row, col;
      log_to_phys(TYPE_H, entry, bank, row, col);
      check($sformatf("row of entry %0d", entry), row, entry);
      check($sformatf("entry of row %0d", entry), phys_to_log(TYPE_H, 0, entry, 0), entry);
    end

    // Diagnosis capture, abort and scheduler
    check("datalog depth of group 2", datalog_depth(2), 17);
    check("datalog depth of group 0", datalog_depth(0), 18);
    check("push latency of type H", push_latency(TYPE_H), 7);
    check("group 2 latency", cmb_ref_sched_pkg::group_latency(2), 2);
    check("group 3 latency", cmb_ref_sched_pkg::group_latency(3), 5);
    check("weights", cmb_ref_sched_pkg::MEMORIES, 68);
    foreach (weight[w]) weight[w] = 8'(w);
    check("word 16 of the weights", cmb_ref_sched_pkg::weight_word(weight, 16), 32'h4342_4140);
    check("parallel demand with the TCAMs",
          cmb_ref_sched_pkg::sequencer_demand(2, 18'h3_0001, 0, weight), 66 + 67);
    check("sequential demand with the TCAMs",
          cmb_ref_sched_pkg::sequencer_demand(2, 18'h3_0001, 1, weight), 67);
    check("parallel demand of group 2 collars 0 to 15",
          cmb_ref_sched_pkg::sequencer_demand(2, 18'h0_FFFF, 0, weight), 40 + 41 + 42 + 43 + 44
                                                                         + 45 + 46 + 47);

    // Ring
    check("first scan of group 2", ring_select_scan_bits(18), 36);
    check("second scan of group 2, STATUS", ring_data_scan_bits(18, 1), 18 + 16 + 17);
    check("second scan of group 0, DIAGNOSIS", ring_data_scan_bits(16, 3), 16 + 64 + 15);
    check("RING_CTRL of a collar 17 read", ring_ctrl_word(17, 4, 0), 32'h0000_02C1);

    // Record of the specification's example, then collar 17 of group 2
    r = '{default: 0};
    r.test_cycle = 64'h1_0000_0123;
    r.collar = 5;
    r.element = 3;
    r.operation = 1;
    r.addr = 'h0A31;
    r.fail_bits = '0;
    r.fail_bits[17] = 1'b1;
    record = record_word(r, 0);
    check("example record word 0", record[31:0], 32'h0000_0123);
    check("example record word 1", record[63:32], 32'h0A31_0235);
    check("example record word 2", record[95:64], 32'h0000_0001);
    check("example record word 3", record[127:96], 32'h0002_0000);
    check("example record above word 3", record[255:128], 0);
    r.collar = 17;
    r.fail_bits = '1;
    record = record_word(r, 2);
    check("collar 17 record collar", record[35:32], 1);
    check("collar 17 record collar_high", record[67], 1);
    check("group 2 record failing bits", record[96+:80], {8'h00, {72{1'b1}}});

    // SEQ_STATUS and SYN_KEY with a five-bit collar
    model.last_collar = 17;
    model.last_type = TYPE_H;
    check("SEQ_STATUS collar fields", model.seq_status() & 32'h00FF_0000, 32'h00F1_0000);
    model.capture.syndrome(16, 'h2A, 0);
    check("SYN_KEY of collar 16", model.capture.syn_key_word(0), 32'h8010_002A);

    // Program 3
    default_program(3, program_elements);
    check("elements of program 3", program_elements.size(), 16);
    check("PROG_SUMMARY of program 3", prog_summary(program_elements, 3), 32'h000E_0F00);
    default_program(0, program_elements);
    check("PROG_SUMMARY of March C-", prog_summary(program_elements, 0), 32'h0001_0500);
    for (int sequential = 0; sequential < 2; sequential++) begin
      cfg = new(2, 3);
      cfg.collar_en = GROUP2_ALL;
      cfg.sequential = sequential;
      plan = new(cfg);
      check("program 3 valid collars", plan.valid_map, TCAMS);
      check("program 3 invalid collars", plan.invalid_map, 18'h0_FFFF);
      check("program 3 passes", plan.passes.size(), sequential ? 2 : 1);
      foreach (plan.passes[p]) begin
        check("program 3 pass type", plan.passes[p].mem_type, TYPE_H);
        check("program 3 slots", plan.passes[p].slot_count, 7168);
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      cfg = new(group, 3);
      cfg.collar_en = 16'hFFFF;
      plan = new(cfg);
      check($sformatf("program 3 in group %0d, valid", group), plan.valid_map, 0);
      check($sformatf("program 3 in group %0d, invalid", group), plan.invalid_map, 16'hFFFF);
    end

    // Transparent and ECC runs
    cfg = new(2, 3);
    cfg.collar_en = GROUP2_ALL;
    cfg.transparent = 1;
    plan = new(cfg);
    check("transparent program 3, valid", plan.valid_map, 0);
    check("transparent program 3, invalid", plan.invalid_map, GROUP2_ALL);
    cfg.transparent = 0;
    cfg.ecc = 1;
    plan = new(cfg);
    check("ECC program 3, valid", plan.valid_map, 0);
    cfg = new(2, 0);
    cfg.collar_en = GROUP2_ALL;
    cfg.ecc = 1;
    plan = new(cfg);
    check("ECC March C-, valid", plan.valid_map, 18'h0_00FF);
    cfg.ecc = 0;
    cfg.transparent = 1;
    plan = new(cfg);
    check("transparent March C-, valid", plan.valid_map, GROUP2_ALL);

    // Element forms of the specification, for A = 0 and A = 1
    check("up (s0,w1) with A = 0", valid_of(2, '{tcam_element('{OP_S0, OP_W1})}, TCAMS), TCAMS);
    check("down (w1,s1) with A = 0", valid_of(2, '{tcam_element('{OP_W1, OP_S1}, 1)}, TCAMS), TCAMS);
    check("down (s0,w1) with A = 0", valid_of(2, '{tcam_element('{OP_S0, OP_W1}, 1)}, TCAMS), 0);
    with_polarity(1, tcam_element('{OP_W1, OP_S1}, 1), program_elements);
    check("down (w1,s1) with A = 1", valid_of(2, program_elements, TCAMS), 0);
    with_polarity(1, tcam_element('{OP_W0, OP_S0}, 1), program_elements);
    check("down (w0,s0) with A = 1", valid_of(2, program_elements, TCAMS), TCAMS);
    with_polarity(1, tcam_element('{OP_S1, OP_W0}), program_elements);
    check("up (s1,w0) with A = 1", valid_of(2, program_elements, TCAMS), TCAMS);
    check("up (s0) with no write", valid_of(2, '{tcam_element('{OP_S0})}, TCAMS), 0);
    check("up (s0,w1,s0)", valid_of(2, '{tcam_element('{OP_S0, OP_W1, OP_S0})}, TCAMS), 0);
    check("down (w1,s1,w0) with A = 0",
          valid_of(2, '{tcam_element('{OP_W1, OP_S1, OP_W0}, 1)}, TCAMS), TCAMS);
    check("down (w1,s1,w0,s0) with A = 0",
          valid_of(2, '{tcam_element('{OP_W1, OP_S1, OP_W0, OP_S0}, 1)}, TCAMS), 0);
    e = tcam_element('{OP_S0, OP_W1});
    e.mode = 2;
    e.stride = 1;
    check("up (s0,w1) in stride mode", valid_of(2, '{e}, TCAMS), 0);
    e.mode = 1;
    e.stride = 0;
    check("up (s0,w1) in complement mode", valid_of(2, '{e}, TCAMS), 0);
    e.mode = 0;
    e.repeats = 2;
    check("up (s0,w1) with two repeats", valid_of(2, '{e}, TCAMS), 0);
    e = tcam_element('{OP_N0});
    e.repeats = 2;
    e.mode = 1;
    check("walking keys with two repeats in complement mode", valid_of(2, '{e}, TCAMS), TCAMS);
    e = tcam_element('{OP_S0, OP_W1});
    for (int background = 0; background < 6; background++) begin
      e.background = background;
      check($sformatf("up (s0,w1) on background %0d", background), valid_of(2, '{e}, TCAMS),
            background == 1 || background == 2 ? 0 : TCAMS);
    end
    e = tcam_element('{OP_N0});
    e.background = 2;
    check("walking keys on a row stripe", valid_of(2, '{e}, TCAMS), 0);
    check("search element on D and E", valid_of(2, '{tcam_element('{OP_W0})}, 18'h0_0101), 0);
    check("ordinary masked write on H", valid_of(2, '{user_element('{4'b1000})}, TCAMS), 0);
    check("ordinary masked write on D and E",
          valid_of(2, '{user_element('{4'b1000})}, 18'h0_0101), 18'h0_0101);
    check("don't-care write and walking key on H",
          valid_of(2, '{tcam_element('{OP_D0}), tcam_element('{OP_N1})}, TCAMS), TCAMS);
    check("column-fast order on H", valid_of(2, '{user_element('{OP_W0})} , TCAMS), TCAMS);
    e = user_element('{OP_W0});
    e.order = 1;
    check("column-fast order on H", valid_of(2, '{e}, TCAMS), 0);

    // Summary bits 17 to 19
    check("summary of a masked search element",
          summary_of('{tcam_element('{OP_D0}), tcam_element('{OP_N1})}) & 32'h000F_0004,
          32'h000E_0000);
    check("summary of an ordinary masked write",
          summary_of('{user_element('{4'b1000})}) & 32'h000F_0004, 32'h0000_0004);
    check("summary of a refused form", summary_of('{tcam_element('{OP_S0, OP_W1}, 1)}) & 32'h000F_0000,
          32'h0002_0000);
    e = tcam_element('{OP_S0});
    e.op_count = 0;
    check("summary of a pure pause with the search bit", summary_of('{e}) & 32'h000E_0000, 0);

    // Keys and expected outcomes
    begin
      data_table table_ = new();
      slot_t s;
      pin_expect_t x;
      cfg = new(2, 2);
      cfg.user_mask = 'h0000_F0F0;
      table_.build(cfg);
      s = '{default: 0};
      s.search = 1;
      s.row = 37;
      s.polarity = 1;
      s.write = 1;
      x = pin_expect(table_, cfg, TYPE_H, s);
      check("exact write", x.wdata, {1'b1, 32'hFFFF_FFFF, 32'hFFFF_FFFF});
      s.masked = 1;
      x = pin_expect(table_, cfg, TYPE_H, s);
      check("don't-care write", x.wdata, {1'b1, 32'h0000_F0F0, 32'hFFFF_FFFF});
      s.write = 0;
      x = pin_expect(table_, cfg, TYPE_H, s);
      check("walking key at entry 37", x.key, 32'hFFFF_FFDF);
      check("walking key outcome mask", x.outcome_mask, 10'h003);
      check("walking key outcome", x.outcome, 0);
      s.masked = 0;
      s.dont_care = 1;
      s.later = 1;
      x = pin_expect(table_, cfg, TYPE_H, s);
      check("don't-care key", x.key, 32'h0000_F0F0);
      check("hit outcome at 37", x.outcome, {8'd37, 1'b1, 1'b1});
      s.row = 255;
      x = pin_expect(table_, cfg, TYPE_H, s);
      check("hit outcome at 255", x.outcome, {8'd255, 1'b0, 1'b1});
      check("failing bits of a miss", search_fail_bits(x, 10'h000), 10'h3FD);
      s.masked = 1;
      x = pin_expect(table_, cfg, TYPE_H, s);
      check("failing bits of a hit on a walking key", search_fail_bits(x, {8'd9, 1'b1, 1'b1}), 10'h003);
    end

    // Issue span of a search element: k * 256 + 5 from first issue to last
    // compare register
    for (int k = 1; k <= 3; k++) begin
      bit [3:0] ops[$];
      repeat (k) ops.push_back(OP_N0);
      cfg = user_config(2, '{tcam_element(ops)}, TCAMS);
      plan = new(cfg);
      check($sformatf("span of a %0d-operation search element", k),
            plan.passes[0].last_op_issue + 3 + latency(TYPE_H) - (plan.passes[0].begin_cycle + 3)
            + 1, k * 256 + 5);
    end
  endtask

  // The model's scrambling and bit lines against the testbench's, at every
  // bus position, the TCAMs included
  task automatic test_scrambling();
    for (int group = 0; group < GROUPS; group++)
      for (int c = 0; c < group_collars(group); c++) begin
        int position = inst_position(group, c);
        int t = collar_type(group, c);
        shape_t s = type_shape(t);
        check($sformatf("width at position %0d", position), s.width,
              cmb_tb_pkg::inst_width(position));
        check($sformatf("words at position %0d", position), words(t),
              cmb_tb_pkg::inst_words(position));
        for (int l = 0; l < words(t); l += (position % 5) + 1) begin
          int bank, row, col, hb, hr, hc;
          log_to_phys(t, l, bank, row, col);
          cmb_tb_pkg::log_to_phys(position, l, hb, hr, hc);
          if (bank != hb || row != hr || col != hc) begin
            fail_case($sformatf("scrambling position %0d address 'h%0h", position, l),
                      $sformatf("b%0d r%0d c%0d", bank, row, col),
                      $sformatf("b%0d r%0d c%0d", hb, hr, hc));
            break;
          end
          if (phys_to_log(t, bank, row, col) != l) begin
            fail_case($sformatf("inverse scrambling position %0d", position), $sformatf("'h%0h", l),
                      $sformatf("'h%0h", phys_to_log(t, bank, row, col)));
            break;
          end
        end
        for (int i = 0; i < s.width; i++)
          for (int c = 0; c < (1 << s.col_bits); c++) begin
            int line = pcol(t, i, c);
            if (line != cmb_tb_pkg::pcol(position, i, c)
                || inverted(t, 3, line) != cmb_tb_pkg::inverted(position, 3, line)) begin
              fail_case($sformatf("bit line position %0d bit %0d col %0d", position, i, c),
                        $sformatf("%0d", line), $sformatf("%0d", cmb_tb_pkg::pcol(position, i, c)));
              i = s.width;
              break;
            end
          end
      end
  endtask

  // Played runs: an ideal design drives the TCAM arrays of the testbench
  function automatic void play_and_check(run_config cfg, group_model model, output run_plan plan);
    data_table table_ = new();
    plan = new(cfg);
    table_.build(cfg);
    cmb_scoreboard::test_name = test_name;
    cmb_scoreboard::seed = seed;
    cmb_scoreboard::play_plan(plan, table_);
    if (!cmb_scoreboard::check_run(plan, model, table_))
      fail_case("played stream", "predicted stream", cmb_scoreboard::mismatch);
  endfunction

  task automatic test_play_fault_free();
    cmb_ref_repair_pkg::repair_model repair = new();
    group_model model = new(2, repair);
    run_config cfg;
    run_plan plan;
    for (int sequential = 0; sequential < 2; sequential++) begin
      cfg = new(2, 3);
      cfg.collar_en = GROUP2_ALL;
      cfg.sequential = sequential;
      play_and_check(cfg, model, plan);
      check("FAIL_MAP", model.fail_map, 0);
      check("DONE_MAP", model.done_map, GROUP2_ALL);
      check("INVALID_MAP", model.invalid_map, 18'h0_FFFF);
      check("SEQ_STATUS", model.seq_status() & 32'h00FF_003F,
            sequential ? 32'h00F1_0012 : 32'h0070_0012);
      for (int c = TCAM_FIRST; c < TCAM_FIRST + 2; c++) begin
        check($sformatf("STATUS of collar %0d", c), model.collar_status(c), 16'h0003);
        check($sformatf("EXEC_STATUS of collar %0d", c), model.collars[c].exec_word(),
              {32'b0, 11'b0, 1'b0, 8'b0, 4'd0, 3'd2, 5'd15});
      end
    end
  endtask

  // Compared reads and searches of a played logging run into the capture
  // model at their issue cycles. An ideal design never stalls, so the run
  // must fail fewer reads than the buffer holds.
  function automatic void feed_capture(run_plan plan, group_model model, data_table table_);
    int next[COLLARS_MAX];
    capture_model cap = model.capture;
    foreach (next[c]) next[c] = 0;
    cap.start_run(plan);
    foreach (plan.passes[p]) begin
      longint unsigned issue = plan.passes[p].begin_cycle + 3;
      longint unsigned test_cycle = 0;
      int mem_type = plan.passes[p].mem_type;
      cap.start_pass();
      foreach (plan.passes[p].slots[k]) begin
        slot_t s = plan.passes[p].slots[k];
        pin_expect_t x;
        if (s.pause) begin
          issue += s.count;
          test_cycle += s.count;
          continue;
        end
        x = pin_expect(table_, plan.cfg, mem_type, s);
        for (int c = 0; c < COLLARS_MAX; c++) begin
          cmb_tb_pkg::pin_op_t op;
          if (!plan.passes[p].active[c]) continue;
          op = cmb_tb_pkg::pin_log[inst_position(plan.cfg.group, c)][next[c]];
          next[c]++;
          if (s.compare)
            cap.read_result(s, mem_type, c, issue, test_cycle, x.addr,
                            cmb_scoreboard::observed_fail_bits(op, x, type_shape(mem_type).width));
        end
        issue++;
        test_cycle++;
      end
    end
  endfunction

  // Search elements in diagnosis mode with a valid cell stuck at 0 in entry
  // 5 of the first TCAM and a match line stuck at mismatch in entry 9 of the
  // second. Each hit search of the faulty entry finds the next entry, so its
  // failing bits are the index bits 5 ^ 6 or 9 ^ 10 (bits 3:2).
  task automatic test_play_diagnosis();
    cmb_ref_repair_pkg::repair_model repair = new();
    group_model model = new(2, repair);
    data_table table_ = new();
    run_config cfg = new(2, 2);
    run_plan plan;
    capture_model cap;
    int collar[4] = '{16, 16, 17, 17};
    int element[4] = '{1, 3, 1, 3};
    int entry[4] = '{5, 5, 9, 9};
    cfg.set_program('{tcam_element('{OP_W0}), tcam_element('{OP_S0, OP_W1}, 0, 1, 1),
                      tcam_element('{OP_N1}, 0, 0, 1), tcam_element('{OP_W0, OP_S0}, 1, 1, 1)});
    cfg.collar_en = TCAMS;
    cmb_tb_pkg::clear_faults();
    cmb_tb_pkg::add_fault_text("64 saf 0 5 64 0");
    cmb_tb_pkg::add_fault_text("65 match_line 9 mismatch");
    play_and_check(cfg, model, plan);
    table_.build(cfg);
    feed_capture(plan, model, table_);
    cap = model.capture;
    check("summary", model.summary, 32'h000E_0308);
    check("FAIL_MAP", model.fail_map, TCAMS);
    check("records", cap.kept.size(), 4);
    for (int k = 0; k < 4 && k < cap.kept.size(); k++) begin
      datalog_record_t r = cap.kept[k];
      bit [RECORD_W-1:0] record = record_word(r, 2);
      int operation = element[k] == 1 ? 0 : 1;
      int slot = element[k] == 1 ? 256 + 2 * entry[k] : 1024 + 2 * (255 - entry[k]) + 1;
      check($sformatf("record %0d collar", k), r.collar, collar[k]);
      check($sformatf("record %0d element", k), r.element, element[k]);
      check($sformatf("record %0d operation", k), r.operation, operation);
      check($sformatf("record %0d entry", k), r.addr, entry[k]);
      check($sformatf("record %0d test cycle", k), r.test_cycle, slot);
      check($sformatf("record %0d failing bits", k), r.fail_bits, 'h00C);
      check($sformatf("record %0d word 1", k), record[63:32],
            {16'(entry[k]), 4'd0, 3'(operation), 5'(element[k]), 4'(collar[k] - 16)});
      check($sformatf("record %0d word 2", k), record[95:64], 32'h0000_0008);
      check($sformatf("record %0d word 3", k), record[127:96], 32'h0000_000C);
    end
    for (int k = 0; k < 2; k++) begin
      check($sformatf("SYN_KEY[%0d]", k), cap.syn_key_word(k),
            {1'b1, 10'b0, 5'(16 + k), 16'(k == 0 ? 5 : 9)});
      check($sformatf("SYN_LOW[%0d]", k), cap.syn_word(k), 64'h5);
    end
    for (int c = 16; c < 18; c++) begin
      int at = c == 16 ? 5 : 9;
      check($sformatf("DIAGNOSIS of collar %0d", c), model.collars[c].diag_word(),
            {19'b0, 8'd2, 8'd2, 16'(at), 4'd0, 3'd0, 5'd1, 1'b1});
      check($sformatf("EXEC_STATUS of collar %0d", c), model.collars[c].exec_word(),
            {10'b0, 32'h0000_000A, 1'b0, 1'b1, 3'd0, 5'd1, 4'd0, 3'd1, 5'd3});
    end
    cmb_tb_pkg::clear_faults();
  endtask

  // Each fault on the first TCAM alone: program 3 finds it there, in the
  // part of the sequence that the specification names for it, and the
  // second TCAM passes. USER_MASK is at its reset value 0.
  task automatic test_play_faults();
    string fault_texts[$] = '{
        "comparator 10 3 match", "comparator 200 31 match", "comparator 10 3 mismatch",
        "comparator 255 0 mismatch", "comparator 255 31 mismatch", "match_line 200 match",
        "match_line 0 match", "match_line 200 mismatch", "match_line 255 mismatch",
        "index_saf 0 0", "index_saf 7 1", "multi_hit_saf 0", "multi_hit_saf 1", "saf 0 5 64 0",
        "saf 0 5 64 1", "saf 0 77 33 0", "saf 0 77 33 1", "saf 0 250 12 1"
    };
    int first_element[$] = '{9, 9, 10, 10, 10, 6, 6, 7, 7, 7, 7, 7, 6, 2, 1, 2, 1, 1};
    cmb_ref_repair_pkg::repair_model repair = new();
    group_model model = new(2, repair);
    foreach (fault_texts[k]) begin
      run_config cfg = new(2, 3);
      run_plan plan;
      cfg.collar_en = TCAMS;
      cmb_tb_pkg::clear_faults();
      cmb_tb_pkg::add_fault_text($sformatf("%0d %s", TCAM_POSITION, fault_texts[k]));
      play_and_check(cfg, model, plan);
      check($sformatf("FAIL_MAP with %s", fault_texts[k]), model.fail_map, 18'h1_0000);
      check($sformatf("first failing element with %s", fault_texts[k]),
            model.collars[TCAM_FIRST].fail_element, first_element[k]);
      $display("fault %-26s first failing element %2d, DIAGNOSIS 'h%016h, elements 'h%04h",
               fault_texts[k], model.collars[TCAM_FIRST].fail_element,
               model.collars[TCAM_FIRST].diag_word(), model.collars[TCAM_FIRST].element_fail);
    end
    cmb_tb_pkg::clear_faults();
  endtask

  // Held flash banks: the demand and write rules, the example of the
  // specification and its variants with a flash run beside the held bank
  task automatic test_held_banks();
    cmb_ref_sched_pkg::weight_table_t weight;
    cmb_ref_sched_pkg::sched_model model;
    longint flash_lengths[2] = '{200, 600};
    foreach (weight[w]) weight[w] = 8'd1;
    weight[64] = 8'd10;

    check("parallel demand of bank 1 beside held bank 0",
          cmb_ref_sched_pkg::flash_demand(3'b010, weight, 2'b01), 11);
    check("series demand of bank 1 beside held bank 0",
          cmb_ref_sched_pkg::flash_demand(3'b110, weight, 2'b01), 11);
    check("series demand of bank 1, nothing held", cmb_ref_sched_pkg::flash_demand(3'b110, weight),
          1);
    check("series demand of both banks, nothing held",
          cmb_ref_sched_pkg::flash_demand(3'b111, weight), 10);
    check("parallel demand of bank 0 enabled and held",
          cmb_ref_sched_pkg::flash_demand(3'b001, weight, 2'b01), 10);
    check("demand of no bank enabled, bank 0 held",
          cmb_ref_sched_pkg::flash_demand(3'b000, weight, 2'b01), 10);

    check("BUDGET 12 beside held bank 0 refused",
          cmb_ref_sched_pkg::budget_write_refused(12, 2'b01, weight), 0);
    check("BUDGET 10 beside held bank 0 refused",
          cmb_ref_sched_pkg::budget_write_refused(10, 2'b01, weight), 0);
    check("BUDGET 9 beside held bank 0 refused",
          cmb_ref_sched_pkg::budget_write_refused(9, 2'b01, weight), 1);
    check("BUDGET 9 beside held bank 1 refused",
          cmb_ref_sched_pkg::budget_write_refused(9, 2'b10, weight), 0);
    check("BUDGET 10 beside both banks held refused",
          cmb_ref_sched_pkg::budget_write_refused(32'hFFFF_000A, 2'b11, weight), 1);
    check("WEIGHT16 byte 0 changed, bank 0 held, refused",
          cmb_ref_sched_pkg::weight16_write_refused(32'h0101_010A, 32'h0101_0109, 2'b01), 1);
    check("WEIGHT16 byte 1 changed, bank 0 held, refused",
          cmb_ref_sched_pkg::weight16_write_refused(32'h0101_010A, 32'h0101_020A, 2'b01), 0);
    check("WEIGHT16 byte 1 changed, bank 1 held, refused",
          cmb_ref_sched_pkg::weight16_write_refused(32'h0101_010A, 32'h0101_020A, 2'b10), 1);
    check("WEIGHT16 bytes 2 and 3 changed, both held, refused",
          cmb_ref_sched_pkg::weight16_write_refused(32'h0101_010A, 32'h0505_010A, 2'b11), 0);

    // Example: start write in 100, bank 0 released in 503
    model = new();
    model.budget = 12;
    model.parallel = 1;
    model.request = 5'h08;
    model.demand[3] = 8;
    model.run_length[3] = 50;
    model.bank_weight[0] = 10;
    model.bank_weight[1] = 1;
    model.add_bank_span(0, 0, 503);
    model.start_write = 100;
    model.plan();
    $display("example: %s", model.text());
    check("example, controller 3 rejected", model.rejected, 0);
    check("example, decision of controller 3", model.decision[3], 505);
    check("example, ctrl_start of controller 3", model.start_at[3], 506);
    check("example, run end", model.run_end, 506 + 50 + 2);

    // The same start with the flash controller on bank 1, which ends before
    // or after the release
    foreach (flash_lengths[k]) begin
      longint flash_done = 104 + flash_lengths[k];
      longint expected = flash_done + 2 > 505 ? flash_done + 2 : 505;
      model.request = 5'h18;
      model.demand[4] = cmb_ref_sched_pkg::flash_demand(3'b010, weight, model.held_at(100));
      model.run_length[4] = flash_lengths[k];
      model.plan();
      $display("example with the flash controller: %s", model.text());
      check("example with the flash controller, DEMAND4", model.demand[4], 11);
      check("example with the flash controller, its decision", model.decision[4], 103);
      check($sformatf("example with the flash controller done in %0d, decision of controller 3",
                      flash_done), model.decision[3], expected);
    end

    // In series controller 3 comes first and waits for the release, and the
    // flash controller follows it
    model.parallel = 0;
    model.plan();
    check("series example, decision of controller 3", model.decision[3], 505);
    check("series example, decision of the flash controller", model.decision[4], 506 + 50 + 2);

    // A bank that is never released keeps controller 3 pending until an abort
    model = new();
    model.budget = 12;
    model.parallel = 1;
    model.request = 5'h08;
    model.demand[3] = 8;
    model.run_length[3] = 50;
    model.bank_weight[0] = 10;
    model.add_bank_span(0, 0, cmb_ref_sched_pkg::UNKNOWN);
    model.start_write = 100;
    model.plan();
    check("bank never released, run end", model.run_end, cmb_ref_sched_pkg::UNKNOWN);
    check("bank never released, controller 3 launched", model.launched[3], 0);
    model.abort_write = 1000;
    model.plan();
    check("bank never released, controller 3 rejected by the abort", model.rejected[3], 1);
    check("bank never released, run end after the abort", model.run_end, 1002);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      $display("TEST FAILED no +test=NAME given");
      $finish;
    end
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cmb_tb_pkg::init_arrays();
    $display("test %s, seed %0d", test_name, seed);
    case (test_name)
      "figures": test_figures();
      "scrambling": test_scrambling();
      "play_fault_free": test_play_fault_free();
      "play_faults": test_play_faults();
      "play_diagnosis": test_play_diagnosis();
      "held_banks": test_held_banks();
      default: fail_case("test name", "a listed test", test_name);
    endcase
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED %s (%0d cases)", first_failure, failures);
    $finish;
  end

endmodule

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
