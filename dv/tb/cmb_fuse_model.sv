// Fuse controller model: one repair image behind the serial fuse port
module cmb_fuse_model (
    input  logic clk,
    input  logic por_n,
    input  logic check_enable,
    input  logic req,
    input  logic write,
    input  logic shift,
    input  logic sdo,
    output logic ack,
    output logic sdi
);

  localparam int FRAME_BITS = 1040;

  // Settings and test hooks
  int unsigned ack_delay = 4;
  int unsigned program_cycles = 2000;
  bit ack_stuck_high = 0;
  bit ack_never = 0;

  logic [FRAME_BITS-1:0] image = '0;

  // Observations for the tests
  int unsigned errors = 0;
  int unsigned loads = 0;
  int unsigned stores = 0;
  int unsigned aborted = 0;
  int unsigned requests = 0;
  longint unsigned req_rise_cycle = 0;
  longint unsigned first_shift_cycle = 0;
  longint unsigned last_shift_cycle = 0;
  longint unsigned req_fall_cycle = 0;
  longint unsigned ack_fall_cycle = 0;

  typedef enum int {
    IDLE,
    ACKING,
    SHIFTING,
    PROGRAMMING,
    RELEASING
  } state_e;

  state_e state = IDLE;
  int unsigned wait_count = 0;
  int unsigned shift_count = 0;
  bit transfer_write = 0;
  bit ack_reg = 0;
  logic sdi_reg = 1'b0;
  logic [FRAME_BITS-1:0] captured = '0;

  assign ack = ack_stuck_high ? 1'b1 : ack_reg;
  assign sdi = sdi_reg;

  task automatic preload(input logic [FRAME_BITS-1:0] value);
    image = value;
  endtask

  function automatic void flag(string message);
    errors++;
    $error("fuse model cycle %0d: %s", cmb_tb_pkg::cycle, message);
  endfunction

  logic req_seen = 1'b0;
  logic write_seen = 1'b0;
  logic ack_seen = 1'b0;

  always @(posedge clk) begin
    logic checks;
    checks = check_enable && por_n;

    // Port checks
    if (checks && $isunknown({req, write, shift, sdo})) flag("unknown value on an input");
    if (checks && shift && !ack) flag("fuse_shift without fuse_ack");
    if (checks && req && req_seen && write !== write_seen) flag("fuse_write changed under fuse_req");
    if (checks && req && !req_seen && ack_seen) flag("fuse_req rose while fuse_ack was high");

    if (req && !req_seen) begin
      requests++;
      req_rise_cycle = cmb_tb_pkg::cycle;
    end
    if (!req && req_seen) req_fall_cycle = cmb_tb_pkg::cycle;

    case (state)
      IDLE: begin
        if (req && !req_seen) begin
          transfer_write = write;
          shift_count = 0;
          wait_count = 1;
          state = ACKING;
          if (ack_delay <= 1 && !ack_never) begin
            ack_reg <= 1'b1;
            state = SHIFTING;
          end
        end
      end

      ACKING: begin
        if (!req) begin
          aborted++;
          if (!ack_never && por_n && checks) flag("fuse_req fell before fuse_ack");
          state = IDLE;
        end else if (!ack_never) begin
          wait_count++;
          if (wait_count >= ack_delay) begin
            ack_reg <= 1'b1;
            state = SHIFTING;
          end
        end
      end

      SHIFTING: begin
        if (shift) begin
          if (shift_count == 0) first_shift_cycle = cmb_tb_pkg::cycle;
          last_shift_cycle = cmb_tb_pkg::cycle;
          if (shift_count >= FRAME_BITS) begin
            if (checks) flag("more than 1040 shift cycles");
          end else begin
            if (transfer_write) captured[shift_count] = sdo;
          end
          shift_count++;
        end
        if (!req) begin
          if (shift_count < FRAME_BITS) begin
            aborted++;
            if (por_n && checks)
              flag($sformatf("fuse_req fell after %0d of 1040 shifts", shift_count));
            ack_reg <= 1'b0;
            ack_fall_cycle = cmb_tb_pkg::cycle + 1;
            state = IDLE;
          end else if (transfer_write) begin
            wait_count = 1;
            state = PROGRAMMING;
          end else begin
            loads++;
            ack_reg <= 1'b0;
            ack_fall_cycle = cmb_tb_pkg::cycle + 1;
            state = IDLE;
          end
        end
      end

      // The STORE image lands when programming ends; a power-on reset in the
      // meantime loses it, as it would on a real fuse macro
      PROGRAMMING: begin
        wait_count++;
        if (!por_n) begin
          aborted++;
          ack_reg <= 1'b0;
          state = IDLE;
        end else if (wait_count >= program_cycles) begin
          image = captured;
          stores++;
          ack_reg <= 1'b0;
          ack_fall_cycle = cmb_tb_pkg::cycle + 1;
          state = IDLE;
        end
      end

      default: state = IDLE;
    endcase

    // Next load bit, from a flop so that the design samples it cleanly
    sdi_reg <= state == SHIFTING && !transfer_write && shift_count < FRAME_BITS ?
        image[shift_count] : 1'b0;

    req_seen <= req;
    write_seen <= write;
    ack_seen <= ack;
  end

endmodule
