// (72,64) Hsiao code of the ECC runs: columns, encoder and syndrome
//
// Included inside a module body, so it carries no include guard. Column i of
// data bit i sits at bits 8i+7:8i. Check bit j has the column 1 << j.

/* verilator lint_off UNUSEDPARAM */

localparam integer CMB_ECC_DATA_W = 64;
localparam integer CMB_ECC_CHECK_W = 8;
localparam integer CMB_ECC_SLICE_W = 72;

// Data bits 63 down to 0, eight to a line
localparam [CMB_ECC_DATA_W*CMB_ECC_CHECK_W-1:0] CMB_ECC_COLUMNS = {
  8'h8F, 8'hC7, 8'hE3, 8'hF1, 8'hF8, 8'h7C, 8'h3E, 8'h1F,
  8'hE0, 8'hD0, 8'hB0, 8'h70, 8'hC8, 8'hA8, 8'h68, 8'h98,
  8'h58, 8'h38, 8'hC4, 8'hA4, 8'h64, 8'h94, 8'h54, 8'h34,
  8'h8C, 8'h4C, 8'h2C, 8'h1C, 8'hC2, 8'hA2, 8'h62, 8'h92,
  8'h52, 8'h32, 8'h8A, 8'h4A, 8'h2A, 8'h1A, 8'h86, 8'h46,
  8'h26, 8'h16, 8'h0E, 8'hC1, 8'hA1, 8'h61, 8'h91, 8'h51,
  8'h31, 8'h89, 8'h49, 8'h29, 8'h19, 8'h85, 8'h45, 8'h25,
  8'h15, 8'h0D, 8'h83, 8'h43, 8'h23, 8'h13, 8'h0B, 8'h07
};

/* verilator lint_on UNUSEDPARAM */

// Data bits that feed check bit j: row j of the data columns
function [CMB_ECC_DATA_W-1:0] cmb_ecc_row;
  input integer check;
  integer data_bit;
  begin
    for (data_bit = 0; data_bit < CMB_ECC_DATA_W; data_bit = data_bit + 1)
      cmb_ecc_row[data_bit] = CMB_ECC_COLUMNS[data_bit*CMB_ECC_CHECK_W+check];
  end
endfunction

// Check bits of 64 data bits
function [CMB_ECC_CHECK_W-1:0] cmb_ecc_encode;
  input [CMB_ECC_DATA_W-1:0] data;
  integer check;
  begin
    for (check = 0; check < CMB_ECC_CHECK_W; check = check + 1)
      cmb_ecc_encode[check] = ^(data & cmb_ecc_row(check));
  end
endfunction

// Syndrome of one slice, data bits 63:0 and check bits 71:64
function [CMB_ECC_CHECK_W-1:0] cmb_ecc_syndrome;
  input [CMB_ECC_SLICE_W-1:0] slice;
  begin
    cmb_ecc_syndrome = cmb_ecc_encode(slice[CMB_ECC_DATA_W-1:0])
        ^ slice[CMB_ECC_SLICE_W-1:CMB_ECC_DATA_W];
  end
endfunction

// A syndrome equal to one of the 72 columns, which the decoder corrects
function cmb_ecc_is_column;
  input [CMB_ECC_CHECK_W-1:0] syndrome;
  integer column;
  begin
    cmb_ecc_is_column = 1'b0;
    for (column = 0; column < CMB_ECC_CHECK_W; column = column + 1)
      if (syndrome == (8'd1 << column)) cmb_ecc_is_column = 1'b1;
    for (column = 0; column < CMB_ECC_DATA_W; column = column + 1)
      if (syndrome == CMB_ECC_COLUMNS[column*CMB_ECC_CHECK_W+:CMB_ECC_CHECK_W])
        cmb_ecc_is_column = 1'b1;
  end
endfunction

// Set bits of one slice as {two or more, any}, reduced as a balanced tree
function [1:0] cmb_ecc_weight;
  input [CMB_ECC_SLICE_W-1:0] slice;
  reg [127:0] any_bits;
  reg [127:0] multiple_bits;
  integer width;
  integer node;
  begin
    any_bits = 128'd0;
    multiple_bits = 128'd0;
    any_bits[CMB_ECC_SLICE_W-1:0] = slice;
    for (width = 64; width >= 1; width = width >> 1) begin
      for (node = 0; node < width; node = node + 1) begin
        multiple_bits[node] = multiple_bits[2*node] | multiple_bits[2*node+1]
            | (any_bits[2*node] & any_bits[2*node+1]);
        any_bits[node] = any_bits[2*node] | any_bits[2*node+1];
      end
    end
    cmb_ecc_weight = {multiple_bits[0], any_bits[0]};
  end
endfunction
