-- L1 pipeline, cycle by cycle

const
  -- The clock rule names lanes 0 and 1 in its parameters
  NUM_LANES: 2;
  LANE_THREADS: 2;
  L1_WAYS: 2;
  L1_MSHRS: 2;
  NUM_SLOTS: 2;
  -- (line 0, slot 0), (line 0, slot 1), (line 1, slot 0)
  NUM_KEYS: 3;

type
  lane_t: 0..NUM_LANES-1;
  entry_t: 0..LANE_THREADS-1;
  way_t: 0..L1_WAYS-1;
  mshr_id_t: 0..L1_MSHRS-1;
  key_t: 0..NUM_KEYS-1;
  -- A line's data is its key, and an error response carries NUM_KEYS
  data_t: 0..NUM_KEYS;
  -- (thread, key) picks of the two lanes and (MSHR, error) offers of the
  -- L2, with the top value for none
  pick0_t: 0..LANE_THREADS*NUM_KEYS;
  pick1_t: 0..NUM_KEYS;
  offer_t: 0..2*L1_MSHRS;

  outcome_t: enum { STEP_HIT, STEP_LOST, STEP_PARKED };
  thread_state_t: enum { T_READY, T_BUSY, T_PARKED, T_DONE };
  way_state_t: enum { WAY_INVALID, WAY_PENDING, WAY_VALID };
  mshr_state_t: enum { MSHR_FREE, MSHR_PENDING, MSHR_WAKING };

  thread_t: record
    state: thread_state_t;
    key: key_t;
  end;

  lane_reg_t: record
    valid: boolean;
    entry: entry_t;
  end;

  served_reg_t: record
    valid: boolean;
    served: boolean;
    entry: entry_t;
  end;

  result_reg_t: record
    valid: boolean;
    entry: entry_t;
    outcome: outcome_t;
    word: data_t;
  end;

  way_r_t: record
    state: way_state_t;
    key: key_t;
    mshr: mshr_id_t;
    data: data_t;
  end;

  mshr_r_t: record
    state: mshr_state_t;
    key: key_t;
    way: way_t;
    req_pending: boolean;
  end;

  waiter_r_t: record
    valid: boolean;
    mshr: mshr_id_t;
  end;

  wake_r_t: record
    valid: boolean;
    entry: entry_t;
    word: data_t;
    err: boolean;
  end;

  hw_t: record
    -- S0 output flops and S1 address stage
    issue: array [lane_t] of lane_reg_t;
    s2: array [lane_t] of lane_reg_t;
    -- S2 bank arbitration
    arb_next: lane_t;
    s3_bank_valid: boolean;
    s3_bank_key: key_t;
    s3: array [lane_t] of served_reg_t;
    -- S3 tags, data RAM and outcome registers
    way: array [way_t] of way_r_t;
    lru: way_t;
    s4: array [lane_t] of served_reg_t;
    s4_outcome: outcome_t;
    s4_mshr: mshr_id_t;
    s4_rdata: data_t;
    -- S4 response registers
    result: array [lane_t] of result_reg_t;
    -- MSHR table and line request
    mshr: array [mshr_id_t] of mshr_r_t;
    req_valid: boolean;
    req_tag: mshr_id_t;
    req_key: key_t;
    -- L2: accepted requests and the response on offer
    l2_busy: array [mshr_id_t] of boolean;
    l2_key: array [mshr_id_t] of key_t;
    resp_valid: boolean;
    resp_tag: mshr_id_t;
    resp_err: boolean;
    resp_data: data_t;
    -- Fill register and wake engine
    fill_valid: boolean;
    fill_id: mshr_id_t;
    fill_err: boolean;
    fill_data: data_t;
    fill_way: way_t;
    wake_active: boolean;
    wake_id: mshr_id_t;
    wake_err: boolean;
    wake_data: data_t;
    waiter: array [lane_t] of array [entry_t] of waiter_r_t;
    wake: array [lane_t] of wake_r_t;
  end;

var
  hw: hw_t;
  thr: array [lane_t] of array [entry_t] of thread_t;

-- Counting helpers

-- Lane 1 runs one thread, which keeps the state count within the time limit
function runs(l: lane_t; e: entry_t): boolean;
begin
  return l = 0 | e = 0;
end;

function stage_count(l: lane_t; e: entry_t): 0..5;
var n: 0..5;
begin
  n := 0;
  if hw.issue[l].valid & hw.issue[l].entry = e then n := n + 1; endif;
  if hw.s2[l].valid & hw.s2[l].entry = e then n := n + 1; endif;
  if hw.s3[l].valid & hw.s3[l].entry = e then n := n + 1; endif;
  if hw.s4[l].valid & hw.s4[l].entry = e then n := n + 1; endif;
  if hw.result[l].valid & hw.result[l].entry = e then n := n + 1; endif;
  return n;
end;

function waiter_count(l: lane_t; e: entry_t): 0..2;
var n: 0..2;
begin
  n := 0;
  if hw.waiter[l][e].valid then n := n + 1; endif;
  if hw.wake[l].valid & hw.wake[l].entry = e then n := n + 1; endif;
  return n;
end;

function parked_in_result(l: lane_t; e: entry_t): boolean;
begin
  return hw.result[l].valid & hw.result[l].entry = e & hw.result[l].outcome = STEP_PARKED;
end;

function all_done(): boolean;
begin
  for l: lane_t do
    for e: entry_t do
      if thr[l][e].state != T_DONE then return false; endif;
    endfor;
  endfor;
  return true;
end;

function free_after_edge(): boolean;
begin
  -- The L2 may offer a new response once the one on offer is taken
  return !hw.resp_valid | !hw.fill_valid | !hw.wake_active;
end;

-- Front: pick a ready thread of a lane and the line of its step

function issue_ok(l: lane_t; e: entry_t; k: key_t): boolean;
begin
  return thr[l][e].state = T_READY &
         (isundefined(thr[l][e].key) | thr[l][e].key = k);
end;

-- One clock edge of the cluster

ruleset pick0: pick0_t; pick1: pick1_t; offer: offer_t; lose: boolean do
rule "clock"
  (lose -> (hw.wake[0].valid | hw.wake[1].valid)) &
  (offer = 2*L1_MSHRS | (hw.l2_busy[offer / 2] & free_after_edge())) &
  (pick0 = LANE_THREADS*NUM_KEYS | issue_ok(0, pick0 / NUM_KEYS, pick0 % NUM_KEYS)) &
  (pick1 = NUM_KEYS | issue_ok(1, 0, pick1))
==>
var
  hw_was: hw_t;
  thr_was: array [lane_t] of array [entry_t] of thread_t;
  offer_id: mshr_id_t;
  offer_err: boolean;
  winner: lane_t;
  any_valid: boolean;
  fill_go: boolean;
  hit: boolean;
  join: boolean;
  miss: boolean;
  hit_way: way_t;
  pending_way: way_t;
  victim_ok: boolean;
  victim: way_t;
  free_any: boolean;
  free_id: mshr_id_t;
  alloc: boolean;
  outcome: outcome_t;
  lane_outcome: outcome_t;
  req_any: boolean;
  req_idx: mshr_id_t;
  resp_take: boolean;
  matches: 0..LANE_THREADS;
  first: entry_t;
  remaining: boolean;
  all_were_done: boolean;
begin
  -- Every register loads from values before the edge
  hw_was := hw;
  thr_was := thr;
  all_were_done := all_done();

  -- Write back results at S5
  for l: lane_t do
    if hw_was.result[l].valid then
      alias t: thr[l][hw_was.result[l].entry] do
        assert t.state = T_BUSY "result for a step that was not issued";
        switch hw_was.result[l].outcome
        case STEP_HIT:
          assert hw_was.result[l].word = t.key "hit returned another line's data";
          t.state := T_DONE;
          undefine t.key;
        case STEP_LOST:
          t.state := T_READY;
        case STEP_PARKED:
          t.state := T_PARKED;
        endswitch;
      endalias;
    endif;
  endfor;

  -- Take every wake, and send a lost one back to the ready threads
  -- A lost wake found no room for its match record. Every wake of the cycle is
  -- lost at once, because a choice per lane takes half as long again to check
  -- for under one percent more states.
  for l: lane_t do
    if hw_was.wake[l].valid then
      alias t: thr[l][hw_was.wake[l].entry] do
        assert thr_was[l][hw_was.wake[l].entry].state = T_PARKED
          "wake for a thread that is not parked";
        if lose then
          cover "an error wake is lost" hw_was.wake[l].err;
          cover "a wake is lost while its line is valid"
            exists w: way_t do
              hw_was.way[w].state = WAY_VALID & hw_was.way[w].key = t.key
            endexists;
          cover "a wake is lost while its line is not in the L1"
            forall w: way_t do
              hw_was.way[w].state = WAY_INVALID | hw_was.way[w].key != t.key
            endforall;
          cover "a wake is lost while its line is pending again"
            exists w: way_t do
              hw_was.way[w].state = WAY_PENDING & hw_was.way[w].key = t.key
            endexists;
          t.state := T_READY;
        else
          assert hw_was.wake[l].err | hw_was.wake[l].word = t.key
            "wake with another line's data";
          t.state := T_DONE;
          undefine t.key;
        endif;
      endalias;
    endif;
  endfor;

  -- Issue at S0 from the lanes' ready threads
  for l: lane_t do
    hw.issue[l].valid := false;
    undefine hw.issue[l].entry;
  endfor;
  if pick0 != LANE_THREADS*NUM_KEYS then
    thr[0][pick0 / NUM_KEYS].state := T_BUSY;
    thr[0][pick0 / NUM_KEYS].key := pick0 % NUM_KEYS;
    hw.issue[0].valid := true;
    hw.issue[0].entry := pick0 / NUM_KEYS;
  endif;
  if pick1 != NUM_KEYS then
    thr[1][0].state := T_BUSY;
    thr[1][0].key := pick1;
    hw.issue[1].valid := true;
    hw.issue[1].entry := 0;
  endif;

  -- S1 address stage
  hw.s2 := hw_was.issue;

  -- S2 one winner per bank, same-word lanes served with it
  any_valid := hw_was.s2[0].valid | hw_was.s2[1].valid;
  if hw_was.s2[hw_was.arb_next].valid then
    winner := hw_was.arb_next;
  elsif hw_was.s2[0].valid then
    winner := 0;
  else
    winner := 1;
  endif;
  hw.s3_bank_valid := any_valid;
  if any_valid then
    hw.s3_bank_key := thr_was[winner][hw_was.s2[winner].entry].key;
    hw.arb_next := (winner + 1) % NUM_LANES;
  else
    undefine hw.s3_bank_key;
  endif;
  for l: lane_t do
    hw.s3[l].valid := hw_was.s2[l].valid;
    if hw_was.s2[l].valid then
      hw.s3[l].entry := hw_was.s2[l].entry;
      hw.s3[l].served := thr_was[l][hw_was.s2[l].entry].key = hw.s3_bank_key;
    else
      undefine hw.s3[l].entry;
      undefine hw.s3[l].served;
    endif;
  endfor;
  cover "two lanes share a word"
    hw_was.s2[0].valid & hw_was.s2[1].valid & hw.s3[0].served & hw.s3[1].served;

  -- S3 classify against the tags
  -- A fill owns the bank for its cycle, so the access there is lost. A join in
  -- that cycle would be recorded after the wake engine may have freed the MSHR.
  fill_go := hw_was.fill_valid & !hw_was.wake_active;
  hit := false;
  join := false;
  miss := false;
  undefine hit_way;
  undefine pending_way;
  if hw_was.s3_bank_valid & !fill_go then
    miss := true;
    for w: way_t do
      if hw_was.way[w].state != WAY_INVALID & hw_was.way[w].key = hw_was.s3_bank_key then
        miss := false;
        if hw_was.way[w].state = WAY_VALID then
          hit := true;
          hit_way := w;
        else
          join := true;
          pending_way := w;
        endif;
      endif;
    endfor;
  endif;

  -- Choose a victim, never a pending way
  victim_ok := true;
  if hw_was.way[0].state = WAY_INVALID then
    victim := 0;
  elsif hw_was.way[1].state = WAY_INVALID then
    victim := 1;
  elsif hw_was.way[hw_was.lru].state = WAY_VALID then
    victim := hw_was.lru;
  elsif hw_was.way[1 - hw_was.lru].state = WAY_VALID then
    victim := 1 - hw_was.lru;
  else
    victim_ok := false;
    undefine victim;
  endif;

  -- Find the lowest free MSHR
  free_any := false;
  undefine free_id;
  for m: mshr_id_t do
    if !free_any & hw_was.mshr[m].state = MSHR_FREE then
      free_any := true;
      free_id := m;
    endif;
  endfor;

  -- Allocate at most one MSHR per cycle
  alloc := miss & victim_ok & free_any;
  cover "a miss loses to two pending ways" miss & !victim_ok;
  cover "a miss loses to busy MSHRs" miss & victim_ok & !free_any;
  cover "a request meets the fill of its line in S3"
    hw_was.s3_bank_valid & fill_go & hw_was.way[hw_was.fill_way].key = hw_was.s3_bank_key;
  cover "an error fill" fill_go & hw_was.fill_err;

  -- Register the S3 outcome
  outcome := STEP_LOST;
  undefine hw.s4_mshr;
  undefine hw.s4_rdata;
  if hit then
    outcome := STEP_HIT;
    hw.s4_rdata := hw_was.way[hit_way].data;
    hw.lru := 1 - hit_way;
  elsif join then
    outcome := STEP_PARKED;
    hw.s4_mshr := hw_was.way[pending_way].mshr;
  elsif alloc then
    outcome := STEP_PARKED;
    hw.s4_mshr := free_id;
  endif;
  hw.s4_outcome := outcome;
  hw.s4 := hw_was.s3;

  -- Write the fill into its way and set the tag valid
  if fill_go then
    assert hw_was.way[hw_was.fill_way].state = WAY_PENDING &
           hw_was.way[hw_was.fill_way].mshr = hw_was.fill_id
      "fill into a way that is not pending on it";
    alias w: hw.way[hw_was.fill_way] do
      undefine w.mshr;
      if hw_was.fill_err then
        w.state := WAY_INVALID;
        undefine w.key;
        undefine w.data;
      else
        w.state := WAY_VALID;
        w.data := hw_was.fill_data;
      endif;
    endalias;
  endif;

  -- Reserve the victim way for the new line
  if alloc then
    alias w: hw.way[victim] do
      w.state := WAY_PENDING;
      w.key := hw_was.s3_bank_key;
      w.mshr := free_id;
      undefine w.data;
    endalias;
    hw.lru := 1 - victim;
    hw.mshr[free_id].state := MSHR_PENDING;
    hw.mshr[free_id].key := hw_was.s3_bank_key;
    hw.mshr[free_id].way := victim;
  endif;

  -- S4 route the outcome to the lanes
  for l: lane_t do
    hw.result[l].valid := hw_was.s4[l].valid;
    if hw_was.s4[l].valid then
      if hw_was.s4[l].served then
        lane_outcome := hw_was.s4_outcome;
      else
        lane_outcome := STEP_LOST;
      endif;
      hw.result[l].entry := hw_was.s4[l].entry;
      hw.result[l].outcome := lane_outcome;
      if lane_outcome = STEP_HIT then
        hw.result[l].word := hw_was.s4_rdata;
      else
        undefine hw.result[l].word;
      endif;
    else
      undefine hw.result[l].entry;
      undefine hw.result[l].outcome;
      undefine hw.result[l].word;
    endif;
  endfor;

  -- Send the next line request; the L2 takes one every cycle
  if hw_was.req_valid then
    assert !hw_was.l2_busy[hw_was.req_tag] "second line request for one MSHR";
    hw.l2_busy[hw_was.req_tag] := true;
    hw.l2_key[hw_was.req_tag] := hw_was.req_key;
  endif;

  -- Pick the pending request
  -- One MSHR is allocated a cycle and the L2 takes a request every cycle, so at
  -- most one request is pending and the arbiter's rotating pointer is left out.
  req_any := false;
  undefine req_idx;
  for m: mshr_id_t do
    if !req_any & hw_was.mshr[m].req_pending then
      req_any := true;
      req_idx := m;
    endif;
  endfor;
  hw.req_valid := req_any;
  if req_any then
    hw.req_tag := req_idx;
    hw.req_key := hw_was.mshr[req_idx].key;
    hw.mshr[req_idx].req_pending := false;
  else
    undefine hw.req_tag;
    undefine hw.req_key;
  endif;
  if alloc then
    hw.mshr[free_id].req_pending := true;
  endif;

  -- Take the L2 response into the fill register
  resp_take := hw_was.resp_valid & (!hw_was.fill_valid | !hw_was.wake_active);
  if resp_take then
    assert hw_was.mshr[hw_was.resp_tag].state = MSHR_PENDING &
           !hw_was.mshr[hw_was.resp_tag].req_pending
      "fill for an MSHR that has no request out";
    hw.fill_valid := true;
    hw.fill_id := hw_was.resp_tag;
    hw.fill_err := hw_was.resp_err;
    hw.fill_data := hw_was.resp_data;
    hw.fill_way := hw_was.mshr[hw_was.resp_tag].way;
  elsif fill_go then
    hw.fill_valid := false;
    undefine hw.fill_id;
    undefine hw.fill_err;
    undefine hw.fill_data;
    undefine hw.fill_way;
  endif;

  -- Offer the next L2 response, in any order and good or failed
  if offer != 2*L1_MSHRS then
    offer_id := offer / 2;
    offer_err := offer % 2 = 1;
    hw.resp_valid := true;
    hw.resp_tag := offer_id;
    hw.resp_err := offer_err;
    if offer_err then
      hw.resp_data := NUM_KEYS;
    else
      hw.resp_data := hw_was.l2_key[offer_id];
    endif;
    hw.l2_busy[offer_id] := false;
    undefine hw.l2_key[offer_id];
  elsif resp_take then
    hw.resp_valid := false;
    undefine hw.resp_tag;
    undefine hw.resp_err;
    undefine hw.resp_data;
  endif;

  -- Wake one waiter per lane
  remaining := false;
  for l: lane_t do
    matches := 0;
    undefine first;
    if hw_was.wake_active then
      for e: entry_t do
        if hw_was.waiter[l][e].valid & hw_was.waiter[l][e].mshr = hw_was.wake_id then
          if matches = 0 then first := e; endif;
          matches := matches + 1;
        endif;
      endfor;
    endif;
    if matches > 0 then
      hw.wake[l].valid := true;
      hw.wake[l].entry := first;
      hw.wake[l].word := hw_was.wake_data;
      hw.wake[l].err := hw_was.wake_err;
      hw.waiter[l][first].valid := false;
      undefine hw.waiter[l][first].mshr;
      if matches > 1 then remaining := true; endif;
    else
      hw.wake[l].valid := false;
      undefine hw.wake[l].entry;
      undefine hw.wake[l].word;
      undefine hw.wake[l].err;
    endif;
  endfor;

  -- Park the S4 misses on their MSHR
  for l: lane_t do
    if hw.result[l].valid & hw.result[l].outcome = STEP_PARKED then
      cover "a second thread of one lane parks on the same MSHR"
        exists e: entry_t do
          e != hw_was.s4[l].entry & hw_was.waiter[l][e].valid &
          hw_was.waiter[l][e].mshr = hw_was.s4_mshr
        endexists;
      hw.waiter[l][hw_was.s4[l].entry].valid := true;
      hw.waiter[l][hw_was.s4[l].entry].mshr := hw_was.s4_mshr;
    endif;
  endfor;

  -- Start the wake engine on a fill, stop it after the last waiter
  if fill_go then
    hw.wake_active := true;
    hw.wake_id := hw_was.fill_id;
    hw.wake_err := hw_was.fill_err;
    hw.wake_data := hw_was.fill_data;
    hw.mshr[hw_was.fill_id].state := MSHR_WAKING;
  elsif hw_was.wake_active & !remaining then
    hw.wake_active := false;
    undefine hw.wake_id;
    undefine hw.wake_err;
    undefine hw.wake_data;
  endif;

  -- Free the MSHR once its last waiter holds its word
  if hw_was.wake_active & !remaining then
    cover "a request in S2 for the line whose MSHR frees"
      exists l: lane_t do
        hw_was.s2[l].valid & thr_was[l][hw_was.s2[l].entry].key = hw_was.mshr[hw_was.wake_id].key
      endexists;
    cover "a request in S3 for the line whose MSHR frees"
      hw_was.s3_bank_valid & hw_was.s3_bank_key = hw_was.mshr[hw_was.wake_id].key;
    alias m: hw.mshr[hw_was.wake_id] do
      m.state := MSHR_FREE;
      undefine m.key;
      undefine m.way;
    endalias;
  endif;

  -- Start the next round one cycle after every thread is done
  if all_were_done then
    for l: lane_t do
      for e: entry_t do
        if runs(l, e) then thr[l][e].state := T_READY; endif;
      endfor;
    endfor;
  endif;
end;
endruleset;

-- Out of reset

startstate
begin
  undefine hw;
  for l: lane_t do
    hw.issue[l].valid := false;
    hw.s2[l].valid := false;
    hw.s3[l].valid := false;
    hw.s4[l].valid := false;
    hw.result[l].valid := false;
    hw.wake[l].valid := false;
    for e: entry_t do
      hw.waiter[l][e].valid := false;
      thr[l][e].state := runs(l, e) ? T_READY : T_DONE;
      undefine thr[l][e].key;
    endfor;
  endfor;
  hw.arb_next := 0;
  hw.s3_bank_valid := false;
  for w: way_t do
    hw.way[w].state := WAY_INVALID;
  endfor;
  hw.lru := 0;
  hw.s4_outcome := STEP_LOST;
  for m: mshr_id_t do
    hw.mshr[m].state := MSHR_FREE;
    hw.mshr[m].req_pending := false;
    hw.l2_busy[m] := false;
  endfor;
  hw.req_valid := false;
  hw.resp_valid := false;
  hw.fill_valid := false;
  hw.wake_active := false;
end;

-- Steps in flight

invariant "an issued step is in exactly one stage"
  forall l: lane_t do forall e: entry_t do
    stage_count(l, e) = (thr[l][e].state = T_BUSY ? 1 : 0)
  endforall endforall;

invariant "a parked step has exactly one waiter or wake"
  forall l: lane_t do forall e: entry_t do
    waiter_count(l, e) =
      ((thr[l][e].state = T_PARKED | (thr[l][e].state = T_BUSY & parked_in_result(l, e))) ? 1 : 0)
  endforall endforall;

invariant "a waiter points at a busy MSHR of its own line"
  forall l: lane_t do forall e: entry_t do
    hw.waiter[l][e].valid ->
      (hw.mshr[hw.waiter[l][e].mshr].state != MSHR_FREE &
       hw.mshr[hw.waiter[l][e].mshr].key = thr[l][e].key)
  endforall endforall;

-- MSHRs and tags

invariant "one unfilled MSHR per line and slot"
  forall m: mshr_id_t do forall n: mshr_id_t do
    (m != n & hw.mshr[m].state = MSHR_PENDING & hw.mshr[n].state = MSHR_PENDING) ->
      hw.mshr[m].key != hw.mshr[n].key
  endforall endforall;

invariant "a line is in at most one way"
  hw.way[0].state = WAY_INVALID | hw.way[1].state = WAY_INVALID |
  hw.way[0].key != hw.way[1].key;

invariant "a pending way and its MSHR agree"
  forall w: way_t do
    hw.way[w].state = WAY_PENDING ->
      (hw.mshr[hw.way[w].mshr].state = MSHR_PENDING &
       hw.mshr[hw.way[w].mshr].key = hw.way[w].key &
       hw.mshr[hw.way[w].mshr].way = w)
  endforall;

invariant "an unfilled MSHR has its line on the way"
  forall m: mshr_id_t do
    hw.mshr[m].state = MSHR_PENDING ->
      (hw.mshr[m].req_pending | (hw.req_valid & hw.req_tag = m) | hw.l2_busy[m] |
       (hw.resp_valid & hw.resp_tag = m) | (hw.fill_valid & hw.fill_id = m))
  endforall;

invariant "a valid way holds its own line"
  forall w: way_t do
    hw.way[w].state = WAY_VALID -> hw.way[w].data = hw.way[w].key
  endforall;

-- Progress

liveness "every round of steps finishes"
  all_done();
