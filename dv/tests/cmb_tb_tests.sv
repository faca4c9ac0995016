// Top-level tests, one per +test=NAME
// Model arithmetic runs on int and narrows into register fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module cmb_tb_tests;
  import cmb_ref_pkg::*;

  // Global window
  localparam bit [15:0] ID = 16'h0000;
  localparam bit [15:0] SCHED_CTRL = 16'h0004;
  localparam bit [15:0] SCHED_STATUS = 16'h0008;
  localparam bit [15:0] IRQ_STATUS = 16'h0010;
  localparam bit [15:0] IRQ_ENABLE = 16'h0014;
  localparam bit [31:0] ID_VALUE = 32'hC3B1_0103;
  localparam bit [31:0] IDCODE_VALUE = 32'h1C3B_1001;

  // Sequencer window
  localparam bit [11:0] SEQ_STATUS = 12'h000;
  localparam bit [11:0] RUN_CFG = 12'h004;
  localparam bit [11:0] COLLAR_EN = 12'h008;
  localparam bit [11:0] PROG_LENGTH = 12'h00C;
  localparam bit [11:0] DONE_MAP = 12'h010;
  localparam bit [11:0] FAIL_MAP = 12'h014;
  localparam bit [11:0] INVALID_MAP = 12'h018;
  localparam bit [11:0] CYCLE_LO = 12'h020;
  localparam bit [11:0] CYCLE_HI = 12'h024;
  localparam bit [11:0] PROG_SUMMARY = 12'h028;
  localparam bit [11:0] PAUSE0 = 12'h040;
  localparam bit [11:0] RING_CTRL = 12'h080;
  localparam bit [11:0] RING_DATA_LO = 12'h084;
  localparam bit [11:0] RING_DATA_HI = 12'h088;
  localparam bit [11:0] USER_BG_A = 12'h100;
  localparam bit [11:0] USER_BG_B = 12'h120;
  localparam bit [11:0] USER_MASK = 12'h140;
  localparam bit [11:0] ELEM_BASE = 12'h400;
  localparam bit [11:0] DLOG_HEAD0 = 12'h800;
  localparam bit [11:0] DLOG_POP = 12'h820;
  localparam bit [11:0] DLOG_STATUS = 12'h824;
  localparam bit [11:0] DLOG_STALLS = 12'h830;

  // Collar registers on the ring
  localparam int REG_STATUS = 1;
  localparam int REG_EXEC = 2;
  localparam int REG_DIAG = 3;
  localparam int REG_SIGNATURE = 4;
  localparam int REG_ECC = 7;

  localparam int DLOG_WORDS = 8;

  string test_name = "";
  int unsigned seed = 1;
  int failures = 0;
  string first_failure = "";
  bit use_apb = 1;

  group_model models[GROUPS];
  bit [DLOG_WORDS*32-1:0] logged[GROUPS][$];

  // Results
  function automatic void fail_case(string what, string expected, string seen);
    failures++;
    $display("case: test %s, seed %0d, cycle %0d, %s: expected %s, seen %s", test_name, seed,
             cmb_tb_pkg::cycle, what, expected, seen);
    if (first_failure == "")
      first_failure = $sformatf("%s: expected %s, seen %s", what, expected, seen);
  endfunction

  function automatic void check(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) fail_case(what, $sformatf("'h%0h", expected), $sformatf("'h%0h", seen));
  endfunction

  function automatic void check_true(string what, bit condition);
    if (!condition) fail_case(what, "true", "false");
  endfunction

  task automatic finish_test();
    if (cmb_tb_pkg::protocol_errors != 0)
      fail_case("memory protocol errors", "0", $sformatf("%0d", cmb_tb_pkg::protocol_errors));
    if (cmb_tb_top.u_tap.errors != 0)
      fail_case("TAP driver errors", "0", $sformatf("%0d", cmb_tb_top.u_tap.errors));
    if (cmb_tb_top.u_apb.errors != 0)
      fail_case("APB driver errors", "0", $sformatf("%0d", cmb_tb_top.u_apb.errors));
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED %s (%0d cases)", first_failure, failures);
    $finish;
  endtask

  // Collars of a group and bus positions, from the memory map. Group 2 has
  // 18 collars, and its TCAMs follow the 64 SRAMs on the buses.
  function automatic int collar_count(int group);
    return cmb_tb_pkg::cmb_group_collars(group);
  endfunction

  localparam int SRAM_INSTANCES = 64;

  function automatic int instance_of(int group, int collar);
    return cmb_tb_pkg::cmb_inst_position(group, collar);
  endfunction

  // Opens a window of the power monitor with all 68 weights
  function automatic void power_open(string name, bit [7:0] weights[cmb_ref_sched_pkg::MEMORIES],
                                     int budget);
    cmb_tb_top.u_power.open_weights(name, weights, budget);
  endfunction

  // Register access through the TAP or APB
  function automatic bit [15:0] seq_reg(int group, bit [11:0] offset);
    return 16'h1000 * (group + 1) + offset;
  endfunction

  // Every register access is made by one process, and the run and check
  // steps likewise. Verilator expands a task at each call site, and calling
  // the drivers from every helper made the model grow past what it builds.
  bit request_write;
  bit [15:0] request_addr;
  bit [31:0] request_wdata;
  bit [31:0] reply_rdata;
  bit reply_error;
  int unsigned accesses_requested = 0;
  int unsigned accesses_served = 0;

  initial begin
    forever begin
      logic [31:0] data;
      bit err;
      wait (accesses_requested != accesses_served);
      data = '0;
      if (use_apb) begin
        if (request_write) cmb_tb_top.u_apb.write(request_addr, request_wdata, err);
        else cmb_tb_top.u_apb.read(request_addr, data, err);
      end else begin
        cmb_tb_top.u_tap.reg_access(request_write, request_addr, request_wdata, data, err);
      end
      reply_rdata = data;
      reply_error = err;
      accesses_served++;
    end
  end

  task automatic access(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                        output bit error);
    request_write = write;
    request_addr = addr;
    request_wdata = wdata;
    accesses_requested++;
    wait (accesses_served == accesses_requested);
    rdata = reply_rdata;
    error = reply_error;
  endtask

  task automatic write_reg(bit [15:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit error;
    access(1, addr, data, unused, error);
    if (error) fail_case($sformatf("write 0x%04h", addr), "no error", "error");
  endtask

  task automatic read_reg(bit [15:0] addr, output bit [31:0] data);
    bit error;
    access(0, addr, 0, data, error);
    if (error) fail_case($sformatf("read 0x%04h", addr), "no error", "error");
  endtask

  task automatic check_reg(string what, bit [15:0] addr, bit [31:0] expected);
    bit [31:0] data;
    read_reg(addr, data);
    check(what, data, expected);
  endtask

  // Ring window
  task automatic ring_access(int group, int collar, int register, bit write, bit [63:0] wdata,
                             output bit [63:0] rdata);
    bit [31:0] ctrl;
    bit [31:0] low, high;
    int polls = 0;
    rdata = '0;
    if (write) begin
      write_reg(seq_reg(group, RING_DATA_LO), wdata[31:0]);
      write_reg(seq_reg(group, RING_DATA_HI), wdata[63:32]);
    end
    write_reg(seq_reg(group, RING_CTRL),
              {22'b0, 1'b1, write, 1'(collar >> 4), 3'(register), 4'(collar)});
    do begin
      read_reg(seq_reg(group, RING_CTRL), ctrl);
      polls++;
    end while (ctrl[16] && polls < 1000);
    if (ctrl[16] || ctrl[17]) begin
      fail_case($sformatf("ring access group %0d collar %0d register %0d", group, collar, register),
                "completed", ctrl[16] ? "busy" : "refused");
      return;
    end
    if (write) return;
    read_reg(seq_reg(group, RING_DATA_LO), low);
    read_reg(seq_reg(group, RING_DATA_HI), high);
    rdata = {high, low};
  endtask

  task automatic ring_read(int group, int collar, int register, output bit [63:0] data);
    ring_access(group, collar, register, 0, '0, data);
  endtask

  task automatic ring_write(int group, int collar, int register, bit [63:0] data);
    bit [63:0] unused;
    ring_access(group, collar, register, 1, data, unused);
  endtask

  // Run setup
  function automatic int group_words(int group);
    return (group_width(group) + 31) / 32;
  endfunction

  task automatic configure(run_config cfg);
    int g = cfg.group;
    write_reg(seq_reg(g, RUN_CFG), cfg.run_cfg_word());
    if (cfg.resume || cfg.syn_range != 32'hFFFF_0000) configure_capture(cfg);
    write_reg(seq_reg(g, COLLAR_EN), 32'(cfg.collar_en));
    for (int p = 0; p < 3; p++) write_reg(seq_reg(g, PAUSE0 + 4 * p), cfg.pause[p]);
    for (int k = 0; k < group_words(g); k++) begin
      write_reg(seq_reg(g, USER_BG_A + 4 * k), cfg.user_bg_a[32*k+:32]);
      write_reg(seq_reg(g, USER_BG_B + 4 * k), cfg.user_bg_b[32*k+:32]);
      write_reg(seq_reg(g, USER_MASK + 4 * k), cfg.user_mask[32*k+:32]);
    end
    if (cfg.program_select == 2) begin
      write_reg(seq_reg(g, PROG_LENGTH), cfg.prog_length);
      for (int e = 0; e < cfg.prog_length; e++) begin
        write_reg(seq_reg(g, ELEM_BASE + 8 * e), cfg.elem_cfg[e]);
        write_reg(seq_reg(g, ELEM_BASE + 8 * e + 4), cfg.elem_ops[e]);
      end
    end
  endtask

  // Seeds every enabled collar's signature with its own value
  task automatic seed_signatures(run_config cfg);
    for (int c = 0; c < collar_count(cfg.group); c++) begin
      bit [31:0] value;
      if (!cfg.collar_en[c]) continue;
      value = $urandom;
      ring_write(cfg.group, c, REG_SIGNATURE, {32'b0, value});
      models[cfg.group].collars[c].signature = value;
    end
  endtask

  // Datalog records of a group, read and popped. A datalog that cannot be
  // read fails the test once instead of at every poll. Under +no_datalog the
  // records are popped unread, because a full buffer holds the run.
  bit datalog_missing = 0;
  bit datalog_unread = 0;

  task automatic drain_datalog(int group);
    bit [31:0] status;
    bit error;
    if (datalog_missing && !datalog_unread) return;
    if ($test$plusargs("no_datalog") && !datalog_unread) begin
      $display("datalog check skipped by +no_datalog: records are popped unread");
      datalog_missing = 1;
      datalog_unread = 1;
    end
    access(0, seq_reg(group, DLOG_STATUS), 0, status, error);
    if (error) begin
      datalog_missing = 1;
      datalog_unread = 0;
      fail_case($sformatf("DLOG_STATUS group %0d", group), "readable", "error");
      return;
    end
    repeat (status[4:0]) begin
      bit [DLOG_WORDS*32-1:0] record;
      if (!datalog_unread)
        for (int w = 0; w < DLOG_WORDS; w++) read_reg(seq_reg(group, DLOG_HEAD0 + 4 * w), record[32*w+:32]);
      write_reg(seq_reg(group, DLOG_POP), 32'h0);
      if (!datalog_unread) logged[group].push_back(record);
    end
  endtask

  function automatic bit [DLOG_WORDS*32-1:0] record_bits(datalog_record_t r);
    bit [DLOG_WORDS*32-1:0] bits = '0;
    bits[31:0] = r.test_cycle[31:0];
    bits[35:32] = r.collar[3:0];
    bits[40:36] = r.element;
    bits[43:41] = r.operation;
    bits[47:44] = r.repeat_index;
    bits[63:48] = r.addr;
    bits[65:64] = r.test_cycle[33:32];
    bits[66] = r.bitmap;
    bits[67] = r.collar[4];
    bits[96+:WORD_W] = r.fail_bits;
    return bits;
  endfunction

  // Starts the sequencers of the given configurations and waits for the end.
  // Every SCHED_STATUS seen while polling must show fail with done when the
  // run is expected to fail.
  task automatic start_and_wait(run_config cfgs[$], bit drain, bit expect_fail,
                                int unsigned poll_cycles, output bit [31:0] status);
    bit [4:0] request = '0;
    int polls = 0;
    foreach (cfgs[k]) request[cfgs[k].group] = 1'b1;
    foreach (cfgs[k]) logged[cfgs[k].group].delete();
    foreach (cfgs[k]) models[cfgs[k].group].capture.pops.delete();
    cmb_tb_pkg::clear_pin_log();

    // Start with the scheduler in parallel mode
    write_reg(SCHED_CTRL, {19'b0, request, 8'h05});
    do begin
      cmb_tb_top.wait_cycles(poll_cycles);
      read_reg(SCHED_STATUS, status);
      if (expect_fail && status[1] && !status[2]) fail_case("SCHED_STATUS at done", "fail", "pass");
      if (drain) foreach (cfgs[k]) drain_datalog(cfgs[k].group);
      polls++;
    end while (!status[1] && polls < 100000);
    if (!status[1]) fail_case("run end", "done", "still running");
    if (drain) foreach (cfgs[k]) drain_datalog(cfgs[k].group);
  endtask

  // Compares one group's run with the model. The analysers and apply at end
  // are modelled here too, because the STATUS repair field shows them.
  task automatic check_group_now(run_plan plan, bit check_log);
    int g = plan.cfg.group;
    data_table table_ = new();
    group_model model = models[g];
    bit logging = plan.logging;
    bit [31:0] data;
    bit [63:0] wide;
    bit [31:0] status_mask = 32'hFFFF_FFFF;

    table_.build(plan.cfg);
    cmb_scoreboard::test_name = test_name;
    cmb_scoreboard::seed = seed;
    if (!cmb_scoreboard::check_run(plan, model, table_))
      fail_case($sformatf("pin stream of group %0d", g), "predicted stream",
                cmb_scoreboard::mismatch);
    if (check_log && !datalog_missing) check_capture_stream(plan, table_);

    if (analysis_run(plan.cfg, plan.program_elements))
      for (int c = 0; c < 8; c++)
        if (cmb_ref_repair_pkg::repair_index(g, c) >= 0 && plan.valid_map[c])
          analyse_collar(plan, table_, c);
    if (apply_end_run(plan.cfg, plan.program_elements))
      for (int c = 0; c < 8; c++)
        if (cmb_ref_repair_pkg::repair_index(g, c) >= 0)
          model.repair.load_pending(cmb_ref_repair_pkg::repair_index(g, c));

    // The collar and type fields are named only for sequential runs with a pass
    if (plan.passes.size() == 0) status_mask[23:16] = '0;
    else if (!plan.sequential) begin
      status_mask[19:16] = '0;
      status_mask[23] = 1'b0;
    end
    read_reg(seq_reg(g, SEQ_STATUS), data);
    check($sformatf("SEQ_STATUS group %0d", g), data & status_mask,
          model.seq_status() & status_mask);
    check_reg($sformatf("DONE_MAP group %0d", g), seq_reg(g, DONE_MAP), model.done_map);
    check_reg($sformatf("FAIL_MAP group %0d", g), seq_reg(g, FAIL_MAP), model.fail_map);
    check_reg($sformatf("INVALID_MAP group %0d", g), seq_reg(g, INVALID_MAP), model.invalid_map);
    check_reg($sformatf("PROG_SUMMARY group %0d", g), seq_reg(g, PROG_SUMMARY), model.summary);
    if (plan.passes.size() != 0) begin
      check_reg($sformatf("CYCLE_LO group %0d", g), seq_reg(g, CYCLE_LO), model.cycle_count[31:0]);
      check_reg($sformatf("CYCLE_HI group %0d", g), seq_reg(g, CYCLE_HI), model.cycle_count[33:32]);
    end

    for (int c = 0; c < collar_count(g); c++) begin
      collar_model collar = model.collars[c];
      if (!plan.cfg.collar_en[c]) continue;
      ring_read(g, c, REG_STATUS, wide);
      check($sformatf("STATUS group %0d collar %0d", g, c), wide, model.collar_status(c));
      ring_read(g, c, REG_EXEC, wide);
      check($sformatf("EXEC_STATUS group %0d collar %0d", g, c), wide, collar.exec_word());
      ring_read(g, c, REG_DIAG, wide);
      check($sformatf("DIAGNOSIS group %0d collar %0d", g, c), wide, collar.diag_word());
      ring_read(g, c, REG_SIGNATURE, wide);
      check($sformatf("SIGNATURE group %0d collar %0d", g, c), wide, collar.signature);
      ring_read(g, c, REG_ECC, wide);
      check($sformatf("ECC group %0d collar %0d", g, c), wide, collar.ecc_word());
    end

    if (check_log && !datalog_missing) begin
      check($sformatf("datalog records group %0d", g), logged[g].size(), model.capture.kept.size());
      foreach (model.capture.kept[k]) begin
        if (k >= logged[g].size()) break;
        if (logged[g][k] !== record_bits(model.capture.kept[k]))
          fail_case($sformatf("datalog record %0d group %0d", k, g),
                    $sformatf("'h%0h", record_bits(model.capture.kept[k])),
                    $sformatf("'h%0h", logged[g][k]));
      end
      check_log_counts(g);
      check_syndromes(g);
    end
  endtask

  run_plan check_plan;
  bit check_log_request;
  int unsigned checks_requested = 0;
  int unsigned checks_served = 0;

  initial begin
    forever begin
      wait (checks_requested != checks_served);
      check_group_now(check_plan, check_log_request);
      checks_served++;
    end
  end

  task automatic check_group(run_plan plan, bit check_log);
    check_plan = plan;
    check_log_request = check_log;
    checks_requested++;
    wait (checks_served == checks_requested);
  endtask

  // Configures, seeds, runs and checks a set of groups
  task automatic run_groups_now(run_config cfgs[$], bit seed_signature, bit expect_fail,
                                output run_plan plans[$]);
    bit [31:0] status;
    bit [4:0] request = '0;
    bit [4:0] failed = '0;
    bit logging = 0;
    plans.delete();
    foreach (cfgs[k]) begin
      run_plan plan = new(cfgs[k]);
      plans.push_back(plan);
      request[cfgs[k].group] = 1'b1;
      if (plan.logging) logging = 1;
      configure(cfgs[k]);
      if (seed_signature) seed_signatures(cfgs[k]);
    end
    // A status read through the TAP takes about 500 cycles, so polling as
    // often as on APB would keep the TAP busy for the whole run
    start_and_wait(cfgs, logging, expect_fail, use_apb ? 500 : 5000, status);
    foreach (plans[k]) begin
      check_group(plans[k], plans[k].logging);
      if (models[plans[k].cfg.group].fail) failed[plans[k].cfg.group] = 1'b1;
    end
    check("SCHED_STATUS", status & 32'hFFFF_FFCF, sched_status(request, failed));
    check("bist_done", cmb_tb_top.bist_done, 1);
    check("bist_fail", cmb_tb_top.bist_fail, failed != 0);
  endtask

  run_config run_cfgs[$];
  run_plan run_plans[$];
  bit run_seed;
  bit run_expect_fail;
  int unsigned runs_requested = 0;
  int unsigned runs_served = 0;

  initial begin
    forever begin
      wait (runs_requested != runs_served);
      run_groups_now(run_cfgs, run_seed, run_expect_fail, run_plans);
      runs_served++;
    end
  end

  task automatic run_groups(run_config cfgs[$], bit seed_signature, bit expect_fail,
                            output run_plan plans[$]);
    run_cfgs = cfgs;
    run_seed = seed_signature;
    run_expect_fail = expect_fail;
    runs_requested++;
    wait (runs_served == runs_requested);
    plans = run_plans;
  endtask

  task automatic run_one(run_config cfg, bit seed_signature, output run_plan plan);
    run_config cfgs[$];
    run_plan plans[$];
    cfgs.push_back(cfg);
    run_groups(cfgs, seed_signature, 0, plans);
    plan = plans[0];
  endtask

  // Program building
  function automatic element_t element(bit [3:0] ops[$], bit down = 0, int order = 0,
                                       int background = 0, bit polarity = 0, int repeats = 1);
    element_t e;
    e = decode_element('0, '0);
    e.op_count = ops.size();
    e.down = down;
    e.order = order;
    e.background = background;
    e.polarity = polarity;
    e.repeats = repeats;
    foreach (ops[k]) e.ops[k] = ops[k];
    return e;
  endfunction

  function automatic element_t pause_element(int pause, int repeats);
    element_t e = decode_element('0, '0);
    e.pause = pause;
    e.repeats = repeats;
    return e;
  endfunction

  function automatic void set_program(run_config cfg, element_t program_elements[$]);
    cfg.program_select = 2;
    cfg.prog_length = program_elements.size();
    foreach (program_elements[e]) cfg.set_element(e, program_elements[e]);
  endfunction

  function automatic word_t random_word();
    word_t value;
    for (int k = 0; k < 5; k++) value[32*k+:32] = $urandom;
    return value;
  endfunction

  function automatic run_config single_collar(int group, int collar, int program_select);
    run_config cfg = new(group, program_select);
    cfg.collar_en = '0;
    cfg.collar_en[collar] = 1'b1;
    return cfg;
  endfunction

  // Pin log helpers
  function automatic int first_op_of_element(int collar, int element_index, run_plan plan);
    int count = 0;
    foreach (plan.passes[p]) begin
      if (!plan.passes[p].active[collar]) continue;
      foreach (plan.passes[p].slots[s]) begin
        if (plan.passes[p].slots[s].pause) continue;
        if (plan.passes[p].slots[s].element == element_index) return count;
        count++;
      end
    end
    return -1;
  endfunction

  function automatic int ops_of_element(run_plan plan, int collar, int element_index);
    int count = 0;
    foreach (plan.passes[p]) begin
      if (!plan.passes[p].active[collar]) continue;
      foreach (plan.passes[p].slots[s])
        if (!plan.passes[p].slots[s].pause && plan.passes[p].slots[s].element == element_index)
          count++;
    end
    return count;
  endfunction

  // Tests

  // Scrambling and data generation against the examples and the harness
  task automatic test_ref_model_check();
    int bank, row, col;
    element_t program_elements[$];
    bit [31:0] data;
    log_to_phys(0, 14'h0025, bank, row, col);
    check("type A 0x0025 bank", bank, 1);
    check("type A 0x0025 row", row, 9'h1FE);
    check("type A 0x0025 col", col, 1);
    check("type A bit 3 bit line", pcol(0, 3, col), 30);
    check("type A bit 3 inverted", inverted(0, row, 30), 1);
    for (int inst = 0; inst < cmb_tb_pkg::CMB_INSTANCES; inst++) begin
      int t = collar_type(cmb_tb_pkg::cmb_inst_group(inst), cmb_tb_pkg::cmb_inst_collar(inst));
      shape_t s = type_shape(t);
      for (int l = 0; l < words(t); l += (inst % 5) + 1) begin
        int hb, hr, hc;
        log_to_phys(t, l, bank, row, col);
        cmb_tb_pkg::log_to_phys(inst, l, hb, hr, hc);
        if (bank != hb || row != hr || col != hc) begin
          fail_case($sformatf("scrambling instance %0d address 'h%0h", inst, l),
                    $sformatf("b%0d r%0d c%0d", bank, row, col), $sformatf("b%0d r%0d c%0d", hb, hr, hc));
          break;
        end
        if (phys_to_log(t, bank, row, col) != l) begin
          fail_case($sformatf("inverse scrambling instance %0d", inst), $sformatf("'h%0h", l),
                    $sformatf("'h%0h", phys_to_log(t, bank, row, col)));
          break;
        end
      end
      for (int i = 0; i < s.width; i++)
        for (int c = 0; c < (1 << s.col_bits); c++) begin
          int line = pcol(t, i, c);
          if (line != cmb_tb_pkg::pcol(inst, i, c)
              || inverted(t, 3, line) != cmb_tb_pkg::inverted(inst, 3, line)) begin
            fail_case($sformatf("bit line instance %0d bit %0d col %0d", inst, i, c),
                      $sformatf("%0d", line), $sformatf("%0d", cmb_tb_pkg::pcol(inst, i, c)));
            i = s.width;
            break;
          end
        end
    end

    default_program(0, program_elements);
    check("March C- summary", prog_summary(program_elements, 0), 32'h0001_0500);
    check("March C- reads", read_count(program_elements), 5);
    default_program(1, program_elements);
    check("diagnosis reads", read_count(program_elements), 14);
    check("diagnosis summary", prog_summary(program_elements, 1), 32'h0000_0E08);
    check("CRC of 1 from 0", signature_step(32'h0, 144'h1, 144), 32'h04C1_1DB7);
    check("CRC feedback over one bit", signature_step(32'h8000_0000, 144'h0, 1), 32'h04C1_1DB7);
    // CRC-32/POSIX checks 123456789 as 32'h765E_7680, which includes a final inversion
    check("CRC of ASCII 123456789", signature_step(32'h0, 72'h31_3233_3435_3637_3839, 72),
          32'h89A1_897F);
    check("CRC of a type A word of ones", signature_step(32'h0, {144{1'b1}}, 144),
          32'h05B6_735A);

    read_reg(ID, data);
    check("ID", data, ID_VALUE);
    read_reg(seq_reg(0, PROG_SUMMARY), data);
    check("PROG_SUMMARY reset", data, 32'h0001_0500);
  endtask

  // March C- on one type C collar, all through the TAP
  task automatic test_marchc_c_tap();
    run_config cfg = single_collar(0, 8, 0);
    run_plan plan;
    logic [31:0] idcode;
    use_apb = 0;
    cmb_tb_top.u_tap.read_idcode(idcode);
    check("IDCODE", idcode, IDCODE_VALUE);
    run_one(cfg, 1, plan);
    check_true("collar 8 passed", models[0].collars[8].passed);
  endtask

  // One collar of every type on the three groups that hold them, type H
  // being collar 16 of group 2
  function automatic void every_type(int program_select, ref run_config cfgs[$]);
    run_config cfg;
    cfgs.delete();
    cfg = new(0, program_select);
    cfg.collar_en = 16'h0111;
    cfgs.push_back(cfg);
    cfg = new(2, program_select);
    cfg.collar_en = 18'h1_0101;
    cfgs.push_back(cfg);
    cfg = new(3, program_select);
    cfg.collar_en = 16'h0111;
    cfgs.push_back(cfg);
    foreach (cfgs[k]) cfgs[k].pause[0] = 64;
  endfunction

  task automatic test_fault_free(int program_select);
    run_config cfgs[$];
    run_plan plans[$];
    every_type(program_select, cfgs);
    run_groups(cfgs, 1, 0, plans);
    foreach (plans[k])
      for (int c = 0; c < collar_count(plans[k].cfg.group); c++)
        if (plans[k].cfg.collar_en[c])
          check_true($sformatf("group %0d collar %0d passed", plans[k].cfg.group, c),
                     models[plans[k].cfg.group].collars[c].passed);
  endtask

  // Fault primitives, one per instance, from the fault file. Expected
  // detection per program follows the coverage table of the test plan.
  typedef struct {
    int instance_index;
    string fault_kind;
    bit march;
    bit diagnosis;
  } fault_case_t;

  function automatic void fault_cases(ref fault_case_t cases[$]);
    cases = '{
        '{8, "saf", 1, 1}, '{9, "tf", 1, 1}, '{10, "cfst", 1, 1}, '{11, "cfid", 1, 1},
        '{12, "rdf", 1, 1}, '{13, "drdf", 0, 1}, '{14, "dynrdf", 0, 1}, '{15, "ret", 0, 1},
        '{5, "tf", 1, 1},
        '{41, "ret", 0, 1}, '{42, "cfst", 1, 1}, '{43, "af", 1, 1}, '{40, "saf", 1, 1},
        '{56, "saf", 1, 1}, '{57, "tf", 1, 1}, '{58, "cfst", 1, 1}, '{59, "cfid", 1, 1},
        '{60, "rdf", 1, 1}, '{61, "drdf", 0, 1}, '{62, "dynrdf", 0, 1}, '{63, "af", 1, 1}
    };
  endfunction

  task automatic test_fault_primitives(int program_select);
    run_config cfgs[$];
    run_plan plans[$];
    fault_case_t cases[$];
    run_config cfg;
    fault_cases(cases);
    cmb_tb_pkg::load_fault_file("dv/tests/cases/primitives.flt");

    // Diagnosis runs are sequential, so they take only the collars that need them
    cfg = new(0, program_select);
    cfg.collar_en = program_select == 0 ? 16'hFF20 : 16'hE000;
    cfg.pause[0] = 5120;
    cfgs.push_back(cfg);
    cfg = new(2, program_select);
    cfg.collar_en = program_select == 0 ? 16'h0F00 : 16'h0600;
    cfg.pause[0] = 20480;
    cfgs.push_back(cfg);
    cfg = new(3, program_select);
    cfg.collar_en = program_select == 0 ? 16'hFF00 : 16'h6600;
    cfg.pause[0] = 5120;
    cfgs.push_back(cfg);
    run_groups(cfgs, 1, 1, plans);

    foreach (cases[k]) begin
      int g = cmb_tb_pkg::cmb_inst_group(cases[k].instance_index);
      int c = cmb_tb_pkg::cmb_inst_collar(cases[k].instance_index);
      bit expected = program_select == 0 ? cases[k].march : cases[k].diagnosis;
      foreach (cfgs[j]) begin
        if (cfgs[j].group != g || !cfgs[j].collar_en[c]) continue;
        check($sformatf("%s on instance %0d detected", cases[k].fault_kind,
                        cases[k].instance_index), models[g].collars[c].fail, expected);
        $display("fault %s instance %0d program %0d: %s", cases[k].fault_kind,
                 cases[k].instance_index, program_select,
                 models[g].collars[c].fail ? "detected" : "not detected");
      end
    end
  endtask

  // Element span on type A, first issue to last compare register
  task automatic test_element_timing_a();
    run_config cfg = single_collar(0, 0, 2);
    run_plan plan;
    element_t program_elements[$];
    int first, count, k, n;
    longint unsigned span;
    shape_t a = type_shape(0);
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0, OP_W1, OP_R1}));
    set_program(cfg, program_elements);
    run_one(cfg, 1, plan);

    k = 3;
    n = words(0);
    first = first_op_of_element(0, 1, plan);
    count = ops_of_element(plan, 0, 1);
    check("element 1 operations", count, k * n);
    if (first < 0 || first + count > cmb_tb_pkg::pin_log[0].size()) begin
      fail_case("element 1 at the pins", "all operations", "missing");
      return;
    end
    span = cmb_tb_pkg::pin_log[0][first+count-1].cycle - cmb_tb_pkg::pin_log[0][first].cycle + 1
        + 3 + a.in_stages + a.out_stages;
    $display("RESULT element timing type A: k=%0d N=%0d span=%0d cycles (limit k*N+6)", k, n, span);
    check_true("element span within k*N+6", span <= k * n + 6);
    check("element span", span, k * n + 6);
  endtask

  // Masked program: invalid for the type F collar of a sequential run
  task automatic test_invalid_sequential();
    run_config cfg = new(3, 2);
    run_plan plan;
    element_t program_elements[$];
    element_t masked;
    cfg.sequential = 1;
    cfg.collar_en = 16'h0118;
    cfg.user_mask = random_word();
    program_elements.push_back(element('{OP_W0}));
    masked = element('{OP_R0, OP_W1 | 4'b1000, OP_R1 | 4'b1000});
    program_elements.push_back(masked);
    program_elements.push_back(element('{OP_W0, OP_R0}, 1));
    set_program(cfg, program_elements);
    run_one(cfg, 1, plan);
    check("INVALID_MAP prediction", plan.invalid_map, 16'h0008);
    check("collar 3 STATUS", models[3].collar_status(3), 8'h09);
  endtask

  // Column-fast program: invalid for type C in a parallel run of group 0
  task automatic test_invalid_parallel();
    run_config cfg = new(0, 2);
    run_plan plan;
    element_t program_elements[$];
    cfg.collar_en = 16'h0130;
    program_elements.push_back(element('{OP_W0}, 0, 1));
    program_elements.push_back(element('{OP_R0, OP_W1}, 0, 1));
    program_elements.push_back(element('{OP_R1}, 1));
    set_program(cfg, program_elements);
    run_one(cfg, 1, plan);
    check("INVALID_MAP prediction", plan.invalid_map, 16'h0100);
    check("passes", plan.passes.size(), 1);
  endtask

  // Parallel March C- of group 0 with faults in A bank 2 and B row 1000
  task automatic test_parallel_group0();
    run_config cfgs[$];
    run_plan plans[$];
    run_config cfg = new(0, 0);
    cfg.collar_en = 16'h0111;
    cfgs.push_back(cfg);
    cmb_tb_pkg::load_fault_file("dv/tests/cases/parallel_group0.flt");
    run_groups(cfgs, 1, 1, plans);
    check_true("type A collar 0 failed", models[0].collars[0].fail);
    check_true("type B collar 4 failed", models[0].collars[4].fail);
    check_true("type C collar 8 passed", models[0].collars[8].passed);
    foreach (plans[0].passes[p]) begin
      int t = plans[0].passes[p].mem_type;
      longint unsigned span = cmb_scoreboard::pass_last_pin[p] - cmb_scoreboard::pass_first_pin[p] + 1;
      $display("RESULT parallel pass type %s: %0d operations in %0d cycles at the pins",
               type_shape(t).name, plans[0].passes[p].slot_count, span);
      check($sformatf("pass %0d span", p), span, 10 * words(t));
    end
  endtask

  // Random user programs on small memories against the pin-level scoreboard
  function automatic void random_program(run_config cfg);
    element_t program_elements[$];
    int length = $urandom_range(5, 2);
    bit [3:0] first_op = $urandom_range(1) ? OP_W1 : OP_W0;
    program_elements.push_back(element('{first_op}, 0, 0, $urandom_range(5), $urandom_range(1)));
    for (int e = 1; e < length; e++) begin
      element_t el = decode_element('0, '0);
      bit pure_pause = e < length - 1 && $urandom_range(5) == 0;
      el.op_count = pure_pause ? 0 : $urandom_range(8, 1);
      el.down = $urandom_range(1);
      el.order = $urandom_range(2);
      el.mode = $urandom_range(2);
      el.stride = el.mode == 2 ? $urandom_range(3) : 0;
      el.background = $urandom_range(5);
      el.polarity = $urandom_range(1);
      el.pause = $urandom_range(3);
      el.repeats = $urandom_range(2, 1);
      for (int k = 0; k < el.op_count; k++) begin
        bit read = $urandom_range(1);
        el.ops[k] = {$urandom_range(9) == 0, read && $urandom_range(4) != 0, 1'($urandom_range(1)), read};
      end
      if (pure_pause && el.pause == 0) el.pause = 1;
      if (pure_pause) begin
        el.order = 0;
        el.mode = 0;
        el.background = 0;
        el.polarity = 0;
      end
      program_elements.push_back(el);
    end
    set_program(cfg, program_elements);
    for (int p = 0; p < 3; p++) cfg.pause[p] = $urandom_range(40);
    cfg.user_bg_a = random_word();
    cfg.user_bg_b = random_word();
    cfg.user_mask = random_word();
  endfunction

  task automatic test_random_programs();
    for (int round = 0; round < 3; round++) begin
      run_config cfgs[$];
      run_plan plans[$];
      run_config cfg = new(3, 2);
      cfg.collar_en = 16'(1 << $urandom_range(3)) | 16'(1 << $urandom_range(7, 4))
          | 16'(1 << $urandom_range(15, 8));
      cfg.sequential = $urandom_range(1);
      random_program(cfg);
      cfgs.push_back(cfg);
      cfg = new(0, 2);
      cfg.collar_en = 16'(3 << $urandom_range(14, 8));
      cfg.sequential = $urandom_range(1);
      random_program(cfg);
      cfgs.push_back(cfg);
      $display("round %0d: group 3 collars 'h%04h, group 0 collars 'h%04h", round,
               cfgs[0].collar_en, cfgs[1].collar_en);
      run_groups(cfgs, 1, 0, plans);
      if (failures != 0) break;
    end
  endtask

  // Reset of the clk domain in mid-run, then an APB access in the first
  // cycle after it and a fresh run
  task automatic reset_mid_run(bit power_on);
    run_config cfg = single_collar(0, 8, 0);
    run_plan plan;
    bit [31:0] data;
    bit [63:0] wide;
    bit error;
    configure(cfg);
    write_reg(SCHED_CTRL, 32'h0000_0101);
    cmb_tb_top.wait_cycles(1500);
    check("mem_test before reset", cmb_tb_top.mem_test[8], 1);

    // A TAP access takes about 2000 cycles, so the warm reset is held long
    // enough for one to be made entirely inside it
    fork
      if (power_on) cmb_tb_top.power_on_reset();
      else cmb_tb_top.warm_reset(6000);
      begin
        logic [31:0] tap_data;
        bit tap_error;
        cmb_tb_top.wait_cycles(2);
        check("mem_test in reset", cmb_tb_top.mem_test, 0);
        if (!power_on) begin
          cmb_tb_top.u_tap.reg_access(0, ID, 0, tap_data, tap_error);
          check("TAP access during rst_n errors", tap_error, 1);
        end
      end
    join
    // The block leaves reset two clk edges after the pin, through its synchronizer
    cmb_tb_top.wait_cycles(2);
    cmb_tb_top.u_apb.read(ID, data, error);
    check("APB read right after reset, error", error, 0);
    check("APB read right after reset, data", data, ID_VALUE);

    models[0].reset();
    read_reg(SCHED_STATUS, data);
    check("SCHED_STATUS after reset", data & 32'hFFFF_FFCF, 0);
    read_reg(seq_reg(0, SEQ_STATUS), data);
    check("SEQ_STATUS after reset", data & 32'hFFFF_FFDF, 0);
    ring_read(0, 8, REG_STATUS, wide);
    check("collar 8 STATUS after reset", wide, 0);
    ring_read(0, 8, REG_SIGNATURE, wide);
    check("collar 8 SIGNATURE after reset", wide, 0);
    run_one(cfg, 1, plan);
    check_true("collar 8 passed after reset", models[0].collars[8].passed);
  endtask

  // TAP reset in mid-run: nothing in the clk domain changes
  task automatic test_trst_mid_run();
    run_config cfg = single_collar(0, 8, 0);
    run_plan plan = new(cfg);
    bit [31:0] status;
    logic [31:0] idcode;
    configure(cfg);
    seed_signatures(cfg);
    cmb_tb_pkg::clear_pin_log();
    write_reg(SCHED_CTRL, 32'h0000_0101);
    cmb_tb_top.wait_cycles(800);
    cmb_tb_top.u_tap.trst_reset();
    cmb_tb_top.u_tap.read_idcode(idcode);
    check("IDCODE right after trst_n", idcode, IDCODE_VALUE);
    use_apb = 0;
    do begin
      read_reg(SCHED_STATUS, status);
    end while (!status[1]);
    check_group(plan, 0);
    check_true("collar 8 passed across trst_n", models[0].collars[8].passed);
  endtask

  // APB transfers during rst_n and across its release. A transfer set up
  // within the reset synchronizer's two cycles after the pin rises may
  // still see reset; every later one must be served.
  task automatic test_apb_reset_window();
    bit [31:0] data;
    bit error;
    longint unsigned release_cycle;
    fork
      cmb_tb_top.warm_reset(30);
      begin
        @(posedge cmb_tb_top.rst_n);
        release_cycle = cmb_tb_pkg::cycle;
      end
      begin
        cmb_tb_top.wait_cycles(3);
        cmb_tb_top.u_apb.write(IRQ_ENABLE, 32'h1, error);
        check("APB write during reset, error", error, 1);
        repeat (5) begin
          cmb_tb_top.u_apb.read(ID, data, error);
          check("APB read during reset, error", error, 1);
        end
      end
    join
    for (int k = 0; k < 4; k++) begin
      longint unsigned setup = cmb_tb_pkg::cycle + 1;
      cmb_tb_top.u_apb.read(ID, data, error);
      $display("APB read set up %0d cycles after reset release: %s", setup - release_cycle,
               error ? "error" : "served");
      if (setup > release_cycle + 2) begin
        check($sformatf("APB read %0d cycles after release, error", setup - release_cycle), error, 0);
        check("APB read after release, data", data, ID_VALUE);
      end
    end
    check_reg("IRQ_ENABLE after refused write", IRQ_ENABLE, 0);
  endtask

  // A five-TCK reset in mid-shift issues nothing
  task automatic test_tap_reset_in_shift();
    logic [31:0] rdata;
    bit error;
    int shifted[3] = '{1, 30, 48};
    use_apb = 1;
    foreach (shifted[k]) begin
      cmb_tb_top.u_tap.select_reg_access();
      cmb_tb_top.u_tap.dr_scan_abort(49, cmb_tb_top.u_tap.reg_access_word(1, IRQ_ENABLE, 32'h1),
                                     shifted[k]);
    end
    cmb_tb_top.wait_cycles(200);
    check_reg("IRQ_ENABLE after aborted scans", IRQ_ENABLE, 0);
    cmb_tb_top.u_tap.reg_read(ID, rdata, error);
    check("TAP read after abort, error", error, 0);
    check("TAP read after abort, data", rdata, ID_VALUE);

    // trst_n in the middle of the shift
    cmb_tb_top.u_tap.select_reg_access();
    fork
      cmb_tb_top.u_tap.dr_scan_abort(49, cmb_tb_top.u_tap.reg_access_word(1, IRQ_ENABLE, 32'h1),
                                     49);
      begin
        #400ns;
        cmb_tb_top.u_tap.trst_reset();
      end
    join
    cmb_tb_top.wait_cycles(200);
    check_reg("IRQ_ENABLE after trst_n in shift", IRQ_ENABLE, 0);
  endtask

  // Two REG_ACCESS scans on the shortest path: the second captures busy and
  // does nothing
  task automatic test_tap_back_to_back();
    logic [63:0] first, second;
    logic [31:0] rdata;
    bit error;
    cmb_tb_top.u_tap.select_reg_access();
    cmb_tb_top.u_tap.dr_scan_pair(49, cmb_tb_top.u_tap.reg_access_word(1, IRQ_ENABLE, 32'h1),
                                  cmb_tb_top.u_tap.reg_access_word(1, IRQ_ENABLE, 32'h0), first,
                                  second);
    check("first scan captured busy", first[0], 0);
    check("second scan captured busy", second[0], 1);
    check("second scan captured no result", second[1], 0);
    cmb_tb_top.wait_cycles(200);
    use_apb = 1;
    check_reg("IRQ_ENABLE keeps the first write", IRQ_ENABLE, 1);
    cmb_tb_top.u_tap.reg_read(IRQ_ENABLE, rdata, error);
    check("TAP read after back-to-back, data", rdata, 1);
    check("TAP read after back-to-back, error", error, 0);
  endtask

  // STATUS through the TAP at the end of failing runs. Each run starts its
  // polling at another clk offset and TCK phase, so the captures fall on
  // different points of the snapshot crossing.
  task automatic test_status_failing();
    run_config cfg = single_collar(0, 8, 2);
    element_t program_elements[$];
    run_plan plan;
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R1}));
    set_program(cfg, program_elements);
    plan = new(cfg);
    configure(cfg);
    for (int run = 0; run < 8; run++) begin
      logic [31:0] status;
      bit done_seen = 0;
      seed_signatures(cfg);
      cmb_tb_pkg::clear_pin_log();
      write_reg(SCHED_CTRL, 32'h0000_0101);
      cmb_tb_top.wait_cycles(600 + 57 * run);
      #(1ps + run * 1297ps);
      for (int poll = 0; poll < 20 && !done_seen; poll++) begin
        cmb_tb_top.u_tap.read_status(status);
        if (status[1]) begin
          done_seen = 1;
          check($sformatf("STATUS at done, run %0d", run), status[2], 1);
        end
      end
      check_true($sformatf("STATUS showed done, run %0d", run), done_seen);
      check_group(plan, 0);
      check_true("collar 8 failed", models[0].collars[8].fail);
    end
  endtask

  // EXEC_STATUS of two collars in turn while a repeat-4 element runs
  typedef struct {
    int collar;
    longint unsigned start;
    longint unsigned stop;
    bit [63:0] value;
  } sample_t;

  task automatic test_ring_mid_run();
    run_config cfg = new(0, 2);
    run_plan plan;
    element_t program_elements[$];
    sample_t samples[$];
    bit [31:0] status;
    bit saw_repeat = 0;
    cfg.collar_en = 16'h0030;
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0, OP_W1, OP_R1, OP_W0}, 0, 0, 0, 0, 4));
    set_program(cfg, program_elements);
    plan = new(cfg);
    configure(cfg);
    seed_signatures(cfg);
    cmb_tb_pkg::clear_pin_log();
    write_reg(SCHED_CTRL, 32'h0000_0101);
    do begin
      sample_t sample;
      sample.collar = 4 + samples.size() % 2;
      sample.start = cmb_tb_pkg::cycle;
      ring_read(0, sample.collar, REG_EXEC, sample.value);
      sample.stop = cmb_tb_pkg::cycle;
      samples.push_back(sample);
      cmb_tb_top.wait_cycles(3000);
      read_reg(SCHED_STATUS, status);
    end while (!status[1]);
    check_group(plan, 0);

    // Each sample names an operation the collar had received during the read
    foreach (samples[k]) begin
      int inst = samples[k].collar;
      bit [11:0] seen = samples[k].value[11:0];
      bit matched = 0;
      bit [11:0] last_before = '0;
      int index = 0;
      foreach (plan.passes[0].slots[s]) begin
        slot_t slot = plan.passes[0].slots[s];
        longint unsigned pin;
        if (slot.pause) continue;
        if (index >= cmb_tb_pkg::pin_log[inst].size()) break;
        pin = cmb_tb_pkg::pin_log[inst][index].cycle;
        index++;
        if (pin > samples[k].stop + 1) break;
        if (pin + 4 < samples[k].start) begin
          last_before = {4'(slot.repeat_index), 3'(slot.operation), 5'(slot.element)};
          continue;
        end
        if (seen == {4'(slot.repeat_index), 3'(slot.operation), 5'(slot.element)}) matched = 1;
      end
      if (seen == last_before) matched = 1;
      if (seen[11:8] != 0) saw_repeat = 1;
      if (!matched)
        fail_case($sformatf("EXEC_STATUS of collar %0d read from cycle %0d to %0d", inst,
                            samples[k].start, samples[k].stop), "an operation received then",
                  $sformatf("e%0d o%0d n%0d", seen[4:0], seen[7:5], seen[11:8]));
    end
    check_true("two collars sampled", samples.size() >= 2);
    check_true("a nonzero repeat index seen", saw_repeat);
  endtask

  // Pure pause element of 16 repeats between a write and a read element
  task automatic test_pause_repeat16();
    run_config cfg = single_collar(0, 8, 2);
    run_plan plan;
    element_t program_elements[$];
    int last_write, first_read;
    longint unsigned gap;
    cfg.pause[0] = 37;
    program_elements.push_back(element('{OP_W1}));
    program_elements.push_back(pause_element(1, 16));
    program_elements.push_back(element('{OP_R1}));
    set_program(cfg, program_elements);
    run_one(cfg, 1, plan);
    last_write = words(2) - 1;
    first_read = words(2);
    if (cmb_tb_pkg::pin_log[8].size() <= first_read) begin
      fail_case("pause element at the pins", "all operations", "missing");
      return;
    end
    gap = cmb_tb_pkg::pin_log[8][first_read].cycle - cmb_tb_pkg::pin_log[8][last_write].cycle;
    $display("RESULT pause element: 16 x 37 slots, gap %0d cycles between operations", gap);
    check("pause gap", gap, 16 * 37 + 1);
  endtask

  // Diagnosis capture, repair and flash tests. Each runs in a process of its
  // own, started by listed_go when the test selection below names it. The
  // processes of the other tests end as soon as the name is known, because
  // a waiting wait statement is evaluated again at every step of every time
  // slot in Verilator, and a hundred of them cost more than the rest of the
  // testbench.
  string listed_tests[$];
  bit test_named = 0;
  bit listed_go = 0;
  bit listed_done = 0;

  `define CMB_LISTED_TEST(NAME, CALL) \
    initial begin \
      listed_tests.push_back(NAME); \
      while (!test_named) @(test_named); \
      if (test_name == NAME) begin \
        wait (listed_go); \
        CALL; \
        listed_done = 1; \
      end \
    end

  `include "cmb_tb_diag_tests.svh"
  `include "cmb_tb_repair_tests.svh"
  `include "cmb_tb_flash_tests.svh"
  `include "cmb_tb_field_tests.svh"
  `include "cmb_tb_sched_tests.svh"
  `include "cmb_tb_review_tests.svh"
  `include "cmb_tb_release_tests.svh"
  `include "cmb_tb_case_tests.svh"
  `include "cmb_tb_transparent_tests.svh"
  `include "cmb_tb_transparent_field_tests.svh"
  `include "cmb_tb_ecc_tests.svh"
  `include "cmb_tb_ecc_field_tests.svh"
  `include "cmb_tb_tcam_tests.svh"

  `CMB_LISTED_TEST("sched_admit_all", test_sched_admit_all())
  `CMB_LISTED_TEST("sched_waves", test_sched_waves())
  `CMB_LISTED_TEST("sched_reject", test_sched_reject())
  `CMB_LISTED_TEST("sched_weight_edges", test_sched_weight_edges())
  `CMB_LISTED_TEST("sched_abort", test_sched_abort())
  `CMB_LISTED_TEST("sched_outcomes", test_sched_outcomes())
  `CMB_LISTED_TEST("sched_same_register", test_sched_same_register())
  `CMB_LISTED_TEST("sched_reset_rst", test_sched_reset(0))
  `CMB_LISTED_TEST("sched_reset_por", test_sched_reset(1))
  `CMB_LISTED_TEST("sched_reset_trst", test_sched_reset(2))
  `CMB_LISTED_TEST("sched_abort_at_start", test_sched_abort_at_start())
  `CMB_LISTED_TEST("sched_abort_behind_start", test_sched_abort_behind_start())
  `CMB_LISTED_TEST("sched_repair_busy", test_sched_repair_busy())
  `CMB_LISTED_TEST("sched_diagnosis_demand", test_sched_diagnosis_demand())
  `CMB_LISTED_TEST("sched_abort_after_fail", test_sched_abort_after_fail())
  `CMB_LISTED_TEST("sched_abort_at_seq_end", test_sched_abort_at_seq_end())
  `CMB_LISTED_TEST("sched_por_autoload", begin repair.power_on(); test_sched_por_autoload(); end)
  `CMB_LISTED_TEST("sched_held_bank", test_sched_held_bank())
  `CMB_LISTED_TEST("sched_held_demand", test_sched_held_demand())
  `CMB_LISTED_TEST("tap_trst_first_tck", test_tap_trst_first_tck())

  // Test selection
  initial begin
    repair = new();
    for (int g = 0; g < GROUPS; g++) models[g] = new(g, repair);
    // The OpenOCD session drives the TAP on its own
    if ($test$plusargs("openocd")) wait (0);
    if (!$value$plusargs("test=%s", test_name)) begin
      $display("TEST FAILED no +test=NAME given");
      $finish;
    end
    test_named = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    // Every register access of the test through the TAP instead of APB
    if ($test$plusargs("tap")) use_apb = 0;
    wait (cmb_tb_top.reset_done);
    $display("test %s, seed %0d", test_name, seed);
    case (test_name)
      "ref_model_check": test_ref_model_check();
      "marchc_c_tap": test_marchc_c_tap();
      "fault_free_marchc": test_fault_free(0);
      "fault_free_diagnosis": test_fault_free(1);
      "faults_marchc": test_fault_primitives(0);
      "faults_diagnosis": test_fault_primitives(1);
      "element_timing_a": test_element_timing_a();
      "invalid_sequential": test_invalid_sequential();
      "invalid_parallel": test_invalid_parallel();
      "parallel_group0_faults": test_parallel_group0();
      "random_programs": test_random_programs();
      "reset_rst_mid_run": reset_mid_run(0);
      "reset_por_mid_run": reset_mid_run(1);
      "reset_trst_mid_run": test_trst_mid_run();
      "apb_reset_window": test_apb_reset_window();
      "tap_reset_in_shift": test_tap_reset_in_shift();
      "tap_back_to_back": test_tap_back_to_back();
      "status_failing_run": test_status_failing();
      "ring_mid_run": test_ring_mid_run();
      "pause_repeat16": test_pause_repeat16();
      default: begin
        bit found = 0;
        foreach (listed_tests[k]) if (listed_tests[k] == test_name) found = 1;
        if (found) begin
          listed_go = 1;
          wait (listed_done);
        end else begin
          fail_case("test name", "a listed test", test_name);
        end
      end
    endcase
    finish_test();
  end

endmodule

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
