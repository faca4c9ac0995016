// Formal harness for cmb_scheduler: free register traffic, abstract controllers
module cmb_scheduler_formal #(
    parameter int ABORT_LIMIT = 4
) (
    input logic clk,
    input logic rst_n,

    input logic        s_reg_valid,
    input logic        s_reg_write,
    input logic [11:0] s_reg_addr,
    input logic [31:0] s_reg_wdata,

    input logic [ 4:0] done_choice,
    input logic [ 4:0] fail_choice,
    input logic [ 4:0] error_choice,
    input logic [65:0] seq_collar_enable,
    input logic [ 3:0] seq_sequential,
    input logic [ 1:0] flash_bank_enable,
    input logic        flash_parallel,
    input logic [ 1:0] flash_test,
    input logic        repair_busy,
    input logic        repair_loaded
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

  // Device under proof
  wire        s_reg_done;
  wire        s_reg_error;
  wire [31:0] s_reg_rdata;
  wire [ 4:0] ctrl_start;
  wire [ 4:0] ctrl_abort;
  wire        cfg_locked;
  wire [ 4:0] ctrl_busy;
  wire [ 4:0] ctrl_done;
  wire [ 4:0] ctrl_fail;
  wire [ 4:0] ctrl_error;
  wire        bist_busy;
  wire        bist_done;
  wire        bist_fail;
  wire        irq;
  wire [31:0] summary_status;

  cmb_scheduler dut (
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
      .ctrl_busy        (ctrl_busy),
      .ctrl_done        (ctrl_done),
      .ctrl_fail        (ctrl_fail),
      .ctrl_error       (ctrl_error),
      .seq_collar_enable(seq_collar_enable),
      .seq_sequential   (seq_sequential),
      .flash_bank_enable(flash_bank_enable),
      .flash_parallel   (flash_parallel),
      .flash_test       (flash_test),
      .repair_busy      (repair_busy),
      .repair_loaded    (repair_loaded),
      .bist_busy        (bist_busy),
      .bist_done        (bist_done),
      .bist_fail        (bist_fail),
      .irq              (irq),
      .summary_status   (summary_status)
  );

  // Reference demand, from the weights as written and the controllers' configuration.
  // A type has at most eight collars in a group, so its sum fits in 12 bits.
  // We sum at the pipeline's width and in collar order, which lets the solver
  // match the two adders bit for bit.
  function automatic logic [15:0] weight_sum(input logic [SLOTS-1:0][7:0] weight, input logic [SLOTS-1:0] enable,
                                             input logic [SLOTS-1:0] members);
    logic [11:0] total;
    total = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (members[i]) total = total + {4'd0, enable[i] ? weight[i] : 8'd0};
    end
    weight_sum = 16'(total);
  endfunction

  function automatic logic [15:0] larger(input logic [15:0] a, input logic [15:0] b);
    larger = (a > b) ? a : b;
  endfunction

  function automatic logic [15:0] largest_weight(input logic [SLOTS-1:0][7:0] weight, input logic [SLOTS-1:0] enable);
    largest_weight = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (enable[i]) largest_weight = larger(largest_weight, 16'(weight[i]));
    end
  endfunction

  // A group's weights and enables in collar order, from the bus positions
  // and weight numbers of the memory map. Slots above the group's collars
  // are 0.
  function automatic logic [SLOTS-1:0][7:0] group_weight(input int group, input logic [WEIGHTS-1:0][7:0] weight);
    group_weight = '0;
    for (int c = 0; c < cmb_group_collars(group); c++) group_weight[c] = weight[cmb_inst_weight(cmb_inst_position(group, c))];
  endfunction

  function automatic logic [SLOTS-1:0] group_enable(input int group, input logic [CMB_INSTANCES-1:0] enable);
    group_enable = '0;
    for (int c = 0; c < cmb_group_collars(group); c++) group_enable[c] = enable[cmb_inst_position(group, c)];
  endfunction

  // Collars of one type within a group
  function automatic logic [SLOTS-1:0] type_members(input int group, input int mem_type);
    type_members = '0;
    for (int collar = 0; collar < cmb_group_collars(group); collar++)
      type_members[collar] = cmb_collar_type(group, collar) == mem_type;
  endfunction

  function automatic logic [15:0] sequencer_demand(input int group, input logic [SLOTS-1:0][7:0] weight,
                                                   input logic [SLOTS-1:0] enable, input logic sequential);
    sequencer_demand = '0;
    if (sequential) sequencer_demand = largest_weight(weight, enable);
    else begin
      for (int mem_type = 0; mem_type < CMB_TYPES; mem_type++)
        sequencer_demand = larger(sequencer_demand, weight_sum(weight, enable, type_members(group, mem_type)));
    end
  endfunction

  logic [WEIGHTS-1:0][7:0] shadow_weight;
  logic [         15:0]    shadow_budget;
  logic                    shadow_parallel;
  logic [CONTROLLERS-1:0]  shadow_request;
  logic                    shadow_irq_enable;

  // Weight of a set of flash banks
  function automatic logic [15:0] bank_weight(input logic [1:0] banks, input logic [7:0] weight_0,
                                              input logic [7:0] weight_1);
    bank_weight = (banks[0] ? 16'(weight_0) : 16'd0) + (banks[1] ? 16'(weight_1) : 16'd0);
  endfunction

  // fl_test one and two cycles back. In the demand cycle W + 2 the older
  // one is fl_test of the start write's cycle W.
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

  logic [15:0] demand_now[CONTROLLERS];
  logic [ 1:0] flash_banks;

  always_comb begin
    for (int group = 0; group < 4; group++) begin
      demand_now[group] = sequencer_demand(group, group_weight(group, shadow_weight),
                                           group_enable(group, seq_collar_enable), seq_sequential[group]);
    end
    flash_banks = flash_bank_enable | test_past2_reg;
    demand_now[4] = (flash_parallel || test_past2_reg != '0)
        ? bank_weight(flash_banks, shadow_weight[FLASH_WEIGHT], shadow_weight[FLASH_WEIGHT+1])
        : larger(bank_weight(flash_banks & 2'b01, shadow_weight[FLASH_WEIGHT], shadow_weight[FLASH_WEIGHT+1]),
                 bank_weight(flash_banks & 2'b10, shadow_weight[FLASH_WEIGHT], shadow_weight[FLASH_WEIGHT+1]));
  end

  // Reset and arming
  logic armed = 1'b0;

  always_ff @(posedge clk) armed <= 1'b1;

  always_comb begin
    if (!armed) assume (!rst_n);
  end

  // Register port master: one access outstanding, no request in reset
  logic        outstanding_reg;
  logic        pending_write_reg;
  logic [11:0] pending_addr_reg;
  logic [31:0] pending_wdata_reg;
  logic        pending_locked_reg;
  logic        pending_repair_busy_reg;
  logic [ 1:0] pending_held_reg;
  logic        pending_refused_reg;
  logic        held_refusal;

  always_comb begin
    if (outstanding_reg || !rst_n) assume (!s_reg_valid);
`ifdef SCHED_NO_ABORT
    if (cfg_locked && s_reg_addr == REG_SCHED_CTRL) assume (!s_reg_valid);
`endif
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 1'b0;
    end else if (s_reg_valid) begin
      outstanding_reg         <= 1'b1;
      pending_write_reg       <= s_reg_write;
      pending_addr_reg        <= s_reg_addr;
      pending_wdata_reg       <= s_reg_wdata;
      pending_locked_reg      <= cfg_locked;
      pending_repair_busy_reg <= repair_busy;
      pending_held_reg        <= test_past_reg;
      pending_refused_reg     <= held_refusal;
    end else if (s_reg_done) begin
      outstanding_reg <= 1'b0;
    end
  end

  // A BUDGET or WEIGHT16 write between runs is judged on the banks held in
  // the cycle before it reaches the port
  function automatic logic refused_for_held(input logic [11:0] addr, input logic [31:0] wdata, input logic [1:0] banks,
                                            input logic [7:0] weight_0, input logic [7:0] weight_1);
    refused_for_held = 1'b0;
    if (addr == REG_BUDGET) refused_for_held = wdata[15:0] < bank_weight(banks, weight_0, weight_1);
    if (addr == REG_WEIGHT_FIRST + 12'(FLASH_WEIGHT))
      refused_for_held = (banks[0] && wdata[7:0] != weight_0) || (banks[1] && wdata[15:8] != weight_1);
  endfunction

  assign held_refusal = refused_for_held(s_reg_addr, s_reg_wdata, test_past_reg, shadow_weight[FLASH_WEIGHT],
                                         shadow_weight[FLASH_WEIGHT+1]);

  wire write_taken = s_reg_done && !s_reg_error && pending_write_reg;
  wire pending_weight = pending_addr_reg >= REG_WEIGHT_FIRST
      && pending_addr_reg < REG_WEIGHT_FIRST + 12'(4 * WEIGHT_WORDS);
  wire [4:0] pending_word = pending_addr_reg[6:2];
  wire start_taken = write_taken && pending_addr_reg == REG_SCHED_CTRL && !pending_locked_reg
      && pending_wdata_reg[0];
  wire abort_taken = write_taken && pending_addr_reg == REG_SCHED_CTRL && pending_locked_reg;

  // Configuration as software wrote it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WEIGHTS; i++) shadow_weight[i] <= 8'd1;
      shadow_budget     <= 16'hFFFF;
      shadow_parallel   <= 1'b0;
      shadow_request    <= '1;
      shadow_irq_enable <= 1'b0;
    end else if (write_taken) begin
      if (pending_addr_reg == REG_BUDGET) shadow_budget <= pending_wdata_reg[15:0];
      if (pending_addr_reg == REG_IRQ_ENABLE) shadow_irq_enable <= pending_wdata_reg[0];
      if (pending_addr_reg == REG_SCHED_CTRL && !pending_locked_reg) begin
        shadow_parallel <= pending_wdata_reg[2];
        shadow_request  <= pending_wdata_reg[12:8];
      end
      if (pending_weight) begin
        for (int k = 0; k < 4; k++) begin
          if (4 * pending_word + k < WEIGHTS) shadow_weight[4*pending_word+k] <= pending_wdata_reg[8*k+:8];
        end
      end
    end
  end

  // Controller configuration only changes while unlocked, and never in the
  // cycle after a request on this register port, because it is written
  // through the other windows and the register space serves one access at
  // a time
  logic        locked_past_reg;
  logic        valid_past_reg;
  logic [65:0] collar_enable_past_reg;
  logic [ 3:0] sequential_past_reg;
  logic [ 1:0] bank_enable_past_reg;
  logic        flash_parallel_past_reg;

  always_ff @(posedge clk) begin
    locked_past_reg         <= cfg_locked && rst_n;
    valid_past_reg          <= s_reg_valid && rst_n;
    collar_enable_past_reg  <= seq_collar_enable;
    sequential_past_reg     <= seq_sequential;
    bank_enable_past_reg    <= flash_bank_enable;
    flash_parallel_past_reg <= flash_parallel;
  end

  always_comb begin
    if (armed && (locked_past_reg || valid_past_reg)) begin
      assume (seq_collar_enable == collar_enable_past_reg);
      assume (seq_sequential == sequential_past_reg);
      assume (flash_bank_enable == bank_enable_past_reg);
      assume (flash_parallel == flash_parallel_past_reg);
    end
  end

  // Abstract controllers
  logic [CONTROLLERS-1:0] busy_reg;
  logic [CONTROLLERS-1:0] aborted_reg;
  logic [CONTROLLERS-1:0] fail_hold_reg;
  logic [CONTROLLERS-1:0] error_hold_reg;
  logic [15:0]            demand_reg         [CONTROLLERS];
  logic [ 3:0]            age_reg            [CONTROLLERS];

  assign ctrl_busy  = busy_reg;
  assign ctrl_done  = done_choice & busy_reg;
  assign ctrl_fail  = ctrl_done & fail_choice | ~ctrl_done & fail_hold_reg;
  assign ctrl_error = ctrl_done & error_choice | ~ctrl_done & error_hold_reg;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (!rst_n) begin
        busy_reg[c]       <= 1'b0;
        aborted_reg[c]    <= 1'b0;
        fail_hold_reg[c]  <= 1'b0;
        error_hold_reg[c] <= 1'b0;
        age_reg[c]        <= '0;
      end else if (ctrl_start[c]) begin
        busy_reg[c]       <= 1'b1;
        aborted_reg[c]    <= 1'b0;
        fail_hold_reg[c]  <= 1'b0;
        error_hold_reg[c] <= 1'b0;
        age_reg[c]        <= '0;
        demand_reg[c]     <= dut.demand_reg[c];
      end else if (busy_reg[c]) begin
        if (ctrl_done[c]) begin
          busy_reg[c]       <= 1'b0;
          fail_hold_reg[c]  <= fail_choice[c];
          error_hold_reg[c] <= error_choice[c];
        end
        if (ctrl_abort[c]) begin
          aborted_reg[c] <= 1'b1;
          age_reg[c]     <= '0;
        end else if (age_reg[c] != 4'hF) begin
          age_reg[c] <= age_reg[c] + 4'd1;
        end
      end
    end
  end

  // An abort is honoured within ABORT_LIMIT cycles
  always_comb begin
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (aborted_reg[c] && age_reg[c] >= 4'(ABORT_LIMIT - 1)) assume (ctrl_done[c] || !rst_n);
    end
  end

  // Run bookkeeping
  logic [CONTROLLERS-1:0] run_request_reg;
  logic [CONTROLLERS-1:0] run_started_reg;
  logic [CONTROLLERS-1:0] run_done_reg;
  logic [CONTROLLERS-1:0] run_fail_reg;
  logic [CONTROLLERS-1:0] run_error_reg;
  logic                   run_aborted_reg;
  logic [31:0]            status_past_reg;
  logic                   reset_past_reg;
  logic [CONTROLLERS-1:0] done_past_reg;
  logic [CONTROLLERS-1:0] fail_past_reg;
  logic [CONTROLLERS-1:0] error_past_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_request_reg <= '0;
      run_started_reg <= '0;
      run_done_reg    <= '0;
      run_fail_reg    <= '0;
      run_error_reg   <= '0;
      run_aborted_reg <= 1'b0;
    end else begin
      if (start_taken) begin
        run_request_reg <= pending_wdata_reg[12:8];
        run_started_reg <= '0;
        run_done_reg    <= '0;
        run_fail_reg    <= '0;
        run_error_reg   <= '0;
        run_aborted_reg <= 1'b0;
      end else begin
        run_started_reg <= run_started_reg | ctrl_start;
        run_done_reg    <= run_done_reg | ctrl_done;
        run_fail_reg    <= run_fail_reg | ctrl_done & fail_choice;
        run_error_reg   <= run_error_reg | ctrl_done & error_choice;
        if (abort_taken) run_aborted_reg <= 1'b1;
      end
    end
    status_past_reg <= summary_status;
    reset_past_reg  <= !rst_n;
    done_past_reg   <= rst_n ? ctrl_done : '0;
    fail_past_reg   <= rst_n ? ctrl_fail : '0;
    error_past_reg  <= rst_n ? ctrl_error : '0;
  end

  // fl_test as the flash controller drives it: low after a reset, rising
  // only while the flash controller runs, and while it runs the banks in test
  // fit into its demand
  wire [7:0] flash_weight_0 = dut.weight_reg[FLASH_WEIGHT];
  wire [7:0] flash_weight_1 = dut.weight_reg[FLASH_WEIGHT+1];
  wire [15:0] flash_demand = dut.demand_reg[4];

  logic flash_busy_past_reg;

  always_ff @(posedge clk) flash_busy_past_reg <= rst_n && busy_reg[4];

  always_comb begin
    if (armed && reset_past_reg) assume (flash_test == '0);
    if (armed && rst_n && !busy_reg[4]) assume ((flash_test & ~test_past_reg) == '0);
    if (armed && rst_n && busy_reg[4]) assume (bank_weight(flash_test, flash_weight_0, flash_weight_1) <= flash_demand);
  end

  // Held banks: those with fl_test high in this cycle or in the two before,
  // while the flash controller holds no demand. The scheduler charges the
  // banks of two cycles back, and fl_test does not rise meanwhile.
  wire       flash_holding = ctrl_start[4] || busy_reg[4] || done_past_reg[4];
  wire [1:0] held = flash_holding ? 2'b00 : test_past2_reg | test_past_reg | flash_test;
  wire [15:0] held_weight = bank_weight(held, shadow_weight[FLASH_WEIGHT], shadow_weight[FLASH_WEIGHT+1]);
  wire [15:0] charged_weight = bank_weight(dut.charged_reg, flash_weight_0, flash_weight_1);

  // Demand of every running controller, the one being started included,
  // and of one that ended in the cycle before. The scheduler holds that one
  // a cycle longer, so the bound is proven over the demand it holds, which
  // covers the running controllers' own.
  logic [18:0] running_demand;

  always_comb begin
    running_demand = '0;
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (ctrl_start[c] || done_past_reg[c]) running_demand = running_demand + 19'(dut.demand_reg[c]);
      else if (busy_reg[c]) running_demand = running_demand + 19'(demand_reg[c]);
    end
  end

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_SUM = 2'd1;
  localparam logic [1:0] STATE_DEMAND = 2'd2;
  localparam logic [1:0] STATE_RUN = 2'd3;

  logic [18:0] committed_demand;

  always_comb begin
    committed_demand = '0;
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (dut.running_reg[c]) committed_demand = committed_demand + 19'(dut.demand_reg[c]);
    end
  end

  // Budget ledger. Each controller's charge sits in its own register and
  // moves by the same launch and finish amounts as the headroom. We prove the
  // headroom against the charges and the charges against the running flags,
  // because no solver closed the headroom balance in one step.
  logic [18:0]            launch_charge      [CONTROLLERS];
  logic [18:0]            finish_charge      [CONTROLLERS];
  logic [18:0]            charge_next        [CONTROLLERS];
  logic [18:0]            charge_reg         [CONTROLLERS];
  logic [18:0]            charge_total;
  logic [18:0]            charge_next_total;
  logic [18:0]            launch_total;
  logic [18:0]            finish_total;
  logic [15:0]            ledger_budget_reg;
  logic [CONTROLLERS-1:0] charge_matches;

  always_comb begin
    charge_total = '0;
    charge_next_total = '0;
    launch_total = '0;
    finish_total = '0;
    for (int c = 0; c < CONTROLLERS; c++) begin
      launch_charge[c] = (dut.launch[c] && !dut.abort_request) ? 19'(dut.demand_reg[c]) : '0;
      finish_charge[c] = dut.finish[c] ? 19'(dut.demand_reg[c]) : '0;
      charge_next[c] = charge_reg[c] + launch_charge[c] - finish_charge[c];
      charge_total = charge_total + charge_reg[c];
      charge_next_total = charge_next_total + charge_next[c];
      launch_total = launch_total + launch_charge[c];
      finish_total = finish_total + finish_charge[c];
      charge_matches[c] = charge_reg[c] == (dut.running_reg[c] ? 19'(dut.demand_reg[c]) : 19'd0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || dut.state_reg != STATE_RUN) begin
      for (int c = 0; c < CONTROLLERS; c++) charge_reg[c] <= '0;
      ledger_budget_reg <= dut.budget_reg;
    end else begin
      for (int c = 0; c < CONTROLLERS; c++) charge_reg[c] <= charge_next[c];
    end
  end

  // What the headroom moves by in one cycle of a run, against the ledger
  // and the charged banks. The flash controller's launch takes over the
  // charged banks, its end charges the banks still in test, and a charged
  // bank seen low is released.
  wire        flash_launch_taken = dut.launch[4] && !dut.abort_request;
  wire [ 1:0] charged_next = flash_launch_taken ? 2'b00 : dut.finish[4] ? dut.test_seen_reg
      : dut.charged_reg & dut.test_seen_reg;
  wire [16:0] headroom_moved = dut.credit - (dut.abort_request ? 17'd0 : dut.launch_demand);
  wire [16:0] ledger_moved = 17'(finish_total) - 17'(launch_total) + 17'(charged_weight)
      - 17'(bank_weight(charged_next, flash_weight_0, flash_weight_1));

  logic [CONTROLLERS-1:0] demand_captured;
  logic [CONTROLLERS-1:0] demand_nonzero;

  always_comb begin
    for (int c = 0; c < CONTROLLERS; c++) begin
      demand_captured[c] = demand_reg[c] == dut.demand_reg[c];
      demand_nonzero[c]  = dut.demand_reg[c] != '0;
    end
  end

  // Controllers whose pending start an abort cancelled
  logic [CONTROLLERS-1:0] dropped_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || dut.state_reg == STATE_SUM) dropped_reg <= '0;
    else if (dut.abort_request)
      dropped_reg <= dropped_reg | (dut.state_reg == STATE_DEMAND ? dut.request_reg : dut.pending);
  end

  wire abort_in_flight = outstanding_reg && pending_write_reg && pending_addr_reg == REG_SCHED_CTRL
      && pending_locked_reg;

  wire status_done_rose = summary_status[1] && !status_past_reg[1];
  wire [CONTROLLERS-1:0] rejected = run_request_reg & ~run_started_reg;
  wire [CONTROLLERS-1:0] over_budget;

  for (genvar c = 0; c < CONTROLLERS; c++) begin : g_over
    assign over_budget[c] = dut.demand_reg[c] > shadow_budget;
  end

  wire shadow_budget_held = !(outstanding_reg && pending_write_reg && !pending_locked_reg
      && pending_addr_reg == REG_BUDGET);
  wire shadow_weight_held = !(outstanding_reg && pending_write_reg && !pending_locked_reg && pending_weight);
  wire shadow_ctrl_held = !(outstanding_reg && pending_write_reg && !pending_locked_reg
      && pending_addr_reg == REG_SCHED_CTRL);
  wire shadow_irq_held = !(outstanding_reg && pending_write_reg && pending_addr_reg == REG_IRQ_ENABLE);

  // The demand the scheduler registers, against the weights as written. A
  // sequential group's demand is checked as a bound that one enabled weight
  // reaches, which a solver handles far better than a second maximum tree.
  function automatic logic is_largest(input logic [15:0] value, input logic [SLOTS-1:0][7:0] weight,
                                      input logic [SLOTS-1:0] enable);
    logic reached;
    is_largest = value[15:8] == 8'd0;
    reached = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (value < 16'(enable[i] ? weight[i] : 8'd0)) is_largest = 1'b0;
      if (value == 16'(enable[i] ? weight[i] : 8'd0)) reached = 1'b1;
    end
    is_largest = is_largest && reached;
  endfunction

  // The first demand stage, in the cycle after it summed, against the
  // weights as written
  logic [3:0][CMB_TYPES-1:0] type_sum_ok;
  logic [3:0]                max_weight_ok;
  logic                      flash_stage_ok;

  always_comb begin
    for (int group = 0; group < 4; group++) begin
      for (int mem_type = 0; mem_type < CMB_TYPES; mem_type++) begin
        type_sum_ok[group][mem_type] = 16'(dut.type_sum_reg[group][mem_type])
            == weight_sum(group_weight(group, shadow_weight), group_enable(group, seq_collar_enable),
                          type_members(group, mem_type));
      end
      max_weight_ok[group] = is_largest(16'(dut.max_weight_reg[group]), group_weight(group, shadow_weight),
                                        group_enable(group, seq_collar_enable));
    end
    flash_stage_ok = 16'(dut.flash_sum_reg)
        == weight_sum((SLOTS * 8)'(shadow_weight[FLASH_WEIGHT+:2]), SLOTS'(flash_banks), SLOTS'(2'b11))
        && 16'(dut.flash_max_reg) == larger(flash_banks[0] ? 16'(shadow_weight[FLASH_WEIGHT]) : 16'd0,
                                            flash_banks[1] ? 16'(shadow_weight[FLASH_WEIGHT+1]) : 16'd0)
        && dut.flash_held_reg == (test_past2_reg != '0);
  end

  logic [CONTROLLERS-1:0] demand_ok;
  logic [    WEIGHTS-1:0] weight_matches;
  logic [    WEIGHTS-1:0] pending_bytes;
  logic [    WEIGHTS-1:0] written_matches;

  always_comb begin
    for (int group = 0; group < 4; group++) begin
      if (seq_sequential[group])
        demand_ok[group] = is_largest(dut.demand_next[group], group_weight(group, shadow_weight),
                                      group_enable(group, seq_collar_enable));
      else demand_ok[group] = dut.demand_next[group] == demand_now[group];
    end
    demand_ok[4] = dut.demand_next[4] == demand_now[4];
    for (int i = 0; i < WEIGHTS; i++) begin
      weight_matches[i] = dut.weight_reg[i] == shadow_weight[i];
      pending_bytes[i] = !shadow_weight_held && !pending_refused_reg && pending_addr_reg[1:0] == 2'b00
          && i / 4 == int'(pending_word);
      written_matches[i] = dut.weight_reg[i] == pending_wdata_reg[8*(i%4)+:8];
    end
  end

  // Launch timing as specified. Decisions run from W + 3, W being the cycle
  // of the start write on this port. A controller holds its demand from the
  // cycle before its start pulse to the cycle after its done, and an abort
  // stops decisions from its own cycle on.
  wire start_write = s_reg_valid && s_reg_write && s_reg_addr == REG_SCHED_CTRL && !cfg_locked
      && s_reg_wdata[0] && !s_reg_wdata[1] && !repair_busy;
  wire abort_write = s_reg_valid && s_reg_write && s_reg_addr == REG_SCHED_CTRL && cfg_locked
      && s_reg_wdata[1] && !s_reg_wdata[0];

  logic [ 1:0] setup_reg;
  logic        abort_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_reg      <= '0;
      abort_seen_reg <= 1'b0;
    end else if (start_write) begin
      setup_reg      <= 2'd1;
      abort_seen_reg <= 1'b0;
    end else begin
      if (!cfg_locked) setup_reg <= 2'd0;
      else if (setup_reg != 2'd0 && setup_reg != 2'd3) setup_reg <= setup_reg + 2'd1;
      if (abort_write) abort_seen_reg <= 1'b1;
    end
  end

  wire                   deciding = cfg_locked && setup_reg == 2'd3 && !abort_write && !abort_seen_reg;
  wire [CONTROLLERS-1:0] holding = busy_reg | ctrl_start | done_past_reg;
  wire [CONTROLLERS-1:0] unstarted = run_request_reg & ~run_started_reg & ~ctrl_start & ~over_budget;
  wire [CONTROLLERS-1:0] waiting = unstarted & {CONTROLLERS{deciding}};

  // A decision charges the banks with fl_test high two cycles before, while
  // the flash controller holds no demand, and the flash controller's own fit
  // leaves them out
  wire [ 1:0] decision_charged = holding[4] ? 2'b00 : test_past2_reg;
  wire [18:0] decision_charge = 19'(bank_weight(decision_charged, shadow_weight[FLASH_WEIGHT],
                                                shadow_weight[FLASH_WEIGHT+1]));
  wire [CONTROLLERS-1:0] lowest_waiting = waiting & ~(waiting - 1'b1);

  logic [           18:0] held_demand;
  logic [CONTROLLERS-1:0] fits_beside;
  logic [CONTROLLERS-1:0] launchable;
  logic [CONTROLLERS-1:0] expected_launch;
  logic [            2:0] lower_started[CONTROLLERS];

  always_comb begin
    held_demand = '0;
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (holding[c]) held_demand = held_demand + 19'(dut.demand_reg[c]);
    end
    for (int c = 0; c < CONTROLLERS; c++) begin
      fits_beside[c] = 19'(dut.demand_reg[c]) <= 19'(shadow_budget) - held_demand - (c == 4 ? 19'd0 : decision_charge);
    end
    launchable = shadow_parallel ? waiting & fits_beside : (holding == '0 ? lowest_waiting & fits_beside : '0);
    for (int c = 0; c < CONTROLLERS; c++) begin
      lower_started[c] = '0;
      for (int j = 0; j < c; j++) lower_started[c] = lower_started[c] + 3'(run_started_reg[j]);
    end
    expected_launch = launchable & ~(launchable - 1'b1);
  end

  // Decision cycles in which a controller could have been launched and a
  // lower one was launched instead
  logic [CONTROLLERS-1:0] launchable_past_reg;
  logic                   launch_check_reg;
  logic                   quiet_past_reg;
  logic [            2:0] passed_over_reg[CONTROLLERS];

  // Nothing pending and nothing running: the run must end in the next cycle
  wire run_quiet = cfg_locked && setup_reg == 2'd3 && !abort_write && (abort_seen_reg || unstarted == '0)
      && (busy_reg | ctrl_start) == '0;

  always_ff @(posedge clk) begin
    launchable_past_reg      <= rst_n ? launchable : '0;
    launch_check_reg         <= rst_n && cfg_locked;
    quiet_past_reg           <= rst_n && run_quiet;
    for (int c = 0; c < CONTROLLERS; c++) begin
      if (!rst_n || start_taken) passed_over_reg[c] <= '0;
      else if (launchable_past_reg[c] && !ctrl_start[c]) passed_over_reg[c] <= passed_over_reg[c] + 3'd1;
    end
  end

  logic [CONTROLLERS-1:0] passed_over_ok;
  wire  [CONTROLLERS-1:0] expected_launch_past = launchable_past_reg & ~(launchable_past_reg - 1'b1);

  always_comb begin
    for (int c = 0; c < CONTROLLERS; c++) passed_over_ok[c] = passed_over_reg[c] <= lower_started[c];
  end

  always_comb begin
    if (armed && rst_n) begin
      // Budget
      budget_never_exceeded : assert (running_demand + 19'(held_weight) <= 19'(shadow_budget));

      // Locked configuration
      if (s_reg_done && pending_write_reg && pending_locked_reg
          && (pending_addr_reg == REG_BUDGET || pending_weight))
        locked_write_refused : assert (s_reg_error);
      if (s_reg_done && pending_write_reg && pending_locked_reg && pending_addr_reg == REG_SCHED_CTRL)
        busy_ctrl_write_abort_only : assert (s_reg_error == !(pending_wdata_reg[1] && !pending_wdata_reg[0]));
      if (s_reg_done && !pending_write_reg && !s_reg_error && pending_addr_reg == REG_BUDGET)
        budget_reads_back : assert (s_reg_rdata == {16'd0, shadow_budget});
      if (s_reg_done && !pending_write_reg && !s_reg_error && pending_weight)
        weight_reads_back : assert (s_reg_rdata == shadow_weight[4*pending_word+:4]);
      if (shadow_budget_held) budget_held : assert (dut.budget_reg == shadow_budget);
      if (shadow_ctrl_held) begin
        parallel_held : assert (dut.parallel_reg == shadow_parallel);
        request_held : assert (dut.request_reg == shadow_request);
      end
      weight_held : assert ((weight_matches | pending_bytes) == '1);
      weight_write_applied : assert ((written_matches | ~pending_bytes) == '1);
      flash_weight_held : assert ((weight_matches[FLASH_WEIGHT+:2] | pending_bytes[FLASH_WEIGHT+:2]) == '1);
      flash_weight_write_applied : assert ((written_matches[FLASH_WEIGHT+:2] | ~pending_bytes[FLASH_WEIGHT+:2]) == '1);

      // Held banks at the register port
      test_seen : assert (dut.test_seen_reg == test_past_reg);
      if (!flash_busy_past_reg) test_rose_busy : assert ((test_past_reg & ~test_past2_reg) == '0);
      if (dut.state_reg != STATE_RUN) quiet_before_run : assert (!flash_busy_past_reg);
      if (outstanding_reg) begin
        held_at_request : assert (pending_held_reg == test_past2_reg);
        refusal_at_request : assert (pending_refused_reg == refused_for_held(
            pending_addr_reg, pending_wdata_reg, pending_held_reg, shadow_weight[FLASH_WEIGHT],
            shadow_weight[FLASH_WEIGHT+1]));
      end
      if (s_reg_done && pending_write_reg && !pending_locked_reg
          && (pending_addr_reg == REG_BUDGET || pending_addr_reg == REG_WEIGHT_FIRST + 12'(FLASH_WEIGHT)))
        held_write_refused : assert (s_reg_error == pending_refused_reg);
      if (dut.state_reg == STATE_DEMAND) begin
        pipeline_matches_weights : assert (type_sum_ok == '1 && max_weight_ok == '1 && flash_stage_ok);
      end
      if (dut.state_reg == STATE_DEMAND) demand_matches_weights : assert (demand_ok == '1);
      if (shadow_irq_held) irq_enable_held : assert (dut.irq_enable_reg == shadow_irq_enable);

      // Starts and aborts
      for (int c = 0; c < CONTROLLERS; c++) begin
        if (ctrl_start[c]) begin
          assert (!busy_reg[c] && !run_started_reg[c]);
          assert (run_request_reg[c]);
        end
        if (ctrl_abort[c]) assert (busy_reg[c]);
      end
      if (ctrl_start != 0) begin
        start_while_locked : assert (cfg_locked);
        start_not_after_abort : assert (!run_aborted_reg);
      end
      if (busy_reg != 0) locked_while_running : assert (cfg_locked);
      if (start_taken) start_refused_while_repair_busy : assert (!pending_repair_busy_reg && !pending_wdata_reg[1]);

      // Published status
      if (!reset_past_reg && {status_past_reg[28:24], status_past_reg[20:16], status_past_reg[12:8], status_past_reg[3:2]}
          != {summary_status[28:24], summary_status[20:16], summary_status[12:8], summary_status[3:2]})
        status_changes_with_done : assert (status_past_reg[1] != summary_status[1]);
      status_outputs : assert (bist_busy == summary_status[0] && bist_done == summary_status[1]
                               && bist_fail == summary_status[2] && bist_busy == cfg_locked);
      if (status_done_rose && !reset_past_reg) begin
        result_done_bits : assert (summary_status[12:8] == run_done_reg);
        result_fail_bits : assert (summary_status[20:16] == run_fail_reg);
        result_error_bits : assert (summary_status[28:24] == (run_error_reg | rejected));
        result_fail : assert (summary_status[2] == (run_fail_reg != 0 || run_error_reg != 0 || rejected != 0));
        result_all_ended : assert ((run_request_reg & ~(run_done_reg | rejected)) == 0);
        if (!run_aborted_reg) result_rejected_over_budget : assert (rejected == (run_request_reg & over_budget));
        if (shadow_irq_held) irq_with_done : assert (irq == shadow_irq_enable);
      end

      // Invariants that carry the budget proof
      if (dut.state_reg != STATE_RUN) idle_nothing_running : assert (dut.running_reg == '0 && dut.pending_reg == '0);
      running_matches : assert (dut.running_reg == (busy_reg | ctrl_start | done_past_reg));
      ends_sampled : assert (dut.done_reg == done_past_reg && dut.fail_reg == fail_past_reg
                             && dut.error_reg == error_past_reg);
      if (dut.state_reg != STATE_IDLE)
        inputs_sampled : assert (dut.collar_enable_reg == seq_collar_enable && dut.sequential_reg == seq_sequential
                                 && dut.bank_enable_reg == flash_bank_enable
                                 && dut.flash_parallel_reg == flash_parallel);
      pending_not_running : assert ((dut.pending & dut.running_reg) == '0);
      done_only_running : assert ((dut.done_reg & ~dut.running_reg) == '0);
      answer_next_cycle : assert (outstanding_reg == s_reg_done);
      if (s_reg_done && pending_addr_reg[1:0] != 2'b00) unaligned_refused : assert (s_reg_error);
      dropped_by_abort : assert (dropped_reg == '0 || run_aborted_reg || abort_in_flight);
      if (s_reg_done && pending_write_reg && !pending_locked_reg && pending_weight && pending_addr_reg[1:0] == 2'b00)
        weight_write_accepted : assert (s_reg_error == pending_refused_reg);
      if (outstanding_reg && !pending_locked_reg)
        unlocked_request_idle : assert (dut.state_reg == STATE_IDLE || dut.state_reg == STATE_SUM);
      started_covers_busy : assert (((busy_reg | done_past_reg) & ~run_started_reg) == '0);
      if (dut.state_reg == STATE_SUM) start_answered : assert (start_taken);
      if (dut.state_reg == STATE_SUM) no_abort_while_summing : assert (!dut.abort_request);
      if (dut.state_reg == STATE_DEMAND) nothing_started : assert (run_started_reg == '0 && busy_reg == '0);
      if (dut.state_reg == STATE_RUN || dut.state_reg == STATE_DEMAND)
        request_matches : assert (run_request_reg == dut.request_reg);
      if (dut.state_reg == STATE_RUN) unrequested_demand_zero : assert ((~dut.request_reg & demand_nonzero) == '0);
      if (dut.state_reg == STATE_RUN) begin
        ledger_sums : assert (charge_next_total == charge_total + launch_total - finish_total);
        ledger_budget : assert (dut.budget_reg == ledger_budget_reg);
        ledger_charges : assert (charge_matches == '1);
        ledger_headroom : assert (19'(dut.headroom_reg) + charge_total + 19'(charged_weight) == 19'(ledger_budget_reg));
        flash_return_matches : assert (dut.flash_return_reg
                                       == 17'(flash_demand) - 17'(bank_weight(dut.test_seen_reg, flash_weight_0,
                                                                              flash_weight_1)));
        if (dut.pending[4]) begin
          flash_fit_matches : assert (dut.flash_fit_reg == 17'(flash_demand) - 17'(charged_weight));
          flash_cost_matches : assert (dut.flash_cost_reg
                                       == 17'(flash_demand) - 17'(bank_weight(dut.charged_reg & dut.test_seen_reg,
                                                                              flash_weight_0, flash_weight_1)));
        end
        if (dut.running_reg[4]) flash_uncharged : assert (dut.charged_reg == '0);
        headroom_moves_with_ledger : assert (headroom_moved == ledger_moved);
        if (!flash_holding)
          held_charged : assert (dut.charged_reg == test_past2_reg
                                 && ((test_past_reg | flash_test) & ~test_past2_reg) == '0);
      end
      held_within_budget : assert (19'(held_weight) <= 19'(shadow_budget));
      if (dut.state_reg == STATE_RUN && (dut.pending_reg[4] || dut.running_reg[4]))
        flash_within_budget : assert (flash_demand <= dut.budget_reg);
      if (ctrl_start[4])
        flash_covers_start : assert (bank_weight(test_past_reg | flash_test, flash_weight_0, flash_weight_1)
                                     <= flash_demand);
      if (busy_reg[4] || done_past_reg[4])
        flash_covers_test : assert (bank_weight(test_past_reg, flash_weight_0, flash_weight_1) <= flash_demand);
      if (dut.state_reg == STATE_RUN)
        headroom_balance : assert (19'(dut.headroom_reg) + committed_demand + 19'(charged_weight)
                                   == 19'(dut.budget_reg));

      // The flash demand covers the banks held at the start
      if (dut.state_reg == STATE_DEMAND)
        flash_stage_held : assert (dut.flash_held_reg == (test_past2_reg != '0)
                                   && 16'(dut.flash_sum_reg)
                                      >= bank_weight(test_past2_reg, flash_weight_0, flash_weight_1));
      if (dut.state_reg == STATE_RUN && dut.pending[4]) flash_covers_charged : assert (charged_weight <= flash_demand);
      demand_held : assert ((busy_reg & ~demand_captured) == '0);
      if (dut.state_reg == STATE_RUN || status_done_rose)
        started_within_budget : assert ((run_started_reg & over_budget) == '0);
      if (dut.state_reg == STATE_RUN || status_done_rose)
        rejected_over_budget : assert ((run_request_reg & ~run_started_reg & ~dut.pending & ~dut.running_reg
                                        & ~dropped_reg & ~over_budget) == '0);

      if (dut.state_reg == STATE_RUN) pending_within_budget : assert ((dut.pending & over_budget) == '0);

      // Progress
      setup_matches : assert ((setup_reg == 2'd1) == (dut.state_reg == STATE_SUM)
                              && (setup_reg == 2'd2) == (dut.state_reg == STATE_DEMAND)
                              && (setup_reg == 2'd3 && cfg_locked) == (dut.state_reg == STATE_RUN)
                              && (!abort_seen_reg || dut.state_reg == STATE_RUN || dut.state_reg == STATE_IDLE));
      if (dut.state_reg == STATE_RUN)
        pending_matches : assert (dut.pending == (abort_seen_reg ? '0 : unstarted));
      if (launch_check_reg) launch_as_specified : assert (ctrl_start == expected_launch_past);
      launch_wait_bound : assert (passed_over_ok == '1 && (launchable_past_reg & run_started_reg) == '0
                                  && (launchable_past_reg == '0 || launch_check_reg));
      if (quiet_past_reg) run_ends_after_last_done : assert (!cfg_locked && summary_status[1]);
    end
  end

endmodule
