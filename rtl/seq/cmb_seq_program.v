// Microcode store of the RAM sequencer. The user program sits in flops next
// to the three default programs, and one program is selected for the run. We
// keep a summary of the selected program (orders, strides, masks, reads,
// search elements) registered as elements are written, so the per-collar
// validity and the list of elements that own issue slots are a few gates
// each at run start. The polarity rules of a transparent run and the forms
// of the search elements against the TCAM array's polarity are kept the
// same way, as trees over the user elements.
module cmb_seq_program #(
    parameter integer GROUP   = 0,
    parameter integer COLLARS = 16
) (
    input clk,
    input rst_n,

    input store_write,
    input store_ops,
    input [4:0] store_index,
    input [31:0] store_wdata,
    input [4:0] read_index,
    output [25:0] read_cfg,
    output [31:0] read_ops,

    input [ 1:0] program_select,
    input        transparent_mode,
    input        ecc_mode,
    input [ 5:0] user_length,
    input [23:0] pause0,
    input [23:0] pause1,
    input [23:0] pause2,

    output [19:0] summary,
    output truncated,
    output status_truncated,
    output diagnosis,
    output [COLLARS-1:0] collar_valid,
    output [31:0] slot_map,

    input  [ 4:0] fetch_index,
    output [25:0] fetch_cfg,
    output [31:0] fetch_ops,
    output [ 3:0] fetch_log_count
);

  `include "cmb_memory_map.vh"

  localparam integer ELEMENTS = 32;
  localparam integer CFG_W = 26;
  localparam integer OPS_W = 32;
  localparam integer OPS_PER_ELEMENT = 8;
  localparam integer STRIDES = 16;
  localparam integer COUNT_W = 4;
  localparam integer QUARTER_W = 7;
  localparam integer READS_W = 9;
  localparam integer TRUNCATE_READS = 64;

  localparam [1:0] PROGRAM_MARCH = 2'd0;
  localparam [1:0] PROGRAM_DIAGNOSIS = 2'd1;
  localparam [1:0] PROGRAM_USER = 2'd2;
  localparam [1:0] PROGRAM_TCAM = 2'd3;
  localparam [5:0] MARCH_LENGTH = 6'd6;
  localparam [5:0] DIAGNOSIS_LENGTH = 6'd10;
  localparam [5:0] TCAM_LENGTH = 6'd16;

  localparam [1:0] ORDER_COLUMN = 2'd1;
  localparam [1:0] ORDER_BANK = 2'd2;
  localparam [1:0] MODE_LINEAR = 2'd0;
  localparam [1:0] MODE_STRIDE = 2'd2;
  localparam [2:0] BG_CHECKERBOARD = 3'd1;
  localparam [2:0] BG_ROW_STRIPE = 3'd2;

  localparam integer CFG_DIRECTION = 4;
  localparam integer CFG_POLARITY = 16;

  localparam integer CFG_DIAGNOSIS = 23;
  localparam integer CFG_SEARCH = 24;

  localparam integer OP_READ = 0;
  localparam integer OP_VALUE = 1;
  localparam integer OP_COMPARE = 2;
  localparam integer OP_MASKED = 3;

  // Default programs
  function [CFG_W-1:0] march_cfg;
    input integer position;
    begin
      case (position)
        0: march_cfg = 26'h00_0001;
        1: march_cfg = 26'h00_0002;
        2: march_cfg = 26'h00_0002;
        3: march_cfg = 26'h00_0012;
        4: march_cfg = 26'h00_0012;
        5: march_cfg = 26'h00_0001;
        default: march_cfg = 26'h00_0000;
      endcase
    end
  endfunction

  function [OPS_W-1:0] march_ops;
    input integer position;
    begin
      case (position)
        1, 3: march_ops = 32'h0000_0025;
        2, 4: march_ops = 32'h0000_0007;
        5: march_ops = 32'h0000_0005;
        default: march_ops = 32'h0000_0000;
      endcase
    end
  endfunction

  // Elements 5 and 8 are pure pauses of PAUSE0
  function [CFG_W-1:0] diagnosis_cfg;
    input integer position;
    begin
      case (position)
        0: diagnosis_cfg = 26'h80_0001;
        1, 2: diagnosis_cfg = 26'h80_0004;
        3, 4: diagnosis_cfg = 26'h80_0013;
        5, 8: diagnosis_cfg = 26'h82_0000;
        6, 9: diagnosis_cfg = 26'h80_0002;
        7: diagnosis_cfg = 26'h80_0001;
        default: diagnosis_cfg = 26'h00_0000;
      endcase
    end
  endfunction

  function [OPS_W-1:0] diagnosis_ops;
    input integer position;
    begin
      case (position)
        1: diagnosis_ops = 32'h0000_7255;
        2: diagnosis_ops = 32'h0000_5077;
        3: diagnosis_ops = 32'h0000_0725;
        4: diagnosis_ops = 32'h0000_0507;
        6: diagnosis_ops = 32'h0000_0055;
        7: diagnosis_ops = 32'h0000_0002;
        9: diagnosis_ops = 32'h0000_0077;
        default: diagnosis_ops = 32'h0000_0000;
      endcase
    end
  endfunction

  // TCAM sequence: March C- over the entry word, then search elements
  function [CFG_W-1:0] tcam_cfg;
    input integer position;
    begin
      case (position)
        0, 5: tcam_cfg = 26'h000_0001;
        1, 2: tcam_cfg = 26'h000_0002;
        3, 4: tcam_cfg = 26'h000_0012;
        6, 9, 11: tcam_cfg = 26'h100_0001;
        7, 12, 13: tcam_cfg = 26'h300_0012;
        8, 10, 14: tcam_cfg = 26'h300_0002;
        15: tcam_cfg = 26'h100_0013;
        default: tcam_cfg = 26'h000_0000;
      endcase
    end
  endfunction

  function [OPS_W-1:0] tcam_ops;
    input integer position;
    begin
      case (position)
        1, 3, 10: tcam_ops = 32'h0000_0025;
        2, 4, 8, 14: tcam_ops = 32'h0000_0007;
        5: tcam_ops = 32'h0000_0005;
        6, 9: tcam_ops = 32'h0000_000D;
        7: tcam_ops = 32'h0000_007A;
        11: tcam_ops = 32'h0000_000F;
        12: tcam_ops = 32'h0000_0050;
        13, 15: tcam_ops = 32'h0000_0072;
        default: tcam_ops = 32'h0000_0000;
      endcase
    end
  endfunction

  // Shapes of the group's collars. The map returns integers, and the
  // tables keep their low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function [COLLARS*4-1:0] collar_shape_table;
    input integer group;
    input integer field;
    integer slot;
    integer mem_type;
    integer value;
    begin
      collar_shape_table = {COLLARS * 4{1'b0}};
      for (slot = 0; slot < COLLARS; slot = slot + 1) begin
        mem_type = cmb_collar_type(group, slot);
        case (field)
          0: value = cmb_type_row_bits(mem_type);
          1: value = cmb_type_col_bits(mem_type);
          2: value = cmb_type_bank_bits(mem_type);
          3: value = cmb_type_bit_mask(mem_type);
          4: value = cmb_type_ecc(mem_type);
          default: value = cmb_type_search(mem_type);
        endcase
        collar_shape_table[slot*4+:4] = value[3:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [COLLARS*4-1:0] COLLAR_ROW_BITS = collar_shape_table(GROUP, 0);
  localparam [COLLARS*4-1:0] COLLAR_COL_BITS = collar_shape_table(GROUP, 1);
  localparam [COLLARS*4-1:0] COLLAR_BANK_BITS = collar_shape_table(GROUP, 2);
  localparam [COLLARS*4-1:0] COLLAR_BIT_MASK = collar_shape_table(GROUP, 3);
  localparam [COLLARS*4-1:0] COLLAR_ECC = collar_shape_table(GROUP, 4);
  localparam [COLLARS*4-1:0] COLLAR_SEARCH = collar_shape_table(GROUP, 5);

  // Store write stage
  // We hold the port write here for a cycle before it reaches the store,
  // because the port decode straight into the enables of every store flop
  // left no setup margin after routing.
  reg store_write_reg;
  reg store_ops_reg;
  reg [4:0] store_index_reg;
  reg [OPS_W-1:0] store_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_write_reg <= 1'b0;
      store_ops_reg   <= 1'b0;
      store_index_reg <= 5'd0;
      store_wdata_reg <= {OPS_W{1'b0}};
    end else begin
      store_write_reg <= store_write;
      if (store_write) begin
        store_ops_reg   <= store_ops;
        store_index_reg <= store_index;
        store_wdata_reg <= store_wdata;
      end
    end
  end

  // Store reset stage
  // The store clears one cycle behind rst_n, from a flop of its own. The
  // reset port straight into the enables of every store flop, behind the
  // port's hold buffers, left no setup margin after routing. The write stage
  // above is empty in the first cycle after reset, so no write is lost.
  reg store_clear_reg;

  always @(posedge clk) begin
    store_clear_reg <= !rst_n;
  end

  // User store
  reg [ELEMENTS*CFG_W-1:0] user_cfg_reg;
  reg [ELEMENTS*OPS_W-1:0] user_ops_reg;
  integer store_element;

  always @(posedge clk) begin
    if (store_clear_reg) begin
      user_cfg_reg <= {ELEMENTS * CFG_W{1'b0}};
      user_ops_reg <= {ELEMENTS * OPS_W{1'b0}};
    end else if (store_write_reg) begin
      for (store_element = 0; store_element < ELEMENTS; store_element = store_element + 1) begin
        if (store_index_reg == store_element[4:0]) begin
          if (store_ops_reg) begin
            user_ops_reg[store_element*OPS_W+:OPS_W] <= store_wdata_reg;
          end else begin
            user_cfg_reg[store_element*CFG_W+:CFG_W] <= store_wdata_reg[CFG_W-1:0];
          end
        end
      end
    end
  end

  // Register read, with the held write forwarded
  reg [CFG_W-1:0] read_cfg_value;
  reg [OPS_W-1:0] read_ops_value;
  integer read_element;
  wire read_held = store_write_reg && store_index_reg == read_index;

  always @* begin
    read_cfg_value = {CFG_W{1'b0}};
    read_ops_value = {OPS_W{1'b0}};
    for (read_element = 0; read_element < ELEMENTS; read_element = read_element + 1) begin
      if (read_index == read_element[4:0]) begin
        read_cfg_value = user_cfg_reg[read_element*CFG_W+:CFG_W];
        read_ops_value = user_ops_reg[read_element*OPS_W+:OPS_W];
      end
    end
    if (read_held && store_ops_reg) read_ops_value = store_wdata_reg;
    if (read_held && !store_ops_reg) read_cfg_value = store_wdata_reg[CFG_W-1:0];
  end

  assign read_cfg = read_cfg_value;
  assign read_ops = read_ops_value;

  // Selected program
  reg [ELEMENTS*CFG_W-1:0] program_cfg;
  reg [ELEMENTS*OPS_W-1:0] program_ops;
  reg [5:0] program_length;
  integer element;

  always @* begin
    for (element = 0; element < ELEMENTS; element = element + 1) begin
      case (program_select)
        PROGRAM_MARCH: begin
          program_cfg[element*CFG_W+:CFG_W] = march_cfg(element);
          program_ops[element*OPS_W+:OPS_W] = march_ops(element);
        end
        PROGRAM_DIAGNOSIS: begin
          program_cfg[element*CFG_W+:CFG_W] = diagnosis_cfg(element);
          program_ops[element*OPS_W+:OPS_W] = diagnosis_ops(element);
        end
        PROGRAM_TCAM: begin
          program_cfg[element*CFG_W+:CFG_W] = tcam_cfg(element);
          program_ops[element*OPS_W+:OPS_W] = tcam_ops(element);
        end
        default: begin
          program_cfg[element*CFG_W+:CFG_W] = user_cfg_reg[element*CFG_W+:CFG_W];
          program_ops[element*OPS_W+:OPS_W] = user_ops_reg[element*OPS_W+:OPS_W];
        end
      endcase
    end
    case (program_select)
      PROGRAM_MARCH: program_length = MARCH_LENGTH;
      PROGRAM_DIAGNOSIS: program_length = DIAGNOSIS_LENGTH;
      PROGRAM_TCAM: program_length = TCAM_LENGTH;
      default: program_length = user_length;
    endcase
  end

  // Per-element features
  reg [ELEMENTS-1:0] element_in_program;
  reg [ELEMENTS-1:0] element_has_ops;
  reg [ELEMENTS-1:0] element_masked;
  reg [ELEMENTS-1:0] element_search;
  reg [ELEMENTS*COUNT_W-1:0] element_compares;
  reg [ELEMENTS*COUNT_W-1:0] element_log_count;
  reg [ELEMENTS-1:0] element_slots;
  reg [3:0] op_count;
  reg [1:0] pause_select;
  reg [OPS_W-1:0] ops;
  reg [3:0] nibble;
  reg [23:0] pause_value;
  integer op;

  always @* begin
    for (element = 0; element < ELEMENTS; element = element + 1) begin
      op_count = program_cfg[element*CFG_W+:4];
      pause_select = program_cfg[element*CFG_W+17+:2];
      ops = program_ops[element*OPS_W+:OPS_W];
      element_in_program[element] = element[5:0] < program_length;
      element_has_ops[element] = op_count != 4'd0;
      element_search[element] = program_cfg[element*CFG_W+CFG_SEARCH];
      element_masked[element] = 1'b0;
      element_compares[element*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      element_log_count[element*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      for (op = 0; op < OPS_PER_ELEMENT; op = op + 1) begin
        nibble = ops[op*4+:4];
        if (op[3:0] < op_count) begin
          element_masked[element] = element_masked[element] | nibble[OP_MASKED];
          element_compares[element*COUNT_W+:COUNT_W] = element_compares[element*COUNT_W+:COUNT_W]
              + {3'd0, nibble[OP_READ] & nibble[OP_COMPARE]};
          element_log_count[element*COUNT_W+:COUNT_W] =
              element_log_count[element*COUNT_W+:COUNT_W]
              + {3'd0, nibble[OP_READ] & nibble[OP_COMPARE] & program_cfg[element*CFG_W+CFG_DIAGNOSIS]};
        end
      end
      case (pause_select)
        2'd1: pause_value = pause0;
        2'd2: pause_value = pause1;
        2'd3: pause_value = pause2;
        default: pause_value = 24'd0;
      endcase
      element_slots[element] = element_in_program[element]
          && (element_has_ops[element] || pause_value != 24'd0)
          && !(element == 0 && transparent_mode && program_select == PROGRAM_MARCH);
    end
  end

  // Program summary
  reg column_fast;
  reg bank_fast;
  reg masked_used;
  reg masked_search;
  reg search_used;
  reg diagnosis_used;
  reg [STRIDES-1:0] row_strides;
  reg [STRIDES-1:0] column_strides;
  reg [STRIDES-1:0] bank_strides;
  reg [4*QUARTER_W-1:0] quarter_reads;
  reg [1:0] order;
  reg [1:0] mode;
  reg [3:0] stride_exponent;
  integer quarter;
  integer pair;
  reg [COUNT_W:0] pair_reads[0:ELEMENTS/2-1];
  reg [COUNT_W+1:0] quad_reads[0:ELEMENTS/4-1];

  always @* begin
    column_fast = 1'b0;
    bank_fast = 1'b0;
    masked_used = 1'b0;
    masked_search = 1'b0;
    search_used = 1'b0;
    diagnosis_used = 1'b0;
    row_strides = {STRIDES{1'b0}};
    column_strides = {STRIDES{1'b0}};
    bank_strides = {STRIDES{1'b0}};
    for (element = 0; element < ELEMENTS; element = element + 1) begin
      order = program_cfg[element*CFG_W+5+:2];
      mode = program_cfg[element*CFG_W+7+:2];
      stride_exponent = program_cfg[element*CFG_W+9+:4];
      if (element_in_program[element]) begin
        diagnosis_used = diagnosis_used | program_cfg[element*CFG_W+CFG_DIAGNOSIS];
        if (element_has_ops[element]) begin
          column_fast = column_fast | (order == ORDER_COLUMN);
          bank_fast = bank_fast | (order == ORDER_BANK);
          masked_used = masked_used | (element_masked[element] & !element_search[element]);
          masked_search = masked_search | (element_masked[element] & element_search[element]);
          search_used = search_used | element_search[element];
          if (mode == MODE_STRIDE) begin
            case (order)
              ORDER_COLUMN: column_strides[stride_exponent] = 1'b1;
              ORDER_BANK: bank_strides[stride_exponent] = 1'b1;
              default: row_strides[stride_exponent] = 1'b1;
            endcase
          end
        end
      end
    end

    // Compare-enabled read count, first half of the adder tree
    for (pair = 0; pair < ELEMENTS / 2; pair = pair + 1) begin
      pair_reads[pair] = (element_in_program[2*pair]
          ? {1'b0, element_compares[2*pair*COUNT_W+:COUNT_W]} : {(COUNT_W + 1) {1'b0}})
          + (element_in_program[2*pair+1]
          ? {1'b0, element_compares[(2*pair+1)*COUNT_W+:COUNT_W]} : {(COUNT_W + 1) {1'b0}});
    end
    for (pair = 0; pair < ELEMENTS / 4; pair = pair + 1) begin
      quad_reads[pair] = {1'b0, pair_reads[2*pair]} + {1'b0, pair_reads[2*pair+1]};
    end
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
      quarter_reads[quarter*QUARTER_W+:QUARTER_W] = {1'b0, quad_reads[2*quarter]}
          + {1'b0, quad_reads[2*quarter+1]};
    end
  end

  reg column_fast_reg;
  reg bank_fast_reg;
  reg masked_used_reg;
  reg masked_search_reg;
  reg search_used_reg;
  reg diagnosis_used_reg;
  reg [STRIDES-1:0] row_strides_reg;
  reg [STRIDES-1:0] column_strides_reg;
  reg [STRIDES-1:0] bank_strides_reg;
  reg [4*QUARTER_W-1:0] quarter_reads_reg;
  reg [READS_W-1:0] reads_reg;
  reg [ELEMENTS-1:0] slot_map_reg;

  wire [READS_W-1:0] reads_next = {2'd0, quarter_reads_reg[0+:QUARTER_W]}
      + {2'd0, quarter_reads_reg[QUARTER_W+:QUARTER_W]}
      + {2'd0, quarter_reads_reg[2*QUARTER_W+:QUARTER_W]}
      + {2'd0, quarter_reads_reg[3*QUARTER_W+:QUARTER_W]};

  always @(posedge clk) begin
    if (!rst_n) begin
      column_fast_reg <= 1'b0;
      bank_fast_reg <= 1'b0;
      masked_used_reg <= 1'b0;
      masked_search_reg <= 1'b0;
      search_used_reg <= 1'b0;
      diagnosis_used_reg <= 1'b0;
      row_strides_reg <= {STRIDES{1'b0}};
      column_strides_reg <= {STRIDES{1'b0}};
      bank_strides_reg <= {STRIDES{1'b0}};
      quarter_reads_reg <= {4 * QUARTER_W{1'b0}};
      reads_reg <= {READS_W{1'b0}};
      slot_map_reg <= {ELEMENTS{1'b0}};
    end else begin
      column_fast_reg <= column_fast;
      bank_fast_reg <= bank_fast;
      masked_used_reg <= masked_used;
      masked_search_reg <= masked_search;
      search_used_reg <= search_used;
      diagnosis_used_reg <= diagnosis_used;
      row_strides_reg <= row_strides;
      column_strides_reg <= column_strides;
      bank_strides_reg <= bank_strides;
      quarter_reads_reg <= quarter_reads;
      reads_reg <= reads_next;
      slot_map_reg <= element_slots;
    end
  end

  // Largest stride exponent
  wire [STRIDES-1:0] all_strides = row_strides_reg | column_strides_reg | bank_strides_reg;
  reg [3:0] stride_max;
  integer stride;

  always @* begin
    stride_max = 4'd0;
    for (stride = 0; stride < STRIDES; stride = stride + 1) begin
      if (all_strides[stride]) stride_max = stride[3:0];
    end
  end

  // Polarity check of the user program
  // Every element with operations is reduced to its entry polarity (what its
  // first read expects), its exit polarity (what its last write leaves) and
  // whether its own operations keep the rules. Neighbours then combine in a
  // tree that steps over elements without operations.
  localparam integer NODE_W = 4;
  localparam integer NODE_HAS = 3;
  localparam integer NODE_ENTRY = 2;
  localparam integer NODE_EXIT = 1;
  localparam integer NODE_OK = 0;
  localparam integer NODES = 2 * ELEMENTS - 1;

  function [NODE_W-1:0] polarity_combine;
    input [NODE_W-1:0] left;
    input [NODE_W-1:0] right;
    begin
      polarity_combine[NODE_HAS] = left[NODE_HAS] || right[NODE_HAS];
      polarity_combine[NODE_ENTRY] = left[NODE_HAS] ? left[NODE_ENTRY] : right[NODE_ENTRY];
      polarity_combine[NODE_EXIT] = right[NODE_HAS] ? right[NODE_EXIT] : left[NODE_EXIT];
      polarity_combine[NODE_OK] = left[NODE_OK] && right[NODE_OK]
          && !(left[NODE_HAS] && right[NODE_HAS] && left[NODE_EXIT] != right[NODE_ENTRY]);
    end
  endfunction

  reg [NODES*NODE_W-1:0] polarity_tree;
  reg [3:0] user_op_count;
  reg [OPS_W-1:0] user_ops;
  reg user_polarity;
  reg entry_polarity;
  reg current_polarity;
  reg op_polarity;
  reg element_ok;
  integer node;

  always @* begin
    for (element = 0; element < ELEMENTS; element = element + 1) begin
      user_op_count = user_cfg_reg[element*CFG_W+:4];
      user_polarity = user_cfg_reg[element*CFG_W+16];
      user_ops = user_ops_reg[element*OPS_W+:OPS_W];
      entry_polarity = user_polarity ^ user_ops[OP_VALUE];
      current_polarity = entry_polarity;
      element_ok = user_ops[OP_READ];
      for (op = 1; op < OPS_PER_ELEMENT; op = op + 1) begin
        op_polarity = user_polarity ^ user_ops[op*4+OP_VALUE];
        if (op[3:0] < user_op_count) begin
          if (user_ops[op*4+OP_READ]) begin
            element_ok = element_ok && op_polarity == current_polarity;
          end else begin
            current_polarity = op_polarity;
          end
        end
      end
      if (user_cfg_reg[element*CFG_W+19+:4] != 4'd0) begin
        element_ok = element_ok && current_polarity == entry_polarity;
      end
      if (element[5:0] < user_length && user_op_count != 4'd0) begin
        polarity_tree[(ELEMENTS-1+element)*NODE_W+:NODE_W] = {
          1'b1, entry_polarity, current_polarity, element_ok
        };
      end else begin
        polarity_tree[(ELEMENTS-1+element)*NODE_W+:NODE_W] = {3'b000, 1'b1};
      end
    end
    for (node = ELEMENTS - 2; node >= 0; node = node - 1) begin
      polarity_tree[node*NODE_W+:NODE_W] = polarity_combine(
          polarity_tree[(2*node+1)*NODE_W+:NODE_W], polarity_tree[(2*node+2)*NODE_W+:NODE_W]);
    end
  end

  // The contents start and must end as found (polarity 0)
  wire [NODE_W-1:0] polarity_root = polarity_tree[0+:NODE_W];
  wire user_polarity_ok = polarity_root[NODE_OK]
      && !(polarity_root[NODE_HAS] && (polarity_root[NODE_ENTRY] || polarity_root[NODE_EXIT]));
  reg user_polarity_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      user_polarity_ok_reg <= 1'b1;
    end else begin
      user_polarity_ok_reg <= user_polarity_ok;
    end
  end

  // Transparent March C- passes by construction, the diagnosis sequence
  // fails on its diagnosis elements and the TCAM sequence on its search
  // elements
  wire transparent_ok = program_select == PROGRAM_MARCH
      || (program_select == PROGRAM_USER && user_polarity_ok_reg && !masked_used_reg
      && !search_used_reg && !diagnosis_used_reg);

  // Search element forms of the user program
  // The array polarity A follows the last write of every element with a
  // write. Each element is reduced to whether it writes, the polarity it
  // leaves, and whether it keeps the search rules for an entry polarity of 0
  // and of 1. Neighbours combine in a tree, so the whole program is checked
  // from A = 0 at the root.
  localparam integer FORM_W = 4;
  localparam integer FORM_WRITES = 3;
  localparam integer FORM_EXIT = 2;
  localparam integer FORM_OK1 = 1;
  localparam integer FORM_OK0 = 0;

  function [FORM_W-1:0] form_combine;
    input [FORM_W-1:0] left;
    input [FORM_W-1:0] right;
    reg middle;
    begin
      form_combine[FORM_WRITES] = left[FORM_WRITES] || right[FORM_WRITES];
      form_combine[FORM_EXIT] = right[FORM_WRITES] ? right[FORM_EXIT] : left[FORM_EXIT];
      middle = left[FORM_EXIT] ? right[FORM_OK1] : right[FORM_OK0];
      form_combine[FORM_OK0] = left[FORM_OK0] && (left[FORM_WRITES] ? middle : right[FORM_OK0]);
      form_combine[FORM_OK1] = left[FORM_OK1] && (left[FORM_WRITES] ? middle : right[FORM_OK1]);
    end
  endfunction

  // One element: FORM_OK0 and FORM_OK1 hold rules 8 and 9 for A = 0 and 1
  function [FORM_W-1:0] form_leaf;
    input [CFG_W-1:0] cfg;
    input [OPS_W-1:0] element_ops;
    reg [3:0] count;
    reg polarity;
    reg value;
    reg writes;
    reg exit;
    reg hits;
    reg hit_after_write;
    reg hits_at_0;
    reg hits_at_1;
    reg writes_at_0;
    reg writes_at_1;
    reg early_at_0;
    reg early_at_1;
    reg hit_later;
    reg shape_ok;
    reg up_form;
    reg down_form;
    integer position;
    begin
      count = cfg[3:0];
      polarity = cfg[CFG_POLARITY];
      writes = 1'b0;
      exit = 1'b0;
      hits = 1'b0;
      hit_after_write = 1'b0;
      hits_at_0 = 1'b0;
      hits_at_1 = 1'b0;
      writes_at_0 = 1'b0;
      writes_at_1 = 1'b0;
      for (position = 0; position < OPS_PER_ELEMENT; position = position + 1) begin
        value = polarity ^ element_ops[position*4+OP_VALUE];
        if (position[3:0] < count) begin
          if (!element_ops[position*4+OP_READ]) begin
            writes = 1'b1;
            exit = value;
            writes_at_0 = writes_at_0 | !value;
            writes_at_1 = writes_at_1 | value;
          end else if (!element_ops[position*4+OP_MASKED]) begin
            hits = 1'b1;
            hit_after_write = hit_after_write | writes;
            hits_at_0 = hits_at_0 | !value;
            hits_at_1 = hits_at_1 | value;
          end
        end
      end

      // Writes ahead of the last hit search, found from the back
      early_at_0 = 1'b0;
      early_at_1 = 1'b0;
      hit_later  = 1'b0;
      for (position = OPS_PER_ELEMENT - 1; position >= 0; position = position - 1) begin
        value = polarity ^ element_ops[position*4+OP_VALUE];
        if (position[3:0] < count) begin
          if (!element_ops[position*4+OP_READ]) begin
            early_at_0 = early_at_0 | (hit_later & !value);
            early_at_1 = early_at_1 | (hit_later & value);
          end else if (!element_ops[position*4+OP_MASKED]) begin
            hit_later = 1'b1;
          end
        end
      end

      shape_ok = cfg[8:7] == MODE_LINEAR && cfg[22:19] == 4'd0;
      up_form = !cfg[CFG_DIRECTION] && writes && !hit_after_write;
      down_form = cfg[CFG_DIRECTION] && count != 4'd0 && !element_ops[OP_READ];
      form_leaf[FORM_WRITES] = writes;
      form_leaf[FORM_EXIT] = exit;
      if (!cfg[CFG_SEARCH] || count == 4'd0) begin
        form_leaf[FORM_OK0] = 1'b1;
        form_leaf[FORM_OK1] = 1'b1;
      end else begin
        form_leaf[FORM_OK0] = cfg[15:13] != BG_CHECKERBOARD && cfg[15:13] != BG_ROW_STRIPE
            && (!hits || (shape_ok && ((up_form && !hits_at_1 && !writes_at_0)
            || (down_form && !hits_at_0 && !early_at_0))));
        form_leaf[FORM_OK1] = cfg[15:13] != BG_CHECKERBOARD && cfg[15:13] != BG_ROW_STRIPE
            && (!hits || (shape_ok && ((up_form && !hits_at_0 && !writes_at_1)
            || (down_form && !hits_at_1 && !early_at_1))));
      end
    end
  endfunction

  function search_forms_root;
    input [ELEMENTS*CFG_W-1:0] cfg_store;
    input [ELEMENTS*OPS_W-1:0] ops_store;
    input [5:0] length;
    reg [NODES*FORM_W-1:0] tree;
    integer leaf;
    integer parent;
    begin
      for (leaf = 0; leaf < ELEMENTS; leaf = leaf + 1) begin
        if (leaf[5:0] < length) begin
          tree[(ELEMENTS-1+leaf)*FORM_W+:FORM_W] =
              form_leaf(cfg_store[leaf*CFG_W+:CFG_W], ops_store[leaf*OPS_W+:OPS_W]);
        end else begin
          tree[(ELEMENTS-1+leaf)*FORM_W+:FORM_W] = {2'b00, 2'b11};
        end
      end
      for (parent = ELEMENTS - 2; parent >= 0; parent = parent - 1) begin
        tree[parent*FORM_W+:FORM_W] =
            form_combine(tree[(2*parent+1)*FORM_W+:FORM_W], tree[(2*parent+2)*FORM_W+:FORM_W]);
      end
      search_forms_root = tree[FORM_OK0];
    end
  endfunction

  // The tree changes only with the store and the program length, so we
  // evaluate it only in the cycle after either changed. A store write
  // is seen as early as before, and a length write one cycle later, which
  // is still ahead of any read or run that follows the write.
  reg forms_pending_reg;
  reg [5:0] forms_length_reg;
  reg user_search_ok_reg;
  wire forms_stale = store_write_reg || store_clear_reg || user_length != forms_length_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      forms_pending_reg  <= 1'b1;
      forms_length_reg   <= 6'd0;
      user_search_ok_reg <= 1'b1;
    end else begin
      forms_pending_reg <= forms_stale;
      forms_length_reg  <= user_length;
      if (forms_pending_reg) begin
        user_search_ok_reg <= search_forms_root(user_cfg_reg, user_ops_reg, user_length);
      end
    end
  end

  // The default programs keep the rules by construction. PROG_SUMMARY shows
  // the outcome only for a program with a search element, so that March C-
  // keeps its summary.
  wire search_forms_ok = program_select != PROGRAM_USER || user_search_ok_reg;
  wire search_ok = search_used_reg && search_forms_ok;

  // Register view of the read count
  // PROG_SUMMARY and SEQ_STATUS.truncated take the last adder stage
  // combinationally, because the store write is a cycle late and a read three
  // cycles after an element write must still see it. The run keeps the
  // registered count.
  wire [7:0] read_summary = reads_next[8] ? 8'hFF : reads_next[7:0];

  assign summary = {
    search_ok,
    masked_search_reg,
    search_used_reg,
    transparent_ok,
    read_summary,
    stride_max,
    diagnosis_used_reg,
    masked_used_reg,
    bank_fast_reg,
    column_fast_reg
  };
  assign status_truncated = reads_next > TRUNCATE_READS[READS_W-1:0];
  assign truncated = reads_reg > TRUNCATE_READS[READS_W-1:0];
  assign diagnosis = diagnosis_used_reg;
  assign slot_map = slot_map_reg;

  // Validity rules per collar
  reg [COLLARS-1:0] valid;
  reg [3:0] row_bits;
  reg [3:0] col_bits;
  reg [3:0] bank_bits;
  integer collar;

  always @* begin
    for (collar = 0; collar < COLLARS; collar = collar + 1) begin
      row_bits = COLLAR_ROW_BITS[collar*4+:4];
      col_bits = COLLAR_COL_BITS[collar*4+:4];
      bank_bits = COLLAR_BANK_BITS[collar*4+:4];
      valid[collar] = !(column_fast_reg && col_bits == 4'd0)
          && !(bank_fast_reg && bank_bits == 4'd0)
          && (row_strides_reg >> row_bits) == {STRIDES{1'b0}}
          && (column_strides_reg >> col_bits) == {STRIDES{1'b0}}
          && (bank_strides_reg >> bank_bits) == {STRIDES{1'b0}}
          && !(masked_used_reg && COLLAR_BIT_MASK[collar*4] == 1'b0)
          && !(search_used_reg && COLLAR_SEARCH[collar*4] == 1'b0)
          && !(!search_forms_ok && COLLAR_SEARCH[collar*4] == 1'b1)
          && !(transparent_mode && !transparent_ok)
          && !(ecc_mode && (COLLAR_ECC[collar*4] == 1'b0 || masked_used_reg));
    end
  end

  assign collar_valid = valid;

  // Element fetch for the issue stage
  reg [CFG_W-1:0] fetch_cfg_value;
  reg [OPS_W-1:0] fetch_ops_value;
  reg [COUNT_W-1:0] fetch_log_value;
  integer fetch_element;

  always @* begin
    fetch_cfg_value = {CFG_W{1'b0}};
    fetch_ops_value = {OPS_W{1'b0}};
    fetch_log_value = {COUNT_W{1'b0}};
    for (fetch_element = 0; fetch_element < ELEMENTS; fetch_element = fetch_element + 1) begin
      if (fetch_index == fetch_element[4:0]) begin
        fetch_cfg_value = program_cfg[fetch_element*CFG_W+:CFG_W];
        fetch_ops_value = program_ops[fetch_element*OPS_W+:OPS_W];
        fetch_log_value = element_log_count[fetch_element*COUNT_W+:COUNT_W];
      end
    end
  end

  assign fetch_cfg = fetch_cfg_value;
  assign fetch_ops = fetch_ops_value;
  assign fetch_log_count = fetch_log_value;

endmodule
