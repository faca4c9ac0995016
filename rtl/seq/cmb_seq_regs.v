// Register block of the sequencer window. The port's inputs are registered
// first, and every access is answered two cycles after its request. A
// refused write changes nothing, except that a ring start refused because
// its collar is under test sets RING_CTRL.error, and so does a ring write
// that the master drops at its update.
// The collar maps are as wide as the group's row of the inventory (16
// collars, 18 in the TCAM group), and the bits of collars the group does
// not have read as 0.
module cmb_seq_regs #(
    parameter integer GROUP = 0,
    parameter integer COLLARS = 16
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
    input status_done,
    input status_fail,
    input status_aborted,
    input status_invalid,
    input status_stalled,
    input status_corrected,
    input [4:0] status_collar,
    input [2:0] status_type,
    input [COLLARS-1:0] done_map,
    input [COLLARS-1:0] fail_map,
    input [COLLARS-1:0] invalid_map,
    input [33:0] test_cycle,
    input [19:0] summary,
    input truncated,
    input log_overflow,
    input syn_overflow,
    input repair_busy,
    input [COLLARS-1:0] collar_test,

    output [1:0] program_select,
    output sequential_mode,
    output [4:0] run_options,
    output transparent_mode,
    output ecc_mode,
    output [COLLARS-1:0] collar_enable,
    output [5:0] user_length,
    output [23:0] pause0,
    output [23:0] pause1,
    output [23:0] pause2,
    output [cmb_group_width(GROUP)-1:0] user_bg_a,
    output [cmb_group_width(GROUP)-1:0] user_bg_b,
    output [cmb_group_width(GROUP)-1:0] user_mask,

    output store_write,
    output store_ops,
    output [4:0] store_index,
    output [31:0] store_wdata,
    output [4:0] read_index,
    input [25:0] read_cfg,
    input [31:0] read_ops,

    output ring_start,
    output [4:0] ring_collar,
    output [2:0] ring_register,
    output ring_write,
    output [63:0] ring_wdata,
    input ring_busy,
    input ring_done,
    input ring_dropped,
    input [63:0] ring_rdata
);

  `include "cmb_memory_map.vh"

  localparam integer W = cmb_group_width(GROUP);
  localparam integer VECTOR_WORDS = 5;
  localparam [2:0] WORD_COUNT = 3'd5;
  localparam integer VECTOR_W = 32 * VECTOR_WORDS;
  localparam integer MAP_W = 32;
  localparam integer RING_COLLARS = 32;

  // Offsets
  localparam [11:0] SEQ_STATUS = 12'h000;
  localparam [11:0] RUN_CFG = 12'h004;
  localparam [11:0] COLLAR_EN = 12'h008;
  localparam [11:0] PROG_LENGTH = 12'h00C;
  localparam [11:0] DONE_MAP = 12'h010;
  localparam [11:0] FAIL_MAP = 12'h014;
  localparam [11:0] INVALID_MAP = 12'h018;
  localparam [11:0] CYCLE_LO = 12'h020;
  localparam [11:0] CYCLE_HI = 12'h024;
  localparam [11:0] PROG_SUMMARY = 12'h028;
  localparam [11:0] PAUSE0 = 12'h040;
  localparam [11:0] PAUSE1 = 12'h044;
  localparam [11:0] PAUSE2 = 12'h048;
  localparam [11:0] RING_CTRL = 12'h080;
  localparam [11:0] RING_DATA_LO = 12'h084;
  localparam [11:0] RING_DATA_HI = 12'h088;
  localparam [11:0] USER_BG_A = 12'h100;
  localparam [11:0] USER_BG_B = 12'h120;
  localparam [11:0] USER_MASK = 12'h140;
  localparam [3:0] ELEM_PAGE = 4'h4;

  // Field values
  localparam [COLLARS-1:0] COLLAR_EN_RESET = {COLLARS{1'b1}};
  localparam [RING_COLLARS-1:0] COLLAR_PRESENT = {
    {RING_COLLARS - COLLARS{1'b0}}, {COLLARS{1'b1}}
  };
  localparam [5:0] PROG_LENGTH_RESET = 6'd1;
  localparam [5:0] PROG_LENGTH_MAX = 6'd32;
  localparam [3:0] OP_COUNT_MAX = 4'd8;
  localparam [1:0] ORDER_INVALID = 2'd3;
  localparam [1:0] MODE_INVALID = 2'd3;
  localparam [2:0] REG_STATUS = 3'd1;
  localparam [2:0] REG_SIGNATURE = 3'd4;
  localparam [2:0] REG_RESOURCE = 3'd5;
  localparam [2:0] REG_ECC = 3'd7;
  localparam integer RUN_CFG_W = 10;

  reg [RUN_CFG_W-1:0] run_cfg_reg;
  reg [COLLARS-1:0] collar_enable_reg;
  reg [5:0] length_reg;
  reg [23:0] pause0_reg;
  reg [23:0] pause1_reg;
  reg [23:0] pause2_reg;
  reg [4:0] ring_collar_reg;
  reg [2:0] ring_register_reg;
  reg ring_write_reg;
  reg ring_error_reg;
  reg [63:0] ring_data_reg;
  reg [W-1:0] bg_a_reg;
  reg [W-1:0] bg_b_reg;
  reg [W-1:0] mask_reg;
  reg done_reg;
  reg error_reg;
  reg [31:0] rdata_reg;
  reg ring_start_reg;

  // Request register
  // Every port input goes straight into a flop and the decode works from the
  // copies. The inputs have a minimum delay of 0, so hold repair pads them,
  // and that padding ahead of the decode cost the writes their setup.
  reg request_valid_reg;
  reg request_write_reg;
  reg [11:0] request_addr_reg;
  reg [31:0] request_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg <= 1'b0;
      request_write_reg <= 1'b0;
      request_addr_reg  <= 12'd0;
      request_wdata_reg <= 32'd0;
    end else begin
      request_valid_reg <= s_reg_valid;
      request_write_reg <= s_reg_write;
      request_addr_reg  <= s_reg_addr;
      request_wdata_reg <= s_reg_wdata;
    end
  end

  // Decode
  wire [11:0] offset = request_addr_reg;
  wire aligned = offset[1:0] == 2'b00;
  wire locked = cfg_locked || run_busy;
  wire in_elements = offset[11:8] == ELEM_PAGE;
  wire [2:0] word = offset[4:2];
  wire word_ok = word < WORD_COUNT;
  wire in_bg_a = offset[11:5] == USER_BG_A[11:5] && word_ok;
  wire in_bg_b = offset[11:5] == USER_BG_B[11:5] && word_ok;
  wire in_mask = offset[11:5] == USER_MASK[11:5] && word_ok;
  wire in_vector = in_bg_a || in_bg_b || in_mask;

  // Write checks
  wire [31:0] wdata = request_wdata_reg;
  wire cfg_bad = wdata[3:0] > OP_COUNT_MAX || wdata[6:5] == ORDER_INVALID
      || wdata[8:7] == MODE_INVALID || wdata[15:14] == 2'b11 || wdata[31:26] != 6'd0;
  reg ops_bad;
  integer op;

  always @* begin
    ops_bad = 1'b0;
    for (op = 0; op < 8; op = op + 1) begin
      if (!wdata[op*4] && wdata[op*4+2]) ops_bad = 1'b1;
    end
  end

  wire [2:0] ring_request_register = wdata[6:4];
  wire [4:0] ring_request_collar = {wdata[7], wdata[3:0]};
  wire ring_request_start = wdata[9];
  wire ring_request_write = wdata[8];
  wire ring_register_writable = ring_request_register == REG_STATUS
      || ring_request_register == REG_SIGNATURE || ring_request_register == REG_RESOURCE
      || ring_request_register == REG_ECC;
  // A write to EXEC_STATUS, DIAGNOSIS or PREDICTION fails like a register
  // number out of range, so it leaves RING_CTRL.error alone
  wire ring_register_bad = ring_request_register == 3'd0
      || (ring_request_write && !ring_register_writable);
  wire ring_collar_missing = !COLLAR_PRESENT[ring_request_collar];
  wire ring_request_bad = ring_register_bad || ring_collar_missing;
  wire [RING_COLLARS-1:0] enable_wide = {{RING_COLLARS - COLLARS{1'b0}}, collar_enable_reg};
  wire [RING_COLLARS-1:0] test_wide = {{RING_COLLARS - COLLARS{1'b0}}, collar_test};
  // A resume run tests the RESUME_CFG collar, which COLLAR_EN may leave out
  wire ring_refused = ring_request_write && ring_register_writable
      && ((run_busy && enable_wide[ring_request_collar]) || test_wide[ring_request_collar]
      || (repair_busy && ring_request_register == REG_RESOURCE));
  wire length_bad = wdata[5:0] == 6'd0 || wdata[5:0] > PROG_LENGTH_MAX;

  // Read data of the user vectors
  wire [VECTOR_W-1:0] bg_a_wide = {{VECTOR_W - W{1'b0}}, bg_a_reg};
  wire [VECTOR_W-1:0] bg_b_wide = {{VECTOR_W - W{1'b0}}, bg_b_reg};
  wire [VECTOR_W-1:0] mask_wide = {{VECTOR_W - W{1'b0}}, mask_reg};

  wire [31:0] seq_status = {
    8'd0,
    status_collar[4],
    status_type,
    status_collar[3:0],
    6'd0,
    status_corrected,
    status_stalled,
    syn_overflow,
    log_overflow,
    truncated,
    status_invalid,
    status_aborted,
    status_fail,
    status_done,
    run_busy
  };
  // Busy falls in the cycle of the master's done, one cycle before a drop
  // reaches ring_error_reg, so a poll in that cycle must see the drop too
  wire ring_error = ring_error_reg || (ring_done && ring_dropped);
  wire [31:0] ring_ctrl = {
    14'd0,
    ring_error,
    ring_busy,
    7'd0,
    ring_write_reg,
    ring_collar_reg[4],
    ring_register_reg,
    ring_collar_reg[3:0]
  };

  // Access
  reg mapped;
  reg writable;
  reg write_ok;
  reg [31:0] read_value;

  always @* begin
    mapped = 1'b1;
    writable = 1'b1;
    write_ok = 1'b1;
    read_value = 32'd0;
    if (in_elements) begin
      writable   = !locked;
      write_ok   = offset[2] ? !ops_bad : !cfg_bad;
      read_value = offset[2] ? read_ops : {6'd0, read_cfg};
    end else if (in_vector) begin
      writable = !locked;
      if (in_bg_a) read_value = bg_a_wide[{word, 5'd0}+:32];
      else if (in_bg_b) read_value = bg_b_wide[{word, 5'd0}+:32];
      else read_value = mask_wide[{word, 5'd0}+:32];
    end else begin
      case (offset)
        SEQ_STATUS: begin
          writable   = 1'b0;
          read_value = seq_status;
        end
        RUN_CFG: begin
          writable   = !locked;
          read_value = {{32 - RUN_CFG_W{1'b0}}, run_cfg_reg};
        end
        COLLAR_EN: begin
          writable   = !locked;
          read_value = {{MAP_W - COLLARS{1'b0}}, collar_enable_reg};
        end
        PROG_LENGTH: begin
          writable   = !locked;
          write_ok   = !length_bad;
          read_value = {26'd0, length_reg};
        end
        DONE_MAP: begin
          writable   = 1'b0;
          read_value = {{MAP_W - COLLARS{1'b0}}, done_map};
        end
        FAIL_MAP: begin
          writable   = 1'b0;
          read_value = {{MAP_W - COLLARS{1'b0}}, fail_map};
        end
        INVALID_MAP: begin
          writable   = 1'b0;
          read_value = {{MAP_W - COLLARS{1'b0}}, invalid_map};
        end
        CYCLE_LO: begin
          writable   = 1'b0;
          read_value = test_cycle[31:0];
        end
        CYCLE_HI: begin
          writable   = 1'b0;
          read_value = {30'd0, test_cycle[33:32]};
        end
        PROG_SUMMARY: begin
          writable   = 1'b0;
          read_value = {12'd0, summary};
        end
        PAUSE0: begin
          writable   = !locked;
          read_value = {8'd0, pause0_reg};
        end
        PAUSE1: begin
          writable   = !locked;
          read_value = {8'd0, pause1_reg};
        end
        PAUSE2: begin
          writable   = !locked;
          read_value = {8'd0, pause2_reg};
        end
        RING_CTRL: begin
          writable   = !ring_busy;
          write_ok   = !(ring_request_start && (ring_request_bad || ring_refused));
          read_value = ring_ctrl;
        end
        RING_DATA_LO: begin
          writable   = !ring_busy;
          read_value = ring_data_reg[31:0];
        end
        RING_DATA_HI: begin
          writable   = !ring_busy;
          read_value = ring_data_reg[63:32];
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  wire access_ok = mapped && aligned;
  wire write_accepted = request_valid_reg && request_write_reg && access_ok && writable && write_ok;
  wire access_error = !access_ok || (request_write_reg && !(writable && write_ok));
  wire ring_refusal = request_valid_reg && request_write_reg && access_ok && offset == RING_CTRL
      && writable && ring_request_start && !ring_request_bad && ring_refused;

  // Word select of the user vector bits
  reg [W-1:0] word_bits;
  integer bit_index;

  always @* begin
    for (bit_index = 0; bit_index < W; bit_index = bit_index + 1) begin
      word_bits[bit_index] = word == bit_index[7:5];
    end
  end

  // Registers

  always @(posedge clk) begin
    if (!rst_n) begin
      run_cfg_reg <= {RUN_CFG_W{1'b0}};
      collar_enable_reg <= COLLAR_EN_RESET;
      length_reg <= PROG_LENGTH_RESET;
      pause0_reg <= 24'd0;
      pause1_reg <= 24'd0;
      pause2_reg <= 24'd0;
      ring_collar_reg <= 5'd0;
      ring_register_reg <= 3'd0;
      ring_write_reg <= 1'b0;
      ring_error_reg <= 1'b0;
      ring_data_reg <= 64'd0;
      bg_a_reg <= {W{1'b0}};
      bg_b_reg <= {W{1'b0}};
      mask_reg <= {W{1'b0}};
      ring_start_reg <= 1'b0;
    end else begin
      ring_start_reg <= 1'b0;
      if (ring_done && !ring_write_reg) begin
        ring_data_reg <= ring_rdata;
      end
      if (ring_refusal || (ring_done && ring_dropped)) begin
        ring_error_reg <= 1'b1;
      end
      if (write_accepted) begin
        if (in_vector) begin
          for (bit_index = 0; bit_index < W; bit_index = bit_index + 1) begin
            if (word_bits[bit_index]) begin
              if (in_bg_a) bg_a_reg[bit_index] <= wdata[bit_index%32];
              if (in_bg_b) bg_b_reg[bit_index] <= wdata[bit_index%32];
              if (in_mask) mask_reg[bit_index] <= wdata[bit_index%32];
            end
          end
        end
        case (offset)
          RUN_CFG: run_cfg_reg <= wdata[RUN_CFG_W-1:0];
          COLLAR_EN: collar_enable_reg <= wdata[COLLARS-1:0];
          PROG_LENGTH: length_reg <= wdata[5:0];
          PAUSE0: pause0_reg <= wdata[23:0];
          PAUSE1: pause1_reg <= wdata[23:0];
          PAUSE2: pause2_reg <= wdata[23:0];
          RING_CTRL: begin
            ring_collar_reg <= ring_request_collar;
            ring_register_reg <= ring_request_register;
            ring_write_reg <= ring_request_write;
            if (ring_request_start) begin
              ring_start_reg <= 1'b1;
              ring_error_reg <= 1'b0;
            end
          end
          RING_DATA_LO: ring_data_reg[31:0] <= wdata;
          RING_DATA_HI: ring_data_reg[63:32] <= wdata;
          default: begin
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg  <= 1'b0;
      error_reg <= 1'b0;
      rdata_reg <= 32'd0;
    end else begin
      done_reg  <= request_valid_reg;
      error_reg <= request_valid_reg && access_error;
      rdata_reg <= request_valid_reg && !request_write_reg && access_ok ? read_value : 32'd0;
    end
  end

  assign s_reg_done = done_reg;
  assign s_reg_error = error_reg;
  assign s_reg_rdata = rdata_reg;

  assign program_select = run_cfg_reg[1:0];
  assign sequential_mode = run_cfg_reg[2];
  assign run_options = run_cfg_reg[7:3];
  assign transparent_mode = run_cfg_reg[8];
  assign ecc_mode = run_cfg_reg[9];
  assign collar_enable = collar_enable_reg;
  assign user_length = length_reg;
  assign pause0 = pause0_reg;
  assign pause1 = pause1_reg;
  assign pause2 = pause2_reg;
  assign user_bg_a = bg_a_reg;
  assign user_bg_b = bg_b_reg;
  assign user_mask = mask_reg;

  assign store_write = write_accepted && in_elements;
  assign store_ops = offset[2];
  assign store_index = offset[7:3];
  assign store_wdata = wdata;
  assign read_index = offset[7:3];

  assign ring_start = ring_start_reg;
  assign ring_collar = ring_collar_reg;
  assign ring_register = ring_register_reg;
  assign ring_write = ring_write_reg;
  assign ring_wdata = ring_data_reg;

endmodule
