// Program, schedule, collar, ring and credit models of the sequencer testbench
class tb_seq_model #(
    int GROUP = 0,
    int COLLARS = 16
);

  localparam int W = cmb_group_width(GROUP);
  localparam int MAX_LATENCY = cmb_group_max_latency(GROUP);
  localparam int LOG_DEPTH = 5 + MAX_LATENCY + 8 + 2;
  localparam int FAIL_RATE = 2048;
  localparam int REG_TIMEOUT = 4;
  localparam int ROW_COLLARS = cmb_group_collars(GROUP);
  typedef logic [CMB_COLLARS_MAX-1:0] collars_t;
  localparam collars_t COLLAR_MASK = collars_t'((64'd1 << COLLARS) - 1);

  // Sequencer window offsets
  localparam logic [11:0] SEQ_STATUS = 12'h000;
  localparam logic [11:0] RUN_CFG = 12'h004;
  localparam logic [11:0] COLLAR_EN = 12'h008;
  localparam logic [11:0] PROG_LENGTH = 12'h00C;
  localparam logic [11:0] DONE_MAP = 12'h010;
  localparam logic [11:0] FAIL_MAP = 12'h014;
  localparam logic [11:0] INVALID_MAP = 12'h018;
  localparam logic [11:0] CYCLE_LO = 12'h020;
  localparam logic [11:0] CYCLE_HI = 12'h024;
  localparam logic [11:0] PROG_SUMMARY = 12'h028;
  localparam logic [11:0] PAUSE0 = 12'h040;
  localparam logic [11:0] RING_CTRL = 12'h080;
  localparam logic [11:0] RING_DATA_LO = 12'h084;
  localparam logic [11:0] RING_DATA_HI = 12'h088;
  localparam logic [11:0] USER_BG_A = 12'h100;
  localparam logic [11:0] USER_BG_B = 12'h120;
  localparam logic [11:0] USER_MASK = 12'h140;
  localparam logic [11:0] ELEM_BASE = 12'h400;

  // Set by the testbench top before run
  virtual tb_seq_if #(.W(W)) vif;


  // Errors
  int checks = 0;
  int errors = 0;

  function automatic void fail_check(string what);
    errors++;
    if (errors <= 20) $display("ERROR group %0d at %0t: %s", GROUP, $time, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail_check(what);
  endfunction

  // The same count for a check made every cycle, whose caller formats its
  // message only when it failed
  function automatic bit failed(bit ok);
    checks++;
    return !ok;
  endfunction

  localparam int TYPE_H = 7;

  // Memory shapes from the specification's inventory
  function automatic int type_of(int collar);
    return cmb_collar_type(GROUP, collar);
  endfunction

  function automatic int banks_of(int t);
    return 1 << cmb_type_bank_bits(t);
  endfunction

  function automatic int rows_of(int t);
    return 1 << cmb_type_row_bits(t);
  endfunction

  function automatic int cols_of(int t);
    return 1 << cmb_type_col_bits(t);
  endfunction

  function automatic int latency_of(int t);
    return cmb_type_in_stages(t) + cmb_type_out_stages(t);
  endfunction

  function automatic int log2i(int value);
    int bits = 0;
    while ((1 << bits) < value) bits++;
    return bits;
  endfunction

  // Configuration mirror
  int program_select;
  bit sequential;
  bit transparent;
  bit ecc;
  logic [4:0] run_options;
  int collar_enable;
  int resume_collar;
  int user_length;
  int pause[3];
  logic [25:0] user_cfg[32];
  logic [31:0] user_ops[32];

  // Selected program, loaded before each use
  logic [25:0] prog_cfg[32];
  logic [31:0] prog_ops[32];
  int prog_length;

  function automatic void load_program();
    logic [25:0] march_cfg[6] = '{
        24'h000001,
        24'h000002,
        24'h000002,
        24'h000012,
        24'h000012,
        24'h000001
    };
    logic [31:0] march_ops[6] = '{32'h0, 32'h25, 32'h07, 32'h25, 32'h07, 32'h05};
    logic [25:0] diagnosis_cfg[10] = '{
        24'h800001,
        24'h800004,
        24'h800004,
        24'h800013,
        24'h800013,
        24'h820000,
        24'h800002,
        24'h800001,
        24'h820000,
        24'h800002
    };
    logic [31:0] diagnosis_ops[10] = '{
        32'h0,
        32'h7255,
        32'h5077,
        32'h0725,
        32'h0507,
        32'h0,
        32'h55,
        32'h02,
        32'h0,
        32'h77
    };
    // TCAM sequence, element by element from the specification's table
    logic [25:0] tcam_cfg[16] = '{
        26'h000_0001,
        26'h000_0002,
        26'h000_0002,
        26'h000_0012,
        26'h000_0012,
        26'h000_0001,
        26'h100_0001,
        26'h300_0012,
        26'h300_0002,
        26'h100_0001,
        26'h300_0002,
        26'h100_0001,
        26'h300_0012,
        26'h300_0012,
        26'h300_0002,
        26'h100_0013
    };
    logic [31:0] tcam_ops[16] = '{
        32'h00,
        32'h25,
        32'h07,
        32'h25,
        32'h07,
        32'h05,
        32'h0D,
        32'h7A,
        32'h07,
        32'h0D,
        32'h25,
        32'h0F,
        32'h50,
        32'h72,
        32'h07,
        32'h72
    };
    for (int e = 0; e < 32; e++) begin
      prog_cfg[e] = 0;
      prog_ops[e] = 0;
      if (program_select == 0 && e < 6) begin
        prog_cfg[e] = march_cfg[e];
        prog_ops[e] = march_ops[e];
      end else if (program_select == 1 && e < 10) begin
        prog_cfg[e] = diagnosis_cfg[e];
        prog_ops[e] = diagnosis_ops[e];
      end else if (program_select == 2) begin
        prog_cfg[e] = user_cfg[e];
        prog_ops[e] = user_ops[e];
      end else if (program_select == 3 && e < 16) begin
        prog_cfg[e] = tcam_cfg[e];
        prog_ops[e] = tcam_ops[e];
      end
    end
    prog_length = program_select == 0 ? 6 : program_select == 1 ? 10 : program_select == 3 ? 16
        : user_length;
  endfunction

  // Operation kinds of a search element
  function automatic bit is_search_element(logic [25:0] cfg);
    return cfg[24] && cfg[3:0] != 0;
  endfunction

  function automatic bit is_hit_search(logic [3:0] nibble);
    return nibble[0] && !nibble[3];
  endfunction

  // Rules 8 and 9 for one search element, given the array polarity before it
  function automatic bit search_element_ok(logic [25:0] cfg, logic [31:0] ops, bit array);
    int op_count = cfg[3:0];
    int first_write = -1;
    int last_hit = -1;
    bit hits = 0;
    bit up_form;
    bit down_form;
    if (cfg[15:13] == 1 || cfg[15:13] == 2) return 0;
    for (int j = 0; j < op_count; j++) begin
      if (!ops[4*j] && first_write < 0) first_write = j;
      if (is_hit_search(ops[4*j+:4])) begin
        hits = 1;
        last_hit = j;
      end
    end
    if (!hits) return 1;
    if (cfg[8:7] != 0 || cfg[22:19] != 0) return 0;

    // Up: hit searches at A ahead of every write, writes at ~A
    up_form = !cfg[4] && first_write >= 0;
    for (int j = 0; j < op_count; j++) begin
      bit value = cfg[16] ^ ops[4*j+1];
      if (is_hit_search(ops[4*j+:4]) && (j > first_write || value != array)) up_form = 0;
      if (!ops[4*j] && value == array) up_form = 0;
    end

    // Down: a write first, hit searches and the writes ahead of the last one
    // at ~A
    down_form = cfg[4] && !ops[0];
    for (int j = 0; j < op_count; j++) begin
      bit value = cfg[16] ^ ops[4*j+1];
      if (is_hit_search(ops[4*j+:4]) && value == array) down_form = 0;
      if (!ops[4*j] && j < last_hit && value == array) down_form = 0;
    end
    return up_form || down_form;
  endfunction

  // Every search element against the array polarity, in program order
  function automatic bit search_ok();
    bit array = 0;
    load_program();
    for (int e = 0; e < prog_length; e++) begin
      logic [25:0] cfg = prog_cfg[e];
      logic [31:0] ops = prog_ops[e];
      if (is_search_element(cfg) && !search_element_ok(cfg, ops, array)) return 0;
      for (int j = 0; j < cfg[3:0]; j++) if (!ops[4*j]) array = cfg[16] ^ ops[4*j+1];
    end
    return 1;
  endfunction

  // Validity rules, from the program and the collar's shape. An ECC run
  // needs codewords (types A, B and D) and no masked operation in an
  // ordinary element. Search elements need type H, and their forms there.
  function automatic bit collar_valid(int collar);
    int t = type_of(collar);
    logic [19:0] summary = program_summary();
    if (transparent && !transparent_ok()) return 0;
    if (ecc && !(t == 0 || t == 1 || t == 3)) return 0;
    if (ecc && summary[2]) return 0;
    if (summary[17] && t != TYPE_H) return 0;
    if (t == TYPE_H && summary[17] && !summary[19]) return 0;
    load_program();
    for (int e = 0; e < prog_length; e++) begin
      logic [25:0] cfg = prog_cfg[e];
      logic [31:0] ops = prog_ops[e];
      int op_count = cfg[3:0];
      int order = cfg[6:5];
      int fast_size;
      if (op_count == 0) continue;
      if (order == 1 && cols_of(t) == 1) return 0;
      if (order == 2 && banks_of(t) == 1) return 0;
      fast_size = order == 0 ? rows_of(t) : order == 1 ? cols_of(t) : banks_of(t);
      if (cfg[8:7] == 2 && int'(cfg[12:9]) >= log2i(fast_size)) return 0;
      for (int j = 0; j < op_count; j++) begin
        if (ops[4*j+3] && !cfg[24] && !cmb_type_bit_mask(t)) return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit program_has_diagnosis();
    load_program();
    for (int e = 0; e < prog_length; e++) if (prog_cfg[e][23]) return 1;
    return 0;
  endfunction

  // Polarity rules of a transparent run, walked in program order
  function automatic bit transparent_ok();
    bit polarity = 0;
    load_program();
    if (program_select == 1) return 0;
    for (int e = 0; e < prog_length; e++) begin
      logic [25:0] cfg = prog_cfg[e];
      logic [31:0] ops = prog_ops[e];
      bit entry;
      if (program_select == 0 && e == 0) continue;
      if (cfg[23]) return 0;
      if (cfg[3:0] == 0) continue;
      if (cfg[24]) return 0;
      if (!ops[0]) return 0;
      entry = polarity;
      for (int j = 0; j < cfg[3:0]; j++) begin
        bit value = cfg[16] ^ ops[4*j+1];
        if (ops[4*j+3]) return 0;
        if (ops[4*j]) begin
          if (value != polarity) return 0;
        end else begin
          polarity = value;
        end
      end
      if (cfg[22:19] != 0 && polarity != entry) return 0;
    end
    return polarity == 0;
  endfunction

  function automatic logic [19:0] program_summary();
    logic [19:0] summary = 0;
    int reads = 0;
    load_program();
    for (int e = 0; e < prog_length; e++) begin
      logic [25:0] cfg = prog_cfg[e];
      logic [31:0] ops = prog_ops[e];
      if (cfg[23]) summary[3] = 1;
      if (cfg[3:0] == 0) continue;
      if (cfg[24]) summary[17] = 1;
      if (cfg[6:5] == 1) summary[0] = 1;
      if (cfg[6:5] == 2) summary[1] = 1;
      if (cfg[8:7] == 2 && cfg[12:9] > summary[7:4]) summary[7:4] = cfg[12:9];
      for (int j = 0; j < cfg[3:0]; j++) begin
        if (ops[4*j+3] && !cfg[24]) summary[2] = 1;
        if (ops[4*j+3] && cfg[24]) summary[18] = 1;
        if (ops[4*j] && ops[4*j+2]) reads++;
      end
    end
    summary[15:8] = reads > 255 ? 255 : reads;
    summary[16] = transparent_ok();
    // Read as 0 without a search element, so March C- keeps its summary
    summary[19] = summary[17] && search_ok();
    return summary;
  endfunction

  function automatic int program_reads();
    logic [19:0] summary = program_summary();
    return summary[15:8];
  endfunction

  // Address sequence of the specification
  function automatic void coordinate(input int t, input logic [25:0] cfg, input int slot,
                                     output int bank, output int row, output int col);
    int banks = banks_of(t);
    int rows = rows_of(t);
    int cols = cols_of(t);
    int n = banks * rows * cols;
    int order = cfg[6:5];
    int mode = cfg[8:7];
    int stride = cfg[12:9];
    int j = cfg[4] ? n - 1 - slot : slot;
    int x;
    int fast_size;
    int middle_size;
    int fast;
    int middle;
    int slow;
    if (mode == 1) x = j % 2 == 0 ? j / 2 : n - 1 - (j - 1) / 2;
    else x = j;
    fast_size = order == 0 ? rows : order == 1 ? cols : banks;
    middle_size = order == 0 ? cols : rows;
    fast = x % fast_size;
    middle = (x / fast_size) % middle_size;
    slow = x / (fast_size * middle_size);
    if (mode == 2 && stride > 0) begin
      int bits = log2i(fast_size);
      fast = ((fast << stride) | (fast >> (bits - stride))) & (fast_size - 1);
    end
    case (order)
      0: begin
        row  = fast;
        col  = middle;
        bank = slow;
      end
      1: begin
        col  = fast;
        row  = middle;
        bank = slow;
      end
      default: begin
        bank = fast;
        row  = middle;
        col  = slow;
      end
    endcase
  endfunction

  // Expected slots of a pass
  typedef struct packed {
    logic is_op;
    logic [4:0] element;
    logic [2:0] operation;
    logic [3:0] repeat_index;
    logic [1:0] bank;
    logic [9:0] row;
    logic [2:0] col;
    logic write;
    logic compare;
    logic masked;
    logic [2:0] background;
    logic polarity;
    logic loggable;
    logic [3:0] need;
    logic first;
    logic grade;
    logic sigcheck;
    logic search;
    logic dont_care;
    logic later;
  } slot_t;

  typedef enum int {
    PASS_ORDINARY,
    PASS_PREDICT,
    PASS_TEST
  } pass_kind_t;

  typedef struct {
    int mem_type;
    int collar;
    pass_kind_t kind;
    collars_t active;
    int first;
    int count;
  } pass_t;

  // Slots of every pass of the run, back to back. The graded element of an
  // ECC test pass is the first in program order with a read.
  slot_t slots[$];
  int grade_element;
  pass_t passes[$];
  collars_t expected_test;
  collars_t expected_invalid;

  // A transparent run makes each pass twice. The prediction pass keeps the
  // reads only, uncompared. The test pass leaves D - j empty slots before the
  // first write j of every address (D = 3 + I + O) and ends on a signature
  // check slot.
  function automatic void add_pass(int mem_type, int collar, collars_t active,
                                   pass_kind_t kind = PASS_ORDINARY);
    pass_t pass;
    int t = mem_type;
    int n = banks_of(t) * rows_of(t) * cols_of(t);
    int base_delay = 3 + latency_of(t);
    pass.mem_type = mem_type;
    pass.collar = collar;
    pass.kind = kind;
    pass.active = active;
    pass.first = slots.size();
    grade_element = -1;
    for (int e = 0; e < prog_length && grade_element < 0; e++) begin
      if (kind != PASS_ORDINARY && program_select == 0 && e == 0) continue;
      for (int j = 0; j < int'(prog_cfg[e][3:0]); j++) if (prog_ops[e][4*j]) grade_element = e;
    end
    for (int e = 0; e < prog_length; e++) begin
      logic [25:0] cfg = prog_cfg[e];
      logic [31:0] ops = prog_ops[e];
      int op_count = cfg[3:0];
      int pause_count = cfg[18:17] == 0 ? 0 : pause[cfg[18:17]-1];
      int need = 0;
      int first_write = -1;
      int gap = 0;
      logic [7:0] dont_care_key = 0;
      if (kind != PASS_ORDINARY && program_select == 0 && e == 0) continue;
      // A hit search takes the don't-care key when the closest write before
      // it at its address is a don't-care write
      for (int j = 0; j < op_count; j++) begin
        int closest = -1;
        for (int earlier = 0; earlier < j; earlier++) if (!ops[4*earlier]) closest = earlier;
        dont_care_key[j] = cfg[24] && is_hit_search(ops[4*j+:4]) && closest >= 0
            && ops[4*closest+3];
      end
      for (int j = 0; j < op_count; j++) if (cfg[23] && ops[4*j] && ops[4*j+2]) need++;
      for (int j = op_count - 1; j >= 0; j--) if (!ops[4*j]) first_write = j;
      if (kind == PASS_TEST && first_write >= 0 && base_delay > first_write) begin
        gap = base_delay - first_write;
      end
      for (int r = 0; r <= int'(cfg[22:19]); r++) begin
        slot_t pause_slot = '0;
        for (int p = 0; p < pause_count; p++) slots.push_back(pause_slot);
        if (op_count == 0) continue;
        for (int a = 0; a < n; a++) begin
          int bank;
          int row;
          int col;
          coordinate(t, cfg, a, bank, row, col);
          for (int j = 0; j < op_count; j++) begin
            logic [3:0] nibble = ops[4*j+:4];
            slot_t s;
            if (kind == PASS_PREDICT && !nibble[0]) continue;
            if (j == first_write) begin
              for (int k = 0; k < gap; k++) slots.push_back(pause_slot);
            end
            s.is_op = 1;
            s.element = e;
            s.operation = j;
            s.repeat_index = r;
            s.bank = bank;
            s.row = row;
            s.col = col;
            s.write = !nibble[0];
            s.compare = nibble[0] && nibble[2] && kind == PASS_ORDINARY
                || nibble[0] && nibble[2] && kind == PASS_TEST && j != 0;
            s.masked = nibble[3];
            s.background = cfg[15:13];
            s.polarity = cfg[16] ^ nibble[1];
            s.loggable = cfg[23] && nibble[0] && nibble[2];
            s.need = j == 0 ? need : 0;
            s.first = kind != PASS_ORDINARY && j == 0;
            s.grade = kind == PASS_TEST && ecc && e == grade_element && r == 0 && j == 0;
            s.sigcheck = 0;
            s.search = cfg[24];
            s.dont_care = dont_care_key[j];
            s.later = cfg[24] && cfg[25];
            slots.push_back(s);
          end
        end
      end
    end
    if (kind == PASS_TEST) begin
      slot_t check_slot = '0;
      check_slot.sigcheck = 1;
      slots.push_back(check_slot);
    end
    pass.count = slots.size() - pass.first;
    passes.push_back(pass);
  endfunction

  function automatic void add_passes(int mem_type, int collar, collars_t active);
    if (transparent) begin
      add_pass(mem_type, collar, active, PASS_PREDICT);
      add_pass(mem_type, collar, active, PASS_TEST);
    end else begin
      add_pass(mem_type, collar, active);
    end
  endfunction

  // A resume run tests the RESUME_CFG collar alone, or nothing when the
  // group has no such collar
  function automatic bit resume_run();
    return run_options[2] && program_has_diagnosis() && !transparent;
  endfunction

  function automatic int run_collars();
    if (!resume_run()) return collar_enable;
    return resume_collar < COLLARS ? 1 << resume_collar : 0;
  endfunction

  function automatic void build_expectation();
    bit run_sequential;
    int collars = run_collars();
    load_program();
    run_sequential = sequential || program_has_diagnosis();
    expected_test = 0;
    expected_invalid = 0;
    for (int c = 0; c < COLLARS; c++) begin
      if (collars[c]) begin
        if (collar_valid(c)) expected_test[c] = 1;
        else expected_invalid[c] = 1;
      end
    end
    passes = {};
    slots  = {};
    if (run_sequential) begin
      for (int c = 0; c < COLLARS; c++) begin
        if (expected_test[c]) add_passes(type_of(c), c, collars_t'(1) << c);
      end
    end else begin
      for (int t = 0; t < CMB_TYPES; t++) begin
        collars_t active = 0;
        int collar = -1;
        for (int c = COLLARS - 1; c >= 0; c--) begin
          if (expected_test[c] && type_of(c) == t) begin
            active[c] = 1;
            collar = c;
          end
        end
        if (active != 0) add_passes(t, collar, active);
      end
    end
  endfunction

  // Behavioural collars, failing on a hash of the operation
  int fail_seed;

  function automatic int unsigned mix(int unsigned value);
    value = value ^ (value >> 16);
    value = value * 32'h7feb352d;
    value = value ^ (value >> 15);
    value = value * 32'h846ca68b;
    value = value ^ (value >> 16);
    return value;
  endfunction

  function automatic int unsigned op_hash(int collar, int element, int operation, int repeat_index,
                                          int bank, int row, int col);
    return mix(
        fail_seed ^ mix(
            collar * 977 + element * 131 + operation * 17 + repeat_index)
             ^ (bank << 24) ^ (row << 8) ^ col
    );
  endfunction

  // About a third of the collars never fail, so FAIL_MAP shows which did
  function automatic bit collar_faulty(int collar);
    return mix(fail_seed ^ (collar * 977)) % 3 != 0;
  endfunction

  function automatic void collar_result(input collars_t active, input int element,
                                        input int operation, input int repeat_index, input int bank,
                                        input int row, input int col, output collars_t failing,
                                        output logic [W-1:0] bits);
    failing = 0;
    bits = '0;
    for (int c = 0; c < COLLARS; c++) begin
      if (active[c] && collar_faulty(c)) begin
        int unsigned h = op_hash(c, element, operation, repeat_index, bank, row, col);
        if (h % FAIL_RATE == 0) begin
          int width = cmb_type_width(type_of(c));
          failing[c] = 1;
          for (int i = 0; i < width; i++) begin
            if (mix(h + i) % 5 == 0 || i == h % width) bits[i] = 1;
          end
        end
      end
    end
  endfunction

  // ECC grading of a failing read: mixed (0), every read corrected (1) or
  // every read uncorrectable (2). In mixed mode some collars only ever
  // correct, so FAIL_MAP leaves them out.
  int ecc_fail_mode;

  function automatic collars_t uncorrectable_of(input collars_t failing, input int element,
                                                   input int operation, input int repeat_index,
                                                   input int bank, input int row, input int col);
    collars_t result = 0;
    if (!ecc || ecc_fail_mode == 2) return failing;
    if (ecc_fail_mode == 1) return 0;
    for (int c = 0; c < COLLARS; c++) begin
      if (failing[c] && mix(fail_seed ^ (c * 613)) % 2 == 0) begin
        result[c] = op_hash(c, element, operation, repeat_index, bank, row, col) / FAIL_RATE % 2;
      end
    end
    return result;
  endfunction

  // Fail return schedule, indexed by cycle
  collars_t uncorrectable_schedule[int];
  collars_t fail_schedule[int];
  logic [W-1:0] fail_bits_schedule[int];

  // Ring model
  int REG_LENGTH[8] = '{1, 16, 64, 64, 32, 64, 32, 64};
  logic [63:0] ring_value[CMB_COLLARS_MAX][8];
  bit select_hold[CMB_COLLARS_MAX];
  int ring_commands;
  int ring_shifts;
  int ring_updates;
  bit select_stage[CMB_COLLARS_MAX];
  logic [63:0] data_path[CMB_COLLARS_MAX];

  function automatic bit ring_selected(int c, int reg_index);
    return select_hold[c] && reg_index >= 1 && reg_index <= 7;
  endfunction

  function automatic logic [63:0] length_mask(int length);
    return length == 64 ? '1 : (64'd1 << length) - 1;
  endfunction

  // Collars are updated from the far end of the chain, so every stage still
  // takes its neighbour's value from before the edge.
  task automatic ring_model();
    if (!vif.rst_n) begin
      for (int c = 0; c < COLLARS; c++) begin
        select_hold[c] = 0;
        select_stage[c] = 0;
        data_path[c] = 0;
      end
    end else begin
      if (vif.ring_cmd != 0) ring_commands++;
      if (vif.ring_cmd == 2) ring_shifts++;
      if (vif.ring_cmd == 3) ring_updates++;
      for (int c = COLLARS - 1; c >= 0 && vif.ring_cmd != 0; c--) begin
        int length = ring_selected(c, vif.ring_reg) ? REG_LENGTH[vif.ring_reg] : 1;
        bit si = c == 0 ? vif.ring_si : data_path[c-1][0];
        case (vif.ring_cmd)
          2'd1: begin
            select_stage[c] = select_hold[c];
            data_path[c] = ring_selected(c, vif.ring_reg) ? ring_value[c][vif.ring_reg] : 64'd0;
          end
          2'd2: begin
            logic [63:0] shifted = data_path[c] >> 1;
            shifted[length-1] = select_stage[c];
            select_stage[c] = si;
            data_path[c] = shifted;
          end
          2'd3: begin
            if (select_hold[c] && (vif.ring_reg == 1 || vif.ring_reg == 4 || vif.ring_reg == 5)
            && !vif.collar_test[c]) begin
              ring_value[c][vif.ring_reg] = data_path[c] & length_mask(REG_LENGTH[vif.ring_reg]);
            end
            // A write to ECC clears it, whatever the data
            if (select_hold[c] && vif.ring_reg == 7 && !vif.collar_test[c]) begin
              ring_value[c][7] = 0;
            end
            select_hold[c] = select_stage[c];
          end
          default: begin
          end
        endcase
      end
    end
    if (vif.ring_so !== data_path[COLLARS-1][0]) vif.ring_so <= data_path[COLLARS-1][0];
  endtask

  // Credits held back by the test
  bit credit_hold;
  int credit_pool;

  // Analyser walks. A pass_end of an analysed pass starts a walk of
  // walk_length cycles on each of its collars with an analyser, and
  // stale_walk puts a walk of that length on every analyser at a start, as
  // an earlier, aborted run would leave it.
  int walk_left[CMB_COLLARS_MAX];
  int walk_length[CMB_COLLARS_MAX];
  int stale_walk;
  int walks_end;

  function automatic bit has_analyser(int collar);
    return collar < COLLARS && cmb_type_repairable(type_of(collar)) != 0;
  endfunction

  // Schedule checker
  bit model_on;
  bit in_reset;
  int cycle = 0;
  int start_cycle;
  int abort_cycle;
  int pass_index;
  int pass_begin;
  int slot_index;
  int pass_end_due;
  int done_due;
  int credits;
  int model_slots;
  int last_pass_slots;
  bit expect_fail;
  bit expect_corrected;
  int grade_count;
  bit expect_logging;
  bit expect_long;
  collars_t expect_fail_map;
  collars_t expect_done_map;
  collars_t active_now;
  bit expect_issue;
  bit expect_sigcheck;
  bit expect_predict;
  bit expect_flags[4];
  slot_t expect_slot;
  int expect_cycle;
  int stall_count;
  bit run_ended;
  bit passes_done;
  collars_t expect_active;
  int measure_element;
  int measure_first;
  int measure_last;

  typedef struct {
    int due;
    slot_t slot;
    int test_cycle;
    bit fail;
    logic [W-1:0] bits;
  } shadow_t;

  shadow_t shadow_queue[$];

  task automatic model_reset();
    model_on = 0;
    pass_index = 0;
    pass_end_due = -1;
    done_due = -1;
    abort_cycle = -1;
    expect_issue = 0;
    expect_sigcheck = 0;
    expect_predict = 0;
    shadow_queue = {};
    fail_schedule.delete();
    fail_bits_schedule.delete();
    uncorrectable_schedule.delete();
    active_now = 0;
    run_ended  = 0;
  endtask

  function automatic int current_latency();
    return latency_of(passes[pass_index].mem_type);
  endfunction

  task automatic schedule_model();
    int t;
    t = cycle;
    cycle++;

    // Fail return of the behavioural collars. Each write through the
    // interface runs as a process of its own, so a line is written only
    // when its value changes.
    begin
      bit due = fail_schedule.exists(t + 1);
      collars_t fail_next = due ? fail_schedule[t+1] : '0;
      logic [W-1:0] bits_next = fail_bits_schedule.exists(t + 1) ? fail_bits_schedule[t+1] : '0;
      collars_t uncorrectable_next = due ? uncorrectable_schedule[t+1] : '0;
      if (vif.fail_flag !== |fail_next) vif.fail_flag <= |fail_next;
      if (vif.collar_fail !== fail_next) vif.collar_fail <= fail_next;
      if (vif.fail_bits !== bits_next) vif.fail_bits <= bits_next;
      if (vif.fail_uncorrectable !== |uncorrectable_next)
        vif.fail_uncorrectable <= |uncorrectable_next;
      if (vif.collar_uncorrectable !== uncorrectable_next)
        vif.collar_uncorrectable <= uncorrectable_next;
    end
    if (fail_schedule.exists(t)) begin
      fail_schedule.delete(t);
      fail_bits_schedule.delete(t);
      uncorrectable_schedule.delete(t);
    end

    // The issue register clears at the first edge in reset
    if (!vif.rst_n) begin
      model_reset();
      if (failed(!vif.tb_valid || !in_reset)) fail_check("tb_valid in reset");
      in_reset = 1;
    end else begin
      in_reset = 0;

      // Test bus against the model
      if (failed(vif.tb_valid == expect_issue))
        fail_check($sformatf("cycle %0d: tb_valid %0d, expected %0d", t, vif.tb_valid,
                             expect_issue));
      if (vif.tb_valid && expect_issue) begin
        slot_t got;
        got = '0;
        got.is_op = 1;
        got.element = vif.tb_element;
        got.operation = vif.tb_operation;
        got.repeat_index = vif.tb_repeat;
        got.bank = vif.tb_bank;
        got.row = vif.tb_row;
        got.col = vif.tb_col;
        got.write = vif.tb_write;
        got.compare = vif.tb_compare;
        got.masked = vif.tb_masked;
        got.background = vif.tb_background;
        got.polarity = vif.tb_polarity;
        got.loggable = expect_slot.loggable;
        got.need = expect_slot.need;
        got.first = vif.tb_first;
        got.grade = vif.tb_grade;
        got.search = vif.tb_search;
        got.dont_care = vif.tb_dont_care;
        got.later = vif.tb_later;
        if (got != expect_slot) begin
          fail_check($sformatf(
                     "cycle %0d pass %0d slot %0d: bus %p, expected %p",
                     t,
                     pass_index,
                     expect_cycle,
                     got,
                     expect_slot
                     ));
        end else begin
          checks++;
        end
        begin
          shadow_t shadow;
          collars_t failing;
          collars_t uncorrectable;
          logic [W-1:0] bits;
          bit flag;
          int latency = current_latency();
          collar_result(active_now, vif.tb_element, vif.tb_operation, vif.tb_repeat, vif.tb_bank,
                        vif.tb_row, vif.tb_col, failing, bits);
          if (!vif.tb_compare) begin
            failing = 0;
            bits = '0;
          end
          flag = failing != 0;
          uncorrectable = uncorrectable_of(failing, vif.tb_element, vif.tb_operation,
                                           vif.tb_repeat, vif.tb_bank, vif.tb_row, vif.tb_col);
          shadow.due = t + 4 + latency;
          shadow.slot = expect_slot;
          shadow.test_cycle = expect_cycle;
          shadow.fail = flag;
          shadow.bits = bits;
          shadow_queue.push_back(shadow);
          if (flag) begin
            fail_schedule[t+3+latency] = failing;
            fail_bits_schedule[t+3+latency] = bits;
            uncorrectable_schedule[t+3+latency] = uncorrectable;
            if (uncorrectable != 0) expect_fail = 1;
            else expect_corrected = 1;
            expect_fail_map |= uncorrectable;
          end
        end
      end

      // Signature check slot, failing now and then on a faulty collar
      if (failed(vif.tb_sigcheck == expect_sigcheck))
        fail_check($sformatf("cycle %0d: tb_sigcheck %0d, expected %0d", t, vif.tb_sigcheck,
                             expect_sigcheck));
      if (failed(!(vif.tb_sigcheck && vif.tb_valid)))
        fail_check($sformatf("cycle %0d: tb_valid in a signature check", t));
      if (failed(!vif.tb_grade || vif.tb_valid))
        fail_check($sformatf("cycle %0d: tb_grade without tb_valid", t));
      if (vif.tb_grade) grade_count++;
      if (vif.tb_sigcheck && expect_sigcheck) begin
        collars_t failing = 0;
        for (int c = 0; c < COLLARS; c++) begin
          if (active_now[c] && collar_faulty(c) && mix(fail_seed ^ (c * 31) ^ (pass_index << 8)
              ) % 2 == 0) begin
            failing[c] = 1;
          end
        end
        if (failing != 0) begin
          fail_schedule[t+3+current_latency()] = failing;
          fail_bits_schedule[t+3+current_latency()] = '0;
          uncorrectable_schedule[t+3+current_latency()] = failing;
          expect_fail = 1;
          expect_fail_map |= failing;
        end
      end

      // Shadow at the fail return register
      if (shadow_queue.size() > 0 && shadow_queue[0].due == t) begin
        shadow_t shadow = shadow_queue.pop_front();
        if (failed(vif.shadow_valid)) fail_check($sformatf("cycle %0d: shadow_valid missing", t));
        if (failed(
                vif.shadow_cycle == shadow.test_cycle && vif.shadow_element == shadow.slot.element
                && vif.shadow_operation == shadow.slot.operation
                && vif.shadow_repeat == shadow.slot.repeat_index
                && vif.shadow_bank == shadow.slot.bank && vif.shadow_row == shadow.slot.row
                && vif.shadow_col == shadow.slot.col
                && vif.shadow_loggable == shadow.slot.loggable))
          fail_check($sformatf("cycle %0d: shadow fields cycle %0d element %0d, expected %0d %0d",
                               t, vif.shadow_cycle, vif.shadow_element, shadow.test_cycle,
                               shadow.slot.element));
        if (failed(vif.shadow_fail == shadow.fail && vif.shadow_fail_bits == shadow.bits))
          fail_check($sformatf("cycle %0d: shadow fail %0d, expected %0d", t, vif.shadow_fail,
                               shadow.fail));
        check(vif.shadow_collar == 5'(passes[pass_index].collar), "shadow_collar");
      end else begin
        if (failed(!vif.shadow_valid))
          fail_check($sformatf("cycle %0d: unexpected shadow_valid", t));
      end

      // Run start
      if (vif.ctrl_start && !vif.ctrl_busy && model_on) begin
        start_cycle = t;
        expect_logging = program_has_diagnosis() && !transparent;
        expect_long = expect_logging && program_reads() > 64;
        expect_flags[0] = run_options[2] && expect_logging;
        expect_flags[1] = run_options[4] && !expect_flags[0] && !transparent;
        expect_flags[2] = run_options[3] && !program_has_diagnosis() && !transparent;
        pass_index = 0;
        pass_begin = t + 1;
        slot_index = 0;
        pass_end_due = -1;
        done_due = passes.size() == 0 ? t + 2 : -1;
        walks_end = -1;
        expect_fail = 0;
        expect_corrected = 0;
        grade_count = 0;
        expect_fail_map = 0;
        expect_done_map = expected_invalid;
        stall_count = 0;
        run_ended = 0;
        passes_done = 0;
        expect_active = 0;
        expect_predict = 0;
        measure_first = -1;
        measure_last = -1;
      end

      // Abort
      if (model_on && vif.ctrl_abort && vif.ctrl_busy && abort_cycle < 0 && !run_ended) begin
        abort_cycle = t;
        done_due = t + 5 + MAX_LATENCY;
        if (pass_end_due > t) pass_end_due = -1;
      end

      // Pass end and run end
      if (failed(vif.pass_end == (model_on && t == pass_end_due)))
        fail_check($sformatf("cycle %0d: pass_end %0d, due %0d", t, vif.pass_end, pass_end_due));
      if (model_on && t == pass_end_due) begin
        if (passes[pass_index].kind != PASS_PREDICT) expect_done_map |= passes[pass_index].active;
        // The run's own walks are busy from this cycle to the one before
        // walks_end
        if (expect_flags[1]) begin
          for (int c = 0; c < COLLARS; c++) begin
            if (passes[pass_index].active[c] && has_analyser(c) && t + walk_length[c] + 1 > walks_end)
              walks_end = t + walk_length[c] + 1;
          end
        end
        last_pass_slots = model_slots;
        pass_index++;
        pass_begin   = t;
        slot_index   = 0;
        pass_end_due = -1;
        // An abort in this cycle still ends the run on the abort count
        if (pass_index == passes.size()) begin
          if (abort_cycle < 0) done_due = walks_end > t ? walks_end : t;
          pass_index--;
          passes_done = 1;
        end
      end
      if (failed(vif.ctrl_done == (model_on && t == done_due)))
        fail_check($sformatf("cycle %0d: ctrl_done %0d, due %0d", t, vif.ctrl_done, done_due));
      if (model_on && t == done_due) begin
        run_ended = 1;
        if (failed(vif.ctrl_fail == expect_fail))
          fail_check($sformatf("ctrl_fail %0d, expected %0d", vif.ctrl_fail, expect_fail));
        check(vif.ctrl_error == (abort_cycle >= 0), "ctrl_error");
      end

      // Run fields and busy
      if (model_on && start_cycle >= 0) begin
        if (failed(vif.run_start == (t == start_cycle + 1)))
          fail_check($sformatf("cycle %0d: run_start", t));
        if (t > start_cycle && (done_due < 0 || t <= done_due)) begin
          if (failed(vif.collar_test == expected_test && vif.collar_invalid == expected_invalid))
            fail_check($sformatf("cycle %0d: collar_test %h invalid %h, expected %h %h", t,
                                 vif.collar_test, vif.collar_invalid, expected_test,
                                 expected_invalid));
          if (failed(vif.ctrl_busy == (done_due < 0 || t < done_due)))
            fail_check($sformatf("cycle %0d: busy", t));

          // Run flags, from run_start on
          if (t > start_cycle) begin
            if (failed(vif.run_logging == expect_logging && vif.program_long == expect_long))
              fail_check($sformatf(
                         "cycle %0d: run_logging %0d program_long %0d, expected %0d %0d", t,
                         vif.run_logging, vif.program_long, expect_logging, expect_long));
            if (failed({vif.run_drop, vif.run_bitmap, vif.run_resume, vif.run_analysis,
                        vif.run_apply_end} == {run_options[0], run_options[1], expect_flags[0],
                                               expect_flags[1], expect_flags[2]}))
              fail_check($sformatf(
                         "cycle %0d: run flags drop %0d bitmap %0d resume %0d analysis %0d apply %0d",
                         t, vif.run_drop, vif.run_bitmap, vif.run_resume, vif.run_analysis,
                         vif.run_apply_end));
            if (failed(vif.run_transparent == transparent))
              fail_check($sformatf("cycle %0d: run_transparent %0d", t, vif.run_transparent));
            if (failed(vif.run_ecc == ecc))
              fail_check($sformatf("cycle %0d: run_ecc %0d", t, vif.run_ecc));
          end
        end else if (t > start_cycle) begin
          if (failed(vif.collar_test == 0 && vif.collar_active == 0))
            fail_check($sformatf("cycle %0d: run fields left", t));
        end
      end

      // Active collars
      if (model_on && start_cycle >= 0 && !run_ended && !passes_done && passes.size() > 0
      && t == pass_begin + 1 && !(abort_cycle >= 0 && abort_cycle <= pass_begin)) begin
        expect_active  = passes[pass_index].active;
        expect_predict = passes[pass_index].kind == PASS_PREDICT;
      end
      if (model_on && start_cycle >= 0 && t > start_cycle && (done_due < 0 || t <= done_due)) begin
        if (failed(vif.collar_active == expect_active))
          fail_check($sformatf("cycle %0d: collar_active %h, expected %h", t, vif.collar_active,
                               expect_active));
        if (failed(vif.pass_predict == expect_predict))
          fail_check($sformatf("cycle %0d: pass_predict %0d, expected %0d", t, vif.pass_predict,
                               expect_predict));
      end
      active_now = expect_active;
      if (vif.tb_valid && !vif.pass_predict && int'(vif.tb_element) == measure_element) begin
        if (measure_first < 0) measure_first = t;
        measure_last = t;
      end

      // Operation for the bus in the next cycle
      expect_issue = 0;
      expect_sigcheck = 0;
      if (model_on && start_cycle >= 0 && !run_ended && done_due < 0 && abort_cycle < 0
      && passes.size() > 0 && pass_end_due < 0) begin
        pass_t pass = passes[pass_index];
        if (t == pass_begin + 1 && pass.count == 0) begin
          pass_end_due = pass_begin + 7 + latency_of(pass.mem_type);
          model_slots  = 0;
        end else if (t >= pass_begin + 2) begin
          slot_t s = slots[pass.first+slot_index];
          if (s.is_op && s.need > credits) begin
            stall_count++;
          end else begin
            expect_issue = s.is_op;
            expect_sigcheck = s.sigcheck;
            expect_slot  = s;
            expect_cycle = slot_index;
            credits -= s.need;
            slot_index++;
            if (slot_index == pass.count) begin
              pass_end_due = t + 6 + latency_of(pass.mem_type);
              model_slots  = slot_index;
            end
          end
        end
      end
      if (model_on && t == start_cycle + 1) credits = LOG_DEPTH;
      else credits += vif.credit_return;
      if (failed(credits <= LOG_DEPTH)) fail_check("credits above depth");
    end
  endtask

  // Credit return
  int pool_release;

  task automatic credit_model();
    if (!vif.rst_n || !credit_hold) begin
      credit_pool = 0;
      if (vif.held_return !== 2'd0) vif.held_return <= 0;
    end else begin
      int pool = credit_pool + (vif.shadow_valid && vif.shadow_loggable ? 1 : 0)
        - int'(vif.held_return);
      int give = 0;
      if (pool > 0 && $urandom_range(0, 99) < pool_release) begin
        give = pool > 1 && $urandom_range(0, 1) ? 2 : 1;
      end
      credit_pool = pool;
      if (vif.held_return !== 2'(give)) vif.held_return <= 2'(give);
    end
    if (vif.credit_hold !== credit_hold) vif.credit_hold <= credit_hold;
  endtask

  // Walks as the analysers run them: busy from the cycle after pass_end
  // for walk_length cycles. The pass_end cycle itself is the testbench top's.
  task automatic walk_model();
    logic [17:0] busy = '0;
    for (int c = 0; c < CMB_COLLARS_MAX; c++) begin
      if (!vif.rst_n || !has_analyser(c)) begin
        walk_left[c] = 0;
      end else begin
        if (walk_left[c] > 0) walk_left[c]--;
        if (vif.pass_end && vif.run_analysis && vif.collar_active[c]) walk_left[c] = walk_length[c];
        if (vif.ctrl_start && !vif.ctrl_busy && stale_walk > walk_left[c]) walk_left[c] = stale_walk;
      end
      busy[c] = walk_left[c] > 0;
    end
    if (vif.walk_busy !== busy) vif.walk_busy <= busy;
  endtask

  // The models run one after the other at every rising edge, from one
  // process, because every process that waits on the interface's clock is
  // evaluated again at each step of the time slot.
  task automatic run_models();
    forever begin
      @(posedge vif.clk);
      ring_model();
      schedule_model();
      credit_model();
      walk_model();
    end
  endtask

endclass
