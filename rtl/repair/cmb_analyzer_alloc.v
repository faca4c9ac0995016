// Cover check and next pick of the analyser's final allocation walk. The
// outputs are zero outside the walk, where the analyser reads none of them.
module cmb_analyzer_alloc (
    walking,
    list_valid,
    list_row,
    list_io,
    free_rows,
    free_cols,
    walk_order,
    walk_letter,
    trial_rows,
    trial_cols,
    trial_row,
    trial_io,
    orders,
    walk_length,
    walk_covered,
    pick,
    pick_column
);

  parameter integer PW = 12;
  parameter integer IO_W = 8;

  localparam integer SLOTS = 8;
  localparam integer SPARES = 2;

  input walking;
  input [SLOTS-1:0] list_valid;
  input [SLOTS*PW-1:0] list_row;
  input [SLOTS*IO_W-1:0] list_io;
  input [1:0] free_rows;
  input [1:0] free_cols;
  input [2:0] walk_order;
  input [2:0] walk_letter;
  input [1:0] trial_rows;
  input [1:0] trial_cols;
  input [SPARES*PW-1:0] trial_row;
  input [SPARES*IO_W-1:0] trial_io;
  output reg [2:0] orders;
  output reg [2:0] walk_length;
  output reg walk_covered;
  output reg [2:0] pick;
  output reg pick_column;

  // Walk orders: bit l is 1 when letter l is C. Orders are listed for each
  // pair of free rows and columns in lexicographic order with R before C.
  // verilog_format: off
  function automatic [3:0] walk_letters;
    input [1:0] rows;
    input [1:0] cols;
    input [2:0] order;
    begin
      case ({rows, cols, order})
        {2'd2, 2'd2, 3'd0}: walk_letters = 4'b1100;
        {2'd2, 2'd2, 3'd1}: walk_letters = 4'b1010;
        {2'd2, 2'd2, 3'd2}: walk_letters = 4'b0110;
        {2'd2, 2'd2, 3'd3}: walk_letters = 4'b1001;
        {2'd2, 2'd2, 3'd4}: walk_letters = 4'b0101;
        {2'd2, 2'd2, 3'd5}: walk_letters = 4'b0011;
        {2'd2, 2'd1, 3'd0}: walk_letters = 4'b0100;
        {2'd2, 2'd1, 3'd1}: walk_letters = 4'b0010;
        {2'd2, 2'd1, 3'd2}: walk_letters = 4'b0001;
        {2'd1, 2'd2, 3'd0}: walk_letters = 4'b0110;
        {2'd1, 2'd2, 3'd1}: walk_letters = 4'b0101;
        {2'd1, 2'd2, 3'd2}: walk_letters = 4'b0011;
        {2'd1, 2'd1, 3'd0}: walk_letters = 4'b0010;
        {2'd1, 2'd1, 3'd1}: walk_letters = 4'b0001;
        {2'd0, 2'd2, 3'd0}: walk_letters = 4'b0011;
        {2'd0, 2'd1, 3'd0}: walk_letters = 4'b0001;
        default:            walk_letters = 4'b0000;
      endcase
    end
  endfunction

  function automatic [2:0] walk_orders;
    input [1:0] rows;
    input [1:0] cols;
    begin
      case ({rows, cols})
        {2'd2, 2'd2}:               walk_orders = 3'd6;
        {2'd2, 2'd1}, {2'd1, 2'd2}: walk_orders = 3'd3;
        {2'd1, 2'd1}:               walk_orders = 3'd2;
        default:                    walk_orders = 3'd1;
      endcase
    end
  endfunction
  // verilog_format: on

  // Coverage of the list by the trial spares, and the next letter
  reg [SLOTS-1:0] uncovered;
  reg [2:0] first_uncovered;
  reg [2:0] first_entry;
  reg [2:0] letter_count;
  reg order_end;
  reg [2:0] letter_order;
  reg [3:0] letters;
  integer j;

  always @* begin
    uncovered = {SLOTS{1'b0}};
    first_uncovered = 3'd0;
    first_entry = 3'd0;
    letter_count = 3'd0;
    order_end = 1'b0;
    letter_order = 3'd0;
    letters = 4'd0;
    orders = 3'd0;
    walk_length = 3'd0;
    walk_covered = 1'b0;
    pick = 3'd0;
    pick_column = 1'b0;
    if (walking) begin
      for (j = 0; j < SLOTS; j = j + 1) begin
        uncovered[j] = list_valid[j]
            && !(trial_rows != 2'd0 && list_row[j*PW+:PW] == trial_row[0+:PW])
            && !(trial_rows == 2'd2 && list_row[j*PW+:PW] == trial_row[PW+:PW])
            && !(trial_cols != 2'd0 && list_io[j*IO_W+:IO_W] == trial_io[0+:IO_W])
            && !(trial_cols == 2'd2 && list_io[j*IO_W+:IO_W] == trial_io[IO_W+:IO_W]);
      end
      for (j = SLOTS - 1; j >= 0; j = j - 1) begin
        if (uncovered[j]) begin
          first_uncovered = j[2:0];
        end
        if (list_valid[j]) begin
          first_entry = j[2:0];
        end
      end

      letter_count = {1'b0, free_rows} + {1'b0, free_cols};
      order_end = walk_letter == letter_count;
      letter_order = order_end ? walk_order + 3'd1 : walk_order;
      letters = walk_letters(free_rows, free_cols, letter_order);

      orders = walk_orders(free_rows, free_cols);
      walk_length = letter_count;
      walk_covered = uncovered == {SLOTS{1'b0}};
      pick = order_end ? first_entry : first_uncovered;
      pick_column = order_end ? letters[0] : letters[walk_letter[1:0]];
    end
  end

endmodule
