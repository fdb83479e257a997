-- Message model of the tracker protocol: lookups, merges, write hazards,
-- fetch and landing, the waiter walk, delivery, abort and invalidate.
-- Two rows, two queues (lane 0 and the update slot in queue 0, lane 1 in
-- queue 1), two entries and two chunks, one bucket of one way, two AXI IDs,
-- rows of two beats read independently so a write can fall between them.
-- Lane 0 issues ISSUES lookups and lane 1 LANE1_ISSUES. The budgets of
-- lookups, updates, aborts, row errors and host writes are set per run
-- (run.sh), because all of them together run past five minutes.
-- Left out: timing inside the lookup pipeline (see track_pipe.m), chunk runs
-- longer than one, RELAXED delivery, the cache copy delay and victim choice
-- (one cache line per row), and a second abort, error or host write.

const
  NROW: 2;
  NQUEUE: 2;
  NENTRY: 2;
  NCHUNK: 2;
  NLANE: 2;
  NSLOT: 2;
  NID: 2;
  NBEAT: 2;
  NWAITER: 5;
  UPDATE_WAITER: 4;
  UPDATE_QUEUE: 0;
  MAXVER: 2;
  ABORTS: 1;
  ERRORS: 1;
  HOSTWRITES: 1;
  ISSUES: 2;
  LANE1_ISSUES: 2;
  UPDATES: 2;

type
  row_t: scalarset(NROW);
  queue_t: 0..NQUEUE-1;
  entry_t: 0..NENTRY-1;
  chunk_t: 0..NCHUNK-1;
  lane_t: 0..NLANE-1;
  slot_t: 0..NSLOT-1;
  id_t: 0..NID-1;
  beat_t: 0..NBEAT-1;
  waiter_t: 0..NWAITER-1;
  listpos_t: 0..NWAITER;
  count_t: 0..NWAITER;
  ver_t: 0..MAXVER;

  estate_t: enum { E_FREE, E_WAIT, E_FETCH, E_LANDED, E_ERROR };
  sstate_t: enum { S_EMPTY, S_OPEN, S_READY, S_ERROR };
  lstate_t: enum { L_ACTIVE, L_DRAIN };
  ustate_t: enum { U_IDLE, U_READ, U_HAVE, U_WROTE, U_CANCEL };
  source_t: enum { SRC_NONE, SRC_QUEUED, SRC_MEMORY, SRC_CACHE };

  entry_r: record
    st: estate_t;
    key: row_t;
    hashed: boolean;
    open: boolean;
    nomerge: boolean;
    nofill: boolean;
    orphan: boolean;
    fill: boolean;
    qmask: array [queue_t] of boolean;
    list: array [waiter_t] of waiter_t;
    len: count_t;
    walk: count_t;
    pending: count_t;
    chunk: chunk_t;
    source: source_t;
    id: id_t;
    beat_back: array [beat_t] of boolean;
    failed: boolean;
    cache_ver: ver_t;
  end;

  chunk_r: record
    owner: entry_t;
    row: row_t;
    ver: array [beat_t] of ver_t;
    written: array [beat_t] of boolean;
  end;

  slot_r: record
    st: sstate_t;
    row: row_t;
    reqver: ver_t;
    awaits: boolean;
    entry: entry_t;
  end;

  lane_r: record
    st: lstate_t;
    issue: slot_t;
    oldest: slot_t;
    slots: array [slot_t] of slot_r;
    linked: count_t;
  end;

  update_r: record
    st: ustate_t;
    row: row_t;
    reqver: ver_t;
    entry: entry_t;
  end;

var
  entries: array [entry_t] of entry_r;
  chunks: array [chunk_t] of chunk_r;
  way: entry_t;
  lanes: array [lane_t] of lane_r;
  upd: update_r;
  hz_held: boolean;
  hz_row: row_t;
  watermark: array [entry_t] of boolean;
  mem_ver: array [row_t] of ver_t;
  cache_valid: array [row_t] of boolean;
  cache_ver: array [row_t] of ver_t;
  cache_pending: array [row_t] of boolean;
  cache_filler: array [row_t] of entry_t;
  fifo: array [entry_t] of entry_t;
  fifo_len: 0..NENTRY;
  id_busy: array [id_t] of boolean;
  aborts_left: 0..ABORTS;
  errors_left: 0..ERRORS;
  host_left: 0..HOSTWRITES;
  issues_left: array [lane_t] of 0..ISSUES;
  updates_left: 0..UPDATES;

-- functions

function waiter_queue(w: waiter_t): queue_t;
begin
  if w = UPDATE_WAITER then
    return UPDATE_QUEUE;
  end;
  return w / NSLOT;
end;

function free_entry_exists(): boolean;
begin
  return exists e: entry_t do entries[e].st = E_FREE end;
end;

function free_chunk_exists(): boolean;
begin
  return exists c: chunk_t do isundefined(chunks[c].owner) end;
end;

function mergeable(e: entry_t; r: row_t; want: estate_t): boolean;
begin
  return !isundefined(way) & way = e & entries[e].st = want
         & entries[e].key = r & entries[e].open & !entries[e].nomerge;
end;

function can_look_up(r: row_t; want: estate_t): boolean;
begin
  return (exists e: entry_t do mergeable(e, r, want) end)
         | (free_entry_exists() & free_chunk_exists());
end;

function gather_want(r: row_t): estate_t;
begin
  if hz_held & hz_row = r then
    return E_WAIT;
  end;
  return E_FETCH;
end;

procedure fifo_push(e: entry_t);
begin
  if fifo_len = NENTRY then
    error "fetch FIFO overflow";
  end;
  fifo[fifo_len] := e;
  fifo_len := fifo_len + 1;
  entries[e].source := SRC_QUEUED;
end;

procedure fifo_pop();
begin
  for i: entry_t do
    if i < fifo_len - 1 then
      fifo[i] := fifo[i + 1];
    end;
  end;
  fifo_len := fifo_len - 1;
  undefine fifo[fifo_len];
end;

procedure link(e: entry_t; w: waiter_t);
begin
  if entries[e].len = NWAITER then
    error "waiter list overflow";
  end;
  for f: entry_t do
    if entries[f].st != E_FREE then
      for i: waiter_t do
        if i >= entries[f].walk & i < entries[f].len then
          if entries[f].list[i] = w then
            error "waiter linked twice";
          end;
        end;
      end;
    end;
  end;
  entries[e].list[entries[e].len] := w;
  entries[e].len := entries[e].len + 1;
  entries[e].pending := entries[e].pending + 1;
  entries[e].qmask[waiter_queue(w)] := true;
end;

-- Allocate the lowest free entry and chunk, and put the entry in the way
-- when the way is empty.
function allocate(r: row_t; st: estate_t): entry_t;
var e: entry_t; c: chunk_t; found: boolean;
begin
  found := false;
  for i: entry_t do
    if !found & entries[i].st = E_FREE then
      e := i;
      found := true;
    end;
  end;
  found := false;
  for i: chunk_t do
    if !found & isundefined(chunks[i].owner) then
      c := i;
      found := true;
    end;
  end;
  entries[e].st := st;
  entries[e].key := r;
  entries[e].open := true;
  entries[e].nomerge := false;
  entries[e].nofill := false;
  entries[e].orphan := false;
  entries[e].fill := false;
  for q: queue_t do
    entries[e].qmask[q] := false;
  end;
  entries[e].len := 0;
  entries[e].walk := 0;
  entries[e].pending := 0;
  entries[e].chunk := c;
  entries[e].source := SRC_NONE;
  entries[e].failed := false;
  for b: beat_t do
    entries[e].beat_back[b] := false;
  end;
  chunks[c].owner := e;
  chunks[c].row := r;
  for b: beat_t do
    chunks[c].written[b] := false;
  end;
  if isundefined(way) then
    way := e;
    entries[e].hashed := true;
  else
    entries[e].hashed := false;
  end;
  return e;
end;

-- Start the data source of a new FETCHING entry: a cache hit copies the
-- line, a miss reserves the line for a fill, anything else is fetched.
procedure start_source(e: entry_t);
var r: row_t;
begin
  r := entries[e].key;
  if entries[e].hashed & cache_valid[r] then
    entries[e].source := SRC_CACHE;
    entries[e].cache_ver := cache_ver[r];
  else
    if entries[e].hashed & !cache_pending[r] & !cache_valid[r] then
      cache_pending[r] := true;
      cache_filler[r] := e;
      entries[e].fill := true;
    end;
    fifo_push(e);
  end;
end;

procedure free_entry(e: entry_t);
var c: chunk_t;
begin
  c := entries[e].chunk;
  undefine chunks[c];
  if !isundefined(way) then
    if way = e then
      undefine way;
    end;
  end;
  for r: row_t do
    if cache_pending[r] & cache_filler[r] = e then
      error "freed entry still reserves a cache line";
    end;
  end;
  undefine entries[e];
  entries[e].st := E_FREE;
  watermark[e] := false;
end;

procedure mark_key(r: row_t);
begin
  for e: entry_t do
    if entries[e].st != E_FREE then
      if entries[e].key = r then
        entries[e].nomerge := true;
        entries[e].nofill := true;
        if entries[e].fill then
          if cache_pending[r] & cache_filler[r] = e then
            cache_pending[r] := false;
            undefine cache_filler[r];
          end;
          entries[e].fill := false;
        end;
      end;
    end;
  end;
end;

procedure land(e: entry_t);
var r: row_t; c: chunk_t; v: ver_t;
begin
  r := entries[e].key;
  c := entries[e].chunk;
  entries[e].open := false;
  watermark[e] := false;
  if entries[e].failed then
    entries[e].st := E_ERROR;
  else
    entries[e].st := E_LANDED;
    if !entries[e].orphan then
      if chunks[c].ver[0] != chunks[c].ver[1] then
        error "torn row landed";
      end;
      v := chunks[c].ver[0];
      if entries[e].fill & !entries[e].nofill then
        if !(cache_pending[r] & cache_filler[r] = e) then
          error "fill without a reserved line";
        end;
        cache_valid[r] := true;
        cache_ver[r] := v;
      end;
    end;
  end;
  if entries[e].fill then
    if cache_pending[r] & cache_filler[r] = e then
      cache_pending[r] := false;
      undefine cache_filler[r];
    end;
    entries[e].fill := false;
  end;
end;

-- A lookup made while the hazard was held must see the write, if the
-- update makes it.
procedure release_hazard();
var r: row_t;
begin
  r := hz_row;
  for l: lane_t do
    for p: slot_t do
      if lanes[l].slots[p].st != S_EMPTY then
        if lanes[l].slots[p].row = r & lanes[l].slots[p].awaits then
          lanes[l].slots[p].reqver := mem_ver[r];
          lanes[l].slots[p].awaits := false;
        end;
      end;
    end;
  end;
  for e: entry_t do
    if entries[e].st = E_WAIT & !entries[e].orphan then
      if entries[e].key != r then
        error "WAIT_WRITE entry of a row without a hazard";
      end;
      entries[e].st := E_FETCH;
      fifo_push(e);
    end;
  end;
  hz_held := false;
  undefine hz_row;
end;

function hazard_on(r: row_t): boolean;
begin
  return hz_held & hz_row = r;
end;

function slot_waiter(l: lane_t; p: slot_t): waiter_t;
begin
  return l * NSLOT + p;
end;

procedure report(e: entry_t);
begin
  if entries[e].pending = 0 then
    error "report for an entry with no pending waiter";
  end;
  entries[e].pending := entries[e].pending - 1;
end;

procedure lane_drop(l: lane_t; p: slot_t);
begin
  undefine lanes[l].slots[p];
  lanes[l].slots[p].st := S_EMPTY;
  lanes[l].linked := lanes[l].linked - 1;
end;

procedure start_drain(l: lane_t);
begin
  lanes[l].st := L_DRAIN;
end;

procedure cancel_update();
begin
  upd.st := U_CANCEL;
  if hz_held then
    release_hazard();
  end;
end;

function update_waiter_linked(): boolean;
begin
  return exists e: entry_t do
    entries[e].st != E_FREE
    & exists i: waiter_t do
        i >= entries[e].walk & i < entries[e].len
        & entries[e].list[i] = UPDATE_WAITER
      end
  end;
end;

function quiescent(): boolean;
begin
  return forall e: entry_t do entries[e].st = E_FREE end
         & !hz_held & upd.st = U_IDLE & fifo_len = 0
         & forall l: lane_t do lanes[l].linked = 0 end;
end;

-- Settle the pools after every step. An entry is freed once its data has
-- landed or failed (a WAIT_WRITE orphan at once), its walk is done and every
-- waiter has reported. A drained lane is framed again, and a cancelled
-- update slot idles once its waiter is gone.
procedure settle();
begin
  for e: entry_t do
    if (entries[e].st = E_LANDED | entries[e].st = E_ERROR
        | (entries[e].st = E_WAIT & entries[e].orphan))
       & entries[e].walk = entries[e].len & entries[e].pending = 0 then
      free_entry(e);
    end;
  end;
  for l: lane_t do
    if lanes[l].st = L_DRAIN & lanes[l].linked = 0 then
      lanes[l].st := L_ACTIVE;
      lanes[l].issue := 0;
      lanes[l].oldest := 0;
    end;
  end;
  if upd.st = U_CANCEL & !update_waiter_linked() then
    undefine upd;
    upd.st := U_IDLE;
  end;
end;

startstate
begin
  for e: entry_t do
    undefine entries[e];
    entries[e].st := E_FREE;
    watermark[e] := false;
    undefine fifo[e];
  end;
  for c: chunk_t do
    undefine chunks[c];
  end;
  undefine way;
  for l: lane_t do
    undefine lanes[l];
    lanes[l].st := L_ACTIVE;
    lanes[l].issue := 0;
    lanes[l].oldest := 0;
    lanes[l].linked := 0;
    for p: slot_t do
      lanes[l].slots[p].st := S_EMPTY;
    end;
  end;
  undefine upd;
  upd.st := U_IDLE;
  hz_held := false;
  undefine hz_row;
  for r: row_t do
    mem_ver[r] := 0;
    cache_valid[r] := false;
    undefine cache_ver[r];
    cache_pending[r] := false;
    undefine cache_filler[r];
  end;
  fifo_len := 0;
  for i: id_t do
    id_busy[i] := false;
  end;
  aborts_left := ABORTS;
  errors_left := ERRORS;
  host_left := HOSTWRITES;
  for l: lane_t do
    issues_left[l] := ISSUES;
  end;
  issues_left[1] := LANE1_ISSUES;
  updates_left := UPDATES;
end;

-- Gather lookup: merge into an open entry of the row, or allocate one.
-- A row with a write hazard merges into or allocates a WAIT_WRITE entry.
ruleset l: lane_t; r: row_t do
  rule "gather lookup"
    lanes[l].st = L_ACTIVE & lanes[l].slots[lanes[l].issue].st = S_EMPTY
    & issues_left[l] > 0 & can_look_up(r, gather_want(r))
  ==>
  var e: entry_t; p: slot_t; w: waiter_t; want: estate_t; merged: boolean;
  begin
    p := lanes[l].issue;
    w := slot_waiter(l, p);
    want := gather_want(r);
    merged := false;
    for i: entry_t do
      if !merged & mergeable(i, r, want) then
        e := i;
        merged := true;
      end;
    end;
    if !merged then
      e := allocate(r, want);
      if want = E_FETCH then
        start_source(e);
      end;
    end;
    link(e, w);
    lanes[l].slots[p].st := S_OPEN;
    lanes[l].slots[p].row := r;
    lanes[l].slots[p].entry := e;
    lanes[l].slots[p].reqver := mem_ver[r];
    lanes[l].slots[p].awaits := hazard_on(r);
    lanes[l].linked := lanes[l].linked + 1;
    lanes[l].issue := (p + 1) % NSLOT;
    issues_left[l] := issues_left[l] - 1;
    settle();
  end;
end;

-- Update lookup: take the hazard and look up the row in one operation.
-- It never merges into a WAIT_WRITE entry and stalls before the hazard is
-- visible when it has no entry or chunk.
ruleset r: row_t do
  rule "update take and lookup"
    upd.st = U_IDLE & !hz_held & mem_ver[r] < MAXVER & updates_left > 0
    & can_look_up(r, E_FETCH)
  ==>
  var e: entry_t; merged: boolean;
  begin
    merged := false;
    for i: entry_t do
      if !merged & mergeable(i, r, E_FETCH) then
        e := i;
        merged := true;
      end;
    end;
    if !merged then
      e := allocate(r, E_FETCH);
      fifo_push(e);
    end;
    link(e, UPDATE_WAITER);
    hz_held := true;
    hz_row := r;
    mark_key(r);
    for i: entry_t do
      watermark[i] := entries[i].st = E_FETCH & entries[i].key = r;
    end;
    upd.st := U_READ;
    updates_left := updates_left - 1;
    upd.row := r;
    upd.reqver := mem_ver[r];
    upd.entry := e;
    settle();
  end;
end;

-- Fetch: the head of the request FIFO takes an ID, or is dropped and
-- reported landed when it belongs to an orphan.
rule "fetch issue"
  fifo_len > 0 & exists i: id_t do !id_busy[i] end
==>
var e: entry_t; found: boolean;
begin
  e := fifo[0];
  fifo_pop();
  found := false;
  for i: id_t do
    if !found & !id_busy[i] then
      id_busy[i] := true;
      entries[e].id := i;
      found := true;
    end;
  end;
  entries[e].source := SRC_MEMORY;
  settle();
end;

rule "fetch drops orphan"
  fifo_len > 0 & entries[fifo[0]].orphan
==>
var e: entry_t;
begin
  e := fifo[0];
  fifo_pop();
  entries[e].source := SRC_NONE;
  land(e);
  settle();
end;

-- Memory: each beat is read and lands on its own, in any order.
ruleset e: entry_t; b: beat_t; bad: boolean do
  rule "beat lands"
    entries[e].st = E_FETCH & entries[e].source = SRC_MEMORY
    & !entries[e].beat_back[b] & (!bad | errors_left > 0)
  ==>
  var c: chunk_t;
  begin
    c := entries[e].chunk;
    if chunks[c].owner != e then
      error "beat lands in a chunk the entry does not own";
    end;
    entries[e].beat_back[b] := true;
    if bad then
      errors_left := errors_left - 1;
      entries[e].failed := true;
    elsif !entries[e].orphan then
      chunks[c].ver[b] := mem_ver[entries[e].key];
      chunks[c].written[b] := true;
    end;
    if forall i: beat_t do entries[e].beat_back[i] end then
      id_busy[entries[e].id] := false;
      undefine entries[e].id;
      land(e);
    end;
    settle();
  end;
end;

ruleset e: entry_t do
  rule "cache copy lands"
    entries[e].st = E_FETCH & entries[e].source = SRC_CACHE
  ==>
  var c: chunk_t;
  begin
    c := entries[e].chunk;
    if !entries[e].orphan then
      for b: beat_t do
        chunks[c].ver[b] := entries[e].cache_ver;
        chunks[c].written[b] := true;
      end;
    end;
    undefine entries[e].cache_ver;
    land(e);
    settle();
  end;
end;

-- Waiter walk, one waiter per step. WAIT_WRITE orphans are walked at once.
ruleset e: entry_t do
  rule "walk"
    (entries[e].st = E_LANDED | entries[e].st = E_ERROR
     | (entries[e].st = E_WAIT & entries[e].orphan))
    & entries[e].walk < entries[e].len
  ==>
  var w: waiter_t; l: lane_t; p: slot_t; ok: boolean;
  begin
    w := entries[e].list[entries[e].walk];
    undefine entries[e].list[entries[e].walk];
    entries[e].walk := entries[e].walk + 1;
    ok := entries[e].st = E_LANDED;
    if w = UPDATE_WAITER then
      if upd.st = U_CANCEL then
        report(e);
      elsif upd.st = U_READ & upd.entry = e then
        if entries[e].orphan then
          error "orphan data goes to a live update";
        end;
        if ok then
          upd.st := U_HAVE;
        else
          report(e);
          cancel_update();
        end;
      else
        error "walk reaches an update slot that does not expect it";
      end;
    else
      l := w / NSLOT;
      p := w % NSLOT;
      if lanes[l].slots[p].st != S_OPEN | lanes[l].slots[p].entry != e then
        error "walk reaches a window slot that does not expect it";
      end;
      if lanes[l].st = L_DRAIN then
        report(e);
        lane_drop(l, p);
      else
        if entries[e].orphan then
          error "orphan data goes to a live lane";
        end;
        if ok then
          lanes[l].slots[p].st := S_READY;
        else
          lanes[l].slots[p].st := S_ERROR;
        end;
      end;
    end;
    settle();
  end;
end;


-- STRICT delivery: the oldest slot of a lane, once ready.
ruleset l: lane_t do
  rule "deliver"
    lanes[l].st = L_ACTIVE
    & (lanes[l].slots[lanes[l].oldest].st = S_READY
       | lanes[l].slots[lanes[l].oldest].st = S_ERROR)
  ==>
  var p: slot_t; e: entry_t; c: chunk_t;
  begin
    p := lanes[l].oldest;
    e := lanes[l].slots[p].entry;
    if lanes[l].slots[p].st = S_READY then
      if entries[e].st != E_LANDED then
        error "delivery from an entry that has not landed";
      end;
      c := entries[e].chunk;
      if chunks[c].owner != e | chunks[c].row != lanes[l].slots[p].row then
        error "delivery of the wrong row";
      end;
      for b: beat_t do
        if !chunks[c].written[b] then
          error "delivery of an unwritten beat";
        end;
        if chunks[c].ver[b] != chunks[c].ver[0] then
          error "torn row delivered";
        end;
        if chunks[c].ver[b] < lanes[l].slots[p].reqver then
          error "stale row delivered";
        end;
      end;
      report(e);
      lane_drop(l, p);
      lanes[l].oldest := (p + 1) % NSLOT;
    else
      report(e);
      lane_drop(l, p);
      lanes[l].oldest := (p + 1) % NSLOT;
      start_drain(l);
    end;
    settle();
  end;
end;

-- A draining lane drops its ready and errored slots one at a time.
ruleset l: lane_t; p: slot_t do
  rule "drain drop"
    lanes[l].st = L_DRAIN
    & (lanes[l].slots[p].st = S_READY | lanes[l].slots[p].st = S_ERROR)
  ==>
  begin
    report(lanes[l].slots[p].entry);
    lane_drop(l, p);
    settle();
  end;
end;


-- Update: consume the row, then write once every entry of the row that was
-- in flight at the take has landed, invalidate the cache line and release.
rule "update consumes row"
  upd.st = U_HAVE
  & forall b: beat_t do chunks[entries[upd.entry].chunk].written[b] end
==>
var c: chunk_t;
begin
  c := entries[upd.entry].chunk;
  if chunks[c].owner != upd.entry | chunks[c].row != upd.row then
    error "update reads the wrong row";
  end;
  for b: beat_t do
    if chunks[c].ver[b] != upd.reqver then
      error "update reads a stale or torn row";
    end;
  end;
  report(upd.entry);
  upd.st := U_WROTE;
  settle();
end;

rule "update writes and releases"
  upd.st = U_WROTE & forall e: entry_t do !watermark[e] end
==>
begin
  mem_ver[upd.row] := mem_ver[upd.row] + 1;
  cache_valid[upd.row] := false;
  undefine cache_ver[upd.row];
  release_hazard();
  undefine upd;
  upd.st := U_IDLE;
  settle();
end;


-- Abort: drain the queue's lanes, cancel an update that has not written,
-- orphan the unlanded entries that only the queue waits on, and walk its
-- WAIT_WRITE entries at once.
ruleset q: queue_t do
  rule "abort"
    aborts_left > 0
  ==>
  begin
    aborts_left := aborts_left - 1;
    for l: lane_t do
      if l = q & lanes[l].st = L_ACTIVE then
        start_drain(l);
      end;
    end;
    if q = UPDATE_QUEUE & (upd.st = U_READ | upd.st = U_HAVE) then
      if upd.st = U_HAVE then
        report(upd.entry);
      end;
      cancel_update();
    end;
    for e: entry_t do
      if (entries[e].st = E_FETCH | entries[e].st = E_WAIT)
         & forall i: queue_t do entries[e].qmask[i] = (i = q) end then
        entries[e].orphan := true;
        entries[e].nomerge := true;
        entries[e].nofill := true;
      end;
    end;
    settle();
  end;
end;

-- Host write of a row with no read of it in flight, then invalidate.
ruleset r: row_t do
  rule "host write and invalidate"
    host_left > 0 & !hazard_on(r) & mem_ver[r] < MAXVER
    & !(exists e: entry_t do
          entries[e].st = E_FETCH & entries[e].key = r
          & entries[e].source = SRC_MEMORY
        end)
  ==>
  begin
    host_left := host_left - 1;
    mem_ver[r] := mem_ver[r] + 1;
    mark_key(r);
    cache_valid[r] := false;
    undefine cache_ver[r];
    cache_pending[r] := false;
    undefine cache_filler[r];
    settle();
  end;
end;

-- Ownership and accounting

invariant "chunk owned by exactly its entry"
  forall c: chunk_t do
    isundefined(chunks[c].owner)
    | (entries[chunks[c].owner].st != E_FREE
       & entries[chunks[c].owner].chunk = c)
  end
  & forall e: entry_t do
      entries[e].st = E_FREE | chunks[entries[e].chunk].owner = e
    end;

invariant "way holds a hashed live entry"
  (isundefined(way) | (entries[way].st != E_FREE & entries[way].hashed))
  & forall e: entry_t do
      entries[e].st = E_FREE | !entries[e].hashed
      | (!isundefined(way) & way = e)
    end;

invariant "ID held by one reading entry"
  forall i: id_t do
    id_busy[i] = exists e: entry_t do
      entries[e].st = E_FETCH & entries[e].source = SRC_MEMORY
      & entries[e].id = i
    end
  end;

invariant "lane count matches its slots"
  forall l: lane_t do
    lanes[l].linked
    = (lanes[l].slots[0].st != S_EMPTY ? 1 : 0)
      + (lanes[l].slots[1].st != S_EMPTY ? 1 : 0)
  end;

invariant "pending count matches unreported waiters"
  forall e: entry_t do
    entries[e].st = E_FREE
    | entries[e].pending
      = (entries[e].len - entries[e].walk)
        + ((lanes[0].slots[0].st = S_READY | lanes[0].slots[0].st = S_ERROR)
           & lanes[0].slots[0].entry = e ? 1 : 0)
        + ((lanes[0].slots[1].st = S_READY | lanes[0].slots[1].st = S_ERROR)
           & lanes[0].slots[1].entry = e ? 1 : 0)
        + ((lanes[1].slots[0].st = S_READY | lanes[1].slots[0].st = S_ERROR)
           & lanes[1].slots[0].entry = e ? 1 : 0)
        + ((lanes[1].slots[1].st = S_READY | lanes[1].slots[1].st = S_ERROR)
           & lanes[1].slots[1].entry = e ? 1 : 0)
        + (upd.st = U_HAVE & upd.entry = e ? 1 : 0)
  end;

invariant "landed entry closed"
  forall e: entry_t do
    !(entries[e].st = E_LANDED | entries[e].st = E_ERROR) | !entries[e].open
  end;

invariant "hazard row has no fill in flight"
  !hz_held | !cache_pending[hz_row];

invariant "cache line matches memory outside a hazard"
  forall r: row_t do
    !cache_valid[r] | cache_ver[r] = mem_ver[r]
  end;

-- Everything drains back to the pools from every reachable state.
liveness "quiescent"
  quiescent();

-- Every budget spent and everything back in its pool: the end of a run.
rule "run complete"
  quiescent() & issues_left[0] = 0 & issues_left[1] = 0
==>
begin
end;
