// ============================================================================
// atq_ing_voq.v : ingress VOQ lists, admission and flush
// ============================================================================
`include "atq_defs.vh"

module atq_ing_voq #(
    parameter ADDR_W = 10,
    parameter LINK_W = 21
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
    output wire                    flush_busy,
    output wire                    in_flush_done,

    // Scheduler
    output wire [ `ATQ_VOQS-1:0] voq_pending,
    output wire [ `ATQ_VOQS-1:0] voq_head_last,
    input  wire                  grant_valid,
    input  wire [`ATQ_VOQ_W-1:0] grant_voq,

    // Fetch
    input wire                  fetch_valid,
    input wire [`ATQ_VOQ_W-1:0] fetch_voq,

    // Buffer read request, the cycle after the fetch
    output wire                    read_valid,
    output wire [      ADDR_W-1:0] read_addr,
    output wire                    read_first,
    output wire                    read_last,
    output wire [`ATQ_INDEX_W-1:0] read_index,
    output wire [`ATQ_BYTES_W-1:0] read_bytes,
    output wire [  `ATQ_LEN_W-1:0] read_len,

    // Free list
    output wire              chain_valid,
    output wire [ADDR_W-1:0] chain_head,
    output wire [ADDR_W-1:0] chain_tail,
    output wire [  ADDR_W:0] chain_cells,
    output wire              cell_free_valid,
    output wire [ADDR_W-1:0] cell_free_addr,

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
  localparam BYTES_W = `ATQ_BYTES_W;
  localparam CELLS_W = `ATQ_INDEX_W + 1;
  localparam DROPS = 9;
  localparam SUM_W = ((COUNT_W > LEN_W) ? COUNT_W : LEN_W) + 1;
  localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [VOQ_W-1:0] LAST_VOQ = {VOQ_W{1'b1}};

  // Flush states
  localparam [1:0] FL_IDLE = 2'd0;
  localparam [1:0] FL_SCAN = 2'd1;
  localparam [1:0] FL_HIDE = 2'd2;
  localparam [1:0] FL_ACT = 2'd3;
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

  // Read request
  reg read_valid_reg;
  reg [ADDR_W-1:0] read_addr_reg;
  reg read_first_reg;
  reg read_last_reg;
  reg [INDEX_W-1:0] read_index_reg;
  reg [BYTES_W-1:0] read_bytes_reg;
  reg [LEN_W-1:0] read_len_reg;

  // Flush
  reg [1:0] flush_state_reg;
  reg [1:0] flush_state_next;
  reg [VOQ_W-1:0] flush_voq_reg;
  reg [VOQ_W-1:0] flush_voq_next;
  reg [1:0] flush_wait_reg;
  reg [1:0] flush_wait_next;
  reg flush_level_reg;
  reg flush_done_reg;
  reg flush_done_next;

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
  wire [COUNT_W-1:0] voq_sel = queued_reg[pkt_voq];
  wire [COUNT_W-1:0] class_sel = class_reg[pkt_class*COUNT_W+:COUNT_W];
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
  assign link_we    = admit && (voq_sel != {COUNT_W{1'b0}});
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

  // --------------------------------------------------------------------------
  // Fetch side
  // --------------------------------------------------------------------------
  wire [COUNT_W-1:0] fetch_queued = queued_reg[fetch_voq];
  wire fetch_more = fetch_queued > ONE;
  wire [ADDR_W-1:0] fetch_addr = head_reg[fetch_voq];
  wire [LEN_W-1:0] fetch_len = length_reg[fetch_voq];
  wire [INDEX_W-1:0] fetch_index = index_reg[fetch_voq];
  wire [INDEX_W-1:0] fetch_cells = cells_of(fetch_len);
  wire fetch_last = fetch_index == fetch_cells - 1'b1;
  wire [BYTES_W-1:0] fetch_bytes  = (fetch_last && (fetch_len[5:0] != 6'd0)) ?
                                    {1'b0, fetch_len[5:0]} : 7'd64;

  assign fetch_ren       = fetch_valid && fetch_more;
  assign fetch_raddr     = fetch_addr;
  assign cell_free_valid = fetch_valid;
  assign cell_free_addr  = fetch_addr;

  // --------------------------------------------------------------------------
  // Flush of queued packets
  // --------------------------------------------------------------------------
  // A VOQ is hidden from the scheduler for a few cycles before its
  // unstarted packets are cut off, so that no grant can be in flight for it.
  wire [COUNT_W-1:0] flush_ungranted = ungranted_reg[flush_voq_reg];
  wire flush_start = start_reg[flush_voq_reg];
  wire [CLASS_W-1:0] flush_class = flush_voq_reg[VOQ_W-1:PORT_W];
  wire               flush_blocked   = pkt_valid || seg_link_we ||
                                       (grant_valid && (grant_voq == flush_voq_reg)) ||
                                       (grant_wait_reg && (grant_wait_voq_reg == flush_voq_reg));
  wire               flush_cut       = (flush_state_reg == FL_ACT) && !flush_blocked &&
                                       (flush_ungranted != {COUNT_W{1'b0}}) && flush_start;
  wire flush_hiding = (flush_state_reg == FL_HIDE) || (flush_state_reg == FL_ACT);

  always @* begin
    flush_state_next = flush_state_reg;
    flush_voq_next   = flush_voq_reg;
    flush_wait_next  = flush_wait_reg;
    flush_done_next  = 1'b0;
    case (flush_state_reg)
      FL_IDLE: begin
        if (cfg_in_flush && !flush_level_reg) begin
          flush_state_next = FL_SCAN;
          flush_voq_next   = {VOQ_W{1'b0}};
        end
      end
      FL_SCAN: begin
        if (flush_ungranted != {COUNT_W{1'b0}}) begin
          flush_state_next = FL_HIDE;
          flush_wait_next  = HIDE_CYCLES;
        end else if (flush_voq_reg == LAST_VOQ) begin
          flush_state_next = FL_IDLE;
          flush_done_next  = 1'b1;
        end else begin
          flush_voq_next = flush_voq_reg + 1'b1;
        end
      end
      FL_HIDE: begin
        flush_wait_next = flush_wait_reg - 1'b1;
        if (flush_wait_reg == 2'd1) flush_state_next = FL_ACT;
      end
      default: begin
        if (!flush_blocked) begin
          if (flush_voq_reg == LAST_VOQ) begin
            flush_state_next = FL_IDLE;
            flush_done_next  = 1'b1;
          end else begin
            flush_state_next = FL_SCAN;
            flush_voq_next   = flush_voq_reg + 1'b1;
          end
        end
      end
    endcase
  end

  assign flush_busy    = flush_state_reg != FL_IDLE;
  assign in_flush_done = flush_done_reg;

  // --------------------------------------------------------------------------
  // Free list releases
  // --------------------------------------------------------------------------
  assign chain_valid   = (reject && (pkt_cells != {CELLS_W{1'b0}})) || flush_cut;
  assign chain_head    = flush_cut ? cursor_reg[flush_voq_reg] : pkt_head;
  assign chain_tail    = flush_cut ? tail_reg[flush_voq_reg] : pkt_tail;
  assign chain_cells   = flush_cut ? flush_ungranted : cells_wide;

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
      start_reg       <= {VOQS{1'b0}};
      class_reg       <= {(CLASSES * COUNT_W) {1'b0}};
      grant_wait_reg  <= 1'b0;
      fetch_wait_reg  <= 1'b0;
      read_valid_reg  <= 1'b0;
      flush_state_reg <= FL_IDLE;
      flush_voq_reg   <= {VOQ_W{1'b0}};
      flush_wait_reg  <= 2'd0;
      flush_level_reg <= 1'b0;
      flush_done_reg  <= 1'b0;
      ev_admit_reg    <= {CLASSES{1'b0}};
      ev_drop_reg     <= {DROPS{1'b0}};
      ev_rx_reg       <= 1'b0;
    end else begin
      for (entry = 0; entry < VOQS; entry = entry + 1) begin
        queued_reg[entry]    <= queued_next[entry];
        ungranted_reg[entry] <= ungranted_next[entry];
        left_reg[entry]      <= left_next[entry];
        index_reg[entry]     <= index_next[entry];
      end
      start_reg       <= start_next;
      class_reg       <= class_next;
      grant_wait_reg  <= grant_ren;
      fetch_wait_reg  <= fetch_ren;
      read_valid_reg  <= fetch_valid;
      flush_state_reg <= flush_state_next;
      flush_voq_reg   <= flush_voq_next;
      flush_wait_reg  <= flush_wait_next;
      flush_level_reg <= cfg_in_flush;
      flush_done_reg  <= flush_done_next;
      ev_admit_reg    <= ev_admit_next;
      ev_drop_reg     <= ev_drop_next;
      ev_rx_reg       <= pkt_valid;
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
    read_addr_reg       <= fetch_addr;
    read_first_reg      <= fetch_index == {INDEX_W{1'b0}};
    read_last_reg       <= fetch_last;
    read_index_reg      <= fetch_index;
    read_bytes_reg      <= fetch_bytes;
    read_len_reg        <= fetch_len;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  genvar out_voq;
  generate
    for (out_voq = 0; out_voq < VOQS; out_voq = out_voq + 1) begin : g_status
      assign voq_pending[out_voq] = (ungranted_reg[out_voq] != {COUNT_W{1'b0}}) &&
                                    !(flush_hiding && (flush_voq_reg == out_voq));
      assign voq_head_last[out_voq] = voq_pending[out_voq] && (left_reg[out_voq] == 1);
      assign queued_flat[out_voq*COUNT_W+:COUNT_W] = queued_reg[out_voq];
      assign ungranted_flat[out_voq*COUNT_W+:COUNT_W] = ungranted_reg[out_voq];
    end
  endgenerate

  assign read_valid = read_valid_reg;
  assign read_addr  = read_addr_reg;
  assign read_first = read_first_reg;
  assign read_last  = read_last_reg;
  assign read_index = read_index_reg;
  assign read_bytes = read_bytes_reg;
  assign read_len   = read_len_reg;
  assign ev_admit   = ev_admit_reg;
  assign ev_drop    = ev_drop_reg;
  assign ev_rx      = ev_rx_reg;

endmodule
