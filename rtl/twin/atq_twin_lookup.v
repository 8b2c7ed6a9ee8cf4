// ============================================================================
// atq_twin_lookup.v : role, distance and lag mark of one element
// ============================================================================
`include "atq_defs.vh"

module atq_twin_lookup #(
    parameter STAGES = 4,
    parameter STAGE  = 0,
    parameter SPAN   = 2
) (
    input wire                        clk,
    input wire                        rst,
    input wire [`ATQ_SLOT_CYCLES-1:0] phase_ahead,
    input wire [      `ATQ_LAG_W-1:0] cfg_lag,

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
  localparam SLOT_CYCLES = `ATQ_SLOT_CYCLES;
  // Ingresses per copy of the narrow load
  localparam GROUP_LOG = 4;
  localparam GROUP = 1 << GROUP_LOG;
  localparam GROUPS = (SPAN + GROUP - 1) / GROUP;

  localparam [31:0] STAGE_VALUE = STAGE;
  localparam [31:0] LAST_VALUE = STAGES;
  localparam [31:0] REMAINING = STAGES - STAGE;
  localparam signed [POS_W:0] OWN_STAGE = STAGE_VALUE[POS_W:0];
  localparam signed [POS_W:0] LAST_POS = LAST_VALUE[POS_W:0];
  localparam [LAG_W-1:0] TO_OUTLET = REMAINING[LAG_W-1:0];

  // Each reachable ingress is narrowed to the offer's record at phase 1, the
  // ingress is chosen at phase 2, and the result is formed at phase 3.
  // Phases 0 and 4 have no step here
  wire unused_phase = &{1'b0, phase_ahead[0], phase_ahead[SLOT_CYCLES-1]};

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

      // Phase copies of the offer. The narrow load enables every bit of the
      // narrowed views, so it has one copy per group of ingresses.
      reg [GROUPS-1:0] narrow_load_reg;
      reg              view_load_reg;
      reg              result_load_reg;

      // Kept, because synthesis would merge equal copies into one register
      (* keep *) always
        @(posedge clk) begin
          if (rst) begin
            narrow_load_reg <= {GROUPS{1'b0}};
            view_load_reg   <= 1'b0;
            result_load_reg <= 1'b0;
          end else begin
            narrow_load_reg <= {GROUPS{phase_ahead[1]}};
            view_load_reg   <= phase_ahead[2];
            result_load_reg <= phase_ahead[3];
          end
        end

      reg     [SPAN*VIEW_W-1:0] narrow_reg;
      reg     [     VIEW_W-1:0] view_reg;
      reg     [     ROLE_W-1:0] role_reg;
      reg     [      LAG_W-1:0] dist_reg;
      reg                       lag_reg;

      reg     [SPAN*VIEW_W-1:0] narrow_next;
      integer                   narrow_ingress;

      always @* begin
        for (narrow_ingress = 0; narrow_ingress < SPAN; narrow_ingress = narrow_ingress + 1) begin
          narrow_next[narrow_ingress*VIEW_W+:VIEW_W] = narrow_load_reg[narrow_ingress>>GROUP_LOG] ?
              record_view[narrow_ingress*VIEW_W+:VIEW_W] : narrow_reg[narrow_ingress*VIEW_W+:VIEW_W];
        end
      end

      wire        [VIEW_W-1:0] chosen = narrow_reg[offset*VIEW_W+:VIEW_W];
      wire        [ROLE_W-1:0] role = view_reg[POS_W+:ROLE_W];
      wire signed [   POS_W:0] twin_pos = {view_reg[POS_W-1], view_reg[POS_W-1:0]};
      wire signed [   POS_W:0] gap = OWN_STAGE - twin_pos;
      wire                     single = !offer_paired[offer] || role == `ATQ_ROLE_SINGLE;
      wire        [ LAG_W-1:0] distance = gap[POS_W] ? ~gap[LAG_W-1:0] + 1'b1 : gap[LAG_W-1:0];

      always @(posedge clk) begin
        if (rst) begin
          narrow_reg <= {SPAN * VIEW_W{1'b0}};
          view_reg   <= {VIEW_W{1'b0}};
          role_reg   <= `ATQ_ROLE_SINGLE;
          dist_reg   <= {LAG_W{1'b0}};
          lag_reg    <= 1'b0;
        end else begin
          narrow_reg <= narrow_next;
          if (view_load_reg) view_reg <= chosen;
          if (result_load_reg) begin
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
