-- ============================================================================
-- atq_rsq_pipe.m : atq_rsq flow tables, cycle model
-- ============================================================================
--
-- Size: two unprotected flows into one egress over two planes, flow 0 with
-- a quota of 2 and flow 1 with a quota of 1, a held window of 2, sequence
-- numbers modulo 8 and two outlet failures per run. The slot has its five
-- phases. Flow 1 meets flow 0 at the outlets, in the release pick and in
-- the arming of every flow, which only a failure of flow 0 triggers here.
-- Flow 1 is sent on plane 0 only, so it never reorders. A second failure
-- follows only a first failed cell of flow 0, and is a failed cell of flow
-- 0 too.
--
-- A forced window move releases the held cells below its target at phases
-- 2 to 4 ahead of the other flow. An arrival whose position is still taken
-- by such a cell is parked and placed in the cycle after the step that
-- frees its position. With two failures a forced release can hold a cell
-- below its target. No later cell of the flow can arrive during a forced
-- release at this size, because the forcing cell and the held cell take
-- the quota of 2 and the release ends within one slot, so the arrivals
-- during a release are left to the unit testbench.
--
-- An expiry with nothing held leaves the flow pending only while its
-- known-loss count is above zero and it has released a cell since its last
-- gap alone, and its pick then sends the gap alone. Reassembly is left out,
-- so the model checks when a gap goes out alone but not what it discards.
--
-- Left out: replication and elimination (the message model has them),
-- flushes, reassembly, the cell RAM, the held-address and park tables and
-- the two release stages after the step, which only delay releases in
-- order. A release returns its credit at once, which loses nothing because
-- a send may wait any number of cycles.
-- The round-robin choice among release candidates and the timer scan are
-- nondeterministic. A gap age above the spread of fabric delay within one
-- flow means that every cell sent before a cell handled by the time the
-- timer last started has been handled when it expires. Those cells are
-- marked due at each start, and an expiry is allowed only once none is
-- left.

const
  SEQ_MOD   : 8;
  SEQ_HALF  : 4;
  WINDOW    : 2;
  QUOTA     : 2;
  QUOTA_1   : 1;
  QUEUE_LEN : 2;
  LOST_MAX  : 5;
  KNOWN_MAX : SEQ_HALF - 1; -- numbers sent and not yet passed
  FAIL_MAX  : 2;
  PHASES    : 5;
  LINK_PHASE: 3;
  FORCE_MAX : 7;            -- 5 * WINDOW / 2 + 2 cycles with the store taken

type
  seq_t    : 0..SEQ_MOD-1;
  flow_t   : 0..1;
  plane_t  : 0..1;
  win_t    : 0..WINDOW-1;
  qidx_t   : 0..QUEUE_LEN-1;
  qcnt_t   : 0..QUEUE_LEN;
  credit_t : 0..QUOTA;
  lost_t   : 0..LOST_MAX;
  known_t  : 0..KNOWN_MAX;
  phase_t  : 0..PHASES-1;
  choice_t : 0..2;          -- 0 none, 1 flow 0, 2 flow 1
  age_t    : 0..FORCE_MAX;
  outlet_t : 0..5;          -- 0 none, flow 0 good, fail, blind, flow 1 good, fail

  timer_t   : enum { T_IDLE, T_RUN, T_WAIT, T_PEND };
  ghost_t   : enum { G_OUT, G_LATE, G_KNOWN, G_DONE };
  verdict_t : enum { V_NONE, V_GOOD, V_FAIL, V_BLIND };

  queue_t : record
    count : qcnt_t;
    seq   : array [qidx_t] of seq_t;
  end;

  -- exp_reg, held_reg, ready_reg, lost_reg, known_reg, timer_reg,
  -- gap_next_reg, sent_reg
  flow_rec_t : record
    expected : seq_t;
    held     : array [win_t] of boolean;
    ready    : boolean;
    lost     : lost_t;
    known    : known_t;
    timer    : timer_t;
    gap_next : boolean;
    sent     : boolean;
  end;

  -- A G_KNOWN number was lost with known identity, or dropped as lost, and
  -- has not yet been passed by the expected number
  env_rec_t : record
    credit     : credit_t;
    next_seq   : seq_t;
    leaked     : credit_t;
    ghost      : array [seq_t] of ghost_t;
    due        : array [seq_t] of boolean;
  end;

  cell_t : record
    verdict : verdict_t;
    flow    : flow_t;
    seq     : seq_t;
  end;

  -- arr_dist_reg, arr_forced_reg, arr_below_reg and the base of the move
  lookup_t : record
    valid  : boolean;
    dist   : seq_t;
    forced : boolean;
    base   : seq_t;
    below  : array [win_t] of boolean;
  end;

  -- step_valid_reg, step_flow_reg, step_exp_reg, step_more_reg
  step_t : record
    valid : boolean;
    flow  : flow_t;
    exp   : seq_t;
    more  : boolean;
  end;

  -- cover_valid_reg or cover_forced_reg or settle_valid_reg, cover_flow_reg
  -- and the count. Only the numbers of a timed gap leave the lost count.
  cover_t : record
    valid : boolean;
    flow  : flow_t;
    count : seq_t;
    timed : boolean;
  end;

  -- slide_valid_reg, slide_flow_reg, slide_count_reg
  slide_t : record
    valid : boolean;
    flow  : flow_t;
    count : seq_t;
  end;



var
  phase       : phase_t;
  tab         : array [flow_t] of flow_rec_t;
  env         : array [flow_t] of env_rec_t;
  plane       : array [plane_t] of array [flow_t] of queue_t;
  link        : array [plane_t] of cell_t;
  latch       : array [plane_t] of cell_t;
  look        : lookup_t;
  step        : step_t;
  covered     : cover_t;
  slid        : slide_t;
  pick        : choice_t;
  pick_forced : boolean;
  arm_out     : boolean;
  force_on    : boolean;
  force_flow  : flow_t;
  force_target: seq_t;
  force_mask  : array [win_t] of boolean;
  force_age   : age_t;
  park        : array [win_t] of boolean;
  place       : boolean;
  place_pos   : win_t;
  fails       : 0..FAIL_MAX;
  fail0       : boolean;    -- the first failure was a failed cell of flow 0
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

-- Expected number and ready flag as read, with the pending step write
function exp_view(f : flow_t) : seq_t;
begin
  if step.valid then
    if step.flow = f then return step.exp; endif;
  endif;
  return tab[f].expected;
end;

function ready_view(f : flow_t) : boolean;
begin
  if step.valid then
    if step.flow = f then return step.more; endif;
  endif;
  return tab[f].ready;
end;

-- Lost and known-loss counts as the next cycle takes them, less the
-- numbers skipped in the last cycle
function lost_view(f : flow_t) : lost_t;
begin
  if covered.valid & covered.timed then
    if covered.flow = f then
      if tab[f].lost > covered.count then return tab[f].lost - covered.count; endif;
      return 0;
    endif;
  endif;
  return tab[f].lost;
end;

function known_view(f : flow_t) : known_t;
begin
  if covered.valid then
    if covered.flow = f then
      if tab[f].known > covered.count then return tab[f].known - covered.count; endif;
      return 0;
    endif;
  endif;
  if slid.valid then
    if slid.flow = f then
      if tab[f].known > slid.count then return tab[f].known - slid.count; endif;
      return 0;
    endif;
  endif;
  return tab[f].known;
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

function owns_force(f : flow_t) : boolean;
begin
  if force_on then return force_flow = f; endif;
  return false;
end;

-- During a forced release a position holds a cell below the target when it
-- is in the mask, and otherwise one of the window above the target
function is_held(f : flow_t; s : seq_t) : boolean;
begin
  if owns_force(f) then
    if force_mask[s % WINDOW] then
      return dist(s, exp_view(f)) < dist(force_target, exp_view(f)) & tab[f].held[s % WINDOW];
    endif;
    return dist(s, force_target) < WINDOW & tab[f].held[s % WINDOW];
  endif;
  return dist(s, exp_view(f)) < WINDOW & tab[f].held[s % WINDOW];
end;

-- Offset of the lowest held cell from the expected number, WINDOW if none
function lowest_held(f : flow_t) : 0..WINDOW;
begin
  for k : win_t do
    if tab[f].held[(exp_view(f) + k) % WINDOW] then return k; endif;
  endfor;
  return WINDOW;
end;

-- The same for the cells below the target of a forced release
function lowest_mask(f : flow_t) : 0..WINDOW;
begin
  for k : win_t do
    if force_mask[(exp_view(f) + k) % WINDOW] then return k; endif;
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

function staged_cell(f : flow_t; s : seq_t) : boolean;
begin
  return exists p : plane_t do
           (link[p].verdict != V_NONE & link[p].flow = f & link[p].seq = s)
           | (latch[p].verdict != V_NONE & latch[p].flow = f & latch[p].seq = s)
         endexists;
end;

function staged_count(f : flow_t) : 0..4;
var n : 0..4;
begin
  n := 0;
  for p : plane_t do
    if link[p].verdict != V_NONE & link[p].flow = f then n := n + 1; endif;
    if latch[p].verdict != V_NONE & latch[p].flow = f then n := n + 1; endif;
  endfor;
  return n;
end;

function outstanding(f : flow_t; s : seq_t) : boolean;
begin
  return in_plane(f, s) | staged_cell(f, s);
end;

function park_any() : boolean;
begin
  return exists i : win_t do park[i] endexists;
end;

function park_count() : 0..WINDOW;
var n : 0..WINDOW;
begin
  n := 0;
  for i : win_t do
    if park[i] then n := n + 1; endif;
  endfor;
  return n;
end;

-- A cell parked while the cells below the target of its flow are released
function is_parked(f : flow_t; s : seq_t) : boolean;
begin
  return owns_force(f) & dist(s, force_target) < WINDOW & park[s % WINDOW];
end;

function ghost_count(f : flow_t; g : ghost_t) : 0..SEQ_MOD;
var n : 0..SEQ_MOD;
begin
  n := 0;
  for s : seq_t do
    if env[f].ghost[s] = g then n := n + 1; endif;
  endfor;
  return n;
end;

-- Numbers from a up to b that are not held, which a move skips
function unheld_count(f : flow_t; a : seq_t; b : seq_t) : seq_t;
var n : seq_t;
begin
  n := 0;
  for k : seq_t do
    if k < dist(b, a) & !is_held(f, (a + k) % SEQ_MOD) then n := n + 1; endif;
  endfor;
  return n;
end;

-- Numbers that a forced release has still to skip, and the known losses
-- at or above its target
function skips_left(f : flow_t) : seq_t;
begin
  if owns_force(f) then return unheld_count(f, exp_view(f), force_target); endif;
  return 0;
end;

function known_losses(f : flow_t) : 0..SEQ_MOD;
var n : 0..SEQ_MOD;
begin
  n := 0;
  for s : seq_t do
    if env[f].ghost[s] = G_KNOWN then
      if !owns_force(f) then
        n := n + 1;
      elsif dist(s, exp_view(f)) >= dist(force_target, exp_view(f)) then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function every_cell_accounted(f : flow_t) : boolean;
begin
  for s : seq_t do
    if env[f].ghost[s] = G_OUT then
      if !is_held(f, s) & !is_parked(f, s) & !outstanding(f, s) then return false; endif;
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
  if dist(s, exp_view(f)) >= SEQ_HALF - 1 then return false; endif;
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

-- Release blocks seen by the pick of this cycle. The hard block is the flow
-- handled two cycles on, the soft block the flow looked up two cycles on.
function hard_block(f : flow_t) : boolean;
begin
  if phase = 0 & link[0].verdict != V_NONE then return link[0].flow = f; endif;
  if phase = 1 & latch[1].verdict != V_NONE then return latch[1].flow = f; endif;
  return false;
end;

function soft_hit(f : flow_t) : boolean;
begin
  if phase = PHASES - 1 & link[0].verdict != V_NONE then return link[0].flow = f; endif;
  if phase = 0 & link[1].verdict != V_NONE then return link[1].flow = f; endif;
  return false;
end;

function candidate(f : flow_t) : boolean;
begin
  return !owns_force(f) & !hard_block(f) & !soft_hit(f)
         & (ready_view(f) | tab[f].timer = T_PEND);
end;

-- The flow of a forced release is picked ahead of the other for a step at
-- phases 2 to 4
function force_take() : boolean;
begin
  if force_on & phase >= 1 & phase <= 3 then return !hard_block(force_flow); endif;
  return false;
end;

function pick_choice_ok(rel : choice_t) : boolean;
begin
  if force_take() then return rel = 0; endif;
  if rel = 0 then
    return !exists f : flow_t do candidate(f) endexists;
  endif;
  return candidate(rel - 1);
end;

-- Gap age above the delay spread: every cell marked due at the last start
-- of the timer has been handled
function expiry_ok(x : choice_t) : boolean;
begin
  if x = 0 then return true; endif;
  if tab[x - 1].timer != T_RUN then return false; endif;
  return !exists s : seq_t do env[x - 1].due[s] endexists;
end;

-- A cell still to be handled is due when a cell sent after it has been
-- handled. Only the last SEQ_HALF numbers can be in flight.
procedure mark_due(f : flow_t);
var later : boolean;
var s     : seq_t;
begin
  later := false;
  s := env[f].next_seq;
  for k : seq_t do
    s := (s + SEQ_MOD - 1) % SEQ_MOD;
    if k < SEQ_HALF then
      if outstanding(f, s) then
        env[f].due[s] := later;
      else
        env[f].due[s] := false;
        later := true;
      endif;
    else
      env[f].due[s] := false;
    endif;
  endfor;
end;

function known_less(n : known_t; k : seq_t) : known_t;
begin
  if n > k then return n - k; endif;
  return 0;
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

procedure clear_cell(var c : cell_t);
begin
  c.verdict := V_NONE;
  undefine c.flow;
  undefine c.seq;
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
      if env[f].ghost[s] = G_KNOWN then env[f].ghost[s] := G_DONE; endif;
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
  give_credit(f);
  last_gap[f] := false;
end;

-- A timed gap skips only numbers whose cells were lost
procedure check_timed_gap(f : flow_t; a : seq_t; b : seq_t);
var s : seq_t;
begin
  s := a;
  for k : seq_t do
    if s != b then
      assert env[f].ghost[s] != G_OUT "timed gap skips a good cell";
      s := (s + 1) % SEQ_MOD;
    endif;
  endfor;
end;

-- A gap sent alone needs a known loss at or above the expected number, and
-- the expected cell must have been sent and lost
procedure check_gap_alone(f : flow_t);
var e : seq_t;
begin
  e := exp_view(f);
  assert exists s : seq_t do env[f].ghost[s] = G_KNOWN endexists
    "gap alone without a known loss at or above the expected number";
  assert dist(env[f].next_seq, e) != 0 & env[f].ghost[e] != G_OUT
    "gap alone while the expected cell can still arrive";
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
    tab[f].known := 0;
    tab[f].timer := T_IDLE;
    tab[f].gap_next := false;
    tab[f].sent := false;
    env[f].credit := quota(f);
    env[f].next_seq := 0;
    env[f].leaked := 0;
    for s : seq_t do
      env[f].ghost[s] := G_DONE;
      env[f].due[s] := false;
    endfor;
    last_gap[f] := false;
    for p : plane_t do
      plane[p][f].count := 0;
      undefine plane[p][f].seq;
    endfor;
  endfor;
  for p : plane_t do
    clear_cell(link[p]);
    clear_cell(latch[p]);
  endfor;
  look.valid := false;
  undefine look.dist;
  undefine look.forced;
  undefine look.base;
  undefine look.below;
  step.valid := false;
  undefine step.flow;
  undefine step.exp;
  undefine step.more;
  covered.valid := false;
  undefine covered.flow;
  undefine covered.count;
  undefine covered.timed;
  slid.valid := false;
  undefine slid.flow;
  undefine slid.count;
  pick := 0;
  pick_forced := false;
  arm_out := false;
  force_on := false;
  undefine force_flow;
  undefine force_target;
  for i : win_t do force_mask[i] := false; park[i] := false; endfor;
  undefine force_age;
  place := false;
  undefine place_pos;
  fails := 0;
  fail0 := false;
end;

-- ----------------------------------------------------------------------------
-- Ingress and planes
-- ----------------------------------------------------------------------------

-- Flow 1 is sent on plane 0 only
ruleset p : plane_t; f : flow_t do
  rule "send"
    env[f].credit >= 1 & plane[p][f].count < QUEUE_LEN & seq_room(f) & (f = 0 | p = 0)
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

-- ----------------------------------------------------------------------------
-- One cycle of atq_rsq
-- ----------------------------------------------------------------------------
-- o0 and o1 choose the cell that holds each outlet link in the last phases
-- of the slot and its coming verdict, rel the pick registered for the next
-- cycle, and exp the flow found expired by the timer scan. The state at the
-- start of the rule is the register state of the cycle.

ruleset o0 : outlet_t; o1 : outlet_t; rel : choice_t; exp : choice_t do
  rule "cycle"
    (phase = LINK_PHASE | (o0 = 0 & o1 = 0))
    & (o0 = 0 | plane[0][outlet_flow(o0)].count > 0)
    & (o1 = 0 | plane[1][outlet_flow(o1)].count > 0)
    & (!is_failure(o0) | fails = 0 | (fails < FAIL_MAX & fail0 & o0 = 2))
    & (!is_failure(o1) | (fails = 0 & !is_failure(o0))
       | (fails + (is_failure(o0) ? 1 : 0) < FAIL_MAX & (o0 = 2 | fail0) & o1 = 2))
    & expiry_ok(exp)
    & pick_choice_ok(rel)
  ==>
  var a_valid     : boolean;
  var a_verd      : verdict_t;
  var a_flow      : flow_t;
  var a_seq       : seq_t;
  var a_any       : boolean;
  var a_taken     : boolean;
  var a_behind    : boolean;
  var a_in_win    : boolean;
  var a_on_time   : boolean;
  var a_slide     : seq_t;
  var case_late   : boolean;
  var case_park   : boolean;
  var case_hold   : boolean;
  var case_slide  : boolean;
  var case_force  : boolean;
  var force_start : boolean;
  var force_lost  : boolean;
  var fail_arm    : boolean;
  var lost_add    : array [flow_t] of 0..3;
  var lost_base   : lost_t;
  var lost_none   : array [flow_t] of boolean;
  var known_hit   : array [flow_t] of boolean;
  var known_add   : 0..2;
  var known_base  : known_t;
  var restart     : array [flow_t] of boolean;
  var lowest      : boolean;
  var nt          : array [flow_t] of flow_rec_t;
  var n_force     : boolean;
  var n_flow      : flow_t;
  var n_target    : seq_t;
  var n_mask      : array [win_t] of boolean;
  var n_park      : array [win_t] of boolean;
  var n_place     : boolean;
  var n_place_pos : win_t;
  var n_pick      : choice_t;
  var n_forced    : boolean;
  var n_look      : lookup_t;
  var n_step      : step_t;
  var n_cover     : cover_t;
  var n_slide     : slide_t;
  var l_valid     : boolean;
  var l_cell      : cell_t;
  var l_base      : seq_t;
  var l_exp       : seq_t;
  var l_target    : seq_t;
  var l_span      : seq_t;
  var rf          : flow_t;
  var r_exp       : seq_t;
  var o           : 0..WINDOW;
  var r_seq       : seq_t;
  var r_forced    : boolean;
  var r_pick      : boolean;
  var r_pend      : boolean;
  var r_go        : boolean;
  var r_pos_valid : boolean;
  var r_pos       : win_t;
  begin
    nt := tab;
    n_force := force_on;
    n_mask := force_mask;
    n_park := park;
    n_place := false;
    if force_on then
      n_flow := force_flow;
      n_target := force_target;
    endif;
    if force_take() then
      n_pick := force_flow + 1;
      n_forced := true;
    else
      n_pick := rel;
      n_forced := false;
    endif;

    -- Write of the last release step
    if step.valid then
      nt[step.flow].expected := step.exp;
      nt[step.flow].ready := step.more;
    endif;

    -- Placement of a parked cell freed by the last step
    if place then
      assert force_on & park[place_pos] "placement without a parked cell";
      assert !tab[force_flow].held[place_pos] "placement on a held position";
      nt[force_flow].held[place_pos] := true;
      n_park[place_pos] := false;
    endif;

    for f : flow_t do restart[f] := false; endfor;

    -- Timer scan. With nothing held the flow is pending only for a gap sent
    -- alone.
    if exp != 0 then
      if held_any(exp - 1) | (tab[exp - 1].sent & tab[exp - 1].known > 0) then
        nt[exp - 1].timer := T_PEND;
      else
        nt[exp - 1].timer := T_WAIT;
      endif;
    endif;

    -- Cell handled: plane 0 at phase 1, plane 1 at phase 2
    a_valid := false;
    for p : plane_t do
      if phase = p + 1 & latch[p].verdict != V_NONE then
        a_valid := true;
        a_verd  := latch[p].verdict;
        a_flow  := latch[p].flow;
        a_seq   := latch[p].seq;
      endif;
    endfor;
    assert !(a_valid & place) "placement in the cycle of an arrival";

    -- Arrival cases, from the lookup of the last cycle
    case_late   := false;
    case_park   := false;
    case_hold   := false;
    case_slide  := false;
    case_force  := false;
    fail_arm    := false;
    if a_valid & a_verd = V_GOOD then
      assert look.valid "cell handled without its lookup";
      a_any     := held_any(a_flow);
      a_taken   := tab[a_flow].held[a_seq % WINDOW];
      a_behind  := look.dist >= SEQ_HALF;
      a_in_win  := look.dist < WINDOW;
      a_on_time := look.dist = 0;
      a_slide   := (a_seq + SEQ_MOD - WINDOW + 1) % SEQ_MOD;
      case_late   := a_behind;
      case_park   := look.forced & a_in_win & a_taken;
      case_hold   := a_in_win & !(look.forced & a_taken);
      case_slide  := !look.forced & !a_any & !a_behind & !a_in_win;
      case_force  := (look.forced | a_any) & !a_behind & !a_in_win;
      if look.forced then
        assert force_on & force_flow = a_flow "forced lookup of a flow that ended its release";
        assert force_target = look.base "forced target moved after the lookup";
      endif;
    endif;
    force_start := case_force & !look.forced & !force_on & !park_any();
    force_lost  := case_force & !force_start;
    if a_valid & a_verd = V_FAIL then fail_arm := true; endif;

    -- Lost and known-loss counts, less the numbers that the last step
    -- skipped. A known loss restarts the timer in any state while the flow
    -- holds nothing, and any loss starts a stopped or waiting timer.
    for f : flow_t do
      known_hit[f] := false;
      if (fail_arm | force_lost) & a_flow = f then known_hit[f] := true; endif;
      lost_add[f] := 0;
      if arm_out then lost_add[f] := lost_add[f] + 1; endif;
      if known_hit[f] then lost_add[f] := lost_add[f] + 1; endif;
      lost_base := lost_view(f);
      assert lost_base + lost_add[f] <= LOST_MAX "lost count overflow";
      nt[f].lost := lost_base + lost_add[f];
      known_add := 0;
      if known_hit[f] then known_add := known_add + 1; endif;
      if case_late & a_flow = f then known_add := known_add + 1; endif;
      if covered.valid & slid.valid then
        if covered.flow = f & slid.flow = f then
          error "two skips of one flow in one cycle";
        endif;
      endif;
      known_base := known_view(f);
      assert known_base + known_add <= KNOWN_MAX "known-loss count overflow";
      nt[f].known := known_base + known_add;
      if (known_hit[f] & !held_any(f))
         | (lost_add[f] > 0 & (tab[f].timer = T_IDLE | tab[f].timer = T_WAIT)) then
        nt[f].timer := T_RUN;
        restart[f] := true;
      endif;
      lost_none[f] := lost_add[f] = 0 & lost_base = 0;
    endfor;

    -- Release step of the flow picked in the last cycle. A plain pick of a
    -- flow whose forced release started after the pick is void.
    n_step.valid := false;
    n_cover.valid := false;
    n_slide.valid := false;
    r_pos_valid := false;
    if pick != 0 then
      rf       := pick - 1;
      r_exp    := exp_view(rf);
      r_forced := owns_force(rf);
      r_pick   := !r_forced | pick_forced;
      r_pend   := tab[rf].timer = T_PEND;
      if r_forced then o := lowest_mask(rf); else o := lowest_held(rf); endif;
      r_go     := r_pick & o < WINDOW & (ready_view(rf) | r_pend | r_forced);
      if r_go then
        if r_forced then
          assert phase >= 2 "forced step outside phases 2 to 4";
        endif;
        r_seq := (r_exp + o) % SEQ_MOD;
        r_pos_valid := true;
        r_pos := r_seq % WINDOW;
        if !r_forced then check_timed_gap(rf, r_exp, r_seq); endif;
        mark_skipped(rf, r_exp, r_seq);
        if o > 0 | tab[rf].gap_next then last_gap[rf] := true; endif;
        check_release(rf, r_seq, tab[rf].gap_next | o > 0);
        nt[rf].held[r_pos] := false;
        nt[rf].gap_next := false;
        nt[rf].sent := true;
        nt[rf].timer := T_RUN;
        restart[rf] := true;
        n_step.valid := true;
        n_step.flow  := rf;
        n_step.exp   := (r_seq + 1) % SEQ_MOD;
        n_step.more  := tab[rf].held[(r_seq + 1) % WINDOW];
        if r_forced then
          n_mask[r_pos] := false;
          if park[r_pos] then
            n_place := true;
            n_place_pos := r_pos;
          endif;
        endif;
        if o > 0 & (r_pend | r_forced) then
          n_cover.valid := true;
          n_cover.flow  := rf;
          n_cover.count := o;
          n_cover.timed := !r_forced;
        endif;
      elsif r_pick & o = WINDOW & r_forced then
        -- The forced release ends and the expected number takes its target
        assert phase >= 2 "forced release ends outside phases 2 to 4";
        mark_skipped(rf, r_exp, force_target);
        if r_exp != force_target then
          n_cover.valid := true;
          n_cover.flow  := rf;
          n_cover.count := dist(force_target, r_exp);
          n_cover.timed := false;
        endif;
        nt[rf].expected := force_target;
        nt[rf].gap_next := tab[rf].gap_next | r_exp != force_target;
        nt[rf].ready := tab[rf].held[force_target % WINDOW]
                        | (place & place_pos = force_target % WINDOW);
        if tab[rf].lost != 0 then
          nt[rf].timer := T_RUN;
          restart[rf] := true;
        endif;
        n_force := false;
      elsif r_pick & o = WINDOW & r_pend & !r_forced then
        -- Expiry with nothing held. The gap goes to reassembly alone.
        if tab[rf].known != 0 & tab[rf].sent then
          check_gap_alone(rf);
          cover "gap sent alone" true;
          nt[rf].sent := false;
        else
          cover "no gap alone at the pick of a pending flow" true;
        endif;
        nt[rf].timer := T_WAIT;
      endif;
    endif;

    -- Arrival
    arm_out := false;
    if a_valid & a_verd = V_GOOD then
      if case_late then
        assert env[a_flow].ghost[a_seq] = G_LATE "late cell that was not skipped";
        env[a_flow].ghost[a_seq] := G_DONE;
        give_credit(a_flow);
      elsif force_start then
        mark_unheld(a_flow, exp_view(a_flow), a_slide);
        n_force := true;
        n_flow := a_flow;
        n_target := a_slide;
        for i : win_t do
          n_mask[i] := tab[a_flow].held[i] & look.below[i]
                       & !(r_pos_valid & rf = a_flow & r_pos = i);
        endfor;
        if a_taken then
          n_park[a_seq % WINDOW] := true;
        else
          nt[a_flow].held[a_seq % WINDOW] := true;
        endif;
      elsif force_lost then
        assert env[a_flow].ghost[a_seq] = G_OUT "dropped cell that was not outstanding";
        env[a_flow].ghost[a_seq] := G_KNOWN;
        give_credit(a_flow);
      elsif case_park then
        assert !park[a_seq % WINDOW] "second cell on one parked position";
        n_park[a_seq % WINDOW] := true;
      else
        assert !tab[a_flow].held[a_seq % WINDOW] "second cell on one held position";
        lowest := case_hold & !look.forced & look.dist < lowest_held(a_flow);
        nt[a_flow].held[a_seq % WINDOW] := true;
        if case_hold & a_on_time then nt[a_flow].ready := true; endif;
        if case_slide then
          n_slide.valid := true;
          n_slide.flow  := a_flow;
          n_slide.count := dist(a_slide, exp_view(a_flow));
          mark_skipped(a_flow, exp_view(a_flow), a_slide);
          nt[a_flow].expected := a_slide;
          nt[a_flow].gap_next := true;
        endif;
        if (case_slide | lowest) & nt[a_flow].lost != 0 then
          nt[a_flow].timer := T_RUN;
          restart[a_flow] := true;
        endif;
      endif;
    elsif a_valid & a_verd = V_FAIL then
      if env[a_flow].ghost[a_seq] = G_OUT then env[a_flow].ghost[a_seq] := G_KNOWN; endif;
      if env[a_flow].ghost[a_seq] = G_LATE then env[a_flow].ghost[a_seq] := G_DONE; endif;
      give_credit(a_flow);
    elsif a_valid then
      if env[a_flow].ghost[a_seq] = G_OUT | env[a_flow].ghost[a_seq] = G_LATE then
        env[a_flow].ghost[a_seq] := G_DONE;
      endif;
      env[a_flow].leaked := env[a_flow].leaked + 1;
      arm_out := true;
    endif;

    for f : flow_t do
      if lost_none[f] then nt[f].timer := T_IDLE; endif;
    endfor;

    -- Lookup of the cell handled in the next cycle: plane 0 at phase 0,
    -- plane 1 at phase 1. A move of the same flow in this cycle is
    -- forwarded. The cells below the target of a move are marked by their
    -- distance from the expected number.
    l_valid := false;
    if phase = 0 & link[0].verdict = V_GOOD then
      l_valid := true;
      l_cell  := link[0];
    endif;
    if phase = 1 & latch[1].verdict = V_GOOD then
      l_valid := true;
      l_cell  := latch[1];
    endif;
    n_look.valid := l_valid;
    if l_valid then
      n_look.forced := owns_force(l_cell.flow);
      l_exp := exp_view(l_cell.flow);
      if n_look.forced then
        l_base := force_target;
      else
        l_base := l_exp;
      endif;
      if a_valid & a_verd = V_GOOD & a_flow = l_cell.flow then
        if case_slide then
          l_base := a_slide;
          l_exp := a_slide;
          n_look.forced := false;
        elsif force_start then
          l_base := a_slide;
          n_look.forced := true;
        endif;
      endif;
      n_look.dist := dist(l_cell.seq, l_base);
      if n_look.forced then
        n_look.base := l_base;
      else
        undefine n_look.base;
      endif;
      l_target := (l_cell.seq + SEQ_MOD - WINDOW + 1) % SEQ_MOD;
      l_span := dist(l_target, l_exp);
      for i : win_t do
        n_look.below[i] := l_span >= WINDOW | (i + WINDOW - l_exp % WINDOW) % WINDOW < l_span;
      endfor;
    else
      undefine n_look.dist;
      undefine n_look.forced;
      undefine n_look.base;
      undefine n_look.below;
    endif;

    -- Verdicts at phase 0, cells on the links from LINK_PHASE
    for p : plane_t do
      if phase = p + 1 then clear_cell(latch[p]); endif;
    endfor;
    if phase = 0 then
      for p : plane_t do
        latch[p] := link[p];
        clear_cell(link[p]);
      endfor;
    endif;
    if o0 != 0 then
      link[0].verdict := outlet_verdict(o0);
      link[0].flow := outlet_flow(o0);
      link[0].seq := plane[0][outlet_flow(o0)].seq[0];
      pop_head(0, outlet_flow(o0));
    endif;
    if o1 != 0 then
      link[1].verdict := outlet_verdict(o1);
      link[1].flow := outlet_flow(o1);
      link[1].seq := plane[1][outlet_flow(o1)].seq[0];
      pop_head(1, outlet_flow(o1));
    endif;
    if fails = 0 then
      fail0 := o0 = 2 | (!is_failure(o0) & o1 = 2);
    endif;
    if is_failure(o0) then fails := fails + 1; endif;
    if is_failure(o1) then fails := fails + 1; endif;

    -- Registers
    pick := n_pick;
    pick_forced := n_forced;
    tab := nt;
    look := n_look;
    step := n_step;
    if !step.valid then
      undefine step.flow;
      undefine step.exp;
      undefine step.more;
    endif;
    covered := n_cover;
    if !covered.valid then
      undefine covered.flow;
      undefine covered.count;
      undefine covered.timed;
    endif;
    slid := n_slide;
    if !slid.valid then
      undefine slid.flow;
      undefine slid.count;
    endif;
    if force_on & n_force then
      assert force_age < FORCE_MAX "park store taken past its bound";
      force_age := force_age + 1;
    elsif n_force then
      force_age := 0;
    else
      undefine force_age;
    endif;
    force_on := n_force;
    force_mask := n_mask;
    park := n_park;
    place := n_place;
    if place then
      place_pos := n_place_pos;
    else
      undefine place_pos;
    endif;
    if force_on then
      force_flow := n_flow;
      force_target := n_target;
    else
      undefine force_flow;
      undefine force_target;
    endif;

    -- Cells due at a start of the timer, kept only while it runs
    for f : flow_t do
      if restart[f] & tab[f].timer = T_RUN then mark_due(f); endif;
      for s : seq_t do
        if tab[f].timer != T_RUN | !outstanding(f, s) then env[f].due[s] := false; endif;
      endfor;
    endfor;
    phase := (phase + 1) % PHASES;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Invariants
-- ----------------------------------------------------------------------------

invariant "credits conserved"
  forall f : flow_t do
    env[f].credit + plane[0][f].count + plane[1][f].count
    + staged_count(f)
    + held_count(f) + (owns_force(f) ? park_count() : 0)
    + env[f].leaked = quota(f)
  endforall;

invariant "every cell is delivered or lost by a counted discard"
  forall f : flow_t do every_cell_accounted(f) endforall;

invariant "ready flag matches the held window outside a forced release"
  forall f : flow_t do
    !owns_force(f) -> ready_view(f) = tab[f].held[exp_view(f) % WINDOW]
  endforall;

invariant "timer idle exactly when not armed"
  forall f : flow_t do
    (tab[f].lost = 0) = (tab[f].timer = T_IDLE)
  endforall;

invariant "a held cell can always be released"
  forall f : flow_t do
    held_any(f) ->
      (ready_view(f) | tab[f].lost > 0 | owns_force(f) | arm_out
       | outstanding(f, exp_view(f)))
  endforall;

invariant "armed flow with held cells has a timer"
  forall f : flow_t do
    tab[f].lost > 0 & held_any(f) & !ready_view(f) & !owns_force(f)
    -> (tab[f].timer = T_RUN | tab[f].timer = T_PEND)
  endforall;

-- During a forced release the numbers below its target come off the
-- known-loss count at its steps and its end
invariant "known-loss count backed by known losses at or above the expected number"
  forall f : flow_t do
    known_less(known_view(f), skips_left(f)) + ghost_count(f, G_LATE) <= known_losses(f)
  endforall;

invariant "known-loss count within the lost count"
  forall f : flow_t do known_less(known_view(f), skips_left(f)) <= lost_view(f) endforall;

-- The scan reads the known-loss count before the skip of a timed gap in the
-- last cycle comes off, so the pick checks the count again
invariant "pending with nothing held only after a release"
  forall f : flow_t do
    tab[f].timer = T_PEND & !held_any(f) & !owns_force(f) -> tab[f].sent
  endforall;

invariant "cells still to release below the target are held"
  force_on -> forall i : win_t do force_mask[i] -> tab[force_flow].held[i] endforall;

invariant "a parked cell waits for a cell below the target or its placement"
  forall i : win_t do
    park[i] -> (force_mask[i] | (place & place_pos = i))
  endforall;

invariant "the park store is empty once the forced release has ended"
  !force_on -> (!park_any() & !place
                & forall i : win_t do !force_mask[i] endforall);

-- ----------------------------------------------------------------------------
-- Covers
-- ----------------------------------------------------------------------------

cover "forced release" force_on;

cover "forced release of a held cell below the target"
  force_on & exists i : win_t do force_mask[i] endexists;

cover "cell parked during a forced release" force_on & park_any();

cover "parked cell placed" place;

cover "second loss during a forced release" force_on & fails = FAIL_MAX;

cover "timed gap" covered.valid & covered.timed;

cover "pending with nothing held"
  exists f : flow_t do tab[f].timer = T_PEND & !held_any(f) endexists;

cover "known loss and a late cell still to come"
  exists f : flow_t do ghost_count(f, G_KNOWN) > 0 & ghost_count(f, G_LATE) > 0 endexists;
