// Bound checker for cmb_repair_ctrl
module cmb_repair_ctrl_checker (
    input logic clk,
    input logic rst_n,
    input logic por_rst_n,
    input logic s_reg_valid,
    input logic s_reg_done,
    input logic repair_apply,
    input logic repair_clear,
    input logic chain_update,
    input logic fuse_req,
    input logic fuse_write,
    input logic fuse_shift,
    input logic fuse_sdo,
    input logic fuse_ack,
    input logic [23:0] repair_mask,
    input logic [23:0] timeout_reg,
    input logic [3:0] command_reg
);

  localparam int FRAME_BITS = 1040;

  logic armed = 1'b0;
  int   shift_run = 0;

  always_ff @(posedge clk) begin
    if (!por_rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!por_rst_n) shift_run <= 0;
    else if (fuse_shift) shift_run <= shift_run + 1;
    else shift_run <= 0;
  end

  // Fuse port
  no_request_while_ack :
  assert property (@(posedge clk) disable iff (!armed || !por_rst_n)
    $rose(fuse_req) |-> !fuse_ack);

  write_stable_while_request :
  assert property (@(posedge clk) disable iff (!armed || !por_rst_n)
    fuse_req && $past(fuse_req) |-> fuse_write == $past(fuse_write));

  shift_inside_request :
  assert property (@(posedge clk) disable iff (!armed || !por_rst_n)
    fuse_shift |-> fuse_req);

  shift_length :
  assert property (@(posedge clk) disable iff (!armed || !por_rst_n)
    $past(por_rst_n) && !fuse_shift && $past(fuse_shift) |-> shift_run == FRAME_BITS);

  shift_bound :
  assert property (@(posedge clk) disable iff (!armed || !por_rst_n)
    shift_run <= FRAME_BITS);

  request_ends_with_shift :
  assert property (@(posedge clk) disable iff (!armed || !por_rst_n)
    $past(por_rst_n) && $fell(fuse_shift) |-> !fuse_req);

  sdo_quiet :
  assert property (@(posedge clk) disable iff (!armed || !por_rst_n)
    !(fuse_shift && fuse_write) |-> !fuse_sdo);

  // Register port and repair register strobes
  done_after_request :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    $past(rst_n, 2) && s_reg_done |-> $past(s_reg_valid, 2));

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    s_reg_done |=> !s_reg_done);

  // A write in a reset cycle is answered with error, so it must not land
  reset_write_lands_nowhere :
  assert property (@(posedge clk) disable iff (!armed || !por_rst_n)
    !rst_n |=> $stable({repair_mask, timeout_reg, command_reg}) && !repair_apply && !repair_clear);

  one_strobe :
  assert property (@(posedge clk) disable iff (!armed || !por_rst_n)
    $onehot0({repair_apply, repair_clear, chain_update}));

endmodule

bind cmb_repair_ctrl cmb_repair_ctrl_checker u_cmb_repair_ctrl_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .por_rst_n   (por_rst_n),
    .s_reg_valid (s_reg_valid),
    .s_reg_done  (s_reg_done),
    .repair_apply(repair_apply),
    .repair_clear(repair_clear),
    .chain_update(chain_update),
    .fuse_req    (fuse_req),
    .fuse_write  (fuse_write),
    .fuse_shift  (fuse_shift),
    .fuse_sdo    (fuse_sdo),
    .fuse_ack    (fuse_ack),
    .repair_mask (repair_mask),
    .timeout_reg (timeout_reg),
    .command_reg (command_reg)
);
