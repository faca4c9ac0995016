// RAM sequencer of one collar group. It runs the selected March program on
// the group's enabled collars in passes, one operation a cycle on the test
// bus, and takes the collars' compare results both ORed and one bit per
// collar. The run's outcome follows the uncorrectable lines, and the datalog
// side the fail line. Its parts are the register block, the microcode store,
// the run and pass control, the issue stage and the collar ring master.
// LOG_DEPTH 0 takes the group's datalog depth from the memory map. A group of
// fewer collars than its row (16, or 18 in the TCAM group) holds the first
// COLLARS of that row of the inventory, and one collar is the dedicated case.
module cmb_ram_sequencer #(
    parameter integer GROUP = 0,
    parameter integer COLLARS = 16,
    parameter integer LOG_DEPTH = 0
) (
    input clk,
    input rst_n,

    input s_reg_valid,
    input s_reg_write,
    input [11:0] s_reg_addr,
    input [31:0] s_reg_wdata,
    output s_reg_done,
    output s_reg_error,
    output [31:0] s_reg_rdata,

    input ctrl_start,
    input ctrl_abort,
    input cfg_locked,
    output ctrl_busy,
    output ctrl_done,
    output ctrl_fail,
    output ctrl_error,
    output [(GROUP == 2 ? 18 : 16)-1:0] seq_collar_enable,
    output seq_sequential,
    input [COLLARS-1:0] analysis_busy,
    input repair_busy,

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
    output program_long,
    output [cmb_group_width(GROUP)-1:0] user_bg_a,
    output [cmb_group_width(GROUP)-1:0] user_bg_b,
    output [cmb_group_width(GROUP)-1:0] user_mask,

    input fail_flag,
    input [cmb_group_width(GROUP)-1:0] fail_bits,
    // The maps follow the uncorrectable lines, which equal the fail lines
    // outside ECC runs, so the per-collar fail line is left unused
    // verilator lint_off UNUSEDSIGNAL
    input [COLLARS-1:0] collar_fail,
    // verilator lint_on UNUSEDSIGNAL
    input fail_uncorrectable,
    input [COLLARS-1:0] collar_uncorrectable,

    input [1:0] credit_return,
    output credit_stall,
    input [4:0] resume_collar,
    input log_overflow,
    input syn_overflow,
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
    output shadow_fail,

    output [1:0] ring_cmd,
    output [2:0] ring_reg,
    output ring_si,
    input ring_so,
    output resource_update
);

  `include "cmb_memory_map.vh"

  localparam integer CREDIT_DEPTH = LOG_DEPTH > 0 ? LOG_DEPTH : 5 + cmb_group_max_latency(
      GROUP
  ) + 8 + 2;

  // Configuration and status
  wire [1:0] program_select;
  wire sequential_mode;
  wire [4:0] run_options;
  wire transparent_mode;
  wire ecc_mode;
  wire [COLLARS-1:0] collar_enable;
  wire [5:0] user_length;
  wire [23:0] pause0;
  wire [23:0] pause1;
  wire [23:0] pause2;
  wire status_done;
  wire status_fail;
  wire status_corrected;
  wire status_aborted;
  wire status_invalid;
  wire status_stalled;
  wire [COLLARS-1:0] done_map;
  wire [COLLARS-1:0] fail_map;
  wire [COLLARS-1:0] collar_invalid_map;
  wire [33:0] test_cycle;
  wire [19:0] summary;
  wire truncated;
  wire status_truncated;
  wire diagnosis;
  wire [COLLARS-1:0] collar_valid;
  wire [31:0] slot_map;

  // Store access
  wire store_write;
  wire store_ops;
  wire [4:0] store_index;
  wire [31:0] store_wdata;
  wire [4:0] read_index;
  wire [25:0] read_cfg;
  wire [31:0] read_ops;
  wire [4:0] fetch_index;
  wire [25:0] fetch_cfg;
  wire [31:0] fetch_ops;
  wire [3:0] fetch_log_count;

  // Pass control
  wire slots_done;
  wire return_fail;
  wire return_uncorrectable;
  wire pass_prime;
  wire pass_setup;
  wire issue_stop;
  wire [2:0] pass_type;
  wire [4:0] pass_collar;
  wire [2:0] pass_latency;
  wire [1:0] pass_bank_bits;
  wire [3:0] pass_row_bits;
  wire [1:0] pass_col_bits;

  // Ring window
  wire ring_start;
  wire [4:0] ring_collar;
  wire [2:0] ring_register;
  wire ring_write;
  wire [63:0] ring_wdata;
  wire ring_busy;
  wire ring_done;
  wire ring_dropped;
  wire [63:0] ring_rdata;

  cmb_seq_regs #(
      .GROUP  (GROUP),
      .COLLARS(COLLARS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_reg_valid    (s_reg_valid),
      .s_reg_write    (s_reg_write),
      .s_reg_addr     (s_reg_addr),
      .s_reg_wdata    (s_reg_wdata),
      .s_reg_done     (s_reg_done),
      .s_reg_error    (s_reg_error),
      .s_reg_rdata    (s_reg_rdata),
      .cfg_locked     (cfg_locked),
      .run_busy       (ctrl_busy),
      .status_done    (status_done),
      .status_fail    (status_fail),
      .status_aborted (status_aborted),
      .status_invalid (status_invalid),
      .status_stalled (status_stalled),
      .status_corrected(status_corrected),
      .status_collar  (pass_collar),
      .status_type    (pass_type),
      .done_map       (done_map),
      .fail_map       (fail_map),
      .invalid_map    (collar_invalid_map),
      .test_cycle     (test_cycle),
      .summary        (summary),
      .truncated      (status_truncated),
      .log_overflow   (log_overflow),
      .syn_overflow   (syn_overflow),
      .repair_busy    (repair_busy),
      .collar_test    (collar_test),
      .program_select (program_select),
      .sequential_mode(sequential_mode),
      .run_options    (run_options),
      .transparent_mode(transparent_mode),
      .ecc_mode       (ecc_mode),
      .collar_enable  (collar_enable),
      .user_length    (user_length),
      .pause0         (pause0),
      .pause1         (pause1),
      .pause2         (pause2),
      .user_bg_a      (user_bg_a),
      .user_bg_b      (user_bg_b),
      .user_mask      (user_mask),
      .store_write    (store_write),
      .store_ops      (store_ops),
      .store_index    (store_index),
      .store_wdata    (store_wdata),
      .read_index     (read_index),
      .read_cfg       (read_cfg),
      .read_ops       (read_ops),
      .ring_start     (ring_start),
      .ring_collar    (ring_collar),
      .ring_register  (ring_register),
      .ring_write     (ring_write),
      .ring_wdata     (ring_wdata),
      .ring_busy      (ring_busy),
      .ring_done      (ring_done),
      .ring_dropped   (ring_dropped),
      .ring_rdata     (ring_rdata)
  );

  cmb_seq_program #(
      .GROUP  (GROUP),
      .COLLARS(COLLARS)
  ) u_program (
      .clk             (clk),
      .rst_n           (rst_n),
      .store_write     (store_write),
      .store_ops       (store_ops),
      .store_index     (store_index),
      .store_wdata     (store_wdata),
      .read_index      (read_index),
      .read_cfg        (read_cfg),
      .read_ops        (read_ops),
      .program_select  (program_select),
      .transparent_mode(transparent_mode),
      .ecc_mode        (ecc_mode),
      .user_length     (user_length),
      .pause0          (pause0),
      .pause1          (pause1),
      .pause2          (pause2),
      .summary         (summary),
      .truncated       (truncated),
      .status_truncated(status_truncated),
      .diagnosis       (diagnosis),
      .collar_valid    (collar_valid),
      .slot_map        (slot_map),
      .fetch_index     (fetch_index),
      .fetch_cfg       (fetch_cfg),
      .fetch_ops       (fetch_ops),
      .fetch_log_count (fetch_log_count)
  );

  cmb_seq_pass #(
      .GROUP  (GROUP),
      .COLLARS(COLLARS)
  ) u_pass (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_start       (ctrl_start),
      .ctrl_abort       (ctrl_abort),
      .ctrl_busy        (ctrl_busy),
      .ctrl_done        (ctrl_done),
      .ctrl_fail        (ctrl_fail),
      .ctrl_error       (ctrl_error),
      .seq_sequential   (seq_sequential),
      .seq_collar_enable(seq_collar_enable),
      .collar_enable    (collar_enable),
      .collar_valid     (collar_valid),
      .sequential_mode  (sequential_mode),
      .transparent_mode (transparent_mode),
      .ecc_mode         (ecc_mode),
      .run_options      (run_options),
      .resume_collar    (resume_collar),
      .diagnosis        (diagnosis),
      .analysis_busy    (analysis_busy),
      .slots_done       (slots_done),
      .fail_flag        (return_fail),
      .fail_uncorrectable(return_uncorrectable),
      .collar_uncorrectable(collar_uncorrectable),
      .pass_prime       (pass_prime),
      .pass_setup       (pass_setup),
      .issue_stop       (issue_stop),
      .pass_type        (pass_type),
      .pass_collar      (pass_collar),
      .pass_latency     (pass_latency),
      .pass_bank_bits   (pass_bank_bits),
      .pass_row_bits    (pass_row_bits),
      .pass_col_bits    (pass_col_bits),
      .run_start        (run_start),
      .collar_test      (collar_test),
      .collar_invalid   (collar_invalid),
      .collar_active    (collar_active),
      .pass_end         (pass_end),
      .run_logging      (run_logging),
      .run_drop         (run_drop),
      .run_bitmap       (run_bitmap),
      .run_resume       (run_resume),
      .run_analysis     (run_analysis),
      .run_apply_end    (run_apply_end),
      .run_transparent  (run_transparent),
      .run_ecc          (run_ecc),
      .pass_predict     (pass_predict),
      .status_done      (status_done),
      .status_fail      (status_fail),
      .status_corrected (status_corrected),
      .status_aborted   (status_aborted),
      .status_invalid   (status_invalid),
      .done_map         (done_map),
      .fail_map         (fail_map),
      .invalid_map      (collar_invalid_map)
  );

  // Only the stall policy outside a resume run holds issue on credits
  wire credit_mode = !run_drop && !run_resume;

  cmb_seq_issue #(
      .GROUP       (GROUP),
      .CREDIT_DEPTH(CREDIT_DEPTH)
  ) u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_start        (run_start),
      .run_transparent  (run_transparent),
      .run_ecc          (run_ecc),
      .pass_predict     (pass_predict),
      .credit_mode      (credit_mode),
      .pass_prime       (pass_prime),
      .pass_setup       (pass_setup),
      .issue_stop       (issue_stop),
      .pass_latency     (pass_latency),
      .pass_collar      (pass_collar),
      .pass_bank_bits   (pass_bank_bits),
      .pass_row_bits    (pass_row_bits),
      .pass_col_bits    (pass_col_bits),
      .slots_done       (slots_done),
      .test_cycle       (test_cycle),
      .stalled          (status_stalled),
      .slot_map         (slot_map),
      .fetch_index      (fetch_index),
      .fetch_cfg        (fetch_cfg),
      .fetch_ops        (fetch_ops),
      .fetch_log_count  (fetch_log_count),
      .pause0           (pause0),
      .pause1           (pause1),
      .pause2           (pause2),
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
      .tb_sigcheck      (tb_sigcheck),
      .tb_grade         (tb_grade),
      .tb_search        (tb_search),
      .tb_dont_care     (tb_dont_care),
      .tb_later         (tb_later),
      .fail_flag        (fail_flag),
      .fail_uncorrectable(fail_uncorrectable),
      .fail_bits        (fail_bits),
      .credit_return    (credit_return),
      .return_fail      (return_fail),
      .return_uncorrectable(return_uncorrectable),
      .shadow_valid     (shadow_valid),
      .shadow_loggable  (shadow_loggable),
      .shadow_cycle     (shadow_cycle),
      .shadow_element   (shadow_element),
      .shadow_operation (shadow_operation),
      .shadow_repeat    (shadow_repeat),
      .shadow_read_index(shadow_read_index),
      .shadow_bank      (shadow_bank),
      .shadow_row       (shadow_row),
      .shadow_col       (shadow_col),
      .shadow_collar    (shadow_collar),
      .shadow_fail_bits (shadow_fail_bits),
      .shadow_fail      (shadow_fail)
  );

  cmb_ring_master #(
      .COLLARS(COLLARS)
  ) u_ring_master (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (ring_start),
      .collar         (ring_collar),
      .register       (ring_register),
      .write          (ring_write),
      .wdata          (ring_wdata),
      .busy           (ring_busy),
      .done           (ring_done),
      .write_dropped  (ring_dropped),
      .rdata          (ring_rdata),
      .collar_test    (collar_test),
      .repair_busy    (repair_busy),
      .resource_update(resource_update),
      .ring_cmd       (ring_cmd),
      .ring_reg       (ring_reg),
      .ring_si        (ring_si),
      .ring_so        (ring_so)
  );

  // A group larger than its row of the inventory fails elaboration on a
  // missing module. The port list spells out the row's width, because it
  // comes before the memory map, so the map is checked against it here.
  generate
    if (COLLARS < 1 || COLLARS > cmb_group_collars(GROUP)) begin : g_collars_out_of_range
      cmb_ram_sequencer_collar_count_out_of_range u_out_of_range ();
    end
    if ((GROUP == 2 ? 18 : 16) != cmb_group_collars(GROUP)) begin : g_row_width_mismatch
      cmb_ram_sequencer_row_width_mismatch u_row_width_mismatch ();
    end
  endgenerate

  assign program_long = truncated && run_logging;
  assign credit_stall = status_stalled;

endmodule
