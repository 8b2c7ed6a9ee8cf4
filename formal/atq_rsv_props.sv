// ============================================================================
// atq_rsv_props.sv : formal harness for the reservation scheduler
// ============================================================================
`include "atq_defs.vh"

module atq_rsv_props #(
    parameter N_PORTS = 4,
    parameter PART    = 0,
    parameter EGRESS  = -1
) (
    input wire                                       clk,
    input wire                                       rst,
    input wire [              N_PORTS*`ATQ_VOQS-1:0] voq_pending,
    input wire [              N_PORTS*`ATQ_VOQS-1:0] voq_head_last,
    input wire [                        N_PORTS-1:0] sched_pop,
    input wire [                        N_PORTS-1:0] credit_valid,
    input wire [            N_PORTS*`ATQ_PORT_W-1:0] credit_src,
    input wire [                        N_PORTS-1:0] credit_prot,
    input wire [          N_PORTS*`ATQ_CREDIT_W-1:0] credit_count,
    input wire [                        N_PORTS-1:0] tw_credit_valid,
    input wire [            N_PORTS*`ATQ_PORT_W-1:0] tw_credit_dest,
    input wire [                        N_PORTS-1:0] tw_credit_lag,
    input wire [                        N_PORTS-1:0] flush_active,
    input wire [                        N_PORTS-1:0] flush_restore,
    input wire [                    `ATQ_PLANES-1:0] planes_in_service,
    input wire                                       cfg_sched_en,
    input wire [                                3:0] cfg_tau,
    input wire [                                4:0] cfg_depth,
    input wire [                               15:0] cfg_class_wt,
    input wire [              N_PORTS*N_PORTS*4-1:0] cfg_in_weight,
    input wire [N_PORTS*N_PORTS*2*`ATQ_CREDIT_W-1:0] cfg_quota
);

  localparam PORT_W = `ATQ_PORT_W;
  localparam VOQ_W = `ATQ_VOQ_W;
  localparam QUOTA_W = `ATQ_CREDIT_W;
  localparam CREDIT_W = `ATQ_CREDIT_W + 1;
  localparam COUNTERS = N_PORTS * N_PORTS * 2;
  localparam PLANES = `ATQ_PLANES;

  // --------------------------------------------------------------------------
  // Reset and slot timing
  // --------------------------------------------------------------------------
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire [`ATQ_PHASE_W-1:0] slot_phase;
  wire                    slot_start;
  wire [ `ATQ_SLOT_W-1:0] slot_count;

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count(slot_count)
  );

  // --------------------------------------------------------------------------
  // Scheduler under proof
  // --------------------------------------------------------------------------
  wire [N_PORTS-1:0] sched_valid;

  atq_rsv #(
      .N_PORTS(N_PORTS)
  ) u_rsv (
      .clk                (clk),
      .rst                (rst),
      .slot_phase         (slot_phase),
      .slot_start         (slot_start),
      .slot_count         (slot_count),
      .voq_pending        (voq_pending),
      .voq_head_last      (voq_head_last),
      .grant_valid        (),
      .grant_voq          (),
      .grant_pair         (),
      .sched_valid        (sched_valid),
      .sched_two          (),
      .sched_voq_a        (),
      .sched_voq_b        (),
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
      .pick_valid         (),
      .pick_dest          (),
      .replica_owed       (),
      .planes_in_service  (planes_in_service),
      .cfg_sched_en       (cfg_sched_en),
      .cfg_tau            (cfg_tau),
      .cfg_depth          (cfg_depth),
      .cfg_class_wt       (cfg_class_wt),
      .cfg_in_weight      (cfg_in_weight),
      .cfg_quota          (cfg_quota),
      .quota_full         ()
  );

  // The properties follow the picks in their own cycle. The outputs carry
  // the same values one cycle later from registers.
  wire [       N_PORTS-1:0] grant_valid = u_rsv.grant_valid_w;
  wire [ N_PORTS*VOQ_W-1:0] grant_voq = u_rsv.grant_voq_w;
  wire [       N_PORTS-1:0] grant_pair = u_rsv.pair_grant_w;
  wire [       N_PORTS-1:0] pick_valid = u_rsv.pick_valid_w;
  wire [N_PORTS*PORT_W-1:0] pick_dest = u_rsv.pick_dest_w;

  // Each egress block takes the flush inputs one cycle late
  wire [       N_PORTS-1:0] flush_seen;
  wire [       N_PORTS-1:0] restore_seen;
  wire [       N_PORTS-1:0] restore_gone;

  genvar egress;
  genvar ingress;
  genvar group;
  generate
    for (egress = 0; egress < N_PORTS; egress = egress + 1) begin : g_flush_seen
      assign flush_seen[egress]   = u_rsv.g_egress[egress].u_egress.flush_on;
      assign restore_seen[egress] = u_rsv.g_egress[egress].u_egress.flush_restore_reg;
      assign restore_gone[egress] = u_rsv.g_egress[egress].u_egress.restore_last_reg;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Credits held by granted cells, per (egress, ingress, group)
  // --------------------------------------------------------------------------
  // Counter c = (egress * N_PORTS + ingress) * 2 + group, group 0 protected,
  // the same order as the quota vector. A grant holds its credits from the
  // pick, while the counter takes them one cycle later, so the credits of the
  // grant in flight are kept apart as pending.
  reg  [ COUNTERS*QUOTA_W-1:0] quota_last_reg;
  reg  [COUNTERS*CREDIT_W-1:0] held_reg;
  reg  [       COUNTERS*2-1:0] pending_reg;
  reg  [         COUNTERS-1:0] cut_reg;
  wire [         COUNTERS-1:0] take;
  wire [         COUNTERS-1:0] take_matches;
  wire [         COUNTERS-1:0] pending_held;
  wire [         COUNTERS-1:0] give_back;
  wire [         COUNTERS-1:0] return_fits;
  wire [         COUNTERS-1:0] credit_matches;
  wire [         COUNTERS-1:0] held_in_quota;
  wire [         COUNTERS-1:0] applied_in_quota;
  wire [         COUNTERS-1:0] negative_after_cut;

  generate
    for (egress = 0; egress < N_PORTS; egress = egress + 1) begin : g_egress
      for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin : g_ingress
        for (group = 0; group < 2; group = group + 1) begin : g_group
          localparam C = (egress * N_PORTS + ingress) * 2 + group;
          localparam LOCAL = ingress * 2 + group;

          wire [VOQ_W-1:0] voq = grant_voq[ingress*VOQ_W+:VOQ_W];
          wire [QUOTA_W-1:0] quota = cfg_quota[C*QUOTA_W+:QUOTA_W];
          wire [QUOTA_W-1:0] quota_last = quota_last_reg[C*QUOTA_W+:QUOTA_W];
          wire [CREDIT_W-1:0] held = held_reg[C*CREDIT_W+:CREDIT_W];
          wire [CREDIT_W-1:0] amount = {1'b0, credit_count[egress*QUOTA_W+:QUOTA_W]};
          wire twin = tw_credit_valid[ingress] && (group == 0) &&
              (tw_credit_dest[ingress*PORT_W+:PORT_W] == egress);
          wire [CREDIT_W-1:0] back_total = (give_back[C] ? amount : {CREDIT_W{1'b0}}) +
              {{(CREDIT_W - 1) {1'b0}}, twin};
          wire [CREDIT_W-1:0] taken = !take[C] ? {CREDIT_W{1'b0}} :
              (group == 0 && grant_pair[ingress]) ? 2 : 1;
          wire [1:0] pending = pending_reg[C*2+:2];
          wire [CREDIT_W-1:0] pending_credit = {{(CREDIT_W - 2) {1'b0}}, pending};

          // Take of the counter under proof
          wire [VOQ_W-1:0] take_voq = u_rsv.grant_voq_reg[ingress*VOQ_W+:VOQ_W];
          wire take_hit = u_rsv.grant_valid_reg[ingress] && (take_voq[PORT_W-1:0] == egress) &&
              ((take_voq[VOQ_W-1:PORT_W] != `ATQ_PROT_CLASS) == (group == 1));
          wire [1:0] take_amount = !take_hit ? 2'd0 :
              (group == 0 && u_rsv.grant_pair_reg[ingress]) ? 2'd2 : 2'd1;
          wire [CREDIT_W-1:0] credit =
              u_rsv.g_egress[egress].u_egress.credit_live[LOCAL*CREDIT_W+:CREDIT_W];
          wire [QUOTA_W-1:0] applied =
              u_rsv.g_egress[egress].u_egress.applied_reg[LOCAL*QUOTA_W+:QUOTA_W];

          assign take[C] = grant_valid[ingress] && (voq[PORT_W-1:0] == egress) &&
              ((voq[VOQ_W-1:PORT_W] != `ATQ_PROT_CLASS) == (group == 1));
          assign give_back[C] = credit_valid[egress] &&
              (credit_src[egress*PORT_W+:PORT_W] == ingress) &&
              (credit_prot[egress] == (group == 0));
          // Returns under flush are dropped, so they need not fit
          assign return_fits[C] = flush_seen[egress] ||
              ((!give_back[C] || amount != 0) && back_total <= held);

          always @(posedge clk) begin
            if (rst) begin
              held_reg[C*CREDIT_W+:CREDIT_W]     <= {CREDIT_W{1'b0}};
              pending_reg[C*2+:2]                <= 2'd0;
              cut_reg[C]                         <= 1'b0;
              quota_last_reg[C*QUOTA_W+:QUOTA_W] <= quota;
            end else begin
              held_reg[C*CREDIT_W+:CREDIT_W] <= restore_seen[egress] ? {CREDIT_W{1'b0}} :
                  held + taken - (flush_seen[egress] ? {CREDIT_W{1'b0}} : back_total);
              pending_reg[C*2+:2] <= taken[1:0];
              cut_reg[C] <= cut_reg[C] || (quota < quota_last);
              quota_last_reg[C*QUOTA_W+:QUOTA_W] <= quota;
            end
          end

          // Strengthening terms for induction
          assign credit_matches[C]     = credit == {1'b0, applied} - held + pending_credit;
          assign take_matches[C]       = take_amount == pending;
          // Held credits never reach the sign bit of the counter, also after a
          // quota cut, because a grant needs a positive counter
          assign pending_held[C]       = !held[CREDIT_W-1] && pending_credit <= held;
          assign held_in_quota[C]      = cut_reg[C] || held <= {1'b0, applied};
          assign applied_in_quota[C]   = cut_reg[C] || applied <= quota_last;

          assign negative_after_cut[C] = !credit[CREDIT_W-1] || cut_reg[C];
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Picks per ingress in the current slot
  // --------------------------------------------------------------------------
  wire [          1:0] planes_up = {1'b0, planes_in_service[0]} + {1'b0, planes_in_service[1]};

  reg  [2*N_PORTS-1:0] picks_reg;
  wire [2*N_PORTS-1:0] picks_now = slot_start ? {2 * N_PORTS{1'b0}} : picks_reg;
  wire [  N_PORTS-1:0] picks_ok;
  wire [  N_PORTS-1:0] picks_match;

  generate
    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin : g_picks
      assign picks_ok[ingress] = !pick_valid[ingress] || picks_now[ingress*2+:2] < planes_up;
      assign picks_match[ingress] = rst || slot_start ||
          picks_reg[ingress*2+:2] == u_rsv.picks_reg[ingress*2+:2];

      always @(posedge clk) begin
        if (rst) picks_reg[ingress*2+:2] <= 2'd0;
        else picks_reg[ingress*2+:2] <= picks_now[ingress*2+:2] + {1'b0, pick_valid[ingress]};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Reservation tables
  // --------------------------------------------------------------------------
  wire [N_PORTS*N_PORTS*2-1:0] table_count = u_rsv.table_count_reg;
  wire [        N_PORTS*2-1:0] table_cap = u_rsv.table_cap_reg;
  wire [  N_PORTS*N_PORTS-1:0] count_ok;
  wire [          N_PORTS-1:0] cap_ok;

  generate
    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin : g_table
      assign cap_ok[ingress] = table_cap[ingress*2+:2] <= PLANES;
      for (egress = 0; egress < N_PORTS; egress = egress + 1) begin : g_entry
        assign count_ok[ingress*N_PORTS+egress] =
            table_count[(ingress*N_PORTS+egress)*2+:2] <= table_cap[ingress*2+:2];
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Replica counts rebuilt from pair grants and replica picks
  // --------------------------------------------------------------------------
  localparam REPLICA_W = `ATQ_CREDIT_W;

  reg  [N_PORTS*N_PORTS*REPLICA_W-1:0] owed_reg;
  wire [          N_PORTS*N_PORTS-1:0] owed_match;
  wire [          N_PORTS*N_PORTS-1:0] replica_from_owed;
  wire [                  N_PORTS-1:0] replica_pick = pick_valid & ~grant_valid;
  wire [                  N_PORTS-1:0] replica_phase_ok;
  wire [                  N_PORTS-1:0] pair_ok;

  generate
    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin : g_replica
      wire [VOQ_W-1:0] voq = grant_voq[ingress*VOQ_W+:VOQ_W];

      assign replica_phase_ok[ingress] = !replica_pick[ingress] || slot_phase == 3'd1;
      assign pair_ok[ingress] = grant_pair[ingress] == (grant_valid[ingress] &&
          voq[VOQ_W-1:PORT_W] == `ATQ_PROT_CLASS && planes_in_service == 2'b11);

      for (egress = 0; egress < N_PORTS; egress = egress + 1) begin : g_egress
        localparam R = ingress * N_PORTS + egress;

        wire [REPLICA_W-1:0] owed = owed_reg[R*REPLICA_W+:REPLICA_W];
        // A pair grant enters the design's count one cycle late
        wire [REPLICA_W-1:0] count =
            u_rsv.g_ingress[ingress].u_replica.replicas_reg[egress*REPLICA_W+:REPLICA_W] +
            u_rsv.g_ingress[ingress].u_replica.pair_pending[egress];
        wire add = grant_pair[ingress] && voq[PORT_W-1:0] == egress;
        wire sub = replica_pick[ingress] && pick_dest[ingress*PORT_W+:PORT_W] == egress;

        always @(posedge clk) begin
          if (rst) owed_reg[R*REPLICA_W+:REPLICA_W] <= {REPLICA_W{1'b0}};
          else owed_reg[R*REPLICA_W+:REPLICA_W] <= owed + add - sub;
        end

        assign owed_match[R]        = rst || count == owed;
        assign replica_from_owed[R] = !sub || owed != {REPLICA_W{1'b0}};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Grant contract between the pick and the credits
  // --------------------------------------------------------------------------
  wire [N_PORTS*`ATQ_VOQS-1:0] voq_eligible = u_rsv.voq_eligible;
  wire [          N_PORTS-1:0] grant_ok;
  wire                         pick_phase = slot_phase == 3'd1 || slot_phase == 3'd3;
  wire                         take_phase = slot_phase == 3'd2 || slot_phase == 3'd4;
  wire                         grant_phase_ok = grant_valid == {N_PORTS{1'b0}} || pick_phase;
  wire                         take_phase_ok = pending_reg == {COUNTERS * 2{1'b0}} || take_phase;

  generate
    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin : g_grant
      wire [VOQ_W-1:0] voq = grant_voq[ingress*VOQ_W+:VOQ_W];

      assign grant_ok[ingress] = !grant_valid[ingress] ||
          (voq_eligible[ingress*`ATQ_VOQS+voq] && voq[PORT_W-1:0] < N_PORTS);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Input assumptions
  // --------------------------------------------------------------------------
  reg [        3:0] tau_reg;
  reg [        4:0] depth_reg;
  reg [        1:0] planes_reg;
  reg [N_PORTS-1:0] restore_prev_reg;

  always @(posedge clk) begin
    tau_reg          <= cfg_tau;
    depth_reg        <= cfg_depth;
    planes_reg       <= planes_in_service;
    restore_prev_reg <= rst ? {N_PORTS{1'b0}} : flush_restore;
  end

  integer port;

  always @* begin
    assume (rst == !started_reg);
    assume (cfg_tau[1:0] == 2'd2);
    assume (planes_in_service != 2'b00);
    assume (return_fits == {COUNTERS{1'b1}});
    assume ((sched_pop & ~sched_valid) == {N_PORTS{1'b0}});
    if (started_reg) begin
      assume (cfg_tau == tau_reg);
      assume (cfg_depth == depth_reg);
      if (!slot_start) assume (planes_in_service == planes_reg);
    end
    assume ((flush_restore & ~flush_active) == {N_PORTS{1'b0}});
    // The restore input leads the restore by one cycle, as atq_flush drives
    // it, so it never repeats and the flush stays on through the restore
    if (started_reg) begin
      assume ((flush_restore & restore_prev_reg) == {N_PORTS{1'b0}});
      assume ((restore_prev_reg & ~flush_active) == {N_PORTS{1'b0}});
    end
    for (port = 0; port < N_PORTS; port = port + 1) begin
      assume (credit_src[port*PORT_W+:PORT_W] < N_PORTS);
      assume (tw_credit_dest[port*PORT_W+:PORT_W] < N_PORTS);
    end
    if (PART == 1) begin
      assume (grant_ok == {N_PORTS{1'b1}});
      assume (grant_phase_ok);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Part 0 proves the tables and picks with the credit terms left free. Part 1
  // proves the credits with the pick left free under the grant contract that
  // part 0 proves.
  generate
    if (PART == 0) begin : g_tables
      a_table_cap_planes :
      assert property (@(posedge clk) rst || cap_ok == {N_PORTS{1'b1}});

      a_table_count_cap :
      assert property (@(posedge clk) rst || count_ok == {N_PORTS * N_PORTS{1'b1}});

      a_picks_planes :
      assert property (@(posedge clk) rst || picks_ok == {N_PORTS{1'b1}});

      a_grant_eligible :
      assert property (@(posedge clk) rst || grant_ok == {N_PORTS{1'b1}});

      a_grant_phase :
      assert property (@(posedge clk) rst || grant_phase_ok);

      a_picks_match :
      assert property (@(posedge clk) picks_match == {N_PORTS{1'b1}});

      a_replica_count :
      assert property (@(posedge clk) owed_match == {N_PORTS * N_PORTS{1'b1}});

      a_replica_from_owed :
      assert property (@(posedge clk) rst || replica_from_owed == {N_PORTS * N_PORTS{1'b1}});

      a_replica_phase :
      assert property (@(posedge clk) rst || replica_phase_ok == {N_PORTS{1'b1}});

      a_pair_grant :
      assert property (@(posedge clk) rst || pair_ok == {N_PORTS{1'b1}});
    end else begin : g_credits
      // Immediate forms check the current state, so that one step of
      // induction is enough
      localparam GROUP_COUNTERS = 2 * N_PORTS;

      // EGRESS below zero selects every egress
      wire [COUNTERS-1:0] skip;

      for (egress = 0; egress < N_PORTS; egress = egress + 1) begin : g_select
        assign skip[egress*GROUP_COUNTERS+:GROUP_COUNTERS] =
            {GROUP_COUNTERS{EGRESS >= 0 && EGRESS != egress}};
      end

      wire [COUNTERS-1:0] negative_ok = negative_after_cut | skip;
      wire [COUNTERS-1:0] matches_ok = credit_matches | skip;
      wire [COUNTERS-1:0] held_ok = held_in_quota | skip;
      wire [COUNTERS-1:0] applied_ok = applied_in_quota | skip;
      wire [COUNTERS-1:0] take_ok = take_matches | skip;
      wire [COUNTERS-1:0] pending_ok = pending_held | skip;

      // An egress under flush offers no candidate
      wire [ N_PORTS-1:0] flush_ok;
      for (egress = 0; egress < N_PORTS; egress = egress + 1) begin : g_flush
        assign flush_ok[egress] = (EGRESS >= 0 && EGRESS != egress) || !flush_seen[egress] ||
            u_rsv.egress_voq_ok[egress*N_PORTS*`ATQ_CLASSES+:N_PORTS*`ATQ_CLASSES] == 0;
      end

      // A registered restore always comes with the registered flush, which
      // keeps every pick away from the egress that it restores
      wire [N_PORTS-1:0] restore_ok = ~restore_seen | flush_seen;

      // The registered restore is the restore input of the cycle before, and
      // never comes in two cycles in a row
      wire               restore_copy_ok = restore_seen == restore_prev_reg;
      wire [N_PORTS-1:0] restore_once_ok = ~(restore_seen & restore_gone);

      always @* begin
        if (!rst) begin
          a_restore_in_flush : assert (restore_ok == {N_PORTS{1'b1}});
          a_restore_copy : assert (restore_copy_ok);
          a_restore_once : assert (restore_once_ok == {N_PORTS{1'b1}});
          a_credit_negative_after_cut : assert (negative_ok == {COUNTERS{1'b1}});
          a_credit_matches : assert (matches_ok == {COUNTERS{1'b1}});
          a_held_in_quota : assert (held_ok == {COUNTERS{1'b1}});
          a_applied_in_quota : assert (applied_ok == {COUNTERS{1'b1}});
          a_flush_no_candidate : assert (flush_ok == {N_PORTS{1'b1}});
          a_take_matches : assert (take_ok == {COUNTERS{1'b1}});
          a_pending_held : assert (pending_ok == {COUNTERS{1'b1}});
          a_take_phase : assert (take_phase_ok);
        end
      end
    end
  endgenerate

endmodule
