// ============================================================================
// atq_rsq_pick.v : release flow pick
// ============================================================================
`include "atq_defs.vh"

module atq_rsq_pick #(
    parameter N_PORTS = 16,
    parameter FLOWS   = N_PORTS * `ATQ_CLASSES,
    parameter FLOW_W  = $clog2(FLOWS)
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              flush_active,
    input  wire [ FLOWS-1:0] flow_ready,
    input  wire [ FLOWS-1:0] flow_pend,
    input  wire [ FLOWS-1:0] flow_held,
    input  wire              force_valid,
    input  wire [FLOW_W-1:0] force_flow,
    input  wire              hard_valid,
    input  wire [FLOW_W-1:0] hard_flow,
    input  wire              soft_valid,
    input  wire [FLOW_W-1:0] soft_flow,
    output wire              pick_valid,
    output wire [FLOW_W-1:0] pick_flow,
    output wire [ FLOWS-1:0] pick_sel,
    output wire              pick_spared
);

  // ==========================================================================
  // Candidates
  // ==========================================================================
  // A flow is a candidate when its expected cell is held, its gap timer has
  // expired, or it owns the forced gap. During a flush every flow that holds
  // a cell is a candidate, and so is the owner of the forced gap, whose
  // parked cells are placed before they are discarded. The pick is registered and the flow is stepped in
  // the next cycle, which keeps the arbiter off the release path. A soft
  // block spares the owner of the forced gap, so that a forced release is
  // not held up by the next cell of its flow.
  wire [ FLOWS-1:0] candidate;
  wire [ FLOWS-1:0] grant;
  wire              grant_valid;
  reg  [FLOW_W-1:0] grant_flow;

  genvar cand_index;
  generate
    for (cand_index = 0; cand_index < FLOWS; cand_index = cand_index + 1) begin : g_candidate
      localparam [FLOW_W-1:0] FLOW_ID = cand_index;

      wire forced = force_valid && (force_flow == FLOW_ID);
      wire blocked_hard = hard_valid && (hard_flow == FLOW_ID);
      wire blocked_soft = soft_valid && (soft_flow == FLOW_ID) && !forced;

      assign candidate[cand_index] = !blocked_hard && !blocked_soft
                                   && (flush_active ? (flow_held[cand_index] || forced)
                                       : (flow_ready[cand_index] || flow_pend[cand_index]
                                          || forced));
    end
  endgenerate

  atq_rr_arb #(
      .WIDTH(FLOWS)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (candidate),
      .advance    (1'b1),
      .grant      (grant),
      .grant_valid(grant_valid)
  );

  integer grant_index;

  always @* begin
    grant_flow = {FLOW_W{1'b0}};
    for (grant_index = 0; grant_index < FLOWS; grant_index = grant_index + 1) begin
      if (grant[grant_index]) begin
        grant_flow = grant_flow | grant_index[FLOW_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Pick register
  // ==========================================================================
  // The grant is also kept one-hot, so that the writes of the release step
  // to every flow need no decode behind the search.
  reg pick_valid_reg;
  reg [FLOW_W-1:0] pick_flow_reg;
  reg [FLOWS-1:0] pick_sel_reg;
  reg pick_spared_reg;

  // The granted flow was let through the soft block as the owner of the
  // forced gap
  wire grant_spared = soft_valid && (grant_flow == soft_flow) && force_valid
                   && (force_flow == soft_flow);

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg  <= 1'b0;
      pick_flow_reg   <= {FLOW_W{1'b0}};
      pick_sel_reg    <= {FLOWS{1'b0}};
      pick_spared_reg <= 1'b0;
    end else begin
      pick_valid_reg  <= grant_valid;
      pick_flow_reg   <= grant_flow;
      pick_sel_reg    <= grant;
      pick_spared_reg <= grant_valid && grant_spared;
    end
  end

  assign pick_valid  = pick_valid_reg;
  assign pick_flow   = pick_flow_reg;
  assign pick_sel    = pick_sel_reg;
  assign pick_spared = pick_spared_reg;

endmodule
