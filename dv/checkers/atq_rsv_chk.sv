// ============================================================================
// atq_rsv_chk.sv : reservation tables, picks and grants
// ============================================================================
`include "atq_defs.vh"

module atq_rsv_chk #(
    parameter int N_PORTS = 16
) (
    input logic                                clk,
    input logic                                rst,
    input logic [`ATQ_PHASE_W-1:0]             slot_phase,
    input logic                                slot_start,
    input logic [`ATQ_SLOT_W-1:0]              slot_count,
    input logic [N_PORTS*`ATQ_VOQS-1:0]        voq_pending,
    input logic [N_PORTS-1:0]                  grant_valid,
    input logic [N_PORTS*`ATQ_VOQ_W-1:0]       grant_voq,
    input logic [N_PORTS-1:0]                  grant_pair,
    input logic [N_PORTS-1:0]                  pick_valid,
    input logic [N_PORTS*`ATQ_PORT_W-1:0]      pick_dest,
    input logic [N_PORTS-1:0]                  replica_owed,
    input logic [N_PORTS*N_PORTS-1:0]          replica_owed_by,
    input logic [N_PORTS-1:0]                  flush_active,
    input logic [N_PORTS-1:0]                  sched_valid,
    input logic [N_PORTS-1:0]                  sched_two,
    input logic [N_PORTS*`ATQ_VOQ_W-1:0]       sched_voq_a,
    input logic [N_PORTS*`ATQ_VOQ_W-1:0]       sched_voq_b,
    input logic [N_PORTS-1:0]                  sched_pop,
    input logic [`ATQ_PLANES-1:0]              planes_in_service,
    input logic                                cfg_sched_en,
    input logic [3:0]                          cfg_tau,
    input logic [N_PORTS*N_PORTS*2-1:0]        table_count_reg,
    input logic [N_PORTS*2-1:0]                table_cap_reg
);

  localparam int ENTRIES = 2 * N_PORTS;
  localparam int INDEX_W = $clog2(ENTRIES);
  localparam int VOQ_W   = `ATQ_VOQ_W;
  localparam int PORT_W  = `ATQ_PORT_W;

  // --------------------------------------------------------------------------
  // Reference terms
  // --------------------------------------------------------------------------
  logic [1:0] planes_up;
  assign planes_up = 2'(planes_in_service[0]) + 2'(planes_in_service[1]);

  function automatic logic [INDEX_W-1:0] target_of(int ingress);
    int cri;
    cri = (ingress + int'(cfg_tau) * int'(slot_count)) % N_PORTS;
    return INDEX_W'((int'(slot_count) + cri + 1) % ENTRIES);
  endfunction

  // --------------------------------------------------------------------------
  // Cells per egress of every target slot, kept apart from the RTL tables
  // --------------------------------------------------------------------------
  // A table keeps its target slot only while tau is constant, so a tau change
  // with tables not yet cleared can trip a_target_cap and a_target_planes.
  logic [1:0] target_cells[ENTRIES][N_PORTS];
  logic [1:0] target_cap  [ENTRIES];
  logic [1:0] slot_picks  [N_PORTS];

  logic [N_PORTS-1:0] grant_over_cap;
  logic [N_PORTS-1:0] grant_over_planes;
  logic [N_PORTS-1:0] picks_over;

  // Every table grant counts, replica picks included
  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      automatic logic [INDEX_W-1:0] target = target_of(i);
      automatic int egress = int'(pick_dest[i*PORT_W+:PORT_W]);
      grant_over_cap[i]    = pick_valid[i] && (egress < N_PORTS) &&
                             (target_cells[target][egress] >= target_cap[target]);
      grant_over_planes[i] = pick_valid[i] && (egress < N_PORTS) &&
                             (target_cells[target][egress] >= 2'(`ATQ_PLANES));
      picks_over[i]        = pick_valid[i] && (slot_picks[i] >= planes_up);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < ENTRIES; s++) begin
        target_cap[s] <= 2'(`ATQ_PLANES);
        for (int e = 0; e < N_PORTS; e++) target_cells[s][e] <= 2'd0;
      end
      for (int i = 0; i < N_PORTS; i++) slot_picks[i] <= 2'd0;
    end else begin
      if (slot_start) begin
        automatic logic [INDEX_W-1:0] cleared = INDEX_W'((int'(slot_count) + N_PORTS) % ENTRIES);
        target_cap[cleared] <= planes_up;
        for (int e = 0; e < N_PORTS; e++) target_cells[cleared][e] <= 2'd0;
      end
      for (int i = 0; i < N_PORTS; i++) begin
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

  for (genvar i = 0; i < N_PORTS; i++) begin : g_replica
    for (genvar e = 0; e < N_PORTS; e++) begin : g_egress
      wire pair_here    = grant_pair[i] && (int'(grant_voq[i*VOQ_W+:PORT_W]) == e);
      wire replica_here = replica_pick[i] && (int'(pick_dest[i*PORT_W+:PORT_W]) == e);
      int  owed;

      always_ff @(posedge clk) begin
        if (rst) owed <= 0;
        else owed <= owed + int'(pair_here) - int'(replica_here);
      end

      a_replica_needs_owed :
      assert property (@(posedge clk) disable iff (rst) replica_here |-> owed > 0)
      else $error("ingress %0d made a replica pick for egress %0d with no pair grant owed", i, e);

      // The design's count is nonzero exactly while pair grants wait
      a_replica_count :
      assert property (@(posedge clk) disable iff (rst)
          replica_owed_by[e*N_PORTS+i] == (owed != 0))
      else $error("ingress %0d replica count for egress %0d disagrees with %0d pair grants owed",
                  i, e, owed);
    end
  end

  for (genvar e = 0; e < N_PORTS; e++) begin : g_owed
    a_replica_owed :
    assert property (@(posedge clk) disable iff (rst)
        replica_owed[e] == (|replica_owed_by[e*N_PORTS+:N_PORTS]))
    else $error("replica_owed of egress %0d is wrong", e);
  end

  // --------------------------------------------------------------------------
  // Table invariants
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < N_PORTS; i++) begin : g_table
    a_cap_range :
    assert property (@(posedge clk) disable iff (rst)
        table_cap_reg[i*2+:2] <= 2'(`ATQ_PLANES))
    else $error("table of ingress %0d has cap %0d", i, table_cap_reg[i*2+:2]);

    for (genvar e = 0; e < N_PORTS; e++) begin : g_entry
      a_count_cap :
      assert property (@(posedge clk) disable iff (rst)
          table_count_reg[(i*N_PORTS+e)*2+:2] <= table_cap_reg[i*2+:2])
      else $error("table of ingress %0d counts %0d cells to egress %0d over cap %0d",
                  i, table_count_reg[(i*N_PORTS+e)*2+:2], e, table_cap_reg[i*2+:2]);
    end
  end

  // --------------------------------------------------------------------------
  // Grants and send schedule handshake
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < N_PORTS; i++) begin : g_ingress
    wire [VOQ_W-1:0] voq = grant_voq[i*VOQ_W+:VOQ_W];

    a_grant_pending :
    assert property (@(posedge clk) disable iff (rst)
        grant_valid[i] |-> voq_pending[i*`ATQ_VOQS+int'(voq)])
    else $error("ingress %0d granted VOQ %0d without a pending cell", i, voq);

    a_grant_egress :
    assert property (@(posedge clk) disable iff (rst)
        grant_valid[i] |-> int'(voq[PORT_W-1:0]) < N_PORTS)
    else $error("ingress %0d granted egress %0d", i, voq[PORT_W-1:0]);

    a_grant_phase :
    assert property (@(posedge clk) disable iff (rst)
        grant_valid[i] |-> cfg_sched_en && (slot_phase == 3'd1 || slot_phase == 3'd3))
    else $error("ingress %0d granted at phase %0d", i, slot_phase);

    a_picks_planes :
    assert property (@(posedge clk) disable iff (rst) !picks_over[i])
    else $error("ingress %0d made more picks in slot %0d than planes in service", i, slot_count);

    a_target_cap :
    assert property (@(posedge clk) disable iff (rst) !grant_over_cap[i])
    else $error("ingress %0d granted past the cap of target slot %0d", i, target_of(i));

    a_target_planes :
    assert property (@(posedge clk) disable iff (rst) !grant_over_planes[i])
    else $error("target slot %0d holds more cells to one egress than planes", target_of(i));

    a_pair_grant :
    assert property (@(posedge clk) disable iff (rst)
        grant_pair[i] == (grant_valid[i] && (voq[VOQ_W-1:PORT_W] == `ATQ_PROT_CLASS) &&
                          (planes_in_service == 2'b11)))
    else $error("ingress %0d grant_pair does not match a class 0 grant with both planes", i);

    a_replica_phase :
    assert property (@(posedge clk) disable iff (rst)
        replica_pick[i] |-> (slot_phase == 3'd1))
    else $error("ingress %0d made a replica pick at phase %0d", i, slot_phase);

    a_pick_grant :
    assert property (@(posedge clk) disable iff (rst)
        grant_valid[i] |-> pick_valid[i] && (pick_dest[i*PORT_W+:PORT_W] == voq[PORT_W-1:0]))
    else $error("ingress %0d grant not reported as a pick", i);

    a_flush_no_grant :
    assert property (@(posedge clk) disable iff (rst)
        grant_valid[i] && (int'(voq[PORT_W-1:0]) < N_PORTS) |->
        !flush_active[int'(voq[PORT_W-1:0])])
    else $error("ingress %0d granted a cell for egress %0d under flush", i, voq[PORT_W-1:0]);

    a_pop_valid :
    assert property (@(posedge clk) disable iff (rst) sched_pop[i] |-> sched_valid[i])
    else $error("ingress %0d popped with no entry offered", i);

    a_two_valid :
    assert property (@(posedge clk) disable iff (rst) sched_two[i] |-> sched_valid[i])
    else $error("ingress %0d offers two cells with no entry", i);

    a_offer_stable :
    assert property (@(posedge clk) disable iff (rst)
        sched_valid[i] && !sched_pop[i] |=> sched_valid[i] && $stable(sched_two[i]) &&
        $stable(sched_voq_a[i*VOQ_W+:VOQ_W]) && $stable(sched_voq_b[i*VOQ_W+:VOQ_W]))
    else $error("ingress %0d withdrew or changed an offered entry", i);
  end

endmodule

bind atq_rsv atq_rsv_chk #(
    .N_PORTS(N_PORTS)
) u_atq_rsv_chk (
    .clk              (clk),
    .rst              (rst),
    .slot_phase       (slot_phase),
    .slot_start       (slot_start),
    .slot_count       (slot_count),
    .voq_pending      (voq_pending),
    .grant_valid      (grant_valid),
    .grant_voq        (grant_voq),
    .grant_pair       (grant_pair),
    .pick_valid       (pick_valid),
    .pick_dest        (pick_dest),
    .replica_owed     (replica_owed),
    .replica_owed_by  (replica_owed_by),
    .flush_active     (flush_active),
    .sched_valid      (sched_valid),
    .sched_two        (sched_two),
    .sched_voq_a      (sched_voq_a),
    .sched_voq_b      (sched_voq_b),
    .sched_pop        (sched_pop),
    .planes_in_service(planes_in_service),
    .cfg_sched_en     (cfg_sched_en),
    .cfg_tau          (cfg_tau),
    .table_count_reg  (table_count_reg),
    .table_cap_reg    (table_cap_reg)
);
