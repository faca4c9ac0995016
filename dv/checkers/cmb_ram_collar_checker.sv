// Bound checker for cmb_ram_collar
module cmb_ram_collar_checker #(
    parameter int W        = 144,
    parameter int AW       = 14,
    parameter int DW       = 144,
    parameter int STAGES   = 5,
    parameter int TWO_PORT = 0,
    parameter int BIT_MASK = 1,
    parameter int ECC      = 1,
    parameter int SLICES   = 2,
    parameter int SEARCH   = 0
) (
    input logic          clk,
    input logic          rst_n,
    input logic          tb_valid,
    input logic          tb_write,
    input logic          tb_compare,
    input logic          tb_masked,
    input logic          tb_search,
    input logic          collar_test,
    input logic          collar_active,
    input logic          tb_sigcheck,
    input logic          run_transparent,
    input logic          run_ecc,
    input logic          take_read,
    input logic          take_check,
    input logic          read_valid,
    input logic          check_valid,
    input logic          first_read,
    input logic          compare_valid,
    input logic          check_fail,
    input logic          test_me_reg,
    input logic          test_we_reg,
    input logic          func_me,
    input logic          func_we,
    input logic [AW-1:0] func_addr,
    input logic [AW-1:0] func_waddr,
    input logic [DW-1:0] func_wdata,
    input logic [DW-1:0] func_bmask,
    input logic          mem_me,
    input logic          mem_we,
    input logic [AW-1:0] mem_addr,
    input logic [AW-1:0] mem_waddr,
    input logic [DW-1:0] mem_wdata,
    input logic [DW-1:0] mem_bmask,
    input logic          mem_test,
    input logic          func_search,
    input logic [  31:0] func_key,
    input logic          mem_search,
    input logic [  31:0] mem_key,
    input logic          take_search,
    input logic          compare_search,
    input logic          fail_flag,
    input logic [ W-1:0] fail_bits,
    input logic          fail_uncorrectable,
    input logic          ecc_corrected,
    input logic          ecc_failing,
    input logic          ecc_latent,
    input logic [  63:0] ecc_image
);

  `include "cmb_ecc_code.vh"

  // Checks start at the first edge in reset, because the flops hold random
  // values before it.
  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Reference alignment lines, cleared by reset like the collar's own
  logic [STAGES-1:0] read_line;
  logic [STAGES-1:0] check_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_line  <= '0;
      check_line <= '0;
    end else begin
      read_line  <= {read_line[STAGES-2:0], take_read};
      check_line <= {check_line[STAGES-2:0], take_check};
    end
  end

  // Functional pass-through
  functional_pins :
  assert property (@(posedge clk) disable iff (!armed)
    !mem_test |-> mem_me == func_me && mem_we == func_we && mem_addr == func_addr
        && mem_waddr == func_waddr && mem_wdata == func_wdata && mem_bmask == func_bmask);

  search_pins :
  assert property (@(posedge clk) disable iff (!armed)
    SEARCH != 0 && !mem_test |-> mem_search == func_search && mem_key == func_key);

  if (SEARCH == 0) begin : g_no_search
    no_search_pins :
    assert property (@(posedge clk) disable iff (!armed) mem_search == 1'b0 && mem_key == '0);

    no_search_compare :
    assert property (@(posedge clk) disable iff (!armed) read_valid |-> !compare_search);
  end else begin : g_search
    // A search leaves the read/write port idle, and its key holds until the
    // next search
    search_apart_from_port :
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
      mem_test && mem_search |-> !mem_me && !mem_we);

    key_held :
    assert property (@(posedge clk) disable iff (!armed || !rst_n) mem_test && $past(
        mem_test && !take_search
    ) |-> mem_key == $past(
        mem_key
    ));

    cover_failing_search :
    cover property (@(posedge clk) disable iff (!armed || !rst_n)
      read_valid && compare_search ##1 fail_flag);

    cover_search_pass_through :
    cover property (@(posedge clk) disable iff (!armed || !rst_n) !mem_test && func_search);
  end

  // Test side quiet outside test
  test_pins_only_in_test :
  assert property (@(posedge clk) disable iff (!armed) (test_me_reg || test_we_reg) |-> mem_test);

  // One operation per cycle
  if (TWO_PORT != 0) begin : g_two_port
    one_port_operation :
    assert property (@(posedge clk) disable iff (!armed) !(test_me_reg && test_we_reg));
  end else begin : g_single_port
    write_enables_macro :
    assert property (@(posedge clk) disable iff (!armed) test_we_reg |-> test_me_reg);
  end

  // Test bus legality for this collar
  operation_in_test :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    tb_valid && collar_active |-> collar_test);

  compare_only_reads :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    tb_valid && collar_active && tb_write |-> !tb_compare);

  masked_needs_mask :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    tb_valid && collar_active && tb_masked |-> BIT_MASK != 0 || SEARCH != 0 && tb_search);

  check_is_no_operation :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    tb_sigcheck && collar_active |-> !tb_valid);

  // A transparent write drives every bit
  transparent_write_unmasked :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    mem_test && test_we_reg && run_transparent |-> mem_bmask == '1);

  // Descriptor alignment and compare register
  descriptor_aligned :
  assert property (@(posedge clk) disable iff (!armed) read_valid == read_line[STAGES-1]);

  check_aligned :
  assert property (@(posedge clk) disable iff (!armed) check_valid == check_line[STAGES-1]);

  check_apart_from_reads :
  assert property (@(posedge clk) disable iff (!armed) !(read_valid && check_valid));

  // Failing bits raise the flag, and only a signature check raises it alone
  fail_flag_covers_bits :
  assert property (@(posedge clk) disable iff (!armed) |fail_bits |-> fail_flag);

  fail_flag_alone_from_check :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    fail_flag && fail_bits == '0 |-> $past(
      check_valid
  ));

  // ECC fail lines: the uncorrectable line is a subset of the fail line, and
  // equal to it outside ECC runs
  uncorrectable_fails :
  assert property (@(posedge clk) disable iff (!armed) fail_uncorrectable |-> fail_flag);

  uncorrectable_outside_ecc :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) !$past(
      run_ecc
  ) |-> fail_uncorrectable == fail_flag);

  if (ECC == 0) begin : g_no_ecc
    no_ecc_events :
    assert property (@(posedge clk) disable iff (!armed) !ecc_corrected && !ecc_failing);

    no_ecc_register :
    assert property (@(posedge clk) disable iff (!armed) ecc_image == '0);
  end else begin : g_ecc
    // Every slice of an encoded write is a codeword
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      encoded_write :
      assert property (@(posedge clk) disable iff (!armed || !rst_n)
        mem_test && test_we_reg && $past(
          run_ecc && !run_transparent
      ) |-> cmb_ecc_syndrome(
          mem_wdata[72*slice+:72]
      ) == 8'h00);
    end

    one_class :
    assert property (@(posedge clk) disable iff (!armed) !(ecc_corrected && ecc_failing));

    // Classes of the test plan
    cover_corrected_read :
    cover property (@(posedge clk) disable iff (!armed || !rst_n) ecc_corrected && !ecc_latent);

    cover_failing_read :
    cover property (@(posedge clk) disable iff (!armed || !rst_n) ecc_failing && !ecc_latent);

    cover_latent_corrected :
    cover property (@(posedge clk) disable iff (!armed || !rst_n) ecc_corrected && ecc_latent);

    cover_latent_failing :
    cover property (@(posedge clk) disable iff (!armed || !rst_n) ecc_failing && ecc_latent);

    cover_count_saturated :
    cover property (@(posedge clk) disable iff (!armed || !rst_n)
      ecc_image[15:0] == 16'hFFFF || ecc_image[31:16] == 16'hFFFF);
  end

  // Transparent paths of the test plan
  cover_base_back_to_back :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
    first_read ##1 compare_valid && run_transparent);

  cover_transparent_write :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
    mem_test && test_we_reg && run_transparent);

  cover_check_fail :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) check_fail);

  if (W > DW) begin : g_pad
    fail_bits_padded :
    assert property (@(posedge clk) disable iff (!armed) fail_bits[W-1:DW] == '0);
  end

endmodule

bind cmb_ram_collar cmb_ram_collar_checker #(
    .W       (W),
    .AW      (AW),
    .DW      (DW),
    .STAGES  (STAGES),
    .TWO_PORT(TWO_PORT),
    .BIT_MASK(BIT_MASK),
    .ECC     (ECC),
    .SLICES  (SLICES),
    .SEARCH  (SEARCH)
) u_cmb_ram_collar_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .tb_valid          (tb_valid),
    .tb_write          (tb_write),
    .tb_compare        (tb_compare),
    .tb_masked         (tb_masked),
    .tb_search         (tb_search),
    .collar_test       (collar_test),
    .collar_active     (collar_active),
    .tb_sigcheck       (tb_sigcheck),
    .run_transparent   (run_transparent),
    .run_ecc           (run_ecc),
    .take_read         (take_read),
    .take_check        (take_check),
    .read_valid        (read_valid),
    .check_valid       (check_valid),
    .first_read        (first_read),
    .compare_valid     (compare_valid),
    .check_fail        (check_fail),
    .test_me_reg       (test_me_reg),
    .test_we_reg       (test_we_reg),
    .func_me           (func_me),
    .func_we           (func_we),
    .func_addr         (func_addr),
    .func_waddr        (func_waddr),
    .func_wdata        (func_wdata),
    .func_bmask        (func_bmask),
    .mem_me            (mem_me),
    .mem_we            (mem_we),
    .mem_addr          (mem_addr),
    .mem_waddr         (mem_waddr),
    .mem_wdata         (mem_wdata),
    .mem_bmask         (mem_bmask),
    .mem_test          (mem_test),
    .func_search       (func_search),
    .func_key          (func_key),
    .mem_search        (mem_search),
    .mem_key           (mem_key),
    .take_search       (take_search),
    .compare_search    (compare_search),
    .fail_flag         (fail_flag),
    .fail_bits         (fail_bits),
    .fail_uncorrectable(fail_uncorrectable),
    .ecc_corrected     (ecc_corrected),
    .ecc_failing       (ecc_failing),
    .ecc_latent        (ecc_latent),
    .ecc_image         (u_ring_node.ecc_image)
);
