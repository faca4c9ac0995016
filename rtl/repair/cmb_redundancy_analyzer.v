// Redundancy analyser of one repairable collar. Every failing word of an
// analysed pass goes through a stateless encode stage and then through the
// decision stage, which applies the must-repair rules against an 8-entry
// fault list in one cycle. After pass_end a walk over the orders of the free
// spares covers what is left in the list, and the result is held pending.
// The encode, decision and walk logic is evaluated only under its own valid
// or busy state, with a constant result otherwise that no later stage reads,
// and the state registers load only when something can change them.
module cmb_redundancy_analyzer (
    clk,
    rst_n,
    run_start,
    run_analysis,
    applied,
    collar_active,
    fail_flag,
    fail_bits,
    shadow_bank,
    shadow_row,
    pass_end,
    load_pending,
    busy,
    result,
    pending,
    unrepairable,
    status
);

  parameter integer MEM_TYPE = 0;

  `include "cmb_memory_map.vh"

  localparam integer DW = cmb_type_width(MEM_TYPE);
  localparam integer BANK_BITS = cmb_type_bank_bits(MEM_TYPE);
  localparam integer ROW_BITS = cmb_type_row_bits(MEM_TYPE);
  localparam integer PW = BANK_BITS + ROW_BITS;
  localparam integer IO_W = (DW > 128) ? 8 : 7;

  localparam integer SLOTS = 8;
  localparam integer LOWEST = 4;
  localparam integer SPARES = 2;
  localparam [2:0] COUNT_FULL = 3'd5;

  // Repair register fields
  localparam integer ROW_EN_LSB = 0;
  localparam integer ROW0_LSB = 2;
  localparam integer ROW1_LSB = 13;
  localparam integer COL_EN_LSB = 24;
  localparam integer COL0_LSB = 26;
  localparam integer COL1_LSB = 34;

  localparam [1:0] CAUSE_NONE = 2'd0;
  localparam [1:0] CAUSE_SPARE = 2'd1;
  localparam [1:0] CAUSE_LIST_FULL = 2'd2;
  localparam [1:0] CAUSE_NO_COVER = 2'd3;

  localparam [CMB_ROW_W-1:0] ROW_MASK = (1 << ROW_BITS) - 1;

  input clk;
  input rst_n;
  input run_start;
  input run_analysis;
  // verilator lint_off UNUSEDSIGNAL
  input [41:0] applied;
  // verilator lint_on UNUSEDSIGNAL
  input collar_active;
  input fail_flag;
  input [DW-1:0] fail_bits;
  input [1:0] shadow_bank;
  input [9:0] shadow_row;
  input pass_end;
  input load_pending;
  output busy;
  output [41:0] result;
  output pending;
  output unrepairable;
  output [19:0] status;

  function automatic [3:0] count_bits8;
    input [7:0] bits;
    integer n;
    begin
      count_bits8 = 4'd0;
      for (n = 0; n < 8; n = n + 1) begin
        count_bits8 = count_bits8 + {3'd0, bits[n]};
      end
    end
  endfunction

  function automatic [2:0] count_bits4;
    input [3:0] bits;
    begin
      count_bits4 = {2'd0, bits[0]} + {2'd0, bits[1]} + {2'd0, bits[2]} + {2'd0, bits[3]};
    end
  endfunction

  // Encode stage. Its outputs are zero for a word that is not analysed.
  wire enc_valid = fail_flag && collar_active && run_analysis;
  wire [2:0] fail_count;
  wire [LOWEST*IO_W-1:0] lowest_io;

  cmb_analyzer_encode #(
      .DW  (DW),
      .IO_W(IO_W)
  ) u_encode (
      .valid     (enc_valid),
      .fail_bits (fail_bits),
      .fail_count(fail_count),
      .lowest_io (lowest_io)
  );

  reg enc_valid_reg;
  reg [2:0] enc_count_reg;
  reg [LOWEST*IO_W-1:0] enc_io_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_valid_reg <= 1'b0;
    end else begin
      enc_valid_reg <= enc_valid;
    end
  end

  always @(posedge clk) begin
    enc_count_reg <= fail_count;
    enc_io_reg <= lowest_io;
  end

  // The row of a read leaves the sequencer's shadow one cycle after the
  // collar's compare register, so the word stage meets both here.
  // verilator lint_off UNUSEDSIGNAL
  wire [CMB_BANK_W+CMB_ROW_W-1:0] bank_row =
      ({{CMB_ROW_W{1'b0}}, shadow_bank} << ROW_BITS) | {2'd0, shadow_row & ROW_MASK};
  // verilator lint_on UNUSEDSIGNAL

  reg word_valid_reg;
  reg [PW-1:0] word_row_reg;
  reg [2:0] word_count_reg;
  reg [LOWEST*IO_W-1:0] word_io_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg <= 1'b0;
    end else begin
      word_valid_reg <= enc_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (enc_valid_reg) begin
      word_row_reg <= bank_row[PW-1:0];
      word_count_reg <= enc_count_reg;
      word_io_reg <= enc_io_reg;
    end
  end

  // Analysis state

  reg active_reg;

  reg [SLOTS-1:0] list_valid_reg;
  reg [SLOTS*PW-1:0] list_row_reg;
  reg [SLOTS*IO_W-1:0] list_io_reg;
  reg [SLOTS-1:0] list_valid_next;
  reg [SLOTS*PW-1:0] list_row_next;
  reg [SLOTS*IO_W-1:0] list_io_next;

  // Spares: enables include applied ones, applied marks those taken at the
  // start of the pass
  reg [SPARES-1:0] row_en_reg;
  reg [SPARES*PW-1:0] row_addr_reg;
  reg [SPARES-1:0] row_applied_reg;
  reg [SPARES-1:0] col_en_reg;
  reg [SPARES*IO_W-1:0] col_io_reg;
  reg [SPARES-1:0] col_applied_reg;
  reg [SPARES-1:0] row_en_next;
  reg [SPARES*PW-1:0] row_addr_next;
  reg [SPARES-1:0] col_en_next;
  reg [SPARES*IO_W-1:0] col_io_next;

  reg unrepairable_reg;
  reg [1:0] cause_reg;
  reg through_spare_reg;
  reg fed_reg;
  reg analysed_reg;
  reg pending_reg;
  reg [3:0] left_reg;
  reg [1:0] pass_rows_reg;
  reg [1:0] pass_cols_reg;
  reg [1:0] final_rows_reg;
  reg [1:0] final_cols_reg;
  reg unrepairable_next;
  reg [1:0] cause_next;
  reg through_spare_next;
  reg fed_next;
  reg analysed_next;
  reg pending_next;
  reg [3:0] left_next;
  reg [1:0] pass_rows_next;
  reg [1:0] pass_cols_next;
  reg [1:0] final_rows_next;
  reg [1:0] final_cols_next;

  // Walk state
  reg walking_reg;
  reg [2:0] order_reg;
  reg [2:0] letter_reg;
  reg [1:0] trial_rows_reg;
  reg [1:0] trial_cols_reg;
  reg [SPARES*PW-1:0] trial_row_reg;
  reg [SPARES*IO_W-1:0] trial_io_reg;
  reg walking_next;
  reg [2:0] order_next;
  reg [2:0] letter_next;
  reg [1:0] trial_rows_next;
  reg [1:0] trial_cols_next;
  reg [SPARES*PW-1:0] trial_row_next;
  reg [SPARES*IO_W-1:0] trial_io_next;

  // A collar runs at most one pass in a run, so its first active cycle since
  // run_start begins the analysis.
  wire pass_start = collar_active && !active_reg && run_analysis;
  wire pass_done = pass_end && collar_active && run_analysis && rst_n;

  // Decision stage

  wire [PW-1:0] p = word_row_reg;

  reg [LOWEST-1:0] s_valid;
  reg [SLOTS-1:0] entry_row_hit;
  reg [LOWEST*SLOTS-1:0] entry_io_hit;
  reg [LOWEST-1:0] listed;
  reg [LOWEST-1:0] col_allocated;
  reg [LOWEST-1:0] col_applied;
  reg row_applied;
  reg row_allocated;
  reg [1:0] free_rows;
  reg [1:0] free_cols;
  reg first_free_row;
  reg first_free_col;
  reg [LOWEST-1:0] live;
  reg [LOWEST-1:0] need;
  reg [2:0] need_count;
  reg [LOWEST-1:0] col_rule;
  reg [LOWEST-1:0] insert;
  reg [3:0] row_ios;
  reg [3:0] io_rows;
  reg row_rule;
  reg [3:0] free_slots;
  reg [2:0] free_rank;
  reg [2:0] insert_rank;

  reg take_row;
  reg [LOWEST-1:0] take_cols;
  reg do_insert;
  reg mark_unrepairable;
  reg [1:0] mark_cause;
  reg mark_through;
  reg [1:0] taken;
  reg spare;
  reg trial_spare;

  // The decision stage works only on a word that it analyses. Outside such
  // a word every result below is zero and the next state reads none of them.
  wire decide = word_valid_reg && !unrepairable_reg;

  always @* begin : decision_block
    integer j;
    integer k;
    integer s;
    // Free spares, which the walk reads as well
    free_rows = {1'b0, !row_en_reg[0]} + {1'b0, !row_en_reg[1]};
    free_cols = {1'b0, !col_en_reg[0]} + {1'b0, !col_en_reg[1]};
    first_free_row = row_en_reg[0];
    first_free_col = col_en_reg[0];

    s_valid = {LOWEST{1'b0}};
    entry_row_hit = {SLOTS{1'b0}};
    entry_io_hit = {LOWEST * SLOTS{1'b0}};
    listed = {LOWEST{1'b0}};
    col_allocated = {LOWEST{1'b0}};
    col_applied = {LOWEST{1'b0}};
    row_applied = 1'b0;
    row_allocated = 1'b0;
    live = {LOWEST{1'b0}};
    need = {LOWEST{1'b0}};
    need_count = 3'd0;
    row_ios = 4'd0;
    row_rule = 1'b0;
    io_rows = 4'd0;
    col_rule = {LOWEST{1'b0}};
    insert = {LOWEST{1'b0}};
    free_slots = 4'd0;
    take_row = 1'b0;
    take_cols = {LOWEST{1'b0}};
    do_insert = 1'b0;
    mark_unrepairable = 1'b0;
    mark_cause = CAUSE_NONE;
    mark_through = 1'b0;

    if (decide) begin
      // Matches against the list and the spares
      for (k = 0; k < LOWEST; k = k + 1) begin
        s_valid[k] = (word_count_reg == COUNT_FULL) || (k[2:0] < word_count_reg);
      end
      for (j = 0; j < SLOTS; j = j + 1) begin
        entry_row_hit[j] = list_valid_reg[j] && list_row_reg[j*PW+:PW] == p;
        for (k = 0; k < LOWEST; k = k + 1) begin
          entry_io_hit[k*SLOTS+j] = list_valid_reg[j]
              && list_io_reg[j*IO_W+:IO_W] == word_io_reg[k*IO_W+:IO_W];
        end
      end
      for (s = 0; s < SPARES; s = s + 1) begin
        if (row_en_reg[s] && row_addr_reg[s*PW+:PW] == p) begin
          if (row_applied_reg[s]) begin
            row_applied = 1'b1;
          end else begin
            row_allocated = 1'b1;
          end
        end
      end
      for (k = 0; k < LOWEST; k = k + 1) begin
        listed[k] = |(entry_row_hit & entry_io_hit[k*SLOTS+:SLOTS]);
        for (s = 0; s < SPARES; s = s + 1) begin
          if (col_en_reg[s] && col_io_reg[s*IO_W+:IO_W] == word_io_reg[k*IO_W+:IO_W]) begin
            if (col_applied_reg[s]) begin
              col_applied[k] = 1'b1;
            end else begin
              col_allocated[k] = 1'b1;
            end
          end
        end
      end

      // Row and column rules
      live = s_valid & ~col_allocated;
      need = s_valid & ~col_allocated & ~col_applied;
      need_count = count_bits4(need);
      row_ios = count_bits8(entry_row_hit) + {1'b0, count_bits4(live & ~listed)};
      row_rule = row_ios > {2'd0, free_cols};
      for (k = 0; k < LOWEST; k = k + 1) begin
        io_rows = count_bits8(entry_io_hit[k*SLOTS+:SLOTS]) + {3'd0, !listed[k]};
        col_rule[k] = live[k] && io_rows > {2'd0, free_rows};
      end
      insert = live & ~col_rule & ~listed;
      free_slots = count_bits8(~list_valid_reg);

      // Rules 1 to 7
      if (row_applied) begin
        // Applied spare row: columns only
        mark_through = 1'b1;
        if (word_count_reg == COUNT_FULL || |(s_valid & ~col_allocated & col_applied)
            || need_count > {1'b0, free_cols}) begin
          mark_unrepairable = 1'b1;
          mark_cause = CAUSE_SPARE;
        end else begin
          take_cols = need;
        end
      end else if (row_allocated) begin
        // Masked row
        take_row = 1'b0;
      end else if (word_count_reg == COUNT_FULL) begin
        // Must-repair by count
        take_row = 1'b1;
      end else if (live == {LOWEST{1'b0}}) begin
        // Every failing I/O masked
        take_row = 1'b0;
      end else if (|(live & col_applied)) begin
        // Applied spare column: a row only
        mark_through = 1'b1;
        take_row = 1'b1;
      end else if (row_rule) begin
        // List check
        take_row = 1'b1;
      end else if ({1'b0, count_bits4(insert)} > free_slots) begin
        mark_unrepairable = 1'b1;
        mark_cause = CAUSE_LIST_FULL;
      end else begin
        take_cols = col_rule;
        do_insert = 1'b1;
      end

      // No free row for a forced one
      if (take_row && free_rows == 2'd0) begin
        take_row = 1'b0;
        mark_unrepairable = 1'b1;
        mark_cause = CAUSE_SPARE;
      end
    end
  end

  // Walk

  wire [2:0] orders;
  wire [2:0] walk_length;
  wire walk_covered;
  wire [2:0] pick;
  wire pick_column;

  cmb_analyzer_alloc #(
      .PW  (PW),
      .IO_W(IO_W)
  ) u_alloc (
      .walking     (walking_reg),
      .list_valid  (list_valid_reg),
      .list_row    (list_row_reg),
      .list_io     (list_io_reg),
      .free_rows   (free_rows),
      .free_cols   (free_cols),
      .walk_order  (order_reg),
      .walk_letter (letter_reg),
      .trial_rows  (trial_rows_reg),
      .trial_cols  (trial_cols_reg),
      .trial_row   (trial_row_reg),
      .trial_io    (trial_io_reg),
      .orders      (orders),
      .walk_length (walk_length),
      .walk_covered(walk_covered),
      .pick        (pick),
      .pick_column (pick_column)
  );

  // Next state. Only a decision, the walk, the pass boundaries and the load of
  // the result change it, so the state registers load only then.
  wire update = decide || walking_reg || pass_done || pass_start || load_pending;

  always @* begin : next_block
    integer j;
    integer k;
    integer s;
    list_valid_next = list_valid_reg;
    list_row_next = list_row_reg;
    list_io_next = list_io_reg;
    row_en_next = row_en_reg;
    row_addr_next = row_addr_reg;
    col_en_next = col_en_reg;
    col_io_next = col_io_reg;
    unrepairable_next = unrepairable_reg;
    cause_next = cause_reg;
    through_spare_next = through_spare_reg;
    fed_next = fed_reg;
    analysed_next = analysed_reg;
    pending_next = pending_reg;
    left_next = left_reg;
    pass_rows_next = pass_rows_reg;
    pass_cols_next = pass_cols_reg;
    final_rows_next = final_rows_reg;
    final_cols_next = final_cols_reg;
    walking_next = walking_reg;
    order_next = order_reg;
    letter_next = letter_reg;
    trial_rows_next = trial_rows_reg;
    trial_cols_next = trial_cols_reg;
    trial_row_next = trial_row_reg;
    trial_io_next = trial_io_reg;
    taken = 2'd0;
    spare = 1'b0;
    trial_spare = 1'b0;
    free_rank = 3'd0;
    insert_rank = 3'd0;

    if (decide) begin
      fed_next = 1'b1;
      if (mark_through) begin
        through_spare_next = 1'b1;
      end
      if (mark_unrepairable) begin
        unrepairable_next = 1'b1;
        cause_next = mark_cause;
      end

      // Forced row
      if (take_row) begin
        spare = first_free_row;
        row_en_next[spare] = 1'b1;
        row_addr_next[spare*PW+:PW] = p;
        pass_rows_next = pass_rows_reg + 2'd1;
        list_valid_next = list_valid_next & ~entry_row_hit;
      end

      // Forced columns, lowest free spare to the lowest I/O
      for (k = 0; k < LOWEST; k = k + 1) begin
        if (take_cols[k]) begin
          spare = (taken == 2'd0) ? first_free_col : 1'b1;
          col_en_next[spare] = 1'b1;
          col_io_next[spare*IO_W+:IO_W] = word_io_reg[k*IO_W+:IO_W];
          list_valid_next = list_valid_next & ~entry_io_hit[k*SLOTS+:SLOTS];
          taken = taken + 2'd1;
        end
      end
      pass_cols_next = pass_cols_next + taken;

      // New points into the lowest free slots
      if (do_insert) begin
        for (j = 0; j < SLOTS; j = j + 1) begin
          insert_rank = 3'd0;
          for (k = 0; k < LOWEST; k = k + 1) begin
            if (!list_valid_reg[j] && insert[k] && free_rank == insert_rank) begin
              list_valid_next[j] = 1'b1;
              list_row_next[j*PW+:PW] = p;
              list_io_next[j*IO_W+:IO_W] = word_io_reg[k*IO_W+:IO_W];
            end
            insert_rank = insert_rank + {2'd0, insert[k]};
          end
          free_rank = free_rank + {2'd0, !list_valid_reg[j]};
        end
      end
    end

    // Walk over the spare orders
    if (walking_reg) begin
      if (order_reg == 3'd0 && letter_reg == 3'd0) begin
        left_next = count_bits8(list_valid_reg);
      end
      if (unrepairable_reg) begin
        walking_next = 1'b0;
      end else if (walk_covered) begin
        walking_next = 1'b0;
        for (s = 0; s < SPARES; s = s + 1) begin
          if (trial_rows_reg > s[1:0]) begin
            trial_spare = (s == 0) ? first_free_row : 1'b1;
            row_en_next[trial_spare] = 1'b1;
            row_addr_next[trial_spare*PW+:PW] = trial_row_reg[s*PW+:PW];
          end
          if (trial_cols_reg > s[1:0]) begin
            trial_spare = (s == 0) ? first_free_col : 1'b1;
            col_en_next[trial_spare] = 1'b1;
            col_io_next[trial_spare*IO_W+:IO_W] = trial_io_reg[s*IO_W+:IO_W];
          end
        end
        final_rows_next = trial_rows_reg;
        final_cols_next = trial_cols_reg;
      end else if (letter_reg == walk_length && order_reg + 3'd1 == orders) begin
        walking_next = 1'b0;
        unrepairable_next = 1'b1;
        cause_next = CAUSE_NO_COVER;
      end else begin
        if (letter_reg == walk_length) begin
          order_next = order_reg + 3'd1;
          letter_next = 3'd1;
          trial_rows_next = 2'd0;
          trial_cols_next = 2'd0;
        end else begin
          letter_next = letter_reg + 3'd1;
        end
        if (pick_column) begin
          trial_io_next[trial_cols_next[0]*IO_W+:IO_W] = list_io_reg[pick*IO_W+:IO_W];
          trial_cols_next = trial_cols_next + 2'd1;
        end else begin
          trial_row_next[trial_rows_next[0]*PW+:PW] = list_row_reg[pick*PW+:PW];
          trial_rows_next = trial_rows_next + 2'd1;
        end
      end
      if (!walking_next) begin
        analysed_next = 1'b1;
        pending_next  = !unrepairable_next;
      end
    end

    if (pass_done) begin
      walking_next = 1'b1;
      order_next = 3'd0;
      letter_next = 3'd0;
      trial_rows_next = 2'd0;
      trial_cols_next = 2'd0;
    end

    if (load_pending) begin
      pending_next = 1'b0;
    end

    // A new analysed pass starts from the repair register
    if (pass_start) begin
      list_valid_next = {SLOTS{1'b0}};
      row_en_next = applied[ROW_EN_LSB+:SPARES];
      row_addr_next = {applied[ROW1_LSB+:PW], applied[ROW0_LSB+:PW]};
      col_en_next = applied[COL_EN_LSB+:SPARES];
      col_io_next = {applied[COL1_LSB+:IO_W], applied[COL0_LSB+:IO_W]};
      unrepairable_next = 1'b0;
      cause_next = CAUSE_NONE;
      through_spare_next = 1'b0;
      fed_next = 1'b0;
      pending_next = 1'b0;
      left_next = 4'd0;
      pass_rows_next = 2'd0;
      pass_cols_next = 2'd0;
      final_rows_next = 2'd0;
      final_cols_next = 2'd0;
      walking_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      list_valid_reg <= {SLOTS{1'b0}};
      list_row_reg <= {SLOTS * PW{1'b0}};
      list_io_reg <= {SLOTS * IO_W{1'b0}};
      row_en_reg <= {SPARES{1'b0}};
      row_addr_reg <= {SPARES * PW{1'b0}};
      row_applied_reg <= {SPARES{1'b0}};
      col_en_reg <= {SPARES{1'b0}};
      col_io_reg <= {SPARES * IO_W{1'b0}};
      col_applied_reg <= {SPARES{1'b0}};
      unrepairable_reg <= 1'b0;
      cause_reg <= CAUSE_NONE;
      through_spare_reg <= 1'b0;
      fed_reg <= 1'b0;
      analysed_reg <= 1'b0;
      pending_reg <= 1'b0;
      left_reg <= 4'd0;
      pass_rows_reg <= 2'd0;
      pass_cols_reg <= 2'd0;
      final_rows_reg <= 2'd0;
      final_cols_reg <= 2'd0;
      walking_reg <= 1'b0;
      order_reg <= 3'd0;
      letter_reg <= 3'd0;
      trial_rows_reg <= 2'd0;
      trial_cols_reg <= 2'd0;
      trial_row_reg <= {SPARES * PW{1'b0}};
      trial_io_reg <= {SPARES * IO_W{1'b0}};
    end else begin
      active_reg <= !run_start && (active_reg || collar_active);
      if (pass_start) begin
        row_applied_reg <= applied[ROW_EN_LSB+:SPARES];
        col_applied_reg <= applied[COL_EN_LSB+:SPARES];
      end
      if (update) begin
        list_valid_reg <= list_valid_next;
        list_row_reg <= list_row_next;
        list_io_reg <= list_io_next;
        row_en_reg <= row_en_next;
        row_addr_reg <= row_addr_next;
        col_en_reg <= col_en_next;
        col_io_reg <= col_io_next;
        unrepairable_reg <= unrepairable_next;
        cause_reg <= cause_next;
        through_spare_reg <= through_spare_next;
        fed_reg <= fed_next;
        analysed_reg <= analysed_next;
        pending_reg <= pending_next;
        left_reg <= left_next;
        pass_rows_reg <= pass_rows_next;
        pass_cols_reg <= pass_cols_next;
        final_rows_reg <= final_rows_next;
        final_cols_reg <= final_cols_next;
        walking_reg <= walking_next;
        order_reg <= order_next;
        letter_reg <= letter_next;
        trial_rows_reg <= trial_rows_next;
        trial_cols_reg <= trial_cols_next;
        trial_row_reg <= trial_row_next;
        trial_io_reg <= trial_io_next;
      end
    end
  end

  // Outputs

  assign busy = pass_done || walking_reg;

  reg [41:0] result_word;

  always @* begin
    result_word = 42'd0;
    result_word[ROW_EN_LSB+:SPARES] = row_en_reg;
    result_word[ROW0_LSB+:PW] = row_addr_reg[0+:PW];
    result_word[ROW1_LSB+:PW] = row_addr_reg[PW+:PW];
    result_word[COL_EN_LSB+:SPARES] = col_en_reg;
    result_word[COL0_LSB+:IO_W] = col_io_reg[0+:IO_W];
    result_word[COL1_LSB+:IO_W] = col_io_reg[IO_W+:IO_W];
  end

  assign result = result_word;
  assign pending = pending_reg;
  assign unrepairable = unrepairable_reg;

  assign status = {
    final_cols_reg,
    final_rows_reg,
    pass_cols_reg,
    pass_rows_reg,
    left_reg,
    1'b0,
    fed_reg,
    through_spare_reg,
    cause_reg,
    unrepairable_reg,
    pending_reg,
    analysed_reg
  };

endmodule
