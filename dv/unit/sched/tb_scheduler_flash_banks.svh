// Flash demand over every bank enable, included in tb_scheduler

// Banks 0 and 1 at weights 3 and 5 in the low bytes of WEIGHT16. Every
// controller runs, so the flash starts whatever its demand.
task automatic flash_bank_demand();
  localparam int unsigned WEIGHT[2] = '{3, 5};

  write_ok(REG_BUDGET, 32'hFFFF);
  write_ok(REG_WEIGHT0 + 12'h40, 32'h0101_0503);
  for (int banks = 0; banks < 4; banks++) begin
    for (int parallel = 0; parallel < 2; parallel++) begin
      int unsigned enabled[2];
      int unsigned demand;

      reset_controllers();
      flash_bank_enable = 2'(banks);
      flash_parallel = parallel[0];
      write_ok(REG_SCHED_CTRL, CTRL_START | CTRL_PARALLEL | 32'h1F00);
      wait_run_end();

      for (int bank = 0; bank < 2; bank++) enabled[bank] = banks[bank] ? WEIGHT[bank] : 0;
      demand = parallel != 0 ? enabled[0] + enabled[1]
                             : (enabled[0] > enabled[1] ? enabled[0] : enabled[1]);
      if (start_count[4] != 1) fail($sformatf("flash not started with banks %b", 2'(banks)));
      expect_read(REG_DEMAND0 + 12'd16, demand);
    end
  end

  flash_bank_enable = 2'b11;
  flash_parallel = 1'b1;
  write_ok(REG_WEIGHT0 + 12'h40, 32'h0101_0101);
endtask
