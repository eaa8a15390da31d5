const
  NUM_LINES : 3;
  NUM_WAYS : 2;
  NUM_SECTORS : 2;
  NUM_MSHR : 2;
  NUM_TARGETS : 2;
  MAX_LOOKUPS : 5;

  -- rejected rules, each of which must fail when set
  NO_LAST_WRITE_BYPASS : false;
  NO_WRITE_STAGE_BYPASS : false;
  RETIRE_IGNORES_PIPE : false;
  RETIRE_IN_PIPE : false;

type
  line_t : scalarset(NUM_LINES);
  way_t : scalarset(NUM_WAYS);
  sector_t : scalarset(NUM_SECTORS);
  mshr_t : scalarset(NUM_MSHR);
  target_cnt_t : 0..NUM_TARGETS;
  lookup_cnt_t : 0..MAX_LOOKUPS;

  -- tag row of the set, replacement state included
  row_t : record
    valid : array [way_t] of boolean;
    line : array [way_t] of line_t;
    sv : array [way_t] of array [sector_t] of boolean;
    sd : array [way_t] of array [sector_t] of boolean;
    lru : way_t;
  end;

  mshr_entry_t : record
    valid : boolean;
    line : line_t;
    way : way_t;
    fetch : array [sector_t] of boolean;
    count : target_cnt_t;
  end;

  mshr_table_t : array [mshr_t] of mshr_entry_t;

  writeback_t : record
    valid : boolean;
    line : line_t;
  end;

  lookup_t : record
    line : line_t;
    sector : sector_t;
    write : boolean;
  end;

  act_t : enum { HIT, JOIN, SECTOR_MISS, LINE_MISS, STALL };

  decision_t : record
    act : act_t;
    way : way_t;
    mshr : mshr_t;
    evict_dirty : boolean;
    victim : line_t;
  end;

  stage_t : record
    valid : boolean;
    req : lookup_t;
    dec : decision_t;
    row : row_t;
  end;

var
  ram : row_t;
  ram_q : row_t;
  last_write : row_t;
  last_write_valid : boolean;
  mshrs : mshr_table_t;
  wb : writeback_t;
  st_read : stage_t;
  st_compare : stage_t;
  st_write : stage_t;
  issued : lookup_cnt_t;

-- decision of one lookup against a view of the tables

function other_way(w : way_t) : way_t;
begin
  for v : way_t do
    if v != w then
      return v;
    end;
  end;
  error "one way only";
end;

function owned(t : mshr_table_t; w : way_t) : boolean;
begin
  return exists m : mshr_t do t[m].valid & t[m].way = w end;
end;

function decide(row : row_t; t : mshr_table_t; b : writeback_t; r : lookup_t) : decision_t;
var d : decision_t;
    w : way_t;
    found : boolean;
    entry : boolean;
    free : boolean;
begin
  undefine d;
  d.act := STALL;

  found := false;
  for v : way_t do
    if row.valid[v] & row.line[v] = r.line then
      found := true;
      w := v;
    end;
  end;

  entry := false;
  for m : mshr_t do
    if t[m].valid & t[m].line = r.line then
      entry := true;
      d.mshr := m;
    end;
  end;

  free := exists m : mshr_t do !t[m].valid end;

  if entry then
    assert found "entry without its line";
    d.way := w;
    if row.sv[w][r.sector] & !t[d.mshr].fetch[r.sector] then
      undefine d.mshr;
      d.act := HIT;
    elsif t[d.mshr].count < NUM_TARGETS then
      d.act := JOIN;
    else
      undefine d;
      d.act := STALL;
    end;
    return d;
  end;

  if found then
    d.way := w;
    if row.sv[w][r.sector] then
      d.act := HIT;
    elsif free then
      d.act := SECTOR_MISS;
      for m : mshr_t do
        if !t[m].valid then
          d.mshr := m;
        end;
      end;
    else
      undefine d;
      d.act := STALL;
    end;
    return d;
  end;

  -- line miss: the replacement choice alone, waiting while it has a miss in flight
  w := row.lru;
  if owned(t, w) then
    return d;
  end;
  if !free then
    return d;
  end;
  d.evict_dirty := row.valid[w] & exists s : sector_t do row.sd[w][s] end;
  if d.evict_dirty & b.valid then
    undefine d;
    d.act := STALL;
    return d;
  end;
  if d.evict_dirty then
    d.victim := row.line[w];
  end;
  d.act := LINE_MISS;
  d.way := w;
  for m : mshr_t do
    if !t[m].valid then
      d.mshr := m;
    end;
  end;
  return d;
end;

-- sector valid bits are written at allocation and masked by the entry until it retires
function update_row(row : row_t; d : decision_t; r : lookup_t) : row_t;
var n : row_t;
begin
  n := row;
  if d.act = LINE_MISS then
    n.valid[d.way] := true;
    n.line[d.way] := r.line;
    for s : sector_t do
      n.sv[d.way][s] := false;
      n.sd[d.way][s] := false;
    end;
  end;
  if d.act != HIT then
    n.sv[d.way][r.sector] := true;
  end;
  if r.write then
    n.sd[d.way][r.sector] := true;
  end;
  n.lru := other_way(d.way);
  return n;
end;

function update_mshrs(t : mshr_table_t; d : decision_t; r : lookup_t) : mshr_table_t;
var n : mshr_table_t;
begin
  n := t;
  switch d.act
  case JOIN:
    n[d.mshr].fetch[r.sector] := true;
    n[d.mshr].count := n[d.mshr].count + 1;
  case SECTOR_MISS, LINE_MISS:
    n[d.mshr].valid := true;
    n[d.mshr].line := r.line;
    n[d.mshr].way := d.way;
    for s : sector_t do
      n[d.mshr].fetch[s] := false;
    end;
    n[d.mshr].fetch[r.sector] := true;
    n[d.mshr].count := 1;
  else
  end;
  return n;
end;

function update_wb(b : writeback_t; d : decision_t) : writeback_t;
var n : writeback_t;
begin
  n := b;
  if d.act = LINE_MISS & d.evict_dirty then
    n.valid := true;
    n.line := d.victim;
  end;
  return n;
end;

-- what the compare stage sees: the read data, then the last write, then the write stage
function view_row() : row_t;
var v : row_t;
begin
  v := ram_q;
  if !NO_LAST_WRITE_BYPASS & last_write_valid then
    v := last_write;
  end;
  if !NO_WRITE_STAGE_BYPASS & st_write.valid then
    v := st_write.row;
  end;
  return v;
end;

function view_mshrs() : mshr_table_t;
begin
  if !NO_WRITE_STAGE_BYPASS & st_write.valid then
    return update_mshrs(mshrs, st_write.dec, st_write.req);
  end;
  return mshrs;
end;

function view_wb() : writeback_t;
begin
  if !NO_WRITE_STAGE_BYPASS & st_write.valid then
    return update_wb(wb, st_write.dec);
  end;
  return wb;
end;

function compare_decision() : decision_t;
begin
  return decide(view_row(), view_mshrs(), view_wb(), st_compare.req);
end;

function stalled() : boolean;
var d : decision_t;
begin
  if !st_compare.valid then
    return false;
  end;
  d := compare_decision();
  return d.act = STALL;
end;

-- an entry retires only where no joining lookup is being decided or written
function may_retire(m : mshr_t) : boolean;
var d : decision_t;
begin
  if !mshrs[m].valid then
    return false;
  end;
  if RETIRE_IGNORES_PIPE then
    return true;
  end;
  -- rejected rule: the tag write of a fill takes a lookup slot
  if RETIRE_IN_PIPE & stalled() then
    return false;
  end;
  if st_write.valid & st_write.dec.act = JOIN & st_write.dec.mshr = m then
    return false;
  end;
  if st_compare.valid then
    d := compare_decision();
    if d.act = JOIN & d.mshr = m then
      return false;
    end;
  end;
  return true;
end;

function idle_stage() : stage_t;
var s : stage_t;
begin
  undefine s;
  s.valid := false;
  return s;
end;

procedure clock(take : boolean; r : lookup_t; retire : boolean; m : mshr_t; drain : boolean);
var d : decision_t;
    ref : decision_t;
    hold : boolean;
    next_row : row_t;
    old_ram : row_t;
begin
  old_ram := ram;
  hold := stalled();
  if st_compare.valid & !hold then
    d := compare_decision();
    next_row := update_row(view_row(), d, st_compare.req);
  end;

  -- write stage against the committed tables
  if st_write.valid then
    ref := decide(ram, mshrs, wb, st_write.req);
    assert ref.act != STALL "lookup written without its resources";
    -- free entries are interchangeable
    if ref.act = SECTOR_MISS | ref.act = LINE_MISS then
      assert !mshrs[st_write.dec.mshr].valid "allocation of a busy entry";
      ref.mshr := st_write.dec.mshr;
    end;
    assert ref = st_write.dec "decision differs from the in-order result";
    assert st_write.row = update_row(ram, ref, st_write.req) "tag row written from a stale view";
    assert !(retire & ref.act = JOIN & ref.mshr = m) "target joined to a retiring entry";
    ram := st_write.row;
    last_write := st_write.row;
    last_write_valid := true;
    mshrs := update_mshrs(mshrs, ref, st_write.req);
    wb := update_wb(wb, ref);
  end;

  -- fill complete and write-back drained
  if retire then
    undefine mshrs[m];
    mshrs[m].valid := false;
  end;
  if drain then
    undefine wb;
    wb.valid := false;
  end;

  -- advance
  if hold then
    st_write := idle_stage();
  else
    if st_compare.valid then
      st_write.valid := true;
      st_write.req := st_compare.req;
      st_write.dec := d;
      st_write.row := next_row;
    else
      st_write := idle_stage();
    end;
    st_compare := st_read;
    if st_read.valid then
      ram_q := old_ram;
    else
      undefine ram_q;
    end;
    st_read := idle_stage();
    if take then
      st_read.valid := true;
      st_read.req := r;
    end;
  end;
  if !st_compare.valid & !st_write.valid then
    undefine last_write;
    last_write_valid := false;
  end;
end;

function quiescent() : boolean;
begin
  return issued = MAX_LOOKUPS & !st_read.valid & !st_compare.valid & !st_write.valid
    & !wb.valid & forall m : mshr_t do !mshrs[m].valid end;
end;

startstate
begin
  undefine ram;
  for w : way_t do
    ram.valid[w] := false;
    for s : sector_t do
      ram.sv[w][s] := false;
      ram.sd[w][s] := false;
    end;
  end;
  for w : way_t do
    ram.lru := w;
  end;
  undefine ram_q;
  undefine last_write;
  last_write_valid := false;
  for m : mshr_t do
    undefine mshrs[m];
    mshrs[m].valid := false;
  end;
  undefine wb;
  wb.valid := false;
  st_read := idle_stage();
  st_compare := idle_stage();
  st_write := idle_stage();
  issued := 0;
end;

-- one rule per clock edge: an optional lookup, an optional retire, an optional drain

ruleset l : line_t; s : sector_t; wr : boolean; rt : boolean; m : mshr_t; dr : boolean do
  rule "clock with lookup"
    issued < MAX_LOOKUPS & !stalled()
    & (!rt | (may_retire(m) & !RETIRE_IN_PIPE)) & (!dr | wb.valid)
  ==>
  var r : lookup_t;
  begin
    r.line := l;
    r.sector := s;
    r.write := wr;
    issued := issued + 1;
    clock(true, r, rt, m, dr);
  end;
end;

ruleset rt : boolean; m : mshr_t; dr : boolean do
  rule "clock"
    (!rt | may_retire(m)) & (!dr | wb.valid)
  ==>
  var r : lookup_t;
  begin
    undefine r;
    clock(false, r, rt, m, dr);
  end;
end;

invariant "one entry per line"
  forall m : mshr_t do forall n : mshr_t do
    m = n | !mshrs[m].valid | !mshrs[n].valid | mshrs[m].line != mshrs[n].line
  end end;

invariant "one way per line"
  forall v : way_t do forall w : way_t do
    v = w | !ram.valid[v] | !ram.valid[w] | ram.line[v] != ram.line[w]
  end end;

invariant "entry owns its line's way"
  forall m : mshr_t do
    !mshrs[m].valid | (ram.valid[mshrs[m].way] & ram.line[mshrs[m].way] = mshrs[m].line)
  end;

liveness "every lookup completes"
  quiescent();
