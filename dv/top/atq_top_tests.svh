// ============================================================================
// atq_top_tests.svh : top-level test sequences
// ============================================================================

// --------------------------------------------------------------------------
// Common steps
// --------------------------------------------------------------------------
localparam int BIG = 32'h7FFFFFFF;
localparam real LINE_BYTES = 16.0;

function automatic longint duration_or(longint fallback);
  return (run_cycles > 0) ? run_cycles : fallback;
endfunction

function automatic logic [15:0] all_ports();
  return 16'((1 << N) - 1);
endfunction

task automatic random_backpressure(int low_pct, int high_pct);
  for (int k = 0; k < N; k++) sink[k].ready_pct = $urandom_range(high_pct, low_pct);
endtask

task automatic poll_bits(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, longint limit,
                         string what, output bit seen);
  logic   [31:0] data;
  longint        start = cycle;
  seen = 1'b0;
  while (cycle - start < limit) begin
    reg_read(addr, data);
    if ((data & mask) == value) begin
      seen = 1'b1;
      return;
    end
    cycles(20);
  end
  fail($sformatf("%s: %h & %h never read %h within %0d cycles", what, addr, mask, value, limit));
endtask

// A TAU write is accepted only once CTRL.SCHED_IDLE is set
task automatic wait_sched_idle();
  bit seen;
  poll_bits(`ATQ_REG_CTRL, 32'h3, 32'h2, 200 * N, "scheduler idle", seen);
endtask

task automatic expect_reg(logic [15:0] addr, logic [31:0] value, string what);
  logic [31:0] data;
  reg_read(addr, data);
  if (data !== value) fail($sformatf("%s: %h reads %h, expected %h", what, addr, data, value));
endtask

task automatic expect_irq_bit(int bit_index, bit value);
  logic [31:0] data;
  reg_read(`ATQ_REG_IRQ_STATUS, data);
  if (data[bit_index] !== value)
    fail($sformatf(
         "IRQ_STATUS bit %0d is %0d, expected %0d (%h)", bit_index, data[bit_index], value, data));
endtask

// Fabric and egress error counters may count on ports touched by losses
task automatic allow_fault_counters(int port);
  for (int j = 21; j <= 26; j++) ref_counter_allow(port, j, 0, BIG);
endtask

// --------------------------------------------------------------------------
// smoke: a few packets from every port
// --------------------------------------------------------------------------
task automatic test_smoke();
  for (int i = 0; i < N; i++) begin
    send(i, (i + 1) % N, 0, 64, 0);
    send(i, $urandom_range(N - 1), $urandom_range(3), $urandom_range(64, 1), $urandom_range(8));
    send(i, $urandom_range(N - 1), $urandom_range(3), $urandom_range(1536, 1), $urandom_range(8));
    send(i, i, $urandom_range(3), 1536, $urandom_range(8));
  end
  drain(50000);
  check_counters();
endtask

// --------------------------------------------------------------------------
// uniform: every class and size, sink backpressure
// --------------------------------------------------------------------------
task automatic test_uniform();
  longint span = duration_or(4000);
  random_backpressure(70, 95);
  traffic(all_ports(), span, 0.6, 0, 25);
  drain();
  check_counters();
endtask

// --------------------------------------------------------------------------
// hotspot: half of every ingress to egress 0, admission drops expected
// --------------------------------------------------------------------------
task automatic test_hotspot();
  longint span = duration_or(3000);
  traffic(all_ports(), span, 0.6, 1, 20, 0, 50);
  drain();
  check_counters();
endtask

// --------------------------------------------------------------------------
// drops: every reason of the admission table
// --------------------------------------------------------------------------
task automatic certain_drop(int port, int reason);
  if (ref_counter_lo(port, `ATQ_EV_DROP_BASE + reason) < 1)
    fail($sformatf("drop reason %0d at ingress %0d was not produced with certainty", reason, port));
endtask

task automatic test_drops();
  int                 e_full = 4;
  int                 e_class0 = N - 3;
  int                 e_class1 = N - 2;
  int                 e_voq = N - 1;
  atq_axis_pkt        pkt;
  logic        [31:0] data;
  bit                 seen;

  // Ingress disabled, also ahead of oversize
  reg_write(`ATQ_REG_IN_DISABLE, 32'h2);
  in_dis_state[1] = REF_YES;
  send(1, 0, 1, 100, 0);
  send(1, 3, 0, 1536, 2);
  send(1, 2, 2, 1700, 2);
  wait_sources_idle(5000);
  cycles(4);
  in_dis_state[1] = REF_UNKNOWN;
  reg_write(`ATQ_REG_IN_DISABLE, 32'h0);
  in_dis_state[1] = REF_NO;
  send(1, 0, 1, 100, 0);

  // Malformed tkeep, each form, and bad destination ahead of tkeep
  pkt            = make_pkt(2, 1, 1, 200, 1);
  pkt.keep_fault = atq_axis_pkt::KEEP_HOLE;
  src[2].push(pkt);
  pkt            = make_pkt(2, 1, 2, 9, 1);
  pkt.keep_fault = atq_axis_pkt::KEEP_HOLE;
  src[2].push(pkt);
  pkt            = make_pkt(2, 3, 3, 77, 1);
  pkt.keep_fault = atq_axis_pkt::KEEP_GAPPED_LAST;
  src[2].push(pkt);
  pkt            = make_pkt(2, 3, 0, 48, 1);
  pkt.keep_fault = atq_axis_pkt::KEEP_EMPTY_LAST;
  src[2].push(pkt);
  send(2, 1, 1, 200, 1);
  if (N < 16) begin
    send(2, N, 1, 64, 1);
    send(2, 15, 0, 700, 1);
    pkt            = make_pkt(2, N + 1, 1, 300, 1);
    pkt.keep_fault = atq_axis_pkt::KEEP_HOLE;
    src[2].push(pkt);
    send(2, 1, 1, 20, 1);
  end

  // Oversize, and the largest legal packet
  send(3, 0, 1, 1537, 0);
  send(3, 1, 2, 2048, 3);
  send(3, 2, 0, 1600, 3);
  send(3, 1, 2, 1536, 3);
  wait_sources_idle(5000);

  // Egress disabled
  reg_write(`ATQ_REG_OUT_DISABLE, 32'h4);
  out_dis_state[2] = REF_YES;
  send(3, 2, 1, 300, 0);
  send(0, 2, 0, 64, 0);
  send(5, 2, 3, 1000, 0);
  wait_sources_idle(5000);
  cycles(4);
  out_dis_state[2] = REF_UNKNOWN;
  reg_write(`ATQ_REG_OUT_DISABLE, 32'h0);
  out_dis_state[2] = REF_NO;
  send(3, 2, 1, 300, 0);
  drain(50000);

  // Thresholds and buffer full with the scheduler stopped, so that no cell
  // leaves the ingress and the queued cells are the admitted cells. Held
  // sinks alone leave the queues unknown by up to the credit quota.
  reg_write(`ATQ_REG_CTRL, 32'h0);
  ref_set_sched_en(0);
  set_voq_thresh(5, 60);
  set_class_thresh(6, 2, 100);
  set_voq_thresh(7, 2047);
  for (int c = 0; c < 4; c++) set_class_thresh(7, c, 2047);
  for (int k = 0; k < 10; k++) send(5, e_voq, 3, 1536, 0);
  for (int k = 0; k < 14; k++) send(6, (k % 2) ? e_class1 : e_class0, 2, 1536, 0);
  for (int k = 0; k < 50; k++) send(7, e_full, 1 + k % 3, 1536, 0);
  wait_sources_idle(20000);
  cycles(50);
  reg_write(`ATQ_REG_CTRL, 32'h1);
  ref_set_sched_en(1);
  drain();

  // Egress flush with a stalled packet on the wire
  for (int k = 0; k < 6; k++) send(0, 3, 1, 1536, 0);
  begin
    longint start = cycle;
    while (!sink[3].mid_packet() && cycle - start < 20000) @(posedge clk);
  end
  cycles($urandom_range(20));
  sink[3].hold = 1'b1;
  wait_sources_idle(10000);
  cycles(500);
  if (!sink[3].mid_packet()) fail("no packet on the wire of egress 3 before the flush");
  ref_flush_egress(3);
  allow_fault_counters(3);
  src[4].defer = 1'b1;
  reg_write(`ATQ_REG_OUT_FLUSH, 32'h8);
  send(4, 3, 1, 64, 0);
  send(4, 3, 2, 16, 0);
  wait_sources_idle(1000);
  reg_read(`ATQ_REG_OUT_FLUSH, data);
  src[4].release_deferred(data[3] ? REF_YES : REF_UNKNOWN);
  if (!data[3]) $display("NOTE egress flush ended before the packets under test");
  sink[3].hold = 1'b0;
  poll_bits(`ATQ_REG_OUT_FLUSH, 32'h8, 32'h0, 50000, "egress flush", seen);
  expect_irq_bit(`ATQ_IRQ_FLUSH_DONE, 1'b1);
  reg_write(`ATQ_REG_IRQ_STATUS, 32'(1 << `ATQ_IRQ_FLUSH_DONE));
  send(0, 3, 1, 500, 0);
  send(4, 3, 2, 64, 0);
  drain();

  certain_drop(1, `ATQ_DROP_IN_DIS);
  certain_drop(2, `ATQ_DROP_TKEEP);
  if (N < 16) certain_drop(2, `ATQ_DROP_DEST);
  certain_drop(3, `ATQ_DROP_OVERSIZE);
  certain_drop(3, `ATQ_DROP_OUT_DIS);
  certain_drop(4, `ATQ_DROP_FLUSH);
  certain_drop(5, `ATQ_DROP_VOQ);
  certain_drop(6, `ATQ_DROP_CLASS);
  certain_drop(7, `ATQ_DROP_FULL);
  check_counters();
endtask

// --------------------------------------------------------------------------
// drop_order: one packet over a threshold that also finds the buffer full
// --------------------------------------------------------------------------
// The scheduler is stopped, so no cell leaves the ingress and the model
// knows the queued cells exactly. Ingress p fills 1,008 cells of its buffer
// in one VOQ with both thresholds at their largest, and then VOQ_THRESH is
// lowered to 24. A full-size packet of that VOQ exceeds VOQ_THRESH and
// finds only 16 free places, and a one-cell packet of it fits but exceeds
// VOQ_THRESH. With CLASS_THRESH of the class then lowered below the queued
// cells, a one-cell packet exceeds both thresholds. A one-cell packet to
// another egress is admitted.
task automatic test_drop_order();
  int p = 5;
  int e = 2;
  int e_other = N - 1;

  reg_write(`ATQ_REG_CTRL, 32'h0);
  ref_set_sched_en(0);
  set_voq_thresh(p, 2047);
  for (int c = 0; c < 4; c++) set_class_thresh(p, c, 2047);
  for (int k = 0; k < 42; k++) send(p, e, 1, 1536, 0);
  wait_sources_idle(20000);
  cycles(50);

  // Buffer full with the VOQ threshold, then the VOQ threshold alone
  set_voq_thresh(p, 24);
  send(p, e, 1, 1536, 0);
  send(p, e, 1, 64, 0);
  wait_sources_idle(5000);
  cycles(20);
  certain_drop(p, `ATQ_DROP_FULL);
  certain_drop(p, `ATQ_DROP_VOQ);

  // Class threshold with the VOQ threshold, and an admitted packet
  set_class_thresh(p, 1, 1000);
  send(p, e, 1, 64, 0);
  send(p, e_other, 2, 64, 0);
  wait_sources_idle(5000);
  cycles(20);
  certain_drop(p, `ATQ_DROP_CLASS);

  reg_write(`ATQ_REG_CTRL, 32'h1);
  ref_set_sched_en(1);
  set_voq_thresh(p, 64);
  for (int c = 0; c < 4; c++) set_class_thresh(p, c, 256);
  drain();
  check_counters();
endtask

// --------------------------------------------------------------------------
// regs: reset values, access types, rejected values and W1C
// --------------------------------------------------------------------------
task automatic test_regs();
  logic [31:0] quota_rst = (N == 16) ? 32'h0024001C : 32'h00500030;
  logic [31:0] weight_hi = (N == 16) ? 32'h11111111 : 32'h0;
  logic [31:0] port_mask = 32'((1 << N) - 1);
  bit          seen;

  // Reset values
  apb.read_expect(`ATQ_REG_ID, `ATQ_ID_VALUE);
  apb.read_expect(`ATQ_REG_CONFIG, 32'(N) | 32'h100);
  apb.read_expect(`ATQ_REG_CTRL, 32'h1);
  apb.read_expect(`ATQ_REG_TAU, 32'd2);
  apb.read_expect(`ATQ_REG_DEPTH, 32'd4);
  apb.read_expect(`ATQ_REG_CLASS_WT, 32'h2248);
  apb.read_expect(`ATQ_REG_PLANE_CTRL, 32'h3);
  apb.read_expect(`ATQ_REG_PLANE_STAT, 32'h33);
  apb.read_expect(`ATQ_REG_AGING, 32'd16);
  apb.read_expect(`ATQ_REG_LAG, 32'd2);
  apb.read_expect(`ATQ_REG_GAP_AGE, 32'd256);
  apb.read_expect(`ATQ_REG_INJ_CTRL, 32'h0);
  apb.read_expect(`ATQ_REG_INJ_BIT, 32'h0);
  apb.read_expect(`ATQ_REG_IRQ_STATUS, 32'h0);
  apb.read_expect(`ATQ_REG_IRQ_ENABLE, 32'h0);
  apb.read_expect(`ATQ_REG_IN_DISABLE, 32'h0);
  apb.read_expect(`ATQ_REG_OUT_DISABLE, 32'h0);
  apb.read_expect(`ATQ_REG_IN_FLUSH, 32'h0);
  apb.read_expect(`ATQ_REG_OUT_FLUSH, 32'h0);
  apb.read_expect(`ATQ_REG_PMON_WINDOW, 32'd4096);
  apb.read_expect(`ATQ_REG_PMON_THRESH, 32'd4);
  apb.read_expect(`ATQ_REG_SB_COR, 32'h0);
  apb.read_expect(`ATQ_REG_SB_UNC, 32'h0);
  apb.read_expect(`ATQ_REG_UNID_STAT, 32'h0);
  for (int p = 0; p < N; p++) begin
    apb.read_expect(port_reg(p, `ATQ_P_VOQ_THRESH), 32'd64);
    for (int c = 0; c < 4; c++) apb.read_expect(port_reg(p, `ATQ_P_CLASS_THRESH + 4 * c), 32'd256);
    apb.read_expect(port_reg(p, `ATQ_P_PROT_BUCKET), 32'h0C000280);
    apb.read_expect(port_reg(p, `ATQ_P_SHAPER), 32'h0C000500);
    apb.read_expect(port_reg(p, `ATQ_P_CLASS_QUANTUM), 32'h00181818);
    apb.read_expect(port_reg(p, `ATQ_P_IN_WEIGHT_LO), 32'h11111111);
    apb.read_expect(port_reg(p, `ATQ_P_IN_WEIGHT_HI), weight_hi);
    for (int i = 0; i < N; i++) apb.read_expect(port_reg(p, `ATQ_P_QUOTA + 4 * i), quota_rst);
  end
  if (irq !== 1'b0) fail("irq high out of reset");

  // Unmapped addresses
  apb.read_expect(16'h003C, 0, 1'b1);
  apb.read_expect(16'h0064, 0, 1'b1);
  apb.read_expect(16'h0800, 0, 1'b1);
  apb.write_expect(16'h0064, 32'h1, 1'b1);
  apb.read_expect(port_reg(0, 8'h28), 0, 1'b1);
  apb.read_expect(port_reg(N - 1, 8'h3C), 0, 1'b1);
  apb.write_expect(port_reg(1, 8'h30), 32'h1, 1'b1);
  if (N < 16) begin
    apb.read_expect(port_reg(N, `ATQ_P_VOQ_THRESH), 0, 1'b1);
    apb.read_expect(port_reg(0, `ATQ_P_QUOTA + 4 * N), 0, 1'b1);
    apb.read_expect(counter_reg(N, 0), 0, 1'b1);
  end
  apb.read_expect(counter_reg(N, 0), 0, 1'b1);
  apb.read_expect(counter_reg(0, `ATQ_EV_W), 0, 1'b1);
  apb.read_expect(counter_reg(N - 1, `ATQ_CNT_PER_PORT - 1) + 16'd4, 0, 1'b1);
  apb.read_expect(16'h4000, 0, 1'b1);

  // Counters 38 and 39 have no event and read zero
  for (int p = 0; p < N; p++)
    for (int j = `ATQ_EV_RASM_FLUSH + 1; j < `ATQ_EV_W; j++) begin
      apb.read_expect(counter_reg(p, j), 32'h0);
      apb.read_expect(counter_reg(p, j) + 16'd4, 32'h0);
    end

  // Read-only registers and counters
  apb.write_expect(`ATQ_REG_ID, 32'h0, 1'b1);
  apb.write_expect(`ATQ_REG_CONFIG, 32'h0, 1'b1);
  apb.write_expect(`ATQ_REG_PLANE_STAT, 32'h0, 1'b1);
  apb.write_expect(counter_reg(0, `ATQ_EV_RX_PKT), 32'h5, 1'b1);
  apb.write_expect(counter_reg(N - 1, 0) + 16'd4, 32'h5, 1'b1);
  apb.read_expect(`ATQ_REG_ID, `ATQ_ID_VALUE);
  apb.read_expect(counter_reg(0, `ATQ_EV_RX_PKT), 32'h0);

  // Strobes
  apb.write_expect(`ATQ_REG_AGING, 32'd40, 1'b1, 4'b1110);
  apb.write_expect(`ATQ_REG_AGING, 32'd40, 1'b1, 4'b0111);
  apb.write_expect(`ATQ_REG_AGING, 32'd40, 1'b1, 4'b0000);
  apb.read_expect(`ATQ_REG_AGING, 32'd16);

  // Writable fields and unlisted bits
  apb.write_expect(`ATQ_REG_AGING, 32'hFFFFFF13, 1'b0);
  apb.read_expect(`ATQ_REG_AGING, 32'h13);
  apb.write_expect(`ATQ_REG_AGING, 32'hFFFFFF80, 1'b0);
  apb.read_expect(`ATQ_REG_AGING, 32'd20);
  apb.write_expect(`ATQ_REG_LAG, 32'hFFFFFFF5, 1'b0);
  apb.read_expect(`ATQ_REG_LAG, 32'h5);
  apb.write_expect(`ATQ_REG_GAP_AGE, 32'hFFFF1234, 1'b0);
  apb.read_expect(`ATQ_REG_GAP_AGE, 32'h1234);
  apb.write_expect(`ATQ_REG_INJ_BIT, 32'hFFFFFF55, 1'b0);
  apb.read_expect(`ATQ_REG_INJ_BIT, 32'h155);
  apb.write_expect(`ATQ_REG_INJ_CTRL, 32'hFFFFFFFE, 1'b0);
  apb.read_expect(`ATQ_REG_INJ_CTRL, 32'hFFFF01F2);
  apb.write_expect(`ATQ_REG_INJ_CTRL, 32'h0, 1'b0);
  apb.write_expect(`ATQ_REG_IRQ_ENABLE, 32'hFFFFFFFF, 1'b0);
  apb.read_expect(`ATQ_REG_IRQ_ENABLE, 32'((1 << `ATQ_IRQ_W) - 1));
  apb.write_expect(`ATQ_REG_IRQ_ENABLE, 32'h0, 1'b0);
  apb.write_expect(`ATQ_REG_IN_DISABLE, 32'hFFFFFFFF, 1'b0);
  apb.read_expect(`ATQ_REG_IN_DISABLE, port_mask);
  apb.write_expect(`ATQ_REG_IN_DISABLE, 32'h0, 1'b0);
  apb.write_expect(`ATQ_REG_OUT_DISABLE, 32'hFFFFFFFF, 1'b0);
  apb.read_expect(`ATQ_REG_OUT_DISABLE, port_mask);
  apb.write_expect(`ATQ_REG_OUT_DISABLE, 32'h0, 1'b0);
  apb.write_expect(`ATQ_REG_PMON_WINDOW, 32'hABCD0123, 1'b0);
  apb.read_expect(`ATQ_REG_PMON_WINDOW, 32'h0123);
  apb.write_expect(`ATQ_REG_PMON_THRESH, 32'hFFFFFF07, 1'b0);
  apb.read_expect(`ATQ_REG_PMON_THRESH, 32'h07);
  apb.write_expect(port_reg(1, `ATQ_P_VOQ_THRESH), 32'hFFFFF123, 1'b0);
  apb.read_expect(port_reg(1, `ATQ_P_VOQ_THRESH), 32'h123);
  apb.write_expect(port_reg(1, `ATQ_P_CLASS_THRESH + 8), 32'hFFFFF456, 1'b0);
  apb.read_expect(port_reg(1, `ATQ_P_CLASS_THRESH + 8), 32'h456);
  apb.write_expect(port_reg(2, `ATQ_P_PROT_BUCKET), 32'hFFFFFFFF, 1'b0);
  apb.read_expect(port_reg(2, `ATQ_P_PROT_BUCKET), 32'hFFFF0FFF);
  apb.write_expect(port_reg(2, `ATQ_P_SHAPER), 32'hFFFFFFFF, 1'b0);
  apb.read_expect(port_reg(2, `ATQ_P_SHAPER), 32'hFFFF0FFF);
  apb.write_expect(port_reg(2, `ATQ_P_CLASS_QUANTUM), 32'hFF030201, 1'b0);
  apb.read_expect(port_reg(2, `ATQ_P_CLASS_QUANTUM), 32'h00030201);
  apb.write_expect(port_reg(2, `ATQ_P_IN_WEIGHT_LO), 32'h87654321, 1'b0);
  apb.read_expect(port_reg(2, `ATQ_P_IN_WEIGHT_LO), 32'h87654321);
  if (N < 16) begin
    apb.write_expect(port_reg(2, `ATQ_P_IN_WEIGHT_HI), 32'h22222222, 1'b0);
    apb.read_expect(port_reg(2, `ATQ_P_IN_WEIGHT_HI), 32'h0);
  end

  // Rejected values leave the register as it was
  apb.write_expect(`ATQ_REG_TAU, 32'd4, 1'b1);
  apb.write_expect(`ATQ_REG_DEPTH, 32'd2, 1'b1);
  apb.read_expect(`ATQ_REG_TAU, 32'd2);
  apb.read_expect(`ATQ_REG_DEPTH, 32'd4);
  apb.write_expect(`ATQ_REG_CTRL, 32'h0, 1'b0);
  apb.write_expect(`ATQ_REG_TAU, 32'd3, 1'b1);
  apb.write_expect(`ATQ_REG_TAU, 32'd0, 1'b1);
  apb.write_expect(`ATQ_REG_TAU, 32'(N), 1'b1);
  apb.read_expect(`ATQ_REG_TAU, 32'd2);
  apb.write_expect(`ATQ_REG_TAU, 32'(N - 2), 1'b0);
  apb.read_expect(`ATQ_REG_TAU, 32'(N - 2));
  apb.write_expect(`ATQ_REG_TAU, 32'd2, 1'b0);
  apb.write_expect(`ATQ_REG_DEPTH, 32'd0, 1'b1);
  apb.write_expect(`ATQ_REG_DEPTH, 32'(N + 1), 1'b1);
  apb.read_expect(`ATQ_REG_DEPTH, 32'd4);
  apb.write_expect(`ATQ_REG_DEPTH, 32'(N), 1'b0);
  apb.read_expect(`ATQ_REG_DEPTH, 32'(N));
  apb.write_expect(`ATQ_REG_DEPTH, 32'd1, 1'b0);
  apb.write_expect(`ATQ_REG_DEPTH, 32'd4, 1'b0);
  apb.write_expect(`ATQ_REG_CTRL, 32'hFFFFFFFF, 1'b0);
  apb.read_expect(`ATQ_REG_CTRL, 32'h1);
  apb.write_expect(`ATQ_REG_CLASS_WT, 32'h2208, 1'b1);
  apb.write_expect(`ATQ_REG_CLASS_WT, 32'h0248, 1'b1);
  apb.read_expect(`ATQ_REG_CLASS_WT, 32'h2248);
  apb.write_expect(`ATQ_REG_CLASS_WT, 32'h1111, 1'b0);
  apb.read_expect(`ATQ_REG_CLASS_WT, 32'h1111);
  apb.write_expect(`ATQ_REG_CLASS_WT, 32'h2248, 1'b0);
  apb.write_expect(`ATQ_REG_PLANE_CTRL, 32'h0, 1'b1);
  apb.read_expect(`ATQ_REG_PLANE_CTRL, 32'h3);
  apb.write_expect(port_reg(3, `ATQ_P_CLASS_QUANTUM), 32'h00180018, 1'b1);
  apb.read_expect(port_reg(3, `ATQ_P_CLASS_QUANTUM), 32'h00181818);
  apb.write_expect(port_reg(3, `ATQ_P_IN_WEIGHT_LO), 32'h11110111, 1'b1);
  apb.read_expect(port_reg(3, `ATQ_P_IN_WEIGHT_LO), 32'h11111111);

  // Quota limits: PROT at least 25, OTHER at least 24, each at most
  // 1024/N, and the sum over the ingresses of one egress at most 1024
  apb.write_expect(port_reg(4, `ATQ_P_QUOTA), 32'h00240018, 1'b1);
  apb.write_expect(port_reg(4, `ATQ_P_QUOTA), 32'h00170019, 1'b1);
  apb.write_expect(port_reg(4, `ATQ_P_QUOTA), 32'(1024 / N + 1), 1'b1);
  apb.read_expect(port_reg(4, `ATQ_P_QUOTA), quota_rst);
  apb.write_expect(port_reg(4, `ATQ_P_QUOTA + 4), quota_rst + 32'h1, 1'b1);
  apb.write_expect(port_reg(4, `ATQ_P_QUOTA + 4), quota_rst - 32'h1, 1'b0);
  apb.read_expect(port_reg(4, `ATQ_P_QUOTA + 4), quota_rst - 32'h1);
  apb.write_expect(port_reg(4, `ATQ_P_QUOTA + 8), quota_rst + 32'h1, 1'b0);
  apb.read_expect(port_reg(4, `ATQ_P_QUOTA + 8), quota_rst + 32'h1);
  apb.write_expect(port_reg(4, `ATQ_P_QUOTA + 8), quota_rst + 32'h2, 1'b1);
  apb.write_expect(port_reg(4, `ATQ_P_QUOTA + 8), quota_rst, 1'b0);
  apb.write_expect(port_reg(4, `ATQ_P_QUOTA + 4), quota_rst, 1'b0);

  // UNID_STAT is write-one-to-clear and no hardware set has happened
  apb.write_expect(`ATQ_REG_UNID_STAT, 32'hFFFFFFFF, 1'b0);
  apb.read_expect(`ATQ_REG_UNID_STAT, 32'h0);
  apb.write_expect(counter_reg(0, `ATQ_EV_LAG_DROP), 32'h1, 1'b1);

  // Write-to-clear sideband counters
  apb.write_expect(`ATQ_REG_SB_COR, 32'h0, 1'b0);
  apb.read_expect(`ATQ_REG_SB_COR, 32'h0);
  apb.write_expect(`ATQ_REG_SB_UNC, 32'hFFFFFFFF, 1'b0);
  apb.read_expect(`ATQ_REG_SB_UNC, 32'h0);

  // Flush completion, W1C and the interrupt line
  apb.write_expect(`ATQ_REG_OUT_FLUSH, 32'h1, 1'b0);
  poll_bits(`ATQ_REG_OUT_FLUSH, 32'h1, 32'h0, 5000, "egress flush", seen);
  expect_irq_bit(`ATQ_IRQ_FLUSH_DONE, 1'b1);
  if (irq !== 1'b0) fail("irq high with no enable");
  apb.write_expect(`ATQ_REG_IRQ_ENABLE, 32'(1 << `ATQ_IRQ_FLUSH_DONE), 1'b0);
  cycles(2);
  if (irq !== 1'b1) fail("irq low with an enabled status bit");
  apb.write_expect(`ATQ_REG_IRQ_STATUS, 32'h0, 1'b0);
  expect_irq_bit(`ATQ_IRQ_FLUSH_DONE, 1'b1);
  apb.write_expect(`ATQ_REG_IRQ_STATUS, 32'(1 << `ATQ_IRQ_FLUSH_DONE), 1'b0);
  expect_irq_bit(`ATQ_IRQ_FLUSH_DONE, 1'b0);
  cycles(2);
  if (irq !== 1'b0) fail("irq high after W1C");
  apb.write_expect(`ATQ_REG_IN_FLUSH, 32'(1 << (N - 1)), 1'b0);
  poll_bits(`ATQ_REG_IN_FLUSH, 32'(1 << (N - 1)), 32'h0, 5000, "ingress flush", seen);
  expect_irq_bit(`ATQ_IRQ_FLUSH_DONE, 1'b1);
  cycles(2);
  if (irq !== 1'b1) fail("irq low after the ingress flush");
  apb.write_expect(`ATQ_REG_IRQ_STATUS, 32'hFFFFFFFF, 1'b0);
  apb.write_expect(`ATQ_REG_IRQ_ENABLE, 32'h0, 1'b0);

  // Plane control and status
  apb.write_expect(`ATQ_REG_PLANE_CTRL, 32'h1, 1'b0);
  cycles(10);
  poll_bits(`ATQ_REG_PLANE_STAT, 32'h23, 32'h21, 2000, "plane 1 out of service", seen);
  apb.write_expect(`ATQ_REG_PLANE_CTRL, 32'h3, 1'b0);
  cycles(10);
  apb.read_expect(`ATQ_REG_PLANE_STAT, 32'h33);
  apb.write_expect(`ATQ_REG_IRQ_STATUS, 32'hFFFFFFFF, 1'b0);

  // Put the defaults back and pass traffic
  apb.write_expect(`ATQ_REG_AGING, 32'd16, 1'b0);
  apb.write_expect(`ATQ_REG_LAG, 32'd2, 1'b0);
  apb.write_expect(`ATQ_REG_GAP_AGE, 32'd256, 1'b0);
  apb.write_expect(`ATQ_REG_INJ_BIT, 32'd0, 1'b0);
  apb.write_expect(`ATQ_REG_PMON_WINDOW, 32'd4096, 1'b0);
  apb.write_expect(`ATQ_REG_PMON_THRESH, 32'd4, 1'b0);
  apb.write_expect(port_reg(1, `ATQ_P_VOQ_THRESH), 32'd64, 1'b0);
  apb.write_expect(port_reg(1, `ATQ_P_CLASS_THRESH + 8), 32'd256, 1'b0);
  apb.write_expect(port_reg(2, `ATQ_P_PROT_BUCKET), 32'h0C000280, 1'b0);
  apb.write_expect(port_reg(2, `ATQ_P_SHAPER), 32'h0C000500, 1'b0);
  apb.write_expect(port_reg(2, `ATQ_P_CLASS_QUANTUM), 32'h00181818, 1'b0);
  apb.write_expect(port_reg(2, `ATQ_P_IN_WEIGHT_LO), 32'h11111111, 1'b0);
  test_smoke();
endtask

// --------------------------------------------------------------------------
// counters: every counter after mixed traffic with drops
// --------------------------------------------------------------------------
task automatic test_counters();
  atq_axis_pkt pkt;
  for (int i = 0; i < N; i++) begin
    for (int k = 0; k < 24; k++) begin
      int draw = $urandom_range(99);
      pkt = make_pkt(i, $urandom_range(N - 1), $urandom_range(3), draw_len(3), $urandom_range(40));
      if (draw < 6) pkt.keep_fault = atq_axis_pkt::KEEP_GAPPED_LAST;
      else if (draw < 10) pkt.fill($urandom_range(2000, 1537));
      src[i].push(pkt);
    end
  end
  drain();
  check_counters();
endtask

// --------------------------------------------------------------------------
// reset: reset in mid-traffic, then a transfer and an APB access in the
// first cycle after the internal reset ends
// --------------------------------------------------------------------------
task automatic reset_with_first_access(int length, bit apb_write);
  logic   [ 31:0] data;
  bit             slverr;
  longint         rise;
  longint         first_accept = -1;
  logic   [N-1:0] first_ready;
  logic   [N-1:0] first_valid;

  @(negedge clk);
  rst_n = 1'b0;
  repeat (2) @(negedge clk);
  model_reset();
  for (int i = 0; i < N; i++) send(i, $urandom_range(N - 1), $urandom_range(3), draw_len(0), 0);
  repeat (length) @(negedge clk);
  rst_n = 1'b1;
  rise  = cycle + 1;
  fork
    begin
      if (apb_write) begin
        apb.write(`ATQ_REG_AGING, 32'd19, slverr);
        if (slverr) fail("pslverr on the first write after reset");
        apb.read_expect(`ATQ_REG_AGING, 32'd19);
        apb.write_expect(`ATQ_REG_AGING, 32'd16, 1'b0);
      end else begin
        apb.read(`ATQ_REG_ID, data, slverr);
        if (slverr || data !== `ATQ_ID_VALUE)
          fail($sformatf("first read after reset: %h err %0d", data, slverr));
      end
    end
    begin
      while (s_axis_tready === '0 && cycle - rise < 50) @(posedge clk);
      first_accept = cycle;
      first_ready  = s_axis_tready;
      first_valid  = s_axis_tvalid;
    end
  join
  $display("tready first high at rising edge %0d with rst_n high", first_accept - rise + 2);

  // The APB access waiting since reset completes in the same first cycle
  cycles(2);
  if (check_first_apb && pready_cycle != slot0_cycle)
    fail($sformatf(
         "first APB access completed at cycle %0d, tready first high at cycle %0d",
         pready_cycle,
         slot0_cycle
         ));

  // The ports are judged in that first cycle, because a short packet can
  // be over before the APB access completes
  for (int i = 0; i < N; i++)
    if (first_ready[i] !== 1'b1 || first_valid[i] !== 1'b1)
      fail($sformatf(
           "ingress %0d: tready %b tvalid %b in the first cycle after reset",
           i,
           first_ready[i],
           first_valid[i]
           ));
endtask

bit check_first_apb;

task automatic test_reset_first_apb();
  check_first_apb = 1'b1;
  test_reset();
endtask

task automatic test_reset();
  longint span = duration_or(3000);
  random_backpressure(80, 100);
  traffic(all_ports(), span, 0.7, 0, 25);
  cycles($urandom_range(span / 2, span / 4));
  reset_with_first_access($urandom_range(12, 1), 1'b0);
  random_backpressure(80, 100);
  traffic(all_ports(), span / 2, 0.7, 0, 25);
  cycles($urandom_range(span / 4, 50));
  reset_with_first_access($urandom_range(3, 1), 1'b1);
  traffic(all_ports(), span / 2, 0.5, 0, 25);
  drain();
  check_counters();
endtask

// --------------------------------------------------------------------------
// crc: one corrupted unprotected cell, the flow recovers after GAP_AGE
// --------------------------------------------------------------------------
task automatic inject_one(int ingress, int egress, int cls, int len, int count);
  bit seen;
  ref_allow_flow_loss(ingress, egress, cls, 1);
  reg_write(`ATQ_REG_INJ_BIT, 32'($urandom_range(511)));
  reg_write(`ATQ_REG_INJ_CTRL, (32'h1 << 16) | 32'(ingress << 4) | 32'h1);
  for (int k = 0; k < count; k++) send(ingress, egress, cls, len, 40 + $urandom_range(20));
  wait_sources_idle(100000);
  poll_bits(`ATQ_REG_INJ_CTRL, 32'hFFFF0001, 32'h0, 5000, "injection done", seen);
  drain();
endtask

task automatic test_crc();
  int          a = 1;
  int          b = 2;
  int          c = 3;
  int          d = 4;
  logic [31:0] data;

  reg_write(`ATQ_REG_GAP_AGE, 32'd32);

  // Single-cell packets, every cell is a last cell
  inject_one(a, b, 1, 64, 30);
  if (ref_lost_count() != 1)
    fail($sformatf("%0d packets lost after one corrupted cell, expected 1", ref_lost_count()));
  expect_irq_bit(`ATQ_IRQ_GAP, 1'b1);
  expect_irq_bit(`ATQ_IRQ_PLANE0_ERR, 1'b0);

  // Three-cell packets, whichever cell is hit
  inject_one(c, d, 2, 192, 30);
  if (ref_lost_count() != 2)
    fail($sformatf("%0d packets lost after two corrupted cells, expected 2", ref_lost_count()));

  ref_counter_allow(b, `ATQ_EV_OUT_ERR_P0, 1, 1);
  ref_counter_allow(b, `ATQ_EV_RSQ_FAILED, 1, 1);
  ref_counter_allow(b, `ATQ_EV_RSQ_GAP, 1, 1);
  ref_counter_allow(d, `ATQ_EV_OUT_ERR_P0, 1, 1);
  ref_counter_allow(d, `ATQ_EV_RSQ_FAILED, 1, 1);
  ref_counter_allow(d, `ATQ_EV_RSQ_GAP, 1, 1);
  ref_counter_allow(d, `ATQ_EV_RASM_DISC, 0, 2);
  check_counters();
  reg_read(`ATQ_REG_PLANE_STAT, data);
  if (data[1:0] != 2'b11) fail($sformatf("a plane left service after one error: %h", data));
endtask

// --------------------------------------------------------------------------
// late_window: a cell one window ahead moves the window
// --------------------------------------------------------------------------
// Flow (a, e, 1) has an OTHER quota of SEQ_WINDOW, and its first cell, a
// packet of its own, fails its outlet check. The returned credit lets
// cell SEQ_WINDOW enter while cells 1 to SEQ_WINDOW - 1 are held, so that
// cell moves the window. The expected number becomes 1, no held cell lies
// below it, and the held cells leave in order with the forcing cell after
// them. GAP_AGE is raised so that the timer cannot declare the gap first.
// The model follows every outlet cell of the flow. With the cells leaving
// the planes in order, the packet of cell 0 is the only loss and no cell
// is late.
task automatic test_late_window();
  int     a = 1;
  int     e = 2;
  int     window = 1024 / N;
  longint late;

  reg_write(`ATQ_REG_GAP_AGE, 32'd4000);
  raise_quotas(16'(1 << a), e, window);
  set_voq_thresh(a, 1023);
  set_class_thresh(a, 1, 1023);
  allow_fault_counters(e);
  ref_rsq_track(a, e, 1);
  rsq_fail_src  = a;
  rsq_fail_dest = e;
  rsq_start();

  // Cell 0 alone, so that no later cell of the flow can be the one flipped
  arm_flip(a, e, 1'b0, 22'h0, 128'h100);
  send(a, e, 1, 64, 0);
  wait_flip(1, 20000, "late_window");
  for (int k = 0; k < 8; k++) send(a, e, 1, 1536, 0);
  drain();
  rsq_stop();
  rsq_expect_counters(e);
  check_counters();
  rsq_report("late_window", e);

  read_count(e, `ATQ_EV_RSQ_LATE, late);
  $display("late_window: window %0d, RSQ_LATE %0d, packets lost %0d", window, late,
           ref_lost_count());
  if (ref_rsq_forced(e) != 1)
    fail($sformatf("late_window: %0d window moves, the stimulus needs one", ref_rsq_forced(e)));
  if (ref_rsq_failed(e) != 1)
    fail($sformatf("late_window: %0d failed cells, the stimulus needs one", ref_rsq_failed(e)));
  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  restore_quotas(16'(1 << a), e);
endtask

// --------------------------------------------------------------------------
// plane: each plane taken out of service in mid-traffic, then re-admitted
// --------------------------------------------------------------------------
task automatic take_plane_out(int plane);
  logic [31:0] data;
  bit          seen;
  reg_write(`ATQ_REG_PLANE_CTRL, 32'(plane == 0 ? 2 : 1));
  cycles(12);
  reg_read(`ATQ_REG_PLANE_STAT, data);
  if (data[1:0] != 2'(plane == 0 ? 2 : 1))
    fail($sformatf("PLANE_STAT %h after plane %0d left service", data, plane));
  poll_bits(`ATQ_REG_PLANE_STAT, 32'(1 << (4 + plane)), 32'(1 << (4 + plane)), 20000,
            "plane drained", seen);
  expect_irq_bit(`ATQ_IRQ_PLANE0_DRN + plane, 1'b1);
  cycles(800);
  reg_write(`ATQ_REG_PLANE_CTRL, 32'h3);
  cycles(12);
  reg_read(`ATQ_REG_PLANE_STAT, data);
  if (data[1:0] != 2'b11) fail($sformatf("PLANE_STAT %h after re-admission", data));
  reg_write(`ATQ_REG_IRQ_STATUS, 32'hFFFFFFFF);
endtask

task automatic test_plane();
  longint span = duration_or(6000);
  traffic(all_ports(), span, 0.6, 0, 30);
  cycles(span / 6);
  take_plane_out(1);
  cycles(span / 6);
  take_plane_out(0);
  drain();
  check_counters();
endtask

// --------------------------------------------------------------------------
// gap_hold: flows held far past GAP_AGE lose nothing
// --------------------------------------------------------------------------
task automatic test_gap_hold();
  longint span = duration_or(5000);
  reg_write(`ATQ_REG_GAP_AGE, 32'd1);
  sink[2].hold = 1'b1;
  random_backpressure(60, 100);
  sink[2].hold = 1'b1;
  traffic(all_ports(), span, 0.8, 0, 30);
  cycles(span * 2 / 3);
  sink[2].hold = 1'b0;
  drain();
  check_counters();
endtask

// --------------------------------------------------------------------------
// shaped: a slow egress with a class-2 backlog keeps protected traffic going
// --------------------------------------------------------------------------
task automatic test_shaped();
  longint span = duration_or(8000);
  int     e = 5;
  int     rate = 'h100;
  int     burst = 'h800;
  longint start_bytes;
  longint end_bytes;
  longint t0;
  longint t1;
  longint allowed;
  int     backlog;

  reg_write(port_reg(e, `ATQ_P_SHAPER), 32'(burst << 16) | 32'(rate));
  for (int i = 0; i < 4; i++) for (int k = 0; k < 12; k++) send(i, e, 2, 1536, 0);
  for (int i = 6; i < 8; i++)
    for (longint t = 0; t < span; t += 400) send(i, e, 0, 256, 390 + $urandom_range(20));

  // Output rate over a window well inside the backlog
  cycles(1000);
  t0          = cycle;
  start_bytes = 0;
  for (int i = 0; i < N; i++) start_bytes += delivered_bytes[i][e];
  wait_sources_idle(span * 2);
  cycles(3000);
  t1        = cycle;
  end_bytes = 0;
  for (int i = 0; i < N; i++) end_bytes += delivered_bytes[i][e];
  allowed = burst + (rate / 16) * ((t1 - t0) / 5 + 1) + 2 * 1536;
  $display("egress %0d sent %0d bytes in %0d cycles, shaper allows %0d", e,
           end_bytes - start_bytes, t1 - t0, allowed);
  if (end_bytes - start_bytes > allowed)
    fail($sformatf("shaped egress sent %0d bytes, more than %0d", end_bytes - start_bytes, allowed
         ));

  // Protected packets got through while the class-2 backlog waits
  backlog = 0;
  for (int i = 0; i < 4; i++) backlog += ref_flow_pending(i, e, 2);
  if (backlog == 0) fail("class-2 backlog already gone, the test lost its point");
  for (int i = 6; i < 8; i++)
    if (ref_flow_pending(i, e, 0) != 0)
      fail($sformatf(
           "%0d protected packets from %0d still waiting behind class 2",
           ref_flow_pending(
               i, e, 0
           ),
           i
           ));

  reg_write(port_reg(e, `ATQ_P_SHAPER), 32'h0C000500);
  drain();
  check_counters();
endtask

// --------------------------------------------------------------------------
// Measurements
// --------------------------------------------------------------------------
task automatic measure_line(string name, string value);
  $display("MEASURE %s %s (make measure)", name, value);
endtask

// Kept out of formatting, because Verible misreads the macro before the
// closing brace and refuses the whole file.
// verilog_format: off
  int fabric_counters[6] = '{`ATQ_EV_RSQ_FAILED, `ATQ_EV_RSQ_LATE, `ATQ_EV_RSQ_GAP,
                             `ATQ_EV_RASM_DISC, `ATQ_EV_OUT_ERR_P0, `ATQ_EV_OUT_ERR_P1};
  // verilog_format: on

task automatic fabric_loss_check(output longint lost);
  logic [63:0] value;
  lost = 0;
  for (int p = 0; p < N; p++)
    foreach (fabric_counters[j]) begin
      read_counter(p, fabric_counters[j], value);
      lost += longint'(value);
    end
endtask

task automatic test_m_load85();
  longint span = duration_or(20000);
  longint lost;
  real    fraction;
  traffic(all_ports(), span, 0.85, 1, 20);
  drain();
  fabric_loss_check(lost);
  fraction = real'(ref_delivered_count()) / real'(ref_offered_count());
  measure_line("load85_delivered_fraction", $sformatf("%.4f", fraction));
  measure_line("load85_fabric_drops", $sformatf("%0d", lost));
  measure_line("load85_uncertain_admissions", $sformatf("%0d", ref_uncertain_count()));
  if (fraction < 0.995) fail($sformatf("delivered fraction %.4f below 0.995", fraction));
  if (lost != 0) fail($sformatf("%0d cells lost in the fabric", lost));
  check_counters();
  check_copies("load85", 1'b1);
endtask

// Admission drops of a hot-spot run, by reason from the DROP counters and
// by hot or cold egress from the model's prediction. A packet whose
// admission the model left open and that never arrived is counted with
// the reasons the model allowed for it.
string drop_names[9] = '{
    "voq",
    "class",
    "full",
    "oversize",
    "tkeep",
    "dest",
    "in_dis",
    "out_dis",
    "flush"
};

task automatic drop_report(string tag, int hot);
  logic   [63:0] value;
  longint        counted   [9];
  longint        missing   [2];
  longint        refused   [2]                    [10];
  longint        open_drops[2]                    [ 9];
  string         group     [2] = '{"hot", "cold"};

  foreach (counted[r]) counted[r] = 0;
  foreach (refused[g, r]) refused[g][r] = 0;
  foreach (open_drops[g, r]) open_drops[g][r] = 0;
  missing = '{0, 0};

  // DROP counters over every ingress
  for (int p = 0; p < N; p++)
    for (int r = 0; r < 9; r++) begin
      read_counter(p, `ATQ_EV_DROP_BASE + r, value);
      counted[r] += longint'(value);
    end

  // Model outcomes by egress group
  for (int e = 0; e < N; e++) begin
    int g = (e == hot) ? 0 : 1;
    for (int i = 0; i < N; i++) missing[g] += offered_pkts[i][e] - delivered_pkts[i][e];
    for (int r = 0; r < 10; r++) refused[g][r] += refused_pkts[e][r];
  end
  foreach (in_flight[id]) begin
    int g = (in_flight[id].dest() == hot) ? 0 : 1;
    for (int r = 0; r < 9; r++) if (((in_flight[id].outcome >> r) & 1) != 0) open_drops[g][r]++;
  end

  for (int r = 0; r < 9; r++)
    if (counted[r] > 0)
      measure_line($sformatf("%s_drop_counter_%s", tag, drop_names[r]), $sformatf("%0d", counted[r]
                   ));
  for (int g = 0; g < 2; g++) begin
    measure_line($sformatf("%s_%s_packets_not_delivered", tag, group[g]), $sformatf(
                 "%0d", missing[g]));
    for (int r = 0; r < 9; r++)
    if (refused[g][r] > 0)
      measure_line($sformatf("%s_%s_refused_%s", tag, group[g], drop_names[r]), $sformatf(
                   "%0d", refused[g][r]));
    if (refused[g][9] > 0)
      measure_line($sformatf("%s_%s_refused_reason_open", tag, group[g]), $sformatf(
                   "%0d", refused[g][9]));
    for (int r = 0; r < 9; r++)
    if (open_drops[g][r] > 0)
      measure_line($sformatf("%s_%s_admission_open_dropped_may_be_%s", tag, group[g], drop_names[r]
                   ), $sformatf("%0d", open_drops[g][r]));
  end
endtask

// The window is half the run. At 240,000 cycles each ingress delivers
// about 230 packets of 512 bytes to the hot egress in it, so one packet
// moves a share by less than 0.5 percent of the weight.
task automatic test_m_hotspot();
  longint span = duration_or(240000);
  longint cold_offered = 0;
  longint cold_delivered = 0;
  longint hot_total = 0;
  real    worst = 0.0;
  real    cold;
  fork
    traffic(all_ports(), span, 0.6, 1, 20, 0, 50);
    begin
      cycles(span / 4);
      window_open = 1'b1;
      cycles(span / 2);
      window_open = 1'b0;
    end
  join
  drain(span * 8);
  drop_report("hotspot", 0);
  for (int i = 0; i < N; i++)
    for (int e = 1; e < N; e++) begin
      cold_offered += offered_pkts[i][e];
      cold_delivered += delivered_pkts[i][e];
    end
  for (int i = 0; i < N; i++) hot_total += window_bytes[i][0];
  for (int i = 0; i < N; i++) begin
    real share = real'(window_bytes[i][0]) / real'(hot_total);
    real dev = (share * N - 1.0);
    if (dev < 0) dev = -dev;
    if (dev > worst) worst = dev;
    measure_line($sformatf("hotspot_share_ingress%0d", i), $sformatf("%.4f", share));
  end
  cold = real'(cold_delivered) / real'(cold_offered);
  measure_line("hotspot_cold_delivered_fraction", $sformatf("%.4f", cold));
  measure_line("hotspot_worst_share_deviation", $sformatf("%.4f", worst));
  if (cold < 0.99) fail($sformatf("cold egress delivery %.4f below 0.99", cold));
  if (worst > 0.05) fail($sformatf("hot egress share deviates by %.4f of weight", worst));
  check_counters();
endtask

// Latency runs from the first beat of a cell entering its ingress to the
// first beat of that cell leaving its egress, with every sink ready.
task automatic test_m_latency();
  longint span = duration_or(20000);
  int     p999;
  fork
    traffic(all_ports(), span, 0.8, 1, 20);
    begin
      cycles(span / 5);
      measure_latency = 1'b1;
      cycles(span * 3 / 5);
      measure_latency = 1'b0;
    end
  join
  drain();
  u_latency.report();
  p999 = percentile(cell_latency, 0.999);
  measure_line("latency80_prot_cell_p999_cycles", $sformatf("%0d", p999));
  measure_line("latency80_prot_cell_p50_cycles", $sformatf("%0d", percentile(cell_latency, 0.5)));
  measure_line("latency80_prot_pkt_first_beat_p999_cycles", $sformatf(
               "%0d", percentile(pkt_latency, 0.999)));
  measure_line("latency80_prot_cells_sampled", $sformatf("%0d", cell_latency.size()));
  if (cell_latency.size() == 0) fail("no protected cells sampled");
  else if (p999 > 320) fail($sformatf("protected latency %0d cycles above 320", p999));
  check_counters();
  check_copies("latency80", 1'b1);
endtask

// One flow of back-to-back 1536-byte packets, first at the default quota
// and then at the line-rate quota of the Interface Specification, section
// 6.4. At line rate a credit returns at most 5 (N + 2 + P) + 125 cycles
// after its grant, two cycles after the last beat of its cell, and a pick
// takes it again within three cycles.
function automatic int line_rate_quota();
  int hold = 5 * (N + 2 + STAGES) + 125;
  return (hold + 3 + 3) / 4;
endfunction

task automatic single_flow(int ingress, int egress, int cls, int quota, string tag);
  longint span = duration_or(10000);
  longint beats0;
  longint beats1;
  longint t0;
  longint t1;
  real    fraction;

  if (quota != quota_other_default()) raise_quotas(16'(1 << ingress), egress, quota);
  u_latency.hold_watch(ingress, egress);
  for (longint t = 0; t < span; t += 96) send(ingress, egress, cls, 1536, 0);
  cycles(span / 4);
  beats0 = sink[egress].beats_taken;
  t0     = cycle;
  u_latency.hold_start();
  cycles(span / 2);
  u_latency.hold_open = 1'b0;
  beats1              = sink[egress].beats_taken;
  t1                  = cycle;
  fraction            = real'(beats1 - beats0) / real'(t1 - t0);
  measure_line($sformatf("single_flow_%s_quota", tag), $sformatf("%0d", quota));
  measure_line($sformatf("single_flow_%s_throughput_fraction_of_line", tag), $sformatf(
               "%.4f", fraction));
  measure_line($sformatf("single_flow_%s_credit_hold_mean_cycles", tag), $sformatf(
               "%.1f", real'(u_latency.hold_sum) / real'(u_latency.hold_count)));
  measure_line($sformatf("single_flow_%s_credit_hold_max_cycles", tag), $sformatf(
               "%0d", u_latency.hold_max));
  measure_line($sformatf("single_flow_%s_credits_in_use_max", tag), $sformatf(
               "%0d", u_latency.hold_in_use_max));
  drain();
  u_latency.hold_ingress = -1;
  if (tag == "line_rate" && fraction < 0.95)
    fail($sformatf("single flow at quota %0d reaches %.4f of line rate", quota, fraction));
endtask

// The flow runs from ingress 0 to egress 1 in class 1 unless +single_ingress,
// +single_egress or +single_class say otherwise, and +single_quota replaces
// the line-rate quota.
task automatic test_m_single();
  int ingress = 0;
  int egress = 1;
  int cls = 1;
  int quota = line_rate_quota();
  void'($value$plusargs("single_ingress=%d", ingress));
  void'($value$plusargs("single_egress=%d", egress));
  void'($value$plusargs("single_class=%d", cls));
  void'($value$plusargs("single_quota=%d", quota));
  $display("m_single: ingress %0d egress %0d class %0d", ingress, egress, cls);
  if (cls < 1 || cls > 3) begin
    fail($sformatf("m_single takes classes 1 to 3, not %0d", cls));
    return;
  end
  single_flow(ingress, egress, cls, quota_other_default(), "default");
  if (quota > 1024 / N)
    fail($sformatf("line-rate quota %0d exceeds the largest quota %0d", quota, 1024 / N));
  else single_flow(ingress, egress, cls, quota, "line_rate");
  check_counters();
endtask

// --------------------------------------------------------------------------
// half_sent: protected cells half sent against the VOQ threshold
// --------------------------------------------------------------------------
// Ingress 0 keeps up to VOQ_THRESH - 1 one-cell protected packets to egress
// e pending, with VOQ_THRESH at 8, while the other ingresses flood e with
// singles at a high weight. Replica picks for e then wait for table room,
// and the ring step N - 2 sends a grant of the next slot up to N - 1 slots
// later, so first copies can leave the egress before their second copies
// are taken.
// A cell of a pair grant stops counting as queued when its first copy is
// taken (interface 5.1), so admitted cells less cells out bound the VOQ
// and every packet of ingress 0 is admitted for certain.
task automatic test_half_sent();
  int            e = 3;
  int            thresh = 8;
  int            weight = 15;
  int            sent = 0;
  int            tau = N - 2;
  logic   [31:0] weights_lo;
  logic   [31:0] weights_hi;
  longint        span = duration_or(20000);
  longint        start;
  longint        drops;

  weights_lo = 32'h0;
  weights_hi = 32'h0;
  for (int i = 0; i < 8; i++) weights_lo |= 32'(i == 0 ? 1 : weight) << (4 * i);
  for (int i = 8; i < 16; i++) weights_hi |= 32'(weight) << (4 * (i - 8));
  void'($value$plusargs("hs_tau=%d", tau));
  reg_write(`ATQ_REG_CTRL, 32'h0);
  wait_sched_idle();
  reg_write(`ATQ_REG_TAU, 32'(tau));
  reg_write(`ATQ_REG_CTRL, 32'h1);
  reg_write(port_reg(e, `ATQ_P_IN_WEIGHT_LO), weights_lo);
  if (N == 16) reg_write(port_reg(e, `ATQ_P_IN_WEIGHT_HI), weights_hi);
  set_voq_thresh(0, thresh);

  traffic(all_ports() & ~16'h1, span, 0.9, 0, 0, -1, 0, e);
  start = cycle;
  while (cycle - start < span && total_errors() == 0) begin
    if (src[0].idle() && ref_flow_pending(0, e, 0) < thresh) begin
      send(0, e, 0, 64, 0);
      sent++;
    end
    cycles(1);
  end

  drain();
  check_counters();
  read_count(0, `ATQ_EV_DROP_BASE + `ATQ_DROP_VOQ, drops);
  $display("half_sent: %0d protected packets from ingress 0, %0d VOQ threshold drops there", sent,
           drops);
  if (drops != 0)
    fail($sformatf("half_sent: ingress 0 dropped %0d packets for its VOQ threshold", drops));

  set_voq_thresh(0, 64);
  reg_write(port_reg(e, `ATQ_P_IN_WEIGHT_LO), 32'h11111111);
  if (N == 16) reg_write(port_reg(e, `ATQ_P_IN_WEIGHT_HI), 32'h11111111);
  reg_write(`ATQ_REG_CTRL, 32'h0);
  wait_sched_idle();
  reg_write(`ATQ_REG_TAU, 32'd2);
  reg_write(`ATQ_REG_CTRL, 32'h1);
endtask

// --------------------------------------------------------------------------
// Dispatch
// --------------------------------------------------------------------------
task automatic run_test(string name);
  case (name)
    "smoke":               test_smoke();
    "uniform":             test_uniform();
    "hotspot":             test_hotspot();
    "drops":               test_drops();
    "drop_order":          test_drop_order();
    "regs":                test_regs();
    "counters":            test_counters();
    "reset":               test_reset();
    "reset_first_apb":     test_reset_first_apb();
    "crc":                 test_crc();
    "late_window":         test_late_window();
    "plane":               test_plane();
    "gap_hold":            test_gap_hold();
    "shaped":              test_shaped();
    "m_load85":            test_m_load85();
    "m_hotspot":           test_m_hotspot();
    "m_hotspot_weights":   test_m_hotspot_weights();
    "m_latency":           test_m_latency();
    "loss_rounds":         test_loss_rounds();
    "m_single":            test_m_single();
    "repl":                test_repl();
    "twins_same_cycle":    test_twins_same_cycle();
    "lag_drop":            test_lag_drop();
    "twin_exhaust":        test_twin_exhaust();
    "twin_unid":           test_twin_unid();
    "pair_aging":          test_pair_aging();
    "sb_flip":             test_sb_flip();
    "failover":            test_failover();
    "m_failover":          test_m_failover();
    "dr14":                test_dr14();
    "seq_wrap":            test_seq_wrap();
    "out_flush":           test_out_flush();
    "flush_unid":          test_flush_unid();
    "in_flush_disable":    test_in_flush_disable();
    "share_weights":       test_share_weights();
    "share_weights_reset": test_share_weights(1'b1);
    "voq_burst":           test_voq_burst();
    "forced_stream":       test_forced_stream();
    "forced_dr26":         test_forced_dr26();
    "forced_dr29":         test_forced_dr29();
    "forced_dr30":         test_forced_dr30();
    "stale_pair":          test_stale_pair();
    "aging_worst":         test_aging_worst();
    "half_sent":           test_half_sent();
    "late_cell":           test_late_cell();
    "prot_twin_rate":      test_prot_twin_rate();
    "last_lost":           test_last_lost();
    "aging_lower":         test_aging_lower();
    "flush_gap":           test_flush_gap();
    "armed_pause":         test_armed_pause();
    "blind_pause":         test_blind_pause();
    "gap_age_top":         test_gap_age_top();
    "flush_sweep":         test_flush_sweep();
    "flush_long":          test_flush_long();
    "egress_full":         test_egress_full();
    "voq_last":            test_voq_last();
    "apb_b2b":             test_apb_b2b();
    default:               fail($sformatf("unknown test %s", name));
  endcase
endtask
