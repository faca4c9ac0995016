// Unit testbench of the redundancy analyser, type B unless MEM_TYPE says
module tb_analyzer #(
    parameter int MEM_TYPE = 1
);

  localparam int DW = MEM_TYPE == 0 ? 144 : 72;
  localparam int ROW_BITS = MEM_TYPE == 0 ? 9 : 10;
  localparam int BANK_BITS = MEM_TYPE == 0 ? 2 : MEM_TYPE == 3 ? 1 : 0;
  localparam int PW = BANK_BITS + ROW_BITS;

  // Fault maps are type B
  localparam int ROWS = 1024;
  localparam int MUX = 4;
  localparam int WORDS = ROWS * MUX;
  localparam int WALK_LIMIT = 30;
  localparam realtime HALF_PERIOD = 1.111ns;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  initial forever #(HALF_PERIOD) clk = ~clk;

  // Device under test
  logic          run_start = 1'b0;
  logic          run_analysis = 1'b0;
  logic [  41:0] applied = '0;
  logic          collar_active = 1'b0;
  logic          fail_flag = 1'b0;
  logic [DW-1:0] fail_bits = '0;
  logic [   1:0] shadow_bank = '0;
  logic [   9:0] shadow_row = '0;
  logic          pass_end = 1'b0;
  logic          load_pending = 1'b0;
  wire           busy;
  wire  [  41:0] result;
  wire           pending;
  wire           unrepairable;
  wire  [  19:0] status;

  cmb_redundancy_analyzer #(
      .MEM_TYPE(MEM_TYPE)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_start    (run_start),
      .run_analysis (run_analysis),
      .applied      (applied),
      .collar_active(collar_active),
      .fail_flag    (fail_flag),
      .fail_bits    (fail_bits),
      .shadow_bank  (shadow_bank),
      .shadow_row   (shadow_row),
      .pass_end     (pass_end),
      .load_pending (load_pending),
      .busy         (busy),
      .result       (result),
      .pending      (pending),
      .unrepairable (unrepairable),
      .status       (status)
  );

  // The sequencer's shadow: the row of the read in the compare register
  // comes out one cycle later. Between words it carries noise, and so do the
  // bits above the type's own bank and row.
  logic [9:0] compare_row = '0;
  logic [1:0] compare_bank = '0;

  always @(posedge clk) begin
    shadow_row <= compare_row;
    shadow_bank <= compare_bank;
  end

  task automatic place(input int row);
    compare_row = 10'($urandom) & ~10'((1 << ROW_BITS) - 1) | 10'(row % (1 << ROW_BITS));
    compare_bank = 2'($urandom) & ~2'((1 << BANK_BITS) - 1) | 2'(row >> ROW_BITS);
  endtask

  task automatic place_noise();
    compare_row = 10'($urandom);
    compare_bank = 2'($urandom);
  endtask

  function automatic logic [DW-1:0] bits_noise();
    return DW'({$urandom, $urandom, $urandom, $urandom, $urandom});
  endfunction

  int errors = 0;
  int seed = 1;

  function automatic void error(input string text);
    errors++;
    $display("ERROR %s", text);
  endfunction

  // ---------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    run_start = 1'b0;
    collar_active = 1'b0;
    fail_flag = 1'b0;
    pass_end = 1'b0;
    load_pending = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic begin_pass(input logic [41:0] spares, input bit analysed = 1'b1);
    @(negedge clk);
    run_start = 1'b1;
    run_analysis = analysed;
    applied = spares;
    @(negedge clk);
    run_start = 1'b0;
    repeat (2) @(negedge clk);
    collar_active = 1'b1;
    repeat (1 + $urandom_range(3)) @(negedge clk);
  endtask

  // One failing read in the compare register for one cycle
  task automatic feed(input int row, input logic [DW-1:0] bits, input int gap = 0);
    fail_flag = 1'b1;
    fail_bits = bits;
    place(row);
    @(negedge clk);
    fail_flag = 1'b0;
    fail_bits = bits_noise();
    place_noise();
    repeat (gap) @(negedge clk);
  endtask

  function automatic logic [DW-1:0] bits_of(input int ios[$]);
    logic [DW-1:0] bits = '0;
    foreach (ios[n]) bits[ios[n]] = 1'b1;
    return bits;
  endfunction

  int walk_cycles;

  // pass_end comes in the cycle after the last fail return register, that is
  // two cycles after the last compare

  task automatic end_pass(input int extra = 0, input bit analysed = 1'b1);
    int cycles = 0;
    repeat (1 + extra) @(negedge clk);
    pass_end = 1'b1;
    #0.1;
    if (busy !== analysed) error("busy wrong in the pass_end cycle");
    @(negedge clk);
    pass_end = 1'b0;
    collar_active = 1'b0;
    while (busy) begin
      cycles++;
      if (cycles > WALK_LIMIT) begin
        error($sformatf("final allocation still busy after %0d cycles", cycles));
        break;
      end
      @(negedge clk);
    end
    walk_cycles = cycles;
  endtask

  // ---------------------------------------------------------------------
  // Result fields
  // ---------------------------------------------------------------------

  function automatic logic [41:0] repair_word(input int row0, input int row1, input int col0,
                                              input int col1);
    logic [41:0] word = '0;
    if (row0 >= 0) begin
      word[0] = 1'b1;
      word[12:2] = 11'(row0);
    end
    if (row1 >= 0) begin
      word[1] = 1'b1;
      word[23:13] = 11'(row1);
    end
    if (col0 >= 0) begin
      word[24] = 1'b1;
      word[33:26] = 8'(col0);
    end
    if (col1 >= 0) begin
      word[25] = 1'b1;
      word[41:34] = 8'(col1);
    end
    return word;
  endfunction

  function automatic string repair_text(input logic [41:0] word);
    string text = "";
    text = {text, word[0] ? $sformatf("row0=%0d ", word[12:2]) : "row0=- "};
    text = {text, word[1] ? $sformatf("row1=%0d ", word[23:13]) : "row1=- "};
    text = {text, word[24] ? $sformatf("col0=%0d ", word[33:26]) : "col0=- "};
    text = {text, word[25] ? $sformatf("col1=%0d", word[41:34]) : "col1=-"};
    return text;
  endfunction

  task automatic expect_result(input string name, input logic [41:0] word, input bit unrep,
                               input int cause);
    if (unrepairable !== unrep || int'(status[4:3]) != cause) begin
      error($sformatf("%s: unrepairable %0b cause %0d, expected %0b cause %0d", name,
                      unrepairable, status[4:3], unrep, cause));
    end
    if (!unrep && result !== word) begin
      error($sformatf("%s: result %s, expected %s", name, repair_text(result), repair_text(word)));
    end
    if (pending !== !unrep || status[1] !== !unrep || status[2] !== unrep || status[0] !== 1'b1) begin
      error($sformatf("%s: pending %0b status %05h", name, pending, status));
    end
  endtask

  task automatic expect_counts(input string name, input int pass_rows, input int pass_cols,
                               input int final_rows, input int final_cols, input int left);
    if (int'(status[13:12]) != pass_rows || int'(status[15:14]) != pass_cols
        || int'(status[17:16]) != final_rows || int'(status[19:18]) != final_cols
        || int'(status[11:8]) != left) begin
      error($sformatf("%s: counts pass %0d/%0d final %0d/%0d left %0d, expected %0d/%0d %0d/%0d %0d",
                      name, status[13:12], status[15:14], status[17:16], status[19:18],
                      status[11:8], pass_rows, pass_cols, final_rows, final_cols, left));
    end
  endtask

  // ---------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------

  localparam logic [41:0] NONE = '0;

  // The worked example. With one row left, rows 200 and 300 on I/O 5 meet
  // the column rule, so the column is taken during the pass.
  task automatic test_example();
    begin_pass(NONE);
    feed(10, bits_of('{3}));
    feed(10, bits_of('{40}));
    feed(10, bits_of('{41, 42}));
    feed(200, bits_of('{5}));
    feed(300, bits_of('{5}));
    end_pass();
    expect_result("example", repair_word(10, -1, 5, -1), 0, 0);
    expect_counts("example", 1, 1, 0, 0, 0);

    // The same with the last failure on I/O 6, which leaves the walk RCC
    begin_pass(NONE);
    feed(10, bits_of('{3}));
    feed(10, bits_of('{40}));
    feed(10, bits_of('{41, 42}));
    feed(200, bits_of('{5}));
    feed(300, bits_of('{6}));
    end_pass();
    expect_result("example walk", repair_word(10, 200, 6, -1), 0, 0);
    expect_counts("example walk", 1, 0, 1, 1, 2);
  endtask

  // Rule 1: once unrepairable the state is frozen
  task automatic test_rule1();
    logic [41:0] frozen;
    logic [19:0] frozen_status;
    begin_pass(NONE);
    feed(1, '1);
    feed(2, '1);
    feed(3, '1);
    repeat (2) @(negedge clk);
    frozen = result;
    frozen_status = status;
    feed(4, bits_of('{6}));
    feed(5, '1);
    feed(6, bits_of('{7, 8}));
    end_pass();
    expect_result("rule1", '0, 1, 1);
    if (result !== frozen || status[6:2] !== frozen_status[6:2] || status[19:12] !== frozen_status[19:12]) begin
      error("rule1: state changed after unrepairable");
    end
    if (result !== repair_word(1, 2, -1, -1)) error($sformatf("rule1: result %s", repair_text(result)));
  endtask

  // Rule 2: a failure seen through an applied spare row needs a column
  task automatic test_rule2();
    begin_pass(repair_word(100, -1, -1, -1));
    feed(100, bits_of('{7}));
    feed(100, bits_of('{7}));
    feed(101, bits_of('{9}));
    end_pass();
    expect_result("rule2", repair_word(100, 101, 7, -1), 0, 0);
    expect_counts("rule2", 0, 1, 1, 0, 1);
    if (!status[5]) error("rule2: failure through an applied spare not flagged");

    // Two columns free, three needed
    begin_pass(repair_word(100, -1, -1, -1));
    feed(100, bits_of('{1, 2, 3}));
    end_pass();
    expect_result("rule2 too many", '0, 1, 1);

    // Saturated count at an applied row
    begin_pass(repair_word(-1, 100, -1, -1));
    feed(100, bits_of('{1, 2, 3, 4, 5, 6}));
    end_pass();
    expect_result("rule2 count", '0, 1, 1);

    // Where the spare row crosses an applied column
    begin_pass(repair_word(100, -1, -1, 20));
    feed(100, bits_of('{20}));
    end_pass();
    expect_result("rule2 crossing", '0, 1, 1);

    // No column free: both applied elsewhere
    begin_pass(repair_word(100, -1, 30, 31));
    feed(100, bits_of('{7}));
    end_pass();
    expect_result("rule2 no column", '0, 1, 1);
  endtask

  // Rule 3: words at a row allocated in this run are ignored
  task automatic test_rule3();
    begin_pass(NONE);
    feed(10, '1);
    feed(10, bits_of('{3}));
    feed(10, bits_of('{4, 5}));
    end_pass();
    expect_result("rule3", repair_word(10, -1, -1, -1), 0, 0);
    expect_counts("rule3", 1, 0, 0, 0, 0);
  endtask

  // Rule 4: a saturated count takes a row, or fails when none is free
  task automatic test_rule4();
    begin_pass(NONE);
    feed(20, bits_of('{0, 1, 2, 3, 4}));
    feed(21, bits_of('{0, 1, 2, 3, 4, 70, 71}));
    end_pass();
    expect_result("rule4", repair_word(20, 21, -1, -1), 0, 0);
    expect_counts("rule4", 2, 0, 0, 0, 0);

    begin_pass(repair_word(500, 501, -1, -1));
    feed(20, '1);
    end_pass();
    expect_result("rule4 no row", '0, 1, 1);
  endtask

  // Rule 5: I/Os with a column allocated in this run are masked
  task automatic test_rule5();
    begin_pass(NONE);
    feed(1, bits_of('{9}));
    feed(2, bits_of('{9}));
    feed(3, bits_of('{9}));
    feed(50, bits_of('{9}));
    feed(51, bits_of('{9, 20}));
    end_pass();
    expect_result("rule5", repair_word(51, -1, 9, -1), 0, 0);
    expect_counts("rule5", 0, 1, 1, 0, 1);
  endtask

  // Rule 6: a failure in an applied column takes a row
  task automatic test_rule6();
    begin_pass(repair_word(-1, -1, 33, -1));
    feed(60, bits_of('{33}));
    feed(61, bits_of('{2}));
    end_pass();
    expect_result("rule6", repair_word(60, 61, 33, -1), 0, 0);
    expect_counts("rule6", 1, 0, 1, 0, 1);
    if (!status[5]) error("rule6: failure through an applied spare not flagged");

    begin_pass(repair_word(700, 701, 33, -1));
    feed(60, bits_of('{33}));
    end_pass();
    expect_result("rule6 no row", '0, 1, 1);
  endtask

  // Rule 7: row rule, column rule and insertion into the lowest free slots
  task automatic test_rule7();
    // Row rule: a third I/O in one row against two free columns
    begin_pass(NONE);
    feed(7, bits_of('{1}));
    feed(7, bits_of('{2}));
    feed(7, bits_of('{3}));
    end_pass();
    expect_result("rule7 row", repair_word(7, -1, -1, -1), 0, 0);
    expect_counts("rule7 row", 1, 0, 0, 0, 0);

    // Column rule: a third row on one I/O against two free rows
    begin_pass(NONE);
    feed(5, bits_of('{11}));
    feed(6, bits_of('{11}));
    feed(8, bits_of('{11, 12}));
    end_pass();
    expect_result("rule7 column", repair_word(8, -1, 11, -1), 0, 0);
    expect_counts("rule7 column", 0, 1, 1, 0, 1);

    // One free column: two I/Os in a row take the row
    begin_pass(repair_word(-1, -1, -1, 70));
    feed(9, bits_of('{1, 2}));
    end_pass();
    expect_result("rule7 one column", repair_word(9, -1, -1, 70), 0, 0);

    // Insertion order: the walk takes the lowest slot first
    begin_pass(NONE);
    feed(40, bits_of('{4}));
    feed(30, bits_of('{3}));
    end_pass();
    expect_result("rule7 slots", repair_word(40, 30, -1, -1), 0, 0);
    expect_counts("rule7 slots", 0, 0, 2, 0, 2);
  endtask

  // Rule 8: entries of a row or I/O that took a spare leave the list
  task automatic test_rule8();
    begin_pass(NONE);
    feed(1, bits_of('{5}));
    feed(2, bits_of('{5}));
    feed(3, bits_of('{5}));
    repeat (2) @(negedge clk);
    if (dut.list_valid_reg !== 8'h00) begin
      error($sformatf("rule8: list %02h after the column", dut.list_valid_reg));
    end
    feed(4, bits_of('{6}));
    feed(4, bits_of('{7}));
    feed(4, bits_of('{8}));
    repeat (2) @(negedge clk);
    if (dut.list_valid_reg !== 8'h00) begin
      error($sformatf("rule8: list %02h after the row", dut.list_valid_reg));
    end
    end_pass();
    expect_result("rule8", repair_word(4, -1, 5, -1), 0, 0);
    expect_counts("rule8", 1, 1, 0, 0, 0);
  endtask

  // Nine points on distinct rows and I/Os overflow the list
  task automatic test_list_full();
    begin_pass(NONE);
    for (int n = 0; n < 9; n++) feed(100 + n, bits_of('{n}));
    end_pass();
    expect_result("list full", '0, 1, 2);
    expect_counts("list full", 0, 0, 0, 0, 8);
  endtask

  // A stuck cell at I/O 7 of the spare row that replaced row 100
  task automatic test_defective_spare();
    begin_pass(repair_word(100, -1, -1, -1));
    feed(100, bits_of('{7}));
    end_pass();
    expect_result("defective row", repair_word(100, -1, 7, -1), 0, 0);

    begin_pass(repair_word(-1, -1, -1, 7));
    feed(300, bits_of('{7}));
    feed(301, bits_of('{7}));
    end_pass();
    expect_result("defective column", repair_word(300, 301, -1, 7), 0, 0);

    begin_pass(repair_word(-1, -1, 7, 8));
    feed(300, bits_of('{7}));
    feed(301, bits_of('{8}));
    feed(302, bits_of('{7}));
    end_pass();
    expect_result("defective column, no row", '0, 1, 1);
  endtask

  // Column-fast order on a mux-4 memory: one cell position per column, read
  // back to back, all on I/O 9 of row 5
  task automatic test_column_fast();
    begin_pass(NONE);
    for (int col = 0; col < 3; col++) feed(5, bits_of('{9}));
    feed(6, bits_of('{9}));
    end_pass();
    expect_result("column fast", repair_word(5, 6, -1, -1), 0, 0);
    expect_counts("column fast", 0, 0, 2, 0, 2);
  endtask

  // Lists whose first cover is found by CRCR and by CCRR
  task automatic test_walk_order();
    begin_pass(NONE);
    feed(50, bits_of('{9}));
    feed(30, bits_of('{5}));
    feed(40, bits_of('{7}));
    feed(30, bits_of('{9}));
    feed(20, bits_of('{3}));
    feed(20, bits_of('{5}));
    end_pass();
    expect_result("walk CRCR", repair_word(30, 20, 9, 7), 0, 0);
    expect_counts("walk CRCR", 0, 0, 2, 2, 6);

    begin_pass(NONE);
    feed(10, bits_of('{3}));
    feed(10, bits_of('{9}));
    feed(30, bits_of('{5}));
    feed(40, bits_of('{3}));
    feed(20, bits_of('{7}));
    feed(50, bits_of('{9}));
    end_pass();
    expect_result("walk CCRR", repair_word(30, 20, 3, 9), 0, 0);

    // Three rows and three I/Os in a ring cannot be covered
    begin_pass(NONE);
    feed(1, bits_of('{1}));
    feed(1, bits_of('{2}));
    feed(2, bits_of('{2}));
    feed(2, bits_of('{3}));
    feed(3, bits_of('{3}));
    feed(3, bits_of('{4}));
    feed(4, bits_of('{4}));
    feed(4, bits_of('{1}));
    end_pass();
    expect_result("walk no cover", '0, 1, 3);
    if (walk_cycles != 25) error($sformatf("walk no cover: %0d walk cycles, expected 25", walk_cycles));

    // One row and one column free after the applied ones
    begin_pass(repair_word(-1, 900, 60, -1));
    feed(10, bits_of('{3}));
    feed(20, bits_of('{4}));
    end_pass();
    expect_result("walk RC", repair_word(10, 900, 60, 4), 0, 0);
  endtask

  // Top bank, row and I/O of the type, with noise above the type's own bits
  task automatic test_wide();
    int top_row = (1 << PW) - 1;
    int top_io = DW - 1;
    begin_pass(NONE);
    feed(top_row - 1, bits_of('{top_io}));
    feed(1 << ROW_BITS, bits_of('{top_io}));
    feed(3, bits_of('{top_io, 0}));
    feed(top_row, '1);
    end_pass();
    expect_result("wide", repair_word(top_row, 3, top_io, -1), 0, 0);
    expect_counts("wide", 1, 1, 1, 0, 1);

    begin_pass(repair_word(top_row, -1, top_io, -1));
    feed(top_row, bits_of('{5}));
    feed(17, bits_of('{top_io}));
    end_pass();
    expect_result("wide applied", repair_word(top_row, 17, top_io, 5), 0, 0);
    if (!status[5]) error("wide applied: failure through an applied spare not flagged");
  endtask

  // Pending result, load, a pass without failures and a run without analysis
  task automatic test_pending();
    begin_pass(repair_word(3, -1, -1, -1));
    end_pass();
    expect_result("no failure", repair_word(3, -1, -1, -1), 0, 0);
    if (status[6]) error("no failure: fed flag set");
    @(negedge clk);
    load_pending = 1'b1;
    @(negedge clk);
    load_pending = 1'b0;
    if (pending || status[1] || result !== repair_word(3, -1, -1, -1)) error("load_pending");

    begin_pass(NONE);
    feed(77, bits_of('{1}));
    end_pass();
    expect_result("before", repair_word(77, -1, -1, -1), 0, 0);
    begin_pass(NONE, 1'b0);
    feed(20, '1);
    feed(21, '1);
    feed(22, '1);
    end_pass(0, 1'b0);
    expect_result("not analysed", repair_word(77, -1, -1, -1), 0, 0);
  endtask

  // Reset in the middle of a pass and of the walk, then a pass right after
  task automatic test_reset();
    begin_pass(NONE);
    feed(10, bits_of('{1}));
    feed(11, bits_of('{2}));
    @(negedge clk);
    rst_n = 1'b0;
    feed(12, bits_of('{3}));
    @(negedge clk);
    if (result !== '0 || status !== '0 || pending || busy || unrepairable) begin
      error("reset mid-pass: outputs not idle");
    end
    rst_n = 1'b1;
    collar_active = 1'b0;
    begin_pass(NONE);
    feed(12, bits_of('{3}));
    end_pass();
    expect_result("after reset", repair_word(12, -1, -1, -1), 0, 0);

    // Reset during the walk
    begin_pass(NONE);
    for (int n = 0; n < 4; n++) feed(200 + n, bits_of('{10 + n}));
    repeat (1) @(negedge clk);
    pass_end = 1'b1;
    @(negedge clk);
    pass_end = 1'b0;
    collar_active = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (busy || result !== '0 || status !== '0) error("reset in the walk: outputs not idle");
    rst_n = 1'b1;

    // A word in the first cycle after reset
    collar_active = 1'b0;
    run_start = 1'b1;
    run_analysis = 1'b1;
    applied = NONE;
    @(negedge clk);
    run_start = 1'b0;
    collar_active = 1'b1;
    feed(99, bits_of('{1, 2, 3}));
    end_pass();
    expect_result("first cycle", repair_word(99, -1, -1, -1), 0, 0);
  endtask

  // ---------------------------------------------------------------------
  // Random fault maps against the exhaustive solver
  // ---------------------------------------------------------------------

  // The map under test
  int map_index;
  string map_kind;
  bit map_repairable;
  string map_lines[$];
  int spare_row[2];
  int spare_col[2];
  logic [DW-1:0] main_sa0[int];
  logic [DW-1:0] main_sa1[int];
  logic [DW-1:0] row_sa0[2][MUX];
  logic [DW-1:0] row_sa1[2][MUX];
  logic [1:0] col0_cells[int];
  logic [1:0] col1_cells[int];
  logic [1:0] cross_cells[2][2][MUX];

  logic [DW-1:0] word_sa0[WORDS];
  logic [DW-1:0] word_sa1[WORDS];

  function automatic void set_cell(input int row, input int col,
                                   input int io, input int value);
    int x = col * ROWS + row;
    if (!main_sa0.exists(x)) begin
      main_sa0[x] = '0;
      main_sa1[x] = '0;
    end
    main_sa0[x][io] = value == 0;
    main_sa1[x][io] = value == 1;
  endfunction

  // Stuck cells of every word as the repair given by word reaches them
  function automatic void words_through(input logic [41:0] word);
    for (int x = 0; x < WORDS; x++) begin
      int row = x % ROWS;
      int col = x / ROWS;
      int spare = -1;
      logic [DW-1:0] sa0;
      logic [DW-1:0] sa1;
      if (word[1] && int'(word[23:13]) == row) spare = 1;
      if (word[0] && int'(word[12:2]) == row) spare = 0;
      if (spare >= 0) begin
        sa0 = spare_row[spare] == row ? row_sa0[spare][col] : '0;
        sa1 = spare_row[spare] == row ? row_sa1[spare][col] : '0;
      end else if (main_sa0.exists(x)) begin
        sa0 = main_sa0[x];
        sa1 = main_sa1[x];
      end else begin
        sa0 = '0;
        sa1 = '0;
      end
      for (int k = 1; k >= 0; k--) begin
        int io = k == 0 ? int'(word[33:26]) : int'(word[41:34]);
        logic [1:0] stuck = 2'b00;
        if (!word[24+k]) continue;
        // Cells of a spare belong to the map only where it was applied
        if (spare_col[k] == io) begin
          if (spare >= 0 && spare_row[spare] == row) begin
            stuck = cross_cells[spare][k][col];
          end else if (spare < 0 && k == 0 && col0_cells.exists(x)) begin
            stuck = col0_cells[x];
          end else if (spare < 0 && k == 1 && col1_cells.exists(x)) begin
            stuck = col1_cells[x];
          end
        end
        sa0[io] = stuck[0];
        sa1[io] = stuck[1];
      end
      word_sa0[x] = sa0;
      word_sa1[x] = sa1;
    end
  endfunction

  function automatic logic [41:0] applied_of();
    return repair_word(spare_row[0], spare_row[1], spare_col[0],
                       spare_col[1]);
  endfunction

  function automatic bit read_map(input int file);
    string line;
    string keyword;
    string verdict;
    int a, b, c, d;
    map_lines.delete();
    col0_cells.delete();
    col1_cells.delete();
    main_sa0.delete();
    main_sa1.delete();
    for (int s = 0; s < 2; s++) begin
      spare_row[s] = -1;
      spare_col[s] = -1;
      for (int col = 0; col < MUX; col++) begin
        row_sa0[s][col] = '0;
        row_sa1[s][col] = '0;
        cross_cells[s][0][col] = '0;
        cross_cells[s][1][col] = '0;
      end
    end
    while (!$feof(file)) begin
      if ($fgets(line, file) == 0) break;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      line = line.substr(0, line.len() - 2);
      void'($sscanf(line, "%s", keyword));
      if (keyword == "map") begin
        void'($sscanf(line, "map %d %s %s", map_index, map_kind, verdict));
        map_repairable = verdict == "R";
        continue;
      end
      if (keyword == "end") return 1'b1;
      map_lines.push_back(line);
      if (keyword == "applied") begin
        string fields[4];
        void'($sscanf(line, "applied %s %s %s %s", fields[0], fields[1], fields[2], fields[3]));
        for (int s = 0; s < 2; s++) begin
          spare_row[s] = fields[s] == "-" ? -1 : fields[s].atoi();
          spare_col[s] = fields[2+s] == "-" ? -1 : fields[2+s].atoi();
        end
      end else if (keyword == "cell") begin
        void'($sscanf(line, "cell %d %d %d %d", a, b, c, d));
        set_cell(a, b, c, d);
      end else if (keyword == "row") begin
        void'($sscanf(line, "row %d %d", a, b));
        for (int col = 0; col < MUX; col++) for (int io = 0; io < DW; io++) set_cell(a, col, io, b);
      end else if (keyword == "column") begin
        void'($sscanf(line, "column %d %d %d", a, b, c));
        for (int row = 0; row < ROWS; row++) begin
          for (int col = 0; col < MUX; col++) begin
            if (b < 0 || b == col) set_cell(row, col, a, c);
          end
        end
      end else if (keyword == "spare_row") begin
        void'($sscanf(line, "spare_row %d %d %d %d", a, b, c, d));
        row_sa0[a][b][c] = d == 0;
        row_sa1[a][b][c] = d == 1;
      end else if (keyword == "spare_col") begin
        void'($sscanf(line, "spare_col %d %d %d %d", a, b, c, d));
        if (a == 0) col0_cells[c*ROWS+b] = d == 0 ? 2'b01 : 2'b10;
        else col1_cells[c*ROWS+b] = d == 0 ? 2'b01 : 2'b10;
      end else if (keyword == "cross") begin
        void'($sscanf(line, "cross %d %d %d %d", a, b, c, d));
        cross_cells[a][b][c] = d == 0 ? 2'b01 : 2'b10;
      end else begin
        error($sformatf("unparsed map line: %s", line));
      end
    end
    return 1'b0;
  endfunction

  // Bulk feed for the maps: one queued word a cycle, with its gap after it
  logic [9:0] queue_row[$];
  logic [DW-1:0] queue_bits[$];
  int queue_gap[$];
  bit bulk = 1'b0;
  int gap_left = 0;

  always @(negedge clk) begin
    if (bulk) begin
      if (gap_left == 0 && queue_row.size() != 0) begin
        fail_flag = 1'b1;
        fail_bits = queue_bits.pop_front();
        place(int'(queue_row.pop_front()));
        gap_left = queue_gap.pop_front();
      end else begin
        if (gap_left != 0) gap_left--;
        fail_flag = 1'b0;
        fail_bits = bits_noise();
        place_noise();
      end
    end
  end

  // March C- reads in elements 1 to 5: r0 up, r1 up, r0 down, r1 down, r0 up
  task automatic march_reads();
    for (int element = 1; element <= 5; element++) begin
      bit down = element == 3 || element == 4;
      bit read_one = element == 2 || element == 4;
      for (int n = 0; n < WORDS; n++) begin
        int x = down ? WORDS - 1 - n : n;
        logic [DW-1:0] bits = read_one ? word_sa0[x] : word_sa1[x];
        if (bits != '0) begin
          queue_row.push_back(10'(x % ROWS));
          queue_bits.push_back(bits);
          queue_gap.push_back(($urandom_range(7) == 0) ? $urandom_range(2) : 0);
        end
      end
    end
    bulk = 1'b1;
    wait (queue_row.size() == 0 && gap_left == 0);
    @(negedge clk);
    bulk = 1'b0;
    fail_flag = 1'b0;
  endtask

  task automatic print_map();
    $display("  map %0d (%s), solver says %s", map_index, map_kind,
             map_repairable ? "repairable" : "unrepairable");
    foreach (map_lines[n]) $display("    %s", map_lines[n]);
    $display("  analyser: %s, cause %0d, %s, status %05h", unrepairable ? "unrepairable" : "repaired",
             status[4:3], repair_text(result), status);
  endtask

  task automatic test_maps();
    string path = "dv/tests/cases/ra_maps.txt";
    int file;
    int maps = 0;
    int repairable = 0;
    int repaired = 0;
    int unrepairable_maps = 0;
    int marked = 0;
    int wrong = 0;
        void'($value$plusargs("maps=%s", path));
    file = $fopen(path, "r");
    if (file == 0) begin
      error($sformatf("cannot open %s", path));
      return;
    end
    while (read_map(file)) begin
      logic [41:0] start = applied_of();
      maps++;
      words_through(start);
      begin_pass(start);
      march_reads();
      end_pass($urandom_range(2));
      if (map_repairable) repairable++;
      else unrepairable_maps++;
      if (unrepairable) begin
        if (map_repairable) begin
          $display("MISS map %0d: repairable but marked unrepairable", map_index);
          print_map();
        end else begin
          marked++;
        end
        if (pending) error($sformatf("map %0d: pending with unrepairable", map_index));
        continue;
      end

      // The allocation must keep the applied spares and cover every stuck
      // cell that a read can still reach
      begin
        bit kept = 1'b1;
        bit covered = 1'b1;
        for (int s = 0; s < 2; s++) begin
          if (start[s] && (!result[s] || result[2+11*s+:11] !== start[2+11*s+:11])) kept = 1'b0;
          if (start[24+s] && (!result[24+s] || result[26+8*s+:8] !== start[26+8*s+:8])) kept = 1'b0;
        end
        words_through(result);
        for (int x = 0; x < WORDS; x++) begin
          if (word_sa0[x] != '0 || word_sa1[x] != '0) covered = 1'b0;
        end
        if (!kept || !covered || !pending) begin
          wrong++;
          error($sformatf("map %0d: called repaired but %s", map_index,
                          !covered ? "not covered" : !kept ? "applied spares changed" :
                          "no pending result"));
          print_map();
        end else if (!map_repairable) begin
          wrong++;
          error($sformatf("map %0d: covered although the solver says unrepairable", map_index));
          print_map();
        end else begin
          repaired++;
        end
      end
    end
    $fclose(file);
    if (maps == 0) error("no maps read");
    $display("RESULT repaired %0d of %0d repairable maps, %0.1f%%", repaired, repairable,
             repairable == 0 ? 0.0 : 100.0 * repaired / repairable);
    $display("RESULT unrepairable maps correctly marked %0d of %0d", marked, unrepairable_maps);
    if (repairable == 0 || repaired * 100 < repairable * 98) error("below 98% of repairable maps");
    if (marked != unrepairable_maps || wrong != 0) error("unrepairable map called repaired");
  endtask

  // ---------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------

  initial begin
    static string test = "directed";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test));
    void'($urandom(seed));
    reset_dut();
    case (test)
      "directed": begin
        test_example();
        test_rule1();
        test_rule2();
        test_rule3();
        test_rule4();
        test_rule5();
        test_rule6();
        test_rule7();
        test_rule8();
        test_list_full();
        test_defective_spare();
        test_column_fast();
        test_walk_order();
        test_pending();
      end
      "reset": test_reset();
      "wide": test_wide();
      "maps": begin
        if (MEM_TYPE != 1) error("the fault maps are for type B");
        else test_maps();
      end
      default: error($sformatf("unknown test %s", test));
    endcase
    repeat (4) @(negedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
