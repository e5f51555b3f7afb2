-- L1 data cache: MSHR file, fill buffer and same-line ordering against an AXI L2
--
-- One thread sends loads, stores, atomics (add one) and fences in program
-- order to the L1, which takes them one at a time from the head and stalls
-- the head when a rule says it must wait. Two lines share one set of one way,
-- there are two MSHRs and one fill buffer, and a line is two words carried by
-- two R beats. An atomic keeps its line in a buffer of its own, so two atomics
-- of different lines can be in flight. The L2 answers reads beat by beat from its memory at the time
-- of each beat, in any order across IDs, applies writes in order, and keeps an
-- exclusive monitor that can fail or be absent.
--
-- Left out: other warps and their writes (so FENCE is checked for its local
-- rules only), byte stores, instruction fills, errors other than a missing
-- monitor, and reset. A bus error stops the value checks, because the warp's
-- CTA is killed and its later accesses are not precise.
--
-- Each rule can be switched off below to see the failure it prevents:
--   NO_INSTALL           a load merging into a filling line misses the store
--   ATOMIC_BLOCKS_READS  a load after an atomic reads the line before its write
--   WRITE_WAITS_READS    a store overtakes an older read of its line
--   ATOMIC_HOLDS_WRITES  a store after an atomic goes out between the atomic's
--                        read and its exclusive write, fails the monitor, and
--                        the retry applies the atomic after the younger store

const
  LINES: 2;
  WORDS: 2;
  MSHRS: 2;
  TARGETS: 2;
  WQ_DEPTH: 2;
  MAX_OPS: 4;
  MAX_VAL: 3;
  -- Ablation switches for the rules under test, all true in the design
  NO_INSTALL: true;
  ATOMIC_BLOCKS_READS: true;
  WRITE_WAITS_READS: true;
  ATOMIC_HOLDS_WRITES: true;

type
  line_t: 0..LINES-1;
  word_t: 0..WORDS-1;
  mshr_t: 0..MSHRS-1;
  val_t: 0..MAX_VAL;
  kind_t: enum { K_LOAD, K_STORE, K_ATOMIC, K_FENCE };
  mstate_t: enum { M_FREE, M_READ, M_WRITE, M_WAIT_B };

  target_t: record
    word: word_t;
    expect: val_t;
  end;

  mshr_rec_t: record
    state: mstate_t;
    atomic: boolean;
    line: line_t;
    beats: 0..WORDS;
    no_install: boolean;
    closed: boolean;
    has_fb: boolean;
    exclusive_ok: boolean;
    count: 0..TARGETS;
    targets: array [0..TARGETS-1] of target_t;
    abuf: array [word_t] of val_t;
  end;

  wq_rec_t: record
    line: line_t;
    word: word_t;
    value: val_t;
  end;

var
  -- program head and ghost state
  ops: 0..MAX_OPS;
  head_valid: boolean;
  head_kind: kind_t;
  head_line: line_t;
  head_word: word_t;
  expect: array [line_t] of array [word_t] of val_t;

  -- L1 state
  way_valid: boolean;
  way_line: line_t;
  way_data: array [word_t] of val_t;
  way_reserved: boolean;
  way_owner: mshr_t;
  fb_busy: boolean;
  fb_data: array [word_t] of val_t;
  mshr: array [mshr_t] of mshr_rec_t;
  wq: array [0..WQ_DEPTH-1] of wq_rec_t;
  wq_count: 0..WQ_DEPTH;
  wq_sent: 0..WQ_DEPTH;

  -- L2 state
  mem: array [line_t] of array [word_t] of val_t;
  has_monitor: boolean;
  bus_error: boolean;
  monitor_valid: array [mshr_t] of boolean;

function inc(v: val_t): val_t;
begin
  if v = MAX_VAL then return 0; else return v + 1; endif;
end;

function write_pending(l: line_t): boolean;
begin
  for i: 0..WQ_DEPTH-1 do
    if i < wq_count & wq[i].line = l then return true; endif;
  endfor;
  if ATOMIC_BLOCKS_READS then
    for m: mshr_t do
      if mshr[m].state != M_FREE & mshr[m].atomic & mshr[m].line = l then
        return true;
      endif;
    endfor;
  endif;
  return false;
end;

function read_busy(l: line_t; self: mshr_t; use_self: boolean): boolean;
begin
  for m: mshr_t do
    if mshr[m].state != M_FREE & mshr[m].line = l & !(use_self & m = self)
       & (mshr[m].state = M_READ | ATOMIC_HOLDS_WRITES) then
      return true;
    endif;
  endfor;
  return false;
end;

function writes_in_flight(): boolean;
begin
  if wq_count > 0 then return true; endif;
  for m: mshr_t do
    if mshr[m].state != M_FREE & mshr[m].atomic then return true; endif;
  endfor;
  return false;
end;

procedure close_line(l: line_t);
begin
  for m: mshr_t do
    if mshr[m].state != M_FREE & mshr[m].line = l & NO_INSTALL then
      mshr[m].no_install := true;
      mshr[m].closed := true;
    endif;
  endfor;
end;

procedure free_mshr(m: mshr_t);
begin
  if way_reserved & way_owner = m then
    way_reserved := false;
    undefine way_owner;
  endif;
  undefine mshr[m];
  mshr[m].state := M_FREE;
  monitor_valid[m] := false;
end;

procedure serve(m: mshr_t; from_fb: boolean);
var v: val_t;
begin
  for t: 0..TARGETS-1 do
    if t < mshr[m].count then
      if from_fb then
        v := fb_data[mshr[m].targets[t].word];
      else
        v := way_data[mshr[m].targets[t].word];
      endif;
      assert bus_error | v = mshr[m].targets[t].expect "load returns a value other than the latest in program order";
    endif;
  endfor;
end;

startstate
begin
  ops := 0;
  head_valid := false;
  undefine head_kind;
  undefine head_line;
  undefine head_word;
  for l: line_t do
    for w: word_t do
      expect[l][w] := 0;
      mem[l][w] := 0;
    endfor;
  endfor;
  way_valid := false;
  undefine way_line;
  undefine way_data;
  way_reserved := false;
  undefine way_owner;
  fb_busy := false;
  undefine fb_data;
  for m: mshr_t do
    undefine mshr[m];
    mshr[m].state := M_FREE;
    monitor_valid[m] := false;
  endfor;
  undefine wq;
  wq_count := 0;
  wq_sent := 0;
  has_monitor := true;
  bus_error := false;
end;

startstate "slave without a monitor"
begin
  ops := 0;
  head_valid := false;
  undefine head_kind;
  undefine head_line;
  undefine head_word;
  for l: line_t do
    for w: word_t do
      expect[l][w] := 0;
      mem[l][w] := 0;
    endfor;
  endfor;
  way_valid := false;
  undefine way_line;
  undefine way_data;
  way_reserved := false;
  undefine way_owner;
  fb_busy := false;
  undefine fb_data;
  for m: mshr_t do
    undefine mshr[m];
    mshr[m].state := M_FREE;
    monitor_valid[m] := false;
  endfor;
  undefine wq;
  wq_count := 0;
  wq_sent := 0;
  has_monitor := false;
  bus_error := false;
end;

-- Program: pick the next operation
ruleset k: kind_t; l: line_t; w: word_t do
  rule "pick next operation"
    !head_valid & ops < MAX_OPS & (k != K_FENCE | (l = 0 & w = 0))
  ==>
    head_valid := true;
    head_kind := k;
    head_line := l;
    head_word := w;
    ops := ops + 1;
  endrule;
endruleset;

-- Load hit
rule "load hit"
  head_valid & head_kind = K_LOAD & way_valid & way_line = head_line
==>
  assert bus_error | way_data[head_word] = expect[head_line][head_word] "load hit returns a stale value";
  head_valid := false;
  undefine head_kind;
  undefine head_line;
  undefine head_word;
end;

-- Load miss merging into an open MSHR
ruleset m: mshr_t do
  rule "load merge"
    head_valid & head_kind = K_LOAD & !(way_valid & way_line = head_line)
    & mshr[m].state = M_READ & !mshr[m].atomic & !mshr[m].closed
    & mshr[m].line = head_line & mshr[m].count < TARGETS
  ==>
    mshr[m].targets[mshr[m].count].word := head_word;
    mshr[m].targets[mshr[m].count].expect := expect[head_line][head_word];
    mshr[m].count := mshr[m].count + 1;
    head_valid := false;
    undefine head_kind;
    undefine head_line;
    undefine head_word;
  endrule;
endruleset;

-- Load miss taking a new MSHR and reserving the way
ruleset m: mshr_t do
  rule "load miss allocate"
    head_valid & head_kind = K_LOAD & !(way_valid & way_line = head_line)
    & mshr[m].state = M_FREE & !way_reserved & !write_pending(head_line)
    & !exists n: mshr_t do
        mshr[n].state = M_READ & !mshr[n].atomic & !mshr[n].closed
        & mshr[n].line = head_line
      endexists
  ==>
    way_valid := false;
    undefine way_line;
    undefine way_data;
    way_reserved := true;
    way_owner := m;
    mshr[m].state := M_READ;
    mshr[m].atomic := false;
    mshr[m].line := head_line;
    mshr[m].beats := 0;
    mshr[m].no_install := false;
    mshr[m].closed := false;
    mshr[m].has_fb := false;
    mshr[m].exclusive_ok := true;
    mshr[m].count := 1;
    mshr[m].targets[0].word := head_word;
    mshr[m].targets[0].expect := expect[head_line][head_word];
    head_valid := false;
    undefine head_kind;
    undefine head_line;
    undefine head_word;
  endrule;
endruleset;

-- Store: update a hitting line, close an MSHR of the line, queue the write
rule "store accept"
  head_valid & head_kind = K_STORE & wq_count < WQ_DEPTH
==>
  expect[head_line][head_word] := inc(expect[head_line][head_word]);
  if way_valid & way_line = head_line then
    way_data[head_word] := expect[head_line][head_word];
  endif;
  close_line(head_line);
  wq[wq_count].line := head_line;
  wq[wq_count].word := head_word;
  wq[wq_count].value := expect[head_line][head_word];
  wq_count := wq_count + 1;
  head_valid := false;
  undefine head_kind;
  undefine head_line;
  undefine head_word;
end;

-- Atomic: needs an MSHR, and reads its line into a buffer of its own, so
-- atomics of different lines overlap
ruleset m: mshr_t do
  rule "atomic accept"
    head_valid & head_kind = K_ATOMIC & mshr[m].state = M_FREE
    & !write_pending(head_line)
  ==>
    if way_valid & way_line = head_line then
      way_valid := false;
      undefine way_line;
      undefine way_data;
    endif;
    close_line(head_line);
    mshr[m].state := M_READ;
    mshr[m].atomic := true;
    mshr[m].line := head_line;
    mshr[m].beats := 0;
    mshr[m].no_install := true;
    mshr[m].closed := true;
    mshr[m].has_fb := false;
    mshr[m].exclusive_ok := true;
    mshr[m].count := 1;
    mshr[m].targets[0].word := head_word;
    mshr[m].targets[0].expect := expect[head_line][head_word];
    expect[head_line][head_word] := inc(expect[head_line][head_word]);
    monitor_valid[m] := has_monitor;
    head_valid := false;
    undefine head_kind;
    undefine head_line;
    undefine head_word;
  endrule;
endruleset;

-- Fence: every older write acknowledged, then invalidate and close all MSHRs
rule "fence accept"
  head_valid & head_kind = K_FENCE & !writes_in_flight()
==>
  -- invalidation clears the valid bit only, a fill may own the way's data
  way_valid := false;
  undefine way_line;
  if !way_reserved then
    undefine way_data;
  endif;
  for m: mshr_t do
    if mshr[m].state != M_FREE & NO_INSTALL then
      mshr[m].no_install := true;
      mshr[m].closed := true;
    endif;
  endfor;
  head_valid := false;
  undefine head_kind;
  undefine head_line;
  undefine head_word;
end;

-- L2: one R beat of an MSHR's read, interleaved freely across IDs
ruleset m: mshr_t do
  rule "R beat"
    mshr[m].state = M_READ
  ==>
    var b: word_t;
  begin
    b := mshr[m].beats;
    if !mshr[m].atomic & !mshr[m].has_fb & b = 0 & !fb_busy then
      fb_busy := true;
      mshr[m].has_fb := true;
    endif;
    if mshr[m].atomic then
      mshr[m].abuf[b] := mem[mshr[m].line][b];
    elsif mshr[m].has_fb then
      fb_data[b] := mem[mshr[m].line][b];
    else
      assert way_reserved & way_owner = m "R beat without storage for it";
      way_data[b] := mem[mshr[m].line][b];
    endif;
    if mshr[m].atomic & !has_monitor then
      mshr[m].exclusive_ok := false;
    endif;
    if b = WORDS - 1 then
      mshr[m].beats := WORDS;
      if mshr[m].atomic then
        mshr[m].state := M_WRITE;
      else
        if mshr[m].has_fb then
          if !mshr[m].no_install then
            way_data := fb_data;
          endif;
          serve(m, true);
          fb_busy := false;
          undefine fb_data;
        else
          serve(m, false);
        endif;
        if !mshr[m].no_install then
          way_valid := true;
          way_line := mshr[m].line;
        else
          if way_reserved & way_owner = m then
            undefine way_data;
          endif;
        endif;
        free_mshr(m);
      endif;
    else
      mshr[m].beats := b + 1;
    endif;
  endrule;
endruleset;

-- Atomic: OKAY on the exclusive read is a bus error, ending the atomic
ruleset m: mshr_t do
  rule "atomic bus error"
    mshr[m].state = M_WRITE & !mshr[m].exclusive_ok
  ==>
    -- the warp faults and its CTA is killed, so its later values are not checked
    bus_error := true;
    free_mshr(m);
  endrule;
endruleset;

-- Atomic: exclusive write once no older read of the line is in flight
ruleset m: mshr_t; fail: boolean do
  rule "atomic exclusive write"
    mshr[m].state = M_WRITE & mshr[m].exclusive_ok
    & (!WRITE_WAITS_READS | !read_busy(mshr[m].line, m, true))
  ==>
    if monitor_valid[m] & !fail then
      assert bus_error | mshr[m].abuf[mshr[m].targets[0].word] = mshr[m].targets[0].expect "atomic reads a stale value";
      mem[mshr[m].line][mshr[m].targets[0].word] := inc(mshr[m].abuf[mshr[m].targets[0].word]);
      free_mshr(m);
    else
      -- OKAY: retry the whole sequence with a new exclusive read
      mshr[m].state := M_READ;
      mshr[m].beats := 0;
      monitor_valid[m] := has_monitor;
    endif;
  endrule;
endruleset;

-- Write queue: send the oldest write once no older read of its line is busy
rule "AW and W"
  wq_sent < wq_count
  & (!WRITE_WAITS_READS | !read_busy(wq[wq_sent].line, 0, false))
==>
  mem[wq[wq_sent].line][wq[wq_sent].word] := wq[wq_sent].value;
  for m: mshr_t do
    if mshr[m].state != M_FREE & mshr[m].line = wq[wq_sent].line then
      monitor_valid[m] := false;
    endif;
  endfor;
  wq_sent := wq_sent + 1;
end;

-- B in order frees the oldest write
rule "B"
  wq_sent > 0
==>
  for i: 0..WQ_DEPTH-2 do
    wq[i] := wq[i + 1];
  endfor;
  undefine wq[WQ_DEPTH - 1];
  wq_count := wq_count - 1;
  wq_sent := wq_sent - 1;
end;

-- Quiescent end of a program
rule "idle"
  !head_valid & ops = MAX_OPS & wq_count = 0 & !fb_busy
  & forall m: mshr_t do mshr[m].state = M_FREE endforall
==>
end;

invariant "installed line matches memory when no write is in flight"
  way_valid & wq_count = 0 & !exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].atomic endexists
  -> forall w: word_t do way_data[w] = mem[way_line][w] endforall;

invariant "reserved way has a busy owner"
  way_reserved -> (mshr[way_owner].state = M_READ & !mshr[way_owner].atomic);

invariant "fill buffer has a busy owner"
  fb_busy -> exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].has_fb endexists;

invariant "at most one MSHR holds the fill buffer"
  forall m: mshr_t do forall n: mshr_t do
    (m != n & mshr[m].state != M_FREE & mshr[n].state != M_FREE)
    -> !(mshr[m].has_fb & mshr[n].has_fb)
  endforall endforall;

invariant "one open MSHR per line"
  forall m: mshr_t do forall n: mshr_t do
    (m != n & mshr[m].state = M_READ & mshr[n].state = M_READ
     & !mshr[m].closed & !mshr[n].closed)
    -> mshr[m].line != mshr[n].line
  endforall endforall;
