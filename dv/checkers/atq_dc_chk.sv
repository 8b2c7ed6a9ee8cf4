// ============================================================================
// atq_dc_chk.sv : send path protocol and credit checks
// ============================================================================
`include "atq_defs.vh"

module atq_dc_chk #(
    parameter N_PORTS      = 16,
    parameter BUFFER_CELLS = 8,
    parameter COUNT_W      = 4,
    parameter ANSWER_DELAY = 4
) (
    input logic                        clk,
    input logic                        rst,
    input logic [    `ATQ_PHASE_W-1:0] slot_phase,
    input logic                        slot_start,
    input logic [`ATQ_SLOT_CYCLES-1:0] phase,

    input logic                    sched_valid,
    input logic                    sched_pop,
    input logic                    decide,
    input logic                    take_phantom,
    input logic                    fetch_valid,
    input logic [ `ATQ_PORT_W-1:0] fetch_egress,
    input logic [  `ATQ_VOQ_W-1:0] fetch_voq,
    input logic                    fetch_mode,
    input logic                    cell_valid,
    input logic                    cell_pair,
    input logic [ANSWER_DELAY-1:0] pipe_void,

    input logic [      `ATQ_BEAT_W-1:0] m_p0_data,
    input logic [      `ATQ_BEAT_W-1:0] m_p1_data,
    input logic                         tw_free_valid,
    input logic [      `ATQ_PAIR_W-1:0] tw_free_pair,
    input logic                         tw_take_valid,
    input logic [      `ATQ_PLANES-1:0] tw_sent_valid,
    input logic [    2*`ATQ_PAIR_W-1:0] tw_sent_pair,
    input logic [      `ATQ_PLANES-1:0] tw_sent_second,
    input logic                         tw_cancel_valid,
    input logic [      `ATQ_PAIR_W-1:0] tw_cancel_pair,
    input logic [          N_PORTS-1:0] flush_restore,
    input logic                         void_valid,
    input logic [        `ATQ_EV_W-1:0] ev,
    input logic [`ATQ_TWIN_RECORDS-1:0] record_busy,

    input logic                      m_p0_valid,
    input logic [`ATQ_SB_CODE_W-1:0] m_p0_sb,
    input logic                      m_p0_credit,
    input logic                      m_p1_valid,
    input logic [`ATQ_SB_CODE_W-1:0] m_p1_sb,
    input logic                      m_p1_credit,
    input logic [   `ATQ_PLANES-1:0] planes_in_service,

    input logic [                             BUFFER_CELLS-1:0] used_reg,
    input logic [                             BUFFER_CELLS-1:0] filled_reg,
    input logic [                                  COUNT_W-1:0] used_count_reg,
    input logic [`ATQ_PLANES*$clog2(`ATQ_SE_QUEUE_DEPTH+1)-1:0] credit_reg,
    input logic [                             ANSWER_DELAY-1:0] pipe_new,
    input logic [                             ANSWER_DELAY-1:0] pipe_prot,
    input logic [                 ANSWER_DELAY*`ATQ_PORT_W-1:0] pipe_egress
);

  localparam CREDIT_MAX = `ATQ_SE_QUEUE_DEPTH;
  localparam CREDIT_W = $clog2(`ATQ_SE_QUEUE_DEPTH + 1);

  logic [`ATQ_PLANES-1:0] link_valid;
  logic [`ATQ_PLANES-1:0] link_credit;

  assign link_valid  = {m_p1_valid, m_p0_valid};
  assign link_credit = {m_p1_credit, m_p0_credit};

  // --------------------------------------------------------------------------
  // Local slot phase
  // --------------------------------------------------------------------------
  // The unit decodes the phase a cycle ahead, which holds only while the slot
  // bus counts without a gap.
  a_phase_follows_slot_bus :
  assert property (@(posedge clk) disable iff (rst) phase == (1 << slot_phase));

  // --------------------------------------------------------------------------
  // Inlet links
  // --------------------------------------------------------------------------
  for (genvar plane = 0; plane < `ATQ_PLANES; plane++) begin : g_plane
    wire [CREDIT_W-1:0] credit = credit_reg[plane*CREDIT_W+:CREDIT_W];

    a_cell_starts_at_phase_0 :
    assert property (@(posedge clk) disable iff (rst)
        link_valid[plane] && slot_phase != 0 |-> $past(
        link_valid[plane]
    ));

    a_cell_is_five_beats :
    assert property (@(posedge clk) disable iff (rst)
        link_valid[plane] && slot_start |-> ##1 link_valid[plane] [*4]);

    a_credit_in_range :
    assert property (@(posedge clk) disable iff (rst) credit <= CREDIT_MAX);

    a_send_with_credit :
    assert property (@(posedge clk) disable iff (rst)
        link_valid[plane] && slot_start |-> credit != 0);

    a_send_in_service :
    assert property (@(posedge clk) disable iff (rst)
        link_valid[plane] && slot_start |-> planes_in_service[plane]);

    a_credit_no_overflow :
    assert property (@(posedge clk) disable iff (rst)
        link_credit[plane] && !(link_valid[plane] && slot_start) |-> credit < CREDIT_MAX);

    a_sent_at_header :
    assert property (@(posedge clk) disable iff (rst)
        tw_sent_valid[plane] |-> slot_start && link_valid[plane]);
  end

  a_p0_sideband_held :
  assert property (@(posedge clk) disable iff (rst) m_p0_valid && slot_phase != 0 |-> $stable(
      m_p0_sb
  ));

  a_p1_sideband_held :
  assert property (@(posedge clk) disable iff (rst) m_p1_valid && slot_phase != 0 |-> $stable(
      m_p1_sb
  ));

  // --------------------------------------------------------------------------
  // Schedule and fetch handshakes
  // --------------------------------------------------------------------------
  a_pop_when_offered :
  assert property (@(posedge clk) disable iff (rst) sched_pop |-> sched_valid);

  // A void send slot is taken like any other schedule cell, so the pair-send
  // count and the flush count both see it, but it reads no cell.
  a_void_slot_no_fetch :
  assert property (@(posedge clk) disable iff (rst) decide && take_phantom |-> !fetch_valid);

  a_void_slot_reported :
  assert property (@(posedge clk) disable iff (rst) decide && take_phantom |=> void_valid);

  a_fetch_spacing :
  assert property (@(posedge clk) disable iff (rst) fetch_valid |=> !fetch_valid);

  a_fetch_egress_in_range :
  assert property (@(posedge clk) disable iff (rst) fetch_valid |-> int'(fetch_egress) < N_PORTS);

  a_answer_follows_fetch :
  assert property (@(posedge clk) disable iff (rst) fetch_valid |-> ##4 cell_valid);

  a_no_unrequested_answer :
  assert property (@(posedge clk) disable iff (rst) cell_valid |-> $past(fetch_valid, 4));

  // --------------------------------------------------------------------------
  // Cell buffer
  // --------------------------------------------------------------------------
  a_buffer_count :
  assert property (@(posedge clk) disable iff (rst) used_count_reg == $countones(used_reg));

  a_filled_is_used :
  assert property (@(posedge clk) disable iff (rst) (filled_reg & ~used_reg) == '0);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (rst) used_count_reg <= BUFFER_CELLS);

  // --------------------------------------------------------------------------
  // Twin records
  // --------------------------------------------------------------------------
  a_take_while_free :
  assert property (@(posedge clk) disable iff (rst) tw_take_valid |-> tw_free_valid);

  a_take_own_record_free :
  assert property (@(posedge clk) disable iff (rst) tw_take_valid |-> !record_busy[tw_free_pair]);

  a_take_at_plan :
  assert property (@(posedge clk) disable iff (rst) tw_take_valid |-> slot_phase == 3'd4);

  a_one_first_copy :
  assert property (@(posedge clk) disable iff (rst) &tw_sent_valid |-> |tw_sent_second);

  a_two_records :
  assert property (@(posedge clk) disable iff (rst)
      &tw_sent_valid |-> tw_sent_pair[0+:`ATQ_PAIR_W] != tw_sent_pair[`ATQ_PAIR_W+:`ATQ_PAIR_W]);

  a_kept_fetch_protected :
  assert property (@(posedge clk) disable iff (rst)
      fetch_valid && fetch_mode == `ATQ_FETCH_KEPT |-> fetch_voq[`ATQ_VOQ_W-1:`ATQ_PORT_W] == 0);

  a_event_owner :
  assert property (@(posedge clk) disable iff (rst)
      (ev & ~((`ATQ_EV_W'(1) << `ATQ_EV_TWIN_WAIT) | (`ATQ_EV_W'(1) << `ATQ_EV_TWIN_CANCEL) |
              (`ATQ_EV_W'(1) << `ATQ_EV_DC_FLUSH))) == '0);

  a_cancel_event :
  assert property (@(posedge clk) disable iff (rst) ev[`ATQ_EV_TWIN_CANCEL] == tw_cancel_valid);

  a_flush_event_voids :
  assert property (@(posedge clk) disable iff (rst) ev[`ATQ_EV_DC_FLUSH] |-> void_valid);

  // --------------------------------------------------------------------------
  // Copy and order shadow
  // --------------------------------------------------------------------------
  // The shadow is a testbench model updated in order within the cycle, so it
  // uses blocking assignments.
  /* verilator lint_off BLKSEQ */
  int           owed        [   `ATQ_MAX_PORTS];
  bit           first_sent  [`ATQ_TWIN_RECORDS];
  bit           half_sent   [`ATQ_TWIN_RECORDS];
  logic [127:0] first_header[`ATQ_TWIN_RECORDS];
  logic [ 15:0] next_seq    [        `ATQ_VOQS];
  int           half_count;

  always @(posedge clk) begin
    if (rst) begin
      foreach (owed[egress]) owed[egress] = 0;
      foreach (first_sent[record]) begin
        first_sent[record] = 0;
        half_sent[record]  = 0;
      end
      foreach (next_seq[voq]) next_seq[voq] = '0;
      half_count = 0;
    end else begin
      // A kept cell is fetched again exactly once, after its pair answer
      if (fetch_valid && fetch_mode == `ATQ_FETCH_KEPT) begin
        a_kept_owed :
        assert (owed[fetch_voq[`ATQ_PORT_W-1:0]] > 0)
        else
          $error("dc_chk: kept fetch of egress %0d with no kept cell", fetch_voq[`ATQ_PORT_W-1:0]);
        owed[fetch_voq[`ATQ_PORT_W-1:0]]--;
      end

      // First copy before second, identical headers
      for (int plane = 0; plane < `ATQ_PLANES; plane++) begin
        if (tw_sent_valid[plane]) begin
          automatic logic [          127:0] header = (plane != 0) ? m_p1_data : m_p0_data;
          automatic logic [`ATQ_PAIR_W-1:0] pair = tw_sent_pair[plane*`ATQ_PAIR_W+:`ATQ_PAIR_W];
          if (!tw_sent_second[plane]) begin
            a_first_once :
            assert (!half_sent[pair])
            else $error("dc_chk: record %0d first copy sent twice", pair);
            first_sent[pair]   = 1;
            half_sent[pair]    = 1;
            first_header[pair] = header;
            half_count++;
          end else begin
            a_second_after_first :
            assert (half_sent[pair])
            else $error("dc_chk: record %0d second copy before its first", pair);
            a_second_header :
            assert (header == first_header[pair])
            else $error("dc_chk: record %0d second copy header differs", pair);
            half_sent[pair] = 0;
            half_count--;
          end
        end
      end
      if (tw_cancel_valid) begin
        a_cancel_after_first :
        assert (half_sent[tw_cancel_pair])
        else $error("dc_chk: record %0d cancelled before its first copy", tw_cancel_pair);
        half_sent[tw_cancel_pair] = 0;
        half_count--;
      end
      a_half_sent_bound :
      assert (half_count <= `ATQ_TWIN_RECORDS && half_count >= 0)
      else $error("dc_chk: %0d half-sent cells", half_count);

      // New cells of one VOQ leave in sequence order, the older first when
      // two go in one slot
      if (slot_start) begin
        automatic int          voqs[$];
        automatic logic [15:0] seqs[$];
        for (int plane = 0; plane < `ATQ_PLANES; plane++) begin
          automatic logic [127:0] header = plane ? m_p1_data : m_p0_data;
          automatic bit           valid = plane ? m_p1_valid : m_p0_valid;
          automatic bit           second = tw_sent_valid[plane] && tw_sent_second[plane];
          if (valid && !second) begin
            voqs.push_back(int'({header[`ATQ_HDR_CLASS], header[`ATQ_HDR_DEST]}));
            seqs.push_back(header[`ATQ_HDR_SEQ]);
          end
        end
        if (voqs.size() == 2 && voqs[0] == voqs[1] && seqs[1] + 16'd1 == seqs[0]) begin
          voqs.reverse();
          seqs.reverse();
        end
        foreach (voqs[index]) begin
          a_voq_order :
          assert (seqs[index] == next_seq[voqs[index]])
          else
            $error(
                "dc_chk: VOQ %0d sent seq %0d, expected %0d",
                voqs[index],
                seqs[index],
                next_seq[voqs[index]]
            );
          next_seq[voqs[index]] = seqs[index] + 16'd1;
        end
      end
      foreach (next_seq[voq]) begin
        if ((voq % `ATQ_MAX_PORTS) < N_PORTS && flush_restore[voq%`ATQ_MAX_PORTS])
          next_seq[voq] = '0;
      end

      if (cell_valid && cell_pair && !pipe_void[ANSWER_DELAY-1] && pipe_new[ANSWER_DELAY-1] &&
          pipe_prot[ANSWER_DELAY-1])
        owed[pipe_egress[(ANSWER_DELAY-1)*`ATQ_PORT_W+:`ATQ_PORT_W]]++;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind atq_dc atq_dc_chk #(
    .N_PORTS     (N_PORTS),
    .BUFFER_CELLS(BUFFER_CELLS),
    .COUNT_W     (COUNT_W),
    .ANSWER_DELAY(ANSWER_DELAY)
) u_atq_dc_chk (
    .clk              (clk),
    .rst              (rst),
    .slot_phase       (slot_phase),
    .slot_start       (slot_start),
    .phase            (phase_reg),
    .sched_valid      (sched_valid),
    .sched_pop        (sched_pop),
    .decide           (decide),
    .take_phantom     (take_phantom),
    .fetch_valid      (fetch_valid),
    .fetch_egress     (fetch_voq[`ATQ_PORT_W-1:0]),
    .fetch_voq        (fetch_voq),
    .fetch_mode       (fetch_mode),
    .cell_valid       (cell_valid),
    .cell_pair        (cell_pair),
    .pipe_void        (u_fetch.pipe_void_reg),
    .pipe_new         (u_fetch.pipe_new_reg),
    .pipe_prot        (u_fetch.pipe_prot_reg),
    .pipe_egress      (u_fetch.pipe_egress_reg),
    .m_p0_data        (m_p0_data),
    .m_p1_data        (m_p1_data),
    .tw_free_valid    (tw_free_valid),
    .tw_free_pair     (tw_free_pair),
    .tw_take_valid    (tw_take_valid),
    .tw_sent_valid    (tw_sent_valid),
    .tw_sent_pair     (tw_sent_pair),
    .tw_sent_second   (tw_sent_second),
    .tw_cancel_valid  (tw_cancel_valid),
    .tw_cancel_pair   (tw_cancel_pair),
    .flush_restore    (flush_restore),
    .void_valid       (void_valid),
    .ev               (ev),
    .record_busy      (u_twin.busy_reg),
    .m_p0_valid       (m_p0_valid),
    .m_p0_sb          (m_p0_sb),
    .m_p0_credit      (m_p0_credit),
    .m_p1_valid       (m_p1_valid),
    .m_p1_sb          (m_p1_sb),
    .m_p1_credit      (m_p1_credit),
    .planes_in_service(planes_in_service),
    .used_reg         (used_reg),
    .filled_reg       (filled_reg),
    .used_count_reg   (used_count_reg),
    .credit_reg       (u_link.credit_reg)
);
