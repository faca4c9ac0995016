// Flash bank state shared by the bank models, the tests and the flash reference model
package cmb_tb_flash_pkg;

  localparam int BANKS = 2;
  localparam int WORDS = 65536;
  localparam int SECTOR_WORDS = 512;

  // Bank commands
  localparam int CMD_READ = 0;
  localparam int CMD_PROGRAM = 1;
  localparam int CMD_ERASE = 2;

  // Pin events seen by the monitor
  typedef enum int {
    EVENT_TEST_RISE,
    EVENT_TEST_FALL,
    EVENT_COMMAND,
    EVENT_PULSE_RISE,
    EVENT_PULSE_FALL
  } flash_event_e;

  typedef struct {
    longint       cycle;
    flash_event_e kind;
    int           command;
    int           addr;
    logic [63:0]  wdata;
  } flash_event_t;

  typedef struct {
    longint access;
    longint busy_latency;
    longint setup;
    longint recovery;
    longint program_time;
    longint erase_time;
  } flash_timing_t;

  typedef enum int {
    FAULT_STUCK_AT_0,
    FAULT_STUCK_AT_1,
    FAULT_SLOW_PROGRAM,
    FAULT_WORD_LINE_PROGRAM,
    FAULT_BIT_LINE_PROGRAM,
    FAULT_WORD_LINE_ERASE,
    FAULT_BIT_LINE_ERASE,
    FAULT_OVER_ERASE,
    FAULT_OVER_PROGRAM,
    FAULT_SOURCE_LINE_PROGRAM
  } flash_fault_e;

  typedef struct {
    flash_fault_e kind;
    int           word;
    int           bit_index;
    int           count;
    int           pulses;
    int           erases_left;
    bit           active;
  } flash_fault_t;

  function automatic flash_timing_t default_timing();
    return
    '{
        access : 3,
        busy_latency: 2,
        setup: 2,
        recovery: 4,
        program_time: 2000,
        erase_time: 200000
    }
    ;
  endfunction

  function automatic int sector_of(int word);
    return (word >> 9) & 127;
  endfunction

  function automatic bit same_word_line(int a, int b);
    return (a & ~32'h207) == (b & ~32'h207);
  endfunction

  function automatic bit same_local_bit_line(int a, int b);
    return sector_of(a) == sector_of(b) && (a & 7) == (b & 7);
  endfunction

  // Word lines 2r and 2r + 1 of a sector share a source line
  function automatic bit same_source_line(int a, int b);
    return sector_of(a) == sector_of(b) && (a >> 4) == (b >> 4);
  endfunction

  function automatic string fault_name(flash_fault_e kind);
    case (kind)
      FAULT_STUCK_AT_0: return "stuck-at-0";
      FAULT_STUCK_AT_1: return "stuck-at-1";
      FAULT_SLOW_PROGRAM: return "slow program";
      FAULT_WORD_LINE_PROGRAM: return "word-line program disturb";
      FAULT_BIT_LINE_PROGRAM: return "bit-line program disturb";
      FAULT_WORD_LINE_ERASE: return "word-line erase disturb";
      FAULT_BIT_LINE_ERASE: return "bit-line erase disturb";
      FAULT_OVER_ERASE: return "over-erase";
      FAULT_SOURCE_LINE_PROGRAM: return "source-line program disturb";
      default: return "over-program";
    endcase
  endfunction

  // Cells and faults of one bank. Effects apply when an effective pulse
  // falls; reads see the stored cells with the faults on top.
  class flash_cells;
    logic [63:0] cells[];
    flash_fault_t faults[$];

    function new();
      cells = new[WORDS];
      erase_all();
    endfunction

    function void erase_all();
      foreach (cells[w]) cells[w] = '1;
    endfunction

    function flash_cells copy();
      flash_cells other = new();
      other.cells  = cells;
      other.faults = faults;
      return other;
    endfunction

    function void add_fault(flash_fault_e kind, int word, int bit_index, int count = 1);
      flash_fault_t fault;
      fault.kind = kind;
      fault.word = word;
      fault.bit_index = bit_index;
      fault.count = count;
      fault.pulses = 0;
      fault.erases_left = 0;
      fault.active = 0;
      faults.push_back(fault);
    endfunction

    function logic [63:0] read(int word);
      logic [63:0] data = cells[word];
      foreach (faults[k]) begin
        if (faults[k].kind == FAULT_OVER_ERASE && faults[k].active && same_local_bit_line(
                faults[k].word, word
            ))
          data[faults[k].bit_index] = 1'b1;
      end
      foreach (faults[k]) begin
        if (faults[k].word != word) continue;
        if (faults[k].kind == FAULT_STUCK_AT_0) data[faults[k].bit_index] = 1'b0;
        if (faults[k].kind == FAULT_STUCK_AT_1) data[faults[k].bit_index] = 1'b1;
      end
      return data;
    endfunction

    // Back-door write of programmed bits, counted as programming them
    function void poke(int word, logic [63:0] data);
      cells[word] = data;
      foreach (faults[k]) begin
        if (faults[k].word == word && faults[k].kind == FAULT_OVER_PROGRAM
            && !data[faults[k].bit_index])
          faults[k].erases_left = faults[k].count;
      end
    endfunction

    function void program_word(int word, logic [63:0] data);
      logic [63:0] programmed = ~data;

      // Victim cells of the programmed word
      foreach (faults[k]) begin
        int i = faults[k].bit_index;
        if (faults[k].word != word || !programmed[i]) continue;
        case (faults[k].kind)
          FAULT_SLOW_PROGRAM: begin
            faults[k].pulses++;
            if (faults[k].pulses < faults[k].count) programmed[i] = 1'b0;
          end
          FAULT_OVER_PROGRAM: faults[k].erases_left = faults[k].count;
          FAULT_OVER_ERASE: faults[k].active = 0;
          default: ;
        endcase
      end
      cells[word] &= ~programmed;

      // Disturbed neighbours
      foreach (faults[k]) begin
        int victim = faults[k].word;
        int i = faults[k].bit_index;
        if (victim == word) continue;
        if (faults[k].kind == FAULT_WORD_LINE_PROGRAM && same_word_line(victim, word))
          cells[victim][i] = 1'b0;
        if (faults[k].kind == FAULT_BIT_LINE_PROGRAM && same_local_bit_line(
                victim, word
            ) && !data[i])
          cells[victim][i] = 1'b0;
        if (faults[k].kind == FAULT_SOURCE_LINE_PROGRAM && same_source_line(victim, word)
            && !data[i] && cells[victim] == '1)
          cells[victim][i] = 1'b0;
      end
    endfunction

    function void erase_sector(int sector);
      int base = sector * SECTOR_WORDS;
      for (int w = base; w < base + SECTOR_WORDS; w++) cells[w] = '1;

      foreach (faults[k]) begin
        int victim = faults[k].word;
        int i = faults[k].bit_index;
        int victim_sector = sector_of(victim);
        if (victim_sector == sector) begin
          case (faults[k].kind)
            FAULT_SLOW_PROGRAM: faults[k].pulses = 0;
            FAULT_OVER_ERASE: faults[k].active = 1;
            FAULT_OVER_PROGRAM: begin
              if (faults[k].erases_left > 1) begin
                faults[k].erases_left--;
                cells[victim][i] = 1'b0;
              end else begin
                faults[k].erases_left = 0;
              end
            end
            default: ;
          endcase
        end else begin
          if (faults[k].kind == FAULT_WORD_LINE_ERASE && victim_sector == (sector ^ 1))
            cells[victim][i] = 1'b1;
          if (faults[k].kind == FAULT_BIT_LINE_ERASE && (victim_sector & 1) == (sector & 1))
            cells[victim][i] = 1'b1;
        end
      end
    endfunction
  endclass

  // Bank state
  flash_timing_t timing[BANKS];
  flash_cells banks[BANKS];
  // Busy is forced high in every cycle below this one
  longint stuck_until[BANKS];
  flash_event_t pin_events[BANKS][$];
  int unsigned flash_errors = 0;

  // Test tasks. Verilator expands package functions at every call site, so
  // the bodies stay short.
  function automatic void init_bank(int bank);
    if (banks[bank] == null) banks[bank] = new();
    timing[bank] = default_timing();
    stuck_until[bank] = 0;
  endfunction

  function automatic void set_timing(int bank, flash_timing_t value);
    timing[bank] = value;
  endfunction

  function automatic void clear_pin_events();
    for (int b = 0; b < BANKS; b++) pin_events[b].delete();
  endfunction

  function automatic string timing_text(int bank);
    flash_timing_t t = timing[bank];
    string text = $sformatf(
        "A %0d, B %0d, Tsetup %0d, Trec %0d, Tprog %0d, Terase %0d",
        t.access,
        t.busy_latency,
        t.setup,
        t.recovery,
        t.program_time,
        t.erase_time
    );
    if (stuck_until[bank] > 0)
      text = {text, $sformatf(", busy held below cycle %0d", stuck_until[bank])};
    return text;
  endfunction

endpackage
