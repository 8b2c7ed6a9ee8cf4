// ============================================================================
// atq_loss_tests.svh : rounds of injected losses on one ingress
// ============================================================================

// --------------------------------------------------------------------------
// loss_rounds: class flows that keep their lost counts across rounds
// --------------------------------------------------------------------------
// Ingress a sends rounds of 20 packets of classes 1 to 3 to egress e, with
// an OTHER quota of SEQ_WINDOW for (a, e), and in each round INJ_CTRL
// corrupts the next 1 to 4 cells of a on one plane. The first three rounds
// send one class each and lose the first cell of their first packet, so
// each class flow fills its window behind it and moves it, which leaves its
// lost count above zero for the rest of the test. Later rounds favour one
// class or mix the three and lose cells at a random point, and every
// fourth one loses the last cell of its first packet. Held cells of one
// class then take the shared OTHER credits while a packet of another class
// waits for them between two of its cells, and such a packet must not be
// discarded by a gap sent alone, because its next cell was not lost.
//
// The corrupted cells are known exactly. The scheduler is stopped before
// INJ_CTRL is written, and the write waits until every cell granted before
// the stop has crossed its plane, so the corrupted cells are the next ones
// of a on that plane at the outlet. The model follows every outlet cell of
// the three flows. Each packet with no corrupted cell must arrive, RSQ_GAP
// must equal the releases that follow a skipped number, and every gap that
// reaches reassembly alone must find the expected cell of its flow lost.
localparam int LOSS_SOURCE = 2;
localparam int LOSS_DEST = 5;
localparam int LOSS_GAP_AGE = 300;
localparam int LOSS_PACKETS = 20;
localparam int LOSS_ROUNDS_MIN = 12;
localparam int LOSS_ROUNDS_MAX = 15;

// A cell reaches the resequencer at most this many cycles after its header
// leaves the plane, so a gap sent alone is measured against the outlet
// cells older than that.
localparam int LOSS_HANDLE_CYCLES = 20;

typedef struct {
  int id;
  int cls;
  int first;
  int cells;
  int len;
  int round;
} loss_pkt_t;

bit        loss_follow_on;
bit        loss_probe_on;
loss_pkt_t loss_pkts       [$];
int        loss_next_seq   [4];

// Outlet arrivals of the three flows, keyed by class * 65536 + sequence
// number: the cycle of each good arrival, the corrupted cells, and the
// numbers that the resequencer releases sooner or later
longint    loss_good_at    [int];
bit        loss_bad        [int];
bit        loss_released   [int];
int        loss_marked     [2];

// Gaps sent alone at egress e, from the release stream into reassembly
longint    loss_alone_cycle[$];
int        loss_alone_src  [$];
int        loss_alone_cls  [$];

// Packets that left egress e, by the identifier in their first four bytes
bit        loss_out_id     [int];
bit        loss_out_busy;

function automatic int loss_key(int cls, int seq_number);
  return cls * 65536 + seq_number;
endfunction

always @(posedge clk) begin
  if (loss_probe_on && m_axis_tvalid[LOSS_DEST] === 1'b1 && m_axis_tready[LOSS_DEST] === 1'b1) begin
    if (!loss_out_busy) loss_out_id[int'(m_axis_tdata[LOSS_DEST*BEATS+:32])] = 1'b1;
    loss_out_busy = m_axis_tlast[LOSS_DEST] !== 1'b1;
  end
  if (loss_probe_on && u_dut.g_egress[LOSS_DEST].gap_valid === 1'b1 &&
      u_dut.g_egress[LOSS_DEST].rel_valid !== 1'b1) begin
    loss_alone_cycle.push_back(cycle);
    loss_alone_src.push_back(int'(u_dut.g_egress[LOSS_DEST].gap_src));
    loss_alone_cls.push_back(int'(u_dut.g_egress[LOSS_DEST].gap_class));
    if (rsq_trace)
      $display(
          "cycle %0d gap sent alone on flow %0d class %0d",
          cycle,
          u_dut.g_egress[LOSS_DEST].gap_src,
          u_dut.g_egress[LOSS_DEST].gap_class
      );
  end
end

// Every outlet cell goes to the model, plane 0 first within a cycle. The
// next rsq_inj_left cells of rsq_inj_src on plane rsq_inj_plane are the
// corrupted ones.
task automatic loss_follow(int a, int e);
  outlet_event_t outlet;
  int            src_port;
  int            cls;
  int            outcome;
  int            key;
  bit            good;
  while (loss_follow_on) begin
    @(posedge clk);
    ref_rsq_tick(cycle - 2);
    while (outlet_log.size() > 0) begin
      outlet   = outlet_log.pop_front();
      src_port = int'(outlet.sb[`ATQ_SB_SRC]);
      cls      = int'(outlet.sb[`ATQ_SB_CLASS]);
      good     = 1'b1;
      if (rsq_inj_left > 0 && src_port == rsq_inj_src && outlet.plane == rsq_inj_plane) begin
        good = 1'b0;
        rsq_inj_left--;
        loss_marked[outlet.plane]++;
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
      if (outcome == REF_RSQ_UNTRACKED || src_port != a || outlet.egress != e) continue;
      if (rsq_trace)
        $display(
            "cycle %0d plane %0d flow %0d->%0d class %0d cell %0d: outcome %0d",
            outlet.cycle,
            outlet.plane,
            src_port,
            outlet.egress,
            cls,
            outlet.seq,
            outcome
        );
      key = loss_key(cls, outlet.seq);
      if (!good) loss_bad[key] = 1'b1;
      else if (!loss_good_at.exists(key)) loss_good_at[key] = outlet.cycle;
      if (outcome == REF_RSQ_RELEASED || outcome == REF_RSQ_HELD || outcome == REF_RSQ_FORCED ||
          outcome == REF_RSQ_PARKED)
        loss_released[key] = 1'b1;
    end
  end
endtask

// Packets of the tracked flows take sequence numbers in push order,
// because every one of them is admitted
task automatic loss_send(int a, int e, int cls, int len, int round);
  atq_axis_pkt pkt = make_pkt(a, e, cls, len, $urandom_range(8));
  loss_pkt_t   entry;
  entry.id    = pkt.id;
  entry.cls   = cls;
  entry.first = loss_next_seq[cls];
  entry.cells = (len + 63) / 64;
  entry.len   = len;
  entry.round = round;
  loss_next_seq[cls] += entry.cells;
  loss_pkts.push_back(entry);
  src[a].push(pkt);
endtask

function automatic bit loss_pkt_hit(loss_pkt_t entry);
  for (int k = 0; k < entry.cells; k++)
  if (loss_bad.exists(loss_key(entry.cls, entry.first + k))) return 1'b1;
  return 1'b0;
endfunction

// Longest wait at the outlet between two cells of one packet
function automatic longint loss_pkt_pause(loss_pkt_t entry, output int after);
  longint longest = 0;
  after = -1;
  for (int k = 1; k < entry.cells; k++) begin
    int here = loss_key(entry.cls, entry.first + k);
    int prior = loss_key(entry.cls, entry.first + k - 1);
    if (!loss_good_at.exists(here) || !loss_good_at.exists(prior)) continue;
    if (loss_good_at[here] - loss_good_at[prior] > longest) begin
      longest = loss_good_at[here] - loss_good_at[prior];
      after   = entry.first + k - 1;
    end
  end
  return longest;
endfunction

// Expected number of a flow with no cell held: one above the highest
// number that left its plane good before a cycle
function automatic int loss_expected_at(int cls, longint when);
  for (int seq_number = loss_next_seq[cls] - 1; seq_number >= 0; seq_number--) begin
    int key = loss_key(cls, seq_number);
    if (loss_good_at.exists(key) && loss_good_at[key] < when) return seq_number + 1;
  end
  return 0;
endfunction

// Window moves, timed gaps, lost last cells and gaps sent alone have all
// been seen
function automatic bit loss_reached(int e, int lost_last);
  return ref_rsq_forced(e) > 0 && ref_rsq_gaps(e) > 0 && lost_last > 0 && ref_rsq_alone(e) > 0;
endfunction

// Stop the scheduler, let every granted cell of a cross its plane, and
// corrupt the next cells of a on one plane
task automatic loss_inject(int a, int cells, int plane, ref int skipped);
  logic [31:0] data;
  reg_write(`ATQ_REG_CTRL, 32'h0);
  cycles(`ATQ_SLOT_CYCLES * (N + 3 + STAGES + 8));
  reg_read(`ATQ_REG_INJ_CTRL, data);
  if (data[0] !== (rsq_inj_left > 0) || int'(data[31:16]) != rsq_inj_left)
    fail($sformatf(
         "loss_rounds: INJ_CTRL %h with %0d corrupted cells still expected", data, rsq_inj_left));
  if (rsq_inj_left > 0) begin
    skipped++;
  end else begin
    rsq_inj_src   = a;
    rsq_inj_plane = plane;
    rsq_inj_left  = cells;
    reg_write(`ATQ_REG_INJ_BIT, 32'($urandom_range(511)));
    reg_write(`ATQ_REG_INJ_CTRL, (32'(cells) << 16) | 32'(a << 4) | 32'(plane << 1) | 32'h1);
  end
  reg_write(`ATQ_REG_CTRL, 32'h1);
endtask

// Every packet of the round resolved, delivered or lost
task automatic loss_settle(int a, int e, int round);
  longint start = cycle;
  longint limit = 4 * `ATQ_SLOT_CYCLES * LOSS_GAP_AGE + 10000;
  int     left;
  wait_sources_idle_port(a, limit);
  do begin
    cycles(10);
    left = 0;
    for (int c = 1; c < 4; c++) left += ref_flow_pending(a, e, c);
  end while (left > 0 && cycle - start < limit);
  if (left > 0) begin
    report_pending();
    fail(
        $sformatf(
        "loss_rounds: round %0d left %0d packets pending for %0d cycles", round, left, cycle - start
        ));
  end
  cycles(50);
endtask

// Packets of a round with no corrupted cell must have arrived. The first
// few that did not are reported with the gaps sent alone on their flow.
task automatic loss_check_round(int round, ref int good, ref int lost, ref int lost_last,
                                ref longint pause_peak, ref int pauses_over);
  int missing = 0;
  foreach (loss_pkts[k]) begin
    loss_pkt_t entry = loss_pkts[k];
    int        after;
    longint    pause;
    longint    opened;
    string     alone;
    if (entry.round != round) continue;
    if (loss_bad.exists(loss_key(entry.cls, entry.first + entry.cells - 1))) lost_last++;
    if (loss_pkt_hit(entry)) begin
      lost++;
      continue;
    end
    good++;
    pause = loss_pkt_pause(entry, after);
    if (pause > pause_peak) pause_peak = pause;
    if (pause > `ATQ_SLOT_CYCLES * LOSS_GAP_AGE) begin
      pauses_over++;
      $display("loss_rounds: round %0d packet %0d of class %0d waited %0d cycles after cell %0d",
               round, entry.id, entry.cls, pause, after);
    end
    if (entry.len >= 4 ? loss_out_id.exists(entry.id) : !in_flight.exists(entry.id)) continue;
    missing++;
    if (missing > 3) continue;
    opened = loss_good_at.exists(loss_key(entry.cls, entry.first)) ?
        loss_good_at[loss_key(entry.cls, entry.first)] : cycle;
    alone = "";
    foreach (loss_alone_cycle[g])
    if (loss_alone_src[g] == LOSS_SOURCE && loss_alone_cls[g] == entry.cls &&
          loss_alone_cycle[g] >= opened)
      alone = {alone, $sformatf(" %0d", loss_alone_cycle[g])};
    fail($sformatf(
         "loss_rounds: round %0d packet %0d of class %0d, %0d bytes, cells %0d to %0d, none corrupted, not delivered; longest outlet pause %0d cycles after cell %0d, gaps sent alone on the flow since its first cell at cycles:%s",
         round,
         entry.id,
         entry.cls,
         entry.len,
         entry.first,
         entry.first + entry.cells - 1,
         pause,
         after,
         alone == "" ? " none" : alone
         ));
  end
  if (missing > 3)
    fail($sformatf(
         "loss_rounds: round %0d, %0d packets with no corrupted cell not delivered", round, missing
         ));
endtask

// A gap sent alone needs a lost expected cell
task automatic loss_check_alone(int a, ref int checked, ref int flagged);
  for (; checked < loss_alone_cycle.size(); checked++) begin
    longint when = loss_alone_cycle[checked];
    int     cls = loss_alone_cls[checked];
    int     expected;
    int     key;
    string  where;
    if (loss_alone_src[checked] != a || cls == 0) continue;
    expected = loss_expected_at(cls, when - LOSS_HANDLE_CYCLES);
    key      = loss_key(cls, expected);
    if (loss_bad.exists(key)) continue;
    where = loss_good_at.exists(key) ? $sformatf("it left its plane at cycle %0d",
                                                 loss_good_at[key]) : "it had not left its plane";
    flagged++;
    fail($sformatf(
         "loss_rounds: gap sent alone on flow %0d class %0d at cycle %0d while its expected cell %0d was not lost (%s)",
         a,
         cls,
         when,
         expected,
         where
         ));
  end
endtask

// Releases that follow a skipped number, each one a release with a gap
function automatic longint loss_gap_releases();
  longint count = 0;
  for (int c = 1; c < 4; c++)
  for (int s = 1; s < loss_next_seq[c]; s++)
  if (loss_released.exists(loss_key(c, s)) && !loss_released.exists(loss_key(c, s - 1))) count++;
  return count;
endfunction

task automatic test_loss_rounds();
  int     a = LOSS_SOURCE;
  int     e = LOSS_DEST;
  int     window = 1024 / N;
  int     rounds = 0;
  int     skipped = 0;
  int     alone_checked = 0;
  int     alone_errors = 0;
  bit     reached = 1'b0;
  int     lead_turn = $urandom_range(2);
  int     good = 0;
  int     lost = 0;
  int     lost_last = 0;
  int     pauses_over = 0;
  int     alone_flow = 0;
  longint pause_peak = 0;
  longint held_peak = 0;
  longint gaps;
  longint discarded;
  longint failed;
  longint errors0;
  longint errors1;
  longint moves;
  longint timed;
  longint alone_model;

  reg_write(`ATQ_REG_PMON_THRESH, 32'd255);
  reg_write(`ATQ_REG_GAP_AGE, 32'(LOSS_GAP_AGE));
  raise_quotas(16'(1 << a), e, window);
  set_voq_thresh(a, 1023);
  for (int c = 1; c < 4; c++) set_class_thresh(a, c, 1023);
  allow_fault_counters(e);
  for (int c = 1; c < 4; c++) ref_rsq_track(a, e, c);
  foreach (loss_next_seq[c]) loss_next_seq[c] = 0;
  loss_marked[0] = 0;
  loss_marked[1] = 0;
  rsq_trace      = $test$plusargs("rsq_trace");
  rsq_inj_left   = 0;
  outlet_log.delete();
  outlet_log_on  = 1'b1;
  loss_follow_on = 1'b1;
  loss_probe_on  = 1'b1;
  fork
    loss_follow(a, e);
  join_none

  // Rounds until the window has moved, a timed gap has been declared, a
  // last cell has been lost and a gap has been sent alone, within the round
  // limits. A gap sent alone that broke the rule leaves the rounds running,
  // so that the packet it may have discarded is seen.
  while ((rounds < LOSS_ROUNDS_MIN || (rounds < LOSS_ROUNDS_MAX && !reached)) &&
         total_errors() == alone_errors) begin
    int     cells = $urandom_range(4, 1);
    int     plane = $urandom_range(1);
    int     inject_after = $urandom_range(LOSS_PACKETS - 1);
    int     lead = $urandom_range(3, 1);
    int     lead_pct = ($urandom_range(2) == 0) ? 34 : $urandom_range(90, 60);
    bit     open_round = rounds < 3;
    bit     last_round = rounds % 4 == 3;
    longint base = src[a].pkts_sent;
    longint start = cycle;

    // The first three rounds each send one class and lose the first cell
    // of their first packet, which goes to plane 0 from an idle ingress.
    // The class then fills its window and moves it, so every class flow
    // keeps a lost count from then on.
    if (open_round) begin
      lead         = 1 + (rounds + lead_turn) % 3;
      lead_pct     = 100;
      plane        = 0;
      inject_after = 0;
      loss_inject(a, cells, plane, skipped);
    end

    // Every fourth round opens with a two-cell packet whose cells share a
    // send slot, so that plane 1 carries its last cell. No other packet of
    // the round has its class, so its flow holds nothing when its timer
    // expires, and the gap sent alone discards the open first cell.
    if (last_round) begin
      plane        = 1;
      inject_after = 0;
      loss_inject(a, cells, plane, skipped);
    end

    // Most packets full size, some short
    for (int k = 0; k < LOSS_PACKETS; k++) begin
      int cls = lead;
      int len = 1536;
      int draw = $urandom_range(99);
      if (k > 0 && $urandom_range(99) >= lead_pct) cls = $urandom_range(3, 1);
      if (k > 0 && last_round && cls == lead) cls = 1 + lead % 3;
      if (open_round) draw = 0;
      if (k == 0 && last_round) len = $urandom_range(128, 65);
      else if (draw >= 85) len = $urandom_range(192, 1);
      else if (draw >= 70) len = $urandom_range(1535, 193);
      loss_send(a, e, cls, len, rounds);
    end

    if (!open_round && !last_round) begin
      while (src[a].pkts_sent < base + inject_after && !src[a].idle()) begin
        cycles(1);
        if (ref_rsq_held(e) > held_peak) held_peak = ref_rsq_held(e);
      end
      loss_inject(a, cells, plane, skipped);
    end
    while (!src[a].idle()) begin
      cycles(5);
      if (ref_rsq_held(e) > held_peak) held_peak = ref_rsq_held(e);
    end
    loss_settle(a, e, rounds);
    loss_check_round(rounds, good, lost, lost_last, pause_peak, pauses_over);
    loss_check_alone(a, alone_checked, alone_errors);
    $display(
        "loss_rounds: round %0d, %0d cells on plane %0d after packet %0d, class %0d leads at %0d%%, %0d cycles, moves %0d, timed gaps %0d, gaps alone %0d (model %0d), lost count %0d, known-loss count %0d, lost last cells %0d",
        rounds, cells, plane, inject_after, lead, lead_pct, cycle - start, ref_rsq_forced(e),
        ref_rsq_gaps(e), loss_alone_cycle.size(), ref_rsq_alone(e), ref_rsq_lost_open(e),
        ref_rsq_known(e), lost_last);
    rounds++;
    reached = loss_reached(e, lost_last);
  end

  drain();
  loss_probe_on = 1'b0;
  cycles(2);
  loss_follow_on = 1'b0;
  outlet_log_on  = 1'b0;
  cycles(2);
  if (ref_rsq_unsure() != 0)
    fail($sformatf("resequencing model undecided %0d times", ref_rsq_unsure()));
  loss_check_alone(a, alone_checked, alone_errors);
  for (int k = 0; k < loss_alone_cycle.size(); k++) alone_flow += loss_alone_src[k] == a;

  // Counters of egress e
  read_count(e, `ATQ_EV_RSQ_GAP, gaps);
  read_count(e, `ATQ_EV_RASM_DISC, discarded);
  read_count(e, `ATQ_EV_RSQ_FAILED, failed);
  read_count(e, `ATQ_EV_OUT_ERR_P0, errors0);
  read_count(e, `ATQ_EV_OUT_ERR_P1, errors1);
  if (alone_flow != ref_rsq_alone(e))
    fail($sformatf(
         "loss_rounds: %0d gaps sent alone into reassembly, the model gives %0d",
         alone_flow,
         ref_rsq_alone(
             e
         )
         ));
  if (gaps != loss_gap_releases())
    fail($sformatf(
         "loss_rounds: RSQ_GAP %0d, but %0d releases follow a skipped number",
         gaps,
         loss_gap_releases()
         ));
  if (errors0 != loss_marked[0] || errors1 != loss_marked[1] ||
      failed != loss_marked[0] + loss_marked[1])
    fail($sformatf(
         "loss_rounds: OUT_ERR_P0 %0d, OUT_ERR_P1 %0d and RSQ_FAILED %0d after %0d and %0d corrupted cells",
         errors0,
         errors1,
         failed,
         loss_marked[0],
         loss_marked[1]
         ));
  rsq_expect_counters(e);
  ref_counter_allow(e, `ATQ_EV_RSQ_GAP, gaps, gaps);
  ref_counter_allow(e, `ATQ_EV_RASM_DISC, ref_rsq_discarded(e), ref_rsq_discarded(e));
  check_counters();

  moves       = ref_rsq_forced(e);
  timed       = ref_rsq_gaps(e);
  alone_model = ref_rsq_alone(e);
  $display(
      "loss_rounds: %0d rounds (%0d without a new injection), %0d cells corrupted (%0d on plane 0), %0d of them last cells, %0d packets hit, %0d good packets",
      rounds, skipped, loss_marked[0] + loss_marked[1], loss_marked[0], lost_last, lost, good);
  $display(
      "loss_rounds: window moves %0d, timed gaps %0d, gaps sent alone %0d (model %0d), RSQ_GAP %0d (model %0d), RASM_DISC %0d (model %0d)",
      moves, timed, alone_flow, alone_model, gaps, ref_rsq_gap_releases(e), discarded,
      ref_rsq_discarded(e));
  $display(
      "loss_rounds: lost count left %0d, known-loss count left %0d, held peak %0d cells, longest outlet pause inside a good packet %0d cycles, %0d good packets paused longer than GAP_AGE (%0d cycles)",
      ref_rsq_lost_open(e), ref_rsq_known(e), held_peak, pause_peak, pauses_over,
      `ATQ_SLOT_CYCLES * LOSS_GAP_AGE);
  if (!loss_reached(e, lost_last))
    fail($sformatf(
         "loss_rounds: %0d moves, %0d timed gaps, %0d lost last cells and %0d gaps sent alone in %0d rounds, the stimulus needs each",
         moves,
         timed,
         lost_last,
         alone_model,
         rounds
         ));

  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  reg_write(`ATQ_REG_PMON_THRESH, 32'd4);
  for (int c = 1; c < 4; c++) set_class_thresh(a, c, 256);
  set_voq_thresh(a, 64);
  restore_quotas(16'(1 << a), e);
endtask
