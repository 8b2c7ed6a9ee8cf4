// ============================================================================
// rsv_env.sv : model-checked environment of one reservation scheduler
// ============================================================================
`include "atq_defs.vh"

module rsv_env #(
    parameter int N_PORTS = 16
) (
    input  logic        clk,
    input  int unsigned seed,
    input  logic        start,
    output logic        done,
    output int          errors
);

  import atq_ref_pkg::*;

  localparam int VOQS = `ATQ_VOQS;
  localparam int VOQ_W = `ATQ_VOQ_W;
  localparam int PORT_W = `ATQ_PORT_W;
  localparam int CREDIT_W = `ATQ_CREDIT_W;
  localparam int QUOTA_W = 2 * CREDIT_W;
  localparam int RING = 64;
  localparam int PROT_DEF = (N_PORTS == 16) ? 28 : 48;
  localparam int OTHR_DEF = (N_PORTS == 16) ? 36 : 80;
  localparam int PROT_MIN = 25;
  localparam int OTHR_MIN = 24;
  localparam int SUM_MAX = `ATQ_QUOTA_MAX / N_PORTS;
  localparam int MAX_ERR = 12;

  // Episode kinds
  localparam int EP_RANDOM = 0;
  localparam int EP_RING = 1;
  localparam int EP_DECREASE = 2;
  localparam int EP_MOVE = 3;
  localparam int EP_HOT_ONE = 4;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  logic                               rst;
  logic [           `ATQ_PHASE_W-1:0] slot_phase;
  logic                               slot_start;
  logic [            `ATQ_SLOT_W-1:0] slot_count;
  logic [           N_PORTS*VOQS-1:0] voq_pending;
  logic [           N_PORTS*VOQS-1:0] voq_head_last;
  wire  [                N_PORTS-1:0] grant_valid;
  wire  [          N_PORTS*VOQ_W-1:0] grant_voq;
  wire  [                N_PORTS-1:0] sched_valid;
  wire  [                N_PORTS-1:0] sched_two;
  wire  [          N_PORTS*VOQ_W-1:0] sched_voq_a;
  wire  [          N_PORTS*VOQ_W-1:0] sched_voq_b;
  wire  [                N_PORTS-1:0] sched_pop;
  logic [                N_PORTS-1:0] pop_enable;
  logic [                N_PORTS-1:0] credit_valid;
  logic [         N_PORTS*PORT_W-1:0] credit_src;
  logic [                N_PORTS-1:0] credit_prot;
  logic [       N_PORTS*CREDIT_W-1:0] credit_count;
  logic [            `ATQ_PLANES-1:0] planes_in_service;
  logic                               cfg_sched_en;
  logic [                        3:0] cfg_tau;
  logic [                        4:0] cfg_depth;
  logic [                       15:0] cfg_class_wt;
  logic [      N_PORTS*N_PORTS*4-1:0] cfg_in_weight;
  logic [N_PORTS*N_PORTS*QUOTA_W-1:0] cfg_quota;
  wire  [                N_PORTS-1:0] quota_full;
  wire  [                N_PORTS-1:0] grant_pair;
  wire  [                N_PORTS-1:0] pick_valid;
  wire  [         N_PORTS*PORT_W-1:0] pick_dest;
  wire  [                N_PORTS-1:0] replica_owed;
  logic [                N_PORTS-1:0] tw_credit_valid;
  logic [         N_PORTS*PORT_W-1:0] tw_credit_dest;
  logic [                N_PORTS-1:0] tw_credit_lag;
  logic [                N_PORTS-1:0] flush_active;
  logic [                N_PORTS-1:0] flush_restore;

  // The data path takes an offered entry in the cycle it is offered
  assign sched_pop = sched_valid & pop_enable;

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
  // Random numbers
  // --------------------------------------------------------------------------
  logic [31:0] rng;

  function automatic int draw(int range);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return int'(rng % 32'(range));
  endfunction

  // --------------------------------------------------------------------------
  // Testbench state
  // --------------------------------------------------------------------------
  typedef struct {
    int due;
    int src;
    bit prot;
  } return_t;

  // Ingress VOQs as packets of remaining ungranted cells
  int pkt_q[N_PORTS][VOQS][$];
  int voq_cells[N_PORTS][VOQS];

  // Send schedule, one ring place per target slot
  int entry_slot[N_PORTS][RING];
  int entry_fill[N_PORTS][RING];
  int entry_voq[N_PORTS][RING][2];
  bit entry_pair[N_PORTS][RING][2];

  // Credit returns of atq_twin, per ingress, for pair and replica cells
  return_t tw_q[N_PORTS][$];

  // Credit returns waiting at each egress
  return_t ret_q[N_PORTS][$];
  int outstanding[N_PORTS][N_PORTS][2];

  // Independent ring and table tracker
  int table_of[N_PORTS];
  int table_cnt[N_PORTS][N_PORTS];
  int table_cap[N_PORTS];
  int send_stamp[RING];
  int send_cnt[RING][N_PORTS];

  // Quotas as written, and history for mismatch reports
  int quota[N_PORTS][N_PORTS][2];
  int quota_cycle[N_PORTS][N_PORTS];
  int return_cycle[N_PORTS][N_PORTS][2];
  int voq_ptr[N_PORTS][4];

  // Grant delayed by one cycle before the VOQ state changes
  bit held_valid[N_PORTS];
  int held_voq[N_PORTS];

  // Expected picks of the cycle in flight, and of the cycle before, whose
  // grants leave the design's registers in this cycle
  bit exp_valid[N_PORTS];
  int exp_voq[N_PORTS];
  bit exp_pair[N_PORTS];
  bit exp_replica[N_PORTS];
  bit out_valid[N_PORTS];
  int out_voq[N_PORTS];
  bit out_pair[N_PORTS];
  bit out_replica[N_PORTS];

  // Flush events of the model, one cycle behind the ports, because the
  // design registers both flush inputs
  int model_flush_on;
  int model_restore;
  bit popped_last[N_PORTS];

  // Loop bounds kept in variables so that the loops are not unrolled
  int np = N_PORTS;
  int nv = VOQS;
  int nr = RING;

  // Configuration vectors, built here and written whole, because this
  // simulator lost nonblocking writes to parts of a vector made in a loop
  logic [N_PORTS*N_PORTS*4-1:0] weight_vec;
  logic [N_PORTS*N_PORTS*QUOTA_W-1:0] quota_vec;

  // Current cycle
  int cycle;
  int abs_slot;
  int phase;
  int tau;
  int planes;
  int episode;
  int kind;
  bit failed_episode;
  bit arrivals_on;
  int hot_egress;
  int return_min;
  int return_span;

  // Directed case evidence
  int kind_list[7] = '{EP_RING, EP_DECREASE, EP_MOVE, EP_HOT_ONE, EP_RANDOM, EP_RANDOM, EP_RANDOM};
  int hot_grants[N_PORTS];
  int last_grant[N_PORTS];
  int first_cnt;
  int last_cnt;
  int last_prev;
  int ring_hits;
  int ring_slot;
  int ring_first;
  int ring_last;
  int ring_table;
  int negative_seen;
  int held_seen;
  int neg_blocked;

  // Replication and flush evidence
  int pair_grants;
  int replica_picks;
  int replica_one_plane;
  int twin_returns;
  int ring_replica_hits;
  int flush_egress;
  int flush_start;
  int flushes_done;
  int flush_replicas;
  int flush_ignored;
  int pair_limit;
  bit flush_restore_on;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic int cri(int ingress, int slot);
    return (ingress + tau * (slot % N_PORTS)) % N_PORTS;
  endfunction

  function automatic int popcount2(logic [1:0] value);
    return int'(value[0]) + int'(value[1]);
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= MAX_ERR) begin
      $display("ERROR N=%0d seed=%0d episode=%0d kind=%0d cycle=%0d slot=%0d phase=%0d: %s",
               N_PORTS, seed, episode, kind, cycle, abs_slot, phase, text);
    end
    failed_episode = 1'b1;
  endtask

  task automatic write_quota(int ingress, int egress, int prot, int other);
    quota_cycle[ingress][egress]                         = cycle;
    quota[ingress][egress][1]                            = prot;
    quota[ingress][egress][0]                            = other;
    quota_vec[(egress*N_PORTS+ingress)*QUOTA_W+:QUOTA_W] = {CREDIT_W'(other), CREDIT_W'(prot)};
    cfg_quota <= quota_vec;
    ref_rsv_set_quota(ingress, egress, prot, other);
  endtask

  task automatic add_packet(int ingress, int voq, int cells);
    pkt_q[ingress][voq].push_back(cells);
    voq_cells[ingress][voq] += cells;
  endtask

  function automatic bit idle();
    if (flush_egress >= 0) return 1'b0;
    for (int i = 0; i < np; i++) begin
      if (ret_q[i].size() != 0 || tw_q[i].size() != 0) return 1'b0;
      for (int e = 0; e < np; e++) begin
        if (ref_rsv_replica(i, e) != 0) return 1'b0;
      end
      for (int v = 0; v < nv; v++) begin
        if (voq_cells[i][v] != 0) return 1'b0;
      end
      for (int r = 0; r < nr; r++) begin
        if (entry_fill[i][r] != 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Model state after the pick, for a mismatch report
  task automatic show_state(int ingress, int voq);
    automatic int e = voq % 16;
    $display(
        "  model: cri %0d table %0d cap %0d count %0d credits p%0d o%0d allowance %0d lock %0d class_ptr %0d pending 0x%016h last 0x%016h",
        cri(ingress, abs_slot), ref_rsv_table_id(ingress), ref_rsv_cap(ingress), ref_rsv_count(
        ingress, e), ref_rsv_credits(ingress, e, 1), ref_rsv_credits(ingress, e, 0),
        ref_rsv_allowance(ingress, e), ref_rsv_lock(ingress, e), ref_rsv_class_ptr(ingress),
        voq_pending[ingress*VOQS+:VOQS], voq_head_last[ingress*VOQS+:VOQS]);
    // Search window of every class from the pointers of the observed grants
    for (int c = 0; c < 4; c++) begin
      automatic string text = "";
      automatic int    seen = 0;
      for (int k = 0; k < np && seen < int'(cfg_depth); k++) begin
        automatic int w = (voq_ptr[ingress][c] + k) % N_PORTS;
        if (voq_pending[ingress*VOQS+c*16+w]) begin
          seen++;
          text = {
            text,
            $sformatf(
                " e%0d(n%0d c%0d a%0d l%0d)",
                w,
                ref_rsv_count(
                    ingress, w
                ),
                ref_rsv_credits(
                    ingress, w, c == 0
                ),
                ref_rsv_allowance(
                    ingress, w
                ),
                ref_rsv_lock(
                    ingress, w
                )
            )
          };
        end
      end
      $display("  class %0d pointer %0d window:%s", c, voq_ptr[ingress][c], text);
    end
    $display("  testbench: last return p%0d o%0d cycles ago, last quota write %0d cycles ago",
             cycle - return_cycle[ingress][e][1], cycle - return_cycle[ingress][e][0],
             cycle - quota_cycle[ingress][e]);
    $display(
        "  testbench: table %0d count %0d cap %0d quota p%0d o%0d outstanding p%0d o%0d planes %0d",
        table_of[ingress], table_cnt[table_of[ingress]][e], table_cap[table_of[ingress]],
        quota[ingress][e][1], quota[ingress][e][0], outstanding[ingress][e][1],
        outstanding[ingress][e][0], planes);
  endtask

  // --------------------------------------------------------------------------
  // Output checks for the cycle just ended
  // --------------------------------------------------------------------------
  task automatic check_grants();
    for (int i = 0; i < np; i++) begin
      automatic int v = int'(grant_voq[i*VOQ_W+:VOQ_W]);
      automatic int e = v % 16;
      automatic int d = int'(pick_dest[i*PORT_W+:PORT_W]);
      automatic bit replica = pick_valid[i] === 1'b1 && grant_valid[i] === 1'b0;
      automatic bit pair;

      held_valid[i] = 1'b0;
      if (grant_valid[i] !== out_valid[i] || (out_valid[i] && v != out_voq[i]) ||
          (out_valid[i] && grant_pair[i] !== out_pair[i])) begin
        fail($sformatf(
             "ingress %0d grant expected %0s seen %0s",
             i,
             out_valid[i] ? $sformatf(
                 "voq %0d (class %0d egress %0d) pair %0b",
                 out_voq[i],
                 out_voq[i] / 16,
                 out_voq[i] % 16,
                 out_pair[i]
             ) : "none",
             grant_valid[i] ? $sformatf(
                 "voq %0d (class %0d egress %0d) pair %b", v, v / 16, v % 16, grant_pair[i]
             ) : "none"
             ));
        if (errors <= MAX_ERR) show_state(i, out_valid[i] ? out_voq[i] : v);
      end
      if (replica !== out_replica[i] || (out_replica[i] && d != out_voq[i])) begin
        fail($sformatf(
             "ingress %0d replica pick expected %0s seen %0s",
             i,
             out_replica[i] ? $sformatf(
                 "egress %0d", out_voq[i]
             ) : "none",
             replica ? $sformatf(
                 "egress %0d", d
             ) : "none"
             ));
        if (errors <= MAX_ERR) show_state(i, out_replica[i] ? out_voq[i] : d);
      end
      if (grant_valid[i] === 1'b1 && (pick_valid[i] !== 1'b1 || d != e)) begin
        fail($sformatf(
             "ingress %0d grant of egress %0d shown as pick valid %b egress %0d",
             i,
             e,
             pick_valid[i],
             d
             ));
      end
      if (pick_valid[i] !== 1'b1) continue;

      if (replica) begin
        v    = d;
        e    = d;
        pair = 1'b1;
        replica_picks++;
        if (planes == 1) replica_one_plane++;
        if (flush_active[e]) flush_replicas++;
      end else begin
        // A flush that began with the grant in its register has already
        // discarded the cell here
        if (e >= N_PORTS || (voq_cells[i][v] == 0 && e != flush_egress)) begin
          fail($sformatf("ingress %0d granted VOQ %0d with no ungranted cell", i, v));
          continue;
        end
        pair = grant_pair[i] === 1'b1;
        if (pair) pair_grants++;
        held_valid[i]    = voq_cells[i][v] != 0;
        held_voq[i]      = v;
        voq_ptr[i][v/16] = (e + 1) % N_PORTS;
        outstanding[i][e][v<16] += pair ? 2 : 1;
      end
      last_grant[i] = abs_slot;
      add_entry(i, v, pair);

      if (e == hot_egress) begin
        automatic int t = table_of[i];
        hot_grants[i]++;
        if (cri(i, abs_slot) == 0 && table_cnt[t][e] == table_cap[t]) last_cnt = 2;
        if (cri(i, abs_slot) == N_PORTS - 1) begin
          first_cnt++;
          if (first_cnt == 1 && last_prev == 2) begin
            ring_hits++;
            if (replica) ring_replica_hits++;
          end
        end
      end
    end
  endtask

  // Send schedule entry and table invariants of one pick
  task automatic add_entry(int i, int v, bit pair);
    automatic int e = v % 16;
    // The entry is due two slots before its cells are sent
    automatic int target = abs_slot + cri(i, abs_slot) + `ATQ_SEND_DELAY - 2;
    automatic int r = target % RING;
    automatic int t = table_of[i];
    if (entry_fill[i][r] != 0 && entry_slot[i][r] != target) begin
      fail($sformatf("ingress %0d testbench ring place %0d still busy", i, r));
    end else if (entry_fill[i][r] == 2) begin
      fail($sformatf("ingress %0d third grant for send slot %0d", i, target + 2));
    end else begin
      entry_slot[i][r]                   = target;
      entry_voq[i][r][entry_fill[i][r]]  = v;
      entry_pair[i][r][entry_fill[i][r]] = pair;
      entry_fill[i][r]++;
    end

    table_cnt[t][e]++;
    if (table_cnt[t][e] > table_cap[t]) begin
      fail($sformatf(
           "table %0d egress %0d count %0d above cap %0d", t, e, table_cnt[t][e], table_cap[t]));
    end
    if (send_stamp[r] != target) begin
      send_stamp[r] = target;
      for (int k = 0; k < np; k++) send_cnt[r][k] = 0;
    end
    send_cnt[r][e]++;
    if (send_cnt[r][e] > `ATQ_PLANES) begin
      fail($sformatf("egress %0d granted %0d cells for send slot %0d", e, send_cnt[r][e], target + 2
           ));
    end
  endtask

  task automatic check_schedule();
    for (int i = 0; i < np; i++) begin
      automatic int best = -1;
      automatic int best_slot = 0;
      for (int r = 0; r < nr; r++) begin
        if (entry_fill[i][r] != 0 && entry_slot[i][r] <= abs_slot &&
            (best < 0 || entry_slot[i][r] < best_slot)) begin
          best      = r;
          best_slot = entry_slot[i][r];
        end
      end

      if (sched_valid[i] === 1'b1) begin
        automatic int a = int'(sched_voq_a[i*VOQ_W+:VOQ_W]);
        automatic int b = int'(sched_voq_b[i*VOQ_W+:VOQ_W]);
        if (best < 0) begin
          fail($sformatf("ingress %0d offers an entry, none due", i));
        end else if (sched_two[i] !== (entry_fill[i][best] == 2) || a != entry_voq[i][best][0] ||
                     (entry_fill[i][best] == 2 && b != entry_voq[i][best][1])) begin
          fail($sformatf(
               "ingress %0d offer for slot %0d expected two=%0d a=%0d b=%0d seen two=%0b a=%0d b=%0d",
               i,
               best_slot,
               entry_fill[i][best] == 2,
               entry_voq[i][best][0],
               entry_voq[i][best][1],
               sched_two[i],
               a,
               b
               ));
        end
        if (sched_pop[i] && best >= 0) begin
          automatic int pair_cells = 0;
          for (int k = 0; k < entry_fill[i][best]; k++) begin
            automatic return_t ret;
            automatic int      e = entry_voq[i][best][k] % 16;
            ret.due  = cycle + return_min + draw(return_span);
            ret.src  = i;
            ret.prot = entry_voq[i][best][k] < 16;
            // A copy of a pair may come back from atq_twin instead
            if (entry_pair[i][best][k]) begin
              pair_cells++;
              if (draw(4) == 0) begin
                ret.src = e;
                tw_q[i].push_back(ret);
                continue;
              end
            end
            ret_q[e].push_back(ret);
          end
          ref_rsv_pop(i, pair_cells);
          entry_fill[i][best] = 0;
        end
      end else if (sched_valid[i] !== 1'b0) begin
        fail($sformatf("ingress %0d sched_valid unknown", i));
      end else if (best >= 0 && !popped_last[i]) begin
        fail($sformatf("ingress %0d entry of slot %0d due and not offered", i, best_slot));
      end
      popped_last[i] = sched_pop[i];
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus of the next cycle
  // --------------------------------------------------------------------------
  task automatic apply_held();
    for (int i = 0; i < np; i++) begin
      // A flush may have discarded the VOQ since the grant
      if (held_valid[i] && pkt_q[i][held_voq[i]].size() == 0) held_valid[i] = 1'b0;
      if (held_valid[i]) begin
        automatic int v = held_voq[i];
        pkt_q[i][v][0] = pkt_q[i][v][0] - 1;
        if (pkt_q[i][v][0] == 0) void'(pkt_q[i][v].pop_front());
        voq_cells[i][v]--;
        held_valid[i] = 1'b0;
      end
    end
  endtask

  // Directed ring case on empty queues. The last reserver fills the hot entry
  // of its table with two class 1 cells, and the next first reserver owes a
  // replica from a pair grant one slot earlier, so its pick A must place that
  // replica in the same table after the clear.
  task automatic ring_stimulus();
    if (phase != 0 || ring_slot < 0) return;
    if (abs_slot == ring_slot - 1) begin
      add_packet(ring_last, 16 + hot_egress, 2);
      add_packet(ring_first, hot_egress, 1);
      ring_table = table_of[ring_last];
    end else if (abs_slot == ring_slot && table_of[ring_first] != ring_table) begin
      fail($sformatf(
           "first reserver %0d holds table %0d, last reserver %0d used table %0d",
           ring_first,
           table_of[ring_first],
           ring_last,
           ring_table
           ));
    end
  endtask

  task automatic admit();
    for (int i = 0; i < np; i++) begin
      automatic int cls = draw(4);
      automatic int e = draw(N_PORTS);
      automatic int rate = 20;
      case (kind)
        EP_RING: begin
          e = hot_egress;
          if (draw(4) != 0) cls = 0;
          rate = 40;
        end
        EP_HOT_ONE: begin
          e    = hot_egress;
          rate = 40;
        end
        EP_DECREASE, EP_MOVE: begin
          if (i < 3) e = hot_egress;
          else if (e == hot_egress) e = (e + 1) % N_PORTS;
          if (draw(2) == 0) cls = 0;
          rate = 40;
        end
        default: begin
          if (episode % 2 == 1 && draw(2) == 0) e = hot_egress;
        end
      endcase
      if (e == flush_egress) continue;
      if (draw(100) < rate && voq_cells[i][cls*16+e] < (kind == EP_RANDOM ? 40 : 10)) begin
        add_packet(i, cls * 16 + e, 1 + draw(kind == EP_RANDOM ? 6 : 3));
      end
    end
  endtask

  // Quota, plane and enable changes, at phase 4 only
  task automatic reconfigure();
    automatic int e = draw(N_PORTS);
    automatic int i = draw(N_PORTS);
    automatic int j = (i + 1 + draw(N_PORTS - 1)) % N_PORTS;
    automatic int g = draw(2);
    automatic int lo = g ? PROT_MIN : OTHR_MIN;
    automatic int hi = SUM_MAX - (g ? OTHR_MIN : PROT_MIN);

    if (kind == EP_DECREASE || kind == EP_MOVE) e = hot_egress;

    // Quota rewrite of one counter
    if (draw(100) < (kind == EP_DECREASE ? 30 : 4)) begin
      automatic int value = lo + draw(hi - lo + 1);
      if (g) begin
        if (value + quota[i][e][0] > SUM_MAX) value = SUM_MAX - quota[i][e][0];
        write_quota(i, e, value, quota[i][e][0]);
      end else begin
        if (value + quota[i][e][1] > SUM_MAX) value = SUM_MAX - quota[i][e][1];
        write_quota(i, e, quota[i][e][1], value);
      end
    end

    // Quota moved between two ingresses of one egress
    if (draw(100) < (kind == EP_MOVE ? 30 : 3)) begin
      automatic int room = quota[i][e][g] - lo;
      automatic int space = SUM_MAX - quota[j][e][0] - quota[j][e][1];
      automatic int delta = 1 + draw(6);
      if (delta > room) delta = room;
      if (delta > space) delta = space;
      if (delta > 0) begin
        if (g) begin
          write_quota(i, e, quota[i][e][1] - delta, quota[i][e][0]);
          write_quota(j, e, quota[j][e][1] + delta, quota[j][e][0]);
        end else begin
          write_quota(i, e, quota[i][e][1], quota[i][e][0] - delta);
          write_quota(j, e, quota[j][e][1], quota[j][e][0] + delta);
        end
      end
    end

    // Planes in service
    if (kind == EP_RANDOM && draw(100) < 3) begin
      automatic logic [1:0] p = (draw(3) == 0) ? 2'b11 : (draw(2) == 0) ? 2'b01 : 2'b10;
      planes_in_service <= p;
      planes = popcount2(p);
      ref_rsv_set_planes(planes);
    end

    // Egress flush, with the ingress discarding its ungranted cells
    if (kind == EP_RANDOM && flush_egress < 0 && draw(1000) < 3) begin
      flush_egress = draw(N_PORTS);
      flush_start  = abs_slot;
      for (int k = 0; k < np; k++) begin
        for (int c = 0; c < 4; c++) begin
          pkt_q[k][c*16+flush_egress].delete();
          voq_cells[k][c*16+flush_egress] = 0;
        end
      end
      flush_active <= N_PORTS'(1) << flush_egress;
      model_flush_on = flush_egress;
    end

    // Scheduler enable
    if (kind == EP_RANDOM && draw(1000) < 4) begin
      cfg_sched_en <= ~cfg_sched_en;
      ref_rsv_set_sched_en(!cfg_sched_en);
    end
  endtask

  task automatic drive_credits(output logic [N_PORTS-1:0] valid);
    automatic logic [  N_PORTS*PORT_W-1:0] src_vec = '0;
    automatic logic [         N_PORTS-1:0] prot_vec = '0;
    automatic logic [N_PORTS*CREDIT_W-1:0] count_vec = '0;
    valid = '0;
    for (int e = 0; e < np; e++) begin
      automatic int src = -1;
      automatic bit prot = 1'b0;
      automatic int count = 0;
      if (draw(4) == 0) continue;
      for (int k = 0; k < ret_q[e].size(); k++) begin
        if (ret_q[e][k].due > cycle) continue;
        if (src < 0) begin
          src  = ret_q[e][k].src;
          prot = ret_q[e][k].prot;
        end
        if (ret_q[e][k].src == src && ret_q[e][k].prot == prot) begin
          count++;
          ret_q[e].delete(k);
          k--;
        end
      end
      if (src >= 0) begin
        valid[e]                        = 1'b1;
        src_vec[e*PORT_W+:PORT_W]       = PORT_W'(src);
        return_cycle[src][e][prot]      = cycle;
        prot_vec[e]                     = prot;
        count_vec[e*CREDIT_W+:CREDIT_W] = CREDIT_W'(count);
        outstanding[src][e][prot] -= count;
        if (outstanding[src][e][prot] < 0) fail("testbench returned more credits than granted");
        ref_rsv_credit(src, e, prot, count);
      end
    end
    credit_valid <= valid;
    credit_src   <= src_vec;
    credit_prot  <= prot_vec;
    credit_count <= count_vec;
    if (flush_egress >= 0) begin
      for (int e = 0; e < np; e++) if (valid[e] && e == flush_egress) flush_ignored++;
    end
  endtask

  // One return of atq_twin per ingress and cycle, lag drop or cancel
  task automatic drive_twin_credits();
    automatic logic [       N_PORTS-1:0] tw_valid = '0;
    automatic logic [N_PORTS*PORT_W-1:0] tw_dest = '0;
    automatic logic [       N_PORTS-1:0] tw_lag = '0;
    for (int i = 0; i < np; i++) begin
      if (tw_q[i].size() == 0 || tw_q[i][0].due > cycle || draw(3) == 0) continue;
      begin
        automatic int e = tw_q[i][0].src;
        void'(tw_q[i].pop_front());
        tw_valid[i]               = 1'b1;
        tw_dest[i*PORT_W+:PORT_W] = PORT_W'(e);
        tw_lag[i]                 = draw(2) == 0;
        outstanding[i][e][1]--;
        return_cycle[i][e][1] = cycle;
        twin_returns++;
        if (e == flush_egress) flush_ignored++;
        ref_rsv_credit(i, e, 1, 1);
      end
    end
    tw_credit_valid <= tw_valid;
    tw_credit_dest  <= tw_dest;
    tw_credit_lag   <= tw_lag;
  endtask

  // The flush restores once nothing for its egress is granted, owed or
  // still to be returned, at least one whole slot after it began
  task automatic step_flush();
    automatic bit busy = 1'b0;
    if (model_restore >= 0) begin
      ref_rsv_flush_restore(model_restore);
      ref_rsv_flush(model_restore, 0);
      model_restore = -1;
    end
    flush_restore <= '0;
    if (flush_egress < 0) return;
    if (flush_restore_on) begin
      flush_active <= '0;
      flush_egress     = -1;
      flush_restore_on = 1'b0;
      return;
    end
    if (abs_slot < flush_start + 2) return;
    busy = ret_q[flush_egress].size() != 0;
    for (int i = 0; i < np; i++) begin
      busy |= ref_rsv_replica(i, flush_egress) != 0;
      foreach (tw_q[i][k]) busy |= tw_q[i][k].src == flush_egress;
      for (int r = 0; r < nr; r++) begin
        for (int k = 0; k < entry_fill[i][r]; k++) busy |= entry_voq[i][r][k] % 16 == flush_egress;
      end
    end
    if (busy) return;
    flush_restore <= N_PORTS'(1) << flush_egress;
    flush_restore_on = 1'b1;
    model_restore    = flush_egress;
    for (int i = 0; i < np; i++) begin
      outstanding[i][flush_egress][0] = 0;
      outstanding[i][flush_egress][1] = 0;
    end
    flushes_done++;
  endtask

  // Ring rotation and clearing, from the ring rule alone
  task automatic advance_ring();
    automatic int moved[N_PORTS];
    last_prev = last_cnt;
    last_cnt  = 0;
    first_cnt = 0;
    if (abs_slot == 0) begin
      for (int i = 0; i < np; i++) table_of[i] = i;
    end else begin
      for (int i = 0; i < np; i++) moved[i] = table_of[(i+1+tau)%N_PORTS];
      for (int i = 0; i < np; i++) table_of[i] = moved[i];
    end
    for (int i = 0; i < np; i++) begin
      if (cri(i, abs_slot) == N_PORTS - 1) begin
        // With tau and N even, CRI keeps the parity of the ingress, so the
        // first reserver is odd and the last reserver is even. No ingress is
        // both in one slot, and the table cleared here is always the one the
        // last reserver of the previous slot has just used.
        if (i % 2 == 0) fail($sformatf("even ingress %0d is first reserver", i));
        if (abs_slot > 0 && cri((i + 1 + tau) % N_PORTS, abs_slot - 1) != 0) begin
          fail("first reserver did not receive the last reserver's table");
        end
        for (int e = 0; e < np; e++) table_cnt[table_of[i]][e] = 0;
        table_cap[table_of[i]] = planes;
      end
    end
  endtask

  task automatic step_model(logic [N_PORTS*VOQS-1:0] pending, logic [N_PORTS*VOQS-1:0] last);
    for (int i = 0; i < np; i++) begin
      ref_rsv_voq(i, longint'(pending[i*VOQS+:VOQS]), longint'(last[i*VOQS+:VOQS]));
    end
    if (phase == 0) ref_rsv_slot(abs_slot);
    for (int i = 0; i < np; i++) begin
      out_valid[i]   = exp_valid[i];
      out_voq[i]     = exp_voq[i];
      out_pair[i]    = exp_pair[i];
      out_replica[i] = exp_replica[i];
      exp_valid[i]   = 1'b0;
      exp_replica[i] = 1'b0;
      exp_pair[i]    = 1'b0;
      if (phase == 1 || phase == 3) begin
        automatic int g = ref_rsv_pick(i, 0, int'(phase == 1));
        if (g >= 0) begin
          exp_valid[i]   = (g & REF_RSV_REPLICA) == 0;
          exp_replica[i] = (g & REF_RSV_REPLICA) != 0;
          exp_pair[i]    = (g & REF_RSV_PAIR) != 0;
          exp_voq[i]     = g & 'h3f;
        end
      end
    end
  endtask

  task automatic collect_quota_evidence();
    for (int i = 0; i < np; i++) begin
      for (int g = 0; g < 2; g++) begin
        automatic int c = ref_rsv_credits(i, hot_egress, g);
        if (c < 0) negative_seen++;
        if (c < 0 && g == 1 && pkt_q[i][hot_egress].size() != 0) neg_blocked++;
        if (c + outstanding[i][hot_egress][g] < quota[i][hot_egress][g]) held_seen++;
      end
    end
  endtask

  // An ingress with backlog and no grant for STALL slots while the scheduler
  // is on is reported with its model state
  localparam int STALL = 8 * 4 * N_PORTS;

  task automatic check_progress();
    for (int i = 0; i < np; i++) begin
      automatic bit backlog = 1'b0;
      for (int v = 0; v < nv; v++) backlog |= voq_cells[i][v] != 0;
      if (!backlog || !cfg_sched_en) last_grant[i] = abs_slot;
      if (abs_slot - last_grant[i] > STALL && !failed_episode) begin
        fail($sformatf("ingress %0d has backlog and no grant for %0d slots", i, STALL));
        for (int v = 0; v < nv; v++) begin
          if (voq_cells[i][v] != 0) begin
            automatic int e = v % 16;
            automatic int holders = 0;
            for (int j = 0; j < np; j++) begin
              if (ref_rsv_allowance(j, e) > 0) holders++;
            end
            $display(
                "  voq %0d: %0d cells, credits p%0d o%0d, allowance %0d, lock %0d, ingresses with allowance for egress %0d: %0d",
                v, voq_cells[i][v], ref_rsv_credits(i, e, 1), ref_rsv_credits(i, e, 0),
                ref_rsv_allowance(i, e), ref_rsv_lock(i, e), e, holders);
          end
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // One cycle
  // --------------------------------------------------------------------------
  task automatic cycle_step();
    automatic logic [N_PORTS*VOQS-1:0] pending;
    automatic logic [N_PORTS*VOQS-1:0] last;
    automatic logic [     N_PORTS-1:0] valid;
    automatic logic [     N_PORTS-1:0] pop_next;

    check_grants();
    apply_held();
    check_schedule();

    // Next cycle
    cycle++;
    phase = (phase + 1) % `ATQ_SLOT_CYCLES;
    if (phase == 0) begin
      abs_slot++;
      advance_ring();
    end
    slot_phase <= 3'(phase);
    slot_start <= (phase == 0);
    slot_count <= 16'(abs_slot);

    if (arrivals_on && draw(5) == 0) admit();
    if (kind == EP_RING) ring_stimulus();
    for (int i = 0; i < np; i++) begin
      for (int v = 0; v < nv; v++) begin
        pending[i*VOQS+v] = pkt_q[i][v].size() != 0;
        last[i*VOQS+v]    = pkt_q[i][v].size() != 0 && pkt_q[i][v][0] == 1;
      end
    end
    voq_pending   <= pending;
    voq_head_last <= last;

    for (int i = 0; i < np; i++) pop_next[i] = (phase >= 2) || (draw(2) == 0);
    pop_enable <= pop_next;

    step_model(pending, last);
    if (model_flush_on >= 0) begin
      ref_rsv_flush(model_flush_on, 1);
      model_flush_on = -1;
    end
    if (phase == 4 && arrivals_on) reconfigure();
    drive_credits(valid);
    drive_twin_credits();
    step_flush();
    ref_rsv_tick();
    if (kind == EP_DECREASE || kind == EP_MOVE) collect_quota_evidence();
    if (phase == 0) check_progress();
  endtask

  // --------------------------------------------------------------------------
  // Episodes
  // --------------------------------------------------------------------------
  task automatic reset_episode(int depth, int class_wt);
    rst               <= 1'b1;
    slot_phase        <= '0;
    slot_start        <= 1'b1;
    slot_count        <= '0;
    voq_pending       <= '0;
    voq_head_last     <= '0;
    pop_enable        <= '0;
    credit_valid      <= '0;
    credit_src        <= '0;
    credit_prot       <= '0;
    credit_count      <= '0;
    planes_in_service <= 2'b11;
    cfg_sched_en      <= 1'b0;
    cfg_tau           <= 4'(tau);
    cfg_depth         <= 5'(depth);
    cfg_class_wt      <= 16'(class_wt);
    tw_credit_valid   <= '0;
    tw_credit_dest    <= '0;
    tw_credit_lag     <= '0;
    flush_active      <= '0;
    flush_restore     <= '0;
    flush_egress      = -1;
    flush_restore_on  = 1'b0;
    model_flush_on    = -1;
    model_restore     = -1;
    pair_grants       = 0;
    replica_picks     = 0;
    replica_one_plane = 0;
    twin_returns      = 0;
    ring_replica_hits = 0;
    flushes_done      = 0;
    flush_replicas    = 0;
    flush_ignored     = 0;
    for (int e = 0; e < np; e++) begin
      ret_q[e].delete();
      tw_q[e].delete();
      for (int i = 0; i < np; i++) begin
        weight_vec[(e*N_PORTS+i)*4+:4]            = 4'd1;
        quota_vec[(e*N_PORTS+i)*QUOTA_W+:QUOTA_W] = {CREDIT_W'(OTHR_DEF), CREDIT_W'(PROT_DEF)};
        quota[i][e][1]                            = PROT_DEF;
        quota[i][e][0]                            = OTHR_DEF;
        outstanding[i][e][0]                      = 0;
        outstanding[i][e][1]                      = 0;
        quota_cycle[i][e]                         = -100000;
        return_cycle[i][e][0]                     = -100000;
        return_cycle[i][e][1]                     = -100000;
      end
    end
    cfg_in_weight <= weight_vec;
    cfg_quota     <= quota_vec;
    for (int i = 0; i < np; i++) begin
      held_valid[i]  = 1'b0;
      exp_valid[i]   = 1'b0;
      exp_replica[i] = 1'b0;
      out_valid[i]   = 1'b0;
      out_replica[i] = 1'b0;
      popped_last[i] = 1'b0;
      hot_grants[i]  = 0;
      for (int c = 0; c < 4; c++) voq_ptr[i][c] = 0;
      last_grant[i] = 0;
      table_cap[i]  = 2;
      for (int e = 0; e < np; e++) table_cnt[i][e] = 0;
      for (int v = 0; v < nv; v++) begin
        pkt_q[i][v].delete();
        voq_cells[i][v] = 0;
      end
      for (int r = 0; r < nr; r++) entry_fill[i][r] = 0;
    end
    for (int r = 0; r < nr; r++) send_stamp[r] = -1;
    planes         = 2;
    failed_episode = 1'b0;
    arrivals_on    = 1'b0;
    ring_hits      = 0;
    ring_slot      = -1;
    last_cnt       = 0;
    last_prev      = 0;
    first_cnt      = 0;
    negative_seen  = 0;
    held_seen      = 0;
    neg_blocked    = 0;
    ref_rsv_init(N_PORTS, tau, depth, class_wt, 2);
    ref_rsv_set_sched_en(0);
    if (pair_limit >= 0) ref_rsv_set_pair_limit(pair_limit);
    repeat (4) @(posedge clk);

    // First cycle after reset is phase 0 of slot 0, as with the slot counter of
    // the switch. The slot terms are driven again at the release, because the
    // phase of the previous episode's last cycle was seen to outlast the
    // assignments at the start of the reset.
    slot_phase <= '0;
    slot_start <= 1'b1;
    slot_count <= '0;
    rst        <= 1'b0;
    cycle    = 0;
    abs_slot = 0;
    phase    = 0;
    advance_ring();
    for (int i = 0; i < np; i++) begin
      ref_rsv_voq(i, 0, 0);
    end
    ref_rsv_slot(0);
    ref_rsv_tick();
  endtask

  task automatic run_episode(int slots);
    automatic int depth = 1 + draw(N_PORTS);
    automatic
    int
    class_wt = (draw(
        3
    ) == 0) ? int'(`ATQ_RST_CLASS_WT) : ((1 + draw(
        15
    )) | ((1 + draw(
        15
    )) << 4) | ((1 + draw(
        15
    )) << 8) | ((1 + draw(
        15
    )) << 12));
    automatic int drain = 0;

    tau         = 2 * (1 + draw(N_PORTS / 2 - 1));
    hot_egress  = draw(N_PORTS);
    return_min  = (kind == EP_RANDOM) ? 5 : (kind == EP_RING || kind == EP_HOT_ONE) ? 100 : 300;
    return_span = (kind == EP_RANDOM) ? 100 : (kind == EP_RING || kind == EP_HOT_ONE) ? 300 : 600;
    reset_episode(depth, class_wt);
    $display("N=%0d episode %0d kind %0d tau %0d depth %0d class_wt 0x%04h hot egress %0d",
             N_PORTS, episode, kind, tau, depth, class_wt, hot_egress);

    // Configuration with the scheduler off
    @(posedge clk);
    cycle_step();
    if (quota_full !== '1) fail($sformatf("quota_full 0x%0h after reset", quota_full));
    for (int e = 0; e < np; e++) begin
      for (int i = 0; i < np; i++) begin
        automatic
        int
        w = (kind == EP_RING) ? 4 : (kind == EP_HOT_ONE || episode % 2 == 0) ? 1 : 1 + draw(
            4
        );
        weight_vec[(e*N_PORTS+i)*4+:4] = 4'(w);
        ref_rsv_set_weight(e, i, w);
        if (draw(4) == 0) begin
          automatic int p = PROT_MIN + draw(SUM_MAX / 2 - PROT_MIN + 1);
          automatic int o = OTHR_MIN + draw(SUM_MAX / 2 - OTHR_MIN + 1);
          write_quota(i, e, p, o);
        end
      end
    end
    cfg_in_weight <= weight_vec;
    if (kind == EP_HOT_ONE) begin
      planes_in_service <= 2'b01;
      planes = 1;
      ref_rsv_set_planes(1);
    end
    repeat (9) begin
      @(posedge clk);
      cycle_step();
    end
    while (phase != 4) begin
      @(posedge clk);
      cycle_step();
    end
    cfg_sched_en <= 1'b1;
    ref_rsv_set_sched_en(1);

    // Directed ring case ahead of the random traffic
    if (kind == EP_RING) begin
      ring_slot = abs_slot + 3;
      for (int i = 0; i < np; i++) begin
        if (cri(i, ring_slot - 1) == 0) ring_last = i;
        if (cri(i, ring_slot) == N_PORTS - 1) ring_first = i;
      end
      while (!failed_episode && (abs_slot < ring_slot || phase < 3)) begin
        @(posedge clk);
        cycle_step();
      end
      $display(
          "N=%0d directed ring case: last reserver %0d in slot %0d, first reserver %0d in slot %0d, %0d replica picks in the cleared table",
          N_PORTS, ring_last, ring_slot - 1, ring_first, ring_slot, ring_replica_hits);
      if (ring_replica_hits == 0) fail("directed ring case not reached");
    end
    arrivals_on = 1'b1;

    // Traffic
    while (abs_slot < slots && !failed_episode) begin
      @(posedge clk);
      cycle_step();
    end

    // Drain with the scheduler on
    arrivals_on = 1'b0;
    if (!cfg_sched_en) begin
      cfg_sched_en <= 1'b1;
      ref_rsv_set_sched_en(1);
    end
    while (!failed_episode && !idle() && drain < 20000) begin
      @(posedge clk);
      cycle_step();
      drain++;
    end
    repeat (10) begin
      @(posedge clk);
      cycle_step();
    end
    if (!failed_episode && !idle()) begin
      fail("episode did not drain");
      for (int i = 0; i < np; i++) begin
        automatic int cells = 0;
        automatic int entries = 0;
        for (int v = 0; v < nv; v++) cells += voq_cells[i][v];
        for (int r = 0; r < nr; r++) entries += entry_fill[i][r] != 0;
        if (cells + entries + ret_q[i].size() + tw_q[i].size() != 0) begin
          $display(
              "  port %0d: %0d ungranted cells, %0d schedule entries, %0d returns waiting, %0d twin returns waiting, pair sends %0d, flush egress %0d",
              i, cells, entries, ret_q[i].size(), tw_q[i].size(), ref_rsv_pair_sends(i),
              flush_egress);
        end
        for (int e = 0; e < np; e++) begin
          if (ref_rsv_replica(i, e) != 0) begin
            $display("  ingress %0d owes %0d replicas to egress %0d", i, ref_rsv_replica(i, e), e);
          end
        end
      end
    end
    if (!failed_episode && quota_full !== '1) begin
      fail($sformatf("quota_full 0x%0h after every credit returned", quota_full));
    end
    if (!failed_episode) check_evidence();
  endtask

  task automatic check_evidence();
    $display(
        "N=%0d pairs: %0d pair grants, %0d replica picks (%0d with one plane, %0d under flush), %0d twin returns, %0d flushes, %0d returns ignored",
        N_PORTS, pair_grants, replica_picks, replica_one_plane, flush_replicas, twin_returns,
        flushes_done, flush_ignored);
    case (kind)
      EP_RING: begin
        $display(
            "N=%0d ring: %0d slots with the first reserver granting in a table the last reserver filled, %0d of them a replica pick",
            N_PORTS, ring_hits, ring_replica_hits);
        if (ring_hits == 0 || ring_replica_hits == 0) fail("ring case not reached");
      end
      EP_DECREASE, EP_MOVE: begin
        $display(
            "N=%0d quota: %0d negative counter cycles, %0d with protected backlog, %0d held increase cycles",
            N_PORTS, negative_seen, neg_blocked, held_seen);
        if (negative_seen == 0) fail("no counter went negative");
        if (kind == EP_MOVE && held_seen == 0) fail("no quota increase was held");
      end
      EP_HOT_ONE: begin
        automatic int total = 0;
        for (int i = 0; i < np; i++) total += hot_grants[i];
        for (int i = 0; i < np; i++) begin
          if (hot_grants[i] * N_PORTS * 2 < total) begin
            fail($sformatf("hot egress: ingress %0d got %0d of %0d grants", i, hot_grants[i], total
                 ));
          end
        end
        $display("N=%0d hot egress with one plane: %0d grants, ingress 0 %0d, ingress 1 %0d",
                 N_PORTS, total, hot_grants[0], hot_grants[1]);
      end
      default: begin
        if (pair_grants == 0 || replica_picks == 0 || replica_one_plane == 0 || twin_returns == 0)
          fail("replication cases not reached");
      end
    endcase
  endtask

  `include "rsv_bound_cases.svh"

  initial begin
    done   = 1'b0;
    errors = 0;
    rng    = 32'(seed) ^ 32'h9e37_79b9;
    if (rng == 0) rng = 32'h1;
    rst        = 1'b1;
    tau        = 2;
    pair_limit = -1;
    if ($value$plusargs("pair_limit=%d", pair_limit))
      $display("N=%0d pair-send limit of the model set to %0d", N_PORTS, pair_limit);
    wait (start === 1'b1);
    rng = 32'(seed) ^ 32'h9e37_79b9;
    if (rng == 0) rng = 32'h1;

    episode = 0;
    foreach (kind_list[k]) begin
      kind = kind_list[k];
      run_episode(kind == EP_RANDOM ? 1500 : 600);
      episode++;
    end
    run_bound_cases();
    rst <= 1'b1;
    done = 1'b1;
  end

endmodule
