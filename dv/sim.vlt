`verilator_config

// Coverage counts only the Verilog of rtl/, so every SystemVerilog file is off.
// A pattern on dv/ would also catch the RTL that unit file lists reach through
// dv/unit. Cover properties are user points, which coverage_off leaves alone.
coverage_off -file "*.sv"
coverage_off -file "*.svh"

// A function or task is expanded at every call, which made the top-level
// test module (dv/tests) 48 MB of C++. The functions of the test module and
// of the reference packages are kept as one C++ function each (the
// inline -task command is the no_inline_task of a control file). Tasks with
// timing stay expanded: kept whole, their wait statements are visited in
// another order, their triggers are numbered differently, and processes that
// wake in the same time step then run in another order, which drew $urandom
// in another order in random_programs_1. The functions of dv/tb stay
// expanded too, because the memory models call them from always blocks.
// A function that uses its module's variables is what IMPURE names.
// Only the top build defines CMB_SIM_NO_INLINE (dv/builds.txt); the group
// benches read dv/ref too and have not been compared with it.
`ifdef CMB_SIM_NO_INLINE
lint_off -rule IMPURE -file "*dv/tests/*"
lint_off -rule IMPURE -file "*dv/ref/*"
inline -module "cmb_ref_pkg" -task "*"
inline -module "cmb_ref_repair_pkg" -task "*"
inline -module "cmb_ref_flash_pkg" -task "*"
inline -module "cmb_ref_sched_pkg" -task "*"
inline -module "cmb_scoreboard" -task "*"
// The functions and the tasks without timing of dv/tests
inline -module "cmb_tb_tests" -task "analyse_collar"
inline -module "cmb_tb_tests" -task "check"
inline -module "cmb_tb_tests" -task "check_all_passed"
inline -module "cmb_tb_tests" -task "check_capture"
inline -module "cmb_tb_tests" -task "check_capture_stream"
inline -module "cmb_tb_tests" -task "check_code_table"
inline -module "cmb_tb_tests" -task "check_ecc_prefix"
inline -module "cmb_tb_tests" -task "check_latent_outcome"
inline -module "cmb_tb_tests" -task "check_pin_codewords"
inline -module "cmb_tb_tests" -task "check_stuck_outcome"
inline -module "cmb_tb_tests" -task "check_true"
inline -module "cmb_tb_tests" -task "check_word"
inline -module "cmb_tb_tests" -task "collar_of"
inline -module "cmb_tb_tests" -task "crc_step"
inline -module "cmb_tb_tests" -task "cut_contents"
inline -module "cmb_tb_tests" -task "ecc_expect"
inline -module "cmb_tb_tests" -task "ecc_register_word"
inline -module "cmb_tb_tests" -task "ecc_text"
inline -module "cmb_tb_tests" -task "element"
inline -module "cmb_tb_tests" -task "every_type"
inline -module "cmb_tb_tests" -task "exclude_spare_cells"
inline -module "cmb_tb_tests" -task "fail_case"
inline -module "cmb_tb_tests" -task "fault_cases"
inline -module "cmb_tb_tests" -task "fault_name"
inline -module "cmb_tb_tests" -task "field_check_passed"
inline -module "cmb_tb_tests" -task "field_frame_matches"
inline -module "cmb_tb_tests" -task "field_fused"
inline -module "cmb_tb_tests" -task "fill_instance_codewords"
inline -module "cmb_tb_tests" -task "finish_test"
inline -module "cmb_tb_tests" -task "first_op_of_element"
inline -module "cmb_tb_tests" -task "flash_blank_disturb"
inline -module "cmb_tb_tests" -task "flash_blank_disturb_expect"
inline -module "cmb_tb_tests" -task "flash_blank_example"
inline -module "cmb_tb_tests" -task "flash_blank_example_expect"
inline -module "cmb_tb_tests" -task "flash_check_model"
inline -module "cmb_tb_tests" -task "flash_event_cycle"
inline -module "cmb_tb_tests" -task "flash_event_short"
inline -module "cmb_tb_tests" -task "flash_example_setup"
inline -module "cmb_tb_tests" -task "flash_expect_failure"
inline -module "cmb_tb_tests" -task "flash_fault_case"
inline -module "cmb_tb_tests" -task "flash_fault_expect"
inline -module "cmb_tb_tests" -task "flash_first_pulse"
inline -module "cmb_tb_tests" -task "flash_fresh_banks"
inline -module "cmb_tb_tests" -task "flash_hold_expect"
inline -module "cmb_tb_tests" -task "flash_hold_pulse"
inline -module "cmb_tb_tests" -task "flash_hold_release"
inline -module "cmb_tb_tests" -task "flash_hold_setup"
inline -module "cmb_tb_tests" -task "flash_hold_timeout"
inline -module "cmb_tb_tests" -task "flash_offset"
inline -module "cmb_tb_tests" -task "flash_set_both"
inline -module "cmb_tb_tests" -task "flash_short_config"
inline -module "cmb_tb_tests" -task "flash_show_timing"
inline -module "cmb_tb_tests" -task "flash_source_line_check"
inline -module "cmb_tb_tests" -task "flash_source_line_missed"
inline -module "cmb_tb_tests" -task "flash_step"
inline -module "cmb_tb_tests" -task "flash_table_check"
inline -module "cmb_tb_tests" -task "flash_timing"
inline -module "cmb_tb_tests" -task "flash_width_at"
inline -module "cmb_tb_tests" -task "flip_bits"
inline -module "cmb_tb_tests" -task "group_indices"
inline -module "cmb_tb_tests" -task "group_of"
inline -module "cmb_tb_tests" -task "group_words"
inline -module "cmb_tb_tests" -task "has_fault"
inline -module "cmb_tb_tests" -task "has_text"
inline -module "cmb_tb_tests" -task "instance_of"
inline -module "cmb_tb_tests" -task "instance_text"
inline -module "cmb_tb_tests" -task "march_c_background"
inline -module "cmb_tb_tests" -task "march_run"
inline -module "cmb_tb_tests" -task "march_signatures"
inline -module "cmb_tb_tests" -task "ops_of_element"
inline -module "cmb_tb_tests" -task "pause_element"
inline -module "cmb_tb_tests" -task "prepare_retention"
inline -module "cmb_tb_tests" -task "random_bundle"
inline -module "cmb_tb_tests" -task "random_program"
inline -module "cmb_tb_tests" -task "random_word"
inline -module "cmb_tb_tests" -task "record_bits"
inline -module "cmb_tb_tests" -task "refused_config"
inline -module "cmb_tb_tests" -task "release_covers_row"
inline -module "cmb_tb_tests" -task "ring_test_config"
inline -module "cmb_tb_tests" -task "sched_abort_case"
inline -module "cmb_tb_tests" -task "sched_fail_first"
inline -module "cmb_tb_tests" -task "sched_flash"
inline -module "cmb_tb_tests" -task "sched_flash_timeout"
inline -module "cmb_tb_tests" -task "sched_group"
inline -module "cmb_tb_tests" -task "sched_march"
inline -module "cmb_tb_tests" -task "sched_outcome_case"
inline -module "cmb_tb_tests" -task "sched_report"
inline -module "cmb_tb_tests" -task "seq_reg"
inline -module "cmb_tb_tests" -task "set_cell"
inline -module "cmb_tb_tests" -task "set_program"
inline -module "cmb_tb_tests" -task "short_program"
inline -module "cmb_tb_tests" -task "show_ecc_registers"
inline -module "cmb_tb_tests" -task "single_collar"
inline -module "cmb_tb_tests" -task "spare_repair"
inline -module "cmb_tb_tests" -task "stuck_cell"
inline -module "cmb_tb_tests" -task "stuck_io"
inline -module "cmb_tb_tests" -task "transparent_compare"
inline -module "cmb_tb_tests" -task "transparent_dump"
inline -module "cmb_tb_tests" -task "transparent_groups"
inline -module "cmb_tb_tests" -task "transparent_march"
inline -module "cmb_tb_tests" -task "transparent_unchanged"
inline -module "cmb_tb_tests" -task "valid_user_program"
`endif

// The collar bench (dv/unit/collar/tb_collar_env.sv): the subroutines that
// only its initial process calls, tasks with timing among them, kept whole
// in each of the eight environments. The C++ went from 192 MB to 37 MB.
// Their only event controls are the two edges of the clock, whose triggers
// swap places but never fire in the same time step, so the processes run in
// the same order. The subroutines that the always blocks call stay expanded.
lint_off -rule IMPURE -file "*dv/unit/*"
inline -module "tb_collar_env" -task "check_ecc_registers"
inline -module "tb_collar_env" -task "check_register"
inline -module "tb_collar_env" -task "distinct_words"
inline -module "tb_collar_env" -task "drive_check"
inline -module "tb_collar_env" -task "drive_idle"
inline -module "tb_collar_env" -task "drive_op"
inline -module "tb_collar_env" -task "ecc_backgrounds"
inline -module "tb_collar_env" -task "ecc_case"
inline -module "tb_collar_env" -task "ecc_counts"
inline -module "tb_collar_env" -task "ecc_flips"
inline -module "tb_collar_env" -task "ecc_graded"
inline -module "tb_collar_env" -task "ecc_op"
inline -module "tb_collar_env" -task "ecc_random"
inline -module "tb_collar_env" -task "ecc_start"
inline -module "tb_collar_env" -task "ecc_tests"
inline -module "tb_collar_env" -task "end_pass"
inline -module "tb_collar_env" -task "end_prediction"
inline -module "tb_collar_env" -task "issue"
inline -module "tb_collar_env" -task "ordinary_tests"
inline -module "tb_collar_env" -task "program_op"
inline -module "tb_collar_env" -task "random_flip"
inline -module "tb_collar_env" -task "random_op"
inline -module "tb_collar_env" -task "random_word"
inline -module "tb_collar_env" -task "register_image"
inline -module "tb_collar_env" -task "register_length"
inline -module "tb_collar_env" -task "ring_scan"
inline -module "tb_collar_env" -task "ring_select"
inline -module "tb_collar_env" -task "ring_write"
inline -module "tb_collar_env" -task "slice_bit"
inline -module "tb_collar_env" -task "spec_type"
inline -module "tb_collar_env" -task "start_run"
inline -module "tb_collar_env" -task "transparent_random"
inline -module "tb_collar_env" -task "transparent_run"
inline -module "tb_collar_env" -task "transparent_tests"
inline -module "tb_collar_env" -task "word_address"
