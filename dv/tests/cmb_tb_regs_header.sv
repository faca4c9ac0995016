// The release 1.3 fields of sw/cmb_regs.h against the interface specification
module cmb_tb_regs_header;

  import "DPI-C" function int cmb_regs_value(input string name, output longint value);

  typedef struct {
    string name;
    longint value;
  } field_t;

  // Values from the specification
  field_t fields[$] = '{
      '{"CMB_ID_VALUE", 64'hC3B1_0103},
      '{"CMB_INSTANCES", 66},
      '{"CMB_TYPE_H", 7},
      '{"CMB_WEIGHT_WORDS", 17},
      '{"CMB_WEIGHT_OF(66)", 32'h140},
      '{"CMB_WEIGHT_OF(67)", 32'h140},
      '{"CMB_WEIGHT_SHIFT(66)", 16},
      '{"CMB_WEIGHT_SHIFT(67)", 24},
      '{"CMB_DLOG_DEPTH(0)", 18},
      '{"CMB_DLOG_DEPTH(2)", 17},
      '{"CMB_DLOG_DEPTH(3)", 20},
      '{"CMB_PROGRAM_TCAM", 3},
      '{"CMB_SEQ_STATUS_COLLAR_MASK", 32'h000F_0000},
      '{"CMB_SEQ_STATUS_COLLAR_HIGH", 32'h0080_0000},
      '{"CMB_RING_CTRL_COLLAR_MASK", 32'h0000_000F},
      '{"CMB_RING_CTRL_COLLAR_HIGH", 32'h0000_0080},
      '{"CMB_RESUME_CFG_COLLAR_MASK", 32'h0000_001F},
      '{"CMB_SYN_KEY_COLLAR_MASK", 32'h001F_0000},
      '{"CMB_DLOG_COLLAR_HIGH", 32'h0000_0008},
      '{"CMB_ELEM_CFG_SEARCH", 32'h0100_0000},
      '{"CMB_ELEM_CFG_LATER_MATCH", 32'h0200_0000},
      '{"CMB_PROG_SUMMARY_SEARCH", 32'h0002_0000},
      '{"CMB_PROG_SUMMARY_SEARCH_MASKED", 32'h0004_0000},
      '{"CMB_PROG_SUMMARY_SEARCH_OK", 32'h0008_0000},
      '{"CMB_RES_TYPE_MASK", 64'h7},
      '{"CMB_OP_D0", 4'b1000},
      '{"CMB_OP_D1", 4'b1010},
      '{"CMB_OP_S0", 4'b0101},
      '{"CMB_OP_S1", 4'b0111},
      '{"CMB_OP_N0", 4'b1101},
      '{"CMB_OP_N1", 4'b1111}
  };

  initial begin
    int failures = 0;
    foreach (fields[k]) begin
      longint value;
      if (cmb_regs_value(fields[k].name, value) == 0) begin
        $display("case: %s: expected 'h%0h, seen not defined", fields[k].name, fields[k].value);
        failures++;
      end else if (value != fields[k].value) begin
        $display("case: %s: expected 'h%0h, seen 'h%0h", fields[k].name, fields[k].value, value);
        failures++;
      end
    end
    $display("%0d header values checked", fields.size());
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d header values differ from the specification", failures);
    $finish;
  end

endmodule
