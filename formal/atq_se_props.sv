// ============================================================================
// atq_se_props.sv : formal harness for one switch element
// ============================================================================
`include "atq_defs.vh"

module atq_se_props #(
    parameter LAST = 0
) (
    input wire                      clk,
    input wire                      rst,
    input wire [               1:0] in_request,
    input wire [   `ATQ_BEAT_W-1:0] in_data0,
    input wire [   `ATQ_BEAT_W-1:0] in_data1,
    input wire [`ATQ_SB_CODE_W-1:0] in_sb0,
    input wire [`ATQ_SB_CODE_W-1:0] in_sb1,
    input wire [               1:0] out_free,
    input wire [    `ATQ_AGE_W-1:0] aging,
    input wire [           4*2-1:0] role,
    input wire [  4*`ATQ_LAG_W-1:0] distance,
    input wire [               3:0] lag
);

  localparam DEPTH = `ATQ_SE_QUEUE_DEPTH;
  localparam SB_W = `ATQ_SB_CODE_W;
  localparam AGE_W = `ATQ_AGE_W;
  localparam [`ATQ_PHASE_W-1:0] LAST_PHASE = `ATQ_SLOT_CYCLES - 1;

  // --------------------------------------------------------------------------
  // Reset and slot timing
  // --------------------------------------------------------------------------
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire [`ATQ_PHASE_W-1:0] slot_phase;
  wire                    slot_start;

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count()
  );

  wire              slot_end = slot_phase == LAST_PHASE;

  // --------------------------------------------------------------------------
  // Upstream senders
  // --------------------------------------------------------------------------
  // Each input is driven by a sender that keeps its own credit counter and
  // holds valid for the whole slot. The sideband is left free on every beat,
  // because the element reads it with the header only.
  reg  [       5:0] upstream_reg;
  reg  [       1:0] in_valid_reg;
  wire [       1:0] s_credit;
  wire [       1:0] in_header;
  wire [       1:0] s_valid;
  wire [2*SB_W-1:0] s_sb;

  assign in_header[0] = slot_start && in_request[0] && (upstream_reg[2:0] != 3'd0);
  assign in_header[1] = slot_start && in_request[1] && (upstream_reg[5:3] != 3'd0);
  assign s_valid      = slot_start ? in_header : in_valid_reg;
  assign s_sb         = {in_sb1, in_sb0};

  always @(posedge clk) begin
    if (rst) begin
      upstream_reg <= {2{DEPTH[2:0]}};
      in_valid_reg <= 2'b00;
    end else begin
      upstream_reg[2:0] <= upstream_reg[2:0] - {2'd0, in_header[0]} + {2'd0, s_credit[0]};
      upstream_reg[5:3] <= upstream_reg[5:3] - {2'd0, in_header[1]} + {2'd0, s_credit[1]};
      in_valid_reg      <= s_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Element under proof
  // --------------------------------------------------------------------------
  wire [1:0] m_valid;
  wire [1:0] m_credit;
  wire [3:0] offer_valid;

  atq_se #(
      .STAGE (0),
      .STAGES(2),
      .LAST  (LAST)
  ) u_se (
      .clk            (clk),
      .rst            (rst),
      .slot_phase     (slot_phase),
      .slot_start     (slot_start),
      .s0_valid       (s_valid[0]),
      .s0_data        (in_data0),
      .s0_sb          (s_sb[0+:SB_W]),
      .s0_credit      (s_credit[0]),
      .s1_valid       (s_valid[1]),
      .s1_data        (in_data1),
      .s1_sb          (s_sb[SB_W+:SB_W]),
      .s1_credit      (s_credit[1]),
      .m0_valid       (m_valid[0]),
      .m0_data        (),
      .m0_sb          (),
      .m0_credit      (m_credit[0]),
      .m1_valid       (m_valid[1]),
      .m1_data        (),
      .m1_sb          (),
      .m1_credit      (m_credit[1]),
      .cfg_aging      (aging),
      .offer_valid    (offer_valid),
      .tw_offer_paired(),
      .tw_offer_id    (),
      .tw_offer_role  (role),
      .tw_offer_dist  (distance),
      .tw_offer_lag   (lag),
      .tw_move_valid  (),
      .tw_move_id     (),
      .tw_drop_valid  (),
      .tw_drop_id     (),
      .sb_cor         (),
      .sb_unc         (),
      .empty          ()
  );

  // --------------------------------------------------------------------------
  // Downstream queues
  // --------------------------------------------------------------------------
  // A downstream queue returns a place only for a cell whose header it has
  // already taken. The outlets of the last stage return none.
  reg  [5:0] downstream_reg;
  wire [1:0] out_header = m_valid & {2{slot_start}};

  assign m_credit[0] = (LAST == 0) && out_free[0] && (downstream_reg[2:0] != 3'd0);
  assign m_credit[1] = (LAST == 0) && out_free[1] && (downstream_reg[5:3] != 3'd0);

  always @(posedge clk) begin
    if (rst) begin
      downstream_reg <= 6'd0;
    end else begin
      downstream_reg[2:0] <= downstream_reg[2:0] + {2'd0, out_header[0]} - {2'd0, m_credit[0]};
      downstream_reg[5:3] <= downstream_reg[5:3] + {2'd0, out_header[1]} - {2'd0, m_credit[1]};
    end
  end

  // --------------------------------------------------------------------------
  // Input assumptions
  // --------------------------------------------------------------------------
  reg [AGE_W-1:0] aging_reg;

  always @(posedge clk) aging_reg <= aging;

  // Any aging limit. A nonzero limit may change to any other nonzero value in
  // any cycle, as AGING writes do. Zero is held from the first cycle after
  // reset, because the AGING register rejects it and the element never sees a
  // change to or from zero.
  always @* begin
    assume (rst == !started_reg);
    if (started_reg)
      assume (aging == aging_reg || (aging != {AGE_W{1'b0}} && aging_reg != {AGE_W{1'b0}}));
  end

  // --------------------------------------------------------------------------
  // Cell count
  // --------------------------------------------------------------------------
  // Roles, distances and lag marks are free at every cycle. A lag drop is a
  // legal exit, counted with the departures.
  wire [3:0] q0_valid = u_se.u_queue0.valid_reg;
  wire [3:0] q1_valid = u_se.u_queue1.valid_reg;
  wire [3:0] q0_held = q0_valid & ~(u_se.u_queue0.sending &{4{!slot_start}});
  wire [3:0] q1_held = q1_valid & ~(u_se.u_queue1.sending &{4{!slot_start}});

  function [3:0] ones;
    input [3:0] bits;
    begin
      ones = {3'd0, bits[0]} + {3'd0, bits[1]} + {3'd0, bits[2]} + {3'd0, bits[3]};
    end
  endfunction

  wire [3:0] occupancy = ones(q0_held) + ones(q1_held);

  reg  [3:0] inside_reg;

  always @(posedge clk) begin
    if (rst) inside_reg <= 4'd0;
    else
      inside_reg <= inside_reg + {3'd0, in_header[0]} + {3'd0, in_header[1]} -
          {3'd0, out_header[0]} - {3'd0, out_header[1]} - ones(
          u_se.lag_drop
      );
  end

  // --------------------------------------------------------------------------
  // Wait per offer
  // --------------------------------------------------------------------------
  // Losses of the offered cell in decisions where its output had space. Each
  // loss is held to max(aging, 1) of the decision that made it, kept in the
  // limit of the offer. Under a held limit an offered cell therefore loses at
  // most max(aging, 1) decisions and wins the next, and a lowered limit at or
  // below its count makes it win the next decision with space.
  wire [3:0] taken = {u_se.queue_send[1], u_se.queue_send[0]};
  wire [3:0] dropped = u_se.lag_drop;
  wire [1:0] has_space = u_se.has_space;

  localparam WAIT_W = AGE_W + 1;

  wire [WAIT_W-1:0] limit = (aging == {AGE_W{1'b0}}) ? 1 : {1'b0, aging};

  genvar offer;
  generate
    for (offer = 0; offer < 4; offer = offer + 1) begin : g_wait
      reg [WAIT_W-1:0] wait_reg;
      reg [WAIT_W-1:0] limit_reg;

      always @(posedge clk) begin
        if (rst) begin
          wait_reg  <= {WAIT_W{1'b0}};
          limit_reg <= 1;
        end else if (slot_end) begin
          if (!offer_valid[offer] || taken[offer] || dropped[offer]) begin
            wait_reg  <= {WAIT_W{1'b0}};
            limit_reg <= 1;
          end else if (has_space[offer%2]) begin
            wait_reg  <= wait_reg + 1'b1;
            limit_reg <= limit;
          end
        end
      end

      a_wait_bound :
      assert property (@(posedge clk) rst || wait_reg <= limit_reg);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Link protocol
  // --------------------------------------------------------------------------
  reg [1:0] m_valid_reg;

  always @(posedge clk) m_valid_reg <= m_valid;

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_cells_conserved :
  assert property (@(posedge clk) rst || inside_reg == occupancy);

  a_queue_depth :
  assert property (@(posedge clk) rst || (ones(q0_valid) <= DEPTH && ones(q1_valid) <= DEPTH));

  a_arrival_has_place0 :
  assert property (@(posedge clk) rst || !in_header[0] || q0_valid != 4'hf);

  a_arrival_has_place1 :
  assert property (@(posedge clk) rst || !in_header[1] || q1_valid != 4'hf);

  a_out_valid_whole_slot :
  assert property (@(posedge clk) rst || slot_start || m_valid == m_valid_reg);

  a_send_with_space0 :
  assert property (@(posedge clk) rst || LAST != 0 || !out_header[0] || downstream_reg[2:0] < DEPTH);

  a_send_with_space1 :
  assert property (@(posedge clk) rst || LAST != 0 || !out_header[1] || downstream_reg[5:3] < DEPTH);

  a_credit_to_sender0 :
  assert property (@(posedge clk) rst || upstream_reg[2:0] <= DEPTH);

  a_credit_to_sender1 :
  assert property (@(posedge clk) rst || upstream_reg[5:3] <= DEPTH);

  // A lag drop frees exactly the place of its own offer, which is not sent
  wire [3:0] drop_place0 = u_se.u_queue0.drop_place;
  wire [3:0] drop_place1 = u_se.u_queue1.drop_place;

  a_drop_frees_one_place0 :
  assert property (@(posedge clk) rst || (ones(
      drop_place0
  ) == ones(
      {2'b00, dropped[1:0]}
  ) && (drop_place0 & ~q0_valid) == 4'd0 && (dropped[1:0] & taken[1:0]) == 2'b00));

  a_drop_frees_one_place1 :
  assert property (@(posedge clk) rst || (ones(
      drop_place1
  ) == ones(
      {2'b00, dropped[3:2]}
  ) && (drop_place1 & ~q1_valid) == 4'd0 && (dropped[3:2] & taken[3:2]) == 2'b00));

  // --------------------------------------------------------------------------
  // Strengthening invariants
  // --------------------------------------------------------------------------
  // Reachable-state facts that let k-induction close. They are proved along
  // with the properties.
  localparam PLACES = DEPTH;
  localparam SPACE_W = 3;

  wire [2*PLACES-1:0] place_valid = {q1_valid, q0_valid};
  wire [2*PLACES-1:0] place_route = {u_se.u_queue1.route_reg, u_se.u_queue0.route_reg};
  wire [2*PLACES*PLACES-1:0] place_older = {u_se.u_queue1.older_reg, u_se.u_queue0.older_reg};
  wire [2*PLACES*AGE_W-1:0] place_count = {u_se.u_queue1.count_reg, u_se.u_queue0.count_reg};
  wire [3:0] send_valid = {u_se.u_queue1.send_valid_reg, u_se.u_queue0.send_valid_reg};
  wire [7:0] send_place = {u_se.u_queue1.send_place_reg, u_se.u_queue0.send_place_reg};
  wire [3:0] oldest_valid = {u_se.u_queue1.oldest_valid, u_se.u_queue0.oldest_valid};
  wire [7:0] oldest_place = {u_se.u_queue1.oldest_place, u_se.u_queue0.oldest_place};
  wire [1:0] credit_now = {u_se.u_queue1.credit_reg, u_se.u_queue0.credit_reg};
  wire [3:0] credit_owed = {u_se.u_queue1.credit_owed_reg, u_se.u_queue0.credit_owed_reg};
  wire [1:0] out_valid = u_se.out_valid_reg;
  wire [1:0] out_queue = u_se.out_queue_reg;
  wire [2*SPACE_W-1:0] space = u_se.space_reg;
  wire [1:0] tie_winner = {u_se.g_out[1].u_arb.tie_winner_reg, u_se.g_out[0].u_arb.tie_winner_reg};

  wire [1:0] queue_ok;

  function transitive;
    input [DEPTH-1:0] valid;
    input [DEPTH*DEPTH-1:0] older;
    integer a;
    integer b;
    integer c;
    begin
      transitive = 1'b1;
      for (a = 0; a < DEPTH; a = a + 1)
      for (b = 0; b < DEPTH; b = b + 1)
      for (c = 0; c < DEPTH; c = c + 1)
      if (valid[a] && valid[b] && valid[c] && older[a*DEPTH+b] && older[b*DEPTH+c] &&
                !older[a*DEPTH+c])
        transitive = 1'b0;
    end
  endfunction
  wire [1:0] output_ok;
  // The element and each queue keep a one-hot copy of the phase, and each
  // place one more for its reads
  wire [`ATQ_SLOT_CYCLES-1:0] phase_hot = {{(`ATQ_SLOT_CYCLES - 1) {1'b0}}, 1'b1} << slot_phase;
  wire       phase_ok = slot_phase <= LAST_PHASE && u_se.phase_reg == phase_hot &&
      u_se.u_queue0.phase_reg == phase_hot && u_se.u_queue1.phase_reg == phase_hot &&
      u_se.u_queue0.read_phase_reg == {DEPTH{phase_hot}} &&
      u_se.u_queue1.read_phase_reg == {DEPTH{phase_hot}};

  genvar queue;
  genvar side;
  genvar place;
  genvar other;
  generate
    for (queue = 0; queue < 2; queue = queue + 1) begin : g_queue_inv
      wire [       PLACES-1:0] valid = place_valid[queue*PLACES+:PLACES];
      wire [       PLACES-1:0] route = place_route[queue*PLACES+:PLACES];
      wire [PLACES*PLACES-1:0] older = place_older[queue*PLACES*PLACES+:PLACES*PLACES];
      wire [ PLACES*AGE_W-1:0] count = place_count[queue*PLACES*AGE_W+:PLACES*AGE_W];
      wire [PLACES*PLACES-1:0] order_ok;
      wire [       PLACES-1:0] count_ok;
      wire [              1:0] send_ok;
      wire [              2:0] upstream = upstream_reg[queue*3+:3];

      for (place = 0; place < PLACES; place = place + 1) begin : g_place
        wire is_offered = oldest_valid[queue*2+route[place]] &&
            oldest_place[(queue*2+route[place])*2+:2] == place;

        assign count_ok[place] = !valid[place] || is_offered ||
            count[place*AGE_W+:AGE_W] == {AGE_W{1'b0}};

        for (other = 0; other < PLACES; other = other + 1) begin : g_other
          if (other == place) begin : g_self
            assign order_ok[place*PLACES+other] = !valid[place] || !older[place*PLACES+place];
          end else begin : g_pair
            wire a_before_b = older[place*PLACES+other];
            wire b_before_a = older[other*PLACES+place];
            assign order_ok[place*PLACES+other] = !valid[place] || !valid[other] ||
                (a_before_b != b_before_a);
          end
        end
      end

      for (side = 0; side < 2; side = side + 1) begin : g_send
        wire [1:0] at = send_place[(queue*2+side)*2+:2];
        assign send_ok[side] = !send_valid[queue*2+side] ||
            (valid[at] && route[at] == side && out_valid[side] && out_queue[side] == queue);
      end

      assign queue_ok[queue] = order_ok == {PLACES * PLACES{1'b1}} && transitive(
          valid, older
      ) && count_ok == {PLACES{1'b1}} && send_ok == 2'b11 && ({1'b0, upstream} + {1'b0, ones(
          valid
      )} + {3'd0, credit_now[queue]} + {2'd0, credit_owed[queue*2+:2]}) == DEPTH &&
          ({1'b0, credit_owed[queue*2+:2]} + slot_phase <= 3'd3 ||
           credit_owed[queue*2+:2] == 2'd0) && (!credit_now[queue] || slot_phase <= 3'd3) &&
          (credit_now[queue] || credit_owed[queue*2+:2] == 2'd0);
    end

    for (side = 0; side < 2; side = side + 1) begin : g_output_inv
      wire [ AGE_W-1:0] count0 = u_se.u_queue0.count_reg[oldest_place[side*2+:2]*AGE_W+:AGE_W];
      wire [ AGE_W-1:0] count1 = u_se.u_queue1.count_reg[oldest_place[(2+side)*2+:2]*AGE_W+:AGE_W];
      wire              offer0 = oldest_valid[side];
      wire              offer1 = oldest_valid[2+side];
      wire [WAIT_W-1:0] wait0 = g_wait[side].wait_reg;
      wire [WAIT_W-1:0] wait1 = g_wait[2+side].wait_reg;
      wire [WAIT_W-1:0] limit0 = g_wait[side].limit_reg;
      wire [WAIT_W-1:0] limit1 = g_wait[2+side].limit_reg;
      wire [       2:0] down = downstream_reg[side*3+:3];

      assign output_ok[side] =
          (!out_valid[side] || send_valid[out_queue[side]*2+side]) &&
          (!offer0 || ({1'b0, count0} == wait0 && wait0 <= limit0)) &&
          (!offer1 || ({1'b0, count1} == wait1 && wait1 <= limit1)) &&
          (offer0 || wait0 == {WAIT_W{1'b0}}) &&
          (offer1 || wait1 == {WAIT_W{1'b0}}) &&
          !(offer0 && offer1 && count0 != {AGE_W{1'b0}} && count1 != {AGE_W{1'b0}}) &&
          (aging != {AGE_W{1'b0}} || !offer0 || count0 == {AGE_W{1'b0}} || !tie_winner[side]) &&
          (aging != {AGE_W{1'b0}} || !offer1 || count1 == {AGE_W{1'b0}} || tie_winner[side]) &&
          (LAST != 0 || ({3'd0, space[side*SPACE_W+:SPACE_W]} + {3'd0, down} +
            {5'd0, slot_start && out_valid[side]}) == DEPTH);
    end
  endgenerate

  a_phase_range :
  assert property (@(posedge clk) rst || phase_ok);

  a_queue_state :
  assert property (@(posedge clk) rst || queue_ok == 2'b11);

  a_output_state :
  assert property (@(posedge clk) rst || output_ok == 2'b11);

endmodule
