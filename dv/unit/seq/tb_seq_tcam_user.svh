// TCAM sequence as a user program, included in tb_seq_env

// Program 3 is taken whole, so the form rules of the program summary judge
// every one of its search elements. It must be valid on type H, read the
// same PROG_SUMMARY and run the same passes as program 3.
task automatic test_tcam_user_program();
  logic [25:0] cfg[16] = '{
      26'h000_0001, 26'h000_0002, 26'h000_0002, 26'h000_0012,
      26'h000_0012, 26'h000_0001, 26'h100_0001, 26'h300_0012,
      26'h300_0002, 26'h100_0001, 26'h300_0002, 26'h100_0001,
      26'h300_0012, 26'h300_0012, 26'h300_0002, 26'h100_0013
  };
  logic [31:0] ops[16] = '{
      32'h000, 32'h025, 32'h007, 32'h025, 32'h007, 32'h005, 32'h00D, 32'h07A,
      32'h007, 32'h00D, 32'h025, 32'h00F, 32'h050, 32'h072, 32'h007, 32'h072
  };
  logic [31:0] value;

  for (int e = 0; e < 16; e++) write_element(e, cfg[e], ops[e]);
  write_length(16);
  for (int variant = 0; variant < 2; variant++) begin
    configure(2, variant, all_enable());
    reg_read(PROG_SUMMARY, value);
    check(value == 32'h000E_0F00, $sformatf("TCAM user program PROG_SUMMARY 0x%08h", value));
    run_checked();
    check(expected_test == tcam_collars(), $sformatf("TCAM user program tested %h", expected_test));
    foreach (passes[i]) begin
      check(passes[i].mem_type == TYPE_H && passes[i].count == 7168, $sformatf(
            "TCAM user program pass of type %0d, %0d slots", passes[i].mem_type, passes[i].count));
    end
  end
endtask

// The same element is an up form at A = 1 and breaks the forms at A = 0, so
// search_ok and the H collars follow PROG_LENGTH alone
task automatic test_tcam_user_length();
  logic [31:0] value;
  int lengths[3] = '{2, 3, 2};
  collars_t enabled;

  configure(2, 0, search_enable());
  enabled = collars_t'(collar_enable);
  write_length(3);
  write_element(0, 26'h000_0001, 32'h002);
  write_element(1, 26'h300_0002, 32'h007);
  write_element(2, 26'h300_0002, 32'h007);
  reg_read(PROG_SUMMARY, value);
  check(value[17] && !value[19], $sformatf("TCAM length 3 PROG_SUMMARY 0x%08h", value));

  // Length writes only
  foreach (lengths[i]) begin
    write_length(lengths[i]);
    reg_read(PROG_SUMMARY, value);
    check(value[17] && value[19] == (lengths[i] == 2), $sformatf(
          "TCAM length %0d PROG_SUMMARY 0x%08h", lengths[i], value));
    run_checked();
    if (lengths[i] == 2) reg_expect(INVALID_MAP, 32'(enabled & ~tcam_collars()));
    else reg_expect(INVALID_MAP, 32'(enabled));
  end
endtask
