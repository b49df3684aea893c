-- Mealworm-FTL map protocol

const
  -- model variant, 0 is the design
  VARIANT: 0;

  -- 0 in runs bounded in depth, where progress cannot be judged
  CHECK_PROGRESS: 1;

  NUM_LU: 1;
  NUM_SB: 3;
  SB_UNITS: 1;
  NUM_PPA: 3;
  WINDOW: 3;
  RING: 2;
  GC_RESERVE: 1;
  GC_START: 2;
  MAX_CUTS: 1;

  -- unsafe variants
  V_NO_RELOC_GATE: 1;
  V_NO_READ_GATE: 2;
  V_NO_DURABLE_GATE: 3;
  V_LABEL_AFTER_CLEAN: 4;
  V_ITEM_AT_COPY_END: 5;
  V_FLUSH_ONE_UNIT: 6;
  V_PROGRAM_BEFORE_OPEN: 7;
  V_VICTIM_WITH_PROGRAM: 8;
  V_APPEND_ANY_ORDER: 9;
  V_REPLAY_PAST_GAP: 10;
  V_NO_JOURNAL_CREDIT: 11;

type
  lu_t: 0..NUM_LU-1;
  sb_t: 0..NUM_SB-1;
  unit_t: 0..SB_UNITS-1;
  cursor_t: 0..SB_UNITS;
  ppa_t: 0..NUM_PPA-1;
  entry_t: 0..NUM_PPA;
  seq_t: 0..WINDOW;
  index_t: 0..WINDOW-1;
  mark_t: -1..WINDOW;
  count_t: 0..NUM_LU;
  sb_count_t: 0..NUM_SB;
  cuts_t: 0..MAX_CUTS;
  wide_t: -4..4;

  age_t: enum { AGE_OLD, AGE_ACK, AGE_NEW };

  -- a version of one logical unit as held by a page or a buffer
  data_t: record
    lu: lu_t;
    age: age_t;
    floor: boolean;
    sample: boolean;
  end;

  page_kind_t: enum { PG_ERASED, PG_TORN, PG_DATA, PG_STALE };
  page_t: record
    kind: page_kind_t;
    d: data_t;
  end;

  sb_state_t: enum { SB_FREE, SB_OPEN, SB_CLOSED, SB_VICTIM };

  rec_type_t: enum { JR_UPD, JR_OPEN, JR_ERASE };
  rec_t: record
    kind: rec_type_t;
    lu: lu_t;
    old: entry_t;
    new: entry_t;
    sb: sb_t;
    on_flash: boolean;
  end;

  host_state_t: enum { H_IDLE, H_ALLOC, H_PROG, H_UPD, H_APP, T_APP };
  read_state_t: enum { R_IDLE, R_DIE };
  flush_state_t: enum { F_IDLE, F_WAIT };
  gc_state_t: enum { G_IDLE, G_SCAN, G_GATE, G_ERASE, G_ERASED };
  copy_state_t: enum { C_IDLE, C_ALLOC, C_PROG, C_UPD, C_APP };
  ckpt_state_t: enum { K_IDLE, KM_CLEANED, KM_COPY,
                       KM_DRAIN, KM_WAIT, KT_HOLD, KT_WAIT };
  item_t: enum { ITEM_MAP, ITEM_TABLE };

var
  -- flash
  page: array [ppa_t] of page_t;
  journal: array [index_t] of rec_t;
  head: seq_t;
  flash_map: array [lu_t] of entry_t;
  flash_map_j: seq_t;
  flash_count: array [sb_t] of count_t;
  flash_state: array [sb_t] of sb_state_t;
  flash_table_j: seq_t;

  -- map and superblock table
  map: array [lu_t] of entry_t;
  dram: array [lu_t] of entry_t;
  count: array [sb_t] of count_t;
  sb_state: array [sb_t] of sb_state_t;
  open_mark: array [sb_t] of mark_t;
  zero_mark: array [sb_t] of mark_t;
  read_snap: array [sb_t] of boolean;

  -- zero data of each logical unit
  zero_age: array [lu_t] of age_t;
  zero_floor: array [lu_t] of boolean;
  zero_sample: array [lu_t] of boolean;

  -- host write and TRIM
  host: host_state_t;
  host_lu: lu_t;
  host_ppa: ppa_t;
  host_old: entry_t;
  host_open: boolean;
  host_sb: sb_t;
  host_cursor: cursor_t;

  -- host read
  rd: read_state_t;
  rd_lu: lu_t;
  rd_ppa: ppa_t;

  -- FLUSH
  fl: flush_state_t;
  fl_seq: seq_t;

  -- GC scanner and erase
  gc: gc_state_t;
  gc_victim: sb_t;
  gc_unit: cursor_t;

  -- GC copy and relocation
  cp: copy_state_t;
  cp_lu: lu_t;
  cp_expected: ppa_t;
  cp_data: data_t;
  cp_ppa: ppa_t;
  gc_open: boolean;
  gc_sb: sb_t;
  gc_cursor: cursor_t;

  -- append order of two pending updates of one logical unit
  gc_first: boolean;

  -- power cuts so far
  cuts: cuts_t;

  -- checkpoint
  ck: ckpt_state_t;
  ck_turn: item_t;
  ck_j: seq_t;
  ck_end: seq_t;
  ck_map: array [lu_t] of entry_t;
  ck_count: array [sb_t] of count_t;
  ck_state: array [sb_t] of sb_state_t;
  ck_drain_host: boolean;
  ck_drain_gc: boolean;

-- helpers

function SbOf(p: ppa_t): sb_t;
begin
  return p / SB_UNITS;
end;

function Durable(): seq_t;
begin
  for i: index_t do
    if i < head & !journal[i].on_flash then
      return i;
    endif;
  endfor;
  return head;
end;

function Pending(): seq_t;
var n: seq_t;
begin
  n := 0;
  for i: index_t do
    if i < head & !journal[i].on_flash then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- records owed by updates that have done their map operation
function Reserved(): seq_t;
var n: seq_t;
begin
  n := 0;
  if host = H_APP | host = T_APP then
    n := n + 1;
  endif;
  if cp = C_APP then
    n := n + 1;
  endif;
  return n;
end;

-- The journal credit is taken before the map operation, because a checkpoint
-- drain waits for that record and only a checkpoint frees log space.
function CanReserve(): boolean;
begin
  return VARIANT = V_NO_JOURNAL_CREDIT | head + Reserved() < WINDOW;
end;

function CanAppend(): boolean;
begin
  return head + Reserved() < WINDOW & Pending() < RING;
end;

function CanAppendReserved(): boolean;
begin
  if VARIANT = V_NO_JOURNAL_CREDIT then
    return head < WINDOW & Pending() < RING;
  endif;
  return Pending() < RING;
end;

function MarkDurable(m: mark_t): boolean;
begin
  return m < Durable();
end;

function FreeCount(): sb_count_t;
var n: sb_count_t;
begin
  n := 0;
  for s: sb_t do
    if sb_state[s] = SB_FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function HostPendingAppend(): boolean;
begin
  return host = H_APP | (host = T_APP & host_old != NUM_PPA);
end;

-- units that a program slot still holds for superblock s
function ProgramOutstanding(s: sb_t): boolean;
begin
  return ((host = H_PROG | host = H_UPD | host = H_APP) & SbOf(host_ppa) = s)
       | ((cp = C_PROG | cp = C_UPD | cp = C_APP) & SbOf(cp_ppa) = s);
end;

function RelocsFrom(s: sb_t): boolean;
begin
  return cp != C_IDLE & SbOf(cp_expected) = s;
end;

-- bitmap bit and OOB check of the GC scan
function ScanValid(p: ppa_t): boolean;
begin
  if page[p].kind != PG_DATA then
    return false;
  endif;
  if map[page[p].d.lu] != p then
    return false;
  endif;
  if host = H_APP & host_ppa = p then
    return false;
  endif;
  if cp = C_APP & cp_ppa = p then
    return false;
  endif;
  return true;
end;

function LegalNow(l: lu_t; e: entry_t): boolean;
begin
  if e = NUM_PPA then
    return zero_age[l] != AGE_OLD;
  endif;
  return page[e].kind = PG_DATA & page[e].d.lu = l & page[e].d.age != AGE_OLD;
end;

procedure AgeData(var d: data_t);
begin
  if d.age = AGE_ACK then
    d.age := AGE_OLD;
  elsif d.age = AGE_NEW then
    d.age := AGE_ACK;
  endif;
end;

-- completion of a host write or TRIM of l
procedure Acknowledge(l: lu_t);
begin
  for p: ppa_t do
    if page[p].kind = PG_DATA then
      if page[p].d.lu = l then
        AgeData(page[p].d);
      endif;
    endif;
  endfor;
  if cp != C_IDLE then
    if cp_data.lu = l then
      AgeData(cp_data);
    endif;
  endif;
  if zero_age[l] = AGE_ACK then
    zero_age[l] := AGE_OLD;
  elsif zero_age[l] = AGE_NEW then
    zero_age[l] := AGE_ACK;
  endif;
end;

procedure NewZero(l: lu_t);
begin
  zero_age[l] := AGE_NEW;
  zero_floor[l] := true;
  if fl = F_WAIT & MAX_CUTS > 0 then
    zero_sample[l] := true;
  else
    undefine zero_sample[l];
  endif;
end;

procedure SampleFlush();
begin
  if MAX_CUTS = 0 then
    return;
  endif;
  for p: ppa_t do
    if page[p].kind = PG_DATA then
      page[p].d.sample := page[p].d.age != AGE_OLD;
    endif;
  endfor;
  if cp != C_IDLE then
    cp_data.sample := cp_data.age != AGE_OLD;
  endif;
  for l: lu_t do
    zero_sample[l] := zero_age[l] != AGE_OLD;
  endfor;
end;

procedure CompleteFlush();
begin
  if MAX_CUTS = 0 then
    return;
  endif;
  for p: ppa_t do
    if page[p].kind = PG_DATA then
      page[p].d.floor := page[p].d.sample;
      undefine page[p].d.sample;
    endif;
  endfor;
  if cp != C_IDLE then
    cp_data.floor := cp_data.sample;
    undefine cp_data.sample;
  endif;
  for l: lu_t do
    zero_floor[l] := zero_sample[l];
    undefine zero_sample[l];
  endfor;
end;

function Referenced(p: ppa_t): boolean;
begin
  for l: lu_t do
    if map[l] = p | flash_map[l] = p then
      return true;
    endif;
    if !isundefined(ck_map[l]) then
      if ck_map[l] = p then
        return true;
      endif;
    endif;
    if !isundefined(dram[l]) then
      if dram[l] = p then
        return true;
      endif;
    endif;
  endfor;
  for i: index_t do
    if i < head then
      if MAX_CUTS > 0 & journal[i].kind = JR_UPD then
        if journal[i].old = p | journal[i].new = p then
          return true;
        endif;
      endif;
    endif;
  endfor;
  if !isundefined(host_old) then
    if host_old = p then
      return true;
    endif;
  endif;
  if !isundefined(host_ppa) then
    if host_ppa = p then
      return true;
    endif;
  endif;
  if !isundefined(cp_expected) then
    if cp_expected = p then
      return true;
    endif;
  endif;
  if !isundefined(cp_ppa) then
    if cp_ppa = p then
      return true;
    endif;
  endif;
  if rd = R_DIE then
    if rd_ppa = p then
      return true;
    endif;
  endif;
  return false;
end;

-- Data that no map, item, record or request can reach again is dropped, so
-- that stale copies do not multiply the states.
procedure Normalize();
begin
  for p: ppa_t do
    if page[p].kind = PG_DATA then
      if page[p].d.age = AGE_OLD & !Referenced(p) then
        page[p].kind := PG_STALE;
        undefine page[p].d;
      endif;
    endif;
  endfor;
end;

procedure ShiftMark(var m: mark_t; n: seq_t);
begin
  if m >= 0 then
    if m < n then
      m := -1;
    else
      m := m - n;
    endif;
  endif;
end;

-- drop the records below both items
procedure Reclaim();
var n: seq_t;
begin
  Normalize();
  if flash_map_j < flash_table_j then
    n := flash_map_j;
  else
    n := flash_table_j;
  endif;
  if n = 0 then
    return;
  endif;
  for i: index_t do
    if i + n < head then
      journal[i] := journal[i + n];
    else
      undefine journal[i];
    endif;
  endfor;
  head := head - n;
  Normalize();
  flash_map_j := flash_map_j - n;
  flash_table_j := flash_table_j - n;
  if !isundefined(ck_j) then
    ck_j := ck_j - n;
  endif;
  if !isundefined(ck_end) then
    ck_end := ck_end - n;
  endif;
  if fl = F_WAIT then
    if fl_seq < n then
      fl_seq := 0;
    else
      fl_seq := fl_seq - n;
    endif;
  endif;
  for s: sb_t do
    if !isundefined(open_mark[s]) then
      ShiftMark(open_mark[s], n);
    endif;
    if !isundefined(zero_mark[s]) then
      ShiftMark(zero_mark[s], n);
    endif;
  endfor;
end;

-- journal append with the side effects of an update
procedure AppendUpdate(l: lu_t; old: entry_t; new: entry_t);
var s: sb_t;
begin
  journal[head].kind := JR_UPD;
  if MAX_CUTS > 0 then
    journal[head].lu := l;
    journal[head].old := old;
    journal[head].new := new;
  endif;
  journal[head].on_flash := false;
  if old != NUM_PPA then
    s := SbOf(old);
    count[s] := count[s] - 1;
    if count[s] = 0 then
      zero_mark[s] := head;
      read_snap[s] := rd = R_DIE;
    endif;
  endif;
  if new != NUM_PPA then
    s := SbOf(new);
    count[s] := count[s] + 1;
    undefine zero_mark[s];
  endif;
  head := head + 1;
end;

-- marks already durable read as -1
procedure SettleMarks();
begin
  for s: sb_t do
    if !isundefined(open_mark[s]) then
      if open_mark[s] >= 0 & open_mark[s] < Durable() then
        open_mark[s] := -1;
      endif;
    endif;
    if !isundefined(zero_mark[s]) then
      if zero_mark[s] >= 0 & zero_mark[s] < Durable() then
        zero_mark[s] := -1;
      endif;
    endif;
  endfor;
end;

procedure AppendEvent(k: rec_type_t; s: sb_t);
begin
  journal[head].kind := k;
  if MAX_CUTS > 0 then
    journal[head].sb := s;
  endif;
  journal[head].on_flash := false;
  head := head + 1;
end;

-- a second update of the same logical unit appends after the first
function AppendAllowed(is_gc: boolean): boolean;
begin
  if VARIANT = V_APPEND_ANY_ORDER then
    return true;
  endif;
  if is_gc then
    return !(HostPendingAppend() & host_lu = cp_lu & !gc_first);
  else
    return !(cp = C_APP & host_lu = cp_lu & gc_first);
  endif;
end;

procedure ClearCheckpointCopy();
begin
  undefine ck_j;
  undefine ck_end;
  undefine ck_map;
  undefine ck_count;
  undefine ck_state;
  undefine dram;
  ck_drain_host := false;
  ck_drain_gc := false;
end;

procedure ReleaseHost();
begin
  host := H_IDLE;
  undefine host_lu;
  undefine host_ppa;
  undefine host_old;
  ck_drain_host := false;
  Normalize();
end;

procedure ReleaseCopy();
begin
  cp := C_IDLE;
  undefine cp_lu;
  undefine cp_expected;
  undefine cp_data;
  undefine cp_ppa;
  ck_drain_gc := false;
  Normalize();
end;

procedure ReleaseRead();
begin
  rd := R_IDLE;
  undefine rd_lu;
  undefine rd_ppa;
  for s: sb_t do
    read_snap[s] := false;
  endfor;
  Normalize();
end;

-- cut at any step, then mount
procedure CutAndMount();
var g: seq_t;
    c: array [sb_t] of wide_t;
    st: array [sb_t] of sb_state_t;
    m: array [lu_t] of entry_t;
    e: entry_t;
begin
  -- tear the die operations in progress
  if host = H_PROG then
    page[host_ppa].kind := PG_TORN;
    undefine page[host_ppa].d;
  endif;
  if cp = C_PROG then
    page[cp_ppa].kind := PG_TORN;
    undefine page[cp_ppa].d;
  endif;
  if gc = G_ERASE then
    for u: unit_t do
      page[gc_victim * SB_UNITS + u].kind := PG_TORN;
      undefine page[gc_victim * SB_UNITS + u].d;
    endfor;
  endif;

  -- replay from each item up to the first gap
  g := Durable();
  for l: lu_t do
    m[l] := flash_map[l];
  endfor;
  for s: sb_t do
    c[s] := flash_count[s];
    st[s] := flash_state[s];
  endfor;
  for i: index_t do
    if i < head & (i < g | (VARIANT = V_REPLAY_PAST_GAP & journal[i].on_flash)) then
      if i >= flash_map_j & journal[i].kind = JR_UPD then
        m[journal[i].lu] := journal[i].new;
      endif;
      if i >= flash_table_j then
        switch journal[i].kind
        case JR_UPD:
          if journal[i].old != NUM_PPA then
            c[SbOf(journal[i].old)] := c[SbOf(journal[i].old)] - 1;
          endif;
          if journal[i].new != NUM_PPA then
            c[SbOf(journal[i].new)] := c[SbOf(journal[i].new)] + 1;
          endif;
        case JR_OPEN:
          st[journal[i].sb] := SB_OPEN;
        case JR_ERASE:
          st[journal[i].sb] := SB_FREE;
        endswitch;
      endif;
    endif;
  endfor;

  -- stranded units are void from now on
  for i: index_t do
    if i >= g then
      undefine journal[i];
    endif;
  endfor;
  head := g;

  -- every flushed write must come back
  for l: lu_t do
    e := m[l];
    if e = NUM_PPA then
      assert zero_floor[l] "mount lost a flushed write (unit reads zeros)";
    else
      assert page[e].kind = PG_DATA "mount maps a unit that holds no data";
      assert page[e].d.lu = l "mount maps a unit of another logical unit";
      assert page[e].d.floor "mount returned data older than a completed FLUSH";
    endif;
  endfor;

  -- load the state
  for s: sb_t do
    assert c[s] >= 0 & c[s] <= NUM_LU "mount replayed a count out of range";
    count[s] := c[s];
    if st[s] = SB_OPEN | st[s] = SB_VICTIM then
      sb_state[s] := SB_CLOSED;
    else
      sb_state[s] := st[s];
    endif;
    undefine open_mark[s];
    if count[s] = 0 then
      zero_mark[s] := -1;
    else
      undefine zero_mark[s];
    endif;
  endfor;
  for l: lu_t do
    map[l] := m[l];
  endfor;

  -- the mounted state is the new reference
  for p: ppa_t do
    if page[p].kind = PG_DATA then
      if map[page[p].d.lu] = p then
        page[p].d.age := AGE_ACK;
        page[p].d.floor := true;
      else
        page[p].d.age := AGE_OLD;
        page[p].d.floor := false;
      endif;
      undefine page[p].d.sample;
    endif;
  endfor;
  for l: lu_t do
    if map[l] = NUM_PPA then
      zero_age[l] := AGE_ACK;
      zero_floor[l] := true;
    else
      zero_age[l] := AGE_OLD;
      zero_floor[l] := false;
    endif;
    undefine zero_sample[l];
  endfor;

  -- volatile state restarts
  ReleaseHost();
  host_open := false;
  undefine host_sb;
  undefine host_cursor;
  ReleaseRead();
  fl := F_IDLE;
  undefine fl_seq;
  gc := G_IDLE;
  undefine gc_victim;
  undefine gc_unit;
  ReleaseCopy();
  gc_open := false;
  undefine gc_sb;
  undefine gc_cursor;
  undefine gc_first;
  ck := K_IDLE;
  ClearCheckpointCopy();
  Normalize();
end;

startstate "format"
begin
  for p: ppa_t do
    page[p].kind := PG_ERASED;
    undefine page[p].d;
  endfor;
  undefine journal;
  head := 0;
  for l: lu_t do
    flash_map[l] := NUM_PPA;
    map[l] := NUM_PPA;
    zero_age[l] := AGE_ACK;
    zero_floor[l] := true;
    undefine zero_sample[l];
  endfor;
  flash_map_j := 0;
  flash_table_j := 0;
  for s: sb_t do
    flash_count[s] := 0;
    flash_state[s] := SB_FREE;
    count[s] := 0;
    sb_state[s] := SB_FREE;
    undefine open_mark[s];
    zero_mark[s] := -1;
    read_snap[s] := false;
  endfor;
  ReleaseHost();
  host_open := false;
  undefine host_sb;
  undefine host_cursor;
  ReleaseRead();
  fl := F_IDLE;
  undefine fl_seq;
  gc := G_IDLE;
  undefine gc_victim;
  undefine gc_unit;
  ReleaseCopy();
  gc_open := false;
  undefine gc_sb;
  undefine gc_cursor;
  undefine gc_first;
  ck := K_IDLE;
  ck_turn := ITEM_MAP;
  ClearCheckpointCopy();
  cuts := 0;
end;

-- Start also from a checkpointed state that holds one written unit in a
-- closed superblock, so that GC is reached in fewer steps.
startstate "unit 0 written and checkpointed"
begin
  for p: ppa_t do
    page[p].kind := PG_ERASED;
    undefine page[p].d;
  endfor;
  page[0].kind := PG_DATA;
  page[0].d.lu := 0;
  page[0].d.age := AGE_ACK;
  page[0].d.floor := true;
  undefine page[0].d.sample;
  undefine journal;
  head := 0;
  for l: lu_t do
    flash_map[l] := NUM_PPA;
    map[l] := NUM_PPA;
    zero_age[l] := AGE_OLD;
    zero_floor[l] := false;
    undefine zero_sample[l];
  endfor;
  map[0] := 0;
  if MAX_CUTS > 0 then
    flash_map[0] := 0;
  endif;
  flash_map_j := 0;
  flash_table_j := 0;
  for s: sb_t do
    flash_count[s] := 0;
    flash_state[s] := SB_FREE;
    count[s] := 0;
    sb_state[s] := SB_FREE;
    undefine open_mark[s];
    zero_mark[s] := -1;
    read_snap[s] := false;
  endfor;
  count[0] := 1;
  sb_state[0] := SB_CLOSED;
  undefine zero_mark[0];
  flash_count[0] := 1;
  flash_state[0] := SB_CLOSED;
  ReleaseHost();
  host_open := false;
  undefine host_sb;
  undefine host_cursor;
  ReleaseRead();
  fl := F_IDLE;
  undefine fl_seq;
  gc := G_IDLE;
  undefine gc_victim;
  undefine gc_unit;
  ReleaseCopy();
  gc_open := false;
  undefine gc_sb;
  undefine gc_cursor;
  undefine gc_first;
  ck := K_IDLE;
  ck_turn := ITEM_MAP;
  ClearCheckpointCopy();
  cuts := 0;
end;

-- host WRITE

ruleset l: lu_t do
  rule "host write"
    host = H_IDLE
  ==>
  begin
    host := H_ALLOC;
    host_lu := l;
  end;
end;

ruleset s: sb_t do
  rule "host stream opens a superblock"
    host = H_ALLOC & !host_open & sb_state[s] = SB_FREE
    & FreeCount() > GC_RESERVE & CanAppend()
  ==>
  begin
    open_mark[s] := head;
    AppendEvent(JR_OPEN, s);
    sb_state[s] := SB_OPEN;
    host_open := true;
    host_sb := s;
    host_cursor := 0;
  end;
end;

rule "host unit placed and programmed"
  host = H_ALLOC & host_open
  & (VARIANT = V_PROGRAM_BEFORE_OPEN | MarkDurable(open_mark[host_sb]))
==>
begin
  host_ppa := host_sb * SB_UNITS + host_cursor;
  host_cursor := host_cursor + 1;
  if host_cursor = SB_UNITS then
    sb_state[host_sb] := SB_CLOSED;
    undefine open_mark[host_sb];
    host_open := false;
    undefine host_sb;
    undefine host_cursor;
  endif;
  host := H_PROG;
end;

rule "die finishes host program and upd writes map"
  host = H_PROG & ck != KT_HOLD & CanReserve()
==>
begin
  if page[host_ppa].kind != PG_ERASED then
    error "program into a page that is not erased";
  endif;
  page[host_ppa].kind := PG_DATA;
  page[host_ppa].d.lu := host_lu;
  page[host_ppa].d.age := AGE_NEW;
  page[host_ppa].d.floor := true;
  if fl = F_WAIT & MAX_CUTS > 0 then
    page[host_ppa].d.sample := true;
  else
    undefine page[host_ppa].d.sample;
  endif;

  -- program done message to the allocator
  switch host
  case H_PROG:
    host := H_UPD;
  else
    error "program done in a host state that does not expect it";
  endswitch;

  -- map write
  host_old := map[host_lu];
  map[host_lu] := host_ppa;
  if cp = C_APP & cp_lu = host_lu then
    gc_first := true;
  endif;
  host := H_APP;
end;

rule "upd host append"
  host = H_APP & CanAppendReserved() & AppendAllowed(false)
==>
begin
  AppendUpdate(host_lu, host_old, host_ppa);
  Acknowledge(host_lu);
  ReleaseHost();
  undefine gc_first;
end;

-- host TRIM of one unit

ruleset l: lu_t do
  rule "host trim and upd map write"
    host = H_IDLE & ck != KT_HOLD & CanReserve()
  ==>
  begin
    host_lu := l;
    NewZero(l);
    host_old := map[host_lu];
  map[host_lu] := NUM_PPA;
  if cp = C_APP & cp_lu = host_lu then
    gc_first := true;
  endif;
  host := T_APP;
  end;
end;

rule "upd trim append"
  host = T_APP & (host_old = NUM_PPA | (CanAppendReserved() & AppendAllowed(false)))
==>
begin
  if host_old != NUM_PPA then
    AppendUpdate(host_lu, host_old, NUM_PPA);
  endif;
  Acknowledge(host_lu);
  ReleaseHost();
  undefine gc_first;
end;

-- host READ

ruleset l: lu_t do
  rule "host read lookup"
    rd = R_IDLE
  ==>
  var e: entry_t;
  begin
    e := map[l];
    assert LegalNow(l, e) "read returns neither the last acknowledged data nor zeros";
    if e != NUM_PPA then
      rd := R_DIE;
      rd_lu := l;
      rd_ppa := e;
    endif;
  end;
end;

rule "die finishes host read"
  rd = R_DIE
==>
begin
  assert page[rd_ppa].kind = PG_DATA & page[rd_ppa].d.lu = rd_lu
    "read returns a unit that was erased under it";
  ReleaseRead();
end;

-- FLUSH

rule "host flush"
  fl = F_IDLE & host = H_IDLE
==>
begin
  fl := F_WAIT;
  fl_seq := head;
  SampleFlush();
end;

rule "flush completes"
  fl = F_WAIT
  & (Durable() >= fl_seq
     | (VARIANT = V_FLUSH_ONE_UNIT & (fl_seq = 0 | journal[fl_seq - 1].on_flash)))
==>
begin
  CompleteFlush();
  fl := F_IDLE;
  undefine fl_seq;
end;

-- journal units finish in any order

ruleset i: index_t do
  rule "journal unit on flash"
    i < head & !journal[i].on_flash
  ==>
  begin
    journal[i].on_flash := true;
    SettleMarks();
  end;
end;

-- GC victim selection and scan

ruleset s: sb_t do
  rule "gc selects victim"
    gc = G_IDLE & FreeCount() <= GC_START & sb_state[s] = SB_CLOSED
    & (VARIANT = V_VICTIM_WITH_PROGRAM | !ProgramOutstanding(s))
    & forall t: sb_t do
        sb_state[t] != SB_CLOSED | count[s] <= count[t]
      endforall
  ==>
  begin
    sb_state[s] := SB_VICTIM;
    gc := G_SCAN;
    gc_victim := s;
    gc_unit := 0;
  end;
end;

rule "gc scans a unit"
  gc = G_SCAN
==>
var p: ppa_t;
begin
  p := gc_victim * SB_UNITS + gc_unit;
  if ScanValid(p) then
    if cp = C_IDLE then
      cp := C_ALLOC;
      cp_lu := page[p].d.lu;
      cp_expected := p;
      cp_data := page[p].d;
      gc_unit := gc_unit + 1;
    endif;
  else
    gc_unit := gc_unit + 1;
  endif;
  if gc_unit = SB_UNITS then
    gc := G_GATE;
    undefine gc_unit;
  endif;
end;

-- GC copy and relocation

ruleset s: sb_t do
  rule "gc stream opens a superblock"
    cp = C_ALLOC & !gc_open & sb_state[s] = SB_FREE & CanAppend()
  ==>
  begin
    open_mark[s] := head;
    AppendEvent(JR_OPEN, s);
    sb_state[s] := SB_OPEN;
    gc_open := true;
    gc_sb := s;
    gc_cursor := 0;
  end;
end;

rule "gc unit placed and programmed"
  cp = C_ALLOC & gc_open
  & (VARIANT = V_PROGRAM_BEFORE_OPEN | MarkDurable(open_mark[gc_sb]))
==>
begin
  cp_ppa := gc_sb * SB_UNITS + gc_cursor;
  gc_cursor := gc_cursor + 1;
  if gc_cursor = SB_UNITS then
    sb_state[gc_sb] := SB_CLOSED;
    undefine open_mark[gc_sb];
    gc_open := false;
    undefine gc_sb;
    undefine gc_cursor;
  endif;
  cp := C_PROG;
end;

rule "die finishes gc program and upd does the CAS"
  cp = C_PROG & ck != KT_HOLD & CanReserve()
==>
begin
  if page[cp_ppa].kind != PG_ERASED then
    error "program into a page that is not erased";
  endif;
  page[cp_ppa].kind := PG_DATA;
  page[cp_ppa].d := cp_data;

  -- program done message to the GC stream
  switch cp
  case C_PROG:
    cp := C_UPD;
  else
    error "program done in a copy state that does not expect it";
  endswitch;

  -- compare and swap
  if map[cp_lu] = cp_expected then
    assert cp_data.lu = cp_lu & cp_data.age != AGE_OLD
      "relocation overwrites a newer mapping";
    map[cp_lu] := cp_ppa;
    if HostPendingAppend() & host_lu = cp_lu then
      gc_first := false;
    endif;
    cp := C_APP;
  else
    ReleaseCopy();
  endif;
end;

rule "upd reloc append"
  cp = C_APP & CanAppendReserved() & AppendAllowed(true)
==>
begin
  AppendUpdate(cp_lu, cp_expected, cp_ppa);
  ReleaseCopy();
  undefine gc_first;
end;

-- erase gate

rule "gc erases victim"
  gc = G_GATE & count[gc_victim] = 0
  & (VARIANT = V_NO_READ_GATE | !read_snap[gc_victim])
  & (VARIANT = V_NO_RELOC_GATE | !RelocsFrom(gc_victim))
  & (VARIANT = V_NO_DURABLE_GATE | MarkDurable(zero_mark[gc_victim]))
==>
begin
  gc := G_ERASE;
end;

rule "die finishes erase"
  gc = G_ERASE
==>
begin
  for u: unit_t do
    page[gc_victim * SB_UNITS + u].kind := PG_ERASED;
    undefine page[gc_victim * SB_UNITS + u].d;
  endfor;

  -- erase done message to GC
  switch gc
  case G_ERASE:
    gc := G_ERASED;
  else
    error "erase done in a GC state that does not expect it";
  endswitch;
end;

rule "gc journals the erase"
  gc = G_ERASED & CanAppend()
==>
begin
  AppendEvent(JR_ERASE, gc_victim);
  sb_state[gc_victim] := SB_FREE;
  zero_mark[gc_victim] := -1;
  read_snap[gc_victim] := false;
  gc := G_IDLE;
  undefine gc_victim;
end;

-- checkpoint of the map segment

rule "checkpoint starts map segment"
  ck = K_IDLE & ck_turn = ITEM_MAP & head > flash_map_j & head >= WINDOW - 1
==>
begin
  if VARIANT != V_LABEL_AFTER_CLEAN then
    ck_j := head;
  endif;

  -- clean the segment's lines
  if MAX_CUTS > 0 then
    for l: lu_t do
      dram[l] := map[l];
    endfor;
  endif;
  if VARIANT = V_LABEL_AFTER_CLEAN then
    ck := KM_CLEANED;
  else
    ck := KM_COPY;
  endif;
end;

rule "checkpoint labels after clean"
  ck = KM_CLEANED
==>
begin
  ck_j := head;
  ck := KM_COPY;
end;

ruleset l: lu_t do
  rule "map line written back"
    MAX_CUTS > 0 & (ck = KM_COPY | ck = KM_CLEANED) & dram[l] != map[l]
  ==>
  begin
    dram[l] := map[l];
  end;
end;

rule "checkpoint copies map segment"
  ck = KM_COPY
==>
begin
  if MAX_CUTS > 0 then
    ck_map := dram;
  endif;
  undefine dram;
  if VARIANT = V_ITEM_AT_COPY_END then
    ck_end := head;
    ck := KM_WAIT;
  else
    ck_drain_host := HostPendingAppend();
    ck_drain_gc := cp = C_APP;
    ck := KM_DRAIN;
  endif;
end;

rule "checkpoint map copy drained"
  ck = KM_DRAIN & !ck_drain_host & !ck_drain_gc
==>
begin
  ck_end := head;
  ck := KM_WAIT;
end;

rule "checkpoint programs map segment"
  ck = KM_WAIT & Durable() >= ck_end
==>
begin
  if MAX_CUTS > 0 then
    flash_map := ck_map;
  endif;
  flash_map_j := ck_j;
  ck := K_IDLE;
  ck_turn := ITEM_TABLE;
  ClearCheckpointCopy();
  Reclaim();
end;

-- checkpoint of the superblock table

rule "checkpoint holds upd"
  ck = K_IDLE & ck_turn = ITEM_TABLE & head > flash_table_j
==>
begin
  ck := KT_HOLD;
end;

rule "checkpoint copies table"
  ck = KT_HOLD & !HostPendingAppend() & host != T_APP & cp != C_APP
==>
begin
  if MAX_CUTS > 0 then
    for s: sb_t do
      ck_count[s] := count[s];
      if sb_state[s] = SB_VICTIM then
        ck_state[s] := SB_CLOSED;
      else
        ck_state[s] := sb_state[s];
      endif;
    endfor;
  endif;
  ck_j := head;
  ck := KT_WAIT;
end;

rule "checkpoint programs table"
  ck = KT_WAIT & Durable() >= ck_j
==>
begin
  if MAX_CUTS > 0 then
    flash_count := ck_count;
    flash_state := ck_state;
  endif;
  flash_table_j := ck_j;
  ck := K_IDLE;
  ck_turn := ITEM_MAP;
  ClearCheckpointCopy();
  Reclaim();
end;

-- power cut

-- Cuts stop after MAX_CUTS so that progress is checked without them.
rule "cut and mount"
  cuts < MAX_CUTS
==>
begin
  cuts := cuts + 1;
  CutAndMount();
end;

function MapCount(s: sb_t): count_t;
var n: count_t;
begin
  n := 0;
  for l: lu_t do
    if map[l] != NUM_PPA then
      if SbOf(map[l]) = s then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

-- valid count equals the map entries in each superblock
ruleset s: sb_t do
  invariant "valid count equals map entries"
    count[s]
    + (host = H_APP & SbOf(host_ppa) = s ? 1 : 0)
    + (cp = C_APP & SbOf(cp_ppa) = s ? 1 : 0)
    - ((host = H_APP | host = T_APP) & host_old != NUM_PPA ? (SbOf(host_old) = s ? 1 : 0) : 0)
    - (cp = C_APP & SbOf(cp_expected) = s ? 1 : 0)
    = MapCount(s);

  invariant "erased superblock holds no valid unit"
    sb_state[s] = SB_FREE ->
      (count[s] = 0
       & forall l: lu_t do map[l] = NUM_PPA | SbOf(map[l]) != s endforall);
end;

-- Progress is checked in the run without cuts, where a cut cannot reach
-- the idle state for it.
liveness "every operation can complete"
  MAX_CUTS > 0 | CHECK_PROGRESS = 0 | host = H_IDLE & rd = R_IDLE & fl = F_IDLE & gc = G_IDLE & cp = C_IDLE & ck = K_IDLE;
