// March syndrome table of one sequencer. A failing read is registered in its
// push cycle and settled in the next one: we compare its key with all eight
// entries and either set its read bit in the matching entry or allocate the
// lowest free one. Compare and update share one cycle, so a read of the same
// word in the following cycle always finds the entry the first one made.
module cmb_diag_syndrome (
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
    input run_clear,
    input program_long,

    input present_valid,
    input [4:0] present_collar,
    input [15:0] present_address,
    input [7:0] present_index,

    output syn_overflow
);

  localparam integer ENTRIES = 8;
  localparam integer KEY_W = 21;
  localparam integer SYNDROME_W = 64;
  localparam integer COUNT_W = 32;

  localparam [3:0] SYN_PAGE = 4'hA;
  localparam [5:0] SYN_STATUS = 6'h20;
  localparam [5:0] SYN_OVERFLOW = 6'h21;
  localparam [5:0] SYN_OUTSIDE = 6'h22;
  localparam [5:0] SYN_RANGE = 6'h23;
  localparam [1:0] WORD_LOW = 2'd0;
  localparam [1:0] WORD_HIGH = 2'd1;
  localparam [1:0] WORD_KEY = 2'd2;
  localparam [31:0] RANGE_RESET = 32'hFFFF_0000;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // Table
  reg [ENTRIES-1:0] entry_valid_reg;
  reg [ENTRIES*KEY_W-1:0] entry_key_reg;
  reg [ENTRIES*SYNDROME_W-1:0] entry_bits_reg;

  // Counts and flags
  reg [31:0] range_reg;
  reg [COUNT_W-1:0] overflow_count_reg;
  reg [COUNT_W-1:0] outside_count_reg;
  reg overflow_reg;
  reg long_program_reg;
  reg late_fail_reg;

  // Presentation stage
  reg present_valid_reg;
  reg [4:0] present_collar_reg;
  reg [15:0] present_address_reg;
  reg [7:0] present_index_reg;
  reg clear_reg;
  reg clear_long_reg;

  // Register port
  reg read_pending_reg;
  reg answer_pending_reg;
  reg answer_error_reg;
  reg [5:0] read_offset_reg;
  reg done_reg;
  reg error_reg;
  reg [31:0] rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      present_valid_reg <= 1'b0;
      clear_reg <= 1'b0;
      clear_long_reg <= 1'b0;
    end else begin
      present_valid_reg <= present_valid;
      clear_reg <= run_clear;
      clear_long_reg <= program_long;
    end
  end

  // Payload only, qualified by present_valid_reg
  always @(posedge clk) begin
    present_collar_reg  <= present_collar;
    present_address_reg <= present_address;
    present_index_reg   <= present_index;
  end

  // Lookup
  wire [KEY_W-1:0] present_key = {present_collar_reg, present_address_reg};
  wire [15:0] range_low = range_reg[15:0];
  wire [15:0] range_high = range_reg[31:16];
  wire in_range = present_address_reg >= range_low && present_address_reg <= range_high;
  wire indexed = present_index_reg[7:6] == 2'b00;
  wire [SYNDROME_W-1:0] read_bit = {{SYNDROME_W - 1{1'b0}}, 1'b1} << present_index_reg[5:0];

  reg [ENTRIES-1:0] match;
  integer entry;

  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      match[entry] = entry_valid_reg[entry] && entry_key_reg[entry*KEY_W+:KEY_W] == present_key;
    end
  end

  // Lowest free entry, one-hot, from the valid bits alone
  wire [ENTRIES-1:0] first_free = ~entry_valid_reg & (entry_valid_reg + 1'b1);
  wire table_full = &entry_valid_reg;

  // Outcome
  wire lookup = present_valid_reg && indexed;
  wire admitted = lookup && in_range;
  wire hit = |match;
  wire [ENTRIES-1:0] set_bit = admitted ? match : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] allocate = admitted && !hit ? first_free : {ENTRIES{1'b0}};
  wire overflow_event = admitted && !hit && table_full;
  wire outside_event = lookup && !in_range;
  wire late_event = present_valid_reg && !indexed;

  // Entries
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      entry_valid_reg <= {ENTRIES{1'b0}};
    end else begin
      entry_valid_reg <= entry_valid_reg | allocate;
    end
  end

  // Keys and syndromes are read only through their valid bit, so they keep no
  // reset and are overwritten whole on allocation
  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (allocate[entry]) begin
        entry_key_reg[entry*KEY_W+:KEY_W] <= present_key;
        entry_bits_reg[entry*SYNDROME_W+:SYNDROME_W] <= read_bit;
      end else if (set_bit[entry]) begin
        entry_bits_reg[entry*SYNDROME_W+:SYNDROME_W] <=
            entry_bits_reg[entry*SYNDROME_W+:SYNDROME_W] | read_bit;
      end
    end
  end

  // Counts and flags
  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_count_reg <= {COUNT_W{1'b0}};
      outside_count_reg <= {COUNT_W{1'b0}};
      overflow_reg <= 1'b0;
      long_program_reg <= 1'b0;
      late_fail_reg <= 1'b0;
    end else if (clear_reg) begin
      overflow_count_reg <= {COUNT_W{1'b0}};
      outside_count_reg <= {COUNT_W{1'b0}};
      overflow_reg <= 1'b0;
      long_program_reg <= clear_long_reg;
      late_fail_reg <= 1'b0;
    end else begin
      if (overflow_event) begin
        overflow_reg <= 1'b1;
        if (overflow_count_reg != COUNT_MAX) begin
          overflow_count_reg <= overflow_count_reg + 1'b1;
        end
      end
      if (outside_event && outside_count_reg != COUNT_MAX) begin
        outside_count_reg <= outside_count_reg + 1'b1;
      end
      if (late_event) begin
        late_fail_reg <= 1'b1;
      end
    end
  end

  // Request decode
  wire [7:0] offset = s_reg_addr[7:0];
  wire aligned = offset[1:0] == 2'b00;
  wire in_page = s_reg_addr[11:8] == SYN_PAGE;
  wire in_table = !offset[7];
  wire in_status = offset[7:4] == 4'h8;
  wire mapped = in_page && aligned && (in_table || in_status);
  wire range_selected = in_status && offset[3:2] == SYN_RANGE[1:0];
  wire write_ok = mapped && range_selected && !cfg_locked;
  wire request_error = !mapped || (s_reg_write && !write_ok);
  wire range_write = s_reg_valid && s_reg_write && write_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      range_reg <= RANGE_RESET;
    end else if (range_write) begin
      range_reg <= s_reg_wdata;
    end
  end

  // Read data is picked in the cycle after the request, so a read issued in
  // the cycle after a push already sees that push's entry
  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
      answer_pending_reg <= 1'b0;
      answer_error_reg <= 1'b0;
      read_offset_reg <= 6'd0;
    end else begin
      read_pending_reg <= s_reg_valid && !s_reg_write && !request_error;
      answer_pending_reg <= s_reg_valid;
      answer_error_reg <= s_reg_valid && request_error;
      read_offset_reg <= offset[7:2];
    end
  end

  // Read mux
  wire [2:0] read_entry = read_offset_reg[4:2];
  wire [1:0] read_word = read_offset_reg[1:0];
  wire read_valid = entry_valid_reg[read_entry];
  wire [SYNDROME_W-1:0] read_bits = entry_bits_reg[read_entry*SYNDROME_W+:SYNDROME_W];
  wire [KEY_W-1:0] read_key = entry_key_reg[read_entry*KEY_W+:KEY_W];

  reg [3:0] valid_count;

  always @* begin
    valid_count = 4'd0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      valid_count = valid_count + {3'd0, entry_valid_reg[entry]};
    end
  end

  wire [31:0] status_word = {
    21'd0, late_fail_reg, long_program_reg, overflow_reg, 4'd0, valid_count
  };

  reg [31:0] read_value;

  always @* begin
    read_value = 32'd0;
    if (read_offset_reg[5]) begin
      case (read_offset_reg)
        SYN_STATUS: read_value = status_word;
        SYN_OVERFLOW: read_value = overflow_count_reg;
        SYN_OUTSIDE: read_value = outside_count_reg;
        SYN_RANGE: read_value = range_reg;
        default: read_value = 32'd0;
      endcase
    end else if (read_valid) begin
      case (read_word)
        WORD_LOW:  read_value = read_bits[31:0];
        WORD_HIGH: read_value = read_bits[63:32];
        WORD_KEY:  read_value = {1'b1, 10'd0, read_key};
        default:   read_value = 32'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg  <= 1'b0;
      error_reg <= 1'b0;
      rdata_reg <= 32'd0;
    end else begin
      done_reg  <= answer_pending_reg;
      error_reg <= answer_error_reg;
      rdata_reg <= read_pending_reg ? read_value : 32'd0;
    end
  end

  assign s_reg_done  = done_reg;
  assign s_reg_error = error_reg;
  assign s_reg_rdata = rdata_reg;

  assign syn_overflow = overflow_reg;

endmodule
