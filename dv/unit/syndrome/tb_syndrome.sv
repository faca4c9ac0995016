// Unit test of the March syndrome table against a model of its rules
module tb_syndrome;

  localparam realtime HALF_PERIOD = 1.111ns;
  localparam int ENTRIES = 8;
  localparam int DEFAULT_CYCLES = 40000;
  localparam logic [31:0] RANGE_RESET = 32'hFFFF_0000;
  localparam logic [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  initial forever #(HALF_PERIOD) clk = ~clk;

  // Device under test
  logic s_reg_valid = 1'b0;
  logic s_reg_write = 1'b0;
  logic [11:0] s_reg_addr = '0;
  logic [31:0] s_reg_wdata = '0;
  wire s_reg_done;
  wire s_reg_error;
  wire [31:0] s_reg_rdata;
  logic cfg_locked = 1'b0;
  logic run_clear = 1'b0;
  logic program_long = 1'b0;
  logic present_valid = 1'b0;
  logic [4:0] present_collar = '0;
  logic [15:0] present_address = '0;
  logic [7:0] present_index = '0;

  cmb_diag_syndrome u_syndrome (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_reg_valid    (s_reg_valid),
      .s_reg_write    (s_reg_write),
      .s_reg_addr     (s_reg_addr),
      .s_reg_wdata    (s_reg_wdata),
      .s_reg_done     (s_reg_done),
      .s_reg_error    (s_reg_error),
      .s_reg_rdata    (s_reg_rdata),
      .cfg_locked     (cfg_locked),
      .run_clear      (run_clear),
      .program_long   (program_long),
      .present_valid  (present_valid),
      .present_collar (present_collar),
      .present_address(present_address),
      .present_index  (present_index),
      .syn_overflow   ()
  );

  // Statistics, so a run that never reaches a case fails
  int unsigned seen_hit;
  int unsigned seen_allocate;
  int unsigned seen_overflow;
  int unsigned seen_outside;
  int unsigned seen_late;
  int unsigned seen_back_to_back;
  int unsigned seen_clear;
  int unsigned seen_range_write;
  int unsigned seen_locked_write;
  int unsigned seen_error;
  int unsigned seen_reads;
  int unsigned seen_full_read;
  int unsigned seen_reset;
  int unsigned seen_first_cycle_access;
  int unsigned seen_overflow_saturated;
  int unsigned seen_outside_saturated;
  logic        saturation_armed = 1'b0;

  // Model of the table
  typedef struct {
    logic        valid;
    logic [4:0]  collar;
    logic [15:0] address;
    logic [63:0] bits;
  } entry_t;

  entry_t        model_entry          [ENTRIES];
  logic   [31:0] model_range;
  logic   [31:0] model_overflow_count;
  logic   [31:0] model_outside_count;
  logic          model_overflow;
  logic          model_long;
  logic          model_late;

  function automatic void model_reset();
    model_clear(1'b0);
    model_range = RANGE_RESET;
  endfunction

  function automatic void model_clear(input logic long_program);
    foreach (model_entry[e]) model_entry[e] = '{1'b0, 4'd0, 16'd0, 64'd0};
    model_overflow_count = 0;
    model_outside_count  = 0;
    model_overflow       = 1'b0;
    model_long           = long_program;
    model_late           = 1'b0;
  endfunction

  function automatic logic [31:0] saturate(input logic [31:0] count);
    return count == COUNT_MAX ? count : count + 1;
  endfunction

  function automatic void model_present(input logic [4:0] collar, input logic [15:0] address,
                                        input logic [7:0] index);
    int free;
    if (index >= 64) begin
      model_late = 1'b1;
      seen_late++;
      return;
    end
    if (address < model_range[15:0] || address > model_range[31:16]) begin
      if (model_outside_count == COUNT_MAX) seen_outside_saturated++;
      model_outside_count = saturate(model_outside_count);
      seen_outside++;
      return;
    end
    foreach (model_entry[e]) begin
      if (model_entry[e].valid && model_entry[e].collar == collar
          && model_entry[e].address == address) begin
        model_entry[e].bits[index] = 1'b1;
        seen_hit++;
        return;
      end
    end
    free = -1;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!model_entry[e].valid) free = e;
    end
    if (free < 0) begin
      model_overflow = 1'b1;
      if (model_overflow_count == COUNT_MAX) seen_overflow_saturated++;
      model_overflow_count = saturate(model_overflow_count);
      seen_overflow++;
      return;
    end
    model_entry[free] = '{1'b1, collar, address, 64'd0};
    model_entry[free].bits[index] = 1'b1;
    seen_allocate++;
  endfunction

  function automatic logic [3:0] model_count();
    int count = 0;
    foreach (model_entry[e]) count += int'(model_entry[e].valid);
    return 4'(count);
  endfunction

  function automatic logic model_mapped(input logic [11:0] addr);
    if (addr[11:8] != 4'hA || addr[1:0] != 2'b00) return 1'b0;
    return addr[7:0] < 8'h90;
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] addr);
    int e;
    if (addr[7:0] >= 8'h80) begin
      case (addr[7:0])
        8'h80:   return {21'd0, model_late, model_long, model_overflow, 4'd0, model_count()};
        8'h84:   return model_overflow_count;
        8'h88:   return model_outside_count;
        default: return model_range;
      endcase
    end
    e = int'(addr[6:4]);
    if (!model_entry[e].valid) return 32'd0;
    case (addr[3:2])
      2'd0: return model_entry[e].bits[31:0];
      2'd1: return model_entry[e].bits[63:32];
      2'd2: return {1'b1, 10'd0, model_entry[e].collar, model_entry[e].address};
      default: return 32'd0;
    endcase
  endfunction

  // Test controls
  string test_name;
  int unsigned cycles;
  int unsigned seed;
  int unsigned reset_rate;
  int unsigned clear_rate;
  int unsigned present_rate;
  int unsigned errors;

  task automatic fail(input string reason);
    $display("TEST FAILED %s (cycle %0d)", reason, cycle);
    $finish;
  endtask

  // Keys come from a small pool, so the table fills and entries are hit.
  // Collars 16 and 17 share their low bits with 0 and 1.
  logic [ 4:0] pool_collar [12];
  logic [15:0] pool_address[12];

  function automatic void draw_pool();
    foreach (pool_collar[k]) begin
      case ($urandom_range(0, 4))
        3: pool_collar[k] = 5'd16;
        4: pool_collar[k] = 5'd17;
        default: pool_collar[k] = 5'($urandom_range(0, 2));
      endcase
      pool_address[k] = ($urandom_range(0, 3) == 0) ? 16'($urandom) : 16'($urandom_range(0, 15));
    end
    pool_address[11] = 16'hFFFF;
    pool_address[10] = 16'h0000;
  endfunction

  function automatic logic [31:0] draw_range();
    logic [15:0] low;
    logic [15:0] high;
    case ($urandom_range(
        0, 5
    ))
      0: return RANGE_RESET;
      1: return 32'h0000_FFFF;
      2: begin
        low  = 16'($urandom_range(0, 15));
        high = 16'($urandom_range(0, 15));
        return {high, low};
      end
      3: return {16'($urandom_range(0, 15)), 16'($urandom_range(0, 15))};
      4: return 32'h0000_0001;
      default: return {16'hFFFF, 16'($urandom_range(0, 8))};
    endcase
  endfunction

  function automatic logic [11:0] draw_address();
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3: return {4'hA, 1'b0, 3'($urandom), 2'($urandom), 2'b00};
      4, 5: return {4'hA, 4'h8, 2'($urandom), 2'b00};
      6: return {4'hA, 8'($urandom_range(8'h90, 8'hFC)) & 8'hFC};
      7: return {4'hA, 8'($urandom)};
      8: return {4'($urandom), 8'($urandom)};
      default: return 12'hA8C;
    endcase
  endfunction

  // Expected answer of the request in flight
  logic                   outstanding;
  longint unsigned        request_cycle;
  logic                   expected_error;
  logic            [31:0] expected_rdata;
  logic            [11:0] request_addr;
  int unsigned            gap;
  logic                   after_reset;
  logic                   reset_edge = 1'b1;

  logic            [ 4:0] last_collar;
  logic            [15:0] last_address;
  logic                   last_valid;

  always @(posedge clk) begin
    logic write_accepted;
    logic [31:0] range_before;
    cycle <= cycle + 1;

    if (!rst_n) begin
      // Reset of the table and of the request in flight
      model_reset();
      outstanding = 1'b0;
      after_reset = 1'b1;
      last_valid  = 1'b0;
      gap         = 0;
      if (s_reg_done && !reset_edge) fail("done during reset");
      reset_edge = 1'b0;
    end else begin
      reset_edge = 1'b1;

      // Answer
      if (s_reg_done) begin
        if (!outstanding) fail("done without a request");
        if (cycle - request_cycle != 2) begin
          fail($sformatf("done %0d cycles after its request", cycle - request_cycle));
        end
        if (s_reg_error !== expected_error) begin
          fail($sformatf(
               "access to %h: error %b, expected %b", request_addr, s_reg_error, expected_error));
        end
        if (s_reg_rdata !== expected_rdata) begin
          fail($sformatf(
               "access to %h: data %h, expected %h", request_addr, s_reg_rdata, expected_rdata));
        end
        outstanding = 1'b0;
        gap = $urandom_range(0, 3);
      end else if (s_reg_error || s_reg_rdata != 32'd0) begin
        fail("error or data without done");
      end
      if (outstanding && cycle - request_cycle > 2) fail("no done");

      // Request of this cycle, answered from the state before it
      write_accepted = 1'b0;
      if (s_reg_valid) begin
        if (after_reset) seen_first_cycle_access++;
        outstanding   = 1'b1;
        request_cycle = cycle;
        request_addr  = s_reg_addr;
        if (!model_mapped(s_reg_addr)) begin
          expected_error = 1'b1;
        end else if (s_reg_write) begin
          expected_error = s_reg_addr[7:0] != 8'h8C || cfg_locked;
          write_accepted = !expected_error;
          if (s_reg_addr[7:0] == 8'h8C && cfg_locked) seen_locked_write++;
        end else begin
          expected_error = 1'b0;
        end
        expected_rdata = s_reg_write || expected_error ? 32'd0 : model_read(s_reg_addr);
        if (expected_error) seen_error++;
        if (!s_reg_write && !expected_error) begin
          seen_reads++;
          if (s_reg_addr[7:0] == 8'h80 && model_count() == 4'd8) seen_full_read++;
        end
      end
      after_reset = 1'b0;

      // Events of this cycle: range write, presentation, then clear
      if (write_accepted) begin
        model_range = s_reg_wdata;
        seen_range_write++;
      end
      if (present_valid) begin
        if (last_valid && last_collar == present_collar && last_address == present_address) begin
          seen_back_to_back++;
        end
        model_present(present_collar, present_address, present_index);
      end
      last_valid   = present_valid;
      last_collar  = present_collar;
      last_address = present_address;
      if (run_clear) begin
        model_clear(program_long);
        seen_clear++;
      end
    end

    // Stimulus for the next cycle
    s_reg_valid   <= 1'b0;
    present_valid <= 1'b0;
    run_clear     <= 1'b0;
    program_long  <= 1'($urandom);
    if ($urandom_range(0, 99) == 0) cfg_locked <= ~cfg_locked;

    // Requests and presentations go on during reset, where the table must
    // ignore them, so some land in the first cycle after it
    begin
      if ($urandom_range(0, 99) < present_rate) begin
        int k;
        present_valid <= 1'b1;
        present_index <= ($urandom_range(
            0, 19
        ) == 0) ? 8'($urandom_range(
            64, 255
        )) : 8'($urandom_range(
            0, 63
        ));
        if (present_valid && $urandom_range(0, 3) == 0) begin
          present_collar  <= present_collar;
          present_address <= present_address;
        end else begin
          k = $urandom_range(0, 11);
          present_collar  <= pool_collar[k];
          present_address <= pool_address[k];
        end
      end
      if ($urandom_range(0, 999) < clear_rate) begin
        run_clear <= 1'b1;
        if ($urandom_range(0, 1) == 0) draw_pool();
      end
      if (!outstanding) begin
        if (gap > 0) begin
          gap--;
        end else begin
          s_reg_valid <= 1'b1;
          s_reg_addr  <= draw_address();
          s_reg_write <= $urandom_range(0, 4) == 0;
          s_reg_wdata <= ($urandom_range(0, 3) == 0) ? $urandom : draw_range();
        end
      end
    end
  end

  // Counts start near the top, so both saturate within the run. We wait for a
  // cycle with nothing in the presentation stage, because the model has
  // already taken that stage's read.
  task automatic saturate_counts();
    do @(negedge clk); while (u_syndrome.present_valid_reg || u_syndrome.clear_reg);
    u_syndrome.overflow_count_reg = COUNT_MAX - 1;
    u_syndrome.outside_count_reg  = COUNT_MAX - 1;
    model_overflow_count          = COUNT_MAX - 1;
    model_outside_count           = COUNT_MAX - 1;
    saturation_armed              = 1'b1;
  endtask

  // Reset driver
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DEFAULT_CYCLES;
    void'($urandom(seed));
    present_rate = 40;
    clear_rate   = 4;
    reset_rate   = 0;
    case (test_name)
      "random": ;
      "reset":  reset_rate = 2;
      "dense": begin
        present_rate = 95;
        clear_rate   = 1;
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    draw_pool();
    gap = 0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(posedge clk);
      if (rst_n && c % (cycles / 8) == cycles / 16) saturate_counts();
      if (rst_n && $urandom_range(0, 999) < reset_rate) begin
        rst_n <= 1'b0;
        seen_reset++;
      end else if (!rst_n && $urandom_range(0, 2) == 0) begin
        rst_n <= 1'b1;
      end
    end
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    $display("hits %0d, allocations %0d, overflows %0d, outside %0d, past 63 %0d", seen_hit,
             seen_allocate, seen_overflow, seen_outside, seen_late);
    $display("same word back to back %0d, clears %0d, range writes %0d, locked writes %0d",
             seen_back_to_back, seen_clear, seen_range_write, seen_locked_write);
    $display("reads %0d, full-table status reads %0d, errors %0d", seen_reads, seen_full_read,
             seen_error);
    $display("saturated overflow counts %0d, saturated outside counts %0d",
             seen_overflow_saturated, seen_outside_saturated);
    $display("resets %0d, first-cycle accesses %0d", seen_reset, seen_first_cycle_access);
    if (seen_hit == 0 || seen_allocate == 0 || seen_overflow == 0 || seen_outside == 0
        || seen_late == 0 || seen_back_to_back == 0 || seen_clear == 0 || seen_range_write == 0
        || seen_locked_write == 0 || seen_error == 0 || seen_full_read == 0
        || (saturation_armed && (seen_overflow_saturated == 0 || seen_outside_saturated == 0))) begin
      fail("a case was never reached");
    end
    if (reset_rate > 0 && seen_first_cycle_access == 0)
      fail("no access in the first cycle after a reset");
    $display("TEST PASSED");
    $finish;
  end

endmodule
