// First stage of the redundancy analyser. It counts the failing bits of a
// word, saturated at 5, and finds the lowest four with a tree of merges.
module cmb_analyzer_encode #(
    parameter integer DW = 144,
    parameter integer IO_W = 8
) (
    input valid,
    input [DW-1:0] fail_bits,
    output reg [2:0] fail_count,
    output reg [4*IO_W-1:0] lowest_io
);

  localparam integer TREE_LEVELS = IO_W;
  localparam integer LEAVES = 1 << TREE_LEVELS;
  localparam integer LOWEST = 4;
  localparam integer COUNT_FULL = 5;

  // The tree counts in thermometer code, with bit i set for a count above i,
  // so that a count saturates at COUNT_FULL by the width of its code. A sum
  // of two codes needs only an AND-OR of their bits, where a binary count
  // needs an adder and a compare. This gives the binary count of a code.
  function automatic [2:0] thermometer_count;
    input [COUNT_FULL-1:0] t;
    begin
      thermometer_count = {t[3], t[1] && !t[3], (t[0] && !t[1]) || (t[2] && !t[3]) || t[4]};
    end
  endfunction

  // Size of the tree below level l in a binary layout, with a 3-bit count
  // and LOWEST indices of l bits for each of the LEAVES >> l nodes of level l.
  function automatic integer count_offset;
    input integer level;
    integer l;
    begin
      count_offset = 0;
      for (l = 1; l < level; l = l + 1) begin
        count_offset = count_offset + 3 * (LEAVES >> l);
      end
    end
  endfunction

  function automatic integer index_offset;
    input integer level;
    integer l;
    begin
      index_offset = 0;
      for (l = 1; l < level; l = l + 1) begin
        index_offset = index_offset + (LEAVES >> l) * LOWEST * l;
      end
    end
  endfunction

  // Level 1 has PAIR_COUNTS nodes with PAIR_SLOTS index slots in all
  localparam integer PAIR_COUNTS = count_offset(2) / 3;
  localparam integer PAIR_SLOTS = index_offset(2);

  // Sum of two thermometer codes, saturated at COUNT_FULL: bit i is set when
  // the counts of a and b add up to more than i, so a count above j - 1 in a
  // moves the code of b up by j.
  function automatic [COUNT_FULL-1:0] add_saturated;
    input [COUNT_FULL-1:0] a;
    input [COUNT_FULL-1:0] b;
    integer j;
    begin
      add_saturated = a | b;
      for (j = 1; j < COUNT_FULL; j = j + 1) begin
        add_saturated = add_saturated | ({COUNT_FULL{a[j-1]}} & (b << j));
      end
    end
  endfunction

  // The lowest four failing bits come from a tree of merges. A node keeps the
  // lowest four of its lower half and fills up from its upper half, so the
  // lower half's count selects the merge. Each level adds one index bit, and
  // nodes are merged in place: node n of level l takes the place of node 2n
  // of level l - 1. Slots past a node's count carry stale indices, and only
  // the root clears them. The tree is one function so that simulation
  // evaluates it only for a word that is analysed; the outputs are zero
  // otherwise, and no later stage reads them then.
  function automatic [3+LOWEST*IO_W-1:0] encode_word;
    input [DW-1:0] bits;
    reg [LEAVES-1:0] leaf;
    reg [COUNT_FULL-1:0] count[0:PAIR_COUNTS-1];
    reg [IO_W-1:0] index[0:PAIR_SLOTS-1];
    reg [COUNT_FULL-1:0] lower_count;
    reg [LOWEST-1:0] lower_is;
    reg [IO_W-1:0] level_bit;
    integer l;
    integer n;
    integer k;
    integer c;
    begin
      // Failing bits padded to a power of two
      leaf = {LEAVES{1'b0}};
      leaf[DW-1:0] = bits;

      // Pairs of bits
      /* verilator unroll_full */
      for (n = 0; n < PAIR_COUNTS; n = n + 1) begin
        count[n] = {{COUNT_FULL - 2{1'b0}}, leaf[2*n] && leaf[2*n+1], leaf[2*n] || leaf[2*n+1]};
        index[LOWEST*n] = {{IO_W - 1{1'b0}}, !leaf[2*n]};
        index[LOWEST*n+1] = {{IO_W - 1{1'b0}}, 1'b1};
        index[LOWEST*n+2] = {IO_W{1'b0}};
        index[LOWEST*n+3] = {IO_W{1'b0}};
      end

      // Merges, one level per index bit. Bit c of lower_is is set when the
      // lower count is c, that is when bit c - 1 of its code is set and bit
      // c is clear.
      /* verilator unroll_full */
      for (l = 2; l <= TREE_LEVELS; l = l + 1) begin
        level_bit = {{IO_W - 1{1'b0}}, 1'b1} << (l - 1);
        /* verilator unroll_full */
        for (n = 0; n < (LEAVES >> l); n = n + 1) begin
          // Node n only overwrites slots that no later node reads
          lower_count = count[2*n];
          lower_is = {lower_count[LOWEST-2:0], 1'b1} & ~lower_count[LOWEST-1:0];
          for (k = 0; k < LOWEST; k = k + 1) begin
            index[LOWEST*n+k] = index[LOWEST*(2*n)+k];
            for (c = 0; c <= k; c = c + 1) begin
              if (lower_is[c]) begin
                index[LOWEST*n+k] = index[LOWEST*(2*n+1)+k-c] | level_bit;
              end
            end
          end
          count[n] = add_saturated(lower_count, count[2*n+1]);
        end
      end

      // The root clears the slots past its count
      encode_word[3+LOWEST*IO_W-1:LOWEST*IO_W] = thermometer_count(count[0]);
      for (k = 0; k < LOWEST; k = k + 1) begin
        encode_word[k*IO_W+:IO_W] = count[0][k] ? index[k] : {IO_W{1'b0}};
      end
    end
  endfunction

  always @* begin
    if (valid) begin
      {fail_count, lowest_io} = encode_word(fail_bits);
    end else begin
      fail_count = 3'd0;
      lowest_io  = {LOWEST * IO_W{1'b0}};
    end
  end

endmodule
