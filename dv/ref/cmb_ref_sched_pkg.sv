// Scheduler model: demand, launch cycles, rejection, abort and the run summary
// Model arithmetic runs on int and narrows into register fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package cmb_ref_sched_pkg;
  import cmb_ref_pkg::*;

  localparam int CONTROLLERS = 5;
  localparam int FLASH_CONTROLLER = 4;
  // Weights of the 64 SRAMs, the flash banks (64, 65) and the TCAMs (66, 67)
  localparam int MEMORIES = 68;
  localparam int WEIGHT_WORDS = 17;

  // Launch timing, counted from the start write W at the register port
  localparam int FIRST_DECISION = 3;
  localparam int REJECT_CYCLE = 2;
  localparam int END_AFTER_DONE = 2;
  localparam int FREE_AFTER_DONE = 2;
  localparam int SEQ_FIRST_SLOT = 5;
  localparam int FLASH_TEST_RISE = 2;
  // A flash bank with nothing to wait for is released at a + 2, and one
  // still in the busy wait of its first step (busy low from S + 2) at S + 5
  localparam int FLASH_ABORT_RELEASE = 2;
  localparam int FLASH_START_RELEASE = 5;
  localparam longint UNKNOWN = -1;

  typedef bit [7:0] weight_table_t[MEMORIES];

  // Demand
  function automatic int sequencer_demand(int group, collar_mask_t enabled, bit sequential,
                                          weight_table_t weight);
    int per_type[TYPES];
    int largest = 0;
    foreach (per_type[t]) per_type[t] = 0;
    for (int c = 0; c < group_collars(group); c++) begin
      int w = weight[weight_number(group, c)];
      if (!enabled[c]) continue;
      if (sequential) begin
        if (w > largest) largest = w;
      end else begin
        per_type[collar_type(group, c)] += w;
      end
    end
    if (!sequential) foreach (per_type[t]) if (per_type[t] > largest) largest = per_type[t];
    return largest;
  endfunction

  // A held bank (fl_test high in W) counts in parallel and, as a sum, in series
  function automatic int flash_demand(bit [2:0] fl_ctrl, weight_table_t weight,
                                      bit [1:0] held = 2'b00);
    bit [1:0] counted = fl_ctrl[1:0] | held;
    int bank0 = counted[0] ? weight[64] : 0;
    int bank1 = counted[1] ? weight[65] : 0;
    if (fl_ctrl[2] && held == 0) return bank0 > bank1 ? bank0 : bank1;
    return bank0 + bank1;
  endfunction

  function automatic int held_weight(bit [1:0] held, weight_table_t weight);
    return (held[0] ? int'(weight[64]) : 0) + (held[1] ? int'(weight[65]) : 0);
  endfunction

  // Writes between runs that would take the budget below the held banks
  function automatic bit budget_write_refused(bit [31:0] value, bit [1:0] held,
                                              weight_table_t weight);
    return int'(value[15:0]) < held_weight(held, weight);
  endfunction

  function automatic bit weight16_write_refused(bit [31:0] present, bit [31:0] value,
                                                bit [1:0] held);
    return (held[0] && value[7:0] != present[7:0]) || (held[1] && value[15:8] != present[15:8]);
  endfunction

  function automatic bit [31:0] weight_word(weight_table_t weight, int index);
    bit [31:0] value = '0;
    for (int k = 0; k < 4; k++)
      if (4 * index + k < MEMORIES) value[8*k+:8] = weight[4*index+k];
    return value;
  endfunction

  // Largest I + O over the memory types of a group's whole row, which sets
  // the end of an aborted sequencer
  function automatic int group_latency(int group);
    int largest = 0;
    for (int c = 0; c < group_collars(group); c++)
      if (latency(collar_type(group, c)) > largest) largest = latency(collar_type(group, c));
    return largest;
  endfunction

  // Sequencer timing from its start S, taken from a run plan: first and last
  // operation at the pins, ctrl_done, and the last operation issued by a
  // given cycle. An empty plan ends in S + 2.
  class sequencer_timing;
    run_plan plan;
    longint first_op;
    longint last_op;
    longint done;

    function new(run_plan plan);
      this.plan = plan;
      first_op = UNKNOWN;
      last_op = UNKNOWN;
      foreach (plan.passes[p]) begin
        longint issue = plan.passes[p].begin_cycle + 3;
        foreach (plan.passes[p].slots[s]) begin
          if (!plan.passes[p].slots[s].pause) begin
            if (first_op < 0) first_op = issue + 1;
            last_op = issue + 1;
          end
          issue += plan.passes[p].slots[s].count;
        end
      end
      done = plan.done_cycle;
    endfunction

    // Pin cycle, from S, of the last operation issued at or before the
    // issue cycle limit, or UNKNOWN when none was
    function longint last_op_by(longint limit);
      longint found = UNKNOWN;
      foreach (plan.passes[p]) begin
        longint issue = plan.passes[p].begin_cycle + 3;
        if (issue > limit) break;
        foreach (plan.passes[p].slots[s]) begin
          if (issue > limit) return found;
          if (!plan.passes[p].slots[s].pause) found = issue + 1;
          issue += plan.passes[p].slots[s].count;
        end
      end
      return found;
    endfunction
  endclass

  // One run of the scheduler. The test fills in the request, the demands,
  // what each controller reports when it ends on its own, the start write W
  // and the abort write A at the register port, and for each controller
  // either its run length from S to ctrl_done (sequencers, and a flash run
  // that times out) or the ctrl_done seen at the pins (the flash release).
  // When a flash bank is held, the test also gives the bank weights and the
  // bank's fl_test spans at the pins. plan() then gives every launch
  // decision, start, end and the run's end.
  class sched_model;
    int budget = 16'hFFFF;
    int bank_weight[FLASH_BANKS];
    longint bank_rise[FLASH_BANKS][$];
    longint bank_fall[FLASH_BANKS][$];
    bit parallel;
    bit [4:0] request;
    int demand[CONTROLLERS];
    bit end_fail[CONTROLLERS];
    bit end_error[CONTROLLERS];
    bit abort_fail[CONTROLLERS];
    bit irq_enable;

    longint start_write = UNKNOWN;
    longint abort_write = UNKNOWN;
    longint run_length[CONTROLLERS];
    longint pin_done[CONTROLLERS];
    longint abort_length[CONTROLLERS];

    bit [4:0] rejected;
    bit [4:0] launched;
    bit [4:0] aborted;
    bit [4:0] end_unknown;
    longint decision[CONTROLLERS];
    longint start_at[CONTROLLERS];
    longint done_at[CONTROLLERS];
    longint run_end;
    int launch_cause[CONTROLLERS];
    int launch_bank[CONTROLLERS];
    int order[$];

    function new();
      foreach (bank_weight[b]) bank_weight[b] = 0;
      foreach (demand[n]) begin
        demand[n] = 0;
        end_fail[n] = 0;
        end_error[n] = 0;
        abort_fail[n] = 0;
        run_length[n] = UNKNOWN;
        pin_done[n] = UNKNOWN;
        abort_length[n] = UNKNOWN;
      end
    endfunction

    function longint normal_done(int n);
      if (run_length[n] >= 0) return start_at[n] + run_length[n];
      return pin_done[n];
    endfunction

    // fl_test of bank b high from rise up to fall - 1 (fall UNKNOWN: still high)
    function void add_bank_span(int b, longint rise, longint fall);
      bank_rise[b].push_back(rise);
      bank_fall[b].push_back(fall);
    endfunction

    function bit bank_high(int b, longint t);
      foreach (bank_rise[b][k])
        if (bank_rise[b][k] <= t && (bank_fall[b][k] < 0 || t < bank_fall[b][k])) return 1;
      return 0;
    endfunction

    function bit [1:0] held_at(longint t);
      bit [1:0] held;
      for (int b = 0; b < FLASH_BANKS; b++) held[b] = bank_high(b, t);
      return held;
    endfunction

    // Weight of the held banks charged in decision t: fl_test high in t - 2,
    // except while the flash controller's demand covers them (L + 1 to D + 1)
    function int charged(longint t, output bit [1:0] banks);
      int sum = 0;
      banks = '0;
      if (launched[FLASH_CONTROLLER] && t > decision[FLASH_CONTROLLER]
          && (done_at[FLASH_CONTROLLER] < 0 || t <= done_at[FLASH_CONTROLLER] + 1))
        return 0;
      for (int b = 0; b < FLASH_BANKS; b++)
        if (bank_high(b, t - 2)) begin
          banks[b] = 1'b1;
          sum += bank_weight[b];
        end
      return sum;
    endfunction

    // Demand held in decision cycle t
    function int held(longint t, output bit [4:0] holders);
      int sum = 0;
      holders = '0;
      for (int n = 0; n < CONTROLLERS; n++) begin
        if (!launched[n] || decision[n] >= t) continue;
        if (done_at[n] >= 0 && t > done_at[n] + 1) continue;
        holders[n] = 1'b1;
        sum += demand[n];
      end
      return sum;
    endfunction

    function void plan();
      bit [4:0] pending = '0;
      longint t = start_write + FIRST_DECISION;
      longint last_done = UNKNOWN;
      bit abort_in_run = abort_write >= 0;
      rejected = '0;
      launched = '0;
      aborted = '0;
      end_unknown = '0;
      order.delete();
      foreach (decision[n]) begin
        decision[n] = UNKNOWN;
        start_at[n] = UNKNOWN;
        done_at[n] = UNKNOWN;
        launch_cause[n] = -1;
        launch_bank[n] = -1;
      end

      // Over the whole budget, rejected in W + 2
      for (int n = 0; n < CONTROLLERS; n++) begin
        if (!request[n]) continue;
        if (demand[n] > budget) rejected[n] = 1'b1;
        else pending[n] = 1'b1;
      end

      // An abort at W + 2 comes before the first decision
      if (abort_in_run && abort_write < start_write + FIRST_DECISION) begin
        rejected |= pending;
        run_end = abort_write + END_AFTER_DONE;
        return;
      end

      // One decision a cycle until nothing is pending or the abort arrives
      while (pending != 0 && !(abort_in_run && t >= abort_write)) begin
        bit [4:0] holders;
        bit [1:0] banks;
        int sum = held(t, holders);
        int bank_sum = charged(t, banks);
        int chosen = -1;
        longint next = UNKNOWN;
        // The flash controller's demand already holds the banks charged here
        for (int n = 0; n < CONTROLLERS && chosen < 0; n++) begin
          int beside = n == FLASH_CONTROLLER ? 0 : bank_sum;
          if (!pending[n]) continue;
          if ((parallel || holders == 0) && sum + beside + demand[n] <= budget) chosen = n;
          if (!parallel) break;
        end
        if (chosen >= 0) begin
          pending[chosen] = 1'b0;
          launched[chosen] = 1'b1;
          decision[chosen] = t;
          start_at[chosen] = t + 1;
          done_at[chosen] = normal_done(chosen);
          if (done_at[chosen] < 0) end_unknown[chosen] = 1'b1;
          order.push_back(chosen);
          for (int m = 0; m < CONTROLLERS; m++)
            if (launched[m] && m != chosen && done_at[m] >= 0 && done_at[m] + FREE_AFTER_DONE == t
                && launch_cause[chosen] < 0 && t > start_write + FIRST_DECISION)
              launch_cause[chosen] = m;
          for (int b = 0; b < FLASH_BANKS; b++)
            foreach (bank_fall[b][k])
              if (bank_fall[b][k] >= 0 && bank_fall[b][k] + FREE_AFTER_DONE == t
                  && t > start_write + FIRST_DECISION)
                launch_bank[chosen] = b;
          t++;
          continue;
        end

        // Nothing fits: the next decision that can differ follows an end
        for (int n = 0; n < CONTROLLERS; n++) begin
          longint free_at;
          if (!holders[n] || done_at[n] < 0) continue;
          free_at = done_at[n] + FREE_AFTER_DONE;
          if (free_at > t && (next < 0 || free_at < next)) next = free_at;
        end
        // or a release, R + 2 of a charged bank
        for (int b = 0; b < FLASH_BANKS; b++)
          foreach (bank_fall[b][k]) begin
            longint free_at;
            if (!banks[b] || bank_fall[b][k] < 0) continue;
            free_at = bank_fall[b][k] + FREE_AFTER_DONE;
            if (free_at > t && (next < 0 || free_at < next)) next = free_at;
          end
        if (next < 0) break;
        t = next;
      end

      // A controller kept waiting by a bank that is never released stays
      // pending until an abort
      if (pending != 0 && !abort_in_run && end_unknown == 0) begin
        end_unknown |= pending;
        run_end = UNKNOWN;
        return;
      end

      // The abort stops every started controller that has not ended and
      // rejects the pending ones
      if (abort_in_run) begin
        for (int n = 0; n < CONTROLLERS; n++) begin
          if (!launched[n]) continue;
          if (done_at[n] >= 0 && done_at[n] <= abort_write) continue;
          aborted[n] = 1'b1;
          end_unknown[n] = 1'b0;
          if (abort_length[n] >= 0) done_at[n] = abort_write + abort_length[n];
          else done_at[n] = pin_done[n];
          if (done_at[n] < 0) end_unknown[n] = 1'b1;
        end
      end
      rejected |= pending;

      // End of the run
      for (int n = 0; n < CONTROLLERS; n++)
        if (launched[n] && done_at[n] > last_done) last_done = done_at[n];
      if (abort_in_run && abort_write > last_done) last_done = abort_write;
      if (launched == 0 && !abort_in_run) last_done = start_write + FIRST_DECISION - 1;
      run_end = end_unknown != 0 ? UNKNOWN : last_done + END_AFTER_DONE;
    endfunction

    // Summary bits at the end of the run
    function bit [4:0] done_bits();
      return launched;
    endfunction

    function bit [4:0] fail_bits();
      bit [4:0] bits = '0;
      for (int n = 0; n < CONTROLLERS; n++)
        if (launched[n]) bits[n] = aborted[n] ? abort_fail[n] : end_fail[n];
      return bits;
    endfunction

    function bit [4:0] error_bits();
      bit [4:0] bits = rejected;
      for (int n = 0; n < CONTROLLERS; n++)
        if (launched[n] && (aborted[n] || end_error[n])) bits[n] = 1'b1;
      return bits;
    endfunction

    function bit fail();
      return fail_bits() != 0 || error_bits() != 0;
    endfunction

    // SCHED_STATUS without the repair bits 5:4
    function bit [31:0] status_word();
      bit [31:0] w = '0;
      w[1] = 1'b1;
      w[2] = fail();
      w[3] = error_bits() != 0;
      w[12:8] = done_bits();
      w[20:16] = fail_bits();
      w[28:24] = error_bits();
      return w;
    endfunction

    function string text();
      string s = $sformatf("%s budget %0d request 'h%02h, W %0d:", parallel ? "parallel" : "series",
                           budget, request, start_write);
      if (abort_write >= 0) s = {s, $sformatf(" abort at W + %0d,", abort_write - start_write)};
      for (int n = 0; n < CONTROLLERS; n++) begin
        if (!request[n]) continue;
        s = {s, $sformatf(" c%0d demand %0d", n, demand[n])};
        if (rejected[n]) s = {s, " rejected"};
        else if (launched[n]) begin
          s = {s, $sformatf(" S = W + %0d", start_at[n] - start_write)};
          if (launch_cause[n] >= 0)
            s = {s, $sformatf(" (D + 3 of c%0d)", launch_cause[n])};
          if (launch_bank[n] >= 0)
            s = {s, $sformatf(" (R + 3 of flash bank %0d)", launch_bank[n])};
          if (done_at[n] >= 0) s = {s, $sformatf(" D = S + %0d", done_at[n] - start_at[n])};
        end
        if (aborted[n]) s = {s, " aborted"};
        s = {s, ","};
      end
      if (run_end >= 0) s = {s, $sformatf(" end %0d", run_end)};
      return s;
    endfunction
  endclass

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
