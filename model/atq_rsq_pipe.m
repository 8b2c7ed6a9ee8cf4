-- ============================================================================
-- atq_rsq_pipe.m : atq_rsq flow tables, cycle model
-- ============================================================================
--
-- One rule is one clock cycle of atq_rsq with its flow tables (expected
-- number, held window, ready flag, lost count, timer state, gap flag) and the
-- forced-gap register. Both outlet verdicts come at phase 0. Plane 0's cell is
-- handled at phase 1 and plane 1's at phase 2. Phases 3 and 4 are one phase
-- that repeats any number of times, so slots of any length from four cycles
-- on are covered. The release engine registers its pick and steps the picked
-- flow in the next cycle, from that cycle's state. It never picks the flow
-- whose cell is handled in the next cycle. Unknown-flow failures arm every
-- flow one cycle later, through the registered arm output.
--
-- Size: two unprotected flows into one egress over two planes, flow 0 with
-- a quota of 2 and flow 1 with a quota of 1, a held window of 2 and
-- sequence numbers modulo 8. Flow 1 meets flow 0 at the outlets, in the
-- release engine and in the arming of every flow, which only a failure of
-- flow 0 triggers here. One outlet failure is allowed per run, because two
-- took the run past five minutes once the verdicts were staged over phases 1
-- and 2. Left out: a second loss within one gap age (the message model has
-- two), replication and elimination (the message model has them), flushes,
-- the RAM schedule and the release pipeline after the table update, which
-- only delays releases in order. The round-robin choice among release
-- candidates and the timer scan are nondeterministic. An expiry is allowed
-- only when no number it skips still has a cell in a plane, which stands for
-- a gap age above the spread of fabric delay within one flow.

const
  SEQ_MOD   : 8;
  SEQ_HALF  : 4;
  WINDOW    : 2;
  QUOTA     : 2;
  QUOTA_1   : 1;
  QUEUE_LEN : 2;
  LOST_MAX  : 5;
  FAIL_MAX  : 1;
  PHASES    : 4;

type
  seq_t    : 0..SEQ_MOD-1;
  flow_t   : 0..1;
  plane_t  : 0..1;
  win_t    : 0..WINDOW-1;
  qidx_t   : 0..QUEUE_LEN-1;
  qcnt_t   : 0..QUEUE_LEN;
  credit_t : 0..QUOTA;
  lost_t   : 0..LOST_MAX;
  phase_t  : 0..PHASES-1;
  choice_t : 0..2;          -- 0 none, 1 flow 0, 2 flow 1
  outlet_t : 0..5;          -- 0 none, flow 0 good, fail, blind, flow 1 good, fail

  timer_t   : enum { T_IDLE, T_RUN, T_WAIT, T_PEND };
  ghost_t   : enum { G_OUT, G_LATE, G_DONE };
  verdict_t : enum { V_NONE, V_GOOD, V_FAIL, V_BLIND };

  queue_t : record
    count : qcnt_t;
    seq   : array [qidx_t] of seq_t;
  end;

  flow_rec_t : record
    expected : seq_t;
    held     : array [win_t] of boolean;
    ready    : boolean;
    lost     : lost_t;
    timer    : timer_t;
    gap_next : boolean;
  end;

  env_rec_t : record
    credit     : credit_t;
    next_seq   : seq_t;
    unreturned : credit_t;
    leaked     : credit_t;
    ghost      : array [seq_t] of ghost_t;
  end;

  latch_t : record
    verdict : verdict_t;
    flow    : flow_t;
    seq     : seq_t;
  end;

var
  phase       : phase_t;
  tab         : array [flow_t] of flow_rec_t;
  env         : array [flow_t] of env_rec_t;
  plane       : array [plane_t] of array [flow_t] of queue_t;
  latch       : array [plane_t] of latch_t;
  pick        : choice_t;
  arm_out     : boolean;
  force_on    : boolean;
  force_flow  : flow_t;
  force_target: seq_t;
  fails       : 0..FAIL_MAX;
  last_gap    : array [flow_t] of boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function quota(f : flow_t) : credit_t;
begin
  if f = 0 then return QUOTA; else return QUOTA_1; endif;
end;

function dist(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function held_any(f : flow_t) : boolean;
begin
  return exists i : win_t do tab[f].held[i] endexists;
end;

function held_count(f : flow_t) : 0..WINDOW;
var n : 0..WINDOW;
begin
  n := 0;
  for i : win_t do
    if tab[f].held[i] then n := n + 1; endif;
  endfor;
  return n;
end;

function is_held(f : flow_t; s : seq_t) : boolean;
begin
  return dist(s, tab[f].expected) < WINDOW & tab[f].held[s % WINDOW];
end;

-- Offset of the lowest held cell from the expected number, WINDOW if none
function lowest_held(f : flow_t) : 0..WINDOW;
begin
  for k : win_t do
    if tab[f].held[(tab[f].expected + k) % WINDOW] then return k; endif;
  endfor;
  return WINDOW;
end;

function in_plane(f : flow_t; s : seq_t) : boolean;
begin
  return exists p : plane_t do
           exists i : qidx_t do
             i < plane[p][f].count & plane[p][f].seq[i] = s
           endexists
         endexists;
end;

function pending(f : flow_t; s : seq_t) : boolean;
begin
  return exists p : plane_t do
           latch[p].verdict != V_NONE & latch[p].flow = f & latch[p].seq = s
         endexists;
end;

function latched(f : flow_t) : 0..2;
var n : 0..2;
begin
  n := 0;
  for p : plane_t do
    if latch[p].verdict != V_NONE & latch[p].flow = f then n := n + 1; endif;
  endfor;
  return n;
end;

function outstanding(f : flow_t; s : seq_t) : boolean;
begin
  return in_plane(f, s) | pending(f, s);
end;

function owns_force(f : flow_t) : boolean;
begin
  if force_on then return force_flow = f; endif;
  return false;
end;

function candidate(f : flow_t) : boolean;
begin
  return tab[f].ready | tab[f].timer = T_PEND | owns_force(f);
end;

function every_cell_accounted(f : flow_t) : boolean;
begin
  for s : seq_t do
    if env[f].ghost[s] = G_OUT then
      if !is_held(f, s) & !outstanding(f, s) then return false; endif;
    elsif env[f].ghost[s] = G_LATE then
      if !outstanding(f, s) then return false; endif;
    endif;
  endfor;
  return true;
end;

function seq_room(f : flow_t) : boolean;
var s : seq_t;
begin
  s := env[f].next_seq;
  if dist(s, tab[f].expected) >= SEQ_HALF - 1 then return false; endif;
  if owns_force(f) then
    if dist(s, force_target) >= SEQ_HALF - 1 then return false; endif;
  endif;
  for k : seq_t do
    if k >= SEQ_HALF - 1 & env[f].ghost[(s + SEQ_MOD - k) % SEQ_MOD] != G_DONE then
      return false;
    endif;
  endfor;
  return true;
end;

function outlet_flow(o : outlet_t) : flow_t;
begin
  if o <= 3 then return 0; else return 1; endif;
end;

function outlet_verdict(o : outlet_t) : verdict_t;
begin
  switch o
    case 0: return V_NONE;
    case 1, 4: return V_GOOD;
    case 2, 5: return V_FAIL;
  else
    return V_BLIND;
  endswitch;
end;

function is_failure(o : outlet_t) : boolean;
begin
  return o = 2 | o = 3 | o = 5;
end;

-- Flow whose cell is handled in the next cycle, as a choice, 0 for none
function next_arrival(o0 : outlet_t) : choice_t;
begin
  if phase = 0 & o0 != 0 then return outlet_flow(o0) + 1; endif;
  if phase = 1 & latch[1].verdict != V_NONE then return latch[1].flow + 1; endif;
  return 0;
end;

function pick_choice_ok(rel : choice_t; o0 : outlet_t) : boolean;
var g : choice_t;
var any : boolean;
begin
  g := next_arrival(o0);
  any := false;
  for f : flow_t do
    if candidate(f) & g != f + 1 then any := true; endif;
  endfor;
  if rel = 0 then return !any; endif;
  return candidate(rel - 1) & g != rel;
end;

-- Gap age above the delay spread: nothing skipped is still in a plane
function expiry_ok(x : choice_t) : boolean;
var o : 0..WINDOW;
begin
  if x = 0 then return true; endif;
  if tab[x - 1].timer != T_RUN then return false; endif;
  o := lowest_held(x - 1);
  for k : win_t do
    if k < o & outstanding(x - 1, (tab[x - 1].expected + k) % SEQ_MOD) then
      return false;
    endif;
  endfor;
  return true;
end;

procedure pop_head(p : plane_t; f : flow_t);
var n : qcnt_t;
begin
  n := plane[p][f].count;
  for k : qidx_t do
    if k + 1 < n then plane[p][f].seq[k] := plane[p][f].seq[k + 1]; endif;
  endfor;
  undefine plane[p][f].seq[n - 1];
  plane[p][f].count := n - 1;
end;

procedure give_credit(f : flow_t);
begin
  assert env[f].credit < quota(f) "credit above quota";
  env[f].credit := env[f].credit + 1;
end;

-- Ghost bookkeeping when the expected number moves from a to b
procedure mark_skipped(f : flow_t; a : seq_t; b : seq_t);
var s : seq_t;
begin
  s := a;
  for k : seq_t do
    if s != b then
      if env[f].ghost[s] = G_OUT then env[f].ghost[s] := G_LATE; endif;
      s := (s + 1) % SEQ_MOD;
    endif;
  endfor;
end;

-- The same for a forced gap, which releases the held cells first
procedure mark_unheld(f : flow_t; a : seq_t; b : seq_t);
var s : seq_t;
begin
  s := a;
  for k : seq_t do
    if s != b then
      if env[f].ghost[s] = G_OUT & !is_held(f, s) then env[f].ghost[s] := G_LATE; endif;
      s := (s + 1) % SEQ_MOD;
    endif;
  endfor;
end;

procedure check_release(f : flow_t; s : seq_t; gap : boolean);
begin
  assert env[f].ghost[s] = G_OUT "release of a cell that is not outstanding";
  if !gap then
    assert !last_gap[f] "gap flag lost";
  endif;
  env[f].ghost[s] := G_DONE;
  env[f].unreturned := env[f].unreturned + 1;
  last_gap[f] := false;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------

startstate
begin
  phase := 0;
  for f : flow_t do
    tab[f].expected := 0;
    for i : win_t do tab[f].held[i] := false; endfor;
    tab[f].ready := false;
    tab[f].lost := 0;
    tab[f].timer := T_IDLE;
    tab[f].gap_next := false;
    env[f].credit := quota(f);
    env[f].next_seq := 0;
    env[f].unreturned := 0;
    env[f].leaked := 0;
    for s : seq_t do env[f].ghost[s] := G_DONE; endfor;
    last_gap[f] := false;
    for p : plane_t do
      plane[p][f].count := 0;
      undefine plane[p][f].seq;
    endfor;
  endfor;
  for p : plane_t do
    latch[p].verdict := V_NONE;
    undefine latch[p].flow;
    undefine latch[p].seq;
  endfor;
  pick := 0;
  arm_out := false;
  force_on := false;
  undefine force_flow;
  undefine force_target;
  fails := 0;
end;

-- ----------------------------------------------------------------------------
-- Ingress and planes
-- ----------------------------------------------------------------------------

ruleset p : plane_t; f : flow_t do
  rule "send"
    env[f].credit >= 1 & plane[p][f].count < QUEUE_LEN & seq_room(f)
  ==>
  var s : seq_t;
  begin
    s := env[f].next_seq;
    assert env[f].ghost[s] = G_DONE "sequence number reused while in use";
    env[f].ghost[s] := G_OUT;
    env[f].credit := env[f].credit - 1;
    plane[p][f].seq[plane[p][f].count] := s;
    plane[p][f].count := plane[p][f].count + 1;
    env[f].next_seq := (s + 1) % SEQ_MOD;
  end;
endruleset;

ruleset f : flow_t do
  rule "credit return"
    env[f].unreturned > 0
  ==>
  begin
    env[f].unreturned := env[f].unreturned - 1;
    give_credit(f);
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- One cycle of atq_rsq
-- ----------------------------------------------------------------------------
-- o0 and o1 pick the flow whose head cell ends on each outlet and its
-- verdict (phase 0 only), rel the release candidate picked for the next
-- cycle, exp the flow found expired by the timer scan, and stay repeats the
-- last phase.

ruleset o0 : outlet_t; o1 : outlet_t; rel : choice_t; exp : choice_t; stay : boolean do
  rule "cycle"
    (phase = 0 | (o0 = 0 & o1 = 0))
    & (phase = PHASES - 1 | !stay)
    & (o0 = 0 | plane[0][outlet_flow(o0)].count > 0)
    & (o1 = 0 | plane[1][outlet_flow(o1)].count > 0)
    & (!is_failure(o0) | fails < FAIL_MAX)
    & (!is_failure(o1) | fails + (is_failure(o0) ? 1 : 0) < FAIL_MAX)
    & expiry_ok(exp)
    & pick_choice_ok(rel, o0)
  ==>
  var a_valid  : boolean;
  var a_verd   : verdict_t;
  var a_flow   : flow_t;
  var a_seq    : seq_t;
  var d        : seq_t;
  var forced   : boolean;
  var rf       : flow_t;
  var o        : 0..WINDOW;
  var rseq     : seq_t;
  var lost_add : array [flow_t] of 0..3;
  var nt       : array [flow_t] of flow_rec_t;
  var n_force  : boolean;
  var n_flow   : flow_t;
  var is_forced : boolean;
  var n_target : seq_t;
  var arm_in   : boolean;
  var rgo      : boolean;
  var settle   : boolean;
  var covered    : 0..WINDOW;
  var base     : seq_t;
  begin
    -- Cell handled in this cycle: plane 0 at phase 1, plane 1 at phase 2
    a_valid := false;
    for p : plane_t do
      if phase = p + 1 & latch[p].verdict != V_NONE then
        a_valid := true;
        a_verd  := latch[p].verdict;
        a_flow  := latch[p].flow;
        a_seq   := latch[p].seq;
      endif;
    endfor;

    nt := tab;
    n_force := force_on;
    if force_on then
      n_flow := force_flow;
      n_target := force_target;
    endif;
    arm_in := arm_out;
    for f : flow_t do lost_add[f] := 0; endfor;
    if arm_in then
      for f : flow_t do lost_add[f] := lost_add[f] + 1; endfor;
    endif;

    -- Scan
    if exp != 0 then
      if held_any(exp - 1) then nt[exp - 1].timer := T_PEND;
      else nt[exp - 1].timer := T_WAIT; endif;
    endif;

    -- Arrival
    arm_out := false;
    if a_valid then
      if a_verd = V_GOOD then
        -- A flow that owns the forced gap measures from its target, and with
        -- nothing left to release it settles on the target here.
        forced := false;
        if force_on then forced := force_flow = a_flow; endif;
        if forced then
          base := force_target;
        else
          base := tab[a_flow].expected;
        endif;
        d := dist(a_seq, base);
        if d >= SEQ_HALF then
          assert env[a_flow].ghost[a_seq] != G_OUT "late cell that was not skipped";
          env[a_flow].ghost[a_seq] := G_DONE;
          give_credit(a_flow);
        elsif forced & held_any(a_flow) then
          -- extend the forced gap over this cell
          mark_skipped(a_flow, force_target, a_seq);
          env[a_flow].ghost[a_seq] := G_DONE;
          give_credit(a_flow);
          n_target := (a_seq + 1) % SEQ_MOD;
        elsif d < WINDOW then
          if forced then
            mark_skipped(a_flow, tab[a_flow].expected, base);
            nt[a_flow].expected := base;
            nt[a_flow].gap_next := true;
            n_force := false;
          endif;
          assert !tab[a_flow].held[a_seq % WINDOW] "second cell on one held place";
          nt[a_flow].held[a_seq % WINDOW] := true;
          if d = 0 then nt[a_flow].ready := true; endif;
          if d != 0 & tab[a_flow].timer = T_WAIT then nt[a_flow].timer := T_RUN; endif;
          if forced & tab[a_flow].lost > 0 then nt[a_flow].timer := T_RUN; endif;
        elsif !held_any(a_flow) then
          -- slide the window up to the cell
          if forced then n_force := false; endif;
          mark_skipped(a_flow, tab[a_flow].expected, (a_seq + SEQ_MOD - WINDOW + 1) % SEQ_MOD);
          nt[a_flow].expected := (a_seq + SEQ_MOD - WINDOW + 1) % SEQ_MOD;
          nt[a_flow].gap_next := true;
          nt[a_flow].held[a_seq % WINDOW] := true;
          if tab[a_flow].lost > 0 then nt[a_flow].timer := T_RUN; endif;
        elsif !force_on then
          -- start the forced gap
          mark_unheld(a_flow, tab[a_flow].expected, a_seq);
          env[a_flow].ghost[a_seq] := G_DONE;
          give_credit(a_flow);
          n_force := true;
          n_flow := a_flow;
          n_target := (a_seq + 1) % SEQ_MOD;
        else
          env[a_flow].ghost[a_seq] := G_DONE;
          give_credit(a_flow);
          lost_add[a_flow] := lost_add[a_flow] + 1;
        endif;
      elsif a_verd = V_FAIL then
        if env[a_flow].ghost[a_seq] = G_OUT | env[a_flow].ghost[a_seq] = G_LATE then
          env[a_flow].ghost[a_seq] := G_DONE;
        endif;
        give_credit(a_flow);
        lost_add[a_flow] := lost_add[a_flow] + 1;
      else
        if env[a_flow].ghost[a_seq] = G_OUT | env[a_flow].ghost[a_seq] = G_LATE then
          env[a_flow].ghost[a_seq] := G_DONE;
        endif;
        env[a_flow].leaked := env[a_flow].leaked + 1;
        arm_out := true;
      endif;
    endif;

    -- Lost counts and arming
    for f : flow_t do
      if lost_add[f] > 0 then
        assert tab[f].lost + lost_add[f] <= LOST_MAX "lost count overflow";
        nt[f].lost := tab[f].lost + lost_add[f];
        if tab[f].timer = T_IDLE | tab[f].timer = T_WAIT then nt[f].timer := T_RUN; endif;
      endif;
    endfor;

    -- Release step of the flow picked in the last cycle
    if pick != 0 then
      rf := pick - 1;
      o := lowest_held(rf);
      is_forced := false;
      if force_on then is_forced := force_flow = rf; endif;
      rgo := o < WINDOW & (o = 0 | tab[rf].timer = T_PEND | is_forced);
      settle := o = WINDOW & is_forced;
      if rgo then
        rseq := (tab[rf].expected + o) % SEQ_MOD;
        mark_skipped(rf, tab[rf].expected, rseq);
        if o > 0 then last_gap[rf] := true; endif;
        if tab[rf].gap_next then last_gap[rf] := true; endif;
        check_release(rf, rseq, tab[rf].gap_next | o > 0);
        nt[rf].held[rseq % WINDOW] := false;
        nt[rf].expected := (rseq + 1) % SEQ_MOD;
        nt[rf].gap_next := false;
        nt[rf].ready := o + 1 < WINDOW & tab[rf].held[(rseq + 1) % WINDOW];
        covered := 0;
        if o > 0 & tab[rf].timer = T_PEND & !is_forced then covered := o; endif;
        if nt[rf].lost > covered then nt[rf].lost := nt[rf].lost - covered; else nt[rf].lost := 0; endif;
        nt[rf].timer := T_RUN;
      elsif settle then
        mark_skipped(rf, tab[rf].expected, force_target);
        nt[rf].expected := force_target;
        nt[rf].gap_next := true;
        nt[rf].ready := false;
        n_force := false;
      elsif tab[rf].timer = T_PEND then
        nt[rf].timer := T_WAIT;
      endif;
    endif;

    for f : flow_t do
      if nt[f].lost = 0 then nt[f].timer := T_IDLE; endif;
    endfor;

    -- Verdicts latched until their cells are handled
    for p : plane_t do
      if phase = p + 1 then
        latch[p].verdict := V_NONE;
        undefine latch[p].flow;
        undefine latch[p].seq;
      endif;
    endfor;
    if phase = 0 & o0 != 0 then
      latch[0].verdict := outlet_verdict(o0);
      latch[0].flow := outlet_flow(o0);
      latch[0].seq := plane[0][outlet_flow(o0)].seq[0];
      pop_head(0, outlet_flow(o0));
    endif;
    if phase = 0 & o1 != 0 then
      latch[1].verdict := outlet_verdict(o1);
      latch[1].flow := outlet_flow(o1);
      latch[1].seq := plane[1][outlet_flow(o1)].seq[0];
      pop_head(1, outlet_flow(o1));
    endif;
    pick := rel;

    if is_failure(o0) then fails := fails + 1; endif;
    if is_failure(o1) then fails := fails + 1; endif;

    tab := nt;
    force_on := n_force;
    if force_on then
      force_flow := n_flow;
      force_target := n_target;
    else
      undefine force_flow;
      undefine force_target;
    endif;
    if !stay then phase := (phase + 1) % PHASES; endif;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Invariants
-- ----------------------------------------------------------------------------

invariant "credits conserved"
  forall f : flow_t do
    env[f].credit + plane[0][f].count + plane[1][f].count
    + latched(f)
    + held_count(f) + env[f].unreturned + env[f].leaked = quota(f)
  endforall;

invariant "every cell is delivered or lost by a counted discard"
  forall f : flow_t do every_cell_accounted(f) endforall;

invariant "ready flag matches the held window"
  forall f : flow_t do
    tab[f].ready = tab[f].held[tab[f].expected % WINDOW]
  endforall;

invariant "timer idle exactly when not armed"
  forall f : flow_t do
    (tab[f].lost = 0) = (tab[f].timer = T_IDLE)
  endforall;

invariant "a held cell can always be released"
  forall f : flow_t do
    held_any(f) ->
      (tab[f].ready | tab[f].lost > 0 | owns_force(f) | arm_out
       | outstanding(f, tab[f].expected))
  endforall;

invariant "armed flow with held cells has a timer"
  forall f : flow_t do
    tab[f].lost > 0 & held_any(f) & !tab[f].ready
    -> (tab[f].timer = T_RUN | tab[f].timer = T_PEND)
  endforall;
