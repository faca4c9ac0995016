`timescale 1ps / 1ps

// Memory model checks: scrambling, pin protocol, fault primitives and repair
module tb_sram_model;

  import cmb_tb_pkg::*;
  import tb_sram_request_pkg::*;

  localparam int INST_A = 0;
  localparam int INST_B = 4;
  localparam int INST_C = 8;
  localparam int INST_D = 32;
  localparam int INST_E = 40;
  localparam int INST_F = 48;
  localparam int INST_G = 56;

  logic clk = 1'b0;
  int errors = 0;
  int checks = 0;

  always #1111 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  int inst_list[7] = '{INST_A, INST_B, INST_C, INST_D, INST_E, INST_F, INST_G};

  tb_sram_driver #(.INST(INST_A)) u_a (.clk(clk));
  tb_sram_driver #(.INST(INST_B)) u_b (.clk(clk));
  tb_sram_driver #(.INST(INST_C)) u_c (.clk(clk));
  tb_sram_driver #(.INST(INST_D)) u_d (.clk(clk));
  tb_sram_driver #(.INST(INST_E)) u_e (.clk(clk));
  tb_sram_driver #(.INST(INST_F)) u_f (.clk(clk));
  tb_sram_driver #(.INST(INST_G)) u_g (.clk(clk));

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      $display("TEST FAILED %s", what);
      errors++;
    end
  endfunction

  // Requests to the pin drivers, one at a time per instance
  task automatic mem_op(input int inst, input request_kind_e kind, input int unsigned read_addr,
                        input int unsigned write_addr, input word_t data, input word_t mask,
                        output word_t first, output word_t second);
    int unsigned ticket = completed[inst] + 1;
    requests[inst].push_back('{kind, read_addr, write_addr, data, mask});
    while (completed[inst] != ticket) @(posedge clk);
    first = first_result[inst];
    second = second_result[inst];
  endtask

  task automatic mem_write(input int inst, input int unsigned addr, input word_t data,
                           input word_t mask = '1);
    word_t unused_first, unused_second;
    mem_op(inst, REQ_WRITE, 0, addr, data, mask, unused_first, unused_second);
  endtask

  task automatic mem_read(input int inst, input int unsigned addr, output word_t data);
    word_t unused;
    mem_op(inst, REQ_READ, addr, 0, '0, '0, unused, data);
  endtask

  // Cells by physical coordinate, values as stored
  function automatic int unsigned cell_addr(int inst, int bank, int row, int line,
                                            output int bit_index);
    int col;
    pcol_to_bit(inst, line, bit_index, col);
    return phys_to_log(inst, bank, row, col);
  endfunction

  task automatic write_cell(input int inst, input int bank, input int row, input int line,
                            input bit value);
    int bit_index;
    int unsigned addr = cell_addr(inst, bank, row, line, bit_index);
    word_t data = mem_peek(inst, addr);
    data[bit_index] = value ^ inverted(inst, row, line);
    mem_write(inst, addr, data);
  endtask

  task automatic read_cell(input int inst, input int bank, input int row, input int line,
                           output bit value);
    int bit_index;
    int unsigned addr = cell_addr(inst, bank, row, line, bit_index);
    word_t data;
    mem_read(inst, addr, data);
    value = data[bit_index] ^ inverted(inst, row, line);
  endtask

  task automatic expect_cell(input int inst, input int bank, input int row, input int line,
                             input bit expected, input string what);
    bit value;
    read_cell(inst, bank, row, line, value);
    check(value == expected, $sformatf("mem %0d %s: cell %0d/%0d/%0d reads %0d, expected %0d",
                                       inst, what, bank, row, line, value, expected));
  endtask

  function automatic word_t random_data(int inst);
    return random_word(inst);
  endfunction

  // Scrambling
  task automatic test_scramble();
    int bank, row, col;
    log_to_phys(INST_A, 'h25, bank, row, col);
    check(bank == 1 && row == 'h1FE && col == 1, "type A worked example coordinates");
    check(pcol(INST_A, 3, 1) == 30 && inverted(INST_A, row, 30), "type A worked example bit 3");
    log_to_phys(INST_A, 'h10, bank, row, col);
    check(bank == 0 && row == 2 && col == 0, "type A L[4] is r'1");
    log_to_phys(INST_A, 'h2000, bank, row, col);
    check(bank == 2 && row == 0 && col == 0, "type A L[13] is b1");
    log_to_phys(INST_B, 'h800, bank, row, col);
    check(row == 'h3FF && col == 0, "type B mirror on r9");
    log_to_phys(INST_D, 'h1000, bank, row, col);
    check(bank == 1 && row == 'h3FF, "type D bank 1 mirrored");
    log_to_phys(INST_E, 'h1, bank, row, col);
    check(col == 4 && row == 0, "type E L[0] is c2");
    log_to_phys(INST_E, 'h402, bank, row, col);
    check(col == 1 && row == 'hFF, "type E mirror on r7");
    log_to_phys(INST_G, 'h100, bank, row, col);
    check(col == 1 && row == 0, "type G L[8] is c0");
    check(pcol(INST_F, 1, 1) == 2 && pcol(INST_F, 2, 1) == 5, "type F mirrored interleave");
    check(pcol(INST_B, 1, 1) == 5, "type B plain interleave");
    check(inverted(INST_B, 3, 0) && !inverted(INST_B, 2, 7), "type B inverts odd rows");
    check(inverted(INST_E, 2, 0) && !inverted(INST_E, 1, 0), "type E inverts on r[1]");
    check(inverted(INST_D, 0, 1) && !inverted(INST_F, 0, 2), "types D and F invert on pcol[0]");
    check(!inverted(INST_C, 1, 1) && !inverted(INST_G, 1, 1), "types C and G never invert");

    foreach (inst_list[k]) begin
      int inst = inst_list[k];
      int mismatches = 0;
      for (int addr = 0; addr < inst_words(inst); addr++) begin
        log_to_phys(inst, addr, bank, row, col);
        if (bank >= inst_banks(inst) || row >= inst_rows(inst) || col >= inst_mux(inst)
            || phys_to_log(inst, bank, row, col) != addr)
          mismatches++;
      end
      check(mismatches == 0, $sformatf("mem %0d scrambling is not a bijection", inst));
    end
  endtask

  // Pins, latency, masks and the log
  task automatic test_protocol();
    foreach (inst_list[k]) begin
      int inst = inst_list[k];
      word_t written[int unsigned];
      word_t data, mask, merged;
      int unsigned addr;
      int bank, row, col;

      clear_pin_log();
      repeat (8) begin
        addr = $urandom_range(inst_words(inst) - 1);
        written[addr] = random_data(inst);
        mem_write(inst, addr, written[addr]);
      end
      foreach (written[a]) begin
        mem_read(inst, a, data);
        check(data == written[a], $sformatf("mem %0d read of 0x%0h", inst, a));
        check(mem_peek(inst, a) == written[a], $sformatf("mem %0d peek of 0x%0h", inst, a));
        log_to_phys(inst, a, bank, row, col);
        check(array_words[array_base[inst]+phys_index(inst, bank, row, col)]
              == (written[a] ^ word_inv_mask(inst, row, col)),
              $sformatf("mem %0d physical storage of 0x%0h", inst, a));
      end
      check(pin_log[inst].size() == 8 + written.size(), $sformatf("mem %0d log size", inst));
      check(pin_log[inst][0].write && pin_log[inst][0].mask == width_mask(inst),
            $sformatf("mem %0d write logged", inst));

      // Bit mask
      if (cmb_type_bit_mask(inst_type(inst)) != 0) begin
        addr = $urandom_range(inst_words(inst) - 1);
        data = random_data(inst);
        mask = random_data(inst);
        mem_write(inst, addr, width_mask(inst));
        mem_write(inst, addr, data, mask);
        merged = (data & mask) | (width_mask(inst) & ~mask);
        mem_read(inst, addr, data);
        check(data == merged, $sformatf("mem %0d masked write", inst));
        check(pin_log[inst][pin_log[inst].size()-2].mask == mask,
              $sformatf("mem %0d mask logged", inst));
      end

      // Functional accesses are counted, not logged
      clear_pin_log();
      clear_func_counts();
      test_pin[inst] = 1'b0;
      mem_write(inst, 1, '0);
      mem_read(inst, 1, data);
      test_pin[inst] = 1'b1;
      check(pin_log[inst].size() == 0 && func_reads[inst] == 1 && func_writes[inst] == 1,
            $sformatf("mem %0d functional accesses", inst));
    end

    // Write then read in the next cycle sees the new data
    begin
      word_t unused, data;
      mem_write(INST_A, 5, '0);
      mem_op(INST_A, REQ_WRITE_READ, 5, 5, 144'hABCD, '1, unused, data);
      check(data == 144'hABCD, "type A read right after a write");
    end

    // Two-port read and write of one address in one cycle return old data
    begin
      word_t unused, old_data, data;
      mem_write(INST_F, 7, 128'h1111);
      mem_op(INST_F, REQ_READ_WRITE, 7, 7, 128'h2222, '1, unused, old_data);
      mem_read(INST_F, 7, data);
      check(old_data == 128'h1111 && data == 128'h2222, "type F same-cycle read and write");
      mem_write(INST_C, 3, 32'h5);
      mem_op(INST_C, REQ_READ_WRITE, 3, 3, 32'h6, '1, unused, old_data);
      mem_read(INST_C, 3, data);
      check(old_data == 32'h5 && data == 32'h6, "type C same-cycle read and write");
      check(pin_log[INST_C][pin_log[INST_C].size()-3].write == 0
            && pin_log[INST_C][pin_log[INST_C].size()-2].write == 1,
            "type C read logged before the write");
    end

    // fill and a back-to-back read of every column of one row
    begin
      word_t data;
      mem_fill(INST_E, 64'h0123_4567_89AB_CDEF);
      for (int addr = 0; addr < 8; addr++) begin
        mem_read(INST_E, addr, data);
        check(data == 64'h0123_4567_89AB_CDEF, "type E fill");
      end
    end
  endtask

  // Fault primitives on one instance, around one victim cell
  task automatic test_faults_on(input int inst);
    int bank = inst_banks(inst) - 1;
    int row = inst_rows(inst) / 2 + 1;
    int line = inst_pcols(inst) / 2 + 1;
    int other_line = inst_pcols(inst) / 2 - 5;
    int bit_index;
    int unsigned addr, other_addr;
    word_t first, second, data;
    bit value;

    // Stuck-at
    clear_faults();
    add_fault_text($sformatf("%0d saf %0d %0d %0d 1", inst, bank, row, line));
    add_fault_text($sformatf("%0d saf %0d %0d %0d 0", inst, bank, row, other_line));
    write_cell(inst, bank, row, line, 0);
    expect_cell(inst, bank, row, line, 1, "saf 1");
    write_cell(inst, bank, row, other_line, 1);
    expect_cell(inst, bank, row, other_line, 0, "saf 0");

    // Transition
    clear_faults();
    add_fault_text($sformatf("%0d tf %0d %0d %0d up", inst, bank, row, line));
    add_fault_text($sformatf("%0d tf %0d %0d %0d down", inst, bank, row, other_line));
    write_cell(inst, bank, row, line, 0);
    expect_cell(inst, bank, row, line, 0, "tf up w0");
    write_cell(inst, bank, row, line, 1);
    expect_cell(inst, bank, row, line, 0, "tf up w1");
    write_cell(inst, bank, row, other_line, 1);
    expect_cell(inst, bank, row, other_line, 1, "tf down w1");
    write_cell(inst, bank, row, other_line, 0);
    expect_cell(inst, bank, row, other_line, 1, "tf down w0");

    // State coupling, aggressor north
    clear_faults();
    add_fault_text($sformatf("%0d cfst %0d %0d %0d n 1 0", inst, bank, row, line));
    write_cell(inst, bank, row - 1, line, 0);
    write_cell(inst, bank, row, line, 1);
    expect_cell(inst, bank, row, line, 1, "cfst aggressor 0");
    write_cell(inst, bank, row - 1, line, 1);
    expect_cell(inst, bank, row, line, 0, "cfst aggressor 1");
    write_cell(inst, bank, row, line, 1);
    expect_cell(inst, bank, row, line, 0, "cfst victim written while forced");
    write_cell(inst, bank, row - 1, line, 0);
    write_cell(inst, bank, row, line, 1);
    expect_cell(inst, bank, row, line, 1, "cfst released");

    // Idempotent coupling, aggressor east, rising
    clear_faults();
    add_fault_text($sformatf("%0d cfid %0d %0d %0d e up 1", inst, bank, row, line));
    write_cell(inst, bank, row, line + 1, 0);
    write_cell(inst, bank, row, line, 0);
    write_cell(inst, bank, row, line + 1, 1);
    expect_cell(inst, bank, row, line, 1, "cfid on aggressor up");
    write_cell(inst, bank, row, line, 0);
    write_cell(inst, bank, row, line + 1, 1);
    expect_cell(inst, bank, row, line, 0, "cfid on aggressor rewrite");
    write_cell(inst, bank, row, line + 1, 0);
    expect_cell(inst, bank, row, line, 0, "cfid on aggressor down");

    // Idempotent coupling, aggressor west and south, falling
    clear_faults();
    add_fault_text($sformatf("%0d cfid %0d %0d %0d w down 0", inst, bank, row, line));
    add_fault_text($sformatf("%0d cfid %0d %0d %0d s down 1", inst, bank, row, other_line));
    write_cell(inst, bank, row, line - 1, 1);
    write_cell(inst, bank, row, line, 1);
    write_cell(inst, bank, row, line - 1, 0);
    expect_cell(inst, bank, row, line, 0, "cfid west down");
    write_cell(inst, bank, row + 1, other_line, 1);
    write_cell(inst, bank, row, other_line, 0);
    write_cell(inst, bank, row + 1, other_line, 0);
    expect_cell(inst, bank, row, other_line, 1, "cfid south down");

    // Read destructive
    clear_faults();
    add_fault_text($sformatf("%0d rdf %0d %0d %0d 0", inst, bank, row, line));
    write_cell(inst, bank, row, line, 0);
    expect_cell(inst, bank, row, line, 1, "rdf first read");
    expect_cell(inst, bank, row, line, 1, "rdf second read");
    write_cell(inst, bank, row, line, 1);
    expect_cell(inst, bank, row, line, 1, "rdf other value");

    // Deceptive read destructive
    clear_faults();
    add_fault_text($sformatf("%0d drdf %0d %0d %0d 1", inst, bank, row, line));
    write_cell(inst, bank, row, line, 1);
    expect_cell(inst, bank, row, line, 1, "drdf first read");
    expect_cell(inst, bank, row, line, 0, "drdf second read");

    // Two-read dynamic
    clear_faults();
    add_fault_text($sformatf("%0d dynrdf %0d %0d %0d 0", inst, bank, row, line));
    write_cell(inst, bank, row, line, 0);
    expect_cell(inst, bank, row, line, 0, "dynrdf single read");
    expect_cell(inst, bank, row, line, 0, "dynrdf separate read");
    addr = cell_addr(inst, bank, row, line, bit_index);
    mem_op(inst, REQ_READ_PAIR, addr, 0, '0, '0, first, second);
    value = inverted(inst, row, line);
    check((first[bit_index] ^ value) == 0 && (second[bit_index] ^ value) == 1,
          $sformatf("mem %0d dynrdf back-to-back reads give %0d %0d", inst,
                    first[bit_index] ^ value, second[bit_index] ^ value));
    expect_cell(inst, bank, row, line, 1, "dynrdf after the pair");

    // Address decoder, instead and also
    clear_faults();
    addr = 3;
    other_addr = inst_words(inst) - 2;
    add_fault_text($sformatf("%0d af 0x%0h 0x%0h instead", inst, addr, other_addr));
    mem_poke(inst, addr, '0);
    mem_write(inst, other_addr, random_data(inst));
    data = random_data(inst);
    mem_write(inst, addr, data);
    mem_read(inst, other_addr, first);
    mem_read(inst, addr, second);
    check(first == data && second == data && mem_peek(inst, addr) == '0,
          $sformatf("mem %0d af instead", inst));
    clear_faults();
    add_fault_text($sformatf("%0d af 0x%0h 0x%0h also", inst, addr, other_addr));
    mem_write(inst, other_addr, '0);
    data = random_data(inst);
    mem_write(inst, addr, data);
    mem_read(inst, other_addr, first);
    mem_read(inst, addr, second);
    check(first == data && second == data && mem_peek(inst, addr) == data,
          $sformatf("mem %0d af also", inst));
    mem_poke(inst, other_addr, '0);
    mem_read(inst, addr, second);
    check(second == '0, $sformatf("mem %0d af also reads the AND", inst));

    // Retention
    clear_faults();
    add_fault_text($sformatf("%0d ret %0d %0d %0d 1 40", inst, bank, row, line));
    write_cell(inst, bank, row, line, 1);
    expect_cell(inst, bank, row, line, 1, "ret before the limit");
    repeat (40) @(negedge clk);
    expect_cell(inst, bank, row, line, 0, "ret after the limit");
    write_cell(inst, bank, row, line, 1);
    expect_cell(inst, bank, row, line, 1, "ret rewritten");
    write_cell(inst, bank, row, line, 0);
    repeat (40) @(negedge clk);
    expect_cell(inst, bank, row, line, 0, "ret other value");
    clear_faults();
  endtask

  task automatic test_faults();
    int fault_list[6] = '{INST_A, INST_B, INST_C, INST_E, INST_F, INST_G};
    foreach (fault_list[k]) test_faults_on(fault_list[k]);
  endtask

  // Repair bundle {col1_io, col0_io, col_en, row1_addr, row0_addr, row_en}
  function automatic logic [41:0] bundle(bit [1:0] row_en, int row0, int row1, bit [1:0] col_en,
                                         int col0, int col1);
    return {8'(col1), 8'(col0), col_en, 11'(row1), 11'(row0), row_en};
  endfunction

  task automatic test_repair();
    int bank, row, col, key;
    int unsigned addr = 'h25;
    word_t data;

    // Spare row hides a stuck cell of its row
    log_to_phys(INST_A, addr, bank, row, col);
    key = bank * inst_rows(INST_A) + row;
    clear_faults();
    add_fault_text($sformatf("%0d saf %0d %0d %0d 1", INST_A, bank, row, pcol(INST_A, 3, col)));
    mem_write(INST_A, addr, '0);
    mem_read(INST_A, addr, data);
    check(data[3] == 1'b0, "stuck cell of inverted storage reads 0");
    repair_pins[INST_A] = bundle(2'b01, key, 0, 2'b00, 0, 0);
    mem_write(INST_A, addr, '0);
    mem_read(INST_A, addr, data);
    check(data == '0, "spare row 0 replaces the row");
    repair_pins[INST_A] = bundle(2'b10, 0, key, 2'b00, 0, 0);
    mem_write(INST_A, addr, '0);
    mem_read(INST_A, addr, data);
    check(data == '0, "spare row 1 replaces the row");

    // Spare column hides the stuck bit in every row
    repair_pins[INST_A] = bundle(2'b00, 0, 0, 2'b01, 3, 0);
    mem_write(INST_A, addr, '0);
    mem_read(INST_A, addr, data);
    check(data == '0, "spare column 0 replaces bit 3");
    repair_pins[INST_A] = bundle(2'b00, 0, 0, 2'b10, 0, 3);
    mem_write(INST_A, addr, 144'h8);
    mem_read(INST_A, addr, data);
    check(data == 144'h8, "spare column 1 replaces bit 3");
    clear_faults();

    // Spare row 0 wins over spare row 1 on the same row
    repair_pins[INST_A] = '0;
    mem_fill(INST_A, '0);
    repair_pins[INST_A] = bundle(2'b11, key, key, 2'b00, 0, 0);
    mem_write(INST_A, addr, 144'h5A5A);
    repair_pins[INST_A] = bundle(2'b10, 0, key, 2'b00, 0, 0);
    mem_read(INST_A, addr, data);
    check(data == '0, "spare row 1 untouched while spare row 0 matches");
    repair_pins[INST_A] = bundle(2'b01, key, 0, 2'b00, 0, 0);
    mem_read(INST_A, addr, data);
    check(data == 144'h5A5A, "spare row 0 took the write");

    // Spare column 0 wins over spare column 1, and columns sit over rows
    repair_pins[INST_A] = bundle(2'b01, key, 0, 2'b11, 7, 7);
    mem_write(INST_A, addr, '1);
    mem_read(INST_A, addr, data);
    check(data == width_mask(INST_A), "row and column repair read back");
    repair_pins[INST_A] = bundle(2'b01, key, 0, 2'b10, 0, 7);
    mem_read(INST_A, addr, data);
    check(data[7] == 1'b0 && data[6] == 1'b1, "spare column 1 untouched while column 0 matches");
    repair_pins[INST_A] = bundle(2'b01, key, 0, 2'b00, 0, 0);
    mem_read(INST_A, addr, data);
    check(data[7] == 1'b0 && data[8] == 1'b1, "spare row skipped the column-repaired bit");
    repair_pins[INST_A] = '0;
    mem_read(INST_A, addr, data);
    check(data == '0, "main array untouched under repair");

    // Type B row repair, no banks
    log_to_phys(INST_B, 'h800, bank, row, col);
    add_fault_text($sformatf("%0d saf 0 %0d %0d 0", INST_B, row, pcol(INST_B, 10, col)));
    mem_write(INST_B, 'h800, '1);
    mem_read(INST_B, 'h800, data);
    check(data[10] == inverted(INST_B, row, pcol(INST_B, 10, col)), "type B stuck bit");
    repair_pins[INST_B] = bundle(2'b10, 0, row, 2'b00, 0, 0);
    mem_write(INST_B, 'h800, '1);
    mem_read(INST_B, 'h800, data);
    check(data == width_mask(INST_B), "type B spare row 1");
    repair_pins[INST_B] = '0;
    clear_faults();

    // Stuck spare cells show only while their spare is in use
    add_fault_text($sformatf("%0d spare_row_saf 1 %0d 1", INST_B, pcol(INST_B, 9, col)));
    add_fault_text($sformatf("%0d spare_column_saf 0 0 %0d %0d 1", INST_B, row, col));
    add_fault_text($sformatf("%0d spare_cross_saf 1 0 %0d 0", INST_B, col));
    mem_write(INST_B, 'h800, '0);
    mem_read(INST_B, 'h800, data);
    check(data == '0, "spare faults hidden without repair");
    repair_pins[INST_B] = bundle(2'b10, 0, row, 2'b00, 0, 0);
    mem_write(INST_B, 'h800, '0);
    mem_read(INST_B, 'h800, data);
    check(data == 72'h200, "stuck cell of spare row 1");
    repair_pins[INST_B] = bundle(2'b00, 0, 0, 2'b01, 20, 0);
    mem_write(INST_B, 'h800, '0);
    mem_read(INST_B, 'h800, data);
    check(data == 72'h10_0000, "stuck cell of spare column 0");
    repair_pins[INST_B] = bundle(2'b10, 0, row, 2'b01, 20, 0);
    mem_write(INST_B, 'h800, '1);
    mem_read(INST_B, 'h800, data);
    check(data == (width_mask(INST_B) & ~72'h10_0200 | 72'h200),
          "crossing cell replaces the spare column cell in a replaced row");
    repair_pins[INST_B] = '0;
    clear_faults();
  endtask

  // Fault files of the test cases
  task automatic test_fault_file();
    string path;
    string names[9] = '{"saf", "tf", "cfst", "cfid", "rdf", "drdf", "dynrdf", "af", "ret"};
    if (!$value$plusargs("fault_dir=%s", path)) path = "dv/tests/cases";
    foreach (names[k]) begin
      clear_faults();
      load_fault_file({path, "/", names[k], ".flt"});
      check(fault_count() == 4 && faults[INST_A].size() == 1 && faults[INST_B].size() == 1
            && faults[INST_E].size() == 1 && faults[INST_G].size() == 1,
            $sformatf("%s.flt gave %0d faults", names[k], fault_count()));
    end
    clear_faults();
    load_fault_file({path, "/parallel_group0.flt"});
    check(fault_count() == 2, "parallel fault file");
    clear_faults();
  endtask

  // Back door: dump, compare with exclusions, load and random fill
  task automatic test_backdoor();
    foreach (inst_list[k]) begin
      int inst = inst_list[k];
      int unsigned addr = $urandom_range(inst_words(inst) - 1);
      int bank, row, col, line;
      word_t found[];
      word_t other[];
      word_t data;
      string difference;
      int count;

      clear_faults();
      mem_clear_exclusions();
      mem_fill_random(inst);
      mem_dump(inst, found);
      check(found.size() == inst_words(inst), $sformatf("mem %0d dump size", inst));
      check(mem_compare(inst, found, difference) == 0, $sformatf("mem %0d dump compares", inst));

      // One word written at the pins shows as the only difference
      data = found[addr] ^ (word_t'(1) << (inst_width(inst) - 1));
      mem_write(inst, addr, data);
      count = mem_compare(inst, found, difference);
      check(count == 1, $sformatf("mem %0d one word differs, %0d found", inst, count));
      check(difference == $sformatf("mem %0d address 'h%0h: expected 'h%0h, seen 'h%0h, bits 'h%0h",
                                    inst, addr, found[addr], data,
                                    word_t'(1) << (inst_width(inst) - 1)),
            $sformatf("mem %0d difference text: %s", inst, difference));
      log_to_phys(inst, addr, bank, row, col);
      line = pcol(inst, inst_width(inst) - 1, col);
      mem_exclude_cell(inst, bank, row, line);
      check(mem_compare(inst, found, difference) == 0,
            $sformatf("mem %0d excluded cell compares: %s", inst, difference));
      mem_clear_exclusions();

      // Load puts the dump back, and a random fill changes nearly every word
      mem_load(inst, found);
      check(mem_compare(inst, found, difference) == 0,
            $sformatf("mem %0d load restores: %s", inst, difference));
      mem_fill_random(inst);
      count = mem_compare(inst, found, difference);
      check(count > inst_words(inst) - 4, $sformatf("mem %0d random fill, %0d words differ", inst,
                                                   count));
      mem_dump(inst, other);
      mem_load(inst, found);

      // A stuck cell is left out by its fault, an address fault by both words
      data = mem_peek(inst, addr);
      add_fault_text($sformatf("%0d saf %0d %0d %0d %0d", inst, bank, row, line,
                               !(data[inst_width(inst)-1] ^ inverted(inst, row, line))));
      add_fault_text($sformatf("%0d af %0d %0d also", inst, addr ^ 1, addr ^ 2));
      mem_write(inst, addr ^ 1, ~found[addr ^ 1]);
      count = mem_compare(inst, found, difference);
      check(count == 3, $sformatf("mem %0d stuck cell and address fault, %0d words differ", inst,
                                  count));
      mem_exclude_faults(inst);
      check(mem_compare(inst, found, difference) == 0,
            $sformatf("mem %0d faults excluded: %s", inst, difference));
      clear_faults();
      mem_clear_exclusions();
    end
  endtask

  initial begin
    string test_name = "all";
    void'($value$plusargs("test=%s", test_name));
    init_arrays();
    foreach (test_pin[inst]) begin
      test_pin[inst] = 1'b1;
      repair_pins[inst] = '0;
    end
    repeat (4) @(negedge clk);
    if (test_name == "all" || test_name == "scramble") test_scramble();
    if (test_name == "all" || test_name == "protocol") test_protocol();
    if (test_name == "all" || test_name == "faults") test_faults();
    if (test_name == "all" || test_name == "repair") test_repair();
    if (test_name == "all" || test_name == "fault_file") test_fault_file();
    if (test_name == "all" || test_name == "backdoor") test_backdoor();
    errors += u_a.errors + u_b.errors + u_c.errors + u_d.errors + u_e.errors + u_f.errors
        + u_g.errors;
    $display("%0d checks", checks);
    if (checks == 0) $display("TEST FAILED no check ran for test %s", test_name);
    else if (errors == 0 && protocol_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
