-- Context fetch and write-back of one flow

-- The context value counts finished segments; zero stands for an invalid
-- context. Read and write requests travel on separate channels and may pass
-- each other, as AXI reads and writes do.

const
  VALUE_MAX: 3;

type
  value_t: 0..VALUE_MAX;

  cache_state_t: enum { C_INVALID, C_FETCHING, C_VALID };

  resp_t: record
    full: boolean;
    err: boolean;
    value: value_t;
  end;

var
  cache_state: cache_state_t;
  cache_value: value_t;
  dirty: boolean;
  scanning: boolean;
  ending: boolean;
  write_err: boolean;
  wb_busy: boolean;
  wb_value: value_t;
  dram: value_t;
  truth: value_t;
  rd_req: boolean;
  rd_resp: resp_t;
  wr_req: boolean;
  wr_value: value_t;
  wr_resp: resp_t;

-- Segment start and finish. A flow end marks the context invalid when its
-- segment starts; the scan keeps the context resident until the finish.

ruleset e: boolean do
  rule "segment starts"
    cache_state = C_VALID & !scanning
  ==>
  begin
    assert cache_value = truth "segment started on a stale context";
    scanning := true;
    ending := e;
    if e then
      cache_value := 0;
      truth := 0;
      dirty := true;
      write_err := false;
    endif;
  end;
endruleset;

rule "segment finishes"
  cache_state = C_VALID & scanning
==>
begin
  if !ending then
    cache_value := (cache_value % VALUE_MAX) + 1;
    truth := cache_value;
  endif;
  dirty := true;
  scanning := false;
  undefine ending;
end;

-- Eviction of an idle context; a context held by a write error stays

rule "evict a clean context"
  cache_state = C_VALID & !scanning & !dirty & !write_err
==>
begin
  cache_state := C_INVALID;
  undefine cache_value;
end;

rule "evict a dirty context"
  cache_state = C_VALID & !scanning & dirty & !write_err & !wb_busy
==>
begin
  assert !wr_req "second write-back in flight";
  wr_req := true;
  wr_value := cache_value;
  wb_busy := true;
  wb_value := cache_value;
  cache_state := C_INVALID;
  dirty := false;
  undefine cache_value;
end;

-- Fetch: from the write-back buffer while the write is outstanding

rule "fetch from the write-back buffer"
  cache_state = C_INVALID & wb_busy
==>
begin
  cache_state := C_VALID;
  cache_value := wb_value;
  dirty := true;
end;

rule "fetch from DRAM"
  cache_state = C_INVALID & !wb_busy
==>
begin
  assert !rd_req & !rd_resp.full "second fetch in flight";
  rd_req := true;
  cache_state := C_FETCHING;
end;

-- DRAM side

ruleset e: boolean do
  rule "DRAM read"
    rd_req
  ==>
  begin
    rd_req := false;
    rd_resp.full := true;
    rd_resp.err := e;
    rd_resp.value := dram;
  end;

  rule "DRAM write"
    wr_req
  ==>
  begin
    wr_req := false;
    if !e then
      dram := wr_value;
    endif;
    undefine wr_value;
    wr_resp.full := true;
    wr_resp.err := e;
  end;
endruleset;

-- Responses at the context manager

rule "read response"
  rd_resp.full
==>
begin
  assert cache_state = C_FETCHING "context data with no fetch";
  if rd_resp.err then
    -- the flow restarts from its start states
    cache_value := 0;
    truth := 0;
    dirty := true;
  else
    cache_value := rd_resp.value;
    dirty := false;
  endif;
  cache_state := C_VALID;
  rd_resp.full := false;
  undefine rd_resp.err;
  undefine rd_resp.value;
end;

rule "write response"
  wr_resp.full
==>
begin
  assert wb_busy "write response with no write-back";
  if wr_resp.err then
    -- keep the context resident; hold it until the flow ends, or write an
    -- ended flow's context again at its next eviction
    if cache_state = C_INVALID then
      cache_state := C_VALID;
      cache_value := wb_value;
      dirty := true;
    endif;
    if cache_value != 0 then
      write_err := true;
    endif;
  endif;
  wb_busy := false;
  undefine wb_value;
  wr_resp.full := false;
  undefine wr_resp.err;
end;

startstate
begin
  cache_state := C_INVALID;
  undefine cache_value;
  dirty := false;
  scanning := false;
  undefine ending;
  write_err := false;
  wb_busy := false;
  undefine wb_value;
  dram := 0;
  truth := 0;
  rd_req := false;
  rd_resp.full := false;
  undefine rd_resp.err;
  undefine rd_resp.value;
  wr_req := false;
  undefine wr_value;
  wr_resp.full := false;
  undefine wr_resp.err;
end;

invariant "a scanning context is resident"
  scanning -> cache_state = C_VALID;

invariant "DRAM or the write-back buffer or the cache holds the truth"
  (cache_state = C_VALID & cache_value = truth) |
  (cache_state != C_VALID & wb_busy & wb_value = truth) |
  (cache_state != C_VALID & !wb_busy & dram = truth) |
  (cache_state = C_FETCHING & !wb_busy & dram = truth);

liveness "a segment can always start"
  scanning;
