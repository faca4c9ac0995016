// Flash engine for one bank. It walks the step program with its own step
// pointer, loop counters and timers, and decides in each cycle what its bank
// port does two cycles later (one stage here, one in the collar). Busy is
// ignored for four cycles after a command or a pulse edge, because it reaches
// us late, and every later busy wait is bounded by the busy timeout. A PROGRAM
// step with blank check reads each word against all ones before its PROGRAM.
module cmb_flash_engine (
    input wire clk,
    input wire rst_n,

    // Run control
    input wire clear,
    input wire start,
    input wire withdraw,
    input wire abort_request,

    // Configuration and program
    input wire [ 23:0] prog_pulse,
    input wire [ 23:0] erase_pulse,
    input wire [ 23:0] read_wait,
    input wire [ 23:0] pause,
    input wire [ 23:0] busy_timeout,
    input wire [  7:0] prog_limit,
    input wire [  7:0] erase_limit,
    input wire [ 63:0] user_word,
    input wire [ 31:0] range0,
    input wire [ 31:0] range1,
    input wire [511:0] steps,

    // Collar side
    output reg         test_reg,
    output reg         cmd_valid_reg,
    output reg  [ 2:0] cmd_reg,
    output reg  [15:0] addr_reg,
    output reg  [63:0] wdata_reg,
    output reg         pulse_reg,
    input  wire [63:0] bank_rdata,
    input  wire        bank_busy,

    // Events
    output reg         fail_valid,
    output reg  [ 1:0] fail_kind,
    output wire [15:0] fail_addr,
    output wire [63:0] fail_bits,
    output wire [63:0] fail_rdata,
    output wire [ 3:0] fail_step,
    output reg         prog_pulse_event,
    output reg         erase_pulse_event,
    output reg         endurance_event,
    output reg         timeout_event,
    output reg         release_event,
    output wire        running,
    output wire        resumed,
    output wire [ 3:0] current_step
);

  // States
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_BLIND = 3'd1;
  localparam [2:0] STATE_CHECK = 3'd2;
  localparam [2:0] STATE_PULSE = 3'd3;
  localparam [2:0] STATE_READ = 3'd4;
  localparam [2:0] STATE_ENTER = 3'd5;
  localparam [2:0] STATE_HOLD = 3'd6;
  localparam [2:0] STATE_STUCK = 3'd7;

  // What a busy wait leads to
  localparam [1:0] AFTER_START = 2'd0;
  localparam [1:0] AFTER_COMMAND = 2'd1;
  localparam [1:0] AFTER_PULSE = 2'd2;

  // Step ops and patterns
  localparam [2:0] OP_END = 3'd0;
  localparam [2:0] OP_ERASE = 3'd1;
  localparam [2:0] OP_PROGRAM = 3'd2;
  localparam [2:0] OP_READ = 3'd3;
  localparam [2:0] OP_PAUSE = 3'd4;
  localparam [2:0] OP_LOOP = 3'd5;
  localparam [2:0] PATTERN_ONES = 3'd0;
  localparam [2:0] PATTERN_ZEROS = 3'd1;
  localparam [2:0] PATTERN_CHECKER = 3'd2;
  localparam [2:0] PATTERN_INVERSE = 3'd3;

  // Bank commands
  localparam [2:0] CMD_READ = 3'd0;
  localparam [2:0] CMD_PROGRAM = 3'd1;
  localparam [2:0] CMD_ERASE = 3'd2;

  // Fail kinds
  localparam [1:0] KIND_READ = 2'd0;
  localparam [1:0] KIND_PROGRAM = 2'd1;
  localparam [1:0] KIND_ERASE = 2'd2;
  localparam [1:0] KIND_BLANK = 2'd3;

  // Timer loads. A load of L at a decision cycle D reaches zero at D + 1 + L.
  localparam integer TIMER_W = 25;
  localparam [TIMER_W-1:0] BLIND_EDGE = 25'd3;
  localparam [TIMER_W-1:0] BLIND_START = 25'd1;

  localparam [63:0] ONES = {64{1'b1}};
  localparam [63:0] CHECKER = {32{2'b01}};

  reg  [        2:0] state_reg;
  reg  [        1:0] after_reg;
  reg  [TIMER_W-1:0] timer_reg;
  reg  [        4:0] step_reg;
  reg  [        4:0] hold_next_reg;
  reg  [       15:0] word_reg;
  reg  [        7:0] pulses_reg;
  reg                aborting_reg;
  reg                erased_reg;
  reg                blank_reg;
  reg                resumed_reg;
  reg  [       15:0] jumps_reg        [0:15];

  reg  [        2:0] state_next;
  reg  [        1:0] after_next;
  reg  [TIMER_W-1:0] timer_next;
  reg  [        4:0] step_next;
  reg  [        4:0] hold_next;
  reg  [       15:0] word_next;
  reg  [        7:0] pulses_next;
  reg                aborting_next;
  reg                erased_next;
  reg                blank_next;
  reg                test_next;
  reg                cmd_valid_next;
  reg  [        2:0] cmd_next;
  reg  [       15:0] addr_next;
  reg  [       63:0] wdata_next;
  reg                pulse_next;
  reg                jump_clear;
  reg                jump_count;
  reg                step_finish;

  // Current step
  wire [        3:0] step_index = step_reg[3:0];
  wire [        9:0] step_low = steps[32*step_index+:10];
  wire [       19:0] step_high = steps[32*step_index+12+:20];
  wire               past_end = step_reg[4];
  wire [        2:0] op = past_end ? OP_END : step_low[2:0];
  wire [        2:0] pattern = step_low[5:3];
  wire [       31:0] step_range = step_low[6] ? range1 : range0;
  wire               down = step_low[7];
  wire               verify = step_low[8];
  wire               blank_check = step_low[9];
  wire [        3:0] target = step_high[3:0];
  wire [       15:0] loop_count = step_high[19:4];

  // Range walk
  wire [       15:0] range_first = step_range[15:0];
  wire [       15:0] range_last = step_range[31:16];
  wire [       15:0] start_word = down ? range_last : range_first;
  wire [       15:0] end_word = down ? range_first : range_last;
  wire [        6:0] start_sector = start_word[15:9];
  wire [        6:0] end_sector = end_word[15:9];
  wire [        6:0] sector = word_reg[15:9];
  wire [        6:0] next_sector = down ? sector - 7'd1 : sector + 7'd1;
  wire [       15:0] next_word = down ? word_reg - 16'd1 : word_reg + 16'd1;
  wire               last_word = word_reg == end_word;
  wire               last_sector = sector == end_sector;
  wire               last_in_sector = word_reg[8:0] == 9'h1FF;
  wire               erase_step = op == OP_ERASE;
  wire               more = erase_step ? !last_sector : !last_word;

  // Pattern words
  function [63:0] pattern_word;
    input [2:0] code;
    input odd;
    input [63:0] user;
    begin
      case (code)
        PATTERN_ONES: pattern_word = ONES;
        PATTERN_ZEROS: pattern_word = 64'd0;
        PATTERN_CHECKER: pattern_word = odd ? ~CHECKER : CHECKER;
        PATTERN_INVERSE: pattern_word = odd ? CHECKER : ~CHECKER;
        default: pattern_word = user;
      endcase
    end
  endfunction

  wire [63:0] word_pattern = pattern_word(pattern, word_reg[0], user_word);
  wire [63:0] next_pattern = pattern_word(pattern, next_word[0], user_word);
  wire [63:0] start_pattern = pattern_word(pattern, start_word[0], user_word);

  // Compare
  wire [63:0] expected = (erase_step || blank_reg) ? ONES : word_pattern;
  wire [63:0] difference = bank_rdata ^ expected;
  wire        mismatch = |difference;
  wire        read_limit = erase_step ? pulses_reg >= erase_limit : pulses_reg >= prog_limit;

  // Timer loads
  wire [TIMER_W-1:0] timeout_load = {1'b0, busy_timeout - 24'd1};
  wire [TIMER_W-1:0] read_load = {1'b0, read_wait} + 25'd2;
  wire [TIMER_W-1:0] pulse_load = {1'b0, (erase_step ? erase_pulse : prog_pulse) - 24'd1};
  wire               timer_zero = timer_reg == {TIMER_W{1'b0}};
  wire               stop = abort_request || aborting_reg;

  // Loop decision
  wire               loop_done = jumps_reg[step_index] == loop_count;

  always @(*) begin
    state_next        = state_reg;
    after_next        = after_reg;
    timer_next        = timer_reg - {{(TIMER_W - 1) {1'b0}}, 1'b1};
    step_next         = step_reg;
    hold_next         = hold_next_reg;
    word_next         = word_reg;
    pulses_next       = pulses_reg;
    aborting_next     = aborting_reg || (abort_request && running);
    erased_next       = erased_reg;
    blank_next        = blank_reg;
    test_next         = test_reg;
    cmd_valid_next    = 1'b0;
    cmd_next          = cmd_reg;
    addr_next         = addr_reg;
    wdata_next        = wdata_reg;
    pulse_next        = 1'b0;
    jump_clear        = 1'b0;
    jump_count        = 1'b0;
    step_finish       = 1'b0;
    fail_valid        = 1'b0;
    fail_kind         = KIND_READ;
    prog_pulse_event  = 1'b0;
    erase_pulse_event = 1'b0;
    endurance_event   = 1'b0;
    timeout_event     = 1'b0;
    release_event     = 1'b0;

    case (state_reg)
      STATE_BLIND: begin
        if (timer_zero) begin
          state_next = STATE_CHECK;
          timer_next = timeout_load;
        end
      end

      STATE_CHECK: begin
        if (bank_busy) begin
          if (timer_zero) begin
            state_next    = STATE_STUCK;
            timeout_event = 1'b1;
          end
        end else if (stop) begin
          state_next    = STATE_IDLE;
          test_next     = 1'b0;
          release_event = 1'b1;
        end else begin
          case (after_reg)
            AFTER_COMMAND: begin
              state_next  = STATE_PULSE;
              pulse_next  = 1'b1;
              timer_next  = pulse_load;
              pulses_next = pulses_reg + 8'd1;
              if (erase_step) erase_pulse_event = 1'b1;
              else prog_pulse_event = 1'b1;
            end
            AFTER_PULSE: begin
              if (verify) begin
                state_next     = STATE_READ;
                timer_next     = read_load;
                cmd_valid_next = 1'b1;
                cmd_next       = CMD_READ;
                addr_next      = word_reg;
              end else if (more) begin
                state_next     = STATE_BLIND;
                after_next     = AFTER_COMMAND;
                timer_next     = BLIND_EDGE;
                cmd_valid_next = 1'b1;
                pulses_next    = 8'd0;
                if (erase_step) begin
                  cmd_next  = CMD_ERASE;
                  addr_next = {next_sector, 9'd0};
                  word_next = {next_sector, 9'd0};
                end else if (blank_check) begin
                  state_next = STATE_READ;
                  timer_next = read_load;
                  blank_next = 1'b1;
                  cmd_next   = CMD_READ;
                  addr_next  = next_word;
                  word_next  = next_word;
                end else begin
                  cmd_next   = CMD_PROGRAM;
                  addr_next  = next_word;
                  wdata_next = next_pattern;
                  word_next  = next_word;
                end
              end else begin
                state_next  = STATE_ENTER;
                step_next   = step_reg + 5'd1;
                step_finish = 1'b1;
              end
            end
            default: begin
              state_next = STATE_ENTER;
              step_next  = 5'd0;
            end
          endcase
        end
      end

      // The pulse falls early on an abort, and the busy wait still follows
      STATE_PULSE: begin
        if (timer_zero || stop) begin
          state_next = STATE_BLIND;
          after_next = AFTER_PULSE;
          timer_next = BLIND_EDGE;
        end else begin
          pulse_next = 1'b1;
        end
      end

      // A read still waiting for its data is dropped on an abort
      STATE_READ: begin
        if (timer_zero || stop) blank_next = 1'b0;

        if (timer_zero) begin
          if (blank_reg) begin
            fail_valid = mismatch;
            fail_kind  = KIND_BLANK;
          end else if (op == OP_READ) begin
            fail_valid = mismatch;
            fail_kind  = KIND_READ;
          end else if (!mismatch || read_limit) begin
            fail_valid = mismatch;
            fail_kind  = erase_step ? KIND_ERASE : KIND_PROGRAM;
          end
        end

        if (stop) begin
          state_next    = STATE_IDLE;
          test_next     = 1'b0;
          release_event = 1'b1;
        end else if (timer_zero) begin
          state_next     = STATE_READ;
          timer_next     = read_load;
          cmd_valid_next = 1'b1;
          if (blank_reg) begin
            state_next = STATE_BLIND;
            after_next = AFTER_COMMAND;
            timer_next = BLIND_EDGE;
            cmd_next   = CMD_PROGRAM;
            addr_next  = word_reg;
            wdata_next = word_pattern;
          end else if (op == OP_READ) begin
            cmd_next = CMD_READ;
            if (more) begin
              addr_next = next_word;
              word_next = next_word;
            end
          end else if (mismatch && !read_limit) begin
            state_next = STATE_BLIND;
            after_next = AFTER_COMMAND;
            timer_next = BLIND_EDGE;
            if (erase_step) begin
              cmd_next  = CMD_ERASE;
              addr_next = {sector, 9'd0};
            end else begin
              cmd_next   = CMD_PROGRAM;
              addr_next  = word_reg;
              wdata_next = word_pattern;
            end
          end else if (erase_step) begin
            if (!last_in_sector) begin
              cmd_next  = CMD_READ;
              addr_next = word_reg + 16'd1;
              word_next = word_reg + 16'd1;
            end else if (more) begin
              state_next  = STATE_BLIND;
              after_next  = AFTER_COMMAND;
              timer_next  = BLIND_EDGE;
              cmd_next    = CMD_ERASE;
              addr_next   = {next_sector, 9'd0};
              word_next   = {next_sector, 9'd0};
              pulses_next = 8'd0;
            end
          end else if (more && blank_check) begin
            timer_next  = read_load;
            blank_next  = 1'b1;
            cmd_next    = CMD_READ;
            addr_next   = next_word;
            word_next   = next_word;
            pulses_next = 8'd0;
          end else if (more) begin
            state_next  = STATE_BLIND;
            after_next  = AFTER_COMMAND;
            timer_next  = BLIND_EDGE;
            cmd_next    = CMD_PROGRAM;
            addr_next   = next_word;
            wdata_next  = next_pattern;
            word_next   = next_word;
            pulses_next = 8'd0;
          end

          // Step done
          if (!blank_reg && !more && (op == OP_READ || !mismatch || read_limit)
              && (!erase_step || last_in_sector)) begin
            state_next     = STATE_ENTER;
            step_next      = step_reg + 5'd1;
            cmd_valid_next = 1'b0;
            step_finish    = 1'b1;
          end
        end
      end

      STATE_ENTER: begin
        if (stop) begin
          state_next    = STATE_IDLE;
          test_next     = 1'b0;
          release_event = 1'b1;
        end else begin
          case (op)
            OP_ERASE: begin
              state_next     = STATE_BLIND;
              after_next     = AFTER_COMMAND;
              timer_next     = BLIND_EDGE;
              cmd_valid_next = 1'b1;
              cmd_next       = CMD_ERASE;
              addr_next      = {start_sector, 9'd0};
              word_next      = {start_sector, 9'd0};
              pulses_next    = 8'd0;
            end
            OP_PROGRAM: begin
              state_next     = STATE_BLIND;
              after_next     = AFTER_COMMAND;
              timer_next     = BLIND_EDGE;
              cmd_valid_next = 1'b1;
              cmd_next       = CMD_PROGRAM;
              addr_next      = start_word;
              wdata_next     = start_pattern;
              word_next      = start_word;
              pulses_next    = 8'd0;
              if (blank_check) begin
                state_next = STATE_READ;
                timer_next = read_load;
                blank_next = 1'b1;
                cmd_next   = CMD_READ;
              end
            end
            OP_READ: begin
              state_next     = STATE_READ;
              timer_next     = read_load;
              cmd_valid_next = 1'b1;
              cmd_next       = CMD_READ;
              addr_next      = start_word;
              word_next      = start_word;
            end
            OP_PAUSE: begin
              state_next = STATE_HOLD;
              timer_next = {1'b0, pause};
              hold_next  = step_reg + 5'd1;
            end
            OP_LOOP: begin
              state_next = STATE_HOLD;
              timer_next = {TIMER_W{1'b0}};
              if (loop_done) begin
                hold_next  = step_reg + 5'd1;
                jump_clear = 1'b1;
              end else begin
                hold_next  = {1'b0, target};
                jump_count = 1'b1;
              end
            end
            default: begin
              state_next    = STATE_IDLE;
              test_next     = 1'b0;
              release_event = 1'b1;
            end
          endcase
        end
      end

      STATE_HOLD: begin
        if (stop) begin
          state_next    = STATE_IDLE;
          test_next     = 1'b0;
          release_event = 1'b1;
        end else if (timer_zero) begin
          state_next = STATE_ENTER;
          step_next  = hold_next_reg;
        end
      end

      // Timed out: drive nothing until busy is seen low
      STATE_STUCK: begin
        if (!bank_busy) begin
          state_next    = STATE_IDLE;
          test_next     = 1'b0;
          release_event = 1'b1;
        end
      end

      default: ;
    endcase

    // Endurance: a completed PROGRAM step after a completed ERASE step
    if (step_finish) begin
      if (erase_step) begin
        erased_next = 1'b1;
      end else if (op == OP_PROGRAM && erased_reg) begin
        erased_next     = 1'b0;
        endurance_event = 1'b1;
      end
    end

    // Every run start shows step 0, also on a bank that is not started
    if (clear) step_next = 5'd0;

    // A new segment, also for a bank still held after a timeout
    if (start) begin
      state_next    = STATE_BLIND;
      after_next    = AFTER_START;
      timer_next    = BLIND_START;
      step_next     = 5'd0;
      aborting_next = 1'b0;
      erased_next   = 1'b0;
      test_next     = 1'b1;
      release_event = 1'b0;
    end

    // Start of the cycle before taken back. A bank that the start found
    // held after a timeout goes back to its hold, or lets go if busy has
    // fallen meanwhile, as it would have done without the start.
    if (withdraw) begin
      state_next    = (resumed_reg && bank_busy) ? STATE_STUCK : STATE_IDLE;
      test_next     = resumed_reg && bank_busy;
      release_event = resumed_reg && !bank_busy;
    end
  end

  // State
  integer jump_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= STATE_IDLE;
      after_reg     <= AFTER_START;
      timer_reg     <= {TIMER_W{1'b0}};
      step_reg      <= 5'd0;
      hold_next_reg <= 5'd0;
      word_reg      <= 16'd0;
      pulses_reg    <= 8'd0;
      aborting_reg  <= 1'b0;
      erased_reg    <= 1'b0;
      blank_reg     <= 1'b0;
      resumed_reg   <= 1'b0;
      test_reg      <= 1'b0;
      cmd_valid_reg <= 1'b0;
      cmd_reg       <= CMD_READ;
      addr_reg      <= 16'd0;
      wdata_reg     <= 64'd0;
      pulse_reg     <= 1'b0;
      for (jump_index = 0; jump_index < 16; jump_index = jump_index + 1) begin
        jumps_reg[jump_index] <= 16'd0;
      end
    end else begin
      state_reg     <= state_next;
      after_reg     <= after_next;
      timer_reg     <= timer_next;
      step_reg      <= step_next;
      hold_next_reg <= hold_next;
      word_reg      <= word_next;
      pulses_reg    <= pulses_next;
      aborting_reg  <= aborting_next;
      erased_reg    <= erased_next;
      blank_reg     <= blank_next;
      resumed_reg   <= start && state_reg == STATE_STUCK && bank_busy;
      test_reg      <= test_next;
      cmd_valid_reg <= cmd_valid_next;
      cmd_reg       <= cmd_next;
      addr_reg      <= addr_next;
      wdata_reg     <= wdata_next;
      pulse_reg     <= pulse_next;
      if (start) begin
        for (jump_index = 0; jump_index < 16; jump_index = jump_index + 1) begin
          jumps_reg[jump_index] <= 16'd0;
        end
      end else if (jump_clear) begin
        jumps_reg[step_index] <= 16'd0;
      end else if (jump_count) begin
        jumps_reg[step_index] <= jumps_reg[step_index] + 16'd1;
      end
    end
  end

  assign running      = state_reg != STATE_IDLE && state_reg != STATE_STUCK;
  assign resumed      = resumed_reg;
  assign current_step = past_end ? 4'd15 : step_index;
  assign fail_addr    = word_reg;
  assign fail_bits    = difference;
  assign fail_rdata   = bank_rdata;
  assign fail_step    = step_index;

endmodule
