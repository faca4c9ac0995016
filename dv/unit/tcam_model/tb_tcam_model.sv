`timescale 1ps / 1ps

// TCAM model checks: entries, searches, timing, pin log, protocol and faults
module tb_tcam_model;

  import cmb_tb_pkg::*;

  localparam int TYPE = CMB_TYPE_H;
  localparam int W = cmb_type_width(TYPE);
  localparam int AW = cmb_type_addr_bits(TYPE);
  localparam int IN_STAGES = cmb_type_in_stages(TYPE);
  localparam int LATENCY = IN_STAGES + cmb_type_out_stages(TYPE);
  localparam int ENTRIES = 1 << AW;
  localparam int FIRST = CMB_SRAMS;

  typedef logic [W-1:0] entry_t;

  logic clk = 1'b0;
  int errors = 0;
  int checks = 0;

  always #1111 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Pins of both TCAMs, packed as on the top-level buses
  logic [CMB_TCAMS-1:0] me = '0;
  logic [CMB_TCAMS-1:0] we = '0;
  logic [CMB_TCAMS*AW-1:0] addr = '0;
  logic [CMB_TCAMS*W-1:0] wdata = '0;
  logic [CMB_TCAMS*W-1:0] rdata;
  logic [CMB_TCAMS-1:0] test = '1;
  logic [CMB_TCAMS-1:0] search = '0;
  logic [CMB_KEY_BUS_W-1:0] key = '0;
  logic [CMB_TCAMS-1:0] hit;
  logic [CMB_TCAMS-1:0] multi_hit;
  logic [CMB_INDEX_BUS_W-1:0] index;

  for (genvar t = 0; t < CMB_TCAMS; t++) begin : g_tcam
    cmb_tcam_model #(
        .INST(FIRST + t)
    ) u_tcam (
        .clk      (clk),
        .me       (me[t]),
        .we       (we[t]),
        .addr     (addr[t*AW+:AW]),
        .wdata    (wdata[t*W+:W]),
        .rdata    (rdata[t*W+:W]),
        .test     (test[t]),
        .search   (search[t]),
        .key      (key[t*CMB_KEY_W+:CMB_KEY_W]),
        .hit      (hit[t]),
        .multi_hit(multi_hit[t]),
        .index    (index[t*CMB_INDEX_W+:CMB_INDEX_W])
    );
  end

  // Entries as the bench expects them, without faults
  entry_t shadow[CMB_TCAMS][ENTRIES];

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      $display("TEST FAILED %s", what);
      errors++;
    end
  endfunction

  function automatic entry_t make_entry(key_t value, key_t care, bit valid);
    return {valid, care, value};
  endfunction

  function automatic entry_t exact(key_t value);
    return make_entry(value, '1, 1'b1);
  endfunction

  // Outcome of a search over the shadow entries, bit by bit
  function automatic void predict(input int t, input key_t search_key, output bit expect_hit,
                                  output bit expect_multi_hit, output index_t expect_index);
    int count = 0;
    expect_index = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      bit matches_key = shadow[t][entry][2*CMB_KEY_W];
      for (int k = 0; k < CMB_KEY_W; k++)
        if (shadow[t][entry][CMB_KEY_W+k] && shadow[t][entry][k] != search_key[k]) matches_key = 0;
      if (matches_key) begin
        if (count == 0) expect_index = index_t'(entry);
        count++;
      end
    end
    expect_hit = count > 0;
    expect_multi_hit = count > 1;
  endfunction

  // Pins
  task automatic set_pins(input int t, input bit access, input bit write, input int entry,
                          input entry_t data, input bit find, input key_t search_key);
    me[t] = access;
    we[t] = write;
    addr[t*AW+:AW] = AW'(entry);
    wdata[t*W+:W] = data;
    search[t] = find;
    key[t*CMB_KEY_W+:CMB_KEY_W] = search_key;
  endtask

  task automatic quiet(input int t);
    me[t] = 1'b0;
    we[t] = 1'b0;
    search[t] = 1'b0;
  endtask

  // Operations, each from a falling edge. A write has reached the array when
  // the task returns.
  task automatic write_entry(input int t, input int entry, input entry_t data);
    @(negedge clk);
    set_pins(t, 1'b1, 1'b1, entry, data, 1'b0, '0);
    @(negedge clk);
    quiet(t);
    repeat (IN_STAGES) @(negedge clk);
    shadow[t][entry] = data;
  endtask

  task automatic read_entry(input int t, input int entry, output entry_t data);
    @(negedge clk);
    set_pins(t, 1'b1, 1'b0, entry, '0, 1'b0, '0);
    @(negedge clk);
    quiet(t);
    repeat (LATENCY) @(negedge clk);
    data = rdata[t*W+:W];
  endtask

  // The search, its pin-log entry and the package's search function agree
  task automatic find(input int t, input key_t search_key, output bit found,
                      output bit found_multi, output index_t found_index);
    longint unsigned issued;
    bit function_hit, function_multi_hit;
    index_t function_index;
    pin_op_t entry;
    @(negedge clk);
    set_pins(t, 1'b0, 1'b0, 0, '0, 1'b1, search_key);
    issued = cycle;
    @(negedge clk);
    quiet(t);
    repeat (LATENCY) @(negedge clk);
    found = hit[t];
    found_multi = multi_hit[t];
    found_index = index[t*CMB_INDEX_W+:CMB_INDEX_W];
    tcam_search(FIRST + t, search_key, function_hit, function_multi_hit, function_index);
    check({function_hit, function_multi_hit, function_index} == {found, found_multi, found_index},
          $sformatf("tcam %0d key 'h%h: tcam_search gives %0d %0d %0d, pins %0d %0d %0d", t,
                    search_key, function_hit, function_multi_hit, function_index, found,
                    found_multi, found_index));
    if (test[t] !== 1'b1) return;
    if (pin_log[FIRST+t].size() == 0) begin
      check(0, $sformatf("tcam %0d search not logged", t));
      return;
    end
    entry = pin_log[FIRST+t][pin_log[FIRST+t].size()-1];
    check(entry.search && !entry.write && entry.key == search_key && entry.cycle == issued
          && entry.has_rdata && entry.rdata_cycle == issued + longint'(LATENCY)
          && entry.rdata == word_t'({found_index, found_multi, found}),
          $sformatf("tcam %0d search log: search %0d key 'h%h cycle %0d outcome %0d 'h%h at %0d",
                    t, entry.search, entry.key, entry.cycle, entry.has_rdata, entry.rdata,
                    entry.rdata_cycle));
  endtask

  task automatic expect_find(input int t, input key_t search_key, input bit expect_hit,
                             input bit expect_multi_hit, input index_t expect_index,
                             input string what);
    bit found, found_multi;
    index_t found_index;
    find(t, search_key, found, found_multi, found_index);
    check(found == expect_hit && found_multi == expect_multi_hit && found_index == expect_index,
          $sformatf("tcam %0d %s: key 'h%h gives hit %0d multi %0d index %0d, expected %0d %0d %0d",
                    t, what, search_key, found, found_multi, found_index, expect_hit,
                    expect_multi_hit, expect_index));
  endtask

  task automatic expect_predicted(input int t, input key_t search_key, input string what);
    bit expect_hit, expect_multi_hit;
    index_t expect_index;
    predict(t, search_key, expect_hit, expect_multi_hit, expect_index);
    expect_find(t, search_key, expect_hit, expect_multi_hit, expect_index, what);
  endtask

  // Every entry invalid with value and care 0, no faults
  task automatic blank();
    clear_faults();
    for (int t = 0; t < CMB_TCAMS; t++) begin
      mem_fill(FIRST + t, '0);
      foreach (shadow[t][entry]) shadow[t][entry] = '0;
    end
  endtask

  function automatic key_t random_key();
    return key_t'($urandom);
  endfunction

  // Shape, scrambling, storage, read and write
  task automatic test_entries();
    int bank, row, col, bit_index;
    int mismatches = 0;
    entry_t data;
    entry_t written[int];
    int inst = FIRST;

    check(inst_type(FIRST) == CMB_TYPE_H && inst_type(FIRST + 1) == CMB_TYPE_H,
          "positions 64 and 65 are type H");
    check(inst_width(inst) == 65 && inst_words(inst) == 256 && inst_rows(inst) == 256
          && inst_mux(inst) == 1 && inst_banks(inst) == 1 && inst_pcols(inst) == 65,
          "type H shape");
    for (int k = 0; k < CMB_KEY_W; k++) begin
      check(pcol(inst, k, 0) == 2 * k && pcol(inst, CMB_KEY_W + k, 0) == 2 * k + 1,
            $sformatf("paired interleave of key bit %0d", k));
    end
    check(pcol(inst, 64, 0) == 64, "valid on bit line 64");
    for (int line = 0; line < inst_pcols(inst); line++) begin
      pcol_to_bit(inst, line, bit_index, col);
      if (col != 0 || pcol(inst, bit_index, 0) != line) mismatches++;
      if (inverted(inst, line % 256, line)) mismatches++;
    end
    check(mismatches == 0, "bit lines map back to their data bits, none inverted");
    mismatches = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      log_to_phys(inst, entry, bank, row, col);
      if (bank != 0 || row != entry || col != 0 || phys_to_log(inst, 0, entry, 0) != entry)
        mismatches++;
    end
    check(mismatches == 0, "entry i is physical row i");

    // Writes and reads of whole entries
    blank();
    clear_pin_log();
    repeat (12) begin
      int entry = $urandom_range(ENTRIES - 1);
      written[entry] = W'(random_word(inst));
      write_entry(0, entry, written[entry]);
    end
    foreach (written[entry]) begin
      read_entry(0, entry, data);
      check(data == written[entry], $sformatf("entry %0d reads 'h%h, written 'h%h", entry, data,
                                               written[entry]));
      check(W'(mem_peek(inst, entry)) == written[entry], $sformatf("entry %0d peek", entry));
      check(W'(array_words[array_base[inst]+entry]) == written[entry],
            $sformatf("entry %0d stored on row %0d", entry, entry));
    end
    check(pin_log[inst].size() == 12 + written.size(), "log size");
    check(pin_log[inst][0].write && !pin_log[inst][0].search
          && pin_log[inst][0].mask == width_mask(inst), "write logged with a full mask");
    check(!pin_log[inst][12].write && !pin_log[inst][12].search && pin_log[inst][12].has_rdata
          && pin_log[inst][12].rdata_cycle == pin_log[inst][12].cycle + longint'(LATENCY),
          "read logged with its data");
    check(pin_log[FIRST+1].size() == 0, "other TCAM logs nothing");

    // The other TCAM keeps its own entries
    write_entry(1, 3, exact(32'h1234_5678));
    read_entry(0, 3, data);
    check(data == shadow[0][3], "TCAM 0 entry 3 unchanged by a write of TCAM 1");

    // Functional accesses and searches are counted, not logged
    clear_pin_log();
    clear_func_counts();
    test[0] = 1'b0;
    write_entry(0, 1, exact('0));
    read_entry(0, 1, data);
    expect_predicted(0, '0, "functional search");
    test[0] = 1'b1;
    check(pin_log[inst].size() == 0 && func_reads[inst] == 1 && func_writes[inst] == 1
          && func_searches[inst] == 1, "functional accesses counted");
  endtask

  // Exact and don't-care entries, valid bit, priority and multi-hit
  task automatic test_search();
    key_t value = 32'hC0DE_5EED;
    blank();
    clear_pin_log();
    expect_find(0, value, 0, 0, 0, "empty array");

    // Invalid entries never match, even with every care bit 0
    write_entry(0, 7, make_entry(value, '0, 1'b0));
    expect_find(0, value, 0, 0, 0, "invalid don't-care entry");

    // Exact entry
    write_entry(0, 40, exact(value));
    expect_find(0, value, 1, 0, 40, "exact entry");
    for (int k = 0; k < CMB_KEY_W; k += 5)
      expect_find(0, value ^ (key_t'(1) << k), 0, 0, 0, $sformatf("exact entry, key bit %0d", k));

    // Don't-care entry below it: the lowest match wins
    write_entry(0, 20, make_entry(32'h0000_5EED, 32'h0000_FFFF, 1'b1));
    expect_find(0, value, 1, 1, 20, "don't-care entry below the exact one");
    expect_find(0, 32'h1111_5EED, 1, 0, 20, "don't-care bits");
    expect_find(0, 32'h1111_5EEC, 0, 0, 0, "care bit 0 differs");

    // Every care bit 0 matches every key
    write_entry(0, 255, make_entry(random_key(), '0, 1'b1));
    expect_find(0, 32'h1111_5EEC, 1, 0, 255, "full don't-care at entry 255");
    expect_find(0, value, 1, 1, 20, "three matches");
    write_entry(0, 0, make_entry('0, '0, 1'b1));
    expect_find(0, random_key(), 1, 1, 0, "full don't-care at entry 0");
    write_entry(0, 0, make_entry('0, '0, 1'b0));
    write_entry(0, 20, '0);
    write_entry(0, 255, '0);
    expect_find(0, value, 1, 0, 40, "back to one match");

    // Random entries and keys against the bench's prediction, both TCAMs
    for (int t = 0; t < CMB_TCAMS; t++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        key_t care = random_key() | random_key();
        shadow[t][entry] = make_entry(random_key(), care, $urandom_range(3) != 0);
        mem_poke(FIRST + t, entry, word_t'(shadow[t][entry]));
      end
      repeat (8) begin
        int entry = $urandom_range(ENTRIES - 1);
        write_entry(t, entry, make_entry(random_key(), $urandom_range(1) == 1 ? '1 : random_key(),
                                         1'b1));
      end
      for (int n = 0; n < 200; n++) begin
        key_t search_key = random_key();
        int entry = $urandom_range(ENTRIES - 1);
        if (n % 2 == 0)
          search_key = (shadow[t][entry][CMB_KEY_W-1:0] & shadow[t][entry][2*CMB_KEY_W-1:CMB_KEY_W])
              | (search_key & ~shadow[t][entry][2*CMB_KEY_W-1:CMB_KEY_W]);
        expect_predicted(t, search_key, $sformatf("random search %0d", n));
      end
    end
  endtask

  // Search latency, holding of results and writes on the same edge
  task automatic test_timing();
    key_t first_key = 32'h0000_00A1;
    key_t second_key = 32'h0000_00B2;
    longint unsigned issued;
    blank();
    clear_pin_log();
    write_entry(0, 5, exact(first_key));
    write_entry(0, 9, exact(second_key));

    // A search sampled on edge E shows on the outputs from E + I + O
    expect_find(0, second_key, 1, 0, 9, "before the timed search");
    @(negedge clk);
    set_pins(0, 1'b0, 1'b0, 0, '0, 1'b1, first_key);
    issued = cycle;
    for (int edge_count = 1; edge_count <= LATENCY + 3; edge_count++) begin
      @(negedge clk);
      quiet(0);
      if (edge_count <= LATENCY)
        check(hit[0] && index[7:0] == 9, $sformatf("previous result %0d edges after", edge_count));
      else
        check(hit[0] && index[7:0] == 5, $sformatf("new result %0d edges after the search, index %0d",
                                                  edge_count, index[7:0]));
    end
    check(cycle == issued + longint'(LATENCY) + 3, "edge count of the timed search");

    // Back-to-back searches give one result a cycle
    @(negedge clk);
    set_pins(0, 1'b0, 1'b0, 0, '0, 1'b1, first_key);
    @(negedge clk);
    set_pins(0, 1'b0, 1'b0, 0, '0, 1'b1, second_key);
    @(negedge clk);
    set_pins(0, 1'b0, 1'b0, 0, '0, 1'b1, 32'hFFFF_FFFF);
    repeat (LATENCY - 1) @(negedge clk);
    quiet(0);
    check(hit[0] && index[7:0] == 5, "first of three back-to-back searches");
    @(negedge clk);
    check(hit[0] && index[7:0] == 9, "second of three back-to-back searches");
    @(negedge clk);
    check(!hit[0] && index[7:0] == 0, "third of three back-to-back searches");
    repeat (6) @(negedge clk);
    check(!hit[0] && !multi_hit[0] && index[7:0] == 0, "result held until the next search");

    // A write reaching the array on the search's array edge is not seen
    @(negedge clk);
    set_pins(0, 1'b1, 1'b1, 2, exact(first_key), 1'b1, first_key);
    @(negedge clk);
    set_pins(0, 1'b0, 1'b0, 0, '0, 1'b1, first_key);
    @(negedge clk);
    quiet(0);
    shadow[0][2] = exact(first_key);
    repeat (LATENCY - 1) @(negedge clk);
    check(hit[0] && !multi_hit[0] && index[7:0] == 5, "search beside the write misses it");
    @(negedge clk);
    check(hit[0] && multi_hit[0] && index[7:0] == 2, "search one edge later sees the write");
    begin
      int size = pin_log[FIRST].size();
      check(size >= 3 && pin_log[FIRST][size-3].write && pin_log[FIRST][size-2].search
            && pin_log[FIRST][size-3].cycle == pin_log[FIRST][size-2].cycle,
            "write logged before the search of its cycle");
    end

    // A read and a search in one cycle
    @(negedge clk);
    set_pins(0, 1'b1, 1'b0, 9, '0, 1'b1, second_key);
    @(negedge clk);
    quiet(0);
    repeat (LATENCY) @(negedge clk);
    check(rdata[W-1:0] == exact(second_key) && hit[0] && index[7:0] == 9,
          "read and search of one cycle");
  endtask

  typedef struct {
    longint unsigned due;
    bit              search;
    entry_t          data;
    bit              found;
    bit              found_multi;
    index_t          found_index;
  } expected_t;

  // Random operations on every edge, checked on every edge. A search takes
  // the entries as the writes of earlier edges left them.
  task automatic test_stream();
    expected_t pending[$];
    expected_t shown_search;
    expected_t shown_read;
    bit search_shown = 0;
    bit read_shown = 0;
    key_t values[4] = '{32'h0000_0000, 32'hFFFF_FFFF, 32'h1234_5678, 32'h8765_4321};
    blank();
    for (int n = 0; n < 2000; n++) begin
      int choice = $urandom_range(9);
      int entry = $urandom_range(15);
      bit access = choice < 6;
      bit write = choice < 4;
      bit find = choice >= 3;
      entry_t data = make_entry(values[$urandom_range(3)], $urandom_range(3) == 0 ? random_key() : '1,
                                $urandom_range(4) != 0);
      key_t search_key = values[$urandom_range(3)] ^ ($urandom_range(3) == 0 ? random_key() : '0);
      expected_t expected;

      @(negedge clk);

      // Outputs of the edge just past
      while (pending.size() > 0 && pending[0].due <= cycle - 1) begin
        if (pending[0].search) begin
          shown_search = pending[0];
          search_shown = 1;
        end else begin
          shown_read = pending[0];
          read_shown = 1;
        end
        void'(pending.pop_front());
      end
      if (search_shown)
        check({hit[0], multi_hit[0], index[7:0]}
              == {shown_search.found, shown_search.found_multi, shown_search.found_index},
              $sformatf("stream cycle %0d: outcome %0d %0d %0d, expected %0d %0d %0d", cycle,
                        hit[0], multi_hit[0], index[7:0], shown_search.found,
                        shown_search.found_multi, shown_search.found_index));
      if (read_shown)
        check(rdata[W-1:0] == shown_read.data,
              $sformatf("stream cycle %0d: read 'h%h, expected 'h%h", cycle, rdata[W-1:0],
                        shown_read.data));

      // Pins of the next edge, which samples at cycle
      set_pins(0, access, write, entry, data, find, search_key);
      if (find) begin
        expected = '{default: 0};
        expected.due = cycle + longint'(LATENCY);
        expected.search = 1;
        predict(0, search_key, expected.found, expected.found_multi, expected.found_index);
        pending.push_back(expected);
      end
      if (access && !write) begin
        expected = '{default: 0};
        expected.due = cycle + longint'(LATENCY);
        expected.data = shadow[0][entry];
        pending.push_back(expected);
      end
      if (write) shadow[0][entry] = data;
    end
    @(negedge clk);
    quiet(0);
    repeat (LATENCY + 1) @(negedge clk);
  endtask

  // Legal traffic raises no protocol error
  task automatic test_protocol();
    int errors_before = protocol_errors;
    blank();
    repeat (300) begin
      int t = $urandom_range(CMB_TCAMS - 1);
      @(negedge clk);
      set_pins(t, 1'($urandom_range(1)), 1'($urandom_range(1)), $urandom_range(ENTRIES - 1),
               W'(random_word(FIRST + t)), 1'($urandom_range(1)), random_key());
    end
    @(negedge clk);
    quiet(0);
    quiet(1);
    repeat (LATENCY + 1) @(negedge clk);
    check(protocol_errors == errors_before, $sformatf("%0d protocol errors on legal traffic",
                                               protocol_errors - errors_before));
  endtask

  // Unknown pins. A two-state simulator cannot hold X on a pin, so there
  // these checks fail.
  task automatic expect_flag(input string pin_text, input bit flagged);
    int errors_before = protocol_errors;
    @(negedge clk);
    repeat (2) @(negedge clk);
    check((protocol_errors != errors_before) == flagged,
          $sformatf("%s: %0d protocol errors, expected %0d", pin_text, protocol_errors - errors_before,
                    flagged));
    if (flagged)
      check(last_protocol_error.len() > 0, $sformatf("%s: error text", pin_text));
    quiet(0);
    addr[AW-1:0] = '0;
    wdata[W-1:0] = '0;
    key[CMB_KEY_W-1:0] = '0;
    @(negedge clk);
  endtask

  task automatic test_unknown_pins();
    protocol_errors_expected = 1;
    blank();
    me[0] = 1'bx;
    expect_flag("unknown me", 1);
    we[0] = 1'bx;
    expect_flag("unknown we", 1);
    me[0] = 1'b1;
    addr[0] = 1'bx;
    expect_flag("unknown address bit", 1);
    me[0] = 1'b1;
    we[0] = 1'b1;
    wdata[64] = 1'bx;
    expect_flag("unknown written valid bit", 1);
    search[0] = 1'bx;
    expect_flag("unknown search", 1);
    search[0] = 1'b1;
    key[17] = 1'bx;
    expect_flag("unknown key bit while searching", 1);
    key[17] = 1'bx;
    expect_flag("unknown key bit while not searching", 0);
    protocol_errors_expected = 0;
    protocol_errors = 0;
  endtask

  // Search-logic faults, each on its own
  task automatic test_search_faults();
    key_t value = 32'hA5A5_0F0F;
    string tcam = $sformatf("%0d", FIRST);

    // Comparator stuck at match
    blank();
    write_entry(0, 10, exact(value));
    add_fault_text({tcam, " comparator 10 7 match"});
    expect_find(0, value ^ 32'h80, 1, 0, 10, "comparator 10/7 at match, key bit 7 flipped");
    expect_find(0, value ^ 32'h40, 0, 0, 0, "comparator 10/7 at match, key bit 6 flipped");
    expect_find(0, value, 1, 0, 10, "comparator 10/7 at match, exact key");

    // Comparator stuck at mismatch, which a care bit of 0 masks
    blank();
    write_entry(0, 10, exact(value));
    add_fault_text({tcam, " comparator 10 7 mismatch"});
    expect_find(0, value, 0, 0, 0, "comparator 10/7 at mismatch");
    write_entry(0, 10, make_entry(value, ~32'h80, 1'b1));
    expect_find(0, value, 1, 0, 10, "comparator 10/7 at mismatch under a care bit of 0");
    expect_find(0, value ^ 32'h80, 1, 0, 10, "comparator 10/7 at mismatch, bit 7 flipped");

    // The last fault of a comparator decides
    blank();
    write_entry(0, 10, exact(value));
    add_fault_text({tcam, " comparator 10 7 match"});
    add_fault_text({tcam, " comparator 10 7 mismatch"});
    expect_find(0, value, 0, 0, 0, "comparator at match, then at mismatch");
    clear_faults();
    add_fault_text({tcam, " comparator 10 7 mismatch"});
    add_fault_text({tcam, " comparator 10 7 match"});
    expect_find(0, value ^ 32'h80, 1, 0, 10, "comparator at mismatch, then at match");

    // Match line stuck at match, valid or not
    blank();
    add_fault_text({tcam, " match_line 20 match"});
    expect_find(0, random_key(), 1, 0, 20, "match line 20 at match over an invalid entry");
    write_entry(0, 30, exact(value));
    expect_find(0, value, 1, 1, 20, "match line 20 at match and a real match");

    // Match line stuck at mismatch
    blank();
    write_entry(0, 30, exact(value));
    write_entry(0, 40, exact(value));
    add_fault_text({tcam, " match_line 30 mismatch"});
    expect_find(0, value, 1, 0, 40, "match line 30 at mismatch");

    // Index bits
    blank();
    write_entry(0, 0, exact(value));
    add_fault_text({tcam, " index_saf 3 1"});
    expect_find(0, value, 1, 0, 8, "index bit 3 at 1");
    expect_find(0, ~value, 0, 0, 8, "index bit 3 at 1 on a miss");
    clear_faults();
    write_entry(0, 0, '0);
    write_entry(0, 200, exact(value));
    add_fault_text({tcam, " index_saf 7 0"});
    expect_find(0, value, 1, 0, 72, "index bit 7 at 0");
    add_fault_text({tcam, " index_saf 7 1"});
    expect_find(0, value, 1, 0, 200, "index bit 7 at 0, then at 1");

    // Multi-hit
    blank();
    write_entry(0, 50, exact(value));
    add_fault_text({tcam, " multi_hit_saf 1"});
    expect_find(0, value, 1, 1, 50, "multi-hit at 1 on one match");
    expect_find(0, ~value, 0, 1, 0, "multi-hit at 1 on a miss");
    clear_faults();
    write_entry(0, 60, exact(value));
    add_fault_text({tcam, " multi_hit_saf 0"});
    expect_find(0, value, 1, 0, 50, "multi-hit at 0 on two matches");

    // A fault of one TCAM leaves the other alone
    blank();
    add_fault_text($sformatf("%0d match_line 5 match", FIRST + 1));
    expect_find(0, value, 0, 0, 0, "fault of TCAM 1 seen from TCAM 0");
    expect_find(1, value, 1, 0, 5, "fault of TCAM 1");
    clear_faults();
  endtask

  // Stored-cell primitives, placed by bit line through the paired interleave
  task automatic test_cell_faults();
    key_t value = 32'h3C3C_9696;
    string tcam = $sformatf("%0d", FIRST);
    entry_t data;

    // Care cell of key bit 7 (bit line 15) stuck at 0
    blank();
    add_fault_text({tcam, " saf 0 50 15 0"});
    write_entry(0, 50, exact(value));
    read_entry(0, 50, data);
    check(data == (exact(value) & ~(entry_t'(1) << 39)), $sformatf("care cell stuck reads 'h%h",
                                                                  data));
    expect_find(0, value ^ 32'h80, 1, 0, 50, "care cell of bit 7 stuck at 0");
    expect_find(0, value ^ 32'h40, 0, 0, 0, "care cell of bit 7 stuck at 0, bit 6 flipped");

    // Value cell of key bit 7 (bit line 14) stuck at 1
    blank();
    add_fault_text({tcam, " saf 0 60 14 1"});
    write_entry(0, 60, exact('0));
    read_entry(0, 60, data);
    check(data == (exact('0) | entry_t'(32'h80)), "value cell stuck reads back");
    expect_find(0, '0, 0, 0, 0, "value cell of bit 7 stuck at 1, key 0");
    expect_find(0, 32'h80, 1, 0, 60, "value cell of bit 7 stuck at 1, key bit 7");

    // Valid cell (bit line 64) stuck at 0
    blank();
    add_fault_text({tcam, " saf 0 70 64 0"});
    write_entry(0, 70, exact(value));
    expect_find(0, value, 0, 0, 0, "valid cell stuck at 0");

    // Value cell of bit 3 forced to 1 while its care cell east of it holds 1
    blank();
    add_fault_text({tcam, " cfst 0 80 6 e 1 1"});
    write_entry(0, 80, exact('0));
    expect_find(0, '0, 0, 0, 0, "cfst from the care cell, key 0");
    expect_find(0, 32'h8, 1, 0, 80, "cfst from the care cell, key bit 3");
    write_entry(0, 80, make_entry('0, ~32'h8, 1'b1));
    expect_find(0, '0, 1, 0, 80, "cfst released by a care bit of 0");

    // Valid cell that cannot rise
    blank();
    add_fault_text({tcam, " tf 0 90 64 up"});
    write_entry(0, 90, exact(value));
    expect_find(0, value, 0, 0, 0, "valid cell with a rising transition fault");

    // Valid cell of entry 101 cleared when the valid cell north of it rises
    blank();
    add_fault_text({tcam, " cfid 0 101 64 n up 0"});
    write_entry(0, 101, exact(value));
    expect_find(0, value, 1, 0, 101, "cfid victim errors_before its aggressor rises");
    write_entry(0, 100, exact(~value));
    expect_find(0, value, 0, 0, 0, "cfid victim after the valid cell north of it rose");

    // A search does not disturb a read-destructive cell, a read does
    blank();
    add_fault_text({tcam, " rdf 0 110 20 0"});
    write_entry(0, 110, exact('0));
    expect_find(0, '0, 1, 0, 110, "rdf cell after one search");
    expect_find(0, '0, 1, 0, 110, "rdf cell after two searches");
    read_entry(0, 110, data);
    check(data == exact(32'h400), $sformatf("rdf read returns 'h%h", data));
    expect_find(0, '0, 0, 0, 0, "rdf cell after a read, key 0");
    expect_find(0, 32'h400, 1, 0, 110, "rdf cell after a read, key bit 10");

    // A write of entry 120 lands on entry 121 instead
    blank();
    add_fault_text({tcam, " af 120 121 instead"});
    write_entry(0, 120, exact(value));
    expect_find(0, value, 1, 0, 121, "address decoder fault");
    clear_faults();
  endtask

  task automatic test_fault_file();
    string path;
    if (!$value$plusargs("fault_dir=%s", path)) path = "dv/tests/cases";
    clear_faults();
    load_fault_file({path, "/tcam_search.flt"});
    check(faults[FIRST].size() == 6 && faults[FIRST+1].size() == 4 && fault_count() == 10,
          $sformatf("tcam_search.flt gave %0d and %0d faults", faults[FIRST].size(),
                    faults[FIRST+1].size()));
    if (faults[FIRST].size() == 6) begin
      check(faults[FIRST][0].kind == FAULT_COMPARATOR && faults[FIRST][0].row == 3
            && faults[FIRST][0].bit_index == 31 && faults[FIRST][0].value == 1, "comparator line");
      check(faults[FIRST][1].kind == FAULT_COMPARATOR && faults[FIRST][1].value == 0,
            "comparator at mismatch");
      check(faults[FIRST][2].kind == FAULT_MATCH_LINE && faults[FIRST][2].row == 255
            && faults[FIRST][2].value == 0, "match line");
      check(faults[FIRST][3].kind == FAULT_INDEX && faults[FIRST][3].bit_index == 7
            && faults[FIRST][3].value == 1, "index bit");
      check(faults[FIRST][4].kind == FAULT_MULTI_HIT && faults[FIRST][4].value == 0, "multi-hit");
      check(faults[FIRST][5].kind == FAULT_SAF && faults[FIRST][5].bit_index == 32 + 5,
            "stored cell by bit line");
    end
    clear_faults();
  endtask

  initial begin
    string test_name = "all";
    void'($value$plusargs("test=%s", test_name));
    init_arrays();
    repeat (4) @(negedge clk);
    if (test_name == "all" || test_name == "entries") test_entries();
    if (test_name == "all" || test_name == "search") test_search();
    if (test_name == "all" || test_name == "timing") test_timing();
    if (test_name == "all" || test_name == "stream") test_stream();
    if (test_name == "all" || test_name == "protocol") test_protocol();
    if (test_name == "unknown_pins") test_unknown_pins();
    if (test_name == "all" || test_name == "search_faults") test_search_faults();
    if (test_name == "all" || test_name == "cell_faults") test_cell_faults();
    if (test_name == "all" || test_name == "fault_file") test_fault_file();
    $display("%0d checks", checks);
    if (checks == 0) $display("TEST FAILED no check ran for test %s", test_name);
    else if (errors == 0 && protocol_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors, %0d protocol errors", errors, protocol_errors);
    $finish;
  end

endmodule
