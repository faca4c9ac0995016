// Scheduler and global register window.
//
// A start samples the controllers' configuration, sums the weights in the
// next cycle and registers every requested controller's demand in the one
// after, rejecting those over the budget there. From then on it launches at
// most one controller a cycle: in series mode the lowest pending one once
// nothing holds demand, in parallel mode the lowest pending one that fits in
// the headroom. Ends are taken from a register on ctrl_done, and results are
// published to SCHED_STATUS in one cycle when the last controller ends. A
// flash bank whose fl_test stays high outside the flash controller's demand
// is charged to the headroom like a running controller until we see it low.
module cmb_scheduler #(
    parameter integer CONTROLLERS = 5
) (
    input wire clk,
    input wire rst_n,

    // Register port, global window
    input  wire        s_reg_valid,
    input  wire        s_reg_write,
    input  wire [11:0] s_reg_addr,
    input  wire [31:0] s_reg_wdata,
    output reg         s_reg_done,
    output reg         s_reg_error,
    output reg  [31:0] s_reg_rdata,

    // Controller ports, sequencers 0 to 3 then flash
    output reg  [CONTROLLERS-1:0] ctrl_start,
    output reg  [CONTROLLERS-1:0] ctrl_abort,
    output wire                   cfg_locked,
    // verilator lint_off UNUSEDSIGNAL
    // Busy is implied by start and done, and is kept on the port for checkers
    input  wire [CONTROLLERS-1:0] ctrl_busy,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [CONTROLLERS-1:0] ctrl_done,
    input  wire [CONTROLLERS-1:0] ctrl_fail,
    input  wire [CONTROLLERS-1:0] ctrl_error,
    input  wire [           65:0] seq_collar_enable,
    input  wire [            3:0] seq_sequential,
    input  wire [            1:0] flash_bank_enable,
    input  wire                   flash_parallel,
    input  wire [            1:0] flash_test,

    // Repair controller state
    input wire repair_busy,
    input wire repair_loaded,

    // Summary
    output wire        bist_busy,
    output wire        bist_done,
    output wire        bist_fail,
    output wire        irq,
    output wire [31:0] summary_status
);

  `include "cmb_memory_map.vh"

  localparam integer FLASH = 4;
  localparam integer WEIGHTS = CMB_WEIGHTS;
  localparam integer FLASH_WEIGHT = CMB_SRAMS;
  localparam integer WEIGHT_WORDS = (WEIGHTS + 3) / 4;
  localparam integer DEMAND_W = 16;
  localparam integer SUM_W = 12;

  // Register offsets
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_SCHED_CTRL = 12'h004;
  localparam [11:0] REG_SCHED_STATUS = 12'h008;
  localparam [11:0] REG_BUDGET = 12'h00C;
  localparam [11:0] REG_IRQ_STATUS = 12'h010;
  localparam [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam [11:0] REG_DEMAND_FIRST = 12'h020;
  localparam [11:0] REG_DEMAND_END = 12'h034;
  localparam [11:0] REG_WEIGHT_FIRST = 12'h100;
  localparam [11:0] REG_WEIGHT_END = 12'h144;
  localparam [31:0] ID_VALUE = 32'hC3B1_0103;

  // SCHED_CTRL fields
  localparam integer CTRL_START = 0;
  localparam integer CTRL_ABORT = 1;
  localparam integer CTRL_PARALLEL = 2;
  localparam integer CTRL_MASK_LSB = 8;

  // Run states
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SUM = 2'd1;
  localparam [1:0] STATE_DEMAND = 2'd2;
  localparam [1:0] STATE_RUN = 2'd3;

  // Configuration
  reg                      parallel_reg;
  reg  [CONTROLLERS-1:0]   request_reg;
  reg  [             15:0] budget_reg;
  reg                      irq_status_reg;
  reg                      irq_enable_reg;
  reg  [              7:0] weight_reg           [0:WEIGHTS-1];

  // Run state
  reg  [              1:0] state_reg;
  reg  [CONTROLLERS-1:0]   pending_reg;
  reg  [CONTROLLERS-1:0]   running_reg;
  reg  [     DEMAND_W-1:0] demand_reg           [0:CONTROLLERS-1];
  reg  [     DEMAND_W:0]   headroom_reg;
  reg  [CONTROLLERS-1:0]   run_done_reg;
  reg  [CONTROLLERS-1:0]   run_fail_reg;
  reg  [CONTROLLERS-1:0]   run_error_reg;

  // Controller ends, one cycle late
  reg  [CONTROLLERS-1:0]   done_reg;
  reg  [CONTROLLERS-1:0]   fail_reg;
  reg  [CONTROLLERS-1:0]   error_reg;

  // Published status
  reg                      status_done_reg;
  reg  [CONTROLLERS-1:0]   status_ctrl_done_reg;
  reg  [CONTROLLERS-1:0]   status_ctrl_fail_reg;
  reg  [CONTROLLERS-1:0]   status_ctrl_error_reg;

  // Controller configuration, sampled every cycle. Collar enables sit at
  // their bus positions.
  reg  [CMB_INSTANCES-1:0] collar_enable_reg;
  reg  [              3:0] sequential_reg;
  reg  [              1:0] bank_enable_reg;
  reg                      flash_parallel_reg;

  // Demand pipeline: per-type sums and the largest single weight
  reg  [        SUM_W-1:0] type_sum_reg         [0:3][0:CMB_TYPES-1];
  reg  [              7:0] max_weight_reg       [0:3];
  reg  [        SUM_W-1:0] flash_sum_reg;
  reg  [              7:0] flash_max_reg;
  reg                      flash_held_reg;

  // Held flash banks. The flash charges are kept one cycle ahead, so that
  // neither the fit compare nor the headroom adder grows.
  reg  [              1:0] test_seen_reg;
  reg  [              1:0] charged_reg;
  reg  [     DEMAND_W:0]   flash_fit_reg;
  reg  [     DEMAND_W:0]   flash_cost_reg;
  reg  [     DEMAND_W:0]   flash_return_reg;

  wire                     busy = (state_reg != STATE_IDLE);
  assign cfg_locked = busy;

  // The configuration inputs come from other units' registers, so we take
  // them through a flop before the weight sums. They only change through
  // register writes, never in the cycle of the start write.
  always @(posedge clk) begin
    collar_enable_reg  <= seq_collar_enable;
    sequential_reg     <= seq_sequential;
    bank_enable_reg    <= flash_bank_enable;
    flash_parallel_reg <= flash_parallel;
  end

  always @(posedge clk) begin
    if (!rst_n) test_seen_reg <= 2'b00;
    else test_seen_reg <= flash_test;
  end

  // Weight of a set of flash banks
  function [8:0] bank_weight;
    input [1:0] banks;
    input [7:0] weight_0;
    input [7:0] weight_1;
    begin
      bank_weight = (banks[0] ? {1'b0, weight_0} : 9'd0) + (banks[1] ? {1'b0, weight_1} : 9'd0);
    end
  endfunction

  // Types present in each group, as a constant table. A call of
  // cmb_group_has_type on the loop indices below left latches on the
  // function's variables in synthesis, so the compare reads the table.
  function [4*CMB_TYPES-1:0] type_table;
    input integer unused;
    integer group;
    integer mem_type;
    begin
      type_table = {4 * CMB_TYPES{1'b0}};
      for (group = 0; group < 4; group = group + 1) begin
        for (mem_type = 0; mem_type < CMB_TYPES; mem_type = mem_type + 1) begin
          type_table[group*CMB_TYPES+mem_type] = cmb_group_has_type(group, mem_type) != 0;
        end
      end
    end
  endfunction

  localparam [4*CMB_TYPES-1:0] GROUP_TYPES = type_table(0);

  // Demand stage 1
  integer group_index;
  integer type_index;
  integer collar_index;
  integer group_store;
  integer type_store;
  integer group_demand;
  integer type_demand;
  reg [SUM_W-1:0] type_sum_next[0:3][0:CMB_TYPES-1];
  reg [7:0] max_weight_next[0:3];
  reg [7:0] collar_weight;
  reg [7:0] max_tree[0:2*CMB_COLLARS_MAX-2];
  integer node;

  always @(*) begin
    for (group_index = 0; group_index < 4; group_index = group_index + 1) begin
      for (type_index = 0; type_index < CMB_TYPES; type_index = type_index + 1) begin
        type_sum_next[group_index][type_index] = {SUM_W{1'b0}};
      end
      for (node = 0; node < 2 * CMB_COLLARS_MAX - 1; node = node + 1) begin
        max_tree[node] = 8'd0;
      end
      for (collar_index = 0; collar_index < CMB_COLLARS_MAX; collar_index = collar_index + 1) begin
        if (collar_index < cmb_group_collars(group_index)) begin
          collar_weight = collar_enable_reg[cmb_inst_position(group_index, collar_index)]
              ? weight_reg[cmb_inst_weight(cmb_inst_position(group_index, collar_index))] : 8'd0;
          for (type_index = 0; type_index < CMB_TYPES; type_index = type_index + 1) begin
            if (cmb_collar_type(group_index, collar_index) == type_index) begin
              type_sum_next[group_index][type_index] = type_sum_next[group_index][type_index]
                  + {{(SUM_W - 8) {1'b0}}, collar_weight};
            end
          end
          max_tree[collar_index] = collar_weight;
        end
      end

      // Largest weight as a tree of pairwise maxima, four compares deep for
      // 16 collars and five for 18. Node j of the tree sits above the leaves
      // and takes nodes 2j and 2j + 1.
      for (node = 0; node < CMB_COLLARS_MAX - 1; node = node + 1) begin
        if (node + 1 < cmb_group_collars(group_index)) begin
          max_tree[cmb_group_collars(group_index)+node] = (max_tree[2*node] > max_tree[2*node+1])
              ? max_tree[2*node] : max_tree[2*node+1];
        end
      end
      max_weight_next[group_index] = max_tree[2*cmb_group_collars(group_index)-2];
    end
  end

  // A bank held at the start counts as enabled, so its weight is in the
  // flash demand
  wire [1:0] flash_banks = bank_enable_reg | test_seen_reg;
  wire [7:0] flash_weight_0 = flash_banks[0] ? weight_reg[FLASH_WEIGHT] : 8'd0;
  wire [7:0] flash_weight_1 = flash_banks[1] ? weight_reg[FLASH_WEIGHT+1] : 8'd0;

  always @(posedge clk) begin
    for (group_store = 0; group_store < 4; group_store = group_store + 1) begin
      max_weight_reg[group_store] <= max_weight_next[group_store];
      for (type_store = 0; type_store < CMB_TYPES; type_store = type_store + 1) begin
        type_sum_reg[group_store][type_store] <= type_sum_next[group_store][type_store];
      end
    end
    flash_sum_reg <= {{(SUM_W - 8) {1'b0}}, flash_weight_0} + {{(SUM_W - 8) {1'b0}}, flash_weight_1};
    flash_max_reg <= (flash_weight_0 > flash_weight_1) ? flash_weight_0 : flash_weight_1;
    flash_held_reg <= |test_seen_reg;
  end

  // Demand stage 2
  reg [DEMAND_W-1:0] demand_next[0:CONTROLLERS-1];
  reg [CONTROLLERS-1:0] over_budget;
  always @(*) begin
    for (group_demand = 0; group_demand < 4; group_demand = group_demand + 1) begin
      demand_next[group_demand] = {DEMAND_W{1'b0}};
      if (sequential_reg[group_demand]) begin
        demand_next[group_demand] = {8'd0, max_weight_reg[group_demand]};
      end else begin
        for (type_demand = 0; type_demand < CMB_TYPES; type_demand = type_demand + 1) begin
          if (GROUP_TYPES[group_demand*CMB_TYPES+type_demand]
              && {4'd0, type_sum_reg[group_demand][type_demand]} > demand_next[group_demand]) begin
            demand_next[group_demand] = {4'd0, type_sum_reg[group_demand][type_demand]};
          end
        end
      end
    end
    demand_next[FLASH] = (flash_parallel_reg || flash_held_reg) ? {4'd0, flash_sum_reg} : {8'd0, flash_max_reg};
    for (group_demand = 0; group_demand < CONTROLLERS; group_demand = group_demand + 1) begin
      over_budget[group_demand] = demand_next[group_demand] > budget_reg;
    end
  end

  // Held flash banks. The headroom holds the weight of the charged banks
  // beside the running demand. A charged bank whose fl_test we saw low is
  // released, and the end of the flash controller charges the banks still
  // high. The flash controller's own fit and launch leave the charged banks
  // out, because its demand covers them.
  wire [7:0] bank_weight_0 = weight_reg[FLASH_WEIGHT];
  wire [7:0] bank_weight_1 = weight_reg[FLASH_WEIGHT+1];
  wire [8:0] held_weight = bank_weight(test_seen_reg, bank_weight_0, bank_weight_1);
  wire [8:0] release_weight = bank_weight(charged_reg & ~test_seen_reg, bank_weight_0, bank_weight_1);
  wire [1:0] charged_kept = (state_reg == STATE_DEMAND) ? test_seen_reg : charged_reg & test_seen_reg;
  wire [DEMAND_W:0] flash_demand = (state_reg != STATE_DEMAND) ? {1'b0, demand_reg[FLASH]}
      : request_reg[FLASH] ? {1'b0, demand_next[FLASH]} : {(DEMAND_W + 1) {1'b0}};

  always @(posedge clk) begin
    flash_fit_reg    <= flash_demand - {8'd0, bank_weight(charged_kept, bank_weight_0, bank_weight_1)};
    flash_cost_reg   <= flash_demand - {8'd0, bank_weight(charged_kept & flash_test, bank_weight_0, bank_weight_1)};
    flash_return_reg <= flash_demand - {8'd0, bank_weight(flash_test, bank_weight_0, bank_weight_1)};
  end

  // Launch choice. Over-budget controllers never become pending, so only
  // the headroom is compared here. In series mode the headroom is the whole
  // budget less the charged banks, and the fit check there also keeps the
  // headroom proof local.
  integer controller;
  integer controller_run;
  reg [CONTROLLERS-1:0] fits;
  reg [CONTROLLERS-1:0] launch;
  reg [DEMAND_W:0] launch_demand;
  reg [DEMAND_W:0] credit;
  wire [CONTROLLERS-1:0] finish = done_reg & running_reg;

  // A launched controller leaves pending_reg in the cycle after its start
  // pulse, and the pulse masks it until then. We clear by the registered
  // pulse because a clear by launch is gated by pending_reg itself, the
  // shape that left the running flags unknown in a gate-level run from X.
  wire [CONTROLLERS-1:0] pending = pending_reg & ~ctrl_start;

  always @(*) begin
    for (controller = 0; controller < CONTROLLERS; controller = controller + 1) begin
      if (controller == FLASH) begin
        fits[controller] = pending[controller] && (flash_fit_reg <= headroom_reg);
      end else begin
        fits[controller] = pending[controller] && ({1'b0, demand_reg[controller]} <= headroom_reg);
      end
    end

    launch = {CONTROLLERS{1'b0}};
    if (state_reg == STATE_RUN) begin
      if (parallel_reg) begin
        launch = fits & ~(fits - 1'b1);
      end else if (running_reg == {CONTROLLERS{1'b0}}) begin
        launch = pending & ~(pending - 1'b1) & fits;
      end
    end

    // Everything credited comes from flops, so the late launch demand is
    // the only slow operand of the headroom adder
    launch_demand = {(DEMAND_W + 1) {1'b0}};
    credit = {8'd0, release_weight};
    for (controller = 0; controller < CONTROLLERS; controller = controller + 1) begin
      if (controller == FLASH) begin
        if (launch[controller]) launch_demand = launch_demand | flash_cost_reg;
        if (finish[controller]) credit = credit + flash_return_reg;
      end else begin
        if (launch[controller]) launch_demand = launch_demand | {1'b0, demand_reg[controller]};
        if (finish[controller]) credit = credit + {1'b0, demand_reg[controller]};
      end
    end
  end

  // Register access decode
  wire        access = s_reg_valid;
  wire        is_weight = (s_reg_addr >= REG_WEIGHT_FIRST) && (s_reg_addr < REG_WEIGHT_END);
  wire        is_demand = (s_reg_addr >= REG_DEMAND_FIRST) && (s_reg_addr < REG_DEMAND_END);
  wire [ 4:0] weight_word = s_reg_addr[6:2];
  wire [ 2:0] demand_index = s_reg_addr[4:2];
  wire        ctrl_write = access && s_reg_write && (s_reg_addr == REG_SCHED_CTRL);
  wire        start_bit = s_reg_wdata[CTRL_START];
  wire        abort_bit = s_reg_wdata[CTRL_ABORT];
  wire        ctrl_write_ok = busy ? (abort_bit && !start_bit)
      : !(start_bit && abort_bit) && !(start_bit && repair_busy);
  wire        start_request = ctrl_write && ctrl_write_ok && !busy && start_bit;
  wire        abort_request = ctrl_write && ctrl_write_ok && busy && abort_bit;

  // Writes that would take the budget below the held banks
  wire        budget_below_held = s_reg_wdata[15:0] < {7'd0, held_weight};
  wire        held_weight_change = ({27'd0, weight_word} == FLASH_WEIGHT / 4)
      && ((test_seen_reg[0] && s_reg_wdata[7:0] != bank_weight_0)
          || (test_seen_reg[1] && s_reg_wdata[15:8] != bank_weight_1));

  wire [31:0] status_word = {
    3'b000,
    status_ctrl_error_reg,
    3'b000,
    status_ctrl_fail_reg,
    3'b000,
    status_ctrl_done_reg,
    2'b00,
    repair_loaded,
    repair_busy,
    |status_ctrl_error_reg,
    (|status_ctrl_fail_reg) | (|status_ctrl_error_reg),
    status_done_reg,
    busy
  };
  assign summary_status = status_word;

  // Weight words, read by word index so that each byte lane is a 17-way
  // mux rather than an indexed read with an adder in front of it
  reg  [31:0] weight_word_value [0:WEIGHT_WORDS-1];
  integer     word_index;
  integer     read_word;
  integer     byte_index;
  integer     byte_write;

  always @(*) begin
    for (word_index = 0; word_index < WEIGHT_WORDS; word_index = word_index + 1) begin
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        if (4 * word_index + byte_index < WEIGHTS) begin
          weight_word_value[word_index][8*byte_index+:8] = weight_reg[4*word_index+byte_index];
        end else begin
          weight_word_value[word_index][8*byte_index+:8] = 8'd0;
        end
      end
    end
  end

  reg        access_error;
  reg [31:0] access_rdata;

  always @(*) begin
    access_error = 1'b0;
    access_rdata = 32'd0;
    if (s_reg_addr[1:0] != 2'b00) begin
      access_error = 1'b1;
    end else if (is_weight) begin
      for (read_word = 0; read_word < WEIGHT_WORDS; read_word = read_word + 1) begin
        if ({27'd0, weight_word} == read_word) access_rdata = weight_word_value[read_word];
      end
      access_error = s_reg_write && (busy || held_weight_change);
    end else if (is_demand) begin
      access_rdata = {16'd0, demand_reg[demand_index]};
      access_error = s_reg_write;
    end else begin
      case (s_reg_addr)
        REG_ID: begin
          access_rdata = ID_VALUE;
          access_error = s_reg_write;
        end
        REG_SCHED_CTRL: begin
          access_rdata = {19'd0, request_reg, 5'd0, parallel_reg, 2'b00};
          access_error = s_reg_write && !ctrl_write_ok;
        end
        REG_SCHED_STATUS: begin
          access_rdata = status_word;
          access_error = s_reg_write;
        end
        REG_BUDGET: begin
          access_rdata = {16'd0, budget_reg};
          access_error = s_reg_write && (busy || budget_below_held);
        end
        REG_IRQ_STATUS: access_rdata = {31'd0, irq_status_reg};
        REG_IRQ_ENABLE: access_rdata = {31'd0, irq_enable_reg};
        default: access_error = 1'b1;
      endcase
    end
  end

  wire write_ok = access && s_reg_write && !access_error;

  // Register port answer
  always @(posedge clk) begin
    if (!rst_n) begin
      s_reg_done  <= 1'b0;
      s_reg_error <= 1'b0;
      s_reg_rdata <= 32'd0;
    end else begin
      s_reg_done  <= access;
      s_reg_error <= access && access_error;
      s_reg_rdata <= (access && !s_reg_write && !access_error) ? access_rdata : 32'd0;
    end
  end

  // Configuration registers
  always @(posedge clk) begin
    if (!rst_n) begin
      parallel_reg   <= 1'b0;
      request_reg    <= {CONTROLLERS{1'b1}};
      budget_reg     <= 16'hFFFF;
      irq_enable_reg <= 1'b0;
      for (byte_write = 0; byte_write < WEIGHTS; byte_write = byte_write + 1) begin
        weight_reg[byte_write] <= 8'd1;
      end
    end else if (write_ok) begin
      if (s_reg_addr == REG_SCHED_CTRL && !busy) begin
        parallel_reg <= s_reg_wdata[CTRL_PARALLEL];
        request_reg  <= s_reg_wdata[CTRL_MASK_LSB+:CONTROLLERS];
      end
      if (s_reg_addr == REG_BUDGET) budget_reg <= s_reg_wdata[15:0];
      if (s_reg_addr == REG_IRQ_ENABLE) irq_enable_reg <= s_reg_wdata[0];
      if (is_weight) begin
        for (byte_write = 0; byte_write < WEIGHTS; byte_write = byte_write + 1) begin
          if ({27'd0, weight_word} == byte_write / 4) begin
            weight_reg[byte_write] <= s_reg_wdata[8*(byte_write%4)+:8];
          end
        end
      end
    end
  end

  // Controller ends. A controller's demand stays held through the cycle
  // after its done, which keeps the done input off the headroom adder.
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg  <= {CONTROLLERS{1'b0}};
      fail_reg  <= {CONTROLLERS{1'b0}};
      error_reg <= {CONTROLLERS{1'b0}};
    end else begin
      done_reg  <= ctrl_done;
      fail_reg  <= ctrl_fail;
      error_reg <= ctrl_error;
    end
  end

  // Run control
  wire run_over = (state_reg == STATE_RUN)
      && (pending == {CONTROLLERS{1'b0}})
      && ((running_reg & ~done_reg) == {CONTROLLERS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg             <= STATE_IDLE;
      pending_reg           <= {CONTROLLERS{1'b0}};
      running_reg           <= {CONTROLLERS{1'b0}};
      headroom_reg          <= {(DEMAND_W + 1) {1'b0}};
      charged_reg           <= 2'b00;
      run_done_reg          <= {CONTROLLERS{1'b0}};
      run_fail_reg          <= {CONTROLLERS{1'b0}};
      run_error_reg         <= {CONTROLLERS{1'b0}};
      status_done_reg       <= 1'b0;
      status_ctrl_done_reg  <= {CONTROLLERS{1'b0}};
      status_ctrl_fail_reg  <= {CONTROLLERS{1'b0}};
      status_ctrl_error_reg <= {CONTROLLERS{1'b0}};
      irq_status_reg        <= 1'b0;
      ctrl_start            <= {CONTROLLERS{1'b0}};
      ctrl_abort            <= {CONTROLLERS{1'b0}};
      for (controller_run = 0; controller_run < CONTROLLERS; controller_run = controller_run + 1) begin
        demand_reg[controller_run] <= {DEMAND_W{1'b0}};
      end
    end else begin
      ctrl_start <= {CONTROLLERS{1'b0}};
      ctrl_abort <= {CONTROLLERS{1'b0}};

      if (write_ok && s_reg_addr == REG_IRQ_STATUS && s_reg_wdata[0]) begin
        irq_status_reg <= 1'b0;
      end

      case (state_reg)
        STATE_IDLE: begin
          if (start_request) begin
            state_reg             <= STATE_SUM;
            status_done_reg       <= 1'b0;
            status_ctrl_done_reg  <= {CONTROLLERS{1'b0}};
            status_ctrl_fail_reg  <= {CONTROLLERS{1'b0}};
            status_ctrl_error_reg <= {CONTROLLERS{1'b0}};
            run_done_reg          <= {CONTROLLERS{1'b0}};
            run_fail_reg          <= {CONTROLLERS{1'b0}};
            run_error_reg         <= {CONTROLLERS{1'b0}};
          end
        end

        STATE_SUM: begin
          state_reg <= STATE_DEMAND;
        end

        // Demands are registered and over-budget requests rejected. An
        // abort here rejects every request.
        STATE_DEMAND: begin
          for (controller_run = 0; controller_run < CONTROLLERS; controller_run = controller_run + 1) begin
            demand_reg[controller_run] <= request_reg[controller_run]
                ? demand_next[controller_run] : {DEMAND_W{1'b0}};
          end
          running_reg  <= {CONTROLLERS{1'b0}};
          headroom_reg <= {1'b0, budget_reg} - {8'd0, held_weight};
          charged_reg  <= test_seen_reg;
          state_reg    <= STATE_RUN;
          if (abort_request) begin
            pending_reg   <= {CONTROLLERS{1'b0}};
            run_error_reg <= request_reg;
          end else begin
            pending_reg   <= request_reg & ~over_budget;
            run_error_reg <= request_reg & over_budget;
          end
        end

        default: begin
          run_done_reg <= run_done_reg | finish;
          run_fail_reg <= run_fail_reg | (finish & fail_reg);

          // Cleared by done_reg rather than finish, so the clear is not
          // gated by running_reg itself, which a gate-level run from X may
          // never resolve. A done only comes from a running controller, so
          // the two clears agree.
          running_reg  <= (running_reg | launch) & ~done_reg;

          if (launch[FLASH] && !abort_request) charged_reg <= 2'b00;
          else if (finish[FLASH]) charged_reg <= test_seen_reg;
          else charged_reg <= charged_reg & test_seen_reg;

          // An abort launches nothing in its cycle, so no start meets it.
          // A controller whose done is in or just before this cycle has
          // ended and is left alone.
          if (abort_request) begin
            ctrl_abort    <= running_reg & ~done_reg & ~ctrl_done;
            pending_reg   <= {CONTROLLERS{1'b0}};
            running_reg   <= running_reg & ~done_reg;
            headroom_reg  <= headroom_reg + credit;
            run_error_reg <= run_error_reg | pending | (finish & error_reg);
          end else begin
            ctrl_start    <= launch;
            pending_reg   <= pending_reg & ~ctrl_start;
            headroom_reg  <= headroom_reg + credit - launch_demand;
            run_error_reg <= run_error_reg | (finish & error_reg);
          end

          if (run_over && !abort_request) begin
            state_reg             <= STATE_IDLE;
            status_done_reg       <= 1'b1;
            status_ctrl_done_reg  <= run_done_reg | finish;
            status_ctrl_fail_reg  <= run_fail_reg | (finish & fail_reg);
            status_ctrl_error_reg <= run_error_reg | (finish & error_reg);
            irq_status_reg        <= 1'b1;
          end
        end
      endcase
    end
  end

  assign bist_busy = busy;
  assign bist_done = status_done_reg;
  assign bist_fail = (|status_ctrl_fail_reg) | (|status_ctrl_error_reg);
  assign irq = irq_status_reg && irq_enable_reg;

endmodule
