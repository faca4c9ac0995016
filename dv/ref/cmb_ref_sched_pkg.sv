// Scheduler model: demand, launch order, rejection, abort and the run summary
// Model arithmetic runs on int and narrows into register fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package cmb_ref_sched_pkg;
  import cmb_ref_pkg::*;

  localparam int CONTROLLERS = 5;
  localparam int FLASH_CONTROLLER = 4;
  localparam int MEMORIES = 66;
  localparam int WEIGHT_WORDS = 17;
  localparam int TYPES = 7;

  // Cycles from the start write to the first operation of a controller
  // launched by it, at most
  localparam int START_LIMIT = 16;

  typedef bit [7:0] weight_table_t[MEMORIES];

  // Demand
  function automatic int sequencer_demand(int group, bit [15:0] enabled, bit sequential,
                                          weight_table_t weight);
    int per_type[TYPES];
    int largest = 0;
    foreach (per_type[t]) per_type[t] = 0;
    for (int c = 0; c < COLLARS; c++) begin
      int w = weight[COLLARS*group+c];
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

  function automatic int flash_demand(bit [2:0] fl_ctrl, weight_table_t weight);
    int bank0 = fl_ctrl[0] ? weight[64] : 0;
    int bank1 = fl_ctrl[1] ? weight[65] : 0;
    if (fl_ctrl[2]) return bank0 > bank1 ? bank0 : bank1;
    return bank0 + bank1;
  endfunction

  function automatic bit [31:0] weight_word(weight_table_t weight, int index);
    bit [31:0] value = '0;
    for (int k = 0; k < 4; k++)
      if (4 * index + k < MEMORIES) value[8*k+:8] = weight[4*index+k];
    return value;
  endfunction

  // One run of the scheduler. The test fills in the request, the demands,
  // what each controller reports when it ends on its own and, when the run
  // is aborted, the abort cycle. plan() takes the cycle of the start and the
  // cycle in which each launched controller was seen to finish, and works
  // out which controller launches on which event.
  class sched_model;
    int budget = 16'hFFFF;
    bit parallel;
    bit [4:0] request;
    int demand[CONTROLLERS];
    bit end_fail[CONTROLLERS];
    bit end_error[CONTROLLERS];
    bit abort_fail[CONTROLLERS];
    longint abort_cycle = -1;
    bit irq_enable;

    bit [4:0] rejected;
    bit [4:0] launched;
    bit [4:0] aborted;
    longint launch_at[CONTROLLERS];
    int launch_cause[CONTROLLERS];
    int order[$];

    function new();
      foreach (demand[n]) begin
        demand[n] = 0;
        end_fail[n] = 0;
        end_error[n] = 0;
        abort_fail[n] = 0;
      end
    endfunction

    function bit fits(int running_sum, int n);
      return running_sum + demand[n] <= budget;
    endfunction

    function void plan(longint start, longint finish[CONTROLLERS]);
      bit [4:0] pending = '0;
      bit [4:0] running = '0;
      int running_sum = 0;
      longint now = start;
      int cause = -1;
      rejected = '0;
      launched = '0;
      aborted = '0;
      order.delete();
      foreach (launch_at[n]) begin
        launch_at[n] = -1;
        launch_cause[n] = -1;
      end

      // A demand over the whole budget can never run
      for (int n = 0; n < CONTROLLERS; n++) begin
        if (!request[n]) continue;
        if (demand[n] > budget) rejected[n] = 1'b1;
        else pending[n] = 1'b1;
      end

      forever begin
        int next = -1;
        if (abort_cycle >= 0 && now > abort_cycle) break;

        // Launches on this event, lowest index first
        for (int n = 0; n < CONTROLLERS; n++) begin
          if (!pending[n]) continue;
          if (!parallel && running != 0) break;
          if (!fits(running_sum, n)) begin
            if (parallel) continue;
            break;
          end
          pending[n] = 1'b0;
          running[n] = 1'b1;
          launched[n] = 1'b1;
          running_sum += demand[n];
          launch_at[n] = now;
          launch_cause[n] = cause;
          order.push_back(n);
          if (!parallel) break;
        end

        // Next event: the earliest finish among the running controllers
        for (int n = 0; n < CONTROLLERS; n++) begin
          if (!running[n]) continue;
          if (next < 0 || finish[n] < finish[next]) next = n;
        end
        if (next < 0) break;
        if (finish[next] < 0) break;
        if (abort_cycle >= 0 && finish[next] > abort_cycle) break;
        running[next] = 1'b0;
        running_sum -= demand[next];
        now = finish[next];
        cause = next;
      end

      // An abort stops the running controllers and rejects the pending ones
      if (abort_cycle >= 0) begin
        aborted = running;
        rejected |= pending;
      end else begin
        rejected |= pending;
      end
    endfunction

    // An abort that lands while the start's launches are still going out,
    // or before them, leaves only a prefix of the launch order started. The
    // others are rejected. Returns 0 when started is no such prefix.
    function bit cut_launches(bit [4:0] started);
      bit [4:0] prefix = '0;
      bit found = started == '0;
      foreach (order[k]) begin
        prefix[order[k]] = 1'b1;
        if (prefix == started) found = 1;
      end
      if (!found) return 0;
      for (int n = 0; n < CONTROLLERS; n++) begin
        if (!launched[n] || started[n]) continue;
        launched[n] = 1'b0;
        aborted[n] = 1'b0;
        rejected[n] = 1'b1;
        launch_at[n] = -1;
      end
      while (order.size() > 0 && !started[order[$]]) void'(order.pop_back());
      return 1;
    endfunction

    // Two controllers launched on one event go out one a cycle, lowest
    // index first
    function bit same_event(int first, int second);
      return launched[first] && launched[second] && launch_at[first] == launch_at[second]
          && launch_cause[first] == launch_cause[second];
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
      string s = $sformatf("%s budget %0d request 'h%02h:", parallel ? "parallel" : "series",
                           budget, request);
      for (int n = 0; n < CONTROLLERS; n++) begin
        if (!request[n]) continue;
        s = {s, $sformatf(" c%0d demand %0d", n, demand[n])};
        if (rejected[n]) s = {s, " rejected"};
        else if (launched[n])
          s = {s, launch_cause[n] < 0 ? " at start" : $sformatf(" after c%0d", launch_cause[n])};
        if (aborted[n]) s = {s, " aborted"};
        s = {s, ","};
      end
      return s;
    endfunction
  endclass

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
