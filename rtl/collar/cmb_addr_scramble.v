// Physical bank, row and column to logical address for one memory type
module cmb_addr_scramble (
    bank,
    row,
    col,
    addr
);

  parameter integer MEM_TYPE = 0;

  `include "cmb_memory_map.vh"

  localparam integer ADDR_W = cmb_type_addr_bits(MEM_TYPE);
  localparam integer MIRROR_COND = cmb_scr_mirror_cond(MEM_TYPE);
  localparam integer MIRROR_MASK = cmb_scr_mirror_mask(MEM_TYPE);

  // Coordinates arrive at the test bus widths and each type reads only its
  // own low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  input [CMB_BANK_W-1:0] bank;
  input [CMB_ROW_W-1:0] row;
  input [CMB_COL_W-1:0] col;
  /* verilator lint_on UNUSEDSIGNAL */
  output [ADDR_W-1:0] addr;

  // Row mirroring
  wire [CMB_ROW_W-1:0] row_mirrored;

  genvar row_bit;
  generate
    if (MIRROR_COND == CMB_SRC_NONE) begin : g_no_mirror
      assign row_mirrored = row;
    end else begin : g_mirror
      wire mirror;

      if (MIRROR_COND / 16 == CMB_SRC_BANK) begin : g_bank_cond
        assign mirror = bank[MIRROR_COND%16];
      end else begin : g_row_cond
        assign mirror = row[MIRROR_COND%16];
      end

      for (row_bit = 0; row_bit < CMB_ROW_W; row_bit = row_bit + 1) begin : g_row
        if ((MIRROR_MASK >> row_bit) % 2 == 1) begin : g_flip
          assign row_mirrored[row_bit] = row[row_bit] ^ mirror;
        end else begin : g_keep
          assign row_mirrored[row_bit] = row[row_bit];
        end
      end
    end
  endgenerate

  // Address permutation
  genvar addr_bit;
  generate
    for (addr_bit = 0; addr_bit < ADDR_W; addr_bit = addr_bit + 1) begin : g_addr
      localparam integer SOURCE = cmb_scr_src(MEM_TYPE, addr_bit);
      localparam integer FIELD = SOURCE / 16;
      localparam integer INDEX = SOURCE % 16;
      if (FIELD == CMB_SRC_BANK) begin : g_bank
        assign addr[addr_bit] = bank[INDEX];
      end else if (FIELD == CMB_SRC_ROW) begin : g_row
        assign addr[addr_bit] = row_mirrored[INDEX];
      end else begin : g_col
        assign addr[addr_bit] = col[INDEX];
      end
    end
  endgenerate

endmodule
