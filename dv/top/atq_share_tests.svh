// ============================================================================
// atq_share_tests.svh : hot-egress sharing and VOQ isolation tests
// ============================================================================

// --------------------------------------------------------------------------
// OTHER quotas of an egress from its weights
// --------------------------------------------------------------------------
// The quota rule of interface specification section 6.4. The OTHER quota
// of ingress i at step t is its weight's part of t, clamped to the floor
// and the cap. The sum grows with t, so t is found by bisection between 0,
// where every quota is the floor, and cap * W, where every quota is the
// cap and the sum is 1024.
localparam int QUOTA_FLOOR = 24;

function automatic int rule_sum(int t, int weight[16], int weight_sum, output int other[16]);
  int cap = `ATQ_CELL_DEPTH / N;
  int sum = 0;
  for (int i = 0; i < N; i++) begin
    other[i] = (t * weight[i]) / weight_sum;
    if (other[i] < QUOTA_FLOOR) other[i] = QUOTA_FLOOR;
    if (other[i] > cap) other[i] = cap;
    sum += other[i];
  end
  return sum;
endfunction

function automatic void quota_rule(input int prot[16], input int weight[16], output int other[16]);
  int budget = `ATQ_CELL_DEPTH;
  int weight_sum = 0;
  int low = 0;
  int high;

  for (int i = 0; i < N; i++) begin
    budget -= prot[i];
    weight_sum += weight[i];
  end
  high = (`ATQ_CELL_DEPTH / N) * weight_sum;
  while (high - low > 1) begin
    int middle = (low + high) / 2;
    if (rule_sum(middle, weight, weight_sum, other) <= budget) low = middle;
    else high = middle;
  end
  void'(rule_sum(low, weight, weight_sum, other));
endfunction

task automatic read_weights(int egress, output int weight[16]);
  logic [31:0] lo;
  logic [31:0] hi = 32'h0;
  reg_read(port_reg(egress, `ATQ_P_IN_WEIGHT_LO), lo);
  if (N == 16) reg_read(port_reg(egress, `ATQ_P_IN_WEIGHT_HI), hi);
  foreach (weight[i]) weight[i] = (i >= N) ? 0 : int'(((i < 8 ? lo : hi) >> (4 * (i % 8))) & 4'hF);
endtask

// The PROT quotas of egress e become prot (a negative entry keeps the PROT
// quota read back), and the OTHER quotas follow the rule from those and the
// weights read back. The registers whose sum of PROT and OTHER falls are
// written first, so that no write is refused for the sum.
task automatic apply_quota_rule(int egress, string tag, input int prot[16], output int other[16]);
  logic [31:0] data;
  int          weight       [16];
  int          current      [16];
  int          prot_sum = 0;
  int          total = 0;

  read_weights(egress, weight);
  for (int i = 0; i < N; i++) begin
    reg_read(port_reg(egress, `ATQ_P_QUOTA + 4 * i), data);
    current[i] = int'(data[10:0]) + int'(data[26:16]);
    if (prot[i] < 0) prot[i] = int'(data[10:0]);
    prot_sum += prot[i];
  end
  if (prot_sum > `ATQ_CELL_DEPTH - QUOTA_FLOOR * N) begin
    fail($sformatf(
         "%s: PROT sum %0d leaves no floor of %0d for every ingress", tag, prot_sum, QUOTA_FLOOR));
    return;
  end

  quota_rule(prot, weight, other);
  for (int i = 0; i < N; i++) total += prot[i] + other[i];
  for (int i = 0; i < N; i++)
    if (prot[i] + other[i] < current[i]) set_quota(i, egress, prot[i], other[i]);
  for (int i = 0; i < N; i++)
    if (prot[i] + other[i] >= current[i]) set_quota(i, egress, prot[i], other[i]);

  for (int i = 0; i < N; i++)
    $display(
        "%s: egress %0d ingress %0d IN_WEIGHT %0d PROT %0d OTHER %0d",
        tag,
        egress,
        i,
        weight[i],
        prot[i],
        other[i]
    );
  $display("%s: egress %0d PROT sum %0d, quota sum %0d", tag, egress, prot_sum, total);
  if (total > `ATQ_CELL_DEPTH) fail($sformatf("%s: quota sum %0d above 1024", tag, total));
endtask

function automatic void keep_prot(output int prot[16]);
  foreach (prot[i]) prot[i] = -1;
endfunction

// Equal weights and the reset PROT quotas give the reset OTHER quotas
task automatic restore_quota_rule(int egress, string tag);
  int prot [16];
  int other[16];
  foreach (prot[i]) prot[i] = quota_prot_default();
  reg_write(port_reg(egress, `ATQ_P_IN_WEIGHT_LO), 32'h11111111);
  if (N == 16) reg_write(port_reg(egress, `ATQ_P_IN_WEIGHT_HI), 32'h11111111);
  apply_quota_rule(egress, tag, prot, other);
  for (int i = 0; i < N; i++)
    if (other[i] != quota_other_default())
      fail($sformatf(
           "%s: equal weights give OTHER %0d at ingress %0d, not the reset %0d",
           tag,
           other[i],
           i,
           quota_other_default()
           ));
endtask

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
// The OTHER quotas of egress 0 are derived from its weights by the quota
// rule, and share_weights_reset runs the same traffic on the reset quotas.
// With the reset quota of 36 at 16 ports every sender ran out of credit
// while its egress class queues were empty, and the shares followed the
// credits.
task automatic test_share_weights(bit reset_quotas = 1'b0);
  int            hot = 0;
  int            senders = 4;
  longint        window = 28800;
  longint        warmup = 3000;
  longint        span = duration_or(warmup + window);
  int            weight                              [ 4] = '{1, 2, 3, 4};
  int            weight_sum = 10;
  logic   [31:0] weights_lo = 32'h11111111;
  longint        total = 0;
  real           worst = 0.0;
  int            class_wt = 32'h2248;
  longint        class_total                         [ 4];
  int            prot                                [16];
  int            other                               [16];
  int            example                             [ 5];

  // Worked example of the quota rule, ingresses 0 to 4
  if (N == 16) example = '{29, 59, 64, 64, 29};
  else example = '{54, 109, 128, 128, 54};

  // Reservation class weights other than the reset value, for diagnosis
  if ($value$plusargs("share_class_wt=%h", class_wt)) reg_write(`ATQ_REG_CLASS_WT, 32'(class_wt));

  for (int i = 0; i < senders; i++) begin
    weights_lo &= ~(32'hF << (4 * i));
    weights_lo |= 32'(weight[i]) << (4 * i);
  end
  reg_write(port_reg(hot, `ATQ_P_IN_WEIGHT_LO), weights_lo);
  keep_prot(prot);
  if (!reset_quotas) begin
    apply_quota_rule(hot, "share_weights", prot, other);
    for (int i = 0; i <= senders; i++)
    if (other[i] != example[i])
      fail($sformatf(
           "share_weights: rule gives OTHER %0d at ingress %0d, the worked example %0d",
           other[i],
           i,
           example[i]
           ));
  end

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

  // A PROT increase of 20 at ingress 1 goes through the rule. Written
  // first, that register alone would take the sum to 1030 (N = 16) or 1034
  // (N = 8) and be refused, so the lowered OTHER quotas must go first.
  if (reset_quotas) reg_write(port_reg(hot, `ATQ_P_IN_WEIGHT_LO), 32'h11111111);
  else begin
    keep_prot(prot);
    prot[1] = quota_prot_default() + 20;
    apply_quota_rule(hot, "share_weights_prot", prot, other);
    restore_quota_rule(hot, "share_weights");
  end
  if (class_wt != 32'h2248) reg_write(`ATQ_REG_CLASS_WT, 32'h2248);
  check_counters();
endtask

// --------------------------------------------------------------------------
// m_hotspot_weights: the m_hotspot traffic on unequal weights
// --------------------------------------------------------------------------
// IN_WEIGHT at egress 0 runs 1, 2, 3, 4 over the ingresses, and its OTHER
// quotas follow the quota rule. The window and its accuracy are those of
// m_hotspot. Every class counts in the checked share, and the share of
// classes 1 to 3 alone is reported beside it.
task automatic test_m_hotspot_weights();
  int            hot = 0;
  longint        span = duration_or(240000);
  longint        cold_offered = 0;
  longint        cold_delivered = 0;
  longint        hot_total = 0;
  longint        weighted_total = 0;
  real           worst = 0.0;
  real           cold;
  int            weight                     [16];
  int            weight_sum = 0;
  int            prot                       [16];
  int            other                      [16];
  logic   [31:0] weights = 32'h43214321;

  reg_write(port_reg(hot, `ATQ_P_IN_WEIGHT_LO), weights);
  if (N == 16) reg_write(port_reg(hot, `ATQ_P_IN_WEIGHT_HI), weights);
  read_weights(hot, weight);
  for (int i = 0; i < N; i++) weight_sum += weight[i];
  // +hotspot_keep_quotas runs on the reset quotas, for comparison
  keep_prot(prot);
  if ($test$plusargs("hotspot_keep_quotas")) foreach (other[i]) other[i] = quota_other_default();
  else apply_quota_rule(hot, "hotspot_weights", prot, other);

  fork
    traffic(all_ports(), span, 0.6, 1, 20, hot, 50);
    begin
      cycles(span / 4);
      window_open = 1'b1;
      cycles(span / 2);
      window_open = 1'b0;
    end
  join
  drain(span * 8);
  drop_report("hotspot_weights", hot);

  for (int i = 0; i < N; i++)
    for (int e = 0; e < N; e++)
      if (e != hot) begin
        cold_offered += offered_pkts[i][e];
        cold_delivered += delivered_pkts[i][e];
      end
  for (int i = 0; i < N; i++) begin
    hot_total += window_bytes[i][hot];
    weighted_total += window_bytes[i][hot] - window_class_bytes[i][hot][0];
  end
  for (int i = 0; i < N; i++) begin
    real target = real'(weight[i]) / real'(weight_sum);
    real share = real'(window_bytes[i][hot]) / real'(hot_total);
    real weighted = real'(window_bytes[i][hot] - window_class_bytes[i][hot][0]) /
        real'(weighted_total);
    real dev = share / target - 1.0;
    measure_line($sformatf("hotspot_weights_ingress%0d_weight", i), $sformatf("%0d", weight[i]));
    measure_line($sformatf("hotspot_weights_ingress%0d_other_quota", i), $sformatf("%0d", other[i]
                 ));
    measure_line($sformatf("hotspot_weights_share_ingress%0d", i), $sformatf("%.4f", share));
    measure_line($sformatf("hotspot_weights_share_ingress%0d_deviation", i), $sformatf("%.4f", dev
                 ));
    measure_line($sformatf("hotspot_weights_share_classes_1_to_3_ingress%0d", i), $sformatf(
                 "%.4f", weighted));
    if (dev < 0) dev = -dev;
    if (dev > worst) worst = dev;
  end
  cold = real'(cold_delivered) / real'(cold_offered);
  measure_line("hotspot_weights_cold_delivered_fraction", $sformatf("%.4f", cold));
  measure_line("hotspot_weights_worst_share_deviation", $sformatf("%.4f", worst));
  if (hot_total == 0 || weighted_total == 0)
    fail("nothing delivered to the hot egress in the window");
  if (cold < 0.99) fail($sformatf("cold egress delivery %.4f below 0.99", cold));
  if (worst > 0.05) fail($sformatf("hot egress share deviates by %.4f of weight", worst));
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
