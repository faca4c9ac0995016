// Transparent March runs in the field, included in cmb_tb_tests

  localparam bit [31:0] SCHED_ABORT = 32'h0000_0002;
  localparam bit [15:0] STATUS_CLEAR = 16'h0040;
  localparam int STATUS_ALTERED = 8;
  localparam bit [31:0] CRC_POLYNOMIAL = 32'h04C1_1DB7;

  typedef cmb_tb_pkg::word_t memory_word_t;
  typedef memory_word_t memory_contents_t[];

  // Contents of each instance as the last run found them
  memory_contents_t transparent_found[int];

  // Setup
  function automatic run_config transparent_march(int group, bit [15:0] collars);
    run_config cfg = new(group, 0);
    cfg.collar_en = collars;
    cfg.transparent = 1;
    return cfg;
  endfunction

  function automatic string instance_text(int inst);
    int g = cmb_tb_pkg::cmb_inst_group(inst);
    int c = cmb_tb_pkg::cmb_inst_collar(inst);
    return $sformatf("instance %0d (group %0d collar %0d, type %s)", inst, g, c,
                     type_shape(collar_type(g, c)).name);
  endfunction

  // Back-door copy of the contents, and the compare after a run
  function automatic void transparent_dump(int inst);
    memory_contents_t contents;
    cmb_tb_pkg::mem_dump(inst, contents);
    transparent_found[inst] = contents;
  endfunction

  function automatic int transparent_compare(string when, int inst,
                                             const ref memory_contents_t expected);
    string first;
    int count = cmb_tb_pkg::mem_compare(inst, expected, first);
    if (count != 0)
      fail_case($sformatf("%s: words of %s changed", when, instance_text(inst)), "none",
                $sformatf("%0d, first %s", count, first));
    return count;
  endfunction

  function automatic int transparent_unchanged(string when, int inst);
    memory_contents_t expected = transparent_found[inst];
    return transparent_compare(when, inst, expected);
  endfunction

  // Contents after a run that was cut short, against the model's. The
  // model takes the writes issued before a given cycle of the plan, and the
  // plan's cycles follow from the first operation at the pins. Every write
  // of a transparent March C- complements its word, so the words written an
  // odd number of times must also be exactly the complemented ones.
  function automatic int cut_contents(string when, run_plan plan, int collar);
    int inst = instance_of(plan.cfg.group, collar);
    memory_contents_t found = transparent_found[inst];
    memory_contents_t predicted;
    memory_contents_t complemented = transparent_found[inst];
    memory_word_t all = cmb_tb_pkg::width_mask(inst);
    longint first_issue = -1;
    longint start;
    longint stop_issue;
    int writes = 0;
    int last = cmb_tb_pkg::pin_log[inst].size() - 1;

    foreach (plan.passes[p]) begin
      longint issue = plan.passes[p].begin_cycle + 3;
      if (!plan.passes[p].active[collar]) continue;
      foreach (plan.passes[p].slots[s]) begin
        if (!plan.passes[p].slots[s].pause) begin
          first_issue = issue;
          break;
        end
        issue += plan.passes[p].slots[s].count;
      end
      if (first_issue >= 0) break;
    end
    if (last < 0 || first_issue < 0) begin
      fail_case($sformatf("%s: operations at the pins of %s", when, instance_text(inst)),
                "some", "none");
      return 0;
    end
    // Pin cycle = start + issue + 1, and the model stops one past the last issue
    start = longint'(cmb_tb_pkg::pin_log[inst][0].cycle) - first_issue - 1;
    stop_issue = longint'(cmb_tb_pkg::pin_log[inst][last].cycle) - start;
    models[plan.cfg.group].predict_contents(plan, collar, found, predicted, stop_issue);
    void'(transparent_compare({when, ", against the model"}, inst, predicted));

    foreach (cmb_tb_pkg::pin_log[inst][k])
      if (cmb_tb_pkg::pin_log[inst][k].write) begin
        complemented[cmb_tb_pkg::pin_log[inst][k].addr] ^= all;
        writes++;
      end
    void'(transparent_compare({when, ", complemented by its writes"}, inst, complemented));
    return writes;
  endfunction

  // Serial loop of the SIGNATURE register
  function automatic bit [31:0] crc_step(bit [31:0] signature, memory_word_t data, int width);
    for (int i = width - 1; i >= 0; i--) begin
      bit feedback = signature[31] ^ data[i];
      signature = {signature[30:0], 1'b0} ^ (feedback ? CRC_POLYNOMIAL : 32'h0);
    end
    return signature;
  endfunction

  // Signatures of a transparent March C- from its reads at the pins. The
  // prediction pass reads each of the five elements once over N words with
  // polarities 0, 1, 0, 1 and 0, and feeds each word XOR its polarity. The
  // test pass feeds every read word as it is.
  function automatic void march_signatures(int inst, output bit [31:0] prediction,
                                           output bit [31:0] signature,
                                           output bit prediction_done);
    int width = cmb_tb_pkg::inst_width(inst);
    int n = cmb_tb_pkg::inst_words(inst);
    memory_word_t all = cmb_tb_pkg::width_mask(inst);
    int reads = 0;
    prediction = '0;
    signature = '0;
    prediction_done = 0;
    foreach (cmb_tb_pkg::pin_log[inst][k]) begin
      cmb_tb_pkg::pin_op_t op = cmb_tb_pkg::pin_log[inst][k];
      if (op.write) continue;
      if (reads < 5 * n) begin
        signature = crc_step(signature, ((reads / n) % 2 == 1) ? op.rdata ^ all : op.rdata, width);
      end else begin
        if (!prediction_done) begin
          prediction = signature;
          signature = '0;
          prediction_done = 1;
        end
        signature = crc_step(signature, op.rdata, width);
      end
      reads++;
    end
    if (reads == 5 * n && !prediction_done) begin
      prediction = signature;
      signature = '0;
      prediction_done = 1;
    end
  endfunction

  // PREDICTION of every enabled collar against the model, and for March C-
  // both signatures against the reads at the pins
  task automatic check_predictions(run_config cfg);
    for (int c = 0; c < collar_count(cfg.group); c++) begin
      int inst = instance_of(cfg.group, c);
      bit [63:0] wide;
      bit [31:0] prediction, signature;
      bit complete;
      if (!cfg.collar_en[c]) continue;
      ring_read(cfg.group, c, REG_PREDICTION, wide);
      check($sformatf("PREDICTION group %0d collar %0d", cfg.group, c), wide,
            models[cfg.group].collars[c].prediction);
      if (cfg.program_select != 0) continue;
      march_signatures(inst, prediction, signature, complete);
      check($sformatf("PREDICTION group %0d collar %0d, from the reads", cfg.group, c), wide,
            prediction);
      ring_read(cfg.group, c, REG_SIGNATURE, wide);
      check($sformatf("SIGNATURE group %0d collar %0d, from the reads", cfg.group, c), wide,
            signature);
    end
  endtask

  // Runs and waits
  task automatic transparent_start(bit [4:0] request);
    write_reg(SCHED_CTRL, {19'b0, request, 8'h05});
  endtask

  task automatic transparent_wait_done(output bit [31:0] status);
    int polls = 0;
    do begin
      cmb_tb_top.wait_cycles(500);
      read_reg(SCHED_STATUS, status);
      polls++;
    end while (!status[1] && polls < 10000);
    if (!status[1]) fail_case("run end", "done", "still running");
  endtask

  // Operations of one kind at an instance's pins since the pin log was
  // cleared. The log is scanned once, as it grows.
  task automatic wait_pin_ops(int inst, bit writes, int count);
    int seen = 0;
    int next = 0;
    int waited = 0;
    while (seen < count && waited < 2_000_000) begin
      cmb_tb_top.wait_cycles(4);
      waited += 4;
      for (; next < cmb_tb_pkg::pin_log[inst].size(); next++)
        if (cmb_tb_pkg::pin_log[inst][next].write == writes) seen++;
    end
    if (seen < count)
      fail_case($sformatf("%s at the pins of %s", writes ? "writes" : "reads", instance_text(inst)),
                $sformatf("%0d", count), $sformatf("%0d", seen));
  endtask

  // Functional traffic of random data, every word of one instance
  memory_contents_t func_written[int];

  task automatic func_fill(int inst);
    memory_contents_t written = new[cmb_tb_pkg::inst_words(inst)];
    foreach (written[a]) begin
      written[a] = cmb_tb_pkg::random_word(inst);
      cmb_tb_top.func_write(inst, a, written[a]);
    end
    func_written[inst] = written;
  endtask

  task automatic func_check(string when, int inst);
    memory_contents_t written = func_written[inst];
    int wrong = 0;
    foreach (written[a]) begin
      memory_word_t data;
      cmb_tb_top.func_read(inst, a, data);
      if (data === written[a]) continue;
      if (wrong == 0)
        fail_case($sformatf("%s: functional read of %s address 'h%0h", when,
                            instance_text(inst), a),
                  $sformatf("'h%0h", written[a]), $sformatf("'h%0h", data));
      wrong++;
    end
    $display("RESULT %s: %0d functional reads of %s, %0d wrong", when, written.size(),
             instance_text(inst), wrong);
  endtask

  // Fault primitives under transparent March C-. Every instance that holds
  // a fault of the loaded file takes part, its contents random. A retention
  // victim starts at the opposite of its value, so that the test pass's
  // first write arms it and the prediction pass leaves it alone.
  function automatic void set_cell(int inst, cmb_tb_pkg::fault_t f, bit physical);
    int bit_index, col;
    int unsigned addr;
    memory_word_t word;
    cmb_tb_pkg::pcol_to_bit(inst, f.line, bit_index, col);
    addr = cmb_tb_pkg::phys_to_log(inst, f.bank, f.row, col);
    word = cmb_tb_pkg::mem_peek(inst, addr);
    word[bit_index] = physical ^ cmb_tb_pkg::inverted(inst, f.row, f.line);
    cmb_tb_pkg::mem_poke(inst, addr, word);
  endfunction

  function automatic void prepare_retention(int inst);
    foreach (cmb_tb_pkg::faults[inst][k])
      if (cmb_tb_pkg::faults[inst][k].kind == cmb_tb_pkg::FAULT_RET)
        set_cell(inst, cmb_tb_pkg::faults[inst][k], !cmb_tb_pkg::faults[inst][k].value);
  endfunction

  // Soft repair under which the spare cells of a fault file show: both spare
  // rows and both spare columns in use
  function automatic bit [41:0] spare_repair(int inst);
    if (cmb_tb_pkg::inst_type(inst) == 0)
      return cmb_ref_repair_pkg::bundle(2'b11, 512 * 1 + 300, 512 * 3 + 45, 2'b11, 17, 130);
    return cmb_ref_repair_pkg::bundle(2'b11, 100, 77, 2'b11, 5, 60);
  endfunction

  // mem_exclude_faults leaves spare cells alone, so their words are found
  // here from the repair in use
  function automatic void exclude_spare_cells(int inst);
    logic [41:0] repair_bundle = cmb_tb_pkg::repair_state[inst];
    int rows = cmb_tb_pkg::inst_rows(inst);
    int mux = cmb_tb_pkg::inst_mux(inst);
    foreach (cmb_tb_pkg::spare_faults[inst][k]) begin
      cmb_tb_pkg::spare_fault_t f = cmb_tb_pkg::spare_faults[inst][k];
      int key, col, bit_index;
      memory_word_t bits = '0;
      case (f.kind)
        cmb_tb_pkg::SPARE_ROW_CELL: begin
          key = cmb_ref_repair_pkg::row_field(repair_bundle, f.row_spare);
          col = f.col;
          bit_index = f.bit_index;
        end
        cmb_tb_pkg::SPARE_COLUMN_CELL: begin
          key = f.index / mux;
          col = f.index % mux;
          bit_index = cmb_ref_repair_pkg::col_field(repair_bundle, f.column_spare);
        end
        default: begin
          key = cmb_ref_repair_pkg::row_field(repair_bundle, f.row_spare);
          col = f.col;
          bit_index = cmb_ref_repair_pkg::col_field(repair_bundle, f.column_spare);
        end
      endcase
      bits[bit_index] = 1'b1;
      cmb_tb_pkg::mem_exclude_bits(inst, cmb_tb_pkg::phys_to_log(inst, key / rows, key % rows, col),
                                   bits);
    end
  endfunction

  function automatic bit has_fault(int inst);
    return cmb_tb_pkg::faults[inst].size() != 0 || cmb_tb_pkg::spare_faults[inst].size() != 0;
  endfunction

  function automatic string fault_name(int inst);
    if (cmb_tb_pkg::spare_faults[inst].size() != 0)
      case (cmb_tb_pkg::spare_faults[inst][0].kind)
        cmb_tb_pkg::SPARE_ROW_CELL: return "spare_row_saf";
        cmb_tb_pkg::SPARE_COLUMN_CELL: return "spare_column_saf";
        default: return "spare_cross_saf";
      endcase
    if (cmb_tb_pkg::faults[inst].size() == 0) return "no fault";
    case (cmb_tb_pkg::faults[inst][0].kind)
      cmb_tb_pkg::FAULT_SAF: return "saf";
      cmb_tb_pkg::FAULT_TF: return "tf";
      cmb_tb_pkg::FAULT_CFST: return "cfst";
      cmb_tb_pkg::FAULT_CFID: return "cfid";
      cmb_tb_pkg::FAULT_RDF: return "rdf";
      cmb_tb_pkg::FAULT_DRDF: return "drdf";
      cmb_tb_pkg::FAULT_DYNRDF: return "dynrdf";
      cmb_tb_pkg::FAULT_AF: return "af";
      default: return "ret";
    endcase
  endfunction

  task automatic test_transparent_faults();
    run_config cfgs[$];
    run_plan plans[$];
    bit [63:0] faulty = '0;

    for (int inst = 0; inst < SRAM_INSTANCES; inst++) faulty[inst] = has_fault(inst);
    if (faulty == 0) begin
      fail_case("fault file", "faults on some instances", "none loaded");
      return;
    end

    for (int g = 0; g < GROUPS; g++) begin
      bit [15:0] collars = '0;
      for (int c = 0; c < 16; c++) collars[c] = faulty[instance_of(g, c)];
      if (collars != 0) cfgs.push_back(transparent_march(g, collars));
    end
    // Spare cells show only under a repair, loaded as soft repair
    for (int inst = 0; inst < SRAM_INSTANCES; inst++) begin
      int r = cmb_ref_repair_pkg::repair_index(cmb_tb_pkg::cmb_inst_group(inst),
                                               cmb_tb_pkg::cmb_inst_collar(inst));
      if (cmb_tb_pkg::spare_faults[inst].size() == 0 || r < 0) continue;
      resource_write(r, spare_repair(inst));
      cmb_tb_top.wait_cycles(4);
      check($sformatf("soft repair of %s at the memory", instance_text(inst)),
            cmb_tb_pkg::repair_state[inst], repair.registers[r]);
    end

    cmb_tb_pkg::mem_clear_exclusions();
    for (int inst = 0; inst < SRAM_INSTANCES; inst++) begin
      if (!faulty[inst]) continue;
      cmb_tb_pkg::mem_fill_random(inst);
      prepare_retention(inst);
      cmb_tb_pkg::mem_exclude_faults(inst);
      exclude_spare_cells(inst);
      transparent_dump(inst);
    end

    run_groups(cfgs, 1, 0, plans);
    foreach (cfgs[k]) check_predictions(cfgs[k]);

    for (int inst = 0; inst < SRAM_INSTANCES; inst++) begin
      collar_model collar;
      string kind = fault_name(inst);
      string how;
      int changed;
      if (!faulty[inst]) continue;
      collar = models[cmb_tb_pkg::cmb_inst_group(inst)].collars[cmb_tb_pkg::cmb_inst_collar(inst)];
      changed = transparent_unchanged($sformatf("%s under transparent March C-", kind), inst);
      how = !collar.fail ? "not detected" :
            collar.fail_valid && collar.signature_fail ? "detected by compare and signature" :
            collar.fail_valid ? "detected by compare" : "detected by signature";
      $display("RESULT transparent March C- with %s on %s: %s, %0d words changed outside its cells",
               kind, instance_text(inst), how, changed);
      // March C- sees every stuck-at and transition fault, spare cells included
      if (kind == "saf" || kind == "tf" || kind.substr(0, 5) == "spare_")
        check_true($sformatf("%s on %s detected", kind, instance_text(inst)), collar.fail);
    end
  endtask

  // A word corrupted before an element's first read is taken as found by
  // that read, so only the signature sees it. Collar 8 holds a read
  // destructive cell that the prediction pass flips, and collar 9 the
  // last word of the ascending element with a retention fault that flips
  // during the pause, before the descending element reads it first. Both
  // cells hold a value that their fault acts on only where intended.
  task automatic test_transparent_signature_only();
    run_config cfg = new(0, 2);
    run_plan plan;
    element_t program_elements[$];
    cfg.collar_en = 16'h0300;
    cfg.transparent = 1;
    cfg.pause[0] = 3000;
    program_elements.push_back(element('{OP_R0, OP_W1}));
    program_elements.push_back(pause_element(1, 1));
    program_elements.push_back(element('{OP_R1, OP_R1, OP_W0}, 1));
    set_program(cfg, program_elements);

    cmb_tb_pkg::mem_clear_exclusions();
    for (int c = 8; c <= 9; c++) begin
      int inst = instance_of(0, c);
      cmb_tb_pkg::mem_fill_random(inst);
      foreach (cmb_tb_pkg::faults[inst][k]) begin
        cmb_tb_pkg::fault_t f = cmb_tb_pkg::faults[inst][k];
        set_cell(inst, f, f.kind == cmb_tb_pkg::FAULT_RET ? !f.value : f.value);
      end
      cmb_tb_pkg::mem_exclude_faults(inst);
      transparent_dump(inst);
    end

    run_one(cfg, 1, plan);
    check_predictions(cfg);
    for (int c = 8; c <= 9; c++) begin
      collar_model collar = models[0].collars[c];
      int inst = instance_of(0, c);
      string kind = fault_name(inst);
      bit [63:0] wide;
      ring_read(0, c, REG_STATUS, wide);
      check($sformatf("%s on collar %0d: STATUS", kind, c), wide, 64'h0085);
      $display("RESULT signature only, %s on collar %0d: STATUS 'h%0h, SIGNATURE 'h%08h, PREDICTION 'h%08h",
               kind, c, wide, collar.signature, collar.prediction);
      ring_read(0, c, REG_EXEC, wide);
      check($sformatf("%s on collar %0d: EXEC_STATUS fail_valid", kind, c), wide[20], 0);
      check($sformatf("%s on collar %0d: model compare fails", kind, c), collar.fail_valid, 0);
      check($sformatf("%s on collar %0d: model signature_fail", kind, c), collar.signature_fail, 1);
      void'(transparent_unchanged($sformatf("%s, signature only", kind), inst));
    end
    check_reg("FAIL_MAP with both signatures failing", seq_reg(0, FAIL_MAP), 32'h0300);
  endtask

  // Aborts through SCHED_CTRL in mid-element, on type B collar 4. N is
  // 4,096, so each prediction element takes N reads and each test element
  // N writes.
  localparam int ABORT_COLLAR = 4;

  task automatic check_aborted(string when, run_plan plan, int collar, bit altered,
                               bit in_test_pass);
    int inst = instance_of(0, collar);
    bit [31:0] prediction, signature;
    bit prediction_done;
    bit [31:0] data;
    bit [63:0] wide;
    bit [63:0] status;
    bit [63:0] seen_status;
    int writes;

    // Both come from the reads at the pins, all of which completed
    march_signatures(inst, prediction, signature, prediction_done);
    check($sformatf("%s: prediction pass complete", when), prediction_done, in_test_pass);

    read_reg(SCHED_STATUS, data);
    check($sformatf("%s: SCHED_STATUS", when), data & 32'hFFFF_FFCF, 32'h0100_010E);
    // Done and aborted in a pass of type B. The collar field names only
    // sequential runs.
    read_reg(seq_reg(0, SEQ_STATUS), data);
    check($sformatf("%s: SEQ_STATUS", when), data & 32'h0070_01FF, 32'h0010_000A);
    check_reg($sformatf("%s: DONE_MAP", when), seq_reg(0, DONE_MAP), 0);
    check_reg($sformatf("%s: FAIL_MAP", when), seq_reg(0, FAIL_MAP), 0);
    check_reg($sformatf("%s: INVALID_MAP", when), seq_reg(0, INVALID_MAP), 0);

    status = '0;
    status[5:4] = repair.collar_field(0, collar);
    status[STATUS_ALTERED] = altered;
    ring_read(0, collar, REG_STATUS, seen_status);
    check($sformatf("%s: STATUS", when), seen_status, status);
    ring_read(0, collar, REG_SIGNATURE, wide);
    check($sformatf("%s: SIGNATURE", when), wide, signature);
    ring_read(0, collar, REG_PREDICTION, wide);
    check($sformatf("%s: PREDICTION", when), wide, prediction);

    writes = 0;
    if (in_test_pass) writes = cut_contents(when, plan, collar);
    else void'(transparent_unchanged(when, inst));
    $display("RESULT %s: %0d operations at the pins, %0d writes, STATUS 'h%0h", when,
             cmb_tb_pkg::pin_log[inst].size(), writes, seen_status);
  endtask

  task automatic aborted_run(string when, bit writes, int count, bit altered);
    run_config cfg = transparent_march(0, 16'(1) << ABORT_COLLAR);
    run_plan plan = new(cfg);
    int inst = instance_of(0, ABORT_COLLAR);
    bit [31:0] status;
    configure(cfg);
    transparent_dump(inst);
    cmb_tb_pkg::clear_pin_log();
    transparent_start(5'b00001);
    wait_pin_ops(inst, writes, count);
    write_reg(SCHED_CTRL, SCHED_ABORT);
    transparent_wait_done(status);
    check_aborted(when, plan, ABORT_COLLAR, altered, writes);
  endtask

  task automatic test_transparent_aborts();
    int n = words(collar_type(0, ABORT_COLLAR));
    run_config cfg = transparent_march(0, 16'(1) << ABORT_COLLAR);
    run_plan plan;
    int inst = instance_of(0, ABORT_COLLAR);
    bit [63:0] wide;
    bit [63:0] during = '1;

    // In the prediction pass, halfway through its second element
    aborted_run("abort in the prediction pass", 0, n + n / 2, 0);

    // In the test pass, halfway through its second element, then the
    // STATUS clear
    aborted_run("abort in the test pass", 1, n + n / 2, 1);
    ring_write(0, ABORT_COLLAR, REG_STATUS, STATUS_CLEAR);
    ring_read(0, ABORT_COLLAR, REG_STATUS, wide);
    check("STATUS after the clear", wide[STATUS_ALTERED], 0);

    // A few writes into the first element, then a full run, whose start
    // clears altered
    aborted_run("abort after the first writes", 1, 10, 1);
    transparent_dump(inst);
    cmb_tb_pkg::clear_pin_log();
    fork
      run_one(cfg, 0, plan);
      begin
        wait_pin_ops(inst, 0, 100);
        ring_read(0, ABORT_COLLAR, REG_STATUS, during);
      end
    join
    check("STATUS in the prediction pass after a start", during,
          {repair.collar_field(0, ABORT_COLLAR), 4'b0});
    check_predictions(cfg);
    check_true("full run after the aborts passes", models[0].collars[ABORT_COLLAR].passed);
    void'(transparent_unchanged("full run after the aborts", inst));
  endtask

  // rst_n in the test pass, por_n in the prediction pass and trst_n in the
  // test pass, on type C collar 8. Each of the first two leaves the block
  // idle with every collar register clear, and an access in the first cycle
  // after the reset is served.
  localparam int RESET_COLLAR = 8;

  task automatic check_after_reset(string when);
    bit [63:0] wide;
    bit [31:0] data;
    check_reg({when, ": SCHED_STATUS"}, SCHED_STATUS, 32'h0);
    check({when, ": bist_done"}, cmb_tb_top.bist_done, 0);
    check({when, ": bist_busy"}, cmb_tb_top.bist_busy, 0);
    check({when, ": mem_test"}, cmb_tb_top.mem_test, '0);
    read_reg(seq_reg(0, SEQ_STATUS), data);
    check({when, ": SEQ_STATUS"}, data & 32'hFFFF_FFDF, 0);
    check_reg({when, ": DONE_MAP"}, seq_reg(0, DONE_MAP), 0);
    check_reg({when, ": RUN_CFG"}, seq_reg(0, RUN_CFG), 0);
    ring_read(0, RESET_COLLAR, REG_STATUS, wide);
    check({when, ": STATUS"}, wide, 0);
    ring_read(0, RESET_COLLAR, REG_SIGNATURE, wide);
    check({when, ": SIGNATURE"}, wide, 0);
    ring_read(0, RESET_COLLAR, REG_PREDICTION, wide);
    check({when, ": PREDICTION"}, wide, 0);
  endtask

  task automatic transparent_reset(int kind);
    string name = kind == RESET_RST ? "rst_n" : kind == RESET_POR ? "por_n" : "trst_n";
    run_config cfg = transparent_march(0, 16'(1) << RESET_COLLAR);
    run_plan plan = new(cfg);
    int inst = instance_of(0, RESET_COLLAR);
    int n = words(collar_type(0, RESET_COLLAR));
    bit [31:0] status;
    bit [31:0] data;
    bit error;

    cmb_tb_pkg::mem_fill_random(inst);
    configure(cfg);
    seed_signatures(cfg);
    transparent_dump(inst);
    cmb_tb_pkg::clear_pin_log();
    transparent_start(5'b00001);
    // The prediction pass takes 5N reads and each test element N writes
    if (kind == RESET_POR) wait_pin_ops(inst, 0, 2 * n + n / 3);
    else wait_pin_ops(inst, 1, n + n / 2);

    if (kind == RESET_TRST) begin
      cmb_tb_top.u_tap.trst_reset();
      check("bist_busy across trst_n", cmb_tb_top.bist_busy, 1);
      transparent_wait_done(status);
      check_group(plan, 0);
      check_predictions(cfg);
      check_true("collar passes across trst_n", models[0].collars[RESET_COLLAR].passed);
      void'(transparent_unchanged("run across trst_n", inst));
      return;
    end

    if (kind == RESET_POR) begin
      cmb_tb_top.power_on_reset();
      repair.power_on();
    end else begin
      @(negedge cmb_tb_top.clk);
      cmb_tb_top.assert_rst_n();
      @(negedge cmb_tb_top.clk);
      check("mem_test after the first edge in rst_n", cmb_tb_top.mem_test, '0);
      cmb_tb_top.wait_cycles(40);
      @(negedge cmb_tb_top.clk);
      cmb_tb_top.release_rst_n();
      repair.warm_reset();
      // The setup phase follows the synchronizer's second edge
      cmb_tb_top.wait_cycles(1);
      cmb_tb_top.u_apb.read(seq_reg(0, SEQ_STATUS), data, error);
      check("APB read in the first cycle after rst_n, error", error, 0);
      check("APB read in the first cycle after rst_n, SEQ_STATUS", data & 32'hFFFF_FFDF, 0);
    end
    for (int g = 0; g < GROUPS; g++) models[g].reset();

    // The run never reports done
    cmb_tb_top.wait_cycles(2000);
    check_after_reset($sformatf("after %s in mid-run", name));
    if (kind == RESET_POR) void'(transparent_unchanged("por_n in the prediction pass", inst));
    else $display("RESULT rst_n in the test pass: %0d writes at the pins before the reset",
                  cut_contents("rst_n in the test pass", plan, RESET_COLLAR));

    // A full run on what the reset left
    transparent_dump(inst);
    run_one(cfg, 1, plan);
    check_predictions(cfg);
    check_true($sformatf("collar passes after %s", name), models[0].collars[RESET_COLLAR].passed);
    void'(transparent_unchanged($sformatf("run after %s", name), inst));
  endtask

  task automatic test_transparent_resets();
    transparent_reset(RESET_RST);
    transparent_reset(RESET_POR);
    transparent_reset(RESET_TRST);
  endtask

  // In-field flow over APB. Functional writes of random data, then a
  // transparent run of group 0 collars 4 and 8 through the scheduler beside
  // an ordinary March C- of group 3 collar 8 and a flash read. Demands are
  // 3, 2 and 2 against a budget of 5, so the flash controller waits for
  // group 3 to end and then runs beside the transparent run. The functional
  // reads afterwards return the data written before.
  task automatic test_transparent_field_flow();
    sched_case c = new("transparent run in the field");
    int field_instances[2] = '{instance_of(0, 4), instance_of(0, 8)};
    run_plan plan;

    use_apb = 1;
    foreach (field_instances[k]) func_fill(field_instances[k]);
    cmb_tb_pkg::mem_clear_exclusions();
    foreach (field_instances[k]) transparent_dump(field_instances[k]);

    c.weight[instance_of(0, 4)] = 3;
    c.weight[instance_of(0, 8)] = 2;
    c.weight[instance_of(3, 8)] = 2;
    c.budget = 5;
    c.seq_cfg[0] = transparent_march(0, 16'h0110);
    c.seq_cfg[3] = sched_march(3, 16'h0100);
    c.flash_cfg = sched_flash(3'b011, 0, 0);
    sched_execute(c);
    check("flash controller waited", cmb_tb_top.u_power.controller_rise[FLASH_CONTROLLER]
          > cmb_tb_top.u_power.controller_last[3], 1);

    plan = new(c.seq_cfg[0]);
    check_group(plan, 0);
    check_predictions(c.seq_cfg[0]);
    plan = new(c.seq_cfg[3]);
    check_group(plan, 0);
    check_true("group 0 collar 4 passes", models[0].collars[4].passed);
    check_true("group 0 collar 8 passes", models[0].collars[8].passed);
    check_true("group 3 collar 8 passes", models[3].collars[8].passed);

    foreach (field_instances[k]) begin
      void'(transparent_unchanged("transparent run in the field", field_instances[k]));
      func_check("after the transparent run", field_instances[k]);
    end
    check("flash model errors", cmb_tb_flash_pkg::flash_errors, 0);
  endtask

  // Every test runs in one process, so that each body is built once
  int transparent_test_code;
  int unsigned transparent_requested = 0;
  int unsigned transparent_served = 0;

  initial begin
    forever begin
      wait (transparent_requested != transparent_served);
      case (transparent_test_code)
        0: test_transparent_faults();
        1: test_transparent_signature_only();
        2: test_transparent_aborts();
        3: test_transparent_resets();
        default: test_transparent_field_flow();
      endcase
      transparent_served++;
    end
  end

  task automatic transparent_test(int code);
    transparent_test_code = code;
    transparent_requested++;
    wait (transparent_served == transparent_requested);
  endtask

  `CMB_LISTED_TEST("transparent_faults", transparent_test(0))
  `CMB_LISTED_TEST("transparent_signature_only", transparent_test(1))
  `CMB_LISTED_TEST("transparent_aborts", transparent_test(2))
  `CMB_LISTED_TEST("transparent_resets", transparent_test(3))
  `CMB_LISTED_TEST("transparent_field_flow", transparent_test(4))
