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
  localparam PAIR_W = `ATQ_PAIR_W;
  localparam VIEW_W = ROLE_W + POS_W;
  localparam RECORDS = `ATQ_TWIN_RECORDS;
  localparam SPAN_W = (SPAN > 1) ? $clog2(SPAN) : 1;
  localparam SLOT_CYCLES = `ATQ_SLOT_CYCLES;
  localparam OFFERS = 4;
  localparam LANES = 2;

  localparam [31:0] STAGE_VALUE = STAGE;
  localparam [31:0] LAST_VALUE = STAGES;
  localparam [31:0] REMAINING = STAGES - STAGE;
  localparam signed [POS_W:0] OWN_STAGE = STAGE_VALUE[POS_W:0];
  localparam signed [POS_W:0] LAST_POS = LAST_VALUE[POS_W:0];
  localparam [LAG_W-1:0] TO_OUTLET = REMAINING[LAG_W-1:0];

  // Lane l serves offers l and l+2. Its narrowing takes offer l at phase 1
  // and offer l+2 at phase 2, and its pick takes offer l at phase 2 and
  // offer l+2 at phase 3. Every result is formed at phase 3, so all four
  // change together at the end of phase 3.
  wire unused_phase = &{1'b0, phase_ahead[0], phase_ahead[1], phase_ahead[SLOT_CYCLES-1]};

  // The source bits above the block offset are implied by the wiring
  wire unused_id = &{1'b0, offer_id};

  // --------------------------------------------------------------------------
  // Narrowing and pick, one per lane
  // --------------------------------------------------------------------------
  wire [LANES*VIEW_W-1:0] picked;
  wire [LANES*VIEW_W-1:0] held;
  wire [LANES-1:0] result_load;

  genvar lane;
  genvar ingress;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam FIRST = lane;
      localparam SECOND = lane + LANES;

      // Lane phase copies, high at phase 2 and phase 3
      reg second_narrow_reg;
      reg result_load_reg;

      // Kept, because synthesis would merge equal copies into one register
      (* keep *) always
        @(posedge clk) begin
          if (rst) begin
            second_narrow_reg <= 1'b0;
            result_load_reg   <= 1'b0;
          end else begin
            second_narrow_reg <= phase_ahead[2];
            result_load_reg   <= phase_ahead[3];
          end
        end

      wire [  PAIR_W-1:0] pair = second_narrow_reg ?
          offer_id[SECOND*ID_W+:PAIR_W] : offer_id[FIRST*ID_W+:PAIR_W];
      wire [  SPAN_W-1:0] offset = result_load_reg ?
          offer_id[SECOND*ID_W+PAIR_W+:SPAN_W] : offer_id[FIRST*ID_W+PAIR_W+:SPAN_W];

      // Record of the pair index in every reachable ingress
      wire [SPAN*VIEW_W-1:0] record_view;

      for (ingress = 0; ingress < SPAN; ingress = ingress + 1) begin : g_ingress
        wire [RECORDS*VIEW_W-1:0] ingress_views = views[ingress*RECORDS*VIEW_W+:RECORDS*VIEW_W];
        assign record_view[ingress*VIEW_W+:VIEW_W] = ingress_views[pair*VIEW_W+:VIEW_W];
      end

      // The narrowed views load in every cycle and are read only at phases
      // 2 and 3, so they carry no enable and hold data only, without reset.
      reg [SPAN*VIEW_W-1:0] narrow_reg;

      always @(posedge clk) begin
        narrow_reg <= record_view;
      end

      assign picked[lane*VIEW_W+:VIEW_W] = narrow_reg[offset*VIEW_W+:VIEW_W];

      // First offer held for phase 3
      reg [VIEW_W-1:0] view_reg;

      always @(posedge clk) begin
        if (rst) view_reg <= {VIEW_W{1'b0}};
        else if (second_narrow_reg) view_reg <= picked[lane*VIEW_W+:VIEW_W];
      end

      assign held[lane*VIEW_W+:VIEW_W] = view_reg;
      assign result_load[lane]         = result_load_reg;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Results, one per offer
  // --------------------------------------------------------------------------
  wire lag_reached = TO_OUTLET >= cfg_lag;

  genvar offer;
  generate
    for (offer = 0; offer < OFFERS; offer = offer + 1) begin : g_offer
      localparam LANE = offer % LANES;

      wire        [VIEW_W-1:0] view = (offer < LANES) ?
          held[LANE*VIEW_W+:VIEW_W] : picked[LANE*VIEW_W+:VIEW_W];
      wire [ROLE_W-1:0] role = view[POS_W+:ROLE_W];
      wire signed [POS_W:0] twin_pos = {view[POS_W-1], view[POS_W-1:0]};
      wire signed [POS_W:0] gap = OWN_STAGE - twin_pos;
      wire single = !offer_paired[offer] || role == `ATQ_ROLE_SINGLE;
      wire [LAG_W-1:0] distance = gap[POS_W] ? ~gap[LAG_W-1:0] + 1'b1 : gap[LAG_W-1:0];

      reg [ROLE_W-1:0] role_reg;
      reg [LAG_W-1:0] dist_reg;
      reg lag_reg;

      always @(posedge clk) begin
        if (rst) begin
          role_reg <= `ATQ_ROLE_SINGLE;
          dist_reg <= {LAG_W{1'b0}};
          lag_reg  <= 1'b0;
        end else if (result_load[LANE]) begin
          role_reg <= single ? `ATQ_ROLE_SINGLE : role;
          dist_reg <= single ? {LAG_W{1'b0}} : distance;
          lag_reg  <= !single && twin_pos == LAST_POS && lag_reached;
        end
      end

      assign offer_role[offer*ROLE_W+:ROLE_W] = role_reg;
      assign offer_dist[offer*LAG_W+:LAG_W]   = dist_reg;
      assign offer_lag[offer]                 = lag_reg;
    end
  endgenerate

endmodule
