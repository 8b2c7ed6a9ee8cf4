// ============================================================================
// tb_flush_smoke.sv : egress flush count and restore testbench
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

module tb_flush_smoke;

  localparam N = 16;
  localparam PW = `ATQ_PORT_W;
  localparam WATCHDOG = 60000;
  localparam COUNT_CAP = 1000;
  localparam RESTORE_BOUND = 4;

  // --------------------------------------------------------------------------
  // Clock, reset and slot bus
  // --------------------------------------------------------------------------
  logic                    clk = 1'b0;
  logic                    rst = 1'b1;
  logic [`ATQ_PHASE_W-1:0] slot_phase;
  logic                    slot_start;
  logic [ `ATQ_SLOT_W-1:0] slot_count;

  always #6.25 clk = ~clk;

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count(slot_count)
  );

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic [   N-1:0] flush_req = '0;
  logic [   N-1:0] flush_active;
  logic [   N-1:0] flush_restore;
  logic [   N-1:0] flush_restore_early;
  logic [   N-1:0] flush_done;
  logic [   N-1:0] pick_valid = '0;
  logic [N*PW-1:0] pick_dest = '0;
  logic [   N-1:0] void_valid = '0;
  logic [N*PW-1:0] void_dest = '0;
  logic [   N-1:0] tw_credit_valid = '0;
  logic [N*PW-1:0] tw_credit_dest = '0;
  logic [ 2*N-1:0] chk_valid = '0;
  logic [   N-1:0] replica_owed = '0;
  logic [   N-1:0] ing_flush_busy = '0;
  logic [   N-1:0] egr_flush_idle = '1;
  logic [   N-1:0] rsq_force_idle = '1;

  atq_flush #(
      .N_PORTS(N)
  ) u_dut (
      .clk                (clk),
      .rst                (rst),
      .slot_start         (slot_start),
      .flush_req          (flush_req),
      .flush_active       (flush_active),
      .flush_restore      (flush_restore),
      .flush_restore_early(flush_restore_early),
      .flush_done         (flush_done),
      .pick_valid         (pick_valid),
      .pick_dest          (pick_dest),
      .void_valid         (void_valid),
      .void_dest          (void_dest),
      .tw_credit_valid    (tw_credit_valid),
      .tw_credit_dest     (tw_credit_dest),
      .chk_valid          (chk_valid),
      .replica_owed       (replica_owed),
      .ing_flush_busy     (ing_flush_busy),
      .egr_flush_idle     (egr_flush_idle),
      .rsq_force_idle     (rsq_force_idle)
  );

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  // outstanding holds every event up to and including the last sampled
  // cycle. The count in the design lags it by two cycles for retirements
  // and three for picks.
  int errors = 0;
  int cycle = 0;
  int outstanding         [N];
  int lag1                [N];
  int lag2                [N];
  int picks_prev          [N];
  bit model_active        [N];
  bit restore_seen        [N];
  int rise_cycle          [N];
  int first_start         [N];
  bit ready_prev          [N];
  int ready_run           [N];
  int restores            [N];
  bit restore_prev        [N];
  bit early_prev          [N];
  bit model_events_prev   [N];
  bit tb_picks_stop       [N];
  bit tb_retire_stop      [N];
  int pick_percent = 40;
  int retire_percent = 30;
  int max_pick_count = 0;
  int max_fall_count = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // --------------------------------------------------------------------------
  // Stimulus, driven on the falling edge
  // --------------------------------------------------------------------------
  // Cells are retired only once counted, up to what is outstanding.
  int forced_pick_egress = -1;
  int forced_retire_egress = -1;
  int single_pick_egress = -1;
  int single_void_egress = -1;

  always @(negedge clk) begin
    automatic int available[N];
    automatic int egress;
    pick_valid      <= '0;
    void_valid      <= '0;
    tw_credit_valid <= '0;
    chk_valid       <= '0;
    if (!rst) begin
      foreach (available[e]) available[e] = outstanding[e];
      if (single_pick_egress >= 0) begin
        pick_valid[0]    <= 1'b1;
        pick_dest[0+:PW] <= PW'(single_pick_egress);
      end
      if (single_void_egress >= 0) begin
        void_valid[0]    <= 1'b1;
        void_dest[0+:PW] <= PW'(single_void_egress);
      end
      for (int i = 0; i < N; i++) begin
        egress = (forced_pick_egress >= 0) ? forced_pick_egress : int'($urandom % N);
        if (single_pick_egress < 0 &&
            (forced_pick_egress >= 0 || int'($urandom % 100) < pick_percent) &&
            !tb_picks_stop[egress] && outstanding[egress] + N < COUNT_CAP) begin
          pick_valid[i]       <= 1'b1;
          pick_dest[i*PW+:PW] <= PW'(egress);
        end
      end
      for (int i = 0; i < N; i++) begin
        egress = (forced_retire_egress >= 0) ? forced_retire_egress : int'($urandom % N);
        if ((forced_retire_egress >= 0 || int'($urandom % 100) < retire_percent) &&
            !tb_retire_stop[egress] && available[egress] > 0) begin
          available[egress]--;
          void_valid[i]       <= 1'b1;
          void_dest[i*PW+:PW] <= PW'(egress);
        end
        egress = (forced_retire_egress >= 0) ? forced_retire_egress : int'($urandom % N);
        if ((forced_retire_egress >= 0 || int'($urandom % 100) < retire_percent) &&
            !tb_retire_stop[egress] && available[egress] > 0) begin
          available[egress]--;
          tw_credit_valid[i]       <= 1'b1;
          tw_credit_dest[i*PW+:PW] <= PW'(egress);
        end
      end
      for (int link = 0; link < 2 * N; link++) begin
        egress = link % N;
        if ((forced_retire_egress == egress ||
             (forced_retire_egress < 0 && int'($urandom % 100) < retire_percent)) &&
            !tb_retire_stop[egress] && available[egress] > 0) begin
          available[egress]--;
          chk_valid[link] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Checks, on the rising edge
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      for (int e = 0; e < N; e++) begin
        outstanding[e]       = 0;
        lag1[e]              = 0;
        lag2[e]              = 0;
        picks_prev[e]        = 0;
        model_active[e]      = 1'b0;
        restore_seen[e]      = 1'b0;
        first_start[e]       = -1;
        ready_prev[e]        = 1'b0;
        ready_run[e]         = 0;
        restore_prev[e]      = 1'b0;
        early_prev[e]        = 1'b0;
        model_events_prev[e] = 1'b0;
      end
    end else begin
      for (int e = 0; e < N; e++) begin
        automatic int picks = 0;
        automatic int falls = 0;
        automatic int design_count = int'(u_dut.count_reg[e*u_dut.COUNT_W+:u_dut.COUNT_W]);
        automatic bit whole_slot;
        automatic bit ready;
        for (int i = 0; i < N; i++) begin
          if (pick_valid[i] && pick_dest[i*PW+:PW] == PW'(e)) picks++;
          if (void_valid[i] && void_dest[i*PW+:PW] == PW'(e)) falls++;
          if (tw_credit_valid[i] && tw_credit_dest[i*PW+:PW] == PW'(e)) falls++;
        end
        falls += int'(chk_valid[e]) + int'(chk_valid[N+e]);
        if (picks > max_pick_count) max_pick_count = picks;
        if (falls > max_fall_count) max_fall_count = falls;

        // Count, two cycles behind the retirements and three behind the picks
        if (design_count != lag2[e])
          fail($sformatf("egress %0d count %0d expected %0d", e, design_count, lag2[e]));
        lag2[e]        = lag1[e];
        lag1[e]        = lag1[e] + picks_prev[e] - falls;
        picks_prev[e]  = picks;
        outstanding[e] = outstanding[e] + picks - falls;
        if (outstanding[e] < 0) fail($sformatf("egress %0d stimulus retired an uncounted cell", e));

        // Sequence outputs against the model of this cycle
        if (flush_active[e] != model_active[e])
          fail($sformatf(
               "egress %0d flush_active %0d expected %0d", e, flush_active[e], model_active[e]));
        if (flush_done[e] != restore_prev[e])
          fail($sformatf("egress %0d flush_done %0d expected %0d", e, flush_done[e], restore_prev[e]
               ));
        if (flush_restore[e] && !ready_prev[e])
          fail($sformatf("egress %0d restored when its conditions did not hold", e));
        if (flush_restore[e] && restore_seen[e])
          fail($sformatf("egress %0d restored twice in one flush", e));
        if (flush_restore[e] && !model_active[e])
          fail($sformatf("egress %0d restored while not flushing", e));
        if (flush_restore[e] != early_prev[e])
          fail($sformatf(
               "egress %0d restore %0d after early restore %0d", e, flush_restore[e], early_prev[e]
               ));
        early_prev[e] = flush_restore_early[e];

        // Restore conditions of this cycle
        if (model_active[e] && first_start[e] < 0 && slot_start) first_start[e] = cycle;
        whole_slot = first_start[e] >= 0 && cycle >= first_start[e] + `ATQ_SLOT_CYCLES;
        ready = model_active[e] && !restore_seen[e] && !flush_restore[e] && whole_slot &&
                outstanding[e] == 0 && picks == 0 && falls == 0 && !replica_owed[e] &&
                ing_flush_busy == '0 && egr_flush_idle[e] && rsq_force_idle[e];
        ready_run[e] = ready ? ready_run[e] + 1 : 0;
        if (ready_run[e] > RESTORE_BOUND)
          fail($sformatf(
               "egress %0d not restored %0d cycles after its conditions held", e, ready_run[e]));
        ready_prev[e] = ready;

        // Model state for the next cycle
        if (flush_restore[e]) begin
          restore_seen[e] = 1'b1;
          restores[e]++;
        end
        restore_prev[e] = flush_restore[e];
        if (!model_active[e] && flush_req[e]) begin
          model_active[e] = 1'b1;
          restore_seen[e] = 1'b0;
          first_start[e]  = -1;
          rise_cycle[e]   = cycle + 1;
        end else if (model_active[e] && flush_restore[e]) begin
          model_active[e] = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence helpers
  // --------------------------------------------------------------------------
  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic request(input logic [N-1:0] egresses);
    @(negedge clk);
    flush_req <= egresses;
    @(negedge clk);
    flush_req <= '0;
  endtask

  task automatic wait_done(input int egress, input int limit, input string step);
    automatic int waited = 0;
    while (model_active[egress] && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (model_active[egress])
      fail($sformatf("%s: egress %0d flush did not complete", step, egress));
  endtask

  task automatic expect_active(input int egress, input bit value, input string step);
    if (flush_active[egress] !== value)
      fail($sformatf("%s: egress %0d flush_active %0d", step, egress, flush_active[egress]));
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    int restores_before;
    foreach (restores[e]) restores[e] = 0;
    cycles(6);
    rst <= 1'b0;

    // Random counts up and down, no flush
    cycles(600);

    // Every ingress picks egress 3 in one cycle, three times
    forced_pick_egress = 3;
    cycles(3);
    forced_pick_egress = -1;
    pick_percent       = 0;
    cycles(3);
    if (outstanding[3] < 2 * N + 2) fail("egress 3 holds too few cells for the burst");

    // Every void, twin return and outlet for egress 3 in one cycle
    retire_percent       = 0;
    forced_retire_egress = 3;
    cycles(1);
    forced_retire_egress = -1;
    retire_percent       = 30;
    pick_percent         = 40;
    cycles(300);
    if (max_pick_count != N) fail($sformatf("largest pick burst %0d", max_pick_count));
    if (max_fall_count != 2 * N + 2) fail($sformatf("largest retire burst %0d", max_fall_count));

    // One egress flushed with cells in flight, replicas owed, busy ingresses
    // and a busy egress
    tb_picks_stop[5]  = 1'b1;
    replica_owed[5]   = 1'b1;
    egr_flush_idle[5] = 1'b0;
    ing_flush_busy[2] = 1'b1;
    request(N'(1) << 5);
    expect_active(5, 1'b1, "flush 5");
    tb_picks_stop[5] = 1'b0;
    cycles(30);
    tb_picks_stop[5] = 1'b1;
    replica_owed[5]  = 1'b0;
    cycles(40);
    ing_flush_busy[2] = 1'b0;
    wait (outstanding[5] == 0);
    cycles(20);
    if (!model_active[5]) fail("flush 5 completed while its egress was busy");
    egr_flush_idle[5] = 1'b1;
    wait_done(5, 50, "flush 5");
    tb_picks_stop[5]   = 1'b0;

    // Two egresses flushed at once, a third later, a repeated request
    // ignored while running. Both hold cells whatever the seed.
    tb_retire_stop[2]  = 1'b1;
    tb_retire_stop[9]  = 1'b1;
    forced_pick_egress = 2;
    cycles(1);
    forced_pick_egress = 9;
    cycles(1);
    forced_pick_egress = -1;
    tb_picks_stop[2]   = 1'b1;
    tb_picks_stop[9]   = 1'b1;
    cycles(3);
    request((N'(1) << 2) | (N'(1) << 9));
    cycles(7);
    tb_picks_stop[11] = 1'b1;
    request(N'(1) << 11);
    restores_before = restores[2];
    request(N'(1) << 2);
    expect_active(2, 1'b1, "repeat request");
    tb_retire_stop[2] = 1'b0;
    wait_done(2, 3000, "flush 2");
    wait_done(11, 3000, "flush 11");
    if (!model_active[9]) fail("flush 9 completed with cells outstanding");
    if (restores[2] != restores_before + 1) fail("repeated request restored twice");
    tb_retire_stop[9] = 1'b0;
    wait_done(9, 3000, "flush 9");
    tb_picks_stop[2]  = 1'b0;
    tb_picks_stop[9]  = 1'b0;
    tb_picks_stop[11] = 1'b0;

    // Each condition alone holds back an idle egress
    pick_percent      = 0;
    wait (outstanding[7] == 0);
    retire_percent = 0;
    cycles(4);
    for (int condition = 0; condition < 5; condition++) begin
      case (condition)
        0:       replica_owed[7] = 1'b1;
        1:       ing_flush_busy[12] = 1'b1;
        2:       egr_flush_idle[7] = 1'b0;
        3:       rsq_force_idle[7] = 1'b0;
        default: ;
      endcase
      request(N'(1) << 7);
      cycles(condition == 4 ? 0 : 40);
      if (condition != 4 && !model_active[7])
        fail($sformatf("condition %0d did not hold back the flush", condition));
      replica_owed[7]    = 1'b0;
      ing_flush_busy[12] = 1'b0;
      egr_flush_idle[7]  = 1'b1;
      rsq_force_idle[7]  = 1'b1;
      wait_done(7, 20, $sformatf("condition %0d", condition));
      @(negedge clk);
    end

    // A stray pick in the cycle that the last condition clears keeps the
    // flush running until its cell has left
    egr_flush_idle[7] = 1'b0;
    request(N'(1) << 7);
    cycles(20);
    single_pick_egress = 7;
    egr_flush_idle[7]  = 1'b1;
    @(negedge clk);
    single_pick_egress = -1;
    cycles(6);
    if (!model_active[7]) fail("flush completed with a stray pick in flight");
    forced_retire_egress = 7;
    @(negedge clk);
    forced_retire_egress = -1;
    wait_done(7, 20, "stray pick");

    // A request in the cycle of flush_restore is ignored, one in the cycle
    // of flush_done starts a new flush
    request(N'(1) << 7);
    @(posedge flush_restore[7]);
    @(negedge clk);
    flush_req <= N'(1) << 7;
    @(negedge clk);
    flush_req <= '0;
    expect_active(7, 1'b0, "request on restore");
    request(N'(1) << 7);
    @(posedge flush_restore[7]);
    @(negedge clk);
    @(negedge clk);
    flush_req <= N'(1) << 7;
    @(negedge clk);
    flush_req <= '0;
    expect_active(7, 1'b1, "request on done");
    wait_done(7, 40, "request on done");

    // A pair grant whose cell the flush discards at its first fetch, sixteen
    // times on one ingress. The replica pick comes after the discard, and the
    // flush holds until the replica's void send slot is reported.
    restores_before = restores[6];
    retire_percent  = 30;
    wait (outstanding[6] == 0);
    retire_percent = 0;
    cycles(4);
    for (int round = 0; round < 16; round++) begin
      single_pick_egress = 6;
      replica_owed[6]    = 1'b1;
      @(negedge clk);
      single_pick_egress = -1;
      request(N'(1) << 6);
      cycles(10);
      single_void_egress = 6;
      @(negedge clk);
      single_void_egress = -1;
      cycles(20);
      single_pick_egress = 6;
      replica_owed[6]    = 1'b0;
      @(negedge clk);
      single_pick_egress = -1;
      cycles(30);
      if (!model_active[6])
        fail($sformatf("round %0d: flush completed before the void slot", round));
      single_void_egress = 6;
      @(negedge clk);
      single_void_egress = -1;
      wait_done(6, 20, $sformatf("void slot round %0d", round));
      cycles(2);
      if (u_dut.count_reg[6*u_dut.COUNT_W+:u_dut.COUNT_W] != '0)
        fail($sformatf("round %0d: egress 6 count not zero after restore", round));
    end
    if (restores[6] != restores_before + 16)
      fail($sformatf("void slot rounds restored %0d times", restores[6] - restores_before));

    // Reset in mid-flush with cells outstanding
    pick_percent      = 40;
    retire_percent    = 20;
    tb_retire_stop[4] = 1'b1;
    cycles(100);
    request(N'(1) << 4);
    cycles(30);
    rst <= 1'b1;
    cycles(3);
    if (flush_active !== '0) fail("flush_active after reset");
    rst <= 1'b0;
    tb_retire_stop[4] = 1'b0;
    retire_percent    = 30;
    cycles(400);

    $display("restores per egress: %p", restores);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED errors %0d", errors);
      $fatal(1);
    end
  end

  initial begin
    wait (cycle >= WATCHDOG);
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
