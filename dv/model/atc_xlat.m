-- SIZES
const
  FUNCS: 2;
  PAGES: 2;
  SLOTS: 2;
  GENS: 2;
  WRITE_DEPTH: 1;        -- numbered writes not yet taken by TX

type
  func_t: scalarset(FUNCS);
  page_t: scalarset(PAGES);
  slot_t: scalarset(SLOTS);
  gen_t: 0..GENS-1;
  write_count_t: 0..WRITE_DEPTH;

  -- W clear, UR and CA are all faults to the device
  status_t: enum { CPL_SUCCESS, CPL_NO_WRITE, CPL_UR, CPL_CA };

  -- The translation is a ghost. It names the page the host answered for.
  xlat_t: record
    func: func_t;
    page: page_t;
    granted: boolean;    -- answered with success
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
  end;

  host_req_t: record
    valid: boolean;
    func: func_t;
    page: page_t;
    late: boolean;       -- ghost, the device timed it out
  end;

  write_t: record
    func: func_t;
    page: page_t;
    xlat: xlat_t;
  end;

var
  -- DEVICE
  ring_run: array [func_t] of boolean;
  faults: array [func_t] of 0..1;
  cache: array [func_t] of array [page_t] of entry_t;
  slots: array [slot_t] of slot_rec_t;
  writes: array [write_count_t] of write_t;
  write_count: write_count_t;

  -- HOST
  host_req: array [slot_t] of array [gen_t] of host_req_t;

-- HELPERS
function other_gen(g: gen_t): gen_t;
begin
  return (g + 1) % GENS;
end;

-- A free slot with nothing in flight goes back to generation 0. Both values
-- behave the same from then on, and merging them halves the slot states.
procedure settle_slot(s: slot_t);
begin
  if slots[s].state = SLOT_FREE & !host_req[s][0].valid & !host_req[s][1].valid then
    slots[s].gen := 0;
  endif;
end;

procedure free_slot(s: slot_t);
begin
  slots[s].state := SLOT_FREE;
  undefine slots[s].func;
  undefine slots[s].page;
  settle_slot(s);
end;

procedure drop_host_req(s: slot_t; g: gen_t);
begin
  host_req[s][g].valid := false;
  undefine host_req[s][g].func;
  undefine host_req[s][g].page;
  undefine host_req[s][g].late;
  settle_slot(s);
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

procedure stop_ring(f: func_t);
begin
  ring_run[f] := false;
  faults[f] := 0;
  drop_writes(f);
end;

-- First fault retries, second stops the ring
procedure count_fault(f: func_t);
begin
  if faults[f] = 0 then
    faults[f] := 1;
  else
    stop_ring(f);
  endif;
end;

function outstanding(f: func_t; p: page_t): boolean;
begin
  for s: slot_t do
    if slots[s].state = SLOT_BUSY & slots[s].func = f & slots[s].page = p then
      return true;
    endif;
  endfor;
  return false;
end;

-- RESET
startstate "reset"
begin
  for f: func_t do
    ring_run[f] := true;
    faults[f] := 0;
    for p: page_t do
      cache[f][p].valid := false;
      undefine cache[f][p].xlat;
    endfor;
  endfor;
  for s: slot_t do
    for g: gen_t do
      host_req[s][g].valid := false;
      undefine host_req[s][g].func;
      undefine host_req[s][g].page;
      undefine host_req[s][g].late;
    endfor;
    slots[s].gen := 0;
    free_slot(s);
  endfor;
  undefine writes;
  write_count := 0;
end;

-- TRANSLATION REQUESTS
-- A page with a live request is not asked for again, which is the merge.
-- The host_req term is a host assumption and not a device guard. A late
-- answer arrives or is lost before its slot comes round to the same
-- generation again, and that is what sizes the generation field.
ruleset f: func_t; p: page_t; s: slot_t do
  rule "issue translation request"
    ring_run[f] & !cache[f][p].valid & !outstanding(f, p)
    & slots[s].state = SLOT_FREE & !host_req[s][other_gen(slots[s].gen)].valid
  ==>
  var g: gen_t;
  begin
    g := other_gen(slots[s].gen);
    slots[s].state := SLOT_BUSY;
    slots[s].gen := g;
    slots[s].func := f;
    slots[s].page := p;
    host_req[s][g].valid := true;
    host_req[s][g].func := f;
    host_req[s][g].page := p;
    host_req[s][g].late := false;
  end;
end;

ruleset s: slot_t do
  rule "translation timeout"
    slots[s].state = SLOT_BUSY
  ==>
  begin
    if host_req[s][slots[s].gen].valid then
      host_req[s][slots[s].gen].late := true;
    endif;
    count_fault(slots[s].func);
    slots[s].state := SLOT_QUARANTINE;
  end;

  rule "second timeout interval"
    slots[s].state = SLOT_QUARANTINE
  ==>
  begin
    free_slot(s);
  end;
end;

-- COMPLETIONS
-- The host answers and RX hands the completion over in one step. Nothing
-- else comes through RX in this model, so arrival order does not matter.
ruleset s: slot_t; g: gen_t; status: status_t do
  rule "translation completion"
    host_req[s][g].valid
  ==>
  var m: host_req_t; x: xlat_t;
  begin
    m := host_req[s][g];
    drop_host_req(s, g);
    x.func := m.func;
    x.page := m.page;
    x.granted := status = CPL_SUCCESS;

    if slots[s].state = SLOT_BUSY & slots[s].gen = g & slots[s].func = m.func then
      assert !m.late "late completion matched a live request";
      if status = CPL_SUCCESS then
        cache[m.func][slots[s].page].valid := true;
        cache[m.func][slots[s].page].xlat := x;
        faults[m.func] := 0;
      else
        count_fault(m.func);
      endif;
      free_slot(s);
    elsif slots[s].state = SLOT_QUARANTINE & slots[s].gen = g & slots[s].func = m.func then
      assert m.late "quarantined slot answered on time";
      free_slot(s);
    else
      assert m.late "completion for a live request discarded";
    endif;
  end;
end;

ruleset s: slot_t; g: gen_t do
  rule "host never answers a timed-out request"
    host_req[s][g].valid & host_req[s][g].late
  ==>
  begin
    drop_host_req(s, g);
  end;
end;

-- REPLACEMENT
ruleset f: func_t; p: page_t do
  rule "entry replaced"
    cache[f][p].valid
  ==>
  begin
    cache[f][p].valid := false;
    undefine cache[f][p].xlat;
  end;
end;

-- DMA WRITES
ruleset f: func_t; p: page_t do
  rule "dma write numbered"
    ring_run[f] & cache[f][p].valid & write_count < WRITE_DEPTH
  ==>
  begin
    writes[write_count].func := f;
    writes[write_count].page := p;
    writes[write_count].xlat := cache[f][p].xlat;
    write_count := write_count + 1;
  end;
end;

rule "tx accepts write"
  write_count > 0
==>
begin
  assert writes[0].xlat.granted "write without a granted translation";
  assert writes[0].xlat.func = writes[0].func & writes[0].xlat.page = writes[0].page
    "write to a frame of another page";
  for i: write_count_t do
    if i + 1 < write_count then writes[i] := writes[i + 1]; endif;
  endfor;
  write_count := write_count - 1;
  undefine writes[write_count];
end;

-- RING EVENTS
ruleset f: func_t do
  rule "driver shuts ring down"
    ring_run[f]
  ==>
  begin
    stop_ring(f);
  end;

  rule "driver enables ring"
    !ring_run[f]
  ==>
  begin
    ring_run[f] := true;
  end;
end;

-- PROPERTIES
liveness "every numbered write retires"
  write_count = 0;

liveness "every request slot frees"
  forall s: slot_t do slots[s].state = SLOT_FREE end;
