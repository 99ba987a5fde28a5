-- Register decoder, message level

const
  DEPTH: 2;
  NUM_CHILDREN: 2;
  MAX_OUTSTANDING: 3;
  MAX_RESETS: 1;

type
  -- tags count from the oldest access outstanding in each direction
  tag_t: 0..MAX_OUTSTANDING-1;
  child_t: scalarset(NUM_CHILDREN);
  slot_t: 0..DEPTH-1;
  ptr_t: 0..2*DEPTH-1;
  fill_t: 0..DEPTH;
  outstanding_t: 0..MAX_OUTSTANDING;
  resets_t: 0..MAX_RESETS;
  resp_t: enum { OKAY, DECERR };

  dest_t: record
    unmapped: boolean;
    child: child_t;
  end;

  request_t: record
    valid: boolean;
    tag: tag_t;
    dest: dest_t;
  end;

  entry_t: record
    tag: tag_t;
    dest: dest_t;
  end;

  queue_t: record
    entries: array [slot_t] of entry_t;
    tail: ptr_t;
    issue: ptr_t;
    head: ptr_t;
  end;

  child_state_t: enum {
    CHILD_IDLE, CHILD_HAVE_AW, CHILD_HAVE_W, CHILD_WRITE, CHILD_READ, CHILD_B, CHILD_R
  };

  -- One access at a time, like the window bridge
  child_rec: record
    state: child_state_t;
    tag: tag_t;
  end;

  manager_rec: record
    aw_out: outstanding_t;
    w_out: outstanding_t;
    write_dest: array [tag_t] of dest_t;
    ar_out: outstanding_t;
    read_dest: array [tag_t] of dest_t;
  end;

var
  manager: manager_rec;
  up_aw: request_t;
  up_w: request_t;
  up_ar: request_t;
  aw_hold: request_t;
  w_hold: request_t;
  write_queue: queue_t;
  read_queue: queue_t;
  aw_sent: boolean;
  w_sent: boolean;
  children: array [child_t] of child_rec;
  resets_left: resets_t;

-- Queue positions

function next_ptr(p: ptr_t): ptr_t;
begin
  return (p + 1) % (2 * DEPTH);
end;

function fill(q: queue_t): fill_t;
begin
  return (q.tail + 2 * DEPTH - q.head) % (2 * DEPTH);
end;

function waiting(q: queue_t): fill_t;
begin
  return (q.tail + 2 * DEPTH - q.issue) % (2 * DEPTH);
end;

function issued(q: queue_t): fill_t;
begin
  return (q.issue + 2 * DEPTH - q.head) % (2 * DEPTH);
end;

function slot(p: ptr_t): slot_t;
begin
  return p % DEPTH;
end;

function is_child(d: dest_t; c: child_t): boolean;
begin
  return !d.unmapped & d.child = c;
end;

function is_write_state(s: child_state_t): boolean;
begin
  return s = CHILD_HAVE_AW | s = CHILD_HAVE_W | s = CHILD_WRITE | s = CHILD_B;
end;

function is_read_state(s: child_state_t): boolean;
begin
  return s = CHILD_READ | s = CHILD_R;
end;

procedure clear_request(var r: request_t);
begin
  undefine r;
  r.valid := false;
end;

procedure clear_queue(var q: queue_t);
begin
  undefine q.entries;
  q.tail := 0;
  q.issue := 0;
  q.head := 0;
end;

procedure clear_child(var c: child_rec);
begin
  undefine c;
  c.state := CHILD_IDLE;
end;

procedure push(var q: queue_t; t: tag_t; d: dest_t);
begin
  q.entries[slot(q.tail)].tag := t;
  q.entries[slot(q.tail)].dest := d;
  q.tail := next_ptr(q.tail);
end;

procedure pop(var q: queue_t);
begin
  undefine q.entries[slot(q.head)];
  q.head := next_ptr(q.head);
end;

-- Renumber tags once the oldest access has completed

procedure shift_request(var r: request_t);
begin
  if r.valid then
    r.tag := r.tag - 1;
  end;
end;

procedure shift_queue(var q: queue_t);
var p: ptr_t;
begin
  p := q.head;
  while p != q.tail do
    q.entries[slot(p)].tag := q.entries[slot(p)].tag - 1;
    p := next_ptr(p);
  end;
end;

procedure shift_writes();
begin
  shift_request(up_aw);
  shift_request(up_w);
  shift_request(aw_hold);
  shift_request(w_hold);
  shift_queue(write_queue);
  for c: child_t do
    if is_write_state(children[c].state) then
      children[c].tag := children[c].tag - 1;
    end;
  end;
  for t: tag_t do
    if t + 1 < manager.aw_out then
      manager.write_dest[t] := manager.write_dest[t + 1];
    else
      undefine manager.write_dest[t];
    end;
  end;
end;

procedure shift_reads();
begin
  shift_request(up_ar);
  shift_queue(read_queue);
  for c: child_t do
    if is_read_state(children[c].state) then
      children[c].tag := children[c].tag - 1;
    end;
  end;
  for t: tag_t do
    if t + 1 < manager.ar_out then
      manager.read_dest[t] := manager.read_dest[t + 1];
    else
      undefine manager.read_dest[t];
    end;
  end;
end;

-- Check one upstream response against the manager's order

procedure take_b(t: tag_t; r: resp_t);
begin
  if manager.aw_out = 0 | manager.w_out = 0 then
    error "B response with no write outstanding";
  end;
  if t != 0 then
    error "B response out of order";
  end;
  if (r = DECERR) != (manager.write_dest[0].unmapped) then
    error "B response code does not match the address";
  end;
  shift_writes();
  manager.aw_out := manager.aw_out - 1;
  manager.w_out := manager.w_out - 1;
end;

procedure take_r(t: tag_t; r: resp_t);
begin
  if manager.ar_out = 0 then
    error "R response with no read outstanding";
  end;
  if t != 0 then
    error "R response out of order";
  end;
  if (r = DECERR) != (manager.read_dest[0].unmapped) then
    error "R response code does not match the address";
  end;
  shift_reads();
  manager.ar_out := manager.ar_out - 1;
end;

procedure reset_all();
begin
  undefine manager;
  manager.aw_out := 0;
  manager.w_out := 0;
  manager.ar_out := 0;
  clear_request(up_aw);
  clear_request(up_w);
  clear_request(up_ar);
  clear_request(aw_hold);
  clear_request(w_hold);
  clear_queue(write_queue);
  clear_queue(read_queue);
  aw_sent := false;
  w_sent := false;
  for c: child_t do
    clear_child(children[c]);
  end;
end;

startstate "reset"
  reset_all();
  resets_left := MAX_RESETS;
end;

-- Manager sends requests to every child and to an unmapped address

procedure send_aw(unmapped: boolean; c: child_t);
begin
  up_aw.valid := true;
  up_aw.tag := manager.aw_out;
  up_aw.dest.unmapped := unmapped;
  if !unmapped then
    up_aw.dest.child := c;
  end;
  manager.write_dest[manager.aw_out] := up_aw.dest;
  manager.aw_out := manager.aw_out + 1;
end;

procedure send_ar(unmapped: boolean; c: child_t);
begin
  up_ar.valid := true;
  up_ar.tag := manager.ar_out;
  up_ar.dest.unmapped := unmapped;
  if !unmapped then
    up_ar.dest.child := c;
  end;
  manager.read_dest[manager.ar_out] := up_ar.dest;
  manager.ar_out := manager.ar_out + 1;
end;

ruleset c: child_t do
  rule "manager sends AW to a child"
    !up_aw.valid & manager.aw_out < MAX_OUTSTANDING
  ==>
  begin
    send_aw(false, c);
  end;

  rule "manager sends AR to a child"
    !up_ar.valid & manager.ar_out < MAX_OUTSTANDING
  ==>
  begin
    send_ar(false, c);
  end;
end;

-- The child argument is ignored for an unmapped address
rule "manager sends AW to an unmapped address"
  !up_aw.valid & manager.aw_out < MAX_OUTSTANDING
==>
var c: child_t;
begin
  undefine c;
  send_aw(true, c);
end;

rule "manager sends AR to an unmapped address"
  !up_ar.valid & manager.ar_out < MAX_OUTSTANDING
==>
var c: child_t;
begin
  undefine c;
  send_ar(true, c);
end;

rule "manager sends W"
  !up_w.valid & manager.w_out < MAX_OUTSTANDING
==>
begin
  up_w.valid := true;
  up_w.tag := manager.w_out;
  manager.w_out := manager.w_out + 1;
end;

-- Decoder accepts AW and W into holding registers that each reserve a queue entry

rule "decoder accepts AW"
  up_aw.valid & !aw_hold.valid & fill(write_queue) < DEPTH
==>
begin
  aw_hold := up_aw;
  clear_request(up_aw);
end;

rule "decoder accepts W"
  up_w.valid & !w_hold.valid & fill(write_queue) < DEPTH
==>
begin
  w_hold := up_w;
  clear_request(up_w);
end;

rule "decoder pairs AW and W"
  aw_hold.valid & w_hold.valid & fill(write_queue) < DEPTH
==>
begin
  if aw_hold.tag != w_hold.tag then
    error "AW paired with the wrong W";
  end;
  push(write_queue, aw_hold.tag, aw_hold.dest);
  clear_request(aw_hold);
  clear_request(w_hold);
end;

rule "decoder accepts AR"
  up_ar.valid & fill(read_queue) < DEPTH
==>
begin
  push(read_queue, up_ar.tag, up_ar.dest);
  clear_request(up_ar);
end;

-- Issue passes unmapped entries without a child request

rule "decoder passes an unmapped write"
  waiting(write_queue) > 0 & write_queue.entries[slot(write_queue.issue)].dest.unmapped
==>
begin
  write_queue.issue := next_ptr(write_queue.issue);
end;

rule "decoder passes an unmapped read"
  waiting(read_queue) > 0 & read_queue.entries[slot(read_queue.issue)].dest.unmapped
==>
begin
  read_queue.issue := next_ptr(read_queue.issue);
end;

-- Children take the request at the issue position when they are ready

ruleset c: child_t do
  rule "child takes AW"
    waiting(write_queue) > 0 & is_child(write_queue.entries[slot(write_queue.issue)].dest, c) &
    !aw_sent & (children[c].state = CHILD_IDLE | children[c].state = CHILD_HAVE_W)
  ==>
  var e: entry_t;
  begin
    e := write_queue.entries[slot(write_queue.issue)];
    switch children[c].state
    case CHILD_IDLE:
      children[c].state := CHILD_HAVE_AW;
      children[c].tag := e.tag;
    case CHILD_HAVE_W:
      if children[c].tag != e.tag then
        error "child got AW of another write";
      end;
      children[c].state := CHILD_WRITE;
    else
      error "child got AW it did not expect";
    end;
    if w_sent then
      w_sent := false;
      write_queue.issue := next_ptr(write_queue.issue);
    else
      aw_sent := true;
    end;
  end;

  rule "child takes W"
    waiting(write_queue) > 0 & is_child(write_queue.entries[slot(write_queue.issue)].dest, c) &
    !w_sent & (children[c].state = CHILD_IDLE | children[c].state = CHILD_HAVE_AW)
  ==>
  var e: entry_t;
  begin
    e := write_queue.entries[slot(write_queue.issue)];
    switch children[c].state
    case CHILD_IDLE:
      children[c].state := CHILD_HAVE_W;
      children[c].tag := e.tag;
    case CHILD_HAVE_AW:
      if children[c].tag != e.tag then
        error "child got W of another write";
      end;
      children[c].state := CHILD_WRITE;
    else
      error "child got W it did not expect";
    end;
    if aw_sent then
      aw_sent := false;
      write_queue.issue := next_ptr(write_queue.issue);
    else
      w_sent := true;
    end;
  end;

  rule "child takes AR"
    waiting(read_queue) > 0 & is_child(read_queue.entries[slot(read_queue.issue)].dest, c) &
    children[c].state = CHILD_IDLE
  ==>
  var e: entry_t;
  begin
    e := read_queue.entries[slot(read_queue.issue)];
    children[c].state := CHILD_READ;
    children[c].tag := e.tag;
    read_queue.issue := next_ptr(read_queue.issue);
  end;

  rule "child answers write"
    children[c].state = CHILD_WRITE
  ==>
  begin
    children[c].state := CHILD_B;
  end;

  rule "child answers read"
    children[c].state = CHILD_READ
  ==>
  begin
    children[c].state := CHILD_R;
  end;

  -- Only the head child sees READY, and its handshake is the upstream one

  rule "head child B goes upstream"
    issued(write_queue) > 0 & is_child(write_queue.entries[slot(write_queue.head)].dest, c) &
    children[c].state = CHILD_B
  ==>
  var t: tag_t;
  begin
    t := children[c].tag;
    if t != write_queue.entries[slot(write_queue.head)].tag then
      error "head took a B response of another write";
    end;
    clear_child(children[c]);
    pop(write_queue);
    take_b(t, OKAY);
  end;

  rule "head child R goes upstream"
    issued(read_queue) > 0 & is_child(read_queue.entries[slot(read_queue.head)].dest, c) &
    children[c].state = CHILD_R
  ==>
  var t: tag_t;
  begin
    t := children[c].tag;
    if t != read_queue.entries[slot(read_queue.head)].tag then
      error "head took an R response of another read";
    end;
    clear_child(children[c]);
    pop(read_queue);
    take_r(t, OKAY);
  end;
end;

-- Unmapped entries answer DECERR from the head

rule "head DECERR write goes upstream"
  issued(write_queue) > 0 & write_queue.entries[slot(write_queue.head)].dest.unmapped
==>
var t: tag_t;
begin
  t := write_queue.entries[slot(write_queue.head)].tag;
  pop(write_queue);
  take_b(t, DECERR);
end;

rule "head DECERR read goes upstream"
  issued(read_queue) > 0 & read_queue.entries[slot(read_queue.head)].dest.unmapped
==>
var t: tag_t;
begin
  t := read_queue.entries[slot(read_queue.head)].tag;
  pop(read_queue);
  take_r(t, DECERR);
end;

-- Reset flushes the decoder and the children, and the manager abandons its accesses

rule "reset"
  resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  reset_all();
end;

-- Queue invariants

invariant "write queue and holds within depth"
  fill(write_queue) + (aw_hold.valid ? 1 : 0) <= DEPTH &
  fill(write_queue) + (w_hold.valid ? 1 : 0) <= DEPTH;

invariant "read queue within depth"
  fill(read_queue) <= DEPTH;

invariant "issue between head and tail"
  issued(write_queue) + waiting(write_queue) = fill(write_queue) &
  issued(read_queue) + waiting(read_queue) = fill(read_queue);

invariant "sent flags only on a waiting entry"
  (aw_sent | w_sent) -> (waiting(write_queue) > 0 & !(aw_sent & w_sent));

-- Every access can still complete

liveness "every access completes"
  manager.aw_out = 0 & manager.w_out = 0 & manager.ar_out = 0;
