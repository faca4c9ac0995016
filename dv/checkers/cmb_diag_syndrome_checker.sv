// Bound checker for cmb_diag_syndrome
module cmb_diag_syndrome_checker #(
    parameter int ENTRIES = 8,
    parameter int KEY_W   = 20
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_reg_valid,
    input logic                     s_reg_done,
    input logic                     s_reg_error,
    input logic                     s_reg_write,
    input logic [             31:0] s_reg_rdata,
    input logic [              3:0] valid_count,
    input logic [      ENTRIES-1:0] entry_valid_reg,
    input logic [ENTRIES*KEY_W-1:0] entry_key_reg,
    input logic [      ENTRIES-1:0] allocate,
    input logic [      ENTRIES-1:0] set_bit,
    input logic                     clear_reg
);

  // From a random initial state the synchronized reset may read released
  // before its first edge, so nothing is checked until a reset has been seen
  logic reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Valid entries
  valid_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) valid_count <= 4'(ENTRIES));

  valid_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(valid_count) == $countones(
      entry_valid_reg
  ));

  // Allocation
  one_allocation :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(allocate));

  allocation_to_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (allocate & entry_valid_reg) == '0);

  allocation_or_update :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) allocate == '0 || set_bit == '0);

  one_update :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(set_bit));

  // An entry keeps its key while it stays valid
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    key_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        entry_valid_reg[entry] && !clear_reg
        |=> $stable(
        entry_key_reg[entry*KEY_W+:KEY_W]
    ));
  end

  // Register port. The two sequences below are checked against registers of
  // the attempts in flight, because each sequence became a state machine
  // that calls into the runtime at every edge. The registers take the sampled
  // values, and the properties fail in the same cycles.
  logic [1:0] request_open = '0;
  logic [1:0] write_pipe = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      request_open <= '0;
      write_pipe   <= '0;
    end else begin
      request_open <= {request_open[0] && !$sampled(s_reg_valid), $sampled(s_reg_valid)};
      write_pipe   <= {write_pipe[0], $sampled(s_reg_valid && s_reg_write)};
    end
  end

  done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_reg_done |=> !s_reg_done);

  done_after_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_reg_done |-> $past(s_reg_valid, 2));

  // s_reg_valid |=> !s_reg_valid ##1 !s_reg_valid
  no_request_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) request_open != '0 |-> !s_reg_valid);

  quiet_between_answers :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !s_reg_done |-> !s_reg_error && s_reg_rdata == '0);

  error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_reg_error |-> s_reg_rdata == '0);

  // s_reg_valid && s_reg_write |-> ##2 s_reg_rdata == '0
  write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_pipe[1] |-> s_reg_rdata == '0);

endmodule

bind cmb_diag_syndrome cmb_diag_syndrome_checker #(
    .ENTRIES(ENTRIES),
    .KEY_W  (KEY_W)
) u_cmb_diag_syndrome_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_reg_valid    (s_reg_valid),
    .s_reg_done     (s_reg_done),
    .s_reg_error    (s_reg_error),
    .s_reg_write    (s_reg_write),
    .s_reg_rdata    (s_reg_rdata),
    .valid_count    (valid_count),
    .entry_valid_reg(entry_valid_reg),
    .entry_key_reg  (entry_key_reg),
    .allocate       (allocate),
    .set_bit        (set_bit),
    .clear_reg      (clear_reg)
);
