// APB4 master on clk
module cmb_apb_bfm (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  int timeout_cycles = 1000;
  int last_wait_cycles = 0;
  bit check_prdata = 0;
  int errors = 0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // prdata is 0 outside the last cycle of a read
  always @(negedge clk) begin
    if (check_prdata && prdata !== 32'd0 && !(psel && penable && pready && !pwrite)) begin
      $error("cycle %0d: prdata 0x%08h out of a read's end (psel %b penable %b pready %b pwrite %b)",
             cmb_tb_pkg::cycle, prdata, psel, penable, pready, pwrite);
      errors++;
    end
  end

  // Access phase until pready. Outputs are sampled at the falling edge to
  // stay clear of the rising edge that ends the cycle.
  task automatic access_phase(input logic [15:0] addr, output logic [31:0] rdata,
                              output bit error);
    int waits = 0;
    penable <= 1'b1;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits >= timeout_cycles) begin
        $display("TEST FAILED APB transfer to 0x%04h got no pready in %0d cycles", addr, waits);
        errors++;
        break;
      end
    end
    last_wait_cycles = waits;
    rdata = prdata;
    error = pslverr === 1'b1 || pready !== 1'b1;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic setup_phase(input bit write_op, input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strobe);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write_op;
    paddr <= addr;
    pwdata <= write_op ? data : 32'($urandom);
    pstrb <= write_op ? strobe : 4'd0;
    pprot <= 3'($urandom);
  endtask

  // Setup phase in the cycle after the next rising edge
  task automatic transfer(input bit write_op, input logic [15:0] addr, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] rdata, output bit error);
    @(posedge clk);
    setup_phase(write_op, addr, data, strobe);
    @(posedge clk);
    access_phase(addr, rdata, error);
  endtask

  // Two writes, the second set up gap cycles after the first one's access
  // phase ends. With gap 0 its setup phase takes the next cycle, which the
  // ordinary requests never do because each waits for a rising edge of its
  // own.
  task automatic transfer_pair(input logic [15:0] addr, input logic [31:0] data,
                               input logic [15:0] second_addr, input logic [31:0] second_data,
                               input int gap, output bit error, output bit second_error);
    logic [31:0] unused;
    @(posedge clk);
    setup_phase(1'b1, addr, data, 4'hF);
    @(posedge clk);
    access_phase(addr, unused, error);
    repeat (gap) @(posedge clk);
    setup_phase(1'b1, second_addr, second_data, 4'hF);
    @(posedge clk);
    access_phase(second_addr, unused, second_error);
  endtask

  // Requests. Verilator inlines a task at every call site, so the public
  // tasks only post a request and wait, and one process runs the transfers.
  typedef struct {
    bit          setup;
    bit          write_op;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strobe;
    bit          pair;
    logic [15:0] second_addr;
    logic [31:0] second_data;
    int          gap;
  } request_t;

  request_t requests[$];
  int unsigned posted = 0;
  int unsigned served = 0;
  logic [31:0] result_data;
  bit result_error;
  bit result_second_error;

  task automatic post(input request_t request, output logic [31:0] rdata, output bit err);
    int unsigned ticket;
    requests.push_back(request);
    posted++;
    ticket = posted;
    wait (served == ticket);
    rdata = result_data;
    err = result_error;
  endtask

  always begin
    request_t request;
    wait (posted != served);
    request = requests.pop_front();
    if (request.pair)
      transfer_pair(request.addr, request.data, request.second_addr, request.second_data,
                    request.gap, result_error, result_second_error);
    else if (request.setup)
      transfer(request.write_op, request.addr, request.data, request.strobe, result_data,
               result_error);
    else
      do_access_only(request.write_op, request.addr, request.data, result_data, result_error);
    served++;
  end

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    post('{1'b1, 1'b1, addr, data, 4'hF, 1'b0, 16'd0, 32'd0, 0}, unused, err);
  endtask

  task automatic write_strobe(input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strobe, output bit err);
    logic [31:0] unused;
    post('{1'b1, 1'b1, addr, data, strobe, 1'b0, 16'd0, 32'd0, 0}, unused, err);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit err);
    post('{1'b1, 1'b0, addr, 32'd0, 4'd0, 1'b0, 16'd0, 32'd0, 0}, data, err);
  endtask

  task automatic write_pair(input logic [15:0] addr, input logic [31:0] data,
                            input logic [15:0] second_addr, input logic [31:0] second_data,
                            input int gap, output bit err, output bit second_err);
    logic [31:0] unused;
    post('{1'b1, 1'b1, addr, data, 4'hF, 1'b1, second_addr, second_data, gap}, unused, err);
    second_err = result_second_error;
  endtask

  // Access phase with no setup phase before it
  task automatic access_only(input bit write_op, input logic [15:0] addr,
                             input logic [31:0] data, output logic [31:0] rdata, output bit err);
    post('{1'b0, write_op, addr, data, 4'hF, 1'b0, 16'd0, 32'd0, 0}, rdata, err);
  endtask

  task automatic do_access_only(input bit write_op, input logic [15:0] addr,
                                input logic [31:0] data, output logic [31:0] rdata,
                                output bit err);
    @(posedge clk);
    psel <= 1'b1;
    pwrite <= write_op;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write_op ? 4'hF : 4'd0;
    pprot <= 3'($urandom);
    access_phase(addr, rdata, err);
  endtask

endmodule
