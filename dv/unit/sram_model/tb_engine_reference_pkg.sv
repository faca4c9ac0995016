// Memory engine of the testbench before its fault index, for tb_engine_compare
package tb_engine_reference_pkg;

  import cmb_tb_pkg::*;

  // Own arrays, faults and repair state, loaded from cmb_tb_pkg by the bench
  word_t array_words[];
  int array_base[CMB_INSTANCES];
  word_t inv_col_mask[CMB_INSTANCES][MAX_MUX];
  word_t spare_rows[CMB_INSTANCES][SPARES][MAX_MUX];
  logic [SPARES-1:0] spare_cols[];
  logic [SPARES-1:0] spare_cross[CMB_INSTANCES][SPARES][MAX_MUX];
  logic [41:0] repair_state[CMB_INSTANCES];
  bit arrays_ready = 0;
  fault_t faults[CMB_INSTANCES][$];
  spare_fault_t spare_faults[CMB_INSTANCES][$];
  word_t excluded_bits[CMB_INSTANCES][int unsigned];

  class reference_engine;

    // Shapes
    static function int inst_type(int inst);
      return cmb_inst_type(inst);
    endfunction

    static function int inst_width(int inst);
      return cmb_type_width(cmb_inst_type(inst));
    endfunction

    static function int inst_addr_bits(int inst);
      return cmb_type_addr_bits(cmb_inst_type(inst));
    endfunction

    static function int inst_words(int inst);
      return 1 << inst_addr_bits(inst);
    endfunction

    static function int inst_banks(int inst);
      return 1 << cmb_type_bank_bits(cmb_inst_type(inst));
    endfunction

    static function int inst_rows(int inst);
      return 1 << cmb_type_row_bits(cmb_inst_type(inst));
    endfunction

    static function int inst_mux(int inst);
      return 1 << cmb_type_col_bits(cmb_inst_type(inst));
    endfunction

    static function int inst_pcols(int inst);
      return inst_width(inst) * inst_mux(inst);
    endfunction

    static function word_t width_mask(int inst);
      word_t mask = '0;
      for (int i = 0; i < inst_width(inst); i++) mask[i] = 1'b1;
      return mask;
    endfunction

    // Scrambling, logical address to physical bank, row and column
    static function void log_to_phys(input int inst, input int unsigned addr, output int bank,
                                        output int row, output int col);
      logic [15:0] l;
      logic [9:0] r;
      l = addr[15:0];
      bank = 0;
      col = 0;
      r = '0;
      case (cmb_inst_type(inst))
        CMB_TYPE_A: begin
          col = int'({l[3], l[1], l[0]});
          bank = int'({l[13], l[2]});
          r[8:0] = {l[12:6], l[4], l[5]};
          if (l[2]) r[8:0] = r[8:0] ^ 9'h1FF;
        end
        CMB_TYPE_B: begin
          col = int'(l[1:0]);
          r = l[11:2];
          if (r[9]) r = r ^ 10'h1FF;
        end
        CMB_TYPE_C: r[8:0] = l[8:0];
        CMB_TYPE_D: begin
          col = int'(l[1:0]);
          bank = int'(l[12]);
          r = l[11:2];
          if (l[12]) r = r ^ 10'h3FF;
        end
        CMB_TYPE_E: begin
          col = int'({l[0], l[2], l[1]});
          r[7:0] = l[10:3];
          if (r[7]) r[7:0] = r[7:0] ^ 8'h7F;
        end
        CMB_TYPE_F: begin
          col = int'(l[0]);
          r[8:0] = l[9:1];
        end
        default: begin
          col = int'(l[8]);
          r[7:0] = l[7:0];
        end
      endcase
      row = int'(r);
    endfunction

    static function int unsigned phys_to_log(int inst, int bank, int row, int col);
      logic [15:0] l = '0;
      logic [9:0] r = row[9:0];
      logic [2:0] c = col[2:0];
      logic [1:0] b = bank[1:0];
      case (cmb_inst_type(inst))
        CMB_TYPE_A: begin
          if (b[0]) r[8:0] = r[8:0] ^ 9'h1FF;
          l[13:0] = {b[1], r[8:2], r[0], r[1], c[2], b[0], c[1:0]};
        end
        CMB_TYPE_B: begin
          if (r[9]) r = r ^ 10'h1FF;
          l[11:0] = {r, c[1:0]};
        end
        CMB_TYPE_C: l[8:0] = r[8:0];
        CMB_TYPE_D: begin
          if (b[0]) r = r ^ 10'h3FF;
          l[12:0] = {b[0], r, c[1:0]};
        end
        CMB_TYPE_E: begin
          if (r[7]) r[7:0] = r[7:0] ^ 8'h7F;
          l[10:0] = {r[7:0], c[1], c[0], c[2]};
        end
        CMB_TYPE_F: l[9:0] = {r[8:0], c[0]};
        default: l[8:0] = {c[0], r[7:0]};
      endcase
      return int'(l);
    endfunction

    // Bit line of data bit bit_index in column col
    static function int pcol(int inst, int bit_index, int col);
      int mux = inst_mux(inst);
      if (cmb_scr_ilv_paired(cmb_inst_type(inst)) != 0)
        return bit_index >= 2 * CMB_KEY_W ? bit_index
            : (bit_index % CMB_KEY_W) * 2 + bit_index / CMB_KEY_W;
      if (cmb_scr_ilv_mirror(cmb_inst_type(inst)) != 0 && bit_index % 2 == 1)
        return bit_index * mux + (mux - 1 - col);
      return bit_index * mux + col;
    endfunction

    // Data bit and column of a bit line
    static function void pcol_to_bit(input int inst, input int line, output int bit_index,
                                        output int col);
      int mux = inst_mux(inst);
      if (cmb_scr_ilv_paired(cmb_inst_type(inst)) != 0) begin
        bit_index = line >= 2 * CMB_KEY_W ? line : (line % 2) * CMB_KEY_W + line / 2;
        col = 0;
        return;
      end
      bit_index = line / mux;
      col = line % mux;
      if (cmb_scr_ilv_mirror(cmb_inst_type(inst)) != 0 && bit_index % 2 == 1) col = mux - 1 - col;
    endfunction

    static function bit inverted(int inst, int row, int pcol);
      logic [9:0] r = row[9:0];
      logic [10:0] p = pcol[10:0];
      case (cmb_inst_type(inst))
        CMB_TYPE_A: return p[1];
        CMB_TYPE_B: return r[0];
        CMB_TYPE_D: return p[0];
        CMB_TYPE_E: return r[1];
        CMB_TYPE_F: return p[0];
        default:    return 1'b0;
      endcase
    endfunction

    // Inversion mask of the word at physical row and column
    static function word_t word_inv_mask(int inst, int row, int col);
      word_t mask = '0;
      for (int i = 0; i < inst_width(inst); i++) mask[i] = inverted(inst, row, pcol(inst, i, col));
      return mask;
    endfunction

    static function word_t random_word(int inst);
      word_t value;
      for (int k = 0; k < 5; k++) value[k*32+:32] = $urandom;
      return value & width_mask(inst);
    endfunction

    static function void init_arrays();
      int total = 0;
      if (arrays_ready) return;
      for (int inst = 0; inst < CMB_INSTANCES; inst++) begin
        array_base[inst] = total;
        total += inst_words(inst);
        for (int col = 0; col < inst_mux(inst); col++) begin
          inv_col_mask[inst][col] = '0;
          if (cmb_scr_inv_kind(cmb_inst_type(inst)) == CMB_INV_PCOL)
            inv_col_mask[inst][col] = word_inv_mask(inst, 0, col);
        end
        repair_state[inst] = '0;
      end
      array_words = new[total];
      spare_cols = new[total];
      for (int inst = 0; inst < CMB_INSTANCES; inst++) begin
        for (int index = 0; index < inst_words(inst); index++) begin
          array_words[array_base[inst]+index] = random_word(inst);
          spare_cols[array_base[inst]+index] = 2'($urandom);
        end
        for (int spare = 0; spare < SPARES; spare++)
          for (int col = 0; col < MAX_MUX; col++) begin
            spare_rows[inst][spare][col] = random_word(inst);
            spare_cross[inst][spare][col] = 2'($urandom);
          end
      end
      arrays_ready = 1;
    endfunction

    static function int phys_index(int inst, int bank, int row, int col);
      return (bank * inst_rows(inst) + row) * inst_mux(inst) + col;
    endfunction

    static function word_t row_inv_mask(int inst, int row, int col);
      case (cmb_scr_inv_kind(cmb_inst_type(inst)))
        CMB_INV_PCOL: return inv_col_mask[inst][col];
        CMB_INV_ROW:
        if (row[cmb_scr_inv_bit(cmb_inst_type(inst))]) return width_mask(inst);
        else return '0;
        default: return '0;
      endcase
    endfunction

    // Repair bundle {col1_io, col0_io, col_en, row1_addr, row0_addr, row_en}
    static function int spare_row_hit(int inst, int bank, int row);
      logic [41:0] bundle = repair_state[inst];
      int key = bank * inst_rows(inst) + row;
      if (bundle[0] && int'(bundle[12:2]) == key) return 0;
      if (bundle[1] && int'(bundle[23:13]) == key) return 1;
      return -1;
    endfunction

    static function int spare_col_hit(int inst, int bit_index);
      logic [41:0] bundle = repair_state[inst];
      if (bundle[24] && int'(bundle[33:26]) == bit_index) return 0;
      if (bundle[25] && int'(bundle[41:34]) == bit_index) return 1;
      return -1;
    endfunction

    static function void clear_faults();
      for (int inst = 0; inst < CMB_INSTANCES; inst++) begin
        faults[inst].delete();
        spare_faults[inst].delete();
      end
    endfunction

    // Spare cells as read, stuck cells included
    static function word_t spare_row_word(int inst, int spare, int col);
      word_t value = spare_rows[inst][spare][col];
      foreach (spare_faults[inst][k])
        if (spare_faults[inst][k].kind == SPARE_ROW_CELL && spare_faults[inst][k].row_spare == spare
            && spare_faults[inst][k].col == col)
          value[spare_faults[inst][k].bit_index] = spare_faults[inst][k].value;
      return value;
    endfunction

    static function bit spare_column_bit(int inst, int row_spare, int column_spare, int col,
                                         int index);
      bit value;
      if (row_spare >= 0) value = spare_cross[inst][row_spare][col][column_spare];
      else value = spare_cols[array_base[inst]+index][column_spare];
      foreach (spare_faults[inst][k]) begin
        if (spare_faults[inst][k].column_spare != column_spare) continue;
        if (row_spare >= 0 && spare_faults[inst][k].kind == SPARE_CROSS_CELL
            && spare_faults[inst][k].row_spare == row_spare && spare_faults[inst][k].col == col)
          value = spare_faults[inst][k].value;
        if (row_spare < 0 && spare_faults[inst][k].kind == SPARE_COLUMN_CELL
            && spare_faults[inst][k].index == index)
          value = spare_faults[inst][k].value;
      end
      return value;
    endfunction

    static function void set_spare_column_bit(int inst, int row_spare, int column_spare, int col,
                                              int index, bit value);
      if (row_spare >= 0) spare_cross[inst][row_spare][col][column_spare] = value;
      else spare_cols[array_base[inst]+index][column_spare] = value;
    endfunction

    static function int fault_count();
      int total = 0;
      for (int inst = 0; inst < CMB_INSTANCES; inst++) total += faults[inst].size();
      return total;
    endfunction

    static function bit cell_get(int inst, int index, int bit_index);
      return array_words[array_base[inst]+index][bit_index];
    endfunction

    // Stuck-at cells ignore every change
    static function void cell_set(int inst, int index, int bit_index, bit value);
      foreach (faults[inst][k]) begin
        if (faults[inst][k].kind == FAULT_SAF && faults[inst][k].index == index
            && faults[inst][k].bit_index == bit_index)
          value = faults[inst][k].value;
      end
      array_words[array_base[inst]+index][bit_index] = value;
    endfunction

    // Retention flips and state coupling, before and after every array operation
    static function void settle(int inst, longint unsigned now);
      foreach (faults[inst][k]) begin
        if (faults[inst][k].kind == FAULT_RET
            && cell_get(inst, faults[inst][k].index, faults[inst][k].bit_index) == faults[inst][k].value
            && now - faults[inst][k].last_write >= faults[inst][k].hold_cycles)
          cell_set(inst, faults[inst][k].index, faults[inst][k].bit_index, !faults[inst][k].value);
      end
      foreach (faults[inst][k]) begin
        if (faults[inst][k].kind == FAULT_CFST
            && cell_get(inst, faults[inst][k].aggressor_index, faults[inst][k].aggressor_bit)
               == faults[inst][k].value)
          cell_set(inst, faults[inst][k].index, faults[inst][k].bit_index, faults[inst][k].forced);
      end
    endfunction

    // Address decoder faults: the words that one logical address reaches
    static function void decode(input int inst, input int unsigned addr, output int unsigned first,
                                   output int unsigned second, output bit both);
      first = addr;
      second = addr;
      both = 0;
      foreach (faults[inst][k]) begin
        if (faults[inst][k].kind == FAULT_AF && faults[inst][k].addr == addr) begin
          second = faults[inst][k].other_addr;
          both = faults[inst][k].also;
          if (!both) first = second;
          return;
        end
      end
    endfunction

    static function word_t read_one(int inst, int unsigned addr, longint unsigned now);
      int bank, row, col, index, spare;
      word_t value;
      log_to_phys(inst, addr, bank, row, col);
      index = phys_index(inst, bank, row, col);
      spare = spare_row_hit(inst, bank, row);
      if (spare >= 0) begin
        value = spare_row_word(inst, spare, col);
      end else begin
        word_t inv = row_inv_mask(inst, row, col);
        word_t deceptive = '0;
        foreach (faults[inst][k]) begin
          int bit_index = faults[inst][k].bit_index;
          if (faults[inst][k].index != index || spare_col_hit(inst, bit_index) >= 0) continue;
          case (faults[inst][k].kind)
            FAULT_RDF:
            if (cell_get(inst, index, bit_index) == faults[inst][k].value)
              cell_set(inst, index, bit_index, !faults[inst][k].value);
            FAULT_DRDF:
            if (cell_get(inst, index, bit_index) == faults[inst][k].value) begin
              cell_set(inst, index, bit_index, !faults[inst][k].value);
              deceptive[bit_index] = 1'b1;
            end
            FAULT_DYNRDF: begin
              if (faults[inst][k].read_seen && faults[inst][k].last_read + 1 == now
                  && cell_get(inst, index, bit_index) == faults[inst][k].value)
                cell_set(inst, index, bit_index, !faults[inst][k].value);
              faults[inst][k].read_seen = 1;
              faults[inst][k].last_read = now;
            end
            default: ;
          endcase
        end
        value = array_words[array_base[inst]+index];

        // Deceptive read returns the value from before the flip
        value = (value ^ deceptive) ^ inv;
      end
      for (int spare_col = 0; spare_col < SPARES; spare_col++) begin
        logic [41:0] bundle = repair_state[inst];
        int io = spare_col == 0 ? int'(bundle[33:26]) : int'(bundle[41:34]);
        if (spare_col_hit(inst, io) == spare_col && io < inst_width(inst))
          value[io] = spare_column_bit(inst, spare, spare_col, col, index);
      end
      return value & width_mask(inst);
    endfunction

    static function void write_one(int inst, int unsigned addr, word_t data, word_t mask,
                                      longint unsigned now);
      int bank, row, col, index, spare;
      word_t inv, old_value, new_value, main_mask;
      log_to_phys(inst, addr, bank, row, col);
      index = phys_index(inst, bank, row, col);
      main_mask = mask & width_mask(inst);

      // Spare columns take their bit first, then a spare row, then the array
      spare = spare_row_hit(inst, bank, row);
      for (int spare_col = 0; spare_col < SPARES; spare_col++) begin
        logic [41:0] bundle = repair_state[inst];
        int io = spare_col == 0 ? int'(bundle[33:26]) : int'(bundle[41:34]);
        if (spare_col_hit(inst, io) == spare_col && io < inst_width(inst) && main_mask[io]) begin
          set_spare_column_bit(inst, spare, spare_col, col, index, data[io]);
          main_mask[io] = 1'b0;
        end
      end
      if (spare >= 0) begin
        spare_rows[inst][spare][col] = (spare_rows[inst][spare][col] & ~main_mask) | (data & main_mask);
        return;
      end

      inv = row_inv_mask(inst, row, col);
      old_value = array_words[array_base[inst]+index];
      new_value = (old_value & ~main_mask) | ((data ^ inv) & main_mask);
      if (faults[inst].size() == 0) begin
        array_words[array_base[inst]+index] = new_value;
        return;
      end
      foreach (faults[inst][k]) begin
        if (faults[inst][k].index != index || !main_mask[faults[inst][k].bit_index]) continue;
        case (faults[inst][k].kind)
          FAULT_TF:
          if (old_value[faults[inst][k].bit_index] != faults[inst][k].rising
              && new_value[faults[inst][k].bit_index] == faults[inst][k].rising)
            new_value[faults[inst][k].bit_index] = !faults[inst][k].rising;
          FAULT_SAF: new_value[faults[inst][k].bit_index] = faults[inst][k].value;
          FAULT_RET: faults[inst][k].last_write = now;
          default: ;
        endcase
      end
      array_words[array_base[inst]+index] = new_value;

      // Idempotent coupling acts once the aggressor's new value is stored
      foreach (faults[inst][k]) begin
        if (faults[inst][k].kind == FAULT_CFID && faults[inst][k].aggressor_index == index
            && old_value[faults[inst][k].aggressor_bit] != faults[inst][k].rising
            && new_value[faults[inst][k].aggressor_bit] == faults[inst][k].rising)
          cell_set(inst, faults[inst][k].index, faults[inst][k].bit_index, faults[inst][k].forced);
      end
    endfunction

    // Array operations as the memory models perform them
    static function word_t array_read(int inst, int unsigned addr, longint unsigned now);
      int unsigned first, second;
      bit both;
      word_t value;
      init_arrays();
      settle(inst, now);
      decode(inst, addr, first, second, both);
      value = read_one(inst, first, now);
      if (both) value &= read_one(inst, second, now);
      settle(inst, now);
      return value;
    endfunction

    static function void array_write(int inst, int unsigned addr, word_t data, word_t mask,
                                        longint unsigned now);
      int unsigned first, second;
      bit both;
      init_arrays();
      settle(inst, now);
      decode(inst, addr, first, second, both);
      write_one(inst, first, data, mask, now);
      if (both) write_one(inst, second, data, mask, now);
      settle(inst, now);
    endfunction

    // Back door, without read faults, address decoder faults or coupling
    static function word_t mem_peek(int inst, int unsigned addr);
      int bank, row, col, index, spare;
      word_t value;
      init_arrays();
      log_to_phys(inst, addr, bank, row, col);
      index = phys_index(inst, bank, row, col);
      spare = spare_row_hit(inst, bank, row);
      if (spare >= 0) value = spare_rows[inst][spare][col];
      else value = array_words[array_base[inst]+index] ^ row_inv_mask(inst, row, col);
      for (int bit_index = 0; bit_index < inst_width(inst); bit_index++) begin
        int spare_col = spare_col_hit(inst, bit_index);
        if (spare_col < 0) continue;
        if (spare >= 0) value[bit_index] = spare_cross[inst][spare][col][spare_col];
        else value[bit_index] = spare_cols[array_base[inst]+index][spare_col];
      end
      return value & width_mask(inst);
    endfunction

    static function void mem_poke(int inst, int unsigned addr, word_t value);
      int bank, row, col, index, spare;
      word_t stored;
      init_arrays();
      log_to_phys(inst, addr, bank, row, col);
      index = phys_index(inst, bank, row, col);
      spare = spare_row_hit(inst, bank, row);
      value &= width_mask(inst);
      if (spare >= 0) spare_rows[inst][spare][col] = value;
      for (int bit_index = 0; bit_index < inst_width(inst); bit_index++) begin
        int spare_col = spare_col_hit(inst, bit_index);
        if (spare_col >= 0)
          set_spare_column_bit(inst, spare, spare_col, col, index, value[bit_index]);
      end
      stored = value ^ row_inv_mask(inst, row, col);
      for (int bit_index = 0; bit_index < inst_width(inst); bit_index++)
        cell_set(inst, index, bit_index, stored[bit_index]);
      foreach (faults[inst][k])
        if (faults[inst][k].kind == FAULT_RET && faults[inst][k].index == index)
          faults[inst][k].last_write = cycle;
    endfunction

    // Every word and every spare cell to one logical value
    static function void mem_fill(int inst, word_t value);
      init_arrays();
      value &= width_mask(inst);
      for (int addr = 0; addr < inst_words(inst); addr++) begin
        int bank, row, col, index;
        log_to_phys(inst, addr, bank, row, col);
        index = phys_index(inst, bank, row, col);
        array_words[array_base[inst]+index] = value ^ row_inv_mask(inst, row, col);
      end
      for (int index = 0; index < inst_words(inst); index++) begin
        for (int spare_col = 0; spare_col < SPARES; spare_col++) begin
          int io = spare_col == 0 ? int'(repair_state[inst][33:26]) : int'(repair_state[inst][41:34]);
          spare_cols[array_base[inst]+index][spare_col] = io < inst_width(inst) ? value[io] : 1'b0;
        end
      end
      for (int spare = 0; spare < SPARES; spare++)
        for (int col = 0; col < MAX_MUX; col++) begin
          spare_rows[inst][spare][col] = value;
          for (int spare_col = 0; spare_col < SPARES; spare_col++) begin
            int io = spare_col == 0 ? int'(repair_state[inst][33:26]) : int'(repair_state[inst][41:34]);
            spare_cross[inst][spare][col][spare_col] = io < inst_width(inst) ? value[io] : 1'b0;
          end
        end
      foreach (faults[inst][k]) begin
        if (faults[inst][k].kind == FAULT_SAF)
          cell_set(inst, faults[inst][k].index, faults[inst][k].bit_index, faults[inst][k].value);
        if (faults[inst][k].kind == FAULT_RET) faults[inst][k].last_write = cycle;
      end
    endfunction

    // Whole contents by logical address
    static function void mem_dump(input int inst, output word_t contents[]);
      contents = new[inst_words(inst)];
      for (int addr = 0; addr < inst_words(inst); addr++) contents[addr] = mem_peek(inst, addr);
    endfunction

    static function void mem_load(int inst, word_t contents[]);
      if (contents.size() != inst_words(inst)) begin
        fault_error("mem_load", $sformatf("instance %0d takes %0d words, given %0d", inst,
                                          inst_words(inst), contents.size()));
        return;
      end
      for (int addr = 0; addr < inst_words(inst); addr++) mem_poke(inst, addr, contents[addr]);
    endfunction

    static function void mem_fill_random(int inst);
      for (int addr = 0; addr < inst_words(inst); addr++) mem_poke(inst, addr, random_word(inst));
    endfunction

    // Exclusions
    static function void exclude_bits(int inst, int unsigned addr, word_t bits);
      if (excluded_bits[inst].exists(addr)) excluded_bits[inst][addr] |= bits;
      else excluded_bits[inst][addr] = bits;
    endfunction

    static function void exclude_cell(int inst, int bank, int row, int line);
      int bit_index, col;
      word_t bits = '0;
      pcol_to_bit(inst, line, bit_index, col);
      bits[bit_index] = 1'b1;
      exclude_bits(inst, phys_to_log(inst, bank, row, col), bits);
    endfunction

    static function int unsigned index_to_log(int inst, int index);
      int mux = inst_mux(inst);
      int rows = inst_rows(inst);
      return phys_to_log(inst, index / (mux * rows), (index / mux) % rows, index % mux);
    endfunction

    // The victim cell of every fault of the main array, and both words of
    // an address decoder fault. Spare cells are left to exclude_bits,
    // because their address follows the repair.
    static function void exclude_faults(int inst);
      foreach (faults[inst][k]) begin
        word_t bits = '0;
        if (faults[inst][k].kind == FAULT_AF) begin
          exclude_bits(inst, faults[inst][k].addr, width_mask(inst));
          exclude_bits(inst, faults[inst][k].other_addr, width_mask(inst));
          continue;
        end
        bits[faults[inst][k].bit_index] = 1'b1;
        exclude_bits(inst, index_to_log(inst, faults[inst][k].index), bits);
      end
    endfunction

    static function void clear_exclusions();
      for (int inst = 0; inst < CMB_INSTANCES; inst++) excluded_bits[inst].delete();
    endfunction

    // Number of words that differ outside the excluded bits, and the first
    // of them in address order
    static function int mem_compare(input int inst, input word_t expected[],
                                    output string first_difference);
      int count = 0;
      first_difference = "";
      if (expected.size() != inst_words(inst)) begin
        first_difference = $sformatf("mem %0d: %0d words expected, the instance has %0d", inst,
                                     expected.size(), inst_words(inst));
        return inst_words(inst);
      end
      for (int addr = 0; addr < inst_words(inst); addr++) begin
        word_t care = width_mask(inst);
        word_t seen = mem_peek(inst, addr);
        if (excluded_bits[inst].exists(addr)) care &= ~excluded_bits[inst][addr];
        if (((seen ^ expected[addr]) & care) == '0) continue;
        if (count == 0)
          first_difference = $sformatf("mem %0d address 'h%0h: expected 'h%0h, seen 'h%0h, bits 'h%0h",
                                       inst, addr, expected[addr] & care, seen & care,
                                       (seen ^ expected[addr]) & care);
        count++;
      end
      return count;
    endfunction

    // Fault file
    static function bit is_space(byte ch);
      return ch == " " || ch == "\t" || ch == "\n" || ch == "\r";
    endfunction

    static function void split_words(input string line, output string words[$]);
      string current = "";
      words.delete();
      for (int k = 0; k < line.len(); k++) begin
        byte ch = line.getc(k);
        if (ch == "#") break;
        if (is_space(ch)) begin
          if (current.len() > 0) words.push_back(current);
          current = "";
        end else begin
          current = {current, string'(ch)};
        end
      end
      if (current.len() > 0) words.push_back(current);
    endfunction

    static function bit parse_number(input string text, output longint value);
      string digits = text;
      bit hex = 0;
      value = 0;
      if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X")) begin
        hex = 1;
        digits = text.substr(2, text.len() - 1);
      end
      if (digits.len() == 0) return 0;
      for (int k = 0; k < digits.len(); k++) begin
        byte ch = digits.getc(k);
        int digit;
        if (ch >= "0" && ch <= "9") digit = int'(ch) - "0";
        else if (hex && ch >= "a" && ch <= "f") digit = int'(ch) - "a" + 10;
        else if (hex && ch >= "A" && ch <= "F") digit = int'(ch) - "A" + 10;
        else if (ch == "_") continue;
        else return 0;
        value = value * (hex ? 16 : 10) + longint'(digit);
      end
      return 1;
    endfunction

    // Physical neighbour of a bit line in one of n, s, w, e
    static function bit neighbour(input int inst, input int row, input int line,
                                     input string direction, output int aggressor_row,
                                     output int aggressor_line);
      aggressor_row = row;
      aggressor_line = line;
      case (direction)
        "n": aggressor_row = row - 1;
        "s": aggressor_row = row + 1;
        "w": aggressor_line = line - 1;
        "e": aggressor_line = line + 1;
        default: return 0;
      endcase
      return aggressor_row >= 0 && aggressor_row < inst_rows(inst)
          && aggressor_line >= 0 && aggressor_line < inst_pcols(inst);
    endfunction

    static function void fault_error(string where, string message);
      protocol_errors++;
      $fatal(1, "fault %s: %s", where, message);
    endfunction

    // One fault in the file syntax: instance, primitive, then its fields
    static function void add_fault_text(string text, string where = "text");
      string words[$];
      longint number[$];
      fault_t fault;
      int inst, needed, bit_index, col;
      string kind;

      split_words(text, words);
      if (words.size() == 0) return;
      if (words.size() < 2) begin
        fault_error(where, "expected an instance and a primitive");
        return;
      end
      foreach (words[k]) begin
        longint value;
        number.push_back(parse_number(words[k], value) ? value : -1);
      end
      inst = int'(number[0]);
      kind = words[1];
      if (inst < 0 || inst >= CMB_INSTANCES) begin
        fault_error(where, $sformatf("instance %s out of range", words[0]));
        return;
      end
      init_arrays();

      if (kind.len() > 6 && kind.substr(0, 5) == "spare_") begin
        add_spare_fault(inst, kind, number, words.size(), where);
        return;
      end

      fault = '{kind: FAULT_SAF, default: 0};
      case (kind)
        "saf", "rdf", "drdf", "dynrdf": needed = 6;
        "tf": needed = 6;
        "cfst", "cfid": needed = 8;
        "ret": needed = 7;
        "af": needed = 5;
        default: begin
          fault_error(where, $sformatf("unknown primitive %s", kind));
          return;
        end
      endcase
      if (words.size() != needed) begin
        fault_error(where, $sformatf("%s takes %0d fields", kind, needed - 2));
        return;
      end

      if (kind == "af") begin
        fault.kind = FAULT_AF;
        if (number[2] < 0 || number[2] >= longint'(inst_words(inst)) || number[3] < 0
            || number[3] >= longint'(inst_words(inst)) || number[2] == number[3]) begin
          fault_error(where, "address out of range");
          return;
        end
        fault.addr = int'(number[2]);
        fault.other_addr = int'(number[3]);
        if (words[4] == "also") fault.also = 1;
        else if (words[4] != "instead") fault_error(where, "mode must be also or instead");
        faults[inst].push_back(fault);
        return;
      end

      // Victim cell
      fault.bank = int'(number[2]);
      fault.row = int'(number[3]);
      fault.line = int'(number[4]);
      if (fault.bank < 0 || fault.bank >= inst_banks(inst) || fault.row < 0
          || fault.row >= inst_rows(inst) || fault.line < 0 || fault.line >= inst_pcols(inst)) begin
        fault_error(where, "cell out of range");
        return;
      end
      pcol_to_bit(inst, fault.line, bit_index, col);
      fault.bit_index = bit_index;
      fault.index = phys_index(inst, fault.bank, fault.row, col);

      case (kind)
        "saf": fault.kind = FAULT_SAF;
        "rdf": fault.kind = FAULT_RDF;
        "drdf": fault.kind = FAULT_DRDF;
        "dynrdf": fault.kind = FAULT_DYNRDF;
        "tf": fault.kind = FAULT_TF;
        "ret": fault.kind = FAULT_RET;
        "cfst": fault.kind = FAULT_CFST;
        default: fault.kind = FAULT_CFID;
      endcase

      if (kind == "tf") begin
        if (words[5] == "up") fault.rising = 1;
        else if (words[5] != "down") fault_error(where, "transition must be up or down");
      end else if (kind == "cfst" || kind == "cfid") begin
        int aggressor_row, aggressor_line, aggressor_col;
        if (!neighbour(inst, fault.row, fault.line, words[5], aggressor_row, aggressor_line)) begin
          fault_error(where, "aggressor must be a neighbour n, s, w or e inside the bank");
          return;
        end
        pcol_to_bit(inst, aggressor_line, fault.aggressor_bit, aggressor_col);
        fault.aggressor_index = phys_index(inst, fault.bank, aggressor_row, aggressor_col);
        if (kind == "cfst") begin
          if (number[6] < 0 || number[6] > 1) fault_error(where, "aggressor state must be 0 or 1");
          fault.value = number[6][0];
        end else begin
          if (words[6] == "up") fault.rising = 1;
          else if (words[6] != "down") fault_error(where, "aggressor transition must be up or down");
        end
        if (number[7] < 0 || number[7] > 1) fault_error(where, "victim value must be 0 or 1");
        fault.forced = number[7][0];
      end else begin
        if (number[5] < 0 || number[5] > 1) fault_error(where, "value must be 0 or 1");
        fault.value = number[5][0];
        if (kind == "ret") begin
          if (number[6] <= 0) fault_error(where, "retention cycles must be positive");
          fault.hold_cycles = longint'(number[6]);
          fault.last_write = cycle;
        end
      end

      faults[inst].push_back(fault);
      if (fault.kind == FAULT_SAF) cell_set(inst, fault.index, fault.bit_index, fault.value);
    endfunction

    // Spare cells: spare_row_saf spare pcol value, spare_column_saf spare
    // bank row col value, spare_cross_saf row_spare column_spare col value
    static function void add_spare_fault(int inst, string kind, longint number[$], int count,
                                         string where);
      spare_fault_t fault;
      int needed;
      if (cmb_type_repairable(cmb_inst_type(inst)) == 0) begin
        fault_error(where, "spare cells exist only in repairable instances");
        return;
      end
      case (kind)
        "spare_row_saf": needed = 5;
        "spare_column_saf": needed = 7;
        "spare_cross_saf": needed = 6;
        default: begin
          fault_error(where, $sformatf("unknown primitive %s", kind));
          return;
        end
      endcase
      if (count != needed) begin
        fault_error(where, $sformatf("%s takes %0d fields", kind, needed - 2));
        return;
      end
      foreach (number[k]) begin
        if (k >= 2 && number[k] < 0) begin
          fault_error(where, "fields must be numbers");
          return;
        end
      end
      fault = '{kind: SPARE_ROW_CELL, default: 0};
      fault.value = number[count-1][0];
      if (number[count-1] > 1) fault_error(where, "value must be 0 or 1");
      case (kind)
        "spare_row_saf": begin
          fault.row_spare = int'(number[2]);
          if (number[3] >= longint'(inst_pcols(inst))) fault_error(where, "bit line out of range");
          pcol_to_bit(inst, int'(number[3]), fault.bit_index, fault.col);
        end
        "spare_column_saf": begin
          fault.kind = SPARE_COLUMN_CELL;
          fault.column_spare = int'(number[2]);
          if (number[3] >= longint'(inst_banks(inst)) || number[4] >= longint'(inst_rows(inst))
              || number[5] >= longint'(inst_mux(inst)))
            fault_error(where, "cell out of range");
          fault.col = int'(number[5]);
          fault.index = phys_index(inst, int'(number[3]), int'(number[4]), fault.col);
        end
        default: begin
          fault.kind = SPARE_CROSS_CELL;
          fault.row_spare = int'(number[2]);
          fault.column_spare = int'(number[3]);
          fault.col = int'(number[4]);
          if (number[4] >= longint'(inst_mux(inst))) fault_error(where, "column out of range");
        end
      endcase
      if (fault.row_spare >= SPARES || fault.column_spare >= SPARES)
        fault_error(where, "spare index must be 0 or 1");
      spare_faults[inst].push_back(fault);
    endfunction

    static function void load_fault_file(string path);
      int fd;
      int line_number = 0;
      string line;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fault_error(path, "cannot open the fault file");
        return;
      end
      while ($fgets(line, fd) != 0) begin
        line_number++;
        add_fault_text(line, $sformatf("%s:%0d", path, line_number));
      end
      $fclose(fd);
    endfunction

  endclass

endpackage
