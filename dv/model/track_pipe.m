-- Cycle model of the tracker lookup pipeline. One rule firing is one clock.
-- T0 checks the write hazards, T1 reads the bucket's keys, T2 compares them
-- with the two-deep key write history, reads the entry flops and decides,
-- and T3 repeats the hazard check and writes. One bucket of two ways (entries
-- 0 and 1) plus one entry for unhashed allocation, two rows in that bucket,
-- two landing chunks of one row each, one update slot.
-- Left out: waiter lists (an entry counts its links, and a link after the
-- landing cycle is an error), invalidate and abort marking, the cache, and
-- reads split in beats (a write while an entry's read is open is a torn row).

const
  NROW: 2;
  NWAY: 2;
  NENTRY: 3;
  NCHUNK: 2;
  MAXVER: 2;
  LOOKUPS: 4;
  UPDATES: 2;
  -- Faults that the model must find when switched on
  HISTORY: 2;          -- depth of the key write history compared in T2
  RECHECK: true;       -- repeat the hazard check in T3

type
  row_t: 0..NROW-1;
  way_t: 0..NWAY-1;
  entry_t: 0..NENTRY-1;
  ver_t: 0..MAXVER;
  stage_t: 0..3;
  count_t: 0..LOOKUPS + UPDATES;

  estate_t: enum { E_FREE, E_WAIT, E_FETCH, E_LANDED };
  kind_t: enum { K_GATHER, K_UPDATE };
  decision_t: enum { D_MERGE, D_ALLOC_WAY, D_ALLOC_UNHASHED };
  ustate_t: enum { U_IDLE, U_ISSUED, U_READ, U_WROTE };

  stage_r: record
    valid: boolean;
    kind: kind_t;
    row: row_t;
    hazard: boolean;
    ramkey: array [way_t] of row_t;
    decision: decision_t;
    target: entry_t;
  end;

  write_r: record
    valid: boolean;
    way: way_t;
    row: row_t;
  end;

  entry_r: record
    st: estate_t;
    key: row_t;
    hashed: boolean;
    open: boolean;
    nomerge: boolean;
    links: count_t;
    ver: ver_t;
  end;

var
  stages: array [stage_t] of stage_r;
  keyram: array [way_t] of row_t;
  history: write_r;
  entries: array [entry_t] of entry_r;
  free_chunks: 0..NCHUNK;
  haz_valid: boolean;
  haz_row: row_t;
  haz_release: boolean;
  upd: ustate_t;
  upd_row: row_t;
  upd_entry: entry_t;
  watermark: array [entry_t] of boolean;
  mem_ver: array [row_t] of ver_t;
  lookups_left: 0..LOOKUPS;
  updates_left: 0..UPDATES;

function live(e: entry_t): boolean;
begin
  return entries[e].st != E_FREE;
end;

startstate
begin
  for s: stage_t do
    undefine stages[s];
    stages[s].valid := false;
  end;
  undefine keyram;
  undefine history;
  history.valid := false;
  for e: entry_t do
    undefine entries[e];
    entries[e].st := E_FREE;
    watermark[e] := false;
  end;
  free_chunks := NCHUNK;
  haz_valid := false;
  undefine haz_row;
  haz_release := false;
  upd := U_IDLE;
  undefine upd_row;
  undefine upd_entry;
  for r: row_t do
    mem_ver[r] := 0;
  end;
  lookups_left := LOOKUPS;
  updates_left := UPDATES;
end;

-- One clock. The parameters are the environment's choices for the cycle:
-- a new lookup (kind and row), one entry that lands, one entry that frees.
ruleset issue: 0..2; r: row_t; land: 0..NENTRY; free: 0..NENTRY do
  rule "clock"
    (issue = 0 | (issue = 1 & lookups_left > 0)
     | (issue = 2 & updates_left > 0 & upd = U_IDLE & !haz_valid
        & mem_ver[r] < MAXVER))
    & (land = NENTRY | entries[land].st = E_FETCH)
    & (free = NENTRY | entries[free].st = E_LANDED)
    & !(issue = 0 & r = 1)
  ==>
  var
    commit: boolean;
    s3: stage_r;
    e: entry_t;
    found: boolean;
    hz3: boolean;
    w0: write_r;
    t2: stage_r;
    hit: boolean;
    key: row_t;
    nlive: boolean;
    nopen: boolean;
    nnomerge: boolean;
    stall: boolean;
    release_now: boolean;
  begin
    -- T0 checks the hazards as they stand at the start of the cycle
    if stages[0].valid then
      stages[0].hazard := haz_valid & haz_row = stages[0].row;
    end;

    -- T3: repeat the hazard check and commit, or stall for an entry or chunk
    s3 := stages[3];
    commit := false;
    w0.valid := false;
    undefine w0.way;
    undefine w0.row;
    release_now := !haz_valid & haz_release;
    if s3.valid then
      if RECHECK then
        hz3 := haz_valid & haz_row = s3.row;
      else
        hz3 := s3.hazard;
      end;
      if s3.decision = D_MERGE then
        commit := true;
      elsif free_chunks > 0 then
        if s3.decision = D_ALLOC_WAY then
          commit := true;
        else
          found := false;
          for i: entry_t do
            if !found & i >= NWAY & !live(i) then
              s3.target := i;
              found := true;
            end;
          end;
          commit := found;
        end;
      end;
    end;

    if commit then
      e := s3.target;
      if s3.decision = D_MERGE then
        if !live(e) | entries[e].key != s3.row then
          error "merge into an entry of another row";
        end;
        if entries[e].st = E_LANDED then
          error "waiter linked after its entry landed";
        end;
        if s3.kind = K_GATHER & hz3 & entries[e].st != E_WAIT then
          error "gather behind a write merges into a read that started earlier";
        end;
        if s3.kind = K_UPDATE & entries[e].st != E_FETCH then
          error "update merges into a WAIT_WRITE entry";
        end;
        if entries[e].st = E_FETCH & entries[e].ver < mem_ver[s3.row] then
          error "merge into a stale read";
        end;
      else
        if live(e) then
          error "allocation of a live entry";
        end;
        free_chunks := free_chunks - 1;
        undefine entries[e];
        entries[e].key := s3.row;
        entries[e].hashed := s3.decision = D_ALLOC_WAY;
        entries[e].open := true;
        entries[e].nomerge := false;
        entries[e].links := 0;
        if s3.kind = K_GATHER & hz3 then
          entries[e].st := E_WAIT;
        else
          entries[e].st := E_FETCH;
          entries[e].ver := mem_ver[s3.row];
        end;
        if s3.decision = D_ALLOC_WAY then
          w0.valid := true;
          w0.way := e;
          w0.row := s3.row;
        end;
      end;
      entries[e].links := entries[e].links + 1;
      if s3.kind = K_UPDATE then
        -- take: every entry of the row becomes no-merge, and the update
        -- waits for every earlier read of the row
        for i: entry_t do
          if live(i) then
            if entries[i].key = s3.row then
              entries[i].nomerge := true;
              watermark[i] := entries[i].st = E_FETCH & i != e;
            end;
          end;
        end;
        haz_valid := true;
        haz_row := s3.row;
        upd := U_READ;
        upd_row := s3.row;
        upd_entry := e;
      end;
    end;

    -- T2: compare with the key RAM word and the write history, read the
    -- entry flops, and forward this cycle's commit and landing
    t2 := stages[2];
    if t2.valid then
      key := t2.row;
      hit := false;
      t2.decision := D_ALLOC_UNHASHED;
      undefine t2.target;
      for w: way_t do
        nlive := live(w);
        nopen := nlive & entries[w].open;
        nnomerge := nlive & entries[w].nomerge;
        if commit & s3.target = w & s3.decision != D_MERGE then
          nlive := true;
          nopen := true;
          nnomerge := false;
        end;
        if land = w then
          nopen := false;
        end;
        if nlive then
          -- newest key of the way: this cycle's write, then the history
          if w0.valid & w0.way = w then
            if w0.row = key & nopen & !nnomerge then
              hit := true;
              t2.target := w;
            end;
          elsif HISTORY = 2 & history.valid & history.way = w then
            if history.row = key & nopen & !nnomerge then
              hit := true;
              t2.target := w;
            end;
          elsif !isundefined(t2.ramkey[w]) then
            if t2.ramkey[w] = key & nopen & !nnomerge then
              hit := true;
              t2.target := w;
            end;
          end;
        end;
      end;
      -- no merge behind a take of the same row in the same cycle
      if commit & s3.kind = K_UPDATE & s3.row = key then
        hit := false;
        undefine t2.target;
      end;
      if hit then
        t2.decision := D_MERGE;
      else
        for w: way_t do
          nlive := live(w) | (commit & s3.target = w & s3.decision != D_MERGE);
          if t2.decision = D_ALLOC_UNHASHED & !nlive then
            t2.decision := D_ALLOC_WAY;
            t2.target := w;
          end;
        end;
      end;
    end;

    -- landing, freeing and the wake of WAIT_WRITE entries at a release
    if land != NENTRY then
      if entries[land].ver != mem_ver[entries[land].key] then
        error "torn row: a write fell inside the read";
      end;
      entries[land].st := E_LANDED;
      entries[land].open := false;
      watermark[land] := false;
      if upd = U_READ & upd_entry = land then
        upd := U_WROTE;
      end;
    end;
    if free != NENTRY then
      undefine entries[free];
      entries[free].st := E_FREE;
      free_chunks := free_chunks + 1;
    end;
    if release_now then
      haz_release := false;
      for i: entry_t do
        if entries[i].st = E_WAIT then
          entries[i].st := E_FETCH;
          entries[i].ver := mem_ver[entries[i].key];
        end;
      end;
    end;

    -- the update writes once its row has landed and the watermark is clear,
    -- and lg_reconf drops the hazard a cycle after the release
    if upd = U_WROTE & !haz_release
       & forall i: entry_t do !watermark[i] end then
      mem_ver[upd_row] := mem_ver[upd_row] + 1;
      haz_valid := false;
      undefine haz_row;
      haz_release := true;
      upd := U_IDLE;
      undefine upd_row;
      undefine upd_entry;
    end;

    -- advance the pipeline when T3 commits or is empty
    stall := stages[3].valid & !commit;
    if !stall then
      stages[3] := t2;
      -- T1 reads the key RAM before this cycle's write lands in it
      stages[2] := stages[1];
      if stages[2].valid then
        for w: way_t do
          if isundefined(keyram[w]) then
            undefine stages[2].ramkey[w];
          else
            stages[2].ramkey[w] := keyram[w];
          end;
        end;
      end;
      if commit & w0.valid then
        history := w0;
        keyram[w0.way] := w0.row;
      end;
      stages[1] := stages[0];
      undefine stages[0];
      stages[0].valid := false;
      if issue != 0 then
        stages[0].valid := true;
        stages[0].row := r;
        if issue = 1 then
          stages[0].kind := K_GATHER;
          lookups_left := lookups_left - 1;
        else
          stages[0].kind := K_UPDATE;
          updates_left := updates_left - 1;
          upd := U_ISSUED;
        end;
      end;
    else
      stages[2] := t2;
    end;

    for i: stage_t do
      if !stages[i].valid then
        undefine stages[i];
        stages[i].valid := false;
      end;
    end;
  end;
end;

invariant "WAIT_WRITE entry has a hazard to wait for"
  forall e: entry_t do
    entries[e].st != E_WAIT | haz_release
    | (haz_valid & haz_row = entries[e].key)
  end;

invariant "one open mergeable entry per row"
  forall e: entry_t do forall f: entry_t do
    e = f | !live(e) | !live(f)
    | !(entries[e].open & !entries[e].nomerge & entries[e].hashed)
    | !(entries[f].open & !entries[f].nomerge & entries[f].hashed)
    | entries[e].key != entries[f].key
  end end;

liveness "pipeline drains"
  forall s: stage_t do !stages[s].valid end
  & forall e: entry_t do entries[e].st = E_FREE end
  & upd = U_IDLE & !haz_valid;
