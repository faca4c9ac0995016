// Bound checker for cmb_ring_node
module cmb_ring_node_checker #(
    parameter int REPAIRABLE = 1,
    parameter int ECC        = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        retimed_rst_n,
    input logic [ 1:0] ring_cmd,
    input logic [ 2:0] ring_reg,
    input logic        test_mode,
    input logic        select_hold_reg,
    input logic        resource_write,
    input logic        signature_clear,
    input logic        prediction_done,
    input logic [31:0] prediction_reg,
    input logic        run_clear,
    input logic        run_ecc,
    input logic        ecc_corrected,
    input logic        ecc_failing,
    input logic [63:0] ecc_image,
    input logic        compare_fail,
    input logic        compare_uncorrectable
);

  localparam logic [1:0] CMD_IDLE = 2'd0;
  localparam logic [1:0] CMD_SHIFT = 2'd2;
  localparam logic [1:0] CMD_UPDATE = 2'd3;
  localparam logic [2:0] REG_SELECT = 3'd0;
  localparam logic [2:0] REG_RESOURCE = 3'd5;
  localparam logic [2:0] REG_PREDICTION = 3'd6;
  localparam logic [2:0] REG_ECC = 3'd7;

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Ring commands
  register_stable_in_scan :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    (ring_cmd == CMD_SHIFT || ring_cmd == CMD_UPDATE) && $past(
      ring_cmd
  ) != CMD_IDLE |-> ring_reg == $past(
      ring_reg
  ));

  // Repair hook
  // The retimed reset decides, so an update in the cycle rst_n falls still lands
  resource_write_legal :
  assert property (@(posedge clk) disable iff (!armed)
    resource_write |-> retimed_rst_n && REPAIRABLE != 0 && ring_cmd == CMD_UPDATE
        && ring_reg == REG_RESOURCE && select_hold_reg && !test_mode);

  no_write_in_test :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    test_mode && ring_cmd == CMD_UPDATE && ring_reg != REG_SELECT |-> !resource_write);

  // The uncorrectable line is a subset of the fail line
  uncorrectable_is_failing :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    compare_uncorrectable |-> compare_fail);

  // ECC register: cleared by an accepted write or an ECC run start, then
  // moved only by events. Counts saturate, and the class field follows valid.
  logic ecc_clear;
  assign ecc_clear = (ring_cmd == CMD_UPDATE && ring_reg == REG_ECC && select_hold_reg
      && !test_mode) || (run_clear && run_ecc);

  if (ECC == 0) begin : g_no_ecc
    ecc_reads_zero :
    assert property (@(posedge clk) disable iff (!armed) ecc_image == '0);
  end else begin : g_ecc
    ecc_cleared :
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
      ecc_clear && !ecc_corrected && !ecc_failing |=> ecc_image == '0);

    ecc_still_without_event :
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !ecc_clear && !ecc_corrected && !ecc_failing |=> $stable(
        ecc_image
    ));

    logic [15:0] corrected_expected;
    logic [15:0] failing_expected;
    assign corrected_expected = ecc_image[15:0] + 16'(ecc_corrected && ecc_image[15:0] != 16'hFFFF);
    assign failing_expected = ecc_image[31:16] + 16'(ecc_failing && ecc_image[31:16] != 16'hFFFF);

    ecc_corrected_count :
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !ecc_clear |=> ecc_image[15:0] == $past(
        corrected_expected
    ));

    ecc_failing_count :
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !ecc_clear |=> ecc_image[31:16] == $past(
        failing_expected
    ));

    ecc_class_with_valid :
    assert property (@(posedge clk) disable iff (!armed)
      ecc_image[32] ? ecc_image[43:42] inside {2'd1, 2'd2} : ecc_image[63:33] == '0);

    ecc_reserved_zero :
    assert property (@(posedge clk) disable iff (!armed) ecc_image[63:61] == '0);
  end

  // PREDICTION changes only at a transparent run start or a prediction pass
  // end, never through the ring
  prediction_read_only :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    !signature_clear && !prediction_done |=> $stable(
      prediction_reg
  ));

endmodule

bind cmb_ring_node cmb_ring_node_checker #(
    .REPAIRABLE(REPAIRABLE),
    .ECC       (ECC)
) u_cmb_ring_node_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .retimed_rst_n        (retimed_rst_n),
    .ring_cmd             (ring_cmd),
    .ring_reg             (ring_reg),
    .test_mode            (test_mode),
    .select_hold_reg      (select_hold_reg),
    .resource_write       (resource_write),
    .signature_clear      (signature_clear),
    .prediction_done      (prediction_done),
    .prediction_reg       (prediction_reg),
    .run_clear            (run_clear),
    .run_ecc              (run_ecc),
    .ecc_corrected        (ecc_corrected),
    .ecc_failing          (ecc_failing),
    .ecc_image            (ecc_image),
    .compare_fail         (compare_fail),
    .compare_uncorrectable(compare_uncorrectable)
);
