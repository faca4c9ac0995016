// Redundancy analysis and repair tests, included in cmb_tb_tests

  import cmb_ref_repair_pkg::*;

  // Repair window
  localparam bit [15:0] REPAIR_CMD = 16'h6000;
  localparam bit [15:0] REPAIR_MASK = 16'h6004;
  localparam bit [15:0] REPAIR_STATUS = 16'h6008;
  localparam bit [15:0] REPAIR_TIMEOUT = 16'h600C;
  localparam bit [15:0] REPAIR_PENDING = 16'h6010;
  localparam bit [15:0] REPAIR_UNREP = 16'h6014;
  localparam bit [15:0] REPAIR_REG_BASE = 16'h6100;
  localparam bit [15:0] RESULT_BASE = 16'h6200;
  localparam bit [15:0] ANALYSIS_BASE = 16'h6300;

  localparam bit [3:0] CMD_LOAD = 4'd1;
  localparam bit [3:0] CMD_STORE = 4'd2;
  localparam bit [3:0] CMD_APPLY = 4'd3;
  localparam bit [3:0] CMD_CLEAR = 4'd4;

  localparam int REG_RESOURCE = 5;
  localparam bit [31:0] RUN_APPLY_END = 32'h40;
  localparam bit [31:0] RUN_ANALYSIS = 32'h80;
  localparam bit [31:0] RUN_DROP = 32'h08;

  repair_model repair;
  bit [3:0] last_command = '0;

  // Small helpers
  function automatic int group_of(int r);
    return r / 8;
  endfunction

  function automatic int collar_of(int r);
    return r % 8;
  endfunction

  function automatic bit [41:0] random_bundle(int r);
    bit [41:0] value;
    value = {$urandom, $urandom};
    return normalize(repair_type(r), value);
  endfunction

  task automatic wait_repair_idle_now(int unsigned limit, output bit [31:0] status);
    int unsigned waited = 0;
    do begin
      cmb_tb_top.wait_cycles(50);
      waited += 50;
      read_reg(REPAIR_STATUS, status);
    end while (status[0] && waited < limit);
    if (status[0]) fail_case("repair controller", "idle", "still busy");
  endtask

  task automatic expect_refused(string what, bit [15:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit error;
    access(1, addr, data, unused, error);
    check($sformatf("%s refused", what), error, 1);
  endtask

  task automatic command(bit [3:0] code);
    write_reg(REPAIR_CMD, {28'b0, code});
    last_command = code;
    case (code)
      CMD_APPLY: repair.apply(repair.mask);
      CMD_CLEAR: repair.clear(repair.mask);
      default: ;
    endcase
  endtask

  task automatic set_mask(bit [23:0] mask);
    write_reg(REPAIR_MASK, {8'b0, mask});
    repair.mask = mask;
  endtask

  task automatic resource_write_now(int r, bit [41:0] value);
    ring_write(group_of(r), collar_of(r), REG_RESOURCE, {6'b0, value, 16'b0});
    repair.resource_write(r, value);
  endtask

  // Registers of the repair window and the collars against the model
  task automatic check_repair_registers_now(string when, bit [23:0] indices);
    bit [31:0] low, high;
    check_reg({when, ": REPAIR_PENDING"}, REPAIR_PENDING, {8'b0, repair.pending_map()});
    check_reg({when, ": REPAIR_UNREP"}, REPAIR_UNREP, {8'b0, repair.unrepairable_map()});
    for (int r = 0; r < REPAIR_INDICES; r++) begin
      bit [41:0] result = repair.analysers[r].result();
      if (!indices[r]) continue;
      read_reg(REPAIR_REG_BASE + 8 * r, low);
      read_reg(REPAIR_REG_BASE + 8 * r + 4, high);
      check($sformatf("%s: REPAIR_REG %0d", when, r), {high[9:0], low}, repair.registers[r]);
      check($sformatf("%s: mem_repair %0d", when, r),
            cmb_tb_top.mem_repair[42*r+:42], repair.registers[r]);
      read_reg(RESULT_BASE + 8 * r, low);
      read_reg(RESULT_BASE + 8 * r + 4, high);
      if (!repair.analysers[r].analysed) result = '0;
      check($sformatf("%s: RESULT %0d", when, r), {high[9:0], low}, result);
      read_reg(ANALYSIS_BASE + 4 * r, low);
      check($sformatf("%s: ANALYSIS %0d", when, r), low, repair.analysers[r].analysis_word());
      if (failures != 0 && repair.analysers[r].analysed)
        $display("model %0d: %s", r, repair.analysers[r].text());
    end
  endtask

  // STATUS repair field and RESOURCE of the repairable collars of a group
  task automatic check_collar_repair_now(string when, int group, bit [15:0] collars);
    bit [63:0] wide;
    for (int c = 0; c < 8; c++) begin
      int r = repair_index(group, c);
      if (!collars[c] || r < 0) continue;
      ring_read(group, c, REG_STATUS, wide);
      check($sformatf("%s: STATUS repair group %0d collar %0d", when, group, c), wide[5:4],
            repair.collar_state(r));
      ring_read(group, c, REG_RESOURCE, wide);
      check($sformatf("%s: RESOURCE group %0d collar %0d", when, group, c), wide,
            models[group].collars[c].resource_word(repair.registers[r]));
    end
  endtask

  // Failing words of one collar in issue order, from the pin log
  function automatic void analyse_collar(run_plan plan, data_table table_, int c);
    int g = plan.cfg.group;
    int r = repair_index(g, c);
    int inst = instance_of(g, c);
    int next = 0;
    repair.start_pass(r);
    foreach (plan.passes[p]) begin
      shape_t shape = type_shape(plan.passes[p].mem_type);
      if (!plan.passes[p].active[c]) continue;
      foreach (plan.passes[p].slots[k]) begin
        slot_t s = plan.passes[p].slots[k];
        pin_expect_t x;
        cmb_tb_pkg::pin_op_t op;
        if (s.pause) continue;
        if (next >= cmb_tb_pkg::pin_log[inst].size()) return;
        op = cmb_tb_pkg::pin_log[inst][next];
        next++;
        if (s.write || !s.compare) continue;
        x = pin_expect(table_, plan.cfg, plan.passes[p].mem_type, s);
        if (((op.rdata ^ x.expected) & width_mask(shape.width)) != 0)
          repair.analysers[r].feed((s.bank << shape.row_bits) + s.row,
                                   (op.rdata ^ x.expected) & width_mask(shape.width));
      end
    end
    repair.finish_pass(r);
  endfunction

  // One run of a group, then its check against the pin stream and the
  // repair model
  task automatic repair_run_now(run_config cfg, bit [31:0] extra, output run_plan plan,
                                output bit [31:0] status);
    run_config cfgs[$];
    plan = new(cfg);
    configure(cfg);
    write_reg(seq_reg(cfg.group, RUN_CFG), cfg.run_cfg_word() | extra);
    cfgs.push_back(cfg);
    start_and_wait(cfgs, 0, 0, 1000, status);
  endtask

  task automatic check_run_now(run_plan plan, bit [31:0] extra, bit [31:0] status);
    data_table table_ = new();
    int g = plan.cfg.group;
    bit logging = has_diagnosis(plan.program_elements);
    table_.build(plan.cfg);
    cmb_scoreboard::test_name = test_name;
    cmb_scoreboard::seed = seed;
    if (!cmb_scoreboard::check_run(plan, models[g], table_))
      fail_case($sformatf("pin stream of group %0d", g), "predicted stream", cmb_scoreboard::mismatch);

    if (extra & RUN_ANALYSIS)
      for (int c = 0; c < 8; c++)
        if (repair_index(g, c) >= 0 && plan.valid_map[c]) analyse_collar(plan, table_, c);
    if ((extra & RUN_APPLY_END) && !logging)
      for (int c = 0; c < 8; c++)
        if (repair_index(g, c) >= 0) repair.load_pending(repair_index(g, c));

    check_reg($sformatf("FAIL_MAP group %0d", g), seq_reg(g, FAIL_MAP), models[g].fail_map);
    check_reg($sformatf("DONE_MAP group %0d", g), seq_reg(g, DONE_MAP), models[g].done_map);
    check("SCHED_STATUS after the run", status & 32'hFFFF_FFCF,
          sched_status(5'(1) << g, models[g].fail ? 5'(1) << g : 5'b0));
  endtask

  function automatic bit [23:0] group_indices(int group, bit [15:0] collars);
    bit [23:0] w = '0;
    for (int c = 0; c < 8; c++) if (collars[c] && repair_index(group, c) >= 0) w[repair_index(group, c)] = 1;
    return w;
  endfunction

  function automatic run_config march_run(int group, bit [15:0] collars);
    run_config cfg = new(group, 0);
    cfg.collar_en = collars;
    return cfg;
  endfunction

  // Analysis run, checks, APPLY, rerun that passes on the repairable collars
  task automatic analyse_apply_rerun(int group, bit [15:0] collars, string rules[int]);
    run_plan plan;
    run_config cfg = march_run(group, collars);
    bit [23:0] indices = group_indices(group, collars);
    bit [23:0] repaired;

    repair_run(cfg, RUN_ANALYSIS, plan);
    foreach (rules[c]) begin
      int r = repair_index(group, c);
      string t = repair.analysers[r].text();
      $display("RESULT map group %0d collar %0d: %s", group, c, t);
      check_true($sformatf("model of collar %0d reached %s", c, rules[c]),
                 rules[c] == "" || t.len() >= rules[c].len() && has_text(t, rules[c]));
    end
    check_repair_registers("after the analysis run", indices);
    check_collar_repair("after the analysis run", group, collars);

    repaired = repair.pending_map();
    command(CMD_APPLY);
    check_repair_registers("after APPLY", indices);
    check_collar_repair("after APPLY", group, collars);

    repair_run(cfg, RUN_ANALYSIS, plan);
    for (int c = 0; c < 8; c++) begin
      int r = repair_index(group, c);
      if (!collars[c] || r < 0) continue;
      if (repaired[r])
        check_true($sformatf("group %0d collar %0d passes after repair", group, c),
                   models[group].collars[c].passed);
      else
        check_true($sformatf("group %0d collar %0d still fails", group, c),
                   models[group].collars[c].fail);
    end
    check_repair_registers("after the rerun", indices);
  endtask

  function automatic bit has_text(string text, string part);
    for (int k = 0; k + part.len() <= text.len(); k++)
      if (text.substr(k, k + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  // Each helper above runs in one process, so that Verilator builds its body
  // once instead of at every call site
  localparam int JOB_RUN = 0;
  localparam int JOB_REGISTERS = 1;
  localparam int JOB_COLLARS = 2;
  localparam int JOB_IDLE = 3;
  localparam int JOB_RESOURCE = 4;
  localparam int JOB_START = 5;
  localparam int JOB_CHECK = 6;

  int job_kind;
  run_config job_cfg;
  bit [31:0] job_extra;
  run_plan job_plan;
  string job_when;
  bit [23:0] job_indices;
  int job_group;
  bit [15:0] job_collars;
  int unsigned job_limit;
  bit [31:0] job_status;
  int job_index;
  bit [41:0] job_value;
  int unsigned jobs_requested = 0;
  int unsigned jobs_served = 0;

  initial begin
    forever begin
      wait (jobs_requested != jobs_served);
      case (job_kind)
        JOB_RUN: repair_run_now(job_cfg, job_extra, job_plan, job_status);
        JOB_CHECK: check_run_now(job_plan, job_extra, job_status);
        JOB_REGISTERS: check_repair_registers_now(job_when, job_indices);
        JOB_COLLARS: check_collar_repair_now(job_when, job_group, job_collars);
        JOB_IDLE: wait_repair_idle_now(job_limit, job_status);
        JOB_RESOURCE: resource_write_now(job_index, job_value);
        JOB_START: start_analysis_now(job_cfg);
        default: ;
      endcase
      jobs_served++;
    end
  end

  task automatic run_job(int kind);
    job_kind = kind;
    jobs_requested++;
    wait (jobs_served == jobs_requested);
  endtask

  task automatic repair_run(run_config cfg, bit [31:0] extra, output run_plan plan);
    job_cfg = cfg;
    job_extra = extra;
    run_job(JOB_RUN);
    run_job(JOB_CHECK);
    plan = job_plan;
  endtask

  task automatic check_run(run_plan plan, bit [31:0] extra, bit [31:0] status);
    job_plan = plan;
    job_extra = extra;
    job_status = status;
    run_job(JOB_CHECK);
  endtask

  task automatic check_repair_registers(string when, bit [23:0] indices);
    job_when = when;
    job_indices = indices;
    run_job(JOB_REGISTERS);
  endtask

  task automatic check_collar_repair(string when, int group, bit [15:0] collars);
    job_when = when;
    job_group = group;
    job_collars = collars;
    run_job(JOB_COLLARS);
  endtask

  task automatic wait_repair_idle(int unsigned limit, output bit [31:0] status);
    job_limit = limit;
    run_job(JOB_IDLE);
    status = job_status;
  endtask

  task automatic resource_write(int r, bit [41:0] value);
    job_index = r;
    job_value = value;
    run_job(JOB_RESOURCE);
  endtask

  task automatic start_analysis(run_config cfg);
    job_cfg = cfg;
    run_job(JOB_START);
  endtask

  // Reference model on the worked example and the frame
  task automatic test_repair_ref_model();
    analyser_model a = new(1);
    bit [41:0] expected;
    bit [41:0] registers[REPAIR_INDICES];
    frame_t f;

    // Worked example, first three words: the row rule takes row 10
    a.start_pass('0);
    a.feed(10, fail_bits_t'(1) << 3);
    a.feed(10, fail_bits_t'(1) << 40);
    a.feed(10, (fail_bits_t'(1) << 41) | (fail_bits_t'(1) << 42));
    check("example: spare row 0 after three words", a.row_alloc, 2'b01);
    check("example: list after three words", a.list_valid.sum() with (int'(item)), 0);

    // Rule 7 gives I/O 5 a column at its second row, because one row is free
    a.feed(200, fail_bits_t'(1) << 5);
    a.feed(300, fail_bits_t'(1) << 5);
    a.finish_pass();
    expected = bundle(2'b01, 10, 0, 2'b01, 5, 0);
    $display("RESULT worked example: %s", a.text());
    check("example by the rules: result", a.result(), expected);
    check("example by the rules: ANALYSIS", a.analysis_word(), 32'h0000_5043);

    // The same map with I/O 6 on row 300 is left to the final allocation
    a.start_pass('0);
    a.feed(10, fail_bits_t'(1) << 3);
    a.feed(10, fail_bits_t'(1) << 40);
    a.feed(10, (fail_bits_t'(1) << 41) | (fail_bits_t'(1) << 42));
    a.feed(200, fail_bits_t'(1) << 5);
    a.feed(300, fail_bits_t'(1) << 6);
    a.finish_pass();
    $display("RESULT example with I/O 6: %s", a.text());
    check("RCC result", a.result(), bundle(2'b11, 10, 200, 2'b01, 6, 0));
    check("RCC ANALYSIS", a.analysis_word(), 32'h0005_1243);

    // Final allocation order: only CRRC covers these five points
    a.start_pass('0);
    a.feed(2, fail_bits_t'(1) << 1);
    a.feed(4, fail_bits_t'(1) << 1);
    a.feed(6, fail_bits_t'(1) << 2);
    a.feed(8, fail_bits_t'(1) << 3);
    a.feed(12, fail_bits_t'(1) << 4);
    a.finish_pass();
    check("CRRC result", a.result(), bundle(2'b11, 6, 8, 2'b11, 1, 4));
    check("CRRC ANALYSIS", a.analysis_word(), 32'h000A_0543);

    // Applied spares: a failure in spare row 0 takes a column
    a.start_pass(bundle(2'b01, 100, 0, 2'b00, 0, 0));
    a.feed(100, fail_bits_t'(1) << 7);
    a.finish_pass();
    check("defective spare row result", a.result(), bundle(2'b01, 100, 0, 2'b01, 7, 0));
    check("defective spare row ANALYSIS", a.analysis_word(), 32'h0000_4063);

    // ... and is unrepairable where the spares cross
    a.start_pass(bundle(2'b01, 100, 0, 2'b01, 7, 0));
    a.feed(100, fail_bits_t'(1) << 7);
    a.finish_pass();
    check("crossing spares ANALYSIS", a.analysis_word(), 32'h0000_006D);

    // Frame: header first, CRC over the first 1024 bits
    foreach (registers[r]) registers[r] = random_bundle(r);
    f = build_frame(registers);
    check("frame header", f[15:0], 16'hC35A);
    check("frame register 23", f[16+42*23+:42], registers[23]);
    check("frame CRC", f[1039:1024], frame_crc(f));
    check("CRC of an all-ones message", frame_crc({16'h0, {1024{1'b1}}}) != frame_crc('0), 1);
  endtask

  // Maps on the three repairable types
  task automatic test_repair_maps_b();
    string rules[int];
    rules[4] = "final allocation: sequence";
    rules[5] = "rule 4";
    rules[6] = "rule 7: spare column";
    rules[7] = "final allocation: sequence 9";
    cmb_tb_pkg::load_fault_file("dv/tests/cases/repair_maps_b.flt");
    analyse_apply_rerun(0, 16'h00F0, rules);
  endtask

  task automatic test_repair_maps_d();
    string rules[int];
    rules[0] = "rule 4";
    rules[1] = "final allocation: sequence 3";
    rules[2] = "rule 7: spare column for I/O 20";
    rules[3] = "rule 7 (row rule)";
    rules[4] = "cause 2";
    rules[5] = "rule 7: spare column for I/O 2";
    rules[6] = "";
    rules[7] = "rule 7: spare column for I/O 30";
    cmb_tb_pkg::load_fault_file("dv/tests/cases/repair_maps_d.flt");
    analyse_apply_rerun(2, 16'h00FF, rules);
  endtask

  task automatic test_repair_maps_a();
    string rules[int];
    rules[0] = "rule 4: spare row for row 2047";
    rules[1] = "rule 7: spare column for I/O 142";
    rules[2] = "final allocation: sequence 3";
    rules[3] = "";
    cmb_tb_pkg::load_fault_file("dv/tests/cases/repair_maps_a.flt");
    analyse_apply_rerun(1, 16'h000F, rules);
  endtask

  // Fault list full, no cover, no free spare; APPLY leaves them alone
  task automatic test_repair_unrepairable();
    run_plan plan;
    run_config cfg = march_run(0, 16'h00F0);
    bit [23:0] indices = group_indices(0, 16'h00F0);
    int causes[4] = '{CAUSE_LIST_FULL, CAUSE_NO_COVER, CAUSE_FORCED, CAUSE_FORCED};
    cmb_tb_pkg::load_fault_file("dv/tests/cases/repair_unrepairable.flt");
    repair_run(cfg, RUN_ANALYSIS, plan);
    for (int c = 4; c < 8; c++) begin
      analyser_model a = repair.analysers[c];
      $display("RESULT map group 0 collar %0d: %s", c, a.text());
      check($sformatf("model of collar %0d unrepairable", c), a.unrepairable, 1);
      check($sformatf("model of collar %0d cause", c), a.cause, causes[c-4]);
    end
    check("list full leaves eight entries", repair.analysers[4].entries_left, 8);
    check_repair_registers("after the analysis run", indices);
    check_collar_repair("after the analysis run", 0, 16'h00F0);
    command(CMD_APPLY);
    check_repair_registers("after APPLY", indices);
    check_collar_repair("after APPLY", 0, 16'h00F0);
  endtask

  // A spare that fails once applied: a column for it, or unrepairable
  task automatic test_repair_defective_spare();
    run_plan plan;
    run_config cfg = march_run(0, 16'h00F0);
    bit [23:0] indices = group_indices(0, 16'h00F0);
    cmb_tb_pkg::load_fault_file("dv/tests/cases/repair_defective_spare.flt");

    repair_run(cfg, RUN_ANALYSIS, plan);
    check("collar 4 first result", repair.analysers[4].result(), bundle(2'b01, 100, 0, 2'b00, 0, 0));
    check("collar 5 first result", repair.analysers[5].result(), bundle(2'b01, 100, 0, 2'b11, 20, 30));
    check("collar 6 first result", repair.analysers[6].result(), bundle(2'b00, 0, 0, 2'b01, 20, 0));
    check("collar 7 first result", repair.analysers[7].result(), bundle(2'b01, 100, 0, 2'b01, 20, 0));
    check_repair_registers("first run", indices);
    command(CMD_APPLY);

    repair_run(cfg, RUN_ANALYSIS, plan);
    for (int c = 4; c < 8; c++) $display("RESULT defective spare collar %0d: %s", c, repair.analysers[c].text());
    check("collar 4 takes a column for I/O 7", repair.analysers[4].result(),
          bundle(2'b01, 100, 0, 2'b01, 7, 0));
    check("collar 5 has no free column", repair.analysers[5].analysis_word() & 32'h3F, 32'h2D);
    check("collar 6 takes a row for row 700", repair.analysers[6].result(),
          bundle(2'b01, 700, 0, 2'b01, 20, 0));
    check("collar 7 crossing spares", repair.analysers[7].analysis_word() & 32'h3F, 32'h2D);
    check_repair_registers("second run", indices);
    check_collar_repair("second run", 0, 16'h00F0);
    command(CMD_APPLY);

    repair_run(cfg, RUN_ANALYSIS, plan);
    check_true("collar 4 passes with the spare column", models[0].collars[4].passed);
    check_true("collar 6 passes with the spare row", models[0].collars[6].passed);
    check_true("collar 5 still fails", models[0].collars[5].fail);
    check_true("collar 7 still fails", models[0].collars[7].fail);
    check_repair_registers("third run", indices);
  endtask

  // Soft repair across rst_n with functional traffic on the repaired row
  task automatic test_repair_warm_reset();
    run_plan plan;
    run_config cfg = march_run(0, 16'h0010);
    int unsigned addr = phys_to_log(1, 0, 100, 0);
    bit [41:0] held;
    bit repair_moved = 0;
    cmb_tb_pkg::word_t data;
    cmb_tb_pkg::load_fault_file("dv/tests/cases/repair_row100.flt");
    repair_run(cfg, RUN_ANALYSIS, plan);
    command(CMD_APPLY);
    set_mask(24'h00_0FF0);
    write_reg(REPAIR_TIMEOUT, 32'h0000_1234);
    check("row 100 repaired", repair.registers[4], bundle(2'b01, 100, 0, 2'b00, 0, 0));
    held = cmb_tb_top.mem_repair[42*4+:42];

    fork
      cmb_tb_top.warm_reset(120);
      begin
        repeat (40) begin
          cmb_tb_pkg::word_t value = random_word() & cmb_tb_pkg::width_mask(4);
          cmb_tb_top.func_write(4, addr, value);
          cmb_tb_top.func_read(4, addr, data);
          check("functional read of the repaired row", data, value);
        end
      end
      repeat (200) begin
        @(posedge cmb_tb_top.clk);
        if (cmb_tb_top.mem_repair[42*4+:42] !== held) repair_moved = 1;
      end
    join
    check("mem_repair held across rst_n", repair_moved, 0);
    cmb_tb_top.wait_cycles(2);
    begin
      bit [31:0] value;
      bit error;
      cmb_tb_top.u_apb.read(REPAIR_MASK, value, error);
      check("repair window right after rst_n, error", error, 0);
      check("repair window right after rst_n, REPAIR_MASK", value, 32'h0000_0FF0);
    end
    repair.warm_reset();
    models[0].reset();
    check_repair_registers("after rst_n", 24'hFF_FFFF);
    check_reg("REPAIR_TIMEOUT after rst_n", REPAIR_TIMEOUT, 32'h0000_1234);
    check_reg("REPAIR_STATUS after rst_n", REPAIR_STATUS, {20'b0, 4'(CMD_APPLY), 8'h00});
    check_collar_repair("after rst_n", 0, 16'h0010);

    // por_n clears it, and the stuck cell shows again
    cmb_tb_top.power_on_reset();
    repair.power_on();
    check("mem_repair after por_n", cmb_tb_top.mem_repair[42*4+:42], 0);
    cmb_tb_top.func_write(4, addr, '0);
    cmb_tb_top.func_read(4, addr, data);
    check("functional read after por_n shows the stuck cell", data[3], 1);
    check_repair_registers("after por_n", 24'hFF_FFFF);
    check_reg("REPAIR_MASK after por_n", REPAIR_MASK, 32'h00FF_FFFF);
    check_reg("REPAIR_TIMEOUT after por_n", REPAIR_TIMEOUT, 32'h00FF_FFFF);
    check_reg("REPAIR_STATUS after por_n", REPAIR_STATUS, 32'h0);
  endtask

  // Power-on with the strap at 1 and a fused image
  task automatic por_pulse(bit autoload);
    @(negedge cmb_tb_top.clk);
    cmb_tb_top.fuse_autoload = autoload;
    cmb_tb_top.por_n = 1'b0;
    cmb_tb_top.rst_n = 1'b0;
    repeat (16) @(negedge cmb_tb_top.clk);
    cmb_tb_top.por_n = 1'b1;
    cmb_tb_top.rst_n = 1'b1;
    repair.power_on();
    for (int g = 0; g < GROUPS; g++) models[g].reset();
  endtask

  longint unsigned repair_change_cycle;
  bit watch_repair = 0;

  initial begin
    logic [1007:0] last;
    forever begin
      @(posedge cmb_tb_top.clk);
      if (watch_repair && cmb_tb_top.mem_repair !== last && repair_change_cycle == 0)
        repair_change_cycle = cmb_tb_pkg::cycle;
      last = cmb_tb_top.mem_repair;
    end
  end

  task automatic test_repair_autoload();
    bit [41:0] image_registers[REPAIR_INDICES];
    bit [31:0] data;
    bit [63:0] wide;
    bit error;
    run_plan plan;
    run_config cfg = march_run(0, 16'h0010);
    foreach (image_registers[r]) image_registers[r] = random_bundle(r);
    image_registers[4] = bundle(2'b01, 100, 0, 2'b00, 0, 0);
    cmb_tb_pkg::load_fault_file("dv/tests/cases/repair_row100.flt");
    cmb_tb_top.u_fuse.preload(build_frame(image_registers));
    repair_change_cycle = 0;
    watch_repair = 1;

    por_pulse(1);
    cmb_tb_top.wait_cycles(2);
    cmb_tb_top.u_apb.write(SCHED_CTRL, 32'h0000_0101, error);
    check("start in the first cycle after por_n refused", error, 1);
    cmb_tb_top.u_apb.write(REPAIR_CMD, {28'b0, CMD_APPLY}, error);
    check("APPLY during the autoload refused", error, 1);
    cmb_tb_top.u_apb.read(REPAIR_STATUS, data, error);
    check("REPAIR_STATUS during the autoload", data, 32'h0000_0101);
    read_reg(SCHED_STATUS, data);
    check("SCHED_STATUS repair_busy during the autoload", data[5:4], 2'b01);
    write_reg(seq_reg(0, RING_DATA_LO), 32'h0);
    write_reg(seq_reg(0, RING_DATA_HI), 32'h0);
    cmb_tb_top.u_apb.write(seq_reg(0, RING_CTRL), {22'b0, 1'b1, 1'b1, 1'b0, 3'(REG_RESOURCE), 4'd4},
                           error);
    read_reg(seq_reg(0, RING_CTRL), data);
    check("RESOURCE write during the autoload refused", error, 1);
    check("RING_CTRL.error after the refused RESOURCE write", data[17], 1);
    check_true("autoload still running after the refused accesses", cmb_tb_top.u_fuse.loads == 0);

    wait_repair_idle(5000, data);
    watch_repair = 0;
    void'(repair.load_frame(build_frame(image_registers)));
    check("REPAIR_STATUS after the autoload", data, 32'h0000_0102);
    read_reg(SCHED_STATUS, data);
    check("SCHED_STATUS repair_load", data[5:4], 2'b10);
    check("mem_repair update cycle", repair_change_cycle, cmb_tb_top.u_fuse.first_shift_cycle + 1042);
    check("fuse loads", cmb_tb_top.u_fuse.loads, 1);
    check_repair_registers("after the autoload", 24'hFF_FFFF);
    ring_read(0, 4, REG_RESOURCE, wide);
    check("RESOURCE of collar 4 after the autoload", wide[57:16], image_registers[4]);

    repair_run(cfg, 0, plan);
    check_true("fused collar 4 passes", models[0].collars[4].passed);
  endtask

  // LOAD and STORE, bad images, timeouts and por_n in mid-transfer
  task automatic transfer(bit [3:0] code, output bit [31:0] status);
    command(code);
    wait_repair_idle(20000, status);
  endtask

  task automatic test_repair_fuse_transfer();
    bit [31:0] status;
    bit [41:0] stored[REPAIR_INDICES];
    bit [41:0] fused[REPAIR_INDICES];
    frame_t image;
    int unsigned stores;

    // Soft repair on three instances, one of them with unused bits set
    resource_write(4, {$urandom, $urandom});
    resource_write(8, bundle(2'b10, 0, 2047, 2'b01, 143, 0));
    resource_write(23, {$urandom, $urandom});
    check_repair_registers("after RESOURCE writes", 24'hFF_FFFF);

    // STORE, with refusals while it programs
    stores = cmb_tb_top.u_fuse.stores;
    command(CMD_STORE);
    cmb_tb_top.wait_cycles(1500);
    expect_refused("APPLY during STORE", REPAIR_CMD, {28'b0, CMD_APPLY});
    expect_refused("start during STORE", SCHED_CTRL, 32'h0000_0101);
    expect_refused("LOAD during STORE", REPAIR_CMD, {28'b0, CMD_LOAD});
    wait_repair_idle(20000, status);
    check("REPAIR_STATUS after STORE", status, 32'h0000_0220);
    check("fuse stores", cmb_tb_top.u_fuse.stores, stores + 1);
    check("stored image", cmb_tb_top.u_fuse.image == repair.store_frame(), 1);

    // CLEAR, then LOAD brings the image back
    foreach (stored[r]) stored[r] = repair.registers[r];
    set_mask(24'hFF_FFFF);
    command(CMD_CLEAR);
    check_repair_registers("after CLEAR", 24'hFF_FFFF);
    transfer(CMD_LOAD, status);
    void'(repair.load_frame(cmb_tb_top.u_fuse.image));
    check("REPAIR_STATUS after LOAD", status, 32'h0000_0102);
    check_repair_registers("after LOAD", 24'hFF_FFFF);

    // Unused bits of a loaded image are dropped, and STORE writes them as 0
    foreach (fused[r]) fused[r] = {$urandom, $urandom};
    cmb_tb_top.u_fuse.preload(build_frame(fused));
    transfer(CMD_LOAD, status);
    check("LOAD of an image with unused bits", repair.load_frame(build_frame(fused)), 0);
    check_repair_registers("after LOAD with unused bits", 24'hFF_FFFF);
    transfer(CMD_STORE, status);
    check("normalised image stored", cmb_tb_top.u_fuse.image == repair.store_frame(), 1);

    // Blank fuse
    cmb_tb_top.u_fuse.preload('0);
    transfer(CMD_LOAD, status);
    check("REPAIR_STATUS after a blank LOAD", status, {24'h1, 4'b0000, repair.load_frame('0), 2'b00});
    check_repair_registers("after a blank LOAD", 24'hFF_FFFF);

    // Corrupted CRC, then a corrupted register bit
    foreach (fused[r]) fused[r] = random_bundle(r);
    image = build_frame(fused);
    image[1030] = !image[1030];
    cmb_tb_top.u_fuse.preload(image);
    transfer(CMD_LOAD, status);
    check("REPAIR_STATUS after a bad CRC", status, {24'h1, 4'b0000, repair.load_frame(image), 2'b00});
    check_repair_registers("after a bad CRC", 24'hFF_FFFF);
    image = build_frame(fused);
    image[16+42*5+3] = !image[16+42*5+3];
    cmb_tb_top.u_fuse.preload(image);
    transfer(CMD_LOAD, status);
    check("REPAIR_STATUS after a corrupted bit", status, {24'h1, 4'b0000, repair.load_frame(image), 2'b00});
    check_repair_registers("after a corrupted bit", 24'hFF_FFFF);

    // fuse_ack that never rises
    write_reg(REPAIR_TIMEOUT, 32'd300);
    cmb_tb_top.u_fuse.ack_never = 1;
    transfer(CMD_LOAD, status);
    check("REPAIR_STATUS after the rise timeout", status, 32'h0000_0110);
    check("fuse_req dropped", cmb_tb_top.fuse_req, 0);
    check_repair_registers("after the rise timeout", 24'hFF_FFFF);
    cmb_tb_top.u_fuse.ack_never = 0;

    // fuse_ack that stays high after a complete frame still loads it
    cmb_tb_top.u_fuse.preload(build_frame(fused));
    command(CMD_LOAD);
    wait (cmb_tb_top.fuse_shift === 1'b1);
    cmb_tb_top.u_fuse.ack_stuck_high = 1;
    wait_repair_idle(20000, status);
    void'(repair.load_frame(build_frame(fused)));
    check("REPAIR_STATUS after the fall timeout", status, 32'h0000_0112);
    check_repair_registers("after the fall timeout", 24'hFF_FFFF);

    // The next LOAD waits for fuse_ack to fall
    foreach (fused[r]) fused[r] = random_bundle(r);
    cmb_tb_top.u_fuse.preload(build_frame(fused));
    command(CMD_LOAD);
    cmb_tb_top.wait_cycles(100);
    check("fuse_req held while fuse_ack is high", cmb_tb_top.fuse_req, 0);
    @(negedge cmb_tb_top.clk);
    cmb_tb_top.u_fuse.ack_stuck_high = 0;
    wait_repair_idle(20000, status);
    void'(repair.load_frame(build_frame(fused)));
    check("REPAIR_STATUS after the waiting LOAD", status, 32'h0000_0102);
    check_repair_registers("after the waiting LOAD", 24'hFF_FFFF);

    // por_n in mid-STORE leaves the image as it was
    image = cmb_tb_top.u_fuse.image;
    write_reg(REPAIR_TIMEOUT, 32'h00FF_FFFF);
    resource_write(0, bundle(2'b01, 3, 0, 2'b00, 0, 0));
    command(CMD_STORE);
    wait (cmb_tb_top.fuse_shift === 1'b1);
    cmb_tb_top.wait_cycles(500);
    cmb_tb_top.power_on_reset();
    repair.power_on();
    for (int g = 0; g < GROUPS; g++) models[g].reset();
    check("image after por_n in mid-STORE", cmb_tb_top.u_fuse.image == image, 1);
    check_reg("REPAIR_STATUS after por_n in mid-STORE", REPAIR_STATUS, 32'h0);
    check_repair_registers("after por_n in mid-STORE", 24'hFF_FFFF);

    // por_n in mid-LOAD
    command(CMD_LOAD);
    wait (cmb_tb_top.fuse_shift === 1'b1);
    cmb_tb_top.wait_cycles(300);
    cmb_tb_top.power_on_reset();
    repair.power_on();
    check_reg("REPAIR_STATUS after por_n in mid-LOAD", REPAIR_STATUS, 32'h0);
    check_repair_registers("after por_n in mid-LOAD", 24'hFF_FFFF);
    transfer(CMD_LOAD, status);
    void'(repair.load_frame(cmb_tb_top.u_fuse.image));
    check("LOAD after por_n", status, 32'h0000_0102);
    check_repair_registers("LOAD after por_n", 24'hFF_FFFF);
  endtask

  // Each reset alone in mid-analysis and in mid-transfer
  task automatic start_analysis_now(run_config cfg);
    configure(cfg);
    write_reg(seq_reg(cfg.group, RUN_CFG), cfg.run_cfg_word() | RUN_ANALYSIS);
    cmb_tb_pkg::clear_pin_log();
    write_reg(SCHED_CTRL, {19'b0, 5'(1) << cfg.group, 8'h05});
  endtask

  // por_n alone, with rst_n and trst_n high and the strap at 0
  task automatic por_alone();
    @(negedge cmb_tb_top.clk);
    cmb_tb_top.fuse_autoload = 1'b0;
    cmb_tb_top.por_n = 1'b0;
    repeat (16) @(negedge cmb_tb_top.clk);
    cmb_tb_top.por_n = 1'b1;
  endtask

  // An APB read and a TAP read of the repair window, both started in the
  // first cycle after the reset ends. A clk-domain reset ends two rising edges
  // after its pin rises, so the APB setup phase sits between the second and
  // the third edge. Called at the falling clk edge that releases the pin.
  task automatic first_cycle_accesses(string what, bit [15:0] addr, bit [31:0] expected);
    bit [31:0] apb_data;
    bit apb_error;
    logic [31:0] tap_data;
    bit tap_error;
    bit setup_seen;
    @(posedge cmb_tb_top.clk);
    fork
      cmb_tb_top.u_apb.read(addr, apb_data, apb_error);
      cmb_tb_top.u_tap.reg_access(0, addr, 0, tap_data, tap_error);
      begin
        repeat (2) @(posedge cmb_tb_top.clk);
        setup_seen = cmb_tb_top.psel === 1'b1 && cmb_tb_top.penable === 1'b0;
      end
    join
    check_true($sformatf("%s: APB setup phase in the first cycle after reset", what), setup_seen);
    check($sformatf("%s: APB access right after reset, error", what), apb_error, 0);
    check($sformatf("%s: APB access right after reset, data", what), apb_data, expected);
    check($sformatf("%s: TAP access right after reset, error", what), tap_error, 0);
    check($sformatf("%s: TAP access right after reset, data", what), tap_data, expected);
  endtask

  // After trst_n the TAP walks from Test-Logic-Reset at once, and APB goes on
  // as well because the clk domain is not reset
  task automatic accesses_after_trst(string what, bit [15:0] addr, output bit [31:0] apb_data,
                                     output logic [31:0] tap_data);
    bit apb_error;
    bit tap_error;
    cmb_tb_top.u_tap.trst_reset();
    fork
      cmb_tb_top.u_apb.read(addr, apb_data, apb_error);
      cmb_tb_top.u_tap.reg_access(0, addr, 0, tap_data, tap_error);
    join
    check($sformatf("%s: APB access right after trst_n, error", what), apb_error, 0);
    check($sformatf("%s: TAP access right after trst_n, error", what), tap_error, 0);
  endtask

  task automatic test_repair_resets();
    run_plan plan;
    run_config cfg = march_run(0, 16'h0070);
    bit [31:0] status;
    bit [31:0] apb_data;
    logic [31:0] tap_data;
    bit [41:0] image_registers[REPAIR_INDICES];
    cmb_tb_pkg::load_fault_file("dv/tests/cases/repair_row100.flt");
    resource_write(5, bundle(2'b00, 0, 0, 2'b10, 0, 60));

    // rst_n in mid-analysis: analysers cleared, repair registers kept
    repair_run(cfg, RUN_ANALYSIS, plan);
    start_analysis(cfg);
    cmb_tb_top.wait_cycles(30000);
    cmb_tb_top.warm_reset(40);
    first_cycle_accesses("rst_n in mid-analysis", REPAIR_PENDING, 32'h0);
    repair.warm_reset();
    models[0].reset();
    check_repair_registers("after rst_n in mid-analysis", 24'hFF_FFFF);
    repair_run(cfg, RUN_ANALYSIS, plan);
    check_repair_registers("analysis after rst_n", 24'hFF_FFFF);

    // trst_n in mid-analysis changes nothing
    plan = new(cfg);
    start_analysis(cfg);
    cmb_tb_top.wait_cycles(20000);
    accesses_after_trst("trst_n in mid-analysis", REPAIR_MASK, apb_data, tap_data);
    check("APB access after trst_n in mid-analysis, data", apb_data, 32'h00FF_FFFF);
    check("TAP access after trst_n in mid-analysis, data", tap_data, 32'h00FF_FFFF);
    do begin
      cmb_tb_top.wait_cycles(1000);
      read_reg(SCHED_STATUS, status);
    end while (!status[1]);
    check_run(plan, RUN_ANALYSIS, status);
    check_repair_registers("analysis across trst_n", 24'hFF_FFFF);

    // por_n in mid-analysis clears the repair state as well
    start_analysis(cfg);
    cmb_tb_top.wait_cycles(30000);
    por_alone();
    first_cycle_accesses("por_n in mid-analysis", REPAIR_REG_BASE + 8 * 5, 32'h0);
    repair.power_on();
    for (int g = 0; g < GROUPS; g++) models[g].reset();
    check_repair_registers("after por_n in mid-analysis", 24'hFF_FFFF);
    check_reg("REPAIR_MASK after por_n", REPAIR_MASK, 32'h00FF_FFFF);
    check_reg("REPAIR_STATUS after por_n", REPAIR_STATUS, 32'h0);

    // rst_n and trst_n in mid-LOAD leave the transfer alone
    foreach (image_registers[r]) image_registers[r] = random_bundle(r);
    cmb_tb_top.u_fuse.preload(build_frame(image_registers));
    command(CMD_LOAD);
    wait (cmb_tb_top.fuse_shift === 1'b1);
    cmb_tb_top.wait_cycles(200);
    cmb_tb_top.warm_reset(30);
    first_cycle_accesses("rst_n in mid-LOAD", REPAIR_MASK, 32'h00FF_FFFF);
    repair.warm_reset();
    wait_repair_idle(5000, status);
    void'(repair.load_frame(build_frame(image_registers)));
    check("REPAIR_STATUS after rst_n in mid-LOAD", status, 32'h0000_0102);
    check_repair_registers("after rst_n in mid-LOAD", 24'hFF_FFFF);

    // The loaded flag of the last LOAD stays up, and the TAP read can land
    // before or after the end of the frame
    foreach (image_registers[r]) image_registers[r] = random_bundle(r);
    cmb_tb_top.u_fuse.preload(build_frame(image_registers));
    command(CMD_LOAD);
    wait (cmb_tb_top.fuse_shift === 1'b1);
    cmb_tb_top.wait_cycles(200);
    accesses_after_trst("trst_n in mid-LOAD", REPAIR_STATUS, apb_data, tap_data);
    check("APB access after trst_n in mid-LOAD, data", apb_data, 32'h0000_0103);
    check_true("TAP access after trst_n in mid-LOAD, data",
               tap_data == 32'h0000_0103 || tap_data == 32'h0000_0102);
    wait_repair_idle(5000, status);
    void'(repair.load_frame(build_frame(image_registers)));
    check("REPAIR_STATUS after trst_n in mid-LOAD", status, 32'h0000_0102);
    check_repair_registers("after trst_n in mid-LOAD", 24'hFF_FFFF);

    // por_n in mid-LOAD drops the transfer and the loaded flag
    command(CMD_LOAD);
    wait (cmb_tb_top.fuse_shift === 1'b1);
    cmb_tb_top.wait_cycles(300);
    por_alone();
    first_cycle_accesses("por_n in mid-LOAD", REPAIR_STATUS, 32'h0);
    repair.power_on();
    for (int g = 0; g < GROUPS; g++) models[g].reset();
    check_repair_registers("after por_n in mid-LOAD", 24'hFF_FFFF);
    transfer(CMD_LOAD, status);
    void'(repair.load_frame(cmb_tb_top.u_fuse.image));
    check("LOAD after por_n in mid-LOAD", status, 32'h0000_0102);
    check_repair_registers("LOAD after por_n in mid-LOAD", 24'hFF_FFFF);
  endtask

  // Apply at end in a non-logging run, and none in a logging run
  task automatic test_repair_apply_at_end();
    run_plan plan;
    run_config cfg = march_run(0, 16'h0030);
    run_config logging = new(0, 1);
    cmb_tb_pkg::load_fault_file("dv/tests/cases/repair_row100.flt");

    repair_run(cfg, RUN_ANALYSIS | RUN_APPLY_END, plan);
    check("collar 4 loaded at the end", repair.registers[4], bundle(2'b01, 100, 0, 2'b00, 0, 0));
    check_repair_registers("after apply at end", 24'hFF_FFFF);
    check_collar_repair("after apply at end", 0, 16'h0030);
    repair_run(cfg, RUN_ANALYSIS, plan);
    check_true("collar 4 passes after apply at end", models[0].collars[4].passed);
    check_true("collar 5 passes after apply at end", models[0].collars[5].passed);

    // Diagnosis sequence with the drop policy: analysed, nothing loaded
    logging.collar_en = 16'h0040;
    repair_run(logging, RUN_ANALYSIS | RUN_APPLY_END | RUN_DROP, plan);
    check("collar 6 pending after a logging run", repair.analysers[6].pending, 1);
    check("collar 6 register untouched", repair.registers[6], 0);
    check_repair_registers("after a logging run with apply at end", 24'hFF_FFFF);
    check_collar_repair("after a logging run with apply at end", 0, 16'h0040);
  endtask

  // One process per test, so that each test's expanded body is its own
  // function in the C++ model
  `CMB_LISTED_TEST("repair_ref_model", begin repair.power_on(); test_repair_ref_model(); end)
  `CMB_LISTED_TEST("repair_maps_b", begin repair.power_on(); test_repair_maps_b(); end)
  `CMB_LISTED_TEST("repair_maps_d", begin repair.power_on(); test_repair_maps_d(); end)
  `CMB_LISTED_TEST("repair_maps_a", begin repair.power_on(); test_repair_maps_a(); end)
  `CMB_LISTED_TEST("repair_unrepairable", begin repair.power_on(); test_repair_unrepairable(); end)
  `CMB_LISTED_TEST("repair_defective_spare", begin repair.power_on(); test_repair_defective_spare(); end)
  `CMB_LISTED_TEST("repair_warm_reset", begin repair.power_on(); test_repair_warm_reset(); end)
  `CMB_LISTED_TEST("repair_autoload_fused", begin repair.power_on(); test_repair_autoload(); end)
  `CMB_LISTED_TEST("repair_fuse_transfer", begin repair.power_on(); test_repair_fuse_transfer(); end)
  `CMB_LISTED_TEST("repair_resets", begin repair.power_on(); test_repair_resets(); end)
  `CMB_LISTED_TEST("repair_apply_at_end", begin repair.power_on(); test_repair_apply_at_end(); end)
