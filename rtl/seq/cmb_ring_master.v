// Collar ring master. One access makes two scans: the first shifts two bits
// a collar through the select and bypass stages so that only the addressed
// collar's SELECT is set, and the second captures the addressed register,
// shifts it past the master and, for a write, updates it. The chain position
// of the addressed collar's data follows from its index alone, because every
// other collar inserts one bypass bit. A write that a collar in test
// refuses at the update, or a RESOURCE write that meets a busy repair
// controller, ends with write_dropped beside done.
module cmb_ring_master #(
    parameter integer COLLARS = 16
) (
    input clk,
    input rst_n,

    input start,
    input [4:0] collar,
    input [2:0] register,
    input write,
    input [63:0] wdata,
    output busy,
    output done,
    output write_dropped,
    output [63:0] rdata,

    input [COLLARS-1:0] collar_test,
    input repair_busy,
    output resource_update,

    output [1:0] ring_cmd,
    output [2:0] ring_reg,
    output ring_si,
    input ring_so
);

  localparam integer DATA_W = 64;
  localparam integer COUNT_W = 7;
  localparam integer RING_COLLARS = 32;
  localparam integer SELECT_BITS = 2 * COLLARS;
  localparam [COUNT_W-1:0] SELECT_LENGTH = SELECT_BITS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] OTHER_STAGES = SELECT_LENGTH - 1'b1;

  localparam [1:0] CMD_IDLE = 2'd0;
  localparam [1:0] CMD_CAPTURE = 2'd1;
  localparam [1:0] CMD_SHIFT = 2'd2;
  localparam [1:0] CMD_UPDATE = 2'd3;

  localparam [2:0] REG_STATUS = 3'd1;
  localparam [2:0] REG_SIGNATURE = 3'd4;
  localparam [2:0] REG_RESOURCE = 3'd5;
  localparam [2:0] REG_PREDICTION = 3'd6;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SELECT_SHIFT = 3'd1;
  localparam [2:0] ST_SELECT_UPDATE = 3'd2;
  localparam [2:0] ST_CAPTURE = 3'd3;
  localparam [2:0] ST_SHIFT = 3'd4;
  localparam [2:0] ST_UPDATE = 3'd5;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg [4:0] collar_reg;
  reg [4:0] collar_next;
  reg [2:0] register_reg;
  reg [2:0] register_next;
  reg write_reg;
  reg write_next;
  reg [DATA_W-1:0] tx_reg;
  reg [DATA_W-1:0] tx_next;
  reg [DATA_W-1:0] rx_reg;
  reg [DATA_W-1:0] rx_next;
  reg [1:0] cmd_reg;
  reg [1:0] cmd_next;
  reg [2:0] ring_reg_reg;
  reg [2:0] ring_reg_next;
  reg si_reg;
  reg si_next;
  reg done_reg;
  reg done_next;
  reg dropped_reg;
  reg dropped_next;
  reg resource_update_reg;
  reg resource_update_next;
  reg [DATA_W-1:0] rdata_reg;
  reg [DATA_W-1:0] rdata_next;

  // Register length and chain positions
  reg [COUNT_W-1:0] length;

  always @* begin
    case (register_reg)
      REG_STATUS: length = 7'd16;
      REG_SIGNATURE: length = 7'd32;
      REG_PREDICTION: length = 7'd32;
      default: length = 7'd64;
    endcase
  end

  // Shift k (from 1) of the first scan sets the select stage of collar
  // COLLARS - k / 2, and shift k of the second scan moves data bit k - window.
  wire [COUNT_W-1:0] select_shift = SELECT_LENGTH - {1'b0, collar_reg, 1'b0};
  wire [COUNT_W-1:0] window_first = OTHER_STAGES - {1'b0, collar_reg, 1'b0};
  wire [COUNT_W-1:0] window_end = window_first + length;
  wire [COUNT_W-1:0] scan_length = OTHER_STAGES + length;
  wire [COUNT_W-1:0] count_step = count_reg + 1'b1;
  wire in_window = count_reg >= window_first && count_reg < window_end;
  wire next_in_window = count_step >= window_first && count_step < window_end;
  wire [DATA_W-1:0] tx_after = in_window ? tx_reg >> 1 : tx_reg;
  wire [DATA_W-1:0] rx_aligned = rx_reg >> (DATA_W[COUNT_W-1:0] - length);

  // Write outcome
  wire [RING_COLLARS-1:0] test_wide = {{RING_COLLARS - COLLARS{1'b0}}, collar_test};
  wire collar_in_test = test_wide[collar_reg];
  wire resource_write = write_reg && register_reg == REG_RESOURCE;
  wire resource_blocked = resource_write && repair_busy;

  always @* begin
    state_next = state_reg;
    count_next = count_reg;
    collar_next = collar_reg;
    register_next = register_reg;
    write_next = write_reg;
    tx_next = tx_reg;
    rx_next = rx_reg;
    cmd_next = CMD_IDLE;
    ring_reg_next = 3'd0;
    si_next = 1'b0;
    done_next = 1'b0;
    dropped_next = 1'b0;
    rdata_next = rdata_reg;

    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          collar_next = collar;
          register_next = register;
          write_next = write;
          tx_next = wdata;
          count_next = 7'd1;
          state_next = ST_SELECT_SHIFT;
          cmd_next = CMD_SHIFT;
          si_next = SELECT_LENGTH - {1'b0, collar, 1'b0} == 7'd1;
        end
      end
      ST_SELECT_SHIFT: begin
        if (count_reg == SELECT_LENGTH) begin
          state_next = ST_SELECT_UPDATE;
          cmd_next   = CMD_UPDATE;
        end else begin
          count_next = count_step;
          cmd_next = CMD_SHIFT;
          si_next = count_step == select_shift;
        end
      end
      ST_SELECT_UPDATE: begin
        state_next = ST_CAPTURE;
        cmd_next = CMD_CAPTURE;
        ring_reg_next = register_reg;
      end
      ST_CAPTURE: begin
        count_next = 7'd1;
        state_next = ST_SHIFT;
        cmd_next = CMD_SHIFT;
        ring_reg_next = register_reg;
        si_next = window_first == 7'd1 ? tx_reg[0] : 1'b0;
      end
      ST_SHIFT: begin
        if (in_window) begin
          rx_next = {ring_so, rx_reg[DATA_W-1:1]};
        end
        tx_next = tx_after;
        if (count_reg == scan_length) begin
          if (resource_blocked) begin
            state_next   = ST_IDLE;
            done_next    = 1'b1;
            dropped_next = 1'b1;
          end else if (write_reg) begin
            state_next = ST_UPDATE;
            cmd_next = CMD_UPDATE;
            ring_reg_next = register_reg;
          end else begin
            state_next = ST_IDLE;
            done_next  = 1'b1;
            rdata_next = rx_aligned;
          end
        end else begin
          count_next = count_step;
          cmd_next = CMD_SHIFT;
          ring_reg_next = register_reg;
          if (next_in_window) begin
            si_next = tx_after[0];
          end else begin
            si_next = count_step == window_end;
          end
        end
      end
      ST_UPDATE: begin
        state_next   = ST_IDLE;
        done_next    = 1'b1;
        dropped_next = collar_in_test;
      end
      default: begin
        state_next = ST_IDLE;
        done_next  = 1'b1;
      end
    endcase
  end

  // The repair controller refuses LOAD and STORE while this is high, which
  // is the cycle that judges repair_busy and the update cycle. A STORE
  // accepted after that captures the repair register once the write landed.
  always @* begin
    resource_update_next = resource_write
        && ((state_reg == ST_SHIFT && count_step == scan_length) || state_next == ST_UPDATE);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      count_reg <= {COUNT_W{1'b0}};
      collar_reg <= 5'd0;
      register_reg <= 3'd0;
      write_reg <= 1'b0;
      tx_reg <= {DATA_W{1'b0}};
      rx_reg <= {DATA_W{1'b0}};
      cmd_reg <= CMD_IDLE;
      ring_reg_reg <= 3'd0;
      si_reg <= 1'b0;
      done_reg <= 1'b0;
      dropped_reg <= 1'b0;
      resource_update_reg <= 1'b0;
      rdata_reg <= {DATA_W{1'b0}};
    end else begin
      state_reg <= state_next;
      count_reg <= count_next;
      collar_reg <= collar_next;
      register_reg <= register_next;
      write_reg <= write_next;
      tx_reg <= tx_next;
      rx_reg <= rx_next;
      cmd_reg <= cmd_next;
      ring_reg_reg <= ring_reg_next;
      si_reg <= si_next;
      done_reg <= done_next;
      dropped_reg <= dropped_next;
      resource_update_reg <= resource_update_next;
      rdata_reg <= rdata_next;
    end
  end

  assign busy = state_reg != ST_IDLE;
  assign done = done_reg;
  assign write_dropped = dropped_reg;
  assign resource_update = resource_update_reg;
  assign rdata = rdata_reg;
  assign ring_cmd = cmd_reg;
  assign ring_reg = ring_reg_reg;
  assign ring_si = si_reg;

endmodule
