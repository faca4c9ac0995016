// Bound checker for cmb_apb_slave
module cmb_apb_slave_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        m_reg_valid,
    input logic        m_reg_write,
    input logic [15:0] m_reg_addr,
    input logic [31:0] m_reg_wdata,
    input logic        m_reg_done
);

  // Flops start random. The retimed warm reset that we take reaches us one
  // edge after the synchronizer clears, so the checks wait for the second
  // clock edge.
  logic [1:0] clk_edges = 2'b00;
  wire clk_armed = clk_edges[1];

  always_ff @(posedge clk) begin
    clk_edges <= {clk_edges[0], 1'b1};
  end

  // The response flops hold the reset answer into the first cycle after it
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  // Reset answers every transfer, from the flops, one cycle on
  reset_completes_with_error :
  assert property (@(posedge clk) disable iff (!clk_armed) !rst_n |=> pready && pslverr);

  // APB side
  ready_in_access_phase :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n || reset_seen)
                   pready |-> psel && penable);

  partial_strobe_fails :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   psel && penable && pready && pwrite && pstrb != 4'hF |-> pslverr);

  // Register bus side
  access_from_setup_phase :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) $rose(
      m_reg_valid
  ) |-> $past(
      psel && !penable && !(pwrite && pstrb != 4'hF)
  ));

  valid_held_until_done :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n)
                   m_reg_valid && !m_reg_done |=>
                   m_reg_valid && $stable(
      {m_reg_write, m_reg_addr, m_reg_wdata}
  ));

  valid_dropped_after_done :
  assert property (@(posedge clk) disable iff (!clk_armed || !rst_n) m_reg_valid && m_reg_done |=> !m_reg_valid);

  // Cover points of the test plan
  cover_setup_after_reset :
  cover property (@(posedge clk) disable iff (!clk_armed) !rst_n ##1 rst_n && psel && !penable);

endmodule

bind cmb_apb_slave cmb_apb_slave_checker u_cmb_apb_slave_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .m_reg_valid(m_reg_valid),
    .m_reg_write(m_reg_write),
    .m_reg_addr(m_reg_addr),
    .m_reg_wdata(m_reg_wdata),
    .m_reg_done(m_reg_done)
);
