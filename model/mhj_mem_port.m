-- =============================================================================
-- mhj_mem_port.m : memory port IDs, read order and discard
-- =============================================================================

-- ===========================================================================
-- Sizes
-- ===========================================================================

const
  CLIENTS     : 2;
  READ_IDS    : 3;
  WRITE_IDS   : 2;
  READ_CREDIT : 2;
  JOB_READS   : 3;
  JOB_WRITES  : 2;
  JOBS        : 4;

type
  client_t  : scalarset(CLIENTS);
  rid_t     : scalarset(READ_IDS);
  wid_t     : scalarset(WRITE_IDS);
  job_t     : 0..JOBS-1;
  parity_t  : 0..1;
  seq_t     : 0..JOB_READS-1;
  rcount_t  : 0..JOB_READS;
  wcount_t  : 0..JOB_WRITES;
  queue_t   : 0..READ_CREDIT;
  slot_t    : 0..READ_CREDIT-1;
  wout_t    : 0..WRITE_IDS;
  status_t  : enum { ST_OK, ST_ABORTED, ST_MEM_ERROR };
  phase_t   : enum { RUNNING, KILLED };
  rstate_t  : enum { R_FREE, R_ISSUED, R_LANDED };

  -- job is a ghost field: the port itself only sees the parity
  read_id_r : record
    state  : rstate_t;
    owner  : client_t;
    parity : parity_t;
    job    : job_t;
    seq    : seq_t;
    err    : boolean;
  end;

  write_id_r : record
    busy   : boolean;
    owner  : client_t;
    parity : parity_t;
    job    : job_t;
  end;

  client_r : record
    job       : job_t;
    phase     : phase_t;
    status    : status_t;
    issued    : rcount_t;
    delivered : rcount_t;
    writes    : wcount_t;
    order     : array [slot_t] of rid_t;
    count     : queue_t;
  end;

var
  rid  : array [rid_t] of read_id_r;
  wid  : array [wid_t] of write_id_r;
  cli  : array [client_t] of client_r;
  wout : array [client_t] of array [parity_t] of wout_t;

-- ===========================================================================
-- Helpers
-- ===========================================================================

function parity_of(j : job_t) : parity_t;
begin
  return j % 2;
end;

function tag_live(c : client_t; p : parity_t) : boolean;
begin
  return cli[c].phase = RUNNING & parity_of(cli[c].job) = p;
end;

function reads_owned(c : client_t) : 0..READ_IDS;
var n : 0..READ_IDS;
begin
  n := 0;
  for r : rid_t do
    if rid[r].state != R_FREE & rid[r].owner = c then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function writes_owned(c : client_t; p : parity_t) : 0..WRITE_IDS;
var n : 0..WRITE_IDS;
begin
  n := 0;
  for w : wid_t do
    if wid[w].busy & wid[w].owner = c & wid[w].parity = p then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function tag_busy(c : client_t; p : parity_t) : boolean;
begin
  return wout[c][p] != 0 |
         exists r : rid_t do
           rid[r].state != R_FREE & rid[r].owner = c & rid[r].parity = p
         endexists;
end;

procedure free_rid(r : rid_t);
begin
  rid[r].state := R_FREE;
  undefine rid[r].owner;
  undefine rid[r].parity;
  undefine rid[r].job;
  undefine rid[r].seq;
  undefine rid[r].err;
end;

procedure free_wid(w : wid_t);
begin
  wid[w].busy := false;
  undefine wid[w].owner;
  undefine wid[w].parity;
  undefine wid[w].job;
end;

procedure pop_order(c : client_t);
begin
  for s : slot_t do
    if s + 1 < cli[c].count then
      cli[c].order[s] := cli[c].order[s + 1];
    endif;
  endfor;
  cli[c].count := cli[c].count - 1;
  undefine cli[c].order[cli[c].count];
end;

-- kill keeps the first status and flushes the stream's order queue
procedure kill(c : client_t; s : status_t);
begin
  if cli[c].phase = RUNNING then
    cli[c].phase := KILLED;
    cli[c].status := s;
    cli[c].count := 0;
    undefine cli[c].order;
  endif;
end;

procedure start_job(c : client_t; j : job_t);
begin
  cli[c].job := j;
  cli[c].phase := RUNNING;
  cli[c].status := ST_OK;
  cli[c].issued := 0;
  cli[c].delivered := 0;
  cli[c].writes := 0;
  cli[c].count := 0;
  undefine cli[c].order;
end;

-- completion: nothing of the ghost job may remain anywhere
procedure complete(c : client_t);
begin
  for r : rid_t do
    assert !(rid[r].state != R_FREE & rid[r].owner = c & rid[r].job = cli[c].job)
      "completion with a read of the job outstanding";
  endfor;
  for w : wid_t do
    assert !(wid[w].busy & wid[w].owner = c & wid[w].job = cli[c].job)
      "completion before every write response of the job";
  endfor;
  start_job(c, (cli[c].job + 1) % JOBS);
end;

-- ===========================================================================
-- Start
-- ===========================================================================

startstate "reset"
begin
  for r : rid_t do
    free_rid(r);
  endfor;
  for w : wid_t do
    free_wid(w);
  endfor;
  for c : client_t do
    start_job(c, 0);
    for p : parity_t do
      wout[c][p] := 0;
    endfor;
  endfor;
end;

-- ===========================================================================
-- Client requests
-- ===========================================================================

ruleset c : client_t; r : rid_t do
  rule "read request"
    cli[c].phase = RUNNING & cli[c].issued < JOB_READS &
    reads_owned(c) < READ_CREDIT & rid[r].state = R_FREE
  ==>
  begin
    rid[r].state := R_ISSUED;
    rid[r].owner := c;
    rid[r].parity := parity_of(cli[c].job);
    rid[r].job := cli[c].job;
    rid[r].seq := cli[c].issued;
    rid[r].err := false;
    cli[c].order[cli[c].count] := r;
    cli[c].count := cli[c].count + 1;
    cli[c].issued := cli[c].issued + 1;
  end;
endruleset;

ruleset c : client_t; w : wid_t do
  rule "write request"
    cli[c].phase = RUNNING & cli[c].writes < JOB_WRITES & !wid[w].busy
  ==>
  begin
    wid[w].busy := true;
    wid[w].owner := c;
    wid[w].parity := parity_of(cli[c].job);
    wid[w].job := cli[c].job;
    wout[c][parity_of(cli[c].job)] := wout[c][parity_of(cli[c].job)] + 1;
    cli[c].writes := cli[c].writes + 1;
  end;
endruleset;

-- ===========================================================================
-- Memory responses, any order across IDs
-- ===========================================================================

ruleset r : rid_t; e : boolean do
  rule "read response"
    rid[r].state = R_ISSUED
  ==>
  begin
    if tag_live(rid[r].owner, rid[r].parity) then
      rid[r].state := R_LANDED;
      rid[r].err := e;
    else
      free_rid(r);
    endif;
  end;
endruleset;

ruleset w : wid_t; e : boolean do
  rule "write response"
    wid[w].busy
  ==>
  var c : client_t;
      p : parity_t;
  begin
    c := wid[w].owner;
    p := wid[w].parity;
    assert wout[c][p] > 0 "write response the tag does not expect";
    wout[c][p] := wout[c][p] - 1;
    if tag_live(c, p) & e then
      kill(c, ST_MEM_ERROR);
    endif;
    free_wid(w);
  end;
endruleset;

-- ===========================================================================
-- Reorder buffer delivery and discard
-- ===========================================================================

ruleset c : client_t do
  rule "deliver in order"
    cli[c].phase = RUNNING & cli[c].count > 0 &
    rid[cli[c].order[0]].state = R_LANDED
  ==>
  var r : rid_t;
  begin
    r := cli[c].order[0];
    assert rid[r].owner = c "data delivered to a stream that does not own the ID";
    assert rid[r].job = cli[c].job "data of another job delivered";
    assert rid[r].seq = cli[c].delivered "data delivered out of request order";
    pop_order(c);
    if rid[r].err then
      free_rid(r);
      kill(c, ST_MEM_ERROR);
    else
      cli[c].delivered := cli[c].delivered + 1;
      free_rid(r);
    endif;
  end;
endruleset;

ruleset r : rid_t do
  rule "discard landed data"
    rid[r].state = R_LANDED & !tag_live(rid[r].owner, rid[r].parity)
  ==>
  begin
    free_rid(r);
  end;
endruleset;

-- ===========================================================================
-- Abort and job end
-- ===========================================================================

ruleset c : client_t do
  rule "host abort"
    cli[c].phase = RUNNING
  ==>
  begin
    kill(c, ST_ABORTED);
  end;

  rule "normal end"
    cli[c].phase = RUNNING & cli[c].issued = JOB_READS &
    cli[c].delivered = JOB_READS & cli[c].writes = JOB_WRITES &
    wout[c][parity_of(cli[c].job)] = 0
  ==>
  begin
    assert cli[c].status = ST_OK "normal end with an error status";
    complete(c);
  end;

  rule "end after kill"
    cli[c].phase = KILLED & !tag_busy(c, parity_of(cli[c].job))
  ==>
  begin
    assert cli[c].status != ST_OK "killed job without a status";
    complete(c);
  end;
endruleset;

-- ===========================================================================
-- Invariants
-- ===========================================================================

invariant "credit limit holds"
  forall c : client_t do reads_owned(c) <= READ_CREDIT endforall;

invariant "order queue names only live reads of the stream"
  forall c : client_t do
    forall s : slot_t do
      s < cli[c].count ->
        (rid[cli[c].order[s]].state != R_FREE &
         rid[cli[c].order[s]].owner = c &
         rid[cli[c].order[s]].job = cli[c].job &
         rid[cli[c].order[s]].seq = cli[c].delivered + s)
    endforall
  endforall;

invariant "port write count matches outstanding writes"
  forall c : client_t do
    forall p : parity_t do
      wout[c][p] = writes_owned(c, p)
    endforall
  endforall;

invariant "a stale read never shares a parity with the current job"
  forall r : rid_t do
    rid[r].state != R_FREE & rid[r].job != cli[rid[r].owner].job ->
      rid[r].parity != parity_of(cli[rid[r].owner].job)
  endforall;

invariant "a stale write never shares a parity with the current job"
  forall w : wid_t do
    wid[w].busy & wid[w].job != cli[wid[w].owner].job ->
      wid[w].parity != parity_of(cli[wid[w].owner].job)
  endforall;
