// ============================================================================
// atq_rsq_pick.v : release flow pick
// ============================================================================
`include "atq_defs.vh"

module atq_rsq_pick #(
    parameter N_PORTS = 16,
    parameter FLOWS   = N_PORTS * `ATQ_CLASSES,
    parameter FLOW_W  = $clog2(FLOWS)
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [`ATQ_PHASE_W-1:0] slot_phase,
    input  wire                    flush_active,
    input  wire [       FLOWS-1:0] flow_ready,
    input  wire [       FLOWS-1:0] flow_pend,
    input  wire [       FLOWS-1:0] flow_held,
    input  wire                    force_valid,
    input  wire [      FLOW_W-1:0] force_flow,
    input  wire                    hard_valid,
    input  wire [      FLOW_W-1:0] hard_flow,
    input  wire                    soft_valid,
    input  wire [      FLOW_W-1:0] soft_flow,
    output wire                    pick_valid,
    output wire [      FLOW_W-1:0] pick_flow,
    output wire [       FLOWS-1:0] pick_sel,
    output wire                    pick_forced
);

  // ==========================================================================
  // Candidates
  // ==========================================================================
  // A flow is a candidate when its expected cell is held or its gap timer
  // has expired. During a flush every flow that holds a cell is a candidate.
  // The pick is registered and the flow is stepped in the next cycle, which
  // keeps the arbiter off the release path.
  wire [ FLOWS-1:0] candidate;
  wire [ FLOWS-1:0] rr_grant;
  wire              rr_valid;
  reg  [FLOW_W-1:0] grant_flow;

  genvar cand_index;
  generate
    for (cand_index = 0; cand_index < FLOWS; cand_index = cand_index + 1) begin : g_candidate
      localparam [FLOW_W-1:0] FLOW_ID = cand_index;

      wire forced = force_valid && (force_flow == FLOW_ID);
      wire blocked_hard = hard_valid && (hard_flow == FLOW_ID);
      wire blocked_soft = soft_valid && (soft_flow == FLOW_ID);

      assign candidate[cand_index] = !forced && !blocked_hard && !blocked_soft
                                   && (flush_active ? flow_held[cand_index]
                                       : (flow_ready[cand_index] || flow_pend[cand_index]));
    end
  endgenerate

  // The flow of a forced release goes ahead of the others, stepped only at
  // phases 2 to 4, so that the cell it places is written in a cycle that no
  // arrival writes and the park store is freed within its stated time.
  wire force_phase = (slot_phase >= 3'd1) && (slot_phase <= 3'd3);
  wire force_take = force_valid && force_phase && !(hard_valid && (hard_flow == force_flow));
  wire [FLOWS-1:0] force_sel = {{(FLOWS - 1) {1'b0}}, 1'b1} << force_flow;

  atq_rr_arb #(
      .WIDTH(FLOWS)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (candidate),
      .advance    (!force_take),
      .grant      (rr_grant),
      .grant_valid(rr_valid)
  );

  wire    [FLOWS-1:0] grant = force_take ? force_sel : rr_grant;
  wire                grant_valid = force_take || rr_valid;

  integer             grant_index;

  always @* begin
    grant_flow = {FLOW_W{1'b0}};
    for (grant_index = 0; grant_index < FLOWS; grant_index = grant_index + 1) begin
      if (rr_grant[grant_index]) begin
        grant_flow = grant_flow | grant_index[FLOW_W-1:0];
      end
    end
    if (force_take) begin
      grant_flow = force_flow;
    end
  end

  // ==========================================================================
  // Pick register
  // ==========================================================================
  // The grant is also kept one-hot, so that the writes of the release step
  // to every flow need no decode behind the search.
  reg              pick_valid_reg;
  reg [FLOW_W-1:0] pick_flow_reg;
  reg [ FLOWS-1:0] pick_sel_reg;
  reg              pick_forced_reg;

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg  <= 1'b0;
      pick_flow_reg   <= {FLOW_W{1'b0}};
      pick_sel_reg    <= {FLOWS{1'b0}};
      pick_forced_reg <= 1'b0;
    end else begin
      pick_valid_reg  <= grant_valid;
      pick_flow_reg   <= grant_flow;
      pick_sel_reg    <= grant;
      pick_forced_reg <= force_take;
    end
  end

  assign pick_valid  = pick_valid_reg;
  assign pick_flow   = pick_flow_reg;
  assign pick_sel    = pick_sel_reg;
  assign pick_forced = pick_forced_reg;

endmodule
