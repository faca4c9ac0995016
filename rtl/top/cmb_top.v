// Corsham-MBIST top: test access, scheduler, four RAM groups, flash and repair.
//
// Register accesses arrive from the TAP (through the TCK crossing) or from APB
// and are decoded by the arbiter into seven windows. The scheduler starts the
// controllers, and each RAM group drives its 16 collars, or 18 in group 2,
// whose collars 16 and 17 are the TCAMs. The packed memory buses follow the
// bus positions of the inventory in cmb_memory_map.vh, and the TCAMs' search
// results pass straight through to the functional side.
module cmb_top #(
    parameter integer ADDR_BUS_W = 716,
    parameter integer WADDR_BUS_W = 184,
    parameter integer DATA_BUS_W = 4482,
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

    // SRAM and TCAM functional side
    input wire [            65:0] func_me,
    input wire [            65:0] func_we,
    input wire [  ADDR_BUS_W-1:0] func_addr,
    input wire [ WADDR_BUS_W-1:0] func_waddr,
    input wire [  DATA_BUS_W-1:0] func_wdata,
    input wire [  MASK_BUS_W-1:0] func_bmask,

    // SRAM and TCAM macro side
    output wire [            65:0] mem_me,
    output wire [            65:0] mem_we,
    output wire [  ADDR_BUS_W-1:0] mem_addr,
    output wire [ WADDR_BUS_W-1:0] mem_waddr,
    output wire [  DATA_BUS_W-1:0] mem_wdata,
    output wire [  MASK_BUS_W-1:0] mem_bmask,
    input  wire [  DATA_BUS_W-1:0] mem_rdata,
    output wire [            65:0] mem_test,
    output wire [REPAIR_BUS_W-1:0] mem_repair,

    // TCAM search pins
    input  wire [ 1:0] func_search,
    input  wire [63:0] func_key,
    output wire [ 1:0] func_hit,
    output wire [ 1:0] func_multi_hit,
    output wire [15:0] func_index,
    output wire [ 1:0] mem_search,
    output wire [63:0] mem_key,
    input  wire [ 1:0] mem_hit,
    input  wire [ 1:0] mem_multi_hit,
    input  wire [15:0] mem_index,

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
        || REPAIR_BUS_W != CMB_REPAIR_BUS_W || CMB_INSTANCES != 66 || CMB_TCAMS != 2
        || CMB_KEY_BUS_W != 64 || CMB_INDEX_BUS_W != 16) begin : g_width_mismatch
      cmb_top_width_mismatch u_width_mismatch ();
    end
  endgenerate

  // Search results pass straight through, with no flop and no mux, so the
  // functional side sees the results of test searches as well
  assign func_hit = mem_hit;
  assign func_multi_hit = mem_multi_hit;
  assign func_index = mem_index;

  // Resets
  // The retimed warm reset asserts one edge after clk_rst_n. It decides every
  // landing in state that rst_n does not clear, and the register path from
  // the APB pins and the TAP crossing through the arbiter to the repair
  // window resets on it, so its answers agree with those landings.
  wire clk_rst_n;
  wire clk_retimed_rst_n;
  wire por_rst_n;
  wire tck_rst_n;
  wire tck_por_rst_n;
  // verilator lint_off UNUSEDSIGNAL
  // Only the warm reset needs its retimed copy
  wire por_retimed_rst_n;
  wire tck_retimed_rst_n;
  wire tck_por_retimed_rst_n;
  // verilator lint_on UNUSEDSIGNAL

  cmb_reset_sync u_clk_reset (
      .clk          (clk),
      .rst_in_n     (rst_n & por_n),
      .rst_out_n    (clk_rst_n),
      .retimed_rst_n(clk_retimed_rst_n)
  );

  cmb_reset_sync u_por_reset (
      .clk          (clk),
      .rst_in_n     (por_n),
      .rst_out_n    (por_rst_n),
      .retimed_rst_n(por_retimed_rst_n)
  );

  cmb_reset_sync u_tck_reset (
      .clk          (tck),
      .rst_in_n     (trst_n),
      .rst_out_n    (tck_rst_n),
      .retimed_rst_n(tck_retimed_rst_n)
  );

  cmb_reset_sync u_tck_por_reset (
      .clk          (tck),
      .rst_in_n     (por_n),
      .rst_out_n    (tck_por_rst_n),
      .retimed_rst_n(tck_por_retimed_rst_n)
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
      .rst_n            (clk_retimed_rst_n),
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
      .rst_n      (clk_retimed_rst_n),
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
      .rst_n      (clk_retimed_rst_n),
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
  wire [CMB_INSTANCES-1:0] seq_collar_enable;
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
      .flash_test       (fl_test),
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
      .rst_n                (clk_retimed_rst_n),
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

  // RAM groups. Each group's buses are gathered collar by collar from the
  // bus positions of the packed buses.
  genvar group;
  genvar collar;
  generate
    for (group = 0; group < CMB_GROUPS; group = group + 1) begin : g_group
      localparam integer COLLARS = cmb_group_collars(group);
      localparam integer ADDR_SPAN = cmb_group_addr_offset(group, COLLARS);
      localparam integer DATA_SPAN = cmb_group_data_offset(group, COLLARS);
      localparam integer WADDR_SPAN = cmb_group_waddr_offset(group, COLLARS);
      localparam integer MASK_SPAN = cmb_group_mask_offset(group, COLLARS);
      localparam integer SEARCHES = cmb_group_search_offset(group, COLLARS);
      localparam integer WADDR_SPAN_PORT = (WADDR_SPAN > 0) ? WADDR_SPAN : 1;
      localparam integer MASK_SPAN_PORT = (MASK_SPAN > 0) ? MASK_SPAN : 1;
      localparam integer SEARCH_PORT = (SEARCHES > 0) ? SEARCHES : 1;

      wire [        COLLARS-1:0] group_func_me;
      wire [        COLLARS-1:0] group_func_we;
      wire [      ADDR_SPAN-1:0] group_func_addr;
      wire [WADDR_SPAN_PORT-1:0] group_func_waddr;
      wire [      DATA_SPAN-1:0] group_func_wdata;
      wire [ MASK_SPAN_PORT-1:0] group_func_bmask;
      wire [        COLLARS-1:0] group_mem_me;
      wire [        COLLARS-1:0] group_mem_we;
      wire [      ADDR_SPAN-1:0] group_mem_addr;
      wire [      DATA_SPAN-1:0] group_mem_wdata;
      wire [ MASK_SPAN_PORT-1:0] group_mem_bmask;
      wire [      DATA_SPAN-1:0] group_mem_rdata;
      wire [        COLLARS-1:0] group_mem_test;
      wire [    SEARCH_PORT-1:0] group_func_search;
      wire [SEARCH_PORT*CMB_KEY_W-1:0] group_func_key;
      wire [    SEARCH_PORT-1:0] group_mem_hit;
      wire [    SEARCH_PORT-1:0] group_mem_multi_hit;
      wire [SEARCH_PORT*CMB_INDEX_W-1:0] group_mem_index;
      wire [        COLLARS-1:0] group_collar_enable;
      // verilator lint_off UNUSEDSIGNAL
      // Group 2 has no two-port memory and groups 0, 1 and 3 no TCAM, so
      // their one-bit stubs go nowhere
      wire [WADDR_SPAN_PORT-1:0] group_mem_waddr;
      wire [    SEARCH_PORT-1:0] group_mem_search;
      wire [SEARCH_PORT*CMB_KEY_W-1:0] group_mem_key;
      // verilator lint_on UNUSEDSIGNAL
      wire [   REPAIR_SLOTS-1:0] group_mask;
      wire                       group_chain_si;
      // verilator lint_off UNUSEDSIGNAL
      // Group 3's chain end goes nowhere
      wire                       group_chain_so;
      // verilator lint_on UNUSEDSIGNAL

      for (collar = 0; collar < COLLARS; collar = collar + 1) begin : g_collar
        localparam integer POSITION = cmb_inst_position(group, collar);
        localparam integer MEM_TYPE = cmb_collar_type(group, collar);
        localparam integer AW = cmb_type_addr_bits(MEM_TYPE);
        localparam integer DW = cmb_type_width(MEM_TYPE);
        localparam integer ADDR_AT = cmb_addr_offset(POSITION);
        localparam integer DATA_AT = cmb_data_offset(POSITION);
        localparam integer LOCAL_ADDR_AT = cmb_group_addr_offset(group, collar);
        localparam integer LOCAL_DATA_AT = cmb_group_data_offset(group, collar);

        assign group_func_me[collar] = func_me[POSITION];
        assign group_func_we[collar] = func_we[POSITION];
        assign group_func_addr[LOCAL_ADDR_AT+:AW] = func_addr[ADDR_AT+:AW];
        assign group_func_wdata[LOCAL_DATA_AT+:DW] = func_wdata[DATA_AT+:DW];
        assign group_mem_rdata[LOCAL_DATA_AT+:DW] = mem_rdata[DATA_AT+:DW];
        assign mem_me[POSITION] = group_mem_me[collar];
        assign mem_we[POSITION] = group_mem_we[collar];
        assign mem_addr[ADDR_AT+:AW] = group_mem_addr[LOCAL_ADDR_AT+:AW];
        assign mem_wdata[DATA_AT+:DW] = group_mem_wdata[LOCAL_DATA_AT+:DW];
        assign mem_test[POSITION] = group_mem_test[collar];
        assign seq_collar_enable[POSITION] = group_collar_enable[collar];

        if (cmb_type_two_port(MEM_TYPE) != 0) begin : g_waddr
          localparam integer WADDR_AT = cmb_waddr_offset(POSITION);
          localparam integer LOCAL_WADDR_AT = cmb_group_waddr_offset(group, collar);
          assign group_func_waddr[LOCAL_WADDR_AT+:AW] = func_waddr[WADDR_AT+:AW];
          assign mem_waddr[WADDR_AT+:AW] = group_mem_waddr[LOCAL_WADDR_AT+:AW];
        end

        if (cmb_type_bit_mask(MEM_TYPE) != 0) begin : g_bmask
          localparam integer MASK_AT = cmb_mask_offset(POSITION);
          localparam integer LOCAL_MASK_AT = cmb_group_mask_offset(group, collar);
          assign group_func_bmask[LOCAL_MASK_AT+:DW] = func_bmask[MASK_AT+:DW];
          assign mem_bmask[MASK_AT+:DW] = group_mem_bmask[LOCAL_MASK_AT+:DW];
        end

        if (cmb_type_search(MEM_TYPE) != 0) begin : g_search
          localparam integer SEARCH_AT = cmb_search_index(POSITION);
          localparam integer LOCAL_SEARCH_AT = cmb_group_search_offset(group, collar);
          assign group_func_search[LOCAL_SEARCH_AT] = func_search[SEARCH_AT];
          assign group_func_key[CMB_KEY_W*LOCAL_SEARCH_AT+:CMB_KEY_W] =
              func_key[CMB_KEY_W*SEARCH_AT+:CMB_KEY_W];
          assign group_mem_hit[LOCAL_SEARCH_AT] = mem_hit[SEARCH_AT];
          assign group_mem_multi_hit[LOCAL_SEARCH_AT] = mem_multi_hit[SEARCH_AT];
          assign group_mem_index[CMB_INDEX_W*LOCAL_SEARCH_AT+:CMB_INDEX_W] =
              mem_index[CMB_INDEX_W*SEARCH_AT+:CMB_INDEX_W];
          assign mem_search[SEARCH_AT] = group_mem_search[LOCAL_SEARCH_AT];
          assign mem_key[CMB_KEY_W*SEARCH_AT+:CMB_KEY_W] =
              group_mem_key[CMB_KEY_W*LOCAL_SEARCH_AT+:CMB_KEY_W];
        end
      end

      // Stubs of the ports a group does not have
      if (WADDR_SPAN == 0) begin : g_no_waddr
        assign group_func_waddr = 1'b0;
      end
      if (MASK_SPAN == 0) begin : g_no_bmask
        assign group_func_bmask = 1'b0;
      end
      if (SEARCHES == 0) begin : g_no_search
        assign group_func_search = 1'b0;
        assign group_func_key = {CMB_KEY_W{1'b0}};
        assign group_mem_hit = 1'b0;
        assign group_mem_multi_hit = 1'b0;
        assign group_mem_index = {CMB_INDEX_W{1'b0}};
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

      cmb_ram_group #(
          .GROUP          (group),
          .COLLARS        (COLLARS),
          .REPAIR_SLOTS   (REPAIR_SLOTS),
          .REPAIR_W       (CMB_REPAIR_W),
          .SEARCH_PORT    (SEARCH_PORT),
          .KEY_W          (CMB_KEY_W),
          .INDEX_W        (CMB_INDEX_W),
          .ADDR_SPAN      (ADDR_SPAN),
          .WADDR_SPAN_PORT(WADDR_SPAN_PORT),
          .DATA_SPAN      (DATA_SPAN),
          .MASK_SPAN_PORT (MASK_SPAN_PORT)
      ) u_group (
          .clk              (clk),
          .rst_n            (clk_rst_n),
          .retimed_rst_n    (clk_retimed_rst_n),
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
          .seq_collar_enable(group_collar_enable),
          .seq_sequential   (seq_sequential[group]),
          .func_me          (group_func_me),
          .func_we          (group_func_we),
          .func_addr        (group_func_addr),
          .func_waddr       (group_func_waddr),
          .func_wdata       (group_func_wdata),
          .func_bmask       (group_func_bmask),
          .mem_me           (group_mem_me),
          .mem_we           (group_mem_we),
          .mem_addr         (group_mem_addr),
          .mem_waddr        (group_mem_waddr),
          .mem_wdata        (group_mem_wdata),
          .mem_bmask        (group_mem_bmask),
          .mem_rdata        (group_mem_rdata),
          .mem_test         (group_mem_test),
          .func_search      (group_func_search),
          .func_key         (group_func_key),
          .mem_hit          (group_mem_hit),
          .mem_multi_hit    (group_mem_multi_hit),
          .mem_index        (group_mem_index),
          .mem_search       (group_mem_search),
          .mem_key          (group_mem_key),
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
