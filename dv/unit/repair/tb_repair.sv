// Unit test of the repair controller, its 24 repair registers and a fuse controller model
module tb_repair;

  `include "cmb_memory_map.vh"

  localparam int REPAIRABLE = 24;
  localparam int FRAME_BITS = 1040;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam realtime HALF_PERIOD = 1.111ns;
  localparam logic [15:0] HEADER = 16'hC35A;

  localparam logic [11:0] REG_CMD = 12'h000;
  localparam logic [11:0] REG_MASK = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_TIMEOUT = 12'h00C;
  localparam logic [11:0] REG_PENDING = 12'h010;
  localparam logic [11:0] REG_UNREP = 12'h014;
  localparam logic [11:0] REG_REPAIR = 12'h100;
  localparam logic [11:0] REG_RESULT = 12'h200;
  localparam logic [11:0] REG_ANALYSIS = 12'h300;

  localparam logic [31:0] CMD_LOAD = 32'd1;
  localparam logic [31:0] CMD_STORE = 32'd2;
  localparam logic [31:0] CMD_APPLY = 32'd3;
  localparam logic [31:0] CMD_CLEAR = 32'd4;

  localparam int STATUS_BUSY = 0;
  localparam int STATUS_LOADED = 1;
  localparam int STATUS_HEADER = 2;
  localparam int STATUS_CRC = 3;
  localparam int STATUS_TIMEOUT = 4;
  localparam int STATUS_STORED = 5;

  // Clock and resets, driven as the synchronized resets of cmb_top
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic por_rst_n = 1'b0;
  logic fuse_autoload = 1'b0;
  longint unsigned cycle = 0;

  initial forever #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Register port
  logic                     s_reg_valid = 1'b0;
  logic                     s_reg_write = 1'b0;
  logic [             11:0] s_reg_addr = '0;
  logic [             31:0] s_reg_wdata = '0;
  wire                      s_reg_done;
  wire                      s_reg_error;
  wire  [             31:0] s_reg_rdata;
  logic                     sched_busy = 1'b0;
  logic                     resource_update = 1'b0;
  wire                      repair_busy;
  wire                      repair_loaded;

  // Analyser side, one abstract analyser per index
  logic [   REPAIRABLE-1:0] pending = '0;
  logic [   REPAIRABLE-1:0] unrepairable = '0;
  logic [             41:0] result         [REPAIRABLE];
  logic [             19:0] status         [REPAIRABLE];
  logic [   REPAIRABLE-1:0] apply_end = '0;
  logic [   REPAIRABLE-1:0] resource_write = '0;
  logic [             41:0] resource_data  [REPAIRABLE];
  wire  [REPAIRABLE*42-1:0] result_bus;
  wire  [REPAIRABLE*20-1:0] status_bus;
  wire  [REPAIRABLE*42-1:0] repair_value;
  wire  [   REPAIRABLE-1:0] result_loaded;
  wire  [   REPAIRABLE-1:0] repair_written;
  wire  [   REPAIRABLE-1:0] repair_mask;
  wire                      repair_apply;
  wire                      repair_clear;
  wire                      chain_capture;
  wire                      chain_shift;
  wire                      chain_update;
  wire  [     REPAIRABLE:0] chain;

  // Fuse port
  wire                      fuse_req;
  wire                      fuse_write;
  wire                      fuse_shift;
  wire                      fuse_sdo;
  logic                     fuse_ack = 1'b0;
  logic                     fuse_sdi = 1'b0;

  cmb_repair_ctrl #(
      .REPAIRABLE(REPAIRABLE)
  ) u_ctrl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .por_rst_n            (por_rst_n),
      .fuse_autoload        (fuse_autoload),
      .s_reg_valid          (s_reg_valid),
      .s_reg_write          (s_reg_write),
      .s_reg_addr           (s_reg_addr),
      .s_reg_wdata          (s_reg_wdata),
      .s_reg_done           (s_reg_done),
      .s_reg_error          (s_reg_error),
      .s_reg_rdata          (s_reg_rdata),
      .sched_busy           (sched_busy),
      .resource_update      (resource_update),
      .repair_busy          (repair_busy),
      .repair_loaded        (repair_loaded),
      .repair_value         (repair_value),
      .analysis_result      (result_bus),
      .analysis_status      (status_bus),
      .analysis_pending     (pending),
      .analysis_unrepairable(unrepairable),
      .repair_mask          (repair_mask),
      .repair_apply         (repair_apply),
      .repair_clear         (repair_clear),
      .chain_capture        (chain_capture),
      .chain_shift          (chain_shift),
      .chain_update         (chain_update),
      .chain_si             (chain[REPAIRABLE]),
      .chain_so             (chain[0]),
      .fuse_req             (fuse_req),
      .fuse_write           (fuse_write),
      .fuse_shift           (fuse_shift),
      .fuse_sdo             (fuse_sdo),
      .fuse_ack             (fuse_ack),
      .fuse_sdi             (fuse_sdi)
  );

  // Repair registers in group order, the chain entering at index 23
  function automatic int index_type(input int index);
    return cmb_inst_type(CMB_COLLARS * (index / 8) + index % 8);
  endfunction

  for (genvar index = 0; index < REPAIRABLE; index++) begin : g_register
    assign result_bus[42*index+:42] = result[index];
    assign status_bus[20*index+:20] = status[index];

    cmb_repair_register #(
        .MEM_TYPE(index_type(index))
    ) u_register (
        .clk           (clk),
        .por_rst_n     (por_rst_n),
        .chain_si      (chain[index+1]),
        .chain_so      (chain[index]),
        .chain_capture (chain_capture),
        .chain_shift   (chain_shift),
        .chain_update  (chain_update),
        .clear         (repair_clear && repair_mask[index]),
        .apply         (repair_apply && repair_mask[index]),
        .apply_end     (apply_end[index]),
        .pending       (pending[index]),
        .result        (result[index]),
        .resource_write(resource_write[index]),
        .resource_data (resource_data[index]),
        .repair_value  (repair_value[42*index+:42]),
        .result_loaded (result_loaded[index]),
        .repair_written(repair_written[index])
    );
  end

  // A loaded result clears its pending flag, as the analyser does
  always @(posedge clk) begin
    for (int index = 0; index < REPAIRABLE; index++) begin
      if (result_loaded[index]) pending[index] <= 1'b0;
    end
  end

  // Fields kept per type
  function automatic logic [41:0] keep_mask(input int index);
    int row_bits;
    int io_bits;
    logic [41:0] mask;
    case (index_type(index))
      CMB_TYPE_A: begin
        row_bits = 11;
        io_bits  = 8;
      end
      CMB_TYPE_B: begin
        row_bits = 10;
        io_bits  = 7;
      end
      default: begin
        row_bits = 11;
        io_bits  = 7;
      end
    endcase
    mask = '0;
    mask[1:0] = 2'b11;
    mask[25:24] = 2'b11;
    for (int b = 0; b < row_bits; b++) begin
      mask[2+b]  = 1'b1;
      mask[13+b] = 1'b1;
    end
    for (int b = 0; b < io_bits; b++) begin
      mask[26+b] = 1'b1;
      mask[34+b] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [41:0] register_of(input int index);
    return repair_value[42*index+:42];
  endfunction

  // Frames
  typedef logic [41:0] bundle_t[REPAIRABLE];
  typedef logic [FRAME_BITS-1:0] frame_t;

  function automatic logic [15:0] frame_crc(input frame_t frame);
    logic [15:0] crc = 16'hFFFF;
    for (int b = 0; b < 1024; b++) begin
      logic feedback = frame[b] ^ crc[15];
      crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
    end
    return crc;
  endfunction

  function automatic frame_t make_frame(input bundle_t values);
    frame_t frame = '0;
    frame[15:0] = HEADER;
    for (int index = 0; index < REPAIRABLE; index++) frame[16+42*index+:42] = values[index];
    frame[1039:1024] = frame_crc(frame);
    return frame;
  endfunction

  function automatic bundle_t random_values(input bit full);
    bundle_t values;
    for (int index = 0; index < REPAIRABLE; index++) begin
      values[index] = {$urandom(), $urandom()};
      if (!full) values[index] &= keep_mask(index);
    end
    return values;
  endfunction

  // Fuse controller model. It raises ack ack_delay cycles after req rises,
  // presents or takes one bit after every shift edge, programs a STORE for
  // program_cycles after req falls and drops ack release_delay cycles after a
  // LOAD. ack_never and ack_stuck make the two timeouts.
  frame_t          image = '0;
  frame_t          incoming;
  int              ack_delay = 4;
  int              program_cycles = 40;
  int              release_delay = 1;
  bit              ack_never = 1'b0;
  bit              ack_stuck = 1'b0;
  bit              por_seen = 1'b0;
  int              shift_index = 0;
  int              model_errors = 0;
  int              wait_count = 0;
  longint unsigned request_cycle = 0;

  typedef enum {
    FUSE_IDLE,
    FUSE_WAIT,
    FUSE_ACK,
    FUSE_PROGRAM,
    FUSE_RELEASE
  } fuse_state_t;
  fuse_state_t fuse_state = FUSE_IDLE;

  always @(posedge clk) begin
    if (!por_rst_n) por_seen = 1'b1;
    if (por_rst_n && fuse_shift && !fuse_ack) begin
      $display("TEST FAILED fuse_shift without fuse_ack (cycle %0d)", cycle);
      model_errors++;
    end
    case (fuse_state)
      FUSE_IDLE: begin
        if (fuse_req) begin
          request_cycle = cycle;
          shift_index = 0;
          por_seen = 1'b0;
          fuse_sdi <= image[0];
          fuse_state = FUSE_WAIT;
        end
      end
      FUSE_WAIT: begin
        if (!fuse_req) begin
          fuse_state = FUSE_IDLE;
        end else if (!ack_never && cycle + 1 - request_cycle >= ack_delay) begin
          fuse_ack   <= 1'b1;
          fuse_state = FUSE_ACK;
        end
      end
      FUSE_ACK: begin
        if (fuse_shift) begin
          if (shift_index >= FRAME_BITS) begin
            $display("TEST FAILED more than %0d shift cycles (cycle %0d)", FRAME_BITS, cycle);
            model_errors++;
          end else begin
            if (fuse_write) incoming[shift_index] = fuse_sdo;
            shift_index++;
            fuse_sdi <= shift_index < FRAME_BITS ? image[shift_index] : 1'b0;
          end
        end
        if (!fuse_req) begin
          if (shift_index != 0 && shift_index != FRAME_BITS && !por_seen) begin
            $display("TEST FAILED request fell after %0d shifts (cycle %0d)", shift_index, cycle);
            model_errors++;
          end
          wait_count = 0;
          fuse_state = fuse_write ? FUSE_PROGRAM : FUSE_RELEASE;
        end
      end
      FUSE_PROGRAM: begin
        wait_count++;
        if (wait_count >= program_cycles && !ack_stuck) begin
          if (shift_index == FRAME_BITS) image = incoming;
          fuse_ack   <= 1'b0;
          fuse_state = FUSE_IDLE;
        end
      end
      FUSE_RELEASE: begin
        wait_count++;
        if (wait_count >= release_delay && !ack_stuck) begin
          fuse_ack   <= 1'b0;
          fuse_state = FUSE_IDLE;
        end
      end
      default: fuse_state = FUSE_IDLE;
    endcase
  end

  // Event cycles seen at the ports, numbered as the cycle a value was held in
  longint unsigned req_rise = 0;
  longint unsigned req_fall = 0;
  longint unsigned ack_rise = 0;
  longint unsigned ack_fall = 0;
  longint unsigned shift_rise = 0;
  longint unsigned shift_fall = 0;
  longint unsigned busy_fall = 0;
  longint unsigned repair_change = 0;
  int              req_rises = 0;
  int              written_count[REPAIRABLE];
  logic            req_last = 1'b0;
  logic            ack_last = 1'b0;
  logic            shift_last = 1'b0;
  logic            busy_last = 1'b0;
  logic [REPAIRABLE*42-1:0] repair_last = '0;

  always @(posedge clk) begin
    if (fuse_req && !req_last) begin
      req_rise = cycle;
      req_rises++;
    end
    if (!fuse_req && req_last) req_fall = cycle;
    if (fuse_ack && !ack_last) ack_rise = cycle;
    if (!fuse_ack && ack_last) ack_fall = cycle;
    if (fuse_shift && !shift_last) shift_rise = cycle;
    if (!fuse_shift && shift_last) shift_fall = cycle;
    if (!repair_busy && busy_last) busy_fall = cycle;
    if (repair_value != repair_last) repair_change = cycle;
    for (int index = 0; index < REPAIRABLE; index++) begin
      if (repair_written[index]) written_count[index]++;
    end
    req_last = fuse_req;
    ack_last = fuse_ack;
    shift_last = fuse_shift;
    busy_last = repair_busy;
    repair_last = repair_value;
  end

  task automatic clear_written;
    foreach (written_count[index]) written_count[index] = 0;
  endtask

  // Register access
  task automatic fail(input string reason);
    $display("TEST FAILED %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  task automatic reg_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    s_reg_valid <= 1'b1;
    s_reg_write <= write;
    s_reg_addr  <= addr;
    s_reg_wdata <= wdata;
    @(posedge clk);
    s_reg_valid <= 1'b0;
    do @(posedge clk); while (!s_reg_done);
    rdata = s_reg_rdata;
    error = s_reg_error;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error) fail($sformatf("write of %h to %h refused", wdata, addr));
  endtask

  task automatic write_refused(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (!error) fail($sformatf("write of %h to %h accepted", wdata, addr));
  endtask

  task automatic read_refused(input logic [11:0] addr);
    logic [31:0] rdata;
    logic        error;
    reg_access(1'b0, addr, 32'd0, rdata, error);
    if (!error) fail($sformatf("read of %h accepted", addr));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    logic        error;
    reg_access(1'b0, addr, 32'd0, rdata, error);
    if (error) fail($sformatf("read of %h refused", addr));
    if (rdata !== expected) fail($sformatf("read %h: %h, expected %h", addr, rdata, expected));
  endtask

  task automatic expect_status(input logic [5:0] flags, input logic [3:0] command);
    expect_read(REG_STATUS, {20'd0, command, 2'b00, flags});
  endtask

  task automatic wait_idle;
    do @(posedge clk); while (repair_busy);
    repeat (4) @(posedge clk);
  endtask

  task automatic expect_registers(input bundle_t values, input string what);
    for (int index = 0; index < REPAIRABLE; index++) begin
      logic [41:0] expected = values[index] & keep_mask(index);
      if (register_of(index) !== expected)
        fail($sformatf("%s: register %0d is %h, expected %h", what, index, register_of(index),
                       expected));
    end
  endtask

  task automatic expect_written(input logic [REPAIRABLE-1:0] which, input int count);
    for (int index = 0; index < REPAIRABLE; index++) begin
      int expected = which[index] ? count : 0;
      if (written_count[index] != expected)
        fail($sformatf("register %0d pulsed repair_written %0d times, expected %0d", index,
                       written_count[index], expected));
    end
  endtask

  // Soft repair through RESOURCE writes, one cycle each
  task automatic write_resources(input bundle_t values);
    for (int index = 0; index < REPAIRABLE; index++) begin
      resource_write[index] <= 1'b1;
      resource_data[index]  <= values[index];
    end
    @(posedge clk);
    resource_write <= '0;
    repeat (3) @(posedge clk);
  endtask

  task automatic run_command(input logic [31:0] command);
    write_ok(REG_CMD, command);
    wait_idle();
  endtask

  // Resets
  task automatic power_on;
    por_rst_n <= 1'b0;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    por_rst_n <= 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Transfer timing against the port protocol
  task automatic check_transfer_timing(input bit load);
    if (ack_rise <= req_rise) fail("ack rose before req");
    if (shift_rise != ack_rise + 2) fail($sformatf("shift at %0d, ack at %0d", shift_rise, ack_rise));
    if (shift_fall != shift_rise + FRAME_BITS) fail("shift not high for 1040 cycles");
    if (req_fall != shift_rise + FRAME_BITS) fail("req did not fall with shift");
    if (load && repair_change != 0 && repair_change != shift_rise + 1042)
      fail($sformatf("repair port changed in cycle %0d, expected %0d", repair_change,
                     shift_rise + 1042));
    if (busy_fall != ack_fall + 2)
      fail($sformatf("busy fell in cycle %0d, ack in %0d", busy_fall, ack_fall));
  endtask

  // Tests
  task automatic test_load_store;
    bundle_t values = random_values(1'b1);
    bundle_t stored;

    // LOAD keeps only each type's own bits
    image = make_frame(values);
    clear_written();
    repair_change = 0;
    run_command(CMD_LOAD);
    check_transfer_timing(1'b1);
    expect_registers(values, "LOAD");
    expect_written('1, 1);
    expect_status(6'b000010, 4'd1);
    if (!repair_loaded) fail("repair_loaded low after a good LOAD");
    for (int index = 0; index < REPAIRABLE; index++) begin
      logic [41:0] expected = values[index] & keep_mask(index);
      expect_read(REG_REPAIR + 12'(8 * index), expected[31:0]);
      expect_read(REG_REPAIR + 12'(8 * index + 4), {22'd0, expected[41:32]});
    end

    // STORE of soft repair, then CLEAR and LOAD it back
    stored = random_values(1'b0);
    write_resources(stored);
    expect_registers(stored, "RESOURCE");
    run_command(CMD_STORE);
    if (shift_fall != shift_rise + FRAME_BITS) fail("STORE shift not 1040 cycles");
    if (busy_fall != ack_fall + 2) fail("STORE busy did not end two cycles after ack fell");
    if (image !== make_frame(stored)) fail("STORE image differs from the registers");
    expect_status(6'b100010, 4'd2);
    expect_registers(stored, "after STORE");

    run_command(CMD_CLEAR);
    for (int index = 0; index < REPAIRABLE; index++)
      if (register_of(index) !== '0) fail("CLEAR left a register set");
    expect_status(6'b100010, 4'd4);

    run_command(CMD_LOAD);
    expect_registers(stored, "LOAD after STORE");
    expect_status(6'b000010, 4'd1);
  endtask

  task automatic test_blank;
    bundle_t values = random_values(1'b0);
    write_resources(values);
    image = '0;
    clear_written();
    run_command(CMD_LOAD);
    expect_registers(values, "blank LOAD");
    expect_written('0, 0);
    expect_status(6'b001100, 4'd1);
    if (repair_loaded) fail("repair_loaded after a blank LOAD");
  endtask

  task automatic test_crc;
    bundle_t values = random_values(1'b0);
    bundle_t other = random_values(1'b0);
    frame_t  frame;

    // A good LOAD first, so the failing one must clear loaded
    image = make_frame(values);
    run_command(CMD_LOAD);
    expect_status(6'b000010, 4'd1);

    frame = make_frame(other);
    frame[16+$urandom_range(1007)] ^= 1'b1;
    image = frame;
    clear_written();
    run_command(CMD_LOAD);
    expect_registers(values, "CRC error");
    expect_written('0, 0);
    expect_status(6'b001000, 4'd1);

    // Foreign header with a matching CRC
    frame = make_frame(other);
    frame[3] ^= 1'b1;
    frame[1039:1024] = frame_crc(frame);
    image = frame;
    run_command(CMD_LOAD);
    expect_registers(values, "header error");
    expect_status(6'b000100, 4'd1);

    // CRC bit flipped
    frame = make_frame(other);
    frame[1024+$urandom_range(15)] ^= 1'b1;
    image = frame;
    run_command(CMD_LOAD);
    expect_registers(values, "CRC field error");
    expect_status(6'b001000, 4'd1);
  endtask

  task automatic test_timeout;
    bundle_t values = random_values(1'b0);
    int      limit = 30;
    write_ok(REG_TIMEOUT, limit);
    expect_read(REG_TIMEOUT, limit);

    // ack arriving on the last allowed cycle is taken
    image = make_frame(values);
    ack_delay = limit;
    run_command(CMD_LOAD);
    if (ack_rise != req_rise + limit) fail("ack delay not as set");
    expect_registers(values, "LOAD with late ack");
    expect_status(6'b000010, 4'd1);

    // ack one cycle later times out
    ack_delay = limit + 1;
    image = make_frame(random_values(1'b0));
    run_command(CMD_LOAD);
    wait_idle();
    if (req_fall != req_rise + limit + 2) fail($sformatf("req fell %0d cycles after it rose",
                                                         req_fall - req_rise));
    expect_registers(values, "ack timeout");
    expect_status(6'b010000, 4'd1);
    ack_delay = 4;

    // No ack at all
    ack_never = 1'b1;
    run_command(CMD_STORE);
    if (req_fall != req_rise + limit + 2) fail("STORE request timeout");
    expect_status(6'b010000, 4'd2);
    ack_never = 1'b0;

    // ack held after a good frame: the update stands and the next transfer
    // waits for ack to fall before it asks again
    values = random_values(1'b0);
    image = make_frame(values);
    ack_stuck = 1'b1;
    run_command(CMD_LOAD);
    if (busy_fall != shift_rise + FRAME_BITS + limit + 2)
      fail($sformatf("release timeout ended busy in cycle %0d, shift rose in %0d", busy_fall,
                     shift_rise));
    expect_registers(values, "release timeout");
    expect_status(6'b010010, 4'd1);

    begin
      int rises = req_rises;
      run_command(CMD_LOAD);
      if (req_rises != rises) fail("req rose while ack was high");
      expect_status(6'b010000, 4'd1);

      values = random_values(1'b0);
      image  = make_frame(values);
      write_ok(REG_CMD, CMD_LOAD);
      repeat (10) @(posedge clk);
      if (req_rises != rises) fail("req rose while ack was high");
      ack_stuck = 1'b0;
      wait_idle();
      if (req_rises != rises + 1) fail("LOAD did not follow the fall of ack");
      expect_registers(values, "LOAD after ack fell");
      expect_status(6'b000010, 4'd1);
    end
    write_ok(REG_TIMEOUT, 32'hFF_FFFF);
  endtask

  task automatic test_reset;
    bundle_t values = random_values(1'b0);
    bundle_t other = random_values(1'b0);

    // rst_n alone leaves a transfer running
    image = make_frame(values);
    write_ok(REG_CMD, CMD_LOAD);
    wait (fuse_shift);
    repeat (300) @(posedge clk);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    expect_read(REG_MASK, 32'hFF_FFFF);
    wait_idle();
    expect_registers(values, "LOAD across rst_n");
    expect_status(6'b000010, 4'd1);

    // por_n in mid-transfer drops req and clears everything
    image = make_frame(other);
    write_ok(REG_MASK, 32'h00_0F0F);
    write_ok(REG_CMD, CMD_LOAD);
    wait (fuse_shift);
    repeat (500) @(posedge clk);
    por_rst_n <= 1'b0;
    rst_n <= 1'b0;
    @(posedge clk);
    #0.1;
    if (fuse_req || fuse_shift || repair_busy) fail("fuse port still active in por_n");
    if (repair_value !== '0) fail("repair registers kept in por_n");
    repeat (3) @(posedge clk);
    por_rst_n <= 1'b1;
    rst_n <= 1'b1;

    // An access in the first cycle after reset is served
    expect_status(6'b000000, 4'd0);
    expect_read(REG_MASK, 32'hFF_FFFF);
    repeat (20) @(posedge clk);
    if (repair_value !== '0) fail("repair registers changed after por_n");
    wait (fuse_state == FUSE_IDLE);
    run_command(CMD_LOAD);
    expect_registers(other, "LOAD after por_n");
  endtask

  task automatic test_autoload;
    bundle_t values = random_values(1'b0);
    longint unsigned release_cycle;
    logic [31:0] rdata;
    logic error;

    image = make_frame(values);
    fuse_autoload = 1'b1;
    por_rst_n <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    if (!repair_busy) fail("busy low in por_n with the strap set");
    release_cycle = cycle;
    por_rst_n <= 1'b1;
    rst_n <= 1'b1;

    // A command in the first cycle after reset is refused
    reg_access(1'b1, REG_CMD, CMD_CLEAR, rdata, error);
    if (!error) fail("command accepted during autoload");
    fuse_autoload = 1'b0;
    wait_idle();
    if (req_rise != release_cycle + 1)
      fail($sformatf("autoload req in cycle %0d, reset ended in %0d", req_rise, release_cycle));
    if (fuse_write) fail("autoload is not a LOAD");
    expect_registers(values, "autoload");
    expect_status(6'b000010, 4'd1);

    // The strap is read in reset only
    fuse_autoload = 1'b1;
    repeat (10) @(posedge clk);
    if (repair_busy) fail("strap read outside reset");
    fuse_autoload = 1'b0;
  endtask

  task automatic test_refusals;
    bundle_t values = random_values(1'b0);
    expect_read(REG_MASK, 32'hFF_FFFF);
    expect_read(REG_TIMEOUT, 32'hFF_FFFF);
    expect_read(REG_CMD, 32'd0);
    expect_status(6'b000000, 4'd0);
    write_ok(REG_MASK, 32'hFFAB_CDEF);
    expect_read(REG_MASK, 32'h00AB_CDEF);
    write_ok(REG_MASK, 32'hFF_FFFF);

    // Unlisted codes and offsets, read-only registers
    write_refused(REG_CMD, 32'd0);
    write_refused(REG_CMD, 32'd5);
    write_refused(REG_CMD, 32'd15);
    write_refused(REG_STATUS, 32'd0);
    write_refused(REG_PENDING, 32'd0);
    write_refused(REG_UNREP, 32'd0);
    write_refused(REG_REPAIR, 32'd0);
    write_refused(REG_RESULT + 12'h0BC, 32'd0);
    write_refused(REG_ANALYSIS + 12'h05C, 32'd0);
    read_refused(12'h018);
    read_refused(12'h0FC);
    read_refused(REG_REPAIR + 12'h0C0);
    read_refused(REG_RESULT + 12'h0C0);
    read_refused(REG_ANALYSIS + 12'h060);
    read_refused(12'h400);
    read_refused(12'hFFC);
    read_refused(12'h002);
    expect_status(6'b000000, 4'd0);

    // Every command while the scheduler runs
    sched_busy = 1'b1;
    for (int command = 1; command <= 4; command++) write_refused(REG_CMD, command);
    sched_busy = 1'b0;
    expect_status(6'b000000, 4'd0);

    // Fuse transfers while a ring master lands a RESOURCE write
    resource_update = 1'b1;
    write_refused(REG_CMD, CMD_LOAD);
    write_refused(REG_CMD, CMD_STORE);
    resource_update = 1'b0;
    expect_status(6'b000000, 4'd0);
    if (req_rises != 0) fail("refused command reached the fuse port");

    // Every command while a transfer runs
    pending = '1;
    foreach (result[index]) result[index] = values[index];
    image = make_frame(random_values(1'b0));
    write_ok(REG_CMD, CMD_LOAD);
    for (int command = 1; command <= 4; command++) write_refused(REG_CMD, command);
    expect_status(6'b000001, 4'd1);
    wait_idle();
    if (pending !== '1) fail("APPLY refused while busy still took a result");
    pending = '0;
  endtask

  task automatic test_apply_clear;
    bundle_t base = random_values(1'b0);
    bundle_t wide = random_values(1'b1);
    logic [REPAIRABLE-1:0] select = 24'h5A_C3_96;
    logic [REPAIRABLE-1:0] with_result = 24'h33_0F_F0;
    logic [REPAIRABLE-1:0] loaded;

    write_resources(base);
    foreach (result[index]) begin
      result[index] = wide[index];
      status[index] = 20'(index * 4099 + 7);
    end
    pending = with_result;
    unrepairable = 24'h80_0001;

    // Analyser views
    expect_read(REG_PENDING, {8'd0, with_result});
    expect_read(REG_UNREP, 32'h0080_0001);
    for (int index = 0; index < REPAIRABLE; index += 5) begin
      expect_read(REG_RESULT + 12'(8 * index), wide[index][31:0]);
      expect_read(REG_RESULT + 12'(8 * index + 4), {22'd0, wide[index][41:32]});
      expect_read(REG_ANALYSIS + 12'(4 * index), {12'd0, status[index]});
    end

    // APPLY takes the selected pending results only
    write_ok(REG_MASK, select);
    clear_written();
    write_ok(REG_CMD, CMD_APPLY);
    repeat (3) @(posedge clk);
    loaded = select & with_result;
    for (int index = 0; index < REPAIRABLE; index++) begin
      logic [41:0] expected = loaded[index] ? (wide[index] & keep_mask(index)) : base[index];
      if (register_of(index) !== expected)
        fail($sformatf("APPLY: register %0d is %h, expected %h", index, register_of(index), expected));
      base[index] = expected;
    end
    expect_written(loaded, 1);
    if (pending !== (with_result & ~select)) fail("APPLY did not clear exactly the loaded pending flags");
    expect_status(6'b000000, 4'd3);

    // A second APPLY finds nothing pending in the mask and still completes
    clear_written();
    write_ok(REG_CMD, CMD_APPLY);
    repeat (3) @(posedge clk);
    expect_registers(base, "empty APPLY");
    expect_written('0, 0);

    // Apply-at-end of a run
    clear_written();
    apply_end <= '1;
    @(posedge clk);
    apply_end <= '0;
    repeat (2) @(posedge clk);
    loaded = with_result & ~select;
    for (int index = 0; index < REPAIRABLE; index++) begin
      if (loaded[index]) base[index] = wide[index] & keep_mask(index);
    end
    expect_registers(base, "apply at end");
    expect_written(loaded, 1);
    if (pending !== '0) fail("apply at end left a pending flag");

    // CLEAR zeroes the selected registers, set or not
    write_ok(REG_MASK, ~select);
    clear_written();
    write_ok(REG_CMD, CMD_CLEAR);
    repeat (3) @(posedge clk);
    for (int index = 0; index < REPAIRABLE; index++) begin
      if (!select[index]) base[index] = '0;
    end
    expect_registers(base, "CLEAR");
    expect_written(~select, 1);
    expect_status(6'b000000, 4'd4);
    unrepairable = '0;
    write_ok(REG_MASK, 32'hFF_FFFF);
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog");
  end

  // One process per test, so each test's expanded body is its own function
  // in the C++ model. The test selection hands them a name in turn.
  int current_test = -1;
  bit test_finished = 0;

  `define CMB_REPAIR_TEST(INDEX, TASK) \
    initial begin \
      wait (current_test == INDEX); \
      TASK(); \
      test_finished = 1; \
    end

  `CMB_REPAIR_TEST(0, test_refusals)
  `CMB_REPAIR_TEST(1, test_apply_clear)
  `CMB_REPAIR_TEST(2, test_load_store)
  `CMB_REPAIR_TEST(3, test_blank)
  `CMB_REPAIR_TEST(4, test_crc)
  `CMB_REPAIR_TEST(5, test_timeout)
  `CMB_REPAIR_TEST(6, test_reset)
  `CMB_REPAIR_TEST(7, test_autoload)

  initial begin
    string test_name;
    int run_list[$];
    string known[$];
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "load_store";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    foreach (result[index]) begin
      result[index] = '0;
      status[index] = '0;
      resource_data[index] = '0;
    end
    clear_written();
    power_on();
    known = '{"refusals", "apply_clear", "load_store", "blank", "crc", "timeout", "reset", "autoload"};
    foreach (known[index]) if (test_name == "all" || test_name == known[index]) run_list.push_back(index);
    if (run_list.size() == 0) fail($sformatf("unknown test %s", test_name));
    foreach (run_list[index]) begin
      if (index > 0) power_on();
      test_finished = 0;
      current_test = run_list[index];
      wait (test_finished);
      current_test = -1;
    end
    repeat (10) @(posedge clk);
    if (model_errors != 0) fail("fuse controller model reported errors");
    $display("TEST PASSED");
    $finish;
  end

  `undef CMB_REPAIR_TEST

endmodule
