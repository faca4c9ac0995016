// Shared testbench state: cycle count, memory arrays, faults and pin log
package cmb_tb_pkg;

  `include "cmb_memory_map.vh"

  localparam int MAX_WIDTH = 144;
  localparam int MAX_MUX = 8;
  localparam int SPARES = 2;
  localparam int TCAM_ENTRIES = 256;

  typedef logic [MAX_WIDTH-1:0] word_t;
  typedef logic [CMB_KEY_W-1:0] key_t;
  typedef logic [CMB_INDEX_W-1:0] index_t;

  // Rising edges of clk since time 0. The top increments it with a
  // nonblocking assignment, so every process woken by edge k reads k.
  longint unsigned cycle = 0;

  // Pin log. A search of a TCAM logs its key, and its outcome word (hit in
  // bit 0, multi-hit in bit 1, index in bits 9:2) in rdata.
  typedef struct {
    longint unsigned cycle;
    bit              write;
    int unsigned     addr;
    logic [143:0]    wdata;
    logic [143:0]    mask;
    bit              has_rdata;
    logic [143:0]    rdata;
    longint unsigned rdata_cycle;
    bit              search;
    key_t            key;
  } pin_op_t;

  pin_op_t pin_log[CMB_INSTANCES][$];
  int unsigned pin_log_generation[CMB_INSTANCES];
  longint unsigned func_reads[CMB_INSTANCES];
  longint unsigned func_writes[CMB_INSTANCES];
  longint unsigned func_searches[CMB_INSTANCES];
  int unsigned protocol_errors = 0;

  // A test that provokes protocol errors on purpose sets this, so that the
  // TCAM model counts them without $error
  bit protocol_errors_expected = 0;
  string last_protocol_error = "";

  function automatic void protocol_error(string message);
    protocol_errors++;
    last_protocol_error = message;
    if (protocol_errors_expected) $display("expected protocol error: %s", message);
    else $error("%s", message);
  endfunction

  function automatic void clear_pin_log();
    for (int inst = 0; inst < CMB_INSTANCES; inst++) begin
      pin_log[inst].delete();
      pin_log_generation[inst]++;
    end
  endfunction

  function automatic void clear_func_counts();
    for (int inst = 0; inst < CMB_INSTANCES; inst++) begin
      func_reads[inst] = 0;
      func_writes[inst] = 0;
      func_searches[inst] = 0;
    end
  endfunction

  // Arrays
  // Main cells are held one physical word per entry, in physical order
  // ((bank * rows + row) * mux + column), and store the physical value, so
  // inverted cells hold the complement of the logical data. Spares hold
  // logical data because nothing can observe their polarity. A spare column
  // has one cell per main word and one where it crosses each spare row.
  word_t array_words[];
  int array_base[CMB_INSTANCES];
  word_t inv_col_mask[CMB_INSTANCES][MAX_MUX];
  word_t spare_rows[CMB_INSTANCES][SPARES][MAX_MUX];
  logic [SPARES-1:0] spare_cols[];
  logic [SPARES-1:0] spare_cross[CMB_INSTANCES][SPARES][MAX_MUX];
  logic [41:0] repair_state[CMB_INSTANCES];
  bit arrays_ready = 0;

  // Faults. The search-logic faults of a TCAM keep the entry in row and the
  // key or index bit in bit_index, and value 1 means stuck at match for a
  // comparator or match line.
  typedef enum int {
    FAULT_SAF,
    FAULT_TF,
    FAULT_CFST,
    FAULT_CFID,
    FAULT_RDF,
    FAULT_DRDF,
    FAULT_DYNRDF,
    FAULT_AF,
    FAULT_RET,
    FAULT_COMPARATOR,
    FAULT_MATCH_LINE,
    FAULT_INDEX,
    FAULT_MULTI_HIT
  } fault_kind_e;

  typedef struct {
    fault_kind_e     kind;
    int              bank;
    int              row;
    int              line;
    int              index;
    int              bit_index;
    int              aggressor_index;
    int              aggressor_bit;
    bit              value;
    bit              rising;
    bit              forced;
    bit              also;
    int unsigned     addr;
    int unsigned     other_addr;
    longint unsigned hold_cycles;
    longint unsigned last_write;
    longint unsigned last_read;
    bit              read_seen;
  } fault_t;

  fault_t faults[CMB_INSTANCES][$];

  function automatic bit search_fault(fault_kind_e kind);
    return kind == FAULT_COMPARATOR || kind == FAULT_MATCH_LINE || kind == FAULT_INDEX
        || kind == FAULT_MULTI_HIT;
  endfunction

  // Stuck-at cells of the spares, by logical value
  typedef enum int {
    SPARE_ROW_CELL,
    SPARE_COLUMN_CELL,
    SPARE_CROSS_CELL
  } spare_cell_e;

  typedef struct {
    spare_cell_e kind;
    int          row_spare;
    int          column_spare;
    int          col;
    int          index;
    int          bit_index;
    bit          value;
  } spare_fault_t;

  spare_fault_t spare_faults[CMB_INSTANCES][$];

  // Bits left out of mem_compare, by logical address
  word_t excluded_bits[CMB_INSTANCES][int unsigned];

  // Shape of every instance, filled on first use
  typedef struct {
    int    mem_type;
    int    width;
    int    addr_bits;
    int    words;
    int    banks;
    int    rows;
    int    mux;
    bit    mirror;
    bit    paired;
    int    search_index;
    int    inv_kind;
    int    inv_bit;
    word_t mask;
  } shape_t;

  shape_t shapes[CMB_INSTANCES];
  bit shapes_ready = 0;

  // Fault index over faults[inst]. Every list holds slots of that queue in
  // queue order, which keeps the order in which the faults act. A word's
  // entry in victim_list or aggressor_list is 1 + its list in slot_lists,
  // or 0 for none.
  typedef int slot_list_t[$];
  slot_list_t slot_lists[CMB_INSTANCES][$];
  int victim_list[];
  int aggressor_list[];
  int listed_words[CMB_INSTANCES][$];
  int retention_slots[CMB_INSTANCES][$];
  int coupling_slots[CMB_INSTANCES][$];
  int decoder_slot[CMB_INSTANCES][int unsigned];
  int indexed_faults[CMB_INSTANCES];

  // Stuck spare cells as masks over the spare arrays, the last fault of a
  // cell giving its value
  word_t spare_row_stuck[CMB_INSTANCES][SPARES][MAX_MUX];
  word_t spare_row_stuck_value[CMB_INSTANCES][SPARES][MAX_MUX];
  logic [SPARES-1:0] spare_cross_stuck[CMB_INSTANCES][SPARES][MAX_MUX];
  logic [SPARES-1:0] spare_cross_stuck_value[CMB_INSTANCES][SPARES][MAX_MUX];
  logic [SPARES-1:0] spare_column_stuck[];
  logic [SPARES-1:0] spare_column_stuck_value[];
  int stuck_column_words[CMB_INSTANCES][$];
  int indexed_spare_faults[CMB_INSTANCES];

  // Search-logic faults by TCAM search index, the last fault of a comparator,
  // match line or output bit deciding
  key_t comparator_match[CMB_TCAMS][TCAM_ENTRIES];
  key_t comparator_mismatch[CMB_TCAMS][TCAM_ENTRIES];
  bit match_line_match[CMB_TCAMS][TCAM_ENTRIES];
  bit match_line_mismatch[CMB_TCAMS][TCAM_ENTRIES];
  index_t index_stuck[CMB_TCAMS];
  index_t index_stuck_value[CMB_TCAMS];
  bit multi_hit_stuck[CMB_TCAMS];
  bit multi_hit_stuck_value[CMB_TCAMS];

  // Array and fault engine. Verilator inlines a package function at every
  // call site, so the bodies live in a class, whose methods it keeps as
  // C++ functions, and the package exports thin wrappers.
  class memory_engine;

    // Shapes
    static function void fill_shapes();
      for (int inst = 0; inst < CMB_INSTANCES; inst++) begin
        int mem_type = cmb_inst_type(inst);
        shapes[inst].mem_type = mem_type;
        shapes[inst].width = cmb_type_width(mem_type);
        shapes[inst].addr_bits = cmb_type_addr_bits(mem_type);
        shapes[inst].words = 1 << cmb_type_addr_bits(mem_type);
        shapes[inst].banks = 1 << cmb_type_bank_bits(mem_type);
        shapes[inst].rows = 1 << cmb_type_row_bits(mem_type);
        shapes[inst].mux = 1 << cmb_type_col_bits(mem_type);
        shapes[inst].mirror = cmb_scr_ilv_mirror(mem_type) != 0;
        shapes[inst].paired = cmb_scr_ilv_paired(mem_type) != 0;
        shapes[inst].search_index = cmb_search_index(inst);
        shapes[inst].inv_kind = cmb_scr_inv_kind(mem_type);
        shapes[inst].inv_bit = cmb_scr_inv_bit(mem_type);
        shapes[inst].mask = '0;
        for (int i = 0; i < shapes[inst].width; i++) shapes[inst].mask[i] = 1'b1;
      end
      shapes_ready = 1;
    endfunction

    static function int inst_type(int inst);
      if (!shapes_ready) fill_shapes();
      return shapes[inst].mem_type;
    endfunction

    static function int inst_width(int inst);
      if (!shapes_ready) fill_shapes();
      return shapes[inst].width;
    endfunction

    static function int inst_addr_bits(int inst);
      if (!shapes_ready) fill_shapes();
      return shapes[inst].addr_bits;
    endfunction

    static function int inst_words(int inst);
      if (!shapes_ready) fill_shapes();
      return shapes[inst].words;
    endfunction

    static function int inst_banks(int inst);
      if (!shapes_ready) fill_shapes();
      return shapes[inst].banks;
    endfunction

    static function int inst_rows(int inst);
      if (!shapes_ready) fill_shapes();
      return shapes[inst].rows;
    endfunction

    static function int inst_mux(int inst);
      if (!shapes_ready) fill_shapes();
      return shapes[inst].mux;
    endfunction

    static function int inst_pcols(int inst);
      if (!shapes_ready) fill_shapes();
      return shapes[inst].width * shapes[inst].mux;
    endfunction

    static function word_t width_mask(int inst);
      if (!shapes_ready) fill_shapes();
      return shapes[inst].mask;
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
      case (inst_type(inst))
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
        CMB_TYPE_H: r[7:0] = l[7:0];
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
      case (inst_type(inst))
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
        CMB_TYPE_H: l[7:0] = r[7:0];
        default: l[8:0] = {c[0], r[7:0]};
      endcase
      return int'(l);
    endfunction

    // Bit line of data bit bit_index in column col. The paired interleave
    // puts value bit k on line 2k, care bit k on 2k + 1 and valid last.
    static function int pcol(int inst, int bit_index, int col);
      int mux = inst_mux(inst);
      if (shapes[inst].paired) begin
        if (bit_index < CMB_KEY_W) return 2 * bit_index;
        if (bit_index < 2 * CMB_KEY_W) return 2 * (bit_index - CMB_KEY_W) + 1;
        return bit_index;
      end
      if (shapes[inst].mirror && bit_index % 2 == 1) return bit_index * mux + (mux - 1 - col);
      return bit_index * mux + col;
    endfunction

    // Data bit and column of a bit line
    static function void pcol_to_bit(input int inst, input int line, output int bit_index,
                                        output int col);
      int mux = inst_mux(inst);
      if (shapes[inst].paired) begin
        col = 0;
        if (line >= 2 * CMB_KEY_W) bit_index = line;
        else if (line % 2 == 0) bit_index = line / 2;
        else bit_index = CMB_KEY_W + line / 2;
        return;
      end
      bit_index = line / mux;
      col = line % mux;
      if (shapes[inst].mirror && bit_index % 2 == 1) col = mux - 1 - col;
    endfunction

    static function bit inverted(int inst, int row, int pcol);
      logic [9:0] r = row[9:0];
      logic [10:0] p = pcol[10:0];
      case (inst_type(inst))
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

    // The index is emptied here because every variable starts random
    // under +verilator+rand+reset+2.
    static function void init_arrays();
      int total = 0;
      if (arrays_ready) return;
      for (int inst = 0; inst < CMB_INSTANCES; inst++) begin
        listed_words[inst].delete();
        stuck_column_words[inst].delete();
        drop_index(inst);
        drop_spare_index(inst);
        array_base[inst] = total;
        total += inst_words(inst);
        for (int col = 0; col < inst_mux(inst); col++) begin
          inv_col_mask[inst][col] = '0;
          if (shapes[inst].inv_kind == CMB_INV_PCOL)
            inv_col_mask[inst][col] = word_inv_mask(inst, 0, col);
        end
        repair_state[inst] = '0;
      end
      array_words = new[total];
      spare_cols = new[total];
      victim_list = new[total];
      aggressor_list = new[total];
      spare_column_stuck = new[total];
      spare_column_stuck_value = new[total];
      for (int inst = 0; inst < CMB_INSTANCES; inst++) begin
        for (int index = 0; index < inst_words(inst); index++) begin
          array_words[array_base[inst]+index] = random_word(inst);
          spare_cols[array_base[inst]+index] = 2'($urandom);
          victim_list[array_base[inst]+index] = 0;
          aggressor_list[array_base[inst]+index] = 0;
          spare_column_stuck[array_base[inst]+index] = '0;
          spare_column_stuck_value[array_base[inst]+index] = '0;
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
      if (!shapes_ready) fill_shapes();
      case (shapes[inst].inv_kind)
        CMB_INV_PCOL: return inv_col_mask[inst][col];
        CMB_INV_ROW:
        if (row[shapes[inst].inv_bit]) return shapes[inst].mask;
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

    // I/O that a spare column replaces, or -1 when another spare column
    // wins it or it lies outside the word
    static function int spare_col_io(int inst, int spare_col);
      logic [41:0] bundle = repair_state[inst];
      int io = spare_col == 0 ? int'(bundle[33:26]) : int'(bundle[41:34]);
      if (io < inst_width(inst) && spare_col_hit(inst, io) == spare_col) return io;
      return -1;
    endfunction

    // Fault index
    static function int word_list(int inst, bit aggressor, int index);
      int word = array_base[inst] + index;
      slot_list_t empty;
      if ((aggressor ? aggressor_list[word] : victim_list[word]) == 0) begin
        slot_lists[inst].push_back(empty);
        if (aggressor) aggressor_list[word] = slot_lists[inst].size();
        else victim_list[word] = slot_lists[inst].size();
        listed_words[inst].push_back(word);
      end
      return (aggressor ? aggressor_list[word] : victim_list[word]) - 1;
    endfunction

    static function void drop_index(int inst);
      foreach (listed_words[inst][n]) begin
        victim_list[listed_words[inst][n]] = 0;
        aggressor_list[listed_words[inst][n]] = 0;
      end
      listed_words[inst].delete();
      slot_lists[inst].delete();
      retention_slots[inst].delete();
      coupling_slots[inst].delete();
      decoder_slot[inst].delete();
      indexed_faults[inst] = 0;
      drop_search_index(inst);
    endfunction

    static function int tcam_index(int inst);
      if (!shapes_ready) fill_shapes();
      return shapes[inst].search_index;
    endfunction

    static function void drop_search_index(int inst);
      int tcam = tcam_index(inst);
      if (tcam < 0) return;
      for (int entry = 0; entry < TCAM_ENTRIES; entry++) begin
        comparator_match[tcam][entry] = '0;
        comparator_mismatch[tcam][entry] = '0;
        match_line_match[tcam][entry] = 0;
        match_line_mismatch[tcam][entry] = 0;
      end
      index_stuck[tcam] = '0;
      index_stuck_value[tcam] = '0;
      multi_hit_stuck[tcam] = 0;
      multi_hit_stuck_value[tcam] = 0;
    endfunction

    static function void index_search_fault(int inst, fault_t fault);
      int tcam = tcam_index(inst);
      if (tcam < 0) return;
      case (fault.kind)
        FAULT_COMPARATOR: begin
          comparator_match[tcam][fault.row][fault.bit_index] = fault.value;
          comparator_mismatch[tcam][fault.row][fault.bit_index] = !fault.value;
        end
        FAULT_MATCH_LINE: begin
          match_line_match[tcam][fault.row] = fault.value;
          match_line_mismatch[tcam][fault.row] = !fault.value;
        end
        FAULT_INDEX: begin
          index_stuck[tcam][fault.bit_index] = 1'b1;
          index_stuck_value[tcam][fault.bit_index] = fault.value;
        end
        default: begin
          multi_hit_stuck[tcam] = 1;
          multi_hit_stuck_value[tcam] = fault.value;
        end
      endcase
    endfunction

    static function void index_fault(int inst, int slot);
      fault_t fault = faults[inst][slot];
      if (search_fault(fault.kind)) begin
        index_search_fault(inst, fault);
        return;
      end
      case (fault.kind)
        FAULT_AF: if (!decoder_slot[inst].exists(fault.addr)) decoder_slot[inst][fault.addr] = slot;
        FAULT_CFST: coupling_slots[inst].push_back(slot);
        FAULT_CFID: slot_lists[inst][word_list(inst, 1, fault.aggressor_index)].push_back(slot);
        default: begin
          slot_lists[inst][word_list(inst, 0, fault.index)].push_back(slot);
          if (fault.kind == FAULT_RET) retention_slots[inst].push_back(slot);
        end
      endcase
    endfunction

    static function void drop_spare_index(int inst);
      foreach (stuck_column_words[inst][n]) begin
        spare_column_stuck[stuck_column_words[inst][n]] = '0;
        spare_column_stuck_value[stuck_column_words[inst][n]] = '0;
      end
      stuck_column_words[inst].delete();
      for (int spare = 0; spare < SPARES; spare++)
        for (int col = 0; col < MAX_MUX; col++) begin
          spare_row_stuck[inst][spare][col] = '0;
          spare_row_stuck_value[inst][spare][col] = '0;
          spare_cross_stuck[inst][spare][col] = '0;
          spare_cross_stuck_value[inst][spare][col] = '0;
        end
      indexed_spare_faults[inst] = 0;
    endfunction

    // A fault with a field out of range has already stopped the simulation
    // through fault_error, and is left out here.
    static function void index_spare_fault(int inst, int slot);
      spare_fault_t fault = spare_faults[inst][slot];
      int word = array_base[inst] + fault.index;
      if (fault.row_spare < 0 || fault.row_spare >= SPARES || fault.column_spare < 0
          || fault.column_spare >= SPARES || fault.col < 0 || fault.col >= MAX_MUX)
        return;
      case (fault.kind)
        SPARE_ROW_CELL: begin
          spare_row_stuck[inst][fault.row_spare][fault.col][fault.bit_index] = 1'b1;
          spare_row_stuck_value[inst][fault.row_spare][fault.col][fault.bit_index] = fault.value;
        end
        SPARE_COLUMN_CELL: begin
          if (fault.index < 0 || fault.index >= inst_words(inst)) return;
          if (spare_column_stuck[word] == '0) stuck_column_words[inst].push_back(word);
          spare_column_stuck[word][fault.column_spare] = 1'b1;
          spare_column_stuck_value[word][fault.column_spare] = fault.value;
        end
        default: begin
          spare_cross_stuck[inst][fault.row_spare][fault.col][fault.column_spare] = 1'b1;
          spare_cross_stuck_value[inst][fault.row_spare][fault.col][fault.column_spare] = fault.value;
        end
      endcase
    endfunction

    // Brings the index up to date with faults[inst] and spare_faults[inst],
    // which only grow or empty
    static function void update_index(int inst);
      init_arrays();
      if (faults[inst].size() != indexed_faults[inst]) begin
        if (faults[inst].size() < indexed_faults[inst]) drop_index(inst);
        for (int slot = indexed_faults[inst]; slot < faults[inst].size(); slot++)
          index_fault(inst, slot);
        indexed_faults[inst] = faults[inst].size();
      end
      if (spare_faults[inst].size() != indexed_spare_faults[inst]) begin
        if (spare_faults[inst].size() < indexed_spare_faults[inst]) drop_spare_index(inst);
        for (int slot = indexed_spare_faults[inst]; slot < spare_faults[inst].size(); slot++)
          index_spare_fault(inst, slot);
        indexed_spare_faults[inst] = spare_faults[inst].size();
      end
    endfunction

    static function void clear_faults();
      for (int inst = 0; inst < CMB_INSTANCES; inst++) begin
        faults[inst].delete();
        spare_faults[inst].delete();
        drop_index(inst);
        drop_spare_index(inst);
      end
    endfunction

    // Spare cells as read, stuck cells included
    static function word_t spare_row_word(int inst, int spare, int col);
      word_t stuck = spare_row_stuck[inst][spare][col];
      return (spare_rows[inst][spare][col] & ~stuck) | (spare_row_stuck_value[inst][spare][col] & stuck);
    endfunction

    static function bit spare_column_bit(int inst, int row_spare, int column_spare, int col,
                                         int index);
      int word = array_base[inst] + index;
      if (row_spare >= 0) begin
        if (spare_cross_stuck[inst][row_spare][col][column_spare])
          return spare_cross_stuck_value[inst][row_spare][col][column_spare];
        return spare_cross[inst][row_spare][col][column_spare];
      end
      if (spare_column_stuck[word][column_spare]) return spare_column_stuck_value[word][column_spare];
      return spare_cols[word][column_spare];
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
      int list = victim_list[array_base[inst]+index];
      if (list != 0)
        foreach (slot_lists[inst][list-1][n]) begin
          int k = slot_lists[inst][list-1][n];
          if (faults[inst][k].kind == FAULT_SAF && faults[inst][k].bit_index == bit_index)
            value = faults[inst][k].value;
        end
      array_words[array_base[inst]+index][bit_index] = value;
    endfunction

    // A word as its stuck-at cells leave it
    static function word_t stuck_word(int inst, int index, word_t value);
      int list = victim_list[array_base[inst]+index];
      if (list != 0)
        foreach (slot_lists[inst][list-1][n]) begin
          int k = slot_lists[inst][list-1][n];
          if (faults[inst][k].kind == FAULT_SAF) value[faults[inst][k].bit_index] = faults[inst][k].value;
        end
      return value;
    endfunction

    // Retention flips and state coupling, before and after every array operation
    static function void settle(int inst, longint unsigned now);
      foreach (retention_slots[inst][n]) begin
        int k = retention_slots[inst][n];
        if (cell_get(inst, faults[inst][k].index, faults[inst][k].bit_index) == faults[inst][k].value
            && now - faults[inst][k].last_write >= faults[inst][k].hold_cycles)
          cell_set(inst, faults[inst][k].index, faults[inst][k].bit_index, !faults[inst][k].value);
      end
      foreach (coupling_slots[inst][n]) begin
        int k = coupling_slots[inst][n];
        if (cell_get(inst, faults[inst][k].aggressor_index, faults[inst][k].aggressor_bit)
            == faults[inst][k].value)
          cell_set(inst, faults[inst][k].index, faults[inst][k].bit_index, faults[inst][k].forced);
      end
    endfunction

    // Address decoder faults: the words that one logical address reaches.
    // The first fault of an address in the queue decides.
    static function void decode(input int inst, input int unsigned addr, output int unsigned first,
                                   output int unsigned second, output bit both);
      int k;
      first = addr;
      second = addr;
      both = 0;
      if (decoder_slot[inst].size() == 0 || !decoder_slot[inst].exists(addr)) return;
      k = decoder_slot[inst][addr];
      second = faults[inst][k].other_addr;
      both = faults[inst][k].also;
      if (!both) first = second;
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
        int list = victim_list[array_base[inst]+index];
        if (list != 0)
          foreach (slot_lists[inst][list-1][n]) begin
            int k = slot_lists[inst][list-1][n];
            int bit_index = faults[inst][k].bit_index;
            if (spare_col_hit(inst, bit_index) >= 0) continue;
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
        int io = spare_col_io(inst, spare_col);
        if (io >= 0) value[io] = spare_column_bit(inst, spare, spare_col, col, index);
      end
      return value & width_mask(inst);
    endfunction

    static function void write_one(int inst, int unsigned addr, word_t data, word_t mask,
                                      longint unsigned now);
      int bank, row, col, index, spare, victims, aggressors;
      word_t inv, old_value, new_value, main_mask;
      log_to_phys(inst, addr, bank, row, col);
      index = phys_index(inst, bank, row, col);
      main_mask = mask & width_mask(inst);

      // Spare columns take their bit first, then a spare row, then the array
      spare = spare_row_hit(inst, bank, row);
      for (int spare_col = 0; spare_col < SPARES; spare_col++) begin
        int io = spare_col_io(inst, spare_col);
        if (io >= 0 && main_mask[io]) begin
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
      victims = victim_list[array_base[inst]+index];
      if (victims != 0)
        foreach (slot_lists[inst][victims-1][n]) begin
          int k = slot_lists[inst][victims-1][n];
          if (!main_mask[faults[inst][k].bit_index]) continue;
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
      aggressors = aggressor_list[array_base[inst]+index];
      if (aggressors != 0)
        foreach (slot_lists[inst][aggressors-1][n]) begin
          int k = slot_lists[inst][aggressors-1][n];
          if (old_value[faults[inst][k].aggressor_bit] != faults[inst][k].rising
              && new_value[faults[inst][k].aggressor_bit] == faults[inst][k].rising)
            cell_set(inst, faults[inst][k].index, faults[inst][k].bit_index, faults[inst][k].forced);
        end
    endfunction

    // Array operations as the memory models perform them
    static function word_t array_read(int inst, int unsigned addr, longint unsigned now);
      int unsigned first, second;
      bit both;
      word_t value;
      update_index(inst);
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
      update_index(inst);
      settle(inst, now);
      decode(inst, addr, first, second, both);
      write_one(inst, first, data, mask, now);
      if (both) write_one(inst, second, data, mask, now);
      settle(inst, now);
    endfunction

    // Search of a TCAM over its present cells. The read faults of the cells
    // do not act, because a search does not read through the bit lines.
    static function void search_outcome(input int inst, input key_t key, output bit hit,
                                        output bit multi_hit, output index_t index);
      int tcam = tcam_index(inst);
      int base = array_base[inst];
      int match_count = 0;
      hit = 0;
      multi_hit = 0;
      index = '0;
      if (tcam < 0) return;
      for (int entry = 0; entry < TCAM_ENTRIES; entry++) begin
        word_t stored = array_words[base+entry];
        key_t value = stored[CMB_KEY_W-1:0];
        key_t care = stored[2*CMB_KEY_W-1:CMB_KEY_W];
        key_t mismatch = ((value ^ key) | comparator_mismatch[tcam][entry]) & care
            & ~comparator_match[tcam][entry];
        bit matched = stored[2*CMB_KEY_W] && mismatch == '0;
        if (match_line_match[tcam][entry]) matched = 1;
        if (match_line_mismatch[tcam][entry]) matched = 0;
        if (!matched) continue;
        if (match_count == 0) index = index_t'(entry);
        match_count++;
      end
      hit = match_count > 0;
      multi_hit = match_count > 1;
      index = (index & ~index_stuck[tcam]) | (index_stuck_value[tcam] & index_stuck[tcam]);
      if (multi_hit_stuck[tcam]) multi_hit = multi_hit_stuck_value[tcam];
    endfunction

    static function void tcam_search(input int inst, input key_t key, output bit hit,
                                     output bit multi_hit, output index_t index);
      update_index(inst);
      search_outcome(inst, key, hit, multi_hit, index);
    endfunction

    // The search as the TCAM model performs it on its array edge
    static function void array_search(input int inst, input key_t key, input longint unsigned now,
                                      output bit hit, output bit multi_hit, output index_t index);
      update_index(inst);
      settle(inst, now);
      search_outcome(inst, key, hit, multi_hit, index);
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
      for (int spare_col = 0; spare_col < SPARES; spare_col++) begin
        int io = spare_col_io(inst, spare_col);
        if (io < 0) continue;
        if (spare >= 0) value[io] = spare_cross[inst][spare][col][spare_col];
        else value[io] = spare_cols[array_base[inst]+index][spare_col];
      end
      return value & width_mask(inst);
    endfunction

    static function void mem_poke(int inst, int unsigned addr, word_t value);
      int bank, row, col, index, spare, victims;
      word_t stored, mask;
      update_index(inst);
      log_to_phys(inst, addr, bank, row, col);
      index = phys_index(inst, bank, row, col);
      spare = spare_row_hit(inst, bank, row);
      mask = width_mask(inst);
      value &= mask;
      if (spare >= 0) spare_rows[inst][spare][col] = value;
      for (int spare_col = 0; spare_col < SPARES; spare_col++) begin
        int io = spare_col_io(inst, spare_col);
        if (io >= 0) set_spare_column_bit(inst, spare, spare_col, col, index, value[io]);
      end
      stored = stuck_word(inst, index, value ^ row_inv_mask(inst, row, col));
      array_words[array_base[inst]+index] = (array_words[array_base[inst]+index] & ~mask)
          | (stored & mask);
      victims = victim_list[array_base[inst]+index];
      if (victims != 0)
        foreach (slot_lists[inst][victims-1][n]) begin
          int k = slot_lists[inst][victims-1][n];
          if (faults[inst][k].kind == FAULT_RET) faults[inst][k].last_write = cycle;
        end
    endfunction

    // Every word and every spare cell to one logical value
    static function void mem_fill(int inst, word_t value);
      bit [SPARES-1:0] spare_values;
      update_index(inst);
      value &= width_mask(inst);
      for (int addr = 0; addr < inst_words(inst); addr++) begin
        int bank, row, col, index;
        log_to_phys(inst, addr, bank, row, col);
        index = phys_index(inst, bank, row, col);
        array_words[array_base[inst]+index] = value ^ row_inv_mask(inst, row, col);
      end
      for (int spare_col = 0; spare_col < SPARES; spare_col++) begin
        int io = spare_col == 0 ? int'(repair_state[inst][33:26]) : int'(repair_state[inst][41:34]);
        spare_values[spare_col] = io < inst_width(inst) ? value[io] : 1'b0;
      end
      for (int index = 0; index < inst_words(inst); index++)
        spare_cols[array_base[inst]+index] = spare_values;
      for (int spare = 0; spare < SPARES; spare++)
        for (int col = 0; col < MAX_MUX; col++) begin
          spare_rows[inst][spare][col] = value;
          spare_cross[inst][spare][col] = spare_values;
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
        if (search_fault(faults[inst][k].kind)) continue;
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
      if (kind == "comparator" || kind == "match_line" || kind == "index_saf"
          || kind == "multi_hit_saf") begin
        add_search_fault(inst, kind, words, number, where);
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
        update_index(inst);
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
      update_index(inst);
      if (fault.kind == FAULT_SAF) cell_set(inst, fault.index, fault.bit_index, fault.value);
    endfunction

    // Search logic: comparator entry bit match|mismatch, match_line entry
    // match|mismatch, index_saf bit value, multi_hit_saf value
    static function void add_search_fault(int inst, string kind, string words[$],
                                          longint number[$], string where);
      fault_t fault;
      int needed;
      string mode;
      if (tcam_index(inst) < 0) begin
        fault_error(where, "search-logic faults exist only in TCAM instances");
        return;
      end
      case (kind)
        "comparator": needed = 5;
        "match_line": needed = 4;
        "index_saf": needed = 4;
        default: needed = 3;
      endcase
      if (words.size() != needed) begin
        fault_error(where, $sformatf("%s takes %0d fields", kind, needed - 2));
        return;
      end
      fault = '{kind: FAULT_COMPARATOR, default: 0};
      case (kind)
        "comparator", "match_line": begin
          fault.kind = kind == "comparator" ? FAULT_COMPARATOR : FAULT_MATCH_LINE;
          if (number[2] < 0 || number[2] >= longint'(TCAM_ENTRIES)) begin
            fault_error(where, "entry out of range");
            return;
          end
          fault.row = int'(number[2]);
          if (kind == "comparator") begin
            if (number[3] < 0 || number[3] >= longint'(CMB_KEY_W)) begin
              fault_error(where, "key bit out of range");
              return;
            end
            fault.bit_index = int'(number[3]);
          end
          mode = words[needed-1];
          if (mode == "match") fault.value = 1;
          else if (mode != "mismatch") begin
            fault_error(where, "stuck state must be match or mismatch");
            return;
          end
        end
        "index_saf": begin
          fault.kind = FAULT_INDEX;
          if (number[2] < 0 || number[2] >= longint'(CMB_INDEX_W) || number[3] < 0 || number[3] > 1) begin
            fault_error(where, "index bit out of range or value not 0 or 1");
            return;
          end
          fault.bit_index = int'(number[2]);
          fault.value = number[3][0];
        end
        default: begin
          fault.kind = FAULT_MULTI_HIT;
          if (number[2] < 0 || number[2] > 1) begin
            fault_error(where, "value must be 0 or 1");
            return;
          end
          fault.value = number[2][0];
        end
      endcase
      faults[inst].push_back(fault);
      update_index(inst);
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
      update_index(inst);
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

  // Package interface
  function automatic int inst_type(int inst);
    return memory_engine::inst_type(inst);
  endfunction

  function automatic int inst_width(int inst);
    return memory_engine::inst_width(inst);
  endfunction

  function automatic int inst_addr_bits(int inst);
    return memory_engine::inst_addr_bits(inst);
  endfunction

  function automatic int inst_words(int inst);
    return memory_engine::inst_words(inst);
  endfunction

  function automatic int inst_banks(int inst);
    return memory_engine::inst_banks(inst);
  endfunction

  function automatic int inst_rows(int inst);
    return memory_engine::inst_rows(inst);
  endfunction

  function automatic int inst_mux(int inst);
    return memory_engine::inst_mux(inst);
  endfunction

  function automatic int inst_pcols(int inst);
    return memory_engine::inst_pcols(inst);
  endfunction

  function automatic word_t width_mask(int inst);
    return memory_engine::width_mask(inst);
  endfunction

  function automatic void log_to_phys(input int inst, input int unsigned addr, output int bank,
                                      output int row, output int col);
    memory_engine::log_to_phys(inst, addr, bank, row, col);
  endfunction

  function automatic int unsigned phys_to_log(int inst, int bank, int row, int col);
    return memory_engine::phys_to_log(inst, bank, row, col);
  endfunction

  function automatic int pcol(int inst, int bit_index, int col);
    return memory_engine::pcol(inst, bit_index, col);
  endfunction

  function automatic void pcol_to_bit(input int inst, input int line, output int bit_index,
                                      output int col);
    memory_engine::pcol_to_bit(inst, line, bit_index, col);
  endfunction

  function automatic bit inverted(int inst, int row, int pcol);
    return memory_engine::inverted(inst, row, pcol);
  endfunction

  function automatic word_t word_inv_mask(int inst, int row, int col);
    return memory_engine::word_inv_mask(inst, row, col);
  endfunction

  function automatic int phys_index(int inst, int bank, int row, int col);
    return memory_engine::phys_index(inst, bank, row, col);
  endfunction

  function automatic word_t random_word(int inst);
    return memory_engine::random_word(inst);
  endfunction

  function automatic void init_arrays();
    memory_engine::init_arrays();
  endfunction

  function automatic word_t array_read(int inst, int unsigned addr, longint unsigned now);
    return memory_engine::array_read(inst, addr, now);
  endfunction

  function automatic void array_write(int inst, int unsigned addr, word_t data, word_t mask,
                                      longint unsigned now);
    memory_engine::array_write(inst, addr, data, mask, now);
  endfunction

  function automatic word_t mem_peek(int inst, int unsigned addr);
    return memory_engine::mem_peek(inst, addr);
  endfunction

  function automatic void mem_poke(int inst, int unsigned addr, word_t value);
    memory_engine::mem_poke(inst, addr, value);
  endfunction

  function automatic void mem_fill(int inst, word_t value);
    memory_engine::mem_fill(inst, value);
  endfunction

  function automatic void clear_faults();
    memory_engine::clear_faults();
  endfunction

  function automatic void mem_dump(input int inst, output word_t contents[]);
    memory_engine::mem_dump(inst, contents);
  endfunction

  function automatic void mem_load(int inst, word_t contents[]);
    memory_engine::mem_load(inst, contents);
  endfunction

  function automatic void mem_fill_random(int inst);
    memory_engine::mem_fill_random(inst);
  endfunction

  function automatic void mem_exclude_bits(int inst, int unsigned addr, word_t bits);
    memory_engine::exclude_bits(inst, addr, bits);
  endfunction

  function automatic void mem_exclude_cell(int inst, int bank, int row, int line);
    memory_engine::exclude_cell(inst, bank, row, line);
  endfunction

  function automatic void mem_exclude_faults(int inst);
    memory_engine::exclude_faults(inst);
  endfunction

  function automatic void mem_clear_exclusions();
    memory_engine::clear_exclusions();
  endfunction

  function automatic int mem_compare(input int inst, input word_t expected[],
                                     output string first_difference);
    return memory_engine::mem_compare(inst, expected, first_difference);
  endfunction

  function automatic int fault_count();
    return memory_engine::fault_count();
  endfunction

  function automatic void add_fault_text(string text, string where = "text");
    memory_engine::add_fault_text(text, where);
  endfunction

  function automatic void tcam_search(input int inst, input key_t key, output bit hit,
                                      output bit multi_hit, output index_t index);
    memory_engine::tcam_search(inst, key, hit, multi_hit, index);
  endfunction

  function automatic void array_search(input int inst, input key_t key,
                                       input longint unsigned now, output bit hit,
                                       output bit multi_hit, output index_t index);
    memory_engine::array_search(inst, key, now, hit, multi_hit, index);
  endfunction

  function automatic void load_fault_file(string path);
    memory_engine::load_fault_file(path);
  endfunction

endpackage
