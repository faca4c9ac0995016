// Run and pass control of the RAM sequencer. A run is split into passes,
// one per memory type in a parallel run and one per collar in a sequential
// run, and a pass is chosen in its begin cycle from the collars still to
// run. The issue stage reports the pass's last slot, and we wait for its
// fail return register before the next pass begins or the run ends. An
// abort stops issue at once and ends the run after the deepest latency.
// In a transparent run every pass is run twice, first as a prediction pass
// and then as the test pass, with the same collars. The run's outcome
// follows the uncorrectable line, which equals the fail line outside ECC
// runs, and a read that fails without it counts as corrected.
module cmb_seq_pass #(
    parameter integer GROUP = 0,
    parameter integer COLLARS = 16
) (
    input clk,
    input rst_n,

    input ctrl_start,
    input ctrl_abort,
    output ctrl_busy,
    output ctrl_done,
    output ctrl_fail,
    output ctrl_error,
    output seq_sequential,
    output [(GROUP == 2 ? 18 : 16)-1:0] seq_collar_enable,

    input [COLLARS-1:0] collar_enable,
    input [COLLARS-1:0] collar_valid,
    input sequential_mode,
    input transparent_mode,
    input ecc_mode,
    input [4:0] run_options,
    input [4:0] resume_collar,
    input diagnosis,
    input [COLLARS-1:0] analysis_busy,

    input slots_done,
    input fail_flag,
    input fail_uncorrectable,
    input [COLLARS-1:0] collar_uncorrectable,
    output pass_prime,
    output pass_setup,
    output issue_stop,
    output [2:0] pass_type,
    output [4:0] pass_collar,
    output [2:0] pass_latency,
    output [1:0] pass_bank_bits,
    output [3:0] pass_row_bits,
    output [1:0] pass_col_bits,

    output run_start,
    output [COLLARS-1:0] collar_test,
    output [COLLARS-1:0] collar_invalid,
    output [COLLARS-1:0] collar_active,
    output pass_end,
    output run_logging,
    output run_drop,
    output run_bitmap,
    output run_resume,
    output run_analysis,
    output run_apply_end,
    output run_transparent,
    output run_ecc,
    output pass_predict,

    output status_done,
    output status_fail,
    output status_corrected,
    output status_aborted,
    output status_invalid,
    output [COLLARS-1:0] done_map,
    output [COLLARS-1:0] fail_map,
    output [COLLARS-1:0] invalid_map
);

  `include "cmb_memory_map.vh"

  localparam integer TYPES = CMB_TYPES;
  localparam integer ENABLE_W = cmb_group_collars(GROUP);
  localparam integer COUNT_W = 4;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SELECT = 3'd1;
  localparam [2:0] ST_SETUP = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;
  localparam [2:0] ST_ABORT = 3'd5;
  localparam [2:0] ST_END = 3'd6;

  localparam integer OPTION_DROP = 0;
  localparam integer OPTION_BITMAP = 1;
  localparam integer OPTION_RESUME = 2;
  localparam integer OPTION_APPLY_END = 3;
  localparam integer OPTION_ANALYSIS = 4;

  // Group tables. The map returns integers, and the tables keep their low
  // bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function [TYPES*COLLARS-1:0] type_collar_table;
    input integer group;
    integer slot;
    integer mem_type;
    begin
      type_collar_table = {TYPES * COLLARS{1'b0}};
      for (slot = 0; slot < COLLARS; slot = slot + 1) begin
        mem_type = cmb_collar_type(group, slot);
        type_collar_table[mem_type*COLLARS+slot] = 1'b1;
      end
    end
  endfunction

  function [TYPES*4-1:0] type_shape_table;
    input integer field;
    integer mem_type;
    integer value;
    begin
      type_shape_table = {TYPES * 4{1'b0}};
      for (mem_type = 0; mem_type < TYPES; mem_type = mem_type + 1) begin
        case (field)
          0: value = cmb_type_bank_bits(mem_type);
          1: value = cmb_type_row_bits(mem_type);
          2: value = cmb_type_col_bits(mem_type);
          default: value = cmb_type_in_stages(mem_type) + cmb_type_out_stages(mem_type);
        endcase
        type_shape_table[mem_type*4+:4] = value[3:0];
      end
    end
  endfunction

  function [COLLARS-1:0] analyser_collar_table;
    input integer group;
    integer slot;
    begin
      analyser_collar_table = {COLLARS{1'b0}};
      for (slot = 0; slot < COLLARS; slot = slot + 1) begin
        if (cmb_type_repairable(cmb_collar_type(group, slot)) != 0) begin
          analyser_collar_table[slot] = 1'b1;
        end
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [CMB_COLLARS_MAX*3-1:0] GROUP_TYPES = cmb_collar_type_table(GROUP);
  localparam [COLLARS*3-1:0] COLLAR_TYPES = GROUP_TYPES[COLLARS*3-1:0];
  localparam [TYPES*COLLARS-1:0] TYPE_COLLARS = type_collar_table(GROUP);
  localparam [TYPES*4-1:0] TYPE_BANK_BITS = type_shape_table(0);
  localparam [TYPES*4-1:0] TYPE_ROW_BITS = type_shape_table(1);
  localparam [TYPES*4-1:0] TYPE_COL_BITS = type_shape_table(2);
  localparam [TYPES*4-1:0] TYPE_LATENCY = type_shape_table(3);
  localparam [COLLARS-1:0] ANALYSER_COLLARS = analyser_collar_table(GROUP);
  localparam integer MAX_LATENCY = cmb_group_max_latency(GROUP);
  localparam [COUNT_W-1:0] DRAIN_BASE = 4'd4;
  localparam [COUNT_W-1:0] ABORT_COUNT = 4'd3 + MAX_LATENCY[COUNT_W-1:0];

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg sequential_reg;
  reg sequential_next;
  reg [COLLARS-1:0] remaining_collars_reg;
  reg [COLLARS-1:0] remaining_collars_next;
  reg [TYPES-1:0] remaining_types_reg;
  reg [TYPES-1:0] remaining_types_next;
  reg [2:0] pass_type_reg;
  reg [2:0] pass_type_next;
  reg [4:0] pass_collar_reg;
  reg [4:0] pass_collar_next;
  reg run_start_reg;
  reg run_start_next;
  reg [COLLARS-1:0] collar_test_reg;
  reg [COLLARS-1:0] collar_test_next;
  reg [COLLARS-1:0] collar_invalid_reg;
  reg [COLLARS-1:0] collar_invalid_next;
  reg [COLLARS-1:0] collar_active_reg;
  reg [COLLARS-1:0] collar_active_next;
  reg pass_end_reg;
  reg pass_end_next;
  reg done_reg;
  reg done_next;
  reg fail_reg;
  reg fail_next;
  reg corrected_reg;
  reg corrected_next;
  reg aborted_reg;
  reg aborted_next;
  reg invalid_reg;
  reg invalid_next;
  reg [COLLARS-1:0] done_map_reg;
  reg [COLLARS-1:0] done_map_next;
  reg [COLLARS-1:0] fail_map_reg;
  reg [COLLARS-1:0] fail_map_next;
  reg [COLLARS-1:0] invalid_map_reg;
  reg [COLLARS-1:0] invalid_map_next;
  reg seq_sequential_reg;
  reg [COLLARS-1:0] collar_uncorrectable_reg;
  reg run_logging_reg;
  reg run_drop_reg;
  reg run_bitmap_reg;
  reg run_resume_reg;
  reg run_analysis_reg;
  reg run_apply_end_reg;
  reg run_transparent_reg;
  reg run_ecc_reg;
  reg pass_predict_reg;
  reg pass_predict_next;
  reg [COLLARS-1:0] walk_collars_reg;
  reg [COLLARS-1:0] walk_collars_next;

  // A finished run waits in ST_END for the walks that its own passes
  // started, and ctrl_done follows their busy lines in the same cycle. We
  // keep those collars in a flop, so a walk that an earlier, aborted run left
  // behind holds nothing. An abort empties the set, so an aborted run ends on
  // its own count and leaves its walk to finish after ctrl_done.
  wire walks_busy = |(analysis_busy & walk_collars_reg);
  wire finishing = state_reg == ST_END && !walks_busy;
  wire busy = state_reg != ST_IDLE && !finishing;
  wire start_run = ctrl_start && !busy;
  // Outside ST_END busy is the state alone, so we decode the abort for the
  // issue stage from the state and keep analysis_busy off its path. An abort
  // in ST_END counts only while a walk holds the run.
  wire abort_issue = ctrl_abort && state_reg != ST_IDLE && state_reg != ST_ABORT
      && state_reg != ST_END;
  wire abort_run = abort_issue || (ctrl_abort && state_reg == ST_END && !finishing);

  // A resume run tests only the resume collar, whatever COLLAR_EN holds. A
  // transparent run never resumes, logs, analyses or applies.
  wire resume_mode = run_options[OPTION_RESUME] && diagnosis && !transparent_mode;
  wire [COLLARS-1:0] resume_collar_bit = {{COLLARS - 1{1'b0}}, 1'b1} << resume_collar;
  wire [COLLARS-1:0] run_collars = resume_mode ? resume_collar_bit : collar_enable;
  wire sequential_run = sequential_mode || diagnosis || resume_mode;
  wire [COLLARS-1:0] tested = run_collars & collar_valid;

  // Types present among the tested collars
  reg [TYPES-1:0] tested_types;
  integer collar;

  always @* begin
    tested_types = {TYPES{1'b0}};
    for (collar = 0; collar < COLLARS; collar = collar + 1) begin
      if (tested[collar]) tested_types[COLLAR_TYPES[collar*3+:3]] = 1'b1;
    end
  end

  // Next pass
  reg [4:0] first_collar;
  reg [2:0] first_type;
  reg [4:0] first_active;
  reg [COLLARS-1:0] first_type_collars;
  integer index;

  always @* begin
    first_collar = 5'd0;
    for (index = COLLARS - 1; index >= 0; index = index - 1) begin
      if (remaining_collars_reg[index]) first_collar = index[4:0];
    end
    first_type = 3'd0;
    for (index = TYPES - 1; index >= 0; index = index - 1) begin
      if (remaining_types_reg[index]) first_type = index[2:0];
    end
    first_type_collars = {COLLARS{1'b0}};
    for (index = 0; index < TYPES; index = index + 1) begin
      if (first_type == index[2:0]) first_type_collars = TYPE_COLLARS[index*COLLARS+:COLLARS];
    end
    first_active = 5'd0;
    for (index = COLLARS - 1; index >= 0; index = index - 1) begin
      if (first_type_collars[index] && collar_test_reg[index]) first_active = index[4:0];
    end
  end

  wire pass_left = sequential_reg ? remaining_collars_reg != {COLLARS{1'b0}}
      : remaining_types_reg != {TYPES{1'b0}};
  wire [COLLARS-1:0] first_collar_bit = {{COLLARS - 1{1'b0}}, 1'b1} << first_collar;
  wire [TYPES-1:0] first_type_bit = {{TYPES - 1{1'b0}}, 1'b1} << first_type;
  wire [COUNT_W-1:0] latency = TYPE_LATENCY[pass_type_reg*4+:COUNT_W];

  always @* begin
    state_next = state_reg;
    count_next = count_reg;
    sequential_next = sequential_reg;
    remaining_collars_next = remaining_collars_reg;
    remaining_types_next = remaining_types_reg;
    pass_type_next = pass_type_reg;
    pass_collar_next = pass_collar_reg;
    run_start_next = 1'b0;
    collar_test_next = collar_test_reg;
    collar_invalid_next = collar_invalid_reg;
    collar_active_next = collar_active_reg;
    pass_end_next = 1'b0;
    pass_predict_next = pass_predict_reg;
    walk_collars_next = walk_collars_reg;
    done_next = done_reg;
    fail_next = fail_reg;
    corrected_next = corrected_reg;
    aborted_next = aborted_reg;
    invalid_next = invalid_reg;
    done_map_next = done_map_reg;
    fail_map_next = fail_map_reg;
    invalid_map_next = invalid_map_reg;

    // Run fields end with the cycle of ctrl_done
    if (finishing) begin
      collar_test_next = {COLLARS{1'b0}};
      collar_invalid_next = {COLLARS{1'b0}};
      collar_active_next = {COLLARS{1'b0}};
      pass_predict_next = 1'b0;
    end

    // Failures of the passes, aborted ones included
    if (busy && fail_uncorrectable) begin
      fail_next = 1'b1;
    end
    if (busy && fail_flag && !fail_uncorrectable) begin
      corrected_next = 1'b1;
    end
    if (busy) begin
      fail_map_next = fail_map_reg | (collar_uncorrectable_reg & collar_test_reg);
    end

    if (abort_run) begin
      state_next = ST_ABORT;
      count_next = ABORT_COUNT;
      walk_collars_next = {COLLARS{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
        end
        ST_END: begin
          if (finishing) begin
            state_next = ST_IDLE;
            done_next  = 1'b1;
          end
        end
        ST_SELECT: begin
          // The prediction pass just ended, so its test pass follows
          if (pass_predict_reg) begin
            state_next = ST_SETUP;
            pass_predict_next = 1'b0;
          end else if (!pass_left) begin
            state_next = ST_END;
          end else if (sequential_reg) begin
            state_next = ST_SETUP;
            pass_predict_next = run_transparent_reg;
            remaining_collars_next = remaining_collars_reg & ~first_collar_bit;
            pass_type_next = COLLAR_TYPES[first_collar*3+:3];
            pass_collar_next = first_collar;
            collar_active_next = first_collar_bit;
          end else begin
            state_next = ST_SETUP;
            pass_predict_next = run_transparent_reg;
            remaining_types_next = remaining_types_reg & ~first_type_bit;
            pass_type_next = first_type;
            pass_collar_next = first_active;
            collar_active_next = collar_test_reg & first_type_collars;
          end
        end
        ST_SETUP, ST_RUN: begin
          state_next = ST_RUN;
          if (slots_done) begin
            state_next = ST_DRAIN;
            count_next = DRAIN_BASE + latency;
          end
        end
        ST_DRAIN: begin
          if (count_reg == {COUNT_W{1'b0}}) begin
            pass_end_next = 1'b1;
            if (!pass_predict_reg) begin
              done_map_next = done_map_reg | collar_active_reg;
            end
            if (run_analysis_reg) begin
              walk_collars_next = walk_collars_reg | (collar_active_reg & ANALYSER_COLLARS);
            end
            if (pass_left || pass_predict_reg) begin
              state_next = ST_SELECT;
            end else begin
              state_next = ST_END;
            end
          end else begin
            count_next = count_reg - 1'b1;
          end
        end
        default: begin
          if (count_reg == {COUNT_W{1'b0}}) begin
            state_next   = ST_END;
            aborted_next = 1'b1;
          end else begin
            count_next = count_reg - 1'b1;
          end
        end
      endcase
    end

    // Start, also in the cycle of ctrl_done
    if (start_run) begin
      state_next = ST_SELECT;
      sequential_next = sequential_run;
      remaining_collars_next = tested;
      remaining_types_next = tested_types;
      run_start_next = 1'b1;
      collar_test_next = tested;
      collar_invalid_next = run_collars & ~collar_valid;
      collar_active_next = {COLLARS{1'b0}};
      pass_predict_next = 1'b0;
      walk_collars_next = {COLLARS{1'b0}};
      done_next = 1'b0;
      fail_next = 1'b0;
      corrected_next = 1'b0;
      aborted_next = 1'b0;
      invalid_next = (run_collars & ~collar_valid) != {COLLARS{1'b0}};
      done_map_next = run_collars & ~collar_valid;
      fail_map_next = {COLLARS{1'b0}};
      invalid_map_next = run_collars & ~collar_valid;
    end
  end

  // Run flags
  always @(posedge clk) begin
    if (!rst_n) begin
      run_logging_reg <= 1'b0;
      run_drop_reg <= 1'b0;
      run_bitmap_reg <= 1'b0;
      run_resume_reg <= 1'b0;
      run_analysis_reg <= 1'b0;
      run_apply_end_reg <= 1'b0;
      run_transparent_reg <= 1'b0;
      run_ecc_reg <= 1'b0;
    end else if (start_run) begin
      run_logging_reg <= diagnosis && !transparent_mode;
      run_drop_reg <= run_options[OPTION_DROP];
      run_bitmap_reg <= run_options[OPTION_BITMAP];
      run_resume_reg <= resume_mode;
      run_analysis_reg <= run_options[OPTION_ANALYSIS] && !resume_mode && !transparent_mode;
      run_apply_end_reg <= run_options[OPTION_APPLY_END] && !diagnosis && !transparent_mode;
      run_transparent_reg <= transparent_mode;
      run_ecc_reg <= ecc_mode;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      count_reg <= {COUNT_W{1'b0}};
      sequential_reg <= 1'b0;
      remaining_collars_reg <= {COLLARS{1'b0}};
      remaining_types_reg <= {TYPES{1'b0}};
      pass_type_reg <= 3'd0;
      pass_collar_reg <= 5'd0;
      run_start_reg <= 1'b0;
      collar_test_reg <= {COLLARS{1'b0}};
      collar_invalid_reg <= {COLLARS{1'b0}};
      collar_active_reg <= {COLLARS{1'b0}};
      pass_end_reg <= 1'b0;
      pass_predict_reg <= 1'b0;
      walk_collars_reg <= {COLLARS{1'b0}};
      done_reg <= 1'b0;
      fail_reg <= 1'b0;
      corrected_reg <= 1'b0;
      aborted_reg <= 1'b0;
      invalid_reg <= 1'b0;
      done_map_reg <= {COLLARS{1'b0}};
      fail_map_reg <= {COLLARS{1'b0}};
      invalid_map_reg <= {COLLARS{1'b0}};
      seq_sequential_reg <= 1'b0;
      collar_uncorrectable_reg <= {COLLARS{1'b0}};
    end else begin
      state_reg <= state_next;
      count_reg <= count_next;
      sequential_reg <= sequential_next;
      remaining_collars_reg <= remaining_collars_next;
      remaining_types_reg <= remaining_types_next;
      pass_type_reg <= pass_type_next;
      pass_collar_reg <= pass_collar_next;
      run_start_reg <= run_start_next;
      collar_test_reg <= collar_test_next;
      collar_invalid_reg <= collar_invalid_next;
      collar_active_reg <= collar_active_next;
      pass_end_reg <= pass_end_next;
      pass_predict_reg <= pass_predict_next;
      walk_collars_reg <= walk_collars_next;
      done_reg <= done_next;
      fail_reg <= fail_next;
      corrected_reg <= corrected_next;
      aborted_reg <= aborted_next;
      invalid_reg <= invalid_next;
      done_map_reg <= done_map_next;
      fail_map_reg <= fail_map_next;
      invalid_map_reg <= invalid_map_next;
      seq_sequential_reg <= sequential_run;
      collar_uncorrectable_reg <= collar_uncorrectable;
    end
  end

  assign ctrl_busy = busy;
  assign ctrl_done = finishing;
  assign ctrl_fail = fail_reg;
  assign ctrl_error = aborted_reg;
  assign seq_sequential = seq_sequential_reg;
  assign seq_collar_enable = {{ENABLE_W - COLLARS{1'b0}}, run_collars};

  assign pass_prime = state_reg == ST_SELECT;
  assign pass_setup = state_reg == ST_SETUP && !abort_issue;
  assign issue_stop = abort_issue;
  assign pass_type = pass_type_reg;
  assign pass_collar = pass_collar_reg;
  assign pass_latency = latency[2:0];
  assign pass_bank_bits = TYPE_BANK_BITS[pass_type_reg*4+:2];
  assign pass_row_bits = TYPE_ROW_BITS[pass_type_reg*4+:4];
  assign pass_col_bits = TYPE_COL_BITS[pass_type_reg*4+:2];

  assign run_start = run_start_reg;
  assign collar_test = collar_test_reg;
  assign collar_invalid = collar_invalid_reg;
  assign collar_active = collar_active_reg;
  assign pass_end = pass_end_reg;
  assign run_logging = run_logging_reg;
  assign run_drop = run_drop_reg;
  assign run_bitmap = run_bitmap_reg;
  assign run_resume = run_resume_reg;
  assign run_analysis = run_analysis_reg;
  assign run_apply_end = run_apply_end_reg;
  assign run_transparent = run_transparent_reg;
  assign run_ecc = run_ecc_reg;
  assign pass_predict = pass_predict_reg;

  assign status_done = done_reg || finishing;
  assign status_fail = fail_reg;
  assign status_corrected = corrected_reg;
  assign status_aborted = aborted_reg;
  assign status_invalid = invalid_reg;
  assign done_map = done_map_reg;
  assign fail_map = fail_map_reg;
  assign invalid_map = invalid_map_reg;

endmodule
