// ============================================================================
// rsq_cases.svh : directed and random cases of the resequencer testbench
// ============================================================================

// In order on one plane
task automatic case_in_order();
  for (int seq = 0; seq < 12; seq++) send(0, 1, 1, seq);
  finish_case("in_order");
endtask

// Both outlets in one cycle, plane 1 carrying the earlier cell, then the
// same flow on both in order
task automatic case_same_cycle();
  send(0, 2, 2, 1);
  send(1, 2, 2, 0);
  send(0, 2, 2, 2);
  send(1, 2, 2, 3);
  send(0, 2, 2, 5);
  send(1, 2, 2, 4);
  finish_case("same_cycle");
endtask

// Thirty held cells drain one per cycle while another flow keeps arriving
task automatic case_burst();
  for (int seq = 1; seq <= 30; seq++) send(0, 3, 3, seq);
  for (int seq = 0; seq < 30; seq++) send(1, 4, 1, seq);
  send(1, 3, 3, 0);
  for (int seq = 30; seq < 40; seq++) send(1, 4, 1, seq);
  for (int seq = 31; seq < 36; seq++) send(0, 3, 3, seq);
  finish_case("burst");
endtask

// A sole copy fails with its flow known from the sideband, later cells wait
// for the gap
task automatic case_loss_gap();
  send(0, 5, 0, 0, V_CRC);
  send(1, 5, 0, 1);
  send(1, 5, 0, 2);
  finish_case("loss_gap");
endtask

// Two lost cells within one gap age keep the flow armed for a second gap
task automatic case_two_losses();
  send(0, 6, 1, 0, V_CRC);
  send(1, 6, 1, 1);
  send(1, 6, 1, 2);
  send(0, 6, 1, 3, V_SB);
  send(1, 6, 1, 4);
  finish_case("two_losses");
endtask

// The last cell of a packet is lost with nothing behind it. The expected
// number stays, and the next packet arrives out of order after the timer
// has run out, so no good cell may be dropped.
task automatic case_gap_nothing_held();
  for (int seq = 0; seq < 23; seq++) send(0, 7, 2, seq);
  send(0, 7, 2, 23, V_CRC);
  wait_idle(4000, 0);
  wait_slots(GAP_AGE + GAP_SLACK + 5);
  send(0, 7, 2, 25);
  idle_slot[1] = 1;
  send(1, 7, 2, 24);
  wait_slots(4);
  idle_slot[1] = 0;
  for (int seq = 26; seq < 30; seq++) send(0, 7, 2, seq);
  finish_case("gap_nothing_held");
endtask

// The last cell of a packet fails with nothing held behind it, in the slot
// of the cell before it. When the timer runs out, a gap goes to reassembly
// alone, so that the open packet is discarded and its credits return. The
// expected number stays, and the next packet is held and released in order
// behind a timed gap.
task automatic case_last_lost();
  int flow = flow_of(3, 1);
  int others = 0;
  for (int seq = 0; seq < 23; seq++) send(seq % 2, 3, 1, seq);
  send(1, 3, 1, 23, V_CRC);
  wait_idle(4000, 0);
  if (got_alone[flow] != 0) begin
    $display("ERROR: last_lost: gap alone before the timer ran out");
    errors++;
  end
  wait_slots(GAP_AGE + GAP_SLACK);
  for (int f = 0; f < FLOWS; f++) if (f != flow) others += got_alone[f];
  if (got_alone[flow] != 1 || others != 0) begin
    $display(
        "ERROR: last_lost: %0d gaps alone in flow %0d and %0d in other flows, expected 1 and 0",
        got_alone[flow], flow, others);
    errors++;
  end
  for (int seq = 24; seq < 30; seq++) send(seq % 2, 3, 1, seq);
  finish_case("last_lost");
  if (got_alone[flow] != 1 || released[flow] != 29) begin
    $display("ERROR: last_lost: %0d gaps alone, %0d released", got_alone[flow], released[flow]);
    errors++;
  end
endtask

// The sequence number wraps while a gap times out
task automatic case_wrap_gap();
  int flow = flow_of(8, 3);
  for (int seq = 0; seq < 65534; seq += 2) begin
    send(0, 8, 3, seq);
    send(1, 8, 3, seq + 1);
    while (plane_queue[0].size() > 2 || seq - freed[flow] > 60) @(posedge clk);
  end
  wait_idle(20000);
  send(0, 8, 3, 65534, V_CRC);
  send(1, 8, 3, 65535);
  send(1, 8, 3, 0);
  send(1, 8, 3, 1);
  send(0, 8, 3, 2, V_CRC);
  send(0, 8, 3, 3);
  finish_case("wrap_gap");
endtask

// A cell skipped by a gap arrives afterwards and is late
task automatic case_late();
  send(0, 9, 1, 1, V_CRC);
  send(1, 9, 1, 2);
  wait_idle();
  send(0, 9, 1, 0);
  send(0, 9, 1, 3);
  finish_case("late");
endtask

// A failure of unknown flow arms every flow. The failing flow gets its gap,
// and another flow that only reorders is released without one.
task automatic case_blind();
  send(0, 10, 2, 0, V_BLIND);
  send(1, 10, 2, 1);
  send(0, 11, 1, 1);
  idle_slot[1] = 1;
  send(1, 11, 1, 0);
  wait_slots(3);
  idle_slot[1] = 0;
  for (int seq = 2; seq < 6; seq++) send(0, 11, 1, seq);
  finish_case("blind");
endtask

// A cell beyond the window with nothing held moves the window up to it
task automatic case_slide();
  send(0, 12, 0, 0, V_CRC);
  wait_idle(4000, 0);
  send(0, 12, 0, SEQ_WINDOW + 6);
  wait_slots(2);
  for (int seq = 7; seq < SEQ_WINDOW + 6; seq++) send(1, 12, 0, seq);
  wait_idle();
  for (int seq = 1; seq < 7; seq++) send(0, 12, 0, seq);
  send(0, 12, 0, SEQ_WINDOW + 7);
  finish_case("slide");
endtask

// A cell beyond the window with cells held forces the gap at once
task automatic case_flush();
  send(0, 13, 3, 0, V_CRC);
  send(1, 13, 3, 1);
  send(1, 13, 3, 2);
  send(1, 13, 3, 3);
  wait_slots(6);
  send(0, 13, 3, SEQ_WINDOW + 6);
  wait_slots(6);
  send(0, 13, 3, SEQ_WINDOW + 7);
  send(0, 13, 3, SEQ_WINDOW + 8);
  wait_slots(4);
  send(1, 13, 3, 4);
  finish_case("flush");
endtask

// After a forced gap the next two cells arrive in one slot, the later one
// on plane 0, and neither may be dropped
task automatic case_flush_reorder();
  send(0, 13, 2, 0, V_CRC);
  send(1, 13, 2, 1);
  send(1, 13, 2, 2);
  send(1, 13, 2, 3);
  wait_slots(6);
  send(0, 13, 2, SEQ_WINDOW + 6);
  wait_slots(3);
  send(0, 13, 2, SEQ_WINDOW + 8);
  send(1, 13, 2, SEQ_WINDOW + 7);
  finish_case("flush_reorder");
endtask

// Reset in mid-traffic, with a cell in the first cycle after it
task automatic case_reset_mid();
  for (int seq = 0; seq < 20; seq++) begin
    send(0, 15, 2, seq + 1);
    send(1, 15, 2, seq == 0 ? 0 : seq + 20);
  end
  wait_slots(7);
  repeat (2) @(posedge clk);
  do_reset(3, 1);
  send(1, 14, 1, 1);
  finish_case("reset_mid");
endtask

// Random traffic over both planes with rare losses
task automatic case_random(int slots, int loss_per_mille);
  int next_seq        [FLOWS];
  int sent            [FLOWS];
  int flows_used = 24;
  for (int f = 0; f < FLOWS; f++) begin
    next_seq[f] = 0;
    sent[f]     = 0;
  end
  for (int slot = 0; slot < slots; slot++) begin
    for (int p = 0; p < 2; p++) begin
      if (plane_queue[p].size() < 3 && ($urandom % 10) != 0) begin
        int flow = $urandom % flows_used;
        int src = flow / `ATQ_CLASSES;
        int cls = flow % `ATQ_CLASSES;
        int verdict = V_GOOD;
        if (sent[flow] - freed[flow] - failed[flow] < 24) begin
          if (($urandom % 1000) < loss_per_mille) verdict = ($urandom % 2) ? V_CRC : V_SB;
          send(p, src, cls, next_seq[flow], verdict);
          next_seq[flow] = (next_seq[flow] + 1) & 16'hFFFF;
          sent[flow]++;
        end
      end
    end
    wait_slots(1);
  end
  finish_case($sformatf("random_%0d", loss_per_mille), 20000);
endtask

// Random traffic with replicated protected cells. The twin answers follow
// the arrival order and the losses, as the twin records give them.
int rnd_next_seq[FLOWS];
int rnd_sent    [FLOWS];

task automatic random_reset();
  for (int f = 0; f < FLOWS; f++) begin
    rnd_next_seq[f] = 0;
    rnd_sent[f]     = 0;
    freed[f]        = 0;
    failed[f]       = 0;
  end
  twin_seen.delete();
endtask

task automatic random_traffic(int slots, int loss_per_mille);
  int flows_used = 24;
  for (int slot = 0; slot < slots; slot++) begin
    for (int p = 0; p < 2; p++) begin
      if (plane_queue[p].size() < 3 && ($urandom % 10) != 0) begin
        int flow = $urandom % flows_used;
        int src = flow / `ATQ_CLASSES;
        int cls = flow % `ATQ_CLASSES;
        int v0 = V_GOOD;
        int v1 = V_GOOD;
        if (rnd_sent[flow] - freed[flow] - failed[flow] < 24) begin
          if (($urandom % 1000) < loss_per_mille) v0 = ($urandom % 2) ? V_CRC : V_SB;
          if (($urandom % 1000) < loss_per_mille) v1 = ($urandom % 2) ? V_CRC : V_SB;
          if (cls == 0 && plane_queue[1-p].size() < 3) begin
            send_pair(src, rnd_next_seq[flow], v0, v1, 0, 0);
            rnd_sent[flow] += 2;
          end else begin
            send(p, src, cls, rnd_next_seq[flow], v0);
            rnd_sent[flow]++;
          end
          rnd_next_seq[flow] = (rnd_next_seq[flow] + 1) & 16'hFFFF;
        end
      end
    end
    wait_slots(1);
  end
endtask

task automatic case_random_pairs(int slots, int loss_per_mille);
  auto_tags = 1;
  random_reset();
  random_traffic(slots, loss_per_mille);
  finish_case($sformatf("random_pairs_%0d", loss_per_mille), 20000);
  auto_tags = 0;
endtask

// Flushes in the middle of random traffic, with cells arriving during each
// flush. Every source starts its flows again from 0 after the restore.
task automatic case_random_flush(int rounds, int slots, int loss_per_mille);
  auto_tags = 1;
  random_reset();
  for (int round = 0; round < rounds; round++) begin
    random_traffic(slots, loss_per_mille);
    flush_begin();
    random_traffic(8, loss_per_mille);
    flush_wait_idle();
    restore_egress();
    random_reset();
  end
  random_traffic(slots, loss_per_mille);
  finish_case($sformatf("random_flush_%0d", loss_per_mille), 20000);
  auto_tags = 0;
endtask

// Both copies in one cycle, the copy on plane 1 eliminated
task automatic case_twins_same_cycle();
  for (int seq = 0; seq < 4; seq++) send_pair(2, seq, V_GOOD, V_GOOD, 0, 1);
  finish_case("twins_same_cycle");
endtask

// Each leader passes slots before its twin, which is eliminated and not
// counted late, once with the leader on each plane
task automatic case_twin_after_leader();
  idle_slot[1] = 1;
  for (int seq = 0; seq < 3; seq++) send_pair(3, seq, V_GOOD, V_GOOD, 0, 1);
  wait_slots(6);
  idle_slot[1] = 0;
  wait_idle(4000, 0);
  idle_slot[0] = 1;
  send_pair(3, 3, V_GOOD, V_GOOD, 1, 0);
  wait_slots(6);
  idle_slot[0] = 0;
  send(0, 3, 0, 4);
  finish_case("twin_after_leader");
endtask

// A good cell behind the expected number and without a tag is late, also
// when it is a copy of a pair
task automatic case_untagged_late();
  for (int seq = 0; seq < 3; seq++) send(0, 4, 1, seq);
  send_pair(4, 0, V_GOOD, V_GOOD, 0, 1);
  wait_idle(4000, 0);
  send(1, 4, 1, 1);
  send(0, 4, 0, 0);
  send(0, 4, 0, 1);
  finish_case("untagged_late");
endtask

// A failed copy whose twin can still deliver arms no timer. The cell held
// behind it waits past the gap age, and the twin then releases both cells
// without a gap.
task automatic case_sole_clear();
  idle_slot[1] = 1;
  send_pair(5, 0, V_CRC, V_GOOD, 0, 0, 0, 1);
  send(0, 5, 0, 1);
  wait_slots(GAP_AGE + GAP_SLACK + 10);
  if (got_gaps != exp_gaps || ref_queue[flow_of(5, 0)].size() != 0) begin
    $display("ERROR: sole_clear: a cell was released before its twin arrived");
    errors++;
  end
  idle_slot[1] = 0;
  finish_case("sole_clear");
endtask

// A protected flow near 65,535 loses both copies of one cell. The second
// failure is the sole copy, the timer runs out while the held cells sit
// across the wrap, and later cells arrive in order.
task automatic case_wrap_sole();
  int flow = flow_of(9, 0);
  for (int seq = 0; seq < 65534; seq += 2) begin
    send(0, 9, 0, seq);
    send(1, 9, 0, seq + 1);
    while (plane_queue[0].size() > 2 || seq - freed[flow] > 60) @(posedge clk);
  end
  wait_idle(20000);
  send(0, 9, 0, 65534);
  send_pair(9, 65535, V_CRC, V_SB, 0, 0, 0, 1);
  send(0, 9, 0, 0);
  send(1, 9, 0, 1);
  send(0, 9, 0, 2);
  wait_idle(4000);
  for (int seq = 3; seq < 8; seq++) send(seq % 2, 9, 0, seq);
  finish_case("wrap_sole");
endtask

// A flush discards the held cells and every arrival, then the restore
// leaves every flow expecting 0 with no lost cell and no timer
task automatic case_flush_egress();
  send(0, 6, 2, 0, V_CRC);
  for (int seq = 1; seq <= 5; seq++) send(1, 6, 2, seq);
  for (int seq = 0; seq < 10; seq++) send(0, 7, 1, seq);
  wait_idle(4000, 0);
  flush_begin();
  send(0, 6, 2, 6);
  send(0, 6, 2, 7);
  send(1, 7, 1, 10);
  send(1, 7, 1, 11, V_CRC);
  flush_wait_idle();
  restore_egress();
  send(0, 7, 1, 0);
  send(0, 7, 1, 1);
  send(1, 6, 2, 1);
  wait_slots(GAP_AGE + GAP_SLACK + 10);
  send(1, 6, 2, 0);
  finish_case("flush_egress");
endtask

// A flush that starts while a run of held cells is being released stops
// the run at once and discards the cells already in the pipeline
task automatic case_flush_inflight();
  int base;
  for (int seq = 1; seq <= 30; seq++) send(1, 10, 3, seq);
  wait_idle(4000, 0);
  base = got_released;
  send(0, 10, 3, 0);
  while (got_released == base) @(posedge clk);
  flush_begin();
  flush_wait_idle();
  restore_egress();
  send(0, 10, 3, 0);
  send(1, 10, 3, 1);
  finish_case("flush_inflight");
endtask

// An egress flush while five flows each hold a long run whose first cell is
// held, so that all five are ready. The five take the picks in turn, one per
// phase, so two of them are picked only at phases that discard nothing
// until the other three are empty. They are served by the discard pace of
// the flush, not within the release bound.
task automatic case_flush_ready();
  int run = 40;
  for (int seq = 1; seq <= run; seq++) begin
    for (int src = 1; src <= 5; src++) send((src + seq) % 2, src, 2, seq);
  end
  wait_idle(8000, 0);
  for (int src = 1; src <= 5; src++) send(src % 2, src, 2, 0);
  while (plane_queue[0].size() != 0 || plane_queue[1].size() != 0 || on_link_valid[0]
         || on_link_valid[1]) begin
    @(posedge clk);
  end
  flush_begin();
  flush_wait_idle();
  restore_egress();
  for (int src = 1; src <= 5; src++) send(src % 2, src, 2, 0);
  finish_case("flush_ready");
endtask

// The cells after a forced move arrive one per slot on plane 0. The release
// of three held cells ends at phase 3 of the next slot, so the first of them
// is a second forcing cell and moves the target of the forced release, and
// the second moves the window again. No cell is dropped.
task automatic case_settle_arrival();
  int late_before;
  send(0, 11, 2, 0, V_CRC);
  send(1, 11, 2, 1);
  send(1, 11, 2, 2);
  send(1, 11, 2, 3);
  wait_idle(4000, 0);
  late_before = got_late;
  send(0, 11, 2, SEQ_WINDOW + 6);
  send(0, 11, 2, SEQ_WINDOW + 7);
  send(0, 11, 2, SEQ_WINDOW + 8);
  finish_case("settle_arrival");
  if (got_late != late_before) begin
    $display("ERROR: settle_arrival: %0d cells late", got_late - late_before);
    errors++;
  end
endtask

// A long forced release with cells of the flow on both outlets in every
// slot throughout it. Cell 0 is missing without a failure, so no timer runs,
// 1 to K are held, and the forcing cell moves the expected number to K + 1.
// The cells from the forcing cell down to K + 1 then arrive two per slot,
// highest first, so that the early ones find their positions taken by held
// cells below the target and are parked. One of the last cells of the
// stream fails, so its flow waits for a timed gap.
task automatic case_forced_stream();
  int parked_before = parked_count;
  int placed_before = placed_count;
  int late_before = got_late;
  int force_before = force_count;
  int k = SEQ_WINDOW * 5 / 8;
  int s = SEQ_WINDOW + k;
  for (int seq = 1; seq <= k; seq++) send(seq % 2, 9, 1, seq);
  wait_idle(8000, 0);
  force_longest = 0;
  send(0, 9, 1, s);
  send(1, 9, 1, s - 1);
  for (int seq = s - 2; seq > k; seq -= 2) begin
    send(0, 9, 1, seq, (seq == k + 4) ? V_CRC : V_GOOD);
    if (seq - 1 > k) send(1, 9, 1, seq - 1);
  end
  finish_case("forced_stream", 8000);
  $display("forced_stream: %0d cells parked, %0d placed, store taken %0d cycles",
           parked_count - parked_before, placed_count - placed_before, force_longest);
  if (parked_count - parked_before < SEQ_WINDOW / 8
      || placed_count != placed_before + parked_count - parked_before
      || force_count != force_before + 1) begin
    $display("ERROR: forced_stream: parked %0d, placed %0d", parked_count - parked_before,
             placed_count - placed_before);
    errors++;
  end
  if (got_late != late_before) begin
    $display("ERROR: forced_stream: %0d cells late", got_late - late_before);
    errors++;
  end
endtask

// Second forcing cells during a long forced release: one in the slot of the
// forcing cell on plane 1 and one three slots later. Each moves the target
// of the forced release and is held. A forcing cell of another flow of the
// egress while the store is taken is dropped, counted late and lost, and a
// flow with nothing held moves its window in the same time, because that
// needs no store. The missing cells of the first flow then arrive and every
// cell of it is released.
task automatic case_forced_beyond();
  int flow = flow_of(8, 3);
  int force_before = force_count;
  int extend_before = extend_count;
  int k = SEQ_WINDOW * 5 / 8;
  int s = SEQ_WINDOW + k;
  for (int seq = 1; seq <= k; seq++) send(seq % 2, 8, 3, seq);
  send(1, 7, 2, 1);
  send(1, 7, 2, 2);
  wait_idle(8000, 0);
  ref_store_drop[key_of(flow_of(7, 2), SEQ_WINDOW+5)] = 1;
  send(0, 8, 3, s);
  send(1, 8, 3, s + 3);
  wait_slots(3);
  send(0, 8, 3, s + 5);
  send(0, 7, 2, SEQ_WINDOW + 5);
  send(1, 6, 2, SEQ_WINDOW + 9);
  wait_idle(8000, 0);
  send(0, 8, 3, s + 9);
  wait_slots(2);
  for (int seq = k + 10; seq < s + 9; seq++) begin
    if (seq != s && seq != s + 3 && seq != s + 5) send(seq % 2, 8, 3, seq);
  end
  finish_case("forced_beyond", 8000);
  if (ref_store_drop.size() != 0 || force_count != force_before + 1
      || extend_count != extend_before + 2 || any_held(
          flow
      )) begin
    $display("ERROR: forced_beyond: %0d cells never sent, %0d moves, %0d target moves",
             ref_store_drop.size(), force_count - force_before, extend_count - extend_before);
    errors++;
  end
endtask

// The first failing case of the forced move: cell 800 is lost, 801 to the
// one two below the window above 800 are held, and the last two cells of
// the window arrive in one slot, the higher one first. Every good cell is
// delivered and none is late. No held cell lies below the new expected
// number 801, so the move takes effect at once and the store is not taken.
task automatic case_forced_dr26();
  int flow = flow_of(14, 3);
  int force_before = force_count;
  int late_before;
  for (int seq = 0; seq < 800; seq += 2) begin
    send(0, 14, 3, seq);
    send(1, 14, 3, seq + 1);
    while (plane_queue[0].size() > 2) @(posedge clk);
  end
  for (int seq = 801; seq <= 800 + SEQ_WINDOW - 2; seq++) send(seq % 2, 14, 3, seq);
  wait_idle(20000, 0);
  late_before = got_late;
  send(0, 14, 3, 800, V_CRC);
  send(1, 1, 3, 0);
  send(0, 14, 3, 800 + SEQ_WINDOW);
  send(1, 14, 3, 800 + SEQ_WINDOW - 1);
  finish_case("forced_dr26");
  if (got_late != late_before || released[flow] != 800 + SEQ_WINDOW
      || force_count != force_before) begin
    $display("ERROR: forced_dr26: %0d late, %0d released, %0d forced releases",
             got_late - late_before, released[flow], force_count - force_before);
    errors++;
  end
endtask

// Two flows that each lost cell 0 and hold 1 to SEQ_WINDOW - 2 receive
// their forcing cells in one slot, one on each plane. No held cell lies
// below the new expected number 1, so both moves take effect at once
// without the park store, and every good cell of both flows is released
// in order.
task automatic case_forced_dr29();
  int flow_a = flow_of(5, 1);
  int flow_b = flow_of(6, 2);
  int force_before = force_count;
  int late_before;
  for (int seq = 1; seq <= SEQ_WINDOW - 2; seq++) begin
    send(0, 5, 1, seq);
    send(1, 6, 2, seq);
  end
  wait_idle(8000, 0);
  late_before = got_late;
  send(0, 5, 1, 0, V_CRC);
  send(1, 6, 2, 0, V_CRC);
  send(0, 5, 1, SEQ_WINDOW);
  send(1, 6, 2, SEQ_WINDOW);
  send(0, 5, 1, SEQ_WINDOW - 1);
  send(1, 6, 2, SEQ_WINDOW - 1);
  finish_case("forced_dr29", 8000);
  if (got_late != late_before || released[flow_a] != SEQ_WINDOW
      || released[flow_b] != SEQ_WINDOW || force_count != force_before) begin
    $display("ERROR: forced_dr29: %0d late, %0d and %0d released, %0d forced releases",
             got_late - late_before, released[flow_a], released[flow_b],
             force_count - force_before);
    errors++;
  end
endtask

// A second loss inside the window around the forcing cell. The park store
// is free once the forced release ends, long before the gap timer of that
// flow runs out, and a forcing cell of another flow of the egress is then
// handled as a window move.
task automatic case_forced_dr27();
  int flow = flow_of(3, 2);
  int force_before = force_count;
  bit freed_store;
  for (int seq = 1; seq < SEQ_WINDOW; seq++) send(seq % 2, 3, 2, seq);
  send(1, 4, 1, 1);
  send(1, 4, 1, 2);
  send(1, 4, 1, 3);
  wait_idle(8000, 0);
  send(0, 3, 2, 0, V_CRC);
  send(1, 4, 1, 0, V_CRC);
  send(0, 3, 2, SEQ_WINDOW + 5);
  send(1, 3, 2, SEQ_WINDOW + 4);
  send(0, 3, 2, SEQ_WINDOW + 3);
  send(1, 3, 2, SEQ_WINDOW + 2, V_CRC);
  send(0, 3, 2, SEQ_WINDOW + 1);
  send(1, 3, 2, SEQ_WINDOW);
  wait_slots(8);
  freed_store = !u_dut.u_flow.force_reg && u_dut.u_flow.park_reg == '0;
  if (!freed_store || ref_lost[flow] == 0) begin
    $display("ERROR: forced_dr27: store taken %0d, flow %0d lost %0d", !freed_store, flow,
             ref_lost[flow]);
    errors++;
  end
  send(0, 4, 1, SEQ_WINDOW + 3);
  finish_case("forced_dr27");
  if (force_count != force_before + 2) begin
    $display("ERROR: forced_dr27: %0d moves", force_count - force_before);
    errors++;
  end
endtask

// An egress flush that starts during a long forced release. The restore
// waits until the forced release has ended and the park store is free.
task automatic case_flush_forced();
  int k = SEQ_WINDOW * 5 / 8;
  int s = SEQ_WINDOW + k;
  bit seen_busy = 0;
  bit left_early = 0;
  for (int seq = 1; seq <= k; seq++) send(seq % 2, 10, 2, seq);
  wait_idle(8000, 0);
  send(0, 10, 2, s);
  send(1, 10, 2, s - 1);
  while (!u_dut.u_flow.force_reg) @(posedge clk);
  flush_begin();
  fork
    begin
      flush_wait_idle();
      restore_egress();
    end
    while (restore_req || flush_active) begin
      @(posedge clk);
      if (!rsq_force_idle) seen_busy = 1;
      if (u_dut.u_flow.flush_restore && u_dut.u_flow.force_reg) left_early = 1;
    end
  join
  if (!seen_busy || left_early) begin
    $display("ERROR: flush_forced: store seen taken %0d, restore during the forced release %0d",
             seen_busy, left_early);
    errors++;
  end
  finish_case("flush_forced", 8000);
endtask

// A protected flow sends one cell per slot with both copies in that slot,
// the plane 1 copy eliminated, after a backlog of held cells. The backlog
// must drain while the flow keeps its rate.
task automatic case_pair_backlog();
  int backlog = 20;
  int cells = 160;
  int slot_start;
  int drained = -1;
  probe_flow = flow_of(6, 0);
  for (int seq = 1; seq <= backlog; seq++) send_pair(6, seq, V_GOOD, V_GOOD, 0, 1);
  send_pair(6, 0, V_GOOD, V_GOOD, 0, 1);
  for (int seq = backlog + 1; seq < cells; seq++) send_pair(6, seq, V_GOOD, V_GOOD, 0, 1);
  wait_slots(backlog + 1);
  slot_start = now_slot;
  while (plane_queue[0].size() != 0) begin
    @(posedge clk);
    if (drained < 0 && slot_phase == 3'd0 && probe_held <= 1) drained = now_slot - slot_start;
  end
  $display("pair_backlog: %0d held cells drained in %0d slots at one cell per slot", backlog,
           drained);
  if (drained < 0 || drained > 2 * backlog) begin
    $display("ERROR: pair_backlog: the backlog of %0d cells did not drain", backlog);
    errors++;
  end
  finish_case("pair_backlog");
endtask

// A forced move against one to three held cells, with the next cells of the
// flow in the following slots on plane 0, or one slot later. The release of
// two or three held cells ends after phase 1 of the next slot, so a cell in
// that slot is a second forcing cell and moves the target. In the later
// variants cell 0 is never sent, so the flow has no lost cell.
task automatic case_settle_lookup();
  for (int held = 1; held <= 3; held++) begin
    for (int later = 0; later <= 1; later++) begin
      int src = 8 + held;
      if (later == 0) send(0, src, later, 0, V_CRC);
      for (int seq = 1; seq <= held; seq++) send(1, src, later, seq);
      wait_slots(held + 3);
      send(0, src, later, SEQ_WINDOW + held);
      if (later != 0) send(0, 1, 3, held - 1);
      send(0, src, later, SEQ_WINDOW + held + 1);
      send(0, src, later, SEQ_WINDOW + held + 2);
      wait_idle(4000, 0);
    end
  end
  finish_case("settle_lookup");
endtask

// A window slide on plane 0 and a held cell of the same flow on plane 1 in
// one slot, so that the slide is forwarded to the lookup of plane 1's cell
task automatic case_slide_same_slot();
  send(0, 12, 1, SEQ_WINDOW + 6);
  send(1, 12, 1, SEQ_WINDOW + 5);
  for (int seq = 7; seq < SEQ_WINDOW + 5; seq++) send(0, 12, 1, seq);
  finish_case("slide_same_slot", 8000);
endtask

// Counterexample of the pipeline model: cell 0 is slow and cell 1 fails.
// The move up to the cell one window ahead skips only 0, so the flow must
// stay armed for 1, and the cells behind it are released by a timed gap.
task automatic case_move_keeps_lost();
  send(0, 13, 1, 1, V_CRC);
  send(0, 13, 1, SEQ_WINDOW);
  for (int seq = 2; seq < SEQ_WINDOW; seq++) send(1, 13, 1, seq);
  wait_idle(8000, 0);
  send(0, 13, 1, 0);
  finish_case("move_keeps_lost", 8000);
endtask

// A forced release that ends below a skipped number. Cells 0 and 5 are
// missing without a failure, 1 to 4 and 6 to SEQ_WINDOW - 1 are held, and
// the forcing cell moves the expected number to 6. The release of 1 to 4
// ends with 5 skipped, so cell 6 must carry a gap.
task automatic case_settle_skip();
  for (int seq = 1; seq <= 4; seq++) send(seq % 2, 6, 1, seq);
  for (int seq = 6; seq < SEQ_WINDOW; seq++) send(seq % 2, 6, 1, seq);
  wait_idle(8000, 0);
  send(0, 6, 1, SEQ_WINDOW + 5);
  wait_slots(8);
  for (int seq = SEQ_WINDOW; seq < SEQ_WINDOW + 5; seq++) send(seq % 2, 6, 1, seq);
  finish_case("settle_skip", 8000);
endtask

// ==========================================================================
// Stale copies
// ==========================================================================
// The first copy of each pair is stale and arrives a slot before its twin,
// which is eliminated by its record. Cell 0 is released at once, cell 2 is
// held until cell 1 arrives, and neither is eliminated.
task automatic case_stale_first();
  int flow = flow_of(2, 0);
  int elim_before = exp_elim;
  idle_slot[1] = 1;
  send_stale_pair(2, 0, 1, 0, 0, 1);
  send_stale_pair(2, 2, 1, 0, 0, 1);
  wait_slots(4);
  idle_slot[1] = 0;
  wait_slots(4);
  send(0, 2, 0, 1);
  finish_case("stale_first");
  if (released[flow] != 3 || exp_elim != elim_before + 2) begin
    $display("ERROR: stale_first: %0d released, %0d eliminated", released[flow],
             exp_elim - elim_before);
    errors++;
  end
endtask

// A stale copy whose twin was released is behind the expected number and is
// eliminated, not counted late
task automatic case_stale_released();
  int late_before = got_late;
  idle_slot[1] = 1;
  for (int seq = 0; seq < 3; seq++) send_stale_pair(3, seq, 0, 1);
  wait_idle(4000, 0);
  idle_slot[1] = 0;
  send(0, 3, 0, 3);
  finish_case("stale_released");
  if (got_late != late_before || released[flow_of(3, 0)] != 4) begin
    $display("ERROR: stale_released: %0d late, %0d released", got_late - late_before,
             released[flow_of(3, 0)]);
    errors++;
  end
endtask

// A stale copy whose twin is held finds its number held and is eliminated.
// The held twin is released once when the missing cell arrives.
task automatic case_stale_held();
  int flow = flow_of(4, 0);
  idle_slot[1] = 1;
  send_stale_pair(4, 2, 0, 1);
  send_stale_pair(4, 3, 0, 1);
  wait_slots(4);
  idle_slot[1] = 0;
  wait_idle(4000, 0);
  send(0, 4, 0, 0);
  send(0, 4, 0, 1);
  finish_case("stale_held");
  if (released[flow] != 4) begin
    $display("ERROR: stale_held: %0d released", released[flow]);
    errors++;
  end
endtask

// Both copies stale: in one cycle, in different slots with each plane first,
// and ahead of the expected number. The first copy delivers the cell, the
// other is eliminated, and the flow goes on without a gap.
task automatic case_both_stale();
  int flow = flow_of(5, 0);
  int elim_before = exp_elim;
  int gaps_before = got_gaps;
  send_stale_pair(5, 0, 1, 1);
  idle_slot[1] = 1;
  send_stale_pair(5, 1, 1, 1);
  wait_slots(3);
  idle_slot[1] = 0;
  wait_idle(4000, 0);
  idle_slot[0] = 1;
  send_stale_pair(5, 2, 1, 1);
  wait_slots(3);
  idle_slot[0] = 0;
  wait_idle(4000, 0);
  send_stale_pair(5, 4, 1, 1);
  send_stale_pair(5, 5, 1, 1);
  wait_slots(4);
  send(0, 5, 0, 3);
  finish_case("both_stale");
  if (released[flow] != 6 || exp_elim != elim_before + 5 || got_gaps != gaps_before) begin
    $display("ERROR: both_stale: %0d released, %0d eliminated, %0d gaps", released[flow],
             exp_elim - elim_before, got_gaps - gaps_before);
    errors++;
  end
endtask

// Stale copies behind the expected number, just behind it and after a
// window move, are eliminated and never late. A stale copy beyond the
// window with nothing held moves the window like any good cell.
task automatic case_stale_behind();
  int late_before;
  for (int seq = 0; seq < 4; seq++) send(seq % 2, 6, 0, seq);
  wait_idle(4000, 0);
  late_before = got_late;
  send_stale_pair(6, 2, 1, 0, 0, 1);
  send_stale_pair(6, 4, 0, 1);
  wait_idle(4000, 0);
  send_stale_pair(6, SEQ_WINDOW + 8, 1, 1);
  wait_idle(4000, 0);
  send_stale_pair(6, 5, 1, 0, 0, 1);
  send(0, 6, 0, SEQ_WINDOW + 9);
  finish_case("stale_behind");
  if (got_late != late_before) begin
    $display("ERROR: stale_behind: %0d late", got_late - late_before);
    errors++;
  end
endtask

// A stale copy of a parked cell during a forced release finds its number
// parked and is eliminated
task automatic case_stale_parked();
  int k = SEQ_WINDOW * 5 / 8;
  int s = SEQ_WINDOW + k;
  int parked_before = parked_count;
  for (int seq = 1; seq <= k; seq++) send(seq % 2, 7, 0, seq);
  wait_idle(8000, 0);
  send_stale_pair(7, s, 1, 1);
  finish_case("stale_parked", 8000);
  if (parked_count != parked_before + 1) begin
    $display("ERROR: stale_parked: %0d cells parked", parked_count - parked_before);
    errors++;
  end
endtask

// ==========================================================================
// Two forcing cells of one flow in one slot
// ==========================================================================
// Cells 100 and 105 are lost and 101 to 100 + SEQ_WINDOW - 1 are held except
// 105. Two cells above the window arrive in one slot, once in each plane
// order: 100 + SEQ_WINDOW and the one after it, which moves the target
// again, and in the second pair of runs the two after those, so that the
// first of them already needs a forced release. Every good cell is
// delivered, none is late, and the flow then waits for its timed gap at 105.
task automatic dr30_run(int src, int cls, int offset, bit high_first);
  int flow = flow_of(src, cls);
  int base = 100;
  int late_before;
  for (int seq = 0; seq < base; seq += 2) begin
    send(0, src, cls, seq);
    send(1, src, cls, seq + 1);
    while (plane_queue[0].size() > 2) @(posedge clk);
  end
  for (int seq = base + 1; seq < base + SEQ_WINDOW; seq++) begin
    if (seq != base + 5) send(seq % 2, src, cls, seq);
  end
  wait_idle(20000, 0);
  late_before = got_late;
  send(0, src, cls, base, V_CRC);
  send(1, src, cls, base + 5, V_CRC);
  wait_slots(2);
  send(high_first ? 1 : 0, src, cls, base + SEQ_WINDOW + offset);
  send(high_first ? 0 : 1, src, cls, base + SEQ_WINDOW + offset + 1);
  finish_case($sformatf("forced_dr30_%0d_%0d", offset, high_first), 8000);
  if (got_late != late_before || released[flow] != base + SEQ_WINDOW) begin
    $display("ERROR: forced_dr30: %0d late, %0d released", got_late - late_before, released[flow]);
    errors++;
  end
endtask

task automatic case_forced_dr30();
  dr30_run(9, 1, 0, 0);
  do_reset(4);
  dr30_run(9, 1, 0, 1);
  do_reset(4);
  dr30_run(9, 2, 1, 0);
  do_reset(4);
  dr30_run(9, 2, 1, 1);
endtask

// ==========================================================================
// Known losses and the gap timer
// ==========================================================================
// The first cell of the first packet that starts above the window
function automatic int packet_above(int seq);
  return 24 * ((seq + 24) / 24);
endfunction

// Send the cells from first to last on alternate planes
task automatic send_run(int src, int cls, int first, int last);
  for (int seq = first; seq <= last; seq++) send(seq % 2, src, cls, seq);
endtask

// Cell 0 fails and a window move skips it, so the lost count stays and the
// known-loss count is back at zero. A later packet pauses in its middle for
// longer than the gap age, and is released whole with no gap alone.
task automatic case_move_pause();
  int errors_start = errors;
  int flow = flow_of(11, 1);
  int first = packet_above(SEQ_WINDOW);
  int pause = first + 8;
  send(0, 11, 1, 0, V_CRC);
  wait_idle(4000, 0);
  send(0, 11, 1, SEQ_WINDOW);
  wait_slots(2);
  send_run(11, 1, 1, SEQ_WINDOW - 1);
  send_run(11, 1, SEQ_WINDOW + 1, pause);
  wait_idle(8000, 0);
  wait_slots(GAP_AGE + GAP_SLACK + 5);
  if (got_alone[flow] != 0) begin
    $display("ERROR: move_pause: gap alone during the pause of a packet");
    errors++;
  end
  send_run(11, 1, pause + 1, first + 23);
  settle_case("move_pause", 8000);
  if (got_alone[flow] != 0 || released[flow] != first + 23 || ref_lost[flow] == 0) begin
    $display("ERROR: move_pause: %0d gaps alone, %0d released, lost %0d", got_alone[flow],
             released[flow], ref_lost[flow]);
    errors++;
  end
  case_result("move_pause", errors_start);
endtask

// A failure of unknown flow arms every flow and names none. A packet that
// pauses in its middle for longer than the gap age is released whole, and
// no flow sends a gap alone. The failed cell was the first of another flow,
// whose next cell is released behind a timed gap.
task automatic case_blind_pause();
  int errors_start = errors;
  int flow = flow_of(12, 2);
  int alone_before = total_alone;
  send_run(12, 2, 0, 9);
  wait_idle(4000, 0);
  send(0, 13, 1, 0, V_BLIND);
  wait_slots(2);
  send_run(12, 2, 10, 13);
  wait_idle(4000, 0);
  wait_slots(GAP_AGE + GAP_SLACK + 5);
  if (total_alone != alone_before) begin
    $display("ERROR: blind_pause: %0d gaps alone during the pause", total_alone - alone_before);
    errors++;
  end
  send_run(12, 2, 14, 23);
  send(1, 13, 1, 1);
  settle_case("blind_pause");
  if (total_alone != alone_before || released[flow] != 24 || released[flow_of(13, 1)] != 1) begin
    $display("ERROR: blind_pause: %0d gaps alone, %0d and %0d released",
             total_alone - alone_before, released[flow], released[flow_of(13, 1)]);
    errors++;
  end
  case_result("blind_pause", errors_start);
endtask

// Cell 1 is slow, the last cell x of the packet above the forcing cell and
// then cell 0 fail, and the window move to the forcing cell skips 0 and 1,
// which takes both known losses off. Cell 1 then arrives late and gives its
// number back, so once the cells below x are released the expiry with
// nothing held sends the gap alone. The timed gap at the next packet covers
// x, and that packet then pauses in its middle with the flow still armed by
// cell 0, without a gap alone.
task automatic case_late_give_back();
  int errors_start = errors;
  int flow = flow_of(14, 2);
  int last = packet_above(SEQ_WINDOW + 1) - 1;
  int late_before = exp_late;
  int alone_seen;
  send_run(14, 2, 2, SEQ_WINDOW - 1);
  wait_idle(8000, 0);
  send(0, 14, 2, last, V_CRC);
  send(1, 14, 2, 0, V_CRC);
  send(0, 14, 2, SEQ_WINDOW + 1);
  wait_slots(2);
  send(1, 14, 2, SEQ_WINDOW);
  send_run(14, 2, SEQ_WINDOW + 2, last - 1);
  send(1, 14, 2, 1);
  wait_idle(8000, 0);
  wait_slots(GAP_AGE + GAP_SLACK);
  alone_seen = got_alone[flow];
  if (alone_seen != 1) begin
    $display("ERROR: late_give_back: %0d gaps alone after the lost last cell", alone_seen);
    errors++;
  end
  send_run(14, 2, last + 1, last + 12);
  wait_idle(8000);
  wait_slots(GAP_AGE + GAP_SLACK + 5);
  if (got_alone[flow] != alone_seen) begin
    $display("ERROR: late_give_back: gap alone during the pause of a packet");
    errors++;
  end
  send_run(14, 2, last + 13, last + 24);
  settle_case("late_give_back", 8000);
  if (got_alone[flow] != 1 || released[flow] != last + 22 || exp_late != late_before + 1) begin
    $display("ERROR: late_give_back: %0d gaps alone, %0d released, %0d late", got_alone[flow],
             released[flow], exp_late - late_before);
    errors++;
  end
  case_result("late_give_back", errors_start);
endtask

// Cell 0 fails, cell 2 is held shortly before the gap age of that failure,
// and cell 1, sent before cell 2, arrives less than the gap age after it.
// The held cell restarts the timer, so cell 1 is released and not late.
task automatic case_hold_restart();
  int errors_start = errors;
  int flow = flow_of(2, 3);
  int late_before = exp_late;
  send(0, 2, 3, 0, V_CRC);
  wait_slots(GAP_AGE - 2);
  send(0, 2, 3, 2);
  wait_slots(GAP_AGE - 4);
  send(0, 2, 3, 1);
  settle_case("hold_restart", 8000);
  if (exp_late != late_before || released[flow] != 2) begin
    $display("ERROR: hold_restart: %0d late, %0d released", exp_late - late_before, released[flow]);
    errors++;
  end
  case_result("hold_restart", errors_start);
endtask

// The last cell of a packet of a protected flow fails, and its timer
// expires with nothing held, so the flow waits for the pick of its gap
// alone. A forced release of another flow takes phases 2 to 4, and
// eliminated copies of the flow block its picks at phases 0 and 1, so the
// next cell but one is held before that pick. The held cell restarts the
// timer, and the cell before it, arriving less than the gap age later, is
// released and not late. The case is timed from the timer of the unit,
// and the probe below checks that the cell was held in that state.
int aim_flow = -1;
bit aim_seen;
bit aim_reached;

always @(posedge clk) begin
  if (!rst && aim_flow >= 0 && u_dut.u_flow.store && u_dut.u_flow.arr_flow_reg == aim_flow
      && !aim_seen) begin
    aim_seen = 1'b1;
    aim_reached = u_dut.u_flow.timer_reg[aim_flow] == 2'd3
               && u_dut.u_flow.held_reg[aim_flow] == '0 && u_dut.u_flow.force_reg;
    if (!aim_reached) begin
      $display("pend_hold: cell held at cycle %0d with timer %0d, %0d cells held, forced %0d",
               cycle, u_dut.u_flow.timer_reg[aim_flow],
               $countones(u_dut.u_flow.held_reg[aim_flow]), u_dut.u_flow.force_reg);
    end
  end
end

task automatic case_pend_hold();
  int errors_start = errors;
  int flow = flow_of(4, 0);
  int backlog = SEQ_WINDOW - 2;
  int late_before;
  bit pending = 0;
  for (int seq = 1; seq <= backlog; seq++) send(seq % 2, 6, 3, seq);
  wait_idle(8000, 0);
  late_before = exp_late;
  send_run(4, 0, 0, 22);
  send(1, 4, 0, 23, V_CRC);
  wait_idle(4000, 0);
  while (u_dut.u_flow.timer_reg[flow] != 2'd1
         || 16'(slot_count - u_dut.u_flow.start_reg[flow]) < GAP_AGE - 4) begin
    @(posedge clk);
  end
  aim_flow = flow;
  aim_seen = 0;
  send(1, 6, 3, SEQ_WINDOW + backlog);
  for (int slot = 0; slot < 2 * GAP_AGE && !pending; slot++) begin
    send(0, 4, 0, 0, V_GOOD, 1);
    for (int phase = 0; phase < `ATQ_SLOT_CYCLES; phase++) begin
      @(posedge clk);
      if (u_dut.u_flow.timer_reg[flow] == 2'd3) pending = 1;
    end
  end
  send(0, 4, 0, 25);
  wait_slots(GAP_AGE - 10);
  send(0, 4, 0, 24);
  send_run(6, 3, backlog + 1, SEQ_WINDOW + backlog - 1);
  settle_case("pend_hold", 8000);
  if (!aim_seen || !aim_reached) begin
    $display("ERROR: pend_hold: cell 25 was not held while its flow waited with nothing held");
    errors++;
  end
  if (exp_late != late_before || released[flow] != 25) begin
    $display("ERROR: pend_hold: %0d late, %0d released", exp_late - late_before, released[flow]);
    errors++;
  end
  aim_flow = -1;
  case_result("pend_hold", errors_start);
endtask

// Cell 0 fails and cell 1 is slow. The window move to cell SEQ_WINDOW + 1
// skips both numbers and takes the one known loss off, the count stopping
// at zero for the other number. Cell 1 then arrives late and raises the
// count again, although no cell at or above the expected number was lost,
// so a packet that pauses in its middle for longer than the gap age is
// discarded by a gap alone. The rule of the interface specification
// (section 8.1) gives this outcome, so the case runs only with the plusarg
// known_issues and fails there. The input holds SEQ_WINDOW + 1 cells of the
// flow at once, one more than its credits allow at the top level.
task automatic case_saturated_give_back();
  int errors_start = errors;
  int flow = flow_of(15, 1);
  int first = packet_above(SEQ_WINDOW + 1);
  send_run(15, 1, 2, SEQ_WINDOW - 1);
  wait_idle(8000, 0);
  send(0, 15, 1, 0, V_CRC);
  wait_slots(2);
  send(0, 15, 1, SEQ_WINDOW + 1);
  wait_slots(2);
  send(1, 15, 1, 1);
  send(0, 15, 1, SEQ_WINDOW);
  send_run(15, 1, SEQ_WINDOW + 2, first + 8);
  wait_idle(8000, 0);
  wait_slots(GAP_AGE + GAP_SLACK + 5);
  if (got_alone[flow] != 0) begin
    $display("ERROR: saturated_give_back: gap alone during the pause of a packet");
    errors++;
  end
  send_run(15, 1, first + 9, first + 23);
  settle_case("saturated_give_back", 8000);
  case_result("saturated_give_back", errors_start);
endtask

// GAP_AGE at the top of its range. Several flows each lose a cell and hold
// three cells behind it, their timers started a few slots apart, so at
// different points of the scan. The slot count wraps while the timers run.
// Each gap must come between GAP_AGE slots and GAP_AGE slots plus 8N cycles
// after the first held cell of its flow, measured here from its verdict to
// the release, which adds the few cycles of the unit's pipeline.
localparam int TOP_FLOWS = 7;
localparam int TOP_PIPE = 10;

bit top_watch = 0;
int top_gap_cycle [FLOWS];

always @(posedge clk) begin
  if (!rst && top_watch && rel_valid && gap_valid) begin
    automatic int flow = flow_of(rel_src, rel_class);
    if (top_gap_cycle[flow] == 0) top_gap_cycle[flow] = cycle;
  end
end

task automatic gap_age_top_run(int age, int first);
  int    errors_start = errors;
  int    flows                 [TOP_FLOWS];
  int    released_before       [TOP_FLOWS];
  int    earliest = 0;
  int    latest = 0;
  string name;
  name      = $sformatf("gap_age_top_%0d", age);
  gap_age   = age;
  top_watch = 1;
  for (int index = 0; index < TOP_FLOWS; index++) begin
    int src = (index < PORT_INDEX) ? index : index + 1;
    flows[index]                = flow_of(src, 1);
    released_before[index]      = released[flows[index]];
    top_gap_cycle[flows[index]] = 0;
    send(0, src, 1, first, V_CRC);
    wait_slots(4);
    for (int seq = first + 1; seq <= first + 3; seq++) send(seq % 2, src, 1, seq);
    wait_slots(3 + 2 * index);
  end
  wait_slots(age + GAP_SLACK + 10);
  settle_case(name, 8000);
  for (int index = 0; index < TOP_FLOWS; index++) begin
    int flow = flows[index];
    int waited = top_gap_cycle[flow] - first_hold_cycle[flow];
    if (top_gap_cycle[flow] == 0) begin
      $display("ERROR: %s: no gap in flow %0d", name, flow);
      errors++;
    end else begin
      if (earliest == 0 || waited < earliest) earliest = waited;
      if (waited > latest) latest = waited;
      if (waited < `ATQ_SLOT_CYCLES * age
          || waited > `ATQ_SLOT_CYCLES * age + 2 * FLOWS + TOP_PIPE) begin
        $display("ERROR: %s: gap in flow %0d %0d cycles after its first held cell", name, flow,
                 waited);
        errors++;
      end
    end
    if (released[flow] != released_before[index] + 3) begin
      $display("ERROR: %s: flow %0d released %0d cells of 3", name, flow,
               released[flow] - released_before[index]);
      errors++;
    end
  end
  $display("%s: gaps %0d to %0d cycles after the first held cell", name, earliest, latest);
  top_watch = 0;
  gap_age   = GAP_AGE;
  case_result(name, errors_start);
endtask

// The second run follows the first without a reset, so its timers run from
// the second turn of the slot count into the third
task automatic case_gap_age_top();
  gap_age_top_run(65535, 0);
  gap_age_top_run(65530, 4);
endtask

task automatic run_cases();
  case_in_order();
  case_same_cycle();
  case_burst();
  do_reset(4);
  case_loss_gap();
  case_two_losses();
  do_reset(4);
  case_gap_nothing_held();
  do_reset(4);
  case_last_lost();
  do_reset(4);
  case_late();
  do_reset(4);
  case_slide();
  do_reset(4);
  case_flush();
  do_reset(4);
  case_flush_reorder();
  do_reset(4);
  case_settle_arrival();
  do_reset(4);
  case_blind();
  do_reset(4);
  case_reset_mid();
  do_reset(4);
  case_random(3000, 0);
  do_reset(4);
  case_random(6000, 8);
  do_reset(4);
  case_twins_same_cycle();
  case_twin_after_leader();
  case_untagged_late();
  do_reset(4);
  case_sole_clear();
  do_reset(4);
  case_flush_egress();
  case_flush_inflight();
  do_reset(4);
  case_flush_ready();
  do_reset(4);
  case_random_pairs(4000, 10);
  do_reset(4);
  case_random_flush(4, 600, 10);
  do_reset(4);
  case_wrap_gap();
  do_reset(4);
  case_wrap_sole();
  do_reset(4);
  case_forced_stream();
  do_reset(4);
  case_forced_beyond();
  do_reset(4);
  case_forced_dr26();
  do_reset(4);
  case_forced_dr27();
  do_reset(4);
  case_forced_dr29();
  do_reset(4);
  case_flush_forced();
  do_reset(4);
  case_pair_backlog();
  do_reset(4);
  case_settle_lookup();
  do_reset(4);
  case_slide_same_slot();
  do_reset(4);
  case_move_keeps_lost();
  do_reset(4);
  case_settle_skip();
  do_reset(4);
  case_stale_first();
  do_reset(4);
  case_stale_released();
  do_reset(4);
  case_stale_held();
  do_reset(4);
  case_both_stale();
  do_reset(4);
  case_stale_behind();
  do_reset(4);
  case_stale_parked();
  do_reset(4);
  case_forced_dr30();
  do_reset(4);
  case_move_pause();
  do_reset(4);
  case_blind_pause();
  do_reset(4);
  case_late_give_back();
  do_reset(4);
  case_hold_restart();
  do_reset(4);
  case_pend_hold();
  do_reset(4);
  case_gap_age_top();
  if ($test$plusargs("known_issues")) begin
    do_reset(4);
    case_saturated_give_back();
  end
endtask
