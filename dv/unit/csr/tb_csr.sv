// ============================================================================
// tb_csr.sv : register, interrupt and counter testbench
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

module tb_csr;
  import atq_bfm_pkg::*;

  localparam N = 16;
  localparam EVW = `ATQ_EV_W;
  localparam COUNTERS = N * EVW;
  localparam WATCHDOG = 400000;

  // Register map of the interface specification, section 9
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] CONFIG = 16'h0004;
  localparam logic [15:0] CTRL = 16'h0008;
  localparam logic [15:0] TAU = 16'h000C;
  localparam logic [15:0] DEPTH = 16'h0010;
  localparam logic [15:0] CLASS_WT = 16'h0014;
  localparam logic [15:0] PLANE_CTRL = 16'h0018;
  localparam logic [15:0] PLANE_STAT = 16'h001C;
  localparam logic [15:0] AGING = 16'h0020;
  localparam logic [15:0] LAG = 16'h0024;
  localparam logic [15:0] GAP_AGE = 16'h0028;
  localparam logic [15:0] INJ_CTRL = 16'h002C;
  localparam logic [15:0] INJ_BIT = 16'h0030;
  localparam logic [15:0] IRQ_STATUS = 16'h0034;
  localparam logic [15:0] IRQ_ENABLE = 16'h0038;
  localparam logic [15:0] IN_DISABLE = 16'h0040;
  localparam logic [15:0] OUT_DISABLE = 16'h0044;
  localparam logic [15:0] IN_FLUSH = 16'h0048;
  localparam logic [15:0] OUT_FLUSH = 16'h004C;
  localparam logic [15:0] PMON_WINDOW = 16'h0050;
  localparam logic [15:0] PMON_THRESH = 16'h0054;
  localparam logic [15:0] SB_COR = 16'h0058;
  localparam logic [15:0] SB_UNC = 16'h005C;
  localparam logic [15:0] UNID_STAT = 16'h0060;

  localparam logic [7:0] P_VOQ_THRESH = 8'h00;
  localparam logic [7:0] P_CLASS_THRESH = 8'h04;
  localparam logic [7:0] P_PROT_BUCKET = 8'h14;
  localparam logic [7:0] P_SHAPER = 8'h18;
  localparam logic [7:0] P_CLASS_QUANTUM = 8'h1C;
  localparam logic [7:0] P_IN_WEIGHT_LO = 8'h20;
  localparam logic [7:0] P_IN_WEIGHT_HI = 8'h24;
  localparam logic [7:0] P_QUOTA = 8'h40;

  // Quota limits for 16 ports
  localparam int QUOTA_MIN_PROT = 25;
  localparam int QUOTA_MIN_OTHER = 24;
  localparam int QUOTA_MAX = 1024 / N;
  localparam int QUOTA_SUM_MAX = 1024;
  localparam logic [31:0] QUOTA_RESET = {16'd36, 16'd28};

  // --------------------------------------------------------------------------
  // Clock, reset and errors
  // --------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst = 1'b1;
  logic   rst_last = 1'b0;
  wire    rst_n = !rst;
  int     errors = 0;
  longint cycle = 0;

  always #6.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog");
      $fatal(1);
    end
  end

  function automatic void fail(string msg);
    errors++;
    $display("[%0t] ERROR %s", $time, msg);
  endfunction

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  atq_apb_if apb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [COUNTERS-1:0] ev_traffic = '0;
  logic [COUNTERS-1:0] ev_extra = '0;
  wire  [COUNTERS-1:0] ev = ev_traffic | ev_extra;
  logic [         1:0] planes_in_service = 2'b11;
  logic [         1:0] plane_empty = 2'b11;
  logic [         1:0] plane_quarantined = 2'b00;
  logic [        15:0] sb_cor_drive = '0;
  logic [        15:0] sb_unc_drive = '0;
  logic [         1:0] plane_err_drive = '0;
  logic [         1:0] plane_drained_drive = '0;
  logic [       N-1:0] inj_done_drive = '0;
  logic [       N-1:0] in_flush_done = '0;
  logic                sched_en_out;
  logic                sched_busy = 1'b0;
  wire                 sched_idle = !sched_en_out && !sched_busy;
  logic [       N-1:0] flush_done = '0;
  logic [       N-1:0] unid_drive = '0;

  // Hardware events timed to the completion cycle of the next APB write,
  // driven from the falling edge so that they never depend on PREADY
  // within a cycle
  logic                race_irq = 1'b0;
  logic                race_inj = 1'b0;
  logic                race_cor = 1'b0;
  logic                race_unc = 1'b0;
  logic                race_unid = 1'b0;
  logic                write_done = 1'b0;

  always @(negedge clk) begin
    write_done <= apb_if.psel && apb_if.penable && apb_if.pready && apb_if.pwrite;
  end

  wire [  1:0] irq_plane_err = plane_err_drive | {1'b0, race_irq && write_done};
  wire [N-1:0] inj_done = inj_done_drive | {{(N - 1) {1'b0}}, race_inj && write_done};
  wire [ 15:0] sb_cor_count = (race_cor && write_done) ? {8'd7, 8'd5} : sb_cor_drive;
  wire [ 15:0] sb_unc_count = (race_unc && write_done) ? {8'd9, 8'd2} : sb_unc_drive;
  wire [N-1:0] unid_fail = unid_drive | {{(N - 1) {1'b0}}, race_unid && write_done};

  wire         irq;
  wire [N-1:0] flush_req;
  wire         cfg_inj_enable;

  atq_csr #(
      .N_PORTS(N)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .rst_last         (rst_last),
      .s_apb_psel       (apb_if.psel),
      .s_apb_penable    (apb_if.penable),
      .s_apb_pwrite     (apb_if.pwrite),
      .s_apb_paddr      (apb_if.paddr),
      .s_apb_pwdata     (apb_if.pwdata),
      .s_apb_pstrb      (apb_if.pstrb),
      .s_apb_pprot      (apb_if.pprot),
      .s_apb_pready     (apb_if.pready),
      .s_apb_prdata     (apb_if.prdata),
      .s_apb_pslverr    (apb_if.pslverr),
      .irq              (irq),
      .ev               (ev),
      .planes_in_service(planes_in_service),
      .plane_empty      (plane_empty),
      .sb_cor_count     (sb_cor_count),
      .sb_unc_count     (sb_unc_count),
      .irq_plane_err    (irq_plane_err),
      .irq_plane_drained(plane_drained_drive),
      .inj_done         (inj_done),
      .in_flush_done    (in_flush_done),
      .sched_idle       (sched_idle),
      .plane_quarantined(plane_quarantined),
      .unid_fail        (unid_fail),
      .flush_req        (flush_req),
      .flush_done       (flush_done),
      .cfg_sched_en     (sched_en_out),
      .cfg_tau          (),
      .cfg_depth        (),
      .cfg_class_wt     (),
      .cfg_plane_enable (),
      .plane_ctrl_write (),
      .cfg_aging        (),
      .cfg_lag          (),
      .cfg_gap_age      (),
      .cfg_inj_enable   (cfg_inj_enable),
      .cfg_inj_plane    (),
      .cfg_inj_ingress  (),
      .cfg_inj_all      (),
      .cfg_inj_bit      (),
      .cfg_in_disable   (),
      .cfg_out_disable  (),
      .cfg_in_flush     (),
      .cfg_pmon_window  (),
      .cfg_pmon_thresh  (),
      .cfg_voq_thresh   (),
      .cfg_class_thresh (),
      .cfg_prot_bucket  (),
      .cfg_shaper       (),
      .cfg_class_quantum(),
      .cfg_in_weight    (),
      .cfg_quota        ()
  );

  // --------------------------------------------------------------------------
  // Bus timing monitor
  // --------------------------------------------------------------------------
  // Every transfer completes in its first access cycle, except a read of a
  // counter low word, which has three wait states. A transfer whose setup fell
  // in reset is not timed.
  longint setup_cycle;
  bit     setup_timed = 1'b0;
  bit     rst_seen = 1'b1;
  int     counter_reads = 0;

  function automatic bit counter_low(logic [15:0] addr);
    return addr >= 16'h8000 && addr < 16'h8000 + 16'(N * 16'h0200) && !addr[2] && addr[8:3] < EVW;
  endfunction

  always @(posedge clk) begin
    longint waits;
    rst_seen <= rst;
    if (rst) begin
      setup_timed <= 1'b0;
      if (rst_seen && apb_if.pready) fail("pready high in reset");
    end else begin
      if (apb_if.psel && !apb_if.penable) begin
        setup_cycle <= cycle;
        setup_timed <= 1'b1;
      end
      if (apb_if.psel && apb_if.penable && apb_if.pready) begin
        waits = cycle - setup_cycle - 1;
        if (setup_timed) begin
          if (!apb_if.pwrite && counter_low(apb_if.paddr)) begin
            counter_reads++;
            if (waits != 3)
              fail($sformatf("counter read %h took %0d wait states", apb_if.paddr, waits));
          end else if (waits != 0) begin
            fail($sformatf("access %h took %0d wait states", apb_if.paddr, waits));
          end
        end
        setup_timed <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Counter model
  // --------------------------------------------------------------------------
  // Events are driven at the falling edge and counted at the rising edge,
  // where the design samples them. Reset clears every count.
  longint unsigned model          [COUNTERS];
  bit              traffic = 1'b0;
  int              density = 3;

  always @(posedge clk) begin
    for (int c = 0; c < COUNTERS; c++) begin
      if (rst) model[c] <= 0;
      else if (ev[c]) model[c] <= model[c] + 1;
    end
  end

  always @(negedge clk) begin
    logic [COUNTERS-1:0] bits;
    bits = '0;
    if (traffic) begin
      for (int c = 0; c < COUNTERS; c += 32) bits[c+:32] = $urandom;
      for (int d = 1; d < density; d++) begin
        for (int c = 0; c < COUNTERS; c += 32) bits[c+:32] &= $urandom;
      end
    end
    ev_traffic <= bits;
  end

  // Reads whose RAM access met the write of their own counter word, or found
  // it fetched and not yet written
  int collisions = 0;
  int bypasses = 0;
  always @(posedge clk) begin
    if (!rst && u_dut.u_cnt.rd_start_reg) begin
      if (u_dut.u_cnt.flush_valid_reg && u_dut.u_cnt.flush_index_reg == u_dut.u_cnt.rd_index_reg)
        collisions++;
      if (u_dut.u_cnt.fetch_valid_reg && u_dut.u_cnt.fetch_index_reg == u_dut.u_cnt.rd_index_reg)
        bypasses++;
    end
  end

  // --------------------------------------------------------------------------
  // Access helpers
  // --------------------------------------------------------------------------
  atq_apb_master apb;

  function automatic logic [15:0] port_reg(int port, logic [7:0] offset);
    return 16'(16'h1000 + port * 16'h0100 + offset);
  endfunction

  function automatic logic [15:0] counter_reg(int port, int index);
    return 16'(16'h8000 + port * 16'h0200 + index * 8);
  endfunction

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 1'b0,
                    input logic [3:0] strb = 4'hF);
    apb.write_expect(addr, data, expect_err, strb);
  endtask

  task automatic rd(input logic [15:0] addr, input logic [31:0] expect_data,
                    input bit expect_err = 1'b0);
    apb.read_expect(addr, expect_data, expect_err);
  endtask

  // A rejected write leaves the register as it was
  task automatic reject(input logic [15:0] addr, input logic [31:0] data, input logic [31:0] kept);
    wr(addr, data, 1'b1);
    rd(addr, kept);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse(ref logic [N-1:0] bits, input logic [N-1:0] value);
    @(negedge clk);
    bits = value;
    @(negedge clk);
    bits = '0;
  endtask

  task automatic check_irq(input logic [9:0] status, input logic [9:0] enable);
    idle(2);
    rd(IRQ_STATUS, {22'd0, status});
    if (irq !== |(status & enable))
      fail($sformatf("irq %b with status %h and enable %h", irq, status, enable));
  endtask

  // Reset for the given cycles, the last one marked as the synchronizer
  // marks it
  task automatic hold_reset(input int cycles);
    rst = 1'b1;
    idle(cycles - 1);
    rst_last = 1'b1;
    idle(1);
    rst      = 1'b0;
    rst_last = 1'b0;
  endtask

  // Reset with the bus idle
  task automatic reset_dut(input int cycles = 4);
    @(negedge clk);
    hold_reset(cycles);
  endtask

  // A counter read returns a count between those before and after the access
  task automatic read_counter(input int port, input int index);
    longint unsigned        lower;
    longint unsigned        upper;
    logic            [31:0] low;
    logic            [31:0] high;
    bit                     err;
    int                     c = port * EVW + index;
    lower = model[c];
    apb.read(counter_reg(port, index), low, err);
    upper = model[c];
    if (err) fail($sformatf("counter %0d.%0d read error", port, index));
    apb.read(counter_reg(port, index) + 16'd4, high, err);
    if (err) fail($sformatf("counter %0d.%0d high read error", port, index));
    if ({high, low} < lower || {high, low} > upper)
      fail($sformatf(
           "counter %0d.%0d = %0d, expected %0d to %0d", port, index, {high, low}, lower, upper));
  endtask

  // --------------------------------------------------------------------------
  // Reset values
  // --------------------------------------------------------------------------
  task automatic test_reset_values();
    rd(ID, 32'h41545153);
    rd(CONFIG, 32'h0000_0100 | N);
    rd(CTRL, 32'h1);
    rd(TAU, 32'd2);
    rd(DEPTH, 32'd4);
    rd(CLASS_WT, 32'h2248);
    rd(PLANE_CTRL, 32'h3);
    rd(PLANE_STAT, 32'h33);
    rd(AGING, 32'd16);
    rd(LAG, 32'd2);
    rd(GAP_AGE, 32'd256);
    rd(INJ_CTRL, 32'h0);
    rd(INJ_BIT, 32'h0);
    rd(IRQ_STATUS, 32'h0);
    rd(IRQ_ENABLE, 32'h0);
    rd(IN_DISABLE, 32'h0);
    rd(OUT_DISABLE, 32'h0);
    rd(IN_FLUSH, 32'h0);
    rd(OUT_FLUSH, 32'h0);
    rd(PMON_WINDOW, 32'd4096);
    rd(PMON_THRESH, 32'd4);
    rd(SB_COR, 32'h0);
    rd(SB_UNC, 32'h0);
    rd(UNID_STAT, 32'h0);
    if (irq !== 1'b0) fail("irq high after reset");
    if (cfg_inj_enable !== 1'b0) fail("injection active after reset");

    for (int p = 0; p < N; p++) begin
      rd(port_reg(p, P_VOQ_THRESH), 32'd64);
      for (int c = 0; c < 4; c++) rd(port_reg(p, P_CLASS_THRESH + 8'(4 * c)), 32'd256);
      rd(port_reg(p, P_PROT_BUCKET), 32'h0C00_0280);
      rd(port_reg(p, P_SHAPER), 32'h0C00_0500);
      rd(port_reg(p, P_CLASS_QUANTUM), 32'h0018_1818);
      rd(port_reg(p, P_IN_WEIGHT_LO), 32'h1111_1111);
      rd(port_reg(p, P_IN_WEIGHT_HI), 32'h1111_1111);
      for (int i = 0; i < N; i++) rd(port_reg(p, P_QUOTA + 8'(4 * i)), QUOTA_RESET);
    end
  endtask

  // --------------------------------------------------------------------------
  // Field masks, unmapped addresses and access rules
  // --------------------------------------------------------------------------
  task automatic test_fields();
    // Global fields, with every unlisted bit written as one
    wr(CTRL, 32'hFFFF_FFFE);
    rd(CTRL, 32'h2);
    wr(TAU, 32'hFFFF_FFF6);
    rd(TAU, 32'd6);
    wr(DEPTH, 32'hFFFF_FFF0);
    rd(DEPTH, 32'd16);
    wr(CLASS_WT, 32'hFFFF_1357);
    rd(CLASS_WT, 32'h1357);
    wr(PLANE_CTRL, 32'hFFFF_FFFE);
    rd(PLANE_CTRL, 32'h2);
    wr(AGING, 32'hFFFF_FF80);
    rd(AGING, 32'd20);
    wr(LAG, 32'hFFFF_FFFD);
    rd(LAG, 32'd5);
    wr(GAP_AGE, 32'hFFFF_0001);
    rd(GAP_AGE, 32'd1);
    wr(INJ_CTRL, 32'h0003_FFFF);
    rd(INJ_CTRL, 32'h0003_01F3);
    wr(INJ_CTRL, 32'h0);
    wr(INJ_BIT, 32'hFFFF_FFFF);
    rd(INJ_BIT, 32'h1FF);
    wr(IRQ_ENABLE, 32'hFFFF_FFFF);
    rd(IRQ_ENABLE, 32'h3FF);
    wr(IN_DISABLE, 32'hFFFF_FFFF);
    rd(IN_DISABLE, 32'hFFFF);
    wr(OUT_DISABLE, 32'hFFFF_FFFF);
    rd(OUT_DISABLE, 32'hFFFF);
    wr(PMON_WINDOW, 32'hFFFF_8000);
    rd(PMON_WINDOW, 32'h8000);
    wr(PMON_THRESH, 32'hFFFF_FF01);
    rd(PMON_THRESH, 32'd1);
    if (irq !== 1'b0) fail("irq high with no status bit set");

    // Read-only registers
    reject(ID, 32'h0, 32'h41545153);
    reject(CONFIG, 32'h0, 32'h0000_0100 | N);
    reject(PLANE_STAT, 32'h0, 32'h33);
    wr(counter_reg(0, 0), 32'h0, 1'b1);
    wr(counter_reg(0, 0) + 16'd4, 32'h0, 1'b1);

    // Strobes
    wr(AGING, 32'h0000_0022, 1'b1, 4'hE);
    wr(AGING, 32'h0000_0022, 1'b1, 4'h1);
    rd(AGING, 32'd20);

    // AGING clamped to its maximum
    wr(AGING, 32'd21);
    rd(AGING, 32'd20);
    wr(AGING, 32'd255);
    rd(AGING, 32'd20);
    wr(AGING, 32'd19);
    rd(AGING, 32'd19);
    wr(AGING, 32'd1);
    rd(AGING, 32'd1);
    wr(AGING, 32'd20);
    rd(AGING, 32'd20);

    // Unmapped words
    rd(16'h003C, 32'h0, 1'b1);
    rd(16'h0064, 32'h0, 1'b1);
    rd(16'h0FFC, 32'h0, 1'b1);
    rd(16'h2000, 32'h0, 1'b1);
    rd(16'h7FFC, 32'h0, 1'b1);
    rd(16'hA000, 32'h0, 1'b1);
    rd(port_reg(3, 8'h28), 32'h0, 1'b1);
    rd(port_reg(3, 8'h3C), 32'h0, 1'b1);
    rd(port_reg(3, 8'h80), 32'h0, 1'b1);
    rd(counter_reg(2, EVW), 32'h0, 1'b1);
    rd(counter_reg(2, 63) + 16'd4, 32'h0, 1'b1);
    wr(16'h003C, 32'h1, 1'b1);
    wr(port_reg(3, 8'hFC), 32'h1, 1'b1);

    // Per-port fields
    for (int p = 0; p < N; p += 5) begin
      wr(port_reg(p, P_VOQ_THRESH), 32'hFFFF_FFFF);
      rd(port_reg(p, P_VOQ_THRESH), 32'h7FF);
      for (int c = 0; c < 4; c++) begin
        wr(port_reg(p, P_CLASS_THRESH + 8'(4 * c)), 32'hFFFF_F800 | 32'(100 + c));
        rd(port_reg(p, P_CLASS_THRESH + 8'(4 * c)), 32'(100 + c));
      end
      wr(port_reg(p, P_PROT_BUCKET), 32'hFFFF_FFFF);
      rd(port_reg(p, P_PROT_BUCKET), 32'hFFFF_0FFF);
      wr(port_reg(p, P_SHAPER), 32'hFFFF_FFFF);
      rd(port_reg(p, P_SHAPER), 32'hFFFF_0FFF);
      wr(port_reg(p, P_CLASS_QUANTUM), 32'hFF01_0203);
      rd(port_reg(p, P_CLASS_QUANTUM), 32'h0001_0203);
      wr(port_reg(p, P_IN_WEIGHT_LO), 32'h1234_5678);
      rd(port_reg(p, P_IN_WEIGHT_LO), 32'h1234_5678);
      wr(port_reg(p, P_IN_WEIGHT_HI), 32'h9ABC_DEF1);
      rd(port_reg(p, P_IN_WEIGHT_HI), 32'h9ABC_DEF1);
      wr(port_reg(p, P_QUOTA + 8'(4 * p)), 32'hF824_F81C);
      rd(port_reg(p, P_QUOTA + 8'(4 * p)), QUOTA_RESET);
    end
    rd(port_reg(1, P_VOQ_THRESH), 32'd64);
    rd(port_reg(1, P_IN_WEIGHT_LO), 32'h1111_1111);
  endtask

  // --------------------------------------------------------------------------
  // Rejected values
  // --------------------------------------------------------------------------
  task automatic test_rejects();
    wr(CTRL, 32'h1);

    // Tau and depth only while the scheduler is stopped
    reject(TAU, 32'd4, 32'd2);
    reject(DEPTH, 32'd8, 32'd4);
    sched_busy = 1'b1;
    wr(CTRL, 32'h0);
    rd(CTRL, 32'h0);
    reject(TAU, 32'd4, 32'd2);
    sched_busy = 1'b0;
    rd(CTRL, 32'h2);
    reject(TAU, 32'd3, 32'd2);
    reject(TAU, 32'd0, 32'd2);
    reject(TAU, 32'd15, 32'd2);
    reject(TAU, 32'h10, 32'd2);
    wr(TAU, 32'd14);
    rd(TAU, 32'd14);
    reject(DEPTH, 32'd0, 32'd4);
    reject(DEPTH, 32'd17, 32'd4);
    reject(DEPTH, 32'd31, 32'd4);
    wr(DEPTH, 32'd1);
    rd(DEPTH, 32'd1);
    wr(CTRL, 32'h1);
    rd(CTRL, 32'h1);

    // Zero weights and fields that must not be zero
    reject(CLASS_WT, 32'h2240, 32'h2248);
    reject(CLASS_WT, 32'h2208, 32'h2248);
    reject(CLASS_WT, 32'h2048, 32'h2248);
    reject(CLASS_WT, 32'h0248, 32'h2248);
    reject(PLANE_CTRL, 32'h0, 32'h3);
    reject(PLANE_CTRL, 32'hFFFF_FFFC, 32'h3);
    reject(AGING, 32'h0, 32'd16);
    reject(AGING, 32'hFFFF_FF00, 32'd16);
    reject(LAG, 32'h0, 32'd2);
    reject(LAG, 32'hFFFF_FFF8, 32'd2);
    reject(GAP_AGE, 32'h0, 32'd256);
    reject(GAP_AGE, 32'hFFFF_0000, 32'd256);
    reject(PMON_WINDOW, 32'h0, 32'd4096);
    reject(PMON_WINDOW, 32'hFFFF_0000, 32'd4096);
    reject(PMON_THRESH, 32'h0, 32'd4);
    reject(PMON_THRESH, 32'hFFFF_FF00, 32'd4);
    wr(GAP_AGE, 32'd65535);
    rd(GAP_AGE, 32'd65535);
    wr(PMON_WINDOW, 32'd1);
    rd(PMON_WINDOW, 32'd1);
    wr(AGING, 32'd255);
    rd(AGING, 32'd20);
    wr(LAG, 32'd7);
    rd(LAG, 32'd7);

    // Per-port zero quanta and weights
    reject(port_reg(2, P_CLASS_QUANTUM), 32'h0018_1800, 32'h0018_1818);
    reject(port_reg(2, P_CLASS_QUANTUM), 32'h0018_0018, 32'h0018_1818);
    reject(port_reg(2, P_CLASS_QUANTUM), 32'h0000_1818, 32'h0018_1818);
    reject(port_reg(2, P_IN_WEIGHT_LO), 32'h1111_1110, 32'h1111_1111);
    reject(port_reg(2, P_IN_WEIGHT_LO), 32'h0111_1111, 32'h1111_1111);
    reject(port_reg(2, P_IN_WEIGHT_HI), 32'h1111_0111, 32'h1111_1111);
  endtask

  // --------------------------------------------------------------------------
  // Quotas
  // --------------------------------------------------------------------------
  function automatic logic [31:0] quota(int prot, int other);
    return {16'(other), 16'(prot)};
  endfunction

  task automatic test_quotas();
    int e = 6;

    // Minimum and maximum of each field, with the sum at its limit
    reject(port_reg(e, P_QUOTA), quota(QUOTA_MIN_PROT - 1, 36), QUOTA_RESET);
    reject(port_reg(e, P_QUOTA), quota(28, QUOTA_MIN_OTHER - 1), QUOTA_RESET);
    reject(port_reg(e, P_QUOTA), quota(29, 36), QUOTA_RESET);
    wr(port_reg(e, P_QUOTA), quota(QUOTA_MIN_PROT, QUOTA_MIN_OTHER));
    rd(port_reg(e, P_QUOTA), quota(QUOTA_MIN_PROT, QUOTA_MIN_OTHER));
    for (int i = 1; i < 4; i++) wr(port_reg(e, P_QUOTA + 8'(4 * i)), quota(25, 24));

    // The sum is now 1024 - 4 * 15 = 964
    reject(port_reg(e, P_QUOTA), quota(QUOTA_MAX + 1, 24), quota(25, 24));
    reject(port_reg(e, P_QUOTA), quota(25, QUOTA_MAX + 1), quota(25, 24));
    wr(port_reg(e, P_QUOTA), quota(QUOTA_MAX, 40));
    rd(port_reg(e, P_QUOTA), quota(QUOTA_MAX, 40));

    // The sum is now 1019
    reject(port_reg(e, P_QUOTA + 8'd4), quota(25, 30), quota(25, 24));
    wr(port_reg(e, P_QUOTA + 8'd4), quota(25, 29));
    rd(port_reg(e, P_QUOTA + 8'd4), quota(25, 29));
    reject(port_reg(e, P_QUOTA + 8'd8), quota(26, 24), quota(25, 24));

    // Each egress has its own sum
    reject(port_reg(e + 1, P_QUOTA), quota(QUOTA_MAX, 40), QUOTA_RESET);
    rd(port_reg(e + 1, P_QUOTA + 8'd4), QUOTA_RESET);
  endtask

  // --------------------------------------------------------------------------
  // Interrupts, flush bits and cells of no identity
  // --------------------------------------------------------------------------
  task automatic event_pulse(input int port, input int index);
    @(negedge clk);
    ev_extra[port*EVW+index] = 1'b1;
    @(negedge clk);
    ev_extra[port*EVW+index] = 1'b0;
  endtask

  task automatic test_interrupts();
    // Status without enable, then enable, then W1C
    @(negedge clk);
    plane_err_drive = 2'b01;
    @(negedge clk);
    plane_err_drive = 2'b00;
    check_irq(10'h001, 10'h000);
    wr(IRQ_ENABLE, 32'h001);
    check_irq(10'h001, 10'h001);
    wr(IRQ_STATUS, 32'h0);
    check_irq(10'h001, 10'h001);
    wr(IRQ_STATUS, 32'hFFFF_FC00);
    check_irq(10'h001, 10'h001);
    wr(IRQ_STATUS, 32'h001);
    check_irq(10'h000, 10'h001);

    // Every source, with every bit enabled
    wr(IRQ_ENABLE, 32'h3FF);
    @(negedge clk);
    plane_err_drive = 2'b10;
    @(negedge clk);
    plane_err_drive = 2'b00;
    check_irq(10'h002, 10'h3FF);
    @(negedge clk);
    plane_drained_drive = 2'b01;
    @(negedge clk);
    plane_drained_drive = 2'b10;
    @(negedge clk);
    plane_drained_drive = 2'b00;
    check_irq(10'h00E, 10'h3FF);
    event_pulse(5, `ATQ_EV_ING_ECC_UNC);
    check_irq(10'h01E, 10'h3FF);
    event_pulse(N - 1, `ATQ_EV_EGR_ECC_UNC);
    check_irq(10'h03E, 10'h3FF);
    event_pulse(0, `ATQ_EV_RSQ_GAP);
    check_irq(10'h07E, 10'h3FF);
    event_pulse(9, `ATQ_EV_RASM_CRC);
    check_irq(10'h0FE, 10'h3FF);

    // Ingress flush: W1S, clears on completion, which sets bit 8
    wr(IN_FLUSH, 32'h0005);
    rd(IN_FLUSH, 32'h0005);
    wr(IN_FLUSH, 32'h0002);
    rd(IN_FLUSH, 32'h0007);
    wr(IN_FLUSH, 32'h0);
    rd(IN_FLUSH, 32'h0007);
    check_irq(10'h0FE, 10'h3FF);
    pulse(in_flush_done, 16'h0001);
    rd(IN_FLUSH, 32'h0006);
    check_irq(10'h1FE, 10'h3FF);
    wr(IRQ_STATUS, 32'h100);
    pulse(in_flush_done, 16'h0006);
    rd(IN_FLUSH, 32'h0);
    check_irq(10'h1FE, 10'h3FF);

    // Egress flush: one request pulse per written bit
    wr(IRQ_STATUS, 32'h100);
    fork
      wr(OUT_FLUSH, 32'h0410);
      begin
        @(negedge clk iff apb_if.psel && apb_if.penable && apb_if.pready);
        #1;
        if (flush_req !== 16'h0410) fail($sformatf("flush_req %h for OUT_FLUSH 0x0410", flush_req));
      end
    join
    @(negedge clk);
    if (flush_req !== 16'h0) fail($sformatf("flush_req %h held after the write", flush_req));
    rd(OUT_FLUSH, 32'h0410);
    wr(OUT_FLUSH, 32'h0);
    rd(OUT_FLUSH, 32'h0410);
    check_irq(10'h0FE, 10'h3FF);
    pulse(flush_done, 16'h0400);
    rd(OUT_FLUSH, 32'h0010);
    check_irq(10'h1FE, 10'h3FF);
    pulse(flush_done, 16'h0010);
    rd(OUT_FLUSH, 32'h0);

    // Cells of no identity
    pulse(unid_drive, 16'h8001);
    rd(UNID_STAT, 32'h8001);
    check_irq(10'h3FE, 10'h3FF);
    wr(UNID_STAT, 32'h0001);
    rd(UNID_STAT, 32'h8000);
    race_unid = 1'b1;
    wr(UNID_STAT, 32'h0001);
    @(negedge clk);
    race_unid = 1'b0;
    rd(UNID_STAT, 32'h8001);
    wr(UNID_STAT, 32'hFFFF);
    rd(UNID_STAT, 32'h0);

    // A hardware set wins over a clear in the same cycle
    wr(IRQ_STATUS, 32'h3FE);
    check_irq(10'h000, 10'h3FF);
    race_irq = 1'b1;
    wr(IRQ_STATUS, 32'h001);
    @(negedge clk);
    race_irq = 1'b0;
    check_irq(10'h001, 10'h3FF);
    wr(IRQ_ENABLE, 32'h3FE);
    check_irq(10'h001, 10'h3FE);
    wr(IRQ_STATUS, 32'h001);
    wr(IRQ_ENABLE, 32'h0);
    check_irq(10'h000, 10'h000);
  endtask

  // --------------------------------------------------------------------------
  // Error injection count, sideband totals and plane status
  // --------------------------------------------------------------------------
  task automatic test_status();
    wr(INJ_CTRL, {16'd5, 7'd0, 1'b0, 4'd3, 2'd0, 1'b1, 1'b1});
    rd(INJ_CTRL, 32'h0005_0033);
    idle(1);
    if (cfg_inj_enable !== 1'b1) fail("injection not active with COUNT 5");
    pulse(inj_done_drive, 16'h0081);
    rd(INJ_CTRL, 32'h0003_0033);
    pulse(inj_done_drive, 16'h0F00);
    rd(INJ_CTRL, 32'h0000_0032);
    idle(1);
    if (cfg_inj_enable !== 1'b0) fail("injection active with COUNT 0");

    // A write in the same cycle as a decrement takes effect
    race_inj = 1'b1;
    wr(INJ_CTRL, 32'h0009_0101);
    @(negedge clk);
    race_inj = 1'b0;
    rd(INJ_CTRL, 32'h0009_0101);
    pulse(inj_done_drive, 16'h0001);
    rd(INJ_CTRL, 32'h0008_0101);
    wr(INJ_CTRL, 32'h0);

    // Sideband totals add both planes, and a write keeps its own cycle
    @(negedge clk);
    sb_cor_drive = {8'd3, 8'd4};
    sb_unc_drive = {8'd1, 8'd0};
    idle(10);
    sb_cor_drive = '0;
    sb_unc_drive = '0;
    rd(SB_COR, 32'd70);
    rd(SB_UNC, 32'd10);
    race_cor = 1'b1;
    wr(SB_COR, 32'h0);
    @(negedge clk);
    race_cor = 1'b0;
    race_unc = 1'b1;
    wr(SB_UNC, 32'hFFFF_FFFF);
    @(negedge clk);
    race_unc = 1'b0;
    rd(SB_COR, 32'd12);
    rd(SB_UNC, 32'd11);

    @(negedge clk);
    planes_in_service = 2'b01;
    plane_empty       = 2'b10;
    plane_quarantined = 2'b10;
    rd(PLANE_STAT, 32'h0000_0221);
    planes_in_service = 2'b11;
    plane_empty       = 2'b11;
    plane_quarantined = 2'b00;
  endtask

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  task automatic test_counters();
    logic [31:0] value;
    bit          err;

    // First pass after reset, while counter words are still unwritten
    reset_dut();
    traffic = 1'b1;
    density = 2;
    read_counter(N - 1, EVW - 1);
    read_counter(0, 0);
    read_counter(N / 2, EVW / 2);
    read_counter(N - 1, EVW - 2);

    // Random counters under traffic
    for (int k = 0; k < 1500; k++) begin
      density = 1 + (k / 300);
      read_counter($urandom_range(N - 1), $urandom_range(EVW - 1));
    end

    // Reads aimed at the word that the scan reads now, whose write meets the
    // RAM read, and at the next word, which is fetched but not yet written
    density = 1;
    for (int k = 0; k < 200; k++) begin
      int scan_word;
      @(negedge clk);
      scan_word = int'(u_dut.u_cnt.scan_reg) + k % 2;
      if (scan_word % 64 == EVW) scan_word = (scan_word / 64 + 1) % N * 64;
      read_counter(scan_word / 64, scan_word % 64);
    end

    // The high word latch is shared by every counter
    apb.read(counter_reg(4, 20), value, err);
    apb.read(counter_reg(11, 2) + 16'd4, value, err);
    if (err || value !== 32'h0) fail($sformatf("shared high word %h", value));

    // Quiet, every counter exactly
    traffic = 1'b0;
    idle(3);
    for (int p = 0; p < N; p++) begin
      for (int j = 0; j < EVW; j++) begin
        read_counter(p, j);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-access and access in the first cycle after reset
  // --------------------------------------------------------------------------
  // Reset starts in the setup phase, or with in_access in the first access
  // cycle, which is a wait state only for a counter read
  task automatic reset_during_access(input logic [15:0] addr, input bit write,
                                     input logic [31:0] data, input bit in_access, input bit check,
                                     input logic [31:0] expect_data);
    logic [31:0] value;
    bit          err;
    fork
      begin
        if (write) apb.write(addr, data, err);
        else apb.read(addr, value, err);
        if (err) fail($sformatf("access %h across reset: pslverr", addr));
        if (!write && check && value !== expect_data)
          fail($sformatf("read %h across reset = %h, expected %h", addr, value, expect_data));
      end
      begin
        @(negedge clk iff apb_if.psel && (apb_if.penable == in_access));
        hold_reset(3);
      end
    join
  endtask

  task automatic first_cycle_access(input logic [15:0] addr, input logic [31:0] expect_data);
    while (apb.busy) @(negedge clk);
    apb.busy = 1'b1;
    @(negedge clk);
    hold_reset(3);

    // Setup phase in the first cycle in which the design sees rst low
    apb_if.psel    = 1'b1;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = 1'b0;
    apb_if.paddr   = addr;
    @(negedge clk);
    apb_if.penable = 1'b1;
    #1;
    while (apb_if.pready !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    if (apb_if.pslverr !== 1'b0 || apb_if.prdata !== expect_data)
      fail($sformatf("first read %h after reset = %h, expected %h", addr, apb_if.prdata, expect_data
           ));
    @(negedge clk);
    apb_if.psel    = 1'b0;
    apb_if.penable = 1'b0;
    apb.busy       = 1'b0;
  endtask

  // Setup phase in reset and the access phase held over it. PREADY stays low
  // in every reset cycle and is high in the first cycle after reset, with
  // the read data and PSLVERR of the access.
  task automatic held_over_reset(input logic [15:0] addr, input bit write, input logic [31:0] data,
                                 input bit expect_err, input logic [31:0] expect_data);
    while (apb.busy) @(negedge clk);
    apb.busy = 1'b1;
    @(negedge clk);
    rst            = 1'b1;
    apb_if.psel    = 1'b1;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = write;
    apb_if.paddr   = addr;
    apb_if.pwdata  = data;
    apb_if.pstrb   = 4'hF;

    for (int k = 0; k < 3; k++) begin
      @(negedge clk);
      apb_if.penable = 1'b1;
      rst_last       = (k == 2);
      if (apb_if.pready !== 1'b0)
        fail($sformatf("access %h held over reset: pready in reset", addr));
    end
    @(negedge clk);
    rst      = 1'b0;
    rst_last = 1'b0;
    #1;
    if (apb_if.pready !== 1'b1)
      fail($sformatf("access %h held over reset: no pready in the first cycle", addr));
    else if (apb_if.pslverr !== expect_err || (!write && apb_if.prdata !== expect_data))
      fail($sformatf(
           "access %h held over reset: prdata %h pslverr %b, expected %h %b",
           addr,
           apb_if.prdata,
           apb_if.pslverr,
           expect_data,
           expect_err
           ));

    @(negedge clk);
    apb_if.psel    = 1'b0;
    apb_if.penable = 1'b0;
    #1;
    if (apb_if.pready !== 1'b0)
      fail($sformatf("access %h held over reset: pready after completion", addr));
    apb.busy = 1'b0;
  endtask

  task automatic test_resets();
    // Written values go back to their reset values
    wr(CTRL, 32'h0);
    wr(TAU, 32'd8);
    wr(port_reg(9, P_SHAPER), 32'h0100_0100);
    reset_dut();
    rd(CTRL, 32'h1);
    rd(TAU, 32'd2);
    rd(port_reg(9, P_SHAPER), 32'h0C00_0500);

    // Accesses stretched over a reset complete after it
    wr(CTRL, 32'h0);
    reset_during_access(CTRL, 1'b0, 32'h0, 1'b0, 1'b1, 32'h1);
    reset_during_access(CTRL, 1'b1, 32'h0, 1'b0, 1'b0, 32'h0);
    rd(CTRL, 32'h2);
    first_cycle_access(ID, 32'h41545153);
    first_cycle_access(CTRL, 32'h1);
    first_cycle_access(counter_reg(3, 5), 32'h0);

    // Accesses held over reset complete in the first cycle after it
    wr(AGING, 32'd18);
    held_over_reset(AGING, 1'b0, 32'h0, 1'b0, 32'd16);
    held_over_reset(AGING, 1'b1, 32'd13, 1'b0, 32'h0);
    rd(AGING, 32'd13);
    held_over_reset(ID, 1'b0, 32'h0, 1'b0, 32'h41545153);
    held_over_reset(ID, 1'b1, 32'h0, 1'b1, 32'h0);
    held_over_reset(TAU, 1'b1, 32'd3, 1'b1, 32'h0);
    rd(TAU, 32'd2);
    held_over_reset(16'h0FFC, 1'b0, 32'h0, 1'b1, 32'h0);
    held_over_reset(counter_reg(3, 5), 1'b0, 32'h0, 1'b0, 32'h0);
    held_over_reset(counter_reg(3, 5) + 16'h4, 1'b0, 32'h0, 1'b0, 32'h0);
    wr(AGING, 32'd16);

    // Reset under traffic, in the wait states of a counter read
    traffic = 1'b1;
    density = 1;
    idle(2000);
    reset_during_access(counter_reg(2, 7), 1'b0, 32'h0, 1'b1, 1'b0, 32'h0);
    traffic = 1'b0;
    idle(3);
    rd(counter_reg(2, 7), 32'(model[2*EVW+7]));
    traffic = 1'b1;
    for (int k = 0; k < 200; k++) read_counter($urandom_range(N - 1), $urandom_range(EVW - 1));
    traffic = 1'b0;
    idle(3);
    for (int j = 0; j < EVW; j++) read_counter(N - 1, j);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    apb = new(apb_if);
    apb.reset_bus();
    hold_reset(5);
    idle(2);

    test_reset_values();
    test_fields();
    reset_dut();
    test_rejects();
    test_quotas();
    test_interrupts();
    test_status();
    test_counters();
    test_resets();

    if (collisions == 0) fail("no counter read met the write of its own word");
    if (bypasses == 0) fail("no counter read found its own word fetched");
    $display("counter reads %0d, met their own write %0d, found it fetched %0d, accesses %0d",
             counter_reads, collisions, bypasses, apb.accesses);
    idle(5);
    if (errors + apb.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED errors %0d", errors + apb.errors);
    end
    $finish;
  end

endmodule
