// ============================================================================
// atq_rsq_chk.sv : resequencer order, buffer and verdict checks
// ============================================================================
`include "atq_defs.vh"

module atq_rsq_chk #(
    parameter int N_PORTS    = 16,
    parameter int CELL_DEPTH = 1024,
    parameter int SEQ_WINDOW = 64,
    parameter int FLOWS      = N_PORTS * `ATQ_CLASSES,
    parameter int FLOW_W     = $clog2(FLOWS)
) (
    input logic                          clk,
    input logic                          rst,
    input logic [      `ATQ_PHASE_W-1:0] slot_phase,
    input logic [       `ATQ_SLOT_W-1:0] slot_count,
    input logic [       `ATQ_SLOT_W-1:0] cfg_gap_age,
    input logic                          s_p0_valid,
    input logic                          s_p1_valid,
    input logic                          chk_p0_valid,
    input logic                          chk_p1_valid,
    input logic                          rd_req,
    input logic                          rd_valid,
    input logic                          free_valid,
    input logic [       `ATQ_ADDR_W-1:0] free_addr,
    input logic                          rel_valid,
    input logic [       `ATQ_PORT_W-1:0] rel_src,
    input logic [      `ATQ_CLASS_W-1:0] rel_class,
    input logic                          gap_valid,
    input logic [       `ATQ_PORT_W-1:0] gap_src,
    input logic [      `ATQ_CLASS_W-1:0] gap_class,
    input logic                          ev_gap,
    input logic                          rsq_credit_valid,
    input logic                          rsq_credit_ready,
    input logic                          flush_active,
    input logic                          flush_restore,
    input logic                          clear_agree,
    input logic                          rsq_idle,
    // internal state
    input logic                          arr_valid,
    input logic                          lookup,
    input logic [            FLOW_W-1:0] lookup_flow,
    input logic                          arr_forced,
    input logic                          rel_forced,
    input logic [        `ATQ_SEQ_W-1:0] force_target,
    input logic                          arr_elim,
    input logic                          arr_stale,
    input logic                          stale_elim,
    input logic                          dropped,
    input logic                          arr_flush,
    input logic [        `ATQ_SEQ_W-1:0] arr_seq,
    input logic [        `ATQ_SEQ_W-1:0] arr_dist,
    input logic                          tw_answer,
    input logic                          list_free,
    input logic [       `ATQ_ADDR_W-1:0] list_addr,
    input logic                          disc_push,
    input logic [                   2:0] disc_count,
    input logic [                   1:0] disc_in_flight,
    input logic                          pick_valid,
    input logic [             FLOWS-1:0] pick_sel,
    input logic [                   2:0] flush_backlog,
    input logic                          arr_good,
    input logic [            FLOW_W-1:0] arr_flow,
    input logic [             FLOWS-1:0] arr_sel,
    input logic [        SEQ_WINDOW-1:0] arr_row,
    input logic                          store,
    input logic                          park,
    input logic [       `ATQ_ADDR_W-1:0] store_addr,
    input logic [$clog2(SEQ_WINDOW)-1:0] store_pos,
    input logic                          alloc_ready,
    input logic                          free_overflow,
    input logic                          rel_go,
    input logic [            FLOW_W-1:0] rel_flow,
    input logic [        `ATQ_SEQ_W-1:0] rel_seq,
    input logic                          rel_gap,
    input logic                          gap_alone,
    input logic                          force_take,
    input logic                          rel_settle,
    input logic                          place,
    input logic [$clog2(SEQ_WINDOW)-1:0] place_pos,
    input logic                          force_start,
    input logic                          force_move,
    input logic [        SEQ_WINDOW-1:0] pending,
    input logic                          case_slide,
    input logic                          case_late,
    input logic                          force_lost,
    input logic                          fail_arm,
    input logic [            FLOW_W-1:0] fail_flow,
    input logic                          gap_arm_all,
    input logic                          force_on,
    input logic [            FLOW_W-1:0] force_flow,
    input logic [        SEQ_WINDOW-1:0] parked,
    input logic [        SEQ_WINDOW-1:0] force_mask,
    input logic                          credit_push,
    input logic [                   2:0] credit_count,
    input logic [             FLOWS-1:0] ready,
    input logic                          step_valid,
    input logic [            FLOW_W-1:0] step_flow,
    input logic [        `ATQ_SEQ_W-1:0] step_exp,
    input logic [             FLOWS-1:0] candidate,
    input logic [        `ATQ_SEQ_W-1:0] expected        [FLOWS],
    input logic [        SEQ_WINDOW-1:0] held            [FLOWS],
    input logic [        `ATQ_SEQ_W-1:0] lost            [FLOWS],
    input logic [        `ATQ_SEQ_W-1:0] known           [FLOWS],
    input logic [                   1:0] timer           [FLOWS],
    input logic [        `ATQ_SEQ_W-1:0] timer_start     [FLOWS]
);

  localparam int WIN_W = $clog2(SEQ_WINDOW);
  localparam int SEQ_W = `ATQ_SEQ_W;
  localparam logic [1:0] T_IDLE = 2'd0;
  localparam logic [1:0] T_RUN = 2'd1;
  localparam logic [1:0] T_WAIT = 2'd2;
  localparam logic [1:0] T_PEND = 2'd3;

  // Expected numbers with the write of the last release step applied
  logic [`ATQ_SEQ_W-1:0] expected_view[FLOWS];

  always_comb begin
    for (int index = 0; index < FLOWS; index++) begin
      expected_view[index] = (step_valid && step_flow == FLOW_W'(index)) ? step_exp
                                                                         : expected[index];
    end
  end

  // Window positions from a base up to a cell, the cell left out
  function automatic logic [SEQ_WINDOW-1:0] between(logic [SEQ_W-1:0] base, logic [SEQ_W-1:0] seq);
    logic [SEQ_W-1:0] span = seq - base;
    logic [WIN_W-1:0] offset;
    for (int index = 0; index < SEQ_WINDOW; index++) begin
      offset         = WIN_W'(index) - base[WIN_W-1:0];
      between[index] = SEQ_W'(offset) < span;
    end
  endfunction

  logic [     SEQ_W-1:0] arr_base;
  logic [SEQ_WINDOW-1:0] arr_between;

  assign arr_base    = arr_forced ? force_target : expected_view[arr_flow];
  assign arr_between = between(arr_base, arr_seq);

  // --------------------------------------------------------------------------
  // Outlet verdicts
  // --------------------------------------------------------------------------
  a_verdict_p0 :
  assert property (@(posedge clk) disable iff (rst)
      s_p0_valid && slot_phase == 3'd4 |=> chk_p0_valid);

  a_verdict_p1 :
  assert property (@(posedge clk) disable iff (rst)
      s_p1_valid && slot_phase == 3'd4 |=> chk_p1_valid);

  a_verdict_has_cell_p0 :
  assert property (@(posedge clk) disable iff (rst) chk_p0_valid |-> $past(
      s_p0_valid && slot_phase == 3'd4
  ));

  a_verdict_has_cell_p1 :
  assert property (@(posedge clk) disable iff (rst) chk_p1_valid |-> $past(
      s_p1_valid && slot_phase == 3'd4
  ));

  a_verdict_phase :
  assert property (@(posedge clk) disable iff (rst)
      chk_p0_valid || chk_p1_valid |-> slot_phase == 3'd0);

  // Every plane 0 verdict has its twin answer in the next cycle
  a_answer_p0 :
  assert property (@(posedge clk) disable iff (rst) chk_p0_valid |=> tw_answer);

  a_arrival_phase :
  assert property (@(posedge clk) disable iff (rst)
      arr_valid |-> slot_phase == 3'd1 || slot_phase == 3'd2);

  // Every arrival follows its flow lookup
  a_lookup_before_arrival :
  assert property (@(posedge clk) disable iff (rst) arr_valid |-> $past(lookup));

  // --------------------------------------------------------------------------
  // Buffer places
  // --------------------------------------------------------------------------
  logic [CELL_DEPTH-1:0] in_use;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_use <= '0;
    end else begin
      if (list_free) in_use[list_addr] <= 1'b0;
      if (store || park) in_use[store_addr] <= 1'b1;
    end
  end

  a_write_needs_place :
  assert property (@(posedge clk) disable iff (rst) store || park |-> alloc_ready);

  a_write_free_place :
  assert property (@(posedge clk) disable iff (rst) store || park |-> !in_use[store_addr]);

  // Every place is freed exactly once, by the reassembly or by a flush
  a_free_once :
  assert property (@(posedge clk) disable iff (rst) list_free |-> in_use[list_addr]);

  a_free_one_source :
  assert property (@(posedge clk) disable iff (rst)
      free_valid && list_free |-> list_addr == free_addr);

  a_discard_held :
  assert property (@(posedge clk) disable iff (rst) disc_push |-> flush_active || $past(
      flush_active
  ) || $past(
      flush_active, 2
  ));

  a_free_ring_room :
  assert property (@(posedge clk) disable iff (rst) !free_overflow);

  a_write_phase :
  assert property (@(posedge clk) disable iff (rst)
      store || park |-> slot_phase == 3'd1 || slot_phase == 3'd2);

  a_read_spacing :
  assert property (@(posedge clk) disable iff (rst) rd_req |=> !rd_req [* 3]);

  a_read_answer :
  assert property (@(posedge clk) disable iff (rst) rd_req |-> ##[1:4] rd_valid);

  // --------------------------------------------------------------------------
  // Flow tables
  // --------------------------------------------------------------------------
  a_hold_new_place :
  assert property (@(posedge clk) disable iff (rst)
      store && !case_slide |-> !held[arr_flow][store_pos]);

  a_release_held :
  assert property (@(posedge clk) disable iff (rst) rel_go |-> held[rel_flow][rel_seq[WIN_W-1:0]]);

  a_pick_one_hot :
  assert property (@(posedge clk) disable iff (rst)
      pick_valid |-> pick_sel == FLOWS'(1) << rel_flow);

  a_release_not_arrival :
  assert property (@(posedge clk) disable iff (rst) pick_valid && arr_valid |-> rel_flow != arr_flow);

  // No step or end of a forced release touches a flow in its lookup cycle
  a_release_not_lookup :
  assert property (@(posedge clk) disable iff (rst)
      (rel_go || rel_settle) && lookup |-> rel_flow != lookup_flow);

  // The distance formed at the lookup still holds when the cell is handled
  a_lookup_current :
  assert property (@(posedge clk) disable iff (rst)
      arr_valid && !flush_active
      |-> arr_dist == arr_seq - (arr_forced ? force_target : expected_view[arr_flow]));

  // The row read in the lookup cycle is the row of the flow when its cell
  // is handled, and the one-hot flow names the same flow
  a_row_current :
  assert property (@(posedge clk) disable iff (rst) arr_valid |-> arr_row == held[arr_flow]);

  a_sel_flow :
  assert property (@(posedge clk) disable iff (rst) arr_valid |-> arr_sel == FLOWS'(1) << arr_flow);

  a_settle_empty :
  assert property (@(posedge clk) disable iff (rst) rel_settle |-> force_mask == '0);

  // --------------------------------------------------------------------------
  // Park store
  // --------------------------------------------------------------------------
  // A cell is parked only by the flow of the forced release or by the cell
  // that starts it, on a position taken by a cell below the target and never
  // on a parked position.
  a_park_owner :
  assert property (@(posedge clk) disable iff (rst)
      park |-> (force_on && force_flow == arr_flow) || (!force_on && parked == '0));

  a_park_new_place :
  assert property (@(posedge clk) disable iff (rst) park |-> !parked[store_pos]);

  a_park_taken :
  assert property (@(posedge clk) disable iff (rst) park |-> held[arr_flow][store_pos]);

  a_park_not_store :
  assert property (@(posedge clk) disable iff (rst) !(park && store));

  // Cells still to release are held cells of the flow, and every parked
  // cell waits for one of them or for its placement in this cycle
  logic [SEQ_WINDOW-1:0] placing;

  assign placing = place ? SEQ_WINDOW'(1) << place_pos : '0;

  a_mask_held :
  assert property (@(posedge clk) disable iff (rst)
      force_on |-> (force_mask & ~held[force_flow]) == '0);

  a_park_waits :
  assert property (@(posedge clk) disable iff (rst) (parked & ~(force_mask | placing)) == '0);

  // The store is empty once the forced release has ended
  a_park_free_after :
  assert property (@(posedge clk) disable iff (rst) !force_on |-> parked == '0 && force_mask == '0);

  a_place_after_step :
  assert property (@(posedge clk) disable iff (rst) place |-> $past(rel_go && rel_forced));

  a_place_parked :
  assert property (@(posedge clk) disable iff (rst)
      place |-> parked[place_pos] && !held[force_flow][place_pos]);

  a_place_not_arrival :
  assert property (@(posedge clk) disable iff (rst) place |-> !arr_valid && !store);

  a_force_phase :
  assert property (@(posedge clk) disable iff (rst)
      (rel_go && rel_forced) || rel_settle |-> slot_phase >= 3'd2);

  a_park_settle_owner :
  assert property (@(posedge clk) disable iff (rst)
      rel_settle |-> force_on && rel_flow == force_flow);

  // Parked cells below the target are a subset of the parked cells, and the
  // forced release ends only when none is left
  a_pending_parked :
  assert property (@(posedge clk) disable iff (rst) (pending & ~parked) == '0);

  a_settle_no_pending :
  assert property (@(posedge clk) disable iff (rst) rel_settle |-> pending == '0);

  // The park store is taken for at most 15 * SEQ_WINDOW / 4 + 2 cycles after
  // the last forcing cell, outside an egress flush
  localparam int FORCE_LIMIT = 15 * SEQ_WINDOW / 4 + 2;

  int unsigned force_age;
  logic        force_flushed;

  always_ff @(posedge clk) begin
    if (rst || !force_on || force_move) begin
      force_age     <= 0;
      force_flushed <= flush_active;
    end else begin
      force_age     <= force_age + 1;
      force_flushed <= force_flushed || flush_active;
    end
  end

  a_park_time :
  assert property (@(posedge clk) disable iff (rst)
      force_on && !force_flushed && !flush_active |-> force_age < FORCE_LIMIT);

  // --------------------------------------------------------------------------
  // Gaps
  // --------------------------------------------------------------------------
  // A gap goes out with a release of its flow, or alone two cycles after the
  // pick of a flow whose timer has expired with nothing held. A flow in that
  // state must not keep its open packet, whose credits its next cell can need.
  a_gap_flow :
  assert property (@(posedge clk) disable iff (rst)
      gap_valid && rel_valid |-> gap_src == rel_src && gap_class == rel_class);

  logic [       1:0] alone_pipe;
  logic [FLOW_W-1:0] alone_flow   [2];
  logic              gap_rel_prev;

  always_ff @(posedge clk) begin
    if (rst) begin
      alone_pipe   <= '0;
      gap_rel_prev <= 1'b0;
    end else begin
      alone_pipe   <= {alone_pipe[0], gap_alone};
      gap_rel_prev <= gap_valid && rel_valid;
    end
    alone_flow[0] <= rel_flow;
    alone_flow[1] <= alone_flow[0];
  end

  a_gap_alone_from_step :
  assert property (@(posedge clk) disable iff (rst)
      gap_valid && !rel_valid
      |-> alone_pipe[1] && FLOW_W'({gap_src, gap_class}) == alone_flow[1]);

  a_gap_alone_sent :
  assert property (@(posedge clk) disable iff (rst)
      gap_alone ##1 !flush_active ##1 !flush_active |-> gap_valid && !rel_valid);

  // Reassembly can hold an open packet of a flow only if the flow has
  // released a cell since its last gap alone or flush
  logic [FLOWS-1:0] since_gap;

  always_ff @(posedge clk) begin
    if (rst || flush_restore) begin
      since_gap <= '0;
    end else begin
      if (rel_go) since_gap[rel_flow] <= 1'b1;
      if (gap_alone) since_gap[rel_flow] <= 1'b0;
    end
  end

  // A gap alone needs a known loss of its flow, which means that the
  // expected cell has been lost
  a_gap_alone_expired :
  assert property (@(posedge clk) disable iff (rst)
      gap_alone
      |-> timer[rel_flow] == T_PEND && held[rel_flow] == '0 && lost[rel_flow] != '0
          && known[rel_flow] != '0 && since_gap[rel_flow]
          && !(force_on && force_flow == rel_flow) && !flush_active);

  a_gap_alone_no_release :
  assert property (@(posedge clk) disable iff (rst) !(gap_alone && rel_go));

  // --------------------------------------------------------------------------
  // Known losses
  // --------------------------------------------------------------------------
  // The known-loss count of every flow is rebuilt from the events of its
  // rule. It rises by one at a failure of the flow's own known flow that
  // arms it, at a good cell dropped as lost and at a late cell. It falls by
  // the numbers that a timed gap, a step of a forced release, the end of a
  // forced release or a window move skips, measured from the expected
  // number and taken off in the next cycle, saturating at zero.
  function automatic logic [SEQ_W-1:0] less(logic [SEQ_W-1:0] count, logic [SEQ_W-1:0] taken);
    return (count > taken) ? count - taken : '0;
  endfunction

  logic [ SEQ_W-1:0] known_model    [FLOWS];
  logic              step_skip_due;
  logic [FLOW_W-1:0] step_skip_flow;
  logic [ SEQ_W-1:0] step_skip;
  logic              move_skip_due;
  logic [FLOW_W-1:0] move_skip_flow;
  logic [ SEQ_W-1:0] move_skip;
  logic              timed_step;
  logic [ SEQ_W-1:0] step_span;

  assign timed_step = rel_go && !rel_forced && timer[rel_flow] == T_PEND;
  assign step_span  = rel_seq - expected_view[rel_flow];

  always_ff @(posedge clk) begin
    if (rst) begin
      step_skip_due <= 1'b0;
      move_skip_due <= 1'b0;
      for (int index = 0; index < FLOWS; index++) known_model[index] <= '0;
    end else begin
      for (int index = 0; index < FLOWS; index++) begin
        logic [SEQ_W-1:0] count;
        logic             add;
        count = known_model[index];
        if (step_skip_due && step_skip_flow == FLOW_W'(index)) count = less(count, step_skip);
        if (move_skip_due && move_skip_flow == FLOW_W'(index)) count = less(count, move_skip);
        add = (fail_arm && fail_flow == FLOW_W'(index))
           || ((force_lost || case_late) && arr_flow == FLOW_W'(index));
        if (add && count != '1) count = count + 1'b1;
        known_model[index] <= flush_restore ? '0 : count;
      end
      step_skip_due <= !flush_restore
                    && ((rel_go && (timed_step || rel_forced) && step_span != '0) || rel_settle);
      step_skip_flow <= rel_flow;
      step_skip <= rel_settle ? force_target - expected_view[rel_flow] : step_span;
      move_skip_due <= !flush_restore && case_slide;
      move_skip_flow <= arr_flow;
      move_skip <= arr_seq - SEQ_W'(SEQ_WINDOW - 1) - expected_view[arr_flow];
    end
  end

  genvar known_flow;
  generate
    for (known_flow = 0; known_flow < FLOWS; known_flow++) begin : g_known
      a_known_count :
      assert property (@(posedge clk) disable iff (rst)
          known[known_flow] == known_model[known_flow]);
    end
  endgenerate

  // A timed gap that skips releases a cell held for at least the gap age
  // that the scan compared when the timer expired, because every cell that
  // becomes the lowest held cell restarts the timer or follows a restart.
  // Slots are counted here in 32 bits, so that a cell held for longer than
  // the slot counter takes to wrap is still measured.
  int unsigned                   slot_index;
  int unsigned                   slot_now;
  logic        [      SEQ_W-1:0] slot_last;
  int unsigned                   held_since [FLOWS] [SEQ_WINDOW];
  logic        [`ATQ_SLOT_W-1:0] expiry_age [FLOWS];

  assign slot_now = slot_index + ((SEQ_W'(slot_count) != slot_last) ? 1 : 0);

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_index <= 0;
      slot_last  <= '0;
    end else begin
      slot_index <= slot_now;
      slot_last  <= SEQ_W'(slot_count);
      if (store) held_since[arr_flow][store_pos] <= slot_now;
      if (place) held_since[force_flow][place_pos] <= slot_now;
    end
    for (int index = 0; index < FLOWS; index++) begin
      if (timer[index] == T_RUN) expiry_age[index] <= cfg_gap_age;
    end
  end

  a_gap_held_age :
  assert property (@(posedge clk) disable iff (rst)
      timed_step && step_span != '0 && !flush_active
      |-> slot_now - held_since[rel_flow][rel_seq[WIN_W-1:0]] >= 32'(expiry_age[rel_flow]));

  // Only a release that carries a gap counts in RSQ_GAP
  a_gap_event :
  assert property (@(posedge clk) disable iff (rst) ev_gap == gap_rel_prev);

  // A held cell always lies inside the window above the expected number
  a_store_in_window :
  assert property (@(posedge clk) disable iff (rst)
      store && !case_slide && !force_move |-> arr_dist < `ATQ_SEQ_W'(SEQ_WINDOW));

  // --------------------------------------------------------------------------
  // Elimination and flush
  // --------------------------------------------------------------------------
  a_elim_not_held :
  assert property (@(posedge clk) disable iff (rst) arr_elim |-> !store && credit_push);

  // A stale copy is kept under the flow rules or eliminated, and one behind
  // the expected number is always eliminated, never dropped as late
  a_stale_elim_only_stale :
  assert property (@(posedge clk) disable iff (rst) stale_elim |-> arr_stale && !arr_elim);

  a_stale_elim_not_held :
  assert property (@(posedge clk) disable iff (rst)
      stale_elim |-> !store && !park && !dropped && credit_push);

  a_stale_behind_elim :
  assert property (@(posedge clk) disable iff (rst)
      arr_stale && arr_dist[`ATQ_SEQ_W-1] |-> stale_elim);

  a_flush_not_held :
  assert property (@(posedge clk) disable iff (rst) flush_active |-> !store && !credit_push);

  a_flush_every_arrival :
  assert property (@(posedge clk) disable iff (rst) arr_valid && flush_active |-> arr_flush);

  a_flush_no_release :
  assert property (@(posedge clk) disable iff (rst) flush_active |-> !rel_valid);

  a_flush_no_credit :
  assert property (@(posedge clk) disable iff (rst) flush_active |-> !rsq_credit_valid);

  a_flush_backlog :
  assert property (@(posedge clk) disable iff (rst) flush_backlog < 3'd4);

  a_clear_agree :
  assert property (@(posedge clk) disable iff (rst) clear_agree);

  a_restore_store_free :
  assert property (@(posedge clk) disable iff (rst) flush_restore |-> !force_on && parked == '0);

  a_restore_in_flush :
  assert property (@(posedge clk) disable iff (rst) flush_restore |-> flush_active && rsq_idle);

  // Idle means no place in use, nothing held and nothing in flight
  logic [FLOWS-1:0] holding;

  always_comb begin
    for (int index = 0; index < FLOWS; index++) holding[index] = held[index] != '0;
  end

  // During a flush nothing is stored, and held cells are discarded one per
  // pick at phases 1 to 3 while the discard queue has room for every cell in
  // the pipeline. Without a discard that room can only grow. A pick at phase
  // 3 comes from a grant at phase 2, which no arrival blocks, so it discards
  // a cell unless a forced release takes it with nothing left below its
  // target. Such a forced release ends at that pick or the next, and the
  // flow is then picked as any other. Counting only the cycles of phases 1
  // to 3 with room, at most five pass without a discard while a cell is
  // held, and every flow is emptied once the cells held at the start of the
  // flush are gone. The room depends on the frees of the reassembly, which
  // go ahead of the discard queue.
  localparam int DISC_DEPTH = 4;
  localparam int FLUSH_PACE = 6;

  logic        flush_room;
  int unsigned flush_waited;

  assign flush_room = 32'(disc_count) + 32'(disc_in_flight) < DISC_DEPTH;

  always_ff @(posedge clk) begin
    if (rst || !flush_active || rel_go || (holding == '0 && !force_on)) flush_waited <= 0;
    else if (slot_phase >= 3'd1 && slot_phase <= 3'd3 && flush_room)
      flush_waited <= flush_waited + 1;
  end

  a_flush_pace :
  assert property (@(posedge clk) disable iff (rst) flush_waited < FLUSH_PACE);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (rst)
      rsq_idle |-> in_use == '0 && holding == '0 && !rsq_credit_valid && !rel_valid);

  genvar flow;
  generate
    for (flow = 0; flow < FLOWS; flow ++) begin : g_flow
      // The flow of a forced release keeps no ready flag until it ends
      a_ready_matches :
      assert property (@(posedge clk) disable iff (rst)
          !(force_on && force_flow == flow) |-> ready[flow] == held[flow][expected_view[flow][WIN_W-1:0]]);

      a_lost_room :
      assert property (@(posedge clk) disable iff (rst) lost[flow] != '1);

      // The previous values are kept in registers, because $past of these
      // per-flow signals was sampled wrongly in simulation
      logic [1:0] timer_prev;

      always_ff @(posedge clk) begin
        if (rst) timer_prev <= 2'd0;
        else timer_prev <= timer[flow];
      end

      // An expiry with nothing held leaves the timer pending exactly when
      // the flow has a known loss and has released a cell since its last
      // gap alone, and the pick then sends the gap alone while the count is
      // still above zero. Otherwise the timer waits.
      logic since_gap_prev;
      logic known_prev;
      logic held_prev;
      logic alone_prev;
      logic alone_due;

      assign alone_due = since_gap_prev && known_prev;

      always_ff @(posedge clk) begin
        if (rst) begin
          since_gap_prev <= 1'b0;
          known_prev     <= 1'b0;
          held_prev      <= 1'b0;
          alone_prev     <= 1'b0;
        end else begin
          since_gap_prev <= since_gap[flow];
          known_prev     <= known[flow] != '0;
          held_prev      <= held[flow] != '0;
          alone_prev     <= gap_alone && rel_flow == flow;
        end
      end

      a_wait_needs_no_gap :
      assert property (@(posedge clk) disable iff (rst)
          timer[flow] == T_WAIT && timer_prev == T_RUN |-> !held_prev && !alone_due);

      a_pend_needs_loss :
      assert property (@(posedge clk) disable iff (rst)
          timer[flow] == T_PEND && timer_prev == T_RUN && !held_prev |-> alone_due);

      a_wait_after_gap_alone :
      assert property (@(posedge clk) disable iff (rst)
          timer[flow] == T_WAIT && timer_prev == T_PEND |-> alone_prev == alone_due);

      // Restarts. A loss of the flow's own starts a stopped or waiting timer
      // and restarts any timer of a flow that holds nothing, a failure of
      // unknown flow starts only a stopped or waiting timer, and a cell held
      // below every other held cell restarts any timer but a stopped one.
      // The timer then runs from the slot of the event, whatever the scan
      // found in that cycle.
      logic             own_arm;
      logic             resting;
      logic             hold_lowest;
      logic             restart_due;
      logic [SEQ_W-1:0] restart_slot;

      assign own_arm = (fail_arm && fail_flow == flow) || (force_lost && arr_flow == flow);
      assign resting = timer[flow] == T_IDLE || timer[flow] == T_WAIT;
      assign hold_lowest = store && !case_slide && !force_move && arr_flow == flow
                        && arr_dist != '0 && (held[flow] & arr_between) == '0;

      always_ff @(posedge clk) begin
        if (rst) begin
          restart_due  <= 1'b0;
          restart_slot <= '0;
        end else begin
          restart_due <= !flush_restore
                      && ((own_arm && (held[flow] == '0 || resting)) || (gap_arm_all && resting)
                          || (hold_lowest && timer[flow] != T_IDLE));
          restart_slot <= SEQ_W'(slot_count);
        end
      end

      a_restart :
      assert property (@(posedge clk) disable iff (rst)
          restart_due |-> timer[flow] == T_RUN && timer_start[flow] == restart_slot)
      else
        $error("timer %0d from slot %0d, due at %0d", timer[flow], timer_start[flow], restart_slot);

      // Age of the timer in the 32-bit slot count, from the last event that
      // starts or restarts it: those above, a release and, while the flow is
      // armed, a window move or the end of a forced release. A restart at the
      // same slot count one turn later is still a new start here.
      logic        start_due;
      int unsigned start_slot;
      int unsigned age;
      logic        aged;
      logic        aged_prev;
      int unsigned overdue;

      assign start_due = (own_arm && (held[flow] == '0 || resting)) || (gap_arm_all && resting)
                      || (hold_lowest && timer[flow] != T_IDLE) || (rel_go && rel_flow == flow)
                      || (((case_slide && arr_flow == flow) || (rel_settle && rel_flow == flow))
                          && lost[flow] != '0);
      assign age = slot_now - start_slot;
      assign aged = age >= 32'(cfg_gap_age);

      always_ff @(posedge clk) begin
        if (rst) begin
          start_slot <= 0;
          aged_prev  <= 1'b0;
          overdue    <= 0;
        end else begin
          if (start_due) start_slot <= slot_now;
          aged_prev <= aged;
          overdue   <= (timer[flow] == T_RUN && aged && !start_due) ? overdue + 1 : 0;
        end
      end

      // A timer expires only once the gap age has run, compared with the
      // value of GAP_AGE in the cycle of the expiry, which can change while
      // the timer runs
      a_expiry_age :
      assert property (@(posedge clk) disable iff (rst)
          (timer[flow] == T_PEND || timer[flow] == T_WAIT) && timer_prev == T_RUN |-> aged_prev)
      else
        $error("expiry from slot %0d at slot %0d, GAP_AGE %0d", start_slot, slot_now, cfg_gap_age);

      // A running timer whose age has reached GAP_AGE expires within FLOWS
      // cycles, as the scan visits every flow once in that time, and leaves
      // T_RUN in the next cycle. The count passes FLOWS + 1 once, so a timer
      // that never leaves is reported once. A restart clears the count,
      // because it also cancels an expiry that the scan finds in its cycle.
      // GAP_AGE is taken as the unit sees it on cfg_gap_age in each cycle.
      // A write below the age of a running
      // timer starts the count from that cycle, and a write above it ends the
      // count. A flush restore or a reset stops the timer and clears it.
      a_expiry_due :
      assert property (@(posedge clk) disable iff (rst) overdue != FLOWS + 1)
      else $error("timer running at age %0d, GAP_AGE %0d", age, cfg_gap_age);

      // Outside a flush, a flow with its expected cell held, or with an
      // expired timer, is stepped within two rounds of the arbiter. The
      // cycles in which a forced release takes the pick are not counted,
      // and neither is the flow of the forced release, which has its own
      // bound. A flush is bounded by its discard pace below.
      int unsigned waited;
      int unsigned pend_waited;

      always_ff @(posedge clk) begin
        if (rst || flush_active || !ready[flow] || (rel_go && rel_flow == flow)) waited <= 0;
        else if (!force_take) waited <= waited + 1;
        if (rst || flush_active || timer[flow] != T_PEND || (force_on && force_flow == flow))
          pend_waited <= 0;
        else if (!force_take) pend_waited <= pend_waited + 1;
      end

      a_ready_served :
      assert property (@(posedge clk) disable iff (rst) waited < 2 * FLOWS);

      a_pend_served :
      assert property (@(posedge clk) disable iff (rst) pend_waited < 2 * FLOWS);
    end
  endgenerate

  // Mirror of the held sequence numbers: after each store, placement or end
  // of a forced release, every cell a flow holds is less than the window
  // above its expected number, so no two held cells share a place of the
  // bitmap. A flow in a forced release also holds cells above its target.
  bit          held_seq     [FLOWS][int];
  int          park_at      [int];
  logic        window_error;
  int unsigned touched_flow;
  logic        touched;

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (held_seq[index]) held_seq[index].delete();
      park_at.delete();
      window_error <= 1'b0;
      touched      <= 1'b0;
    end else begin
      window_error <= 1'b0;

      // Checked before the updates of this cycle, which a store of the
      // flow in the next phase can already have made
      if (touched) begin
        if (held_seq[touched_flow].size() > SEQ_WINDOW) window_error <= 1'b1;
        foreach (held_seq[touched_flow][seq]) begin
          if (((seq - int'(expected_view[touched_flow])) & 32'hFFFF) >= SEQ_WINDOW) begin
            window_error <= 1'b1;
            $error("flow %0d holds %0d outside the window above %0d", touched_flow, seq,
                   expected_view[touched_flow]);
          end
        end
      end

      if (flush_restore) begin
        foreach (held_seq[index]) held_seq[index].delete();
        park_at.delete();
      end
      if (rel_go) held_seq[rel_flow].delete(int'(rel_seq));
      if (place) begin
        if (!park_at.exists(int'(place_pos))) window_error <= 1'b1;
        else held_seq[force_flow][park_at[int'(place_pos)]] = 1'b1;
        park_at.delete(int'(place_pos));
      end
      if (store) held_seq[arr_flow][int'(arr_seq)] = 1'b1;
      if (park) park_at[int'(store_pos)] = int'(arr_seq);
      touched      <= (store && !(force_on && force_flow == arr_flow) && !force_move) || rel_settle;
      touched_flow <= rel_settle ? int'(rel_flow) : int'(arr_flow);
    end
  end

  a_held_in_window :
  assert property (@(posedge clk) disable iff (rst) !window_error);

  // --------------------------------------------------------------------------
  // Release order
  // --------------------------------------------------------------------------
  logic [`ATQ_SEQ_W-1:0] last_seq[FLOWS];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int index = 0; index < FLOWS; index++) last_seq[index] <= '1;
    end else if (flush_restore) begin
      for (int index = 0; index < FLOWS; index++) last_seq[index] <= '1;
    end else if (rel_go) begin
      last_seq[rel_flow] <= rel_seq;
    end
  end

  a_release_consecutive :
  assert property (@(posedge clk) disable iff (rst)
      rel_go && !rel_gap |-> rel_seq == last_seq[rel_flow] + 1'b1);

  logic [`ATQ_SEQ_W-1:0] rel_step;

  assign rel_step = rel_seq - last_seq[rel_flow] - 1'b1;

  a_release_forward :
  assert property (@(posedge clk) disable iff (rst) rel_go |-> !rel_step[`ATQ_SEQ_W-1]);

  // --------------------------------------------------------------------------
  // Credit returns
  // --------------------------------------------------------------------------
  a_credit_room :
  assert property (@(posedge clk) disable iff (rst) credit_push |-> credit_count != 3'd4);

  a_credit_hold :
  assert property (@(posedge clk) disable iff (rst)
      rsq_credit_valid && !rsq_credit_ready |=> rsq_credit_valid || flush_active);

endmodule

bind atq_rsq atq_rsq_chk #(
    .N_PORTS   (N_PORTS),
    .CELL_DEPTH(CELL_DEPTH),
    .SEQ_WINDOW(SEQ_WINDOW)
) u_rsq_chk (
    .clk             (clk),
    .rst             (rst),
    .slot_phase      (slot_phase),
    .slot_count      (slot_count),
    .cfg_gap_age     (cfg_gap_age),
    .s_p0_valid      (s_p0_valid),
    .s_p1_valid      (s_p1_valid),
    .chk_p0_valid    (chk_p0_valid),
    .chk_p1_valid    (chk_p1_valid),
    .rd_req          (rd_req),
    .rd_valid        (rd_valid),
    .free_valid      (free_valid),
    .free_addr       (free_addr),
    .rel_valid       (rel_valid),
    .rel_src         (rel_src),
    .rel_class       (rel_class),
    .gap_valid       (gap_valid),
    .gap_src         (gap_src),
    .gap_class       (gap_class),
    .ev_gap          (ev[`ATQ_EV_RSQ_GAP]),
    .rsq_credit_valid(rsq_credit_valid),
    .rsq_credit_ready(rsq_credit_ready),
    .flush_active    (flush_active),
    .flush_restore   (u_flow.flush_restore),
    .clear_agree     (&u_flow.clear_copy || !(|u_flow.clear_copy)),
    .rsq_idle        (rsq_idle),
    .arr_valid       (arr_valid),
    .lookup          ((slot_phase == 3'd0 && chk_p0_valid) || u_arrive.wait1_valid_reg),
    .lookup_flow     (lookup_flow),
    .arr_forced      (u_flow.force_reg && u_flow.force_flow_reg == arr_flow),
    .rel_forced      (u_flow.rel_forced),
    .force_target    (u_flow.force_target_reg),
    .arr_elim        (arr_elim),
    .arr_stale       (arr_stale),
    .stale_elim      (stale_elim),
    .dropped         (dropped),
    .arr_flush       (arr_flush),
    .arr_seq         (arr_cell[`ATQ_HDR_SEQ]),
    .arr_dist        (u_flow.arr_dist_reg),
    .tw_answer       (tw_p0_out_valid),
    .list_free       (list_free),
    .list_addr       (list_addr),
    .disc_push       (disc_push),
    .disc_count      (u_discard.count),
    .disc_in_flight  (out_in_flight),
    .pick_valid      (pick_valid),
    .pick_sel        (pick_sel),
    .flush_backlog   (flush_pend_reg),
    .arr_good        (arr_good),
    .arr_flow        (arr_flow),
    .arr_sel         (u_flow.arr_sel_reg),
    .arr_row         (u_flow.arr_row_reg),
    .store           (store),
    .park            (park),
    .store_addr      (alloc_addr),
    .store_pos       (store_pos),
    .alloc_ready     (u_free.alloc_ready),
    .free_overflow   (u_free.free_overflow),
    .rel_go          (rel_go),
    .rel_flow        (rel_flow),
    .rel_seq         (u_flow.rel_seq),
    .rel_gap         (rel_gap),
    .gap_alone       (gap_alone),
    .force_take      (u_pick.force_take),
    .rel_settle      (u_flow.rel_settle),
    .place           (place_valid),
    .place_pos       (place_pos),
    .force_start     (u_flow.force_start),
    .force_move      (u_flow.force_move),
    .pending         (u_flow.pend_reg),
    .case_slide      (u_flow.case_slide),
    .case_late       (u_flow.case_late),
    .force_lost      (u_flow.force_lost),
    .fail_arm        (fail_arm),
    .fail_flow       (fail_flow),
    .gap_arm_all     (gap_arm_all_in),
    .force_on        (u_flow.force_reg),
    .force_flow      (u_flow.force_flow_reg),
    .parked          (u_flow.park_reg),
    .force_mask      (u_flow.force_mask_reg),
    .credit_push     (credit_push),
    .credit_count    (u_credit.count),
    .ready           (u_flow.ready_view),
    .step_valid      (u_flow.step_valid_reg),
    .step_flow       (u_flow.step_flow_reg),
    .step_exp        (u_flow.step_exp_reg),
    .candidate       (u_pick.candidate),
    .expected        (u_flow.exp_reg),
    .held            (u_flow.held_reg),
    .lost            (u_flow.lost_reg),
    .known           (u_flow.known_reg),
    .timer           (u_flow.timer_reg),
    .timer_start     (u_flow.start_reg)
);
