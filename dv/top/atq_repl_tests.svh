// ============================================================================
// atq_repl_tests.svh : replication, failover and flush test sequences
// ============================================================================

// --------------------------------------------------------------------------
// Common steps
// --------------------------------------------------------------------------
localparam int STAGES = $clog2(N);

task automatic read_count(int port, int index, output longint count);
  logic [63:0] value;
  read_counter(port, index, value);
  count = longint'(value);
endtask

task automatic counter_total(int index, output longint total);
  longint count;
  total = 0;
  for (int p = 0; p < N; p++) begin
    read_count(p, index, count);
    total += count;
  end
endtask

function automatic int quota_other_default();
  return (N == 16) ? 36 : 80;
endfunction

function automatic int quota_prot_default();
  return (N == 16) ? 28 : 48;
endfunction

task automatic set_quota(int ingress, int egress, int prot, int other);
  reg_write(port_reg(egress, `ATQ_P_QUOTA + 4 * ingress), (32'(other) << 16) | 32'(prot));
  ref_set_quota(ingress, egress, prot, other);
endtask

// The default quotas of one egress already sum to 1024, so a raised quota
// first takes room from the other ingresses, down to the smallest OTHER
// quota (24). restore_quotas puts every default back, raised ones first.
task automatic raise_quotas(logic [15:0] mask, int egress, int other);
  for (int i = 0; i < N; i++) if (!mask[i]) set_quota(i, egress, quota_prot_default(), 24);
  for (int i = 0; i < N; i++) if (mask[i]) set_quota(i, egress, quota_prot_default(), other);
endtask

task automatic restore_quotas(logic [15:0] mask, int egress);
  for (int i = 0; i < N; i++)
    if (mask[i]) set_quota(i, egress, quota_prot_default(), quota_other_default());
  for (int i = 0; i < N; i++)
    if (!mask[i]) set_quota(i, egress, quota_prot_default(), quota_other_default());
endtask

// Every protected cell sent as a pair leaves one copy at its egress, and
// its other copy is eliminated, dropped for lag or cancelled. The sum is
// exact when both planes stayed in service and no copy failed, and
// failed_copies is subtracted otherwise.
task automatic check_copies(string tag, bit exact, longint failed_copies = 0);
  longint elim;
  longint lag;
  longint cancel;
  longint twin_wait;
  longint paired = ref_prot_cells_out(-1);

  counter_total(`ATQ_EV_RSQ_ELIM, elim);
  counter_total(`ATQ_EV_LAG_DROP, lag);
  counter_total(`ATQ_EV_TWIN_CANCEL, cancel);
  counter_total(`ATQ_EV_TWIN_WAIT, twin_wait);
  $display(
      "%s: protected cells delivered %0d, RSQ_ELIM %0d, LAG_DROP %0d, TWIN_CANCEL %0d, TWIN_WAIT %0d",
      tag, paired, elim, lag, cancel, twin_wait);
  if (exact && elim + lag + cancel + failed_copies != paired)
    fail($sformatf(
         "%s: eliminated %0d + lag drops %0d + cancelled %0d + failed %0d != %0d paired cells",
         tag,
         elim,
         lag,
         cancel,
         failed_copies,
         paired
         ));
  if (!exact && elim + lag + cancel > paired)
    fail($sformatf(
         "%s: eliminated %0d + lag drops %0d + cancelled %0d > %0d protected cells",
         tag,
         elim,
         lag,
         cancel,
         paired
         ));
endtask

task automatic expect_no_fabric_loss(string tag);
  longint out_err;
  longint count;
  out_err = 0;
  for (int p = 0; p < N; p++) begin
    read_count(p, `ATQ_EV_OUT_ERR_P0, count);
    out_err += count;
    read_count(p, `ATQ_EV_OUT_ERR_P1, count);
    out_err += count;
  end
  if (out_err != 0)
    fail($sformatf("%s: %0d failed outlet checks in a fault-free run", tag, out_err));
endtask

function automatic longint current_slot();
  return (slot0_cycle < 0) ? 0 : (cycle - slot0_cycle) / `ATQ_SLOT_CYCLES;
endfunction

// Wait until the packets of one flow sent so far have all arrived
task automatic wait_flow_empty(int ingress, int egress, int cls, longint limit, string what);
  longint start = cycle;
  while (ref_flow_pending(ingress, egress, cls) > 0 && cycle - start < limit) cycles(1);
  if (ref_flow_pending(ingress, egress, cls) > 0)
    fail($sformatf(
         "%s: flow %0d->%0d class %0d still owes %0d packets",
         what,
         ingress,
         egress,
         cls,
         ref_flow_pending(
             ingress, egress, cls
         )
         ));
endtask

task automatic arm_flip(int src_port, int dest, bit paired, logic [21:0] sb_mask,
                        logic [127:0] data_mask, int seq_number = -1);
  flip_src       = src_port;
  flip_dest      = dest;
  flip_paired    = paired;
  flip_seq       = seq_number;
  flip_sb_mask   = sb_mask;
  flip_data_mask = data_mask;
  flip_armed     = 1'b1;
endtask

task automatic wait_flip(int count, longint limit, string what);
  longint start = cycle;
  while (flip_done < count && cycle - start < limit) cycles(1);
  if (flip_done < count) fail($sformatf("%s: no matching cell crossed a last-stage link", what));
endtask

// The credit counter of (ingress, egress) for classes 1 to 3 holds its
// whole quota when a burst of exactly that many cells, sent to a held
// egress, leaves nothing queued at the ingress. A probe packet of two
// cells against a VOQ threshold of two is admitted only then. The probe
// outcome is read from the drop counter, because the model cannot know
// the credits. The egress must be held and idle, and the ingresses of the
// mask must have nothing else queued. The burst and the probe are of class
// cls, which must be 1 to 3.
task automatic quota_probe(logic [15:0] mask, int egress, int quota, bit expect_full, string what,
                           int cls = 1);
  longint drops_before[16];
  longint drops_after;

  for (int i = 0; i < N; i++) begin
    int cells = quota;
    if (!mask[i]) continue;
    while (cells > 0) begin
      int take = (cells > 24) ? 24 : cells;
      send(i, egress, cls, take * 64, 0);
      cells -= take;
    end
  end
  wait_sources_idle(20000);
  cycles(3000);
  for (int i = 0; i < N; i++) begin
    if (!mask[i]) continue;
    read_count(i, `ATQ_EV_DROP_BASE + `ATQ_DROP_VOQ, drops_before[i]);
    set_voq_thresh(i, 2);
    send(i, egress, cls, 128, 0);
  end
  wait_sources_idle(2000);
  cycles(20);
  for (int i = 0; i < N; i++) begin
    if (!mask[i]) continue;
    read_count(i, `ATQ_EV_DROP_BASE + `ATQ_DROP_VOQ, drops_after);
    set_voq_thresh(i, 256);
    if (expect_full && drops_after != drops_before[i])
      fail($sformatf(
           "%s: ingress %0d holds fewer than %0d credits for egress %0d", what, i, quota, egress));
    if (!expect_full && drops_after == drops_before[i])
      fail($sformatf(
           "%s: ingress %0d still holds all %0d credits for egress %0d", what, i, quota, egress));
  end
endtask

// --------------------------------------------------------------------------
// repl: uniform traffic with protected cells on both planes
// --------------------------------------------------------------------------
task automatic test_repl();
  longint span = duration_or(4000);
  int     prot = 20 + $urandom_range(30);
  longint lag;
  longint elim;

  $display("repl: %0d percent protected", prot);
  random_backpressure(80, 100);
  traffic(all_ports(), span, 0.6, 3, prot);
  drain();
  check_counters();
  expect_no_fabric_loss("repl");
  check_copies("repl", 1'b1);
  counter_total(`ATQ_EV_LAG_DROP, lag);
  counter_total(`ATQ_EV_RSQ_ELIM, elim);
  if (ref_prot_cells_out(-1) == 0) fail("repl: no protected cell delivered");
  else if (elim + lag == 0) fail("repl: no second copy reached the egress or was dropped for lag");
endtask

// --------------------------------------------------------------------------
// twins_same_cycle: both copies of a pair at their outlets in one slot
// --------------------------------------------------------------------------
// Short protected packets among long singles meet different queueing on
// the two planes, so the copy sent first is often delayed by just the
// spacing of the two send slots. The outlet probe counts the slots in
// which both outlets of one egress carry copies of the same pair.
task automatic test_twins_same_cycle();
  longint span = duration_or(3000);
  longint elim;

  for (int i = 0; i < N; i++) begin
    longint planned = 0;
    while (planned < span) begin
      int dest = $urandom_range(N - 1);
      if ($urandom_range(99) < 40) begin
        send(i, dest, 0, 64, $urandom_range(6));
        planned += 4 + 3;
      end else begin
        int len = $urandom_range(1536, 512);
        int gap = $urandom_range(60);
        send(i, dest, 1 + $urandom_range(2), len, gap);
        planned += (len + 15) / 16 + gap;
      end
    end
  end
  drain();
  check_counters();
  expect_no_fabric_loss("twins_same_cycle");
  check_copies("twins_same_cycle", 1'b1);
  $display("twins_same_cycle: %0d pairs reached both outlets in one slot", twin_same_slot);
  if (twin_same_slot == 0) fail("twins_same_cycle: no pair reached both outlets in one slot");
  for (int e = 0; e < N; e++) begin
    read_count(e, `ATQ_EV_RSQ_ELIM, elim);
    if (elim < twin_same_slot_egress[e])
      fail($sformatf(
           "egress %0d: %0d same-slot pairs but RSQ_ELIM %0d", e, twin_same_slot_egress[e], elim));
  end
endtask

// --------------------------------------------------------------------------
// lag_drop: lagging copies dropped while the leader waits at the egress
// --------------------------------------------------------------------------
task automatic test_lag_drop();
  longint span = duration_or(4000);
  int     held = 1;
  longint lag;

  reg_write(`ATQ_REG_LAG, 32'd1);
  traffic(all_ports(), span, 0.7, 3, 40);
  cycles(span / 4);
  sink[held].hold = 1'b1;
  cycles(span / 3);
  sink[held].hold = 1'b0;
  drain();
  check_counters();
  expect_no_fabric_loss("lag_drop");
  check_copies("lag_drop", 1'b1);
  counter_total(`ATQ_EV_LAG_DROP, lag);
  if (lag == 0) fail("lag_drop: no copy dropped for lag with LAG 1");
  reg_write(`ATQ_REG_LAG, 32'd2);
endtask

// --------------------------------------------------------------------------
// twin_exhaust: more pairs in flight than one ingress has twin records
// --------------------------------------------------------------------------
// A record is held from the send of a pair's first copy until both copies
// are accounted for, and a replica waits for a table with room for its
// egress. The sinks of the hot egresses are held while every other
// ingress floods them with singles, with the largest OTHER quota that the
// sum rule allows and a high weight, so that their table entries and both
// outlets stay full. The replicas of ingress 0, whose weight is 1, then
// wait for table room, and its copies lose to singles in every element
// until their counters reach AGING (255). LAG 7 is beyond the largest
// distance of two copies (P + 1), so that no copy is dropped for lag.
//
// Note that one ingress sends at most one paired copy per slot, and a pair
// needs two sends unless its second copy is cancelled, which happens only
// after the first copy has passed its outlet. Sixteen busy records
// therefore need pairs that stay about 32 slots between the first send
// and the last outlet check. The tables grant at most two cells per egress
// per slot, which both outlets of the egress carry, so the planes congest
// only while the held sinks let the quotas run down. The plusargs
// te_first, te_hot, te_weight, te_delay, te_pkts, te_other and te_tau
// change the hot egresses, the weight, the load and the ring step, for
// runs outside CI.
task automatic test_twin_exhaust();
  int            first = 4;
  int            hot_count = 4;
  int            weight = 15;
  int            delay = 300;
  int            pkts = 4;
  int            tau = 2;
  int            prot0 = quota_prot_default();
  int            other;
  int            fill;
  logic   [31:0] weights_lo;
  logic   [31:0] weights_hi;
  longint        hold_cycles = duration_or(6000);
  longint        twin_wait;

  void'($value$plusargs("te_first=%d", first));
  void'($value$plusargs("te_hot=%d", hot_count));
  void'($value$plusargs("te_weight=%d", weight));
  void'($value$plusargs("te_delay=%d", delay));
  void'($value$plusargs("te_pkts=%d", pkts));
  void'($value$plusargs("te_tau=%d", tau));
  other = (1024 - prot0 - 24) / (N - 1) - 25;
  if (other > 1024 / N) other = 1024 / N;
  void'($value$plusargs("te_other=%d", other));
  fill = (other + 23) / 24 + 1;

  if (tau != 2) begin
    reg_write(`ATQ_REG_CTRL, 32'h0);
    wait_sched_idle();
    reg_write(`ATQ_REG_TAU, 32'(tau));
    reg_write(`ATQ_REG_CTRL, 32'h1);
  end
  reg_write(`ATQ_REG_AGING, 32'd255);
  reg_write(`ATQ_REG_LAG, 32'd7);
  weights_lo = 32'h0;
  weights_hi = 32'h0;
  for (int i = 0; i < 8; i++) weights_lo |= 32'(i == 0 ? 1 : weight) << (4 * i);
  for (int i = 8; i < 16; i++) weights_hi |= 32'(weight) << (4 * (i - 8));
  for (int e = first; e < first + hot_count; e++) begin
    for (int i = 1; i < N; i++) set_quota(i, e, 25, quota_other_default());
    set_quota(0, e, prot0, 24);
    for (int i = 1; i < N; i++) set_quota(i, e, 25, other);
    reg_write(port_reg(e, `ATQ_P_IN_WEIGHT_LO), weights_lo);
    if (N == 16) reg_write(port_reg(e, `ATQ_P_IN_WEIGHT_HI), weights_hi);
    sink[e].hold = 1'b1;
  end
  $display(
      "twin_exhaust: egresses %0d to %0d, OTHER quota %0d, weight %0d, %0d packets each, tau %0d",
      first, first + hot_count - 1, other, weight, pkts, tau);

  // Singles beyond every other quota of the hot egresses
  pair_track = 1'b1;
  for (int i = 1; i < N; i++)
    for (int k = 0; k < fill; k++)
      for (int e = first; e < first + hot_count; e++) send(i, e, 1 + (i + k + e) % 3, 1536, 0);

  // Pairs from ingress 0 once the planes are loaded
  cycles(delay);
  for (int k = 0; k < pkts; k++)
    for (int e = first; e < first + hot_count; e++) send(0, e, 0, 1536, 0);

  cycles(hold_cycles);
  read_count(0, `ATQ_EV_TWIN_WAIT, twin_wait);
  $display("twin_exhaust: TWIN_WAIT %0d, at most %0d pairs of ingress 0 in the planes at once",
           twin_wait, pairs_in_plane_peak[0]);
  for (int e = first; e < first + hot_count; e++) sink[e].hold = 1'b0;

  drain();
  check_counters();
  expect_no_fabric_loss("twin_exhaust");
  check_copies("twin_exhaust", 1'b1);
  read_count(0, `ATQ_EV_TWIN_WAIT, twin_wait);
  if (twin_wait == 0) fail("twin_exhaust: no send waited for a twin record");
  pair_track = 1'b0;
  reg_write(`ATQ_REG_AGING, 32'd16);
  reg_write(`ATQ_REG_LAG, 32'd2);
  if (tau != 2) begin
    reg_write(`ATQ_REG_CTRL, 32'h0);
    wait_sched_idle();
    reg_write(`ATQ_REG_TAU, 32'd2);
    reg_write(`ATQ_REG_CTRL, 32'h1);
  end
endtask

// --------------------------------------------------------------------------
// twin_unid: every twin record held, then a send waits for one
// --------------------------------------------------------------------------
// One copy of each of 16 one-cell pairs from ingress a gets two sideband
// bits and one payload bit flipped on a last-stage link, so its outlet
// check finds no identity and the copy is never accounted for. Its twin
// delivers the cell, and the record stays busy until the record timer
// frees it, 8,192 to 16,384 slots later. The next pair of a must then
// wait for a record, exactly once, and still be delivered. PMON_THRESH is
// raised so that the 16 failures quarantine no plane. AGING 4 gives the
// timer its shortest period on both builds, and it applies at once because
// no record is held when the test starts.
localparam int RECORD_TICK = 8192;

task automatic test_twin_unid();
  int            a = 1;
  int            hot          [2] = '{2, 3};
  int            records = 16;
  logic   [31:0] data;
  longint        twin_wait;
  longint        out_err;
  longint        count;
  longint        start;
  longint        first;

  reg_write(`ATQ_REG_AGING, 32'd4);
  reg_write(`ATQ_REG_PMON_THRESH, 32'd255);
  for (int p = 0; p < N; p++) allow_fault_counters(p);
  foreach (hot[h]) begin
    ref_counter_allow(hot[h], `ATQ_EV_OUT_ERR_P0, 0, records);
    ref_counter_allow(hot[h], `ATQ_EV_OUT_ERR_P1, 0, records);
  end
  first = cycle;
  for (int k = 0; k < records; k++) begin
    int e = hot[k%2];
    arm_flip(a, e, 1'b1, 22'h000003, 128'h100);
    send(a, e, 0, 64, 0);
    wait_flip(k + 1, 20000, "twin_unid");
    wait_flow_empty(a, e, 0, 20000, "twin_unid");
    cycles(100);
  end
  read_count(a, `ATQ_EV_TWIN_WAIT, twin_wait);
  if (twin_wait != 0)
    fail($sformatf("twin_unid: TWIN_WAIT %0d before every record is held", twin_wait));

  // The next pair waits for the record timer
  start = cycle;
  send(a, hot[0], 0, 64, 0);
  wait_sources_idle(20000);
  wait_flow_empty(a, hot[0], 0, 20 * RECORD_TICK, "twin_unid");
  $display("twin_unid: pair after %0d held records delivered in %0d cycles, %0d after the first",
           records, cycle - start, cycle - first);
  if (cycle - first < 5 * RECORD_TICK)
    fail($sformatf("twin_unid: pair delivered %0d cycles after the first held record", cycle - first
         ));

  drain();
  check_counters();

  read_count(a, `ATQ_EV_TWIN_WAIT, twin_wait);
  if (twin_wait != 1) fail($sformatf("twin_unid: TWIN_WAIT %0d, expected 1", twin_wait));
  out_err = 0;
  foreach (hot[h]) begin
    read_count(hot[h], `ATQ_EV_OUT_ERR_P0, count);
    out_err += count;
    read_count(hot[h], `ATQ_EV_OUT_ERR_P1, count);
    out_err += count;
  end
  if (out_err != records) fail($sformatf("twin_unid: OUT_ERR %0d, expected %0d", out_err, records));
  reg_read(`ATQ_REG_SB_UNC, data);
  if (data != 32'(records)) fail($sformatf("twin_unid: SB_UNC %0d, expected %0d", data, records));
  reg_read(`ATQ_REG_UNID_STAT, data);
  if (data != 32'((1 << hot[0]) | (1 << hot[1]))) fail($sformatf("twin_unid: UNID_STAT %h", data));
  expect_irq_bit(`ATQ_IRQ_UNID, 1'b1);
  reg_write(`ATQ_REG_UNID_STAT, 32'hFFFF);
  reg_write(`ATQ_REG_IRQ_STATUS, 32'hFFFFFFFF);
  reg_write(`ATQ_REG_PMON_THRESH, 32'd4);
endtask

// --------------------------------------------------------------------------
// pair_aging: a pair behind singles from two busy ingresses
// --------------------------------------------------------------------------
// Ingresses 1 and 2 are loaded with class-1 backlog for egress 0 while the
// scheduler is stopped, with a raised quota, so that once it starts they
// fill both outlets of egress 0. Ingress 3 then sends one-cell protected
// packets to egress 0, whose copies lose to the singles until their
// contention counters reach AGING. The stated bound, first beat in to
// first beat out, adds the reservation interval and pipeline delay
// (N + 3 slots), one allowance round of each busy ingress (8 slots each),
// AGING + 2 slots at each of the P stages, two slots at the outlet, the
// longest class-1 packet already on the wire (96 cycles) and the ingress
// store-and-forward (36 cycles).
task automatic test_pair_aging();
  int aging = 4;
  int e = 0;
  int quota = 1024 / N;
  int bound = 5 * ((N + 3) + 16 + STAGES * (aging + 2) + 2) + 96 + 36;
  int worst;

  reg_write(`ATQ_REG_AGING, 32'(aging));
  raise_quotas(16'h0006, e, quota);
  for (int i = 1; i <= 2; i++) begin
    set_voq_thresh(i, 2047);
    set_class_thresh(i, 1, 2047);
  end

  // Backlog while the scheduler is stopped
  reg_write(`ATQ_REG_CTRL, 32'h0);
  ref_set_sched_en(0);
  for (int i = 1; i <= 2; i++) for (int k = 0; k < 24; k++) send(i, e, 1, 1536, 0);
  wait_sources_idle(20000);
  cycles(50);
  reg_write(`ATQ_REG_CTRL, 32'h1);
  ref_set_sched_en(1);

  // Protected packets through the busy outlets
  measure_latency = 1'b1;
  for (int k = 0; k < 24; k++) send(3, e, 0, 64, 150);
  wait_sources_idle(50000);
  wait_flow_empty(3, e, 0, 20000, "pair_aging");
  measure_latency = 1'b0;
  drain();
  check_counters();
  expect_no_fabric_loss("pair_aging");
  check_copies("pair_aging", 1'b1);

  worst = 0;
  foreach (pkt_latency[k]) if (pkt_latency[k] > worst) worst = pkt_latency[k];
  $display("pair_aging: %0d protected packets, worst latency %0d cycles, bound %0d",
           pkt_latency.size(), worst, bound);
  if (pkt_latency.size() != 24) fail("pair_aging: not every protected packet was timed");
  if (worst > bound)
    fail($sformatf("pair_aging: protected latency %0d cycles above the bound %0d", worst, bound));

  reg_write(`ATQ_REG_AGING, 32'd16);
  restore_quotas(16'h0006, e);
endtask

// --------------------------------------------------------------------------
// sb_flip: sideband flips on a paired cell inside a plane
// --------------------------------------------------------------------------
// One and then two sideband bits of a copy are flipped on the input link
// of a last-stage element. The flipped bits are destination bits, so a
// double flip that were routed on the sideband would misdeliver.
task automatic test_sb_flip();
  int            a = 1;
  int            e = 2;
  logic   [31:0] data;
  longint        err0;
  longint        err1;
  longint        failed;
  longint        gaps;

  traffic(all_ports() & ~16'(1 << a), 3000, 0.3, 3, 20);
  for (int k = 0; k < 8; k++) send(a, e, 0, 1536, 20);

  arm_flip(a, e, 1'b1, 22'h000001, '0);
  wait_flip(1, 20000, "single flip");
  cycles(200);
  arm_flip(a, e, 1'b1, 22'h000003, '0);
  wait_flip(2, 20000, "double flip");

  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P0, 0, 1);
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P1, 0, 1);
  ref_counter_allow(e, `ATQ_EV_RSQ_FAILED, 1, 1);
  drain();
  check_counters();
  check_copies("sb_flip", 1'b1, 1);

  reg_read(`ATQ_REG_SB_COR, data);
  if (data != 32'd1) fail($sformatf("SB_COR %0d after one single flip", data));
  reg_read(`ATQ_REG_SB_UNC, data);
  if (data != 32'd1) fail($sformatf("SB_UNC %0d after one double flip", data));
  read_count(e, `ATQ_EV_OUT_ERR_P0, err0);
  read_count(e, `ATQ_EV_OUT_ERR_P1, err1);
  if (err0 + err1 != 1)
    fail($sformatf("OUT_ERR %0d + %0d at egress %0d, expected 1", err0, err1, e));
  read_count(e, `ATQ_EV_RSQ_GAP, gaps);
  if (gaps != 0) fail("a gap was declared although the twin delivered the cell");
  read_count(e, `ATQ_EV_RSQ_FAILED, failed);
  reg_read(`ATQ_REG_UNID_STAT, data);
  if (data != 32'h0) fail($sformatf("UNID_STAT %h after a failure with a good CRC", data));
endtask

// --------------------------------------------------------------------------
// failover: each plane quarantined by injected CRC errors, then re-admitted
// --------------------------------------------------------------------------
// INJ_CTRL corrupts 7 cells on the plane, so that at least PMON_THRESH (4)
// of them fall in one window. Corrupted unprotected cells are the only
// packets allowed to go missing. After each re-admission the test waits
// until protected cells granted as singles have left, because a single
// corrupted on the next plane would be a loss that the requirement does
// not cover.
//
// The failed outlet checks of one plane lie between PMON_THRESH and
// INJ_CELLS - 1 + N. The plane is quarantined, so at least PMON_THRESH of
// its cells failed. With ALL set every ingress sends its cell on the plane
// at phase 0 of the same slot, and COUNT drops by the number corrupted in
// that cycle, so it can pass zero. Before that last cycle at most
// INJ_CELLS - 1 were corrupted, and in it at most N, one per ingress. A
// copy dropped for lag never reaches the outlet, so the count can also be
// lower than the number corrupted.
localparam int INJ_CELLS = 7;
localparam int PLANE_FAIL_MIN = 4;
localparam int PLANE_FAIL_MAX = INJ_CELLS - 1 + N;

task automatic quarantine_plane(int plane, string tag);
  logic [31:0] data;
  bit          seen;
  int          other = 1 - plane;

  reg_write(`ATQ_REG_INJ_CTRL, (32'(INJ_CELLS) << 16) | 32'h100 | 32'(plane << 1) | 32'h1);
  poll_bits(`ATQ_REG_PLANE_STAT, 32'(1 << (8 + plane)), 32'(1 << (8 + plane)), 20000, $sformatf(
            "%s: plane %0d quarantined", tag, plane), seen);
  reg_write(`ATQ_REG_INJ_CTRL, 32'h0);
  reg_read(`ATQ_REG_PLANE_STAT, data);
  if (data[1:0] != 2'(1 << other))
    fail($sformatf("%s: PLANE_STAT %h with plane %0d quarantined", tag, data, plane));
  expect_irq_bit(`ATQ_IRQ_PLANE0_ERR + plane, 1'b1);
  poll_bits(`ATQ_REG_PLANE_STAT, 32'(1 << (4 + plane)), 32'(1 << (4 + plane)), 20000, $sformatf(
            "%s: plane %0d drained", tag, plane), seen);
  expect_irq_bit(`ATQ_IRQ_PLANE0_DRN + plane, 1'b1);
  cycles(200);
  reg_write(`ATQ_REG_PLANE_CTRL, 32'h3);
  cycles(12);
  reg_read(`ATQ_REG_PLANE_STAT, data);
  if (data[1:0] != 2'b11 || data[9:8] != 2'b00)
    fail($sformatf("%s: PLANE_STAT %h after re-admission of plane %0d", tag, data, plane));
  reg_write(`ATQ_REG_IRQ_STATUS, 32'hFFFFFFFF);
endtask

task automatic failover_run(longint span, string tag);
  longint lost_cells;
  longint plane_fails[2];
  longint count;

  ref_allow_class_loss(4'b1110, 2 * PLANE_FAIL_MAX);
  for (int p = 0; p < N; p++) begin
    allow_fault_counters(p);
    ref_counter_allow(p, `ATQ_EV_OUT_ERR_P0, 0, PLANE_FAIL_MAX);
    ref_counter_allow(p, `ATQ_EV_OUT_ERR_P1, 0, PLANE_FAIL_MAX);
  end
  traffic(all_ports(), span, 0.7, 1, 20);
  cycles(span / 4);
  quarantine_plane(0, tag);
  cycles(2000);
  quarantine_plane(1, tag);
  drain(span * 4 + 50000);
  check_counters();
  check_copies(tag, 1'b0);

  plane_fails = '{0, 0};
  for (int p = 0; p < N; p++) begin
    read_count(p, `ATQ_EV_OUT_ERR_P0, count);
    plane_fails[0] += count;
    read_count(p, `ATQ_EV_OUT_ERR_P1, count);
    plane_fails[1] += count;
  end
  lost_cells = plane_fails[0] + plane_fails[1];
  measure_line($sformatf("%s_offered_packets", tag), $sformatf("%0d", ref_offered_count()));
  measure_line($sformatf("%s_failed_outlet_checks", tag), $sformatf("%0d", lost_cells));
  measure_line($sformatf("%s_lost_unprotected_packets", tag), $sformatf("%0d", ref_lost_count()));
  measure_line($sformatf("%s_protected_cells_delivered", tag), $sformatf(
               "%0d", ref_prot_cells_out(-1)));
  for (int plane = 0; plane < 2; plane++) begin
    $display("%s: %0d failed outlet checks on plane %0d", tag, plane_fails[plane], plane);
    if (plane_fails[plane] < PLANE_FAIL_MIN || plane_fails[plane] > PLANE_FAIL_MAX)
      fail($sformatf(
           "%s: %0d failed outlet checks on plane %0d, expected %0d to %0d",
           tag,
           plane_fails[plane],
           plane,
           PLANE_FAIL_MIN,
           PLANE_FAIL_MAX
           ));
  end
  if (ref_lost_count() > lost_cells)
    fail(
        $sformatf(
        "%s: %0d packets lost with only %0d failed outlet checks", tag, ref_lost_count(), lost_cells
        ));
endtask

task automatic test_failover();
  failover_run(duration_or(6000), "failover");
endtask

task automatic test_m_failover();
  max_cycles = 2000000;
  failover_run(duration_or(40000), "m_failover");
endtask

// --------------------------------------------------------------------------
// dr14: the first copy fails on the plane that is then quarantined while
// the second copy waits to be sent
// --------------------------------------------------------------------------
// With PMON_THRESH 1 the failed first copy quarantines plane 0. The two
// grants of a pair fall in different tables, and with tau N-2 a pair
// granted while the ingress's reservation interval is 1 has its replica
// grant in the table with interval N-1, so the replica is sent N-1 slots
// after the original. The second copy is then sent after plane 0 left
// service, which is confirmed from the outlet times: the second copy
// arrives at least P + 3 slots after the first.
//
// With tau N-2 the interval of an ingress repeats every N/2 slots, and
// only a pair grant in the slot with interval 1 separates the copies. The
// trials therefore step the packet start through N/2 slots, one cycle at
// a time, because the delay from the start to the grant is not known.
localparam int DR14_OFFSETS = 5 * N / 2;

task automatic test_dr14();
  int          i = N - 1;
  int          e = 0;
  int          hits = 0;
  int          trials = 0;
  logic [31:0] data;
  bit          seen;

  reg_write(`ATQ_REG_CTRL, 32'h0);
  wait_sched_idle();
  reg_write(`ATQ_REG_TAU, 32'(N - 2));
  reg_write(`ATQ_REG_CTRL, 32'h1);
  reg_write(`ATQ_REG_PMON_THRESH, 32'd1);
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P0, 0, 64);
  ref_counter_allow(e, `ATQ_EV_RSQ_FAILED, 0, 64);
  ref_counter_allow(e, `ATQ_EV_RSQ_ELIM, 0, 64);

  for (int trial = 0; trial < DR14_OFFSETS + 4 && hits < 2; trial++) begin
    longint first = -1;
    longint second = -1;
    longint start;

    // Start so that the packet's last beat falls at a chosen offset
    // after a slot whose interval precedes 1 for this ingress
    while (((i + (N - 2) * current_slot()) % N) != 3 % N) cycles(1);
    cycles(trial % DR14_OFFSETS);
    outlet_log.delete();
    outlet_log_on = 1'b1;
    reg_write(`ATQ_REG_INJ_CTRL, (32'h1 << 16) | 32'(i << 4) | 32'h1);
    send(i, e, 0, 64, 0);

    // The flow is known to the model only once the source has sent the
    // packet. With 16 ports a grant can wait N - 1 + 3 slots for its send
    // slot, so a fixed wait after the push can end before the first copy
    // has even entered plane 0.
    wait_sources_idle_port(i, 5000);
    wait_flow_empty(i, e, 0, 5000, "dr14");
    cycles(100);
    outlet_log_on = 1'b0;
    trials++;

    foreach (outlet_log[k])
    if (int'(outlet_log[k].sb[`ATQ_SB_SRC]) == i && outlet_log[k].sb[`ATQ_SB_PAIRED]) begin
      if (outlet_log[k].plane == 0 && first < 0) first = outlet_log[k].cycle;
      if (outlet_log[k].plane == 1 && second < 0) second = outlet_log[k].cycle;
    end
    if (first >= 0 && second >= 0 && second - first >= 5 * (STAGES + 3)) hits++;
    $display("dr14 trial %0d: first copy at %0d on plane 0, second at %0d on plane 1", trial,
             first, second);

    // Plane 0 was quarantined by the failed first copy
    reg_read(`ATQ_REG_PLANE_STAT, data);
    if (data[8] !== 1'b1)
      fail($sformatf("dr14 trial %0d: PLANE_STAT %h, plane 0 not quarantined", trial, data));
    reg_write(`ATQ_REG_INJ_CTRL, 32'h0);
    poll_bits(`ATQ_REG_PLANE_STAT, 32'h10, 32'h10, 5000, "dr14 plane 0 drained", seen);
    reg_write(`ATQ_REG_PLANE_CTRL, 32'h3);
    cycles(12);
    reg_write(`ATQ_REG_IRQ_STATUS, 32'hFFFFFFFF);
  end

  $display("dr14: %0d of %0d trials sent the second copy after the quarantine", hits, trials);
  if (hits == 0) fail("dr14: no trial sent the second copy after plane 0 left service");
  drain();
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P0, trials, trials);
  ref_counter_allow(e, `ATQ_EV_RSQ_FAILED, trials, trials);
  ref_counter_allow(e, `ATQ_EV_RSQ_GAP, 0, 0);
  check_counters();
  reg_write(`ATQ_REG_PMON_THRESH, 32'd4);
  reg_write(`ATQ_REG_CTRL, 32'h0);
  wait_sched_idle();
  reg_write(`ATQ_REG_TAU, 32'd2);
  reg_write(`ATQ_REG_CTRL, 32'h1);
endtask

// --------------------------------------------------------------------------
// seq_wrap: a sole copy lost at sequence number 65,535
// --------------------------------------------------------------------------
// One flow sends 65,535 cells, so the next cell carries 65,535. It is
// corrupted on plane 0, which an idle switch chooses on a tie, and the gap
// that follows is declared across the wrap to 0.
//
// A packet dropped at admission takes no sequence numbers, so the source
// is paced by the packets the flow still owes and every admission must be
// certain. At most seven packets of 24 cells are then queued or in the
// switch, so VOQ_THRESH of the ingress is raised to 184 and the other
// classes are lowered to the 24 cells of one packet, which keeps the sum of
// the admission rule at 256. The flow's OTHER quota is raised to the
// largest allowed, 1024/N, so that credits do not hold it below line rate.
task automatic test_seq_wrap();
  int     a = 1;
  int     e = 2;
  int     cells = 0;
  int     packets = 0;
  longint gaps;

  max_cycles = 3000000;
  reg_write(`ATQ_REG_GAP_AGE, 32'd32);
  for (int c = 0; c < 4; c++) set_class_thresh(a, c, c == 1 ? 184 : 24);
  set_voq_thresh(a, 184);
  raise_quotas(16'(1 << a), e, 1024 / N);
  while (cells < 65535) begin
    int take = (65535 - cells > 24) ? 24 : 65535 - cells;
    while (src[a].backlog() > 1 || ref_flow_pending(a, e, 1) > 5) cycles(1);
    send(a, e, 1, take * 64, 0);
    cells += take;
    packets++;
  end
  drain(400000);
  if (ref_admitted_count() != packets || ref_uncertain_count() != 0)
    fail($sformatf(
         "%0d of %0d packets surely admitted, %0d uncertain: 65,535 not reached",
         ref_admitted_count(),
         packets,
         ref_uncertain_count()
         ));

  ref_allow_flow_loss(a, e, 1, 1);
  reg_write(`ATQ_REG_INJ_BIT, 32'd77);
  reg_write(`ATQ_REG_INJ_CTRL, (32'h1 << 16) | 32'(a << 4) | 32'h1);
  for (int k = 0; k < 30; k++) send(a, e, 1, 64, 40 + $urandom_range(20));
  drain();
  if (ref_lost_count() != 1)
    fail($sformatf("%0d packets lost after one corrupted cell, expected 1", ref_lost_count()));
  read_count(e, `ATQ_EV_RSQ_GAP, gaps);
  if (gaps != 1) fail($sformatf("%0d gaps declared across the wrap, expected 1", gaps));
  expect_irq_bit(`ATQ_IRQ_GAP, 1'b1);
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P0, 1, 1);
  ref_counter_allow(e, `ATQ_EV_RSQ_FAILED, 1, 1);
  ref_counter_allow(e, `ATQ_EV_RSQ_GAP, 1, 1);
  check_counters();
endtask

// --------------------------------------------------------------------------
// out_flush: an egress flushed with reservations outstanding
// --------------------------------------------------------------------------
// Egress e is loaded from every ingress and its sink is held, so that at
// the flush its credits are granted, its cells sit in send schedules, both
// planes and its buffer, and a packet is stalled on its wire. Packets to
// e whose tlast falls in the flush are uncertain, and so are the packets
// that were pending. Every other flow is predicted exactly throughout.
task automatic test_out_flush();
  longint        span = duration_or(4000);
  int            e = 3;
  logic   [31:0] data;
  bit            seen;
  longint        discarded;
  longint        count;

  traffic(all_ports(), span, 0.6, 3, 25);
  for (int i = 0; i < N; i++) for (int k = 0; k < 3; k++) send(i, e, k == 0 ? 0 : 2, 1536, 20);
  cycles(span / 4);
  sink[e].hold = 1'b1;
  cycles(400);

  out_flush_state[e] = REF_UNKNOWN;
  ref_flush_egress(e);
  allow_fault_counters(e);
  reg_write(`ATQ_REG_OUT_FLUSH, 32'(1 << e));
  cycles(100);
  sink[e].hold = 1'b0;
  poll_bits(`ATQ_REG_OUT_FLUSH, 32'(1 << e), 32'h0, 50000, "egress flush", seen);
  expect_irq_bit(`ATQ_IRQ_FLUSH_DONE, 1'b1);
  reg_write(`ATQ_REG_IRQ_STATUS, 32'(1 << `ATQ_IRQ_FLUSH_DONE));
  ref_allow_loss(-1, e, -1);
  out_flush_state[e] = REF_NO;

  // Traffic to e after the flush is predicted exactly
  for (int i = 0; i < N; i++) send(i, e, 1 + i % 3, $urandom_range(1536, 1), 10);
  drain();

  discarded = 0;
  for (int j = `ATQ_EV_ING_FLUSH; j <= `ATQ_EV_RASM_FLUSH; j++) begin
    counter_total(j, count);
    $display("out_flush: flush counter %0d totals %0d", j, count);
    discarded += count;
  end
  if (discarded == 0) fail("out_flush: the flush discarded no cell");

  // Every ingress holds its whole quota for e again
  sink[e].hold = 1'b1;
  quota_probe(all_ports(), e, quota_other_default(), 1'b1, "out_flush");
  sink[e].hold = 1'b0;
  drain();
  check_counters();
endtask

// --------------------------------------------------------------------------
// flush_unid: a cell failing with no identity, recovered by an egress flush
// --------------------------------------------------------------------------
// Two sideband bits and one payload bit of an unprotected cell are flipped
// on a last-stage link, so the outlet finds neither a good CRC nor a
// decodable sideband and its credit cannot be returned (DR-19).
task automatic test_flush_unid();
  int            a = 1;
  int            e = 2;
  logic   [31:0] data;
  bit            seen;
  longint        start_beats;
  longint        t0;
  real           rate;

  reg_write(`ATQ_REG_GAP_AGE, 32'd32);
  ref_allow_flow_loss(a, e, 1, 1);
  arm_flip(a, e, 1'b0, 22'h000003, 128'h100);
  for (int k = 0; k < 30; k++) send(a, e, 1, 64, 40 + $urandom_range(20));
  wait_flip(1, 20000, "flush_unid");
  drain();
  if (ref_lost_count() != 1)
    fail($sformatf("flush_unid: %0d packets lost, expected 1", ref_lost_count()));

  reg_read(`ATQ_REG_UNID_STAT, data);
  if (data != 32'(1 << e)) fail($sformatf("UNID_STAT %h, expected %h", data, 32'(1 << e)));
  expect_irq_bit(`ATQ_IRQ_UNID, 1'b1);
  for (int p = 0; p < N; p++) allow_fault_counters(p);
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P0, 0, 1);
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P1, 0, 1);
  reg_read(`ATQ_REG_SB_UNC, data);
  if (data != 32'd1) fail($sformatf("SB_UNC %0d after one double flip", data));

  // The lost credit shows as one cell left queued behind a quota burst
  sink[e].hold = 1'b1;
  quota_probe(16'(1 << a), e, quota_other_default(), 1'b0, "flush_unid before the flush");

  // Flush the egress, which restores every credit of e
  ref_flush_egress(e);
  reg_write(`ATQ_REG_OUT_FLUSH, 32'(1 << e));
  cycles(100);
  sink[e].hold = 1'b0;
  poll_bits(`ATQ_REG_OUT_FLUSH, 32'(1 << e), 32'h0, 50000, "egress flush", seen);
  reg_write(`ATQ_REG_UNID_STAT, 32'(1 << e));
  expect_reg(`ATQ_REG_UNID_STAT, 32'h0, "UNID_STAT after W1C");
  reg_write(`ATQ_REG_IRQ_STATUS, 32'hFFFFFFFF);
  drain();

  sink[e].hold = 1'b1;
  quota_probe(16'(1 << a), e, quota_other_default(), 1'b1, "flush_unid after the flush");
  sink[e].hold = 1'b0;
  drain();

  // Full rate to e from three ingresses
  for (int i = 3; i < 6; i++) for (int k = 0; k < 20; k++) send(i, e, 1, 1536, 96);
  cycles(1000);
  start_beats = sink[e].beats_taken;
  t0          = cycle;
  cycles(2500);
  rate = real'(sink[e].beats_taken - start_beats) / real'(cycle - t0);
  $display("flush_unid: egress %0d carries %.3f of line rate after the flush", e, rate);
  if (rate < 0.95) fail($sformatf("egress %0d at %.3f of line rate after the flush", e, rate));
  drain();
  check_counters();
endtask

// --------------------------------------------------------------------------
// in_flush_disable: ingress flush and ingress disable in mid-traffic
// --------------------------------------------------------------------------
// Ingress a queues packets for a held egress and is flushed while the
// other ingresses run. Its source is paused around the flush so that no
// packet of it ends during the flush, which makes the discarded cells
// exactly the cells of its queued packets that never arrive. Two packets
// per class stay within VOQ_THRESH, so every one is admitted. The held
// egress is released once the flush is written, because the packets behind
// a partly granted packet are discarded only after its last cell is granted,
// and that needs credits of the held egress. Ingress b is
// disabled and enabled again, with its packets uncertain for 200 cycles
// around each write.
task automatic test_in_flush_disable();
  longint span = duration_or(4000);
  int     a = 1;
  int     b = 2;
  int     held = N - 1;
  bit     seen;
  longint flushed;
  longint drops;

  traffic(all_ports() & ~16'(1 << a), span, 0.5, 3, 25);
  for (int k = 0; k < 6; k++) send(a, held, 1 + k % 3, 1536, 0);
  sink[held].hold = 1'b1;
  wait_sources_idle_port(a, 20000);
  cycles(600);

  // Ingress flush of a
  ref_flush_ingress(a);
  reg_write(`ATQ_REG_IN_FLUSH, 32'(1 << a));
  sink[held].hold = 1'b0;
  poll_bits(`ATQ_REG_IN_FLUSH, 32'(1 << a), 32'h0, 20000, "ingress flush", seen);
  expect_irq_bit(`ATQ_IRQ_FLUSH_DONE, 1'b1);
  reg_write(`ATQ_REG_IRQ_STATUS, 32'(1 << `ATQ_IRQ_FLUSH_DONE));
  traffic(16'(1 << a), span / 2, 0.5, 3, 25);

  // Ingress disable of b
  in_dis_state[b] = REF_UNKNOWN;
  reg_write(`ATQ_REG_IN_DISABLE, 32'(1 << b));
  cycles(200);
  in_dis_state[b] = REF_YES;
  cycles(span / 6);
  in_dis_state[b] = REF_UNKNOWN;
  reg_write(`ATQ_REG_IN_DISABLE, 32'h0);
  cycles(200);
  in_dis_state[b] = REF_NO;

  drain();
  check_counters();
  read_count(a, `ATQ_EV_ING_FLUSH, flushed);
  $display("in_flush_disable: FLUSH_ING %0d, cells of queued packets that never arrived %0d",
           flushed, ref_lossy_missing_cells(a));
  if (flushed != ref_lossy_missing_cells(a))
    fail($sformatf(
         "FLUSH_ING %0d but %0d cells of flushed packets went missing",
         flushed,
         ref_lossy_missing_cells(
             a
         )
         ));
  if (flushed == 0) fail("in_flush_disable: the ingress flush discarded nothing");
  read_count(a, `ATQ_EV_DROP_BASE + `ATQ_DROP_FLUSH, drops);
  if (drops != 0)
    fail($sformatf("%0d flush drops at ingress %0d with its source paused", drops, a));
  read_count(b, `ATQ_EV_DROP_BASE + `ATQ_DROP_IN_DIS, drops);
  if (drops == 0) fail($sformatf("no packet dropped at disabled ingress %0d", b));
endtask

task automatic wait_sources_idle_port(int port, longint limit);
  longint start = cycle;
  while (!src[port].idle() && cycle - start < limit) cycles(1);
  if (!src[port].idle()) fail($sformatf("source %0d still busy", port));
endtask

// --------------------------------------------------------------------------
// stale_pair: copies in flight outlive their twin records
// --------------------------------------------------------------------------
// Four ingresses send protected packets to egress e while the other
// ingresses load the planes with singles. While pairs are in the planes,
// the record timer tick of atq_twin is forced high for a few cycles, which
// releases every record whose copies have all been sent, so the copies
// still in a plane reach their outlets stale. A stale copy is handled by
// its sequence number, so every packet is delivered once and in order, no
// gap is declared, and RSQ_ELIM counts the second good copy of every pair
// as the model finds it at the outlets.
task automatic force_record_release(int ticks);
  // Assertions are off while the tick is forced, because the checkers
  // hold the records to the real timer.
  $assertoff;
  force u_dut.u_twin.timer_tick = 1'b1;
  cycles(ticks);
  release u_dut.u_twin.timer_tick;
  cycles(2);
  $asserton;
endtask

task automatic test_stale_pair();
  int            e = 1;
  int            packets = 10;
  int            forces = 3;
  int            forced = 0;
  logic   [15:0] prot_mask = 16'h0;
  longint        gaps;
  longint        elim;
  longint        start;

  for (int k = 0; k < 4; k++) prot_mask[(2*k)%N] = 1'b1;
  for (int i = 0; i < N; i++) begin
    if (!prot_mask[i]) continue;
    set_voq_thresh(i, 1023);
    set_class_thresh(i, 0, 1023);
    ref_rsq_track(i, e, 0);
  end
  rsq_start();
  pair_track = 1'b1;

  traffic(all_ports() & ~prot_mask, 12000, 0.6, 0, 0);
  for (int k = 0; k < packets; k++)
    for (int i = 0; i < N; i++) if (prot_mask[i]) send(i, e, 0, 512, gap_for(512, 0.5));

  // Forced ticks while pairs are in flight
  start = cycle;
  while (forced < forces && cycle - start < 20000 && total_errors() == 0) begin
    int in_plane = 0;
    foreach (pairs_in_plane[i]) if (i < N && prot_mask[i]) in_plane += pairs_in_plane[i];
    if (in_plane >= 2) begin
      $display("stale_pair: record tick forced at cycle %0d with %0d pairs in the planes", cycle,
               in_plane);
      force_record_release(4);
      forced++;
      cycles(600);
    end else cycles(1);
  end
  if (forced < forces)
    fail($sformatf(
         "stale_pair: pairs were in the planes for only %0d of %0d forced ticks", forced, forces));

  drain(40000);
  rsq_stop();
  pair_track = 1'b0;
  rsq_expect_counters(e);
  check_counters();
  check_copies("stale_pair", 1'b1);
  expect_no_fabric_loss("stale_pair");
  rsq_report("stale_pair", e);

  read_count(e, `ATQ_EV_RSQ_GAP, gaps);
  read_count(e, `ATQ_EV_RSQ_ELIM, elim);
  $display("stale_pair: %0d forced ticks, RSQ_ELIM %0d against %0d from the model, RSQ_GAP %0d",
           forced, elim, ref_rsq_elim(e), gaps);
  if (gaps != 0 || ref_rsq_gaps(e) != 0)
    fail($sformatf(
         "stale_pair: RSQ_GAP %0d, model gaps %0d, with no cell lost", gaps, ref_rsq_gaps(e)));

  for (int i = 0; i < N; i++) begin
    if (!prot_mask[i]) continue;
    set_voq_thresh(i, 64);
    set_class_thresh(i, 0, 256);
  end
endtask

// --------------------------------------------------------------------------
// aging_worst: pairs held in the planes at the largest AGING
// --------------------------------------------------------------------------
// The twin_exhaust stimulus at AGING 16: the sinks of four hot egresses
// are held while every other ingress floods them with singles, and
// ingress 0, with weight 1, sends protected packets to them. LAG 7 keeps
// every copy to its outlet. The outlet probe gives the model every copy,
// and RSQ_ELIM of each hot egress must equal the copies that the model
// finds eliminated by a twin that passed before them. The inlet and outlet
// probes give the longest time from the first copy of a pair entering its
// plane to a copy of it leaving, which must stay below 8,192 slots, the
// shortest record timer release, so that no copy was stale.
task automatic test_aging_worst();
  int            first = 4;
  int            hot_count = 4;
  int            weight = 15;
  int            packets = 6;
  int            aging = 16;
  int            prot0 = quota_prot_default();
  int            other;
  int            fill;
  logic   [31:0] weights_lo;
  logic   [31:0] weights_hi;
  longint        hold_cycles = duration_or(6000);
  longint        elim;
  longint        peak_slots;

  void'($value$plusargs("aw_aging=%d", aging));
  other = (1024 - prot0 - 24) / (N - 1) - 25;
  if (other > 1024 / N) other = 1024 / N;
  fill = (other + 23) / 24 + 1;

  reg_write(`ATQ_REG_AGING, 32'(aging));
  reg_write(`ATQ_REG_LAG, 32'd7);
  weights_lo = 32'h0;
  weights_hi = 32'h0;
  for (int i = 0; i < 8; i++) weights_lo |= 32'(i == 0 ? 1 : weight) << (4 * i);
  for (int i = 8; i < 16; i++) weights_hi |= 32'(weight) << (4 * (i - 8));
  for (int e = first; e < first + hot_count; e++) begin
    for (int i = 1; i < N; i++) set_quota(i, e, 25, quota_other_default());
    set_quota(0, e, prot0, 24);
    for (int i = 1; i < N; i++) set_quota(i, e, 25, other);
    reg_write(port_reg(e, `ATQ_P_IN_WEIGHT_LO), weights_lo);
    if (N == 16) reg_write(port_reg(e, `ATQ_P_IN_WEIGHT_HI), weights_hi);
    sink[e].hold = 1'b1;
    ref_rsq_track(0, e, 0);
  end
  rsq_start();
  pair_track = 1'b1;

  // Singles beyond every other quota of the hot egresses, then the pairs
  for (int i = 1; i < N; i++)
    for (int k = 0; k < fill; k++)
      for (int e = first; e < first + hot_count; e++) send(i, e, 1 + (i + k + e) % 3, 1536, 0);
  cycles(300);
  for (int k = 0; k < packets; k++)
    for (int e = first; e < first + hot_count; e++) send(0, e, 0, 512, 0);

  cycles(hold_cycles);
  for (int e = first; e < first + hot_count; e++) sink[e].hold = 1'b0;

  drain();
  rsq_stop();
  pair_track = 1'b0;
  for (int e = first; e < first + hot_count; e++) rsq_expect_counters(e);
  check_counters();
  expect_no_fabric_loss("aging_worst");
  check_copies("aging_worst", 1'b1);

  peak_slots = pair_residence_peak / `ATQ_SLOT_CYCLES;
  for (int e = first; e < first + hot_count; e++) begin
    read_count(e, `ATQ_EV_RSQ_ELIM, elim);
    $display("aging_worst: egress %0d RSQ_ELIM %0d, eliminated by a passed twin %0d", e, elim,
             ref_rsq_elim(e));
  end
  $display(
      "aging_worst: AGING %0d, longest pair residence %0d slots (ingress %0d pair %0d cell %0d), at most %0d pairs of ingress 0 in the planes",
      aging, peak_slots, pair_residence_key >> 24, (pair_residence_key >> 16) & 255,
      pair_residence_key & 65535, pairs_in_plane_peak[0]);
  if (peak_slots >= 8192)
    fail($sformatf(
         "aging_worst: a copy stayed %0d slots in its plane, past the record timer", peak_slots));

  reg_write(`ATQ_REG_AGING, 32'd16);
  reg_write(`ATQ_REG_LAG, 32'd2);
endtask

// --------------------------------------------------------------------------
// aging_lower: AGING written down while copies wait behind singles
// --------------------------------------------------------------------------
// Every ingress but the last two holds a class 1 to 3 backlog for egresses
// 0 and 1, queued while the scheduler is stopped, so that once it starts
// the outlets of both egresses are busy until the egress buffers take up
// the credits. The last two ingresses send one-cell protected packets to
// both egresses, whose copies lose to the singles at AGING 20 until their
// counters reach it. AGING is lowered to each value from 1 to 6 for 40
// cycles and raised to 20 again, so that copies that have lost more
// decisions than the lower value are still waiting when it is written.
// LAG 7 keeps every copy to its outlet. Every packet must be delivered
// once and in order, with the copy sum exact.
task automatic test_aging_lower();
  int            hot                           [2] = '{0, 1};
  int            lowered                       [6] = '{6, 3, 1, 5, 2, 4};
  logic   [15:0] prot_mask = 16'(3 << (N - 2));
  int            backlog = (N == 16) ? 3 : 6;
  longint        count;

  reg_write(`ATQ_REG_AGING, 32'd20);
  reg_write(`ATQ_REG_LAG, 32'd7);

  // Backlog while the scheduler is stopped
  reg_write(`ATQ_REG_CTRL, 32'h0);
  ref_set_sched_en(0);
  for (int k = 0; k < backlog; k++)
    for (int i = 0; i < N; i++)
      if (!prot_mask[i]) foreach (hot[h]) send(i, hot[h], 1 + (k + h) % 3, 1536, 0);
  wait_sources_idle(20000);
  cycles(50);
  reg_write(`ATQ_REG_CTRL, 32'h1);
  ref_set_sched_en(1);

  // Protected packets through the busy outlets, and AGING lowered in turn
  fork
    for (int k = 0; k < 60; k++)
    for (int i = 0; i < N; i++) if (prot_mask[i]) send(i, hot[k%2], 0, 64, 24);
    begin
      cycles(100);
      foreach (lowered[k]) begin
        cycles(200);
        reg_write(`ATQ_REG_AGING, 32'(lowered[k]));
        cycles(40);
        reg_write(`ATQ_REG_AGING, 32'd20);
      end
    end
  join

  drain();
  check_counters();
  expect_no_fabric_loss("aging_lower");
  check_copies("aging_lower", 1'b1);
  counter_total(`ATQ_EV_LAG_DROP, count);
  if (count != 0) fail($sformatf("aging_lower: %0d copies dropped for lag at LAG 7", count));

  reg_write(`ATQ_REG_AGING, 32'd16);
  reg_write(`ATQ_REG_LAG, 32'd2);
endtask
