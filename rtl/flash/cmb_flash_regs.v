// Flash window registers: configuration, step store, run status, counts and
// the failure log. Every access is answered one cycle after its request.
module cmb_flash_regs (
    input wire clk,
    input wire rst_n,

    // Register port
    input  wire        s_reg_valid,
    input  wire        s_reg_write,
    input  wire [11:0] s_reg_addr,
    input  wire [31:0] s_reg_wdata,
    output reg         s_reg_done,
    output reg         s_reg_error,
    output reg  [31:0] s_reg_rdata,
    input  wire        cfg_locked,

    // Configuration
    output wire [  1:0] bank_enable,
    output wire         series,
    output wire [ 23:0] prog_pulse,
    output wire [ 23:0] erase_pulse,
    output wire [ 23:0] read_wait,
    output wire [ 23:0] pause,
    output wire [ 23:0] busy_timeout,
    output wire [  7:0] prog_limit,
    output wire [  7:0] erase_limit,
    output wire [ 63:0] user_word,
    output wire [ 31:0] range0,
    output wire [ 31:0] range1,
    output wire [511:0] steps,
    output reg          config_error,

    // Run
    input wire       run_start,
    input wire       run_done,
    input wire [3:0] run_result,

    // Bank events, bank b at [b] or [w*b +: w]
    input wire [  1:0] fail_valid,
    input wire [  3:0] fail_kind,
    input wire [ 31:0] fail_addr,
    input wire [127:0] fail_bits,
    input wire [127:0] fail_rdata,
    input wire [  7:0] fail_step,
    input wire [  1:0] prog_pulse_event,
    input wire [  1:0] erase_pulse_event,
    input wire [  1:0] endurance_event,
    input wire [  1:0] timeout_event,
    input wire [  1:0] abort_event,
    input wire [  1:0] released,
    input wire [  7:0] current_step
);

  // Offsets
  localparam [11:0] FL_CTRL = 12'h000;
  localparam [11:0] FL_PROG_PULSE = 12'h004;
  localparam [11:0] FL_ERASE_PULSE = 12'h008;
  localparam [11:0] FL_READ_WAIT = 12'h00C;
  localparam [11:0] FL_PAUSE = 12'h010;
  localparam [11:0] FL_BUSY_TIMEOUT = 12'h014;
  localparam [11:0] FL_PULSE_LIMIT = 12'h018;
  localparam [11:0] FL_USER_LOW = 12'h01C;
  localparam [11:0] FL_USER_HIGH = 12'h020;
  localparam [11:0] FL_RANGE0 = 12'h024;
  localparam [11:0] FL_RANGE1 = 12'h028;
  localparam [11:0] FL_STATUS = 12'h080;
  localparam [11:0] FL_FAIL_COUNT = 12'h084;
  localparam [11:0] FL_CYCLE_LOW = 12'h088;
  localparam [11:0] FL_CYCLE_HIGH = 12'h08C;

  // Step fields
  localparam [2:0] OP_END = 3'd0;
  localparam [2:0] OP_ERASE = 3'd1;
  localparam [2:0] OP_PROGRAM = 3'd2;
  localparam [2:0] OP_READ = 3'd3;
  localparam [2:0] OP_LOOP = 3'd5;
  localparam [2:0] OP_FIRST_RESERVED = 3'd6;
  localparam [2:0] PATTERN_FIRST_RESERVED = 3'd5;
  localparam [31:0] STEP_MASK = 32'hFFFF_F3FF;

  // Result codes
  localparam [3:0] RESULT_IDLE = 4'd0;
  localparam [3:0] RESULT_RUNNING = 4'd1;

  localparam integer LOG_ENTRIES = 4;
  localparam [2:0] LOG_FULL = 3'd4;

  // Configuration
  reg  [ 2:0] ctrl_reg;
  reg  [23:0] prog_pulse_reg;
  reg  [23:0] erase_pulse_reg;
  reg  [23:0] read_wait_reg;
  reg  [23:0] pause_reg;
  reg  [23:0] busy_timeout_reg;
  reg  [15:0] pulse_limit_reg;
  reg  [31:0] user_low_reg;
  reg  [31:0] user_high_reg;
  reg  [31:0] range0_reg;
  reg  [31:0] range1_reg;
  reg  [31:0] step_reg           [0:15];

  // Run status
  reg  [ 3:0] result_reg;
  reg         running_reg;
  reg         done_reg;
  reg         overflow_reg;
  reg  [31:0] fail_count_reg;
  reg  [47:0] cycle_reg;
  reg  [ 3:0] bank_flags_reg     [0:1];
  reg  [31:0] endurance_reg      [0:1];
  reg  [31:0] prog_pulses_reg    [0:1];
  reg  [31:0] erase_pulses_reg   [0:1];

  // Failure log
  reg  [ 2:0] log_count_reg;
  reg  [47:0] log_cycle_reg      [0:LOG_ENTRIES-1];
  reg  [ 6:0] log_info_reg       [0:LOG_ENTRIES-1];
  reg  [15:0] log_addr_reg       [0:LOG_ENTRIES-1];
  reg  [63:0] log_bits_reg       [0:LOG_ENTRIES-1];
  reg  [63:0] log_rdata_reg      [0:LOG_ENTRIES-1];

  // Outputs
  genvar step_out;
  generate
    for (step_out = 0; step_out < 16; step_out = step_out + 1) begin : g_steps
      assign steps[32*step_out+:32] = step_reg[step_out];
    end
  endgenerate

  assign bank_enable  = ctrl_reg[1:0];
  assign series       = ctrl_reg[2];
  assign prog_pulse   = prog_pulse_reg;
  assign erase_pulse  = erase_pulse_reg;
  assign read_wait    = read_wait_reg;
  assign pause        = pause_reg;
  assign busy_timeout = busy_timeout_reg;
  assign prog_limit   = pulse_limit_reg[7:0];
  assign erase_limit  = pulse_limit_reg[15:8];
  assign user_word    = {user_high_reg, user_low_reg};
  assign range0       = range0_reg;
  assign range1       = range1_reg;

  // Program check, held in a flop because the configuration is locked
  // before any start can reach the controller
  integer check_index;
  reg     check_reached;
  reg     check_bad;
  reg     step_bad;
  reg [2:0] check_op;
  reg [31:0] check_range;

  always @(*) begin
    check_reached = 1'b1;
    check_bad = prog_pulse_reg == 24'd0 || erase_pulse_reg == 24'd0 || read_wait_reg == 24'd0
        || busy_timeout_reg == 24'd0 || pulse_limit_reg[7:0] == 8'd0
        || pulse_limit_reg[15:8] == 8'd0;
    for (check_index = 0; check_index < 16; check_index = check_index + 1) begin
      check_op = step_reg[check_index][2:0];
      check_range = step_reg[check_index][6] ? range1_reg : range0_reg;
      step_bad = check_op >= OP_FIRST_RESERVED
          || ((check_op == OP_PROGRAM || check_op == OP_READ)
              && step_reg[check_index][5:3] >= PATTERN_FIRST_RESERVED)
          || ((check_op == OP_ERASE || check_op == OP_PROGRAM || check_op == OP_READ)
              && check_range[15:0] > check_range[31:16])
          || (check_op == OP_LOOP && {28'd0, step_reg[check_index][15:12]} >= check_index)
          || (check_op != OP_PROGRAM && step_reg[check_index][9]);
      check_bad = check_bad || (check_reached && step_bad);
      if (check_op == OP_END) check_reached = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) config_error <= 1'b0;
    else config_error <= check_bad;
  end

  // Access decode
  wire [11:0] offset = s_reg_addr;
  wire        is_step = offset[11:6] == 6'b0000_01;
  wire        is_bank = offset[11:4] == 8'h09 || offset[11:4] == 8'h0A;
  wire        is_log = offset[11:7] == 5'b0001_0;
  wire        bank_index = offset[5];
  wire [ 1:0] log_entry = offset[6:5];
  wire [ 2:0] log_word = offset[4:2];
  wire [ 3:0] step_index = offset[5:2];

  reg  [31:0] read_value;
  reg         writable;
  reg         listed;

  always @(*) begin
    read_value = 32'd0;
    writable   = 1'b0;
    listed     = 1'b1;
    if (is_step) begin
      read_value = step_reg[step_index];
      writable   = 1'b1;
    end else if (is_bank) begin
      case (offset[3:2])
        2'd0: read_value = {24'd0, current_step[4*bank_index+:4], bank_flags_reg[bank_index]};
        2'd1: read_value = endurance_reg[bank_index];
        2'd2: read_value = prog_pulses_reg[bank_index];
        default: read_value = erase_pulses_reg[bank_index];
      endcase
    end else if (is_log) begin
      case (log_word)
        3'd0: read_value = log_cycle_reg[log_entry][31:0];
        3'd1: read_value = {9'd0, log_info_reg[log_entry], log_cycle_reg[log_entry][47:32]};
        3'd2: read_value = {16'd0, log_addr_reg[log_entry]};
        3'd3: read_value = log_bits_reg[log_entry][31:0];
        3'd4: read_value = log_bits_reg[log_entry][63:32];
        3'd5: read_value = log_rdata_reg[log_entry][31:0];
        3'd6: read_value = log_rdata_reg[log_entry][63:32];
        default: read_value = 32'd0;
      endcase
    end else begin
      writable = 1'b1;
      case (offset)
        FL_CTRL: read_value = {29'd0, ctrl_reg};
        FL_PROG_PULSE: read_value = {8'd0, prog_pulse_reg};
        FL_ERASE_PULSE: read_value = {8'd0, erase_pulse_reg};
        FL_READ_WAIT: read_value = {8'd0, read_wait_reg};
        FL_PAUSE: read_value = {8'd0, pause_reg};
        FL_BUSY_TIMEOUT: read_value = {8'd0, busy_timeout_reg};
        FL_PULSE_LIMIT: read_value = {16'd0, pulse_limit_reg};
        FL_USER_LOW: read_value = user_low_reg;
        FL_USER_HIGH: read_value = user_high_reg;
        FL_RANGE0: read_value = range0_reg;
        FL_RANGE1: read_value = range1_reg;
        FL_STATUS: begin
          read_value = {23'd0, overflow_reg, 2'b00, done_reg, running_reg, result_reg};
          writable   = 1'b0;
        end
        FL_FAIL_COUNT: begin
          read_value = fail_count_reg;
          writable   = 1'b0;
        end
        FL_CYCLE_LOW: begin
          read_value = cycle_reg[31:0];
          writable   = 1'b0;
        end
        FL_CYCLE_HIGH: begin
          read_value = {16'd0, cycle_reg[47:32]};
          writable   = 1'b0;
        end
        default: begin
          writable = 1'b0;
          listed   = 1'b0;
        end
      endcase
    end
  end

  // The decode above ignores offset[1:0], so an unaligned offset would alias
  // a listed register
  wire access_error = !listed || offset[1:0] != 2'b00
      || (s_reg_write && (!writable || cfg_locked));
  wire write_ok = s_reg_valid && s_reg_write && !access_error;

  // Register port answer
  always @(posedge clk) begin
    if (!rst_n) begin
      s_reg_done  <= 1'b0;
      s_reg_error <= 1'b0;
      s_reg_rdata <= 32'd0;
    end else begin
      s_reg_done  <= s_reg_valid;
      s_reg_error <= s_reg_valid && access_error;
      s_reg_rdata <= (s_reg_valid && !s_reg_write && !access_error) ? read_value : 32'd0;
    end
  end

  // Configuration writes
  integer step_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg         <= 3'b011;
      prog_pulse_reg   <= 24'd4500;
      erase_pulse_reg  <= 24'd450000;
      read_wait_reg    <= 24'd12;
      pause_reg        <= 24'd0;
      busy_timeout_reg <= 24'hFFFFFF;
      pulse_limit_reg  <= 16'h1008;
      user_low_reg     <= 32'd0;
      user_high_reg    <= 32'd0;
      range0_reg       <= 32'hFFFF_0000;
      range1_reg       <= 32'hFFFF_0000;
      for (step_write = 0; step_write < 16; step_write = step_write + 1) begin
        step_reg[step_write] <= 32'd0;
      end
    end else if (write_ok) begin
      if (is_step) begin
        step_reg[step_index] <= s_reg_wdata & STEP_MASK;
      end else begin
        case (offset)
          FL_CTRL: ctrl_reg <= s_reg_wdata[2:0];
          FL_PROG_PULSE: prog_pulse_reg <= s_reg_wdata[23:0];
          FL_ERASE_PULSE: erase_pulse_reg <= s_reg_wdata[23:0];
          FL_READ_WAIT: read_wait_reg <= s_reg_wdata[23:0];
          FL_PAUSE: pause_reg <= s_reg_wdata[23:0];
          FL_BUSY_TIMEOUT: busy_timeout_reg <= s_reg_wdata[23:0];
          FL_PULSE_LIMIT: pulse_limit_reg <= s_reg_wdata[15:0];
          FL_USER_LOW: user_low_reg <= s_reg_wdata;
          FL_USER_HIGH: user_high_reg <= s_reg_wdata;
          FL_RANGE0: range0_reg <= s_reg_wdata;
          FL_RANGE1: range1_reg <= s_reg_wdata;
          default: ;
        endcase
      end
    end
  end

  // Failure count and log slots, bank 0 first on a tie
  wire [1:0] fail_number = {1'b0, fail_valid[0]} + {1'b0, fail_valid[1]};
  wire [2:0] slot0 = log_count_reg;
  wire [2:0] slot1 = log_count_reg + {2'd0, fail_valid[0]};
  wire [3:0] log_total = {1'b0, log_count_reg} + {2'd0, fail_number};
  wire [32:0] fail_sum = {1'b0, fail_count_reg} + {31'd0, fail_number};

  function [31:0] saturating_increment;
    input [31:0] value;
    begin
      saturating_increment = (value == 32'hFFFF_FFFF) ? value : value + 32'd1;
    end
  endfunction

  // Run status and counts
  integer bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_reg     <= RESULT_IDLE;
      running_reg    <= 1'b0;
      done_reg       <= 1'b0;
      overflow_reg   <= 1'b0;
      fail_count_reg <= 32'd0;
      cycle_reg      <= 48'd0;
      log_count_reg  <= 3'd0;
      for (bank = 0; bank < 2; bank = bank + 1) begin
        bank_flags_reg[bank]   <= 4'd0;
        endurance_reg[bank]    <= 32'd0;
        prog_pulses_reg[bank]  <= 32'd0;
        erase_pulses_reg[bank] <= 32'd0;
      end
    end else if (run_start) begin
      result_reg     <= RESULT_RUNNING;
      running_reg    <= 1'b1;
      done_reg       <= 1'b0;
      overflow_reg   <= 1'b0;
      fail_count_reg <= 32'd0;
      cycle_reg      <= 48'd0;
      log_count_reg  <= 3'd0;
      for (bank = 0; bank < 2; bank = bank + 1) begin
        bank_flags_reg[bank]   <= 4'd0;
        endurance_reg[bank]    <= 32'd0;
        prog_pulses_reg[bank]  <= 32'd0;
        erase_pulses_reg[bank] <= 32'd0;
      end
    end else begin
      // The count holds t - 1 in cycle t of a run and ends on the done cycle
      if (running_reg) cycle_reg <= cycle_reg + 48'd1;
      if (run_done) begin
        result_reg  <= run_result;
        running_reg <= 1'b0;
        done_reg    <= 1'b1;
      end

      fail_count_reg <= fail_sum[32] ? 32'hFFFF_FFFF : fail_sum[31:0];
      if (log_total > {1'b0, LOG_FULL}) overflow_reg <= 1'b1;
      log_count_reg <= (log_total > {1'b0, LOG_FULL}) ? LOG_FULL : log_total[2:0];

      for (bank = 0; bank < 2; bank = bank + 1) begin
        bank_flags_reg[bank] <= bank_flags_reg[bank]
            | {released[bank], abort_event[bank], timeout_event[bank], fail_valid[bank]};
        if (endurance_event[bank]) begin
          endurance_reg[bank] <= saturating_increment(endurance_reg[bank]);
        end
        if (prog_pulse_event[bank]) begin
          prog_pulses_reg[bank] <= saturating_increment(prog_pulses_reg[bank]);
        end
        if (erase_pulse_event[bank]) begin
          erase_pulses_reg[bank] <= saturating_increment(erase_pulses_reg[bank]);
        end
      end
    end
  end

  // Failure log
  integer entry;

  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      for (entry = 0; entry < LOG_ENTRIES; entry = entry + 1) begin
        log_cycle_reg[entry] <= 48'd0;
        log_info_reg[entry]  <= 7'd0;
        log_addr_reg[entry]  <= 16'd0;
        log_bits_reg[entry]  <= 64'd0;
        log_rdata_reg[entry] <= 64'd0;
      end
    end else begin
      for (entry = 0; entry < LOG_ENTRIES; entry = entry + 1) begin
        if (fail_valid[0] && slot0 == entry[2:0]) begin
          log_cycle_reg[entry] <= cycle_reg;
          log_info_reg[entry]  <= {fail_kind[1:0], 1'b0, fail_step[3:0]};
          log_addr_reg[entry]  <= fail_addr[15:0];
          log_bits_reg[entry]  <= fail_bits[63:0];
          log_rdata_reg[entry] <= fail_rdata[63:0];
        end else if (fail_valid[1] && slot1 == entry[2:0]) begin
          log_cycle_reg[entry] <= cycle_reg;
          log_info_reg[entry]  <= {fail_kind[3:2], 1'b1, fail_step[7:4]};
          log_addr_reg[entry]  <= fail_addr[31:16];
          log_bits_reg[entry]  <= fail_bits[127:64];
          log_rdata_reg[entry] <= fail_rdata[127:64];
        end
      end
    end
  end

endmodule
