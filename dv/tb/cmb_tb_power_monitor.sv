// Test power at the pins against the budget, and the summary outputs
module cmb_tb_power_monitor (
    input logic        clk,
    input logic [65:0] mem_test,
    input logic [65:0] mem_me,
    input logic [65:0] mem_we,
    input logic [ 1:0] mem_search,
    input logic [ 1:0] fl_test,
    input logic        bist_done,
    input logic        bist_fail,
    input logic        irq
);

  localparam int SRAMS = 64;
  localparam int RAMS = 66;
  localparam int BANKS = 2;
  localparam int MEMORIES = 66;
  localparam int WEIGHTS = 68;
  localparam int CONTROLLERS = 5;

  // Set by the test when it opens a window
  bit [7:0] weight[WEIGHTS];
  int budget = 32'h0000_FFFF;
  bit watching = 0;
  string label = "";

  // Power spans of the window. An SRAM draws test power from its first
  // operation in test to its last one, a flash bank while fl_test is high.
  longint first_op[RAMS];
  longint last_op[RAMS];
  longint bank_rise[BANKS][$];
  longint bank_last[BANKS][$];

  // Busy spans of each controller at the pins (mem_test of its group, fl_test)
  longint controller_rise[CONTROLLERS];
  longint controller_last[CONTROLLERS];

  // First and last operation of each sequencer at the memory pins
  longint operation_first[CONTROLLERS];
  longint operation_last[CONTROLLERS];

  // Summary outputs
  longint busy_rise;
  longint busy_fall;
  longint done_rise;
  longint irq_rise;
  bit fail_at_done;
  bit fail_moved;

  // Results of the last window and of the whole test
  int span_max;
  int in_test_max;
  longint over_cycle;
  int over_sum;
  int test_span_max = 0;
  int test_in_test_max = 0;
  int violations = 0;

  logic [1:0] fl_test_before = '0;
  logic busy_before = 1'b0;
  logic done_before = 1'b0;
  logic fail_before = 1'b0;
  logic irq_before = 1'b0;

  // Weight number of a bus position: the TCAMs follow the flash banks
  function automatic int weight_index(int position);
    return position < SRAMS ? position : position + BANKS;
  endfunction

  function automatic int controller_of(int position);
    return cmb_tb_pkg::cmb_inst_group(position);
  endfunction

  // The 66 weights of the SRAMs and flash banks, with the TCAMs at 0, or all 68
  function automatic void open(string name, bit [7:0] weights[MEMORIES], int run_budget);
    bit [7:0] all_weights[WEIGHTS];
    foreach (all_weights[i]) all_weights[i] = i < MEMORIES ? weights[i] : 8'd0;
    open_weights(name, all_weights, run_budget);
  endfunction

  function automatic void open_weights(string name, bit [7:0] weights[WEIGHTS], int run_budget);
    label = name;
    weight = weights;
    budget = run_budget;
    foreach (first_op[i]) begin
      first_op[i] = -1;
      last_op[i] = -1;
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_rise[b].delete();
      bank_last[b].delete();
      // A bank still held from an earlier run counts from now
      if (fl_test[b]) begin
        bank_rise[b].push_back(longint'(cmb_tb_pkg::cycle));
        bank_last[b].push_back(longint'(cmb_tb_pkg::cycle));
      end
    end
    foreach (controller_rise[n]) begin
      controller_rise[n] = -1;
      controller_last[n] = -1;
      operation_first[n] = -1;
      operation_last[n] = -1;
    end
    busy_rise = -1;
    busy_fall = -1;
    done_rise = -1;
    irq_rise = -1;
    fail_at_done = 0;
    fail_moved = 0;
    in_test_max = 0;
    watching = 1;
  endfunction

  // Largest sum over the spans. The sum only rises at the start of a span,
  // so the starts are the only cycles to look at.
  function automatic void close();
    longint starts[$];
    longint ends[$];
    int weights[$];
    watching = 0;
    for (int i = 0; i < RAMS; i++) begin
      if (first_op[i] < 0) continue;
      starts.push_back(first_op[i]);
      ends.push_back(last_op[i]);
      weights.push_back(int'(weight[weight_index(i)]));
    end
    for (int b = 0; b < BANKS; b++)
      foreach (bank_rise[b][k]) begin
        starts.push_back(bank_rise[b][k]);
        ends.push_back(bank_last[b][k]);
        weights.push_back(int'(weight[SRAMS+b]));
      end

    span_max = 0;
    over_cycle = -1;
    over_sum = 0;
    foreach (starts[k]) begin
      int sum = 0;
      foreach (starts[j]) if (starts[j] <= starts[k] && ends[j] >= starts[k]) sum += weights[j];
      if (sum > span_max) span_max = sum;
      if (sum > budget && (over_cycle < 0 || starts[k] < over_cycle)) begin
        over_cycle = starts[k];
        over_sum = sum;
      end
    end
    if (span_max > test_span_max) test_span_max = span_max;
    if (in_test_max > test_in_test_max) test_in_test_max = in_test_max;
    if (over_cycle >= 0) violations++;
    $display("power %s: largest summed weight %0d (budget %0d), %0d with every memory in test counted%s",
             label, span_max, budget, in_test_max,
             over_cycle >= 0 ? $sformatf(", OVER BUDGET at cycle %0d with %0d", over_cycle, over_sum) : "");
  endfunction

  int in_test;
  longint now;

  always @(posedge clk) begin
    if (watching) begin
      in_test = 0;
      now = longint'(cmb_tb_pkg::cycle);

      for (int i = 0; i < RAMS; i++) begin
        int controller;
        if (mem_test[i] !== 1'b1) continue;
        controller = controller_of(i);
        in_test += int'(weight[weight_index(i)]);
        if (controller_rise[controller] < 0) controller_rise[controller] = now;
        controller_last[controller] = now;
        if (mem_me[i] === 1'b1 || mem_we[i] === 1'b1 || (i >= SRAMS && mem_search[i-SRAMS] === 1'b1))
        begin
          if (first_op[i] < 0) first_op[i] = now;
          last_op[i] = now;
          if (operation_first[controller] < 0) operation_first[controller] = now;
          operation_last[controller] = now;
        end
      end

      for (int b = 0; b < BANKS; b++) begin
        if (fl_test[b] !== 1'b1) continue;
        in_test += int'(weight[SRAMS+b]);
        if (!fl_test_before[b] || bank_rise[b].size() == 0) begin
          bank_rise[b].push_back(now);
          bank_last[b].push_back(now);
        end
        bank_last[b][$] = now;
        if (controller_rise[CONTROLLERS-1] < 0) controller_rise[CONTROLLERS-1] = now;
        controller_last[CONTROLLERS-1] = now;
      end
      if (in_test > in_test_max) in_test_max = in_test;

      if (cmb_tb_top.bist_busy && !busy_before && busy_rise < 0) busy_rise = now;
      if (!cmb_tb_top.bist_busy && busy_before && busy_rise >= 0 && busy_fall < 0) busy_fall = now;

      // done and fail change together, and fail holds while done is high
      if (bist_done && !done_before) begin
        done_rise = now;
        fail_at_done = bist_fail;
      end
      if (bist_done && done_before && bist_fail !== fail_before) fail_moved = 1;
      if (irq && !irq_before && irq_rise < 0) irq_rise = now;
    end
    fl_test_before <= fl_test;
    busy_before <= cmb_tb_top.bist_busy;
    done_before <= bist_done;
    fail_before <= bist_fail;
    irq_before <= irq;
  end

endmodule
