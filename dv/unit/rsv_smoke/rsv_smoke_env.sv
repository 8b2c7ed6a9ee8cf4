// ============================================================================
// rsv_smoke_env.sv : scheduler with ingress, data path and egress stubs
// ============================================================================
`include "atq_defs.vh"

// The stub queues are updated in place inside clocked blocks
/* verilator lint_off BLKSEQ */

module rsv_smoke_env #(
    parameter int          N_PORTS  = 4,
    parameter bit          DIRECTED = 1'b1,
    parameter int          CYCLES   = 20000,
    parameter logic [31:0] SEED     = 32'h1357_9bdf
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int VOQS = `ATQ_VOQS;
  localparam int VOQ_W = `ATQ_VOQ_W;
  localparam int PORT_W = `ATQ_PORT_W;
  localparam int CREDIT_W = `ATQ_CREDIT_W;
  localparam int QUOTA_W = 2 * CREDIT_W;
  localparam int RECORD = 64;
  localparam int BACKLOG = 1000;

  // --------------------------------------------------------------------------
  // Slot bus and device under test
  // --------------------------------------------------------------------------
  logic                               rst = 1'b1;
  logic [           `ATQ_PHASE_W-1:0] slot_phase;
  logic                               slot_start;
  logic [            `ATQ_SLOT_W-1:0] slot_count;

  logic [           N_PORTS*VOQS-1:0] voq_pending;
  logic [           N_PORTS*VOQS-1:0] voq_head_last;
  logic [                N_PORTS-1:0] grant_valid;
  logic [          N_PORTS*VOQ_W-1:0] grant_voq;
  logic [                N_PORTS-1:0] grant_pair;
  logic [                N_PORTS-1:0] sched_valid;
  logic [                N_PORTS-1:0] sched_two;
  logic [          N_PORTS*VOQ_W-1:0] sched_voq_a;
  logic [          N_PORTS*VOQ_W-1:0] sched_voq_b;
  logic [                N_PORTS-1:0] sched_pop;
  logic [                N_PORTS-1:0] credit_valid;
  logic [         N_PORTS*PORT_W-1:0] credit_src;
  logic [                N_PORTS-1:0] credit_prot;
  logic [       N_PORTS*CREDIT_W-1:0] credit_count;
  logic [                N_PORTS-1:0] tw_credit_valid;
  logic [         N_PORTS*PORT_W-1:0] tw_credit_dest;
  logic [                N_PORTS-1:0] tw_credit_lag;
  logic [                N_PORTS-1:0] flush_active;
  logic [                N_PORTS-1:0] flush_restore;
  logic [                N_PORTS-1:0] pick_valid;
  logic [         N_PORTS*PORT_W-1:0] pick_dest;
  logic [                N_PORTS-1:0] replica_owed;
  logic [                        1:0] planes_in_service;
  logic                               cfg_sched_en;
  logic [                        3:0] cfg_tau;
  logic [                        4:0] cfg_depth;
  logic [                       15:0] cfg_class_wt;
  logic [      N_PORTS*N_PORTS*4-1:0] cfg_in_weight;
  logic [N_PORTS*N_PORTS*QUOTA_W-1:0] cfg_quota;
  logic [                N_PORTS-1:0] quota_full;

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count(slot_count)
  );

  atq_rsv #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk                (clk),
      .rst                (rst),
      .slot_phase         (slot_phase),
      .slot_start         (slot_start),
      .slot_count         (slot_count),
      .voq_pending        (voq_pending),
      .voq_head_last      (voq_head_last),
      .grant_valid        (grant_valid),
      .grant_voq          (grant_voq),
      .grant_pair         (grant_pair),
      .sched_valid        (sched_valid),
      .sched_two          (sched_two),
      .sched_voq_a        (sched_voq_a),
      .sched_voq_b        (sched_voq_b),
      .sched_pop          (sched_pop),
      .credit_valid       (credit_valid),
      .credit_src         (credit_src),
      .credit_prot        (credit_prot),
      .credit_count       (credit_count),
      .tw_credit_valid    (tw_credit_valid),
      .tw_credit_dest     (tw_credit_dest),
      .tw_credit_lag      (tw_credit_lag),
      .flush_active       (flush_active),
      .flush_restore_early(flush_restore),
      .pick_valid         (pick_valid),
      .pick_dest          (pick_dest),
      .replica_owed       (replica_owed),
      .planes_in_service  (planes_in_service),
      .cfg_sched_en       (cfg_sched_en),
      .cfg_tau            (cfg_tau),
      .cfg_depth          (cfg_depth),
      .cfg_class_wt       (cfg_class_wt),
      .cfg_in_weight      (cfg_in_weight),
      .cfg_quota          (cfg_quota),
      .quota_full         (quota_full)
  );

  // --------------------------------------------------------------------------
  // Random numbers, xorshift so that runs do not depend on the simulator seed
  // --------------------------------------------------------------------------
  logic [31:0] rng = SEED;

  function automatic int unsigned draw(int unsigned range);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng % range;
  endfunction

  // --------------------------------------------------------------------------
  // Ingress stub: packets per VOQ, status two cycles after a grant
  // --------------------------------------------------------------------------
  int pkt_q              [N_PORTS] [   VOQS] [$];
  int admitted           [N_PORTS] [   VOQS];
  int granted            [N_PORTS] [   VOQS];
  int copies             [N_PORTS] [   VOQS];
  int owed               [N_PORTS] [N_PORTS];
  int pairs_rec          [N_PORTS] [ RECORD];
  int replica_rec        [N_PORTS] [ RECORD];
  int pair_total;
  int replica_total;
  int popped             [N_PORTS] [   VOQS];
  int queued             [N_PORTS];
  int grants_rec         [N_PORTS] [ RECORD];
  int grant_log          [      $];
  int pops_rec           [N_PORTS];
  int cycle = 0;
  bit arrivals_on = 1'b0;

  task automatic add_packet(int ingress, int voq, int cells);
    pkt_q[ingress][voq].push_back(cells);
    admitted[ingress][voq] += cells;
    queued[ingress] += cells;
  endtask

  // Grants leave the design one cycle after their pick, and the VOQ state
  // of the next cycle already holds them, as atq_ing does. The flush reaches
  // the pick one cycle after the port.
  logic [N_PORTS-1:0] flush_last = '0;
  logic [N_PORTS-1:0] flush_prev = '0;
  logic [        1:0] planes_last = 2'b11;
  logic [        1:0] planes_prev = 2'b11;

  always @(posedge clk) begin
    cycle       <= cycle + 1;
    flush_last  <= flush_active;
    flush_prev  <= flush_last;
    planes_last <= planes_in_service;
    planes_prev <= planes_last;

    if (!rst) begin
      for (int i = 0; i < N_PORTS; i++) begin
        if (grant_valid[i]) begin
          automatic int v = int'(grant_voq[i*VOQ_W+:VOQ_W]);
          if (pkt_q[i][v].size() == 0) begin
            $display("ERROR N=%0d cycle %0d: ingress %0d granted empty VOQ %0d", N_PORTS, cycle, i,
                     v);
            errors++;
          end else begin
            pkt_q[i][v][0] = pkt_q[i][v][0] - 1;
            if (pkt_q[i][v][0] == 0) void'(pkt_q[i][v].pop_front());
            granted[i][v]++;
            copies[i][v] += grant_pair[i] ? 2 : 1;
            queued[i]--;
            if (int'(slot_count) < RECORD) grants_rec[i][int'(slot_count)]++;
            if (flush_prev[v%16]) begin
              $display(
                  "ERROR N=%0d cycle %0d: ingress %0d granted VOQ %0d of an egress under flush",
                  N_PORTS, cycle, i, v);
              errors++;
            end
            if (i == 0) grant_log.push_back(v);
          end
        end
      end

      // Pair grants against replica picks. Expected values come from the
      // rule alone: a pair only for class 0 with both planes, a replica pick
      // only at phase 1 and only while a pair grant of that egress is owed.
      for (int i = 0; i < N_PORTS; i++) begin
        automatic int v = int'(grant_voq[i*VOQ_W+:VOQ_W]);
        automatic int e = int'(pick_dest[i*PORT_W+:PORT_W]);
        automatic bit pair_due = grant_valid[i] && (v < 16) && (planes_prev == 2'b11);
        if (grant_pair[i] !== pair_due) begin
          $display("ERROR N=%0d cycle %0d: ingress %0d grant_pair %0b, expected %0b", N_PORTS,
                   cycle, i, grant_pair[i], pair_due);
          errors++;
        end
        if (pair_due) begin
          owed[i][v%16]++;
          pair_total++;
          if (int'(slot_count) < RECORD) pairs_rec[i][int'(slot_count)]++;
        end
        if (pick_valid[i] && !grant_valid[i]) begin
          replica_total++;
          if (int'(slot_count) < RECORD) replica_rec[i][int'(slot_count)]++;
          if (slot_phase != 3'd2 || e >= N_PORTS || owed[i][e] == 0) begin
            $display(
                "ERROR N=%0d cycle %0d: ingress %0d replica pick for egress %0d at phase %0d with %0d owed",
                N_PORTS, cycle, i, e, slot_phase, e < N_PORTS ? owed[i][e] : -1);
            errors++;
          end else begin
            owed[i][e]--;
          end
        end
        if (grant_valid[i] && (!pick_valid[i] || e != v % 16)) begin
          $display("ERROR N=%0d cycle %0d: ingress %0d grant not shown on pick_valid", N_PORTS,
                   cycle, i);
          errors++;
        end
      end

      if (arrivals_on) begin
        for (int i = 0; i < N_PORTS; i++) begin
          if (draw(100) < 30 && queued[i] < 96) begin
            add_packet(i, int'(draw(4)) * 16 + int'(draw(N_PORTS)), 1 + int'(draw(4)));
          end
        end
      end
    end

    for (int i = 0; i < N_PORTS; i++) begin
      for (int v = 0; v < VOQS; v++) begin
        voq_pending[i*VOQS+v]   <= pkt_q[i][v].size() > 0;
        voq_head_last[i*VOQS+v] <= (pkt_q[i][v].size() > 0) && (pkt_q[i][v][0] == 1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Data path stub: pops and credit returns
  // --------------------------------------------------------------------------
  typedef struct {
    int src;
    bit prot;
    int due;
  } ret_t;

  ret_t                               ret_q                [N_PORTS][$];
  ret_t                               twin_q               [N_PORTS][$];
  bit                                 pop_on = 1'b1;
  int unsigned                        pop_percent = 100;
  bit                                 auto_return = 1'b0;
  logic        [         N_PORTS-1:0] pop_mask = '1;
  logic        [         N_PORTS-1:0] auto_valid = '0;
  logic        [  N_PORTS*PORT_W-1:0] auto_src = '0;
  logic        [         N_PORTS-1:0] auto_prot = '0;
  logic        [N_PORTS*CREDIT_W-1:0] auto_count = '0;
  logic        [         N_PORTS-1:0] manual_valid = '0;
  logic        [  N_PORTS*PORT_W-1:0] manual_src = '0;
  logic        [         N_PORTS-1:0] manual_prot = '0;
  logic        [N_PORTS*CREDIT_W-1:0] manual_count = '0;
  logic        [         N_PORTS-1:0] auto_tw_valid = '0;
  logic        [  N_PORTS*PORT_W-1:0] auto_tw_dest = '0;
  logic        [         N_PORTS-1:0] manual_tw_valid = '0;
  logic        [  N_PORTS*PORT_W-1:0] manual_tw_dest = '0;

  assign sched_pop       = sched_valid & pop_mask & {N_PORTS{pop_on}};
  assign credit_valid    = auto_valid | manual_valid;
  assign credit_src      = auto_src | manual_src;
  assign credit_prot     = auto_prot | manual_prot;
  assign credit_count    = auto_count | manual_count;
  assign tw_credit_valid = auto_tw_valid | manual_tw_valid;
  assign tw_credit_dest  = auto_tw_dest | manual_tw_dest;
  assign tw_credit_lag   = auto_tw_valid;

  task automatic take_cell(int ingress, int voq);
    popped[ingress][voq]++;
    pops_rec[ingress]++;
    if (popped[ingress][voq] > copies[ingress][voq]) begin
      $display("ERROR N=%0d cycle %0d: ingress %0d sent more cells of VOQ %0d than granted",
               N_PORTS, cycle, ingress, voq);
      errors++;
    end
    // Some protected copies come back from the twin tracker instead
    if (auto_return && (voq / 16) == 0 && draw(3) == 0) begin
      twin_q[ingress].push_back('{src: voq % 16, prot: 1'b1, due: cycle + 5 + int'(draw(60))});
    end else if (auto_return) begin
      ret_q[voq%16].push_back('{src: ingress, prot: (voq / 16) == 0,
                              due: cycle + 5 + int'(draw(60))});
    end
  endtask

  always @(posedge clk) begin
    for (int i = 0; i < N_PORTS; i++) begin
      pop_mask[i] <= draw(100) < pop_percent;
      if (!rst && sched_pop[i]) begin
        take_cell(i, int'(sched_voq_a[i*VOQ_W+:VOQ_W]));
        if (sched_two[i]) take_cell(i, int'(sched_voq_b[i*VOQ_W+:VOQ_W]));
      end
    end

    // One twin return per ingress and cycle
    for (int i = 0; i < N_PORTS; i++) begin
      auto_tw_valid[i]               <= 1'b0;
      auto_tw_dest[i*PORT_W+:PORT_W] <= '0;
      if (twin_q[i].size() > 0 && twin_q[i][0].due <= cycle) begin
        automatic ret_t head = twin_q[i].pop_front();
        auto_tw_valid[i]               <= 1'b1;
        auto_tw_dest[i*PORT_W+:PORT_W] <= PORT_W'(head.src);
      end
    end

    // One return per egress and cycle, merging a run of the same counter
    for (int e = 0; e < N_PORTS; e++) begin
      auto_valid[e]                    <= 1'b0;
      auto_src[e*PORT_W+:PORT_W]       <= '0;
      auto_prot[e]                     <= 1'b0;
      auto_count[e*CREDIT_W+:CREDIT_W] <= '0;
      if (ret_q[e].size() > 0 && ret_q[e][0].due <= cycle) begin
        automatic ret_t head = ret_q[e].pop_front();
        automatic int   count = 1;
        while (ret_q[e].size() > 0 && count < 3 && ret_q[e][0].src == head.src &&
               ret_q[e][0].prot == head.prot && ret_q[e][0].due <= cycle) begin
          void'(ret_q[e].pop_front());
          count++;
        end
        auto_valid[e]                    <= 1'b1;
        auto_src[e*PORT_W+:PORT_W]       <= PORT_W'(head.src);
        auto_prot[e]                     <= head.prot;
        auto_count[e*CREDIT_W+:CREDIT_W] <= CREDIT_W'(count);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  task automatic set_quota(int egress, int ingress, int prot, int other);
    cfg_quota[(egress*N_PORTS+ingress)*QUOTA_W+:QUOTA_W] = {CREDIT_W'(other), CREDIT_W'(prot)};
  endtask

  task automatic set_weight(int egress, int ingress, int weight);
    cfg_in_weight[(egress*N_PORTS+ingress)*4+:4] = 4'(weight);
  endtask

  task automatic defaults();
    planes_in_service = 2'b11;
    cfg_sched_en      = 1'b1;
    cfg_tau           = 4'd2;
    cfg_depth         = 5'd4;
    cfg_class_wt      = `ATQ_RST_CLASS_WT;
    pop_on            = 1'b1;
    pop_percent       = 100;
    auto_return       = 1'b0;
    arrivals_on       = 1'b0;
    manual_valid      = '0;
    manual_src        = '0;
    manual_prot       = '0;
    manual_count      = '0;
    manual_tw_valid   = '0;
    manual_tw_dest    = '0;
    flush_active      = '0;
    flush_restore     = '0;
    for (int e = 0; e < N_PORTS; e++) begin
      for (int i = 0; i < N_PORTS; i++) begin
        set_quota(e, i, 30, 30);
        set_weight(e, i, 1);
      end
    end
  endtask

  task automatic clear_model();
    for (int i = 0; i < N_PORTS; i++) begin
      queued[i]   = 0;
      pops_rec[i] = 0;
      for (int v = 0; v < VOQS; v++) begin
        pkt_q[i][v].delete();
        admitted[i][v] = 0;
        granted[i][v]  = 0;
        copies[i][v]   = 0;
        popped[i][v]   = 0;
      end
      for (int e = 0; e < N_PORTS; e++) owed[i][e] = 0;
      for (int s = 0; s < RECORD; s++) begin
        grants_rec[i][s]  = 0;
        pairs_rec[i][s]   = 0;
        replica_rec[i][s] = 0;
      end
    end
    pair_total    = 0;
    replica_total = 0;
    for (int e = 0; e < N_PORTS; e++) ret_q[e].delete();
    for (int i = 0; i < N_PORTS; i++) twin_q[i].delete();
    grant_log.delete();
  endtask

  task automatic reset_dut();
    rst = 1'b1;
    repeat (6) @(posedge clk);
    #1;
    rst = 1'b0;
  endtask

  // Returns after the clock edge that starts the given slot and phase
  task automatic wait_cycle(int slot, int phase);
    while (!(int'(slot_count) == slot && int'(slot_phase) == phase)) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic check_grants(string name, int ingress, int expected[]);
    for (int s = 0; s < expected.size(); s++) begin
      if (grants_rec[ingress][s] != expected[s]) begin
        $display("ERROR N=%0d %s: ingress %0d slot %0d granted %0d, expected %0d", N_PORTS, name,
                 ingress, s, grants_rec[ingress][s], expected[s]);
        errors++;
      end
    end
  endtask

  task automatic check_log(string name, int expected[]);
    if (grant_log.size() != expected.size()) begin
      $display("ERROR N=%0d %s: %0d grants, expected %0d", N_PORTS, name, grant_log.size(),
               expected.size());
      errors++;
    end
    for (int k = 0; k < expected.size() && k < grant_log.size(); k++) begin
      if (grant_log[k] != expected[k]) begin
        $display("ERROR N=%0d %s: grant %0d on VOQ 0x%0h, expected 0x%0h", N_PORTS, name, k,
                 grant_log[k], expected[k]);
        errors++;
      end
    end
  endtask

  task automatic expect_bit(string name, bit seen, bit expected);
    if (seen !== expected) begin
      $display("ERROR N=%0d %s: saw %0b, expected %0b", N_PORTS, name, seen, expected);
      errors++;
    end
  endtask

  task automatic manual_return(int egress, int ingress, bit prot, int count);
    manual_valid[egress]                    = 1'b1;
    manual_src[egress*PORT_W+:PORT_W]       = PORT_W'(ingress);
    manual_prot[egress]                     = prot;
    manual_count[egress*CREDIT_W+:CREDIT_W] = CREDIT_W'(count);
    @(posedge clk);
    #1;
    manual_valid = '0;
    manual_src   = '0;
    manual_prot  = '0;
    manual_count = '0;
  endtask

  task automatic manual_twin(int ingress, int egress);
    manual_tw_valid[ingress]               = 1'b1;
    manual_tw_dest[ingress*PORT_W+:PORT_W] = PORT_W'(egress);
    @(posedge clk);
    #1;
    manual_tw_valid = '0;
    manual_tw_dest  = '0;
  endtask

  task automatic check_record(string name, string what, int ingress, int seen[N_PORTS][RECORD],
                              int expected[]);
    for (int s = 0; s < expected.size(); s++) begin
      if (seen[ingress][s] != expected[s]) begin
        $display("ERROR N=%0d %s: ingress %0d slot %0d made %0d %s, expected %0d", N_PORTS, name,
                 ingress, s, seen[ingress][s], what, expected[s]);
        errors++;
      end
    end
  endtask

  // Credit counters of the design, read to compare with worked-out values
  logic [N_PORTS*2*(CREDIT_W+1)-1:0] dut_credit[N_PORTS];

  for (genvar e = 0; e < N_PORTS; e++) begin : g_peek
    assign dut_credit[e] = u_dut.g_egress[e].u_egress.credit_live;
  end

  function automatic int credit_of(int egress, int ingress, bit prot);
    logic signed [CREDIT_W:0] value;
    value = dut_credit[egress][(ingress*2+(prot?0 : 1))*(CREDIT_W+1)+:CREDIT_W+1];
    return int'(value);
  endfunction

  task automatic expect_credit(string name, int egress, int ingress, bit prot, int expected);
    automatic int seen = credit_of(egress, ingress, prot);
    if (seen != expected) begin
      $display("ERROR N=%0d %s: credit of ingress %0d egress %0d %s is %0d, expected %0d", N_PORTS,
               name, ingress, egress, prot ? "protected" : "other", seen, expected);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Directed cases, expectations worked out by hand for N = 4 and tau = 2
  // --------------------------------------------------------------------------
  // CRI of ingress i in slot t is (i + 2t) mod 4, tables move from ingress i
  // to ingress i+1, and a grant in slot t targets slot t + CRI + 1.
  // Class 1, so that every grant is one cell
  task automatic case_ring_share();
    int expected_0[] = '{2, 2, 2, 2, 0, 0, 0, 2, 0};
    int expected_1[] = '{2, 2, 0, 2, 0, 2, 2, 2, 0};
    defaults();
    clear_model();
    add_packet(0, 'h13, BACKLOG);
    add_packet(1, 'h13, BACKLOG);
    reset_dut();
    wait_cycle(9, 0);
    check_grants("ring share", 0, expected_0);
    check_grants("ring share", 1, expected_1);
  endtask

  task automatic case_one_plane();
    int expected_0[] = '{1, 1, 1, 1, 0, 1, 0};
    int expected_1[] = '{1, 1, 0, 1, 0, 1, 0};
    defaults();
    planes_in_service = 2'b01;
    clear_model();
    add_packet(0, 3, BACKLOG);
    add_packet(1, 3, BACKLOG);
    reset_dut();
    wait_cycle(7, 0);
    check_grants("one plane", 0, expected_0);
    check_grants("one plane", 1, expected_1);

    // Protected grants with one plane are single, one credit each
    expect_bit("one plane pairs", pair_total == 0, 1'b1);
    expect_bit("one plane replicas", replica_total == 0, 1'b1);
    expect_credit("one plane", 3, 0, 1'b1, 25);
    expect_credit("one plane", 3, 1, 1'b1, 26);
  endtask

  // Weights 1, 2, 1, 1 give classes 0, 1, 1, 2 and then a reload
  task automatic case_class_wrr();
    int expected[] = '{'h01, 'h12, 'h12, 'h23, 'h01, 'h12, 'h12, 'h23};
    defaults();
    cfg_class_wt = 16'h1121;
    clear_model();
    for (int k = 0; k < 8; k++) begin
      add_packet(0, 'h01, 1);
      add_packet(0, 'h12, 1);
      add_packet(0, 'h23, 1);
    end
    reset_dut();
    // Replica picks of the class 0 pairs take some A picks, so wait longer
    wait_cycle(8, 0);
    while (grant_log.size() > 8) void'(grant_log.pop_back());
    check_log("class wrr", expected);
  endtask

  // Egresses 0 and 1 of class 1 have no credit, so they are no candidates
  // and a window of depth 1 still reaches egress 2
  task automatic case_window();
    int expected[] = '{2, 2, 2, 2, 2, 2};
    defaults();
    cfg_depth = 5'd1;
    set_quota(0, 0, 30, 0);
    set_quota(1, 0, 30, 0);
    clear_model();
    add_packet(0, 'h10, BACKLOG);
    add_packet(0, 'h11, BACKLOG);
    add_packet(0, 'h12, BACKLOG);
    reset_dut();
    wait_cycle(6, 0);
    check_grants("window", 0, expected);
    expect_bit("window egress", granted[0]['h12] == 12, 1'b1);
  endtask

  // A three-cell packet of class 1 holds class 2 off egress 2
  task automatic case_lock();
    int expected[] = '{'h12, 'h12, 'h12, 'h22, 'h22, 'h22, 'h22, 'h22};
    defaults();
    cfg_class_wt = 16'h1111;
    clear_model();
    add_packet(0, 'h12, 3);
    for (int k = 0; k < 5; k++) add_packet(0, 'h22, 1);
    reset_dut();
    wait_cycle(6, 0);
    check_log("lock", expected);
  endtask

  // Quota 4, cut to 2 (credit -2), raised to 6 while negative, two returns.
  // The second return at phase 0 of slot 6 brings the counter to 0, so the
  // held increase is applied in that cycle and both picks of slot 6 grant.
  task automatic case_quota();
    int expected[] = '{2, 2, 0, 0, 0, 0, 2, 2, 0, 0, 0};
    defaults();
    set_quota(1, 0, 30, 4);
    clear_model();
    add_packet(0, 'h11, BACKLOG);
    reset_dut();
    expect_bit("quota full at start", quota_full[1], 1'b1);
    wait_cycle(3, 2);
    expect_bit("quota full after grants", quota_full[1], 1'b0);
    set_quota(1, 0, 30, 2);
    wait_cycle(4, 2);
    expect_credit("quota cut", 1, 0, 1'b0, -2);
    set_quota(1, 0, 30, 6);
    wait_cycle(5, 2);
    expect_credit("quota raise held", 1, 0, 1'b0, -2);
    manual_return(1, 0, 1'b0, 1);
    wait_cycle(6, 0);
    manual_return(1, 0, 1'b0, 1);
    expect_credit("quota raise applied", 1, 0, 1'b0, 4);
    wait_cycle(11, 0);
    check_grants("quota", 0, expected);
    expect_bit("quota full before returns", quota_full[1], 1'b0);
    cfg_sched_en = 1'b0;
    manual_return(1, 0, 1'b0, 6);
    expect_bit("quota full after returns", quota_full[1], 1'b1);
    expect_bit("other egress quota full", quota_full[0], 1'b1);
  endtask

  // No pops until slot 11, so entries of earlier laps block the ring
  task automatic case_stale_entry();
    // Grants stop once the oldest untaken entry (due at slot 1) is four slots
    // old, and resume as the read pointer catches up after slot 11
    int expected[] = '{2, 2, 2, 2, 2, 0, 0, 0, 0, 0, 0, 0, 1, 2};
    defaults();
    for (int e = 0; e < N_PORTS; e++) set_weight(e, 0, 15);
    pop_on = 1'b0;
    clear_model();
    add_packet(0, 'h12, BACKLOG);
    reset_dut();
    wait_cycle(11, 0);
    expect_bit("stale offer", sched_valid[0] && sched_two[0], 1'b1);
    pop_on = 1'b1;
    wait_cycle(14, 0);
    check_grants("stale entry", 0, expected);
    if (pops_rec[0] != 11) begin
      $display("ERROR N=%0d stale entry: %0d cells sent by slot 14, expected 11", N_PORTS,
               pops_rec[0]);
      errors++;
    end
  endtask

  // Depth 1 with allowances 8 and 120: each ingress ends with its window on
  // an egress it has no allowance for, while the other ingress still has
  // demand and allowance there, so neither egress is reloaded. Every admitted
  // cell must still be granted.
  task automatic case_window_allowance();
    defaults();
    cfg_depth = 5'd1;
    set_weight(1, 0, 1);
    set_weight(2, 0, 15);
    set_weight(1, 1, 15);
    set_weight(2, 1, 1);
    clear_model();
    add_packet(0, 'h11, 9);
    add_packet(0, 'h12, 25);
    add_packet(1, 'h11, 25);
    add_packet(1, 'h12, 9);
    reset_dut();
    wait_cycle(200, 0);
    if (queued[0] + queued[1] != 0) begin
      $display(
          "ERROR N=%0d window allowance: %0d and %0d cells never granted, ingress 0 VOQ 0x11 holds %0d, ingress 1 VOQ 0x12 holds %0d",
          N_PORTS, queued[0], queued[1], admitted[0]['h11] - granted[0]['h11],
          admitted[1]['h12] - granted[1]['h12]);
      errors++;
    end
  endtask

  // Two single-cell protected packets and a protected quota of 3. The first
  // pair grant leaves one credit, too few for the second, until a twin return
  // at slot 4. Each pair gets its replica pick at pick A of the next slot, in
  // the table cleared by ingress 3 in the slot before (slots 1 and 5).
  task automatic case_pair();
    int expected_pairs   [] = '{1, 0, 0, 0, 1, 0, 0, 0};
    int expected_replicas[] = '{0, 1, 0, 0, 0, 1, 0, 0};
    defaults();
    set_quota(2, 0, 3, 30);
    clear_model();
    add_packet(0, 'h02, 1);
    add_packet(0, 'h02, 1);
    reset_dut();
    wait_cycle(0, 3);
    expect_credit("pair grant", 2, 0, 1'b1, 1);
    expect_bit("pair owed", replica_owed[2], 1'b1);
    wait_cycle(1, 2);
    expect_bit("pair replica done", replica_owed[2], 1'b0);
    wait_cycle(4, 0);
    expect_credit("pair blocked", 2, 0, 1'b1, 1);
    manual_twin(0, 2);
    expect_credit("twin return", 2, 0, 1'b1, 2);
    wait_cycle(9, 0);
    check_record("pair", "pair grants", 0, pairs_rec, expected_pairs);
    check_record("pair", "replica picks", 0, replica_rec, expected_replicas);
    expect_credit("pair second", 2, 0, 1'b1, 0);
    if (popped[0]['h02] != 4) begin
      $display("ERROR N=%0d pair: %0d entries of VOQ 2 sent, expected 4", N_PORTS, popped[0]['h02]);
      errors++;
    end

    // An egress return and a twin return on one counter in one cycle
    manual_valid[2]                    = 1'b1;
    manual_src[2*PORT_W+:PORT_W]       = PORT_W'(0);
    manual_prot[2]                     = 1'b1;
    manual_count[2*CREDIT_W+:CREDIT_W] = CREDIT_W'(2);
    manual_tw_valid[0]                 = 1'b1;
    manual_tw_dest[0+:PORT_W]          = PORT_W'(2);
    @(posedge clk);
    #1;
    manual_valid    = '0;
    manual_src      = '0;
    manual_prot     = '0;
    manual_count    = '0;
    manual_tw_valid = '0;
    manual_tw_dest  = '0;
    expect_credit("pair returns", 2, 0, 1'b1, 3);
    expect_bit("pair quota full", quota_full[2], 1'b1);
  endtask

  // Tau 3 keeps every table at its own ingress, so ingress 0 is the first
  // reserver (CRI 3) of the slot it last reserved (CRI 0) four slots later.
  // Two pairs fill its table in slot 0. Slot 1 clears it, the replica takes
  // pick A and the third pair pick B. The two replicas still owed wait for
  // the clears of slots 5 and 9.
  task automatic case_first_last();
    int expected_pairs   [] = '{2, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    int expected_replicas[] = '{0, 1, 0, 0, 0, 1, 0, 0, 0, 1, 0};
    defaults();
    cfg_tau = 4'd3;
    clear_model();
    for (int k = 0; k < 3; k++) add_packet(0, 'h02, 1);
    reset_dut();
    wait_cycle(15, 0);
    check_record("first and last", "pair grants", 0, pairs_rec, expected_pairs);
    check_record("first and last", "replica picks", 0, replica_rec, expected_replicas);
    expect_credit("first and last", 2, 0, 1'b1, 24);
    if (popped[0]['h02] != 6) begin
      $display("ERROR N=%0d first and last: %0d entries of VOQ 2 sent, expected 6", N_PORTS,
               popped[0]['h02]);
      errors++;
    end
  endtask

  // Flush of egress 1 with replicas owed, a negative counter and a held
  // increase. Ordinary grants for egress 1 stop, replica picks go on, returns
  // are dropped, and the restore sets every counter of egress 1 to its quota.
  task automatic case_flush();
    int pairs_before;
    int credit_before;
    int owed_before;
    int replicas_before;
    int grants_before;
    int wait_slots;
    defaults();
    set_quota(1, 0, 10, 30);
    clear_model();
    add_packet(0, 'h01, BACKLOG);
    add_packet(0, 'h12, BACKLOG);
    reset_dut();
    wait_cycle(2, 4);

    // The grant of pick B leaves its register at phase 4 and takes its
    // credits with the next edge, so the account is taken after that edge
    flush_active[1] = 1'b1;
    @(posedge clk);
    #1;
    pairs_before = 0;
    for (int s = 0; s < RECORD; s++) pairs_before += pairs_rec[0][s];
    credit_before = 10 - 2 * pairs_before;
    owed_before   = owed[0][1];
    expect_credit("flush start", 1, 0, 1'b1, credit_before);
    expect_bit("flush start owes a replica", owed_before > 0, 1'b1);
    replicas_before = replica_total;
    grants_before   = granted[0]['h01];

    // Cut ingress 0 below its held credits, raise ingress 1
    set_quota(1, 0, 1, 30);
    set_quota(1, 1, 30, 40);
    @(posedge clk);
    #1;
    expect_credit("flush cut", 1, 0, 1'b1, credit_before - 9);
    expect_credit("flush raise held", 1, 1, 1'b0, 30);
    manual_return(1, 0, 1'b1, 2);
    manual_twin(0, 1);
    expect_credit("flush return dropped", 1, 0, 1'b1, credit_before - 9);

    wait_slots = 0;
    while (replica_owed[1] && wait_slots < 40) begin
      wait_cycle(int'(slot_count) + 1, 0);
      wait_slots++;
    end
    expect_bit("flush replicas done", replica_owed[1], 1'b0);
    expect_bit("flush replicas made", replica_total - replicas_before == owed_before, 1'b1);
    expect_bit("flush no grant", granted[0]['h01] == grants_before, 1'b1);
    expect_bit("flush other egress", granted[0]['h12] > 0, 1'b1);

    flush_restore[1] = 1'b1;
    @(posedge clk);
    #1;
    flush_restore[1] = 1'b0;
    flush_active[1]  = 1'b0;
    @(posedge clk);
    #1;
    expect_credit("flush restore", 1, 0, 1'b1, 1);
    expect_credit("flush restore raise", 1, 1, 1'b0, 40);
    expect_bit("flush restore full", quota_full[1], 1'b1);

    // One credit is too few for a pair
    wait_cycle(int'(slot_count) + 3, 0);
    expect_bit("flush one credit", granted[0]['h01] == grants_before, 1'b1);
    set_quota(1, 0, 10, 30);
    wait_cycle(int'(slot_count) + 3, 0);
    expect_bit("flush grants resume", granted[0]['h01] > grants_before, 1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Random traffic, then drain and account
  // --------------------------------------------------------------------------
  task automatic case_random();
    defaults();
    for (int e = 0; e < N_PORTS; e++) begin
      for (int i = 0; i < N_PORTS; i++) begin
        set_quota(e, i, 8 + int'(draw(24)), 8 + int'(draw(24)));
        set_weight(e, i, 1 + int'(draw(15)));
      end
    end
    pop_percent = 70;
    auto_return = 1'b1;
    clear_model();
    reset_dut();
    arrivals_on = 1'b1;

    for (int c = 0; c < CYCLES; c++) begin
      @(posedge clk);
      #1;
      if (slot_phase == 3'd0 && draw(200) == 0) begin
        planes_in_service = (draw(3) == 0) ? 2'b01 : (draw(2) == 0 ? 2'b10 : 2'b11);
      end
      if (draw(2000) == 0) cfg_sched_en = 1'b0;
      if (draw(200) == 0) cfg_sched_en = 1'b1;
      if (draw(500) == 0) begin
        set_quota(int'(draw(N_PORTS)), int'(draw(N_PORTS)), 4 + int'(draw(28)), 4 + int'(draw(28)));
      end
    end

    arrivals_on       = 1'b0;
    cfg_sched_en      = 1'b1;
    planes_in_service = 2'b11;
    pop_percent       = 100;
    for (int c = 0; c < 40000; c++) begin
      automatic int left = 0;
      @(posedge clk);
      #1;
      for (int i = 0; i < N_PORTS; i++) left += queued[i];
      for (int e = 0; e < N_PORTS; e++) left += ret_q[e].size() + twin_q[e].size();
      // Entries of later target slots are not offered yet
      for (int i = 0; i < N_PORTS; i++) begin
        for (int v = 0; v < VOQS; v++) left += copies[i][v] - popped[i][v];
      end
      if (left == 0 && sched_valid == '0 && credit_valid == '0 && tw_credit_valid == '0 &&
          replica_owed == '0) begin
        break;
      end
    end
    repeat (10) @(posedge clk);
    #1;

    for (int i = 0; i < N_PORTS; i++) begin
      for (int v = 0; v < VOQS; v++) begin
        if (granted[i][v] != admitted[i][v] || popped[i][v] != copies[i][v]) begin
          if (errors < 8) begin
            $display("ERROR N=%0d random: ingress %0d VOQ 0x%0h admitted %0d granted %0d sent %0d",
                     N_PORTS, i, v, admitted[i][v], granted[i][v], popped[i][v]);
          end
          errors++;
        end
      end
    end
    if (quota_full != '1) begin
      $display("ERROR N=%0d random: quota_full 0x%0h after drain", N_PORTS, quota_full);
      errors++;
    end
    begin
      automatic int total = 0;
      automatic int left = 0;
      for (int i = 0; i < N_PORTS; i++) begin
        left += queued[i];
        for (int v = 0; v < VOQS; v++) total += granted[i][v];
      end
      for (int i = 0; i < N_PORTS; i++) begin
        for (int e = 0; e < N_PORTS; e++) left += owed[i][e];
      end
      $display(
          "N=%0d random: %0d cells granted and sent, %0d pairs, %0d replica picks, %0d never granted or owed",
          N_PORTS, total, pair_total, replica_total, left);
      if (pair_total != replica_total || pair_total == 0) begin
        $display("ERROR N=%0d random: %0d pair grants and %0d replica picks", N_PORTS, pair_total,
                 replica_total);
        errors++;
      end
    end
  endtask

  initial begin
    done   = 1'b0;
    errors = 0;
    defaults();
    clear_model();
    if (DIRECTED) begin
      case_ring_share();
      case_one_plane();
      case_class_wrr();
      case_window();
      case_lock();
      case_quota();
      case_stale_entry();
      case_window_allowance();
      case_pair();
      case_first_last();
      case_flush();
    end
    case_random();
    done = 1'b1;
  end

endmodule

/* verilator lint_on BLKSEQ */
