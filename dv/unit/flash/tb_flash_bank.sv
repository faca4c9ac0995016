// Behavioural flash bank for the flash unit testbench
module tb_flash_bank #(
    parameter int BANK = 0
) (
    input  logic        clk,
    input  logic        check_enable,
    input  logic        cmd_valid,
    input  logic [ 2:0] cmd,
    input  logic [15:0] addr,
    input  logic [63:0] wdata,
    input  logic        pulse,
    input  logic        test,
    output logic [63:0] rdata,
    output logic        busy
);

  localparam logic [2:0] CMD_READ = 3'd0;
  localparam logic [2:0] CMD_PROGRAM = 3'd1;
  localparam logic [2:0] CMD_ERASE = 3'd2;
  localparam logic [63:0] UNKNOWN = 64'hBAD0_BAD0_BAD0_BAD0;

  // Parameters, set by the test before a run
  int access_time = 3;
  int busy_latency = 2;
  int setup_time = 2;
  int recovery_time = 4;
  int program_time = 2000;
  int erase_time = 200000;
  bit stuck_busy = 1'b0;

  // Contents and faults. A word missing from the memory reads erased.
  logic [63:0] memory[int];
  int slow_program[int];
  int erase_resist[int];
  logic [63:0] word_line_disturb[int];

  // Port trace, cycles counted by the testbench
  longint cycle = 0;
  int errors = 0;

  // Busy marks for future cycles
  bit busy_mark[longint];

  bit armed = 1'b0;
  bit armed_erase = 1'b0;
  logic [15:0] armed_addr;
  logic [63:0] armed_data;
  bit pulse_high = 1'b0;
  longint pulse_rise = 0;
  longint read_cycle = -1;
  logic [15:0] read_addr;

  initial begin
    rdata = UNKNOWN;
    busy  = 1'b0;
  end

  function automatic logic [63:0] word(input int address);
    return memory.exists(address) ? memory[address] : '1;
  endfunction

  function automatic void fail(input string text);
    errors++;
    $display("TEST FAILED: bank %0d cycle %0d: %s", BANK, cycle, text);
  endfunction

  function automatic void mark(input longint first, input longint last);
    for (longint k = first; k <= last; k++) busy_mark[k] = 1'b1;
  endfunction

  // Words share a word line when they differ only in bits [2:0] and bit 9
  function automatic bit same_word_line(input int first, input int second);
    return (first & 16'hFDF8) == (second & 16'hFDF8);
  endfunction

  function automatic void finish_pulse(input longint length);
    if (!armed) return;
    if (armed_erase && length >= erase_time) begin
      int sector_base = {armed_addr[15:9], 9'd0};
      for (int w = sector_base; w < sector_base + 512; w++) begin
        if (erase_resist.exists(w) && erase_resist[w] > 0) erase_resist[w]--;
        else if (memory.exists(w)) memory.delete(w);
      end
    end else if (!armed_erase && length >= program_time) begin
      if (slow_program.exists(armed_addr) && slow_program[armed_addr] > 1) begin
        slow_program[armed_addr]--;
      end else begin
        memory[armed_addr] = word(armed_addr) & armed_data;
      end
      foreach (word_line_disturb[victim]) begin
        if (victim != armed_addr && same_word_line(victim, armed_addr)) begin
          memory[victim] = word(victim) & ~word_line_disturb[victim];
        end
      end
    end
    armed = 1'b0;
  endfunction

  always @(posedge clk) begin
    bit busy_now;
    busy_now = busy;

    if (check_enable && test) begin
      if ($isunknown({cmd_valid, pulse})) fail("unknown value on a control input");
      if (cmd_valid && busy_now) fail("command while busy");
      if (cmd_valid && pulse) fail("command while the pulse is high");
      if (pulse && !pulse_high && busy_now) fail("pulse rises while busy");
      if (pulse && !pulse_high && !armed) fail("pulse without a command");
      if (cmd_valid && cmd > CMD_ERASE) fail($sformatf("reserved command %0d", cmd));
    end

    // Pulse edges
    if (pulse && !pulse_high) pulse_rise = cycle;
    if (pulse) mark(cycle + busy_latency, cycle + busy_latency + recovery_time);
    if (!pulse && pulse_high) finish_pulse(cycle - pulse_rise);
    pulse_high = pulse;

    // Commands
    if (cmd_valid) begin
      case (cmd)
        CMD_READ: begin
          read_cycle = cycle;
          read_addr  = addr;
          armed      = 1'b0;
        end
        CMD_PROGRAM, CMD_ERASE: begin
          armed       = 1'b1;
          armed_erase = cmd == CMD_ERASE;
          armed_addr  = addr;
          armed_data  = wdata;
          read_cycle  = -1;
          if (setup_time > 0) mark(cycle + busy_latency, cycle + busy_latency + setup_time - 1);
        end
        default: ;
      endcase
    end

    // Outputs of the next cycle
    cycle <= cycle + 1;
    busy  <= stuck_busy || busy_mark.exists(cycle + 1);
    if (read_cycle >= 0 && cycle + 1 >= read_cycle + access_time) rdata <= word(read_addr);
    else rdata <= UNKNOWN;
    busy_mark.delete(cycle);
  end

endmodule
