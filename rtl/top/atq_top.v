// ============================================================================
// atq_top.v : Antequera-SF switch top level
// ============================================================================
`include "atq_defs.vh"

module atq_top #(
    parameter N_PORTS    = 16,
    parameter CELL_DEPTH = `ATQ_CELL_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // Ingress streams
    input  wire [             N_PORTS-1:0] s_axis_tvalid,
    output wire [             N_PORTS-1:0] s_axis_tready,
    input  wire [ N_PORTS*`ATQ_BEAT_W-1:0] s_axis_tdata,
    input  wire [ N_PORTS*`ATQ_KEEP_W-1:0] s_axis_tkeep,
    input  wire [             N_PORTS-1:0] s_axis_tlast,
    input  wire [N_PORTS*`ATQ_TUSER_W-1:0] s_axis_tuser,

    // Egress streams
    output wire [             N_PORTS-1:0] m_axis_tvalid,
    input  wire [             N_PORTS-1:0] m_axis_tready,
    output wire [ N_PORTS*`ATQ_BEAT_W-1:0] m_axis_tdata,
    output wire [ N_PORTS*`ATQ_KEEP_W-1:0] m_axis_tkeep,
    output wire [             N_PORTS-1:0] m_axis_tlast,
    output wire [N_PORTS*`ATQ_TUSER_W-1:0] m_axis_tuser,

    // Register access
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`ATQ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pslverr,
    output wire                       irq
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam N = N_PORTS;
  localparam SEQ_WINDOW = CELL_DEPTH / N_PORTS;
  localparam CTXS = N_PORTS * `ATQ_CLASSES;
  localparam CTX_W = $clog2(CTXS);
  localparam BW = `ATQ_BEAT_W;
  localparam SBW = `ATQ_SB_CODE_W;
  localparam SBD = `ATQ_SB_DATA_W;
  localparam EVW = `ATQ_EV_W;
  localparam VW = `ATQ_VOQ_W;
  localparam CW = `ATQ_CREDIT_W;
  localparam PW = `ATQ_PORT_W;

  // --------------------------------------------------------------------------
  // Reset and slot timing
  // --------------------------------------------------------------------------
  wire                    rst;
  wire [`ATQ_PHASE_W-1:0] slot_phase;
  wire                    slot_start;
  wire [ `ATQ_SLOT_W-1:0] slot_count;

  atq_rst_sync u_rst_sync (
      .clk     (clk),
      .rst_n_in(rst_n),
      .rst     (rst)
  );

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count(slot_count)
  );

  // --------------------------------------------------------------------------
  // Configuration and status
  // --------------------------------------------------------------------------
  wire                        cfg_sched_en;
  wire [                 3:0] cfg_tau;
  wire [                 4:0] cfg_depth;
  wire [                15:0] cfg_class_wt;
  wire [     `ATQ_PLANES-1:0] cfg_plane_enable;
  wire                        plane_ctrl_write;
  wire [      `ATQ_AGE_W-1:0] cfg_aging;
  wire [      `ATQ_LAG_W-1:0] cfg_lag;
  wire [                15:0] cfg_gap_age;
  wire                        cfg_inj_enable;
  wire                        cfg_inj_plane;
  wire [              PW-1:0] cfg_inj_ingress;
  wire                        cfg_inj_all;
  wire [                 8:0] cfg_inj_bit;
  wire [               N-1:0] cfg_in_disable;
  wire [               N-1:0] cfg_out_disable;
  wire [               N-1:0] cfg_in_flush;
  wire [               N-1:0] cfg_out_flush;
  wire [                15:0] cfg_pmon_window;
  wire [                 7:0] cfg_pmon_thresh;
  wire [            N*CW-1:0] cfg_voq_thresh;
  wire [          N*4*CW-1:0] cfg_class_thresh;
  wire [            N*32-1:0] cfg_prot_bucket;
  wire [            N*32-1:0] cfg_shaper;
  wire [            N*24-1:0] cfg_class_quantum;
  wire [           N*N*4-1:0] cfg_in_weight;
  wire [        N*N*2*CW-1:0] cfg_quota;

  wire [     `ATQ_PLANES-1:0] planes_in_service;
  wire [     `ATQ_PLANES-1:0] plane_quarantined;
  wire [     `ATQ_PLANES-1:0] plane_empty;
  wire [   `ATQ_PLANES*8-1:0] sb_cor_count;
  wire [   `ATQ_PLANES*8-1:0] sb_unc_count;
  wire [     `ATQ_PLANES-1:0] irq_plane_err;
  wire [     `ATQ_PLANES-1:0] irq_plane_drained;
  wire [               N-1:0] inj_done;
  wire [               N-1:0] in_flush_done;
  wire [               N-1:0] quota_full;

  // --------------------------------------------------------------------------
  // Ingress to scheduler and data path
  // --------------------------------------------------------------------------
  wire [     N*`ATQ_VOQS-1:0] voq_pending;
  wire [     N*`ATQ_VOQS-1:0] voq_head_last;
  wire [               N-1:0] grant_valid;
  wire [            N*VW-1:0] grant_voq;
  wire [               N-1:0] sched_valid;
  wire [               N-1:0] sched_two;
  wire [            N*VW-1:0] sched_voq_a;
  wire [            N*VW-1:0] sched_voq_b;
  wire [               N-1:0] sched_pop;
  wire [               N-1:0] fetch_valid;
  wire [            N*VW-1:0] fetch_voq;
  wire [               N-1:0] cell_valid;
  wire [N*`ATQ_PAYLOAD_W-1:0] cell_payload;
  wire [               N-1:0] cell_first;
  wire [               N-1:0] cell_last;
  wire [  N*`ATQ_INDEX_W-1:0] cell_index;
  wire [  N*`ATQ_BYTES_W-1:0] cell_bytes;
  wire [    N*`ATQ_LEN_W-1:0] cell_pkt_len;
  wire [               N-1:0] cell_error;

  // --------------------------------------------------------------------------
  // Plane inlets and outlets
  // --------------------------------------------------------------------------
  wire [               N-1:0] in_p0_valid;
  wire [            N*BW-1:0] in_p0_data;
  wire [           N*SBW-1:0] in_p0_sb;
  wire [               N-1:0] in_p0_credit;
  wire [               N-1:0] in_p1_valid;
  wire [            N*BW-1:0] in_p1_data;
  wire [           N*SBW-1:0] in_p1_sb;
  wire [               N-1:0] in_p1_credit;
  wire [               N-1:0] out_p0_valid;
  wire [            N*BW-1:0] out_p0_data;
  wire [           N*SBW-1:0] out_p0_sb;
  wire [               N-1:0] out_p1_valid;
  wire [            N*BW-1:0] out_p1_data;
  wire [           N*SBW-1:0] out_p1_sb;

  // Outlet verdicts, plane 0 links in the low half
  wire [             2*N-1:0] chk_valid;
  wire [             2*N-1:0] chk_crc_ok;
  wire [             2*N-1:0] chk_sb_ok;
  wire [         2*N*SBD-1:0] chk_sb_id;
  wire [             2*N-1:0] chk_sb_unc;

  // --------------------------------------------------------------------------
  // Egress credit return and events
  // --------------------------------------------------------------------------
  wire [               N-1:0] credit_valid;
  wire [            N*PW-1:0] credit_src;
  wire [               N-1:0] credit_prot;
  wire [            N*CW-1:0] credit_count;
  wire [               N-1:0] gap_arm_all_out;
  wire                        gap_arm_all = |gap_arm_all_out;

  wire [           N*EVW-1:0] ing_ev;
  wire [           N*EVW-1:0] dc_ev;
  wire [           N*EVW-1:0] pmon_ev;
  wire [           N*EVW-1:0] rsq_ev;
  wire [           N*EVW-1:0] rasm_ev;
  wire [           N*EVW-1:0] egs_ev;
  wire [           N*EVW-1:0] ev = ing_ev | dc_ev | pmon_ev | rsq_ev | rasm_ev | egs_ev;

  // --------------------------------------------------------------------------
  // Scheduler
  // --------------------------------------------------------------------------
  atq_rsv #(
      .N_PORTS(N_PORTS)
  ) u_rsv (
      .clk              (clk),
      .rst              (rst),
      .slot_phase       (slot_phase),
      .slot_start       (slot_start),
      .slot_count       (slot_count),
      .voq_pending      (voq_pending),
      .voq_head_last    (voq_head_last),
      .grant_valid      (grant_valid),
      .grant_voq        (grant_voq),
      .sched_valid      (sched_valid),
      .sched_two        (sched_two),
      .sched_voq_a      (sched_voq_a),
      .sched_voq_b      (sched_voq_b),
      .sched_pop        (sched_pop),
      .credit_valid     (credit_valid),
      .credit_src       (credit_src),
      .credit_prot      (credit_prot),
      .credit_count     (credit_count),
      .planes_in_service(planes_in_service),
      .cfg_sched_en     (cfg_sched_en),
      .cfg_tau          (cfg_tau),
      .cfg_depth        (cfg_depth),
      .cfg_class_wt     (cfg_class_wt),
      .cfg_in_weight    (cfg_in_weight),
      .cfg_quota        (cfg_quota),
      .quota_full       (quota_full)
  );

  // --------------------------------------------------------------------------
  // Ingress ports
  // --------------------------------------------------------------------------
  genvar port;
  generate
    for (port = 0; port < N_PORTS; port = port + 1) begin : g_ingress
      atq_ing #(
          .N_PORTS   (N_PORTS),
          .CELL_DEPTH(CELL_DEPTH)
      ) u_ing (
          .clk             (clk),
          .rst             (rst),
          .s_axis_tvalid   (s_axis_tvalid[port]),
          .s_axis_tready   (s_axis_tready[port]),
          .s_axis_tdata    (s_axis_tdata[port*BW+:BW]),
          .s_axis_tkeep    (s_axis_tkeep[port*`ATQ_KEEP_W+:`ATQ_KEEP_W]),
          .s_axis_tlast    (s_axis_tlast[port]),
          .s_axis_tuser    (s_axis_tuser[port*`ATQ_TUSER_W+:`ATQ_TUSER_W]),
          .voq_pending     (voq_pending[port*`ATQ_VOQS+:`ATQ_VOQS]),
          .voq_head_last   (voq_head_last[port*`ATQ_VOQS+:`ATQ_VOQS]),
          .grant_valid     (grant_valid[port]),
          .grant_voq       (grant_voq[port*VW+:VW]),
          .fetch_valid     (fetch_valid[port]),
          .fetch_voq       (fetch_voq[port*VW+:VW]),
          .cell_valid      (cell_valid[port]),
          .cell_payload    (cell_payload[port*`ATQ_PAYLOAD_W+:`ATQ_PAYLOAD_W]),
          .cell_first      (cell_first[port]),
          .cell_last       (cell_last[port]),
          .cell_index      (cell_index[port*`ATQ_INDEX_W+:`ATQ_INDEX_W]),
          .cell_bytes      (cell_bytes[port*`ATQ_BYTES_W+:`ATQ_BYTES_W]),
          .cell_pkt_len    (cell_pkt_len[port*`ATQ_LEN_W+:`ATQ_LEN_W]),
          .cell_error      (cell_error[port]),
          .cfg_in_disable  (cfg_in_disable[port]),
          .cfg_out_disable (cfg_out_disable),
          .cfg_voq_thresh  (cfg_voq_thresh[port*CW+:CW]),
          .cfg_class_thresh(cfg_class_thresh[port*4*CW+:4*CW]),
          .cfg_in_flush    (cfg_in_flush[port]),
          .cfg_out_flush   (cfg_out_flush),
          .in_flush_done   (in_flush_done[port]),
          .ev              (ing_ev[port*EVW+:EVW])
      );

      atq_dc #(
          .N_PORTS   (N_PORTS),
          .PORT_INDEX(port)
      ) u_dc (
          .clk              (clk),
          .rst              (rst),
          .slot_phase       (slot_phase),
          .slot_start       (slot_start),
          .slot_count       (slot_count),
          .sched_valid      (sched_valid[port]),
          .sched_two        (sched_two[port]),
          .sched_voq_a      (sched_voq_a[port*VW+:VW]),
          .sched_voq_b      (sched_voq_b[port*VW+:VW]),
          .sched_pop        (sched_pop[port]),
          .fetch_valid      (fetch_valid[port]),
          .fetch_voq        (fetch_voq[port*VW+:VW]),
          .cell_valid       (cell_valid[port]),
          .cell_payload     (cell_payload[port*`ATQ_PAYLOAD_W+:`ATQ_PAYLOAD_W]),
          .cell_first       (cell_first[port]),
          .cell_last        (cell_last[port]),
          .cell_index       (cell_index[port*`ATQ_INDEX_W+:`ATQ_INDEX_W]),
          .cell_bytes       (cell_bytes[port*`ATQ_BYTES_W+:`ATQ_BYTES_W]),
          .cell_pkt_len     (cell_pkt_len[port*`ATQ_LEN_W+:`ATQ_LEN_W]),
          .cell_error       (cell_error[port]),
          .m_p0_valid       (in_p0_valid[port]),
          .m_p0_data        (in_p0_data[port*BW+:BW]),
          .m_p0_sb          (in_p0_sb[port*SBW+:SBW]),
          .m_p0_credit      (in_p0_credit[port]),
          .m_p1_valid       (in_p1_valid[port]),
          .m_p1_data        (in_p1_data[port*BW+:BW]),
          .m_p1_sb          (in_p1_sb[port*SBW+:SBW]),
          .m_p1_credit      (in_p1_credit[port]),
          .planes_in_service(planes_in_service),
          .cfg_inj_enable   (cfg_inj_enable),
          .cfg_inj_plane    (cfg_inj_plane),
          .cfg_inj_ingress  (cfg_inj_ingress),
          .cfg_inj_all      (cfg_inj_all),
          .cfg_inj_bit      (cfg_inj_bit),
          .inj_done         (inj_done[port]),
          .ev               (dc_ev[port*EVW+:EVW])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Planes
  // --------------------------------------------------------------------------
  atq_plane #(
      .N_PORTS(N_PORTS),
      .PLANE  (0)
  ) u_plane0 (
      .clk         (clk),
      .rst         (rst),
      .slot_phase  (slot_phase),
      .slot_start  (slot_start),
      .s_valid     (in_p0_valid),
      .s_data      (in_p0_data),
      .s_sb        (in_p0_sb),
      .s_credit    (in_p0_credit),
      .m_valid     (out_p0_valid),
      .m_data      (out_p0_data),
      .m_sb        (out_p0_sb),
      .cfg_aging   (cfg_aging),
      .plane_empty (plane_empty[0]),
      .sb_cor_count(sb_cor_count[0+:8]),
      .sb_unc_count(sb_unc_count[0+:8])
  );

  atq_plane #(
      .N_PORTS(N_PORTS),
      .PLANE  (1)
  ) u_plane1 (
      .clk         (clk),
      .rst         (rst),
      .slot_phase  (slot_phase),
      .slot_start  (slot_start),
      .s_valid     (in_p1_valid),
      .s_data      (in_p1_data),
      .s_sb        (in_p1_sb),
      .s_credit    (in_p1_credit),
      .m_valid     (out_p1_valid),
      .m_data      (out_p1_data),
      .m_sb        (out_p1_sb),
      .cfg_aging   (cfg_aging),
      .plane_empty (plane_empty[1]),
      .sb_cor_count(sb_cor_count[8+:8]),
      .sb_unc_count(sb_unc_count[8+:8])
  );

  // --------------------------------------------------------------------------
  // Plane monitor
  // --------------------------------------------------------------------------
  atq_pmon #(
      .N_PORTS(N_PORTS)
  ) u_pmon (
      .clk              (clk),
      .rst              (rst),
      .slot_phase       (slot_phase),
      .slot_start       (slot_start),
      .slot_count       (slot_count),
      .s_p0_valid       (out_p0_valid),
      .s_p0_data        (out_p0_data),
      .s_p0_sb          (out_p0_sb),
      .s_p1_valid       (out_p1_valid),
      .s_p1_data        (out_p1_data),
      .s_p1_sb          (out_p1_sb),
      .chk_valid        (chk_valid),
      .chk_crc_ok       (chk_crc_ok),
      .chk_sb_ok        (chk_sb_ok),
      .chk_sb_id        (chk_sb_id),
      .chk_sb_unc       (chk_sb_unc),
      .plane_empty      (plane_empty),
      .cfg_plane_enable (cfg_plane_enable),
      .plane_ctrl_write (plane_ctrl_write),
      .cfg_pmon_window  (cfg_pmon_window),
      .cfg_pmon_thresh  (cfg_pmon_thresh),
      .planes_in_service(planes_in_service),
      .plane_quarantined(plane_quarantined),
      .irq_plane_err    (irq_plane_err),
      .irq_plane_drained(irq_plane_drained),
      .ev               (pmon_ev)
  );

  // --------------------------------------------------------------------------
  // Egress ports
  // --------------------------------------------------------------------------
  generate
    for (port = 0; port < N_PORTS; port = port + 1) begin : g_egress
      wire                       rel_valid;
      wire [    `ATQ_ADDR_W-1:0] rel_addr;
      wire [             PW-1:0] rel_src;
      wire [   `ATQ_CLASS_W-1:0] rel_class;
      wire                       rel_first;
      wire                       rel_last;
      wire [   `ATQ_INDEX_W-1:0] rel_index;
      wire [   `ATQ_BYTES_W-1:0] rel_bytes;
      wire [     `ATQ_LEN_W-1:0] rel_pkt_len;
      wire                       gap_valid;
      wire [             PW-1:0] gap_src;
      wire [   `ATQ_CLASS_W-1:0] gap_class;
      wire                       rd_req;
      wire [    `ATQ_ADDR_W-1:0] rd_addr;
      wire                       rd_valid;
      wire [    `ATQ_CELL_W-1:0] rd_cell;
      wire                       rd_unc;
      wire                       free_valid;
      wire [    `ATQ_ADDR_W-1:0] free_addr;
      wire                       rsq_credit_valid;
      wire                       rsq_credit_ready;
      wire [             PW-1:0] rsq_credit_src;
      wire                       rsq_credit_prot;
      wire [             CW-1:0] rsq_credit_count;
      wire                       rasm_credit_valid;
      wire                       rasm_credit_ready;
      wire [             PW-1:0] rasm_credit_src;
      wire                       rasm_credit_prot;
      wire [             CW-1:0] rasm_credit_count;
      wire [           CTXS-1:0] ctx_pkt;
      wire [           CTXS-1:0] ctx_head_valid;
      wire [CTXS*`ATQ_LEN_W-1:0] ctx_head_len;
      wire                       sel_valid;
      wire                       sel_ready;
      wire [          CTX_W-1:0] sel_ctx;
      wire                       beat_valid;
      wire                       beat_ready;
      wire [             BW-1:0] beat_data;
      wire [    `ATQ_KEEP_W-1:0] beat_keep;
      wire                       beat_last;
      wire                       beat_cell_end;
      wire                       beat_err;
      wire [             PW-1:0] beat_src;
      wire [   `ATQ_CLASS_W-1:0] beat_class;

      localparam LINK0 = port;
      localparam LINK1 = N_PORTS + port;

      atq_rsq #(
          .N_PORTS   (N_PORTS),
          .PORT_INDEX(port),
          .CELL_DEPTH(CELL_DEPTH),
          .SEQ_WINDOW(SEQ_WINDOW)
      ) u_rsq (
          .clk             (clk),
          .rst             (rst),
          .slot_phase      (slot_phase),
          .slot_start      (slot_start),
          .slot_count      (slot_count),
          .s_p0_valid      (out_p0_valid[port]),
          .s_p0_data       (out_p0_data[port*BW+:BW]),
          .s_p0_sb         (out_p0_sb[port*SBW+:SBW]),
          .s_p1_valid      (out_p1_valid[port]),
          .s_p1_data       (out_p1_data[port*BW+:BW]),
          .s_p1_sb         (out_p1_sb[port*SBW+:SBW]),
          .chk_p0_valid    (chk_valid[LINK0]),
          .chk_p0_crc_ok   (chk_crc_ok[LINK0]),
          .chk_p0_sb_ok    (chk_sb_ok[LINK0]),
          .chk_p0_sb_id    (chk_sb_id[LINK0*SBD+:SBD]),
          .chk_p0_sb_unc   (chk_sb_unc[LINK0]),
          .chk_p1_valid    (chk_valid[LINK1]),
          .chk_p1_crc_ok   (chk_crc_ok[LINK1]),
          .chk_p1_sb_ok    (chk_sb_ok[LINK1]),
          .chk_p1_sb_id    (chk_sb_id[LINK1*SBD+:SBD]),
          .chk_p1_sb_unc   (chk_sb_unc[LINK1]),
          .gap_arm_all_in  (gap_arm_all),
          .gap_arm_all_out (gap_arm_all_out[port]),
          .rel_valid       (rel_valid),
          .rel_addr        (rel_addr),
          .rel_src         (rel_src),
          .rel_class       (rel_class),
          .rel_first       (rel_first),
          .rel_last        (rel_last),
          .rel_index       (rel_index),
          .rel_bytes       (rel_bytes),
          .rel_pkt_len     (rel_pkt_len),
          .gap_valid       (gap_valid),
          .gap_src         (gap_src),
          .gap_class       (gap_class),
          .rd_req          (rd_req),
          .rd_addr         (rd_addr),
          .rd_valid        (rd_valid),
          .rd_cell         (rd_cell),
          .rd_unc          (rd_unc),
          .free_valid      (free_valid),
          .free_addr       (free_addr),
          .rsq_credit_valid(rsq_credit_valid),
          .rsq_credit_ready(rsq_credit_ready),
          .rsq_credit_src  (rsq_credit_src),
          .rsq_credit_prot (rsq_credit_prot),
          .rsq_credit_count(rsq_credit_count),
          .cfg_gap_age     (cfg_gap_age),
          .ev              (rsq_ev[port*EVW+:EVW])
      );

      atq_rasm #(
          .N_PORTS   (N_PORTS),
          .CELL_DEPTH(CELL_DEPTH)
      ) u_rasm (
          .clk              (clk),
          .rst              (rst),
          .rel_valid        (rel_valid),
          .rel_addr         (rel_addr),
          .rel_src          (rel_src),
          .rel_class        (rel_class),
          .rel_first        (rel_first),
          .rel_last         (rel_last),
          .rel_index        (rel_index),
          .rel_bytes        (rel_bytes),
          .rel_pkt_len      (rel_pkt_len),
          .gap_valid        (gap_valid),
          .gap_src          (gap_src),
          .gap_class        (gap_class),
          .rd_req           (rd_req),
          .rd_addr          (rd_addr),
          .rd_valid         (rd_valid),
          .rd_cell          (rd_cell),
          .rd_unc           (rd_unc),
          .free_valid       (free_valid),
          .free_addr        (free_addr),
          .rasm_credit_valid(rasm_credit_valid),
          .rasm_credit_ready(rasm_credit_ready),
          .rasm_credit_src  (rasm_credit_src),
          .rasm_credit_prot (rasm_credit_prot),
          .rasm_credit_count(rasm_credit_count),
          .ctx_pkt          (ctx_pkt),
          .ctx_head_valid   (ctx_head_valid),
          .ctx_head_len     (ctx_head_len),
          .sel_valid        (sel_valid),
          .sel_ready        (sel_ready),
          .sel_ctx          (sel_ctx),
          .beat_valid       (beat_valid),
          .beat_ready       (beat_ready),
          .beat_data        (beat_data),
          .beat_keep        (beat_keep),
          .beat_last        (beat_last),
          .beat_cell_end    (beat_cell_end),
          .beat_err         (beat_err),
          .beat_src         (beat_src),
          .beat_class       (beat_class),
          .ev               (rasm_ev[port*EVW+:EVW])
      );

      atq_egs #(
          .N_PORTS(N_PORTS)
      ) u_egs (
          .clk              (clk),
          .rst              (rst),
          .slot_start       (slot_start),
          .cfg_out_disable  (cfg_out_disable[port]),
          .cfg_prot_bucket  (cfg_prot_bucket[port*32+:32]),
          .cfg_shaper       (cfg_shaper[port*32+:32]),
          .cfg_class_quantum(cfg_class_quantum[port*24+:24]),
          .cfg_in_weight    (cfg_in_weight[port*N*4+:N*4]),
          .ctx_pkt          (ctx_pkt),
          .ctx_head_valid   (ctx_head_valid),
          .ctx_head_len     (ctx_head_len),
          .sel_valid        (sel_valid),
          .sel_ready        (sel_ready),
          .sel_ctx          (sel_ctx),
          .beat_valid       (beat_valid),
          .beat_ready       (beat_ready),
          .beat_data        (beat_data),
          .beat_keep        (beat_keep),
          .beat_last        (beat_last),
          .beat_cell_end    (beat_cell_end),
          .beat_err         (beat_err),
          .beat_src         (beat_src),
          .beat_class       (beat_class),
          .m_axis_tvalid    (m_axis_tvalid[port]),
          .m_axis_tready    (m_axis_tready[port]),
          .m_axis_tdata     (m_axis_tdata[port*BW+:BW]),
          .m_axis_tkeep     (m_axis_tkeep[port*`ATQ_KEEP_W+:`ATQ_KEEP_W]),
          .m_axis_tlast     (m_axis_tlast[port]),
          .m_axis_tuser     (m_axis_tuser[port*`ATQ_TUSER_W+:`ATQ_TUSER_W]),
          .rsq_credit_valid (rsq_credit_valid),
          .rsq_credit_ready (rsq_credit_ready),
          .rsq_credit_src   (rsq_credit_src),
          .rsq_credit_prot  (rsq_credit_prot),
          .rsq_credit_count (rsq_credit_count),
          .rasm_credit_valid(rasm_credit_valid),
          .rasm_credit_ready(rasm_credit_ready),
          .rasm_credit_src  (rasm_credit_src),
          .rasm_credit_prot (rasm_credit_prot),
          .rasm_credit_count(rasm_credit_count),
          .credit_valid     (credit_valid[port]),
          .credit_src       (credit_src[port*PW+:PW]),
          .credit_prot      (credit_prot[port]),
          .credit_count     (credit_count[port*CW+:CW]),
          .ev               (egs_ev[port*EVW+:EVW])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  atq_csr #(
      .N_PORTS   (N_PORTS),
      .CELL_DEPTH(CELL_DEPTH)
  ) u_csr (
      .clk              (clk),
      .rst              (rst),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .ev               (ev),
      .planes_in_service(planes_in_service),
      .plane_empty      (plane_empty),
      .sb_cor_count     (sb_cor_count),
      .sb_unc_count     (sb_unc_count),
      .irq_plane_err    (irq_plane_err),
      .irq_plane_drained(irq_plane_drained),
      .inj_done         (inj_done),
      .in_flush_done    (in_flush_done),
      .quota_full       (quota_full),
      .cfg_sched_en     (cfg_sched_en),
      .cfg_tau          (cfg_tau),
      .cfg_depth        (cfg_depth),
      .cfg_class_wt     (cfg_class_wt),
      .cfg_plane_enable (cfg_plane_enable),
      .plane_ctrl_write (plane_ctrl_write),
      .cfg_aging        (cfg_aging),
      .cfg_lag          (cfg_lag),
      .cfg_gap_age      (cfg_gap_age),
      .cfg_inj_enable   (cfg_inj_enable),
      .cfg_inj_plane    (cfg_inj_plane),
      .cfg_inj_ingress  (cfg_inj_ingress),
      .cfg_inj_all      (cfg_inj_all),
      .cfg_inj_bit      (cfg_inj_bit),
      .cfg_in_disable   (cfg_in_disable),
      .cfg_out_disable  (cfg_out_disable),
      .cfg_in_flush     (cfg_in_flush),
      .cfg_out_flush    (cfg_out_flush),
      .cfg_pmon_window  (cfg_pmon_window),
      .cfg_pmon_thresh  (cfg_pmon_thresh),
      .cfg_voq_thresh   (cfg_voq_thresh),
      .cfg_class_thresh (cfg_class_thresh),
      .cfg_prot_bucket  (cfg_prot_bucket),
      .cfg_shaper       (cfg_shaper),
      .cfg_class_quantum(cfg_class_quantum),
      .cfg_in_weight    (cfg_in_weight),
      .cfg_quota        (cfg_quota)
  );

endmodule
