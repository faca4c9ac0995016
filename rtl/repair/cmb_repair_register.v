// Repair register of one repairable instance, with its stage on the repair chain.
//
// The register drives the macro's repair port and only changes on a load: a
// LOAD update from the chain, CLEAR, a pending result taken by APPLY or at the
// end of a run, or a RESOURCE write. The shadow stage moves on the chain
// instead of the register, so the repair port holds still during a transfer.
module cmb_repair_register #(
    parameter integer MEM_TYPE = 0
) (
    input wire clk,
    input wire por_rst_n,

    // Repair chain
    input  wire chain_si,
    output wire chain_so,
    input  wire chain_capture,
    input  wire chain_shift,
    input  wire chain_update,

    // Load sources
    input wire        clear,
    input wire        apply,
    input wire        apply_end,
    input wire        pending,
    input wire [41:0] result,
    input wire        resource_write,
    input wire [41:0] resource_data,

    output wire [41:0] repair_value,
    output wire        result_loaded,
    output wire        repair_written
);

  `include "cmb_memory_map.vh"

  localparam integer ROW_W = cmb_type_bank_bits(MEM_TYPE) + cmb_type_row_bits(MEM_TYPE);
  localparam integer IO_W = index_bits(cmb_type_width(MEM_TYPE));

  // Field layout
  localparam integer ROW_EN_LSB = 0;
  localparam integer ROW0_LSB = 2;
  localparam integer ROW1_LSB = 13;
  localparam integer COL_EN_LSB = 24;
  localparam integer COL0_LSB = 26;
  localparam integer COL1_LSB = 34;
  localparam integer ROW_FIELD_W = 11;
  localparam integer IO_FIELD_W = 8;

  localparam [41:0] KEEP_MASK = keep_mask(ROW_W, IO_W);

  function integer index_bits;
    input integer width;
    integer bits;
    begin
      bits = 0;
      while ((1 << bits) < width) bits = bits + 1;
      index_bits = bits;
    end
  endfunction

  // Upper bits of the address fields beyond the type's own widths
  function [41:0] keep_mask;
    input integer row_bits;
    input integer io_bits;
    integer bit_index;
    begin
      keep_mask = 42'd0;
      keep_mask[ROW_EN_LSB+:2] = 2'b11;
      keep_mask[COL_EN_LSB+:2] = 2'b11;
      for (bit_index = 0; bit_index < ROW_FIELD_W; bit_index = bit_index + 1) begin
        keep_mask[ROW0_LSB+bit_index] = bit_index < row_bits;
        keep_mask[ROW1_LSB+bit_index] = bit_index < row_bits;
      end
      for (bit_index = 0; bit_index < IO_FIELD_W; bit_index = bit_index + 1) begin
        keep_mask[COL0_LSB+bit_index] = bit_index < io_bits;
        keep_mask[COL1_LSB+bit_index] = bit_index < io_bits;
      end
    end
  endfunction

  reg  [41:0] repair_reg;
  reg  [41:0] repair_next;
  reg  [41:0] shadow_reg;
  reg  [41:0] shadow_next;
  reg         written_reg;
  reg         written_next;

  wire        take_result = (apply || apply_end) && pending;

  // Loads, the later source in this list wins a shared cycle
  always @(*) begin
    repair_next  = repair_reg;
    written_next = 1'b0;
    if (resource_write) begin
      repair_next  = resource_data & KEEP_MASK;
      written_next = 1'b1;
    end
    if (take_result) begin
      repair_next  = result & KEEP_MASK;
      written_next = 1'b1;
    end
    if (clear) begin
      repair_next  = 42'd0;
      written_next = 1'b1;
    end
    if (chain_update) begin
      repair_next  = shadow_reg & KEEP_MASK;
      written_next = 1'b1;
    end
  end

  // Chain stage, bit 0 leaves first
  always @(*) begin
    shadow_next = shadow_reg;
    if (chain_capture) begin
      shadow_next = repair_reg;
    end else if (chain_shift) begin
      shadow_next = {chain_si, shadow_reg[41:1]};
    end
  end

  always @(posedge clk) begin
    if (!por_rst_n) begin
      repair_reg  <= 42'd0;
      shadow_reg  <= 42'd0;
      written_reg <= 1'b0;
    end else begin
      repair_reg  <= repair_next;
      shadow_reg  <= shadow_next;
      written_reg <= written_next;
    end
  end

  assign chain_so       = shadow_reg[0];
  assign repair_value   = repair_reg;
  assign result_loaded  = take_result;
  assign repair_written = written_reg;

endmodule
