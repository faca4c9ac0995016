// NOR-flash bank: cells, faults, busy timing, protocol checks and pin monitor
module cmb_flash_bank_model #(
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

  import cmb_tb_flash_pkg::*;

  typedef struct {
    longint first;
    longint last;
  } span_t;

  span_t busy_spans[$];

  bit armed = 0;
  int armed_command = 0;
  int armed_addr = 0;
  logic [63:0] armed_data = '0;

  bit pulse_seen = 0;
  bit pulse_armed = 0;
  longint pulse_start = 0;
  int pulse_command = 0;
  int pulse_addr = 0;
  logic [63:0] pulse_data = '0;

  bit test_seen = 0;
  bit read_valid = 0;
  longint read_ready = 0;
  logic [63:0] read_word = '0;

  initial begin
    busy  = 1'b0;
    rdata = '0;
  end

  function automatic void protocol_error(string message);
    flash_errors++;
    $error("flash bank %0d cycle %0d: %s", BANK, cmb_tb_pkg::cycle, message);
  endfunction

  function automatic void add_busy(longint first, longint last);
    if (last >= first) busy_spans.push_back('{first, last});
  endfunction

  function automatic bit busy_at(longint t);
    if (t < stuck_until[BANK]) return 1;
    foreach (busy_spans[k]) if (t >= busy_spans[k].first && t <= busy_spans[k].last) return 1;
    return 0;
  endfunction

  function automatic void record(flash_event_e kind, int command, int word, logic [63:0] data);
    flash_event_t event_;
    event_.cycle = longint'(cmb_tb_pkg::cycle);
    event_.kind = kind;
    event_.command = command;
    event_.addr = word;
    event_.wdata = data;
    pin_events[BANK].push_back(event_);
  endfunction

  // Pulse falls: work is done only by a pulse of at least Tprog or Terase
  function automatic void pulse_end(longint now);
    flash_timing_t t = timing[BANK];
    longint length = now - pulse_start;
    add_busy(now + t.busy_latency, now - 1 + t.busy_latency + t.recovery);
    if (!pulse_armed) return;
    if (pulse_command == CMD_PROGRAM && length >= t.program_time)
      banks[BANK].program_word(pulse_addr, pulse_data);
    if (pulse_command == CMD_ERASE && length >= t.erase_time)
      banks[BANK].erase_sector(sector_of(pulse_addr));
  endfunction

  always @(posedge clk) begin
    automatic longint now = longint'(cmb_tb_pkg::cycle);
    automatic flash_timing_t t = timing[BANK];

    // Protocol checks on this cycle's pins against this cycle's busy
    if (check_enable) begin
      if ($isunknown(
              cmd_valid
          ) || $isunknown(
              pulse
          ) || $isunknown(
              test
          ) || (cmd_valid === 1'b1 && ($isunknown(
              cmd
          ) || $isunknown(
              addr
          ))))
        protocol_error("unknown value on a control input");
      if (cmd_valid === 1'b1 && busy) protocol_error($sformatf("command %0d while busy", cmd));
      if (cmd_valid === 1'b1 && pulse === 1'b1) protocol_error("command while the pulse is high");
      if (cmd_valid === 1'b1 && cmd > 3'd2) protocol_error($sformatf("reserved command %0d", cmd));
      if (pulse === 1'b1 && !pulse_seen && busy) protocol_error("pulse rises while busy");
      if (pulse === 1'b1 && !pulse_seen && !armed)
        protocol_error("pulse without a PROGRAM or ERASE_SECTOR command");
    end

    // Monitor
    if (test === 1'b1 && !test_seen) record(EVENT_TEST_RISE, 0, 0, '0);
    if (test !== 1'b1 && test_seen) record(EVENT_TEST_FALL, 0, 0, '0);
    test_seen = test === 1'b1;
    if (cmd_valid === 1'b1) record(EVENT_COMMAND, int'(cmd), int'(addr), wdata);
    if (pulse === 1'b1 && !pulse_seen) record(EVENT_PULSE_RISE, 0, 0, '0);
    if (pulse !== 1'b1 && pulse_seen) record(EVENT_PULSE_FALL, 0, 0, '0);

    // Pulse edges
    if (pulse === 1'b1 && !pulse_seen) begin
      pulse_start = now;
      pulse_armed = armed;
      pulse_command = armed_command;
      pulse_addr = armed_addr;
      pulse_data = armed_data;
      armed = 0;
    end
    if (pulse === 1'b1) add_busy(now + t.busy_latency, now + t.busy_latency);
    if (pulse !== 1'b1 && pulse_seen) pulse_end(now);
    pulse_seen = pulse === 1'b1;

    // Commands
    if (cmd_valid === 1'b1) begin
      read_valid = 0;
      if (cmd == 3'(CMD_READ)) begin
        read_valid = 1;
        read_ready = now + t.access;
        read_word  = banks[BANK].read(int'(addr));
      end else if (cmd == 3'(CMD_PROGRAM) || cmd == 3'(CMD_ERASE)) begin
        armed = 1;
        armed_command = int'(cmd);
        armed_addr = int'(addr);
        armed_data = wdata;
        add_busy(now + t.busy_latency, now + t.busy_latency + t.setup - 1);
      end
    end

    // Outputs for the next cycle
    while (busy_spans.size() != 0 && busy_spans[0].last <= now) void'(busy_spans.pop_front());
    busy <= busy_at(now + 1);
    if (read_valid && now + 1 >= read_ready) rdata <= read_word;
    else rdata <= {$urandom, $urandom};
  end

  initial begin
    longint value;
    flash_timing_t t;
    init_bank(BANK);
    t = timing[BANK];
    if ($value$plusargs("flash_a=%d", value)) t.access = value;
    if ($value$plusargs("flash_b=%d", value)) t.busy_latency = value;
    if ($value$plusargs("flash_tsetup=%d", value)) t.setup = value;
    if ($value$plusargs("flash_trec=%d", value)) t.recovery = value;
    if ($value$plusargs("flash_tprog=%d", value)) t.program_time = value;
    if ($value$plusargs("flash_terase=%d", value)) t.erase_time = value;
    timing[BANK] = t;
  end

endmodule
