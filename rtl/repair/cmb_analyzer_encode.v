// First stage of the redundancy analyser. It counts the failing bits of a
// word, saturated at 5, and finds the lowest four of them with a tree of
// merges, one level per index bit. The stage holds no state.
module cmb_analyzer_encode #(
    parameter integer DW = 144,
    parameter integer IO_W = 8
) (
    input [DW-1:0] fail_bits,
    output [2:0] fail_count,
    output [4*IO_W-1:0] lowest_io
);

  localparam integer TREE_LEVELS = IO_W;
  localparam integer LEAVES = 1 << TREE_LEVELS;
  localparam integer LOWEST = 4;
  localparam [2:0] COUNT_FULL = 3'd5;

  // Saturating add for the failing-bit scan
  function automatic [2:0] add_saturated;
    input [2:0] a;
    input [2:0] b;
    reg [3:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      add_saturated = (sum > {1'b0, COUNT_FULL}) ? COUNT_FULL : sum[2:0];
    end
  endfunction

  // Tree layout. Level l has LEAVES >> l nodes, each with a count of 3 bits
  // and LOWEST indices of l bits.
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

  localparam integer COUNT_BITS = count_offset(TREE_LEVELS + 1);
  localparam integer INDEX_BITS = index_offset(TREE_LEVELS + 1);
  localparam integer ROOT_COUNT = count_offset(TREE_LEVELS);
  localparam integer ROOT_INDEX = index_offset(TREE_LEVELS);

  // The lowest four failing bits come from a tree of merges. A node keeps the
  // lowest four of its lower half and fills up from its upper half, so the
  // lower half's count (saturated at 5) selects the merge. Slots past a
  // node's count carry stale indices, and only the root clears them.
  wire [LEAVES-1:0] leaf;
  wire [COUNT_BITS-1:0] tree_count  /* verilator split_var */;
  wire [INDEX_BITS-1:0] tree_index  /* verilator split_var */;

  genvar gl;
  genvar gn;
  genvar gk;
  generate
    // Failing bits padded to a power of two
    for (gn = 0; gn < LEAVES; gn = gn + 1) begin : g_leaf
      if (gn < DW) begin : g_bit
        assign leaf[gn] = fail_bits[gn];
      end else begin : g_pad
        assign leaf[gn] = 1'b0;
      end
    end

    // Pairs of bits
    for (gn = 0; gn < LEAVES / 2; gn = gn + 1) begin : g_pair
      wire lower = leaf[2*gn];
      wire upper = leaf[2*gn+1];
      assign tree_count[3*gn+:3] = {1'b0, lower && upper, lower ^ upper};
      assign tree_index[LOWEST*gn+:LOWEST] = {2'b00, 1'b1, !lower};
    end

    // Merges, one level per index bit
    for (gl = 2; gl <= TREE_LEVELS; gl = gl + 1) begin : g_level
      localparam integer CHILD_COUNT = count_offset(gl - 1);
      localparam integer CHILD_INDEX = index_offset(gl - 1);
      localparam integer NODE_COUNT = count_offset(gl);
      localparam integer NODE_INDEX = index_offset(gl);
      localparam integer WIDTH = gl - 1;

      for (gn = 0; gn < (LEAVES >> gl); gn = gn + 1) begin : g_node
        wire [2:0] lower_count = tree_count[CHILD_COUNT+3*(2*gn)+:3];
        wire [2:0] upper_count = tree_count[CHILD_COUNT+3*(2*gn+1)+:3];
        wire [LOWEST*WIDTH-1:0] lower_index =
            tree_index[CHILD_INDEX+LOWEST*WIDTH*(2*gn)+:LOWEST*WIDTH];
        wire [LOWEST*WIDTH-1:0] upper_index =
            tree_index[CHILD_INDEX+LOWEST*WIDTH*(2*gn+1)+:LOWEST*WIDTH];
        reg [LOWEST*(WIDTH+1)-1:0] merged;

        always @* begin : merge_block
          integer k;
          integer c;
          for (k = 0; k < LOWEST; k = k + 1) begin
            merged[k*(WIDTH+1)+:WIDTH+1] = {1'b0, lower_index[k*WIDTH+:WIDTH]};
            for (c = 0; c <= k; c = c + 1) begin
              if (lower_count == c[2:0]) begin
                merged[k*(WIDTH+1)+:WIDTH+1] = {1'b1, upper_index[(k-c)*WIDTH+:WIDTH]};
              end
            end
          end
        end

        assign tree_count[NODE_COUNT+3*gn+:3] = add_saturated(lower_count, upper_count);
        assign tree_index[NODE_INDEX+LOWEST*(WIDTH+1)*gn+:LOWEST*(WIDTH+1)] = merged;
      end
    end
  endgenerate

  wire [LOWEST*IO_W-1:0] root_index = tree_index[ROOT_INDEX+:LOWEST*IO_W];

  assign fail_count = tree_count[ROOT_COUNT+:3];

  generate
    for (gk = 0; gk < LOWEST; gk = gk + 1) begin : g_lowest
      assign lowest_io[gk*IO_W+:IO_W] =
          (fail_count > gk) ? root_index[gk*IO_W+:IO_W] : {IO_W{1'b0}};
    end
  endgenerate

endmodule
