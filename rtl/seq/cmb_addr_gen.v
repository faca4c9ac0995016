// Address generator of the RAM sequencer. A composite index counts the
// element's addresses upward, and we map it to the physical bank, row and
// column of the pass's shape in the element's order, mode and direction.
// Direction down complements the index, which reverses every sequence
// because the sizes are powers of two. The last-address flag is registered
// a step ahead, so the issue control never compares the counter itself.
module cmb_addr_gen (
    input clk,
    input rst_n,

    input [1:0] bank_bits,
    input [3:0] row_bits,
    input [1:0] col_bits,

    input direction,
    input [1:0] order,
    input [1:0] mode,
    input [3:0] stride,

    input restart,
    input advance,

    output [1:0] bank,
    output [9:0] row,
    output [2:0] col,
    output last
);

  localparam integer INDEX_W = 16;
  localparam integer BANK_W = 2;
  localparam integer ROW_W = 10;
  localparam integer COL_W = 3;

  localparam [1:0] ORDER_COLUMN = 2'd1;
  localparam [1:0] ORDER_BANK = 2'd2;
  localparam [1:0] MODE_COMPLEMENT = 2'd1;
  localparam [1:0] MODE_STRIDE = 2'd2;

  reg [INDEX_W-1:0] index_reg;
  reg [INDEX_W-1:0] index_next;
  reg last_reg;
  reg last_next;

  // Dimension sizes in the element's order
  wire [4:0] total_bits = {3'd0, bank_bits} + {1'b0, row_bits} + {3'd0, col_bits};
  wire [INDEX_W-1:0] index_mask = ~({INDEX_W{1'b1}} << total_bits);
  reg [3:0] fast_bits;
  reg [3:0] middle_bits;

  always @* begin
    case (order)
      ORDER_COLUMN: begin
        fast_bits   = {2'd0, col_bits};
        middle_bits = row_bits;
      end
      ORDER_BANK: begin
        fast_bits   = {2'd0, bank_bits};
        middle_bits = row_bits;
      end
      default: begin
        fast_bits   = row_bits;
        middle_bits = {2'd0, col_bits};
      end
    endcase
  end

  // Counter
  always @* begin
    index_next = index_reg;
    last_next  = last_reg;
    if (restart) begin
      index_next = {INDEX_W{1'b0}};
      last_next  = total_bits == 5'd0;
    end else if (advance) begin
      index_next = index_reg + 1'b1;
      last_next  = index_reg == (index_mask & ~{{INDEX_W - 1{1'b0}}, 1'b1});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg <= {INDEX_W{1'b0}};
      last_reg  <= 1'b0;
    end else begin
      index_reg <= index_next;
      last_reg  <= last_next;
    end
  end

  // Composite index. The counter keeps the last pass's index until the next
  // restart, so we mask it to keep the coordinates inside the new shape.
  wire [INDEX_W-1:0] slot = (direction ? ~index_reg : index_reg) & index_mask;
  wire [INDEX_W-1:0] half = slot >> 1;
  reg  [INDEX_W-1:0] composite;

  always @* begin
    if (mode == MODE_COMPLEMENT && slot[0]) begin
      composite = ~half & index_mask;
    end else if (mode == MODE_COMPLEMENT) begin
      composite = half;
    end else begin
      composite = slot;
    end
  end

  // Fast, middle and slow coordinates
  wire [INDEX_W-1:0] fast_mask = ~({INDEX_W{1'b1}} << fast_bits);
  wire [INDEX_W-1:0] middle_mask = ~({INDEX_W{1'b1}} << middle_bits);
  wire [INDEX_W-1:0] fast_linear = composite & fast_mask;
  // Each dimension takes only its own low bits of these
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INDEX_W-1:0] middle = (composite >> fast_bits) & middle_mask;
  wire [INDEX_W-1:0] slow = composite >> (fast_bits + middle_bits);

  // Stride rotates the fast coordinate left within its own bits. The
  // exponent is below fast_bits on every valid collar.
  wire [3:0] stride_back = fast_bits - stride;
  wire [INDEX_W-1:0] fast_rotated = ((fast_linear << stride) | (fast_linear >> stride_back))
      & fast_mask;
  wire [INDEX_W-1:0] fast = mode == MODE_STRIDE ? fast_rotated : fast_linear;
  /* verilator lint_on UNUSEDSIGNAL */

  // Physical coordinate
  reg [BANK_W-1:0] bank_value;
  reg [ROW_W-1:0] row_value;
  reg [COL_W-1:0] col_value;

  always @* begin
    case (order)
      ORDER_COLUMN: begin
        col_value  = fast[COL_W-1:0];
        row_value  = middle[ROW_W-1:0];
        bank_value = slow[BANK_W-1:0];
      end
      ORDER_BANK: begin
        bank_value = fast[BANK_W-1:0];
        row_value  = middle[ROW_W-1:0];
        col_value  = slow[COL_W-1:0];
      end
      default: begin
        row_value  = fast[ROW_W-1:0];
        col_value  = middle[COL_W-1:0];
        bank_value = slow[BANK_W-1:0];
      end
    endcase
  end

  assign bank = bank_value;
  assign row  = row_value;
  assign col  = col_value;
  assign last = last_reg;

endmodule
