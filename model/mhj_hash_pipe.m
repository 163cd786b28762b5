-- =============================================================================
-- mhj_hash_pipe.m : hash bank pipeline, dispatch window and hazards
-- =============================================================================

-- ===========================================================================
-- Sizes and design switches
-- ===========================================================================

const
  PLACES  : 4;
  LANES   : 2;
  BANKS   : 2;
  BUCKETS : 2;
  SLOTS   : 2;
  KEYS    : 6;
  FIELDS  : 2;
  INSERTS : 3;
  PROBES  : 2;

  -- A read is not issued to a bank in the cycle that bank takes a slot write.
  BLOCK_WRITE_CYCLE : true;

  -- An entry written in the cycle an older writer of its bucket issues
  -- waits as for an in-flight write instead of keeping a place bit.
  SAME_CYCLE_HAZARD : true;

type
  place_t : 0..PLACES-1;
  rank_t  : 0..PLACES-1;
  bank_t  : 0..BANKS-1;
  bucket_t: 0..BUCKETS-1;
  slot_t  : 0..SLOTS-1;
  key_t   : 0..KEYS-1;
  field_t : 0..FIELDS-1;
  row_t   : 0..INSERTS-1;
  lanes_t : 0..LANES;
  wait_t  : 0..2;
  kind_t  : enum { INSERT, PROBE };

  word_r : record
    used  : boolean;
    row   : row_t;
    match : boolean;
    spare : array [field_t] of boolean;
  end;

  bucket_r : array [slot_t] of word_r;

  entry_r : record
    valid  : boolean;
    kind   : kind_t;
    key    : key_t;
    row    : row_t;
    rank   : rank_t;
    hazard : array [place_t] of boolean;
    wait   : wait_t;
  end;

  -- one bank pipeline stage: the slot words to write and the spilled node
  stage_r : record
    valid     : boolean;
    bucket    : bucket_t;
    kind      : kind_t;
    writer    : boolean;
    write     : array [slot_t] of boolean;
    word      : array [slot_t] of word_r;
    spill     : boolean;
    node      : bucket_r;
  end;

var
  outer       : boolean;
  win         : array [place_t] of entry_r;
  stage1      : array [bank_t] of stage_r;
  stage2      : array [bank_t] of stage_r;
  ram         : array [bank_t] of array [bucket_t] of bucket_r;
  chained     : array [row_t] of boolean;
  chain_match : array [row_t] of boolean;
  row_key     : array [row_t] of key_t;
  matched     : array [row_t] of boolean;
  inserts_in  : 0..INSERTS;
  probes_in   : 0..PROBES;

-- ===========================================================================
-- Hash fields
-- ===========================================================================

function bank_of(k : key_t) : bank_t;
begin
  return k % BANKS;
end;

function bucket_of(k : key_t) : bucket_t;
begin
  return (k / BANKS) % BUCKETS;
end;

function field_of(k : key_t) : field_t;
begin
  return (k / (BANKS * BUCKETS)) % FIELDS;
end;

function same_bucket(a : key_t; b : key_t) : boolean;
begin
  return bank_of(a) = bank_of(b) & bucket_of(a) = bucket_of(b);
end;

function is_writer(kind : kind_t) : boolean;
begin
  return kind = INSERT | outer;
end;

-- ===========================================================================
-- Clearing helpers
-- ===========================================================================

procedure clear_word(var w : word_r);
begin
  w.used := false;
  undefine w.row;
  w.match := false;
  for f : field_t do
    w.spare[f] := false;
  endfor;
end;

procedure clear_entry(var e : entry_r);
begin
  e.valid := false;
  undefine e.kind;
  undefine e.key;
  undefine e.row;
  undefine e.rank;
  undefine e.hazard;
  undefine e.wait;
end;

procedure clear_stage(var s : stage_r);
begin
  s.valid := false;
  undefine s.bucket;
  undefine s.kind;
  undefine s.writer;
  undefine s.write;
  undefine s.word;
  undefine s.spill;
  undefine s.node;
end;

procedure reset_all(o : boolean);
begin
  outer := o;
  for p : place_t do
    clear_entry(win[p]);
  endfor;
  for b : bank_t do
    clear_stage(stage1[b]);
    clear_stage(stage2[b]);
    for u : bucket_t do
      for s : slot_t do
        clear_word(ram[b][u][s]);
      endfor;
    endfor;
  endfor;
  for r : row_t do
    chained[r] := false;
    chain_match[r] := false;
    undefine row_key[r];
    matched[r] := false;
  endfor;
  inserts_in := 0;
  probes_in := 0;
end;

-- ===========================================================================
-- Lookup at issue: read the bucket and plan the write two cycles later
-- ===========================================================================

-- slot 0 spare bit 0 is the chain header, slot 1 spare bits are the filter
function chain_visible(b : bucket_r; k : key_t) : boolean;
begin
  return b[0].spare[0] & b[1].spare[field_of(k)];
end;

procedure plan_insert(var s : stage_r; snap : bucket_r; row : row_t);
var free_found : boolean;
    target     : slot_t;
begin
  free_found := false;
  target := 0;
  for j : slot_t do
    if !free_found & !snap[j].used then
      free_found := true;
      target := j;
    endif;
  endfor;

  for j : slot_t do
    s.write[j] := false;
    clear_word(s.word[j]);
  endfor;
  s.spill := !free_found;

  if free_found then
    s.write[target] := true;
    s.word[target] := snap[target];
    s.word[target].used := true;
    s.word[target].row := row;
    s.word[target].match := false;
    undefine s.node;
  else
    -- the whole bucket becomes one chain node, the new row takes slot 0
    s.node := snap;
    for j : slot_t do
      s.write[j] := true;
    endfor;
    s.word[0].used := true;
    s.word[0].row := row;
    s.word[0].spare[0] := true;
    for f : field_t do
      s.word[1].spare[f] := snap[1].spare[f];
    endfor;
    for j : slot_t do
      s.word[1].spare[field_of(row_key[snap[j].row])] := true;
    endfor;
  endif;
end;

procedure plan_probe(var s : stage_r; snap : bucket_r; k : key_t);
begin
  s.spill := false;
  undefine s.node;

  -- every older insert of the key must be visible to the probe
  for r : row_t do
    if !isundefined(row_key[r]) then
      if row_key[r] = k then
        assert (exists j : slot_t do snap[j].used & snap[j].row = r endexists) |
               (chained[r] & chain_visible(snap, k))
          "probe misses an older insert of its bucket";
      endif;
    endif;
  endfor;

  for j : slot_t do
    s.write[j] := false;
    clear_word(s.word[j]);
    if snap[j].used then
      if row_key[snap[j].row] = k then
        if outer then
          matched[snap[j].row] := true;
          s.write[j] := true;
          s.word[j] := snap[j];
          s.word[j].match := true;
        endif;
      endif;
    endif;
  endfor;

  -- the chain engine sets match bytes in memory by strobed writes
  if outer & chain_visible(snap, k) then
    for r : row_t do
      if chained[r] then
        if row_key[r] = k then
          matched[r] := true;
          chain_match[r] := true;
        endif;
      endif;
    endfor;
  endif;
end;

-- ===========================================================================
-- Slot writes two cycles after the read
-- ===========================================================================

function stage_writes(s : stage_r) : boolean;
begin
  return s.valid & exists j : slot_t do s.write[j] endexists;
end;

procedure retire(b : bank_t);
var u : bucket_t;
begin
  if stage2[b].valid then
    u := stage2[b].bucket;
    if stage2[b].spill then
      for j : slot_t do
        chained[stage2[b].node[j].row] := true;
        chain_match[stage2[b].node[j].row] := stage2[b].node[j].match;
      endfor;
    endif;
    for j : slot_t do
      if stage2[b].write[j] then
        if stage2[b].kind = INSERT & !stage2[b].spill then
          assert !ram[b][u][j].used "insert overwrites a slot in use";
        endif;
        ram[b][u][j] := stage2[b].word[j];
      endif;
    endfor;
  endif;
end;

-- ===========================================================================
-- Final checks of a job
-- ===========================================================================

function all_idle() : boolean;
begin
  return inserts_in = INSERTS & probes_in = PROBES &
         (forall p : place_t do !win[p].valid endforall) &
         (forall b : bank_t do !stage1[b].valid & !stage2[b].valid endforall);
end;

procedure final_check();
var copies : 0..SLOTS*BANKS*BUCKETS+1;
    bit    : boolean;
begin
  for r : row_t do
    copies := 0;
    bit := false;
    if chained[r] then
      copies := copies + 1;
      bit := chain_match[r];
    endif;
    for b : bank_t do
      for u : bucket_t do
        for j : slot_t do
          if ram[b][u][j].used then
            if ram[b][u][j].row = r then
              copies := copies + 1;
              bit := ram[b][u][j].match;
            endif;
          endif;
        endfor;
      endfor;
    endfor;
    assert copies = 1 "inserted row lost or duplicated";
    assert bit = matched[r] "match bit lost or set without a match";
  endfor;
end;

-- ===========================================================================
-- Start
-- ===========================================================================

ruleset o : boolean do
  startstate "reset"
  begin
    reset_all(o);
  end;
endruleset;

-- ===========================================================================
-- One clock cycle
-- ===========================================================================

function free_places() : 0..PLACES;
var n : 0..PLACES;
begin
  n := 0;
  for p : place_t do
    if !win[p].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function offer_ok(n : lanes_t; k0 : key_t; k1 : key_t) : boolean;
var left : 0..INSERTS+PROBES;
begin
  if n = 0 then
    return k0 = 0 & k1 = 0;
  endif;
  if free_places() < LANES then
    return false;
  endif;
  if n < 2 & k1 != 0 then
    return false;
  endif;
  if inserts_in < INSERTS then
    left := INSERTS - inserts_in;
  else
    left := PROBES - probes_in;
  endif;
  return n <= left;
end;

ruleset n : lanes_t; k0 : key_t; k1 : key_t do
  rule "clock"
    !all_idle() & offer_ok(n, k0, k1)
  ==>
  var issue      : array [place_t] of boolean;
      was_valid  : array [place_t] of boolean;
      left_key   : array [place_t] of key_t;
      left_write : array [place_t] of boolean;
      bank_taken : array [bank_t] of boolean;
      granted    : 0..LANES;
      next1      : array [bank_t] of stage_r;
      eligible   : boolean;
      b          : bank_t;
      place      : place_t;
      found      : boolean;
      key        : key_t;
      kind       : kind_t;
      older      : 0..PLACES;
  begin
    -- pick oldest first, one access a bank, LANES in all
    for p : place_t do
      issue[p] := false;
      was_valid[p] := win[p].valid;
      left_write[p] := false;
      left_key[p] := 0;
    endfor;
    for x : bank_t do
      bank_taken[x] := false;
      clear_stage(next1[x]);
    endfor;
    granted := 0;
    for r := 0 to PLACES-1 do
      for p : place_t do
        if win[p].valid then
          if win[p].rank = r then
            b := bank_of(win[p].key);
            eligible := win[p].wait = 0 &
                        !(exists q : place_t do win[p].hazard[q] endexists);
            if BLOCK_WRITE_CYCLE & stage2[b].valid then
              if stage2[b].writer then
                eligible := false;
              endif;
            endif;
            if eligible & !bank_taken[b] & granted < LANES then
              issue[p] := true;
              bank_taken[b] := true;
              granted := granted + 1;
            endif;
          endif;
        endif;
      endfor;
    endfor;

    -- bank reads see the RAM before this cycle's writes
    for p : place_t do
      if issue[p] then
        b := bank_of(win[p].key);
        assert !stage_writes(stage2[b]) "read and slot write on one bank in one cycle";
        next1[b].valid := true;
        next1[b].bucket := bucket_of(win[p].key);
        next1[b].kind := win[p].kind;
        next1[b].writer := is_writer(win[p].kind);
        if win[p].kind = INSERT then
          plan_insert(next1[b], ram[b][bucket_of(win[p].key)], win[p].row);
        else
          plan_probe(next1[b], ram[b][bucket_of(win[p].key)], win[p].key);
        endif;
      endif;
    endfor;

    -- slot writes of accesses issued two cycles ago
    for x : bank_t do
      retire(x);
    endfor;

    -- waiting entries count down, place bits of issued writers become waits
    for p : place_t do
      if win[p].valid & !issue[p] then
        if win[p].wait > 0 then
          win[p].wait := win[p].wait - 1;
        endif;
        for q : place_t do
          if issue[q] & win[p].hazard[q] then
            win[p].hazard[q] := false;
            win[p].wait := 2;
          endif;
        endfor;
      endif;
    endfor;

    -- issued entries leave the window, the age order closes up
    for p : place_t do
      if issue[p] then
        left_write[p] := is_writer(win[p].kind);
        left_key[p] := win[p].key;
        clear_entry(win[p]);
      endif;
    endfor;
    for p : place_t do
      if win[p].valid then
        older := 0;
        for q : place_t do
          if q != p & win[q].valid then
            if win[q].rank < win[p].rank then
              older := older + 1;
            endif;
          endif;
        endfor;
        win[p].rank := older;
      endif;
    endfor;

    -- new entries take places free at the start of the cycle
    for lane := 0 to LANES-1 do
      if lane < n then
        if lane = 0 then
          key := k0;
        else
          key := k1;
        endif;
        found := false;
        place := 0;
        for p : place_t do
          if !found & !was_valid[p] & !win[p].valid then
            found := true;
            place := p;
          endif;
        endfor;
        assert found "window overrun";
        if inserts_in < INSERTS then
          kind := INSERT;
        else
          kind := PROBE;
        endif;

        older := 0;
        for q : place_t do
          if win[q].valid then
            older := older + 1;
          endif;
        endfor;

        win[place].valid := true;
        win[place].kind := kind;
        win[place].key := key;
        win[place].rank := older;
        win[place].wait := 0;
        if kind = INSERT then
          win[place].row := inserts_in;
          row_key[inserts_in] := key;
          inserts_in := inserts_in + 1;
        else
          undefine win[place].row;
          probes_in := probes_in + 1;
        endif;

        -- same-bucket matches against the window as it stood this cycle
        for q : place_t do
          win[place].hazard[q] := false;
          if q != place & win[q].valid then
            if is_writer(win[q].kind) & same_bucket(win[q].key, key) then
              win[place].hazard[q] := true;
            endif;
          endif;
          if left_write[q] & same_bucket(left_key[q], key) then
            if SAME_CYCLE_HAZARD then
              win[place].wait := 2;
            else
              win[place].hazard[q] := true;
            endif;
          endif;
        endfor;
        if stage1[bank_of(key)].valid then
          if stage1[bank_of(key)].writer &
             stage1[bank_of(key)].bucket = bucket_of(key) & win[place].wait < 1 then
            win[place].wait := 1;
          endif;
        endif;
      endif;
    endfor;

    -- bank pipelines advance
    for x : bank_t do
      stage2[x] := stage1[x];
      stage1[x] := next1[x];
    endfor;
  end;
endruleset;

-- ===========================================================================
-- Job end and restart
-- ===========================================================================

ruleset o : boolean do
  rule "job end"
    all_idle()
  ==>
  begin
    final_check();
    reset_all(o);
  end;
endruleset;
