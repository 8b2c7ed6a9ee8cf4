// ============================================================================
// atq_rsv_egress.v : credits, allowances and locks of one egress
// ============================================================================
`include "atq_defs.vh"

module atq_rsv_egress #(
    parameter N_PORTS = 16
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               slot_start,
    input  wire                               credit_valid,
    input  wire [`ATQ_PORT_W-1:0]             credit_src,
    input  wire                               credit_prot,
    input  wire [`ATQ_CREDIT_W-1:0]           credit_count,
    input  wire [N_PORTS*2*`ATQ_CREDIT_W-1:0] cfg_quota,
    input  wire [N_PORTS*4-1:0]               cfg_in_weight,
    input  wire [N_PORTS-1:0]                 grant_hit,
    input  wire [N_PORTS*`ATQ_CLASS_W-1:0]    grant_class,
    input  wire [N_PORTS-1:0]                 grant_last,
    input  wire [N_PORTS*`ATQ_CLASSES-1:0]    voq_pending,
    output reg  [N_PORTS*`ATQ_CLASSES-1:0]    voq_ok,
    output reg                                quota_full
);

  localparam QUOTA_W   = `ATQ_CREDIT_W;
  localparam CREDIT_W  = `ATQ_CREDIT_W + 1;
  localparam GROUPS    = 2;
  localparam WEIGHT_W  = 4;
  localparam ALLOW_W   = WEIGHT_W + 3;
  localparam CLASSES   = `ATQ_CLASSES;
  localparam CLASS_W   = `ATQ_CLASS_W;
  localparam COUNTERS  = N_PORTS * GROUPS;

  // Counter group 0 is protected (class 0), group 1 is other
  localparam GROUP_PROT  = 0;
  localparam GROUP_OTHER = 1;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg [COUNTERS*CREDIT_W-1:0] credit_reg;
  reg [COUNTERS*CREDIT_W-1:0] credit_next;
  reg [COUNTERS*QUOTA_W-1:0]  applied_reg;
  reg [COUNTERS*QUOTA_W-1:0]  applied_next;
  reg [N_PORTS*ALLOW_W-1:0]   allowance_reg;
  reg [N_PORTS*ALLOW_W-1:0]   allowance_next;
  reg [N_PORTS-1:0]           lock_active_reg;
  reg [N_PORTS-1:0]           lock_active_next;
  reg [N_PORTS*CLASS_W-1:0]   lock_class_reg;
  reg [N_PORTS*CLASS_W-1:0]   lock_class_next;

  // --------------------------------------------------------------------------
  // Reload values
  // --------------------------------------------------------------------------
  reg [COUNTERS*CREDIT_W-1:0] credit_reset;
  reg [N_PORTS*ALLOW_W-1:0]   allowance_full;
  reg [WEIGHT_W-1:0]          weight;

  always @* begin : reload_values
    integer ingress;
    integer counter;

    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      credit_reset[counter*CREDIT_W+:CREDIT_W] = {1'b0, cfg_quota[counter*QUOTA_W+:QUOTA_W]};
    end
    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      weight = cfg_in_weight[ingress*WEIGHT_W+:WEIGHT_W];
      allowance_full[ingress*ALLOW_W+:ALLOW_W] = {weight, 3'b000};
    end
  end

  // --------------------------------------------------------------------------
  // Eligibility terms and demand
  // --------------------------------------------------------------------------
  reg [COUNTERS-1:0]         credit_ok;
  reg [COUNTERS-1:0]         credit_neg;
  reg [N_PORTS-1:0]          allowance_ok;
  reg [N_PORTS*CLASSES-1:0]  lock_free;
  reg [N_PORTS-1:0]          demand;
  reg                        group_of_class;
  reg [CREDIT_W-1:0]         credit_now;

  always @* begin : eligibility_terms
    integer ingress;
    integer class_idx;
    integer counter;

    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      credit_now          = credit_reg[counter*CREDIT_W+:CREDIT_W];
      credit_neg[counter] = credit_now[CREDIT_W-1];
      credit_ok[counter]  = !credit_now[CREDIT_W-1] && (credit_now != {CREDIT_W{1'b0}});
    end

    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      allowance_ok[ingress] = allowance_reg[ingress*ALLOW_W+:ALLOW_W] != {ALLOW_W{1'b0}};
      demand[ingress]       = 1'b0;
      for (class_idx = 0; class_idx < CLASSES; class_idx = class_idx + 1) begin
        group_of_class = (class_idx != 0);
        lock_free[ingress*CLASSES+class_idx] = (class_idx == 0) ||
            !lock_active_reg[ingress] ||
            (lock_class_reg[ingress*CLASS_W+:CLASS_W] == class_idx[CLASS_W-1:0]);
        voq_ok[ingress*CLASSES+class_idx] = credit_ok[ingress*GROUPS+group_of_class] &&
            lock_free[ingress*CLASSES+class_idx] && allowance_ok[ingress];
        demand[ingress] = demand[ingress] ||
            (voq_pending[ingress*CLASSES+class_idx] &&
             credit_ok[ingress*GROUPS+group_of_class] &&
             lock_free[ingress*CLASSES+class_idx]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credit counters and quota changes
  // --------------------------------------------------------------------------
  reg                 any_negative;
  reg [QUOTA_W-1:0]   quota_new;
  reg [QUOTA_W-1:0]   quota_old;
  reg                 quota_lower;
  reg                 quota_raise;
  reg [CREDIT_W-1:0]  quota_delta;
  reg                 credit_return;
  reg                 credit_take;
  reg [CREDIT_W-1:0]  return_amount;
  reg [COUNTERS-1:0]  quota_apply;
  reg                 grant_group;

  always @* begin : credit_update
    integer ingress;
    integer group;
    integer counter;

    any_negative = |credit_neg;
    credit_next  = credit_reg;
    applied_next = applied_reg;
    quota_full   = 1'b1;

    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      grant_group = grant_class[ingress*CLASS_W+:CLASS_W] != `ATQ_PROT_CLASS;
      for (group = 0; group < GROUPS; group = group + 1) begin
        counter   = ingress * GROUPS + group;
        quota_new = cfg_quota[counter*QUOTA_W+:QUOTA_W];
        quota_old = applied_reg[counter*QUOTA_W+:QUOTA_W];

        // Increases wait until no counter of this egress is negative
        quota_lower          = quota_new < quota_old;
        quota_raise          = (quota_new > quota_old) && !any_negative;
        quota_apply[counter] = quota_lower || quota_raise;
        quota_delta          = quota_apply[counter] ? {1'b0, quota_new} - {1'b0, quota_old} :
                                                      {CREDIT_W{1'b0}};

        credit_return = credit_valid &&
                        (credit_src == ingress[`ATQ_PORT_W-1:0]) &&
                        (credit_prot == (group == GROUP_PROT));
        return_amount = credit_return ? {1'b0, credit_count} : {CREDIT_W{1'b0}};
        credit_take   = grant_hit[ingress] && (grant_group == (group == GROUP_OTHER));

        credit_next[counter*CREDIT_W+:CREDIT_W] = credit_reg[counter*CREDIT_W+:CREDIT_W] +
            return_amount + quota_delta - {{(CREDIT_W - 1) {1'b0}}, credit_take};
        if (quota_apply[counter]) begin
          applied_next[counter*QUOTA_W+:QUOTA_W] = quota_new;
        end

        if (credit_reg[counter*CREDIT_W+:CREDIT_W] != {1'b0, quota_old}) begin
          quota_full = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Allowances and in-progress locks
  // --------------------------------------------------------------------------
  wire allowance_reload = slot_start && !(|(demand & allowance_ok));

  always @* begin : allowance_update
    integer ingress;

    allowance_next   = allowance_reg;
    lock_active_next = lock_active_reg;
    lock_class_next  = lock_class_reg;

    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      if (grant_hit[ingress]) begin
        allowance_next[ingress*ALLOW_W+:ALLOW_W] = allowance_reg[ingress*ALLOW_W+:ALLOW_W] - 1'b1;
        if (grant_class[ingress*CLASS_W+:CLASS_W] != `ATQ_PROT_CLASS) begin
          lock_active_next[ingress] = !grant_last[ingress];
          lock_class_next[ingress*CLASS_W+:CLASS_W] = grant_class[ingress*CLASS_W+:CLASS_W];
        end
      end
    end

    if (allowance_reload) begin
      allowance_next = allowance_full;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      credit_reg      <= credit_reset;
      applied_reg     <= cfg_quota;
      allowance_reg   <= allowance_full;
      lock_active_reg <= {N_PORTS{1'b0}};
      lock_class_reg  <= {N_PORTS * CLASS_W{1'b0}};
    end else begin
      credit_reg      <= credit_next;
      applied_reg     <= applied_next;
      allowance_reg   <= allowance_next;
      lock_active_reg <= lock_active_next;
      lock_class_reg  <= lock_class_next;
    end
  end

endmodule
