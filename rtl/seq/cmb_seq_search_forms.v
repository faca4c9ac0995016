// Form check of the search elements of the user program against the TCAM
// array's polarity A, which follows the last write of every element with a
// write. Each element is reduced to whether it writes, the polarity it leaves,
// and whether it keeps the search rules for an entry polarity of 0 and of 1.
// Neighbours combine in a tree, so the whole program is checked from A = 0 at
// the root.
module cmb_seq_search_forms #(
    parameter integer ELEMENTS = 32,
    parameter integer CFG_W = 26,
    parameter integer OPS_W = 32
) (
    input clk,
    input rst_n,

    input store_write,
    input store_clear,
    input [ELEMENTS*CFG_W-1:0] user_cfg,
    input [ELEMENTS*OPS_W-1:0] user_ops,
    input [5:0] user_length,

    output search_ok
);

  localparam integer OPS_PER_ELEMENT = 8;
  localparam integer NODES = 2 * ELEMENTS - 1;

  localparam [1:0] MODE_LINEAR = 2'd0;
  localparam [2:0] BG_CHECKERBOARD = 3'd1;
  localparam [2:0] BG_ROW_STRIPE = 3'd2;

  localparam integer CFG_DIRECTION = 4;
  localparam integer CFG_POLARITY = 16;
  localparam integer CFG_SEARCH = 24;

  localparam integer OP_READ = 0;
  localparam integer OP_VALUE = 1;
  localparam integer OP_MASKED = 3;

  // Tree nodes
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
  // reaches the result as early as it would without this gating, and a
  // length write one cycle later, which is still ahead of any read or run
  // that follows the write.
  reg forms_pending_reg;
  reg [5:0] forms_length_reg;
  reg user_search_ok_reg;
  wire forms_stale = store_write || store_clear || user_length != forms_length_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      forms_pending_reg  <= 1'b1;
      forms_length_reg   <= 6'd0;
      user_search_ok_reg <= 1'b1;
    end else begin
      forms_pending_reg <= forms_stale;
      forms_length_reg  <= user_length;
      if (forms_pending_reg) begin
        user_search_ok_reg <= search_forms_root(user_cfg, user_ops, user_length);
      end
    end
  end

  assign search_ok = user_search_ok_reg;

endmodule
