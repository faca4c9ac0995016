// 1149.1 TAP controller with the instruction register and the IDCODE, BYPASS
// and STATUS data registers. REG_ACCESS is held in cmb_tap_regif, which gets
// the decoded controller state from here and returns its serial output bit.
// IDCODE and STATUS share one 32-bit shift register, and BYPASS uses its bit 0.
module cmb_tap #(
    parameter [31:0] IDCODE_VALUE = 32'h1C3B_1001
) (
    input  tck,
    input  trst_n,
    input  tck_rst_n,
    input  tms,
    input  tdi,
    output tdo,
    output tdo_en,

    output tap_reset,
    output tap_idle,
    output tap_capture_ir,
    output tap_capture_dr,
    output tap_shift_dr,
    output tap_update_dr,
    output reg_access_select,
    input reg_access_tdo,
    input [31:0] status_snapshot
);

  // Controller states
  localparam [3:0] ST_TEST_LOGIC_RESET = 4'h0;
  localparam [3:0] ST_RUN_TEST_IDLE = 4'h1;
  localparam [3:0] ST_SELECT_DR = 4'h2;
  localparam [3:0] ST_CAPTURE_DR = 4'h3;
  localparam [3:0] ST_SHIFT_DR = 4'h4;
  localparam [3:0] ST_EXIT1_DR = 4'h5;
  localparam [3:0] ST_PAUSE_DR = 4'h6;
  localparam [3:0] ST_EXIT2_DR = 4'h7;
  localparam [3:0] ST_UPDATE_DR = 4'h8;
  localparam [3:0] ST_SELECT_IR = 4'h9;
  localparam [3:0] ST_CAPTURE_IR = 4'hA;
  localparam [3:0] ST_SHIFT_IR = 4'hB;
  localparam [3:0] ST_EXIT1_IR = 4'hC;
  localparam [3:0] ST_PAUSE_IR = 4'hD;
  localparam [3:0] ST_EXIT2_IR = 4'hE;
  localparam [3:0] ST_UPDATE_IR = 4'hF;

  // Instructions
  localparam IR_WIDTH = 4;
  localparam [IR_WIDTH-1:0] IR_CAPTURE = 4'b0101;
  localparam [IR_WIDTH-1:0] IR_IDCODE = 4'b0001;
  localparam [IR_WIDTH-1:0] IR_REG_ACCESS = 4'b1000;
  localparam [IR_WIDTH-1:0] IR_STATUS = 4'b1001;

  localparam DR_WIDTH = 32;

  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg [IR_WIDTH-1:0] ir_reg;
  reg [IR_WIDTH-1:0] ir_next;
  reg [IR_WIDTH-1:0] ir_shift_reg;
  reg [IR_WIDTH-1:0] ir_shift_next;
  reg [DR_WIDTH-1:0] dr_shift_reg;
  reg [DR_WIDTH-1:0] dr_shift_next;
  reg tdo_reg;
  reg tdo_next;
  reg tdo_en_reg;
  reg tdo_en_next;

  // Controller
  always @* begin
    case (state_reg)
      ST_TEST_LOGIC_RESET: state_next = tms ? ST_TEST_LOGIC_RESET : ST_RUN_TEST_IDLE;
      ST_RUN_TEST_IDLE: state_next = tms ? ST_SELECT_DR : ST_RUN_TEST_IDLE;
      ST_SELECT_DR: state_next = tms ? ST_SELECT_IR : ST_CAPTURE_DR;
      ST_CAPTURE_DR: state_next = tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_SHIFT_DR: state_next = tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_EXIT1_DR: state_next = tms ? ST_UPDATE_DR : ST_PAUSE_DR;
      ST_PAUSE_DR: state_next = tms ? ST_EXIT2_DR : ST_PAUSE_DR;
      ST_EXIT2_DR: state_next = tms ? ST_UPDATE_DR : ST_SHIFT_DR;
      ST_UPDATE_DR: state_next = tms ? ST_SELECT_DR : ST_RUN_TEST_IDLE;
      ST_SELECT_IR: state_next = tms ? ST_TEST_LOGIC_RESET : ST_CAPTURE_IR;
      ST_CAPTURE_IR: state_next = tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_SHIFT_IR: state_next = tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_EXIT1_IR: state_next = tms ? ST_UPDATE_IR : ST_PAUSE_IR;
      ST_PAUSE_IR: state_next = tms ? ST_EXIT2_IR : ST_PAUSE_IR;
      ST_EXIT2_IR: state_next = tms ? ST_UPDATE_IR : ST_SHIFT_IR;
      default: state_next = tms ? ST_SELECT_DR : ST_RUN_TEST_IDLE;
    endcase
  end

  // Instruction register
  always @* begin
    ir_next = ir_reg;
    if (state_next == ST_TEST_LOGIC_RESET) begin
      ir_next = IR_IDCODE;
    end else if (state_reg == ST_UPDATE_IR) begin
      ir_next = ir_shift_reg;
    end
  end

  // The controller and the instruction register reset from the trst_n pin
  // itself, so that trst_n works with TCK stopped and the controller obeys TMS
  // from the first TCK after the release. The release is not retimed. That is
  // safe because TMS is held high while trst_n rises, as 1149.1 asks, and
  // Test-Logic-Reset then stays where it is.
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state_reg <= ST_TEST_LOGIC_RESET;
      ir_reg <= IR_IDCODE;
    end else begin
      state_reg <= state_next;
      ir_reg <= ir_next;
    end
  end

  wire shift_ir = state_reg == ST_SHIFT_IR;
  wire shift_dr = state_reg == ST_SHIFT_DR;
  wire select_idcode = ir_reg == IR_IDCODE;
  wire select_status = ir_reg == IR_STATUS;
  wire select_bypass = !select_idcode && !select_status && ir_reg != IR_REG_ACCESS;

  // Instruction shift register
  always @* begin
    ir_shift_next = ir_shift_reg;
    if (state_reg == ST_CAPTURE_IR) begin
      ir_shift_next = IR_CAPTURE;
    end else if (shift_ir) begin
      ir_shift_next = {tdi, ir_shift_reg[IR_WIDTH-1:1]};
    end
  end

  // Data shift register for IDCODE, STATUS and BYPASS
  always @* begin
    dr_shift_next = dr_shift_reg;
    if (state_reg == ST_CAPTURE_DR) begin
      if (select_idcode) begin
        dr_shift_next = IDCODE_VALUE;
      end else if (select_status) begin
        dr_shift_next = status_snapshot;
      end else begin
        dr_shift_next = {DR_WIDTH{1'b0}};
      end
    end else if (shift_dr) begin
      if (select_bypass) begin
        dr_shift_next[0] = tdi;
      end else begin
        dr_shift_next = {tdi, dr_shift_reg[DR_WIDTH-1:1]};
      end
    end
  end

  always @(posedge tck) begin
    if (!tck_rst_n) begin
      ir_shift_reg <= {IR_WIDTH{1'b0}};
      dr_shift_reg <= {DR_WIDTH{1'b0}};
    end else begin
      ir_shift_reg <= ir_shift_next;
      dr_shift_reg <= dr_shift_next;
    end
  end

  // Output on the falling edge
  always @* begin
    tdo_en_next = shift_ir || shift_dr;
    if (shift_ir) begin
      tdo_next = ir_shift_reg[0];
    end else if (reg_access_select) begin
      tdo_next = reg_access_tdo;
    end else begin
      tdo_next = dr_shift_reg[0];
    end
  end

  always @(negedge tck) begin
    if (!tck_rst_n) begin
      tdo_reg <= 1'b0;
      tdo_en_reg <= 1'b0;
    end else begin
      tdo_reg <= tdo_next;
      tdo_en_reg <= tdo_en_next;
    end
  end

  // The enable is gated with the reset so that trst_n releases TDO at once
  // even when TCK is stopped in a shift state.
  assign tdo = tdo_reg;
  assign tdo_en = tdo_en_reg && tck_rst_n;

  // State decodes for the data registers outside
  assign tap_reset = state_reg == ST_TEST_LOGIC_RESET;
  assign tap_idle = state_reg == ST_RUN_TEST_IDLE;
  assign tap_capture_ir = state_reg == ST_CAPTURE_IR;
  assign tap_capture_dr = state_reg == ST_CAPTURE_DR;
  assign tap_shift_dr = shift_dr;
  assign tap_update_dr = state_reg == ST_UPDATE_DR;
  assign reg_access_select = ir_reg == IR_REG_ACCESS;

endmodule
