// Transaction-level model of a flash BIST run
// Model arithmetic runs on int and longint and narrows into register fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package cmb_ref_flash_pkg;
  import cmb_tb_flash_pkg::*;

  localparam int STEPS = 16;
  localparam int LOG_ENTRIES = 4;
  localparam int LOG_WORDS = 8;
  localparam longint NEVER = 64'sh3FFF_FFFF_FFFF_FFFF;

  // Step ops
  localparam int OP_END = 0;
  localparam int OP_ERASE = 1;
  localparam int OP_PROGRAM = 2;
  localparam int OP_READ = 3;
  localparam int OP_PAUSE = 4;
  localparam int OP_LOOP = 5;

  // Patterns
  localparam int PATTERN_ONES = 0;
  localparam int PATTERN_ZEROS = 1;
  localparam int PATTERN_CHECKER = 2;
  localparam int PATTERN_INVERSE_CHECKER = 3;
  localparam int PATTERN_USER = 4;

  // Results
  localparam int RESULT_IDLE = 0;
  localparam int RESULT_RUNNING = 1;
  localparam int RESULT_PASS = 2;
  localparam int RESULT_FAIL = 3;
  localparam int RESULT_TIMEOUT = 4;
  localparam int RESULT_ABORTED = 5;
  localparam int RESULT_CONFIG_ERROR = 6;

  // Failure kinds
  localparam int KIND_READ = 0;
  localparam int KIND_PROGRAM_VERIFY = 1;
  localparam int KIND_ERASE_VERIFY = 2;
  localparam int KIND_BLANK_CHECK = 3;

  // Registers
  localparam bit [15:0] FL_CTRL = 16'h5000;
  localparam bit [15:0] FL_PROG_PULSE = 16'h5004;
  localparam bit [15:0] FL_ERASE_PULSE = 16'h5008;
  localparam bit [15:0] FL_READ_WAIT = 16'h500C;
  localparam bit [15:0] FL_PAUSE = 16'h5010;
  localparam bit [15:0] FL_BUSY_TIMEOUT = 16'h5014;
  localparam bit [15:0] FL_PULSE_LIMIT = 16'h5018;
  localparam bit [15:0] FL_USER_LOW = 16'h501C;
  localparam bit [15:0] FL_USER_HIGH = 16'h5020;
  localparam bit [15:0] FL_RANGE0 = 16'h5024;
  localparam bit [15:0] FL_RANGE1 = 16'h5028;
  localparam bit [15:0] FL_STEP0 = 16'h5040;
  localparam bit [15:0] FL_STATUS = 16'h5080;
  localparam bit [15:0] FL_FAIL_COUNT = 16'h5084;
  localparam bit [15:0] FL_CYCLE_LOW = 16'h5088;
  localparam bit [15:0] FL_CYCLE_HIGH = 16'h508C;
  localparam bit [15:0] FL_BANK_STATUS0 = 16'h5090;
  localparam bit [15:0] FL_ENDURANCE0 = 16'h5094;
  localparam bit [15:0] FL_PROG_PULSES0 = 16'h5098;
  localparam bit [15:0] FL_ERASE_PULSES0 = 16'h509C;
  localparam bit [15:0] FL_LOG0 = 16'h5100;

  function automatic bit [31:0] step_word(int op, int pattern = 0, int range = 0, bit down = 0,
                                          bit verify = 0, int target = 0, int count = 0,
                                          bit blank = 0);
    return {16'(count), 4'(target), 2'b00, blank, verify, down, 1'(range), 3'(pattern), 3'(op)};
  endfunction

  function automatic bit [31:0] range_word(int first, int last);
    return {16'(last), 16'(first)};
  endfunction

  typedef struct {
    longint first;
    longint last;
  } span_t;

  typedef struct {
    longint      cycle;
    int          step;
    int          bank;
    int          kind;
    int          addr;
    logic [63:0] read_data;
    logic [63:0] expected;
  } flash_failure_t;

  // Registers of a run as software writes them
  class flash_config;
    bit [2:0] ctrl = 3'b011;
    int prog_pulse = 4500;
    int erase_pulse = 450000;
    int read_wait = 12;
    int pause = 0;
    int busy_timeout = 24'hFF_FFFF;
    bit [15:0] pulse_limit = 16'h1008;
    logic [63:0] user_word = '0;
    bit [31:0] range[2];
    bit [31:0] steps[STEPS];

    function new();
      range[0] = 32'hFFFF_0000;
      range[1] = 32'hFFFF_0000;
      foreach (steps[i]) steps[i] = '0;
    endfunction

    function logic [63:0] pattern_word(int pattern, int word);
      case (pattern)
        PATTERN_ONES: return '1;
        PATTERN_ZEROS: return '0;
        PATTERN_CHECKER: return word[0] ? 64'hAAAA_AAAA_AAAA_AAAA : 64'h5555_5555_5555_5555;
        PATTERN_INVERSE_CHECKER: return word[0] ? 64'h5555_5555_5555_5555 : 64'hAAAA_AAAA_AAAA_AAAA;
        default: return user_word;
      endcase
    endfunction

    function bit config_error();
      if (prog_pulse == 0 || erase_pulse == 0 || read_wait == 0 || busy_timeout == 0) return 1;
      if (pulse_limit[7:0] == 0 || pulse_limit[15:8] == 0) return 1;
      for (int i = 0; i < STEPS; i++) begin
        bit [31:0] s = steps[i];
        int op = s[2:0];
        if (s[9] && op != OP_PROGRAM) return 1;
        if (op == OP_END) break;
        if (op > OP_LOOP) return 1;
        if ((op == OP_PROGRAM || op == OP_READ) && s[5:3] > PATTERN_USER) return 1;
        if (op == OP_LOOP && s[15:12] >= i) return 1;
        if ((op == OP_ERASE || op == OP_PROGRAM || op == OP_READ)
            && range[s[6]][15:0] > range[s[6]][31:16])
          return 1;
      end
      return 0;
    endfunction

    // Register writes that load this configuration, in order
    function void writes(ref bit [15:0] addrs[$], ref bit [31:0] values[$]);
      bit [31:0] settings[11] = '{
          {29'b0, ctrl},
          prog_pulse,
          erase_pulse,
          read_wait,
          pause,
          busy_timeout,
          {16'b0, pulse_limit},
          user_word[31:0],
          user_word[63:32],
          range[0],
          range[1]
      };
      addrs.delete();
      values.delete();
      foreach (settings[k]) begin
        addrs.push_back(FL_CTRL + 16'(4 * k));
        values.push_back(settings[k]);
      end
      foreach (steps[i]) begin
        addrs.push_back(FL_STEP0 + 16'(4 * i));
        values.push_back(steps[i]);
      end
    endfunction
  endclass

  // One bank's engine under the four timing rules
  class flash_bank_engine;
    int bank;
    flash_config cfg;
    flash_timing_t timing;
    flash_cells cells;
    span_t spans[$];
    longint abort_at;

    flash_event_t events[$];
    flash_failure_t failures[$];
    bit held = 0;
    bit started = 0;
    bit stopped = 0;
    bit timed_out = 0;
    bit aborted = 0;
    bit released = 0;
    longint release_cycle = NEVER;
    longint timeout_at = NEVER;
    int step = 0;
    int endurance = 0;
    longint prog_pulses = 0;
    longint erase_pulses = 0;
    longint last_wait_end = -1;

    function new(int bank_index, flash_config run_cfg, flash_timing_t bank_timing,
                 flash_cells start_cells, span_t stuck[$], longint abort_cycle);
      bank = bank_index;
      cfg = run_cfg;
      timing = bank_timing;
      cells = start_cells.copy();
      spans = stuck;
      abort_at = abort_cycle;
    endfunction

    // A timed-out bank counts as finished one cycle after its timeout
    function longint finish();
      return timed_out ? timeout_at + 1 : release_cycle;
    endfunction

    function void add_event(longint cycle, flash_event_e kind, int command = 0, int addr = 0,
                            logic [63:0] data = '0);
      flash_event_t e;
      e.cycle = cycle;
      e.kind = kind;
      e.command = command;
      e.addr = addr;
      e.wdata = data;
      events.push_back(e);
    endfunction

    function longint first_low(longint k0);
      longint j = k0;
      bit moved = 1;
      while (moved) begin
        moved = 0;
        foreach (spans[k]) begin
          if (j >= spans[k].first && j <= spans[k].last) begin
            j = spans[k].last + 1;
            moved = 1;
          end
        end
      end
      return j;
    endfunction

    // Busy wait from sample k0. Gives the next action cycle, or stops the bank on a timeout.
    function longint wait_busy(longint k0);
      longint j = first_low(k0);
      if (j - k0 >= cfg.busy_timeout) begin
        timed_out  = 1;
        timeout_at = k0 + cfg.busy_timeout;
        if (abort_at >= 0 && abort_at <= timeout_at) aborted = 1;
        stop_at(j + 3);
        return NEVER;
      end
      last_wait_end = j + 3;
      return j + 3;
    endfunction

    function void stop_at(longint cycle);
      if (stopped) return;
      stopped = 1;
      released = 1;
      release_cycle = cycle;
    endfunction

    // Abort: nothing after a + 1, a bank in a busy wait finishes it, any other is released at a + 2
    function bit may_act(longint t);
      if (stopped) return 0;
      if (abort_at >= 0 && t > abort_at + 1) begin
        aborted = 1;
        if (last_wait_end >= 0 && abort_at + 1 < last_wait_end) stop_at(last_wait_end);
        else stop_at(abort_at + 2);
        return 0;
      end
      return 1;
    endfunction

    function longint command(longint t, int code, int addr, logic [63:0] data);
      if (!may_act(t)) return NEVER;
      add_event(t, EVENT_COMMAND, code, addr, data);
      last_wait_end = -1;
      if (timing.setup > 0)
        spans.push_back('{t + timing.busy_latency, t + timing.busy_latency + timing.setup - 1});
      return wait_busy(t + 2);
    endfunction

    function longint pulse(longint p, int length_cfg, int code, int addr, logic [63:0] data);
      longint length = length_cfg;
      bit cut = 0;
      longint next;
      if (!may_act(p)) return NEVER;
      if (abort_at >= 0 && p + length - 1 > abort_at + 1) begin
        length = abort_at + 2 - p;
        cut = 1;
      end
      add_event(p, EVENT_PULSE_RISE);
      add_event(p + length, EVENT_PULSE_FALL);
      last_wait_end = -1;
      spans.push_back('{p + timing.busy_latency,
                      p + length - 1 + timing.busy_latency + timing.recovery});
      if (code == CMD_PROGRAM) begin
        prog_pulses++;
        if (length >= timing.program_time) cells.program_word(addr, data);
      end else begin
        erase_pulses++;
        if (length >= timing.erase_time) cells.erase_sector(sector_of(addr));
      end
      next = wait_busy(p + length + 2);
      if (cut && !stopped) begin
        aborted = 1;
        stop_at(next);
      end
      return next;
    endfunction

    function longint read(longint t, int addr, logic [63:0] expected, output logic [63:0] data,
                          output bit mismatch);
      mismatch = 0;
      data = '0;
      if (!may_act(t)) return NEVER;
      add_event(t, EVENT_COMMAND, CMD_READ, addr, '0);
      last_wait_end = -1;
      data = cells.read(addr);
      mismatch = data !== expected;
      return t + cfg.read_wait + 3;
    endfunction

    function void failure(longint cycle, int kind, int addr, logic [63:0] data,
                          logic [63:0] expected);
      flash_failure_t f;
      f.cycle = cycle;
      f.step = step;
      f.bank = bank;
      f.kind = kind;
      f.addr = addr;
      f.read_data = data;
      f.expected = expected;
      failures.push_back(f);
    endfunction

    function longint erase_step(longint e, bit [31:0] s);
      bit [31:0] r = cfg.range[s[6]];
      int first = sector_of(r[15:0]);
      int last = sector_of(r[31:16]);
      for (int n = 0; n <= last - first && !stopped; n++) begin
        int sector = s[7] ? last - n : first + n;
        int base = sector * SECTOR_WORDS;
        int pulses = 1;
        int w = 0;
        e = command(e, CMD_ERASE, base, '0);
        e = pulse(e, cfg.erase_pulse, CMD_ERASE, base, '0);
        if (!s[8]) continue;
        while (w < SECTOR_WORDS && !stopped) begin
          logic [63:0] data;
          bit mismatch;
          longint t = e;
          e = read(t, base + w, '1, data, mismatch);
          if (stopped) break;
          if (!mismatch) begin
            w++;
          end else if (pulses < cfg.pulse_limit[15:8]) begin
            e = command(e, CMD_ERASE, base, '0);
            e = pulse(e, cfg.erase_pulse, CMD_ERASE, base, '0);
            pulses++;
          end else begin
            failure(t + cfg.read_wait, KIND_ERASE_VERIFY, base + w, data, '1);
            w++;
          end
        end
      end
      return e;
    endfunction

    function longint program_step(longint e, bit [31:0] s);
      bit [31:0] r = cfg.range[s[6]];
      int first = r[15:0];
      int last = r[31:16];
      for (int n = 0; n <= last - first && !stopped; n++) begin
        int word = s[7] ? last - n : first + n;
        logic [63:0] pattern = cfg.pattern_word(s[5:3], word);
        int pulses = 0;
        if (s[9]) begin
          logic [63:0] data;
          bit mismatch;
          longint t = e;
          e = read(t, word, '1, data, mismatch);
          if (stopped) break;
          if (mismatch) failure(t + cfg.read_wait, KIND_BLANK_CHECK, word, data, '1);
        end
        while (!stopped) begin
          logic [63:0] data;
          bit mismatch;
          longint t;
          e = command(e, CMD_PROGRAM, word, pattern);
          e = pulse(e, cfg.prog_pulse, CMD_PROGRAM, word, pattern);
          pulses++;
          if (stopped || !s[8]) break;
          t = e;
          e = read(t, word, pattern, data, mismatch);
          if (stopped || !mismatch) break;
          if (pulses >= cfg.pulse_limit[7:0]) begin
            failure(t + cfg.read_wait, KIND_PROGRAM_VERIFY, word, data, pattern);
            break;
          end
        end
      end
      return e;
    endfunction

    function longint read_step(longint e, bit [31:0] s);
      bit [31:0] r = cfg.range[s[6]];
      int first = r[15:0];
      int last = r[31:16];
      for (int n = 0; n <= last - first && !stopped; n++) begin
        int word = s[7] ? last - n : first + n;
        logic [63:0] pattern = cfg.pattern_word(s[5:3], word);
        logic [63:0] data;
        bit mismatch;
        longint t = e;
        e = read(t, word, pattern, data, mismatch);
        if (!stopped && mismatch) failure(t + cfg.read_wait, KIND_READ, word, data, pattern);
      end
      return e;
    endfunction

    // Runs the bank from its segment start; the cursor e is the earliest next action
    function void run(longint start);
      longint e;
      int pc = 0;
      int jumps[STEPS];
      bit erased = 0;
      foreach (jumps[i]) jumps[i] = 0;
      started = 1;
      // A held bank whose busy falls early lets go before its segment starts
      if (held && hold_end() < start) add_event(hold_end(), EVENT_TEST_FALL);
      if (!held || hold_end() < start) add_event(start, EVENT_TEST_RISE);
      e = wait_busy(start);
      while (!stopped) begin
        bit [31:0] s;
        e++;
        if (pc >= STEPS) begin
          if (may_act(e)) stop_at(e);
          break;
        end
        // No step is entered after a + 1
        if (abort_at < 0 || e <= abort_at + 1) step = pc;
        s = cfg.steps[pc];
        case (int'(s[2:0]))
          OP_END: begin
            if (may_act(e)) stop_at(e);
          end
          OP_ERASE: begin
            e = erase_step(e, s);
            if (!stopped) erased = 1;
          end
          OP_PROGRAM: begin
            e = program_step(e, s);
            if (!stopped && erased) begin
              endurance++;
              erased = 0;
            end
          end
          OP_READ: e = read_step(e, s);
          OP_PAUSE: begin
            // An abort inside the pause leaves the bank in this step
            last_wait_end = -1;
            e += 1 + cfg.pause;
            if (!may_act(e)) break;
          end
          default: begin
            e++;
            last_wait_end = -1;
            if (jumps[pc] < s[31:16]) begin
              jumps[pc]++;
              pc = s[15:12];
              continue;
            end
            jumps[pc] = 0;
          end
        endcase
        pc++;
      end
      if (release_cycle != NEVER) add_event(release_cycle, EVENT_TEST_FALL);

      // A read whose data cycle is not before the abort is never compared
      if (aborted && abort_at >= 0)
        for (int k = failures.size() - 1; k >= 0; k--)
        if (failures[k].cycle >= abort_at) failures.delete(k);
    endfunction

    // A bank held from an earlier timeout lets go three cycles after its
    // first low busy sample
    function longint hold_end();
      return first_low(0) + 3;
    endfunction

    function void let_go();
      add_event(hold_end(), EVENT_TEST_FALL);
    endfunction

    function bit [31:0] status_word();
      if (!started) return 0;
      return {24'b0, 4'(step), released, aborted, timed_out, failures.size() != 0};
    endfunction
  endclass

  // A whole run: both engines, the result, counters and log
  class flash_run_model;
    flash_config cfg;
    flash_timing_t timing[BANKS];
    flash_cells start_cells[BANKS];
    span_t stuck[BANKS][$];
    // Banks still held after an earlier run's timeout when this one starts
    bit held[BANKS];
    longint abort_at = -1;

    flash_bank_engine engines[BANKS];
    int result = RESULT_IDLE;
    longint done_cycle = 0;
    flash_failure_t failures[$];

    function new(flash_config run_cfg);
      cfg = run_cfg;
      for (int b = 0; b < BANKS; b++) begin
        timing[b] = cmb_tb_flash_pkg::timing[b];
        start_cells[b] = cmb_tb_flash_pkg::banks[b].copy();
        held[b] = 0;
      end
    endfunction

    function flash_bank_engine engine(int b, longint abort_cycle);
      flash_bank_engine e = new(b, cfg, timing[b], start_cells[b], stuck[b], abort_cycle);
      e.held = held[b];
      return e;
    endfunction

    function void run();
      bit series = cfg.ctrl[2];
      failures.delete();
      for (int b = 0; b < BANKS; b++) engines[b] = engine(b, abort_at);
      if (cfg.config_error()) begin
        result = RESULT_CONFIG_ERROR;
        done_cycle = 1;
        return;
      end
      if (cfg.ctrl[1:0] == 0) begin
        result = RESULT_PASS;
        done_cycle = 1;
        return;
      end

      if (!series) begin
        for (int b = 0; b < BANKS; b++) if (cfg.ctrl[b]) engines[b].run(2);

        // A timeout aborts the other bank at k0 + T
        if (cfg.ctrl[1:0] == 2'b11) begin
          longint t0 = engines[0].timed_out ? engines[0].timeout_at : NEVER;
          longint t1 = engines[1].timed_out ? engines[1].timeout_at : NEVER;
          if (t0 < t1 && engines[1].finish() > t0) begin
            engines[1] = engine(1, abort_at >= 0 && abort_at < t0 ? abort_at : t0);
            engines[1].run(2);
          end else if (t1 < t0 && engines[0].finish() > t1) begin
            engines[0] = engine(0, abort_at >= 0 && abort_at < t1 ? abort_at : t1);
            engines[0].run(2);
          end
        end
      end else begin
        if (cfg.ctrl[0]) engines[0].run(2);
        if (cfg.ctrl[1]) begin
          if (!cfg.ctrl[0]) engines[1].run(2);
          // An abort in the cycle before bank 0's release leaves bank 0
          // alone but still comes before bank 1's start, so bank 1 stays off
          else if (!engines[0].timed_out && !engines[0].aborted
                   && !(abort_at >= 0 && abort_at < engines[0].release_cycle))
            engines[1].run(engines[0].release_cycle);
        end
      end

      for (int b = 0; b < BANKS; b++) if (held[b] && !engines[b].started) engines[b].let_go();

      done_cycle = 0;
      for (int b = 0; b < BANKS; b++)
      if (engines[b].started && engines[b].finish() > done_cycle) done_cycle = engines[b].finish();

      // Failures in compare order, bank 0 first on a tie
      for (int b = 0; b < BANKS; b++)
      foreach (engines[b].failures[k]) failures.push_back(engines[b].failures[k]);
      failures.sort() with (item.cycle * 2 + item.bank);

      // An abort seen before the done cycle decides the result even when no
      // bank had an action left to cut
      if (abort_at >= 0 && (engines[0].aborted && engines[0].abort_at == abort_at
                            || engines[1].aborted && engines[1].abort_at == abort_at
                            || abort_at < done_cycle))
        result = RESULT_ABORTED;
      else if (engines[0].timed_out || engines[1].timed_out) result = RESULT_TIMEOUT;
      else if (failures.size() != 0) result = RESULT_FAIL;
      else result = RESULT_PASS;
    endfunction

    function bit [31:0] status_word();
      return {23'b0, failures.size() >= 5, 2'b00, 1'b1, 1'b0, 4'(result)};
    endfunction

    function bit [31:0] log_word(int entry, int index);
      flash_failure_t f;
      if (entry >= failures.size()) return 0;
      f = failures[entry];
      case (index)
        0: return f.cycle[31:0];
        1: return {9'b0, 2'(f.kind), 1'(f.bank), 4'(f.step), 16'(f.cycle >> 32)};
        2: return {16'b0, 16'(f.addr)};
        3: return (f.read_data ^ f.expected) & 64'hFFFF_FFFF;
        4: return (f.read_data ^ f.expected) >> 32;
        5: return f.read_data[31:0];
        6: return f.read_data[63:32];
        default: return 0;
      endcase
    endfunction

    // Every flash register that a run sets, as address and expected value
    function void results(ref bit [15:0] addrs[$], ref bit [31:0] values[$]);
      addrs.delete();
      values.delete();
      addrs.push_back(FL_STATUS);
      values.push_back(status_word());
      addrs.push_back(FL_FAIL_COUNT);
      values.push_back(failures.size());
      addrs.push_back(FL_CYCLE_LOW);
      values.push_back(done_cycle[31:0]);
      addrs.push_back(FL_CYCLE_HIGH);
      values.push_back(done_cycle[47:32]);
      for (int b = 0; b < BANKS; b++) begin
        bit [15:0] base = FL_BANK_STATUS0 + 16'(16 * b);
        addrs.push_back(base);
        values.push_back(engines[b].status_word());
        addrs.push_back(base + 4);
        values.push_back(engines[b].endurance);
        addrs.push_back(base + 8);
        values.push_back(engines[b].prog_pulses);
        addrs.push_back(base + 12);
        values.push_back(engines[b].erase_pulses);
      end
      for (int n = 0; n < LOG_ENTRIES; n++) begin
        for (int k = 0; k < LOG_WORDS; k++) begin
          addrs.push_back(FL_LOG0 + 16'(32 * n + 4 * k));
          values.push_back(log_word(n, k));
        end
      end
    endfunction

    // Pin events against the model, with model cycle 0 at tb cycle offset
    function string compare_events(int b, flash_event_t seen[$], longint offset);
      flash_event_t expected[$] = engines[b].events;
      int count = seen.size() > expected.size() ? seen.size() : expected.size();
      for (int k = 0; k < count; k++) begin
        string want;
        string got;
        if (k < expected.size()) want = event_text(expected[k], 0);
        else want = "nothing";
        if (k < seen.size()) got = event_text(seen[k], offset);
        else got = "nothing";
        if (want != got)
          return $sformatf("bank %0d event %0d: expected %s, seen %s", b, k, want, got);
      end
      return "";
    endfunction

    static function string event_text(flash_event_t e, longint offset);
      string name;
      case (e.kind)
        EVENT_TEST_RISE: name = "fl_test rise";
        EVENT_TEST_FALL: name = "fl_test fall";
        EVENT_PULSE_RISE: name = "pulse rise";
        EVENT_PULSE_FALL: name = "pulse fall";
        default:
        case (e.command)
          CMD_READ: name = $sformatf("READ 0x%04h", e.addr);
          CMD_PROGRAM: name = $sformatf("PROGRAM 0x%04h data 0x%016h", e.addr, e.wdata);
          CMD_ERASE: name = $sformatf("ERASE_SECTOR 0x%04h", e.addr);
          default: name = $sformatf("command %0d 0x%04h", e.command, e.addr);
        endcase
      endcase
      return $sformatf("%s at %0d", name, e.cycle - offset);
    endfunction
  endclass

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
