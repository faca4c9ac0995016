// Diagnosis capture tests, included in cmb_tb_tests

task automatic diag_test(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
