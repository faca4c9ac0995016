`timescale 1ps / 1ps

// Top-level testbench: DUT, memory, TCAM, flash and fuse models, TAP and APB drivers
module cmb_tb_top;

  import cmb_tb_pkg::*;

  localparam int CLK_HALF_PS = 1111;
  localparam longint DEFAULT_MAX_CYCLES = 2_000_000;

  // Clock, resets and straps
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic por_n = 1'b0;
  logic fuse_autoload = 1'b0;
  bit reset_done = 0;
  bit checks_armed = 0;
  event reset_done_event;
  longint unsigned max_cycles = DEFAULT_MAX_CYCLES;

  always #(CLK_HALF_PS) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // TAP
  wire tck;
  wire trst_n;
  wire tms;
  wire tdi;
  wire tdo;
  wire tdo_en;

  // Summary
  wire bist_busy;
  wire bist_done;
  wire bist_fail;
  wire irq;

  // APB
  wire psel;
  wire penable;
  wire pwrite;
  wire [15:0] paddr;
  wire [31:0] pwdata;
  wire [3:0] pstrb;
  wire [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  // SRAM pins
  logic [CMB_INSTANCES-1:0] func_me = '0;
  logic [CMB_INSTANCES-1:0] func_we = '0;
  logic [CMB_ADDR_BUS_W-1:0] func_addr = '0;
  logic [CMB_WADDR_BUS_W-1:0] func_waddr = '0;
  logic [CMB_DATA_BUS_W-1:0] func_wdata = '0;
  logic [CMB_MASK_BUS_W-1:0] func_bmask = '0;
  wire [CMB_INSTANCES-1:0] mem_me;
  wire [CMB_INSTANCES-1:0] mem_we;
  wire [CMB_ADDR_BUS_W-1:0] mem_addr;
  wire [CMB_WADDR_BUS_W-1:0] mem_waddr;
  wire [CMB_DATA_BUS_W-1:0] mem_wdata;
  wire [CMB_MASK_BUS_W-1:0] mem_bmask;
  wire [CMB_DATA_BUS_W-1:0] mem_rdata;
  wire [CMB_INSTANCES-1:0] mem_test;
  wire [CMB_REPAIR_BUS_W-1:0] mem_repair;

  // TCAM search pins
  logic [CMB_TCAMS-1:0] func_search = '0;
  logic [CMB_KEY_BUS_W-1:0] func_key = '0;
  wire [CMB_TCAMS-1:0] func_hit;
  wire [CMB_TCAMS-1:0] func_multi_hit;
  wire [CMB_INDEX_BUS_W-1:0] func_index;
  wire [CMB_TCAMS-1:0] mem_search;
  wire [CMB_KEY_BUS_W-1:0] mem_key;
  wire [CMB_TCAMS-1:0] mem_hit;
  wire [CMB_TCAMS-1:0] mem_multi_hit;
  wire [CMB_INDEX_BUS_W-1:0] mem_index;

  // Flash and fuse
  wire [1:0] fl_cmd_valid;
  wire [5:0] fl_cmd;
  wire [31:0] fl_addr;
  wire [127:0] fl_wdata;
  wire [1:0] fl_pulse;
  wire [1:0] fl_test;
  wire [127:0] fl_rdata;
  wire [1:0] fl_busy;
  logic [1:0] flf_cmd_valid = '0;
  logic [5:0] flf_cmd = '0;
  logic [31:0] flf_addr = '0;
  logic [127:0] flf_wdata = '0;
  logic [1:0] flf_pulse = '0;
  wire fuse_req;
  wire fuse_write;
  wire fuse_shift;
  wire fuse_sdo;
  wire fuse_ack;
  wire fuse_sdi;

  cmb_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .por_n         (por_n),
      .tck           (tck),
      .trst_n        (trst_n),
      .tms           (tms),
      .tdi           (tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .bist_busy     (bist_busy),
      .bist_done     (bist_done),
      .bist_fail     (bist_fail),
      .irq           (irq),
      .fuse_autoload (fuse_autoload),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .func_me       (func_me),
      .func_we       (func_we),
      .func_addr     (func_addr),
      .func_waddr    (func_waddr),
      .func_wdata    (func_wdata),
      .func_bmask    (func_bmask),
      .mem_me        (mem_me),
      .mem_we        (mem_we),
      .mem_addr      (mem_addr),
      .mem_waddr     (mem_waddr),
      .mem_wdata     (mem_wdata),
      .mem_bmask     (mem_bmask),
      .mem_rdata     (mem_rdata),
      .mem_test      (mem_test),
      .mem_repair    (mem_repair),
      .func_search   (func_search),
      .func_key      (func_key),
      .func_hit      (func_hit),
      .func_multi_hit(func_multi_hit),
      .func_index    (func_index),
      .mem_search    (mem_search),
      .mem_key       (mem_key),
      .mem_hit       (mem_hit),
      .mem_multi_hit (mem_multi_hit),
      .mem_index     (mem_index),
      .fl_cmd_valid  (fl_cmd_valid),
      .fl_cmd        (fl_cmd),
      .fl_addr       (fl_addr),
      .fl_wdata      (fl_wdata),
      .fl_pulse      (fl_pulse),
      .fl_test       (fl_test),
      .fl_rdata      (fl_rdata),
      .fl_busy       (fl_busy),
      .flf_cmd_valid (flf_cmd_valid),
      .flf_cmd       (flf_cmd),
      .flf_addr      (flf_addr),
      .flf_wdata     (flf_wdata),
      .flf_pulse     (flf_pulse),
      .fuse_req      (fuse_req),
      .fuse_write    (fuse_write),
      .fuse_shift    (fuse_shift),
      .fuse_sdo      (fuse_sdo),
      .fuse_ack      (fuse_ack),
      .fuse_sdi      (fuse_sdi)
  );

  // SRAM models
  for (genvar i = 0; i < CMB_SRAMS; i++) begin : g_mem
    localparam int TYPE = cmb_inst_type(i);
    localparam int W = cmb_type_width(TYPE);
    localparam int AW = cmb_type_addr_bits(TYPE);
    localparam int ADDR_AT = cmb_addr_offset(i);
    localparam int DATA_AT = cmb_data_offset(i);

    wire [AW-1:0] waddr_pins;
    wire [W-1:0] bmask_pins;
    wire [41:0] repair_pins;

    if (cmb_type_two_port(TYPE) != 0) begin : g_waddr
      assign waddr_pins = mem_waddr[cmb_waddr_offset(i)+:AW];
    end else begin : g_no_waddr
      assign waddr_pins = '0;
    end

    if (cmb_type_bit_mask(TYPE) != 0) begin : g_bmask
      assign bmask_pins = mem_bmask[cmb_mask_offset(i)+:W];
    end else begin : g_no_bmask
      assign bmask_pins = '1;
    end

    // The offset is a localparam, because the call in the part select was
    // evaluated again at every clock edge
    if (cmb_type_repairable(TYPE) != 0) begin : g_repair
      localparam int REPAIR_AT = cmb_repair_offset(i);
      assign repair_pins = mem_repair[REPAIR_AT+:CMB_REPAIR_W];
    end else begin : g_no_repair
      assign repair_pins = '0;
    end

    cmb_sram_model #(
        .INST(i)
    ) u_mem (
        .clk   (clk),
        .me    (mem_me[i]),
        .we    (mem_we[i]),
        .addr  (mem_addr[ADDR_AT+:AW]),
        .waddr (waddr_pins),
        .wdata (mem_wdata[DATA_AT+:W]),
        .bmask (bmask_pins),
        .rdata (mem_rdata[DATA_AT+:W]),
        .test  (mem_test[i]),
        .repair(repair_pins)
    );
  end

  // TCAM models, on the bus positions after the SRAMs
  for (genvar t = 0; t < CMB_TCAMS; t++) begin : g_tcam
    localparam int POSITION = CMB_SRAMS + t;
    localparam int TYPE = cmb_inst_type(POSITION);
    localparam int W = cmb_type_width(TYPE);
    localparam int AW = cmb_type_addr_bits(TYPE);
    localparam int ADDR_AT = cmb_addr_offset(POSITION);
    localparam int DATA_AT = cmb_data_offset(POSITION);
    localparam int SEARCH_AT = cmb_search_index(POSITION);

    cmb_tcam_model #(
        .INST(POSITION)
    ) u_tcam (
        .clk      (clk),
        .me       (mem_me[POSITION]),
        .we       (mem_we[POSITION]),
        .addr     (mem_addr[ADDR_AT+:AW]),
        .wdata    (mem_wdata[DATA_AT+:W]),
        .rdata    (mem_rdata[DATA_AT+:W]),
        .test     (mem_test[POSITION]),
        .search   (mem_search[SEARCH_AT]),
        .key      (mem_key[SEARCH_AT*CMB_KEY_W+:CMB_KEY_W]),
        .hit      (mem_hit[SEARCH_AT]),
        .multi_hit(mem_multi_hit[SEARCH_AT]),
        .index    (mem_index[SEARCH_AT*CMB_INDEX_W+:CMB_INDEX_W])
    );
  end

  // Flash banks and fuse controller
  for (genvar bank = 0; bank < CMB_FLASH_BANKS; bank++) begin : g_flash
    cmb_flash_bank_model #(
        .BANK(bank)
    ) u_flash (
        .clk         (clk),
        .check_enable(checks_armed),
        .cmd_valid   (fl_cmd_valid[bank]),
        .cmd         (fl_cmd[3*bank+:3]),
        .addr        (fl_addr[16*bank+:16]),
        .wdata       (fl_wdata[64*bank+:64]),
        .pulse       (fl_pulse[bank]),
        .test        (fl_test[bank]),
        .rdata       (fl_rdata[64*bank+:64]),
        .busy        (fl_busy[bank])
    );
  end

  cmb_fuse_model u_fuse (
      .clk         (clk),
      .por_n       (por_n),
      .check_enable(checks_armed),
      .req         (fuse_req),
      .write       (fuse_write),
      .shift       (fuse_shift),
      .sdo         (fuse_sdo),
      .ack         (fuse_ack),
      .sdi         (fuse_sdi)
  );

  // Drivers
  cmb_tap_bfm u_tap (
      .tck   (tck),
      .tms   (tms),
      .tdi   (tdi),
      .trst_n(trst_n),
      .tdo   (tdo),
      .tdo_en(tdo_en)
  );

  cmb_apb_bfm u_apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // Summed test power against the budget
  cmb_tb_power_monitor u_power (
      .clk       (clk),
      .mem_test  (mem_test),
      .mem_me    (mem_me),
      .mem_we    (mem_we),
      .mem_search(mem_search),
      .fl_test   (fl_test),
      .bist_done (bist_done),
      .bist_fail (bist_fail),
      .irq       (irq)
  );

  // Test program, or the OpenOCD session with +openocd
  cmb_tb_tests u_tests ();
  cmb_tb_openocd u_openocd ();

  // Watchdog
  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      $display("TEST FAILED watchdog");
      $fatal(1, "no end after %0d cycles", max_cycles);
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Resets
  task automatic assert_rst_n();
    rst_n = 1'b0;
  endtask

  task automatic release_rst_n();
    rst_n = 1'b1;
  endtask

  task automatic warm_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // por_n alone, with the autoload strap set for this power-on
  task automatic por_reset(input bit autoload, input int cycles);
    @(negedge clk);
    fuse_autoload = autoload;
    por_n = 1'b0;
    repeat (cycles) @(negedge clk);
    por_n = 1'b1;
  endtask

  // Both resets and trst_n low together; the synchronizers need a few
  // edges after release before the test may start
  task automatic power_on_reset();
    reset_done = 0;
    @(negedge clk);
    por_n = 1'b0;
    rst_n = 1'b0;
    fork
      u_tap.trst_reset();
      repeat (16) @(negedge clk);
    join
    checks_armed = 1;
    u_apb.check_prdata = 1;
    por_n = 1'b1;
    rst_n = 1'b1;
    repeat (8) @(posedge clk);
    clear_pin_log();
    clear_func_counts();
    reset_done = 1;
    ->reset_done_event;
  endtask

  // Functional accesses through func_*, one instance at a time
  task automatic drive_func(input int inst, input bit read, input bit write,
                            input int unsigned addr, input word_t data, input word_t mask);
    int type_code = cmb_inst_type(inst);
    int width = cmb_type_width(type_code);
    int addr_bits = cmb_type_addr_bits(type_code);
    bit two_port = cmb_type_two_port(type_code) != 0;
    func_me[inst] = two_port ? read : (read || write);
    func_we[inst] = write;
    for (int k = 0; k < addr_bits; k++) begin
      if (!two_port || read) func_addr[cmb_addr_offset(inst)+k] = addr[k];
      if (two_port && write) func_waddr[cmb_waddr_offset(inst)+k] = addr[k];
    end
    for (int k = 0; k < width; k++) begin
      func_wdata[cmb_data_offset(inst)+k] = data[k];
      if (cmb_type_bit_mask(type_code) != 0) func_bmask[cmb_mask_offset(inst)+k] = mask[k];
    end
  endtask

  task automatic func_write(input int inst, input int unsigned addr, input word_t data,
                            input word_t mask = '1);
    @(negedge clk);
    drive_func(inst, 1'b0, 1'b1, addr, data, mask);
    @(negedge clk);
    func_me[inst] = 1'b0;
    func_we[inst] = 1'b0;
  endtask

  task automatic func_read(input int inst, input int unsigned addr, output word_t data);
    int type_code = cmb_inst_type(inst);
    int latency = cmb_type_in_stages(type_code) + cmb_type_out_stages(type_code);
    @(negedge clk);
    drive_func(inst, 1'b1, 1'b0, addr, '0, '0);
    @(negedge clk);
    func_me[inst] = 1'b0;
    func_we[inst] = 1'b0;
    repeat (latency) @(negedge clk);
    data = '0;
    for (int k = 0; k < cmb_type_width(type_code); k++)
      data[k] = mem_rdata[cmb_data_offset(inst)+k];
  endtask

  // Functional search of TCAM instance inst through func_search and
  // func_key, returning the results once they are on the func_ outputs
  task automatic func_lookup(input int inst, input key_t key, output bit hit,
                             output bit multi_hit, output index_t index);
    int tcam = cmb_search_index(inst);
    int type_code = cmb_inst_type(inst);
    int latency = cmb_type_in_stages(type_code) + cmb_type_out_stages(type_code);
    @(negedge clk);
    func_search[tcam] = 1'b1;
    func_key[tcam*CMB_KEY_W+:CMB_KEY_W] = key;
    @(negedge clk);
    func_search[tcam] = 1'b0;
    repeat (latency) @(negedge clk);
    hit = func_hit[tcam];
    multi_hit = func_multi_hit[tcam];
    index = func_index[tcam*CMB_INDEX_W+:CMB_INDEX_W];
  endtask

  // Start-up
  initial begin
    string fault_path;
    longint value;
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    init_arrays();
    if ($value$plusargs("faults=%s", fault_path)) load_fault_file(fault_path);
    power_on_reset();
  end

endmodule
