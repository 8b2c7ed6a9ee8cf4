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
  localparam PAIR_W = `ATQ_PAIR_W;
  localparam STAGES = $clog2(N_PORTS);
  localparam ELEMS = N_PORTS / 2 * STAGES;
  localparam OFFERS = 4 * ELEMS;
  localparam OUTS = 2 * ELEMS;
  localparam ID_W = `ATQ_TW_ID_W;

  // --------------------------------------------------------------------------
  // Reset and slot timing
  // --------------------------------------------------------------------------
  // Every unit instance takes its own copy of the reset register, so that
  // the reset of each unit is a register output at its port and the copies
  // release on the same edge as the slot counter.
  localparam RST_SLOT = 0;
  localparam RST_RSV = 1;
  localparam RST_PLANE0 = 2;
  localparam RST_PLANE1 = 3;
  localparam RST_PMON = 4;
  localparam RST_TWIN = 5;
  localparam RST_FLUSH = 6;
  localparam RST_CSR = 7;
  localparam RST_ING = 8;
  localparam RST_DC = RST_ING + N;
  localparam RST_RSQ = RST_DC + N;
  localparam RST_RASM = RST_RSQ + N;
  localparam RST_EGS = RST_RASM + N;
  localparam RST_COPIES = RST_EGS + N;

  wire [  RST_COPIES-1:0] rst;
  wire                    rst_last;
  wire [`ATQ_PHASE_W-1:0] slot_phase;
  wire                    slot_start;
  wire [ `ATQ_SLOT_W-1:0] slot_count;

  atq_rst_sync #(
      .COPIES(RST_COPIES)
  ) u_rst_sync (
      .clk     (clk),
      .rst_n_in(rst_n),
      .rst     (rst),
      .rst_last(rst_last)
  );

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst[RST_SLOT]),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count(slot_count)
  );

  // --------------------------------------------------------------------------
  // Configuration and status
  // --------------------------------------------------------------------------
  wire                          cfg_sched_en;
  wire                          sched_idle;
  wire [                   3:0] cfg_tau;
  wire [                   4:0] cfg_depth;
  wire [                  15:0] cfg_class_wt;
  wire [       `ATQ_PLANES-1:0] cfg_plane_enable;
  wire                          plane_ctrl_write;
  wire [        `ATQ_AGE_W-1:0] cfg_aging;
  wire [        `ATQ_LAG_W-1:0] cfg_lag;
  wire [                  15:0] cfg_gap_age;
  wire                          cfg_inj_enable;
  wire                          cfg_inj_plane;
  wire [                PW-1:0] cfg_inj_ingress;
  wire                          cfg_inj_all;
  wire [                   8:0] cfg_inj_bit;
  wire [                 N-1:0] cfg_in_disable;
  wire [                 N-1:0] cfg_out_disable;
  wire [                 N-1:0] cfg_in_flush;
  wire [                  15:0] cfg_pmon_window;
  wire [                   7:0] cfg_pmon_thresh;
  wire [              N*CW-1:0] cfg_voq_thresh;
  wire [            N*4*CW-1:0] cfg_class_thresh;
  wire [              N*32-1:0] cfg_prot_bucket;
  wire [              N*32-1:0] cfg_shaper;
  wire [              N*24-1:0] cfg_class_quantum;
  wire [             N*N*4-1:0] cfg_in_weight;
  wire [          N*N*2*CW-1:0] cfg_quota;

  wire [       `ATQ_PLANES-1:0] planes_in_service;
  wire [       `ATQ_PLANES-1:0] plane_quarantined;
  wire [       `ATQ_PLANES-1:0] plane_empty;
  wire [     `ATQ_PLANES*8-1:0] sb_cor_count;
  wire [     `ATQ_PLANES*8-1:0] sb_unc_count;
  wire [       `ATQ_PLANES-1:0] irq_plane_err;
  wire [       `ATQ_PLANES-1:0] irq_plane_drained;
  wire [                 N-1:0] inj_done;
  wire [                 N-1:0] in_flush_done;
  wire [                 N-1:0] unid_fail;

  // --------------------------------------------------------------------------
  // Ingress to scheduler and data path
  // --------------------------------------------------------------------------
  wire [       N*`ATQ_VOQS-1:0] voq_pending;
  wire [       N*`ATQ_VOQS-1:0] voq_head_last;
  wire [                 N-1:0] grant_valid;
  wire [              N*VW-1:0] grant_voq;
  wire [                 N-1:0] grant_pair;
  wire [                 N-1:0] sched_valid;
  wire [                 N-1:0] sched_two;
  wire [              N*VW-1:0] sched_voq_a;
  wire [              N*VW-1:0] sched_voq_b;
  wire [                 N-1:0] sched_pop;
  wire [                 N-1:0] fetch_valid;
  wire [              N*VW-1:0] fetch_voq;
  wire [                 N-1:0] fetch_mode;
  wire [                 N-1:0] cell_pair;
  wire [                 N-1:0] cell_valid;
  wire [  N*`ATQ_PAYLOAD_W-1:0] cell_payload;
  wire [                 N-1:0] cell_first;
  wire [                 N-1:0] cell_last;
  wire [    N*`ATQ_INDEX_W-1:0] cell_index;
  wire [    N*`ATQ_BYTES_W-1:0] cell_bytes;
  wire [      N*`ATQ_LEN_W-1:0] cell_pkt_len;
  wire [                 N-1:0] cell_error;

  // --------------------------------------------------------------------------
  // Twin records, per ingress
  // --------------------------------------------------------------------------
  wire [                 N-1:0] tw_free_valid;
  wire [          N*PAIR_W-1:0] tw_free_pair;
  wire [                 N-1:0] tw_take_valid;
  wire [              N*PW-1:0] tw_take_dest;
  wire [      N*`ATQ_SEQ_W-1:0] tw_take_seq;
  wire [               2*N-1:0] tw_sent_valid;
  wire [        2*N*PAIR_W-1:0] tw_sent_pair;
  wire [               2*N-1:0] tw_sent_second;
  wire [                 N-1:0] tw_cancel_valid;
  wire [          N*PAIR_W-1:0] tw_cancel_pair;
  wire [          N*PAIR_W-1:0] tw_query_pair;
  wire [                 N-1:0] tw_query_passed;
  wire [                 N-1:0] tw_query_failed;
  wire [                 N-1:0] tw_credit_valid;
  wire [                 N-1:0] tw_credit_lag;
  wire [              N*PW-1:0] tw_credit_dest;

  // Offer lookups, moves and drops of each plane
  wire [            OFFERS-1:0] p0_tw_offer_paired;
  wire [       OFFERS*ID_W-1:0] p0_tw_offer_id;
  wire [OFFERS*`ATQ_ROLE_W-1:0] p0_tw_offer_role;
  wire [          OFFERS*3-1:0] p0_tw_offer_dist;
  wire [            OFFERS-1:0] p0_tw_offer_lag;
  wire [              OUTS-1:0] p0_tw_move_valid;
  wire [         OUTS*ID_W-1:0] p0_tw_move_id;
  wire [            OFFERS-1:0] p0_tw_drop_valid;
  wire [       OFFERS*ID_W-1:0] p0_tw_drop_id;
  wire [            OFFERS-1:0] p1_tw_offer_paired;
  wire [       OFFERS*ID_W-1:0] p1_tw_offer_id;
  wire [OFFERS*`ATQ_ROLE_W-1:0] p1_tw_offer_role;
  wire [          OFFERS*3-1:0] p1_tw_offer_dist;
  wire [            OFFERS-1:0] p1_tw_offer_lag;
  wire [              OUTS-1:0] p1_tw_move_valid;
  wire [         OUTS*ID_W-1:0] p1_tw_move_id;
  wire [            OFFERS-1:0] p1_tw_drop_valid;
  wire [       OFFERS*ID_W-1:0] p1_tw_drop_id;

  // Outlet tags, plane 0 links in the low half
  wire [               2*N-1:0] tw_out_valid;
  wire [               2*N-1:0] tw_out_elim;
  wire [               2*N-1:0] tw_out_stale;
  wire [               2*N-1:0] tw_out_sole;

  // --------------------------------------------------------------------------
  // Egress flush
  // --------------------------------------------------------------------------
  wire [                 N-1:0] flush_req;
  wire [                 N-1:0] flush_active;
  wire [                 N-1:0] flush_restore;
  wire [                 N-1:0] flush_restore_early;
  wire [                 N-1:0] flush_done;
  wire [                 N-1:0] pick_valid;
  wire [              N*PW-1:0] pick_dest;
  wire [                 N-1:0] replica_owed;
  wire [                 N-1:0] void_valid;
  wire [              N*PW-1:0] void_dest;
  wire [                 N-1:0] ing_flush_busy;
  wire [                 N-1:0] egr_flush_idle;
  wire [                 N-1:0] rsq_force_idle;

  // --------------------------------------------------------------------------
  // Plane inlets and outlets
  // --------------------------------------------------------------------------
  wire [                 N-1:0] in_p0_valid;
  wire [              N*BW-1:0] in_p0_data;
  wire [             N*SBW-1:0] in_p0_sb;
  wire [                 N-1:0] in_p0_credit;
  wire [                 N-1:0] in_p1_valid;
  wire [              N*BW-1:0] in_p1_data;
  wire [             N*SBW-1:0] in_p1_sb;
  wire [                 N-1:0] in_p1_credit;
  wire [                 N-1:0] out_p0_valid;
  wire [              N*BW-1:0] out_p0_data;
  wire [             N*SBW-1:0] out_p0_sb;
  wire [                 N-1:0] out_p1_valid;
  wire [              N*BW-1:0] out_p1_data;
  wire [             N*SBW-1:0] out_p1_sb;

  // Outlet verdicts, plane 0 links in the low half
  wire [               2*N-1:0] chk_valid;
  wire [               2*N-1:0] chk_crc_ok;
  wire [               2*N-1:0] chk_sb_ok;
  wire [           2*N*SBD-1:0] chk_sb_id;
  wire [               2*N-1:0] chk_sb_unc;

  // --------------------------------------------------------------------------
  // Egress credit return and events
  // --------------------------------------------------------------------------
  wire [                 N-1:0] credit_valid;
  wire [              N*PW-1:0] credit_src;
  wire [                 N-1:0] credit_prot;
  wire [              N*CW-1:0] credit_count;
  wire [                 N-1:0] gap_arm_all_out;
  wire                          gap_arm_all = |gap_arm_all_out;

  wire [             N*EVW-1:0] ing_ev;
  wire [             N*EVW-1:0] dc_ev;
  wire [             N*EVW-1:0] pmon_ev;
  wire [             N*EVW-1:0] rsq_ev;
  wire [             N*EVW-1:0] rasm_ev;
  wire [             N*EVW-1:0] egs_ev;
  wire [             N*EVW-1:0] twin_ev;
  wire [             N*EVW-1:0] ev = ing_ev | dc_ev | pmon_ev | rsq_ev | rasm_ev | egs_ev | twin_ev;

  // --------------------------------------------------------------------------
  // Scheduler
  // --------------------------------------------------------------------------
  atq_rsv #(
      .N_PORTS(N_PORTS)
  ) u_rsv (
      .clk                (clk),
      .rst                (rst[RST_RSV]),
      .slot_phase         (slot_phase),
      .slot_start         (slot_start),
      .slot_count         (slot_count),
      .voq_pending        (voq_pending),
      .voq_head_last      (voq_head_last),
      .grant_valid        (grant_valid),
      .grant_voq          (grant_voq),
      .grant_pair         (grant_pair),
      .pick_valid         (pick_valid),
      .pick_dest          (pick_dest),
      .replica_owed       (replica_owed),
      .sched_idle         (sched_idle),
      .sched_valid        (sched_valid),
      .sched_two          (sched_two),
      .sched_voq_a        (sched_voq_a),
      .sched_voq_b        (sched_voq_b),
      .sched_pop          (sched_pop),
      .credit_valid       (credit_valid),
      .credit_src         (credit_src),
      .credit_prot        (credit_prot),
      .credit_count       (credit_count),
      .tw_credit_valid    (tw_credit_valid),
      .tw_credit_dest     (tw_credit_dest),
      .tw_credit_lag      (tw_credit_lag),
      .flush_active       (flush_active),
      .flush_restore_early(flush_restore_early),
      .planes_in_service  (planes_in_service),
      .cfg_sched_en       (cfg_sched_en),
      .cfg_tau            (cfg_tau),
      .cfg_depth          (cfg_depth),
      .cfg_class_wt       (cfg_class_wt),
      .cfg_in_weight      (cfg_in_weight),
      .cfg_quota          (cfg_quota),
      .quota_full         ()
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
          .rst             (rst[RST_ING+port]),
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
          .grant_pair      (grant_pair[port]),
          .fetch_valid     (fetch_valid[port]),
          .fetch_voq       (fetch_voq[port*VW+:VW]),
          .fetch_mode      (fetch_mode[port]),
          .cell_pair       (cell_pair[port]),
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
          .cfg_out_flush   (flush_active),
          .in_flush_done   (in_flush_done[port]),
          .ing_flush_busy  (ing_flush_busy[port]),
          .ev              (ing_ev[port*EVW+:EVW])
      );

      atq_dc #(
          .N_PORTS   (N_PORTS),
          .PORT_INDEX(port)
      ) u_dc (
          .clk              (clk),
          .rst              (rst[RST_DC+port]),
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
          .fetch_mode       (fetch_mode[port]),
          .cell_pair        (cell_pair[port]),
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
          .tw_free_valid    (tw_free_valid[port]),
          .tw_free_pair     (tw_free_pair[port*PAIR_W+:PAIR_W]),
          .tw_take_valid    (tw_take_valid[port]),
          .tw_take_dest     (tw_take_dest[port*PW+:PW]),
          .tw_take_seq      (tw_take_seq[port*`ATQ_SEQ_W+:`ATQ_SEQ_W]),
          .tw_sent_valid    (tw_sent_valid[port*2+:2]),
          .tw_sent_pair     (tw_sent_pair[port*2*PAIR_W+:2*PAIR_W]),
          .tw_sent_second   (tw_sent_second[port*2+:2]),
          .tw_cancel_valid  (tw_cancel_valid[port]),
          .tw_cancel_pair   (tw_cancel_pair[port*PAIR_W+:PAIR_W]),
          .tw_query_pair    (tw_query_pair[port*PAIR_W+:PAIR_W]),
          .tw_query_passed  (tw_query_passed[port]),
          .tw_query_failed  (tw_query_failed[port]),
          .void_valid       (void_valid[port]),
          .void_dest        (void_dest[port*PW+:PW]),
          .flush_active     (flush_active),
          .flush_restore    (flush_restore),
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
      .clk            (clk),
      .rst            (rst[RST_PLANE0]),
      .slot_phase     (slot_phase),
      .slot_start     (slot_start),
      .s_valid        (in_p0_valid),
      .s_data         (in_p0_data),
      .s_sb           (in_p0_sb),
      .s_credit       (in_p0_credit),
      .m_valid        (out_p0_valid),
      .m_data         (out_p0_data),
      .m_sb           (out_p0_sb),
      .tw_offer_paired(p0_tw_offer_paired),
      .tw_offer_id    (p0_tw_offer_id),
      .tw_offer_role  (p0_tw_offer_role),
      .tw_offer_dist  (p0_tw_offer_dist),
      .tw_offer_lag   (p0_tw_offer_lag),
      .tw_move_valid  (p0_tw_move_valid),
      .tw_move_id     (p0_tw_move_id),
      .tw_drop_valid  (p0_tw_drop_valid),
      .tw_drop_id     (p0_tw_drop_id),
      .cfg_aging      (cfg_aging),
      .plane_empty    (plane_empty[0]),
      .sb_cor_count   (sb_cor_count[0+:8]),
      .sb_unc_count   (sb_unc_count[0+:8])
  );

  atq_plane #(
      .N_PORTS(N_PORTS),
      .PLANE  (1)
  ) u_plane1 (
      .clk            (clk),
      .rst            (rst[RST_PLANE1]),
      .slot_phase     (slot_phase),
      .slot_start     (slot_start),
      .s_valid        (in_p1_valid),
      .s_data         (in_p1_data),
      .s_sb           (in_p1_sb),
      .s_credit       (in_p1_credit),
      .m_valid        (out_p1_valid),
      .m_data         (out_p1_data),
      .m_sb           (out_p1_sb),
      .tw_offer_paired(p1_tw_offer_paired),
      .tw_offer_id    (p1_tw_offer_id),
      .tw_offer_role  (p1_tw_offer_role),
      .tw_offer_dist  (p1_tw_offer_dist),
      .tw_offer_lag   (p1_tw_offer_lag),
      .tw_move_valid  (p1_tw_move_valid),
      .tw_move_id     (p1_tw_move_id),
      .tw_drop_valid  (p1_tw_drop_valid),
      .tw_drop_id     (p1_tw_drop_id),
      .cfg_aging      (cfg_aging),
      .plane_empty    (plane_empty[1]),
      .sb_cor_count   (sb_cor_count[8+:8]),
      .sb_unc_count   (sb_unc_count[8+:8])
  );

  // --------------------------------------------------------------------------
  // Plane monitor
  // --------------------------------------------------------------------------
  atq_pmon #(
      .N_PORTS(N_PORTS)
  ) u_pmon (
      .clk              (clk),
      .rst              (rst[RST_PMON]),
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
      .unid_fail        (unid_fail),
      .ev               (pmon_ev)
  );

  // --------------------------------------------------------------------------
  // Twin records
  // --------------------------------------------------------------------------
  atq_twin #(
      .N_PORTS(N_PORTS)
  ) u_twin (
      .clk               (clk),
      .rst               (rst[RST_TWIN]),
      .slot_phase        (slot_phase),
      .slot_start        (slot_start),
      .cfg_lag           (cfg_lag),
      .cfg_aging         (cfg_aging),
      .tw_free_valid     (tw_free_valid),
      .tw_free_pair      (tw_free_pair),
      .tw_take_valid     (tw_take_valid),
      .tw_take_dest      (tw_take_dest),
      .tw_take_seq       (tw_take_seq),
      .tw_sent_valid     (tw_sent_valid),
      .tw_sent_pair      (tw_sent_pair),
      .tw_sent_second    (tw_sent_second),
      .tw_cancel_valid   (tw_cancel_valid),
      .tw_cancel_pair    (tw_cancel_pair),
      .tw_query_pair     (tw_query_pair),
      .tw_query_passed   (tw_query_passed),
      .tw_query_failed   (tw_query_failed),
      .p0_tw_offer_paired(p0_tw_offer_paired),
      .p0_tw_offer_id    (p0_tw_offer_id),
      .p0_tw_offer_role  (p0_tw_offer_role),
      .p0_tw_offer_dist  (p0_tw_offer_dist),
      .p0_tw_offer_lag   (p0_tw_offer_lag),
      .p0_tw_move_valid  (p0_tw_move_valid),
      .p0_tw_move_id     (p0_tw_move_id),
      .p0_tw_drop_valid  (p0_tw_drop_valid),
      .p0_tw_drop_id     (p0_tw_drop_id),
      .p1_tw_offer_paired(p1_tw_offer_paired),
      .p1_tw_offer_id    (p1_tw_offer_id),
      .p1_tw_offer_role  (p1_tw_offer_role),
      .p1_tw_offer_dist  (p1_tw_offer_dist),
      .p1_tw_offer_lag   (p1_tw_offer_lag),
      .p1_tw_move_valid  (p1_tw_move_valid),
      .p1_tw_move_id     (p1_tw_move_id),
      .p1_tw_drop_valid  (p1_tw_drop_valid),
      .p1_tw_drop_id     (p1_tw_drop_id),
      .chk_valid         (chk_valid),
      .chk_crc_ok        (chk_crc_ok),
      .chk_sb_ok         (chk_sb_ok),
      .chk_sb_id         (chk_sb_id),
      .chk_sb_unc        (chk_sb_unc),
      .s_p0_valid        (out_p0_valid),
      .s_p0_data         (out_p0_data),
      .s_p1_valid        (out_p1_valid),
      .s_p1_data         (out_p1_data),
      .tw_out_valid      (tw_out_valid),
      .tw_out_elim       (tw_out_elim),
      .tw_out_stale      (tw_out_stale),
      .tw_out_sole       (tw_out_sole),
      .tw_credit_valid   (tw_credit_valid),
      .tw_credit_dest    (tw_credit_dest),
      .tw_credit_lag     (tw_credit_lag),
      .ev                (twin_ev),
      .tw_busy           ()
  );

  // --------------------------------------------------------------------------
  // Egress flush control
  // --------------------------------------------------------------------------
  atq_flush #(
      .N_PORTS(N_PORTS)
  ) u_flush (
      .clk                (clk),
      .rst                (rst[RST_FLUSH]),
      .slot_start         (slot_start),
      .flush_req          (flush_req),
      .flush_active       (flush_active),
      .flush_restore      (flush_restore),
      .flush_restore_early(flush_restore_early),
      .flush_done         (flush_done),
      .pick_valid         (pick_valid),
      .pick_dest          (pick_dest),
      .void_valid         (void_valid),
      .void_dest          (void_dest),
      .tw_credit_valid    (tw_credit_valid),
      .tw_credit_dest     (tw_credit_dest),
      .chk_valid          (chk_valid),
      .replica_owed       (replica_owed),
      .ing_flush_busy     (ing_flush_busy),
      .egr_flush_idle     (egr_flush_idle),
      .rsq_force_idle     (rsq_force_idle)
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
      wire                       rsq_idle;
      wire                       rasm_idle;

      localparam LINK0 = port;
      localparam LINK1 = N_PORTS + port;

      atq_rsq #(
          .N_PORTS   (N_PORTS),
          .PORT_INDEX(port),
          .CELL_DEPTH(CELL_DEPTH),
          .SEQ_WINDOW(SEQ_WINDOW)
      ) u_rsq (
          .clk                (clk),
          .rst                (rst[RST_RSQ+port]),
          .slot_phase         (slot_phase),
          .slot_start         (slot_start),
          .slot_count         (slot_count),
          .s_p0_valid         (out_p0_valid[port]),
          .s_p0_data          (out_p0_data[port*BW+:BW]),
          .s_p0_sb            (out_p0_sb[port*SBW+:SBW]),
          .s_p1_valid         (out_p1_valid[port]),
          .s_p1_data          (out_p1_data[port*BW+:BW]),
          .s_p1_sb            (out_p1_sb[port*SBW+:SBW]),
          .chk_p0_valid       (chk_valid[LINK0]),
          .chk_p0_crc_ok      (chk_crc_ok[LINK0]),
          .chk_p0_sb_ok       (chk_sb_ok[LINK0]),
          .chk_p0_sb_id       (chk_sb_id[LINK0*SBD+:SBD]),
          .chk_p0_sb_unc      (chk_sb_unc[LINK0]),
          .chk_p1_valid       (chk_valid[LINK1]),
          .chk_p1_crc_ok      (chk_crc_ok[LINK1]),
          .chk_p1_sb_ok       (chk_sb_ok[LINK1]),
          .chk_p1_sb_id       (chk_sb_id[LINK1*SBD+:SBD]),
          .chk_p1_sb_unc      (chk_sb_unc[LINK1]),
          .tw_p0_out_valid    (tw_out_valid[LINK0]),
          .tw_p0_out_elim     (tw_out_elim[LINK0]),
          .tw_p0_out_stale    (tw_out_stale[LINK0]),
          .tw_p0_out_sole     (tw_out_sole[LINK0]),
          .tw_p1_out_valid    (tw_out_valid[LINK1]),
          .tw_p1_out_elim     (tw_out_elim[LINK1]),
          .tw_p1_out_stale    (tw_out_stale[LINK1]),
          .tw_p1_out_sole     (tw_out_sole[LINK1]),
          .flush_active       (flush_active[port]),
          .flush_restore_early(flush_restore_early[port]),
          .gap_arm_all_in     (gap_arm_all),
          .gap_arm_all_out    (gap_arm_all_out[port]),
          .rel_valid          (rel_valid),
          .rel_addr           (rel_addr),
          .rel_src            (rel_src),
          .rel_class          (rel_class),
          .rel_first          (rel_first),
          .rel_last           (rel_last),
          .rel_index          (rel_index),
          .rel_bytes          (rel_bytes),
          .rel_pkt_len        (rel_pkt_len),
          .gap_valid          (gap_valid),
          .gap_src            (gap_src),
          .gap_class          (gap_class),
          .rd_req             (rd_req),
          .rd_addr            (rd_addr),
          .rd_valid           (rd_valid),
          .rd_cell            (rd_cell),
          .rd_unc             (rd_unc),
          .free_valid         (free_valid),
          .free_addr          (free_addr),
          .rsq_credit_valid   (rsq_credit_valid),
          .rsq_credit_ready   (rsq_credit_ready),
          .rsq_credit_src     (rsq_credit_src),
          .rsq_credit_prot    (rsq_credit_prot),
          .rsq_credit_count   (rsq_credit_count),
          .cfg_gap_age        (cfg_gap_age),
          .rsq_idle           (rsq_idle),
          .rsq_force_idle     (rsq_force_idle[port]),
          .ev                 (rsq_ev[port*EVW+:EVW])
      );

      atq_rasm #(
          .N_PORTS   (N_PORTS),
          .CELL_DEPTH(CELL_DEPTH)
      ) u_rasm (
          .clk              (clk),
          .rst              (rst[RST_RASM+port]),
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
          .flush_active     (flush_active[port]),
          .rasm_idle        (rasm_idle),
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
          .rst              (rst[RST_EGS+port]),
          .slot_start       (slot_start),
          .cfg_out_disable  (cfg_out_disable[port]),
          .flush_active     (flush_active[port]),
          .rsq_idle         (rsq_idle),
          .rasm_idle        (rasm_idle),
          .egr_flush_idle   (egr_flush_idle[port]),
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
      .rst              (rst[RST_CSR]),
      .rst_last         (rst_last),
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
      .sched_idle       (sched_idle),
      .plane_quarantined(plane_quarantined),
      .unid_fail        (unid_fail),
      .flush_req        (flush_req),
      .flush_done       (flush_done),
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
