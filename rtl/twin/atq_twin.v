// ============================================================================
// atq_twin.v : twin records of replicated pairs
// ============================================================================
`include "atq_defs.vh"

module atq_twin #(
    parameter N_PORTS  = 16,
    // Derived, not to be overridden
    parameter STAGES   = $clog2(N_PORTS),
    parameter SE_COUNT = STAGES * N_PORTS / 2
) (
    input wire                    clk,
    input wire                    rst,
    input wire [`ATQ_PHASE_W-1:0] slot_phase,
    input wire                    slot_start,
    input wire [  `ATQ_LAG_W-1:0] cfg_lag,
    input wire [  `ATQ_AGE_W-1:0] cfg_aging,

    // Record requests of atq_dc, per ingress
    output wire [              N_PORTS-1:0] tw_free_valid,
    output wire [  N_PORTS*`ATQ_PAIR_W-1:0] tw_free_pair,
    input  wire [              N_PORTS-1:0] tw_take_valid,
    input  wire [  N_PORTS*`ATQ_PORT_W-1:0] tw_take_dest,
    input  wire [   N_PORTS*`ATQ_SEQ_W-1:0] tw_take_seq,
    input  wire [            2*N_PORTS-1:0] tw_sent_valid,
    input  wire [2*N_PORTS*`ATQ_PAIR_W-1:0] tw_sent_pair,
    input  wire [            2*N_PORTS-1:0] tw_sent_second,
    input  wire [              N_PORTS-1:0] tw_cancel_valid,
    input  wire [  N_PORTS*`ATQ_PAIR_W-1:0] tw_cancel_pair,
    input  wire [  N_PORTS*`ATQ_PAIR_W-1:0] tw_query_pair,
    output wire [              N_PORTS-1:0] tw_query_passed,
    output wire [              N_PORTS-1:0] tw_query_failed,

    // Plane 0 lookups, moves and drops
    input  wire [             SE_COUNT*4-1:0] p0_tw_offer_paired,
    input  wire [SE_COUNT*4*`ATQ_TW_ID_W-1:0] p0_tw_offer_id,
    output wire [ SE_COUNT*4*`ATQ_ROLE_W-1:0] p0_tw_offer_role,
    output wire [  SE_COUNT*4*`ATQ_LAG_W-1:0] p0_tw_offer_dist,
    output wire [             SE_COUNT*4-1:0] p0_tw_offer_lag,
    input  wire [             SE_COUNT*2-1:0] p0_tw_move_valid,
    input  wire [SE_COUNT*2*`ATQ_TW_ID_W-1:0] p0_tw_move_id,
    input  wire [             SE_COUNT*4-1:0] p0_tw_drop_valid,
    input  wire [SE_COUNT*4*`ATQ_TW_ID_W-1:0] p0_tw_drop_id,

    // Plane 1 lookups, moves and drops
    input  wire [             SE_COUNT*4-1:0] p1_tw_offer_paired,
    input  wire [SE_COUNT*4*`ATQ_TW_ID_W-1:0] p1_tw_offer_id,
    output wire [ SE_COUNT*4*`ATQ_ROLE_W-1:0] p1_tw_offer_role,
    output wire [  SE_COUNT*4*`ATQ_LAG_W-1:0] p1_tw_offer_dist,
    output wire [             SE_COUNT*4-1:0] p1_tw_offer_lag,
    input  wire [             SE_COUNT*2-1:0] p1_tw_move_valid,
    input  wire [SE_COUNT*2*`ATQ_TW_ID_W-1:0] p1_tw_move_id,
    input  wire [             SE_COUNT*4-1:0] p1_tw_drop_valid,
    input  wire [SE_COUNT*4*`ATQ_TW_ID_W-1:0] p1_tw_drop_id,

    // Outlet links, for the header of each cell
    input wire [            N_PORTS-1:0] s_p0_valid,
    input wire [N_PORTS*`ATQ_BEAT_W-1:0] s_p0_data,
    input wire [            N_PORTS-1:0] s_p1_valid,
    input wire [N_PORTS*`ATQ_BEAT_W-1:0] s_p1_data,

    // Outlet verdicts of atq_pmon
    input wire [               2*N_PORTS-1:0] chk_valid,
    input wire [               2*N_PORTS-1:0] chk_crc_ok,
    input wire [               2*N_PORTS-1:0] chk_sb_ok,
    input wire [2*N_PORTS*`ATQ_SB_DATA_W-1:0] chk_sb_id,
    input wire [               2*N_PORTS-1:0] chk_sb_unc,

    // Outlet tags to atq_rsq
    output wire [2*N_PORTS-1:0] tw_out_valid,
    output wire [2*N_PORTS-1:0] tw_out_elim,
    output wire [2*N_PORTS-1:0] tw_out_stale,
    output wire [2*N_PORTS-1:0] tw_out_sole,

    // Credit returns and events, per ingress
    output wire [            N_PORTS-1:0] tw_credit_valid,
    output wire [N_PORTS*`ATQ_PORT_W-1:0] tw_credit_dest,
    output wire [            N_PORTS-1:0] tw_credit_lag,
    output wire [  N_PORTS*`ATQ_EV_W-1:0] ev,

    output wire [N_PORTS*`ATQ_TWIN_RECORDS-1:0] tw_busy
);

  localparam ELEMENTS = N_PORTS / 2;
  localparam RECORDS = `ATQ_TWIN_RECORDS;
  localparam ALL = N_PORTS * RECORDS;
  localparam LINKS = 2 * N_PORTS;
  localparam PAIR_W = `ATQ_PAIR_W;
  localparam PORT_W = `ATQ_PORT_W;
  localparam SEQ_W = `ATQ_SEQ_W;
  localparam ID_W = `ATQ_TW_ID_W;
  localparam BEAT_W = `ATQ_BEAT_W;
  localparam SB_DATA_W = `ATQ_SB_DATA_W;
  localparam ROLE_W = `ATQ_ROLE_W;
  localparam LAG_W = `ATQ_LAG_W;
  localparam VIEW_W = `ATQ_ROLE_W + `ATQ_POS_W;
  localparam [ALL-1:0] ONE = {{(ALL - 1) {1'b0}}, 1'b1};
  localparam SLOT_CYCLES = `ATQ_SLOT_CYCLES;
  localparam [SLOT_CYCLES-1:0] PHASE_FIRST = 1;
  localparam [`ATQ_PHASE_W-1:0] LAST_CODE = SLOT_CYCLES - 1;
  localparam PLANE_STAGES = 2 * STAGES;

  // --------------------------------------------------------------------------
  // Slot phase copies
  // --------------------------------------------------------------------------
  // The phase of the next cycle is decoded from the inputs and registered
  // into a slot start for the timer and the outlet headers, one per plane for
  // the outlet nibbles, one per ingress for its records and one per stage of
  // each plane for the lookups, which register their own copies a phase on.
  // Every copy equals slot_phase in every cycle.
  reg     [             SLOT_CYCLES-1:0] phase_ahead;
  reg                                    start_reg;
  reg     [ `ATQ_PLANES*SLOT_CYCLES-1:0] outlet_phase_reg;
  reg     [     N_PORTS*SLOT_CYCLES-1:0] ingress_phase_reg;
  reg     [PLANE_STAGES*SLOT_CYCLES-1:0] lookup_phase_reg;
  integer                                phase_index;

  always @* begin
    phase_ahead[0] = slot_phase == LAST_CODE;
    phase_ahead[1] = slot_start;
    for (phase_index = 2; phase_index < SLOT_CYCLES; phase_index = phase_index + 1) begin
      phase_ahead[phase_index] = slot_phase == phase_index[`ATQ_PHASE_W-1:0] - 1'b1;
    end
  end

  // Kept, because synthesis would merge equal copies into one register
  (* keep *) always
    @(posedge clk) begin
      if (rst) begin
        start_reg         <= 1'b1;
        outlet_phase_reg  <= {`ATQ_PLANES{PHASE_FIRST}};
        ingress_phase_reg <= {N_PORTS{PHASE_FIRST}};
        lookup_phase_reg  <= {PLANE_STAGES{PHASE_FIRST}};
      end else begin
        start_reg         <= phase_ahead[0];
        outlet_phase_reg  <= {`ATQ_PLANES{phase_ahead}};
        ingress_phase_reg <= {N_PORTS{phase_ahead}};
        lookup_phase_reg  <= {PLANE_STAGES{phase_ahead}};
      end
    end

  wire phase_start = start_reg;

  // --------------------------------------------------------------------------
  // Record timer tick
  // --------------------------------------------------------------------------
  // The timer is not GAP_AGE, because a small GAP_AGE is legal and the
  // record timer runs for every pair, not only after a loss.
  localparam AGE_W = `ATQ_AGE_W;
  localparam TIMER_W = 20;
  localparam WIDE = N_PORTS > 8;

  // Tick period exponent by AGING, for 16 and 8 ports. Each period is the
  // smallest power of two, at least 8,192 slots, that covers the plane
  // residence bound at that AGING. Smaller builds take the 8-port column.
  function [4:0] period_shift;
    input [AGE_W-1:0] aging;
    reg [9:0] shifts;
    begin
      case (aging)
        8'd0, 8'd1, 8'd2, 8'd3, 8'd4: shifts = {5'd13, 5'd13};
        8'd5, 8'd6:                   shifts = {5'd14, 5'd13};
        8'd7:                         shifts = {5'd15, 5'd13};
        8'd8, 8'd9:                   shifts = {5'd16, 5'd13};
        8'd10:                        shifts = {5'd17, 5'd13};
        8'd11:                        shifts = {5'd17, 5'd14};
        8'd12, 8'd13:                 shifts = {5'd18, 5'd14};
        8'd14:                        shifts = {5'd18, 5'd15};
        8'd15, 8'd16, 8'd17:          shifts = {5'd19, 5'd15};
        8'd18:                        shifts = {5'd20, 5'd15};
        default:                      shifts = {5'd20, 5'd16};
      endcase
      period_shift = WIDE ? shifts[9:5] : shifts[4:0];
    end
  endfunction

  function [TIMER_W-1:0] period_last;
    input [AGE_W-1:0] aging;
    begin
      period_last = {TIMER_W{1'b1}} >> (TIMER_W - period_shift(aging));
    end
  endfunction

  // AGING as applied to the timer. It resets to zero, so that the
  // configured value is taken as a raise in the first cycle after reset.
  reg  [  AGE_W-1:0] timer_aging_reg;
  reg  [  AGE_W-1:0] timer_aging_next;
  reg  [  AGE_W-1:0] aging_seen_reg;
  reg                aging_steady_reg;
  reg                aging_steady_next;
  reg  [TIMER_W-1:0] timer_last_reg;
  reg  [TIMER_W-1:0] age_slot_reg;
  reg  [TIMER_W-1:0] age_slot_next;

  wire               aging_raised = cfg_aging > timer_aging_reg;
  wire               aging_lowered = cfg_aging < timer_aging_reg;
  wire               aging_changed = cfg_aging != aging_seen_reg;
  wire               age_wrap = age_slot_reg == timer_last_reg;
  wire               timer_tick = phase_start && age_wrap;

  // A larger AGING applies at once and restarts the period. A smaller one
  // applies at a tick that ends a whole period with AGING unchanged, so
  // copies sent under the larger value have left the planes by then. A
  // lowering write does not restart the period, because writes that go up
  // and down faster than a period would otherwise stop the ticks. With no
  // record held for two cycles no copy of a pair is in a plane, so a smaller
  // AGING then applies at once.
  reg                records_idle_reg;
  wire               records_idle = records_idle_reg && !(|tw_busy);

  always @(posedge clk) begin
    if (rst) records_idle_reg <= 1'b0;
    else records_idle_reg <= !(|tw_busy);
  end

  always @* begin
    timer_aging_next  = timer_aging_reg;
    age_slot_next     = age_slot_reg;
    aging_steady_next = aging_steady_reg;
    if (phase_start) age_slot_next = age_wrap ? {TIMER_W{1'b0}} : age_slot_reg + 1'b1;

    if (aging_raised) begin
      timer_aging_next = cfg_aging;
      age_slot_next    = {TIMER_W{1'b0}};
    end else if (aging_lowered && records_idle) begin
      timer_aging_next = cfg_aging;
      age_slot_next    = {TIMER_W{1'b0}};
    end else if (timer_tick && aging_lowered && aging_steady_reg && !aging_changed) begin
      timer_aging_next = cfg_aging;
    end

    // AGING unchanged since the last tick
    if (aging_changed) aging_steady_next = 1'b0;
    else if (timer_tick) aging_steady_next = 1'b1;
  end

  always @(posedge clk) begin
    if (rst) begin
      timer_aging_reg  <= {AGE_W{1'b0}};
      aging_seen_reg   <= {AGE_W{1'b0}};
      aging_steady_reg <= 1'b0;
      timer_last_reg   <= period_last({AGE_W{1'b0}});
      age_slot_reg     <= {TIMER_W{1'b0}};
    end else begin
      timer_aging_reg  <= timer_aging_next;
      aging_seen_reg   <= cfg_aging;
      aging_steady_reg <= aging_steady_next;
      timer_last_reg   <= period_last(timer_aging_next);
      age_slot_reg     <= age_slot_next;
    end
  end

  // --------------------------------------------------------------------------
  // Outlet headers
  // --------------------------------------------------------------------------
  // The header of each outlet cell is kept until its verdict at phase 0 of
  // the next slot.
  wire [       LINKS-1:0] outlet_valid = {s_p1_valid, s_p0_valid};
  wire [LINKS*BEAT_W-1:0] outlet_data = {s_p1_data, s_p0_data};

  reg  [       LINKS-1:0] header_paired_reg;
  reg  [  LINKS*ID_W-1:0] header_id_reg;
  reg  [ LINKS*SEQ_W-1:0] header_seq_reg;
  wire [     LINKS*4-1:0] outlet_nibble;

  // Outlet identity and the records it names
  wire [       LINKS-1:0] outlet_good;
  wire [       LINKS-1:0] outlet_known;
  wire [       LINKS-1:0] outlet_paired;
  wire [         ALL-1:0] outlet_hit                              [0:LINKS-1];

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_outlet
      wire [   BEAT_W-1:0] header = outlet_data[link*BEAT_W+:BEAT_W];
      wire [SB_DATA_W-1:0] sb = chk_sb_id[link*SB_DATA_W+:SB_DATA_W];
      wire                 header_paired = header[`ATQ_HDR_PAIRED];
      wire [     ID_W-1:0] header_id = {header[`ATQ_HDR_SRC], header[`ATQ_HDR_PAIR]};
      wire [    SEQ_W-1:0] header_seq = header[`ATQ_HDR_SEQ];
      wire                 sb_paired = sb[`ATQ_SB_PAIRED];
      wire [     ID_W-1:0] sb_id = {sb[`ATQ_SB_SRC], sb[`ATQ_SB_PAIR]};
      wire                 unused_fields = &{1'b0, header, sb};
      wire                 from_header = chk_crc_ok[link];
      wire [     ID_W-1:0] id = from_header ? header_id_reg[link*ID_W+:ID_W] : sb_id;

      always @(posedge clk) begin
        if (rst) begin
          header_paired_reg[link]           <= 1'b0;
          header_id_reg[link*ID_W+:ID_W]    <= {ID_W{1'b0}};
          header_seq_reg[link*SEQ_W+:SEQ_W] <= {SEQ_W{1'b0}};
        end else if (phase_start && outlet_valid[link]) begin
          header_paired_reg[link]           <= header_paired;
          header_id_reg[link*ID_W+:ID_W]    <= header_id;
          header_seq_reg[link*SEQ_W+:SEQ_W] <= header_seq;
        end
      end

      // Sequence nibble k at phase k+1
      wire [SLOT_CYCLES-1:0] nibble_phase =
          outlet_phase_reg[(link/N_PORTS)*SLOT_CYCLES+:SLOT_CYCLES];
      reg [3:0] nibble_or;
      integer nibble;

      always @* begin
        nibble_or = 4'd0;
        for (nibble = 0; nibble < 4; nibble = nibble + 1) begin
          nibble_or = nibble_or | ({4{nibble_phase[nibble+1]}} & header_seq_reg[link*SEQ_W+nibble*4+:4]);
        end
      end

      assign outlet_nibble[link*4+:4] = nibble_or;
      assign outlet_good[link] = chk_crc_ok[link] && chk_sb_ok[link];
      assign outlet_known[link] = chk_crc_ok[link] || !chk_sb_unc[link];
      assign outlet_paired[link] = from_header ? header_paired_reg[link] :
          !chk_sb_unc[link] && sb_paired;
      assign outlet_hit[link] = {ALL{chk_valid[link] && outlet_known[link] && outlet_paired[link]}} &
          (ONE << id);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Plane events
  // --------------------------------------------------------------------------
  wire [STAGES*ALL-1:0] move_hit[0:1];
  wire [       ALL-1:0] drop_hit[0:1];

  atq_twin_events #(
      .N_PORTS(N_PORTS)
  ) u_events0 (
      .move_valid(p0_tw_move_valid),
      .move_id   (p0_tw_move_id),
      .drop_valid(p0_tw_drop_valid),
      .drop_id   (p0_tw_drop_id),
      .move_hit  (move_hit[0]),
      .drop_hit  (drop_hit[0])
  );

  atq_twin_events #(
      .N_PORTS(N_PORTS)
  ) u_events1 (
      .move_valid(p1_tw_move_valid),
      .move_id   (p1_tw_move_id),
      .drop_valid(p1_tw_drop_valid),
      .drop_id   (p1_tw_drop_id),
      .move_hit  (move_hit[1]),
      .drop_hit  (drop_hit[1])
  );

  // --------------------------------------------------------------------------
  // Records, sixteen per ingress
  // --------------------------------------------------------------------------
  wire [ALL*VIEW_W-1:0] view       [      0:1];
  wire [     LINKS-1:0] matched_acc[0:N_PORTS];
  wire [     LINKS-1:0] elim_acc   [0:N_PORTS];
  wire [     LINKS-1:0] sole_acc   [0:N_PORTS];

  assign matched_acc[0] = {LINKS{1'b0}};
  assign elim_acc[0]    = {LINKS{1'b0}};
  assign sole_acc[0]    = {LINKS{1'b0}};

  genvar ingress;
  genvar stage;
  genvar plane;
  generate
    for (ingress = 0; ingress < N_PORTS; ingress = ingress + 1) begin : g_ingress
      wire [   LINKS*RECORDS-1:0] hit;
      wire [2*STAGES*RECORDS-1:0] move;
      wire [       2*RECORDS-1:0] drop;
      wire [2*RECORDS*VIEW_W-1:0] ingress_view;
      wire [           LINKS-1:0] matched;
      wire [           LINKS-1:0] elim;
      wire [           LINKS-1:0] sole;
      wire                        credit_valid;
      wire                        credit_lag;

      for (link = 0; link < LINKS; link = link + 1) begin : g_link
        assign hit[link*RECORDS+:RECORDS] = outlet_hit[link][ingress*RECORDS+:RECORDS];
      end
      for (plane = 0; plane < 2; plane = plane + 1) begin : g_plane
        for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
          assign move[(plane*STAGES+stage)*RECORDS+:RECORDS] =
              move_hit[plane][stage*ALL+ingress*RECORDS+:RECORDS];
        end
        assign drop[plane*RECORDS+:RECORDS] = drop_hit[plane][ingress*RECORDS+:RECORDS];
        assign view[plane][ingress*RECORDS*VIEW_W+:RECORDS*VIEW_W] =
            ingress_view[plane*RECORDS*VIEW_W+:RECORDS*VIEW_W];
      end

      atq_twin_ingress #(
          .N_PORTS(N_PORTS),
          .STAGES (STAGES)
      ) u_ingress (
          .clk           (clk),
          .rst           (rst),
          .phase         (ingress_phase_reg[ingress*SLOT_CYCLES+:SLOT_CYCLES]),
          .free_valid    (tw_free_valid[ingress]),
          .free_pair     (tw_free_pair[ingress*PAIR_W+:PAIR_W]),
          .take_valid    (tw_take_valid[ingress]),
          .take_dest     (tw_take_dest[ingress*PORT_W+:PORT_W]),
          .take_seq      (tw_take_seq[ingress*SEQ_W+:SEQ_W]),
          .sent_valid    (tw_sent_valid[ingress*2+:2]),
          .sent_pair     (tw_sent_pair[ingress*2*PAIR_W+:2*PAIR_W]),
          .sent_second   (tw_sent_second[ingress*2+:2]),
          .cancel_valid  (tw_cancel_valid[ingress]),
          .cancel_pair   (tw_cancel_pair[ingress*PAIR_W+:PAIR_W]),
          .query_pair    (tw_query_pair[ingress*PAIR_W+:PAIR_W]),
          .query_passed  (tw_query_passed[ingress]),
          .query_failed  (tw_query_failed[ingress]),
          .move_hit      (move),
          .drop_hit      (drop),
          .outlet_hit    (hit),
          .outlet_good   (outlet_good),
          .outlet_header (chk_crc_ok),
          .outlet_nibble (outlet_nibble),
          .outlet_matched(matched),
          .outlet_elim   (elim),
          .outlet_sole   (sole),
          .timer_tick    (timer_tick),
          .credit_valid  (credit_valid),
          .credit_dest   (tw_credit_dest[ingress*PORT_W+:PORT_W]),
          .credit_lag    (credit_lag),
          .view          (ingress_view),
          .busy          (tw_busy[ingress*RECORDS+:RECORDS])
      );

      assign matched_acc[ingress+1] = matched_acc[ingress] | matched;
      assign elim_acc[ingress+1] = elim_acc[ingress] | elim;
      assign sole_acc[ingress+1] = sole_acc[ingress] | sole;

      assign tw_credit_valid[ingress] = credit_valid;
      assign tw_credit_lag[ingress] = credit_lag;

      // Lag drops count with their credit return, one per cycle
      assign ev[ingress*`ATQ_EV_W+:`ATQ_EV_W] = {
        {(`ATQ_EV_W - 1 - `ATQ_EV_LAG_DROP) {1'b0}},
        credit_valid && credit_lag,
        {`ATQ_EV_LAG_DROP{1'b0}}
      };
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Outlet tags
  // --------------------------------------------------------------------------
  // A good copy with no live record is stale, and the egress decides on it
  // by its sequence number. A failed copy that names no live record is
  // treated as the only copy.
  reg  [LINKS-1:0] out_valid_reg;
  reg  [LINKS-1:0] out_elim_reg;
  reg  [LINKS-1:0] out_stale_reg;
  reg  [LINKS-1:0] out_sole_reg;

  wire [LINKS-1:0] matched = matched_acc[N_PORTS];
  wire [LINKS-1:0] paired = outlet_known & outlet_paired;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= {LINKS{1'b0}};
      out_elim_reg  <= {LINKS{1'b0}};
      out_stale_reg <= {LINKS{1'b0}};
      out_sole_reg  <= {LINKS{1'b0}};
    end else begin
      out_valid_reg <= chk_valid;
      out_elim_reg  <= chk_valid & outlet_good & paired & matched & elim_acc[N_PORTS];
      out_stale_reg <= chk_valid & outlet_good & paired & ~matched;
      out_sole_reg  <= chk_valid & ~outlet_good & (~paired | ~matched | sole_acc[N_PORTS]);
    end
  end

  assign tw_out_valid = out_valid_reg;
  assign tw_out_elim  = out_elim_reg;
  assign tw_out_stale = out_stale_reg;
  assign tw_out_sole  = out_sole_reg;

  // --------------------------------------------------------------------------
  // Element lookups
  // --------------------------------------------------------------------------
  // Stage s element e is reached from the 2^(s+1) inlets of block
  // e mod (N/2^(s+1)) of the baseline wiring.
  genvar element;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_lookup_stage
      localparam SPAN = 2 << stage;
      for (element = 0; element < ELEMENTS; element = element + 1) begin : g_element
        localparam SE = stage * ELEMENTS + element;
        localparam BASE = (element % (N_PORTS / SPAN)) * SPAN;
        localparam WIDTH = SPAN * RECORDS * VIEW_W;

        // Copies of this stage, a phase on
        wire [SLOT_CYCLES-1:0] stage_phase0 = lookup_phase_reg[stage*SLOT_CYCLES+:SLOT_CYCLES];
        wire [SLOT_CYCLES-1:0] stage_phase1 =
            lookup_phase_reg[(STAGES+stage)*SLOT_CYCLES+:SLOT_CYCLES];

        atq_twin_lookup #(
            .STAGES(STAGES),
            .STAGE (stage),
            .SPAN  (SPAN)
        ) u_lookup0 (
            .clk         (clk),
            .rst         (rst),
            .phase_ahead ({stage_phase0[SLOT_CYCLES-2:0], stage_phase0[SLOT_CYCLES-1]}),
            .cfg_lag     (cfg_lag),
            .offer_paired(p0_tw_offer_paired[SE*4+:4]),
            .offer_id    (p0_tw_offer_id[SE*4*ID_W+:4*ID_W]),
            .views       (view[0][BASE*RECORDS*VIEW_W+:WIDTH]),
            .offer_role  (p0_tw_offer_role[SE*4*ROLE_W+:4*ROLE_W]),
            .offer_dist  (p0_tw_offer_dist[SE*4*LAG_W+:4*LAG_W]),
            .offer_lag   (p0_tw_offer_lag[SE*4+:4])
        );

        atq_twin_lookup #(
            .STAGES(STAGES),
            .STAGE (stage),
            .SPAN  (SPAN)
        ) u_lookup1 (
            .clk         (clk),
            .rst         (rst),
            .phase_ahead ({stage_phase1[SLOT_CYCLES-2:0], stage_phase1[SLOT_CYCLES-1]}),
            .cfg_lag     (cfg_lag),
            .offer_paired(p1_tw_offer_paired[SE*4+:4]),
            .offer_id    (p1_tw_offer_id[SE*4*ID_W+:4*ID_W]),
            .views       (view[1][BASE*RECORDS*VIEW_W+:WIDTH]),
            .offer_role  (p1_tw_offer_role[SE*4*ROLE_W+:4*ROLE_W]),
            .offer_dist  (p1_tw_offer_dist[SE*4*LAG_W+:4*LAG_W]),
            .offer_lag   (p1_tw_offer_lag[SE*4+:4])
        );
      end
    end
  endgenerate

endmodule
