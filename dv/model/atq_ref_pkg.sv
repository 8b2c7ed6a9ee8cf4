// ============================================================================
// atq_ref_pkg.sv : DPI-C imports of the reference model
// ============================================================================
`timescale 1ns / 1ps
package atq_ref_pkg;

  // --------------------------------------------------------------------------
  // Codes
  // --------------------------------------------------------------------------
  localparam int REF_ADMIT = 'h200;
  localparam int REF_OUT_OK = 0;
  localparam int REF_OUT_UNEXPECTED = 1;
  localparam int REF_OUT_SKIPPED = 2;
  localparam int REF_OUT_ERR_BIT = 3;
  localparam int REF_OUT_BAD_FLOW = 4;
  localparam int REF_NO = 0;
  localparam int REF_YES = 1;
  localparam int REF_UNKNOWN = 2;
  localparam int REF_ROLE_SINGLE = 0;
  localparam int REF_ROLE_ORIGINAL = 1;
  localparam int REF_ROLE_REPLICA = 2;
  localparam int REF_RSV_PAIR = 'h100;
  localparam int REF_RSV_REPLICA = 'h200;
  localparam int REF_RSQ_RELEASED = 0;
  localparam int REF_RSQ_HELD = 1;
  localparam int REF_RSQ_LATE = 2;
  localparam int REF_RSQ_FORCED = 3;
  localparam int REF_RSQ_PARKED = 4;
  localparam int REF_RSQ_DROPPED = 5;
  localparam int REF_RSQ_FAILED = 6;
  localparam int REF_RSQ_ELIM = 7;
  localparam int REF_RSQ_UNSURE = 8;
  localparam int REF_RSQ_UNTRACKED = 9;

  // --------------------------------------------------------------------------
  // Admission, delivery and counters
  // --------------------------------------------------------------------------
  import "DPI-C" function void ref_init(input int n_ports);
  import "DPI-C" function void ref_set_voq_thresh(
    input int ingress,
    input int cells
  );
  import "DPI-C" function void ref_set_class_thresh(
    input int ingress,
    input int cls,
    input int cells
  );
  import "DPI-C" function void ref_set_quota(
    input int ingress,
    input int egress,
    input int prot,
    input int other
  );
  import "DPI-C" function int ref_pkt_in(
    input int     ingress,
    input int     dest,
    input int     cls,
    input int     len,
    input int     keep_bad,
    input int     in_dis,
    input int     out_dis,
    input int     flush,
    input int     hash,
    input longint tag
  );
  import "DPI-C" function void ref_cell_out(
    input int egress,
    input int src,
    input int cls
  );
  import "DPI-C" function int ref_pkt_out(
    input  int     egress,
    input  int     src,
    input  int     cls,
    input  int     len,
    input  int     hash,
    input  int     err,
    output longint tag
  );
  import "DPI-C" function string ref_last_msg();
  import "DPI-C" function void ref_allow_loss(
    input int ingress,
    input int egress,
    input int cls
  );
  import "DPI-C" function void ref_allow_flow_loss(
    input int ingress,
    input int egress,
    input int cls,
    input int packets
  );
  import "DPI-C" function void ref_allow_class_loss(
    input int cls_mask,
    input int packets
  );
  import "DPI-C" function void ref_flush_egress(input int egress);
  import "DPI-C" function void ref_flush_settle(input int egress);
  import "DPI-C" function void ref_flush_ingress(input int ingress);
  import "DPI-C" function longint ref_lossy_missing_cells(input int ingress);
  import "DPI-C" function longint ref_pending_cells(
    input int ingress,
    input int egress,
    input int cls
  );
  import "DPI-C" function void ref_set_sched_en(input int enable);
  import "DPI-C" function longint ref_prot_cells_out(input int egress);
  import "DPI-C" function longint ref_prot_cells_from(input int ingress);
  import "DPI-C" function int ref_pending_must();
  import "DPI-C" function int ref_egress_pending_must(input int egress);
  import "DPI-C" function int ref_pending_unexcused();
  import "DPI-C" function int ref_pending_all();
  import "DPI-C" function int ref_flow_pending(
    input int ingress,
    input int egress,
    input int cls
  );
  import "DPI-C" function int ref_uncertain_count();
  import "DPI-C" function int ref_lost_count();
  import "DPI-C" function int ref_delivered_count();
  import "DPI-C" function int ref_admitted_count();
  import "DPI-C" function int ref_offered_count();
  import "DPI-C" function void ref_finalize();
  import "DPI-C" function longint ref_counter_lo(
    input int port,
    input int index
  );
  import "DPI-C" function longint ref_counter_hi(
    input int port,
    input int index
  );
  import "DPI-C" function void ref_counter_allow(
    input int     port,
    input int     index,
    input longint lo,
    input longint hi
  );

  // --------------------------------------------------------------------------
  // Resequencing of tracked flows
  // --------------------------------------------------------------------------
  import "DPI-C" function void ref_rsq_track(
    input int ingress,
    input int egress,
    input int cls
  );
  import "DPI-C" function int ref_rsq_arrive(
    input int     egress,
    input int     src,
    input int     cls,
    input int     seq,
    input int     good,
    input int     paired,
    input int     plane,
    input longint cycle
  );
  import "DPI-C" function longint ref_rsq_late(input int egress);
  import "DPI-C" function longint ref_rsq_failed(input int egress);
  import "DPI-C" function longint ref_rsq_elim(input int egress);
  import "DPI-C" function longint ref_rsq_forced(input int egress);
  import "DPI-C" function longint ref_rsq_dropped(input int egress);
  import "DPI-C" function longint ref_rsq_parked(input int egress);
  import "DPI-C" function longint ref_rsq_force_held(input int egress);
  import "DPI-C" function longint ref_rsq_held(input int egress);
  import "DPI-C" function longint ref_rsq_behind(input int egress);
  import "DPI-C" function longint ref_rsq_gaps(input int egress);
  import "DPI-C" function longint ref_rsq_second_kept(input int egress);
  import "DPI-C" function longint ref_rsq_lost_open(input int egress);
  import "DPI-C" function longint ref_rsq_discarded(input int egress);
  import "DPI-C" function longint ref_rsq_known(input int egress);
  import "DPI-C" function longint ref_rsq_alone(input int egress);
  import "DPI-C" function longint ref_rsq_gap_releases(input int egress);
  import "DPI-C" function void ref_rsq_set_gap_age(input int slots);
  import "DPI-C" function void ref_rsq_tick(input longint cycle);
  import "DPI-C" function void ref_rsq_unknown(input longint cycle);
  import "DPI-C" function longint ref_rsq_meetings(input int egress);
  import "DPI-C" function string ref_rsq_meet_msg();
  import "DPI-C" function longint ref_rsq_expected(
    input int ingress,
    input int egress,
    input int cls
  );
  import "DPI-C" function int ref_rsq_unsure();
  import "DPI-C" function string ref_rsq_msg();

  // --------------------------------------------------------------------------
  // CRC-32 and SECDED
  // --------------------------------------------------------------------------
  import "DPI-C" function int unsigned ref_crc32_byte(
    input int unsigned crc,
    input int          byte_value
  );
  import "DPI-C" function int ref_secded_check(
    input longint unsigned data,
    input int              width
  );

  // --------------------------------------------------------------------------
  // Reservation scheduler
  // --------------------------------------------------------------------------
  import "DPI-C" function void ref_rsv_init(
    input int n_ports,
    input int tau,
    input int depth,
    input int class_wt,
    input int planes
  );
  import "DPI-C" function void ref_rsv_set_sched_en(input int enable);
  import "DPI-C" function void ref_rsv_set_planes(input int planes);
  import "DPI-C" function void ref_rsv_set_weight(
    input int egress,
    input int ingress,
    input int weight
  );
  import "DPI-C" function void ref_rsv_set_quota(
    input int ingress,
    input int egress,
    input int prot,
    input int other
  );
  import "DPI-C" function void ref_rsv_voq(
    input int     ingress,
    input longint pending,
    input longint head_last
  );
  import "DPI-C" function void ref_rsv_slot(input int slot);
  import "DPI-C" function int ref_rsv_pick(
    input int ingress,
    input int entry_blocked,
    input int pick_a
  );
  import "DPI-C" function void ref_rsv_pop(
    input int ingress,
    input int pair_cells
  );
  import "DPI-C" function void ref_rsv_set_pair_limit(input int limit);
  import "DPI-C" function void ref_rsv_flush(
    input int egress,
    input int active
  );
  import "DPI-C" function void ref_rsv_flush_restore(input int egress);
  import "DPI-C" function int ref_rsv_replica(
    input int ingress,
    input int egress
  );
  import "DPI-C" function int ref_rsv_pair_sends(input int ingress);
  import "DPI-C" function void ref_rsv_credit(
    input int ingress,
    input int egress,
    input int prot,
    input int count
  );
  import "DPI-C" function void ref_rsv_tick();
  import "DPI-C" function int ref_rsv_target(
    input int ingress,
    input int slot
  );
  import "DPI-C" function int ref_rsv_cri(
    input int ingress,
    input int slot
  );
  import "DPI-C" function int ref_rsv_count(
    input int ingress,
    input int egress
  );
  import "DPI-C" function int ref_rsv_cap(input int ingress);
  import "DPI-C" function int ref_rsv_table_id(input int ingress);
  import "DPI-C" function int ref_rsv_credits(
    input int ingress,
    input int egress,
    input int prot
  );
  import "DPI-C" function int ref_rsv_allowance(
    input int ingress,
    input int egress
  );
  import "DPI-C" function int ref_rsv_lock(
    input int ingress,
    input int egress
  );
  import "DPI-C" function int ref_rsv_class_ptr(input int ingress);

  // --------------------------------------------------------------------------
  // Switch-element contention
  // --------------------------------------------------------------------------
  import "DPI-C" function int ref_se_decide(
    input int valid0,
    input int role0,
    input int dist0,
    input int count0,
    input int valid1,
    input int role1,
    input int dist1,
    input int count1,
    input int aging,
    input int tie_winner
  );
  import "DPI-C" function int ref_se_count_next(
    input int count,
    input int won
  );
  import "DPI-C" function int ref_se_decide_lag(
    input int valid0,
    input int role0,
    input int dist0,
    input int count0,
    input int lag0,
    input int valid1,
    input int role1,
    input int dist1,
    input int count1,
    input int lag1,
    input int aging,
    input int tie_winner
  );
  import "DPI-C" function int ref_se_dist(
    input int own_pos,
    input int twin_pos
  );
  import "DPI-C" function int ref_se_role_next(
    input int role,
    input int own_pos,
    input int twin_pos
  );
  import "DPI-C" function int ref_se_lag_drop(
    input int paired,
    input int own_pos,
    input int twin_pos,
    input int stages,
    input int lag
  );

endpackage
