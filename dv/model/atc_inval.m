-- SIZES
const
  FUNCS: 2;
  PAGES: 2;
  SLOTS: 2;
  ITAGS: 1;
  HOST_INVS: 2;          -- invalidates outstanding at the host
  WRITE_DEPTH: 1;        -- numbered writes not yet taken by TX
  INV_DEPTH: 1;          -- invalidate address queue

type
  func_t: scalarset(FUNCS);
  page_t: scalarset(PAGES);
  slot_t: scalarset(SLOTS);
  itag_t: scalarset(ITAGS);
  write_count_t: 0..WRITE_DEPTH;
  inv_count_t: 0..INV_DEPTH;

  -- The translation fields are ghosts. They say which page the host
  -- answered for and what happened to that mapping since.
  xlat_t: record
    func: func_t;
    page: page_t;
    old: boolean;        -- page remapped since the answer
    dead: boolean;       -- and its invalidation completed
    prefall: boolean;    -- asked for before an ATS enable fall
  end;

  entry_t: record
    valid: boolean;
    xlat: xlat_t;
  end;

  slot_rec_t: record
    busy: boolean;
    func: func_t;
    page: page_t;
    stale: boolean;
  end;

  host_state_t: enum { HOST_IDLE, HOST_ASKED, HOST_ANSWERED };

  -- An answer already sent can be passed by a later invalidate
  host_req_t: record
    state: host_state_t;
    prefall: boolean;    -- while asked
    xlat: xlat_t;        -- once answered
  end;

  inv_req_t: record
    func: func_t;
    page: page_t;
    itag: itag_t;
  end;

  write_t: record
    func: func_t;
    page: page_t;
    xlat: xlat_t;
    drain: boolean;      -- numbered before a drain recorded its number
  end;

  inv_state_t: enum { INV_IDLE, INV_DRAIN, INV_SEND };

var
  -- DEVICE
  ats: array [func_t] of boolean;
  ring_run: array [func_t] of boolean;   -- ring enabled and bus master enable set
  cache: array [func_t] of array [page_t] of entry_t;
  slots: array [slot_t] of slot_rec_t;

  writes: array [write_count_t] of write_t;
  write_count: write_count_t;

  inv_queue: array [inv_count_t] of inv_req_t;
  inv_count: inv_count_t;
  inv_pend: array [func_t] of array [itag_t] of boolean;
  inv_serve: array [func_t] of array [itag_t] of boolean;
  inv_state: inv_state_t;
  inv_sweep: boolean;    -- current job is a whole-function sweep
  inv_func: func_t;

  -- HOST
  host_req: array [slot_t] of host_req_t;
  host_inv: array [func_t] of array [itag_t] of boolean;
  host_inv_page: array [func_t] of array [itag_t] of page_t;

-- GHOST MARKING
procedure mark_xlat(var x: xlat_t; f: func_t; p: page_t; dead: boolean);
begin
  if x.func = f & x.page = p then
    if dead then
      if x.old then x.dead := true; endif;
    else
      x.old := true;
    endif;
  endif;
end;

procedure mark_page(f: func_t; p: page_t; dead: boolean);
begin
  for g: func_t do
    for q: page_t do
      if cache[g][q].valid then mark_xlat(cache[g][q].xlat, f, p, dead); endif;
    endfor;
  endfor;
  for i: write_count_t do
    if i < write_count then mark_xlat(writes[i].xlat, f, p, dead); endif;
  endfor;
  for s: slot_t do
    if host_req[s].state = HOST_ANSWERED then mark_xlat(host_req[s].xlat, f, p, dead); endif;
  endfor;
end;

procedure mark_prefall(f: func_t);
begin
  for q: page_t do
    if cache[f][q].valid then cache[f][q].xlat.prefall := true; endif;
  endfor;
  for i: write_count_t do
    if i < write_count & writes[i].func = f then writes[i].xlat.prefall := true; endif;
  endfor;
  for s: slot_t do
    if slots[s].busy & slots[s].func = f then
      if host_req[s].state = HOST_ASKED then host_req[s].prefall := true; endif;
      if host_req[s].state = HOST_ANSWERED then host_req[s].xlat.prefall := true; endif;
    endif;
  endfor;
end;

procedure host_takes_completion(f: func_t; t: itag_t);
begin
  assert host_inv[f][t] "invalidate completion not expected";
  mark_page(f, host_inv_page[f][t], true);
  host_inv[f][t] := false;
  undefine host_inv_page[f][t];
end;

-- DEVICE HELPERS
procedure clear_entry(f: func_t; p: page_t);
begin
  cache[f][p].valid := false;
  undefine cache[f][p].xlat;
end;

procedure free_slot(s: slot_t);
begin
  slots[s].busy := false;
  undefine slots[s].func;
  undefine slots[s].page;
  undefine slots[s].stale;
end;

procedure stale_page(f: func_t; p: page_t);
begin
  for s: slot_t do
    if slots[s].busy & slots[s].func = f & slots[s].page = p then
      slots[s].stale := true;
    endif;
  endfor;
end;

procedure stale_function(f: func_t);
begin
  for s: slot_t do
    if slots[s].busy & slots[s].func = f then
      slots[s].stale := true;
    endif;
  endfor;
end;

procedure clear_function(f: func_t);
begin
  for p: page_t do
    clear_entry(f, p);
  endfor;
  stale_function(f);
end;

procedure drop_writes(f: func_t);
var kept: write_count_t;
begin
  kept := 0;
  for i: write_count_t do
    if i < write_count & writes[i].func != f then
      writes[kept] := writes[i];
      kept := kept + 1;
    endif;
  endfor;
  for i: write_count_t do
    if i >= kept then undefine writes[i]; endif;
  endfor;
  write_count := kept;
end;

function outstanding(f: func_t; p: page_t): boolean;
begin
  for s: slot_t do
    if slots[s].busy & slots[s].func = f & slots[s].page = p & !slots[s].stale then
      return true;
    endif;
  endfor;
  return false;
end;

function rx_can_accept(f: func_t; t: itag_t): boolean;
begin
  return inv_count < INV_DEPTH | !inv_pend[f][t];
end;

function drain_done(): boolean;
begin
  for i: write_count_t do
    if i < write_count & writes[i].drain then return false; endif;
  endfor;
  return true;
end;

-- A function event is taken only while the other function runs normally
function others_running(f: func_t): boolean;
begin
  return forall g: func_t do g = f | (ats[g] & ring_run[g]) end;
end;

procedure start_drain();
begin
  for i: write_count_t do
    if i < write_count then writes[i].drain := true; endif;
  endfor;
  inv_state := INV_DRAIN;
end;

procedure end_job();
begin
  inv_state := INV_IDLE;
  undefine inv_sweep;
  undefine inv_func;
end;

-- RESET
startstate "reset"
begin
  for f: func_t do
    ats[f] := true;
    ring_run[f] := true;
    for p: page_t do
      clear_entry(f, p);
    endfor;
    for t: itag_t do
      inv_pend[f][t] := false;
      inv_serve[f][t] := false;
      host_inv[f][t] := false;
      undefine host_inv_page[f][t];
    endfor;
  endfor;
  for s: slot_t do
    free_slot(s);
    host_req[s].state := HOST_IDLE;
    undefine host_req[s].prefall;
    undefine host_req[s].xlat;
  endfor;
  undefine writes;
  write_count := 0;
  undefine inv_queue;
  inv_count := 0;
  end_job();
end;

-- TRANSLATION REQUESTS
ruleset f: func_t; p: page_t; s: slot_t do
  rule "issue translation request"
    ring_run[f] & ats[f] & !cache[f][p].valid & !outstanding(f, p) & !slots[s].busy
  ==>
  begin
    slots[s].busy := true;
    slots[s].func := f;
    slots[s].page := p;
    slots[s].stale := false;
    host_req[s].state := HOST_ASKED;
    host_req[s].prefall := false;
  end;
end;

ruleset s: slot_t do
  rule "rx translation completion"
    host_req[s].state = HOST_ANSWERED
  ==>
  var x: xlat_t;
  begin
    x := host_req[s].xlat;
    host_req[s].state := HOST_IDLE;
    undefine host_req[s].xlat;

    assert slots[s].busy & slots[s].func = x.func "completion without a request";
    if !slots[s].stale then
      cache[x.func][slots[s].page].valid := true;
      cache[x.func][slots[s].page].xlat := x;
    endif;
    free_slot(s);
  end;
end;

-- An invalidate is handed over in the step it arrives. The assertion
-- stands for RX never holding one back, which also stalls completions.
procedure rx_invalidate(m: inv_req_t);
begin
  assert rx_can_accept(m.func, m.itag) "invalidate accepted without waiting on TX";
  if inv_count < INV_DEPTH then
    inv_queue[inv_count] := m;
    inv_count := inv_count + 1;
  else
    inv_pend[m.func][m.itag] := true;
  endif;
end;

-- DMA WRITES
ruleset f: func_t; p: page_t do
  rule "dma write numbered"
    ring_run[f] & ats[f] & cache[f][p].valid & write_count < WRITE_DEPTH
  ==>
  begin
    writes[write_count].func := f;
    writes[write_count].page := p;
    writes[write_count].xlat := cache[f][p].xlat;
    writes[write_count].drain := false;
    write_count := write_count + 1;
  end;
end;

-- TX takes the write and the host receives it in one step. Posted TLPs
-- keep their order, so nothing can happen to a write between the two.
rule "tx accepts write"
  write_count > 0
==>
var m: write_t;
begin
  m := writes[0];
  for i: write_count_t do
    if i + 1 < write_count then writes[i] := writes[i + 1]; endif;
  endfor;
  write_count := write_count - 1;
  undefine writes[write_count];

  assert !m.xlat.prefall "write uses a translation from before an ATS enable fall";
  assert m.xlat.func = m.func & m.xlat.page = m.page "write to a frame of another page";
  assert !m.xlat.dead "write uses a translation after its invalidation completed";
end;

-- INVALIDATION
rule "invalidate start"
  inv_state = INV_IDLE & inv_count > 0
==>
begin
  clear_entry(inv_queue[0].func, inv_queue[0].page);
  stale_page(inv_queue[0].func, inv_queue[0].page);
  inv_sweep := false;
  inv_func := inv_queue[0].func;
  start_drain();
end;

ruleset f: func_t do
  rule "invalidate sweep start"
    inv_state = INV_IDLE & exists t: itag_t do inv_pend[f][t] end
  ==>
  begin
    clear_function(f);
    for t: itag_t do
      inv_serve[f][t] := inv_pend[f][t];
      inv_pend[f][t] := false;
    endfor;
    inv_sweep := true;
    inv_func := f;
    start_drain();
  end;
end;

rule "invalidate drained"
  inv_state = INV_DRAIN & drain_done()
==>
begin
  inv_state := INV_SEND;
end;

rule "invalidate completion sent"
  inv_state = INV_SEND
==>
var t: itag_t; sent: boolean;
begin
  if inv_sweep then
    sent := false;
    for u: itag_t do
      if !sent & inv_serve[inv_func][u] then
        t := u;
        inv_serve[inv_func][u] := false;
        sent := true;
      endif;
    endfor;
  else
    t := inv_queue[0].itag;
    for i: inv_count_t do
      if i + 1 < inv_count then inv_queue[i] := inv_queue[i + 1]; endif;
    endfor;
    inv_count := inv_count - 1;
    undefine inv_queue[inv_count];
  endif;
  host_takes_completion(inv_func, t);
  if !inv_sweep | !(exists u: itag_t do inv_serve[inv_func][u] end) then
    end_job();
  endif;
end;

-- FUNCTION EVENTS
-- Queued invalidates are kept through all of these
ruleset f: func_t do
  rule "ats enable falls"
    ats[f] & others_running(f)
  ==>
  begin
    mark_prefall(f);
    ats[f] := false;
    clear_function(f);
    drop_writes(f);
  end;

  rule "ats enable rises"
    !ats[f]
  ==>
  begin
    ats[f] := true;
  end;

  rule "bus master off"
    ring_run[f] & others_running(f)
  ==>
  begin
    ring_run[f] := false;
    drop_writes(f);
  end;

  -- FLR clears ATS enable along with the ring
  rule "flr"
    ats[f] & ring_run[f] & others_running(f)
  ==>
  begin
    mark_prefall(f);
    ats[f] := false;
    ring_run[f] := false;
    clear_function(f);
    drop_writes(f);
  end;

  rule "driver restarts ring"
    !ring_run[f]
  ==>
  begin
    ring_run[f] := true;
  end;
end;

-- HOST
function host_inv_count(): 0..FUNCS*ITAGS;
var n: 0..FUNCS*ITAGS;
begin
  n := 0;
  for f: func_t do
    for t: itag_t do
      if host_inv[f][t] then n := n + 1; endif;
    endfor;
  endfor;
  return n;
end;

ruleset s: slot_t do
  rule "host answers translation"
    host_req[s].state = HOST_ASKED
  ==>
  begin
    host_req[s].state := HOST_ANSWERED;
    host_req[s].xlat.func := slots[s].func;
    host_req[s].xlat.page := slots[s].page;
    host_req[s].xlat.old := false;
    host_req[s].xlat.dead := false;
    host_req[s].xlat.prefall := host_req[s].prefall;
    undefine host_req[s].prefall;
  end;
end;

ruleset f: func_t; p: page_t; t: itag_t do
  rule "host remaps page and invalidates"
    !host_inv[f][t] & host_inv_count() < HOST_INVS
    & !(exists u: itag_t do host_inv[f][u] & host_inv_page[f][u] = p end)
  ==>
  var m: inv_req_t;
  begin
    mark_page(f, p, false);
    host_inv[f][t] := true;
    host_inv_page[f][t] := p;
    m.func := f;
    m.page := p;
    m.itag := t;
    rx_invalidate(m);
  end;
end;

-- PROPERTIES
liveness "every invalidation completes"
  forall f: func_t do forall t: itag_t do !host_inv[f][t] end end;

liveness "every numbered write retires"
  write_count = 0;
