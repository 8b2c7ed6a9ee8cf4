// ============================================================================
// atq_rsq.v : egress resequencer and buffer control
// ============================================================================
`include "atq_defs.vh"

module atq_rsq #(
    parameter N_PORTS    = 16,
    parameter PORT_INDEX = 0,
    parameter CELL_DEPTH = 1024,
    parameter SEQ_WINDOW = 64
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire [  `ATQ_PHASE_W-1:0] slot_phase,
    // The slot start is implied by the phase, and the outlet sideband reaches
    // this unit already decoded by the plane monitor on chk_sb_id.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      slot_start,
    input  wire [   `ATQ_SLOT_W-1:0] slot_count,
    input  wire                      s_p0_valid,
    input  wire [   `ATQ_BEAT_W-1:0] s_p0_data,
    input  wire [`ATQ_SB_CODE_W-1:0] s_p0_sb,
    input  wire                      s_p1_valid,
    input  wire [   `ATQ_BEAT_W-1:0] s_p1_data,
    input  wire [`ATQ_SB_CODE_W-1:0] s_p1_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    // A failed cell is identified by the destination, source and class of
    // its sideband, and the upper identity bits are not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      chk_p0_valid,
    input  wire                      chk_p0_crc_ok,
    input  wire                      chk_p0_sb_ok,
    input  wire [`ATQ_SB_DATA_W-1:0] chk_p0_sb_id,
    input  wire                      chk_p0_sb_unc,
    input  wire                      chk_p1_valid,
    input  wire                      chk_p1_crc_ok,
    input  wire                      chk_p1_sb_ok,
    input  wire [`ATQ_SB_DATA_W-1:0] chk_p1_sb_id,
    input  wire                      chk_p1_sb_unc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      tw_p0_out_valid,
    input  wire                      tw_p0_out_elim,
    input  wire                      tw_p0_out_stale,
    input  wire                      tw_p0_out_sole,
    input  wire                      tw_p1_out_valid,
    input  wire                      tw_p1_out_elim,
    input  wire                      tw_p1_out_stale,
    input  wire                      tw_p1_out_sole,
    input  wire                      gap_arm_all_in,
    output wire                      gap_arm_all_out,
    output wire                      rel_valid,
    output wire [   `ATQ_ADDR_W-1:0] rel_addr,
    output wire [   `ATQ_PORT_W-1:0] rel_src,
    output wire [  `ATQ_CLASS_W-1:0] rel_class,
    output wire                      rel_first,
    output wire                      rel_last,
    output wire [  `ATQ_INDEX_W-1:0] rel_index,
    output wire [  `ATQ_BYTES_W-1:0] rel_bytes,
    output wire [    `ATQ_LEN_W-1:0] rel_pkt_len,
    output wire                      gap_valid,
    output wire [   `ATQ_PORT_W-1:0] gap_src,
    output wire [  `ATQ_CLASS_W-1:0] gap_class,
    input  wire                      rd_req,
    input  wire [   `ATQ_ADDR_W-1:0] rd_addr,
    output wire                      rd_valid,
    output wire [   `ATQ_CELL_W-1:0] rd_cell,
    output wire                      rd_unc,
    input  wire                      free_valid,
    input  wire [   `ATQ_ADDR_W-1:0] free_addr,
    output wire                      rsq_credit_valid,
    input  wire                      rsq_credit_ready,
    output wire [   `ATQ_PORT_W-1:0] rsq_credit_src,
    output wire                      rsq_credit_prot,
    output wire [ `ATQ_CREDIT_W-1:0] rsq_credit_count,
    input  wire [   `ATQ_SLOT_W-1:0] cfg_gap_age,
    input  wire                      flush_active,
    input  wire                      flush_restore_early,
    output wire                      rsq_idle,
    output wire                      rsq_force_idle,
    output wire [     `ATQ_EV_W-1:0] ev
);

  localparam SEQ_W = `ATQ_SEQ_W;
  localparam ADDR_W = `ATQ_ADDR_W;
  localparam FLOWS = N_PORTS * `ATQ_CLASSES;
  localparam FLOW_W = $clog2(FLOWS);
  localparam SRC_W = $clog2(N_PORTS);
  localparam WIN_W = $clog2(SEQ_WINDOW);
  localparam INFO_W = 2 + `ATQ_INDEX_W + `ATQ_BYTES_W + `ATQ_LEN_W;
  localparam ID_W = 10;
  localparam USED_W = $clog2(CELL_DEPTH + 1);
  localparam DISC_DEPTH = 4;
  localparam DISC_CW = $clog2(DISC_DEPTH + 1);

  // ==========================================================================
  // Outlet staging
  // ==========================================================================
  wire                   staged;
  wire [     FLOW_W-1:0] lookup_flow;
  wire [      FLOWS-1:0] lookup_sel;
  wire [      SEQ_W-1:0] lookup_seq;
  wire                   hard_valid;
  wire [     FLOW_W-1:0] hard_flow;
  wire                   soft_valid;
  wire [     FLOW_W-1:0] soft_flow;
  wire                   arr_valid;
  wire [`ATQ_CELL_W-1:0] arr_cell;
  wire                   arr_crc_ok;
  wire                   arr_sb_ok;
  wire [       ID_W-1:0] arr_sb_id;
  wire                   arr_sb_unc;
  wire                   arr_tw_valid;
  wire                   arr_tw_elim;
  wire                   arr_tw_stale;
  wire                   arr_tw_sole;

  atq_rsq_arrive #(
      .N_PORTS(N_PORTS),
      .ID_W   (ID_W)
  ) u_arrive (
      .clk            (clk),
      .rst            (rst),
      .slot_phase     (slot_phase),
      .s_p0_valid     (s_p0_valid),
      .s_p0_data      (s_p0_data),
      .s_p1_valid     (s_p1_valid),
      .s_p1_data      (s_p1_data),
      .chk_p0_valid   (chk_p0_valid),
      .chk_p0_crc_ok  (chk_p0_crc_ok),
      .chk_p0_sb_ok   (chk_p0_sb_ok),
      .chk_p0_sb_id   (chk_p0_sb_id[ID_W-1:0]),
      .chk_p0_sb_unc  (chk_p0_sb_unc),
      .chk_p1_valid   (chk_p1_valid),
      .chk_p1_crc_ok  (chk_p1_crc_ok),
      .chk_p1_sb_ok   (chk_p1_sb_ok),
      .chk_p1_sb_id   (chk_p1_sb_id[ID_W-1:0]),
      .chk_p1_sb_unc  (chk_p1_sb_unc),
      .tw_p0_out_valid(tw_p0_out_valid),
      .tw_p0_out_elim (tw_p0_out_elim),
      .tw_p0_out_stale(tw_p0_out_stale),
      .tw_p0_out_sole (tw_p0_out_sole),
      .tw_p1_out_valid(tw_p1_out_valid),
      .tw_p1_out_elim (tw_p1_out_elim),
      .tw_p1_out_stale(tw_p1_out_stale),
      .tw_p1_out_sole (tw_p1_out_sole),
      .staged         (staged),
      .lookup_flow    (lookup_flow),
      .lookup_sel     (lookup_sel),
      .lookup_seq     (lookup_seq),
      .hard_valid     (hard_valid),
      .hard_flow      (hard_flow),
      .soft_valid     (soft_valid),
      .soft_flow      (soft_flow),
      .arr_valid      (arr_valid),
      .arr_cell       (arr_cell),
      .arr_crc_ok     (arr_crc_ok),
      .arr_sb_ok      (arr_sb_ok),
      .arr_sb_id      (arr_sb_id),
      .arr_sb_unc     (arr_sb_unc),
      .arr_tw_valid   (arr_tw_valid),
      .arr_tw_elim    (arr_tw_elim),
      .arr_tw_stale   (arr_tw_stale),
      .arr_tw_sole    (arr_tw_sole)
  );

  // ==========================================================================
  // Arrival decode
  // ==========================================================================
  // A flushed egress takes every cell in and discards it. A good copy that
  // its twin record eliminates never reaches the flow rules, and a stale copy
  // is kept or eliminated there by its sequence number. An answer that is
  // missing counts as that of an unpaired cell.
  wire arr_intact = arr_valid && arr_crc_ok && arr_sb_ok;
  wire arr_flush = arr_valid && flush_active;
  wire arr_elim = arr_intact && !flush_active && arr_tw_valid && arr_tw_elim;
  wire arr_good = arr_intact && !flush_active && !arr_elim;
  wire arr_stale = arr_good && arr_tw_valid && arr_tw_stale;
  wire arr_bad = arr_valid && !(arr_crc_ok && arr_sb_ok);
  wire arr_failed = arr_bad && !flush_active;
  wire arr_sole = !arr_tw_valid || arr_tw_sole;

  wire [`ATQ_PORT_W-1:0] hdr_src = arr_cell[`ATQ_HDR_SRC];
  wire [`ATQ_CLASS_W-1:0] hdr_class = arr_cell[`ATQ_HDR_CLASS];
  wire [INFO_W-1:0] arr_info = {
    arr_cell[`ATQ_HDR_FIRST],
    arr_cell[`ATQ_HDR_LAST],
    arr_cell[`ATQ_HDR_INDEX],
    arr_cell[`ATQ_HDR_BYTES],
    arr_cell[`ATQ_HDR_LEN]
  };

  // Identity of a failed cell: header when its CRC held, else the sideband
  wire [`ATQ_PORT_W-1:0] id_dest = arr_crc_ok ? arr_cell[`ATQ_HDR_DEST] : arr_sb_id[`ATQ_SB_DEST];
  wire [`ATQ_PORT_W-1:0] id_src = arr_crc_ok ? hdr_src : arr_sb_id[`ATQ_SB_SRC];
  wire [`ATQ_CLASS_W-1:0] id_class = arr_crc_ok ? hdr_class : arr_sb_id[`ATQ_SB_CLASS];
  wire                    id_known   = (arr_crc_ok || !arr_sb_unc)
                                    && (id_dest == PORT_INDEX[`ATQ_PORT_W-1:0])
                                    && ({1'b0, id_src} < N_PORTS[`ATQ_PORT_W:0]);
  wire [FLOW_W-1:0] fail_flow = {id_src[SRC_W-1:0], id_class};
  wire fail_known = arr_failed && id_known;
  wire fail_arm = fail_known && arr_sole;
  wire fail_blind = arr_bad && !id_known;

  // ==========================================================================
  // Flow state and release pick
  // ==========================================================================
  wire store;
  wire park;
  wire alloc = store || park;
  wire [FLOW_W-1:0] arr_flow;
  wire [WIN_W-1:0] store_pos;
  wire dropped;
  wire stale_elim;
  wire pick_valid;
  wire [FLOW_W-1:0] pick_flow;
  wire [FLOWS-1:0] pick_sel;
  wire pick_forced;
  wire flush_step;
  wire rel_go;
  wire [FLOW_W-1:0] rel_flow;
  wire [WIN_W-1:0] rel_pos;
  wire rel_gap;
  wire gap_alone;
  wire place_valid;
  wire [FLOW_W-1:0] place_flow;
  wire [WIN_W-1:0] place_pos;
  wire [FLOWS-1:0] flow_ready;
  wire [FLOWS-1:0] flow_pend;
  wire [FLOWS-1:0] flow_held;
  wire force_valid;
  wire [FLOW_W-1:0] force_flow;
  wire park_idle;

  atq_rsq_flow #(
      .N_PORTS   (N_PORTS),
      .SEQ_WINDOW(SEQ_WINDOW)
  ) u_flow (
      .clk                (clk),
      .rst                (rst),
      .slot_count         (slot_count),
      .cfg_gap_age        (cfg_gap_age),
      .flush_active       (flush_active),
      .flush_restore_early(flush_restore_early),
      .gap_arm_all_in     (gap_arm_all_in),
      .lookup_flow        (lookup_flow),
      .lookup_sel         (lookup_sel),
      .lookup_seq         (lookup_seq),
      .arr_good           (arr_good),
      .arr_stale          (arr_stale),
      .fail_arm           (fail_arm),
      .fail_flow          (fail_flow),
      .pick_valid         (pick_valid),
      .pick_flow          (pick_flow),
      .pick_sel           (pick_sel),
      .pick_forced        (pick_forced),
      .flush_step         (flush_step),
      .arr_flow           (arr_flow),
      .store              (store),
      .park               (park),
      .store_pos          (store_pos),
      .dropped            (dropped),
      .stale_elim         (stale_elim),
      .rel_go             (rel_go),
      .rel_flow           (rel_flow),
      .rel_pos            (rel_pos),
      .rel_gap            (rel_gap),
      .gap_alone          (gap_alone),
      .place_valid        (place_valid),
      .place_flow         (place_flow),
      .place_pos          (place_pos),
      .flow_ready         (flow_ready),
      .flow_pend          (flow_pend),
      .flow_held          (flow_held),
      .force_valid        (force_valid),
      .force_flow         (force_flow),
      .park_idle          (park_idle)
  );

  atq_rsq_pick #(
      .N_PORTS(N_PORTS)
  ) u_pick (
      .clk         (clk),
      .rst         (rst),
      .slot_phase  (slot_phase),
      .flush_active(flush_active),
      .flow_ready  (flow_ready),
      .flow_pend   (flow_pend),
      .flow_held   (flow_held),
      .force_valid (force_valid),
      .force_flow  (force_flow),
      .hard_valid  (hard_valid),
      .hard_flow   (hard_flow),
      .soft_valid  (soft_valid),
      .soft_flow   (soft_flow),
      .pick_valid  (pick_valid),
      .pick_flow   (pick_flow),
      .pick_sel    (pick_sel),
      .pick_forced (pick_forced)
  );

  // ==========================================================================
  // Free list and cell RAM
  // ==========================================================================
  // Places of held cells discarded by a flush return through a short queue
  // that yields to the frees of the reassembly.
  wire [ ADDR_W-1:0] alloc_addr;
  wire               rd_cor;
  wire               disc_push;
  wire [ ADDR_W-1:0] disc_addr;
  wire [DISC_CW-1:0] disc_count;
  wire               disc_valid;
  wire [ ADDR_W-1:0] disc_head;
  wire               disc_pop = disc_valid && !free_valid;
  wire               list_free = free_valid || disc_pop;
  wire [ ADDR_W-1:0] list_addr = free_valid ? free_addr : disc_head;

  atq_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(DISC_DEPTH)
  ) u_discard (
      .clk    (clk),
      .rst    (rst),
      .s_valid(disc_push),
      .s_ready(),
      .s_data (disc_addr),
      .m_valid(disc_valid),
      .m_ready(disc_pop),
      .m_data (disc_head),
      .count  (disc_count)
  );

  atq_rsq_free #(
      .CELL_DEPTH(CELL_DEPTH)
  ) u_free (
      .clk          (clk),
      .rst          (rst),
      .alloc        (alloc),
      .alloc_ready  (),
      .alloc_addr   (alloc_addr),
      .free_valid   (list_free),
      .free_addr    (list_addr),
      .free_overflow()
  );

  atq_rsq_buf #(
      .CELL_DEPTH(CELL_DEPTH)
  ) u_buf (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .wr_valid  (alloc),
      .wr_addr   (alloc_addr),
      .wr_cell   (arr_cell),
      .rd_req    (rd_req),
      .rd_addr   (rd_addr),
      .rd_valid  (rd_valid),
      .rd_cell   (rd_cell),
      .rd_unc    (rd_unc),
      .rd_cor    (rd_cor)
  );

  // Places in use, for the flush idle state
  reg [USED_W-1:0] used_reg;

  always @(posedge clk) begin
    if (rst) begin
      used_reg <= {USED_W{1'b0}};
    end else if (alloc && !list_free) begin
      used_reg <= used_reg + 1'b1;
    end else if (list_free && !alloc) begin
      used_reg <= used_reg - 1'b1;
    end
  end

  // ==========================================================================
  // Release pipeline
  // ==========================================================================
  wire       out_busy;
  wire [1:0] out_in_flight;

  atq_rsq_out #(
      .N_PORTS   (N_PORTS),
      .CELL_DEPTH(CELL_DEPTH),
      .SEQ_WINDOW(SEQ_WINDOW)
  ) u_out (
      .clk         (clk),
      .rst         (rst),
      .flush_active(flush_active),
      .store       (store),
      .park        (park),
      .store_flow  (arr_flow),
      .store_pos   (store_pos),
      .store_addr  (alloc_addr),
      .store_info  (arr_info),
      .rel_go      (rel_go),
      .rel_flow    (rel_flow),
      .rel_pos     (rel_pos),
      .rel_gap     (rel_gap),
      .gap_alone   (gap_alone),
      .place_valid (place_valid),
      .place_flow  (place_flow),
      .place_pos   (place_pos),
      .busy        (out_busy),
      .in_flight   (out_in_flight),
      .rel_valid   (rel_valid),
      .rel_addr    (rel_addr),
      .rel_src     (rel_src),
      .rel_class   (rel_class),
      .rel_first   (rel_first),
      .rel_last    (rel_last),
      .rel_index   (rel_index),
      .rel_bytes   (rel_bytes),
      .rel_pkt_len (rel_pkt_len),
      .gap_valid   (gap_valid),
      .gap_src     (gap_src),
      .gap_class   (gap_class),
      .disc_push   (disc_push),
      .disc_addr   (disc_addr)
  );

  // A flush discards held cells in phases 1 to 3 only, so that their events
  // two cycles later never meet the arrival discards of phases 1 and 2, and
  // only while the discard queue has room for every cell in the pipeline.
  assign flush_step = (slot_phase >= 3'd1) && (slot_phase <= 3'd3)
                   && ({1'b0, disc_count} + {{(DISC_CW - 1) {1'b0}}, out_in_flight}
                       < DISC_DEPTH[DISC_CW:0]);

  // ==========================================================================
  // Credit returns
  // ==========================================================================
  // Failed cells of known flow, dropped cells and eliminated copies give back
  // one credit each, at most one per cycle. An eliminated copy, stale or not,
  // is always of the protected group. A flush returns nothing and empties the
  // queue, because the scheduler restores the counters when the flush ends.
  localparam CREDIT_DEPTH = 4;

  wire elim_any = arr_elim || stale_elim;
  wire credit_push = fail_known || dropped || elim_any;
  wire [`ATQ_PORT_W-1:0] credit_src = fail_known ? id_src : hdr_src;
  wire credit_prot = elim_any || ((fail_known ? id_class : hdr_class) == `ATQ_PROT_CLASS);
  wire credit_valid;
  wire [`ATQ_PORT_W:0] credit_head;

  atq_fifo #(
      .WIDTH(`ATQ_PORT_W + 1),
      .DEPTH(CREDIT_DEPTH)
  ) u_credit (
      .clk    (clk),
      .rst    (rst),
      .s_valid(credit_push),
      .s_ready(),
      .s_data ({credit_src, credit_prot}),
      .m_valid(credit_valid),
      .m_ready(rsq_credit_ready || flush_active),
      .m_data (credit_head),
      .count  ()
  );

  assign rsq_credit_valid = credit_valid && !flush_active;
  assign rsq_credit_src   = credit_head[`ATQ_PORT_W:1];
  assign rsq_credit_prot  = credit_head[0];
  assign rsq_credit_count = {{(`ATQ_CREDIT_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Flush idle
  // ==========================================================================
  reg idle_reg;

  always @(posedge clk) begin
    if (rst) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= (used_reg == {USED_W{1'b0}}) && !alloc && !staged && !pick_valid
               && !out_busy && !disc_valid && !credit_valid;
    end
  end

  assign rsq_idle       = idle_reg;
  assign rsq_force_idle = park_idle;

  // ==========================================================================
  // Events
  // ==========================================================================
  // Arrival discards and pipeline discards of a flush can meet in one cycle
  // only when the flush starts, so their count waits in a small backlog.
  localparam FLUSH_PEND_W = 3;

  reg [`ATQ_EV_W-1:0] ev_reg;
  reg [`ATQ_EV_W-1:0] ev_next;
  reg arm_out_reg;
  reg [FLUSH_PEND_W-1:0] flush_pend_reg;

  wire flush_event = (flush_pend_reg != {FLUSH_PEND_W{1'b0}});
  wire [FLUSH_PEND_W-1:0] flush_pend_next = flush_pend_reg
                                          + {{(FLUSH_PEND_W - 1) {1'b0}}, arr_flush}
                                          + {{(FLUSH_PEND_W - 1) {1'b0}}, disc_push}
                                          - {{(FLUSH_PEND_W - 1) {1'b0}}, flush_event};

  // A gap alone skips no sequence number, so only a release that carries a
  // gap counts as a declared gap.
  always @* begin
    ev_next                      = {`ATQ_EV_W{1'b0}};
    ev_next[`ATQ_EV_RSQ_FAILED]  = arr_failed;
    ev_next[`ATQ_EV_RSQ_LATE]    = dropped;
    ev_next[`ATQ_EV_RSQ_GAP]     = gap_valid && rel_valid;
    ev_next[`ATQ_EV_RSQ_ELIM]    = elim_any;
    ev_next[`ATQ_EV_EGR_ECC_COR] = rd_cor;
    ev_next[`ATQ_EV_EGR_ECC_UNC] = rd_unc;
    ev_next[`ATQ_EV_RSQ_FLUSH]   = flush_event;
  end

  always @(posedge clk) begin
    if (rst) begin
      ev_reg         <= {`ATQ_EV_W{1'b0}};
      arm_out_reg    <= 1'b0;
      flush_pend_reg <= {FLUSH_PEND_W{1'b0}};
    end else begin
      ev_reg         <= ev_next;
      arm_out_reg    <= fail_blind;
      flush_pend_reg <= flush_pend_next;
    end
  end

  assign ev              = ev_reg;
  assign gap_arm_all_out = arm_out_reg;

endmodule
