// One word step of the SIGNATURE CRC-32, combinational. The serial loop
// takes the word from its top bit down, and synthesis flattens it into one
// XOR matrix.
module cmb_signature_crc (
    signature,
    word,
    signature_next
);

  parameter integer WIDTH = 32;

  localparam integer SIGNATURE_W = 32;
  localparam [SIGNATURE_W-1:0] POLYNOMIAL = 32'h04C1_1DB7;

  input [SIGNATURE_W-1:0] signature;
  input [WIDTH-1:0] word;
  output [SIGNATURE_W-1:0] signature_next;

  reg [SIGNATURE_W-1:0] state;
  reg feedback;
  integer position;

  always @(*) begin
    state = signature;
    for (position = WIDTH - 1; position >= 0; position = position - 1) begin
      feedback = state[SIGNATURE_W-1] ^ word[position];
      state = {state[SIGNATURE_W-2:0], 1'b0} ^ ({SIGNATURE_W{feedback}} & POLYNOMIAL);
    end
  end

  assign signature_next = state;

endmodule
