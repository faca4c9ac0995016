// Bound checker for the datalog buffer and credits of one RAM group
module cmb_diag_capture_checker #(
    parameter int DEPTH = 18
) (
    input logic       clk,
    input logic       rst_n,
    input logic       run_start,
    input logic       credit_mode,
    input logic       push,
    input logic       pop,
    input logic       drop,
    input logic [4:0] occupancy,
    input logic [4:0] write_ptr,
    input logic [4:0] read_ptr,
    input logic       stall,
    input logic       group_head,
    input logic [7:0] credits,
    input logic [7:0] credit_take,
    input logic [1:0] credit_return
);

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    armed <= 1'b1;
  end

  wire empty = occupancy == 5'd0;
  wire full = int'(occupancy) == DEPTH;

  // Buffer
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) push |-> !full);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) pop |-> !empty);

  occupancy_within_depth :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) int'(occupancy) <= DEPTH);

  occupancy_counts_pushes_and_pops :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !run_start |=> occupancy == $past(occupancy) + 5'($past(push)) - 5'($past(pop)));

  cleared_at_run_start :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) run_start |=> empty);

  // The head moves only on a pop, and its slot is never overwritten
  head_moves_on_pop :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !run_start && !pop |=> read_ptr == $past(read_ptr));

  head_slot_not_written :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      push |-> empty || write_ptr != read_ptr);

  // Credits
  credits_never_negative :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) credit_take <= credits);

  credits_within_depth :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) int'(credits) <= DEPTH);

  credit_return_legal :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) credit_return != 2'd3);

  stall_at_group_head :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) stall |-> group_head);

  no_drop_under_credits :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) credit_mode |-> !drop);

endmodule

bind cmb_ram_group cmb_diag_capture_checker #(
    .DEPTH(LOG_DEPTH)
) u_cmb_diag_capture_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .run_start    (run_start),
    .credit_mode  (u_sequencer.credit_mode),
    .push         (u_capture.push),
    .pop          (u_capture.pop),
    .drop         (u_capture.drop),
    .occupancy    (u_capture.occupancy_reg),
    .write_ptr    (5'(u_capture.write_ptr_reg)),
    .read_ptr     (5'(u_capture.read_ptr_reg)),
    .stall        (u_sequencer.u_issue.stall),
    .group_head   (u_sequencer.u_issue.group_head),
    .credits      (u_sequencer.u_issue.credits_reg),
    .credit_take  (u_sequencer.u_issue.credit_take),
    .credit_return(credit_return)
);
