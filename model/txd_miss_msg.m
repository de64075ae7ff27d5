-- Miss, fill and wake messages

-- Each channel holds at most one message per (cluster, line, slot), because
-- a second request for a line that is already pending joins its MSHR. A send
-- into a full channel is a protocol error. Channels are delivered in any
-- order, which covers out-of-order DRAM returns.

const
  NUM_CLUSTERS: 2;
  NUM_LANES: 2;
  NUM_LINES: 1;
  NUM_SLOTS: 2;
  L1_MSHRS: 1;
  STEPS: 1;

type
  cluster_t: 0..NUM_CLUSTERS-1;
  lane_t: 0..NUM_LANES-1;
  line_t: 0..NUM_LINES-1;
  slot_t: 0..NUM_SLOTS-1;
  steps_t: 0..STEPS;
  count_t: 0..NUM_LINES*NUM_SLOTS;

  thread_state_t: enum { T_IDLE, T_PARKED };

  thread_t: record
    state: thread_state_t;
    steps: steps_t;
    slot: slot_t;
    line: line_t;
    -- Marks a step issued again after a lost wake, for the cover points only
    retry: boolean;
  end;

  l1_entry_t: record
    valid: boolean;
    mshr_busy: boolean;
    mshr_filled: boolean;
    mshr_err: boolean;
    waiter: array [lane_t] of boolean;
  end;

  l2_entry_t: record
    valid: boolean;
    mshr_busy: boolean;
    waiter: array [cluster_t] of boolean;
  end;

  resp_t: record
    full: boolean;
    err: boolean;
    data: slot_t;
  end;

var
  threads: array [cluster_t] of array [lane_t] of thread_t;
  l1: array [cluster_t] of array [line_t] of array [slot_t] of l1_entry_t;
  l2: array [line_t] of array [slot_t] of l2_entry_t;
  l2_req: array [cluster_t] of array [line_t] of array [slot_t] of boolean;
  l2_resp: array [cluster_t] of array [line_t] of array [slot_t] of resp_t;
  dram_req: array [line_t] of array [slot_t] of boolean;
  dram_resp: array [line_t] of array [slot_t] of resp_t;

-- Helpers

function mshrs_in_use(c: cluster_t): count_t;
var n: count_t;
begin
  n := 0;
  for ln: line_t do
    for s: slot_t do
      if l1[c][ln][s].mshr_busy then n := n + 1; endif;
    endfor;
  endfor;
  return n;
end;

function no_waiters(c: cluster_t; ln: line_t; s: slot_t): boolean;
begin
  for l: lane_t do
    if l1[c][ln][s].waiter[l] then return false; endif;
  endfor;
  return true;
end;

procedure complete_step(c: cluster_t; l: lane_t; d: slot_t; e: boolean);
begin
  assert (e | d = threads[c][l].slot) "step completed with another slot's data";
  threads[c][l].steps := threads[c][l].steps - 1;
  threads[c][l].state := T_IDLE;
  threads[c][l].retry := false;
  undefine threads[c][l].line;
end;

procedure send_l2_resp(c: cluster_t; ln: line_t; s: slot_t; e: boolean; d: slot_t);
begin
  assert !l2_resp[c][ln][s].full "second L2 response to one L1 MSHR";
  l2_resp[c][ln][s].full := true;
  l2_resp[c][ln][s].err := e;
  l2_resp[c][ln][s].data := d;
end;

procedure send_dram_resp(ln: line_t; s: slot_t; e: boolean);
begin
  assert !dram_resp[ln][s].full "second DRAM response to one L2 MSHR";
  dram_resp[ln][s].full := true;
  dram_resp[ln][s].err := e;
  dram_resp[ln][s].data := s;
end;

-- Lane steps

ruleset c: cluster_t; l: lane_t; ln: line_t do

  rule "hit"
    threads[c][l].state = T_IDLE & threads[c][l].steps > 0 &
    l1[c][ln][threads[c][l].slot].valid
  ==>
  begin
    cover "a step issued again after a lost wake hits" threads[c][l].retry;
    complete_step(c, l, threads[c][l].slot, false);
  end;

  rule "miss joins a pending MSHR"
    threads[c][l].state = T_IDLE & threads[c][l].steps > 0 &
    !l1[c][ln][threads[c][l].slot].valid &
    l1[c][ln][threads[c][l].slot].mshr_busy &
    !l1[c][ln][threads[c][l].slot].mshr_filled
  ==>
  var s: slot_t;
  begin
    s := threads[c][l].slot;
    cover "a step issued again after a lost wake joins" threads[c][l].retry;
    assert !l1[c][ln][s].waiter[l] "lane already waits on this MSHR";
    l1[c][ln][s].waiter[l] := true;
    threads[c][l].state := T_PARKED;
    threads[c][l].line := ln;
  end;

  rule "miss allocates an MSHR"
    threads[c][l].state = T_IDLE & threads[c][l].steps > 0 &
    !l1[c][ln][threads[c][l].slot].valid &
    !l1[c][ln][threads[c][l].slot].mshr_busy &
    mshrs_in_use(c) < L1_MSHRS
  ==>
  var s: slot_t;
  begin
    s := threads[c][l].slot;
    cover "a step issued again after a lost wake allocates" threads[c][l].retry;
    assert !l2_req[c][ln][s] "second L2 request for one line";
    l1[c][ln][s].mshr_busy := true;
    l1[c][ln][s].mshr_filled := false;
    l1[c][ln][s].mshr_err := false;
    l1[c][ln][s].waiter[l] := true;
    threads[c][l].state := T_PARKED;
    threads[c][l].line := ln;
    l2_req[c][ln][s] := true;
  end;

endruleset;

-- Start the next round once every thread is done, mixing slots

rule "new round"
  forall c: cluster_t do forall l: lane_t do
    threads[c][l].state = T_IDLE & threads[c][l].steps = 0
  endforall endforall
==>
begin
  for c: cluster_t do
    for l: lane_t do
      threads[c][l].steps := STEPS;
      threads[c][l].slot := (threads[c][l].slot + l + 1) % NUM_SLOTS;
    endfor;
  endfor;
end;

-- L1 and L2 replacement

ruleset c: cluster_t; ln: line_t; s: slot_t do
  rule "L1 evicts a line"
    l1[c][ln][s].valid
  ==>
  begin
    l1[c][ln][s].valid := false;
  end;
endruleset;

ruleset ln: line_t; s: slot_t do
  rule "L2 evicts a line"
    l2[ln][s].valid
  ==>
  begin
    l2[ln][s].valid := false;
  end;
endruleset;

-- L2 takes a line request

ruleset c: cluster_t; ln: line_t; s: slot_t do
  rule "L2 request"
    l2_req[c][ln][s]
  ==>
  begin
    l2_req[c][ln][s] := false;
    if l2[ln][s].valid then
      send_l2_resp(c, ln, s, false, s);
    elsif l2[ln][s].mshr_busy then
      assert !l2[ln][s].waiter[c] "cluster already waits on this L2 MSHR";
      l2[ln][s].waiter[c] := true;
    else
      l2[ln][s].mshr_busy := true;
      l2[ln][s].waiter[c] := true;
      assert !dram_req[ln][s] "second DRAM read for one line";
      dram_req[ln][s] := true;
    endif;
  end;
endruleset;

-- DRAM answers, good or failed

ruleset ln: line_t; s: slot_t; e: boolean do
  rule "DRAM read"
    dram_req[ln][s]
  ==>
  begin
    dram_req[ln][s] := false;
    send_dram_resp(ln, s, e);
  end;
endruleset;

-- L2 fill answers every waiting cluster; an error fill is not cached

ruleset ln: line_t; s: slot_t do
  rule "L2 fill"
    dram_resp[ln][s].full
  ==>
  begin
    assert l2[ln][s].mshr_busy "DRAM response with no L2 MSHR";
    if !dram_resp[ln][s].err then
      l2[ln][s].valid := true;
    endif;
    for c: cluster_t do
      if l2[ln][s].waiter[c] then
        send_l2_resp(c, ln, s, dram_resp[ln][s].err, dram_resp[ln][s].data);
        l2[ln][s].waiter[c] := false;
      endif;
    endfor;
    l2[ln][s].mshr_busy := false;
    dram_resp[ln][s].full := false;
    undefine dram_resp[ln][s].err;
    undefine dram_resp[ln][s].data;
  end;
endruleset;

-- L1 fill sets the tag before any waiter wakes

ruleset c: cluster_t; ln: line_t; s: slot_t do
  rule "L1 fill"
    l2_resp[c][ln][s].full
  ==>
  begin
    assert l1[c][ln][s].mshr_busy & !l1[c][ln][s].mshr_filled
      "L2 response with no waiting L1 MSHR";
    assert (l2_resp[c][ln][s].err | l2_resp[c][ln][s].data = s) "line of another slot";
    if !l2_resp[c][ln][s].err then
      l1[c][ln][s].valid := true;
    endif;
    l1[c][ln][s].mshr_filled := true;
    l1[c][ln][s].mshr_err := l2_resp[c][ln][s].err;
    l2_resp[c][ln][s].full := false;
    undefine l2_resp[c][ln][s].err;
    undefine l2_resp[c][ln][s].data;
  end;
endruleset;

-- Wake one waiter per lane, then free the drained MSHR

ruleset c: cluster_t; l: lane_t; ln: line_t; s: slot_t do
  rule "wake one waiter"
    l1[c][ln][s].mshr_busy & l1[c][ln][s].mshr_filled & l1[c][ln][s].waiter[l]
  ==>
  begin
    assert threads[c][l].state = T_PARKED & threads[c][l].line = ln &
      threads[c][l].slot = s "wake for a thread that is not parked on this line";
    l1[c][ln][s].waiter[l] := false;
    complete_step(c, l, s, l1[c][ln][s].mshr_err);
  end;

  -- A wake that finds no room for its match record is lost. The thread
  -- issues the step again, and the MSHR frees as usual.
  rule "wake lost"
    l1[c][ln][s].mshr_busy & l1[c][ln][s].mshr_filled & l1[c][ln][s].waiter[l]
  ==>
  begin
    assert threads[c][l].state = T_PARKED & threads[c][l].line = ln &
      threads[c][l].slot = s "wake for a thread that is not parked on this line";
    cover "an error wake is lost" l1[c][ln][s].mshr_err;
    l1[c][ln][s].waiter[l] := false;
    threads[c][l].state := T_IDLE;
    threads[c][l].retry := true;
    undefine threads[c][l].line;
  end;
endruleset;

ruleset c: cluster_t; ln: line_t; s: slot_t do
  rule "free a drained MSHR"
    l1[c][ln][s].mshr_busy & l1[c][ln][s].mshr_filled & no_waiters(c, ln, s)
  ==>
  begin
    l1[c][ln][s].mshr_busy := false;
    l1[c][ln][s].mshr_filled := false;
    l1[c][ln][s].mshr_err := false;
  end;
endruleset;

-- Start state

startstate
begin
  for c: cluster_t do
    for l: lane_t do
      threads[c][l].state := T_IDLE;
      threads[c][l].steps := STEPS;
      threads[c][l].slot := l % NUM_SLOTS;
      threads[c][l].retry := false;
      undefine threads[c][l].line;
    endfor;
    for ln: line_t do
      for s: slot_t do
        l1[c][ln][s].valid := false;
        l1[c][ln][s].mshr_busy := false;
        l1[c][ln][s].mshr_filled := false;
        l1[c][ln][s].mshr_err := false;
        for l: lane_t do
          l1[c][ln][s].waiter[l] := false;
        endfor;
        l2_req[c][ln][s] := false;
        l2_resp[c][ln][s].full := false;
        undefine l2_resp[c][ln][s].err;
        undefine l2_resp[c][ln][s].data;
      endfor;
    endfor;
  endfor;
  for ln: line_t do
    for s: slot_t do
      l2[ln][s].valid := false;
      l2[ln][s].mshr_busy := false;
      for c: cluster_t do
        l2[ln][s].waiter[c] := false;
      endfor;
      dram_req[ln][s] := false;
      dram_resp[ln][s].full := false;
      undefine dram_resp[ln][s].err;
      undefine dram_resp[ln][s].data;
    endfor;
  endfor;
end;

-- Properties

invariant "every parked thread has its waiter bit"
  forall c: cluster_t do forall l: lane_t do
    threads[c][l].state = T_PARKED ->
      (l1[c][threads[c][l].line][threads[c][l].slot].mshr_busy &
       l1[c][threads[c][l].line][threads[c][l].slot].waiter[l])
  endforall endforall;

invariant "every waiter bit belongs to a parked thread"
  forall c: cluster_t do forall ln: line_t do forall s: slot_t do forall l: lane_t do
    l1[c][ln][s].waiter[l] ->
      (threads[c][l].state = T_PARKED & threads[c][l].line = ln & threads[c][l].slot = s)
  endforall endforall endforall endforall;

invariant "an idle MSHR has no waiters"
  forall c: cluster_t do forall ln: line_t do forall s: slot_t do
    !l1[c][ln][s].mshr_busy -> no_waiters(c, ln, s)
  endforall endforall endforall;

invariant "an unfilled L1 MSHR has its line on the way"
  forall c: cluster_t do forall ln: line_t do forall s: slot_t do
    (l1[c][ln][s].mshr_busy & !l1[c][ln][s].mshr_filled) ->
      (l2_req[c][ln][s] | l2[ln][s].waiter[c] | l2_resp[c][ln][s].full)
  endforall endforall endforall;

invariant "an L2 MSHR has its DRAM read on the way"
  forall ln: line_t do forall s: slot_t do
    l2[ln][s].mshr_busy -> (dram_req[ln][s] | dram_resp[ln][s].full)
  endforall endforall;

invariant "at most L1_MSHRS busy"
  forall c: cluster_t do mshrs_in_use(c) <= L1_MSHRS endforall;

liveness "every step completes"
  forall c: cluster_t do forall l: lane_t do
    threads[c][l].state = T_IDLE & threads[c][l].steps = 0
  endforall endforall;
