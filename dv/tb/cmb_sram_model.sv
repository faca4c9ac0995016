// SRAM macro model with pipeline stages, repair port and injected faults
module cmb_sram_model #(
    parameter int INST = 0,
    localparam int TYPE = cmb_tb_pkg::cmb_inst_type(INST),
    localparam int W = cmb_tb_pkg::cmb_type_width(TYPE),
    localparam int AW = cmb_tb_pkg::cmb_type_addr_bits(TYPE)
) (
    input  logic          clk,
    input  logic          me,
    input  logic          we,
    input  logic [AW-1:0] addr,
    input  logic [AW-1:0] waddr,
    input  logic [ W-1:0] wdata,
    input  logic [ W-1:0] bmask,
    output logic [ W-1:0] rdata,
    input  logic          test,
    input  logic [  41:0] repair
);

  import cmb_tb_pkg::*;

  localparam int IN_STAGES = cmb_type_in_stages(TYPE);
  localparam int OUT_STAGES = cmb_type_out_stages(TYPE);
  localparam bit TWO_PORT = cmb_type_two_port(TYPE) != 0;
  localparam bit HAS_MASK = cmb_type_bit_mask(TYPE) != 0;
  localparam bit REPAIRABLE = cmb_type_repairable(TYPE) != 0;
  localparam longint WORDS = longint'(1) << AW;
  localparam word_t FULL_MASK = word_t'({W{1'b1}});

  typedef struct {
    bit          read;
    bit          write;
    int unsigned read_addr;
    int unsigned write_addr;
    word_t       data;
    word_t       mask;
    int          log_index;
    int unsigned log_generation;
    longint unsigned due;
  } array_op_t;

  typedef struct {
    logic [W-1:0]    data;
    longint unsigned due;
    int              log_index;
    int unsigned     log_generation;
  } read_result_t;

  // Operations only, each with the edge at which it reaches the array
  array_op_t input_pipe[$];
  read_result_t output_pipe[$];
  longint unsigned edges = 0;

  // Protocol checks
  function automatic bit pins_ok(longint unsigned now);
    bit ok = 1;
    if ($isunknown(me) || $isunknown(we)) begin
      $error("mem %0d cycle %0d: me or we unknown", INST, now);
      ok = 0;
    end
    if (ok && me && ($isunknown(addr) || longint'(addr) >= WORDS)) begin
      $error("mem %0d cycle %0d: read address unknown or out of range", INST, now);
      ok = 0;
    end
    if (ok && TWO_PORT && we && ($isunknown(waddr) || longint'(waddr) >= WORDS)) begin
      $error("mem %0d cycle %0d: write address unknown or out of range", INST, now);
      ok = 0;
    end
    if (ok && we && (TWO_PORT || me)) begin
      if (HAS_MASK && $isunknown(bmask)) begin
        $error("mem %0d cycle %0d: write mask unknown", INST, now);
        ok = 0;
      end else if ($isunknown(wdata & (HAS_MASK ? bmask : '1))) begin
        $error("mem %0d cycle %0d: written data unknown", INST, now);
        ok = 0;
      end
    end
    if (!ok) protocol_errors++;
    return ok;
  endfunction

  function automatic array_op_t sample_pins(longint unsigned now);
    array_op_t op;
    op = '{default: 0};
    op.log_index = -1;
    if (!pins_ok(now)) return op;
    if (TWO_PORT) begin
      op.read = me;
      op.write = we;
      op.read_addr = int'(addr);
      op.write_addr = int'(waddr);
      op.mask = FULL_MASK;
    end else begin
      op.read = me && !we;
      op.write = me && we;
      op.read_addr = int'(addr);
      op.write_addr = int'(addr);
      op.mask = HAS_MASK ? word_t'(bmask) : FULL_MASK;
    end
    op.data = word_t'(wdata);
    return op;
  endfunction

  // One entry per operation; a 1R1W cycle logs its read before its write
  function automatic void log_op(ref array_op_t op, input longint unsigned now);
    pin_op_t entry;
    if (!test) begin
      if (op.read) func_reads[INST]++;
      if (op.write) func_writes[INST]++;
      return;
    end
    op.log_generation = pin_log_generation[INST];
    if (op.read) begin
      entry = '{default: 0};
      entry.cycle = now;
      entry.write = 0;
      entry.addr = op.read_addr;
      op.log_index = pin_log[INST].size();
      pin_log[INST].push_back(entry);
    end
    if (op.write) begin
      entry = '{default: 0};
      entry.cycle = now;
      entry.write = 1;
      entry.addr = op.write_addr;
      entry.wdata = op.data;
      entry.mask = op.mask;
      pin_log[INST].push_back(entry);
    end
  endfunction

  always @(posedge clk) begin
    longint unsigned now;
    array_op_t op;
    read_result_t result;
    pin_op_t entry;

    now = cycle;
    edges++;
    repair_state[INST] = REPAIRABLE ? repair : '0;

    // Idle pins and empty pipes
    if (!me && !(TWO_PORT && we) && input_pipe.size() == 0 && output_pipe.size() == 0) begin
      void'(pins_ok(now));
    end else begin
      op = sample_pins(now);
      log_op(op, now);
      if (op.read || op.write) begin
        op.due = edges + longint'(IN_STAGES);
        input_pipe.push_back(op);
      end

      // Array access, read before write
      if (input_pipe.size() > 0 && input_pipe[0].due == edges) begin
        op = input_pipe.pop_front();
        if (op.read) begin
          result.data = W'(array_read(INST, op.read_addr, now));
          result.due = now + longint'(OUT_STAGES);
          result.log_index = op.log_index;
          result.log_generation = op.log_generation;
          output_pipe.push_back(result);
        end
        if (op.write) array_write(INST, op.write_addr, op.data, op.mask, now);
      end

      // Output stages
      if (output_pipe.size() > 0 && output_pipe[0].due == now) begin
        result = output_pipe.pop_front();
        rdata <= result.data;
        if (result.log_index >= 0 && result.log_generation == pin_log_generation[INST]
            && result.log_index < pin_log[INST].size()) begin
          entry = pin_log[INST][result.log_index];
          entry.has_rdata = 1;
          entry.rdata = word_t'(result.data);
          entry.rdata_cycle = now;
          pin_log[INST][result.log_index] = entry;
        end
      end
    end
  end

endmodule
