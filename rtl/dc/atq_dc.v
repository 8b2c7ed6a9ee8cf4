// ============================================================================
// atq_dc.v : per-port cell send path
// ============================================================================
`include "atq_defs.vh"

module atq_dc #(
    parameter N_PORTS    = 16,
    parameter PORT_INDEX = 0
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire [  `ATQ_PHASE_W-1:0] slot_phase,
    input  wire                      slot_start,
    input  wire [   `ATQ_SLOT_W-1:0] slot_count,

    input  wire                      sched_valid,
    input  wire                      sched_two,
    input  wire [    `ATQ_VOQ_W-1:0] sched_voq_a,
    input  wire [    `ATQ_VOQ_W-1:0] sched_voq_b,
    output wire                      sched_pop,

    output wire                      fetch_valid,
    output wire [    `ATQ_VOQ_W-1:0] fetch_voq,
    input  wire                      cell_valid,
    input  wire [`ATQ_PAYLOAD_W-1:0] cell_payload,
    input  wire                      cell_first,
    input  wire                      cell_last,
    input  wire [  `ATQ_INDEX_W-1:0] cell_index,
    input  wire [  `ATQ_BYTES_W-1:0] cell_bytes,
    input  wire [    `ATQ_LEN_W-1:0] cell_pkt_len,
    input  wire                      cell_error,

    output wire                      m_p0_valid,
    output wire [   `ATQ_BEAT_W-1:0] m_p0_data,
    output wire [`ATQ_SB_CODE_W-1:0] m_p0_sb,
    input  wire                      m_p0_credit,

    output wire                      m_p1_valid,
    output wire [   `ATQ_BEAT_W-1:0] m_p1_data,
    output wire [`ATQ_SB_CODE_W-1:0] m_p1_sb,
    input  wire                      m_p1_credit,

    input  wire [   `ATQ_PLANES-1:0] planes_in_service,

    input  wire                      cfg_inj_enable,
    input  wire                      cfg_inj_plane,
    input  wire [   `ATQ_PORT_W-1:0] cfg_inj_ingress,
    input  wire                      cfg_inj_all,
    input  wire [               8:0] cfg_inj_bit,
    output wire                      inj_done,

    output wire [     `ATQ_EV_W-1:0] ev
);

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam BUFFER_CELLS = 6;
  localparam ENTRY_W      = $clog2(BUFFER_CELLS);
  localparam COUNT_W      = $clog2(BUFFER_CELLS + 1);
  localparam CREDIT_W     = $clog2(`ATQ_SE_QUEUE_DEPTH + 1);
  localparam BIT_W        = 9;
  localparam PLANES       = `ATQ_PLANES;

  localparam [`ATQ_PHASE_W-1:0] LAST_PHASE  = `ATQ_SLOT_CYCLES - 1;
  localparam [     CREDIT_W-1:0] CREDIT_INIT = `ATQ_SE_QUEUE_DEPTH;
  localparam [ `ATQ_PORT_W-1:0] SRC_ID      = PORT_INDEX[`ATQ_PORT_W-1:0];
  localparam [      COUNT_W-1:0] ROOM_LIMIT  = BUFFER_CELLS - 2;

  genvar plane;
  genvar beat;
  integer plane_index;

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
  // Control registers
  // --------------------------------------------------------------------------
  reg  [     BUFFER_CELLS-1:0] used_reg;
  reg  [     BUFFER_CELLS-1:0] used_next;
  reg  [     BUFFER_CELLS-1:0] filled_reg;
  reg  [     BUFFER_CELLS-1:0] filled_next;
  reg  [     BUFFER_CELLS-1:0] aged_reg;
  reg  [     BUFFER_CELLS-1:0] aged_next;
  reg  [          COUNT_W-1:0] used_count_reg;
  reg  [          COUNT_W-1:0] used_count_next;
  reg  [          ENTRY_W-1:0] head_reg;
  reg  [          ENTRY_W-1:0] head_next;
  reg  [          ENTRY_W-1:0] tail_reg;
  reg  [          ENTRY_W-1:0] tail_next;
  reg  [          ENTRY_W-1:0] fill_reg;
  reg  [          ENTRY_W-1:0] fill_next;

  reg                          fetch_last_reg;
  reg                          second_pending_reg;
  reg                          second_pending_next;
  reg  [       `ATQ_VOQ_W-1:0] second_voq_reg;
  reg  [       `ATQ_VOQ_W-1:0] second_voq_next;
  reg  [          ENTRY_W-1:0] second_entry_reg;
  reg  [          ENTRY_W-1:0] second_entry_next;

  reg                          seq_pending_reg;
  reg  [       `ATQ_VOQ_W-1:0] seq_voq_reg;
  reg  [          ENTRY_W-1:0] seq_entry_reg;
  reg  [        `ATQ_VOQS-1:0] seq_known_reg;
  reg  [        `ATQ_VOQS-1:0] seq_known_next;

  reg                          stage_valid_reg;

  reg  [           PLANES-1:0] plan_valid_reg;
  reg  [           PLANES-1:0] plan_valid_next;
  reg  [           PLANES-1:0] plan_second_reg;
  reg  [           PLANES-1:0] plan_second_next;
  reg  [   PLANES*ENTRY_W-1:0] plan_entry_reg;
  reg  [   PLANES*ENTRY_W-1:0] plan_entry_next;
  reg  [           PLANES-1:0] plan_inject_reg;
  reg  [           PLANES-1:0] plan_inject_next;
  reg  [            BIT_W-1:0] inject_bit_reg;
  reg  [            BIT_W-1:0] inject_bit_next;
  reg  [           PLANES-1:0] sending_reg;
  reg  [           PLANES-1:0] sending_next;
  reg                          inj_done_reg;
  reg                          inj_done_next;

  reg  [  PLANES*CREDIT_W-1:0] credit_reg;
  reg  [  PLANES*CREDIT_W-1:0] credit_next;

  // --------------------------------------------------------------------------
  // Datapath registers, not reset
  // --------------------------------------------------------------------------
  reg  [   `ATQ_PAYLOAD_W-1:0] stage_payload_reg;
  reg                          stage_first_reg;
  reg                          stage_last_reg;
  reg  [     `ATQ_INDEX_W-1:0] stage_index_reg;
  reg  [     `ATQ_BYTES_W-1:0] stage_bytes_reg;
  reg  [       `ATQ_LEN_W-1:0] stage_len_reg;
  reg                          stage_error_reg;

  reg  [   `ATQ_PAYLOAD_W-1:0] entry_payload_reg [0:BUFFER_CELLS-1];
  reg  [       `ATQ_CRC_W-1:0] entry_crc_reg     [0:BUFFER_CELLS-1];
  reg  [       `ATQ_VOQ_W-1:0] entry_voq_reg     [0:BUFFER_CELLS-1];
  reg  [       `ATQ_SEQ_W-1:0] entry_seq_reg     [0:BUFFER_CELLS-1];
  reg                          entry_first_reg   [0:BUFFER_CELLS-1];
  reg                          entry_last_reg    [0:BUFFER_CELLS-1];
  reg  [     `ATQ_INDEX_W-1:0] entry_index_reg   [0:BUFFER_CELLS-1];
  reg  [     `ATQ_BYTES_W-1:0] entry_bytes_reg   [0:BUFFER_CELLS-1];
  reg  [       `ATQ_LEN_W-1:0] entry_len_reg     [0:BUFFER_CELLS-1];
  reg                          entry_error_reg   [0:BUFFER_CELLS-1];

  reg  [   PLANES*`ATQ_BEAT_W-1:0] tx_data_reg;
  reg  [   PLANES*`ATQ_BEAT_W-1:0] tx_data_next;
  reg  [PLANES*`ATQ_SB_CODE_W-1:0] tx_sb_reg;
  reg  [PLANES*`ATQ_SB_CODE_W-1:0] tx_sb_next;

  // --------------------------------------------------------------------------
  // Schedule pop and cell fetch
  // --------------------------------------------------------------------------
  // A two-cell entry takes its second fetch two cycles after the first, and
  // the next pop waits for the cycle after that, to keep one fetch per two
  // cycles.
  wire fetch_second = second_pending_reg && !fetch_last_reg;
  wire has_room     = used_count_reg <= ROOM_LIMIT;

  assign sched_pop   = !rst && sched_valid && has_room && !second_pending_reg && !fetch_last_reg;
  assign fetch_valid = sched_pop || fetch_second;
  assign fetch_voq   = sched_pop ? sched_voq_a : second_voq_reg;

  wire [ENTRY_W-1:0] fetch_entry = sched_pop ? tail_reg : second_entry_reg;
  wire [ENTRY_W-1:0] tail_second = entry_step(tail_reg, 2'd1);

  // --------------------------------------------------------------------------
  // Sequence numbers
  // --------------------------------------------------------------------------
  // Words of the sequence RAM are not reset, so a VOQ reads as zero until
  // its first write.
  wire [`ATQ_SEQ_W-1:0] seq_read;
  wire [`ATQ_SEQ_W-1:0] seq_value = seq_known_reg[seq_voq_reg] ? seq_read : {`ATQ_SEQ_W{1'b0}};

  atq_ram_2p #(
      .DEPTH(`ATQ_VOQS),
      .WIDTH(`ATQ_SEQ_W)
  ) u_seq_ram (
      .clk  (clk),
      .wen  (seq_pending_reg),
      .waddr(seq_voq_reg),
      .wdata(seq_value + 1'b1),
      .ren  (fetch_valid),
      .raddr(fetch_voq),
      .rdata(seq_read)
  );

  // --------------------------------------------------------------------------
  // Payload CRC term
  // --------------------------------------------------------------------------
  wire [`ATQ_CRC_W-1:0] payload_chain[0:`ATQ_PAYLOAD_BEATS];

  assign payload_chain[0] = {`ATQ_CRC_W{1'b0}};

  generate
    for (beat = 0; beat < `ATQ_PAYLOAD_BEATS; beat = beat + 1) begin : g_payload_crc
      atq_crc32_step u_crc_payload (
          .crc_in (payload_chain[beat]),
          .data   (stage_payload_reg[beat*`ATQ_BEAT_W+:`ATQ_BEAT_W]),
          .crc_out(payload_chain[beat+1])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Head cells and their headers
  // --------------------------------------------------------------------------
  wire [ENTRY_W-1:0] second_entry = entry_step(head_reg, 2'd1);
  wire [ENTRY_W-1:0] candidate_entry[0:1];

  assign candidate_entry[0] = head_reg;
  assign candidate_entry[1] = second_entry;

  wire head_ready   = used_reg[head_reg] && filled_reg[head_reg] && aged_reg[head_reg];
  wire second_ready = used_reg[second_entry] && filled_reg[second_entry] && aged_reg[second_entry];

  wire [   `ATQ_TS_W-1:0] send_ts = slot_count + 1'b1;
  wire [ `ATQ_BEAT_W-1:0] candidate_header[0:1];
  wire [`ATQ_SB_CODE_W-1:0] candidate_sb[0:1];

  genvar candidate;
  generate
    for (candidate = 0; candidate < 2; candidate = candidate + 1) begin : g_candidate
      wire [`ATQ_VOQ_W-1:0] voq = entry_voq_reg[candidate_entry[candidate]];

      atq_dc_hdr u_hdr (
          .src        (SRC_ID),
          .voq        (voq),
          .first      (entry_first_reg[candidate_entry[candidate]]),
          .last       (entry_last_reg[candidate_entry[candidate]]),
          .prot       (voq[`ATQ_VOQ_W-1:`ATQ_PORT_W] == `ATQ_PROT_CLASS),
          .paired     (1'b0),
          .pair       ({`ATQ_PAIR_W{1'b0}}),
          .ierr       (entry_error_reg[candidate_entry[candidate]]),
          .index      (entry_index_reg[candidate_entry[candidate]]),
          .bytes      (entry_bytes_reg[candidate_entry[candidate]]),
          .pkt_len    (entry_len_reg[candidate_entry[candidate]]),
          .seq        (entry_seq_reg[candidate_entry[candidate]]),
          .ts         (send_ts),
          .payload_crc(entry_crc_reg[candidate_entry[candidate]]),
          .header     (candidate_header[candidate]),
          .sb         (candidate_sb[candidate])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Plane choice
  // --------------------------------------------------------------------------
  // A plane with more credits has fewer cells in its first-stage queue.
  wire [CREDIT_W-1:0] credit_p0 = credit_reg[0+:CREDIT_W];
  wire [CREDIT_W-1:0] credit_p1 = credit_reg[CREDIT_W+:CREDIT_W];
  wire [  PLANES-1:0] plane_open;

  assign plane_open[0] = planes_in_service[0] && (credit_p0 != {CREDIT_W{1'b0}});
  assign plane_open[1] = planes_in_service[1] && (credit_p1 != {CREDIT_W{1'b0}});

  wire first_plane = plane_open[1] && (!plane_open[0] || credit_p1 > credit_p0);
  wire inject_here = cfg_inj_enable && (cfg_inj_all || cfg_inj_ingress == SRC_ID);

  // --------------------------------------------------------------------------
  // Send commit
  // --------------------------------------------------------------------------
  // The plan is made at the last phase with the service mask of that slot.
  // A plane that leaves service at the boundary cancels its cell, and a
  // cancelled head cancels the cell behind it so that the buffer frees in
  // order.
  wire [PLANES-1:0] plan_live = plan_valid_reg & planes_in_service;
  wire              head_live = |(plan_live & ~plan_second_reg);
  wire [PLANES-1:0] plane_go = plan_live & (~plan_second_reg | {PLANES{head_live}});
  wire [PLANES-1:0] commit = slot_start ? plane_go : {PLANES{1'b0}};
  wire [PLANES-1:0] link_valid = slot_start ? plane_go : sending_reg;

  wire [       1:0] commit_count = {1'b0, commit[0]} + {1'b0, commit[1]};
  wire [       1:0] alloc_count = sched_pop ? (sched_two ? 2'd2 : 2'd1) : 2'd0;

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  always @* begin
    used_next           = used_reg;
    filled_next         = filled_reg;
    aged_next           = aged_reg;
    head_next           = entry_step(head_reg, commit_count);
    tail_next           = entry_step(tail_reg, alloc_count);
    fill_next           = fill_reg;
    used_count_next     = used_count_reg - {{(COUNT_W - 2) {1'b0}}, commit_count}
                          + {{(COUNT_W - 2) {1'b0}}, alloc_count};
    second_pending_next = second_pending_reg;
    second_voq_next     = second_voq_reg;
    second_entry_next   = second_entry_reg;
    seq_known_next      = seq_known_reg;
    plan_valid_next     = plan_valid_reg;
    plan_second_next    = plan_second_reg;
    plan_entry_next     = plan_entry_reg;
    plan_inject_next    = plan_inject_reg;
    inject_bit_next     = inject_bit_reg;
    sending_next        = (slot_phase == LAST_PHASE) ? {PLANES{1'b0}} : link_valid;
    inj_done_next       = |(commit & plan_inject_reg);
    credit_next         = credit_reg;

    // Free sent cells
    for (plane_index = 0; plane_index < PLANES; plane_index = plane_index + 1) begin
      if (commit[plane_index]) begin
        used_next[plan_entry_reg[plane_index*ENTRY_W+:ENTRY_W]]   = 1'b0;
        filled_next[plan_entry_reg[plane_index*ENTRY_W+:ENTRY_W]] = 1'b0;
        aged_next[plan_entry_reg[plane_index*ENTRY_W+:ENTRY_W]]   = 1'b0;
      end
    end

    // Age cells popped in an earlier slot
    if (slot_start) aged_next = aged_next | used_next;

    // Allocate popped cells
    if (sched_pop) begin
      used_next[tail_reg]   = 1'b1;
      filled_next[tail_reg] = 1'b0;
      aged_next[tail_reg]   = 1'b0;
      if (sched_two) begin
        used_next[tail_second]   = 1'b1;
        filled_next[tail_second] = 1'b0;
        aged_next[tail_second]   = 1'b0;
        second_pending_next      = 1'b1;
        second_voq_next          = sched_voq_b;
        second_entry_next        = tail_second;
      end
    end else if (fetch_second) begin
      second_pending_next = 1'b0;
    end

    // Fill answered cells
    if (stage_valid_reg) begin
      filled_next[fill_reg] = 1'b1;
      fill_next             = entry_step(fill_reg, 2'd1);
    end

    if (seq_pending_reg) seq_known_next[seq_voq_reg] = 1'b1;

    // Plan the next slot
    if (slot_phase == LAST_PHASE) begin
      plan_valid_next  = {PLANES{1'b0}};
      plan_second_next = {PLANES{1'b0}};
      plan_inject_next = {PLANES{1'b0}};
      inject_bit_next  = cfg_inj_bit;
      if (head_ready && (|plane_open)) begin
        plan_valid_next[first_plane]                    = 1'b1;
        plan_entry_next[first_plane*ENTRY_W+:ENTRY_W]   = head_reg;
        if (second_ready && plane_open[!first_plane]) begin
          plan_valid_next[!first_plane]                  = 1'b1;
          plan_second_next[!first_plane]                 = 1'b1;
          plan_entry_next[(!first_plane)*ENTRY_W+:ENTRY_W] = second_entry;
        end
      end
      plan_inject_next[cfg_inj_plane] = plan_valid_next[cfg_inj_plane] && inject_here;
    end

    // Inlet credits
    credit_next[0+:CREDIT_W]        = credit_p0 - commit[0] + m_p0_credit;
    credit_next[CREDIT_W+:CREDIT_W] = credit_p1 - commit[1] + m_p1_credit;
  end

  // --------------------------------------------------------------------------
  // Link beats
  // --------------------------------------------------------------------------
  // The header is loaded at the last phase of the previous slot, and payload
  // beat k is loaded at phase k-1. The injected bit flips on the wire only.
  generate
    for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_beat
      wire [ENTRY_W-1:0] entry_sel = plan_entry_reg[plane*ENTRY_W+:ENTRY_W];
      wire [`ATQ_PAYLOAD_W-1:0] payload = entry_payload_reg[entry_sel];
      wire [`ATQ_BEAT_W-1:0] payload_beat = payload[slot_phase[1:0]*`ATQ_BEAT_W+:`ATQ_BEAT_W];
      wire inject_beat = plan_inject_reg[plane] && (inject_bit_reg[BIT_W-1:BIT_W-2] == slot_phase[1:0]);
      wire [`ATQ_BEAT_W-1:0] inject_mask = {{(`ATQ_BEAT_W - 1) {1'b0}}, inject_beat} << inject_bit_reg[BIT_W-3:0];
      wire header_plane = (plane == 0) ? (first_plane == 1'b0) : (first_plane == 1'b1);

      always @* begin
        tx_data_next[plane*`ATQ_BEAT_W+:`ATQ_BEAT_W]      = payload_beat ^ inject_mask;
        tx_sb_next[plane*`ATQ_SB_CODE_W+:`ATQ_SB_CODE_W] = tx_sb_reg[plane*`ATQ_SB_CODE_W+:`ATQ_SB_CODE_W];
        if (slot_phase == LAST_PHASE) begin
          tx_data_next[plane*`ATQ_BEAT_W+:`ATQ_BEAT_W] =
              header_plane ? candidate_header[0] : candidate_header[1];
          tx_sb_next[plane*`ATQ_SB_CODE_W+:`ATQ_SB_CODE_W] =
              header_plane ? candidate_sb[0] : candidate_sb[1];
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      used_reg           <= {BUFFER_CELLS{1'b0}};
      filled_reg         <= {BUFFER_CELLS{1'b0}};
      aged_reg           <= {BUFFER_CELLS{1'b0}};
      used_count_reg     <= {COUNT_W{1'b0}};
      head_reg           <= {ENTRY_W{1'b0}};
      tail_reg           <= {ENTRY_W{1'b0}};
      fill_reg           <= {ENTRY_W{1'b0}};
      fetch_last_reg     <= 1'b0;
      second_pending_reg <= 1'b0;
      second_voq_reg     <= {`ATQ_VOQ_W{1'b0}};
      second_entry_reg   <= {ENTRY_W{1'b0}};
      seq_pending_reg    <= 1'b0;
      seq_voq_reg        <= {`ATQ_VOQ_W{1'b0}};
      seq_entry_reg      <= {ENTRY_W{1'b0}};
      seq_known_reg      <= {`ATQ_VOQS{1'b0}};
      stage_valid_reg    <= 1'b0;
      plan_valid_reg     <= {PLANES{1'b0}};
      plan_second_reg    <= {PLANES{1'b0}};
      plan_entry_reg     <= {(PLANES * ENTRY_W) {1'b0}};
      plan_inject_reg    <= {PLANES{1'b0}};
      inject_bit_reg     <= {BIT_W{1'b0}};
      sending_reg        <= {PLANES{1'b0}};
      inj_done_reg       <= 1'b0;
      credit_reg         <= {PLANES{CREDIT_INIT}};
    end else begin
      used_reg           <= used_next;
      filled_reg         <= filled_next;
      aged_reg           <= aged_next;
      used_count_reg     <= used_count_next;
      head_reg           <= head_next;
      tail_reg           <= tail_next;
      fill_reg           <= fill_next;
      fetch_last_reg     <= fetch_valid;
      second_pending_reg <= second_pending_next;
      second_voq_reg     <= second_voq_next;
      second_entry_reg   <= second_entry_next;
      seq_pending_reg    <= fetch_valid;
      seq_voq_reg        <= fetch_voq;
      seq_entry_reg      <= fetch_entry;
      seq_known_reg      <= seq_known_next;
      stage_valid_reg    <= cell_valid;
      plan_valid_reg     <= plan_valid_next;
      plan_second_reg    <= plan_second_next;
      plan_entry_reg     <= plan_entry_next;
      plan_inject_reg    <= plan_inject_next;
      inject_bit_reg     <= inject_bit_next;
      sending_reg        <= sending_next;
      inj_done_reg       <= inj_done_next;
      credit_reg         <= credit_next;
    end
  end

  always @(posedge clk) begin
    if (cell_valid) begin
      stage_payload_reg <= cell_payload;
      stage_first_reg   <= cell_first;
      stage_last_reg    <= cell_last;
      stage_index_reg   <= cell_index;
      stage_bytes_reg   <= cell_bytes;
      stage_len_reg     <= cell_pkt_len;
      stage_error_reg   <= cell_error;
    end

    if (fetch_valid) entry_voq_reg[fetch_entry] <= fetch_voq;

    if (seq_pending_reg) entry_seq_reg[seq_entry_reg] <= seq_value;

    if (stage_valid_reg) begin
      entry_payload_reg[fill_reg] <= stage_payload_reg;
      entry_crc_reg[fill_reg]     <= payload_chain[`ATQ_PAYLOAD_BEATS];
      entry_first_reg[fill_reg]   <= stage_first_reg;
      entry_last_reg[fill_reg]    <= stage_last_reg;
      entry_index_reg[fill_reg]   <= stage_index_reg;
      entry_bytes_reg[fill_reg]   <= stage_bytes_reg;
      entry_len_reg[fill_reg]     <= stage_len_reg;
      entry_error_reg[fill_reg]   <= stage_error_reg;
    end

    tx_data_reg <= tx_data_next;
    tx_sb_reg   <= tx_sb_next;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign m_p0_valid = link_valid[0];
  assign m_p0_data  = tx_data_reg[0+:`ATQ_BEAT_W];
  assign m_p0_sb    = tx_sb_reg[0+:`ATQ_SB_CODE_W];
  assign m_p1_valid = link_valid[1];
  assign m_p1_data  = tx_data_reg[`ATQ_BEAT_W+:`ATQ_BEAT_W];
  assign m_p1_sb    = tx_sb_reg[`ATQ_SB_CODE_W+:`ATQ_SB_CODE_W];
  assign inj_done   = inj_done_reg;
  assign ev         = {`ATQ_EV_W{1'b0}};

endmodule
