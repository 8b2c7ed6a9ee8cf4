// ============================================================================
// atq_se_miter.sv : switch element against a mutated copy
// ============================================================================
`include "atq_defs.vh"

module atq_se_miter #(
    parameter LAST       = 0,
    parameter INVARIANTS = 1
) (
    input wire                        clk,
    input wire                        rst,
    input wire [                 1:0] s_valid,
    input wire [   2*`ATQ_BEAT_W-1:0] s_data,
    input wire [2*`ATQ_SB_CODE_W-1:0] s_sb,
    input wire [                 1:0] m_credit,
    input wire [      `ATQ_AGE_W-1:0] aging,
    input wire [   4*`ATQ_ROLE_W-1:0] role,
    input wire [    4*`ATQ_LAG_W-1:0] distance,
    input wire [                 3:0] lag
);

  localparam DEPTH = `ATQ_SE_QUEUE_DEPTH;
  localparam BEAT_W = `ATQ_BEAT_W;
  localparam SB_W = `ATQ_SB_CODE_W;
  localparam ID_W = `ATQ_TW_ID_W;
  localparam PAIR_W = `ATQ_PAIR_W;
  localparam AGE_W = `ATQ_AGE_W;
  localparam BEATS = `ATQ_CELL_BEATS;

  // --------------------------------------------------------------------------
  // Reset and slot timing
  // --------------------------------------------------------------------------
  reg started_reg = 1'b0;
  reg settled_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    settled_reg <= started_reg;
  end

  wire [`ATQ_PHASE_W-1:0] slot_phase;
  wire                    slot_start;

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count()
  );

  // --------------------------------------------------------------------------
  // Elements
  // --------------------------------------------------------------------------
  localparam OUT_W = 2 + 2 * (1 + BEAT_W + SB_W) + 4 + 4 + 4 * ID_W + 2 + 2 * ID_W + 4 + 4 * ID_W +
      2 + 2 + 1;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] gate_out;

  atq_se #(
      .STAGE (0),
      .STAGES(2),
      .LAST  (LAST)
  ) u_gold (
      .clk            (clk),
      .rst            (rst),
      .slot_phase     (slot_phase),
      .slot_start     (slot_start),
      .s0_valid       (s_valid[0]),
      .s0_data        (s_data[0+:BEAT_W]),
      .s0_sb          (s_sb[0+:SB_W]),
      .s0_credit      (gold_out[0]),
      .s1_valid       (s_valid[1]),
      .s1_data        (s_data[BEAT_W+:BEAT_W]),
      .s1_sb          (s_sb[SB_W+:SB_W]),
      .s1_credit      (gold_out[1]),
      .m0_valid       (gold_out[2]),
      .m0_data        (gold_out[3+:BEAT_W]),
      .m0_sb          (gold_out[3+BEAT_W+:SB_W]),
      .m0_credit      (m_credit[0]),
      .m1_valid       (gold_out[3+BEAT_W+SB_W]),
      .m1_data        (gold_out[4+BEAT_W+SB_W+:BEAT_W]),
      .m1_sb          (gold_out[4+2*BEAT_W+SB_W+:SB_W]),
      .m1_credit      (m_credit[1]),
      .cfg_aging      (aging),
      .offer_valid    (gold_out[4+2*BEAT_W+2*SB_W+:4]),
      .tw_offer_paired(gold_out[8+2*BEAT_W+2*SB_W+:4]),
      .tw_offer_id    (gold_out[12+2*BEAT_W+2*SB_W+:4*ID_W]),
      .tw_offer_role  (role),
      .tw_offer_dist  (distance),
      .tw_offer_lag   (lag),
      .tw_move_valid  (gold_out[12+2*BEAT_W+2*SB_W+4*ID_W+:2]),
      .tw_move_id     (gold_out[14+2*BEAT_W+2*SB_W+4*ID_W+:2*ID_W]),
      .tw_drop_valid  (gold_out[14+2*BEAT_W+2*SB_W+6*ID_W+:4]),
      .tw_drop_id     (gold_out[18+2*BEAT_W+2*SB_W+6*ID_W+:4*ID_W]),
      .sb_cor         (gold_out[18+2*BEAT_W+2*SB_W+10*ID_W+:2]),
      .sb_unc         (gold_out[20+2*BEAT_W+2*SB_W+10*ID_W+:2]),
      .empty          (gold_out[22+2*BEAT_W+2*SB_W+10*ID_W])
  );

  atq_se_gate #(
      .STAGE (0),
      .STAGES(2),
      .LAST  (LAST)
  ) u_gate (
      .clk            (clk),
      .rst            (rst),
      .slot_phase     (slot_phase),
      .slot_start     (slot_start),
      .s0_valid       (s_valid[0]),
      .s0_data        (s_data[0+:BEAT_W]),
      .s0_sb          (s_sb[0+:SB_W]),
      .s0_credit      (gate_out[0]),
      .s1_valid       (s_valid[1]),
      .s1_data        (s_data[BEAT_W+:BEAT_W]),
      .s1_sb          (s_sb[SB_W+:SB_W]),
      .s1_credit      (gate_out[1]),
      .m0_valid       (gate_out[2]),
      .m0_data        (gate_out[3+:BEAT_W]),
      .m0_sb          (gate_out[3+BEAT_W+:SB_W]),
      .m0_credit      (m_credit[0]),
      .m1_valid       (gate_out[3+BEAT_W+SB_W]),
      .m1_data        (gate_out[4+BEAT_W+SB_W+:BEAT_W]),
      .m1_sb          (gate_out[4+2*BEAT_W+SB_W+:SB_W]),
      .m1_credit      (m_credit[1]),
      .cfg_aging      (aging),
      .offer_valid    (gate_out[4+2*BEAT_W+2*SB_W+:4]),
      .tw_offer_paired(gate_out[8+2*BEAT_W+2*SB_W+:4]),
      .tw_offer_id    (gate_out[12+2*BEAT_W+2*SB_W+:4*ID_W]),
      .tw_offer_role  (role),
      .tw_offer_dist  (distance),
      .tw_offer_lag   (lag),
      .tw_move_valid  (gate_out[12+2*BEAT_W+2*SB_W+4*ID_W+:2]),
      .tw_move_id     (gate_out[14+2*BEAT_W+2*SB_W+4*ID_W+:2*ID_W]),
      .tw_drop_valid  (gate_out[14+2*BEAT_W+2*SB_W+6*ID_W+:4]),
      .tw_drop_id     (gate_out[18+2*BEAT_W+2*SB_W+6*ID_W+:4*ID_W]),
      .sb_cor         (gate_out[18+2*BEAT_W+2*SB_W+10*ID_W+:2]),
      .sb_unc         (gate_out[20+2*BEAT_W+2*SB_W+10*ID_W+:2]),
      .empty          (gate_out[22+2*BEAT_W+2*SB_W+10*ID_W])
  );

  // --------------------------------------------------------------------------
  // Upstream credit rule
  // --------------------------------------------------------------------------
  // A sender holds four credits after reset, spends one per header and gets
  // one back per credit pulse. It sends a header only while it holds one.
  reg  [5:0] upstream_reg;
  wire [1:0] in_header = s_valid & {2{slot_start}};
  wire [1:0] s_credit = gold_out[1:0];

  always @(posedge clk) begin
    if (rst) begin
      upstream_reg <= {2{DEPTH[2:0]}};
    end else begin
      upstream_reg[2:0] <= upstream_reg[2:0] - {2'd0, in_header[0]} + {2'd0, s_credit[0]};
      upstream_reg[5:3] <= upstream_reg[5:3] - {2'd0, in_header[1]} + {2'd0, s_credit[1]};
    end
  end

  always @* begin
    assume (rst == !started_reg);
    if (!rst) assume (!in_header[0] || upstream_reg[2:0] != 3'd0);
    if (!rst) assume (!in_header[1] || upstream_reg[5:3] != 3'd0);
  end

  // --------------------------------------------------------------------------
  // Common power-up contents
  // --------------------------------------------------------------------------
  // Cell storage has no reset, and the reset cycle can write it from control
  // state that is not reset yet. Both copies leave reset with the same
  // contents, so that a place not yet written reads alike in both.
  genvar place;
  genvar beat;
  generate
    for (place = 0; place < DEPTH; place = place + 1) begin : g_place
      for (beat = 0; beat < BEATS; beat = beat + 1) begin : g_beat
        wire [1:0] same = {
          u_gold.u_queue1.g_place[place].g_beat[beat].beat_reg ==
              u_gate.u_queue1.g_place[place].g_beat[beat].beat_reg,
          u_gold.u_queue0.g_place[place].g_beat[beat].beat_reg ==
              u_gate.u_queue0.g_place[place].g_beat[beat].beat_reg
        };

        always @* begin
          if (started_reg && !settled_reg) assume (same == 2'b11);
          if (INVARIANTS != 0 && settled_reg) a_same_storage : assert (same == 2'b11);
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Equal outputs
  // --------------------------------------------------------------------------
  wire [1:0] queue_gold_credit = {u_gold.u_queue1.s_credit, u_gold.u_queue0.s_credit};
  wire [1:0] queue_gate_credit = {u_gate.u_queue1.s_credit, u_gate.u_queue0.s_credit};
  wire [3:0] queue_gold_sb_flags = {
    u_gold.u_queue1.sb_cor, u_gold.u_queue1.sb_unc, u_gold.u_queue0.sb_cor, u_gold.u_queue0.sb_unc
  };
  wire [3:0] queue_gate_sb_flags = {
    u_gate.u_queue1.sb_cor, u_gate.u_queue1.sb_unc, u_gate.u_queue0.sb_cor, u_gate.u_queue0.sb_unc
  };
  wire [4+4*AGE_W-1:0] queue_gold_offer = {
    u_gold.u_queue1.offer_valid,
    u_gold.u_queue1.offer_count,
    u_gold.u_queue0.offer_valid,
    u_gold.u_queue0.offer_count
  };
  wire [4+4*AGE_W-1:0] queue_gate_offer = {
    u_gate.u_queue1.offer_valid,
    u_gate.u_queue1.offer_count,
    u_gate.u_queue0.offer_valid,
    u_gate.u_queue0.offer_count
  };
  wire [4+8*PAIR_W-1:0] queue_gold_pair = {
    u_gold.u_queue1.offer_paired,
    u_gold.u_queue1.offer_pair,
    u_gold.u_queue0.offer_paired,
    u_gold.u_queue0.offer_pair
  };
  wire [4+8*PAIR_W-1:0] queue_gate_pair = {
    u_gate.u_queue1.offer_paired,
    u_gate.u_queue1.offer_pair,
    u_gate.u_queue0.offer_paired,
    u_gate.u_queue0.offer_pair
  };
  wire [4+8*PAIR_W-1:0] queue_gold_send = {
    u_gold.u_queue1.send_paired,
    u_gold.u_queue1.send_pair,
    u_gold.u_queue0.send_paired,
    u_gold.u_queue0.send_pair
  };
  wire [4+8*PAIR_W-1:0] queue_gate_send = {
    u_gate.u_queue1.send_paired,
    u_gate.u_queue1.send_pair,
    u_gate.u_queue0.send_paired,
    u_gate.u_queue0.send_pair
  };
  wire [4*(BEAT_W+SB_W)-1:0] queue_gold_data = {
    u_gold.u_queue1.m_data, u_gold.u_queue1.m_sb, u_gold.u_queue0.m_data, u_gold.u_queue0.m_sb
  };
  wire [4*(BEAT_W+SB_W)-1:0] queue_gate_data = {
    u_gate.u_queue1.m_data, u_gate.u_queue1.m_sb, u_gate.u_queue0.m_data, u_gate.u_queue0.m_sb
  };
  wire [1:0] queue_gold_busy = {u_gold.u_queue1.busy, u_gold.u_queue0.busy};
  wire [1:0] queue_gate_busy = {u_gate.u_queue1.busy, u_gate.u_queue0.busy};

  always @* begin
    if (started_reg) begin
      a_element_outputs : assert (gold_out == gate_out);
      a_queue_credit : assert (queue_gold_credit == queue_gate_credit);
      a_queue_sb_flags : assert (queue_gold_sb_flags == queue_gate_sb_flags);
      a_queue_offer : assert (queue_gold_offer == queue_gate_offer);
      a_queue_pair : assert (queue_gold_pair == queue_gate_pair);
      a_queue_send : assert (queue_gold_send == queue_gate_send);
      a_queue_data : assert (queue_gold_data == queue_gate_data);
      a_queue_busy : assert (queue_gold_busy == queue_gate_busy);
    end
  end

  // --------------------------------------------------------------------------
  // Strengthening invariants
  // --------------------------------------------------------------------------
  // Both copies hold the same control state, and the gold queues keep the
  // credit count of the element proofs, which leaves a free place for every
  // header. They let k-induction close and are proved with the outputs.
  wire [`ATQ_SLOT_CYCLES-1:0] phase_hot = {{(`ATQ_SLOT_CYCLES - 1) {1'b0}}, 1'b1} << slot_phase;

  wire element_same =
      (u_gold.phase_reg == u_gate.phase_reg) &&
      (u_gold.drop_valid_reg == u_gate.drop_valid_reg) &&
      (u_gold.drop_id_reg == u_gate.drop_id_reg) &&
      (u_gold.space_reg == u_gate.space_reg) &&
      (u_gold.out_valid_reg == u_gate.out_valid_reg) &&
      (u_gold.out_queue_reg == u_gate.out_queue_reg) &&
      (u_gold.g_out[1].u_arb.tie_winner_reg == u_gate.g_out[1].u_arb.tie_winner_reg) &&
      (u_gold.g_out[0].u_arb.tie_winner_reg == u_gate.g_out[0].u_arb.tie_winner_reg);

  wire queue0_same =
      (u_gold.u_queue0.phase_reg == u_gate.u_queue0.phase_reg) &&
      (u_gold.u_queue0.read_phase_reg == u_gate.u_queue0.read_phase_reg) &&
      (u_gold.u_queue0.valid_reg == u_gate.u_queue0.valid_reg) &&
      (u_gold.u_queue0.route_reg == u_gate.u_queue0.route_reg) &&
      (u_gold.u_queue0.paired_reg == u_gate.u_queue0.paired_reg) &&
      (u_gold.u_queue0.older_reg == u_gate.u_queue0.older_reg) &&
      (u_gold.u_queue0.count_reg == u_gate.u_queue0.count_reg) &&
      (u_gold.u_queue0.sb_reg == u_gate.u_queue0.sb_reg) &&
      (u_gold.u_queue0.write_active_reg == u_gate.u_queue0.write_active_reg) &&
      (u_gold.u_queue0.write_place_reg == u_gate.u_queue0.write_place_reg) &&
      (u_gold.u_queue0.send_valid_reg == u_gate.u_queue0.send_valid_reg) &&
      (u_gold.u_queue0.send_place_reg == u_gate.u_queue0.send_place_reg) &&
      (u_gold.u_queue0.read_select_reg == u_gate.u_queue0.read_select_reg) &&
      (u_gold.u_queue0.credit_reg == u_gate.u_queue0.credit_reg) &&
      (u_gold.u_queue0.credit_owed_reg == u_gate.u_queue0.credit_owed_reg);

  wire queue1_same =
      (u_gold.u_queue1.phase_reg == u_gate.u_queue1.phase_reg) &&
      (u_gold.u_queue1.read_phase_reg == u_gate.u_queue1.read_phase_reg) &&
      (u_gold.u_queue1.valid_reg == u_gate.u_queue1.valid_reg) &&
      (u_gold.u_queue1.route_reg == u_gate.u_queue1.route_reg) &&
      (u_gold.u_queue1.paired_reg == u_gate.u_queue1.paired_reg) &&
      (u_gold.u_queue1.older_reg == u_gate.u_queue1.older_reg) &&
      (u_gold.u_queue1.count_reg == u_gate.u_queue1.count_reg) &&
      (u_gold.u_queue1.sb_reg == u_gate.u_queue1.sb_reg) &&
      (u_gold.u_queue1.write_active_reg == u_gate.u_queue1.write_active_reg) &&
      (u_gold.u_queue1.write_place_reg == u_gate.u_queue1.write_place_reg) &&
      (u_gold.u_queue1.send_valid_reg == u_gate.u_queue1.send_valid_reg) &&
      (u_gold.u_queue1.send_place_reg == u_gate.u_queue1.send_place_reg) &&
      (u_gold.u_queue1.read_select_reg == u_gate.u_queue1.read_select_reg) &&
      (u_gold.u_queue1.credit_reg == u_gate.u_queue1.credit_reg) &&
      (u_gold.u_queue1.credit_owed_reg == u_gate.u_queue1.credit_owed_reg);

  function [2:0] ones;
    input [3:0] bits;
    begin
      ones = {2'd0, bits[0]} + {2'd0, bits[1]} + {2'd0, bits[2]} + {2'd0, bits[3]};
    end
  endfunction

  // Credit count of one gold queue, as in the element proofs
  function credit_ok;
    input [2:0] upstream;
    input [DEPTH-1:0] valid;
    input [DEPTH-1:0] route;
    input credit;
    input [1:0] owed;
    input [1:0] send_valid;
    input [3:0] send_place;
    input [`ATQ_PHASE_W-1:0] phase;
    begin
      credit_ok = {1'b0, upstream} + {1'b0, ones(valid)} + {3'd0, credit} + {2'd0, owed} == DEPTH &&
          ({1'b0, owed} + phase <= 3'd3 || owed == 2'd0) && (!credit || phase <= 3'd3) &&
          (credit || owed == 2'd0) &&
          (!send_valid[0] || (valid[send_place[1:0]] && route[send_place[1:0]] == 1'b0)) &&
          (!send_valid[1] || (valid[send_place[3:2]] && route[send_place[3:2]] == 1'b1));
    end
  endfunction

  wire [1:0] queue_credit_ok = {
    credit_ok(
        upstream_reg[5:3],
        u_gold.u_queue1.valid_reg,
        u_gold.u_queue1.route_reg,
        u_gold.u_queue1.credit_reg,
        u_gold.u_queue1.credit_owed_reg,
        u_gold.u_queue1.send_valid_reg,
        u_gold.u_queue1.send_place_reg,
        slot_phase
    ),
    credit_ok(
        upstream_reg[2:0],
        u_gold.u_queue0.valid_reg,
        u_gold.u_queue0.route_reg,
        u_gold.u_queue0.credit_reg,
        u_gold.u_queue0.credit_owed_reg,
        u_gold.u_queue0.send_valid_reg,
        u_gold.u_queue0.send_place_reg,
        slot_phase
    )
  };

  wire phase_ok = slot_phase < `ATQ_SLOT_CYCLES && u_gold.phase_reg == phase_hot &&
      u_gold.u_queue0.phase_reg == phase_hot && u_gold.u_queue1.phase_reg == phase_hot;

  always @* begin
    if (INVARIANTS != 0 && started_reg) begin
      a_same_element_state : assert (element_same);
      a_same_queue_state : assert (queue0_same && queue1_same);
      a_phase : assert (phase_ok);
      a_credit_count : assert (queue_credit_ok == 2'b11);
    end
  end

endmodule
