// Repair controller: the repair window and the fuse transfers of the repair chain.
//
// LOAD and STORE move one 1040-bit frame (header, 24 repair registers, CRC)
// between the chain and the fuse controller under a req/ack handshake with a
// timeout on each edge of ack. A LOAD updates every repair register together,
// and only when its header and CRC check out. APPLY and CLEAR are single-cycle
// pulses to the repair registers. Everything but the register port answer is
// reset by por_n alone, so soft repair and a transfer in flight survive rst_n.
module cmb_repair_ctrl #(
    parameter integer REPAIRABLE = 24
) (
    input wire clk,
    input wire rst_n,
    input wire por_rst_n,
    input wire fuse_autoload,

    // Register port, repair window
    input  wire        s_reg_valid,
    input  wire        s_reg_write,
    input  wire [11:0] s_reg_addr,
    input  wire [31:0] s_reg_wdata,
    output wire        s_reg_done,
    output wire        s_reg_error,
    output wire [31:0] s_reg_rdata,

    // Scheduler
    input  wire sched_busy,
    input  wire resource_update,
    output wire repair_busy,
    output wire repair_loaded,

    // Repair registers and analysers, index r at [42*r +: 42]
    input  wire [REPAIRABLE*42-1:0] repair_value,
    input  wire [REPAIRABLE*42-1:0] analysis_result,
    input  wire [REPAIRABLE*20-1:0] analysis_status,
    input  wire [   REPAIRABLE-1:0] analysis_pending,
    input  wire [   REPAIRABLE-1:0] analysis_unrepairable,
    output wire [   REPAIRABLE-1:0] repair_mask,
    output wire                     repair_apply,
    output wire                     repair_clear,

    // Repair chain
    output wire chain_capture,
    output wire chain_shift,
    output wire chain_update,
    output wire chain_si,
    input  wire chain_so,

    // Fuse controller
    output wire fuse_req,
    output wire fuse_write,
    output wire fuse_shift,
    output wire fuse_sdo,
    input  wire fuse_ack,
    input  wire fuse_sdi
);

  localparam integer INDEX_W = 5;
  localparam integer TIMER_W = 25;
  localparam integer BIT_W = 11;

  // Frame layout
  localparam [15:0] HEADER = 16'hC35A;
  localparam [15:0] CRC_POLY = 16'h1021;
  localparam [15:0] CRC_SEED = 16'hFFFF;
  localparam [BIT_W-1:0] HEADER_END = 11'd16;
  localparam [BIT_W-1:0] CRC_FIRST = 11'd1024;
  localparam [BIT_W-1:0] FRAME_LAST = 11'd1039;

  // Register offsets
  localparam [11:0] REG_CMD = 12'h000;
  localparam [11:0] REG_MASK = 12'h004;
  localparam [11:0] REG_STATUS = 12'h008;
  localparam [11:0] REG_TIMEOUT = 12'h00C;
  localparam [11:0] REG_PENDING = 12'h010;
  localparam [11:0] REG_UNREP = 12'h014;
  localparam [3:0] PAGE_REPAIR = 4'h1;
  localparam [3:0] PAGE_RESULT = 4'h2;
  localparam [3:0] PAGE_ANALYSIS = 4'h3;

  // Commands
  localparam [3:0] CMD_LOAD = 4'd1;
  localparam [3:0] CMD_STORE = 4'd2;
  localparam [3:0] CMD_APPLY = 4'd3;
  localparam [3:0] CMD_CLEAR = 4'd4;

  // Transfer states
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_WAIT_LOW = 3'd1;
  localparam [2:0] STATE_REQUEST = 3'd2;
  localparam [2:0] STATE_SHIFT = 3'd3;
  localparam [2:0] STATE_RELEASE = 3'd4;

  function [15:0] crc_step;
    input [15:0] crc;
    input data_bit;
    begin
      crc_step = {crc[14:0], 1'b0} ^ ((data_bit ^ crc[15]) ? CRC_POLY : 16'h0000);
    end
  endfunction

  // Register port pipeline, cleared by rst_n
  reg request_reg;
  reg request_write_reg;
  reg [11:0] request_addr_reg;
  // verilator lint_off UNUSEDSIGNAL
  // No register has a field above bit 23
  reg [31:0] request_wdata_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg done_reg;
  reg done_next;
  reg error_reg;
  reg error_next;
  reg [31:0] rdata_reg;
  reg [31:0] rdata_next;
  reg apply_reg;
  reg apply_next;
  reg clear_reg;
  reg clear_next;

  // Repair state, cleared by por_n only
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg autoload_reg;
  reg autoload_next;
  reg busy_reg;
  reg busy_next;
  reg store_reg;
  reg store_next;
  reg req_reg;
  reg req_next;
  reg shift_reg;
  reg shift_next;
  reg sdo_reg;
  reg sdo_next;
  reg ack_reg;
  reg sdi_reg;
  reg [TIMER_W-1:0] timer_reg;
  reg [TIMER_W-1:0] timer_next;
  reg [BIT_W-1:0] bit_reg;
  reg [BIT_W-1:0] bit_next;
  reg receive_reg;
  reg [BIT_W-1:0] receive_bit_reg;
  reg [15:0] header_reg;
  reg [15:0] header_next;
  reg [15:0] crc_reg;
  reg [15:0] crc_next;
  reg [15:0] crc_received_reg;
  reg [15:0] crc_received_next;
  reg capture_reg;
  reg capture_next;
  reg chain_shift_reg;
  reg chain_shift_next;
  reg update_reg;
  reg update_next;
  reg loaded_reg;
  reg loaded_next;
  reg header_error_reg;
  reg header_error_next;
  reg crc_error_reg;
  reg crc_error_next;
  reg timed_out_reg;
  reg timed_out_next;
  reg stored_reg;
  reg stored_next;
  reg [3:0] command_reg;
  reg [3:0] command_next;
  reg [REPAIRABLE-1:0] mask_reg;
  reg [REPAIRABLE-1:0] mask_next;
  reg [23:0] timeout_reg;
  reg [23:0] timeout_next;

  // Access decode, one cycle after the request
  wire [3:0] page = request_addr_reg[11:8];
  wire [INDEX_W-1:0] pair_index = request_addr_reg[7:3];
  wire [5:0] word_index = request_addr_reg[7:2];
  wire in_pairs = {27'd0, pair_index} < REPAIRABLE;
  wire in_words = {26'd0, word_index} < REPAIRABLE;
  wire aligned = request_addr_reg[1:0] == 2'b00;
  wire is_cmd = request_addr_reg == REG_CMD;
  wire is_mask = request_addr_reg == REG_MASK;
  wire is_timeout = request_addr_reg == REG_TIMEOUT;
  wire                      is_read_only = request_addr_reg == REG_STATUS
      || request_addr_reg == REG_PENDING || request_addr_reg == REG_UNREP
      || (page == PAGE_REPAIR && in_pairs) || (page == PAGE_RESULT && in_pairs)
      || (page == PAGE_ANALYSIS && in_words);
  wire mapped = aligned && (is_cmd || is_mask || is_timeout || is_read_only);

  // A write lands only while rst_n is high. In a reset cycle rst_n clears the
  // answer, so the arbiter reports the access failed, and the por_n state
  // must then stay as it was. rst_n must therefore assert at a clock edge
  // (the retimed warm reset), or one landing could reach only part of the
  // por_n flops.
  wire request_lands = request_reg && request_write_reg && rst_n;

  wire [3:0] code = request_wdata_reg[3:0];
  wire code_listed = code >= CMD_LOAD && code <= CMD_CLEAR;
  wire cmd_write = request_lands && is_cmd;
  // A ring master that has passed repair_busy is about to load a repair
  // register, so a fuse transfer must wait or a STORE would save the old value
  wire transfer_blocked = resource_update && (code == CMD_LOAD || code == CMD_STORE);
  wire cmd_accept = cmd_write && code_listed && !busy_reg && !sched_busy && !transfer_blocked;
  wire start_load = cmd_accept && code == CMD_LOAD;
  wire start_store = cmd_accept && code == CMD_STORE;
  wire mask_write = request_lands && is_mask;
  wire timeout_write = request_lands && is_timeout;

  // Read views
  wire [41:0] repair_word = repair_value[42*pair_index+:42];
  wire [41:0] result_word = analysis_result[42*pair_index+:42];
  wire [19:0] status_word = analysis_status[20*word_index+:20];
  wire [31:0] repair_status = {
    20'd0,
    command_reg,
    2'b00,
    stored_reg,
    timed_out_reg,
    crc_error_reg,
    header_error_reg,
    loaded_reg,
    busy_reg
  };

  always @(*) begin
    rdata_next = 32'd0;
    if (request_reg && !request_write_reg && mapped) begin
      case (page)
        PAGE_REPAIR:
        rdata_next = request_addr_reg[2] ? {22'd0, repair_word[41:32]} : repair_word[31:0];
        PAGE_RESULT:
        rdata_next = request_addr_reg[2] ? {22'd0, result_word[41:32]} : result_word[31:0];
        PAGE_ANALYSIS: rdata_next = {12'd0, status_word};
        default: begin
          case (request_addr_reg)
            REG_MASK: rdata_next = {{(32 - REPAIRABLE) {1'b0}}, mask_reg};
            REG_STATUS: rdata_next = repair_status;
            REG_TIMEOUT: rdata_next = {8'd0, timeout_reg};
            REG_PENDING: rdata_next = {{(32 - REPAIRABLE) {1'b0}}, analysis_pending};
            REG_UNREP: rdata_next = {{(32 - REPAIRABLE) {1'b0}}, analysis_unrepairable};
            default: rdata_next = 32'd0;
          endcase
        end
      endcase
    end
  end

  always @(*) begin
    done_next  = request_reg;
    error_next = 1'b0;
    if (request_reg) begin
      if (!mapped || (request_write_reg && is_read_only)) begin
        error_next = 1'b1;
      end else if (cmd_write && !cmd_accept) begin
        error_next = 1'b1;
      end
    end
    apply_next = cmd_accept && code == CMD_APPLY;
    clear_next = cmd_accept && code == CMD_CLEAR;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg       <= 1'b0;
      request_write_reg <= 1'b0;
      request_addr_reg  <= 12'd0;
      request_wdata_reg <= 32'd0;
      done_reg          <= 1'b0;
      error_reg         <= 1'b0;
      rdata_reg         <= 32'd0;
      apply_reg         <= 1'b0;
      clear_reg         <= 1'b0;
    end else begin
      request_reg       <= s_reg_valid;
      request_write_reg <= s_reg_write;
      request_addr_reg  <= s_reg_addr;
      request_wdata_reg <= s_reg_wdata;
      done_reg          <= done_next;
      error_reg         <= error_next;
      rdata_reg         <= rdata_next;
      apply_reg         <= apply_next;
      clear_reg         <= clear_next;
    end
  end

  // Configuration
  always @(*) begin
    mask_next    = mask_reg;
    timeout_next = timeout_reg;
    if (mask_write) begin
      mask_next = request_wdata_reg[REPAIRABLE-1:0];
    end
    if (timeout_write) begin
      timeout_next = request_wdata_reg[23:0];
    end
  end

  // Handshake timing
  wire timer_expired = timer_reg > {1'b0, timeout_reg};
  wire last_bit = bit_reg == FRAME_LAST;
  wire [BIT_W-1:0] bit_after = bit_reg + 1'b1;

  // Outgoing frame bit f[bit_after] of a STORE
  reg store_bit;
  always @(*) begin
    if (bit_after < HEADER_END) begin
      store_bit = HEADER[bit_after[3:0]];
    end else if (bit_after < CRC_FIRST) begin
      store_bit = chain_so;
    end else begin
      store_bit = crc_reg[0];
    end
  end

  // Incoming frame bit f[receive_bit_reg] of a LOAD sits in sdi_reg
  wire receive_header = receive_reg && receive_bit_reg < HEADER_END;
  wire receive_body = receive_reg && receive_bit_reg < CRC_FIRST;
  wire receive_last = receive_reg && receive_bit_reg == FRAME_LAST;
  wire header_ok = header_reg == HEADER;
  wire crc_ok = {sdi_reg, crc_received_reg[15:1]} == crc_reg;

  // Transfer control
  always @(*) begin
    state_next        = state_reg;
    autoload_next     = 1'b0;
    busy_next         = busy_reg;
    store_next        = store_reg;
    req_next          = req_reg;
    shift_next        = shift_reg;
    sdo_next          = 1'b0;
    timer_next        = timer_reg + 1'b1;
    bit_next          = bit_reg;
    capture_next      = 1'b0;
    chain_shift_next  = 1'b0;
    stored_next       = stored_reg;
    timed_out_next    = timed_out_reg;
    command_next      = command_reg;
    header_error_next = header_error_reg;
    crc_error_next    = crc_error_reg;
    loaded_next       = loaded_reg;

    case (state_reg)
      STATE_IDLE: begin
        timer_next = {TIMER_W{1'b0}};
        // The strap is taken from reset, so fuse_req rises without waiting on ack
        if (autoload_reg) begin
          state_next   = STATE_REQUEST;
          busy_next    = 1'b1;
          store_next   = 1'b0;
          req_next     = 1'b1;
          command_next = CMD_LOAD;
        end else if (cmd_accept) begin
          command_next = code;
          if (start_load || start_store) begin
            state_next        = ack_reg ? STATE_WAIT_LOW : STATE_REQUEST;
            req_next          = !ack_reg;
            busy_next         = 1'b1;
            store_next        = start_store;
            capture_next      = start_store;
            stored_next       = 1'b0;
            timed_out_next    = 1'b0;
            header_error_next = 1'b0;
            crc_error_next    = 1'b0;
          end
        end
      end

      // An earlier transfer timed out with ack still high
      STATE_WAIT_LOW: begin
        if (!ack_reg) begin
          state_next = STATE_REQUEST;
          req_next   = 1'b1;
          timer_next = {TIMER_W{1'b0}};
        end else if (timer_expired) begin
          state_next     = STATE_IDLE;
          busy_next      = 1'b0;
          timed_out_next = 1'b1;
          loaded_next    = loaded_reg && store_reg;
        end
      end

      STATE_REQUEST: begin
        if (ack_reg) begin
          state_next = STATE_SHIFT;
          shift_next = 1'b1;
          bit_next   = {BIT_W{1'b0}};
          sdo_next   = store_reg && HEADER[0];
        end else if (timer_expired) begin
          state_next     = STATE_IDLE;
          busy_next      = 1'b0;
          req_next       = 1'b0;
          timed_out_next = 1'b1;
          loaded_next    = loaded_reg && store_reg;
        end
      end

      STATE_SHIFT: begin
        bit_next = bit_after;
        sdo_next = store_reg && !last_bit && store_bit;
        // The chain moves in the cycle its bit is taken for fuse_sdo, or in
        // the cycle after sdi_reg holds it
        chain_shift_next = store_reg ? (bit_after >= HEADER_END - 1'b1 && bit_after < CRC_FIRST - 1'b1)
            : (bit_reg >= HEADER_END && bit_reg < CRC_FIRST);
        if (last_bit) begin
          state_next = STATE_RELEASE;
          shift_next = 1'b0;
          req_next   = 1'b0;
          timer_next = {TIMER_W{1'b0}};
        end
      end

      STATE_RELEASE: begin
        if (!ack_reg) begin
          state_next  = STATE_IDLE;
          busy_next   = 1'b0;
          stored_next = stored_reg || store_reg;
        end else if (timer_expired) begin
          state_next     = STATE_IDLE;
          busy_next      = 1'b0;
          timed_out_next = 1'b1;
        end
      end

      default: begin
        state_next = STATE_IDLE;
        busy_next  = 1'b0;
        req_next   = 1'b0;
        shift_next = 1'b0;
      end
    endcase

    // LOAD checks on the last frame bit
    update_next = receive_last && header_ok && crc_ok;
    if (receive_last) begin
      loaded_next       = header_ok && crc_ok;
      header_error_next = !header_ok;
      crc_error_next    = !crc_ok;
    end
  end

  // Frame CRC and header
  always @(*) begin
    header_next       = header_reg;
    crc_next          = crc_reg;
    crc_received_next = crc_received_reg;
    if (state_reg == STATE_IDLE) begin
      crc_next = CRC_SEED;
    end else if (store_reg) begin
      if (state_reg == STATE_REQUEST && ack_reg) begin
        crc_next = crc_step(crc_reg, HEADER[0]);
      end else if (state_reg == STATE_SHIFT && !last_bit) begin
        crc_next = bit_after < CRC_FIRST ? crc_step(crc_reg, store_bit) : {1'b0, crc_reg[15:1]};
      end
    end else if (receive_body) begin
      crc_next = crc_step(crc_reg, sdi_reg);
    end
    if (receive_header) begin
      header_next = {sdi_reg, header_reg[15:1]};
    end
    if (receive_reg && !receive_body) begin
      crc_received_next = {sdi_reg, crc_received_reg[15:1]};
    end
  end

  always @(posedge clk) begin
    if (!por_rst_n) begin
      state_reg        <= STATE_IDLE;
      autoload_reg     <= fuse_autoload;
      busy_reg         <= fuse_autoload;
      store_reg        <= 1'b0;
      req_reg          <= 1'b0;
      shift_reg        <= 1'b0;
      sdo_reg          <= 1'b0;
      ack_reg          <= 1'b0;
      sdi_reg          <= 1'b0;
      timer_reg        <= {TIMER_W{1'b0}};
      bit_reg          <= {BIT_W{1'b0}};
      receive_reg      <= 1'b0;
      receive_bit_reg  <= {BIT_W{1'b0}};
      header_reg       <= 16'd0;
      crc_reg          <= CRC_SEED;
      crc_received_reg <= 16'd0;
      capture_reg      <= 1'b0;
      chain_shift_reg  <= 1'b0;
      update_reg       <= 1'b0;
      loaded_reg       <= 1'b0;
      header_error_reg <= 1'b0;
      crc_error_reg    <= 1'b0;
      timed_out_reg    <= 1'b0;
      stored_reg       <= 1'b0;
      command_reg      <= 4'd0;
      mask_reg         <= {REPAIRABLE{1'b1}};
      timeout_reg      <= 24'hFF_FFFF;
    end else begin
      state_reg        <= state_next;
      autoload_reg     <= autoload_next;
      busy_reg         <= busy_next;
      store_reg        <= store_next;
      req_reg          <= req_next;
      shift_reg        <= shift_next;
      sdo_reg          <= sdo_next;
      ack_reg          <= fuse_ack;
      sdi_reg          <= fuse_sdi;
      timer_reg        <= timer_next;
      bit_reg          <= bit_next;
      receive_reg      <= shift_reg && !store_reg;
      receive_bit_reg  <= bit_reg;
      header_reg       <= header_next;
      crc_reg          <= crc_next;
      crc_received_reg <= crc_received_next;
      capture_reg      <= capture_next;
      chain_shift_reg  <= chain_shift_next;
      update_reg       <= update_next;
      loaded_reg       <= loaded_next;
      header_error_reg <= header_error_next;
      crc_error_reg    <= crc_error_next;
      timed_out_reg    <= timed_out_next;
      stored_reg       <= stored_next;
      command_reg      <= command_next;
      mask_reg         <= mask_next;
      timeout_reg      <= timeout_next;
    end
  end

  assign s_reg_done    = done_reg;
  assign s_reg_error   = error_reg;
  assign s_reg_rdata   = rdata_reg;
  assign repair_busy   = busy_reg;
  assign repair_loaded = loaded_reg;
  assign repair_mask   = mask_reg;
  assign repair_apply  = apply_reg;
  assign repair_clear  = clear_reg;
  assign chain_capture = capture_reg;
  assign chain_shift   = chain_shift_reg;
  assign chain_update  = update_reg;
  assign chain_si      = sdi_reg;
  assign fuse_req      = req_reg;
  assign fuse_write    = store_reg;
  assign fuse_shift    = shift_reg;
  assign fuse_sdo      = sdo_reg;

endmodule
