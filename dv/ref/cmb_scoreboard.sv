// Pin-level scoreboard: predicted operation stream against the memory pins
// Model arithmetic runs on int and narrows into register fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package cmb_scoreboard;
  import cmb_ref_pkg::*;

  string test_name = "unnamed";
  int unsigned seed;

  // Results of the latest check
  string mismatch;
  longint unsigned stall_cycles;
  longint unsigned first_pin_cycle;
  longint unsigned pass_first_pin[$];
  longint unsigned pass_last_pin[$];

  function automatic string word_text(word_t value, int width);
    return $sformatf("%0d'h%0h", width, value & width_mask(width));
  endfunction

  function automatic void report(int instance_index, longint unsigned cycle, string expected,
                                 string seen);
    if (mismatch != "") return;
    mismatch = $sformatf("test %s, seed %0d, instance %0d, cycle %0d: expected %s, seen %s",
                         test_name, seed, instance_index, cycle, expected, seen);
    $display("scoreboard: %s", mismatch);
  endfunction

  function automatic string slot_text(slot_t s, int unsigned addr);
    return $sformatf("%s e%0d o%0d n%0d addr 'h%0h (b%0d r%0d c%0d)", s.write ? "write" : "read",
                     s.element, s.operation, s.repeat_index, addr, s.bank, s.row, s.col);
  endfunction

  function automatic string pin_text(cmb_tb_pkg::pin_op_t op);
    if (op.search) return $sformatf("search key 'h%08h at cycle %0d", op.key, op.cycle);
    return $sformatf("%s addr 'h%0h at cycle %0d", op.write ? "write" : "read", op.addr,
                     op.cycle);
  endfunction

  function automatic string expect_text(slot_t s, pin_expect_t x);
    if (x.search)
      return $sformatf("search e%0d o%0d n%0d entry 'h%0h key 'h%08h", s.element, s.operation,
                       s.repeat_index, x.addr, x.key);
    return slot_text(s, x.addr);
  endfunction

  // Outcome word of a logged search, which the TCAM model keeps in rdata
  function automatic outcome_t op_outcome(cmb_tb_pkg::pin_op_t op);
    return op.rdata[OUTCOME_W-1:0];
  endfunction

  // A logged operation against the predicted one: the kind, and the address
  // of a read or write or the key of a search
  function automatic bit op_matches(cmb_tb_pkg::pin_op_t op, pin_expect_t x);
    if (op.search != x.search) return 0;
    if (x.search) return op.key == x.key;
    return op.write == x.write && op.addr == x.addr;
  endfunction

  // Failing bits of a compared read or search, from what the memory model
  // returned
  function automatic word_t observed_fail_bits(cmb_tb_pkg::pin_op_t op, pin_expect_t x,
                                               int width);
    word_t bits = '0;
    if (x.search) return search_fail_bits(x, op_outcome(op));
    for (int i = 0; i < width; i++) if (op.rdata[i] !== x.expected[i]) bits[i] = 1'b1;
    return bits;
  endfunction

  // Outcome that a search of a TCAM bus position returns now, from its
  // stored contents and its faults
  function automatic outcome_t predict_search(int position, bit [KEY_W-1:0] key);
    bit hit, multi_hit;
    cmb_tb_pkg::index_t index;
    cmb_tb_pkg::tcam_search(position, key, hit, multi_hit, index);
    return outcome_word(hit, multi_hit, index);
  endfunction

  // Loggable operations of an element: compared reads in a diagnosis element
  function automatic int loggable(element_t e);
    int n = 0;
    if (!e.diagnosis) return 0;
    for (int k = 0; k < e.op_count; k++) if (e.ops[k][0] && e.ops[k][2]) n++;
    return n;
  endfunction

  // An ideal sequencer and collar in place of the RTL: the plan's operations
  // go straight into the memory models' arrays and the pin logs, with read
  // data from the array and search outcomes from the TCAM's contents and
  // faults at that point, so check_run then predicts what a run of the plan
  // reports. Transparent writes take the base of the address.
  function automatic void play_plan(run_plan plan, data_table table_);
    word_t base[COLLARS_MAX];
    cmb_tb_pkg::clear_pin_log();
    foreach (plan.passes[p]) begin
      longint unsigned issue = plan.passes[p].begin_cycle + 3;
      int mem_type = plan.passes[p].mem_type;
      word_t all = width_mask(type_shape(mem_type).width);
      foreach (plan.passes[p].slots[k]) begin
        slot_t s = plan.passes[p].slots[k];
        pin_expect_t x;
        if (s.pause) begin
          issue += s.count;
          continue;
        end
        x = pin_expect(table_, plan.cfg, mem_type, s);
        for (int c = 0; c < COLLARS_MAX; c++) begin
          int position;
          cmb_tb_pkg::pin_op_t op;
          if (!plan.passes[p].active[c]) continue;
          position = inst_position(plan.cfg.group, c);
          op = '{default: 0};
          op.cycle = issue + 1;
          if (x.search) begin
            op.search = 1'b1;
            op.key = x.key;
            op.has_rdata = 1'b1;
            op.rdata = word_t'(predict_search(position, x.key));
          end else if (s.write) begin
            op.write = 1'b1;
            op.addr = x.addr;
            op.wdata = plan.passes[p].transparent ? base[c] ^ (s.polarity ? all : '0) : x.wdata;
            op.mask = plan.passes[p].transparent ? all : x.mask;
            cmb_tb_pkg::array_write(position, op.addr, op.wdata, op.mask, op.cycle);
          end else begin
            op.addr = x.addr;
            op.has_rdata = 1'b1;
            op.rdata = cmb_tb_pkg::array_read(position, op.addr, op.cycle);
            if (s.first) base[c] = op.rdata ^ (s.polarity ? all : '0);
          end
          cmb_tb_pkg::pin_log[position].push_back(op);
        end
        issue++;
      end
    end
  endfunction

  // Walk the plan against the pin logs of the plan's group and feed the read
  // data to the model. Returns 1 when every operation matched.
  function automatic bit check_run(run_plan plan, group_model model, data_table table_);
    int group = plan.cfg.group;
    int next[COLLARS_MAX];
    longint signed offset;
    bit aligned = 0;
    int loggable_ops[$];

    mismatch = "";
    stall_cycles = 0;
    pass_first_pin.delete();
    pass_last_pin.delete();
    foreach (plan.program_elements[e]) loggable_ops.push_back(loggable(plan.program_elements[e]));
    foreach (next[c]) next[c] = 0;

    // Skipped collars must stay on their functional port
    for (int c = 0; c < plan.cfg.collars; c++) begin
      int position = inst_position(group, c);
      if (!plan.valid_map[c] && cmb_tb_pkg::pin_log[position].size() != 0) begin
        report(position, cmb_tb_pkg::pin_log[position][0].cycle, "no operation",
               pin_text(cmb_tb_pkg::pin_log[position][0]));
        return 0;
      end
    end

    model.start_run(plan);
    foreach (plan.passes[p]) begin
      pass_t pass = plan.passes[p];
      int mem_type = pass.mem_type;
      shape_t shape = type_shape(mem_type);
      word_t all = width_mask(shape.width);
      longint unsigned issue = pass.begin_cycle + 3;
      longint unsigned test_cycle = 0;
      longint unsigned first_pin = 0;
      longint unsigned last_pin = 0;
      bit first_seen = 0;

      foreach (pass.slots[k]) begin
        slot_t s = pass.slots[k];
        pin_expect_t x;
        bit group_start;
        if (s.sigcheck)
          for (int c = 0; c < COLLARS_MAX; c++) if (pass.active[c]) model.signature_check(c);
        if (s.pause) begin
          issue += s.count;
          test_cycle += s.count;
          continue;
        end
        x = pin_expect(table_, plan.cfg, mem_type, s);
        group_start = s.operation == 0 && loggable_ops[s.element] > 0;
        for (int c = 0; c < COLLARS_MAX; c++) begin
          cmb_tb_pkg::pin_op_t op;
          longint unsigned want;
          int instance_index;
          if (!pass.active[c]) continue;
          instance_index = inst_position(group, c);

          // Transparent writes and compares take the base in place of the background
          if (pass.transparent) begin
            x.wdata = model.collars[c].base_word(s.polarity);
            x.mask = all;
            x.expected = x.wdata;
          end
          if (next[c] >= cmb_tb_pkg::pin_log[instance_index].size()) begin
            report(instance_index, issue + 1 + offset, expect_text(s, x), "no operation");
            return 0;
          end
          op = cmb_tb_pkg::pin_log[instance_index][next[c]];
          next[c]++;
          if (!aligned) begin
            offset = longint'(op.cycle) - longint'(issue + 1);
            first_pin_cycle = op.cycle;
            aligned = 1;
          end
          want = issue + 1 + offset;

          // Credit stalls fall only before the first operation of an address group
          if (op.cycle > want && group_start) begin
            stall_cycles += op.cycle - want;
            offset += op.cycle - want;
            want = op.cycle;
          end
          if (op.cycle != want) begin
            report(instance_index, op.cycle, $sformatf("%s at cycle %0d", expect_text(s, x), want),
                   pin_text(op));
            return 0;
          end
          if (!op_matches(op, x)) begin
            report(instance_index, op.cycle, expect_text(s, x), pin_text(op));
            return 0;
          end
          if (x.search) begin
            if (s.compare && !op.has_rdata) begin
              report(instance_index, op.cycle, "search outcome", "none");
              return 0;
            end
            if (s.compare) void'(model.observe_search(c, s, x, op_outcome(op)));
          end else if (x.write) begin
            word_t written = shape.bit_mask ? x.mask : all;
            if (shape.bit_mask && (op.mask & all) !== x.mask) begin
              report(instance_index, op.cycle, {"mask ", word_text(x.mask, shape.width)},
                     {"mask ", word_text(op.mask, shape.width)});
              return 0;
            end
            if (((op.wdata ^ x.wdata) & written) !== '0) begin
              report(instance_index, op.cycle,
                     {"wdata ", word_text(x.wdata & written, shape.width)},
                     {"wdata ", word_text(op.wdata & written, shape.width)});
              return 0;
            end
          end else if (s.compare || pass.transparent) begin
            if (!op.has_rdata) begin
              report(instance_index, op.cycle, "read data", "none");
              return 0;
            end
            if (!pass.transparent) model.observe_read(c, s, test_cycle, x.addr, x.expected, op.rdata);
            else if (pass.predict) model.observe_prediction_read(c, s, op.rdata);
            else model.observe_test_read(c, s, x.addr, op.rdata);
          end
          model.collars[c].receive(s, pass.transparent);
          if (!first_seen) first_pin = op.cycle;
          first_seen = 1;
          last_pin = op.cycle;
        end
        issue++;
        test_cycle++;
      end
      pass_first_pin.push_back(first_pin);
      pass_last_pin.push_back(last_pin);
      model.end_pass(pass);
    end
    model.end_run();

    // Nothing beyond the predicted stream
    for (int c = 0; c < plan.cfg.collars; c++) begin
      int position = inst_position(group, c);
      if (next[c] < cmb_tb_pkg::pin_log[position].size()) begin
        report(position, cmb_tb_pkg::pin_log[position][next[c]].cycle, "no further operation",
               pin_text(cmb_tb_pkg::pin_log[position][next[c]]));
        return 0;
      end
    end
    return 1;
  endfunction

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
