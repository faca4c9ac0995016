// ECC runs in the field, included in cmb_tb_tests

  localparam int SEQ_STALLED = 8;
  localparam int ECC_CORRECTED_FLAG = 9;
  localparam int RING_BUSY = 16;
  localparam int RING_ERROR = 17;

  // ECC register
  typedef struct {
    int corrected;
    int failing;
    bit valid;
    int slice;
    bit [7:0] syndrome;
    int event_class;
    bit latent;
    int unsigned address;
  } ecc_fields_t;

  function automatic bit [63:0] ecc_register_word(ecc_fields_t f);
    bit [63:0] w = '0;
    w[15:0] = f.corrected > 65535 ? 65535 : f.corrected;
    w[31:16] = f.failing > 65535 ? 65535 : f.failing;
    w[32] = f.valid;
    w[33] = f.slice;
    w[41:34] = f.syndrome;
    w[43:42] = f.event_class;
    w[44] = f.latent;
    w[60:45] = f.address;
    return w;
  endfunction

  function automatic ecc_fields_t ecc_expect(int corrected, int failing, int slice,
                                             bit [7:0] syndrome, int event_class, bit latent,
                                             int unsigned address);
    ecc_fields_t f;
    f.corrected = corrected;
    f.failing = failing;
    f.valid = 1;
    f.slice = slice;
    f.syndrome = syndrome;
    f.event_class = event_class;
    f.latent = latent;
    f.address = address;
    return f;
  endfunction

  function automatic string ecc_text(bit [63:0] w);
    string text = $sformatf("corrected %0d, failing %0d", w[15:0], w[31:16]);
    if (!w[32]) return {text, ", no event"};
    text = {text, $sformatf(", first: slice %0d syndrome 'h%02h class %0d", w[33], w[41:34],
                            w[43:42])};
    if (w[44]) text = {text, " latent"};
    return {text, $sformatf(" address 'h%0h", w[60:45])};
  endfunction

  // Ring accesses that may be refused. The start write's error and
  // RING_CTRL.error after busy falls are both returned.
  int ring_try_group;
  int ring_try_collar;
  int ring_try_register;
  bit ring_try_write;
  bit [63:0] ring_try_wdata;
  bit ring_try_refused;
  bit ring_try_error;
  bit [63:0] ring_try_rdata;
  int unsigned ring_tries_requested = 0;
  int unsigned ring_tries_served = 0;

  task automatic ring_try_now();
    bit [31:0] ctrl, low, high, unused;
    int polls = 0;
    int g = ring_try_group;
    ring_try_rdata = '0;
    if (ring_try_write) begin
      write_reg(seq_reg(g, RING_DATA_LO), ring_try_wdata[31:0]);
      write_reg(seq_reg(g, RING_DATA_HI), ring_try_wdata[63:32]);
    end
    access(1, seq_reg(g, RING_CTRL),
           {22'b0, 1'b1, ring_try_write, 1'(ring_try_collar >> 4), 3'(ring_try_register),
            4'(ring_try_collar)}, unused,
           ring_try_refused);
    do begin
      read_reg(seq_reg(g, RING_CTRL), ctrl);
      polls++;
    end while (ctrl[RING_BUSY] && polls < 1000);
    if (ctrl[RING_BUSY])
      fail_case($sformatf("ring access group %0d collar %0d register %0d", g, ring_try_collar,
                          ring_try_register), "ended", "busy");
    ring_try_error = ctrl[RING_ERROR];
    if (ring_try_write || ring_try_refused) return;
    read_reg(seq_reg(g, RING_DATA_LO), low);
    read_reg(seq_reg(g, RING_DATA_HI), high);
    ring_try_rdata = {high, low};
  endtask

  initial begin
    forever begin
      wait (ring_tries_requested != ring_tries_served);
      ring_try_now();
      ring_tries_served++;
    end
  end

  task automatic ring_try(int group, int collar, int register, bit write, bit [63:0] wdata,
                          output bit refused, output bit error_flag, output bit [63:0] rdata);
    ring_try_group = group;
    ring_try_collar = collar;
    ring_try_register = register;
    ring_try_write = write;
    ring_try_wdata = wdata;
    ring_tries_requested++;
    wait (ring_tries_served == ring_tries_requested);
    refused = ring_try_refused;
    error_flag = ring_try_error;
    rdata = ring_try_rdata;
  endtask

  // The ECC register of one collar against an expected value
  task automatic check_ecc_register(string when, int group, int collar, bit [63:0] expected);
    bit [63:0] seen;
    ring_read(group, collar, REG_ECC, seen);
    if (seen !== expected)
      fail_case($sformatf("%s: ECC group %0d collar %0d", when, group, collar), ecc_text(expected),
                ecc_text(seen));
    $display("RESULT %s: ECC group %0d collar %0d: %s", when, group, collar, ecc_text(seen));
  endtask

  // A value read during a run is one the register held on its way to the
  // final value: no count above the final one, and the final first event
  // once any event has been captured
  function automatic void check_ecc_prefix(string when, bit [63:0] seen, bit [63:0] final_value);
    bit consistent = seen[15:0] <= final_value[15:0] && seen[31:16] <= final_value[31:16];
    if (seen[32]) consistent &= seen[63:32] == final_value[63:32];
    else consistent &= seen[63:32] == 0 && seen[31:0] == 0;
    if (!consistent)
      fail_case($sformatf("%s: ECC read during the run", when),
                $sformatf("on the way to %s", ecc_text(final_value)), ecc_text(seen));
  endfunction

  // Runs
  task automatic ecc_start(run_config cfg, output run_plan plan);
    int g = cfg.group;
    cfg.ecc = 1;
    plan = new(cfg);
    configure(cfg);
    seed_signatures(cfg);
    logged[g].delete();
    models[g].capture.pops.delete();
    cmb_tb_pkg::clear_pin_log();
    write_reg(SCHED_CTRL, {19'b0, 5'(1 << g), 8'h05});
  endtask

  // Polls to the end, draining the datalog of a logging run, then checks the
  // run against the model
  task automatic ecc_finish(run_plan plan, int poll_cycles, output bit [31:0] status);
    int g = plan.cfg.group;
    int polls = 0;
    do begin
      cmb_tb_top.wait_cycles(poll_cycles);
      read_reg(SCHED_STATUS, status);
      if (plan.logging) drain_datalog(g);
      polls++;
    end while (!status[1] && polls < 100000);
    if (!status[1]) fail_case("run end", "done", "still running");
    if (plan.logging) drain_datalog(g);
    check_group(plan, plan.logging);
    check("SCHED_STATUS", status & 32'hFFFF_FFCF,
          sched_status(5'(1) << g, models[g].fail ? 5'(1) << g : 5'b0));
    check("bist_fail", cmb_tb_top.bist_fail, models[g].fail);
  endtask

  task automatic ecc_run(run_config cfg, output run_plan plan);
    bit [31:0] status;
    ecc_start(cfg, plan);
    ecc_finish(plan, 500, status);
  endtask

  // Outcome flags of a run and a collar, read back
  task automatic check_outcome(string when, int group, int collar, bit fail, bit corrected);
    bit [31:0] data;
    bit [63:0] wide;
    read_reg(seq_reg(group, SEQ_STATUS), data);
    check({when, ": SEQ_STATUS.fail"}, data[2], fail);
    check({when, ": SEQ_STATUS.corrected"}, data[ECC_CORRECTED_FLAG], corrected);
    ring_read(group, collar, REG_STATUS, wide);
    check($sformatf("%s: STATUS collar %0d pass", when, collar), wide[1], !fail);
    check($sformatf("%s: STATUS collar %0d fail", when, collar), wide[2], fail);
    check($sformatf("%s: STATUS collar %0d corrected", when, collar), wide[ECC_CORRECTED_FLAG],
          corrected);
  endtask

  // Faults
  // Every cell of one I/O of an instance stuck at a physical value
  function automatic void stuck_io(int inst, int io, bit value);
    for (int bank = 0; bank < cmb_tb_pkg::inst_banks(inst); bank++)
      for (int row = 0; row < cmb_tb_pkg::inst_rows(inst); row++)
        for (int col = 0; col < cmb_tb_pkg::inst_mux(inst); col++)
          cmb_tb_pkg::add_fault_text($sformatf("%0d saf %0d %0d %0d %0d", inst, bank, row,
                                               cmb_tb_pkg::pcol(inst, io, col), value));
  endfunction

  function automatic void stuck_cell(int inst, int bank, int row, int col, int io, bit value);
    cmb_tb_pkg::add_fault_text($sformatf("%0d saf %0d %0d %0d %0d", inst, bank, row,
                                         cmb_tb_pkg::pcol(inst, io, col), value));
  endfunction

  // The testbench encoder against the model's code, and the code against
  // the properties the specification gives for its table
  function automatic void check_code_table();
    bit [7:0] columns_seen[$];
    bit [ECC_SLICE_W-1:0] slice = '0;
    slice[ECC_DATA_W-1:0] = {$urandom, $urandom};
    check("check bits of the testbench encoder",
          cmb_tb_ecc_pkg::ecc_check_bits(slice[ECC_DATA_W-1:0]), ecc_encode(slice[ECC_DATA_W-1:0]));
    check("check bits of all-ones data", ecc_encode('1), 0);
    slice[ECC_SLICE_W-1:ECC_DATA_W] = ecc_encode(slice[ECC_DATA_W-1:0]);
    check("syndrome of a codeword", ecc_syndrome_of(slice), 0);
    check("syndrome of a codeword's complement", ecc_syndrome_of(~slice), 8'hFF);
    for (int b = 0; b < ECC_SLICE_W; b++) begin
      bit [7:0] h = ecc_column(b);
      check_true($sformatf("column of bit %0d has odd weight", b), $countones(h) % 2 == 1);
      foreach (columns_seen[k])
        check_true($sformatf("columns of bits %0d and %0d differ", k, b), columns_seen[k] != h);
      columns_seen.push_back(h);
    end
  endfunction

  // Codeword contents through the testbench encoder, and latent errors
  function automatic void fill_instance_codewords(int inst);
    cmb_tb_ecc_pkg::mem_fill_codewords(inst);
    check($sformatf("words of instance %0d that are not codewords", inst),
          cmb_tb_ecc_pkg::mem_count_bad_words(inst), 0);
  endfunction

  function automatic void flip_bits(int inst, int unsigned addr, cmb_tb_pkg::word_t bits);
    cmb_tb_ecc_pkg::mem_flip_bits(inst, addr, bits);
  endfunction

  // Tests

  // The ECC register of type B collar 4 through the ring window: read
  // during and after runs, cleared by a write, its write refused in test,
  // and register 7 of type C collar 8 reading 0. Three cells of I/O 9 and
  // one word with I/Os 9 and 30 are stuck at 1, so the r0 reads of the
  // program give three corrected reads and one failing read.
  localparam int RING_TEST_GROUP = 0;
  localparam int RING_TEST_COLLAR = 4;
  localparam int RING_TYPE_C_COLLAR = 8;

  function automatic run_config ring_test_config(bit [15:0] collars);
    run_config cfg = new(RING_TEST_GROUP, 2);
    element_t program_elements[$];
    cfg.collar_en = collars;
    program_elements.push_back(element('{OP_W0}));
    program_elements.push_back(element('{OP_R0, OP_W1}));
    program_elements.push_back(element('{OP_R1}));
    set_program(cfg, program_elements);
    return cfg;
  endfunction

  task automatic test_ecc_field_ring_register();
    int g = RING_TEST_GROUP;
    int c = RING_TEST_COLLAR;
    int inst = instance_of(g, c);
    run_config cfg = ring_test_config(16'h0110);
    run_plan plan;
    bit [63:0] samples[$];
    bit [63:0] expected;
    bit [63:0] wide;
    bit [31:0] status;
    bit refused, error_flag;
    int rows[3] = '{200, 600, 1000};

    check_code_table();
    foreach (rows[k]) stuck_cell(inst, 0, rows[k], 0, 9, 1);
    stuck_cell(inst, 0, 800, 2, 9, 1);
    stuck_cell(inst, 0, 800, 2, 30, 1);
    expected = ecc_register_word(ecc_expect(3, 1, 0, ecc_column(9), ECC_CORRECTED, 0,
                                            phys_to_log(1, 0, rows[0], 0)));

    // After reset, and the type C register ignoring a write
    check_ecc_register("after reset", g, c, 0);
    check_ecc_register("after reset", g, RING_TYPE_C_COLLAR, 0);
    ring_try(g, RING_TYPE_C_COLLAR, REG_ECC, 1, '1, refused, error_flag, wide);
    check("write to register 7 of type C, refused", refused, 0);
    check("write to register 7 of type C, RING_CTRL.error", error_flag, 0);
    check_ecc_register("type C after a write", g, RING_TYPE_C_COLLAR, 0);

    // Reads during the run, and a write refused while the collar is in test
    ecc_start(cfg, plan);
    do begin
      cmb_tb_top.wait_cycles(1200);
      ring_try(g, c, REG_ECC, 0, '0, refused, error_flag, wide);
      check("ECC read during the run, refused", refused, 0);
      check("ECC read during the run, RING_CTRL.error", error_flag, 0);
      samples.push_back(wide);
      if (samples.size() == 3) begin
        ring_try(g, c, REG_ECC, 1, '1, refused, error_flag, wide);
        check("ECC write in test, refused", refused, 1);
        check("ECC write in test, RING_CTRL.error", error_flag, 1);

        // Collar 8 is invalid and so not in test, but the run has it in COLLAR_EN
        ring_try(g, RING_TYPE_C_COLLAR, REG_ECC, 0, '0, refused, error_flag, wide);
        check("type C read during the run, refused", refused, 0);
        check("type C read during the run", wide, 0);
        ring_try(g, RING_TYPE_C_COLLAR, REG_ECC, 1, '1, refused, error_flag, wide);
        check("type C write while enabled in the run, refused", refused, 1);
        check("type C write while enabled in the run, RING_CTRL.error", error_flag, 1);
      end
      read_reg(SCHED_STATUS, status);
    end while (!status[1]);
    check_true("the refused write was tried during the run", samples.size() > 3);
    ecc_finish(plan, 1, status);
    check_outcome("first ECC run", g, c, 1, 1);
    check_reg("INVALID_MAP of the ECC run", seq_reg(g, INVALID_MAP), 16'h0100);
    check_ecc_register("after the first ECC run", g, c, expected);
    check("ECC after the first run, model", models[g].collars[c].ecc_word(), expected);
    check_ecc_register("type C after the ECC run", g, RING_TYPE_C_COLLAR, 0);
    foreach (samples[k]) begin
      $display("RESULT ECC read during the run, sample %0d: %s", k, ecc_text(samples[k]));
      check_ecc_prefix($sformatf("sample %0d", k), samples[k], expected);
    end

    // A write clears it, whatever its data
    ring_try(g, c, REG_ECC, 1, {$urandom, $urandom}, refused, error_flag, wide);
    check("ECC write after the run, refused", refused, 0);
    check("ECC write after the run, RING_CTRL.error", error_flag, 0);
    models[g].collars[c].ecc_clear();
    check_ecc_register("after the clearing write", g, c, 0);

    // A second ECC run counts from zero, and an ordinary run leaves the
    // register alone
    cfg = ring_test_config(16'h0010);
    ecc_run(cfg, plan);
    check_ecc_register("after the second ECC run", g, c, expected);
    cfg = ring_test_config(16'h0010);
    run_one(cfg, 1, plan);
    check_true("the ordinary run fails on the stuck cells", models[g].collars[c].fail);
    check_ecc_register("after an ordinary run", g, c, expected);
    check_outcome("ordinary run", g, c, 1, 0);
  endtask

  // Stuck I/O 21 of type B collar 4 under a checkerboard, read by one
  // diagnosis element under the stall policy. Bit 21 of column c sits on
  // bit line 84 + c, so the r0 reads of the words with r[0] equal to c[0]
  // expect it at 0 and see one wrong bit. Each of these 2,048 reads is
  // corrected and makes a record, so the buffer fills at once and every
  // group after it waits for a pop.
  localparam int STALL_IO = 21;

  task automatic test_ecc_field_stall_log();
    int g = 0;
    int c = 4;
    int inst = instance_of(g, c);
    int records = words(1) / 2;
    run_config cfg = single_collar(g, c, 2);
    element_t program_elements[$];
    run_plan plan;
    capture_model cap;
    cmb_tb_pkg::word_t io_bit = '0;
    bit [31:0] data;
    bit [31:0] status;
    int other_bits = 0;

    check_code_table();
    stuck_io(inst, STALL_IO, 1);
    io_bit[STALL_IO] = 1'b1;
    program_elements.push_back(element('{OP_W0}, 0, 0, 1));
    program_elements.push_back(element('{OP_R0}, 0, 0, 1));
    program_elements[1].diagnosis = 1;
    set_program(cfg, program_elements);
    ecc_start(cfg, plan);

    wait_log_status(g, 9, 20000);
    cmb_tb_top.wait_cycles(40);
    read_reg(seq_reg(g, SEQ_STATUS), data);
    check("SEQ_STATUS.stalled with a full buffer", data[SEQ_STALLED], 1);
    ecc_finish(plan, 100, status);

    cap = models[g].capture;
    check("records predicted", cap.all.size(), records);
    check("records kept", cap.kept.size(), records);
    check("records dropped", cap.dropped, 0);
    check("records read", logged[g].size(), records);
    foreach (logged[g][k]) if (logged[g][k][96+:WORD_W] !== io_bit) other_bits++;
    check("records with a bit other than the stuck I/O", other_bits, 0);
    check_true("stall cycles predicted", cap.stalls > 0);
    check_outcome("stall run", g, c, 0, 1);
    if (logged[g].size() != 0)
      check_ecc_register("stall run", g, c,
                         ecc_register_word(ecc_expect(records, 0, 0, ecc_column(STALL_IO),
                                                      ECC_CORRECTED, 0, logged[g][0][63:48])));
    if (cap.kept.size() != 0)
      check("ECC after the stall run, model", models[g].collars[c].ecc_word(),
            ecc_register_word(ecc_expect(records, 0, 0, ecc_column(STALL_IO), ECC_CORRECTED, 0,
                                         cap.kept[0].addr)));
    read_reg(seq_reg(g, DLOG_STALLS), data);
    $display("RESULT ECC stall run: %0d corrected reads logged, %0d stall cycles, none dropped",
             logged[g].size(), data);
  endtask

  // Check bit I/O 66 of type B collar 5 stuck at 1, and bit 40 of word
  // (row 300, column 1). ECC March C- writes check bits 8'h00 under the
  // solid background, which even rows store as 0 and odd rows as 1, so
  // I/O 66 is wrong in every read of an even row. The r0 reads of word
  // (300, 1) then have two wrong bits and fail. The analyser gives I/O 66
  // a spare column in its second stage and row 300 a spare row in the
  // final allocation.
  localparam int REPAIR_IO = 66;
  localparam int REPAIR_ROW = 300;

  task automatic test_ecc_field_repair();
    int g = 0;
    int c = 5;
    int inst = instance_of(g, c);
    int r = repair_index(g, c);
    int n = words(1);
    run_config cfg = march_run(g, 16'(1) << c);
    run_plan plan;
    bit [41:0] repair_result = bundle(2'b01, REPAIR_ROW, 0, 2'b01, REPAIR_IO, 0);
    bit [63:0] expected;

    repair.power_on();
    stuck_io(inst, REPAIR_IO, 1);
    stuck_cell(inst, 0, REPAIR_ROW, 1, 40, 1);
    // Five reads of each even-row word, three of them r0 reads of the word with two wrong bits
    expected = ecc_register_word(ecc_expect(5 * n / 2 - 3, 3, 0, ecc_column(REPAIR_IO),
                                            ECC_CORRECTED, 0, 0));
    set_mask(24'(1) << r);

    cfg.ecc = 1;
    repair_run(cfg, RUN_ANALYSIS, plan);
    check_outcome("ECC analysis run", g, c, 1, 1);
    check_ecc_register("ECC analysis run", g, c, expected);
    check("ECC after the analysis run, model", models[g].collars[c].ecc_word(), expected);
    $display("RESULT ECC analysis run on collar %0d: %s", c, repair.analysers[r].text());
    check("pending result of the model", repair.analysers[r].result(), repair_result);
    check("pending flag of the model", repair.analysers[r].pending, 1);
    check_repair_registers("after the ECC analysis run", 24'(1) << r);
    check_collar_repair("after the ECC analysis run", g, 16'(1) << c);

    command(CMD_APPLY);
    check_repair_registers("after APPLY", 24'(1) << r);
    check("repair register after APPLY", repair.registers[r], repair_result);

    cfg = march_run(g, 16'(1) << c);
    cfg.ecc = 1;
    repair_run(cfg, RUN_ANALYSIS, plan);
    check_true("collar passes after the repair", models[g].collars[c].passed);
    check_outcome("ECC rerun", g, c, 0, 0);
    check_ecc_register("ECC rerun", g, c, 0);
    check("ECC after the rerun, model", models[g].collars[c].ecc_word(), 0);
    check_repair_registers("after the ECC rerun", 24'(1) << r);
  endtask

  // Contents as found, outcome and ECC register of every collar of the
  // group after a transparent ECC run. A collar outside the run keeps its
  // register at 0.
  task automatic check_latent_run(string when, run_config cfg, bit [63:0] expected[int]);
    int g = cfg.group;
    for (int c = 0; c < collar_count(g); c++) begin
      int inst = instance_of(g, c);
      if (!cfg.collar_en[c]) begin
        check_ecc_register(when, g, c, 0);
        continue;
      end
      void'(transparent_unchanged(when, inst));
      check($sformatf("%s: latent words left in collar %0d", when, c),
            cmb_tb_ecc_pkg::mem_count_bad_words(inst), expected[c] != 0);
      check_outcome($sformatf("%s, collar %0d", when, c), g, c, 0, 0);
      check_ecc_register(when, g, c, expected[c]);
      check($sformatf("%s: ECC collar %0d, model", when, c), models[g].collars[c].ecc_word(),
            expected[c]);
    end
    check_reg($sformatf("%s: FAIL_MAP", when), seq_reg(g, FAIL_MAP), 0);
    check_predictions(cfg);
  endtask

  // Transparent ECC March C- on codeword contents of type B collars 4, 5
  // and 6, which share one parallel pass. Collar 4 holds codewords only,
  // collar 5 one word with a latent single-bit error and collar 6 one word
  // with a latent double error. Each latent error is graded once at the
  // first read of element 1 and stays in the contents.
  task automatic test_ecc_field_latent_b();
    int g = 0;
    int n = words(1);
    run_config cfg = transparent_march(g, 16'h0070);
    run_plan plan;
    bit [63:0] expected[int];
    int unsigned single_addr = $urandom_range(n - 1);
    int unsigned double_addr = $urandom_range(n - 1);
    int single_bit = $urandom_range(ECC_SLICE_W - 1);
    int double_low = $urandom_range(ECC_SLICE_W - 2);
    int double_high = $urandom_range(ECC_SLICE_W - 1, double_low + 1);
    cmb_tb_pkg::word_t bits;

    check_code_table();
    for (int c = 4; c <= 6; c++) fill_instance_codewords(instance_of(g, c));
    bits = '0;
    bits[single_bit] = 1'b1;
    flip_bits(instance_of(g, 5), single_addr, bits);
    bits[single_bit] = 1'b0;
    bits[double_low] = 1'b1;
    bits[double_high] = 1'b1;
    flip_bits(instance_of(g, 6), double_addr, bits);
    for (int c = 4; c <= 6; c++) transparent_dump(instance_of(g, c));
    $display("RESULT latent errors: collar 5 address 'h%0h bit %0d, collar 6 address 'h%0h bits %0d and %0d",
             single_addr, single_bit, double_addr, double_low, double_high);

    expected[4] = 0;
    expected[5] = ecc_register_word(ecc_expect(1, 0, 0, ecc_column(single_bit), ECC_CORRECTED, 1,
                                               single_addr));
    expected[6] = ecc_register_word(ecc_expect(0, 1, 0,
                                               ecc_column(double_low) ^ ecc_column(double_high),
                                               ECC_FAILING, 1, double_addr));
    ecc_run(cfg, plan);
    check_latent_run("transparent ECC March C-", cfg, expected);
  endtask

  // Type A collar 0 with a latent single-bit error in slice 1 of one word,
  // under a transparent ECC element (r0, w1, r1, w0). One element keeps
  // the 16,384-word run short, and it is the one whose first reads are graded.
  task automatic test_ecc_field_latent_a();
    int g = 0;
    int c = 0;
    int inst = instance_of(g, c);
    run_config cfg = single_collar(g, c, 2);
    element_t program_elements[$];
    run_plan plan;
    bit [63:0] expected[int];
    int unsigned addr = $urandom_range(words(0) - 1);
    int slice_bit = $urandom_range(ECC_SLICE_W - 1);
    cmb_tb_pkg::word_t bits = '0;

    check_code_table();
    cfg.transparent = 1;
    program_elements.push_back(element('{OP_R0, OP_W1, OP_R1, OP_W0}));
    set_program(cfg, program_elements);
    fill_instance_codewords(inst);
    bits[ECC_SLICE_W+slice_bit] = 1'b1;
    flip_bits(inst, addr, bits);
    transparent_dump(inst);
    $display("RESULT latent error: type A address 'h%0h, slice 1 bit %0d", addr, slice_bit);

    expected[c] = ecc_register_word(ecc_expect(1, 0, 1, ecc_column(slice_bit), ECC_CORRECTED, 1,
                                               addr));
    ecc_run(cfg, plan);
    check_latent_run("transparent ECC element on type A", cfg, expected);
  endtask

  // Every test runs in one process, so that each body is built once
  int ecc_field_test_code;
  int unsigned ecc_field_tests_requested = 0;
  int unsigned ecc_field_tests_served = 0;

  initial begin
    forever begin
      wait (ecc_field_tests_requested != ecc_field_tests_served);
      case (ecc_field_test_code)
        0: test_ecc_field_stall_log();
        1: test_ecc_field_repair();
        2: test_ecc_field_latent_b();
        3: test_ecc_field_latent_a();
        default: test_ecc_field_ring_register();
      endcase
      ecc_field_tests_served++;
    end
  end

  task automatic ecc_field_test(int code);
    ecc_field_test_code = code;
    ecc_field_tests_requested++;
    wait (ecc_field_tests_served == ecc_field_tests_requested);
  endtask

  `CMB_LISTED_TEST("ecc_field_stall_log", ecc_field_test(0))
  `CMB_LISTED_TEST("ecc_field_repair_b", ecc_field_test(1))
  `CMB_LISTED_TEST("ecc_field_latent_b", ecc_field_test(2))
  `CMB_LISTED_TEST("ecc_field_latent_a", ecc_field_test(3))
  `CMB_LISTED_TEST("ecc_field_ring_register", ecc_field_test(4))
