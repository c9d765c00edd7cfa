-- Duplicate discard table, read-modify-write pipeline cycle by cycle

const
  SUBS: 1;             -- sub-tables, one set each, so every key collides
  WAYS: 2;
  STASH: 2;
  KEYS: 5;
  F: 1;                -- forget time in ticks
  STAMPS: 4;
  GAP: 4;              -- the sweep gets at least one slot in GAP
  LOOKUPS: 3;          -- lookups the frame pipeline offers in one run
  POSTS: 1;            -- own posts offered in one run
  FULL_LOOKUPS: 2;     -- lookups in a run from a full table, with no post
  TICKS: 3;            -- ticks in one run, enough for an entry to expire

type
  sub_t: 0..SUBS-1;
  way_t: 0..WAYS-1;
  slot_t: 0..STASH-1;
  count_t: 0..STASH;
  key_t: scalarset(KEYS);
  link_t: 0..1;
  stamp_t: 0..STAMPS-1;
  gap_t: 0..GAP-1;
  kind_t: enum { LOOKUP, OWN, SWEEP };
  loc_t: enum { L_RAM, L_STASH };

  -- the sent mask is reduced to the edge ports, the only destination in PRP
  entry_t: record
    valid: boolean;
    own: boolean;
    key: key_t;
    arrived: array [link_t] of boolean;
    sent: boolean;
    stamp: stamp_t;
  end;

  row_t: array [way_t] of entry_t;
  rows_t: array [sub_t] of row_t;

  ways_t: array [sub_t] of array [way_t] of boolean;

  stash_bits_t: array [slot_t] of boolean;

  -- rows are held from the read to the compare, the compare's bits to the
  -- verdict, and the entry to update from the verdict to the update stage
  op_t: record
    valid: boolean;
    kind: kind_t;
    key: key_t;
    link: link_t;
    tick: stamp_t;
    rows: rows_t;
    live: ways_t;
    match: ways_t;
    stale: ways_t;
    smatch: stash_bits_t;
    hentry: entry_t;
    hit: boolean;
    loc: loc_t;
    sub: sub_t;
    way: way_t;
    slot: slot_t;
    own: boolean;
    dest: boolean;
    base: entry_t;
    expired: ways_t;
    -- set when the change is formed in S5
    removed: boolean;
    kslot: slot_t;
    shift: boolean;
    shift_from: slot_t;
    ways: ways_t;
    entry: entry_t;
  end;

  -- one change: an entry for the ways it covers, empty for a sweep
  write_t: record
    valid: boolean;
    ways: ways_t;
    entry: entry_t;
  end;

  ref_t: record
    valid: boolean;
    own: boolean;
    arrived: array [link_t] of boolean;
    sent: boolean;
    stamp: stamp_t;
  end;

var
  ram: rows_t;
  stash: array [slot_t] of entry_t;
  stash_count: count_t;
  tick: stamp_t;
  phase: 0..1;
  gap: gap_t;
  post_valid: boolean;
  post_key: key_t;
  offer_valid: boolean;
  offer_key: key_t;
  offer_link: link_t;
  s1: op_t;
  s2: op_t;
  s3: op_t;
  s4: op_t;
  s5: op_t;
  s6: op_t;
  s7: write_t;
  s8: write_t;
  s9: write_t;
  ref: array [key_t] of ref_t;
  lookups_left: 0..LOOKUPS;
  posts_left: 0..POSTS;
  ticks_left: 0..TICKS;
  mode_prp: boolean;

function live_at(e: entry_t; t: stamp_t): boolean;
begin
  return e.valid & (t + STAMPS - e.stamp) % STAMPS <= F;
end;

function ref_live(r: ref_t; t: stamp_t): boolean;
begin
  return r.valid & (t + STAMPS - r.stamp) % STAMPS <= F;
end;

function age(s: stamp_t): stamp_t;
begin
  return (tick + STAMPS - s) % STAMPS;
end;

procedure clear_op(var o: op_t);
begin
  undefine o;
  o.valid := false;
end;

procedure clear_write(var w: write_t);
begin
  undefine w;
  w.valid := false;
end;

procedure clear_entry(var e: entry_t);
begin
  undefine e;
  e.valid := false;
end;

procedure clear_ref(var r: ref_t);
begin
  undefine r;
  r.valid := false;
end;

-- update stage: the op in S5 forms its change without the kept mask and
-- changes the stash
procedure form(var o: op_t; mode_prp: boolean;
               var next_stash: array [slot_t] of entry_t;
               var next_count: count_t);
var
  e: entry_t;
  remove: boolean;
begin
  if !o.valid then
    return;
  endif;
  o.removed := false;
  o.shift := false;
  undefine o.shift_from;
  for t: sub_t do
    for w: way_t do
      o.ways[t][w] := false;
    end;
  end;
  undefine o.entry;

  if o.kind = SWEEP then
    o.ways := o.expired;
    undefine o.expired;
    clear_entry(o.entry);
    if stash_count > 0 & !live_at(stash[0], o.tick) then
      for i: slot_t do
        if i < STASH - 1 then
          next_stash[i] := stash[i + 1];
        endif;
      end;
      clear_entry(next_stash[STASH - 1]);
      next_count := stash_count - 1;
      o.shift := true;
      o.shift_from := 0;
    endif;
    return;
  endif;

  -- the entry after this operation
  if o.hit then
    e := o.base;
    if o.kind = OWN then
      e.own := true;
    else
      e.arrived[o.link] := true;
    endif;
  else
    e.valid := true;
    e.key := o.key;
    e.stamp := o.tick;
    if o.kind = OWN then
      e.own := true;
      e.sent := true;
      e.arrived[0] := false;
      e.arrived[1] := false;
    else
      e.own := false;
      e.sent := false;
      e.arrived[o.link] := true;
      e.arrived[1 - o.link] := false;
    endif;
  endif;
  undefine o.base;
  remove := mode_prp & !e.own & e.arrived[0] & e.arrived[1];
  o.removed := remove;
  if remove then
    clear_entry(e);
  endif;

  -- a stash op writes no way but still carries its entry to the next op
  o.entry := e;
  if o.loc = L_RAM then
    o.ways[o.sub][o.way] := true;
  elsif o.hit then
    if remove then
      o.shift := true;
      o.shift_from := o.slot;
      for i: slot_t do
        if i >= o.slot & i < STASH - 1 then
          next_stash[i] := stash[i + 1];
        endif;
      end;
      clear_entry(next_stash[stash_count - 1]);
      next_count := stash_count - 1;
    else
      next_stash[o.slot] := e;
      o.kslot := o.slot;
    endif;
  else
    -- a full stash evicts its oldest entry
    if stash_count = STASH then
      o.shift := true;
      o.shift_from := 0;
      for i: slot_t do
        if i < STASH - 1 then
          next_stash[i] := stash[i + 1];
        endif;
      end;
      next_stash[STASH - 1] := e;
      o.kslot := STASH - 1;
      if live_at(stash[0], o.tick) then
        for i: slot_t do
          if i > 0 & live_at(stash[i], o.tick) &
             age(stash[i].stamp) > age(stash[0].stamp) then
            error "overflow evicted an entry that is not the oldest";
          endif;
        end;
        clear_ref(ref[stash[0].key]);
      endif;
    else
      next_stash[stash_count] := e;
      o.kslot := stash_count;
      next_count := stash_count + 1;
    endif;
  endif;
end;

-- commit stage: the kept mask of the op in S6 joins its entry, in its
-- change or in the stash
procedure merge(o: op_t; kept: boolean; var w: write_t;
                var next_stash: array [slot_t] of entry_t);
begin
  clear_write(w);
  if !o.valid then
    return;
  endif;
  w.valid := exists t: sub_t do exists v: way_t do o.ways[t][v] end end;
  if w.valid then
    w.ways := o.ways;
    w.entry := o.entry;
  endif;
  if o.kind = LOOKUP then
    if o.loc = L_RAM then
      if w.entry.valid then
        w.entry.sent := w.entry.sent | kept;
      endif;
    elsif !o.removed then
      next_stash[o.kslot].sent := next_stash[o.kslot].sent | kept;
    endif;
  endif;
end;

-- a change laid over the ways it covers
procedure overlay(var o: op_t; w: write_t);
begin
  if !w.valid then
    return;
  endif;
  for t: sub_t do
    for v: way_t do
      if w.ways[t][v] then
        o.rows[t][v] := w.entry;
      endif;
    end;
  end;
end;

-- Compare stage: the changes from S9 and S7 replace the ways they cover,
-- then every way and every stash slot below the fill level is compared.
-- The stash is read before the op in S5 changes it.
procedure compare(var o: op_t);
begin
  if !o.valid then
    return;
  endif;
  overlay(o, s9);
  overlay(o, s7);
  clear_entry(o.hentry);
  for t: sub_t do
    for w: way_t do
      o.live[t][w] := live_at(o.rows[t][w], o.tick);
      o.stale[t][w] := o.rows[t][w].valid & !o.live[t][w];
      o.match[t][w] := false;
      if o.kind != SWEEP & o.live[t][w] then
        if o.rows[t][w].key = o.key then
          o.match[t][w] := true;
          o.hentry := o.rows[t][w];
        endif;
      endif;
    end;
  end;
  for i: slot_t do
    o.smatch[i] := false;
    if o.kind != SWEEP & i < stash_count then
      if live_at(stash[i], o.tick) then
        o.smatch[i] := stash[i].key = o.key;
      endif;
    endif;
  end;
  undefine o.rows;
end;

procedure drop_bits(var o: op_t);
begin
  undefine o.live;
  undefine o.match;
  undefine o.stale;
  undefine o.smatch;
  undefine o.hentry;
end;

-- Verdict stage: the change of the op in S6 (y) corrects the compare's
-- bits in three steps, with no second compare. Then the first hit, the
-- insert choice or the ways a sweep clears.
procedure verdict(var o: op_t; y: op_t; kept: boolean;
                  view: array [slot_t] of entry_t);
var
  best: 0..WAYS;
  used: 0..WAYS;
  found: boolean;
  hits: 0..SUBS * WAYS + STASH;
  ylive: boolean;
  same: boolean;
  yentry: entry_t;
begin
  if !o.valid then
    return;
  endif;

  -- ways y covers take the validity and liveness of y's entry at our tick
  ylive := false;
  if y.valid then
    if y.kind != SWEEP then
      ylive := live_at(y.entry, o.tick);
    endif;
    for t: sub_t do
      for w: way_t do
        if y.ways[t][w] then
          o.live[t][w] := ylive;
          o.match[t][w] := false;
          o.stale[t][w] := y.kind != SWEEP & y.entry.valid & !ylive;
        endif;
      end;
    end;
  endif;

  -- a hit on the slot y removed, dropped or popped is gone, hits above it
  -- move down by one
  if y.valid & y.shift then
    for i: slot_t do
      if i >= y.shift_from then
        if i < STASH - 1 then
          o.smatch[i] := o.smatch[i + 1];
        else
          o.smatch[i] := false;
        endif;
      endif;
    end;
  endif;

  if o.kind = SWEEP then
    o.expired := o.stale;
    drop_bits(o);
    return;
  endif;

  -- y's key: the only entry to hit is the one y left, in y's place
  same := false;
  if y.valid & y.kind != SWEEP then
    same := y.key = o.key;
  endif;
  if same then
    yentry := y.entry;
    if y.kind = LOOKUP & yentry.valid then
      yentry.sent := yentry.sent | kept;
    endif;
    for t: sub_t do
      for w: way_t do
        o.match[t][w] := false;
      end;
    end;
    for i: slot_t do
      o.smatch[i] := false;
    end;
    if ylive then
      if y.loc = L_RAM then
        o.match[y.sub][y.way] := true;
      else
        o.smatch[y.kslot] := true;
      endif;
    endif;
  endif;

  -- first hit, sets before the stash
  o.hit := false;
  hits := 0;
  for t: sub_t do
    for w: way_t do
      if o.match[t][w] then
        hits := hits + 1;
        if !o.hit then
          o.hit := true;
          o.loc := L_RAM;
          o.sub := t;
          o.way := w;
        endif;
      endif;
    end;
  end;
  for i: slot_t do
    if o.smatch[i] then
      hits := hits + 1;
      if !o.hit then
        o.hit := true;
        o.loc := L_STASH;
        o.slot := i;
      endif;
    endif;
  end;
  if hits > 1 then
    error "two live entries for one key";
  endif;

  if o.hit then
    if same then
      o.base := yentry;
    elsif o.loc = L_RAM then
      o.base := o.hentry;
    else
      o.base := view[o.slot];
    endif;
    if !(o.base.valid & o.base.key = o.key) then
      error "base entry of another key";
    endif;
    o.own := o.base.own;
    o.dest := !o.own & !o.base.sent;
    drop_bits(o);
    return;
  endif;

  -- emptiest candidate set, lowest sub-table on a tie, else the stash
  o.own := false;
  o.dest := true;
  best := WAYS;
  for t: sub_t do
    used := 0;
    found := false;
    for w: way_t do
      if o.live[t][w] then
        used := used + 1;
      endif;
    end;
    if used < best then
      best := used;
      o.loc := L_RAM;
      o.sub := t;
      for w: way_t do
        if !found & !o.live[t][w] then
          found := true;
          o.way := w;
        endif;
      end;
    endif;
  end;
  if best = WAYS then
    o.loc := L_STASH;
  endif;
  drop_bits(o);
end;

-- A run starts from an empty table, or from one whose ways and stash slots
-- all hold live entries of different keys that came in on link A
ruleset prp: boolean; full: boolean do
  startstate "reset and init sweep done"
  var
    placed: 0..SUBS * WAYS + STASH;
    e: entry_t;
  begin
    for t: sub_t do
      for w: way_t do
        clear_entry(ram[t][w]);
      end;
    end;
    for i: slot_t do
      clear_entry(stash[i]);
    end;
    stash_count := 0;
    tick := 0;
    phase := 0;
    gap := 0;
    post_valid := false;
    undefine post_key;
    offer_valid := false;
    undefine offer_key;
    undefine offer_link;
    clear_op(s1);
    clear_op(s2);
    clear_op(s3);
    clear_op(s4);
    clear_op(s5);
    clear_op(s6);
    clear_write(s7);
    clear_write(s8);
    clear_write(s9);
    for k: key_t do
      clear_ref(ref[k]);
    end;
    lookups_left := full ? FULL_LOOKUPS : LOOKUPS;
    posts_left := full ? 0 : POSTS;
    ticks_left := TICKS;
    mode_prp := prp;

    -- earlier traffic, all written back
    if full then
      placed := 0;
      for k: key_t do
        if placed < SUBS * WAYS + STASH then
          e.valid := true;
          e.own := false;
          e.key := k;
          e.arrived[0] := true;
          e.arrived[1] := false;
          e.sent := true;
          e.stamp := 0;
          if placed < SUBS * WAYS then
            ram[placed / WAYS][placed % WAYS] := e;
          else
            stash[placed - SUBS * WAYS] := e;
          endif;
          ref[k].valid := true;
          ref[k].own := false;
          ref[k].arrived[0] := true;
          ref[k].arrived[1] := false;
          ref[k].sent := true;
          ref[k].stamp := 0;
          placed := placed + 1;
        endif;
      end;
      stash_count := STASH;
    endif;
  end;
end;

-- The frame pipeline holds a lookup until the table takes it. Offers and
-- posts are made in the cycle before a slot, which loses no ordering because
-- only slots take them.
ruleset k: key_t; l: link_t do
  rule "lookup offered"
    !offer_valid & lookups_left > 0 & phase = 1
  ==>
  begin
    offer_valid := true;
    offer_key := k;
    offer_link := l;
    lookups_left := lookups_left - 1;
  end;
end;

ruleset k: key_t do
  rule "own post queued"
    !post_valid & posts_left > 0 & phase = 1
  ==>
  begin
    post_valid := true;
    post_key := k;
    posts_left := posts_left - 1;
  end;
end;

-- One rule per clock cycle. The ruleset picks the commit mask and whether
-- the tick advances.
ruleset kept: boolean; tick_now: boolean do
  rule "clock"
    (!kept | (s6.valid & s6.kind = LOOKUP & s6.dest)) &
    (!tick_now | ticks_left > 0 &
      ((forall t: sub_t do forall w: way_t do
         !(ram[t][w].valid & (tick + 1 + STAMPS - ram[t][w].stamp) % STAMPS = 0)
       end end) &
       (forall i: slot_t do
         !(i < stash_count & (tick + 1 + STAMPS - stash[i].stamp) % STAMPS = 0)
       end) &
       (!s1.valid | s1.tick = tick) & (!s2.valid | s2.tick = tick) &
       (!s3.valid | s3.tick = tick) & (!s4.valid | s4.tick = tick) &
       (!s5.valid | s5.tick = tick) & (!s6.valid | s6.tick = tick)))
  ==>
  var
    w6: write_t;
    next_stash: array [slot_t] of entry_t;
    next_count: count_t;
    next_s5: op_t;
    next_s4: op_t;
    next_s2: op_t;
    next_s1: op_t;
    forced: boolean;
    hit_live: boolean;
  begin
    -- result check against the reference, which holds every older commit
    if s5.valid & s5.kind = LOOKUP then
      hit_live := ref_live(ref[s5.key], s5.tick);
      if hit_live & ref[s5.key].own then
        if !(s5.hit & s5.own & !s5.dest) then
          error "own frame not removed";
        endif;
      elsif hit_live then
        if !(s5.hit & !s5.own) then
          error "live entry missed";
        endif;
        if s5.dest != !ref[s5.key].sent then
          error "wrong destinations on a hit";
        endif;
      else
        if s5.hit | !s5.dest then
          error "false discard";
        endif;
      endif;
    endif;

    -- reference update in commit order
    if s6.valid & s6.kind != SWEEP then
      alias r: ref[s6.key] do
        if ref_live(r, s6.tick) then
          if s6.kind = OWN then
            r.own := true;
          else
            r.sent := r.sent | kept;
            r.arrived[s6.link] := true;
          endif;
        else
          r.valid := true;
          r.stamp := s6.tick;
          if s6.kind = OWN then
            r.own := true;
            r.sent := true;
            r.arrived[0] := false;
            r.arrived[1] := false;
          else
            r.own := false;
            r.sent := kept;
            r.arrived[s6.link] := true;
            r.arrived[1 - s6.link] := false;
          endif;
        endif;
        if mode_prp & !r.own & r.arrived[0] & r.arrived[1] then
          clear_ref(r);
        endif;
      end;
    endif;

    -- commit, verdict, update and compare stages. S5 and S6 never hold
    -- an op in the same cycle, so the stash sees one change at most.
    next_stash := stash;
    next_count := stash_count;
    merge(s6, kept, w6, next_stash);
    next_s5 := s4;
    verdict(next_s5, s6, kept, next_stash);
    form(s5, mode_prp, next_stash, next_count);
    next_s4 := s3;
    compare(next_s4);

    -- RAM port: a read in S1, a write in S8, never both
    if s1.valid & s8.valid then
      error "read and write in one cycle";
    endif;
    next_s2 := s1;
    if s1.valid then
      next_s2.rows := ram;
    endif;
    if s8.valid then
      for t: sub_t do
        for w: way_t do
          if s8.ways[t][w] then
            ram[t][w] := s8.entry;
          endif;
        end;
      end;
    endif;

    -- issue, lookups first, the sweep at least once in GAP slots
    clear_op(next_s1);
    forced := (gap = GAP - 1);
    if phase = 0 then
      if offer_valid & !forced then
        next_s1.valid := true;
        next_s1.kind := LOOKUP;
        next_s1.key := offer_key;
        next_s1.link := offer_link;
        offer_valid := false;
        undefine offer_key;
        undefine offer_link;
        gap := gap + 1;
      elsif post_valid & !forced then
        next_s1.valid := true;
        next_s1.kind := OWN;
        next_s1.key := post_key;
        post_valid := false;
        undefine post_key;
        gap := gap + 1;
      else
        next_s1.valid := true;
        next_s1.kind := SWEEP;
        gap := 0;
      endif;
      if next_s1.valid then
        next_s1.tick := tick;
      endif;
    endif;

    s9 := s8;
    s8 := s7;
    s7 := w6;
    s6 := s5;
    s5 := next_s5;
    s4 := next_s4;
    s3 := s2;
    s2 := next_s2;
    s1 := next_s1;
    stash := next_stash;
    stash_count := next_count;
    phase := 1 - phase;
    if tick_now then
      tick := (tick + 1) % STAMPS;
      ticks_left := ticks_left - 1;
    endif;

    -- a reference entry older than any operation in flight can go
    for k: key_t do
      if ref[k].valid & age(ref[k].stamp) > F + 1 then
        clear_ref(ref[k]);
      endif;
    end;
  end;
end;

invariant "no two live entries for one key"
  forall k: key_t do
    forall t: sub_t do forall w: way_t do
      (ram[t][w].valid & ram[t][w].key = k & age(ram[t][w].stamp) <= F) ->
        ((forall u: sub_t do forall v: way_t do
           (u = t & v = w) |
           !(ram[u][v].valid & ram[u][v].key = k & age(ram[u][v].stamp) <= F)
         end end) &
         (forall i: slot_t do
           !(i < stash_count & stash[i].key = k & age(stash[i].stamp) <= F)
         end))
    end end
  end;

invariant "stash is packed and oldest first"
  forall i: slot_t do
    (i < stash_count -> stash[i].valid) &
    (i >= stash_count -> !stash[i].valid) &
    ((i + 1 < stash_count) -> age(stash[i].stamp) >= age(stash[i + 1].stamp))
  end;
