// OpenOCD over remote_bitbang: IDCODE, REG_ACCESS and one March C- run
module cmb_tb_openocd;

  import cmb_tb_pkg::*;

  localparam int COLLAR_INST = 8;
  localparam int MARCH_C_OPS = 10 * 512;
  localparam int SOCKET_TIMEOUT_MS = 60000;

  initial begin
    int exit_status;
    string result_line;
    string config_path = "dv/tests/cases/openocd_mbist.cfg";
    bit failed = 0;

    if (!$test$plusargs("openocd")) wait (0);
    wait (cmb_tb_top.reset_done);
    void'($value$plusargs("openocd_cfg=%s", config_path));
    cmb_tb_top.u_tap.bitbang_session(config_path, SOCKET_TIMEOUT_MS, exit_status, result_line);
    $display("openocd exit status %0d, result \"%s\"", exit_status, result_line);

    if (exit_status != 0) begin
      $display("TEST FAILED openocd exit status %0d", exit_status);
      failed = 1;
    end
    if (result_line.len() < 17 || result_line.substr(0, 16) != "MBIST RESULT PASS") begin
      $display("TEST FAILED openocd result \"%s\"", result_line);
      failed = 1;
    end
    if (cmb_tb_top.bist_done !== 1'b1 || cmb_tb_top.bist_fail !== 1'b0) begin
      $display("TEST FAILED bist_done %b bist_fail %b", cmb_tb_top.bist_done,
               cmb_tb_top.bist_fail);
      failed = 1;
    end
    if (pin_log[COLLAR_INST].size() != MARCH_C_OPS) begin
      $display("TEST FAILED %0d operations at the pins of instance %0d, expected %0d",
               pin_log[COLLAR_INST].size(), COLLAR_INST, MARCH_C_OPS);
      failed = 1;
    end
    if (cmb_tb_top.u_tap.errors != 0) begin
      $display("TEST FAILED %0d TAP driver errors", cmb_tb_top.u_tap.errors);
      failed = 1;
    end
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
