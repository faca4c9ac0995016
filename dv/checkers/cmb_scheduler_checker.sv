// Bound checker for cmb_scheduler
module cmb_scheduler_checker #(
    parameter int ABORT_LIMIT = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_reg_valid,
    input logic        s_reg_write,
    input logic [11:0] s_reg_addr,
    input logic [31:0] s_reg_wdata,
    input logic        s_reg_done,
    input logic        s_reg_error,
    input logic [31:0] s_reg_rdata,
    input logic [ 4:0] ctrl_start,
    input logic [ 4:0] ctrl_abort,
    input logic        cfg_locked,
    input logic [ 4:0] ctrl_done,
    input logic [ 4:0] ctrl_fail,
    input logic [ 4:0] ctrl_error,
    input logic [65:0] seq_collar_enable,
    input logic [ 3:0] seq_sequential,
    input logic [ 1:0] flash_bank_enable,
    input logic        flash_parallel,
    input logic [ 1:0] flash_test,
    input logic        repair_busy,
    input logic        bist_busy,
    input logic        bist_done,
    input logic        bist_fail,
    input logic        irq,
    input logic [31:0] summary_status,
    input logic [ 4:0] sched_done,
    input logic [ 4:0] sched_running
);

  `include "cmb_memory_map.vh"

  localparam int CONTROLLERS = 5;
  localparam int WEIGHTS = CMB_WEIGHTS;
  localparam int WEIGHT_WORDS = 17;
  localparam int SLOTS = CMB_COLLARS_MAX;
  localparam int FLASH_WEIGHT = CMB_SRAMS;

  localparam logic [11:0] REG_SCHED_CTRL = 12'h004;
  localparam logic [11:0] REG_BUDGET = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_WEIGHT_FIRST = 12'h100;

  // Flops start random, so the checks wait for the first clock edge, which
  // has applied the reset.
  logic clk_armed = 1'b0;

  always_ff @(posedge clk) begin
    clk_armed <= 1'b1;
  end

  // Reference demand
  function automatic logic [15:0] larger(input logic [15:0] a, input logic [15:0] b);
    larger = (a > b) ? a : b;
  endfunction

  // Weights of a group's enabled collars in collar order, 0 when disabled
  function automatic logic [SLOTS-1:0][7:0] group_weight(input int group, input logic [WEIGHTS-1:0][7:0] weight,
                                                         input logic [CMB_INSTANCES-1:0] enable);
    group_weight = '0;
    for (int c = 0; c < cmb_group_collars(group); c++) begin
      if (enable[cmb_inst_position(group, c)]) group_weight[c] = weight[cmb_inst_weight(cmb_inst_position(group, c))];
    end
  endfunction

  // The largest per-type sum, or the largest weight of a sequential run
  function automatic logic [15:0] sequencer_demand(input int group, input logic [SLOTS-1:0][7:0] weight,
                                                   input logic sequential);
    logic [15:0] type_sum[CMB_TYPES];
    sequencer_demand = '0;
    for (int t = 0; t < CMB_TYPES; t++) type_sum[t] = '0;
    for (int c = 0; c < cmb_group_collars(group); c++) begin
      type_sum[cmb_collar_type(group, c)] += 16'(weight[c]);
      if (sequential) sequencer_demand = larger(sequencer_demand, 16'(weight[c]));
    end
    if (!sequential) begin
      for (int t = 0; t < CMB_TYPES; t++) sequencer_demand = larger(sequencer_demand, type_sum[t]);
    end
  endfunction

  // fl_test one and two cycles back
  logic [1:0] test_past_reg;
  logic [1:0] test_past2_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_past_reg  <= '0;
      test_past2_reg <= '0;
    end else begin
      test_past_reg  <= flash_test;
      test_past2_reg <= test_past_reg;
    end
  end

  // Register traffic
  logic        pending_write_reg;
  logic [11:0] pending_addr_reg;
  logic [31:0] pending_wdata_reg;
  logic        pending_locked_reg;
  logic        pending_repair_busy_reg;
  logic        pending_held_refusal_reg;
  logic        held_refusal;

  always_ff @(posedge clk) begin
    if (s_reg_valid) begin
      pending_write_reg        <= s_reg_write;
      pending_addr_reg         <= s_reg_addr;
      pending_wdata_reg        <= s_reg_wdata;
      pending_locked_reg       <= cfg_locked;
      pending_repair_busy_reg  <= repair_busy;
      pending_held_refusal_reg <= held_refusal;
    end
  end

  wire       write_taken = s_reg_done && !s_reg_error && pending_write_reg;
  wire       pending_weight = pending_addr_reg >= REG_WEIGHT_FIRST
      && pending_addr_reg < REG_WEIGHT_FIRST + 12'(4 * WEIGHT_WORDS);
  wire [4:0] pending_word = pending_addr_reg[6:2];
  wire       start_taken = write_taken && pending_addr_reg == REG_SCHED_CTRL && !pending_locked_reg
      && pending_wdata_reg[0];
  wire       abort_taken = write_taken && pending_addr_reg == REG_SCHED_CTRL && pending_locked_reg;

  // Configuration as software wrote it
  logic [WEIGHTS-1:0][7:0] shadow_weight;
  logic [15:0] shadow_budget;
  logic shadow_irq_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WEIGHTS; i++) shadow_weight[i] <= 8'd1;
      shadow_budget     <= 16'hFFFF;
      shadow_irq_enable <= 1'b0;
    end else if (write_taken) begin
      if (pending_addr_reg == REG_BUDGET) shadow_budget <= pending_wdata_reg[15:0];
      if (pending_addr_reg == REG_IRQ_ENABLE) shadow_irq_enable <= pending_wdata_reg[0];
      if (pending_weight) begin
        for (int k = 0; k < 4; k++) begin
          if (4 * pending_word + k < WEIGHTS) shadow_weight[4*pending_word+k] <= pending_wdata_reg[8*k+:8];
        end
      end
    end
  end

  // Weight of a set of flash banks
  function automatic logic [15:0] bank_weight(input logic [1:0] banks, input logic [WEIGHTS-1:0][7:0] weight);
    bank_weight = (banks[0] ? 16'(weight[FLASH_WEIGHT]) : 16'd0) + (banks[1] ? 16'(weight[FLASH_WEIGHT+1]) : 16'd0);
  endfunction

  // A write between runs is judged on the banks held in the cycle before it
  // reaches the port
  always_comb begin
    held_refusal = 1'b0;
    if (s_reg_addr == REG_BUDGET) held_refusal = s_reg_wdata[15:0] < bank_weight(test_past_reg, shadow_weight);
    if (s_reg_addr == REG_WEIGHT_FIRST + 12'(FLASH_WEIGHT))
      held_refusal = (test_past_reg[0] && s_reg_wdata[7:0] != shadow_weight[FLASH_WEIGHT])
          || (test_past_reg[1] && s_reg_wdata[15:8] != shadow_weight[FLASH_WEIGHT+1]);
  end

  // Banks held at the start write count as enabled for the flash demand
  logic [1:0] start_held_reg;
  logic [1:0] flash_banks;

  logic [15:0] demand_now[CONTROLLERS];

  always_comb begin
    for (int group = 0; group < 4; group++) begin
      demand_now[group] = sequencer_demand(group, group_weight(group, shadow_weight, seq_collar_enable),
                                           seq_sequential[group]);
    end
    flash_banks = flash_bank_enable | start_held_reg;
    demand_now[4] = (flash_parallel || start_held_reg != '0)
        ? bank_weight(flash_banks, shadow_weight)
        : larger(bank_weight(flash_banks & 2'b01, shadow_weight), bank_weight(flash_banks & 2'b10, shadow_weight));
  end

  // Controllers as the scheduler sees them
  logic [CONTROLLERS-1:0] running_reg;
  logic [CONTROLLERS-1:0] aborted_reg;
  logic [15:0]            demand_reg [CONTROLLERS];
  logic [ 7:0]            abort_age_reg [CONTROLLERS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (!rst_n) begin
        running_reg[c]   <= 1'b0;
        aborted_reg[c]   <= 1'b0;
        abort_age_reg[c] <= '0;
      end else if (ctrl_start[c]) begin
        running_reg[c]   <= 1'b1;
        aborted_reg[c]   <= 1'b0;
        abort_age_reg[c] <= '0;
        demand_reg[c]    <= demand_now[c];
      end else if (running_reg[c]) begin
        if (ctrl_done[c]) running_reg[c] <= 1'b0;
        if (ctrl_abort[c]) aborted_reg[c] <= 1'b1;
        if (aborted_reg[c] && abort_age_reg[c] != 8'hFF) abort_age_reg[c] <= abort_age_reg[c] + 8'd1;
      end
    end
  end

  logic [18:0] running_demand;

  always_comb begin
    running_demand = '0;
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (ctrl_start[c]) running_demand = running_demand + 19'(demand_now[c]);
      else if (running_reg[c]) running_demand = running_demand + 19'(demand_reg[c]);
    end
  end

  // Run bookkeeping
  logic [CONTROLLERS-1:0] run_request_reg;
  logic [CONTROLLERS-1:0] run_started_reg;
  logic [CONTROLLERS-1:0] run_done_reg;
  logic [CONTROLLERS-1:0] run_fail_reg;
  logic [CONTROLLERS-1:0] run_error_reg;
  logic                   run_aborted_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_request_reg <= '0;
      run_started_reg <= '0;
      run_done_reg    <= '0;
      run_fail_reg    <= '0;
      run_error_reg   <= '0;
      run_aborted_reg <= 1'b0;
    end else if (start_taken) begin
      run_request_reg <= pending_wdata_reg[12:8];
      run_started_reg <= '0;
      run_done_reg    <= '0;
      run_fail_reg    <= '0;
      run_error_reg   <= '0;
      run_aborted_reg <= 1'b0;
    end else begin
      run_started_reg <= run_started_reg | ctrl_start;
      run_done_reg    <= run_done_reg | (ctrl_done & running_reg);
      run_fail_reg    <= run_fail_reg | (ctrl_done & running_reg & ctrl_fail);
      run_error_reg   <= run_error_reg | (ctrl_done & running_reg & ctrl_error);
      if (abort_taken) run_aborted_reg <= 1'b1;
    end
  end

  wire [CONTROLLERS-1:0] over_budget;

  // Launch timing as specified. The start write is taken in cycle W at the
  // register port, decisions run from W + 3, a controller holds its demand
  // from the cycle before its start pulse to the cycle after its done, and
  // an abort stops decisions from its own cycle on.
  wire start_write = s_reg_valid && s_reg_write && s_reg_addr == REG_SCHED_CTRL && !cfg_locked
      && s_reg_wdata[0] && !s_reg_wdata[1] && !repair_busy;
  wire abort_write = s_reg_valid && s_reg_write && s_reg_addr == REG_SCHED_CTRL && cfg_locked
      && s_reg_wdata[1] && !s_reg_wdata[0];

  logic [ 1:0]            setup_reg;
  logic                   abort_seen_reg;
  logic                   parallel_reg;
  logic [CONTROLLERS-1:0] done_past_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_reg      <= '0;
      abort_seen_reg <= 1'b0;
      parallel_reg   <= 1'b0;
      done_past_reg  <= '0;
      start_held_reg <= '0;
    end else begin
      if (start_write) begin
        setup_reg      <= 2'd1;
        abort_seen_reg <= 1'b0;
        parallel_reg   <= s_reg_wdata[2];
        start_held_reg <= flash_test;
      end else begin
        if (setup_reg != 2'd0 && setup_reg != 2'd3) setup_reg <= setup_reg + 2'd1;
        if (!cfg_locked) setup_reg <= 2'd0;
        if (abort_write) abort_seen_reg <= 1'b1;
      end
      done_past_reg <= ctrl_done & running_reg;
    end
  end

  wire                   deciding = cfg_locked && setup_reg == 2'd3 && !abort_write && !abort_seen_reg;
  wire [CONTROLLERS-1:0] holding = running_reg | ctrl_start | done_past_reg;
  wire [CONTROLLERS-1:0] pending = run_request_reg & ~run_started_reg & ~ctrl_start & ~over_budget
      & {CONTROLLERS{deciding}};

  // Held flash banks: charged in a decision when fl_test was high two cycles
  // before and the flash controller's demand does not cover them. The flash
  // controller's own fit leaves them out.
  wire [1:0] charged = holding[4] ? 2'b00 : test_past2_reg;
  wire [CONTROLLERS-1:0] lowest_pending = pending & ~(pending - 1'b1);

  logic [           18:0] held_demand;
  logic [           18:0] charge;
  logic [CONTROLLERS-1:0] fits;
  logic [CONTROLLERS-1:0] launchable;
  logic [CONTROLLERS-1:0] expected_launch;

  always_comb begin
    held_demand = '0;
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (holding[c]) held_demand = held_demand + 19'(demand_now[c]);
    end
    for (int c = 0; c < CONTROLLERS; c++) begin
      charge = (c == 4) ? '0 : 19'(bank_weight(charged, shadow_weight));
      fits[c] = 19'(demand_now[c]) + held_demand + charge <= 19'(shadow_budget);
    end
    launchable = parallel_reg ? pending & fits : (holding == '0 ? lowest_pending & fits : '0);
    expected_launch = launchable & ~(launchable - 1'b1);
  end

  // The power drawn at the pins: the running controllers' demand and the
  // banks in test that the flash controller's demand does not cover
  wire [1:0] held_now = (ctrl_start[4] || running_reg[4]) ? 2'b00 : flash_test;
  wire [18:0] drawn = running_demand + 19'(bank_weight(held_now, shadow_weight));

  // Decision cycles in which a controller could have been launched and was
  // passed over for a lower one
  logic [2:0] passed_over_reg[CONTROLLERS];
  logic [CONTROLLERS-1:0] launchable_past_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) launchable_past_reg <= '0;
    else launchable_past_reg <= launchable;
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (!rst_n || start_write) passed_over_reg[c] <= '0;
      else if (launchable_past_reg[c] && !ctrl_start[c] && passed_over_reg[c] != 3'd7)
        passed_over_reg[c] <= passed_over_reg[c] + 3'd1;
    end
  end

  // The run is over once nothing is pending or holding demand
  wire run_quiet = cfg_locked && setup_reg == 2'd3 && !abort_write && pending == '0
      && (running_reg | ctrl_start) == '0;

  wire [CONTROLLERS-1:0] rejected = run_request_reg & ~run_started_reg;

  for (genvar c = 0; c < CONTROLLERS; c++) begin : g_controller
    assign over_budget[c] = demand_now[c] > shadow_budget;

    start_once :
    assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                     ctrl_start[c] |-> !running_reg[c] && !run_started_reg[c] && run_request_reg[c]);

    abort_running_only :
    assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) ctrl_abort[c] |-> running_reg[c]);

    abort_honoured :
    assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) abort_age_reg[c] <= 8'(ABORT_LIMIT));
  end

  // Budget
  budget_never_exceeded :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) drawn <= 19'(shadow_budget));

  // While the flash controller runs, its banks in test stay within its own
  // demand. The budget proof assumes this of the flash controller.
  flash_banks_within_demand :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   running_reg[4] |-> bank_weight(flash_test, shadow_weight) <= demand_reg[4]);

  held_write_refused :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   s_reg_done && pending_write_reg && !pending_locked_reg
                   && (pending_addr_reg == REG_BUDGET || pending_addr_reg == REG_WEIGHT_FIRST + 12'(FLASH_WEIGHT))
                   |-> s_reg_error == pending_held_refusal_reg);

  // Locked configuration
  locked_write_refused :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   s_reg_done && pending_write_reg && pending_locked_reg
                   && (pending_addr_reg == REG_BUDGET || pending_weight) |-> s_reg_error);

  busy_ctrl_write_abort_only :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   s_reg_done && pending_write_reg && pending_locked_reg && pending_addr_reg == REG_SCHED_CTRL
                   |-> s_reg_error == !(pending_wdata_reg[1] && !pending_wdata_reg[0]));

  budget_reads_back :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   s_reg_done && !s_reg_error && !pending_write_reg && pending_addr_reg == REG_BUDGET
                   |-> s_reg_rdata == {16'd0, shadow_budget});

  weight_reads_back :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   s_reg_done && !s_reg_error && !pending_write_reg && pending_weight
                   |-> s_reg_rdata == shadow_weight[4*pending_word+:4]);

  // Starts
  start_while_locked :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) ctrl_start != 0 |-> cfg_locked);

  start_not_after_abort :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) ctrl_start != 0 |-> !run_aborted_reg);

  locked_while_running :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) running_reg != 0 |-> cfg_locked);

  start_refused_while_repair_busy :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   start_taken |-> !pending_repair_busy_reg && !pending_wdata_reg[1]);

  // Published status
  status_changes_with_done :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   !$stable({summary_status[28:24], summary_status[20:16], summary_status[12:8], summary_status[3:2]})
                   |-> !$stable(summary_status[1]));

  status_outputs :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   bist_busy == summary_status[0] && bist_done == summary_status[1]
                   && bist_fail == summary_status[2] && bist_busy == cfg_locked);

  result_bits :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   $rose(summary_status[1]) |->
                   summary_status[12:8] == run_done_reg && summary_status[20:16] == run_fail_reg
                   && summary_status[28:24] == (run_error_reg | rejected)
                   && summary_status[2] == (run_fail_reg != 0 || run_error_reg != 0 || rejected != 0)
                   && (run_request_reg & ~(run_done_reg | rejected)) == 0);

  result_rejected_over_budget :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   $rose(summary_status[1]) && !run_aborted_reg |-> rejected == (run_request_reg & over_budget));

  irq_with_done :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   $rose(summary_status[1]) |-> irq == shadow_irq_enable);

  // Scheduler state
  done_only_running :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) (sched_done & ~sched_running) == '0);

  // Progress
  launch_as_specified :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   cfg_locked |=> ctrl_start == $past(expected_launch));

  run_ends_after_last_done :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   run_quiet |=> !cfg_locked && bist_done);

  for (genvar c = 0; c < CONTROLLERS; c++) begin : g_wait
    launch_wait_bound :
    assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) passed_over_reg[c] <= 3'(c));
  end

endmodule

bind cmb_scheduler cmb_scheduler_checker u_cmb_scheduler_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_reg_valid      (s_reg_valid),
    .s_reg_write      (s_reg_write),
    .s_reg_addr       (s_reg_addr),
    .s_reg_wdata      (s_reg_wdata),
    .s_reg_done       (s_reg_done),
    .s_reg_error      (s_reg_error),
    .s_reg_rdata      (s_reg_rdata),
    .ctrl_start       (ctrl_start),
    .ctrl_abort       (ctrl_abort),
    .cfg_locked       (cfg_locked),
    .ctrl_done        (ctrl_done),
    .ctrl_fail        (ctrl_fail),
    .ctrl_error       (ctrl_error),
    .seq_collar_enable(seq_collar_enable),
    .seq_sequential   (seq_sequential),
    .flash_bank_enable(flash_bank_enable),
    .flash_parallel   (flash_parallel),
    .flash_test       (flash_test),
    .repair_busy      (repair_busy),
    .bist_busy        (bist_busy),
    .bist_done        (bist_done),
    .bist_fail        (bist_fail),
    .irq              (irq),
    .summary_status   (summary_status),
    .sched_done       (done_reg),
    .sched_running    (running_reg)
);
