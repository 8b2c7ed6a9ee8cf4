// ============================================================================
// atq_twin_lookup.v : role, distance and lag mark of one element
// ============================================================================
`include "atq_defs.vh"

module atq_twin_lookup #(
    parameter STAGES = 4,
    parameter STAGE  = 0,
    parameter SPAN   = 2
) (
    input wire                    clk,
    input wire                    rst,
    input wire [`ATQ_PHASE_W-1:0] slot_phase,
    input wire [  `ATQ_LAG_W-1:0] cfg_lag,

    input wire [                                                3:0] offer_paired,
    input wire [                                 4*`ATQ_TW_ID_W-1:0] offer_id,
    input wire [SPAN*`ATQ_TWIN_RECORDS*(`ATQ_ROLE_W+`ATQ_POS_W)-1:0] views,

    output wire [4*`ATQ_ROLE_W-1:0] offer_role,
    output wire [ 4*`ATQ_LAG_W-1:0] offer_dist,
    output wire [              3:0] offer_lag
);

  // Kept as a Verilator module of its own
  /* verilator no_inline_module */

  localparam ROLE_W = `ATQ_ROLE_W;
  localparam POS_W = `ATQ_POS_W;
  localparam LAG_W = `ATQ_LAG_W;
  localparam ID_W = `ATQ_TW_ID_W;
  localparam VIEW_W = ROLE_W + POS_W;
  localparam RECORDS = `ATQ_TWIN_RECORDS;
  localparam SPAN_W = (SPAN > 1) ? $clog2(SPAN) : 1;

  localparam [31:0] STAGE_VALUE = STAGE;
  localparam [31:0] LAST_VALUE = STAGES;
  localparam [31:0] REMAINING = STAGES - STAGE;
  localparam signed [POS_W:0] OWN_STAGE = STAGE_VALUE[POS_W:0];
  localparam signed [POS_W:0] LAST_POS = LAST_VALUE[POS_W:0];
  localparam [LAG_W-1:0] TO_OUTLET = REMAINING[LAG_W-1:0];

  // Each reachable ingress is narrowed to the offer's record at phase 1, the
  // ingress is chosen at phase 2, and the result is formed at phase 3.
  // The source bits above the block offset are implied by the wiring
  wire unused_id = &{1'b0, offer_id};

  genvar offer;
  genvar ingress;
  generate
    for (offer = 0; offer < 4; offer = offer + 1) begin : g_offer
      wire [`ATQ_PAIR_W-1:0] pair = offer_id[offer*ID_W+:`ATQ_PAIR_W];
      wire [     SPAN_W-1:0] offset = offer_id[offer*ID_W+`ATQ_PAIR_W+:SPAN_W];
      wire [SPAN*VIEW_W-1:0] record_view;

      for (ingress = 0; ingress < SPAN; ingress = ingress + 1) begin : g_ingress
        wire [RECORDS*VIEW_W-1:0] ingress_views = views[ingress*RECORDS*VIEW_W+:RECORDS*VIEW_W];
        assign record_view[ingress*VIEW_W+:VIEW_W] = ingress_views[pair*VIEW_W+:VIEW_W];
      end

      reg         [SPAN*VIEW_W-1:0] narrow_reg;
      reg         [     VIEW_W-1:0] view_reg;
      reg         [     ROLE_W-1:0] role_reg;
      reg         [      LAG_W-1:0] dist_reg;
      reg                           lag_reg;

      wire        [     VIEW_W-1:0] chosen = narrow_reg[offset*VIEW_W+:VIEW_W];
      wire        [     ROLE_W-1:0] role = view_reg[POS_W+:ROLE_W];
      wire signed [        POS_W:0] twin_pos = {view_reg[POS_W-1], view_reg[POS_W-1:0]};
      wire signed [        POS_W:0] gap = OWN_STAGE - twin_pos;
      wire                          single = !offer_paired[offer] || role == `ATQ_ROLE_SINGLE;
      wire        [      LAG_W-1:0] distance = gap[POS_W] ? ~gap[LAG_W-1:0] + 1'b1 : gap[LAG_W-1:0];

      always @(posedge clk) begin
        if (rst) begin
          narrow_reg <= {SPAN * VIEW_W{1'b0}};
          view_reg   <= {VIEW_W{1'b0}};
          role_reg   <= `ATQ_ROLE_SINGLE;
          dist_reg   <= {LAG_W{1'b0}};
          lag_reg    <= 1'b0;
        end else begin
          if (slot_phase == 3'd1) narrow_reg <= record_view;
          if (slot_phase == 3'd2) view_reg <= chosen;
          if (slot_phase == 3'd3) begin
            role_reg <= single ? `ATQ_ROLE_SINGLE : role;
            dist_reg <= single ? {LAG_W{1'b0}} : distance;
            lag_reg  <= !single && twin_pos == LAST_POS && TO_OUTLET >= cfg_lag;
          end
        end
      end

      assign offer_role[offer*ROLE_W+:ROLE_W] = role_reg;
      assign offer_dist[offer*LAG_W+:LAG_W]   = dist_reg;
      assign offer_lag[offer]                 = lag_reg;
    end
  endgenerate

endmodule
