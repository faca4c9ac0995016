// Reference model of the redundancy analysers, repair registers and fuse frame
// Model arithmetic runs on int and narrows into register fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package cmb_ref_repair_pkg;

  localparam int REPAIR_INDICES = 24;
  localparam int SPARES = 2;
  localparam int LIST_SLOTS = 8;
  localparam int FRAME_BITS = 1040;
  localparam int CHAIN_BITS = 1008;
  localparam bit [15:0] FRAME_HEADER = 16'hC35A;
  localparam bit [15:0] CRC_POLY = 16'h1021;

  localparam int CAUSE_NONE = 0;
  localparam int CAUSE_FORCED = 1;
  localparam int CAUSE_LIST_FULL = 2;
  localparam int CAUSE_NO_COVER = 3;

  // STATUS repair field
  localparam int STATE_NONE = 0;
  localparam int STATE_PENDING = 1;
  localparam int STATE_APPLIED = 2;
  localparam int STATE_UNREPAIRABLE = 3;

  typedef logic [143:0] fail_bits_t;
  typedef logic [FRAME_BITS-1:0] frame_t;

  // Repair index r is collar r % 8 of group r / 8, types A, B and D only
  function automatic int repair_index(int group, int collar);
    if (group > 2 || collar > 7) return -1;
    return 8 * group + collar;
  endfunction

  function automatic int repair_type(int r);
    if (r >= 16) return 3;
    return r % 8 < 4 ? 0 : 1;
  endfunction

  function automatic int row_bits(int mem_type);
    return mem_type == 1 ? 10 : 11;
  endfunction

  function automatic int io_bits(int mem_type);
    return mem_type == 0 ? 8 : 7;
  endfunction

  function automatic int rows_per_bank(int mem_type);
    return mem_type == 0 ? 512 : 1024;
  endfunction

  // Bundle fields
  function automatic bit [41:0] bundle(bit [1:0] row_en, int row0, int row1, bit [1:0] col_en,
                                       int col0, int col1);
    return {8'(col1), 8'(col0), col_en, 11'(row1), 11'(row0), row_en};
  endfunction

  function automatic bit [41:0] normalize(int mem_type, bit [41:0] value);
    bit [41:0] w = value;
    for (int k = row_bits(mem_type); k < 11; k++) begin
      w[2+k] = 1'b0;
      w[13+k] = 1'b0;
    end
    for (int k = io_bits(mem_type); k < 8; k++) begin
      w[26+k] = 1'b0;
      w[34+k] = 1'b0;
    end
    return w;
  endfunction

  function automatic int row_field(bit [41:0] value, int spare);
    return spare == 0 ? int'(value[12:2]) : int'(value[23:13]);
  endfunction

  function automatic int col_field(bit [41:0] value, int spare);
    return spare == 0 ? int'(value[33:26]) : int'(value[41:34]);
  endfunction

  // Fuse frame
  function automatic bit [15:0] frame_crc(frame_t f);
    bit [15:0] crc = 16'hFFFF;
    for (int k = 0; k < FRAME_BITS - 16; k++) begin
      bit feedback = f[k] ^ crc[15];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc ^= CRC_POLY;
    end
    return crc;
  endfunction

  function automatic frame_t build_frame(bit [41:0] registers[REPAIR_INDICES]);
    frame_t f = '0;
    f[15:0] = FRAME_HEADER;
    for (int r = 0; r < REPAIR_INDICES; r++) f[16+42*r+:42] = registers[r];
    f[FRAME_BITS-1-:16] = frame_crc(f);
    return f;
  endfunction

  // One analyser
  class analyser_model;
    int mem_type;
    bit [41:0] start_value;
    bit [1:0] row_applied;
    bit [1:0] col_applied;
    bit [1:0] row_alloc;
    bit [1:0] col_alloc;
    int row_addr[SPARES];
    int col_io[SPARES];
    bit list_valid[LIST_SLOTS];
    int list_row[LIST_SLOTS];
    int list_io[LIST_SLOTS];
    bit analysed;
    bit pending;
    bit unrepairable;
    int cause;
    bit spare_seen;
    bit fed;
    int entries_left;
    int pass_rows;
    int pass_cols;
    int final_rows;
    int final_cols;
    string trace[$];

    function new(int mem_type);
      this.mem_type = mem_type;
      reset();
    endfunction

    // rst_n and por_n
    function void reset();
      start_value = '0;
      analysed = 0;
      pending = 0;
      clear_pass();
    endfunction

    function void clear_pass();
      row_applied = '0;
      col_applied = '0;
      row_alloc = '0;
      col_alloc = '0;
      foreach (row_addr[s]) row_addr[s] = 0;
      foreach (col_io[s]) col_io[s] = 0;
      foreach (list_valid[k]) list_valid[k] = 0;
      unrepairable = 0;
      cause = CAUSE_NONE;
      spare_seen = 0;
      fed = 0;
      entries_left = 0;
      pass_rows = 0;
      pass_cols = 0;
      final_rows = 0;
      final_cols = 0;
      trace.delete();
    endfunction

    function void start_pass(bit [41:0] repair_register);
      clear_pass();
      pending = 0;
      start_value = repair_register;
      row_applied = repair_register[1:0];
      col_applied = repair_register[25:24];
      for (int s = 0; s < SPARES; s++) begin
        row_addr[s] = row_field(repair_register, s);
        col_io[s] = col_field(repair_register, s);
      end
    endfunction

    // Spare bookkeeping
    function int free_rows();
      int n = 0;
      for (int s = 0; s < SPARES; s++) if (!row_applied[s] && !row_alloc[s]) n++;
      return n;
    endfunction

    function int free_cols();
      int n = 0;
      for (int s = 0; s < SPARES; s++) if (!col_applied[s] && !col_alloc[s]) n++;
      return n;
    endfunction

    function bit applied_row(int p);
      for (int s = 0; s < SPARES; s++) if (row_applied[s] && row_addr[s] == p) return 1;
      return 0;
    endfunction

    function bit applied_col(int io);
      for (int s = 0; s < SPARES; s++) if (col_applied[s] && col_io[s] == io) return 1;
      return 0;
    endfunction

    function bit allocated_row(int p);
      for (int s = 0; s < SPARES; s++) if (row_alloc[s] && row_addr[s] == p) return 1;
      return 0;
    endfunction

    function bit allocated_col(int io);
      for (int s = 0; s < SPARES; s++) if (col_alloc[s] && col_io[s] == io) return 1;
      return 0;
    endfunction

    function bit take_row(int p);
      for (int s = 0; s < SPARES; s++)
        if (!row_applied[s] && !row_alloc[s]) begin
          row_alloc[s] = 1;
          row_addr[s] = p;
          return 1;
        end
      return 0;
    endfunction

    function bit take_col(int io);
      for (int s = 0; s < SPARES; s++)
        if (!col_applied[s] && !col_alloc[s]) begin
          col_alloc[s] = 1;
          col_io[s] = io;
          return 1;
        end
      return 0;
    endfunction

    function void mark(int why, string rule);
      unrepairable = 1;
      cause = why;
      trace.push_back($sformatf("unrepairable at %s, cause %0d", rule, why));
    endfunction

    function bit listed(int p, int io);
      foreach (list_valid[k]) if (list_valid[k] && list_row[k] == p && list_io[k] == io) return 1;
      return 0;
    endfunction

    function void cleanup(int rows[$], int ios[$]);
      foreach (list_valid[k]) begin
        if (!list_valid[k]) continue;
        foreach (rows[j]) if (list_row[k] == rows[j]) list_valid[k] = 0;
        foreach (ios[j]) if (list_io[k] == ios[j]) list_valid[k] = 0;
      end
    endfunction

    // A row for p, forced
    function void forced_row(int p, string rule);
      int rows[$];
      int none[$];
      if (!take_row(p)) begin
        mark(CAUSE_FORCED, rule);
        return;
      end
      pass_rows++;
      trace.push_back($sformatf("%s: spare row for row %0d", rule, p));
      rows.push_back(p);
      cleanup(rows, none);
    endfunction

    // One failing word: physical row p and the failing I/Os
    function void feed(int p, fail_bits_t fail_bits);
      int c = 0;
      int s[$];
      int masked[$];
      fed = 1;

      // First stage: count saturated at 5 and the lowest four I/Os
      for (int i = 0; i < 144; i++) begin
        if (!fail_bits[i]) continue;
        if (c < 4) s.push_back(i);
        if (c < 5) c++;
      end
      if (c == 0) return;

      // Rule 1
      if (unrepairable) return;

      // Rule 2
      if (applied_row(p)) begin
        int needed[$];
        int none[$];
        spare_seen = 1;
        if (c == 5) begin
          mark(CAUSE_FORCED, "rule 2 (five I/Os in an applied row)");
          return;
        end
        foreach (s[k]) begin
          if (allocated_col(s[k])) continue;
          if (applied_col(s[k])) begin
            mark(CAUSE_FORCED, "rule 2 (spare row crosses spare column)");
            return;
          end
          needed.push_back(s[k]);
        end
        if (needed.size() > free_cols()) begin
          mark(CAUSE_FORCED, "rule 2 (columns for an applied row)");
          return;
        end
        foreach (needed[k]) begin
          void'(take_col(needed[k]));
          pass_cols++;
          trace.push_back($sformatf("rule 2: spare column for I/O %0d", needed[k]));
        end
        cleanup(none, needed);
        return;
      end

      // Rule 3
      if (allocated_row(p)) return;

      // Rule 4
      if (c == 5) begin
        forced_row(p, "rule 4");
        return;
      end

      // Rule 5
      foreach (s[k]) if (!allocated_col(s[k])) masked.push_back(s[k]);
      if (masked.size() == 0) return;

      // Rule 6
      foreach (masked[k]) begin
        if (applied_col(masked[k])) begin
          spare_seen = 1;
          forced_row(p, "rule 6");
          return;
        end
      end

      // Rule 7, against the state before this word
      begin
        int ios_at_row[$];
        int new_cols[$];
        int points[$];
        int free_slots = 0;
        int rows_given[$];
        int fr = free_rows();
        int fc = free_cols();

        foreach (list_valid[k])
          if (list_valid[k] && list_row[k] == p && !(list_io[k] inside {ios_at_row}))
            ios_at_row.push_back(list_io[k]);
        foreach (masked[k]) if (!(masked[k] inside {ios_at_row})) ios_at_row.push_back(masked[k]);
        if (ios_at_row.size() > fc) begin
          forced_row(p, "rule 7 (row rule)");
          return;
        end

        foreach (masked[k]) begin
          int rows_at_io[$];
          foreach (list_valid[j])
            if (list_valid[j] && list_io[j] == masked[k] && !(list_row[j] inside {rows_at_io}))
              rows_at_io.push_back(list_row[j]);
          if (!(p inside {rows_at_io})) rows_at_io.push_back(p);
          if (rows_at_io.size() > fr) new_cols.push_back(masked[k]);
        end

        foreach (masked[k])
          if (!(masked[k] inside {new_cols}) && !listed(p, masked[k])) points.push_back(masked[k]);
        foreach (list_valid[k]) if (!list_valid[k]) free_slots++;
        if (points.size() > free_slots) begin
          mark(CAUSE_LIST_FULL, "rule 7 (fault list full)");
          return;
        end

        foreach (new_cols[k]) begin
          if (!take_col(new_cols[k])) begin
            mark(CAUSE_FORCED, "rule 7 (column rule)");
            return;
          end
          pass_cols++;
          trace.push_back($sformatf("rule 7: spare column for I/O %0d", new_cols[k]));
        end
        foreach (points[k]) begin
          for (int slot = 0; slot < LIST_SLOTS; slot++) begin
            if (list_valid[slot]) continue;
            list_valid[slot] = 1;
            list_row[slot] = p;
            list_io[slot] = points[k];
            trace.push_back($sformatf("rule 7: row %0d I/O %0d listed in slot %0d", p, points[k],
                                      slot));
            break;
          end
        end

        // Rule 8
        cleanup(rows_given, new_cols);
      end
    endfunction

    // Final allocation over the sequences of R and C in lexicographic order
    function void finish_pass();
      int fr, fc, n;
      entries_left = 0;
      foreach (list_valid[k]) if (list_valid[k]) entries_left++;
      analysed = 1;
      if (!unrepairable && entries_left > 0) begin
        bit found = 0;
        fr = free_rows();
        fc = free_cols();
        n = fr + fc;
        for (int code = 0; code < (1 << n) && !found; code++) begin
          bit [1:0] rows_taken = '0;
          bit [1:0] cols_taken = '0;
          int rows_used = 0;
          int cols_used = 0;
          int try_row[SPARES];
          int try_col[SPARES];
          bit covered;
          if ($countones(code) != fc) continue;
          for (int s = 0; s < SPARES; s++) begin
            try_row[s] = row_addr[s];
            try_col[s] = col_io[s];
          end
          for (int letter = n - 1; letter >= 0; letter--) begin
            int first = -1;
            foreach (list_valid[k]) begin
              bit hit = 0;
              if (!list_valid[k]) continue;
              for (int s = 0; s < SPARES; s++) begin
                if (rows_taken[s] && try_row[s] == list_row[k]) hit = 1;
                if (cols_taken[s] && try_col[s] == list_io[k]) hit = 1;
              end
              if (!hit) begin
                first = k;
                break;
              end
            end
            if (first < 0) break;
            if (!code[letter]) begin
              for (int s = 0; s < SPARES; s++)
                if (!row_applied[s] && !row_alloc[s] && !rows_taken[s]) begin
                  rows_taken[s] = 1;
                  try_row[s] = list_row[first];
                  rows_used++;
                  break;
                end
            end else begin
              for (int s = 0; s < SPARES; s++)
                if (!col_applied[s] && !col_alloc[s] && !cols_taken[s]) begin
                  cols_taken[s] = 1;
                  try_col[s] = list_io[first];
                  cols_used++;
                  break;
                end
            end
          end
          covered = 1;
          foreach (list_valid[k]) begin
            bit hit = 0;
            if (!list_valid[k]) continue;
            for (int s = 0; s < SPARES; s++) begin
              if (rows_taken[s] && try_row[s] == list_row[k]) hit = 1;
              if (cols_taken[s] && try_col[s] == list_io[k]) hit = 1;
            end
            if (!hit) covered = 0;
          end
          if (covered) begin
            found = 1;
            for (int s = 0; s < SPARES; s++) begin
              if (rows_taken[s]) begin
                row_alloc[s] = 1;
                row_addr[s] = try_row[s];
              end
              if (cols_taken[s]) begin
                col_alloc[s] = 1;
                col_io[s] = try_col[s];
              end
            end
            final_rows = rows_used;
            final_cols = cols_used;
            trace.push_back($sformatf("final allocation: sequence %0d of %0d letters, %0d rows, %0d columns",
                                      code, n, rows_used, cols_used));
          end
        end
        if (!found) mark(CAUSE_NO_COVER, "final allocation");
      end
      pending = !unrepairable;
    endfunction

    // Start value with this run's allocations added
    function bit [41:0] result();
      bit [41:0] w = start_value;
      for (int s = 0; s < SPARES; s++) begin
        if (row_alloc[s]) begin
          w[s] = 1'b1;
          if (s == 0) w[12:2] = row_addr[s];
          else w[23:13] = row_addr[s];
        end
        if (col_alloc[s]) begin
          w[24+s] = 1'b1;
          if (s == 0) w[33:26] = col_io[s];
          else w[41:34] = col_io[s];
        end
      end
      return normalize(mem_type, w);
    endfunction

    function bit [31:0] analysis_word();
      bit [31:0] w = '0;
      w[0] = analysed;
      w[1] = pending;
      w[2] = unrepairable;
      w[4:3] = cause;
      w[5] = spare_seen;
      w[6] = fed;
      w[11:8] = entries_left;
      w[13:12] = pass_rows;
      w[15:14] = pass_cols;
      w[17:16] = final_rows;
      w[19:18] = final_cols;
      return w;
    endfunction

    function string text();
      string t = $sformatf("result 'h%011h analysis 'h%05h", result(), analysis_word());
      foreach (trace[k]) t = {t, "; ", trace[k]};
      return t;
    endfunction
  endclass

  // Repair registers, analysers and the fuse image, as software sees them
  class repair_model;
    bit [41:0] registers[REPAIR_INDICES];
    analyser_model analysers[REPAIR_INDICES];
    bit loaded;
    bit [23:0] mask = 24'hFF_FFFF;

    // repair_written pulses of each register. A count, never reset, so the
    // diagnosis capture can tell whether a register was loaded since it looked.
    int unsigned loads[REPAIR_INDICES];

    function new();
      for (int r = 0; r < REPAIR_INDICES; r++) analysers[r] = new(repair_type(r));
      power_on();
    endfunction

    function void power_on();
      foreach (registers[r]) registers[r] = '0;
      loaded = 0;
      mask = 24'hFF_FFFF;
      warm_reset();
    endfunction

    function void warm_reset();
      foreach (analysers[r]) analysers[r].reset();
    endfunction

    // STATUS repair field, newest news first
    function int collar_state(int r);
      if (analysers[r].unrepairable) return STATE_UNREPAIRABLE;
      if (analysers[r].pending) return STATE_PENDING;
      if (registers[r][1:0] != 0 || registers[r][25:24] != 0) return STATE_APPLIED;
      return STATE_NONE;
    endfunction

    function int collar_field(int group, int collar);
      int r = repair_index(group, collar);
      return r < 0 ? STATE_NONE : collar_state(r);
    endfunction

    function int unsigned collar_loads(int group, int collar);
      int r = repair_index(group, collar);
      return r < 0 ? 0 : loads[r];
    endfunction

    function void load(int r, bit [41:0] value);
      registers[r] = normalize(repair_type(r), value);
      loads[r]++;
    endfunction

    function void start_pass(int r);
      analysers[r].start_pass(registers[r]);
    endfunction

    function void finish_pass(int r);
      analysers[r].finish_pass();
    endfunction

    function void load_pending(int r);
      if (!analysers[r].pending) return;
      load(r, analysers[r].result());
      analysers[r].pending = 0;
    endfunction

    function void apply(bit [23:0] selected);
      for (int r = 0; r < REPAIR_INDICES; r++) if (selected[r]) load_pending(r);
    endfunction

    function void clear(bit [23:0] selected);
      for (int r = 0; r < REPAIR_INDICES; r++) if (selected[r]) load(r, '0);
    endfunction

    function void resource_write(int r, bit [41:0] value);
      load(r, value);
    endfunction

    // A frame that passes its checks updates every register. Returns
    // REPAIR_STATUS bits 3:2, the failed checks.
    function bit [1:0] load_frame(frame_t f);
      bit [1:0] failed;
      failed[0] = f[15:0] != FRAME_HEADER;
      failed[1] = f[FRAME_BITS-1-:16] != frame_crc(f);
      if (failed != 0) begin
        loaded = 0;
        return failed;
      end
      for (int r = 0; r < REPAIR_INDICES; r++) load(r, f[16+42*r+:42]);
      loaded = 1;
      return 0;
    endfunction

    function frame_t store_frame();
      return build_frame(registers);
    endfunction

    function bit [23:0] pending_map();
      bit [23:0] w = '0;
      for (int r = 0; r < REPAIR_INDICES; r++) w[r] = analysers[r].pending;
      return w;
    endfunction

    function bit [23:0] unrepairable_map();
      bit [23:0] w = '0;
      for (int r = 0; r < REPAIR_INDICES; r++) w[r] = analysers[r].unrepairable;
      return w;
    endfunction
  endclass

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
