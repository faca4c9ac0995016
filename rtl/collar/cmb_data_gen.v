// Test data of one word from the physical row and each bit's bit line
module cmb_data_gen (
    row,
    col,
    background,
    polarity,
    user_bg_a,
    user_bg_b,
    data
);

  parameter integer MEM_TYPE = 0;
  parameter integer WIDTH = 144;

  `include "cmb_memory_map.vh"

  localparam integer DATA_W = cmb_type_width(MEM_TYPE);
  localparam integer COL_BITS = cmb_type_col_bits(MEM_TYPE);
  localparam integer ILV_MIRROR = cmb_scr_ilv_mirror(MEM_TYPE);
  localparam integer ILV_PAIRED = cmb_scr_ilv_paired(MEM_TYPE);
  localparam integer PAIR_BITS = 32;
  localparam integer INV_KIND = cmb_scr_inv_kind(MEM_TYPE);
  localparam integer INV_BIT = cmb_scr_inv_bit(MEM_TYPE);

  localparam [2:0] BG_SOLID = 3'd0;
  localparam [2:0] BG_CHECKER = 3'd1;
  localparam [2:0] BG_ROW_STRIPE = 3'd2;
  localparam [2:0] BG_COL_STRIPE = 3'd3;
  localparam [2:0] BG_USER_A = 3'd4;
  localparam [2:0] BG_USER_B = 3'd5;

  // Only the row bits that select a pattern or an inversion are read, and
  // user backgrounds are as wide as the group's widest word.
  /* verilator lint_off UNUSEDSIGNAL */
  input [CMB_ROW_W-1:0] row;
  input [WIDTH-1:0] user_bg_a;
  input [WIDTH-1:0] user_bg_b;
  input [CMB_COL_W-1:0] col;
  /* verilator lint_on UNUSEDSIGNAL */
  input [2:0] background;
  input polarity;
  output [DATA_W-1:0] data;

  // Low bit-line bits of every data bit
  // pcol is data_bit * mux + column, so its bits below COL_BITS are the
  // column select (complemented on mirrored odd bits) and the rest are
  // constants of the bit index. Each is the column bit, replicated and
  // XORed with a constant mask, or a constant. The paired interleave has no
  // column mux and puts bit k and bit 32 + k on bit lines 2k and 2k + 1.
  function integer pcol_of;
    input integer data_bit;
    begin
      if (ILV_PAIRED != 0 && data_bit < 2 * PAIR_BITS) begin
        pcol_of = 2 * (data_bit % PAIR_BITS) + data_bit / PAIR_BITS;
      end else begin
        pcol_of = data_bit << COL_BITS;
      end
    end
  endfunction

  function [DATA_W-1:0] bit_mask;
    input integer kind;
    integer data_bit;
    begin
      for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin
        case (kind)
          0:       bit_mask[data_bit] = ILV_MIRROR != 0 && data_bit % 2 == 1;
          1:       bit_mask[data_bit] = pcol_of(data_bit) % 2 == 1;
          default: bit_mask[data_bit] = (pcol_of(data_bit) >> 1) % 2 == 1;
        endcase
      end
    end
  endfunction

  localparam [DATA_W-1:0] FLIP = bit_mask(0);
  localparam [DATA_W-1:0] PCOL0_CONST = bit_mask(1);
  localparam [DATA_W-1:0] PCOL1_CONST = bit_mask(2);

  wire [DATA_W-1:0] pcol0;
  wire [DATA_W-1:0] inverted;

  generate
    if (COL_BITS >= 1) begin : g_pcol0_col
      assign pcol0 = {DATA_W{col[0]}} ^ FLIP;
    end else begin : g_pcol0_const
      assign pcol0 = PCOL0_CONST;
    end

    if (INV_KIND == CMB_INV_ROW) begin : g_inv_row
      assign inverted = {DATA_W{row[INV_BIT]}};
    end else if (INV_KIND == CMB_INV_PCOL && INV_BIT == 0) begin : g_inv_pcol0
      assign inverted = pcol0;
    end else if (INV_KIND == CMB_INV_PCOL && COL_BITS >= 2) begin : g_inv_pcol1_col
      assign inverted = {DATA_W{col[1]}} ^ FLIP;
    end else if (INV_KIND == CMB_INV_PCOL) begin : g_inv_pcol1_const
      assign inverted = PCOL1_CONST;
    end else begin : g_inv_none
      assign inverted = {DATA_W{1'b0}};
    end
  endgenerate

  // Background pattern
  reg [DATA_W-1:0] pattern;

  always @(*) begin
    case (background)
      BG_SOLID:      pattern = {DATA_W{1'b0}};
      BG_CHECKER:    pattern = {DATA_W{row[0]}} ^ pcol0;
      BG_ROW_STRIPE: pattern = {DATA_W{row[0]}};
      BG_COL_STRIPE: pattern = pcol0;
      BG_USER_A:     pattern = user_bg_a[DATA_W-1:0];
      BG_USER_B:     pattern = user_bg_b[DATA_W-1:0];
      default:       pattern = {DATA_W{1'b0}};
    endcase
  end

  assign data = pattern ^ {DATA_W{polarity}} ^ inverted;

endmodule
