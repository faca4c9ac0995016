// ASAP7 RVT flops for make gate-top, in place of the PDK's asap7sc7p5t_SEQ_RVT_TT_220101.v
//
// We use our own models because release 5.052 of Verilator turns the edge
// lines of the PDK's sequential UDPs into blocking assignments, so a netlist
// flop could change before another flop on the same clock edge had sampled it.

module DFFHQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(posedge CLK) Q <= D;
endmodule

module DFFLQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;

  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;

  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;

  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(negedge CLK) Q <= D;
endmodule

// Set wins when both are low, as in the PDK model. Releasing SETN while
// RESETN is still low leaves QN at 0 until the next clock edge, whereas the
// PDK model goes to 1 at once. The TAP netlist ties the unused input high,
// so the case does not arise there.
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D, RESETN, SETN, CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end
endmodule
