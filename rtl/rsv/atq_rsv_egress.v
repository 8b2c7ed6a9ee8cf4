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
    input  wire                               pair_mode,
    input  wire                               flush_active,
    input  wire                               flush_restore_early,
    input  wire                               credit_valid,
    input  wire [            `ATQ_PORT_W-1:0] credit_src,
    input  wire                               credit_prot,
    input  wire [          `ATQ_CREDIT_W-1:0] credit_count,
    input  wire [                N_PORTS-1:0] twin_hit,
    input  wire [N_PORTS*2*`ATQ_CREDIT_W-1:0] cfg_quota,
    input  wire [              N_PORTS*4-1:0] cfg_in_weight,
    input  wire [                N_PORTS-1:0] take_hit,
    input  wire [   N_PORTS*`ATQ_CLASS_W-1:0] take_class,
    input  wire [                N_PORTS-1:0] take_last,
    input  wire [                N_PORTS-1:0] take_pair,
    input  wire [   N_PORTS*`ATQ_CLASSES-1:0] voq_pending,
    output reg  [   N_PORTS*`ATQ_CLASSES-1:0] voq_ok,
    output wire                               quota_full
);

  localparam QUOTA_W = `ATQ_CREDIT_W;
  localparam CREDIT_W = `ATQ_CREDIT_W + 1;
  localparam GROUPS = 2;
  localparam WEIGHT_W = 4;
  localparam ALLOW_W = WEIGHT_W + 3;
  localparam CLASSES = `ATQ_CLASSES;
  localparam CLASS_W = `ATQ_CLASS_W;
  localparam COUNTERS = N_PORTS * GROUPS;

  // Counter group 0 is protected (class 0), group 1 is other
  localparam GROUP_PROT = 0;
  localparam GROUP_OTHER = 1;

  localparam [CLASS_W-1:0] CLASS_ONE = 2'd1;
  localparam [CLASS_W-1:0] CLASS_TWO = 2'd2;
  localparam [CLASS_W-1:0] CLASS_THREE = 2'd3;

  localparam [CREDIT_W-1:0] TAKE_SINGLE = 1;
  localparam [1:0] TAKE_NONE = 2'd0;
  localparam [1:0] TAKE_ONE = 2'd1;
  localparam [1:0] TAKE_TWO = 2'd2;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg  [COUNTERS*CREDIT_W-1:0] used_reg;
  wire [COUNTERS*CREDIT_W-1:0] used_next;
  wire [COUNTERS*CREDIT_W-1:0] credit_live;
  reg  [ COUNTERS*QUOTA_W-1:0] applied_reg;
  wire [ COUNTERS*QUOTA_W-1:0] applied_next;
  reg  [  N_PORTS*ALLOW_W-1:0] allowance_reg;
  reg  [  N_PORTS*ALLOW_W-1:0] allowance_next;
  reg  [          N_PORTS-1:0] lock_active_reg;
  reg  [          N_PORTS-1:0] lock_active_next;
  reg  [  N_PORTS*CLASS_W-1:0] lock_class_reg;
  reg  [  N_PORTS*CLASS_W-1:0] lock_class_next;
  reg  [  N_PORTS*CLASS_W-1:0] turn_class_reg;
  reg  [  N_PORTS*CLASS_W-1:0] turn_class_next;

  // --------------------------------------------------------------------------
  // Flush inputs
  // --------------------------------------------------------------------------
  // Both flush terms come from registers, because the flush gates every
  // return ahead of the raise test. The restore input is the restore of the
  // next cycle, so the registered restore keeps the cycle of the port, and
  // the flush ends exactly one cycle after it. A flush is seen one cycle late
  // at its start, when atq_ing already hides every VOQ of the egress and the
  // counters it gates are set again by the restore.
  reg                          flush_active_reg;
  reg                          flush_restore_reg;
  reg                          restore_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      flush_active_reg  <= 1'b0;
      flush_restore_reg <= 1'b0;
      restore_last_reg  <= 1'b0;
    end else begin
      flush_active_reg  <= flush_active;
      flush_restore_reg <= flush_restore_early;
      restore_last_reg  <= flush_restore_reg;
    end
  end

  wire                       flush_on = flush_active_reg && !restore_last_reg;

  // --------------------------------------------------------------------------
  // Reload values
  // --------------------------------------------------------------------------
  reg  [N_PORTS*ALLOW_W-1:0] allowance_full;
  reg  [       WEIGHT_W-1:0] weight;

  always @* begin : reload_values
    integer ingress;

    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      weight                                   = cfg_in_weight[ingress*WEIGHT_W+:WEIGHT_W];
      allowance_full[ingress*ALLOW_W+:ALLOW_W] = {weight, 3'b000};
    end
  end

  // --------------------------------------------------------------------------
  // Eligibility terms and demand
  // --------------------------------------------------------------------------
  wire [       COUNTERS-1:0] credit_ok;
  reg  [        N_PORTS-1:0] allowance_ok;
  reg  [N_PORTS*CLASSES-1:0] lock_free;
  reg  [N_PORTS*CLASSES-1:0] turn_first;
  reg  [        N_PORTS-1:0] demand;
  reg                        group_of_class;
  reg  [        CLASSES-1:1] pending;

  // A new packet of classes 1 to 3 starts only in the first class with a cell
  // from the turn pointer on. Without the turn, an egress short of credit
  // would receive mostly the class of highest WRR weight, and the egress DRR
  // would find the other classes of the ingress empty.
  always @* begin : turn_order
    integer ingress;

    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      pending                              = voq_pending[ingress*CLASSES+1+:CLASSES-1];
      turn_first[ingress*CLASSES+:CLASSES] = {CLASSES{1'b0}};
      case (turn_class_reg[ingress*CLASS_W+:CLASS_W])
        CLASS_TWO: begin
          turn_first[ingress*CLASSES+2] = pending[2];
          turn_first[ingress*CLASSES+3] = pending[3] && !pending[2];
          turn_first[ingress*CLASSES+1] = pending[1] && !pending[2] && !pending[3];
        end
        CLASS_THREE: begin
          turn_first[ingress*CLASSES+3] = pending[3];
          turn_first[ingress*CLASSES+1] = pending[1] && !pending[3];
          turn_first[ingress*CLASSES+2] = pending[2] && !pending[3] && !pending[1];
        end
        default: begin
          turn_first[ingress*CLASSES+1] = pending[1];
          turn_first[ingress*CLASSES+2] = pending[2] && !pending[1];
          turn_first[ingress*CLASSES+3] = pending[3] && !pending[1] && !pending[2];
        end
      endcase
    end
  end

  always @* begin : eligibility_terms
    integer ingress;
    integer class_idx;

    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      allowance_ok[ingress] = allowance_reg[ingress*ALLOW_W+:ALLOW_W] != {ALLOW_W{1'b0}};
      demand[ingress]       = 1'b0;
      for (class_idx = 0; class_idx < CLASSES; class_idx = class_idx + 1) begin
        group_of_class = (class_idx != 0);
        lock_free[ingress*CLASSES+class_idx] = (class_idx == 0) ||
            (lock_active_reg[ingress] ?
             (lock_class_reg[ingress*CLASS_W+:CLASS_W] == class_idx[CLASS_W-1:0]) :
             turn_first[ingress*CLASSES+class_idx]);
        voq_ok[ingress*CLASSES+class_idx] = credit_ok[ingress*GROUPS+group_of_class] &&
            lock_free[ingress*CLASSES+class_idx] && allowance_ok[ingress] && !flush_on;
        demand[ingress] = demand[ingress] ||
            (voq_pending[ingress*CLASSES+class_idx] && !flush_active && !flush_on &&
             credit_ok[ingress*GROUPS+group_of_class] &&
             lock_free[ingress*CLASSES+class_idx]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credit counters and quota changes
  // --------------------------------------------------------------------------
  // Each counter is kept as the credits in use, so that a quota write moves
  // only the applied quota and never passes through the counter adder. The
  // live counter is the applied quota less the credits in use.
  wire [         COUNTERS-1:0] base_negative;
  wire [         COUNTERS-1:0] full_next;
  wire [         COUNTERS-1:0] return_hit;
  wire [COUNTERS*CREDIT_W-1:0] used_base;
  wire [       COUNTERS*2-1:0] take_amount;

  // --------------------------------------------------------------------------
  // Shared return
  // --------------------------------------------------------------------------
  // The egress returns to one counter per cycle, so one subtract serves the
  // block. The counter is selected by a binary index from the source and the
  // class group, because a one-hot select of 32 counters put a decode of
  // about forty loads at the head of the raise test.
  localparam INDEX_W = $clog2(COUNTERS);
  localparam MARGIN_W = CREDIT_W + 2;

  wire [CREDIT_W-1:0] plus_of[0:COUNTERS-1];
  wire [QUOTA_W-1:0] new_of[0:COUNTERS-1];
  wire [QUOTA_W-1:0] old_of[0:COUNTERS-1];
  wire [COUNTERS-1:0] twin_of;

  wire [INDEX_W-1:0] return_index = {credit_src[INDEX_W-2:0], !credit_prot};
  wire [CREDIT_W-1:0] return_plus = plus_of[return_index];
  wire [QUOTA_W-1:0] return_new = new_of[return_index];
  wire [QUOTA_W-1:0] return_old = old_of[return_index];
  wire return_twin = twin_of[return_index];
  wire returned = |return_hit;

  wire [ CREDIT_W-1:0] return_after = return_plus - {{(CREDIT_W - 1) {1'b0}}, return_twin} -
      {1'b0, credit_count};

  // The counter that takes the return is tested after it, against the new
  // and the applied quota each, which together give the test against the
  // lower of the two without waiting for the quota compare. Each test is the
  // sign of one sum, quota plus return less the credits in use.
  wire [MARGIN_W-1:0] new_margin = {3'b000, return_new} + {3'b000, credit_count} +
      {{(MARGIN_W - 1) {1'b0}}, return_twin} - {2'b00, return_plus};
  wire [MARGIN_W-1:0] old_margin = {3'b000, return_old} + {3'b000, credit_count} +
      {{(MARGIN_W - 1) {1'b0}}, return_twin} - {2'b00, return_plus};
  wire return_negative = new_margin[MARGIN_W-1] || old_margin[MARGIN_W-1];

  // Grants, returns and decreases come first. An increase is applied only when
  // no counter of this egress is negative after them, so that a quota moved
  // between two ingresses adds no space before the lowered one has drained.
  wire raise_allowed = !(|(base_negative & ~return_hit)) && !(returned && return_negative);

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      localparam INGRESS = counter / GROUPS;
      localparam GROUP = counter % GROUPS;
      localparam [`ATQ_PORT_W-1:0] SOURCE = INGRESS[`ATQ_PORT_W-1:0];

      wire [CREDIT_W-1:0] used_now = used_reg[counter*CREDIT_W+:CREDIT_W];
      wire [ QUOTA_W-1:0] quota_new = cfg_quota[counter*QUOTA_W+:QUOTA_W];
      wire [ QUOTA_W-1:0] quota_old = applied_reg[counter*QUOTA_W+:QUOTA_W];
      wire                quota_lower = quota_new < quota_old;

      // Returns for an egress under flush are dropped
      assign return_hit[counter] = credit_valid && !flush_on &&
          (credit_src == SOURCE) && (credit_prot == (GROUP == GROUP_PROT));
      wire twin = twin_hit[INGRESS] && !flush_on && (GROUP == GROUP_PROT);
      wire take     = take_hit[INGRESS] &&
          ((take_class[INGRESS*CLASS_W+:CLASS_W] != `ATQ_PROT_CLASS) == (GROUP == GROUP_OTHER));

      assign twin_of[counter] = twin;
      assign new_of[counter] = quota_new;
      assign old_of[counter] = quota_old;
      assign take_amount[counter*2+:2] =
          !take ? TAKE_NONE : ((GROUP == GROUP_PROT) && take_pair[INGRESS]) ? TAKE_TWO : TAKE_ONE;

      // Credits in use after the grants and the twin return
      wire [CREDIT_W-1:0] used_plus = used_now + {{(CREDIT_W - 2) {1'b0}}, take_amount[counter*2+:2]};
      assign used_base[counter*CREDIT_W+:CREDIT_W]   = used_plus - {{(CREDIT_W - 1) {1'b0}}, twin};
      assign plus_of[counter]                        = used_plus;

      // Live counter
      assign credit_live[counter*CREDIT_W+:CREDIT_W] = {1'b0, quota_old} - used_now;

      wire [CREDIT_W-1:0] credit_now = credit_live[counter*CREDIT_W+:CREDIT_W];
      wire                live_negative = credit_now[CREDIT_W-1];
      wire                live_zero = credit_now == {CREDIT_W{1'b0}};
      wire                live_one = credit_now == TAKE_SINGLE;
      wire                live_minus_one = credit_now == {CREDIT_W{1'b1}};

      // A pair grant takes two protected credits, so its VOQ needs two
      assign credit_ok[counter] = !live_negative && !live_zero &&
          !((GROUP == GROUP_PROT) && pair_mode && live_one);

      // Raise test. Against the applied quota the live counter of the cycle
      // start decides, less the take of at most two and plus the twin return
      // of one. Only a decrease written in this cycle needs a compare.
      reg applied_negative;

      always @* begin
        case ({
          take_amount[counter*2+:2], twin
        })
          3'b000:  applied_negative = live_negative;
          3'b001:  applied_negative = live_negative && !live_minus_one;
          3'b011:  applied_negative = live_negative;
          3'b010:  applied_negative = live_negative || live_zero;
          3'b101:  applied_negative = live_negative || live_zero;
          default: applied_negative = live_negative || live_zero || live_one;
        endcase
      end

      wire lowered_negative = quota_lower && ({1'b0, quota_new} < used_base[counter*CREDIT_W+:CREDIT_W]);

      assign base_negative[counter] = applied_negative || lowered_negative;
      assign full_next[counter]     = used_next[counter*CREDIT_W+:CREDIT_W] == {CREDIT_W{1'b0}};

      // The restore also applies an increase that was still held
      wire quota_applies = flush_restore_reg || raise_allowed || quota_lower;

      assign used_next[counter*CREDIT_W+:CREDIT_W] =
          flush_restore_reg ? {CREDIT_W{1'b0}} :
          return_hit[counter] ? return_after : used_base[counter*CREDIT_W+:CREDIT_W];
      assign applied_next[counter*QUOTA_W+:QUOTA_W] = quota_applies ? quota_new : quota_old;
    end
  endgenerate

  // The full flag leaves from a register, set from the next counts
  reg quota_full_reg;

  always @(posedge clk) begin
    if (rst) begin
      quota_full_reg <= 1'b1;
    end else begin
      quota_full_reg <= &full_next;
    end
  end

  assign quota_full = quota_full_reg;

  // --------------------------------------------------------------------------
  // Allowances and in-progress locks
  // --------------------------------------------------------------------------
  wire allowance_reload = slot_start && !(|(demand & allowance_ok));

  always @* begin : allowance_update
    integer ingress;

    allowance_next   = allowance_reg;
    lock_active_next = lock_active_reg;
    lock_class_next  = lock_class_reg;
    turn_class_next  = turn_class_reg;

    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin
      if (take_hit[ingress]) begin
        allowance_next[ingress*ALLOW_W+:ALLOW_W] = allowance_reg[ingress*ALLOW_W+:ALLOW_W] - 1'b1;
        if (take_class[ingress*CLASS_W+:CLASS_W] != `ATQ_PROT_CLASS) begin
          lock_active_next[ingress] = !take_last[ingress];
          lock_class_next[ingress*CLASS_W+:CLASS_W] = take_class[ingress*CLASS_W+:CLASS_W];
          turn_class_next[ingress*CLASS_W+:CLASS_W] =
              (take_class[ingress*CLASS_W+:CLASS_W] == CLASS_THREE) ? CLASS_ONE :
              take_class[ingress*CLASS_W+:CLASS_W] + 1'b1;
        end
      end
    end

    if (allowance_reload) begin
      allowance_next = allowance_full;
    end

    // A packet cut short by the flush never has its last cell granted
    if (flush_restore_reg) begin
      lock_active_next = {N_PORTS{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      used_reg        <= {COUNTERS * CREDIT_W{1'b0}};
      applied_reg     <= cfg_quota;
      allowance_reg   <= allowance_full;
      lock_active_reg <= {N_PORTS{1'b0}};
      lock_class_reg  <= {N_PORTS * CLASS_W{1'b0}};
      turn_class_reg  <= {N_PORTS{CLASS_ONE}};
    end else begin
      used_reg        <= used_next;
      applied_reg     <= applied_next;
      allowance_reg   <= allowance_next;
      lock_active_reg <= lock_active_next;
      lock_class_reg  <= lock_class_next;
      turn_class_reg  <= turn_class_next;
    end
  end

endmodule
