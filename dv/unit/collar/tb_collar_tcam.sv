// Behavioural TCAM macro: a single-port read/write port without a bit mask
// and a search port, both behind the same input and output stages
module tb_collar_tcam #(
    parameter int AW         = 8,
    parameter int DW         = 65,
    parameter int KEY_W      = 32,
    parameter int INDEX_W    = 8,
    parameter int IN_STAGES  = 1,
    parameter int OUT_STAGES = 1,
    parameter int SEED       = 1
) (
    input  logic               clk,
    input  logic               me,
    input  logic               we,
    input  logic [     AW-1:0] addr,
    input  logic [     DW-1:0] wdata,
    output logic [     DW-1:0] rdata,
    input  logic               search,
    input  logic [  KEY_W-1:0] key,
    output logic               hit,
    output logic               multi_hit,
    output logic [INDEX_W-1:0] index,
    output int                 protocol_errors
);

  localparam int WORDS = 1 << AW;
  localparam int CARE = KEY_W;
  localparam int VALID = 2 * KEY_W;

  typedef struct packed {
    logic             me;
    logic             we;
    logic [AW-1:0]    addr;
    logic [DW-1:0]    wdata;
    logic             search;
    logic [KEY_W-1:0] key;
  } access_t;

  typedef struct packed {
    logic               hit;
    logic               multi_hit;
    logic [INDEX_W-1:0] index;
  } result_t;

  logic    [DW-1:0] array       [       WORDS];
  access_t          in_pipe     [ IN_STAGES+1];
  logic    [DW-1:0] out_data    [OUT_STAGES+1];
  logic             out_valid   [OUT_STAGES+1];
  result_t          out_result  [OUT_STAGES+1];
  logic             out_searched[OUT_STAGES+1];

  initial begin
    int unsigned state;
    state = SEED;
    protocol_errors = 0;
    for (int word = 0; word < WORDS; word++) begin
      for (int bit_index = 0; bit_index < DW; bit_index++) begin
        state = state * 1103515245 + 12345;
        array[word][bit_index] = state[16];
      end
    end
    for (int stage = 0; stage <= OUT_STAGES; stage++) begin
      out_valid[stage] = 1'b0;
      out_searched[stage] = 1'b0;
    end
    for (int stage = 0; stage <= IN_STAGES; stage++) in_pipe[stage] = '0;
  end

  // An entry matches when it is valid and every cared bit equals the key
  function automatic bit entry_matches(logic [DW-1:0] entry, logic [KEY_W-1:0] search_key);
    if (!entry[VALID]) return 0;
    for (int k = 0; k < KEY_W; k++) begin
      if (entry[CARE+k] && entry[k] !== search_key[k]) return 0;
    end
    return 1;
  endfunction

  function automatic result_t search_array(logic [KEY_W-1:0] search_key);
    result_t result = '0;
    int count = 0;
    for (int word = WORDS - 1; word >= 0; word--) begin
      if (entry_matches(array[word], search_key)) begin
        count++;
        result.index = INDEX_W'(word);
      end
    end
    result.hit = count > 0;
    result.multi_hit = count > 1;
    return result;
  endfunction

  always @(posedge clk) begin
    access_t sampled;
    access_t reach;
    logic    read;
    logic    searched;
    logic    [DW-1:0] read_word;
    result_t result;

    sampled = '{me, we, addr, wdata, search, key};

    // Protocol
    if ($isunknown(me) || $isunknown(we)) begin
      protocol_errors++;
      $display("ERROR at %0t: TCAM unknown me or we", $time);
    end
    if (me && ($isunknown(addr) || int'(addr) >= WORDS)) begin
      protocol_errors++;
      $display("ERROR at %0t: TCAM bad address", $time);
    end
    if (me && we && $isunknown(wdata)) begin
      protocol_errors++;
      $display("ERROR at %0t: TCAM unknown write data", $time);
    end
    if ($isunknown(search) || search && $isunknown(key)) begin
      protocol_errors++;
      $display("ERROR at %0t: TCAM unknown search or key", $time);
    end

    // Input stages
    if (IN_STAGES == 0) begin
      reach = sampled;
    end else begin
      reach = in_pipe[IN_STAGES-1];
      for (int stage = IN_STAGES - 1; stage > 0; stage--) in_pipe[stage] = in_pipe[stage-1];
      in_pipe[0] = sampled;
    end

    // A search does not see a write that reaches the array on its own edge
    searched = reach.search === 1'b1;
    result   = '0;
    if (searched) begin
      result = search_array(reach.key);
    end

    read = 1'b0;
    read_word = '0;
    if (reach.me) begin
      if (reach.we) begin
        array[reach.addr] = reach.wdata;
      end else begin
        read = 1'b1;
        read_word = array[reach.addr];
      end
    end

    // Output stages
    if (OUT_STAGES == 0) begin
      if (read) rdata <= read_word;
      if (searched) {hit, multi_hit, index} <= result;
    end else begin
      if (out_valid[OUT_STAGES-1]) rdata <= out_data[OUT_STAGES-1];
      if (out_searched[OUT_STAGES-1]) {hit, multi_hit, index} <= out_result[OUT_STAGES-1];
      for (int stage = OUT_STAGES - 1; stage > 0; stage--) begin
        out_valid[stage] = out_valid[stage-1];
        out_data[stage] = out_data[stage-1];
        out_searched[stage] = out_searched[stage-1];
        out_result[stage] = out_result[stage-1];
      end
      out_valid[0] = read;
      out_data[0] = read_word;
      out_searched[0] = searched;
      out_result[0] = result;
    end
  end

endmodule
