// Diagnosis capture of one RAM group. We take the sequencer's shadow of
// every operation at the fail return register, turn each failing loggable
// read into a datalog record one cycle later and push it into a small FIFO,
// or drop it under the drop policy once the FIFO has been full. Passing
// loggable reads and pops hand their credits back to the sequencer, and the
// same push cycle presents every failing compared read to the syndrome table.
module cmb_diag_capture #(
    parameter integer GROUP = 0,
    parameter integer COLLARS = 16,
    parameter integer DEPTH = 18
) (
    input clk,
    input rst_n,

    input s_reg_valid,
    input s_reg_write,
    input [11:0] s_reg_addr,
    input [31:0] s_reg_wdata,
    output s_reg_done,
    output s_reg_error,
    output [31:0] s_reg_rdata,

    input cfg_locked,
    input run_busy,
    input run_start,
    input pass_end,
    input run_logging,
    input run_bitmap,
    input run_resume,
    input credit_stall,

    input shadow_valid,
    input shadow_loggable,
    input [33:0] shadow_cycle,
    input [4:0] shadow_element,
    input [2:0] shadow_operation,
    input [3:0] shadow_repeat,
    input [7:0] shadow_read_index,
    input [1:0] shadow_bank,
    input [9:0] shadow_row,
    input [2:0] shadow_col,
    input [4:0] shadow_collar,
    input [cmb_group_width(GROUP)-1:0] shadow_fail_bits,
    input shadow_fail,

    input [COLLARS-1:0] repair_written,

    output [1:0] credit_return,
    output [4:0] resume_collar,
    output log_overflow,

    output present_valid,
    output [4:0] present_collar,
    output [15:0] present_address,
    output [7:0] present_index
);

  `include "cmb_memory_map.vh"

  localparam integer W = cmb_group_width(GROUP);
  localparam integer COLLAR_W = CMB_COLLAR_W;
  localparam integer TYPES = CMB_TYPES;
  localparam integer LADDR_W = CMB_LADDR_W;
  localparam integer CYCLE_W = 34;
  localparam integer PTR_W = address_width(DEPTH);
  localparam integer OCCUPANCY_W = 5;
  localparam integer COUNT_W = 32;
  localparam integer FAIL_WORDS = 5;

  // Stored record: the window's words 0 to 2 without their zero bits, then
  // the failing bits. Bit 4 of the collar index sits at bit 67, apart from
  // its low bits.
  localparam integer HEADER_W = 68;
  localparam integer RECORD_W = HEADER_W + W;
  localparam integer WINDOW_W = 256;

  localparam [PTR_W-1:0] LAST_SLOT = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [OCCUPANCY_W-1:0] FULL_COUNT = DEPTH[OCCUPANCY_W-1:0];

  // Offsets
  localparam [6:0] HEAD_PAGE = 7'h40;
  localparam [11:0] DLOG_POP = 12'h820;
  localparam [11:0] DLOG_STATUS = 12'h824;
  localparam [11:0] DLOG_PUSHED = 12'h828;
  localparam [11:0] DLOG_DROPPED = 12'h82C;
  localparam [11:0] DLOG_STALLS = 12'h830;
  localparam [11:0] DLOG_DROP_MASK = 12'h834;
  localparam [11:0] RESUME_CFG = 12'h840;
  localparam [11:0] RESUME_CYCLE_LO = 12'h844;
  localparam [11:0] RESUME_CYCLE_HI = 12'h848;

  function integer address_width;
    input integer depth;
    begin
      address_width = 1;
      while ((1 << address_width) < depth) address_width = address_width + 1;
    end
  endfunction

  // Group tables
  /* verilator lint_off UNUSEDSIGNAL */
  // Bitmap slots: column [2:0], row [12:3], bank [14:13]
  function [TYPES*LADDR_W-1:0] coordinate_mask_table;
    input integer unused;
    integer mem_type;
    integer bank_mask;
    integer row_mask;
    integer col_mask;
    begin
      coordinate_mask_table = {TYPES * LADDR_W{1'b0}};
      for (mem_type = 0; mem_type < TYPES; mem_type = mem_type + 1) begin
        bank_mask = (1 << cmb_type_bank_bits(mem_type)) - 1;
        row_mask = (1 << cmb_type_row_bits(mem_type)) - 1;
        col_mask = (1 << cmb_type_col_bits(mem_type)) - 1;
        coordinate_mask_table[mem_type*LADDR_W+:LADDR_W] = {
          1'b0, bank_mask[1:0], row_mask[9:0], col_mask[2:0]
        };
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [CMB_COLLARS_MAX*3-1:0] COLLAR_TYPES = cmb_collar_type_table(GROUP);
  localparam [TYPES*LADDR_W-1:0] COORDINATE_MASKS = coordinate_mask_table(0);

  // Logical address, one scrambler per type of the group
  wire [2:0] shadow_type = COLLAR_TYPES[shadow_collar*3+:3];
  wire [TYPES*LADDR_W-1:0] type_address;

  genvar mem_type;
  generate
    for (mem_type = 0; mem_type < TYPES; mem_type = mem_type + 1) begin : g_type
      localparam integer ADDR_W = cmb_type_addr_bits(mem_type);
      if (cmb_group_has_type(GROUP, mem_type) != 0) begin : g_present
        wire [ADDR_W-1:0] address;

        cmb_addr_scramble #(
            .MEM_TYPE(mem_type)
        ) u_scramble (
            .bank(shadow_bank),
            .row (shadow_row),
            .col (shadow_col),
            .addr(address)
        );

        assign type_address[mem_type*LADDR_W+:LADDR_W] = {{LADDR_W - ADDR_W{1'b0}}, address};
      end else begin : g_absent
        assign type_address[mem_type*LADDR_W+:LADDR_W] = {LADDR_W{1'b0}};
      end
    end
  endgenerate

  wire [LADDR_W-1:0] logical_address = type_address[shadow_type*LADDR_W+:LADDR_W];
  wire [LADDR_W-1:0] coordinate = {1'b0, shadow_bank, shadow_row, shadow_col}
      & COORDINATE_MASKS[shadow_type*LADDR_W+:LADDR_W];
  wire [LADDR_W-1:0] record_address = run_bitmap ? coordinate : logical_address;

  // Configuration
  reg [COLLAR_W-1:0] resume_collar_reg;
  reg resume_suppress_reg;
  reg [CYCLE_W-1:0] resume_cycle_reg;

  // Record stage, the cycle after the fail return register
  wire loggable_read = shadow_valid && shadow_loggable;
  wire suppressed = run_resume && resume_suppress_reg && shadow_cycle <= resume_cycle_reg;
  wire [RECORD_W-1:0] record = {
    shadow_fail_bits,
    shadow_collar[4],
    run_bitmap,
    shadow_cycle[33:32],
    record_address,
    shadow_repeat,
    shadow_operation,
    shadow_element,
    shadow_collar[3:0],
    shadow_cycle[31:0]
  };

  reg record_valid_reg;
  reg record_suppressed_reg;
  reg [RECORD_W-1:0] record_reg;
  wire [COLLAR_W-1:0] record_collar = {record_reg[67], record_reg[35:32]};
  reg present_valid_reg;
  reg [LADDR_W-1:0] present_address_reg;
  reg [7:0] present_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_valid_reg <= 1'b0;
      record_suppressed_reg <= 1'b0;
      present_valid_reg <= 1'b0;
    end else begin
      record_valid_reg <= loggable_read && shadow_fail;
      record_suppressed_reg <= suppressed;
      present_valid_reg <= run_logging && shadow_valid && shadow_fail;
    end
  end

  // Payload without reset, qualified by the valid flags
  always @(posedge clk) begin
    record_reg <= record;
    present_address_reg <= logical_address;
    present_index_reg <= shadow_read_index;
  end

  // Buffer state
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [OCCUPANCY_W-1:0] occupancy_reg;
  reg dropping_reg;
  reg pop_reg;

  wire empty = occupancy_reg == {OCCUPANCY_W{1'b0}};
  wire full = occupancy_reg == FULL_COUNT;
  wire record_wanted = record_valid_reg && !record_suppressed_reg;
  wire drop = record_wanted && (full || dropping_reg);
  wire push = record_wanted && !drop;

  // A pop that completes with the run-start clear has no effect
  wire pop = pop_reg && !empty && !run_start;
  wire pop_refused = pop_reg && empty && !run_start;

  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      occupancy_reg <= {OCCUPANCY_W{1'b0}};
      dropping_reg  <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_reg == LAST_SLOT ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_reg == LAST_SLOT ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
      end
      occupancy_reg <= occupancy_reg + {{OCCUPANCY_W - 1{1'b0}}, push}
          - {{OCCUPANCY_W - 1{1'b0}}, pop};

      // The last record of a pass is pushed in the cycle of pass_end
      if (pass_end) begin
        dropping_reg <= 1'b0;
      end else if (drop) begin
        dropping_reg <= 1'b1;
      end
    end
  end

  // Record store
  wire read_request = s_reg_valid && !s_reg_write;
  wire [RECORD_W-1:0] head_record;

  cmb_rf_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (RECORD_W),
      .ADDR_WIDTH(PTR_W)
  ) u_records (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(write_ptr_reg),
      .wr_data(record_reg),
      .rd_en  (read_request),
      .rd_addr(read_ptr_reg),
      .rd_data(head_record)
  );

  // Counts and flags
  reg [COUNT_W-1:0] pushed_reg;
  reg [COUNT_W-1:0] dropped_reg;
  reg [COUNT_W-1:0] stalls_reg;
  reg [COLLARS-1:0] drop_mask_reg;
  reg overflow_reg;
  reg [COLLARS-1:0] repair_changed_reg;
  reg replay_changed_reg;

  wire [COLLARS-1:0] drop_collar = {{COLLARS - 1{1'b0}}, 1'b1} << record_collar;
  wire original_start = run_start && run_logging && !run_resume;

  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      pushed_reg <= {COUNT_W{1'b0}};
      dropped_reg <= {COUNT_W{1'b0}};
      stalls_reg <= {COUNT_W{1'b0}};
      drop_mask_reg <= {COLLARS{1'b0}};
      overflow_reg <= 1'b0;
    end else begin
      if (push && pushed_reg != {COUNT_W{1'b1}}) begin
        pushed_reg <= pushed_reg + 1'b1;
      end
      if (drop && dropped_reg != {COUNT_W{1'b1}}) begin
        dropped_reg <= dropped_reg + 1'b1;
      end
      if (credit_stall && stalls_reg != {COUNT_W{1'b1}}) begin
        stalls_reg <= stalls_reg + 1'b1;
      end
      if (drop) begin
        drop_mask_reg <= drop_mask_reg | drop_collar;
        overflow_reg  <= 1'b1;
      end
    end
  end

  // Repair changes since the last original logging run. A repair event in
  // the cycle that starts such a run is counted as before it, because the
  // run's first operation comes later. A resume collar the group does not
  // have finds no change.
  localparam integer INDEXED = 1 << COLLAR_W;

  wire [INDEXED-1:0] changed_any = {
    {INDEXED - COLLARS{1'b0}}, repair_changed_reg | repair_written
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      repair_changed_reg <= {COLLARS{1'b0}};
      replay_changed_reg <= 1'b0;
    end else begin
      if (original_start) begin
        repair_changed_reg <= {COLLARS{1'b0}};
      end else begin
        repair_changed_reg <= repair_changed_reg | repair_written;
      end
      if (run_start) begin
        replay_changed_reg <= run_resume && changed_any[resume_collar_reg];
      end
    end
  end

  // Register access. A request is decoded in the next cycle, when the head
  // record has been read, and answered in the cycle after.
  reg access_reg;
  reg access_write_reg;
  reg [11:0] access_offset_reg;
  reg [31:0] access_wdata_reg;
  reg head_empty_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_reg <= 1'b0;
      access_write_reg <= 1'b0;
      access_offset_reg <= 12'd0;
      access_wdata_reg <= 32'd0;
      head_empty_reg <= 1'b1;
    end else begin
      access_reg <= s_reg_valid;
      if (s_reg_valid) begin
        access_write_reg <= s_reg_write;
        access_offset_reg <= s_reg_addr;
        access_wdata_reg <= s_reg_wdata;
        head_empty_reg <= empty;
      end
    end
  end

  wire [11:0] offset = access_offset_reg;
  wire aligned = offset[1:0] == 2'b00;
  wire locked = cfg_locked || run_busy;
  wire [WINDOW_W-1:0] head_window = {
    {32 * FAIL_WORDS - W{1'b0}}, head_record[RECORD_W-1:HEADER_W], 28'd0, head_record[HEADER_W-1:0]
  };
  wire [31:0] dlog_status = {
    19'd0, replay_changed_reg, run_bitmap, overflow_reg, full, empty, 3'd0, occupancy_reg
  };

  reg mapped;
  reg writable;
  reg [31:0] read_value;

  always @* begin
    mapped = 1'b1;
    writable = 1'b0;
    read_value = 32'd0;
    if (offset[11:5] == HEAD_PAGE) begin
      read_value = head_empty_reg ? 32'd0 : head_window[{offset[4:2], 5'd0}+:32];
    end else begin
      case (offset)
        DLOG_POP: writable = 1'b1;
        DLOG_STATUS: read_value = dlog_status;
        DLOG_PUSHED: read_value = pushed_reg;
        DLOG_DROPPED: read_value = dropped_reg;
        DLOG_STALLS: read_value = stalls_reg;
        DLOG_DROP_MASK: read_value = {{32 - COLLARS{1'b0}}, drop_mask_reg};
        RESUME_CFG: begin
          writable   = !locked;
          read_value = {23'd0, resume_suppress_reg, 3'd0, resume_collar_reg};
        end
        RESUME_CYCLE_LO: begin
          writable   = !locked;
          read_value = resume_cycle_reg[31:0];
        end
        RESUME_CYCLE_HI: begin
          writable   = !locked;
          read_value = {30'd0, resume_cycle_reg[33:32]};
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  wire access_ok = mapped && aligned;
  wire write_accepted = access_reg && access_write_reg && access_ok && writable;
  wire access_error = !access_ok || (access_write_reg && !writable);

  reg done_reg;
  reg error_reg;
  reg [31:0] rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resume_collar_reg <= {COLLAR_W{1'b0}};
      resume_suppress_reg <= 1'b0;
      resume_cycle_reg <= {CYCLE_W{1'b0}};
      done_reg <= 1'b0;
      error_reg <= 1'b0;
      rdata_reg <= 32'd0;
      pop_reg <= 1'b0;
    end else begin
      done_reg  <= access_reg;
      error_reg <= access_reg && access_error;
      rdata_reg <= access_reg && !access_write_reg && access_ok ? read_value : 32'd0;
      pop_reg   <= write_accepted && offset == DLOG_POP;
      if (write_accepted) begin
        case (offset)
          RESUME_CFG: begin
            resume_collar_reg   <= access_wdata_reg[COLLAR_W-1:0];
            resume_suppress_reg <= access_wdata_reg[8];
          end
          RESUME_CYCLE_LO: resume_cycle_reg[31:0] <= access_wdata_reg;
          RESUME_CYCLE_HI: resume_cycle_reg[33:32] <= access_wdata_reg[1:0];
          default: begin
          end
        endcase
      end
    end
  end

  // Credits: a loggable read that passed or was suppressed, and a pop
  wire passed_loggable = loggable_read && !shadow_fail;
  wire suppressed_loggable = loggable_read && suppressed;

  assign credit_return = {1'b0, passed_loggable || suppressed_loggable} + {1'b0, pop};

  assign s_reg_done = done_reg;
  assign s_reg_error = error_reg || pop_refused;
  assign s_reg_rdata = rdata_reg;

  assign resume_collar = resume_collar_reg;
  assign log_overflow = overflow_reg;

  assign present_valid = present_valid_reg;
  assign present_collar = record_collar;
  assign present_address = present_address_reg;
  assign present_index = present_index_reg;

endmodule
