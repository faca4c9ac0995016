// One word step of the SIGNATURE CRC-32, combinational. We run the serial
// loop once on bit masks at elaboration, which gives for every signature bit
// the set of state and word bits that it XORs, and then build each bit as
// one balanced XOR tree. Written as the plain serial loop on data, synthesis
// keeps a chain as deep as the word.
module cmb_signature_crc (
    signature,
    word,
    signature_next
);

  parameter integer WIDTH = 32;

  localparam integer SIGNATURE_W = 32;
  localparam integer INPUTS = SIGNATURE_W + WIDTH;
  localparam [SIGNATURE_W-1:0] POLYNOMIAL = 32'h04C1_1DB7;

  input [SIGNATURE_W-1:0] signature;
  input [WIDTH-1:0] word;
  output [SIGNATURE_W-1:0] signature_next;

  // Row k holds the inputs of signature bit k, over {signature, word}
  function [SIGNATURE_W*INPUTS-1:0] xor_matrix;
    input integer word_width;
    reg [SIGNATURE_W*INPUTS-1:0] state;
    reg [INPUTS-1:0] feedback;
    integer position;
    integer row;
    begin
      state = {SIGNATURE_W * INPUTS{1'b0}};
      for (row = 0; row < SIGNATURE_W; row = row + 1) begin
        state[row*INPUTS+WIDTH+row] = 1'b1;
      end
      for (position = word_width - 1; position >= 0; position = position - 1) begin
        feedback = state[(SIGNATURE_W-1)*INPUTS+:INPUTS];
        feedback[position] = !feedback[position];
        for (row = SIGNATURE_W - 1; row > 0; row = row - 1) begin
          state[row*INPUTS+:INPUTS] = state[(row-1)*INPUTS+:INPUTS]
              ^ (POLYNOMIAL[row] ? feedback : {INPUTS{1'b0}});
        end
        state[0+:INPUTS] = POLYNOMIAL[0] ? feedback : {INPUTS{1'b0}};
      end
      xor_matrix = state;
    end
  endfunction

  localparam [SIGNATURE_W*INPUTS-1:0] MATRIX = xor_matrix(WIDTH);

  wire [INPUTS-1:0] inputs = {signature, word};
  reg [SIGNATURE_W-1:0] result;
  integer output_bit;

  always @(*) begin
    for (output_bit = 0; output_bit < SIGNATURE_W; output_bit = output_bit + 1) begin
      result[output_bit] = ^(MATRIX[output_bit*INPUTS+:INPUTS] & inputs);
    end
  end

  assign signature_next = result;

endmodule
