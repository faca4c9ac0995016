// Unit test of the collar's signature CRC at every word width of the chip
module tb_signature_crc;

  localparam int WIDTH_COUNT = 5;
  localparam int WIDTHS[WIDTH_COUNT] = '{32, 64, 72, 128, 144};
  localparam int MAX_WIDTH = 144;
  localparam bit [31:0] POLYNOMIAL = 32'h04C1_1DB7;
  localparam int RANDOM_PAIRS = 500;
  localparam int SERIAL_WORDS = 40;

  typedef bit [MAX_WIDTH-1:0] word_t;

  // One instance per width, each with its own inputs
  logic [31:0] signature[WIDTH_COUNT];
  logic [MAX_WIDTH-1:0] word[WIDTH_COUNT];
  wire [31:0] signature_next[WIDTH_COUNT];

  for (genvar k = 0; k < WIDTH_COUNT; k++) begin : g_crc
    localparam int W = WIDTHS[k];

    cmb_signature_crc #(
        .WIDTH(W)
    ) u_crc (
        .signature     (signature[k]),
        .word          (word[k][W-1:0]),
        .signature_next(signature_next[k])
    );
  end

  // Error counting
  int errors = 0;

  function automatic void error(string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endfunction

  // Serial loop of the SIGNATURE register, one bit a step from the top bit
  function automatic bit [31:0] serial_crc(bit [31:0] state, word_t data, int width);
    for (int i = width - 1; i >= 0; i--) begin
      bit feedback = state[31] ^ data[i];
      state = {state[30:0], 1'b0} ^ (feedback ? POLYNOMIAL : 32'h0);
    end
    return state;
  endfunction

  function automatic word_t ones(int width);
    word_t value = '0;
    for (int i = 0; i < width; i++) value[i] = 1'b1;
    return value;
  endfunction

  function automatic word_t random_word(int width);
    word_t value = '0;
    for (int k = 0; k < MAX_WIDTH; k += 32) value[k+:32] = $urandom;
    for (int i = width; i < MAX_WIDTH; i++) value[i] = 1'b0;
    return value;
  endfunction

  // The module is combinational, so one time step settles it
  task automatic evaluate(int k, bit [31:0] state, word_t data, output bit [31:0] next);
    signature[k] = state;
    word[k] = data;
    #1;
    if ($isunknown(signature_next[k]))
      error($sformatf("width %0d: unknown output for state 'h%08h", WIDTHS[k], state));
    next = signature_next[k];
  endtask

  // Rank of 32 columns over GF(2)
  function automatic int rank32(bit [31:0] columns[32]);
    int rank = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      int pivot = -1;
      for (int c = rank; c < 32; c++)
        if (columns[c][bit_index]) begin
          pivot = c;
          break;
        end
      if (pivot < 0) continue;
      begin
        bit [31:0] swap = columns[rank];
        columns[rank] = columns[pivot];
        columns[pivot] = swap;
      end
      for (int c = 0; c < 32; c++)
        if (c != rank && columns[c][bit_index]) columns[c] ^= columns[rank];
      rank++;
    end
    return rank;
  endfunction

  longint singles = 0;
  longint pairs = 0;
  longint triples = 0;
  longint linear_pairs = 0;
  longint serial_words = 0;

  task automatic check_width(int k);
    int width = WIDTHS[k];
    bit [31:0] state_column[32];
    bit [31:0] word_column[MAX_WIDTH];
    bit [31:0] next;
    bit [31:0] zero_next;
    word_t data;

    // Columns from unit vectors
    evaluate(k, '0, '0, zero_next);
    if (zero_next != 0) error($sformatf("width %0d: zero input gives 'h%08h", width, zero_next));
    for (int j = 0; j < 32; j++) evaluate(k, 32'h1 << j, '0, state_column[j]);
    for (int i = 0; i < width; i++) begin
      data = '0;
      data[i] = 1'b1;
      evaluate(k, '0, data, word_column[i]);
    end

    // Linearity, and the output as the sum of the columns of its set bits
    for (int n = 0; n < RANDOM_PAIRS; n++) begin
      bit [31:0] state_a = $urandom;
      bit [31:0] state_b = $urandom;
      word_t data_a = random_word(width);
      word_t data_b = random_word(width);
      bit [31:0] next_a, next_b, next_sum, from_columns;
      evaluate(k, state_a, data_a, next_a);
      evaluate(k, state_b, data_b, next_b);
      evaluate(k, state_a ^ state_b, data_a ^ data_b, next_sum);
      if (next_sum != (next_a ^ next_b))
        error($sformatf("width %0d: not linear for states 'h%08h and 'h%08h", width, state_a,
                        state_b));
      from_columns = '0;
      for (int j = 0; j < 32; j++) if (state_a[j]) from_columns ^= state_column[j];
      for (int i = 0; i < width; i++) if (data_a[i]) from_columns ^= word_column[i];
      if (from_columns != next_a)
        error($sformatf("width %0d: output 'h%08h, sum of its columns 'h%08h", width, next_a,
                        from_columns));
      linear_pairs++;
    end

    // Against the serial loop, with a few fixed words among the random ones
    for (int n = 0; n < SERIAL_WORDS; n++) begin
      bit [31:0] state = n == 0 ? 32'h0 : n == 1 ? 32'hFFFF_FFFF : $urandom;
      bit [31:0] expected;
      data = n == 0 ? word_t'(1) : n == 1 ? ones(width) :
             n == 2 ? word_t'(1) << (width - 1) : random_word(width);
      expected = serial_crc(state, data, width);
      evaluate(k, state, data, next);
      if (next != expected)
        error($sformatf("width %0d: state 'h%08h word 'h%0h gives 'h%08h, serial loop 'h%08h",
                        width, state, data, next, expected));
      serial_words++;
    end

    // A difference already in the state is never cancelled by the next word
    if (rank32(state_column) != 32)
      error($sformatf("width %0d: the state map has rank %0d", width, rank32(state_column)));

    // No one, two or three word columns sum to zero
    for (int i = 0; i < width; i++) begin
      if (word_column[i] == 0) error($sformatf("width %0d: word bit %0d has no effect", width, i));
      singles++;
    end
    for (int i = 0; i < width; i++)
      for (int j = i + 1; j < width; j++) begin
        if (word_column[i] == word_column[j])
          error($sformatf("width %0d: word bits %0d and %0d cancel", width, i, j));
        pairs++;
      end
    for (int i = 0; i < width; i++)
      for (int j = i + 1; j < width; j++) begin
        bit [31:0] sum = word_column[i] ^ word_column[j];
        for (int m = j + 1; m < width; m++) begin
          if (sum == word_column[m])
            error($sformatf("width %0d: word bits %0d, %0d and %0d cancel", width, i, j, m));
          triples++;
        end
      end
    $display("width %0d: %0d word columns, state map rank %0d", width, width,
             rank32(state_column));
  endtask

  int unsigned seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    foreach (signature[k]) begin
      signature[k] = '0;
      word[k] = '0;
    end
    #1;

    for (int k = 0; k < WIDTH_COUNT; k++) check_width(k);

    $display("RESULT signature CRC at widths 32 64 72 128 144: %0d single, %0d pair and %0d triple errors checked, %0d linearity pairs, %0d words against the serial loop",
             singles, pairs, triples, linear_pairs, serial_words);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
