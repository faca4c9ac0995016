# m98: the arbiter's in-reset answer takes the repair window's done without
# its own window
#
# The repair controller answers an access exactly two cycles after its
# valid, and it resets on the same retimed rst_n as the arbiter, so its done
# comes only while the arbiter waits on the repair window. The proof joins
# the arbiter to the repair controller as cmb_top does, with the other six
# windows free, in two tasks, and both must pass.
#
# invariant: on the clean pair from reset, a valid, request or done of the
# repair window comes only while the arbiter waits on that window alone,
# with the watchdog at 0, 1 or 2 cycles.
#
# equal: both copies expose every register as an output, and each compare of
# the miter is assumed in the first step and asserted in every later one
# (1-induction). The invariant is assumed of the clean copy only, because
# assuming it of the mutated copy would hide a state in which that copy
# breaks it. prep drops the unread top byte of the repair controller's
# write data register, and the exposed register shows it as x, so setundef
# ties those bits to 0 in both copies. Neither module assigns x elsewhere.

[tasks]
invariant
equal

[options]
mode prove
depth 1

[engines]
invariant: smtbmc boolector
equal: smtbmc boolector

[script]
invariant:
read_slang --top proof_window -I gold/include gold/access/cmb_reg_arbiter.v gold/repair/cmb_repair_ctrl.v proof_window.sv
prep -top proof_window
flatten
memory_map
chformal -lower
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w proof_window
--

equal:
read_slang --top proof_window -I gold/include gold/access/cmb_reg_arbiter.v gold/repair/cmb_repair_ctrl.v proof_window.sv
prep -top proof_window
flatten
memory_map
chformal -lower
chformal -assert -assert2assume
expose -dff
setundef -undriven -zero
rename proof_window gold
design -stash gold
read_slang --top proof_window -I gate/include gate/access/cmb_reg_arbiter.v gate/repair/cmb_repair_ctrl.v proof_window.sv
prep -top proof_window
flatten
memory_map
chformal -lower
chformal -assert -remove
expose -dff
setundef -undriven -zero
rename proof_window gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

# One check per compared port, which lets the solver substitute equal state
chformal -assert -remove
techmap -max_iter 1 -map compare_map.v t:$eqx
--

[files]
gold
gate

[file proof_window.sv]
// The arbiter with the repair controller on window 6, as cmb_top joins them
module proof_window #(
    parameter integer REPAIRABLE = 24
) (
    input clk,
    input rst_n,
    input por_rst_n,
    input fuse_autoload,

    input s_tap_valid,
    input s_tap_write,
    input [15:0] s_tap_addr,
    input [31:0] s_tap_wdata,
    output s_tap_done,
    output s_tap_error,
    output [31:0] s_tap_rdata,

    input s_apb_valid,
    input s_apb_write,
    input [15:0] s_apb_addr,
    input [31:0] s_apb_wdata,
    output s_apb_done,
    output s_apb_error,
    output [31:0] s_apb_rdata,

    output [5:0] other_valid,
    output m_blk_write,
    output [11:0] m_blk_addr,
    output [31:0] m_blk_wdata,
    input [5:0] other_done,
    input [5:0] other_error,
    input [6*32-1:0] other_rdata,

    input sched_busy,
    input resource_update,
    output repair_busy,
    output repair_loaded,
    input [REPAIRABLE*42-1:0] repair_value,
    input [REPAIRABLE*42-1:0] analysis_result,
    input [REPAIRABLE*20-1:0] analysis_status,
    input [REPAIRABLE-1:0] analysis_pending,
    input [REPAIRABLE-1:0] analysis_unrepairable,
    output [REPAIRABLE-1:0] repair_mask,
    output repair_apply,
    output repair_clear,
    output chain_capture,
    output chain_shift,
    output chain_update,
    output chain_si,
    input chain_so,
    output fuse_req,
    output fuse_write,
    output fuse_shift,
    output fuse_sdo,
    input fuse_ack,
    input fuse_sdi
);

  wire [6:0] m_blk_valid;
  wire repair_done;
  wire repair_error;
  wire [31:0] repair_rdata;

  assign other_valid = m_blk_valid[5:0];

  cmb_reg_arbiter u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tap_valid(s_tap_valid),
      .s_tap_write(s_tap_write),
      .s_tap_addr (s_tap_addr),
      .s_tap_wdata(s_tap_wdata),
      .s_tap_done (s_tap_done),
      .s_tap_error(s_tap_error),
      .s_tap_rdata(s_tap_rdata),
      .s_apb_valid(s_apb_valid),
      .s_apb_write(s_apb_write),
      .s_apb_addr (s_apb_addr),
      .s_apb_wdata(s_apb_wdata),
      .s_apb_done (s_apb_done),
      .s_apb_error(s_apb_error),
      .s_apb_rdata(s_apb_rdata),
      .m_blk_valid(m_blk_valid),
      .m_blk_write(m_blk_write),
      .m_blk_addr (m_blk_addr),
      .m_blk_wdata(m_blk_wdata),
      .s_blk_done ({repair_done, other_done}),
      .s_blk_error({repair_error, other_error}),
      .s_blk_rdata({repair_rdata, other_rdata})
  );

  cmb_repair_ctrl #(
      .REPAIRABLE(REPAIRABLE)
  ) u_repair_ctrl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .por_rst_n            (por_rst_n),
      .fuse_autoload        (fuse_autoload),
      .s_reg_valid          (m_blk_valid[6]),
      .s_reg_write          (m_blk_write),
      .s_reg_addr           (m_blk_addr),
      .s_reg_wdata          (m_blk_wdata),
      .s_reg_done           (repair_done),
      .s_reg_error          (repair_error),
      .s_reg_rdata          (repair_rdata),
      .sched_busy           (sched_busy),
      .resource_update      (resource_update),
      .repair_busy          (repair_busy),
      .repair_loaded        (repair_loaded),
      .repair_value         (repair_value),
      .analysis_result      (analysis_result),
      .analysis_status      (analysis_status),
      .analysis_pending     (analysis_pending),
      .analysis_unrepairable(analysis_unrepairable),
      .repair_mask          (repair_mask),
      .repair_apply         (repair_apply),
      .repair_clear         (repair_clear),
      .chain_capture        (chain_capture),
      .chain_shift          (chain_shift),
      .chain_update         (chain_update),
      .chain_si             (chain_si),
      .chain_so             (chain_so),
      .fuse_req             (fuse_req),
      .fuse_write           (fuse_write),
      .fuse_shift           (fuse_shift),
      .fuse_sdo             (fuse_sdo),
      .fuse_ack             (fuse_ack),
      .fuse_sdi             (fuse_sdi)
  );

endmodule

module proof_window_check (
    input state,
    input [6:0] window,
    input [6:0] valid,
    input [6:0] watchdog,
    input request,
    input done
);
  localparam ST_WAIT = 1'b1;
  localparam [6:0] REPAIR_WINDOW = 7'b100_0000;

  wire waiting = state == ST_WAIT && window == REPAIR_WINDOW;

  always @* begin
    assert (!valid[6] || (waiting && watchdog == 7'd0));
    assert (!request || (waiting && valid == 7'd0 && watchdog == 7'd1));
    assert (!done || (waiting && valid == 7'd0 && watchdog == 7'd2));
  end
endmodule

bind proof_window proof_window_check u_proof_check (
    .state   (u_arbiter.state_reg),
    .window  (u_arbiter.window_reg),
    .valid   (u_arbiter.blk_valid_reg),
    .watchdog(u_arbiter.watchdog_reg),
    .request (u_repair_ctrl.request_reg),
    .done    (u_repair_ctrl.done_reg)
);

[file compare_map.v]
// Every compare of the miter is assumed in the first step, asserted after
(* techmap_celltype = "$eqx" *)
module compare_map (
    A,
    B,
    Y
);
  parameter A_SIGNED = 0;
  parameter B_SIGNED = 0;
  parameter A_WIDTH = 1;
  parameter B_WIDTH = 1;
  parameter Y_WIDTH = 1;
  input [A_WIDTH-1:0] A;
  input [B_WIDTH-1:0] B;
  output [Y_WIDTH-1:0] Y;
  wire start;

  assign Y = A === B;
  \$initstate first_step (.Y(start));
  \$assume start_equal (
      .A (Y[0]),
      .EN(start)
  );
  \$assert stay_equal (
      .A (Y[0]),
      .EN(!start)
  );
endmodule
