// In-field power-on flow and resets of the whole block, included in cmb_tb_tests

  localparam bit [15:0] DEMAND_BASE = 16'h0020;
  localparam bit [15:0] WEIGHT_BASE = 16'h0100;
  localparam int RESET_RST = 0;
  localparam int RESET_POR = 1;
  localparam int RESET_TRST = 2;

  typedef bit [41:0] field_image_t[REPAIR_INDICES];

  // Repairs of the faults in field_flow.flt
  function automatic void field_fused(ref field_image_t fused);
    int io, col;
    foreach (fused[r]) fused[r] = '0;
    cmb_tb_pkg::pcol_to_bit(6, 28, io, col);
    fused[0] = bundle(2'b01, (2 << 9) + 17, 0, 2'b00, 0, 0);
    fused[4] = bundle(2'b01, 100, 0, 2'b00, 0, 0);
    fused[6] = bundle(2'b00, 0, 0, 2'b01, io, 0);
    fused[13] = bundle(2'b01, 300, 0, 2'b00, 0, 0);
    fused[17] = bundle(2'b01, (1 << 10) + 700, 0, 2'b00, 0, 0);
  endfunction

  // Frame by the transfer format, built here bit by bit
  function automatic bit field_frame_matches(frame_t image, field_image_t registers,
                                             output string why);
    bit [15:0] crc = 16'hFFFF;
    why = "";
    if (image[15:0] !== 16'hC35A) why = $sformatf("header 'h%0h", image[15:0]);
    for (int r = 0; r < REPAIR_INDICES && why == ""; r++)
      for (int k = 0; k < 42; k++)
        if (image[16+42*r+k] !== registers[r][k]) begin
          why = $sformatf("register %0d bit %0d", r, k);
          break;
        end
    for (int k = 0; k < 1024; k++) begin
      bit feedback = image[k] ^ crc[15];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc ^= 16'h1021;
    end
    if (why == "" && image[1039:1024] !== crc)
      why = $sformatf("CRC 'h%0h, computed 'h%0h", image[1039:1024], crc);
    return why == "";
  endfunction

  // Power-on with the strap at 1: refused start in the first cycle, then the
  // autoload of the fused image
  task automatic field_power_on(field_image_t fused);
    bit [31:0] data;
    bit error;
    int unsigned loads = cmb_tb_top.u_fuse.loads;
    longint unsigned release_cycle;
    fork
      cmb_tb_top.por_reset(1, 24);
      begin
        cmb_tb_top.wait_cycles(3);
        check_true("mem_repair in por_n", cmb_tb_top.mem_repair === '0);
        check("mem_test in por_n", cmb_tb_top.mem_test, '0);
        check("fuse_req in por_n", cmb_tb_top.fuse_req, 0);
      end
    join
    release_cycle = cmb_tb_pkg::cycle;
    repair.power_on();
    for (int g = 0; g < GROUPS; g++) models[g].reset();
    repair_change_cycle = 0;
    watch_repair = 1;

    cmb_tb_top.wait_cycles(1);
    cmb_tb_top.u_apb.write(SCHED_CTRL, 32'h0000_0F05, error);
    check("start in the first cycle after por_n refused", error, 1);
    cmb_tb_top.u_apb.read(REPAIR_STATUS, data, error);
    check("REPAIR_STATUS during the autoload, error", error, 0);
    check("REPAIR_STATUS during the autoload", data, 32'h0000_0101);
    $display("RESULT autoload: fuse_req rose %0d cycles after the por_n pin",
             cmb_tb_top.u_fuse.req_rise_cycle - release_cycle);

    wait_repair_idle(5000, data);
    watch_repair = 0;
    void'(repair.load_frame(build_frame(fused)));
    check("REPAIR_STATUS after the autoload", data, 32'h0000_0102);
    check("fuse loads", cmb_tb_top.u_fuse.loads, loads + 1);
    check("mem_repair update cycle", repair_change_cycle,
          cmb_tb_top.u_fuse.first_shift_cycle + 1042);
    read_reg(SCHED_STATUS, data);
    check("SCHED_STATUS after the autoload", data, 32'h0000_0020);
    foreach (fused[r]) check($sformatf("repair register %0d after the autoload", r),
                             repair.registers[r], normalize(repair_type(r), fused[r]));
    check_repair_registers("after the autoload", 24'hFF_FFFF);
  endtask

  // March C- of all 64 SRAMs in one parallel start of the four sequencers.
  // A rerun takes w0, r0 w1, r1 instead, which reads every cell as 0 and as 1
  // and so still sees each stuck cell of the flow, in 4N cycles instead of 10N.
  task automatic field_run_now(bit [31:0] extra, bit expect_fail, bit rerun);
    run_config cfgs[$];
    run_plan plans[$];
    bit [31:0] status;
    bit [4:0] failed = '0;
    element_t rerun_elements[$];
    rerun_elements.push_back(element('{OP_W0}));
    rerun_elements.push_back(element('{OP_R0, OP_W1}));
    rerun_elements.push_back(element('{OP_R1}));
    for (int g = 0; g < GROUPS; g++) begin
      run_config cfg = march_run(g, 16'hFFFF);
      run_plan plan;
      if (rerun) set_program(cfg, rerun_elements);
      cfg.analysis = (extra & RUN_ANALYSIS) != 0;
      cfg.apply_end = (extra & RUN_APPLY_END) != 0;
      plan = new(cfg);
      cfgs.push_back(cfg);
      plans.push_back(plan);
      configure(cfg);
    end
    start_and_wait(cfgs, 0, expect_fail, 2000, status);

    foreach (plans[k]) begin
      check_group(plans[k], 0);
      if (models[plans[k].cfg.group].fail) failed[plans[k].cfg.group] = 1'b1;
    end
    check("SCHED_STATUS after the run", status & 32'hFFFF_FFCF, sched_status(5'h0F, failed));
    check("bist_done after the run", cmb_tb_top.bist_done, 1);
    check("bist_fail after the run", cmb_tb_top.bist_fail, failed != 0);
    check_repair_registers("after the run", 24'hFF_FFFF);
    for (int g = 0; g < 3; g++) check_collar_repair("after the run", g, 16'h00FF);
  endtask

  bit [31:0] field_extra;
  bit field_expect_fail;
  bit field_rerun;
  int unsigned field_runs_requested = 0;
  int unsigned field_runs_served = 0;

  initial begin
    forever begin
      wait (field_runs_requested != field_runs_served);
      field_run_now(field_extra, field_expect_fail, field_rerun);
      field_runs_served++;
    end
  end

  task automatic field_run(bit [31:0] extra, bit expect_fail, bit rerun = 0);
    field_extra = extra;
    field_expect_fail = expect_fail;
    field_rerun = rerun;
    field_runs_requested++;
    wait (field_runs_served == field_runs_requested);
  endtask

  // Every collar passed, except those named
  function automatic void field_check_passed(string when, bit [63:0] failing);
    for (int i = 0; i < SRAM_INSTANCES; i++) begin
      collar_model collar = models[cmb_tb_pkg::cmb_inst_group(i)].collars[cmb_tb_pkg::cmb_inst_collar(i)];
      if (failing[i])
        check_true($sformatf("%s: instance %0d fails", when, i), collar.fail);
      else
        check_true($sformatf("%s: instance %0d passes", when, i), collar.passed);
    end
  endfunction

  // Power-on flow with a fused image that repairs every fault
  task automatic test_field_flow();
    field_image_t fused;
    flash_config flash_cfg = flash_short_config(3'b011);
    flash_run_model flash_model;

    field_fused(fused);
    cmb_tb_pkg::load_fault_file("dv/tests/cases/field_flow.flt");
    cmb_tb_top.u_fuse.preload(build_frame(fused));
    field_power_on(fused);

    field_run(RUN_ANALYSIS | RUN_APPLY_END, 0);
    field_check_passed("first run", '0);
    foreach (fused[r]) check($sformatf("repair register %0d after apply at end", r),
                             repair.registers[r], fused[r]);

    // Flash read of both banks, erased after start-up
    flash_fresh_banks();
    flash_cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0000, 16'h00FF);
    flash_cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES);
    flash_run("read of both banks", flash_cfg, flash_model);
    check("flash read result", flash_model.result, cmb_ref_flash_pkg::RESULT_PASS);

    field_run(RUN_ANALYSIS, 0, 1);
    field_check_passed("rerun", '0);
    check("flash model errors", cmb_tb_flash_pkg::flash_errors, 0);
    check("fuse model errors", cmb_tb_top.u_fuse.errors, 0);
  endtask

  // A new fault that a free spare covers, stored to the fuse and loaded at
  // the next power-on
  task automatic test_field_new_fault();
    field_image_t fused;
    field_image_t expected;
    bit [31:0] status;
    int unsigned stores = cmb_tb_top.u_fuse.stores;
    string why;

    field_fused(fused);
    cmb_tb_pkg::load_fault_file("dv/tests/cases/field_flow.flt");
    cmb_tb_pkg::load_fault_file("dv/tests/cases/field_new_fault.flt");
    cmb_tb_top.u_fuse.preload(build_frame(fused));
    field_power_on(fused);

    field_run(RUN_ANALYSIS, 1);
    field_check_passed("analysis run", 64'h10);
    $display("RESULT new fault, analyser 4: %s", repair.analysers[4].text());
    check("analyser 4 result", repair.analysers[4].result(), bundle(2'b11, 100, 700, 2'b00, 0, 0));

    expected = fused;
    expected[4] = bundle(2'b11, 100, 700, 2'b00, 0, 0);
    set_mask(24'hFF_FFFF);
    command(CMD_APPLY);
    foreach (expected[r]) check($sformatf("repair register %0d after APPLY", r),
                                repair.registers[r], expected[r]);
    check_repair_registers("after APPLY", 24'hFF_FFFF);
    check_collar_repair("after APPLY", 0, 16'h00FF);

    command(CMD_STORE);
    wait_repair_idle(20000, status);
    check("REPAIR_STATUS after STORE, loaded kept from the autoload", status, 32'h0000_0222);
    check("fuse stores", cmb_tb_top.u_fuse.stores, stores + 1);
    if (!field_frame_matches(cmb_tb_top.u_fuse.image, expected, why))
      fail_case("stored fuse image", "frame of the new repair", why);
    check("stored image against the model", cmb_tb_top.u_fuse.image == repair.store_frame(), 1);

    field_power_on(expected);
    field_run(RUN_ANALYSIS, 0, 1);
    field_check_passed("rerun after the autoload", '0);
    check("fuse model errors", cmb_tb_top.u_fuse.errors, 0);
  endtask

  // Registers at their reset values, and the repair window against the model
  task automatic field_check_reset_state(string when, bit power_on);
    bit [63:0] wide;
    check_reg({when, ": SCHED_STATUS"}, SCHED_STATUS, 32'h0);
    check_reg({when, ": SCHED_CTRL"}, SCHED_CTRL, 32'h0000_1F00);
    check_reg({when, ": BUDGET"}, BUDGET, 32'h0000_FFFF);
    check_reg({when, ": IRQ_STATUS"}, IRQ_STATUS, 32'h0);
    check_reg({when, ": WEIGHT0"}, WEIGHT_BASE, 32'h0101_0101);
    for (int n = 0; n < 5; n++)
      check_reg($sformatf("%s: DEMAND%0d", when, n), DEMAND_BASE + 4 * n, 32'h0);
    for (int g = 0; g < GROUPS; g++) begin
      check_reg($sformatf("%s: SEQ_STATUS group %0d", when, g), seq_reg(g, SEQ_STATUS), 32'h0);
      check_reg($sformatf("%s: RUN_CFG group %0d", when, g), seq_reg(g, RUN_CFG), 32'h0);
      check_reg($sformatf("%s: COLLAR_EN group %0d", when, g), seq_reg(g, COLLAR_EN),
                g == 2 ? 32'h3_FFFF : 32'hFFFF);
      check_reg($sformatf("%s: DONE_MAP group %0d", when, g), seq_reg(g, DONE_MAP), 32'h0);
      check_reg($sformatf("%s: FAIL_MAP group %0d", when, g), seq_reg(g, FAIL_MAP), 32'h0);
      check_reg($sformatf("%s: CYCLE_LO group %0d", when, g), seq_reg(g, CYCLE_LO), 32'h0);
    end
    ring_read(0, 8, REG_STATUS, wide);
    check({when, ": STATUS group 0 collar 8"}, wide, 0);
    ring_read(3, 8, REG_EXEC, wide);
    check({when, ": EXEC_STATUS group 3 collar 8"}, wide, 0);

    check_reg({when, ": FL_CTRL"}, cmb_ref_flash_pkg::FL_CTRL, 32'h3);
    check_reg({when, ": FL_STATUS"}, cmb_ref_flash_pkg::FL_STATUS, 32'h0);
    check_reg({when, ": FL_RANGE0"}, cmb_ref_flash_pkg::FL_RANGE0, 32'hFFFF_0000);
    check_reg({when, ": FL_READ_WAIT"}, cmb_ref_flash_pkg::FL_READ_WAIT, 32'd12);
    for (int b = 0; b < 2; b++)
      check_reg($sformatf("%s: FL_BANK_STATUS%0d", when, b),
                cmb_ref_flash_pkg::FL_BANK_STATUS0 + 16 * b, 32'h0);

    check_reg({when, ": REPAIR_MASK"}, REPAIR_MASK, power_on ? 32'h00FF_FFFF : 32'h00F0_F0F0);
    check_reg({when, ": REPAIR_TIMEOUT"}, REPAIR_TIMEOUT, power_on ? 32'h00FF_FFFF : 32'h0000_1234);
    check_reg({when, ": REPAIR_STATUS"}, REPAIR_STATUS, power_on ? 32'h0 : {20'b0, 4'(CMD_CLEAR), 8'h00});
    check_repair_registers(when, 24'hFF_FFFF);
    check_collar_repair(when, 0, 16'h00F0);

    check({when, ": bist_busy"}, cmb_tb_top.bist_busy, 0);
    check({when, ": bist_done"}, cmb_tb_top.bist_done, 0);
    check({when, ": bist_fail"}, cmb_tb_top.bist_fail, 0);
    check({when, ": irq"}, cmb_tb_top.irq, 0);
    check({when, ": mem_test"}, cmb_tb_top.mem_test, '0);
    check({when, ": fl_test"}, cmb_tb_top.fl_test, '0);
  endtask

  // Pins while the clk domain is in reset
  task automatic field_check_in_reset(string when, bit power_on, logic [1007:0] held);
    bit [31:0] data;
    bit error;
    cmb_tb_top.wait_cycles(3);
    check({when, ": mem_test"}, cmb_tb_top.mem_test, '0);
    check({when, ": fl_test"}, cmb_tb_top.fl_test, '0);
    check({when, ": fl_pulse"}, cmb_tb_top.fl_pulse, '0);
    check({when, ": bist_busy"}, cmb_tb_top.bist_busy, 0);
    check({when, ": bist_done"}, cmb_tb_top.bist_done, 0);
    check({when, ": bist_fail"}, cmb_tb_top.bist_fail, 0);
    check({when, ": irq"}, cmb_tb_top.irq, 0);
    check({when, ": fuse_req"}, cmb_tb_top.fuse_req, 0);
    check_true({when, ": mem_repair"}, cmb_tb_top.mem_repair === (power_on ? '0 : held));

    // Functional side straight through to the macros and banks
    @(negedge cmb_tb_top.clk);
    for (int k = 0; k < $bits(cmb_tb_top.func_addr); k += 32) cmb_tb_top.func_addr[k+:32] = $urandom;
    for (int k = 0; k < $bits(cmb_tb_top.func_wdata); k += 32) cmb_tb_top.func_wdata[k+:32] = $urandom;
    for (int k = 0; k < $bits(cmb_tb_top.func_bmask); k += 32) cmb_tb_top.func_bmask[k+:32] = $urandom;
    cmb_tb_top.flf_addr = $urandom;
    cmb_tb_top.flf_wdata = {$urandom, $urandom, $urandom, $urandom};
    @(negedge cmb_tb_top.clk);
    check_true({when, ": mem_me follows func_me"}, cmb_tb_top.mem_me === cmb_tb_top.func_me);
    check_true({when, ": mem_we follows func_we"}, cmb_tb_top.mem_we === cmb_tb_top.func_we);
    check_true({when, ": mem_addr follows func_addr"}, cmb_tb_top.mem_addr === cmb_tb_top.func_addr);
    check_true({when, ": mem_wdata follows func_wdata"}, cmb_tb_top.mem_wdata === cmb_tb_top.func_wdata);
    check_true({when, ": mem_bmask follows func_bmask"}, cmb_tb_top.mem_bmask === cmb_tb_top.func_bmask);
    check_true({when, ": fl_addr follows flf_addr"}, cmb_tb_top.fl_addr === cmb_tb_top.flf_addr);
    check_true({when, ": fl_wdata follows flf_wdata"}, cmb_tb_top.fl_wdata === cmb_tb_top.flf_wdata);
    check_true({when, ": fl_cmd_valid follows flf_cmd_valid"},
               cmb_tb_top.fl_cmd_valid === cmb_tb_top.flf_cmd_valid);
    cmb_tb_top.func_addr = '0;
    cmb_tb_top.func_wdata = '0;
    cmb_tb_top.func_bmask = '0;
    cmb_tb_top.flf_addr = '0;
    cmb_tb_top.flf_wdata = '0;

    cmb_tb_top.u_apb.read(ID, data, error);
    check({when, ": APB read in reset, error"}, error, 1);
  endtask

  // One reset alone while all five controllers run, with an APB access and
  // a TAP scan in the first cycle after it
  task automatic field_reset(int kind);
    string name = kind == RESET_RST ? "rst_n" : kind == RESET_POR ? "por_n" : "trst_n";
    bit power_on = kind == RESET_POR;
    bit [15:0] collars[GROUPS] = '{16'h0110, 16'h0300, 16'h0101, 16'h0110};
    run_plan plans[$];
    flash_config flash_cfg = flash_short_config(3'b011);
    flash_run_model flash_model;
    logic [1007:0] held;
    logic [63:0] dout;
    logic [31:0] tap_data;
    bit tap_error;
    bit [31:0] data;
    bit [31:0] status;
    bit error;
    int polls = 0;

    // Soft repair, a command code and register values away from reset
    resource_write(5, bundle(2'b01, 40, 0, 2'b10, 0, 60));
    set_mask(24'h00_0001);
    command(CMD_CLEAR);
    set_mask(24'hF0_F0F0);
    write_reg(REPAIR_TIMEOUT, 32'h0000_1234);
    write_reg(IRQ_ENABLE, 32'h1);
    write_reg(BUDGET, 32'h0000_00FF);
    write_reg(WEIGHT_BASE, 32'h0101_0201);

    // All five controllers, with analysis in groups 0 and 2
    for (int g = 0; g < GROUPS; g++) begin
      run_config cfg = march_run(g, collars[g]);
      run_plan plan;
      cfg.analysis = g == 0 || g == 2;
      plan = new(cfg);
      plans.push_back(plan);
      configure(cfg);
    end
    flash_cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0000, 16'h07FF);
    flash_cfg.steps[0] = flash_step(cmb_ref_flash_pkg::OP_READ, cmb_ref_flash_pkg::PATTERN_ONES);
    flash_model = new(flash_cfg);
    flash_write_config(flash_cfg);
    cmb_tb_flash_pkg::clear_pin_events();
    cmb_tb_pkg::clear_pin_log();
    write_reg(SCHED_CTRL, 32'h0000_1F05);
    cmb_tb_top.wait_cycles(2000);
    check("bist_busy before the reset", cmb_tb_top.bist_busy, 1);
    check("fl_test before the reset", cmb_tb_top.fl_test, 2'b11);
    for (int g = 0; g < GROUPS; g++)
      check($sformatf("mem_test group %0d before the reset", g),
            cmb_tb_top.mem_test[16*g+:16], collars[g]);
    held = cmb_tb_top.mem_repair;

    if (kind == RESET_TRST) begin
      cmb_tb_top.u_tap.trst_reset();
      check("bist_busy across trst_n", cmb_tb_top.bist_busy, 1);
      // The driver returns one TCK after the pin rises, which may be before
      // the TAP's second rising edge, so we wait for that edge. TMS stays
      // high until then, because the TAP has not been used since power-on.
      @(posedge cmb_tb_top.tck);
    end else begin
      fork
        if (power_on) cmb_tb_top.por_reset(0, 40);
        else cmb_tb_top.warm_reset(40);
        field_check_in_reset({"in ", name}, power_on, held);
      join
      // Past the synchronizer's first edge, so the setup phase follows the second
      cmb_tb_top.wait_cycles(1);
    end

    // First cycle after the reset
    fork
      begin
        cmb_tb_top.u_apb.read(IRQ_ENABLE, data, error);
        check($sformatf("APB read right after %s, error", name), error, 0);
        check($sformatf("APB read right after %s, IRQ_ENABLE", name), data,
              kind == RESET_TRST ? 32'h1 : 32'h0);
      end
      begin
        if (kind == RESET_TRST) begin
          cmb_tb_top.u_tap.dr_scan(32, 64'd0, dout);
          check("DR scan right after trst_n reads IDCODE", dout[31:0], IDCODE_VALUE);
        end
        cmb_tb_top.u_tap.reg_access(0, REPAIR_MASK, 0, tap_data, tap_error);
        check($sformatf("TAP access right after %s, error", name), tap_error, 0);
        check($sformatf("TAP access right after %s, REPAIR_MASK", name), tap_data,
              power_on ? 32'h00FF_FFFF : 32'h00F0_F0F0);
      end
    join

    if (kind == RESET_TRST) begin
      // Nothing in the clk domain saw it, so the run ends as it would have
      check("mem_test across trst_n", cmb_tb_top.mem_test[15:0], collars[0]);
      do begin
        cmb_tb_top.wait_cycles(2000);
        read_reg(SCHED_STATUS, status);
        polls++;
      end while (!status[1] && polls < 1000);
      check("SCHED_STATUS after the run across trst_n", status & 32'hFFFF_FFCF,
            sched_status(5'h1F, 5'h00));
      check("irq at the end of the run", cmb_tb_top.irq, 1);
      foreach (plans[k]) check_group(plans[k], 0);
      flash_model.run();
      flash_check("run across trst_n", flash_model, status);
      check_repair_registers("after the run across trst_n", 24'hFF_FFFF);
      check_reg("REPAIR_MASK after trst_n", REPAIR_MASK, 32'h00F0_F0F0);
      check_reg("BUDGET after trst_n", BUDGET, 32'h0000_00FF);
    end else begin
      if (power_on) repair.power_on();
      else repair.warm_reset();
      for (int g = 0; g < GROUPS; g++) models[g].reset();
      field_check_reset_state($sformatf("after %s", name), power_on);

      // A new run of a sequencer and of the flash controller
      begin
        run_plan plan;
        run_one(single_collar(0, 8, 0), 1, plan);
        check_true($sformatf("collar 8 passes after %s", name), models[0].collars[8].passed);
      end
      flash_cfg.range[0] = cmb_ref_flash_pkg::range_word(16'h0000, 16'h001F);
      flash_run($sformatf("read after %s", name), flash_cfg, flash_model);
      check($sformatf("flash read after %s", name), flash_model.result,
            cmb_ref_flash_pkg::RESULT_PASS);
    end
    check("flash model errors", cmb_tb_flash_pkg::flash_errors, 0);
    check("fuse model errors", cmb_tb_top.u_fuse.errors, 0);
  endtask

  // All five tests run in one process, so that each body is built once
  int field_test_code;
  int unsigned field_tests_requested = 0;
  int unsigned field_tests_served = 0;

  initial begin
    forever begin
      wait (field_tests_requested != field_tests_served);
      repair.power_on();
      case (field_test_code)
        0: test_field_flow();
        1: test_field_new_fault();
        default: field_reset(field_test_code - 2);
      endcase
      field_tests_served++;
    end
  end

  task automatic field_test(int code);
    field_test_code = code;
    field_tests_requested++;
    wait (field_tests_served == field_tests_requested);
  endtask

  `CMB_LISTED_TEST("field_flow", field_test(0))
  `CMB_LISTED_TEST("field_flow_new_fault", field_test(1))
  `CMB_LISTED_TEST("field_reset_rst", field_test(2 + RESET_RST))
  `CMB_LISTED_TEST("field_reset_por", field_test(2 + RESET_POR))
  `CMB_LISTED_TEST("field_reset_trst", field_test(2 + RESET_TRST))
