// Bound checker for cmb_redundancy_analyzer
module cmb_redundancy_analyzer_checker #(
    parameter int SLOTS = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             pass_start,
    input logic             pass_done,
    input logic             busy,
    input logic             pending,
    input logic             unrepairable,
    input logic [     41:0] result,
    input logic [     19:0] status,
    input logic             word_valid_reg,
    input logic             walking_reg,
    input logic [SLOTS-1:0] list_valid_reg,
    input logic [      1:0] row_en_reg,
    input logic [      1:0] row_applied_reg,
    input logic [      1:0] col_en_reg,
    input logic [      1:0] col_applied_reg
);

  // Checks start at the first edge in reset, because the flops hold random
  // values before it.
  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  wire [2:0] rows_allocated = 3'(status[13:12]) + 3'(status[17:16]);
  wire [2:0] cols_allocated = 3'(status[15:14]) + 3'(status[19:18]);
  wire [1:0] rows_applied = 2'(row_applied_reg[0]) + 2'(row_applied_reg[1]);
  wire [1:0] cols_applied = 2'(col_applied_reg[0]) + 2'(col_applied_reg[1]);

  // Spare budget: two rows and two columns, applied ones included
  spare_rows :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    rows_allocated + 3'(rows_applied) <= 3'd2);

  spare_columns :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    cols_allocated + 3'(cols_applied) <= 3'd2);

  applied_spares_enabled :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    (row_applied_reg & ~row_en_reg) == 2'b00 && (col_applied_reg & ~col_en_reg) == 2'b00);

  // Fault list
  wire [3:0] list_entries_used = 4'($countones(list_valid_reg));

  list_entries :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    list_entries_used <= 4'(SLOTS) && status[11:8] <= 4'(SLOTS));

  // Unrepairable freezes the allocation until the next analysed pass
  wire  [62:0] frozen_state = {result, list_valid_reg, status[6:2], status[19:12]};
  logic [62:0] frozen_state_last;

  always_ff @(posedge clk) begin
    frozen_state_last <= frozen_state;
  end

  frozen_result :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    unrepairable && !pass_start |=> frozen_state == frozen_state_last);

  not_pending_when_unrepairable :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) unrepairable |-> !pending);

  // The walk starts after the last word has left the decision stage
  no_word_in_walk :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) walking_reg |-> !word_valid_reg);

  busy_in_pass_end :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) pass_done |-> busy);

  // The walk ends within 30 cycles of pass_done. Written as pass_done |->
  // ##[1:30] !busy, the check became a 30-state machine per instance that was
  // evaluated at every edge. Bit k of walk_open is an attempt k + 1 cycles old
  // that has seen busy at every edge since, so the same attempts fail. It
  // takes the sampled values that the property would take.
  logic [29:0] walk_open = '0;

  always_ff @(posedge clk) begin
    if (!armed || !rst_n) walk_open <= '0;
    else walk_open <= {walk_open[28:0] & {29{$sampled(busy)}}, $sampled(pass_done)};
  end

  walk_length :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) walk_open[29] |-> !busy);

endmodule

bind cmb_redundancy_analyzer cmb_redundancy_analyzer_checker #(
    .SLOTS(SLOTS)
) u_cmb_redundancy_analyzer_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .pass_start     (pass_start),
    .pass_done      (pass_done),
    .busy           (busy),
    .pending        (pending),
    .unrepairable   (unrepairable),
    .result         (result),
    .status         (status),
    .word_valid_reg (word_valid_reg),
    .walking_reg    (walking_reg),
    .list_valid_reg (list_valid_reg),
    .row_en_reg     (row_en_reg),
    .row_applied_reg(row_applied_reg),
    .col_en_reg     (col_en_reg),
    .col_applied_reg(col_applied_reg)
);
