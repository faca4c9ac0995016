// Transaction-level reference model of the RAM BIST path
// Model arithmetic runs on int and narrows into register fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package cmb_ref_pkg;

  localparam int GROUPS = 4;
  localparam int COLLARS = 16;
  localparam int COLLARS_MAX = 18;
  localparam int TYPES = 8;
  localparam int TYPE_H = 7;
  localparam int TCAM_GROUP = 2;
  localparam int SRAMS = GROUPS * COLLARS;
  localparam int FLASH_BANKS = 2;
  localparam int WORD_W = 144;
  localparam int MAX_ELEMENTS = 32;
  localparam int MAX_OPS = 8;
  localparam int SYNDROME_READS = 64;

  typedef logic [WORD_W-1:0] word_t;

  // One bit a collar, 18 wide for group 2
  typedef bit [COLLARS_MAX-1:0] collar_mask_t;

  // Memory types
  typedef struct {
    string name;
    int bank_bits;
    int row_bits;
    int col_bits;
    int width;
    int in_stages;
    int out_stages;
    bit two_port;
    bit bit_mask;
    bit repairable;
  } shape_t;

  function automatic shape_t type_shape(int mem_type);
    shape_t s;
    case (mem_type)
      0: s = '{"A", 2, 9, 3, 144, 2, 1, 0, 1, 1};
      1: s = '{"B", 0, 10, 2, 72, 1, 1, 0, 1, 1};
      2: s = '{"C", 0, 9, 0, 32, 0, 0, 1, 0, 0};
      3: s = '{"D", 1, 10, 2, 72, 1, 0, 0, 1, 1};
      4: s = '{"E", 0, 8, 3, 64, 0, 1, 0, 1, 0};
      5: s = '{"F", 0, 9, 1, 128, 3, 2, 1, 0, 0};
      6: s = '{"G", 0, 8, 1, 32, 0, 0, 0, 1, 0};
      default: s = '{"H", 0, 8, 0, 65, 1, 1, 0, 0, 0};
    endcase
    return s;
  endfunction

  function automatic bit type_search(int mem_type);
    return mem_type == TYPE_H;
  endfunction

  function automatic int group_collars(int group);
    return group == TCAM_GROUP ? COLLARS_MAX : COLLARS;
  endfunction

  function automatic int collar_type(int group, int collar);
    case (group)
      0, 1: return collar < 4 ? 0 : collar < 8 ? 1 : 2;
      2: return collar < 8 ? 3 : collar < 16 ? 4 : TYPE_H;
      default: return collar < 4 ? 5 : collar < 8 ? 4 : 6;
    endcase
  endfunction

  // COLLAR_EN at reset: every collar of the group
  function automatic collar_mask_t collar_en_reset(int group);
    return collar_mask_t'((1 << group_collars(group)) - 1);
  endfunction

  // Bus position on the packed memory buses and the pin log: the SRAMs
  // first, then the two TCAMs at 64 and 65
  function automatic int inst_position(int group, int collar);
    return collar < COLLARS ? COLLARS * group + collar : SRAMS + collar - COLLARS;
  endfunction

  // Weight number: the flash banks take 64 and 65, the TCAMs 66 and 67
  function automatic int weight_number(int group, int collar);
    int position = inst_position(group, collar);
    return position < SRAMS ? position : position + FLASH_BANKS;
  endfunction

  function automatic int group_width(int group);
    return group < 2 ? 144 : group == 2 ? 72 : 128;
  endfunction

  function automatic int words(int mem_type);
    shape_t s = type_shape(mem_type);
    return 1 << (s.bank_bits + s.row_bits + s.col_bits);
  endfunction

  function automatic int latency(int mem_type);
    shape_t s = type_shape(mem_type);
    return s.in_stages + s.out_stages;
  endfunction

  function automatic word_t width_mask(int width);
    word_t m = '0;
    for (int i = 0; i < width; i++) m[i] = 1'b1;
    return m;
  endfunction

  // Signature register step: the whole word through the serial CRC, top bit first
  localparam bit [31:0] SIGNATURE_POLY = 32'h04C1_1DB7;

  function automatic bit [31:0] signature_step(bit [31:0] signature, word_t data, int width);
    for (int i = width - 1; i >= 0; i--) begin
      bit feedback = signature[31] ^ data[i];
      signature = {signature[30:0], 1'b0} ^ (feedback ? SIGNATURE_POLY : 32'h0);
    end
    return signature;
  endfunction

  // ECC code: a (72,64) Hsiao codeword in every 72-bit slice of types A, B and D
  localparam int ECC_SLICE_W = 72;
  localparam int ECC_DATA_W = 64;
  localparam int ECC_CLEAN = 0;
  localparam int ECC_CORRECTED = 1;
  localparam int ECC_FAILING = 2;

  localparam bit [7:0] ECC_DATA_COLUMNS[ECC_DATA_W] = '{
      8'h07, 8'h0B, 8'h13, 8'h23, 8'h43, 8'h83, 8'h0D, 8'h15,
      8'h25, 8'h45, 8'h85, 8'h19, 8'h29, 8'h49, 8'h89, 8'h31,
      8'h51, 8'h91, 8'h61, 8'hA1, 8'hC1, 8'h0E, 8'h16, 8'h26,
      8'h46, 8'h86, 8'h1A, 8'h2A, 8'h4A, 8'h8A, 8'h32, 8'h52,
      8'h92, 8'h62, 8'hA2, 8'hC2, 8'h1C, 8'h2C, 8'h4C, 8'h8C,
      8'h34, 8'h54, 8'h94, 8'h64, 8'hA4, 8'hC4, 8'h38, 8'h58,
      8'h98, 8'h68, 8'hA8, 8'hC8, 8'h70, 8'hB0, 8'hD0, 8'hE0,
      8'h1F, 8'h3E, 8'h7C, 8'hF8, 8'hF1, 8'hE3, 8'hC7, 8'h8F
  };

  function automatic bit ecc_memory(int mem_type);
    return mem_type == 0 || mem_type == 1 || mem_type == 3;
  endfunction

  function automatic int ecc_slice_count(int mem_type);
    if (!ecc_memory(mem_type)) return 0;
    return type_shape(mem_type).width / ECC_SLICE_W;
  endfunction

  // Column of slice bit b: data bits 0 to 63, then check bits 0 to 7
  function automatic bit [7:0] ecc_column(int b);
    if (b >= ECC_DATA_W) return 8'(1 << (b - ECC_DATA_W));
    return ECC_DATA_COLUMNS[b];
  endfunction

  function automatic bit [7:0] ecc_syndrome_of(bit [ECC_SLICE_W-1:0] slice);
    bit [7:0] syndrome = '0;
    for (int b = 0; b < ECC_SLICE_W; b++) if (slice[b]) syndrome ^= ecc_column(b);
    return syndrome;
  endfunction

  function automatic bit [7:0] ecc_encode(bit [ECC_DATA_W-1:0] data);
    return ecc_syndrome_of({8'h00, data});
  endfunction

  function automatic bit ecc_is_column(bit [7:0] syndrome);
    for (int b = 0; b < ECC_SLICE_W; b++) if (ecc_column(b) == syndrome) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit [ECC_SLICE_W-1:0] ecc_slice_of(word_t word, int slice);
    return word[ECC_SLICE_W*slice+:ECC_SLICE_W];
  endfunction

  // The data bits of every slice kept, the check bits from the encoder
  function automatic word_t ecc_encode_word(int mem_type, word_t word);
    for (int k = 0; k < ecc_slice_count(mem_type); k++)
      word[ECC_SLICE_W*k+ECC_DATA_W+:8] = ecc_encode(word[ECC_SLICE_W*k+:ECC_DATA_W]);
    return word;
  endfunction

  // Outcome of one read: its class, and the slice and syndrome that a first
  // event captures (the lowest slice of the read's class)
  typedef struct {
    int read_class;
    int slice;
    bit [7:0] syndrome;
  } ecc_grade_t;

  function automatic ecc_grade_t ecc_combine(int mem_type, int classes[2], bit [7:0] syndromes[2]);
    ecc_grade_t g = '{ECC_CLEAN, 0, 8'h00};
    for (int k = 0; k < ecc_slice_count(mem_type); k++)
      if (classes[k] > g.read_class) g.read_class = classes[k];
    for (int k = 0; k < ecc_slice_count(mem_type); k++)
      if (g.read_class != ECC_CLEAN && classes[k] == g.read_class) begin
        g.slice = k;
        g.syndrome = syndromes[k];
        break;
      end
    return g;
  endfunction

  // A compared read, graded by the number of error bits in each slice
  function automatic ecc_grade_t ecc_grade_error(int mem_type, word_t error);
    int classes[2] = '{ECC_CLEAN, ECC_CLEAN};
    bit [7:0] syndromes[2] = '{8'h00, 8'h00};
    for (int k = 0; k < ecc_slice_count(mem_type); k++) begin
      bit [ECC_SLICE_W-1:0] slice = ecc_slice_of(error, k);
      int count = $countones(slice);
      syndromes[k] = ecc_syndrome_of(slice);
      classes[k] = count == 0 ? ECC_CLEAN : count == 1 ? ECC_CORRECTED : ECC_FAILING;
    end
    return ecc_combine(mem_type, classes, syndromes);
  endfunction

  // A word as found, graded by its syndrome as the decoder would grade it
  function automatic ecc_grade_t ecc_grade_word(int mem_type, word_t word);
    int classes[2] = '{ECC_CLEAN, ECC_CLEAN};
    bit [7:0] syndromes[2] = '{8'h00, 8'h00};
    for (int k = 0; k < ecc_slice_count(mem_type); k++) begin
      syndromes[k] = ecc_syndrome_of(ecc_slice_of(word, k));
      classes[k] = syndromes[k] == 0 ? ECC_CLEAN
          : ecc_is_column(syndromes[k]) ? ECC_CORRECTED : ECC_FAILING;
    end
    return ecc_combine(mem_type, classes, syndromes);
  endfunction

  // Scrambling
  function automatic bit mirrored(int mem_type, int bank, int row);
    case (mem_type)
      0, 3: return bank[0];
      1: return row[9];
      4: return row[7];
      default: return 1'b0;
    endcase
  endfunction

  function automatic int mirror_mask(int mem_type);
    case (mem_type)
      0, 1: return 'h1FF;
      3: return 'h3FF;
      4: return 'h7F;
      default: return 0;
    endcase
  endfunction

  function automatic int mirror_row(int mem_type, int bank, int row);
    return mirrored(mem_type, bank, row) ? row ^ mirror_mask(mem_type) : row;
  endfunction

  function automatic int unsigned phys_to_log(int mem_type, int bank, int row, int col);
    int unsigned b = bank;
    int unsigned r = mirror_row(mem_type, bank, row);
    int unsigned c = col;
    case (mem_type)
      0: return {b[1], r[8:2], r[0], r[1], c[2], b[0], c[1:0]};
      1: return {r[9:0], c[1:0]};
      2: return r[8:0];
      3: return {b[0], r[9:0], c[1:0]};
      4: return {r[7:0], c[1], c[0], c[2]};
      5: return {r[8:0], c[0]};
      6: return {c[0], r[7:0]};
      default: return r[7:0];
    endcase
  endfunction

  // Mirroring keys on a bank bit or a row bit outside its mask, so the
  // inverse can apply the condition to the unmirrored row as well
  function automatic void log_to_phys(int mem_type, int unsigned laddr, output int bank,
                                      output int row, output int col);
    int unsigned l = laddr;
    int unsigned r;
    case (mem_type)
      0: begin
        bank = {l[13], l[2]};
        col = {l[3], l[1:0]};
        r = {l[12:6], l[4], l[5]};
      end
      1: begin
        bank = 0;
        col = l[1:0];
        r = l[11:2];
      end
      2: begin
        bank = 0;
        col = 0;
        r = l[8:0];
      end
      3: begin
        bank = l[12];
        col = l[1:0];
        r = l[11:2];
      end
      4: begin
        bank = 0;
        col = {l[0], l[2], l[1]};
        r = l[10:3];
      end
      5: begin
        bank = 0;
        col = l[0];
        r = l[9:1];
      end
      6: begin
        bank = 0;
        col = l[8];
        r = l[7:0];
      end
      default: begin
        bank = 0;
        col = 0;
        r = l[7:0];
      end
    endcase
    row = mirror_row(mem_type, bank, r);
  endfunction

  function automatic int pcol(int mem_type, int bit_index, int col);
    shape_t s = type_shape(mem_type);
    int mux = 1 << s.col_bits;
    bit interleave_mirror = (mem_type == 0 || mem_type == 3 || mem_type == 5);
    // Paired interleave: value and care cells of a key bit side by side
    if (mem_type == TYPE_H) return bit_index < 32 ? 2 * bit_index
        : bit_index < 64 ? 2 * (bit_index - 32) + 1 : 64;
    if (interleave_mirror && bit_index[0]) return bit_index * mux + (mux - 1 - col);
    return bit_index * mux + col;
  endfunction

  function automatic bit inverted(int mem_type, int row, int bit_line);
    case (mem_type)
      0: return bit_line[1];
      1: return row[0];
      3, 5: return bit_line[0];
      4: return row[1];
      default: return 1'b0;
    endcase
  endfunction

  // Microcode
  typedef struct {
    int op_count;
    bit down;
    int order;
    int mode;
    int stride;
    int background;
    bit polarity;
    int pause;
    int repeats;
    bit diagnosis;
    bit search;
    bit later_match;
    bit [3:0] ops[MAX_OPS];
  } element_t;

  localparam bit [3:0] OP_W0 = 4'b0000;
  localparam bit [3:0] OP_W1 = 4'b0010;
  localparam bit [3:0] OP_R0 = 4'b0101;
  localparam bit [3:0] OP_R1 = 4'b0111;

  // Search elements: w and d writes, s and n searches
  localparam bit [3:0] OP_D0 = 4'b1000;
  localparam bit [3:0] OP_D1 = 4'b1010;
  localparam bit [3:0] OP_S0 = 4'b0101;
  localparam bit [3:0] OP_S1 = 4'b0111;
  localparam bit [3:0] OP_N0 = 4'b1101;
  localparam bit [3:0] OP_N1 = 4'b1111;

  function automatic bit op_read(bit [3:0] op);
    return op[0];
  endfunction

  // An element with operations and the search bit
  function automatic bit search_element(element_t e);
    return e.search && e.op_count != 0;
  endfunction

  // A search with the entry's own key, as against a walking key
  function automatic bit hit_search(element_t e, int j);
    return search_element(e) && op_read(e.ops[j]) && !e.ops[j][3];
  endfunction

  // A hit search whose closest earlier write at the address is a
  // don't-care write takes the don't-care key
  function automatic bit dont_care_key(element_t e, int j);
    if (!hit_search(e, j)) return 1'b0;
    for (int k = j - 1; k >= 0; k--) if (!op_read(e.ops[k])) return e.ops[k][3];
    return 1'b0;
  endfunction

  function automatic element_t decode_element(bit [31:0] cfg, bit [31:0] ops);
    element_t e;
    e.op_count = cfg[3:0];
    e.down = cfg[4];
    e.order = cfg[6:5];
    e.mode = cfg[8:7];
    e.stride = cfg[12:9];
    e.background = cfg[15:13];
    e.polarity = cfg[16];
    e.pause = cfg[18:17];
    e.repeats = cfg[22:19] + 1;
    e.diagnosis = cfg[23];
    e.search = cfg[24];
    e.later_match = cfg[25];
    for (int j = 0; j < MAX_OPS; j++) e.ops[j] = ops[4*j+:4];
    return e;
  endfunction

  function automatic bit [31:0] encode_cfg(element_t e);
    bit [31:0] cfg = '0;
    cfg[3:0] = e.op_count;
    cfg[4] = e.down;
    cfg[6:5] = e.order;
    cfg[8:7] = e.mode;
    cfg[12:9] = e.stride;
    cfg[15:13] = e.background;
    cfg[16] = e.polarity;
    cfg[18:17] = e.pause;
    cfg[22:19] = e.repeats - 1;
    cfg[23] = e.diagnosis;
    cfg[24] = e.search;
    cfg[25] = e.later_match;
    return cfg;
  endfunction

  function automatic bit [31:0] encode_ops(element_t e);
    bit [31:0] ops = '0;
    for (int j = 0; j < e.op_count; j++) ops[4*j+:4] = e.ops[j];
    return ops;
  endfunction

  function automatic element_t march_element(bit down, bit [31:0] ops, int op_count,
                                             bit diagnosis, int pause);
    element_t e = decode_element('0, ops);
    e.op_count = op_count;
    e.down = down;
    e.diagnosis = diagnosis;
    e.pause = pause;
    return e;
  endfunction

  // TCAM sequence (program 3) as ELEM_CFG and ELEM_OPS words
  localparam int TCAM_ELEMENTS = 16;
  localparam bit [31:0] TCAM_CFG[TCAM_ELEMENTS] = '{
      32'h0000_0001, 32'h0000_0002, 32'h0000_0002, 32'h0000_0012,
      32'h0000_0012, 32'h0000_0001, 32'h0100_0001, 32'h0300_0012,
      32'h0300_0002, 32'h0100_0001, 32'h0300_0002, 32'h0100_0001,
      32'h0300_0012, 32'h0300_0012, 32'h0300_0002, 32'h0100_0013
  };
  localparam bit [31:0] TCAM_OPS[TCAM_ELEMENTS] = '{
      32'h0000_0000, 32'h0000_0025, 32'h0000_0007, 32'h0000_0025,
      32'h0000_0007, 32'h0000_0005, 32'h0000_000D, 32'h0000_007A,
      32'h0000_0007, 32'h0000_000D, 32'h0000_0025, 32'h0000_000F,
      32'h0000_0050, 32'h0000_0072, 32'h0000_0007, 32'h0000_0072
  };

  // An element of a user program: ops in March notation, up unless down
  function automatic element_t user_element(bit [3:0] ops[$], bit down = 0, bit diagnosis = 0);
    element_t e = decode_element('0, '0);
    e.op_count = ops.size();
    e.down = down;
    e.diagnosis = diagnosis;
    foreach (ops[k]) e.ops[k] = ops[k];
    return e;
  endfunction

  // A search element, for example tcam_element('{OP_S0, OP_W1}, 0, 1) for
  // the up element (s0,w1) with later_match
  function automatic element_t tcam_element(bit [3:0] ops[$], bit down = 0, bit later_match = 0,
                                            bit diagnosis = 0);
    element_t e = user_element(ops, down, diagnosis);
    e.search = 1'b1;
    e.later_match = later_match;
    return e;
  endfunction

  // Default programs
  function automatic void default_program(int program_select, ref element_t program_elements[$]);
    program_elements.delete();
    if (program_select == 3) begin
      for (int e = 0; e < TCAM_ELEMENTS; e++)
        program_elements.push_back(decode_element(TCAM_CFG[e], TCAM_OPS[e]));
    end else if (program_select == 0) begin
      program_elements.push_back(march_element(0, 32'h0000_0000, 1, 0, 0));
      program_elements.push_back(march_element(0, 32'h0000_0025, 2, 0, 0));
      program_elements.push_back(march_element(0, 32'h0000_0007, 2, 0, 0));
      program_elements.push_back(march_element(1, 32'h0000_0025, 2, 0, 0));
      program_elements.push_back(march_element(1, 32'h0000_0007, 2, 0, 0));
      program_elements.push_back(march_element(0, 32'h0000_0005, 1, 0, 0));
    end else begin
      program_elements.push_back(march_element(0, 32'h0000_0000, 1, 1, 0));
      program_elements.push_back(march_element(0, 32'h0000_7255, 4, 1, 0));
      program_elements.push_back(march_element(0, 32'h0000_5077, 4, 1, 0));
      program_elements.push_back(march_element(1, 32'h0000_0725, 3, 1, 0));
      program_elements.push_back(march_element(1, 32'h0000_0507, 3, 1, 0));
      program_elements.push_back(march_element(0, 32'h0000_0000, 0, 1, 1));
      program_elements.push_back(march_element(0, 32'h0000_0055, 2, 1, 0));
      program_elements.push_back(march_element(0, 32'h0000_0002, 1, 1, 0));
      program_elements.push_back(march_element(0, 32'h0000_0000, 0, 1, 1));
      program_elements.push_back(march_element(0, 32'h0000_0077, 2, 1, 0));
    end
  endfunction

  // Run configuration, as written to the sequencer window
  class run_config;
    int group;
    int program_select;
    int prog_length = 1;
    bit [31:0] elem_cfg[MAX_ELEMENTS];
    bit [31:0] elem_ops[MAX_ELEMENTS];
    bit sequential;
    // Bits 17:16 stay clear unless a test enables the TCAMs
    collar_mask_t collar_en = 16'hFFFF;
    int unsigned pause[3];
    // Register reset values, which the TCAM sequence reads through USER_MASK
    word_t user_bg_a = '0;
    word_t user_bg_b = '0;
    word_t user_mask = '0;
    bit drop;
    bit bitmap;
    bit resume;
    bit apply_end;
    bit analysis;
    bit transparent;
    bit ecc;
    int resume_collar;
    bit suppress;
    longint unsigned resume_cycle;
    bit [31:0] syn_range = 32'hFFFF_0000;
    // A smaller group holds only the first collars of its row
    int collars = COLLARS;

    function new(int group = 0, int program_select = 0);
      this.group = group;
      this.program_select = program_select;
      collars = group_collars(group);
    endfunction

    function void set_element(int index, element_t e);
      elem_cfg[index] = encode_cfg(e);
      elem_ops[index] = encode_ops(e);
    endfunction

    // The user program (program 2) with these elements
    function void set_program(element_t program_elements[$]);
      program_select = 2;
      prog_length = program_elements.size();
      foreach (program_elements[e]) set_element(e, program_elements[e]);
    endfunction

    function void elements(ref element_t program_elements[$]);
      if (program_select != 2) begin
        default_program(program_select, program_elements);
        return;
      end
      program_elements.delete();
      for (int e = 0; e < prog_length; e++)
        program_elements.push_back(decode_element(elem_cfg[e], elem_ops[e]));
    endfunction

    function bit [31:0] run_cfg_word();
      return {22'b0, ecc, transparent, analysis, apply_end, resume, bitmap, drop, sequential,
              program_select[1:0]};
    endfunction
  endclass

  // Static properties of a program
  function automatic bit has_diagnosis(const ref element_t program_elements[$]);
    foreach (program_elements[e]) if (program_elements[e].diagnosis) return 1'b1;
    return 1'b0;
  endfunction

  // Run flags. A transparent run never logs, so RUN_CFG[5] does nothing in it.
  function automatic bit logging_run(run_config cfg, const ref element_t program_elements[$]);
    return has_diagnosis(program_elements) && !cfg.transparent;
  endfunction

  function automatic bit resume_run(run_config cfg, const ref element_t program_elements[$]);
    return cfg.resume && logging_run(cfg, program_elements);
  endfunction

  function automatic bit analysis_run(run_config cfg, const ref element_t program_elements[$]);
    return cfg.analysis && !resume_run(cfg, program_elements) && !cfg.transparent;
  endfunction

  function automatic bit apply_end_run(run_config cfg, const ref element_t program_elements[$]);
    return cfg.apply_end && !logging_run(cfg, program_elements) && !cfg.transparent;
  endfunction

  // Program check of a transparent run. Program 0 is checked from element 1,
  // its transparent form.
  function automatic int transparent_first_element(int program_select);
    return program_select == 0 ? 1 : 0;
  endfunction

  function automatic bit transparent_ok(const ref element_t program_elements[$],
                                        input int first_element = 0);
    bit polarity = 0;
    for (int e = first_element; e < program_elements.size(); e++) begin
      element_t el = program_elements[e];
      bit start = polarity;
      if (el.diagnosis) return 1'b0;
      if (el.op_count == 0) continue;
      if (el.search) return 1'b0;
      if (!op_read(el.ops[0])) return 1'b0;
      for (int j = 0; j < el.op_count; j++) begin
        bit value = el.polarity ^ el.ops[j][1];
        if (el.ops[j][3]) return 1'b0;
        if (op_read(el.ops[j]) && value != polarity) return 1'b0;
        if (!op_read(el.ops[j])) polarity = value;
      end
      if (el.repeats > 1 && polarity != start) return 1'b0;
    end
    return polarity == 0;
  endfunction

  function automatic int compare_read_count(const ref element_t program_elements[$]);
    int count = 0;
    foreach (program_elements[e])
      for (int j = 0; j < program_elements[e].op_count; j++)
        if (program_elements[e].ops[j][0] && program_elements[e].ops[j][2]) count++;
    return count;
  endfunction

  function automatic int read_count(const ref element_t program_elements[$]);
    int count = 0;
    foreach (program_elements[e])
      for (int j = 0; j < program_elements[e].op_count; j++)
        if (op_read(program_elements[e].ops[j])) count++;
    return count;
  endfunction

  // Array polarity A after an element: the polarity of its last write
  function automatic bit polarity_after(element_t e, bit polarity);
    for (int j = 0; j < e.op_count; j++)
      if (!op_read(e.ops[j])) polarity = e.polarity ^ e.ops[j][1];
    return polarity;
  endfunction

  function automatic bit has_hit_search(element_t e);
    for (int j = 0; j < e.op_count; j++) if (hit_search(e, j)) return 1'b1;
    return 1'b0;
  endfunction

  // Up and down forms of an element with hit searches, for the array
  // polarity A that the element finds
  function automatic bit up_form(element_t e, bit polarity);
    bit written = 0;
    if (e.down) return 1'b0;
    for (int j = 0; j < e.op_count; j++) begin
      bit value = e.polarity ^ e.ops[j][1];
      if (!op_read(e.ops[j])) begin
        if (value == polarity) return 1'b0;
        written = 1;
      end else if (hit_search(e, j) && (written || value != polarity)) return 1'b0;
    end
    return written;
  endfunction

  function automatic bit down_form(element_t e, bit polarity);
    int last_hit = -1;
    if (!e.down || op_read(e.ops[0])) return 1'b0;
    for (int j = 0; j < e.op_count; j++) if (hit_search(e, j)) last_hit = j;
    for (int j = 0; j < e.op_count; j++) begin
      bit value = e.polarity ^ e.ops[j][1];
      if (hit_search(e, j) && value == polarity) return 1'b0;
      if (!op_read(e.ops[j]) && j < last_hit && value == polarity) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Rules 8 and 9 of the test validity for a search element on type H
  function automatic bit search_rules_ok(element_t e, bit polarity);
    if (e.background == 1 || e.background == 2) return 1'b0;
    if (!has_hit_search(e)) return 1'b1;
    if (e.mode != 0 || e.repeats > 1) return 1'b0;
    return up_form(e, polarity) || down_form(e, polarity);
  endfunction

  function automatic bit has_search(const ref element_t program_elements[$]);
    foreach (program_elements[e]) if (search_element(program_elements[e])) return 1'b1;
    return 1'b0;
  endfunction

  // Every search element meets rules 8 and 9 along the array polarity
  function automatic bit search_ok(const ref element_t program_elements[$]);
    bit polarity = 0;
    foreach (program_elements[e]) begin
      if (search_element(program_elements[e]) && !search_rules_ok(program_elements[e], polarity))
        return 1'b0;
      polarity = polarity_after(program_elements[e], polarity);
    end
    return 1'b1;
  endfunction

  // Bit 19 reads 0 for a program without a search element, so that the
  // reset value stays that of March C-
  function automatic bit [31:0] prog_summary(const ref element_t program_elements[$],
                                             input int program_select = 2);
    bit [31:0] summary = '0;
    int reads = compare_read_count(program_elements);
    foreach (program_elements[e]) begin
      element_t el = program_elements[e];
      bit search = search_element(el);
      if (el.diagnosis) summary[3] = 1'b1;
      if (el.op_count == 0) continue;
      if (el.order == 1) summary[0] = 1'b1;
      if (el.order == 2) summary[1] = 1'b1;
      if (search) summary[17] = 1'b1;
      for (int j = 0; j < el.op_count; j++)
        if (el.ops[j][3]) begin
          if (search) summary[18] = 1'b1;
          else summary[2] = 1'b1;
        end
      if (el.mode == 2 && el.stride > summary[7:4]) summary[7:4] = el.stride;
    end
    summary[15:8] = reads > 255 ? 255 : reads;
    summary[16] = transparent_ok(program_elements, transparent_first_element(program_select));
    summary[19] = summary[17] && search_ok(program_elements);
    return summary;
  endfunction

  // Address order
  function automatic void dimension_sizes(int mem_type, int order, output int fast,
                                          output int middle, output int slow);
    shape_t s = type_shape(mem_type);
    int banks = 1 << s.bank_bits;
    int rows = 1 << s.row_bits;
    int cols = 1 << s.col_bits;
    case (order)
      0: begin
        fast = rows;
        middle = cols;
        slow = banks;
      end
      1: begin
        fast = cols;
        middle = rows;
        slow = banks;
      end
      default: begin
        fast = banks;
        middle = rows;
        slow = cols;
      end
    endcase
  endfunction

  function automatic int log2(int value);
    int bits = 0;
    while ((1 << bits) < value) bits++;
    return bits;
  endfunction

  function automatic bit element_valid(int mem_type, element_t e);
    shape_t s = type_shape(mem_type);
    int fast, middle, slow;
    if (e.op_count == 0) return 1'b1;
    if (e.order == 1 && s.col_bits == 0) return 1'b0;
    if (e.order == 2 && s.bank_bits == 0) return 1'b0;
    dimension_sizes(mem_type, e.order, fast, middle, slow);
    if (e.mode == 2 && e.stride >= log2(fast)) return 1'b0;
    if (!s.bit_mask && !search_element(e))
      for (int j = 0; j < e.op_count; j++) if (e.ops[j][3]) return 1'b0;
    return 1'b1;
  endfunction

  // Rules 1 to 4 for every element, and 7 to 9 for the search elements
  // against the array polarity in program order
  function automatic bit program_valid(int mem_type, const ref element_t program_elements[$]);
    bit polarity = 0;
    foreach (program_elements[e]) begin
      element_t el = program_elements[e];
      if (!element_valid(mem_type, el)) return 1'b0;
      if (search_element(el)) begin
        if (!type_search(mem_type)) return 1'b0;
        if (!search_rules_ok(el, polarity)) return 1'b0;
      end
      polarity = polarity_after(el, polarity);
    end
    return 1'b1;
  endfunction

  // Physical coordinate of slot j of an element's address sequence
  function automatic void address_at(int mem_type, element_t e, int j, output int bank,
                                     output int row, output int col);
    int n = words(mem_type);
    int fast_size, middle_size, slow_size;
    int up = e.down ? n - 1 - j : j;
    int x;
    int fast, middle, slow;
    dimension_sizes(mem_type, e.order, fast_size, middle_size, slow_size);
    case (e.mode)
      1: x = up[0] ? n - 1 - (up - 1) / 2 : up / 2;
      default: x = up;
    endcase
    fast = x % fast_size;
    middle = (x / fast_size) % middle_size;
    slow = x / (fast_size * middle_size);
    if (e.mode == 2 && e.stride > 0) begin
      int bits = log2(fast_size);
      fast = ((fast << e.stride) | (fast >> (bits - e.stride))) & (fast_size - 1);
    end
    case (e.order)
      0: begin
        row = fast;
        col = middle;
        bank = slow;
      end
      1: begin
        col = fast;
        row = middle;
        bank = slow;
      end
      default: begin
        bank = fast;
        row = middle;
        col = slow;
      end
    endcase
  endfunction

  // Slots
  typedef struct {
    bit pause;
    longint unsigned count;
    int element;
    int operation;
    int repeat_index;
    int bank;
    int row;
    int col;
    bit write;
    bit compare;
    bit masked;
    int background;
    bit polarity;
    bit diagnosis;
    int read_number;
    // Transparent runs. Empty and signature check slots come as pause slots,
    // because neither shows at the memory pins.
    bit first;
    bit empty;
    bit sigcheck;
    // A first read whose word as found is graded (transparent ECC runs)
    bit grade;
    // Operations of a search element: a read is a search, and a hit search
    // may take the don't-care key or expect later entries to match
    bit search;
    bit dont_care;
    bit later;
  } slot_t;

  typedef struct {
    int mem_type;
    int collar;
    collar_mask_t active;
    bit transparent;
    bit predict;
    slot_t slots[$];
    longint unsigned slot_count;
    longint unsigned begin_cycle;
    longint unsigned last_op_issue;
    longint unsigned end_cycle;
  } pass_t;

  function automatic longint unsigned pause_length(run_config cfg, element_t e);
    if (e.pause == 0) return 0;
    return cfg.pause[e.pause-1] & 24'hFF_FFFF;
  endfunction

  // Pause slots of one repeat of an element
  function automatic void push_pause(ref slot_t slots[$], ref longint unsigned slot_count,
                                     input longint unsigned count, input int element,
                                     input int repeat_index);
    slot_t p;
    p = '{default: 0};
    p.pause = 1'b1;
    p.count = count;
    p.element = element;
    p.repeat_index = repeat_index;
    slots.push_back(p);
    slot_count += count;
  endfunction

  function automatic void build_slots(run_config cfg, int mem_type,
                                      const ref element_t program_elements[$],
                                      ref slot_t slots[$], output longint unsigned slot_count);
    int n = words(mem_type);
    int read_base = 0;
    slots.delete();
    slot_count = 0;
    foreach (program_elements[e]) begin
      element_t el = program_elements[e];
      longint unsigned gap = pause_length(cfg, el);
      for (int rep = 0; rep < el.repeats; rep++) begin
        if (gap > 0) push_pause(slots, slot_count, gap, e, rep);
        if (el.op_count == 0) continue;
        for (int j = 0; j < n; j++) begin
          int bank, row, col;
          int reads = read_base;
          address_at(mem_type, el, j, bank, row, col);
          for (int k = 0; k < el.op_count; k++) begin
            slot_t s;
            s = '{default: 0};
            s.count = 1;
            s.element = e;
            s.operation = k;
            s.repeat_index = rep;
            s.bank = bank;
            s.row = row;
            s.col = col;
            s.write = !el.ops[k][0];
            s.compare = el.ops[k][0] && el.ops[k][2];
            s.masked = el.ops[k][3];
            s.background = el.background;
            s.polarity = el.polarity ^ el.ops[k][1];
            s.diagnosis = el.diagnosis;
            s.search = search_element(el);
            s.dont_care = dont_care_key(el, k);
            s.later = s.search && el.later_match;
            s.read_number = s.compare ? reads : -1;
            if (s.compare) reads++;
            slots.push_back(s);
            slot_count++;
          end
        end
      end
      for (int k = 0; k < el.op_count; k++) if (el.ops[k][0] && el.ops[k][2]) read_base++;
    end
  endfunction

  // Transparent elements
  function automatic int first_write(element_t e);
    for (int j = 0; j < e.op_count; j++) if (!op_read(e.ops[j])) return j;
    return -1;
  endfunction

  function automatic int transparent_gap(int mem_type, element_t e);
    int j = first_write(e);
    int gap = 3 + latency(mem_type) - j;
    if (j < 0 || gap < 0) return 0;
    return gap;
  endfunction

  // Element whose first reads are graded in a transparent ECC run
  function automatic int graded_element(const ref element_t program_elements[$],
                                        input int first_element);
    for (int e = first_element; e < program_elements.size(); e++)
      for (int k = 0; k < program_elements[e].op_count; k++)
        if (op_read(program_elements[e].ops[k])) return e;
    return -1;
  endfunction

  // Prediction pass (reads only, no compare) or test pass (gaps before the
  // first write at each address, and the signature check last)
  function automatic void build_transparent_slots(run_config cfg, int mem_type,
                                                  const ref element_t program_elements[$],
                                                  input int first_element, input bit predict,
                                                  ref slot_t slots[$],
                                                  output longint unsigned slot_count);
    int n = words(mem_type);
    int grade_at = cfg.ecc && !predict ? graded_element(program_elements, first_element) : -1;
    slots.delete();
    slot_count = 0;
    for (int e = first_element; e < program_elements.size(); e++) begin
      element_t el = program_elements[e];
      longint unsigned pause = pause_length(cfg, el);
      int write_at = first_write(el);
      int gap = predict ? 0 : transparent_gap(mem_type, el);
      for (int rep = 0; rep < el.repeats; rep++) begin
        if (pause > 0) push_pause(slots, slot_count, pause, e, rep);
        if (el.op_count == 0) continue;
        for (int j = 0; j < n; j++) begin
          int bank, row, col;
          address_at(mem_type, el, j, bank, row, col);
          for (int k = 0; k < el.op_count; k++) begin
            slot_t s;
            if (predict && !op_read(el.ops[k])) continue;
            s = '{default: 0};
            s.element = e;
            s.operation = k;
            s.repeat_index = rep;
            s.bank = bank;
            s.row = row;
            s.col = col;
            s.background = el.background;
            s.read_number = -1;
            if (k == write_at && gap > 0) begin
              s.pause = 1'b1;
              s.empty = 1'b1;
              s.count = gap;
              slots.push_back(s);
              slot_count += gap;
              s.pause = 1'b0;
              s.empty = 1'b0;
            end
            s.count = 1;
            s.write = !op_read(el.ops[k]);
            s.first = k == 0;
            s.grade = k == 0 && rep == 0 && e == grade_at;
            s.compare = !predict && k != 0 && op_read(el.ops[k]) && el.ops[k][2];
            s.polarity = el.polarity ^ el.ops[k][1];
            slots.push_back(s);
            slot_count++;
          end
        end
      end
    end
    if (!predict) begin
      slot_t c;
      c = '{default: 0};
      c.pause = 1'b1;
      c.sigcheck = 1'b1;
      c.count = 1;
      c.read_number = -1;
      slots.push_back(c);
      slot_count++;
    end
  endfunction

  // Predicted run: passes, schedule and invalid collars
  class run_plan;
    run_config cfg;
    element_t program_elements[$];
    bit sequential;
    bit logging;
    bit transparent;
    bit ecc;
    // Transparent March C- starts at element 1
    int first_element;
    bit program_ok;
    collar_mask_t invalid_map;
    collar_mask_t valid_map;
    pass_t passes[$];
    longint unsigned done_cycle;

    function new(run_config cfg);
      this.cfg = cfg;
      cfg.elements(program_elements);
      sequential = cfg.sequential || has_diagnosis(program_elements);
      logging = logging_run(cfg, program_elements);
      transparent = cfg.transparent;
      first_element = transparent ? transparent_first_element(cfg.program_select) : 0;
      ecc = cfg.ecc;
      program_ok = !transparent || transparent_ok(program_elements, first_element);
      // An ECC run takes no masked operation
      if (ecc && prog_summary(program_elements, cfg.program_select)[2]) program_ok = 0;
      for (int c = 0; c < cfg.collars; c++) begin
        int mem_type = collar_type(cfg.group, c);
        if (resume_run(cfg, program_elements) ? c != cfg.resume_collar : !cfg.collar_en[c])
          continue;
        if (program_ok && program_valid(mem_type, program_elements)
            && (!ecc || ecc_memory(mem_type)))
          valid_map[c] = 1'b1;
        else invalid_map[c] = 1'b1;
      end
      plan_passes();
      schedule();
    endfunction

    // A transparent pass is a prediction pass and a test pass
    function void add_pass(int mem_type, int collar, collar_mask_t active);
      pass_t p;
      p.mem_type = mem_type;
      p.collar = collar;
      p.active = active;
      p.transparent = transparent;
      if (!transparent) begin
        build_slots(cfg, mem_type, program_elements, p.slots, p.slot_count);
        passes.push_back(p);
        return;
      end
      p.predict = 1'b1;
      build_transparent_slots(cfg, mem_type, program_elements, first_element, 1'b1, p.slots,
                              p.slot_count);
      passes.push_back(p);
      p.predict = 1'b0;
      build_transparent_slots(cfg, mem_type, program_elements, first_element, 1'b0, p.slots,
                              p.slot_count);
      passes.push_back(p);
    endfunction

    function void plan_passes();
      if (sequential) begin
        for (int c = 0; c < COLLARS_MAX; c++)
          if (valid_map[c]) add_pass(collar_type(cfg.group, c), c, collar_mask_t'(1) << c);
      end else begin
        for (int t = 0; t < TYPES; t++) begin
          collar_mask_t active = '0;
          for (int c = 0; c < COLLARS_MAX; c++)
            if (valid_map[c] && collar_type(cfg.group, c) == t) active[c] = 1'b1;
          if (active != 0) add_pass(t, -1, active);
        end
      end
    endfunction

    // Cycle 0 is the start from the scheduler. A pass ends with its last fail
    // return register, or with its last pause slot if a pause comes last.
    function void schedule();
      longint unsigned begin_cycle = 1;
      foreach (passes[p]) begin
        longint unsigned issue = begin_cycle + 3;
        longint unsigned last_slot = issue;
        int fill = 4 + latency(passes[p].mem_type);
        passes[p].begin_cycle = begin_cycle;
        passes[p].last_op_issue = 0;
        foreach (passes[p].slots[s]) begin
          if (!passes[p].slots[s].pause || passes[p].slots[s].sigcheck)
            passes[p].last_op_issue = issue;
          last_slot = issue + passes[p].slots[s].count - 1;
          issue += passes[p].slots[s].count;
        end
        passes[p].end_cycle = passes[p].last_op_issue + fill;
        if (last_slot > passes[p].end_cycle) passes[p].end_cycle = last_slot;
        begin_cycle = passes[p].end_cycle + 1;
      end
      done_cycle = begin_cycle;
    endfunction
  endclass

  // Data generation
  class data_table;
    word_t data[TYPES][6][4][8];

    function void build(run_config cfg);
      for (int t = 0; t < TYPES; t++) begin
        shape_t s = type_shape(t);
        for (int bg = 0; bg < 6; bg++)
          for (int r = 0; r < 4; r++)
            for (int c = 0; c < (1 << s.col_bits); c++) begin
              word_t w = '0;
              for (int i = 0; i < s.width; i++) begin
                int line = pcol(t, i, c);
                bit value;
                case (bg)
                  1: value = r[0] ^ line[0];
                  2: value = r[0];
                  3: value = line[0];
                  4: value = cfg.user_bg_a[i];
                  5: value = cfg.user_bg_b[i];
                  default: value = 1'b0;
                endcase
                w[i] = value ^ inverted(t, r, line);
              end
              data[t][bg][r][c] = w;
            end
      end
    endfunction

    function word_t word_of(int mem_type, int background, bit polarity, int row, int col);
      word_t w = data[mem_type][background][row & 3][col];
      if (polarity) w ^= width_mask(type_shape(mem_type).width);
      return w;
    endfunction
  endclass

  // Search outcome word: hit in bit 0, multi-hit in bit 1, index in 9:2
  localparam int KEY_W = 32;
  localparam int OUTCOME_W = 10;
  localparam bit [OUTCOME_W-1:0] OUTCOME_ALL = 10'h3FF;
  localparam bit [OUTCOME_W-1:0] OUTCOME_MISS = 10'h003;

  typedef bit [OUTCOME_W-1:0] outcome_t;

  function automatic outcome_t outcome_word(bit hit, bit multi_hit, bit [7:0] index);
    return {index, multi_hit, hit};
  endfunction

  // Entry word of a search element's write: value, care and valid
  function automatic word_t entry_word(bit [KEY_W-1:0] value, bit [KEY_W-1:0] care);
    word_t w = '0;
    w[KEY_W-1:0] = value;
    w[2*KEY_W-1:KEY_W] = care;
    w[2*KEY_W] = 1'b1;
    return w;
  endfunction

  // What one operation shows at the pins. A search drives the key, and its
  // outcome is compared on the bits of outcome_mask.
  typedef struct {
    bit write;
    int unsigned addr;
    word_t wdata;
    word_t mask;
    word_t expected;
    bit search;
    bit [KEY_W-1:0] key;
    outcome_t outcome;
    outcome_t outcome_mask;
  } pin_expect_t;

  function automatic pin_expect_t pin_expect(data_table table_, run_config cfg, int mem_type,
                                             slot_t s);
    pin_expect_t x;
    shape_t sh = type_shape(mem_type);
    word_t all = width_mask(sh.width);
    word_t data = table_.word_of(mem_type, s.background, s.polarity, s.row, s.col);
    if (cfg.ecc && ecc_memory(mem_type)) data = ecc_encode_word(mem_type, data);
    x = '{default: 0};
    x.write = s.write;
    x.addr = phys_to_log(mem_type, s.bank, s.row, s.col);
    if (s.search) return search_expect(x, cfg, s, data[KEY_W-1:0]);
    x.mask = s.masked ? (cfg.user_mask & all) : all;
    x.wdata = data;
    x.expected = s.masked ? data ^ (~x.mask & all) : data;
    return x;
  endfunction

  // Search element operations on the entry at x.addr, with value word V
  function automatic pin_expect_t search_expect(pin_expect_t x, run_config cfg, slot_t s,
                                                bit [KEY_W-1:0] value);
    bit [KEY_W-1:0] mask = cfg.user_mask[KEY_W-1:0];
    int entry = x.addr;
    x.mask = width_mask(type_shape(TYPE_H).width);
    if (s.write) begin
      x.wdata = entry_word(value, s.masked ? mask : '1);
      x.expected = x.wdata;
      return x;
    end
    x.search = 1'b1;
    if (s.masked) begin
      x.key = value ^ (KEY_W'(1) << (entry % KEY_W));
      x.outcome = '0;
      x.outcome_mask = OUTCOME_MISS;
    end else begin
      x.key = s.dont_care ? value ^ ~mask : value;
      x.outcome = outcome_word(1'b1, s.later && entry != 255, 8'(entry));
      x.outcome_mask = OUTCOME_ALL;
    end
    return x;
  endfunction

  // Failing bits of a search: only the compared bits of the outcome
  function automatic word_t search_fail_bits(pin_expect_t x, outcome_t seen);
    return word_t'((seen ^ x.outcome) & x.outcome_mask);
  endfunction

  // Datalog, syndromes and repair
  typedef struct {
    longint unsigned test_cycle;
    int collar;
    int element;
    int operation;
    int repeat_index;
    int unsigned addr;
    int unsigned laddr;
    bit bitmap;
    int bank;
    int row;
    int col;
    word_t fail_bits;
    longint unsigned push_cycle;
  } datalog_record_t;

  typedef struct {
    int collar;
    int unsigned addr;
    bit [SYNDROME_READS-1:0] syndrome;
  } syndrome_t;

  localparam int SYNDROME_ENTRIES = 8;

  // Group 2 holds 17 records, from type H's L of 7
  function automatic int datalog_depth(int group);
    return group < 2 ? 18 : group == 2 ? 17 : 20;
  endfunction

  // The eight window words of a record, with the failing bits cut at the
  // group's widest word
  localparam int RECORD_W = 256;

  function automatic bit [RECORD_W-1:0] record_word(datalog_record_t r, int group);
    bit [RECORD_W-1:0] bits = '0;
    word_t fail = r.fail_bits & width_mask(group_width(group));
    bits[31:0] = r.test_cycle[31:0];
    bits[35:32] = r.collar[3:0];
    bits[40:36] = r.element;
    bits[43:41] = r.operation;
    bits[47:44] = r.repeat_index;
    bits[63:48] = r.addr;
    bits[65:64] = r.test_cycle[33:32];
    bits[66] = r.bitmap;
    bits[67] = r.collar[4];
    bits[96+:WORD_W] = fail;
    return bits;
  endfunction

  // Issue slot to push cycle
  function automatic int push_latency(int mem_type);
    return 5 + latency(mem_type);
  endfunction

  function automatic int unsigned bitmap_coordinate(int bank, int row, int col);
    return (bank << 13) | (row << 3) | col;
  endfunction

  function automatic int loggable_count(element_t e);
    int n = 0;
    if (!e.diagnosis) return 0;
    for (int k = 0; k < e.op_count; k++) if (e.ops[k][0] && e.ops[k][2]) n++;
    return n;
  endfunction

  function automatic longint unsigned saturate32(longint unsigned value);
    return value > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : value;
  endfunction

  // Diagnosis capture of one sequencer. It is fed in issue order with every
  // compared read of a logging run, each at its absolute issue cycle, and
  // with the cycles in which DLOG_POP writes took effect. Cycles here are
  // those of the issue register, so an operation reaches the pins one cycle
  // later.
  class capture_model;
    int group;
    int depth;
    cmb_ref_repair_pkg::repair_model repair;
    bit logging;
    bit drop;
    bit bitmap;
    bit resume;
    bit suppress;
    longint unsigned resume_cycle;
    int unsigned syn_low;
    int unsigned syn_high;

    // Credits
    int reserved;
    longint unsigned returns[$];
    longint unsigned pops[$];
    longint unsigned stalls;

    // Returns and pops are appended in time order and every query is later
    // than the one before, so the counts run forward and never rescan
    int returns_counted;
    int pops_counted;
    int kept_before;
    int pops_before;

    // Buffer
    datalog_record_t all[$];
    datalog_record_t kept[$];
    longint unsigned dropped;
    collar_mask_t drop_mask;
    bit dropping;
    bit overflow;
    bit model_error;
    string model_error_text;

    // Repair register loads of each collar at the last original logging run,
    // and DLOG_STATUS[12] of the current or last run
    int unsigned loads_seen[COLLARS_MAX];
    bit replay_changed;

    // Syndromes
    syndrome_t entries[$];
    bit syn_overflow;
    bit many_reads;
    bit late_fail;
    longint unsigned overflow_count;
    longint unsigned outside_count;

    function new(int group, cmb_ref_repair_pkg::repair_model repair);
      this.group = group;
      this.repair = repair;
      depth = datalog_depth(group);
      reset();
    endfunction

    function void reset();
      logging = 0;
      drop = 0;
      bitmap = 0;
      resume = 0;
      suppress = 0;
      resume_cycle = 0;
      syn_low = 0;
      syn_high = 'hFFFF;
      clear_run();
      pops.delete();
      track_repairs();
      replay_changed = 0;
    endfunction

    // Change tracking starts afresh
    function void track_repairs();
      for (int c = 0; c < COLLARS_MAX; c++) loads_seen[c] = repair.collar_loads(group, c);
    endfunction

    function bit repair_changed(int collar);
      return repair.collar_loads(group, collar) != loads_seen[collar];
    endfunction

    function void clear_run();
      reserved = 0;
      returns.delete();
      stalls = 0;
      returns_counted = 0;
      pops_counted = 0;
      kept_before = 0;
      pops_before = 0;
      all.delete();
      kept.delete();
      dropped = 0;
      drop_mask = '0;
      dropping = 0;
      overflow = 0;
      model_error = 0;
      model_error_text = "";
      entries.delete();
      syn_overflow = 0;
      many_reads = 0;
      late_fail = 0;
      overflow_count = 0;
      outside_count = 0;
    endfunction

    function void start_run(run_plan plan);
      clear_run();
      logging = plan.logging;
      bitmap = plan.cfg.bitmap;
      resume = resume_run(plan.cfg, plan.program_elements);

      // A resume run never stalls and drops as under the drop policy
      drop = plan.cfg.drop || resume;
      suppress = plan.cfg.suppress;
      resume_cycle = plan.cfg.resume_cycle & 34'h3_FFFF_FFFF;
      syn_low = plan.cfg.syn_range[15:0];
      syn_high = plan.cfg.syn_range[31:16];
      many_reads = logging && compare_read_count(plan.program_elements) > SYNDROME_READS;

      // Every start clears DLOG_STATUS[12]. A run that does not log keeps the
      // tracking, so a later resume still sees a load made before it.
      replay_changed = resume && repair_changed(plan.cfg.resume_collar);
      if (logging && !resume) track_repairs();
    endfunction

    function void start_pass();
      dropping = 0;
    endfunction

    // Pops are kept in the order they took effect
    function void add_pop(longint unsigned cycle);
      pops.push_back(cycle);
    endfunction

    // Credit count C(i - 1): reservations up to i - 1, returns and pops up
    // to i - 2
    function int credits_before(longint unsigned i);
      while (returns_counted < returns.size() && returns[returns_counted] + 2 <= i) returns_counted++;
      while (pops_counted < pops.size() && pops[pops_counted] + 2 <= i) pops_counted++;
      return depth - reserved + returns_counted + pops_counted;
    endfunction

    // Earliest issue cycle at or after nominal for a group of n loggable
    // operations. The group may enter the issue register in cycle i only if
    // C(i - 1) >= n. Returns 0 when no return or pop can ever free enough.
    // The drop policy never waits.
    function longint unsigned group_issue(longint unsigned nominal, int n);
      longint unsigned last_event = nominal;
      if (drop) return nominal;
      if (returns.size() != 0 && returns[$] + 2 > last_event) last_event = returns[$] + 2;
      if (pops.size() != 0 && pops[$] + 2 > last_event) last_event = pops[$] + 2;
      for (longint unsigned i = nominal; i <= last_event; i++)
        if (credits_before(i) >= n) begin
          stalls += i - nominal;
          reserved += n;
          return i;
        end
      return 0;
    endfunction

    // Occupancy at the start of cycle t, so a pop in cycle t does not count
    function int occupancy_before(longint unsigned t);
      while (kept_before < kept.size() && kept[kept_before].push_cycle < t) kept_before++;
      while (pops_before < pops.size() && pops[pops_before] < t) pops_before++;
      return kept_before - pops_before;
    endfunction

    function void error(string text);
      if (model_error) return;
      model_error = 1;
      model_error_text = text;
    endfunction

    // One compared read, in issue order
    function void read_result(slot_t s, int mem_type, int collar, longint unsigned issue,
                              longint unsigned test_cycle, int unsigned laddr, word_t bits);
      bit loggable = logging && s.diagnosis && s.compare;
      bit failing = bits != 0;
      bit suppressed = resume && suppress && test_cycle <= resume_cycle;
      longint unsigned push = issue + push_latency(mem_type);
      if (!logging || !s.compare) return;

      if (failing) syndrome(collar, laddr, s.read_number);
      if (!loggable) return;
      if (!failing || suppressed) begin
        returns.push_back(push - 1);
        if (!failing) return;
      end

      begin
        datalog_record_t r;
        r.test_cycle = test_cycle;
        r.collar = collar;
        r.element = s.element;
        r.operation = s.operation;
        r.repeat_index = s.repeat_index;
        r.laddr = laddr;
        r.bitmap = bitmap;
        r.addr = bitmap ? bitmap_coordinate(s.bank, s.row, s.col) : laddr;
        r.bank = s.bank;
        r.row = s.row;
        r.col = s.col;
        r.fail_bits = bits;
        r.push_cycle = push;
        all.push_back(r);
        if (suppressed) return;
        if (drop && (dropping || occupancy_before(push) >= depth)) begin
          dropping = 1;
          overflow = 1;
          dropped++;
          drop_mask[collar] = 1'b1;
          return;
        end
        if (!drop && occupancy_before(push) >= depth)
          error($sformatf("push at cycle %0d found the buffer full under the stall policy", push));
        kept.push_back(r);
      end
    endfunction

    function void syndrome(int collar, int unsigned laddr, int read_number);
      if (read_number < 0) return;
      if (read_number >= SYNDROME_READS) begin
        late_fail = 1;
        return;
      end
      if (laddr < syn_low || laddr > syn_high) begin
        outside_count++;
        return;
      end
      foreach (entries[k])
        if (entries[k].collar == collar && entries[k].addr == laddr) begin
          entries[k].syndrome[read_number] = 1'b1;
          return;
        end
      if (entries.size() == SYNDROME_ENTRIES) begin
        syn_overflow = 1;
        overflow_count++;
        return;
      end
      begin
        syndrome_t entry;
        entry.collar = collar;
        entry.addr = laddr;
        entry.syndrome = '0;
        entry.syndrome[read_number] = 1'b1;
        entries.push_back(entry);
      end
    endfunction

    // Registers
    function bit [31:0] status_word(int held);
      bit [31:0] w = '0;
      w[4:0] = held;
      w[8] = held == 0;
      w[9] = held == depth;
      w[10] = overflow;
      w[11] = bitmap;
      w[12] = replay_changed;
      return w;
    endfunction

    function bit [31:0] syn_status_word();
      bit [31:0] w = '0;
      w[3:0] = entries.size();
      w[8] = syn_overflow;
      w[9] = many_reads;
      w[10] = late_fail;
      return w;
    endfunction

    function bit [31:0] syn_key_word(int k);
      if (k >= entries.size()) return '0;
      return {1'b1, 10'b0, 5'(entries[k].collar), 16'(entries[k].addr)};
    endfunction

    function bit [63:0] syn_word(int k);
      if (k >= entries.size()) return '0;
      return entries[k].syndrome;
    endfunction
  endclass

  // Collar registers
  class collar_model;
    int mem_type;
    int width;
    bit done;
    bit passed;
    bit fail;
    bit invalid;
    int element;
    int operation;
    int repeat_index;
    bit fail_valid;
    int fail_element;
    int fail_operation;
    bit skipped;
    bit [31:0] element_fail;
    bit diag_valid;
    int diag_element;
    int diag_operation;
    int diag_repeat;
    int unsigned diag_addr;
    int diag_low_bit;
    int diag_bit_count;
    bit [31:0] signature;
    bit [31:0] prediction;
    bit signature_fail;
    bit altered;
    bit corrected;
    // Base word of the current address in a transparent test pass
    word_t base;

    // ECC runs. The last compared read leaves its fail lines here.
    bit ecc_run;
    bit last_fail_flag;
    bit last_uncorrectable;

    // ECC register
    int unsigned ecc_corrected;
    int unsigned ecc_failing;
    bit ecc_valid;
    int ecc_slice;
    bit [7:0] ecc_syndrome;
    int ecc_class;
    bit ecc_latent;
    int unsigned ecc_addr;

    function new(int mem_type);
      this.mem_type = mem_type;
      width = type_shape(mem_type).width;
      reset();
    endfunction

    function void clear();
      done = 0;
      passed = 0;
      fail = 0;
      invalid = 0;
      element = 0;
      operation = 0;
      repeat_index = 0;
      fail_valid = 0;
      fail_element = 0;
      fail_operation = 0;
      skipped = 0;
      element_fail = '0;
      diag_valid = 0;
      diag_element = 0;
      diag_operation = 0;
      diag_repeat = 0;
      diag_addr = 0;
      diag_low_bit = 0;
      diag_bit_count = 0;
      signature_fail = 0;
      altered = 0;
      corrected = 0;
    endfunction

    function void reset();
      clear();
      signature = '0;
      prediction = '0;
      base = '0;
      ecc_run = 0;
      last_fail_flag = 0;
      last_uncorrectable = 0;
      ecc_clear();
    endfunction

    // A ring write to the register, rst_n, or the start of an ECC run
    function void ecc_clear();
      ecc_corrected = 0;
      ecc_failing = 0;
      ecc_valid = 0;
      ecc_slice = 0;
      ecc_syndrome = '0;
      ecc_class = 0;
      ecc_latent = 0;
      ecc_addr = 0;
    endfunction

    function void ecc_event(ecc_grade_t g, int unsigned laddr, bit latent);
      if (!ecc_memory(mem_type) || g.read_class == ECC_CLEAN) return;
      if (g.read_class == ECC_CORRECTED && ecc_corrected < 'hFFFF) ecc_corrected++;
      if (g.read_class == ECC_FAILING && ecc_failing < 'hFFFF) ecc_failing++;
      if (ecc_valid) return;
      ecc_valid = 1;
      ecc_slice = g.slice;
      ecc_syndrome = g.syndrome;
      ecc_class = g.read_class;
      ecc_latent = latent;
      ecc_addr = laddr;
    endfunction

    // A graded first read: the base is the word as found
    function void grade_contents(int unsigned laddr);
      ecc_event(ecc_grade_word(mem_type, base), laddr, 1'b1);
    endfunction

    function void start_transparent();
      signature = '0;
      prediction = '0;
    endfunction

    function void set_invalid();
      done = 1;
      invalid = 1;
      skipped = 1;
    endfunction

    function void receive(slot_t s, bit transparent = 0);
      element = s.element;
      operation = s.operation;
      repeat_index = s.repeat_index;
      if (transparent && s.write) altered = 1;
    endfunction

    function void feed(word_t data);
      signature = signature_step(signature, data, width);
    endfunction

    // An ordinary compared read feeds the signature and compares
    function word_t compare(slot_t s, int unsigned laddr, word_t expected, word_t rdata);
      feed(rdata);
      return check_read(s, laddr, expected, rdata);
    endfunction

    // Transparent data: the base at the operation's polarity
    function void take_base(bit polarity, word_t rdata);
      base = (rdata ^ (polarity ? width_mask(width) : '0)) & width_mask(width);
    endfunction

    function word_t base_word(bit polarity);
      return (base ^ (polarity ? width_mask(width) : '0)) & width_mask(width);
    endfunction

    // Prediction pass end
    function void end_prediction();
      prediction = signature;
      signature = '0;
    endfunction

    // Returns 1 when the check fails
    function bit signature_check();
      if (signature == prediction) return 0;
      fail = 1;
      signature_fail = 1;
      return 1;
    endfunction

    // Returns the failing bits of a compared read, without the signature.
    // EXEC_STATUS and DIAGNOSIS follow fail_flag, the outcome follows
    // fail_uncorrectable.
    function word_t check_read(slot_t s, int unsigned laddr, word_t expected, word_t rdata);
      word_t diff = '0;
      for (int i = 0; i < width; i++) if (rdata[i] !== expected[i]) diff[i] = 1'b1;
      return check_bits(s, laddr, diff);
    endfunction

    // A compared search: the outcome word as returned enters the signature
    // zero-extended to the entry width
    function word_t check_search(slot_t s, int unsigned laddr, pin_expect_t x, outcome_t seen);
      feed(word_t'(seen));
      return check_bits(s, laddr, search_fail_bits(x, seen));
    endfunction

    function word_t check_bits(slot_t s, int unsigned laddr, word_t diff);
      word_t all = width_mask(width);
      int count = 0;
      int low = -1;
      ecc_grade_t g;
      for (int i = 0; i < width; i++)
        if (diff[i]) begin
          count++;
          if (low < 0) low = i;
        end
      last_fail_flag = count != 0;
      last_uncorrectable = last_fail_flag;
      if (count == 0) return diff;
      if (ecc_run) begin
        g = ecc_grade_error(mem_type, diff);
        last_uncorrectable = g.read_class == ECC_FAILING;
        ecc_event(g, laddr, 1'b0);
      end
      if (last_uncorrectable) fail = 1;
      else corrected = 1;
      element_fail[s.element] = 1'b1;
      if (!fail_valid) begin
        fail_valid = 1;
        fail_element = s.element;
        fail_operation = s.operation;
        diag_valid = 1;
        diag_element = s.element;
        diag_operation = s.operation;
        diag_repeat = s.repeat_index;
        diag_addr = laddr;
        diag_low_bit = low;
        diag_bit_count = count;
      end
      return diff & all;
    endfunction

    function void end_pass();
      done = 1;
      passed = !fail;
      altered = 0;
    endfunction

    // The repair field comes from the repair model
    function bit [15:0] status_word(int repair_field);
      return {6'b0, corrected, altered, signature_fail, 1'b0, 2'(repair_field), invalid, fail, passed,
              done};
    endfunction

    // Ring register 7, 0 in collars without codewords
    function bit [63:0] ecc_word();
      bit [63:0] w = '0;
      if (!ecc_memory(mem_type)) return w;
      w[15:0] = ecc_corrected;
      w[31:16] = ecc_failing;
      w[32] = ecc_valid;
      w[33] = ecc_slice;
      w[41:34] = ecc_syndrome;
      w[43:42] = ecc_class;
      w[44] = ecc_latent;
      w[60:45] = ecc_addr;
      return w;
    endfunction

    function bit [63:0] exec_word();
      bit [63:0] w = '0;
      w[4:0] = element;
      w[7:5] = operation;
      w[11:8] = repeat_index;
      w[16:12] = fail_element;
      w[19:17] = fail_operation;
      w[20] = fail_valid;
      w[21] = skipped;
      w[53:22] = element_fail;
      return w;
    endfunction

    function bit [63:0] diag_word();
      bit [63:0] w = '0;
      w[0] = diag_valid;
      w[5:1] = diag_element;
      w[8:6] = diag_operation;
      w[12:9] = diag_repeat;
      w[28:13] = diag_addr;
      w[36:29] = diag_low_bit;
      w[44:37] = diag_bit_count;
      return w;
    endfunction

    function bit [63:0] resource_word(bit [41:0] repair);
      shape_t s = type_shape(mem_type);
      bit [63:0] w = '0;
      w[2:0] = mem_type;
      w[3] = s.two_port;
      w[4] = s.bit_mask;
      w[5] = s.repairable;
      w[7:6] = s.bank_bits;
      w[11:8] = s.row_bits;
      w[13:12] = s.col_bits;
      if (s.repairable) w[57:16] = repair;
      return w;
    endfunction
  endclass

  // Sequencer and its collars
  class group_model;
    int group;
    collar_model collars[COLLARS_MAX];
    bit busy;
    bit done;
    bit fail;
    bit aborted;
    bit invalid;
    bit truncated;
    bit corrected;
    int last_collar;
    int last_type;
    collar_mask_t done_map;
    collar_mask_t fail_map;
    collar_mask_t invalid_map;
    longint unsigned cycle_count;
    bit [31:0] summary = 32'h0001_0500;
    capture_model capture;
    cmb_ref_repair_pkg::repair_model repair;

    function new(int group, cmb_ref_repair_pkg::repair_model repair);
      this.group = group;
      this.repair = repair;
      for (int c = 0; c < COLLARS_MAX; c++) collars[c] = new(collar_type(group, c));
      capture = new(group, repair);
      reset();
    endfunction

    function void reset();
      for (int c = 0; c < COLLARS_MAX; c++) collars[c].reset();
      busy = 0;
      done = 0;
      fail = 0;
      aborted = 0;
      invalid = 0;
      corrected = 0;
      last_collar = 0;
      last_type = 0;
      done_map = '0;
      fail_map = '0;
      invalid_map = '0;
      cycle_count = 0;
      capture.reset();
    endfunction

    function void start_run(run_plan plan);
      done = 0;
      fail = 0;
      aborted = 0;
      corrected = 0;
      done_map = '0;
      fail_map = '0;
      invalid_map = plan.invalid_map;
      invalid = plan.invalid_map != 0;
      truncated = compare_read_count(plan.program_elements) > SYNDROME_READS;
      summary = prog_summary(plan.program_elements, plan.cfg.program_select);
      capture.start_run(plan);
      // A resume run enables only its own collar, whatever COLLAR_EN holds
      for (int c = 0; c < COLLARS_MAX; c++) begin
        if (!plan.valid_map[c] && !plan.invalid_map[c]) continue;
        collars[c].clear();
        collars[c].ecc_run = plan.ecc;
        if (plan.transparent) collars[c].start_transparent();
        if (plan.ecc) collars[c].ecc_clear();
        if (plan.invalid_map[c]) begin
          collars[c].set_invalid();
          done_map[c] = 1'b1;
        end
      end
      busy = 1;
    endfunction

    // A compared read of one collar. The datalog and syndromes are fed
    // separately, because they need the issue cycle.
    function void observe_read(int collar, slot_t s, longint unsigned test_cycle,
                               int unsigned laddr, word_t expected, word_t rdata);
      word_t bits = collars[collar].compare(s, laddr, expected, rdata);
      read_outcome(collar, bits);
    endfunction

    // A compared search of a TCAM collar, with the outcome it returned
    function word_t observe_search(int collar, slot_t s, pin_expect_t x, outcome_t seen);
      word_t bits = collars[collar].check_search(s, x.addr, x, seen);
      read_outcome(collar, bits);
      return bits;
    endfunction

    function void read_outcome(int collar, word_t bits);
      if (bits == 0) return;
      if (!collars[collar].last_uncorrectable) begin
        corrected = 1;
        return;
      end
      fail_map[collar] = 1'b1;
      fail = 1;
    endfunction

    // Reads of a transparent run. The prediction pass feeds the word at the
    // read's polarity; the test pass feeds the word as read, takes the base
    // at a first read and compares the other compare-enabled reads.
    function void observe_prediction_read(int collar, slot_t s, word_t rdata);
      collars[collar].feed(rdata ^ (s.polarity ? width_mask(collars[collar].width) : '0));
      if (s.first) collars[collar].take_base(s.polarity, rdata);
    endfunction

    function void observe_test_read(int collar, slot_t s, int unsigned laddr, word_t rdata);
      word_t bits;
      collars[collar].feed(rdata);
      if (s.first) collars[collar].take_base(s.polarity, rdata);
      if (s.grade) collars[collar].grade_contents(laddr);
      if (!s.compare) return;
      bits = collars[collar].check_read(s, laddr, collars[collar].base_word(s.polarity), rdata);
      read_outcome(collar, bits);
    endfunction

    function void signature_check(int collar);
      if (!collars[collar].signature_check()) return;
      fail_map[collar] = 1'b1;
      fail = 1;
    endfunction

    // The prediction pass's end sets no done
    function void end_pass(pass_t p);
      for (int c = 0; c < COLLARS_MAX; c++)
        if (p.active[c]) begin
          if (p.predict) begin
            collars[c].end_prediction();
            continue;
          end
          collars[c].end_pass();
          done_map[c] = 1'b1;
        end
      last_collar = p.collar < 0 ? last_collar : p.collar;
      last_type = p.mem_type;
      cycle_count = p.slot_count;
    endfunction

    function void end_run();
      busy = 0;
      done = 1;
    endfunction

    // Contents that a run leaves in one collar's memory when the memory is
    // fault-free, from the contents it found, by logical address. Writes issued
    // in cycle stop_issue or later (cycles of the plan's schedule) are left
    // out, as after an abort in stop_issue - 1.
    function void predict_contents(run_plan plan, int collar, word_t found[],
                                   output word_t contents[], input longint unsigned stop_issue = '1);
      int mem_type = collar_type(plan.cfg.group, collar);
      word_t all = width_mask(type_shape(mem_type).width);
      word_t base = '0;
      data_table table_ = new();
      table_.build(plan.cfg);
      contents = found;
      foreach (plan.passes[p]) begin
        longint unsigned issue = plan.passes[p].begin_cycle + 3;
        if (!plan.passes[p].active[collar] || plan.passes[p].predict) continue;
        foreach (plan.passes[p].slots[k]) begin
          slot_t s = plan.passes[p].slots[k];
          int unsigned addr;
          word_t flip;
          if (s.pause) begin
            issue += s.count;
            continue;
          end
          addr = phys_to_log(mem_type, s.bank, s.row, s.col);
          flip = s.polarity ? all : '0;
          if (plan.passes[p].transparent) begin
            if (s.first) base = (contents[addr] ^ flip) & all;
            else if (s.write && issue < stop_issue) contents[addr] = base ^ flip;
          end else if (s.write && issue < stop_issue) begin
            pin_expect_t x = pin_expect(table_, plan.cfg, mem_type, s);
            contents[addr] = ((contents[addr] & ~x.mask) | (x.wdata & x.mask)) & all;
          end
          issue++;
        end
      end
    endfunction

    function bit [15:0] collar_status(int collar);
      return collars[collar].status_word(repair.collar_field(group, collar));
    endfunction

    function bit [31:0] seq_status();
      bit [31:0] w = '0;
      w[0] = busy;
      w[1] = done;
      w[2] = fail;
      w[3] = aborted;
      w[4] = invalid;
      w[5] = truncated;
      w[6] = capture.overflow;
      w[7] = capture.syn_overflow;
      w[9] = corrected;
      w[19:16] = last_collar[3:0];
      w[22:20] = last_type;
      w[23] = last_collar[4];
      return w;
    endfunction
  endclass

  // Collar ring: register lengths and the two scans of one access
  function automatic int ring_register_bits(int register);
    case (register)
      1: return 16;
      4, 6: return 32;
      2, 3, 5, 7: return 64;
      default: return 1;
    endcase
  endfunction

  function automatic int ring_select_scan_bits(int collars);
    return 2 * collars;
  endfunction

  function automatic int ring_data_scan_bits(int collars, int register);
    return collars + ring_register_bits(register) + collars - 1;
  endfunction

  // RING_CTRL of a start, with bit 4 of the collar in collar_high
  function automatic bit [31:0] ring_ctrl_word(int collar, int register, bit write);
    bit [31:0] w = '0;
    w[3:0] = collar[3:0];
    w[6:4] = register;
    w[7] = collar[4];
    w[8] = write;
    w[9] = 1'b1;
    return w;
  endfunction

  // Scheduler summary of a run of sequencers only
  function automatic bit [31:0] sched_status(bit [4:0] requested, bit [4:0] failed);
    bit [31:0] w = '0;
    w[1] = 1'b1;
    w[2] = failed != 0;
    w[12:8] = requested;
    w[20:16] = failed & requested;
    return w;
  endfunction

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
