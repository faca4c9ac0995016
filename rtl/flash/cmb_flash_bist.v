// Flash BIST controller, the scheduler's controller 4. A start either ends at
// once (CONFIG_ERROR or no bank enabled) or starts the bank engines, both
// together in a parallel run or bank 1 on the release of bank 0 in a series
// run. The run is done when every enabled bank is released or timed out,
// counted at the bank port, which is two cycles behind the engines. Done,
// fail and error leave flops, so a release is seen one cycle ahead through the
// release delay and a timeout counts from the cycle after it.
module cmb_flash_bist (
    input wire clk,
    input wire rst_n,

    // Register port, flash window
    input  wire        s_reg_valid,
    input  wire        s_reg_write,
    input  wire [11:0] s_reg_addr,
    input  wire [31:0] s_reg_wdata,
    output wire        s_reg_done,
    output wire        s_reg_error,
    output wire [31:0] s_reg_rdata,

    // Controller port
    input  wire       ctrl_start,
    input  wire       ctrl_abort,
    input  wire       cfg_locked,
    output wire       ctrl_busy,
    output wire       ctrl_done,
    output wire       ctrl_fail,
    output wire       ctrl_error,
    output wire [1:0] flash_bank_enable,
    output wire       flash_parallel,

    // Collars, bank b at [b] or [w*b +: w]
    output wire [  1:0] bank_test,
    output wire [  1:0] bank_cmd_valid,
    output wire [  5:0] bank_cmd,
    output wire [ 31:0] bank_addr,
    output wire [127:0] bank_wdata,
    output wire [  1:0] bank_pulse,
    input  wire [127:0] bank_rdata,
    input  wire [  1:0] bank_busy
);

  localparam [3:0] RESULT_PASS = 4'd2;
  localparam [3:0] RESULT_FAIL = 4'd3;
  localparam [3:0] RESULT_TIMEOUT = 4'd4;
  localparam [3:0] RESULT_ABORTED = 4'd5;
  localparam [3:0] RESULT_CONFIG_ERROR = 4'd6;

  // Configuration
  wire [  1:0] bank_enable;
  wire         series;
  wire [ 23:0] prog_pulse;
  wire [ 23:0] erase_pulse;
  wire [ 23:0] read_wait;
  wire [ 23:0] pause;
  wire [ 23:0] busy_timeout;
  wire [  7:0] prog_limit;
  wire [  7:0] erase_limit;
  wire [ 63:0] user_word;
  wire [ 31:0] range0;
  wire [ 31:0] range1;
  wire [511:0] steps;
  wire         config_error;

  // Engine events
  wire [  1:0] engine_start;
  wire [  1:0] engine_withdraw;
  wire [  1:0] engine_abort;
  wire [  1:0] engine_test;
  wire [  1:0] fail_valid;
  wire [  3:0] fail_kind;
  wire [ 31:0] fail_addr;
  wire [127:0] fail_bits;
  wire [127:0] fail_rdata;
  wire [  7:0] fail_step;
  wire [  1:0] prog_pulse_event;
  wire [  1:0] erase_pulse_event;
  wire [  1:0] endurance_event;
  wire [  1:0] timeout_event;
  wire [  1:0] release_event;
  wire [  1:0] engine_running;
  wire [  1:0] engine_resumed;
  wire [  7:0] current_step;

  // Run state
  reg          run_reg;
  reg          bank1_pending_reg;
  reg          bank1_started_reg;
  reg  [  1:0] finished_reg;
  reg  [  1:0] release_delay_reg;
  reg  [  1:0] released_reg;
  reg  [  1:0] segment_reg;
  reg          config_run_reg;
  reg          aborted_reg;
  reg          timed_out_reg;
  reg          failed_reg;
  reg          done_reg;
  reg          fail_reg;
  reg          error_reg;
  reg  [  3:0] result_reg;

  // Start
  wire         start_ok = ctrl_start && !config_error;
  wire         series_bank1 = bank1_pending_reg && release_event[0] && !ctrl_abort;

  assign engine_start[0] = start_ok && bank_enable[0];
  assign engine_start[1] = (start_ok && bank_enable[1] && (!series || !bank_enable[0]))
      || series_bank1;

  // Bank 1 is started two cycles ahead of the port, so an abort can still
  // arrive in the cycle before its segment starts there. We take the start
  // back and mask the engine's test output for that cycle, because at the
  // port the bank has not started yet. A bank still held from an earlier
  // timeout is taken back too, but into its hold, so its fl_test stays high
  // until it has seen busy low.
  wire bank1_withdraw = bank1_started_reg && ctrl_abort;

  assign engine_withdraw = {bank1_withdraw, 1'b0};
  assign bank_test       = engine_test & ~(engine_withdraw & ~engine_resumed);

  // Only a release inside a segment that this run started counts. Bank 1 of
  // a series run can let go of an earlier hold before its own segment, and
  // that must not finish it.
  wire [1:0] own_release = release_event & segment_reg & ~engine_withdraw;

  // A timeout aborts the other bank in the same cycle
  assign engine_abort[0] = run_reg && (ctrl_abort || timeout_event[1]);
  assign engine_abort[1] = run_reg && (ctrl_abort || timeout_event[0]) && !bank1_withdraw;

  // End of run, one cycle ahead of the done flop. A bank counts as finished
  // from its port release or from the cycle after its timeout.
  wire       bank1_cancel = bank1_pending_reg && (ctrl_abort || timeout_event[0]);
  wire [1:0] finished_next = finished_reg | release_delay_reg | timeout_event
      | {bank1_cancel || bank1_withdraw, 1'b0};
  wire [1:0] finished_start = start_ok ? ~bank_enable : 2'b11;
  wire       done_next = ctrl_start ? (&finished_start) : run_reg && !done_reg && (&finished_next);
  wire       aborted_next = aborted_reg || ctrl_abort;
  wire       timed_out_next = timed_out_reg || (|timeout_event);
  wire       failed_next = failed_reg || (|fail_valid);

  reg  [3:0] result_next;
  always @(*) begin
    if (ctrl_start) result_next = config_error ? RESULT_CONFIG_ERROR : RESULT_PASS;
    else if (config_run_reg) result_next = RESULT_CONFIG_ERROR;
    else if (aborted_next) result_next = RESULT_ABORTED;
    else if (timed_out_next) result_next = RESULT_TIMEOUT;
    else if (failed_next) result_next = RESULT_FAIL;
    else result_next = RESULT_PASS;
  end

  wire error_next = result_next == RESULT_TIMEOUT || result_next == RESULT_ABORTED;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg           <= 1'b0;
      bank1_pending_reg <= 1'b0;
      bank1_started_reg <= 1'b0;
      segment_reg       <= 2'b00;
      finished_reg      <= 2'b11;
      release_delay_reg <= 2'b00;
      released_reg      <= 2'b00;
      config_run_reg    <= 1'b0;
      aborted_reg       <= 1'b0;
      timed_out_reg     <= 1'b0;
      failed_reg        <= 1'b0;
      done_reg          <= 1'b0;
      fail_reg          <= 1'b0;
      error_reg         <= 1'b0;
      result_reg        <= RESULT_PASS;
    end else begin
      // A held bank that lets go just before a start must not end the new run
      release_delay_reg <= ctrl_start ? 2'b00 : own_release;
      released_reg      <= ctrl_start ? 2'b00 : release_delay_reg;
      bank1_started_reg <= series_bank1;
      segment_reg       <= ctrl_start ? engine_start
          : (segment_reg | engine_start) & ~engine_withdraw;

      if (ctrl_start) begin
        run_reg           <= 1'b1;
        bank1_pending_reg <= start_ok && series && (&bank_enable);
        finished_reg      <= start_ok ? ~bank_enable : 2'b11;
        config_run_reg    <= config_error;
        aborted_reg       <= 1'b0;
        timed_out_reg     <= 1'b0;
        failed_reg        <= 1'b0;
      end else if (run_reg) begin
        finished_reg  <= finished_next;
        timed_out_reg <= timed_out_next;
        failed_reg    <= failed_next;
        aborted_reg   <= aborted_next;
        if (bank1_cancel || series_bank1) bank1_pending_reg <= 1'b0;
        if (done_reg) run_reg <= 1'b0;
      end

      // Fail and error hold from done to the next start
      done_reg <= done_next;
      if (done_next) begin
        result_reg <= result_next;
        fail_reg   <= result_next != RESULT_PASS;
        error_reg  <= error_next;
      end else if (ctrl_start) begin
        fail_reg  <= 1'b0;
        error_reg <= 1'b0;
      end
    end
  end

  assign ctrl_busy         = run_reg;
  assign ctrl_done         = done_reg;
  assign ctrl_fail         = fail_reg;
  assign ctrl_error        = error_reg;
  assign flash_bank_enable = bank_enable;
  assign flash_parallel    = !series;

  // Registers
  cmb_flash_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_reg_valid      (s_reg_valid),
      .s_reg_write      (s_reg_write),
      .s_reg_addr       (s_reg_addr),
      .s_reg_wdata      (s_reg_wdata),
      .s_reg_done       (s_reg_done),
      .s_reg_error      (s_reg_error),
      .s_reg_rdata      (s_reg_rdata),
      .cfg_locked       (cfg_locked),
      .bank_enable      (bank_enable),
      .series           (series),
      .prog_pulse       (prog_pulse),
      .erase_pulse      (erase_pulse),
      .read_wait        (read_wait),
      .pause            (pause),
      .busy_timeout     (busy_timeout),
      .prog_limit       (prog_limit),
      .erase_limit      (erase_limit),
      .user_word        (user_word),
      .range0           (range0),
      .range1           (range1),
      .steps            (steps),
      .config_error     (config_error),
      .run_start        (ctrl_start),
      .run_done         (done_reg),
      .run_result       (result_reg),
      .fail_valid       (fail_valid),
      .fail_kind        (fail_kind),
      .fail_addr        (fail_addr),
      .fail_bits        (fail_bits),
      .fail_rdata       (fail_rdata),
      .fail_step        (fail_step),
      .prog_pulse_event (prog_pulse_event),
      .erase_pulse_event(erase_pulse_event),
      .endurance_event  (endurance_event),
      .timeout_event    (timeout_event),
      .abort_event      (engine_abort & engine_running),
      .released         (released_reg),
      .current_step     (current_step)
  );

  // Bank engines
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_engine
      cmb_flash_engine u_engine (
          .clk              (clk),
          .rst_n            (rst_n),
          .clear            (ctrl_start),
          .start            (engine_start[bank]),
          .withdraw         (engine_withdraw[bank]),
          .abort_request    (engine_abort[bank]),
          .prog_pulse       (prog_pulse),
          .erase_pulse      (erase_pulse),
          .read_wait        (read_wait),
          .pause            (pause),
          .busy_timeout     (busy_timeout),
          .prog_limit       (prog_limit),
          .erase_limit      (erase_limit),
          .user_word        (user_word),
          .range0           (range0),
          .range1           (range1),
          .steps            (steps),
          .test_reg         (engine_test[bank]),
          .cmd_valid_reg    (bank_cmd_valid[bank]),
          .cmd_reg          (bank_cmd[3*bank+:3]),
          .addr_reg         (bank_addr[16*bank+:16]),
          .wdata_reg        (bank_wdata[64*bank+:64]),
          .pulse_reg        (bank_pulse[bank]),
          .bank_rdata       (bank_rdata[64*bank+:64]),
          .bank_busy        (bank_busy[bank]),
          .fail_valid       (fail_valid[bank]),
          .fail_kind        (fail_kind[2*bank+:2]),
          .fail_addr        (fail_addr[16*bank+:16]),
          .fail_bits        (fail_bits[64*bank+:64]),
          .fail_rdata       (fail_rdata[64*bank+:64]),
          .fail_step        (fail_step[4*bank+:4]),
          .prog_pulse_event (prog_pulse_event[bank]),
          .erase_pulse_event(erase_pulse_event[bank]),
          .endurance_event  (endurance_event[bank]),
          .timeout_event    (timeout_event[bank]),
          .release_event    (release_event[bank]),
          .running          (engine_running[bank]),
          .resumed          (engine_resumed[bank]),
          .current_step     (current_step[4*bank+:4])
      );
    end
  endgenerate

endmodule
