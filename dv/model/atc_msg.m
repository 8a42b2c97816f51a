-- SIZES
const
  FUNCS: 2;
  PAGES: 2;
  SLOTS: 2;
  GENS: 2;
  ITAGS: 1;
  RX_DEPTH: 1;           -- translation completions and invalidates, in arrival order
  WRITE_DEPTH: 1;        -- numbered writes not yet taken by TX
  POSTED_DEPTH: 1;       -- posted TLPs taken by TX, not yet at the host
  INV_DEPTH: 1;          -- invalidate address queue

type
  func_t: scalarset(FUNCS);
  page_t: scalarset(PAGES);
  slot_t: scalarset(SLOTS);
  gen_t: 0..GENS-1;
  itag_t: scalarset(ITAGS);
  rx_count_t: 0..RX_DEPTH;
  write_count_t: 0..WRITE_DEPTH;
  posted_count_t: 0..POSTED_DEPTH;
  inv_count_t: 0..INV_DEPTH;

  -- The translation fields are ghosts. They say which page the host
  -- answered for and what happened to that mapping since.
  xlat_t: record
    func: func_t;
    page: page_t;
    old: boolean;        -- page remapped since the answer
    dead: boolean;       -- and its invalidation completed
    prefall: boolean;    -- answered before an ATS enable fall
  end;

  entry_t: record
    valid: boolean;
    xlat: xlat_t;
  end;

  slot_state_t: enum { SLOT_FREE, SLOT_BUSY, SLOT_QUARANTINE };

  slot_rec_t: record
    state: slot_state_t;
    gen: gen_t;
    func: func_t;
    page: page_t;
    stale: boolean;
  end;

  host_req_t: record
    valid: boolean;
    func: func_t;
    page: page_t;
    late: boolean;       -- ghost, the device timed it out
    prefall: boolean;
  end;

  rx_kind_t: enum { RX_XCPL, RX_INV };

  rx_msg_t: record
    kind: rx_kind_t;
    func: func_t;
    slot: slot_t;
    gen: gen_t;
    success: boolean;
    xlat: xlat_t;
    late: boolean;
    page: page_t;
    itag: itag_t;
  end;

  write_t: record
    func: func_t;
    page: page_t;
    xlat: xlat_t;
    drain: boolean;      -- numbered before a drain recorded its number
  end;

  posted_kind_t: enum { POSTED_WRITE, POSTED_INVCPL };

  posted_t: record
    kind: posted_kind_t;
    func: func_t;
    page: page_t;
    xlat: xlat_t;
    itag: itag_t;
  end;

  inv_req_t: record
    func: func_t;
    page: page_t;
    itag: itag_t;
  end;

  inv_state_t: enum { INV_IDLE, INV_DRAIN, INV_SEND };

var
  -- DEVICE
  ats: array [func_t] of boolean;
  ring_run: array [func_t] of boolean;   -- ring enabled and bus master enable set
  faults: array [func_t] of 0..1;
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

  -- LINK
  rx: array [rx_count_t] of rx_msg_t;
  rx_count: rx_count_t;
  posted: array [posted_count_t] of posted_t;
  posted_count: posted_count_t;

  -- HOST
  host_req: array [slot_t] of array [gen_t] of host_req_t;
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
  for i: posted_count_t do
    if i < posted_count & posted[i].kind = POSTED_WRITE then
      mark_xlat(posted[i].xlat, f, p, dead);
    endif;
  endfor;
  for i: rx_count_t do
    if i < rx_count & rx[i].kind = RX_XCPL then
      mark_xlat(rx[i].xlat, f, p, dead);
    endif;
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
  for i: rx_count_t do
    if i < rx_count & rx[i].kind = RX_XCPL & rx[i].func = f then
      rx[i].xlat.prefall := true;
    endif;
  endfor;
  for s: slot_t do
    for g: gen_t do
      if host_req[s][g].valid & host_req[s][g].func = f then
        host_req[s][g].prefall := true;
      endif;
    endfor;
  endfor;
end;

-- DEVICE HELPERS
procedure clear_entry(f: func_t; p: page_t);
begin
  cache[f][p].valid := false;
  undefine cache[f][p].xlat;
end;

function tag_in_flight(s: slot_t; g: gen_t): boolean;
begin
  if host_req[s][g].valid then return true; endif;
  for i: rx_count_t do
    if i < rx_count & rx[i].kind = RX_XCPL & rx[i].slot = s & rx[i].gen = g then
      return true;
    endif;
  endfor;
  return false;
end;

procedure settle_slot(s: slot_t);
begin
  if slots[s].state = SLOT_FREE & !tag_in_flight(s, 0) & !tag_in_flight(s, 1) then
    slots[s].gen := 0;
  endif;
end;

procedure free_slot(s: slot_t);
begin
  slots[s].state := SLOT_FREE;
  undefine slots[s].func;
  undefine slots[s].page;
  undefine slots[s].stale;
  settle_slot(s);
end;

procedure stale_page(f: func_t; p: page_t);
begin
  for s: slot_t do
    if slots[s].state = SLOT_BUSY & slots[s].func = f & slots[s].page = p then
      slots[s].stale := true;
    endif;
  endfor;
end;

procedure stale_function(f: func_t);
begin
  for s: slot_t do
    if slots[s].state = SLOT_BUSY & slots[s].func = f then
      slots[s].stale := true;
    endif;
  endfor;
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

procedure clear_function(f: func_t);
begin
  for p: page_t do
    clear_entry(f, p);
  endfor;
  faults[f] := 0;
  stale_function(f);
end;

procedure count_fault(f: func_t);
begin
  if faults[f] = 0 then
    faults[f] := 1;
  else
    faults[f] := 0;
    ring_run[f] := false;
    drop_writes(f);
  endif;
end;

function outstanding(f: func_t; p: page_t): boolean;
begin
  for s: slot_t do
    if slots[s].state = SLOT_BUSY & slots[s].func = f & slots[s].page = p & !slots[s].stale then
      return true;
    endif;
  endfor;
  return false;
end;

function other_gen(g: gen_t): gen_t;
begin
  return (g + 1) % GENS;
end;

function rx_can_accept(): boolean;
begin
  if rx[0].kind = RX_INV then
    return inv_count < INV_DEPTH | !inv_pend[rx[0].func][rx[0].itag];
  endif;
  return true;
end;

function drain_done(): boolean;
begin
  for i: write_count_t do
    if i < write_count & writes[i].drain then return false; endif;
  endfor;
  return true;
end;

procedure pop_rx();
begin
  for i: rx_count_t do
    if i + 1 < rx_count then rx[i] := rx[i + 1]; endif;
  endfor;
  rx_count := rx_count - 1;
  undefine rx[rx_count];
end;

procedure push_posted(m: posted_t);
begin
  posted[posted_count] := m;
  posted_count := posted_count + 1;
end;

procedure start_drain();
begin
  for i: write_count_t do
    if i < write_count then writes[i].drain := true; endif;
  endfor;
  inv_state := INV_DRAIN;
end;

-- RESET
startstate "reset"
begin
  for f: func_t do
    ats[f] := true;
    ring_run[f] := true;
    faults[f] := 0;
    for p: page_t do
      cache[f][p].valid := false;
      undefine cache[f][p].xlat;
    endfor;
    for t: itag_t do
      inv_pend[f][t] := false;
      inv_serve[f][t] := false;
      host_inv[f][t] := false;
      undefine host_inv_page[f][t];
    endfor;
  endfor;
  undefine rx;
  rx_count := 0;
  for s: slot_t do
    for g: gen_t do
      host_req[s][g].valid := false;
      undefine host_req[s][g].func;
      undefine host_req[s][g].page;
      undefine host_req[s][g].late;
      undefine host_req[s][g].prefall;
    endfor;
    slots[s].gen := 0;
    free_slot(s);
  endfor;
  undefine writes;
  write_count := 0;
  undefine inv_queue;
  inv_count := 0;
  inv_state := INV_IDLE;
  undefine inv_sweep;
  undefine inv_func;
  undefine posted;
  posted_count := 0;
end;

-- TRANSLATION REQUESTS
-- The tag_in_flight term is a host assumption, not a device guard. A late
-- answer arrives or is lost before its slot comes round to the same
-- generation again, which is what sizes the generation field.
ruleset f: func_t; p: page_t; s: slot_t do
  rule "issue translation request"
    ring_run[f] & ats[f] & !cache[f][p].valid & !outstanding(f, p)
    & slots[s].state = SLOT_FREE & !tag_in_flight(s, other_gen(slots[s].gen))
  ==>
  var g: gen_t;
  begin
    g := other_gen(slots[s].gen);
    slots[s].state := SLOT_BUSY;
    slots[s].gen := g;
    slots[s].func := f;
    slots[s].page := p;
    slots[s].stale := false;
    host_req[s][g].valid := true;
    host_req[s][g].func := f;
    host_req[s][g].page := p;
    host_req[s][g].late := false;
    host_req[s][g].prefall := false;
  end;
end;

ruleset s: slot_t do
  rule "translation timeout"
    slots[s].state = SLOT_BUSY
  ==>
  begin
    for i: rx_count_t do
      if i < rx_count & rx[i].kind = RX_XCPL & rx[i].slot = s & rx[i].gen = slots[s].gen then
        rx[i].late := true;
      endif;
    endfor;
    if host_req[s][slots[s].gen].valid then
      host_req[s][slots[s].gen].late := true;
    endif;
    if !slots[s].stale then
      count_fault(slots[s].func);
    endif;
    slots[s].state := SLOT_QUARANTINE;
    undefine slots[s].stale;
  end;

  rule "second timeout interval"
    slots[s].state = SLOT_QUARANTINE
  ==>
  begin
    free_slot(s);
  end;
end;

-- RX HANDOVER
rule "rx translation completion"
  rx_count > 0 & rx[0].kind = RX_XCPL
==>
var m: rx_msg_t; s: slot_t;
begin
  m := rx[0];
  s := m.slot;
  pop_rx();

  if slots[s].state = SLOT_BUSY & slots[s].gen = m.gen & slots[s].func = m.func then
    assert !m.late "late completion matched a live request";
    if slots[s].stale then
      free_slot(s);
    elsif m.success then
      cache[m.func][slots[s].page].valid := true;
      cache[m.func][slots[s].page].xlat := m.xlat;
      faults[m.func] := 0;
      free_slot(s);
    else
      count_fault(m.func);
      free_slot(s);
    endif;
  elsif slots[s].state = SLOT_QUARANTINE & slots[s].gen = m.gen & slots[s].func = m.func then
    assert m.late "quarantined slot answered on time";
    free_slot(s);
  else
    assert m.late "completion for a live request discarded";
  endif;
  settle_slot(s);
end;

rule "rx invalidate request"
  rx_count > 0 & rx[0].kind = RX_INV & rx_can_accept()
==>
var m: rx_msg_t;
begin
  m := rx[0];
  pop_rx();
  if inv_count < INV_DEPTH then
    inv_queue[inv_count].func := m.func;
    inv_queue[inv_count].page := m.page;
    inv_queue[inv_count].itag := m.itag;
    inv_count := inv_count + 1;
  else
    assert !inv_pend[m.func][m.itag] "ITag reused before its completion";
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

rule "tx accepts write"
  write_count > 0 & posted_count < POSTED_DEPTH
==>
var m: posted_t;
begin
  assert !writes[0].xlat.prefall "write uses a translation from before an ATS enable fall";
  m.kind := POSTED_WRITE;
  m.func := writes[0].func;
  m.page := writes[0].page;
  m.xlat := writes[0].xlat;
  undefine m.itag;
  push_posted(m);
  for i: write_count_t do
    if i + 1 < write_count then writes[i] := writes[i + 1]; endif;
  endfor;
  write_count := write_count - 1;
  undefine writes[write_count];
end;

-- INVALIDATION
rule "invalidate start"
  inv_state = INV_IDLE & inv_count > 0
==>
var f: func_t; p: page_t;
begin
  f := inv_queue[0].func;
  p := inv_queue[0].page;
  clear_entry(f, p);
  stale_page(f, p);
  inv_sweep := false;
  inv_func := f;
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

rule "invalidate completion enqueued"
  inv_state = INV_SEND & posted_count < POSTED_DEPTH
==>
var m: posted_t; sent: boolean;
begin
  m.kind := POSTED_INVCPL;
  m.func := inv_func;
  undefine m.page;
  undefine m.xlat;
  if inv_sweep then
    sent := false;
    for t: itag_t do
      if !sent & inv_serve[inv_func][t] then
        m.itag := t;
        inv_serve[inv_func][t] := false;
        sent := true;
      endif;
    endfor;
    push_posted(m);
    if !(exists t: itag_t do inv_serve[inv_func][t] end) then
      inv_state := INV_IDLE;
      undefine inv_sweep;
      undefine inv_func;
    endif;
  else
    m.itag := inv_queue[0].itag;
    push_posted(m);
    for i: inv_count_t do
      if i + 1 < inv_count then inv_queue[i] := inv_queue[i + 1]; endif;
    endfor;
    inv_count := inv_count - 1;
    undefine inv_queue[inv_count];
    inv_state := INV_IDLE;
    undefine inv_sweep;
    undefine inv_func;
  endif;
end;

-- FUNCTION EVENTS
ruleset f: func_t do
  rule "ats enable falls"
    ats[f]
    & forall g: func_t do g = f | (ats[g] & ring_run[g]) end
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
    ring_run[f]
    & forall g: func_t do g = f | (ats[g] & ring_run[g]) end
  ==>
  begin
    ring_run[f] := false;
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

ruleset s: slot_t; g: gen_t do
  rule "host answers translation"
    host_req[s][g].valid & rx_count < RX_DEPTH
  ==>
  var m: rx_msg_t;
  begin
    m.kind := RX_XCPL;
    m.func := host_req[s][g].func;
    m.slot := s;
    m.gen := g;
    m.success := true;
    m.xlat.func := host_req[s][g].func;
    m.xlat.page := host_req[s][g].page;
    m.xlat.old := false;
    m.xlat.dead := false;
    m.xlat.prefall := host_req[s][g].prefall;
    m.late := host_req[s][g].late;
    undefine m.page;
    undefine m.itag;
    rx[rx_count] := m;
    rx_count := rx_count + 1;
    host_req[s][g].valid := false;
    undefine host_req[s][g].func;
    undefine host_req[s][g].page;
    undefine host_req[s][g].late;
    undefine host_req[s][g].prefall;
    settle_slot(s);
  end;
end;

ruleset s: slot_t; g: gen_t do
  rule "host never answers a timed-out request"
    host_req[s][g].valid & host_req[s][g].late
  ==>
  begin
    host_req[s][g].valid := false;
    undefine host_req[s][g].func;
    undefine host_req[s][g].page;
    undefine host_req[s][g].late;
    undefine host_req[s][g].prefall;
    settle_slot(s);
  end;
end;

ruleset f: func_t; p: page_t; t: itag_t do
  rule "host remaps page and invalidates"
    !host_inv[f][t] & rx_count < RX_DEPTH & host_inv_count() < 2
    & !(exists u: itag_t do host_inv[f][u] & host_inv_page[f][u] = p end)
  ==>
  var m: rx_msg_t;
  begin
    mark_page(f, p, false);
    host_inv[f][t] := true;
    host_inv_page[f][t] := p;
    m.kind := RX_INV;
    m.func := f;
    m.page := p;
    m.itag := t;
    undefine m.slot;
    undefine m.gen;
    undefine m.success;
    undefine m.xlat;
    undefine m.late;
    rx[rx_count] := m;
    rx_count := rx_count + 1;
  end;
end;

rule "host takes posted tlp"
  posted_count > 0
==>
var m: posted_t;
begin
  m := posted[0];
  for i: posted_count_t do
    if i + 1 < posted_count then posted[i] := posted[i + 1]; endif;
  endfor;
  posted_count := posted_count - 1;
  undefine posted[posted_count];

  if m.kind = POSTED_WRITE then
    assert m.xlat.func = m.func & m.xlat.page = m.page "write to a frame of another page";
    assert !m.xlat.dead "write uses a translation after its invalidation completed";
  else
    assert host_inv[m.func][m.itag] "invalidate completion not expected";
    mark_page(m.func, host_inv_page[m.func][m.itag], true);
    host_inv[m.func][m.itag] := false;
    undefine host_inv_page[m.func][m.itag];
  endif;
end;

-- PROPERTIES
invariant "invalidate accepted without waiting on TX"
  rx_count > 0 -> rx_can_accept();

liveness "every invalidation completes"
  forall f: func_t do forall t: itag_t do !host_inv[f][t] end end;

liveness "every numbered write retires"
  write_count = 0;
