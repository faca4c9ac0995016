// Collar registers and their segment of the collar ring. A capture loads the
// addressed register into the shift stage when this collar is selected, and
// the one-bit bypass otherwise. An update writes STATUS, SIGNATURE or
// RESOURCE from the shift stage, or clears ECC, except while the collar is in
// test. The lowest failing bit and the failing-bit count of DIAGNOSIS are
// derived in two stages behind the compare register of the first failing
// read. SIGNATURE is a CRC-32 of whole read words. The end of a prediction
// pass moves it to PREDICTION, and the signature check of the test pass
// compares the two. Types A, B and D add the ECC register.
module cmb_ring_node (
    clk,
    rst_n,
    retimed_rst_n,
    ring_cmd,
    ring_reg,
    ring_si,
    ring_so,
    test_mode,
    run_clear,
    run_invalid,
    run_transparent,
    run_ecc,
    pass_done,
    pass_predict,
    op_received,
    op_element,
    op_operation,
    op_repeat,
    write_received,
    compare_fail,
    compare_uncorrectable,
    check_fail,
    signature_feed,
    signature_flip,
    signature_data,
    signature_mismatch,
    compare_element,
    compare_operation,
    compare_repeat,
    compare_address,
    fail_bits,
    ecc_corrected,
    ecc_failing,
    ecc_slice,
    ecc_syndrome,
    ecc_latent,
    ecc_address,
    repair_bundle,
    repair_state,
    resource_write,
    resource_data
);

  parameter integer MEM_TYPE = 0;

  `include "cmb_memory_map.vh"

  localparam integer DATA_W = cmb_type_width(MEM_TYPE);
  localparam integer REPAIRABLE = cmb_type_repairable(MEM_TYPE);
  localparam integer ECC = cmb_type_ecc(MEM_TYPE);

  // Ring commands and registers
  localparam [1:0] CMD_CAPTURE = 2'd1;
  localparam [1:0] CMD_SHIFT = 2'd2;
  localparam [1:0] CMD_UPDATE = 2'd3;

  localparam [2:0] REG_SELECT = 3'd0;
  localparam [2:0] REG_STATUS = 3'd1;
  localparam [2:0] REG_EXEC_STATUS = 3'd2;
  localparam [2:0] REG_DIAGNOSIS = 3'd3;
  localparam [2:0] REG_SIGNATURE = 3'd4;
  localparam [2:0] REG_RESOURCE = 3'd5;
  localparam [2:0] REG_PREDICTION = 3'd6;
  localparam [2:0] REG_ECC = 3'd7;

  localparam integer SHIFT_W = 64;
  localparam integer STATUS_W = 16;
  localparam integer SIGNATURE_W = 32;

  // Register fields
  localparam integer STATUS_CLEAR = 6;
  localparam integer ELEMENT_W = 5;
  localparam integer OPERATION_W = 3;
  localparam integer REPEAT_W = 4;
  localparam integer ELEMENTS = 32;
  localparam integer BIT_INDEX_W = 8;
  localparam integer REPAIR_LSB = 16;
  localparam integer SYNDROME_W = 8;

  // Fail summary chunks
  localparam integer CHUNK_W = 16;
  localparam integer CHUNK_COUNT_W = 5;
  localparam integer CHUNK_INDEX_W = 4;
  localparam integer CHUNKS = (DATA_W + CHUNK_W - 1) / CHUNK_W;
  localparam integer CHUNK_SLOTS = 16;
  localparam integer PADDED_W = CHUNKS * CHUNK_W;

  // Read-only RESOURCE fields
  localparam integer SHAPE_TWO_PORT = cmb_type_two_port(MEM_TYPE) * 8;
  localparam integer SHAPE_BIT_MASK = cmb_type_bit_mask(MEM_TYPE) * 16;
  localparam integer SHAPE_REPAIRABLE = REPAIRABLE * 32;
  localparam integer SHAPE_BANKS = cmb_type_bank_bits(MEM_TYPE) * 64;
  localparam integer SHAPE_ROWS = cmb_type_row_bits(MEM_TYPE) * 256;
  localparam integer SHAPE_COLUMNS = cmb_type_col_bits(MEM_TYPE) * 4096;
  localparam integer RESOURCE_SHAPE = MEM_TYPE + SHAPE_TWO_PORT + SHAPE_BIT_MASK
      + SHAPE_REPAIRABLE + SHAPE_BANKS + SHAPE_ROWS + SHAPE_COLUMNS;

  input clk;
  input rst_n;
  input retimed_rst_n;

  input [1:0] ring_cmd;
  input [2:0] ring_reg;
  input ring_si;
  output ring_so;

  input test_mode;
  input run_clear;
  input run_invalid;
  input run_transparent;
  /* verilator lint_off UNUSEDSIGNAL */
  input run_ecc;
  /* verilator lint_on UNUSEDSIGNAL */
  input pass_done;
  input pass_predict;

  input op_received;
  input [ELEMENT_W-1:0] op_element;
  input [OPERATION_W-1:0] op_operation;
  input [REPEAT_W-1:0] op_repeat;
  input write_received;

  input compare_fail;
  input compare_uncorrectable;
  input check_fail;
  input signature_feed;
  input signature_flip;
  input [DATA_W-1:0] signature_data;
  output signature_mismatch;
  input [ELEMENT_W-1:0] compare_element;
  input [OPERATION_W-1:0] compare_operation;
  input [REPEAT_W-1:0] compare_repeat;
  input [CMB_LADDR_W-1:0] compare_address;
  input [DATA_W-1:0] fail_bits;

  // Graded read two edges after its compare register, on types A, B and D
  /* verilator lint_off UNUSEDSIGNAL */
  input ecc_corrected;
  input ecc_failing;
  input ecc_slice;
  input [SYNDROME_W-1:0] ecc_syndrome;
  input ecc_latent;
  input [CMB_LADDR_W-1:0] ecc_address;
  /* verilator lint_on UNUSEDSIGNAL */

  input [CMB_REPAIR_W-1:0] repair_bundle;
  input [1:0] repair_state;
  output resource_write;
  output [CMB_REPAIR_W-1:0] resource_data;

  // Ring stages
  reg select_hold_reg;
  reg select_hold_next;
  reg select_stage_reg;
  reg select_stage_next;
  reg bypass_reg;
  reg bypass_next;
  reg [SHIFT_W-1:0] shift_reg;
  reg [SHIFT_W-1:0] shift_next;

  // Registers
  reg done_reg;
  reg done_next;
  reg pass_reg;
  reg pass_next;
  reg fail_reg;
  reg fail_next;
  reg read_fail_reg;
  reg read_fail_next;
  reg corrected_reg;
  reg corrected_next;
  reg invalid_reg;
  reg invalid_next;
  reg signature_fail_reg;
  reg signature_fail_next;
  reg altered_reg;
  reg altered_next;
  reg [ELEMENT_W-1:0] element_reg;
  reg [ELEMENT_W-1:0] element_next;
  reg [OPERATION_W-1:0] operation_reg;
  reg [OPERATION_W-1:0] operation_next;
  reg [REPEAT_W-1:0] repeat_reg;
  reg [REPEAT_W-1:0] repeat_next;
  reg [ELEMENT_W-1:0] fail_element_reg;
  reg [ELEMENT_W-1:0] fail_element_next;
  reg [OPERATION_W-1:0] fail_operation_reg;
  reg [OPERATION_W-1:0] fail_operation_next;
  reg [REPEAT_W-1:0] fail_repeat_reg;
  reg [REPEAT_W-1:0] fail_repeat_next;
  reg [CMB_LADDR_W-1:0] fail_address_reg;
  reg [CMB_LADDR_W-1:0] fail_address_next;
  reg [ELEMENTS-1:0] element_fail_reg;
  reg [ELEMENTS-1:0] element_fail_next;
  reg [BIT_INDEX_W-1:0] low_bit_reg;
  reg [BIT_INDEX_W-1:0] low_bit_next;
  reg [BIT_INDEX_W-1:0] bit_count_reg;
  reg [BIT_INDEX_W-1:0] bit_count_next;
  reg [SIGNATURE_W-1:0] signature_reg;
  reg [SIGNATURE_W-1:0] signature_next;
  reg [SIGNATURE_W-1:0] prediction_reg;
  reg [SIGNATURE_W-1:0] prediction_next;

  // Fail summary pipeline
  reg summary_start_reg;
  reg summary_start_next;
  reg summary_ready_reg;
  reg summary_ready_next;
  reg [CHUNK_SLOTS*CHUNK_COUNT_W-1:0] chunk_count_reg;
  reg [CHUNK_SLOTS*CHUNK_COUNT_W-1:0] chunk_count_next;
  reg [CHUNK_SLOTS-1:0] chunk_any_reg;
  reg [CHUNK_SLOTS-1:0] chunk_any_next;
  reg [CHUNK_SLOTS*CHUNK_INDEX_W-1:0] chunk_low_reg;
  reg [CHUNK_SLOTS*CHUNK_INDEX_W-1:0] chunk_low_next;

  // Ring decode
  wire cmd_capture = ring_cmd == CMD_CAPTURE;
  wire cmd_shift = ring_cmd == CMD_SHIFT;
  wire cmd_update = ring_cmd == CMD_UPDATE;
  wire reg_addressed = ring_reg != REG_SELECT;
  wire path_register = select_hold_reg && reg_addressed;

  // A register update needs this collar selected before the update, and is
  // refused in test for everything but SELECT.
  wire write_refused = test_mode && ring_reg != REG_SELECT;
  wire write_allowed = cmd_update && select_hold_reg && !write_refused;
  wire write_status = write_allowed && ring_reg == REG_STATUS;
  wire write_signature = write_allowed && ring_reg == REG_SIGNATURE;
  wire write_resource = write_allowed && ring_reg == REG_RESOURCE && REPAIRABLE != 0;
  wire status_clear = write_status && shift_reg[STATUS_CLEAR];
  wire clear = run_clear || status_clear;

  // Pass ends, the prediction pass only hands over its signature
  wire test_pass_done = pass_done && !pass_predict;
  wire prediction_done = pass_done && pass_predict;

  // Register images
  // STATUS fail covers the signature check, while the fail fields of
  // EXEC_STATUS and DIAGNOSIS keep to failing reads. In an ECC run STATUS
  // fail takes only uncorrectable reads, and EXEC_STATUS and DIAGNOSIS also
  // take corrected ones. Collars without codewords keep one fail flop.
  wire read_failed = ECC != 0 ? read_fail_reg : fail_reg;
  wire status_corrected = ECC != 0 ? corrected_reg : 1'b0;
  wire [STATUS_W-1:0] status_image = {
    6'd0,
    status_corrected,
    altered_reg,
    signature_fail_reg,
    1'b0,
    repair_state,
    invalid_reg,
    fail_reg || signature_fail_reg,
    pass_reg,
    done_reg
  };
  wire [SHIFT_W-1:0] exec_image = {
    10'd0,
    element_fail_reg,
    invalid_reg,
    read_failed,
    fail_operation_reg,
    fail_element_reg,
    repeat_reg,
    operation_reg,
    element_reg
  };
  wire [SHIFT_W-1:0] diagnosis_image = {
    19'd0,
    bit_count_reg,
    low_bit_reg,
    fail_address_reg,
    fail_repeat_reg,
    fail_operation_reg,
    fail_element_reg,
    read_failed
  };
  wire [SHIFT_W-1:0] resource_image = {6'd0, repair_bundle, RESOURCE_SHAPE[REPAIR_LSB-1:0]};
  wire [SHIFT_W-1:0] ecc_image;

  // Ring segment
  // The shift stage loads only in a capture or a shift through this collar's
  // register, and only then is the addressed image built.
  wire shift_load = path_register && (cmd_capture || cmd_shift);

  always @(*) begin
    select_hold_next = select_hold_reg;
    select_stage_next = select_stage_reg;
    bypass_next = bypass_reg;

    if (cmd_capture) begin
      select_stage_next = select_hold_reg;
      if (!path_register) begin
        bypass_next = 1'b0;
      end
    end

    if (cmd_shift) begin
      select_stage_next = ring_si;
      if (!path_register) begin
        bypass_next = select_stage_reg;
      end
    end

    if (cmd_update) begin
      select_hold_next = select_stage_reg;
    end
  end

  // A capture loads the addressed register. A shift moves toward so, and the
  // top of the addressed length takes the select stage.
  always @(*) begin
    shift_next = shift_reg;
    if (shift_load) begin
      if (cmd_capture) begin
        case (ring_reg)
          REG_STATUS:      shift_next = {{(SHIFT_W - STATUS_W) {1'b0}}, status_image};
          REG_EXEC_STATUS: shift_next = exec_image;
          REG_DIAGNOSIS:   shift_next = diagnosis_image;
          REG_SIGNATURE:   shift_next = {{(SHIFT_W - SIGNATURE_W) {1'b0}}, signature_reg};
          REG_PREDICTION:  shift_next = {{(SHIFT_W - SIGNATURE_W) {1'b0}}, prediction_reg};
          REG_ECC:         shift_next = ecc_image;
          default:         shift_next = resource_image;
        endcase
      end else begin
        shift_next = {1'b0, shift_reg[SHIFT_W-1:1]};
        case (ring_reg)
          REG_STATUS:     shift_next[STATUS_W-1] = select_stage_reg;
          REG_SIGNATURE:  shift_next[SIGNATURE_W-1] = select_stage_reg;
          REG_PREDICTION: shift_next[SIGNATURE_W-1] = select_stage_reg;
          default:        shift_next[SHIFT_W-1] = select_stage_reg;
        endcase
      end
    end
  end

  assign ring_so = path_register ? shift_reg[0] : bypass_reg;

  // Signature and prediction
  // The CRC is linear, so a complemented word moves the step by the CRC of
  // an all-ones word from a zero state. We add that constant instead of
  // inverting the word, which keeps the read data path one level shorter.
  wire [SIGNATURE_W-1:0] signature_crc;
  wire [SIGNATURE_W-1:0] complement_crc;
  wire signature_clear = run_clear && run_transparent;

  cmb_signature_crc #(
      .WIDTH(DATA_W)
  ) u_signature_crc (
      .signature     (signature_reg),
      .word          (signature_data),
      .signature_next(signature_crc)
  );

  cmb_signature_crc #(
      .WIDTH(DATA_W)
  ) u_complement_crc (
      .signature     ({SIGNATURE_W{1'b0}}),
      .word          ({DATA_W{1'b1}}),
      .signature_next(complement_crc)
  );

  wire [SIGNATURE_W-1:0] signature_step = signature_crc
      ^ (signature_flip ? complement_crc : {SIGNATURE_W{1'b0}});

  always @(*) begin
    signature_next  = signature_reg;
    prediction_next = prediction_reg;
    if (write_signature) begin
      signature_next = shift_reg[SIGNATURE_W-1:0];
    end
    if (signature_clear) begin
      signature_next  = {SIGNATURE_W{1'b0}};
      prediction_next = {SIGNATURE_W{1'b0}};
    end else if (prediction_done) begin
      signature_next  = {SIGNATURE_W{1'b0}};
      prediction_next = signature_reg;
    end else if (signature_feed) begin
      signature_next = signature_step;
    end
  end

  assign signature_mismatch = signature_reg != prediction_reg;

  // Status, execution status and first failure
  wire first_fail = compare_fail && (clear || !read_failed);

  always @(*) begin
    done_next = done_reg;
    pass_next = pass_reg;
    fail_next = fail_reg;
    read_fail_next = read_fail_reg;
    corrected_next = corrected_reg;
    invalid_next = invalid_reg;
    signature_fail_next = signature_fail_reg;
    altered_next = altered_reg;
    element_next = element_reg;
    operation_next = operation_reg;
    repeat_next = repeat_reg;
    fail_element_next = fail_element_reg;
    fail_operation_next = fail_operation_reg;
    fail_repeat_next = fail_repeat_reg;
    fail_address_next = fail_address_reg;
    element_fail_next = element_fail_reg;

    if (clear) begin
      done_next = 1'b0;
      pass_next = 1'b0;
      fail_next = 1'b0;
      read_fail_next = 1'b0;
      corrected_next = 1'b0;
      invalid_next = 1'b0;
      signature_fail_next = 1'b0;
      altered_next = 1'b0;
      element_next = {ELEMENT_W{1'b0}};
      operation_next = {OPERATION_W{1'b0}};
      repeat_next = {REPEAT_W{1'b0}};
      fail_element_next = {ELEMENT_W{1'b0}};
      fail_operation_next = {OPERATION_W{1'b0}};
      fail_repeat_next = {REPEAT_W{1'b0}};
      fail_address_next = {CMB_LADDR_W{1'b0}};
      element_fail_next = {ELEMENTS{1'b0}};
    end

    if (run_clear && run_invalid) begin
      done_next = 1'b1;
      invalid_next = 1'b1;
    end

    if (op_received) begin
      element_next = op_element;
      operation_next = op_operation;
      repeat_next = op_repeat;
    end

    if (write_received) begin
      altered_next = 1'b1;
    end

    if (compare_fail) begin
      read_fail_next = 1'b1;
      element_fail_next[compare_element] = 1'b1;
    end

    if (compare_uncorrectable) begin
      fail_next = 1'b1;
    end

    if (compare_fail && !compare_uncorrectable) begin
      corrected_next = 1'b1;
    end

    if (check_fail) begin
      signature_fail_next = 1'b1;
    end

    if (first_fail) begin
      fail_element_next = compare_element;
      fail_operation_next = compare_operation;
      fail_repeat_next = compare_repeat;
      fail_address_next = compare_address;
    end

    if (test_pass_done) begin
      done_next = 1'b1;
      pass_next = !fail_next && !signature_fail_next && !invalid_next;
      altered_next = 1'b0;
    end
  end

  // Fail summary
  // Both stages work only in the cycle that loads them, so the adders and
  // priority searches stay still between summaries.

  // Chunk of the failing bits, zero past the word
  function [CHUNK_W-1:0] fail_chunk;
    input [DATA_W-1:0] bits;
    input integer index;
    reg [PADDED_W-1:0] padded;
    begin
      padded = {PADDED_W{1'b0}};
      padded[DATA_W-1:0] = bits;
      fail_chunk = padded[index*CHUNK_W+:CHUNK_W];
    end
  endfunction

  // Set bits of one chunk, summed as pairs, quads and octets
  function [CHUNK_COUNT_W-1:0] chunk_weight;
    input [CHUNK_W-1:0] chunk;
    reg [CHUNK_COUNT_W-1:0] pair_sum[0:7];
    reg [CHUNK_COUNT_W-1:0] quad_sum[0:3];
    reg [CHUNK_COUNT_W-1:0] octet_sum[0:1];
    integer position;
    begin
      for (position = 0; position < 8; position = position + 1) begin
        pair_sum[position] = {{(CHUNK_COUNT_W - 1) {1'b0}}, chunk[2*position]}
            + {{(CHUNK_COUNT_W - 1) {1'b0}}, chunk[2*position+1]};
      end
      for (position = 0; position < 4; position = position + 1) begin
        quad_sum[position] = pair_sum[2*position] + pair_sum[2*position+1];
      end
      for (position = 0; position < 2; position = position + 1) begin
        octet_sum[position] = quad_sum[2*position] + quad_sum[2*position+1];
      end
      chunk_weight = octet_sum[0] + octet_sum[1];
    end
  endfunction

  // Index of the lowest set bit of one chunk, 0 for none
  function [CHUNK_INDEX_W-1:0] chunk_lowest;
    input [CHUNK_W-1:0] chunk;
    integer position;
    begin
      chunk_lowest = {CHUNK_INDEX_W{1'b0}};
      for (position = CHUNK_W - 1; position >= 0; position = position - 1) begin
        if (chunk[position]) begin
          chunk_lowest = position[CHUNK_INDEX_W-1:0];
        end
      end
    end
  endfunction

  // Sum of the chunk counts
  function [BIT_INDEX_W-1:0] summary_count;
    input [CHUNK_SLOTS*CHUNK_COUNT_W-1:0] counts;
    reg [BIT_INDEX_W-1:0] count_level1[0:7];
    reg [BIT_INDEX_W-1:0] count_level2[0:3];
    reg [BIT_INDEX_W-1:0] count_level3[0:1];
    integer position;
    begin
      for (position = 0; position < 8; position = position + 1) begin
        count_level1[position] = {3'd0, counts[2*position*CHUNK_COUNT_W+:CHUNK_COUNT_W]}
            + {3'd0, counts[(2*position+1)*CHUNK_COUNT_W+:CHUNK_COUNT_W]};
      end
      for (position = 0; position < 4; position = position + 1) begin
        count_level2[position] = count_level1[2*position] + count_level1[2*position+1];
      end
      for (position = 0; position < 2; position = position + 1) begin
        count_level3[position] = count_level2[2*position] + count_level2[2*position+1];
      end
      summary_count = count_level3[0] + count_level3[1];
    end
  endfunction

  // Lowest failing bit: the lowest chunk with a failing bit and its index
  function [BIT_INDEX_W-1:0] summary_low;
    input [CHUNK_SLOTS-1:0] any;
    input [CHUNK_SLOTS*CHUNK_INDEX_W-1:0] lows;
    integer position;
    begin
      summary_low = {BIT_INDEX_W{1'b0}};
      for (position = CHUNK_SLOTS - 1; position >= 0; position = position - 1) begin
        if (any[position]) begin
          summary_low = {position[CHUNK_INDEX_W-1:0], lows[position*CHUNK_INDEX_W+:CHUNK_INDEX_W]};
        end
      end
    end
  endfunction

  // First stage: count and lowest index of each 16-bit chunk. The slots past
  // the word load zero.
  reg [CHUNK_W-1:0] chunk;
  integer chunk_index;

  always @(*) begin
    chunk_count_next = chunk_count_reg;
    chunk_any_next = chunk_any_reg;
    chunk_low_next = chunk_low_reg;
    chunk = {CHUNK_W{1'b0}};

    if (summary_start_reg) begin
      for (chunk_index = 0; chunk_index < CHUNK_SLOTS; chunk_index = chunk_index + 1) begin
        if (chunk_index < CHUNKS) begin
          chunk = fail_chunk(fail_bits, chunk_index);
          chunk_count_next[chunk_index*CHUNK_COUNT_W+:CHUNK_COUNT_W] = chunk_weight(chunk);
          chunk_any_next[chunk_index] = |chunk;
          chunk_low_next[chunk_index*CHUNK_INDEX_W+:CHUNK_INDEX_W] = chunk_lowest(chunk);
        end else begin
          chunk_count_next[chunk_index*CHUNK_COUNT_W+:CHUNK_COUNT_W] = {CHUNK_COUNT_W{1'b0}};
          chunk_any_next[chunk_index] = 1'b0;
          chunk_low_next[chunk_index*CHUNK_INDEX_W+:CHUNK_INDEX_W] = {CHUNK_INDEX_W{1'b0}};
        end
      end
    end
  end

  // Second stage: total count and lowest failing bit
  always @(*) begin
    low_bit_next   = low_bit_reg;
    bit_count_next = bit_count_reg;
    if (clear) begin
      low_bit_next   = {BIT_INDEX_W{1'b0}};
      bit_count_next = {BIT_INDEX_W{1'b0}};
    end else if (summary_ready_reg) begin
      low_bit_next   = summary_low(chunk_any_reg, chunk_low_reg);
      bit_count_next = summary_count(chunk_count_reg);
    end
  end

  // Summary control, cancelled by a clear
  always @(*) begin
    summary_start_next = first_fail;
    summary_ready_next = summary_start_reg && !clear;
  end

  // ECC register
  // A ring write clears it whatever its data, and so does the start of an
  // ECC run.
  generate
    if (ECC != 0) begin : g_ecc
      wire write_ecc = write_allowed && ring_reg == REG_ECC;

      cmb_ecc_register u_ecc_register (
          .clk           (clk),
          .rst_n         (rst_n),
          .clear         (write_ecc || (run_clear && run_ecc)),
          .read_corrected(ecc_corrected),
          .read_failing  (ecc_failing),
          .read_slice    (ecc_slice),
          .read_syndrome (ecc_syndrome),
          .read_latent   (ecc_latent),
          .read_address  (ecc_address),
          .image         (ecc_image)
      );
    end else begin : g_no_ecc
      assign ecc_image = {SHIFT_W{1'b0}};
    end
  endgenerate

  // A RESOURCE update lands in the repair register at the update itself, so
  // a run that starts in the next cycle already sees it. An update that
  // meets the reset is dropped. The retimed copy decides, because rst_n falls
  // between edges and only por_n clears the repair register.
  assign resource_write = write_resource && retimed_rst_n;
  assign resource_data  = shift_reg[REPAIR_LSB+:CMB_REPAIR_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      select_hold_reg <= 1'b0;
      select_stage_reg <= 1'b0;
      bypass_reg <= 1'b0;
      shift_reg <= {SHIFT_W{1'b0}};
      done_reg <= 1'b0;
      pass_reg <= 1'b0;
      fail_reg <= 1'b0;
      read_fail_reg <= 1'b0;
      corrected_reg <= 1'b0;
      invalid_reg <= 1'b0;
      signature_fail_reg <= 1'b0;
      altered_reg <= 1'b0;
      element_reg <= {ELEMENT_W{1'b0}};
      operation_reg <= {OPERATION_W{1'b0}};
      repeat_reg <= {REPEAT_W{1'b0}};
      fail_element_reg <= {ELEMENT_W{1'b0}};
      fail_operation_reg <= {OPERATION_W{1'b0}};
      fail_repeat_reg <= {REPEAT_W{1'b0}};
      fail_address_reg <= {CMB_LADDR_W{1'b0}};
      element_fail_reg <= {ELEMENTS{1'b0}};
      low_bit_reg <= {BIT_INDEX_W{1'b0}};
      bit_count_reg <= {BIT_INDEX_W{1'b0}};
      signature_reg <= {SIGNATURE_W{1'b0}};
      prediction_reg <= {SIGNATURE_W{1'b0}};
      summary_start_reg <= 1'b0;
      summary_ready_reg <= 1'b0;
      chunk_count_reg <= {(CHUNK_SLOTS * CHUNK_COUNT_W) {1'b0}};
      chunk_any_reg <= {CHUNK_SLOTS{1'b0}};
      chunk_low_reg <= {(CHUNK_SLOTS * CHUNK_INDEX_W) {1'b0}};
    end else begin
      select_hold_reg <= select_hold_next;
      select_stage_reg <= select_stage_next;
      bypass_reg <= bypass_next;
      shift_reg <= shift_next;
      done_reg <= done_next;
      pass_reg <= pass_next;
      fail_reg <= fail_next;
      read_fail_reg <= read_fail_next;
      corrected_reg <= corrected_next;
      invalid_reg <= invalid_next;
      signature_fail_reg <= signature_fail_next;
      altered_reg <= altered_next;
      element_reg <= element_next;
      operation_reg <= operation_next;
      repeat_reg <= repeat_next;
      fail_element_reg <= fail_element_next;
      fail_operation_reg <= fail_operation_next;
      fail_repeat_reg <= fail_repeat_next;
      fail_address_reg <= fail_address_next;
      element_fail_reg <= element_fail_next;
      low_bit_reg <= low_bit_next;
      bit_count_reg <= bit_count_next;
      signature_reg <= signature_next;
      prediction_reg <= prediction_next;
      summary_start_reg <= summary_start_next;
      summary_ready_reg <= summary_ready_next;
      chunk_count_reg <= chunk_count_next;
      chunk_any_reg <= chunk_any_next;
      chunk_low_reg <= chunk_low_next;
    end
  end

endmodule
