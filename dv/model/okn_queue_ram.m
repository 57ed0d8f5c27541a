-- SIZES AND OPTIONS
const
  NUM_SQ : 2;
  NUM_CQ : 2;
  SQ_SLOTS : 3;             -- ring entries, the size field is one less
  CQ_SLOTS : 3;
  CAP : 1;                  -- level cap, 8 in the RTL
  D2_ADMIT_BYPASS : true;   -- D2 takes the pointers written by P4 in D1
  P4_TAIL_BYPASS : true;    -- P4 takes the tail written in P3
  P5_TAIL_BYPASS : true;    -- P5 takes the tail written in P4 and in P5
  P5_HEAD_BYPASS : true;    -- P5 takes the CQ head written in P5
  DROP_TWO : true;          -- P3 drops a pick whose SQ or CQ is in P4 or P5
  FW_RECREATE : true;       -- firmware stops, deletes and creates SQ 1
  RESET_CLEAR : true;       -- controller reset clear at any cycle
  JUNK_MAX : SQ_SLOTS - 1;  -- RAM contents at the start range over 0..JUNK_MAX
  STEP_MAX : 2;             -- entries a doorbell can move its pointer
  SHARED_ONLY : false;      -- both SQs on CQ 0

type
  sq_t : 0..NUM_SQ-1;
  cq_t : 0..NUM_CQ-1;
  sq_ptr_t : 0..SQ_SLOTS-1;
  level_t : 0..CAP;
  count_t : 1..CAP;
  db_kind_t : enum { DB_SQ, DB_CQ };
  fw_phase_t : enum { FW_RUN, FW_STOPPED, FW_DELETED };

  doorbell_t : record
    valid : boolean;
    kind : db_kind_t;
    q : sq_t;                -- SQ or CQ number, both rings have SQ_SLOTS entries
    value : sq_ptr_t;
    raw : sq_ptr_t;          -- admitted or reserve pointer read in D1
    fwd_valid : boolean;     -- written by P4 in the cycle of the read
    fwd : sq_ptr_t;
  end;

  pick_t : record
    valid : boolean;
    q : sq_t;
  end;

  admit_t : record
    valid : boolean;
    q : sq_t;
    c : cq_t;
    n : count_t;
    raw_adm : sq_ptr_t;
    raw_rsv : sq_ptr_t;
    raw_tail : sq_ptr_t;
    tail_fwd : boolean;      -- raw_tail is the tail written in P3
  end;

  level_write_t : record
    valid : boolean;
    q : sq_t;
    c : cq_t;
    adm : sq_ptr_t;
    rsv : sq_ptr_t;
    tail : sq_ptr_t;
  end;

  state_t : record
    -- flops
    sq_enable : array [sq_t] of boolean;
    sq_stop : array [sq_t] of boolean;
    sq_cq : array [sq_t] of cq_t;
    sq_level : array [sq_t] of level_t;
    cq_level : array [cq_t] of level_t;
    cq_head : array [cq_t] of sq_ptr_t;

    -- RAMs and their written bits
    ram_tail : array [sq_t] of sq_ptr_t;
    ram_adm : array [sq_t] of sq_ptr_t;
    ram_rsv : array [cq_t] of sq_ptr_t;
    written_tail : array [sq_t] of boolean;
    written_adm : array [sq_t] of boolean;
    written_rsv : array [cq_t] of boolean;

    -- pipeline
    d1 : doorbell_t;
    d2 : doorbell_t;
    p3 : pick_t;
    p4 : admit_t;
    p5 : level_write_t;

    -- what the pointers really are
    true_tail : array [sq_t] of sq_ptr_t;
    true_adm : array [sq_t] of sq_ptr_t;
    true_rsv : array [cq_t] of sq_ptr_t;
    cq_posted : array [cq_t] of sq_ptr_t;   -- CQ tail of the completion unit
    host_tail : array [sq_t] of sq_ptr_t;   -- last tail the host rang
    host_head : array [cq_t] of sq_ptr_t;   -- last head the host rang
    fw : fw_phase_t;
  end;

var
  st : state_t;

-- HELPERS
function dist(from_ptr : sq_ptr_t; to_ptr : sq_ptr_t) : 0..SQ_SLOTS-1;
begin
  return (to_ptr + SQ_SLOTS - from_ptr) % SQ_SLOTS;
end;

function cap(x : 0..SQ_SLOTS) : level_t;
begin
  if x > CAP then return CAP; endif;
  return x;
end;

function sq_avail(tail : sq_ptr_t; adm : sq_ptr_t) : level_t;
begin
  return cap(dist(adm, tail));
end;

function cq_room(head : sq_ptr_t; rsv : sq_ptr_t) : level_t;
begin
  return cap(SQ_SLOTS - 1 - dist(head, rsv));
end;

procedure idle_doorbell(var d : doorbell_t);
begin
  d.valid := false;
  undefine d.kind;
  undefine d.q;
  undefine d.value;
  undefine d.raw;
  d.fwd_valid := false;
  undefine d.fwd;
end;

procedure idle_pick(var p : pick_t);
begin
  p.valid := false;
  undefine p.q;
end;

procedure idle_admit(var a : admit_t);
begin
  a.valid := false;
  undefine a.q;
  undefine a.c;
  undefine a.n;
  undefine a.raw_adm;
  undefine a.raw_rsv;
  undefine a.raw_tail;
  a.tail_fwd := false;
end;

procedure idle_level_write(var w : level_write_t);
begin
  w.valid := false;
  undefine w.q;
  undefine w.c;
  undefine w.adm;
  undefine w.rsv;
  undefine w.tail;
end;

-- Controller reset clear and queue creation: flops and written bits reset,
-- RAM words stay as they are.
procedure clear_all(var s : state_t; shared : boolean);
begin
  for q : sq_t do
    s.sq_enable[q] := true;
    s.sq_stop[q] := false;
    if shared then s.sq_cq[q] := 0; else s.sq_cq[q] := q; endif;
    s.sq_level[q] := 0;
    s.written_tail[q] := false;
    s.written_adm[q] := false;
    s.true_tail[q] := 0;
    s.true_adm[q] := 0;
    s.host_tail[q] := 0;
  endfor;
  for c : cq_t do
    s.cq_level[c] := cap(SQ_SLOTS - 1);
    s.cq_head[c] := 0;
    s.written_rsv[c] := false;
    s.true_rsv[c] := 0;
    s.cq_posted[c] := 0;
    s.host_head[c] := 0;
  endfor;
  idle_doorbell(s.d1);
  idle_doorbell(s.d2);
  idle_pick(s.p3);
  idle_admit(s.p4);
  idle_level_write(s.p5);
  s.fw := FW_RUN;
end;

-- START
ruleset shared : boolean; junk : 0..JUNK_MAX do
  startstate "queues created over old RAM words"
  begin
    for q : sq_t do
      st.ram_tail[q] := junk;
      st.ram_adm[q] := junk;
      st.ram_rsv[q] := junk;
    endfor;
    clear_all(st, shared | SHARED_ONLY);
  end;
endruleset;

-- ONE CLOCK CYCLE
-- Inputs: a doorbell entering D1 (0 none, 1 SQ tail, 2 CQ head), the pick
-- entering P3 (NUM_SQ for none) and the count it will get, and a completion
-- posting one owed CQE (NUM_CQ for none).
ruleset db_in : 0..2; db_q : sq_t; db_step : 1..STEP_MAX; pick_in : 0..NUM_SQ; n_in : count_t;
        post_cq : 0..NUM_CQ do
  rule "cycle"
    (db_in = 0 -> (db_q = 0 & db_step = 1))
    & (db_in = 1 -> (dist(st.true_adm[db_q], st.host_tail[db_q]) + db_step <= SQ_SLOTS - 1
                     & st.sq_enable[db_q]))
    & (db_in = 2 -> (db_q < NUM_CQ & dist(st.host_head[db_q], st.cq_posted[db_q]) >= db_step))
    & (pick_in = NUM_SQ -> n_in = 1)
    & (post_cq < NUM_CQ -> dist(st.cq_posted[post_cq], st.true_rsv[post_cq]) > 0)
  ==>
  var old : state_t;
  var db_sq_write : boolean;
  var db_cq_write : boolean;
  var other : sq_ptr_t;
  var adm_new : sq_ptr_t;
  var rsv_new : sq_ptr_t;
  var adm_now : sq_ptr_t;
  var rsv_now : sq_ptr_t;
  var tail_now : sq_ptr_t;
  var tail_use : sq_ptr_t;
  var head_use : sq_ptr_t;
  var q : sq_t;
  var c : cq_t;
  var blocked : boolean;
  begin
    old := st;

    -- D2: check and apply, the doorbell path has no stall
    db_sq_write := false;
    db_cq_write := false;
    if old.d2.valid then
      if old.d2.fwd_valid then
        other := old.d2.fwd;
      elsif (old.d2.kind = DB_SQ & old.written_adm[old.d2.q])
            | (old.d2.kind = DB_CQ & old.written_rsv[old.d2.q]) then
        other := old.d2.raw;
      else
        other := 0;
      endif;
      if old.d2.kind = DB_SQ then
        db_sq_write := old.sq_enable[old.d2.q];
      else
        db_cq_write := true;
      endif;
    endif;

    -- P4: admission RAM writes
    idle_level_write(st.p5);
    if old.p4.valid then
      q := old.p4.q;
      c := old.p4.c;
      if old.written_adm[q] then adm_now := old.p4.raw_adm; else adm_now := 0; endif;
      if old.written_rsv[c] then rsv_now := old.p4.raw_rsv; else rsv_now := 0; endif;
      if old.p4.tail_fwd | old.written_tail[q] then tail_now := old.p4.raw_tail; else tail_now := 0; endif;
      assert adm_now = old.true_adm[q] "admission read a stale admitted pointer";
      assert rsv_now = old.true_rsv[c] "admission read a stale reserve pointer";
      assert old.p4.n <= dist(old.true_adm[q], old.true_tail[q]) "admitted past the SQ tail";
      assert old.p4.n <= SQ_SLOTS - 1 - dist(old.cq_head[c], old.true_rsv[c])
        "admitted past the CQ room";
      assert !(q = 1 & old.fw = FW_DELETED) "admission of a deleted SQ";
      adm_new := (adm_now + old.p4.n) % SQ_SLOTS;
      rsv_new := (rsv_now + old.p4.n) % SQ_SLOTS;
      st.ram_adm[q] := adm_new;
      st.written_adm[q] := true;
      st.true_adm[q] := adm_new;
      st.ram_rsv[c] := rsv_new;
      st.written_rsv[c] := true;
      st.true_rsv[c] := rsv_new;
      st.p5.valid := true;
      st.p5.q := q;
      st.p5.c := c;
      st.p5.adm := adm_new;
      st.p5.rsv := rsv_new;
      st.p5.tail := tail_now;
      if P5_TAIL_BYPASS & db_sq_write & old.d2.q = q then
        st.p5.tail := old.d2.value;
      endif;
    endif;

    -- P5: levels from both pointers
    if old.p5.valid then
      q := old.p5.q;
      c := old.p5.c;
      tail_use := old.p5.tail;
      if P5_TAIL_BYPASS & db_sq_write & old.d2.q = q then
        tail_use := old.d2.value;
      endif;
      head_use := old.cq_head[c];
      if P5_HEAD_BYPASS & db_cq_write & old.d2.q = c then
        head_use := old.d2.value;
      endif;
      st.sq_level[q] := sq_avail(tail_use, old.p5.adm);
      st.cq_level[c] := cq_room(head_use, old.p5.rsv);
    endif;

    -- D2 writes
    if db_sq_write then
      q := old.d2.q;
      st.ram_tail[q] := old.d2.value;
      st.written_tail[q] := true;
      st.true_tail[q] := old.d2.value;
      if old.p5.valid & old.p5.q = q then
        assert sq_avail(old.d2.value, other) = st.sq_level[q] "doorbell and admission disagree";
      endif;
      st.sq_level[q] := sq_avail(old.d2.value, other);
    endif;
    if db_cq_write then
      c := old.d2.q;
      st.cq_head[c] := old.d2.value;
      if old.p5.valid & old.p5.c = c then
        assert cq_room(old.d2.value, other) = st.cq_level[c] "CQ doorbell and admission disagree";
      endif;
      st.cq_level[c] := cq_room(old.d2.value, other);
    endif;

    -- D1 to D2: RAM read, bypass of the P4 write in the same cycle
    st.d2 := old.d1;
    if old.d1.valid then
      if old.d1.kind = DB_SQ then
        st.d2.raw := old.ram_adm[old.d1.q];
        if D2_ADMIT_BYPASS & old.p4.valid & old.p4.q = old.d1.q then
          st.d2.fwd_valid := true;
          st.d2.fwd := adm_new;
        endif;
      else
        st.d2.raw := old.ram_rsv[old.d1.q];
        if D2_ADMIT_BYPASS & old.p4.valid & old.p4.c = old.d1.q then
          st.d2.fwd_valid := true;
          st.d2.fwd := rsv_new;
        endif;
      endif;
    endif;

    -- new doorbell
    idle_doorbell(st.d1);
    if db_in = 1 then
      st.host_tail[db_q] := (old.host_tail[db_q] + db_step) % SQ_SLOTS;
      st.d1.valid := true;
      st.d1.kind := DB_SQ;
      st.d1.q := db_q;
      st.d1.value := st.host_tail[db_q];
    elsif db_in = 2 then
      st.d1.valid := true;
      st.d1.kind := DB_CQ;
      st.d1.q := db_q;
      st.host_head[db_q] := (old.host_head[db_q] + db_step) % SQ_SLOTS;
      st.d1.value := st.host_head[db_q];
    endif;

    -- P3: count from the level flops, drop checks, RAM reads
    idle_admit(st.p4);
    if old.p3.valid then
      q := old.p3.q;
      c := old.sq_cq[q];
      blocked := !old.sq_enable[q] | old.sq_stop[q];
      if old.p4.valid & (old.p4.q = q | old.p4.c = c) then blocked := true; endif;
      if DROP_TWO & old.p5.valid & (old.p5.q = q | old.p5.c = c) then blocked := true; endif;
      if n_in > old.sq_level[q] | n_in > old.cq_level[c] then blocked := true; endif;
      if !blocked then
        st.p4.valid := true;
        st.p4.q := q;
        st.p4.c := c;
        st.p4.n := n_in;
        st.p4.raw_adm := old.ram_adm[q];
        st.p4.raw_rsv := old.ram_rsv[c];
        st.p4.raw_tail := old.ram_tail[q];
        if P4_TAIL_BYPASS & db_sq_write & old.d2.q = q then
          st.p4.raw_tail := old.d2.value;
          st.p4.tail_fwd := true;
        endif;
      endif;
    endif;

    -- new pick, any enabled SQ, the pick stages are left out
    idle_pick(st.p3);
    if pick_in < NUM_SQ then
      st.p3.valid := true;
      st.p3.q := pick_in;
    endif;

    -- completion posts an owed CQE
    if post_cq < NUM_CQ then
      st.cq_posted[post_cq] := (old.cq_posted[post_cq] + 1) % SQ_SLOTS;
    endif;
  end;
endruleset;

-- FIRMWARE ON SQ 1
-- Stop, wait until no pick of the SQ is in P4 or P5, delete, create again.
-- The host may ring SQ 1 at any time while it is enabled.
rule "firmware stops SQ 1"
  FW_RECREATE & st.fw = FW_RUN
==>
begin
  st.sq_stop[1] := true;
  st.fw := FW_STOPPED;
end;

rule "firmware deletes SQ 1"
  st.fw = FW_STOPPED & !(st.p3.valid & st.p3.q = 1) & !(st.p4.valid & st.p4.q = 1)
  & !(st.p5.valid & st.p5.q = 1)
==>
begin
  st.sq_enable[1] := false;
  st.fw := FW_DELETED;
end;

-- CREATE comes many cycles after DELETE, so no doorbell of the old queue is
-- still in D1 or D2.
rule "firmware creates SQ 1"
  st.fw = FW_DELETED & !(st.d1.valid & st.d1.kind = DB_SQ & st.d1.q = 1)
  & !(st.d2.valid & st.d2.kind = DB_SQ & st.d2.q = 1)
==>
begin
  st.sq_enable[1] := true;
  st.sq_stop[1] := false;
  st.sq_level[1] := 0;
  st.written_tail[1] := false;
  st.written_adm[1] := false;
  st.true_tail[1] := 0;
  st.true_adm[1] := 0;
  st.host_tail[1] := 0;
  st.fw := FW_RUN;
end;

rule "controller reset clear"
  RESET_CLEAR
==>
begin
  clear_all(st, st.sq_cq[1] = 0);
end;

-- PROPERTIES
-- With nothing in the pipeline every level must equal the capped distance of
-- the true pointers. A lost update leaves a level wrong here for good.
invariant "levels exact when the pipeline is empty"
  (!st.d1.valid & !st.d2.valid & !st.p3.valid & !st.p4.valid & !st.p5.valid)
  -> ((forall q : sq_t do
        st.sq_enable[q] -> st.sq_level[q] = sq_avail(st.true_tail[q], st.true_adm[q])
      endforall)
      & (forall c : cq_t do
        st.cq_level[c] = cq_room(st.cq_head[c], st.true_rsv[c])
      endforall));

invariant "RAM words match where written"
  (forall q : sq_t do
    (st.written_tail[q] -> st.ram_tail[q] = st.true_tail[q])
    & (st.written_adm[q] -> st.ram_adm[q] = st.true_adm[q])
    & (!st.written_tail[q] -> st.true_tail[q] = 0)
    & (!st.written_adm[q] -> st.true_adm[q] = 0)
  endforall)
  & (forall c : cq_t do
    (st.written_rsv[c] -> st.ram_rsv[c] = st.true_rsv[c])
    & (!st.written_rsv[c] -> st.true_rsv[c] = 0)
  endforall);
