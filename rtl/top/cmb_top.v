// Corsham-MBIST top: test access, scheduler, four RAM groups, flash and repair.
//
// Register accesses arrive from the TAP (through the TCK crossing) or from APB
// and are decoded by the arbiter into seven windows. The scheduler starts the
// controllers, and each RAM group drives its 16 collars. The packed memory
// buses follow the inventory in cmb_memory_map.vh.
module cmb_top #(
    parameter integer ADDR_BUS_W = 700,
    parameter integer WADDR_BUS_W = 184,
    parameter integer DATA_BUS_W = 4352,
    parameter integer MASK_BUS_W = 3328,
    parameter integer REPAIR_BUS_W = 1008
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
    input  wire fuse_autoload,

    // SRAM functional side
    input wire [            63:0] func_me,
    input wire [            63:0] func_we,
    input wire [  ADDR_BUS_W-1:0] func_addr,
    input wire [ WADDR_BUS_W-1:0] func_waddr,
    input wire [  DATA_BUS_W-1:0] func_wdata,
    input wire [  MASK_BUS_W-1:0] func_bmask,

    // SRAM macro side
    output wire [            63:0] mem_me,
    output wire [            63:0] mem_we,
    output wire [  ADDR_BUS_W-1:0] mem_addr,
    output wire [ WADDR_BUS_W-1:0] mem_waddr,
    output wire [  DATA_BUS_W-1:0] mem_wdata,
    output wire [  MASK_BUS_W-1:0] mem_bmask,
    input  wire [  DATA_BUS_W-1:0] mem_rdata,
    output wire [            63:0] mem_test,
    output wire [REPAIR_BUS_W-1:0] mem_repair,

    // Flash banks
    output wire [  1:0] fl_cmd_valid,
    output wire [  5:0] fl_cmd,
    output wire [ 31:0] fl_addr,
    output wire [127:0] fl_wdata,
    output wire [  1:0] fl_pulse,
    output wire [  1:0] fl_test,
    input  wire [127:0] fl_rdata,
    input  wire [  1:0] fl_busy,
    input  wire [  1:0] flf_cmd_valid,
    input  wire [  5:0] flf_cmd,
    input  wire [ 31:0] flf_addr,
    input  wire [127:0] flf_wdata,
    input  wire [  1:0] flf_pulse,

    // Fuse controller
    output wire fuse_req,
    output wire fuse_write,
    output wire fuse_shift,
    output wire fuse_sdo,
    input  wire fuse_ack,
    input  wire fuse_sdi
);

  `include "cmb_memory_map.vh"

  localparam integer CONTROLLERS = 5;
  localparam integer WINDOWS = 7;
  localparam integer FLASH = 4;
  localparam integer REPAIR = 6;
  localparam integer REPAIR_SLOTS = 8;
  localparam integer REPAIR_GROUPS = 3;

  // Port widths must match the inventory
  generate
    if (ADDR_BUS_W != CMB_ADDR_BUS_W || WADDR_BUS_W != CMB_WADDR_BUS_W
        || DATA_BUS_W != CMB_DATA_BUS_W || MASK_BUS_W != CMB_MASK_BUS_W
        || REPAIR_BUS_W != CMB_REPAIR_BUS_W) begin : g_width_mismatch
      cmb_top_width_mismatch u_width_mismatch ();
    end
  endgenerate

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

  // Repair controller and chain, which runs from group 2 down to group 0
  wire [      CMB_REPAIRABLE-1:0] repair_mask;
  wire                                repair_apply;
  wire                                repair_clear;
  wire                                repair_capture;
  wire                                repair_shift;
  wire                                repair_update;
  // verilator lint_off UNUSEDSIGNAL
  // Group 3 has no repairable memory, so its slices go nowhere
  wire [CMB_GROUPS*REPAIR_SLOTS*CMB_REPAIR_W-1:0] group_repair;
  wire [CMB_GROUPS*REPAIR_SLOTS*CMB_REPAIR_W-1:0] group_result;
  wire [     CMB_GROUPS*REPAIR_SLOTS*20-1:0] group_status;
  wire [        CMB_GROUPS*REPAIR_SLOTS-1:0] group_pending;
  wire [        CMB_GROUPS*REPAIR_SLOTS-1:0] group_unrepairable;
  // verilator lint_on UNUSEDSIGNAL
  wire [                  REPAIR_GROUPS:0] repair_chain;

  localparam integer REPAIR_BITS = CMB_REPAIRABLE * CMB_REPAIR_W;

  // RESOURCE updates under way, group 3 has no repair register
  // verilator lint_off UNUSEDSIGNAL
  wire [CMB_GROUPS-1:0] group_resource_update;
  // verilator lint_on UNUSEDSIGNAL
  wire resource_update = |group_resource_update[REPAIR_GROUPS-1:0];

  cmb_repair_ctrl #(
      .REPAIRABLE(CMB_REPAIRABLE)
  ) u_repair_ctrl (
      .clk                  (clk),
      .rst_n                (clk_rst_n),
      .por_rst_n            (por_rst_n),
      .fuse_autoload        (fuse_autoload),
      .s_reg_valid          (blk_valid[REPAIR]),
      .s_reg_write          (blk_write),
      .s_reg_addr           (blk_addr),
      .s_reg_wdata          (blk_wdata),
      .s_reg_done           (blk_done[REPAIR]),
      .s_reg_error          (blk_error[REPAIR]),
      .s_reg_rdata          (blk_rdata[32*REPAIR+:32]),
      .sched_busy           (cfg_locked),
      .resource_update      (resource_update),
      .repair_busy          (repair_busy),
      .repair_loaded        (repair_loaded),
      .repair_value         (group_repair[REPAIR_BITS-1:0]),
      .analysis_result      (group_result[REPAIR_BITS-1:0]),
      .analysis_status      (group_status[CMB_REPAIRABLE*20-1:0]),
      .analysis_pending     (group_pending[CMB_REPAIRABLE-1:0]),
      .analysis_unrepairable(group_unrepairable[CMB_REPAIRABLE-1:0]),
      .repair_mask          (repair_mask),
      .repair_apply         (repair_apply),
      .repair_clear         (repair_clear),
      .chain_capture        (repair_capture),
      .chain_shift          (repair_shift),
      .chain_update         (repair_update),
      .chain_si             (repair_chain[REPAIR_GROUPS]),
      .chain_so             (repair_chain[0]),
      .fuse_req             (fuse_req),
      .fuse_write           (fuse_write),
      .fuse_shift           (fuse_shift),
      .fuse_sdo             (fuse_sdo),
      .fuse_ack             (fuse_ack),
      .fuse_sdi             (fuse_sdi)
  );

  assign mem_repair = group_repair[REPAIR_BITS-1:0];

  // RAM groups
  genvar group;
  generate
    for (group = 0; group < CMB_GROUPS; group = group + 1) begin : g_group
      localparam integer FIRST = group * CMB_COLLARS;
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

      wire [WADDR_SPAN_PORT-1:0] group_func_waddr;
      // verilator lint_off UNUSEDSIGNAL
      // Group 2 has no two-port memory, so its one-bit stub goes nowhere
      wire [WADDR_SPAN_PORT-1:0] group_mem_waddr;
      // verilator lint_on UNUSEDSIGNAL
      wire [ MASK_SPAN_PORT-1:0] group_func_bmask;
      wire [ MASK_SPAN_PORT-1:0] group_mem_bmask;
      wire [   REPAIR_SLOTS-1:0] group_mask;
      wire                       group_chain_si;
      // verilator lint_off UNUSEDSIGNAL
      // Group 3's chain end goes nowhere
      wire                       group_chain_so;
      // verilator lint_on UNUSEDSIGNAL

      if (WADDR_SPAN > 0) begin : g_waddr
        assign group_func_waddr = func_waddr[WADDR_AT+:WADDR_SPAN];
        assign mem_waddr[WADDR_AT+:WADDR_SPAN] = group_mem_waddr;
      end else begin : g_no_waddr
        assign group_func_waddr = 1'b0;
      end

      // Group 3 has no repairable memory and stays off the chain
      if (group < REPAIR_GROUPS) begin : g_chain
        assign group_mask = repair_mask[REPAIR_SLOTS*group+:REPAIR_SLOTS];
        assign group_chain_si = repair_chain[group+1];
        assign repair_chain[group] = group_chain_so;
      end else begin : g_no_chain
        assign group_mask = {REPAIR_SLOTS{1'b0}};
        assign group_chain_si = 1'b0;
      end

      if (MASK_SPAN > 0) begin : g_bmask
        assign group_func_bmask = func_bmask[MASK_AT+:MASK_SPAN];
        assign mem_bmask[MASK_AT+:MASK_SPAN] = group_mem_bmask;
      end else begin : g_no_bmask
        assign group_func_bmask = 1'b0;
      end

      cmb_ram_group #(
          .GROUP          (group),
          .REPAIR_SLOTS   (REPAIR_SLOTS),
          .REPAIR_W       (CMB_REPAIR_W),
          .ADDR_SPAN      (ADDR_SPAN),
          .WADDR_SPAN_PORT(WADDR_SPAN_PORT),
          .DATA_SPAN      (DATA_SPAN),
          .MASK_SPAN_PORT (MASK_SPAN_PORT)
      ) u_group (
          .clk              (clk),
          .rst_n            (clk_rst_n),
          .por_rst_n        (por_rst_n),
          .s_reg_valid      (blk_valid[group+1]),
          .s_reg_write      (blk_write),
          .s_reg_addr       (blk_addr),
          .s_reg_wdata      (blk_wdata),
          .s_reg_done       (blk_done[group+1]),
          .s_reg_error      (blk_error[group+1]),
          .s_reg_rdata      (blk_rdata[32*(group+1)+:32]),
          .ctrl_start       (ctrl_start[group]),
          .ctrl_abort       (ctrl_abort[group]),
          .cfg_locked       (cfg_locked),
          .ctrl_busy        (ctrl_busy[group]),
          .ctrl_done        (ctrl_done[group]),
          .ctrl_fail        (ctrl_fail[group]),
          .ctrl_error       (ctrl_error[group]),
          .seq_collar_enable(seq_collar_enable[16*group+:16]),
          .seq_sequential   (seq_sequential[group]),
          .func_me          (func_me[FIRST+:CMB_COLLARS]),
          .func_we          (func_we[FIRST+:CMB_COLLARS]),
          .func_addr        (func_addr[ADDR_AT+:ADDR_SPAN]),
          .func_waddr       (group_func_waddr),
          .func_wdata       (func_wdata[DATA_AT+:DATA_SPAN]),
          .func_bmask       (group_func_bmask),
          .mem_me           (mem_me[FIRST+:CMB_COLLARS]),
          .mem_we           (mem_we[FIRST+:CMB_COLLARS]),
          .mem_addr         (mem_addr[ADDR_AT+:ADDR_SPAN]),
          .mem_waddr        (group_mem_waddr),
          .mem_wdata        (mem_wdata[DATA_AT+:DATA_SPAN]),
          .mem_bmask        (group_mem_bmask),
          .mem_rdata        (mem_rdata[DATA_AT+:DATA_SPAN]),
          .mem_test         (mem_test[FIRST+:CMB_COLLARS]),
          .mem_repair       (group_repair[REPAIR_SLOTS*CMB_REPAIR_W*group+:REPAIR_SLOTS*CMB_REPAIR_W]),
          .repair_busy      (repair_busy),
          .resource_update  (group_resource_update[group]),
          .repair_chain_si  (group_chain_si),
          .repair_chain_so  (group_chain_so),
          .repair_capture   (repair_capture),
          .repair_shift     (repair_shift),
          .repair_update    (repair_update),
          .repair_apply     (repair_apply),
          .repair_clear     (repair_clear),
          .repair_mask      (group_mask),
          .analysis_result  (group_result[REPAIR_SLOTS*CMB_REPAIR_W*group+:REPAIR_SLOTS*CMB_REPAIR_W]),
          .analysis_status  (group_status[REPAIR_SLOTS*20*group+:REPAIR_SLOTS*20]),
          .analysis_pending (group_pending[REPAIR_SLOTS*group+:REPAIR_SLOTS]),
          .analysis_unrepairable(group_unrepairable[REPAIR_SLOTS*group+:REPAIR_SLOTS])
      );
    end
  endgenerate

  // Flash controller and collars
  wire [  1:0] bank_test;
  wire [  1:0] bank_cmd_valid;
  wire [  5:0] bank_cmd;
  wire [ 31:0] bank_addr;
  wire [127:0] bank_wdata;
  wire [  1:0] bank_pulse;
  wire [127:0] bank_rdata;
  wire [  1:0] bank_busy;

  cmb_flash_bist u_flash (
      .clk              (clk),
      .rst_n            (clk_rst_n),
      .s_reg_valid      (blk_valid[FLASH+1]),
      .s_reg_write      (blk_write),
      .s_reg_addr       (blk_addr),
      .s_reg_wdata      (blk_wdata),
      .s_reg_done       (blk_done[FLASH+1]),
      .s_reg_error      (blk_error[FLASH+1]),
      .s_reg_rdata      (blk_rdata[32*(FLASH+1)+:32]),
      .ctrl_start       (ctrl_start[FLASH]),
      .ctrl_abort       (ctrl_abort[FLASH]),
      .cfg_locked       (cfg_locked),
      .ctrl_busy        (ctrl_busy[FLASH]),
      .ctrl_done        (ctrl_done[FLASH]),
      .ctrl_fail        (ctrl_fail[FLASH]),
      .ctrl_error       (ctrl_error[FLASH]),
      .flash_bank_enable(flash_bank_enable),
      .flash_parallel   (flash_parallel),
      .bank_test        (bank_test),
      .bank_cmd_valid   (bank_cmd_valid),
      .bank_cmd         (bank_cmd),
      .bank_addr        (bank_addr),
      .bank_wdata       (bank_wdata),
      .bank_pulse       (bank_pulse),
      .bank_rdata       (bank_rdata),
      .bank_busy        (bank_busy)
  );

  genvar bank;
  generate
    for (bank = 0; bank < CMB_FLASH_BANKS; bank = bank + 1) begin : g_flash
      cmb_flash_collar u_collar (
          .clk          (clk),
          .rst_n        (clk_rst_n),
          .test         (bank_test[bank]),
          .cmd_valid    (bank_cmd_valid[bank]),
          .cmd          (bank_cmd[3*bank+:3]),
          .addr         (bank_addr[16*bank+:16]),
          .wdata        (bank_wdata[64*bank+:64]),
          .pulse        (bank_pulse[bank]),
          .rdata        (bank_rdata[64*bank+:64]),
          .busy         (bank_busy[bank]),
          .flf_cmd_valid(flf_cmd_valid[bank]),
          .flf_cmd      (flf_cmd[3*bank+:3]),
          .flf_addr     (flf_addr[16*bank+:16]),
          .flf_wdata    (flf_wdata[64*bank+:64]),
          .flf_pulse    (flf_pulse[bank]),
          .fl_cmd_valid (fl_cmd_valid[bank]),
          .fl_cmd       (fl_cmd[3*bank+:3]),
          .fl_addr      (fl_addr[16*bank+:16]),
          .fl_wdata     (fl_wdata[64*bank+:64]),
          .fl_pulse     (fl_pulse[bank]),
          .fl_test      (fl_test[bank]),
          .fl_rdata     (fl_rdata[64*bank+:64]),
          .fl_busy      (fl_busy[bank])
      );
    end
  endgenerate

endmodule
