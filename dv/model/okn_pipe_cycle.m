-- SIZES AND OPTIONS
const
  NUM_SQ : 2;
  NUM_CQ : 2;
  SQ_SIZE : 3;
  CQ_SIZE : 3;
  NUM_TAGS : 2;
  MAX_ADMIT : 8;
  ADMIT_BYPASS : true;  -- commits corrected into the younger admission stages
  TAIL_BYPASS : true;   -- CQ tail of the CQE one stage ahead
  FW_DELETE : false;    -- firmware stops, polls and deletes SQ 0
  STOP_RESPONSE : 2;    -- cycles from the stop landing to its write response
  REGULATED : false;    -- group allowance with its write-back
  MAX_ALLOW : 2;
  REG_LEAD : 2;         -- cycles from a commit to the allowance write-back
  TICKS : REGULATED ? 1 : 0;

type
  sq_t : 0..NUM_SQ-1;
  cq_t : 0..NUM_CQ-1;
  sq_ptr_t : 0..SQ_SIZE-1;
  cq_ptr_t : 0..CQ_SIZE-1;
  sq_count_t : 0..SQ_SIZE;
  cq_count_t : 0..CQ_SIZE;
  tag_count_t : 0..NUM_TAGS;
  admit_count_t : 0..MAX_ADMIT;
  allow_t : 0..MAX_ALLOW;

  input_db_t : enum { DB_NONE, DB_SQ_TAIL, DB_CQ_HEAD };
  fw_phase_t : enum { P_RUN, P_STOPPED, P_ZERO, P_DELETED };

  admit_stage_t : record
    valid : boolean;
    sq : sq_t;
    entries : sq_count_t;
    room : cq_count_t;
    tags : tag_count_t;
    allow : admit_count_t;
  end;

  cpl_stage_t : record
    valid : boolean;
    sq : sq_t;
    cq : cq_t;
    slot : cq_ptr_t;
    phase : boolean;
  end;

  cq_entry_t : record
    phase : boolean;
    unconsumed : boolean;
  end;

  state_t : record
    -- configuration
    sq_cq : array [sq_t] of cq_t;
    sq_group : array [sq_t] of sq_t;

    -- doorbell and pointer flops
    sq_tail : array [sq_t] of sq_ptr_t;
    sq_admitted : array [sq_t] of sq_ptr_t;
    sq_done : array [sq_t] of sq_ptr_t;
    sq_active : array [sq_t] of tag_count_t;
    cq_head : array [cq_t] of cq_ptr_t;
    cq_tail : array [cq_t] of cq_ptr_t;
    cq_phase : array [cq_t] of boolean;
    cq_owed : array [cq_t] of cq_count_t;
    tags_free : tag_count_t;
    sq0_stopped : boolean;
    fw_phase : fw_phase_t;
    stop_age : 0..STOP_RESPONSE;

    -- regulator: allowance flop, write-back timer, and admissions that conform
    allowance : array [sq_t] of allow_t;
    writeback : array [sq_t] of 0..REG_LEAD;
    conforming : array [sq_t] of allow_t;

    -- admission pipeline
    pend : array [sq_t] of admit_stage_t;
    pick : admit_stage_t;

    -- completion pipeline
    cpl_context_s1 : cpl_stage_t;
    cpl_context_s2 : cpl_stage_t;
    cpl_cq_state_s3 : cpl_stage_t;
    cpl_cq_state_s4 : cpl_stage_t;
    cpl_address_s5 : cpl_stage_t;
    cpl_address_s6 : cpl_stage_t;
    cpl_aw_s7 : cpl_stage_t;

    -- host
    host_sq_tail : array [sq_t] of sq_ptr_t;
    host_cq_head : array [cq_t] of cq_ptr_t;
    host_cq_phase : array [cq_t] of boolean;
    cq_mem : array [cq_t] of array [cq_ptr_t] of cq_entry_t;

    -- CQE sequence expected per CQ
    ghost_slot : array [cq_t] of cq_ptr_t;
    ghost_phase : array [cq_t] of boolean;
  end;

var
  st : state_t;

-- POINTER HELPERS
function sq_distance(from_ptr : sq_ptr_t; to_ptr : sq_ptr_t) : sq_count_t;
begin
  return (to_ptr + SQ_SIZE - from_ptr) % SQ_SIZE;
end;

function cq_distance(from_ptr : cq_ptr_t; to_ptr : cq_ptr_t) : cq_count_t;
begin
  return (to_ptr + CQ_SIZE - from_ptr) % CQ_SIZE;
end;

function cq_room(head : cq_ptr_t; tail : cq_ptr_t; owed : cq_count_t) : -CQ_SIZE..CQ_SIZE;
begin
  return CQ_SIZE - 1 - cq_distance(head, tail) - owed;
end;

function min2(a : 0..MAX_ADMIT; b : 0..MAX_ADMIT) : 0..MAX_ADMIT;
begin
  if a < b then return a; endif;
  return b;
end;

procedure idle_admit(var a : admit_stage_t);
begin
  a.valid := false;
  undefine a.sq;
  undefine a.entries;
  undefine a.room;
  undefine a.tags;
  undefine a.allow;
end;

procedure idle_cpl(var c : cpl_stage_t);
begin
  c.valid := false;
  undefine c.sq;
  undefine c.cq;
  undefine c.slot;
  undefine c.phase;
end;

-- Eligibility and the counts behind it, registered once per cycle.
procedure pend_stage(var s : state_t; q : sq_t; var p : admit_stage_t);
var room : -CQ_SIZE..CQ_SIZE;
var entries : sq_count_t;
begin
  entries := sq_distance(s.sq_admitted[q], s.sq_tail[q]);
  room := cq_room(s.cq_head[s.sq_cq[q]], s.cq_tail[s.sq_cq[q]], s.cq_owed[s.sq_cq[q]]);
  if entries > 0 & room > 0 & s.tags_free > 0 & !(q = 0 & s.sq0_stopped)
     & (!REGULATED | s.allowance[s.sq_group[q]] > 0) then
    p.valid := true;
    p.sq := q;
    p.entries := entries;
    p.room := room;
    p.tags := s.tags_free;
    if REGULATED then
      p.allow := s.allowance[s.sq_group[q]];
    else
      p.allow := MAX_ADMIT;
    endif;
  else
    idle_admit(p);
  endif;
end;

-- Correct a younger admission stage for a commit it did not see.
procedure correct_stage(var a : admit_stage_t; var s : state_t; q : sq_t; n : admit_count_t);
begin
  if a.valid then
    if a.sq = q then
      a.entries := a.entries - n;
    endif;
    if s.sq_cq[a.sq] = s.sq_cq[q] then
      a.room := a.room - n;
    endif;
    a.tags := a.tags - n;
    if REGULATED & s.sq_group[a.sq] = s.sq_group[q] then
      a.allow := a.allow - n;
    endif;
  endif;
end;

-- START
ruleset shared : boolean; one_group : boolean do
  startstate "idle queues"
  begin
    for q : sq_t do
      if REGULATED & one_group then
        st.sq_group[q] := 0;
      else
        st.sq_group[q] := q;
      endif;
      st.allowance[q] := 0;
      st.writeback[q] := 0;
      st.conforming[q] := 0;
      if shared then
        st.sq_cq[q] := 0;
      else
        st.sq_cq[q] := q;
      endif;
      st.sq_tail[q] := 0;
      st.sq_admitted[q] := 0;
      st.sq_done[q] := 0;
      st.sq_active[q] := 0;
      idle_admit(st.pend[q]);
      st.host_sq_tail[q] := 0;
    endfor;
    for c : cq_t do
      st.cq_head[c] := 0;
      st.cq_tail[c] := 0;
      st.cq_phase[c] := true;
      st.cq_owed[c] := 0;
      st.host_cq_head[c] := 0;
      st.host_cq_phase[c] := true;
      st.ghost_slot[c] := 0;
      st.ghost_phase[c] := true;
      for e : cq_ptr_t do
        st.cq_mem[c][e].phase := false;
        st.cq_mem[c][e].unconsumed := false;
      endfor;
    endfor;
    st.tags_free := NUM_TAGS;
    st.sq0_stopped := false;
    st.fw_phase := P_RUN;
    st.stop_age := 0;
    idle_admit(st.pick);
    idle_cpl(st.cpl_context_s1);
    idle_cpl(st.cpl_context_s2);
    idle_cpl(st.cpl_cq_state_s3);
    idle_cpl(st.cpl_cq_state_s4);
    idle_cpl(st.cpl_address_s5);
    idle_cpl(st.cpl_address_s6);
    idle_cpl(st.cpl_aw_s7);
  end;
endruleset;

-- ONE CLOCK CYCLE
-- Inputs: one BAR0 write (SQ tail or CQ head), one completion entering the
-- pipeline, the arbiter's choice when both queues are eligible, and whether
-- the host consumes the CQE at its head.
ruleset db : input_db_t; db_queue : sq_t; cpl_in : boolean; cpl_sq : sq_t;
        pick_sq : sq_t; consume_cq : 0..NUM_CQ; tick : 0..TICKS do
  rule "cycle"
    (db = DB_NONE -> db_queue = 0)
    & (db = DB_SQ_TAIL -> sq_distance(st.sq_done[db_queue], st.host_sq_tail[db_queue]) < SQ_SIZE - 1)
    & (db = DB_CQ_HEAD -> (db_queue < NUM_CQ & st.cq_head[db_queue] != st.host_cq_head[db_queue]))
    & (!cpl_in -> cpl_sq = 0)
    & (cpl_in -> st.sq_active[cpl_sq] > 0)
    & (pick_sq != 0 -> (st.pend[0].valid & st.pend[pick_sq].valid))
    & (consume_cq < NUM_CQ -> st.cq_mem[consume_cq][st.host_cq_head[consume_cq]].phase
                              = st.host_cq_phase[consume_cq])
    & ((db = DB_SQ_TAIL & db_queue = 0) -> st.fw_phase != P_DELETED)
  ==>
  var old : state_t;
  var n : admit_count_t;
  var commit : boolean;
  var commit_sq : sq_t;
  var c : cq_t;
  var s3 : cpl_stage_t;
  var picked : boolean;
  begin
    old := st;

    -- ADMISSION STAGE 2: count and commit
    commit := false;
    n := 0;
    if old.pick.valid then
      n := min2(min2(old.pick.entries, old.pick.room), min2(old.pick.tags, old.pick.allow));
      if n > 0 then
        commit := true;
        commit_sq := old.pick.sq;
        c := old.sq_cq[commit_sq];
        assert n <= sq_distance(old.sq_admitted[commit_sq], old.sq_tail[commit_sq])
          "admitted past the SQ tail";
        assert n <= cq_room(old.cq_head[c], old.cq_tail[c], old.cq_owed[c]) "admitted past the CQ room";
        assert n <= old.tags_free "admitted past the free tags";
        assert !(commit_sq = 0 & (old.fw_phase = P_ZERO | old.fw_phase = P_DELETED))
          "admission after firmware read zero in flight";
        st.sq_admitted[commit_sq] := (old.sq_admitted[commit_sq] + n) % SQ_SIZE;
        st.sq_active[commit_sq] := old.sq_active[commit_sq] + n;
        st.cq_owed[c] := old.cq_owed[c] + n;
        st.tags_free := old.tags_free - n;
        if REGULATED then
          assert n <= old.conforming[old.sq_group[commit_sq]] "admitted past the group allowance";
          st.conforming[old.sq_group[commit_sq]] := old.conforming[old.sq_group[commit_sq]] - n;
          st.allowance[old.sq_group[commit_sq]] := 0;
          st.writeback[old.sq_group[commit_sq]] := REG_LEAD;
        endif;
      endif;
    endif;

    -- REGULATOR: time lets one more admission conform, and a write-back
    -- copies what conforms into the allowance flop
    if REGULATED then
      for g : sq_t do
        if tick = 1 & st.conforming[g] < MAX_ALLOW then
          st.conforming[g] := st.conforming[g] + 1;
        endif;
        if old.writeback[g] > 0 & !(commit & old.sq_group[commit_sq] = g) then
          st.writeback[g] := old.writeback[g] - 1;
        endif;
        if st.writeback[g] = 0 then
          st.allowance[g] := st.conforming[g];
        endif;
      endfor;
    endif;

    -- ADMISSION STAGE 1: pick among the registered eligible queues
    picked := false;
    if old.pend[pick_sq].valid then
      st.pick := old.pend[pick_sq];
      picked := true;
    else
      for q : sq_t do
        if !picked & old.pend[q].valid then
          st.pick := old.pend[q];
          picked := true;
        endif;
      endfor;
    endif;
    if !picked then
      idle_admit(st.pick);
    endif;

    -- PENDING: eligibility from this cycle's flops
    for q : sq_t do
      pend_stage(old, q, st.pend[q]);
    endfor;

    if ADMIT_BYPASS & commit then
      correct_stage(st.pick, old, commit_sq, n);
      for q : sq_t do
        correct_stage(st.pend[q], old, commit_sq, n);
        if st.pend[q].valid then
          if st.pend[q].entries = 0 | st.pend[q].room = 0 | st.pend[q].tags = 0
             | st.pend[q].allow = 0 then
            idle_admit(st.pend[q]);
          endif;
        endif;
      endfor;
    endif;

    -- COMPLETION STAGE 7: CQE AW, lands in host memory
    if old.cpl_aw_s7.valid then
      c := old.cpl_aw_s7.cq;
      assert !old.cq_mem[c][old.cpl_aw_s7.slot].unconsumed "CQE overwrote an unconsumed entry";
      assert old.cpl_aw_s7.slot = old.ghost_slot[c] "CQE in the wrong slot";
      assert old.cpl_aw_s7.phase = old.ghost_phase[c] "CQE with the wrong phase";
      st.cq_mem[c][old.cpl_aw_s7.slot].phase := old.cpl_aw_s7.phase;
      st.cq_mem[c][old.cpl_aw_s7.slot].unconsumed := true;
      if old.ghost_slot[c] = CQ_SIZE - 1 then
        st.ghost_phase[c] := !old.ghost_phase[c];
      endif;
      st.ghost_slot[c] := (old.ghost_slot[c] + 1) % CQ_SIZE;
      st.sq_done[old.cpl_aw_s7.sq] := (old.sq_done[old.cpl_aw_s7.sq] + 1) % SQ_SIZE;
      st.tags_free := st.tags_free + 1;
    endif;

    -- COMPLETION STAGES 5 AND 6: address
    st.cpl_aw_s7 := old.cpl_address_s6;
    st.cpl_address_s6 := old.cpl_address_s5;

    -- COMPLETION STAGE 4: tail and phase written back
    st.cpl_address_s5 := old.cpl_cq_state_s4;
    if old.cpl_cq_state_s4.valid then
      c := old.cpl_cq_state_s4.cq;
      if old.cpl_cq_state_s4.slot = CQ_SIZE - 1 then
        st.cq_phase[c] := !old.cpl_cq_state_s4.phase;
      else
        st.cq_phase[c] := old.cpl_cq_state_s4.phase;
      endif;
      st.cq_tail[c] := (old.cpl_cq_state_s4.slot + 1) % CQ_SIZE;
      assert st.cq_owed[c] > 0 "CQE without an owed entry";
      st.cq_owed[c] := st.cq_owed[c] - 1;
    endif;

    -- COMPLETION STAGE 3: tail and phase read, bypass from stage 4
    s3 := old.cpl_cq_state_s3;
    if s3.valid then
      c := s3.cq;
      s3.slot := old.cq_tail[c];
      s3.phase := old.cq_phase[c];
      if TAIL_BYPASS & old.cpl_cq_state_s4.valid then
        if old.cpl_cq_state_s4.cq = c then
          s3.slot := (old.cpl_cq_state_s4.slot + 1) % CQ_SIZE;
          if old.cpl_cq_state_s4.slot = CQ_SIZE - 1 then
            s3.phase := !old.cpl_cq_state_s4.phase;
          else
            s3.phase := old.cpl_cq_state_s4.phase;
          endif;
        endif;
      endif;
    endif;
    st.cpl_cq_state_s4 := s3;

    -- COMPLETION STAGES 1 AND 2: context read
    st.cpl_cq_state_s3 := old.cpl_context_s2;
    st.cpl_context_s2 := old.cpl_context_s1;
    if cpl_in then
      st.cpl_context_s1.valid := true;
      st.cpl_context_s1.sq := cpl_sq;
      st.cpl_context_s1.cq := old.sq_cq[cpl_sq];
      undefine st.cpl_context_s1.slot;
      undefine st.cpl_context_s1.phase;
      st.sq_active[cpl_sq] := st.sq_active[cpl_sq] - 1;
    else
      idle_cpl(st.cpl_context_s1);
    endif;

    -- BAR0 WRITE, same cycle as everything above
    if db = DB_SQ_TAIL then
      st.host_sq_tail[db_queue] := (old.host_sq_tail[db_queue] + 1) % SQ_SIZE;
      st.sq_tail[db_queue] := st.host_sq_tail[db_queue];
    elsif db = DB_CQ_HEAD then
      assert cq_distance(old.cq_head[db_queue], old.host_cq_head[db_queue])
        <= cq_distance(old.cq_head[db_queue], old.cq_tail[db_queue])
        "CQ head doorbell beyond the tail";
      st.cq_head[db_queue] := old.host_cq_head[db_queue];
    endif;

    -- stop response timer
    if old.fw_phase = P_STOPPED & old.stop_age < STOP_RESPONSE then
      st.stop_age := old.stop_age + 1;
    endif;

    -- HOST CONSUMES BY PHASE
    if consume_cq < NUM_CQ then
      c := consume_cq;
      if old.cq_mem[c][old.host_cq_head[c]].phase = old.host_cq_phase[c] then
        assert old.cq_mem[c][old.host_cq_head[c]].unconsumed "host took a stale entry";
        st.cq_mem[c][old.host_cq_head[c]].unconsumed := false;
        if old.host_cq_head[c] = CQ_SIZE - 1 then
          st.host_cq_phase[c] := !old.host_cq_phase[c];
        endif;
        st.host_cq_head[c] := (old.host_cq_head[c] + 1) % CQ_SIZE;
      endif;
    endif;
  end;
endruleset;

-- FIRMWARE ON SQ 0
-- Mailbox writes land in their flop between two cycles, and a poll reads
-- Q_INFLIGHT (admitted entries not yet completed) from the flops of the cycle
-- that follows, the earliest a mailbox read could see them.
rule "firmware stops SQ 0"
  FW_DELETE & st.fw_phase = P_RUN
==>
begin
  st.sq0_stopped := true;
  st.fw_phase := P_STOPPED;
  st.stop_age := 0;
end;

rule "firmware polls Q_INFLIGHT of SQ 0"
  st.fw_phase = P_STOPPED & st.stop_age = STOP_RESPONSE
  & sq_distance(st.sq_done[0], st.sq_admitted[0]) = 0
==>
begin
  st.fw_phase := P_ZERO;
end;

rule "firmware deletes SQ 0"
  st.fw_phase = P_ZERO
==>
begin
  assert sq_distance(st.sq_done[0], st.sq_admitted[0]) = 0 "SQ deleted with commands in flight";
  st.fw_phase := P_DELETED;
end;

-- PROPERTIES
function in_flight(q : sq_t) : 0..SQ_SIZE + NUM_TAGS;
begin
  return sq_distance(st.sq_done[q], st.sq_admitted[q]);
end;

invariant "CQ room never overbooked"
  forall c : cq_t do
    cq_distance(st.cq_head[c], st.cq_tail[c]) + st.cq_owed[c] <= CQ_SIZE - 1
  endforall;

invariant "admission never passes the tail"
  forall q : sq_t do
    in_flight(q) <= sq_distance(st.sq_done[q], st.sq_tail[q])
  endforall;

invariant "tags conserved"
  st.tags_free + st.sq_active[0] + st.sq_active[1]
  + (st.cpl_context_s1.valid ? 1 : 0) + (st.cpl_context_s2.valid ? 1 : 0)
  + (st.cpl_cq_state_s3.valid ? 1 : 0) + (st.cpl_cq_state_s4.valid ? 1 : 0)
  + (st.cpl_address_s5.valid ? 1 : 0) + (st.cpl_address_s6.valid ? 1 : 0)
  + (st.cpl_aw_s7.valid ? 1 : 0) = NUM_TAGS;

liveness "every doorbell is admitted and completed"
  forall q : sq_t do
    st.sq_done[q] = st.sq_admitted[q]
    & (st.sq_admitted[q] = st.sq_tail[q] | (q = 0 & st.sq0_stopped))
  endforall;
