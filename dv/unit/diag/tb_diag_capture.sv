// Diagnosis capture unit testbench, group 0 or group 2
// Checks compare every field as 64 bits and widen narrower values on purpose
/* verilator lint_off WIDTHEXPAND */

module tb_diag_capture #(
    parameter int GROUP = 0
);

  `include "cmb_memory_map.vh"

  localparam bit SEARCH_GROUP = GROUP == 2;
  localparam int COLLARS = SEARCH_GROUP ? 18 : 16;
  localparam int DEPTH = SEARCH_GROUP ? 17 : 18;
  localparam int W = SEARCH_GROUP ? 72 : 144;

  // Collars of each scenario. Group 0 logs type B at collar 5, and group 2
  // logs the TCAM at collar 17, whose index needs collar_high.
  localparam int RECORD_COLLAR = SEARCH_GROUP ? 17 : 5;
  localparam int RECORD_TYPE = SEARCH_GROUP ? 7 : 1;
  localparam int RECORD_ADDR_W = SEARCH_GROUP ? 8 : 12;
  localparam int DROP_COLLAR = SEARCH_GROUP ? 17 : 6;
  localparam int NEXT_COLLAR = SEARCH_GROUP ? 16 : 7;
  localparam int RESUME_COLLAR = SEARCH_GROUP ? 17 : 3;
  localparam int OTHER_COLLAR = SEARCH_GROUP ? 1 : 2;

  localparam bit [11:0] DLOG_HEAD0 = 12'h800;
  localparam bit [11:0] DLOG_POP = 12'h820;
  localparam bit [11:0] DLOG_STATUS = 12'h824;
  localparam bit [11:0] DLOG_PUSHED = 12'h828;
  localparam bit [11:0] DLOG_DROPPED = 12'h82C;
  localparam bit [11:0] DLOG_STALLS = 12'h830;
  localparam bit [11:0] DLOG_DROP_MASK = 12'h834;
  localparam bit [11:0] RESUME_CFG = 12'h840;
  localparam bit [11:0] RESUME_CYCLE_LO = 12'h844;
  localparam bit [11:0] RESUME_CYCLE_HI = 12'h848;

  logic clk = 1'b0;
  always #1.111ns clk = ~clk;

  logic rst_n;
  logic s_reg_valid;
  logic s_reg_write;
  logic [11:0] s_reg_addr;
  logic [31:0] s_reg_wdata;
  logic s_reg_done;
  logic s_reg_error;
  logic [31:0] s_reg_rdata;
  logic cfg_locked;
  logic run_busy;
  logic run_start;
  logic pass_end;
  logic run_logging;
  logic run_bitmap;
  logic run_resume;
  logic credit_stall;
  logic shadow_valid;
  logic shadow_loggable;
  logic [33:0] shadow_cycle;
  logic [4:0] shadow_element;
  logic [2:0] shadow_operation;
  logic [3:0] shadow_repeat;
  logic [7:0] shadow_read_index;
  logic [1:0] shadow_bank;
  logic [9:0] shadow_row;
  logic [2:0] shadow_col;
  logic [4:0] shadow_collar;
  logic [W-1:0] shadow_fail_bits;
  logic shadow_fail;
  logic [COLLARS-1:0] repair_written;
  logic [1:0] credit_return;
  logic [4:0] resume_collar;
  logic log_overflow;
  logic present_valid;
  logic [4:0] present_collar;
  logic [15:0] present_address;
  logic [7:0] present_index;

  cmb_diag_capture #(
      .GROUP  (GROUP),
      .COLLARS(COLLARS),
      .DEPTH  (DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_reg_valid(s_reg_valid),
      .s_reg_write(s_reg_write),
      .s_reg_addr(s_reg_addr),
      .s_reg_wdata(s_reg_wdata),
      .s_reg_done(s_reg_done),
      .s_reg_error(s_reg_error),
      .s_reg_rdata(s_reg_rdata),
      .cfg_locked(cfg_locked),
      .run_busy(run_busy),
      .run_start(run_start),
      .pass_end(pass_end),
      .run_logging(run_logging),
      .run_bitmap(run_bitmap),
      .run_resume(run_resume),
      .credit_stall(credit_stall),
      .shadow_valid(shadow_valid),
      .shadow_loggable(shadow_loggable),
      .shadow_cycle(shadow_cycle),
      .shadow_element(shadow_element),
      .shadow_operation(shadow_operation),
      .shadow_repeat(shadow_repeat),
      .shadow_read_index(shadow_read_index),
      .shadow_bank(shadow_bank),
      .shadow_row(shadow_row),
      .shadow_col(shadow_col),
      .shadow_collar(shadow_collar),
      .shadow_fail_bits(shadow_fail_bits),
      .shadow_fail(shadow_fail),
      .repair_written(repair_written),
      .credit_return(credit_return),
      .resume_collar(resume_collar),
      .log_overflow(log_overflow),
      .present_valid(present_valid),
      .present_collar(present_collar),
      .present_address(present_address),
      .present_index(present_index)
  );

  // Reference scrambler of the record scenario's type
  logic [RECORD_ADDR_W-1:0] record_type_address;

  cmb_addr_scramble #(
      .MEM_TYPE(RECORD_TYPE)
  ) u_reference (
      .bank(shadow_bank),
      .row (shadow_row),
      .col (shadow_col),
      .addr(record_type_address)
  );

  int errors = 0;
  int checks = 0;

  function automatic void check(string what, logic [63:0] seen, logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $display("case: %s: expected 'h%0h, seen 'h%0h", what, expected, seen);
    end
  endfunction

  // Every answer belongs to a request two cycles earlier
  logic [1:0] requested = 2'b00;

  always @(posedge clk) begin
    if (!rst_n) begin
      requested <= 2'b00;
    end else begin
      requested <= {requested[0], s_reg_valid};
      if (s_reg_done && !requested[1]) begin
        errors++;
        $display("case: answer without a request at %t", $time);
      end
    end
  end

  // Register access, answered two cycles after the request
  task automatic access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                        output logic [31:0] rdata, output logic error);
    int waited = 0;
    s_reg_valid <= 1'b1;
    s_reg_write <= write;
    s_reg_addr  <= addr;
    s_reg_wdata <= wdata;
    @(posedge clk);
    s_reg_valid <= 1'b0;
    do begin
      @(posedge clk);
      #0.1ns;
      waited++;
    end while (!s_reg_done && waited < 10);
    check($sformatf("cycles from request to answer at 'h%0h", addr), waited + 1, 2);
    rdata = s_reg_rdata;
    error = s_reg_error;
  endtask

  task automatic read_check(string what, bit [11:0] addr, bit [31:0] expected);
    logic [31:0] data;
    logic error;
    access(0, addr, 0, data, error);
    check({what, " error"}, error, 0);
    check(what, data, expected);
  endtask

  task automatic write_expect(string what, bit [11:0] addr, bit [31:0] data, bit expect_error);
    logic [31:0] rdata;
    logic error;
    access(1, addr, data, rdata, error);
    check(what, error, expect_error);
  endtask

  task automatic idle_inputs();
    shadow_valid <= 1'b0;
    shadow_loggable <= 1'b0;
    shadow_fail <= 1'b0;
    shadow_fail_bits <= '0;
    run_start <= 1'b0;
    pass_end <= 1'b0;
    credit_stall <= 1'b0;
    repair_written <= '0;
  endtask

  task automatic start_run(bit logging, bit bitmap, bit resume);
    run_logging <= logging;
    run_bitmap <= bitmap;
    run_resume <= resume;
    run_start <= 1'b1;
    @(posedge clk);
    run_start <= 1'b0;
  endtask

  // One operation at the fail return register
  task automatic operation(bit loggable, bit fail, longint unsigned cycle, int collar,
                           bit [W-1:0] bits, int bank = 1, int row = 'h155, int col = 2,
                           bit suppressed = 1'b0);
    shadow_valid <= 1'b1;
    shadow_loggable <= loggable;
    shadow_fail <= fail;
    shadow_fail_bits <= fail ? bits : '0;
    shadow_cycle <= 34'(cycle);
    shadow_element <= 5'd3;
    shadow_operation <= 3'd1;
    shadow_repeat <= 4'd2;
    shadow_read_index <= 8'd9;
    shadow_bank <= 2'(bank);
    shadow_row <= 10'(row);
    shadow_col <= 3'(col);
    shadow_collar <= 5'(collar);
    @(posedge clk);
    #0.1ns;
    check("credit for a passing or suppressed loggable read", credit_return,
          {1'b0, loggable && (!fail || suppressed)});
  endtask

  // Ends a run of operations and lets the last one reach the buffer
  task automatic settle();
    shadow_valid <= 1'b0;
    shadow_loggable <= 1'b0;
    shadow_fail <= 1'b0;
    @(posedge clk);
    #0.1ns;
  endtask

  task automatic read_head(output logic [255:0] record);
    for (int k = 0; k < 8; k++) begin
      logic error;
      access(0, DLOG_HEAD0 + 12'(4 * k), 0, record[32*k+:32], error);
      check("head read error", error, 0);
    end
  endtask

  // Scenarios
  task automatic test_reset_state();
    read_check("DLOG_STATUS after reset", DLOG_STATUS, 32'h0000_0100);
    read_check("DLOG_HEAD3 empty", DLOG_HEAD0 + 12, 0);
    write_expect("pop of an empty buffer", DLOG_POP, 0, 1);
    read_check("DLOG_POP reads 0", DLOG_POP, 0);
    write_expect("write to DLOG_STATUS", DLOG_STATUS, 0, 1);
    write_expect("unlisted offset", 12'h850, 0, 1);
    write_expect("misaligned RESUME_CFG", RESUME_CFG + 2, 0, 1);
    cfg_locked <= 1'b1;
    write_expect("locked RESUME_CFG", RESUME_CFG, 32'h105, 1);
    cfg_locked <= 1'b0;
    write_expect("RESUME_CFG", RESUME_CFG, 32'hFFFF_FFF5, 0);
    read_check("RESUME_CFG", RESUME_CFG, 32'h115);
    write_expect("RESUME_CYCLE_HI", RESUME_CYCLE_HI, 32'hFFFF_FFFF, 0);
    read_check("RESUME_CYCLE_HI", RESUME_CYCLE_HI, 32'h3);
    check("resume_collar", resume_collar, 5'h15);
  endtask

  task automatic test_records();
    logic [255:0] record;
    logic [255:0] expected;
    bit [W-1:0] bits = '0;
    start_run(1, 0, 0);
    // A TCAM search that found the right entry but no multi-hit fails on
    // outcome bit 1
    bits[SEARCH_GROUP ? 1 : 17] = 1'b1;
    operation(1, 0, 10, RECORD_COLLAR, '0);
    operation(1, 1, 34'h1_0000_0123, RECORD_COLLAR, bits, 1, 'h1A7, 2);
    check("present_valid", present_valid, 1);
    check("present_collar", present_collar, RECORD_COLLAR);
    check("present_address", present_address, 16'(record_type_address));
    check("present_index", present_index, 9);
    if (SEARCH_GROUP) check("TCAM entry is the physical row", record_type_address, 8'hA7);
    // A failing compare in a normal element is presented but not logged
    operation(0, 1, 12, RECORD_COLLAR, bits, 1, 'h1A7, 2);
    check("present_valid of a normal element", present_valid, 1);
    settle();
    check("present_valid idle", present_valid, 0);
    read_check("DLOG_STATUS one record", DLOG_STATUS, 32'h0000_0001);
    read_head(record);
    expected = '0;
    expected[31:0] = 32'h0000_0123;
    expected[35:32] = 4'(RECORD_COLLAR);
    expected[40:36] = 5'd3;
    expected[43:41] = 3'd1;
    expected[47:44] = 4'd2;
    expected[63:48] = 16'(record_type_address);
    expected[65:64] = 2'd1;
    expected[67] = RECORD_COLLAR >= 16;
    expected[96+:W] = bits;
    check("record words 0 and 1", record[63:0], expected[63:0]);
    check("record words 2 and 3", record[127:64], expected[127:64]);
    check("record words 4 to 7", record[255:128] != expected[255:128], 0);
    write_expect("pop", DLOG_POP, 0, 0);
    read_check("DLOG_STATUS after pop", DLOG_STATUS, 32'h0000_0100);
    read_check("DLOG_PUSHED", DLOG_PUSHED, 1);
  endtask

  task automatic test_bitmap();
    logic [255:0] record;
    start_run(1, 1, 0);
    if (SEARCH_GROUP) begin
      // Type D: bank 1 bit, row 10 bits, column 2 bits
      operation(1, 1, 7, 3, 1, 3, 10'h3FF, 7);
      settle();
      read_check("DLOG_STATUS bitmap", DLOG_STATUS, 32'h0000_0801);
      read_head(record);
      check("bitmap coordinate", record[63:48], {1'b0, 2'd1, 10'h3FF, 3'd3});
      check("bitmap flag", record[66], 1);
      // Type H has rows only
      write_expect("pop", DLOG_POP, 0, 0);
      operation(1, 1, 8, 16, 1, 3, 10'h3FF, 7);
      settle();
      read_head(record);
      check("bitmap coordinate of type H", record[63:48], {5'd0, 8'hFF, 3'd0});
      check("collar_high of collar 16", record[67], 1);
      check("collar of collar 16", record[35:32], 0);
    end else begin
      // Type A: bank 2 bits, row 9 bits, column 3 bits
      operation(1, 1, 7, 2, 1, 3, 10'h3FF, 7);
      settle();
      read_check("DLOG_STATUS bitmap", DLOG_STATUS, 32'h0000_0801);
      read_head(record);
      check("bitmap coordinate", record[63:48], {1'b0, 2'd3, 10'h1FF, 3'd7});
      check("bitmap flag", record[66], 1);
      // Type C has no column and no bank
      write_expect("pop", DLOG_POP, 0, 0);
      operation(1, 1, 8, 9, 1, 3, 10'h3FF, 7);
      settle();
      read_head(record);
      check("bitmap coordinate of type C", record[63:48], {3'd0, 10'h1FF, 3'd0});
    end
  endtask

  task automatic test_drop();
    logic [255:0] record;
    start_run(1, 0, 0);
    read_check("cleared at run start", DLOG_STATUS, 32'h0000_0100);
    for (int k = 0; k < DEPTH + 1; k++) operation(1, 1, 100 + k, DROP_COLLAR, 2);
    settle();
    read_check("DLOG_STATUS full with overflow", DLOG_STATUS, 32'h0000_0600 | DEPTH);
    read_check("DLOG_DROPPED", DLOG_DROPPED, 1);
    read_check("DLOG_DROP_MASK", DLOG_DROP_MASK, 32'h1 << DROP_COLLAR);
    check("log_overflow", log_overflow, 1);
    write_expect("pop", DLOG_POP, 0, 0);
    // The pass is now dropping, so space does not help
    operation(1, 1, 200, DROP_COLLAR, 2);
    settle();
    read_check("DLOG_DROPPED while dropping", DLOG_DROPPED, 2);
    read_check("DLOG_STATUS while dropping", DLOG_STATUS, 32'h0000_0400 | (DEPTH - 1));
    read_head(record);
    check("head after one pop", record[31:0], 101);
    // The next pass logs again
    pass_end <= 1'b1;
    @(posedge clk);
    pass_end <= 1'b0;
    operation(1, 1, 0, NEXT_COLLAR, 2);
    settle();
    read_check("DLOG_STATUS next pass", DLOG_STATUS, 32'h0000_0600 | DEPTH);
    read_check("DLOG_PUSHED", DLOG_PUSHED, DEPTH + 1);
    read_check("DLOG_DROP_MASK after the next pass", DLOG_DROP_MASK, 32'h1 << DROP_COLLAR);
  endtask

  task automatic test_resume();
    logic [255:0] record;
    write_expect("RESUME_CFG", RESUME_CFG, 32'h100 | RESUME_COLLAR, 0);
    write_expect("RESUME_CYCLE_LO", RESUME_CYCLE_LO, 5, 0);
    write_expect("RESUME_CYCLE_HI", RESUME_CYCLE_HI, 0, 0);

    // Original run, then a repair event on the resume collar. Only
    // collars 0 to 7 have repair registers, but the tracking keeps a bit
    // for every collar.
    start_run(1, 0, 0);
    repair_written <= COLLARS'(1) << RESUME_COLLAR;
    @(posedge clk);
    repair_written <= '0;
    start_run(1, 0, 1);
    read_check("DLOG_STATUS changed repair", DLOG_STATUS, 32'h0000_1100);
    for (int k = 4; k < 8; k++) operation(1, 1, k, RESUME_COLLAR, 4, 1, 'h155, 2, k <= 5);
    settle();
    read_check("records after suppression", DLOG_STATUS, 32'h0000_1002);
    read_check("no drop for suppressed reads", DLOG_DROPPED, 0);
    read_head(record);
    check("first record after the resume cycle", record[31:0], 6);

    // A second resume still sees the change, another collar does not
    write_expect("RESUME_CFG other collar", RESUME_CFG, OTHER_COLLAR, 0);
    start_run(1, 0, 1);
    read_check("DLOG_STATUS unchanged collar", DLOG_STATUS, 32'h0000_0100);
    operation(1, 1, 1, OTHER_COLLAR, 4);
    settle();
    read_check("no suppression without RESUME_CFG[8]", DLOG_STATUS, 32'h0000_0001);
    // A collar the group does not have finds no change
    write_expect("RESUME_CFG collar 31", RESUME_CFG, 32'h01F, 0);
    start_run(1, 0, 1);
    read_check("DLOG_STATUS collar 31", DLOG_STATUS, 32'h0000_0100);
    write_expect("RESUME_CFG resume collar", RESUME_CFG, RESUME_COLLAR, 0);
    start_run(1, 0, 1);
    read_check("DLOG_STATUS still changed", DLOG_STATUS, 32'h0000_1100);

    // A new original run clears the tracking
    start_run(1, 0, 0);
    start_run(1, 0, 1);
    read_check("DLOG_STATUS after a new original run", DLOG_STATUS, 32'h0000_0100);
  endtask

  task automatic test_pop_at_clear();
    logic [31:0] rdata;
    logic error;
    start_run(1, 0, 0);
    operation(1, 1, 1, 0, 8);
    operation(1, 1, 2, 0, 8);
    settle();
    // The pop answers two cycles after its request, with the clear
    s_reg_valid <= 1'b1;
    s_reg_write <= 1'b1;
    s_reg_addr  <= DLOG_POP;
    @(posedge clk);
    s_reg_valid <= 1'b0;
    @(posedge clk);
    run_start <= 1'b1;
    #0.1ns;
    check("pop done with the clear", s_reg_done, 1);
    check("pop error with the clear", s_reg_error, 0);
    @(posedge clk);
    run_start <= 1'b0;
    @(posedge clk);
    read_check("DLOG_STATUS after the clear", DLOG_STATUS, 32'h0000_0100);
    write_expect("pop after the clear", DLOG_POP, 0, 1);
    access(0, DLOG_STALLS, 0, rdata, error);
    check("DLOG_STALLS", rdata, 0);
  endtask

  task automatic test_stalls_and_push_read();
    logic [31:0] rdata;
    logic error;
    start_run(1, 0, 0);
    credit_stall <= 1'b1;
    repeat (5) @(posedge clk);
    credit_stall <= 1'b0;
    read_check("DLOG_STALLS", DLOG_STALLS, 5);

    // Read requested in the cycle after the push into an empty buffer
    operation(1, 1, 34'h2_1234_5678, 1, 16);
    settle();
    access(0, DLOG_HEAD0, 0, rdata, error);
    check("head read in the cycle after the push", rdata, 32'h1234_5678);
  endtask

  initial begin
    rst_n = 1'b0;
    s_reg_valid = 1'b0;
    s_reg_write = 1'b0;
    s_reg_addr = '0;
    s_reg_wdata = '0;
    cfg_locked = 1'b0;
    run_busy = 1'b0;
    run_logging = 1'b0;
    run_bitmap = 1'b0;
    run_resume = 1'b0;
    shadow_cycle = '0;
    shadow_element = '0;
    shadow_operation = '0;
    shadow_repeat = '0;
    shadow_read_index = '0;
    shadow_bank = '0;
    shadow_row = '0;
    shadow_col = '0;
    shadow_collar = '0;
    idle_inputs();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    test_reset_state();
    test_records();
    test_bitmap();
    test_drop();
    test_resume();
    test_pop_at_clear();
    test_stalls_and_push_read();

    // Warm reset in mid-traffic, then an access in its first cycle after
    write_expect("RESUME_CFG", RESUME_CFG, 32'h107, 0);
    start_run(1, 1, 0);
    for (int k = 0; k < 4; k++) operation(1, 1, k, 4, 32);
    // The sequencer's run flags reset with it
    rst_n <= 1'b0;
    run_logging <= 1'b0;
    run_bitmap <= 1'b0;
    for (int k = 4; k < 8; k++) operation(1, 1, k, 4, 32);
    shadow_valid <= 1'b0;
    rst_n <= 1'b1;
    read_check("DLOG_STATUS in the first cycle after rst_n", DLOG_STATUS, 32'h0000_0100);
    read_check("RESUME_CFG after rst_n", RESUME_CFG, 0);
    read_check("DLOG_PUSHED after rst_n", DLOG_PUSHED, 0);

    if (errors == 0) $display("TEST PASSED diag_capture group %0d (%0d checks)", GROUP, checks);
    else $display("TEST FAILED diag_capture group %0d: %0d of %0d checks", GROUP, errors, checks);
    $finish;
  end

endmodule

/* verilator lint_on WIDTHEXPAND */
