// ============================================================================
// atq_gap_tests.svh : gap timer test sequences
// ============================================================================

// --------------------------------------------------------------------------
// armed_pause and blind_pause: an armed flow paused by its egress
// --------------------------------------------------------------------------
// Flow (i, e, 1) has an OTHER quota of SEQ_WINDOW and is armed with no
// known loss left. In armed_pause its cell 0 fails with its identity and
// cell SEQ_WINDOW moves the window past it at once, so the lost count
// stays at one and the known-loss count returns to zero. In blind_pause a
// cell of another ingress fails with neither CRC nor sideband, which arms
// the flow and names none, and the flow then sends as many cells without
// loss. Once the gap age has passed with nothing held, the sink of e is
// held low while the flow sends SEQ_WINDOW - 1 one-cell packets, a
// three-cell packet and a one-cell packet. The credits run out after the
// first cell of the three-cell packet, which stays open in reassembly
// while the gap timer expires with nothing held. No cell at or above the
// expected number was lost, so no gap may be sent alone, RASM_DISC of e
// must not move during the stall, and every packet must arrive in order
// once the sink takes beats again. The model follows every outlet cell of
// the flow.
localparam int PAUSE_SRC = 3;
localparam int PAUSE_DEST = 6;
localparam int PAUSE_BLIND_SRC = 1;
localparam int PAUSE_GAP_AGE = 256;
localparam int PAUSE_LONG_AGE = 65535;
localparam int PAUSE_STALL = (N == 16) ? 3408 : 3344;

task automatic pause_setup(int i, int e);
  reg_write(`ATQ_REG_PMON_THRESH, 32'd255);
  raise_quotas(16'(1 << i), e, 1024 / N);
  set_voq_thresh(i, 2047);
  for (int c = 0; c < 4; c++) set_class_thresh(i, c, 2047);
  reg_write(`ATQ_REG_GAP_AGE, 32'(PAUSE_LONG_AGE));
  ref_rsq_track(i, e, 1);
  rsq_start();
endtask

task automatic pause_expect_failed(int e, longint count, string tag);
  longint failed;
  read_count(e, `ATQ_EV_RSQ_FAILED, failed);
  if (failed != count)
    fail($sformatf("%s: RSQ_FAILED of egress %0d is %0d, expected %0d", tag, e, failed, count));
endtask

// The flow is armed, and no loss of known identity is left
task automatic pause_expect_armed(int e, string tag);
  if (ref_rsq_lost_open(e) != 1 || ref_rsq_known(e) != 0)
    fail($sformatf(
         "%s: the model gives a lost count of %0d and a known-loss count of %0d, expected 1 and 0",
         tag,
         ref_rsq_lost_open(
             e
         ),
         ref_rsq_known(
             e
         )
         ));
endtask

// Gap age with nothing held, then the stall
task automatic pause_stall(int i, int e, string tag);
  int     window = 1024 / N;
  longint first;
  longint disc_before;
  longint disc_stall;
  longint model_before;
  longint start;

  reg_write(`ATQ_REG_GAP_AGE, 32'(PAUSE_GAP_AGE));
  cycles(5 * PAUSE_GAP_AGE + 8 * N + 200);

  read_count(e, `ATQ_EV_RASM_DISC, disc_before);
  model_before = ref_rsq_discarded(e);
  first        = ref_rsq_expected(i, e, 1);
  sink[e].hold = 1'b1;
  for (int k = 0; k < window - 1; k++) send(i, e, 1, 64, 0);
  send(i, e, 1, 192, 0);
  send(i, e, 1, 64, 0);
  start = cycle;

  // RASM_DISC is read just before the sink takes beats again
  cycles(PAUSE_STALL - 40);
  read_count(e, `ATQ_EV_RASM_DISC, disc_stall);
  if (ref_rsq_expected(i, e, 1) != first + window)
    fail($sformatf(
         "%s: the model released cells %0d to %0d in the stall, and the credits of the pair allow up to %0d, the first cell of the three-cell packet",
         tag,
         first,
         ref_rsq_expected(
             i, e, 1
         ) - 1,
         first + window - 1
         ));
  while (cycle - start < PAUSE_STALL) cycles(1);
  sink[e].hold = 1'b0;
  $display("%s: RASM_DISC of egress %0d %0d before the stall and %0d at its end, model %0d and %0d",
           tag, e, disc_before, disc_stall, model_before, ref_rsq_discarded(e));
  if (disc_stall != disc_before)
    fail($sformatf(
         "%s: RASM_DISC of egress %0d rose from %0d to %0d while its sink was held",
         tag,
         e,
         disc_before,
         disc_stall
         ));
  if (ref_rsq_discarded(e) != model_before)
    fail(
        $sformatf(
        "%s: the model discarded %0d packets in the stall", tag, ref_rsq_discarded(e) - model_before
        ));
  wait_flow_empty(i, e, 1, 20000, tag);
endtask

// Counters of e against the model. The failed cell of unknown identity is
// not a cell of the tracked flow.
task automatic pause_finish(int e, int unknown, string tag);
  longint failed;
  drain();
  rsq_stop();
  rsq_expect_counters(e);
  failed = ref_rsq_failed(e) + unknown;
  ref_counter_allow(e, `ATQ_EV_RSQ_FAILED, failed, failed);
  ref_counter_allow(e, `ATQ_EV_RSQ_GAP, ref_rsq_gap_releases(e), ref_rsq_gap_releases(e));
  ref_counter_allow(e, `ATQ_EV_RASM_DISC, ref_rsq_discarded(e), ref_rsq_discarded(e));
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P0, unknown ? 0 : 1, 1);
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P1, 0, unknown);
  check_counters();
  rsq_report(tag, e);
  $display("%s: releases with a gap %0d, gaps sent alone %0d, RASM_DISC %0d, from the model", tag,
           ref_rsq_gap_releases(e), ref_rsq_alone(e), ref_rsq_discarded(e));
  if (ref_rsq_alone(e) != 0)
    fail($sformatf("%s: the model sent %0d gaps alone", tag, ref_rsq_alone(e)));

  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  reg_write(`ATQ_REG_PMON_THRESH, 32'd4);
endtask

task automatic test_armed_pause();
  int i = PAUSE_SRC;
  int e = PAUSE_DEST;
  int window = 1024 / N;
  bit seen;

  pause_setup(i, e);

  // Cell 0 fails on plane 0 with its identity
  rsq_inj_src   = i;
  rsq_inj_plane = 0;
  rsq_inj_left  = 1;
  reg_write(`ATQ_REG_INJ_CTRL, (32'h1 << 16) | 32'(i << 4) | 32'h1);
  send(i, e, 1, 64, 0);
  poll_bits(`ATQ_REG_INJ_CTRL, 32'h1, 32'h0, 5000, "armed_pause injection", seen);
  if (!seen) return;
  cycles(300);
  pause_expect_failed(e, 1, "armed_pause");
  if (rsq_inj_left != 0) fail("armed_pause: the corrupted cell never left plane 0");

  // Cell SEQ_WINDOW moves the window past it
  for (int k = 0; k < window + 8; k++) send(i, e, 1, 64, 0);
  wait_sources_idle_port(i, 20000);
  wait_flow_empty(i, e, 1, 20000, "armed_pause");
  if (ref_rsq_forced(e) != 1)
    fail($sformatf("armed_pause: %0d window moves, the stimulus needs one", ref_rsq_forced(e)));
  pause_expect_armed(e, "armed_pause");

  pause_stall(i, e, "armed_pause");
  pause_finish(e, 0, "armed_pause");
  restore_quotas(16'(1 << i), e);
endtask

task automatic test_blind_pause();
  int            i = PAUSE_SRC;
  int            e = PAUSE_DEST;
  int            j = PAUSE_BLIND_SRC;
  int            window = 1024 / N;
  logic   [31:0] data;
  longint        start;
  longint        out_err;
  longint        count;

  pause_setup(i, e);

  // A cell of ingress j fails with neither CRC nor sideband
  ref_allow_flow_loss(j, e, 1, 1);
  rsq_watch_dest     = e;
  rsq_watch_seq[j]   = 0;
  rsq_watch_cycle[j] = -1;
  arm_flip(j, e, 1'b0, 22'h000003, 128'h100);
  send(j, e, 1, 64, 0);
  wait_flip(1, 20000, "blind_pause");
  start = cycle;
  while (rsq_watch_cycle[j] < 0 && cycle - start < 5000) cycles(1);
  rsq_watch_dest = -1;
  if (rsq_watch_cycle[j] < 0) fail("blind_pause: the cell of no identity never left its plane");
  else ref_rsq_unknown(rsq_watch_cycle[j]);
  cycles(300);
  pause_expect_failed(e, 1, "blind_pause");
  reg_read(`ATQ_REG_UNID_STAT, data);
  if (data != 32'(1 << e)) fail($sformatf("blind_pause: UNID_STAT %h, expected %h", data, 1 << e));
  reg_read(`ATQ_REG_SB_UNC, data);
  if (data != 32'd1) fail($sformatf("blind_pause: SB_UNC %0d after one double flip", data));
  pause_expect_armed(e, "blind_pause");

  // As many cells as armed_pause sends, with no loss and no move
  for (int k = 0; k < window + 9; k++) send(i, e, 1, 64, 0);
  wait_sources_idle_port(i, 20000);
  wait_flow_empty(i, e, 1, 20000, "blind_pause");
  if (ref_rsq_forced(e) != 0 || ref_rsq_gap_releases(e) != 0)
    fail($sformatf(
         "blind_pause: %0d window moves and %0d releases with a gap before the stall",
         ref_rsq_forced(
             e
         ),
         ref_rsq_gap_releases(
             e
         )
         ));

  pause_stall(i, e, "blind_pause");
  out_err = 0;
  read_count(e, `ATQ_EV_OUT_ERR_P0, count);
  out_err += count;
  read_count(e, `ATQ_EV_OUT_ERR_P1, count);
  out_err += count;
  if (out_err != 1)
    fail($sformatf("blind_pause: OUT_ERR of egress %0d is %0d, expected 1", e, out_err));
  pause_finish(e, 1, "blind_pause");
  reg_write(`ATQ_REG_UNID_STAT, 32'hFFFF);
  reg_write(`ATQ_REG_IRQ_STATUS, 32'hFFFFFFFF);
  restore_quotas(16'(1 << i), e);
endtask

// --------------------------------------------------------------------------
// gap_age_top: timed gaps at the largest GAP_AGE
// --------------------------------------------------------------------------
// At GAP_AGE 65535 each ingress i other than e loses its first cell to e on
// plane 0 through INJ_CTRL and then sends three one-cell packets to e, which
// are held behind it. A seeded pause between the ingresses spreads the
// timer starts over the slot phases. The timer of a flow starts at its
// failure and restarts each time a held cell becomes its lowest held cell,
// and the outlet probe gives both events. Each flow must declare its gap
// between GAP_AGE slots and GAP_AGE slots plus 8N cycles after the last of
// them, which is seen as the first beat of its first held packet at e. The
// upper bound adds the cycles from the outlet to the resequencer and from
// the release to the wire, and the beats of other flows that e sent in
// between. The plusarg +gap_age=<slots> runs the same test at another age.
localparam int GAP_TOP_DEST = 2;
localparam int GAP_TOP_HELD = 3;
localparam int GAP_TOP_HANDLE = 20;
localparam int GAP_TOP_PIPE = 30;
localparam int GAP_TOP_MARGIN = 600;

bit     gap_top_on;
bit     gap_top_busy;

// Timer events of each flow at the outlet: the failed cell, the last
// restart and the lowest held number
longint gap_top_fail_cycle[16];
int     gap_top_fail_seq  [16];
longint gap_top_start     [16];
int     gap_top_lowest    [16];
int     gap_top_arrived   [16];

// Packets that left e, by first beat, and every beat with its source
longint gap_top_out_cycle [16] [$];
int     gap_top_out_id    [16] [$];
longint gap_top_beat_cycle[ $];
int     gap_top_beat_src  [ $];

always @(posedge clk) begin
  if (gap_top_on && m_axis_tvalid[GAP_TOP_DEST] === 1'b1 && m_axis_tready[GAP_TOP_DEST] === 1'b1)
  begin
    int source;
    source = int'(m_axis_tuser[GAP_TOP_DEST*USERS+:4]);
    gap_top_beat_cycle.push_back(cycle);
    gap_top_beat_src.push_back(source);
    if (!gap_top_busy) begin
      gap_top_out_cycle[source].push_back(cycle);
      gap_top_out_id[source].push_back(int'(m_axis_tdata[GAP_TOP_DEST*BEATS+:32]));
    end
    gap_top_busy = m_axis_tlast[GAP_TOP_DEST] !== 1'b1;
  end
end

// Every outlet cell goes to the model, plane 0 first within a cycle. The
// next rsq_inj_left cells of rsq_inj_src on plane rsq_inj_plane failed.
task automatic gap_top_follow(int e);
  outlet_event_t outlet;
  int            source;
  int            outcome;
  bit            good;
  while (gap_top_on) begin
    @(posedge clk);
    ref_rsq_tick(cycle - 2);
    while (outlet_log.size() > 0) begin
      outlet = outlet_log.pop_front();
      source = int'(outlet.sb[`ATQ_SB_SRC]);
      good   = 1'b1;
      if (rsq_inj_left > 0 && source == rsq_inj_src && outlet.plane == rsq_inj_plane) begin
        good = 1'b0;
        rsq_inj_left--;
      end
      outcome = ref_rsq_arrive(
          outlet.egress,
          source,
          int'(outlet.sb[`ATQ_SB_CLASS]),
          outlet.seq,
          int'(good),
          int'(outlet.sb[`ATQ_SB_PAIRED]),
          outlet.plane,
          outlet.cycle
      );
      if (outcome == REF_RSQ_UNSURE) fail($sformatf("resequencing model: %s", ref_rsq_msg()));
      if (outcome == REF_RSQ_UNTRACKED || outlet.egress != e || source >= N) continue;

      // Timer start at the failure, restart at a newly lowest held cell
      if (!good) begin
        gap_top_fail_cycle[source] = outlet.cycle;
        gap_top_fail_seq[source]   = outlet.seq;
        gap_top_start[source]      = outlet.cycle;
      end else if (outcome == REF_RSQ_HELD) begin
        gap_top_arrived[source]++;
        if (outlet.seq < gap_top_lowest[source]) begin
          gap_top_lowest[source] = outlet.seq;
          gap_top_start[source]  = outlet.cycle;
        end
      end
      if (rsq_trace)
        $display(
            "cycle %0d plane %0d flow %0d->%0d cell %0d: outcome %0d",
            outlet.cycle,
            outlet.plane,
            source,
            e,
            outlet.seq,
            outcome
        );
    end
  end
endtask

// Beats of other flows on the wire of e within a span
function automatic longint gap_top_beats_between(int source, longint first, longint last);
  longint count = 0;
  foreach (gap_top_beat_cycle[k])
  if (gap_top_beat_src[k] != source && gap_top_beat_cycle[k] >= first &&
        gap_top_beat_cycle[k] < last)
    count++;
  return count;
endfunction

// Lost cell, then three held packets, from one ingress
task automatic gap_top_flow(int i, int e, ref int ids[16][$]);
  bit seen;
  rsq_inj_src   = i;
  rsq_inj_plane = 0;
  rsq_inj_left  = 1;
  reg_write(`ATQ_REG_INJ_CTRL, (32'h1 << 16) | 32'(i << 4) | 32'h1);
  send(i, e, 1, 64, 0);
  poll_bits(`ATQ_REG_INJ_CTRL, 32'h1, 32'h0, 5000, $sformatf("gap_age_top injection %0d", i), seen);
  if (!seen) return;
  cycles(20);
  for (int k = 0; k < GAP_TOP_HELD; k++) begin
    atq_axis_pkt pkt = make_pkt(i, e, 1, 64);
    ids[i].push_back(pkt.id);
    src[i].push(pkt);
  end
  wait_sources_idle_port(i, 5000);
  cycles($urandom_range(60, 10));
endtask

// One flow against the rule: failed cell 0, its three packets once and in
// order, and the first of them on the wire within the gap window
task automatic gap_top_check(int i, int e, int age, ref int ids[16][$], output bit late);
  longint start = gap_top_start[i];
  longint earliest = start + `ATQ_SLOT_CYCLES * age;
  longint first;
  longint latest;
  late = 1'b0;
  if (gap_top_fail_cycle[i] < 0 || gap_top_fail_seq[i] != 0) begin
    fail($sformatf("gap_age_top: flow %0d->%0d has no failed cell 0 at its outlet", i, e));
    return;
  end
  if (gap_top_arrived[i] != GAP_TOP_HELD || gap_top_lowest[i] != 1) begin
    fail($sformatf(
         "gap_age_top: flow %0d->%0d held %0d cells from cell %0d, expected %0d from cell 1",
         i,
         e,
         gap_top_arrived[i],
         gap_top_lowest[i],
         GAP_TOP_HELD
         ));
    return;
  end
  if (gap_top_out_id[i].size() == 0) begin
    late = 1'b1;
    fail($sformatf(
         "gap_age_top: flow %0d->%0d declared no gap; its timer started at cycle %0d, the window ended at cycle %0d, %0d packets still held at cycle %0d",
         i,
         e,
         start,
         earliest + 8 * N + GAP_TOP_HANDLE + GAP_TOP_PIPE,
         ref_flow_pending(
             i, e, 1
         ),
         cycle
         ));
    return;
  end
  foreach (ids[i][k])
    if (k >= gap_top_out_id[i].size() || gap_top_out_id[i][k] != ids[i][k] ||
        gap_top_out_id[i].size() != ids[i].size()) begin
      fail($sformatf(
           "gap_age_top: flow %0d->%0d delivered packets %p, sent %p",
           i,
           e,
           gap_top_out_id[i],
           ids[i]
           ));
      break;
    end
  first = gap_top_out_cycle[i][0];
  latest = earliest + 8 * N + GAP_TOP_HANDLE + GAP_TOP_PIPE +
      gap_top_beats_between(i, earliest, first);
  $display(
      "gap_age_top: flow %0d->%0d timer from cycle %0d, first held packet out at %0d, %0d cycles after GAP_AGE slots, window to %0d",
      i, e, start, first, first - earliest, latest);
  if (first < earliest || first > latest) begin
    late = first > latest;
    fail($sformatf(
         "gap_age_top: flow %0d->%0d released its held cells at cycle %0d, outside %0d to %0d",
         i,
         e,
         first,
         earliest,
         latest
         ));
  end
endtask

task automatic test_gap_age_top();
  int     e = GAP_TOP_DEST;
  int     age = 65535;
  int     flows = 0;
  int     missed = 0;
  int     ids              [16][$];
  longint last_start = 0;
  longint deadline;
  longint gaps;
  longint discarded;
  longint failed;
  longint late_count;
  bit     late;

  if ($value$plusargs("gap_age=%d", age));
  if (max_cycles < 5 * longint'(age) + 100000) max_cycles = 5 * longint'(age) + 100000;
  reg_write(`ATQ_REG_PMON_THRESH, 32'd255);
  reg_write(`ATQ_REG_GAP_AGE, 32'(age));
  for (int i = 0; i < N; i++) begin
    gap_top_fail_cycle[i] = -1;
    gap_top_fail_seq[i]   = -1;
    gap_top_start[i]      = -1;
    gap_top_lowest[i]     = 65536;
    gap_top_arrived[i]    = 0;
    gap_top_out_cycle[i].delete();
    gap_top_out_id[i].delete();
    if (i != e) ref_rsq_track(i, e, 1);
  end
  gap_top_beat_cycle.delete();
  gap_top_beat_src.delete();
  gap_top_busy = 1'b0;
  rsq_trace    = $test$plusargs("rsq_trace");
  rsq_inj_left = 0;
  outlet_log.delete();
  outlet_log_on = 1'b1;
  gap_top_on    = 1'b1;
  fork
    gap_top_follow(e);
  join_none

  for (int i = 0; i < N; i++) begin
    if (i == e || total_errors() > 0) continue;
    gap_top_flow(i, e, ids);
    flows++;
  end
  if (total_errors() > 0) return;

  // Every timer has started once the held cells are in
  begin
    longint start = cycle;
    int     waiting;
    do begin
      cycles(10);
      waiting = 0;
      for (int i = 0; i < N; i++) if (i != e) waiting += gap_top_arrived[i] < GAP_TOP_HELD;
    end while (waiting > 0 && cycle - start < 5000);
  end
  for (int i = 0; i < N; i++)
    if (i != e && gap_top_start[i] > last_start) last_start = gap_top_start[i];

  // The gap age, the scan and a margin after the last timer start
  deadline = last_start + `ATQ_SLOT_CYCLES * age + 8 * N + GAP_TOP_MARGIN;
  while (cycle < deadline && ref_pending_all() > 0) cycles(100);
  cycles(GAP_TOP_MARGIN);
  for (int i = 0; i < N; i++) begin
    if (i == e) continue;
    gap_top_check(i, e, age, ids, late);
    missed += late;
  end

  read_count(e, `ATQ_EV_RSQ_GAP, gaps);
  read_count(e, `ATQ_EV_RASM_DISC, discarded);
  read_count(e, `ATQ_EV_RSQ_FAILED, failed);
  read_count(e, `ATQ_EV_RSQ_LATE, late_count);
  $display(
      "gap_age_top: GAP_AGE %0d, %0d flows, %0d without a gap in time, egress %0d RSQ_FAILED %0d, RSQ_GAP %0d, RASM_DISC %0d, RSQ_LATE %0d at cycle %0d",
      age, flows, missed, e, failed, gaps, discarded, late_count, cycle);
  if (failed != flows || gaps != flows || discarded != 0 || late_count != 0)
    fail($sformatf(
         "gap_age_top: egress %0d RSQ_FAILED %0d, RSQ_GAP %0d, RASM_DISC %0d and RSQ_LATE %0d, expected %0d, %0d, 0 and 0",
         e,
         failed,
         gaps,
         discarded,
         late_count,
         flows,
         flows
         ));

  // Held cells of a flow that missed its gap stay in e, so the run ends
  if (missed > 0 || total_errors() > 0) return;
  drain(20000);
  gap_top_on    = 1'b0;
  outlet_log_on = 1'b0;
  cycles(2);
  if (ref_rsq_unsure() != 0)
    fail($sformatf("resequencing model undecided %0d times", ref_rsq_unsure()));
  if (ref_rsq_gaps(e) != flows || ref_rsq_gap_releases(e) != flows)
    fail($sformatf(
         "gap_age_top: the model declared %0d timed gaps and %0d releases with a gap for %0d flows",
         ref_rsq_gaps(
             e
         ),
         ref_rsq_gap_releases(
             e
         ),
         flows
         ));
  rsq_expect_counters(e);
  ref_counter_allow(e, `ATQ_EV_RSQ_GAP, ref_rsq_gap_releases(e), ref_rsq_gap_releases(e));
  ref_counter_allow(e, `ATQ_EV_RASM_DISC, ref_rsq_discarded(e), ref_rsq_discarded(e));
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P0, flows, flows);
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P1, 0, 0);
  check_counters();
  rsq_report("gap_age_top", e);

  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  reg_write(`ATQ_REG_PMON_THRESH, 32'd4);
endtask
