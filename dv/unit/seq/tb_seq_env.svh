// Register driver and tests of the sequencer testbench
class tb_seq_env #(
    int GROUP = 0,
    int COLLARS = 16
) extends tb_seq_model #(GROUP, COLLARS);

  // Register port driver
  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output bit error, output logic [31:0] rdata);
    int waited = 0;
    vif.s_reg_valid <= 1;
    vif.s_reg_write <= write;
    vif.s_reg_addr  <= addr;
    vif.s_reg_wdata <= wdata;
    @(posedge vif.clk);
    vif.s_reg_valid <= 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!vif.s_reg_done && waited < REG_TIMEOUT);
    check(vif.s_reg_done, $sformatf("register 0x%03h not answered", addr));
    error = vif.s_reg_error;
    rdata = vif.s_reg_rdata;
    if (write) check(rdata == 0, "write returned data");
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] wdata,
                           input bit expect_error = 0);
    bit error;
    logic [31:0] rdata;
    reg_access(1, addr, wdata, error, rdata);
    check(error == expect_error, $sformatf(
          "write 0x%03h = 0x%08h: error %0d, expected %0d", addr, wdata, error, expect_error));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] rdata,
                          input bit expect_error = 0);
    bit error;
    reg_access(0, addr, 0, error, rdata);
    check(error == expect_error, $sformatf(
          "read 0x%03h: error %0d, expected %0d", addr, error, expect_error));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    check(rdata == expected, $sformatf(
          "read 0x%03h = 0x%08h, expected 0x%08h", addr, rdata, expected));
  endtask

  // Configuration
  task automatic configure(input int program_index, input bit run_sequential, input int enable,
                           input int pause0 = 0, input int pause1 = 0, input int pause2 = 0,
                           input bit run_transparent = 0, input logic [4:0] options = 0,
                           input bit run_ecc = 0);
    program_select = program_index;
    sequential = run_sequential;
    transparent = run_transparent;
    ecc = run_ecc;
    run_options = options;
    collar_enable = enable & COLLAR_MASK;
    pause[0] = pause0;
    pause[1] = pause1;
    pause[2] = pause2;
    reg_write(RUN_CFG, {22'd0, run_ecc, run_transparent, options, run_sequential,
                        2'(program_index)});
    reg_write(COLLAR_EN, enable);
    reg_write(PAUSE0, pause0);
    reg_write(PAUSE0 + 4, pause1);
    reg_write(PAUSE0 + 8, pause2);
  endtask

  task automatic write_element(input int e, input logic [25:0] cfg, input logic [31:0] ops);
    user_cfg[e] = cfg;
    user_ops[e] = ops;
    reg_write(ELEM_BASE + 12'(8 * e), {6'd0, cfg});
    reg_write(ELEM_BASE + 12'(8 * e + 4), ops);
  endtask

  task automatic write_length(input int length);
    user_length = length;
    reg_write(PROG_LENGTH, length);
  endtask

  // Run and check one program
  task automatic run_checked(input int abort_after = -1, input int watchdog = 4000000);
    int waited = 0;
    logic [31:0] status;
    logic [31:0] value;
    build_expectation();
    repeat (3) @(posedge vif.clk);
    check(vif.seq_sequential == (sequential || program_has_diagnosis()), "seq_sequential");
    check(vif.seq_collar_enable == collars_t'(run_collars()), "seq_collar_enable");
    reg_expect(PROG_SUMMARY, 32'(program_summary()));
    model_on = 1;
    start_cycle = -1;
    abort_cycle = -1;
    run_ended = 0;
    vif.ctrl_start <= 1;
    vif.cfg_locked <= 1;
    @(posedge vif.clk);
    vif.ctrl_start <= 0;
    if (abort_after >= 0) begin
      repeat (abort_after) @(posedge vif.clk);
      vif.ctrl_abort <= 1;
      @(posedge vif.clk);
      vif.ctrl_abort <= 0;
    end
    while (!run_ended && waited < watchdog) begin
      @(posedge vif.clk);
      waited++;
    end
    // A run that never ends would make every later run wait out the watchdog
    if (!run_ended) begin
      $display("TEST FAILED run did not end within %0d cycles (watchdog)", watchdog);
      $finish;
    end
    vif.cfg_locked <= 0;
    repeat (2) @(posedge vif.clk);

    // Status after the run
    reg_read(SEQ_STATUS, status);
    check(status[0] == 0 && status[1] == 1, $sformatf("SEQ_STATUS 0x%08h busy or done", status));
    check(status[2] == expect_fail, "SEQ_STATUS.fail");
    check(status[3] == (abort_cycle >= 0), "SEQ_STATUS.aborted");
    check(status[4] == (expected_invalid != 0), "SEQ_STATUS.invalid");
    check(status[5] == (program_reads() > 64), "SEQ_STATUS.truncated");
    check(status[9] == expect_corrected, $sformatf("SEQ_STATUS.corrected %0d, expected %0d",
                                                   status[9], expect_corrected));
    // The collar field is defined for sequential runs only
    if (passes.size() > 0 && abort_cycle < 0) begin
      check(status[22:20] == 3'(passes[pass_index].mem_type), "SEQ_STATUS.type");
      if (sequential || program_has_diagnosis()) begin
        check({status[23], status[19:16]} == 5'(passes[pass_index].collar), "SEQ_STATUS.collar");
      end
    end
    reg_expect(INVALID_MAP, 32'(expected_invalid));
    reg_expect(FAIL_MAP, 32'(expect_fail_map));
    reg_expect(DONE_MAP, 32'(expect_done_map));
    if (abort_cycle < 0) begin
      if (passes.size() > 0) reg_expect(CYCLE_LO, last_pass_slots);
      reg_read(CYCLE_HI, value);
    end
    model_on = 0;
    $display("group %0d: run of %0d passes ended at cycle %0d after %0d stall cycles", GROUP,
             passes.size(), cycle, stall_count);
  endtask

  // Random user programs
  function automatic logic [25:0] random_cfg(int t_hint, bit allow_diag);
    logic [25:0] cfg = 0;
    int op_count = $urandom_range(0, 8);
    if ($urandom_range(0, 5) == 0) op_count = 0;
    cfg[3:0] = op_count;
    cfg[4] = $urandom_range(0, 1);
    cfg[6:5] = $urandom_range(0, 2);
    cfg[8:7] = $urandom_range(0, 2);
    cfg[12:9] = $urandom_range(0, 3);
    cfg[15:13] = $urandom_range(0, 5);
    cfg[16] = $urandom_range(0, 1);
    cfg[18:17] = $urandom_range(0, 3);
    cfg[22:19] = $urandom_range(0, 3) == 0 ? $urandom_range(0, 2) : 0;
    cfg[23] = allow_diag && $urandom_range(0, 3) == 0;
    if (op_count == 0 && cfg[18:17] == 0 && $urandom_range(0, 1)) cfg[18:17] = 1;
    return cfg;
  endfunction

  function automatic logic [31:0] random_ops();
    logic [31:0] ops = 0;
    for (int j = 0; j < 8; j++) begin
      logic [3:0] nibble = 4'($urandom_range(0, 15));
      if (!nibble[0]) nibble[2] = 0;
      if ($urandom_range(0, 3) != 0) nibble[3] = 0;
      ops[4*j+:4] = nibble;
    end
    return ops;
  endfunction

  // Enables that keep the run short, with type A only now and then
  function automatic int random_enable();
    int enable = $urandom_range(0, (1 << ROW_COLLARS) - 1);
    if (GROUP <= 1 && COLLARS > 4 && $urandom_range(0, 3) != 0) enable &= 16'hFFF0;
    if ($urandom_range(0, 7) == 0) enable = 0;
    return enable;
  endfunction

  task automatic random_program(bit allow_diag);
    int length = $urandom_range(1, 4);
    for (int e = 0; e < length; e++) begin
      write_element(e, random_cfg(0, allow_diag), random_ops());
      $display("group %0d: element %0d ELEM_CFG %06h ELEM_OPS %08h", GROUP, e, user_cfg[e],
               user_ops[e]);
    end
    write_length(length);
  endtask

  // One collar late in the group, and a few short ones
  function automatic int last_enable();
    if (COLLARS < ROW_COLLARS) return 1 << (COLLARS - 1);
    return GROUP <= 1 ? 16'h0100 : 16'h8000;
  endfunction

  function automatic int short_enable();
    if (COLLARS < ROW_COLLARS) return COLLAR_MASK;
    return GROUP <= 1 ? 16'h0F00 : 16'h00FF;
  endfunction

  // Every collar of the group's row
  function automatic int all_enable();
    return (1 << ROW_COLLARS) - 1;
  endfunction

  // RING_CTRL collar field: bits 3:0 and collar_high in bit 7
  function automatic int ring_collar_field(int collar);
    return ((collar >> 4) << 7) | (collar & 15);
  endfunction

  // Tests
  task automatic test_default(input int program_index, input bit run_sequential);
    configure(program_index, run_sequential, all_enable(), 40, 0, 0);
    run_checked();
  endtask

  task automatic test_random();
    for (int run = 0; run < 6; run++) begin
      int pauses[3];
      for (int p = 0; p < 3; p++) pauses[p] = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 50);
      random_program(run % 2 == 1);
      configure(2, $urandom_range(0, 1), random_enable(), pauses[0], pauses[1], pauses[2]);
      run_checked();
    end
  endtask

  // Masked operations are invalid without a bit mask (C and F), and
  // column-fast stride 2 is invalid below a column mux of 8. A parallel run
  // loses whole types, and a sequential run keeps exactly one invalid collar.
  task automatic test_invalid();
    logic [25:0] cfg;
    for (int variant = 0; variant < 4; variant++) begin
      bit run_sequential = variant % 2;
      int enable = GROUP <= 1 && COLLARS > 4 ? 16'hFFF0 : all_enable();
      bit kept = 0;
      if (variant < 2) begin
        write_element(0, 24'h000002, 32'h0000_0D08);
        write_element(1, 24'h000011, 32'h0000_0005);
        write_length(2);
      end else begin
        cfg = 24'h000002 | (24'd1 << 5) | (24'd2 << 7) | (24'd2 << 9);
        write_element(0, cfg, 32'h0000_0052);
        write_length(1);
      end
      program_select = 2;
      load_program();
      for (int c = 0; c < COLLARS; c++) begin
        if (enable[c] && !collar_valid(c)) begin
          if (run_sequential && kept) enable[c] = 0;
          kept = 1;
        end
      end
      configure(2, run_sequential, enable);
      run_checked();
    end

    // In a small group every collar can be invalid at once: a row stride as
    // wide as collar 0's rows leaves the run without a pass
    if (COLLARS < ROW_COLLARS) begin
      cfg = 24'h000002 | (24'd2 << 7) | (24'(cmb_type_row_bits(type_of(0))) << 9);
      write_element(0, cfg, 32'h0000_0052);
      write_length(1);
      for (int variant = 0; variant < 2; variant++) begin
        configure(2, variant, COLLAR_MASK);
        run_checked();
        check(expected_invalid[0] && passes.size() == 0, "collar 0 not invalid");
      end
    end
  endtask

  task automatic test_pause();
    write_element(0, 24'h000001, 32'h0000_0000);
    write_element(1, 24'h000000 | (24'd15 << 19) | (24'd2 << 17), 32'h0000_0000);
    write_element(2, 24'h000001, 32'h0000_0005);
    write_length(3);
    configure(2, 1, last_enable(), 0, 53, 0);
    run_checked();
    check(passes[0].count == 2 * rows_of(passes[0].mem_type) * cols_of(passes[0].mem_type
          ) * banks_of(passes[0].mem_type) + 16 * 53, "pause slot count");
  endtask

  // An element of k operations on type A spans k x N issue cycles, also in
  // an ECC run
  task automatic test_timing(input bit run_ecc = 0);
    int span;
    if (GROUP > 1) return;
    write_element(0, 24'h000003, 32'h0000_0752);
    write_element(1, 24'h000014, 32'h0000_2755);
    write_element(2, 24'h000002, 32'h0000_0075);
    write_length(3);
    configure(2, 0, 16'h000F, 0, 0, 0, 0, 0, run_ecc);
    measure_element = 1;
    run_checked();
    span = measure_last - measure_first + 1;
    check(span == 4 * 16384, $sformatf("element 1 issued over %0d cycles", span));
    $display(
        "group %0d: element of 4 x 16384 operations on type A issued over %0d cycles, last compare register %0d cycles after its first issue",
        GROUP, span, span - 1 + 3 + latency_of(0));
    measure_element = -1;
  endtask

  task automatic test_abort();
    for (int run = 0; run < 3; run++) begin
      configure(run == 1 ? 1 : 0, run == 2, all_enable(), 20);
      run_checked($urandom_range(5, 20000));
    end
    configure(0, 0, 16'h0F00);
    run_checked();
  endtask

  task automatic test_credit();
    // Diagnosis elements with up to 8 compare reads per address
    write_element(0, 24'h800001, 32'h0000_0000);
    write_element(1, 24'h800008, 32'h5555_5555);
    write_element(2, 24'h800015, 32'h0007_5757);
    write_element(3, 24'h000002, 32'h0000_0075);
    write_length(4);
    configure(2, 0, COLLARS < ROW_COLLARS ? COLLAR_MASK : GROUP <= 1 ? 16'h0300 : 16'hC000);
    credit_hold  = 1;
    pool_release = 10;
    run_checked();
    check(stall_count > 100, $sformatf("only %0d stall cycles", stall_count));
    pool_release = 60;
    run_checked();
    credit_hold = 0;
  endtask

  task automatic ring_access(input int collar, input int reg_index, input bit write,
                             input logic [63:0] data, input bit expect_refused = 0);
    logic [31:0] value;
    int waited = 0;
    int commands;
    int shifts;
    int updates;
    if (write) begin
      reg_write(RING_DATA_LO, data[31:0]);
      reg_write(RING_DATA_HI, data[63:32]);
    end
    commands = ring_commands;
    shifts = ring_shifts;
    updates = ring_updates;
    reg_write(RING_CTRL, (1 << 9) | (int'(write) << 8) | (reg_index << 4) | ring_collar_field(collar),
              expect_refused);
    do begin
      reg_read(RING_CTRL, value);
      waited++;
    end while (value[16] && waited < 100);
    check(!value[16], "ring access did not end");
    check(value[17] == expect_refused, "RING_CTRL.error");
    if (expect_refused) begin
      check(ring_commands == commands, "refused ring start moved the ring");
    end else begin
      // Select scan of two stages a collar, then every other collar's bypass
      // around the addressed register
      check(ring_shifts - shifts == 2 * COLLARS + 2 * COLLARS - 1 + REG_LENGTH[reg_index],
            $sformatf("ring access of collar %0d reg %0d: %0d shifts", collar, reg_index,
                      ring_shifts - shifts));
      check(ring_updates - updates == 1 + int'(write), "ring updates");
    end
  endtask

  // A start that writes a read-only register fails as a register write and
  // leaves RING_CTRL.error alone
  task automatic ring_read_only_write(input int collar, input int reg_index);
    logic [31:0] value;
    int commands = ring_commands;
    logic [63:0] original = ring_value[collar][reg_index];
    reg_write(RING_CTRL, (1 << 9) | (1 << 8) | (reg_index << 4) | ring_collar_field(collar), 1);
    repeat (40) @(posedge vif.clk);
    reg_read(RING_CTRL, value);
    check(!value[16] && !value[17], $sformatf("RING_CTRL 0x%08h after a read-only start", value));
    check(ring_commands == commands, "read-only ring start moved the ring");
    check(ring_value[collar][reg_index] == original, "read-only ring register written");
  endtask

  task automatic test_ring();
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] data;
    int read_only_a = 3 % COLLARS;
    int read_only_b = 12 % COLLARS;
    for (int c = 0; c < COLLARS; c++) begin
      for (int r = 1; r <= 7; r++) begin
        ring_value[c][r] = {$urandom, $urandom} & (REG_LENGTH[r] == 64 ? '1
          : (64'd1 << REG_LENGTH[r]) - 1);
      end
    end

    // Reads of every register of a few collars, and SELECT left on the collar
    for (int k = 0; k < 6; k++) begin
      int c = k == 0 ? 0 : k == 1 ? COLLARS - 1 : $urandom_range(0, COLLARS - 1);
      for (int r = 1; r <= 7; r++) begin
        ring_access(c, r, 0, 0);
        reg_read(RING_DATA_LO, low);
        reg_read(RING_DATA_HI, high);
        check({high, low} == ring_value[c][r], $sformatf(
              "ring read collar %0d reg %0d: %h, expected %h", c, r, {high, low}, ring_value[c][r]
              ));
        for (int other = 0; other < COLLARS; other++) begin
          check(select_hold[other] == (other == c), "SELECT pattern after access");
        end
      end
    end

    // Writes while idle
    for (int k = 0; k < 4; k++) begin
      int c = $urandom_range(0, COLLARS - 1);
      int r = k % 2 == 0 ? 4 : 5;
      data = {$urandom, $urandom};
      ring_access(c, r, 1, data);
      check(ring_value[c][r] == (r == 4 ? {32'd0, data[31:0]} : data), "ring write");
      ring_access(c, r, 0, 0);
      reg_read(RING_DATA_LO, low);
      reg_read(RING_DATA_HI, high);
      check({high, low} == ring_value[c][r], "ring read back");
    end
    data = {$urandom, $urandom} & 64'hFFFF;
    ring_access(0, 1, 1, data);
    check(ring_value[0][1] == data, "STATUS write");

    // A write to ECC clears it
    begin
      int c = $urandom_range(0, COLLARS - 1);
      ring_access(c, 7, 1, 64'hFFFF_FFFF_FFFF_FFFF);
      check(ring_value[c][7] == 0, "ECC write");
      ring_access(c, 7, 0, 0);
      reg_read(RING_DATA_LO, low);
      reg_read(RING_DATA_HI, high);
      check({high, low} == 0, "ECC read after its write");
    end

    // Read-only registers, then bad starts and writes while busy
    ring_read_only_write(read_only_a, 2);
    ring_read_only_write(read_only_b, 3);
    ring_read_only_write(read_only_a, 6);
    reg_write(RING_CTRL, (1 << 9) | (0 << 4) | read_only_a, 1);
    reg_write(RING_CTRL, (1 << 9) | (2 << 4) | read_only_a);
    reg_write(RING_CTRL, (1 << 9) | (2 << 4) | 4, 1);
    reg_write(RING_DATA_LO, 0, 1);
    reg_write(RING_DATA_HI, 0, 1);
    begin
      logic [31:0] value;
      do reg_read(RING_CTRL, value); while (value[16]);
    end

    // A collar the group does not have is refused like a bad register, up
    // to the top of the five-bit index
    begin
      int missing[$];
      if (COLLARS < ROW_COLLARS) missing = '{COLLARS, ROW_COLLARS - 1};
      missing.push_back(ROW_COLLARS);
      missing.push_back(31);
      foreach (missing[i]) begin
        ring_missing_collar(missing[i], 0);
        ring_missing_collar(missing[i], 1);
      end
    end

    if (COLLARS == ROW_COLLARS) test_ring_run_group();
    else test_ring_run_small();
  endtask

  task automatic ring_missing_collar(input int collar, input bit write);
    logic [31:0] value;
    int commands = ring_commands;
    reg_write(RING_CTRL, (1 << 9) | (int'(write) << 8) | (4 << 4) | ring_collar_field(collar), 1);
    repeat (4) @(posedge vif.clk);
    reg_read(RING_CTRL, value);
    check(!value[16] && !value[17], $sformatf("RING_CTRL 0x%08h after a start of collar %0d", value,
                                              collar));
    check(ring_commands == commands, "ring start of a missing collar moved the ring");
  endtask

  // Reads during a run, and refused writes to enabled collars
  task automatic test_ring_run_group();
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] data;
    configure(0, 0, GROUP <= 1 ? 16'hFF0F : 16'h7FFF);
    fork
      run_checked();
      begin
        repeat (20) @(posedge vif.clk);
        ring_access(5, 2, 0, 0);
        reg_read(RING_DATA_LO, low);
        reg_read(RING_DATA_HI, high);
        check({high, low} == ring_value[5][2], "ring read during run");
        ring_access(9, 3, 0, 0);
        reg_read(RING_DATA_LO, low);
        check(low == ring_value[9][3][31:0], "second ring read during run");
        data = ring_value[9][4];
        ring_access(9, 4, 1, 64'h1234, 1);
        check(ring_value[9][4] == data, "refused ring write changed the register");
        ring_access(9, 1, 1, 64'h40, 1);
        ring_access(9, 5, 1, 64'h40, 1);
        data = ring_value[9][7];
        ring_access(9, 7, 1, 64'h0, 1);
        check(ring_value[9][7] == data, "refused ECC write cleared the register");
        ring_access(GROUP <= 1 ? 4 : 15, 4, 1, 64'h5A5A, 0);
        check(ring_value[GROUP<=1?4 : 15][4] == 64'h5A5A, "ring write to a disabled collar");
        ring_read_only_write(9, 2);
        ring_access(9, 6, 0, 0);
        reg_read(RING_DATA_LO, low);
        check(low == ring_value[9][6][31:0], "PREDICTION read during run");
        ring_read_only_write(9, 6);
        ring_access(9, 2, 0, 0);
      end
    join
  endtask

  // The same on a small group: collar 0 runs, and the last collar is left out
  // when there is more than one
  task automatic test_ring_run_small();
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] data;
    int spare = COLLARS - 1;
    configure(0, 0, COLLARS == 1 ? 1 : COLLAR_MASK & ~(16'd1 << spare));
    fork
      run_checked();
      begin
        repeat (20) @(posedge vif.clk);
        for (int r = 1; r <= 6; r++) begin
          ring_access(0, r, 0, 0);
          reg_read(RING_DATA_LO, low);
          reg_read(RING_DATA_HI, high);
          check({high, low} == ring_value[0][r], $sformatf("ring read of reg %0d during run", r));
        end
        data = ring_value[0][4];
        ring_access(0, 4, 1, 64'h1234, 1);
        check(ring_value[0][4] == data, "refused ring write changed the register");
        ring_access(0, 1, 1, 64'h40, 1);
        ring_access(0, 5, 1, 64'h40, 1);
        data = ring_value[0][7];
        ring_access(0, 7, 1, 64'h0, 1);
        check(ring_value[0][7] == data, "refused ECC write cleared the register");
        if (COLLARS > 1) begin
          ring_access(spare, 4, 1, 64'h5A5A, 0);
          check(ring_value[spare][4] == 64'h5A5A, "ring write to a disabled collar");
        end
        ring_access(0, 2, 0, 0);
        ring_read_only_write(0, 3);
        ring_access(0, 3, 0, 0);
      end
    join
  endtask

  task automatic test_regs();
    logic [31:0] value;
    logic [11:0] unmapped[11] = '{
        12'h01C,
        12'h02C,
        12'h04C,
        12'h08C,
        12'h114,
        12'h134,
        12'h154,
        12'h200,
        12'h500,
        12'hB00,
        12'hFFC
    };
    logic [11:0] read_only[7] = '{
        SEQ_STATUS,
        DONE_MAP,
        FAIL_MAP,
        INVALID_MAP,
        CYCLE_LO,
        CYCLE_HI,
        PROG_SUMMARY
    };
    // Reset values
    reg_expect(SEQ_STATUS, 0);
    reg_expect(RUN_CFG, 0);
    reg_expect(COLLAR_EN, 32'(COLLAR_MASK));
    reg_expect(PROG_LENGTH, 1);
    reg_expect(PROG_SUMMARY, 32'h0001_0500);
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], value, 1);
      reg_write(unmapped[i], 32'h1, 1);
    end
    reg_read(12'h006, value, 1);
    reg_write(12'h005, 0, 1);
    foreach (read_only[i]) reg_write(read_only[i], 32'h0, 1);

    // Field checks
    reg_write(RUN_CFG, 3);
    reg_expect(RUN_CFG, 3);
    reg_write(RUN_CFG, 32'hFFFF_FF02);
    reg_expect(RUN_CFG, 32'h0000_0302);
    reg_write(RUN_CFG, 0);
    reg_write(PROG_LENGTH, 0, 1);
    reg_write(PROG_LENGTH, 33, 1);
    reg_write(PROG_LENGTH, 32);
    reg_expect(PROG_LENGTH, 32);
    write_element(3, 24'h12_3456, 32'h7575_7575);
    reg_expect(ELEM_BASE + 24, {6'd0, user_cfg[3]});
    reg_expect(ELEM_BASE + 28, user_ops[3]);
    reg_write(ELEM_BASE + 24, 32'h0000_0009, 1);
    reg_write(ELEM_BASE + 24, 32'h0000_0061, 1);
    reg_write(ELEM_BASE + 24, 32'h0000_0181, 1);
    reg_write(ELEM_BASE + 24, 32'h0000_C001, 1);
    reg_write(ELEM_BASE + 24, 32'h0000_E001, 1);
    reg_write(ELEM_BASE + 24, 32'h0400_0001, 1);
    reg_write(ELEM_BASE + 24, 32'h8000_0001, 1);
    reg_write(ELEM_BASE + 28, 32'h0040_0000, 1);
    reg_expect(ELEM_BASE + 24, {6'd0, user_cfg[3]});
    reg_expect(ELEM_BASE + 28, user_ops[3]);

    // The search and later-match bits are kept
    write_element(3, 26'h300_0012, 32'h0000_007A);
    reg_expect(ELEM_BASE + 24, 32'h0300_0012);
    write_element(3, 26'h100_0001, 32'h0000_000D);
    reg_expect(ELEM_BASE + 24, 32'h0100_0001);

    // RING_CTRL keeps collar_high in bit 7
    reg_write(RING_CTRL, 32'h0000_00A3);
    reg_expect(RING_CTRL, 32'h0000_00A3);
    reg_write(RING_CTRL, 32'h0000_0000);

    // User vectors read 0 beyond the widest word
    for (int k = 0; k < 5; k++) begin
      reg_write(USER_BG_A + 12'(4 * k), 32'hA5A5_0000 | k);
      reg_write(USER_BG_B + 12'(4 * k), 32'h5A5A_0000 | k);
      reg_write(USER_MASK + 12'(4 * k), 32'hFFFF_FFFF);
    end
    for (int k = 0; k < 5; k++) begin
      logic [159:0] wide_a = 0;
      logic [159:0] wide_m = 0;
      for (int j = 0; j < 5; j++) begin
        wide_a[32*j+:32] = 32'hA5A5_0000 | j;
        wide_m[32*j+:32] = 32'hFFFF_FFFF;
      end
      wide_a = wide_a & ((160'd1 << W) - 1);
      wide_m = wide_m & ((160'd1 << W) - 1);
      reg_expect(USER_BG_A + 12'(4 * k), wide_a[32*k+:32]);
      reg_expect(USER_MASK + 12'(4 * k), wide_m[32*k+:32]);
      check(vif.user_bg_a == wide_a[W-1:0] && vif.user_mask == wide_m[W-1:0],
            "user vector outputs");
    end

    // Summary of a user program
    write_element(0, 24'h000002 | (24'd1 << 5), 32'h0000_0085);
    write_element(1, 24'h800003 | (24'd2 << 7) | (24'd5 << 9), 32'h0000_0555);
    write_length(2);
    program_select = 2;
    reg_write(RUN_CFG, 2);
    repeat (3) @(posedge vif.clk);
    reg_expect(PROG_SUMMARY, 32'(program_summary()));
    write_length(32);
    for (int e = 2; e < 32; e++) write_element(e, 24'h000008, 32'h5555_5555);
    repeat (3) @(posedge vif.clk);
    reg_expect(PROG_SUMMARY, 32'(program_summary()));
    reg_read(SEQ_STATUS, value);
    check(value[5], "SEQ_STATUS.truncated");

    // Locked writes
    vif.cfg_locked <= 1;
    @(posedge vif.clk);
    reg_write(RUN_CFG, 0, 1);
    reg_write(COLLAR_EN, 0, 1);
    reg_write(PROG_LENGTH, 1, 1);
    reg_write(PAUSE0, 5, 1);
    reg_write(PAUSE0 + 8, 5, 1);
    reg_write(USER_BG_B, 0, 1);
    reg_write(USER_MASK + 16, 0, 1);
    reg_write(ELEM_BASE, 0, 1);
    reg_write(ELEM_BASE + 12'h0FC, 0, 1);
    reg_write(RING_DATA_LO, 32'h77);
    reg_expect(RING_DATA_LO, 32'h77);
    vif.cfg_locked <= 0;
    @(posedge vif.clk);
    reg_expect(RUN_CFG, 2);
    reg_expect(PROG_LENGTH, 32);
    reg_expect(COLLAR_EN, 32'(COLLAR_MASK));

    // Locked by the sequencer's own run
    configure(0, 0, short_enable());
    fork
      run_checked();
      begin
        repeat (30) @(posedge vif.clk);
        vif.cfg_locked <= 0;
        reg_write(COLLAR_EN, 0, 1);
        reg_write(ELEM_BASE + 8, 0, 1);
        reg_read(SEQ_STATUS, value);
        check(value[0] == 1, "SEQ_STATUS.busy during run");
        vif.cfg_locked <= 1;
      end
    join
  endtask

  // Transparent runs

  // Slot counts of the specification for one pass of type t
  function automatic void transparent_counts(input int t, output longint predict_slots,
                                             output longint test_slots);
    int n = banks_of(t) * rows_of(t) * cols_of(t);
    int base_delay = 3 + latency_of(t);
    predict_slots = 0;
    test_slots = 1;
    for (int e = 0; e < prog_length; e++) begin
      logic [25:0] cfg = prog_cfg[e];
      logic [31:0] ops = prog_ops[e];
      int repeats = int'(cfg[22:19]) + 1;
      int pauses = cfg[18:17] == 0 ? 0 : pause[cfg[18:17]-1];
      int reads = 0;
      int gap = 0;
      bit seen_write = 0;
      if (program_select == 0 && e == 0) continue;
      for (int j = 0; j < cfg[3:0]; j++) begin
        if (ops[4*j]) reads++;
        else if (!seen_write) begin
          seen_write = 1;
          gap = base_delay > j ? base_delay - j : 0;
        end
      end
      predict_slots += repeats * (pauses + n * reads);
      test_slots += repeats * (pauses + n * (int'(cfg[3:0]) + gap));
    end
  endfunction

  task automatic check_transparent_counts();
    for (int i = 0; i + 1 < passes.size(); i += 2) begin
      longint predict_slots;
      longint test_slots;
      transparent_counts(passes[i].mem_type, predict_slots, test_slots);
      check(passes[i].kind == PASS_PREDICT && passes[i+1].kind == PASS_TEST
            && passes[i].active == passes[i+1].active, $sformatf("pass pair %0d", i / 2));
      check(passes[i].count == predict_slots && passes[i+1].count == test_slots, $sformatf(
            "type %0d: %0d prediction and %0d test slots, expected %0d and %0d",
            passes[i].mem_type, passes[i].count, passes[i+1].count, predict_slots, test_slots));
    end
  endtask

  // Transparent March C-: every collar in parallel, then a few in sequence.
  // On type A that is 5N = 81,920 prediction slots and 475,137 test slots.
  task automatic test_transparent_march();
    configure(0, 0, all_enable(), 0, 0, 0, 1);
    run_checked();
    check_transparent_counts();
    foreach (passes[i]) begin
      if (passes[i].mem_type == 0) begin
        check(passes[i].count == (passes[i].kind == PASS_PREDICT ? 81920 : 475137), $sformatf(
              "type A pass of %0d slots", passes[i].count));
      end
    end
    configure(0, 1, short_enable(), 0, 0, 0, 1);
    run_checked();
    check_transparent_counts();
  endtask

  // A random program that keeps the polarity rules: every element with
  // operations reads first, reads expect the current polarity, repeated
  // elements end where they began, and the program ends at 0
  task automatic random_transparent_program();
    int length = $urandom_range(1, 5);
    bit polarity = 0;
    for (int e = 0; e < length; e++) begin
      logic [25:0] cfg = random_cfg(0, 0);
      logic [31:0] ops = 0;
      bit entry = polarity;
      for (int j = 0; j < cfg[3:0]; j++) begin
        bit write = j > 0 && $urandom_range(0, 2) == 0;
        bit value = write ? 1'($urandom_range(0, 1)) : polarity ^ cfg[16];
        logic [3:0] nibble = {1'b0, !write && $urandom_range(0, 3) != 0, value, !write};
        if (write) polarity = cfg[16] ^ value;
        ops[4*j+:4] = nibble;
      end
      if (polarity != entry) cfg[22:19] = 0;
      write_element(e, cfg, ops);
    end
    if (polarity) begin
      write_element(length, 24'h000002, 32'h0000_0007);
      length++;
    end
    write_length(length);
    for (int e = 0; e < length; e++) begin
      $display("group %0d: element %0d ELEM_CFG %06h ELEM_OPS %08h", GROUP, e, user_cfg[e],
               user_ops[e]);
    end
  endtask

  task automatic test_transparent_random();
    for (int run = 0; run < 6; run++) begin
      int pauses[3];
      for (int p = 0; p < 3; p++) pauses[p] = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 50);
      random_transparent_program();
      program_select = 2;
      check(transparent_ok(), "random transparent program breaks the rules");
      configure(2, $urandom_range(0, 1), random_enable(), pauses[0], pauses[1], pauses[2], 1);
      run_checked();
      check_transparent_counts();
    end

    // No element with slots: the test pass is its signature check alone
    write_element(0, 24'h020000, 32'h0);
    write_length(1);
    configure(2, 0, short_enable(), 0, 0, 0, 1);
    run_checked();
    check(passes.size() > 0 && passes[0].count == 0 && passes[1].count == 1,
          "empty transparent passes");
  endtask

  // Programs that break the polarity rules make every enabled collar
  // invalid, whatever the run's other options
  task automatic transparent_invalid_run(input string name, input int length,
                                         input logic [25:0] cfg[4], input logic [31:0] ops[4]);
    logic [31:0] value;
    for (int e = 0; e < length; e++) write_element(e, cfg[e], ops[e]);
    write_length(length);
    program_select = 2;
    check(!transparent_ok(), $sformatf("%s passes the model's check", name));
    configure(2, 0, short_enable(), 10, 0, 0, 1);
    run_checked();
    check(passes.size() == 0 && expected_invalid == collars_t'(collar_enable), name);
    reg_read(PROG_SUMMARY, value);
    check(value[16] == 0, $sformatf("%s: PROG_SUMMARY 0x%08h", name, value));
  endtask

  task automatic test_transparent_invalid();
    logic [25:0] cfg[4];
    logic [31:0] ops[4];
    logic [31:0] value;

    // r0,w1 then r0,w0
    cfg = '{24'h000002, 24'h000002, 0, 0};
    ops = '{32'h25, 32'h05, 0, 0};
    transparent_invalid_run("second element reads 0 after w1", 2, cfg, ops);

    // r0,w1 twice, then r1,w0
    cfg = '{24'h000002 | (24'd1 << 19), 24'h000002, 0, 0};
    ops = '{32'h25, 32'h07, 0, 0};
    transparent_invalid_run("repeated element changes polarity", 2, cfg, ops);

    // Masked read in an otherwise good program
    cfg = '{24'h000002, 24'h000002, 0, 0};
    ops = '{32'h2D, 32'h07, 0, 0};
    transparent_invalid_run("masked read", 2, cfg, ops);

    // A diagnosis pure pause
    cfg = '{24'h000002, 24'h820000, 24'h000002, 0};
    ops = '{32'h25, 32'h0, 32'h07, 0};
    transparent_invalid_run("diagnosis element", 3, cfg, ops);

    // An element that starts with a write
    cfg = '{24'h000003, 24'h000002, 0, 0};
    ops = '{32'h250, 32'h07, 0, 0};
    transparent_invalid_run("element starting with a write", 2, cfg, ops);

    // Ends at polarity 1
    cfg = '{24'h000002, 24'h000001, 0, 0};
    ops = '{32'h25, 32'h07, 0, 0};
    transparent_invalid_run("program ending at 1", 2, cfg, ops);

    // Element polarity flips the expected data: r0,w1 under polarity 1 is
    // r1,w0, which the contents as found do not hold
    cfg = '{24'h010002, 24'h000002, 0, 0};
    ops = '{32'h25, 32'h07, 0, 0};
    transparent_invalid_run("element polarity 1 first", 2, cfg, ops);

    // The same program is a good ordinary program
    configure(2, 0, short_enable(), 10);
    run_checked();
    check(passes.size() > 0, "ordinary run of an invalid transparent program");

    // The diagnosis sequence, with resume, apply and analysis asked for: no
    // pass, every enabled collar invalid, and the run flags of a plain run
    configure(1, 0, short_enable(), 10, 0, 0, 1, 5'b11111);
    run_checked();
    check(passes.size() == 0 && expected_invalid == collars_t'(collar_enable), "diagnosis transparent");

    // March C- with the same options runs, with logging, analysis and apply
    // off
    configure(0, 0, short_enable(), 0, 0, 0, 1, 5'b11100);
    run_checked();
    reg_read(PROG_SUMMARY, value);
    check(value == 32'h0001_0500, $sformatf("March C- PROG_SUMMARY 0x%08h", value));
  endtask

  task automatic test_transparent_abort();
    for (int run = 0; run < 4; run++) begin
      configure(0, run % 2, short_enable(), 0, 0, 0, 1);
      run_checked($urandom_range(5, 40000));
    end
    configure(0, 0, short_enable(), 0, 0, 0, 1);
    run_checked();
  endtask

  // An (r0,w1) element on type A takes 7 slots an address, so 7 x 16384
  // issue cycles and 7 x 16384 + 6 to its last compare register
  task automatic test_transparent_timing();
    int span;
    if (GROUP > 1) return;
    write_element(0, 24'h000002, 32'h0000_0025);
    write_element(1, 24'h000002, 32'h0000_0007);
    write_length(2);
    configure(2, 0, 16'h0001, 0, 0, 0, 1);
    measure_element = 0;
    run_checked();
    span = measure_last - measure_first + 1;
    check(span == 7 * 16384, $sformatf("transparent element 0 issued over %0d cycles", span));
    $display("group %0d: transparent (r0,w1) on type A issued over %0d cycles, %0d to its last compare register",
             GROUP, span, span + 3 + latency_of(0));
    measure_element = -1;
    check_transparent_counts();
  endtask

  // ECC runs

  // Collars that hold codewords (A, B, D) and a few that do not
  function automatic int ecc_enable();
    if (COLLARS < ROW_COLLARS) return COLLAR_MASK;
    return GROUP <= 1 ? 16'h0FF0 : GROUP == 2 ? 16'h03FF : 16'h8181;
  endfunction

  function automatic int words_of(int t);
    return banks_of(t) * rows_of(t) * cols_of(t);
  endfunction

  task automatic test_ecc_regs();
    logic [31:0] value;
    reg_expect(RUN_CFG, 32'h0);
    reg_write(RUN_CFG, 32'h0000_0202);
    reg_expect(RUN_CFG, 32'h0000_0202);
    reg_write(RUN_CFG, 32'hFFFF_FE01);
    reg_expect(RUN_CFG, 32'h0000_0201);
    reg_write(RUN_CFG, 32'h0000_0301);
    reg_expect(RUN_CFG, 32'h0000_0301);
    reg_write(RUN_CFG, 32'h0000_0203);
    reg_expect(RUN_CFG, 32'h0000_0203);
    reg_write(RUN_CFG, 32'h0000_0001);
    reg_expect(RUN_CFG, 32'h0000_0001);
    reg_read(SEQ_STATUS, value);
    check(value[9] == 0, "SEQ_STATUS.corrected after reset");

    // Ring register 7 takes a write while idle, which clears it
    begin
      int collar = $urandom_range(0, COLLARS - 1);
      ring_value[collar][7] = {$urandom, $urandom} | 64'h1;
      ring_access(collar, 7, 1, {$urandom, $urandom});
      check(ring_value[collar][7] == 0, "ECC write while idle");
    end

    // Locked by the scheduler
    reg_write(RUN_CFG, 32'h0000_0200);
    vif.cfg_locked <= 1;
    @(posedge vif.clk);
    reg_write(RUN_CFG, 32'h0000_0000, 1);
    reg_write(RUN_CFG, 32'h0000_0201, 1);
    vif.cfg_locked <= 0;
    @(posedge vif.clk);
    reg_expect(RUN_CFG, 32'h0000_0200);

    // Locked by the sequencer's own run, which keeps run_ecc to its end
    configure(0, 0, ecc_enable(), 0, 0, 0, 0, 0, 1);
    fork
      run_checked();
      begin
        repeat (30) @(posedge vif.clk);
        vif.cfg_locked <= 0;
        reg_write(RUN_CFG, 32'h0000_0000, 1);
        check(vif.run_ecc, "run_ecc during the run");
        vif.cfg_locked <= 1;

        // An enabled collar refuses a write of ring register 7
        begin
          int enabled = ecc_enable();
          int collar = 0;
          logic [63:0] kept;
          while (!enabled[collar]) collar++;
          ring_value[collar][7] = {$urandom, $urandom} | 64'h1;
          kept = ring_value[collar][7];
          ring_access(collar, 7, 1, 64'h0, 1);
          check(ring_value[collar][7] == kept, "ECC write during an ECC run");
        end
      end
    join
    reg_expect(RUN_CFG, 32'h0000_0200);
    check(vif.run_ecc, "run_ecc after the run");
    configure(0, 0, ecc_enable());
    run_checked();
    check(!vif.run_ecc, "run_ecc after an ordinary run");
  endtask

  // Rule 5 leaves only types A, B and D, and rule 6 nothing when the program
  // masks
  task automatic test_ecc_invalid();
    collars_t no_code = 0;
    for (int c = 0; c < COLLARS; c++) begin
      if (!(type_of(c) == 0 || type_of(c) == 1 || type_of(c) == 3)) no_code[c] = 1;
    end
    for (int variant = 0; variant < 2; variant++) begin
      configure(0, variant, COLLAR_MASK, 0, 0, 0, 0, 0, 1);
      run_checked();
      check(expected_invalid == no_code, $sformatf("ECC March C-: invalid %h, expected %h",
                                                   expected_invalid, no_code));
      if (GROUP <= 1 && COLLARS == 16) begin
        check(expected_invalid == 16'hFF00 && passes.size() == (variant ? 8 : 2),
              "group 0 ECC passes");
      end
      if (GROUP == 3) check(passes.size() == 0, "group 3 ECC run has a pass");
    end

    // A masked read after a masked write, valid on A, B and D without ECC
    write_element(0, 24'h000002, 32'h0000_0D08);
    write_element(1, 24'h000011, 32'h0000_0005);
    write_length(2);
    configure(2, 0, ecc_enable(), 0, 0, 0, 0, 0, 1);
    run_checked();
    check(passes.size() == 0 && expected_invalid == collars_t'(collar_enable), "ECC masked program");
    configure(2, 1, ecc_enable());
    run_checked();
    if (GROUP <= 2) check(passes.size() > 0, "masked program without ECC");

    // Transparent ECC runs add the polarity rules
    configure(0, 0, ecc_enable(), 0, 0, 0, 1, 0, 1);
    run_checked();
    check(expected_invalid == (no_code & collars_t'(collar_enable)), "transparent ECC March C-");
    write_element(0, 24'h000002, 32'h0000_0025);
    write_length(1);
    configure(2, 0, ecc_enable(), 0, 0, 0, 1, 0, 1);
    run_checked();
    check(passes.size() == 0 && expected_invalid == collars_t'(collar_enable),
          "transparent ECC run ending at 1");
  endtask

  // SEQ_STATUS.fail, FAIL_MAP and ctrl_fail follow the uncorrectable lines,
  // and a read that fails without them sets SEQ_STATUS.corrected
  task automatic test_ecc_outcome();
    bit has_code = 0;
    for (int c = 0; c < COLLARS; c++) begin
      if (type_of(c) == 0 || type_of(c) == 1 || type_of(c) == 3) has_code = 1;
    end

    ecc_fail_mode = 1;
    configure(0, 0, ecc_enable(), 0, 0, 0, 0, 0, 1);
    run_checked();
    if (has_code) check(expect_corrected && !expect_fail, "no corrected read in a corrected run");
    ecc_fail_mode = 2;
    run_checked();
    if (has_code) check(!expect_corrected && expect_fail, "no failing read in a failing run");

    // Mixed, where some collars only correct
    ecc_fail_mode = 0;
    for (int variant = 0; variant < 2; variant++) begin
      configure(0, variant, ecc_enable(), 0, 0, 0, 0, 0, 1);
      run_checked();
      $display("group %0d: ECC run corrected %0d failed %0d FAIL_MAP %h", GROUP,
               expect_corrected, expect_fail, expect_fail_map);
    end

    // An ordinary run clears corrected, and a transparent ECC run grades
    // reads and signature checks alike
    configure(0, 0, ecc_enable());
    run_checked();
    configure(0, 0, ecc_enable(), 0, 0, 0, 1, 0, 1);
    run_checked();
    configure(0, 1, ecc_enable(), 0, 0, 0, 1, 0, 1);
    run_checked();
  endtask

  // tb_grade marks the first reads of repeat 0 of the first element with
  // reads, once per address, in the test pass only
  task automatic check_grades();
    int expected = 0;
    foreach (passes[i]) if (passes[i].kind == PASS_TEST) expected += words_of(passes[i].mem_type);
    check(grade_count == expected, $sformatf("%0d graded reads, expected %0d", grade_count,
                                             expected));
  endtask

  task automatic test_ecc_grade();
    configure(0, 0, ecc_enable(), 0, 0, 0, 1, 0, 1);
    run_checked();
    check_grades();
    configure(0, 1, ecc_enable(), 0, 0, 0, 1, 0, 1);
    run_checked();
    check_grades();

    // A leading pure pause, then (r0,w1,r1,w0) three times, then elements
    // with reads that are not graded
    write_element(0, 24'h020000 | (24'd1 << 19), 32'h0);
    write_element(1, 24'h020004 | (24'd2 << 19), 32'h0000_0725);
    write_element(2, 24'h000001, 32'h0000_0005);
    write_element(3, 24'h000012, 32'h0000_0025);
    write_element(4, 24'h000002, 32'h0000_0007);
    write_length(5);
    program_select = 2;
    check(transparent_ok(), "graded program breaks the polarity rules");
    configure(2, 0, ecc_enable(), 7, 0, 0, 1, 0, 1);
    run_checked();
    check_grades();
    if (passes.size() > 0) check(grade_element == 1, "graded element");
    configure(2, 1, ecc_enable(), 7, 0, 0, 1, 0, 1);
    run_checked();
    check_grades();

    // The same runs without ECC, or not transparent, grade nothing
    configure(2, 0, ecc_enable(), 7, 0, 0, 1);
    run_checked();
    check(grade_count == 0, "graded read without ECC");
    configure(2, 0, ecc_enable(), 7, 0, 0, 0, 0, 1);
    run_checked();
    check(grade_count == 0, "graded read in an ordinary ECC run");
  endtask

  task automatic test_ecc_random();
    for (int run = 0; run < 6; run++) begin
      int pauses[3];
      for (int p = 0; p < 3; p++) pauses[p] = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 50);
      ecc_fail_mode = $urandom_range(0, 2);
      if (run % 2 == 0) random_program(run % 4 == 2);
      else random_transparent_program();
      // Rule 6 would leave most programs without a pass
      if (run % 4 == 0) begin
        for (int e = 0; e < user_length; e++) write_element(e, user_cfg[e], user_ops[e] & ~32'h8888_8888);
      end
      configure(2, $urandom_range(0, 1), random_enable(), pauses[0], pauses[1], pauses[2], run % 2,
                0, 1);
      run_checked();
      if (transparent) check_transparent_counts();
    end
  endtask

  // Search elements and the TCAM sequence

  // The TCAM collars of the group, and the other collars a test enables
  function automatic collars_t tcam_collars();
    collars_t collars = 0;
    for (int c = 0; c < COLLARS; c++) if (type_of(c) == TYPE_H) collars[c] = 1;
    return collars;
  endfunction

  function automatic int search_enable();
    if (tcam_collars() == 0) return short_enable();
    return int'(tcam_collars()) | 32'h0000_0101;
  endfunction

  // Program 3 runs on type H only, and every other collar reads invalid
  task automatic test_tcam_program();
    logic [31:0] value;
    for (int variant = 0; variant < 2; variant++) begin
      configure(3, variant, all_enable());
      reg_read(PROG_SUMMARY, value);
      check(value == 32'h000E_0F00, $sformatf("TCAM sequence PROG_SUMMARY 0x%08h", value));
      run_checked();
      check(expected_test == tcam_collars(), $sformatf("TCAM sequence tested %h", expected_test));
      foreach (passes[i]) begin
        check(passes[i].mem_type == TYPE_H && passes[i].count == 7168, $sformatf(
              "TCAM sequence pass of type %0d, %0d slots", passes[i].mem_type, passes[i].count));
      end
    end

    // No valid collar in an ECC or a transparent run
    configure(3, 0, all_enable(), 0, 0, 0, 0, 0, 1);
    run_checked();
    check(passes.size() == 0, "TCAM sequence in an ECC run");
    configure(3, 1, all_enable(), 0, 0, 0, 1);
    run_checked();
    check(passes.size() == 0 && expected_invalid == collars_t'(collar_enable),
          "TCAM sequence in a transparent run");
    reg_read(PROG_SUMMARY, value);
    check(value == 32'h000E_0F00, $sformatf("TCAM sequence PROG_SUMMARY 0x%08h", value));

    // The same sequence as a user program
    test_tcam_user_program();
    test_tcam_user_length();
  endtask

  `include "tb_seq_tcam_user.svh"

  // A user program whose last element is the one under test, with the array
  // polarity set by an ordinary element in front when asked
  task automatic search_program(input logic [25:0] cfg, input logic [31:0] ops, input int array);
    int length = 0;
    if (array >= 0) begin
      write_element(0, 26'h000_0001, array ? 32'h2 : 32'h0);
      length = 1;
    end
    write_element(length, cfg, ops);
    write_length(length + 1);
    program_select = 2;
  endtask

  // One program against the TCAM collars and a few others. Every search
  // element is invalid off type H, and on H the element's expected outcome
  // decides.
  task automatic search_case(input string name, input logic [25:0] cfg, input logic [31:0] ops,
                             input int array, input bit h_valid, input int run_sequential = 0);
    search_program(cfg, ops, array);
    for (int c = 0; c < COLLARS; c++) begin
      if (type_of(c) == TYPE_H && collar_valid(c) != h_valid)
        fail_check($sformatf("%s: model validity of collar %0d is %0d", name, c, !h_valid));
      if (type_of(c) != TYPE_H && cfg[24] && collar_valid(c))
        fail_check($sformatf("%s: model takes a search element on collar %0d", name, c));
    end
    configure(2, run_sequential, search_enable(), 5);
    run_checked();
    $display("group %0d: %s: INVALID_MAP %h", GROUP, name, expected_invalid);
  endtask

  task automatic test_search_rules();
    logic [31:0] value;
    // Valid forms, A = 0 unless an ordinary element sets it
    search_case("up form", 26'h300_0002, 32'h25, -1, 1);
    search_case("down form", 26'h300_0012, 32'h72, -1, 1);
    search_case("up form at A = 1", 26'h300_0002, 32'h07, 1, 1);
    search_case("down form at A = 1", 26'h300_0012, 32'h50, 1, 1);
    search_case("column stripe", 26'h300_6002, 32'h25, -1, 1);
    search_case("user background", 26'h300_8002, 32'h25, -1, 1);
    search_case("don't-care write and hit search", 26'h300_0012, 32'h7A, -1, 1);
    search_case("walking key in stride, two repeats", 26'h108_0301, 32'h0D, -1, 1);
    search_case("walking key in complement mode", 26'h100_0081, 32'h0F, 1, 1);
    search_case("writes only", 26'h100_0002, 32'h82, -1, 1);

    // Refused shapes
    search_case("stride", 26'h300_0302, 32'h25, -1, 0);
    search_case("complement", 26'h300_0082, 32'h25, -1, 0);
    search_case("repeat 2", 26'h308_0002, 32'h25, -1, 0);
    search_case("down form with s before w", 26'h300_0012, 32'h25, -1, 0);
    search_case("up form with wrong polarity", 26'h300_0002, 32'h07, -1, 0);
    search_case("down form with wrong polarity", 26'h300_0012, 32'h72, 1, 0);
    search_case("up form without a write", 26'h100_0001, 32'h05, -1, 0);
    search_case("up form with a write at A", 26'h300_0002, 32'h05, -1, 0);
    search_case("up form with writes at both polarities", 26'h300_0003, 32'h025, -1, 0);
    search_case("down form with an early write at A", 26'h300_0013, 32'h720, -1, 0);
    search_case("down form with a late write at A", 26'h300_0013, 32'h072, -1, 1);
    search_case("down form with a hit search at A", 26'h300_0013, 32'h572, -1, 0);
    search_case("up form with s after w", 26'h100_0003, 32'h525, -1, 0);
    search_case("checkerboard background", 26'h300_2002, 32'h25, -1, 0);
    search_case("row-stripe background", 26'h300_4002, 32'h25, -1, 0);
    search_case("walking key on a checkerboard", 26'h100_2001, 32'h0D, -1, 0);
    search_case("refused shape, sequential", 26'h300_0012, 32'h25, -1, 0, 1);

    // An ordinary masked operation is invalid on H, a search element's is not
    search_case("ordinary masked write", 26'h000_0002, 32'h58, -1, 0);
    search_case("ordinary masked write, sequential", 26'h000_0002, 32'h58, -1, 0, 1);
    reg_read(PROG_SUMMARY, value);
    check(value[2] && !value[18] && !value[17], $sformatf("masked PROG_SUMMARY 0x%08h", value));
    search_case("search masked write", 26'h100_0002, 32'hD8, -1, 1);
    reg_read(PROG_SUMMARY, value);
    check(!value[2] && value[18] && value[17], $sformatf("search PROG_SUMMARY 0x%08h", value));

    // ECC runs leave H invalid, and a search program refuses every collar
    configure(0, 0, search_enable(), 0, 0, 0, 0, 0, 1);
    run_checked();
    check((expected_test & tcam_collars()) == 0, "ECC run tested a TCAM");
    search_program(26'h300_0002, 32'h25, -1);
    configure(2, 0, search_enable(), 0, 0, 0, 0, 0, 1);
    run_checked();
    check(passes.size() == 0, "ECC run of a search program");

    // A transparent run refuses a program with a search element before
    // anything is written, even one that keeps the polarity rules otherwise
    write_element(0, 26'h000_0002, 32'h25);
    write_element(1, 26'h100_0001, 32'h0F);
    write_element(2, 26'h000_0002, 32'h07);
    write_length(3);
    program_select = 2;
    configure(2, 0, search_enable(), 0, 0, 0, 1);
    run_checked();
    check(passes.size() == 0 && expected_invalid == collars_t'(collar_enable),
          "transparent run of a search program");
    reg_read(PROG_SUMMARY, value);
    check(!value[16] && value[17] && value[19], $sformatf("PROG_SUMMARY 0x%08h", value));
    write_element(1, 26'h000_0001, 32'h07);
    configure(2, 0, search_enable(), 0, 0, 0, 1);
    run_checked();
    check(passes.size() > 0, "transparent run without the search element");
  endtask

  // A search takes one slot: k x 256 issue cycles for an element of k
  // operations on H, and k x 256 + 5 to its last compare register
  task automatic test_search_timing();
    int span;
    int k[3] = '{2, 2, 3};
    if (tcam_collars() == 0) return;
    write_element(0, 26'h000_0001, 32'h0);
    write_element(1, 26'h300_0002, 32'h25);
    write_element(2, 26'h300_0012, 32'h50);
    write_element(3, 26'h100_0013, 32'h072);
    write_length(4);
    for (int e = 1; e <= 3; e++) begin
      // The sequential run has one collar, so the element is measured once
      configure(2, e == 3, e == 3 ? 1 << (COLLARS - 1) : int'(tcam_collars()));
      measure_element = e;
      run_checked();
      span = measure_last - measure_first + 1;
      check(span == k[e-1] * 256, $sformatf("search element %0d issued over %0d cycles", e, span));
      check(passes.size() > 0 && passes[0].mem_type == TYPE_H, "search timing pass");
      $display(
          "group %0d: search element of %0d x 256 operations on type H issued over %0d cycles, last compare register %0d cycles after its first issue",
          GROUP, k[e-1], span, span - 1 + 3 + latency_of(TYPE_H) + 1);
    end
    measure_element = -1;
  endtask

  // Random search elements: forms, polarities, keys, later-match and
  // backgrounds, mixed with ordinary elements. Most elements are steered to
  // a valid form against the array polarity, and some are left to chance.
  function automatic logic [3:0] search_nibble(bit read, bit masked, bit value);
    logic [3:0] nibble = {masked, read && $urandom_range(0, 7) != 0, value, read};
    return nibble;
  endfunction

  function automatic void push_op(inout logic [31:0] ops, inout int count, input logic [3:0] nibble);
    if (count < 8) ops[4*count+:4] = nibble;
    count++;
  endfunction

  function automatic void random_search_element(inout bit array, output logic [25:0] cfg,
                                                output logic [31:0] ops);
    int form = $urandom_range(0, 3);
    int op_count = $urandom_range(1, 6);
    int count = 0;
    bit polarity = $urandom_range(0, 1);
    cfg = 0;
    ops = 0;
    cfg[24] = 1;
    cfg[25] = $urandom_range(0, 1);
    cfg[23] = $urandom_range(0, 5) == 0;
    cfg[16] = polarity;
    cfg[15:13] = $urandom_range(0, 1) ? 0 : 3 + $urandom_range(0, 2);
    case (form)
      // Up: hit searches at A, then writes at ~A, walking keys anywhere
      0: begin
        int hits = $urandom_range(1, 2);
        for (int j = 0; j < hits; j++) push_op(ops, count, search_nibble(1, 0, array ^ polarity));
        while (count < op_count || count == hits) begin
          if ($urandom_range(0, 3) == 0) begin
            push_op(ops, count, search_nibble(1, 1, 1'($urandom_range(0, 1))));
          end else begin
            push_op(ops, count, search_nibble(0, 1'($urandom_range(0, 1)), !array ^ polarity));
          end
        end
      end
      // Down: a write first, then writes and hit searches at ~A
      1: begin
        cfg[4] = 1;
        push_op(ops, count, search_nibble(0, 1'($urandom_range(0, 1)), !array ^ polarity));
        while (count < op_count || count < 2) begin
          push_op(ops, count, search_nibble(1'($urandom_range(0, 1)),
                                            1'($urandom_range(0, 3) == 0), !array ^ polarity));
        end
        ops[4*(count-1)+:4] = search_nibble(1, 0, !array ^ polarity);
        if ($urandom_range(0, 1)) push_op(ops, count, search_nibble(0, 0, 1'($urandom_range(0, 1))));
      end
      // Walking keys and writes in any order, direction and mode
      2: begin
        cfg[4] = $urandom_range(0, 1);
        cfg[8:7] = $urandom_range(0, 2);
        cfg[12:9] = $urandom_range(0, 3);
        cfg[22:19] = $urandom_range(0, 1);
        for (int j = 0; j < op_count; j++)
          push_op(ops, count, search_nibble(1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)),
                                            1'($urandom_range(0, 1))));
        for (int j = 0; j < count; j++) if (ops[4*j] && !ops[4*j+3]) ops[4*j+3] = 1'b1;
      end
      // Anything
      default: begin
        cfg[4] = $urandom_range(0, 1);
        cfg[8:7] = $urandom_range(0, 4) == 0 ? $urandom_range(1, 2) : 0;
        cfg[22:19] = $urandom_range(0, 4) == 0 ? 1 : 0;
        cfg[15:13] = $urandom_range(0, 5);
        for (int j = 0; j < op_count; j++)
          push_op(ops, count, search_nibble(1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)),
                                            1'($urandom_range(0, 1))));
      end
    endcase
    if (count > 8) count = 8;
    cfg[3:0] = count;
    for (int j = 0; j < count; j++) if (!ops[4*j]) array = polarity ^ ops[4*j+1];
  endfunction

  task automatic random_search_program();
    int length = $urandom_range(2, 6);
    bit array = 0;
    for (int e = 0; e < length; e++) begin
      logic [25:0] cfg;
      logic [31:0] ops;
      if ($urandom_range(0, 2) == 0) begin
        // Ordinary elements that stay valid on H now and then
        cfg = random_cfg(0, 0);
        ops = random_ops();
        if ($urandom_range(0, 1)) begin
          cfg[8:5] = 0;
          ops &= ~32'h8888_8888;
        end
        for (int j = 0; j < cfg[3:0]; j++) if (!ops[4*j]) array = cfg[16] ^ ops[4*j+1];
      end else begin
        random_search_element(array, cfg, ops);
      end
      write_element(e, cfg, ops);
      $display("group %0d: element %0d ELEM_CFG %07h ELEM_OPS %08h", GROUP, e, user_cfg[e],
               user_ops[e]);
    end
    write_length(length);
  endtask

  task automatic test_search_random();
    int valid_runs = 0;
    for (int run = 0; run < 12; run++) begin
      random_search_program();
      program_select = 2;
      configure(2, $urandom_range(0, 1), run % 3 == 0 ? random_enable() : search_enable(),
                $urandom_range(0, 20));
      run_checked();
      if ((expected_test & tcam_collars()) != 0) valid_runs++;
    end
    $display("group %0d: %0d of 12 random search programs ran on a TCAM", GROUP, valid_runs);
  endtask

  // A resume run names its collar with five bits, and a collar the group
  // does not have runs no pass
  task automatic test_resume();
    int names[$] = '{COLLARS - 1, 0, COLLARS, 31};
    if (COLLARS > 2) names.push_back(COLLARS - 2);
    foreach (names[i]) begin
      resume_collar = names[i];
      vif.resume_collar <= 5'(names[i]);
      configure(1, 0, 1, 0, 0, 0, 0, 5'b00100);
      run_checked();
      check(passes.size() == (names[i] < COLLARS ? 1 : 0), $sformatf(
            "resume of collar %0d: %0d passes", names[i], passes.size()));
    end
    resume_collar = 0;
    vif.resume_collar <= 0;
  endtask

  // ctrl_done waits for the walks of the run's own analysed passes and for
  // nothing else. Passes of a few pause slots let the walks of earlier
  // passes outlast the later ones, and stale walks stand for those an
  // aborted run leaves behind.
  function automatic void random_walks();
    for (int c = 0; c < CMB_COLLARS_MAX; c++) walk_length[c] = $urandom_range(1, 25);
  endfunction

  function automatic int analyser_enable();
    int enable = 0;
    for (int c = 0; c < COLLARS; c++) if (has_analyser(c)) enable |= 1 << c;
    return enable;
  endfunction

  task automatic walk_run(input int enable, input bit run_sequential, input bit analysis,
                          input int stale);
    random_walks();
    stale_walk = stale;
    configure(2, run_sequential, enable, $urandom_range(0, 3), 0, 0, 0, analysis ? 5'b10000 : 0);
    run_checked();
    stale_walk = 0;
    if (passes.size() == 0) begin
      $display("group %0d: walks run without a pass, analysis %0d, stale walks %0d, done in S + %0d",
               GROUP, analysis, stale, done_due - start_cycle);
    end else begin
      $display("group %0d: walks run of %0d passes, analysis %0d, stale walks %0d, done %0d cycles after the last pass_end",
               GROUP, passes.size(), analysis, stale, done_due - pass_begin);
    end
  endtask

  task automatic test_walks();
    int own = analyser_enable();
    int others = all_enable() & COLLAR_MASK & ~own;
    int first = own & -own;
    int second = (own & ~first) & -(own & ~first);
    write_element(0, 24'h020000, 32'h0);
    write_length(1);

    // Own walks, with and without stale ones, in parallel and in sequence
    for (int variant = 0; variant < 8; variant++) begin
      walk_run(variant < 4 ? all_enable() : own, variant % 2, 1, variant / 2 % 2 ? 25 : 0);
    end

    // One analyser collar, and only collars without one, past stale walks
    if (first != 0) walk_run(first, 0, 1, 25);
    if (others != 0) walk_run(others, 1, 1, 25);

    // The first of two passes walks longest and holds the end
    if (second != 0) begin
      random_walks();
      for (int c = 0; c < CMB_COLLARS_MAX; c++) walk_length[c] = (1 << c) == first ? 25 : 1;
      configure(2, 1, first | second, 1, 0, 0, 0, 5'b10000);
      run_checked();
      check(passes.size() == 2 && done_due > pass_begin + 2, $sformatf(
            "done %0d cycles after the last pass_end, expected the first pass's walk to hold it",
            done_due - pass_begin));
    end

    // Runs without analysis, and runs without a pass, ignore every walk
    walk_run(all_enable(), 1, 0, 25);
    walk_run(0, 0, 1, 25);
    walk_run(0, 1, 0, 25);

    // An abort 1 to 3 cycles after the pass_end, while the run waits for its
    // walk, ends on the abort count. The next run starts among stale walks.
    for (int variant = 0; variant < 3; variant++) begin
      for (int c = 0; c < CMB_COLLARS_MAX; c++) walk_length[c] = 25;
      configure(2, 0, first != 0 ? first : 1, 2, 0, 0, 0, 5'b10000);
      fork
        run_checked();
        begin
          do @(posedge vif.clk); while (!vif.pass_end);
          repeat (variant) @(posedge vif.clk);
          vif.ctrl_abort <= 1;
          @(posedge vif.clk);
          vif.ctrl_abort <= 0;
        end
      join
      check(first == 0 || abort_cycle >= 0, "abort in the walk not taken");
      walk_run(variant == 2 ? own : 0, variant == 2, 1, 25);
    end
  endtask

  // An abort that reaches the sequencer in the pass_end cycle of a pass or
  // in the cycle before it, with -1 for the last pass. In the last pass the
  // abort meets the normal end, with or without a walk that would hold it.
  task automatic abort_near_pass_end(input int enable, input bit run_sequential, input bit analysis,
                                     input int walk, input int target_pass, input int offset);
    int spec_latency[4] = '{3, 3, 2, 5};
    int target = -1;
    for (int c = 0; c < CMB_COLLARS_MAX; c++) walk_length[c] = walk;
    configure(2, run_sequential, enable, $urandom_range(0, 3), 0, 0, 0, analysis ? 5'b10000 : 0);
    fork
      run_checked();
      begin
        do @(negedge vif.clk);
        while (!(model_on && start_cycle >= 0 && pass_end_due >= 0
                 && pass_index == (target_pass < 0 ? passes.size() - 1 : target_pass)));
        target = pass_end_due + offset;
        while (cycle < target) @(negedge vif.clk);
        vif.ctrl_abort <= 1;
        @(negedge vif.clk);
        vif.ctrl_abort <= 0;
      end
    join
    $display("group %0d: abort at pass_end %0d of pass %0d of %0d, analysis %0d, walk %0d, done %0d cycles after it",
             GROUP, offset, pass_index, passes.size(), analysis, walk, done_due - abort_cycle);
    check(abort_cycle == target, $sformatf("abort in cycle %0d, meant for %0d", abort_cycle,
                                           target));
    check(done_due == abort_cycle + 5 + spec_latency[GROUP], $sformatf(
          "done due %0d cycles after the abort, expected %0d", done_due - abort_cycle,
          5 + spec_latency[GROUP]));
  endtask

  task automatic test_abort_at_pass_end();
    int own = analyser_enable();
    int first = own != 0 ? own & -own : 1;
    int two = (own & (own - 1)) != 0 ? own : all_enable() & COLLAR_MASK;
    write_element(0, 24'h020000, 32'h0);
    write_length(1);
    // Without a walk the last pass_end cycle is the ctrl_done cycle, and an
    // abort seen there is the scheduler's case of D = A + 1, left out here
    for (int offset = -1; offset <= 0; offset++) begin
      bit walked = own != 0;
      if (offset < 0 || walked) begin
        abort_near_pass_end(first, 0, 1, 25, -1, offset);
        abort_near_pass_end(first, 0, 1, 1, -1, offset);
        abort_near_pass_end(two, 1, 1, 25, -1, offset);
      end
      if (offset < 0) abort_near_pass_end(first, 0, 0, 25, -1, offset);
      abort_near_pass_end(all_enable(), 1, 1, 25, 0, offset);
      walk_run(own, 0, 1, 25);
    end
  endtask

  task automatic test_reset();
    logic [31:0] value;
    bit error;
    configure(1, 0, all_enable(), 100);
    build_expectation();
    model_on = 1;
    start_cycle = -1;
    vif.ctrl_start <= 1;
    vif.cfg_locked <= 1;
    @(posedge vif.clk);
    vif.ctrl_start <= 0;
    repeat ($urandom_range(50, 3000)) @(posedge vif.clk);
    vif.rst_n <= 0;
    vif.cfg_locked <= 0;
    repeat (3) @(posedge vif.clk);
    check(!vif.tb_valid && vif.collar_test == 0 && !vif.ctrl_busy, "state left in reset");
    vif.rst_n <= 1;

    // Access in the first cycle after reset
    vif.s_reg_valid <= 1;
    vif.s_reg_write <= 0;
    vif.s_reg_addr <= COLLAR_EN;
    @(posedge vif.clk);
    vif.s_reg_valid <= 0;
    @(posedge vif.clk);
    check(!vif.s_reg_done, "first access after reset answered after one cycle");
    @(posedge vif.clk);
    check(vif.s_reg_done && !vif.s_reg_error && vif.s_reg_rdata == 32'(COLLAR_MASK), $sformatf(
          "first access after reset: done %0d error %0d data %h",
          vif.s_reg_done,
          vif.s_reg_error,
          vif.s_reg_rdata
          ));
    reg_access(0, SEQ_STATUS, 0, error, value);
    check(!error && value == 0, "SEQ_STATUS after reset");
    model_on = 0;
    configure(0, 0, short_enable());
    run_checked();
  endtask

  // Test sequence
  task automatic run(string test_name, int seed);
    start_cycle = -1;
    vif.rst_n = 0;
    vif.s_reg_valid = 0;
    vif.s_reg_write = 0;
    vif.s_reg_addr = 0;
    vif.s_reg_wdata = 0;
    vif.ctrl_start = 0;
    vif.ctrl_abort = 0;
    vif.cfg_locked = 0;
    credit_hold = 0;
    pool_release = 50;
    measure_element = -1;
    program_select = 0;
    sequential = 0;
    transparent = 0;
    ecc = 0;
    ecc_fail_mode = 0;
    run_options = 0;
    collar_enable = all_enable();
    resume_collar = 0;
    vif.resume_collar = 0;
    stale_walk = 0;
    walks_end = -1;
    for (int c = 0; c < CMB_COLLARS_MAX; c++) begin
      walk_left[c] = 0;
      walk_length[c] = 1;
    end
    vif.walk_busy = '0;
    user_length = 1;
    pause = '{0, 0, 0};
    for (int e = 0; e < 32; e++) begin
      user_cfg[e] = 0;
      user_ops[e] = 0;
    end
    for (int c = 0; c < CMB_COLLARS_MAX; c++) for (int r = 0; r < 8; r++) ring_value[c][r] = 0;
    ring_commands = 0;
    ring_shifts = 0;
    ring_updates = 0;
    model_reset();
    void'($urandom(seed * 4 + GROUP + 1));
    fail_seed = seed * 7919 + GROUP;
    fork
      run_models();
    join_none
    repeat (4) @(posedge vif.clk);
    vif.rst_n <= 1;
    @(posedge vif.clk);

    case (test_name)
      "march_parallel": test_default(0, 0);
      "march_sequential": test_default(0, 1);
      "diagnosis_parallel": test_default(1, 0);
      "diagnosis_sequential": test_default(1, 1);
      "random": test_random();
      "invalid": test_invalid();
      "pause": test_pause();
      "timing": test_timing();
      "ecc_timing": test_timing(1);
      "ecc_regs": test_ecc_regs();
      "ecc_invalid": test_ecc_invalid();
      "ecc_outcome": test_ecc_outcome();
      "ecc_grade": test_ecc_grade();
      "ecc_random": test_ecc_random();
      "abort": test_abort();
      "credit": test_credit();
      "ring": test_ring();
      "regs": test_regs();
      "reset": test_reset();
      "transparent_march": test_transparent_march();
      "transparent_random": test_transparent_random();
      "transparent_invalid": test_transparent_invalid();
      "transparent_abort": test_transparent_abort();
      "transparent_timing": test_transparent_timing();
      "tcam_program": test_tcam_program();
      "search_rules": test_search_rules();
      "search_timing": test_search_timing();
      "search_random": test_search_random();
      "resume": test_resume();
      "walks": test_walks();
      "abort_at_pass_end": test_abort_at_pass_end();
      default: fail_check($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(posedge vif.clk);
    $display("group %0d: %0d checks, %0d errors", GROUP, checks, errors);
  endtask

endclass
