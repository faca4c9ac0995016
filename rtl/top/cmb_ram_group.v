// One RAM group: a sequencer and its collars on a shared test bus. The
// product's groups have 16 collars, and group 2 has 18, whose collars 16 and
// 17 are the TCAMs. A smaller group holds the first COLLARS of its row of
// the inventory.
//
// The group's memory buses hold its collars' fields in collar order with no
// gaps. The top gathers them from the packed buses, where group 2's TCAMs sit
// apart from its SRAMs, and passes the widths, because the inventory
// functions are not yet visible in the port list. The search port of the
// TCAMs is gathered the same way.
// The fail return is the OR of every collar's compare register, which is safe
// because a pass only ever runs one memory type, and the uncorrectable line
// of the ECC runs is returned the same way. The sequencer window hands
// its datalog page to the diagnosis capture and its syndrome page to the
// syndrome table. Collars 0 to 7 of groups 0 to 2 each carry an analyser and
// a repair register, and the group's stages of the repair chain run from
// collar 7 down to collar 0.
module cmb_ram_group #(
    parameter integer GROUP = 0,
    parameter integer COLLARS = 16,
    parameter integer REPAIR_SLOTS = 8,
    parameter integer REPAIR_W = 42,
    parameter integer SEARCH_PORT = 1,
    parameter integer KEY_W = 32,
    parameter integer INDEX_W = 8,
    parameter integer ADDR_SPAN = 1,
    parameter integer WADDR_SPAN_PORT = 1,
    parameter integer DATA_SPAN = 1,
    parameter integer MASK_SPAN_PORT = 1
) (
    input wire clk,
    input wire rst_n,
    input wire retimed_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Group 3 has no repairable memory and ignores the repair inputs
    input wire por_rst_n,
    // verilator lint_on UNUSEDSIGNAL

    // Register port
    input  wire        s_reg_valid,
    input  wire        s_reg_write,
    input  wire [11:0] s_reg_addr,
    input  wire [31:0] s_reg_wdata,
    output wire        s_reg_done,
    output wire        s_reg_error,
    output wire [31:0] s_reg_rdata,

    // Controller port
    input  wire        ctrl_start,
    input  wire        ctrl_abort,
    input  wire        cfg_locked,
    output wire        ctrl_busy,
    output wire        ctrl_done,
    output wire        ctrl_fail,
    output wire        ctrl_error,
    output wire [(GROUP == 2 ? 18 : 16)-1:0] seq_collar_enable,
    output wire        seq_sequential,

    // Functional side
    input wire [COLLARS-1:0] func_me,
    input wire [COLLARS-1:0] func_we,
    input wire [ADDR_SPAN-1:0] func_addr,
    // verilator lint_off UNUSEDSIGNAL
    // A group without a two-port or masked memory (group 2 has no two-port
    // one) ignores its one-bit stub
    input wire [WADDR_SPAN_PORT-1:0] func_waddr,
    input wire [MASK_SPAN_PORT-1:0] func_bmask,
    // verilator lint_on UNUSEDSIGNAL
    input wire [DATA_SPAN-1:0] func_wdata,

    // Memory side
    output wire [COLLARS-1:0] mem_me,
    output wire [COLLARS-1:0] mem_we,
    output wire [ADDR_SPAN-1:0] mem_addr,
    output wire [WADDR_SPAN_PORT-1:0] mem_waddr,
    output wire [DATA_SPAN-1:0] mem_wdata,
    output wire [MASK_SPAN_PORT-1:0] mem_bmask,
    input  wire [DATA_SPAN-1:0] mem_rdata,
    output wire [COLLARS-1:0] mem_test,

    // TCAM search port. A group without a TCAM has one-bit stubs, drives
    // them low and ignores its inputs.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [        SEARCH_PORT-1:0] func_search,
    input  wire [  SEARCH_PORT*KEY_W-1:0] func_key,
    input  wire [        SEARCH_PORT-1:0] mem_hit,
    input  wire [        SEARCH_PORT-1:0] mem_multi_hit,
    input  wire [SEARCH_PORT*INDEX_W-1:0] mem_index,
    // verilator lint_on UNUSEDSIGNAL
    output wire [        SEARCH_PORT-1:0] mem_search,
    output wire [  SEARCH_PORT*KEY_W-1:0] mem_key,

    // Repair, slot s is collar s
    output wire [REPAIR_SLOTS*REPAIR_W-1:0] mem_repair,
    input  wire                             repair_busy,
    output wire                             resource_update,
    input  wire                             repair_chain_si,
    output wire                             repair_chain_so,
    // verilator lint_off UNUSEDSIGNAL
    input  wire                             repair_capture,
    input  wire                             repair_shift,
    input  wire                             repair_update,
    input  wire                             repair_apply,
    input  wire                             repair_clear,
    input  wire [         REPAIR_SLOTS-1:0] repair_mask,
    // verilator lint_on UNUSEDSIGNAL
    output wire [REPAIR_SLOTS*REPAIR_W-1:0] analysis_result,
    output wire [      REPAIR_SLOTS*20-1:0] analysis_status,
    output wire [         REPAIR_SLOTS-1:0] analysis_pending,
    output wire [         REPAIR_SLOTS-1:0] analysis_unrepairable
);

  `include "cmb_memory_map.vh"

  localparam integer W = cmb_group_width(GROUP);
  localparam integer ROW_COLLARS = cmb_group_collars(GROUP);
  localparam integer WADDR_SPAN = cmb_group_waddr_offset(GROUP, COLLARS);
  localparam integer MASK_SPAN = cmb_group_mask_offset(GROUP, COLLARS);
  localparam integer SEARCHES = cmb_group_search_offset(GROUP, COLLARS);

  // The datalog depth covers the deepest type of the group's whole row, so
  // it does not depend on COLLARS
  localparam integer LOG_DEPTH = 5 + cmb_group_max_latency(GROUP) + 8 + 2;

  // Types among the group's own collars
  function integer has_type;
    input integer mem_type;
    integer slot;
    begin
      has_type = 0;
      for (slot = 0; slot < COLLARS; slot = slot + 1) begin
        if (cmb_collar_type(GROUP, slot) == mem_type) has_type = 1;
      end
    end
  endfunction

  // Test bus
  wire         tb_valid;
  wire         tb_write;
  wire         tb_compare;
  wire         tb_masked;
  wire [  1:0] tb_bank;
  wire [  9:0] tb_row;
  wire [  2:0] tb_col;
  wire [  2:0] tb_background;
  wire         tb_polarity;
  wire [  4:0] tb_element;
  wire [  2:0] tb_operation;
  wire [  3:0] tb_repeat;
  wire         tb_first;
  wire         tb_sigcheck;
  wire         tb_grade;
  wire         tb_search;
  wire         tb_dont_care;
  wire         tb_later;
  wire         run_start;
  wire [COLLARS-1:0] collar_test;
  wire [COLLARS-1:0] collar_invalid;
  wire [COLLARS-1:0] collar_active;
  wire         run_transparent;
  wire         run_ecc;
  wire         pass_predict;
  wire         pass_end;
  wire [W-1:0] user_bg_a;
  wire [W-1:0] user_bg_b;
  wire [W-1:0] user_mask;

  // Fail return and shadow
  wire [COLLARS-1:0] collar_fail_flag;
  wire [W-1:0] collar_fail_bits [0:COLLARS-1];
  wire [COLLARS-1:0] collar_uncorrectable;
  reg          fail_flag;
  reg  [W-1:0] fail_bits;
  reg          fail_uncorrectable;
  wire         shadow_valid;
  wire         shadow_loggable;
  wire [ 33:0] shadow_cycle;
  wire [  4:0] shadow_element;
  wire [  2:0] shadow_operation;
  wire [  3:0] shadow_repeat;
  wire [  7:0] shadow_read_index;
  wire [  1:0] shadow_bank;
  wire [  9:0] shadow_row;
  wire [  2:0] shadow_col;
  wire [  4:0] shadow_collar;
  wire [W-1:0] shadow_fail_bits;
  wire         shadow_fail;

  // Run flags and datalog credits
  wire         run_logging;
  wire         run_bitmap;
  wire         run_resume;
  wire         program_long;
  wire [  1:0] credit_return;
  wire         credit_stall;
  wire [  4:0] resume_collar;
  wire         log_overflow;
  wire         syn_overflow;

  // verilator lint_off UNUSEDSIGNAL
  // Group 3 feeds no analyser and never applies at the end of a run
  wire         run_drop;
  wire         run_analysis;
  wire         run_apply_end;
  // verilator lint_on UNUSEDSIGNAL

  // Syndrome presentation
  wire         present_valid;
  wire [  4:0] present_collar;
  wire [ 15:0] present_address;
  wire [  7:0] present_index;


  // Register window split
  wire         in_datalog = s_reg_addr[11:9] == 3'b100;
  wire         in_syndrome = s_reg_addr[11:8] == 4'hA;
  wire         seq_reg_valid = s_reg_valid && !in_datalog && !in_syndrome;
  wire         datalog_reg_valid = s_reg_valid && in_datalog;
  wire         syndrome_reg_valid = s_reg_valid && in_syndrome;
  wire         seq_reg_done;
  wire         seq_reg_error;
  wire [ 31:0] seq_reg_rdata;
  wire         datalog_reg_done;
  wire         datalog_reg_error;
  wire [ 31:0] datalog_reg_rdata;
  wire         syndrome_reg_done;
  wire         syndrome_reg_error;
  wire [ 31:0] syndrome_reg_rdata;

  // Ring chain, collar c drives ring_chain[c + 1]
  wire [  1:0] ring_cmd;
  wire [  2:0] ring_reg;
  wire [COLLARS:0] ring_chain;

  // Repair, slot s drives repair_chain[s] from repair_chain[s + 1]
  wire [REPAIR_SLOTS:0] repair_chain;
  wire [COLLARS-1:0] analysis_busy;
  wire [COLLARS-1:0] repair_written;

  // Apply-at-end skips an aborted or timed-out run. It loads repair
  // registers, which rst_n does not clear, so the retimed reset decides.
  // verilator lint_off UNUSEDSIGNAL
  wire         apply_end = ctrl_done && !ctrl_error && run_apply_end && retimed_rst_n;
  // verilator lint_on UNUSEDSIGNAL

  cmb_ram_sequencer #(
      .GROUP    (GROUP),
      .COLLARS  (COLLARS),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_sequencer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_reg_valid         (seq_reg_valid),
      .s_reg_write         (s_reg_write),
      .s_reg_addr          (s_reg_addr),
      .s_reg_wdata         (s_reg_wdata),
      .s_reg_done          (seq_reg_done),
      .s_reg_error         (seq_reg_error),
      .s_reg_rdata         (seq_reg_rdata),
      .ctrl_start          (ctrl_start),
      .ctrl_abort          (ctrl_abort),
      .cfg_locked          (cfg_locked),
      .ctrl_busy           (ctrl_busy),
      .ctrl_done           (ctrl_done),
      .ctrl_fail           (ctrl_fail),
      .ctrl_error          (ctrl_error),
      .seq_collar_enable   (seq_collar_enable),
      .seq_sequential      (seq_sequential),
      .analysis_busy       (analysis_busy),
      .repair_busy         (repair_busy),
      .tb_valid            (tb_valid),
      .tb_write            (tb_write),
      .tb_compare          (tb_compare),
      .tb_masked           (tb_masked),
      .tb_bank             (tb_bank),
      .tb_row              (tb_row),
      .tb_col              (tb_col),
      .tb_background       (tb_background),
      .tb_polarity         (tb_polarity),
      .tb_element          (tb_element),
      .tb_operation        (tb_operation),
      .tb_repeat           (tb_repeat),
      .tb_first            (tb_first),
      .tb_sigcheck         (tb_sigcheck),
      .tb_grade            (tb_grade),
      .tb_search           (tb_search),
      .tb_dont_care        (tb_dont_care),
      .tb_later            (tb_later),
      .run_start           (run_start),
      .collar_test         (collar_test),
      .collar_invalid      (collar_invalid),
      .collar_active       (collar_active),
      .pass_end            (pass_end),
      .run_logging         (run_logging),
      .run_drop            (run_drop),
      .run_bitmap          (run_bitmap),
      .run_resume          (run_resume),
      .run_analysis        (run_analysis),
      .run_apply_end       (run_apply_end),
      .run_transparent     (run_transparent),
      .run_ecc             (run_ecc),
      .pass_predict        (pass_predict),
      .program_long        (program_long),
      .user_bg_a           (user_bg_a),
      .user_bg_b           (user_bg_b),
      .user_mask           (user_mask),
      .fail_flag           (fail_flag),
      .fail_bits           (fail_bits),
      .collar_fail         (collar_fail_flag),
      .fail_uncorrectable  (fail_uncorrectable),
      .collar_uncorrectable(collar_uncorrectable),
      .credit_return       (credit_return),
      .credit_stall        (credit_stall),
      .resume_collar       (resume_collar),
      .log_overflow        (log_overflow),
      .syn_overflow        (syn_overflow),
      .shadow_valid        (shadow_valid),
      .shadow_loggable     (shadow_loggable),
      .shadow_cycle        (shadow_cycle),
      .shadow_element      (shadow_element),
      .shadow_operation    (shadow_operation),
      .shadow_repeat       (shadow_repeat),
      .shadow_read_index   (shadow_read_index),
      .shadow_bank         (shadow_bank),
      .shadow_row          (shadow_row),
      .shadow_col          (shadow_col),
      .shadow_collar       (shadow_collar),
      .shadow_fail_bits    (shadow_fail_bits),
      .shadow_fail         (shadow_fail),
      .ring_cmd            (ring_cmd),
      .ring_reg            (ring_reg),
      .ring_si             (ring_chain[0]),
      .ring_so             (ring_chain[COLLARS]),
      .resource_update     (resource_update)
  );

  cmb_diag_capture #(
      .GROUP  (GROUP),
      .COLLARS(COLLARS),
      .DEPTH  (LOG_DEPTH)
  ) u_capture (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_reg_valid      (datalog_reg_valid),
      .s_reg_write      (s_reg_write),
      .s_reg_addr       (s_reg_addr),
      .s_reg_wdata      (s_reg_wdata),
      .s_reg_done       (datalog_reg_done),
      .s_reg_error      (datalog_reg_error),
      .s_reg_rdata      (datalog_reg_rdata),
      .cfg_locked       (cfg_locked),
      .run_busy         (ctrl_busy),
      .run_start        (run_start),
      .pass_end         (pass_end),
      .run_logging      (run_logging),
      .run_bitmap       (run_bitmap),
      .run_resume       (run_resume),
      .credit_stall     (credit_stall),
      .shadow_valid     (shadow_valid),
      .shadow_loggable  (shadow_loggable),
      .shadow_cycle     (shadow_cycle),
      .shadow_element   (shadow_element),
      .shadow_operation (shadow_operation),
      .shadow_repeat    (shadow_repeat),
      .shadow_read_index(shadow_read_index),
      .shadow_bank      (shadow_bank),
      .shadow_row       (shadow_row),
      .shadow_col       (shadow_col),
      .shadow_collar    (shadow_collar),
      .shadow_fail_bits (shadow_fail_bits),
      .shadow_fail      (shadow_fail),
      .repair_written   (repair_written),
      .credit_return    (credit_return),
      .resume_collar    (resume_collar),
      .log_overflow     (log_overflow),
      .present_valid    (present_valid),
      .present_collar   (present_collar),
      .present_address  (present_address),
      .present_index    (present_index)
  );

  cmb_diag_syndrome u_syndrome (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_reg_valid    (syndrome_reg_valid),
      .s_reg_write    (s_reg_write),
      .s_reg_addr     (s_reg_addr),
      .s_reg_wdata    (s_reg_wdata),
      .s_reg_done     (syndrome_reg_done),
      .s_reg_error    (syndrome_reg_error),
      .s_reg_rdata    (syndrome_reg_rdata),
      .cfg_locked     (cfg_locked),
      .run_clear      (run_start),
      .program_long   (program_long),
      .present_valid  (present_valid),
      .present_collar (present_collar),
      .present_address(present_address),
      .present_index  (present_index),
      .syn_overflow   (syn_overflow)
  );

  // Each page answers only its own requests, so the answers are ORed
  assign s_reg_done = seq_reg_done | datalog_reg_done | syndrome_reg_done;
  assign s_reg_error = seq_reg_error | datalog_reg_error | syndrome_reg_error;
  assign s_reg_rdata = seq_reg_rdata | datalog_reg_rdata | syndrome_reg_rdata;

  // Fail return OR over the collars
  integer collar_index;
  always @(*) begin
    fail_flag = |collar_fail_flag;
    fail_uncorrectable = |collar_uncorrectable;
    fail_bits = {W{1'b0}};
    for (collar_index = 0; collar_index < COLLARS; collar_index = collar_index + 1) begin
      fail_bits = fail_bits | collar_fail_bits[collar_index];
    end
  end

  // Compare descriptor lines, one per memory type of the group
  // verilator lint_off UNUSEDSIGNAL
  // Each type fills only its own width of its slot, and the slots of types
  // the group does not have are never read
  wire [CMB_TYPES*CMB_WORD_W-1:0] type_expected;
  wire [CMB_TYPES*CMB_LADDR_W-1:0] type_address;
  wire [CMB_TYPES*5-1:0] type_element;
  wire [CMB_TYPES*3-1:0] type_operation;
  wire [CMB_TYPES*4-1:0] type_repeat;
  wire [CMB_TYPES-1:0] type_polarity;
  wire [CMB_TYPES-1:0] type_first;
  wire [CMB_TYPES-1:0] type_grade;
  wire [CMB_TYPES-1:0] type_compare;
  wire [CMB_TYPES-1:0] type_search;
  // verilator lint_on UNUSEDSIGNAL

  genvar mem_type;
  genvar slot_index;
  generate
    for (mem_type = 0; mem_type < CMB_TYPES; mem_type = mem_type + 1) begin : g_type
      if (has_type(mem_type) != 0) begin : g_present
        localparam integer AW = cmb_type_addr_bits(mem_type);
        localparam integer DW = cmb_type_width(mem_type);

        wire [COLLARS-1:0] of_type;
        wire type_test = |(of_type & collar_active & collar_test);

        for (slot_index = 0; slot_index < COLLARS; slot_index = slot_index + 1) begin : g_slot
          localparam integer SLOT_TYPE = cmb_collar_type(GROUP, slot_index);
          assign of_type[slot_index] = SLOT_TYPE == mem_type;
        end

        cmb_compare_desc #(
            .GROUP   (GROUP),
            .MEM_TYPE(mem_type)
        ) u_compare_desc (
            .clk              (clk),
            .rst_n            (rst_n),
            .tb_valid         (tb_valid),
            .tb_write         (tb_write),
            .tb_compare       (tb_compare),
            .tb_masked        (tb_masked),
            .tb_bank          (tb_bank),
            .tb_row           (tb_row),
            .tb_col           (tb_col),
            .tb_background    (tb_background),
            .tb_polarity      (tb_polarity),
            .tb_element       (tb_element),
            .tb_operation     (tb_operation),
            .tb_repeat        (tb_repeat),
            .tb_first         (tb_first),
            .tb_grade         (tb_grade),
            .tb_search        (tb_search),
            .tb_later         (tb_later),
            .run_transparent  (run_transparent),
            .run_ecc          (run_ecc),
            .type_test        (type_test),
            .user_bg_a        (user_bg_a),
            .user_bg_b        (user_bg_b),
            .user_mask        (user_mask),
            .compare_expected (type_expected[mem_type*CMB_WORD_W+:DW]),
            .compare_address  (type_address[mem_type*CMB_LADDR_W+:AW]),
            .compare_element  (type_element[mem_type*5+:5]),
            .compare_operation(type_operation[mem_type*3+:3]),
            .compare_repeat   (type_repeat[mem_type*4+:4]),
            .compare_polarity (type_polarity[mem_type]),
            .compare_first    (type_first[mem_type]),
            .compare_grade    (type_grade[mem_type]),
            .compare_enabled  (type_compare[mem_type]),
            .compare_search   (type_search[mem_type])
        );

        if (DW < CMB_WORD_W) begin : g_expected_pad
          assign type_expected[mem_type*CMB_WORD_W+DW+:CMB_WORD_W-DW] = {(CMB_WORD_W - DW) {1'b0}};
        end
        if (AW < CMB_LADDR_W) begin : g_address_pad
          assign type_address[mem_type*CMB_LADDR_W+AW+:CMB_LADDR_W-AW] = {(CMB_LADDR_W - AW) {1'b0}};
        end
      end else begin : g_absent
        assign type_expected[mem_type*CMB_WORD_W+:CMB_WORD_W] = {CMB_WORD_W{1'b0}};
        assign type_address[mem_type*CMB_LADDR_W+:CMB_LADDR_W] = {CMB_LADDR_W{1'b0}};
        assign type_element[mem_type*5+:5] = 5'd0;
        assign type_operation[mem_type*3+:3] = 3'd0;
        assign type_repeat[mem_type*4+:4] = 4'd0;
        assign type_polarity[mem_type] = 1'b0;
        assign type_first[mem_type] = 1'b0;
        assign type_grade[mem_type] = 1'b0;
        assign type_compare[mem_type] = 1'b0;
        assign type_search[mem_type] = 1'b0;
      end
    end
  endgenerate

  genvar collar;
  generate
    for (collar = 0; collar < COLLARS; collar = collar + 1) begin : g_collar
      localparam integer MEM_TYPE = cmb_collar_type(GROUP, collar);
      localparam integer AW = cmb_type_addr_bits(MEM_TYPE);
      localparam integer DW = cmb_type_width(MEM_TYPE);
      localparam integer ADDR_AT = cmb_group_addr_offset(GROUP, collar);
      localparam integer DATA_AT = cmb_group_data_offset(GROUP, collar);
      localparam integer WADDR_AT = cmb_group_waddr_offset(GROUP, collar);
      localparam integer MASK_AT = cmb_group_mask_offset(GROUP, collar);
      localparam integer SEARCH_AT = cmb_group_search_offset(GROUP, collar);

      wire [AW-1:0] collar_func_waddr;
      wire [DW-1:0] collar_func_bmask;
      wire [CMB_REPAIR_W-1:0] repair_bundle;
      wire [1:0] repair_state;
      // verilator lint_off UNUSEDSIGNAL
      // Only a repairable collar's ring node ever writes RESOURCE
      wire resource_write;
      wire [CMB_REPAIR_W-1:0] resource_data;
      // verilator lint_on UNUSEDSIGNAL
      wire collar_func_search;
      wire [CMB_KEY_W-1:0] collar_func_key;
      wire collar_mem_hit;
      wire collar_mem_multi_hit;
      wire [CMB_INDEX_W-1:0] collar_mem_index;
      // verilator lint_off UNUSEDSIGNAL
      // A single-port, unmasked or SRAM collar drives pins its macro does
      // not have
      wire [AW-1:0] collar_mem_waddr;
      wire [DW-1:0] collar_mem_bmask;
      wire collar_mem_search;
      wire [CMB_KEY_W-1:0] collar_mem_key;
      // verilator lint_on UNUSEDSIGNAL

      // Second port and bit mask exist only on some types
      if (cmb_type_two_port(MEM_TYPE) != 0) begin : g_two_port
        assign collar_func_waddr = func_waddr[WADDR_AT+:AW];
        assign mem_waddr[WADDR_AT+:AW] = collar_mem_waddr;
      end else begin : g_single_port
        assign collar_func_waddr = {AW{1'b0}};
      end

      if (cmb_type_bit_mask(MEM_TYPE) != 0) begin : g_mask
        assign collar_func_bmask = func_bmask[MASK_AT+:DW];
        assign mem_bmask[MASK_AT+:DW] = collar_mem_bmask;
      end else begin : g_no_mask
        assign collar_func_bmask = {DW{1'b1}};
      end

      if (cmb_type_search(MEM_TYPE) != 0) begin : g_search
        assign collar_func_search = func_search[SEARCH_AT];
        assign collar_func_key = func_key[KEY_W*SEARCH_AT+:KEY_W];
        assign collar_mem_hit = mem_hit[SEARCH_AT];
        assign collar_mem_multi_hit = mem_multi_hit[SEARCH_AT];
        assign collar_mem_index = mem_index[INDEX_W*SEARCH_AT+:INDEX_W];
        assign mem_search[SEARCH_AT] = collar_mem_search;
        assign mem_key[KEY_W*SEARCH_AT+:KEY_W] = collar_mem_key;
      end else begin : g_no_search
        assign collar_func_search = 1'b0;
        assign collar_func_key = {CMB_KEY_W{1'b0}};
        assign collar_mem_hit = 1'b0;
        assign collar_mem_multi_hit = 1'b0;
        assign collar_mem_index = {CMB_INDEX_W{1'b0}};
      end

      cmb_ram_collar #(
          .GROUP (GROUP),
          .COLLAR(collar)
      ) u_collar (
          .clk               (clk),
          .rst_n             (rst_n),
          .retimed_rst_n     (retimed_rst_n),
          .tb_valid          (tb_valid),
          .tb_write          (tb_write),
          .tb_compare        (tb_compare),
          .tb_masked         (tb_masked),
          .tb_bank           (tb_bank),
          .tb_row            (tb_row),
          .tb_col            (tb_col),
          .tb_background     (tb_background),
          .tb_polarity       (tb_polarity),
          .tb_element        (tb_element),
          .tb_operation      (tb_operation),
          .tb_repeat         (tb_repeat),
          .tb_sigcheck       (tb_sigcheck),
          .tb_search         (tb_search),
          .tb_dont_care      (tb_dont_care),
          .tb_later          (tb_later),
          .run_start         (run_start),
          .collar_test       (collar_test[collar]),
          .collar_invalid    (collar_invalid[collar]),
          .collar_active     (collar_active[collar]),
          .run_transparent   (run_transparent),
          .run_ecc           (run_ecc),
          .pass_predict      (pass_predict),
          .pass_end          (pass_end),
          .user_bg_a         (user_bg_a),
          .user_bg_b         (user_bg_b),
          .user_mask         (user_mask),
          .compare_expected  (type_expected[MEM_TYPE*CMB_WORD_W+:DW]),
          .compare_address   (type_address[MEM_TYPE*CMB_LADDR_W+:AW]),
          .compare_element   (type_element[MEM_TYPE*5+:5]),
          .compare_operation (type_operation[MEM_TYPE*3+:3]),
          .compare_repeat    (type_repeat[MEM_TYPE*4+:4]),
          .compare_polarity  (type_polarity[MEM_TYPE]),
          .compare_first     (type_first[MEM_TYPE]),
          .compare_grade     (type_grade[MEM_TYPE]),
          .compare_enabled   (type_compare[MEM_TYPE]),
          .compare_search    (type_search[MEM_TYPE]),
          .fail_flag         (collar_fail_flag[collar]),
          .fail_bits         (collar_fail_bits[collar]),
          .fail_uncorrectable(collar_uncorrectable[collar]),
          .ring_cmd          (ring_cmd),
          .ring_reg          (ring_reg),
          .ring_si           (ring_chain[collar]),
          .ring_so           (ring_chain[collar+1]),
          .func_me           (func_me[collar]),
          .func_we           (func_we[collar]),
          .func_addr         (func_addr[ADDR_AT+:AW]),
          .func_waddr        (collar_func_waddr),
          .func_wdata        (func_wdata[DATA_AT+:DW]),
          .func_bmask        (collar_func_bmask),
          .mem_me            (mem_me[collar]),
          .mem_we            (mem_we[collar]),
          .mem_addr          (mem_addr[ADDR_AT+:AW]),
          .mem_waddr         (collar_mem_waddr),
          .mem_wdata         (mem_wdata[DATA_AT+:DW]),
          .mem_bmask         (collar_mem_bmask),
          .mem_rdata         (mem_rdata[DATA_AT+:DW]),
          .mem_test          (mem_test[collar]),
          .func_search       (collar_func_search),
          .func_key          (collar_func_key),
          .mem_search        (collar_mem_search),
          .mem_key           (collar_mem_key),
          .mem_hit           (collar_mem_hit),
          .mem_multi_hit     (collar_mem_multi_hit),
          .mem_index         (collar_mem_index),
          .repair_bundle     (repair_bundle),
          .repair_state      (repair_state),
          .resource_write    (resource_write),
          .resource_data     (resource_data)
      );

      // Analyser and repair register
      // The analyser resets on the retimed reset like the repair controller,
      // so an APPLY that landed at the edge before still finds its result
      // whole in the cycle of the apply pulse.
      if (cmb_type_repairable(MEM_TYPE) != 0) begin : g_repair
        wire [CMB_REPAIR_W-1:0] result;
        wire                    pending;
        wire                    unrepairable;
        wire                    result_loaded;

        cmb_redundancy_analyzer #(
            .MEM_TYPE(MEM_TYPE)
        ) u_analyzer (
            .clk          (clk),
            .rst_n        (retimed_rst_n),
            .run_start    (run_start),
            .run_analysis (run_analysis),
            .applied      (repair_bundle),
            .collar_active(collar_active[collar]),
            .fail_flag    (collar_fail_flag[collar]),
            .fail_bits    (collar_fail_bits[collar][DW-1:0]),
            .shadow_bank  (shadow_bank),
            .shadow_row   (shadow_row),
            .pass_end     (pass_end),
            .load_pending (result_loaded),
            .busy         (analysis_busy[collar]),
            .result       (result),
            .pending      (pending),
            .unrepairable (unrepairable),
            .status       (analysis_status[20*collar+:20])
        );

        cmb_repair_register #(
            .MEM_TYPE(MEM_TYPE)
        ) u_repair (
            .clk           (clk),
            .por_rst_n     (por_rst_n),
            .chain_si      (repair_chain[collar+1]),
            .chain_so      (repair_chain[collar]),
            .chain_capture (repair_capture),
            .chain_shift   (repair_shift),
            .chain_update  (repair_update),
            .clear         (repair_clear && repair_mask[collar]),
            .apply         (repair_apply && repair_mask[collar]),
            .apply_end     (apply_end),
            .pending       (pending),
            .result        (result),
            .resource_write(resource_write),
            .resource_data (resource_data),
            .repair_value  (repair_bundle),
            .result_loaded (result_loaded),
            .repair_written(repair_written[collar])
        );

        // Newest news first: an unrepairable or pending analysis hides the
        // spares already in use
        assign repair_state = unrepairable ? 2'd3 : pending ? 2'd1
            : (|repair_bundle[25:24] || |repair_bundle[1:0]) ? 2'd2 : 2'd0;
        assign mem_repair[REPAIR_W*collar+:REPAIR_W] = repair_bundle;
        assign analysis_result[REPAIR_W*collar+:REPAIR_W] = result;
        assign analysis_pending[collar] = pending;
        assign analysis_unrepairable[collar] = unrepairable;
      end else begin : g_no_repair
        assign repair_bundle = {CMB_REPAIR_W{1'b0}};
        assign repair_state = 2'd0;
        assign repair_written[collar] = 1'b0;
        assign analysis_busy[collar] = 1'b0;
      end
    end
  endgenerate

  // Repair slots without a repairable collar pass the chain on and read 0
  genvar slot;
  generate
    for (slot = 0; slot < REPAIR_SLOTS; slot = slot + 1) begin : g_slot
      if (slot >= COLLARS || cmb_type_repairable(cmb_collar_type(GROUP, slot)) == 0) begin : g_empty
        assign repair_chain[slot] = repair_chain[slot+1];
        assign mem_repair[REPAIR_W*slot+:REPAIR_W] = {REPAIR_W{1'b0}};
        assign analysis_result[REPAIR_W*slot+:REPAIR_W] = {REPAIR_W{1'b0}};
        assign analysis_status[20*slot+:20] = 20'd0;
        assign analysis_pending[slot] = 1'b0;
        assign analysis_unrepairable[slot] = 1'b0;
      end
    end
    for (slot = REPAIR_SLOTS; slot < COLLARS; slot = slot + 1) begin : g_beyond
      if (cmb_type_repairable(cmb_collar_type(GROUP, slot)) != 0) begin : g_slot_missing
        cmb_ram_group_repair_slot_missing u_slot_missing ();
      end
    end
  endgenerate

  assign repair_chain[REPAIR_SLOTS] = repair_chain_si;
  assign repair_chain_so = repair_chain[0];

  // Groups without a second port, bit mask or search port drive their
  // one-bit stubs low
  generate
    if (WADDR_SPAN == 0) begin : g_no_waddr
      assign mem_waddr = 1'b0;
    end
    if (MASK_SPAN == 0) begin : g_no_bmask
      assign mem_bmask = 1'b0;
    end
    if (SEARCHES == 0) begin : g_no_search
      assign mem_search = 1'b0;
      assign mem_key = {KEY_W{1'b0}};
    end
  endgenerate

  // The port widths spelled out above must match the memory map
  generate
    if (COLLARS < 1 || COLLARS > ROW_COLLARS || (GROUP == 2 ? 18 : 16) != ROW_COLLARS
        || SEARCH_PORT != (SEARCHES > 0 ? SEARCHES : 1) || KEY_W != CMB_KEY_W
        || INDEX_W != CMB_INDEX_W) begin : g_port_mismatch
      cmb_ram_group_port_mismatch u_port_mismatch ();
    end
  endgenerate

endmodule
