// ============================================================================
// atq_ing_voq.v : ingress VOQ lists, admission and flush
// ============================================================================
`include "atq_defs.vh"

module atq_ing_voq #(
    parameter N_PORTS = 16,
    parameter ADDR_W  = 10,
    parameter LINK_W  = 21,
    parameter KEPT_W  = 5
) (
    input wire clk,
    input wire rst,

    // Packet descriptor from segmentation
    input wire                   pkt_valid,
    input wire [ `ATQ_VOQ_W-1:0] pkt_voq,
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

    // Kept cells, counted as queued until freed
    input wire [`ATQ_MAX_PORTS*KEPT_W-1:0] kept_voq_flat,
    input wire [                 ADDR_W:0] kept_class,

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
    output wire [`ATQ_VOQS*(ADDR_W+1)-1:0] queued_flat,
    output wire [`ATQ_VOQS*(ADDR_W+1)-1:0] ungranted_flat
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
  // Per-VOQ state
  // --------------------------------------------------------------------------
  reg [COUNT_W-1:0] queued_reg[0:VOQS-1];
  reg [COUNT_W-1:0] queued_next[0:VOQS-1];
  reg [COUNT_W-1:0] ungranted_reg[0:VOQS-1];
  reg [COUNT_W-1:0] ungranted_next[0:VOQS-1];
  reg [ADDR_W-1:0] tail_reg[0:VOQS-1];
  reg [ADDR_W-1:0] tail_next[0:VOQS-1];
  reg [ADDR_W-1:0] cursor_reg[0:VOQS-1];
  reg [ADDR_W-1:0] cursor_next[0:VOQS-1];
  reg [ADDR_W-1:0] granted_reg[0:VOQS-1];
  reg [ADDR_W-1:0] granted_next[0:VOQS-1];
  reg [INDEX_W-1:0] left_reg[0:VOQS-1];
  reg [INDEX_W-1:0] left_next[0:VOQS-1];
  reg [VOQS-1:0] start_reg;
  reg [VOQS-1:0] start_next;
  reg [ADDR_W-1:0] head_reg[0:VOQS-1];
  reg [ADDR_W-1:0] head_next[0:VOQS-1];
  reg [LEN_W-1:0] length_reg[0:VOQS-1];
  reg [LEN_W-1:0] length_next[0:VOQS-1];
  reg [INDEX_W-1:0] index_reg[0:VOQS-1];
  reg [INDEX_W-1:0] index_next[0:VOQS-1];
  reg [CLASSES*COUNT_W-1:0] class_reg;
  reg [CLASSES*COUNT_W-1:0] class_next;

  // Link reads in flight
  reg grant_wait_reg;
  reg [VOQ_W-1:0] grant_wait_voq_reg;
  reg grant_wait_last_reg;
  reg fetch_wait_reg;
  reg [VOQ_W-1:0] fetch_wait_voq_reg;
  reg fetch_wait_last_reg;

  // Flush
  reg [1:0] cut_state_reg;
  reg [1:0] cut_state_next;
  reg [VOQ_W-1:0] flush_voq_reg;
  reg [VOQ_W-1:0] flush_voq_next;
  reg [1:0] flush_wait_reg;
  reg [1:0] flush_wait_next;
  reg flush_level_reg;
  reg in_flush_reg;
  reg in_flush_next;
  reg [VOQS-1:0] in_pend_reg;
  reg [VOQS-1:0] in_pend_next;
  reg flush_done_reg;
  reg flush_done_next;
  reg [COUNT_W-1:0] flush_cells_reg;
  reg [COUNT_W-1:0] flush_cells_next;
  reg ing_flush_busy_reg;

  // Events
  reg [CLASSES-1:0] ev_admit_reg;
  reg [CLASSES-1:0] ev_admit_next;
  reg [DROPS-1:0] ev_drop_reg;
  reg [DROPS-1:0] ev_drop_next;
  reg ev_rx_reg;

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  wire [CLASS_W-1:0] pkt_class = pkt_voq[VOQ_W-1:PORT_W];
  wire [COUNT_W-1:0] cells_wide = {{(COUNT_W - CELLS_W) {1'b0}}, pkt_cells};
  wire [COUNT_W-1:0] listed_sel = queued_reg[pkt_voq];
  wire pkt_prot = pkt_class == `ATQ_PROT_CLASS;
  wire [KEPT_W-1:0] kept_sel = pkt_prot ? kept_voq_flat[pkt_voq[PORT_W-1:0]*KEPT_W+:KEPT_W] :
                                          {KEPT_W{1'b0}};
  wire [COUNT_W-1:0] voq_sel = listed_sel + {{(COUNT_W - KEPT_W) {1'b0}}, kept_sel};
  wire [COUNT_W-1:0] class_sel = class_reg[pkt_class*COUNT_W+:COUNT_W] +
                                 (pkt_prot ? kept_class : {COUNT_W{1'b0}});
  wire [SUM_W-1:0]   voq_sum      = {{(SUM_W - COUNT_W) {1'b0}}, voq_sel} +
                                    {{(SUM_W - COUNT_W) {1'b0}}, cells_wide};
  wire [SUM_W-1:0]   class_sum    = {{(SUM_W - COUNT_W) {1'b0}}, class_sel} +
                                    {{(SUM_W - COUNT_W) {1'b0}}, cells_wide};
  wire [LEN_W-1:0] class_limit = cfg_class_thresh[pkt_class*LEN_W+:LEN_W];
  wire class_over = class_sum > {{(SUM_W - LEN_W) {1'b0}}, class_limit};
  wire voq_over = voq_sum > {{(SUM_W - LEN_W) {1'b0}}, cfg_voq_thresh};
  wire admit = pkt_valid && !pkt_drop && !class_over && !voq_over;
  wire reject = pkt_valid && !admit;

  reg [`ATQ_DROP_W-1:0] reason;
  always @* begin
    if (pkt_drop) reason = pkt_reason;
    else if (class_over) reason = `ATQ_DROP_CLASS;
    else reason = `ATQ_DROP_VOQ;
  end

  // Splice onto the VOQ tail, which is read only while cells are queued
  assign link_we    = admit && (listed_sel != {COUNT_W{1'b0}});
  assign link_addr  = tail_reg[pkt_voq];
  assign link_wdata = {pkt_len, pkt_head};

  // --------------------------------------------------------------------------
  // Grant side
  // --------------------------------------------------------------------------
  wire [COUNT_W-1:0] grant_ungranted = ungranted_reg[grant_voq];
  wire               grant_more = grant_ungranted > ONE;
  wire               grant_last = left_reg[grant_voq] == 1;

  wire [INDEX_W-1:0] grant_next_cells = cells_of(grant_rdata[ADDR_W+:LEN_W]);

  assign grant_ren   = grant_valid && grant_more;
  assign grant_raddr = cursor_reg[grant_voq];
  assign grant_addr  = grant_raddr;

  // --------------------------------------------------------------------------
  // Fetch side
  // --------------------------------------------------------------------------
  wire [COUNT_W-1:0] fetch_queued = queued_reg[fetch_voq];
  wire fetch_more = fetch_queued > ONE;
  wire [INDEX_W-1:0] fetch_cells = cells_of(fetch_len);
  wire fetch_last = fetch_index == fetch_cells - 1'b1;

  assign fetch_addr  = head_reg[fetch_voq];
  assign fetch_len   = length_reg[fetch_voq];
  assign fetch_index = index_reg[fetch_voq];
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
  wire [ VOQS-1:0] has_ungranted;
  wire [ VOQS-1:0] out_flush_voq;

  genvar flag_voq;
  generate
    for (flag_voq = 0; flag_voq < VOQS; flag_voq = flag_voq + 1) begin : g_flush_flags
      assign has_ungranted[flag_voq] = ungranted_reg[flag_voq] != {COUNT_W{1'b0}};
      assign out_flush_voq[flag_voq] = out_flush_wide[flag_voq%PORTS];
    end
  endgenerate

  wire [VOQS-1:0] in_hold = in_pend_reg & start_reg;
  wire [VOQS-1:0] cut_want = has_ungranted & (out_flush_voq | in_hold);

  // Lowest VOQ that wants a cut
  reg [VOQ_W-1:0] cut_pick;
  integer pick_voq;
  always @* begin
    cut_pick = {VOQ_W{1'b0}};
    for (pick_voq = VOQS - 1; pick_voq >= 0; pick_voq = pick_voq - 1) begin
      if (cut_want[pick_voq]) cut_pick = pick_voq[VOQ_W-1:0];
    end
  end

  wire [COUNT_W-1:0] flush_ungranted = ungranted_reg[flush_voq_reg];
  wire [CLASS_W-1:0] flush_class = flush_voq_reg[VOQ_W-1:PORT_W];
  wire               flush_blocked   = pkt_valid || seg_link_we ||
                                       (grant_valid && (grant_voq == flush_voq_reg)) ||
                                       (grant_wait_reg && (grant_wait_voq_reg == flush_voq_reg));
  wire flush_cut = (cut_state_reg == CUT_ACT) && !flush_blocked && cut_want[flush_voq_reg];
  wire flush_hiding = cut_state_reg != CUT_IDLE;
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
    in_pend_next    = in_pend_reg & has_ungranted;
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
  integer               voq;
  integer               cls;
  reg                   hit_admit;
  reg                   hit_grant;
  reg                   hit_fetch;
  reg                   hit_cut;
  reg     [COUNT_W-1:0] queued_now;
  reg     [COUNT_W-1:0] ungranted_now;
  reg     [COUNT_W-1:0] ungranted_left;
  reg     [COUNT_W-1:0] queued_left;

  always @* begin
    start_next = start_reg;
    class_next = class_reg;

    for (voq = 0; voq < VOQS; voq = voq + 1) begin
      tail_next[voq] = tail_reg[voq];
      cursor_next[voq] = cursor_reg[voq];
      granted_next[voq] = granted_reg[voq];
      left_next[voq] = left_reg[voq];
      head_next[voq] = head_reg[voq];
      length_next[voq] = length_reg[voq];
      index_next[voq] = index_reg[voq];

      hit_admit = admit && (pkt_voq == voq[VOQ_W-1:0]);
      hit_grant = grant_valid && (grant_voq == voq[VOQ_W-1:0]);
      hit_fetch = fetch_valid && (fetch_voq == voq[VOQ_W-1:0]);
      hit_cut = flush_cut && (flush_voq_reg == voq[VOQ_W-1:0]);
      queued_now = queued_reg[voq];
      ungranted_now = ungranted_reg[voq];
      ungranted_left = ungranted_now - {{(COUNT_W - 1) {1'b0}}, hit_grant};
      queued_left = queued_now - {{(COUNT_W - 1) {1'b0}}, hit_fetch};

      // Counts
      queued_next[voq] = queued_left +
          (hit_admit ? cells_wide : {COUNT_W{1'b0}}) -
          (hit_cut ? ungranted_now : {COUNT_W{1'b0}});
      ungranted_next[voq] = hit_cut ? {COUNT_W{1'b0}} :
          ungranted_left + (hit_admit ? cells_wide : {COUNT_W{1'b0}});

      // Tail
      if (hit_admit) tail_next[voq] = pkt_tail;
      else if (hit_cut) tail_next[voq] = granted_reg[voq];

      // Grant cursor
      if (hit_grant) begin
        granted_next[voq] = cursor_reg[voq];
        if (left_reg[voq] == 1) begin
          start_next[voq] = 1'b1;
        end else begin
          start_next[voq] = 1'b0;
          left_next[voq]  = left_reg[voq] - 1'b1;
        end
      end
      if (grant_wait_reg && (grant_wait_voq_reg == voq[VOQ_W-1:0])) begin
        cursor_next[voq] = grant_rdata[ADDR_W-1:0];
        if (grant_wait_last_reg) left_next[voq] = grant_next_cells;
      end
      if (hit_admit && (ungranted_left == {COUNT_W{1'b0}})) begin
        cursor_next[voq] = pkt_head;
        left_next[voq]   = pkt_cells[INDEX_W-1:0];
        start_next[voq]  = 1'b1;
      end

      // Fetch head
      if (hit_fetch) begin
        index_next[voq] = fetch_last ? {INDEX_W{1'b0}} : fetch_index + 1'b1;
      end
      if (fetch_wait_reg && (fetch_wait_voq_reg == voq[VOQ_W-1:0])) begin
        head_next[voq] = fetch_rdata[ADDR_W-1:0];
        if (fetch_wait_last_reg) length_next[voq] = fetch_rdata[ADDR_W+:LEN_W];
      end
      if (hit_admit && (queued_left == {COUNT_W{1'b0}})) begin
        head_next[voq]   = pkt_head;
        length_next[voq] = pkt_len;
        index_next[voq]  = {INDEX_W{1'b0}};
      end
    end

    // Class counts
    for (cls = 0; cls < CLASSES; cls = cls + 1) begin
      class_next[cls*COUNT_W+:COUNT_W] = class_reg[cls*COUNT_W+:COUNT_W] +
          ((admit && (pkt_class == cls[CLASS_W-1:0])) ? cells_wide : {COUNT_W{1'b0}}) -
          {{(COUNT_W - 1) {1'b0}}, fetch_valid && (fetch_voq[VOQ_W-1:PORT_W] == cls[CLASS_W-1:0])} -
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
      class_reg          <= {(CLASSES * COUNT_W) {1'b0}};
      grant_wait_reg     <= 1'b0;
      fetch_wait_reg     <= 1'b0;
      cut_state_reg      <= CUT_IDLE;
      flush_voq_reg      <= {VOQ_W{1'b0}};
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
      class_reg          <= class_next;
      grant_wait_reg     <= grant_ren;
      fetch_wait_reg     <= fetch_ren;
      cut_state_reg      <= cut_state_next;
      flush_voq_reg      <= flush_voq_next;
      flush_wait_reg     <= flush_wait_next;
      flush_level_reg    <= cfg_in_flush;
      in_flush_reg       <= in_flush_next;
      in_pend_reg        <= in_pend_next;
      flush_done_reg     <= flush_done_next;
      flush_cells_reg    <= flush_cells_next;
      ing_flush_busy_reg <= |(has_ungranted & out_flush_voq);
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
    grant_wait_voq_reg  <= grant_voq;
    grant_wait_last_reg <= grant_last;
    fetch_wait_voq_reg  <= fetch_voq;
    fetch_wait_last_reg <= fetch_last;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  genvar out_voq;
  generate
    for (out_voq = 0; out_voq < VOQS; out_voq = out_voq + 1) begin : g_status
      assign voq_pending[out_voq] = has_ungranted[out_voq] && !in_hold[out_voq] &&
                                    !out_flush_voq[out_voq] &&
                                    !(flush_hiding && (flush_voq_reg == out_voq));
      assign voq_head_last[out_voq] = voq_pending[out_voq] && (left_reg[out_voq] == 1);
      assign queued_flat[out_voq*COUNT_W+:COUNT_W] = queued_reg[out_voq];
      assign ungranted_flat[out_voq*COUNT_W+:COUNT_W] = ungranted_reg[out_voq];
    end
  endgenerate

  assign ev_admit = ev_admit_reg;
  assign ev_drop  = ev_drop_reg;
  assign ev_rx    = ev_rx_reg;
  assign ev_flush = flush_cells_reg != {COUNT_W{1'b0}};

endmodule
