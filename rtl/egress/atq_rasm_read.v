// ============================================================================
// atq_rasm_read.v : cell readout, readout CRC check and beat stream
// ============================================================================
`include "atq_defs.vh"

module atq_rasm_read #(
    parameter N_PORTS    = 16,
    parameter CTXS       = N_PORTS * `ATQ_CLASSES,
    parameter CTX_W      = $clog2(CTXS),
    parameter FIFO_CELLS = 4
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    flush_active,
    input  wire                    sel_valid,
    output wire                    sel_ready,
    input  wire [       CTX_W-1:0] sel_ctx,
    output wire                    pop_valid,
    output wire [       CTX_W-1:0] pop_ctx,
    input  wire [ `ATQ_ADDR_W-1:0] pop_first,
    input  wire [  `ATQ_LEN_W-1:0] pop_len,
    output wire                    rd_req,
    output wire [ `ATQ_ADDR_W-1:0] rd_addr,
    input  wire                    rd_valid,
    input  wire [ `ATQ_CELL_W-1:0] rd_cell,
    input  wire                    rd_unc,
    output wire                    link_ren,
    output wire [ `ATQ_ADDR_W-1:0] link_raddr,
    input  wire [ `ATQ_ADDR_W-1:0] link_rdata,
    output wire                    free_valid,
    output wire [ `ATQ_ADDR_W-1:0] free_addr,
    output wire                    beat_valid,
    input  wire                    beat_ready,
    output wire [ `ATQ_BEAT_W-1:0] beat_data,
    output wire [ `ATQ_KEEP_W-1:0] beat_keep,
    output wire                    beat_last,
    output wire                    beat_cell_end,
    output wire                    beat_err,
    output wire [ `ATQ_PORT_W-1:0] beat_src,
    output wire [`ATQ_CLASS_W-1:0] beat_class,
    output wire                    crc_fail,
    output wire                    flush_drop,
    output wire                    idle
);

  localparam PORT_W = $clog2(N_PORTS);
  localparam ADDR_W = `ATQ_ADDR_W;
  localparam LEN_W = `ATQ_LEN_W;
  localparam BEAT_W = `ATQ_BEAT_W;
  localparam PAYLOAD_W = `ATQ_PAYLOAD_W;
  localparam CRC_W = `ATQ_CRC_W;
  localparam CELLS_W = LEN_W - 5;
  localparam META_W = ADDR_W + 1 + 6 + CTX_W;
  localparam ENTRY_W = PAYLOAD_W + 2 + 4 + 1 + 1 + CTX_W;
  localparam LEVEL_W = $clog2(FIFO_CELLS + 1);
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFFFFFF;

  // --------------------------------------------------------------------------
  // Packet walk
  // --------------------------------------------------------------------------
  reg  [CELLS_W-1:0] left_reg;
  reg  [CELLS_W-1:0] left_next;
  reg  [ ADDR_W-1:0] addr_reg;
  reg  [ ADDR_W-1:0] addr_next;
  reg                link_wait_reg;
  reg                link_wait_next;
  reg  [        5:0] last_bytes_reg;
  reg  [        5:0] last_bytes_next;
  reg  [  CTX_W-1:0] ctx_reg;
  reg  [  CTX_W-1:0] ctx_next;
  reg  [        1:0] spacing_reg;
  reg  [        1:0] spacing_next;
  reg  [LEVEL_W-1:0] flight_reg;
  reg  [LEVEL_W-1:0] flight_next;
  reg                active_reg;
  reg                spaced_reg;
  reg                req_active_reg;
  reg                req_wait_reg;
  reg                req_spaced_reg;

  wire [LEVEL_W-1:0] fifo_level;
  wire               cell_push;

  wire [  LEN_W-1:0] len_m1 = pop_len - 1'b1;
  wire [CELLS_W-1:0] pop_cells = len_m1[LEN_W-1:6] + 1'b1;
  wire               pkt_active = active_reg;
  wire               room = ({1'b0, flight_reg} + {1'b0, fifo_level}) < FIFO_CELLS[LEVEL_W:0];
  wire               last_cell = left_reg == {{(CELLS_W - 1) {1'b0}}, 1'b1};

  // Requests are spaced four cycles apart, the rate the egress RAM allows.
  // Whether cells are left and whether the spacing has run out are kept in
  // registers of their own, so that the request output meets its budget. A
  // popped packet always has a cell to read.
  wire               issue = pkt_active && !link_wait_reg && spaced_reg && room;

  assign sel_ready  = !pkt_active && !flush_active;
  assign pop_valid  = sel_valid && sel_ready;
  assign pop_ctx    = sel_ctx;
  assign rd_req     = req_active_reg && !req_wait_reg && req_spaced_reg && room;
  assign rd_addr    = addr_reg;
  assign link_ren   = issue && !last_cell;
  assign link_raddr = addr_reg;

  always @* begin
    left_next       = left_reg;
    addr_next       = addr_reg;
    link_wait_next  = link_wait_reg;
    last_bytes_next = last_bytes_reg;
    ctx_next        = ctx_reg;
    spacing_next    = (spacing_reg == 2'd0) ? 2'd0 : spacing_reg - 1'b1;
    flight_next     = flight_reg;

    if (link_wait_reg) begin
      addr_next      = link_rdata;
      link_wait_next = 1'b0;
    end

    if (issue) begin
      left_next      = left_reg - 1'b1;
      link_wait_next = !last_cell;
      spacing_next   = 2'd3;
    end

    if (pop_valid) begin
      left_next       = pop_cells;
      addr_next       = pop_first;
      last_bytes_next = len_m1[5:0];
      ctx_next        = sel_ctx;
    end

    if (issue && !cell_push) begin
      flight_next = flight_reg + 1'b1;
    end else if (cell_push && !issue) begin
      flight_next = flight_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      left_reg      <= {CELLS_W{1'b0}};
      link_wait_reg <= 1'b0;
      spacing_reg   <= 2'd0;
      flight_reg    <= {LEVEL_W{1'b0}};
      active_reg    <= 1'b0;
      spaced_reg    <= 1'b1;
    end else begin
      left_reg      <= left_next;
      link_wait_reg <= link_wait_next;
      spacing_reg   <= spacing_next;
      flight_reg    <= flight_next;
      active_reg    <= pop_valid || (pkt_active && !(issue && last_cell));
      spaced_reg    <= spacing_next == 2'd0;
    end
  end

  // The request output is formed from copies of the same three registers,
  // so that it drives no other load. The copies are kept, because synthesis
  // would merge them with the originals.
  (* keep *) always
    @(posedge clk) begin
      if (rst) begin
        req_active_reg <= 1'b0;
        req_wait_reg   <= 1'b0;
        req_spaced_reg <= 1'b1;
      end else begin
        req_active_reg <= pop_valid || (pkt_active && !(issue && last_cell));
        req_wait_reg   <= link_wait_next;
        req_spaced_reg <= spacing_next == 2'd0;
      end
    end

  always @(posedge clk) begin
    addr_reg       <= addr_next;
    last_bytes_reg <= last_bytes_next;
    ctx_reg        <= ctx_next;
  end

  // --------------------------------------------------------------------------
  // Requests in flight
  // --------------------------------------------------------------------------
  wire [       5:0] issue_bytes = last_cell ? last_bytes_reg : 6'd63;
  wire [META_W-1:0] meta_in = {addr_reg, last_cell, issue_bytes, ctx_reg};
  wire [META_W-1:0] meta_out;

  atq_fifo #(
      .WIDTH(META_W),
      .DEPTH(2)
  ) u_meta_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(issue),
      .s_ready(),
      .s_data (meta_in),
      .m_valid(),
      .m_ready(rd_valid),
      .m_data (meta_out),
      .count  ()
  );

  wire             rd_last = meta_out[CTX_W+6];
  wire [      5:0] rd_bytes = meta_out[CTX_W+:6];
  wire [CTX_W-1:0] rd_ctx = meta_out[CTX_W-1:0];

  // The place is free as soon as the cell is out of the RAM
  assign free_valid = rd_valid;
  assign free_addr  = meta_out[META_W-1-:ADDR_W];

  // --------------------------------------------------------------------------
  // Readout CRC, header and first payload beat
  // --------------------------------------------------------------------------
  wire [BEAT_W-1:0] header_clear = {{CRC_W{1'b0}}, rd_cell[BEAT_W-CRC_W-1:0]};
  wire [ CRC_W-1:0] crc_beat0;
  wire [ CRC_W-1:0] crc_beat1;

  atq_crc32_step u_crc_beat0 (
      .crc_in (CRC_INIT),
      .data   (header_clear),
      .crc_out(crc_beat0)
  );

  atq_crc32_step u_crc_beat1 (
      .crc_in (crc_beat0),
      .data   (rd_cell[BEAT_W+:BEAT_W]),
      .crc_out(crc_beat1)
  );

  reg                 chk_valid_reg;
  reg [    CRC_W-1:0] chk_crc_reg;
  reg [    CRC_W-1:0] chk_expect_reg;
  reg [PAYLOAD_W-1:0] chk_payload_reg;
  reg                 chk_unc_reg;
  reg                 chk_last_reg;
  reg [          5:0] chk_bytes_reg;
  reg [    CTX_W-1:0] chk_ctx_reg;

  always @(posedge clk) begin
    if (rst) begin
      chk_valid_reg <= 1'b0;
    end else begin
      chk_valid_reg <= rd_valid;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      chk_crc_reg     <= crc_beat1;
      chk_expect_reg  <= rd_cell[`ATQ_HDR_CRC];
      chk_payload_reg <= rd_cell[`ATQ_CELL_W-1:BEAT_W];
      chk_unc_reg     <= rd_unc;
      chk_last_reg    <= rd_last;
      chk_bytes_reg   <= rd_bytes;
      chk_ctx_reg     <= rd_ctx;
    end
  end

  // --------------------------------------------------------------------------
  // Readout CRC, remaining beats
  // --------------------------------------------------------------------------
  wire [CRC_W-1:0] crc_beat2;
  wire [CRC_W-1:0] crc_beat3;
  wire [CRC_W-1:0] crc_beat4;

  atq_crc32_step u_crc_beat2 (
      .crc_in (chk_crc_reg),
      .data   (chk_payload_reg[BEAT_W+:BEAT_W]),
      .crc_out(crc_beat2)
  );

  atq_crc32_step u_crc_beat3 (
      .crc_in (crc_beat2),
      .data   (chk_payload_reg[2*BEAT_W+:BEAT_W]),
      .crc_out(crc_beat3)
  );

  atq_crc32_step u_crc_beat4 (
      .crc_in (crc_beat3),
      .data   (chk_payload_reg[3*BEAT_W+:BEAT_W]),
      .crc_out(crc_beat4)
  );

  reg  pkt_err_reg;

  wire cell_bad = chk_unc_reg || (~crc_beat4 != chk_expect_reg);
  wire pkt_err = pkt_err_reg || cell_bad;

  assign cell_push = chk_valid_reg;
  assign crc_fail  = chk_valid_reg && cell_bad && !flush_active;

  always @(posedge clk) begin
    if (rst) begin
      pkt_err_reg <= 1'b0;
    end else if (chk_valid_reg) begin
      pkt_err_reg <= pkt_err && !chk_last_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Cell buffer
  // --------------------------------------------------------------------------
  wire [ENTRY_W-1:0] entry_in = {
    chk_payload_reg,
    chk_bytes_reg[5:4],
    chk_bytes_reg[3:0],
    chk_last_reg,
    pkt_err && chk_last_reg,
    chk_ctx_reg
  };
  wire [ENTRY_W-1:0] entry_out;
  wire entry_valid;
  wire entry_ready;

  atq_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_CELLS)
  ) u_cell_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cell_push),
      .s_ready(),
      .s_data (entry_in),
      .m_valid(entry_valid),
      .m_ready(entry_ready),
      .m_data (entry_out),
      .count  (fifo_level)
  );

  // --------------------------------------------------------------------------
  // Beat stream
  // --------------------------------------------------------------------------
  // A flush stops the stream and drops one buffered cell per cycle. The
  // packet being read is read to its end, so that every place is freed, and
  // its cells are dropped as they come.
  reg  [      1:0] beat_reg;
  reg  [      1:0] beat_next;

  wire [      1:0] entry_beats_m1 = entry_out[ENTRY_W-PAYLOAD_W-1-:2];
  wire [      3:0] entry_keep_m1 = entry_out[CTX_W+2+:4];
  wire             entry_last = entry_out[CTX_W+1];
  wire             entry_err = entry_out[CTX_W];
  wire [CTX_W-1:0] entry_ctx = entry_out[CTX_W-1:0];
  wire             cell_end = beat_reg == entry_beats_m1;

  assign entry_ready = flush_active || (beat_ready && cell_end);
  assign beat_valid = entry_valid && !flush_active;
  assign flush_drop = entry_valid && flush_active;
  assign idle = !pkt_active && (flight_reg == {LEVEL_W{1'b0}}) && !chk_valid_reg && !entry_valid;
  assign beat_data = entry_out[ENTRY_W-PAYLOAD_W+BEAT_W*beat_reg+:BEAT_W];
  assign beat_cell_end = cell_end;
  assign beat_last = cell_end && entry_last;
  assign beat_keep     = beat_last ? ({`ATQ_KEEP_W{1'b1}} >> (4'd15 - entry_keep_m1))
                                   : {`ATQ_KEEP_W{1'b1}};
  assign beat_err = beat_last && entry_err;
  assign beat_src = {{(`ATQ_PORT_W - PORT_W) {1'b0}}, entry_ctx[PORT_W-1:0]};
  assign beat_class = entry_ctx[CTX_W-1-:`ATQ_CLASS_W];

  always @* begin
    beat_next = beat_reg;
    if (flush_active) begin
      beat_next = 2'd0;
    end else if (beat_valid && beat_ready) begin
      beat_next = cell_end ? 2'd0 : beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      beat_reg <= 2'd0;
    end else begin
      beat_reg <= beat_next;
    end
  end

endmodule
