// ============================================================================
// atq_se.v : 2x2 buffered switch element
// ============================================================================
`include "atq_defs.vh"

module atq_se #(
    parameter STAGE  = 0,
    parameter STAGES = 4,
    parameter LAST   = 0
) (
    input wire                    clk,
    input wire                    rst,
    input wire [`ATQ_PHASE_W-1:0] slot_phase,
    input wire                    slot_start,

    input  wire                      s0_valid,
    input  wire [   `ATQ_BEAT_W-1:0] s0_data,
    input  wire [`ATQ_SB_CODE_W-1:0] s0_sb,
    output wire                      s0_credit,
    input  wire                      s1_valid,
    input  wire [   `ATQ_BEAT_W-1:0] s1_data,
    input  wire [`ATQ_SB_CODE_W-1:0] s1_sb,
    output wire                      s1_credit,

    output wire                      m0_valid,
    output wire [   `ATQ_BEAT_W-1:0] m0_data,
    output wire [`ATQ_SB_CODE_W-1:0] m0_sb,
    input  wire                      m0_credit,
    output wire                      m1_valid,
    output wire [   `ATQ_BEAT_W-1:0] m1_data,
    output wire [`ATQ_SB_CODE_W-1:0] m1_sb,
    input  wire                      m1_credit,

    input wire [`ATQ_AGE_W-1:0] cfg_aging,

    // Offer k is queue k/2 for output k%2. Role, distance and lag mark are
    // sampled at phase 4 with the decision.
    output wire [               3:0] offer_valid,
    output wire [               3:0] tw_offer_paired,
    output wire [4*`ATQ_TW_ID_W-1:0] tw_offer_id,
    input  wire [ 4*`ATQ_ROLE_W-1:0] tw_offer_role,
    input  wire [  4*`ATQ_LAG_W-1:0] tw_offer_dist,
    input  wire [               3:0] tw_offer_lag,
    output wire [               1:0] tw_move_valid,
    output wire [2*`ATQ_TW_ID_W-1:0] tw_move_id,
    output wire [               3:0] tw_drop_valid,
    output wire [4*`ATQ_TW_ID_W-1:0] tw_drop_id,

    output wire [1:0] sb_cor,
    output wire [1:0] sb_unc,
    output wire       empty
);

  localparam ROUTE_BIT = STAGES - 1 - STAGE;
  localparam BEAT_W = `ATQ_BEAT_W;
  localparam SB_W = `ATQ_SB_CODE_W;
  localparam AGE_W = `ATQ_AGE_W;
  localparam LAG_W = `ATQ_LAG_W;
  localparam ID_W = `ATQ_TW_ID_W;
  localparam ROLE_W = `ATQ_ROLE_W;
  localparam DEPTH = `ATQ_SE_QUEUE_DEPTH;
  localparam SPACE_W = $clog2(DEPTH + 1);
  localparam SLOT_CYCLES = `ATQ_SLOT_CYCLES;
  localparam LAST_PHASE = SLOT_CYCLES - 1;
  localparam [SLOT_CYCLES-1:0] PHASE_FIRST = 1;
  localparam [`ATQ_PHASE_W-1:0] LAST_CODE = SLOT_CYCLES - 1;

  // --------------------------------------------------------------------------
  // Slot phase
  // --------------------------------------------------------------------------
  // The phase of the next cycle is decoded from the inputs and registered
  // here and in each queue, so that the copies equal slot_phase in every
  // cycle and the input nets drive only this decode.
  reg     [SLOT_CYCLES-1:0] phase_ahead;
  reg     [SLOT_CYCLES-1:0] phase_reg;
  integer                   phase_index;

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
      if (rst) phase_reg <= PHASE_FIRST;
      else phase_reg <= phase_ahead;
    end

  wire                     phase_start = phase_reg[0];
  wire                     slot_end = phase_reg[LAST_PHASE];

  // --------------------------------------------------------------------------
  // Input queues
  // --------------------------------------------------------------------------
  wire [              1:0] queue_offer_valid                [0:1];
  wire [      2*AGE_W-1:0] queue_offer_count                [0:1];
  wire [4*`ATQ_PAIR_W-1:0] queue_offer_pair                 [0:1];
  wire [              1:0] queue_offer_paired               [0:1];
  wire [              1:0] queue_drop                       [0:1];
  wire [              1:0] queue_send_paired                [0:1];
  wire [4*`ATQ_PAIR_W-1:0] queue_send_pair                  [0:1];
  wire [     2*BEAT_W-1:0] queue_data                       [0:1];
  wire [       2*SB_W-1:0] queue_sb                         [0:1];
  wire [              1:0] queue_busy;
  wire [              1:0] queue_send                       [0:1];
  wire [              1:0] queue_lose                       [0:1];

  atq_se_queue #(
      .ROUTE_BIT(ROUTE_BIT)
  ) u_queue0 (
      .clk         (clk),
      .rst         (rst),
      .phase_ahead (phase_ahead),
      .s_valid     (s0_valid),
      .s_data      (s0_data),
      .s_sb        (s0_sb),
      .s_credit    (s0_credit),
      .sb_cor      (sb_cor[0]),
      .sb_unc      (sb_unc[0]),
      .offer_valid (queue_offer_valid[0]),
      .offer_count (queue_offer_count[0]),
      .offer_pair  (queue_offer_pair[0]),
      .offer_paired(queue_offer_paired[0]),
      .send        (queue_send[0]),
      .lose        (queue_lose[0]),
      .drop        (queue_drop[0]),
      .send_paired (queue_send_paired[0]),
      .send_pair   (queue_send_pair[0]),
      .m_data      (queue_data[0]),
      .m_sb        (queue_sb[0]),
      .busy        (queue_busy[0])
  );

  atq_se_queue #(
      .ROUTE_BIT(ROUTE_BIT)
  ) u_queue1 (
      .clk         (clk),
      .rst         (rst),
      .phase_ahead (phase_ahead),
      .s_valid     (s1_valid),
      .s_data      (s1_data),
      .s_sb        (s1_sb),
      .s_credit    (s1_credit),
      .sb_cor      (sb_cor[1]),
      .sb_unc      (sb_unc[1]),
      .offer_valid (queue_offer_valid[1]),
      .offer_count (queue_offer_count[1]),
      .offer_pair  (queue_offer_pair[1]),
      .offer_paired(queue_offer_paired[1]),
      .send        (queue_send[1]),
      .lose        (queue_lose[1]),
      .drop        (queue_drop[1]),
      .send_paired (queue_send_paired[1]),
      .send_pair   (queue_send_pair[1]),
      .m_data      (queue_data[1]),
      .m_sb        (queue_sb[1]),
      .busy        (queue_busy[1])
  );

  // --------------------------------------------------------------------------
  // Offers to the twin unit
  // --------------------------------------------------------------------------
  // A paired offer with the lag mark is dropped at the end of the slot and
  // takes no part in the decision.
  wire [3:0] lag_mark;
  wire [3:0] lag_drop;

  genvar offer;
  generate
    for (offer = 0; offer < 4; offer = offer + 1) begin : g_offer
      assign offer_valid[offer]            = queue_offer_valid[offer/2][offer%2];
      assign tw_offer_paired[offer]        = queue_offer_paired[offer/2][offer%2];
      assign tw_offer_id[offer*ID_W+:ID_W] = queue_offer_pair[offer/2][(offer%2)*ID_W+:ID_W];
      assign lag_mark[offer]               = tw_offer_paired[offer] && tw_offer_lag[offer];
      assign lag_drop[offer]               = slot_end && lag_mark[offer];
    end
  endgenerate

  assign queue_drop[0] = lag_drop[1:0];
  assign queue_drop[1] = lag_drop[3:2];

  // --------------------------------------------------------------------------
  // Drop reports
  // --------------------------------------------------------------------------
  reg [       3:0] drop_valid_reg;
  reg [       3:0] drop_valid_next;
  reg [4*ID_W-1:0] drop_id_reg;
  reg [4*ID_W-1:0] drop_id_next;

  always @* begin
    drop_valid_next = slot_end ? lag_drop : 4'b0000;
    drop_id_next    = slot_end ? tw_offer_id : drop_id_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      drop_valid_reg <= 4'b0000;
      drop_id_reg    <= {4 * ID_W{1'b0}};
    end else begin
      drop_valid_reg <= drop_valid_next;
      drop_id_reg    <= drop_id_next;
    end
  end

  assign tw_drop_valid = drop_valid_reg;
  assign tw_drop_id    = drop_id_reg;

  // --------------------------------------------------------------------------
  // Output arbitration
  // --------------------------------------------------------------------------
  reg  [2*SPACE_W-1:0] space_reg;
  reg  [2*SPACE_W-1:0] space_next;
  reg  [          1:0] out_valid_reg;
  reg  [          1:0] out_valid_next;
  reg  [          1:0] out_queue_reg;
  reg  [          1:0] out_queue_next;

  wire [          1:0] m_credit = {m1_credit, m0_credit};
  wire [          1:0] has_space;
  wire [          1:0] win                               [0:1];
  wire [          1:0] lose                              [0:1];

  genvar out;
  generate
    for (out = 0; out < 2; out = out + 1) begin : g_out
      // The last stage feeds an outlet, which never runs out of space
      assign has_space[out] = (LAST != 0) || (space_reg[out*SPACE_W+:SPACE_W] != {SPACE_W{1'b0}});

      atq_se_arb u_arb (
          .clk(clk),
          .rst(rst),
          .decide(slot_end && has_space[out]),
          .offer_valid({
            queue_offer_valid[1][out] && !lag_mark[2+out],
            queue_offer_valid[0][out] && !lag_mark[out]
          }),
          .offer_role({tw_offer_role[(2+out)*ROLE_W+:ROLE_W], tw_offer_role[out*ROLE_W+:ROLE_W]}),
          .offer_dist({tw_offer_dist[(2+out)*LAG_W+:LAG_W], tw_offer_dist[out*LAG_W+:LAG_W]}),
          .offer_count({
            queue_offer_count[1][out*AGE_W+:AGE_W], queue_offer_count[0][out*AGE_W+:AGE_W]
          }),
          .cfg_aging(cfg_aging),
          .win(win[out]),
          .lose(lose[out])
      );

      assign queue_send[0][out] = win[out][0];
      assign queue_send[1][out] = win[out][1];
      assign queue_lose[0][out] = lose[out][0];
      assign queue_lose[1][out] = lose[out][1];
    end
  endgenerate

  integer out_index;

  always @* begin
    space_next     = space_reg;
    out_valid_next = out_valid_reg;
    out_queue_next = out_queue_reg;
    for (out_index = 0; out_index < 2; out_index = out_index + 1) begin
      if (LAST == 0) begin
        space_next[out_index*SPACE_W+:SPACE_W] = space_reg[out_index*SPACE_W+:SPACE_W] +
            {{(SPACE_W - 1) {1'b0}}, m_credit[out_index]} - {{(SPACE_W - 1) {1'b0}}, |win[out_index]};
      end
      if (slot_end) begin
        out_valid_next[out_index] = |win[out_index];
        out_queue_next[out_index] = win[out_index][1];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      space_reg     <= {2{DEPTH[SPACE_W-1:0]}};
      out_valid_reg <= 2'b00;
      out_queue_reg <= 2'b00;
    end else begin
      space_reg     <= space_next;
      out_valid_reg <= out_valid_next;
      out_queue_reg <= out_queue_next;
    end
  end

  // --------------------------------------------------------------------------
  // Output links
  // --------------------------------------------------------------------------
  assign m0_valid = out_valid_reg[0];
  assign m0_data  = queue_data[out_queue_reg[0]][0+:BEAT_W];
  assign m0_sb    = queue_sb[out_queue_reg[0]][0+:SB_W];
  assign m1_valid = out_valid_reg[1];
  assign m1_data  = queue_data[out_queue_reg[1]][BEAT_W+:BEAT_W];
  assign m1_sb    = queue_sb[out_queue_reg[1]][SB_W+:SB_W];

  // --------------------------------------------------------------------------
  // Move reports
  // --------------------------------------------------------------------------
  // The last stage reports no move, because the copy keeps its position
  // until the outlet verdict.
  generate
    for (out = 0; out < 2; out = out + 1) begin : g_move
      assign tw_move_valid[out] = (LAST == 0) && phase_start && out_valid_reg[out] &&
          queue_send_paired[out_queue_reg[out]][out];
      assign tw_move_id[out*ID_W+:ID_W] = queue_send_pair[out_queue_reg[out]][out*ID_W+:ID_W];
    end
  endgenerate

  assign empty = !(|queue_busy) && !s0_valid && !s1_valid;

endmodule
