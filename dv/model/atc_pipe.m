-- SIZES
const
  FUNCS: 1;
  SEQS: 4;               -- sequence number modulus
  OUT_DEPTH: 1;          -- numbered writes and write-backs awaiting TX
  TX_DEPTH: 2;           -- posted TLPs accepted by TX
  INV_DEPTH: 1;          -- invalidate address queue
  BATCH: 1;              -- entries per write-back

type
  func_t: 0..FUNCS-1;
  func_opt_t: 0..FUNCS;  -- FUNCS means none
  seq_t: 0..SEQS-1;
  out_count_t: 0..OUT_DEPTH;
  tx_count_t: 0..TX_DEPTH;
  inv_count_t: 0..INV_DEPTH;

  -- ghost age of a translation copy
  epoch_t: enum { EPOCH_FRESH, EPOCH_OLD, EPOCH_DEAD };

  entry_t: record
    valid: boolean;
    epoch: epoch_t;
  end;

  req_t: enum { REQ_NONE, REQ_BUSY, REQ_STALE };

  lookup_t: record
    valid: boolean;
    func: func_t;
    hit: boolean;
    epoch: epoch_t;
  end;

  item_kind_t: enum { ITEM_DATA, ITEM_WB, ITEM_INVCPL, ITEM_MSIX };

  item_t: record
    kind: item_kind_t;
    func: func_t;
    seq: seq_t;
    epoch: epoch_t;
    ahead: boolean;      -- ghost, must reach the host before a later marker
  end;

  rx_kind_t: enum { RX_NONE, RX_FILL, RX_INV };

  inv_state_t: enum { INV_IDLE, INV_CLEAR, INV_RECORD, INV_WAIT, INV_SEND };

var
  -- DMA ENGINE
  ring_run: array [func_t] of boolean;
  since_wb: array [func_t] of 0..BATCH;
  msix_req: array [func_t] of boolean;
  stage: func_opt_t;     -- entry being fetched and staged
  final1: func_opt_t;    -- final lookup, first stage
  final2: lookup_t;      -- final lookup, second stage, numbers the write
  next_seq: seq_t;
  oldest_q: seq_t;       -- oldest number in flight, as reported
  outq: array [out_count_t] of item_t;
  out_count: out_count_t;

  -- TRANSLATION CACHE
  cache: array [func_t] of entry_t;
  req: array [func_t] of req_t;
  inv_queue: array [inv_count_t] of func_t;
  inv_count: inv_count_t;
  inv_pend: array [func_t] of boolean;
  inv_state: inv_state_t;
  inv_func: func_t;
  inv_from_queue: boolean;
  inv_recorded: seq_t;

  -- RX AND TX
  rx_kind: rx_kind_t;
  rx_func: func_t;
  rx_epoch: epoch_t;
  txq: array [tx_count_t] of item_t;
  tx_count: tx_count_t;

  -- HOST
  host_inv: array [func_t] of boolean;
  host_asked: array [func_t] of boolean;
  host_answer: array [func_t] of entry_t;   -- answer on its way, may be passed by an invalidate

-- GHOST MARKING
procedure age(var e: epoch_t; dead: boolean);
begin
  if dead then
    if e = EPOCH_OLD then e := EPOCH_DEAD; endif;
  else
    if e = EPOCH_FRESH then e := EPOCH_OLD; endif;
  endif;
end;

procedure age_function(f: func_t; dead: boolean);
begin
  if cache[f].valid then age(cache[f].epoch, dead); endif;
  if final2.valid & final2.func = f & final2.hit then age(final2.epoch, dead); endif;
  for i: out_count_t do
    if i < out_count & outq[i].kind = ITEM_DATA & outq[i].func = f then age(outq[i].epoch, dead); endif;
  endfor;
  for i: tx_count_t do
    if i < tx_count & txq[i].kind = ITEM_DATA & txq[i].func = f then age(txq[i].epoch, dead); endif;
  endfor;
  if rx_kind = RX_FILL & rx_func = f then age(rx_epoch, dead); endif;
  if host_answer[f].valid then age(host_answer[f].epoch, dead); endif;
end;

procedure mark_ahead(f: func_t; k: item_kind_t);
begin
  for i: out_count_t do
    if i < out_count & outq[i].kind = k & outq[i].func = f then outq[i].ahead := true; endif;
  endfor;
  for i: tx_count_t do
    if i < tx_count & txq[i].kind = k & txq[i].func = f then txq[i].ahead := true; endif;
  endfor;
end;

function still_ahead(f: func_t; k: item_kind_t): boolean;
begin
  for i: out_count_t do
    if i < out_count & outq[i].kind = k & outq[i].func = f & outq[i].ahead then return true; endif;
  endfor;
  for i: tx_count_t do
    if i < tx_count & txq[i].kind = k & txq[i].func = f & txq[i].ahead then return true; endif;
  endfor;
  return false;
end;

function in_flight(f: func_t; k: item_kind_t): boolean;
begin
  for i: out_count_t do
    if i < out_count & outq[i].kind = k & outq[i].func = f then return true; endif;
  endfor;
  for i: tx_count_t do
    if i < tx_count & txq[i].kind = k & txq[i].func = f then return true; endif;
  endfor;
  return false;
end;

-- HELPERS
function seq_after(a: seq_t; b: seq_t): boolean;
begin
  return (a + SEQS - b) % SEQS >= 1 & (a + SEQS - b) % SEQS <= SEQS / 2;
end;

function oldest_in_flight(): seq_t;
begin
  for i: out_count_t do
    if i < out_count & outq[i].kind = ITEM_DATA then return outq[i].seq; endif;
  endfor;
  return next_seq;
end;

procedure pop_outq();
begin
  for i: out_count_t do
    if i + 1 < out_count then outq[i] := outq[i + 1]; endif;
  endfor;
  out_count := out_count - 1;
  undefine outq[out_count];
end;

procedure push_tx(m: item_t);
begin
  txq[tx_count] := m;
  tx_count := tx_count + 1;
end;

procedure request_msix(f: func_t);
begin
  msix_req[f] := true;
  mark_ahead(f, ITEM_WB);
end;

procedure clear_lookup();
begin
  final2.valid := false;
  undefine final2.func;
  undefine final2.hit;
  undefine final2.epoch;
end;

function rx_can_accept(): boolean;
begin
  if rx_kind = RX_INV then
    return inv_count < INV_DEPTH | !inv_pend[rx_func];
  endif;
  return true;
end;

-- RESET
startstate "reset"
begin
  for f: func_t do
    ring_run[f] := true;
    since_wb[f] := 0;
    msix_req[f] := false;
    cache[f].valid := false;
    undefine cache[f].epoch;
    req[f] := REQ_NONE;
    inv_pend[f] := false;
    host_inv[f] := false;
    host_asked[f] := false;
    host_answer[f].valid := false;
    undefine host_answer[f].epoch;
  endfor;
  stage := FUNCS;
  final1 := FUNCS;
  clear_lookup();
  next_seq := 0;
  oldest_q := 0;
  undefine outq;
  out_count := 0;
  undefine inv_queue;
  inv_count := 0;
  inv_state := INV_IDLE;
  undefine inv_func;
  undefine inv_from_queue;
  undefine inv_recorded;
  rx_kind := RX_NONE;
  undefine rx_func;
  undefine rx_epoch;
  undefine txq;
  tx_count := 0;
end;

-- CLOCK
-- One firing is one cycle. Stages are updated from the last to the first,
-- so each reads what its predecessor held at the start of the cycle.
ruleset fetch_done: boolean; pick: 1..3; start: func_opt_t do
  rule "clock"
    true
  ==>
  var
    cache_now: array [func_t] of entry_t;
    seq_now: seq_t;
    oldest_now: seq_t;
    out_full: boolean;
    item: item_t;
    sent: boolean;
    source: 0..3;
    candidate: 1..3;
  begin
    cache_now := cache;
    seq_now := next_seq;

    -- A clear reaches a final lookup in the same cycle, and cancels a hit
    -- that a full output queue holds in the second stage.
    if inv_state = INV_CLEAR then
      cache_now[inv_func].valid := false;
      undefine cache_now[inv_func].epoch;
      if final2.valid & final2.func = inv_func & out_count = OUT_DEPTH then
        final2.hit := false;
        undefine final2.epoch;
      endif;
    endif;
    oldest_now := oldest_in_flight();
    out_full := out_count = OUT_DEPTH;

    -- TX acceptance, round robin from the picked source
    source := 0;
    for k: 0..2 do
      candidate := (pick - 1 + k) % 3 + 1;
      if source = 0 &
         ((candidate = 1 & out_count > 0) | (candidate = 2 & inv_state = INV_SEND)
          | (candidate = 3 & exists g: func_t do msix_req[g] end)) then
        source := candidate;
      endif;
    endfor;

    if source = 1 & tx_count < TX_DEPTH then
      item := outq[0];
      pop_outq();
      push_tx(item);
      if item.kind = ITEM_WB & !msix_req[item.func] & !in_flight(item.func, ITEM_MSIX) then
        request_msix(item.func);
      endif;
    elsif source = 2 & tx_count < TX_DEPTH then
      item.kind := ITEM_INVCPL;
      item.func := inv_func;
      undefine item.seq;
      undefine item.epoch;
      item.ahead := false;
      push_tx(item);
      if inv_from_queue then
        for i: inv_count_t do
          if i + 1 < inv_count then inv_queue[i] := inv_queue[i + 1]; endif;
        endfor;
        inv_count := inv_count - 1;
        undefine inv_queue[inv_count];
      endif;
      inv_state := INV_IDLE;
      undefine inv_func;
      undefine inv_from_queue;
      undefine inv_recorded;
    elsif source = 3 & tx_count < TX_DEPTH then
      sent := false;
      for g: func_t do
        if !sent & msix_req[g] then
          item.kind := ITEM_MSIX;
          item.func := g;
          undefine item.seq;
          undefine item.epoch;
          item.ahead := false;
          push_tx(item);
          msix_req[g] := false;
          sent := true;
        endif;
      endfor;
    endif;

    -- final lookup, second stage
    if final2.valid & !out_full then
      if final2.hit then
        outq[out_count].kind := ITEM_DATA;
        outq[out_count].func := final2.func;
        outq[out_count].seq := next_seq;
        outq[out_count].epoch := final2.epoch;
        outq[out_count].ahead := false;
        out_count := out_count + 1;
        next_seq := (next_seq + 1) % SEQS;
        if since_wb[final2.func] < BATCH then
          since_wb[final2.func] := since_wb[final2.func] + 1;
        endif;
      endif;
      clear_lookup();
    endif;

    -- final lookup, first stage
    if final1 != FUNCS & !final2.valid then
      final2.valid := true;
      final2.func := final1;
      final2.hit := cache_now[final1].valid;
      if cache_now[final1].valid then
        final2.epoch := cache_now[final1].epoch;
      else
        undefine final2.epoch;
      endif;
      final1 := FUNCS;
    endif;

    -- staging
    if stage != FUNCS & fetch_done & final1 = FUNCS then
      final1 := stage;
      stage := FUNCS;
    endif;

    -- ring scheduler
    if start != FUNCS & stage = FUNCS then
      if ring_run[start] & cache_now[start].valid then
        stage := start;
      endif;
    endif;

    -- write-back, queued behind the ring's numbered data
    sent := false;
    for f: func_t do
      if !sent & since_wb[f] = BATCH & !in_flight(f, ITEM_WB) & out_count < OUT_DEPTH then
        mark_ahead(f, ITEM_DATA);
        outq[out_count].kind := ITEM_WB;
        outq[out_count].func := f;
        undefine outq[out_count].seq;
        undefine outq[out_count].epoch;
        outq[out_count].ahead := false;
        out_count := out_count + 1;
        since_wb[f] := 0;
        sent := true;
      endif;
    endfor;

    -- translation requests
    for g: func_t do
      if ring_run[g] & !cache_now[g].valid & req[g] = REQ_NONE then
        req[g] := REQ_BUSY;
        host_asked[g] := true;
      endif;
    endfor;

    -- rx handover
    if rx_kind = RX_FILL then
      if req[rx_func] = REQ_BUSY then
        cache[rx_func].valid := true;
        cache[rx_func].epoch := rx_epoch;
      endif;
      req[rx_func] := REQ_NONE;
    elsif rx_kind = RX_INV then
      if inv_count < INV_DEPTH then
        inv_queue[inv_count] := rx_func;
        inv_count := inv_count + 1;
      else
        assert !inv_pend[rx_func] "second invalidate for one tag";
        inv_pend[rx_func] := true;
      endif;
    endif;
    rx_kind := RX_NONE;
    undefine rx_func;
    undefine rx_epoch;

    -- invalidation steps
    switch inv_state
    case INV_IDLE:
      if inv_count > 0 then
        inv_func := inv_queue[0];
        inv_from_queue := true;
        inv_state := INV_CLEAR;
      elsif exists g: func_t do inv_pend[g] end then
        sent := false;
        for g: func_t do
          if !sent & inv_pend[g] then
            inv_func := g;
            inv_pend[g] := false;
            sent := true;
          endif;
        endfor;
        inv_from_queue := false;
        inv_state := INV_CLEAR;
      endif;
    -- Clear and mark stale in one cycle, after the handover above. A
    -- completion that an invalidate passed can otherwise land between them.
    case INV_CLEAR:
      cache[inv_func].valid := false;
      undefine cache[inv_func].epoch;
      if req[inv_func] = REQ_BUSY then req[inv_func] := REQ_STALE; endif;
      inv_state := INV_RECORD;
    case INV_RECORD:
      inv_recorded := (seq_now + SEQS - 1) % SEQS;
      inv_state := INV_WAIT;
    case INV_WAIT:
      if seq_after(oldest_q, inv_recorded) then
        inv_state := INV_SEND;
      endif;
    case INV_SEND:
    endswitch;

    oldest_q := oldest_now;
  end;
end;

-- RING EVENTS
-- FLR, bus master enable falling and ring shutdown all land here
ruleset f: func_t do
  rule "ring stops"
    ring_run[f]
  ==>
  var kept: out_count_t;
  begin
    ring_run[f] := false;
    if stage = f then stage := FUNCS; endif;
    if final1 = f then final1 := FUNCS; endif;
    if final2.valid & final2.func = f then clear_lookup(); endif;
    kept := 0;
    for i: out_count_t do
      if i < out_count & outq[i].func != f then
        outq[kept] := outq[i];
        kept := kept + 1;
      endif;
    endfor;
    for i: out_count_t do
      if i >= kept then undefine outq[i]; endif;
    endfor;
    out_count := kept;
    since_wb[f] := 0;
    msix_req[f] := false;
  end;

  rule "ring restarts"
    !ring_run[f]
  ==>
  begin
    ring_run[f] := true;
  end;
end;

-- HOST
ruleset f: func_t do
  rule "host answers translation"
    host_asked[f]
  ==>
  begin
    host_asked[f] := false;
    host_answer[f].valid := true;
    host_answer[f].epoch := EPOCH_FRESH;
  end;

  rule "translation completion arrives"
    host_answer[f].valid & rx_kind = RX_NONE
  ==>
  begin
    rx_kind := RX_FILL;
    rx_func := f;
    rx_epoch := host_answer[f].epoch;
    host_answer[f].valid := false;
    undefine host_answer[f].epoch;
  end;

  rule "host remaps page and invalidates"
    !host_inv[f] & rx_kind = RX_NONE
  ==>
  begin
    age_function(f, false);
    host_inv[f] := true;
    rx_kind := RX_INV;
    rx_func := f;
    undefine rx_epoch;
  end;
end;

rule "host takes posted tlp"
  tx_count > 0
==>
var m: item_t;
begin
  m := txq[0];
  for i: tx_count_t do
    if i + 1 < tx_count then txq[i] := txq[i + 1]; endif;
  endfor;
  tx_count := tx_count - 1;
  undefine txq[tx_count];

  switch m.kind
  case ITEM_DATA:
    assert m.epoch != EPOCH_DEAD "write uses a translation after its invalidation completed";
  case ITEM_WB:
    assert !still_ahead(m.func, ITEM_DATA) "write-back passed ring data";
  case ITEM_MSIX:
    assert !still_ahead(m.func, ITEM_WB) "MSI-X passed its write-back";
  case ITEM_INVCPL:
    assert host_inv[m.func] "invalidate completion not expected";
    age_function(m.func, true);
    host_inv[m.func] := false;
  endswitch;
end;

-- PROPERTIES
invariant "invalidate accepted without waiting on TX"
  rx_can_accept();

liveness "every number retires"
  !exists i: out_count_t do i < out_count & outq[i].kind = ITEM_DATA end;

liveness "every invalidation completes"
  forall f: func_t do !host_inv[f] end;
