-- Issue-credit pipeline from the sequencer to the datalog, one rule per clk cycle.
-- Every operation is a loggable read, so a group is one address's reads.
-- Run 2 replays run 1 with the same failures and resumes after run 1's last record.

const
  DEPTH : 3;
  LATENCY : 2;
  GROUP : 2;
  ADDRESSES : 3;
  OPS : ADDRESSES * GROUP;

type
  op_t : 0..OPS - 1;
  count_t : 0..OPS;
  cycle_t : -1..OPS - 1;
  policy_t : enum { stall, drop };
  slot_t : record
    valid : boolean;
    op : op_t;
  end;

var
  -- sequencer
  run : 1..2;
  policy : array [1..2] of policy_t;
  next_op : count_t;
  reserved : 0..GROUP;
  credits : 0..DEPTH;

  -- issue-to-capture pipeline
  pipe : array [1..LATENCY] of slot_t;

  -- datalog
  buffer : array [0..DEPTH - 1] of op_t;
  occupancy : 0..DEPTH;
  dropping : boolean;
  dropped : count_t;
  resume : cycle_t;
  last_pushed : cycle_t;

  -- checker state
  fails : array [op_t] of boolean;
  logged : cycle_t;
  failed_yet : boolean;

procedure start_run(r : 1..2);
begin
  run := r;
  next_op := 0;
  reserved := 0;
  for s : 1..LATENCY do
    pipe[s].valid := false;
    undefine pipe[s].op;
  end;
  for b : 0..DEPTH - 1 do
    undefine buffer[b];
  end;
  occupancy := 0;
  dropping := false;
  dropped := 0;
  if policy[r] = stall then credits := DEPTH; else undefine credits; end;
  if r = 1 then
    undefine resume;
    for o : op_t do undefine fails[o]; end;
    logged := -1;
    failed_yet := false;
  else
    resume := last_pushed;
  end;
  last_pushed := -1;
end;

function in_flight() : 0..LATENCY;
var n : 0..LATENCY;
begin
  n := 0;
  for s : 1..LATENCY do
    if pipe[s].valid then n := n + 1; end;
  end;
  return n;
end;

function finished() : boolean;
begin
  return next_op = OPS & in_flight() = 0 & occupancy = 0;
end;

ruleset first : policy_t; second : policy_t do
startstate
  policy[1] := first;
  policy[2] := second;
  start_run(1);
end;
end;

-- one clk cycle
ruleset fail_now : boolean do
rule "clk cycle" !finished() ==>
var arriving : slot_t;
begin
  -- capture
  arriving := pipe[LATENCY];
  if arriving.valid then
    if !fails[arriving.op] | (run = 2 & arriving.op <= resume) then
      if policy[run] = stall then credits := credits + 1; end;
    elsif policy[run] = stall then
      if occupancy = DEPTH then
        error "failing result with no reserved record";
      end;
      buffer[occupancy] := arriving.op;
      occupancy := occupancy + 1;
      last_pushed := arriving.op;
    elsif dropping | occupancy = DEPTH then
      -- first drop ends logging for the rest of the pass
      dropping := true;
      dropped := dropped + 1;
    else
      buffer[occupancy] := arriving.op;
      occupancy := occupancy + 1;
      last_pushed := arriving.op;
    end;
  end;

  -- pipeline advance
  for s := LATENCY to 2 by -1 do
    pipe[s] := pipe[s - 1];
  end;
  pipe[1].valid := false;
  undefine pipe[1].op;

  -- reserve a whole group at the address boundary
  if next_op < OPS & reserved = 0 & policy[run] = stall then
    if credits >= GROUP then
      credits := credits - GROUP;
      reserved := GROUP;
    elsif DEPTH >= LATENCY + GROUP - 1 & !failed_yet then
      error "fault-free run stalled";
    end;
  end;
  if reserved != 0 & next_op % GROUP = 0 & reserved != GROUP then
    error "stall inside an address group";
  end;

  -- issue
  if next_op < OPS & (reserved != 0 | policy[run] = drop) then
    if run = 1 then
      fails[next_op] := fail_now;
      if fail_now then failed_yet := true; end;
    end;
    pipe[1].valid := true;
    pipe[1].op := next_op;
    next_op := next_op + 1;
    if policy[run] = stall then reserved := reserved - 1; end;
  end;
end;
end;

-- software pops the head record
rule "pop" occupancy != 0 ==>
var head : op_t;
begin
  head := buffer[0];
  if head <= logged then
    error "record logged twice or out of order";
  end;
  for o : op_t do
    if o > logged & o < head & fails[o] then
      error "failing result missing from the log";
    end;
  end;
  logged := head;
  for b : 0..DEPTH - 2 do
    if b + 1 < occupancy then buffer[b] := buffer[b + 1]; else undefine buffer[b]; end;
  end;
  undefine buffer[DEPTH - 1];
  occupancy := occupancy - 1;
  if policy[run] = stall then credits := credits + 1; end;
end;

-- register reads have no side effect
rule "read head" occupancy != 0 ==>
begin
  if buffer[0] <= logged then
    error "head record already popped";
  end;
end;

-- end of a pass
rule "pass ends" finished() ==>
var last_fail : cycle_t;
begin
  last_fail := -1;
  for o : op_t do
    if fails[o] then last_fail := o; end;
  end;
  if dropped = 0 & logged != last_fail then
    error "log incomplete at the end of a pass with no drop";
  end;
  if run = 1 & dropped != 0 then
    start_run(2);
  else
    start_run(1);
  end;
end;

-- warm reset mid-run
rule "rst_n" next_op != 0 | in_flight() != 0 | occupancy != 0 ==>
begin
  start_run(1);
end;

invariant "credits balance"
  policy[run] = stall ->
    credits + reserved + in_flight() + occupancy = DEPTH;

invariant "drops only under the drop policy"
  policy[run] = stall -> dropped = 0;

liveness "every pass can finish"
  finished();
