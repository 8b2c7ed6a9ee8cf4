// ============================================================================
// atq_rsv.v : cyclic reservation scheduler, credits and send schedule
// ============================================================================
`include "atq_defs.vh"

module atq_rsv #(
    parameter N_PORTS = 16
) (
    input  wire                                       clk,
    input  wire                                       rst,
    input  wire [                   `ATQ_PHASE_W-1:0] slot_phase,
    input  wire                                       slot_start,
    input  wire [                    `ATQ_SLOT_W-1:0] slot_count,
    input  wire [              N_PORTS*`ATQ_VOQS-1:0] voq_pending,
    input  wire [              N_PORTS*`ATQ_VOQS-1:0] voq_head_last,
    output wire [                        N_PORTS-1:0] grant_valid,
    output wire [             N_PORTS*`ATQ_VOQ_W-1:0] grant_voq,
    output wire [                        N_PORTS-1:0] grant_pair,
    output wire [                        N_PORTS-1:0] sched_valid,
    output wire [                        N_PORTS-1:0] sched_two,
    output wire [             N_PORTS*`ATQ_VOQ_W-1:0] sched_voq_a,
    output wire [             N_PORTS*`ATQ_VOQ_W-1:0] sched_voq_b,
    input  wire [                        N_PORTS-1:0] sched_pop,
    input  wire [                        N_PORTS-1:0] credit_valid,
    input  wire [            N_PORTS*`ATQ_PORT_W-1:0] credit_src,
    input  wire [                        N_PORTS-1:0] credit_prot,
    input  wire [          N_PORTS*`ATQ_CREDIT_W-1:0] credit_count,
    input  wire [                        N_PORTS-1:0] tw_credit_valid,
    input  wire [            N_PORTS*`ATQ_PORT_W-1:0] tw_credit_dest,
    input  wire [                        N_PORTS-1:0] tw_credit_lag,
    input  wire [                        N_PORTS-1:0] flush_active,
    input  wire [                        N_PORTS-1:0] flush_restore_early,
    output wire [                        N_PORTS-1:0] pick_valid,
    output wire [            N_PORTS*`ATQ_PORT_W-1:0] pick_dest,
    output wire [                        N_PORTS-1:0] replica_owed,
    output wire                                       sched_idle,
    input  wire [                    `ATQ_PLANES-1:0] planes_in_service,
    input  wire                                       cfg_sched_en,
    input  wire [                                3:0] cfg_tau,
    input  wire [                                4:0] cfg_depth,
    input  wire [                               15:0] cfg_class_wt,
    input  wire [              N_PORTS*N_PORTS*4-1:0] cfg_in_weight,
    input  wire [N_PORTS*N_PORTS*2*`ATQ_CREDIT_W-1:0] cfg_quota,
    output wire [                        N_PORTS-1:0] quota_full
);

  function integer log2;
    input integer value;
    integer rest;
    begin
      log2 = 0;
      for (rest = value - 1; rest > 0; rest = rest >> 1) log2 = log2 + 1;
    end
  endfunction

  localparam RING_W = log2(N_PORTS);
  localparam COUNT_W = 2;
  localparam TABLE_W = N_PORTS * COUNT_W;
  localparam PICKS_W = 2;
  localparam SLOT_W = `ATQ_SLOT_W;
  localparam VOQS = `ATQ_VOQS;
  localparam VOQ_W = `ATQ_VOQ_W;
  localparam PORT_W = `ATQ_PORT_W;
  localparam CLASSES = `ATQ_CLASSES;
  localparam CLASS_W = `ATQ_CLASS_W;
  localparam CLASS_VOQ = `ATQ_MAX_PORTS;
  localparam QUOTA_W = 2 * `ATQ_CREDIT_W;
  localparam WEIGHT_W = 4;

  localparam [`ATQ_PHASE_W-1:0] PHASE_PICK_A = 3'd1;
  localparam [`ATQ_PHASE_W-1:0] PHASE_PICK_B = 3'd3;
  localparam [`ATQ_PHASE_W-1:0] PHASE_LAST = `ATQ_SLOT_CYCLES - 1;
  localparam [RING_W-1:0] CRI_FIRST = {RING_W{1'b1}};
  localparam [COUNT_W-1:0] CAP_RESET = `ATQ_PLANES;

  // --------------------------------------------------------------------------
  // Slot terms
  // --------------------------------------------------------------------------
  // The planes in service change only at a slot start, and no pick is made
  // at phase 0, so the picks use a copy from the cycle before. Only the cap
  // of a cleared table reads the port itself.
  reg [`ATQ_PLANES-1:0] planes_pick_reg;
  reg [     RING_W-1:0] tau_reg;

  // Tau is used from the cycle after it is written, by the ring step and by
  // the CRI terms alike, so that the two never disagree.
  always @(posedge clk) begin
    planes_pick_reg <= planes_in_service;
    tau_reg         <= cfg_tau[RING_W-1:0];
  end

  wire [1:0] planes_cap = {1'b0, planes_in_service[0]} + {1'b0, planes_in_service[1]};
  wire [1:0] planes_up = {1'b0, planes_pick_reg[0]} + {1'b0, planes_pick_reg[1]};
  wire pick_phase = (slot_phase == PHASE_PICK_A) || (slot_phase == PHASE_PICK_B);
  wire pair_mode = &planes_pick_reg;

  // --------------------------------------------------------------------------
  // CRI terms per ingress, one cycle ahead
  // --------------------------------------------------------------------------
  // The terms of the next cycle's slot are registered, which keeps the tau
  // product and the target adder out of the pick enable. Out of reset they
  // hold the terms of slot 0.
  wire [SLOT_W-1:0] slot_ahead = slot_count + (slot_phase == PHASE_LAST);
  wire [RING_W-1:0] base_ahead = cfg_tau[RING_W-1:0] * slot_ahead[RING_W-1:0];
  reg [N_PORTS*RING_W-1:0] ring_source;
  reg [N_PORTS-1:0] first_ahead;
  reg [N_PORTS*SLOT_W-1:0] target_ahead;
  reg [N_PORTS-1:0] first_reset;
  reg [N_PORTS*SLOT_W-1:0] target_reset;
  reg [N_PORTS-1:0] first_reserver_reg;
  reg [N_PORTS*SLOT_W-1:0] target_slot_reg;
  reg [RING_W-1:0] position;
  reg [RING_W-1:0] cri_ahead;

  always @* begin : ring_terms
    integer ingress;

    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      position = ingress[RING_W-1:0];
      cri_ahead = position + base_ahead;
      ring_source[ingress*RING_W+:RING_W] = position + tau_reg + 1'b1;
      first_ahead[ingress] = cri_ahead == CRI_FIRST;
      target_ahead[ingress*SLOT_W+:SLOT_W] = slot_ahead +
          {{(SLOT_W - RING_W) {1'b0}}, cri_ahead} + 1'b1;
      first_reset[ingress] = position == CRI_FIRST;
      target_reset[ingress*SLOT_W+:SLOT_W] = {{(SLOT_W - RING_W) {1'b0}}, position} + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      first_reserver_reg <= first_reset;
      target_slot_reg    <= target_reset;
    end else begin
      first_reserver_reg <= first_ahead;
      target_slot_reg    <= target_ahead;
    end
  end

  // --------------------------------------------------------------------------
  // Reservation tables, indexed by holding ingress
  // --------------------------------------------------------------------------
  reg  [N_PORTS*TABLE_W-1:0] table_count_reg;
  wire [N_PORTS*TABLE_W-1:0] table_count_next;
  reg  [N_PORTS*COUNT_W-1:0] table_cap_reg;
  wire [N_PORTS*COUNT_W-1:0] table_cap_next;
  reg  [N_PORTS*PICKS_W-1:0] picks_reg;
  wire [N_PORTS*PICKS_W-1:0] picks_next;
  wire [N_PORTS*N_PORTS-1:0] table_room;

  wire [        TABLE_W-1:0] table_held           [0:N_PORTS-1];
  wire [        COUNT_W-1:0] cap_held             [0:N_PORTS-1];

  // Every table grant, ordinary or replica, also as one bit per egress
  wire [        N_PORTS-1:0] pick_valid_w;
  wire [ N_PORTS*PORT_W-1:0] pick_dest_w;
  wire [N_PORTS*N_PORTS-1:0] pick_hit;

  wire [        N_PORTS-1:0] grant_valid_w;
  wire [  N_PORTS*VOQ_W-1:0] grant_voq_w;
  wire [   N_PORTS*VOQS-1:0] grant_onehot;
  wire [N_PORTS*N_PORTS-1:0] replica_owed_by;
  wire [N_PORTS*N_PORTS-1:0] replica_owed_next_by;

  genvar i;
  genvar e;
  genvar class_idx;
  generate
    for (i = 0; i < N_PORTS; i = i + 1) begin : g_table
      wire [ RING_W-1:0] source = ring_source[i*RING_W+:RING_W];
      wire [TABLE_W-1:0] received = table_held[source];
      wire [COUNT_W-1:0] cap = table_cap_reg[i*COUNT_W+:COUNT_W];

      assign table_held[i] = table_count_reg[i*TABLE_W+:TABLE_W];
      assign cap_held[i] = cap;

      // Ring step, then the first reserver clears what it received. The step
      // in slot 0 moves identical reset tables, so it needs no exception.
      assign table_cap_next[i*COUNT_W+:COUNT_W] =
          !slot_start ? cap : first_reserver_reg[i] ? planes_cap : cap_held[source];

      assign picks_next[i*PICKS_W+:PICKS_W] =
          slot_start ? {PICKS_W{1'b0}} :
          picks_reg[i*PICKS_W+:PICKS_W] + {{(PICKS_W - 1) {1'b0}}, pick_valid_w[i]};

      for (e = 0; e < N_PORTS; e = e + 1) begin : g_entry
        wire [COUNT_W-1:0] count = table_count_reg[i*TABLE_W+e*COUNT_W+:COUNT_W];
        wire               hit = pick_hit[i*N_PORTS+e];

        assign table_room[i*N_PORTS+e] = count < cap;
        assign table_count_next[i*TABLE_W+e*COUNT_W+:COUNT_W] =
            !slot_start     ? count + {{(COUNT_W - 1) {1'b0}}, hit} :
            first_reserver_reg[i] ? {COUNT_W{1'b0}} : received[e*COUNT_W+:COUNT_W];
      end
    end
  endgenerate

  // Tables out of reset are empty with a cap of both planes
  always @(posedge clk) begin
    if (rst) begin
      table_count_reg <= {N_PORTS * TABLE_W{1'b0}};
      table_cap_reg   <= {N_PORTS{CAP_RESET}};
      picks_reg       <= {N_PORTS * PICKS_W{1'b0}};
    end else begin
      table_count_reg <= table_count_next;
      table_cap_reg   <= table_cap_next;
      picks_reg       <= picks_next;
    end
  end

  // --------------------------------------------------------------------------
  // Registered grants and picks
  // --------------------------------------------------------------------------
  // Every output toward another unit leaves from a register. The grant
  // registers also drive the credit, allowance and lock update, which keeps
  // the pick path clear of the credit adders. atq_ing applies a grant in the
  // cycle it arrives, so the next pick, two cycles after this one, already
  // sees the VOQ state and the credits that it left.
  reg  [       N_PORTS-1:0] grant_valid_reg;
  reg  [ N_PORTS*VOQ_W-1:0] grant_voq_reg;
  reg  [       N_PORTS-1:0] grant_pair_reg;
  wire [       N_PORTS-1:0] take_last;
  reg  [       N_PORTS-1:0] pick_valid_reg;
  reg  [N_PORTS*PORT_W-1:0] pick_dest_reg;
  reg  [       N_PORTS-1:0] replica_owed_reg;
  wire [       N_PORTS-1:0] replica_owed_next;
  wire [       N_PORTS-1:0] pair_grant_w;

  always @(posedge clk) begin
    if (rst) begin
      grant_valid_reg  <= {N_PORTS{1'b0}};
      grant_voq_reg    <= {N_PORTS * VOQ_W{1'b0}};
      grant_pair_reg   <= {N_PORTS{1'b0}};
      pick_valid_reg   <= {N_PORTS{1'b0}};
      pick_dest_reg    <= {N_PORTS * PORT_W{1'b0}};
      replica_owed_reg <= {N_PORTS{1'b0}};
    end else begin
      grant_valid_reg  <= grant_valid_w;
      grant_voq_reg    <= grant_voq_w;
      grant_pair_reg   <= pair_grant_w;
      pick_valid_reg   <= pick_valid_w;
      pick_dest_reg    <= pick_dest_w;
      replica_owed_reg <= replica_owed_next;
    end
  end

  // --------------------------------------------------------------------------
  // Per-egress credits, allowances and locks
  // --------------------------------------------------------------------------
  wire [N_PORTS*N_PORTS*CLASSES-1:0] egress_pending;
  wire [        N_PORTS*N_PORTS-1:0] egress_take_hit;
  wire [        N_PORTS*N_PORTS-1:0] egress_twin_hit;
  wire [        N_PORTS*CLASS_W-1:0] take_class;
  wire [N_PORTS*N_PORTS*CLASSES-1:0] egress_voq_ok;

  generate
    for (i = 0; i < N_PORTS; i = i + 1) begin : g_fanout
      wire [  VOQS-1:0] head_last = voq_head_last[i*VOQS+:VOQS];
      wire [ VOQ_W-1:0] take_voq = grant_voq_reg[i*VOQ_W+:VOQ_W];
      wire [PORT_W-1:0] twin_dest = tw_credit_dest[i*PORT_W+:PORT_W];

      // The last-cell flag is read in the cycle in which the grant reaches
      // atq_ing, when it already holds every earlier grant of the VOQ. atq_ing
      // shows the flag without its flush mask, because a flush can hide the
      // VOQ in that same cycle.
      assign take_last[i]                   = head_last[take_voq];
      assign take_class[i*CLASS_W+:CLASS_W] = take_voq[PORT_W+:CLASS_W];

      for (e = 0; e < N_PORTS; e = e + 1) begin : g_egress
        assign egress_take_hit[e*N_PORTS+i] = grant_valid_reg[i] && (take_voq[PORT_W-1:0] == e);
        assign egress_twin_hit[e*N_PORTS+i] = tw_credit_valid[i] && (twin_dest == e);
        assign egress_pending[(e*N_PORTS+i)*CLASSES+:CLASSES] = {
          voq_pending[i*VOQS+3*CLASS_VOQ+e],
          voq_pending[i*VOQS+2*CLASS_VOQ+e],
          voq_pending[i*VOQS+1*CLASS_VOQ+e],
          voq_pending[i*VOQS+e]
        };
      end
    end

    for (e = 0; e < N_PORTS; e = e + 1) begin : g_egress
      atq_rsv_egress #(
          .N_PORTS(N_PORTS)
      ) u_egress (
          .clk                (clk),
          .rst                (rst),
          .slot_start         (slot_start),
          .pair_mode          (pair_mode),
          .flush_active       (flush_active[e]),
          .flush_restore_early(flush_restore_early[e]),
          .credit_valid       (credit_valid[e]),
          .credit_src         (credit_src[e*PORT_W+:PORT_W]),
          .credit_prot        (credit_prot[e]),
          .credit_count       (credit_count[e*`ATQ_CREDIT_W+:`ATQ_CREDIT_W]),
          .twin_hit           (egress_twin_hit[e*N_PORTS+:N_PORTS]),
          .cfg_quota          (cfg_quota[e*N_PORTS*QUOTA_W+:N_PORTS*QUOTA_W]),
          .cfg_in_weight      (cfg_in_weight[e*N_PORTS*WEIGHT_W+:N_PORTS*WEIGHT_W]),
          .take_hit           (egress_take_hit[e*N_PORTS+:N_PORTS]),
          .take_class         (take_class),
          .take_last          (take_last),
          .take_pair          (grant_pair_reg),
          .voq_pending        (egress_pending[e*N_PORTS*CLASSES+:N_PORTS*CLASSES]),
          .voq_ok             (egress_voq_ok[e*N_PORTS*CLASSES+:N_PORTS*CLASSES]),
          .quota_full         (quota_full[e])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Outstanding pair sends
  // --------------------------------------------------------------------------
  // Each pair grant adds two cells to the send schedule, its own and its
  // replica pick, and each pair cell taken by the data path removes one. A
  // pair grant waits while more than PAIR_SEND_MAX are outstanding, so that
  // a first copy waiting for a twin record never holds back the second
  // copies of every record. The count takes a pair grant from its register,
  // which keeps the adder off the pick path. The next pick comes two cycles
  // after the grant and sees it.
  localparam PAIR_SEND_W = 5;
  localparam [PAIR_SEND_W-1:0] PAIR_SEND_MAX = 5'd12;

  wire [            N_PORTS-1:0] pair_room;
  wire [          2*N_PORTS-1:0] pop_pairs_w;
  reg  [N_PORTS*PAIR_SEND_W-1:0] pair_send_reg;

  generate
    for (i = 0; i < N_PORTS; i = i + 1) begin : g_pair_send
      wire [PAIR_SEND_W-1:0] count = pair_send_reg[i*PAIR_SEND_W+:PAIR_SEND_W];
      wire [PAIR_SEND_W-1:0] count_next = count +
          (grant_pair_reg[i] ? 5'd2 : 5'd0) - {3'd0, pop_pairs_w[i*2+:2]};

      assign pair_room[i] = count <= PAIR_SEND_MAX;

      always @(posedge clk) begin
        if (rst) begin
          pair_send_reg[i*PAIR_SEND_W+:PAIR_SEND_W] <= {PAIR_SEND_W{1'b0}};
        end else begin
          pair_send_reg[i*PAIR_SEND_W+:PAIR_SEND_W] <= count_next;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Eligibility
  // --------------------------------------------------------------------------
  wire [N_PORTS*VOQS-1:0] voq_eligible;
  wire [N_PORTS*VOQS-1:0] voq_candidate;

  generate
    for (i = 0; i < N_PORTS; i = i + 1) begin : g_eligible
      for (class_idx = 0; class_idx < CLASSES; class_idx = class_idx + 1) begin : g_class
        for (e = 0; e < CLASS_VOQ; e = e + 1) begin : g_voq
          localparam V = i * VOQS + class_idx * CLASS_VOQ + e;

          // atq_ing leaves the egress flush out of its pending flags, so that
          // they leave from registers. The flush input hides the VOQs here
          // from its first cycle, beside the registered flush of voq_ok, and
          // the egress block takes it into its demand alike.
          if (e < N_PORTS) begin : g_port
            assign voq_candidate[V] = voq_pending[V] && !flush_active[e] &&
                egress_voq_ok[(e*N_PORTS+i)*CLASSES+class_idx] &&
                ((class_idx != 0) || !pair_mode || pair_room[i]);
            assign voq_eligible[V] = voq_candidate[V] && table_room[i*N_PORTS+e];
          end else begin : g_none
            assign voq_candidate[V] = 1'b0;
            assign voq_eligible[V]  = 1'b0;
          end
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Per-ingress pick and send schedule
  // --------------------------------------------------------------------------
  generate
    for (i = 0; i < N_PORTS; i = i + 1) begin : g_ingress
      wire [1:0] target_fill;
      wire sched_behind;
      wire [PICKS_W-1:0] picks_made = picks_reg[i*PICKS_W+:PICKS_W];
      wire replica_valid;
      wire [PORT_W-1:0] replica_egress;
      wire [N_PORTS-1:0] owed;
      wire [N_PORTS-1:0] owed_next;
      wire ordinary_en;
      wire pair_grant;
      wire [N_PORTS-1:0] pair_add;
      wire [N_PORTS-1:0] pair_pending;
      wire [N_PORTS-1:0] grant_hit;
      reg [N_PORTS-1:0] replica_hit;

      // An entry holding more cells than this slot's grants is left from a lap
      // that the data path has not sent yet.
      wire pick_allowed = pick_phase &&
                          (picks_made < planes_up) &&
                          (target_fill <= picks_made) &&
                          !sched_behind;

      // Replica picks go on with SCHED_EN clear, so that a cell already
      // granted always gets its second grant.
      wire replica_en = pick_allowed && (slot_phase == PHASE_PICK_A);

      atq_rsv_replica #(
          .N_PORTS(N_PORTS)
      ) u_replica (
          .clk           (clk),
          .rst           (rst),
          .replica_en    (replica_en),
          .table_room    (table_room[i*N_PORTS+:N_PORTS]),
          .pair_add      (pair_add),
          .pair_pending  (pair_pending),
          .replica_valid (replica_valid),
          .replica_egress(replica_egress),
          .replica_owed  (owed),
          .owed_next     (owed_next)
      );

      assign ordinary_en = cfg_sched_en && pick_allowed && !replica_valid;
      assign pair_grant  = grant_valid_w[i] && pair_mode &&
                           (grant_voq_w[i*VOQ_W+PORT_W+:CLASS_W] == `ATQ_PROT_CLASS);

      atq_rsv_pick #(
          .N_PORTS(N_PORTS)
      ) u_pick (
          .clk         (clk),
          .rst         (rst),
          .pick_en     (ordinary_en),
          .voq_pending (voq_candidate[i*VOQS+:VOQS]),
          .voq_eligible(voq_eligible[i*VOQS+:VOQS]),
          .cfg_depth   (cfg_depth),
          .cfg_class_wt(cfg_class_wt),
          .grant_valid (grant_valid_w[i]),
          .grant_voq   (grant_voq_w[i*VOQ_W+:VOQ_W]),
          .grant_onehot(grant_onehot[i*VOQS+:VOQS])
      );

      // Table and replica updates from the one-hot grant, so that no egress
      // compare follows the class choice
      always @* begin : replica_decode
        integer egress;

        for (egress = 0; egress < N_PORTS; egress = egress + 1) begin
          replica_hit[egress] = replica_valid && (replica_egress == egress[PORT_W-1:0]);
        end
      end

      for (e = 0; e < N_PORTS; e = e + 1) begin : g_hit
        wire [CLASSES-1:0] classes_hit = {
          grant_onehot[i*VOQS+3*CLASS_VOQ+e],
          grant_onehot[i*VOQS+2*CLASS_VOQ+e],
          grant_onehot[i*VOQS+1*CLASS_VOQ+e],
          grant_onehot[i*VOQS+e]
        };

        assign grant_hit[e]          = |classes_hit;
        assign pair_add[e]           = pair_mode && classes_hit[`ATQ_PROT_CLASS];
        assign pair_pending[e]       = grant_pair_reg[i] && (grant_voq_reg[i*VOQ_W+:PORT_W] == e);
        assign pick_hit[i*N_PORTS+e] = grant_hit[e] || replica_hit[e];
      end

      assign pick_valid_w[i] = grant_valid_w[i] || replica_valid;
      assign pick_dest_w[i*PORT_W+:PORT_W] =
          replica_valid ? replica_egress : grant_voq_w[i*VOQ_W+:PORT_W];

      // A replica pick sends VOQ (e, 0)
      wire [VOQ_W-1:0] pick_voq = replica_valid ?
          {`ATQ_PROT_CLASS, replica_egress} : grant_voq_w[i*VOQ_W+:VOQ_W];

      atq_rsv_sched #(
          .N_PORTS(N_PORTS)
      ) u_sched (
          .clk        (clk),
          .rst        (rst),
          .slot_count (slot_count),
          .slot_next  (slot_ahead),
          .target_slot(target_slot_reg[i*SLOT_W+:SLOT_W]),
          .target_fill(target_fill),
          .behind     (sched_behind),
          .write_valid(pick_valid_w[i]),
          .write_voq  (pick_voq),
          .write_pair (pair_grant || replica_valid),
          .sched_valid(sched_valid[i]),
          .sched_two  (sched_two[i]),
          .sched_voq_a(sched_voq_a[i*VOQ_W+:VOQ_W]),
          .sched_voq_b(sched_voq_b[i*VOQ_W+:VOQ_W]),
          .sched_pop  (sched_pop[i]),
          .pop_pairs  (pop_pairs_w[i*2+:2])
      );

      assign pair_grant_w[i] = pair_grant;

      for (e = 0; e < N_PORTS; e = e + 1) begin : g_owed
        assign replica_owed_by[e*N_PORTS+i]      = owed[e];
        assign replica_owed_next_by[e*N_PORTS+i] = owed_next[e];
      end
    end

    for (e = 0; e < N_PORTS; e = e + 1) begin : g_replica_owed
      assign replica_owed_next[e] = |replica_owed_next_by[e*N_PORTS+:N_PORTS];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Idle for a tau change
  // --------------------------------------------------------------------------
  // A table is cleared at most N slot starts after its last pick, so with no
  // pick for N slot starts, SCHED_EN clear and no replica owed every table is
  // empty and stays empty. Only then may tau change.
  //
  // The count takes a pick from its register, one cycle late, which keeps the
  // pick path off the idle flag. No slot starts in the cycle after a pick, so
  // the count is the same wherever the flag reads it. In the cycle of a pick,
  // SCHED_EN clear leaves only a replica pick, which needs a replica owed.
  localparam QUIET_W = RING_W + 1;
  localparam [QUIET_W-1:0] QUIET_FULL = N_PORTS[QUIET_W-1:0];

  reg  [QUIET_W-1:0] quiet_reg;
  reg                sched_idle_reg;
  wire               picked = |pick_valid_reg;
  wire               any_owed = |replica_owed_next || |replica_owed_reg || |replica_owed_by;

  always @(posedge clk) begin
    if (rst) begin
      quiet_reg      <= {QUIET_W{1'b0}};
      sched_idle_reg <= 1'b0;
    end else begin
      if (picked) quiet_reg <= {QUIET_W{1'b0}};
      else if (slot_start && (quiet_reg != QUIET_FULL)) quiet_reg <= quiet_reg + 1'b1;
      sched_idle_reg <= !cfg_sched_en && !any_owed && !picked && (quiet_reg == QUIET_FULL);
    end
  end

  assign sched_idle   = sched_idle_reg;
  assign grant_valid  = grant_valid_reg;
  assign grant_voq    = grant_voq_reg;
  assign grant_pair   = grant_pair_reg;
  assign pick_valid   = pick_valid_reg;
  assign pick_dest    = pick_dest_reg;
  assign replica_owed = replica_owed_reg;

  // Ring arithmetic uses tau modulo N. A lag drop and a cancelled copy return
  // their credit alike.
  wire unused_in = &{1'b0, cfg_tau, tw_credit_lag};

endmodule
