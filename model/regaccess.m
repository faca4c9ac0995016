-- Register-access and status-snapshot crossing between TCK and clk.
-- Each rule is one edge of one clock, and the two clocks interleave freely,
-- so a stopped TCK is any run of clk rules with no TCK rule between them.

const
  ACCESSES : 3;

type
  access_t : 0..ACCESSES;
  scan_count_t : 1..ACCESSES + 1;
  word_t : 0..3;
  fate_t : enum { unscanned, scanned, refused, pending, discarded,
                  issued, abandoned, completed, errored };

var
  -- TAP
  scan, held, through_update : access_t;
  scan_busy, committed : boolean;
  next_scan : scan_count_t;

  -- request side, TCK
  req, wanted, ack_s1, ack_view : boolean;
  req_data, ack_s1_tag, ack_view_tag : access_t;

  -- access side, clk
  in_reset, ack, armed, req_s1, req_view, result_error : boolean;
  req_s1_tag, req_view_tag, result_data : access_t;

  -- snapshot channel
  sreq, sack, sreq_s1, sreq_view, sack_s1, sack_view : boolean;
  status_done, status_fail : boolean;
  sack_s1_tag, sack_view_tag, snapshot : word_t;

  -- checker state
  fate : array [1..ACCESSES] of fate_t;
  performed, saw_busy : array [1..ACCESSES] of boolean;
  quiet : boolean;

function tck_busy() : boolean;
begin
  return held != 0 | req | ack_view;
end;

-- TCK may not run during power-on reset, so req can come up either way.
-- Fields left unassigned start undefined.
ruleset power_up_req : boolean do
startstate
  scan := 0;
  next_scan := 1;
  held := 0;
  through_update := 0;
  req := power_up_req;
  if req then
    req_data := 0;
    wanted := false;
    req_s1_tag := 0;
    req_view_tag := 0;
  end;
  ack_s1 := false;
  ack_view := false;
  in_reset := false;
  ack := false;
  armed := false;
  req_s1 := req;
  req_view := req;
  result_data := 0;
  result_error := true;
  sreq := false;
  sack := false;
  sreq_s1 := false;
  sreq_view := false;
  sack_s1 := false;
  sack_view := false;
  status_done := false;
  status_fail := false;
  snapshot := 0;
  for i : 1..ACCESSES do
    fate[i] := unscanned;
    performed[i] := false;
    saw_busy[i] := false;
  end;
  quiet := false;
end;
end;

-- TAP events

rule "Capture-DR" scan = 0 & next_scan <= ACCESSES ==>
begin
  if held != 0 then
    committed := true;
  end;
  through_update := 0;
  scan := next_scan;
  next_scan := next_scan + 1;
  scan_busy := tck_busy();
  fate[scan] := scan_busy ? refused : scanned;
  saw_busy[scan] := scan_busy;
end;

rule "Update-DR" scan != 0 ==>
begin
  if !scan_busy then
    if held != 0 then
      error "Update-DR found a request already held";
    end;
    held := scan;
    committed := false;
    fate[scan] := pending;
  end;
  through_update := scan;
  scan := 0;
  undefine scan_busy;
end;

rule "Run-Test/Idle or Capture-IR" held != 0 & !committed ==>
begin
  committed := true;
  through_update := 0;
end;

rule "Test-Logic-Reset" !quiet ==>
begin
  if through_update != 0 then
    fate[through_update] := discarded;
    through_update := 0;
  end;
  if scan != 0 then
    fate[scan] := discarded;
    scan := 0;
    undefine scan_busy;
  end;
  if held != 0 then
    fate[held] := discarded;
    held := 0;
    undefine committed;
  end;
  if req & wanted then
    fate[req_data] := abandoned;
  end;
  if req then
    wanted := false;
  end;
end;

-- TCK edge
-- The TCK side never ends a handshake on its own. A reset only marks the
-- outstanding access unwanted, and req falls when its ack has been seen.

ruleset hold_ack : boolean; hold_sack : boolean do
rule "TCK edge"
begin
  -- access handshake
  if req & ack_view then
    if wanted then
      if ack_view_tag != result_data then
        error "result register changed while the TCK side sampled it";
      end;
      if result_error then
        fate[req_data] := errored;
      else
        if result_data != req_data | !performed[req_data] then
          error "success reported for an access not performed";
        end;
        fate[req_data] := completed;
      end;
    end;
    req := false;
    undefine req_data;
    undefine wanted;
  elsif !req & !ack_view & held != 0 & committed then
    req := true;
    req_data := held;
    wanted := true;
    fate[held] := issued;
    held := 0;
    undefine committed;
  end;

  -- snapshot handshake
  if sreq & sack_view then
    if sack_view_tag != snapshot then
      error "snapshot register changed while the TCK side sampled it";
    end;
    if snapshot = 2 then
      error "snapshot shows done without fail";
    end;
    sreq := false;
  elsif !sreq & !sack_view then
    sreq := true;
  end;

  -- synchronizers
  ack_view := ack_s1;
  if ack_s1 then ack_view_tag := ack_s1_tag; else undefine ack_view_tag; end;
  if !(hold_ack & ack_s1 != ack) then
    ack_s1 := ack;
    if ack then ack_s1_tag := result_data; else undefine ack_s1_tag; end;
  end;
  sack_view := sack_s1;
  if sack_s1 then sack_view_tag := sack_s1_tag; else undefine sack_view_tag; end;
  if !(hold_sack & sack_s1 != sack) then
    sack_s1 := sack;
    if sack then sack_s1_tag := snapshot; else undefine sack_s1_tag; end;
  end;
end;
end;

-- clk edge

ruleset hold_req : boolean; hold_sreq : boolean do
rule "clk edge"
begin
  -- access handshake
  if armed & ack then
    error "clk side armed with ack high";
  end;
  if req_view then
    if !ack then
      if armed & !in_reset then
        if isundefined(req_data) then
          error "access performed with no request on the TCK side";
        elsif req_data = 0 then
          error "access performed for a power-up request";
        elsif req_view_tag != req_data then
          error "request register changed under the clk side's view";
        elsif fate[req_data] != issued & fate[req_data] != abandoned then
          error "access performed that was not outstanding";
        elsif performed[req_data] then
          error "access performed twice";
        end;
        performed[req_data] := true;
        result_data := req_data;
        result_error := false;
      else
        -- unarmed or in reset: answer with error, leave result data alone
        result_error := true;
      end;
      ack := true;
      armed := false;
    end;
  else
    ack := false;
    armed := !in_reset;
  end;

  -- snapshot handshake
  if sreq_view then
    if !sack then
      snapshot := (status_done ? 2 : 0) + (status_fail ? 1 : 0);
      sack := true;
    end;
  else
    sack := false;
  end;

  -- synchronizers, never reset
  req_view := req_s1;
  if req_s1 then req_view_tag := req_s1_tag; else undefine req_view_tag; end;
  if !(hold_req & req_s1 != req) then
    req_s1 := req;
    if req then req_s1_tag := req_data; else undefine req_s1_tag; end;
  end;
  sreq_view := sreq_s1;
  if !(hold_sreq & sreq_s1 != sreq) then
    sreq_s1 := sreq;
  end;
end;
end;

-- failing run ends
rule "run ends with a failure" !in_reset & !status_done ==>
begin
  status_done := true;
  status_fail := true;
end;

-- clk-side reset
rule "rst_n asserted" !in_reset & !quiet ==>
begin
  in_reset := true;
  armed := false;
  status_done := false;
  status_fail := false;
end;

rule "rst_n released" in_reset ==>
begin
  in_reset := false;
end;

-- no resets from here on, for the progress checks
rule "resets stop" !quiet ==>
begin
  quiet := true;
end;

invariant "performed only when issued"
  forall i : 1..ACCESSES do
    performed[i] -> (fate[i] = issued | fate[i] = abandoned |
                     fate[i] = completed | fate[i] = errored)
  end;

invariant "a scan that captured busy issues nothing"
  forall i : 1..ACCESSES do
    saw_busy[i] -> (fate[i] = refused | fate[i] = discarded)
  end;

invariant "a discarded scan has no effect"
  forall i : 1..ACCESSES do
    fate[i] = discarded -> !performed[i]
  end;

invariant "completed accesses were performed"
  forall i : 1..ACCESSES do
    fate[i] = completed -> performed[i]
  end;

liveness "every access completes without resets"
  !quiet | (!in_reset & scan = 0 & held = 0 & !req & !ack_view & !ack);

liveness "snapshots keep completing"
  !quiet | (sreq & sack_view);
