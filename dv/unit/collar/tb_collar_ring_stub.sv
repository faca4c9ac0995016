// Ring segment of a collar that is never selected: select stage and bypass
module tb_collar_ring_stub (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [1:0] ring_cmd,
    input  logic       ring_si,
    output logic       ring_so
);

  logic select_hold;
  logic select_stage;
  logic bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_hold  <= 1'b0;
      select_stage <= 1'b0;
      bypass       <= 1'b0;
    end else begin
      case (ring_cmd)
        2'd1: begin
          select_stage <= select_hold;
          bypass       <= 1'b0;
        end
        2'd2: begin
          select_stage <= ring_si;
          bypass       <= select_stage;
        end
        2'd3: select_hold <= select_stage;
        default: ;
      endcase
    end
  end

  assign ring_so = bypass;

endmodule
