// ============================================================================
// atq_rsv.v : cyclic reservation scheduler, credits and send schedule
// ============================================================================
`include "atq_defs.vh"

module atq_rsv #(
    parameter N_PORTS = 16
) (
    input  wire                                       clk,
    input  wire                                       rst,
    input  wire [`ATQ_PHASE_W-1:0]                    slot_phase,
    input  wire                                       slot_start,
    input  wire [`ATQ_SLOT_W-1:0]                     slot_count,
    input  wire [N_PORTS*`ATQ_VOQS-1:0]               voq_pending,
    input  wire [N_PORTS*`ATQ_VOQS-1:0]               voq_head_last,
    output wire [N_PORTS-1:0]                         grant_valid,
    output wire [N_PORTS*`ATQ_VOQ_W-1:0]              grant_voq,
    output wire [N_PORTS-1:0]                         sched_valid,
    output wire [N_PORTS-1:0]                         sched_two,
    output wire [N_PORTS*`ATQ_VOQ_W-1:0]              sched_voq_a,
    output wire [N_PORTS*`ATQ_VOQ_W-1:0]              sched_voq_b,
    input  wire [N_PORTS-1:0]                         sched_pop,
    input  wire [N_PORTS-1:0]                         credit_valid,
    input  wire [N_PORTS*`ATQ_PORT_W-1:0]             credit_src,
    input  wire [N_PORTS-1:0]                         credit_prot,
    input  wire [N_PORTS*`ATQ_CREDIT_W-1:0]           credit_count,
    input  wire [`ATQ_PLANES-1:0]                     planes_in_service,
    input  wire                                       cfg_sched_en,
    input  wire [3:0]                                 cfg_tau,
    input  wire [4:0]                                 cfg_depth,
    input  wire [15:0]                                cfg_class_wt,
    input  wire [N_PORTS*N_PORTS*4-1:0]               cfg_in_weight,
    input  wire [N_PORTS*N_PORTS*2*`ATQ_CREDIT_W-1:0] cfg_quota,
    output wire [N_PORTS-1:0]                         quota_full
);

  function integer log2;
    input integer value;
    integer rest;
    begin
      log2 = 0;
      for (rest = value - 1; rest > 0; rest = rest >> 1) log2 = log2 + 1;
    end
  endfunction

  localparam RING_W    = log2(N_PORTS);
  localparam COUNT_W   = 2;
  localparam TABLE_W   = N_PORTS * COUNT_W;
  localparam PICKS_W   = 2;
  localparam SLOT_W    = `ATQ_SLOT_W;
  localparam VOQS      = `ATQ_VOQS;
  localparam VOQ_W     = `ATQ_VOQ_W;
  localparam PORT_W    = `ATQ_PORT_W;
  localparam CLASSES   = `ATQ_CLASSES;
  localparam CLASS_W   = `ATQ_CLASS_W;
  localparam CLASS_VOQ = `ATQ_MAX_PORTS;
  localparam QUOTA_W   = 2 * `ATQ_CREDIT_W;
  localparam WEIGHT_W  = 4;

  localparam [`ATQ_PHASE_W-1:0] PHASE_PICK_A = 3'd1;
  localparam [`ATQ_PHASE_W-1:0] PHASE_PICK_B = 3'd3;
  localparam [RING_W-1:0]       CRI_FIRST    = {RING_W{1'b1}};
  localparam [COUNT_W-1:0]      CAP_RESET    = `ATQ_PLANES;

  // --------------------------------------------------------------------------
  // Slot terms
  // --------------------------------------------------------------------------
  wire [1:0]        planes_up  = {1'b0, planes_in_service[0]} + {1'b0, planes_in_service[1]};
  wire              pick_phase = (slot_phase == PHASE_PICK_A) || (slot_phase == PHASE_PICK_B);
  wire [RING_W-1:0] tau        = cfg_tau[RING_W-1:0];
  wire [RING_W-1:0] ring_base  = tau * slot_count[RING_W-1:0];

  // --------------------------------------------------------------------------
  // CRI, target slot and ring source per ingress
  // --------------------------------------------------------------------------
  reg  [N_PORTS*RING_W-1:0] cri;
  reg  [N_PORTS*RING_W-1:0] ring_source;
  reg  [N_PORTS*SLOT_W-1:0] target_slot;
  reg  [N_PORTS-1:0]        first_reserver;
  reg  [RING_W-1:0]         position;

  always @* begin : ring_terms
    integer ingress;

    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      position = ingress[RING_W-1:0];
      cri[ingress*RING_W+:RING_W]         = position + ring_base;
      ring_source[ingress*RING_W+:RING_W] = position + tau + 1'b1;
      first_reserver[ingress]             = cri[ingress*RING_W+:RING_W] == CRI_FIRST;
      target_slot[ingress*SLOT_W+:SLOT_W] = slot_count +
          {{(SLOT_W - RING_W) {1'b0}}, cri[ingress*RING_W+:RING_W]} + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Reservation tables, indexed by holding ingress
  // --------------------------------------------------------------------------
  reg  [N_PORTS*TABLE_W-1:0] table_count_reg;
  reg  [N_PORTS*TABLE_W-1:0] table_count_next;
  reg  [N_PORTS*COUNT_W-1:0] table_cap_reg;
  reg  [N_PORTS*COUNT_W-1:0] table_cap_next;
  reg  [N_PORTS*PICKS_W-1:0] picks_reg;
  reg  [N_PORTS*PICKS_W-1:0] picks_next;

  reg  [N_PORTS*N_PORTS-1:0] table_room;
  reg  [RING_W-1:0]          source;

  wire [N_PORTS-1:0]         grant_valid_w;
  wire [N_PORTS*VOQ_W-1:0]   grant_voq_w;

  always @* begin : table_space
    integer ingress;
    integer egress;

    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      for (egress = 0; egress < N_PORTS; egress = egress + 1) begin
        table_room[ingress*N_PORTS+egress] =
            table_count_reg[ingress*TABLE_W+egress*COUNT_W+:COUNT_W] <
            table_cap_reg[ingress*COUNT_W+:COUNT_W];
      end
    end
  end

  always @* begin : table_update
    integer ingress;
    integer egress;

    table_count_next = table_count_reg;
    table_cap_next   = table_cap_reg;
    picks_next       = picks_reg;
    source           = {RING_W{1'b0}};

    // Ring step, then the first reserver clears what it received. The step in
    // slot 0 moves identical reset tables, so it needs no exception.
    if (slot_start) begin
      for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
        source = ring_source[ingress*RING_W+:RING_W];
        table_count_next[ingress*TABLE_W+:TABLE_W] = table_count_reg[source*TABLE_W+:TABLE_W];
        table_cap_next[ingress*COUNT_W+:COUNT_W]   = table_cap_reg[source*COUNT_W+:COUNT_W];
        if (first_reserver[ingress]) begin
          table_count_next[ingress*TABLE_W+:TABLE_W] = {TABLE_W{1'b0}};
          table_cap_next[ingress*COUNT_W+:COUNT_W]   = planes_up;
        end
        picks_next[ingress*PICKS_W+:PICKS_W] = {PICKS_W{1'b0}};
      end
    end

    // Grants
    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      if (grant_valid_w[ingress]) begin
        picks_next[ingress*PICKS_W+:PICKS_W] = picks_reg[ingress*PICKS_W+:PICKS_W] + 1'b1;
      end
      for (egress = 0; egress < N_PORTS; egress = egress + 1) begin
        if (grant_valid_w[ingress] &&
            (grant_voq_w[ingress*VOQ_W+:PORT_W] == egress[PORT_W-1:0])) begin
          table_count_next[ingress*TABLE_W+egress*COUNT_W+:COUNT_W] =
              table_count_reg[ingress*TABLE_W+egress*COUNT_W+:COUNT_W] + 1'b1;
        end
      end
    end
  end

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
  // Per-egress credits, allowances and locks
  // --------------------------------------------------------------------------
  reg  [N_PORTS*N_PORTS*CLASSES-1:0] egress_pending;
  reg  [N_PORTS*N_PORTS-1:0]         egress_grant_hit;
  reg  [N_PORTS*CLASS_W-1:0]         grant_class;
  reg  [N_PORTS-1:0]                 grant_last;
  reg  [VOQS-1:0]                    head_last;
  wire [N_PORTS*N_PORTS*CLASSES-1:0] egress_voq_ok;

  always @* begin : egress_fanout
    integer ingress;
    integer egress;
    integer class_idx;

    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      grant_class[ingress*CLASS_W+:CLASS_W] = grant_voq_w[ingress*VOQ_W+PORT_W+:CLASS_W];
      head_last           = voq_head_last[ingress*VOQS+:VOQS];
      grant_last[ingress] = head_last[grant_voq_w[ingress*VOQ_W+:VOQ_W]];
      for (egress = 0; egress < N_PORTS; egress = egress + 1) begin
        egress_grant_hit[egress*N_PORTS+ingress] = grant_valid_w[ingress] &&
            (grant_voq_w[ingress*VOQ_W+:PORT_W] == egress[PORT_W-1:0]);
        for (class_idx = 0; class_idx < CLASSES; class_idx = class_idx + 1) begin
          egress_pending[(egress*N_PORTS+ingress)*CLASSES+class_idx] =
              voq_pending[ingress*VOQS+class_idx*CLASS_VOQ+egress];
        end
      end
    end
  end

  genvar e;
  generate
    for (e = 0; e < N_PORTS; e = e + 1) begin : g_egress
      atq_rsv_egress #(
          .N_PORTS(N_PORTS)
      ) u_egress (
          .clk          (clk),
          .rst          (rst),
          .slot_start   (slot_start),
          .credit_valid (credit_valid[e]),
          .credit_src   (credit_src[e*PORT_W+:PORT_W]),
          .credit_prot  (credit_prot[e]),
          .credit_count (credit_count[e*`ATQ_CREDIT_W+:`ATQ_CREDIT_W]),
          .cfg_quota    (cfg_quota[e*N_PORTS*QUOTA_W+:N_PORTS*QUOTA_W]),
          .cfg_in_weight(cfg_in_weight[e*N_PORTS*WEIGHT_W+:N_PORTS*WEIGHT_W]),
          .grant_hit    (egress_grant_hit[e*N_PORTS+:N_PORTS]),
          .grant_class  (grant_class),
          .grant_last   (grant_last),
          .voq_pending  (egress_pending[e*N_PORTS*CLASSES+:N_PORTS*CLASSES]),
          .voq_ok       (egress_voq_ok[e*N_PORTS*CLASSES+:N_PORTS*CLASSES]),
          .quota_full   (quota_full[e])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Eligibility
  // --------------------------------------------------------------------------
  reg [N_PORTS*VOQS-1:0] voq_eligible;
  reg [N_PORTS*VOQS-1:0] voq_candidate;

  always @* begin : eligibility
    integer ingress;
    integer egress;
    integer class_idx;

    voq_eligible  = {N_PORTS * VOQS{1'b0}};
    voq_candidate = {N_PORTS * VOQS{1'b0}};
    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      for (class_idx = 0; class_idx < CLASSES; class_idx = class_idx + 1) begin
        for (egress = 0; egress < N_PORTS; egress = egress + 1) begin
          voq_candidate[ingress*VOQS+class_idx*CLASS_VOQ+egress] =
              voq_pending[ingress*VOQS+class_idx*CLASS_VOQ+egress] &&
              egress_voq_ok[(egress*N_PORTS+ingress)*CLASSES+class_idx];
          voq_eligible[ingress*VOQS+class_idx*CLASS_VOQ+egress] =
              voq_candidate[ingress*VOQS+class_idx*CLASS_VOQ+egress] &&
              table_room[ingress*N_PORTS+egress];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Per-ingress pick and send schedule
  // --------------------------------------------------------------------------
  genvar i;
  generate
    for (i = 0; i < N_PORTS; i = i + 1) begin : g_ingress
      wire [1:0]         target_fill;
      wire               sched_behind;
      wire [PICKS_W-1:0] picks_made = picks_reg[i*PICKS_W+:PICKS_W];

      // An entry holding more cells than this slot's grants is left from a lap
      // that the data path has not sent yet.
      wire pick_en = cfg_sched_en && pick_phase &&
                     (picks_made < planes_up) &&
                     (target_fill <= picks_made) &&
                     !sched_behind;

      atq_rsv_pick #(
          .N_PORTS(N_PORTS)
      ) u_pick (
          .clk         (clk),
          .rst         (rst),
          .pick_en     (pick_en),
          .voq_pending (voq_candidate[i*VOQS+:VOQS]),
          .voq_eligible(voq_eligible[i*VOQS+:VOQS]),
          .cfg_depth   (cfg_depth),
          .cfg_class_wt(cfg_class_wt),
          .grant_valid (grant_valid_w[i]),
          .grant_voq   (grant_voq_w[i*VOQ_W+:VOQ_W])
      );

      atq_rsv_sched #(
          .N_PORTS(N_PORTS)
      ) u_sched (
          .clk        (clk),
          .rst        (rst),
          .slot_count (slot_count),
          .target_slot(target_slot[i*SLOT_W+:SLOT_W]),
          .target_fill(target_fill),
          .behind     (sched_behind),
          .write_valid(grant_valid_w[i]),
          .write_voq  (grant_voq_w[i*VOQ_W+:VOQ_W]),
          .sched_valid(sched_valid[i]),
          .sched_two  (sched_two[i]),
          .sched_voq_a(sched_voq_a[i*VOQ_W+:VOQ_W]),
          .sched_voq_b(sched_voq_b[i*VOQ_W+:VOQ_W]),
          .sched_pop  (sched_pop[i])
      );
    end
  endgenerate

  // Grants leave in the pick cycle itself, because the ingress must show
  // their effect two cycles later for the next pick.
  assign grant_valid = grant_valid_w;
  assign grant_voq   = grant_voq_w;

  // Ring arithmetic uses tau modulo N
  wire unused_cfg = &{1'b0, cfg_tau};

endmodule
