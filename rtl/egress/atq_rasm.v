// ============================================================================
// atq_rasm.v : per-egress packet reassembly and readout
// ============================================================================
`include "atq_defs.vh"

module atq_rasm #(
    parameter N_PORTS    = 16,
    parameter CELL_DEPTH = 1024,
    parameter CTXS       = N_PORTS * `ATQ_CLASSES,
    parameter CTX_W      = $clog2(CTXS)
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       rel_valid,
    input  wire [    `ATQ_ADDR_W-1:0] rel_addr,
    input  wire [    `ATQ_PORT_W-1:0] rel_src,
    input  wire [   `ATQ_CLASS_W-1:0] rel_class,
    input  wire                       rel_first,
    input  wire                       rel_last,
    input  wire [   `ATQ_INDEX_W-1:0] rel_index,
    input  wire [   `ATQ_BYTES_W-1:0] rel_bytes,
    input  wire [     `ATQ_LEN_W-1:0] rel_pkt_len,
    input  wire                       gap_valid,
    input  wire [    `ATQ_PORT_W-1:0] gap_src,
    input  wire [   `ATQ_CLASS_W-1:0] gap_class,
    input  wire                       flush_active,
    output wire                       rasm_idle,
    output wire                       rd_req,
    output wire [    `ATQ_ADDR_W-1:0] rd_addr,
    input  wire                       rd_valid,
    input  wire [    `ATQ_CELL_W-1:0] rd_cell,
    input  wire                       rd_unc,
    output wire                       free_valid,
    output wire [    `ATQ_ADDR_W-1:0] free_addr,
    output wire                       rasm_credit_valid,
    input  wire                       rasm_credit_ready,
    output wire [    `ATQ_PORT_W-1:0] rasm_credit_src,
    output wire                       rasm_credit_prot,
    output wire [  `ATQ_CREDIT_W-1:0] rasm_credit_count,
    output wire [           CTXS-1:0] ctx_pkt,
    output wire [           CTXS-1:0] ctx_head_valid,
    output wire [CTXS*`ATQ_LEN_W-1:0] ctx_head_len,
    input  wire                       sel_valid,
    output wire                       sel_ready,
    input  wire [          CTX_W-1:0] sel_ctx,
    output wire                       beat_valid,
    input  wire                       beat_ready,
    output wire [    `ATQ_BEAT_W-1:0] beat_data,
    output wire [    `ATQ_KEEP_W-1:0] beat_keep,
    output wire                       beat_last,
    output wire                       beat_cell_end,
    output wire                       beat_err,
    output wire [    `ATQ_PORT_W-1:0] beat_src,
    output wire [   `ATQ_CLASS_W-1:0] beat_class,
    output wire [      `ATQ_EV_W-1:0] ev
);

  localparam ADDR_W = `ATQ_ADDR_W;
  localparam CHAIN_W = `ATQ_ADDR_W + 1;
  localparam RAM_AW = $clog2(CELL_DEPTH);
  localparam PENDING_W = 6;

  // --------------------------------------------------------------------------
  // Contexts and packet queues
  // --------------------------------------------------------------------------
  wire                  link_wen;
  wire [    ADDR_W-1:0] link_waddr;
  wire [    ADDR_W-1:0] link_wdata;
  wire                  disc_rel_valid;
  wire                  disc_rel_flush;
  wire                  disc_rel_double;
  wire [    ADDR_W-1:0] disc_rel_head;
  wire [   CHAIN_W-1:0] disc_rel_cells;
  wire [     CTX_W-1:0] disc_rel_ctx;
  wire                  disc_gap_valid;
  wire                  disc_gap_flush;
  wire [    ADDR_W-1:0] disc_gap_head;
  wire [   CHAIN_W-1:0] disc_gap_cells;
  wire [     CTX_W-1:0] disc_gap_ctx;
  wire                  pop_valid;
  wire [     CTX_W-1:0] pop_ctx;
  wire [    ADDR_W-1:0] pop_first;
  wire [`ATQ_LEN_W-1:0] pop_len;
  wire                  ctx_idle;
  wire                  walk_room;
  wire                  walk_flush_free;
  wire                  walk_idle;
  wire                  read_flush_drop;
  wire                  read_idle;

  atq_rasm_ctx #(
      .N_PORTS   (N_PORTS),
      .CELL_DEPTH(CELL_DEPTH),
      .CTXS      (CTXS),
      .CTX_W     (CTX_W),
      .CHAIN_W   (CHAIN_W)
  ) u_ctx (
      .clk            (clk),
      .rst            (rst),
      .rel_valid      (rel_valid),
      .rel_addr       (rel_addr),
      .rel_src        (rel_src),
      .rel_class      (rel_class),
      .rel_first      (rel_first),
      .rel_last       (rel_last),
      .rel_index      (rel_index),
      .rel_bytes      (rel_bytes),
      .rel_pkt_len    (rel_pkt_len),
      .gap_valid      (gap_valid),
      .gap_src        (gap_src),
      .gap_class      (gap_class),
      .flush_active   (flush_active),
      .walk_room      (walk_room),
      .link_wen       (link_wen),
      .link_waddr     (link_waddr),
      .link_wdata     (link_wdata),
      .disc_rel_valid (disc_rel_valid),
      .disc_rel_flush (disc_rel_flush),
      .disc_rel_double(disc_rel_double),
      .disc_rel_head  (disc_rel_head),
      .disc_rel_cells (disc_rel_cells),
      .disc_rel_ctx   (disc_rel_ctx),
      .disc_gap_valid (disc_gap_valid),
      .disc_gap_flush (disc_gap_flush),
      .disc_gap_head  (disc_gap_head),
      .disc_gap_cells (disc_gap_cells),
      .disc_gap_ctx   (disc_gap_ctx),
      .complete       (),
      .ctx_pkt        (ctx_pkt),
      .ctx_head_valid (ctx_head_valid),
      .ctx_head_len   (ctx_head_len),
      .pop_valid      (pop_valid),
      .pop_ctx        (pop_ctx),
      .pop_first      (pop_first),
      .pop_len        (pop_len),
      .ctx_idle       (ctx_idle)
  );

  // --------------------------------------------------------------------------
  // Cell links
  // --------------------------------------------------------------------------
  wire              read_link_ren;
  wire [ADDR_W-1:0] read_link_raddr;
  wire              walk_link_ren;
  wire [ADDR_W-1:0] walk_link_raddr;
  wire [ADDR_W-1:0] link_rdata;
  wire              read_free_valid;
  wire [ADDR_W-1:0] read_free_addr;
  wire              walk_free_valid;
  wire [ADDR_W-1:0] walk_free_addr;

  wire              link_ren = read_link_ren || walk_link_ren;
  wire [ADDR_W-1:0] link_raddr = read_link_ren ? read_link_raddr : walk_link_raddr;

  atq_ram_2p #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(ADDR_W)
  ) u_link_ram (
      .clk  (clk),
      .wen  (link_wen),
      .waddr(link_waddr[RAM_AW-1:0]),
      .wdata(link_wdata),
      .ren  (link_ren),
      .raddr(link_raddr[RAM_AW-1:0]),
      .rdata(link_rdata)
  );

  // Readout owns the link read port and the free port whenever it needs them
  wire              walk_go = !read_link_ren && !read_free_valid;

  // The walker frees the address that the link RAM has just read, so the
  // return to the free list leaves from a register. atq_rsq counts the place
  // in use until it arrives there a cycle later.
  reg               free_valid_reg;
  reg  [ADDR_W-1:0] free_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      free_valid_reg <= 1'b0;
    end else begin
      free_valid_reg <= read_free_valid || walk_free_valid;
    end
  end

  always @(posedge clk) begin
    free_addr_reg <= read_free_valid ? read_free_addr : walk_free_addr;
  end

  assign free_valid = free_valid_reg;
  assign free_addr  = free_addr_reg;

  // --------------------------------------------------------------------------
  // Discarded packets
  // --------------------------------------------------------------------------
  atq_rasm_walk #(
      .N_PORTS   (N_PORTS),
      .CELL_DEPTH(CELL_DEPTH),
      .CTXS      (CTXS),
      .CTX_W     (CTX_W),
      .CHAIN_W   (CHAIN_W)
  ) u_walk (
      .clk              (clk),
      .rst              (rst),
      .flush_active     (flush_active),
      .disc_a_valid     (disc_rel_valid),
      .disc_a_flush     (disc_rel_flush),
      .disc_a_head      (disc_rel_head),
      .disc_a_cells     (disc_rel_cells),
      .disc_a_ctx       (disc_rel_ctx),
      .disc_b_valid     (disc_gap_valid),
      .disc_b_flush     (disc_gap_flush),
      .disc_b_head      (disc_gap_head),
      .disc_b_cells     (disc_gap_cells),
      .disc_b_ctx       (disc_gap_ctx),
      .walk_go          (walk_go),
      .link_ren         (walk_link_ren),
      .link_raddr       (walk_link_raddr),
      .link_rdata       (link_rdata),
      .free_valid       (walk_free_valid),
      .free_addr        (walk_free_addr),
      .rasm_credit_valid(rasm_credit_valid),
      .rasm_credit_ready(rasm_credit_ready),
      .rasm_credit_src  (rasm_credit_src),
      .rasm_credit_prot (rasm_credit_prot),
      .rasm_credit_count(rasm_credit_count),
      .room             (walk_room),
      .flush_free       (walk_flush_free),
      .idle             (walk_idle),
      .overflow         ()
  );

  // --------------------------------------------------------------------------
  // Readout
  // --------------------------------------------------------------------------
  wire crc_fail;

  atq_rasm_read #(
      .N_PORTS(N_PORTS),
      .CTXS   (CTXS),
      .CTX_W  (CTX_W)
  ) u_read (
      .clk          (clk),
      .rst          (rst),
      .flush_active (flush_active),
      .sel_valid    (sel_valid),
      .sel_ready    (sel_ready),
      .sel_ctx      (sel_ctx),
      .pop_valid    (pop_valid),
      .pop_ctx      (pop_ctx),
      .pop_first    (pop_first),
      .pop_len      (pop_len),
      .rd_req       (rd_req),
      .rd_addr      (rd_addr),
      .rd_valid     (rd_valid),
      .rd_cell      (rd_cell),
      .rd_unc       (rd_unc),
      .link_ren     (read_link_ren),
      .link_raddr   (read_link_raddr),
      .link_rdata   (link_rdata),
      .free_valid   (read_free_valid),
      .free_addr    (read_free_addr),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat_data    (beat_data),
      .beat_keep    (beat_keep),
      .beat_last    (beat_last),
      .beat_cell_end(beat_cell_end),
      .beat_err     (beat_err),
      .beat_src     (beat_src),
      .beat_class   (beat_class),
      .crc_fail     (crc_fail),
      .flush_drop   (read_flush_drop),
      .idle         (read_idle)
  );

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  // One release can end two packets and a gap a third, and a flush frees a
  // discarded cell and drops a read cell in one cycle, so both events are
  // counted here and reported one per cycle.
  reg [PENDING_W-1:0] pending_reg;
  reg [PENDING_W-1:0] pending_next;
  reg [PENDING_W-1:0] flush_pend_reg;
  reg [PENDING_W-1:0] flush_pend_next;
  reg crc_event_reg;
  reg idle_reg;

  wire [1:0] discards    = {1'b0, disc_rel_valid && !disc_rel_flush}
                         + {1'b0, disc_rel_double && !disc_rel_flush}
                         + {1'b0, disc_gap_valid && !disc_gap_flush};
  wire [1:0] flush_cells = {1'b0, walk_flush_free} + {1'b0, read_flush_drop};
  wire disc_event = pending_reg != {PENDING_W{1'b0}};
  wire flush_event = flush_pend_reg != {PENDING_W{1'b0}};

  always @* begin
    pending_next = pending_reg + {{(PENDING_W - 2) {1'b0}}, discards} -
                   {{(PENDING_W - 1) {1'b0}}, disc_event};
    flush_pend_next = flush_pend_reg + {{(PENDING_W - 2) {1'b0}}, flush_cells} -
                      {{(PENDING_W - 1) {1'b0}}, flush_event};
  end

  always @(posedge clk) begin
    if (rst) begin
      pending_reg    <= {PENDING_W{1'b0}};
      flush_pend_reg <= {PENDING_W{1'b0}};
      crc_event_reg  <= 1'b0;
      idle_reg       <= 1'b0;
    end else begin
      pending_reg <= pending_next;
      flush_pend_reg <= flush_pend_next;
      crc_event_reg <= crc_fail;
      idle_reg <= ctx_idle && !(|ctx_pkt) && walk_idle && read_idle && !free_valid_reg &&
                  !rel_valid && !gap_valid;
    end
  end

  assign rasm_idle = idle_reg;

  assign ev = ({{(`ATQ_EV_W - 1) {1'b0}}, disc_event} << `ATQ_EV_RASM_DISC) |
              ({{(`ATQ_EV_W - 1) {1'b0}}, crc_event_reg} << `ATQ_EV_RASM_CRC) |
              ({{(`ATQ_EV_W - 1) {1'b0}}, flush_event} << `ATQ_EV_RASM_FLUSH);

endmodule
