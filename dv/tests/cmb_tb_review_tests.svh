// Warm reset against TAP accesses to the repair window, included in cmb_tb_tests

  // A TAP write to the repair window with rst_n asserted `delay` cycles
  // after the window's request cycle. We take that cycle from the register
  // bus, because no pin shows it. Whatever the result, the TAP must report
  // an error exactly when the write had no effect.
  task automatic tap_repair_write_under_rst(string what, bit [15:0] addr, bit [31:0] wdata,
                                            int delay, output bit error);
    fork
      cmb_tb_top.u_tap.reg_write(addr, wdata, error);
      begin
        do @(negedge cmb_tb_top.clk);
        while (!(cmb_tb_top.u_dut.blk_valid[6] && cmb_tb_top.u_dut.blk_write
                 && cmb_tb_top.u_dut.blk_addr == addr[11:0]));
        repeat (1 + delay) @(negedge cmb_tb_top.clk);
        $display("%s: rst_n asserted in cycle %0d", what, cmb_tb_pkg::cycle);
        cmb_tb_top.assert_rst_n();
        repeat (8) @(negedge cmb_tb_top.clk);
        cmb_tb_top.release_rst_n();
      end
    join
    cmb_tb_top.wait_cycles(20);
  endtask

  task automatic test_tap_repair_write_rst();
    bit [31:0] timeout;
    bit [31:0] status;
    bit error;
    use_apb = 1;

    // REPAIR_TIMEOUT, reset one and two cycles after the request
    for (int delay = 0; delay < 2; delay++) begin
      bit [31:0] value = 32'h0000_0100 + delay;
      tap_repair_write_under_rst($sformatf("REPAIR_TIMEOUT, delay %0d", delay), REPAIR_TIMEOUT,
                                 value, delay, error);
      read_reg(REPAIR_TIMEOUT, timeout);
      $display("REPAIR_TIMEOUT write, delay %0d: TAP error %0d, register 0x%0h", delay, error,
               timeout);
      check($sformatf("TAP error of a REPAIR_TIMEOUT write that %s, delay %0d",
                      timeout == value ? "landed" : "did not land", delay), error,
            timeout != value);
    end

    // STORE, reset one cycle after the request. A STORE reported as failed
    // is scanned again by software and programs the fuses twice.
    tap_repair_write_under_rst("STORE", REPAIR_CMD, {28'd0, CMD_STORE}, 0, error);
    read_reg(REPAIR_STATUS, status);
    $display("STORE: TAP error %0d, REPAIR_STATUS 0x%0h", error, status);
    check($sformatf("TAP error of a STORE that was %s", status[11:8] == CMD_STORE ? "accepted"
                    : "not accepted"), error, status[11:8] != CMD_STORE);
    wait_repair_idle_now(20000, status);

    // APPLY, reset one cycle after the request. The TAP answer must agree
    // with whether the command reads back as accepted.
    tap_repair_write_under_rst("APPLY", REPAIR_CMD, {28'd0, CMD_APPLY}, 0, error);
    read_reg(REPAIR_STATUS, status);
    $display("APPLY: TAP error %0d, REPAIR_STATUS 0x%0h", error, status);
    check($sformatf("TAP error of an APPLY that reads back as %s", status[11:8] == CMD_APPLY
                    ? "accepted" : "not accepted"), error, status[11:8] != CMD_APPLY);
  endtask

  `CMB_LISTED_TEST("tap_repair_write_rst", begin repair.power_on(); test_tap_repair_write_rst(); end)
