-- Epoch handshake

const
  NUPD: 2;
  NREQ: 2;
  NRESET: 1;
  REGIONS: 3;
  OUTSTANDING: 2;
  DEPTH: 2;
  NEPOCH: NREQ + 1;

type
  copy_t: 0..1;
  num_t: 0..NUPD;
  epoch_t: 0..NEPOCH;
  region_t: 0..REGIONS-1;
  burst_t: 0..REGIONS;
  out_t: 0..OUTSTANDING;
  manager_t: enum { WAITCLEAR, IDLE, MARKREQ, INFLIGHT, FLUSH, DRAIN };
  response_t: enum { OKAY, SLVERR };

  item_t: record
    mark: boolean;
    epoch: epoch_t;
    copy: copy_t;
    region: region_t;
  end;

  image_t: array [region_t] of num_t;

var
  -- reset and reference
  in_reset: boolean;
  resets: 0..NRESET;
  accepted: num_t;
  requests: 0..NREQ;
  acc: array [epoch_t] of num_t;

  -- swap sources and manager
  request: boolean;
  waiting: boolean;
  manager: manager_t;
  held: boolean;
  held_count: 0..NREQ;
  held_flag: boolean;

  -- messages
  marker_req: boolean;
  marker_done: boolean;
  flush_start: boolean;
  flush_done: boolean;
  drain_start: boolean;
  drain_done: boolean;
  clear_done: boolean;

  -- intake and pipeline
  intake_epoch: epoch_t;
  queue: array [0..DEPTH-1] of item_t;
  qn: 0..DEPTH;
  flight: array [0..DEPTH-1] of item_t;
  fn: 0..DEPTH;
  active: copy_t;
  issue_epoch: epoch_t;

  -- counter copies, macro and cache
  macro: array [copy_t] of image_t;
  cache: array [copy_t] of image_t;
  clearing: boolean;
  flushing: boolean;
  flush_copy: copy_t;

  -- drain and memory
  draining: boolean;
  drain_copy: copy_t;
  drain_epoch: epoch_t;
  next_burst: burst_t;
  outstanding: out_t;
  next_response: burst_t;
  drained: num_t;
  errors: 0..REGIONS;
  failed: boolean;
  first_error: region_t;
  first_slverr: region_t;
  aw: array [0..OUTSTANDING-1] of region_t;
  awn: out_t;
  aw_data: array [0..OUTSTANDING-1] of num_t;
  b: array [0..OUTSTANDING-1] of response_t;
  bn: out_t;

function copy_clear(c: copy_t): boolean;
begin
  for r: region_t do
    if macro[c][r] != 0 | cache[c][r] != 0 then return false; endif;
  endfor;
  return true;
end;

procedure send(var slot: boolean);
begin
  assert !slot "message sent while the previous one is unread";
  slot := true;
end;

-- Start a swap by asking the intake for a marker
procedure start_swap();
begin
  manager := MARKREQ;
  send(marker_req);
end;

procedure reset_state();
begin
  request := false;
  waiting := false;
  manager := WAITCLEAR;
  held := false;
  held_count := 0;
  held_flag := false;
  marker_req := false;
  marker_done := false;
  flush_start := false;
  flush_done := false;
  drain_start := false;
  drain_done := false;
  clear_done := false;
  intake_epoch := 0;
  undefine queue;
  qn := 0;
  undefine flight;
  fn := 0;
  active := 0;
  issue_epoch := 0;
  accepted := 0;
  requests := requests;
  for e: epoch_t do acc[e] := 0; endfor;
  clearing := false;
  flushing := false;
  undefine flush_copy;
  draining := false;
  undefine drain_copy;
  undefine drain_epoch;
  next_burst := 0;
  outstanding := 0;
  next_response := 0;
  drained := 0;
  errors := 0;
  failed := false;
  undefine first_error;
  undefine first_slverr;
  undefine aw;
  undefine aw_data;
  awn := 0;
  undefine b;
  bn := 0;
end;

startstate
begin
  in_reset := true;
  resets := 0;
  requests := 0;
  for c: copy_t do for r: region_t do
    macro[c][r] := 0;
    cache[c][r] := 0;
  endfor; endfor;
  reset_state();
end;

-- Reset and clear

rule "reset asserted"
  !in_reset & resets < NRESET
==>
begin
  in_reset := true;
  resets := resets + 1;
  reset_state();
end;

rule "reset released"
  in_reset
==>
begin
  in_reset := false;
  clearing := true;
end;

rule "clear both copies"
  !in_reset & clearing
==>
begin
  for c: copy_t do for r: region_t do
    macro[c][r] := 0;
    cache[c][r] := 0;
  endfor; endfor;
  clearing := false;
  send(clear_done);
end;

-- Swap sources, any combination in one cycle

ruleset timer: boolean; command: boolean; tick: boolean do
  rule "swap sources"
    !in_reset & requests < NREQ & (timer | command | tick)
  ==>
  begin
    request := true;
    waiting := true;
    requests := requests + 1;
  end;
endruleset;

-- Epoch manager

rule "manager takes a request"
  !in_reset & request
==>
begin
  request := false;
  if manager = IDLE then
    start_swap();
  else
    if held_count < NREQ then held_count := held_count + 1; endif;
    held := true;
    held_flag := true;
  endif;
end;

rule "manager receives clear_done"
  !in_reset & clear_done
==>
begin
  clear_done := false;
  assert manager = WAITCLEAR "clear_done in a state that does not expect it";
  if held then
    held := false;
    start_swap();
  else
    manager := IDLE;
  endif;
end;

rule "manager receives marker_done"
  !in_reset & marker_done
==>
begin
  marker_done := false;
  assert manager = INFLIGHT "marker_done in a state that does not expect it";
  manager := FLUSH;
  send(flush_start);
end;

rule "manager receives flush_done"
  !in_reset & flush_done
==>
begin
  flush_done := false;
  assert manager = FLUSH "flush_done in a state that does not expect it";
  manager := DRAIN;
  send(drain_start);
end;

rule "manager receives drain_done"
  !in_reset & drain_done
==>
begin
  drain_done := false;
  assert manager = DRAIN "drain_done in a state that does not expect it";
  if held then
    held := false;
    start_swap();
  else
    manager := IDLE;
  endif;
end;

-- Intake, an update or the marker per cycle

ruleset region: region_t do
  rule "intake accepts an update"
    !in_reset & !clearing & manager != WAITCLEAR & accepted < NUPD & qn < DEPTH
  ==>
  begin
    queue[qn].mark := false;
    queue[qn].epoch := intake_epoch;
    queue[qn].region := region;
    undefine queue[qn].copy;
    qn := qn + 1;
    accepted := accepted + 1;
    acc[intake_epoch] := acc[intake_epoch] + 1;
  end;
endruleset;

rule "intake accepts the marker"
  !in_reset & marker_req & qn < DEPTH
==>
begin
  marker_req := false;
  assert !clearing & manager != WAITCLEAR "marker accepted during the clear";
  queue[qn].mark := true;
  queue[qn].epoch := intake_epoch;
  undefine queue[qn].region;
  undefine queue[qn].copy;
  qn := qn + 1;
  intake_epoch := intake_epoch + 1;
  waiting := false;

  -- Take the marker as a handshake in the same cycle, because a message
  -- could be overtaken by the marker reaching commit.
  assert manager = MARKREQ "marker accepted in a state that does not expect it";
  manager := INFLIGHT;
end;

-- Issue flips the copy at the marker

rule "issue"
  !in_reset & qn > 0 & fn < DEPTH
==>
begin
  flight[fn] := queue[0];
  flight[fn].copy := active;
  if queue[0].mark then
    assert copy_clear(1 - active) "shadow copy not clear when it becomes active";
    active := 1 - active;
    issue_epoch := issue_epoch + 1;
  else
    assert queue[0].epoch = issue_epoch "update issued into another epoch";
  endif;
  fn := fn + 1;
  for k := 0 to DEPTH-2 do queue[k] := queue[k + 1]; endfor;
  undefine queue[DEPTH-1];
  qn := qn - 1;
end;

-- Commit into the cache or the macro of the issue copy

ruleset to_cache: boolean do
  rule "commit"
    !in_reset & fn > 0
  ==>
  var c: copy_t;
  begin
    if flight[0].mark then
      send(marker_done);
    else
      c := flight[0].copy;
      if to_cache then
        cache[c][flight[0].region] := cache[c][flight[0].region] + 1;
      else
        macro[c][flight[0].region] := macro[c][flight[0].region] + 1;
      endif;
    endif;
    for k := 0 to DEPTH-2 do flight[k] := flight[k + 1]; endfor;
    undefine flight[DEPTH-1];
    fn := fn - 1;
  end;
endruleset;

-- Bank controller flush of the old copy

rule "bank receives flush_start"
  !in_reset & flush_start
==>
begin
  flush_start := false;
  assert !flushing & !draining "flush_start in a state that does not expect it";
  flushing := true;
  flush_copy := 1 - active;
end;

rule "flush writes back and invalidates"
  !in_reset & flushing
==>
begin
  for r: region_t do
    macro[flush_copy][r] := macro[flush_copy][r] + cache[flush_copy][r];
    cache[flush_copy][r] := 0;
  endfor;
  flushing := false;
  undefine flush_copy;
  send(flush_done);
end;

-- Drain of the shadow copy

rule "drain receives drain_start"
  !in_reset & drain_start
==>
begin
  drain_start := false;
  assert !draining & !flushing "drain_start in a state that does not expect it";
  draining := true;
  drain_copy := 1 - active;
  drain_epoch := issue_epoch - 1;
  next_burst := 0;
  next_response := 0;
  outstanding := 0;
  drained := 0;
  failed := false;
  undefine first_error;
end;

rule "drain sends a burst"
  !in_reset & draining & next_burst < REGIONS & outstanding < OUTSTANDING
==>
begin
  assert awn < OUTSTANDING "burst sent with the channel full";
  aw[awn] := next_burst;
  aw_data[awn] := macro[drain_copy][next_burst];
  awn := awn + 1;
  drained := drained + macro[drain_copy][next_burst];
  macro[drain_copy][next_burst] := 0;
  next_burst := next_burst + 1;
  outstanding := outstanding + 1;
end;

ruleset response: response_t do
  rule "memory answers a burst"
    !in_reset & awn > 0
  ==>
  begin
    if response = SLVERR & isundefined(first_slverr) then
      first_slverr := aw[0];
    endif;
    b[bn] := response;
    bn := bn + 1;
    for k := 0 to OUTSTANDING-2 do
      if k + 1 < awn then
        aw[k] := aw[k + 1];
        aw_data[k] := aw_data[k + 1];
      else
        undefine aw[k];
        undefine aw_data[k];
      endif;
    endfor;
    undefine aw[OUTSTANDING-1];
    undefine aw_data[OUTSTANDING-1];
    awn := awn - 1;
  end;
endruleset;

rule "drain receives a response"
  !in_reset & bn > 0
==>
begin
  assert draining & outstanding > 0 "write response in a state that does not expect it";
  if b[0] = SLVERR then
    if !failed then first_error := next_response; endif;
    failed := true;
    if errors < REGIONS then errors := errors + 1; endif;
  endif;
  for k := 0 to OUTSTANDING-2 do
    if k + 1 < bn then b[k] := b[k + 1]; else undefine b[k]; endif;
  endfor;
  undefine b[OUTSTANDING-1];
  bn := bn - 1;
  outstanding := outstanding - 1;
  next_response := next_response + 1;
end;

rule "drain finishes"
  !in_reset & draining & next_burst = REGIONS & outstanding = 0
==>
begin
  assert drained = acc[drain_epoch] "drained image differs from the updates accepted in its epoch";
  assert copy_clear(drain_copy) "shadow copy not all zero after the drain";
  if failed then
    assert first_error = first_slverr "captured address is not the first failing burst";
  else
    assert isundefined(first_slverr) "failing burst not flagged";
  endif;
  draining := false;
  undefine drain_copy;
  undefine drain_epoch;
  next_burst := 0;
  next_response := 0;
  drained := 0;
  undefine first_slverr;
  send(drain_done);
end;

-- Nothing in flight and nothing owed
rule "quiescent"
  !in_reset & manager = IDLE & !request & qn = 0 & fn = 0 & !draining & !flushing
==>
begin
end;

invariant "a held swap never waits while the manager is idle"
  manager = IDLE -> !held;

invariant "a swap request is never lost"
  waiting -> (request | held | manager = MARKREQ | in_reset);

invariant "no port accepts during reset or clear"
  (in_reset | clearing) -> (qn = 0 & fn = 0 & !marker_req);

liveness "every swap request results in a swap"
  !waiting;
