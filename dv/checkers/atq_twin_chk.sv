// ============================================================================
// atq_twin_chk.sv : twin record, credit and lookup checks
// ============================================================================
`include "atq_defs.vh"

module atq_twin_chk #(
    parameter N_PORTS      = 16,
    parameter STAGES       = $clog2(N_PORTS),
    parameter PHASE_COPIES = 2 + N_PORTS + 2 * STAGES
) (
    input logic                                     clk,
    input logic                                     rst,
    input logic [                 `ATQ_PHASE_W-1:0] slot_phase,
    input logic                                     slot_start,
    input logic                                     start_copy,
    input logic [                   `ATQ_AGE_W-1:0] cfg_aging,
    input logic [                   `ATQ_LAG_W-1:0] cfg_lag,
    input logic [                   `ATQ_AGE_W-1:0] timer_aging,
    input logic [                             19:0] timer_last,
    input logic                                     timer_tick,
    input logic [PHASE_COPIES*`ATQ_SLOT_CYCLES-1:0] phase_copies,
    input logic [                      N_PORTS-1:0] tw_free_valid,
    input logic [                    N_PORTS*4-1:0] tw_free_pair,
    input logic [                      N_PORTS-1:0] tw_take_valid,
    input logic [                      N_PORTS-1:0] tw_cancel_valid,
    input logic [                      N_PORTS-1:0] tw_credit_valid,
    input logic [                    N_PORTS*4-1:0] tw_credit_dest,
    input logic [                      N_PORTS-1:0] tw_credit_lag,
    input logic [            N_PORTS*`ATQ_EV_W-1:0] ev,
    input logic [                    2*N_PORTS-1:0] chk_valid,
    input logic [                    2*N_PORTS-1:0] chk_crc_ok,
    input logic [                    2*N_PORTS-1:0] chk_sb_ok,
    input logic [                    2*N_PORTS-1:0] tw_out_valid,
    input logic [                    2*N_PORTS-1:0] tw_out_elim,
    input logic [                    2*N_PORTS-1:0] tw_out_stale,
    input logic [                    2*N_PORTS-1:0] tw_out_sole,
    input logic [             STAGES*N_PORTS*2-1:0] p0_tw_offer_paired,
    input logic [           STAGES*N_PORTS*2*8-1:0] p0_tw_offer_id,
    input logic [           STAGES*N_PORTS*2*2-1:0] p0_tw_offer_role,
    input logic [           STAGES*N_PORTS*2*3-1:0] p0_tw_offer_dist,
    input logic [             STAGES*N_PORTS*2-1:0] p0_tw_offer_lag,
    input logic [             STAGES*N_PORTS*2-1:0] p1_tw_offer_paired,
    input logic [           STAGES*N_PORTS*2*8-1:0] p1_tw_offer_id,
    input logic [           STAGES*N_PORTS*2*2-1:0] p1_tw_offer_role,
    input logic [           STAGES*N_PORTS*2*3-1:0] p1_tw_offer_dist,
    input logic [             STAGES*N_PORTS*2-1:0] p1_tw_offer_lag,
    input logic [    N_PORTS*`ATQ_TWIN_RECORDS-1:0] tw_busy,
    input logic [                    2*N_PORTS-1:0] header_paired_in,
    input logic [                  2*N_PORTS*8-1:0] header_id_in,
    input logic [                 2*N_PORTS*16-1:0] header_seq_in
);

  localparam int RECORDS = `ATQ_TWIN_RECORDS;
  localparam int ALL = N_PORTS * RECORDS;
  localparam int ELEMENTS = N_PORTS / 2;
  localparam int POS_W = `ATQ_POS_W;

  // Copy states, as held by the records
  localparam logic [2:0] UNSENT = 3'd0;
  localparam logic [2:0] FLIGHT = 3'd1;
  localparam logic [2:0] PASSED = 3'd2;
  localparam logic [2:0] FAILED = 3'd3;
  localparam logic [2:0] DROPPED = 3'd4;
  localparam logic [2:0] CANCELLED = 3'd5;

  function automatic logic lost(logic [2:0] state);
    return state == FAILED || state == DROPPED || state == CANCELLED;
  endfunction

  function automatic logic accounted(logic [2:0] state);
    return state != UNSENT && state != FLIGHT;
  endfunction

  // --------------------------------------------------------------------------
  // Slot phase copies
  // --------------------------------------------------------------------------
  a_start_copy :
  assert property (@(posedge clk) disable iff (rst) start_copy == slot_start);

  for (genvar copy = 0; copy < PHASE_COPIES; copy++) begin : g_phase_copy
    a_phase_copy :
    assert property (@(posedge clk) disable iff (rst)
        phase_copies[copy*`ATQ_SLOT_CYCLES+:`ATQ_SLOT_CYCLES] == `ATQ_SLOT_CYCLES'(1 << slot_phase));
  end

  // --------------------------------------------------------------------------
  // Record state, read from the bound unit
  // --------------------------------------------------------------------------
  logic [      ALL-1:0][        5:0] state;
  logic [      ALL-1:0][2*POS_W-1:0] pos;
  logic [      ALL-1:0]              original;
  logic [      ALL-1:0][        1:0] owed;
  logic [      ALL-1:0][        1:0] timer;
  logic [      ALL-1:0][        3:0] egress;
  logic [      ALL-1:0][        1:0] plane;
  logic [      ALL-1:0][       15:0] seq;
  logic [      ALL-1:0]              take;
  logic [      ALL-1:0]              cancel;
  logic [      ALL-1:0][        1:0] sole;
  logic [2*N_PORTS-1:0]              header_paired;
  logic [2*N_PORTS-1:0][        7:0] header_id;
  logic [2*N_PORTS-1:0][       15:0] header_seq;

  assign header_paired = header_paired_in;
  assign header_id     = header_id_in;
  assign header_seq    = header_seq_in;

  for (genvar ingress = 0; ingress < N_PORTS; ingress++) begin : g_read
    for (genvar index = 0; index < RECORDS; index++) begin : g_read_record
      localparam int R = ingress * RECORDS + index;
      assign state[R]    = g_ingress[ingress].u_ingress.g_record[index].u_record.state_reg;
      assign pos[R]      = g_ingress[ingress].u_ingress.g_record[index].u_record.pos_reg;
      assign original[R] = g_ingress[ingress].u_ingress.g_record[index].u_record.original_reg;
      assign owed[R]     = g_ingress[ingress].u_ingress.g_record[index].u_record.owed_reg;
      assign timer[R]    = g_ingress[ingress].u_ingress.g_record[index].u_record.timer_reg;
      assign egress[R]   = g_ingress[ingress].u_ingress.g_record[index].u_record.egress_reg;
      assign plane[R]    = g_ingress[ingress].u_ingress.g_record[index].u_record.plane_reg;
      assign seq[R]      = g_ingress[ingress].u_ingress.g_record[index].u_record.seq_reg;
      assign take[R]     = g_ingress[ingress].u_ingress.g_record[index].u_record.take;
      assign cancel[R]   = g_ingress[ingress].u_ingress.g_record[index].u_record.cancel;
      assign sole[R]     = g_ingress[ingress].u_ingress.g_record[index].u_record.sole;
    end
  end

  // --------------------------------------------------------------------------
  // Records in use equal live pairs
  // --------------------------------------------------------------------------
  // A pair is live from its take until both copies are accounted for, or the
  // record timer has expired, and every credit owed for it has gone back.
  logic [ALL-1:0]              taken_reg;
  logic [ALL-1:0]              live;
  logic [ALL-1:0][        1:0] owed_past_reg;
  logic [ALL-1:0][        3:0] egress_past_reg;
  logic [ALL-1:0][2*POS_W-1:0] pos_past_reg;
  logic [ALL-1:0]              take_past_reg;
  logic                        slot_start_past_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      taken_reg           <= '0;
      owed_past_reg       <= '0;
      egress_past_reg     <= '0;
      pos_past_reg        <= '0;
      take_past_reg       <= '0;
      slot_start_past_reg <= 1'b0;
    end else begin
      pos_past_reg        <= pos;
      take_past_reg       <= take;
      slot_start_past_reg <= slot_start;
      taken_reg           <= take | live;
      owed_past_reg       <= owed;
      egress_past_reg     <= egress;
    end
  end

  for (genvar r = 0; r < ALL; r++) begin : g_live
    wire        [      2:0] state0 = state[r][2:0];
    wire        [      2:0] state1 = state[r][5:3];
    wire signed [POS_W-1:0] pos0 = pos[r][0+:POS_W];
    wire signed [POS_W-1:0] pos1 = pos[r][POS_W+:POS_W];
    wire                    finished = (accounted(state0) && accounted(state1)) || timer[r] == 2'd2;

    assign live[r] = taken_reg[r] && !(finished && owed[r] == 2'b00);

    a_busy_is_live :
    assert property (@(posedge clk) disable iff (rst) tw_busy[r] == live[r])
    else $error("record %0d busy %0d, live %0d", r, tw_busy[r], live[r]);

    a_take_when_free :
    assert property (@(posedge clk) disable iff (rst) take[r] |-> !tw_busy[r]);

    a_idle_owes_nothing :
    assert property (@(posedge clk) disable iff (rst) !tw_busy[r] |-> owed[r] == 2'b00);

    // Positions move by one stage at phase 0, the last step being the verdict
    for (genvar copy = 0; copy < 2; copy++) begin : g_copy
      wire [POS_W-1:0] now = pos[r][copy*POS_W+:POS_W];
      wire [POS_W-1:0] previous = pos_past_reg[r][copy*POS_W+:POS_W];
      wire [POS_W-1:0] step = now - previous;
      wire [2:0] own = state[r][copy*3+:3];
      wire [2:0] twin = state[r][(1-copy)*3+:3];
      wire step_ok = !tw_busy[r] || take_past_reg[r] || now == previous ||
          (slot_start_past_reg && step == POS_W'(1));

      a_position_step :
      assert property (@(posedge clk) disable iff (rst) step_ok)
      else
        $error(
            "record %0d copy %0d moved from %0d to %0d", r, copy, $signed(previous), $signed(now)
        );

      a_lag_drop_after_twin :
      assert property (@(posedge clk) disable iff (rst) own == DROPPED && $past(
          own
      ) == FLIGHT && !$past(
          take[r]
      ) |-> twin == PASSED)
      else $error("record %0d copy %0d dropped for lag before its twin passed", r, copy);
    end

    // The copy in front is the original
    a_original_in_front :
    assert property (@(posedge clk) disable iff (rst) tw_busy[r] && !lost(
        state0
    ) && !lost(
        state1
    ) |-> (original[r] ? pos1 >= pos0 : pos0 >= pos1))
    else
      $error("record %0d original %0d behind its replica (%0d, %0d)", r, original[r], pos0, pos1);
  end

  // --------------------------------------------------------------------------
  // Record timer
  // --------------------------------------------------------------------------
  // A test that forces the tick to release records early turns these checks
  // off with +twin_timer_forced.
  bit timer_checks;

  initial timer_checks = !$test$plusargs("twin_timer_forced");

  // Plane residence bound in slots, from the element wait bound
  function automatic longint residence(int aging);
    longint m = longint'(aging < 1 ? 1 : aging) + 1;
    longint hold = 1;
    longint sum = 1;
    for (int stage = STAGES - 2; stage >= 0; stage--) begin
      hold = m * hold + 2;
      sum += hold;
    end
    return 4 * m * sum + 1;
  endfunction

  logic [`ATQ_AGE_W-1:0] aging_past_reg;
  logic [`ATQ_AGE_W-1:0] timer_aging_past_reg;
  logic [          19:0] timer_last_past_reg;
  int                    stable_slots_reg;
  int                    tick_slots_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      aging_past_reg       <= '0;
      timer_aging_past_reg <= '0;
      timer_last_past_reg  <= '0;
      stable_slots_reg     <= 0;
      tick_slots_reg       <= 0;
    end else begin
      aging_past_reg       <= cfg_aging;
      timer_aging_past_reg <= timer_aging;
      timer_last_past_reg  <= timer_last;
      if (cfg_aging != aging_past_reg) stable_slots_reg <= 0;
      else if (slot_start) stable_slots_reg <= stable_slots_reg + 1;
      if (timer_tick) tick_slots_reg <= 0;
      else if (slot_start) tick_slots_reg <= tick_slots_reg + 1;
    end
  end

  a_aging_legal :
  assert property (@(posedge clk) disable iff (rst)
      cfg_aging >= 8'd1 && cfg_aging <= `ATQ_AGING_MAX)
  else $error("AGING %0d outside 1 to %0d", cfg_aging, `ATQ_AGING_MAX);

  a_period_covers_residence :
  assert property (@(posedge clk) disable iff (rst) longint'(timer_last) + 1 >= residence(
      int'(timer_aging)
  ))
  else
    $error(
        "tick period %0d below the residence bound %0d at AGING %0d",
        longint'(timer_last) + 1,
        residence(
            int'(timer_aging)
        ),
        timer_aging
    );

  a_aging_applied_at_once :
  assert property (@(posedge clk) disable iff (rst || !timer_checks) !$past(
      rst
  ) |-> timer_aging >= aging_past_reg)
  else $error("timer AGING %0d below AGING %0d", timer_aging, aging_past_reg);

  // Every record free in the two cycles before a lowering
  logic idle_past_reg;
  logic idle_past2_reg;

  always_ff @(posedge clk) begin
    idle_past_reg  <= !(|tw_busy);
    idle_past2_reg <= idle_past_reg && !(|tw_busy);
  end

  a_aging_lowered_after_period :
  assert property (@(posedge clk) disable iff (rst || !timer_checks)
      timer_aging < timer_aging_past_reg |->
      timer_aging == aging_past_reg &&
      (stable_slots_reg >= int'(timer_last_past_reg) + 1 || idle_past2_reg))
  else
    $error(
        "timer AGING lowered from %0d to %0d after %0d stable slots",
        timer_aging_past_reg,
        timer_aging,
        stable_slots_reg
    );

  a_tick_spacing :
  assert property (@(posedge clk) disable iff (rst || !timer_checks)
      timer_tick |-> tick_slots_reg >= int'(timer_last))
  else
    $error(
        "timer tick %0d slots after the last one, period %0d", tick_slots_reg, int'(timer_last) + 1
    );

  // A copy is in its plane from its send until a cell with its header
  // leaves the outlet of its egress on that plane, or it is dropped for lag.
  logic [ALL-1:0][1:0] in_plane_reg;
  logic [ALL-1:0][5:0] state_past_reg;
  logic [ALL-1:0]      busy_past_reg;

  // Longest stay of a copy in its plane and releases by the timer, for the
  // tests to read
  int                  stay_reg           [ALL][2];
  int                  stay_max_reg;
  int                  timer_releases_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      stay_max_reg       <= 0;
      timer_releases_reg <= 0;
    end else begin
      for (int r = 0; r < ALL; r++) begin
        for (int side = 0; side < 2; side++) begin
          if (in_plane_reg[r][side] && stay_reg[r][side] > stay_max_reg)
            stay_max_reg <= stay_reg[r][side];
        end
        if (busy_past_reg[r] && !tw_busy[r] && timer[r] == 2'd2)
          timer_releases_reg <= timer_releases_reg + 1;
      end
    end
  end

  for (genvar r = 0; r < ALL; r++) begin : g_in_plane
    localparam logic [7:0] ID = 8'(r);
    logic [1:0] entered;
    logic [1:0] left;

    always_comb begin
      entered = 2'b00;
      left    = 2'b00;
      for (int copy = 0; copy < 2; copy++) begin
        if (state[r][copy*3+:3] == FLIGHT && state_past_reg[r][copy*3+:3] != FLIGHT)
          entered[plane[r][copy]] = 1'b1;
        if (state[r][copy*3+:3] == DROPPED && state_past_reg[r][copy*3+:3] == FLIGHT)
          left[plane[r][copy]] = 1'b1;
      end
      for (int side = 0; side < 2; side++) begin
        automatic int link = side * N_PORTS + int'(egress[r]);
        if (chk_valid[link] && header_paired[link] && header_id[link] == ID &&
            header_seq[link] == seq[r])
          left[side] = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        in_plane_reg[r]   <= 2'b00;
        state_past_reg[r] <= '0;
        busy_past_reg[r]  <= 1'b0;
        stay_reg[r]       <= '{0, 0};
      end else begin
        in_plane_reg[r]   <= take[r] ? 2'b00 : (in_plane_reg[r] & ~left) | entered;
        state_past_reg[r] <= state[r];
        busy_past_reg[r]  <= tw_busy[r];
        for (int side = 0; side < 2; side++) begin
          if (entered[side]) stay_reg[r][side] <= 0;
          else if (in_plane_reg[r][side] && slot_start) stay_reg[r][side] <= stay_reg[r][side] + 1;
        end
      end
    end

    a_no_release_in_plane :
    assert property (@(posedge clk) disable iff (rst || !timer_checks)
        busy_past_reg[r] && !tw_busy[r] |-> in_plane_reg[r] == 2'b00)
    else $error("record %0d released with a copy in plane %b", r, in_plane_reg[r]);
  end

  // --------------------------------------------------------------------------
  // One sole-copy discard per lost pair
  // --------------------------------------------------------------------------
  // A record whose copies are both accounted for with neither passed raised
  // exactly one sole-copy discard. The exception is a second copy cancelled
  // after its first copy failed, which only an egress flush does, and the
  // flush clears the flow anyway.
  logic [ALL-1:0][1:0] sole_count_reg;
  logic [ALL-1:0]      late_cancel_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      sole_count_reg  <= '0;
      late_cancel_reg <= '0;
    end else begin
      for (int r = 0; r < ALL; r++) begin
        if (take[r]) begin
          sole_count_reg[r]  <= 2'd0;
          late_cancel_reg[r] <= 1'b0;
        end else begin
          if (sole_count_reg[r] != 2'd3)
            sole_count_reg[r] <= sole_count_reg[r] + 2'($countones(sole[r]));
          if (cancel[r] && state[r][2:0] == FAILED) late_cancel_reg[r] <= 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < ALL; r++) begin : g_sole
    wire [2:0] state0 = state[r][2:0];
    wire [2:0] state1 = state[r][5:3];
    wire lost_pair = accounted(state0) && accounted(state1) && state0 != PASSED && state1 != PASSED;

    a_one_sole_per_lost_pair :
    assert property (@(posedge clk) disable iff (rst)
        busy_past_reg[r] && !tw_busy[r] && lost_pair && !late_cancel_reg[r] |->
        sole_count_reg[r] == 2'd1)
    else
      $error("record %0d released with both copies lost, %0d sole discards", r, sole_count_reg[r]);
  end

  // --------------------------------------------------------------------------
  // Credits owed are returned exactly once
  // --------------------------------------------------------------------------
  // Every owed credit that is cleared shows on the return of the same cycle,
  // one per cycle, with the egress of its record.
  for (genvar ingress = 0; ingress < N_PORTS; ingress++) begin : g_credit
    logic [31:0] set_reg;
    logic [31:0] back_reg;
    logic [31:0] owed_now;
    logic [31:0] owed_new;
    logic [31:0] cleared;
    logic [ 3:0] cleared_dest;

    always_comb begin
      owed_now     = '0;
      owed_new     = '0;
      cleared      = '0;
      cleared_dest = '0;
      for (int index = 0; index < RECORDS; index++) begin
        automatic int r = ingress * RECORDS + index;
        owed_now += 32'($countones(owed[r]));
        owed_new += 32'($countones(owed[r] & ~owed_past_reg[r]));
        cleared += 32'($countones(owed_past_reg[r] & ~owed[r]));
        if ((owed_past_reg[r] & ~owed[r]) != 2'b00) cleared_dest = egress_past_reg[r];
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        set_reg  <= '0;
        back_reg <= '0;
      end else begin
        set_reg  <= set_reg + owed_new;
        back_reg <= back_reg + 32'(tw_credit_valid[ingress]);
      end
    end

    a_credit_count :
    assert property (@(posedge clk) disable iff (rst)
        set_reg + owed_new == owed_now + back_reg + 32'(tw_credit_valid[ingress]))
    else
      $error(
          "ingress %0d: %0d credits owed, %0d held, %0d returned",
          ingress,
          set_reg + owed_new,
          owed_now,
          back_reg
      );

    a_one_return_per_clear :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) |-> cleared <= 32'd1 && tw_credit_valid[ingress] == (cleared == 32'd1))
    else
      $error(
          "ingress %0d: %0d owed credits cleared, return %0d",
          ingress,
          cleared,
          tw_credit_valid[ingress]
      );

    a_return_dest :
    assert property (@(posedge clk) disable iff (rst)
        tw_credit_valid[ingress] |-> tw_credit_dest[ingress*4+:4] == cleared_dest);

    a_lag_event_with_credit :
    assert property (@(posedge clk) disable iff (rst)
        ev[ingress*`ATQ_EV_W+`ATQ_EV_LAG_DROP] == (tw_credit_valid[ingress] && tw_credit_lag[ingress]));

    a_no_other_events :
    assert property (@(posedge clk) disable iff (rst)
        (ev[ingress*`ATQ_EV_W+:`ATQ_EV_W] & ~(`ATQ_EV_W'(1) << `ATQ_EV_LAG_DROP)) == '0);

    a_take_needs_free :
    assert property (@(posedge clk) disable iff (rst)
        tw_take_valid[ingress] |-> tw_free_valid[ingress]);
  end

  // --------------------------------------------------------------------------
  // Outlet tags
  // --------------------------------------------------------------------------
  for (genvar link = 0; link < 2 * N_PORTS; link++) begin : g_tag
    a_tag_follows_verdict :
    assert property (@(posedge clk) disable iff (rst) tw_out_valid[link] == $past(chk_valid[link]));

    a_elim_only_good :
    assert property (@(posedge clk) disable iff (rst)
        tw_out_elim[link] |-> tw_out_valid[link] && $past(
        chk_crc_ok[link] && chk_sb_ok[link]
    ))
    else
      $error(
          "link %0d eliminated: tag %0d, crc %0d, sideband %0d",
          link,
          tw_out_valid[link],
          $past(
              chk_crc_ok[link]
          ),
          $past(
              chk_sb_ok[link]
          )
      );

    a_sole_only_failed :
    assert property (@(posedge clk) disable iff (rst)
        tw_out_sole[link] |-> tw_out_valid[link] && !$past(
        chk_crc_ok[link] && chk_sb_ok[link]
    ));
  end

  // Both twins good at one egress in one cycle: the copy on plane 1 goes,
  // unless both are stale, when the egress decides by sequence number
  logic [N_PORTS-1:0] same_cell_good;

  always_comb begin
    for (int port = 0; port < N_PORTS; port++) begin
      same_cell_good[port] = chk_valid[port] && chk_valid[N_PORTS+port] &&
          chk_crc_ok[port] && chk_sb_ok[port] && chk_crc_ok[N_PORTS+port] &&
          chk_sb_ok[N_PORTS+port] && header_paired[port] && header_paired[N_PORTS+port] &&
          header_id[port] == header_id[N_PORTS+port] &&
          header_seq[port] == header_seq[N_PORTS+port];
    end
  end

  for (genvar port = 0; port < N_PORTS; port++) begin : g_pair_outlets
    a_plane1_twin_eliminated :
    assert property (@(posedge clk) disable iff (rst)
        same_cell_good[port] |=> tw_out_elim[N_PORTS+port] ||
        (tw_out_stale[port] && tw_out_stale[N_PORTS+port]))
    else $error("egress %0d: both twins kept in one cycle", port);
  end

  // --------------------------------------------------------------------------
  // Lookups reach only the ingresses wired to each element
  // --------------------------------------------------------------------------
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int SPAN = 2 << stage;
    for (genvar element = 0; element < ELEMENTS; element++) begin : g_element
      localparam int SE = stage * ELEMENTS + element;
      localparam int BASE = (element % (N_PORTS / SPAN)) * SPAN;
      for (genvar offer = 0; offer < 4; offer++) begin : g_offer
        wire [3:0] src0 = p0_tw_offer_id[(SE*4+offer)*8+4+:4];
        wire [3:0] src1 = p1_tw_offer_id[(SE*4+offer)*8+4+:4];

        a_reach0 :
        assert property (@(posedge clk) disable iff (rst)
            p0_tw_offer_paired[SE*4+offer] |-> int'(src0) >= BASE && int'(src0) < BASE + SPAN)
        else $error("plane 0 element %0d offer from ingress %0d", SE, src0);

        a_reach1 :
        assert property (@(posedge clk) disable iff (rst)
            p1_tw_offer_paired[SE*4+offer] |-> int'(src1) >= BASE && int'(src1) < BASE + SPAN)
        else $error("plane 1 element %0d offer from ingress %0d", SE, src1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Offer results against the records of the slot
  // --------------------------------------------------------------------------
  // The records are taken at phase 1, after the updates of phase 0, and the
  // result of every offer at phase 4 must be what they give for it.
  localparam logic [1:0] ROLE_SINGLE = `ATQ_ROLE_SINGLE;
  localparam logic [1:0] ROLE_ORIGINAL = `ATQ_ROLE_ORIGINAL;
  localparam logic [1:0] ROLE_REPLICA = `ATQ_ROLE_REPLICA;

  typedef struct packed {
    logic [1:0] role;
    logic [2:0] distance;
    logic       lag;
  } result_t;

  logic [       ALL-1:0][        5:0] slot_state_reg;
  logic [       ALL-1:0][2*POS_W-1:0] slot_pos_reg;
  logic [       ALL-1:0]              slot_original_reg;
  logic [       ALL-1:0][        1:0] slot_plane_reg;
  logic [       ALL-1:0]              slot_busy_reg;
  logic [`ATQ_LAG_W-1:0]              slot_lag_reg;

  // LAG as of phase 3, when the lag marks are formed
  always_ff @(posedge clk) begin
    if (slot_phase == `ATQ_PHASE_W'(3)) slot_lag_reg <= cfg_lag;
    if (slot_phase == `ATQ_PHASE_W'(1)) begin
      slot_state_reg    <= state;
      slot_pos_reg      <= pos;
      slot_original_reg <= original;
      slot_plane_reg    <= plane;
      slot_busy_reg     <= tw_busy;
    end
  end

  // The copy on the offer's plane and its twin decide role, distance and
  // lag mark, as the interface specification gives them
  function automatic result_t expected(logic paired, logic [7:0] id, int side, int stage,
                                       logic [2:0] lag_limit);
    result_t       result = '{role: ROLE_SINGLE, distance: 3'd0, lag: 1'b0};
    int            r = int'(id);
    int            own = -1;
    int            twin;
    int            twin_pos;
    int            gap;
    logic    [2:0] twin_state;
    if (!paired || !slot_busy_reg[r]) return result;
    for (int copy = 0; copy < 2; copy++) begin
      if (slot_state_reg[r][copy*3+:3] == FLIGHT && int'(slot_plane_reg[r][copy]) == side)
        own = copy;
    end
    if (own < 0) return result;
    twin       = 1 - own;
    twin_state = slot_state_reg[r][twin*3+:3];
    if (lost(twin_state)) return result;
    twin_pos        = int'($signed(slot_pos_reg[r][twin*POS_W+:POS_W]));
    gap             = stage - twin_pos;
    result.role     = int'(slot_original_reg[r]) == own ? ROLE_ORIGINAL : ROLE_REPLICA;
    result.distance = 3'(gap < 0 ? -gap : gap);
    result.lag      = twin_state == PASSED && STAGES - stage >= int'(lag_limit);
    return result;
  endfunction

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_result_stage
    for (genvar element = 0; element < ELEMENTS; element++) begin : g_result_element
      localparam int SE = stage * ELEMENTS + element;
      for (genvar offer = 0; offer < 4; offer++) begin : g_result_offer
        localparam int K = SE * 4 + offer;
        result_t got0;
        result_t got1;
        result_t want0;
        result_t want1;

        assign got0 = {p0_tw_offer_role[K*2+:2], p0_tw_offer_dist[K*3+:3], p0_tw_offer_lag[K]};
        assign got1 = {p1_tw_offer_role[K*2+:2], p1_tw_offer_dist[K*3+:3], p1_tw_offer_lag[K]};
        assign want0 = expected(
            p0_tw_offer_paired[K], p0_tw_offer_id[K*8+:8], 0, stage, slot_lag_reg
        );
        assign want1 = expected(
            p1_tw_offer_paired[K], p1_tw_offer_id[K*8+:8], 1, stage, slot_lag_reg
        );

        a_result0 :
        assert property (@(posedge clk) disable iff (rst)
            slot_phase == `ATQ_PHASE_W'(4) |-> got0 == want0)
        else
          $error(
              "plane 0 element %0d offer %0d: role %0d dist %0d lag %0d, records give %0d %0d %0d",
              SE,
              offer,
              got0.role,
              got0.distance,
              got0.lag,
              want0.role,
              want0.distance,
              want0.lag
          );

        a_result1 :
        assert property (@(posedge clk) disable iff (rst)
            slot_phase == `ATQ_PHASE_W'(4) |-> got1 == want1)
        else
          $error(
              "plane 1 element %0d offer %0d: role %0d dist %0d lag %0d, records give %0d %0d %0d",
              SE,
              offer,
              got1.role,
              got1.distance,
              got1.lag,
              want1.role,
              want1.distance,
              want1.lag
          );

        // Offers are read at phases 1 to 3
        a_offer_steady0 :
        assert property (@(posedge clk) disable iff (rst)
            slot_phase >= `ATQ_PHASE_W'(2) && slot_phase <= `ATQ_PHASE_W'(4) |->
            p0_tw_offer_paired[K] == $past(
            p0_tw_offer_paired[K]
        ) && (!p0_tw_offer_paired[K] || p0_tw_offer_id[K*8+:8] == $past(
            p0_tw_offer_id[K*8+:8]
        )))
        else $error("plane 0 element %0d offer %0d changed at phase %0d", SE, offer, slot_phase);

        a_offer_steady1 :
        assert property (@(posedge clk) disable iff (rst)
            slot_phase >= `ATQ_PHASE_W'(2) && slot_phase <= `ATQ_PHASE_W'(4) |->
            p1_tw_offer_paired[K] == $past(
            p1_tw_offer_paired[K]
        ) && (!p1_tw_offer_paired[K] || p1_tw_offer_id[K*8+:8] == $past(
            p1_tw_offer_id[K*8+:8]
        )))
        else $error("plane 1 element %0d offer %0d changed at phase %0d", SE, offer, slot_phase);
      end
    end
  end

  // The lookups narrow at phases 1 and 2 and need the same records at both.
  // Only a cancel changes a busy record outside phase 0.
  a_no_cancel_at_phase1 :
  assert property (@(posedge clk) disable iff (rst)
      tw_cancel_valid != '0 |-> slot_phase != `ATQ_PHASE_W'(1));

endmodule

bind atq_twin atq_twin_chk #(
    .N_PORTS(N_PORTS)
) u_twin_chk (
    .clk               (clk),
    .rst               (rst),
    .slot_phase        (slot_phase),
    .slot_start        (slot_start),
    .start_copy        (start_reg),
    .cfg_aging         (cfg_aging),
    .cfg_lag           (cfg_lag),
    .timer_aging       (timer_aging_reg),
    .timer_last        (timer_last_reg),
    .timer_tick        (timer_tick),
    .phase_copies      ({lookup_phase_reg, ingress_phase_reg, outlet_phase_reg}),
    .tw_free_valid     (tw_free_valid),
    .tw_free_pair      (tw_free_pair),
    .tw_take_valid     (tw_take_valid),
    .tw_cancel_valid   (tw_cancel_valid),
    .tw_credit_valid   (tw_credit_valid),
    .tw_credit_dest    (tw_credit_dest),
    .tw_credit_lag     (tw_credit_lag),
    .ev                (ev),
    .chk_valid         (chk_valid),
    .chk_crc_ok        (chk_crc_ok),
    .chk_sb_ok         (chk_sb_ok),
    .tw_out_valid      (tw_out_valid),
    .tw_out_elim       (tw_out_elim),
    .tw_out_stale      (tw_out_stale),
    .tw_out_sole       (tw_out_sole),
    .p0_tw_offer_paired(p0_tw_offer_paired),
    .p0_tw_offer_id    (p0_tw_offer_id),
    .p0_tw_offer_role  (p0_tw_offer_role),
    .p0_tw_offer_dist  (p0_tw_offer_dist),
    .p0_tw_offer_lag   (p0_tw_offer_lag),
    .p1_tw_offer_paired(p1_tw_offer_paired),
    .p1_tw_offer_id    (p1_tw_offer_id),
    .p1_tw_offer_role  (p1_tw_offer_role),
    .p1_tw_offer_dist  (p1_tw_offer_dist),
    .p1_tw_offer_lag   (p1_tw_offer_lag),
    .tw_busy           (tw_busy),
    .header_paired_in  (header_paired_reg),
    .header_id_in      (header_id_reg),
    .header_seq_in     (header_seq_reg)
);
