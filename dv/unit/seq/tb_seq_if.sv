// Sequencer pins as seen by the test environment
interface tb_seq_if #(
    parameter int W = 144
) (
    input logic clk
);

  logic rst_n;
  logic s_reg_valid;
  logic s_reg_write;
  logic [11:0] s_reg_addr;
  logic [31:0] s_reg_wdata;
  logic s_reg_done;
  logic s_reg_error;
  logic [31:0] s_reg_rdata;
  logic ctrl_start;
  logic ctrl_abort;
  logic cfg_locked;
  logic ctrl_busy;
  logic ctrl_done;
  logic ctrl_fail;
  logic ctrl_error;
  logic [17:0] seq_collar_enable;
  logic seq_sequential;
  logic tb_valid;
  logic tb_write;
  logic tb_compare;
  logic tb_masked;
  logic [1:0] tb_bank;
  logic [9:0] tb_row;
  logic [2:0] tb_col;
  logic [2:0] tb_background;
  logic tb_polarity;
  logic [4:0] tb_element;
  logic [2:0] tb_operation;
  logic [3:0] tb_repeat;
  logic tb_first;
  logic tb_sigcheck;
  logic tb_grade;
  logic tb_search;
  logic tb_dont_care;
  logic tb_later;
  logic run_start;
  logic run_logging;
  logic run_drop;
  logic run_bitmap;
  logic run_resume;
  logic run_analysis;
  logic run_apply_end;
  logic run_transparent;
  logic run_ecc;
  logic pass_predict;
  logic program_long;
  logic [17:0] collar_test;
  logic [17:0] collar_invalid;
  logic [17:0] collar_active;
  logic pass_end;
  logic [W-1:0] user_bg_a;
  logic [W-1:0] user_bg_b;
  logic [W-1:0] user_mask;
  logic fail_flag;
  logic [W-1:0] fail_bits;
  logic [17:0] collar_fail;
  logic fail_uncorrectable;
  logic [17:0] collar_uncorrectable;
  logic [1:0] credit_return;
  logic [4:0] resume_collar;
  logic credit_hold;
  logic [1:0] held_return;
  logic shadow_valid;
  logic shadow_loggable;
  logic [33:0] shadow_cycle;
  logic [4:0] shadow_element;
  logic [2:0] shadow_operation;
  logic [3:0] shadow_repeat;
  logic [1:0] shadow_bank;
  logic [9:0] shadow_row;
  logic [2:0] shadow_col;
  logic [4:0] shadow_collar;
  logic [W-1:0] shadow_fail_bits;
  logic shadow_fail;
  logic [17:0] analysis_busy;
  logic [17:0] walk_busy;
  logic [1:0] ring_cmd;
  logic [2:0] ring_reg;
  logic ring_si;
  logic ring_so;

  // Loggable results hand their credit straight back unless the test holds
  // them in its own pool
  assign credit_return = credit_hold ? held_return : {1'b0, shadow_valid && shadow_loggable};

endinterface
