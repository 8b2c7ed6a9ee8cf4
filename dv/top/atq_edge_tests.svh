// ============================================================================
// atq_edge_tests.svh : flush, full-buffer and APB boundary sequences
// ============================================================================

// --------------------------------------------------------------------------
// Port monitors
// --------------------------------------------------------------------------
// Every cycle below is the value of cycle that an always block sees at the
// clock edge, the count that slot0_cycle uses, so the slot phase of a cycle
// c is (c - slot0_cycle) mod 5.
typedef struct {
  logic [15:0] addr;
  bit          write;
  logic [31:0] rdata;
  bit          slverr;
  longint      setup_cycle;
  longint      done_cycle;
  int          waits;
} apb_xfer_t;

apb_xfer_t apb_log               [ $];
bit        apb_log_on;
bit        edge_mon_on;
bit        irq_low_expected;
longint    apb_setup_cycle = -1;
longint    apb_access_cycle = -1;
longint    out_flush_apply = -1;
longint    irq_rise = -1;
logic      irq_last = 1'b0;
longint    rx_last_cycles        [16] [$];
longint    tx_cell_cycles        [16] [$];
int        tx_beats              [16];

// Wire of one egress around an egress flush. The beat presented in the
// cycle in which the flush starts is held until accepted. If its packet is
// still open after it, or if a packet is open with no beat presented, the
// next beat is the cut beat, and nothing follows until the flush completes.
localparam int CUT_IDLE = 0;
localparam int CUT_HELD = 1;
localparam int CUT_NEXT = 2;
localparam int CUT_QUIET = 3;

int         cut_port = -1;
int         cut_state = CUT_IDLE;
bit         cut_flushing;
int         cut_seen;
bit         wire_open            [16];
logic [7:0] wire_user            [16];

always @(posedge clk) begin
  apb_xfer_t         xfer;
  logic      [127:0] beat_data;
  logic      [ 15:0] beat_keep;
  logic      [  7:0] beat_user;
  bit                valid;
  bit                taken;
  bit                last;

  // APB phases, with the wait states of every transfer
  if (edge_mon_on && apb_if.pready === 1'b1 && !(apb_if.psel === 1'b1 && apb_if.penable === 1'b1))
    fail("pready high outside an access phase");
  if (apb_if.psel === 1'b1 && apb_if.penable !== 1'b1) begin
    apb_setup_cycle  = cycle;
    apb_access_cycle = -1;
  end else if (apb_if.psel === 1'b1 && apb_if.penable === 1'b1) begin
    if (apb_access_cycle < 0) apb_access_cycle = cycle;
    if (apb_if.pready === 1'b1) begin
      xfer.addr        = apb_if.paddr;
      xfer.write       = apb_if.pwrite;
      xfer.rdata       = apb_if.prdata;
      xfer.slverr      = apb_if.pslverr === 1'b1;
      xfer.setup_cycle = apb_setup_cycle;
      xfer.done_cycle  = cycle;
      xfer.waits       = int'(cycle - apb_access_cycle);
      if (apb_if.pwrite && apb_if.paddr == `ATQ_REG_OUT_FLUSH && apb_if.pslverr !== 1'b1)
        out_flush_apply = cycle + 1;
      if (apb_log_on) apb_log.push_back(xfer);
      apb_access_cycle = -1;
    end
  end

  if (irq === 1'b1 && irq_last !== 1'b1) irq_rise = cycle;
  if (edge_mon_on && irq_low_expected && irq === 1'b1) fail("irq high with no status event");
  irq_last = irq;

  // Ingress packet ends and egress cell ends
  if (edge_mon_on && rst_n) begin
    for (int p = 0; p < N; p++) begin
      if (s_axis_tvalid[p] && s_axis_tready[p] && s_axis_tlast[p])
        rx_last_cycles[p].push_back(cycle);
      if (m_axis_tvalid[p] && m_axis_tready[p]) begin
        tx_beats[p]++;
        if (tx_beats[p] % 4 == 0 || m_axis_tlast[p]) tx_cell_cycles[p].push_back(cycle);
        if (m_axis_tlast[p]) tx_beats[p] = 0;
      end
    end
  end

  // Cut of the wire at an egress flush
  if (cut_port >= 0) begin
    valid     = m_axis_tvalid[cut_port];
    taken     = valid && m_axis_tready[cut_port];
    last      = m_axis_tlast[cut_port];
    beat_data = m_axis_tdata[cut_port*BEATS+:BEATS];
    beat_keep = m_axis_tkeep[cut_port*KEEPS+:KEEPS];
    beat_user = m_axis_tuser[cut_port*USERS+:USERS];
    if (cut_state == CUT_IDLE && cycle == out_flush_apply) begin
      cut_flushing = 1'b1;
      if (valid) cut_state = CUT_HELD;
      else if (wire_open[cut_port]) cut_state = CUT_NEXT;
      else cut_state = CUT_QUIET;
    end
    if (cut_state == CUT_NEXT && valid) begin
      if (beat_data !== '0 || beat_keep !== 16'hFFFF || last !== 1'b1 ||
          beat_user[6:0] !== {1'b1, wire_user[cut_port][5:0]})
        fail($sformatf(
             "egress %0d: beat %h keep %h last %b user %h at cycle %0d where the cut beat was due",
             cut_port,
             beat_data,
             beat_keep,
             last,
             beat_user,
             cycle
             ));
      if (taken) begin
        cut_state = CUT_QUIET;
        cut_seen++;
      end
    end else if (cut_state == CUT_QUIET && valid && cut_flushing) begin
      fail($sformatf(
           "egress %0d: beat at cycle %0d after the cut while the flush runs", cut_port, cycle));
    end else if (cut_state == CUT_HELD && taken) begin
      cut_state = last ? CUT_QUIET : CUT_NEXT;
    end
    if (cut_state != CUT_IDLE && irq === 1'b1) cut_flushing = 1'b0;
  end

  for (int p = 0; p < N; p++) begin
    if (!rst_n) wire_open[p] = 1'b0;
    else if (m_axis_tvalid[p] && m_axis_tready[p]) begin
      if (!wire_open[p]) wire_user[p] = m_axis_tuser[p*USERS+:USERS];
      wire_open[p] = !m_axis_tlast[p];
    end
  end
end

// --------------------------------------------------------------------------
// Common steps
// --------------------------------------------------------------------------
function automatic int phase_of(longint c);
  return int'((c - slot0_cycle) % `ATQ_SLOT_CYCLES);
endfunction

// A register write takes the edge after the call for its setup phase, one
// for its access phase and applies in the cycle after, so the write below
// applies about four cycles after the edge that ends the wait. The phase
// reached is taken from the APB monitor.
task automatic flush_at_phase(int e, int phase, output longint applied);
  out_flush_state[e] = REF_UNKNOWN;
  do @(posedge clk); while (phase_of(cycle + 4) != phase);
  reg_write(`ATQ_REG_OUT_FLUSH, 32'(1 << e));
  ref_flush_egress(e);
  @(posedge clk);
  applied = out_flush_apply;
endtask

// Completion of a flush is seen on irq, with only the flush status bit
// enabled, which is set in the cycle after OUT_FLUSH clears
task automatic flush_wait(int e, longint limit, output longint done);
  longint start = cycle;
  while (irq !== 1'b1 && cycle - start < limit) @(posedge clk);
  if (irq !== 1'b1) begin
    fail($sformatf("egress flush of %0d not complete %0d cycles after its start", e, limit));
    done = -1;
    return;
  end
  @(posedge clk);
  done = irq_rise - 1;
  reg_write(`ATQ_REG_IRQ_STATUS, 32'(1 << `ATQ_IRQ_FLUSH_DONE));
  expect_reg(`ATQ_REG_OUT_FLUSH, 32'h0, "OUT_FLUSH after its completion");
  ref_allow_loss(-1, e, -1);
  out_flush_state[e] = REF_NO;
endtask

// The wire of e must have closed its cut packet, after which no packet
// pending at the flush start can arrive
task automatic finish_cut(int e, longint done, string tag);
  while (cut_state != CUT_QUIET && cycle - done < 2000) cycles(1);
  if (cut_state != CUT_QUIET)
    fail($sformatf("%s: wire cut not finished, state %0d", tag, cut_state));
  cut_port = -1;
  cycles(2);
  ref_flush_settle(e);
endtask

// Keeps every source of the mask two packets ahead, so that each sends at
// line rate, hot_pct percent of its packets to egress hot
bit feed_on;

task automatic feed(logic [15:0] mask, int hot, int hot_pct, int prot_pct, int size_mode);
  while (feed_on) begin
    for (int i = 0; i < N; i++) begin
      int dest;
      if (!mask[i] || src[i].backlog() >= 2) continue;
      if (hot < 0) dest = $urandom_range(N - 1);
      else if ($urandom_range(99) < hot_pct) dest = hot;
      else begin
        dest = $urandom_range(N - 2);
        if (dest >= hot) dest++;
      end
      send(i, dest, draw_class(prot_pct), draw_len(size_mode), 0);
    end
    @(posedge clk);
  end
endtask

// An egress other than skip that owes a packet admitted for certain must
// send a beat within every window
bit watch_on;

task automatic watch_egresses(int skip, longint window, string tag);
  while (watch_on) begin
    bit     owed [16];
    longint beats[16];
    for (int x = 0; x < N; x++) begin
      owed[x]  = x != skip && ref_egress_pending_must(x) > 0;
      beats[x] = sink[x].beats_taken;
    end
    cycles(window);
    if (!watch_on) break;
    for (int x = 0; x < N; x++)
    if (owed[x] && sink[x].beats_taken == beats[x])
      fail($sformatf(
           "%s: egress %0d owes packets and sent no beat from cycle %0d to %0d",
           tag,
           x,
           cycle - window,
           cycle
           ));
  end
endtask

// A packet whose admission the model cannot decide between admission and
// one drop reason is counted as dropped for that reason once it is missing,
// so its loss inside the switch still fails the ADMIT and DROP counters.
// With two possible reasons it would not, so the other egresses must have
// none of those.
task automatic expect_decidable(int skip, string tag);
  longint uncertain = 0;
  for (int x = 0; x < N; x++) begin
    if (x != skip) uncertain += uncertain_pkts[x];
    if (x != skip && ambiguous_pkts[x] != 0)
      fail($sformatf(
           "%s: %0d packets to egress %0d had two possible drop reasons", tag, ambiguous_pkts[x], x
           ));
  end
  $display("%s: %0d packets to the other egresses had an uncertain admission", tag, uncertain);
endtask

task automatic open_class_thresh(int cells);
  for (int p = 0; p < N; p++) for (int c = 0; c < 4; c++) set_class_thresh(p, c, cells);
endtask

task automatic expect_irq_clear(string tag);
  logic [31:0] data;
  reg_read(`ATQ_REG_IRQ_STATUS, data);
  if (data != 32'h0) fail($sformatf("%s: IRQ_STATUS %h at the end", tag, data));
endtask

function automatic string phase_list(int hits[5]);
  return $sformatf("%0d %0d %0d %0d %0d", hits[0], hits[1], hits[2], hits[3], hits[4]);
endfunction

// --------------------------------------------------------------------------
// flush_sweep: egress flushes under full load, edges across the slot phases
// --------------------------------------------------------------------------
// Every ingress sends at line rate, 30 percent of its packets to egress e,
// so that the VOQs of e are never empty and the other egresses run at about
// 0.8 of line rate. Egress e is flushed in rounds of five, one per slot
// phase of the cycle in which the flush starts. The rounds restart the
// flush as soon as the last one is seen complete, a few slots later, or
// once e has sent packets again. The class thresholds are opened, which the
// threshold rule allows at a VOQ_THRESH of 64, so that a packet to another
// egress can be uncertain for its VOQ threshold alone. A window watch fails
// any other egress that owes a packet and sends nothing.
localparam int FLUSH_SWEEP_ROUNDS = 20;

task automatic test_flush_sweep();
  int     e = $urandom_range(N - 1);
  int     starts                    [5] = '{0, 0, 0, 0, 0};
  int     ends                      [5] = '{0, 0, 0, 0, 0};
  longint applied;
  longint done;
  longint last_done = 0;

  open_class_thresh(2047);
  reg_write(`ATQ_REG_IRQ_ENABLE, 32'(1 << `ATQ_IRQ_FLUSH_DONE));
  feed_on = 1'b1;
  fork
    feed(all_ports(), e, 30, 20, 3);
  join_none
  watch_on = 1'b1;
  fork
    watch_egresses(e, 3000, "flush_sweep");
  join_none
  cycles(2000);

  for (int round = 0; round < FLUSH_SWEEP_ROUNDS && total_errors() == 0; round++) begin
    int     phase = round % 5;
    int     spacing = (round / 5) % 4;
    longint sent = sink[e].pkts_taken;

    case (spacing)
      1:       cycles($urandom_range(60, 5));
      2:       cycles($urandom_range(400, 100));
      3:       cycles($urandom_range(2000, 1200));
      default: ;
    endcase
    if (spacing == 3 && sink[e].pkts_taken == sent)
      fail($sformatf(
           "flush_sweep: egress %0d sent no packet in the %0d cycles after its flush",
           e,
           cycle - last_done
           ));

    cut_port  = e;
    cut_state = CUT_IDLE;
    flush_at_phase(e, phase, applied);
    flush_wait(e, 20000, done);
    finish_cut(e, done, $sformatf("flush_sweep: round %0d", round));
    starts[phase_of(applied)]++;
    ends[phase_of(done)]++;
    $display(
        "flush_sweep: round %0d, egress %0d flushed from cycle %0d (phase %0d) to %0d (phase %0d), %0d cycles after the last",
        round, e, applied, phase_of(applied), done, phase_of(done), applied - last_done);
    last_done = done;
  end

  feed_on = 1'b0;
  wait_sources_idle(40000);
  for (int i = 0; i < N; i++) send(i, e, 1 + i % 3, $urandom_range(1536, 1), 10);
  drain(60000);
  watch_on = 1'b0;
  $display("flush_sweep: start phases %s, completion phases %s, %0d cut packets", phase_list(starts
           ), phase_list(ends), cut_seen);
  for (int p = 0; p < 5; p++)
    if (starts[p] == 0) fail($sformatf("flush_sweep: no flush started at slot phase %0d", p));

  // Every ingress holds its whole quota for e again
  sink[e].hold = 1'b1;
  quota_probe(all_ports(), e, quota_other_default(), 1'b1, "flush_sweep");
  sink[e].hold = 1'b0;
  drain();
  for (int p = 0; p < N; p++) set_voq_thresh(p, 64);
  open_class_thresh(256);
  expect_decidable(e, "flush_sweep");
  reg_write(`ATQ_REG_IRQ_ENABLE, 32'h0);
  expect_irq_clear("flush_sweep");

  // A copy eliminated before the flush can belong to a cell that the flush
  // then discards, so RSQ_ELIM of e is not bounded by the cells it sent
  ref_counter_allow(e, `ATQ_EV_RSQ_ELIM, 0, BIG);
  check_counters();
endtask

// --------------------------------------------------------------------------
// flush_long: egress flushes during reassembly of full-size packets
// --------------------------------------------------------------------------
// Every ingress sends 1,536-byte packets at line rate, half of them to
// egress e, so that a reassembly context of e is open for most flows and a
// packet is on its wire. Each round waits for a beat of the packet on the
// wire, swept over the 96 beats, and starts the flush at a slot phase swept
// over the five. One round in three holds the sink from that beat over the
// flush start. The wire monitor checks the cut, and e must send packets
// again before the next round.
localparam int FLUSH_LONG_ROUNDS = 10;

task automatic test_flush_long();
  int     e = $urandom_range(N - 1);
  int     starts                    [5] = '{0, 0, 0, 0, 0};
  longint applied;
  longint done;

  open_class_thresh(2047);
  reg_write(`ATQ_REG_IRQ_ENABLE, 32'(1 << `ATQ_IRQ_FLUSH_DONE));
  feed_on = 1'b1;
  fork
    feed(all_ports(), e, 50, 25, 1536);
  join_none
  watch_on = 1'b1;
  fork
    watch_egresses(e, 3000, "flush_long");
  join_none
  cycles(2500);

  for (int round = 0; round < FLUSH_LONG_ROUNDS && total_errors() == 0; round++) begin
    int     beat = (round * 41 + $urandom_range(3)) % 95 + 1;
    bit     hold = round % 3 == 1;
    longint sent;
    longint start = cycle;

    while ((sink[e].current == null || sink[e].current.beat_time.size() < beat) &&
           cycle - start < 20000)
    cycles(1);
    if (hold) sink[e].hold = 1'b1;
    cut_port  = e;
    cut_state = CUT_IDLE;
    flush_at_phase(e, round % 5, applied);
    cycles($urandom_range(30, 5));
    sink[e].hold = 1'b0;
    flush_wait(e, 20000, done);
    finish_cut(e, done, $sformatf("flush_long: round %0d", round));
    starts[phase_of(applied)]++;
    $display(
        "flush_long: round %0d, egress %0d flushed at beat %0d of its wire, hold %0d, from cycle %0d (phase %0d) to %0d",
        round, e, beat, hold, applied, phase_of(applied), done);

    sent = sink[e].pkts_taken;
    cycles($urandom_range(2500, 1500));
    if (sink[e].pkts_taken == sent)
      fail($sformatf("flush_long: egress %0d sent no packet after its flush", e));
  end

  feed_on = 1'b0;
  wait_sources_idle(40000);
  drain(60000);
  watch_on = 1'b0;
  $display("flush_long: start phases %s, %0d cut packets", phase_list(starts), cut_seen);
  if (cut_seen == 0) fail("flush_long: no packet was cut");
  open_class_thresh(256);
  expect_decidable(e, "flush_long");
  reg_write(`ATQ_REG_IRQ_ENABLE, 32'h0);
  expect_irq_clear("flush_long");
  ref_counter_allow(e, `ATQ_EV_RSQ_ELIM, 0, BIG);
  check_counters();
endtask

// --------------------------------------------------------------------------
// egress_full: an egress buffer with every place taken
// --------------------------------------------------------------------------
// The quotas of one egress sum to 1,024, the places of its buffer. With
// one plane in service a protected cell takes one credit, so every ingress
// sending its whole quota to a held egress fills every place. Each ingress
// sends its two quotas plus FULL_EXTRA cells of each group, which must stay
// queued. Two rounds end in an egress flush that must find exactly 1,024
// cells at the egress and the extra cells at the ingresses, so the credits
// restored by the first flush are checked by the second. Then the buffer is
// filled again and drained slowly with every delivered packet sent again,
// then at line rate, and once more with both planes. A class VOQ never
// holds more than VOQ_THRESH admitted cells, so every admission is certain.
localparam int FULL_EXTRA = 8;
localparam int FULL_CELLS = 1024;

int full_sizes[16][4][$];
bit refill_on;

// Packet sizes in cells, 1 to 24 and mostly 24, that sum to total
function automatic void split_cells(int total, ref int sizes[$]);
  sizes.delete();
  while (total > 0) begin
    int take = ($urandom_range(1) == 0) ? 24 : $urandom_range(24, 1);
    if (take > total) take = total;
    sizes.push_back(take);
    total -= take;
  end
endfunction

task automatic full_fill(int e);
  for (int i = 0; i < N; i++) begin
    int sizes [$];
    int order [$];
    int next  [4];
    int other;

    order.delete();
    next  = '{0, 0, 0, 0};
    other = quota_other_default() + FULL_EXTRA;
    for (int c = 0; c < 4; c++) full_sizes[i][c].delete();
    split_cells(quota_prot_default() + FULL_EXTRA, sizes);
    foreach (sizes[k]) full_sizes[i][0].push_back(sizes[k]);
    for (int c = 1; c < 4; c++) begin
      int share = (c < 3) ? other / 3 : other - 2 * (other / 3);
      split_cells(share, sizes);
      foreach (sizes[k]) full_sizes[i][c].push_back(sizes[k]);
    end
    for (int c = 0; c < 4; c++) foreach (full_sizes[i][c][k]) order.push_back(c);
    order.shuffle();
    foreach (order[k]) begin
      int c = order[k];
      send(i, e, c, full_sizes[i][c][next[c]] * 64, 0);
      next[c]++;
    end
  end
endtask

// Every cell granted has reached the egress once the planes in use stay
// empty for longer than the longest wait for a grant, which is 272 slots at
// 16 ports on one plane (interface specification, 6.3)
task automatic wait_planes_quiet(logic [1:0] planes, string tag);
  logic   [31:0] data;
  longint        start = cycle;
  longint        busy = cycle;
  while (cycle - start < 40000) begin
    reg_read(`ATQ_REG_PLANE_STAT, data);
    if ((data[5:4] & planes) != planes) busy = cycle;
    else if (cycle - busy >= 1500) return;
    cycles(20);
  end
  fail($sformatf("%s: planes still busy %0d cycles after the fill", tag, cycle - start));
endtask

// Each delivered packet of e is sent again, with the same size and class,
// so that the cells of every flow in the switch stay at the fill
task automatic refill(int e);
  longint resent[16][4];
  foreach (resent[i, c]) resent[i][c] = delivered_flow[i][e][c];
  while (refill_on) begin
    for (int i = 0; i < N; i++)
    for (int c = 0; c < 4; c++)
    if (delivered_flow[i][e][c] > resent[i][c]) begin
      int cells = full_sizes[i][c].pop_front();
      full_sizes[i][c].push_back(cells);
      send(i, e, c, cells * 64, 0);
      resent[i][c]++;
    end
    cycles(4);
  end
endtask

task automatic full_flush(int e, string tag);
  longint counts_before[4];
  longint counts_after [4];
  longint count;
  longint applied;
  longint done;

  counts_before = '{0, 0, 0, 0};
  counts_after  = '{0, 0, 0, 0};
  for (int i = 0; i < N; i++) begin
    read_count(i, `ATQ_EV_ING_FLUSH, count);
    counts_before[0] += count;
    read_count(i, `ATQ_EV_DC_FLUSH, count);
    counts_before[1] += count;
  end
  read_count(e, `ATQ_EV_RSQ_FLUSH, counts_before[2]);
  read_count(e, `ATQ_EV_RASM_FLUSH, count);
  counts_before[2] += count;
  read_count(e, `ATQ_EV_TX_CELLS, counts_before[3]);

  flush_at_phase(e, $urandom_range(4), applied);
  cycles($urandom_range(40, 5));
  sink[e].hold = 1'b0;
  flush_wait(e, 20000, done);
  cycles(FULL_CELLS + 200);
  ref_flush_settle(e);

  for (int i = 0; i < N; i++) begin
    read_count(i, `ATQ_EV_ING_FLUSH, count);
    counts_after[0] += count;
    read_count(i, `ATQ_EV_DC_FLUSH, count);
    counts_after[1] += count;
  end
  read_count(e, `ATQ_EV_RSQ_FLUSH, counts_after[2]);
  read_count(e, `ATQ_EV_RASM_FLUSH, count);
  counts_after[2] += count;
  read_count(e, `ATQ_EV_TX_CELLS, counts_after[3]);
  $display(
      "%s: flush of egress %0d from cycle %0d to %0d: FLUSH_ING %0d, FLUSH_DC %0d, FLUSH_RSQ and FLUSH_RASM %0d, TX_CELLS %0d",
      tag, e, applied, done, counts_after[0] - counts_before[0], counts_after[1] - counts_before[1],
      counts_after[2] - counts_before[2], counts_after[3] - counts_before[3]);
  if (counts_after[2] - counts_before[2] + counts_after[3] - counts_before[3] != FULL_CELLS)
    fail($sformatf(
         "%s: %0d cells at egress %0d, expected every one of its %0d places",
         tag,
         counts_after[2] - counts_before[2] + counts_after[3] - counts_before[3],
         e,
         FULL_CELLS
         ));
  if (counts_after[0] - counts_before[0] != 2 * FULL_EXTRA * N)
    fail($sformatf(
         "%s: %0d cells discarded at the ingresses, expected %0d",
         tag,
         counts_after[0] - counts_before[0],
         2 * FULL_EXTRA * N
         ));
  if (counts_after[1] - counts_before[1] != 0)
    fail($sformatf(
         "%s: %0d cells discarded at their send slot", tag, counts_after[1] - counts_before[1]));
endtask

task automatic full_drain_rate(int e, longint window, string tag);
  longint start = cycle;
  longint beats;
  real    rate;
  while (!sink[e].mid_packet() && cycle - start < 2000) cycles(1);
  beats = sink[e].beats_taken;
  start = cycle;
  cycles(window);
  rate = real'(sink[e].beats_taken - beats) / real'(window);
  $display("%s: egress %0d drains its full buffer at %.3f of line rate", tag, e, rate);
  if (rate < 0.95) fail($sformatf("%s: full buffer drained at %.3f of line rate", tag, rate));
endtask

task automatic test_egress_full();
  int          e = $urandom_range(N - 1);
  logic [31:0] data;

  reg_write(`ATQ_REG_IRQ_ENABLE, 32'(1 << `ATQ_IRQ_FLUSH_DONE));
  reg_write(`ATQ_REG_PLANE_CTRL, 32'h1);
  cycles(12);
  reg_read(`ATQ_REG_PLANE_STAT, data);
  if (data[1:0] != 2'b01) fail($sformatf("egress_full: PLANE_STAT %h with plane 1 disabled", data));
  reg_write(`ATQ_REG_IRQ_STATUS, 32'hFFFFFFFF);

  // Two fills that end in a flush
  for (int round = 0; round < 2; round++) begin
    sink[e].hold = 1'b1;
    full_fill(e);
    wait_sources_idle(20000);
    wait_planes_quiet(2'b01, "egress_full");
    full_flush(e, $sformatf("egress_full round %0d", round));
    drain();
  end

  // Slow drain with every packet sent again, then line rate
  sink[e].hold = 1'b1;
  full_fill(e);
  wait_sources_idle(20000);
  wait_planes_quiet(2'b01, "egress_full");
  refill_on = 1'b1;
  fork
    refill(e);
  join_none
  sink[e].ready_pct = 20;
  sink[e].hold      = 1'b0;
  cycles(2500);
  refill_on         = 1'b0;
  sink[e].ready_pct = 100;
  full_drain_rate(e, 2000, "egress_full, one plane");
  drain();

  // Both planes: one protected credit of each ingress stays unused
  reg_write(`ATQ_REG_PLANE_CTRL, 32'h3);
  cycles(12);
  sink[e].hold = 1'b1;
  full_fill(e);
  wait_sources_idle(20000);
  wait_planes_quiet(2'b11, "egress_full");
  refill_on = 1'b1;
  fork
    refill(e);
  join_none
  sink[e].hold = 1'b0;
  full_drain_rate(e, 1500, "egress_full, two planes");
  refill_on = 1'b0;
  drain();

  if (ref_uncertain_count() != 0)
    fail($sformatf("egress_full: %0d admissions uncertain", ref_uncertain_count()));
  reg_write(`ATQ_REG_IRQ_ENABLE, 32'h0);
  reg_write(`ATQ_REG_IRQ_STATUS, 32'hFFFFFFFF);
  check_counters();
endtask

// --------------------------------------------------------------------------
// voq_last: grants of the last cell of a VOQ
// --------------------------------------------------------------------------
// Each ingress sends short packets to two egresses in two classes, one of
// them protected, at about half a cell per slot. Its four VOQs then hold one
// cell or none most of the time, so most grants take the last cell of their
// VOQ, often with a new cell admitted in the same cycle, and the second pick
// of a slot finds the VOQ that the first emptied.
task automatic test_voq_last();
  longint span = duration_or(8000);
  for (int i = 0; i < N; i++) begin
    longint planned = 0;
    while (planned < span) begin
      int draw = $urandom_range(99);
      int len = (draw < 70) ? $urandom_range(
          16, 1
      ) : (draw < 90) ? $urandom_range(
          64, 17
      ) : $urandom_range(
          128, 65
      );
      int gap = $urandom_range(16, 4);
      int dest = (i + 1 + $urandom_range(1)) % N;
      int cls = $urandom_range(1) ? 0 : 1 + i % 3;
      send(i, dest, cls, len, gap);
      planned += gap + (len + 15) / 16;
    end
  end
  drain();
  expect_decidable(-1, "voq_last");
  check_counters();
endtask

// --------------------------------------------------------------------------
// apb_b2b: back-to-back register accesses during traffic
// --------------------------------------------------------------------------
// Transfers run with no idle cycle between them or with one to three, in a
// random mix of reads and writes of writable, read-only and unmapped
// addresses, strobes held low, rejected values and counters. Every
// transfer must complete in its first access cycle, a counter low word
// after three wait states. Every read is checked: a register against the
// value last written, a counter low word against the events seen at the
// ports before its setup phase and up to its completion, a high word
// against zero. The writes change only values that the traffic does not
// depend on, and every register is put back at the end.
localparam int APB_CHECK_NONE = 0;
localparam int APB_CHECK_EXACT = 1;
localparam int APB_CHECK_RX_PKT = 2;
localparam int APB_CHECK_TX_CELLS = 3;
localparam int APB_WAITS_ANY = -1;

typedef struct {
  bit          write;
  logic [15:0] addr;
  logic [31:0] wdata;
  logic [3:0]  strb;
  int          idle;
  int          check;
  logic [31:0] expect_data;
  logic [31:0] mask;
  bit          expect_err;
  int          waits;
  int          port;
} apb_op_t;

logic [31:0] apb_shadow       [logic [15:0]];
int          apb_back_to_back;
int          apb_wait_states;
int          apb_counted;

function automatic apb_op_t apb_op(bit write, logic [15:0] addr, logic [31:0] wdata = 0);
  apb_op_t op;
  op.write       = write;
  op.addr        = addr;
  op.wdata       = wdata;
  op.strb        = write ? 4'hF : 4'h0;
  op.idle        = ($urandom_range(9) < 6) ? 0 : $urandom_range(3, 1);
  op.check       = APB_CHECK_NONE;
  op.expect_data = 0;
  op.mask        = 32'hFFFFFFFF;
  op.expect_err  = 1'b0;
  op.waits       = 0;
  op.port        = 0;
  return op;
endfunction

function automatic apb_op_t apb_read_shadow(logic [15:0] addr);
  apb_op_t op = apb_op(1'b0, addr);
  op.check       = APB_CHECK_EXACT;
  op.expect_data = apb_shadow[addr];
  return op;
endfunction

// A writable register with the value it reads back, or a rejected value
// that leaves it as it was
function automatic void apb_rw_ops(ref apb_op_t ops[$]);
  int             pick = $urandom_range(11);
  int             port = $urandom_range(N - 1);
  logic    [15:0] addr;
  logic    [31:0] value;
  logic    [31:0] stored;
  bit             reject = 1'b0;
  apb_op_t        op;

  case (pick)
    0: begin
      addr   = `ATQ_REG_INJ_BIT;
      value  = $urandom;
      stored = value & 32'h1FF;
    end
    1: begin
      addr   = `ATQ_REG_IRQ_ENABLE;
      value  = $urandom;
      stored = value & 32'((1 << `ATQ_IRQ_W) - 1);
    end
    2: begin
      addr   = `ATQ_REG_PMON_WINDOW;
      value  = $urandom;
      stored = value & 32'hFFFF;
      reject = stored == 0;
    end
    3: begin
      addr   = `ATQ_REG_PMON_THRESH;
      value  = $urandom;
      stored = value & 32'hFF;
      reject = stored == 0;
    end
    4: begin
      addr   = `ATQ_REG_GAP_AGE;
      value  = ($urandom_range(3) == 0) ? 32'hABCD0000 : $urandom;
      stored = value & 32'hFFFF;
      reject = stored == 0;
    end
    5: begin
      addr   = `ATQ_REG_INJ_CTRL;
      value  = $urandom & ~32'h1;
      stored = value & 32'hFFFF01F2;
    end
    6: begin
      addr  = `ATQ_REG_CLASS_WT;
      value = $urandom;
      for (int k = 0; k < 4; k++)
      if ($urandom_range(5) != 0 && value[4*k+:4] == 0) value[4*k] = 1'b1;
      stored = value & 32'hFFFF;
      reject = stored[3:0] == 0 || stored[7:4] == 0 || stored[11:8] == 0 || stored[15:12] == 0;
    end
    7: begin
      addr  = port_reg(port, `ATQ_P_CLASS_QUANTUM);
      value = $urandom;
      for (int k = 0; k < 3; k++)
      if ($urandom_range(5) != 0 && value[8*k+:8] == 0) value[8*k] = 1'b1;
      stored = value & 32'hFFFFFF;
      reject = stored[7:0] == 0 || stored[15:8] == 0 || stored[23:16] == 0;
    end
    8: begin
      addr  = port_reg(port, `ATQ_P_IN_WEIGHT_LO);
      value = $urandom;
      for (int k = 0; k < 8; k++)
      if ($urandom_range(9) != 0 && value[4*k+:4] == 0) value[4*k] = 1'b1;
      stored = value;
      for (int k = 0; k < 8; k++) reject |= value[4*k+:4] == 0;
    end
    9: begin
      // Rejected while SCHED_EN is set and while SCHED_IDLE is clear
      addr = ($urandom_range(1) == 0) ? `ATQ_REG_DEPTH : `ATQ_REG_TAU;
      value = (addr == `ATQ_REG_DEPTH) ? 32'($urandom_range(N, 1)) :
          32'(2 * $urandom_range(N / 2 - 1, 1));
      stored = value;
      reject = 1'b1;
    end
    10: begin
      // The same quota again is accepted, one more OTHER cell breaks the sum
      addr   = port_reg(port, `ATQ_P_QUOTA + 4 * $urandom_range(N - 1));
      stored = apb_shadow[addr];
      value  = $urandom_range(1) ? stored : stored + 32'h00010000;
      reject = value != stored;
    end
    default: begin
      addr   = port_reg(port, `ATQ_P_VOQ_THRESH);
      value  = 32'd64;
      stored = value;
    end
  endcase

  // A write with a strobe low is rejected
  op = apb_op(1'b1, addr, value);
  if ($urandom_range(7) == 0) begin
    op.strb = 4'($urandom_range(14));
    reject  = 1'b1;
  end
  op.expect_err = reject;
  ops.push_back(op);
  if (!reject) apb_shadow[addr] = stored;
  ops.push_back(apb_read_shadow(addr));
endfunction

function automatic void apb_fixed_ops(ref apb_op_t ops[$]);
  int      pick = $urandom_range(7);
  int      port = $urandom_range(N - 1);
  apb_op_t op;

  case (pick)
    0: begin
      op             = apb_op(1'b0, `ATQ_REG_ID);
      op.check       = APB_CHECK_EXACT;
      op.expect_data = `ATQ_ID_VALUE;
    end
    1: begin
      op             = apb_op(1'b0, `ATQ_REG_CONFIG);
      op.check       = APB_CHECK_EXACT;
      op.expect_data = 32'(N) | 32'h100;
    end
    2: begin
      // Both planes in service, none quarantined, empty bits free
      op             = apb_op(1'b0, `ATQ_REG_PLANE_STAT);
      op.check       = APB_CHECK_EXACT;
      op.expect_data = 32'h3;
      op.mask        = 32'h303;
    end
    3: begin
      // CTRL with SCHED_IDLE clear, and the status registers with nothing set
      logic [15:0] addr[6] = '{
          `ATQ_REG_CTRL,
          `ATQ_REG_IRQ_STATUS,
          `ATQ_REG_UNID_STAT,
          `ATQ_REG_OUT_FLUSH,
          `ATQ_REG_IN_FLUSH,
          `ATQ_REG_SB_COR
      };
      op             = apb_op(1'b0, addr[$urandom_range(5)]);
      op.check       = APB_CHECK_EXACT;
      op.expect_data = (op.addr == `ATQ_REG_CTRL) ? 32'h1 : 32'h0;
    end
    4: begin
      // Read-only registers and counters reject writes
      logic [15:0] addr[4] = '{
          `ATQ_REG_ID,
          `ATQ_REG_PLANE_STAT,
          counter_reg(port, `ATQ_EV_RX_PKT),
          counter_reg(port, `ATQ_EV_TX_CELLS) + 16'd4
      };
      op            = apb_op(1'b1, addr[$urandom_range(3)], $urandom);
      op.expect_err = 1'b1;
    end
    5: begin
      // Unmapped addresses
      logic [15:0] addr[5] = '{16'h003C, 16'h0064, 16'h0800, 16'h4000, port_reg(port, 8'h28)};
      op            = apb_op($urandom_range(1), addr[$urandom_range(4)], $urandom);
      op.expect_err = 1'b1;
    end
    6: begin
      // W1C and W1S registers written with no effect
      logic [15:0] addr[5] = '{
          `ATQ_REG_IRQ_STATUS,
          `ATQ_REG_UNID_STAT,
          `ATQ_REG_IN_FLUSH,
          `ATQ_REG_OUT_FLUSH,
          `ATQ_REG_SB_UNC
      };
      int k = $urandom_range(4);
      op = apb_op(1'b1, addr[k], (k < 2) ? $urandom : (k < 4) ? 32'h0 : $urandom);
      ops.push_back(op);
      op             = apb_op(1'b0, addr[k]);
      op.check       = APB_CHECK_EXACT;
      op.expect_data = 32'h0;
    end
    default: begin
      // Counters that never count in this traffic
      int index = ($urandom_range(1) == 0) ? `ATQ_EV_DROP_BASE + `ATQ_DROP_DEST : `ATQ_EV_RSQ_LATE;
      op             = apb_op(1'b0, counter_reg(port, index));
      op.check       = APB_CHECK_EXACT;
      op.expect_data = 32'h0;
      op.waits       = 3;
      ops.push_back(op);
      op             = apb_op(1'b0, counter_reg(port, index) + 16'd4);
      op.check       = APB_CHECK_EXACT;
      op.expect_data = 32'h0;
    end
  endcase
  ops.push_back(op);
endfunction

// A counter low word that counts port events, then its high word
function automatic void apb_counter_ops(ref apb_op_t ops[$]);
  int      port = $urandom_range(N - 1);
  bit      rx = $urandom_range(1);
  apb_op_t op;
  op       = apb_op(1'b0, counter_reg(port, rx ? `ATQ_EV_RX_PKT : `ATQ_EV_TX_CELLS));
  op.check = rx ? APB_CHECK_RX_PKT : APB_CHECK_TX_CELLS;
  op.port  = port;
  op.waits = 3;
  ops.push_back(op);
  op             = apb_op(1'b0, counter_reg(port, rx ? `ATQ_EV_RX_PKT : `ATQ_EV_TX_CELLS) + 16'd4);
  op.check       = APB_CHECK_EXACT;
  op.expect_data = 32'h0;
  ops.push_back(op);
endfunction

// Events seen at a port up to and including a cycle: packet ends at the
// ingress (rx) or cell ends at the egress
function automatic longint events_through(int port, bit rx, longint last);
  longint n = 0;
  if (rx) foreach (rx_last_cycles[port][k]) n += rx_last_cycles[port][k] <= last;
  else foreach (tx_cell_cycles[port][k]) n += tx_cell_cycles[port][k] <= last;
  return n;
endfunction

// Drives the transfers with the setup phase of each in the cycle after the
// completion of the one before when it has no idle cycle
task automatic apb_run(ref apb_op_t ops[$]);
  int waited;
  while (apb.busy) @(posedge clk);
  apb.busy = 1'b1;
  apb_log.delete();
  apb_log_on = 1'b1;
  @(posedge clk);
  foreach (ops[k]) begin
    if (ops[k].idle > 0) begin
      apb_if.psel    <= 1'b0;
      apb_if.penable <= 1'b0;
      repeat (ops[k].idle) @(posedge clk);
    end
    apb_if.psel    <= 1'b1;
    apb_if.penable <= 1'b0;
    apb_if.pwrite  <= ops[k].write;
    apb_if.paddr   <= ops[k].addr;
    apb_if.pwdata  <= ops[k].write ? ops[k].wdata : 32'($urandom);
    apb_if.pstrb   <= ops[k].strb;
    apb_if.pprot   <= 3'($urandom);
    @(posedge clk);
    apb_if.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (apb_if.pready !== 1'b1 && waited < 100);
    if (apb_if.pready !== 1'b1) fail($sformatf("apb_b2b: no pready for %h", ops[k].addr));
  end
  apb_if.psel    <= 1'b0;
  apb_if.penable <= 1'b0;
  cycles(2);
  apb_log_on = 1'b0;
  apb.busy   = 1'b0;
  apb.accesses += ops.size();

  if (apb_log.size() != ops.size())
    fail($sformatf("apb_b2b: %0d transfers seen for %0d driven", apb_log.size(), ops.size()));
  foreach (ops[k]) begin
    apb_xfer_t x;
    longint    lo;
    longint    hi;
    if (k >= apb_log.size()) break;
    x = apb_log[k];
    if (x.addr != ops[k].addr || x.write != ops[k].write) begin
      fail($sformatf("apb_b2b: transfer %0d seen at %h, driven at %h", k, x.addr, ops[k].addr));
      continue;
    end
    apb_back_to_back += ops[k].idle == 0;
    apb_wait_states += x.waits > 0;
    if (ops[k].waits != APB_WAITS_ANY && x.waits != ops[k].waits)
      fail($sformatf(
           "apb_b2b: %s %h completed after %0d wait states at cycle %0d, expected %0d",
           x.write ? "write" : "read",
           x.addr,
           x.waits,
           x.done_cycle,
           ops[k].waits
           ));
    if (x.slverr != ops[k].expect_err)
      fail($sformatf(
           "apb_b2b: %s %h data %h strobes %h at cycle %0d: pslverr %0d, expected %0d",
           x.write ? "write" : "read",
           x.addr,
           ops[k].wdata,
           ops[k].strb,
           x.done_cycle,
           x.slverr,
           ops[k].expect_err
           ));
    if (x.write || x.slverr) continue;
    case (ops[k].check)
      APB_CHECK_EXACT:
      if ((x.rdata & ops[k].mask) !== (ops[k].expect_data & ops[k].mask))
        fail($sformatf(
             "apb_b2b: read %h = %h at cycle %0d, expected %h under mask %h",
             x.addr,
             x.rdata,
             x.done_cycle,
             ops[k].expect_data,
             ops[k].mask
             ));
      APB_CHECK_RX_PKT, APB_CHECK_TX_CELLS: begin
        // A packet counts in the cycle after its tlast, a cell when its
        // last beat is accepted
        if (ops[k].check == APB_CHECK_RX_PKT) begin
          lo = events_through(ops[k].port, 1'b1, x.setup_cycle - 2);
          hi = events_through(ops[k].port, 1'b1, x.done_cycle);
        end else begin
          lo = events_through(ops[k].port, 1'b0, x.setup_cycle - 1);
          hi = events_through(ops[k].port, 1'b0, x.done_cycle);
        end
        apb_counted++;
        if (longint'(x.rdata) < lo || longint'(x.rdata) > hi)
          fail($sformatf(
               "apb_b2b: counter %h = %0d at cycle %0d, expected %0d to %0d",
               x.addr,
               x.rdata,
               x.done_cycle,
               lo,
               hi
               ));
      end
      default: ;
    endcase
  end
endtask

task automatic test_apb_b2b();
  longint  span = duration_or(8000);
  int      bursts = 0;
  apb_op_t ops                      [$];

  // Reset values of the registers written below
  apb_shadow.delete();
  apb_back_to_back                 = 0;
  apb_wait_states                  = 0;
  apb_counted                      = 0;
  apb_shadow[`ATQ_REG_INJ_BIT]     = 0;
  apb_shadow[`ATQ_REG_IRQ_ENABLE]  = 0;
  apb_shadow[`ATQ_REG_PMON_WINDOW] = 4096;
  apb_shadow[`ATQ_REG_PMON_THRESH] = 4;
  apb_shadow[`ATQ_REG_GAP_AGE]     = 256;
  apb_shadow[`ATQ_REG_INJ_CTRL]    = 0;
  apb_shadow[`ATQ_REG_CLASS_WT]    = 32'h2248;
  apb_shadow[`ATQ_REG_DEPTH]       = 4;
  apb_shadow[`ATQ_REG_TAU]         = 2;
  for (int p = 0; p < N; p++) begin
    apb_shadow[port_reg(p, `ATQ_P_CLASS_QUANTUM)] = 32'h00181818;
    apb_shadow[port_reg(p, `ATQ_P_IN_WEIGHT_LO)]  = 32'h11111111;
    apb_shadow[port_reg(p, `ATQ_P_VOQ_THRESH)]    = 64;
    for (int i = 0; i < N; i++)
    apb_shadow[port_reg(p, `ATQ_P_QUOTA+4*i)] = (32'(quota_other_default()) << 16) |
        32'(quota_prot_default());
  end

  edge_mon_on      = 1'b1;
  irq_low_expected = 1'b1;
  random_backpressure(70, 95);
  traffic(all_ports(), span, 0.6, 0, 25);
  cycles(200);
  while (bursts < 4 || ref_pending_unexcused() > 0 && bursts < 40) begin
    ops.delete();
    for (int k = 0; k < 60; k++) begin
      int draw = $urandom_range(9);
      if (draw < 4) apb_rw_ops(ops);
      else if (draw < 7) apb_counter_ops(ops);
      else apb_fixed_ops(ops);
    end
    apb_run(ops);
    bursts++;
    if (total_errors() > 0) break;
    cycles($urandom_range(300, 20));
  end
  $display(
      "apb_b2b: %0d bursts, %0d transfers, %0d with no idle cycle before, %0d with wait states, %0d counter reads against port events",
      bursts, apb.accesses, apb_back_to_back, apb_wait_states, apb_counted);
  if (apb_back_to_back == 0 || apb_wait_states == 0 || apb_counted == 0)
    fail("apb_b2b: a kind of transfer was not run");

  // Registers back to their reset values
  reg_write(`ATQ_REG_INJ_BIT, 32'h0);
  reg_write(`ATQ_REG_IRQ_ENABLE, 32'h0);
  reg_write(`ATQ_REG_PMON_WINDOW, 32'd4096);
  reg_write(`ATQ_REG_PMON_THRESH, 32'd4);
  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  reg_write(`ATQ_REG_INJ_CTRL, 32'h0);
  reg_write(`ATQ_REG_CLASS_WT, 32'h2248);
  for (int p = 0; p < N; p++) begin
    reg_write(port_reg(p, `ATQ_P_CLASS_QUANTUM), 32'h00181818);
    reg_write(port_reg(p, `ATQ_P_IN_WEIGHT_LO), 32'h11111111);
  end
  drain();
  irq_low_expected = 1'b0;
  edge_mon_on      = 1'b0;
  check_counters();
endtask
