// ============================================================================
// atq_plane.v : baseline network of switch elements
// ============================================================================
`include "atq_defs.vh"

module atq_plane #(
    parameter N_PORTS  = 16,
    parameter PLANE    = 0,
    // Derived, not to be overridden
    parameter STAGES   = $clog2(N_PORTS),
    parameter SE_COUNT = STAGES * N_PORTS / 2
) (
    input wire                    clk,
    input wire                    rst,
    input wire [`ATQ_PHASE_W-1:0] slot_phase,
    input wire                    slot_start,

    input  wire [               N_PORTS-1:0] s_valid,
    input  wire [   N_PORTS*`ATQ_BEAT_W-1:0] s_data,
    input  wire [N_PORTS*`ATQ_SB_CODE_W-1:0] s_sb,
    output wire [               N_PORTS-1:0] s_credit,

    output wire [               N_PORTS-1:0] m_valid,
    output wire [   N_PORTS*`ATQ_BEAT_W-1:0] m_data,
    output wire [N_PORTS*`ATQ_SB_CODE_W-1:0] m_sb,

    input  wire [`ATQ_AGE_W-1:0] cfg_aging,
    output wire                  plane_empty,
    output wire [           7:0] sb_cor_count,
    output wire [           7:0] sb_unc_count,

    // Twin lookups, moves and drops, four offers and two outputs per element
    output wire [             SE_COUNT*4-1:0] tw_offer_paired,
    output wire [SE_COUNT*4*`ATQ_TW_ID_W-1:0] tw_offer_id,
    input  wire [ SE_COUNT*4*`ATQ_ROLE_W-1:0] tw_offer_role,
    input  wire [  SE_COUNT*4*`ATQ_LAG_W-1:0] tw_offer_dist,
    input  wire [             SE_COUNT*4-1:0] tw_offer_lag,
    output wire [             SE_COUNT*2-1:0] tw_move_valid,
    output wire [SE_COUNT*2*`ATQ_TW_ID_W-1:0] tw_move_id,
    output wire [             SE_COUNT*4-1:0] tw_drop_valid,
    output wire [SE_COUNT*4*`ATQ_TW_ID_W-1:0] tw_drop_id
);

  localparam ELEMENTS = N_PORTS / 2;
  localparam BEAT_W = `ATQ_BEAT_W;
  localparam SB_W = `ATQ_SB_CODE_W;
  localparam LINKS = (STAGES + 1) * N_PORTS;
  localparam ID_W = `ATQ_TW_ID_W;
  localparam ROLE_W = `ATQ_ROLE_W;
  localparam LAG_W = `ATQ_LAG_W;
  localparam PHASE_W = `ATQ_PHASE_W;
  localparam [PHASE_W-1:0] LAST_PHASE = `ATQ_SLOT_CYCLES - 1;

  // --------------------------------------------------------------------------
  // Slot phase per stage
  // --------------------------------------------------------------------------
  // Each stage takes its own copy of the phase, registered a cycle ahead
  // from the inputs, so that no phase net spans the plane.
  wire [PHASE_W-1:0] phase_ahead = (slot_phase == LAST_PHASE) ? {PHASE_W{1'b0}} : slot_phase + 1'b1;
  wire start_ahead = slot_phase == LAST_PHASE;

  // slot_start is implied by the phase and is kept for the bound checks
  wire unused_slot_start = &{1'b0, slot_start};

  wire [STAGES*PHASE_W-1:0] stage_phase;
  wire [STAGES-1:0] stage_start;

  // Each copy is a register of its own, because synthesis merges the equal
  // bits of one vector register whatever its attributes.
  genvar copy;
  generate
    for (copy = 0; copy < STAGES; copy = copy + 1) begin : g_phase
      reg [PHASE_W-1:0] phase_reg;
      reg               start_reg;

      // Kept, because synthesis would merge equal copies into one register
      (* keep *) always
        @(posedge clk) begin
          if (rst) begin
            phase_reg <= {PHASE_W{1'b0}};
            start_reg <= 1'b1;
          end else begin
            phase_reg <= phase_ahead;
            start_reg <= start_ahead;
          end
        end

      assign stage_phase[copy*PHASE_W+:PHASE_W] = phase_reg;
      assign stage_start[copy]                  = start_reg;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Inter-stage wiring
  // --------------------------------------------------------------------------
  // Links are numbered per boundary. Boundary 0 is the inlets and boundary
  // STAGES the outlets. Element e of stage s takes links 2e and 2e+1 of
  // boundary s. Stage s splits its boundary into blocks of 2^(STAGES-s) links.
  // Output o of element e (block b = e >> h, index j = e mod 2^h, with
  // h = STAGES-1-s) drives link (2b+o)*2^h + j of boundary s+1, so that a cell
  // steered by destination bit h lands in the half of its block that holds
  // its outlet. For N_PORTS = 8:
  //
  //   stage  h  output 0 of element e  output 1 of element e
  //   0      2  link e                 link 4+e
  //   1      1  link 4(e>>1) + e%2     link 4(e>>1) + 2 + e%2
  //   2      0  outlet 2e              outlet 2e+1
  wire [       LINKS-1:0] link_valid;
  wire [LINKS*BEAT_W-1:0] link_data;
  wire [  LINKS*SB_W-1:0] link_sb;
  wire [       LINKS-1:0] link_credit;

  wire [  SE_COUNT*2-1:0] se_sb_cor;
  wire [  SE_COUNT*2-1:0] se_sb_unc;
  wire [    SE_COUNT-1:0] se_empty;

  assign link_valid[N_PORTS-1:0]              = s_valid;
  assign link_data[N_PORTS*BEAT_W-1:0]        = s_data;
  assign link_sb[N_PORTS*SB_W-1:0]            = s_sb;
  assign s_credit                             = link_credit[N_PORTS-1:0];

  assign m_valid                              = link_valid[STAGES*N_PORTS+:N_PORTS];
  assign m_data                               = link_data[STAGES*N_PORTS*BEAT_W+:N_PORTS*BEAT_W];
  assign m_sb                                 = link_sb[STAGES*N_PORTS*SB_W+:N_PORTS*SB_W];

  // Outlets take no credit
  assign link_credit[STAGES*N_PORTS+:N_PORTS] = {N_PORTS{1'b0}};

  // --------------------------------------------------------------------------
  // Elements
  // --------------------------------------------------------------------------
  genvar stage;
  genvar element;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      for (element = 0; element < ELEMENTS; element = element + 1) begin : g_element
        localparam HALF_LOG = STAGES - 1 - stage;
        localparam BLOCK = element >> HALF_LOG;
        localparam INDEX = element % (1 << HALF_LOG);
        localparam IN0 = stage * N_PORTS + 2 * element;
        localparam IN1 = IN0 + 1;
        localparam OUT0 = (stage + 1) * N_PORTS + (2 * BLOCK) * (1 << HALF_LOG) + INDEX;
        localparam OUT1 = OUT0 + (1 << HALF_LOG);
        localparam SE = stage * ELEMENTS + element;

        atq_se #(
            .STAGE (stage),
            .STAGES(STAGES),
            .LAST  (stage == STAGES - 1)
        ) u_se (
            .clk            (clk),
            .rst            (rst),
            .slot_phase     (stage_phase[stage*PHASE_W+:PHASE_W]),
            .slot_start     (stage_start[stage]),
            .s0_valid       (link_valid[IN0]),
            .s0_data        (link_data[IN0*BEAT_W+:BEAT_W]),
            .s0_sb          (link_sb[IN0*SB_W+:SB_W]),
            .s0_credit      (link_credit[IN0]),
            .s1_valid       (link_valid[IN1]),
            .s1_data        (link_data[IN1*BEAT_W+:BEAT_W]),
            .s1_sb          (link_sb[IN1*SB_W+:SB_W]),
            .s1_credit      (link_credit[IN1]),
            .m0_valid       (link_valid[OUT0]),
            .m0_data        (link_data[OUT0*BEAT_W+:BEAT_W]),
            .m0_sb          (link_sb[OUT0*SB_W+:SB_W]),
            .m0_credit      (link_credit[OUT0]),
            .m1_valid       (link_valid[OUT1]),
            .m1_data        (link_data[OUT1*BEAT_W+:BEAT_W]),
            .m1_sb          (link_sb[OUT1*SB_W+:SB_W]),
            .m1_credit      (link_credit[OUT1]),
            .cfg_aging      (cfg_aging),
            .offer_valid    (),
            .tw_offer_paired(tw_offer_paired[SE*4+:4]),
            .tw_offer_id    (tw_offer_id[SE*4*ID_W+:4*ID_W]),
            .tw_offer_role  (tw_offer_role[SE*4*ROLE_W+:4*ROLE_W]),
            .tw_offer_dist  (tw_offer_dist[SE*4*LAG_W+:4*LAG_W]),
            .tw_offer_lag   (tw_offer_lag[SE*4+:4]),
            .tw_move_valid  (tw_move_valid[SE*2+:2]),
            .tw_move_id     (tw_move_id[SE*2*ID_W+:2*ID_W]),
            .tw_drop_valid  (tw_drop_valid[SE*4+:4]),
            .tw_drop_id     (tw_drop_id[SE*4*ID_W+:4*ID_W]),
            .sb_cor         (se_sb_cor[SE*2+:2]),
            .sb_unc         (se_sb_unc[SE*2+:2]),
            .empty          (se_empty[SE])
        );
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Sideband event counts
  // --------------------------------------------------------------------------
  // The counts leave from registers, one cycle after the header beat, because
  // the inlet valids reach this sum late in the cycle and the counter sum in
  // atq_csr follows it.
  integer       bit_index;
  reg     [7:0] sb_cor_next;
  reg     [7:0] sb_unc_next;
  reg     [7:0] sb_cor_reg;
  reg     [7:0] sb_unc_reg;

  always @* begin
    sb_cor_next = 8'd0;
    sb_unc_next = 8'd0;
    for (bit_index = 0; bit_index < SE_COUNT * 2; bit_index = bit_index + 1) begin
      sb_cor_next = sb_cor_next + {7'd0, se_sb_cor[bit_index]};
      sb_unc_next = sb_unc_next + {7'd0, se_sb_unc[bit_index]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sb_cor_reg <= 8'd0;
      sb_unc_reg <= 8'd0;
    end else begin
      sb_cor_reg <= sb_cor_next;
      sb_unc_reg <= sb_unc_next;
    end
  end

  assign sb_cor_count = sb_cor_reg;
  assign sb_unc_count = sb_unc_reg;

  assign plane_empty  = &se_empty;

endmodule
