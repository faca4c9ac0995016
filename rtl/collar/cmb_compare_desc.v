// Compare descriptor line of one memory type in a group. Every collar of the
// type takes the same operation in the same cycle, so we align the
// descriptor of a compared read once for all of them, 2 + I + O stages, and
// regenerate the expected word and logical address at the last stage. In a
// transparent run every read loads the line, because the collars need its
// polarity for the base and the signature. Each collar keeps its own valid
// line and reads these outputs only when its own read is valid. On the types
// that store codewords we encode the check bits of the expected word one
// stage early, so an ECC run only swaps them in at the compare stage. On a
// type with a search port the line also carries the search and later-match
// flags, and a search expects the outcome word that its entry gives.
module cmb_compare_desc (
    clk,
    rst_n,
    tb_valid,
    tb_write,
    tb_compare,
    tb_masked,
    tb_bank,
    tb_row,
    tb_col,
    tb_background,
    tb_polarity,
    tb_element,
    tb_operation,
    tb_repeat,
    tb_first,
    tb_grade,
    tb_search,
    tb_later,
    run_transparent,
    run_ecc,
    type_test,
    user_bg_a,
    user_bg_b,
    user_mask,
    compare_expected,
    compare_address,
    compare_element,
    compare_operation,
    compare_repeat,
    compare_polarity,
    compare_first,
    compare_grade,
    compare_enabled,
    compare_search
);

  parameter integer GROUP = 0;
  parameter integer MEM_TYPE = 0;

  `include "cmb_memory_map.vh"

  parameter integer W = cmb_group_width(GROUP);

  localparam integer AW = cmb_type_addr_bits(MEM_TYPE);
  localparam integer DW = cmb_type_width(MEM_TYPE);
  localparam integer IN_STAGES = cmb_type_in_stages(MEM_TYPE);
  localparam integer OUT_STAGES = cmb_type_out_stages(MEM_TYPE);
  localparam integer ECC = cmb_type_ecc(MEM_TYPE);
  localparam integer SLICES = cmb_type_ecc_slices(MEM_TYPE);
  localparam integer SEARCH = cmb_type_search(MEM_TYPE);

  // Stage 0 is loaded with the collars' input registers (cycle 1), the last
  // stage meets the read data (cycle 2 + I + O).
  localparam integer STAGES = 2 + IN_STAGES + OUT_STAGES;
  localparam integer LAST = STAGES - 1;

  localparam integer ELEMENT_W = 5;
  localparam integer OPERATION_W = 3;
  localparam integer REPEAT_W = 4;
  localparam integer BACKGROUND_W = 3;

  // Descriptor fields
  localparam integer D_MASKED = 0;
  localparam integer D_POLARITY = D_MASKED + 1;
  localparam integer D_BACKGROUND = D_POLARITY + 1;
  localparam integer D_COL = D_BACKGROUND + BACKGROUND_W;
  localparam integer D_ROW = D_COL + CMB_COL_W;
  localparam integer D_BANK = D_ROW + CMB_ROW_W;
  localparam integer D_ELEMENT = D_BANK + CMB_BANK_W;
  localparam integer D_OPERATION = D_ELEMENT + ELEMENT_W;
  localparam integer D_REPEAT = D_OPERATION + OPERATION_W;
  localparam integer D_FIRST = D_REPEAT + REPEAT_W;
  localparam integer D_COMPARE = D_FIRST + 1;
  localparam integer D_GRADE = D_COMPARE + 1;
  localparam integer D_SEARCH = D_GRADE + ECC;
  localparam integer D_LATER = D_SEARCH + 1;
  localparam integer DESC_W = D_SEARCH + 2 * SEARCH;

  input clk;
  input rst_n;

  // Test bus
  input tb_valid;
  input tb_write;
  input tb_compare;
  input tb_masked;
  input [CMB_BANK_W-1:0] tb_bank;
  input [CMB_ROW_W-1:0] tb_row;
  input [CMB_COL_W-1:0] tb_col;
  input [BACKGROUND_W-1:0] tb_background;
  input tb_polarity;
  input [ELEMENT_W-1:0] tb_element;
  input [OPERATION_W-1:0] tb_operation;
  input [REPEAT_W-1:0] tb_repeat;
  input tb_first;
  // Only the types that store codewords grade a first read or encode
  /* verilator lint_off UNUSEDSIGNAL */
  input tb_grade;
  input run_ecc;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only a type with a search port has search elements
  /* verilator lint_off UNUSEDSIGNAL */
  input tb_search;
  input tb_later;
  /* verilator lint_on UNUSEDSIGNAL */
  input run_transparent;

  // Some collar of this type is active and in test
  input type_test;
  input [W-1:0] user_bg_a;
  input [W-1:0] user_bg_b;
  // The group's mask is as wide as its widest word
  /* verilator lint_off UNUSEDSIGNAL */
  input [W-1:0] user_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  output [DW-1:0] compare_expected;
  output [AW-1:0] compare_address;
  output [ELEMENT_W-1:0] compare_element;
  output [OPERATION_W-1:0] compare_operation;
  output [REPEAT_W-1:0] compare_repeat;
  output compare_polarity;
  output compare_first;
  output compare_grade;
  output compare_enabled;
  output compare_search;

  `include "cmb_ecc_code.vh"

  reg [LAST-1:0] load_pipe_reg;
  reg [DESC_W-1:0] desc_pipe_reg[0:LAST];

  wire take_read = tb_valid && type_test && !tb_write && (tb_compare || run_transparent);
  wire [LAST:0] load_line = {load_pipe_reg, take_read};

  wire [D_GRADE-1:0] issue_fields = {
    tb_compare,
    tb_first,
    tb_repeat,
    tb_operation,
    tb_element,
    tb_bank,
    tb_row,
    tb_col,
    tb_background,
    tb_polarity,
    tb_masked
  };
  wire [DESC_W-1:0] issue_desc;

  generate
    if (ECC != 0) begin : g_grade_field
      assign issue_desc = {tb_grade, issue_fields};
    end else if (SEARCH != 0) begin : g_search_fields
      assign issue_desc = {tb_later, tb_search, issue_fields};
    end else begin : g_no_grade_field
      assign issue_desc = issue_fields;
    end
  endgenerate

  // Descriptor alignment
  always @(posedge clk) begin
    if (!rst_n) begin
      load_pipe_reg <= {LAST{1'b0}};
    end else begin
      load_pipe_reg <= load_line[LAST-1:0];
    end
  end

  always @(posedge clk) begin
    if (take_read) begin
      desc_pipe_reg[0] <= issue_desc;
    end
  end

  genvar stage;
  generate
    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_align
      always @(posedge clk) begin
        if (load_line[stage]) begin
          desc_pipe_reg[stage] <= desc_pipe_reg[stage-1];
        end
      end
    end
  endgenerate

  // Expected word and address at the compare stage
  wire [DESC_W-1:0] compare_desc = desc_pipe_reg[LAST];
  wire compare_masked = compare_desc[D_MASKED];
  wire [CMB_BANK_W-1:0] compare_bank = compare_desc[D_BANK+:CMB_BANK_W];
  wire [CMB_ROW_W-1:0] compare_row = compare_desc[D_ROW+:CMB_ROW_W];
  wire [CMB_COL_W-1:0] compare_col = compare_desc[D_COL+:CMB_COL_W];
  wire [DW-1:0] compare_data;

  cmb_data_gen #(
      .MEM_TYPE(MEM_TYPE),
      .WIDTH   (W)
  ) u_compare_data (
      .row       (compare_row),
      .col       (compare_col),
      .background(compare_desc[D_BACKGROUND+:BACKGROUND_W]),
      .polarity  (compare_desc[D_POLARITY]),
      .user_bg_a (user_bg_a),
      .user_bg_b (user_bg_b),
      .data      (compare_data)
  );

  cmb_addr_scramble #(
      .MEM_TYPE(MEM_TYPE)
  ) u_compare_scramble (
      .bank(compare_bank),
      .row (compare_row),
      .col (compare_col),
      .addr(compare_address)
  );

  // A masked read expects the inverse on mask-zero bits
  wire [DW-1:0] line_expected;
  wire [DW-1:0] raw_expected = compare_data ^ (compare_masked ? ~user_mask[DW-1:0] : {DW{1'b0}});

  // Check bits of the expected codeword
  // They are encoded from the descriptor one stage before the compare stage
  // and loaded with it. The complement of the data keeps its check bits, so
  // the generator runs at polarity 0. ECC runs hold no masked operation.
  generate
    if (ECC != 0) begin : g_ecc
      // Only the row, column and background of the descriptor are encoded
      /* verilator lint_off UNUSEDSIGNAL */
      wire [DESC_W-1:0] ahead_desc = desc_pipe_reg[LAST-1];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [DW-1:0] ahead_data;
      reg [SLICES*CMB_ECC_CHECK_W-1:0] check_bits_reg;
      reg [DW-1:0] ecc_expected;
      integer slice;
      integer check_slice;

      cmb_data_gen #(
          .MEM_TYPE(MEM_TYPE),
          .WIDTH   (W)
      ) u_ahead_data (
          .row       (ahead_desc[D_ROW+:CMB_ROW_W]),
          .col       (ahead_desc[D_COL+:CMB_COL_W]),
          .background(ahead_desc[D_BACKGROUND+:BACKGROUND_W]),
          .polarity  (1'b0),
          .user_bg_a (user_bg_a),
          .user_bg_b (user_bg_b),
          .data      (ahead_data)
      );

      // Encoded only in the cycle that loads the compare stage
      always @(posedge clk) begin
        if (load_line[LAST]) begin
          for (check_slice = 0; check_slice < SLICES; check_slice = check_slice + 1) begin
            check_bits_reg[check_slice*CMB_ECC_CHECK_W+:CMB_ECC_CHECK_W] <=
                cmb_ecc_encode(ahead_data[check_slice*CMB_ECC_SLICE_W+:CMB_ECC_DATA_W]);
          end
        end
      end

      always @(*) begin
        ecc_expected = raw_expected;
        for (slice = 0; slice < SLICES; slice = slice + 1) begin
          ecc_expected[slice*CMB_ECC_SLICE_W+CMB_ECC_DATA_W+:CMB_ECC_CHECK_W] =
              check_bits_reg[slice*CMB_ECC_CHECK_W+:CMB_ECC_CHECK_W];
        end
      end

      assign line_expected = run_ecc ? ecc_expected : raw_expected;
      assign compare_grade = compare_desc[D_GRADE];
    end else begin : g_raw
      assign line_expected = raw_expected;
      assign compare_grade = 1'b0;
    end
  endgenerate

  // Expected outcome of a search
  // A hit search expects its own entry as the lowest match, and the entries
  // above it to match too under later-match, except at the top entry. A
  // walking-key search expects a miss and index 0, and the collar leaves the
  // index out of its compare.
  generate
    if (SEARCH != 0) begin : g_search
      localparam integer OUTCOME_HIT = 0;
      localparam integer OUTCOME_MULTI_HIT = 1;
      localparam integer OUTCOME_INDEX = 2;
      localparam integer OUTCOME_W = OUTCOME_INDEX + CMB_INDEX_W;

      wire search = compare_desc[D_SEARCH];
      wire later = compare_desc[D_LATER];
      wire [CMB_INDEX_W-1:0] entry = compare_address[CMB_INDEX_W-1:0];
      wire expect_hit = !compare_masked;
      wire expect_multi_hit = expect_hit && later && entry != {CMB_INDEX_W{1'b1}};
      wire [DW-1:0] search_expected;

      assign search_expected[OUTCOME_HIT] = expect_hit;
      assign search_expected[OUTCOME_MULTI_HIT] = expect_multi_hit;
      assign search_expected[OUTCOME_INDEX+:CMB_INDEX_W] = expect_hit ? entry : {CMB_INDEX_W{1'b0}};
      assign search_expected[DW-1:OUTCOME_W] = {(DW - OUTCOME_W) {1'b0}};

      assign compare_expected = search ? search_expected : line_expected;
      assign compare_search = search;
    end else begin : g_no_search
      assign compare_expected = line_expected;
      assign compare_search   = 1'b0;
    end
  endgenerate

  assign compare_element = compare_desc[D_ELEMENT+:ELEMENT_W];
  assign compare_operation = compare_desc[D_OPERATION+:OPERATION_W];
  assign compare_repeat = compare_desc[D_REPEAT+:REPEAT_W];
  assign compare_polarity = compare_desc[D_POLARITY];
  assign compare_first = compare_desc[D_FIRST];
  assign compare_enabled = compare_desc[D_COMPARE];

endmodule
