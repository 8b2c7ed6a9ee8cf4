// ============================================================================
// tb_top.sv : top-level testbench of the switch
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

// Register offsets and counter indices of the shared header are sized
// constants that widen into int arithmetic everywhere below.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

`ifndef ATQ_TB_PORTS
`define ATQ_TB_PORTS 16
`endif

module tb_top;

  import atq_ref_pkg::*;
  import atq_bfm_pkg::*;
  import atq_tb_pkg::*;

  localparam int N = `ATQ_TB_PORTS;
  localparam int BEATS = 128;
  localparam int KEEPS = 16;
  localparam int USERS = 8;

  // --------------------------------------------------------------------------
  // Clock, reset and cycle count
  // --------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;
  longint max_cycles = 400000;
  longint rise_cycle = -1;
  longint slot0_cycle = -1;
  longint pready_cycle = -1;

  always #6.25 clk = ~clk;

  // Power-on reset starts with a falling edge so that asynchronous
  // assertion is seen from the first clock edge
  initial #1 rst_n = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now_cycle = cycle + 1;
    if (cycle >= max_cycles) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      `ATQ_TB_STOP;
    end
  end

  // --------------------------------------------------------------------------
  // Buses and the switch
  // --------------------------------------------------------------------------
  atq_axis_if in_if[N] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  atq_axis_if out_if[N] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  atq_apb_if apb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic          [      N-1:0] s_axis_tvalid;
  logic          [      N-1:0] s_axis_tready;
  logic          [N*BEATS-1:0] s_axis_tdata;
  logic          [N*KEEPS-1:0] s_axis_tkeep;
  logic          [      N-1:0] s_axis_tlast;
  logic          [N*USERS-1:0] s_axis_tuser;
  logic          [      N-1:0] m_axis_tvalid;
  logic          [      N-1:0] m_axis_tready;
  logic          [N*BEATS-1:0] m_axis_tdata;
  logic          [N*KEEPS-1:0] m_axis_tkeep;
  logic          [      N-1:0] m_axis_tlast;
  logic          [N*USERS-1:0] m_axis_tuser;
  logic                        irq;

  tb_src                       src           [N];
  tb_sink                      sink          [N];
  atq_apb_master               apb;

  for (genvar k = 0; k < N; k++) begin : g_port
    assign s_axis_tvalid[k]             = in_if[k].tvalid;
    assign in_if[k].tready              = s_axis_tready[k];
    assign s_axis_tdata[k*BEATS+:BEATS] = in_if[k].tdata;
    assign s_axis_tkeep[k*KEEPS+:KEEPS] = in_if[k].tkeep;
    assign s_axis_tlast[k]              = in_if[k].tlast;
    assign s_axis_tuser[k*USERS+:USERS] = in_if[k].tuser;

    assign out_if[k].tvalid             = m_axis_tvalid[k];
    assign m_axis_tready[k]             = out_if[k].tready;
    assign out_if[k].tdata              = m_axis_tdata[k*BEATS+:BEATS];
    assign out_if[k].tkeep              = m_axis_tkeep[k*KEEPS+:KEEPS];
    assign out_if[k].tlast              = m_axis_tlast[k];
    assign out_if[k].tuser              = m_axis_tuser[k*USERS+:USERS];

    initial begin
      src[k]  = new(in_if[k], k);
      sink[k] = new(out_if[k], k, N);
    end
  end

  atq_top #(
      .N_PORTS(N)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .s_apb_psel   (apb_if.psel),
      .s_apb_penable(apb_if.penable),
      .s_apb_pwrite (apb_if.pwrite),
      .s_apb_paddr  (apb_if.paddr),
      .s_apb_pwdata (apb_if.pwdata),
      .s_apb_pstrb  (apb_if.pstrb),
      .s_apb_pprot  (apb_if.pprot),
      .s_apb_pready (apb_if.pready),
      .s_apb_prdata (apb_if.prdata),
      .s_apb_pslverr(apb_if.pslverr),
      .irq          (irq)
  );

  atq_tb_cover #(
      .N(N)
  ) u_cover (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .psel         (apb_if.psel),
      .penable      (apb_if.penable),
      .pwrite       (apb_if.pwrite),
      .paddr        (apb_if.paddr),
      .pready       (apb_if.pready),
      .prdata       (apb_if.prdata),
      .pslverr      (apb_if.pslverr),
      .irq          (irq)
  );

  atq_tb_latency #(
      .N(N)
  ) u_latency (
      .clk          (clk),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser)
  );

  // --------------------------------------------------------------------------
  // Reset rules at the ports
  // --------------------------------------------------------------------------
  // rst_n is driven on the falling edge, so a rising edge sees its new value.
  always @(posedge clk) begin
    longint since;
    if (!rst_n) slot0_cycle <= -1;
    else if (slot0_cycle < 0 && s_axis_tready !== '0) slot0_cycle <= cycle;
    if (!rst_n) pready_cycle <= -1;
    else if (pready_cycle < 0 && apb_if.pready === 1'b1) pready_cycle <= cycle;
    if (!rst_n) begin
      rise_cycle <= -1;
      if (s_axis_tready !== '0) fail($sformatf("tready %h while rst_n is low", s_axis_tready));
      if (apb_if.pready !== 1'b0) fail("pready high while rst_n is low");
    end else begin
      since = (rise_cycle < 0) ? 0 : cycle - rise_cycle;
      if (rise_cycle < 0) rise_cycle <= cycle;
      if (since < 4) begin
        if (s_axis_tready !== '0)
          fail($sformatf("tready %h before the internal reset ends", s_axis_tready));
        if (apb_if.pready === 1'b1) fail("pready high before the internal reset ends");
      end else begin
        if ($isunknown(m_axis_tvalid)) fail($sformatf("m_axis_tvalid unknown: %b", m_axis_tvalid));
        if ($isunknown(s_axis_tready)) fail($sformatf("s_axis_tready unknown: %b", s_axis_tready));
        if ($isunknown(irq)) fail("irq unknown");
      end
    end
  end

  // --------------------------------------------------------------------------
  // Test infrastructure
  // --------------------------------------------------------------------------
  string  test_name;
  int     seed;
  longint run_cycles;
  int     next_id = 1;
  int     quiet_cycles = 400;
  int     gap_age_slots = 256;

  function automatic logic [15:0] port_reg(int port, int offset);
    return 16'(`ATQ_PORT_BASE + port * `ATQ_PORT_STRIDE + offset);
  endfunction

  function automatic logic [15:0] counter_reg(int port, int index);
    return 16'(`ATQ_CNT_BASE + port * `ATQ_CNT_STRIDE + index * 8);
  endfunction

  function automatic int total_errors();
    int n = errors + apb.errors;
    for (int k = 0; k < N; k++) n += sink[k].errors;
    return n;
  endfunction

  task automatic cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  // Packet with a payload drawn from the seeded generator
  function automatic atq_axis_pkt make_pkt(int ingress, int dest, int cls, int len, int gap = 0);
    atq_axis_pkt pkt = new(next_id);
    next_id++;
    pkt.port  = ingress;
    pkt.tuser = {2'b00, 2'(cls), 4'(dest)};
    pkt.gap   = gap;
    pkt.fill(len);
    return pkt;
  endfunction

  task automatic send(int ingress, int dest, int cls, int len, int gap = 0);
    src[ingress].push(make_pkt(ingress, dest, cls, len, gap));
  endtask

  // Idle cycles before a packet for a mean load, drawn uniformly from zero
  // to twice the mean. With +exponential_gaps they are drawn from the
  // exponential law of the same mean instead, which gives Poisson arrivals.
  function automatic int gap_for(int len, real load);
    int  nbeats = (len + 15) / 16;
    real mean;
    real draw;
    if (load >= 1.0) return 0;
    mean = nbeats * (1.0 - load) / load;
    if ($test$plusargs("exponential_gaps")) begin
      draw = (real'($urandom) + 0.5) / 4294967296.0;
      return int'(-mean * $ln(draw));
    end
    return $urandom_range(int'(2.0 * mean + 0.5), 0);
  endfunction

  function automatic int draw_len(int size_mode);
    case (size_mode)
      0:       return $urandom_range(1536, 1);
      1:       return 512;
      2:       return $urandom_range(64, 1);
      3:       return ($urandom_range(3) == 0) ? $urandom_range(64, 1) : $urandom_range(1536, 65);
      default: return size_mode;
    endcase
  endfunction

  // Protected share in percent, the rest spread over classes 1 to 3
  function automatic int draw_class(int prot_pct);
    if ($urandom_range(99) < prot_pct) return 0;
    return $urandom_range(3, 1);
  endfunction

  // Traffic on the ingress ports of a mask for a number of cycles. With
  // hot_pct above zero, that share of packets goes to egress hot.
  task automatic traffic(logic [15:0] mask, longint duration, real load, int size_mode,
                         int prot_pct, int hot = -1, int hot_pct = 0, int dest_fixed = -1);
    for (int i = 0; i < N; i++) begin
      longint planned = 0;
      if (!mask[i]) continue;
      while (planned < duration) begin
        int len = draw_len(size_mode);
        int cls = draw_class(prot_pct);
        int dest;
        int gap = gap_for(len, load);
        if (dest_fixed >= 0) dest = dest_fixed;
        else if (hot >= 0 && $urandom_range(99) < hot_pct) dest = hot;
        else if (hot >= 0) begin
          dest = $urandom_range(N - 2);
          if (dest >= hot) dest++;
        end else dest = $urandom_range(N - 1);
        send(i, dest, cls, len, gap);
        planned += gap + (len + 15) / 16;
      end
    end
  endtask

  task automatic wait_sources_idle(longint limit);
    longint start = cycle;
    bit     busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int k = 0; k < N; k++) busy |= !src[k].idle();
    end while (busy && cycle - start < limit);
    if (busy) fail("sources still busy at the drain limit");
  endtask

  // Wait until every packet that must arrive has arrived and the egress
  // ports have been quiet for a while
  task automatic drain(longint limit = 200000);
    longint start = cycle;
    bit     quiet;
    longint hold_cycles;

    wait_sources_idle(limit);
    forever begin
      longint newest = 0;
      @(posedge clk);
      quiet       = 1'b1;

      // A packet behind a lost cell can stay held until a gap is declared,
      // GAP_AGE slots plus 8N cycles after its first cell is held, so the
      // quiet window covers that while any packet is still pending.
      hold_cycles = (ref_pending_all() > 0) ? gap_age_slots * `ATQ_SLOT_CYCLES + 8 * N : 0;
      for (int k = 0; k < N; k++) begin
        if (sink[k].last_beat_cycle > newest) newest = sink[k].last_beat_cycle;
        if (sink[k].mid_packet()) quiet = 1'b0;
      end
      if (newest + quiet_cycles + hold_cycles > sink[0].cycle) quiet = 1'b0;
      if (ref_pending_unexcused() == 0 && quiet) break;
      if (total_errors() > 0 && quiet) begin
        report_pending();
        fail($sformatf(
             "drain stopped after errors: %0d packets still expected", ref_pending_unexcused()));
        break;
      end
      if (cycle - start > limit) begin
        report_pending();
        fail($sformatf("drain timeout: %0d packets still expected", ref_pending_unexcused()));
        break;
      end
    end
  endtask

  task automatic report_pending();
    int shown = 0;
    for (int i = 0; i < N; i++)
      for (int e = 0; e < N; e++)
        for (int c = 0; c < 4; c++)
          if (ref_flow_pending(i, e, c) > 0 && shown < 12) begin
            $display("  pending flow %0d->%0d class %0d: %0d packets", i, e, c, ref_flow_pending(
                     i, e, c));
            shown++;
          end
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  task automatic apply_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_ready(longint limit = 100);
    longint start = cycle;
    while (s_axis_tready !== '1 && cycle - start < limit) @(posedge clk);
    if (s_axis_tready !== '1) fail($sformatf("tready %h not high after reset", s_axis_tready));
  endtask

  task automatic model_reset();
    ref_init(N);
    clear_stats();
    for (int k = 0; k < N; k++) begin
      sink[k].hold      = 1'b0;
      sink[k].ready_pct = 100;
      src[k].defer      = 1'b0;
      src[k].deferred.delete();
    end
  endtask

  // --------------------------------------------------------------------------
  // Register helpers that keep the model in step
  // --------------------------------------------------------------------------
  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    apb.write_expect(addr, data, 1'b0);
    if (addr == `ATQ_REG_GAP_AGE && data[15:0] != 16'd0) begin
      gap_age_slots = int'(data[15:0]);
      ref_rsq_set_gap_age(gap_age_slots);
    end
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    bit slverr;
    apb.read(addr, data, slverr);
    if (slverr) fail($sformatf("pslverr on read of %h", addr));
  endtask

  task automatic set_voq_thresh(int port, int cells);
    reg_write(port_reg(port, `ATQ_P_VOQ_THRESH), 32'(cells));
    ref_set_voq_thresh(port, cells);
  endtask

  task automatic set_class_thresh(int port, int cls, int cells);
    reg_write(port_reg(port, `ATQ_P_CLASS_THRESH + 4 * cls), 32'(cells));
    ref_set_class_thresh(port, cls, cells);
  endtask

  task automatic read_counter(int port, int index, output logic [63:0] value);
    bit slverr;
    apb.read64(counter_reg(port, index), value, slverr);
    if (slverr) fail($sformatf("pslverr on counter %0d of port %0d", index, port));
  endtask

  // Every counter of every port against the model's range, and the sum rule
  // of the drop table
  task automatic check_counters();
    logic   [63:0] value;
    longint        rx;
    longint        sum;
    ref_finalize();
    for (int p = 0; p < N; p++) begin
      sum = 0;
      for (int j = 0; j < `ATQ_EV_W; j++) begin
        longint lo = ref_counter_lo(p, j);
        longint hi = ref_counter_hi(p, j);
        read_counter(p, j, value);
        if (longint'(value) < lo || longint'(value) > hi)
          fail($sformatf("port %0d counter %0d = %0d, expected %0d..%0d", p, j, value, lo, hi));
        if (j < 13) sum += longint'(value);
        if (j == 31) rx = longint'(value);
      end
      if (rx != sum) fail($sformatf("port %0d RX_PKT %0d but admits plus drops %0d", p, rx, sum));
    end
  endtask

  task automatic finish_test();
    int n;
    n = total_errors();
    $display(
        "SUMMARY test=%s seed=%0d ports=%0d cycles=%0d offered=%0d delivered=%0d uncertain=%0d lost=%0d",
        test_name, seed, N, cycle, ref_offered_count(), ref_delivered_count(),
        ref_uncertain_count(), ref_lost_count());
    if (n == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED test=%s seed=%0d errors=%0d", test_name, seed, n);
      `ATQ_TB_STOP;
    end
  endtask

  `include "atq_top_tests.svh"
  `include "atq_repl_tests.svh"
  `include "atq_share_tests.svh"
  `include "atq_rsq_tests.svh"
  `include "atq_gap_tests.svh"
  `include "atq_loss_tests.svh"
  `include "atq_edge_tests.svh"

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 0;
    if ($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    n_ports = N;
    ref_init(N);
    clear_stats();

    #1;
    apb = new(apb_if);
    apb.reset_bus();
    foreach (src[k]) begin
      automatic int kk = k;
      fork
        src[kk].run();
        sink[kk].run();
      join_none
    end

    apply_reset(8);
    wait_ready();
    $display("test %s seed %0d on %0d ports", test_name, seed, N);
    run_test(test_name);
    finish_test();
  end

endmodule
