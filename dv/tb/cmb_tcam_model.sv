// TCAM macro model: read/write port, search port and injected faults
module cmb_tcam_model #(
    parameter int INST = 64,
    localparam int TYPE = cmb_tb_pkg::cmb_inst_type(INST),
    localparam int W = cmb_tb_pkg::cmb_type_width(TYPE),
    localparam int AW = cmb_tb_pkg::cmb_type_addr_bits(TYPE),
    localparam int KW = cmb_tb_pkg::CMB_KEY_W,
    localparam int IW = cmb_tb_pkg::CMB_INDEX_W
) (
    input  logic          clk,
    input  logic          me,
    input  logic          we,
    input  logic [AW-1:0] addr,
    input  logic [ W-1:0] wdata,
    output logic [ W-1:0] rdata,
    input  logic          test,
    input  logic          search,
    input  logic [KW-1:0] key,
    output logic          hit,
    output logic          multi_hit,
    output logic [IW-1:0] index
);

  import cmb_tb_pkg::*;

  localparam int IN_STAGES = cmb_type_in_stages(TYPE);
  localparam int OUT_STAGES = cmb_type_out_stages(TYPE);
  localparam longint WORDS = longint'(1) << AW;
  localparam word_t FULL_MASK = word_t'({W{1'b1}});

  typedef struct {
    bit              read;
    bit              write;
    bit              search;
    int unsigned     addr;
    word_t           data;
    key_t            key;
    int              read_log_index;
    int              search_log_index;
    int unsigned     log_generation;
    longint unsigned due;
  } array_op_t;

  typedef struct {
    bit              search;
    logic [W-1:0]    data;
    bit              hit;
    bit              multi_hit;
    index_t          index;
    longint unsigned due;
    int              log_index;
    int unsigned     log_generation;
  } result_t;

  array_op_t input_pipe[$];
  result_t output_pipe[$];
  longint unsigned edges = 0;

  // Protocol checks, the two ports apart
  function automatic bit access_ok(longint unsigned now);
    if ($isunknown(me) || $isunknown(we)) begin
      protocol_error($sformatf("mem %0d cycle %0d: me or we unknown", INST, now));
      return 0;
    end
    if (me && ($isunknown(addr) || longint'(addr) >= WORDS)) begin
      protocol_error($sformatf("mem %0d cycle %0d: address unknown or out of range", INST, now));
      return 0;
    end
    if (me && we && $isunknown(wdata)) begin
      protocol_error($sformatf("mem %0d cycle %0d: written data unknown", INST, now));
      return 0;
    end
    return 1;
  endfunction

  function automatic bit search_ok(longint unsigned now);
    if ($isunknown(search)) begin
      protocol_error($sformatf("mem %0d cycle %0d: search unknown", INST, now));
      return 0;
    end
    if (search && $isunknown(key)) begin
      protocol_error($sformatf("mem %0d cycle %0d: search key unknown", INST, now));
      return 0;
    end
    return 1;
  endfunction

  function automatic array_op_t sample_pins(longint unsigned now);
    array_op_t op;
    op = '{default: 0};
    op.read_log_index = -1;
    op.search_log_index = -1;
    if (access_ok(now)) begin
      op.read  = me && !we;
      op.write = me && we;
      op.addr  = int'(addr);
      op.data  = word_t'(wdata);
    end
    if (search_ok(now)) begin
      op.search = search;
      op.key = key;
    end
    return op;
  endfunction

  // A cycle with an access and a search logs the access first
  function automatic void log_op(ref array_op_t op, input longint unsigned now);
    pin_op_t entry;
    if (!test) begin
      if (op.read) func_reads[INST]++;
      if (op.write) func_writes[INST]++;
      if (op.search) func_searches[INST]++;
      return;
    end
    op.log_generation = pin_log_generation[INST];
    if (op.read || op.write) begin
      entry = '{default: 0};
      entry.cycle = now;
      entry.write = op.write;
      entry.addr = op.addr;
      if (op.write) begin
        entry.wdata = op.data;
        entry.mask  = FULL_MASK;
      end else begin
        op.read_log_index = pin_log[INST].size();
      end
      pin_log[INST].push_back(entry);
    end
    if (op.search) begin
      entry = '{default: 0};
      entry.cycle = now;
      entry.search = 1;
      entry.key = op.key;
      op.search_log_index = pin_log[INST].size();
      pin_log[INST].push_back(entry);
    end
  endfunction

  function automatic void log_result(result_t result, longint unsigned now);
    pin_op_t entry;
    if (result.log_index < 0 || result.log_generation != pin_log_generation[INST]
        || result.log_index >= pin_log[INST].size())
      return;
    entry = pin_log[INST][result.log_index];
    entry.has_rdata = 1;
    entry.rdata = result.search ? word_t'({result.index, result.multi_hit, result.hit})
        : word_t'(result.data);
    entry.rdata_cycle = now;
    pin_log[INST][result.log_index] = entry;
  endfunction

  always @(posedge clk) begin
    longint unsigned now;
    array_op_t op;
    result_t result;

    now = cycle;
    edges++;
    repair_state[INST] = '0;

    // Idle pins and empty pipes
    if (me === 1'b0 && search === 1'b0 && input_pipe.size() == 0 && output_pipe.size() == 0) begin
      void'(access_ok(now));
    end else begin
      op = sample_pins(now);
      log_op(op, now);
      if (op.read || op.write || op.search) begin
        op.due = edges + longint'(IN_STAGES);
        input_pipe.push_back(op);
      end

      // Array edge. A search sees the writes of earlier edges only, so it
      // goes first.
      if (input_pipe.size() > 0 && input_pipe[0].due == edges) begin
        op = input_pipe.pop_front();
        if (op.search) begin
          result = '{default: 0};
          result.search = 1;
          array_search(INST, op.key, now, result.hit, result.multi_hit, result.index);
          result.due = now + longint'(OUT_STAGES);
          result.log_index = op.search_log_index;
          result.log_generation = op.log_generation;
          output_pipe.push_back(result);
        end
        if (op.read) begin
          result = '{default: 0};
          result.data = W'(array_read(INST, op.addr, now));
          result.due = now + longint'(OUT_STAGES);
          result.log_index = op.read_log_index;
          result.log_generation = op.log_generation;
          output_pipe.push_back(result);
        end
        if (op.write) array_write(INST, op.addr, op.data, FULL_MASK, now);
      end

      // Output stages
      while (output_pipe.size() > 0 && output_pipe[0].due == now) begin
        result = output_pipe.pop_front();
        if (result.search) begin
          hit <= result.hit;
          multi_hit <= result.multi_hit;
          index <= result.index;
        end else begin
          rdata <= result.data;
        end
        log_result(result, now);
      end
    end
  end

endmodule
