// Scheduler and APB policy tests, included in cmb_tb_tests

  typedef cmb_ref_sched_pkg::sched_model sched_model;
  typedef cmb_ref_sched_pkg::weight_table_t weight_table_t;

  localparam bit [15:0] DEMAND0 = 16'h0020;
  localparam bit [15:0] WEIGHT0 = 16'h0100;
  localparam bit [15:0] UNMAPPED = 16'h7000;
  localparam int SCHED_CONTROLLERS = cmb_ref_sched_pkg::CONTROLLERS;
  localparam int SCHED_MEMORIES = cmb_ref_sched_pkg::MEMORIES;

  localparam longint UNKNOWN = cmb_ref_sched_pkg::UNKNOWN;
  localparam bit [31:0] ABORT_WORD = 32'h0000_1F06;

  // Controllers started and SCHED_STATUS of the last run
  bit [4:0] sched_started;
  bit [31:0] sched_last_status;

  // SCHED_CTRL writes at the APB pins: setup phases and pready cycles
  longint sched_ctrl_setups[$];
  longint sched_ctrl_readies[$];

  always @(posedge cmb_tb_top.clk)
    if (cmb_tb_top.psel === 1'b1 && cmb_tb_top.pwrite === 1'b1 && cmb_tb_top.paddr == SCHED_CTRL) begin
      if (cmb_tb_top.penable !== 1'b1) sched_ctrl_setups.push_back(longint'(cmb_tb_pkg::cycle));
      else if (cmb_tb_top.pready === 1'b1) sched_ctrl_readies.push_back(longint'(cmb_tb_pkg::cycle));
    end

  // One scheduler run as a test sets it up
  class sched_case;
    string name;
    run_config seq_cfg[GROUPS];
    flash_config flash_cfg;
    bit [7:0] weight[SCHED_MEMORIES];
    int budget = 16'hFFFF;
    bit parallel = 1;
    bit irq_enable = 1;
    bit seq_fail[GROUPS];
    bit flash_fail;
    bit flash_stuck;
    bit seq_abort_fail[GROUPS];
    int abort_after = -1;
    bit probe_locks;

    function new(string case_name);
      name = case_name;
      foreach (weight[i]) weight[i] = 8'd1;
      foreach (seq_fail[g]) seq_fail[g] = 0;
      foreach (seq_abort_fail[g]) seq_abort_fail[g] = 0;
      flash_fail = 0;
      flash_stuck = 0;
      probe_locks = 0;
    endfunction

    function void set_weights(int first, int count, int value);
      for (int i = first; i < first + count; i++) weight[i] = value;
    endfunction
  endclass

  // Programs. A write element, an optional pure pause and a read element
  // that passes or, reading the complement, fails on every word.
  function automatic run_config sched_group(int group, bit [15:0] collars, bit fail,
                                            int pause_cycles, bit sequential = 0);
    run_config cfg = new(group, 2);
    element_t program_elements[$];
    bit [3:0] read_op = fail ? OP_R1 : OP_R0;
    cfg.collar_en = collars;
    cfg.sequential = sequential;
    cfg.pause[0] = pause_cycles;
    program_elements.push_back(element('{OP_W0}));
    if (pause_cycles > 0) program_elements.push_back(pause_element(1, 1));
    program_elements.push_back(element('{read_op}));
    set_program(cfg, program_elements);
    return cfg;
  endfunction

  function automatic run_config sched_march(int group, bit [15:0] collars);
    run_config cfg = new(group, 0);
    cfg.collar_en = collars;
    return cfg;
  endfunction

  // Flash: an optional pause, then a read of 16 erased words for ones (pass)
  // or zeros (fail)
  function automatic flash_config sched_flash(bit [2:0] ctrl, bit fail, int pause_cycles);
    flash_config cfg = flash_short_config(ctrl);
    int step = 0;
    cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0000, 16'h000F);
    if (pause_cycles > 0) begin
      cfg.pause = pause_cycles;
      cfg.steps[step] = flash_step(cmb_ref_flash_pkg::OP_PAUSE);
      step++;
    end
    cfg.steps[step] = flash_step(cmb_ref_flash_pkg::OP_READ,
                                 fail ? cmb_ref_flash_pkg::PATTERN_ZEROS :
                                 cmb_ref_flash_pkg::PATTERN_ONES);
    return cfg;
  endfunction

  // Bank 0 alone with busy held high from the start, so it times out
  function automatic flash_config sched_flash_timeout();
    flash_config cfg = sched_flash(3'b001, 0, 0);
    cfg.busy_timeout = 100;
    return cfg;
  endfunction

  // Writes that a busy scheduler must refuse
  task automatic sched_probe_locks(sched_case c);
    bit [31:0] data;
    bit error;
    access(1, BUDGET, 32'h0000_0001, data, error);
    check("BUDGET write while busy, error", error, 1);
    access(1, WEIGHT0, 32'h0707_0707, data, error);
    check("WEIGHT0 write while busy, error", error, 1);
    access(1, SCHED_CTRL, 32'h0000_1F05, data, error);
    check("start while busy, error", error, 1);
    access(1, SCHED_CTRL, 32'h0000_1F07, data, error);
    check("start and abort together while busy, error", error, 1);
    access(1, seq_reg(0, PAUSE0), 32'h0000_0005, data, error);
    check("PAUSE0 write while busy, error", error, 1);
    read_reg(BUDGET, data);
    check("BUDGET after refused write", data, c.budget);
    read_reg(WEIGHT0, data);
    check("WEIGHT0 after refused write", data, cmb_ref_sched_pkg::weight_word(c.weight, 0));
  endtask

  // Configures, starts, waits for and checks one run against the model.
  // The start write, and the abort write when there is one, go out on APB
  // with the arbiter idle, so each reaches the register port two cycles
  // after its setup phase. Every launch, first and last operation, flash
  // test rise and the end of the run are checked to the cycle.
  task automatic sched_execute_now(sched_case c);
    sched_model model = new();
    cmb_ref_sched_pkg::sequencer_timing timing[GROUPS];
    bit [4:0] request = '0;
    bit [31:0] start_word;
    bit [31:0] status;
    bit [31:0] data;
    bit error;
    bit abort_error;
    bit flash_banks = 0;
    longint start_write;
    longint abort_write = UNKNOWN;
    longint busy_rise;
    int waited = 0;
    string starts = "";

    // Weights, budget and interrupt
    for (int w = 0; w < cmb_ref_sched_pkg::WEIGHT_WORDS; w++)
      write_reg(WEIGHT0 + 4 * w, cmb_ref_sched_pkg::weight_word(c.weight, w));
    write_reg(BUDGET, c.budget);
    write_reg(IRQ_ENABLE, c.irq_enable);
    write_reg(IRQ_STATUS, 32'h1);
    cmb_tb_top.wait_cycles(2);
    check("irq after IRQ_STATUS clear", cmb_tb_top.irq, 0);
    model.budget = c.budget;
    model.parallel = c.parallel;
    model.irq_enable = c.irq_enable;

    // Controllers. A sequencer's timing from its start comes from its run
    // plan, the flash controller's end from its pins.
    for (int g = 0; g < GROUPS; g++) begin
      element_t program_elements[$];
      run_plan plan;
      if (c.seq_cfg[g] == null) continue;
      request[g] = 1'b1;
      configure(c.seq_cfg[g]);
      c.seq_cfg[g].elements(program_elements);
      model.demand[g] = cmb_ref_sched_pkg::sequencer_demand(
          g, c.seq_cfg[g].collar_en, c.seq_cfg[g].sequential || has_diagnosis(program_elements),
          c.weight);
      model.end_fail[g] = c.seq_fail[g];
      model.abort_fail[g] = c.seq_abort_fail[g];
      plan = new(c.seq_cfg[g]);
      timing[g] = new(plan);
      model.run_length[g] = timing[g].done;
      model.abort_length[g] = 1 + 5 + cmb_ref_sched_pkg::group_latency(g);
    end
    if (c.flash_cfg != null) begin
      request[FLASH_CONTROLLER] = 1'b1;
      flash_fresh_banks();
      flash_set_both(flash_timing(3, 2, 2, 4, 4, 10));
      flash_write_config(c.flash_cfg);
      flash_banks = c.flash_cfg.ctrl[1:0] != 0;
      model.demand[FLASH_CONTROLLER] = cmb_ref_sched_pkg::flash_demand(c.flash_cfg.ctrl, c.weight);
      model.end_fail[FLASH_CONTROLLER] = c.flash_fail || c.flash_stuck;
      model.end_error[FLASH_CONTROLLER] = c.flash_stuck;
      model.abort_fail[FLASH_CONTROLLER] = 1;
      // An aborted flash run ends at its release at the pins. A stuck bank 0
      // times out on the wait of its first step, whose first sample is in
      // S + 2, and ends in k0 + T + 1 with its fl_test still high.
      if (!flash_banks) model.run_length[FLASH_CONTROLLER] = 1;
      if (c.flash_stuck)
        model.run_length[FLASH_CONTROLLER] = cmb_ref_sched_pkg::FLASH_TEST_RISE
                                             + c.flash_cfg.busy_timeout + 1;
    end
    model.request = request;

    // Start, and abort if asked
    cmb_tb_pkg::clear_pin_log();
    cmb_tb_flash_pkg::clear_pin_events();
    power_open(c.name, c.weight, c.budget);
    sched_ctrl_setups.delete();
    sched_ctrl_readies.delete();
    // Busy held until the run is over, wherever the flash falls in it
    if (c.flash_stuck) cmb_tb_flash_pkg::stuck_until[0] = 64'sh1000_0000_0000;
    start_word = {19'b0, request, 5'b0, c.parallel, 2'b01};
    if (c.abort_after >= 0) begin
      // The other bits of an abort write are ignored
      cmb_tb_top.u_apb.write_pair(SCHED_CTRL, start_word, SCHED_CTRL, ABORT_WORD, c.abort_after,
                                  error, abort_error);
      check($sformatf("%s: start write, error", c.name), error, 0);
      check($sformatf("%s: abort write, error", c.name), abort_error, 0);
    end else begin
      write_reg(SCHED_CTRL, start_word);
      if (c.probe_locks) sched_probe_locks(c);
    end

    // End of the run, then quiet pins
    while (cmb_tb_top.u_power.done_rise < 0 && waited < 4_000_000) begin
      cmb_tb_top.wait_cycles(16);
      waited += 16;
    end
    if (cmb_tb_top.u_power.done_rise < 0) fail_case($sformatf("%s: bist_done", c.name), "rises",
                                                    "never rose");
    if (c.flash_stuck) cmb_tb_flash_pkg::stuck_until[0] = longint'(cmb_tb_pkg::cycle) + 20;
    waited = 0;
    while ((cmb_tb_top.mem_test !== '0 || cmb_tb_top.fl_test !== '0) && waited < 5000) begin
      cmb_tb_top.wait_cycles(8);
      waited += 8;
    end
    cmb_tb_top.wait_cycles(8);
    cmb_tb_top.u_power.close();
    if (cmb_tb_top.u_power.over_cycle >= 0)
      fail_case($sformatf("%s: summed weight in test", c.name),
                $sformatf("at most %0d", c.budget),
                $sformatf("%0d at cycle %0d", cmb_tb_top.u_power.over_sum,
                          cmb_tb_top.u_power.over_cycle));

    // Register-port cycles of the start and the abort. The lock probes
    // write SCHED_CTRL after the start as well.
    if (sched_ctrl_setups.size() < (c.abort_after >= 0 ? 2 : 1)) begin
      fail_case($sformatf("%s: SCHED_CTRL setup phases at the APB pins", c.name),
                c.abort_after >= 0 ? "2" : "1", $sformatf("%0d", sched_ctrl_setups.size()));
      return;
    end
    start_write = sched_ctrl_setups[0] + 2;
    busy_rise = cmb_tb_top.u_power.busy_rise;
    check($sformatf("%s: bist_busy rise, cycles after the start write W", c.name),
          busy_rise - start_write, 1);
    if (sched_ctrl_readies.size() != 0)
      check($sformatf("%s: pready of the start write, cycles after W", c.name),
            sched_ctrl_readies[0] - start_write, 3);
    if (c.abort_after >= 0) begin
      check($sformatf("%s: abort setup phase, cycles after the start's", c.name),
            sched_ctrl_setups[1] - sched_ctrl_setups[0], 6 + c.abort_after);
      abort_write = sched_ctrl_setups[1] + 2;
    end
    model.start_write = start_write;
    model.abort_write = abort_write;
    if (c.flash_cfg != null && !c.flash_stuck && cmb_tb_top.u_power.controller_rise[FLASH_CONTROLLER] >= 0)
      model.pin_done[FLASH_CONTROLLER] = cmb_tb_top.u_power.controller_last[FLASH_CONTROLLER] + 1;
    model.plan();

    read_reg(SCHED_STATUS, status);
    sched_last_status = status;
    sched_started = status[12:8];
    $display("scheduler %s: %s", c.name, model.text());

    // Summary
    check($sformatf("%s: SCHED_STATUS", c.name), status & 32'hFFFF_FFCF, model.status_word());
    check($sformatf("%s: bist_done", c.name), cmb_tb_top.bist_done, 1);
    check($sformatf("%s: bist_fail", c.name), cmb_tb_top.bist_fail, model.fail());
    check($sformatf("%s: irq", c.name), cmb_tb_top.irq, model.irq_enable);
    check($sformatf("%s: bist_fail in the cycle bist_done rose", c.name),
          cmb_tb_top.u_power.fail_at_done, model.fail());
    check($sformatf("%s: bist_fail moved while bist_done was high", c.name),
          cmb_tb_top.u_power.fail_moved, 0);
    if (model.run_end >= 0) begin
      check($sformatf("%s: bist_done rise, cycles after W", c.name),
            cmb_tb_top.u_power.done_rise - start_write, model.run_end - start_write);
      check($sformatf("%s: bist_busy fall, cycles after W", c.name),
            cmb_tb_top.u_power.busy_fall - start_write, model.run_end - start_write);
    end
    if (model.irq_enable) begin
      check($sformatf("%s: irq rise, cycle of the bist_done rise %0d", c.name,
                      cmb_tb_top.u_power.done_rise), cmb_tb_top.u_power.irq_rise,
            cmb_tb_top.u_power.done_rise);
    end else begin
      check($sformatf("%s: irq never rose while disabled", c.name),
            cmb_tb_top.u_power.irq_rise < 0, 1);
    end
    for (int n = 0; n < SCHED_CONTROLLERS; n++) begin
      if (!request[n]) continue;
      read_reg(DEMAND0 + 4 * n, data);
      check($sformatf("%s: DEMAND%0d", c.name, n), data, model.demand[n]);
    end

    // Launches at the pins, in cycles after W
    for (int n = 0; n < SCHED_CONTROLLERS; n++) begin
      longint start;
      if (!request[n]) continue;
      if (!model.launched[n]) begin
        check($sformatf("%s: controller %0d not started, first pin change", c.name, n),
              cmb_tb_top.u_power.controller_rise[n], -1);
        continue;
      end
      start = model.start_at[n];
      starts = {starts, $sformatf(" c%0d %0d", n, start - start_write)};
      if (n != FLASH_CONTROLLER) begin
        longint first = timing[n].first_op < 0 ? UNKNOWN : start + timing[n].first_op;
        longint last = timing[n].last_op < 0 ? UNKNOWN : start + timing[n].last_op;
        // Issue stops from the cycle after the sequencer sees the abort in A + 1
        if (model.aborted[n]) begin
          longint last_by = timing[n].last_op_by(abort_write + 1 - start);
          last = last_by < 0 ? UNKNOWN : start + last_by;
          if (last_by < 0) first = UNKNOWN;
        end
        check($sformatf("%s: controller %0d first operation at the pins, cycles after W (-1 none)",
                        c.name, n),
              cmb_tb_top.u_power.operation_first[n] < 0 ? -1 :
              cmb_tb_top.u_power.operation_first[n] - start_write,
              first < 0 ? -1 : first - start_write);
        check($sformatf("%s: controller %0d last operation at the pins, cycles after W (-1 none)",
                        c.name, n),
              cmb_tb_top.u_power.operation_last[n] < 0 ? -1 :
              cmb_tb_top.u_power.operation_last[n] - start_write,
              last < 0 ? -1 : last - start_write);
      end else begin
        longint rise = cmb_tb_top.u_power.controller_rise[n];
        longint expected = flash_banks ? start + cmb_ref_sched_pkg::FLASH_TEST_RISE : UNKNOWN;
        check($sformatf("%s: flash fl_test rise, cycles after W (-1 none)", c.name),
              rise < 0 ? -1 : rise - start_write, expected < 0 ? -1 : expected - start_write);
        // Every aborted flash run here is starting or pausing. A pausing
        // bank is released at a + 2 with a = A + 1. A starting bank is in
        // the busy wait of its first step, which samples from S + 2 and sees
        // busy low, so it is released at S + 5 at the earliest.
        if (model.aborted[n] && rise >= 0) begin
          longint freed = abort_write + 1 + cmb_ref_sched_pkg::FLASH_ABORT_RELEASE;
          if (freed < start + cmb_ref_sched_pkg::FLASH_START_RELEASE)
            freed = start + cmb_ref_sched_pkg::FLASH_START_RELEASE;
          check($sformatf("%s: flash release after the abort, cycles after A", c.name),
                cmb_tb_top.u_power.controller_last[n] + 1 - abort_write, freed - abort_write);
        end
      end
    end

    // irq follows IRQ_STATUS, which only a write of 1 clears
    read_reg(IRQ_STATUS, data);
    check($sformatf("%s: IRQ_STATUS", c.name), data, 1);
    write_reg(IRQ_STATUS, 32'h1);
    cmb_tb_top.wait_cycles(2);
    check($sformatf("%s: irq after clear", c.name), cmb_tb_top.irq, 0);
    check_reg($sformatf("%s: IRQ_STATUS after clear", c.name), IRQ_STATUS, 0);

    $display("RESULT scheduler %s: largest summed weight %0d (budget %0d, %0d counting every memory in test), ctrl_start after W%s, bist_done %0d after W",
             c.name, cmb_tb_top.u_power.span_max, c.budget, cmb_tb_top.u_power.in_test_max,
             starts, cmb_tb_top.u_power.done_rise - start_write);
  endtask

  sched_case sched_request;
  int unsigned sched_requested = 0;
  int unsigned sched_served = 0;

  initial begin
    forever begin
      wait (sched_requested != sched_served);
      sched_execute_now(sched_request);
      sched_served++;
    end
  end

  task automatic sched_execute(sched_case c);
    sched_request = c;
    sched_requested++;
    wait (sched_served == sched_requested);
  endtask

  function automatic void sched_report();
    $display("RESULT power monitor: largest summed weight in the test %0d, %0d counting every memory in test, %0d windows over budget",
             cmb_tb_top.u_power.test_span_max, cmb_tb_top.u_power.test_in_test_max,
             cmb_tb_top.u_power.violations);
  endfunction

  // Every controller with full March C-, the budget admitting everything
  task automatic test_sched_admit_all();
    for (int run = 0; run < 2; run++) begin
      sched_case c = new(run == 0 ? "admit all, parallel" : "admit all, series");
      foreach (c.weight[i]) c.weight[i] = $urandom_range(40, 1);
      c.parallel = run == 0;
      c.seq_cfg[0] = sched_march(0, 16'hFF00);
      c.seq_cfg[1] = sched_march(1, 16'hFF00);
      c.seq_cfg[2] = sched_march(2, 16'hFF00);
      c.seq_cfg[3] = sched_march(3, 16'hFFF0);
      c.flash_cfg = sched_flash(3'b011, 0, 2000);
      sched_execute(c);
    end
    sched_report();
  endtask

  // A budget that only lets part of the request run at once. Demands are
  // 6, 5, 4, 7 and 3 against 12, so 0 and 1 start, 2 and 4 go when 0 ends
  // (4 passing 3, which does not fit), and 3 waits for more room.
  task automatic test_sched_waves();
    sched_case c = new("waves, parallel");
    c.set_weights(8, 2, 3);
    c.weight[16+8] = 2;
    c.weight[16+9] = 3;
    c.weight[32+8] = 4;
    c.set_weights(48 + 8, 1, 3);
    c.set_weights(48 + 9, 1, 4);
    c.weight[64] = 1;
    c.weight[65] = 2;
    c.budget = 12;
    c.seq_cfg[0] = sched_group(0, 16'h0300, 0, 500);
    c.seq_cfg[1] = sched_group(1, 16'h0300, 0, 6000);
    c.seq_cfg[2] = sched_group(2, 16'h0100, 0, 0);
    c.seq_cfg[3] = sched_group(3, 16'h0300, 0, 200);
    c.flash_cfg = sched_flash(3'b011, 0, 8000);
    c.probe_locks = 1;
    sched_execute(c);

    // Sequential demand is the largest collar, a parallel group the
    // largest type, and a series flash run the larger bank
    c = new("waves, sequential and series demands");
    c.set_weights(8, 2, 3);
    c.weight[16+8] = 2;
    c.weight[16+9] = 3;
    c.weight[32+8] = 4;
    c.weight[48+4] = 5;
    c.weight[48+8] = 4;
    c.weight[64] = 1;
    c.weight[65] = 2;
    c.budget = 9;
    c.seq_cfg[0] = sched_group(0, 16'h0300, 0, 300, 1);
    c.seq_cfg[1] = sched_group(1, 16'h0300, 0, 3000);
    c.seq_cfg[2] = sched_group(2, 16'h0100, 0, 0);
    c.seq_cfg[3] = sched_group(3, 16'h0110, 0, 0);
    c.flash_cfg = sched_flash(3'b111, 0, 1000);
    sched_execute(c);
    sched_report();
  endtask

  // One controller over the whole budget is rejected and the rest still run
  task automatic test_sched_reject();
    for (int run = 0; run < 3; run++) begin
      sched_case c = new(run == 0 ? "group 2 over budget, parallel" :
                         run == 1 ? "group 2 over budget, series" :
                         "groups 0 and flash over budget, series");
      c.parallel = run == 0;
      c.budget = 50;
      c.set_weights(0, 64, 2);
      if (run < 2) c.set_weights(32 + 8, 2, 30);
      else begin
        c.set_weights(8, 8, 10);
        c.weight[65] = 51;
      end
      c.seq_cfg[0] = sched_group(0, 16'hFF00, 0, 0);
      c.seq_cfg[1] = sched_group(1, 16'h0F00, 0, 400);
      c.seq_cfg[2] = sched_group(2, 16'h0300, 0, 0);
      c.seq_cfg[3] = sched_group(3, 16'hFF00, 0, 0);
      c.flash_cfg = sched_flash(3'b011, 0, 500);
      sched_execute(c);
    end
    sched_report();
  endtask

  // Weights of 0 and 255, and a budget of 0
  task automatic test_sched_weight_edges();
    for (int run = 0; run < 4; run++) begin
      sched_case c = new(run == 0 ? "weights 0, budget 0" :
                         run == 1 ? "weights 255 and 0, budget 0" :
                         run == 2 ? "weights 255, full budget" : "weights 255, budget 4080");
      c.set_weights(0, SCHED_MEMORIES, run == 0 || run == 1 ? 0 : 255);
      if (run == 1) begin
        c.set_weights(16 + 8, 8, 255);
        c.weight[65] = 255;
      end
      c.budget = run < 2 ? 0 : run == 2 ? 16'hFFFF : 4080;
      c.seq_cfg[0] = sched_group(0, 16'hFF00, 0, 0);
      c.seq_cfg[1] = sched_group(1, 16'hFF00, 0, 600);
      c.seq_cfg[2] = sched_group(2, 16'h0300, 0, 0);
      c.seq_cfg[3] = sched_group(3, 16'hFF00, 0, 300);
      c.flash_cfg = sched_flash(3'b011, 0, 300);
      sched_execute(c);
    end
    sched_report();
  endtask

  // Abort with all five running, abort with two still pending, and a clean
  // run after them
  task automatic test_sched_abort();
    sched_case c = new("abort, all five running");
    c.seq_cfg[0] = sched_group(0, 16'h0300, 0, 20000);
    c.seq_cfg[1] = sched_group(1, 16'h0300, 0, 20000);
    c.seq_cfg[2] = sched_group(2, 16'h0100, 0, 20000);
    c.seq_cfg[3] = sched_group(3, 16'h0300, 0, 20000);
    c.flash_cfg = sched_flash(3'b011, 0, 30000);
    c.abort_after = 3000;
    sched_execute(c);

    // Demands 2, 2, 1, 1 and 2 against 5: 0, 1 and 2 start, 2 ends early and
    // 3 takes its place, and the flash is still pending at the abort
    c = new("abort, flash pending");
    c.budget = 5;
    c.seq_cfg[0] = sched_group(0, 16'h0300, 0, 20000);
    c.seq_cfg[1] = sched_group(1, 16'h0300, 0, 20000);
    c.seq_cfg[2] = sched_group(2, 16'h0100, 0, 0);
    c.seq_cfg[3] = sched_group(3, 16'h0100, 0, 20000);
    c.flash_cfg = sched_flash(3'b011, 0, 1000);
    c.abort_after = 9000;
    sched_execute(c);

    c = new("after the aborts");
    c.seq_cfg[0] = sched_group(0, 16'h0300, 0, 0);
    c.seq_cfg[1] = sched_group(1, 16'h0300, 0, 0);
    c.seq_cfg[2] = sched_group(2, 16'h0100, 0, 0);
    c.seq_cfg[3] = sched_group(3, 16'h0300, 0, 0);
    c.flash_cfg = sched_flash(3'b011, 0, 0);
    sched_execute(c);
    sched_report();
  endtask

  // bist_done, bist_fail and irq over combinations of outcomes. Every
  // sequencer takes pass, fail and rejection and the flash controller also
  // timeout, across the rotation runs. The single-cause runs show each
  // cause raising fail on its own, and abort is in sched_abort.
  localparam int OUTCOME_PASS = 0;
  localparam int OUTCOME_FAIL = 1;
  localparam int OUTCOME_REJECT = 2;
  localparam int OUTCOME_TIMEOUT = 3;

  function automatic sched_case sched_outcome_case(string name, int outcome[SCHED_CONTROLLERS],
                                                   bit parallel, bit irq_enable);
    sched_case c = new(name);
    c.parallel = parallel;
    c.irq_enable = irq_enable;
    c.budget = 150;
    for (int g = 0; g < GROUPS; g++) begin
      if (outcome[g] == OUTCOME_REJECT) c.set_weights(16 * g + 8, 2, 200);
      c.seq_fail[g] = outcome[g] == OUTCOME_FAIL;
      c.seq_cfg[g] = sched_group(g, 16'h0300, c.seq_fail[g], 0);
    end
    case (outcome[FLASH_CONTROLLER])
      OUTCOME_FAIL: begin
        c.flash_fail = 1;
        c.flash_cfg = sched_flash(3'b011, 1, 0);
      end
      OUTCOME_REJECT: begin
        c.weight[64] = 200;
        c.flash_cfg = sched_flash(3'b011, 0, 0);
      end
      OUTCOME_TIMEOUT: begin
        c.flash_stuck = 1;
        c.flash_cfg = sched_flash_timeout();
      end
      default: c.flash_cfg = sched_flash(3'b011, 0, 0);
    endcase
    return c;
  endfunction

  task automatic test_sched_outcomes();
    int outcome[SCHED_CONTROLLERS];
    foreach (outcome[n]) outcome[n] = OUTCOME_PASS;
    sched_execute(sched_outcome_case("all pass, irq enabled", outcome, 1, 1));
    sched_execute(sched_outcome_case("all pass, irq disabled, series", outcome, 0, 0));
    outcome[FLASH_CONTROLLER] = OUTCOME_TIMEOUT;
    sched_execute(sched_outcome_case("flash timeout alone", outcome, 1, 1));
    outcome[FLASH_CONTROLLER] = OUTCOME_PASS;
    outcome[2] = OUTCOME_FAIL;
    sched_execute(sched_outcome_case("group 2 fail alone", outcome, 1, 1));
    outcome[2] = OUTCOME_PASS;
    outcome[0] = OUTCOME_REJECT;
    sched_execute(sched_outcome_case("group 0 rejected alone, series", outcome, 0, 1));
    for (int run = 0; run < 4; run++) begin
      for (int g = 0; g < GROUPS; g++) outcome[g] = (run + g + 1) % 3;
      outcome[FLASH_CONTROLLER] = (run + FLASH_CONTROLLER + 1) % 4;
      sched_execute(sched_outcome_case(
                    $sformatf("rotation %0d: %0d %0d %0d %0d %0d", run, outcome[0], outcome[1],
                              outcome[2], outcome[3], outcome[4]), outcome, run != 2, run % 2 == 0));
    end
    sched_report();
  endtask

  // APB and TAP on one register. The cycle in which an access is performed
  // when it is alone is measured on irq with a write of IRQ_ENABLE, once for
  // APB and between every two points for the TAP, so an APB transfer can be
  // placed on the cycle the TAP request reaches the arbiter, or one or two
  // cycles either side. Both masters go through the same register port, so
  // two requests in one cycle would be performed in one cycle if each were
  // alone. TCK drifts against clk by 2 ps a period, so a point whose TAP
  // measurements before and after it differ is run again.
  localparam bit [31:0] VALUE_BEFORE = 32'h0000_0111;
  localparam bit [31:0] VALUE_TAP = 32'h0000_0222;
  localparam bit [31:0] VALUE_APB = 32'h0000_0333;

  longint same_apb_latency;
  longint same_apb_took;
  longint same_tap_latency;
  string same_latencies = "";
  int same_repeats = 0;

  task automatic wait_irq_rise(string what, output longint at);
    int waited = 0;
    while (cmb_tb_top.u_power.irq_rise < 0 && waited < 4000) begin
      cmb_tb_top.wait_cycles(1);
      waited++;
    end
    at = cmb_tb_top.u_power.irq_rise;
    if (at < 0) fail_case(what, "irq rises", "never");
  endtask

  function automatic void check_capture(string what, logic [63:0] captured, bit error,
                                        bit [31:0] rdata, bit check_data);
    check($sformatf("%s: capture busy", what), captured[0], 0);
    check($sformatf("%s: capture done", what), captured[1], 1);
    check($sformatf("%s: capture error", what), captured[2], error);
    if (check_data) check($sformatf("%s: capture data", what), captured[48:17], rdata);
  endfunction

  task automatic same_tap_calibrate(output longint latency);
    logic [63:0] captured;
    bit error;
    longint t0;
    longint irq_at;
    cmb_tb_top.u_apb.write(IRQ_ENABLE, 32'h0, error);
    cmb_tb_top.u_power.irq_rise = -1;
    @(posedge cmb_tb_top.tck);
    t0 = longint'(cmb_tb_pkg::cycle);
    cmb_tb_top.u_tap.dr_scan(49, cmb_tb_top.u_tap.reg_access_word(1, IRQ_ENABLE, 32'h1),
                             captured);
    check("TAP measurement scan: capture busy", captured[0], 0);
    wait_irq_rise("TAP measurement", irq_at);
    latency = irq_at - t0;
    cmb_tb_top.u_apb.write(IRQ_ENABLE, 32'h0, error);
    cmb_tb_top.u_tap.idle(16);
  endtask

  task automatic same_register_point(string window, bit [15:0] addr, bit mapped, bit apb_read,
                                     int offset, bit [31:0] value_before = VALUE_BEFORE,
                                     bit [31:0] value_tap = VALUE_TAP,
                                     bit [31:0] value_apb = VALUE_APB);
    string what = $sformatf("%s 0x%04h, APB %s at %0d", window, addr, apb_read ? "read" : "write",
                            offset);
    logic [63:0] first;
    logic [63:0] second;
    bit [31:0] data;
    bit error;
    bit apb_error;
    bit [31:0] apb_data;
    bit placed;
    longint t0;
    longint target;
    longint measured;
    longint apb_took;
    longint tap_at;

    for (int attempt = 0; attempt < 3; attempt++) begin
      measured = same_tap_latency;
      placed = 1;
      if (mapped) cmb_tb_top.u_apb.write(addr, value_before, error);
      cmb_tb_top.u_power.irq_rise = -1;

      // Both masters
      @(posedge cmb_tb_top.tck);
      t0 = longint'(cmb_tb_pkg::cycle);
      target = t0 + measured - same_apb_latency + offset;
      if (target <= t0 + 1) begin
        fail_case($sformatf("%s: APB placement", what), "after the TAP scan starts",
                  $sformatf("cycle %0d, scan at %0d", target, t0));
        return;
      end
      fork
        cmb_tb_top.u_tap.dr_scan(49, cmb_tb_top.u_tap.reg_access_word(1, addr, value_tap), first);
        begin
          wait (longint'(cmb_tb_pkg::cycle) == target);
          if (apb_read) cmb_tb_top.u_apb.read(addr, apb_data, apb_error);
          else cmb_tb_top.u_apb.write(addr, value_apb, apb_error);
          apb_took = longint'(cmb_tb_pkg::cycle) - target;
        end
      join
      // On IRQ_ENABLE, irq shows when the TAP write was performed, which can
      // be after the scan task returns
      if (addr == IRQ_ENABLE)
        for (int waited = 0; waited < 100 && cmb_tb_top.u_power.irq_rise < 0; waited++)
          cmb_tb_top.wait_cycles(1);
      tap_at = cmb_tb_top.u_power.irq_rise < 0 ? -1 : cmb_tb_top.u_power.irq_rise - t0;
      cmb_tb_top.u_tap.idle(16);
      cmb_tb_top.u_tap.dr_scan(49, cmb_tb_top.u_tap.reg_access_word(0, ID, 0), second);
      cmb_tb_top.u_tap.idle(16);
      cmb_tb_top.u_apb.read(addr, data, error);
      same_tap_calibrate(same_tap_latency);
      if (same_tap_latency == measured) break;
      same_repeats++;
      $display("%s: TAP measurement moved from %0d to %0d, point repeated", what, measured,
               same_tap_latency);
      if (attempt == 2) fail_case($sformatf("%s: TAP measurement", what), "steady",
                                  $sformatf("%0d then %0d", measured, same_tap_latency));
    end
    same_latencies = {same_latencies, $sformatf(" %0d", measured)};
    $display("%s: TAP alone at %0d, APB took %0d cycles (%0d alone)%s", what, measured, apb_took,
             same_apb_took, addr == IRQ_ENABLE ? $sformatf(", TAP write performed at %0d", tap_at) : "");

    // The TAP goes first when both ask in one cycle, and each access is whole
    check_capture($sformatf("%s: TAP measurement result", what), first, 0, 0, 0);
    check_capture($sformatf("%s: TAP write result", what), second, !mapped, 0, 1);
    check($sformatf("%s: APB error", what), apb_error, !mapped);
    if (addr == IRQ_ENABLE) begin
      if (offset >= 0) check($sformatf("%s: TAP write performed as if alone", what), tap_at, measured);
      else check_true($sformatf("%s: TAP write performed after the APB transfer", what),
                      tap_at > measured);
    end
    check($sformatf("%s: read back, error", what), error, !mapped);
    if (!mapped) return;
    if (apb_read) begin
      check($sformatf("%s: APB read data", what), apb_data, offset >= 0 ? value_tap : value_before);
      check($sformatf("%s: final value", what), data, value_tap);
    end else begin
      check($sformatf("%s: final value", what), data, offset >= 0 ? value_apb : value_tap);
    end
  endtask

  task automatic test_sched_same_register();
    bit error;
    longint x;
    longint irq_at;
    logic [63:0] captured;
    bit [7:0] ones[SCHED_MEMORIES];
    bit [15:0] addrs[$];
    string names[$];
    int waited = 0;

    // IRQ_STATUS.done set by a flash run with no bank enabled
    foreach (ones[i]) ones[i] = 8'd1;
    power_open("register meeting", ones, 16'hFFFF);
    write_reg(cmb_ref_flash_pkg::FL_CTRL, 32'h0);
    write_reg(SCHED_CTRL, 32'h0000_1001);
    while (!cmb_tb_top.bist_done && waited < 1000) begin
      cmb_tb_top.wait_cycles(1);
      waited++;
    end
    check_reg("IRQ_STATUS after the empty run", IRQ_STATUS, 1);
    write_reg(IRQ_ENABLE, 32'h0);

    // APB perform cycle, on irq
    cmb_tb_top.u_power.irq_rise = -1;
    x = longint'(cmb_tb_pkg::cycle) + 2;
    wait (longint'(cmb_tb_pkg::cycle) == x);
    cmb_tb_top.u_apb.write(IRQ_ENABLE, 32'h1, error);
    same_apb_took = longint'(cmb_tb_pkg::cycle) - x;
    wait_irq_rise("APB measurement", irq_at);
    same_apb_latency = irq_at - x;
    cmb_tb_top.u_apb.write(IRQ_ENABLE, 32'h0, error);

    cmb_tb_top.u_tap.select_reg_access();
    cmb_tb_top.u_tap.idle(16);
    cmb_tb_top.u_tap.dr_scan(49, cmb_tb_top.u_tap.reg_access_word(0, ID, 0), captured);
    cmb_tb_top.u_tap.idle(16);
    same_tap_calibrate(same_tap_latency);

    addrs = '{BUDGET, seq_reg(0, PAUSE0), seq_reg(1, PAUSE0), seq_reg(2, PAUSE0),
              seq_reg(3, PAUSE0), cmb_ref_flash_pkg::FL_USER_LOW, REPAIR_MASK, UNMAPPED};
    names = '{"global", "sequencer 0", "sequencer 1", "sequencer 2", "sequencer 3", "flash",
              "repair", "unmapped"};
    foreach (addrs[k]) begin
      bit mapped = addrs[k] != UNMAPPED;
      for (int offset = -1; offset <= 1; offset++)
        same_register_point(names[k], addrs[k], mapped, 0, offset);
      if (k == 0) begin
        same_register_point(names[k], addrs[k], mapped, 0, -2);
        same_register_point(names[k], addrs[k], mapped, 0, 2);
      end
      same_register_point(names[k], addrs[k], mapped, 1, -1);
      same_register_point(names[k], addrs[k], mapped, 1, 0);
    end

    // IRQ_ENABLE again, where irq shows the order directly
    for (int offset = -1; offset <= 1; offset++)
      same_register_point("global", IRQ_ENABLE, 1, 0, offset, 32'h0, 32'h1, 32'h0);
    same_register_point("global", IRQ_ENABLE, 1, 1, -1, 32'h0, 32'h1, 32'h0);
    same_register_point("global", IRQ_ENABLE, 1, 1, 0, 32'h0, 32'h1, 32'h0);
    $display("RESULT register meeting: APB perform %0d cycles after posting, TAP %s cycles after the scan starts, %0d points repeated",
             same_apb_latency, same_latencies, same_repeats);

    write_reg(BUDGET, 32'h0000_FFFF);
    write_reg(REPAIR_MASK, 32'h00FF_FFFF);
    cmb_tb_top.u_power.close();
    sched_report();
  endtask

  // rst_n, por_n or trst_n alone with all five controllers running. The
  // clk resets stop everything and return the summary to 0, a register
  // access in the first cycle after the reset is served, and a new run
  // passes. trst_n leaves the run alone.
  task automatic test_sched_reset(int which);
    string names[3] = '{"rst_n", "por_n", "trst_n"};
    sched_case c = new($sformatf("%s in mid-run", names[which]));
    bit [7:0] ones[SCHED_MEMORIES];
    bit [31:0] data;
    bit error;
    c.seq_cfg[0] = sched_group(0, 16'h0300, 0, 4000);
    c.seq_cfg[1] = sched_group(1, 16'h0300, 0, 4000);
    c.seq_cfg[2] = sched_group(2, 16'h0100, 0, 4000);
    c.seq_cfg[3] = sched_group(3, 16'h0300, 0, 4000);
    c.flash_cfg = sched_flash(3'b011, 0, 6000);

    if (which == 2) begin
      fork
        sched_execute(c);
        begin
          cmb_tb_top.wait_cycles(2500);
          cmb_tb_top.u_tap.trst_reset();
          check("bist_busy across trst_n", cmb_tb_top.bist_busy, 1);
        end
      join
      sched_report();
      return;
    end

    for (int g = 0; g < GROUPS; g++) configure(c.seq_cfg[g]);
    flash_fresh_banks();
    flash_set_both(flash_timing(3, 2, 2, 4, 4, 10));
    flash_write_config(c.flash_cfg);
    write_reg(IRQ_ENABLE, 32'h1);
    foreach (ones[i]) ones[i] = 8'd1;
    power_open(c.name, ones, 16'hFFFF);
    write_reg(SCHED_CTRL, 32'h0000_1F05);
    cmb_tb_top.wait_cycles(2500);
    check("all five running before the reset", {cmb_tb_top.fl_test != 0, cmb_tb_top.mem_test[56],
          cmb_tb_top.mem_test[40], cmb_tb_top.mem_test[24], cmb_tb_top.mem_test[8]}, 5'h1F);

    fork
      begin
        @(negedge cmb_tb_top.clk);
        if (which == 1) cmb_tb_top.por_n = 1'b0;
        cmb_tb_top.rst_n = 1'b0;
        repeat (40) @(negedge cmb_tb_top.clk);
        if (which == 1) cmb_tb_top.por_n = 1'b1;
        cmb_tb_top.rst_n = 1'b1;
      end
      begin
        cmb_tb_top.wait_cycles(4);
        check("bist_busy in reset", cmb_tb_top.bist_busy, 0);
        check("bist_done in reset", cmb_tb_top.bist_done, 0);
        check("bist_fail in reset", cmb_tb_top.bist_fail, 0);
        check("irq in reset", cmb_tb_top.irq, 0);
        check("mem_test in reset", cmb_tb_top.mem_test, 0);
        check("fl_test in reset", cmb_tb_top.fl_test, 0);
      end
    join

    // Two edges through the reset synchronizer, then the first cycle out of reset
    cmb_tb_top.wait_cycles(2);
    cmb_tb_top.u_apb.read(SCHED_STATUS, data, error);
    check("SCHED_STATUS right after reset, error", error, 0);
    check("SCHED_STATUS right after reset", data & 32'hFFFF_FFCF, 0);
    cmb_tb_top.wait_cycles(20);
    cmb_tb_top.u_power.close();
    if (cmb_tb_top.u_power.over_cycle >= 0)
      fail_case("summed weight before the reset", "within the budget", "over");
    check_reg("BUDGET after reset", BUDGET, 32'h0000_FFFF);
    check_reg("WEIGHT0 after reset", WEIGHT0, 32'h0101_0101);
    check_reg("IRQ_ENABLE after reset", IRQ_ENABLE, 0);
    check_reg("IRQ_STATUS after reset", IRQ_STATUS, 0);
    check("bist_done after reset", cmb_tb_top.bist_done, 0);

    c.name = $sformatf("run after %s", names[which]);
    sched_execute(c);
    sched_report();
  endtask

  // A write element, a read of the complement that fails on every word,
  // and then either a pure pause or the failing read again, 16 times over
  function automatic run_config sched_fail_first(int group, bit [15:0] collars,
                                                 int pause_cycles);
    run_config cfg = new(group, 2);
    element_t program_elements[$];
    cfg.collar_en = collars;
    cfg.pause[0] = pause_cycles;
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R1}));
    if (pause_cycles > 0) program_elements.push_back(pause_element(1, 1));
    else program_elements.push_back(element('{OP_R1}, 0, 0, 0, 0, 16));
    set_program(cfg, program_elements);
    return cfg;
  endfunction

  // SEQ_STATUS and the collar maps of a group after an abort
  task automatic sched_check_aborted_group(string name, int group, bit [15:0] collars,
                                           bit failed);
    bit [31:0] data;
    read_reg(seq_reg(group, SEQ_STATUS), data);
    check($sformatf("%s: group %0d SEQ_STATUS busy, done, fail, aborted, invalid", name, group),
          data[4:0], {1'b0, 1'b1, failed, 1'b1, 1'b0});
    check_reg($sformatf("%s: group %0d FAIL_MAP", name, group), seq_reg(group, FAIL_MAP),
              failed ? collars : 16'h0000);
    check_reg($sformatf("%s: group %0d DONE_MAP, pass cut short", name, group),
              seq_reg(group, DONE_MAP), 0);
  endtask

  // Five controllers that all fit, each with a long pause, so an abort
  // behind the start meets them starting or pausing
  function automatic sched_case sched_abort_case(string name, bit parallel, int gap);
    sched_case c = new(name);
    c.parallel = parallel;
    c.seq_cfg[0] = sched_group(0, 16'h0300, 0, 2000);
    c.seq_cfg[1] = sched_group(1, 16'h0300, 0, 2000);
    c.seq_cfg[2] = sched_group(2, 16'h0100, 0, 2000);
    c.seq_cfg[3] = sched_group(3, 16'h0300, 0, 2000);
    c.flash_cfg = sched_flash(3'b011, 0, 3000);
    c.abort_after = gap;
    return c;
  endfunction

  // An abort right behind the start write, from back to back (the register
  // port takes it in W + 6) to 16 cycles later, in parallel mode. The model
  // gives the controllers started, stopped and rejected at each delay, and
  // the started set may only grow with the delay.
  task automatic test_sched_abort_at_start();
    bit [4:0] started_before = '0;
    string seen = "";
    for (int gap = 0; gap <= 16; gap++) begin
      sched_case c = sched_abort_case($sformatf("abort set up %0d cycles after the start", gap), 1,
                                      gap);
      sched_execute(c);
      seen = {seen, $sformatf(" %0d:'b%05b", gap, sched_started)};
      if ((started_before & ~sched_started) != 0)
        fail_case($sformatf("%s: controllers started", c.name),
                  $sformatf("at least 'b%05b as at a shorter delay", started_before),
                  $sformatf("'b%05b", sched_started));
      started_before = sched_started;
    end
    check("controllers started at the longest delay", started_before, 5'h1F);
    $display("RESULT abort after the start: gap and controllers started%s", seen);
    sched_report();
  endtask

  // The specification's table of an APB abort behind a start. In parallel
  // mode the starts fall in W + 4 to W + 8 and the abort reaches the
  // register port in W + 6 + gap, so back to back stops 0 to 2 and rejects
  // 3 and 4, one cycle later stops 0 to 3, and from two cycles on stops all
  // five. In series mode every gap stops controller 0 and rejects the rest.
  // Every started controller is stopped, so each ends with ctrl_done and
  // ctrl_error, and only the flash controller with ctrl_fail.
  task automatic test_sched_abort_behind_start();
    bit [4:0] parallel_started[5] = '{5'b00111, 5'b01111, 5'b11111, 5'b11111, 5'b11111};
    bit [15:0] collars[GROUPS] = '{16'h0300, 16'h0300, 16'h0100, 16'h0300};
    for (int series = 0; series < 2; series++) begin
      for (int gap = 0; gap <= 4; gap++) begin
        sched_case c = sched_abort_case($sformatf("%s, abort %0d cycles behind the start",
                                                  series ? "series" : "parallel", gap),
                                        !series, gap);
        bit [4:0] started = series ? 5'b00001 : parallel_started[gap];
        bit [31:0] expected = '0;
        expected[3:1] = 3'b111;
        expected[12:8] = started;
        expected[20:16] = started & 5'b10000;
        expected[28:24] = 5'b11111;
        sched_execute(c);
        check($sformatf("%s: SCHED_STATUS as in the specification's table", c.name),
              sched_last_status & 32'hFFFF_FFCF, expected);
        for (int g = 0; g < GROUPS; g++)
          if (started[g]) sched_check_aborted_group(c.name, g, collars[g], 0);
      end
    end
    sched_report();
  endtask

  // Starts are refused while a STORE and then a LOAD keep the repair
  // controller busy. A refused start leaves the last result, the demands
  // and IRQ_STATUS alone and moves no pin. Once the controller is idle a
  // start runs.
  task automatic test_sched_repair_busy();
    sched_case c = new("before the fuse transfers");
    bit [7:0] ones[SCHED_MEMORIES];
    bit [31:0] status_before;
    bit [31:0] demand_before[SCHED_CONTROLLERS];
    bit [31:0] data;
    bit error;
    c.set_weights(0, SCHED_MEMORIES, 3);
    c.seq_fail[0] = 1;
    c.seq_cfg[0] = sched_group(0, 16'h0300, 1, 0);
    c.seq_cfg[1] = sched_group(1, 16'h0100, 0, 0);
    c.seq_cfg[2] = sched_group(2, 16'h0300, 0, 0);
    c.seq_cfg[3] = sched_group(3, 16'h0100, 0, 0);
    c.flash_cfg = sched_flash(3'b001, 0, 0);
    sched_execute(c);
    read_reg(SCHED_STATUS, status_before);
    foreach (demand_before[n]) read_reg(DEMAND0 + 4 * n, demand_before[n]);
    foreach (ones[i]) ones[i] = 8'd1;

    for (int k = 0; k < 2; k++) begin
      string what = k == 0 ? "during a STORE" : "during a LOAD";
      cmb_tb_top.u_fuse.ack_delay = 300;
      power_open({"start refused ", what}, ones, 16'hFFFF);
      write_reg(REPAIR_CMD, {28'b0, k == 0 ? CMD_STORE : CMD_LOAD});
      access(1, SCHED_CTRL, 32'h0000_1F05, data, error);
      check({"start ", what, ", error"}, error, 1);
      read_reg(SCHED_STATUS, data);
      check({"SCHED_STATUS repair_busy ", what}, data[4], 1);
      check({"SCHED_STATUS after the refused start ", what}, data & 32'hFFFF_FFCF,
            status_before & 32'hFFFF_FFCF);
      foreach (demand_before[n])
        check_reg($sformatf("DEMAND%0d after the refused start %s", n, what), DEMAND0 + 4 * n,
                  demand_before[n]);
      check_reg({"IRQ_STATUS after the refused start ", what}, IRQ_STATUS, 0);
      cmb_tb_top.wait_cycles(100);
      check({"bist_busy after the refused start ", what}, cmb_tb_top.bist_busy, 0);
      wait_repair_idle(20000, data);
      check({"REPAIR_STATUS after the transfer ", what}, data[5:0], k == 0 ? 6'h20 : 6'h02);
      cmb_tb_top.u_power.close();
      check({"bist_busy rise ", what}, cmb_tb_top.u_power.busy_rise, -1);
      check({"bist_done rise ", what}, cmb_tb_top.u_power.done_rise, -1);
      foreach (cmb_tb_top.u_power.controller_rise[n])
        check($sformatf("controller %0d pin activity %s", n, what),
              cmb_tb_top.u_power.controller_rise[n], -1);
    end
    cmb_tb_top.u_fuse.ack_delay = 4;

    c = new("once the repair controller is idle");
    c.set_weights(0, SCHED_MEMORIES, 2);
    c.seq_cfg[0] = sched_group(0, 16'h0300, 0, 0);
    c.seq_cfg[3] = sched_group(3, 16'h0300, 0, 0);
    c.flash_cfg = sched_flash(3'b011, 0, 0);
    sched_execute(c);
    sched_report();
  endtask

  // The diagnosis program runs sequentially whatever RUN_CFG.sequential
  // says, so it demands its largest collar weight, and so does a user
  // program with one diagnosis element. Group 0 demands 7 instead of its
  // type C sum of 18 and group 3 demands 4 instead of 7, so with a budget of
  // 11 group 3 starts when group 1 (demand 3) ends. Under a budget of 6
  // group 0 is rejected and group 3 waits for group 1.
  task automatic test_sched_diagnosis_demand();
    for (int run = 0; run < 2; run++) begin
      sched_case c = new(run == 0 ? "diagnosis demands, budget 11" :
                         "diagnosis demand over a budget of 6");
      run_config cfg = new(3, 2);
      run_config diagnosis = new(0, 1);
      element_t program_elements[$];
      element_t read_element = element('{OP_R0});
      c.weight[8] = 5;
      c.weight[9] = 7;
      c.weight[10] = 6;
      c.weight[16+8] = 2;
      c.weight[16+9] = 1;
      c.weight[48+8] = 4;
      c.weight[48+9] = 3;
      c.budget = run == 0 ? 11 : 6;
      diagnosis.collar_en = 16'h0700;
      c.seq_cfg[0] = diagnosis;
      c.seq_cfg[1] = sched_group(1, 16'h0300, 0, 0);
      read_element.diagnosis = 1;
      program_elements.push_back(element('{OP_W0}));
      program_elements.push_back(read_element);
      set_program(cfg, program_elements);
      cfg.collar_en = 16'h0300;
      c.seq_cfg[3] = cfg;
      sched_execute(c);
    end
    sched_report();
  endtask

  // Aborts after failing reads: in a pure pause that follows them, and in
  // the middle of a failing read element. A failing group ends with done,
  // fail and error, a passing one with done and error, and the flash
  // controller with fail and error.
  task automatic test_sched_abort_after_fail();
    sched_case c = new("abort in a pause after failing reads");
    c.seq_cfg[0] = sched_fail_first(0, 16'h0300, 20000);
    c.seq_abort_fail[0] = 1;
    c.seq_cfg[1] = sched_group(1, 16'h0300, 0, 20000);
    c.seq_cfg[2] = sched_fail_first(2, 16'h0100, 20000);
    c.seq_abort_fail[2] = 1;
    c.flash_cfg = sched_flash(3'b011, 0, 30000);
    c.abort_after = 6000;
    sched_execute(c);
    sched_check_aborted_group(c.name, 0, 16'h0300, 1);
    sched_check_aborted_group(c.name, 1, 16'h0300, 0);
    sched_check_aborted_group(c.name, 2, 16'h0100, 1);

    c = new("abort in a failing read element");
    c.seq_cfg[0] = sched_fail_first(0, 16'h0300, 0);
    c.seq_abort_fail[0] = 1;
    c.seq_cfg[3] = sched_fail_first(3, 16'h0300, 0);
    c.seq_abort_fail[3] = 1;
    c.flash_cfg = sched_flash(3'b001, 0, 30000);
    c.abort_after = 3000;
    sched_execute(c);
    sched_check_aborted_group(c.name, 0, 16'h0300, 1);
    sched_check_aborted_group(c.name, 3, 16'h0300, 1);
    sched_report();
  endtask

  // An abort whose A + 1 falls on a sequencer's own end, D = S + done of its
  // plan with nothing to hold ctrl_done: one cycle before it, in it, and one
  // cycle after it, where the sequencer has ended on its own (D = A). The
  // start and the abort go out on APB, so S = W + 4 and A = W + 6 + gap.
  task automatic test_sched_abort_at_seq_end();
    run_config cfg = sched_group(0, 16'h0100, 0, 0);
    run_plan plan = new(cfg);
    cmb_ref_sched_pkg::sequencer_timing timing = new(plan);
    for (int after = 2; after >= 0; after--) begin
      sched_case c = new($sformatf("abort with the sequencer's own end in A + %0d", after));
      c.seq_cfg[0] = sched_group(0, 16'h0100, 0, 0);
      c.abort_after = int'(timing.done) - 2 - after;
      sched_execute(c);
      if (after == 2) sched_check_aborted_group(c.name, 0, 16'h0100, 0);
    end
    sched_report();
  endtask

  // trst_n, then a scan that takes the TAP out of Test-Logic-Reset on the
  // first rising TCK after the release: IDCODE, and a register read
  // through REG_ACCESS
  task automatic test_tap_trst_first_tck();
    logic [31:0] idcode;
    logic [31:0] data;
    bit error;
    for (int round = 0; round < 4; round++) begin
      cmb_tb_top.wait_cycles($urandom_range(40, 1));
      cmb_tb_top.u_tap.trst_reset();
      cmb_tb_top.u_tap.read_idcode(idcode);
      check($sformatf("round %0d: TCK edge of the first step after trst_n", round),
            cmb_tb_top.u_tap.first_step_edge, 1);
      check($sformatf("round %0d: IDCODE from the first TCK after trst_n", round), idcode,
            IDCODE_VALUE);
      cmb_tb_top.wait_cycles($urandom_range(40, 1));
      cmb_tb_top.u_tap.trst_reset();
      cmb_tb_top.u_tap.reg_read(ID, data, error);
      check($sformatf("round %0d: TCK edge of the first step after the second trst_n", round),
            cmb_tb_top.u_tap.first_step_edge, 1);
      check($sformatf("round %0d: ID read from the first TCK after trst_n, error", round),
            error, 0);
      check($sformatf("round %0d: ID read from the first TCK after trst_n", round), data,
            ID_VALUE);
    end
  endtask

  // por_n with the autoload strap set while all five controllers run. The
  // reset ends inside the block two rising edges after the pin, and
  // fuse_req rises in the second cycle after that. A start in the first
  // cycle after the reset is refused, the fused image reaches the repair
  // registers and a new run passes.
  task automatic test_sched_por_autoload();
    sched_case c = new("por_n with the strap set in mid-run");
    bit [41:0] image[REPAIR_INDICES];
    bit [7:0] ones[SCHED_MEMORIES];
    bit [31:0] data;
    bit error;
    longint unsigned release_cycle;
    int unsigned loads = cmb_tb_top.u_fuse.loads;
    foreach (image[r]) image[r] = random_bundle(r);
    cmb_tb_top.u_fuse.preload(build_frame(image));
    c.seq_cfg[0] = sched_group(0, 16'h0300, 0, 4000);
    c.seq_cfg[1] = sched_group(1, 16'h0300, 0, 4000);
    c.seq_cfg[2] = sched_group(2, 16'h0100, 0, 4000);
    c.seq_cfg[3] = sched_group(3, 16'h0300, 0, 4000);
    c.flash_cfg = sched_flash(3'b011, 0, 6000);

    for (int g = 0; g < GROUPS; g++) configure(c.seq_cfg[g]);
    flash_fresh_banks();
    flash_set_both(flash_timing(3, 2, 2, 4, 4, 10));
    flash_write_config(c.flash_cfg);
    write_reg(IRQ_ENABLE, 32'h1);
    foreach (ones[i]) ones[i] = 8'd1;
    power_open(c.name, ones, 16'hFFFF);
    write_reg(SCHED_CTRL, 32'h0000_1F05);
    cmb_tb_top.wait_cycles(2500);
    check("all five running before por_n", {cmb_tb_top.fl_test != 0, cmb_tb_top.mem_test[56],
          cmb_tb_top.mem_test[40], cmb_tb_top.mem_test[24], cmb_tb_top.mem_test[8]}, 5'h1F);

    fork
      cmb_tb_top.por_reset(1, 40);
      begin
        cmb_tb_top.wait_cycles(4);
        check("bist_busy in por_n", cmb_tb_top.bist_busy, 0);
        check("bist_done in por_n", cmb_tb_top.bist_done, 0);
        check("irq in por_n", cmb_tb_top.irq, 0);
        check("mem_test in por_n", cmb_tb_top.mem_test, 0);
        check("fl_test in por_n", cmb_tb_top.fl_test, 0);
        check("fuse_req in por_n", cmb_tb_top.fuse_req, 0);
        check_true("mem_repair in por_n", cmb_tb_top.mem_repair === '0);
      end
    join
    release_cycle = cmb_tb_pkg::cycle;
    repair.power_on();

    // Setup phase in the first cycle after the reset
    cmb_tb_top.wait_cycles(1);
    cmb_tb_top.u_apb.write(SCHED_CTRL, 32'h0000_1F05, error);
    check("start in the first cycle after por_n, error", error, 1);
    cmb_tb_top.u_apb.read(REPAIR_STATUS, data, error);
    check("REPAIR_STATUS during the autoload, error", error, 0);
    check("REPAIR_STATUS during the autoload", data, 32'h0000_0101);
    check("fuse_req rise, cycles after the cycle of the por_n rise",
          cmb_tb_top.u_fuse.req_rise_cycle - release_cycle, 3);
    check("fuse_req during the autoload", cmb_tb_top.fuse_req, 1);
    check("fuse_write during the autoload", cmb_tb_top.fuse_write, 0);
    check("bist_busy during the autoload", cmb_tb_top.bist_busy, 0);

    wait_repair_idle(5000, data);
    check("REPAIR_STATUS after the autoload", data, 32'h0000_0102);
    check("fuse loads", cmb_tb_top.u_fuse.loads, loads + 1);
    void'(repair.load_frame(build_frame(image)));
    check_repair_registers("after the autoload", 24'hFF_FFFF);
    check_reg("SCHED_STATUS after the autoload", SCHED_STATUS, 32'h0000_0020);
    check_reg("BUDGET after por_n", BUDGET, 32'h0000_FFFF);
    check_reg("WEIGHT0 after por_n", WEIGHT0, 32'h0101_0101);
    check_reg("IRQ_ENABLE after por_n", IRQ_ENABLE, 0);
    check_reg("IRQ_STATUS after por_n", IRQ_STATUS, 0);
    cmb_tb_top.u_power.close();
    if (cmb_tb_top.u_power.over_cycle >= 0)
      fail_case("summed weight before por_n", "within the budget", "over");

    c.name = "run after the autoload";
    sched_execute(c);
    sched_report();
  endtask

  // Held flash banks. Bank 0 times out after its program pulse and stays in
  // test until its busy falls, and the runs after it meet the held bank.
  localparam int HELD_WEIGHT = 10;
  localparam int HELD_BUDGET = 12;
  localparam longint HELD_BUSY = 3000;
  localparam longint HELD_LONG = 1_000_000;
  localparam bit [15:0] FL_CYCLE_LOW = cmb_ref_flash_pkg::FL_CYCLE_LOW;
  localparam bit [15:0] FL_STATUS = cmb_ref_flash_pkg::FL_STATUS;

  class held_case;
    string name;
    run_config seq_cfg[GROUPS];
    flash_config flash_cfg;
    bit [7:0] weight[SCHED_MEMORIES];
    int budget = 16'hFFFF;
    bit parallel = 1;
    // Bank 0 stays busy this many cycles past its pulse rise and times out
    longint hold = -1;
    // Bank 0's busy falls this many cycles after the start write completes
    longint release_after = -1;
    bit wait_release = 1;

    function new(string case_name);
      name = case_name;
      foreach (weight[i]) weight[i] = 8'd1;
      weight[64] = HELD_WEIGHT;
    endfunction
  endclass

  // Busy of bank 0 held from the cycle after held_from up to held_free_at - 1
  longint held_from = UNKNOWN;
  longint held_free_at = UNKNOWN;

  // Bank 0 alone: PROGRAM all zeros over words 0 and 1, with a busy timeout
  // of 20, so the wait after the first pulse times out
  function automatic held_case held_timeout_case(string name, longint hold);
    held_case c = new(name);
    flash_config cfg = new();
    cfg.ctrl = 3'b001;
    cfg.read_wait = 4;
    cfg.busy_timeout = 20;
    cfg.prog_pulse = 3;
    cfg.range[0] = 32'h0001_0000;
    cfg.steps[0] = 32'h0000_000A;
    cfg.steps[1] = 32'h0;
    c.flash_cfg = cfg;
    c.hold = hold;
    c.wait_release = 0;
    return c;
  endfunction

  // Group 3 collars 8 to 15 (type G), one element (w0) up, in parallel
  function automatic run_config held_group3();
    run_config cfg = new(3, 2);
    element_t program_elements[$];
    cfg.collar_en = 16'hFF00;
    program_elements.push_back(element('{OP_W0}));
    set_program(cfg, program_elements);
    return cfg;
  endfunction

  task automatic held_execute_now(held_case c);
    sched_model model = new();
    cmb_ref_sched_pkg::sequencer_timing timing[GROUPS];
    bit [4:0] request = '0;
    bit [31:0] status;
    bit [31:0] data;
    bit [1:0] held;
    longint start_write;
    longint fall;
    int waited = 0;
    string starts = "";

    for (int w = 0; w < cmb_ref_sched_pkg::WEIGHT_WORDS; w++)
      write_reg(WEIGHT0 + 4 * w, cmb_ref_sched_pkg::weight_word(c.weight, w));
    write_reg(BUDGET, c.budget);
    model.budget = c.budget;
    model.parallel = c.parallel;
    for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++) model.bank_weight[b] = c.weight[64+b];

    for (int g = 0; g < GROUPS; g++) begin
      element_t program_elements[$];
      run_plan plan;
      if (c.seq_cfg[g] == null) continue;
      request[g] = 1'b1;
      configure(c.seq_cfg[g]);
      c.seq_cfg[g].elements(program_elements);
      model.demand[g] = cmb_ref_sched_pkg::sequencer_demand(
          g, c.seq_cfg[g].collar_en, c.seq_cfg[g].sequential || has_diagnosis(program_elements),
          c.weight);
      plan = new(c.seq_cfg[g]);
      timing[g] = new(plan);
      model.run_length[g] = timing[g].done;
    end
    if (c.flash_cfg != null) begin
      request[FLASH_CONTROLLER] = 1'b1;
      flash_write_config(c.flash_cfg);
      model.end_fail[FLASH_CONTROLLER] = c.hold >= 0;
      model.end_error[FLASH_CONTROLLER] = c.hold >= 0;
    end
    model.request = request;

    // Start, then the busy of bank 0 held or let go
    cmb_tb_pkg::clear_pin_log();
    cmb_tb_flash_pkg::clear_pin_events();
    power_open(c.name, c.weight, c.budget);
    sched_ctrl_setups.delete();
    write_reg(SCHED_CTRL, {19'b0, request, 5'b0, c.parallel, 2'b01});
    if (c.release_after >= 0) begin
      held_free_at = longint'(cmb_tb_pkg::cycle) + c.release_after;
      cmb_tb_flash_pkg::stuck_until[0] = held_free_at;
    end
    if (c.hold >= 0) begin
      flash_wait_event(0, cmb_tb_flash_pkg::EVENT_PULSE_RISE, 1, 20000);
      held_from = longint'(cmb_tb_pkg::cycle);
      held_free_at = held_from + c.hold;
      cmb_tb_flash_pkg::stuck_until[0] = held_free_at;
    end

    // End of the run, the memories idle and, when asked, the release
    while (cmb_tb_top.u_power.done_rise < 0 && waited < 1_000_000) begin
      cmb_tb_top.wait_cycles(16);
      waited += 16;
    end
    if (cmb_tb_top.u_power.done_rise < 0)
      fail_case($sformatf("%s: bist_done", c.name), "rises", "never rose");
    waited = 0;
    while ((cmb_tb_top.mem_test !== '0 || (c.wait_release && cmb_tb_top.fl_test !== '0))
           && waited < 50000) begin
      cmb_tb_top.wait_cycles(8);
      waited += 8;
    end
    cmb_tb_top.wait_cycles(8);
    cmb_tb_top.u_power.close();
    if (cmb_tb_top.u_power.over_cycle >= 0)
      fail_case($sformatf("%s: summed weight in test", c.name), $sformatf("at most %0d", c.budget),
                $sformatf("%0d at cycle %0d", cmb_tb_top.u_power.over_sum,
                          cmb_tb_top.u_power.over_cycle));
    if (sched_ctrl_setups.size() != 1) begin
      fail_case($sformatf("%s: SCHED_CTRL setup phases at the APB pins", c.name), "1",
                $sformatf("%0d", sched_ctrl_setups.size()));
      return;
    end
    start_write = sched_ctrl_setups[0] + 2;
    model.start_write = start_write;
    check($sformatf("%s: bist_busy rise, cycles after the start write W", c.name),
          cmb_tb_top.u_power.busy_rise - start_write, 1);

    // fl_test spans at the pins. A bank whose busy the test let go falls
    // three cycles after it sees busy low.
    for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++)
      foreach (cmb_tb_top.u_power.bank_rise[b][k]) begin
        bit open_span = k == cmb_tb_top.u_power.bank_rise[b].size() - 1 && cmb_tb_top.fl_test[b];
        fall = open_span ? UNKNOWN : cmb_tb_top.u_power.bank_last[b][k] + 1;
        model.add_bank_span(b, cmb_tb_top.u_power.bank_rise[b][k], fall);
        if (b == 0 && fall >= 0 && held_free_at >= 0 && fall > held_free_at)
          check($sformatf("%s: bank 0 release, cycles after its busy fell", c.name),
                fall - held_free_at, 3);
      end
    held = model.held_at(start_write);
    if (c.flash_cfg != null) begin
      bit [31:0] flash_cycle;
      model.demand[FLASH_CONTROLLER] =
          cmb_ref_sched_pkg::flash_demand(c.flash_cfg.ctrl, c.weight, held);
      read_reg(FL_CYCLE_LOW, flash_cycle);
      model.run_length[FLASH_CONTROLLER] = flash_cycle;
    end
    model.plan();
    $display("scheduler %s: banks held in W %b, %s", c.name, held, model.text());

    // Summary and demands
    read_reg(SCHED_STATUS, status);
    check($sformatf("%s: SCHED_STATUS", c.name), status & 32'hFFFF_FFCF, model.status_word());
    if (model.run_end >= 0) begin
      check($sformatf("%s: bist_done rise, cycles after W", c.name),
            cmb_tb_top.u_power.done_rise - start_write, model.run_end - start_write);
      check($sformatf("%s: bist_busy fall, cycles after W", c.name),
            cmb_tb_top.u_power.busy_fall - start_write, model.run_end - start_write);
    end else begin
      fail_case($sformatf("%s: scheduler model", c.name), "a run end", "none");
    end
    for (int n = 0; n < SCHED_CONTROLLERS; n++) begin
      if (!request[n]) continue;
      read_reg(DEMAND0 + 4 * n, data);
      check($sformatf("%s: DEMAND%0d", c.name, n), data, model.demand[n]);
    end

    // Launches at the pins: a sequencer's first operation, the rise of a
    // bank that the flash run starts
    for (int n = 0; n < SCHED_CONTROLLERS; n++) begin
      longint start = model.start_at[n];
      if (!request[n] || !model.launched[n]) continue;
      starts = {starts, $sformatf(" c%0d %0d", n, start - start_write)};
      if (n != FLASH_CONTROLLER) begin
        check($sformatf("%s: controller %0d first operation at the pins, cycles after W", c.name, n),
              cmb_tb_top.u_power.operation_first[n] - start_write,
              start + timing[n].first_op - start_write);
        check($sformatf("%s: controller %0d last operation at the pins, cycles after W", c.name, n),
              cmb_tb_top.u_power.operation_last[n] - start_write,
              start + timing[n].last_op - start_write);
        continue;
      end
      for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++) begin
        longint rise = UNKNOWN;
        if (!c.flash_cfg.ctrl[b] || held[b]) continue;
        foreach (cmb_tb_top.u_power.bank_rise[b][k])
          if (rise < 0 && cmb_tb_top.u_power.bank_rise[b][k] > start_write)
            rise = cmb_tb_top.u_power.bank_rise[b][k];
        check($sformatf("%s: flash bank %0d fl_test rise, cycles after W", c.name, b),
              rise - start_write, start + cmb_ref_sched_pkg::FLASH_TEST_RISE - start_write);
      end
    end
    $display("RESULT scheduler %s: largest summed weight %0d (budget %0d), ctrl_start after W%s, bist_done %0d after W, fl_test low again %0d after W",
             c.name, cmb_tb_top.u_power.span_max, c.budget, starts,
             cmb_tb_top.u_power.done_rise - start_write,
             model.bank_fall[0].size() != 0 && model.bank_fall[0][$] >= 0 ?
             model.bank_fall[0][$] - start_write : -1);
  endtask

  held_case held_request;
  int unsigned held_requested = 0;
  int unsigned held_served = 0;

  initial begin
    forever begin
      wait (held_requested != held_served);
      held_execute_now(held_request);
      held_served++;
    end
  end

  task automatic held_execute(held_case c);
    held_request = c;
    held_requested++;
    wait (held_served == held_requested);
  endtask

  // The timed-out run against the flash model, with bank 0 still in test
  task automatic held_timeout_check(held_case c);
    flash_run_model model = new(c.flash_cfg);
    longint offset = flash_offset();
    bit [31:0] data;
    model.stuck[0].push_back('{held_from + 1 - offset, held_free_at - 1 - offset});
    model.run();
    check($sformatf("%s: model result", c.name), model.result, cmb_ref_flash_pkg::RESULT_TIMEOUT);
    check_reg($sformatf("%s: FL_STATUS", c.name), FL_STATUS, 32'h20 | cmb_ref_flash_pkg::RESULT_TIMEOUT);
    check_reg($sformatf("%s: FL_CYCLE_LOW", c.name), FL_CYCLE_LOW, model.done_cycle);
    check($sformatf("%s: model release of bank 0", c.name), model.engines[0].release_cycle,
          held_free_at + 3 - offset);
    check($sformatf("%s: fl_test after the run", c.name), cmb_tb_top.fl_test, 2'b01);
    check($sformatf("%s: bist_done and bist_fail after the run", c.name),
          {cmb_tb_top.bist_done, cmb_tb_top.bist_fail, cmb_tb_top.bist_busy}, 3'b110);
  endtask

  // Controller 3 (demand 8) against BUDGET 12 while
  // bank 0 (weight 10) is held, so it must wait for the release
  task automatic test_sched_held_bank();
    held_case c;
    flash_fresh_banks();
    flash_set_both(flash_timing(3, 2, 2, 4, 4, 10));
    flash_show_timing();
    c = held_timeout_case("flash bank 0 times out and stays held", HELD_BUSY);
    held_execute(c);
    held_timeout_check(c);

    c = new("controller 3 beside held bank 0");
    c.budget = HELD_BUDGET;
    c.seq_cfg[3] = held_group3();
    check("RUN_CFG of group 3", c.seq_cfg[3].run_cfg_word(), 32'h2);
    held_execute(c);
    sched_report();
  endtask

  // BUDGET and WEIGHT16 writes between runs, with bank 0 held
  task automatic held_write_rules(weight_table_t weight);
    bit [15:0] addrs[6] = '{BUDGET, BUDGET, BUDGET, WEIGHT_FLASH, WEIGHT_FLASH, WEIGHT_FLASH};
    bit [31:0] values[6];
    bit [31:0] present;
    bit [31:0] data;
    bit error;
    read_reg(WEIGHT_FLASH, present);
    values = '{9, HELD_WEIGHT, HELD_BUDGET, {present[31:8], 8'd9}, {present[31:16], 8'd2, present[7:0]},
               present};
    check("fl_test before the writes", cmb_tb_top.fl_test, 2'b01);
    foreach (addrs[k]) begin
      bit [31:0] before_write;
      bit refused;
      read_reg(addrs[k], before_write);
      refused = addrs[k] == BUDGET ?
          cmb_ref_sched_pkg::budget_write_refused(values[k], 2'b01, weight) :
          cmb_ref_sched_pkg::weight16_write_refused(before_write, values[k], 2'b01);
      access(1, addrs[k], values[k], data, error);
      check($sformatf("write 0x%04h = 0x%08h beside held bank 0, error", addrs[k], values[k]), error,
            refused);
      check_reg($sformatf("0x%04h after the write of 0x%08h", addrs[k], values[k]), addrs[k],
                refused ? before_write : values[k]);
    end
    check("fl_test after the writes", cmb_tb_top.fl_test, 2'b01);
  endtask

  // Refused writes, then new flash runs on bank 1 beside held bank 0 with
  // controller 3: DEMAND4 holds both banks, and controller 3 starts in R + 3
  // of the release or in D + 3 of the flash run, whichever comes later
  task automatic test_sched_held_demand();
    held_case c;
    flash_fresh_banks();
    flash_set_both(flash_timing(3, 2, 2, 4, 4, 10));
    flash_show_timing();
    c = held_timeout_case("flash bank 0 times out and stays held", HELD_LONG);
    held_execute(c);
    held_timeout_check(c);
    held_write_rules(c.weight);

    c = new("parallel flash bank 1 and controller 3, bank 0 released after the flash run");
    c.budget = HELD_BUDGET;
    c.seq_cfg[3] = held_group3();
    c.flash_cfg = sched_flash(3'b010, 0, 0);
    c.release_after = 1500;
    held_execute(c);

    c = held_timeout_case("flash bank 0 times out again", HELD_LONG);
    held_execute(c);
    held_timeout_check(c);

    c = new("series flash bank 1 and controller 3, bank 0 released during the flash run");
    c.budget = HELD_BUDGET;
    c.seq_cfg[3] = held_group3();
    c.flash_cfg = sched_flash(3'b110, 0, 3000);
    c.release_after = 1000;
    held_execute(c);
    sched_report();
  endtask
