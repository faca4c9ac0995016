// Pin driver around one memory model for the model's own testbench
module tb_sram_driver #(
    parameter int INST = 0
) (
    input logic clk
);

  import cmb_tb_pkg::*;
  import tb_sram_request_pkg::*;

  localparam int TYPE = cmb_inst_type(INST);
  localparam int W = cmb_type_width(TYPE);
  localparam int AW = cmb_type_addr_bits(TYPE);
  localparam int IN_STAGES = cmb_type_in_stages(TYPE);
  localparam int LATENCY = IN_STAGES + cmb_type_out_stages(TYPE);
  localparam bit TWO_PORT = cmb_type_two_port(TYPE) != 0;

  logic me = 1'b0;
  logic we = 1'b0;
  logic [AW-1:0] addr = '0;
  logic [AW-1:0] waddr = '0;
  logic [W-1:0] wdata = '0;
  logic [W-1:0] bmask = '1;
  logic [W-1:0] rdata;
  logic test;
  logic [41:0] repair;
  int errors = 0;

  assign test = test_pin[INST];
  assign repair = repair_pins[INST];

  cmb_sram_model #(
      .INST(INST)
  ) u_mem (
      .clk   (clk),
      .me    (me),
      .we    (we),
      .addr  (addr),
      .waddr (waddr),
      .wdata (wdata),
      .bmask (bmask),
      .rdata (rdata),
      .test  (test),
      .repair(repair)
  );

  // Pins for one cycle, from a falling edge; they stay until the next call
  task automatic issue(input bit read, input bit write, input int unsigned read_addr,
                       input int unsigned write_addr, input word_t data, input word_t mask);
    @(negedge clk);
    me = TWO_PORT ? read : (read || write);
    we = write;
    addr = AW'(TWO_PORT || read ? read_addr : write_addr);
    waddr = AW'(write_addr);
    wdata = W'(data);
    bmask = W'(mask);
  endtask

  task automatic idle();
    @(negedge clk);
    me = 1'b0;
    we = 1'b0;
  endtask

  // Read data is taken from the pins LATENCY edges after the sampling edge
  // of the last read and checked against the pin log
  task automatic collect(input int log_index, input int reads, output word_t first,
                         output word_t second);
    repeat (LATENCY) @(negedge clk);
    second = word_t'(rdata);
    first = second;
    if (test !== 1'b1) return;
    for (int k = 0; k < reads; k++) begin
      pin_op_t entry = pin_log[INST][log_index+k];
      if (!entry.has_rdata || entry.rdata_cycle - entry.cycle != longint'(LATENCY)) begin
        $display("TEST FAILED mem %0d log entry %0d: rdata %0d at %0d for cycle %0d", INST,
                 log_index + k, entry.has_rdata, entry.rdata_cycle, entry.cycle);
        errors++;
      end
    end
    first = pin_log[INST][log_index].rdata;
    if (pin_log[INST][log_index+reads-1].rdata !== second) begin
      $display("TEST FAILED mem %0d rdata pins %h, log %h", INST, second,
               pin_log[INST][log_index+reads-1].rdata);
      errors++;
    end
  endtask

  always begin
    request_t request;
    word_t first, second;
    int log_index;
    @(negedge clk);
    if (requests[INST].size() > 0) begin
      request = requests[INST].pop_front();
      log_index = pin_log[INST].size();
      first = '0;
      second = '0;
      case (request.kind)
        REQ_WRITE: begin
          issue(1'b0, 1'b1, 0, request.write_addr, request.data, request.mask);
          idle();

          // Back-door reads and repair changes that follow must see the write
          repeat (IN_STAGES) @(negedge clk);
        end
        REQ_READ: begin
          issue(1'b1, 1'b0, request.read_addr, 0, '0, '0);
          idle();
          collect(log_index, 1, first, second);
        end
        REQ_READ_PAIR: begin
          issue(1'b1, 1'b0, request.read_addr, 0, '0, '0);
          issue(1'b1, 1'b0, request.read_addr, 0, '0, '0);
          idle();
          collect(log_index, 2, first, second);
        end
        REQ_READ_WRITE: begin
          issue(1'b1, 1'b1, request.read_addr, request.write_addr, request.data, request.mask);
          idle();
          collect(log_index, 1, first, second);
        end
        default: begin
          issue(1'b0, 1'b1, 0, request.write_addr, request.data, request.mask);
          issue(1'b1, 1'b0, request.read_addr, 0, '0, '0);
          idle();
          collect(log_index + 1, 1, first, second);
        end
      endcase
      first_result[INST] = first;
      second_result[INST] = second;
      completed[INST]++;
    end
  end

endmodule
