// ============================================================================
// atq_flush.v : egress flush sequencing and in-flight counts
// ============================================================================
`include "atq_defs.vh"

module atq_flush #(
    parameter N_PORTS = 16
) (
    input wire clk,
    input wire rst,
    input wire slot_start,

    // Requests and sequence
    input  wire [N_PORTS-1:0] flush_req,
    output wire [N_PORTS-1:0] flush_active,
    output wire [N_PORTS-1:0] flush_restore,
    output wire [N_PORTS-1:0] flush_restore_early,
    output wire [N_PORTS-1:0] flush_done,

    // Cells entering and leaving the count, per ingress or outlet
    input wire [            N_PORTS-1:0] pick_valid,
    input wire [N_PORTS*`ATQ_PORT_W-1:0] pick_dest,
    input wire [            N_PORTS-1:0] void_valid,
    input wire [N_PORTS*`ATQ_PORT_W-1:0] void_dest,
    input wire [            N_PORTS-1:0] tw_credit_valid,
    input wire [N_PORTS*`ATQ_PORT_W-1:0] tw_credit_dest,
    input wire [`ATQ_PLANES*N_PORTS-1:0] chk_valid,

    // Completion conditions
    input wire [N_PORTS-1:0] replica_owed,
    input wire [N_PORTS-1:0] ing_flush_busy,
    input wire [N_PORTS-1:0] egr_flush_idle,
    input wire [N_PORTS-1:0] rsq_force_idle
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  // Every cell counted holds a credit of its egress, and the quotas of one
  // egress sum to at most ATQ_QUOTA_MAX, so two spare bits leave margin
  // for the checker to see a wrap.
  localparam integer PW = `ATQ_PORT_W;
  localparam integer COUNT_W = $clog2(`ATQ_QUOTA_MAX) + 2;
  localparam integer POP_W = $clog2(N_PORTS + 1);
  localparam integer GROUPS = (N_PORTS + 3) / 4;
  localparam integer PAD_W = GROUPS * 4;
  localparam integer SLOT_W = 2;
  localparam [SLOT_W-1:0] SLOTS_WHOLE = 2'd2;

  // --------------------------------------------------------------------------
  // Population count
  // --------------------------------------------------------------------------
  function [POP_W-1:0] ones;
    input [N_PORTS-1:0] bits;
    reg     [PAD_W-1:0] padded;
    reg     [      2:0] group_sum;
    integer             group;
    begin
      padded              = {PAD_W{1'b0}};
      padded[N_PORTS-1:0] = bits;
      ones                = {POP_W{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_sum = ({2'd0, padded[group*4]} + {2'd0, padded[group*4+1]}) +
                    ({2'd0, padded[group*4+2]} + {2'd0, padded[group*4+3]});
        ones = ones + {{(POP_W - 3) {1'b0}}, group_sum};
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg  [        N_PORTS-1:0] pick_valid_reg;
  reg  [     N_PORTS*PW-1:0] pick_dest_reg;
  reg  [N_PORTS*COUNT_W-1:0] count_reg;
  wire [N_PORTS*COUNT_W-1:0] count_next;
  reg  [  N_PORTS*POP_W-1:0] pick_pop_reg;
  wire [  N_PORTS*POP_W-1:0] pick_pop_next;
  reg  [  N_PORTS*POP_W-1:0] void_pop_reg;
  wire [  N_PORTS*POP_W-1:0] void_pop_next;
  reg  [  N_PORTS*POP_W-1:0] twin_pop_reg;
  wire [  N_PORTS*POP_W-1:0] twin_pop_next;
  reg  [      N_PORTS*2-1:0] outlet_pop_reg;
  wire [      N_PORTS*2-1:0] outlet_pop_next;
  reg  [        N_PORTS-1:0] active_reg;
  reg  [        N_PORTS-1:0] active_next;
  reg  [        N_PORTS-1:0] restore_reg;
  wire [        N_PORTS-1:0] restore_next;
  reg  [        N_PORTS-1:0] done_reg;
  reg  [ N_PORTS*SLOT_W-1:0] slots_reg;
  reg  [ N_PORTS*SLOT_W-1:0] slots_next;

  wire [        N_PORTS-1:0] event_now;
  wire [        N_PORTS-1:0] pipe_idle;
  wire                       ingress_idle = ~|ing_flush_busy;

  // --------------------------------------------------------------------------
  // Per-egress counts
  // --------------------------------------------------------------------------
  // Picks are registered first, because they leave the scheduler late in
  // its pick cycle. Stage 1 decodes and adds up the events of each egress,
  // stage 2 applies them to the count. A restore looks at every stage and at
  // the events of its own cycle, the picks included.
  genvar egress;
  genvar ingress;
  generate
    for (egress = 0; egress < N_PORTS; egress = egress + 1) begin : g_egress
      localparam [PW-1:0] EGRESS = egress;

      wire [N_PORTS-1:0] pick_now;
      wire [N_PORTS-1:0] pick_hit;
      wire [N_PORTS-1:0] void_hit;
      wire [N_PORTS-1:0] twin_hit;
      wire [        1:0] outlet_hit = {chk_valid[N_PORTS+egress], chk_valid[egress]};

      for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin : g_ingress
        assign pick_now[ingress] = pick_valid[ingress] && (pick_dest[ingress*PW+:PW] == EGRESS);
        assign pick_hit[ingress] = pick_valid_reg[ingress] &&
                                   (pick_dest_reg[ingress*PW+:PW] == EGRESS);
        assign void_hit[ingress] = void_valid[ingress] && (void_dest[ingress*PW+:PW] == EGRESS);
        assign twin_hit[ingress] = tw_credit_valid[ingress] &&
                                   (tw_credit_dest[ingress*PW+:PW] == EGRESS);
      end

      // Stage 1
      assign pick_pop_next[egress*POP_W+:POP_W] = ones(pick_hit);
      assign void_pop_next[egress*POP_W+:POP_W] = ones(void_hit);
      assign twin_pop_next[egress*POP_W+:POP_W] = ones(twin_hit);
      assign outlet_pop_next[egress*2+:2] = {1'b0, outlet_hit[0]} + {1'b0, outlet_hit[1]};

      assign event_now[egress] = |{pick_now, pick_hit, void_hit, twin_hit, outlet_hit};

      // Stage 2
      wire [COUNT_W-1:0] up = {{(COUNT_W - POP_W) {1'b0}}, pick_pop_reg[egress*POP_W+:POP_W]};
      wire [COUNT_W-1:0] down_void = {
        {(COUNT_W - POP_W) {1'b0}}, void_pop_reg[egress*POP_W+:POP_W]
      };
      wire [COUNT_W-1:0] down_twin = {
        {(COUNT_W - POP_W) {1'b0}}, twin_pop_reg[egress*POP_W+:POP_W]
      };
      wire [COUNT_W-1:0] down_outlet = {{(COUNT_W - 2) {1'b0}}, outlet_pop_reg[egress*2+:2]};

      assign count_next[egress*COUNT_W+:COUNT_W] =
          count_reg[egress*COUNT_W+:COUNT_W] + up - down_void - down_twin - down_outlet;

      assign pipe_idle[egress] = (pick_pop_reg[egress*POP_W+:POP_W] == {POP_W{1'b0}}) &&
                                 (void_pop_reg[egress*POP_W+:POP_W] == {POP_W{1'b0}}) &&
                                 (twin_pop_reg[egress*POP_W+:POP_W] == {POP_W{1'b0}}) &&
                                 (outlet_pop_reg[egress*2+:2] == 2'd0);

      // Restore condition
      assign restore_next[egress] = active_reg[egress] && !restore_reg[egress] &&
                                    (slots_reg[egress*SLOT_W+:SLOT_W] == SLOTS_WHOLE) &&
                                    (count_reg[egress*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}}) &&
                                    pipe_idle[egress] && !event_now[egress] &&
                                    !replica_owed[egress] && ingress_idle &&
                                    egr_flush_idle[egress] && rsq_force_idle[egress];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Flush sequence
  // --------------------------------------------------------------------------
  // A request for an egress already flushing is ignored. Slot starts are
  // counted from the cycle in which flush_active rises, so the second one
  // closes a whole slot.
  integer e;

  always @* begin
    active_next = active_reg;
    slots_next  = slots_reg;
    for (e = 0; e < N_PORTS; e = e + 1) begin
      if (!active_reg[e]) begin
        active_next[e]               = flush_req[e];
        slots_next[e*SLOT_W+:SLOT_W] = {SLOT_W{1'b0}};
      end else begin
        active_next[e] = !restore_reg[e];
        if (slot_start && (slots_reg[e*SLOT_W+:SLOT_W] != SLOTS_WHOLE)) begin
          slots_next[e*SLOT_W+:SLOT_W] = slots_reg[e*SLOT_W+:SLOT_W] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg <= {N_PORTS{1'b0}};
      count_reg      <= {(N_PORTS * COUNT_W) {1'b0}};
      pick_pop_reg   <= {(N_PORTS * POP_W) {1'b0}};
      void_pop_reg   <= {(N_PORTS * POP_W) {1'b0}};
      twin_pop_reg   <= {(N_PORTS * POP_W) {1'b0}};
      outlet_pop_reg <= {(N_PORTS * 2) {1'b0}};
      active_reg     <= {N_PORTS{1'b0}};
      restore_reg    <= {N_PORTS{1'b0}};
      done_reg       <= {N_PORTS{1'b0}};
      slots_reg      <= {(N_PORTS * SLOT_W) {1'b0}};
    end else begin
      pick_valid_reg <= pick_valid;
      count_reg      <= count_next;
      pick_pop_reg   <= pick_pop_next;
      void_pop_reg   <= void_pop_next;
      twin_pop_reg   <= twin_pop_next;
      outlet_pop_reg <= outlet_pop_next;
      active_reg     <= active_next;
      restore_reg    <= restore_next;
      done_reg       <= restore_reg;
      slots_reg      <= slots_next;
    end
  end

  always @(posedge clk) begin
    pick_dest_reg <= pick_dest;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign flush_active        = active_reg;
  assign flush_restore       = restore_reg;
  assign flush_restore_early = restore_next;
  assign flush_done          = done_reg;

endmodule
