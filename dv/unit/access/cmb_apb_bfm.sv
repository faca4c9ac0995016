`timescale 1ps / 1ps
// APB4 driver for the unit testbench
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

  int timeout_cycles = 400;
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

  // Setup phase in the next cycle, unless the caller has just seen a rising
  // edge and asks to start in the current one. Returns the number of access
  // cycles.
  task automatic transfer(input logic write, input logic [15:0] address, input logic [31:0] wdata,
                          input logic [3:0] strobe, input bit start_now, output logic [31:0] rdata,
                          output logic error, output int cycles);
    if (!start_now) @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= wdata;
    pstrb <= strobe;
    pprot <= 3'($urandom);
    @(posedge clk);
    penable <= 1'b1;
    cycles = 0;
    forever begin
      @(negedge clk);
      cycles++;
      if (pready) break;
      if (cycles > timeout_cycles) begin
        $display("TEST FAILED APB transfer to 0x%04h never completed", address);
        errors++;
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write(input logic [15:0] address, input logic [31:0] wdata, output logic error);
    logic [31:0] rdata;
    int cycles;
    transfer(1'b1, address, wdata, 4'hF, 1'b0, rdata, error, cycles);
  endtask

  task automatic read(input logic [15:0] address, output logic [31:0] rdata, output logic error);
    int cycles;
    transfer(1'b0, address, 32'h0, 4'h0, 1'b0, rdata, error, cycles);
  endtask

  // Access phase with no setup phase before it
  task automatic access_only(input logic [15:0] address, output logic error);
    int cycles = 0;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b1;
    pwrite <= 1'b1;
    paddr <= address;
    pwdata <= 32'h5A5A_5A5A;
    pstrb <= 4'hF;
    forever begin
      @(negedge clk);
      cycles++;
      if (pready || cycles > timeout_cycles) break;
    end
    error = pslverr && pready;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

endmodule
