-- Context lookup, cycle by cycle

-- One set of the context cache. The lookup selects a request and reads the
-- set's row in one cycle, decides in the next and writes the row in the
-- cycle after that. The two rows still on their way into the RAM are
-- forwarded, which covers every write that the read missed, so the decide
-- stage works on the row as the decision of the cycle before left it.
-- Drained done tokens are counted in a RAM of their own, and the lookup
-- reads a copy of that count which lags by two cycles.

-- Three flows meet in a set of one way. Two ways with three flows run past
-- the time limit; the code takes any number of ways.
const
  NUM_FLOWS: 3;
  NUM_WAYS: 1;
  COUNT_MOD: 4;
  TOKENS_MAX: 2;
  LAG: 2;

type
  flow_t: 0..NUM_FLOWS-1;
  way_t: 0..NUM_WAYS-1;
  count_t: 0..COUNT_MOD-1;
  tokens_t: 0..TOKENS_MAX;
  lag_t: 1..LAG;

  -- Select choices: a flow's start, a way's fill replay, a way's write
  -- response, or nothing
  pick_t: 0..NUM_FLOWS+2*NUM_WAYS;
  -- Finish or drain on a way, or nothing
  event_t: 0..NUM_WAYS;
  -- DRAM: fetch return of a way, write response of a way good or failed, or nothing
  dram_t: 0..3*NUM_WAYS;

  kind_t: enum { K_START, K_FILL, K_WB };

  way_row_t: record
    tag: flow_t;
    resident: boolean;
    busy: boolean;
    werr: boolean;
    started: count_t;
  end;

  row_t: record
    ways: array [way_t] of way_row_t;
    lru: way_t;
  end;

  req_t: record
    valid: boolean;
    kind: kind_t;
    flow: flow_t;
    way: way_t;
    ending: boolean;
    err: boolean;
  end;

  counts_t: array [way_t] of count_t;

var
  -- Row RAM and drained-token count RAM with its lagging copy
  ram: row_t;
  drained: counts_t;
  copy: array [lag_t] of counts_t;

  -- Decide stage: request and count copy as read
  d_req: req_t;
  d_copy: counts_t;

  -- Row being written this cycle
  w_valid: boolean;
  w_row: row_t;

  -- The rest of the chip, and what the model knows to be true
  scanning: array [way_t] of boolean;
  scan_flow: array [way_t] of flow_t;
  tokens: array [way_t] of tokens_t;
  in_flight: array [flow_t] of boolean;
  fetch_out: array [way_t] of boolean;
  fill_ready: array [way_t] of boolean;
  wb_out: array [way_t] of boolean;
  wb_ready: array [way_t] of boolean;
  wb_err: array [way_t] of boolean;

-- Helpers

function holds(r: row_t; w: way_t): boolean;
begin
  return r.ways[w].resident | r.ways[w].busy;
end;

function other(w: way_t): way_t;
begin
  return NUM_WAYS - 1 - w;
end;

-- Newest row: the decided one not yet in the RAM, else the RAM
function newest(): row_t;
begin
  if w_valid then return w_row; endif;
  return ram;
end;

function newest_holds(w: way_t): boolean;
var r: row_t;
begin
  r := newest();
  return holds(r, w);
end;

function newest_tag(w: way_t): flow_t;
var r: row_t;
begin
  r := newest();
  return r.ways[w].tag;
end;

function newest_scannable(w: way_t): boolean;
var r: row_t;
begin
  r := newest();
  return r.ways[w].resident & !r.ways[w].busy;
end;

function newest_started(w: way_t): count_t;
var r: row_t;
begin
  r := newest();
  return r.ways[w].started;
end;

function flow_busy(f: flow_t): boolean;
begin
  for w: way_t do
    if scanning[w] & scan_flow[w] = f then return true; endif;
  endfor;
  return false;
end;

procedure free_way(var r: row_t; w: way_t);
begin
  r.ways[w].resident := false;
  r.ways[w].busy := false;
  r.ways[w].werr := false;
  undefine r.ways[w].tag;
end;

-- Start a segment on a resident way
procedure start_on(var r: row_t; w: way_t; f: flow_t; ending: boolean);
begin
  assert r.ways[w].tag = f & !scanning[w] "segment started on a way of another flow or twice";
  r.ways[w].started := (r.ways[w].started + 1) % COUNT_MOD;
  r.lru := other(w);
  if ending then
    r.ways[w].werr := false;
  endif;
  scanning[w] := true;
  scan_flow[w] := f;
  in_flight[f] := false;
end;

-- The decision of the decide stage, on the forwarded row
procedure decide(var r: row_t);
var hit: boolean;
var hw: way_t;
var victim_ok: boolean;
var vw: way_t;
var f: flow_t;
begin
  switch d_req.kind
  case K_START:
    f := d_req.flow;
    hit := false;
    for w: way_t do
      if holds(r, w) & r.ways[w].tag = f then
        assert !hit "one flow in two ways";
        hit := true;
        hw := w;
      endif;
    endfor;
    if hit then
      if r.ways[hw].busy then
        -- a transfer is in flight: retry
        in_flight[f] := false;
      else
        start_on(r, hw, f, d_req.ending);
      endif;
    else
      -- a free way takes the miss; else the LRU way, else the other, if unpinned
      victim_ok := false;
      for w: way_t do
        if !victim_ok & !holds(r, w) then
          victim_ok := true;
          vw := w;
        endif;
      endfor;
      if victim_ok then
        r.ways[vw].tag := f;
        r.ways[vw].busy := true;
        r.ways[vw].resident := false;
        r.ways[vw].werr := false;
        fetch_out[vw] := true;
      else
        for i: way_t do
          vw := r.lru;
          if i = 1 then vw := other(r.lru); endif;
          if !victim_ok & !r.ways[vw].busy & !r.ways[vw].werr & r.ways[vw].started = d_copy[vw] then
            victim_ok := true;
            -- write the victim back before the way is used again
            assert !scanning[vw] & tokens[vw] = 0 "pinned context evicted";
            r.ways[vw].busy := true;
            wb_out[vw] := true;
          endif;
        endfor;
        in_flight[f] := false;
      endif;
    endif;

  case K_FILL:
    hw := d_req.way;
    assert r.ways[hw].busy & !r.ways[hw].resident "fill of a way that does not wait for one";
    r.ways[hw].busy := false;
    r.ways[hw].resident := true;
    start_on(r, hw, r.ways[hw].tag, d_req.ending);

  case K_WB:
    hw := d_req.way;
    assert r.ways[hw].busy & r.ways[hw].resident "write response of a way with no write-back";
    if d_req.err then
      -- keep the context resident and held until its flow ends
      r.ways[hw].busy := false;
      r.ways[hw].werr := true;
    else
      free_way(r, hw);
    endif;
  endswitch;
end;

-- One clock edge. The parameters are the choices of the rest of the chip.

ruleset pick: pick_t; ending: boolean; fin: event_t; drain: event_t; dram: dram_t do
rule "clock"
  -- Skip choices that name nothing to do
  (pick = NUM_FLOWS+2*NUM_WAYS | pick < NUM_FLOWS | !ending) &
  (pick >= NUM_FLOWS | !flow_busy(pick) & !in_flight[pick]) &
  (pick < NUM_FLOWS | pick >= NUM_FLOWS+NUM_WAYS | fill_ready[pick-NUM_FLOWS]) &
  (pick < NUM_FLOWS+NUM_WAYS | pick = NUM_FLOWS+2*NUM_WAYS | wb_ready[pick-NUM_FLOWS-NUM_WAYS]) &
  (fin = NUM_WAYS | scanning[fin] & tokens[fin] < TOKENS_MAX) &
  (drain = NUM_WAYS | tokens[drain] > 0) &
  (dram = 3*NUM_WAYS |
   dram < NUM_WAYS & fetch_out[dram] |
   dram >= NUM_WAYS & dram < 3*NUM_WAYS & wb_out[(dram-NUM_WAYS)%NUM_WAYS])
==>
var r: row_t;
var n_req: req_t;
var w: way_t;
begin
  -- Decide stage on the forwarded row
  if d_req.valid then
    r := newest();
    decide(r);
  endif;

  -- Write stage
  if w_valid then
    ram := w_row;
  endif;
  w_valid := d_req.valid;
  if d_req.valid then w_row := r; else undefine w_row; endif;

  -- Count RAM and its copy, one drain a cycle
  d_copy := copy[LAG];
  for i: lag_t do
    if i > 1 then
      copy[LAG + 2 - i] := copy[LAG + 1 - i];
    endif;
  endfor;
  copy[1] := drained;
  if drain != NUM_WAYS then
    tokens[drain] := tokens[drain] - 1;
    drained[drain] := (drained[drain] + 1) % COUNT_MOD;
  endif;

  -- A segment finishes and its done token enters the match unit
  if fin != NUM_WAYS then
    scanning[fin] := false;
    undefine scan_flow[fin];
    tokens[fin] := tokens[fin] + 1;
  endif;

  -- DRAM returns
  if dram < NUM_WAYS then
    fetch_out[dram] := false;
    fill_ready[dram] := true;
  elsif dram < 3*NUM_WAYS then
    w := (dram - NUM_WAYS) % NUM_WAYS;
    wb_out[w] := false;
    wb_ready[w] := true;
    wb_err[w] := dram >= 2*NUM_WAYS;
  endif;

  -- Select stage: the request and the row as the RAM reads it
  undefine n_req;
  n_req.valid := false;
  if pick < NUM_FLOWS then
    n_req.valid := true;
    n_req.kind := K_START;
    n_req.flow := pick;
    n_req.ending := ending;
    in_flight[pick] := true;
  elsif pick < NUM_FLOWS+NUM_WAYS then
    n_req.valid := true;
    n_req.kind := K_FILL;
    n_req.way := pick - NUM_FLOWS;
    n_req.ending := false;
    fill_ready[pick - NUM_FLOWS] := false;
  elsif pick < NUM_FLOWS+2*NUM_WAYS then
    w := pick - NUM_FLOWS - NUM_WAYS;
    n_req.valid := true;
    n_req.kind := K_WB;
    n_req.way := w;
    n_req.err := wb_err[w];
    wb_ready[w] := false;
    undefine wb_err[w];
  endif;
  d_req := n_req;
  if !n_req.valid | n_req.kind != K_START then
    undefine d_copy;
  endif;
end;
endruleset;

startstate
begin
  for w: way_t do
    ram.ways[w].resident := false;
    ram.ways[w].busy := false;
    ram.ways[w].werr := false;
    undefine ram.ways[w].tag;
    ram.ways[w].started := 0;
    drained[w] := 0;
    for i: lag_t do
      copy[i][w] := 0;
    endfor;
    scanning[w] := false;
    undefine scan_flow[w];
    tokens[w] := 0;
    fetch_out[w] := false;
    fill_ready[w] := false;
    wb_out[w] := false;
    wb_ready[w] := false;
    undefine wb_err[w];
  endfor;
  ram.lru := 0;
  for f: flow_t do
    in_flight[f] := false;
  endfor;
  undefine d_req;
  d_req.valid := false;
  undefine d_copy;
  w_valid := false;
  undefine w_row;
end;

-- Properties

invariant "a flow holds at most one way"
  forall a: way_t do forall b: way_t do
    a = b | !newest_holds(a) | !newest_holds(b) | newest_tag(a) != newest_tag(b)
  endforall endforall;

invariant "a scanning way holds its flow"
  forall w: way_t do
    !scanning[w] | newest_tag(w) = scan_flow[w]
  endforall;

invariant "a scanning way is resident"
  forall w: way_t do
    !scanning[w] | newest_scannable(w)
  endforall;

invariant "started minus drained counts the scan and the tokens"
  forall w: way_t do
    (newest_started(w) + COUNT_MOD - drained[w]) % COUNT_MOD = tokens[w] + (scanning[w] ? 1 : 0)
  endforall;

liveness "flow 0 can start"
  flow_busy(0);

liveness "flow 1 can start"
  flow_busy(1);

liveness "flow 2 can start"
  flow_busy(2);
