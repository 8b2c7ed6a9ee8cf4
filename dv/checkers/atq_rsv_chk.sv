// ============================================================================
// atq_rsv_chk.sv : reservation tables, picks and grants
// ============================================================================
`include "atq_defs.vh"

module atq_rsv_chk #(
    parameter int N_PORTS = 16
) (
    input logic                           clk,
    input logic                           rst,
    input logic [       `ATQ_PHASE_W-1:0] slot_phase,
    input logic                           slot_start,
    input logic [        `ATQ_SLOT_W-1:0] slot_count,
    input logic [  N_PORTS*`ATQ_VOQS-1:0] voq_pending,
    input logic [            N_PORTS-1:0] grant_valid,
    input logic [ N_PORTS*`ATQ_VOQ_W-1:0] grant_voq,
    input logic [            N_PORTS-1:0] grant_pair,
    input logic [            N_PORTS-1:0] pick_valid,
    input logic [N_PORTS*`ATQ_PORT_W-1:0] pick_dest,
    input logic [            N_PORTS-1:0] replica_owed,
    input logic [    N_PORTS*N_PORTS-1:0] replica_owed_by,
    input logic [            N_PORTS-1:0] flush_active,
    input logic [            N_PORTS-1:0] flush_restore_early,
    input logic [            N_PORTS-1:0] sched_valid,
    input logic [            N_PORTS-1:0] sched_two,
    input logic [ N_PORTS*`ATQ_VOQ_W-1:0] sched_voq_a,
    input logic [ N_PORTS*`ATQ_VOQ_W-1:0] sched_voq_b,
    input logic [            N_PORTS-1:0] sched_pop,
    input logic [        `ATQ_PLANES-1:0] planes_in_service,
    input logic                           cfg_sched_en,
    input logic [                    3:0] cfg_tau,
    input logic [  N_PORTS*N_PORTS*2-1:0] table_count_reg,
    input logic                           sched_idle,
    input logic [          N_PORTS*2-1:0] table_cap_reg,
    input logic [          N_PORTS*5-1:0] pair_send_reg
);

  localparam int ENTRIES = 2 * N_PORTS;
  localparam int INDEX_W = $clog2(ENTRIES);
  localparam int VOQ_W = `ATQ_VOQ_W;
  localparam int PORT_W = `ATQ_PORT_W;
  localparam int PAIRS = N_PORTS * N_PORTS;

  // Variable loop bounds keep Verilator from unrolling the loops below
  int                     port_total = N_PORTS;
  int                     pair_total = PAIRS;

  // --------------------------------------------------------------------------
  // Reference terms
  // --------------------------------------------------------------------------
  // Planes of the pick cycle, two cycles before its grant leaves
  logic [`ATQ_PLANES-1:0] planes_last;
  logic [`ATQ_PLANES-1:0] planes_prev;
  logic [            1:0] planes_up;
  logic [            1:0] picks_allowed;
  assign planes_up     = 2'(planes_in_service[0]) + 2'(planes_in_service[1]);
  assign picks_allowed = 2'(planes_prev[0]) + 2'(planes_prev[1]);

  function automatic logic [INDEX_W-1:0] target_of(int ingress);
    int cri;
    cri = (ingress + int'(cfg_tau) * int'(slot_count)) % N_PORTS;
    return INDEX_W'((int'(slot_count) + cri + 1) % ENTRIES);
  endfunction

  // --------------------------------------------------------------------------
  // Cells per egress of every target slot, kept apart from the RTL tables
  // --------------------------------------------------------------------------
  // A table keeps its target slot only while tau is constant. A tau change
  // is accepted only while sched_idle is set, when every table is empty.
  logic [        1:0] target_cells      [ENTRIES] [N_PORTS];
  logic [        1:0] target_cap        [ENTRIES];
  logic [        1:0] slot_picks        [N_PORTS];

  logic [N_PORTS-1:0] grant_over_cap;
  logic [N_PORTS-1:0] grant_over_planes;
  logic [N_PORTS-1:0] picks_over;

  // Every table grant counts, replica picks included
  always_comb begin
    for (int i = 0; i < port_total; i++) begin
      automatic logic [INDEX_W-1:0] target = target_of(i);
      automatic int                 egress = int'(pick_dest[i*PORT_W+:PORT_W]);
      grant_over_cap[i]    = pick_valid[i] && (egress < N_PORTS) &&
                             (target_cells[target][egress] >= target_cap[target]);
      grant_over_planes[i] = pick_valid[i] && (egress < N_PORTS) &&
                             (target_cells[target][egress] >= 2'(`ATQ_PLANES));
      picks_over[i] = pick_valid[i] && (slot_picks[i] >= picks_allowed);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < ENTRIES; s++) begin
        target_cap[s] <= 2'(`ATQ_PLANES);
        for (int e = 0; e < port_total; e++) target_cells[s][e] <= 2'd0;
      end
      for (int i = 0; i < port_total; i++) slot_picks[i] <= 2'd0;
    end else begin
      if (slot_start) begin
        automatic logic [INDEX_W-1:0] cleared = INDEX_W'((int'(slot_count) + N_PORTS) % ENTRIES);
        target_cap[cleared] <= planes_up;
        for (int e = 0; e < port_total; e++) target_cells[cleared][e] <= 2'd0;
      end
      for (int i = 0; i < port_total; i++) begin
        if (slot_start) slot_picks[i] <= 2'd0;
        else if (pick_valid[i]) slot_picks[i] <= slot_picks[i] + 2'd1;
        if (pick_valid[i] && (int'(pick_dest[i*PORT_W+:PORT_W]) < N_PORTS)) begin
          target_cells[target_of(i)][int'(pick_dest[i*PORT_W+:PORT_W])] <=
              target_cells[target_of(i)][int'(pick_dest[i*PORT_W+:PORT_W])] + 2'd1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Replica counts rebuilt from pair grants and replica picks
  // --------------------------------------------------------------------------
  logic [N_PORTS-1:0] replica_pick;
  assign replica_pick = pick_valid & ~grant_valid;

  // Index ingress * N_PORTS + egress. The counts follow the registered
  // outputs, so they trail the design's counts by one cycle.
  int               owed         [PAIRS];
  logic [PAIRS-1:0] owed_by_last;
  logic [PAIRS-1:0] pair_here;
  logic [PAIRS-1:0] replica_here;

  always_comb begin
    for (int p = 0; p < pair_total; p++) begin
      automatic int i = p / N_PORTS;
      automatic int e = p % N_PORTS;
      pair_here[p]    = grant_pair[i] && (int'(grant_voq[i*VOQ_W+:PORT_W]) == e);
      replica_here[p] = replica_pick[i] && (int'(pick_dest[i*PORT_W+:PORT_W]) == e);
    end
  end

  always_ff @(posedge clk) begin
    owed_by_last <= replica_owed_by;
    if (rst) begin
      owed <= '{default: 0};
    end else begin
      for (int p = 0; p < pair_total; p++)
      owed[p] <= owed[p] + int'(pair_here[p]) - int'(replica_here[p]);
    end
  end

  // --------------------------------------------------------------------------
  // Violations per (ingress, egress)
  // --------------------------------------------------------------------------
  logic [  PAIRS-1:0] replica_unowed;
  logic [  PAIRS-1:0] replica_count_bad;
  logic [  PAIRS-1:0] count_over_cap;
  logic [N_PORTS-1:0] owed_or_bad;
  logic [N_PORTS-1:0] cap_bad;

  always_comb begin
    for (int p = 0; p < pair_total; p++) begin
      automatic int i = p / N_PORTS;
      automatic int e = p % N_PORTS;
      replica_unowed[p]    = replica_here[p] && (owed[p] <= 0);
      // The design's count is nonzero exactly while pair grants wait
      replica_count_bad[p] = owed_by_last[e*N_PORTS+i] != (owed[p] != 0);
      count_over_cap[p]    = table_count_reg[p*2+:2] > table_cap_reg[i*2+:2];
    end
    for (int e = 0; e < port_total; e++) begin
      owed_or_bad[e] = replica_owed[e] != (|replica_owed_by[e*N_PORTS+:N_PORTS]);
      cap_bad[e]     = table_cap_reg[e*2+:2] > 2'(`ATQ_PLANES);
    end
  end

  function automatic string pair_name(logic [PAIRS-1:0] flags);
    for (int p = 0; p < pair_total; p++) begin
      if (flags[p]) return $sformatf("ingress %0d egress %0d", p / N_PORTS, p % N_PORTS);
    end
    return "none";
  endfunction

  a_replica_needs_owed :
  assert property (@(posedge clk) disable iff (rst) replica_unowed == '0)
  else $error("%s: replica pick with no pair grant owed", pair_name(replica_unowed));

  a_replica_count :
  assert property (@(posedge clk) disable iff (rst) replica_count_bad == '0)
  else
    $error("%s: replica count disagrees with the pair grants owed", pair_name(replica_count_bad));

  a_replica_owed :
  assert property (@(posedge clk) disable iff (rst) owed_or_bad == '0)
  else $error("replica_owed wrong for egresses 0x%0h", owed_or_bad);

  // --------------------------------------------------------------------------
  // Table invariants
  // --------------------------------------------------------------------------
  a_cap_range :
  assert property (@(posedge clk) disable iff (rst) cap_bad == '0)
  else $error("tables of ingresses 0x%0h have a cap above the planes", cap_bad);

  a_count_cap :
  assert property (@(posedge clk) disable iff (rst) count_over_cap == '0)
  else $error("table of %s counts more cells than its cap", pair_name(count_over_cap));

  // --------------------------------------------------------------------------
  // Grants and send schedule handshake
  // --------------------------------------------------------------------------
  logic [          N_PORTS-1:0] grant_unpending;
  logic [          N_PORTS-1:0] grant_egress_bad;
  logic [          N_PORTS-1:0] pair_flag_bad;
  logic [          N_PORTS-1:0] pick_unreported;
  logic [          N_PORTS-1:0] grant_flushed;
  logic [          N_PORTS-1:0] pair_sends_over;
  logic [          N_PORTS-1:0] pair_grant_over;
  logic [          N_PORTS-1:0] offer_changed;
  logic                         grant_phase_ok;

  // Pick-cycle terms of the grants on the registered outputs. The flush
  // input hides its VOQs from the pick of its own cycle, and the registered
  // flush ends one cycle after the restore, which comes a cycle after its
  // early input.
  logic [N_PORTS*`ATQ_VOQS-1:0] pending_last;
  logic                         sched_en_last;
  logic [          N_PORTS-1:0] flush_last;
  logic [          N_PORTS-1:0] restore_last;
  logic [          N_PORTS-1:0] restore_prev;
  logic [          N_PORTS-1:0] flush_prev;
  logic [        N_PORTS*5-1:0] pair_send_last;

  always_ff @(posedge clk) begin
    pending_last   <= voq_pending;
    sched_en_last  <= cfg_sched_en;
    flush_last     <= flush_active;
    restore_last   <= flush_restore_early;
    restore_prev   <= restore_last;
    flush_prev     <= flush_last & ~restore_prev;
    pair_send_last <= pair_send_reg;
    planes_last    <= planes_in_service;
    planes_prev    <= planes_last;
  end

  // Offer of the previous cycle that was not taken
  logic [      N_PORTS-1:0] offer_held_reg;
  logic [      N_PORTS-1:0] offer_two_reg;
  logic [N_PORTS*VOQ_W-1:0] offer_voq_a_reg;
  logic [N_PORTS*VOQ_W-1:0] offer_voq_b_reg;

  always_ff @(posedge clk) begin
    offer_held_reg  <= rst ? '0 : sched_valid & ~sched_pop;
    offer_two_reg   <= sched_two;
    offer_voq_a_reg <= sched_voq_a;
    offer_voq_b_reg <= sched_voq_b;
  end

  assign grant_phase_ok = sched_en_last && (slot_phase == 3'd2 || slot_phase == 3'd4);

  always_comb begin
    for (int i = 0; i < port_total; i++) begin
      automatic logic [VOQ_W-1:0] voq = grant_voq[i*VOQ_W+:VOQ_W];
      automatic int               egress = int'(voq[PORT_W-1:0]);
      automatic logic [      4:0] pair_sends = pair_send_last[i*5+:5];
      grant_unpending[i] = grant_valid[i] && !pending_last[i*`ATQ_VOQS+int'(voq)];
      grant_egress_bad[i] = grant_valid[i] && (egress >= N_PORTS);
      pair_flag_bad[i]    = grant_pair[i] != (grant_valid[i] &&
          (voq[VOQ_W-1:PORT_W] == `ATQ_PROT_CLASS) && (planes_prev == 2'b11));
      pick_unreported[i]  = grant_valid[i] &&
          (!pick_valid[i] || (pick_dest[i*PORT_W+:PORT_W] != voq[PORT_W-1:0]));
      grant_flushed[i] = grant_valid[i] && (egress < N_PORTS) &&
          (flush_last[egress] || flush_prev[egress]);
      // The count stays within the limit plus one pair grant, and a pair grant
      // is never made above the limit
      pair_sends_over[i] = pair_send_reg[i*5+:5] > 5'd14;
      pair_grant_over[i] = grant_pair[i] && (pair_sends > 5'd12);
      offer_changed[i]    = offer_held_reg[i] && (!sched_valid[i] ||
          (sched_two[i] != offer_two_reg[i]) ||
          (sched_voq_a[i*VOQ_W+:VOQ_W] != offer_voq_a_reg[i*VOQ_W+:VOQ_W]) ||
          (sched_voq_b[i*VOQ_W+:VOQ_W] != offer_voq_b_reg[i*VOQ_W+:VOQ_W]));
    end
  end

  a_grant_pending :
  assert property (@(posedge clk) disable iff (rst) grant_unpending == '0)
  else $error("ingresses 0x%0h granted a VOQ without a pending cell", grant_unpending);

  a_grant_egress :
  assert property (@(posedge clk) disable iff (rst) grant_egress_bad == '0)
  else $error("ingresses 0x%0h granted an egress above the port count", grant_egress_bad);

  a_grant_phase :
  assert property (@(posedge clk) disable iff (rst) grant_valid != '0 |-> grant_phase_ok)
  else $error("grant at phase %0d with SCHED_EN %0b", slot_phase, cfg_sched_en);

  a_picks_planes :
  assert property (@(posedge clk) disable iff (rst) picks_over == '0)
  else
    $error(
        "ingresses 0x%0h made more picks in slot %0d than planes in service", picks_over, slot_count
    );

  a_idle_tables_empty :
  assert property (@(posedge clk) disable iff (rst)
      sched_idle |-> table_count_reg == '0 && replica_owed == '0)
  else $error("scheduler idle with a table count or a replica owed");

  a_tau_change_idle :
  assert property (@(posedge clk) disable iff (rst) $changed(cfg_tau) |-> $past(sched_idle))
  else $error("tau changed while the scheduler was not idle");

  a_target_cap :
  assert property (@(posedge clk) disable iff (rst) grant_over_cap == '0)
  else $error("ingresses 0x%0h granted past the cap of their target slot", grant_over_cap);

  a_target_planes :
  assert property (@(posedge clk) disable iff (rst) grant_over_planes == '0)
  else $error("ingresses 0x%0h filled a target slot past the planes", grant_over_planes);

  a_pair_grant :
  assert property (@(posedge clk) disable iff (rst) pair_flag_bad == '0)
  else
    $error(
        "ingresses 0x%0h grant_pair does not match a class 0 grant with both planes", pair_flag_bad
    );

  a_replica_phase :
  assert property (@(posedge clk) disable iff (rst) replica_pick != '0 |-> slot_phase == 3'd2)
  else $error("replica pick at phase %0d", slot_phase);

  a_pick_grant :
  assert property (@(posedge clk) disable iff (rst) pick_unreported == '0)
  else $error("ingresses 0x%0h grant not reported as a pick", pick_unreported);

  a_flush_no_grant :
  assert property (@(posedge clk) disable iff (rst) grant_flushed == '0)
  else $error("ingresses 0x%0h granted a cell for an egress under flush", grant_flushed);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) (sched_pop & ~sched_valid) == '0)
  else $error("ingresses 0x%0h popped with no entry offered", sched_pop & ~sched_valid);

  a_two_valid :
  assert property (@(posedge clk) disable iff (rst) (sched_two & ~sched_valid) == '0)
  else $error("ingresses 0x%0h offer two cells with no entry", sched_two & ~sched_valid);

  a_offer_stable :
  assert property (@(posedge clk) disable iff (rst) offer_changed == '0)
  else $error("ingresses 0x%0h withdrew or changed an offered entry", offer_changed);

  a_pair_sends :
  assert property (@(posedge clk) disable iff (rst) pair_sends_over == '0)
  else $error("ingresses 0x%0h have more than 14 outstanding pair sends", pair_sends_over);

  a_pair_limit :
  assert property (@(posedge clk) disable iff (rst) pair_grant_over == '0)
  else $error("ingresses 0x%0h made a pair grant above 12 outstanding pair sends", pair_grant_over);

endmodule

bind atq_rsv atq_rsv_chk #(
    .N_PORTS(N_PORTS)
) u_atq_rsv_chk (
    .clk                (clk),
    .rst                (rst),
    .slot_phase         (slot_phase),
    .slot_start         (slot_start),
    .slot_count         (slot_count),
    .voq_pending        (voq_pending),
    .grant_valid        (grant_valid),
    .grant_voq          (grant_voq),
    .grant_pair         (grant_pair),
    .pick_valid         (pick_valid),
    .pick_dest          (pick_dest),
    .replica_owed       (replica_owed),
    .replica_owed_by    (replica_owed_by),
    .flush_active       (flush_active),
    .flush_restore_early(flush_restore_early),
    .sched_valid        (sched_valid),
    .sched_two          (sched_two),
    .sched_voq_a        (sched_voq_a),
    .sched_voq_b        (sched_voq_b),
    .sched_pop          (sched_pop),
    .planes_in_service  (planes_in_service),
    .cfg_sched_en       (cfg_sched_en),
    .cfg_tau            (cfg_tau),
    .table_count_reg    (table_count_reg),
    .sched_idle         (sched_idle),
    .table_cap_reg      (table_cap_reg),
    .pair_send_reg      (pair_send_reg)
);
