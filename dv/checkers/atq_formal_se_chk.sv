// ============================================================================
// atq_formal_se_chk.sv : switch-element queue order and arrival checks
// ============================================================================
`include "atq_defs.vh"

module atq_formal_se_chk #(
    parameter LAST = 0
) (
    input logic                    clk,
    input logic                    rst,
    input logic [`ATQ_PHASE_W-1:0] slot_phase,
    input logic                    slot_start,
    input logic                    s0_valid,
    input logic                    s1_valid,
    input logic [             1:0] s_credit,
    input logic [             1:0] m_valid,
    input logic [             1:0] m_credit,
    input logic [  `ATQ_AGE_W-1:0] cfg_aging,
    input logic [             3:0] q0_sending,
    input logic [             3:0] q1_sending,
    input logic [             3:0] q0_drop_place,
    input logic [             3:0] q1_drop_place,
    input logic [             3:0] se_offer_valid,
    input logic [             3:0] taken,
    input logic [             3:0] lag_drop,
    input logic [             1:0] has_space,
    input logic [             3:0] q0_place_valid,
    input logic [             3:0] q1_place_valid,
    input logic [             3:0] q0_route,
    input logic [             3:0] q1_route,
    input logic [            15:0] q0_older,
    input logic [            15:0] q1_older,
    input logic [4*`ATQ_AGE_W-1:0] q0_count,
    input logic [4*`ATQ_AGE_W-1:0] q1_count,
    input logic [             1:0] q0_offer_valid,
    input logic [             1:0] q1_offer_valid,
    input logic [             3:0] q0_offer_place,
    input logic [             3:0] q1_offer_place
);

  localparam int PLACES = `ATQ_SE_QUEUE_DEPTH;
  localparam int AGE_W = `ATQ_AGE_W;
  localparam logic [`ATQ_PHASE_W-1:0] LAST_PHASE = `ATQ_SLOT_CYCLES - 1;

  wire [1:0][       PLACES-1:0] valid = {q1_place_valid, q0_place_valid};
  wire [1:0][       PLACES-1:0] route = {q1_route, q0_route};
  wire [1:0][PLACES*PLACES-1:0] older = {q1_older, q0_older};
  wire [1:0][ PLACES*AGE_W-1:0] count = {q1_count, q0_count};
  wire [1:0][              1:0] offer_valid = {q1_offer_valid, q0_offer_valid};
  wire [1:0][              3:0] offer_place = {q1_offer_place, q0_offer_place};
  wire [1:0]                    arrival = {s1_valid, s0_valid} & {2{slot_start}};
  wire [1:0]                    departure = m_valid & {2{slot_start}};
  wire                          slot_end = slot_phase == LAST_PHASE;

  // --------------------------------------------------------------------------
  // Arrival order and contention counters
  // --------------------------------------------------------------------------
  // The older matrix must stay a strict total order over the valid places,
  // and only the offered cell of an output may hold a nonzero counter.
  function automatic logic order_ok(logic [PLACES-1:0] held, logic [PLACES*PLACES-1:0] ahead);
    order_ok = 1'b1;
    for (int a = 0; a < PLACES; a++) begin
      for (int b = 0; b < PLACES; b++) begin
        if (held[a] && held[b] && a != b && ahead[a*PLACES+b] == ahead[b*PLACES+a]) order_ok = 1'b0;
        for (int c = 0; c < PLACES; c++) begin
          if (held[a] && held[b] && held[c] && ahead[a*PLACES+b] && ahead[b*PLACES+c] &&
              !ahead[a*PLACES+c])
            order_ok = 1'b0;
        end
      end
      if (held[a] && ahead[a*PLACES+a]) order_ok = 1'b0;
    end
  endfunction

  function automatic logic counts_ok(logic [PLACES-1:0] held, logic [PLACES-1:0] out,
                                     logic [PLACES*AGE_W-1:0] counter, logic [1:0] offered,
                                     logic [3:0] at);
    counts_ok = 1'b1;
    for (int p = 0; p < PLACES; p++) begin
      if (held[p] && !(offered[out[p]] && int'(at[out[p]*2+:2]) == p) &&
          counter[p*AGE_W+:AGE_W] != '0)
        counts_ok = 1'b0;
    end
  endfunction

  for (genvar queue = 0; queue < 2; queue++) begin : g_queue
    a_arrival_has_place :
    assert property (@(posedge clk) disable iff (rst)
        arrival[queue] |-> valid[queue] != {PLACES{1'b1}})
    else $error("queue %0d took a header with every place in use", queue);

    a_age_order :
    assert property (@(posedge clk) disable iff (rst) order_ok(valid[queue], older[queue]))
    else $error("queue %0d arrival order is not a total order", queue);

    a_count_on_offer_only :
    assert property (@(posedge clk) disable iff (rst) counts_ok(
        valid[queue], route[queue], count[queue], offer_valid[queue], offer_place[queue]
    ))
    else $error("queue %0d holds a contention count on a cell that is not offered", queue);
  end

  // --------------------------------------------------------------------------
  // Cell count
  // --------------------------------------------------------------------------
  // A place that is being sent counts as empty from the cycle after the
  // header left, and a lag drop leaves at the end of its slot.
  wire [PLACES-1:0] q0_held = q0_place_valid & ~(q0_sending &{PLACES{!slot_start}});
  wire [PLACES-1:0] q1_held = q1_place_valid & ~(q1_sending &{PLACES{!slot_start}});

  int               inside_reg;

  always_ff @(posedge clk) begin
    if (rst) inside_reg <= 0;
    else
      inside_reg <= inside_reg + $countones(arrival) - $countones(departure) - $countones(lag_drop);
  end

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (rst) inside_reg == $countones(
      q0_held
  ) + $countones(
      q1_held
  ))
  else
    $error(
        "element counts %0d cells and holds %0d",
        inside_reg,
        $countones(
            q0_held
        ) + $countones(
            q1_held
        )
    );

  a_queue_depth :
  assert property (@(posedge clk) disable iff (rst) $countones(
      q0_place_valid
  ) <= PLACES && $countones(
      q1_place_valid
  ) <= PLACES);

  // --------------------------------------------------------------------------
  // Links and credits
  // --------------------------------------------------------------------------
  int upstream_reg  [2];
  int downstream_reg[2];

  always_ff @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (rst) begin
        upstream_reg[side]   <= 0;
        downstream_reg[side] <= 0;
      end else begin
        upstream_reg[side] <= upstream_reg[side] + int'(arrival[side]) - int'(s_credit[side]);
        downstream_reg[side] <= downstream_reg[side] + int'(departure[side]) - int'(m_credit[side]);
      end
    end
  end

  a_out_valid_whole_slot :
  assert property (@(posedge clk) disable iff (rst) !slot_start |-> m_valid == $past(m_valid))
  else $error("output valid changed inside a slot");

  for (genvar side = 0; side < 2; side++) begin : g_link
    a_credit_to_sender :
    assert property (@(posedge clk) disable iff (rst) upstream_reg[side] >= 0)
    else $error("input %0d returned more credits than cells taken", side);

    if (LAST == 0) begin : g_inner
      a_send_with_space :
      assert property (@(posedge clk) disable iff (rst)
          departure[side] |-> downstream_reg[side] < PLACES)
      else $error("output %0d sent with %0d cells unreturned", side, downstream_reg[side]);
    end
  end

  // --------------------------------------------------------------------------
  // Lag drops
  // --------------------------------------------------------------------------
  a_drop_frees_one_place0 :
  assert property (@(posedge clk) disable iff (rst) $countones(
      q0_drop_place
  ) == $countones(
      lag_drop[1:0]
  ) && (q0_drop_place & ~q0_place_valid) == '0 && (lag_drop[1:0] & taken[1:0]) == '0);

  a_drop_frees_one_place1 :
  assert property (@(posedge clk) disable iff (rst) $countones(
      q1_drop_place
  ) == $countones(
      lag_drop[3:2]
  ) && (q1_drop_place & ~q1_place_valid) == '0 && (lag_drop[3:2] & taken[3:2]) == '0);

  // --------------------------------------------------------------------------
  // Wait per offer
  // --------------------------------------------------------------------------
  // Losses of an offer in decisions where its output had space, held to
  // max(AGING, 1) of the decision that made the last of them. AGING can
  // change during a wait, and a count reached under a larger value wins the
  // next decision at step 1.
  wire [AGE_W:0] limit = (cfg_aging == '0) ? 1 : {1'b0, cfg_aging};

  for (genvar offer = 0; offer < 4; offer++) begin : g_wait
    logic [AGE_W:0] wait_reg;
    logic [AGE_W:0] limit_reg;

    always_ff @(posedge clk) begin
      if (rst) begin
        wait_reg  <= '0;
        limit_reg <= 1;
      end else if (slot_end) begin
        if (!se_offer_valid[offer] || taken[offer] || lag_drop[offer]) begin
          wait_reg  <= '0;
          limit_reg <= 1;
        end else if (has_space[offer%2]) begin
          wait_reg  <= wait_reg + 1'b1;
          limit_reg <= limit;
        end
      end
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (rst) wait_reg <= limit_reg)
    else
      $error(
          "offer %0d lost %0d decisions with space, limit %0d at the last",
          offer,
          wait_reg,
          limit_reg
      );
  end

endmodule

bind atq_se atq_formal_se_chk #(
    .LAST(LAST)
) u_formal_se_chk (
    .clk           (clk),
    .rst           (rst),
    .slot_phase    (slot_phase),
    .slot_start    (slot_start),
    .s0_valid      (s0_valid),
    .s1_valid      (s1_valid),
    .s_credit      ({s1_credit, s0_credit}),
    .m_valid       ({m1_valid, m0_valid}),
    .m_credit      ({m1_credit, m0_credit}),
    .cfg_aging     (cfg_aging),
    .q0_sending    (u_queue0.sending),
    .q1_sending    (u_queue1.sending),
    .q0_drop_place (u_queue0.drop_place),
    .q1_drop_place (u_queue1.drop_place),
    .se_offer_valid(offer_valid),
    .taken         ({queue_send[1], queue_send[0]}),
    .lag_drop      (lag_drop),
    .has_space     (has_space),
    .q0_place_valid(u_queue0.valid_reg),
    .q1_place_valid(u_queue1.valid_reg),
    .q0_route      (u_queue0.route_reg),
    .q1_route      (u_queue1.route_reg),
    .q0_older      (u_queue0.older_reg),
    .q1_older      (u_queue1.older_reg),
    .q0_count      (u_queue0.count_reg),
    .q1_count      (u_queue1.count_reg),
    .q0_offer_valid(u_queue0.oldest_valid),
    .q1_offer_valid(u_queue1.oldest_valid),
    .q0_offer_place(u_queue0.oldest_place),
    .q1_offer_place(u_queue1.oldest_place)
);
