// Element descriptor of a transparent pass. A prediction pass keeps only the
// element's reads, packed to the front with their own operation indices, so
// the issue stage steps through them as through an ordinary element. A test
// pass keeps the operations and gets the number of empty slots that go in
// front of the first write, so that the collar's base is loaded in time.
module cmb_seq_element (
    input [3:0] op_count,
    input [31:0] ops,
    input predict,
    input test,
    input [2:0] latency,
    output [3:0] slot_count,
    output [31:0] slot_ops,
    output [23:0] slot_operations,
    output [2:0] gap_operation,
    output [3:0] gap_length
);

  localparam integer OPS_PER_ELEMENT = 8;
  localparam integer OP_READ = 0;
  localparam integer INDEX_W = 3;
  localparam [23:0] IDENTITY = {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};

  // The base reaches the collar's write path D = 3 + I + O cycles after the
  // first read
  wire [3:0] base_delay = 4'd3 + {1'b0, latency};

  // Reads and their ranks
  reg [OPS_PER_ELEMENT-1:0] is_read;
  reg [INDEX_W*OPS_PER_ELEMENT-1:0] rank;
  reg [INDEX_W-1:0] earlier_reads;
  reg [3:0] reads;
  integer op;
  integer earlier;

  always @* begin
    for (op = 0; op < OPS_PER_ELEMENT; op = op + 1) begin
      is_read[op] = ops[op*4+OP_READ] && op[3:0] < op_count;
    end
    reads = 4'd0;
    for (op = 0; op < OPS_PER_ELEMENT; op = op + 1) begin
      earlier_reads = {INDEX_W{1'b0}};
      for (earlier = 0; earlier < op; earlier = earlier + 1) begin
        earlier_reads = earlier_reads + {{INDEX_W - 1{1'b0}}, is_read[earlier]};
      end
      rank[op*INDEX_W+:INDEX_W] = earlier_reads;
      reads = reads + {3'd0, is_read[op]};
    end
  end

  // Reads packed to the front
  reg [31:0] packed_ops;
  reg [23:0] packed_operations;
  integer position;

  always @* begin
    packed_ops = 32'd0;
    packed_operations = 24'd0;
    for (position = 0; position < OPS_PER_ELEMENT; position = position + 1) begin
      for (op = 0; op < OPS_PER_ELEMENT; op = op + 1) begin
        if (is_read[op] && rank[op*INDEX_W+:INDEX_W] == position[INDEX_W-1:0]) begin
          packed_ops[position*4+:4] = packed_ops[position*4+:4] | ops[op*4+:4];
          packed_operations[position*INDEX_W+:INDEX_W] =
              packed_operations[position*INDEX_W+:INDEX_W] | op[INDEX_W-1:0];
        end
      end
    end
  end

  // First write
  reg [INDEX_W-1:0] first_write;
  reg has_write;

  always @* begin
    first_write = {INDEX_W{1'b0}};
    has_write = 1'b0;
    for (op = OPS_PER_ELEMENT - 1; op >= 0; op = op - 1) begin
      if (!ops[op*4+OP_READ] && op[3:0] < op_count) begin
        first_write = op[INDEX_W-1:0];
        has_write = 1'b1;
      end
    end
  end

  wire gap_needed = test && has_write && base_delay > {1'b0, first_write};

  assign slot_count = predict ? reads : op_count;
  assign slot_ops = predict ? packed_ops : ops;
  assign slot_operations = predict ? packed_operations : IDENTITY;
  assign gap_operation = first_write;
  assign gap_length = gap_needed ? base_delay - {1'b0, first_write} : 4'd0;

endmodule
