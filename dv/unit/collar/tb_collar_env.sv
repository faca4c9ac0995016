// One collar with its SRAM model, test-bus and ring drivers, a reference
// model written from the specification, and the checks
module tb_collar_env #(
    parameter int GROUP  = 0,
    parameter int COLLAR = 0
) (
    input  logic clk,
    output bit   finished,
    output int   errors
);

  `include "cmb_memory_map.vh"

  localparam int W = cmb_group_width(GROUP);
  localparam int MEM_TYPE = cmb_collar_type(GROUP, COLLAR);
  localparam int AW = cmb_type_addr_bits(MEM_TYPE);
  localparam int DW = cmb_type_width(MEM_TYPE);
  localparam int HISTORY = 64;
  localparam int MAX_W = 144;

  // Inventory as the specification tabulates it
  localparam int SPEC_WIDTH[8] = '{144, 72, 32, 72, 64, 128, 32, 65};
  localparam int SPEC_BANK_BITS[8] = '{2, 0, 0, 1, 0, 0, 0, 0};
  localparam int SPEC_ROW_BITS[8] = '{9, 10, 9, 10, 8, 9, 8, 8};
  localparam int SPEC_COL_BITS[8] = '{3, 2, 0, 2, 3, 1, 1, 0};
  localparam int SPEC_IN[8] = '{2, 1, 0, 1, 0, 3, 0, 1};
  localparam int SPEC_OUT[8] = '{1, 1, 0, 0, 1, 2, 0, 1};
  localparam bit SPEC_TWO_PORT[8] = '{0, 0, 1, 0, 0, 1, 0, 0};
  localparam bit SPEC_MASK[8] = '{1, 1, 0, 1, 1, 0, 1, 0};
  localparam bit SPEC_REPAIRABLE[8] = '{1, 1, 0, 1, 0, 0, 0, 0};
  localparam int TYPE_H = 7;

  function automatic int spec_type(int group, int collar);
    case (group)
      0, 1: return collar < 4 ? 0 : collar < 8 ? 1 : 2;
      2: return collar < 8 ? 3 : collar < 16 ? 4 : TYPE_H;
      default: return collar < 4 ? 5 : collar < 8 ? 4 : 6;
    endcase
  endfunction

  localparam int T = spec_type(GROUP, COLLAR);
  localparam int LATENCY = SPEC_IN[T] + SPEC_OUT[T];
  localparam bit TWO_PORT = SPEC_TWO_PORT[T];
  localparam bit HAS_MASK = SPEC_MASK[T];
  localparam bit TCAM = T == TYPE_H;

  // Collars on the ring: group 2 holds the two TCAMs above its 16 SRAMs
  localparam int POSITIONS = GROUP == 2 ? 18 : 16;

  // Entry word and outcome word of a TCAM
  localparam int KEY_W = 32;
  localparam int CARE = 32;
  localparam int VALID = 64;
  localparam int OUTCOME_W = 10;

  // Scrambling table
  function automatic logic [15:0] spec_address(logic [1:0] b, logic [9:0] r, logic [2:0] c);
    logic [9:0] rm;
    case (T)
      0: begin
        rm = b[0] ? r ^ 10'h1FF : r;
        return {2'b0, b[1], rm[8:2], rm[0], rm[1], c[2], b[0], c[1:0]};
      end
      1: begin
        rm = r[9] ? r ^ 10'h1FF : r;
        return {4'b0, rm[9:0], c[1:0]};
      end
      2: return {7'b0, r[8:0]};
      TYPE_H: return {8'b0, r[7:0]};
      3: begin
        rm = b[0] ? r ^ 10'h3FF : r;
        return {3'b0, b[0], rm[9:0], c[1:0]};
      end
      4: begin
        rm = r[7] ? r ^ 10'h07F : r;
        return {5'b0, rm[7:0], c[1], c[0], c[2]};
      end
      5: return {6'b0, r[8:0], c[0]};
      default: return {7'b0, c[0], r[7:0]};
    endcase
  endfunction

  // Data of one word: background ^ polarity ^ inverted, per bit line
  function automatic logic [MAX_W-1:0] spec_data(logic [9:0] r, logic [2:0] c, logic [2:0] bg,
                                                 bit pol, logic [MAX_W-1:0] user_a,
                                                 logic [MAX_W-1:0] user_b);
    int mux = 1 << SPEC_COL_BITS[T];
    bit mirrored = T == 0 || T == 3 || T == 5;
    logic [MAX_W-1:0] word = '0;
    for (int i = 0; i < SPEC_WIDTH[T]; i++) begin
      int column = int'(c) % mux;
      int pcol;
      bit pattern;
      bit inverted;
      if (mirrored && i % 2 == 1) column = mux - 1 - column;
      pcol = i * mux + column;
      // Paired interleave: value bit k and care bit k side by side
      if (T == TYPE_H && i < 64) pcol = i < 32 ? 2 * i : 2 * (i - 32) + 1;
      case (bg)
        3'd0: pattern = 0;
        3'd1: pattern = r[0] ^ pcol[0];
        3'd2: pattern = r[0];
        3'd3: pattern = pcol[0];
        3'd4: pattern = user_a[i];
        3'd5: pattern = user_b[i];
        default: pattern = 0;
      endcase
      case (T)
        0: inverted = pcol[1];
        1: inverted = r[0];
        3: inverted = pcol[0];
        4: inverted = r[1];
        5: inverted = pcol[0];
        default: inverted = 0;
      endcase
      word[i] = pattern ^ pol ^ inverted;
    end
    return word;
  endfunction

  // SIGNATURE: serial CRC-32 over the whole word, top bit first
  function automatic logic [31:0] crc(logic [31:0] signature, logic [MAX_W-1:0] word);
    for (int i = SPEC_WIDTH[T] - 1; i >= 0; i--) begin
      bit feedback = signature[31] ^ word[i];
      signature = {signature[30:0], 1'b0} ^ (feedback ? 32'h04C1_1DB7 : 32'd0);
    end
    return signature;
  endfunction

  function automatic logic [MAX_W-1:0] ones(bit polarity);
    return polarity ? (MAX_W'(1) << DW) - 1 : '0;
  endfunction

  // (72,64) code of the ECC runs: data bit columns in the specification's
  // row order, check bit j has column 1 << j
  localparam bit SPEC_ECC[8] = '{1, 1, 0, 1, 0, 0, 0, 0};
  localparam int SPEC_SLICES[8] = '{2, 1, 0, 1, 0, 0, 0, 0};
  localparam logic [7:0] SPEC_COLUMN[64] = '{
      8'h07, 8'h0B, 8'h13, 8'h23, 8'h43, 8'h83, 8'h0D, 8'h15,
      8'h25, 8'h45, 8'h85, 8'h19, 8'h29, 8'h49, 8'h89, 8'h31,
      8'h51, 8'h91, 8'h61, 8'hA1, 8'hC1, 8'h0E, 8'h16, 8'h26,
      8'h46, 8'h86, 8'h1A, 8'h2A, 8'h4A, 8'h8A, 8'h32, 8'h52,
      8'h92, 8'h62, 8'hA2, 8'hC2, 8'h1C, 8'h2C, 8'h4C, 8'h8C,
      8'h34, 8'h54, 8'h94, 8'h64, 8'hA4, 8'hC4, 8'h38, 8'h58,
      8'h98, 8'h68, 8'hA8, 8'hC8, 8'h70, 8'hB0, 8'hD0, 8'hE0,
      8'h1F, 8'h3E, 8'h7C, 8'hF8, 8'hF1, 8'hE3, 8'hC7, 8'h8F
  };
  localparam int SLICES = SPEC_SLICES[T];

  function automatic logic [7:0] column_of(int slice_bit);
    return slice_bit < 64 ? SPEC_COLUMN[slice_bit] : 8'(1 << (slice_bit - 64));
  endfunction

  function automatic logic [7:0] syndrome_of(logic [71:0] slice);
    logic [7:0] syndrome = '0;
    for (int b = 0; b < 72; b++) if (slice[b]) syndrome ^= column_of(b);
    return syndrome;
  endfunction

  function automatic bit is_column(logic [7:0] syndrome);
    for (int b = 0; b < 72; b++) if (syndrome == column_of(b)) return 1;
    return 0;
  endfunction

  // Each slice's check bits replaced by the encoder's
  function automatic logic [MAX_W-1:0] encoded(logic [MAX_W-1:0] word);
    for (int s = 0; s < SLICES; s++) begin
      logic [7:0] check = '0;
      for (int i = 0; i < 64; i++) if (word[72*s+i]) check ^= SPEC_COLUMN[i];
      word[72*s+64+:8] = check;
    end
    return word;
  endfunction

  // Outcome of one graded read, as the ECC register takes it
  typedef struct {
    bit         corrected;
    bit         failing;
    bit         slice;
    logic [7:0] syndrome;
    bit         latent;
    logic [15:0] address;
  } ecc_event_t;

  // A compared read: the class of each slice from its count of error bits
  function automatic ecc_event_t grade_error(logic [MAX_W-1:0] bits, logic [15:0] address);
    int slice_class[2] = '{0, 0};
    for (int s = 0; s < SLICES; s++) begin
      int count = 0;
      for (int b = 0; b < 72; b++) count += bits[72*s+b];
      slice_class[s] = count == 0 ? 0 : count == 1 ? 1 : 2;
    end
    return read_event(slice_class, bits, address, 0);
  endfunction

  // A graded first read: the class of each slice from the syndrome of the
  // word as found
  function automatic ecc_event_t grade_base(logic [MAX_W-1:0] word, logic [15:0] address);
    int slice_class[2] = '{0, 0};
    for (int s = 0; s < SLICES; s++) begin
      logic [7:0] syndrome = syndrome_of(word[72*s+:72]);
      slice_class[s] = syndrome == 0 ? 0 : is_column(syndrome) ? 1 : 2;
    end
    return read_event(slice_class, word, address, 1);
  endfunction

  function automatic ecc_event_t read_event(int slice_class[2], logic [MAX_W-1:0] word,
                                            logic [15:0] address, bit latent);
    ecc_event_t event_ = '{default: 0};
    int read_class = 0;
    for (int s = 0; s < SLICES; s++) if (slice_class[s] > read_class) read_class = slice_class[s];
    event_.corrected = read_class == 1;
    event_.failing = read_class == 2;
    for (int s = SLICES - 1; s >= 0; s--) begin
      if (read_class != 0 && slice_class[s] == read_class) begin
        event_.slice = s != 0;
        event_.syndrome = syndrome_of(word[72*s+:72]);
      end
    end
    event_.latent = latent;
    event_.address = address;
    return event_;
  endfunction

  // Error counting
  task automatic fail(input string what);
    errors++;
    if (errors <= 20)
      $display("ERROR type %0d collar %0d.%0d at %0t: %s", T, GROUP, COLLAR, $time, what);
  endtask

  // Device under test
  // rst_n stands for the synchronized warm reset. Its retimed copy asserts at
  // the next edge and releases with it, as in the top.
  logic                    rst_n;
  logic                    retimed_reg = 1'b0;
  wire                     retimed_rst_n = retimed_reg || rst_n;

  always @(posedge clk) retimed_reg <= rst_n;
  logic                    tb_valid;
  logic                    tb_write;
  logic                    tb_compare;
  logic                    tb_masked;
  logic [             1:0] tb_bank;
  logic [             9:0] tb_row;
  logic [             2:0] tb_col;
  logic [             2:0] tb_background;
  logic                    tb_polarity;
  logic [             4:0] tb_element;
  logic [             2:0] tb_operation;
  logic [             3:0] tb_repeat;
  logic                    tb_first;
  logic                    tb_sigcheck;
  logic                    tb_grade;
  logic                    tb_search;
  logic                    tb_dont_care;
  logic                    tb_later;
  logic                    run_start;
  logic                    collar_test;
  logic                    collar_invalid;
  logic                    collar_active;
  logic                    run_transparent;
  logic                    run_ecc;
  logic                    pass_predict;
  logic                    pass_end;
  logic [           W-1:0] user_bg_a;
  logic [           W-1:0] user_bg_b;
  logic [           W-1:0] user_mask;
  wire                     fail_flag;
  wire  [           W-1:0] fail_bits;
  wire                     fail_uncorrectable;
  logic [             1:0] ring_cmd;
  logic [             2:0] ring_reg;
  logic                    ring_si;
  wire  [     POSITIONS:0] ring_chain;
  logic                    func_me;
  logic                    func_we;
  logic [          AW-1:0] func_addr;
  logic [          AW-1:0] func_waddr;
  logic [          DW-1:0] func_wdata;
  logic [          DW-1:0] func_bmask;
  wire                     mem_me;
  wire                     mem_we;
  wire  [          AW-1:0] mem_addr;
  wire  [          AW-1:0] mem_waddr;
  wire  [          DW-1:0] mem_wdata;
  wire  [          DW-1:0] mem_bmask;
  wire  [          DW-1:0] model_rdata;
  logic [          DW-1:0] rdata_flip;
  wire  [          DW-1:0] mem_rdata = model_rdata ^ rdata_flip;
  wire                     mem_test;
  logic [CMB_REPAIR_W-1:0] repair_bundle;
  logic [             1:0] repair_state;
  wire                     resource_write;
  wire  [CMB_REPAIR_W-1:0] resource_data;
  int                      sram_errors;
  logic                    func_search;
  logic [            31:0] func_key;
  wire                     mem_search;
  wire  [            31:0] mem_key;
  wire                     mem_hit;
  wire                     mem_multi_hit;
  wire  [             7:0] mem_index;

  wire                     model_hit;
  wire                     model_multi_hit;
  wire  [             7:0] model_index;
  logic [   OUTCOME_W-1:0] result_flip;

  assign mem_hit = model_hit ^ result_flip[0];
  assign mem_multi_hit = model_multi_hit ^ result_flip[1];
  assign mem_index = model_index ^ result_flip[9:2];

  assign ring_chain[0] = ring_si;

  genvar position;
  generate
    for (position = 0; position < POSITIONS; position++) begin : g_ring
      if (position == COLLAR) begin : g_dut
        wire [DW-1:0] compare_expected;
        wire [AW-1:0] compare_address;
        wire [   4:0] compare_element;
        wire [   2:0] compare_operation;
        wire [   3:0] compare_repeat;
        wire          compare_polarity;
        wire          compare_first;
        wire          compare_grade;
        wire          compare_enabled;
        wire          compare_search;

        // The group's descriptor line of this type, serving one collar here
        cmb_compare_desc #(
            .GROUP   (GROUP),
            .MEM_TYPE(MEM_TYPE)
        ) u_compare_desc (
            .clk              (clk),
            .rst_n            (rst_n),
            .tb_valid         (tb_valid),
            .tb_write         (tb_write),
            .tb_compare       (tb_compare),
            .tb_masked        (tb_masked),
            .tb_bank          (tb_bank),
            .tb_row           (tb_row),
            .tb_col           (tb_col),
            .tb_background    (tb_background),
            .tb_polarity      (tb_polarity),
            .tb_element       (tb_element),
            .tb_operation     (tb_operation),
            .tb_repeat        (tb_repeat),
            .tb_first         (tb_first),
            .tb_grade         (tb_grade),
            .tb_search        (tb_search),
            .tb_later         (tb_later),
            .run_transparent  (run_transparent),
            .run_ecc          (run_ecc),
            .type_test        (collar_active && collar_test),
            .user_bg_a        (user_bg_a),
            .user_bg_b        (user_bg_b),
            .user_mask        (user_mask),
            .compare_expected (compare_expected),
            .compare_address  (compare_address),
            .compare_element  (compare_element),
            .compare_operation(compare_operation),
            .compare_repeat   (compare_repeat),
            .compare_polarity (compare_polarity),
            .compare_first    (compare_first),
            .compare_grade    (compare_grade),
            .compare_enabled  (compare_enabled),
            .compare_search   (compare_search)
        );

        cmb_ram_collar #(
            .GROUP (GROUP),
            .COLLAR(COLLAR)
        ) u_dut (
            .clk              (clk),
            .rst_n            (rst_n),
            .retimed_rst_n    (retimed_rst_n),
            .tb_valid         (tb_valid),
            .tb_write         (tb_write),
            .tb_compare       (tb_compare),
            .tb_masked        (tb_masked),
            .tb_bank          (tb_bank),
            .tb_row           (tb_row),
            .tb_col           (tb_col),
            .tb_background    (tb_background),
            .tb_polarity      (tb_polarity),
            .tb_element       (tb_element),
            .tb_operation     (tb_operation),
            .tb_repeat        (tb_repeat),
            .tb_sigcheck      (tb_sigcheck),
            .tb_search        (tb_search),
            .tb_dont_care     (tb_dont_care),
            .tb_later         (tb_later),
            .run_start        (run_start),
            .collar_test      (collar_test),
            .collar_invalid   (collar_invalid),
            .collar_active    (collar_active),
            .run_transparent  (run_transparent),
            .run_ecc          (run_ecc),
            .pass_predict     (pass_predict),
            .pass_end         (pass_end),
            .user_bg_a        (user_bg_a),
            .user_bg_b        (user_bg_b),
            .user_mask        (user_mask),
            .compare_expected (compare_expected),
            .compare_address  (compare_address),
            .compare_element  (compare_element),
            .compare_operation(compare_operation),
            .compare_repeat   (compare_repeat),
            .compare_polarity (compare_polarity),
            .compare_first    (compare_first),
            .compare_grade    (compare_grade),
            .compare_enabled  (compare_enabled),
            .compare_search   (compare_search),
            .fail_flag        (fail_flag),
            .fail_bits        (fail_bits),
            .fail_uncorrectable(fail_uncorrectable),
            .ring_cmd         (ring_cmd),
            .ring_reg         (ring_reg),
            .ring_si          (ring_chain[position]),
            .ring_so          (ring_chain[position+1]),
            .func_me          (func_me),
            .func_we          (func_we),
            .func_addr        (func_addr),
            .func_waddr       (func_waddr),
            .func_wdata       (func_wdata),
            .func_bmask       (func_bmask),
            .mem_me           (mem_me),
            .mem_we           (mem_we),
            .mem_addr         (mem_addr),
            .mem_waddr        (mem_waddr),
            .mem_wdata        (mem_wdata),
            .mem_bmask        (mem_bmask),
            .mem_rdata        (mem_rdata),
            .mem_test         (mem_test),
            .func_search      (func_search),
            .func_key         (func_key),
            .mem_search       (mem_search),
            .mem_key          (mem_key),
            .mem_hit          (mem_hit),
            .mem_multi_hit    (mem_multi_hit),
            .mem_index        (mem_index),
            .repair_bundle    (repair_bundle),
            .repair_state     (repair_state),
            .resource_write   (resource_write),
            .resource_data    (resource_data)
        );
      end else begin : g_stub
        tb_collar_ring_stub u_stub (
            .clk     (clk),
            .rst_n   (rst_n),
            .ring_cmd(ring_cmd),
            .ring_si (ring_chain[position]),
            .ring_so (ring_chain[position+1])
        );
      end
    end
  endgenerate

  generate
    if (TCAM) begin : g_mem
      tb_collar_tcam #(
          .AW        (AW),
          .DW        (DW),
          .KEY_W     (KEY_W),
          .INDEX_W   (8),
          .IN_STAGES (SPEC_IN[T]),
          .OUT_STAGES(SPEC_OUT[T]),
          .SEED      (GROUP * 16 + COLLAR + 1)
      ) u_sram (
          .clk            (clk),
          .me             (mem_me),
          .we             (mem_we),
          .addr           (mem_addr),
          .wdata          (mem_wdata),
          .rdata          (model_rdata),
          .search         (mem_search),
          .key            (mem_key),
          .hit            (model_hit),
          .multi_hit      (model_multi_hit),
          .index          (model_index),
          .protocol_errors(sram_errors)
      );
    end else begin : g_mem
      tb_collar_sram #(
          .AW        (AW),
          .DW        (DW),
          .IN_STAGES (SPEC_IN[T]),
          .OUT_STAGES(SPEC_OUT[T]),
          .TWO_PORT  (int'(TWO_PORT)),
          .BIT_MASK  (int'(HAS_MASK)),
          .SEED      (GROUP * 16 + COLLAR + 1)
      ) u_sram (
          .clk            (clk),
          .me             (mem_me),
          .we             (mem_we),
          .addr           (mem_addr),
          .waddr          (mem_waddr),
          .wdata          (mem_wdata),
          .bmask          (mem_bmask),
          .rdata          (model_rdata),
          .protocol_errors(sram_errors)
      );
      assign model_hit = 1'b0;
      assign model_multi_hit = 1'b0;
      assign model_index = '0;
    end
  endgenerate

  // Operation history, indexed by issue cycle
  typedef struct {
    bit               take;
    bit               write;
    bit               compare;
    bit               masked;
    logic [1:0]       bank;
    logic [9:0]       row;
    logic [2:0]       col;
    logic [2:0]       bg;
    bit               pol;
    logic [4:0]       element;
    logic [2:0]       operation;
    logic [3:0]       repeat_index;
    bit               first;
    bit               grade;
    bit               check;
    bit               transparent;
    bit               ecc;
    bit               predict;
    logic [MAX_W-1:0] base;
    logic [MAX_W-1:0] flip;
    bit               clean;
    bit               example;
    bit               search;
    bit               dont_care;
    bit               later;
    logic [OUTCOME_W-1:0] result_flip;
  } op_t;

  op_t              history_op            [HISTORY];
  logic             history_rst           [HISTORY];
  logic             history_test          [HISTORY];

  // Side information of the operation being driven
  logic [MAX_W-1:0] drive_flip;
  logic [OUTCOME_W-1:0] drive_result_flip;
  bit               drive_clean;
  bit               drive_example;

  // Ring write that the update carries
  bit               update_select;
  logic [     63:0] update_value;

  // Reference state, as it stands in the current cycle
  int               cycle = 0;
  bit               armed = 0;
  int               last_reset = -1000;
  bit               model_hold;
  bit               model_done;
  bit               model_pass;
  bit               model_fail;
  bit               model_invalid;
  logic [      4:0] model_element;
  logic [      2:0] model_operation;
  logic [      3:0] model_repeat;
  logic [      4:0] model_fail_element;
  logic [      2:0] model_fail_operation;
  logic [      3:0] model_fail_repeat;
  logic [     15:0] model_fail_address;
  logic [     31:0] model_element_fail;
  logic [      7:0] model_low_bit;
  logic [      7:0] model_bit_count;
  logic [     31:0] model_signature;
  logic [     31:0] model_prediction;
  bit               model_signature_fail;
  bit               model_altered;
  bit               model_status_fail;
  bit               model_corrected;
  logic [     63:0] model_ecc;
  ecc_event_t       ecc_line            [2];
  logic [MAX_W-1:0] model_base;
  bit               model_flag;
  logic [MAX_W-1:0] model_bits;
  bit               model_uncorrectable;
  bit               tcam_mode;
  // Random operations of a TCAM carry search flags when this is set
  bit               search_mode = 0;
  // The functional driver leaves the pins to a directed sequence when set
  bit               func_directed = 0;
  logic [KEY_W-1:0] model_key;
  bit               model_key_known = 0;
  int               searches_seen;
  int               search_fails_seen;
  int               search_hits_seen;
  int               compares_seen;
  int               fails_seen;
  int               firsts_seen;
  int               checks_seen;
  int               check_fails_seen;
  int               ecc_events_seen     [4];

  function automatic logic [MAX_W-1:0] wide(logic [W-1:0] value);
    logic [MAX_W-1:0] result = '0;
    result[W-1:0] = value;
    return result;
  endfunction

  function automatic logic [MAX_W-1:0] expected_word(op_t op);
    logic [MAX_W-1:0] word = spec_data(
        op.row, op.col, op.bg, op.pol, wide(user_bg_a), wide(user_bg_b)
    );
    if (op.masked) word ^= ~wide(user_mask);
    if (op.ecc && SPEC_ECC[T]) word = encoded(word);
    return word & ((MAX_W'(1) << DW) - 1);
  endfunction

  // Search elements on a TCAM: the value word, the key of a search, the
  // entry of a write and the expected outcome of a search
  function automatic bit search_op(op_t op);
    return TCAM && op.search && !op.write;
  endfunction

  function automatic logic [KEY_W-1:0] value_word(op_t op);
    logic [MAX_W-1:0] word = spec_data(
        op.row, op.col, op.bg, op.pol, wide(user_bg_a), wide(user_bg_b)
    );
    return word[KEY_W-1:0];
  endfunction

  function automatic int entry_of(op_t op);
    return int'(spec_address(op.bank, op.row, op.col));
  endfunction

  function automatic logic [KEY_W-1:0] search_key(op_t op);
    logic [KEY_W-1:0] key = value_word(op);
    if (op.masked) key[entry_of(op)%32] = !key[entry_of(op)%32];
    else if (op.dont_care) key ^= ~user_mask[KEY_W-1:0];
    return key;
  endfunction

  function automatic logic [MAX_W-1:0] entry_word(op_t op);
    logic [MAX_W-1:0] word = '0;
    word[KEY_W-1:0] = value_word(op);
    word[CARE+:KEY_W] = op.masked ? user_mask[KEY_W-1:0] : '1;
    word[VALID] = 1'b1;
    return word;
  endfunction

  function automatic logic [MAX_W-1:0] expected_outcome(op_t op);
    logic [MAX_W-1:0] outcome = '0;
    if (!op.masked) begin
      outcome[0] = 1'b1;
      outcome[1] = op.later && entry_of(op) != 255;
      outcome[9:2] = 8'(entry_of(op));
    end
    return outcome;
  endfunction

  // A read that reaches the compare stage: compared reads of an ordinary
  // run, every read of a transparent run
  function automatic bit read_arrives(int issue);
    op_t op;
    if (issue < 0 || last_reset >= issue) return 0;
    op = history_op[issue%HISTORY];
    return op.take && !op.write && (op.compare || op.transparent);
  endfunction

  function automatic bit check_arrives(int issue);
    return issue >= 0 && last_reset < issue && history_op[issue%HISTORY].check;
  endfunction

  function automatic logic [63:0] register_image(logic [2:0] register);
    case (register)
      3'd1:
      return {
        48'd0,
        6'd0,
        model_corrected,
        model_altered,
        model_signature_fail,
        1'b0,
        repair_state,
        model_invalid,
        model_status_fail || model_signature_fail,
        model_pass,
        model_done
      };
      3'd2:
      return {
        10'd0,
        model_element_fail,
        model_invalid,
        model_fail,
        model_fail_operation,
        model_fail_element,
        model_repeat,
        model_operation,
        model_element
      };
      3'd3:
      return {
        19'd0,
        model_bit_count,
        model_low_bit,
        model_fail_address,
        model_fail_repeat,
        model_fail_operation,
        model_fail_element,
        model_fail
      };
      3'd4: return {32'd0, model_signature};
      3'd6: return {32'd0, model_prediction};
      3'd7: return model_ecc;
      default:
      return {
        6'd0,
        repair_bundle,
        2'b00,
        2'(SPEC_COL_BITS[T]),
        4'(SPEC_ROW_BITS[T]),
        2'(SPEC_BANK_BITS[T]),
        SPEC_REPAIRABLE[T],
        SPEC_MASK[T],
        SPEC_TWO_PORT[T],
        3'(T)
      };
    endcase
  endfunction

  task automatic clear_model();
    model_done = 0;
    model_pass = 0;
    model_fail = 0;
    model_invalid = 0;
    model_element = '0;
    model_operation = '0;
    model_repeat = '0;
    model_fail_element = '0;
    model_fail_operation = '0;
    model_fail_repeat = '0;
    model_fail_address = '0;
    model_element_fail = '0;
    model_low_bit = '0;
    model_bit_count = '0;
    model_signature_fail = 0;
    model_altered = 0;
    model_status_fail = 0;
    model_corrected = 0;
  endtask

  // ECC register: a clear, then the event that reaches it in the same cycle
  task automatic ecc_register(bit clear, ecc_event_t event_);
    if (!SPEC_ECC[T]) return;
    if (clear) model_ecc = '0;
    if (event_.corrected && model_ecc[15:0] != 16'hFFFF) model_ecc[15:0]++;
    if (event_.failing && model_ecc[31:16] != 16'hFFFF) model_ecc[31:16]++;
    if ((event_.corrected || event_.failing) && !model_ecc[32]) begin
      model_ecc[32] = 1;
      model_ecc[33] = event_.slice;
      model_ecc[41:34] = event_.syndrome;
      model_ecc[43:42] = event_.failing ? 2'd2 : 2'd1;
      model_ecc[44] = event_.latent;
      model_ecc[60:45] = event_.address;
    end
    if (event_.corrected || event_.failing)
      ecc_events_seen[{event_.latent, event_.failing}]++;
  endtask

  // A register update that the collar takes in this cycle
  function automatic bit update_allowed();
    return ring_cmd == 2'd3 && model_hold && (!collar_test || ring_reg == 3'd0);
  endfunction

  // Outputs of the cycle that ends at this edge
  task automatic check_outputs(int m);
    op_t op;
    bit expect_resource_write;
    bit expect_test = history_rst[(m-1)%HISTORY] && history_test[(m-1)%HISTORY];

    if (mem_test !== expect_test)
      fail($sformatf("mem_test %0b, expected %0b", mem_test, expect_test));

    // Pins
    if (!TCAM && (mem_search !== 1'b0 || mem_key !== '0))
      fail("search pins driven by a collar without a search port");
    if (!expect_test) begin
      if (mem_me !== func_me || mem_we !== func_we || mem_addr !== func_addr
          || mem_waddr !== func_waddr || mem_wdata !== func_wdata || mem_bmask !== func_bmask)
        fail("memory pins differ from the functional side out of test");
      if (TCAM && (mem_search !== func_search || mem_key !== func_key))
        fail("search pins differ from the functional side out of test");
    end else begin
      bit expect_me;
      bit expect_we;
      bit expect_search;
      op = history_op[(m-1)%HISTORY];
      if (!history_rst[(m-1)%HISTORY]) op.take = 0;
      expect_search = op.take && search_op(op);
      expect_we = op.take && op.write;
      expect_me = op.take && (!TWO_PORT || !op.write) && !expect_search;
      if (mem_me !== expect_me || mem_we !== expect_we)
        fail($sformatf("me %0b we %0b, expected %0b %0b", mem_me, mem_we, expect_me, expect_we));
      if (TCAM) begin
        if (mem_search !== expect_search)
          fail($sformatf("search pin %0b, expected %0b", mem_search, expect_search));
        if (model_key_known && mem_key !== model_key)
          fail($sformatf("key %h, expected %h", mem_key, model_key));
      end
      if (op.take && !expect_search) begin
        logic [  15:0] address = spec_address(op.bank, op.row, op.col);
        logic [AW-1:0] pin_address = TWO_PORT && op.write ? mem_waddr : mem_addr;
        if (pin_address !== address[AW-1:0])
          fail($sformatf("address %h, expected %h", pin_address, address[AW-1:0]));
        if (op.example && (16'(mem_addr) !== 16'h0025 || mem_wdata[3] !== 1'b1))
          fail("worked example: address or inverted bit 3 wrong");
        if (op.write) begin
          logic [MAX_W-1:0] data = spec_data(
              op.row, op.col, op.bg, op.pol, wide(user_bg_a), wide(user_bg_b)
          );
          logic [MAX_W-1:0] mask = op.masked && !op.transparent ? wide(user_mask) : '1;
          if (op.ecc && SPEC_ECC[T]) data = encoded(data);
          if (op.transparent) data = op.base ^ ones(op.pol);
          if (TCAM && op.search) data = entry_word(op);
          if (mem_wdata !== data[DW-1:0])
            fail($sformatf("write data %h, expected %h", mem_wdata, data[DW-1:0]));
          if (HAS_MASK && mem_bmask !== mask[DW-1:0]) fail("bit mask wrong");
          if (!HAS_MASK && mem_bmask !== '1) fail("bit mask not all ones");
        end
      end
    end

    // Compare register, as the model loaded it
    if (fail_flag !== model_flag || fail_bits !== model_bits[W-1:0])
      fail($sformatf(
           "fail flag %0b bits %h, expected %0b %h",
           fail_flag,
           fail_bits,
           model_flag,
           model_bits[W-1:0]
           ));

    if (fail_uncorrectable !== model_uncorrectable)
      fail($sformatf("fail_uncorrectable %0b, expected %0b", fail_uncorrectable, model_uncorrectable));

    // Repair hook, at the update itself
    expect_resource_write = retimed_rst_n && update_allowed() && ring_reg == 3'd5
        && SPEC_REPAIRABLE[T];
    if (resource_write !== expect_resource_write) fail("resource_write wrong");
    if (expect_resource_write && resource_data !== update_value[57:16])
      fail("resource_data wrong");
  endtask

  // Reference registers for the next cycle
  task automatic update_model(int m);
    int issue = m - 2 - LATENCY;
    bit clear;
    bit write_allowed;

    if (!rst_n) begin
      clear_model();
      model_hold = 0;
      model_signature = '0;
      model_prediction = '0;
      model_flag = 0;
      model_bits = '0;
      model_uncorrectable = 0;
      model_ecc = '0;
      foreach (ecc_line[k]) ecc_line[k] = '{default: 0};
      return;
    end

    write_allowed = update_allowed();
    clear = (run_start && (collar_test || collar_invalid))
        || (write_allowed && ring_reg == 3'd1 && update_value[6]);
    if (clear) clear_model();
    if (run_start && collar_invalid && (collar_test || collar_invalid)) begin
      model_done = 1;
      model_invalid = 1;
    end
    if (run_start && (collar_test || collar_invalid) && run_transparent) begin
      model_signature  = '0;
      model_prediction = '0;
    end

    // ECC register two edges behind the compare register
    ecc_register(run_start && (collar_test || collar_invalid) && run_ecc
                     || write_allowed && ring_reg == 3'd7, ecc_line[1]);
    ecc_line[1] = ecc_line[0];
    ecc_line[0] = '{default: 0};

    if (tb_valid && collar_active && collar_test) begin
      model_element = tb_element;
      model_operation = tb_operation;
      model_repeat = tb_repeat;
      if (tb_write && run_transparent) model_altered = 1;
    end

    // Compare stage
    model_flag = 0;
    model_bits = '0;
    model_uncorrectable = 0;
    if (read_arrives(issue)) begin
      op_t op = history_op[issue%HISTORY];
      bit search = search_op(op);
      logic [MAX_W-1:0] outcome = MAX_W'({mem_index, mem_multi_hit, mem_hit});
      logic [MAX_W-1:0] data = search ? outcome : wide(W'(mem_rdata));
      bit first = op.transparent && op.first;
      bit compare = op.compare && !first;
      logic [MAX_W-1:0] expected = op.transparent ? model_base ^ ones(op.pol)
          : search ? expected_outcome(op) : expected_word(op);
      logic [MAX_W-1:0] bits = compare ? data ^ expected : '0;
      if (search && !expected[0]) bits[9:2] = '0;
      if (!search && compare && op.clean && (wide(W'(model_rdata)) ^ expected) != 0)
        fail("read back differs from the written data");
      if (search && compare && op.clean) begin
        logic [MAX_W-1:0] clean_bits = MAX_W'({model_index, model_multi_hit, model_hit}) ^ expected;
        if (!expected[0]) clean_bits[9:2] = '0;
        if (clean_bits != 0)
          fail($sformatf("entry %0d: TCAM model outcome %h, expected %h", entry_of(op),
                         {model_index, model_multi_hit, model_hit}, expected[9:0]));
      end
      if (search && compare) begin
        searches_seen++;
        if (bits != 0) search_fails_seen++;
        if (outcome[0]) search_hits_seen++;
      end
      if (compare) compares_seen++;
      model_bits = bits;
      model_flag = bits != 0;
      model_uncorrectable = model_flag;
      if (op.ecc && SPEC_ECC[T]) begin
        logic [15:0] address = spec_address(op.bank, op.row, op.col);
        if (first && op.grade) ecc_line[0] = grade_base(data ^ ones(op.pol), address);
        else if (compare) ecc_line[0] = grade_error(bits, address);
        model_uncorrectable = ecc_line[0].failing && !first;
        if (model_flag && !model_uncorrectable) model_corrected = 1;
      end
      if (model_uncorrectable) model_status_fail = 1;
      if (first) begin
        model_base = data ^ ones(op.pol);
        firsts_seen++;
      end
      if (op.transparent && op.predict) model_signature = crc(model_signature, data ^ ones(op.pol));
      else model_signature = crc(model_signature, data);
      if (bits != 0) begin
        fails_seen++;
        if (!model_fail) begin
          int count = 0;
          int low = -1;
          for (int i = 0; i < DW; i++) begin
            if (bits[i]) begin
              count++;
              if (low < 0) low = i;
            end
          end
          model_fail_element = op.element;
          model_fail_operation = op.operation;
          model_fail_repeat = op.repeat_index;
          model_fail_address = spec_address(op.bank, op.row, op.col);
          model_low_bit = 8'(low);
          model_bit_count = 8'(count);
        end
        model_fail = 1;
        model_element_fail[op.element] = 1;
      end
    end

    if (check_arrives(issue)) begin
      checks_seen++;
      if (model_signature != model_prediction) begin
        check_fails_seen++;
        model_flag = 1;
        model_uncorrectable = 1;
        model_signature_fail = 1;
      end
    end

    if (pass_end && collar_active && pass_predict) begin
      model_prediction = model_signature;
      model_signature  = '0;
    end else if (pass_end && collar_active) begin
      model_done = 1;
      model_pass = !model_status_fail && !model_signature_fail && !model_invalid;
      model_altered = 0;
    end

    if (ring_cmd == 2'd3) begin
      if (write_allowed && ring_reg == 3'd4) model_signature = update_value[31:0];
      model_hold = update_select;
    end
  endtask

  always @(posedge clk) begin
    int  m;
    op_t op;

    m = cycle;

    op.take = tb_valid && collar_active && collar_test;
    op.write = tb_write;
    op.compare = tb_compare;
    op.masked = tb_masked;
    op.bank = tb_bank;
    op.row = tb_row;
    op.col = tb_col;
    op.bg = tb_background;
    op.pol = tb_polarity;
    op.element = tb_element;
    op.operation = tb_operation;
    op.repeat_index = tb_repeat;
    op.first = tb_first;
    op.grade = tb_grade;
    op.check = tb_sigcheck && collar_active && collar_test;
    op.transparent = run_transparent;
    op.ecc = run_ecc;
    op.predict = pass_predict;
    op.base = model_base;
    op.flip = drive_flip;
    op.clean = drive_clean;
    op.example = drive_example;
    op.search = tb_search;
    op.dont_care = tb_dont_care;
    op.later = tb_later;
    op.result_flip = drive_result_flip;
    history_op[m%HISTORY] = op;
    history_rst[m%HISTORY] = rst_n;
    history_test[m%HISTORY] = collar_test;

    if (armed) check_outputs(m);
    update_model(m);

    // The key register loads with every search the collar takes, in reset too
    if (op.take && search_op(op)) begin
      model_key = search_key(op);
      model_key_known = 1;
    end
    if (!rst_n) begin
      last_reset = m;
      armed = 1;
    end
    cycle = m + 1;
  end

  // Flip read bits on the cycle the read data is at the macro output
  always @(negedge clk) begin
    int issue;
    issue = cycle - 2 - LATENCY;
    rdata_flip <= '0;
    result_flip <= '0;
    if (issue >= 0 && history_op[issue%HISTORY].take && !history_op[issue%HISTORY].write) begin
      if (search_op(history_op[issue%HISTORY]))
        result_flip <= history_op[issue%HISTORY].result_flip;
      else rdata_flip <= history_op[issue%HISTORY].flip[DW-1:0];
    end
  end

  // Functional traffic, always running unless a directed sequence holds it
  always @(negedge clk) begin
    logic [159:0] data;
    logic [159:0] mask;
    if (!func_directed) begin
      for (int i = 0; i < 160; i += 32) begin
        data[i+:32] = $urandom;
        mask[i+:32] = $urandom;
      end
      func_search <= 1'($urandom);
      func_key <= $urandom;
      func_me <= 1'($urandom);
      func_we <= 1'($urandom);
      func_addr <= AW'($urandom);
      func_waddr <= AW'($urandom);
      func_wdata <= data[DW-1:0];
      func_bmask <= mask[DW-1:0];
    end
  end

  // Test bus driver
  function automatic logic [W-1:0] random_word();
    logic [W-1:0] word;
    for (int i = 0; i < W; i++) word[i] = 1'($urandom);
    return word;
  endfunction

  function automatic logic [MAX_W-1:0] random_flip();
    logic [MAX_W-1:0] flip = '0;
    case ($urandom_range(
        0, 3
    ))
      0: for (int i = 0; i < DW; i++) flip[i] = 1'($urandom);
      default: begin
        int bits = $urandom_range(1, 3);
        for (int i = 0; i < bits; i++) flip[$urandom_range(0, DW-1)] = 1'b1;
      end
    endcase
    return flip;
  endfunction

  function automatic logic [OUTCOME_W-1:0] random_result_flip();
    logic [OUTCOME_W-1:0] flip = '0;
    while (flip == 0) begin
      case ($urandom_range(0, 2))
        0: flip[$urandom_range(0, 1)] = 1'b1;
        1: flip[$urandom_range(2, 9)] = 1'b1;
        default: flip = OUTCOME_W'($urandom);
      endcase
    end
    return flip;
  endfunction

  task automatic drive_idle();
    @(negedge clk);
    tb_valid = 0;
    tb_write = 1'($urandom);
    tb_compare = 1'($urandom);
    tb_masked = 1'($urandom);
    tb_bank = 2'($urandom);
    tb_row = 10'($urandom);
    tb_col = 3'($urandom);
    tb_background = 3'($urandom_range(0, 5));
    tb_polarity = 1'($urandom);
    tb_element = 5'($urandom);
    tb_operation = 3'($urandom);
    tb_repeat = 4'($urandom);
    tb_first = 1'($urandom);
    tb_grade = 1'($urandom);
    tb_search = 1'($urandom);
    tb_dont_care = 1'($urandom);
    tb_later = 1'($urandom);
    tb_sigcheck = 0;
    drive_result_flip = '0;
    drive_flip = '0;
    drive_clean = 0;
    drive_example = 0;
    run_start = 0;
    pass_end = 0;
  endtask

  // Signature check slot: the other fields keep their values
  task automatic drive_check();
    @(negedge clk);
    tb_valid = 0;
    tb_sigcheck = 1;
    drive_flip = '0;
    drive_result_flip = '0;
    drive_clean = 0;
    drive_example = 0;
    run_start = 0;
    pass_end = 0;
  endtask

  task automatic drive_op(input op_t op);
    @(negedge clk);
    tb_valid = 1;
    tb_write = op.write;
    tb_compare = op.compare;
    tb_masked = op.masked;
    tb_bank = op.bank;
    tb_row = op.row;
    tb_col = op.col;
    tb_background = op.bg;
    tb_polarity = op.pol;
    tb_element = op.element;
    tb_operation = op.operation;
    tb_repeat = op.repeat_index;
    tb_first = op.first;
    tb_grade = op.grade;
    tb_search = op.search;
    tb_dont_care = op.dont_care;
    tb_later = op.later;
    tb_sigcheck = 0;
    drive_flip = op.flip;
    drive_result_flip = op.result_flip;
    drive_clean = op.clean;
    drive_example = op.example;
    run_start = 0;
    pass_end = 0;
  endtask

  function automatic op_t random_op();
    op_t op;
    op.take = 1;
    op.write = 1'($urandom);
    op.compare = !op.write && $urandom_range(0, 3) != 0;
    op.masked = HAS_MASK && $urandom_range(0, 3) == 0;
    op.bank = 2'($urandom);
    op.row = 10'($urandom);
    op.col = 3'($urandom);
    op.bg = 3'($urandom_range(0, 5));
    op.pol = 1'($urandom);
    op.element = 5'($urandom);
    op.operation = 3'($urandom);
    op.repeat_index = 4'($urandom);
    op.first = 0;
    op.grade = 0;
    op.check = 0;
    op.flip = op.compare && $urandom_range(0, 4) == 0 ? random_flip() : '0;
    op.clean = 0;
    op.example = 0;
    // Only a TCAM in search traffic takes search flags, every other collar
    // must ignore them
    op.search = TCAM ? search_mode && $urandom_range(0, 2) != 0 : 1'($urandom);
    op.dont_care = 1'($urandom);
    op.later = 1'($urandom);
    if (TCAM && op.search) op.masked = $urandom_range(0, 2) == 0;
    op.result_flip = search_op(op) && op.compare && $urandom_range(0, 3) == 0 ? random_result_flip() : '0;
    return op;
  endfunction

  int last_issue;

  // Distinct words, so every read sees its own write
  task automatic distinct_words(output op_t coordinate[8]);
    for (int a = 0; a < 8; a++) begin
      bit unique_word;
      do begin
        coordinate[a] = random_op();
        unique_word   = 1;
        for (int b = 0; b < a; b++) begin
          if (spec_address(
                  coordinate[a].bank, coordinate[a].row, coordinate[a].col
              ) == spec_address(
                  coordinate[b].bank, coordinate[b].row, coordinate[b].col
              ))
            unique_word = 0;
        end
      end while (!unique_word);
    end
  endtask

  task automatic start_run(input bit test, input bit invalid);
    user_bg_a = random_word();
    user_bg_b = random_word();
    user_mask = random_word();
    drive_idle();
    run_start = 1;
    collar_test = test;
    collar_invalid = invalid;
    repeat (3) drive_idle();
  endtask

  task automatic issue(input op_t op);
    drive_op(op);
    last_issue = cycle;
  endtask

  // pass_end falls in the cycle after the last fail return register
  task automatic end_pass();
    while (cycle < last_issue + 4 + LATENCY) drive_idle();
    @(negedge clk);
    tb_valid = 0;
    pass_end = 1;
    drive_idle();
    collar_active = 0;
    drive_idle();
    collar_test = 0;
    collar_invalid = 0;
    run_transparent = 0;
    run_ecc = 0;
    pass_predict = 0;
    drive_idle();
  endtask

  // The prediction pass ends like any pass, and the test pass's slot 0
  // follows three cycles after its pass_end
  task automatic end_prediction();
    while (cycle < last_issue + 4 + LATENCY) drive_idle();
    @(negedge clk);
    tb_valid = 0;
    pass_end = 1;
    drive_idle();
    pass_predict = 0;
    drive_idle();
    drive_idle();
  endtask

  // Ring master: chain of the group's collars, this one at position COLLAR
  function automatic int register_length(logic [2:0] register);
    case (register)
      3'd1: return 16;
      3'd4, 3'd6: return 32;
      default: return 64;
    endcase
  endfunction

  task automatic ring_scan(input logic [2:0] register, input bit select_in,
                           input logic [63:0] value_in, input bit update,
                           output logic [63:0] value_out, input string what);
    int length;
    int chain;
    int select_at[POSITIONS];
    int data_at[POSITIONS];
    int at;
    logic [63:0] snapshot;
    bit hold;
    bit in_image[];
    bit capture_image[];
    bit out_image[];

    @(negedge clk);
    hold = model_hold;
    length = hold && register != 3'd0 ? register_length(register) : 1;
    snapshot = length > 1 ? register_image(register) : '0;
    ring_cmd = 2'd1;
    ring_reg = register;

    at = 0;
    for (int k = 0; k < POSITIONS; k++) begin
      select_at[k] = at;
      data_at[k]   = at + 1;
      at += 1 + (k == COLLAR ? length : 1);
    end
    chain = at;
    in_image = new[chain];
    capture_image = new[chain];
    out_image = new[chain];
    for (int p = 0; p < chain; p++) begin
      in_image[p] = 0;
      capture_image[p] = 0;
    end
    in_image[select_at[COLLAR]] = select_in;
    capture_image[select_at[COLLAR]] = hold;
    if (length > 1) begin
      for (int i = 0; i < length; i++) begin
        in_image[data_at[COLLAR]+length-1-i] = value_in[i];
        capture_image[data_at[COLLAR]+length-1-i] = snapshot[i];
      end
    end

    for (int t = 0; t < chain; t++) begin
      @(negedge clk);
      out_image[t] = ring_chain[POSITIONS];
      ring_cmd = 2'd2;
      ring_si = in_image[chain-1-t];
    end
    @(negedge clk);
    ring_si = 1'($urandom);
    if (update) begin
      ring_cmd = 2'd3;
      update_select = select_in;
      update_value = value_in;
      @(negedge clk);
    end
    ring_cmd  = 2'd0;
    ring_reg  = 3'($urandom);

    value_out = '0;
    for (int p = 0; p < chain; p++) begin
      if (out_image[chain-1-p] != capture_image[p]) begin
        fail($sformatf(
             "%s: ring position %0d captured %0b, expected %0b",
             what,
             p,
             out_image[chain-1-p],
             capture_image[p]
             ));
        break;
      end
    end
    if (length > 1) begin
      for (int i = 0; i < length; i++)
      value_out[i] = out_image[chain-1-(data_at[COLLAR]+length-1-i)];
    end
  endtask

  task automatic ring_select(input bit select_in);
    logic [63:0] ignored;
    ring_scan(3'd0, select_in, '0, 1, ignored, "select scan");
  endtask

  task automatic ring_write(input logic [2:0] register, input logic [63:0] value);
    logic [63:0] ignored;
    ring_select(1);
    ring_scan(register, 1, value, 1, ignored, $sformatf("write of register %0d", register));
  endtask

  // A read compares every captured bit with the reference snapshot
  task automatic check_register(input logic [2:0] register, input string what);
    logic [63:0] ignored;
    ring_select(1);
    ring_scan(register, 1, '0, 0, ignored, what);
  endtask

  // Ordinary runs
  task automatic ordinary_tests();
    op_t op;
    logic [63:0] value;
    logic [31:0] signature_before;

      // Registers after reset, shape and repair hook
      check_register(3'd1, "status after reset");
      check_register(3'd2, "exec status after reset");
      check_register(3'd3, "diagnosis after reset");
      check_register(3'd4, "signature after reset");
      check_register(3'd5, "resource");
      ring_write(3'd5, {$urandom, $urandom});
      repeat (3) drive_idle();
      check_register(3'd5, "resource after write");
      ring_write(3'd4, {32'd0, $urandom});
      check_register(3'd4, "seeded signature");

      // Deselected collar takes the bypass
      ring_select(0);
      ring_scan(3'd2, 0, '0, 0, value, "bypass capture");

      // Run 1: another collar's pass, then random operations with failures
      start_run(1, 0);
      for (int i = 0; i < 20; i++) begin
        op = random_op();
        drive_op(op);
      end
      collar_active = 1;
      fork
        begin
          for (int i = 0; i < 500; i++) begin
            if ($urandom_range(0, 4) == 0) drive_idle();
            else issue(random_op());
          end
        end
        begin
          repeat (20) @(negedge clk);
          check_register(3'd2, "exec status in test");
          signature_before = model_signature;
          ring_write(3'd1, 64'h40);
          ring_write(3'd4, {32'd0, $urandom});
          ring_write(3'd5, {$urandom, $urandom});
          check_register(3'd1, "status after refused clear");
          check_register(3'd2, "exec status in test");
        end
      join
      op = random_op();
      op.write = 0;
      op.compare = 1;
      op.flip = random_flip();
      issue(op);
      end_pass();
      check_register(3'd1, "status after failing run");
      check_register(3'd2, "exec status after failing run");
      check_register(3'd3, "diagnosis after failing run");
      check_register(3'd4, "signature after failing run");
      if (!model_fail || !model_done || model_pass) fail("failing run did not end failed");

      // Run 2: March-like elements that must pass
      ring_write(3'd4, {32'd0, $urandom});
      start_run(1, 0);
      collar_active = 1;
      begin
        op_t coordinate[8];
        logic [2:0] background;
        bit polarity;
        background = 3'($urandom_range(0, 5));
        polarity   = 1'($urandom);
        distinct_words(coordinate);
        if (T == 0) begin
          coordinate[0].bank = 2'd1;
          coordinate[0].row  = 10'h1FE;
          coordinate[0].col  = 3'd1;
        end
        for (int element = 0; element < 5; element++) begin
          if (element == 3 && !HAS_MASK) break;
          for (int a = 0; a < 8; a++) begin
            op = coordinate[a];
            op.bg = background;
            op.element = 5'(element);
            op.repeat_index = 4'(element);
            op.flip = '0;
            op.clean = 1;
            op.masked = 0;
            op.example = 0;
            case (element)
              0: begin
                op.write = 1;
                op.compare = 0;
                op.pol = polarity;
                op.operation = 0;
                op.example = T == 0 && a == 0 && !polarity && background == 0;
                issue(op);
              end
              1, 2: begin
                op.write = 0;
                op.compare = 1;
                op.pol = element == 1 ? polarity : !polarity;
                op.operation = 0;
                issue(op);
                op.compare   = 0;
                op.operation = 1;
                issue(op);
                if (element == 1) begin
                  op.write = 1;
                  op.pol = !polarity;
                  op.operation = 2;
                  issue(op);
                end
              end
              3: begin
                op.write = 1;
                op.compare = 0;
                op.masked = 1;
                op.pol = polarity;
                issue(op);
              end
              default: begin
                op.write = 0;
                op.compare = 1;
                op.masked = 1;
                op.pol = polarity;
                issue(op);
              end
            endcase
            if ($urandom_range(0, 5) == 0) drive_idle();
          end
        end
        if (T == 0) begin
          op = coordinate[0];
          op.write = 1;
          op.compare = 0;
          op.masked = 0;
          op.bg = 0;
          op.pol = 0;
          op.flip = '0;
          op.clean = 0;
          op.example = 1;
          issue(op);
        end
      end
      end_pass();
      check_register(3'd1, "status after passing run");
      check_register(3'd2, "exec status after passing run");
      check_register(3'd3, "diagnosis after passing run");
      check_register(3'd4, "signature after passing run");
      if (model_fail || !model_pass) fail("passing run did not pass");

      // Run 3: invalid test
      start_run(0, 1);
      repeat (10) drive_idle();
      end_pass();
      check_register(3'd1, "status after invalid run");
      check_register(3'd2, "exec status after invalid run");
      if (!model_invalid || !model_done) fail("invalid run not reported");

      // Clear out of test, then a run start that does not enable the collar
      signature_before = model_signature;
      ring_write(3'd1, 64'h40);
      check_register(3'd1, "status after clear");
      check_register(3'd2, "exec status after clear");
      check_register(3'd3, "diagnosis after clear");
      check_register(3'd4, "signature after clear");
      if (model_signature != signature_before) fail("clear changed the signature");
      start_run(1, 0);
      collar_active = 1;
      op = random_op();
      op.write = 0;
      op.compare = 1;
      op.flip = random_flip();
      issue(op);
      end_pass();
      start_run(0, 0);
      end_pass();
      check_register(3'd1, "status kept by a run without the collar");

      // Run 4: reset in mid-run, then a short run
      start_run(1, 0);
      collar_active = 1;
      for (int i = 0; i < 40; i++) issue(random_op());
      rst_n = 0;
      for (int i = 0; i < 3; i++) issue(random_op());
      @(negedge clk);
      rst_n = 1;
      collar_active = 0;
      collar_test = 0;
      repeat (2) drive_idle();
      for (logic [2:0] register = 1; register <= 5; register++)
      check_register(register, "after reset");
      start_run(1, 0);
      collar_active = 1;
      for (int i = 0; i < 60; i++) issue(random_op());
      end_pass();
      check_register(3'd1, "status after the run following reset");
      check_register(3'd3, "diagnosis after the run following reset");
  endtask

  // Transparent runs on the bench's own program, which ends at polarity 0:
  // up(r0,w1) up(r1,r1',w0) down(r0,r0,w1,r1) down(r1,w0) up(r0), where r1'
  // is not compared
  localparam int PROGRAM_ELEMENTS = 5;
  localparam int PROGRAM_OPS[PROGRAM_ELEMENTS] = '{2, 3, 4, 2, 1};
  localparam int PROGRAM_FIRST_WRITE[PROGRAM_ELEMENTS] = '{1, 2, 2, 1, -1};
  localparam bit PROGRAM_DOWN[PROGRAM_ELEMENTS] = '{0, 0, 1, 1, 0};
  localparam bit [3:0] PROGRAM_WRITE[PROGRAM_ELEMENTS] = '{
      4'b0010, 4'b0100, 4'b0100, 4'b0010, 4'b0000
  };
  localparam bit [3:0] PROGRAM_POLARITY[PROGRAM_ELEMENTS] = '{
      4'b0010, 4'b0011, 4'b1100, 4'b0001, 4'b0000
  };
  localparam bit [3:0] PROGRAM_COMPARE[PROGRAM_ELEMENTS] = '{
      4'b0000, 4'b0000, 4'b1010, 4'b0000, 4'b0000
  };
  localparam int GAP_BASE = 3 + LATENCY;

  // Fault cases of a transparent run
  localparam int FAULT_NONE = 0;
  localparam int FAULT_COMPARED = 1;
  localparam int FAULT_UNCOMPARED = 2;
  localparam int FAULT_PREDICTION = 3;

  bit transparent_mode;
  bit ecc_mode;

  // Transparent runs below are ECC runs when this is set
  bit ecc_run = 0;

  function automatic logic [AW-1:0] word_address(op_t op);
    logic [15:0] address = spec_address(op.bank, op.row, op.col);
    return address[AW-1:0];
  endfunction

  function automatic op_t program_op(op_t coordinate, int element, int operation);
    op_t op = coordinate;
    op.write = PROGRAM_WRITE[element][operation];
    op.pol = PROGRAM_POLARITY[element][operation];
    op.compare = PROGRAM_COMPARE[element][operation];
    op.first = operation == 0;
    op.masked = 0;
    op.element = 5'(element + 1);
    op.operation = 3'(operation);
    op.repeat_index = '0;
    op.bg = 3'($urandom_range(0, 5));
    op.flip = '0;
    op.clean = 1;
    op.example = 0;
    return op;
  endfunction

  // One transparent run over eight words. The fault flips one read that
  // is not a first read, so the words still end as found. A run aborted
  // after abort_after operations of its test pass ends without pass_end.
  task automatic transparent_run(input int fault, input int abort_after);
    op_t coordinate[8];
    op_t op;
    logic [DW-1:0] found[8];
    int operations;
    bit aborted;

    distinct_words(coordinate);
    run_transparent = 1;
    run_ecc = ecc_run;
    pass_predict = 1;
    start_run(1, 0);
    collar_active = 1;

    // The functional side writes until the pins switch, and its last write
    // reaches the array I cycles later
    repeat (4) drive_idle();
    for (int a = 0; a < 8; a++) found[a] = g_mem.u_sram.array[word_address(coordinate[a])];

    // Prediction pass: the reads alone, back to back
    for (int element = 0; element < PROGRAM_ELEMENTS; element++) begin
      for (int n = 0; n < 8; n++) begin
        int a = PROGRAM_DOWN[element] ? 7 - n : n;
        for (int operation = 0; operation < PROGRAM_OPS[element]; operation++) begin
          if (PROGRAM_WRITE[element][operation]) continue;
          op = program_op(coordinate[a], element, operation);
          op.compare = 0;
          if (fault == FAULT_PREDICTION && element == 2 && a == 4 && operation == 1) begin
            op.flip = random_flip();
            op.clean = 0;
          end
          issue(op);
        end
      end
    end
    end_prediction();
    check_register(3'd6, "prediction after the prediction pass");
    check_register(3'd4, "signature after the prediction pass");
    check_register(3'd1, "status after the prediction pass");
    if (model_done || model_altered) fail("prediction pass set done or altered");

    // Test pass, with the gap in front of each first write
    operations = 0;
    aborted = 0;
    for (int element = 0; element < PROGRAM_ELEMENTS && !aborted; element++) begin
      for (int n = 0; n < 8 && !aborted; n++) begin
        int a = PROGRAM_DOWN[element] ? 7 - n : n;
        for (int operation = 0; operation < PROGRAM_OPS[element]; operation++) begin
          if (abort_after >= 0 && operations == abort_after) begin
            aborted = 1;
            break;
          end
          if (operation == PROGRAM_FIRST_WRITE[element]) begin
            repeat (GAP_BASE > operation ? GAP_BASE - operation : 0) drive_idle();
          end
          op = program_op(coordinate[a], element, operation);
          op.grade = ecc_run && element == 0 && operation == 0;
          if (fault == FAULT_COMPARED && element == 2 && a == 3 && operation == 1
              || fault == FAULT_UNCOMPARED && element == 1 && a == 5 && operation == 1) begin
            op.flip = random_flip();
            op.clean = 0;
          end
          issue(op);
          operations++;
        end
      end
    end

    if (aborted) begin
      while (cycle < last_issue + 5 + LATENCY) drive_idle();
      collar_active = 0;
      drive_idle();
      collar_test = 0;
      run_transparent = 0;
      run_ecc = 0;
      drive_idle();
      return;
    end

    drive_check();
    last_issue = cycle;
    for (int a = 0; a < 8; a++) begin
      if (g_mem.u_sram.array[word_address(coordinate[a])] !== found[a])
        fail($sformatf("transparent run left word %0d changed", a));
    end
    end_pass();
  endtask

  // Random transparent traffic in a prediction and a test pass, with first
  // reads, signature checks and read faults anywhere
  task automatic transparent_random(input int length);
    run_transparent = 1;
    run_ecc = ecc_run;
    pass_predict = 1;
    start_run(1, 0);
    collar_active = 1;
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < length; i++) begin
        op_t op;
        case ($urandom_range(0, 9))
          0: drive_idle();
          1: begin
            drive_check();
            last_issue = cycle;
          end
          default: begin
            op = random_op();
            if (pass_predict) op.write = 0;
            if (!op.write) begin
              op.first = $urandom_range(0, 2) == 0;
              op.grade = ecc_run && !pass_predict && op.first && $urandom_range(0, 1) == 0;
              op.compare = !pass_predict && !op.first && $urandom_range(0, 3) != 0;
              op.flip = $urandom_range(0, 5) == 0 ? random_flip() : '0;
            end
            issue(op);
          end
        endcase
      end
      if (pass == 0) end_prediction();
    end
    drive_check();
    last_issue = cycle;
    end_pass();
  endtask

  task automatic transparent_tests();
    check_register(3'd1, "status after reset");
    check_register(3'd6, "prediction after reset");
    ring_write(3'd4, {32'd0, $urandom});

    // Fault-free run: base, gap, write-back, prediction and a passing check
    transparent_run(FAULT_NONE, -1);
    check_register(3'd1, "status after a passing transparent run");
    check_register(3'd2, "exec status after a passing transparent run");
    check_register(3'd3, "diagnosis after a passing transparent run");
    check_register(3'd4, "signature after a passing transparent run");
    check_register(3'd6, "prediction after a passing transparent run");
    if (!model_done || !model_pass || model_fail || model_signature_fail || model_altered)
      fail("passing transparent run did not end passed");
    if (model_signature != model_prediction || model_prediction == 0)
      fail("passing transparent run ended with a signature unlike its prediction");

    // PREDICTION is read only
    ring_write(3'd6, {$urandom, $urandom});
    check_register(3'd6, "prediction after a refused write");

    // A compared read fails, and so does the signature check
    transparent_run(FAULT_COMPARED, -1);
    check_register(3'd1, "status after a failing compare");
    check_register(3'd2, "exec status after a failing compare");
    check_register(3'd3, "diagnosis after a failing compare");
    if (!model_fail || !model_signature_fail || model_pass)
      fail("failing compare of a transparent run not reported");

    // Faults seen only by the signature leave EXEC_STATUS and DIAGNOSIS alone
    transparent_run(FAULT_UNCOMPARED, -1);
    check_register(3'd1, "status after a read fault without compare");
    check_register(3'd2, "exec status after a read fault without compare");
    check_register(3'd3, "diagnosis after a read fault without compare");
    if (model_fail || !model_signature_fail || model_pass)
      fail("signature-only fault not reported as a signature failure");
    transparent_run(FAULT_PREDICTION, -1);
    check_register(3'd1, "status after a prediction pass fault");
    check_register(3'd6, "prediction after a prediction pass fault");
    if (model_fail || !model_signature_fail) fail("prediction fault not reported");

    // The STATUS clear takes signature_fail and altered
    ring_write(3'd1, 64'h40);
    check_register(3'd1, "status after clear");

    // Aborts: in the test pass after a write, then before any write
    transparent_run(FAULT_NONE, 12);
    check_register(3'd1, "status after an abort in the test pass");
    if (!model_altered || model_done) fail("abort after a write did not leave altered");
    ring_write(3'd1, 64'h40);
    check_register(3'd1, "status after clearing altered");
    transparent_run(FAULT_NONE, 0);
    check_register(3'd1, "status after an abort before any write");
    transparent_run(FAULT_NONE, 30);
    check_register(3'd1, "status after a second abort");

    // A run start with the collar enabled clears altered, and an ordinary
    // run leaves PREDICTION alone
    start_run(1, 0);
    check_register(3'd1, "status at the start of an ordinary run");
    collar_active = 1;
    for (int i = 0; i < 200; i++) issue(random_op());
    end_pass();
    check_register(3'd1, "status after an ordinary run");
    check_register(3'd4, "signature after an ordinary run");
    check_register(3'd6, "prediction after an ordinary run");

    // Random transparent traffic
    for (int run = 0; run < 4; run++) begin
      transparent_random(300);
      for (logic [2:0] register = 1; register <= 6; register++)
      check_register(register, "after random transparent traffic");
    end
  endtask

  // ECC runs on the bench's own operations. Every read is compared, and an
  // ECC run holds no masked operation.
  function automatic op_t ecc_op(op_t coordinate, bit write, bit polarity,
                                 logic [2:0] background);
    op_t op = coordinate;
    op.write = write;
    op.compare = !write;
    op.masked = 0;
    op.pol = polarity;
    op.bg = background;
    op.first = 0;
    op.grade = 0;
    op.element = 5'd1;
    op.operation = write ? 3'd0 : 3'd1;
    op.repeat_index = '0;
    op.flip = '0;
    op.clean = 1;
    op.example = 0;
    return op;
  endfunction

  task automatic ecc_start();
    run_ecc = 1;
    start_run(1, 0);
    collar_active = 1;
  endtask

  task automatic check_ecc_registers(input string what);
    check_register(3'd1, {"status ", what});
    check_register(3'd2, {"exec status ", what});
    check_register(3'd3, {"diagnosis ", what});
    check_register(3'd7, {"ECC register ", what});
  endtask

  function automatic logic [MAX_W-1:0] slice_bit(int slice, int position);
    return MAX_W'(1) << (72 * slice + position);
  endfunction

  // Every background at both polarities: each write carries the encoder's
  // check bits and reads back clean
  task automatic ecc_backgrounds();
    op_t coordinate[8];
    distinct_words(coordinate);
    ecc_start();
    for (int background = 0; background < 6; background++) begin
      for (int polarity = 0; polarity < 2; polarity++) begin
        for (int a = 0; a < 8; a++) issue(ecc_op(coordinate[a], 1, polarity[0], 3'(background)));
        for (int a = 0; a < 8; a++) issue(ecc_op(coordinate[a], 0, polarity[0], 3'(background)));
      end
    end
    end_pass();
    check_ecc_registers("after the backgrounds");
    if (!model_pass || model_corrected || model_ecc != 0) fail("encoded backgrounds did not pass clean");
  endtask

  // One written word read back with the given flips, in a run of its own
  task automatic ecc_case(input string what, input logic [MAX_W-1:0] flip, input int read_class,
                          input bit slice, input logic [7:0] syndrome);
    op_t coordinate[8];
    op_t op;
    distinct_words(coordinate);
    ecc_start();
    op = ecc_op(coordinate[0], 1, 1'($urandom), 3'($urandom_range(0, 5)));
    issue(op);
    op = ecc_op(coordinate[0], 0, op.pol, op.bg);
    op.flip = flip;
    op.clean = 0;
    issue(op);
    end_pass();
    check_ecc_registers(what);
    if (model_ecc[32] != 1 || model_ecc[43:42] != 2'(read_class) || model_ecc[33] != slice
        || model_ecc[41:34] != syndrome || model_ecc[44] != 0)
      fail($sformatf("%s: ECC register %h, expected class %0d slice %0d syndrome %h", what,
                     model_ecc, read_class, slice, syndrome));
    if (model_ecc[15:0] != 16'(read_class == 1) || model_ecc[31:16] != 16'(read_class == 2))
      fail($sformatf("%s: ECC counts %h", what, model_ecc[31:0]));
    if (!model_fail || model_corrected != (read_class == 1) || model_status_fail != (read_class == 2)
        || model_pass != (read_class == 1))
      fail($sformatf("%s: STATUS and fail fields wrong", what));
  endtask

  task automatic ecc_flips();
    for (int s = 0; s < SLICES; s++) begin
      int data_bit = $urandom_range(0, 63);
      int check_bit = $urandom_range(0, 7);
      int other_bit = (data_bit + $urandom_range(1, 70)) % 72;
      ecc_case($sformatf("data bit %0d of slice %0d", data_bit, s), slice_bit(s, data_bit), 1,
               s != 0, SPEC_COLUMN[data_bit]);
      ecc_case($sformatf("check bit %0d of slice %0d", check_bit, s), slice_bit(s, 64 + check_bit),
               1, s != 0, 8'(1 << check_bit));
      ecc_case($sformatf("two bits of slice %0d", s),
               slice_bit(s, data_bit) | slice_bit(s, other_bit), 2, s != 0,
               column_of(data_bit) ^ column_of(other_bit));

      // 07 ^ 0B ^ 13 is 1F, the column of data bit 56
      ecc_case($sformatf("three bits of slice %0d with a column syndrome", s),
               slice_bit(s, 0) | slice_bit(s, 1) | slice_bit(s, 2), 2, s != 0, 8'h1F);
    end
    if (SLICES == 2) begin
      int low = $urandom_range(0, 71);
      int high = $urandom_range(0, 71);
      int other = (high + $urandom_range(1, 70)) % 72;
      ecc_case("one bit in each slice", slice_bit(0, low) | slice_bit(1, high), 1, 0,
               column_of(low));
      ecc_case("one bit in slice 1", slice_bit(1, high), 1, 1, column_of(high));
      ecc_case("one bit in slice 0, two in slice 1",
               slice_bit(0, low) | slice_bit(1, high) | slice_bit(1, other), 2, 1,
               column_of(high) ^ column_of(other));
    end

    // The STATUS clear takes corrected
    ecc_case("a corrected read before the clear", slice_bit(0, 5), 1, 0, SPEC_COLUMN[5]);
    ring_write(3'd1, 64'h40);
    check_register(3'd1, "status after clearing corrected");
  endtask

  // Counts saturate, a write in test is refused, and only a write, an ECC
  // run start with the collar enabled or rst_n clears the register
  task automatic ecc_counts();
    op_t coordinate[8];
    op_t op;
    logic [63:0] kept;
    distinct_words(coordinate);
    ecc_start();
    issue(ecc_op(coordinate[0], 1, 0, 3'd1));
    issue(ecc_op(coordinate[1], 1, 1, 3'd2));
    fork
      begin
        for (int n = 0; n < 65540; n++) begin
          op = ecc_op(coordinate[0], 0, 0, 3'd1);
          op.flip = slice_bit($urandom_range(0, SLICES - 1), $urandom_range(0, 71));
          op.clean = 0;
          issue(op);
        end
        for (int n = 0; n < 65540; n++) begin
          op = ecc_op(coordinate[1], 0, 1, 3'd2);
          op.flip = slice_bit(0, n % 72) | slice_bit(0, (n + 1 + (n / 72) % 71) % 72);
          op.clean = 0;
          issue(op);
        end
      end
      begin
        repeat (300) @(negedge clk);
        ring_write(3'd7, {$urandom, $urandom});
        check_register(3'd7, "ECC register after a write in test");
        if (model_ecc[15:0] == 0) fail("ECC register cleared by a write in test");
      end
    join
    end_pass();
    check_ecc_registers("after saturation");
    if (model_ecc[31:0] != 32'hFFFF_FFFF) fail("ECC counts did not saturate");

    // An ordinary run and a run start without the collar leave it alone
    kept = model_ecc;
    start_run(1, 0);
    collar_active = 1;
    for (int i = 0; i < 100; i++) issue(random_op());
    end_pass();
    run_ecc = 1;
    start_run(0, 0);
    end_pass();
    check_register(3'd7, "ECC register after runs that do not clear it");
    if (model_ecc != kept) fail("ECC register changed by an ordinary run");

    // A write clears it, whatever its data
    ring_write(3'd7, {$urandom, $urandom} | 64'h1);
    check_register(3'd7, "ECC register after a write");
    if (model_ecc != 0) fail("ECC register not cleared by a write");

    // rst_n clears it
    ecc_case("a corrected read before reset", slice_bit(0, 70), 1, 0, 8'h40);
    @(negedge clk);
    rst_n = 0;
    repeat (2) drive_idle();
    rst_n = 1;
    repeat (2) drive_idle();
    check_ecc_registers("after reset");
    if (model_ecc != 0) fail("ECC register not cleared by reset");
  endtask

  // Graded first reads of a transparent ECC run on contents set through the
  // back door: up(r0 graded, r0, w1) up(r1, r1, w0)
  task automatic ecc_graded();
    op_t coordinate[8];
    op_t op;
    logic [MAX_W-1:0] found[8];
    int expected_corrected;
    int program_reads[2] = '{2, 2};
    distinct_words(coordinate);
    run_transparent = 1;
    run_ecc = 1;
    pass_predict = 1;
    start_run(1, 0);
    collar_active = 1;
    repeat (4) drive_idle();

    // Clean codewords but for: 2 one data bit, 3 one check bit, 4 two bits,
    // and on type A 6 one bit of slice 1 and 7 one bit in each slice
    for (int a = 0; a < 8; a++) begin
      logic [MAX_W-1:0] word = '0;
      for (int i = 0; i < DW; i++) word[i] = 1'($urandom);
      word = encoded(word);
      case (a)
        2: word ^= slice_bit(0, 17);
        3: word ^= slice_bit(0, 66);
        4: word ^= slice_bit(0, 3) | slice_bit(0, 40);
        6: if (SLICES == 2) word ^= slice_bit(1, 60);
        7: if (SLICES == 2) word ^= slice_bit(0, 9) | slice_bit(1, 71);
        default: ;
      endcase
      found[a] = word & ((MAX_W'(1) << DW) - 1);
      g_mem.u_sram.array[word_address(coordinate[a])] = found[a][DW-1:0];
    end
    expected_corrected = SLICES == 2 ? 4 : 2;

    for (int predict = 1; predict >= 0; predict--) begin
      for (int element = 0; element < 2; element++) begin
        for (int a = 0; a < 8; a++) begin
          for (int operation = 0; operation < 3; operation++) begin
            if (operation == 2 && predict) continue;
            if (operation == 2) repeat (GAP_BASE - 2) drive_idle();
            op = ecc_op(coordinate[a], operation == 2, element != 0, 3'($urandom_range(0, 5)));
            if (operation == 2) op.pol = element == 0;
            op.element = 5'(element + 1);
            op.operation = 3'(operation);
            op.first = operation == 0;
            op.compare = operation == 1 && !predict;
            op.grade = element == 0 && operation == 0 && !predict;
            issue(op);
          end
        end
      end
      if (predict) end_prediction();
    end
    drive_check();
    last_issue = cycle;
    end_pass();

    for (int a = 0; a < 8; a++) begin
      if (g_mem.u_sram.array[word_address(coordinate[a])] !== found[a][DW-1:0])
        fail($sformatf("transparent ECC run left word %0d changed", a));
    end
    check_ecc_registers("after graded first reads");
    check_register(3'd4, "signature after graded first reads");
    if (!model_pass || model_corrected || model_fail || model_signature_fail)
      fail("graded first reads changed STATUS");
    if (model_ecc[15:0] != 16'(expected_corrected) || model_ecc[31:16] != 16'd1
        || model_ecc[32] != 1 || model_ecc[44] != 1 || model_ecc[43:42] != 2'd1
        || model_ecc[41:34] != SPEC_COLUMN[17]
        || model_ecc[60:45] != spec_address(coordinate[2].bank, coordinate[2].row, coordinate[2].col))
      fail($sformatf("graded first reads: ECC register %h", model_ecc));
  endtask

  // Random ECC traffic with flips of one to three bits and whole words
  task automatic ecc_random(input int length);
    ecc_start();
    for (int i = 0; i < length; i++) begin
      op_t op = random_op();
      op.masked = 0;
      if ($urandom_range(0, 4) == 0) drive_idle();
      else issue(op);
    end
    end_pass();
    check_ecc_registers("after random ECC traffic");
  endtask

  task automatic ecc_tests();
    check_register(3'd7, "ECC register after reset");
    if (!SPEC_ECC[T]) begin
      // No codewords: register 7 reads 0 and ignores writes, and the
      // uncorrectable line follows the fail line. The sequencer marks such a
      // collar invalid in an ECC run, but it must not break if it is driven.
      ring_write(3'd7, {$urandom, $urandom});
      check_register(3'd7, "ECC register after a write");
      run_ecc = 1;
      start_run(1, 0);
      collar_active = 1;
      for (int i = 0; i < 500; i++) issue(random_op());
      end_pass();
      check_register(3'd1, "status after an ordinary run");
      return;
    end

    ecc_backgrounds();
    ecc_flips();
    ecc_graded();
    ecc_counts();
    for (int run = 0; run < 3; run++) ecc_random(400);

    // Transparent ECC runs: graded first reads of random contents, a failing
    // compare, and random traffic
    ecc_run = 1;
    transparent_run(FAULT_NONE, -1);
    check_ecc_registers("after a transparent ECC run");
    transparent_run(FAULT_COMPARED, -1);
    check_ecc_registers("after a transparent ECC run with a failing compare");
    for (int run = 0; run < 2; run++) begin
      transparent_random(300);
      check_ecc_registers("after random transparent ECC traffic");
    end
    ecc_run = 0;

    for (int kind = 0; kind < 4; kind++) begin
      if (ecc_events_seen[kind] == 0) fail($sformatf("no ECC event of kind %0d", kind));
    end
  endtask

  // TCAM runs. A program is a list of ELEM_CFG and ELEM_OPS words, issued
  // over every entry with the flags that the sequencer gives each operation.
  localparam int ENTRIES = 256;
  localparam int MAX_ELEMENTS = 16;

  // TCAM sequence, program 3
  localparam logic [31:0] TCAM_CFG[MAX_ELEMENTS] = '{
      32'h0000_0001, 32'h0000_0002, 32'h0000_0002, 32'h0000_0012,
      32'h0000_0012, 32'h0000_0001, 32'h0100_0001, 32'h0300_0012,
      32'h0300_0002, 32'h0100_0001, 32'h0300_0002, 32'h0100_0001,
      32'h0300_0012, 32'h0300_0012, 32'h0300_0002, 32'h0100_0013
  };
  localparam logic [31:0] TCAM_OPS[MAX_ELEMENTS] = '{
      32'h0000_0000, 32'h0000_0025, 32'h0000_0007, 32'h0000_0025,
      32'h0000_0007, 32'h0000_0005, 32'h0000_000D, 32'h0000_007A,
      32'h0000_0007, 32'h0000_000D, 32'h0000_0025, 32'h0000_000F,
      32'h0000_0050, 32'h0000_0072, 32'h0000_0007, 32'h0000_0072
  };

  // Search elements under user backgrounds, an element polarity of 1 and a
  // search without compare: exact writes of user A, walking keys, hit
  // searches up and down, then invalid entries, don't-care writes of user B
  // and plain searches over them
  localparam int USER_ELEMENTS = 10;
  localparam logic [31:0] USER_CFG[MAX_ELEMENTS] = '{
      32'h0100_8001, 32'h0100_8001, 32'h0300_8002, 32'h0100_8001,
      32'h0300_8012, 32'h0100_8001, 32'h0101_8013, 32'h0000_0001,
      32'h0300_A012, 32'h0300_A002, 0, 0, 0, 0, 0, 0
  };
  localparam logic [31:0] USER_OPS[MAX_ELEMENTS] = '{
      32'h0000_0000, 32'h0000_000D, 32'h0000_0025, 32'h0000_000F,
      32'h0000_0050, 32'h0000_0001, 32'h0000_0250, 32'h0000_0000,
      32'h0000_007A, 32'h0000_0007, 0, 0, 0, 0, 0, 0
  };

  // A fault of a program run: flip the outcome or read word of one
  // operation, or clear the valid bit of one entry before an element
  typedef struct {
    int               element;
    int               entry;
    int               operation;
    logic [OUTCOME_W-1:0] result_flip;
    logic [MAX_W-1:0] read_flip;
    int               invalidate_before;
    int               invalidate_entry;
  } tcam_fault_t;

  localparam tcam_fault_t NO_FAULT = '{-1, -1, -1, '0, '0, -1, -1};

  function automatic op_t tcam_op(int element, int entry, int operation, logic [31:0] cfg,
                                  logic [3:0] nibble, bit dont_care);
    op_t op = random_op();
    op.write = !nibble[0];
    op.compare = nibble[2];
    op.masked = nibble[3];
    op.pol = cfg[16] ^ nibble[1];
    op.bg = cfg[15:13];
    op.bank = '0;
    op.row = 10'(entry);
    op.col = 3'($urandom);
    op.element = 5'(element);
    op.operation = 3'(operation);
    op.repeat_index = '0;
    op.search = cfg[24];
    op.later = cfg[25];
    op.dont_care = cfg[24] && !op.write && !op.masked && dont_care;
    op.first = 0;
    op.grade = 0;
    op.flip = '0;
    op.result_flip = '0;
    op.clean = 1;
    op.example = 0;
    return op;
  endfunction

  task automatic tcam_program(input int elements, input logic [31:0] cfg[MAX_ELEMENTS],
                              input logic [31:0] ops[MAX_ELEMENTS], input tcam_fault_t fault);
    start_run(1, 0);
    collar_active = 1;
    for (int element = 0; element < elements; element++) begin
      int count = int'(cfg[element][3:0]);
      if (element == fault.invalidate_before) begin
        // Every earlier write has reached the array by the next issue
        drive_idle();
        drive_idle();
        g_mem.u_sram.array[fault.invalidate_entry][VALID] = 1'b0;
      end
      for (int n = 0; n < ENTRIES; n++) begin
        int entry = cfg[element][4] ? ENTRIES - 1 - n : n;
        bit dont_care = 0;
        for (int operation = 0; operation < count; operation++) begin
          logic [3:0] nibble = ops[element][4*operation+:4];
          op_t op = tcam_op(element, entry, operation, cfg[element], nibble, dont_care);
          if (element == fault.element && entry == fault.entry && operation == fault.operation)
          begin
            op.result_flip = fault.result_flip;
            op.flip = fault.read_flip;
            op.clean = 0;
          end
          if (element == fault.invalidate_before) op.clean = 0;
          if (op.write) dont_care = op.masked;
          issue(op);
        end
      end
    end
    end_pass();
  endtask

  task automatic check_tcam_registers(input string what);
    check_register(3'd1, {"status ", what});
    check_register(3'd2, {"exec status ", what});
    check_register(3'd3, {"diagnosis ", what});
    check_register(3'd4, {"signature ", what});
  endtask

  // A directed failing search, with the fields that DIAGNOSIS must show
  task automatic tcam_failing(input string what, input tcam_fault_t fault, input int element,
                              input int entry, input int operation, input int low_bit,
                              input int bit_count);
    ring_write(3'd4, {32'd0, $urandom});
    tcam_program(MAX_ELEMENTS, TCAM_CFG, TCAM_OPS, fault);
    check_tcam_registers(what);
    if (!model_fail || model_pass || model_fail_element != 5'(element)
        || model_fail_operation != 3'(operation) || model_fail_address != 16'(entry)
        || model_low_bit != 8'(low_bit) || model_bit_count != 8'(bit_count)
        || model_element_fail != 32'(1) << element)
      fail($sformatf(
           "%s: fail %0b element %0d operation %0d entry %0d low bit %0d count %0d",
           what,
           model_fail,
           model_fail_element,
           model_fail_operation,
           model_fail_address,
           model_low_bit,
           model_bit_count
           ));
  endtask

  // Ordinary March over the 65-bit entries under every background:
  // up(w0) up(r0,w1) down(r1,w0) up(r0)
  localparam logic [31:0] MARCH_CFG[MAX_ELEMENTS] = '{
      32'h0000_0001, 32'h0000_0002, 32'h0000_0012, 32'h0000_0001,
      0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0
  };
  localparam logic [31:0] MARCH_OPS[MAX_ELEMENTS] = '{
      32'h0000_0000, 32'h0000_0025, 32'h0000_0007, 32'h0000_0005,
      0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0
  };

  task automatic tcam_march();
    for (int background = 0; background < 6; background++) begin
      logic [31:0] cfg[MAX_ELEMENTS] = MARCH_CFG;
      for (int element = 0; element < 4; element++) begin
        cfg[element][15:13] = 3'(background);
        cfg[element][16] = background % 2 == 1;
      end
      tcam_program(4, cfg, MARCH_OPS, NO_FAULT);
      if (model_fail || !model_pass) fail($sformatf("March on background %0d failed", background));
    end
    check_tcam_registers("after the March runs");
  endtask

  // Functional side: entries written and searched through the collar's pins
  task automatic tcam_functional();
    logic [KEY_W-1:0] key = $urandom;
    func_directed = 1;
    @(negedge clk);
    func_search = 0;
    func_me = 1;
    func_we = 1;
    for (int entry = 0; entry < 6; entry++) begin
      func_addr = AW'(entry);
      func_wdata = '0;
      if (entry == 5) func_wdata = DW'({1'b1, 32'hFFFF_FFFF, key});
      @(negedge clk);
    end
    func_me = 0;
    func_we = 0;
    func_search = 1;
    func_key = key;
    @(negedge clk);
    func_search = 0;
    func_key = ~key;
    repeat (LATENCY) @(negedge clk);
    if (model_hit !== 1'b1 || model_index !== 8'd5)
      fail($sformatf("functional search: hit %0b index %0d, expected a hit at entry 5", model_hit,
                     model_index));
    func_directed = 0;
  endtask

  // Random search traffic: searches, entry writes and ordinary operations on
  // random contents, with outcome and read flips
  task automatic tcam_random(input int length);
    search_mode = 1;
    start_run(1, 0);
    collar_active = 1;
    for (int i = 0; i < length; i++) begin
      if ($urandom_range(0, 5) == 0) drive_idle();
      else issue(random_op());
    end
    end_pass();
    search_mode = 0;
    check_tcam_registers("after random search traffic");
  endtask

  task automatic tcam_tests();
    tcam_fault_t fault;

    check_register(3'd5, "resource of the TCAM");
    tcam_functional();

    // The TCAM sequence passes on a fault-free TCAM, twice, with a random
    // mask and with the mask at 0
    ring_write(3'd4, {32'd0, $urandom});
    tcam_program(MAX_ELEMENTS, TCAM_CFG, TCAM_OPS, NO_FAULT);
    check_tcam_registers("after the TCAM sequence");
    if (model_fail || !model_pass) fail("TCAM sequence failed on a fault-free TCAM");
    start_run(1, 0);
    user_mask = '0;
    collar_active = 1;
    for (int element = 0; element < MAX_ELEMENTS; element++) begin
      for (int n = 0; n < ENTRIES; n++) begin
        int entry = TCAM_CFG[element][4] ? ENTRIES - 1 - n : n;
        bit dont_care = 0;
        for (int operation = 0; operation < int'(TCAM_CFG[element][3:0]); operation++) begin
          op_t op = tcam_op(element, entry, operation, TCAM_CFG[element],
                            TCAM_OPS[element][4*operation+:4], dont_care);
          if (op.write) dont_care = op.masked;
          issue(op);
        end
      end
    end
    end_pass();
    check_tcam_registers("after the TCAM sequence with mask 0");
    if (model_fail || !model_pass) fail("TCAM sequence with mask 0 failed");

    // User backgrounds, polarity, don't-care entries and an uncompared search
    tcam_program(USER_ELEMENTS, USER_CFG, USER_OPS, NO_FAULT);
    check_tcam_registers("after the user search program");
    if (model_fail || !model_pass) fail("user search program failed on a fault-free TCAM");

    // Failing searches. An invalid entry 37 before element 10, up(s0,w1),
    // moves the index of its search to 38, failing index bits 0 and 1.
    fault = NO_FAULT;
    fault.invalidate_before = 10;
    fault.invalidate_entry = 37;
    tcam_failing("entry 37 invalid", fault, 10, 37, 0, 2, 2);

    // A lost hit at the top entry of element 13, down(w1,s1)
    fault = NO_FAULT;
    fault.element = 13;
    fault.entry = 255;
    fault.operation = 1;
    fault.result_flip = 10'h001;
    tcam_failing("hit lost at entry 255", fault, 13, 255, 1, 0, 1);

    // Multi-hit and index bits flipped at entry 200 of element 8
    fault = NO_FAULT;
    fault.element = 8;
    fault.entry = 200;
    fault.operation = 0;
    fault.result_flip = 10'h222;
    tcam_failing("multi-hit and index 7 at entry 200", fault, 8, 200, 0, 1, 3);

    // A walking key that hits: index flips alone are not compared, so the
    // failing bits are hit and multi-hit only
    fault = NO_FAULT;
    fault.element = 11;
    fault.entry = 99;
    fault.operation = 0;
    fault.result_flip = 10'h3FF;
    tcam_failing("walking key hits at entry 99", fault, 11, 99, 0, 0, 2);

    // A failing read of the March part on the valid bit
    fault = NO_FAULT;
    fault.element = 3;
    fault.entry = 128;
    fault.operation = 0;
    fault.read_flip = MAX_W'(1) << VALID;
    tcam_failing("valid bit of entry 128", fault, 3, 128, 0, 64, 1);

    tcam_march();

    // Random traffic with many failing searches
    for (int run = 0; run < 3; run++) tcam_random(800);

    // Reset in the middle of a search element, then the TCAM sequence again
    search_mode = 1;
    start_run(1, 0);
    collar_active = 1;
    for (int i = 0; i < 40; i++) issue(random_op());
    rst_n = 0;
    for (int i = 0; i < 3; i++) issue(random_op());
    @(negedge clk);
    rst_n = 1;
    collar_active = 0;
    collar_test = 0;
    search_mode = 0;
    repeat (2) drive_idle();
    for (logic [2:0] register = 1; register <= 5; register++)
    check_register(register, "after reset in a search element");
    tcam_program(MAX_ELEMENTS, TCAM_CFG, TCAM_OPS, NO_FAULT);
    check_tcam_registers("after the TCAM sequence following reset");
    if (model_fail || !model_pass) fail("TCAM sequence after reset failed");
  endtask

  // Test sequence
  initial begin
    transparent_mode = $test$plusargs("transparent");
    ecc_mode = $test$plusargs("ecc");
    tcam_mode = $test$plusargs("tcam");
    searches_seen = 0;
    search_fails_seen = 0;
    search_hits_seen = 0;
    foreach (ecc_events_seen[kind]) ecc_events_seen[kind] = 0;
    finished = 0;
    errors = 0;
    compares_seen = 0;
    fails_seen = 0;
    rst_n = 0;
    collar_test = 0;
    collar_invalid = 0;
    collar_active = 0;
    run_transparent = 0;
    run_ecc = 0;
    pass_predict = 0;
    model_ecc = '0;
    ring_cmd = 0;
    ring_reg = 0;
    ring_si = 0;
    update_select = 0;
    update_value = '0;
    repair_bundle = 42'($urandom) << 10 ^ 42'($urandom);
    repair_state = 2'($urandom);
    user_bg_a = random_word();
    user_bg_b = random_word();
    user_mask = random_word();
    rdata_flip = '0;
    result_flip = '0;
    drive_result_flip = '0;
    tb_search = 0;
    tb_dont_care = 0;
    tb_later = 0;
    func_search = 0;
    func_key = '0;
    repeat (4) drive_idle();
    rst_n = 1;
    repeat (2) drive_idle();

    // Worked example of the scrambling table
    if (T == 0) begin
      logic [MAX_W-1:0] data;
      data = spec_data(10'h1FE, 3'd1, 3'd0, 0, '0, '0);
      if (spec_address(2'd1, 10'h1FE, 3'd1) != 16'h0025 || !data[3])
        fail("reference model disagrees with the worked example");
    end

    // Paired interleave: value cells on even bit lines, care cells on odd
    // ones and the valid cell on bit line 64
    if (TCAM) begin
      if (spec_data(10'd0, 3'd0, 3'd1, 0, '0, '0) != {1'b0, 32'hFFFF_FFFF, 32'd0}
          || spec_data(10'd1, 3'd0, 3'd1, 0, '0, '0) != {1'b1, 32'd0, 32'hFFFF_FFFF}
          || spec_data(10'd6, 3'd0, 3'd3, 1, '0, '0) != {1'b1, 32'd0, 32'hFFFF_FFFF})
        fail("reference model disagrees with the paired interleave");
    end

    // Only the TCAM collar runs search elements
    if (tcam_mode && !TCAM) begin
      finished = 1;
      wait (0);
    end

    if (tcam_mode) tcam_tests();
    else if (ecc_mode) ecc_tests();
    else if (transparent_mode) transparent_tests();
    else ordinary_tests();

    repeat (10) drive_idle();
    errors += sram_errors;
    if (tcam_mode && TCAM && (searches_seen < 5000 || search_fails_seen < 100
        || search_hits_seen < 2000))
      fail($sformatf(
           "too few searches (%0d), failing searches (%0d) or hits (%0d)",
           searches_seen,
           search_fails_seen,
           search_hits_seen
           ));
    if (compares_seen < 100 || fails_seen < 10)
      fail($sformatf("too few compares (%0d) or failures (%0d)", compares_seen, fails_seen));
    if (transparent_mode && (firsts_seen < 100 || checks_seen < 8 || check_fails_seen < 4))
      fail($sformatf(
           "too few first reads (%0d), signature checks (%0d) or failing checks (%0d)",
           firsts_seen,
           checks_seen,
           check_fails_seen
           ));
    $display("type %0d collar %0d.%0d: %0d compares, %0d failing, %0d errors", T, GROUP, COLLAR,
             compares_seen, fails_seen, errors);
    finished = 1;
  end

endmodule
