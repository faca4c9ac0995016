// Reduced top for synthesis: the test access, the scheduler and one RAM group.
//
// It is wired like cmb_top, but the other three RAM groups, the flash
// controller and collars and the repair controller are left out. Their
// controller ports at the scheduler are tied idle and their slices of the
// memory buses are tied low. Their register windows never answer, so the
// arbiter's timeout ends an access to them with an error. Synthesis keeps
// the hierarchy, so the tied inputs do not reach into the scheduler's logic.
module cmb_synth_group_top #(
    parameter integer GROUP = 3,
    parameter integer ADDR_BUS_W = 700,
    parameter integer WADDR_BUS_W = 184,
    parameter integer DATA_BUS_W = 4352,
    parameter integer MASK_BUS_W = 3328
) (
    // Clocks and resets
    input wire clk,
    input wire rst_n,
    input wire por_n,
    input wire tck,
    input wire trst_n,

    // TAP
    input  wire tms,
    input  wire tdi,
    output wire tdo,
    output wire tdo_en,

    // APB
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [15:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // Summary
    output wire bist_busy,
    output wire bist_done,
    output wire bist_fail,
    output wire irq,

    // SRAM functional side, only the group's slices are read
    // verilator lint_off UNUSEDSIGNAL
    input wire [           63:0] func_me,
    input wire [           63:0] func_we,
    input wire [ ADDR_BUS_W-1:0] func_addr,
    input wire [WADDR_BUS_W-1:0] func_waddr,
    input wire [ DATA_BUS_W-1:0] func_wdata,
    input wire [ MASK_BUS_W-1:0] func_bmask,
    // verilator lint_on UNUSEDSIGNAL

    // SRAM macro side
    output wire [           63:0] mem_me,
    output wire [           63:0] mem_we,
    output wire [ ADDR_BUS_W-1:0] mem_addr,
    output wire [WADDR_BUS_W-1:0] mem_waddr,
    output wire [ DATA_BUS_W-1:0] mem_wdata,
    output wire [ MASK_BUS_W-1:0] mem_bmask,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ DATA_BUS_W-1:0] mem_rdata,
    // verilator lint_on UNUSEDSIGNAL
    output wire [           63:0] mem_test
);

  `include "cmb_memory_map.vh"

  localparam integer CONTROLLERS = 5;
  localparam integer WINDOWS = 7;
  localparam integer REPAIR_SLOTS = 8;

  localparam integer FIRST = GROUP * CMB_COLLARS;
  localparam integer LAST = FIRST + CMB_COLLARS;
  localparam integer ADDR_AT = cmb_addr_offset(FIRST);
  localparam integer ADDR_SPAN = cmb_addr_offset(LAST) - ADDR_AT;
  localparam integer DATA_AT = cmb_data_offset(FIRST);
  localparam integer DATA_SPAN = cmb_data_offset(LAST) - DATA_AT;
  localparam integer WADDR_AT = cmb_waddr_offset(FIRST);
  localparam integer WADDR_SPAN = cmb_waddr_offset(LAST) - WADDR_AT;
  localparam integer MASK_AT = cmb_mask_offset(FIRST);
  localparam integer MASK_SPAN = cmb_mask_offset(LAST) - MASK_AT;
  localparam integer WADDR_SPAN_PORT = (WADDR_SPAN > 0) ? WADDR_SPAN : 1;
  localparam integer MASK_SPAN_PORT = (MASK_SPAN > 0) ? MASK_SPAN : 1;

  // Resets
  wire clk_rst_n;
  wire por_rst_n;
  wire tck_rst_n;
  wire tck_por_rst_n;

  cmb_reset_sync u_clk_reset (
      .clk      (clk),
      .rst_in_n (rst_n & por_n),
      .rst_out_n(clk_rst_n)
  );

  cmb_reset_sync u_por_reset (
      .clk      (clk),
      .rst_in_n (por_n),
      .rst_out_n(por_rst_n)
  );

  cmb_reset_sync u_tck_reset (
      .clk      (tck),
      .rst_in_n (trst_n),
      .rst_out_n(tck_rst_n)
  );

  cmb_reset_sync u_tck_por_reset (
      .clk      (tck),
      .rst_in_n (por_n),
      .rst_out_n(tck_por_rst_n)
  );

  // TAP and crossing
  wire        tap_reset;
  wire        tap_idle;
  wire        tap_capture_ir;
  wire        tap_capture_dr;
  wire        tap_shift_dr;
  wire        tap_update_dr;
  wire        reg_access_select;
  wire        reg_access_tdo;
  wire [31:0] status_snapshot;
  wire [31:0] summary_status;

  wire        tap_reg_valid;
  wire        tap_reg_write;
  wire [15:0] tap_reg_addr;
  wire [31:0] tap_reg_wdata;
  wire        tap_reg_done;
  wire        tap_reg_error;
  wire [31:0] tap_reg_rdata;

  cmb_tap u_tap (
      .tck              (tck),
      .trst_n           (trst_n),
      .tck_rst_n        (tck_rst_n),
      .tms              (tms),
      .tdi              (tdi),
      .tdo              (tdo),
      .tdo_en           (tdo_en),
      .tap_reset        (tap_reset),
      .tap_idle         (tap_idle),
      .tap_capture_ir   (tap_capture_ir),
      .tap_capture_dr   (tap_capture_dr),
      .tap_shift_dr     (tap_shift_dr),
      .tap_update_dr    (tap_update_dr),
      .reg_access_select(reg_access_select),
      .reg_access_tdo   (reg_access_tdo),
      .status_snapshot  (status_snapshot)
  );

  cmb_tap_regif u_regif (
      .tck              (tck),
      .tck_rst_n        (tck_rst_n),
      .tck_por_rst_n    (tck_por_rst_n),
      .tdi              (tdi),
      .tap_reset        (tap_reset),
      .tap_idle         (tap_idle),
      .tap_capture_ir   (tap_capture_ir),
      .tap_capture_dr   (tap_capture_dr),
      .tap_shift_dr     (tap_shift_dr),
      .tap_update_dr    (tap_update_dr),
      .reg_access_select(reg_access_select),
      .reg_access_tdo   (reg_access_tdo),
      .status_snapshot  (status_snapshot),
      .clk              (clk),
      .rst_n            (clk_rst_n),
      .por_rst_n        (por_rst_n),
      .summary_status   (summary_status),
      .m_reg_valid      (tap_reg_valid),
      .m_reg_write      (tap_reg_write),
      .m_reg_addr       (tap_reg_addr),
      .m_reg_wdata      (tap_reg_wdata),
      .m_reg_done       (tap_reg_done),
      .m_reg_error      (tap_reg_error),
      .m_reg_rdata      (tap_reg_rdata)
  );

  // APB
  wire        apb_reg_valid;
  wire        apb_reg_write;
  wire [15:0] apb_reg_addr;
  wire [31:0] apb_reg_wdata;
  wire        apb_reg_done;
  wire        apb_reg_error;
  wire [31:0] apb_reg_rdata;

  cmb_apb_slave u_apb (
      .clk        (clk),
      .rst_n      (clk_rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .m_reg_valid(apb_reg_valid),
      .m_reg_write(apb_reg_write),
      .m_reg_addr (apb_reg_addr),
      .m_reg_wdata(apb_reg_wdata),
      .m_reg_done (apb_reg_done),
      .m_reg_error(apb_reg_error),
      .m_reg_rdata(apb_reg_rdata)
  );

  // Register windows
  wire [   WINDOWS-1:0] blk_valid;
  wire                  blk_write;
  wire [          11:0] blk_addr;
  wire [          31:0] blk_wdata;
  wire [   WINDOWS-1:0] blk_done;
  wire [   WINDOWS-1:0] blk_error;
  wire [WINDOWS*32-1:0] blk_rdata;

  cmb_reg_arbiter u_arbiter (
      .clk        (clk),
      .rst_n      (clk_rst_n),
      .s_tap_valid(tap_reg_valid),
      .s_tap_write(tap_reg_write),
      .s_tap_addr (tap_reg_addr),
      .s_tap_wdata(tap_reg_wdata),
      .s_tap_done (tap_reg_done),
      .s_tap_error(tap_reg_error),
      .s_tap_rdata(tap_reg_rdata),
      .s_apb_valid(apb_reg_valid),
      .s_apb_write(apb_reg_write),
      .s_apb_addr (apb_reg_addr),
      .s_apb_wdata(apb_reg_wdata),
      .s_apb_done (apb_reg_done),
      .s_apb_error(apb_reg_error),
      .s_apb_rdata(apb_reg_rdata),
      .m_blk_valid(blk_valid),
      .m_blk_write(blk_write),
      .m_blk_addr (blk_addr),
      .m_blk_wdata(blk_wdata),
      .s_blk_done (blk_done),
      .s_blk_error(blk_error),
      .s_blk_rdata(blk_rdata)
  );


  // Scheduler
  wire [CONTROLLERS-1:0] ctrl_start;
  wire [CONTROLLERS-1:0] ctrl_abort;
  wire                   cfg_locked;
  wire [CONTROLLERS-1:0] ctrl_busy;
  wire [CONTROLLERS-1:0] ctrl_done;
  wire [CONTROLLERS-1:0] ctrl_fail;
  wire [CONTROLLERS-1:0] ctrl_error;
  wire [           63:0] seq_collar_enable;
  wire [            3:0] seq_sequential;
  wire                   repair_busy;
  wire                   repair_loaded;
  wire [            1:0] flash_bank_enable;
  wire                   flash_parallel;

  cmb_scheduler u_scheduler (
      .clk              (clk),
      .rst_n            (clk_rst_n),
      .s_reg_valid      (blk_valid[0]),
      .s_reg_write      (blk_write),
      .s_reg_addr       (blk_addr),
      .s_reg_wdata      (blk_wdata),
      .s_reg_done       (blk_done[0]),
      .s_reg_error      (blk_error[0]),
      .s_reg_rdata      (blk_rdata[31:0]),
      .ctrl_start       (ctrl_start),
      .ctrl_abort       (ctrl_abort),
      .cfg_locked       (cfg_locked),
      .ctrl_busy        (ctrl_busy),
      .ctrl_done        (ctrl_done),
      .ctrl_fail        (ctrl_fail),
      .ctrl_error       (ctrl_error),
      .seq_collar_enable(seq_collar_enable),
      .seq_sequential   (seq_sequential),
      .flash_bank_enable(flash_bank_enable),
      .flash_parallel   (flash_parallel),
      .repair_busy      (repair_busy),
      .repair_loaded    (repair_loaded),
      .bist_busy        (bist_busy),
      .bist_done        (bist_done),
      .bist_fail        (bist_fail),
      .irq              (irq),
      .summary_status   (summary_status)
  );

  // Controllers left out stay idle
  wire [ 15:0] group_collar_enable;
  wire         group_sequential;
  wire         group_busy;
  wire         group_done;
  wire         group_fail;
  wire         group_error;

  generate
    genvar controller;
    for (controller = 0; controller < CONTROLLERS; controller = controller + 1) begin : g_controller
      if (controller == GROUP) begin : g_present
        assign ctrl_busy[controller]  = group_busy;
        assign ctrl_done[controller]  = group_done;
        assign ctrl_fail[controller]  = group_fail;
        assign ctrl_error[controller] = group_error;
      end else begin : g_absent
        assign ctrl_busy[controller]  = 1'b0;
        assign ctrl_done[controller]  = 1'b0;
        assign ctrl_fail[controller]  = 1'b0;
        assign ctrl_error[controller] = 1'b0;
      end
    end
  endgenerate

  assign repair_busy = 1'b0;
  assign repair_loaded = 1'b0;

  // Absent windows never answer
  generate
    genvar window;
    for (window = 1; window < WINDOWS; window = window + 1) begin : g_window
      if (window != GROUP + 1) begin : g_absent
        assign blk_done[window] = 1'b0;
        assign blk_error[window] = 1'b0;
        assign blk_rdata[32*window+:32] = 32'd0;
      end
    end
  endgenerate

  // Memory bus slices of the group, the rest tied low
  wire [WADDR_SPAN_PORT-1:0] group_func_waddr;
  // verilator lint_off UNUSEDSIGNAL
  wire [WADDR_SPAN_PORT-1:0] group_mem_waddr;
  // verilator lint_on UNUSEDSIGNAL
  wire [ MASK_SPAN_PORT-1:0] group_func_bmask;
  wire [ MASK_SPAN_PORT-1:0] group_mem_bmask;
  wire [ 15:0]               group_mem_me;
  wire [ 15:0]               group_mem_we;
  wire [ 15:0]               group_mem_test;
  wire [ ADDR_SPAN-1:0]      group_mem_addr;
  wire [ DATA_SPAN-1:0]      group_mem_wdata;

  generate
    if (WADDR_SPAN > 0) begin : g_waddr
      assign group_func_waddr = func_waddr[WADDR_AT+:WADDR_SPAN];
    end else begin : g_no_waddr
      assign group_func_waddr = 1'b0;
    end

    if (MASK_SPAN > 0) begin : g_bmask
      assign group_func_bmask = func_bmask[MASK_AT+:MASK_SPAN];
    end else begin : g_no_bmask
      assign group_func_bmask = 1'b0;
    end
  endgenerate

  assign mem_me = {48'd0, group_mem_me} << FIRST;
  assign mem_we = {48'd0, group_mem_we} << FIRST;
  assign mem_test = {48'd0, group_mem_test} << FIRST;
  assign mem_addr = {{(ADDR_BUS_W - ADDR_SPAN) {1'b0}}, group_mem_addr} << ADDR_AT;
  assign mem_wdata = {{(DATA_BUS_W - DATA_SPAN) {1'b0}}, group_mem_wdata} << DATA_AT;
  assign mem_waddr = (WADDR_SPAN > 0)
      ? {{(WADDR_BUS_W - WADDR_SPAN_PORT) {1'b0}}, group_mem_waddr} << WADDR_AT
      : {WADDR_BUS_W{1'b0}};
  assign mem_bmask = (MASK_SPAN > 0)
      ? {{(MASK_BUS_W - MASK_SPAN_PORT) {1'b0}}, group_mem_bmask} << MASK_AT
      : {MASK_BUS_W{1'b0}};

  // Repair chain and results go nowhere
  // verilator lint_off UNUSEDSIGNAL
  wire [REPAIR_SLOTS*CMB_REPAIR_W-1:0] group_repair;
  wire [REPAIR_SLOTS*CMB_REPAIR_W-1:0] group_result;
  wire [             REPAIR_SLOTS*20-1:0] group_status;
  wire [                REPAIR_SLOTS-1:0] group_pending;
  wire [                REPAIR_SLOTS-1:0] group_unrepairable;
  wire                                    group_chain_so;
  // verilator lint_on UNUSEDSIGNAL

  cmb_ram_group #(
      .GROUP          (GROUP),
      .REPAIR_SLOTS   (REPAIR_SLOTS),
      .REPAIR_W       (CMB_REPAIR_W),
      .ADDR_SPAN      (ADDR_SPAN),
      .WADDR_SPAN_PORT(WADDR_SPAN_PORT),
      .DATA_SPAN      (DATA_SPAN),
      .MASK_SPAN_PORT (MASK_SPAN_PORT)
  ) u_group (
      .clk                  (clk),
      .rst_n                (clk_rst_n),
      .por_rst_n            (por_rst_n),
      .s_reg_valid          (blk_valid[GROUP+1]),
      .s_reg_write          (blk_write),
      .s_reg_addr           (blk_addr),
      .s_reg_wdata          (blk_wdata),
      .s_reg_done           (blk_done[GROUP+1]),
      .s_reg_error          (blk_error[GROUP+1]),
      .s_reg_rdata          (blk_rdata[32*(GROUP+1)+:32]),
      .ctrl_start           (ctrl_start[GROUP]),
      .ctrl_abort           (ctrl_abort[GROUP]),
      .cfg_locked           (cfg_locked),
      .ctrl_busy            (group_busy),
      .ctrl_done            (group_done),
      .ctrl_fail            (group_fail),
      .ctrl_error           (group_error),
      .seq_collar_enable    (group_collar_enable),
      .seq_sequential       (group_sequential),
      .func_me              (func_me[FIRST+:CMB_COLLARS]),
      .func_we              (func_we[FIRST+:CMB_COLLARS]),
      .func_addr            (func_addr[ADDR_AT+:ADDR_SPAN]),
      .func_waddr           (group_func_waddr),
      .func_wdata           (func_wdata[DATA_AT+:DATA_SPAN]),
      .func_bmask           (group_func_bmask),
      .mem_me               (group_mem_me),
      .mem_we               (group_mem_we),
      .mem_addr             (group_mem_addr),
      .mem_waddr            (group_mem_waddr),
      .mem_wdata            (group_mem_wdata),
      .mem_bmask            (group_mem_bmask),
      .mem_rdata            (mem_rdata[DATA_AT+:DATA_SPAN]),
      .mem_test             (group_mem_test),
      .mem_repair           (group_repair),
      .repair_busy          (repair_busy),
      .repair_chain_si      (1'b0),
      .repair_chain_so      (group_chain_so),
      .repair_capture       (1'b0),
      .repair_shift         (1'b0),
      .repair_update        (1'b0),
      .repair_apply         (1'b0),
      .repair_clear         (1'b0),
      .repair_mask          ({REPAIR_SLOTS{1'b0}}),
      .analysis_result      (group_result),
      .analysis_status      (group_status),
      .analysis_pending     (group_pending),
      .analysis_unrepairable(group_unrepairable)
  );

  // Collar enables of the group alone, no flash bank
  assign seq_collar_enable = {48'd0, group_collar_enable} << (16 * GROUP);
  assign seq_sequential = {3'd0, group_sequential} << GROUP;
  assign flash_bank_enable = 2'd0;
  assign flash_parallel = 1'b0;

endmodule
