// ============================================================================
// atq_share_tests.svh : hot-egress sharing and VOQ isolation tests
// ============================================================================

// --------------------------------------------------------------------------
// share_weights: unequal ingress weights at a hot egress
// --------------------------------------------------------------------------
// Ingresses 0 to 3 have IN_WEIGHT 1, 2, 3 and 4 at egress 0 and offer 90 %
// load of 512-byte packets in classes 1 to 3, two thirds of them to
// egress 0. Every other ingress offers 60 % load to the other egresses.
// Egress 0 is offered 2.4 times line rate, and the largest weighted share
// (4 / 10) is below the 0.6 that each sender offers, so every sender
// stays backlogged and its share of the bytes in the window must be its
// weight over 10.
//
// Each class runs its own ingress DRR with a quantum of 512 * weight
// bytes, one packet per weight unit, and the class DRR gives each class a
// third of the egress, so a round of one class takes 3 * 32 * 10 = 960
// cycles at line rate. A window edge falls inside a round of each class,
// so an ingress of weight w gains or loses up to w packets per class
// against about 3wR in the window, with R the rounds of one class in it.
// The 28,800-cycle window holds R = 30, so the edges move a share by at
// most 1/30 (3.3 %) of its weight when all three classes err the same
// way, and by about 0.8 % (one standard deviation) when they err
// independently. A share more than 5 % from its weight fails. The window
// opens 3,000 cycles in, after the hot VOQs have filled.
//
// The senders take the OTHER quota of SEQ_WINDOW at the hot egress, and
// share_weights_reset runs the same traffic on the reset quotas. With
// the reset quota of 36 at 16 ports every sender ran out of credit while
// its egress class queues were empty, and the shares followed the credits.
task automatic test_share_weights(bit reset_quotas = 1'b0);
  int            hot = 0;
  int            senders = 4;
  longint        window = 28800;
  longint        warmup = 3000;
  longint        span = duration_or(warmup + window);
  int            weight                              [4] = '{1, 2, 3, 4};
  int            weight_sum = 10;
  logic   [31:0] weights_lo = 32'h11111111;
  longint        total = 0;
  real           worst = 0.0;
  int            class_wt = 32'h2248;
  longint        class_total                         [4];
  int            other_quota;
  logic   [31:0] quota_rst;

  // Reservation class weights other than the reset value, for diagnosis
  if ($value$plusargs("share_class_wt=%h", class_wt)) reg_write(`ATQ_REG_CLASS_WT, 32'(class_wt));

  // The senders take the largest OTHER quota at the hot egress, and the
  // other ingresses drop to the least first, so that the sum check passes.
  // +share_other_quota sets another value, and 0 keeps the reset quotas.
  quota_rst   = (N == 16) ? 32'h0024001C : 32'h00500030;
  other_quota = reset_quotas ? 0 : `ATQ_CELL_DEPTH / N;
  void'($value$plusargs("share_other_quota=%d", other_quota));
  if (other_quota != 0) begin
    for (int i = senders; i < N; i++)
    reg_write(port_reg(hot, `ATQ_P_QUOTA + 4 * i), (32'(24) << 16) | (quota_rst & 32'h7FF));
    for (int i = 0; i < senders; i++)
    reg_write(port_reg(hot, `ATQ_P_QUOTA + 4 * i),
              (32'(other_quota) << 16) | (quota_rst & 32'h7FF));
  end

  for (int i = 0; i < senders; i++) begin
    weights_lo &= ~(32'hF << (4 * i));
    weights_lo |= 32'(weight[i]) << (4 * i);
  end
  reg_write(port_reg(hot, `ATQ_P_IN_WEIGHT_LO), weights_lo);

  fork
    traffic(16'hF, span, 0.9, 1, 0, hot, 67);
    traffic(all_ports() & ~16'hF, span, 0.6, 1, 0, hot, 0);
    begin
      cycles(warmup);
      window_open = 1'b1;
      cycles(span - warmup);
      window_open = 1'b0;
    end
  join
  drain(span * 8);

  for (int i = 0; i < N; i++) total += window_bytes[i][hot];
  for (int i = 0; i < senders; i++) begin
    real share = real'(window_bytes[i][hot]) / real'(total);
    real target = real'(weight[i]) / real'(weight_sum);
    real dev = share / target - 1.0;
    $display("share_weights: ingress %0d weight %0d share %.4f target %.4f deviation %.4f", i,
             weight[i], share, target, dev);
    if (dev < 0) dev = -dev;
    if (dev > worst) worst = dev;
  end
  $display("share_weights: %0d bytes in a window of %0d cycles, worst deviation %.4f of weight",
           total, span - warmup, worst);

  // Shares inside each class, which are not checked
  for (int c = 1; c < 4; c++) begin
    class_total[c] = 0;
    for (int i = 0; i < N; i++) class_total[c] += window_class_bytes[i][hot][c];
    for (int i = 0; i < senders; i++)
    $display(
        "share_weights: class %0d ingress %0d share %.4f of %0d bytes",
        c,
        i,
        real'(window_class_bytes[i][hot][c]) / real'(class_total[c] > 0 ? class_total[c] : 1),
        class_total[c]
    );
  end
  if (total == 0) fail("share_weights: nothing delivered to the hot egress in the window");
  if (worst > 0.05) fail($sformatf("share_weights: a share deviates by %.4f of its weight", worst));

  reg_write(port_reg(hot, `ATQ_P_IN_WEIGHT_LO), 32'h11111111);
  if (other_quota != 0) begin
    for (int i = 0; i < senders; i++) reg_write(port_reg(hot, `ATQ_P_QUOTA + 4 * i), quota_rst);
    for (int i = senders; i < N; i++) reg_write(port_reg(hot, `ATQ_P_QUOTA + 4 * i), quota_rst);
  end
  if (class_wt != 32'h2248) reg_write(`ATQ_REG_CLASS_WT, 32'h2248);
  check_counters();
endtask

// --------------------------------------------------------------------------
// voq_burst: one ingress fills the VOQs of one egress, its other flows go on
// --------------------------------------------------------------------------
// Egress e is held, so no credit of (a, e) returns and the cells of a for
// e stay in its VOQs once the credits are spent. Ingress a sends six
// 1536-byte packets of every class to e, between packets to its other
// egresses, while the other ingresses load every egress but e. With e
// held the model cannot tell how many cells have left a VOQ, so it leaves
// the later packets of the burst open, and each one is settled by whether
// it arrives once e is released. A packet that never arrives and whose
// only possible reason was VOQ_THRESH shows that its VOQ reached the
// threshold, which must happen for every class, because six packets
// exceed 64 cells plus any quota. Cells only leave a VOQ with a credit,
// so at most 64 cells plus the PROT quota of class 0, and 3 * 64 plus the
// OTHER quota of classes 1 to 3, can arrive. Every packet of a to its
// other egresses must arrive.
function automatic int cold_dest(int hot);
  int dest = $urandom_range(N - 2);
  return (dest >= hot) ? dest + 1 : dest;
endfunction

task automatic test_voq_burst();
  int          a = 1;
  int          e = 2;
  int          burst = 6;
  int          voq_thresh = 64;
  longint      span = duration_or(6000);
  atq_axis_pkt hot_pkts                 [$];
  int          voq_drops                [4];
  int          other_drops              [4];
  int          arrived_cells            [4];
  longint      cold_offered = 0;
  longint      cold_delivered = 0;

  sink[e].hold = 1'b1;
  traffic(all_ports() & ~16'(1 << a), span, 0.5, 0, 20, e, 0);

  // Burst to e among packets of a to its other egresses
  for (int k = 0; k < 4 * burst; k++) begin
    atq_axis_pkt pkt = make_pkt(a, e, k % 4, 1536, 0);
    hot_pkts.push_back(pkt);
    src[a].push(pkt);
    send(a, cold_dest(e), draw_class(20), draw_len(0), $urandom_range(60));
    send(a, cold_dest(e), draw_class(20), draw_len(3), $urandom_range(60));
  end

  // More traffic of a to its other egresses while the VOQs stay full
  for (longint t = 0; t < span / 2; t += 120)
    send(a, cold_dest(e), draw_class(20), draw_len(0), $urandom_range(60));
  wait_sources_idle(span * 4);
  cycles(500);
  sink[e].hold = 1'b0;
  drain();

  // Hot packets settled by their arrival
  foreach (voq_drops[c]) begin
    voq_drops[c]     = 0;
    other_drops[c]   = 0;
    arrived_cells[c] = 0;
  end
  foreach (hot_pkts[k]) begin
    atq_axis_pkt pkt = hot_pkts[k];
    int          c = pkt.cls();
    if ((pkt.outcome & REF_ADMIT) != 0 && !in_flight.exists(pkt.id))
      arrived_cells[c] += (pkt.len() + 63) / 64;
    else if ((pkt.outcome & ~REF_ADMIT) == (1 << `ATQ_DROP_VOQ)) voq_drops[c]++;
    else other_drops[c]++;
  end
  for (int c = 0; c < 4; c++) begin
    $display(
        "voq_burst: class %0d to egress %0d, %0d cells arrived, %0d VOQ drops, %0d other drops", c,
        e, arrived_cells[c], voq_drops[c], other_drops[c]);
    if (voq_drops[c] == 0)
      fail($sformatf("voq_burst: VOQ (%0d, %0d) of ingress %0d never reached its threshold", e, c, a
           ));
  end
  if (arrived_cells[0] > voq_thresh + quota_prot_default())
    fail($sformatf(
         "voq_burst: %0d protected cells arrived, more than the VOQ and quota allow",
         arrived_cells[0]
         ));
  if (arrived_cells[1] + arrived_cells[2] + arrived_cells[3] > 3 * voq_thresh + quota_other_default())
    fail($sformatf(
         "voq_burst: %0d cells of classes 1 to 3 arrived, more than the VOQs and quota allow",
         arrived_cells[1] + arrived_cells[2] + arrived_cells[3]
         ));

  // Other destinations of the bursting ingress
  for (int d = 0; d < N; d++)
    if (d != e) begin
      cold_offered += offered_pkts[a][d];
      cold_delivered += delivered_pkts[a][d];
    end
  $display("voq_burst: ingress %0d delivered %0d of %0d packets to its other egresses", a,
           cold_delivered, cold_offered);
  if (cold_delivered != cold_offered)
    fail($sformatf(
         "voq_burst: %0d packets of ingress %0d to other egresses were dropped",
         cold_offered - cold_delivered,
         a
         ));
  check_counters();
endtask
