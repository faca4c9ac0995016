// RAM collar: functional and test mux, input register, compare and the
// collar's ring registers. In test the input register drives the macro with
// the logical address, write data and mask that we compute from the test bus.
// A valid bit travels 2 + I + O stages to meet the read data, where the
// expected word from the group's descriptor line of this memory type is
// compared and the compare register holds the fail flag and failing bits.
// In a transparent run the first read at an address loads the base register,
// and later writes and compares of the address use the base in place of the
// background. A signature check travels a line of its own and returns the
// SIGNATURE and PREDICTION mismatch in the compare register. Types A, B and D
// store codewords. In an ECC run we encode their write data, grade each
// compare per 72-bit slice, and pass the syndromes one edge after the compare
// register to the ECC register in the ring node. A TCAM collar (type H) also
// muxes the search port. In a search element its writes store an entry of
// value, care and valid bits and its reads are searches, whose outcome word
// of hit, multi-hit and index is compared in place of the read data.
module cmb_ram_collar (
    clk,
    rst_n,
    retimed_rst_n,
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
    tb_sigcheck,
    tb_search,
    tb_dont_care,
    tb_later,
    run_start,
    collar_test,
    collar_invalid,
    collar_active,
    run_transparent,
    run_ecc,
    pass_predict,
    pass_end,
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
    compare_search,
    fail_flag,
    fail_bits,
    fail_uncorrectable,
    ring_cmd,
    ring_reg,
    ring_si,
    ring_so,
    func_me,
    func_we,
    func_addr,
    func_waddr,
    func_wdata,
    func_bmask,
    mem_me,
    mem_we,
    mem_addr,
    mem_waddr,
    mem_wdata,
    mem_bmask,
    mem_rdata,
    mem_test,
    func_search,
    func_key,
    mem_search,
    mem_key,
    mem_hit,
    mem_multi_hit,
    mem_index,
    repair_bundle,
    repair_state,
    resource_write,
    resource_data
);

  parameter integer GROUP = 0;
  parameter integer COLLAR = 0;

  `include "cmb_memory_map.vh"

  parameter integer W = cmb_group_width(GROUP);

  localparam integer MEM_TYPE = cmb_collar_type(GROUP, COLLAR);
  localparam integer AW = cmb_type_addr_bits(MEM_TYPE);
  localparam integer DW = cmb_type_width(MEM_TYPE);
  localparam integer TWO_PORT = cmb_type_two_port(MEM_TYPE);
  localparam integer BIT_MASK = cmb_type_bit_mask(MEM_TYPE);
  localparam integer IN_STAGES = cmb_type_in_stages(MEM_TYPE);
  localparam integer OUT_STAGES = cmb_type_out_stages(MEM_TYPE);
  localparam integer ECC = cmb_type_ecc(MEM_TYPE);
  localparam integer SLICES = cmb_type_ecc_slices(MEM_TYPE);
  localparam integer SEARCH = cmb_type_search(MEM_TYPE);

  // Valid stage 0 is the input register (cycle 1), the last stage meets the
  // read data (cycle 2 + I + O).
  localparam integer STAGES = 2 + IN_STAGES + OUT_STAGES;
  localparam integer LAST = STAGES - 1;

  localparam integer ELEMENT_W = 5;
  localparam integer OPERATION_W = 3;
  localparam integer REPEAT_W = 4;
  localparam integer BACKGROUND_W = 3;

  input clk;
  input rst_n;
  input retimed_rst_n;

  // Test bus
  input tb_valid;
  input tb_write;
  input tb_compare;
  // Only a collar with a bit mask or a search port reads it
  /* verilator lint_off UNUSEDSIGNAL */
  input tb_masked;
  /* verilator lint_on UNUSEDSIGNAL */
  input [CMB_BANK_W-1:0] tb_bank;
  input [CMB_ROW_W-1:0] tb_row;
  input [CMB_COL_W-1:0] tb_col;
  input [BACKGROUND_W-1:0] tb_background;
  input tb_polarity;
  input [ELEMENT_W-1:0] tb_element;
  input [OPERATION_W-1:0] tb_operation;
  input [REPEAT_W-1:0] tb_repeat;
  input tb_sigcheck;
  // Search flags, read only by a collar with a search port. The later-match
  // flag reaches the compare through the descriptor line.
  /* verilator lint_off UNUSEDSIGNAL */
  input tb_search;
  input tb_dont_care;
  input tb_later;
  /* verilator lint_on UNUSEDSIGNAL */
  input run_start;
  input collar_test;
  input collar_invalid;
  input collar_active;
  input run_transparent;
  // A collar without codewords is invalid in an ECC run
  /* verilator lint_off UNUSEDSIGNAL */
  input run_ecc;
  /* verilator lint_on UNUSEDSIGNAL */
  input pass_predict;
  input pass_end;
  input [W-1:0] user_bg_a;
  input [W-1:0] user_bg_b;
  // The group's mask is as wide as its widest word
  /* verilator lint_off UNUSEDSIGNAL */
  input [W-1:0] user_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare descriptor of this memory type, valid with this collar's compare
  input [DW-1:0] compare_expected;
  input [AW-1:0] compare_address;
  input [ELEMENT_W-1:0] compare_element;
  input [OPERATION_W-1:0] compare_operation;
  input [REPEAT_W-1:0] compare_repeat;
  input compare_polarity;
  input compare_first;
  /* verilator lint_off UNUSEDSIGNAL */
  input compare_grade;
  /* verilator lint_on UNUSEDSIGNAL */
  input compare_enabled;
  // Only a collar with a search port compares searches
  /* verilator lint_off UNUSEDSIGNAL */
  input compare_search;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fail return
  output fail_flag;
  output [W-1:0] fail_bits;
  output fail_uncorrectable;

  // Ring
  input [1:0] ring_cmd;
  input [2:0] ring_reg;
  input ring_si;
  output ring_so;

  // Functional side
  input func_me;
  input func_we;
  input [AW-1:0] func_addr;
  input [AW-1:0] func_waddr;
  input [DW-1:0] func_wdata;
  input [DW-1:0] func_bmask;

  // Memory side
  output mem_me;
  output mem_we;
  output [AW-1:0] mem_addr;
  output [AW-1:0] mem_waddr;
  output [DW-1:0] mem_wdata;
  output [DW-1:0] mem_bmask;
  input [DW-1:0] mem_rdata;
  output mem_test;

  // Search port, on every collar so that the group wires one module. A
  // collar without a search port drives its pins at 0 and ignores the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  input func_search;
  input [CMB_KEY_W-1:0] func_key;
  /* verilator lint_on UNUSEDSIGNAL */
  output mem_search;
  output [CMB_KEY_W-1:0] mem_key;
  /* verilator lint_off UNUSEDSIGNAL */
  input mem_hit;
  input mem_multi_hit;
  input [CMB_INDEX_W-1:0] mem_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Repair hooks
  input [CMB_REPAIR_W-1:0] repair_bundle;
  input [1:0] repair_state;
  output resource_write;
  output [CMB_REPAIR_W-1:0] resource_data;

  `include "cmb_ecc_code.vh"

  reg mem_test_reg;
  reg test_me_reg;
  reg test_me_next;
  reg test_we_reg;
  reg test_we_next;
  reg [AW-1:0] test_addr_reg;
  reg [DW-1:0] test_wdata_reg;
  reg [DW-1:0] test_bmask_reg;
  reg [STAGES-1:0] read_pipe_reg;
  reg [STAGES-1:0] check_pipe_reg;
  reg fail_flag_reg;
  reg [DW-1:0] fail_bits_reg;
  reg [DW-1:0] base_reg;

  // Issue side
  // An operation is taken only in test, so the pins never see it otherwise.
  // Every read of a transparent run goes down the line, for the base and the
  // signature.
  wire take = tb_valid && collar_active && collar_test;
  wire take_write = take && tb_write;
  wire take_read = take && !tb_write && (tb_compare || run_transparent);
  wire take_check = tb_sigcheck && collar_active && collar_test;
  wire [AW-1:0] issue_addr;
  wire [DW-1:0] issue_data;
  wire [DW-1:0] issue_bmask;
  wire take_search;
  wire [DW-1:0] entry_data;

  cmb_addr_scramble #(
      .MEM_TYPE(MEM_TYPE)
  ) u_issue_scramble (
      .bank(tb_bank),
      .row (tb_row),
      .col (tb_col),
      .addr(issue_addr)
  );

  cmb_data_gen #(
      .MEM_TYPE(MEM_TYPE),
      .WIDTH   (W)
  ) u_issue_data (
      .row       (tb_row),
      .col       (tb_col),
      .background(tb_background),
      .polarity  (tb_polarity),
      .user_bg_a (user_bg_a),
      .user_bg_b (user_bg_b),
      .data      (issue_data)
  );

  generate
    if (BIT_MASK != 0) begin : g_mask
      assign issue_bmask = tb_masked && !run_transparent ? user_mask[DW-1:0] : {DW{1'b1}};
    end else begin : g_no_mask
      assign issue_bmask = {DW{1'b1}};
    end
  endgenerate

  // Search port
  // A search leaves the read/write port idle. Its key is the value word,
  // with the entry's bit inverted for a walking key and the don't-care bits
  // inverted for a don't-care key. A write of a search element stores the
  // value word with a care word and the valid bit. Without a search the
  // test search pin is 0 and the key holds.
  generate
    if (SEARCH != 0) begin : g_search_issue
      localparam integer ENTRY_CARE = CMB_KEY_W;
      localparam integer ENTRY_VALID = 2 * CMB_KEY_W;
      localparam integer KEY_BIT_W = 5;

      reg test_search_reg;
      reg [CMB_KEY_W-1:0] test_key_reg;
      reg [CMB_KEY_W-1:0] key_next;
      wire [CMB_KEY_W-1:0] value = issue_data[CMB_KEY_W-1:0];
      wire [KEY_BIT_W-1:0] key_bit = issue_addr[KEY_BIT_W-1:0];

      assign take_search = take && tb_search && !tb_write;

      always @(*) begin
        key_next = value;
        if (take_search) begin
          if (tb_masked) begin
            key_next = value ^ ({{(CMB_KEY_W - 1) {1'b0}}, 1'b1} << key_bit);
          end else if (tb_dont_care) begin
            key_next = value ^ ~user_mask[CMB_KEY_W-1:0];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          test_search_reg <= 1'b0;
        end else begin
          test_search_reg <= take_search;
        end
      end

      always @(posedge clk) begin
        if (take_search) begin
          test_key_reg <= key_next;
        end
      end

      assign entry_data[ENTRY_CARE-1:0] = value;
      assign entry_data[ENTRY_VALID-1:ENTRY_CARE] = tb_masked ? user_mask[CMB_KEY_W-1:0]
          : {CMB_KEY_W{1'b1}};
      assign entry_data[ENTRY_VALID] = 1'b1;

      assign mem_search = mem_test_reg ? test_search_reg : func_search;
      assign mem_key = mem_test_reg ? test_key_reg : func_key;
    end else begin : g_no_search_issue
      assign take_search = 1'b0;
      assign entry_data = {DW{1'b0}};
      assign mem_search = 1'b0;
      assign mem_key = {CMB_KEY_W{1'b0}};
    end
  endgenerate

  // Input register
  always @(*) begin
    if (TWO_PORT != 0) begin
      test_me_next = take && !tb_write;
    end else begin
      test_me_next = take && !take_search;
    end
    test_we_next = take_write;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_test_reg <= 1'b0;
      test_me_reg  <= 1'b0;
      test_we_reg  <= 1'b0;
    end else begin
      mem_test_reg <= collar_test;
      test_me_reg  <= test_me_next;
      test_we_reg  <= test_we_next;
    end
  end

  // Write word of an ECC run: each slice's check bits from the encoder. A
  // type without codewords has no slice, and its word is held at least one
  // slice wide only so that the loop elaborates.
  localparam integer CODE_W = DW > CMB_ECC_SLICE_W ? DW : CMB_ECC_SLICE_W;

  function [DW-1:0] encoded_word;
    input [DW-1:0] data;
    reg [CODE_W-1:0] word;
    integer slice;
    begin
      word = {CODE_W{1'b0}};
      word[DW-1:0] = data;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin
        word[slice*CMB_ECC_SLICE_W+CMB_ECC_DATA_W+:CMB_ECC_CHECK_W] =
            cmb_ecc_encode(word[slice*CMB_ECC_SLICE_W+:CMB_ECC_DATA_W]);
      end
      encoded_word = word[DW-1:0];
    end
  endfunction

  // A transparent write puts back the base at its own polarity. The write
  // word is built only when an operation is taken, so the data path stays
  // still between writes.
  wire [DW-1:0] base_data = base_reg ^ {DW{tb_polarity}};

  always @(posedge clk) begin
    if (take) begin
      test_addr_reg <= issue_addr;
    end
    if (take_write) begin
      if (run_transparent) begin
        test_wdata_reg <= base_data;
      end else if (ECC != 0 && run_ecc) begin
        test_wdata_reg <= encoded_word(issue_data);
      end else if (SEARCH != 0 && tb_search) begin
        test_wdata_reg <= entry_data;
      end else begin
        test_wdata_reg <= issue_data;
      end
      test_bmask_reg <= issue_bmask;
    end
  end

  // Pin mux
  // The select is a flop, so functional paths see only this mux.
  assign mem_me = mem_test_reg ? test_me_reg : func_me;
  assign mem_we = mem_test_reg ? test_we_reg : func_we;
  assign mem_addr = mem_test_reg ? test_addr_reg : func_addr;
  assign mem_waddr = mem_test_reg ? test_addr_reg : func_waddr;
  assign mem_wdata = mem_test_reg ? test_wdata_reg : func_wdata;
  assign mem_bmask = mem_test_reg ? test_bmask_reg : func_bmask;
  assign mem_test = mem_test_reg;

  // Compare alignment
  always @(posedge clk) begin
    if (!rst_n) begin
      read_pipe_reg  <= {STAGES{1'b0}};
      check_pipe_reg <= {STAGES{1'b0}};
    end else begin
      read_pipe_reg  <= {read_pipe_reg[STAGES-2:0], take_read};
      check_pipe_reg <= {check_pipe_reg[STAGES-2:0], take_check};
    end
  end

  // Compare stage
  wire read_valid = read_pipe_reg[LAST];
  wire check_valid = check_pipe_reg[LAST];
  wire first_read = read_valid && run_transparent && compare_first;
  wire compare_valid = read_valid && compare_enabled && !first_read;
  wire signature_mismatch;

  // The base feeds a read right behind the first read directly, in the
  // cycle it is loaded, so the transparent choice sits in front of the XOR.
  wire [DW-1:0] base_expected = base_reg ^ {DW{compare_polarity}};
  wire [DW-1:0] expected = run_transparent ? base_expected : compare_expected;
  wire [DW-1:0] compare_diff = compare_valid ? (mem_rdata ^ expected) : {DW{1'b0}};
  wire [DW-1:0] compare_bits;
  wire [DW-1:0] signature_word;
  wire compare_fail;
  wire compare_uncorrectable;
  wire check_fail = check_valid && signature_mismatch;

  always @(posedge clk) begin
    if (!rst_n) begin
      fail_flag_reg <= 1'b0;
      fail_bits_reg <= {DW{1'b0}};
    end else begin
      fail_flag_reg <= compare_fail || check_fail;
      fail_bits_reg <= compare_bits;
    end
  end

  // Search outcome
  // A search compares the outcome word of the macro's results in place of
  // the read data and feeds it to the signature. The index of an expected
  // miss is not compared.
  generate
    if (SEARCH != 0) begin : g_search_compare
      localparam integer OUTCOME_HIT = 0;
      localparam integer OUTCOME_INDEX = 2;
      localparam integer OUTCOME_W = OUTCOME_INDEX + CMB_INDEX_W;

      wire [DW-1:0] outcome = {{(DW - OUTCOME_W) {1'b0}}, mem_index, mem_multi_hit, mem_hit};
      reg  [DW-1:0] search_diff;

      always @(*) begin
        search_diff = {DW{1'b0}};
        if (compare_valid) begin
          search_diff = outcome ^ expected;
          if (!expected[OUTCOME_HIT]) begin
            search_diff[OUTCOME_INDEX+:CMB_INDEX_W] = {CMB_INDEX_W{1'b0}};
          end
        end
      end

      assign compare_bits   = compare_search ? search_diff : compare_diff;
      assign signature_word = compare_search ? outcome : mem_rdata;
    end else begin : g_read_compare
      assign compare_bits   = compare_diff;
      assign signature_word = mem_rdata;
    end
  endgenerate

  // Base word
  always @(posedge clk) begin
    if (first_read) begin
      base_reg <= mem_rdata ^ {DW{compare_polarity}};
    end
  end

  generate
    if (W > DW) begin : g_fail_pad
      assign fail_bits = {{(W - DW) {1'b0}}, fail_bits_reg};
    end else begin : g_fail_full
      assign fail_bits = fail_bits_reg;
    end
  endgenerate

  assign fail_flag = fail_flag_reg;

  // ECC write encoder, compare grades, syndrome stage and event
  wire ecc_corrected;
  wire ecc_failing;
  wire ecc_slice;
  wire [CMB_ECC_CHECK_W-1:0] ecc_syndrome;
  wire ecc_latent;
  wire [CMB_LADDR_W-1:0] ecc_address;

  generate
    if (ECC != 0) begin : g_ecc
      reg [SLICES-1:0] slice_error;
      reg [SLICES-1:0] slice_multiple;
      reg uncorrectable_reg;
      reg [SLICES-1:0] slice_error_reg;
      reg [SLICES-1:0] slice_multiple_reg;
      reg grade_reg;
      reg [AW-1:0] compare_address_reg;
      reg [SLICES*CMB_ECC_CHECK_W-1:0] syndrome_reg;
      reg [SLICES*CMB_ECC_CHECK_W-1:0] syndrome_next;
      reg [SLICES-1:0] slice_corrected_reg;
      reg [SLICES-1:0] slice_corrected_next;
      reg [SLICES-1:0] slice_failing_reg;
      reg [SLICES-1:0] slice_failing_next;
      reg latent_reg;
      reg [AW-1:0] event_address_reg;
      reg [CMB_ECC_SLICE_W-1:0] source;
      reg [CMB_ECC_CHECK_W-1:0] source_syndrome;
      reg [1:0] weight;
      reg event_slice;
      reg [CMB_ECC_CHECK_W-1:0] event_syndrome;
      integer slice;

      // Error bits of each slice: any, and two or more. Only a compared read
      // has any, so the reduction is evaluated for compared reads alone.
      always @(*) begin
        weight = 2'b00;
        slice_error = {SLICES{1'b0}};
        slice_multiple = {SLICES{1'b0}};
        if (compare_valid) begin
          for (slice = 0; slice < SLICES; slice = slice + 1) begin
            weight = cmb_ecc_weight(mem_rdata[slice*CMB_ECC_SLICE_W+:CMB_ECC_SLICE_W]
                ^ expected[slice*CMB_ECC_SLICE_W+:CMB_ECC_SLICE_W]);
            slice_error[slice] = weight[0];
            slice_multiple[slice] = weight[1];
          end
        end
      end

      assign compare_fail = |slice_error;
      assign compare_uncorrectable = run_ecc ? |slice_multiple : compare_fail;

      // Compare register
      always @(posedge clk) begin
        if (!rst_n) begin
          uncorrectable_reg <= 1'b0;
          slice_error_reg <= {SLICES{1'b0}};
          slice_multiple_reg <= {SLICES{1'b0}};
          grade_reg <= 1'b0;
        end else begin
          uncorrectable_reg <= compare_uncorrectable || check_fail;
          slice_error_reg <= slice_error;
          slice_multiple_reg <= slice_multiple;
          grade_reg <= first_read && compare_grade && run_ecc;
        end
      end

      always @(posedge clk) begin
        if (read_valid) begin
          compare_address_reg <= compare_address;
        end
      end

      // Syndrome stage
      // A graded first read takes the syndrome of the base, the word as
      // found, and classes it as the decoder would. A compared read is
      // classed by its count of error bits. A slice without failing bits
      // has the syndrome 0, which we take without the encoder.
      always @(*) begin
        source = {CMB_ECC_SLICE_W{1'b0}};
        source_syndrome = {CMB_ECC_CHECK_W{1'b0}};
        for (slice = 0; slice < SLICES; slice = slice + 1) begin
          syndrome_next[slice*CMB_ECC_CHECK_W+:CMB_ECC_CHECK_W] = {CMB_ECC_CHECK_W{1'b0}};
          if (grade_reg) begin
            source = base_reg[slice*CMB_ECC_SLICE_W+:CMB_ECC_SLICE_W];
            source_syndrome = cmb_ecc_syndrome(source);
            syndrome_next[slice*CMB_ECC_CHECK_W+:CMB_ECC_CHECK_W] = source_syndrome;
            slice_corrected_next[slice] = cmb_ecc_is_column(source_syndrome);
            slice_failing_next[slice] = source_syndrome != {CMB_ECC_CHECK_W{1'b0}}
                && !cmb_ecc_is_column(source_syndrome);
          end else begin
            if (fail_bits_reg[slice*CMB_ECC_SLICE_W+:CMB_ECC_SLICE_W] != {CMB_ECC_SLICE_W{1'b0}}) begin
              source = fail_bits_reg[slice*CMB_ECC_SLICE_W+:CMB_ECC_SLICE_W];
              source_syndrome = cmb_ecc_syndrome(source);
              syndrome_next[slice*CMB_ECC_CHECK_W+:CMB_ECC_CHECK_W] = source_syndrome;
            end
            slice_corrected_next[slice] = run_ecc && slice_error_reg[slice]
                && !slice_multiple_reg[slice];
            slice_failing_next[slice] = run_ecc && slice_multiple_reg[slice];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          slice_corrected_reg <= {SLICES{1'b0}};
          slice_failing_reg   <= {SLICES{1'b0}};
        end else begin
          slice_corrected_reg <= slice_corrected_next;
          slice_failing_reg   <= slice_failing_next;
        end
      end

      always @(posedge clk) begin
        syndrome_reg <= syndrome_next;
        latent_reg <= grade_reg;
        event_address_reg <= compare_address_reg;
      end

      // Event of the read: its class, and the lowest slice of that class
      assign ecc_failing   = |slice_failing_reg;
      assign ecc_corrected = !ecc_failing && |slice_corrected_reg;

      always @(*) begin
        event_slice = 1'b0;
        event_syndrome = syndrome_reg[CMB_ECC_CHECK_W-1:0];
        for (slice = SLICES - 1; slice >= 0; slice = slice - 1) begin
          if (ecc_failing ? slice_failing_reg[slice] : slice_corrected_reg[slice]) begin
            event_slice = slice != 0;
            event_syndrome = syndrome_reg[slice*CMB_ECC_CHECK_W+:CMB_ECC_CHECK_W];
          end
        end
      end

      assign ecc_slice = event_slice;
      assign ecc_syndrome = event_syndrome;
      assign ecc_latent = latent_reg;
      assign ecc_address = {{(CMB_LADDR_W - AW) {1'b0}}, event_address_reg};
      assign fail_uncorrectable = uncorrectable_reg;
    end else begin : g_raw
      assign compare_fail = |compare_bits;
      assign compare_uncorrectable = compare_fail;
      assign ecc_corrected = 1'b0;
      assign ecc_failing = 1'b0;
      assign ecc_slice = 1'b0;
      assign ecc_syndrome = {CMB_ECC_CHECK_W{1'b0}};
      assign ecc_latent = 1'b0;
      assign ecc_address = {CMB_LADDR_W{1'b0}};
      assign fail_uncorrectable = fail_flag_reg;
    end
  endgenerate

  // Collar registers and ring segment
  wire enabled = collar_test || collar_invalid;

  cmb_ring_node #(
      .MEM_TYPE(MEM_TYPE)
  ) u_ring_node (
      .clk                  (clk),
      .rst_n                (rst_n),
      .retimed_rst_n        (retimed_rst_n),
      .ring_cmd             (ring_cmd),
      .ring_reg             (ring_reg),
      .ring_si              (ring_si),
      .ring_so              (ring_so),
      .test_mode            (collar_test),
      .run_clear            (run_start && enabled),
      .run_invalid          (collar_invalid),
      .run_transparent      (run_transparent),
      .run_ecc              (run_ecc),
      .pass_done            (pass_end && collar_active),
      .pass_predict         (pass_predict),
      .op_received          (take),
      .op_element           (tb_element),
      .op_operation         (tb_operation),
      .op_repeat            (tb_repeat),
      .write_received       (take_write && run_transparent),
      .compare_fail         (compare_fail),
      .compare_uncorrectable(compare_uncorrectable),
      .check_fail           (check_fail),
      .signature_feed       (read_valid),
      .signature_flip       (pass_predict && compare_polarity),
      .signature_data       (signature_word),
      .signature_mismatch   (signature_mismatch),
      .compare_element      (compare_element),
      .compare_operation    (compare_operation),
      .compare_repeat       (compare_repeat),
      .compare_address      ({{(CMB_LADDR_W - AW) {1'b0}}, compare_address}),
      .fail_bits            (fail_bits_reg),
      .ecc_corrected        (ecc_corrected),
      .ecc_failing          (ecc_failing),
      .ecc_slice            (ecc_slice),
      .ecc_syndrome         (ecc_syndrome),
      .ecc_latent           (ecc_latent),
      .ecc_address          (ecc_address),
      .repair_bundle        (repair_bundle),
      .repair_state         (repair_state),
      .resource_write       (resource_write),
      .resource_data        (resource_data)
  );

endmodule
