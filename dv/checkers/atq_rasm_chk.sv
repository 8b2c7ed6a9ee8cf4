// ============================================================================
// atq_rasm_chk.sv : reassembly ownership, credit and order checks
// ============================================================================
`include "atq_defs.vh"

module atq_rasm_chk #(
    parameter int N_PORTS    = 16,
    parameter int CELL_DEPTH = 1024,
    parameter int CTXS       = N_PORTS * `ATQ_CLASSES,
    parameter int CTX_W      = $clog2(CTXS),
    parameter int FIFO_CELLS = 4,
    parameter int DISC_DEPTH = 16
) (
    input logic                            clk,
    input logic                            rst,
    input logic                            flush_active,
    input logic                            rasm_idle,
    input logic                            rel_valid,
    input logic [         `ATQ_ADDR_W-1:0] rel_addr,
    input logic                            rd_req,
    input logic [         `ATQ_ADDR_W-1:0] rd_addr,
    input logic                            rd_valid,
    input logic                            free_valid,
    input logic [         `ATQ_ADDR_W-1:0] free_addr,
    input logic                            rasm_credit_valid,
    input logic                            rasm_credit_ready,
    input logic [         `ATQ_PORT_W-1:0] rasm_credit_src,
    input logic                            rasm_credit_prot,
    input logic [       `ATQ_CREDIT_W-1:0] rasm_credit_count,
    input logic [                CTXS-1:0] ctx_head_valid,
    input logic                            beat_valid,
    input logic                            beat_ready,
    input logic [         `ATQ_BEAT_W-1:0] beat_data,
    input logic [         `ATQ_KEEP_W-1:0] beat_keep,
    input logic                            beat_last,
    input logic                            beat_cell_end,
    input logic                            beat_err,
    // internal state
    input logic                            r_valid,
    input logic [         `ATQ_ADDR_W-1:0] r_addr,
    input logic [               CTX_W-1:0] r_ctx,
    input logic                            r_last,
    input logic                            new_chain,
    input logic                            complete,
    input logic [         `ATQ_ADDR_W-1:0] complete_first,
    input logic [          `ATQ_LEN_W-1:0] complete_len,
    input logic                            gap_alone,
    input logic [               CTX_W-1:0] gap_ctx,
    input logic                            pop_valid,
    input logic [               CTX_W-1:0] pop_ctx,
    input logic [         `ATQ_ADDR_W-1:0] pop_first,
    input logic [          `ATQ_LEN_W-1:0] pop_len,
    input logic                            walk_free,
    input logic [               CTX_W-1:0] walk_ctx,
    input logic                            walk_busy,
    input logic [    $clog2(DISC_DEPTH):0] walk_level,
    input logic                            disc_overflow,
    input logic [                     2:0] meta_count,
    input logic [$clog2(FIFO_CELLS+1)-1:0] cell_count,
    input logic                            cell_push,
    input logic [                     5:0] event_pending
);

  localparam int PORT_W = $clog2(N_PORTS);
  localparam int ADDR_W = `ATQ_ADDR_W;

  // --------------------------------------------------------------------------
  // RAM read port
  // --------------------------------------------------------------------------
  a_read_spacing :
  assert property (@(posedge clk) disable iff (rst) rd_req |=> !rd_req [* 3]);

  a_meta_room :
  assert property (@(posedge clk) disable iff (rst) rd_req |-> meta_count < 3'd2);

  a_answer_expected :
  assert property (@(posedge clk) disable iff (rst) rd_valid |-> meta_count != 3'd0);

  a_answer_in_time :
  assert property (@(posedge clk) disable iff (rst) rd_req |-> ##[1:4] rd_valid);

  a_cell_fifo_room :
  assert property (@(posedge clk) disable iff (rst) cell_push |-> int'(cell_count) < FIFO_CELLS);

  a_discard_room :
  assert property (@(posedge clk) disable iff (rst) !disc_overflow);

  a_discard_level :
  assert property (@(posedge clk) disable iff (rst) int'(walk_level) <= DISC_DEPTH);

  a_event_backlog :
  assert property (@(posedge clk) disable iff (rst) event_pending < 6'd60);

  a_pop_head_valid :
  assert property (@(posedge clk) disable iff (rst) pop_valid |-> ctx_head_valid[pop_ctx]);

  // --------------------------------------------------------------------------
  // Beat stream
  // --------------------------------------------------------------------------
  a_beat_hold :
  assert property (@(posedge clk) disable iff (rst || flush_active)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat_data
  ) && $stable(
      beat_keep
  ) && $stable(
      beat_last
  ) && $stable(
      beat_cell_end
  ));

  a_beat_keep_full :
  assert property (@(posedge clk) disable iff (rst)
      beat_valid && !beat_last |-> beat_keep == {`ATQ_KEEP_W{1'b1}});

  a_beat_keep_last :
  assert property (@(posedge clk) disable iff (rst)
      beat_valid && beat_last |-> beat_keep != '0 && ((beat_keep & (beat_keep + 1'b1)) == '0));

  a_beat_err_last :
  assert property (@(posedge clk) disable iff (rst) beat_valid && beat_err |-> beat_last);

  a_beat_last_ends_cell :
  assert property (@(posedge clk) disable iff (rst) beat_valid && beat_last |-> beat_cell_end);

  // --------------------------------------------------------------------------
  // Place ownership
  // --------------------------------------------------------------------------
  logic [CELL_DEPTH-1:0] owned;

  always_ff @(posedge clk) begin
    if (rst) begin
      owned <= '0;
    end else begin
      if (free_valid) owned[free_addr] <= 1'b0;
      if (rel_valid) owned[rel_addr] <= 1'b1;
    end
  end

  a_release_new_place :
  assert property (@(posedge clk) disable iff (rst) rel_valid |-> !owned[rel_addr]);

  a_free_once :
  assert property (@(posedge clk) disable iff (rst) free_valid |-> owned[free_addr]);

  a_read_owned :
  assert property (@(posedge clk) disable iff (rst) rd_req |-> owned[rd_addr]);

  // --------------------------------------------------------------------------
  // Discard credits
  // --------------------------------------------------------------------------
  // Cells freed by the walker and not yet credited, per source and group
  int   uncredited                                                       [N_PORTS][2];
  logic credit_over;
  logic credit_left;

  wire  credit_take = rasm_credit_valid && rasm_credit_ready;
  wire  walk_idle = !walk_busy && walk_level == '0 && !rasm_credit_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (uncredited[i, j]) uncredited[i][j] <= 0;
    end else begin
      for (int src = 0; src < N_PORTS; src++) begin
        for (int grp = 0; grp < 2; grp++) begin
          int value;
          value = uncredited[src][grp];
          if (flush_active) value = 0;
          if (walk_free && !flush_active && int'(walk_ctx[PORT_W-1:0]) == src &&
              (walk_ctx[CTX_W-1-:2] == `ATQ_PROT_CLASS) == grp[0]) begin
            value = value + 1;
          end
          if (credit_take && int'(rasm_credit_src) == src && rasm_credit_prot == grp[0]) begin
            value = value - int'(rasm_credit_count);
          end
          uncredited[src][grp] <= value;
        end
      end
    end
  end

  always_comb begin
    credit_over = 1'b0;
    credit_left = 1'b0;
    for (int src = 0; src < N_PORTS; src++) begin
      for (int grp = 0; grp < 2; grp++) begin
        if (uncredited[src][grp] < 0) credit_over = 1'b1;
        if (uncredited[src][grp] != 0) credit_left = 1'b1;
      end
    end
  end

  a_credit_after_free :
  assert property (@(posedge clk) disable iff (rst) !credit_over);

  a_credit_all_returned :
  assert property (@(posedge clk) disable iff (rst) walk_idle |-> !credit_left);

  a_credit_count :
  assert property (@(posedge clk) disable iff (rst) rasm_credit_valid |-> rasm_credit_count != '0);

  a_credit_hold :
  assert property (@(posedge clk) disable iff (rst)
      rasm_credit_valid && !rasm_credit_ready |=> flush_active || (rasm_credit_valid &&
          $stable(
      rasm_credit_src
  ) && $stable(
      rasm_credit_prot
  ) && $stable(
      rasm_credit_count
  )));

  // --------------------------------------------------------------------------
  // Per-context packet and cell order
  // --------------------------------------------------------------------------
  // Open chains and complete packets are mirrored from the release stream,
  // then every pop and every read is compared with the front.
  logic [           ADDR_W-1:0] open_cells  [CTXS][$];
  logic [           ADDR_W-1:0] queued_cells[CTXS][$];
  logic [ADDR_W+`ATQ_LEN_W+5:0] queued_pkts [CTXS][$];
  logic                         order_error;
  int                           read_left;
  logic [            CTX_W-1:0] read_ctx;

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (open_cells[c]) open_cells[c].delete();
      foreach (queued_cells[c]) queued_cells[c].delete();
      foreach (queued_pkts[c]) queued_pkts[c].delete();
      order_error <= 1'b0;
      read_left   <= 0;
      read_ctx    <= '0;
    end else begin
      order_error <= 1'b0;

      // A flush discards everything but the rest of the packet being read
      if (flush_active) begin
        foreach (open_cells[c]) open_cells[c].delete();
        foreach (queued_pkts[c]) queued_pkts[c].delete();
        for (int c = 0; c < CTXS; c++) begin
          if (c != int'(read_ctx)) queued_cells[c].delete();
          else while (queued_cells[c].size() > read_left) void'(queued_cells[c].pop_back());
        end
      end

      if (gap_alone && !flush_active) open_cells[gap_ctx].delete();

      if (r_valid && !flush_active) begin
        if (new_chain) open_cells[r_ctx].delete();
        open_cells[r_ctx].push_back(r_addr);
        if (complete) begin
          if (open_cells[r_ctx][0] != complete_first) order_error <= 1'b1;
          queued_pkts[r_ctx].push_back({complete_first, complete_len, 6'(open_cells[r_ctx].size())
                                       });
          foreach (open_cells[r_ctx][n]) queued_cells[r_ctx].push_back(open_cells[r_ctx][n]);
        end
        if (r_last) open_cells[r_ctx].delete();
      end

      if (pop_valid) begin
        if (read_left != 0 || queued_pkts[pop_ctx].size() == 0) begin
          order_error <= 1'b1;
        end else begin
          if (queued_pkts[pop_ctx][0][ADDR_W+`ATQ_LEN_W+5:`ATQ_LEN_W+6] != pop_first ||
              queued_pkts[pop_ctx][0][`ATQ_LEN_W+5:6] != pop_len) begin
            order_error <= 1'b1;
          end
          read_left <= int'(queued_pkts[pop_ctx][0][5:0]);
          read_ctx  <= pop_ctx;
          void'(queued_pkts[pop_ctx].pop_front());
        end
      end

      if (rd_req) begin
        if (read_left == 0 || queued_cells[read_ctx].size() == 0 ||
            queued_cells[read_ctx][0] != rd_addr) begin
          order_error <= 1'b1;
        end else begin
          void'(queued_cells[read_ctx].pop_front());
        end
        read_left <= read_left - 1;
      end
    end
  end

  a_context_order :
  assert property (@(posedge clk) disable iff (rst) !order_error);

  // --------------------------------------------------------------------------
  // Flush
  // --------------------------------------------------------------------------
  a_flush_no_credit :
  assert property (@(posedge clk) disable iff (rst) flush_active |-> !rasm_credit_valid);

  a_flush_no_beat :
  assert property (@(posedge clk) disable iff (rst) flush_active |-> !beat_valid);

  a_flush_no_pop :
  assert property (@(posedge clk) disable iff (rst) flush_active |-> !pop_valid);

  a_flush_no_complete :
  assert property (@(posedge clk) disable iff (rst) flush_active |-> !complete);

  // Idle means no cell of the egress RAM left in the unit
  a_idle_empty :
  assert property (@(posedge clk) disable iff (rst)
      rasm_idle |-> owned == '0 && !rasm_credit_valid && !beat_valid && read_left == 0);

endmodule

bind atq_rasm atq_rasm_chk #(
    .N_PORTS   (N_PORTS),
    .CELL_DEPTH(CELL_DEPTH),
    .CTXS      (CTXS),
    .CTX_W     (CTX_W)
) u_rasm_chk (
    .clk              (clk),
    .rst              (rst),
    .flush_active     (flush_active),
    .rasm_idle        (rasm_idle),
    .rel_valid        (rel_valid),
    .rel_addr         (rel_addr),
    .rd_req           (rd_req),
    .rd_addr          (rd_addr),
    .rd_valid         (rd_valid),
    .free_valid       (free_valid),
    .free_addr        (free_addr),
    .rasm_credit_valid(rasm_credit_valid),
    .rasm_credit_ready(rasm_credit_ready),
    .rasm_credit_src  (rasm_credit_src),
    .rasm_credit_prot (rasm_credit_prot),
    .rasm_credit_count(rasm_credit_count),
    .ctx_head_valid   (ctx_head_valid),
    .beat_valid       (beat_valid),
    .beat_ready       (beat_ready),
    .beat_data        (beat_data),
    .beat_keep        (beat_keep),
    .beat_last        (beat_last),
    .beat_cell_end    (beat_cell_end),
    .beat_err         (beat_err),
    .r_valid          (u_ctx.r_valid_reg),
    .r_addr           (u_ctx.r_addr_reg),
    .r_ctx            (u_ctx.r_ctx_reg),
    .r_last           (u_ctx.r_last_reg),
    .new_chain        (u_ctx.new_chain),
    .complete         (u_ctx.complete),
    .complete_first   (u_ctx.chain_head),
    .complete_len     (u_ctx.r_len_reg),
    .gap_alone        (u_ctx.disc_gap_valid),
    .gap_ctx          (u_ctx.g_ctx_reg),
    .pop_valid        (pop_valid),
    .pop_ctx          (pop_ctx),
    .pop_first        (pop_first),
    .pop_len          (pop_len),
    .walk_free        (walk_free_valid),
    .walk_ctx         (u_walk.ctx_reg),
    .walk_busy        (u_walk.busy_reg),
    .walk_level       (u_walk.level_reg),
    .disc_overflow    (u_walk.overflow),
    .meta_count       ({1'b0, u_read.u_meta_fifo.count}),
    .cell_count       (u_read.fifo_level),
    .cell_push        (u_read.cell_push),
    .event_pending    (pending_reg)
);
