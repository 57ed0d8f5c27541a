-- SIZES
const
  SQ_SIZE : 2;
  CQ_SIZE : 2;
  NUM_TAGS : 2;
  NUM_CIDS : 3;
  MAX_FETCH : 8;
  PAGE_ENTRIES : 2;  -- a fetch past a page end is two reads on one ID
  WQ_DEPTH : 4;  -- a data write and a CQE per tag
  ALL_KINDS : true;  -- Writes and parse errors besides Reads and Flushes

type
  sq_ptr_t : 0..SQ_SIZE-1;
  cq_ptr_t : 0..CQ_SIZE-1;
  sq_count_t : 0..SQ_SIZE;
  cq_count_t : 0..CQ_SIZE;
  tag_count_t : 0..NUM_TAGS;
  wq_count_t : 0..WQ_DEPTH;
  wq_index_t : 0..WQ_DEPTH-1;
  fetch_index_t : 0..SQ_SIZE-1;

  cid_t : scalarset(NUM_CIDS);
  tag_t : scalarset(NUM_TAGS);

  kind_t : enum { K_READ, K_WRITE, K_FLUSH, K_BAD };  -- K_BAD fails a parse check
  host_cmd_state_t : enum { H_FREE, H_WRITTEN, H_RUNG };
  ftl_state_t : enum { F_WORK, F_DONE, F_ABORTED };
  data_state_t : enum { D_NONE, D_POSTED, D_AW, D_AR, D_R, D_DONE };
  cqe_state_t : enum { C_NONE, C_SENT };
  write_kind_t : enum { W_DATA, W_CQE };

  -- host memory
  sq_entry_t : record
    cid : cid_t;
    kind : kind_t;
    parsed : boolean;
  end;

  cq_entry_t : record
    phase : boolean;
    unconsumed : boolean;
    cid : cid_t;
    sqhd : sq_ptr_t;
  end;

  host_cmd_t : record
    state : host_cmd_state_t;
    kind : kind_t;
    data_landed : boolean;
  end;

  -- device
  tag_entry_t : record
    busy : boolean;
    cid : cid_t;
    kind : kind_t;
    ftl : ftl_state_t;
    data : data_state_t;
    cqe : cqe_state_t;
  end;

  fetched_sqe_t : record
    slot : sq_ptr_t;
    cid : cid_t;
    kind : kind_t;
  end;

  write_rec_t : record
    kind : write_kind_t;
    tag : tag_t;
    cid : cid_t;
    slot : cq_ptr_t;
    phase : boolean;
    sqhd : sq_ptr_t;
  end;

var
  -- HOST
  reset_allowed : boolean;
  reset_budget : 0..1;
  host_sq_tail : sq_ptr_t;
  host_sq_head : sq_ptr_t;
  host_cq_head : cq_ptr_t;
  host_cq_phase : boolean;
  host_cmd : array [cid_t] of host_cmd_t;
  sq_mem : array [sq_ptr_t] of sq_entry_t;
  cq_mem : array [cq_ptr_t] of cq_entry_t;

  -- REGISTERS
  cc_en : boolean;
  csts_rdy : boolean;
  resetting : boolean;
  abort_done : boolean;
  admin_cfg_valid : boolean;  -- AQA, ASQ and ACQ
  db_sq_tail : sq_ptr_t;
  db_cq_head : cq_ptr_t;

  -- QUEUE STATE
  sq_admitted : sq_ptr_t;
  sq_fetched : sq_ptr_t;
  sq_head : sq_ptr_t;
  fetch_outstanding : boolean;
  cq_tail : cq_ptr_t;
  cq_phase : boolean;
  cq_owed : cq_count_t;
  tags_reserved : tag_count_t;
  tag : array [tag_t] of tag_entry_t;

  -- READ CHANNEL
  ar_pending : boolean;  -- an accepted read has not returned
  ar_start : sq_ptr_t;
  ar_count : sq_count_t;  -- entries of that read
  ar_rest : sq_count_t;  -- entries of a second read not yet accepted
  r_count : sq_count_t;
  r_data : array [fetch_index_t] of fetched_sqe_t;

  -- WRITE CHANNEL, ONE ID
  wq_count : wq_count_t;
  wq : array [wq_index_t] of write_rec_t;
  bq_count : wq_count_t;
  bq : array [wq_index_t] of write_rec_t;

-- POINTER HELPERS
function sq_next(p : sq_ptr_t) : sq_ptr_t;
begin
  return (p + 1) % SQ_SIZE;
end;

function cq_next(p : cq_ptr_t) : cq_ptr_t;
begin
  return (p + 1) % CQ_SIZE;
end;

function sq_distance(from_ptr : sq_ptr_t; to_ptr : sq_ptr_t) : sq_count_t;
begin
  return (to_ptr + SQ_SIZE - from_ptr) % SQ_SIZE;
end;

function cq_used() : cq_count_t;
begin
  return (cq_tail + CQ_SIZE - db_cq_head) % CQ_SIZE;
end;

-- CQ room counts completions that admitted commands still owe
function cq_room() : -CQ_SIZE..CQ_SIZE;
begin
  return CQ_SIZE - 1 - cq_used() - cq_owed;
end;

function tags_busy() : tag_count_t;
var n : tag_count_t;
begin
  n := 0;
  for t : tag_t do
    if tag[t].busy then n := n + 1; endif;
  endfor;
  return n;
end;

function tags_available() : -NUM_TAGS..NUM_TAGS;
begin
  return NUM_TAGS - tags_busy() - tags_reserved;
end;

function data_done(t : tag_t) : boolean;
begin
  return tag[t].kind = K_FLUSH | tag[t].kind = K_BAD | tag[t].data = D_DONE;
end;

procedure free_tag(t : tag_t);
begin
  tag[t].busy := false;
  undefine tag[t].cid;
  undefine tag[t].kind;
  undefine tag[t].ftl;
  undefine tag[t].data;
  undefine tag[t].cqe;
end;

procedure wq_push(rec : write_rec_t);
begin
  assert wq_count < WQ_DEPTH "write channel overflow";
  wq[wq_count] := rec;
  wq_count := wq_count + 1;
end;

procedure bq_push(rec : write_rec_t);
begin
  assert bq_count < WQ_DEPTH "B channel overflow";
  bq[bq_count] := rec;
  bq_count := bq_count + 1;
end;

procedure wq_pop();
begin
  for i : wq_index_t do
    if i < WQ_DEPTH - 1 & i + 1 < wq_count then
      wq[i] := wq[i + 1];
    endif;
  endfor;
  wq_count := wq_count - 1;
  undefine wq[wq_count];
end;

procedure bq_pop();
begin
  for i : wq_index_t do
    if i < WQ_DEPTH - 1 & i + 1 < bq_count then
      bq[i] := bq[i + 1];
    endif;
  endfor;
  bq_count := bq_count - 1;
  undefine bq[bq_count];
end;

procedure r_pop();
begin
  for i : fetch_index_t do
    if i < SQ_SIZE - 1 & i + 1 < r_count then
      r_data[i] := r_data[i + 1];
    endif;
  endfor;
  r_count := r_count - 1;
  undefine r_data[r_count];
end;

-- Control flops return to reset. The admin pair's configuration stays.
procedure clear_control_state();
begin
  db_sq_tail := 0;
  db_cq_head := 0;
  sq_admitted := 0;
  sq_fetched := 0;
  sq_head := 0;
  fetch_outstanding := false;
  cq_tail := 0;
  cq_phase := true;
  cq_owed := 0;
  tags_reserved := 0;
  for t : tag_t do
    free_tag(t);
  endfor;
  ar_pending := false;
  undefine ar_start;
  ar_count := 0;
  ar_rest := 0;
  r_count := 0;
  undefine r_data;
  wq_count := 0;
  undefine wq;
  bq_count := 0;
  undefine bq;
  abort_done := false;
end;

procedure clear_host_state();
begin
  host_sq_tail := 0;
  host_sq_head := 0;
  host_cq_head := 0;
  host_cq_phase := true;
  for c : cid_t do
    host_cmd[c].state := H_FREE;
    undefine host_cmd[c].kind;
    undefine host_cmd[c].data_landed;
  endfor;
  undefine sq_mem;
  for s : cq_ptr_t do
    cq_mem[s].phase := false;
    cq_mem[s].unconsumed := false;
    undefine cq_mem[s].cid;
    undefine cq_mem[s].sqhd;
  endfor;
end;

-- START
ruleset allow : boolean do
  startstate "enabled pair"
  begin
    reset_allowed := allow;
    reset_budget := 1;
    admin_cfg_valid := true;
    cc_en := true;
    csts_rdy := true;
    resetting := false;
    clear_control_state();
    clear_host_state();
  end;
endruleset;

-- HOST SUBMISSION
ruleset c : cid_t; k : kind_t do
  rule "host writes SQE"
    cc_en & csts_rdy & host_cmd[c].state = H_FREE
    & sq_next(host_sq_tail) != host_sq_head
    & (ALL_KINDS | k = K_READ | k = K_FLUSH)
  ==>
  begin
    assert isundefined(sq_mem[host_sq_tail].cid) "SQ slot still owned";
    sq_mem[host_sq_tail].cid := c;
    sq_mem[host_sq_tail].kind := k;
    sq_mem[host_sq_tail].parsed := false;
    host_cmd[c].state := H_WRITTEN;
    host_cmd[c].kind := k;
    host_cmd[c].data_landed := false;
    host_sq_tail := sq_next(host_sq_tail);
  end;
endruleset;

rule "host rings SQ tail"
  cc_en & csts_rdy & db_sq_tail != host_sq_tail
==>
begin
  db_sq_tail := host_sq_tail;
  for c : cid_t do
    if host_cmd[c].state = H_WRITTEN then
      host_cmd[c].state := H_RUNG;
    endif;
  endfor;
end;

-- ADMISSION
rule "admit entry"
  cc_en & csts_rdy & !resetting
  & sq_distance(sq_admitted, db_sq_tail) > 0
  & sq_distance(sq_fetched, sq_admitted) < MAX_FETCH
  & cq_room() > 0
  & tags_available() > 0
==>
begin
  sq_admitted := sq_next(sq_admitted);
  cq_owed := cq_owed + 1;
  tags_reserved := tags_reserved + 1;
end;

-- FETCH
rule "fetch read"
  cc_en & csts_rdy & !resetting & !fetch_outstanding
  & sq_fetched != sq_admitted
==>
begin
  assert !ar_pending & r_count = 0 & ar_rest = 0 "read issued while a fetch is outstanding";
  ar_pending := true;
  ar_start := sq_fetched;
  ar_count := sq_distance(sq_fetched, sq_admitted);
  if ar_count > PAGE_ENTRIES - sq_fetched % PAGE_ENTRIES then
    ar_rest := ar_count - (PAGE_ENTRIES - sq_fetched % PAGE_ENTRIES);
    ar_count := PAGE_ENTRIES - sq_fetched % PAGE_ENTRIES;
  endif;
  sq_fetched := sq_admitted;
  fetch_outstanding := true;
end;

-- The second read of a split fetch is accepted after the first, on the same
-- ID, and never while the drain runs. Reads of one ID return in order, which
-- this model gets by taking the second only after the first has returned.
rule "fetch second read"
  ar_rest > 0 & !resetting & !ar_pending
==>
begin
  ar_pending := true;
  ar_start := (sq_fetched + SQ_SIZE - ar_rest) % SQ_SIZE;
  ar_count := ar_rest;
  ar_rest := 0;
end;

rule "host memory returns SQEs"
  ar_pending
==>
var slot : sq_ptr_t;
begin
  slot := ar_start;
  for i : fetch_index_t do
    if i < ar_count then
      if isundefined(sq_mem[slot].cid) then
        error "fetch read an SQ slot the host has not written";
      endif;
      r_data[r_count + i].slot := slot;
      r_data[r_count + i].cid := sq_mem[slot].cid;
      r_data[r_count + i].kind := sq_mem[slot].kind;
      slot := sq_next(slot);
    endif;
  endfor;
  r_count := r_count + ar_count;
  ar_pending := false;
  undefine ar_start;
  ar_count := 0;
end;

-- PARSE
ruleset t : tag_t do
  rule "parse SQE"
    r_count > 0 & !resetting & !tag[t].busy
  ==>
  var entry : fetched_sqe_t;
  begin
    entry := r_data[0];
    assert fetch_outstanding "SQE returned with no fetch outstanding";
    assert tags_reserved > 0 "SQE without a reserved tag";
    assert !sq_mem[entry.slot].parsed "SQE parsed twice";
    assert entry.slot = sq_head "SQE parsed out of ring order";
    sq_mem[entry.slot].parsed := true;
    tags_reserved := tags_reserved - 1;
    tag[t].busy := true;
    tag[t].cid := entry.cid;
    tag[t].kind := entry.kind;
    if entry.kind = K_BAD then
      tag[t].ftl := F_DONE;
    else
      tag[t].ftl := F_WORK;
    endif;
    tag[t].data := D_NONE;
    tag[t].cqe := C_NONE;
    sq_head := sq_next(entry.slot);
    r_pop();
    if r_count = 0 & ar_rest = 0 & !ar_pending then
      fetch_outstanding := false;
    endif;
  end;
endruleset;

rule "parse discards SQE"
  r_count > 0 & resetting
==>
begin
  assert fetch_outstanding "SQE returned with no fetch outstanding";
  assert tags_reserved > 0 "SQE without a reserved tag";
  tags_reserved := tags_reserved - 1;
  cq_owed := cq_owed - 1;
  r_pop();
  if r_count = 0 & ar_rest = 0 & !ar_pending then
    fetch_outstanding := false;
  endif;
end;

-- FTL
ruleset t : tag_t do
  rule "FTL posts read data"
    !resetting & tag[t].busy & tag[t].kind = K_READ
    & tag[t].ftl = F_WORK & tag[t].data = D_NONE
  ==>
  begin
    tag[t].data := D_POSTED;
  end;

  rule "FTL completion reaches join"
    !resetting & tag[t].busy & tag[t].ftl = F_WORK
    & (tag[t].kind = K_FLUSH
       | (tag[t].kind = K_READ & tag[t].data != D_NONE)
       | (tag[t].kind = K_WRITE & tag[t].data = D_DONE))
  ==>
  begin
    tag[t].ftl := F_DONE;
  end;
endruleset;

-- DATA MOVER
ruleset t : tag_t do
  rule "data write AW"
    cc_en & !resetting & tag[t].busy & tag[t].data = D_POSTED
    & wq_count < WQ_DEPTH
  ==>
  var rec : write_rec_t;
  begin
    rec.kind := W_DATA;
    rec.tag := t;
    rec.cid := tag[t].cid;
    wq_push(rec);
    tag[t].data := D_AW;
  end;
endruleset;

-- Write data: one host read, posted to the FTL when it lands
ruleset t : tag_t do
  rule "data read AR"
    cc_en & !resetting & tag[t].busy & tag[t].kind = K_WRITE & tag[t].data = D_NONE
  ==>
  begin
    tag[t].data := D_AR;
  end;

  rule "host memory returns write data"
    tag[t].busy & tag[t].data = D_AR
  ==>
  begin
    assert host_cmd[tag[t].cid].state = H_RUNG "data read for a command not submitted";
    assert host_cmd[tag[t].cid].kind = K_WRITE "data read for a command without write data";
    host_cmd[tag[t].cid].data_landed := true;
    tag[t].data := D_R;
  end;

  rule "write data lands"
    tag[t].busy & tag[t].data = D_R
  ==>
  begin
    if resetting then
      tag[t].data := D_NONE;
    else
      tag[t].data := D_DONE;
    endif;
  end;
endruleset;

ruleset t : tag_t do
  rule "data-done reaches join"
    tag[t].busy & tag[t].data = D_AW & !resetting
  ==>
  begin
    tag[t].data := D_DONE;
  end;

  rule "FTL completion and data-done together"
    tag[t].busy & tag[t].data = D_AW & tag[t].ftl = F_WORK & !resetting
  ==>
  begin
    tag[t].data := D_DONE;
    tag[t].ftl := F_DONE;
  end;
endruleset;

-- COMPLETION
ruleset t : tag_t do
  rule "CQE write AW"
    cc_en & !resetting & tag[t].busy & tag[t].cqe = C_NONE
    & tag[t].ftl = F_DONE & data_done(t) & wq_count < WQ_DEPTH
  ==>
  var rec : write_rec_t;
  begin
    assert cq_next(cq_tail) != db_cq_head "CQE posted to a full CQ";
    assert cq_owed > 0 "CQE without an owed entry";
    rec.kind := W_CQE;
    rec.tag := t;
    rec.cid := tag[t].cid;
    rec.slot := cq_tail;
    rec.phase := cq_phase;
    rec.sqhd := sq_head;
    wq_push(rec);
    tag[t].cqe := C_SENT;
    cq_owed := cq_owed - 1;
    if cq_tail = CQ_SIZE - 1 then
      cq_phase := !cq_phase;
    endif;
    cq_tail := cq_next(cq_tail);
  end;
endruleset;

-- HOST MEMORY, WRITES IN AW ORDER
rule "host memory takes write"
  wq_count > 0
==>
var rec : write_rec_t;
begin
  rec := wq[0];
  if rec.kind = W_DATA then
    assert host_cmd[rec.cid].state = H_RUNG "data for a command not submitted";
    assert host_cmd[rec.cid].kind = K_READ "data for a command without data";
    host_cmd[rec.cid].data_landed := true;
  else
    assert !cq_mem[rec.slot].unconsumed "CQE overwrote an unconsumed entry";
    assert host_cmd[rec.cid].state = H_RUNG "CQE for a command not submitted";
    if host_cmd[rec.cid].kind = K_READ | host_cmd[rec.cid].kind = K_WRITE then
      assert host_cmd[rec.cid].data_landed "CQE ahead of its data";
    endif;
    cq_mem[rec.slot].phase := rec.phase;
    cq_mem[rec.slot].unconsumed := true;
    cq_mem[rec.slot].cid := rec.cid;
    cq_mem[rec.slot].sqhd := rec.sqhd;
  endif;
  wq_pop();
  bq_push(rec);
end;

-- B RESPONSES, in order, marked discarded during the drain
rule "B response"
  bq_count > 0
==>
var rec : write_rec_t;
begin
  rec := bq[0];
  assert tag[rec.tag].busy "B for a free tag";
  assert tag[rec.tag].cid = rec.cid "B charged to a reused tag";
  if rec.kind = W_DATA then
    assert tag[rec.tag].data = D_AW | tag[rec.tag].data = D_DONE
      "data B without a data write";
  else
    assert tag[rec.tag].cqe = C_SENT "CQE B without a CQE";
    free_tag(rec.tag);
  endif;
  bq_pop();
end;

-- HOST COMPLETION HANDLING
rule "host consumes CQE"
  cq_mem[host_cq_head].phase = host_cq_phase
==>
var c : cid_t;
var new_head : sq_ptr_t;
var slot : sq_ptr_t;
begin
  assert cq_mem[host_cq_head].unconsumed "host found a stale phase";
  c := cq_mem[host_cq_head].cid;
  new_head := cq_mem[host_cq_head].sqhd;
  assert host_cmd[c].state = H_RUNG "CQE for a command not outstanding";
  if host_cmd[c].kind = K_READ | host_cmd[c].kind = K_WRITE then
    assert host_cmd[c].data_landed "CQE consumed before its data";
  endif;
  assert sq_distance(host_sq_head, new_head) <= sq_distance(host_sq_head, host_sq_tail)
    "SQHD beyond the tail";

  -- release SQ slots up to SQHD
  slot := host_sq_head;
  while slot != new_head do
    assert !isundefined(sq_mem[slot].cid) "SQHD passed an empty slot";
    assert sq_mem[slot].parsed "SQHD passed an SQE not parsed";
    undefine sq_mem[slot];
    slot := sq_next(slot);
  endwhile;
  host_sq_head := new_head;

  host_cmd[c].state := H_FREE;
  undefine host_cmd[c].kind;
  undefine host_cmd[c].data_landed;
  cq_mem[host_cq_head].unconsumed := false;
  undefine cq_mem[host_cq_head].cid;
  undefine cq_mem[host_cq_head].sqhd;
  if host_cq_head = CQ_SIZE - 1 then
    host_cq_phase := !host_cq_phase;
  endif;
  host_cq_head := cq_next(host_cq_head);
end;

rule "host rings CQ head"
  cc_en & csts_rdy & db_cq_head != host_cq_head
==>
begin
  assert (host_cq_head + CQ_SIZE - db_cq_head) % CQ_SIZE <= cq_used()
    "CQ head doorbell beyond the tail";
  db_cq_head := host_cq_head;
end;

-- CONTROLLER RESET
rule "host clears CC.EN"
  reset_allowed & reset_budget > 0 & cc_en & csts_rdy
==>
begin
  reset_budget := 0;
  cc_en := false;
  resetting := true;
end;

rule "FTL abort handshake"
  resetting & !abort_done
==>
begin
  for t : tag_t do
    if tag[t].busy then
      if tag[t].ftl = F_WORK then
        tag[t].ftl := F_ABORTED;
      endif;
      if tag[t].data = D_POSTED then
        tag[t].data := D_NONE;
      endif;
    endif;
  endfor;
  abort_done := true;
end;

rule "reset drain complete"
  resetting & abort_done & !ar_pending & r_count = 0
  & wq_count = 0 & bq_count = 0
  & forall t : tag_t do
      !(tag[t].busy & (tag[t].data = D_AR | tag[t].data = D_R))
    endforall
==>
begin
  -- A split fetch whose second read was never accepted stays outstanding
  -- until the clear below, as its tracker does.
  assert !fetch_outstanding | ar_rest > 0 "fetch still outstanding after the drain";
  -- Tags reserved for admitted but unfetched entries have no response to
  -- retire them, so only the clear returns them to the pool.
  for t : tag_t do
    if tag[t].busy then
      assert tag[t].cqe = C_NONE "tag held past its CQE's B";
    endif;
  endfor;
  clear_control_state();
  resetting := false;
  csts_rdy := false;
end;

rule "host re-enables"
  !cc_en & !csts_rdy & !resetting
==>
begin
  assert admin_cfg_valid "admin queue configuration lost";
  clear_host_state();
  cc_en := true;
  csts_rdy := true;
end;

-- PROPERTIES
function owed_by_tags() : 0..NUM_TAGS;
var n : 0..NUM_TAGS;
begin
  n := 0;
  for t : tag_t do
    if tag[t].busy then
      if tag[t].cqe = C_NONE then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function cqes_in_host() : 0..CQ_SIZE + WQ_DEPTH;
var n : 0..CQ_SIZE + WQ_DEPTH;
begin
  n := 0;
  for s : cq_ptr_t do
    if cq_mem[s].unconsumed then n := n + 1; endif;
  endfor;
  for i : wq_index_t do
    if i < wq_count then
      if wq[i].kind = W_CQE then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

invariant "CQ room never overbooked"
  cq_used() + cq_owed <= CQ_SIZE - 1;

invariant "owed completions match admitted commands"
  cq_owed = tags_reserved + owed_by_tags();

invariant "no tag owned twice"
  tags_busy() + tags_reserved <= NUM_TAGS;

invariant "one fetch at a time"
  (ar_pending | r_count > 0) -> fetch_outstanding;

invariant "unconsumed and posted CQEs fit the CQ"
  cqes_in_host() <= CQ_SIZE - 1;

liveness "every command completes"
  forall c : cid_t do host_cmd[c].state = H_FREE endforall;
