// Bound checker for cmb_ring_node
module cmb_ring_node_checker #(
    parameter int REPAIRABLE = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] ring_cmd,
    input logic [ 2:0] ring_reg,
    input logic        test_mode,
    input logic        select_hold_reg,
    input logic        resource_write,
    input logic        signature_clear,
    input logic        prediction_done,
    input logic [31:0] prediction_reg
);

  localparam logic [1:0] CMD_IDLE = 2'd0;
  localparam logic [1:0] CMD_SHIFT = 2'd2;
  localparam logic [1:0] CMD_UPDATE = 2'd3;
  localparam logic [2:0] REG_SELECT = 3'd0;
  localparam logic [2:0] REG_RESOURCE = 3'd5;
  localparam logic [2:0] REG_PREDICTION = 3'd6;

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Ring commands
  register_in_range :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    ring_cmd != CMD_IDLE |-> ring_reg <= REG_PREDICTION);

  register_stable_in_scan :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    (ring_cmd == CMD_SHIFT || ring_cmd == CMD_UPDATE) && $past(
      ring_cmd
  ) != CMD_IDLE |-> ring_reg == $past(
      ring_reg
  ));

  // Repair hook
  resource_write_legal :
  assert property (@(posedge clk) disable iff (!armed)
    resource_write |-> rst_n && REPAIRABLE != 0 && ring_cmd == CMD_UPDATE
        && ring_reg == REG_RESOURCE && select_hold_reg && !test_mode);

  no_write_in_test :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    test_mode && ring_cmd == CMD_UPDATE && ring_reg != REG_SELECT |-> !resource_write);

  // PREDICTION changes only at a transparent run start or a prediction pass
  // end, never through the ring
  prediction_read_only :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    !signature_clear && !prediction_done |=> $stable(
      prediction_reg
  ));

endmodule

bind cmb_ring_node cmb_ring_node_checker #(
    .REPAIRABLE(REPAIRABLE)
) u_cmb_ring_node_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ring_cmd       (ring_cmd),
    .ring_reg       (ring_reg),
    .test_mode      (test_mode),
    .select_hold_reg(select_hold_reg),
    .resource_write (resource_write),
    .signature_clear(signature_clear),
    .prediction_done(prediction_done),
    .prediction_reg (prediction_reg)
);
