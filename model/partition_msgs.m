const
  NUM_SLICES : 2;
  NUM_LINES : 2;
  NUM_WAYS : 2;
  NUM_SECTORS : 1;
  NUM_MSHR : 1;
  NUM_TARGETS : 2;
  NUM_READQ : 1;
  NUM_WRITEQ : 1;
  QUEUE_DEPTH : 2;
  MAX_REQUESTS : 3;
  MAX_CHANGES : 2;
  -- false leaves only moves of a way to the scratchpad
  CLASS_CHANGES : true;
  -- false leaves only reads and full writes
  ALL_OPS : false;

  -- rejected rules, each of which must fail when set
  JOIN_EVERY_SECTOR : false;
  SPLIT_NOALLOC_ATOMIC : false;
  FETCH_SKIPS_WRITEBACK : false;
  WRITE_PASSES_READ : false;
  DRAIN_PASSES_WRITEBACK : false;
  WRITES_PASS_WRITES : false;
  END_ON_ONE_WALK : false;
  SPLIT_DURING_ONE_WALK : false;
  RATIO_DURING_ONE_WALK : false;
  ALLOC_AFTER_OWN_WALK : false;
  END_WITH_QUEUED_FILL : false;

type
  slice_t : scalarset(NUM_SLICES);
  line_t : scalarset(NUM_LINES);
  way_t : scalarset(NUM_WAYS);
  sector_t : scalarset(NUM_SECTORS);
  mshr_t : scalarset(NUM_MSHR);
  readq_t : scalarset(NUM_READQ);
  writeq_t : 0..NUM_WRITEQ-1;
  target_idx_t : 0..NUM_TARGETS-1;
  target_cnt_t : 0..NUM_TARGETS;
  queue_idx_t : 0..QUEUE_DEPTH-1;
  queue_cnt_t : 0..QUEUE_DEPTH;
  request_cnt_t : 0..MAX_REQUESTS;
  change_cnt_t : 0..MAX_CHANGES;

  -- a sector is two granules of one bit, the low one in bit 0
  data_t : 0..3;

  -- full write, partial write of the high granule, add one to the low granule
  op_t : enum { RD, WRF, WRP, AMO };

  request_t : record
    op : op_t;
    line : line_t;
    sector : sector_t;
    alloc : boolean;
    wdata : data_t;
    expect : data_t;
  end;

  action_t : enum {
    A_HIT, A_JOIN, A_SECTOR_MISS, A_LINE_MISS, A_NOALLOC_ENTRY, A_DIRECT, A_WAIT
  };

  tag_t : record
    valid : boolean;
    line : line_t;
    sv : array [sector_t] of boolean;
    sd : array [sector_t] of boolean;
  end;

  qop_kind_t : enum { Q_HIT, Q_VICTIM, Q_FILL };

  qop_t : record
    kind : qop_kind_t;
    way : way_t;
    req : request_t;
    data : data_t;
  end;

  quadrant_t : record
    count : queue_cnt_t;
    ops : array [queue_idx_t] of qop_t;
  end;

  fetch_t : enum { F_NONE, F_NEED, F_ISSUED, F_HAVE };
  mshr_state_t : enum { M_FREE, M_WAIT, M_DRAIN };

  mshr_entry_t : record
    state : mshr_state_t;
    line : line_t;
    has_way : boolean;
    way : way_t;
    fetch : array [sector_t] of fetch_t;
    buf : array [sector_t] of data_t;
    modified : array [sector_t] of boolean;
    count : target_cnt_t;
    targets : array [target_idx_t] of request_t;
  end;

  writeback_t : record
    valid : boolean;
    line : line_t;
    need : array [sector_t] of boolean;
    have : array [sector_t] of boolean;
    data : array [sector_t] of data_t;
  end;

  readq_entry_t : record
    valid : boolean;
    line : line_t;
    sector : sector_t;
    to_mshr : boolean;
    mshr : mshr_t;
    req : request_t;
  end;

  writeq_entry_t : record
    valid : boolean;
    line : line_t;
    sector : sector_t;
    full : boolean;
    data : data_t;
  end;

  -- owner of a way
  mode_t : enum { SCRATCH, CPU, ACC };

var
  -- every slice has its own tags, miss entries, write-back buffer and channel
  oracle : array [slice_t] of array [line_t] of array [sector_t] of data_t;
  dram : array [slice_t] of array [line_t] of array [sector_t] of data_t;
  tags : array [slice_t] of array [way_t] of tag_t;
  cache : array [slice_t] of array [way_t] of array [sector_t] of data_t;
  quadrants : array [slice_t] of array [sector_t] of quadrant_t;
  mshrs : array [slice_t] of array [mshr_t] of mshr_entry_t;
  wb : array [slice_t] of writeback_t;
  readq : array [slice_t] of array [readq_t] of readq_entry_t;
  -- oldest first, valid entries packed at the low indices
  writeq : array [slice_t] of array [writeq_t] of writeq_entry_t;
  pipe_valid : array [slice_t] of boolean;
  pipe : array [slice_t] of request_t;
  owed : array [slice_t] of array [line_t] of array [sector_t] of boolean;
  -- walk steps still to do, one per way of the slice's set
  walk : array [slice_t] of array [way_t] of boolean;
  issued : request_cnt_t;
  changes : change_cnt_t;
  -- modes of the last hand-over, the ones it moves to, and the ones the cache wants
  last : array [way_t] of mode_t;
  target : array [way_t] of mode_t;
  wanted : array [way_t] of mode_t;
  handover : boolean;

-- granules of a sector

function high(d : data_t) : boolean;
begin
  return d >= 2;
end;

function with_high(d : data_t; h : boolean) : data_t;
begin
  if h then
    return d % 2 + 2;
  end;
  return d % 2;
end;

function flip_low(d : data_t) : data_t;
begin
  if d % 2 = 1 then
    return d - 1;
  end;
  return d + 1;
end;

-- hand-over state of the partition

function walked(w : way_t) : boolean;
begin
  return handover & last[w] != SCRATCH & last[w] != target[w];
end;

function walker_busy(s : slice_t) : boolean;
begin
  return exists w : way_t do walk[s][w] end;
end;

function alloc_blocked(s : slice_t; w : way_t) : boolean;
begin
  if last[w] = SCRATCH then
    return true;
  end;
  if ALLOC_AFTER_OWN_WALK then
    return walk[s][w];
  end;
  return walked(w);
end;

function queued_to(s : slice_t; w : way_t) : boolean;
begin
  return exists sec : sector_t do exists i : queue_idx_t do
    i < quadrants[s][sec].count & quadrants[s][sec].ops[i].way = w
  end end;
end;

-- lookups

function resident(s : slice_t; l : line_t) : boolean;
begin
  return exists w : way_t do tags[s][w].valid & tags[s][w].line = l end;
end;

function way_of(s : slice_t; l : line_t) : way_t;
begin
  for w : way_t do
    if tags[s][w].valid & tags[s][w].line = l then
      return w;
    end;
  end;
  error "way_of: line not resident";
end;

function has_mshr(s : slice_t; l : line_t) : boolean;
begin
  return exists m : mshr_t do
    mshrs[s][m].state != M_FREE & mshrs[s][m].line = l
  end;
end;

function mshr_of(s : slice_t; l : line_t) : mshr_t;
begin
  for m : mshr_t do
    if mshrs[s][m].state != M_FREE & mshrs[s][m].line = l then
      return m;
    end;
  end;
  error "mshr_of: no entry";
end;

function free_mshr(s : slice_t) : boolean;
begin
  return exists m : mshr_t do mshrs[s][m].state = M_FREE end;
end;

function way_owned(s : slice_t; w : way_t) : boolean;
begin
  return exists m : mshr_t do
    mshrs[s][m].state != M_FREE & mshrs[s][m].has_way
    & mshrs[s][m].way = w
  end;
end;

function in_writeback(s : slice_t; l : line_t) : boolean;
begin
  return wb[s].valid & wb[s].line = l;
end;

function writeq_match(s : slice_t; l : line_t; sec : sector_t) : boolean;
begin
  return exists q : writeq_t do
    writeq[s][q].valid & writeq[s][q].line = l
    & writeq[s][q].sector = sec
  end;
end;

function writeq_youngest(s : slice_t; l : line_t; sec : sector_t) : writeq_t;
var found : boolean;
    y : writeq_t;
begin
  found := false;
  for q : writeq_t do
    if writeq[s][q].valid & writeq[s][q].line = l
       & writeq[s][q].sector = sec then
      found := true;
      y := q;
    end;
  end;
  assert found "writeq_youngest: no match";
  return y;
end;

-- a read is answered from the youngest queued write of its sector when that write is full
function writeq_full_match(s : slice_t; l : line_t; sec : sector_t) : boolean;
begin
  return writeq_match(s, l, sec) & writeq[s][writeq_youngest(s, l, sec)].full;
end;

function writeq_data(s : slice_t; l : line_t; sec : sector_t) : data_t;
begin
  return writeq[s][writeq_youngest(s, l, sec)].data;
end;

function writeq_older_match(s : slice_t; q : writeq_t) : boolean;
begin
  return exists p : writeq_t do
    p < q & writeq[s][p].valid
    & writeq[s][p].line = writeq[s][q].line
    & writeq[s][p].sector = writeq[s][q].sector
  end;
end;

function readq_match(s : slice_t; l : line_t; sec : sector_t) : boolean;
begin
  return exists r : readq_t do
    readq[s][r].valid & readq[s][r].line = l
    & readq[s][r].sector = sec
  end;
end;

function readq_space(s : slice_t) : boolean;
begin
  return exists r : readq_t do !readq[s][r].valid end;
end;

function writeq_space(s : slice_t) : boolean;
begin
  return exists q : writeq_t do !writeq[s][q].valid end;
end;

function dirty_line(s : slice_t; w : way_t) : boolean;
begin
  return tags[s][w].valid & exists sec : sector_t do tags[s][w].sd[sec] end;
end;

function victim_queues_ready(s : slice_t; w : way_t) : boolean;
begin
  return forall sec : sector_t do
    !(tags[s][w].valid & tags[s][w].sd[sec])
    | quadrants[s][sec].count < QUEUE_DEPTH
  end;
end;

function slice_idle(s : slice_t) : boolean;
begin
  return !pipe_valid[s] & !wb[s].valid
    & (forall m : mshr_t do mshrs[s][m].state = M_FREE end)
    & (forall sec : sector_t do quadrants[s][sec].count = 0 end)
    & (forall r : readq_t do !readq[s][r].valid end)
    & (forall q : writeq_t do !writeq[s][q].valid end)
    & !walker_busy(s);
end;

function quiescent() : boolean;
begin
  return issued = MAX_REQUESTS & !handover & wanted = last
    & forall s : slice_t do slice_idle(s) end;
end;

-- an allocating request of a class with no usable way is handled as non-allocating

function allocates(s : slice_t; r : request_t) : boolean;
begin
  return r.alloc & exists w : way_t do !alloc_blocked(s, w) end;
end;

-- request classification at the tag lookup

function classify(s : slice_t; r : request_t) : action_t;
var w : way_t;
    m : mshr_t;
begin
  if has_mshr(s, r.line) then
    m := mshr_of(s, r.line);
    if mshrs[s][m].state = M_DRAIN then
      return A_WAIT;
    end;
    if !JOIN_EVERY_SECTOR & resident(s, r.line) then
      w := way_of(s, r.line);
      if tags[s][w].sv[r.sector] then
        return A_HIT;
      end;
    end;
    return A_JOIN;
  end;

  if resident(s, r.line) then
    w := way_of(s, r.line);
    if tags[s][w].sv[r.sector] then
      return A_HIT;
    end;
    if walk[s][w] then
      return A_WAIT;
    end;
    if r.alloc | r.op = AMO | in_writeback(s, r.line) then
      return A_SECTOR_MISS;
    end;
    return A_DIRECT;
  end;

  if allocates(s, r) then
    return A_LINE_MISS;
  end;
  if (r.op = AMO & !SPLIT_NOALLOC_ATOMIC) | in_writeback(s, r.line) then
    return A_NOALLOC_ENTRY;
  end;
  return A_DIRECT;
end;

-- resources a lookup needs before it leaves the pipeline

function direct_ready(s : slice_t; r : request_t) : boolean;
begin
  if r.op = RD then
    if writeq_match(s, r.line, r.sector) then
      -- partial match: the write is promoted and the read waits for it
      return writeq_full_match(s, r.line, r.sector);
    end;
    return readq_space(s);
  elsif r.op = AMO then
    return !writeq_match(s, r.line, r.sector) & readq_space(s);
  else
    return writeq_space(s);
  end;
end;

function lookup_ready(s : slice_t; r : request_t; a : action_t) : boolean;
begin
  switch a
  case A_HIT:
    return quadrants[s][r.sector].count < QUEUE_DEPTH;
  case A_JOIN:
    return mshrs[s][mshr_of(s, r.line)].count < NUM_TARGETS;
  case A_SECTOR_MISS:
    return free_mshr(s);
  case A_NOALLOC_ENTRY:
    return free_mshr(s);
  case A_LINE_MISS:
    -- victim readiness is checked per way in the rule
    return free_mshr(s);
  case A_DIRECT:
    return direct_ready(s, r);
  case A_WAIT:
    return false;
  end;
  return false;
end;

function victim_ok(s : slice_t; w : way_t) : boolean;
begin
  return !alloc_blocked(s, w) & !way_owned(s, w)
    & (!dirty_line(s, w) | (!wb[s].valid & victim_queues_ready(s, w)));
end;

-- oracle at arrival

procedure arrive(s : slice_t; var r : request_t);
var d : data_t;
begin
  d := oracle[s][r.line][r.sector];
  switch r.op
  case RD:
    r.expect := d;
  case WRF:
    r.wdata := 3 - d;
    oracle[s][r.line][r.sector] := r.wdata;
  case WRP:
    r.wdata := with_high(0, !high(d));
    oracle[s][r.line][r.sector] := with_high(d, high(r.wdata));
  case AMO:
    r.expect := d;
    oracle[s][r.line][r.sector] := flip_low(d);
  end;
end;

-- a request performed on one copy of its sector

procedure perform(r : request_t; var d : data_t);
begin
  switch r.op
  case RD:
    assert d = r.expect "read returns the latest write";
  case WRF:
    d := r.wdata;
  case WRP:
    d := with_high(d, high(r.wdata));
  case AMO:
    assert d = r.expect "atomic sees the latest write";
    d := flip_low(d);
  end;
end;

procedure queue_push(s : slice_t; sec : sector_t; op : qop_t);
begin
  assert quadrants[s][sec].count < QUEUE_DEPTH "quadrant queue overflow";
  quadrants[s][sec].ops[quadrants[s][sec].count] := op;
  quadrants[s][sec].count := quadrants[s][sec].count + 1;
end;

procedure readq_push(s : slice_t; e : readq_entry_t);
var done : boolean;
begin
  done := false;
  for q : readq_t do
    if !done & !readq[s][q].valid then
      readq[s][q] := e;
      done := true;
    end;
  end;
  assert done "read queue overflow";
end;

-- writes are never merged, every write takes a slot of its own
procedure writeq_push(s : slice_t; l : line_t; sec : sector_t; full : boolean; d : data_t);
var done : boolean;
begin
  done := false;
  for q : writeq_t do
    if !done & !writeq[s][q].valid then
      writeq[s][q].valid := true;
      writeq[s][q].line := l;
      writeq[s][q].sector := sec;
      writeq[s][q].full := full;
      if full then
        writeq[s][q].data := d;
      else
        writeq[s][q].data := with_high(0, high(d));
      end;
      done := true;
    end;
  end;
  assert done "write queue overflow";
end;

-- data of a sector that no tag or queued access refers to is dead
procedure collect(s : slice_t; w : way_t; sec : sector_t);
begin
  if !(tags[s][w].valid & tags[s][w].sv[sec])
     & !(exists i : queue_idx_t do
           i < quadrants[s][sec].count & quadrants[s][sec].ops[i].way = w
         end) then
    undefine cache[s][w][sec];
  end;
end;

procedure clear_mshr(s : slice_t; m : mshr_t);
begin
  undefine mshrs[s][m];
  mshrs[s][m].state := M_FREE;
end;

procedure open_mshr(s : slice_t; m : mshr_t; r : request_t; has_way : boolean; w : way_t);
begin
  undefine mshrs[s][m];
  mshrs[s][m].state := M_WAIT;
  mshrs[s][m].line := r.line;
  mshrs[s][m].has_way := has_way;
  if has_way then
    mshrs[s][m].way := w;
  end;
  for sec : sector_t do
    mshrs[s][m].fetch[sec] := F_NONE;
    mshrs[s][m].modified[sec] := false;
  end;
  mshrs[s][m].fetch[r.sector] := F_NEED;
  mshrs[s][m].count := 1;
  mshrs[s][m].targets[0] := r;
end;

function first_free_mshr(s : slice_t) : mshr_t;
begin
  for m : mshr_t do
    if mshrs[s][m].state = M_FREE then
      return m;
    end;
  end;
  error "no free entry";
end;

-- a dirty victim line goes to the write-back buffer, its reads queued behind earlier hits
procedure evict(s : slice_t; w : way_t);
var op : qop_t;
    l : line_t;
begin
  if dirty_line(s, w) then
    assert !wb[s].valid "write-back buffer overflow";
    l := tags[s][w].line;
    undefine wb[s];
    wb[s].valid := true;
    wb[s].line := l;
    for sec : sector_t do
      wb[s].need[sec] := tags[s][w].sd[sec];
      wb[s].have[sec] := false;
      if tags[s][w].sd[sec] then
        assert !owed[s][l][sec] "dirty sector written back twice";
        owed[s][l][sec] := true;
        undefine op;
        op.kind := Q_VICTIM;
        op.way := w;
        queue_push(s, sec, op);
      end;
    end;
  end;
  undefine tags[s][w];
  tags[s][w].valid := false;
end;

procedure retire_check(s : slice_t; m : mshr_t);
var r : request_t;
begin
  for i : target_idx_t do
    if i < mshrs[s][m].count then
      r := mshrs[s][m].targets[i];
      if mshrs[s][m].fetch[r.sector] != F_HAVE then
        -- leftover contents of the fill buffer
        mshrs[s][m].buf[r.sector] := 0;
      end;
      perform(r, mshrs[s][m].buf[r.sector]);
      if r.op != RD then
        mshrs[s][m].modified[r.sector] := true;
      end;
    end;
  end;
end;

-- one start reaches the walkers of both slices, and a walker that is still busy ignores
-- it, as the walker of a single cache does

procedure begin_handover();
begin
  target := wanted;
  handover := true;
  for s : slice_t do
    if !walker_busy(s) then
      for w : way_t do
        walk[s][w] := last[w] != SCRATCH & last[w] != target[w];
      end;
    end;
  end;
end;

function handover_can_end() : boolean;
begin
  if END_ON_ONE_WALK then
    return exists s : slice_t do !walker_busy(s) & !wb[s].valid end;
  end;
  return forall s : slice_t do
    !walker_busy(s) & !wb[s].valid
    & (END_WITH_QUEUED_FILL | forall w : way_t do !walked(w) | !queued_to(s, w) end)
  end;
end;

startstate
begin
  for s : slice_t do
    for l : line_t do
      for sec : sector_t do
        oracle[s][l][sec] := 0;
        dram[s][l][sec] := 0;
        owed[s][l][sec] := false;
      end;
    end;
    for w : way_t do
      undefine tags[s][w];
      tags[s][w].valid := false;
      undefine cache[s][w];
      walk[s][w] := false;
    end;
    for sec : sector_t do
      undefine quadrants[s][sec];
      quadrants[s][sec].count := 0;
    end;
    for m : mshr_t do
      clear_mshr(s, m);
    end;
    undefine wb[s];
    wb[s].valid := false;
    for q : readq_t do
      undefine readq[s][q];
      readq[s][q].valid := false;
    end;
    for q : writeq_t do
      undefine writeq[s][q];
      writeq[s][q].valid := false;
    end;
    pipe_valid[s] := false;
    undefine pipe[s];
  end;
  issued := 0;
  changes := 0;
  for w : way_t do
    last[w] := CPU;
    wanted[w] := CPU;
  end;
  undefine target;
  handover := false;
end;

-- tag lookup, the point of arrival

function ready(s : slice_t; r : request_t; w : way_t) : boolean;
var a : action_t;
begin
  a := classify(s, r);
  return lookup_ready(s, r, a) & (a != A_LINE_MISS | victim_ok(s, w));
end;

-- a line miss fires once per usable victim, everything else once
function victim_choice(s : slice_t; r : request_t; w : way_t) : boolean;
begin
  return classify(s, r) != A_LINE_MISS | victim_ok(s, w)
    | !(exists v : way_t do victim_ok(s, v) end);
end;

procedure lookup(s : slice_t; req : request_t; victim : way_t);
var r : request_t;
    w : way_t;
    m : mshr_t;
    op : qop_t;
    e : readq_entry_t;
    d : data_t;
begin
  r := req;
  switch classify(s, r)
  case A_HIT:
    arrive(s, r);
    w := way_of(s, r.line);
    if r.op != RD then
      tags[s][w].sd[r.sector] := true;
    end;
    undefine op;
    op.kind := Q_HIT;
    op.way := w;
    op.req := r;
    queue_push(s, r.sector, op);

  case A_JOIN:
    arrive(s, r);
    m := mshr_of(s, r.line);
    mshrs[s][m].targets[mshrs[s][m].count] := r;
    mshrs[s][m].count := mshrs[s][m].count + 1;
    if mshrs[s][m].fetch[r.sector] = F_NONE
       & !(JOIN_EVERY_SECTOR & resident(s, r.line)
           & tags[s][way_of(s, r.line)].sv[r.sector]) then
      mshrs[s][m].fetch[r.sector] := F_NEED;
    end;

  case A_SECTOR_MISS:
    arrive(s, r);
    open_mshr(s, first_free_mshr(s), r, true, way_of(s, r.line));

  case A_LINE_MISS:
    arrive(s, r);
    evict(s, victim);
    tags[s][victim].valid := true;
    tags[s][victim].line := r.line;
    for sec : sector_t do
      tags[s][victim].sv[sec] := false;
      tags[s][victim].sd[sec] := false;
    end;
    for sec : sector_t do
      collect(s, victim, sec);
    end;
    open_mshr(s, first_free_mshr(s), r, true, victim);

  case A_NOALLOC_ENTRY:
    arrive(s, r);
    undefine w;
    open_mshr(s, first_free_mshr(s), r, false, w);

  case A_DIRECT:
    arrive(s, r);
    switch r.op
    case RD:
      if writeq_full_match(s, r.line, r.sector) then
        d := writeq_data(s, r.line, r.sector);
        perform(r, d);
      else
        undefine e;
        e.valid := true;
        e.line := r.line;
        e.sector := r.sector;
        e.to_mshr := false;
        e.req := r;
        readq_push(s, e);
      end;
    case WRF:
      writeq_push(s, r.line, r.sector, true, r.wdata);
    case WRP:
      writeq_push(s, r.line, r.sector, false, r.wdata);
    case AMO:
      -- rejected rule: a dram read, then a dram write of the result
      undefine e;
      e.valid := true;
      e.line := r.line;
      e.sector := r.sector;
      e.to_mshr := false;
      e.req := r;
      readq_push(s, e);
    end;

  else
    error "lookup without resources";
  end;
end;

-- ports: a request that cannot proceed holds its slice's pipeline

function make_request(o : op_t; l : line_t; sec : sector_t; a : boolean) : request_t;
var r : request_t;
begin
  undefine r;
  r.op := o;
  r.line := l;
  r.sector := sec;
  r.alloc := a;
  return r;
end;

ruleset s : slice_t; o : op_t; l : line_t; sec : sector_t; a : boolean; w : way_t do
  rule "issue"
    !pipe_valid[s] & issued < MAX_REQUESTS & (ALL_OPS | o = RD | o = WRF)
    & victim_choice(s, make_request(o, l, sec, a), w)
  ==>
  var r : request_t;
  begin
    r := make_request(o, l, sec, a);
    issued := issued + 1;
    if ready(s, r, w) then
      lookup(s, r, w);
    else
      pipe[s] := r;
      pipe_valid[s] := true;
    end;
  end;
end;

ruleset s : slice_t; w : way_t do
  rule "lookup"
    pipe_valid[s] & ready(s, pipe[s], w)
    & victim_choice(s, pipe[s], w)
  ==>
  begin
    lookup(s, pipe[s], w);
    pipe_valid[s] := false;
    undefine pipe[s];
  end;
end;

-- the quadrant takes the head of either slice's queue, each queue in order

ruleset s : slice_t; sec : sector_t do
  rule "quadrant"
    quadrants[s][sec].count > 0
  ==>
  var op : qop_t;
  begin
    op := quadrants[s][sec].ops[0];
    assert last[op.way] != SCRATCH "cache access to a scratchpad row";
    switch op.kind
    case Q_HIT:
      perform(op.req, cache[s][op.way][sec]);
    case Q_VICTIM:
      assert wb[s].valid & wb[s].need[sec] & !wb[s].have[sec]
        "unexpected victim read";
      wb[s].data[sec] := cache[s][op.way][sec];
      wb[s].have[sec] := true;
    case Q_FILL:
      cache[s][op.way][sec] := op.data;
    end;
    for i : queue_idx_t do
      if i + 1 < quadrants[s][sec].count then
        quadrants[s][sec].ops[i] := quadrants[s][sec].ops[i + 1];
      end;
    end;
    quadrants[s][sec].count := quadrants[s][sec].count - 1;
    undefine quadrants[s][sec].ops[quadrants[s][sec].count];
    collect(s, op.way, sec);
  end;
end;

-- miss handling

ruleset s : slice_t; m : mshr_t; sec : sector_t do
  rule "fetch"
    mshrs[s][m].state = M_WAIT & mshrs[s][m].fetch[sec] = F_NEED
    & (FETCH_SKIPS_WRITEBACK | !in_writeback(s, mshrs[s][m].line)
       | !wb[s].need[sec] | wb[s].have[sec])
    & (writeq_full_match(s, mshrs[s][m].line, sec)
       | (!writeq_match(s, mshrs[s][m].line, sec) & readq_space(s)))
  ==>
  var e : readq_entry_t;
      l : line_t;
  begin
    l := mshrs[s][m].line;
    if !FETCH_SKIPS_WRITEBACK & in_writeback(s, l) & wb[s].need[sec] then
      mshrs[s][m].buf[sec] := wb[s].data[sec];
      mshrs[s][m].fetch[sec] := F_HAVE;
    elsif writeq_full_match(s, l, sec) then
      mshrs[s][m].buf[sec] := writeq_data(s, l, sec);
      mshrs[s][m].fetch[sec] := F_HAVE;
    else
      undefine e;
      e.valid := true;
      e.line := l;
      e.sector := sec;
      e.to_mshr := true;
      e.mshr := m;
      readq_push(s, e);
      mshrs[s][m].fetch[sec] := F_ISSUED;
    end;
  end;
end;

ruleset s : slice_t; m : mshr_t do
  rule "retire allocating entry"
    mshrs[s][m].state = M_WAIT & mshrs[s][m].has_way
    & (forall sec : sector_t do
         mshrs[s][m].fetch[sec] != F_NEED & mshrs[s][m].fetch[sec] != F_ISSUED
       end)
    & (forall sec : sector_t do
         (mshrs[s][m].fetch[sec] = F_NONE & !JOIN_EVERY_SECTOR)
         | quadrants[s][sec].count < QUEUE_DEPTH
       end)
  ==>
  var w : way_t;
      op : qop_t;
      written : boolean;
  begin
    w := mshrs[s][m].way;
    assert tags[s][w].valid & tags[s][w].line = mshrs[s][m].line
      "entry lost its way";
    retire_check(s, m);
    for sec : sector_t do
      written := mshrs[s][m].fetch[sec] = F_HAVE;
      if JOIN_EVERY_SECTOR then
        written := written
          | exists i : target_idx_t do
              i < mshrs[s][m].count & mshrs[s][m].targets[i].sector = sec
            end;
      end;
      if written then
        undefine op;
        op.kind := Q_FILL;
        op.way := w;
        op.data := mshrs[s][m].buf[sec];
        queue_push(s, sec, op);
        tags[s][w].sv[sec] := true;
        tags[s][w].sd[sec] := tags[s][w].sd[sec] | mshrs[s][m].modified[sec];
      end;
    end;
    clear_mshr(s, m);
  end;

  rule "apply non-allocating entry"
    mshrs[s][m].state = M_WAIT & !mshrs[s][m].has_way
    & (forall sec : sector_t do
         mshrs[s][m].fetch[sec] != F_NEED & mshrs[s][m].fetch[sec] != F_ISSUED
       end)
  ==>
  begin
    retire_check(s, m);
    mshrs[s][m].state := M_DRAIN;
    for i : target_idx_t do
      undefine mshrs[s][m].targets[i];
    end;
    mshrs[s][m].count := 0;
  end;
end;

ruleset s : slice_t; m : mshr_t; sec : sector_t do
  rule "drain non-allocating entry"
    mshrs[s][m].state = M_DRAIN & mshrs[s][m].modified[sec]
    & (DRAIN_PASSES_WRITEBACK | !in_writeback(s, mshrs[s][m].line)
       | !wb[s].need[sec])
    & writeq_space(s)
  ==>
  begin
    writeq_push(s, mshrs[s][m].line, sec, true, mshrs[s][m].buf[sec]);
    mshrs[s][m].modified[sec] := false;
  end;
end;

ruleset s : slice_t; m : mshr_t do
  rule "free non-allocating entry"
    mshrs[s][m].state = M_DRAIN
    & (forall sec : sector_t do !mshrs[s][m].modified[sec] end)
  ==>
  begin
    clear_mshr(s, m);
  end;
end;

-- write-back buffer

ruleset s : slice_t; sec : sector_t do
  rule "write back"
    wb[s].valid & wb[s].need[sec] & wb[s].have[sec] & writeq_space(s)
  ==>
  begin
    assert owed[s][wb[s].line][sec] "write-back of a sector not owed";
    owed[s][wb[s].line][sec] := false;
    writeq_push(s, wb[s].line, sec, true, wb[s].data[sec]);
    wb[s].need[sec] := false;
    wb[s].have[sec] := false;
    undefine wb[s].data[sec];
  end;
end;

ruleset s : slice_t do
  rule "free write-back entry"
    wb[s].valid & (forall sec : sector_t do !wb[s].need[sec] end)
  ==>
  begin
    undefine wb[s];
    wb[s].valid := false;
  end;
end;

-- each slice's own channel, any order except between accesses to one sector

ruleset s : slice_t; q : readq_t do
  rule "dram read"
    readq[s][q].valid
    & (readq[s][q].to_mshr | readq[s][q].req.op != AMO | writeq_space(s))
  ==>
  var e : readq_entry_t;
      d : data_t;
  begin
    e := readq[s][q];
    undefine readq[s][q];
    readq[s][q].valid := false;
    if e.to_mshr then
      assert mshrs[s][e.mshr].state = M_WAIT & mshrs[s][e.mshr].line = e.line
        & mshrs[s][e.mshr].fetch[e.sector] = F_ISSUED "unexpected fill";
      mshrs[s][e.mshr].buf[e.sector] := dram[s][e.line][e.sector];
      mshrs[s][e.mshr].fetch[e.sector] := F_HAVE;
    elsif e.req.op = AMO then
      -- rejected rule: the result is queued as a write
      d := dram[s][e.line][e.sector];
      perform(e.req, d);
      writeq_push(s, e.line, e.sector, true, d);
    else
      d := dram[s][e.line][e.sector];
      perform(e.req, d);
    end;
  end;
end;

ruleset s : slice_t; q : writeq_t do
  rule "dram write"
    writeq[s][q].valid
    & (WRITE_PASSES_READ
       | !readq_match(s, writeq[s][q].line, writeq[s][q].sector))
    & (WRITES_PASS_WRITES | !writeq_older_match(s, q))
  ==>
  begin
    if writeq[s][q].full then
      dram[s][writeq[s][q].line][writeq[s][q].sector]
        := writeq[s][q].data;
    else
      dram[s][writeq[s][q].line][writeq[s][q].sector]
        := with_high(dram[s][writeq[s][q].line][writeq[s][q].sector], high(writeq[s][q].data));
    end;
    for p : writeq_t do
      if p >= q & p + 1 < NUM_WRITEQ then
        writeq[s][p] := writeq[s][p + 1];
      end;
    end;
    undefine writeq[s][NUM_WRITEQ - 1];
    writeq[s][NUM_WRITEQ - 1].valid := false;
  end;
end;

-- frame start giving one way a new owner; during a hand-over a class change waits for
-- its end and a move to or from the scratchpad is kept back

ruleset w : way_t; m : mode_t do
  rule "frame start"
    changes < MAX_CHANGES & m != wanted[w] & (CLASS_CHANGES | m = SCRATCH)
  ==>
  begin
    changes := changes + 1;
    if handover & !(SPLIT_DURING_ONE_WALK & exists s : slice_t do !walker_busy(s) end) then
      if (m = SCRATCH) = (wanted[w] = SCRATCH) then
        wanted[w] := m;
      end;
    else
      wanted[w] := m;
      if handover then
        begin_handover();
      end;
    end;
  end;
end;

-- ratio decision, waiting while a hand-over runs

ruleset w : way_t; m : mode_t do
  rule "ratio decision"
    CLASS_CHANGES & changes < MAX_CHANGES & m != SCRATCH & wanted[w] != SCRATCH & m != wanted[w]
    & (!handover | (RATIO_DURING_ONE_WALK & exists s : slice_t do !walker_busy(s) end))
  ==>
  begin
    changes := changes + 1;
    wanted[w] := m;
    if handover then
      begin_handover();
    end;
  end;
end;

rule "walk start"
  !handover & wanted != last
==>
begin
  begin_handover();
end;

-- one walk step per slice and way, in any order

ruleset s : slice_t; w : way_t do
  rule "walk step"
    walk[s][w] & !way_owned(s, w)
    & (!dirty_line(s, w) | (!wb[s].valid & victim_queues_ready(s, w)))
  ==>
  begin
    if tags[s][w].valid then
      evict(s, w);
    end;
    for sec : sector_t do
      collect(s, w, sec);
    end;
    walk[s][w] := false;
  end;
end;

rule "hand-over end"
  handover & handover_can_end()
==>
begin
  for s : slice_t do
    for w : way_t do
      if walked(w) then
        assert !tags[s][w].valid & !way_owned(s, w)
          "a walked way still holds a line at the end of the hand-over";
      end;
    end;
  end;
  last := target;
  undefine target;
  handover := false;
end;

rule "all done"
  quiescent()
==>
begin
end;

-- properties

invariant "one entry per line"
  forall s : slice_t do forall m : mshr_t do forall n : mshr_t do
    m = n | mshrs[s][m].state = M_FREE | mshrs[s][n].state = M_FREE
    | mshrs[s][m].line != mshrs[s][n].line
  end end end;

invariant "one way per line"
  forall s : slice_t do forall v : way_t do forall w : way_t do
    v = w | !tags[s][v].valid | !tags[s][w].valid
    | tags[s][v].line != tags[s][w].line
  end end end;

invariant "entry owns a resident line"
  forall s : slice_t do forall m : mshr_t do
    mshrs[s][m].state = M_FREE | !mshrs[s][m].has_way
    | (tags[s][mshrs[s][m].way].valid
       & tags[s][mshrs[s][m].way].line = mshrs[s][m].line)
  end end;

invariant "scratchpad ways hold nothing of either slice"
  forall s : slice_t do forall w : way_t do
    last[w] != SCRATCH
    | (!tags[s][w].valid & !way_owned(s, w) & !queued_to(s, w))
  end end;

invariant "dirty sectors owed exactly when buffered"
  forall s : slice_t do forall l : line_t do forall sec : sector_t do
    owed[s][l][sec] = (wb[s].valid & wb[s].line = l & wb[s].need[sec])
  end end end;

invariant "memory holds the latest writes when idle"
  !quiescent()
  | forall s : slice_t do forall l : line_t do forall sec : sector_t do
      (resident(s, l) & tags[s][way_of(s, l)].sv[sec]
       & cache[s][way_of(s, l)][sec] = oracle[s][l][sec]
       & (tags[s][way_of(s, l)].sd[sec]
          | dram[s][l][sec] = oracle[s][l][sec]))
      | (!(resident(s, l) & tags[s][way_of(s, l)].sv[sec])
         & dram[s][l][sec] = oracle[s][l][sec])
    end end end;
