// Formal harness for the datalog buffer of cmb_diag_capture under the stall
// policy: an abstract sequencer that spends credits, and a register master
// that reads the head and pops. Every failing loggable read carries its
// sequence number in shadow_cycle, and the rest of the record is left free.
module cmb_diag_capture_formal #(
    parameter int GROUP = 0,
    parameter int COLLARS = 16,
    parameter int DEPTH = 18
) (
    input logic clk,
    input logic rst_n,

    input logic        s_reg_valid,
    input logic        s_reg_write,
    input logic [11:0] s_reg_addr,
    input logic [31:0] s_reg_wdata,

    input logic cfg_locked,
    input logic run_busy,
    input logic run_start,
    input logic pass_end,
    input logic run_bitmap,
    input logic credit_stall,

    input logic [ 3:0] issue_count,
    input logic        shadow_valid,
    input logic        shadow_loggable,
    input logic [33:0] shadow_cycle,
    input logic [ 4:0] shadow_element,
    input logic [ 2:0] shadow_operation,
    input logic [ 3:0] shadow_repeat,
    input logic [ 7:0] shadow_read_index,
    input logic [ 1:0] shadow_bank,
    input logic [ 9:0] shadow_row,
    input logic [ 2:0] shadow_col,
    input logic [ 4:0] shadow_collar,
    input logic [cmb_group_width(GROUP)-1:0] shadow_fail_bits,
    input logic shadow_fail,
    input logic [COLLARS-1:0] repair_written
);

  `include "cmb_memory_map.vh"

  localparam int TAG_W = 5;
  localparam int COUNT_W = 5;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int GROUP_SIZE = 8;

  localparam logic [11:0] DLOG_HEAD0 = 12'h800;
  localparam logic [11:0] DLOG_POP = 12'h820;
  localparam logic [11:0] DLOG_STATUS = 12'h824;

  // Device under proof
  wire        s_reg_done;
  wire        s_reg_error;
  wire [31:0] s_reg_rdata;
  wire [ 1:0] credit_return;
  wire [ 4:0] resume_collar;
  wire        log_overflow;
  wire        present_valid;
  wire [ 4:0] present_collar;
  wire [15:0] present_address;
  wire [ 7:0] present_index;

  cmb_diag_capture #(
      .GROUP  (GROUP),
      .COLLARS(COLLARS),
      .DEPTH  (DEPTH)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_reg_valid      (s_reg_valid),
      .s_reg_write      (s_reg_write),
      .s_reg_addr       (s_reg_addr),
      .s_reg_wdata      (s_reg_wdata),
      .s_reg_done       (s_reg_done),
      .s_reg_error      (s_reg_error),
      .s_reg_rdata      (s_reg_rdata),
      .cfg_locked       (cfg_locked),
      .run_busy         (run_busy),
      .run_start        (run_start),
      .pass_end         (pass_end),
      .run_logging      (1'b1),
      .run_bitmap       (run_bitmap),
      .run_resume       (1'b0),
      .credit_stall     (credit_stall),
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
      .shadow_fail      (shadow_fail),
      .repair_written   (repair_written),
      .credit_return    (credit_return),
      .resume_collar    (resume_collar),
      .log_overflow     (log_overflow),
      .present_valid    (present_valid),
      .present_collar   (present_collar),
      .present_address  (present_address),
      .present_index    (present_index)
  );

  // Reset and arming
  logic armed = 1'b0;

  always_ff @(posedge clk) armed <= 1'b1;

  always_comb begin
    if (!armed) assume (!rst_n);
  end

  // Abstract sequencer. A group of up to eight loggable reads takes its
  // credits when it issues, and its reads reach the shadow one at a time,
  // any number of cycles later.
  logic [COUNT_W-1:0] credit_reg;
  logic [COUNT_W-1:0] in_flight_reg;
  logic               record_stage_reg;
  logic [  TAG_W-1:0] next_tag_reg;
  logic [  TAG_W-1:0] pop_count_reg;

  wire loggable_read = shadow_valid && shadow_loggable;
  wire failing_read = loggable_read && shadow_fail;

  always_comb begin
    assume (issue_count <= 4'(GROUP_SIZE));
    assume (COUNT_W'(issue_count) <= credit_reg);
    if (loggable_read) assume (in_flight_reg != '0);
    if (failing_read) assume (shadow_cycle[TAG_W-1:0] == next_tag_reg);

    // A run starts only once every read of the last one has returned
    if (run_start) assume (in_flight_reg == '0 && !record_stage_reg && issue_count == '0);
    if (!rst_n) assume (!shadow_valid && issue_count == '0);
  end

  // Register master: one access outstanding, no request in reset
  logic             outstanding_reg;
  logic             pending_write_reg;
  logic [     11:0] pending_addr_reg;
  logic             expect_empty_reg;
  logic [TAG_W-1:0] expect_tag_reg;

  wire occupied = next_tag_reg - TAG_W'(record_stage_reg) != pop_count_reg;

  always_comb begin
    if (outstanding_reg || !rst_n) assume (!s_reg_valid);
    if (s_reg_valid) assume (s_reg_addr == DLOG_HEAD0 || s_reg_addr == DLOG_POP || s_reg_addr == DLOG_STATUS);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 1'b0;
    end else if (s_reg_valid) begin
      outstanding_reg   <= 1'b1;
      pending_write_reg <= s_reg_write;
      pending_addr_reg  <= s_reg_addr;
      expect_empty_reg  <= !occupied;
      expect_tag_reg    <= pop_count_reg;
    end else if (s_reg_done) begin
      outstanding_reg <= 1'b0;
    end
  end

  wire pop_answer = s_reg_done && pending_write_reg && pending_addr_reg == DLOG_POP;
  wire popped = pop_answer && !s_reg_error && !run_start;
  wire head_answer = s_reg_done && !pending_write_reg && pending_addr_reg == DLOG_HEAD0;

  // Credit count and bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      credit_reg       <= COUNT_W'(DEPTH);
      in_flight_reg    <= '0;
      record_stage_reg <= 1'b0;
      next_tag_reg     <= '0;
      pop_count_reg    <= '0;
    end else begin
      credit_reg       <= credit_reg - COUNT_W'(issue_count) + COUNT_W'(credit_return);
      in_flight_reg    <= in_flight_reg + COUNT_W'(issue_count) - COUNT_W'(loggable_read);
      record_stage_reg <= failing_read;
      if (failing_read) next_tag_reg <= next_tag_reg + 1'b1;
      if (popped) pop_count_reg <= pop_count_reg + 1'b1;
    end
  end

  // Buffer contents: slot i holds record pop_count + its distance from the head
  logic [DEPTH-1:0] slot_ok;
  logic [PTR_W:0]   distance;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      distance = (i >= int'(dut.read_ptr_reg)) ? (PTR_W + 1)'(i - int'(dut.read_ptr_reg))
          : (PTR_W + 1)'(i + DEPTH - int'(dut.read_ptr_reg));
      slot_ok[i] = distance >= (PTR_W + 1)'(dut.occupancy_reg)
          || dut.u_records.mem_reg[i][TAG_W-1:0] == pop_count_reg + TAG_W'(distance);
    end
  end

  wire [PTR_W:0] write_slot = (PTR_W + 1)'(dut.read_ptr_reg) + (PTR_W + 1)'(dut.occupancy_reg);

  always_comb begin
    if (armed && rst_n) begin
      // Nothing lost, and the credits account for every record
      no_record_dropped : assert (!log_overflow);
      credits_balance : assert (32'(credit_reg) + 32'(in_flight_reg) + 32'(record_stage_reg)
                                + 32'(dut.occupancy_reg) == DEPTH);
      occupancy_counted : assert (TAG_W'(dut.occupancy_reg) == next_tag_reg - TAG_W'(record_stage_reg)
                                  - pop_count_reg);

      // Order and contents
      if (head_answer) begin
        if (expect_empty_reg) head_empty_reads_zero : assert (s_reg_rdata == '0 && !s_reg_error);
        else head_in_order : assert (s_reg_rdata[TAG_W-1:0] == expect_tag_reg && !s_reg_error);
      end
      if (pop_answer && !run_start) pop_refused_when_empty : assert (s_reg_error == !occupied);

      // Inductive strengthening
      buffer_in_order : assert (slot_ok == '1);
      write_after_head : assert (write_slot == (PTR_W + 1)'(dut.write_ptr_reg)
                                 || write_slot == (PTR_W + 1)'(dut.write_ptr_reg) + (PTR_W + 1)'(DEPTH));
      pointers_in_range : assert (int'(dut.read_ptr_reg) < DEPTH && int'(dut.write_ptr_reg) < DEPTH);
      record_stage_matches : assert (dut.record_valid_reg == record_stage_reg && !dut.record_suppressed_reg);
      if (record_stage_reg) staged_tag : assert (dut.record_reg[TAG_W-1:0] == next_tag_reg - 1'b1);
      not_dropping : assert (!dut.dropping_reg);
      answer_next : assert (outstanding_reg == (dut.access_reg || s_reg_done));
      if (outstanding_reg) begin
        request_staged : assert (dut.access_write_reg == pending_write_reg
                                 && dut.access_offset_reg == pending_addr_reg);
        if (!pending_write_reg && pending_addr_reg == DLOG_HEAD0)
          head_empty_staged : assert (dut.head_empty_reg == expect_empty_reg);
      end
      if (dut.access_reg && !pending_write_reg && pending_addr_reg == DLOG_HEAD0 && !expect_empty_reg)
        head_read_in_order : assert (dut.head_record[TAG_W-1:0] == expect_tag_reg);
      if (dut.pop_reg) pop_staged : assert (pop_answer);
    end
  end

endmodule
