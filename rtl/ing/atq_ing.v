// ============================================================================
// atq_ing.v : ingress port with cell buffer and VOQs
// ============================================================================
`include "atq_defs.vh"

module atq_ing #(
    parameter N_PORTS    = 16,
    parameter CELL_DEPTH = 1024,
    parameter KEPT_CELLS = 24
) (
    input wire clk,
    input wire rst,

    // Ingress stream
    input  wire                    s_axis_tvalid,
    output wire                    s_axis_tready,
    input  wire [ `ATQ_BEAT_W-1:0] s_axis_tdata,
    input  wire [ `ATQ_KEEP_W-1:0] s_axis_tkeep,
    input  wire                    s_axis_tlast,
    input  wire [`ATQ_TUSER_W-1:0] s_axis_tuser,

    // Scheduler
    output wire [ `ATQ_VOQS-1:0] voq_pending,
    output wire [ `ATQ_VOQS-1:0] voq_head_last,
    input  wire                  grant_valid,
    input  wire [`ATQ_VOQ_W-1:0] grant_voq,
    input  wire                  grant_pair,

    // Cell fetch
    input  wire                         fetch_valid,
    input  wire [       `ATQ_VOQ_W-1:0] fetch_voq,
    input  wire [`ATQ_FETCH_MODE_W-1:0] fetch_mode,
    output wire                         cell_pair,
    output wire                         cell_valid,
    output wire [   `ATQ_PAYLOAD_W-1:0] cell_payload,
    output wire                         cell_first,
    output wire                         cell_last,
    output wire [     `ATQ_INDEX_W-1:0] cell_index,
    output wire [     `ATQ_BYTES_W-1:0] cell_bytes,
    output wire [       `ATQ_LEN_W-1:0] cell_pkt_len,
    output wire                         cell_error,

    // Configuration
    input  wire                    cfg_in_disable,
    input  wire [     N_PORTS-1:0] cfg_out_disable,
    input  wire [  `ATQ_LEN_W-1:0] cfg_voq_thresh,
    input  wire [4*`ATQ_LEN_W-1:0] cfg_class_thresh,
    input  wire                    cfg_in_flush,
    input  wire [     N_PORTS-1:0] cfg_out_flush,
    output wire                    in_flush_done,
    output wire                    ing_flush_busy,

    // Counter events
    output wire [`ATQ_EV_W-1:0] ev
);

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  function integer log2_ceil;
    input integer value;
    integer shifted;
    begin
      log2_ceil = 0;
      shifted   = value - 1;
      while (shifted > 0) begin
        log2_ceil = log2_ceil + 1;
        shifted   = shifted >> 1;
      end
    end
  endfunction

  localparam ADDR_W = log2_ceil(CELL_DEPTH);
  localparam LINK_W = ADDR_W + `ATQ_LEN_W;
  localparam COUNT_W = ADDR_W + 1;
  localparam KEPT_W = log2_ceil(KEPT_CELLS + 1);

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  wire                            alloc_valid;
  wire [              ADDR_W-1:0] alloc_addr;
  wire                            alloc_wait;
  wire                            alloc_take;
  wire                            write_ready;
  wire                            cell_free_room;
  wire                            cell_write_valid;
  wire [              ADDR_W-1:0] cell_write_addr;
  wire [      `ATQ_PAYLOAD_W-1:0] cell_write_data;

  wire                            pkt_valid;
  wire [          `ATQ_VOQ_W-1:0] pkt_voq;
  wire [           `ATQ_VOQS-1:0] pkt_select;
  wire [          `ATQ_INDEX_W:0] pkt_cells;
  wire [          `ATQ_LEN_W-1:0] pkt_len;
  wire [              ADDR_W-1:0] pkt_head;
  wire [              ADDR_W-1:0] pkt_tail;
  wire                            pkt_drop;
  wire [         `ATQ_DROP_W-1:0] pkt_reason;

  wire                            flush_busy;
  wire                            fetch_new;
  wire                            fetch_flush;
  wire [              ADDR_W-1:0] fetch_addr;
  wire [        `ATQ_INDEX_W-1:0] fetch_index;
  wire [          `ATQ_LEN_W-1:0] fetch_len;
  wire [              ADDR_W-1:0] grant_addr;
  wire                            kept_hit;
  wire                            keep_now;
  wire [          KEPT_CELLS-1:0] kept_valid;
  wire                            read_pair;
  wire                            read_valid;
  wire [              ADDR_W-1:0] read_addr;
  wire                            read_first;
  wire                            read_last;
  wire [        `ATQ_INDEX_W-1:0] read_index;
  wire [        `ATQ_BYTES_W-1:0] read_bytes;
  wire [          `ATQ_LEN_W-1:0] read_len;

  wire                            chain_valid;
  wire [              ADDR_W-1:0] chain_head;
  wire [              ADDR_W-1:0] chain_tail;
  wire [                ADDR_W:0] chain_cells;
  wire                            cell_free_valid;
  wire [              ADDR_W-1:0] cell_free_addr;
  wire [                ADDR_W:0] free_cells;
  wire [   `ATQ_VOQS*COUNT_W-1:0] queued_flat;
  wire [   `ATQ_VOQS*COUNT_W-1:0] ungranted_flat;
  wire [`ATQ_CLASSES*COUNT_W-1:0] class_flat;

  wire                            seg_link_we;
  wire [              ADDR_W-1:0] seg_link_addr;
  wire [              ADDR_W-1:0] seg_link_next;
  wire                            voq_link_we;
  wire [              ADDR_W-1:0] voq_link_addr;
  wire [              LINK_W-1:0] voq_link_wdata;
  wire                            free_link_we;
  wire [              ADDR_W-1:0] free_link_addr;
  wire [              LINK_W-1:0] free_link_wdata;
  wire                            grant_ren;
  wire [              ADDR_W-1:0] grant_raddr;
  wire [              LINK_W-1:0] grant_rdata;
  wire                            fetch_ren;
  wire [              ADDR_W-1:0] fetch_raddr;
  wire [              LINK_W-1:0] fetch_rdata;
  wire                            free_ren;
  wire [              ADDR_W-1:0] free_raddr;
  wire [              LINK_W-1:0] free_rdata;

  wire [        `ATQ_CLASSES-1:0] ev_admit;
  wire [                     8:0] ev_drop;
  wire                            ev_rx;
  wire                            ev_flush;
  wire                            ev_corrected;
  wire                            ev_uncorrectable;

  // --------------------------------------------------------------------------
  // Segmentation
  // --------------------------------------------------------------------------
  atq_ing_seg #(
      .N_PORTS(N_PORTS),
      .ADDR_W (ADDR_W)
  ) u_seg (
      .clk             (clk),
      .rst             (rst),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tkeep    (s_axis_tkeep),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tuser    (s_axis_tuser),
      .cfg_in_disable  (cfg_in_disable),
      .cfg_out_disable (cfg_out_disable),
      .cfg_flush_any   (cfg_in_flush || flush_busy),
      .cfg_out_flush   (cfg_out_flush),
      .alloc_valid     (alloc_valid),
      .alloc_addr      (alloc_addr),
      .alloc_wait      (alloc_wait),
      .alloc_take      (alloc_take),
      .path_ready      (write_ready && cell_free_room),
      .cell_write_valid(cell_write_valid),
      .cell_write_addr (cell_write_addr),
      .cell_write_data (cell_write_data),
      .link_we         (seg_link_we),
      .link_addr       (seg_link_addr),
      .link_next       (seg_link_next),
      .pkt_valid       (pkt_valid),
      .pkt_voq         (pkt_voq),
      .pkt_select      (pkt_select),
      .pkt_cells       (pkt_cells),
      .pkt_len         (pkt_len),
      .pkt_head        (pkt_head),
      .pkt_tail        (pkt_tail),
      .pkt_drop        (pkt_drop),
      .pkt_reason      (pkt_reason)
  );

  // --------------------------------------------------------------------------
  // Free list
  // --------------------------------------------------------------------------
  atq_ing_free #(
      .CELL_DEPTH(CELL_DEPTH),
      .ADDR_W    (ADDR_W),
      .LINK_W    (LINK_W)
  ) u_free (
      .clk            (clk),
      .rst            (rst),
      .alloc_valid    (alloc_valid),
      .alloc_addr     (alloc_addr),
      .alloc_take     (alloc_take),
      .alloc_wait     (alloc_wait),
      .release_soon   (pkt_valid && (pkt_cells != {(`ATQ_INDEX_W + 1) {1'b0}})),
      .chain_valid    (chain_valid),
      .chain_head     (chain_head),
      .chain_tail     (chain_tail),
      .chain_cells    (chain_cells),
      .cell_free_valid(cell_free_valid),
      .cell_free_addr (cell_free_addr),
      .cell_free_room (cell_free_room),
      .link_busy      (seg_link_we || voq_link_we),
      .link_we        (free_link_we),
      .link_addr      (free_link_addr),
      .link_wdata     (free_link_wdata),
      .link_ren       (free_ren),
      .link_raddr     (free_raddr),
      .link_rdata     (free_rdata),
      .free_cells     (free_cells)
  );

  // --------------------------------------------------------------------------
  // VOQs and admission
  // --------------------------------------------------------------------------
  atq_ing_voq #(
      .N_PORTS(N_PORTS),
      .ADDR_W (ADDR_W),
      .LINK_W (LINK_W)
  ) u_voq (
      .clk             (clk),
      .rst             (rst),
      .pkt_valid       (pkt_valid),
      .pkt_voq         (pkt_voq),
      .pkt_select      (pkt_select),
      .pkt_cells       (pkt_cells),
      .pkt_len         (pkt_len),
      .pkt_head        (pkt_head),
      .pkt_tail        (pkt_tail),
      .pkt_drop        (pkt_drop),
      .pkt_reason      (pkt_reason),
      .cfg_voq_thresh  (cfg_voq_thresh),
      .cfg_class_thresh(cfg_class_thresh),
      .cfg_in_flush    (cfg_in_flush),
      .cfg_out_flush   (cfg_out_flush),
      .flush_busy      (flush_busy),
      .in_flush_done   (in_flush_done),
      .ing_flush_busy  (ing_flush_busy),
      .voq_pending     (voq_pending),
      .voq_head_last   (voq_head_last),
      .grant_valid     (grant_valid),
      .grant_voq       (grant_voq),
      .fetch_valid     (fetch_new),
      .fetch_voq       (fetch_voq),
      .fetch_addr      (fetch_addr),
      .fetch_index     (fetch_index),
      .fetch_len       (fetch_len),
      .grant_addr      (grant_addr),
      .chain_valid     (chain_valid),
      .chain_head      (chain_head),
      .chain_tail      (chain_tail),
      .chain_cells     (chain_cells),
      .seg_link_we     (seg_link_we),
      .link_we         (voq_link_we),
      .link_addr       (voq_link_addr),
      .link_wdata      (voq_link_wdata),
      .grant_ren       (grant_ren),
      .grant_raddr     (grant_raddr),
      .grant_rdata     (grant_rdata),
      .fetch_ren       (fetch_ren),
      .fetch_raddr     (fetch_raddr),
      .fetch_rdata     (fetch_rdata),
      .ev_admit        (ev_admit),
      .ev_drop         (ev_drop),
      .ev_rx           (ev_rx),
      .ev_flush        (ev_flush),
      .queued_flat     (queued_flat),
      .ungranted_flat  (ungranted_flat),
      .class_flat      (class_flat)
  );

  // --------------------------------------------------------------------------
  // Pair flags and kept cells
  // --------------------------------------------------------------------------
  // A new fetch of a flushed egress releases its cell whatever its pair flag.
  wire [`ATQ_MAX_PORTS-1:0] out_flush_wide = {{(`ATQ_MAX_PORTS - N_PORTS) {1'b0}}, cfg_out_flush};

  assign fetch_new   = fetch_valid && (fetch_mode == `ATQ_FETCH_NEW);
  assign fetch_flush = out_flush_wide[fetch_voq[`ATQ_PORT_W-1:0]];

  atq_ing_kept #(
      .CELL_DEPTH(CELL_DEPTH),
      .ADDR_W    (ADDR_W),
      .KEPT_CELLS(KEPT_CELLS),
      .KEPT_W    (KEPT_W)
  ) u_kept (
      .clk            (clk),
      .rst            (rst),
      .grant_valid    (grant_valid),
      .grant_pair     (grant_pair),
      .grant_addr     (grant_addr),
      .fetch_valid    (fetch_valid),
      .fetch_mode     (fetch_mode),
      .fetch_egress   (fetch_voq[`ATQ_PORT_W-1:0]),
      .fetch_flush    (fetch_flush),
      .head_addr      (fetch_addr),
      .head_index     (fetch_index),
      .head_len       (fetch_len),
      .read_valid     (read_valid),
      .read_addr      (read_addr),
      .read_first     (read_first),
      .read_last      (read_last),
      .read_index     (read_index),
      .read_bytes     (read_bytes),
      .read_len       (read_len),
      .read_pair      (read_pair),
      .cell_free_valid(cell_free_valid),
      .cell_free_addr (cell_free_addr),
      .kept_hit       (kept_hit),
      .keep_now       (keep_now),
      .kept_valid     (kept_valid)
  );

  // --------------------------------------------------------------------------
  // Link RAM, one copy per reader
  // --------------------------------------------------------------------------
  // Segmentation links and VOQ splices never meet in one cycle, and the free
  // list appends only when both are idle.
  wire link_we = seg_link_we || voq_link_we || free_link_we;
  wire [ADDR_W-1:0] link_waddr = seg_link_we ? seg_link_addr :
                                 voq_link_we ? voq_link_addr : free_link_addr;
  wire [LINK_W-1:0] link_wdata = seg_link_we ? {{`ATQ_LEN_W{1'b0}}, seg_link_next} :
                                 voq_link_we ? voq_link_wdata : free_link_wdata;

  atq_ram_2p #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(LINK_W)
  ) u_link_grant (
      .clk  (clk),
      .wen  (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata),
      .ren  (grant_ren),
      .raddr(grant_raddr),
      .rdata(grant_rdata)
  );

  atq_ram_2p #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(LINK_W)
  ) u_link_fetch (
      .clk  (clk),
      .wen  (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata),
      .ren  (fetch_ren),
      .raddr(fetch_raddr),
      .rdata(fetch_rdata)
  );

  atq_ram_2p #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(LINK_W)
  ) u_link_free (
      .clk  (clk),
      .wen  (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata),
      .ren  (free_ren),
      .raddr(free_raddr),
      .rdata(free_rdata)
  );

  // --------------------------------------------------------------------------
  // Cell buffer
  // --------------------------------------------------------------------------
  atq_ing_buf #(
      .CELL_DEPTH(CELL_DEPTH),
      .ADDR_W    (ADDR_W)
  ) u_buf (
      .clk             (clk),
      .rst             (rst),
      .write_valid     (cell_write_valid),
      .write_ready     (write_ready),
      .write_addr      (cell_write_addr),
      .write_data      (cell_write_data),
      .read_valid      (read_valid),
      .read_addr       (read_addr),
      .read_first      (read_first),
      .read_last       (read_last),
      .read_index      (read_index),
      .read_bytes      (read_bytes),
      .read_len        (read_len),
      .read_pair       (read_pair),
      .cell_valid      (cell_valid),
      .cell_pair       (cell_pair),
      .cell_payload    (cell_payload),
      .cell_first      (cell_first),
      .cell_last       (cell_last),
      .cell_index      (cell_index),
      .cell_bytes      (cell_bytes),
      .cell_pkt_len    (cell_pkt_len),
      .cell_error      (cell_error),
      .ev_corrected    (ev_corrected),
      .ev_uncorrectable(ev_uncorrectable)
  );

  // --------------------------------------------------------------------------
  // Counter events
  // --------------------------------------------------------------------------
  // Observed by the bound checker only
  wire unused_state = &{1'b0, free_cells, queued_flat, ungranted_flat, class_flat, kept_hit, keep_now, kept_valid};

  assign ev = {
    5'd0, ev_flush, 2'd0, ev_rx, 16'd0, ev_uncorrectable, ev_corrected, ev_drop, ev_admit
  };

endmodule
