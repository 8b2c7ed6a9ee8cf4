/* ==========================================================================
 * atq_ref.c : reference model of the switch
 * ========================================================================== */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "atq_ref.h"

/* ==========================================================================
 * Packet flows
 * ========================================================================== */

#define REF_PKT_MUST  0
#define REF_PKT_MAYBE 1

/* A packet admitted for certain must be delivered. A packet whose admission
 * falls in the uncertain band may be delivered or not. A lossy packet was
 * pending when a test allowed losses on its flow. */
typedef struct ref_pkt {
  struct ref_pkt *next;
  int             len;
  unsigned int    hash;
  long long       tag;
  int             kind;
  int             lossy;
  int             cells;
  int             outcomes;
  int             cls;
} ref_pkt_t;

typedef struct {
  ref_pkt_t *head;
  ref_pkt_t *tail;
  int        count;
} ref_flow_t;

typedef struct {
  long long lo;
  long long hi;
  int       forced;
} ref_range_t;

static int         n_ports = 16;
static ref_flow_t  flows[REF_MAX_PORTS][REF_MAX_PORTS][REF_CLASSES];
static char        last_msg[512];

/* Configuration seen by admission */
static int         voq_thresh[REF_MAX_PORTS];
static int         class_thresh[REF_MAX_PORTS][REF_CLASSES];

/* Largest thresholds set since reset. An admission leaves the queued cells
 * of its VOQ and class within the thresholds of that cycle, and only an
 * admission adds queued cells, so these bound the queued cells from above
 * however many admitted cells are still in the planes or the egress. */
static int         voq_cap[REF_MAX_PORTS];
static int         class_cap[REF_MAX_PORTS][REF_CLASSES];

/* Tag of the newest packet of each flow when its egress was last flushed */
static long long   flush_mark[REF_MAX_PORTS][REF_MAX_PORTS][REF_CLASSES];
static int         quota_prot[REF_MAX_PORTS][REF_MAX_PORTS];
static int         quota_other[REF_MAX_PORTS][REF_MAX_PORTS];

/* Cells admitted for certain, cells admitted including uncertain packets,
 * and cells whose last beat has left the egress, per VOQ. */
static int         adm_lo[REF_MAX_PORTS][REF_MAX_PORTS][REF_CLASSES];
static int         adm_hi[REF_MAX_PORTS][REF_MAX_PORTS][REF_CLASSES];
static int         cells_out[REF_MAX_PORTS][REF_MAX_PORTS][REF_CLASSES];

/* Cells of pending packets admitted for certain and then made lossy. A flush
 * can discard them anywhere, so they are left out of every lower bound. */
static int         lossy_lo[REF_MAX_PORTS][REF_MAX_PORTS][REF_CLASSES];

/* Counter bookkeeping */
static long long   rx_pkts[REF_MAX_PORTS];
static long long   admit_lo[REF_MAX_PORTS][REF_CLASSES];
static long long   admit_hi[REF_MAX_PORTS][REF_CLASSES];
static long long   drop_lo[REF_MAX_PORTS][REF_REASONS];
static long long   drop_hi[REF_MAX_PORTS][REF_REASONS];
static long long   tx_pkts[REF_MAX_PORTS][REF_CLASSES];
static long long   tx_cut[REF_MAX_PORTS][REF_CLASSES];
static long long   tx_cells[REF_MAX_PORTS];
static long long   tx_cut_cells[REF_MAX_PORTS];
static long long   prot_cells_out[REF_MAX_PORTS];
static ref_range_t forced[REF_MAX_PORTS][REF_COUNTERS];
static int         loss_budget[REF_MAX_PORTS][REF_MAX_PORTS][REF_CLASSES];

/* Losses allowed on any flow of the classes in class_loss_mask, cells of
 * lossy packets that went missing per ingress, and the upper bounds of the
 * flush counters (34 to 37) per port */
static int         class_loss_budget;
static int         class_loss_mask;
static long long   lossy_missing_cells[REF_MAX_PORTS];
static long long   flush_hi[REF_MAX_PORTS][4];
static long long   prot_cells_in[REF_MAX_PORTS];

/* While the scheduler is stopped no cell is granted, so queued cells are the
 * cells admitted since the stop (the test stops it with every VOQ empty) */
static int         sched_stopped;
static int         stop_adm_lo[REF_MAX_PORTS][REF_MAX_PORTS][REF_CLASSES];
static int         stop_adm_hi[REF_MAX_PORTS][REF_MAX_PORTS][REF_CLASSES];

static int         n_uncertain;
static int         n_lost;
static int         n_delivered;
static int         n_admitted;
static int         n_offered;

/* Resequencing of tracked flows, further below */
static void rsq_reset(void);
static void rsq_admit(int i, int e, int c, ref_pkt_t *pkt);
static int  rsq_delivered(int i, int e, int c, ref_pkt_t *pkt);
static void rsq_cell_out(int i, int e, int c);

/* ==========================================================================
 * Helpers
 * ========================================================================== */

static int cells_of(int len) {
  return (len + REF_CELL_BYTES - 1) / REF_CELL_BYTES;
}

static int valid_port(int port) {
  return port >= 0 && port < n_ports;
}

static void flow_push(ref_flow_t *flow, ref_pkt_t *pkt) {
  pkt->next = NULL;
  if (flow->tail) {
    flow->tail->next = pkt;
  } else {
    flow->head = pkt;
  }
  flow->tail = pkt;
  flow->count++;
}

static void flow_clear(ref_flow_t *flow) {
  ref_pkt_t *pkt = flow->head;
  while (pkt) {
    ref_pkt_t *next = pkt->next;
    free(pkt);
    pkt = next;
  }
  flow->head  = NULL;
  flow->tail  = NULL;
  flow->count = 0;
}

static int bits_set(int mask) {
  int n = 0;
  while (mask) {
    n += mask & 1;
    mask >>= 1;
  }
  return n;
}

/* Bounds on the cells queued in one VOQ. Queued cells are admitted cells not
 * yet taken for sending (a cell of a pair grant at the take of its first
 * copy), and the take is internal. Every cell that has left the egress was
 * taken, so admitted minus out is an upper bound. Taken cells that have not
 * left hold a credit, so at most the group's quota of them exist, which
 * gives the lower bound. Two cells of slack cover the pipeline between a
 * beat on the wire and the internal decision. */
static void voq_bounds(int i, int e, int c, int *lo, int *hi) {
  int quota = (c == 0) ? quota_prot[i][e] : quota_other[i][e];
  int upper = adm_hi[i][e][c] - cells_out[i][e][c];
  int lower =
      adm_lo[i][e][c] - lossy_lo[i][e][c] - cells_out[i][e][c] - quota - 2;
  if (sched_stopped) {
    upper = adm_hi[i][e][c] - stop_adm_lo[i][e][c];
    lower = adm_lo[i][e][c] - stop_adm_hi[i][e][c];
  }
  if (!sched_stopped && upper > voq_cap[i]) {
    upper = voq_cap[i];
  }
  *hi = upper < 0 ? 0 : upper;
  *lo = lower < 0 ? 0 : lower;
}

/* Bounds on all queued cells of an ingress for one egress. Classes 1 to 3
 * share one quota, so their sum has a tighter lower bound than the sum of
 * their own bounds. */
static void buffer_bounds(int i, int e, int *lo, int *hi) {
  int plo;
  int phi;
  int vlo;
  int vhi;
  int c;
  int other = sched_stopped ? 0 : -quota_other[i][e] - 2;

  voq_bounds(i, e, 0, &plo, &phi);
  *hi = phi;
  for (c = 1; c < REF_CLASSES; c++) {
    voq_bounds(i, e, c, &vlo, &vhi);
    *hi += vhi;
    other += sched_stopped
                 ? adm_lo[i][e][c] - stop_adm_hi[i][e][c]
                 : adm_lo[i][e][c] - lossy_lo[i][e][c] - cells_out[i][e][c];
  }
  *lo = plo + (other < 0 ? 0 : other);
}

static void class_bounds(int i, int c, int *lo, int *hi) {
  int e;
  *lo = 0;
  *hi = 0;
  for (e = 0; e < n_ports; e++) {
    int vlo;
    int vhi;
    voq_bounds(i, e, c, &vlo, &vhi);
    *lo += vlo;
    *hi += vhi;
  }
  if (!sched_stopped && *hi > class_cap[i][c]) {
    *hi = class_cap[i][c];
  }
}

/* Three-valued test of "queued + cells > limit" */
static int exceeds(int lo, int hi, int cells, int limit) {
  if (lo + cells > limit) {
    return REF_YES;
  }
  if (hi + cells <= limit) {
    return REF_NO;
  }
  return REF_UNKNOWN;
}

/* ==========================================================================
 * Configuration and reset
 * ========================================================================== */

void ref_init(int ports) {
  int i;
  int e;
  int c;

  for (i = 0; i < REF_MAX_PORTS; i++) {
    for (e = 0; e < REF_MAX_PORTS; e++) {
      for (c = 0; c < REF_CLASSES; c++) {
        flow_clear(&flows[i][e][c]);
      }
    }
  }
  n_ports = (ports > 0 && ports <= REF_MAX_PORTS) ? ports : REF_MAX_PORTS;

  memset(adm_lo, 0, sizeof(adm_lo));
  memset(adm_hi, 0, sizeof(adm_hi));
  memset(cells_out, 0, sizeof(cells_out));
  memset(lossy_lo, 0, sizeof(lossy_lo));
  memset(rx_pkts, 0, sizeof(rx_pkts));
  memset(admit_lo, 0, sizeof(admit_lo));
  memset(admit_hi, 0, sizeof(admit_hi));
  memset(drop_lo, 0, sizeof(drop_lo));
  memset(drop_hi, 0, sizeof(drop_hi));
  memset(tx_pkts, 0, sizeof(tx_pkts));
  memset(tx_cut, 0, sizeof(tx_cut));
  memset(tx_cells, 0, sizeof(tx_cells));
  memset(tx_cut_cells, 0, sizeof(tx_cut_cells));
  memset(prot_cells_out, 0, sizeof(prot_cells_out));
  memset(forced, 0, sizeof(forced));
  memset(loss_budget, 0, sizeof(loss_budget));
  memset(lossy_missing_cells, 0, sizeof(lossy_missing_cells));
  memset(flush_hi, 0, sizeof(flush_hi));
  memset(flush_mark, 0xff, sizeof(flush_mark));
  memset(prot_cells_in, 0, sizeof(prot_cells_in));
  memset(stop_adm_lo, 0, sizeof(stop_adm_lo));
  memset(stop_adm_hi, 0, sizeof(stop_adm_hi));
  class_loss_budget = 0;
  class_loss_mask   = 0;
  sched_stopped     = 0;
  n_uncertain = 0;
  n_lost      = 0;
  n_delivered = 0;
  n_admitted  = 0;
  n_offered   = 0;
  rsq_reset();

  /* Register reset values */
  for (i = 0; i < REF_MAX_PORTS; i++) {
    voq_thresh[i] = 64;
    voq_cap[i]    = 64;
    for (c = 0; c < REF_CLASSES; c++) {
      class_thresh[i][c] = 256;
      class_cap[i][c]    = 256;
    }
    for (e = 0; e < REF_MAX_PORTS; e++) {
      quota_prot[i][e]  = (n_ports == 16) ? 28 : 48;
      quota_other[i][e] = (n_ports == 16) ? 36 : 80;
    }
  }
  last_msg[0] = 0;
}

void ref_set_voq_thresh(int ingress, int cells) {
  if (valid_port(ingress)) {
    voq_thresh[ingress] = cells;
    if (cells > voq_cap[ingress]) {
      voq_cap[ingress] = cells;
    }
  }
}

void ref_set_class_thresh(int ingress, int cls, int cells) {
  if (valid_port(ingress) && cls >= 0 && cls < REF_CLASSES) {
    class_thresh[ingress][cls] = cells;
    if (cells > class_cap[ingress][cls]) {
      class_cap[ingress][cls] = cells;
    }
  }
}

void ref_set_quota(int ingress, int egress, int prot, int other) {
  if (valid_port(ingress) && valid_port(egress)) {
    quota_prot[ingress][egress]  = prot;
    quota_other[ingress][egress] = other;
  }
}

/* ==========================================================================
 * Admission
 * ========================================================================== */

/* Walk the reasons in order of precedence. A condition that certainly holds
 * ends the walk, and one that may hold adds its reason to the outcomes.
 * Threshold and buffer-full results are exact only where the bounds meet,
 * which a test gets by keeping the switch far from filling or by holding
 * the egress sink so that the queued cells are known. Packets inside the
 * band are accepted either way and counted in ref_uncertain_count. */
int ref_pkt_in(int ingress, int dest, int cls, int len, int keep_bad,
               int in_dis, int out_dis, int flush, int hash, long long tag) {
  int outcomes = 0;
  int done     = 0;
  int cells    = cells_of(len);
  int conds[REF_REASONS];
  int order[REF_REASONS] = {6, 5, 4, 3, 7, 8, 2, 1, 0};
  int k;
  int lo;
  int hi;

  if (!valid_port(ingress) || cls < 0 || cls >= REF_CLASSES) {
    snprintf(last_msg, sizeof(last_msg), "bad packet attributes");
    return 0;
  }
  n_offered++;
  rx_pkts[ingress]++;

  for (k = 0; k < REF_REASONS; k++) {
    conds[k] = REF_NO;
  }
  conds[6] = in_dis;
  conds[5] = (dest >= n_ports) ? REF_YES : REF_NO;
  conds[4] = keep_bad ? REF_YES : REF_NO;
  conds[3] = (len > REF_MAX_PKT_BYTES) ? REF_YES : REF_NO;
  if (conds[5] == REF_NO) {
    conds[7] = out_dis;
    conds[8] = flush;
    if (cells <= REF_BUFFER_CELLS) {
      int e;
      int blo = 0;
      int bhi = 0;
      int half = 0;
      for (e = 0; e < n_ports; e++) {
        buffer_bounds(ingress, e, &lo, &hi);
        blo += lo;
        bhi += hi;
        half += cells_out[ingress][e][0];
      }

      /* A cell of a pair grant holds its place until its second copy is
       * taken, which can be after its first copy has left the egress. An
       * ingress holds at most REF_HALF_SENT such cells. */
      bhi += half < REF_HALF_SENT ? half : REF_HALF_SENT;
      conds[2] = exceeds(blo, bhi, cells, REF_BUFFER_CELLS);
      class_bounds(ingress, cls, &lo, &hi);
      conds[1] = exceeds(lo, hi, cells, class_thresh[ingress][cls]);
      voq_bounds(ingress, dest, cls, &lo, &hi);
      conds[0] = exceeds(lo, hi, cells, voq_thresh[ingress]);
    }
  }

  for (k = 0; k < REF_REASONS && !done; k++) {
    int r = order[k];
    if (conds[r] == REF_YES) {
      outcomes |= 1 << r;
      done = 1;
    } else if (conds[r] == REF_UNKNOWN) {
      outcomes |= 1 << r;
    }
  }
  if (!done) {
    outcomes |= REF_ADMIT;
  }

  /* Drop counts */
  if (!(outcomes & REF_ADMIT)) {
    for (k = 0; k < REF_REASONS; k++) {
      if (outcomes & (1 << k)) {
        drop_hi[ingress][k]++;
        if (bits_set(outcomes) == 1) {
          drop_lo[ingress][k]++;
        }
      }
    }
    if (bits_set(outcomes) > 1) {
      n_uncertain++;
    }
    return outcomes;
  }

  /* Admitted for certain, or possibly */
  {
    ref_pkt_t *pkt = (ref_pkt_t *)calloc(1, sizeof(ref_pkt_t));
    pkt->len      = len;
    pkt->hash     = (unsigned int)hash;
    pkt->tag      = tag;
    pkt->cells    = cells;
    pkt->outcomes = outcomes;
    pkt->cls      = cls;
    pkt->kind     = (outcomes == REF_ADMIT) ? REF_PKT_MUST : REF_PKT_MAYBE;
    flow_push(&flows[ingress][dest][cls], pkt);
    rsq_admit(ingress, dest, cls, pkt);
    adm_hi[ingress][dest][cls] += cells;
    if (cls == 0) {
      prot_cells_in[ingress] += cells;
    }
    admit_hi[ingress][cls]++;
    if (pkt->kind == REF_PKT_MUST) {
      adm_lo[ingress][dest][cls] += cells;
      admit_lo[ingress][cls]++;
      n_admitted++;
    } else {
      n_uncertain++;
      for (k = 0; k < REF_REASONS; k++) {
        if (outcomes & (1 << k)) {
          drop_hi[ingress][k]++;
        }
      }
    }
  }
  return outcomes;
}

/* ==========================================================================
 * Delivery
 * ========================================================================== */

void ref_cell_out(int egress, int src, int cls) {
  if (valid_port(egress) && valid_port(src) && cls >= 0 && cls < 4) {
    cells_out[src][egress][cls]++;
    if (cls == 0) {
      prot_cells_out[egress]++;
    }
    rsq_cell_out(src, egress, cls);
  }
}

/* An uncertain packet that arrives was admitted */
static void settle_delivered(int i, int e, ref_pkt_t *pkt) {
  int k;
  if (pkt->kind == REF_PKT_MUST && pkt->lossy) {
    lossy_lo[i][e][pkt->cls] -= pkt->cells;
  }
  if (pkt->kind != REF_PKT_MAYBE) {
    return;
  }
  adm_lo[i][e][pkt->cls] += pkt->cells;
  admit_lo[i][pkt->cls]++;
  for (k = 0; k < REF_REASONS; k++) {
    if (pkt->outcomes & (1 << k)) {
      drop_hi[i][k]--;
    }
  }
  n_admitted++;
  pkt->kind = REF_PKT_MUST;
}

/* A packet that will not arrive. An uncertain one on a flow without loss
 * was dropped at admission. A lossy one may have been either, so its
 * admission stays a range. */
static void settle_missing(int i, int e, ref_pkt_t *pkt) {
  int k;
  adm_hi[i][e][pkt->cls] -= pkt->cells;
  if (pkt->kind == REF_PKT_MUST) {
    adm_lo[i][e][pkt->cls] -= pkt->cells;
    n_lost++;
    if (pkt->lossy) {
      lossy_lo[i][e][pkt->cls] -= pkt->cells;
      lossy_missing_cells[i] += pkt->cells;
    }
  } else if (!pkt->lossy) {
    admit_hi[i][pkt->cls]--;
    if (bits_set(pkt->outcomes & ~REF_ADMIT) == 1) {
      for (k = 0; k < REF_REASONS; k++) {
        if (pkt->outcomes & (1 << k)) {
          drop_lo[i][k]++;
        }
      }
    }
  }
}

/* Packets a flow may still lose: its own budget plus the shared budget of
 * its class */
static int loss_allowed(int i, int e, int c) {
  int n = loss_budget[i][e][c];
  if (class_loss_mask & (1 << c)) {
    n += class_loss_budget;
  }
  return n;
}

static void loss_take(int i, int e, int c) {
  if (loss_budget[i][e][c] > 0) {
    loss_budget[i][e][c]--;
  } else if (class_loss_budget > 0) {
    class_loss_budget--;
  }
}

int ref_pkt_out(int egress, int src, int cls, int len, int hash, int err,
                long long *tag) {
  ref_flow_t *flow;
  ref_pkt_t  *pkt;
  int         skips      = 0;
  int         must_skips = 0;

  *tag = -1;
  if (!valid_port(egress) || !valid_port(src) || cls < 0 || cls > 3) {
    snprintf(last_msg, sizeof(last_msg),
             "egress %d: packet with tuser src %d class %d", egress, src, cls);
    return REF_OUT_BAD_FLOW;
  }
  flow = &flows[src][egress][cls];

  /* Find the packet, passing only packets that may be missing */
  for (pkt = flow->head; pkt; pkt = pkt->next) {
    if (pkt->len == len && pkt->hash == (unsigned int)hash) {
      break;
    }
    if (err && pkt->lossy && len <= 16 * ((pkt->len + 15) / 16)) {
      break;
    }
    if (pkt->kind == REF_PKT_MUST && !pkt->lossy &&
        must_skips >= loss_allowed(src, egress, cls)) {
      ref_pkt_t *later;
      ref_pkt_t *before = pkt;
      snprintf(last_msg, sizeof(last_msg),
               "flow %d->%d class %d: got %d bytes hash %08x, expected %d "
               "bytes hash %08x tag %lld after %d skipped",
               src, egress, cls, len, (unsigned int)hash, pkt->len, pkt->hash,
               pkt->tag, skips);

      /* Take the packet out if it is further on, so one fault is reported
       * once, and leave the packets it passed pending */
      for (later = pkt->next; later; before = later, later = later->next) {
        if (later->len == len && later->hash == (unsigned int)hash) {
          before->next = later->next;
          if (flow->tail == later) {
            flow->tail = before;
          }
          flow->count--;
          *tag = later->tag;
          settle_delivered(src, egress, later);
          n_delivered++;
          free(later);
          break;
        }
      }
      return REF_OUT_SKIPPED;
    }
    if (pkt->kind == REF_PKT_MUST && !pkt->lossy) {
      must_skips++;
    }
    skips++;
  }
  if (!pkt) {
    snprintf(last_msg, sizeof(last_msg),
             "flow %d->%d class %d: unexpected %d bytes hash %08x, %d "
             "pending",
             src, egress, cls, len, (unsigned int)hash, flow->count);
    return REF_OUT_UNEXPECTED;
  }

  /* Remove the skipped packets and the match */
  while (flow->head != pkt) {
    ref_pkt_t *gone = flow->head;
    flow->head = gone->next;
    flow->count--;
    if (gone->kind == REF_PKT_MUST && !gone->lossy) {
      loss_take(src, egress, cls);
    }
    settle_missing(src, egress, gone);
    free(gone);
  }
  flow->head = pkt->next;
  if (!flow->head) {
    flow->tail = NULL;
  }
  flow->count--;
  *tag = pkt->tag;

  /* A packet cut short by a flush carries the error bit. Its cells that
   * left count in cells_out, so only the others leave the admitted count. */
  if (err && (pkt->len != len || pkt->hash != (unsigned int)hash)) {
    tx_cut[egress][cls]++;
    tx_cut_cells[egress] += cells_of(len);
    settle_missing(src, egress, pkt);
    adm_hi[src][egress][cls] += cells_of(len);
    if (pkt->kind == REF_PKT_MUST) {
      adm_lo[src][egress][cls] += cells_of(len);
    }
    free(pkt);
    snprintf(last_msg, sizeof(last_msg), "cut packet");
    return REF_OUT_OK;
  }

  settle_delivered(src, egress, pkt);
  tx_pkts[egress][cls]++;
  tx_cells[egress] += pkt->cells;
  n_delivered++;
  if (!rsq_delivered(src, egress, cls, pkt)) {
    snprintf(last_msg, sizeof(last_msg),
             "flow %d->%d class %d: %d bytes tag %lld delivered, but the resequencing "
             "model has not completed it",
             src, egress, cls, len, pkt->tag);
    free(pkt);
    return REF_OUT_UNEXPECTED;
  }
  free(pkt);
  if (err) {
    snprintf(last_msg, sizeof(last_msg),
             "flow %d->%d class %d: error bit on a good packet of %d bytes",
             src, egress, cls, len);
    return REF_OUT_ERR_BIT;
  }
  last_msg[0] = 0;
  return REF_OUT_OK;
}

const char *ref_last_msg(void) {
  return last_msg;
}

/* ==========================================================================
 * Resequencing of tracked flows
 * ========================================================================== */

#define RSQ_SEQ_SPAN   65536
#define RSQ_HELD       0x01
#define RSQ_PARKED     0x02
#define RSQ_COPY_GOOD  0x04
#define RSQ_COPY_BAD   0x08

#define RSQ_FATE_OPEN  0
#define RSQ_FATE_SENT  1
#define RSQ_FATE_LOST  2

#define RSQ_NONE       (-1)

#define RSQ_SLOT_CYCLES 5

typedef struct {
  long long first;
  int       cells;
  long long tag;
  int       fate;
} rsq_pkt_t;

/* Sequence numbers are kept unwrapped, and a 16-bit number from the fabric
 * is read as the nearest unwrapped value to the expected number, which is
 * the split between ahead and behind of the interface rule. */
typedef struct {
  int            src;
  int            egress;
  int            cls;
  long long      next_seq;
  long long      expected;
  long long      last_released;
  int            held;
  unsigned char *state;

  /* Packets of the flow in sequence order */
  rsq_pkt_t     *pkts;
  int            n_pkts;
  int            max_pkts;
  int            scan;

  /* Reassembly context */
  int            open;
  long long      open_next;
  int            discarding;

  /* Last forced window move: the forcing cell s, the new expected number
   * s - SEQ_WINDOW + 1 (base), the outlet cycle and plane of s, the held
   * cells below the base, and whether its forced release may still run */
  int            releasing;
  long long      force_seq;
  long long      force_base;
  long long      force_cycle;
  int            force_held;
  int            force_plane;

  /* Outlet cycle and new expected number of the last move that took
   * effect at once on plane 0 with cells held */
  long long      quick_cycle;
  long long      quick_base;

  /* Release steps counted before slot step_slot of the release, as a
   * range, and the last slot with a plane 1 cell of the flow */
  long long      step_slot;
  long long      steps_lo;
  long long      steps_hi;
  long long      p1_slot;
  int            p1_good;
  long long      release_end;
  long long      delivered_end;
  int            out_pkt;
  int            out_cells;

  /* Counts */
  long long      late;
  long long      dropped;
  long long      failed;
  long long      elim;
  long long      forced;
  long long      lost_cells;
  long long      released;
  long long      gaps;
  long long      parked;
  long long      behind;
  long long      timed_gaps;
  long long      second_kept;
  long long      discarded;
  long long      alone;
  int            released_since_alone;

  /* Gap timer: lost cells not yet covered by a timed gap, lost cells of
   * known identity at or above the expected number, the outlet cycles
   * between which the running timer started and between which it declares
   * its gap. Numbers from doubt_lo below doubt_hi were skipped by a move
   * that a timed gap may have come before, so an arrival among them cannot
   * be decided. */
  long long      lost_count;
  long long      known_count;
  int            timer_on;
  long long      start_lo;
  long long      start_hi;
  long long      gap_lo;
  long long      gap_hi;
  long long      doubt_lo;
  long long      doubt_hi;
} rsq_flow_t;

/* One park store per egress, taken by the flow whose forced release runs,
 * and the last move with cells held on any flow of the egress. Two such
 * moves of different flows in one slot are a meeting. */
typedef struct {
  rsq_flow_t *owner;
  rsq_flow_t *move_flow;
  long long   move_seq;
  long long   move_cycle;
  long long   meetings;
} rsq_store_t;

static rsq_flow_t  *rsq_flows[REF_MAX_PORTS][REF_MAX_PORTS][REF_CLASSES];
static rsq_flow_t  *rsq_tracked[REF_MAX_PORTS * REF_MAX_PORTS * REF_CLASSES];
static int          rsq_n_tracked;
static rsq_store_t  rsq_stores[REF_MAX_PORTS];
static long long    rsq_gap_age = 256;
static long long    rsq_now;
static int          rsq_unsure;
static char         rsq_msg[256];
static char         rsq_meet_msg[256];

static int rsq_window(void) {
  return 1024 / n_ports;
}

static void rsq_reset(void) {
  int i;
  int e;
  int c;
  for (i = 0; i < REF_MAX_PORTS; i++) {
    for (e = 0; e < REF_MAX_PORTS; e++) {
      for (c = 0; c < REF_CLASSES; c++) {
        rsq_flow_t *flow = rsq_flows[i][e][c];
        if (flow) {
          free(flow->state);
          free(flow->pkts);
          free(flow);
          rsq_flows[i][e][c] = NULL;
        }
      }
    }
  }
  memset(rsq_stores, 0, sizeof(rsq_stores));
  rsq_n_tracked = 0;
  rsq_now       = 0;
  rsq_gap_age   = 256;
  rsq_unsure    = 0;
  rsq_msg[0] = 0;
  rsq_meet_msg[0] = 0;
}

static unsigned char *rsq_state(rsq_flow_t *flow, long long seq) {
  return &flow->state[seq & (RSQ_SEQ_SPAN - 1)];
}

static long long rsq_unwrap(rsq_flow_t *flow, int seq) {
  int delta = (int)(short)(unsigned short)((seq - flow->expected) & 0xffff);
  return flow->expected + delta;
}

static int rsq_find(rsq_flow_t *flow, long long seq) {
  int lo = 0;
  int hi = flow->n_pkts - 1;
  while (lo <= hi) {
    int        mid = (lo + hi) / 2;
    rsq_pkt_t *pkt = &flow->pkts[mid];
    if (seq < pkt->first) {
      hi = mid - 1;
    } else if (seq >= pkt->first + pkt->cells) {
      lo = mid + 1;
    } else {
      return mid;
    }
  }
  return RSQ_NONE;
}

/* A lost packet leaves the scoreboard at once, so that its arrival is an
 * error and the drain does not wait for it */
static void rsq_lose(rsq_flow_t *flow, int index) {
  ref_flow_t *list = &flows[flow->src][flow->egress][flow->cls];
  ref_pkt_t  *pkt;
  ref_pkt_t  *before = NULL;

  if (index == RSQ_NONE || flow->pkts[index].fate == RSQ_FATE_LOST) {
    return;
  }
  flow->pkts[index].fate = RSQ_FATE_LOST;
  for (pkt = list->head; pkt; before = pkt, pkt = pkt->next) {
    if (pkt->tag == flow->pkts[index].tag) {
      if (before) {
        before->next = pkt->next;
      } else {
        list->head = pkt->next;
      }
      if (list->tail == pkt) {
        list->tail = before;
      }
      list->count--;
      settle_missing(flow->src, flow->egress, pkt);
      free(pkt);
      return;
    }
  }
}

static void rsq_arm(rsq_flow_t *flow);

static void rsq_lose_cell(rsq_flow_t *flow, long long seq) {
  flow->lost_cells++;
  rsq_arm(flow);
  rsq_lose(flow, rsq_find(flow, seq));
}

/* Reassembly of one released cell */
static void rsq_rasm(rsq_flow_t *flow, long long seq, int gap) {
  int        index = rsq_find(flow, seq);
  rsq_pkt_t *pkt;
  long long  k;
  int        last;

  if (gap) {
    flow->discarded += flow->open != RSQ_NONE;
    rsq_lose(flow, flow->open);
    flow->open       = RSQ_NONE;
    flow->discarding = RSQ_NONE;
  }
  if (index == RSQ_NONE) {
    snprintf(rsq_msg, sizeof(rsq_msg), "flow %d->%d class %d: cell %lld of no packet",
             flow->src, flow->egress, flow->cls, seq);
    rsq_unsure++;
    return;
  }
  pkt  = &flow->pkts[index];
  k    = seq - pkt->first;
  last = k == pkt->cells - 1;

  /* Rest of a packet whose start was missing */
  if (flow->discarding != RSQ_NONE && k != 0) {
    rsq_lose(flow, index);
    if (last) {
      flow->discarding = RSQ_NONE;
    }
    return;
  }
  flow->discarding = RSQ_NONE;

  if (k == 0) {
    flow->discarded += flow->open != RSQ_NONE;
    rsq_lose(flow, flow->open);
    flow->open      = index;
    flow->open_next = 1;
  } else if (flow->open == index && k == flow->open_next) {
    flow->open_next++;
  } else {
    flow->discarded += (flow->open != RSQ_NONE) + (flow->open != index);
    rsq_lose(flow, flow->open);
    rsq_lose(flow, index);
    flow->open       = RSQ_NONE;
    flow->discarding = last ? RSQ_NONE : index;
    return;
  }
  if (last) {
    if (pkt->fate == RSQ_FATE_OPEN) {
      pkt->fate = RSQ_FATE_SENT;
    }
    flow->open = RSQ_NONE;
  }
}

static void rsq_release(rsq_flow_t *flow, long long seq) {
  int gap = seq != flow->last_released + 1;
  unsigned char *state = rsq_state(flow, seq);

  if (*state & RSQ_HELD) {
    flow->held--;
  }
  *state &= (unsigned char)~(RSQ_HELD | RSQ_PARKED);
  *rsq_state(flow, seq + RSQ_SEQ_SPAN / 2) = 0;
  flow->gaps += gap;
  flow->released_since_alone = 1;
  flow->last_released = seq;
  flow->expected      = seq + 1;
  flow->released++;
  rsq_rasm(flow, seq, gap);
}

static void rsq_release_chain(rsq_flow_t *flow, long long seq) {
  rsq_release(flow, seq);
  while (*rsq_state(flow, flow->expected) & RSQ_HELD) {
    rsq_release(flow, flow->expected);
  }
}

/* --------------------------------------------------------------------------
 * Gap timer
 * -------------------------------------------------------------------------- */

/* The outlet probe reports a cell at its header, and the egress handles it
 * after its last beat, so timer starts are taken this much later at most. */
#define RSQ_HANDLE_CYCLES 12

static long long rsq_gap_span(void) {
  return RSQ_SLOT_CYCLES * rsq_gap_age;
}

static long long rsq_gap_late(long long start) {
  return start + rsq_gap_span() + 8 * n_ports + RSQ_HANDLE_CYCLES;
}

/* Timer started between outlet cycles lo and hi. It runs only while lost
 * cells are not covered by a timed gap. */
static void rsq_timer_start(rsq_flow_t *flow, long long lo, long long hi) {
  flow->timer_on = flow->lost_count > 0;
  flow->start_lo = lo;
  flow->start_hi = hi;
  flow->gap_lo   = lo + rsq_gap_span();
  flow->gap_hi   = rsq_gap_late(hi);
}

/* Restart at the current cycle. The steps of a forced release restart the
 * timer too, so it runs from the last step at the latest. */
static void rsq_restart(rsq_flow_t *flow) {
  rsq_timer_start(flow, rsq_now, flow->release_end > rsq_now ? flow->release_end : rsq_now);
}

/* Both counts are 16 bits wide and saturate */
#define RSQ_COUNT_MAX 65535

static void rsq_count_up(long long *count) {
  if (*count < RSQ_COUNT_MAX) {
    (*count)++;
  }
}

/* A failure of the flow's own known flow, or a good cell dropped as lost,
 * restarts the timer while nothing is held. With cells held it only starts
 * a stopped timer, because the flow can hold nothing again only after a
 * move of the expected number, which restarts the timer. */
static void rsq_arm(rsq_flow_t *flow) {
  rsq_count_up(&flow->lost_count);
  rsq_count_up(&flow->known_count);
  if (flow->held == 0 || !flow->timer_on) {
    rsq_restart(flow);
  }
}

/* A failure of unknown flow leaves the known-loss count alone, starts a
 * stopped or waiting timer and restarts no running one. A timer past its
 * earliest expiry with nothing held may be waiting already, so its end
 * may also be as late as a new start would make it. */
static void rsq_arm_unknown(rsq_flow_t *flow, long long cycle) {
  rsq_count_up(&flow->lost_count);
  if (!flow->timer_on) {
    rsq_timer_start(flow, cycle, cycle);
  } else if (flow->held == 0 && cycle >= flow->gap_lo && rsq_gap_late(cycle) > flow->gap_hi) {
    flow->start_hi = cycle;
    flow->gap_hi   = rsq_gap_late(cycle);
  }
}

/* Numbers skipped without a release, at a timed gap, a window move or a
 * forced release */
static void rsq_skip_known(rsq_flow_t *flow, long long skipped) {
  flow->known_count -= skipped;
  if (flow->known_count < 0) {
    flow->known_count = 0;
  }
}

static long long rsq_lowest_held(rsq_flow_t *flow) {
  long long v;
  if (flow->held == 0) {
    return RSQ_NONE;
  }
  for (v = flow->expected; v < flow->expected + 2 * rsq_window(); v++) {
    if (*rsq_state(flow, v) & RSQ_HELD) {
      return v;
    }
  }
  return RSQ_NONE;
}

static void rsq_release_chain(rsq_flow_t *flow, long long seq);

/* Timed gap to the lowest held cell. The skipped numbers come off both
 * counts, and the timer restarts at the gap. */
static void rsq_gap(rsq_flow_t *flow) {
  long long low = rsq_lowest_held(flow);
  long long v;
  long long start_lo = flow->gap_lo;
  long long start_hi = flow->gap_hi;

  if (low == RSQ_NONE) {
    flow->timer_on = 0;
    return;
  }
  for (v = flow->expected; v < low; v++) {
    rsq_lose(flow, rsq_find(flow, v));
  }
  flow->lost_count -= low - flow->expected;
  if (flow->lost_count < 0) {
    flow->lost_count = 0;
  }
  rsq_skip_known(flow, low - flow->expected);
  flow->timed_gaps++;
  flow->expected = low;
  rsq_release_chain(flow, low);
  rsq_timer_start(flow, start_lo, start_hi);
}

/* An expiry with nothing held declares no gap, and the timer waits for the
 * next held cell. A known loss at or above the expected number means that
 * the open packet can never be completed, so a gap sent alone discards it
 * and frees the credits that the next cell of the flow can wait for. No
 * second gap alone goes before the flow releases another cell, so the
 * only packet that a gap alone can find is one opened since the last. */
static void rsq_expire_open(rsq_flow_t *flow) {
  if (flow->known_count == 0 || !flow->released_since_alone) {
    return;
  }
  flow->alone++;
  flow->released_since_alone = 0;
  if (flow->open == RSQ_NONE) {
    return;
  }
  flow->discarded++;
  rsq_lose(flow, flow->open);
  flow->open = RSQ_NONE;
}

static void rsq_timer_due(rsq_flow_t *flow, long long cycle) {
  while (flow->timer_on && cycle > flow->gap_hi) {
    if (flow->held > 0) {
      rsq_gap(flow);
    } else {
      rsq_expire_open(flow);
      flow->timer_on = 0;
    }
  }
}

/* A cell that becomes the lowest held cell restarts the timer of an armed
 * flow. The model releases the cells below the target of a forced release
 * at once, while the egress still holds them, but its steps restart the
 * timer up to the end of the release, which the running timer covers. */
static void rsq_hold(rsq_flow_t *flow, long long seq, int parked) {
  unsigned char *state = rsq_state(flow, seq);
  if (!(*state & RSQ_HELD)) {
    if (flow->lost_count > 0 && (flow->held == 0 || seq < rsq_lowest_held(flow)) &&
        !(flow->timer_on && rsq_now < flow->release_end)) {
      rsq_restart(flow);
    }
    flow->held++;
  }
  *state |= RSQ_HELD | (parked ? RSQ_PARKED : 0);
}

/* An arrival of an armed flow between the earliest and the latest cycle of
 * its timed gap, whose outcome depends on the order of the two. A cell
 * below the lowest held cell is kept before the gap and late after it. A
 * move to a cell a window ahead keeps every cell when the gap could only
 * have taken the window to the same number, and otherwise the numbers that
 * the move skips and the gap would not have (doubt_lo to doubt_hi) are
 * left undecided. With nothing held, the next cell of an open packet races
 * an expiry that sends a gap alone. */
static int rsq_gap_doubt(rsq_flow_t *flow, long long seq, long long cycle) {
  long long low;
  long long base = seq - rsq_window() + 1;

  if (seq >= flow->doubt_lo && seq < flow->doubt_hi) {
    return 1;
  }

  if (flow->timer_on && cycle >= flow->gap_lo && flow->held == 0) {
    return seq == flow->expected && flow->open != RSQ_NONE && flow->known_count > 0;
  }
  if (!flow->timer_on || cycle < flow->gap_lo || flow->held == 0) {
    return 0;
  }
  low = rsq_lowest_held(flow);
  if (seq < low) {
    return 1;
  }
  if (seq - flow->expected < rsq_window()) {
    return 0;
  }
  if (base > low) {
    return 1;
  }
  flow->doubt_lo = base;
  flow->doubt_hi = low;
  return 0;
}

/* Steps of a forced release up to the start of slot j after the forcing
 * slot. Steps fall at phases 2 to 4, from two cycles after the forcing
 * cell is handled (phase 1 on plane 0, phase 2 on plane 1), and phase 2 is
 * skipped in a slot in which plane 1 delivers a cell of the flow. Whether a
 * failed cell counts as delivered is not stated, so it gives a range. */
static void rsq_count_steps(rsq_flow_t *flow, long long slot) {
  for (; flow->step_slot < slot; flow->step_slot++) {
    int skip_lo = 0;
    int skip_hi = 0;
    if (flow->step_slot == 0) {
      flow->steps_lo += flow->force_plane == 0 ? 2 : 1;
      flow->steps_hi += flow->force_plane == 0 ? 2 : 1;
      continue;
    }
    if (flow->p1_slot == flow->step_slot) {
      skip_hi = 1;
      skip_lo = flow->p1_good;
    }
    flow->steps_lo += 3 - skip_hi;
    flow->steps_hi += 3 - skip_lo;
  }
}

/* Whether a forced release of the flow still runs when a cell handled in
 * the slot of an outlet cycle arrives. It needs one step per held cell
 * below the new expected number and one more that ends it, and an arrival
 * in the slot of the forcing cell is always inside it. A delivered cell at
 * or above the new expected number also proves its end, because normal
 * releases follow the forced release. */
static int rsq_in_release(rsq_flow_t *flow, long long cycle) {
  long long slot;
  long long steps;
  if (!flow->releasing) {
    return REF_NO;
  }
  slot  = (cycle - flow->force_cycle) / RSQ_SLOT_CYCLES;
  steps = flow->force_held + 1;
  rsq_count_steps(flow, slot);
  if (slot > 0 && (flow->steps_lo >= steps || flow->delivered_end >= flow->force_base)) {
    flow->releasing = 0;
    return REF_NO;
  }
  if (slot == 0 || flow->steps_hi < steps) {
    return REF_YES;
  }
  return REF_UNKNOWN;
}

/* A cell of a releasing flow on plane 1 takes phase 2 of its slot */
static void rsq_note_plane1(rsq_flow_t *flow, long long cycle, int good) {
  long long slot = (cycle - flow->force_cycle) / RSQ_SLOT_CYCLES;
  if (!flow->releasing || slot == 0) {
    return;
  }
  rsq_count_steps(flow, slot);
  if (flow->p1_slot != slot) {
    flow->p1_slot = slot;
    flow->p1_good = 0;
  }
  flow->p1_good |= good;
}

/* State of the park store of an egress for a move of another flow */
static int rsq_store_taken(int egress, long long cycle) {
  rsq_store_t *store = &rsq_stores[egress];
  int          during;
  if (!store->owner) {
    return REF_NO;
  }
  during = rsq_in_release(store->owner, cycle);
  if (during == REF_NO) {
    store->owner = NULL;
  }
  return during;
}

/* A late cell is dropped, and its packet can no longer be completed. Its
 * number was skipped although it had not been lost, so it gives back to
 * the known-loss count what the skip took off. */
static int rsq_late(rsq_flow_t *flow, long long seq) {
  flow->late++;
  rsq_count_up(&flow->known_count);
  rsq_lose(flow, rsq_find(flow, seq));
  return REF_RSQ_LATE;
}

/* A cell dropped beyond the window counts as late and as a lost cell */
static int rsq_drop(rsq_flow_t *flow, long long seq) {
  flow->late++;
  flow->dropped++;
  rsq_lose_cell(flow, seq);
  return REF_RSQ_DROPPED;
}

static int rsq_unsure_case(rsq_flow_t *flow, long long seq, const char *what) {
  rsq_unsure++;
  snprintf(rsq_msg, sizeof(rsq_msg),
           "flow %d->%d class %d: cell %lld %s, outcome depends on the release time",
           flow->src, flow->egress, flow->cls, seq, what);
  return REF_RSQ_UNSURE;
}

/* A good cell inside the window is placed, and released when expected */
static int rsq_place(rsq_flow_t *flow, long long seq, int parked) {
  if (flow->forced && seq < flow->force_seq) {
    flow->behind++;
  }
  if (seq == flow->expected) {
    rsq_release_chain(flow, seq);
    rsq_restart(flow);
    return parked ? REF_RSQ_PARKED : REF_RSQ_RELEASED;
  }
  rsq_hold(flow, seq, parked);
  return parked ? REF_RSQ_PARKED : REF_RSQ_HELD;
}

/* Held cells below a new expected number */
static int rsq_owed(rsq_flow_t *flow, long long base) {
  long long v;
  int       owed = 0;
  for (v = flow->expected; v < base && owed < flow->held; v++) {
    owed += (*rsq_state(flow, v) & RSQ_HELD) != 0;
  }
  return owed;
}

/* Moves of two flows of one egress in one slot, both with cells held */
static void rsq_meet(rsq_flow_t *flow, long long seq, long long cycle) {
  rsq_store_t *store = &rsq_stores[flow->egress];
  rsq_flow_t  *other = store->move_flow;
  if (other && other != flow && store->move_cycle == cycle) {
    store->meetings++;
    snprintf(rsq_meet_msg, sizeof(rsq_meet_msg),
             "egress %d, outlet cycle %lld: flow %d class %d cell %lld on plane %d, flow %d class %d cell %lld on plane %d",
             flow->egress, cycle, other->src, other->cls, store->move_seq, other->force_plane,
             flow->src, flow->cls, seq, flow->force_plane);
  }
  store->move_flow  = flow;
  store->move_seq   = seq;
  store->move_cycle = cycle;
}

/* Forced window move to a good cell s with s - E >= SEQ_WINDOW. The
 * expected number becomes s - SEQ_WINDOW + 1, and only the numbers below it
 * are skipped. With a held cell below it, a forced release releases those
 * cells in order and takes the park store, s is placed, and the flow goes
 * on with normal releases. With none below it the move takes effect at
 * once and leaves the store alone. The model takes the whole release at
 * once, so the timing is kept only to decide arrivals during it. */
static void rsq_force_start(rsq_flow_t *flow, long long seq, long long base, int owed, int plane,
                            long long cycle) {
  flow->forced++;
  flow->force_seq   = seq;
  flow->force_base  = base;
  flow->force_cycle = cycle;
  flow->force_held  = owed;
  flow->force_plane = plane;
  flow->step_slot   = 0;
  flow->steps_lo    = 0;
  flow->steps_hi    = 0;
  flow->p1_slot     = -1;
  flow->p1_good     = 0;
  flow->releasing   = owed > 0;
  flow->quick_cycle = -1;

  /* The timer restarts at every step of a forced release, so it runs from
   * the last step, at most 5 * (owed + 1) / 2 + 3 cycles after the forcing
   * cell is handled */
  flow->release_end = cycle + (owed > 0 ? RSQ_SLOT_CYCLES * (owed + 2) / 2 + 3 + RSQ_HANDLE_CYCLES : 0);
  rsq_timer_start(flow, cycle, flow->release_end);
  if (flow->releasing) {
    rsq_stores[flow->egress].owner = flow;
  }
  if (flow->held > 0) {
    rsq_meet(flow, seq, cycle);
  }
}

static int rsq_move(rsq_flow_t *flow, long long seq, int owed, int plane, long long cycle) {
  long long base = seq - rsq_window() + 1;
  long long v;
  long long skipped = 0;

  /* The lost count keeps the skipped numbers and the known-loss count
   * drops them */
  for (v = flow->expected; v < base; v++) {
    if (!(*rsq_state(flow, v) & RSQ_HELD)) {
      rsq_lose(flow, rsq_find(flow, v));
      skipped++;
    }
  }
  rsq_skip_known(flow, skipped);
  rsq_force_start(flow, seq, base, owed, plane, cycle);

  for (v = flow->expected; v < base && owed > 0; v++) {
    if (*rsq_state(flow, v) & RSQ_HELD) {
      rsq_release(flow, v);
      owed--;
    }
  }
  flow->expected = base;
  if (*rsq_state(flow, base) & RSQ_HELD) {
    rsq_release_chain(flow, base);
  }
  if (!flow->releasing && plane == 0) {
    flow->quick_cycle = cycle;
    flow->quick_base  = base;
  }
  rsq_place(flow, seq, flow->releasing);
  return REF_RSQ_FORCED;
}

/* Plane 1 cell in the slot of an immediate move on plane 0. The cells held
 * from the new expected number on leave one step at a time, and the flow
 * is not stepped in the cycles of its two cells, so this cell is compared
 * with the expected number that the move set. It moves the window again
 * when it lies a window beyond it, and then has held cells below its own
 * new expected number and needs the park store. The model released those
 * cells at the first move already, in the same order. */
static int rsq_quick_again(rsq_flow_t *flow, long long seq, int plane, long long cycle) {
  long long base = seq - rsq_window() + 1;
  int       taken;

  if (plane != 1 || flow->quick_cycle != cycle || base <= flow->quick_base ||
      base > flow->expected) {
    return REF_RSQ_UNTRACKED;
  }

  /* A second forcing cell that fits the window left by the first move is
   * kept (design review DR-30) */
  if (seq - flow->expected < rsq_window()) {
    flow->second_kept++;
    return rsq_place(flow, seq, 0);
  }
  taken = rsq_store_taken(flow->egress, cycle);
  if (taken == REF_YES) {
    return rsq_drop(flow, seq);
  }
  if (taken == REF_UNKNOWN) {
    return rsq_unsure_case(flow, seq, "moves its window while the park store may be taken");
  }
  rsq_force_start(flow, seq, base, (int)(base - flow->quick_base), plane, cycle);
  rsq_place(flow, seq, 1);
  return REF_RSQ_FORCED;
}

/* A good cell that is not eliminated */
static int rsq_good(rsq_flow_t *flow, long long seq, int plane, long long cycle) {
  long long window = rsq_window();
  int       during = rsq_in_release(flow, cycle);
  int       owed;
  int       taken;
  int       outcome;

  if (seq < flow->expected) {
    return rsq_late(flow, seq);
  }
  if (rsq_gap_doubt(flow, seq, cycle)) {
    return rsq_unsure_case(flow, seq, "arrives while its timed gap may be declared");
  }

  /* Arrivals during a forced release of this flow. A second forcing cell
   * is dropped, unless it comes on plane 1 in the slot of the first and
   * fits the window that the forced release leaves (design review DR-30). */
  if (during != REF_NO) {
    if (seq <= flow->force_seq) {
      flow->parked += during == REF_YES;
      return rsq_place(flow, seq, 1);
    }
    if (plane == 1 && flow->force_plane == 0 && cycle == flow->force_cycle &&
        seq - flow->expected < window) {
      flow->second_kept++;
      return rsq_place(flow, seq, 1);
    }
    if (during == REF_YES) {
      return rsq_drop(flow, seq);
    }
    return rsq_unsure_case(flow, seq, "beyond the forcing cell");
  }

  outcome = rsq_quick_again(flow, seq, plane, cycle);
  if (outcome != REF_RSQ_UNTRACKED) {
    return outcome;
  }
  if (seq - flow->expected < window) {
    return rsq_place(flow, seq, 0);
  }

  /* Only a move with a held cell below the new expected number needs the
   * park store */
  owed  = rsq_owed(flow, seq - window + 1);
  taken = owed > 0 ? rsq_store_taken(flow->egress, cycle) : REF_NO;
  if (taken == REF_YES) {
    return rsq_drop(flow, seq);
  }
  if (taken == REF_UNKNOWN) {
    return rsq_unsure_case(flow, seq, "moves its window while the park store may be taken");
  }
  return rsq_move(flow, seq, owed, plane, cycle);
}

void ref_rsq_track(int ingress, int egress, int cls) {
  rsq_flow_t *flow;
  if (!valid_port(ingress) || !valid_port(egress) || cls < 0 || cls >= REF_CLASSES ||
      rsq_flows[ingress][egress][cls]) {
    return;
  }
  flow = (rsq_flow_t *)calloc(1, sizeof(rsq_flow_t));
  flow->state         = (unsigned char *)calloc(RSQ_SEQ_SPAN, 1);
  flow->src           = ingress;
  flow->egress        = egress;
  flow->cls           = cls;
  flow->last_released = -1;
  flow->delivered_end = -1;
  flow->quick_cycle   = -1;
  flow->open          = RSQ_NONE;
  flow->discarding    = RSQ_NONE;
  flow->doubt_lo      = -1;
  flow->doubt_hi      = -1;
  rsq_flows[ingress][egress][cls] = flow;
  rsq_tracked[rsq_n_tracked++]    = flow;
}

/* Packets of a tracked flow take sequence numbers in admission order */
static void rsq_admit(int i, int e, int c, ref_pkt_t *pkt) {
  rsq_flow_t *flow = rsq_flows[i][e][c];
  if (!flow) {
    return;
  }
  if (pkt->kind != REF_PKT_MUST) {
    rsq_unsure++;
    snprintf(rsq_msg, sizeof(rsq_msg),
             "flow %d->%d class %d: admission of a tracked packet is uncertain", i, e, c);
  }
  if (flow->n_pkts == flow->max_pkts) {
    flow->max_pkts = flow->max_pkts ? 2 * flow->max_pkts : 64;
    flow->pkts = (rsq_pkt_t *)realloc(flow->pkts, flow->max_pkts * sizeof(rsq_pkt_t));
  }
  flow->pkts[flow->n_pkts].first = flow->next_seq;
  flow->pkts[flow->n_pkts].cells = pkt->cells;
  flow->pkts[flow->n_pkts].tag   = pkt->tag;
  flow->pkts[flow->n_pkts].fate  = RSQ_FATE_OPEN;
  flow->n_pkts++;
  flow->next_seq += pkt->cells;
}

/* A packet of a tracked flow on the wire must be one that the model has
 * completed. Its last cell proves every earlier release. */
static int rsq_delivered(int i, int e, int c, ref_pkt_t *pkt) {
  rsq_flow_t *flow = rsq_flows[i][e][c];
  int         k;
  if (!flow) {
    return 1;
  }
  for (k = flow->scan; k < flow->n_pkts; k++) {
    if (flow->pkts[k].tag == pkt->tag) {
      long long end = flow->pkts[k].first + flow->pkts[k].cells - 1;
      flow->scan    = k;
      if (end > flow->delivered_end) {
        flow->delivered_end = end;
      }

      /* A packet completed by a timed gap that may already have come */
      if (flow->pkts[k].fate == RSQ_FATE_OPEN && flow->timer_on && rsq_now >= flow->gap_lo &&
          flow->held > 0) {
        rsq_gap(flow);
      }
      return flow->pkts[k].fate == RSQ_FATE_SENT;
    }
  }
  return 0;
}

/* Cells leave the egress whole packets at a time and in flow order, so the
 * next cell out is the next cell of the completed packets */
static void rsq_cell_out(int i, int e, int c) {
  rsq_flow_t *flow = rsq_flows[i][e][c];
  rsq_pkt_t  *pkt;
  long long   seq;
  if (!flow) {
    return;
  }
  while (flow->out_pkt < flow->n_pkts && flow->pkts[flow->out_pkt].fate == RSQ_FATE_LOST) {
    flow->out_pkt++;
    flow->out_cells = 0;
  }
  if (flow->out_pkt >= flow->n_pkts || flow->pkts[flow->out_pkt].fate != RSQ_FATE_SENT) {
    return;
  }
  pkt = &flow->pkts[flow->out_pkt];
  seq = pkt->first + flow->out_cells;
  if (++flow->out_cells == pkt->cells) {
    flow->out_pkt++;
    flow->out_cells = 0;
  }
  if (seq > flow->delivered_end) {
    flow->delivered_end = seq;
  }
}

/* One outlet cell of a tracked flow: failed cells, the copy that a passed
 * twin eliminates, then the rules for good cells */
static int rsq_arrive(rsq_flow_t *flow, long long value, int good, int paired, int plane,
                      long long cycle) {
  unsigned char *state = rsq_state(flow, value);

  if (!good) {
    flow->failed++;
    if (paired && !(*state & (RSQ_COPY_GOOD | RSQ_COPY_BAD))) {
      *state |= RSQ_COPY_BAD;
      return REF_RSQ_FAILED;
    }
    if (!(paired && (*state & RSQ_COPY_GOOD))) {
      rsq_lose_cell(flow, value);
    }
    *state &= (unsigned char)~(RSQ_COPY_GOOD | RSQ_COPY_BAD);
    return REF_RSQ_FAILED;
  }
  if (paired) {
    if (*state & RSQ_COPY_GOOD) {
      *state &= (unsigned char)~RSQ_COPY_GOOD;
      flow->elim++;
      return REF_RSQ_ELIM;
    }
    *state = (unsigned char)((*state & ~RSQ_COPY_BAD) |
                             ((*state & RSQ_COPY_BAD) ? 0 : RSQ_COPY_GOOD));
  }
  return rsq_good(flow, value, plane, cycle);
}

int ref_rsq_arrive(int egress, int src, int cls, int seq, int good, int paired, int plane,
                   long long cycle) {
  rsq_flow_t *flow;
  int         outcome;

  if (!valid_port(egress) || !valid_port(src) || cls < 0 || cls >= REF_CLASSES ||
      !rsq_flows[src][egress][cls]) {
    return REF_RSQ_UNTRACKED;
  }
  flow = rsq_flows[src][egress][cls];
  ref_rsq_tick(cycle);
  outcome = rsq_arrive(flow, rsq_unwrap(flow, seq), good, paired, plane, cycle);
  if (plane == 1) {
    rsq_note_plane1(flow, cycle, outcome != REF_RSQ_FAILED && outcome != REF_RSQ_ELIM);
  }
  return outcome;
}

static long long rsq_sum(int egress, int what) {
  long long n = 0;
  int       i;
  int       c;
  if (!valid_port(egress)) {
    return 0;
  }
  for (i = 0; i < n_ports; i++) {
    for (c = 0; c < REF_CLASSES; c++) {
      rsq_flow_t *flow = rsq_flows[i][egress][c];
      if (!flow) {
        continue;
      }
      switch (what) {
        case 0:  n += flow->late; break;
        case 1:  n += flow->failed; break;
        case 2:  n += flow->elim; break;
        case 3:  n += flow->forced; break;
        case 4:  n += flow->dropped; break;
        case 5:  n += flow->parked; break;
        case 6:  n += flow->force_held; break;
        case 8:  n += flow->behind; break;
        case 9:  n += flow->timed_gaps; break;
        case 10: n += flow->second_kept; break;
        case 11: n += flow->lost_count; break;
        case 12: n += flow->discarded; break;
        case 13: n += flow->known_count; break;
        case 14: n += flow->alone; break;
        case 15: n += flow->gaps; break;
        default: n += flow->held; break;
      }
    }
  }
  return n;
}

long long ref_rsq_late(int egress)    { return rsq_sum(egress, 0); }
long long ref_rsq_failed(int egress)  { return rsq_sum(egress, 1); }
long long ref_rsq_elim(int egress)    { return rsq_sum(egress, 2); }
long long ref_rsq_forced(int egress)  { return rsq_sum(egress, 3); }
long long ref_rsq_dropped(int egress) { return rsq_sum(egress, 4); }
long long ref_rsq_parked(int egress)  { return rsq_sum(egress, 5); }
long long ref_rsq_force_held(int egress) { return rsq_sum(egress, 6); }
long long ref_rsq_held(int egress)    { return rsq_sum(egress, 7); }
long long ref_rsq_behind(int egress)  { return rsq_sum(egress, 8); }
long long ref_rsq_gaps(int egress)    { return rsq_sum(egress, 9); }
long long ref_rsq_second_kept(int egress) { return rsq_sum(egress, 10); }
long long ref_rsq_lost_open(int egress) { return rsq_sum(egress, 11); }
long long ref_rsq_discarded(int egress) { return rsq_sum(egress, 12); }
long long ref_rsq_known(int egress)   { return rsq_sum(egress, 13); }
long long ref_rsq_alone(int egress)   { return rsq_sum(egress, 14); }
long long ref_rsq_gap_releases(int egress) { return rsq_sum(egress, 15); }

/* Whether a GAP_AGE write applies to a running timer is not stated, so its
 * gap may come at either age */
void ref_rsq_set_gap_age(int slots) {
  int k;
  if (slots <= 0 || slots == rsq_gap_age) {
    return;
  }
  for (k = 0; k < rsq_n_tracked; k++) {
    rsq_flow_t *flow = rsq_tracked[k];
    long long   lo   = flow->start_lo + RSQ_SLOT_CYCLES * (long long)slots;
    long long   hi   = flow->start_hi + RSQ_SLOT_CYCLES * (long long)slots + 8 * n_ports +
                   RSQ_HANDLE_CYCLES;
    if (!flow->timer_on) {
      continue;
    }
    if (lo < flow->gap_lo) {
      flow->gap_lo = lo;
    }
    if (hi > flow->gap_hi) {
      flow->gap_hi = hi;
    }
  }
  rsq_gap_age = slots;
}

void ref_rsq_unknown(long long cycle) {
  int k;
  ref_rsq_tick(cycle);
  for (k = 0; k < rsq_n_tracked; k++) {
    rsq_arm_unknown(rsq_tracked[k], cycle);
  }
}

void ref_rsq_tick(long long cycle) {
  int k;
  if (cycle > rsq_now) {
    rsq_now = cycle;
  }
  for (k = 0; k < rsq_n_tracked; k++) {
    rsq_timer_due(rsq_tracked[k], cycle);
  }
}

long long ref_rsq_expected(int ingress, int egress, int cls) {
  if (!valid_port(ingress) || !valid_port(egress) || cls < 0 || cls >= REF_CLASSES ||
      !rsq_flows[ingress][egress][cls]) {
    return -1;
  }
  return rsq_flows[ingress][egress][cls]->expected;
}

long long ref_rsq_meetings(int egress) {
  return valid_port(egress) ? rsq_stores[egress].meetings : 0;
}

int ref_rsq_unsure(void) {
  return rsq_unsure;
}

const char *ref_rsq_msg(void) {
  return rsq_msg;
}

const char *ref_rsq_meet_msg(void) {
  return rsq_meet_msg;
}

void ref_allow_flow_loss(int ingress, int egress, int cls, int packets) {
  if (valid_port(ingress) && valid_port(egress) && cls >= 0 && cls < 4) {
    loss_budget[ingress][egress][cls] += packets;
  }
}

void ref_allow_loss(int ingress, int egress, int cls) {
  int i;
  int e;
  int c;
  for (i = 0; i < n_ports; i++) {
    for (e = 0; e < n_ports; e++) {
      for (c = 0; c < REF_CLASSES; c++) {
        ref_pkt_t *pkt;
        if ((ingress >= 0 && i != ingress) || (egress >= 0 && e != egress) ||
            (cls >= 0 && c != cls)) {
          continue;
        }
        for (pkt = flows[i][e][c].head; pkt; pkt = pkt->next) {
          if (pkt->kind == REF_PKT_MUST && !pkt->lossy) {
            lossy_lo[i][e][c] += pkt->cells;
          }
          pkt->lossy = 1;
        }
      }
    }
  }
}

void ref_allow_class_loss(int cls_mask, int packets) {
  class_loss_mask |= cls_mask & 0xf;
  class_loss_budget += packets;
}

/* Cells of one ingress not yet out of its egress, -1 for any */
long long ref_pending_cells(int ingress, int egress, int cls) {
  int       i;
  int       e;
  int       c;
  long long n = 0;
  for (i = 0; i < n_ports; i++) {
    for (e = 0; e < n_ports; e++) {
      for (c = 0; c < REF_CLASSES; c++) {
        if ((ingress >= 0 && i != ingress) || (egress >= 0 && e != egress) ||
            (cls >= 0 && c != cls)) {
          continue;
        }
        n += adm_hi[i][e][c] - cells_out[i][e][c];
      }
    }
  }
  return n;
}

/* An egress flush may discard every cell for the egress that has not left
 * it. A protected cell can count once per copy at the send slot and at the
 * egress, and a cell of the packet on the wire is counted by none. */
void ref_flush_egress(int egress) {
  int i;
  if (!valid_port(egress)) {
    return;
  }
  ref_allow_loss(-1, egress, -1);
  for (i = 0; i < n_ports; i++) {
    int       c;
    long long prot  = ref_pending_cells(i, egress, 0);
    for (c = 0; c < REF_CLASSES; c++) {
      ref_flow_t *flow = &flows[i][egress][c];
      flush_mark[i][egress][c] = flow->tail ? flow->tail->tag : -1;
    }
    long long cells = ref_pending_cells(i, egress, -1);
    flush_hi[i][0] += cells;
    flush_hi[i][1] += cells + prot;
    flush_hi[egress][2] += cells + prot;
    flush_hi[egress][3] += cells;
  }
}

/* Once a flush of the egress has completed and its cut packet has left,
 * none of the packets pending at its start can arrive */
void ref_flush_settle(int egress) {
  int i;
  int c;
  if (!valid_port(egress)) {
    return;
  }
  for (i = 0; i < n_ports; i++) {
    for (c = 0; c < REF_CLASSES; c++) {
      ref_flow_t *flow = &flows[i][egress][c];
      while (flow->head && flow->head->tag <= flush_mark[i][egress][c]) {
        ref_pkt_t *pkt = flow->head;
        flow->head = pkt->next;
        if (!flow->head) {
          flow->tail = NULL;
        }
        flow->count--;
        settle_missing(i, egress, pkt);
        free(pkt);
      }
      flush_mark[i][egress][c] = -1;
    }
  }
}

void ref_flush_ingress(int ingress) {
  if (!valid_port(ingress)) {
    return;
  }
  ref_allow_loss(ingress, -1, -1);
  flush_hi[ingress][0] += ref_pending_cells(ingress, -1, -1);
}

long long ref_lossy_missing_cells(int ingress) {
  return valid_port(ingress) ? lossy_missing_cells[ingress] : 0;
}

void ref_set_sched_en(int enable) {
  if (!enable && !sched_stopped) {
    memcpy(stop_adm_lo, adm_lo, sizeof(adm_lo));
    memcpy(stop_adm_hi, adm_hi, sizeof(adm_hi));
  }
  sched_stopped = !enable;
}

/* Protected cells that left an egress (-1 for all), or that came from one
 * ingress */
long long ref_prot_cells_out(int egress) {
  long long n = 0;
  int       e;
  for (e = 0; e < n_ports; e++) {
    if (egress < 0 || e == egress) {
      n += prot_cells_out[e];
    }
  }
  return n;
}

long long ref_prot_cells_from(int ingress) {
  long long n = 0;
  int       e;
  if (!valid_port(ingress)) {
    return 0;
  }
  for (e = 0; e < n_ports; e++) {
    n += cells_out[ingress][e][0];
  }
  return n;
}

/* ==========================================================================
 * Queries
 * ========================================================================== */

int ref_pending_must(void) {
  int i;
  int e;
  int c;
  int n = 0;
  for (i = 0; i < n_ports; i++) {
    for (e = 0; e < n_ports; e++) {
      for (c = 0; c < REF_CLASSES; c++) {
        ref_pkt_t *pkt;
        for (pkt = flows[i][e][c].head; pkt; pkt = pkt->next) {
          n += (pkt->kind == REF_PKT_MUST && !pkt->lossy);
        }
      }
    }
  }
  return n;
}

/* Packets admitted for certain to one egress and not yet delivered, lossy
 * ones left out */
int ref_egress_pending_must(int egress) {
  int i;
  int c;
  int n = 0;
  if (!valid_port(egress)) {
    return 0;
  }
  for (i = 0; i < n_ports; i++) {
    for (c = 0; c < REF_CLASSES; c++) {
      ref_pkt_t *pkt;
      for (pkt = flows[i][egress][c].head; pkt; pkt = pkt->next) {
        n += (pkt->kind == REF_PKT_MUST && !pkt->lossy);
      }
    }
  }
  return n;
}

/* Pending packets that must still arrive, after the loss budgets of their
 * flows and classes have excused as many as they can */
int ref_pending_unexcused(void) {
  int i;
  int e;
  int c;
  int n     = 0;
  int class_left = class_loss_budget;
  for (i = 0; i < n_ports; i++) {
    for (e = 0; e < n_ports; e++) {
      for (c = 0; c < REF_CLASSES; c++) {
        ref_pkt_t *pkt;
        int        must = 0;
        for (pkt = flows[i][e][c].head; pkt; pkt = pkt->next) {
          must += (pkt->kind == REF_PKT_MUST && !pkt->lossy);
        }
        must -= loss_budget[i][e][c];
        if (must > 0 && (class_loss_mask & (1 << c))) {
          int take = must < class_left ? must : class_left;
          must -= take;
          class_left -= take;
        }
        n += must > 0 ? must : 0;
      }
    }
  }
  return n;
}

int ref_pending_all(void) {
  int i;
  int e;
  int c;
  int n = 0;
  for (i = 0; i < n_ports; i++) {
    for (e = 0; e < n_ports; e++) {
      for (c = 0; c < REF_CLASSES; c++) {
        n += flows[i][e][c].count;
      }
    }
  }
  return n;
}

int ref_flow_pending(int ingress, int egress, int cls) {
  if (!valid_port(ingress) || !valid_port(egress) || cls < 0 || cls > 3) {
    return 0;
  }
  return flows[ingress][egress][cls].count;
}

int ref_uncertain_count(void) {
  return n_uncertain;
}

int ref_lost_count(void) {
  return n_lost;
}

int ref_delivered_count(void) {
  return n_delivered;
}

int ref_admitted_count(void) {
  return n_admitted;
}

int ref_offered_count(void) {
  return n_offered;
}

/* ==========================================================================
 * Counters
 * ========================================================================== */

void ref_finalize(void) {
  int i;
  int e;
  int c;
  for (i = 0; i < n_ports; i++) {
    for (e = 0; e < n_ports; e++) {
      for (c = 0; c < REF_CLASSES; c++) {
        ref_flow_t *flow = &flows[i][e][c];
        while (flow->head) {
          ref_pkt_t *pkt = flow->head;
          flow->head = pkt->next;
          settle_missing(i, e, pkt);
          free(pkt);
        }
        flow->tail  = NULL;
        flow->count = 0;
      }
    }
  }
}

static ref_range_t counter_range(int port, int index) {
  ref_range_t r;
  long long   big = 0x7fffffffffffffffLL;
  int         c;

  r.lo     = 0;
  r.hi     = 0;
  r.forced = 0;
  if (!valid_port(port) || index < 0 || index >= REF_COUNTERS) {
    return r;
  }
  if (forced[port][index].forced) {
    return forced[port][index];
  }
  if (index < 4) {
    r.lo = admit_lo[port][index];
    r.hi = admit_hi[port][index];
  } else if (index < 13) {
    r.lo = drop_lo[port][index - 4];
    r.hi = drop_hi[port][index - 4];
  } else if (index == 15) {
    r.hi = big;
  } else if (index >= 16 && index < 20) {
    c    = index - 16;
    r.lo = tx_pkts[port][c];
    r.hi = tx_pkts[port][c] + tx_cut[port][c];
  } else if (index == 20) {
    r.lo = tx_cells[port];
    r.hi = tx_cells[port] + tx_cut_cells[port];
  } else if (index == 24) {
    r.hi = prot_cells_out[port];
  } else if (index == 31) {
    r.lo = rx_pkts[port];
    r.hi = rx_pkts[port];
  } else if (index == 32 || index == 33) {
    /* Lag drops and cancelled second copies, at most one per protected
     * cell that this ingress may have admitted */
    r.hi = prot_cells_in[port];
  } else if (index >= 34 && index <= 37) {
    r.hi = flush_hi[port][index - 34];
  }
  return r;
}

long long ref_counter_lo(int port, int index) {
  return counter_range(port, index).lo;
}

long long ref_counter_hi(int port, int index) {
  return counter_range(port, index).hi;
}

void ref_counter_allow(int port, int index, long long lo, long long hi) {
  int p;
  if (index < 0 || index >= REF_COUNTERS) {
    return;
  }
  for (p = 0; p < REF_MAX_PORTS; p++) {
    if (port < 0 || p == port) {
      forced[p][index].lo     = lo;
      forced[p][index].hi     = hi;
      forced[p][index].forced = 1;
    }
  }
}

/* ==========================================================================
 * CRC-32 and SECDED
 * ========================================================================== */

unsigned int ref_crc32_byte(unsigned int crc, int byte) {
  int k;
  crc ^= (unsigned int)(byte & 0xff);
  for (k = 0; k < 8; k++) {
    crc = (crc & 1u) ? (crc >> 1) ^ 0xEDB88320u : (crc >> 1);
  }
  return crc;
}

/* Data bit d sits at the (d+1)-th Hamming position that is not a power of
 * two, counting from 3. */
int ref_secded_check(unsigned long long data, int width) {
  int checks = (width <= 16) ? 5 : 7;
  int check  = 0;
  int parity = 0;
  int pos    = 3;
  int d;
  int j;

  for (d = 0; d < width; d++) {
    while ((pos & (pos - 1)) == 0) {
      pos++;
    }
    if ((data >> d) & 1ULL) {
      check ^= pos;
      parity ^= 1;
    }
    pos++;
  }
  check &= (1 << checks) - 1;
  for (j = 0; j < checks; j++) {
    parity ^= (check >> j) & 1;
  }
  return (parity << checks) | check;
}

/* ==========================================================================
 * Reservation scheduler
 * ========================================================================== */

typedef struct {
  int       n;
  int       tau;
  int       depth;
  int       planes;
  int       sched_en;
  int       started;
  int       class_wt[REF_CLASSES];
  int       count[REF_MAX_PORTS][REF_MAX_PORTS];
  int       cap[REF_MAX_PORTS];
  int       table_id[REF_MAX_PORTS];
  int       picks[REF_MAX_PORTS];
  long long pending[REF_MAX_PORTS];
  long long head_last[REF_MAX_PORTS];
  int       credit[REF_MAX_PORTS][REF_MAX_PORTS][2];
  int       take_new[REF_MAX_PORTS][REF_MAX_PORTS][2];
  int       take_due[REF_MAX_PORTS][REF_MAX_PORTS][2];
  int       quota_applied[REF_MAX_PORTS][REF_MAX_PORTS][2];
  int       quota_target[REF_MAX_PORTS][REF_MAX_PORTS][2];
  int       allowance[REF_MAX_PORTS][REF_MAX_PORTS];
  int       weight[REF_MAX_PORTS][REF_MAX_PORTS];
  int       lock[REF_MAX_PORTS][REF_MAX_PORTS];
  int       turn[REF_MAX_PORTS][REF_MAX_PORTS];
  int       cls_ptr[REF_MAX_PORTS];
  int       cls_cnt[REF_MAX_PORTS][REF_CLASSES];
  int       voq_ptr[REF_MAX_PORTS][REF_CLASSES];
  int       replica[REF_MAX_PORTS][REF_MAX_PORTS];
  int       replica_ptr[REF_MAX_PORTS];
  int       pair_sends[REF_MAX_PORTS];
  int       flushing[REF_MAX_PORTS];
  int       pair_limit;
} ref_rsv_t;

static ref_rsv_t rsv;

#define RSV_PROT  1
#define RSV_OTHER 0

static int rsv_voq_bit(long long mask, int e, int c) {
  return (int)((mask >> ((c << 4) | e)) & 1LL);
}

void ref_rsv_init(int ports, int tau, int depth, int class_wt, int planes) {
  int i;
  int e;
  int c;
  int g;

  memset(&rsv, 0, sizeof(rsv));
  rsv.n        = (ports > 0 && ports <= REF_MAX_PORTS) ? ports : REF_MAX_PORTS;
  rsv.tau      = tau;
  rsv.depth    = depth;
  rsv.planes   = planes;
  rsv.sched_en = 1;
  rsv.pair_limit = REF_RSV_PAIR_LIMIT;
  for (c = 0; c < REF_CLASSES; c++) {
    rsv.class_wt[c] = (class_wt >> (4 * c)) & 0xf;
  }
  for (i = 0; i < rsv.n; i++) {
    rsv.cap[i]      = planes;
    rsv.table_id[i] = i;
    for (c = 0; c < REF_CLASSES; c++) {
      rsv.cls_cnt[i][c] = rsv.class_wt[c];
    }
    for (e = 0; e < rsv.n; e++) {
      int quota[2];
      quota[RSV_PROT]  = (rsv.n == 16) ? 28 : (rsv.n == 8) ? 48 : 128;
      quota[RSV_OTHER] = (rsv.n == 16) ? 36 : (rsv.n == 8) ? 80 : 128;
      for (g = 0; g < 2; g++) {
        rsv.credit[i][e][g]        = quota[g];
        rsv.quota_applied[i][e][g] = quota[g];
        rsv.quota_target[i][e][g]  = quota[g];
      }
      rsv.weight[e][i]    = 1;
      rsv.allowance[i][e] = 8;
      rsv.turn[i][e]      = 1;
    }
  }
}

void ref_rsv_set_sched_en(int enable) {
  rsv.sched_en = enable;
}

void ref_rsv_set_planes(int planes) {
  rsv.planes = planes;
}

void ref_rsv_set_weight(int egress, int ingress, int weight) {
  rsv.weight[egress][ingress] = weight;
}

/* A decrease is applied at once, an increase waits in quota_target */
void ref_rsv_set_quota(int ingress, int egress, int prot, int other) {
  int value[2];
  int g;
  value[RSV_PROT]  = prot;
  value[RSV_OTHER] = other;
  for (g = 0; g < 2; g++) {
    rsv.quota_target[ingress][egress][g] = value[g];
    if (value[g] <= rsv.quota_applied[ingress][egress][g]) {
      rsv.credit[ingress][egress][g] +=
          value[g] - rsv.quota_applied[ingress][egress][g];
      rsv.quota_applied[ingress][egress][g] = value[g];
    }
  }
}

void ref_rsv_voq(int ingress, long long pending, long long head_last) {
  rsv.pending[ingress]   = pending;
  rsv.head_last[ingress] = head_last;
}

int ref_rsv_cri(int ingress, int slot) {
  return (ingress + rsv.tau * (slot % rsv.n)) % rsv.n;
}

int ref_rsv_target(int ingress, int slot) {
  return slot + ref_rsv_cri(ingress, slot) + 3;
}

/* With no packet in progress, only the first class with a cell in the order
 * turn, turn+1, ... over classes 1 to 3 may start one */
static int rsv_turn_first(int i, int e, int c) {
  int k;
  for (k = 0; k < 3; k++) {
    int t = (rsv.turn[i][e] - 1 + k) % 3 + 1;
    if (rsv_voq_bit(rsv.pending[i], e, t)) {
      return t == c;
    }
  }
  return 0;
}

static int rsv_lock_free(int i, int e, int c) {
  if (c == 0) {
    return 1;
  }
  return rsv.lock[i][e] != 0 ? rsv.lock[i][e] == c : rsv_turn_first(i, e, c);
}

/* A pair grant needs two protected credits, and a flushing egress has no
 * candidate */
static int rsv_has_credit(int i, int e, int c) {
  int need = (c == 0 && rsv.planes == 2) ? 2 : 1;
  return !rsv.flushing[e] &&
         rsv.credit[i][e][c == 0 ? RSV_PROT : RSV_OTHER] >= need;
}

static int rsv_candidate(int i, int e, int c) {
  if (c == 0 && rsv.planes == 2 && rsv.pair_sends[i] > rsv.pair_limit) {
    return 0;
  }
  return rsv_voq_bit(rsv.pending[i], e, c) && rsv_has_credit(i, e, c) &&
         rsv_lock_free(i, e, c) && rsv.allowance[i][e] > 0;
}

static int rsv_demand(int i, int e) {
  int c;
  for (c = 0; c < REF_CLASSES; c++) {
    if (rsv_voq_bit(rsv.pending[i], e, c) && rsv_has_credit(i, e, c) &&
        rsv_lock_free(i, e, c)) {
      return 1;
    }
  }
  return 0;
}

void ref_rsv_slot(int slot) {
  int count[REF_MAX_PORTS][REF_MAX_PORTS];
  int cap[REF_MAX_PORTS];
  int id[REF_MAX_PORTS];
  int i;
  int e;
  int n = rsv.n;

  /* Ring step */
  if (rsv.started) {
    memcpy(count, rsv.count, sizeof(count));
    memcpy(cap, rsv.cap, sizeof(cap));
    memcpy(id, rsv.table_id, sizeof(id));
    for (i = 0; i < n; i++) {
      int from = (i + 1 + rsv.tau) % n;
      memcpy(rsv.count[i], count[from], sizeof(rsv.count[i]));
      rsv.cap[i]      = cap[from];
      rsv.table_id[i] = id[from];
    }
  }
  rsv.started = 1;

  /* First reserver clears */
  for (i = 0; i < n; i++) {
    rsv.picks[i] = 0;
    if (ref_rsv_cri(i, slot) == n - 1) {
      memset(rsv.count[i], 0, sizeof(rsv.count[i]));
      rsv.cap[i] = rsv.planes;
    }
  }

  /* Allowance reload */
  for (e = 0; e < n; e++) {
    int active = 0;
    for (i = 0; i < n; i++) {
      if (rsv_demand(i, e) && rsv.allowance[i][e] > 0) {
        active = 1;
      }
    }
    if (!active) {
      for (i = 0; i < n; i++) {
        rsv.allowance[i][e] = 8 * rsv.weight[e][i];
      }
    }
  }
}

int ref_rsv_pick(int ingress, int entry_blocked, int pick_a) {
  int i = ingress;
  int n = rsv.n;
  int cand[REF_CLASSES];
  int chosen = -1;
  int c;
  int k;

  if (rsv.picks[i] >= rsv.planes || entry_blocked) {
    return -1;
  }

  /* Replica pick, which does not need SCHED_EN */
  if (pick_a) {
    for (k = 0; k < n; k++) {
      int e = (rsv.replica_ptr[i] + k) % n;
      if (rsv.replica[i][e] > 0 && rsv.count[i][e] < rsv.cap[i]) {
        rsv.count[i][e]++;
        rsv.replica[i][e]--;
        rsv.replica_ptr[i] = (e + 1) % n;
        rsv.picks[i]++;
        return REF_RSV_REPLICA | e;
      }
    }
  }
  if (!rsv.sched_en) {
    return -1;
  }

  /* Search window of each class */
  for (c = 0; c < REF_CLASSES; c++) {
    int seen = 0;
    cand[c]  = -1;
    for (k = 0; k < n && seen < rsv.depth && cand[c] < 0; k++) {
      int e = (rsv.voq_ptr[i][c] + k) % n;
      /* The window counts candidates: pending, with credit, lock and
         allowance. Only the table match is limited by the depth. */
      if (!rsv_candidate(i, e, c)) {
        continue;
      }
      seen++;
      if (rsv.count[i][e] < rsv.cap[i]) {
        cand[c] = e;
      }
    }
  }

  /* Weighted round robin over classes */
  for (k = 0; k < REF_CLASSES && chosen < 0; k++) {
    c = (rsv.cls_ptr[i] + k) % REF_CLASSES;
    if (cand[c] >= 0 && rsv.cls_cnt[i][c] > 0) {
      chosen = c;
    }
  }
  if (chosen < 0) {
    for (k = 0; k < REF_CLASSES && chosen < 0; k++) {
      c = (rsv.cls_ptr[i] + k) % REF_CLASSES;
      if (cand[c] >= 0) {
        chosen = c;
      }
    }
    if (chosen < 0) {
      return -1;
    }
    for (c = 0; c < REF_CLASSES; c++) {
      rsv.cls_cnt[i][c] = rsv.class_wt[c];
    }
  }
  rsv.cls_cnt[i][chosen]--;
  rsv.cls_ptr[i] = (rsv.cls_cnt[i][chosen] == 0) ? (chosen + 1) % REF_CLASSES
                                                 : chosen;

  /* Grant */
  {
    int e    = cand[chosen];
    int pair = chosen == 0 && rsv.planes == 2;
    rsv.count[i][e]++;
    rsv.take_new[i][e][chosen == 0 ? RSV_PROT : RSV_OTHER] += pair ? 2 : 1;
    rsv.allowance[i][e]--;
    if (chosen != 0) {
      rsv.lock[i][e] = rsv_voq_bit(rsv.head_last[i], e, chosen) ? 0 : chosen;
      rsv.turn[i][e] = chosen % 3 + 1;
    }
    if (pair) {
      rsv.replica[i][e]++;
      rsv.pair_sends[i] += 2;
    }
    rsv.voq_ptr[i][chosen] = (e + 1) % n;
    rsv.picks[i]++;
    return (pair ? REF_RSV_PAIR : 0) | (chosen << 4) | e;
  }
}

/* Returns for a flushing egress are ignored */
void ref_rsv_credit(int ingress, int egress, int prot, int count) {
  if (rsv.flushing[egress]) {
    return;
  }
  rsv.credit[ingress][egress][prot ? RSV_PROT : RSV_OTHER] += count;
}

void ref_rsv_set_pair_limit(int limit) {
  rsv.pair_limit = limit;
}

void ref_rsv_pop(int ingress, int pair_cells) {
  rsv.pair_sends[ingress] -= pair_cells;
}

void ref_rsv_flush(int egress, int active) {
  rsv.flushing[egress] = active;
}

/* Every counter of the egress takes its quota as last written, which also
 * applies a held increase, and every lock of the egress is cleared */
void ref_rsv_flush_restore(int egress) {
  int i;
  int g;
  for (i = 0; i < rsv.n; i++) {
    for (g = 0; g < 2; g++) {
      rsv.quota_applied[i][egress][g] = rsv.quota_target[i][egress][g];
      rsv.credit[i][egress][g]        = rsv.quota_target[i][egress][g];
      rsv.take_due[i][egress][g]      = 0;
    }
    rsv.lock[i][egress] = 0;
  }
}

int ref_rsv_replica(int ingress, int egress) {
  return rsv.replica[ingress][egress];
}

int ref_rsv_pair_sends(int ingress) {
  return rsv.pair_sends[ingress];
}

/* A grant's credits leave the counter in the cycle after the pick, and the
 * hold of an increase sees them in that cycle */
void ref_rsv_tick(void) {
  int i;
  int e;
  int g;
  for (i = 0; i < rsv.n; i++) {
    for (e = 0; e < rsv.n; e++) {
      for (g = 0; g < 2; g++) {
        rsv.credit[i][e][g]  -= rsv.take_due[i][e][g];
        rsv.take_due[i][e][g] = rsv.take_new[i][e][g];
        rsv.take_new[i][e][g] = 0;
      }
    }
  }
  for (e = 0; e < rsv.n; e++) {
    int negative = 0;
    for (i = 0; i < rsv.n; i++) {
      for (g = 0; g < 2; g++) {
        negative |= rsv.credit[i][e][g] < 0;
      }
    }
    if (negative) {
      continue;
    }
    for (i = 0; i < rsv.n; i++) {
      for (g = 0; g < 2; g++) {
        int delta =
            rsv.quota_target[i][e][g] - rsv.quota_applied[i][e][g];
        if (delta > 0) {
          rsv.credit[i][e][g] += delta;
          rsv.quota_applied[i][e][g] = rsv.quota_target[i][e][g];
        }
      }
    }
  }
}

int ref_rsv_count(int ingress, int egress) {
  return rsv.count[ingress][egress];
}

int ref_rsv_cap(int ingress) {
  return rsv.cap[ingress];
}

int ref_rsv_table_id(int ingress) {
  return rsv.table_id[ingress];
}

int ref_rsv_credits(int ingress, int egress, int prot) {
  return rsv.credit[ingress][egress][prot ? RSV_PROT : RSV_OTHER];
}

int ref_rsv_allowance(int ingress, int egress) {
  return rsv.allowance[ingress][egress];
}

int ref_rsv_lock(int ingress, int egress) {
  return rsv.lock[ingress][egress];
}

int ref_rsv_class_ptr(int ingress) {
  return rsv.cls_ptr[ingress];
}

/* ==========================================================================
 * Switch-element contention
 * ========================================================================== */

/* Role code 3 is not assigned and counts as a single */
static int se_role(int role) {
  return (role == REF_ROLE_ORIGINAL || role == REF_ROLE_REPLICA) ? role
                                                                 : REF_ROLE_SINGLE;
}

/* Steps 1 to 6 of the contention table, after the flowchart of the
 * contention resolution algorithm in RCES (section 3, Figure 9), with the
 * aging step ahead of the role */
int ref_se_decide(int valid0, int role0, int dist0, int count0, int valid1,
                  int role1, int dist1, int count1, int aging,
                  int tie_winner) {
  int aged0 = count0 >= aging;
  int aged1 = count1 >= aging;

  role0 = se_role(role0);
  role1 = se_role(role1);
  if (!valid0 && !valid1) {
    return -1;
  }
  if (!valid1) {
    return 0;
  }
  if (!valid0) {
    return 1;
  }

  /* Aging */
  if (aged0 && aged1) {
    return (tie_winner & 1) + 2;
  }
  if (aged0 != aged1) {
    return aged0 ? 0 : 1;
  }

  /* Role, then distance */
  if (role0 != role1) {
    return role0 < role1 ? 0 : 1;
  }
  if (role0 != REF_ROLE_SINGLE && dist0 != dist1) {
    return dist0 > dist1 ? 0 : 1;
  }

  /* Contention counters, then the tie state */
  if (count0 != count1) {
    return count0 > count1 ? 0 : 1;
  }
  return (tie_winner & 1) + 2;
}

/* A lag-marked offer takes no part, so the other offer decides alone */
int ref_se_decide_lag(int valid0, int role0, int dist0, int count0, int lag0,
                      int valid1, int role1, int dist1, int count1, int lag1,
                      int aging, int tie_winner) {
  return ref_se_decide(valid0 && !lag0, role0, dist0, count0, valid1 && !lag1,
                       role1, dist1, count1, aging, tie_winner);
}

int ref_se_count_next(int count, int won) {
  if (won) {
    return 0;
  }
  return count >= REF_SE_COUNT_MAX ? REF_SE_COUNT_MAX : count + 1;
}

int ref_se_dist(int own_pos, int twin_pos) {
  return own_pos > twin_pos ? own_pos - twin_pos : twin_pos - own_pos;
}

/* Priority swap of RCES (section 2.2, Table 1): the copy in front is the
 * original. Equal positions keep the roles. */
int ref_se_role_next(int role, int own_pos, int twin_pos) {
  if (role == REF_ROLE_REPLICA && own_pos > twin_pos) {
    return REF_ROLE_ORIGINAL;
  }
  if (role == REF_ROLE_ORIGINAL && twin_pos > own_pos) {
    return REF_ROLE_REPLICA;
  }
  return role;
}

/* Lag drop of RCES (section 2.2, Table 1, distance at least LD), made only
 * once the twin has passed its outlet check at position stages */
int ref_se_lag_drop(int paired, int own_pos, int twin_pos, int stages,
                    int lag) {
  return paired && twin_pos == stages &&
         ref_se_dist(own_pos, twin_pos) >= lag;
}
