// Indexed memory engine against the reference engine on random faults and operations
module tb_engine_compare;

  import cmb_tb_pkg::*;

  typedef tb_engine_reference_pkg::reference_engine reference_t;

  int inst_list[8] = '{0, 4, 8, 32, 40, 48, 56, 64};
  int errors = 0;
  longint unsigned checks = 0;
  longint unsigned now = 0;
  int scenarios = 3000;

  // Window of cells that the faults and the operations share
  int inst;
  int bank;
  int first_row;
  int first_line;
  int window_rows;
  int window_lines;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("TEST FAILED %s", what);
    end
  endfunction

  // Both engines start from the same contents
  function automatic void copy_arrays();
    init_arrays();
    tb_engine_reference_pkg::array_words = cmb_tb_pkg::array_words;
    tb_engine_reference_pkg::spare_cols = cmb_tb_pkg::spare_cols;
    tb_engine_reference_pkg::array_base = cmb_tb_pkg::array_base;
    tb_engine_reference_pkg::inv_col_mask = cmb_tb_pkg::inv_col_mask;
    tb_engine_reference_pkg::spare_rows = cmb_tb_pkg::spare_rows;
    tb_engine_reference_pkg::spare_cross = cmb_tb_pkg::spare_cross;
    tb_engine_reference_pkg::repair_state = cmb_tb_pkg::repair_state;
    tb_engine_reference_pkg::arrays_ready = 1;
  endfunction

  // Shapes, scrambling and inversion of every instance
  function automatic void compare_shapes();
    for (int i = 0; i < CMB_INSTANCES; i++) begin
      check(inst_type(i) == reference_t::inst_type(i)
            && inst_width(i) == reference_t::inst_width(i)
            && inst_addr_bits(i) == reference_t::inst_addr_bits(i)
            && inst_words(i) == reference_t::inst_words(i)
            && inst_banks(i) == reference_t::inst_banks(i)
            && inst_rows(i) == reference_t::inst_rows(i)
            && inst_mux(i) == reference_t::inst_mux(i)
            && inst_pcols(i) == reference_t::inst_pcols(i)
            && width_mask(i) == reference_t::width_mask(i),
            $sformatf("mem %0d shape", i));
      for (int k = 0; k < 64; k++) begin
        int unsigned addr = $urandom_range(inst_words(i) - 1);
        int b, r, c, rb, rr, rc, bit_index, col, rbit, rcol;
        int line = $urandom_range(inst_pcols(i) - 1);
        log_to_phys(i, addr, b, r, c);
        reference_t::log_to_phys(i, addr, rb, rr, rc);
        pcol_to_bit(i, line, bit_index, col);
        reference_t::pcol_to_bit(i, line, rbit, rcol);
        check(b == rb && r == rr && c == rc && phys_to_log(i, b, r, c) == reference_t::phys_to_log(
              i, b, r, c) && bit_index == rbit && col == rcol
              && pcol(i, bit_index, col) == reference_t::pcol(i, bit_index, col)
              && inverted(i, r, line) == reference_t::inverted(i, r, line)
              && word_inv_mask(i, r, c) == reference_t::word_inv_mask(i, r, c)
              && memory_engine::row_inv_mask(i, r, c) == reference_t::row_inv_mask(i, r, c),
              $sformatf("mem %0d scrambling of 'h%0h", i, addr));
      end
    end
  endfunction

  // Random cells and addresses, mostly inside the window
  function automatic void random_cell(output int cell_bank, output int row, output int line);
    cell_bank = bank;
    row = first_row + $urandom_range(window_rows - 1);
    line = first_line + $urandom_range(window_lines - 1);
    if ($urandom_range(9) == 0) begin
      cell_bank = $urandom_range(inst_banks(inst) - 1);
      row = $urandom_range(inst_rows(inst) - 1);
      line = $urandom_range(inst_pcols(inst) - 1);
    end
  endfunction

  function automatic int unsigned random_addr();
    int cell_bank, row, line, bit_index, col;
    random_cell(cell_bank, row, line);
    pcol_to_bit(inst, line, bit_index, col);
    return phys_to_log(inst, cell_bank, row, col);
  endfunction

  function automatic string updown();
    return $urandom_range(1) != 0 ? "up" : "down";
  endfunction

  function automatic string random_fault();
    int cell_bank, row, line;
    string directions[4] = '{"n", "s", "w", "e"};
    string direction;
    random_cell(cell_bank, row, line);
    direction = directions[$urandom_range(3)];
    case ($urandom_range(11))
      0: return $sformatf("%0d saf %0d %0d %0d %0d", inst, cell_bank, row, line, $urandom_range(1));
      1: return $sformatf("%0d tf %0d %0d %0d %s", inst, cell_bank, row, line, updown());
      2, 3: begin
        int aggressor_row, aggressor_line;
        if (!memory_engine::neighbour(inst, row, line, direction, aggressor_row, aggressor_line))
          return "";
        if ($urandom_range(1) != 0)
          return $sformatf("%0d cfst %0d %0d %0d %s %0d %0d", inst, cell_bank, row, line, direction,
                           $urandom_range(1), $urandom_range(1));
        return $sformatf("%0d cfid %0d %0d %0d %s %s %0d", inst, cell_bank, row, line, direction,
                         updown(), $urandom_range(1));
      end
      4: return $sformatf("%0d rdf %0d %0d %0d %0d", inst, cell_bank, row, line, $urandom_range(1));
      5: return $sformatf("%0d drdf %0d %0d %0d %0d", inst, cell_bank, row, line, $urandom_range(1));
      6: return $sformatf("%0d dynrdf %0d %0d %0d %0d", inst, cell_bank, row, line,
                          $urandom_range(1));
      7: begin
        int unsigned addr = random_addr();
        int unsigned other = random_addr();
        if (addr == other) return "";
        return $sformatf("%0d af %0d %0d %s", inst, addr, other,
                         $urandom_range(1) != 0 ? "also" : "instead");
      end
      8: return $sformatf("%0d ret %0d %0d %0d %0d %0d", inst, cell_bank, row, line,
                         $urandom_range(1), $urandom_range(1, 20));
      default: begin
        int bit_index, col;
        if (cmb_type_repairable(inst_type(inst)) == 0) return "";
        pcol_to_bit(inst, line, bit_index, col);
        case ($urandom_range(2))
          0: return $sformatf("%0d spare_row_saf %0d %0d %0d", inst, $urandom_range(1), line,
                              $urandom_range(1));
          1: return $sformatf("%0d spare_column_saf %0d %0d %0d %0d %0d", inst, $urandom_range(1),
                              cell_bank, row, col, $urandom_range(1));
          default: return $sformatf("%0d spare_cross_saf %0d %0d %0d %0d", inst, $urandom_range(1),
                                    $urandom_range(1), col, $urandom_range(1));
        endcase
      end
    endcase
  endfunction

  function automatic void add_both(string text);
    if (text == "") return;
    cycle = now;
    add_fault_text(text);
    reference_t::add_fault_text(text);
  endfunction

  // Stuck-at cells all over the instance, as in the stuck I/O tests
  function automatic void add_many(int count);
    for (int k = 0; k < count; k++)
      add_both($sformatf("%0d saf %0d %0d %0d %0d", inst, $urandom_range(inst_banks(inst) - 1),
                         $urandom_range(inst_rows(inst) - 1), $urandom_range(inst_pcols(inst) - 1),
                         $urandom_range(1)));
  endfunction

  // Repair on the rows and I/Os of the window, or off
  function automatic void random_repair();
    logic [41:0] bundle = '0;
    if ($urandom_range(2) != 0) begin
      for (int spare = 0; spare < SPARES; spare++) begin
        int cell_bank, row, line, bit_index, col;
        random_cell(cell_bank, row, line);
        pcol_to_bit(inst, line, bit_index, col);
        bundle[spare] = 1'($urandom);
        bundle[2+11*spare+:11] = 11'(cell_bank * inst_rows(inst) + row);
        random_cell(cell_bank, row, line);
        pcol_to_bit(inst, line, bit_index, col);
        bundle[24+spare] = 1'($urandom);
        bundle[26+8*spare+:8] = $urandom_range(7) == 0 ? 8'($urandom) : 8'(bit_index);
      end
    end
    if (cmb_type_repairable(inst_type(inst)) == 0) bundle = '0;
    cmb_tb_pkg::repair_state[inst] = bundle;
    tb_engine_reference_pkg::repair_state[inst] = bundle;
  endfunction

  function automatic word_t random_data();
    word_t value;
    for (int k = 0; k < 5; k++) value[k*32+:32] = $urandom;
    return value;
  endfunction

  function automatic void compare_faults(string where);
    check(faults[inst].size() == tb_engine_reference_pkg::faults[inst].size()
          && spare_faults[inst].size() == tb_engine_reference_pkg::spare_faults[inst].size(),
          $sformatf("%s: fault counts", where));
    foreach (faults[inst][k]) begin
      fault_t fault = faults[inst][k];
      fault_t other = tb_engine_reference_pkg::faults[inst][k];
      check($sformatf("%p", fault) == $sformatf("%p", other),
            $sformatf("%s: fault %0d %p against %p", where, k, fault, other));
    end
  endfunction

  // Every word and spare cell of the instance, and every fault's state
  function automatic void compare_arrays(string where);
    int base = array_base[inst];
    int differing = 0;
    for (int index = 0; index < inst_words(inst); index++) begin
      if (cmb_tb_pkg::array_words[base+index] != tb_engine_reference_pkg::array_words[base+index]
          || cmb_tb_pkg::spare_cols[base+index] != tb_engine_reference_pkg::spare_cols[base+index])
        differing++;
    end
    check(differing == 0, $sformatf("%s: %0d array words differ", where, differing));
    check(cmb_tb_pkg::spare_rows[inst] == tb_engine_reference_pkg::spare_rows[inst]
          && cmb_tb_pkg::spare_cross[inst] == tb_engine_reference_pkg::spare_cross[inst],
          $sformatf("%s: spare cells", where));
    compare_faults(where);
  endfunction

  task automatic operations(int count, string where);
    for (int k = 0; k < count; k++) begin
      int unsigned addr = random_addr();
      int choice = $urandom_range(99);
      now += $urandom_range(9) == 0 ? longint'($urandom_range(4, 30)) : longint'($urandom_range(2));
      cycle = now;
      if (choice < 8) random_repair();
      if (choice < 45) begin
        word_t value = array_read(inst, addr, now);
        word_t expected = reference_t::array_read(inst, addr, now);
        check(value == expected, $sformatf("%s: read of 'h%0h at %0d gives 'h%0h, expected 'h%0h",
                                           where, addr, now, value, expected));
      end else if (choice < 85) begin
        word_t data = random_data();
        word_t mask = $urandom_range(2) == 0 ? random_data() : '1;
        array_write(inst, addr, data, mask, now);
        reference_t::array_write(inst, addr, data, mask, now);
      end else if (choice < 92) begin
        check(mem_peek(inst, addr) == reference_t::mem_peek(inst, addr),
              $sformatf("%s: peek of 'h%0h", where, addr));
      end else if (choice < 99) begin
        word_t data = random_data();
        mem_poke(inst, addr, data);
        reference_t::mem_poke(inst, addr, data);
      end else begin
        word_t data = random_data();
        mem_fill(inst, data);
        reference_t::mem_fill(inst, data);
      end
    end
    compare_arrays(where);
  endtask

  task automatic scenario(int number);
    string where;
    inst = inst_list[$urandom_range(7)];
    bank = $urandom_range(inst_banks(inst) - 1);
    window_rows = $urandom_range(1, 4);
    window_lines = $urandom_range(1, 3 * inst_mux(inst));

    // A tight window stacks several faults on one cell
    if ($urandom_range(2) == 0) begin
      window_rows = 1;
      window_lines = $urandom_range(1, 2);
    end
    first_row = $urandom_range(inst_rows(inst) - window_rows);
    first_line = $urandom_range(inst_pcols(inst) - window_lines);
    where = $sformatf("scenario %0d mem %0d", number, inst);

    // The first scenario starts from the initial state
    if (number > 0) begin
      clear_faults();
      reference_t::clear_faults();
    end
    random_repair();
    if ($urandom_range(9) == 0) add_many($urandom_range(100, 400));
    repeat ($urandom_range(1, 16)) add_both(random_fault());
    operations($urandom_range(20, 200), where);

    // More faults onto an index in use
    repeat ($urandom_range(0, 8)) add_both(random_fault());
    operations($urandom_range(20, 200), where);

    // Exclusions follow the faults
    mem_exclude_faults(inst);
    reference_t::exclude_faults(inst);
    check(excluded_bits[inst] == tb_engine_reference_pkg::excluded_bits[inst],
          $sformatf("%s: exclusions", where));
    mem_clear_exclusions();
    reference_t::clear_exclusions();
  endtask

  initial begin
    void'($value$plusargs("scenarios=%d", scenarios));
    copy_arrays();
    compare_shapes();
    for (int number = 0; number < scenarios; number++) scenario(number);
    clear_faults();
    reference_t::clear_faults();
    for (int k = 0; k < 8; k++) begin
      inst = inst_list[k];
      compare_arrays($sformatf("end mem %0d", inst));
    end
    $display("RESULT %0d scenarios, %0d checks, %0d errors", scenarios, checks, errors);
    if (errors == 0 && protocol_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
