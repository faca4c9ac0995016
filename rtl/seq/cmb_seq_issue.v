// Issue stage of the RAM sequencer. The next-operation stage holds the
// element, repeat, pause, address and operation position of the coming slot
// and moves on by one slot a cycle, with every last flag and the next
// element's descriptor registered a slot ahead, so there is no idle cycle
// at any boundary. The issue register drives the test bus, and a shadow of
// every issued operation is delayed to the fail return register of the
// pass's memory type. Diagnosis elements take datalog credits per address.
// In a transparent run the prediction pass issues only the reads, and the
// test pass puts empty slots before each address's first write and ends on a
// signature check slot. An ECC test pass also marks the first reads of the
// first repeat of its first element with operations for grading. An
// operation of a search element carries the element's search and
// later-match bits, and a hit search whose closest earlier write at its
// address is a don't-care write is marked for the don't-care key.
module cmb_seq_issue #(
    parameter integer GROUP = 0,
    parameter integer CREDIT_DEPTH = 18
) (
    input clk,
    input rst_n,

    input run_start,
    input run_transparent,
    input run_ecc,
    input pass_predict,
    input credit_mode,
    input pass_prime,
    input pass_setup,
    input issue_stop,
    input [2:0] pass_latency,
    input [4:0] pass_collar,
    input [1:0] pass_bank_bits,
    input [3:0] pass_row_bits,
    input [1:0] pass_col_bits,
    output slots_done,
    output [33:0] test_cycle,
    output stalled,

    input  [31:0] slot_map,
    output [ 4:0] fetch_index,
    input  [25:0] fetch_cfg,
    input  [31:0] fetch_ops,
    input  [ 3:0] fetch_log_count,
    input  [23:0] pause0,
    input  [23:0] pause1,
    input  [23:0] pause2,

    output tb_valid,
    output tb_write,
    output tb_compare,
    output tb_masked,
    output [1:0] tb_bank,
    output [9:0] tb_row,
    output [2:0] tb_col,
    output [2:0] tb_background,
    output tb_polarity,
    output [4:0] tb_element,
    output [2:0] tb_operation,
    output [3:0] tb_repeat,
    output tb_first,
    output tb_sigcheck,
    output tb_grade,
    output tb_search,
    output tb_dont_care,
    output tb_later,

    input fail_flag,
    input fail_uncorrectable,
    input [cmb_group_width(GROUP)-1:0] fail_bits,
    input [1:0] credit_return,
    output return_fail,
    output return_uncorrectable,
    output shadow_valid,
    output shadow_loggable,
    output [33:0] shadow_cycle,
    output [4:0] shadow_element,
    output [2:0] shadow_operation,
    output [3:0] shadow_repeat,
    output [7:0] shadow_read_index,
    output [1:0] shadow_bank,
    output [9:0] shadow_row,
    output [2:0] shadow_col,
    output [4:0] shadow_collar,
    output [cmb_group_width(GROUP)-1:0] shadow_fail_bits,
    output shadow_fail
);

  `include "cmb_memory_map.vh"

  localparam integer W = cmb_group_width(GROUP);
  localparam integer MAX_LATENCY = cmb_group_max_latency(GROUP);
  localparam integer SHADOW_DEPTH = 4 + MAX_LATENCY;
  localparam integer ELEMENTS = 32;
  localparam integer CYCLE_W = 34;
  localparam integer PAUSE_W = 24;
  localparam integer CREDIT_W = 8;
  localparam [CREDIT_W-1:0] CREDIT_LOAD = CREDIT_DEPTH[CREDIT_W-1:0];
  localparam integer INDEX_W = 8;

  // Shadow payload: loggable, cycle, element, operation, repeat, read index,
  // bank, row, col
  localparam integer SHADOW_W = 1 + CYCLE_W + 5 + 3 + 4 + INDEX_W + 2 + 10 + 3;

  localparam [2:0] G_IDLE = 3'd0;
  localparam [2:0] G_PAUSE = 3'd1;
  localparam [2:0] G_OPS = 3'd2;
  localparam [2:0] G_GAP = 3'd3;
  localparam [2:0] G_CHECK = 3'd4;

  localparam integer OP_READ = 0;
  localparam integer OP_VALUE = 1;
  localparam integer OP_COMPARE = 2;
  localparam integer OP_MASKED = 3;

  // Element descriptors
  // The pause select acts at prefetch, so the descriptors drop it
  localparam integer DESC_W = 24;

  reg [DESC_W-1:0] cur_cfg_reg;
  reg [31:0] cur_ops_reg;
  reg [3:0] cur_log_reg;
  reg [4:0] cur_index_reg;
  reg [INDEX_W-1:0] cur_read_base_reg;
  reg [PAUSE_W-1:0] cur_pause_last_reg;
  reg cur_pause_one_reg;
  reg cur_has_pause_reg;
  reg [23:0] cur_operations_reg;
  reg [2:0] cur_gap_operation_reg;
  reg [3:0] cur_gap_length_reg;
  reg [7:0] cur_dont_care_reg;
  reg [DESC_W-1:0] next_cfg_reg;
  reg [31:0] next_ops_reg;
  reg [3:0] next_log_reg;
  reg [4:0] next_index_reg;
  reg [PAUSE_W-1:0] next_pause_reg;
  reg next_found_reg;

  // Slot position
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [3:0] repeat_reg;
  reg [3:0] repeat_next;
  reg repeat_last_reg;
  reg repeat_last_next;
  reg [PAUSE_W-1:0] pause_reg;
  reg [PAUSE_W-1:0] pause_next;
  reg pause_last_reg;
  reg pause_last_next;
  reg [2:0] op_reg;
  reg [2:0] op_next;
  reg op_last_reg;
  reg op_last_next;
  reg [3:0] gap_reg;
  reg [3:0] gap_next;
  reg gap_last_reg;
  reg gap_last_next;
  reg [CYCLE_W-1:0] cycle_reg;
  reg [CYCLE_W-1:0] cycle_next;
  reg [CREDIT_W-1:0] credits_reg;
  reg [CREDIT_W-1:0] credits_next;
  reg stalled_reg;
  reg address_restart;

  // Current element fields
  wire [3:0] cur_op_count = cur_cfg_reg[3:0];
  wire cur_direction = cur_cfg_reg[4];
  wire [1:0] cur_order = cur_cfg_reg[6:5];
  wire [1:0] cur_mode = cur_cfg_reg[8:7];
  wire [3:0] cur_stride = cur_cfg_reg[12:9];
  wire [2:0] cur_background = cur_cfg_reg[15:13];
  wire cur_polarity = cur_cfg_reg[16];
  wire [3:0] cur_repeat_last = cur_cfg_reg[20:17];
  wire cur_diagnosis = cur_cfg_reg[21];
  wire cur_search = cur_cfg_reg[22];
  wire cur_later = cur_cfg_reg[23];
  wire cur_has_ops = cur_op_count != 4'd0;

  // Next element as this pass issues it
  wire test_pass = run_transparent && !pass_predict;
  wire [3:0] next_op_count;
  wire [31:0] next_slot_ops;
  wire [23:0] next_operations;
  wire [2:0] next_gap_operation;
  wire [3:0] next_gap_length;

  cmb_seq_element u_element (
      .op_count       (next_cfg_reg[3:0]),
      .ops            (next_ops_reg),
      .predict        (pass_predict),
      .test           (test_pass),
      .latency        (pass_latency),
      .slot_count     (next_op_count),
      .slot_ops       (next_slot_ops),
      .slot_operations(next_operations),
      .gap_operation  (next_gap_operation),
      .gap_length     (next_gap_length)
  );

  // Next element fields
  wire next_has_pause = next_pause_reg != {PAUSE_W{1'b0}};
  wire [PAUSE_W-1:0] next_pause_last = next_pause_reg - 1'b1;
  wire next_pause_one = next_pause_reg == {{PAUSE_W - 1{1'b0}}, 1'b1};

  // Slot control
  wire address_last;
  wire in_ops = state_reg == G_OPS;
  wire in_pause = state_reg == G_PAUSE;
  wire in_gap = state_reg == G_GAP;
  wire in_check = state_reg == G_CHECK;
  wire group_head = in_ops && op_reg == 3'd0;
  wire stall = credit_mode && group_head && {4'd0, cur_log_reg} > credits_reg;
  wire slot = (in_ops || in_pause || in_gap || in_check) && !stall && !issue_stop;
  wire [3:0] nibble = cur_ops_reg[op_reg*4+:4];

  // Read index in program order
  reg [7:0] compare_reads;
  reg [INDEX_W-1:0] cur_compare_count;
  reg [INDEX_W-1:0] reads_before;
  integer position;

  always @* begin
    for (position = 0; position < 8; position = position + 1) begin
      compare_reads[position] = cur_ops_reg[position*4+OP_READ]
          && cur_ops_reg[position*4+OP_COMPARE] && position[3:0] < cur_op_count;
    end
    cur_compare_count = {INDEX_W{1'b0}};
    reads_before = {INDEX_W{1'b0}};
    for (position = 0; position < 8; position = position + 1) begin
      cur_compare_count = cur_compare_count + {{INDEX_W - 1{1'b0}}, compare_reads[position]};
      if (position[2:0] < op_reg) begin
        reads_before = reads_before + {{INDEX_W - 1{1'b0}}, compare_reads[position]};
      end
    end
  end
  wire repeat_end = slot && ((in_pause && pause_last_reg && !cur_has_ops)
      || (in_ops && op_last_reg && address_last));
  wire pause_to_ops = slot && in_pause && pause_last_reg && cur_has_ops;
  wire element_end = repeat_end && repeat_last_reg;
  wire load_element = !issue_stop && (pass_setup || element_end) && next_found_reg;
  wire slots_end = !issue_stop && (pass_setup || element_end) && !next_found_reg;
  wire pass_finished = test_pass ? slot && in_check : slots_end;
  wire address_advance = slot && in_ops && op_last_reg && !address_last;
  wire gap_start = slot && in_ops && !op_last_reg && cur_gap_length_reg != 4'd0
      && {1'b0, op_reg} + 4'd1 == {1'b0, cur_gap_operation_reg};

  always @* begin
    state_next = state_reg;
    repeat_next = repeat_reg;
    repeat_last_next = repeat_last_reg;
    pause_next = pause_reg;
    pause_last_next = pause_last_reg;
    op_next = op_reg;
    op_last_next = op_last_reg;
    gap_next = gap_reg;
    gap_last_next = gap_last_reg;
    address_restart = 1'b0;

    if (issue_stop || pass_finished) begin
      state_next = G_IDLE;
    end else if (slots_end) begin
      state_next = G_CHECK;
    end else if (load_element) begin
      repeat_next = 4'd0;
      repeat_last_next = next_cfg_reg[20:17] == 4'd0;
      if (next_has_pause) begin
        state_next = G_PAUSE;
        pause_next = next_pause_last;
        pause_last_next = next_pause_one;
      end else begin
        state_next = G_OPS;
        op_next = 3'd0;
        op_last_next = next_op_count == 4'd1;
        address_restart = 1'b1;
      end
    end else if (repeat_end) begin
      repeat_next = repeat_reg + 1'b1;
      repeat_last_next = repeat_reg + 1'b1 == cur_repeat_last;
      if (cur_has_pause_reg) begin
        state_next = G_PAUSE;
        pause_next = cur_pause_last_reg;
        pause_last_next = cur_pause_one_reg;
      end else begin
        state_next = G_OPS;
        op_next = 3'd0;
        op_last_next = cur_op_count == 4'd1;
        address_restart = 1'b1;
      end
    end else if (pause_to_ops) begin
      state_next = G_OPS;
      op_next = 3'd0;
      op_last_next = cur_op_count == 4'd1;
      address_restart = 1'b1;
    end else if (slot && in_pause) begin
      pause_next = pause_reg - 1'b1;
      pause_last_next = pause_reg == {{PAUSE_W - 1{1'b0}}, 1'b1};
    end else if (slot && in_gap) begin
      gap_next = gap_reg - 1'b1;
      gap_last_next = gap_reg == 4'd2;
      if (gap_last_reg) state_next = G_OPS;
    end else if (slot && in_ops) begin
      if (gap_start) begin
        state_next = G_GAP;
        gap_next = cur_gap_length_reg;
        gap_last_next = cur_gap_length_reg == 4'd1;
      end
      if (op_last_reg) begin
        op_next = 3'd0;
        op_last_next = cur_op_count == 4'd1;
      end else begin
        op_next = op_reg + 1'b1;
        op_last_next = {1'b0, op_reg} + 4'd2 == cur_op_count;
      end
    end
  end

  // Test cycle and credits
  // The drop policy and resume runs never wait, and C stays at the depth
  wire [CREDIT_W-1:0] credit_take = credit_mode && slot && group_head ? {4'd0, cur_log_reg}
      : {CREDIT_W{1'b0}};

  always @* begin
    cycle_next = cycle_reg;
    if (pass_setup) begin
      cycle_next = {CYCLE_W{1'b0}};
    end else if (slot) begin
      cycle_next = cycle_reg + 1'b1;
    end
    if (run_start || !credit_mode) begin
      credits_next = CREDIT_LOAD;
    end else begin
      credits_next = credits_reg - credit_take + {{CREDIT_W - 2{1'b0}}, credit_return};
    end
  end

  // Next element with slots
  wire prefetch = pass_prime || load_element;
  wire [ELEMENTS-1:0] above_next = {ELEMENTS{1'b1}} << next_index_reg << 1;
  wire [ELEMENTS-1:0] candidates = slot_map & (pass_prime ? {ELEMENTS{1'b1}} : above_next);
  reg [4:0] candidate_index;
  integer element;

  always @* begin
    candidate_index = 5'd0;
    for (element = ELEMENTS - 1; element >= 0; element = element - 1) begin
      if (candidates[element]) candidate_index = element[4:0];
    end
  end

  // Hit searches that take the don't-care key: the closest write before
  // each one at its address is a don't-care (masked) write
  function [7:0] dont_care_searches;
    input [31:0] element_ops;
    integer op_index;
    reg last_masked;
    begin
      dont_care_searches = 8'd0;
      last_masked = 1'b0;
      for (op_index = 0; op_index < 8; op_index = op_index + 1) begin
        if (!element_ops[op_index*4+OP_READ]) begin
          last_masked = element_ops[op_index*4+OP_MASKED];
        end else if (!element_ops[op_index*4+OP_MASKED]) begin
          dont_care_searches[op_index] = last_masked;
        end
      end
    end
  endfunction

  reg [PAUSE_W-1:0] fetch_pause;

  always @* begin
    case (fetch_cfg[18:17])
      2'd1: fetch_pause = pause0;
      2'd2: fetch_pause = pause1;
      2'd3: fetch_pause = pause2;
      default: fetch_pause = {PAUSE_W{1'b0}};
    endcase
  end

  assign fetch_index = candidate_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_cfg_reg <= {DESC_W{1'b0}};
      cur_ops_reg <= 32'd0;
      cur_log_reg <= 4'd0;
      cur_index_reg <= 5'd0;
      cur_read_base_reg <= {INDEX_W{1'b0}};
      cur_pause_last_reg <= {PAUSE_W{1'b0}};
      cur_pause_one_reg <= 1'b0;
      cur_has_pause_reg <= 1'b0;
      cur_operations_reg <= 24'd0;
      cur_gap_operation_reg <= 3'd0;
      cur_gap_length_reg <= 4'd0;
      cur_dont_care_reg <= 8'd0;
      next_cfg_reg <= {DESC_W{1'b0}};
      next_ops_reg <= 32'd0;
      next_log_reg <= 4'd0;
      next_index_reg <= 5'd0;
      next_pause_reg <= {PAUSE_W{1'b0}};
      next_found_reg <= 1'b0;
    end else begin
      if (load_element) begin
        cur_cfg_reg <= {next_cfg_reg[DESC_W-1:4], next_op_count};
        cur_ops_reg <= next_slot_ops;
        cur_log_reg <= next_log_reg;
        cur_index_reg <= next_index_reg;
        cur_read_base_reg <= pass_setup ? {INDEX_W{1'b0}} : cur_read_base_reg + cur_compare_count;
        cur_pause_last_reg <= next_pause_last;
        cur_pause_one_reg <= next_pause_one;
        cur_has_pause_reg <= next_has_pause;
        cur_operations_reg <= next_operations;
        cur_gap_operation_reg <= next_gap_operation;
        cur_gap_length_reg <= next_gap_length;
        cur_dont_care_reg <= dont_care_searches(next_ops_reg);
      end
      if (prefetch) begin
        next_cfg_reg   <= {fetch_cfg[25:19], fetch_cfg[16:0]};
        next_ops_reg   <= fetch_ops;
        next_log_reg   <= fetch_log_count;
        next_index_reg <= candidate_index;
        next_pause_reg <= fetch_pause;
        next_found_reg <= candidates != {ELEMENTS{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= G_IDLE;
      repeat_reg <= 4'd0;
      repeat_last_reg <= 1'b0;
      pause_reg <= {PAUSE_W{1'b0}};
      pause_last_reg <= 1'b0;
      op_reg <= 3'd0;
      op_last_reg <= 1'b0;
      gap_reg <= 4'd0;
      gap_last_reg <= 1'b0;
      cycle_reg <= {CYCLE_W{1'b0}};
      credits_reg <= CREDIT_LOAD;
      stalled_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      repeat_reg <= repeat_next;
      repeat_last_reg <= repeat_last_next;
      pause_reg <= pause_next;
      pause_last_reg <= pause_last_next;
      op_reg <= op_next;
      op_last_reg <= op_last_next;
      gap_reg <= gap_next;
      gap_last_reg <= gap_last_next;
      cycle_reg <= cycle_next;
      credits_reg <= credits_next;
      stalled_reg <= stall && !issue_stop;
    end
  end

  // Address generator
  wire [1:0] address_bank;
  wire [9:0] address_row;
  wire [2:0] address_col;

  cmb_addr_gen u_addr_gen (
      .clk      (clk),
      .rst_n    (rst_n),
      .bank_bits(pass_bank_bits),
      .row_bits (pass_row_bits),
      .col_bits (pass_col_bits),
      .direction(cur_direction),
      .order    (cur_order),
      .mode     (cur_mode),
      .stride   (cur_stride),
      .restart  (address_restart),
      .advance  (address_advance),
      .bank     (address_bank),
      .row      (address_row),
      .col      (address_col),
      .last     (address_last)
  );

  // Issue register
  // The first read of an address in a transparent run loads the collar's
  // base and is never compared
  wire issue = slot && in_ops;
  wire first_read = run_transparent && op_reg == 3'd0;

  // Grading window
  // Every element with operations of a valid transparent program begins with
  // a read, so the window closes at the end of the first address sweep
  // of the pass and pure pauses in front of it leave it open.
  reg grade_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      grade_open_reg <= 1'b0;
    end else if (pass_setup) begin
      grade_open_reg <= test_pass && run_ecc;
    end else if (repeat_end && in_ops) begin
      grade_open_reg <= 1'b0;
    end
  end

  reg tb_valid_reg;
  reg tb_write_reg;
  reg tb_compare_reg;
  reg tb_masked_reg;
  reg [1:0] tb_bank_reg;
  reg [9:0] tb_row_reg;
  reg [2:0] tb_col_reg;
  reg [2:0] tb_background_reg;
  reg tb_polarity_reg;
  reg [4:0] tb_element_reg;
  reg [2:0] tb_operation_reg;
  reg [3:0] tb_repeat_reg;
  reg tb_first_reg;
  reg tb_sigcheck_reg;
  reg tb_grade_reg;
  reg tb_search_reg;
  reg tb_dont_care_reg;
  reg tb_later_reg;
  reg issue_loggable_reg;
  reg [INDEX_W-1:0] issue_read_index_reg;
  reg [CYCLE_W-1:0] issue_cycle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_valid_reg <= 1'b0;
      tb_write_reg <= 1'b0;
      tb_compare_reg <= 1'b0;
      tb_masked_reg <= 1'b0;
      tb_bank_reg <= 2'd0;
      tb_row_reg <= 10'd0;
      tb_col_reg <= 3'd0;
      tb_background_reg <= 3'd0;
      tb_polarity_reg <= 1'b0;
      tb_element_reg <= 5'd0;
      tb_operation_reg <= 3'd0;
      tb_repeat_reg <= 4'd0;
      tb_first_reg <= 1'b0;
      tb_sigcheck_reg <= 1'b0;
      tb_grade_reg <= 1'b0;
      tb_search_reg <= 1'b0;
      tb_dont_care_reg <= 1'b0;
      tb_later_reg <= 1'b0;
      issue_loggable_reg <= 1'b0;
      issue_read_index_reg <= {INDEX_W{1'b0}};
      issue_cycle_reg <= {CYCLE_W{1'b0}};
    end else begin
      tb_valid_reg <= issue;
      tb_sigcheck_reg <= slot && in_check;
      tb_grade_reg <= issue && first_read && grade_open_reg;
      if (issue) begin
        tb_write_reg <= !nibble[OP_READ];
        tb_compare_reg <= nibble[OP_READ] && nibble[OP_COMPARE] && !first_read && !pass_predict;
        tb_masked_reg <= nibble[OP_MASKED];
        tb_bank_reg <= address_bank;
        tb_row_reg <= address_row;
        tb_col_reg <= address_col;
        tb_background_reg <= cur_background;
        tb_polarity_reg <= cur_polarity ^ nibble[OP_VALUE];
        tb_element_reg <= cur_index_reg;
        tb_operation_reg <= cur_operations_reg[op_reg*3+:3];
        tb_repeat_reg <= repeat_reg;
        tb_first_reg <= first_read;
        tb_search_reg <= cur_search;
        tb_dont_care_reg <= cur_search && cur_dont_care_reg[op_reg];
        tb_later_reg <= cur_search && cur_later;
        issue_loggable_reg <= cur_diagnosis && nibble[OP_READ] && nibble[OP_COMPARE];
        issue_read_index_reg <= cur_read_base_reg + reads_before;
        issue_cycle_reg <= cycle_reg;
      end
    end
  end

  // Shadow pipeline. An operation enters at the stage that leaves it
  // 4 + I + O cycles after issue, so the output comes straight from a flop.
  wire [SHADOW_W-1:0] issue_payload = {
    issue_loggable_reg,
    issue_cycle_reg,
    tb_element_reg,
    tb_operation_reg,
    tb_repeat_reg,
    issue_read_index_reg,
    tb_bank_reg,
    tb_row_reg,
    tb_col_reg
  };
  wire [3:0] insert_stage = MAX_LATENCY[3:0] - {1'b0, pass_latency};
  reg [SHADOW_DEPTH-1:0] shadow_valid_reg;
  reg [SHADOW_DEPTH*SHADOW_W-1:0] shadow_payload_reg;
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid_reg <= {SHADOW_DEPTH{1'b0}};
    end else begin
      for (stage = 0; stage < SHADOW_DEPTH; stage = stage + 1) begin
        if (stage[3:0] == insert_stage) begin
          shadow_valid_reg[stage] <= tb_valid_reg;
        end else if (stage == 0) begin
          shadow_valid_reg[stage] <= 1'b0;
        end else begin
          shadow_valid_reg[stage] <= shadow_valid_reg[stage-1];
        end
      end
    end
  end

  // Payload without reset, qualified by the valid chain
  always @(posedge clk) begin
    for (stage = 0; stage < SHADOW_DEPTH; stage = stage + 1) begin
      if (stage[3:0] == insert_stage) begin
        shadow_payload_reg[stage*SHADOW_W+:SHADOW_W] <= issue_payload;
      end else if (stage > 0) begin
        shadow_payload_reg[stage*SHADOW_W+:SHADOW_W] <=
            shadow_payload_reg[(stage-1)*SHADOW_W+:SHADOW_W];
      end
    end
  end

  // Fail return register
  reg fail_flag_reg;
  reg fail_uncorrectable_reg;
  reg [W-1:0] fail_bits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fail_flag_reg <= 1'b0;
      fail_uncorrectable_reg <= 1'b0;
      fail_bits_reg <= {W{1'b0}};
    end else begin
      fail_flag_reg <= fail_flag;
      fail_uncorrectable_reg <= fail_uncorrectable;
      fail_bits_reg <= fail_bits;
    end
  end

  wire [SHADOW_W-1:0] shadow_out = shadow_payload_reg[(SHADOW_DEPTH-1)*SHADOW_W+:SHADOW_W];

  assign slots_done = pass_finished;
  assign test_cycle = cycle_reg;
  assign stalled = stalled_reg;

  assign tb_valid = tb_valid_reg;
  assign tb_write = tb_write_reg;
  assign tb_compare = tb_compare_reg;
  assign tb_masked = tb_masked_reg;
  assign tb_bank = tb_bank_reg;
  assign tb_row = tb_row_reg;
  assign tb_col = tb_col_reg;
  assign tb_background = tb_background_reg;
  assign tb_polarity = tb_polarity_reg;
  assign tb_element = tb_element_reg;
  assign tb_operation = tb_operation_reg;
  assign tb_repeat = tb_repeat_reg;
  assign tb_first = tb_first_reg;
  assign tb_sigcheck = tb_sigcheck_reg;
  assign tb_grade = tb_grade_reg;
  assign tb_search = tb_search_reg;
  assign tb_dont_care = tb_dont_care_reg;
  assign tb_later = tb_later_reg;

  assign return_fail = fail_flag_reg;
  assign return_uncorrectable = fail_uncorrectable_reg;
  assign shadow_valid = shadow_valid_reg[SHADOW_DEPTH-1];
  assign {shadow_loggable, shadow_cycle, shadow_element, shadow_operation, shadow_repeat,
          shadow_read_index, shadow_bank, shadow_row, shadow_col} = shadow_out;
  assign shadow_collar = pass_collar;
  assign shadow_fail_bits = fail_bits_reg;
  assign shadow_fail = fail_flag_reg;

endmodule
