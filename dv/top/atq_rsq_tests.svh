// ============================================================================
// atq_rsq_tests.svh : resequencer test sequences
// ============================================================================

// --------------------------------------------------------------------------
// Common steps
// --------------------------------------------------------------------------
localparam int RSQ_OUTCOMES = 10;

bit rsq_follow_on;
bit rsq_trace;
int rsq_fail_src = -1;
int rsq_fail_dest = -1;
int rsq_flip_owner[$];
longint rsq_outcomes[RSQ_OUTCOMES];
longint rsq_distinct;

// Cells that INJ_CTRL corrupts: the next rsq_inj_left cells of source
// rsq_inj_src on plane rsq_inj_plane fail their outlet check
int rsq_inj_src = -1;
int rsq_inj_plane;
int rsq_inj_left;

// Outlet cycle and plane of one watched cell per source, at egress
// rsq_watch_dest
int rsq_watch_dest = -1;
int rsq_watch_seq[16];
longint rsq_watch_cycle[16];
int rsq_watch_plane[16];

// Cells flipped on a last-stage link fail their outlet check. A flip armed
// by rsq_arm_flow names its source in rsq_flip_owner, and the others
// belong to rsq_fail_src.
function automatic bit rsq_flipped(int src_port, int dest, int seq_number);
  if (dest != rsq_fail_dest) return 1'b0;
  foreach (flip_seqs[k]) begin
    int owner = (k < rsq_flip_owner.size()) ? rsq_flip_owner[k] : rsq_fail_src;
    if (flip_seqs[k] == seq_number && owner == src_port) return 1'b1;
  end
  return 1'b0;
endfunction

// Every outlet cell goes to the model, plane 0 first within a cycle
task automatic rsq_follow();
  outlet_event_t outlet;
  int            src_port;
  int            cls;
  int            outcome;
  bit            good;
  while (rsq_follow_on) begin
    @(posedge clk);
    ref_rsq_tick(cycle - 2);
    while (outlet_log.size() > 0) begin
      outlet   = outlet_log.pop_front();
      src_port = int'(outlet.sb[`ATQ_SB_SRC]);
      cls      = int'(outlet.sb[`ATQ_SB_CLASS]);
      if (outlet.egress == rsq_watch_dest && src_port < 16 && outlet.seq == rsq_watch_seq[src_port])
      begin
        rsq_watch_cycle[src_port] = outlet.cycle;
        rsq_watch_plane[src_port] = outlet.plane;
      end
      good = !rsq_flipped(src_port, outlet.egress, outlet.seq);
      if (rsq_inj_left > 0 && src_port == rsq_inj_src && outlet.plane == rsq_inj_plane) begin
        good = 1'b0;
        rsq_inj_left--;
      end
      outcome = ref_rsq_arrive(
          outlet.egress,
          src_port,
          cls,
          outlet.seq,
          int'(good),
          int'(outlet.sb[`ATQ_SB_PAIRED]),
          outlet.plane,
          outlet.cycle
      );
      if (outcome == REF_RSQ_UNSURE) fail($sformatf("resequencing model: %s", ref_rsq_msg()));
      if (outcome == REF_RSQ_UNTRACKED) continue;
      if (rsq_trace)
        $display(
            "cycle %0d plane %0d egress %0d flow %0d class %0d cell %0d: outcome %0d",
            outlet.cycle,
            outlet.plane,
            outlet.egress,
            src_port,
            cls,
            outlet.seq,
            outcome
        );
      rsq_outcomes[outcome]++;
      if (outcome != REF_RSQ_ELIM && outcome != REF_RSQ_FAILED) rsq_distinct++;
    end
  end
endtask

task automatic rsq_start();
  rsq_trace = $test$plusargs("rsq_trace");
  foreach (rsq_outcomes[k]) rsq_outcomes[k] = 0;
  rsq_distinct = 0;
  rsq_inj_left = 0;
  rsq_flip_owner.delete();
  outlet_log.delete();
  outlet_log_on = 1'b1;
  rsq_follow_on = 1'b1;
  fork
    rsq_follow();
  join_none
endtask

task automatic rsq_stop();
  cycles(2);
  rsq_follow_on = 1'b0;
  outlet_log_on = 1'b0;
  cycles(2);
  if (ref_rsq_unsure() != 0)
    fail($sformatf("resequencing model undecided %0d times", ref_rsq_unsure()));
endtask

// Resequencer counters of a tracked egress as the model predicts them
task automatic rsq_expect_counters(int egress);
  ref_counter_allow(egress, `ATQ_EV_RSQ_FAILED, ref_rsq_failed(egress), ref_rsq_failed(egress));
  ref_counter_allow(egress, `ATQ_EV_RSQ_LATE, ref_rsq_late(egress), ref_rsq_late(egress));
  ref_counter_allow(egress, `ATQ_EV_RSQ_ELIM, ref_rsq_elim(egress), ref_rsq_elim(egress));
  ref_counter_allow(egress, `ATQ_EV_OUT_ERR_P0, 0, ref_rsq_failed(egress));
  ref_counter_allow(egress, `ATQ_EV_OUT_ERR_P1, 0, ref_rsq_failed(egress));
endtask

task automatic rsq_report(string tag, int egress);
  $display(
      "%s: moves %0d, held below the last new expected number %0d, arrivals inside a forced release %0d, kept behind a forcing cell %0d, late %0d (beyond a forcing cell %0d), failed %0d, eliminated %0d, packets lost %0d",
      tag, ref_rsq_forced(egress), ref_rsq_force_held(egress), ref_rsq_parked(egress),
      ref_rsq_behind(egress), ref_rsq_late(egress), ref_rsq_dropped(egress), ref_rsq_failed(egress
      ), ref_rsq_elim(egress), ref_lost_count());
endtask

// --------------------------------------------------------------------------
// forced_stream: the flow keeps arriving through its window moves
// --------------------------------------------------------------------------
// Flow (a, e, 1) has an OTHER quota of SEQ_WINDOW. Its cell 0 fails, and
// so does one cell in every slot after it until the flow reaches half a
// window. Every failed cell returns its credit, so the flow keeps sending
// at full rate while its expected number waits at 0. PMON_THRESH keeps its
// default, so the first plane to count four failures is quarantined and
// the flow goes on over the other plane at one cell per slot. Cell
// SEQ_WINDOW then moves the window past cell 0, and every later cell that
// reaches a missing number one window back moves it again, so the window
// slides over the failed cells while the flow keeps arriving. The model
// follows every outlet cell of the flow and gives the delivered packets
// and RSQ_LATE.
task automatic test_forced_stream();
  int a = 3;
  int e = 5;
  int window = 1024 / N;
  int packets = 3 * window / 8;
  int flipped;

  reg_write(`ATQ_REG_GAP_AGE, 32'd4000);
  raise_quotas(16'(1 << a), e, window);
  set_voq_thresh(a, 1023);
  set_class_thresh(a, 1, 1023);
  allow_fault_counters(e);
  ref_rsq_track(a, e, 1);
  rsq_fail_src  = a;
  rsq_fail_dest = e;
  rsq_start();

  // Cell 0 alone
  arm_flip(a, e, 1'b0, 22'h0, 128'h100);
  send(a, e, 1, 64, 0);
  wait_flip(1, 20000, "forced_stream");

  // Back-to-back stream, failing cells up to half a window
  for (int k = 0; k < packets; k++) send(a, e, 1, 512, 0);
  while (flip_seqs[$] < window / 2) begin
    flipped = flip_done;
    arm_flip(a, e, 1'b0, 22'h0, 128'h100);
    wait_flip(flipped + 1, 20000, "forced_stream");
    if (flip_done <= flipped) break;
  end
  foreach (flip_seqs[k])
    if (flip_seqs[k] >= window - 1)
      fail($sformatf("forced_stream: cell %0d failed beyond the forcing cell", flip_seqs[k]));

  drain();
  rsq_stop();
  rsq_expect_counters(e);
  check_counters();
  rsq_report("forced_stream", e);

  if (ref_rsq_forced(e) < 2)
    fail($sformatf("forced_stream: %0d window moves, the stimulus needs several", ref_rsq_forced(e)
         ));

  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  restore_quotas(16'(1 << a), e);
endtask

// --------------------------------------------------------------------------
// prot_twin_rate: one protected flow as fast as its credits allow
// --------------------------------------------------------------------------
// Flow (a, e, 0) has the largest PROTECTED quota and a backlog of full-size
// packets, so its grants are bound by credits and table room alone. LAG
// is at its maximum, so no copy is dropped, and unprotected traffic between
// the other ports disturbs the planes so that copies of one cell can reach
// both outlets in one slot. The egress keeps up when the cells it holds
// never exceed three packets (one being assembled, one queued, one on the
// wire).
task automatic test_prot_twin_rate();
  int     a = 2;
  int     e = N - 3;
  int     window = 1024 / N;
  int     packets = 40;
  int     backlog_limit = 3 * 24;
  int     backlog;
  int     backlog_peak = 0;
  longint start;
  longint finish;
  longint arrived0;
  longint arrived1;
  longint late;
  longint gaps;
  longint lag;
  longint cancel;

  reg_write(`ATQ_REG_LAG, 32'd7);
  reg_write(port_reg(e, `ATQ_P_PROT_BUCKET), 32'h0C000500);
  for (int i = 0; i < N; i++) if (i != a) set_quota(i, e, quota_prot_default(), 24);
  set_quota(a, e, window, quota_other_default());
  set_voq_thresh(a, 1023);
  set_class_thresh(a, 0, 1023);
  ref_rsq_track(a, e, 0);
  rsq_start();

  // Protected backlog, and light traffic that avoids a and e
  for (int k = 0; k < packets; k++) send(a, e, 0, 1536, 0);
  for (int i = 0; i < N; i++) begin
    longint planned = 0;
    if (i == a) continue;
    while (planned < packets * 120) begin
      int len = $urandom_range(1536, 64);
      int dest = $urandom_range(N - 1);
      int gap = gap_for(len, 0.5);
      if (dest == e) dest = (e + 1) % N;
      send(i, dest, $urandom_range(3, 1), len, gap);
      planned += gap + (len + 15) / 16;
    end
  end

  // Egress backlog while the flow runs
  start = cycle;
  while (rsq_distinct < packets * 24 / 4 && cycle - start < 50000) cycles(1);
  start    = cycle;
  arrived0 = rsq_distinct;
  while (rsq_distinct < packets * 24 * 3 / 4 && cycle - start < 50000) begin
    cycles(10);
    backlog = int'(rsq_distinct - sink[e].beats_taken / 4);
    if (backlog > backlog_peak) backlog_peak = backlog;
  end
  finish   = cycle;
  arrived1 = rsq_distinct;
  if (arrived1 < packets * 24 * 3 / 4)
    fail($sformatf("prot_twin_rate: only %0d cells of the flow left the planes", arrived1));

  drain();
  rsq_stop();
  rsq_expect_counters(e);
  check_counters();
  check_copies("prot_twin_rate", 1'b1);
  expect_no_fabric_loss("prot_twin_rate");
  rsq_report("prot_twin_rate", e);

  read_count(e, `ATQ_EV_RSQ_LATE, late);
  read_count(e, `ATQ_EV_RSQ_GAP, gaps);
  read_count(a, `ATQ_EV_LAG_DROP, lag);
  read_count(a, `ATQ_EV_TWIN_CANCEL, cancel);
  $display(
      "prot_twin_rate: %0d cells at %.3f cells per slot, egress backlog peak %0d cells, copies in one slot %0d, cancelled %0d",
      arrived1 - arrived0, real'(arrived1 - arrived0) * `ATQ_SLOT_CYCLES / real'(finish - start),
      backlog_peak, twin_same_slot_egress[e], cancel);
  if (late != 0 || gaps != 0)
    fail($sformatf("prot_twin_rate: RSQ_LATE %0d, RSQ_GAP %0d", late, gaps));
  if (lag != 0) fail($sformatf("prot_twin_rate: %0d copies dropped for lag at LAG 7", lag));
  if (backlog_peak > backlog_limit)
    fail($sformatf(
         "prot_twin_rate: the egress held %0d cells of the flow, more than %0d",
         backlog_peak,
         backlog_limit
         ));
  if (twin_same_slot_egress[e] == 0)
    fail("prot_twin_rate: copies of one cell never reached both outlets in one slot");

  reg_write(`ATQ_REG_LAG, 32'd2);
  reg_write(port_reg(e, `ATQ_P_PROT_BUCKET), 32'h0C000280);
  set_quota(a, e, quota_prot_default(), quota_other_default());
  restore_quotas(16'h0, e);
endtask

// --------------------------------------------------------------------------
// Background load for the resequencer cases
// --------------------------------------------------------------------------
// Every ingress but a sends for a span of cycles, with a share of its
// packets to egress e, so that cells of the flow meet contention on both
// planes.
task automatic rsq_background(int a, int e, longint span, real load, int hot_pct);
  logic [15:0] mask = all_ports() & ~16'(1 << a);
  traffic(mask, span, load, 0, 0, e, hot_pct);
endtask

// A short error window with the largest threshold keeps both planes in
// service through many failed cells
task automatic rsq_keep_planes(bit keep);
  reg_write(`ATQ_REG_PMON_WINDOW, keep ? 32'd256 : 32'd4096);
  reg_write(`ATQ_REG_PMON_THRESH, keep ? 32'd255 : 32'd4);
endtask

// Cells of the tracked flow that fail, one armed flip at a time
task automatic rsq_arm_loss(int a, int e);
  arm_flip(a, e, 1'b0, 22'h0, 128'h100);
endtask

// --------------------------------------------------------------------------
// forced_dr26: a forcing cell overtakes the cell below it
// --------------------------------------------------------------------------
// Flow (a, e, 1) has an OTHER quota of SEQ_WINDOW and a backlog of
// one-cell packets. Each round fails one cell x of the flow, so that the
// window fills with x + 1 to x + SEQ_WINDOW - 1 and cell x + SEQ_WINDOW
// moves it. A lost cell inside a longer packet would leave the cells
// before it open in reassembly, and their credits would stop the flow one
// cell short of the forcing cell until a timed gap. Loaded planes let that cell overtake x + SEQ_WINDOW - 1, which
// arrives behind the forcing cell and must be placed, not dropped. Rounds
// go on until the model has seen such a cell. The model follows every outlet
// cell of the flow and gives the delivered packets and RSQ_LATE.
task automatic test_forced_dr26();
  int     a = 6 % N;
  int     e = 1;
  int     window = 1024 / N;
  int     rounds = 0;
  int     round_limit = 60;
  longint chunk = 4000;
  longint next_chunk;
  longint start;
  longint late;

  reg_write(`ATQ_REG_GAP_AGE, 32'd4000);
  rsq_keep_planes(1'b1);
  raise_quotas(16'(1 << a), e, window);
  for (int c = 0; c < 4; c++) set_class_thresh(a, c, c == 1 ? 184 : 24);
  set_voq_thresh(a, 184);
  allow_fault_counters(e);
  ref_rsq_track(a, e, 1);
  rsq_fail_src  = a;
  rsq_fail_dest = e;
  rsq_start();

  // Rounds of one loss each, under background load. The flow goes on
  // until the window has moved past its last failed cell.
  start      = cycle;
  next_chunk = cycle;
  rsq_arm_loss(a, e);
  while ((ref_rsq_behind(
      e
  ) == 0 && rounds < round_limit || ref_rsq_forced(
      e
  ) < flip_done) && total_errors() == 0 && cycle - start < 400000) begin
    if (cycle >= next_chunk && ref_rsq_behind(e) == 0) begin
      rsq_background(a, e, chunk, 0.5, 20);
      next_chunk = cycle + chunk;
    end
    if (src[a].backlog() < 2 && ref_flow_pending(a, e, 1) < window + 8) send(a, e, 1, 64, 0);
    if (!flip_armed && ref_rsq_forced(e) >= flip_done && ref_rsq_behind(e) == 0) begin
      $display("forced_dr26: round %0d at cycle %0d, %0d moves, %0d timed gaps, %0d failed cells",
               rounds, cycle, ref_rsq_forced(e), ref_rsq_gaps(e), flip_done);
      rounds++;
      if (rounds < round_limit) rsq_arm_loss(a, e);
    end
    cycles(1);
  end
  flip_armed = 1'b0;
  while (ref_rsq_forced(
      e
  ) < flip_done && total_errors() == 0 && cycle - start < 400000) begin
    if (src[a].backlog() < 2 && ref_flow_pending(a, e, 1) < window + 8) send(a, e, 1, 64, 0);
    cycles(1);
  end
  if (ref_rsq_forced(e) < flip_done)
    fail($sformatf(
         "forced_dr26: %0d window moves after %0d failed cells", ref_rsq_forced(e), flip_done));

  drain();
  rsq_stop();
  rsq_expect_counters(e);
  check_counters();
  rsq_report("forced_dr26", e);

  read_count(e, `ATQ_EV_RSQ_LATE, late);
  $display(
      "forced_dr26: %0d rounds, %0d moves, %0d cells placed behind their forcing cell, RSQ_LATE %0d",
      rounds, ref_rsq_forced(e), ref_rsq_behind(e), late);
  if (ref_rsq_behind(e) == 0)
    fail($sformatf("forced_dr26: no forcing cell overtook the cell below it in %0d rounds", rounds
         ));

  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  rsq_keep_planes(1'b0);
  for (int c = 0; c < 4; c++) set_class_thresh(a, c, 256);
  set_voq_thresh(a, 64);
  restore_quotas(16'(1 << a), e);
endtask

// --------------------------------------------------------------------------
// forced_dr29: two flows move their windows in one slot
// --------------------------------------------------------------------------
// Flows (a, e, 1) and (b, e, 1) have an OTHER quota of SEQ_WINDOW and send
// one-cell packets. Each round fails one cell of each flow and fills each
// window behind it, so that the cell one window ahead moves it with cells
// held and none below the new expected number. Such a move takes effect at
// once and needs no park store, so neither forcing cell may be dropped.
//
// Both forcing cells must leave in one send slot, on different planes. A
// grant of ingress i in slot t is sent in slot t + CRI_i(t) + 3, so each
// forcing cell is placed by the slot count from slot0_cycle. Ingress b
// sends a filler cell to egress e ^ N/2 just before its forcing cell, and
// when the two are granted in one slot the filler takes plane 0 and the
// forcing cell plane 1, while the forcing cell of a goes alone on plane 0.
// The filler leaves the path of a at the first stage, so in the idle
// fabric both forcing cells reach their outlets in one slot. The delay
// from a last beat to the first pick is not specified, so each round
// drops the candidate delays that disagree with the slot difference seen
// at the outlets, and the phase of the sends moves on when the two cells
// of b were granted in different slots. The model follows every outlet
// cell of both flows and gives the delivered packets and RSQ_LATE, which
// must stay 0.
function automatic int rsq_last_flip(int src_port);
  for (int k = flip_seqs.size() - 1; k >= 0; k--)
  if (k < rsq_flip_owner.size() && rsq_flip_owner[k] == src_port) return flip_seqs[k];
  return -1;
endfunction

// Both flows have moved past their last failed cell
function automatic bit rsq_moved_past(int a, int b, int e);
  return ref_rsq_expected(a, e, 1) > longint'(rsq_last_flip(a)) &&
      ref_rsq_expected(b, e, 1) > longint'(rsq_last_flip(b));
endfunction

task automatic rsq_arm_flow(int src_port, int e);
  rsq_flip_owner.push_back(src_port);
  arm_flip(src_port, e, 1'b0, 22'h0, 128'h100);
endtask

// Send slot of a grant made in a slot, at the reset ring step
function automatic longint ring_send_slot(int ingress, longint slot);
  return slot + (longint'(ingress) + 2 * slot) % N + 3;
endfunction

task automatic wait_slot_phase(longint slot, int phase);
  while (cycle - slot0_cycle < slot * `ATQ_SLOT_CYCLES + phase) cycles(1);
endtask

// One lost cell of a flow
task automatic rsq_lose_next(int src_port, int e, inout int seq_number, input string what);
  int flipped = flip_done;
  rsq_arm_flow(src_port, e);
  send(src_port, e, 1, 64, 0);
  seq_number++;
  wait_flip(flipped + 1, 20000, what);
endtask

task automatic rsq_wait_held(int e, longint count, string what);
  longint start = cycle;
  while (ref_rsq_held(e) < count && cycle - start < 50000) cycles(10);
  if (ref_rsq_held(e) != count)
    fail($sformatf("%s: %0d cells held, expected %0d", what, ref_rsq_held(e), count));
endtask

task automatic test_forced_dr29();
  int            a = 2;
  int            b = 7;
  int            e = 4;
  int            filler = e ^ (N / 2);
  int            window = 1024 / N;
  int            rounds = 0;
  int            round_limit = 12;
  int            phase = 0;
  int            seq_a = 0;
  int            seq_b = 0;
  bit            candidate                            [5];
  logic   [15:0] pair_mask = 16'((1 << a) | (1 << b));
  longint        late = 0;

  reg_write(`ATQ_REG_GAP_AGE, 32'd4000);
  rsq_keep_planes(1'b1);
  raise_quotas(pair_mask, e, window);
  for (int i = 0; i < N; i++) begin
    if (!pair_mask[i]) continue;
    set_class_thresh(i, 1, 1023);
    set_voq_thresh(i, 1023);
    ref_rsq_track(i, e, 1);
  end
  allow_fault_counters(e);
  rsq_fail_dest  = e;
  rsq_watch_dest = e;
  foreach (candidate[u]) candidate[u] = 1'b1;
  rsq_start();

  while (ref_rsq_meetings(
      e
  ) == 0 && rounds < round_limit && total_errors() == 0) begin
    int     delay = -1;
    int     slot_a = 0;
    int     slot_b = 0;
    longint first;
    longint round_start;
    longint seen;

    // Lost cells, then full windows
    rsq_lose_next(a, e, seq_a, "forced_dr29");
    rsq_lose_next(b, e, seq_b, "forced_dr29");
    for (int k = 0; k < window - 1; k++) begin
      send(a, e, 1, 64, 0);
      send(b, e, 1, 64, 0);
    end
    seq_a += window - 1;
    seq_b += window - 1;
    rsq_wait_held(e, 2 * (window - 1), "forced_dr29");
    if (total_errors() > 0) break;

    // Send slots of both forcing cells for the first delay still possible
    foreach (candidate[u]) if (candidate[u] && delay < 0) delay = u;
    if (delay < 0) begin
      foreach (candidate[u]) candidate[u] = 1'b1;
      phase = (phase + 2) % `ATQ_SLOT_CYCLES;
      delay = 0;
    end
    first = current_slot() + 4;
    for (int span = 0; span <= 4 * N && slot_a == slot_b; span++)
    for (int da = 0; da <= span; da++) begin
      int db = span - da;
      if (ring_send_slot(a, first + da + delay) == ring_send_slot(b, first + db + delay)) begin
        slot_a = da;
        slot_b = db;
        break;
      end
    end

    rsq_watch_seq[a]   = seq_a;
    rsq_watch_seq[b]   = seq_b;
    rsq_watch_cycle[a] = -1;
    rsq_watch_cycle[b] = -1;
    for (int k = 0; k <= 4 * N; k++) begin
      wait_slot_phase(first + k, phase);
      if (k == slot_a) send(a, e, 1, 16, 0);
      if (k == slot_b) begin
        send(b, filler, 1, 16, 0);
        send(b, e, 1, 16, 0);
      end
      if (k >= slot_a && k >= slot_b) break;
    end
    seq_a++;
    seq_b++;

    round_start = cycle;
    while ((rsq_watch_cycle[a] < 0 || rsq_watch_cycle[b] < 0 || !rsq_moved_past(
        a, b, e
    ) || ref_flow_pending(
        a, e, 1
    ) > 0 || ref_flow_pending(
        b, e, 1
    ) > 0) && cycle - round_start < 20000)
    cycles(10);
    if (cycle - round_start >= 20000) begin
      fail($sformatf("forced_dr29: round %0d still owes packets at cycle %0d", rounds, cycle));
      break;
    end

    // Outlet slots of the two forcing cells against each candidate delay
    seen = (rsq_watch_cycle[a] - rsq_watch_cycle[b]) / `ATQ_SLOT_CYCLES;
    $display(
        "forced_dr29: round %0d, phase %0d, delay %0d, sends %0d and %0d slots on, outlet slots apart %0d, planes %0d and %0d",
        rounds, phase, delay, slot_a, slot_b, seen, rsq_watch_plane[a], rsq_watch_plane[b]);
    if (rsq_watch_plane[a] == rsq_watch_plane[b]) begin
      foreach (candidate[u]) candidate[u] = 1'b1;
      phase = (phase + 1) % `ATQ_SLOT_CYCLES;
    end else begin
      foreach (candidate[u])
      if (ring_send_slot(a, first + slot_a + u) - ring_send_slot(b, first + slot_b + u) != seen)
        candidate[u] = 1'b0;
    end

    read_count(e, `ATQ_EV_RSQ_LATE, late);
    if (late > ref_rsq_late(e)) begin
      fail($sformatf(
           "forced_dr29: RSQ_LATE %0d in round %0d at cycle %0d, the model drops %0d good cells; moves in one slot: %s",
           late,
           rounds,
           cycle,
           ref_rsq_late(
               e
           ),
           ref_rsq_meet_msg()
           ));
      rsq_stop();
      return;
    end
    rounds++;
  end
  flip_armed     = 1'b0;
  rsq_watch_dest = -1;
  if (!rsq_moved_past(a, b, e))
    fail($sformatf(
         "forced_dr29: expected numbers %0d and %0d after the last failed cells %0d and %0d",
         ref_rsq_expected(
             a, e, 1
         ),
         ref_rsq_expected(
             b, e, 1
         ),
         rsq_last_flip(
             a
         ),
         rsq_last_flip(
             b
         )
         ));

  drain();
  rsq_stop();
  rsq_expect_counters(e);
  check_counters();
  rsq_report("forced_dr29", e);

  read_count(e, `ATQ_EV_RSQ_LATE, late);
  $display(
      "forced_dr29: %0d rounds, %0d failed cells, %0d moves, %0d moves of both flows in one slot (%s), RSQ_LATE %0d",
      rounds, flip_done, ref_rsq_forced(e), ref_rsq_meetings(e), ref_rsq_meet_msg(), late);
  if (ref_rsq_meetings(e) == 0)
    fail($sformatf("forced_dr29: the two flows never moved in one slot in %0d rounds", rounds));
  if (ref_rsq_late(e) != 0 || late != 0)
    fail($sformatf(
         "forced_dr29: %0d good cells dropped by the model, RSQ_LATE %0d", ref_rsq_late(e), late));

  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  rsq_keep_planes(1'b0);
  for (int i = 0; i < N; i++) begin
    if (!pair_mask[i]) continue;
    set_class_thresh(i, 1, 256);
    set_voq_thresh(i, 64);
  end
  restore_quotas(pair_mask, e);
endtask

// --------------------------------------------------------------------------
// forced_dr30: a second forcing cell in the slot of the first
// --------------------------------------------------------------------------
// Flow (a, e, 1) has an OTHER quota of SEQ_WINDOW and sends one-cell
// packets. Each round loses cells x and x + 5 and fills the window behind
// them up to x + SEQ_WINDOW - 1. Cells x + SEQ_WINDOW and x + SEQ_WINDOW
// + 1 then go as one two-cell packet, whose cells are granted at both
// picks of one slot and leave on the two planes in one slot. The first
// moves the window to x + 1 at once, and the second lies a window beyond
// that but fits once x + 1 to x + 4 are released, so it must be kept. A
// timed gap then skips x + 5 and the flow delivers everything else in
// order. Rounds repeat until the two cells reach the egress in one slot,
// plane 0 first.
task automatic test_forced_dr30();
  int     a = 5 % N;
  int     e = 3;
  int     window = 1024 / N;
  int     rounds = 0;
  int     round_limit = 4;
  int     seq_a = 0;
  bit     met = 1'b0;
  longint late = 0;

  reg_write(`ATQ_REG_GAP_AGE, 32'd400);
  rsq_keep_planes(1'b1);
  raise_quotas(16'(1 << a), e, window);
  set_class_thresh(a, 1, 1023);
  set_voq_thresh(a, 1023);
  ref_rsq_track(a, e, 1);
  allow_fault_counters(e);
  rsq_fail_dest  = e;
  rsq_watch_dest = e;
  rsq_start();

  while (!met && rounds < round_limit && total_errors() == 0) begin
    int     first_lost = seq_a;
    longint round_start;

    // Cells x to x + 5, two of them lost
    rsq_lose_next(a, e, seq_a, "forced_dr30");
    for (int k = 0; k < 4; k++) send(a, e, 1, 64, 0);
    seq_a += 4;
    rsq_wait_held(e, 4, "forced_dr30");
    rsq_lose_next(a, e, seq_a, "forced_dr30");

    // The rest of the window, then the two forcing cells
    for (int k = 6; k < window; k++) send(a, e, 1, 64, 0);
    seq_a += window - 6;
    rsq_wait_held(e, window - 2, "forced_dr30");
    if (total_errors() > 0) break;
    rsq_watch_seq[a]   = seq_a;
    rsq_watch_cycle[a] = -1;
    send(a, e, 1, 128, 0);
    seq_a += 2;

    round_start = cycle;
    while ((rsq_watch_cycle[a] < 0 || ref_rsq_expected(
        a, e, 1
    ) < seq_a || ref_flow_pending(
        a, e, 1
    ) > 0) && total_errors() == 0 && cycle - round_start < 20000 + 5 * gap_age_slots)
    cycles(10);
    if (ref_rsq_expected(a, e, 1) < seq_a) begin
      fail($sformatf(
           "forced_dr30: round %0d, expected number %0d at cycle %0d, cells up to %0d sent",
           rounds,
           ref_rsq_expected(
               a, e, 1
           ),
           cycle,
           seq_a - 1
           ));
      break;
    end

    met = ref_rsq_second_kept(e) > 0;
    read_count(e, `ATQ_EV_RSQ_LATE, late);
    $display(
        "forced_dr30: round %0d, cells %0d and %0d lost, second forcing cells kept by the model %0d, RSQ_LATE %0d",
        rounds, first_lost, first_lost + 5, ref_rsq_second_kept(e), late);
    if (late != ref_rsq_late(e)) begin
      fail($sformatf(
           "forced_dr30: RSQ_LATE %0d in round %0d, the model drops %0d good cells",
           late,
           rounds,
           ref_rsq_late(
               e
           )
           ));
      break;
    end
    rounds++;
  end
  flip_armed     = 1'b0;
  rsq_watch_dest = -1;

  drain();
  rsq_stop();
  rsq_expect_counters(e);
  check_counters();
  rsq_report("forced_dr30", e);
  $display("forced_dr30: %0d rounds, %0d timed gaps, %0d second forcing cells kept", rounds,
           ref_rsq_gaps(e), ref_rsq_second_kept(e));
  if (!met)
    fail($sformatf(
         "forced_dr30: the two forcing cells never reached the egress in one slot in %0d rounds",
         rounds
         ));

  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  rsq_keep_planes(1'b0);
  set_class_thresh(a, 1, 256);
  set_voq_thresh(a, 64);
  restore_quotas(16'(1 << a), e);
endtask

// --------------------------------------------------------------------------
// late_cell: a timed gap skips a slow cell
// --------------------------------------------------------------------------
// Flow (a, e, 1) sends one-cell packets at AGING 255 while the other
// ingresses load the planes. Each round takes plane 1 out of service until
// plane 0 is congested, so that the cells of the flow queue there, and then
// re-admits it. The next cells of the flow find their plane 0 inlet queue
// occupied and take the empty plane 1, so they overtake the older cells by
// far more than the gap age plus the 8N-cycle timer visit on either build.
// One cell of the flow then fails, which arms the flow with GAP_AGE at one
// slot, and the timed gap skips the older cells still in plane 0, which
// arrive late. The source is paced by the packets the flow still owes,
// which keeps its VOQ far below VOQ_THRESH and every admission certain. The
// gap timer is not modelled, so the flow is not tracked. Every packet of
// the flow must either arrive in order and intact or be a failed or late
// cell, because a packet is one cell and no packet is open when a gap is
// declared.
task automatic test_late_cell();
  int     a = 3 % N;
  int     e = N - 2;
  int     rounds = 0;
  int     round_limit = 120;
  int     hold_slots = 100;
  int     settle_slots = 40;
  longint chunk = 4000;
  longint next_chunk;
  longint round_start;
  longint arm_cycle = 0;
  bit     plane_out = 1'b0;
  longint late = 0;
  longint failed;
  longint gaps;
  longint disc;

  reg_write(`ATQ_REG_GAP_AGE, 32'd1);
  reg_write(`ATQ_REG_AGING, 32'd255);
  rsq_keep_planes(1'b1);
  allow_fault_counters(e);
  ref_allow_flow_loss(a, e, 1, 2 * round_limit);

  next_chunk  = cycle;
  round_start = cycle;
  while (late == 0 && rounds < round_limit && total_errors() == 0) begin
    if (cycle >= next_chunk) begin
      rsq_background(a, e, chunk, 0.8, 30);
      next_chunk = cycle + chunk;
    end
    if (src[a].backlog() < 2 && ref_flow_pending(a, e, 1) < 20) send(a, e, 1, 64, 0);

    // Plane 0 alone, then both planes and one failed cell
    if (!plane_out && !flip_armed && cycle - arm_cycle > settle_slots * `ATQ_SLOT_CYCLES) begin
      if (arm_cycle != 0) begin
        rounds++;
        read_count(e, `ATQ_EV_RSQ_LATE, late);
      end
      if (late == 0 && rounds < round_limit) begin
        reg_write(`ATQ_REG_PLANE_CTRL, 32'h1);
        plane_out   = 1'b1;
        round_start = cycle;
      end
    end else if (plane_out && cycle - round_start > hold_slots * `ATQ_SLOT_CYCLES) begin
      reg_write(`ATQ_REG_PLANE_CTRL, 32'h3);
      plane_out = 1'b0;
      rsq_arm_loss(a, e);
      arm_cycle = cycle;
    end
    cycles(1);
  end
  flip_armed = 1'b0;
  if (plane_out) reg_write(`ATQ_REG_PLANE_CTRL, 32'h3);

  drain();
  read_count(e, `ATQ_EV_RSQ_LATE, late);
  read_count(e, `ATQ_EV_RSQ_FAILED, failed);
  read_count(e, `ATQ_EV_RSQ_GAP, gaps);
  read_count(e, `ATQ_EV_RASM_DISC, disc);
  $display("late_cell: %0d rounds, %0d cells failed, %0d gaps, %0d late, %0d packets lost", rounds,
           failed, gaps, late, ref_lost_count());
  if (late == 0) fail($sformatf("late_cell: no cell arrived late in %0d rounds", rounds));
  if (failed != flip_done)
    fail($sformatf("late_cell: RSQ_FAILED %0d after %0d failed cells", failed, flip_done));
  if (longint'(ref_lost_count()) != failed + late)
    fail($sformatf(
         "late_cell: %0d packets lost, RSQ_FAILED plus RSQ_LATE is %0d",
         ref_lost_count(),
         failed + late
         ));
  if (disc != 0) fail($sformatf("late_cell: RASM_DISC %0d with one-cell packets", disc));
  if (gaps == 0) fail("late_cell: no gap declared");
  ref_counter_allow(e, `ATQ_EV_RSQ_FAILED, failed, failed);
  ref_counter_allow(e, `ATQ_EV_RSQ_LATE, late, late);
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P0, 0, failed);
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P1, 0, failed);
  check_counters();

  reg_write(`ATQ_REG_IRQ_STATUS, 32'hFFFFFFFF);
  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  reg_write(`ATQ_REG_AGING, 32'd16);
  rsq_keep_planes(1'b0);
endtask

// --------------------------------------------------------------------------
// last_lost: a flow stalled by its own open packet after a lost last cell
// --------------------------------------------------------------------------
// Flow (a, e, 1) has an OTHER quota of 24 and sends a two-cell packet. Its
// cells are granted in one slot and leave in one send slot, cell 0 on
// plane 0 and cell 1 on plane 1, where INJ_CTRL corrupts cell 1. Cell 0
// opens the packet in reassembly with nothing held behind it, so the gap
// timer expires with no gap to declare. The open packet must then be
// discarded with its credit, because the next packet, 1,536 bytes of class
// 3, needs all 24 credits, and the in-progress lock keeps the flow's own
// next packet, whose gap would discard it, behind that packet. A send slot
// that puts both cells on plane 0 corrupts nothing, and the packet is sent
// again.
//
// The second phase loses the last cell of a 14-cell packet of pair
// (a2, e2) at the reset quotas, through a flip on a last-stage link. The
// 13 open cells leave 23 OTHER credits on 16 ports, less than a 1,536-byte
// packet, and the quota probe finds them missing on 8 ports. The model
// follows every outlet cell of both flows.
localparam int LAST_LOST_GAP_AGE = 20;
localparam int LAST_LOST_WAIT = 500;

int last_lost_corrupted;

// Cycles from the push of the three later packets until all have left: the
// 104 beats at the source, one grant a slot for the 26 cells with an
// allowance reload after every 8, the reservation interval and pipeline
// delay (N + 2 slots), P stages and the outlet, the gap of the class 1
// cell (GAP_AGE slots and 8N cycles after it is held), 104 beats on the
// wire and 100 cycles of ingress and egress pipelines.
function automatic int last_lost_bound();
  return 104 + 5 * (26 + 4 + N + 2 + STAGES + 2) + 5 * LAST_LOST_GAP_AGE + 8 * N + 104 + 100;
endfunction

// The probe packet is dropped when credits are missing, and the model
// leaves its admission open, so the egress is waited on instead of the flow
task automatic wait_egress_quiet(int e, longint quiet, longint limit);
  longint start = cycle;
  while ((sink[e].mid_packet() || sink[e].cycle - sink[e].last_beat_cycle < quiet) &&
         cycle - start < limit)
    cycles(10);
endtask

// Resequencer counters of egress e against the model, after the gap age
task automatic last_lost_counters(int e, string tag);
  longint gaps;
  longint discarded;
  longint failed;
  read_count(e, `ATQ_EV_RSQ_GAP, gaps);
  read_count(e, `ATQ_EV_RASM_DISC, discarded);
  read_count(e, `ATQ_EV_RSQ_FAILED, failed);
  $display("%s: egress %0d RSQ_FAILED %0d, RSQ_GAP %0d, RASM_DISC %0d at cycle %0d", tag, e,
           failed, gaps, discarded, cycle);
  if (failed != ref_rsq_failed(e) || gaps != ref_rsq_gaps(e))
    fail($sformatf(
         "%s: egress %0d RSQ_FAILED %0d and RSQ_GAP %0d, the model gives %0d and %0d",
         tag,
         e,
         failed,
         gaps,
         ref_rsq_failed(
             e
         ),
         ref_rsq_gaps(
             e
         )
         ));
  if (discarded != ref_rsq_discarded(e))
    fail($sformatf(
         "%s: RASM_DISC of egress %0d is %0d %0d cycles after the lost last cell, expected %0d",
         tag,
         e,
         discarded,
         LAST_LOST_WAIT,
         ref_rsq_discarded(
             e
         )
         ));
endtask

// One packet of cells cells with INJ_CTRL armed for the next cell of a on
// plane 1. hit is set when the last cell was the one corrupted.
task automatic last_lost_inject(int a, int e, int cells, inout int seq_number, output bit hit);
  logic   [31:0] data;
  longint        err1;
  longint        err1_after;
  longint        failed;
  longint        failed_after;
  longint        start;

  hit = 1'b0;
  read_count(e, `ATQ_EV_OUT_ERR_P1, err1);
  read_count(e, `ATQ_EV_RSQ_FAILED, failed);
  rsq_inj_src        = a;
  rsq_inj_plane      = 1;
  rsq_inj_left       = 1;
  rsq_watch_dest     = e;
  rsq_watch_seq[a]   = seq_number + cells - 1;
  rsq_watch_cycle[a] = -1;
  reg_write(`ATQ_REG_INJ_CTRL, (32'h1 << 16) | 32'(a << 4) | 32'h3);
  send(a, e, 1, cells * 64, 0);
  seq_number += cells;
  wait_sources_idle_port(a, 5000);
  start = cycle;
  while (rsq_watch_cycle[a] < 0 && cycle - start < 5000) cycles(1);
  cycles(LAST_LOST_WAIT);
  if (rsq_watch_cycle[a] < 0) begin
    fail($sformatf("last_lost: cell %0d of flow %0d->%0d never left a plane", seq_number - 1, a, e
         ));
    return;
  end

  // Both cells on plane 0 corrupt nothing
  reg_read(`ATQ_REG_INJ_CTRL, data);
  if (data[0]) begin
    $display("last_lost: both cells of the packet went to plane 0, sent again");
    reg_write(`ATQ_REG_INJ_CTRL, 32'h0);
    rsq_inj_left = 0;
    wait_flow_empty(a, e, 1, 5000, "last_lost");
    return;
  end

  last_lost_corrupted++;
  read_count(e, `ATQ_EV_OUT_ERR_P1, err1_after);
  read_count(e, `ATQ_EV_RSQ_FAILED, failed_after);
  if (err1_after != err1 + 1 || failed_after != failed + 1)
    fail($sformatf(
         "last_lost: OUT_ERR_P1 %0d -> %0d and RSQ_FAILED %0d -> %0d at egress %0d after one corrupted cell",
         err1,
         err1_after,
         failed,
         failed_after,
         e
         ));
  hit = rsq_watch_plane[a] == 1;
  $display("last_lost: cell %0d, the last of its packet, left on plane %0d at cycle %0d",
           seq_number - 1, rsq_watch_plane[a], rsq_watch_cycle[a]);
  if (!hit) wait_flow_empty(a, e, 1, 5000, "last_lost");
endtask

// The 1,536-byte class 3 packet, then one-cell packets of classes 1 and 2
task automatic last_lost_later(int a, int e, string tag);
  int          bound = last_lost_bound();
  int          left;
  longint      start = cycle;
  atq_axis_pkt later                     [3];

  later[0] = make_pkt(a, e, 3, 1536);
  later[1] = make_pkt(a, e, 1, 64);
  later[2] = make_pkt(a, e, 2, 64);
  foreach (later[k]) src[a].push(later[k]);
  do begin
    cycles(1);
    left = 0;
    foreach (later[k]) left += !src[a].idle() || in_flight.exists(later[k].id);
  end while (left > 0 && cycle - start < bound);
  foreach (later[k])
    if (src[a].idle() && later[k].outcome != REF_ADMIT)
      fail($sformatf("%s: packet %0d of the three was not surely admitted", tag, k));
  if (left > 0)
    fail($sformatf(
         "%s: %0d of the three packets from %0d to %0d not delivered %0d cycles after they were sent",
         tag,
         left,
         a,
         e,
         bound
         ));
  else
    $display("%s: the three packets left within %0d cycles, bound %0d", tag, cycle - start, bound);
endtask

task automatic test_last_lost();
  int a = 1;
  int e = 2;
  int a2 = 3;
  int e2 = 5;
  int seq_number = 0;
  int attempts = 0;
  bit hit = 1'b0;

  reg_write(`ATQ_REG_PMON_THRESH, 32'd255);
  reg_write(`ATQ_REG_GAP_AGE, 32'(LAST_LOST_GAP_AGE));
  set_quota(a, e, quota_prot_default(), 24);
  ref_rsq_track(a, e, 1);
  ref_rsq_track(a2, e2, 1);
  rsq_start();

  // Phase 1: two-cell packet, last cell corrupted by INJ_CTRL on plane 1
  while (!hit && attempts < 4 && total_errors() == 0) begin
    last_lost_inject(a, e, 2, seq_number, hit);
    attempts++;
  end
  rsq_inj_left   = 0;
  rsq_watch_dest = -1;
  if (!hit)
    fail($sformatf("last_lost: the last cell was not the one corrupted in %0d tries", attempts));
  last_lost_counters(e, "last_lost");
  last_lost_later(a, e, "last_lost");

  // Phase 2: 14-cell packet at the reset quotas, last cell flipped
  rsq_fail_dest = e2;
  rsq_flip_owner.push_back(a2);
  arm_flip(a2, e2, 1'b0, 22'h0, 128'h100, 13);
  send(a2, e2, 1, 14 * 64, 0);
  wait_flip(1, 20000, "last_lost reset quotas");
  cycles(LAST_LOST_WAIT);
  last_lost_counters(e2, "last_lost reset quotas");
  sink[e2].hold = 1'b1;
  quota_probe(16'(1 << a2), e2, quota_other_default(), 1'b1, "last_lost reset quotas", 2);
  sink[e2].hold = 1'b0;
  set_voq_thresh(a2, 64);
  wait_egress_quiet(e2, 200, 20000);
  last_lost_later(a2, e2, "last_lost reset quotas");

  drain(20000);
  rsq_stop();
  for (int k = 0; k < 2; k++) begin
    int port = k == 0 ? e : e2;
    rsq_expect_counters(port);
    ref_counter_allow(port, `ATQ_EV_RSQ_GAP, ref_rsq_gaps(port), ref_rsq_gaps(port));
    ref_counter_allow(port, `ATQ_EV_RASM_DISC, ref_rsq_discarded(port), ref_rsq_discarded(port));
  end
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P0, 0, 0);
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P1, last_lost_corrupted, last_lost_corrupted);
  check_counters();
  $display("last_lost: %0d tries, packets lost %0d, RASM_DISC from the model %0d and %0d",
           attempts, ref_lost_count(), ref_rsq_discarded(e), ref_rsq_discarded(e2));

  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  reg_write(`ATQ_REG_PMON_THRESH, 32'd4);
  set_quota(a, e, quota_prot_default(), quota_other_default());
endtask

// --------------------------------------------------------------------------
// flush_gap: egress flushes during the gap age of corrupted cells
// --------------------------------------------------------------------------
// Every ingress sends at 50 percent load, 70 percent of it to egress e, of
// every class and 64 to 700 bytes, with GAP_AGE 200. Each round INJ_CTRL
// corrupts 1 to 3 cells of one ingress on one plane, which arms the gap
// timers of their flows, and OUT_FLUSH of e is written at a random point
// of the following gap age and waited to completion. In odd rounds the
// sink of e is held from the write until the gap age has passed, with the
// timer visit and a margin, so that the flush is still running when the
// timers of the corrupted flows expire. Unprotected packets with a
// corrupted cell may be lost on any flow, and packets to e that are
// pending at a flush or end during it are uncertain. Every other packet
// must arrive once and in order. PMON_THRESH 255 keeps both planes in
// service.
localparam int FLUSH_GAP_AGE = 200;
localparam int FLUSH_GAP_ROUNDS = 8;

task automatic test_flush_gap();
  int     e = 3;
  int     injected = 0;
  longint span = duration_or(FLUSH_GAP_ROUNDS * 2000);
  longint gap_end;
  longint out_err;
  longint lag;
  longint count;
  bit     seen;

  reg_write(`ATQ_REG_PMON_THRESH, 32'd255);
  reg_write(`ATQ_REG_GAP_AGE, 32'(FLUSH_GAP_AGE));
  for (int p = 0; p < N; p++) allow_fault_counters(p);

  // Half load, most of it to e
  for (int i = 0; i < N; i++) begin
    longint planned = 0;
    while (planned < span) begin
      int len = $urandom_range(700, 64);
      int gap = gap_for(len, 0.5);
      int dest = e;
      if ($urandom_range(99) >= 70) begin
        dest = $urandom_range(N - 2);
        if (dest >= e) dest++;
      end
      send(i, dest, $urandom_range(3), len, gap);
      planned += gap + (len + 15) / 16;
    end
  end

  for (int round = 0; round < FLUSH_GAP_ROUNDS && total_errors() == 0; round++) begin
    int     a = $urandom_range(N - 1);
    int     plane = $urandom_range(1);
    int     cells = $urandom_range(3, 1);
    int     delay = $urandom_range(5 * FLUSH_GAP_AGE - 1);
    bit     hold = round % 2;
    longint injected_at;
    longint flush_start;

    // Corrupted cells, then a flush inside their gap age
    cycles(200);
    ref_allow_class_loss(4'b1110, cells);
    reg_write(`ATQ_REG_INJ_CTRL, (32'(cells) << 16) | 32'(a << 4) | 32'(plane << 1) | 32'h1);
    poll_bits(`ATQ_REG_INJ_CTRL, 32'h1, 32'h0, 5000, "flush_gap injection", seen);
    injected += cells;
    injected_at = cycle;
    gap_end     = injected_at + 5 * FLUSH_GAP_AGE + 8 * N + 100;
    cycles(delay);

    out_flush_state[e] = REF_UNKNOWN;
    ref_flush_egress(e);
    flush_start  = cycle;
    sink[e].hold = hold;
    reg_write(`ATQ_REG_OUT_FLUSH, 32'(1 << e));
    while (hold && cycle < gap_end) cycles(1);
    sink[e].hold = 1'b0;
    poll_bits(`ATQ_REG_OUT_FLUSH, 32'(1 << e), 32'h0, 50000, "flush_gap egress flush", seen);
    expect_irq_bit(`ATQ_IRQ_FLUSH_DONE, 1'b1);
    reg_write(`ATQ_REG_IRQ_STATUS, 32'(1 << `ATQ_IRQ_FLUSH_DONE));
    ref_allow_loss(-1, e, -1);
    out_flush_state[e] = REF_NO;
    $display(
        "flush_gap: round %0d, %0d cells of ingress %0d corrupted on plane %0d by cycle %0d, flush of egress %0d from cycle %0d (%0d cycles on) for %0d cycles, sink held %0d",
        round, cells, a, plane, injected_at, e, flush_start, flush_start - injected_at,
        cycle - flush_start, hold);
  end

  drain();
  for (int p = 0; p < N; p++) begin
    ref_counter_allow(p, `ATQ_EV_OUT_ERR_P0, 0, injected);
    ref_counter_allow(p, `ATQ_EV_OUT_ERR_P1, 0, injected);
  end
  check_counters();

  // Every corrupted cell reached its outlet unless its copy was dropped for lag
  counter_total(`ATQ_EV_OUT_ERR_P0, out_err);
  counter_total(`ATQ_EV_OUT_ERR_P1, count);
  out_err += count;
  counter_total(`ATQ_EV_LAG_DROP, lag);
  $display(
      "flush_gap: %0d cells corrupted, %0d failed outlet checks, %0d lag drops, %0d packets lost",
      injected, out_err, lag, ref_lost_count());
  if (out_err > injected || out_err + lag < injected)
    fail($sformatf(
         "flush_gap: %0d failed outlet checks after %0d corrupted cells and %0d lag drops",
         out_err,
         injected,
         lag
         ));

  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  reg_write(`ATQ_REG_PMON_THRESH, 32'd4);
endtask
