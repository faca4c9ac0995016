`timescale 1ps / 1ps
// Register blocks behind the arbiter, with counted side effects
module cmb_access_block_model #(
    parameter int BLOCK_COUNT = 7,
    // Windows that reset on the retimed reset, as the repair window does
    parameter logic [BLOCK_COUNT-1:0] RETIMED_BLOCKS = '0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      retimed_rst_n,
    input  logic [   BLOCK_COUNT-1:0] blk_valid,
    input  logic                      blk_write,
    input  logic [              11:0] blk_addr,
    input  logic [              31:0] blk_wdata,
    output logic [   BLOCK_COUNT-1:0] blk_done,
    output logic [   BLOCK_COUNT-1:0] blk_error,
    output logic [BLOCK_COUNT*32-1:0] blk_rdata
);

  // Each window holds 64 plain registers from offset 0x000, a pop register
  // that counts writes and reads back the count, a read-only identification
  // word, and one offset that never answers. Any other offset answers with
  // error. The effect of an access lands with its done pulse, so a reset that
  // cancels the access leaves no trace.
  localparam int REGISTER_COUNT = 64;
  localparam logic [11:0] OFFSET_POP = 12'h100;
  localparam logic [11:0] OFFSET_ID = 12'h104;
  localparam logic [11:0] OFFSET_HANG = 12'h800;
  localparam logic [31:0] ID_BASE = 32'hB10C_0000;

  int min_latency = 1;
  int max_latency = 8;

  logic [31:0] registers[BLOCK_COUNT][REGISTER_COUNT];
  int pops[BLOCK_COUNT];
  int performed[BLOCK_COUNT];
  int requests = 0;

  bit busy = 0;
  int countdown;
  int block;
  logic write;
  logic [11:0] offset;
  logic [31:0] wdata;

  function automatic int block_index(logic [BLOCK_COUNT-1:0] onehot);
    for (int index = 0; index < BLOCK_COUNT; index++) begin
      if (onehot[index]) return index;
    end
    return -1;
  endfunction

  initial begin
    for (int index = 0; index < BLOCK_COUNT; index++) begin
      pops[index] = 0;
      performed[index] = 0;
      for (int word = 0; word < REGISTER_COUNT; word++) begin
        registers[index][word] = 32'h0;
      end
    end
  end

  // Perform one access
  task automatic perform(output logic error, output logic [31:0] rdata);
    error = 1'b0;
    rdata = 32'h0;
    performed[block]++;
    if (offset < 12'(REGISTER_COUNT * 4) && offset[1:0] == 2'b00) begin
      if (write) registers[block][offset[7:2]] = wdata;
      else rdata = registers[block][offset[7:2]];
    end else if (offset == OFFSET_POP) begin
      if (write) pops[block]++;
      else rdata = pops[block];
    end else if (offset == OFFSET_ID && !write) begin
      rdata = ID_BASE | block;
    end else begin
      error = 1'b1;
    end
  endtask

  function automatic bit in_reset(int index);
    return RETIMED_BLOCKS[index] ? !retimed_rst_n : !rst_n;
  endfunction

  always @(posedge clk) begin
    logic error;
    logic [31:0] rdata;
    blk_done  <= '0;
    blk_error <= '0;
    if (busy && in_reset(block)) busy = 0;
    if (blk_valid != '0 && !in_reset(block_index(blk_valid))) begin
      if ($countones(blk_valid) != 1 || busy) begin
        $display("TEST FAILED block model: valid 0x%0h while busy %0d", blk_valid, busy);
        $finish;
      end
      requests++;
      block  = block_index(blk_valid);
      write  = blk_write;
      offset = blk_addr;
      wdata  = blk_wdata;
      if (offset != OFFSET_HANG) begin
        busy = 1;
        countdown = $urandom_range(max_latency, min_latency);
      end
    end
    if (busy) begin
      countdown--;
      if (countdown == 0) begin
        busy = 0;
        perform(error, rdata);
        blk_done[block] <= 1'b1;
        blk_error[block] <= error;
        blk_rdata <= '0;
        blk_rdata[block*32+:32] <= error ? 32'hDEAD_BEEF : rdata;
      end
    end
  end

endmodule
