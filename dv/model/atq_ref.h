/* ==========================================================================
 * atq_ref.h : reference model of the switch, DPI-C interface
 * ========================================================================== */
#ifndef ATQ_REF_H
#define ATQ_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* --------------------------------------------------------------------------
 * Limits and codes
 * -------------------------------------------------------------------------- */
#define REF_MAX_PORTS     16
#define REF_CLASSES       4
#define REF_REASONS       9
#define REF_COUNTERS      40
#define REF_BUFFER_CELLS  1024
#define REF_MAX_PKT_BYTES 1536
#define REF_CELL_BYTES    64
#define REF_HALF_SENT     24

/* Admission outcome mask returned by ref_pkt_in: bit r for drop reason r
 * (interface specification, section 5.1), REF_ADMIT when admission is
 * possible. Exactly one bit set means the outcome is certain. */
#define REF_ADMIT         0x200

/* Status codes of ref_pkt_out */
#define REF_OUT_OK          0
#define REF_OUT_UNEXPECTED  1
#define REF_OUT_SKIPPED     2
#define REF_OUT_ERR_BIT     3
#define REF_OUT_BAD_FLOW    4

/* Three-valued flag used for register state seen by a packet */
#define REF_NO            0
#define REF_YES           1
#define REF_UNKNOWN       2

/* --------------------------------------------------------------------------
 * Cell-level model of admission, delivery and counters
 *
 * The testbench reports every packet at its tlast (ref_pkt_in), every cell
 * whose last beat leaves an egress (ref_cell_out) and every packet that
 * leaves an egress (ref_pkt_out). Packets are matched per flow (ingress,
 * egress, class) by length and a 32-bit payload hash, and must arrive
 * exactly once and in order.
 * -------------------------------------------------------------------------- */
void        ref_init(int n_ports);
void        ref_set_voq_thresh(int ingress, int cells);
void        ref_set_class_thresh(int ingress, int cls, int cells);
void        ref_set_quota(int ingress, int egress, int prot, int other);

int         ref_pkt_in(int ingress, int dest, int cls, int len, int keep_bad,
                       int in_dis, int out_dis, int flush, int hash,
                       long long tag);
void        ref_cell_out(int egress, int src, int cls);
int         ref_pkt_out(int egress, int src, int cls, int len, int hash,
                        int err, long long *tag);
const char *ref_last_msg(void);

/* Mark every packet still pending on matching flows as one that may be
 * lost (-1 matches any ingress, egress or class). */
void        ref_allow_loss(int ingress, int egress, int cls);

/* Allow a number of future packets of one flow to go missing, each one
 * counted in ref_lost_count. */
void        ref_allow_flow_loss(int ingress, int egress, int cls, int packets);

/* Allow a number of packets of the classes in a mask (bit c for class c)
 * to go missing on any flow, for faults whose victims are not known. */
void        ref_allow_class_loss(int cls_mask, int packets);

/* Egress and ingress flushes: every pending packet of the port becomes one
 * that may be lost, and the flush counters (34 to 37) are allowed up to the
 * cells that can be discarded. ref_lossy_missing_cells returns the cells of
 * such packets of an ingress that went missing. */
void        ref_flush_egress(int egress);
void        ref_flush_settle(int egress);
void        ref_flush_ingress(int ingress);
long long   ref_lossy_missing_cells(int ingress);
long long   ref_pending_cells(int ingress, int egress, int cls);

/* SCHED_EN as written by the test. A test clears it only while no admitted
 * cell is ungranted, and queued cells are then known exactly. */
void        ref_set_sched_en(int enable);

/* Protected cells that left an egress (-1 for every egress), and protected
 * cells of one ingress that left their egress. */
long long   ref_prot_cells_out(int egress);
long long   ref_prot_cells_from(int ingress);

int         ref_pending_must(void);
int         ref_egress_pending_must(int egress);
int         ref_pending_unexcused(void);
int         ref_pending_all(void);
int         ref_flow_pending(int ingress, int egress, int cls);
int         ref_uncertain_count(void);
int         ref_lost_count(void);
int         ref_delivered_count(void);
int         ref_admitted_count(void);
int         ref_offered_count(void);

/* Resolve packets still pending at the end of a test, then read the
 * expected range of counter index of a port. ref_counter_allow replaces
 * the range of one counter (port -1 for every port). */
void        ref_finalize(void);
long long   ref_counter_lo(int port, int index);
long long   ref_counter_hi(int port, int index);
void        ref_counter_allow(int port, int index, long long lo,
                              long long hi);

/* --------------------------------------------------------------------------
 * Resequencing of tracked flows (interface section 8.1)
 *
 * A tracked flow is named before its first packet, and its packets then take
 * sequence numbers from 0 in admission order, so every packet must be
 * admitted for certain. The testbench reports every cell of the flow that
 * leaves a plane outlet, plane 0 first within a cycle, with its outlet
 * verdict, its plane and the outlet cycle. The model holds, releases, parks and drops
 * cells by the resequencing rules, reassembles the released cells, and
 * takes a packet that can no longer be completed out of the scoreboard at
 * once, so that its arrival is an error and a completed packet that goes
 * missing is one too. A packet of the flow that leaves the egress before
 * the model completed it is reported as unexpected.
 *
 * Releases outside a forced release are taken at once, except that a
 * plane 1 cell in the slot of a move that took effect at once is compared
 * with the expected number that the move set. A forced release ends within
 * bounds set by its release steps (two to three a slot), and a timed gap
 * falls between GAP_AGE slots and GAP_AGE slots plus 8N cycles after its
 * timer starts. An outcome that depends on either inside those bounds is
 * counted in ref_rsq_unsure instead of being guessed. The testbench calls
 * ref_rsq_tick every cycle, so that a timed gap is declared with no cell
 * arriving, and reports every GAP_AGE write. A failed cell of unknown flow
 * is reported with ref_rsq_unknown at its outlet cycle, and arms every
 * tracked flow.
 * -------------------------------------------------------------------------- */
#define REF_RSQ_RELEASED  0
#define REF_RSQ_HELD      1
#define REF_RSQ_LATE      2
#define REF_RSQ_FORCED    3
#define REF_RSQ_PARKED    4
#define REF_RSQ_DROPPED   5
#define REF_RSQ_FAILED    6
#define REF_RSQ_ELIM      7
#define REF_RSQ_UNSURE    8
#define REF_RSQ_UNTRACKED 9

void        ref_rsq_track(int ingress, int egress, int cls);
int         ref_rsq_arrive(int egress, int src, int cls, int seq, int good,
                           int paired, int plane, long long cycle);

/* Sums over the tracked flows of one egress: late cells (RSQ_LATE, dropped
 * ones included), failed cells, eliminated copies, forced window moves,
 * cells dropped beyond the window, arrivals certainly inside a forced
 * release, held cells that the last move released, cells held now, and
 * good cells kept that arrived after a forcing cell numbered above them */
long long   ref_rsq_late(int egress);
long long   ref_rsq_failed(int egress);
long long   ref_rsq_elim(int egress);
long long   ref_rsq_forced(int egress);
long long   ref_rsq_dropped(int egress);
long long   ref_rsq_parked(int egress);
long long   ref_rsq_force_held(int egress);
long long   ref_rsq_held(int egress);
long long   ref_rsq_behind(int egress);

/* Timed gaps declared, second forcing cells kept (design review DR-30),
 * lost cells not yet covered by a timed gap, packets discarded in
 * reassembly (RASM_DISC of the tracked flows), known-loss counts, gaps
 * sent alone, and releases that carry a gap (RSQ_GAP). A flow whose gap timer expires with nothing held sends a gap
 * alone, which discards its open packet, only while its known-loss count
 * is above zero and once per released cell. */
long long   ref_rsq_gaps(int egress);
long long   ref_rsq_second_kept(int egress);
long long   ref_rsq_lost_open(int egress);
long long   ref_rsq_discarded(int egress);
long long   ref_rsq_known(int egress);
long long   ref_rsq_alone(int egress);
long long   ref_rsq_gap_releases(int egress);
void        ref_rsq_set_gap_age(int slots);
void        ref_rsq_tick(long long cycle);
void        ref_rsq_unknown(long long cycle);

/* Window moves of two flows of one egress in one slot, both flows with
 * cells held. Only a move with a held cell below its new expected number
 * takes the park store, so neither cell is dropped for want of it unless
 * both need it. */
long long   ref_rsq_meetings(int egress);
const char *ref_rsq_meet_msg(void);

/* Expected number of a tracked flow, unwrapped (-1 for a flow that is not
 * tracked) */
long long   ref_rsq_expected(int ingress, int egress, int cls);
int         ref_rsq_unsure(void);
const char *ref_rsq_msg(void);

/* --------------------------------------------------------------------------
 * CRC-32 and SECDED of the microarchitecture conventions
 * -------------------------------------------------------------------------- */

/* CRC-32/ISO-HDLC over one byte, on the raw register (start 0xFFFFFFFF and
 * invert at the end). */
unsigned int ref_crc32_byte(unsigned int crc, int byte);

/* Check bits and overall parity of the extended Hamming code over the low
 * width bits of data (width 16 or 64). The result is {parity, check}, so the
 * codeword is {result, data}. */
int         ref_secded_check(unsigned long long data, int width);

/* --------------------------------------------------------------------------
 * Reservation tables, picks, allowances and credits (interface section 6)
 *
 * One scheduler is modelled. Call order inside one clock cycle:
 *   1. ref_rsv_voq for every ingress whose VOQ state the scheduler sees in
 *      this cycle (voq_pending and voq_head_last, bit {class, egress});
 *   2. at phase 0, ref_rsv_slot(slot_count);
 *   3. at phase 1 (pick A) and phase 3 (pick B), ref_rsv_pick per ingress;
 *   4. ref_rsv_credit for each credit return seen in the cycle;
 *   5. ref_rsv_tick once, which applies held quota increases.
 * A pick returns the granted VOQ {class, egress} or -1, with REF_RSV_PAIR
 * set for a pair grant. Pick A (pick_a set) is a replica pick when a
 * replica is owed to an egress whose table count is below the cap, and
 * then returns REF_RSV_REPLICA with the egress. The grant's send
 * slot is ref_rsv_target(ingress, slot). Pick B must be given the VOQ state
 * after pick A. The caller reports whether the send-schedule entry of the
 * target slot still holds an unsent cell of an earlier grant slot, because
 * the depth of that schedule is a design choice.
 *
 * The class pointer rule is read as follows: after a pick of class c whose
 * count stays above zero the pointer is set to c, and after a pick that
 * takes the count to zero it is set to c + 1 (mod 4).
 * -------------------------------------------------------------------------- */
#define REF_RSV_PAIR       0x100
#define REF_RSV_REPLICA    0x200
#define REF_RSV_PAIR_LIMIT 12

void        ref_rsv_init(int n_ports, int tau, int depth, int class_wt,
                         int planes);
void        ref_rsv_set_sched_en(int enable);
void        ref_rsv_set_planes(int planes);
void        ref_rsv_set_weight(int egress, int ingress, int weight);
void        ref_rsv_set_quota(int ingress, int egress, int prot, int other);
void        ref_rsv_voq(int ingress, long long pending,
                        long long head_last);
void        ref_rsv_slot(int slot);
int         ref_rsv_pick(int ingress, int entry_blocked, int pick_a);
void        ref_rsv_credit(int ingress, int egress, int prot, int count);

/* Cells of pair grants and replica picks taken from the send schedule, an
 * egress flush starting or ending (returns for it are ignored meanwhile),
 * and the restore of its counters to the quotas */
void        ref_rsv_pop(int ingress, int pair_cells);
void        ref_rsv_set_pair_limit(int limit);
void        ref_rsv_flush(int egress, int active);
void        ref_rsv_flush_restore(int egress);
int         ref_rsv_replica(int ingress, int egress);
int         ref_rsv_pair_sends(int ingress);
void        ref_rsv_tick(void);
int         ref_rsv_target(int ingress, int slot);
int         ref_rsv_cri(int ingress, int slot);
int         ref_rsv_count(int ingress, int egress);
int         ref_rsv_cap(int ingress);
int         ref_rsv_table_id(int ingress);
int         ref_rsv_credits(int ingress, int egress, int prot);
int         ref_rsv_allowance(int ingress, int egress);
int         ref_rsv_lock(int ingress, int egress);
int         ref_rsv_class_ptr(int ingress);

/* --------------------------------------------------------------------------
 * Switch-element contention for one output (interface section 7.1)
 *
 * Roles: 0 single, 1 original, 2 replica. dist is the number of stages by
 * which an original leads, or a replica lags, its twin. count is the
 * offer's contention counter. tie_winner is the input that wins the next
 * full tie (0 after reset). The result is -1 with no valid offer, otherwise
 * the winning input plus 2 when the decision was a full tie, after which
 * the caller sets tie_winner to the losing input.
 * -------------------------------------------------------------------------- */
#define REF_ROLE_SINGLE   0
#define REF_ROLE_ORIGINAL 1
#define REF_ROLE_REPLICA  2
#define REF_SE_COUNT_MAX  255

int         ref_se_decide(int valid0, int role0, int dist0, int count0,
                          int valid1, int role1, int dist1, int count1,
                          int aging, int tie_winner);

/* Contention counter after a decision: cleared for the winner, incremented
 * and saturated at 255 for the loser. */
int         ref_se_count_next(int count, int won);

/* Decision with lag marks: a marked offer is dropped, takes no part, and
 * leaves both counters unchanged. Role code 3 counts as a single. */
int         ref_se_decide_lag(int valid0, int role0, int dist0, int count0,
                              int lag0, int valid1, int role1, int dist1,
                              int count1, int lag1, int aging,
                              int tie_winner);

/* Twin record rules of one paired copy. Positions run from -1 (not sent)
 * to stages (passed its outlet check). ref_se_role_next swaps the roles
 * when the replica passes the original, and ref_se_lag_drop marks a copy
 * whose twin has passed and which lags it by at least lag stages. */
int         ref_se_dist(int own_pos, int twin_pos);
int         ref_se_role_next(int role, int own_pos, int twin_pos);
int         ref_se_lag_drop(int paired, int own_pos, int twin_pos, int stages,
                            int lag);

#ifdef __cplusplus
}
#endif

#endif
