// Flash BIST tests, included in cmb_tb_tests

  localparam bit [15:0] BUDGET = 16'h000C;
  localparam bit [15:0] DEMAND_FLASH = 16'h0030;
  localparam bit [15:0] WEIGHT_FLASH = 16'h0140;
  localparam int FLASH_CONTROLLER = 4;
  localparam int PAUSE_MAX = 24'hFF_FFFF;
  localparam int FLASH_FAULT_CASES = 11;

  typedef cmb_tb_flash_pkg::flash_timing_t flash_timing_t;
  typedef cmb_tb_flash_pkg::flash_event_t flash_event_t;
  typedef cmb_ref_flash_pkg::flash_config flash_config;
  typedef cmb_ref_flash_pkg::flash_run_model flash_run_model;

  longint flash_start_cycle = 0;

  // Bank setup
  function automatic flash_timing_t flash_timing(int access, int latency, int setup, int recovery,
                                                 int program_time, int erase_time);
    flash_timing_t t;
    t.access = access;
    t.busy_latency = latency;
    t.setup = setup;
    t.recovery = recovery;
    t.program_time = program_time;
    t.erase_time = erase_time;
    return t;
  endfunction

  function automatic void flash_set_both(flash_timing_t t);
    for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++) cmb_tb_flash_pkg::set_timing(b, t);
  endfunction

  function automatic void flash_fresh_banks();
    for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++) begin
      cmb_tb_flash_pkg::banks[b] = new();
      cmb_tb_flash_pkg::stuck_until[b] = 0;
    end
  endfunction

  function automatic void flash_show_timing();
    for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++)
    $display("flash bank %0d: %s", b, cmb_tb_flash_pkg::timing_text(b));
  endfunction

  // Short pulses and waits, so that programs stay within a few thousand cycles
  function automatic flash_config flash_short_config(bit [2:0] ctrl);
    flash_config cfg = new();
    cfg.ctrl = ctrl;
    cfg.prog_pulse = 5;
    cfg.erase_pulse = 12;
    cfg.read_wait = 3;
    cfg.busy_timeout = 1000;
    cfg.pulse_limit = 16'h0202;
    return cfg;
  endfunction

  function automatic bit [31:0] flash_step(int op, int pattern = 0, int range = 0, bit down = 0,
                                           bit verify = 0, int target = 0, int count = 0,
                                           bit blank = 0);
    return cmb_ref_flash_pkg::step_word(op, pattern, range, down, verify, target, count, blank);
  endfunction

  // Register traffic
  task automatic flash_write_config(flash_config cfg);
    bit [15:0] addrs [$];
    bit [31:0] values[$];
    cfg.writes(addrs, values);
    foreach (addrs[k]) write_reg(addrs[k], values[k]);
  endtask

  task automatic flash_start(bit [4:0] request, bit parallel);
    cmb_tb_flash_pkg::clear_pin_events();
    cmb_tb_pkg::clear_pin_log();
    write_reg(SCHED_CTRL, {19'b0, request, 5'b0, parallel, 2'b01});
    flash_start_cycle = longint'(cmb_tb_pkg::cycle);
  endtask

  task automatic flash_wait_done(output bit [31:0] status);
    int polls = 0;
    cmb_tb_top.wait_cycles(32);
    while (!cmb_tb_top.bist_done && polls < 200000) begin
      cmb_tb_top.wait_cycles(128);
      polls++;
    end
    read_reg(SCHED_STATUS, status);
    if (!status[1]) fail_case("flash run end", "done", "still running");
  endtask

  task automatic flash_wait_event(int bank, cmb_tb_flash_pkg::flash_event_e kind, int count,
                                  int limit);
    int seen = 0;
    int waited = 0;
    while (waited < limit) begin
      seen = 0;
      foreach (cmb_tb_flash_pkg::pin_events[bank][k])
      if (cmb_tb_flash_pkg::pin_events[bank][k].kind == kind) seen++;
      if (seen >= count) return;
      cmb_tb_top.wait_cycles(1);
      waited++;
    end
    fail_case($sformatf("flash bank %0d pin event %0d", bank, kind), "seen", "never");
  endtask

  function automatic longint flash_event_cycle(int bank, cmb_tb_flash_pkg::flash_event_e kind,
                                               int nth);
    int seen = 0;
    foreach (cmb_tb_flash_pkg::pin_events[bank][k]) begin
      if (cmb_tb_flash_pkg::pin_events[bank][k].kind != kind) continue;
      if (seen == nth) return cmb_tb_flash_pkg::pin_events[bank][k].cycle;
      seen++;
    end
    return -1;
  endfunction

  // Model cycle 0 sits two cycles previous the first fl_test rise
  function automatic longint flash_offset();
    longint first = -1;
    for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++) begin
      longint rise = flash_event_cycle(b, cmb_tb_flash_pkg::EVENT_TEST_RISE, 0);
      if (rise >= 0 && (first < 0 || rise < first)) first = rise;
    end
    return first < 0 ? -1 : first - 2;
  endfunction

  // Pins, flash registers and the scheduler's view against the model
  task automatic flash_check(string what, flash_run_model model, bit [31:0] status);
    bit [15:0] addrs[$];
    bit [31:0] values[$];
    longint offset = flash_offset();
    int result = model.result;
    bit passed = result == cmb_ref_flash_pkg::RESULT_PASS;

    $display("flash %s: model result %0d, %0d failures, done at %0d, offset %0d", what, result,
             model.failures.size(), model.done_cycle, offset);
    for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++) begin
      string mismatch = model.compare_events(b, cmb_tb_flash_pkg::pin_events[b], offset);
      if (mismatch != "") fail_case($sformatf("flash %s pins", what), "model stream", mismatch);
    end

    model.results(addrs, values);
    foreach (addrs[k]) begin
      bit [31:0] data;
      read_reg(addrs[k], data);
      check($sformatf("flash %s register 0x%04h", what, addrs[k]), data, values[k]);
    end

    check($sformatf("flash %s SCHED_STATUS.done", what), status[1], 1);
    check($sformatf("flash %s SCHED_STATUS.fail", what), status[2], !passed);
    check($sformatf("flash %s bist_fail", what), cmb_tb_top.bist_fail, !passed);
    check($sformatf("flash %s ctrl_fail", what), status[16+FLASH_CONTROLLER], !passed);
    check(
        $sformatf("flash %s ctrl_error", what), status[24+FLASH_CONTROLLER],
        result == cmb_ref_flash_pkg::RESULT_TIMEOUT || result == cmb_ref_flash_pkg::RESULT_ABORTED);
  endtask

  // One flash run started alone, waited for, modelled and checked
  task automatic flash_run(string what, flash_config cfg, output flash_run_model model);
    bit [31:0] status;
    flash_show_timing();
    model = new(cfg);
    flash_write_config(cfg);
    flash_start(5'h10, 1);
    flash_wait_done(status);
    model.run();
    flash_check(what, model, status);
  endtask

  // Expected failures, checked on the model previous the model is held against the design
  function automatic void flash_expect_failure(string what, flash_run_model model, int index,
                                               int bank, int kind, int addr);
    if (index >= model.failures.size()) begin
      fail_case($sformatf("model %s failure %0d", what, index), "present", "missing");
      return;
    end
    if (model.failures[index].bank != bank || model.failures[index].kind != kind
        || model.failures[index].addr != addr)
      fail_case($sformatf("model %s failure %0d", what, index), $sformatf(
                "bank %0d kind %0d 0x%04h", bank, kind, addr), $sformatf(
                "bank %0d kind %0d 0x%04h",
                model.failures[index].bank,
                model.failures[index].kind,
                model.failures[index].addr
                ));
  endfunction

  // Pulse widths and pauses at the pins
  // The longest pause runs alone, because 2^24 - 1 cycles of the whole chip
  // take the simulator most of an hour
  task automatic test_flash_pulse_widths(bit longest_pause);
    int program_pulses[3] = '{1, 2, 37};
    int erase_pulses[3] = '{1, 2, 1000};
    int pauses[3] = '{1, 2, 1000};
    string measured = "";
    flash_set_both(flash_timing(3, 2, 2, 4, 1, 1));
    if (longest_pause) pauses[0] = PAUSE_MAX;
    for (int r = 0; r < (longest_pause ? 1 : 3); r++) begin
      flash_config cfg = flash_short_config(3'b011);
      flash_run_model model;
      int widths[2][$];
      int last_command = -1;
      longint reads[$];
      longint pause;
      cfg.prog_pulse = program_pulses[r];
      cfg.erase_pulse = erase_pulses[r];
      cfg.pause = pauses[r];
      cfg.range[0] = cmb_ref_flash_pkg::range_word(0, 1);
      cfg.range[1] = cmb_ref_flash_pkg::range_word(0, 0);
      cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_ERASE);
      cfg.steps[1] = flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_CHECKER);
      cfg.steps[2] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_CHECKER, 1);
      cfg.steps[3] = flash_step(cmb_ref_flash_pkg::OP_PAUSE);
      cfg.steps[4] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_CHECKER, 1);
      flash_run($sformatf("pulse run %0d", r), cfg, model);

      // Widths from the pins of bank 0, by the command that armed each pulse
      foreach (cmb_tb_flash_pkg::pin_events[0][k]) begin
        flash_event_t e = cmb_tb_flash_pkg::pin_events[0][k];
        if (e.kind == cmb_tb_flash_pkg::EVENT_COMMAND) begin
          last_command = e.command;
          if (e.command == cmb_tb_flash_pkg::CMD_READ) reads.push_back(e.cycle);
        end
        if (e.kind == cmb_tb_flash_pkg::EVENT_PULSE_FALL && k > 0)
          widths[last_command==cmb_tb_flash_pkg::CMD_ERASE].push_back(
              int'(e.cycle - cmb_tb_flash_pkg::pin_events[0][k-1].cycle));
      end
      check($sformatf("program pulses of run %0d", r), widths[0].size(), 2);
      check($sformatf("erase pulses of run %0d", r), widths[1].size(), 1);
      check($sformatf("reads of run %0d", r), reads.size(), 2);
      foreach (widths[0][k])
      check($sformatf("program pulse width, run %0d", r), widths[0][k], cfg.prog_pulse);
      foreach (widths[1][k])
      check($sformatf("erase pulse width, run %0d", r), widths[1][k], cfg.erase_pulse);

      // READ, then RW + 3 to the next earliest action, one cycle for each step
      // entry, one for the PAUSE itself and FL_PAUSE
      pause = reads.size() == 2 ? reads[1] - reads[0] - cfg.read_wait - 6 : -1;
      check($sformatf("pause at the pins, run %0d", r), pause, cfg.pause);
      measured = {
        measured,
        $sformatf(
            " | program %0d erase %0d pause %0d",
            widths[0].size() > 0 ? widths[0][0] : -1,
            widths[1].size() > 0 ? widths[1][0] : -1,
            pause
        )
      };
    end
    $display("RESULT flash pulse%s (cycles at the pins, bank 0)", measured);
  endtask

  function automatic string flash_event_short(flash_event_t e, longint base);
    string name;
    case (e.kind)
      cmb_tb_flash_pkg::EVENT_TEST_RISE:  name = "fl_test rise";
      cmb_tb_flash_pkg::EVENT_TEST_FALL:  name = "fl_test fall";
      cmb_tb_flash_pkg::EVENT_PULSE_RISE: name = "pulse rise";
      cmb_tb_flash_pkg::EVENT_PULSE_FALL: name = "pulse fall";
      default: begin
        if (e.command == cmb_tb_flash_pkg::CMD_READ) name = "READ";
        else if (e.command == cmb_tb_flash_pkg::CMD_PROGRAM) name = "PROGRAM";
        else name = "ERASE_SECTOR";
        name = {name, $sformatf(" 0x%04h", e.addr)};
      end
    endcase
    return $sformatf("%s at %0d", name, e.cycle - base);
  endfunction

  // The two timing examples of the specification
  function automatic flash_config flash_example_setup(bit erase, ref longint table_cycles[$],
                                                      ref string table_events[$]);
    flash_config cfg = flash_short_config(3'b001);
    flash_fresh_banks();
    cfg.read_wait   = 2;
    cfg.pulse_limit = 16'h1008;
    if (!erase) begin
      cmb_tb_flash_pkg::set_timing(0, flash_timing(2, 1, 0, 3, 4, 6));
      cmb_tb_flash_pkg::banks[0].add_fault(cmb_tb_flash_pkg::FAULT_SLOW_PROGRAM, 16'h0040, 0, 2);
      cfg.prog_pulse = 4;
      cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0040, 16'h0041);
      cfg.steps[0] =
          flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_ZEROS, 0, 0, 1);
      table_cycles = '{0, 5, 9, 16, 21, 26, 30, 37, 42};
      table_events = '{
          "PROGRAM 0x0040",
          "pulse rise",
          "pulse fall",
          "READ 0x0040",
          "PROGRAM 0x0040",
          "pulse rise",
          "pulse fall",
          "READ 0x0040",
          "PROGRAM 0x0041"
      };
    end else begin
      cmb_tb_flash_pkg::set_timing(0, flash_timing(2, 2, 2, 1, 4, 6));
      cmb_tb_flash_pkg::banks[0].add_fault(cmb_tb_flash_pkg::FAULT_OVER_PROGRAM, 16'h0A03, 0, 2);
      cmb_tb_flash_pkg::banks[0].poke(16'h0A03, '0);
      cfg.erase_pulse = 6;
      cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0A00, 16'h0A00);
      cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_ERASE, 0, 0, 0, 1);
      table_cycles = '{0, 7, 13, 19, 24, 29, 34, 39, 46, 52, 58, 63};
      table_events = '{
          "ERASE_SECTOR 0x0a00",
          "pulse rise",
          "pulse fall",
          "READ 0x0a00",
          "READ 0x0a01",
          "READ 0x0a02",
          "READ 0x0a03",
          "ERASE_SECTOR 0x0a00",
          "pulse rise",
          "pulse fall",
          "READ 0x0a03",
          "READ 0x0a04"
      };
    end
    cmb_tb_flash_pkg::set_timing(1, cmb_tb_flash_pkg::default_timing());
    return cfg;
  endfunction

  // An example table, relative to the first command
  function automatic void flash_table_check(string source, flash_event_t events[$],
                                            longint table_cycles[$], string table_events[$]);
    longint c = -1;
    int first = 0;
    foreach (events[n]) begin
      if (events[n].kind == cmb_tb_flash_pkg::EVENT_COMMAND) begin
        c = events[n].cycle;
        first = n;
        break;
      end
    end
    foreach (table_cycles[row]) begin
      string seen = first + row < events.size() ? flash_event_short(
          events[first+row], c
      ) : "nothing";
      string expected = $sformatf("%s at %0d", table_events[row], table_cycles[row]);
      if (seen != expected) fail_case($sformatf("%s example row %0d", source, row), expected, seen);
    end
  endfunction

  task automatic test_flash_example(bit erase);
    flash_config cfg;
    flash_run_model model;
    longint table_cycles[$];
    string table_events[$];
    cfg = flash_example_setup(erase, table_cycles, table_events);
    flash_run(erase ? string'("erase verify example") : string'("program verify example"), cfg,
              model);
    flash_table_check("model", model.engines[0].events, table_cycles, table_events);
    flash_table_check("pins", cmb_tb_flash_pkg::pin_events[0], table_cycles, table_events);
    check("example model result", model.result, cmb_ref_flash_pkg::RESULT_PASS);
  endtask

  // Endurance loop on both banks with different busy timing
  task automatic test_flash_endurance();
    flash_config cfg = flash_short_config(3'b011);
    flash_run_model model;
    int loops = 3;
    flash_fresh_banks();
    cmb_tb_flash_pkg::set_timing(0, flash_timing(3, 2, 2, 4, 4, 10));
    cmb_tb_flash_pkg::set_timing(1, flash_timing(2, 1, 0, 2, 4, 10));
    cfg.range[0] = cmb_ref_flash_pkg::range_word(0, 7);
    cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_ERASE, 0, 0, 0, 1);
    cfg.steps[1] =
        flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_ZEROS, 0, 0, 1);
    cfg.steps[2] = flash_step(cmb_ref_flash_pkg::OP_LOOP, 0, 0, 0, 0, 0, loops);
    flash_run("endurance", cfg, model);
    for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++) begin
      check($sformatf("model endurance bank %0d", b), model.engines[b].endurance, loops + 1);
      check($sformatf("model program pulses bank %0d", b), model.engines[b].prog_pulses,
            8 * (loops + 1));
      check($sformatf("model erase pulses bank %0d", b), model.engines[b].erase_pulses, loops + 1);
    end
    $display(
        "RESULT flash endurance %0d loops, %0d program and %0d erase pulses a bank, done at %0d",
        loops, model.engines[0].prog_pulses, model.engines[0].erase_pulses, model.done_cycle);
  endtask

  // Each fault of the bank model under the program that targets it
  function automatic flash_config flash_fault_case(int index, output string name, output int kind,
                                                   output int addr, output int count);
    flash_config cfg = flash_short_config(3'(1 << (index % 2)));
    int bank = index % 2;
    cmb_tb_flash_pkg::flash_cells cells = cmb_tb_flash_pkg::banks[bank];
    bit [31:0] erase = flash_step(cmb_ref_flash_pkg::OP_ERASE);
    bit [31:0] erase_verify = flash_step(cmb_ref_flash_pkg::OP_ERASE, 0, 0, 0, 1);
    bit [31:0] program_zeros = flash_step(
        cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_ZEROS, 0, 0, 1
    );
    count = 1;
    case (index)
      0: begin
        name = "stuck-at-0";
        cells.add_fault(cmb_tb_flash_pkg::FAULT_STUCK_AT_0, 16'h0203, 5);
        cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0200, 16'h0203);
        cfg.steps[0] = erase_verify;
        kind = cmb_ref_flash_pkg::KIND_ERASE_VERIFY;
        addr = 16'h0203;
      end
      1: begin
        name = "stuck-at-1";
        cells.add_fault(cmb_tb_flash_pkg::FAULT_STUCK_AT_1, 16'h0011, 63);
        cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0010, 16'h0011);
        cfg.steps[0] = erase;
        cfg.steps[1] = program_zeros;
        kind = cmb_ref_flash_pkg::KIND_PROGRAM_VERIFY;
        addr = 16'h0011;
      end
      2: begin
        name = "slow program";
        cells.add_fault(cmb_tb_flash_pkg::FAULT_SLOW_PROGRAM, 16'h0020, 7, 3);
        cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0020, 16'h0021);
        cfg.steps[0] = program_zeros;
        kind = cmb_ref_flash_pkg::KIND_PROGRAM_VERIFY;
        addr = 16'h0020;
      end
      3: begin
        name = "word-line program disturb";
        cells.add_fault(cmb_tb_flash_pkg::FAULT_WORD_LINE_PROGRAM, 16'h0001, 3);
        cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0000, 16'h0007);
        cfg.range[1] = cmb_ref_flash_pkg::range_word(16'h0200, 16'h0200);
        cfg.steps[0] = erase;
        cfg.steps[1] =
            flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_ONES, 1);
        cfg.steps[2] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES);
        kind = cmb_ref_flash_pkg::KIND_READ;
        addr = 16'h0001;
      end
      4: begin
        name = "bit-line program disturb";
        cells.add_fault(cmb_tb_flash_pkg::FAULT_BIT_LINE_PROGRAM, 16'h0008, 2);
        cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0008, 16'h0008);
        cfg.range[1] = cmb_ref_flash_pkg::range_word(16'h0000, 16'h0000);
        cfg.steps[0] = erase;
        cfg.steps[1] = flash_step(cmb_ref_flash_pkg::OP_PROGRAM,
                                  cmb_ref_flash_pkg::PATTERN_INVERSE_CHECKER, 1, 0, 1);
        cfg.steps[2] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES);
        kind = cmb_ref_flash_pkg::KIND_READ;
        addr = 16'h0008;
      end
      5, 6: begin
        bit word_line = index == 5;
        name = word_line ? string'("word-line erase disturb") : string'("bit-line erase disturb");
        addr = word_line ? 16'h0205 : 16'h0403;
        cells.add_fault(
            word_line ? cmb_tb_flash_pkg::FAULT_WORD_LINE_ERASE
                                  : cmb_tb_flash_pkg::FAULT_BIT_LINE_ERASE,
            addr, word_line ? 9 : 0);
        cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0000, 16'h0000);
        cfg.range[1] = cmb_ref_flash_pkg::range_word(addr & 16'hFFF8, addr | 7);
        cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_ERASE, 0, 1);
        cfg.steps[1] =
            flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_ZEROS, 1, 0, 1);
        cfg.steps[2] = erase;
        cfg.steps[3] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ZEROS, 1);
        kind = cmb_ref_flash_pkg::KIND_READ;
      end
      7: begin
        name = "over-erase";
        cells.add_fault(cmb_tb_flash_pkg::FAULT_OVER_ERASE, 16'h0038, 4);
        cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0030, 16'h0038);
        cfg.steps[0] = erase;
        cfg.steps[1] = program_zeros;
        kind = cmb_ref_flash_pkg::KIND_PROGRAM_VERIFY;
        addr = 16'h0030;
      end
      8: begin
        name = "over-program";
        cells.add_fault(cmb_tb_flash_pkg::FAULT_OVER_PROGRAM, 16'h0600, 1, 3);
        cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0600, 16'h0600);
        cfg.steps[0] = erase_verify;
        cfg.steps[1] = program_zeros;
        cfg.steps[2] = erase_verify;
        kind = cmb_ref_flash_pkg::KIND_ERASE_VERIFY;
        addr = 16'h0600;
      end
      10: begin
        // Word 0x0012 programs bit 1 while 0x0013 is still erased, and the
        // checkerboard leaves that bit at 1 in 0x0013
        name = "source-line program disturb";
        cells.add_fault(cmb_tb_flash_pkg::FAULT_SOURCE_LINE_PROGRAM, 16'h0013, 1);
        cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0010, 16'h001F);
        cfg.steps[0] = erase;
        cfg.steps[1] = flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_CHECKER);
        cfg.steps[2] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_CHECKER);
        kind = cmb_ref_flash_pkg::KIND_READ;
        addr = 16'h0013;
      end
      default: begin
        // Five stuck bits over both banks, two of them compared in the same cycle
        name = "log overflow";
        cfg.ctrl = 3'b011;
        cfg.pulse_limit = 16'h0201;
        cmb_tb_flash_pkg::banks[0].add_fault(cmb_tb_flash_pkg::FAULT_STUCK_AT_1, 16'h0101, 0);
        cmb_tb_flash_pkg::banks[0].add_fault(cmb_tb_flash_pkg::FAULT_STUCK_AT_1, 16'h0103, 1);
        cmb_tb_flash_pkg::banks[1].add_fault(cmb_tb_flash_pkg::FAULT_STUCK_AT_1, 16'h0101, 2);
        cmb_tb_flash_pkg::banks[1].add_fault(cmb_tb_flash_pkg::FAULT_STUCK_AT_1, 16'h0102, 3);
        cmb_tb_flash_pkg::banks[1].add_fault(cmb_tb_flash_pkg::FAULT_STUCK_AT_1, 16'h0104, 4);
        cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0100, 16'h0107);
        cfg.steps[0] = program_zeros;
        kind = cmb_ref_flash_pkg::KIND_PROGRAM_VERIFY;
        addr = 16'h0101;
        count = 5;
      end
    endcase
    return cfg;
  endfunction

  function automatic void flash_fault_expect(int index, string name, flash_run_model model,
                                             int kind, int addr, int count);
    check($sformatf("model %s failure count", name), model.failures.size(), count);
    check($sformatf("model %s result", name), model.result, cmb_ref_flash_pkg::RESULT_FAIL);
    flash_expect_failure(name, model, 0, index != 9 ? index % 2 : 0, kind, addr);
    if (index == 9) begin
      flash_expect_failure(name, model, 1, 1, kind, 16'h0101);
      flash_expect_failure(name, model, 2, 1, kind, 16'h0102);
      flash_expect_failure(name, model, 3, 0, kind, 16'h0103);
    end
  endfunction

  task automatic test_flash_faults();
    flash_set_both(flash_timing(3, 2, 2, 4, 4, 10));
    for (int index = 0; index < FLASH_FAULT_CASES; index++) begin
      flash_config cfg;
      flash_run_model model;
      string name;
      int kind;
      int addr;
      int count;
      flash_fresh_banks();
      cfg = flash_fault_case(index, name, kind, addr, count);
      $display("flash fault case %0d: %s", index, name);
      flash_run(name, cfg, model);
      flash_fault_expect(index, name, model, kind, addr, count);
    end
  endtask

  // Abort in mid-pulse, then in the busy wait after a pulse
  task automatic test_flash_abort();
    flash_set_both(flash_timing(3, 2, 2, 1, 4, 1000));
    for (int run = 0; run < 2; run++) begin
      flash_config cfg = flash_short_config(3'b011);
      flash_run_model model;
      bit [31:0] status;
      longint offset;
      longint abort_done;
      longint fall;
      flash_fresh_banks();
      cmb_tb_flash_pkg::banks[0].poke(16'h0000, '0);
      if (run == 1) flash_set_both(flash_timing(3, 2, 2, 3000, 4, 10));
      cfg.erase_pulse = run == 0 ? 4000 : 20;
      cfg.busy_timeout = 10000;
      cfg.range[0] = cmb_ref_flash_pkg::range_word(0, 7);
      cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_ERASE, 0, 0, 0, 1);
      flash_show_timing();
      model = new(cfg);
      flash_write_config(cfg);
      flash_start(5'h10, 1);
      flash_wait_event(
          0, run == 0 ? cmb_tb_flash_pkg::EVENT_PULSE_RISE : cmb_tb_flash_pkg::EVENT_PULSE_FALL, 1,
          20000);
      cmb_tb_top.wait_cycles(500);
      write_reg(SCHED_CTRL, 32'h0000_0002);
      abort_done = longint'(cmb_tb_pkg::cycle);
      flash_wait_done(status);
      cmb_tb_top.wait_cycles(200);
      offset = flash_offset();
      if (run == 0) begin
        // The cut pulse tells when the controller saw the abort
        fall = flash_event_cycle(0, cmb_tb_flash_pkg::EVENT_PULSE_FALL, 0);
        model.abort_at = fall - 2 - offset;
        check_true("pulse cut within 16 cycles of the abort write",
                   fall >= abort_done - 8 && fall <= abort_done + 16);
      end else begin
        model.abort_at = abort_done - offset;
      end
      model.run();
      $display("flash abort run %0d: abort seen at model cycle %0d, release at %0d", run,
               model.abort_at, model.engines[0].release_cycle);
      flash_check(
          run == 0 ? string'("abort in the erase pulse") : string'("abort in the busy wait"), model,
          status);
      check("model result after abort", model.result, cmb_ref_flash_pkg::RESULT_ABORTED);
      check("aborted erase left word 0 programmed", cmb_tb_flash_pkg::banks[0].read(0),
            run == 0 ? 64'h0 : 64'hFFFF_FFFF_FFFF_FFFF);
    end
  endtask

  // A bank held busy past FL_BUSY_TIMEOUT, alone and beside a running bank
  task automatic test_flash_timeout();
    for (int run = 0; run < 2; run++) begin
      flash_config cfg = flash_short_config(run == 0 ? 3'b001 : 3'b011);
      flash_run_model model;
      bit [31:0] status;
      longint offset;
      longint free_at;
      flash_fresh_banks();
      flash_set_both(flash_timing(3, 2, 2, 4, 4, 10));
      cmb_tb_flash_pkg::stuck_until[0] = 64'sh1000_0000_0000;
      cfg.busy_timeout = 100;
      cfg.pause = 1000;
      cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_PAUSE);
      flash_show_timing();
      model = new(cfg);
      flash_write_config(cfg);
      flash_start(5'h10, 1);
      flash_wait_done(status);
      check("fl_test[0] still high at done", cmb_tb_top.fl_test[0], 1);
      check("bist_done after the timeout", cmb_tb_top.bist_done, 1);
      check("bist_fail after the timeout", cmb_tb_top.bist_fail, 1);

      // Busy falls later, and the bank lets go three cycles after it sees that
      cmb_tb_top.wait_cycles(50);
      free_at = longint'(cmb_tb_pkg::cycle) + 20;
      cmb_tb_flash_pkg::stuck_until[0] = free_at;
      cmb_tb_top.wait_cycles(100);
      offset = flash_offset();
      model.stuck[0].push_back('{-16, free_at - 1 - offset});
      model.run();
      flash_check(
          run == 0 ? string'("timeout, one bank") : string'("timeout beside a running bank"), model,
          status);
      check("model result", model.result, cmb_ref_flash_pkg::RESULT_TIMEOUT);
      check("model timeout cycle", model.engines[0].timeout_at, 102);
    end
  endtask

  // Abort around the cycle of a busy timeout
  localparam int HOLD_TIMEOUT = 40;
  localparam int HOLD_EXTRA = 30;
  localparam int HOLD_READS = 16;
  localparam bit [31:0] HOLD_ABORT = 32'h0000_0002;

  longint flash_ctrl_setups[$];

  always @(posedge cmb_tb_top.clk)
    if (cmb_tb_top.psel === 1'b1 && cmb_tb_top.penable !== 1'b1 && cmb_tb_top.pwrite === 1'b1
        && cmb_tb_top.paddr == SCHED_CTRL)
      flash_ctrl_setups.push_back(longint'(cmb_tb_pkg::cycle));

  // ERASE of sector 0, then READ all ones over words 0 to 15, on both banks.
  // Word 2 has a stuck-at-0 bit, so a bank that reaches it logs one failure.
  // The held bank stays busy for HOLD_EXTRA cycles past its timeout after
  // the erase pulse, so it times out in step 0 and lets go soon after done.
  // A held of -1 holds neither bank.
  function automatic flash_config flash_hold_setup(int held, bit series);
    flash_config cfg = flash_short_config({series, 2'b11});
    flash_timing_t t = flash_timing(3, 2, 2, 4, 4, 10);
    flash_fresh_banks();
    for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++) begin
      cmb_tb_flash_pkg::set_timing(b, t);
      cmb_tb_flash_pkg::banks[b].add_fault(cmb_tb_flash_pkg::FAULT_STUCK_AT_0, 2, 7);
    end
    t.recovery = HOLD_TIMEOUT + HOLD_EXTRA;
    if (held >= 0) cmb_tb_flash_pkg::set_timing(held, t);
    cfg.busy_timeout = HOLD_TIMEOUT;
    cfg.range[0] = cmb_ref_flash_pkg::range_word(0, HOLD_READS - 1);
    cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_ERASE);
    cfg.steps[1] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES);
    return cfg;
  endfunction

  // Erase pulse rise of an idle bank whose segment starts at start: step 0
  // issues its command at start + 4, and rule 2 waits out the setup busy
  function automatic longint flash_hold_pulse(longint start, flash_timing_t t);
    longint command = start + 4;
    longint low = t.busy_latency + t.setup > 2 ? command + t.busy_latency + t.setup : command + 2;
    return low + 3;
  endfunction

  // Release of a bank that runs the whole program (rules 3, 1 and 4)
  function automatic longint flash_hold_release(longint start, flash_timing_t t, flash_config cfg);
    longint fall = flash_hold_pulse(start, t) + cfg.erase_pulse;
    longint low = fall + t.busy_latency + t.recovery > fall + 2 ?
        fall + t.busy_latency + t.recovery : fall + 2;
    return low + 3 + 1 + HOLD_READS * (cfg.read_wait + 3) + 1;
  endfunction

  // Timeout cycle k0 + T of the held bank, with k0 = p + P + 2
  function automatic longint flash_hold_timeout(int held, bit series, flash_config cfg);
    longint start = 2;
    if (series && held == 1)
      start = flash_hold_release(2, cmb_tb_flash_pkg::timing[0], cfg);
    return flash_hold_pulse(start, cmb_tb_flash_pkg::timing[held]) + cfg.erase_pulse + 2
        + cfg.busy_timeout;
  endfunction

  // What the run details give for an abort at timeout + offset. The other
  // bank of a parallel run is reading then, so it is released at the
  // earlier of the two aborts + 2. A bank alone finishes at timeout + 1,
  // and an abort in that cycle is too late.
  function automatic void flash_hold_expect(string what, flash_run_model model, int held,
                                            bit series, int offset, longint timeout);
    int other = 1 - held;
    bit alone = series;
    bit [31:0] held_status = {24'b0, 4'd0, 1'b1, offset <= 0, 1'b1, 1'b0};
    bit [31:0] other_status;
    longint done = alone || offset < 0 ? timeout + 1 : timeout + 2;
    if (!series) other_status = {24'b0, 4'd1, 1'b1, 1'b1, 1'b0, 1'b1};
    else if (held == 0) other_status = 0;
    else other_status = {24'b0, 4'd2, 1'b1, 1'b0, 1'b0, 1'b1};

    check({what, ": model timeout cycle"}, model.engines[held].timeout_at, timeout);
    check({what, ": model held bank status"}, model.engines[held].status_word(), held_status);
    check({what, ": model other bank status"}, model.engines[other].status_word(), other_status);
    check({what, ": model done cycle"}, model.done_cycle, done);
    check({what, ": model result"}, model.result,
          alone && offset > 0 ? cmb_ref_flash_pkg::RESULT_TIMEOUT : cmb_ref_flash_pkg::RESULT_ABORTED);
    check({what, ": model failures"}, model.failures.size(), series && held == 0 ? 0 : 1);
    if (model.failures.size() != 0)
      flash_expect_failure(what, model, 0, other, cmb_ref_flash_pkg::KIND_READ, 2);
  endfunction

  // Scheduler ends against its model. The flash controller's D is S plus
  // FL_CYCLE, with and without the abort.
  task automatic flash_hold_sched(string what, flash_run_model baseline, flash_run_model model,
                                  longint start_write, longint abort_write, bit [31:0] status);
    cmb_ref_sched_pkg::sched_model sched = new();
    longint start = start_write + cmb_ref_sched_pkg::FIRST_DECISION + 1;
    sched.parallel = 1;
    sched.request = 5'h10;
    sched.demand[FLASH_CONTROLLER] = model.cfg.ctrl[2] ? 1 : 2;
    sched.end_fail[FLASH_CONTROLLER] = baseline.result != cmb_ref_flash_pkg::RESULT_PASS;
    sched.end_error[FLASH_CONTROLLER] = baseline.result == cmb_ref_flash_pkg::RESULT_TIMEOUT;
    sched.abort_fail[FLASH_CONTROLLER] = 1;
    sched.run_length[FLASH_CONTROLLER] = baseline.done_cycle;
    sched.abort_length[FLASH_CONTROLLER] = start + model.done_cycle - abort_write;
    sched.start_write = start_write;
    sched.abort_write = abort_write;
    sched.plan();
    $display("scheduler %s: %s", what, sched.text());
    check({what, ": SCHED_STATUS"}, status & 32'hFFFF_FFCF, sched.status_word());
    check({what, ": bist_done rise after W"}, cmb_tb_top.u_power.done_rise - start_write,
          sched.run_end - start_write);
    check({what, ": bist_busy fall after W"}, cmb_tb_top.u_power.busy_fall - start_write,
          sched.run_end - start_write);
  endtask

  // The abort goes through APB only. A TAP access reaches the register port
  // through the clock-crossing handshake, whose latency in clk cycles the
  // specification leaves open and which drifts with the TCK phase, so a TAP
  // scan cannot be aimed at one clk cycle without measuring it first.
  task automatic flash_hold_run(int held, bit series, int offset);
    string when = offset < 0 ? "one cycle before" : offset > 0 ? "one cycle after" : "in";
    string what = $sformatf("%s, bank %0d held, abort %s the timeout",
                            series ? "series" : "parallel", held, when);
    flash_config cfg = flash_hold_setup(held, series);
    longint timeout = flash_hold_timeout(held, series, cfg);
    flash_run_model baseline;
    flash_run_model model;

    // Models first, with and without the abort
    flash_show_timing();
    baseline = new(cfg);
    baseline.run();
    check({what, ": model timeout cycle without abort"}, baseline.engines[held].timeout_at, timeout);
    model = new(cfg);
    model.abort_at = timeout + offset;
    model.run();
    flash_hold_expect(what, model, held, series, offset, timeout);
    $display("flash %s: timeout at %0d", what, timeout);
    flash_abort_drive(what, cfg, baseline, model);
  endtask

  // A start write, then the abort set up so that the controller sees it in
  // model.abort_at: A = W + 6 + gap at the register port, S = W + 4 and
  // a = A + 1 - S
  task automatic flash_abort_drive(string what, flash_config cfg, flash_run_model baseline,
                                   flash_run_model model, int held = -1);
    cmb_ref_sched_pkg::weight_table_t ones;
    bit [31:0] status;
    bit error;
    bit abort_error;
    longint start_write;
    longint abort_write;
    longint free_at;
    int waited = 0;

    foreach (ones[i]) ones[i] = 8'd1;
    flash_write_config(cfg);
    cmb_tb_flash_pkg::clear_pin_events();
    cmb_tb_pkg::clear_pin_log();
    flash_ctrl_setups.delete();
    power_open(what, ones, 16'hFFFF);
    cmb_tb_top.u_apb.write_pair(SCHED_CTRL, 32'h0000_1005, SCHED_CTRL, HOLD_ABORT,
                                int'(model.abort_at) - 3, error, abort_error);
    check({what, ": start write, error"}, error, 0);
    check({what, ": abort write, error"}, abort_error, 0);

    // Done, then the release of a held bank
    while (cmb_tb_top.u_power.done_rise < 0 && waited < 20000) begin
      cmb_tb_top.wait_cycles(4);
      waited += 4;
    end
    free_at = longint'(cmb_tb_pkg::cycle) + 20;
    if (held >= 0) cmb_tb_flash_pkg::stuck_until[held] = free_at;
    while (cmb_tb_top.fl_test !== 2'b00 && waited < 20000) begin
      cmb_tb_top.wait_cycles(4);
      waited += 4;
    end
    cmb_tb_top.wait_cycles(8);
    cmb_tb_top.u_power.close();
    check({what, ": fl_test low again"}, cmb_tb_top.fl_test, 0);

    // The held bank's busy now has an end, and the model its release
    if (held >= 0) begin
      model.stuck[held].delete();
      model.stuck[held].push_back('{-1000, free_at - 1 - flash_offset()});
      model.run();
    end
    if (flash_ctrl_setups.size() != 2) begin
      fail_case({what, ": SCHED_CTRL setup phases"}, "2", $sformatf("%0d", flash_ctrl_setups.size()));
      return;
    end
    start_write = flash_ctrl_setups[0] + 2;
    abort_write = flash_ctrl_setups[1] + 2;
    check({what, ": abort at the register port, cycles after W"}, abort_write - start_write,
          model.abort_at + 3);
    check({what, ": flash cycle 0 at W + 4"}, flash_offset(), start_write + 4);
    $display("flash %s: abort seen at %0d, W %0d, A %0d", what, model.abort_at, start_write,
             abort_write);

    read_reg(SCHED_STATUS, status);
    flash_check(what, model, status);
    flash_hold_sched(what, baseline, model, start_write, abort_write, status);
  endtask

  task automatic test_flash_abort_at_timeout();
    for (int series = 0; series < 2; series++)
      for (int held = 0; held < cmb_tb_flash_pkg::BANKS; held++)
        for (int offset = -1; offset <= 1; offset++) flash_hold_run(held, series, offset);
  endtask

  // Series run with no bank held, aborted around the cycle R0 in which bank 0
  // is released and bank 1 starts. An abort in R0 - 1 no longer reaches bank
  // 0, but bank 1 has not started then, so it never starts. From R0 on bank 1
  // is in the first busy wait of its segment and is released at R0 + 3.
  task automatic flash_handoff_run(int offset);
    string when = offset < 0 ? "one cycle before" : offset > 0 ? "one cycle after" : "in";
    string what = $sformatf("series, abort %s the start of bank 1", when);
    flash_config cfg = flash_hold_setup(-1, 1);
    longint handoff = flash_hold_release(2, cmb_tb_flash_pkg::timing[0], cfg);
    bit [31:0] bank1_status = offset < 0 ? 32'h0 : 32'h0000_000C;
    flash_run_model baseline;
    flash_run_model model;

    flash_show_timing();
    baseline = new(cfg);
    baseline.run();
    check({what, ": model release of bank 0 without abort"}, baseline.engines[0].release_cycle,
          handoff);
    model = new(cfg);
    model.abort_at = handoff + offset;
    model.run();
    check({what, ": model bank 0 status"}, model.engines[0].status_word(), 32'h0000_0029);
    check({what, ": model bank 1 status"}, model.engines[1].status_word(), bank1_status);
    check({what, ": model done cycle"}, model.done_cycle, offset < 0 ? handoff : handoff + 3);
    check({what, ": model result"}, model.result, cmb_ref_flash_pkg::RESULT_ABORTED);
    check({what, ": model failures"}, model.failures.size(), 1);
    $display("flash %s: bank 1 starts at %0d", what, handoff);
    flash_abort_drive(what, cfg, baseline, model);
  endtask

  task automatic test_flash_abort_at_handoff();
    for (int offset = -1; offset <= 1; offset++) flash_handoff_run(offset);
  endtask

  // The same hand-over with bank 1 still held after a timeout of the run
  // before. Bank 1 then starts in R0 with fl_test already high. An abort in
  // R0 - 1 must leave it in its hold with no command, no flag and no part in
  // done, so the run ends at R0. From R0 on the abort finds bank 1 in its
  // first busy wait, which times out at R0 + T while busy is still stuck.
  localparam longint HELD_FOREVER = 64'sh1000_0000_0000;

  // Earlier run: bank 1 alone times out on its first busy wait and stays held
  task automatic flash_hold_bank1(string what);
    flash_config earlier = flash_short_config(3'b010);
    bit [31:0] status;
    earlier.busy_timeout = HOLD_TIMEOUT;
    earlier.steps[0] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES);
    cmb_tb_flash_pkg::stuck_until[1] = HELD_FOREVER;
    flash_show_timing();
    flash_write_config(earlier);
    flash_start(5'h10, 1);
    flash_wait_done(status);
    cmb_tb_top.wait_cycles(20);
    check({what, ": earlier run, fl_test"}, cmb_tb_top.fl_test, 2'b10);
    check_reg({what, ": earlier run, FL_STATUS"}, cmb_ref_flash_pkg::FL_STATUS,
              32'h20 | cmb_ref_flash_pkg::RESULT_TIMEOUT);
  endtask

  task automatic flash_held_handoff_run(int offset);
    string when = offset < 0 ? "one cycle before" : offset > 0 ? "one cycle after" : "in";
    string what = $sformatf("series, bank 1 held, abort %s the start of bank 1", when);
    flash_config cfg = flash_hold_setup(-1, 1);
    longint handoff = flash_hold_release(2, cmb_tb_flash_pkg::timing[0], cfg);
    longint timeout = handoff + cfg.busy_timeout;
    flash_run_model baseline;
    flash_run_model model;

    flash_hold_bank1(what);

    // Models of the run with bank 1 held throughout, with and without the abort
    baseline = new(cfg);
    baseline.held[1] = 1;
    baseline.stuck[1].push_back('{-1000, HELD_FOREVER});
    baseline.run();
    check({what, ": model release of bank 0"}, baseline.engines[0].release_cycle, handoff);
    check({what, ": model timeout without abort"}, baseline.engines[1].timeout_at, timeout);
    check({what, ": model result without abort"}, baseline.result,
          cmb_ref_flash_pkg::RESULT_TIMEOUT);
    model = new(cfg);
    model.held[1] = 1;
    model.stuck[1].push_back('{-1000, HELD_FOREVER});
    model.abort_at = handoff + offset;
    model.run();
    check({what, ": model bank 0 status"}, model.engines[0].status_word(), 32'h0000_0029);
    check({what, ": model bank 1 started"}, model.engines[1].started, offset >= 0);
    check({what, ": model bank 1 status"}, model.engines[1].status_word(),
          offset < 0 ? 32'h0 : 32'h0000_000E);
    check({what, ": model done cycle"}, model.done_cycle, offset < 0 ? handoff : timeout + 1);
    check({what, ": model result"}, model.result, cmb_ref_flash_pkg::RESULT_ABORTED);
    check({what, ": model failures"}, model.failures.size(), 1);
    $display("flash %s: bank 1 starts at %0d, times out at %0d if started", what, handoff, timeout);
    flash_abort_drive(what, cfg, baseline, model, 1);
  endtask

  // Bank 1 held as above, but its busy falls while bank 0 runs. It lets go
  // then and starts again at R0 like any bank 1, so the run must end at its
  // second release and not at bank 0's.
  task automatic flash_held_early_run();
    string what = "series, bank 1 held until bank 0 runs";
    flash_config cfg = flash_hold_setup(-1, 1);
    longint handoff = flash_hold_release(2, cmb_tb_flash_pkg::timing[0], cfg);
    flash_run_model model;
    bit [31:0] status;
    longint free_at;
    longint offset;

    flash_hold_bank1(what);
    flash_write_config(cfg);
    flash_start(5'h10, 1);
    free_at = longint'(cmb_tb_pkg::cycle) + 40;
    cmb_tb_flash_pkg::stuck_until[1] = free_at;
    flash_wait_done(status);
    cmb_tb_top.wait_cycles(20);
    offset = flash_offset();

    model = new(cfg);
    model.held[1] = 1;
    model.stuck[1].push_back('{-1000, free_at - 1 - offset});
    model.run();
    check({what, ": model hold ends before the hand-over"}, model.engines[1].hold_end() < handoff,
          1);
    check({what, ": model bank 0 release"}, model.engines[0].release_cycle, handoff);
    check({what, ": model done at bank 1 release"}, model.done_cycle,
          model.engines[1].release_cycle);
    check({what, ": model result"}, model.result, cmb_ref_flash_pkg::RESULT_FAIL);
    check({what, ": model failures"}, model.failures.size(), 2);
    flash_check(what, model, status);
  endtask

  task automatic test_flash_held_handoff();
    for (int offset = -1; offset <= 1; offset++) flash_held_handoff_run(offset);
    flash_held_early_run();
  endtask

  // Both banks under the scheduler: weights 64 and 65, budget, series and config errors
  task automatic test_flash_scheduler();
    flash_config cfg = flash_short_config(3'b011);
    flash_run_model model;
    bit [31:0] status;
    bit [31:0] data;
    run_config seq_cfg = single_collar(0, 8, 0);
    flash_set_both(flash_timing(3, 2, 2, 4, 4, 10));
    cmb_tb_flash_pkg::set_timing(1, flash_timing(2, 1, 0, 3, 4, 10));
    cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0200, 16'h0203);
    cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_ERASE, 0, 0, 1, 1);
    cfg.steps[1] =
        flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_USER, 0, 1, 1);
    cfg.steps[2] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_USER);
    cfg.user_word = 64'h0123_4567_89AB_CDEF;
    write_reg(WEIGHT_FLASH, 32'h0000_0403);
    write_reg(BUDGET, 32'd7);
    configure(seq_cfg);

    for (int run = 0; run < 6; run++) begin
      bit series = run == 1 || run == 5;
      bit [4:0] request = run >= 3 ? 5'h11 : 5'h10;
      longint seq_last;
      longint flash_first;
      flash_fresh_banks();
      cfg.ctrl = {series, 2'b11};
      if (run == 2) write_reg(BUDGET, 32'd6);
      if (run == 3) write_reg(BUDGET, 32'd8);
      if (run == 4) write_reg(BUDGET, 32'd7);
      flash_show_timing();
      model = new(cfg);
      flash_write_config(cfg);
      flash_start(request, run != 5);
      flash_wait_done(status);
      check_reg($sformatf("scheduler run %0d DEMAND4", run), DEMAND_FLASH, series ? 4 : 7);
      if (run == 2) begin
        check("flash over budget: ctrl_error", status[24+FLASH_CONTROLLER], 1);
        check("flash over budget: fail", status[2], 1);
        check("flash over budget: bist_fail", cmb_tb_top.bist_fail, 1);
        check("flash over budget: port activity",
              cmb_tb_flash_pkg::pin_events[0].size() + cmb_tb_flash_pkg::pin_events[1].size(), 0);
        continue;
      end
      model.run();
      flash_check($sformatf("scheduler run %0d", run), model, status);
      if (request[0]) begin
        check($sformatf("scheduler run %0d sequencer 0 done", run), status[8], 1);
        seq_last = -1;
        if (cmb_tb_pkg::pin_log[8].size() != 0) seq_last = longint'(cmb_tb_pkg::pin_log[8][$].cycle);
        flash_first = flash_event_cycle(0, cmb_tb_flash_pkg::EVENT_TEST_RISE, 0);
        $display("scheduler run %0d: last operation of collar 8 at %0d, fl_test rises at %0d", run,
                 seq_last, flash_first);
        check_true($sformatf("scheduler run %0d sequencer ran", run), seq_last >= 0);
        // Budget 8 fits both, budget 7 and the series scheduler make the flash wait
        if (run == 3) check_true("flash ran beside sequencer 0", flash_first < seq_last);
        else check_true("flash waited for sequencer 0", flash_first > seq_last);
      end
    end

    // Rejected at start with no port activity
    for (int run = 0; run < 2; run++) begin
      flash_config bad = flash_short_config(3'b011);
      bad.steps[0] = flash_step(cmb_ref_flash_pkg::OP_READ);
      if (run == 0) bad.read_wait = 0;
      else bad.steps[1] = flash_step(cmb_ref_flash_pkg::OP_LOOP, 0, 0, 0, 0, 1, 2);
      flash_run(
          run == 0 ? string'("config error, read wait 0") : string'("config error, loop target"),
          bad, model);
      check("config error model result", model.result, cmb_ref_flash_pkg::RESULT_CONFIG_ERROR);
      check("config error port activity",
            cmb_tb_flash_pkg::pin_events[0].size() + cmb_tb_flash_pkg::pin_events[1].size(), 0);
    end
  endtask

  // rst_n or por_n alone in mid-pulse, then the flash window in the first cycle after it
  task automatic test_flash_reset(bit power_on);
    flash_config cfg = flash_short_config(3'b011);
    flash_run_model model;
    bit [31:0] data;
    bit error;
    longint fall;
    longint reset_at;
    flash_fresh_banks();
    flash_set_both(flash_timing(3, 2, 2, 4, 4000, 10));
    cfg.prog_pulse = 5000;
    cfg.range[0]   = cmb_ref_flash_pkg::range_word(16'h0040, 16'h0041);
    cfg.steps[0]   = flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_ZEROS);
    flash_show_timing();
    flash_write_config(cfg);
    flash_start(5'h10, 1);
    flash_wait_event(0, cmb_tb_flash_pkg::EVENT_PULSE_RISE, 1, 5000);
    cmb_tb_top.wait_cycles(1000);
    check("pulse high previous reset", cmb_tb_top.fl_pulse, 2'b11);

    fork
      begin
        @(negedge cmb_tb_top.clk);
        reset_at = longint'(cmb_tb_pkg::cycle);
        if (power_on) cmb_tb_top.por_n = 1'b0;
        else cmb_tb_top.rst_n = 1'b0;
        repeat (40) @(negedge cmb_tb_top.clk);
        if (power_on) cmb_tb_top.por_n = 1'b1;
        else cmb_tb_top.rst_n = 1'b1;
      end
      begin
        cmb_tb_top.wait_cycles(3);
        check("fl_test in reset", cmb_tb_top.fl_test, 0);
        check("fl_pulse in reset", cmb_tb_top.fl_pulse, 0);
      end
    join
    // Two edges through the reset synchronizer, then the first cycle out of reset
    cmb_tb_top.wait_cycles(2);
    cmb_tb_top.u_apb.read(cmb_ref_flash_pkg::FL_CTRL, data, error);
    check("flash window right after reset, error", error, 0);
    check("FL_CTRL right after reset", data, 32'h3);

    for (int b = 0; b < cmb_tb_flash_pkg::BANKS; b++) begin
      fall = flash_event_cycle(b, cmb_tb_flash_pkg::EVENT_PULSE_FALL, 0);
      $display("bank %0d: pulse cut %0d cycles after the reset pin fell", b, fall - reset_at);
      check_true($sformatf("bank %0d pulse cut by the reset", b),
                 fall > reset_at && fall <= reset_at + 3);
      check($sformatf("bank %0d cut pulse had no effect", b), cmb_tb_flash_pkg::banks[b].read(
            16'h0040), 64'hFFFF_FFFF_FFFF_FFFF);
    end
    check_reg("FL_STATUS after reset", cmb_ref_flash_pkg::FL_STATUS, 0);
    check_reg("FL_PROG_PULSE after reset", cmb_ref_flash_pkg::FL_PROG_PULSE, 4500);
    check("flash model errors", cmb_tb_flash_pkg::flash_errors, 0);

    // A fresh run after the reset
    cfg.prog_pulse = 5;
    cfg.steps[0] =
        flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_ZEROS, 0, 0, 1);
    flash_set_both(flash_timing(3, 2, 2, 4, 4, 10));
    flash_run(power_on ? string'("run after por_n") : string'("run after rst_n"), cfg, model);
    check("model result after reset", model.result, cmb_ref_flash_pkg::RESULT_PASS);
  endtask

  // Register rules of the flash window
  task automatic test_flash_registers();
    bit [15:0] resets[$] = '{
        16'h5000,
        16'h5004,
        16'h5008,
        16'h500C,
        16'h5010,
        16'h5014,
        16'h5018,
        16'h501C,
        16'h5020,
        16'h5024,
        16'h5028
    };
    bit [31:0] reset_values[$] = '{
        32'h3,
        32'd4500,
        32'd450000,
        32'd12,
        32'd0,
        32'hFF_FFFF,
        32'h1008,
        32'h0,
        32'h0,
        32'hFFFF_0000,
        32'hFFFF_0000
    };
    bit [31:0] masks[$] = '{
        32'h7,
        32'hFF_FFFF,
        32'hFF_FFFF,
        32'hFF_FFFF,
        32'hFF_FFFF,
        32'hFF_FFFF,
        32'hFFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF
    };
    bit [15:0] unlisted[$] = '{
        16'h502C,
        16'h5030,
        16'h503C,
        16'h50B0,
        16'h50C0,
        16'h50FC,
        16'h5180,
        16'h5200,
        16'h5800,
        16'h5FFC,
        16'h5002,
        16'h5081
    };
    bit [15:0] read_only[$] = '{
        16'h5080,
        16'h5084,
        16'h5088,
        16'h508C,
        16'h5090,
        16'h5094,
        16'h5098,
        16'h509C,
        16'h50A0,
        16'h50AC,
        16'h5100,
        16'h517C
    };
    bit [15:0] locked[$] = '{
        16'h5000,
        16'h5004,
        16'h5010,
        16'h5018,
        16'h5024,
        16'h5040,
        16'h507C,
        WEIGHT_FLASH,
        BUDGET
    };
    flash_config cfg = flash_short_config(3'b011);
    bit [31:0] data;
    bit [31:0] previous;
    bit [31:0] status;
    bit error;

    // Reset values, every step, result and log word
    foreach (resets[k])
      check_reg($sformatf("reset value 0x%04h", resets[k]), resets[k], reset_values[k]);
    for (bit [15:0] a = 16'h5040; a < 16'h50B0; a += 4)
      check_reg($sformatf("reset value 0x%04h", a), a, 0);
    for (bit [15:0] a = 16'h5100; a < 16'h5180; a += 4)
      check_reg($sformatf("reset value 0x%04h", a), a, 0);
    check_reg("WEIGHT16 reset", WEIGHT_FLASH, 32'h0101_0101);

    // Field widths
    foreach (resets[k]) begin
      write_reg(resets[k], 32'hFFFF_FFFF);
      check_reg($sformatf("all ones to 0x%04h", resets[k]), resets[k], masks[k]);
      write_reg(resets[k], reset_values[k]);
    end
    write_reg(16'h507C, 32'hA5A5_F1FF);
    check_reg("FL_STEP[15] read back", 16'h507C, 32'hA5A5_F1FF);
    write_reg(16'h507C, 0);

    // Unlisted offsets answer with an error either way
    foreach (unlisted[k]) begin
      access (0, unlisted[k], 0, data, error);
      check($sformatf("read of unlisted 0x%04h, error", unlisted[k]), error, 1);
      access (1, unlisted[k], 32'hFFFF_FFFF, data, error);
      check($sformatf("write of unlisted 0x%04h, error", unlisted[k]), error, 1);
    end

    // Read-only registers refuse writes and keep their value
    foreach (read_only[k]) begin
      access (1, read_only[k], 32'h5A5A_5A5A, data, error);
      check($sformatf("write of read-only 0x%04h, error", read_only[k]), error, 1);
      check_reg($sformatf("read-only 0x%04h after the write", read_only[k]), read_only[k], 0);
    end

    // Locked while the scheduler runs
    cfg.pause = 30000;
    cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_PAUSE);
    flash_write_config(cfg);
    flash_start(5'h10, 1);
    cmb_tb_top.wait_cycles(100);
    check_reg("FL_STATUS while running", cmb_ref_flash_pkg::FL_STATUS, 32'h11);
    foreach (locked[k]) begin
      read_reg(locked[k], previous);
      access (1, locked[k], previous ^ 32'h1, data, error);
      check($sformatf("locked write of 0x%04h while running, error", locked[k]), error, 1);
      check_reg($sformatf("0x%04h after the locked write", locked[k]), locked[k], previous);
    end
    check_true("run still going after the locked writes", cmb_tb_top.bist_busy);
    write_reg(SCHED_CTRL, 32'h0000_0002);
    flash_wait_done(status);
    check_reg("FL_STATUS after abort", cmb_ref_flash_pkg::FL_STATUS, 32'h25);
    write_reg(16'h5010, 32'd7);
    check_reg("FL_PAUSE written once idle", 16'h5010, 32'd7);
  endtask

  // The model alone against the examples and rules of the specification
  task automatic test_flash_model_check();
    longint table_cycles[$];
    string table_events[$];
    flash_config cfg;
    flash_run_model model;
    for (int erase = 0; erase < 2; erase++) begin
      cfg   = flash_example_setup(erase, table_cycles, table_events);
      model = new(cfg);
      model.run();
      flash_table_check(erase ? string'("model erase") : string'("model program"),
                        model.engines[0].events, table_cycles, table_events);
    end

    // Abort at 150 in an erase pulse that rose at 100, B = 2 and Trec = 1
    for (int abort_at = 99; abort_at <= 150; abort_at += 51) begin
      flash_fresh_banks();
      cmb_tb_flash_pkg::set_timing(0, flash_timing(3, 2, 89, 1, 4, 1000));
      cfg = flash_short_config(3'b001);
      cfg.erase_pulse = 4000;
      cfg.range[0] = cmb_ref_flash_pkg::range_word(0, 0);
      cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_ERASE);
      model = new(cfg);
      model.abort_at = abort_at;
      model.run();
      table_cycles = abort_at == 150 ? '{0, 94, 146} : '{0, 94, 95};
      table_events = '{"ERASE_SECTOR 0x0000", "pulse rise", "pulse fall"};
      flash_table_check($sformatf("model abort at %0d", abort_at), model.engines[0].events,
                        table_cycles, table_events);
      check($sformatf("model release after abort at %0d", abort_at), model.engines[0].release_cycle,
            abort_at == 150 ? 158 : 107);
      check("model result of the abort example", model.result, cmb_ref_flash_pkg::RESULT_ABORTED);
    end

    // Each fault caught by its program
    cmb_tb_flash_pkg::set_timing(0, flash_timing(3, 2, 2, 4, 4, 10));
    cmb_tb_flash_pkg::set_timing(1, flash_timing(3, 2, 2, 4, 4, 10));
    for (int index = 0; index < FLASH_FAULT_CASES; index++) begin
      string name;
      int kind;
      int addr;
      int count;
      flash_fresh_banks();
      cfg   = flash_fault_case(index, name, kind, addr, count);
      model = new(cfg);
      model.run();
      flash_fault_expect(index, name, model, kind, addr, count);
      $display("model fault case %s: %0d failures, first at 0x%04h, done at %0d", name,
               model.failures.size(), model.failures.size() ? model.failures[0].addr : -1,
               model.done_cycle);
    end

    // Blank-check example and the source-line disturb under blank check
    begin
      cfg   = flash_blank_example(1, table_cycles, table_events);
      model = new(cfg);
      model.run();
      flash_table_check("model blank", model.engines[0].events, table_cycles, table_events);
      flash_blank_example_expect("model alone", model);
      cfg   = flash_blank_example(0, table_cycles, table_events);
      model = new(cfg);
      model.run();
      check("model blank example with a READ sweep", model.result, cmb_ref_flash_pkg::RESULT_PASS);
      cmb_tb_flash_pkg::set_timing(0, flash_timing(3, 2, 2, 4, 4, 10));
      cmb_tb_flash_pkg::set_timing(1, flash_timing(3, 2, 2, 4, 4, 10));
      for (int run = 0; run < 3; run++) begin
        cfg   = flash_blank_disturb(run);
        model = new(cfg);
        model.run();
        flash_blank_disturb_expect("model alone", run, model);
      end
    end

    // Source-line disturb on the cells, and missed by a plain program
    flash_source_line_check();
    cfg   = flash_source_line_missed();
    model = new(cfg);
    model.run();
    check("model source-line disturb under a plain program, result", model.result,
          cmb_ref_flash_pkg::RESULT_PASS);
    check("model source-line disturb under a plain program, failures", model.failures.size(), 0);
  endtask

  // Blank check: the example of the specification, or the same bank with a
  // READ sweep in place of the blank check
  function automatic flash_config flash_blank_example(bit blank, ref longint table_cycles[$],
                                                      ref string table_events[$]);
    flash_config cfg = flash_short_config(3'b001);
    flash_fresh_banks();
    cmb_tb_flash_pkg::set_timing(0, flash_timing(2, 1, 0, 3, 4, 6));
    cmb_tb_flash_pkg::set_timing(1, cmb_tb_flash_pkg::default_timing());
    cmb_tb_flash_pkg::banks[0].add_fault(cmb_tb_flash_pkg::FAULT_WORD_LINE_PROGRAM, 16'h0041, 5);
    cfg.prog_pulse = 4;
    cfg.read_wait = 2;
    cfg.pulse_limit = 16'h1008;
    cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0040, 16'h0041);
    if (blank) begin
      cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_ZEROS, 0,
                                0, 1, 0, 0, 1);
      table_cycles = '{0, 5, 10, 14, 21, 26, 31, 36, 40, 47, 53};
      table_events = '{
          "READ 0x0040",
          "PROGRAM 0x0040",
          "pulse rise",
          "pulse fall",
          "READ 0x0040",
          "READ 0x0041",
          "PROGRAM 0x0041",
          "pulse rise",
          "pulse fall",
          "READ 0x0041",
          "fl_test fall"
      };
    end else begin
      cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES);
      cfg.steps[1] =
          flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_ZEROS, 0, 0, 1);
      table_cycles.delete();
      table_events.delete();
    end
    return cfg;
  endfunction

  // The figures the specification gives for the blank-check example
  function automatic void flash_blank_example_expect(string source, flash_run_model model);
    check({source, " blank example result"}, model.result, cmb_ref_flash_pkg::RESULT_FAIL);
    check({source, " blank example done cycle"}, model.done_cycle, 59);
    check({source, " blank example program pulses"}, model.engines[0].prog_pulses, 2);
    check({source, " blank example first command"}, model.engines[0].events[1].cycle, 6);
    check({source, " blank example failures"}, model.failures.size(), 1);
    if (model.failures.size() == 0) return;
    check({source, " blank example log cycle"}, model.failures[0].cycle, 34);
    check({source, " blank example log step"}, model.failures[0].step, 0);
    check({source, " blank example log read data"}, model.failures[0].read_data,
          64'hFFFF_FFFF_FFFF_FFDF);
    flash_expect_failure({source, " blank example"}, model, 0, 0,
                         cmb_ref_flash_pkg::KIND_BLANK_CHECK, 16'h0041);
  endfunction

  // The example at the pins, its registers as the specification lists them,
  // then the same bank with a READ sweep instead, which passes
  task automatic test_flash_example_blank();
    flash_config cfg;
    flash_run_model model;
    longint table_cycles[$];
    string table_events[$];
    bit [31:0] log_words[8] = '{
        32'd34,
        32'h0060_0000,
        32'h0000_0041,
        32'h0000_0020,
        32'h0,
        32'hFFFF_FFDF,
        32'hFFFF_FFFF,
        32'h0
    };
    longint rise;
    longint first;

    cfg = flash_blank_example(1, table_cycles, table_events);
    flash_run("blank check example", cfg, model);
    flash_table_check("model blank", model.engines[0].events, table_cycles, table_events);
    flash_table_check("pins blank", cmb_tb_flash_pkg::pin_events[0], table_cycles, table_events);
    flash_blank_example_expect("model", model);
    rise  = flash_event_cycle(0, cmb_tb_flash_pkg::EVENT_TEST_RISE, 0);
    first = -1;
    foreach (cmb_tb_flash_pkg::pin_events[0][k])
    if (first < 0 && cmb_tb_flash_pkg::pin_events[0][k].kind == cmb_tb_flash_pkg::EVENT_COMMAND)
      first = cmb_tb_flash_pkg::pin_events[0][k].cycle;
    check("blank example first command after the fl_test rise", first - rise, 4);
    check_reg("blank example FL_STATUS", cmb_ref_flash_pkg::FL_STATUS, 32'h23);
    check_reg("blank example FL_FAIL_COUNT", cmb_ref_flash_pkg::FL_FAIL_COUNT, 1);
    check_reg("blank example FL_CYCLE_LOW", cmb_ref_flash_pkg::FL_CYCLE_LOW, 59);
    check_reg("blank example FL_PROG_PULSES[0]", cmb_ref_flash_pkg::FL_PROG_PULSES0, 2);
    check_reg("blank example FL_ENDURANCE[0]", cmb_ref_flash_pkg::FL_ENDURANCE0, 0);
    foreach (log_words[k])
    check_reg($sformatf("blank example log word %0d", k), cmb_ref_flash_pkg::FL_LOG0 + 16'(4 * k),
              log_words[k]);

    cfg = flash_blank_example(0, table_cycles, table_events);
    flash_run("blank example with a READ sweep instead", cfg, model);
    check("READ sweep model result", model.result, cmb_ref_flash_pkg::RESULT_PASS);
    check_reg("READ sweep FL_STATUS", cmb_ref_flash_pkg::FL_STATUS, 32'h22);
    check_reg("READ sweep FL_FAIL_COUNT", cmb_ref_flash_pkg::FL_FAIL_COUNT, 0);
    check("READ sweep left 0x0041 programmed", cmb_tb_flash_pkg::banks[0].read(16'h0041), 64'h0);
  endtask

  // Source-line disturb on bit 1 of word 0x0013 (bank 0) and bit 40 (bank 1)
  // under (r1, w0, r0), then the same program with a READ sweep before a plain PROGRAM
  function automatic flash_config flash_blank_disturb(int run);
    flash_config cfg = flash_short_config(run == 2 ? 3'b001 : 3'b011);
    bit [31:0] program_zeros = flash_step(
        cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_ZEROS, 0, run == 2, 1, 0, 0, run != 1
    );
    flash_fresh_banks();
    cmb_tb_flash_pkg::banks[0].add_fault(cmb_tb_flash_pkg::FAULT_SOURCE_LINE_PROGRAM, 16'h0013, 1);
    cmb_tb_flash_pkg::banks[1].add_fault(cmb_tb_flash_pkg::FAULT_SOURCE_LINE_PROGRAM, 16'h0013,
                                         40);
    cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0010, 16'h001F);
    cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_ERASE);
    if (run == 1) begin
      cfg.steps[1] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES);
      cfg.steps[2] = program_zeros;
      cfg.steps[3] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ZEROS);
    end else begin
      cfg.steps[1] = program_zeros;
      cfg.steps[2] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ZEROS);
    end
    return cfg;
  endfunction

  function automatic void flash_blank_disturb_expect(string source, int run,
                                                     flash_run_model model);
    string what = $sformatf("%s blank disturb run %0d", source, run);
    if (run == 1) begin
      check({what, " result"}, model.result, cmb_ref_flash_pkg::RESULT_PASS);
      check({what, " failures"}, model.failures.size(), 0);
      return;
    end
    check({what, " result"}, model.result, cmb_ref_flash_pkg::RESULT_FAIL);
    check({what, " failures"}, model.failures.size(), run == 0 ? 2 : 1);
    flash_expect_failure(what, model, 0, 0, cmb_ref_flash_pkg::KIND_BLANK_CHECK, 16'h0013);
    if (model.failures.size() > 0)
      check({what, " failing bits"}, model.failures[0].read_data ^ model.failures[0].expected,
            64'h2);
    if (run != 0) return;
    flash_expect_failure(what, model, 1, 1, cmb_ref_flash_pkg::KIND_BLANK_CHECK, 16'h0013);
    if (model.failures.size() > 1) begin
      check({what, " same compare cycle"}, model.failures[1].cycle, model.failures[0].cycle);
      check({what, " failing bits, bank 1"},
            model.failures[1].read_data ^ model.failures[1].expected, 64'h100_0000_0000);
    end
  endfunction

  task automatic test_flash_blank_disturb();
    flash_set_both(flash_timing(3, 2, 2, 4, 4, 10));
    for (int run = 0; run < 3; run++) begin
      flash_config cfg = flash_blank_disturb(run);
      flash_run_model model;
      string name = run == 0 ? "(r1, w0, r0) up on both banks" :
          run == 1 ? "READ sweep, then PROGRAM" : "(r1, w0, r0) down on bank 0";
      flash_run(name, cfg, model);
      flash_blank_disturb_expect("model", run, model);
      check_reg($sformatf("blank disturb run %0d FL_FAIL_COUNT", run),
                cmb_ref_flash_pkg::FL_FAIL_COUNT, run == 0 ? 2 : run == 1 ? 0 : 1);
      check_reg($sformatf("blank disturb run %0d log entry 0 address", run),
                cmb_ref_flash_pkg::FL_LOG0 + 16'd8, run == 1 ? 0 : 32'h13);
      // Kind 3, step 1, bank 0 and then bank 1
      check_reg($sformatf("blank disturb run %0d log entry 0 word 1", run),
                cmb_ref_flash_pkg::FL_LOG0 + 16'd4, run == 1 ? 0 : 32'h0061_0000);
      if (run == 0) begin
        check_reg("blank disturb run 0 log entry 1 word 1", cmb_ref_flash_pkg::FL_LOG0 + 16'd36,
                  32'h0071_0000);
        check_reg("blank disturb run 0 log entry 1 address", cmb_ref_flash_pkg::FL_LOG0 + 16'd40,
                  32'h13);
        check_reg("blank disturb run 0 log entry 1 failing bits 63:32",
                  cmb_ref_flash_pkg::FL_LOG0 + 16'd48, 32'h100);
      end
      $display("RESULT flash blank disturb run %0d (%s): result %0d, %0d failures, done at %0d",
               run, name, model.result, model.failures.size(), model.done_cycle);
    end
  endtask

  // Blank check on any op other than PROGRAM, up to and including the first END
  task automatic test_flash_blank_config_error();
    bit [31:0] blank_read = flash_step(
        cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES, 0, 0, 0, 0, 0, 1
    );
    flash_set_both(flash_timing(3, 2, 2, 4, 4, 10));
    for (int run = 0; run < 9; run++) begin
      flash_config cfg = flash_short_config(run == 6 ? 3'b000 : 3'b011);
      flash_run_model model;
      string name;
      int expected = cmb_ref_flash_pkg::RESULT_CONFIG_ERROR;
      flash_fresh_banks();
      cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0000, 16'h0001);
      case (run)
        0: begin
          name = "blank on ERASE";
          cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_ERASE, 0, 0, 0, 1, 0, 0, 1);
        end
        1: begin
          name = "blank on READ";
          cfg.steps[0] = blank_read;
        end
        2: begin
          name = "blank on PAUSE";
          cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_PAUSE, 0, 0, 0, 0, 0, 0, 1);
        end
        3: begin
          name = "blank on LOOP";
          cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES);
          cfg.steps[1] = flash_step(cmb_ref_flash_pkg::OP_LOOP, 0, 0, 0, 0, 0, 1, 1);
        end
        4: begin
          name = "blank on the first END";
          cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES);
          cfg.steps[1] = flash_step(cmb_ref_flash_pkg::OP_END, 0, 0, 0, 0, 0, 0, 1);
        end
        5: begin
          name = "blank on step 15 with no END";
          for (int i = 0; i < 15; i++) cfg.steps[i] = flash_step(cmb_ref_flash_pkg::OP_PAUSE);
          cfg.steps[15] = blank_read;
        end
        6: begin
          name = "blank on READ with no bank enabled";
          cfg.steps[0] = blank_read;
        end
        7: begin
          name = "blank on READ after the first END";
          expected = cmb_ref_flash_pkg::RESULT_PASS;
          cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES);
          cfg.steps[2] = blank_read;
        end
        default: begin
          name = "blank on PROGRAM down with no verify";
          expected = cmb_ref_flash_pkg::RESULT_PASS;
          cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_CHECKER,
                                    0, 1, 0, 0, 0, 1);
          cfg.steps[1] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_CHECKER);
        end
      endcase
      flash_run(name, cfg, model);
      check({"model ", name}, model.result, expected);
      if (expected == cmb_ref_flash_pkg::RESULT_CONFIG_ERROR) begin
        check_reg({name, ": FL_STATUS"}, cmb_ref_flash_pkg::FL_STATUS, 32'h26);
        check_reg({name, ": FL_CYCLE_LOW"}, cmb_ref_flash_pkg::FL_CYCLE_LOW, 1);
        check({name, ": port activity"},
              cmb_tb_flash_pkg::pin_events[0].size() + cmb_tb_flash_pkg::pin_events[1].size(), 0);
      end else begin
        check_reg({name, ": FL_STATUS"}, cmb_ref_flash_pkg::FL_STATUS, 32'h22);
      end
    end
  endtask

  // Source-line program disturb on the cells alone
  function automatic void flash_source_line_check();
    cmb_tb_flash_pkg::flash_cells cells = new();
    logic [63:0] ones = '1;
    logic [63:0] bit1 = ~64'h2;
    cells.add_fault(cmb_tb_flash_pkg::FAULT_SOURCE_LINE_PROGRAM, 16'h0013, 1);
    cells.program_word(16'h0012, ones);
    check("source line: aggressor programs nothing", cells.read(16'h0013), ones);
    cells.program_word(16'h0012, ~64'h1);
    check("source line: aggressor programs another bit", cells.read(16'h0013), ones);
    cells.program_word(16'h0020, '0);
    check("source line: next source line", cells.read(16'h0013), ones);
    cells.program_word(16'h0212, '0);
    check("source line: sector beside it", cells.read(16'h0013), ones);
    cells.program_word(16'h001C, bit1);
    check("source line: second word line of the pair", cells.read(16'h0013), bit1);
    check("source line: aggressor itself", cells.read(16'h001C), bit1);
    cells.erase_sector(0);
    check("source line: erase restores the victim", cells.read(16'h0013), ones);

    // A victim with any bit programmed is no longer disturbed
    cells.program_word(16'h0013, ~64'h20);
    cells.program_word(16'h0014, '0);
    check("source line: programmed victim", cells.read(16'h0013), ~64'h20);
    cells.erase_sector(0);
    cells.program_word(16'h0014, '0);
    check("source line: erased victim", cells.read(16'h0013), bit1);
    cells.program_word(16'h0013, '0);
    check("source line: victim programmed over the disturb", cells.read(16'h0013), 64'h0);
  endfunction

  // READ all ones, then PROGRAM all zeros with verify and READ: the disturb
  // hides under the program of its own word
  function automatic flash_config flash_source_line_missed();
    flash_config cfg = flash_short_config(3'b001);
    flash_fresh_banks();
    cmb_tb_flash_pkg::banks[0].add_fault(cmb_tb_flash_pkg::FAULT_SOURCE_LINE_PROGRAM, 16'h0013, 1);
    cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0010, 16'h001F);
    cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_ERASE);
    cfg.steps[1] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES);
    cfg.steps[2] =
        flash_step(cmb_ref_flash_pkg::OP_PROGRAM, cmb_ref_flash_pkg::PATTERN_ZEROS, 0, 0, 1);
    cfg.steps[3] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ZEROS);
    return cfg;
  endfunction

  task automatic flash_check_model();
    check("flash model errors", cmb_tb_flash_pkg::flash_errors, 0);
  endtask

  // One process per test, so that each test's expanded body is its own
  // function in the C++ model
  `CMB_LISTED_TEST("flash_pulse_widths", begin flash_show_timing(); test_flash_pulse_widths(0); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_pause_max", begin flash_show_timing(); test_flash_pulse_widths(1); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_example_program", begin flash_show_timing(); test_flash_example(0); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_example_erase", begin flash_show_timing(); test_flash_example(1); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_endurance", begin flash_show_timing(); test_flash_endurance(); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_faults", begin flash_show_timing(); test_flash_faults(); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_abort", begin flash_show_timing(); test_flash_abort(); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_timeout", begin flash_show_timing(); test_flash_timeout(); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_abort_at_timeout", begin flash_show_timing(); test_flash_abort_at_timeout(); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_abort_at_handoff", begin flash_show_timing(); test_flash_abort_at_handoff(); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_held_handoff", begin flash_show_timing(); test_flash_held_handoff(); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_scheduler", begin flash_show_timing(); test_flash_scheduler(); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_reset_rst", begin flash_show_timing(); test_flash_reset(0); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_reset_por", begin flash_show_timing(); test_flash_reset(1); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_registers", begin flash_show_timing(); test_flash_registers(); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_example_blank", begin flash_show_timing(); test_flash_example_blank(); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_blank_disturb", begin flash_show_timing(); test_flash_blank_disturb(); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_blank_config_error", begin flash_show_timing(); test_flash_blank_config_error(); flash_check_model(); end)
  `CMB_LISTED_TEST("flash_model_check", begin flash_show_timing(); test_flash_model_check(); flash_check_model(); end)
