// Register-space arbiter between the TAP crossing and the APB slave. It
// serves one access at a time, decodes address bits 15:12 into a block
// window and sends the block a one-cycle valid. The TAP wins a tie, and an
// APB request that waited through a TAP access goes next. A block that has
// not answered 64 cycles after valid completes the access with error.
module cmb_reg_arbiter (
    input clk,
    input rst_n,

    input s_tap_valid,
    input s_tap_write,
    input [15:0] s_tap_addr,
    input [31:0] s_tap_wdata,
    output s_tap_done,
    output s_tap_error,
    output [31:0] s_tap_rdata,

    input s_apb_valid,
    input s_apb_write,
    input [15:0] s_apb_addr,
    input [31:0] s_apb_wdata,
    output s_apb_done,
    output s_apb_error,
    output [31:0] s_apb_rdata,

    output [6:0] m_blk_valid,
    output m_blk_write,
    output [11:0] m_blk_addr,
    output [31:0] m_blk_wdata,
    input [6:0] s_blk_done,
    input [6:0] s_blk_error,
    input [7*32-1:0] s_blk_rdata
);

  localparam BLOCK_COUNT = 7;
  localparam ADDR_WIDTH = 16;
  localparam OFFSET_WIDTH = 12;
  localparam DATA_WIDTH = 32;
  localparam WATCHDOG_WIDTH = 7;
  localparam [WATCHDOG_WIDTH-1:0] WATCHDOG_LAST = 7'd64;

  localparam [0:0] ST_IDLE = 1'b0;
  localparam [0:0] ST_WAIT = 1'b1;

  localparam [0:0] MASTER_TAP = 1'b0;
  localparam [0:0] MASTER_APB = 1'b1;

  // The repair window resets from the same retimed rst_n as we do. Every other
  // window is cleared one edge earlier by the synchronizer output itself.
  localparam [BLOCK_COUNT-1:0] RETIMED_WINDOWS = 7'b100_0000;

  reg state_reg;
  reg state_next;
  reg master_reg;
  reg master_next;
  reg apb_waiting_reg;
  reg apb_waiting_next;
  reg [BLOCK_COUNT-1:0] window_reg;
  reg [BLOCK_COUNT-1:0] window_next;
  reg [BLOCK_COUNT-1:0] blk_valid_reg;
  reg [BLOCK_COUNT-1:0] blk_valid_next;
  reg write_reg;
  reg write_next;
  reg [OFFSET_WIDTH-1:0] offset_reg;
  reg [OFFSET_WIDTH-1:0] offset_next;
  reg [DATA_WIDTH-1:0] wdata_reg;
  reg [DATA_WIDTH-1:0] wdata_next;
  reg [WATCHDOG_WIDTH-1:0] watchdog_reg;
  reg [WATCHDOG_WIDTH-1:0] watchdog_next;
  reg tap_done_reg;
  reg tap_done_next;
  reg apb_done_reg;
  reg apb_done_next;
  reg error_reg;
  reg error_next;
  reg [DATA_WIDTH-1:0] rdata_reg;
  reg [DATA_WIDTH-1:0] rdata_next;

  // Grant
  // A master is masked in the cycle of its done, because its valid is still
  // high there.
  wire tap_request = s_tap_valid && !tap_done_reg;
  wire apb_request = s_apb_valid && !apb_done_reg;
  wire grant_apb = state_reg == ST_IDLE && apb_request && (!tap_request || apb_waiting_reg);
  wire grant_tap = state_reg == ST_IDLE && tap_request && !grant_apb;
  wire grant = grant_tap || grant_apb;

  wire select_write = grant_apb ? s_apb_write : s_tap_write;
  wire [ADDR_WIDTH-1:0] select_addr = grant_apb ? s_apb_addr : s_tap_addr;
  wire [DATA_WIDTH-1:0] select_wdata = grant_apb ? s_apb_wdata : s_tap_wdata;

  // Decode
  wire [3:0] window_index = select_addr[ADDR_WIDTH-1:OFFSET_WIDTH];
  reg [BLOCK_COUNT-1:0] window_hit;
  integer window;

  always @* begin
    for (window = 0; window < BLOCK_COUNT; window = window + 1) begin
      window_hit[window] = {28'd0, window_index} == window;
    end
  end

  wire decode_ok = |window_hit && select_addr[1:0] == 2'b00;

  // Response
  // A done in the cycle of valid breaks the block protocol, and we ignore it.
  wire block_done = |(s_blk_done & window_reg) && !(|blk_valid_reg);
  wire block_error = |(s_blk_error & window_reg);
  wire timeout = watchdog_reg == WATCHDOG_LAST;
  wire tap_answered = state_reg == ST_WAIT && master_reg == MASTER_TAP && block_done;
  wire tap_landed = tap_answered && |(s_blk_done & window_reg & RETIMED_WINDOWS);
  reg [DATA_WIDTH-1:0] block_rdata;
  integer block;

  always @* begin
    block_rdata = {DATA_WIDTH{1'b0}};
    for (block = 0; block < BLOCK_COUNT; block = block + 1) begin
      block_rdata = block_rdata | (s_blk_rdata[block*DATA_WIDTH+:DATA_WIDTH] & {DATA_WIDTH{window_reg[block]}});
    end
  end

  always @* begin
    state_next = state_reg;
    master_next = master_reg;
    window_next = window_reg;
    blk_valid_next = {BLOCK_COUNT{1'b0}};
    write_next = write_reg;
    offset_next = offset_reg;
    wdata_next = wdata_reg;
    watchdog_next = watchdog_reg;
    tap_done_next = 1'b0;
    apb_done_next = 1'b0;
    error_next = error_reg;
    rdata_next = rdata_reg;

    // Fairness
    if (grant_apb) begin
      apb_waiting_next = 1'b0;
    end else if (apb_request && (grant_tap || (state_reg == ST_WAIT && master_reg == MASTER_TAP))) begin
      apb_waiting_next = 1'b1;
    end else begin
      apb_waiting_next = apb_waiting_reg;
    end

    case (state_reg)
      ST_IDLE: begin
        if (grant) begin
          master_next = grant_apb ? MASTER_APB : MASTER_TAP;
          write_next = select_write;
          offset_next = select_addr[OFFSET_WIDTH-1:0];
          wdata_next = select_wdata;
          watchdog_next = {WATCHDOG_WIDTH{1'b0}};
          if (decode_ok) begin
            window_next = window_hit;
            blk_valid_next = window_hit;
            state_next = ST_WAIT;
          end else begin
            tap_done_next = grant_tap;
            apb_done_next = grant_apb;
            error_next = 1'b1;
            rdata_next = {DATA_WIDTH{1'b0}};
          end
        end
      end
      default: begin
        watchdog_next = watchdog_reg + 1'b1;
        if (block_done || timeout) begin
          state_next = ST_IDLE;
          window_next = {BLOCK_COUNT{1'b0}};
          tap_done_next = master_reg == MASTER_TAP;
          apb_done_next = master_reg == MASTER_APB;
          error_next = !block_done || block_error;
          rdata_next = block_done && !block_error ? block_rdata : {DATA_WIDTH{1'b0}};
        end
      end
    endcase

    // Answer in reset
    // The TAP crossing keeps its access through rst_n and waits for us, so we
    // answer it in the first reset cycle. An answer of the repair window in
    // that cycle belongs to an access that has landed and is passed on, and
    // anything else is an error. The other windows were cleared at the edge
    // before, where some of their answer flops may have missed the reset, so
    // we never pass their answer on. The APB slave answers its own master.
    if (!rst_n) begin
      tap_done_next = tap_request;
      apb_done_next = 1'b0;
      error_next = !tap_landed || block_error;
      rdata_next = tap_landed && !block_error ? block_rdata : {DATA_WIDTH{1'b0}};
    end
  end

  // The answer flops take their reset answer from the logic above
  always @(posedge clk) begin
    tap_done_reg <= tap_done_next;
    apb_done_reg <= apb_done_next;
    error_reg <= error_next;
    rdata_reg <= rdata_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      master_reg <= MASTER_TAP;
      apb_waiting_reg <= 1'b0;
      window_reg <= {BLOCK_COUNT{1'b0}};
      blk_valid_reg <= {BLOCK_COUNT{1'b0}};
      write_reg <= 1'b0;
      offset_reg <= {OFFSET_WIDTH{1'b0}};
      wdata_reg <= {DATA_WIDTH{1'b0}};
      watchdog_reg <= {WATCHDOG_WIDTH{1'b0}};
    end else begin
      state_reg <= state_next;
      master_reg <= master_next;
      apb_waiting_reg <= apb_waiting_next;
      window_reg <= window_next;
      blk_valid_reg <= blk_valid_next;
      write_reg <= write_next;
      offset_reg <= offset_next;
      wdata_reg <= wdata_next;
      watchdog_reg <= watchdog_next;
    end
  end

  assign s_tap_done  = tap_done_reg;
  assign s_tap_error = error_reg;
  assign s_tap_rdata = rdata_reg;
  assign s_apb_done  = apb_done_reg;
  assign s_apb_error = error_reg;
  assign s_apb_rdata = rdata_reg;
  assign m_blk_valid = blk_valid_reg;
  assign m_blk_write = write_reg;
  assign m_blk_addr  = offset_reg;
  assign m_blk_wdata = wdata_reg;

endmodule
