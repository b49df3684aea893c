-- Mealworm-FTL map cache pipeline

const
  -- model variant, 0 is the design
  VARIANT: 0;

  -- 0 in runs bounded in depth, where progress cannot be judged
  CHECK_PROGRESS: 1;

  NUM_LINES: 3;
  NUM_WAYS: 2;
  NUM_MSHR: 2;
  QUEUE_DEPTH: 2;

  -- unsafe variants
  V_NO_TAG_BYPASS: 1;
  V_NO_DATA_BYPASS: 2;
  V_FILL_BEFORE_WRITE_BACK: 3;
  V_VICTIM_IN_STAGE2: 4;

type
  line_t: 0..NUM_LINES-1;
  way_t: 0..NUM_WAYS-1;
  mshr_t: 0..NUM_MSHR-1;
  qidx_t: 0..QUEUE_DEPTH-1;
  qcount_t: 0..QUEUE_DEPTH;
  value_t: 0..1;

  -- CAS 0 to 1, and a bit toggle standing for every read-modify-write
  op_t: enum { OP_CAS01, OP_TOGGLE };

  req_t: record
    line: line_t;
    op: op_t;
    ref_old: value_t;
  end;

  tag_t: record
    valid: boolean;
    pending: boolean;
    line: line_t;
    dirty: boolean;
  end;

  tags_t: array [way_t] of tag_t;

  stage1_t: record
    valid: boolean;
    req: req_t;
    tags: tags_t;
  end;

  stage2_t: record
    valid: boolean;
    way: way_t;
    req: req_t;
    data: value_t;
  end;

  mshr_entry_t: record
    valid: boolean;
    line: line_t;
    way: way_t;
    fill_issued: boolean;
    filled: boolean;
    fill_data: value_t;
    count: qcount_t;
    queue: array [qidx_t] of req_t;
  end;

  input_t: record
    valid: boolean;
    line: line_t;
    op: op_t;
  end;

var
  tags: tags_t;
  data: array [way_t] of value_t;
  s1: stage1_t;
  s2: stage2_t;
  mshr: array [mshr_t] of mshr_entry_t;
  wb_valid: boolean;
  wb_line: line_t;
  wb_data: value_t;
  dram: array [line_t] of value_t;

  -- request held on the port until accepted
  port: input_t;

  -- reference memory in arrival order
  golden: array [line_t] of value_t;

procedure Apply(op: op_t; var v: value_t);
begin
  switch op
  case OP_CAS01:
    if v = 0 then
      v := 1;
    endif;
  case OP_TOGGLE:
    v := 1 - v;
  endswitch;
end;

function MshrOf(l: line_t): 0..NUM_MSHR;
begin
  for m: mshr_t do
    if mshr[m].valid & mshr[m].line = l then
      return m;
    endif;
  endfor;
  return NUM_MSHR;
end;

function FreeMshr(): 0..NUM_MSHR;
begin
  for m: mshr_t do
    if !mshr[m].valid then
      return m;
    endif;
  endfor;
  return NUM_MSHR;
end;

-- A way with an operation in stage 2 is not a victim, because its write
-- would land after the eviction.
function WayReserved(w: way_t): boolean;
begin
  if VARIANT != V_VICTIM_IN_STAGE2 & s2.valid then
    if s2.way = w then
      return true;
    endif;
  endif;
  for m: mshr_t do
    if mshr[m].valid & mshr[m].way = w then
      return true;
    endif;
  endfor;
  return false;
end;

procedure ClearStage1();
begin
  s1.valid := false;
  undefine s1.req;
  undefine s1.tags;
end;

procedure ClearStage2();
begin
  s2.valid := false;
  undefine s2.way;
  undefine s2.req;
  undefine s2.data;
end;

procedure ClearMshr(m: mshr_t);
begin
  mshr[m].valid := false;
  undefine mshr[m].line;
  undefine mshr[m].way;
  undefine mshr[m].fill_issued;
  undefine mshr[m].filled;
  undefine mshr[m].fill_data;
  mshr[m].count := 0;
  undefine mshr[m].queue;
end;

procedure PopQueue(m: mshr_t);
begin
  for i: qidx_t do
    if i + 1 < mshr[m].count then
      mshr[m].queue[i] := mshr[m].queue[i + 1];
    else
      undefine mshr[m].queue[i];
    endif;
  endfor;
  mshr[m].count := mshr[m].count - 1;
end;

startstate "reset"
begin
  for w: way_t do
    tags[w].valid := false;
    tags[w].pending := false;
    undefine tags[w].line;
    undefine tags[w].dirty;
    data[w] := 0;
  endfor;
  ClearStage1();
  ClearStage2();
  for m: mshr_t do
    ClearMshr(m);
  endfor;
  wb_valid := false;
  undefine wb_line;
  undefine wb_data;
  for l: line_t do
    dram[l] := 0;
    golden[l] := 0;
  endfor;
  port.valid := false;
  undefine port.line;
  undefine port.op;
end;

-- Start warm with line 0 dirty in way 0 and line 1 clean in way 1, so that
-- evictions are reached in a few cycles.
startstate "warm"
begin
  tags[0].valid := true;
  tags[0].pending := false;
  tags[0].line := 0;
  tags[0].dirty := true;
  data[0] := 1;
  tags[1].valid := true;
  tags[1].pending := false;
  tags[1].line := 1;
  tags[1].dirty := false;
  data[1] := 0;
  ClearStage1();
  ClearStage2();
  for m: mshr_t do
    ClearMshr(m);
  endfor;
  wb_valid := false;
  undefine wb_line;
  undefine wb_data;
  for l: line_t do
    dram[l] := 0;
    golden[l] := 0;
  endfor;
  golden[0] := 1;
  port.valid := false;
  undefine port.line;
  undefine port.op;
end;

-- One rule is one clock cycle. The ruleset picks what the environment does
-- in that cycle: a new request on the port and a fill or write-back
-- response from DRAM.
ruleset new_valid: boolean; new_line: line_t; new_op: op_t;
        fill_m: 0..NUM_MSHR; wb_done: boolean do
rule "cycle"
  (new_valid | (new_line = 0 & new_op = OP_CAS01))
  & (!new_valid | !port.valid)
  & (fill_m = NUM_MSHR | (mshr[fill_m].valid & mshr[fill_m].fill_issued & !mshr[fill_m].filled))
  & (!wb_done | wb_valid)
==>
var pre_tags: tags_t;
    pre_data: array [way_t] of value_t;
    m: 0..NUM_MSHR;
    v: value_t;
    w: way_t;
    found: boolean;
    replayed: boolean;
    victim: way_t;
    has_victim: boolean;
begin
  pre_tags := tags;
  pre_data := data;

  -- present a new request
  if new_valid then
    port.valid := true;
    port.line := new_line;
    port.op := new_op;
  endif;

  -- take write-back response
  if wb_done then
    dram[wb_line] := wb_data;
    wb_valid := false;
    undefine wb_line;
    undefine wb_data;
  endif;

  -- take fill response
  if fill_m != NUM_MSHR then
    w := mshr[fill_m].way;
    tags[w].valid := true;
    tags[w].pending := false;
    tags[w].line := mshr[fill_m].line;
    tags[w].dirty := false;
    data[w] := mshr[fill_m].fill_data;
    mshr[fill_m].filled := true;
    undefine mshr[fill_m].fill_data;
  endif;

  -- issue fills, a line in the write-back buffer waits for its response
  for k: mshr_t do
    if mshr[k].valid & !mshr[k].fill_issued then
      if VARIANT = V_FILL_BEFORE_WRITE_BACK | !wb_valid | wb_line != mshr[k].line then
        mshr[k].fill_issued := true;
        mshr[k].fill_data := dram[mshr[k].line];
      endif;
    endif;
  endfor;

  -- stage 2: perform the operation on the hit way
  if s2.valid then
    -- the word seen must be the one left by every earlier request to the line
    if s2.data != s2.req.ref_old then
      error "operation sees the line out of arrival order or after a lost update";
    endif;
    v := s2.data;
    Apply(s2.req.op, v);
    data[s2.way] := v;
    tags[s2.way].dirty := true;
    ClearStage2();
  endif;

  -- a replay of a filled MSHR takes the data read ahead of stage 1
  replayed := false;
  for k: mshr_t do
    if !replayed & mshr[k].count > 0 then
      if mshr[k].filled then
        replayed := true;
        s2.valid := true;
        s2.way := mshr[k].way;
        s2.req := mshr[k].queue[0];
        if VARIANT = V_NO_DATA_BYPASS then
          s2.data := pre_data[mshr[k].way];
        else
          s2.data := data[mshr[k].way];
        endif;
        PopQueue(k);
        if mshr[k].count = 0 then
          ClearMshr(k);
        endif;
      endif;
    endif;
  endfor;

  -- stage 1: tag compare, MSHR match and miss handling
  if s1.valid then
    m := MshrOf(s1.req.line);
    found := false;
    for k: way_t do
      if VARIANT = V_NO_TAG_BYPASS then
        if s1.tags[k].valid & s1.tags[k].line = s1.req.line then
          found := true;
          w := k;
        endif;
      else
        if tags[k].valid & tags[k].line = s1.req.line then
          found := true;
          w := k;
        endif;
      endif;
    endfor;
    if m != NUM_MSHR then
      -- queue behind the miss in arrival order
      if mshr[m].count < QUEUE_DEPTH then
        mshr[m].queue[mshr[m].count] := s1.req;
        mshr[m].count := mshr[m].count + 1;
        ClearStage1();
      endif;
    elsif found then
      if !replayed then
        s2.valid := true;
        s2.way := w;
        s2.req := s1.req;
        if VARIANT = V_NO_DATA_BYPASS then
          s2.data := pre_data[w];
        else
          s2.data := data[w];
        endif;
        ClearStage1();
      endif;
    else
      -- replace the lowest free way, else the lowest way not in use
      has_victim := false;
      for k: way_t do
        if !has_victim & !WayReserved(k) & !tags[k].valid then
          has_victim := true;
          victim := k;
        endif;
      endfor;
      for k: way_t do
        if !has_victim & !WayReserved(k) then
          has_victim := true;
          victim := k;
        endif;
      endfor;
      m := FreeMshr();
      if m != NUM_MSHR & has_victim
         & !(tags[victim].valid & tags[victim].dirty & wb_valid) then
        -- evict the victim way
        if tags[victim].valid & tags[victim].dirty then
          wb_valid := true;
          wb_line := tags[victim].line;
          if VARIANT = V_NO_DATA_BYPASS then
            wb_data := pre_data[victim];
          else
            wb_data := data[victim];
          endif;
        endif;
        tags[victim].valid := false;
        tags[victim].pending := true;
        tags[victim].line := s1.req.line;
        tags[victim].dirty := false;
        mshr[m].valid := true;
        mshr[m].line := s1.req.line;
        mshr[m].way := victim;
        mshr[m].fill_issued := false;
        mshr[m].filled := false;
        mshr[m].count := 1;
        mshr[m].queue[0] := s1.req;
        ClearStage1();
      endif;
    endif;
  endif;

  -- accept from the port into a free stage 1
  if !s1.valid & port.valid then
    s1.valid := true;
    s1.req.line := port.line;
    s1.req.op := port.op;
    s1.req.ref_old := golden[port.line];
    Apply(port.op, golden[port.line]);
    if VARIANT = V_NO_TAG_BYPASS then
      s1.tags := pre_tags;
    endif;
    port.valid := false;
    undefine port.line;
    undefine port.op;
  endif;
end;
end;

-- a line is in the cache, the write-back buffer or DRAM with its last value
ruleset l: line_t do
  invariant "no lost update when idle"
    (!s1.valid & !s2.valid & !port.valid
     & forall k: mshr_t do !mshr[k].valid & mshr[k].count = 0 endforall)
    ->
    ((exists w: way_t do tags[w].valid & tags[w].line = l endexists)
       ? (forall w: way_t do !(tags[w].valid & tags[w].line = l) | data[w] = golden[l] endforall)
       : ((wb_valid & wb_line = l) ? wb_data = golden[l] : dram[l] = golden[l]));
end;

liveness "every request completes"
  CHECK_PROGRESS = 0 | !s1.valid & !s2.valid & !port.valid
  & forall k: mshr_t do !mshr[k].valid & mshr[k].count = 0 endforall;
