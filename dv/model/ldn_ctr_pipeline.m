-- Counter pipeline, cycle by cycle

const
  NKEYS: 3;
  NBANKS: 2;
  NWAYS: 2;
  POOL: 2;
  READ_LAT: 2;
  COMMIT_STAGE: 4;
  MAX_COUNT: 2;
  MAX_EPOCH: 2;
  HOLD_LIMIT: 8;

type
  key_t: 0..NKEYS-1;
  bank_t: 0..NBANKS-1;
  way_t: 0..NWAYS-1;
  count_t: 0..MAX_COUNT;
  epoch_t: 0..MAX_EPOCH;
  stage_t: 0..COMMIT_STAGE;
  pool_t: 0..POOL-1;
  drain_t: 0..READ_LAT;
  hold_t: 0..HOLD_LIMIT;

  way_rec: record
    valid: boolean;
    key: key_t;
    epoch: epoch_t;
    count: count_t;
  end;

  row_rec: array [way_t] of way_rec;

  slot_rec: record
    valid: boolean;
    scrub: boolean;
    key: key_t;
    bank: bank_t;
    epoch: epoch_t;
    snapshot: row_rec;
    looked: boolean;
    full: boolean;
    way: way_t;
    view: way_rec;
  end;

  pool_rec: record
    valid: boolean;
    draining: boolean;
    drain: drain_t;
    bank: bank_t;
    way: way_t;
    data: way_rec;
  end;

var
  sram: array [bank_t] of row_rec;
  pipe: array [stage_t] of slot_rec;
  pool: array [pool_t] of pool_rec;
  gold_count: array [key_t] of count_t;
  gold_epoch: array [key_t] of epoch_t;
  gold_seen: array [key_t] of boolean;
  epoch: epoch_t;
  held: hold_t;

function bank_of(k: key_t): bank_t;
begin
  if k = NKEYS - 1 then
    return 1;
  else
    return 0;
  endif;
end;

function stale(now: epoch_t; w: way_rec): boolean;
begin
  if w.valid then
    return now >= w.epoch + 2;
  endif;
  return false;
end;

function holds_key(w: way_rec; k: key_t): boolean;
begin
  if w.valid then
    return w.key = k;
  endif;
  return false;
end;

-- A key owns a way in the pool over the banks
function owns(b: bank_t; w: way_t; k: key_t): boolean;
begin
  for i: pool_t do
    if pool[i].valid then
      if pool[i].bank = b & pool[i].way = w then
        return holds_key(pool[i].data, k);
      endif;
    endif;
  endfor;
  return holds_key(sram[b][w], k);
end;

function inc(c: count_t): count_t;
begin
  if c = MAX_COUNT then
    return MAX_COUNT;
  endif;
  return c + 1;
end;

procedure clear_slot(var s: slot_rec);
begin
  undefine s;
  s.valid := false;
end;

procedure clear_pool(var p: pool_rec);
begin
  undefine p;
  p.valid := false;
end;

function pool_used(): 0..POOL;
var n: 0..POOL;
begin
  n := 0;
  for i: pool_t do
    if pool[i].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function in_flight(): 0..COMMIT_STAGE + 1;
var n: 0..COMMIT_STAGE + 1;
begin
  n := 0;
  for s: stage_t do
    if pipe[s].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Merge the pool over a row read earlier
procedure merge_pool(b: bank_t; var row: row_rec);
begin
  for i: pool_t do
    if pool[i].valid & pool[i].bank = b then
      row[pool[i].way] := pool[i].data;
    endif;
  endfor;
end;

-- Return the read of the slot at READ_LAT: merge, overlay, compare, allocate
procedure look(var s: slot_rec);
var row: row_rec;
var found: boolean;
begin
  row := s.snapshot;
  merge_pool(s.bank, row);

  -- Overlay older slots in flight, the youngest last
  for d: stage_t do
    if d >= 1 & d <= COMMIT_STAGE - READ_LAT then
      alias q: pipe[COMMIT_STAGE + 1 - d] do
        if q.valid & !q.scrub & !q.full & q.bank = s.bank then
          row[q.way].valid := true;
          row[q.way].key := q.key;
          row[q.way].epoch := q.epoch;
          undefine row[q.way].count;
        endif;
      endalias;
    endif;
  endfor;

  s.looked := true;
  s.full := false;
  undefine s.snapshot;

  if s.scrub then
    s.view := row[s.way];
    return;
  endif;

  -- Match the key
  found := false;
  for w: way_t do
    if !found & holds_key(row[w], s.key) then
      found := true;
      s.way := w;
    endif;
  endfor;

  -- Allocate the lowest free way
  for w: way_t do
    if !found & (!row[w].valid | stale(s.epoch, row[w])) then
      found := true;
      s.way := w;
    endif;
  endfor;

  if found then
    s.view := row[s.way];
  else
    s.full := true;
    undefine s.way;
    undefine s.view;
  endif;
end;

-- Write a way into the pool, merging with a live entry of that way
procedure pool_write(b: bank_t; w: way_t; data: way_rec);
var done: boolean;
begin
  done := false;
  for i: pool_t do
    if !done & pool[i].valid & pool[i].bank = b & pool[i].way = w then
      pool[i].data := data;
      pool[i].draining := false;
      undefine pool[i].drain;
      done := true;
    endif;
  endfor;
  for i: pool_t do
    if !done & !pool[i].valid then
      pool[i].valid := true;
      pool[i].draining := false;
      undefine pool[i].drain;
      pool[i].bank := b;
      pool[i].way := w;
      pool[i].data := data;
      done := true;
    endif;
  endfor;
  assert done "write-back pool overflow";
end;

-- Commit the slot at COMMIT_STAGE and forward to younger slots
procedure commit(var s: slot_rec);
var data: way_rec;
var rolled: count_t;
var expected: count_t;
var writes: boolean;
begin
  writes := false;
  if s.scrub then
    if stale(s.epoch, s.view) then
      data.valid := false;
      undefine data.key;
      undefine data.epoch;
      undefine data.count;
      writes := true;
    endif;
  elsif !s.full then
    rolled := 0;
    if holds_key(s.view, s.key) then
      if s.view.epoch = s.epoch then
        assert !isundefined(s.view.count) "forwarded count missing";
        rolled := s.view.count;
      endif;
    endif;

    -- No update lost or duplicated
    expected := 1;
    if gold_seen[s.key] then
      if gold_epoch[s.key] = s.epoch then
        expected := inc(gold_count[s.key]);
      endif;
    endif;
    assert inc(rolled) = expected "count differs from the sum of admitted costs";
    gold_seen[s.key] := true;
    gold_epoch[s.key] := s.epoch;
    gold_count[s.key] := expected;

    data.valid := true;
    data.key := s.key;
    data.epoch := s.epoch;
    data.count := expected;
    writes := true;
  endif;

  if writes then
    pool_write(s.bank, s.way, data);
    for st: stage_t do
      if st >= READ_LAT & st < COMMIT_STAGE then
        alias y: pipe[st] do
          if y.valid then
            if y.looked & y.bank = s.bank & !y.full then
              if y.way = s.way then
                y.view := data;
              endif;
            endif;
          endif;
        endalias;
      endif;
    endfor;
  endif;
end;

-- Write back one pending entry per bank that is not read this cycle
procedure write_back(read_bank_valid: boolean; read_bank: bank_t);
var done: boolean;
begin
  for i: pool_t do
    if pool[i].valid & pool[i].draining then
      if pool[i].drain = 0 then
        clear_pool(pool[i]);
      else
        pool[i].drain := pool[i].drain - 1;
      endif;
    endif;
  endfor;
  for b: bank_t do
    done := false;
    if !(read_bank_valid & read_bank = b) then
      for i: pool_t do
        if !done & pool[i].valid & !pool[i].draining & pool[i].bank = b then
          sram[b][pool[i].way] := pool[i].data;
          pool[i].draining := true;
          pool[i].drain := READ_LAT;
          done := true;
        endif;
      endfor;
    endif;
  endfor;
end;

-- One clock cycle with an optional new slot
procedure cycle(issue: boolean; scrub: boolean; k: key_t; b: bank_t; w: way_t);
var fresh: slot_rec;
var go: boolean;
var read_bank: bank_t;
begin
  -- Read return, then commit
  if pipe[READ_LAT].valid then
    look(pipe[READ_LAT]);
  endif;
  if pipe[COMMIT_STAGE].valid then
    commit(pipe[COMMIT_STAGE]);
  endif;

  -- Hold when the pool could not take every slot in flight
  go := issue & pool_used() + in_flight() - (pipe[COMMIT_STAGE].valid ? 1 : 0) + 1 <= POOL;
  if issue & !go then
    if held < HOLD_LIMIT then
      held := held + 1;
    endif;
  else
    held := 0;
  endif;

  clear_slot(fresh);
  if go then
    fresh.valid := true;
    fresh.scrub := scrub;
    fresh.epoch := epoch;
    fresh.looked := false;
    fresh.full := false;
    if scrub then
      fresh.bank := b;
      fresh.way := w;
      undefine fresh.key;
    else
      fresh.key := k;
      fresh.bank := bank_of(k);
      undefine fresh.way;
    endif;
    fresh.snapshot := sram[fresh.bank];
    undefine fresh.view;
  endif;

  read_bank := 0;
  if go then
    read_bank := fresh.bank;
  endif;
  write_back(go, read_bank);

  for st: stage_t do
    if COMMIT_STAGE - st >= 1 then
      pipe[COMMIT_STAGE - st] := pipe[COMMIT_STAGE - st - 1];
    endif;
  endfor;
  pipe[0] := fresh;
end;

ruleset k: key_t do
  rule "request"
    true
  ==>
  begin
    cycle(true, false, k, 0, 0);
  end;
end;

-- Scrub the shared row only, because the other row has one key
ruleset w: way_t do
  rule "scrub"
    true
  ==>
  begin
    cycle(true, true, 0, 0, w);
  end;
end;

rule "idle"
  true
==>
begin
  cycle(false, false, 0, 0, 0);
end;

rule "window advances"
  epoch < MAX_EPOCH
==>
begin
  epoch := epoch + 1;
end;

startstate
begin
  for b: bank_t do
    for w: way_t do
      sram[b][w].valid := false;
      undefine sram[b][w].key;
      undefine sram[b][w].epoch;
      undefine sram[b][w].count;
    endfor;
  endfor;
  for s: stage_t do
    clear_slot(pipe[s]);
  endfor;
  for i: pool_t do
    clear_pool(pool[i]);
  endfor;
  for k: key_t do
    gold_seen[k] := false;
    undefine gold_count[k];
    undefine gold_epoch[k];
  endfor;
  epoch := 0;
  held := 0;
end;

-- One owner per key in every row
invariant "one way per key"
  forall b: bank_t do
    forall k: key_t do
      forall v: way_t do
        forall u: way_t do
          u >= v | !(owns(b, u, k) & owns(b, v, k))
        endforall
      endforall
    endforall
  endforall;

invariant "one pool entry per way"
  forall i: pool_t do
    forall j: pool_t do
      i = j | !(pool[i].valid & pool[j].valid & pool[i].bank = pool[j].bank & pool[i].way = pool[j].way)
    endforall
  endforall;

invariant "holds end"
  held < HOLD_LIMIT;
