// Behavioural SRAM macro with input and output stages, single-port or 1R1W
module tb_collar_sram #(
    parameter int AW         = 14,
    parameter int DW         = 144,
    parameter int IN_STAGES  = 2,
    parameter int OUT_STAGES = 1,
    parameter int TWO_PORT   = 0,
    parameter int BIT_MASK   = 1,
    parameter int SEED       = 1
) (
    input  logic          clk,
    input  logic          me,
    input  logic          we,
    input  logic [AW-1:0] addr,
    input  logic [AW-1:0] waddr,
    input  logic [DW-1:0] wdata,
    input  logic [DW-1:0] bmask,
    output logic [DW-1:0] rdata,
    output int            protocol_errors
);

  localparam int WORDS = 1 << AW;

  typedef struct packed {
    logic          me;
    logic          we;
    logic [AW-1:0] addr;
    logic [AW-1:0] waddr;
    logic [DW-1:0] wdata;
    logic [DW-1:0] bmask;
  } access_t;

  logic    [DW-1:0] array    [       WORDS];
  access_t          in_pipe  [ IN_STAGES+1];
  logic    [DW-1:0] out_data [OUT_STAGES+1];
  logic             out_valid[OUT_STAGES+1];

  // Random contents, so a read of an unwritten word shows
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
    for (int stage = 0; stage <= OUT_STAGES; stage++) out_valid[stage] = 1'b0;
    for (int stage = 0; stage <= IN_STAGES; stage++) in_pipe[stage] = '0;
  end

  function automatic logic [DW-1:0] masked_write(logic [DW-1:0] old_word, logic [DW-1:0] data,
                                                 logic [DW-1:0] mask);
    return (old_word & ~mask) | (data & mask);
  endfunction

  always @(posedge clk) begin
    access_t sampled;
    access_t reach;
    logic    read;
    logic    [DW-1:0] read_word;

    sampled = '{me, we, addr, waddr, wdata, bmask};

    // Protocol
    if ($isunknown(me) || $isunknown(we)) begin
      protocol_errors++;
      $display("ERROR at %0t: SRAM unknown me or we", $time);
    end
    if (me && ($isunknown(addr) || int'(addr) >= WORDS)) begin
      protocol_errors++;
      $display("ERROR at %0t: SRAM bad read address", $time);
    end

    // Input stages
    if (IN_STAGES == 0) begin
      reach = sampled;
    end else begin
      reach = in_pipe[IN_STAGES-1];
      for (int stage = IN_STAGES - 1; stage > 0; stage--) in_pipe[stage] = in_pipe[stage-1];
      in_pipe[0] = sampled;
    end

    // Array: a read of the word written on this edge returns the old data
    read = 1'b0;
    read_word = '0;
    if (TWO_PORT != 0) begin
      if (reach.me) begin
        read = 1'b1;
        read_word = array[reach.addr];
      end
      if (reach.we) array[reach.waddr] = reach.wdata;
    end else if (reach.me) begin
      if (reach.we) begin
        array[reach.addr] =
            masked_write(array[reach.addr], reach.wdata, BIT_MASK != 0 ? reach.bmask : '1);
      end else begin
        read = 1'b1;
        read_word = array[reach.addr];
      end
    end

    // Output stages
    if (OUT_STAGES == 0) begin
      if (read) rdata <= read_word;
    end else begin
      if (out_valid[OUT_STAGES-1]) rdata <= out_data[OUT_STAGES-1];
      for (int stage = OUT_STAGES - 1; stage > 0; stage--) begin
        out_valid[stage] = out_valid[stage-1];
        out_data[stage]  = out_data[stage-1];
      end
      out_valid[0] = read;
      out_data[0]  = read_word;
    end
  end

endmodule
