// ============================================================================
// atq_ing_voq.v : ingress VOQ lists, admission and flush
// ============================================================================
`include "atq_defs.vh"

module atq_ing_voq #(
    parameter N_PORTS = 16,
    parameter ADDR_W  = 10,
    parameter LINK_W  = 21
) (
    input wire clk,
    input wire rst,

    // Packet descriptor from segmentation
    input wire                   pkt_valid,
    input wire [ `ATQ_VOQ_W-1:0] pkt_voq,
    input wire [  `ATQ_VOQS-1:0] pkt_select,
    input wire [ `ATQ_INDEX_W:0] pkt_cells,
    input wire [ `ATQ_LEN_W-1:0] pkt_len,
    input wire [     ADDR_W-1:0] pkt_head,
    input wire [     ADDR_W-1:0] pkt_tail,
    input wire                   pkt_drop,
    input wire [`ATQ_DROP_W-1:0] pkt_reason,

    // Configuration
    input  wire [  `ATQ_LEN_W-1:0] cfg_voq_thresh,
    input  wire [4*`ATQ_LEN_W-1:0] cfg_class_thresh,
    input  wire                    cfg_in_flush,
    input  wire [     N_PORTS-1:0] cfg_out_flush,
    output wire                    flush_busy,
    output wire                    in_flush_done,
    output wire                    ing_flush_busy,

    // Scheduler
    output wire [ `ATQ_VOQS-1:0] voq_pending,
    output wire [ `ATQ_VOQS-1:0] voq_head_last,
    input  wire                  grant_valid,
    input  wire [`ATQ_VOQ_W-1:0] grant_voq,

    // New fetch and its head cell
    input  wire                    fetch_valid,
    input  wire [  `ATQ_VOQ_W-1:0] fetch_voq,
    output wire [      ADDR_W-1:0] fetch_addr,
    output wire [`ATQ_INDEX_W-1:0] fetch_index,
    output wire [  `ATQ_LEN_W-1:0] fetch_len,
    output wire [      ADDR_W-1:0] grant_addr,

    // Free list
    output wire              chain_valid,
    output wire [ADDR_W-1:0] chain_head,
    output wire [ADDR_W-1:0] chain_tail,
    output wire [  ADDR_W:0] chain_cells,

    // Link RAM
    input  wire              seg_link_we,
    output wire              link_we,
    output wire [ADDR_W-1:0] link_addr,
    output wire [LINK_W-1:0] link_wdata,
    output wire              grant_ren,
    output wire [ADDR_W-1:0] grant_raddr,
    input  wire [LINK_W-1:0] grant_rdata,
    output wire              fetch_ren,
    output wire [ADDR_W-1:0] fetch_raddr,
    input  wire [LINK_W-1:0] fetch_rdata,

    // Events
    output wire [`ATQ_CLASSES-1:0] ev_admit,
    output wire [             8:0] ev_drop,
    output wire                    ev_rx,
    output wire                    ev_flush,

    // Queue state, for the checker
    output wire [   `ATQ_VOQS*(ADDR_W+1)-1:0] queued_flat,
    output wire [   `ATQ_VOQS*(ADDR_W+1)-1:0] ungranted_flat,
    output wire [`ATQ_CLASSES*(ADDR_W+1)-1:0] class_flat
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam VOQS = `ATQ_VOQS;
  localparam VOQ_W = `ATQ_VOQ_W;
  localparam CLASSES = `ATQ_CLASSES;
  localparam CLASS_W = `ATQ_CLASS_W;
  localparam PORT_W = `ATQ_PORT_W;
  localparam COUNT_W = ADDR_W + 1;
  localparam LEN_W = `ATQ_LEN_W;
  localparam INDEX_W = `ATQ_INDEX_W;
  localparam CELLS_W = `ATQ_INDEX_W + 1;
  localparam DROPS = 9;
  localparam SUM_W = ((COUNT_W > LEN_W) ? COUNT_W : LEN_W) + 1;
  localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] TWO = {{(COUNT_W - 2) {1'b0}}, 2'd2};
  localparam PORTS = `ATQ_MAX_PORTS;

  // Cut states
  localparam [1:0] CUT_IDLE = 2'd0;
  localparam [1:0] CUT_HIDE = 2'd1;
  localparam [1:0] CUT_ACT = 2'd2;
  localparam [1:0] HIDE_CYCLES = 2'd3;

  // --------------------------------------------------------------------------
  // Cells of a packet of a given length
  // --------------------------------------------------------------------------
  function [INDEX_W-1:0] cells_of;
    input [LEN_W-1:0] length;
    begin
      cells_of = length[LEN_W-1:6] + {{(INDEX_W - 1) {1'b0}}, |length[5:0]};
    end
  endfunction

  // --------------------------------------------------------------------------
  // One-hot VOQ selects
  // --------------------------------------------------------------------------
  function [VOQS-1:0] onehot_of;
    input [VOQ_W-1:0] number;
    integer position;
    begin
      for (position = 0; position < VOQS; position = position + 1) begin
        onehot_of[position] = number == position[VOQ_W-1:0];
      end
    end
  endfunction

  // The packet VOQ comes decoded from a register in segmentation, because
  // the admission decision behind it steers the next state of every VOQ.
  wire [           VOQS-1:0] pkt_onehot = pkt_select;
  wire [           VOQS-1:0] grant_onehot = onehot_of(grant_voq);
  wire [           VOQS-1:0] fetch_onehot = onehot_of(fetch_voq);

  // --------------------------------------------------------------------------
  // Per-VOQ state
  // --------------------------------------------------------------------------
  reg  [        COUNT_W-1:0] queued_reg                          [0:VOQS-1];
  reg  [        COUNT_W-1:0] queued_next                         [0:VOQS-1];
  reg  [        COUNT_W-1:0] ungranted_reg                       [0:VOQS-1];
  reg  [        COUNT_W-1:0] ungranted_next                      [0:VOQS-1];
  reg  [         ADDR_W-1:0] tail_reg                            [0:VOQS-1];
  reg  [         ADDR_W-1:0] tail_next                           [0:VOQS-1];
  reg  [         ADDR_W-1:0] cursor_reg                          [0:VOQS-1];
  reg  [         ADDR_W-1:0] cursor_next                         [0:VOQS-1];
  reg  [         ADDR_W-1:0] granted_reg                         [0:VOQS-1];
  reg  [         ADDR_W-1:0] granted_next                        [0:VOQS-1];
  reg  [        INDEX_W-1:0] left_reg                            [0:VOQS-1];
  reg  [        INDEX_W-1:0] left_next                           [0:VOQS-1];
  reg  [           VOQS-1:0] start_reg;
  reg  [           VOQS-1:0] start_next;
  reg  [           VOQS-1:0] pending_reg;
  reg  [           VOQS-1:0] pending_next;
  reg  [         ADDR_W-1:0] head_reg                            [0:VOQS-1];
  reg  [         ADDR_W-1:0] head_next                           [0:VOQS-1];
  reg  [          LEN_W-1:0] length_reg                          [0:VOQS-1];
  reg  [          LEN_W-1:0] length_next                         [0:VOQS-1];
  reg  [        INDEX_W-1:0] index_reg                           [0:VOQS-1];
  reg  [        INDEX_W-1:0] index_next                          [0:VOQS-1];
  reg  [CLASSES*COUNT_W-1:0] class_reg;
  reg  [CLASSES*COUNT_W-1:0] class_next;

  // Grant and fetch applied in the next cycle
  reg  [           VOQS-1:0] grant_hit_reg;
  reg                        grant_pend_reg;
  reg                        grant_wait_reg;
  reg                        grant_fill_reg;
  reg  [          VOQ_W-1:0] grant_wait_voq_reg;
  reg                        grant_last_reg;
  reg  [           VOQS-1:0] fetch_hit_reg;
  reg                        fetch_pend_reg;
  reg                        fetch_wait_reg;
  reg                        fetch_fill_reg;
  reg  [        CLASS_W-1:0] fetch_class_reg;
  reg                        fetch_last_reg;
  reg  [        INDEX_W-1:0] fetch_step_reg;
  reg  [         ADDR_W-1:0] fill_head_reg;
  reg  [          LEN_W-1:0] fill_len_reg;
  reg  [        INDEX_W-1:0] fill_cells_reg;

  // Flush
  reg  [                1:0] cut_state_reg;
  reg  [                1:0] cut_state_next;
  reg  [          VOQ_W-1:0] flush_voq_reg;
  reg  [          VOQ_W-1:0] flush_voq_next;
  reg  [           VOQS-1:0] hide_reg;
  reg  [                1:0] flush_wait_reg;
  reg  [                1:0] flush_wait_next;
  reg                        flush_level_reg;
  reg                        in_flush_reg;
  reg                        in_flush_next;
  reg  [           VOQS-1:0] in_pend_reg;
  reg  [           VOQS-1:0] in_pend_next;
  reg                        flush_done_reg;
  reg                        flush_done_next;
  reg  [        COUNT_W-1:0] flush_cells_reg;
  reg  [        COUNT_W-1:0] flush_cells_next;
  reg                        ing_flush_busy_reg;

  // Events
  reg  [        CLASSES-1:0] ev_admit_reg;
  reg  [        CLASSES-1:0] ev_admit_next;
  reg  [          DROPS-1:0] ev_drop_reg;
  reg  [          DROPS-1:0] ev_drop_next;
  reg                        ev_rx_reg;

  // --------------------------------------------------------------------------
  // Counts as seen in this cycle
  // --------------------------------------------------------------------------
  // A grant or fetch updates its VOQ one cycle late, so the registered counts
  // still hold it for that cycle. These are the counts without it.
  wire [        COUNT_W-1:0] queued_now                          [0:VOQS-1];
  wire [        COUNT_W-1:0] ungranted_now                       [0:VOQS-1];
  wire [           VOQS-1:0] queued_empty;
  wire [           VOQS-1:0] queued_more;
  wire [           VOQS-1:0] ungranted_empty;
  wire [           VOQS-1:0] ungranted_one;
  wire [           VOQS-1:0] ungranted_more;
  wire [           VOQS-1:0] left_one;

  genvar count_voq;
  generate
    for (count_voq = 0; count_voq < VOQS; count_voq = count_voq + 1) begin : g_counts
      assign queued_now[count_voq] = queued_reg[count_voq] -
                                     {{(COUNT_W - 1) {1'b0}}, fetch_hit_reg[count_voq]};
      assign ungranted_now[count_voq] = ungranted_reg[count_voq] -
                                        {{(COUNT_W - 1) {1'b0}}, grant_hit_reg[count_voq]};
      assign queued_empty[count_voq] = fetch_hit_reg[count_voq] ?
                                       (queued_reg[count_voq] == ONE) :
                                       (queued_reg[count_voq] == {COUNT_W{1'b0}});
      assign queued_more[count_voq] = fetch_hit_reg[count_voq] ?
                                      (queued_reg[count_voq] > TWO) : (queued_reg[count_voq] > ONE);
      assign ungranted_empty[count_voq] = grant_hit_reg[count_voq] ?
                                          (ungranted_reg[count_voq] == ONE) :
                                          (ungranted_reg[count_voq] == {COUNT_W{1'b0}});
      assign ungranted_one[count_voq] = grant_hit_reg[count_voq] ?
                                        (ungranted_reg[count_voq] == TWO) :
                                        (ungranted_reg[count_voq] == ONE);
      assign ungranted_more[count_voq] = grant_hit_reg[count_voq] ?
                                         (ungranted_reg[count_voq] > TWO) :
                                         (ungranted_reg[count_voq] > ONE);
      assign left_one[count_voq] = left_reg[count_voq] == 1;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  reg     [COUNT_W-1:0] listed_sel;
  reg     [ ADDR_W-1:0] tail_sel;
  integer               admit_voq;

  always @* begin
    listed_sel = {COUNT_W{1'b0}};
    tail_sel   = {ADDR_W{1'b0}};
    for (admit_voq = 0; admit_voq < VOQS; admit_voq = admit_voq + 1) begin
      listed_sel = listed_sel | ({COUNT_W{pkt_onehot[admit_voq]}} & queued_reg[admit_voq]);
      tail_sel   = tail_sel | ({ADDR_W{pkt_onehot[admit_voq]}} & tail_reg[admit_voq]);
    end
  end

  // A fetch of the last cycle is still in listed_sel and class_reg, so it
  // raises the bound by one instead. A protected cell leaves both counts at
  // its first fetch, and its second copy is never counted.
  wire [CLASS_W-1:0] pkt_class = pkt_voq[VOQ_W-1:PORT_W];
  wire listed_fetched = |(pkt_onehot & fetch_hit_reg);
  wire listed_empty = |(pkt_onehot & queued_empty);
  wire class_fetched = fetch_pend_reg && (fetch_class_reg == pkt_class);

  wire [COUNT_W-1:0] cells_wide = {{(COUNT_W - CELLS_W) {1'b0}}, pkt_cells};
  wire [COUNT_W-1:0] class_sel = class_reg[pkt_class*COUNT_W+:COUNT_W];
  wire [SUM_W-1:0]   voq_sum      = {{(SUM_W - COUNT_W) {1'b0}}, listed_sel} +
                                    {{(SUM_W - COUNT_W) {1'b0}}, cells_wide};
  wire [SUM_W-1:0]   class_sum    = {{(SUM_W - COUNT_W) {1'b0}}, class_sel} +
                                    {{(SUM_W - COUNT_W) {1'b0}}, cells_wide};
  wire [LEN_W-1:0] class_limit = cfg_class_thresh[pkt_class*LEN_W+:LEN_W];
  wire [SUM_W-1:0]   voq_bound    = {{(SUM_W - LEN_W) {1'b0}}, cfg_voq_thresh} +
                                    {{(SUM_W - 1) {1'b0}}, listed_fetched};
  wire [SUM_W-1:0]   class_bound  = {{(SUM_W - LEN_W) {1'b0}}, class_limit} +
                                    {{(SUM_W - 1) {1'b0}}, class_fetched};
  wire class_over = class_sum > class_bound;
  wire voq_over = voq_sum > voq_bound;
  wire admit = pkt_valid && !pkt_drop && !class_over && !voq_over;
  wire reject = pkt_valid && !admit;

  reg [`ATQ_DROP_W-1:0] reason;
  always @* begin
    if (pkt_drop) reason = pkt_reason;
    else if (class_over) reason = `ATQ_DROP_CLASS;
    else reason = `ATQ_DROP_VOQ;
  end

  // Splice onto the VOQ tail, which is read only while cells are queued
  assign link_we    = admit && !listed_empty;
  assign link_addr  = tail_sel;
  assign link_wdata = {pkt_len, pkt_head};

  // --------------------------------------------------------------------------
  // Grant side
  // --------------------------------------------------------------------------
  reg     [ADDR_W-1:0] cursor_sel;
  integer              grant_sel_voq;

  always @* begin
    cursor_sel = {ADDR_W{1'b0}};
    for (grant_sel_voq = 0; grant_sel_voq < VOQS; grant_sel_voq = grant_sel_voq + 1) begin
      cursor_sel = cursor_sel | ({ADDR_W{grant_onehot[grant_sel_voq]}} & cursor_reg[grant_sel_voq]);
    end
  end

  wire grant_more = |(grant_onehot & ungranted_more);
  wire grant_last = |(grant_onehot & left_one);
  wire grant_fill = grant_valid && !grant_more && admit && |(grant_onehot & pkt_onehot);

  wire [INDEX_W-1:0] grant_next_cells = cells_of(grant_rdata[ADDR_W+:LEN_W]);

  assign grant_ren   = grant_valid && grant_more;
  assign grant_raddr = cursor_sel;
  assign grant_addr  = cursor_sel;

  // --------------------------------------------------------------------------
  // Fetch side
  // --------------------------------------------------------------------------
  reg     [ ADDR_W-1:0] head_sel;
  reg     [  LEN_W-1:0] length_sel;
  reg     [INDEX_W-1:0] index_sel;
  integer               fetch_sel_voq;

  always @* begin
    head_sel   = {ADDR_W{1'b0}};
    length_sel = {LEN_W{1'b0}};
    index_sel  = {INDEX_W{1'b0}};
    for (fetch_sel_voq = 0; fetch_sel_voq < VOQS; fetch_sel_voq = fetch_sel_voq + 1) begin
      head_sel   = head_sel | ({ADDR_W{fetch_onehot[fetch_sel_voq]}} & head_reg[fetch_sel_voq]);
      length_sel = length_sel | ({LEN_W{fetch_onehot[fetch_sel_voq]}} & length_reg[fetch_sel_voq]);
      index_sel  = index_sel | ({INDEX_W{fetch_onehot[fetch_sel_voq]}} & index_reg[fetch_sel_voq]);
    end
  end

  wire fetch_more = |(fetch_onehot & queued_more);
  wire [INDEX_W-1:0] fetch_cells = cells_of(fetch_len);
  wire fetch_last = fetch_index == fetch_cells - 1'b1;
  wire [INDEX_W-1:0] fetch_step = fetch_last ? {INDEX_W{1'b0}} : fetch_index + 1'b1;
  wire fetch_fill = fetch_valid && !fetch_more && admit && |(fetch_onehot & pkt_onehot);

  assign fetch_addr  = head_sel;
  assign fetch_len   = length_sel;
  assign fetch_index = index_sel;
  assign fetch_ren   = fetch_valid && fetch_more;
  assign fetch_raddr = fetch_addr;

  // --------------------------------------------------------------------------
  // Flush of queued cells
  // --------------------------------------------------------------------------
  // An egress flush cuts every ungranted cell of its VOQs. An ingress flush
  // cuts a VOQ once its cursor is at a packet start, so a packet already in
  // progress is granted to its end first. A VOQ is hidden from the scheduler
  // for a few cycles before its cut, so that no grant can be in flight.
  wire [PORTS-1:0] out_flush_wide = {{(PORTS - N_PORTS) {1'b0}}, cfg_out_flush};
  wire [ VOQS-1:0] has_ungranted = pending_reg;
  wire [ VOQS-1:0] out_flush_voq;

  // The scheduler registers its grant, so a grant arrives here one cycle
  // after its pick. The flush sequence sees the start and pending flags with
  // the arriving grant already in them, as it did when the grant came in the
  // pick cycle. Otherwise a flush that starts in the pick cycle would hide or
  // cut a VOQ by its state from before the grant. The scheduler never reads
  // these flags in the cycle after a pick, so voq_pending keeps the plain
  // registers and stays clear of the grant input.
  wire [ VOQS-1:0] grant_now = grant_valid ? grant_onehot : {VOQS{1'b0}};
  wire [ VOQS-1:0] start_seen = (start_reg & ~grant_now) | (left_one & grant_now);
  wire [ VOQS-1:0] ungranted_seen = has_ungranted & ~(grant_now & ~ungranted_more);

  genvar flag_voq;
  generate
    for (flag_voq = 0; flag_voq < VOQS; flag_voq = flag_voq + 1) begin : g_flush_flags
      assign out_flush_voq[flag_voq] = out_flush_wide[flag_voq%PORTS];
    end
  endgenerate

  wire    [ VOQS-1:0] in_hold = in_pend_reg & start_reg;
  wire    [ VOQS-1:0] cut_want = ungranted_seen & (out_flush_voq | (in_pend_reg & start_seen));

  // Lowest VOQ that wants a cut
  reg     [VOQ_W-1:0] cut_pick;
  integer             pick_voq;
  always @* begin
    cut_pick = {VOQ_W{1'b0}};
    for (pick_voq = VOQS - 1; pick_voq >= 0; pick_voq = pick_voq - 1) begin
      if (cut_want[pick_voq]) cut_pick = pick_voq[VOQ_W-1:0];
    end
  end

  // A grant of the last cycle is still being applied to its VOQ
  wire [VOQS-1:0] flush_onehot = onehot_of(flush_voq_reg);
  wire [COUNT_W-1:0] flush_ungranted = ungranted_reg[flush_voq_reg];
  wire [CLASS_W-1:0] flush_class = flush_voq_reg[VOQ_W-1:PORT_W];
  wire               flush_blocked   = pkt_valid || seg_link_we ||
                                       (grant_valid && (grant_voq == flush_voq_reg)) ||
                                       (grant_pend_reg && (grant_wait_voq_reg == flush_voq_reg));
  wire flush_cut = (cut_state_reg == CUT_ACT) && !flush_blocked && cut_want[flush_voq_reg];
  wire [VOQS-1:0] hide_onehot = onehot_of(flush_voq_next);
  wire [VOQS-1:0] hide_next = {VOQS{cut_state_next != CUT_IDLE}} & hide_onehot;
  wire in_flush_start = cfg_in_flush && !flush_level_reg && !in_flush_reg;

  always @* begin
    cut_state_next  = cut_state_reg;
    flush_voq_next  = flush_voq_reg;
    flush_wait_next = flush_wait_reg;
    case (cut_state_reg)
      CUT_IDLE: begin
        if (cut_want != {VOQS{1'b0}}) begin
          cut_state_next  = CUT_HIDE;
          flush_voq_next  = cut_pick;
          flush_wait_next = HIDE_CYCLES;
        end
      end
      CUT_HIDE: begin
        flush_wait_next = flush_wait_reg - 1'b1;
        if (flush_wait_reg == 2'd1) cut_state_next = CUT_ACT;
      end
      default: begin
        if (!flush_blocked || !cut_want[flush_voq_reg]) cut_state_next = CUT_IDLE;
      end
    endcase
  end

  // Ingress flush: every VOQ is pending until it holds no ungranted cell
  always @* begin
    in_flush_next   = in_flush_reg;
    in_pend_next    = in_pend_reg & ungranted_seen;
    flush_done_next = 1'b0;
    if (pkt_valid) in_pend_next[pkt_voq] = in_pend_reg[pkt_voq];
    if (in_flush_start) begin
      in_flush_next = 1'b1;
      in_pend_next  = {VOQS{1'b1}};
    end else if (in_flush_reg && (in_pend_reg == {VOQS{1'b0}})) begin
      in_flush_next   = 1'b0;
      flush_done_next = 1'b1;
    end
  end

  // One flush event per discarded cell
  always @* begin
    flush_cells_next = flush_cells_reg;
    if (flush_cells_reg != {COUNT_W{1'b0}}) flush_cells_next = flush_cells_reg - 1'b1;
    if (flush_cut) flush_cells_next = flush_cells_next + flush_ungranted;
  end

  assign flush_busy     = in_flush_reg;
  assign in_flush_done  = flush_done_reg;
  assign ing_flush_busy = ing_flush_busy_reg;

  // --------------------------------------------------------------------------
  // Free list releases
  // --------------------------------------------------------------------------
  assign chain_valid    = (reject && (pkt_cells != {CELLS_W{1'b0}})) || flush_cut;
  assign chain_head     = flush_cut ? cursor_reg[flush_voq_reg] : pkt_head;
  assign chain_tail     = flush_cut ? tail_reg[flush_voq_reg] : pkt_tail;
  assign chain_cells    = flush_cut ? flush_ungranted : cells_wide;

  // --------------------------------------------------------------------------
  // Per-VOQ next state
  // --------------------------------------------------------------------------
  // The start and pending flags follow a grant at once, because the scheduler
  // reads them for its next pick. Counts, cursor and head follow one cycle
  // later from registered one-hot selects. A packet admitted in the cycle of
  // a grant or fetch that empties its VOQ is linked in then from fill_*_reg.
  integer voq;
  integer cls;
  reg     hit_admit;
  reg     hit_grant;
  reg     hit_cut;

  always @* begin
    start_next   = start_reg;
    pending_next = pending_reg;
    class_next   = class_reg;

    for (voq = 0; voq < VOQS; voq = voq + 1) begin
      tail_next[voq]    = tail_reg[voq];
      cursor_next[voq]  = cursor_reg[voq];
      granted_next[voq] = granted_reg[voq];
      left_next[voq]    = left_reg[voq];
      head_next[voq]    = head_reg[voq];
      length_next[voq]  = length_reg[voq];
      index_next[voq]   = index_reg[voq];

      hit_admit         = admit && pkt_onehot[voq];
      hit_grant         = grant_valid && grant_onehot[voq];
      hit_cut           = flush_cut && flush_onehot[voq];

      // Counts
      if (hit_admit) begin
        queued_next[voq]    = queued_now[voq] + cells_wide;
        ungranted_next[voq] = ungranted_now[voq] + cells_wide;
      end else if (hit_cut) begin
        queued_next[voq]    = queued_now[voq] - ungranted_now[voq];
        ungranted_next[voq] = {COUNT_W{1'b0}};
      end else begin
        queued_next[voq]    = queued_now[voq];
        ungranted_next[voq] = ungranted_now[voq];
      end
      pending_next[voq] = hit_admit ||
          (!hit_cut && (ungranted_more[voq] || (ungranted_one[voq] && !hit_grant)));

      // Tail
      if (hit_admit) tail_next[voq] = pkt_tail;
      else if (hit_cut) tail_next[voq] = granted_reg[voq];

      // Grant cursor
      if (hit_grant) start_next[voq] = left_one[voq];
      if (grant_hit_reg[voq]) begin
        granted_next[voq] = cursor_reg[voq];
        if (!grant_last_reg) left_next[voq] = left_reg[voq] - 1'b1;
        if (grant_wait_reg) begin
          cursor_next[voq] = grant_rdata[ADDR_W-1:0];
          if (grant_last_reg) left_next[voq] = grant_next_cells;
        end
        if (grant_fill_reg) begin
          cursor_next[voq] = fill_head_reg;
          left_next[voq]   = fill_cells_reg;
        end
      end
      if (hit_admit && ungranted_empty[voq]) begin
        cursor_next[voq] = pkt_head;
        left_next[voq]   = pkt_cells[INDEX_W-1:0];
        start_next[voq]  = 1'b1;
      end

      // Fetch head
      if (fetch_hit_reg[voq]) begin
        index_next[voq] = fetch_step_reg;
        if (fetch_wait_reg) begin
          head_next[voq] = fetch_rdata[ADDR_W-1:0];
          if (fetch_last_reg) length_next[voq] = fetch_rdata[ADDR_W+:LEN_W];
        end
        if (fetch_fill_reg) begin
          head_next[voq]   = fill_head_reg;
          length_next[voq] = fill_len_reg;
        end
      end
      if (hit_admit && queued_empty[voq]) begin
        head_next[voq]   = pkt_head;
        length_next[voq] = pkt_len;
        index_next[voq]  = {INDEX_W{1'b0}};
      end
    end

    // Class counts
    for (cls = 0; cls < CLASSES; cls = cls + 1) begin
      class_next[cls*COUNT_W+:COUNT_W] = class_reg[cls*COUNT_W+:COUNT_W] +
          ((admit && (pkt_class == cls[CLASS_W-1:0])) ? cells_wide : {COUNT_W{1'b0}}) -
          {{(COUNT_W - 1) {1'b0}}, fetch_pend_reg && (fetch_class_reg == cls[CLASS_W-1:0])} -
          ((flush_cut && (flush_class == cls[CLASS_W-1:0])) ? flush_ungranted : {COUNT_W{1'b0}});
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  always @* begin
    ev_admit_next = {CLASSES{1'b0}};
    ev_drop_next  = {DROPS{1'b0}};
    if (admit) ev_admit_next[pkt_class] = 1'b1;
    if (reject) ev_drop_next[reason] = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  integer entry;

  always @(posedge clk) begin
    if (rst) begin
      for (entry = 0; entry < VOQS; entry = entry + 1) begin
        queued_reg[entry]    <= {COUNT_W{1'b0}};
        ungranted_reg[entry] <= {COUNT_W{1'b0}};
        left_reg[entry]      <= {INDEX_W{1'b0}};
        index_reg[entry]     <= {INDEX_W{1'b0}};
      end
      start_reg          <= {VOQS{1'b0}};
      pending_reg        <= {VOQS{1'b0}};
      class_reg          <= {(CLASSES * COUNT_W) {1'b0}};
      grant_hit_reg      <= {VOQS{1'b0}};
      grant_pend_reg     <= 1'b0;
      grant_wait_reg     <= 1'b0;
      grant_fill_reg     <= 1'b0;
      fetch_hit_reg      <= {VOQS{1'b0}};
      fetch_pend_reg     <= 1'b0;
      fetch_wait_reg     <= 1'b0;
      fetch_fill_reg     <= 1'b0;
      cut_state_reg      <= CUT_IDLE;
      flush_voq_reg      <= {VOQ_W{1'b0}};
      hide_reg           <= {VOQS{1'b0}};
      flush_wait_reg     <= 2'd0;
      flush_level_reg    <= 1'b0;
      in_flush_reg       <= 1'b0;
      in_pend_reg        <= {VOQS{1'b0}};
      flush_done_reg     <= 1'b0;
      flush_cells_reg    <= {COUNT_W{1'b0}};
      ing_flush_busy_reg <= 1'b0;
      ev_admit_reg       <= {CLASSES{1'b0}};
      ev_drop_reg        <= {DROPS{1'b0}};
      ev_rx_reg          <= 1'b0;
    end else begin
      for (entry = 0; entry < VOQS; entry = entry + 1) begin
        queued_reg[entry]    <= queued_next[entry];
        ungranted_reg[entry] <= ungranted_next[entry];
        left_reg[entry]      <= left_next[entry];
        index_reg[entry]     <= index_next[entry];
      end
      start_reg          <= start_next;
      pending_reg        <= pending_next;
      class_reg          <= class_next;
      grant_hit_reg      <= grant_valid ? grant_onehot : {VOQS{1'b0}};
      grant_pend_reg     <= grant_valid;
      grant_wait_reg     <= grant_ren;
      grant_fill_reg     <= grant_fill;
      fetch_hit_reg      <= fetch_valid ? fetch_onehot : {VOQS{1'b0}};
      fetch_pend_reg     <= fetch_valid;
      fetch_wait_reg     <= fetch_ren;
      fetch_fill_reg     <= fetch_fill;
      cut_state_reg      <= cut_state_next;
      flush_voq_reg      <= flush_voq_next;
      hide_reg           <= hide_next;
      flush_wait_reg     <= flush_wait_next;
      flush_level_reg    <= cfg_in_flush;
      in_flush_reg       <= in_flush_next;
      in_pend_reg        <= in_pend_next;
      flush_done_reg     <= flush_done_next;
      flush_cells_reg    <= flush_cells_next;
      ing_flush_busy_reg <= |(ungranted_seen & out_flush_voq);
      ev_admit_reg       <= ev_admit_next;
      ev_drop_reg        <= ev_drop_next;
      ev_rx_reg          <= pkt_valid;
    end
  end

  // List pointers and lengths are qualified by the counts
  always @(posedge clk) begin
    for (entry = 0; entry < VOQS; entry = entry + 1) begin
      tail_reg[entry]    <= tail_next[entry];
      cursor_reg[entry]  <= cursor_next[entry];
      granted_reg[entry] <= granted_next[entry];
      head_reg[entry]    <= head_next[entry];
      length_reg[entry]  <= length_next[entry];
    end
    grant_wait_voq_reg <= grant_voq;
    grant_last_reg     <= grant_last;
    fetch_class_reg    <= fetch_voq[VOQ_W-1:PORT_W];
    fetch_last_reg     <= fetch_last;
    fetch_step_reg     <= fetch_step;
    fill_head_reg      <= pkt_head;
    fill_len_reg       <= pkt_len;
    fill_cells_reg     <= pkt_cells[INDEX_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  genvar out_voq;
  generate
    for (out_voq = 0; out_voq < VOQS; out_voq = out_voq + 1) begin : g_status
      // The egress flush mask is left to the scheduler, which takes the same
      // flush input, and the hidden VOQ is kept decoded, so that the pending
      // flags leave from registers
      assign voq_pending[out_voq] = has_ungranted[out_voq] && !in_hold[out_voq] &&
                                    !hide_reg[out_voq];
      // The last-cell flag has no flush mask, because the scheduler reads it
      // for a grant that a flush may hide in the same cycle
      assign voq_head_last[out_voq] = has_ungranted[out_voq] && left_one[out_voq];
      assign queued_flat[out_voq*COUNT_W+:COUNT_W] = queued_now[out_voq];
      assign ungranted_flat[out_voq*COUNT_W+:COUNT_W] = ungranted_now[out_voq];
    end
  endgenerate

  genvar out_class;
  generate
    for (out_class = 0; out_class < CLASSES; out_class = out_class + 1) begin : g_class_status
      assign class_flat[out_class*COUNT_W+:COUNT_W] = class_reg[out_class*COUNT_W+:COUNT_W] -
          {{(COUNT_W - 1) {1'b0}}, fetch_pend_reg && (fetch_class_reg == out_class)};
    end
  endgenerate

  assign ev_admit = ev_admit_reg;
  assign ev_drop  = ev_drop_reg;
  assign ev_rx    = ev_rx_reg;
  assign ev_flush = flush_cells_reg != {COUNT_W{1'b0}};

endmodule
