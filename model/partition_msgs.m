const
  NUM_LINES : 3;
  NUM_WAYS : 2;
  NUM_SECTORS : 2;
  NUM_MSHR : 2;
  NUM_TARGETS : 2;
  NUM_READQ : 2;
  NUM_WRITEQ : 2;
  QUEUE_DEPTH : 2;
  MAX_REQUESTS : 3;

  -- rejected rules, each of which must fail when set
  JOIN_EVERY_SECTOR : false;
  SPLIT_NOALLOC_ATOMIC : false;
  FETCH_SKIPS_WRITEBACK : false;
  WRITE_PASSES_READ : false;
  DRAIN_PASSES_WRITEBACK : false;
  WRITES_PASS_WRITES : false;

type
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

  -- a sector is two granules of one bit
  data_t : record
    lo : boolean;
    hi : boolean;
  end;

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

  walk_state_t : enum { W_IDLE, W_PENDING, W_DONE };

var
  oracle : array [line_t] of array [sector_t] of data_t;
  dram : array [line_t] of array [sector_t] of data_t;
  tags : array [way_t] of tag_t;
  cache : array [way_t] of array [sector_t] of data_t;
  quadrants : array [sector_t] of quadrant_t;
  mshrs : array [mshr_t] of mshr_entry_t;
  wb : writeback_t;
  readq : array [readq_t] of readq_entry_t;
  -- oldest first, valid entries packed at the low indices
  writeq : array [writeq_t] of writeq_entry_t;
  pipe_valid : boolean;
  pipe : request_t;
  issued : request_cnt_t;
  walk_state : walk_state_t;
  walk_way : way_t;
  owed : array [line_t] of array [sector_t] of boolean;

-- lookups

function resident(l : line_t) : boolean;
begin
  return exists w : way_t do tags[w].valid & tags[w].line = l end;
end;

function way_of(l : line_t) : way_t;
begin
  for w : way_t do
    if tags[w].valid & tags[w].line = l then
      return w;
    end;
  end;
  error "way_of: line not resident";
end;

function has_mshr(l : line_t) : boolean;
begin
  return exists m : mshr_t do mshrs[m].state != M_FREE & mshrs[m].line = l end;
end;

function mshr_of(l : line_t) : mshr_t;
begin
  for m : mshr_t do
    if mshrs[m].state != M_FREE & mshrs[m].line = l then
      return m;
    end;
  end;
  error "mshr_of: no entry";
end;

function free_mshr() : boolean;
begin
  return exists m : mshr_t do mshrs[m].state = M_FREE end;
end;

function way_owned(w : way_t) : boolean;
begin
  return exists m : mshr_t do
    mshrs[m].state != M_FREE & mshrs[m].has_way & mshrs[m].way = w
  end;
end;

function in_writeback(l : line_t) : boolean;
begin
  return wb.valid & wb.line = l;
end;

function writeq_match(l : line_t; s : sector_t) : boolean;
begin
  return exists q : writeq_t do
    writeq[q].valid & writeq[q].line = l & writeq[q].sector = s
  end;
end;

function writeq_youngest(l : line_t; s : sector_t) : writeq_t;
var found : boolean;
    y : writeq_t;
begin
  found := false;
  for q : writeq_t do
    if writeq[q].valid & writeq[q].line = l & writeq[q].sector = s then
      found := true;
      y := q;
    end;
  end;
  assert found "writeq_youngest: no match";
  return y;
end;

-- a read is answered from the youngest queued write of its sector when that write is full
function writeq_full_match(l : line_t; s : sector_t) : boolean;
begin
  return writeq_match(l, s) & writeq[writeq_youngest(l, s)].full;
end;

function writeq_data(l : line_t; s : sector_t) : data_t;
begin
  return writeq[writeq_youngest(l, s)].data;
end;

function writeq_older_match(q : writeq_t) : boolean;
begin
  return exists p : writeq_t do
    p < q & writeq[p].valid & writeq[p].line = writeq[q].line
    & writeq[p].sector = writeq[q].sector
  end;
end;

function readq_match(l : line_t; s : sector_t) : boolean;
begin
  return exists r : readq_t do
    readq[r].valid & readq[r].line = l & readq[r].sector = s
  end;
end;

function readq_space() : boolean;
begin
  return exists r : readq_t do !readq[r].valid end;
end;

function writeq_space() : boolean;
begin
  return exists q : writeq_t do !writeq[q].valid end;
end;

function dirty_line(w : way_t) : boolean;
begin
  return tags[w].valid & exists s : sector_t do tags[w].sd[s] end;
end;

function victim_queues_ready(w : way_t) : boolean;
begin
  return forall s : sector_t do
    !(tags[w].valid & tags[w].sd[s]) | quadrants[s].count < QUEUE_DEPTH
  end;
end;

function walk_blocks(w : way_t) : boolean;
begin
  return walk_state != W_IDLE & walk_way = w;
end;

function quiescent() : boolean;
begin
  return issued = MAX_REQUESTS & !pipe_valid & !wb.valid
    & (forall m : mshr_t do mshrs[m].state = M_FREE end)
    & (forall s : sector_t do quadrants[s].count = 0 end)
    & (forall r : readq_t do !readq[r].valid end)
    & (forall q : writeq_t do !writeq[q].valid end);
end;

-- request classification at the tag lookup

function classify(r : request_t) : action_t;
var w : way_t;
    m : mshr_t;
begin
  if has_mshr(r.line) then
    m := mshr_of(r.line);
    if mshrs[m].state = M_DRAIN then
      return A_WAIT;
    end;
    if !JOIN_EVERY_SECTOR & resident(r.line) then
      w := way_of(r.line);
      if tags[w].sv[r.sector] then
        return A_HIT;
      end;
    end;
    return A_JOIN;
  end;

  if resident(r.line) then
    w := way_of(r.line);
    if tags[w].sv[r.sector] then
      return A_HIT;
    end;
    if walk_blocks(w) then
      return A_WAIT;
    end;
    if r.alloc | r.op = AMO | in_writeback(r.line) then
      return A_SECTOR_MISS;
    end;
    return A_DIRECT;
  end;

  if r.alloc then
    return A_LINE_MISS;
  end;
  if (r.op = AMO & !SPLIT_NOALLOC_ATOMIC) | in_writeback(r.line) then
    return A_NOALLOC_ENTRY;
  end;
  return A_DIRECT;
end;

-- resources a lookup needs before it leaves the pipeline

function direct_ready(r : request_t) : boolean;
begin
  if r.op = RD then
    if writeq_match(r.line, r.sector) then
      -- partial match: the write is promoted and the read waits for it
      return writeq_full_match(r.line, r.sector);
    end;
    return readq_space();
  elsif r.op = AMO then
    return !writeq_match(r.line, r.sector) & readq_space();
  else
    return writeq_space();
  end;
end;

function lookup_ready(r : request_t; a : action_t) : boolean;
var w : way_t;
begin
  switch a
  case A_HIT:
    return quadrants[r.sector].count < QUEUE_DEPTH;
  case A_JOIN:
    return mshrs[mshr_of(r.line)].count < NUM_TARGETS;
  case A_SECTOR_MISS:
    return free_mshr();
  case A_NOALLOC_ENTRY:
    return free_mshr();
  case A_LINE_MISS:
    -- victim readiness is checked per way in the rule
    return free_mshr();
  case A_DIRECT:
    return direct_ready(r);
  case A_WAIT:
    return false;
  end;
  return false;
end;

function victim_ok(w : way_t) : boolean;
begin
  return !walk_blocks(w) & !way_owned(w)
    & (!dirty_line(w) | (!wb.valid & victim_queues_ready(w)));
end;

-- oracle at arrival

procedure arrive(var r : request_t);
var d : data_t;
begin
  d := oracle[r.line][r.sector];
  switch r.op
  case RD:
    r.expect := d;
  case WRF:
    r.wdata.lo := !d.lo;
    r.wdata.hi := !d.hi;
    oracle[r.line][r.sector] := r.wdata;
  case WRP:
    r.wdata.hi := !d.hi;
    oracle[r.line][r.sector].hi := r.wdata.hi;
  case AMO:
    r.expect := d;
    oracle[r.line][r.sector].lo := !d.lo;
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
    d.hi := r.wdata.hi;
  case AMO:
    assert d = r.expect "atomic sees the latest write";
    d.lo := !d.lo;
  end;
end;

procedure queue_push(s : sector_t; op : qop_t);
begin
  assert quadrants[s].count < QUEUE_DEPTH "quadrant queue overflow";
  quadrants[s].ops[quadrants[s].count] := op;
  quadrants[s].count := quadrants[s].count + 1;
end;

procedure readq_push(e : readq_entry_t);
var done : boolean;
begin
  done := false;
  for q : readq_t do
    if !done & !readq[q].valid then
      readq[q] := e;
      done := true;
    end;
  end;
  assert done "read queue overflow";
end;

-- writes are never merged, every write takes a slot of its own
procedure writeq_push(l : line_t; s : sector_t; full : boolean; d : data_t);
var done : boolean;
begin
  done := false;
  for q : writeq_t do
    if !done & !writeq[q].valid then
      writeq[q].valid := true;
      writeq[q].line := l;
      writeq[q].sector := s;
      writeq[q].full := full;
      if full then
        writeq[q].data := d;
      else
        writeq[q].data.hi := d.hi;
      end;
      done := true;
    end;
  end;
  assert done "write queue overflow";
end;

-- data of a sector that no tag or queued access refers to is dead
procedure collect(w : way_t; s : sector_t);
begin
  if !(tags[w].valid & tags[w].sv[s])
     & !(exists i : queue_idx_t do
           i < quadrants[s].count & quadrants[s].ops[i].way = w
         end) then
    undefine cache[w][s];
  end;
end;

procedure clear_mshr(m : mshr_t);
begin
  undefine mshrs[m];
  mshrs[m].state := M_FREE;
end;

procedure open_mshr(m : mshr_t; r : request_t; has_way : boolean; w : way_t);
begin
  undefine mshrs[m];
  mshrs[m].state := M_WAIT;
  mshrs[m].line := r.line;
  mshrs[m].has_way := has_way;
  if has_way then
    mshrs[m].way := w;
  end;
  for s : sector_t do
    mshrs[m].fetch[s] := F_NONE;
    mshrs[m].modified[s] := false;
  end;
  mshrs[m].fetch[r.sector] := F_NEED;
  mshrs[m].count := 1;
  mshrs[m].targets[0] := r;
end;

function first_free_mshr() : mshr_t;
begin
  for m : mshr_t do
    if mshrs[m].state = M_FREE then
      return m;
    end;
  end;
  error "no free entry";
end;

-- a dirty victim line goes to the write-back buffer, its reads queued behind earlier hits
procedure evict(w : way_t);
var op : qop_t;
begin
  if dirty_line(w) then
    assert !wb.valid "write-back buffer overflow";
    undefine wb;
    wb.valid := true;
    wb.line := tags[w].line;
    for s : sector_t do
      wb.need[s] := tags[w].sd[s];
      wb.have[s] := false;
      if tags[w].sd[s] then
        assert !owed[wb.line][s] "dirty sector written back twice";
        owed[wb.line][s] := true;
        undefine op;
        op.kind := Q_VICTIM;
        op.way := w;
        queue_push(s, op);
      end;
    end;
  end;
  undefine tags[w];
  tags[w].valid := false;
end;

procedure retire_check(m : mshr_t);
var r : request_t;
begin
  for i : target_idx_t do
    if i < mshrs[m].count then
      r := mshrs[m].targets[i];
      if mshrs[m].fetch[r.sector] != F_HAVE then
        -- leftover contents of the fill buffer
        mshrs[m].buf[r.sector].lo := false;
        mshrs[m].buf[r.sector].hi := false;
      end;
      perform(r, mshrs[m].buf[r.sector]);
      if r.op != RD then
        mshrs[m].modified[r.sector] := true;
      end;
    end;
  end;
end;

startstate
begin
  for l : line_t do
    for s : sector_t do
      oracle[l][s].lo := false;
      oracle[l][s].hi := false;
      dram[l][s].lo := false;
      dram[l][s].hi := false;
      owed[l][s] := false;
    end;
  end;
  for w : way_t do
    undefine tags[w];
    tags[w].valid := false;
    undefine cache[w];
  end;
  for s : sector_t do
    undefine quadrants[s];
    quadrants[s].count := 0;
  end;
  for m : mshr_t do
    clear_mshr(m);
  end;
  undefine wb;
  wb.valid := false;
  for q : readq_t do
    undefine readq[q];
    readq[q].valid := false;
  end;
  for q : writeq_t do
    undefine writeq[q];
    writeq[q].valid := false;
  end;
  pipe_valid := false;
  undefine pipe;
  issued := 0;
  walk_state := W_IDLE;
  undefine walk_way;
end;

-- tag lookup, the point of arrival

function ready(r : request_t; w : way_t) : boolean;
var a : action_t;
begin
  a := classify(r);
  return lookup_ready(r, a) & (a != A_LINE_MISS | victim_ok(w));
end;

-- a line miss fires once per usable victim, everything else once
function victim_choice(r : request_t; w : way_t) : boolean;
begin
  return classify(r) != A_LINE_MISS | victim_ok(w)
    | !(exists v : way_t do victim_ok(v) end);
end;

procedure lookup(req : request_t; victim : way_t);
var r : request_t;
    w : way_t;
    m : mshr_t;
    op : qop_t;
    e : readq_entry_t;
    d : data_t;
begin
  r := req;
  switch classify(r)
  case A_HIT:
    arrive(r);
    w := way_of(r.line);
    if r.op != RD then
      tags[w].sd[r.sector] := true;
    end;
    undefine op;
    op.kind := Q_HIT;
    op.way := w;
    op.req := r;
    queue_push(r.sector, op);

  case A_JOIN:
    arrive(r);
    m := mshr_of(r.line);
    mshrs[m].targets[mshrs[m].count] := r;
    mshrs[m].count := mshrs[m].count + 1;
    if mshrs[m].fetch[r.sector] = F_NONE
       & !(JOIN_EVERY_SECTOR & resident(r.line) & tags[way_of(r.line)].sv[r.sector]) then
      mshrs[m].fetch[r.sector] := F_NEED;
    end;

  case A_SECTOR_MISS:
    arrive(r);
    open_mshr(first_free_mshr(), r, true, way_of(r.line));

  case A_LINE_MISS:
    arrive(r);
    evict(victim);
    tags[victim].valid := true;
    tags[victim].line := r.line;
    for s : sector_t do
      tags[victim].sv[s] := false;
      tags[victim].sd[s] := false;
    end;
    for s : sector_t do
      collect(victim, s);
    end;
    open_mshr(first_free_mshr(), r, true, victim);

  case A_NOALLOC_ENTRY:
    arrive(r);
    undefine w;
    open_mshr(first_free_mshr(), r, false, w);

  case A_DIRECT:
    arrive(r);
    switch r.op
    case RD:
      if writeq_full_match(r.line, r.sector) then
        d := writeq_data(r.line, r.sector);
        perform(r, d);
      else
        undefine e;
        e.valid := true;
        e.line := r.line;
        e.sector := r.sector;
        e.to_mshr := false;
        e.req := r;
        readq_push(e);
      end;
    case WRF:
      writeq_push(r.line, r.sector, true, r.wdata);
    case WRP:
      writeq_push(r.line, r.sector, false, r.wdata);
    case AMO:
      -- rejected rule: a dram read, then a dram write of the result
      undefine e;
      e.valid := true;
      e.line := r.line;
      e.sector := r.sector;
      e.to_mshr := false;
      e.req := r;
      readq_push(e);
    end;

  else
    error "lookup without resources";
  end;
end;

-- ports: a request that cannot proceed holds the pipeline

function make_request(o : op_t; l : line_t; s : sector_t; a : boolean) : request_t;
var r : request_t;
begin
  undefine r;
  r.op := o;
  r.line := l;
  r.sector := s;
  r.alloc := a;
  return r;
end;

ruleset o : op_t; l : line_t; s : sector_t; a : boolean; w : way_t do
  rule "issue"
    !pipe_valid & issued < MAX_REQUESTS
    & victim_choice(make_request(o, l, s, a), w)
  ==>
  var r : request_t;
  begin
    r := make_request(o, l, s, a);
    issued := issued + 1;
    if ready(r, w) then
      lookup(r, w);
    else
      pipe := r;
      pipe_valid := true;
    end;
  end;
end;

ruleset w : way_t do
  rule "lookup"
    pipe_valid & ready(pipe, w) & victim_choice(pipe, w)
  ==>
  begin
    lookup(pipe, w);
    pipe_valid := false;
    undefine pipe;
  end;
end;

-- quadrant queues, in order

ruleset s : sector_t do
  rule "quadrant"
    quadrants[s].count > 0
  ==>
  var op : qop_t;
  begin
    op := quadrants[s].ops[0];
    switch op.kind
    case Q_HIT:
      perform(op.req, cache[op.way][s]);
    case Q_VICTIM:
      assert wb.valid & wb.need[s] & !wb.have[s] "unexpected victim read";
      wb.data[s] := cache[op.way][s];
      wb.have[s] := true;
    case Q_FILL:
      cache[op.way][s] := op.data;
    end;
    for i : queue_idx_t do
      if i + 1 < quadrants[s].count then
        quadrants[s].ops[i] := quadrants[s].ops[i + 1];
      end;
    end;
    quadrants[s].count := quadrants[s].count - 1;
    undefine quadrants[s].ops[quadrants[s].count];
    collect(op.way, s);
  end;
end;

-- miss handling

ruleset m : mshr_t; s : sector_t do
  rule "fetch"
    mshrs[m].state = M_WAIT & mshrs[m].fetch[s] = F_NEED
    & (FETCH_SKIPS_WRITEBACK | !in_writeback(mshrs[m].line) | !wb.need[s] | wb.have[s])
    & (writeq_full_match(mshrs[m].line, s)
       | (!writeq_match(mshrs[m].line, s) & readq_space()))
  ==>
  var e : readq_entry_t;
      l : line_t;
  begin
    l := mshrs[m].line;
    if !FETCH_SKIPS_WRITEBACK & in_writeback(l) & wb.need[s] then
      mshrs[m].buf[s] := wb.data[s];
      mshrs[m].fetch[s] := F_HAVE;
    elsif writeq_full_match(l, s) then
      mshrs[m].buf[s] := writeq_data(l, s);
      mshrs[m].fetch[s] := F_HAVE;
    else
      undefine e;
      e.valid := true;
      e.line := l;
      e.sector := s;
      e.to_mshr := true;
      e.mshr := m;
      readq_push(e);
      mshrs[m].fetch[s] := F_ISSUED;
    end;
  end;
end;

ruleset m : mshr_t do
  rule "retire allocating entry"
    mshrs[m].state = M_WAIT & mshrs[m].has_way
    & (forall s : sector_t do
         mshrs[m].fetch[s] != F_NEED & mshrs[m].fetch[s] != F_ISSUED
       end)
    & (forall s : sector_t do
         (mshrs[m].fetch[s] = F_NONE & !JOIN_EVERY_SECTOR)
         | quadrants[s].count < QUEUE_DEPTH
       end)
  ==>
  var w : way_t;
      op : qop_t;
      written : boolean;
  begin
    w := mshrs[m].way;
    assert tags[w].valid & tags[w].line = mshrs[m].line "entry lost its way";
    retire_check(m);
    for s : sector_t do
      written := mshrs[m].fetch[s] = F_HAVE;
      if JOIN_EVERY_SECTOR then
        written := written
          | exists i : target_idx_t do
              i < mshrs[m].count & mshrs[m].targets[i].sector = s
            end;
      end;
      if written then
        undefine op;
        op.kind := Q_FILL;
        op.way := w;
        op.data := mshrs[m].buf[s];
        queue_push(s, op);
        tags[w].sv[s] := true;
        tags[w].sd[s] := tags[w].sd[s] | mshrs[m].modified[s];
      end;
    end;
    clear_mshr(m);
  end;

  rule "apply non-allocating entry"
    mshrs[m].state = M_WAIT & !mshrs[m].has_way
    & (forall s : sector_t do
         mshrs[m].fetch[s] != F_NEED & mshrs[m].fetch[s] != F_ISSUED
       end)
  ==>
  begin
    retire_check(m);
    mshrs[m].state := M_DRAIN;
    for i : target_idx_t do
      undefine mshrs[m].targets[i];
    end;
    mshrs[m].count := 0;
  end;
end;

ruleset m : mshr_t; s : sector_t do
  rule "drain non-allocating entry"
    mshrs[m].state = M_DRAIN & mshrs[m].modified[s]
    & (DRAIN_PASSES_WRITEBACK | !in_writeback(mshrs[m].line) | !wb.need[s])
    & writeq_space()
  ==>
  begin
    writeq_push(mshrs[m].line, s, true, mshrs[m].buf[s]);
    mshrs[m].modified[s] := false;
  end;
end;

ruleset m : mshr_t do
  rule "free non-allocating entry"
    mshrs[m].state = M_DRAIN
    & (forall s : sector_t do !mshrs[m].modified[s] end)
  ==>
  begin
    clear_mshr(m);
  end;
end;

-- write-back buffer

ruleset s : sector_t do
  rule "write back"
    wb.valid & wb.need[s] & wb.have[s] & writeq_space()
  ==>
  begin
    assert owed[wb.line][s] "write-back of a sector not owed";
    owed[wb.line][s] := false;
    writeq_push(wb.line, s, true, wb.data[s]);
    wb.need[s] := false;
    wb.have[s] := false;
    undefine wb.data[s];
  end;
end;

rule "free write-back entry"
  wb.valid & (forall s : sector_t do !wb.need[s] end)
==>
begin
  undefine wb;
  wb.valid := false;
end;

-- dram channel, any order except between accesses to one sector

ruleset q : readq_t do
  rule "dram read"
    readq[q].valid
    & (readq[q].to_mshr | readq[q].req.op != AMO
       | writeq_space())
  ==>
  var e : readq_entry_t;
      d : data_t;
  begin
    e := readq[q];
    undefine readq[q];
    readq[q].valid := false;
    if e.to_mshr then
      assert mshrs[e.mshr].state = M_WAIT & mshrs[e.mshr].line = e.line
        & mshrs[e.mshr].fetch[e.sector] = F_ISSUED "unexpected fill";
      mshrs[e.mshr].buf[e.sector] := dram[e.line][e.sector];
      mshrs[e.mshr].fetch[e.sector] := F_HAVE;
    elsif e.req.op = AMO then
      -- rejected rule: the result is queued as a write
      d := dram[e.line][e.sector];
      perform(e.req, d);
      writeq_push(e.line, e.sector, true, d);
    else
      d := dram[e.line][e.sector];
      perform(e.req, d);
    end;
  end;
end;

ruleset q : writeq_t do
  rule "dram write"
    writeq[q].valid
    & (WRITE_PASSES_READ | !readq_match(writeq[q].line, writeq[q].sector))
    & (WRITES_PASS_WRITES | !writeq_older_match(q))
  ==>
  begin
    if writeq[q].full then
      dram[writeq[q].line][writeq[q].sector] := writeq[q].data;
    else
      dram[writeq[q].line][writeq[q].sector].hi := writeq[q].data.hi;
    end;
    for p : writeq_t do
      if p >= q & p + 1 < NUM_WRITEQ then
        writeq[p] := writeq[p + 1];
      end;
    end;
    undefine writeq[NUM_WRITEQ - 1];
    writeq[NUM_WRITEQ - 1].valid := false;
  end;
end;

-- clean-and-invalidate walk of one way

ruleset w : way_t do
  rule "walk start"
    walk_state = W_IDLE
  ==>
  begin
    walk_state := W_PENDING;
    walk_way := w;
  end;
end;

rule "walk line"
  walk_state = W_PENDING & !way_owned(walk_way)
  & (!dirty_line(walk_way) | (!wb.valid & victim_queues_ready(walk_way)))
==>
begin
  if tags[walk_way].valid then
    evict(walk_way);
  end;
  for s : sector_t do
    collect(walk_way, s);
  end;
  walk_state := W_DONE;
end;

rule "all done"
  quiescent()
==>
begin
end;

-- properties

invariant "one entry per line"
  forall m : mshr_t do forall n : mshr_t do
    m = n | mshrs[m].state = M_FREE | mshrs[n].state = M_FREE
    | mshrs[m].line != mshrs[n].line
  end end;

invariant "one way per line"
  forall v : way_t do forall w : way_t do
    v = w | !tags[v].valid | !tags[w].valid | tags[v].line != tags[w].line
  end end;

invariant "entry owns a resident line"
  forall m : mshr_t do
    mshrs[m].state = M_FREE | !mshrs[m].has_way
    | (tags[mshrs[m].way].valid & tags[mshrs[m].way].line = mshrs[m].line)
  end;

invariant "walked way stays empty"
  walk_state != W_DONE | (!tags[walk_way].valid & !way_owned(walk_way));

invariant "dirty sectors owed exactly when buffered"
  forall l : line_t do forall s : sector_t do
    owed[l][s] = (wb.valid & wb.line = l & wb.need[s])
  end end;

invariant "memory holds the latest writes when idle"
  !quiescent()
  | forall l : line_t do forall s : sector_t do
      (resident(l) & tags[way_of(l)].sv[s] & cache[way_of(l)][s] = oracle[l][s]
       & (tags[way_of(l)].sd[s] | dram[l][s] = oracle[l][s]))
      | (!(resident(l) & tags[way_of(l)].sv[s]) & dram[l][s] = oracle[l][s])
    end end;
