// ============================================================================
// atq_dc.v : per-port cell send path
// ============================================================================
`include "atq_defs.vh"

module atq_dc #(
    parameter N_PORTS    = 16,
    parameter PORT_INDEX = 0
) (
    input wire                    clk,
    input wire                    rst,
    input wire [`ATQ_PHASE_W-1:0] slot_phase,
    input wire                    slot_start,
    input wire [ `ATQ_SLOT_W-1:0] slot_count,

    input  wire                  sched_valid,
    input  wire                  sched_two,
    input  wire [`ATQ_VOQ_W-1:0] sched_voq_a,
    input  wire [`ATQ_VOQ_W-1:0] sched_voq_b,
    output wire                  sched_pop,

    output wire                         fetch_valid,
    output wire [       `ATQ_VOQ_W-1:0] fetch_voq,
    output wire [`ATQ_FETCH_MODE_W-1:0] fetch_mode,
    input  wire                         cell_valid,
    input  wire [   `ATQ_PAYLOAD_W-1:0] cell_payload,
    input  wire                         cell_first,
    input  wire                         cell_last,
    input  wire [     `ATQ_INDEX_W-1:0] cell_index,
    input  wire [     `ATQ_BYTES_W-1:0] cell_bytes,
    input  wire [       `ATQ_LEN_W-1:0] cell_pkt_len,
    input  wire                         cell_error,
    input  wire                         cell_pair,

    output wire                      m_p0_valid,
    output wire [   `ATQ_BEAT_W-1:0] m_p0_data,
    output wire [`ATQ_SB_CODE_W-1:0] m_p0_sb,
    input  wire                      m_p0_credit,

    output wire                      m_p1_valid,
    output wire [   `ATQ_BEAT_W-1:0] m_p1_data,
    output wire [`ATQ_SB_CODE_W-1:0] m_p1_sb,
    input  wire                      m_p1_credit,

    input wire [`ATQ_PLANES-1:0] planes_in_service,

    input  wire                     tw_free_valid,
    input  wire [  `ATQ_PAIR_W-1:0] tw_free_pair,
    output wire                     tw_take_valid,
    output wire [  `ATQ_PORT_W-1:0] tw_take_dest,
    output wire [   `ATQ_SEQ_W-1:0] tw_take_seq,
    output wire [  `ATQ_PLANES-1:0] tw_sent_valid,
    output wire [2*`ATQ_PAIR_W-1:0] tw_sent_pair,
    output wire [  `ATQ_PLANES-1:0] tw_sent_second,
    output wire                     tw_cancel_valid,
    output wire [  `ATQ_PAIR_W-1:0] tw_cancel_pair,
    output wire [  `ATQ_PAIR_W-1:0] tw_query_pair,
    input  wire                     tw_query_passed,
    input  wire                     tw_query_failed,

    input  wire [    N_PORTS-1:0] flush_active,
    input  wire [    N_PORTS-1:0] flush_restore,
    output wire                   void_valid,
    output wire [`ATQ_PORT_W-1:0] void_dest,

    input  wire                   cfg_inj_enable,
    input  wire                   cfg_inj_plane,
    input  wire [`ATQ_PORT_W-1:0] cfg_inj_ingress,
    input  wire                   cfg_inj_all,
    input  wire [            8:0] cfg_inj_bit,
    output wire                   inj_done,

    output wire [`ATQ_EV_W-1:0] ev
);

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam BUFFER_CELLS = 6;
  localparam ENTRY_W = $clog2(BUFFER_CELLS);
  localparam COUNT_W = $clog2(BUFFER_CELLS + 1);
  localparam BIT_W = 9;
  localparam PLANES = `ATQ_PLANES;
  localparam PORTS = `ATQ_MAX_PORTS;
  localparam PORT_W = `ATQ_PORT_W;
  localparam VOQ_W = `ATQ_VOQ_W;
  localparam PAIR_W = `ATQ_PAIR_W;
  localparam STAMP_W = 5;
  localparam PHANTOM_W = 5;
  localparam ANSWER_DELAY = 4;

  localparam SLOT_CYCLES = `ATQ_SLOT_CYCLES;

  localparam [`ATQ_PHASE_W-1:0] LAST_PHASE = SLOT_CYCLES - 1;
  localparam [SLOT_CYCLES-1:0] PHASE_FIRST = 1;
  localparam [`ATQ_PORT_W-1:0] SRC_ID = PORT_INDEX[`ATQ_PORT_W-1:0];
  localparam [COUNT_W-1:0] ROOM_LIMIT = BUFFER_CELLS - 2;

  genvar plane;
  integer plane_index;
  integer entry_index;

  // Buffer index plus 0 to 2, modulo the buffer size
  function [ENTRY_W-1:0] entry_step;
    input [ENTRY_W-1:0] entry;
    input [1:0] amount;
    reg [ENTRY_W:0] sum;
    begin
      sum = {1'b0, entry} + {{(ENTRY_W - 1) {1'b0}}, amount};
      if (sum >= BUFFER_CELLS) sum = sum - BUFFER_CELLS;
      entry_step = sum[ENTRY_W-1:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Slot phase
  // --------------------------------------------------------------------------
  // The phase is decoded a cycle ahead into one flop per phase, because
  // slot_phase reaches the unit late and enables every buffer entry.
  reg [SLOT_CYCLES-1:0] phase_reg;
  reg [SLOT_CYCLES-1:0] phase_next;

  always @* begin : ahead
    integer phase_index;
    phase_next[0] = slot_phase == LAST_PHASE;
    phase_next[1] = slot_start;
    for (phase_index = 2; phase_index < SLOT_CYCLES; phase_index = phase_index + 1) begin
      phase_next[phase_index] = slot_phase == phase_index[`ATQ_PHASE_W-1:0] - 1'b1;
    end
  end

  // Kept, because synthesis would merge equal copies into one register
  (* keep *) always
    @(posedge clk) begin
      if (rst) phase_reg <= PHASE_FIRST;
      else phase_reg <= phase_next;
    end

  wire phase_start = phase_reg[0];
  wire phase_last = phase_reg[SLOT_CYCLES-1];

  // --------------------------------------------------------------------------
  // Control registers
  // --------------------------------------------------------------------------
  reg [BUFFER_CELLS-1:0] used_reg;
  reg [BUFFER_CELLS-1:0] used_next;
  reg [BUFFER_CELLS-1:0] filled_reg;
  reg [BUFFER_CELLS-1:0] filled_next;
  reg [BUFFER_CELLS-1:0] aged_reg;
  reg [BUFFER_CELLS-1:0] aged_next;
  reg [BUFFER_CELLS-1:0] void_reg;
  reg [BUFFER_CELLS-1:0] void_next;
  reg [BUFFER_CELLS-1:0] copy2_reg;
  reg [BUFFER_CELLS-1:0] copy2_next;
  reg [BUFFER_CELLS-1:0] pair_reg;
  reg [BUFFER_CELLS-1:0] pair_next;
  reg [BUFFER_CELLS-1:0] linked_reg;
  reg [BUFFER_CELLS-1:0] linked_next;
  reg [BUFFER_CELLS-1:0] checked_reg;
  reg [BUFFER_CELLS-1:0] checked_next;
  reg [BUFFER_CELLS-1:0] cancel_reg;
  reg [BUFFER_CELLS-1:0] cancel_next;
  reg [BUFFER_CELLS-1:0] waited_reg;
  reg [BUFFER_CELLS-1:0] waited_next;
  reg [COUNT_W-1:0] used_count_reg;
  reg [COUNT_W-1:0] used_count_next;
  reg [ENTRY_W-1:0] head_reg;
  reg [ENTRY_W-1:0] head_next;
  reg [ENTRY_W-1:0] tail_reg;
  reg [ENTRY_W-1:0] tail_next;

  reg [PLANES-1:0] plan_valid_reg;
  reg [PLANES-1:0] plan_valid_next;
  reg [PLANES-1:0] plan_behind_reg;
  reg [PLANES-1:0] plan_behind_next;
  reg [PLANES*ENTRY_W-1:0] plan_entry_reg;
  reg [PLANES*ENTRY_W-1:0] plan_entry_next;
  reg [PLANES-1:0] plan_inject_reg;
  reg [PLANES-1:0] plan_inject_next;
  reg [PLANES-1:0] plan_paired_reg;
  reg [PLANES-1:0] plan_paired_next;
  reg [PLANES-1:0] plan_copy2_reg;
  reg [PLANES-1:0] plan_copy2_next;
  reg [PLANES*PAIR_W-1:0] plan_pair_reg;
  reg [PLANES*PAIR_W-1:0] plan_pair_next;
  reg [BIT_W-1:0] inject_bit_reg;
  reg [BIT_W-1:0] inject_bit_next;
  reg cancel_valid_reg;
  reg [PAIR_W-1:0] cancel_pair_reg;
  reg ev_wait_reg;

  // --------------------------------------------------------------------------
  // Datapath registers, not reset
  // --------------------------------------------------------------------------
  reg [`ATQ_PAYLOAD_W-1:0] entry_payload_reg[0:BUFFER_CELLS-1];
  reg [`ATQ_CRC_W-1:0] entry_crc_reg[0:BUFFER_CELLS-1];
  reg [`ATQ_VOQ_W-1:0] entry_voq_reg[0:BUFFER_CELLS-1];
  reg [`ATQ_SEQ_W-1:0] entry_seq_reg[0:BUFFER_CELLS-1];
  reg entry_first_reg[0:BUFFER_CELLS-1];
  reg entry_last_reg[0:BUFFER_CELLS-1];
  reg [`ATQ_INDEX_W-1:0] entry_index_reg[0:BUFFER_CELLS-1];
  reg [`ATQ_BYTES_W-1:0] entry_bytes_reg[0:BUFFER_CELLS-1];
  reg [`ATQ_LEN_W-1:0] entry_len_reg[0:BUFFER_CELLS-1];
  reg entry_error_reg[0:BUFFER_CELLS-1];
  reg [STAMP_W-1:0] entry_stamp_reg[0:BUFFER_CELLS-1];
  reg [PAIR_W-1:0] entry_rec_reg[0:BUFFER_CELLS-1];
  reg [`ATQ_TS_W-1:0] entry_ts_reg[0:BUFFER_CELLS-1];
  reg entry_plane_reg[0:BUFFER_CELLS-1];

  // --------------------------------------------------------------------------
  // Fetches and answers
  // --------------------------------------------------------------------------
  wire [PORTS-1:0] flush_wide = {{(PORTS - N_PORTS) {1'b0}}, flush_active};
  wire has_room = used_count_reg <= ROOM_LIMIT;
  wire decide;
  wire [`ATQ_VOQ_W-1:0] decide_voq;
  wire [ENTRY_W-1:0] decide_entry;
  wire [PORT_W-1:0] decide_egress;
  wire decide_void;
  wire take_second;
  wire take_phantom;
  wire [ENTRY_W-1:0] tail_second;
  wire decide_owed;
  wire decide_phantom;
  wire [STAMP_W-1:0] decide_stamp;
  wire answer_pair;
  wire answer_void;
  wire [PORT_W-1:0] answer_egress;
  wire [STAMP_W-1:0] answer_stamp;
  wire kept_pending;
  wire [PORT_W-1:0] kept_egress;
  wire seq_pending;
  wire [ENTRY_W-1:0] seq_entry;
  wire [`ATQ_SEQ_W-1:0] seq_value;
  wire stage_valid;
  wire [ENTRY_W-1:0] stage_entry;
  wire [`ATQ_PAYLOAD_W-1:0] stage_payload;
  wire stage_first;
  wire stage_last;
  wire [`ATQ_INDEX_W-1:0] stage_index;
  wire [`ATQ_BYTES_W-1:0] stage_bytes;
  wire [`ATQ_LEN_W-1:0] stage_len;
  wire stage_error;
  wire stage_pair;
  wire [STAMP_W-1:0] stage_stamp;
  wire [`ATQ_CRC_W-1:0] stage_crc;
  wire ev_flush;

  atq_dc_fetch #(
      .N_PORTS     (N_PORTS),
      .BUFFER_CELLS(BUFFER_CELLS),
      .ENTRY_W     (ENTRY_W),
      .STAMP_W     (STAMP_W),
      .ANSWER_DELAY(ANSWER_DELAY)
  ) u_fetch (
      .clk              (clk),
      .rst              (rst),
      .sched_valid      (sched_valid),
      .sched_two        (sched_two),
      .sched_voq_a      (sched_voq_a),
      .sched_voq_b      (sched_voq_b),
      .sched_pop        (sched_pop),
      .fetch_valid      (fetch_valid),
      .fetch_voq        (fetch_voq),
      .fetch_mode       (fetch_mode),
      .cell_valid       (cell_valid),
      .cell_payload     (cell_payload),
      .cell_first       (cell_first),
      .cell_last        (cell_last),
      .cell_index       (cell_index),
      .cell_bytes       (cell_bytes),
      .cell_pkt_len     (cell_pkt_len),
      .cell_error       (cell_error),
      .cell_pair        (cell_pair),
      .flush_active     (flush_active),
      .flush_restore    (flush_restore),
      .has_room         (has_room),
      .tail             (tail_reg),
      .decide           (decide),
      .decide_voq       (decide_voq),
      .decide_entry     (decide_entry),
      .decide_egress    (decide_egress),
      .decide_void      (decide_void),
      .take_second      (take_second),
      .take_phantom     (take_phantom),
      .tail_second      (tail_second),
      .decide_owed      (decide_owed),
      .decide_phantom   (decide_phantom),
      .answer_pair      (answer_pair),
      .answer_void      (answer_void),
      .answer_egress    (answer_egress),
      .answer_stamp     (answer_stamp),
      .kept_pending     (kept_pending),
      .kept_egress      (kept_egress),
      .seq_pending      (seq_pending),
      .seq_entry        (seq_entry),
      .seq_value        (seq_value),
      .stage_valid_reg  (stage_valid),
      .stage_entry_reg  (stage_entry),
      .stage_payload_reg(stage_payload),
      .stage_first_reg  (stage_first),
      .stage_last_reg   (stage_last),
      .stage_index_reg  (stage_index),
      .stage_bytes_reg  (stage_bytes),
      .stage_len_reg    (stage_len),
      .stage_error_reg  (stage_error),
      .stage_pair_reg   (stage_pair),
      .stage_stamp_reg  (stage_stamp),
      .stage_crc        (stage_crc),
      .void_valid_reg   (void_valid),
      .void_dest_reg    (void_dest),
      .ev_flush_reg     (ev_flush)
  );

  // --------------------------------------------------------------------------
  // Twin records of this ingress
  // --------------------------------------------------------------------------
  wire [ENTRY_W-1:0] head_behind = entry_step(head_reg, 2'd1);

  // Second copies are checked and cancelled at phases 1 to 3, in the slot
  // before they are sent, when the record state is that of the send slot.
  wire tidy_phase = !phase_last && !phase_start;

  wire head_filled = used_reg[head_reg] && filled_reg[head_reg];
  wire head_check = head_filled && aged_reg[head_reg] && copy2_reg[head_reg] &&
                    linked_reg[head_reg] && !checked_reg[head_reg];
  wire behind_check = used_reg[head_behind] && filled_reg[head_behind] && aged_reg[head_behind] &&
                      copy2_reg[head_behind] && linked_reg[head_behind] &&
                      !checked_reg[head_behind];
  wire drop_void = tidy_phase && head_filled && void_reg[head_reg];
  wire drop_cancelled = tidy_phase && head_filled && copy2_reg[head_reg] &&
                        checked_reg[head_reg] && cancel_reg[head_reg];
  wire check_valid = tidy_phase && !drop_void && !drop_cancelled && (head_check || behind_check);
  wire [ENTRY_W-1:0] check_entry = head_check ? head_reg : head_behind;
  wire [PAIR_W-1:0] check_pair = entry_rec_reg[check_entry];

  wire read_sent;
  wire [`ATQ_SEQ_W-1:0] read_seq;
  wire [`ATQ_TS_W-1:0] read_ts;
  wire read_plane;

  // Cancel rule of the second copy
  wire own_plane = !read_plane;
  wire one_plane = planes_in_service[0] ^ planes_in_service[1];
  wire check_ready = check_valid && read_sent;
  wire check_cancel = flush_wide[entry_voq_reg[check_entry][PORT_W-1:0]] || tw_query_passed ||
                      (one_plane && !planes_in_service[own_plane] && !tw_query_failed);
  wire check_plane = planes_in_service[own_plane] ? own_plane : !own_plane;
  wire drop_check = check_ready && head_check && check_cancel;
  wire cancel_now = drop_cancelled || drop_check;
  wire drop = drop_void || cancel_now;

  assign tw_query_pair = check_pair;

  // --------------------------------------------------------------------------
  // Head cells and their headers
  // --------------------------------------------------------------------------
  wire [ENTRY_W-1:0] candidate_entry[0:1];

  assign candidate_entry[0] = head_reg;
  assign candidate_entry[1] = head_behind;

  wire [`ATQ_TS_W-1:0] send_ts = slot_count + 1'b1;

  wire [   PLANES-1:0] plane_open;
  wire                 first_plane;
  wire                 inject_here = cfg_inj_enable && (cfg_inj_all || cfg_inj_ingress == SRC_ID);

  // Candidate kinds
  wire [          1:0] cand_ready;
  wire [          1:0] cand_single;
  wire [          1:0] cand_first;
  wire [          1:0] cand_copy2;
  wire [          1:0] cand_linked;
  wire [          1:0] cand_cleared;
  wire [          1:0] cand_plane;

  genvar candidate;
  generate
    for (candidate = 0; candidate < 2; candidate = candidate + 1) begin : g_kind
      wire [ENTRY_W-1:0] entry = candidate_entry[candidate];
      assign cand_ready[candidate]   = used_reg[entry] && filled_reg[entry] && aged_reg[entry] &&
                                       !void_reg[entry];
      assign cand_copy2[candidate] = copy2_reg[entry];
      assign cand_single[candidate] = !pair_reg[entry] && !copy2_reg[entry];
      assign cand_first[candidate] = pair_reg[entry] && !copy2_reg[entry];
      assign cand_linked[candidate] = linked_reg[entry];
      assign cand_cleared[candidate] = checked_reg[entry] && !cancel_reg[entry];
      assign cand_plane[candidate] = entry_plane_reg[entry];
    end
  endgenerate

  // Plan of the head cell, then of the cell behind it. Only one of them may
  // be a first copy, because a slot writes at most one twin record.
  wire head_go = cand_ready[0] && (
      (cand_single[0] && (|plane_open)) ||
      (cand_first[0] && (|plane_open) && (cand_linked[0] || tw_free_valid)) ||
      (cand_copy2[0] && cand_cleared[0] && plane_open[cand_plane[0]]));
  wire head_plane = cand_copy2[0] ? cand_plane[0] : first_plane;
  wire head_paired = !cand_single[0];
  wire behind_go = head_go && cand_ready[1] && plane_open[!head_plane] && (
      cand_single[1] ||
      (!cand_first[0] && cand_first[1] && (cand_linked[1] || tw_free_valid)) ||
      (cand_copy2[1] && cand_cleared[1] && (cand_plane[1] == !head_plane)));

  wire head_take = head_go && cand_first[0] && !cand_linked[0];
  wire behind_take = behind_go && cand_first[1] && !cand_linked[1];
  wire head_wait = cand_ready[0] && cand_first[0] && !cand_linked[0] && (|plane_open) &&
                   !tw_free_valid;
  wire behind_wait = head_go && !cand_first[0] && cand_ready[1] && cand_first[1] &&
                     !cand_linked[1] && plane_open[!head_plane] && !tw_free_valid;
  wire plan_phase = phase_last;
  wire wait_event = plan_phase && ((head_wait && !waited_reg[head_reg]) ||
                                   (behind_wait && !waited_reg[head_behind]));

  // Record write for a planned first copy
  wire plan_write = plan_phase && ((head_go && cand_first[0]) || (behind_go && cand_first[1]));
  wire plan_take = plan_phase && (head_take || behind_take);
  wire [ENTRY_W-1:0] write_entry = (head_go && cand_first[0]) ? head_reg : head_behind;
  wire write_linked = linked_reg[write_entry];
  wire [PAIR_W-1:0] write_pair = write_linked ? entry_rec_reg[write_entry] : tw_free_pair;
  wire write_plane = (head_go && cand_first[0]) ? head_plane : !head_plane;
  wire [PORT_W-1:0] write_dest = entry_voq_reg[write_entry][PORT_W-1:0];

  assign tw_take_valid = plan_take;
  assign tw_take_dest  = write_dest;
  assign tw_take_seq   = entry_seq_reg[write_entry];

  wire [   `ATQ_BEAT_W-1:0] candidate_header[0:1];
  wire [`ATQ_SB_CODE_W-1:0] candidate_sb    [0:1];

  generate
    for (candidate = 0; candidate < 2; candidate = candidate + 1) begin : g_candidate
      wire [ENTRY_W-1:0] entry = candidate_entry[candidate];
      wire [`ATQ_VOQ_W-1:0] voq = entry_voq_reg[entry];
      wire paired = !cand_single[candidate];
      wire [PAIR_W-1:0] pair = (cand_first[candidate] && !cand_linked[candidate]) ?
                               tw_free_pair : entry_rec_reg[entry];

      atq_dc_hdr u_hdr (
          .src        (SRC_ID),
          .voq        (voq),
          .first      (entry_first_reg[entry]),
          .last       (entry_last_reg[entry]),
          .prot       (voq[`ATQ_VOQ_W-1:`ATQ_PORT_W] == `ATQ_PROT_CLASS),
          .paired     (paired),
          .pair       (paired ? pair : {PAIR_W{1'b0}}),
          .ierr       (entry_error_reg[entry]),
          .index      (entry_index_reg[entry]),
          .bytes      (entry_bytes_reg[entry]),
          .pkt_len    (entry_len_reg[entry]),
          .seq        (entry_seq_reg[entry]),
          .ts         (cand_copy2[candidate] ? entry_ts_reg[entry] : send_ts),
          .payload_crc(entry_crc_reg[entry]),
          .header     (candidate_header[candidate]),
          .sb         (candidate_sb[candidate])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Plane links
  // --------------------------------------------------------------------------
  wire [               PLANES-1:0] commit;
  wire [PLANES*`ATQ_PAYLOAD_W-1:0] plan_payload;

  generate
    for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_payload
      assign plan_payload[plane*`ATQ_PAYLOAD_W+:`ATQ_PAYLOAD_W] =
          entry_payload_reg[plan_entry_reg[plane*ENTRY_W+:ENTRY_W]];
    end
  endgenerate

  atq_dc_link #(
      .BIT_W(BIT_W)
  ) u_link (
      .clk              (clk),
      .rst              (rst),
      .phase_ahead      (phase_next),
      .planes_in_service(planes_in_service),
      .m_p0_credit      (m_p0_credit),
      .m_p1_credit      (m_p1_credit),
      .plane_open       (plane_open),
      .first_plane      (first_plane),
      .plan_valid       (plan_valid_reg),
      .plan_behind      (plan_behind_reg),
      .plan_inject      (plan_inject_reg),
      .inject_bit       (inject_bit_reg),
      .plan_payload     (plan_payload),
      .commit           (commit),
      .head_plane       (head_plane),
      .head_header      (candidate_header[0]),
      .head_sb          (candidate_sb[0]),
      .behind_header    (candidate_header[1]),
      .behind_sb        (candidate_sb[1]),
      .m_p0_valid       (m_p0_valid),
      .m_p0_data        (m_p0_data),
      .m_p0_sb          (m_p0_sb),
      .m_p1_valid       (m_p1_valid),
      .m_p1_data        (m_p1_data),
      .m_p1_sb          (m_p1_sb),
      .inj_done         (inj_done)
  );

  wire [       1:0] commit_count = {1'b0, commit[0]} + {1'b0, commit[1]};
  wire [       1:0] advance = drop ? 2'd1 : commit_count;
  wire [       1:0] alloc_count = sched_pop ? (sched_two ? 2'd2 : 2'd1) : 2'd0;

  // Copy reports, one per plane
  wire [PLANES-1:0] sent_paired = commit & plan_paired_reg;
  wire [PLANES-1:0] sent_first = sent_paired & ~plan_copy2_reg;
  wire [PLANES-1:0] sent_second = sent_paired & plan_copy2_reg;
  wire [PAIR_W-1:0] first_pair = plan_pair_reg[sent_first[1]*PAIR_W+:PAIR_W];

  assign tw_sent_valid  = sent_paired;
  assign tw_sent_pair   = plan_pair_reg;
  assign tw_sent_second = sent_second;

  // A cancel falls at phases 1 to 3 and a send at phase 0, so the cancel
  // shares the release port of plane 0.
  wire find_hit;
  wire [PAIR_W-1:0] find_pair;
  wire [PLANES-1:0] release_valid = {sent_second[1], sent_second[0] || cancel_now};
  wire [PLANES*PAIR_W-1:0] release_pair = {
    plan_pair_reg[PAIR_W+:PAIR_W], cancel_now ? entry_rec_reg[head_reg] : plan_pair_reg[0+:PAIR_W]
  };

  atq_dc_twin #(
      .STAMP_W  (STAMP_W),
      .PHANTOM_W(PHANTOM_W)
  ) u_twin (
      .clk           (clk),
      .rst           (rst),
      .decide_egress (decide_egress),
      .decide_owed   (decide_owed),
      .decide_phantom(decide_phantom),
      .decide_stamp  (decide_stamp),
      .second_taken  (decide && take_second),
      .phantom_taken (decide && take_phantom),
      .answer_pair   (answer_pair),
      .answer_void   (answer_void),
      .answer_egress (answer_egress),
      .answer_stamp  (answer_stamp),
      .find_egress   (kept_egress),
      .find_stamp    (entry_stamp_reg[seq_entry]),
      .find_hit      (find_hit),
      .find_pair     (find_pair),
      .plan_write    (plan_write),
      .plan_take     (plan_take),
      .plan_pair     (write_pair),
      .plan_dest     (write_dest),
      .plan_seq      (entry_seq_reg[write_entry]),
      .plan_ts       (send_ts),
      .plan_plane    (write_plane),
      .plan_stamp    (entry_stamp_reg[write_entry]),
      .first_sent    (|sent_first),
      .first_pair    (first_pair),
      .release_valid (release_valid),
      .release_pair  (release_pair),
      .read_pair     (check_pair),
      .read_sent     (read_sent),
      .read_seq      (read_seq),
      .read_ts       (read_ts),
      .read_plane    (read_plane),
      .busy          (),
      .sent          ()
  );

  wire find_valid = kept_pending && find_hit;

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  always @* begin
    used_next = used_reg;
    filled_next = filled_reg;
    aged_next = aged_reg;
    void_next = void_reg;
    copy2_next = copy2_reg;
    pair_next = pair_reg;
    linked_next = linked_reg;
    checked_next = checked_reg;
    cancel_next = cancel_reg;
    waited_next = waited_reg;
    head_next = entry_step(head_reg, advance);
    tail_next = entry_step(tail_reg, alloc_count);
    used_count_next     = used_count_reg - {{(COUNT_W - 2) {1'b0}}, advance}
                          + {{(COUNT_W - 2) {1'b0}}, alloc_count};
    plan_valid_next = plan_valid_reg;
    plan_behind_next = plan_behind_reg;
    plan_entry_next = plan_entry_reg;
    plan_inject_next = plan_inject_reg;
    plan_paired_next = plan_paired_reg;
    plan_copy2_next = plan_copy2_reg;
    plan_pair_next = plan_pair_reg;
    inject_bit_next = inject_bit_reg;

    // Free sent cells and dropped heads
    for (plane_index = 0; plane_index < PLANES; plane_index = plane_index + 1) begin
      if (commit[plane_index]) begin
        used_next[plan_entry_reg[plane_index*ENTRY_W+:ENTRY_W]]   = 1'b0;
        filled_next[plan_entry_reg[plane_index*ENTRY_W+:ENTRY_W]] = 1'b0;
        aged_next[plan_entry_reg[plane_index*ENTRY_W+:ENTRY_W]]   = 1'b0;
      end
    end
    if (drop) begin
      used_next[head_reg]   = 1'b0;
      filled_next[head_reg] = 1'b0;
      aged_next[head_reg]   = 1'b0;
    end

    // Age cells popped in an earlier slot, check second copies again
    if (phase_start) begin
      aged_next    = aged_next | used_next;
      checked_next = {BUFFER_CELLS{1'b0}};
    end

    // Allocate popped cells
    if (sched_pop) begin
      used_next[tail_reg]   = 1'b1;
      filled_next[tail_reg] = 1'b0;
      aged_next[tail_reg]   = 1'b0;
      if (sched_two) begin
        used_next[tail_second]   = 1'b1;
        filled_next[tail_second] = 1'b0;
        aged_next[tail_second]   = 1'b0;
      end
    end

    // Kind of each cell, fixed at its fetch decision. A phantom has no fetch
    // and is ready to drop at once.
    if (decide) begin
      void_next[decide_entry]    = decide_void;
      copy2_next[decide_entry]   = take_second;
      pair_next[decide_entry]    = 1'b0;
      linked_next[decide_entry]  = 1'b0;
      checked_next[decide_entry] = 1'b0;
      cancel_next[decide_entry]  = 1'b0;
      waited_next[decide_entry]  = 1'b0;
      if (take_phantom) filled_next[decide_entry] = 1'b1;
    end

    // Fill answered cells
    if (stage_valid) begin
      filled_next[stage_entry] = 1'b1;
      pair_next[stage_entry]   = stage_pair;
    end

    // Link second copies to their records
    if (find_valid) linked_next[seq_entry] = 1'b1;
    // The loop runs in every pass so that its index is never held as a latch
    if (plan_take) linked_next[write_entry] = 1'b1;
    for (entry_index = 0; entry_index < BUFFER_CELLS; entry_index = entry_index + 1) begin
      if (plan_take && used_reg[entry_index] && copy2_reg[entry_index] &&
          !linked_reg[entry_index] &&
          (entry_voq_reg[entry_index][PORT_W-1:0] == write_dest) &&
          (entry_stamp_reg[entry_index] == entry_stamp_reg[write_entry]))
        linked_next[entry_index] = 1'b1;
    end

    // Second copy checks
    if (check_ready) begin
      checked_next[check_entry] = 1'b1;
      cancel_next[check_entry]  = check_cancel;
    end

    if (wait_event) begin
      if (head_wait) waited_next[head_reg] = 1'b1;
      else waited_next[head_behind] = 1'b1;
    end

    // Plan the next slot
    if (plan_phase) begin
      plan_valid_next  = {PLANES{1'b0}};
      plan_behind_next = {PLANES{1'b0}};
      plan_inject_next = {PLANES{1'b0}};
      plan_paired_next = {PLANES{1'b0}};
      plan_copy2_next  = {PLANES{1'b0}};
      inject_bit_next  = cfg_inj_bit;
      if (head_go) begin
        plan_valid_next[head_plane] = 1'b1;
        plan_entry_next[head_plane*ENTRY_W+:ENTRY_W] = head_reg;
        plan_paired_next[head_plane] = head_paired;
        plan_copy2_next[head_plane] = cand_copy2[0];
        plan_pair_next[head_plane*PAIR_W+:PAIR_W]      = cand_first[0] ? write_pair :
                                                         entry_rec_reg[head_reg];
        if (behind_go) begin
          plan_valid_next[!head_plane] = 1'b1;
          plan_behind_next[!head_plane] = 1'b1;
          plan_entry_next[(!head_plane)*ENTRY_W+:ENTRY_W] = head_behind;
          plan_paired_next[!head_plane] = !cand_single[1];
          plan_copy2_next[!head_plane] = cand_copy2[1];
          plan_pair_next[(!head_plane)*PAIR_W+:PAIR_W]  = cand_first[1] ? write_pair :
                                                          entry_rec_reg[head_behind];
        end
      end
      plan_inject_next[cfg_inj_plane] = plan_valid_next[cfg_inj_plane] && inject_here;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      used_reg         <= {BUFFER_CELLS{1'b0}};
      filled_reg       <= {BUFFER_CELLS{1'b0}};
      aged_reg         <= {BUFFER_CELLS{1'b0}};
      void_reg         <= {BUFFER_CELLS{1'b0}};
      copy2_reg        <= {BUFFER_CELLS{1'b0}};
      pair_reg         <= {BUFFER_CELLS{1'b0}};
      linked_reg       <= {BUFFER_CELLS{1'b0}};
      checked_reg      <= {BUFFER_CELLS{1'b0}};
      cancel_reg       <= {BUFFER_CELLS{1'b0}};
      waited_reg       <= {BUFFER_CELLS{1'b0}};
      used_count_reg   <= {COUNT_W{1'b0}};
      head_reg         <= {ENTRY_W{1'b0}};
      tail_reg         <= {ENTRY_W{1'b0}};
      plan_valid_reg   <= {PLANES{1'b0}};
      plan_behind_reg  <= {PLANES{1'b0}};
      plan_entry_reg   <= {(PLANES * ENTRY_W) {1'b0}};
      plan_inject_reg  <= {PLANES{1'b0}};
      plan_paired_reg  <= {PLANES{1'b0}};
      plan_copy2_reg   <= {PLANES{1'b0}};
      plan_pair_reg    <= {(PLANES * PAIR_W) {1'b0}};
      inject_bit_reg   <= {BIT_W{1'b0}};
      cancel_valid_reg <= 1'b0;
      cancel_pair_reg  <= {PAIR_W{1'b0}};
      ev_wait_reg      <= 1'b0;
    end else begin
      used_reg         <= used_next;
      filled_reg       <= filled_next;
      aged_reg         <= aged_next;
      void_reg         <= void_next;
      copy2_reg        <= copy2_next;
      pair_reg         <= pair_next;
      linked_reg       <= linked_next;
      checked_reg      <= checked_next;
      cancel_reg       <= cancel_next;
      waited_reg       <= waited_next;
      used_count_reg   <= used_count_next;
      head_reg         <= head_next;
      tail_reg         <= tail_next;
      plan_valid_reg   <= plan_valid_next;
      plan_behind_reg  <= plan_behind_next;
      plan_entry_reg   <= plan_entry_next;
      plan_inject_reg  <= plan_inject_next;
      plan_paired_reg  <= plan_paired_next;
      plan_copy2_reg   <= plan_copy2_next;
      plan_pair_reg    <= plan_pair_next;
      inject_bit_reg   <= inject_bit_next;
      cancel_valid_reg <= cancel_now;
      cancel_pair_reg  <= entry_rec_reg[head_reg];
      ev_wait_reg      <= wait_event;
    end
  end

  always @(posedge clk) begin
    if (decide) entry_voq_reg[decide_entry] <= decide_voq;
    if (decide && take_second) entry_stamp_reg[decide_entry] <= decide_stamp;

    if (seq_pending) entry_seq_reg[seq_entry] <= seq_value;
    if (find_valid) entry_rec_reg[seq_entry] <= find_pair;

    if (stage_valid) begin
      entry_payload_reg[stage_entry] <= stage_payload;
      entry_crc_reg[stage_entry]     <= stage_crc;
      entry_first_reg[stage_entry]   <= stage_first;
      entry_last_reg[stage_entry]    <= stage_last;
      entry_index_reg[stage_entry]   <= stage_index;
      entry_bytes_reg[stage_entry]   <= stage_bytes;
      entry_len_reg[stage_entry]     <= stage_len;
      entry_error_reg[stage_entry]   <= stage_error;
      if (stage_pair) entry_stamp_reg[stage_entry] <= stage_stamp;
    end

    // Record fields a second copy carries
    if (plan_take) begin
      entry_rec_reg[write_entry] <= tw_free_pair;
      for (entry_index = 0; entry_index < BUFFER_CELLS; entry_index = entry_index + 1) begin
        if (used_reg[entry_index] && copy2_reg[entry_index] && !linked_reg[entry_index] &&
            (entry_voq_reg[entry_index][PORT_W-1:0] == write_dest) &&
            (entry_stamp_reg[entry_index] == entry_stamp_reg[write_entry]))
          entry_rec_reg[entry_index] <= tw_free_pair;
      end
    end
    if (check_ready) begin
      entry_seq_reg[check_entry]   <= read_seq;
      entry_ts_reg[check_entry]    <= read_ts;
      entry_plane_reg[check_entry] <= check_plane;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign tw_cancel_valid = cancel_valid_reg;
  assign tw_cancel_pair  = cancel_pair_reg;

  reg [`ATQ_EV_W-1:0] ev_vector;
  always @* begin
    ev_vector                      = {`ATQ_EV_W{1'b0}};
    ev_vector[`ATQ_EV_TWIN_WAIT]   = ev_wait_reg;
    ev_vector[`ATQ_EV_TWIN_CANCEL] = cancel_valid_reg;
    ev_vector[`ATQ_EV_DC_FLUSH]    = ev_flush;
  end

  assign ev = ev_vector;

endmodule
