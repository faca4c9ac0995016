// Functional-side SECDED encoder and codeword contents for the memory back door
package cmb_tb_ecc_pkg;

  import cmb_tb_pkg::*;

  localparam int SLICE_W = 72;
  localparam int DATA_W = 64;

  // The SoC's check-bit equations. We keep this apart from the reference
  // model's syndrome function on purpose, so a slip in either table shows
  // up as a mismatch at the pins.
  class ecc_encoder;

    // Columns of data bits 0 to 63, as the code table lists them row by row
    static function bit [7:0] data_column(int i);
      bit [7:0] rows[8][8] = '{
          '{8'h07, 8'h0B, 8'h13, 8'h23, 8'h43, 8'h83, 8'h0D, 8'h15},
          '{8'h25, 8'h45, 8'h85, 8'h19, 8'h29, 8'h49, 8'h89, 8'h31},
          '{8'h51, 8'h91, 8'h61, 8'hA1, 8'hC1, 8'h0E, 8'h16, 8'h26},
          '{8'h46, 8'h86, 8'h1A, 8'h2A, 8'h4A, 8'h8A, 8'h32, 8'h52},
          '{8'h92, 8'h62, 8'hA2, 8'hC2, 8'h1C, 8'h2C, 8'h4C, 8'h8C},
          '{8'h34, 8'h54, 8'h94, 8'h64, 8'hA4, 8'hC4, 8'h38, 8'h58},
          '{8'h98, 8'h68, 8'hA8, 8'hC8, 8'h70, 8'hB0, 8'hD0, 8'hE0},
          '{8'h1F, 8'h3E, 8'h7C, 8'hF8, 8'hF1, 8'hE3, 8'hC7, 8'h8F}
      };
      return rows[i/8][i%8];
    endfunction

    // Data bits that check bit j covers
    static function bit [DATA_W-1:0] coverage(int j);
      bit [DATA_W-1:0] mask = '0;
      for (int i = 0; i < DATA_W; i++) mask[i] = data_column(i)[j];
      return mask;
    endfunction

    static function bit [7:0] check_bits(bit [DATA_W-1:0] data);
      bit [7:0] check;
      for (int j = 0; j < 8; j++) check[j] = ^(data & coverage(j));
      return check;
    endfunction

    // Recomputed check bits against the stored ones
    static function bit [7:0] syndrome(bit [SLICE_W-1:0] slice);
      return check_bits(slice[DATA_W-1:0]) ^ slice[SLICE_W-1:DATA_W];
    endfunction

    static function int slices(int inst);
      case (cmb_inst_type(inst))
        CMB_TYPE_A: return 2;
        CMB_TYPE_B, CMB_TYPE_D: return 1;
        default: return 0;
      endcase
    endfunction

    static function word_t encode_word(int inst, word_t word);
      for (int k = 0; k < slices(inst); k++)
        word[SLICE_W*k+DATA_W+:8] = check_bits(word[SLICE_W*k+:DATA_W]);
      return word & width_mask(inst);
    endfunction

    static function void fill_codewords(int inst);
      for (int addr = 0; addr < inst_words(inst); addr++)
        mem_poke(inst, addr, encode_word(inst, random_word(inst)));
    endfunction

    static function void flip_bits(int inst, int unsigned addr, word_t bits);
      mem_poke(inst, addr, mem_peek(inst, addr) ^ (bits & width_mask(inst)));
    endfunction

    // Words whose stored contents are not codewords
    static function int count_bad_words(int inst);
      int count = 0;
      for (int addr = 0; addr < inst_words(inst); addr++) begin
        word_t word = mem_peek(inst, addr);
        for (int k = 0; k < slices(inst); k++)
          if (syndrome(word[SLICE_W*k+:SLICE_W]) != 0) begin
            count++;
            break;
          end
      end
      return count;
    endfunction

  endclass

  // Package interface
  function automatic bit [7:0] ecc_check_bits(bit [DATA_W-1:0] data);
    return ecc_encoder::check_bits(data);
  endfunction

  function automatic bit [7:0] ecc_slice_syndrome(bit [SLICE_W-1:0] slice);
    return ecc_encoder::syndrome(slice);
  endfunction

  function automatic int ecc_slices(int inst);
    return ecc_encoder::slices(inst);
  endfunction

  function automatic word_t ecc_encode_word(int inst, word_t word);
    return ecc_encoder::encode_word(inst, word);
  endfunction

  // Random codewords in every word of a type A, B or D instance
  function automatic void mem_fill_codewords(int inst);
    ecc_encoder::fill_codewords(inst);
  endfunction

  // Latent errors: stored bits flipped behind the design's back
  function automatic void mem_flip_bits(int inst, int unsigned addr, word_t bits);
    ecc_encoder::flip_bits(inst, addr, bits);
  endfunction

  function automatic int mem_count_bad_words(int inst);
    return ecc_encoder::count_bad_words(inst);
  endfunction

endpackage
