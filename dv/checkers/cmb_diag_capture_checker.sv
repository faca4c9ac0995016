// Bound checker for the datalog buffer and credits of one RAM group
module cmb_diag_capture_checker #(
    parameter int DEPTH = 18,
    parameter int MAX_LATENCY = 5,
    parameter int COLLARS = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic        run_start,
    input logic        credit_mode,
    input logic        push,
    input logic        pop,
    input logic        drop,
    input logic [ 4:0] occupancy,
    input logic [ 4:0] write_ptr,
    input logic [ 4:0] read_ptr,
    input logic        stall,
    input logic        group_head,
    input logic [ 7:0] credits,
    input logic [ 7:0] credit_take,
    input logic [ 1:0] credit_return,
    input logic        run_busy,
    input logic        pass_end,
    input logic        pass_setup,
    input logic        issue,
    input logic        address_last,
    input logic        element_end,
    input logic        pass_finished,
    input logic [ 4:0] element,
    input logic [33:0] test_cycle,
    input logic [ 2:0] pass_latency,
    input logic        shadow_valid,
    input logic        shadow_fail,
    input logic [ 4:0] shadow_element,
    input logic [33:0] shadow_cycle,
    input logic        dropping,
    input logic        record_valid,
    input logic        record_suppressed,
    input logic        present_valid,
    input logic [ 4:0] present_collar,
    input logic [ 4:0] shadow_collar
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

  // Cover points of the test plan

  // Progress of the current pass and element, and the test cycles of the last
  // address of the element, so a failing read can be placed when its shadow
  // returns. A read of a later repeat falls after the end and is not counted.
  logic        pass_issued;
  logic        element_issued;
  logic        last_address_open;
  logic [ 4:0] last_address_element;
  logic [33:0] last_address_cycle;
  logic [33:0] last_address_end;
  logic        final_slot_seen;
  logic [33:0] final_slot_cycle;
  logic        pass_pushed;
  logic        earlier_pass_pushed;

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      pass_issued         <= 1'b0;
      element_issued      <= 1'b0;
      last_address_open   <= 1'b0;
      final_slot_seen     <= 1'b0;
      pass_pushed         <= 1'b0;
      earlier_pass_pushed <= 1'b0;
    end else begin
      if (pass_setup) begin
        pass_issued     <= 1'b0;
        element_issued  <= 1'b0;
        final_slot_seen <= 1'b0;
      end else if (issue) begin
        pass_issued    <= 1'b1;
        element_issued <= !element_end;
      end else if (element_end) begin
        element_issued <= 1'b0;
      end

      if (issue && address_last && !last_address_open) begin
        last_address_open    <= 1'b1;
        last_address_element <= element;
        last_address_cycle   <= test_cycle;
        last_address_end     <= test_cycle;
      end else if (issue && address_last) begin
        last_address_end <= test_cycle;
      end else if (issue && !address_last) begin
        last_address_open <= 1'b0;
      end

      if (pass_finished && !pass_setup) begin
        final_slot_seen  <= 1'b1;
        final_slot_cycle <= test_cycle;
      end

      if (push) pass_pushed <= 1'b1;
      if (pass_end) begin
        earlier_pass_pushed <= earlier_pass_pushed || pass_pushed || push;
        pass_pushed         <= 1'b0;
      end
    end
  end

  wire deepest = int'(pass_latency) == MAX_LATENCY;
  wire shadow_failed = shadow_valid && shadow_fail;

  // Records and syndromes name only the group's own collars
  shadow_collar_in_group :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) shadow_failed |-> int'(shadow_collar) < COLLARS);

  present_collar_in_group :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) present_valid |-> int'(present_collar) < COLLARS);

  // Customer corner case
  cover_fail_last_address_pipelined :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      shadow_failed && deepest && MAX_LATENCY > 0 && shadow_element == last_address_element
      && shadow_cycle >= last_address_cycle && shadow_cycle <= last_address_end);

  cover_fail_last_slot_of_pass :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
      shadow_failed && deepest && final_slot_seen && shadow_cycle == final_slot_cycle);

  // Customer corner case
  cover_full_stall_mid_element :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) stall && full && element_issued);

  // The two covers over two cycles take the first cycle from a register,
  // because each sequence became a state machine that calls into the runtime
  // at every edge. The registers take the sampled values, so the counts match.
  logic stall_pop_last = 1'b0;
  logic busy_in_reset_last = 1'b0;

  always_ff @(posedge clk) begin
    if (!armed || !rst_n) stall_pop_last <= 1'b0;
    else stall_pop_last <= $sampled(stall && pop);
    if (!armed) busy_in_reset_last <= 1'b0;
    else busy_in_reset_last <= $sampled(rst_n && run_busy);
  end

  // stall && pop ##1 stall
  cover_stall_outlasts_pop :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) stall_pop_last && stall);

  cover_stall_before_first_group :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) stall && !pass_issued);

  cover_records_in_two_passes :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) push && earlier_pass_pushed);

  cover_drop_when_full :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) drop && full);

  cover_drop_after_pop :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) drop && dropping && !full);

  cover_resume_suppressed :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) record_valid && record_suppressed);

  // Reset is not a disable here, because it is the event
  // (rst_n && run_busy ##1 !rst_n)
  cover_reset_in_run :
  cover property (@(posedge clk) disable iff (!armed) busy_in_reset_last && !rst_n);

endmodule

bind cmb_ram_group cmb_diag_capture_checker #(
    .DEPTH      (LOG_DEPTH),
    .MAX_LATENCY(cmb_group_max_latency(GROUP)),
    .COLLARS    (COLLARS)
) u_cmb_diag_capture_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .run_start        (run_start),
    .credit_mode      (u_sequencer.credit_mode),
    .push             (u_capture.push),
    .pop              (u_capture.pop),
    .drop             (u_capture.drop),
    .occupancy        (u_capture.occupancy_reg),
    .write_ptr        (5'(u_capture.write_ptr_reg)),
    .read_ptr         (5'(u_capture.read_ptr_reg)),
    .stall            (u_sequencer.u_issue.stall),
    .group_head       (u_sequencer.u_issue.group_head),
    .credits          (u_sequencer.u_issue.credits_reg),
    .credit_take      (u_sequencer.u_issue.credit_take),
    .credit_return    (credit_return),
    .run_busy         (ctrl_busy),
    .pass_end         (pass_end),
    .pass_setup       (u_sequencer.u_issue.pass_setup),
    .issue            (u_sequencer.u_issue.issue),
    .address_last     (u_sequencer.u_issue.address_last),
    .element_end      (u_sequencer.u_issue.element_end),
    .pass_finished    (u_sequencer.u_issue.pass_finished),
    .element          (u_sequencer.u_issue.cur_index_reg),
    .test_cycle       (u_sequencer.u_issue.cycle_reg),
    .pass_latency     (u_sequencer.u_issue.pass_latency),
    .shadow_valid     (u_sequencer.u_issue.shadow_valid),
    .shadow_fail      (u_sequencer.u_issue.shadow_fail),
    .shadow_element   (u_sequencer.u_issue.shadow_element),
    .shadow_cycle     (u_sequencer.u_issue.shadow_cycle),
    .dropping         (u_capture.dropping_reg),
    .record_valid     (u_capture.record_valid_reg),
    .record_suppressed(u_capture.record_suppressed_reg),
    .present_valid    (u_capture.present_valid),
    .present_collar   (u_capture.present_collar),
    .shadow_collar    (u_sequencer.u_issue.shadow_collar)
);
