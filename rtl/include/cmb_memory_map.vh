// Memory inventory: types, instances, scrambling and packed-bus offsets
//
// Included inside a module body, so it carries no include guard. Every
// function is a constant function of its arguments. Each module uses only a
// part of the table, so unused-parameter warnings are off inside it.

/* verilator lint_off UNUSEDPARAM */

localparam integer CMB_INSTANCES = 66;
localparam integer CMB_GROUPS = 4;
localparam integer CMB_COLLARS = 16;
localparam integer CMB_COLLARS_MAX = 18;
localparam integer CMB_COLLAR_W = 5;
localparam integer CMB_TYPES = 8;
localparam integer CMB_REPAIRABLE = 24;
localparam integer CMB_FLASH_BANKS = 2;
localparam integer CMB_TCAMS = 2;
localparam integer CMB_WEIGHTS = CMB_INSTANCES + CMB_FLASH_BANKS;

localparam integer CMB_TYPE_A = 0;
localparam integer CMB_TYPE_B = 1;
localparam integer CMB_TYPE_C = 2;
localparam integer CMB_TYPE_D = 3;
localparam integer CMB_TYPE_E = 4;
localparam integer CMB_TYPE_F = 5;
localparam integer CMB_TYPE_G = 6;
localparam integer CMB_TYPE_H = 7;

// Group 2 holds the two TCAMs above its 16 SRAMs
localparam integer CMB_TCAM_GROUP = 2;
localparam integer CMB_SRAMS = CMB_GROUPS * CMB_COLLARS;

// Test bus coordinate widths, the widest shape of any type
localparam integer CMB_BANK_W = 2;
localparam integer CMB_ROW_W = 10;
localparam integer CMB_COL_W = 3;
localparam integer CMB_WORD_W = 144;
localparam integer CMB_LADDR_W = 16;
localparam integer CMB_REPAIR_W = 42;
localparam integer CMB_KEY_W = 32;
localparam integer CMB_INDEX_W = 8;

// Scrambling source fields
localparam integer CMB_SRC_COL = 0;
localparam integer CMB_SRC_ROW = 1;
localparam integer CMB_SRC_BANK = 2;
localparam integer CMB_SRC_NONE = -1;

// Inverted-storage kinds
localparam integer CMB_INV_NONE = 0;
localparam integer CMB_INV_ROW = 1;
localparam integer CMB_INV_PCOL = 2;

// Collars of a group
function integer cmb_group_collars;
  input integer group;
  begin
    cmb_group_collars = (group == CMB_TCAM_GROUP) ? CMB_COLLARS_MAX : CMB_COLLARS;
  end
endfunction

// Bus position to group, collar and weight number. Positions 0 to 63 are the
// SRAMs, 64 and 65 the TCAMs, whose weight numbers 66 and 67 follow the flash
// banks.
function integer cmb_inst_group;
  input integer inst;
  begin
    cmb_inst_group = (inst < CMB_SRAMS) ? inst / CMB_COLLARS : CMB_TCAM_GROUP;
  end
endfunction

function integer cmb_inst_collar;
  input integer inst;
  begin
    cmb_inst_collar = (inst < CMB_SRAMS) ? inst % CMB_COLLARS : CMB_COLLARS + inst - CMB_SRAMS;
  end
endfunction

function integer cmb_inst_position;
  input integer group;
  input integer collar;
  begin
    cmb_inst_position = (collar < CMB_COLLARS) ? group * CMB_COLLARS + collar
        : CMB_SRAMS + collar - CMB_COLLARS;
  end
endfunction

function integer cmb_inst_weight;
  input integer inst;
  begin
    cmb_inst_weight = (inst < CMB_SRAMS) ? inst : inst + CMB_FLASH_BANKS;
  end
endfunction

function integer cmb_collar_type;
  input integer group;
  input integer collar;
  begin
    case (group)
      0, 1:    cmb_collar_type = (collar < 4) ? CMB_TYPE_A : (collar < 8) ? CMB_TYPE_B : CMB_TYPE_C;
      2:       cmb_collar_type = (collar < 8) ? CMB_TYPE_D : (collar < 16) ? CMB_TYPE_E : CMB_TYPE_H;
      default: cmb_collar_type = (collar < 4) ? CMB_TYPE_F : (collar < 8) ? CMB_TYPE_E : CMB_TYPE_G;
    endcase
  end
endfunction

// Memory type of every collar of a group, three bits a collar, 0 above the
// group's own collars
function [CMB_COLLARS_MAX*3-1:0] cmb_collar_type_table;
  input integer group;
  integer slot;
  // verilator lint_off UNUSEDSIGNAL
  // Type numbers fit in three bits
  integer mem_type;
  // verilator lint_on UNUSEDSIGNAL
  begin
    cmb_collar_type_table = {CMB_COLLARS_MAX * 3{1'b0}};
    for (slot = 0; slot < cmb_group_collars(group); slot = slot + 1) begin
      mem_type = cmb_collar_type(group, slot);
      cmb_collar_type_table[slot*3+:3] = mem_type[2:0];
    end
  end
endfunction

function integer cmb_inst_type;
  input integer inst;
  begin
    cmb_inst_type = cmb_collar_type(cmb_inst_group(inst), cmb_inst_collar(inst));
  end
endfunction

// Type shapes
function integer cmb_type_bank_bits;
  input integer mem_type;
  begin
    case (mem_type)
      CMB_TYPE_A: cmb_type_bank_bits = 2;
      CMB_TYPE_D: cmb_type_bank_bits = 1;
      default:    cmb_type_bank_bits = 0;
    endcase
  end
endfunction

function integer cmb_type_row_bits;
  input integer mem_type;
  begin
    case (mem_type)
      CMB_TYPE_A: cmb_type_row_bits = 9;
      CMB_TYPE_B: cmb_type_row_bits = 10;
      CMB_TYPE_C: cmb_type_row_bits = 9;
      CMB_TYPE_D: cmb_type_row_bits = 10;
      CMB_TYPE_E: cmb_type_row_bits = 8;
      CMB_TYPE_F: cmb_type_row_bits = 9;
      CMB_TYPE_H: cmb_type_row_bits = 8;
      default:    cmb_type_row_bits = 8;
    endcase
  end
endfunction

function integer cmb_type_col_bits;
  input integer mem_type;
  begin
    case (mem_type)
      CMB_TYPE_A: cmb_type_col_bits = 3;
      CMB_TYPE_B: cmb_type_col_bits = 2;
      CMB_TYPE_C: cmb_type_col_bits = 0;
      CMB_TYPE_D: cmb_type_col_bits = 2;
      CMB_TYPE_E: cmb_type_col_bits = 3;
      CMB_TYPE_F: cmb_type_col_bits = 1;
      CMB_TYPE_H: cmb_type_col_bits = 0;
      default:    cmb_type_col_bits = 1;
    endcase
  end
endfunction

function integer cmb_type_addr_bits;
  input integer mem_type;
  begin
    cmb_type_addr_bits = cmb_type_bank_bits(mem_type) + cmb_type_row_bits(mem_type)
        + cmb_type_col_bits(mem_type);
  end
endfunction

function integer cmb_type_width;
  input integer mem_type;
  begin
    case (mem_type)
      CMB_TYPE_A: cmb_type_width = 144;
      CMB_TYPE_B: cmb_type_width = 72;
      CMB_TYPE_C: cmb_type_width = 32;
      CMB_TYPE_D: cmb_type_width = 72;
      CMB_TYPE_E: cmb_type_width = 64;
      CMB_TYPE_F: cmb_type_width = 128;
      CMB_TYPE_H: cmb_type_width = 65;
      default:    cmb_type_width = 32;
    endcase
  end
endfunction

function integer cmb_type_two_port;
  input integer mem_type;
  begin
    cmb_type_two_port = (mem_type == CMB_TYPE_C || mem_type == CMB_TYPE_F) ? 1 : 0;
  end
endfunction

function integer cmb_type_bit_mask;
  input integer mem_type;
  begin
    cmb_type_bit_mask = (mem_type == CMB_TYPE_C || mem_type == CMB_TYPE_F
        || mem_type == CMB_TYPE_H) ? 0 : 1;
  end
endfunction

// Types with a search port
function integer cmb_type_search;
  input integer mem_type;
  begin
    cmb_type_search = (mem_type == CMB_TYPE_H) ? 1 : 0;
  end
endfunction

function integer cmb_type_repairable;
  input integer mem_type;
  begin
    cmb_type_repairable = (mem_type == CMB_TYPE_A || mem_type == CMB_TYPE_B
        || mem_type == CMB_TYPE_D) ? 1 : 0;
  end
endfunction

// Types that store (72,64) codewords, and their 72-bit slices
function integer cmb_type_ecc;
  input integer mem_type;
  begin
    cmb_type_ecc = (mem_type == CMB_TYPE_A || mem_type == CMB_TYPE_B
        || mem_type == CMB_TYPE_D) ? 1 : 0;
  end
endfunction

function integer cmb_type_ecc_slices;
  input integer mem_type;
  begin
    case (mem_type)
      CMB_TYPE_A: cmb_type_ecc_slices = 2;
      CMB_TYPE_B: cmb_type_ecc_slices = 1;
      CMB_TYPE_D: cmb_type_ecc_slices = 1;
      default:    cmb_type_ecc_slices = 0;
    endcase
  end
endfunction

function integer cmb_type_in_stages;
  input integer mem_type;
  begin
    case (mem_type)
      CMB_TYPE_A: cmb_type_in_stages = 2;
      CMB_TYPE_B: cmb_type_in_stages = 1;
      CMB_TYPE_D: cmb_type_in_stages = 1;
      CMB_TYPE_F: cmb_type_in_stages = 3;
      CMB_TYPE_H: cmb_type_in_stages = 1;
      default:    cmb_type_in_stages = 0;
    endcase
  end
endfunction

function integer cmb_type_out_stages;
  input integer mem_type;
  begin
    case (mem_type)
      CMB_TYPE_A: cmb_type_out_stages = 1;
      CMB_TYPE_B: cmb_type_out_stages = 1;
      CMB_TYPE_E: cmb_type_out_stages = 1;
      CMB_TYPE_F: cmb_type_out_stages = 2;
      CMB_TYPE_H: cmb_type_out_stages = 1;
      default:    cmb_type_out_stages = 0;
    endcase
  end
endfunction

// Physical bit lines of one row: width times column mux
function integer cmb_type_pcol_bits;
  input integer mem_type;
  begin
    case (mem_type)
      CMB_TYPE_A: cmb_type_pcol_bits = 11;
      CMB_TYPE_B: cmb_type_pcol_bits = 9;
      CMB_TYPE_C: cmb_type_pcol_bits = 5;
      CMB_TYPE_D: cmb_type_pcol_bits = 9;
      CMB_TYPE_E: cmb_type_pcol_bits = 9;
      CMB_TYPE_F: cmb_type_pcol_bits = 8;
      CMB_TYPE_H: cmb_type_pcol_bits = 7;
      default:    cmb_type_pcol_bits = 6;
    endcase
  end
endfunction

// Widest word and type set of a group
function integer cmb_group_width;
  input integer group;
  begin
    case (group)
      0, 1:    cmb_group_width = 144;
      2:       cmb_group_width = 72;
      default: cmb_group_width = 128;
    endcase
  end
endfunction

function integer cmb_group_has_type;
  input integer group;
  input integer mem_type;
  integer collar;
  begin
    cmb_group_has_type = 0;
    for (collar = 0; collar < cmb_group_collars(group); collar = collar + 1) begin
      if (cmb_collar_type(group, collar) == mem_type) cmb_group_has_type = 1;
    end
  end
endfunction

// Largest issue-to-compare latency among the group's types
function integer cmb_group_max_latency;
  input integer group;
  integer collar;
  integer stages;
  begin
    cmb_group_max_latency = 0;
    for (collar = 0; collar < cmb_group_collars(group); collar = collar + 1) begin
      stages = cmb_type_in_stages(cmb_collar_type(group, collar))
          + cmb_type_out_stages(cmb_collar_type(group, collar));
      if (stages > cmb_group_max_latency) cmb_group_max_latency = stages;
    end
  end
endfunction

// Scrambling: source of logical address bit k, coded as field * 16 + bit
function integer cmb_scr_src;
  input integer mem_type;
  input integer k;
  begin
    cmb_scr_src = CMB_SRC_NONE;
    case (mem_type)
      CMB_TYPE_A: begin
        case (k)
          0:       cmb_scr_src = CMB_SRC_COL * 16 + 0;
          1:       cmb_scr_src = CMB_SRC_COL * 16 + 1;
          2:       cmb_scr_src = CMB_SRC_BANK * 16 + 0;
          3:       cmb_scr_src = CMB_SRC_COL * 16 + 2;
          4:       cmb_scr_src = CMB_SRC_ROW * 16 + 1;
          5:       cmb_scr_src = CMB_SRC_ROW * 16 + 0;
          13:      cmb_scr_src = CMB_SRC_BANK * 16 + 1;
          default: if (k >= 6 && k <= 12) cmb_scr_src = CMB_SRC_ROW * 16 + (k - 4);
        endcase
      end
      CMB_TYPE_B: begin
        if (k < 2) cmb_scr_src = CMB_SRC_COL * 16 + k;
        else if (k < 12) cmb_scr_src = CMB_SRC_ROW * 16 + (k - 2);
      end
      CMB_TYPE_C: begin
        if (k < 9) cmb_scr_src = CMB_SRC_ROW * 16 + k;
      end
      CMB_TYPE_D: begin
        if (k < 2) cmb_scr_src = CMB_SRC_COL * 16 + k;
        else if (k < 12) cmb_scr_src = CMB_SRC_ROW * 16 + (k - 2);
        else if (k == 12) cmb_scr_src = CMB_SRC_BANK * 16 + 0;
      end
      CMB_TYPE_E: begin
        case (k)
          0:       cmb_scr_src = CMB_SRC_COL * 16 + 2;
          1:       cmb_scr_src = CMB_SRC_COL * 16 + 0;
          2:       cmb_scr_src = CMB_SRC_COL * 16 + 1;
          default: if (k >= 3 && k < 11) cmb_scr_src = CMB_SRC_ROW * 16 + (k - 3);
        endcase
      end
      CMB_TYPE_F: begin
        if (k == 0) cmb_scr_src = CMB_SRC_COL * 16 + 0;
        else if (k < 10) cmb_scr_src = CMB_SRC_ROW * 16 + (k - 1);
      end
      CMB_TYPE_H: begin
        if (k < 8) cmb_scr_src = CMB_SRC_ROW * 16 + k;
      end
      default: begin
        if (k < 8) cmb_scr_src = CMB_SRC_ROW * 16 + k;
        else if (k == 8) cmb_scr_src = CMB_SRC_COL * 16 + 0;
      end
    endcase
  end
endfunction

// Row mirroring: condition bit (field * 16 + bit, or none) and row mask
function integer cmb_scr_mirror_cond;
  input integer mem_type;
  begin
    case (mem_type)
      CMB_TYPE_A: cmb_scr_mirror_cond = CMB_SRC_BANK * 16 + 0;
      CMB_TYPE_B: cmb_scr_mirror_cond = CMB_SRC_ROW * 16 + 9;
      CMB_TYPE_D: cmb_scr_mirror_cond = CMB_SRC_BANK * 16 + 0;
      CMB_TYPE_E: cmb_scr_mirror_cond = CMB_SRC_ROW * 16 + 7;
      default:    cmb_scr_mirror_cond = CMB_SRC_NONE;
    endcase
  end
endfunction

function integer cmb_scr_mirror_mask;
  input integer mem_type;
  begin
    case (mem_type)
      CMB_TYPE_A: cmb_scr_mirror_mask = 'h1FF;
      CMB_TYPE_B: cmb_scr_mirror_mask = 'h1FF;
      CMB_TYPE_D: cmb_scr_mirror_mask = 'h3FF;
      CMB_TYPE_E: cmb_scr_mirror_mask = 'h7F;
      default:    cmb_scr_mirror_mask = 0;
    endcase
  end
endfunction

// Mirrored interleave: odd data bits take column mux - 1 - c
function integer cmb_scr_ilv_mirror;
  input integer mem_type;
  begin
    cmb_scr_ilv_mirror = (mem_type == CMB_TYPE_A || mem_type == CMB_TYPE_D
        || mem_type == CMB_TYPE_F) ? 1 : 0;
  end
endfunction

// Paired interleave: value bit k on bit line 2k, care bit k on 2k + 1, valid
// on the last bit line
function integer cmb_scr_ilv_paired;
  input integer mem_type;
  begin
    cmb_scr_ilv_paired = (mem_type == CMB_TYPE_H) ? 1 : 0;
  end
endfunction

// Inverted storage: kind and the physical row or bit-line bit
function integer cmb_scr_inv_kind;
  input integer mem_type;
  begin
    case (mem_type)
      CMB_TYPE_A: cmb_scr_inv_kind = CMB_INV_PCOL;
      CMB_TYPE_B: cmb_scr_inv_kind = CMB_INV_ROW;
      CMB_TYPE_D: cmb_scr_inv_kind = CMB_INV_PCOL;
      CMB_TYPE_E: cmb_scr_inv_kind = CMB_INV_ROW;
      CMB_TYPE_F: cmb_scr_inv_kind = CMB_INV_PCOL;
      default:    cmb_scr_inv_kind = CMB_INV_NONE;
    endcase
  end
endfunction

function integer cmb_scr_inv_bit;
  input integer mem_type;
  begin
    case (mem_type)
      CMB_TYPE_A: cmb_scr_inv_bit = 1;
      CMB_TYPE_E: cmb_scr_inv_bit = 1;
      default:    cmb_scr_inv_bit = 0;
    endcase
  end
endfunction

// Packed top-level buses: offsets and totals
function integer cmb_addr_offset;
  input integer inst;
  integer index;
  begin
    cmb_addr_offset = 0;
    for (index = 0; index < inst; index = index + 1)
      cmb_addr_offset = cmb_addr_offset + cmb_type_addr_bits(cmb_inst_type(index));
  end
endfunction

function integer cmb_waddr_offset;
  input integer inst;
  integer index;
  begin
    cmb_waddr_offset = 0;
    for (index = 0; index < inst; index = index + 1)
      if (cmb_type_two_port(cmb_inst_type(index)) != 0)
        cmb_waddr_offset = cmb_waddr_offset + cmb_type_addr_bits(cmb_inst_type(index));
  end
endfunction

function integer cmb_data_offset;
  input integer inst;
  integer index;
  begin
    cmb_data_offset = 0;
    for (index = 0; index < inst; index = index + 1)
      cmb_data_offset = cmb_data_offset + cmb_type_width(cmb_inst_type(index));
  end
endfunction

function integer cmb_mask_offset;
  input integer inst;
  integer index;
  begin
    cmb_mask_offset = 0;
    for (index = 0; index < inst; index = index + 1)
      if (cmb_type_bit_mask(cmb_inst_type(index)) != 0)
        cmb_mask_offset = cmb_mask_offset + cmb_type_width(cmb_inst_type(index));
  end
endfunction

// TCAM index 0 or 1 on the search buses, or -1 for an SRAM
function integer cmb_search_index;
  input integer inst;
  integer index;
  begin
    cmb_search_index = 0;
    for (index = 0; index < inst; index = index + 1)
      if (cmb_type_search(cmb_inst_type(index)) != 0) cmb_search_index = cmb_search_index + 1;
    if (cmb_type_search(cmb_inst_type(inst)) == 0) cmb_search_index = -1;
  end
endfunction

// Repair index 0 to 23, or -1 for a memory without spares
function integer cmb_repair_index;
  input integer inst;
  integer index;
  begin
    cmb_repair_index = 0;
    for (index = 0; index < inst; index = index + 1)
      if (cmb_type_repairable(cmb_inst_type(index)) != 0)
        cmb_repair_index = cmb_repair_index + 1;
    if (cmb_type_repairable(cmb_inst_type(inst)) == 0) cmb_repair_index = -1;
  end
endfunction

function integer cmb_repair_offset;
  input integer inst;
  begin
    cmb_repair_offset = cmb_repair_index(inst) * CMB_REPAIR_W;
  end
endfunction

// Offsets of a collar's fields in its group's buses, which hold the group's
// collars in collar order with no gaps
function integer cmb_group_addr_offset;
  input integer group;
  input integer collar_count;
  integer slot;
  begin
    cmb_group_addr_offset = 0;
    for (slot = 0; slot < collar_count; slot = slot + 1)
      cmb_group_addr_offset = cmb_group_addr_offset
          + cmb_type_addr_bits(cmb_collar_type(group, slot));
  end
endfunction

function integer cmb_group_data_offset;
  input integer group;
  input integer collar_count;
  integer slot;
  begin
    cmb_group_data_offset = 0;
    for (slot = 0; slot < collar_count; slot = slot + 1)
      cmb_group_data_offset = cmb_group_data_offset + cmb_type_width(cmb_collar_type(group, slot));
  end
endfunction

function integer cmb_group_waddr_offset;
  input integer group;
  input integer collar_count;
  integer slot;
  begin
    cmb_group_waddr_offset = 0;
    for (slot = 0; slot < collar_count; slot = slot + 1)
      if (cmb_type_two_port(cmb_collar_type(group, slot)) != 0)
        cmb_group_waddr_offset = cmb_group_waddr_offset
            + cmb_type_addr_bits(cmb_collar_type(group, slot));
  end
endfunction

function integer cmb_group_mask_offset;
  input integer group;
  input integer collar_count;
  integer slot;
  begin
    cmb_group_mask_offset = 0;
    for (slot = 0; slot < collar_count; slot = slot + 1)
      if (cmb_type_bit_mask(cmb_collar_type(group, slot)) != 0)
        cmb_group_mask_offset = cmb_group_mask_offset
            + cmb_type_width(cmb_collar_type(group, slot));
  end
endfunction

function integer cmb_group_search_offset;
  input integer group;
  input integer collar_count;
  integer slot;
  begin
    cmb_group_search_offset = 0;
    for (slot = 0; slot < collar_count; slot = slot + 1)
      if (cmb_type_search(cmb_collar_type(group, slot)) != 0)
        cmb_group_search_offset = cmb_group_search_offset + 1;
  end
endfunction

localparam integer CMB_ADDR_BUS_W = 716;
localparam integer CMB_WADDR_BUS_W = 184;
localparam integer CMB_DATA_BUS_W = 4482;
localparam integer CMB_MASK_BUS_W = 3328;
localparam integer CMB_REPAIR_BUS_W = CMB_REPAIRABLE * CMB_REPAIR_W;
localparam integer CMB_KEY_BUS_W = CMB_TCAMS * CMB_KEY_W;
localparam integer CMB_INDEX_BUS_W = CMB_TCAMS * CMB_INDEX_W;
/* verilator lint_on UNUSEDPARAM */
