/* ==========================================================================
 * atq_sched_probe.c : scheduler-only latency and share probe
 * ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "atq_ref.h"

/* ==========================================================================
 * Timing model
 * ========================================================================== */

/* The scheduler is that of the reference model, so it follows the shipped
 * pick rule bit-exactly. The other steps are timing models, and the figures
 * estimate the switch rather than measure it:
 *   - an ingress takes one beat per cycle, keeps tready high and drops
 *     nothing, and the scheduler sees a packet the cycle after admission;
 *   - the send schedule is taken two slots ahead and sent in slot
 *     t + CRI + D, the first copy on the plane with the shorter first stage;
 *   - a plane is a butterfly with an unbounded queue per element output and
 *     one slot per stage, and cells that meet go single, original, replica;
 *   - the resequencer, the egress pipeline and the credit return are fixed
 *     delays, and the egress serves class 0 under its reset token bucket.
 * Lag drops, aging, twin records, plane backpressure, admission drops,
 * flushes and failover are left out. SEND (13) and EGRESS (17) were set from
 * the 8-port step means of the top-level latency probe. */

#define SLOT           5
#define BEATS_PER_CELL 4
#define MAX_PLANES     2
#define MAX_STAGES     4
#define CALENDAR       16384
#define SCHED_RING     256
#define CAUSES         7
#define LONG_WAIT      150
#define PROT_RATE      40
#define PROT_BURST     3072

typedef struct {
  int    ports;
  int    stages;
  long   span;
  long   seed;
  double load;
  int    prot_pct;
  int    bytes;
  int    admit_first;
  int    tau;
  int    depth;
  int    class_wt;
  int    delay;
  int    reseq_cycles;
  int    egress_cycles;
  int    send_cycles;
  int    return_cycles;
  int    share;
  int    share_quota;
  int    pair_limit;
  int    planes;
  int    scenario;
  double hot_load;
  int    weight;
  int    verbose;
} probe_cfg_t;

static probe_cfg_t cfg = {
    .ports         = 16,
    .stages        = 4,
    .span          = 20000,
    .seed          = 1,
    .load          = 0.8,
    .prot_pct      = 20,
    .bytes         = 512,
    .admit_first   = 0,
    .tau           = 2,
    .depth         = 4,
    .class_wt      = 0x2248,
    .delay         = 3,
    .reseq_cycles  = 10,
    .egress_cycles = 17,
    .send_cycles   = 13,
    .return_cycles = 2,
    .share         = 0,
    .share_quota   = 0,
    .pair_limit    = REF_RSV_PAIR_LIMIT,
    .planes        = 2,
    .scenario      = 0,
    .hot_load      = 0.0,
    .weight        = 1,
    .verbose       = 0};

/* Window of the share and scenario figures */
static int in_window(long now) {
  return now >= cfg.span / 10 && now < cfg.span;
}

/* ==========================================================================
 * Random numbers
 * ========================================================================== */

static unsigned long long rng_state;

static unsigned int rng_next(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (unsigned int)(rng_state >> 11);
}

/* Uniform in 0 to max, both included */
static int rng_range(int max) {
  return (int)(rng_next() % (unsigned int)(max + 1));
}

/* ==========================================================================
 * Packets and cells
 * ========================================================================== */

typedef struct {
  int  ingress;
  int  egress;
  int  cls;
  int  cells;
  int  bytes;
  int  first_cell;
  long start;
  int  released;
  long last_release;
  long out_start;
} packet_t;

typedef struct {
  int  packet;
  int  index;
  int  last;
  int  pair;
  long in_beat;
  long admit;
  long grant;
  long send[2];
  int  plane[2];
  long arrival[2];
  long first_arrival;
  int  copies_arrived;
  long release;
  int  wait[CAUSES];
} cell_t;

static packet_t *packets;
static int       packet_count;
static int       packet_room;
static cell_t   *cells;
static int       cell_count;
static int       cell_room;

/* A VOQ lists its cells in admission order. grant_next is the oldest
 * ungranted cell, bind_next the oldest cell whose first copy is not taken,
 * owed_next the oldest pair cell whose second copy is not taken, and
 * release_next the next cell of the flow to be released. worst_wait is the
 * longest time inside the window that the VOQ held a visible ungranted
 * cell without a grant. */
typedef struct {
  int *list;
  int  size;
  int  room;
  int  grant_next;
  int  bind_next;
  int  owed_next;
  int  release_next;
  long last_release;
  long last_grant;
  long grants;
  long worst_wait;
} voq_t;

static voq_t voqs[REF_MAX_PORTS][REF_MAX_PORTS][REF_CLASSES];

static void voq_push(voq_t *voq, int cell) {
  if (voq->size == voq->room) {
    voq->room = voq->room ? 2 * voq->room : 64;
    voq->list = realloc(voq->list, sizeof(int) * (size_t)voq->room);
  }
  voq->list[voq->size++] = cell;
}

static int new_packet(void) {
  if (packet_count == packet_room) {
    packet_room = packet_room ? 2 * packet_room : 4096;
    packets     = realloc(packets, sizeof(packet_t) * (size_t)packet_room);
  }
  memset(&packets[packet_count], 0, sizeof(packet_t));
  return packet_count++;
}

static int new_cell(void) {
  if (cell_count == cell_room) {
    cell_room = cell_room ? 2 * cell_room : 32768;
    cells     = realloc(cells, sizeof(cell_t) * (size_t)cell_room);
  }
  memset(&cells[cell_count], 0, sizeof(cell_t));
  cells[cell_count].grant       = -1;
  cells[cell_count].release     = -1;
  cells[cell_count].send[0]     = -1;
  cells[cell_count].send[1]     = -1;
  cells[cell_count].arrival[0]  = -1;
  cells[cell_count].arrival[1]  = -1;
  return cell_count++;
}

/* ==========================================================================
 * Traffic
 * ========================================================================== */

/* Scenarios other than the uniform load give each ingress a load and a few
 * packet kinds, each drawn with its own probability */
enum {
  SCENARIO_UNIFORM,
  SCENARIO_SHARE,
  SCENARIO_PARITY,
  SCENARIO_ALL,
  SCENARIO_DEBT,
  SCENARIO_PRECEDENCE,
  SCENARIO_HOLD
};

static const char *scenario_name[] = {"uniform", "share", "parity", "all",
                                      "debt",    "precedence", "hold"};

#define KINDS 4

typedef struct {
  int egress;
  int cls;
  int pct;
  int bytes;
} kind_t;

typedef struct {
  double load;
  int    kinds;
  kind_t kind[KINDS];
} profile_t;

static profile_t profiles[REF_MAX_PORTS];

static void add_kind(int i, double load, int egress, int cls, int pct, int bytes) {
  profile_t *profile = &profiles[i];
  kind_t    *kind    = &profile->kind[profile->kinds++];
  profile->load      = load;
  kind->egress       = egress;
  kind->cls          = cls;
  kind->pct          = pct;
  kind->bytes        = bytes;
}

/* Scenarios of the hot egress:
 *   parity      odd ingresses class 0 to egress 0, ingress 2 class 1 at 70 %
 *   all         every ingress class 0 to egress 0
 *   debt        8 ports, ingress 1 classes 0 and 1 to egress 2 in packets
 *               of 80 % and 20 %, ingress 0 class 1 there, both at line rate
 *   precedence  odd ingresses one-cell class 0 packets to egress 5 at 25 %,
 *               ingress 1 also 512-byte class 1 packets there
 *   hold        ingress 0 class 0 to egresses 1 and 2 at 40 %, every other
 *               ingress class 0 to egress 1 at 30 %
 * The class 0 senders of parity and all offer -hot-load each, by default
 * 1/8 and 1/N, a full egress together. */
static void make_profiles(void) {
  int    n    = cfg.ports;
  double load = cfg.hot_load;
  int    i;
  memset(profiles, 0, sizeof(profiles));
  switch (cfg.scenario) {
    case SCENARIO_PARITY:
      for (i = 1; i < n; i += 2) {
        add_kind(i, load > 0 ? load : 1.0 / 8, 0, 0, 100, cfg.bytes);
      }
      add_kind(2, 0.7, 0, 1, 100, cfg.bytes);
      break;
    case SCENARIO_ALL:
      for (i = 0; i < n; i++) {
        add_kind(i, load > 0 ? load : 1.0 / n, 0, 0, 100, cfg.bytes);
      }
      break;
    case SCENARIO_DEBT:
      add_kind(1, 1.0, 2, 0, 80, cfg.bytes);
      add_kind(1, 1.0, 2, 1, 20, cfg.bytes);
      add_kind(0, 1.0, 2, 1, 100, cfg.bytes);
      break;
    case SCENARIO_PRECEDENCE:
      for (i = 3; i < n; i += 2) {
        add_kind(i, 0.25, 5, 0, 100, 64);
      }
      add_kind(1, 0.5, 5, 0, 80, 64);
      add_kind(1, 0.5, 5, 1, 20, cfg.bytes);
      break;
    case SCENARIO_HOLD:
      add_kind(0, 0.4, 1, 0, 50, cfg.bytes);
      add_kind(0, 0.4, 2, 0, 50, cfg.bytes);
      for (i = 2; i < n; i++) {
        add_kind(i, 0.3, 1, 0, 100, cfg.bytes);
      }
      break;
    default:
      break;
  }
}

/* Per ingress, packets back to back with a uniform idle gap of 0 to twice
 * the mean that gives the load, as the top-level testbench draws them. In
 * the uniform scenario a packet is protected with probability -prot and
 * goes to any egress. In the share scenario ingresses 0 to 3 offer 90 %
 * with two thirds to egress 0 and the others 60 % to the other egresses,
 * all in classes 1 to 3. */
static int *arrival_order[REF_MAX_PORTS];
static int  arrival_size[REF_MAX_PORTS];
static int  arrival_next[REF_MAX_PORTS];

static void make_traffic(void) {
  int i;
  make_profiles();
  for (i = 0; i < cfg.ports; i++) {
    long       cursor  = 0;
    int        room    = 0;
    double     load    = cfg.load;
    int        hot     = -1;
    int        hot_pct = 0;
    int        prot    = cfg.prot_pct;
    profile_t *profile = &profiles[i];
    if (cfg.scenario == SCENARIO_SHARE) {
      load    = i < 4 ? 0.9 : 0.6;
      hot     = 0;
      hot_pct = i < 4 ? 67 : 0;
      prot    = 0;
    } else if (cfg.scenario != SCENARIO_UNIFORM) {
      if (profile->kinds == 0) {
        continue;
      }
      load = profile->load;
    }
    while (cursor < cfg.span) {
      int    bytes = cfg.bytes;
      int    cls;
      int    dest;
      int    beats;
      double mean;
      int    gap;
      int    p;
      int    k;
      if (profile->kinds > 0) {
        int draw = rng_range(99);
        for (k = 0; k < profile->kinds - 1 && draw >= profile->kind[k].pct; k++) {
          draw -= profile->kind[k].pct;
        }
        dest  = profile->kind[k].egress;
        cls   = profile->kind[k].cls;
        bytes = profile->kind[k].bytes;
      } else {
        cls = rng_range(99) < prot ? 0 : 1 + rng_range(2);
        if (hot >= 0 && rng_range(99) < hot_pct) {
          dest = hot;
        } else if (hot >= 0) {
          dest = rng_range(cfg.ports - 2);
          if (dest >= hot) {
            dest++;
          }
        } else {
          dest = rng_range(cfg.ports - 1);
        }
      }
      /* The testbench rounds the bound 2 * mean + 0.5 to the nearest
         integer, as a cast of a real does in SystemVerilog */
      beats                 = (bytes + 15) / 16;
      mean                  = beats * (1.0 - load) / load;
      gap                   = load >= 1.0 ? 0 : rng_range((int)(2.0 * mean + 1.0));
      p                     = new_packet();
      packets[p].ingress    = i;
      packets[p].egress     = dest;
      packets[p].cls        = cls;
      packets[p].bytes      = bytes;
      packets[p].cells      = (bytes + 63) / 64;
      packets[p].start      = cursor + gap;
      packets[p].first_cell = cell_count;
      packets[p].out_start  = -1;
      for (k = 0; k < packets[p].cells; k++) {
        int c            = new_cell();
        cells[c].packet  = p;
        cells[c].index   = k;
        cells[c].last    = k == packets[p].cells - 1;
        cells[c].in_beat = packets[p].start + BEATS_PER_CELL * k;
        cells[c].admit   = cfg.admit_first ? cells[c].in_beat + BEATS_PER_CELL
                                           : packets[p].start + beats;
      }
      if (arrival_size[i] == room) {
        room             = room ? 2 * room : 1024;
        arrival_order[i] = realloc(arrival_order[i], sizeof(int) * (size_t)room);
      }
      arrival_order[i][arrival_size[i]++] = p;
      cursor += gap + beats;
    }
  }
}

/* ==========================================================================
 * Event calendar
 * ========================================================================== */

typedef struct event {
  struct event *next;
  int           ingress;
  int           egress;
  int           prot;
} event_t;

static event_t *calendar[CALENDAR];
static event_t *event_pool;

static void schedule_credit(long cycle, int ingress, int egress, int prot) {
  event_t *event;
  if (event_pool) {
    event      = event_pool;
    event_pool = event->next;
  } else {
    event = malloc(sizeof(event_t));
  }
  event->ingress          = ingress;
  event->egress           = egress;
  event->prot             = prot;
  event->next             = calendar[cycle % CALENDAR];
  calendar[cycle % CALENDAR] = event;
}

/* ==========================================================================
 * Send schedule
 * ========================================================================== */

/* One entry per send slot, with the slot of the grants that fill it */
typedef struct {
  long slot;
  long grant_slot;
  int  count;
  int  voq[2];
  int  pair[2];
} entry_t;

static entry_t schedule[REF_MAX_PORTS][SCHED_RING];

static entry_t *entry_at(int ingress, long slot) {
  entry_t *entry = &schedule[ingress][slot % SCHED_RING];
  if (entry->slot != slot) {
    memset(entry, 0, sizeof(*entry));
    entry->slot       = slot;
    entry->grant_slot = -1;
  }
  return entry;
}

/* ==========================================================================
 * Planes
 * ========================================================================== */

typedef struct {
  int  *item;
  int   head;
  int   size;
  int   room;
} fifo_t;

static fifo_t stage_queue[MAX_PLANES][MAX_STAGES][REF_MAX_PORTS];
static fifo_t inlet_queue[MAX_PLANES][REF_MAX_PORTS];

static void fifo_push(fifo_t *fifo, int value) {
  if (fifo->size == fifo->room) {
    int  room = fifo->room ? 2 * fifo->room : 16;
    int *item = malloc(sizeof(int) * (size_t)room);
    int  k;
    for (k = 0; k < fifo->size; k++) {
      item[k] = fifo->item[(fifo->head + k) % fifo->room];
    }
    free(fifo->item);
    fifo->item = item;
    fifo->head = 0;
    fifo->room = room;
  }
  fifo->item[(fifo->head + fifo->size) % fifo->room] = value;
  fifo->size++;
}

static int fifo_pop(fifo_t *fifo) {
  int value  = fifo->item[fifo->head];
  fifo->head = (fifo->head + 1) % fifo->room;
  fifo->size--;
  return value;
}

/* A copy is numbered cell * 2 + copy, and ranks single, original, replica */
static int copy_rank(int copy) {
  cell_t *cell = &cells[copy >> 1];
  if (!cell->pair) {
    return 0;
  }
  return (copy & 1) ? 2 : 1;
}

static int route(int stage, int line, int egress) {
  int bit = 1 << (cfg.stages - 1 - stage);
  return (line & ~bit) | (egress & bit);
}

/* ==========================================================================
 * Egress
 * ========================================================================== */

typedef struct {
  fifo_t ready[REF_CLASSES][REF_MAX_PORTS];
  long   busy_until;
  long   prot_tokens;
  int    class_turn;
  int    class_visit;
  long   class_deficit[REF_CLASSES];
  int    ingress_turn[REF_CLASSES];
  int    ingress_visit[REF_CLASSES];
  long   ingress_deficit[REF_CLASSES][REF_MAX_PORTS];
  int    weight[REF_MAX_PORTS];
  long   window_bytes[REF_MAX_PORTS][REF_CLASSES];
} egress_t;

static egress_t egress_ports[REF_MAX_PORTS];

static void packet_ready(int p) {
  packet_t *packet = &packets[p];
  fifo_push(&egress_ports[packet->egress].ready[packet->cls][packet->ingress], p);
}

static int head_ready(fifo_t *queue, long now) {
  int p;
  if (queue->size == 0) {
    return -1;
  }
  p = queue->item[queue->head];
  return packets[p].last_release + cfg.egress_cycles <= now ? p : -1;
}

/* Deficit round robin of one class over ingresses, with a quantum of 512
 * bytes per weight unit, added once per visit */
static int ingress_drr(egress_t *port, int cls, long now) {
  int k;
  for (k = 0; k <= cfg.ports; k++) {
    int i = port->ingress_turn[cls];
    int p = head_ready(&port->ready[cls][i], now);
    if (p < 0) {
      port->ingress_deficit[cls][i] = 0;
      port->ingress_visit[cls]      = 0;
      port->ingress_turn[cls]       = (i + 1) % cfg.ports;
      continue;
    }
    if (!port->ingress_visit[cls]) {
      port->ingress_deficit[cls][i] += 512L * port->weight[i];
      port->ingress_visit[cls] = 1;
    }
    if (port->ingress_deficit[cls][i] >= packets[p].bytes) {
      port->ingress_deficit[cls][i] -= packets[p].bytes;
      fifo_pop(&port->ready[cls][i]);
      return p;
    }
    port->ingress_visit[cls] = 0;
    port->ingress_turn[cls]  = (i + 1) % cfg.ports;
  }
  return -1;
}

static int class_ready(egress_t *port, int cls, long now) {
  int i;
  for (i = 0; i < cfg.ports; i++) {
    if (head_ready(&port->ready[cls][i], now) >= 0) {
      return 1;
    }
  }
  return 0;
}

static void egress_start(int p, long now) {
  packet_t *packet = &packets[p];
  egress_t *port   = &egress_ports[packet->egress];
  long      beats  = (packet->bytes + 15) / 16;
  int       k;
  packet->out_start = now;
  port->busy_until  = now + beats;
  if (in_window(now)) {
    port->window_bytes[packet->ingress][packet->cls] += packet->bytes;
  }
  for (k = 0; k < packet->cells; k++) {
    schedule_credit(now + BEATS_PER_CELL * (k + 1) + cfg.return_cycles,
                    packet->ingress, packet->egress, packet->cls == 0);
  }
}

static void egress_cycle(int e, long now) {
  egress_t *port = &egress_ports[e];
  int       prot = -1;
  int       i;
  int       k;
  if (port->busy_until > now) {
    return;
  }

  /* Class 0 first while its bucket holds tokens, oldest ready packet */
  for (i = 0; i < cfg.ports; i++) {
    int p = head_ready(&port->ready[0][i], now);
    if (p >= 0 && (prot < 0 || packets[p].last_release < packets[prot].last_release)) {
      prot = p;
    }
  }
  if (prot >= 0 && port->prot_tokens > 0) {
    port->prot_tokens -= packets[prot].bytes;
    egress_start(fifo_pop(&port->ready[0][packets[prot].ingress]), now);
    return;
  }

  /* Classes 1 to 3, DRR with a quantum of 1,536 bytes each */
  for (k = 0; k <= 3; k++) {
    int cls = port->class_turn;
    int p;
    if (!class_ready(port, cls, now)) {
      port->class_deficit[cls] = 0;
      port->class_visit        = 0;
      port->class_turn         = cls % 3 + 1;
      continue;
    }
    if (!port->class_visit) {
      port->class_deficit[cls] += 1536;
      port->class_visit = 1;
    }
    if (port->class_deficit[cls] >= cfg.bytes) {
      p = ingress_drr(port, cls, now);
      port->class_deficit[cls] -= packets[p].bytes;
      egress_start(p, now);
      return;
    }
    port->class_visit = 0;
    port->class_turn  = cls % 3 + 1;
  }

  /* Class 0 below the other classes */
  if (prot >= 0) {
    port->prot_tokens -= packets[prot].bytes;
    egress_start(fifo_pop(&port->ready[0][packets[prot].ingress]), now);
  }
}

/* ==========================================================================
 * Resequencing
 * ========================================================================== */

static void release_flow(voq_t *voq) {
  while (voq->release_next < voq->size) {
    cell_t   *cell = &cells[voq->list[voq->release_next]];
    packet_t *packet;
    long      time;
    if (cell->copies_arrived == 0) {
      return;
    }
    time = cell->first_arrival + cfg.reseq_cycles;
    if (time < voq->last_release) {
      time = voq->last_release;
    }
    cell->release     = time;
    voq->last_release = time;
    voq->release_next++;
    packet = &packets[cell->packet];
    packet->released++;
    if (packet->released == packet->cells) {
      packet->last_release = time;
      packet_ready(cell->packet);
    }
  }
}

static void copy_arrives(int copy, long cycle) {
  cell_t   *cell   = &cells[copy >> 1];
  packet_t *packet = &packets[cell->packet];
  cell->arrival[copy & 1] = cycle;
  cell->copies_arrived++;
  if (cell->copies_arrived == 1) {
    cell->first_arrival = cycle;
  }
  if (cell->copies_arrived == 2) {
    schedule_credit(cycle + cfg.return_cycles, packet->ingress, packet->egress, 1);
    return;
  }
  release_flow(&voqs[packet->ingress][packet->egress][packet->cls]);
}

/* ==========================================================================
 * Slot steps
 * ========================================================================== */

static long voq_pending(int i, long now, long *head_last) {
  long pending = 0;
  int  e;
  int  c;
  *head_last = 0;
  for (e = 0; e < cfg.ports; e++) {
    for (c = 0; c < REF_CLASSES; c++) {
      voq_t *voq = &voqs[i][e][c];
      if (voq->grant_next < voq->size &&
          cells[voq->list[voq->grant_next]].admit < now) {
        pending |= (long)(1ULL << ((c << 4) | e));
        if (cells[voq->list[voq->grant_next]].last) {
          *head_last |= (long)(1ULL << ((c << 4) | e));
        }
      }
    }
  }
  return pending;
}

/* Admissions are visible to the scheduler from the cycle after admission */
static void admit_packets(int i, long now) {
  while (arrival_next[i] < arrival_size[i]) {
    int       p      = arrival_order[i][arrival_next[i]];
    packet_t *packet = &packets[p];
    int       k;
    if (cells[packet->first_cell].admit > now) {
      return;
    }
    for (k = 0; k < packet->cells; k++) {
      voq_push(&voqs[i][packet->egress][packet->cls], packet->first_cell + k);
    }
    arrival_next[i]++;
  }
}

/* First pick condition that the head cell of a protected VOQ fails. A pick
 * at which the VOQ is eligible is counted as a class or pick loss, or as
 * the normal pace at pick A, and may be the pick that grants it. */
static const char *cause_name[CAUSES] = {
    "Eligible at pick B",
    "Protected credit",
    "Allowance at zero",
    "Pair-send limit",
    "Table count at the cap",
    "Send-schedule entry still full",
    "Eligible at pick A"};

static int wait_cause(int i, int e, int blocked, int pick_a) {
  int need = cfg.planes;
  if (ref_rsv_credits(i, e, 1) < need) {
    return 1;
  }
  if (ref_rsv_allowance(i, e) <= 0) {
    return 2;
  }
  if (cfg.planes == 2 && ref_rsv_pair_sends(i) > cfg.pair_limit) {
    return 3;
  }
  if (ref_rsv_count(i, e) >= ref_rsv_cap(i)) {
    return 4;
  }
  if (blocked) {
    return 5;
  }
  return pick_a ? 6 : 0;
}

/* Time a VOQ with a visible ungranted cell has gone without a grant */
static long voq_wait(const voq_t *voq, long now) {
  long visible = cells[voq->list[voq->grant_next]].admit + 1;
  long start   = voq->last_grant > visible ? voq->last_grant : visible;
  return now - start;
}

static void pick(int i, long slot, long now, int pick_a) {
  long      head_last;
  long      pending = voq_pending(i, now, &head_last);
  long      target  = slot + ref_rsv_cri(i, (int)slot) + cfg.delay;
  entry_t  *entry   = entry_at(i, target);
  int       blocked = entry->count > 0 && entry->grant_slot != slot;
  int       result;
  int       e;
  int       c;

  ref_rsv_voq(i, pending, head_last);
  for (e = 0; e < cfg.ports; e++) {
    if ((pending >> e) & 1) {
      voq_t *voq = &voqs[i][e][0];
      cells[voq->list[voq->grant_next]].wait[wait_cause(i, e, blocked, pick_a)]++;
    }
  }
  result = ref_rsv_pick(i, blocked, pick_a);
  if (result < 0) {
    return;
  }
  e = result & 0xf;
  c = (result >> 4) & 3;
  if (result & REF_RSV_REPLICA) {
    c = 0;
  } else {
    voq_t  *voq  = &voqs[i][e][c];
    long    wait = voq_wait(voq, now);
    cell_t *cell = &cells[voq->list[voq->grant_next++]];
    cell->grant  = now;
    cell->pair   = (result & REF_RSV_PAIR) != 0;
    if (in_window(now)) {
      voq->grants++;
      if (wait > voq->worst_wait) {
        voq->worst_wait = wait;
      }
    }
    voq->last_grant = now;
  }
  entry->grant_slot        = slot;
  entry->voq[entry->count] = (c << 4) | e;
  entry->pair[entry->count] =
      (result & (REF_RSV_REPLICA | REF_RSV_PAIR)) != 0;
  entry->count++;
}

/* The data path takes an entry ahead of its send slot and binds a copy to
 * each of its cells */
static void take_entry(int i, long send_slot) {
  entry_t *entry = entry_at(i, send_slot);
  int      pairs = 0;
  int      k;
  for (k = 0; k < entry->count; k++) {
    int     e   = entry->voq[k] & 0xf;
    int     c   = entry->voq[k] >> 4;
    voq_t  *voq = &voqs[i][e][c];
    int     cell_id;
    int     copy;
    pairs += entry->pair[k];
    while (c == 0 && voq->owed_next < voq->bind_next &&
           !cells[voq->list[voq->owed_next]].pair) {
      voq->owed_next++;
    }
    if (c == 0 && voq->owed_next < voq->bind_next) {
      cell_id = voq->list[voq->owed_next++];
      copy    = 1;
    } else {
      cell_id = voq->list[voq->bind_next++];
      copy    = 0;
      if (c != 0 || !cells[cell_id].pair) {
        voq->owed_next = voq->bind_next;
      }
    }
    entry->voq[k] = cell_id * 2 + copy;
  }
  ref_rsv_pop(i, pairs);
}

static int stage0_load(int plane, int line) {
  int base = line & ~(1 << (cfg.stages - 1));
  return stage_queue[plane][0][base].size +
         stage_queue[plane][0][base | (1 << (cfg.stages - 1))].size +
         inlet_queue[plane][line].size;
}

static void send_entry(int i, long slot) {
  entry_t *entry = entry_at(i, slot);
  int      k;
  for (k = 0; k < entry->count; k++) {
    int     copy = entry->voq[k];
    cell_t *cell = &cells[copy >> 1];
    int     plane;
    if (copy & 1) {
      plane = 1 - cell->plane[0];
    } else if (cfg.planes == 1) {
      plane = 0;
    } else {
      plane = stage0_load(1, i) < stage0_load(0, i) ? 1 : 0;
    }
    cell->plane[copy & 1] = plane;
    fifo_push(&inlet_queue[plane][i], copy);
  }
  entry->count = 0;
}

/* Moves of one slot, last stage first. A copy entering a queue in this slot
 * leaves it in the next slot at the earliest. */
typedef struct {
  int copy;
  int rank;
  int key;
  int order;
} move_t;

static move_t moves[MAX_PLANES * (MAX_STAGES + 1) * REF_MAX_PORTS];

static int move_compare(const void *left, const void *right) {
  const move_t *a = left;
  const move_t *b = right;
  if (a->key != b->key) {
    return a->key - b->key;
  }
  if (a->rank != b->rank) {
    return a->rank - b->rank;
  }
  return a->order - b->order;
}

static void plane_slot(long slot) {
  int count = 0;
  int plane;
  int stage;
  int line;
  int k;

  for (plane = 0; plane < MAX_PLANES; plane++) {
    /* Outlets */
    for (line = 0; line < cfg.ports; line++) {
      fifo_t *queue = &stage_queue[plane][cfg.stages - 1][line];
      if (queue->size > 0) {
        copy_arrives(fifo_pop(queue), (slot + 1) * SLOT + cfg.send_cycles);
      }
    }

    /* Inner stages, then the inlets */
    for (stage = cfg.stages - 1; stage >= 0; stage--) {
      for (line = 0; line < cfg.ports; line++) {
        fifo_t *queue = stage == 0 ? &inlet_queue[plane][line]
                                   : &stage_queue[plane][stage - 1][line];
        int     copy;
        cell_t *cell;
        if (queue->size == 0) {
          continue;
        }
        copy = fifo_pop(queue);
        cell = &cells[copy >> 1];
        if (stage == 0) {
          cell->send[copy & 1] = slot * SLOT + cfg.send_cycles;
        }
        moves[count].copy  = copy;
        moves[count].rank  = copy_rank(copy);
        moves[count].key   = (plane * MAX_STAGES + stage) * REF_MAX_PORTS +
                           route(stage, line, packets[cell->packet].egress);
        moves[count].order = (int)(rng_next() & 0xffff);
        count++;
      }
    }
  }
  qsort(moves, (size_t)count, sizeof(move_t), move_compare);

  for (k = 0; k < count; k++) {
    int key   = moves[k].key;
    int p     = key / (MAX_STAGES * REF_MAX_PORTS);
    int s     = (key / REF_MAX_PORTS) % MAX_STAGES;
    int l     = key % REF_MAX_PORTS;
    fifo_push(&stage_queue[p][s][l], moves[k].copy);
  }
}

/* ==========================================================================
 * Results
 * ========================================================================== */

#define STEPS 7

static const char *step_name[STEPS] = {
    "First beat to admission",         "Admission to original grant",
    "Grant to first send",             "First send to first arrival",
    "Arrival to release",              "Release to last cell released",
    "Last cell released to first beat out"};

typedef struct {
  long step[STEPS];
  long total;
} sample_t;

static int compare_long(const void *left, const void *right) {
  long a = *(const long *)left;
  long b = *(const long *)right;
  return (a > b) - (a < b);
}

static int compare_total(const void *left, const void *right) {
  const sample_t *a = left;
  const sample_t *b = right;
  return (a->total > b->total) - (a->total < b->total);
}

/* The value at rank floor(q * (count - 1)) of the sorted samples */
static long percentile(long *value, int count, double q) {
  qsort(value, (size_t)count, sizeof(long), compare_long);
  return value[(int)(q * (count - 1))];
}

static int window_cell(const cell_t *cell) {
  return cell->in_beat >= cfg.span / 5 && cell->in_beat < cfg.span * 4 / 5;
}

static void report_latency(void) {
  sample_t *sample = malloc(sizeof(sample_t) * (size_t)cell_count);
  long     *value  = malloc(sizeof(long) * (size_t)cell_count);
  int       count  = 0;
  int       tail;
  int       c;
  int       s;
  int       k;

  for (c = 0; c < cell_count; c++) {
    cell_t   *cell   = &cells[c];
    packet_t *packet = &packets[cell->packet];
    long      first_send;
    long      first_arrival;
    long      out;
    if (packet->cls != 0 || !window_cell(cell)) {
      continue;
    }
    first_send    = cell->send[0];
    first_arrival = cell->first_arrival;
    out                     = packet->out_start + BEATS_PER_CELL * cell->index;
    sample[count].step[0]   = cell->admit - cell->in_beat;
    sample[count].step[1]   = cell->grant - cell->admit;
    sample[count].step[2]   = first_send - cell->grant;
    sample[count].step[3]   = first_arrival - first_send;
    sample[count].step[4]   = cell->release - first_arrival;
    sample[count].step[5]   = packet->last_release - cell->release;
    sample[count].step[6]   = out - packet->last_release;
    sample[count].total     = out - cell->in_beat;
    count++;
  }
  if (count == 0) {
    printf("no protected cells sampled\n");
    exit(1);
  }

  qsort(sample, (size_t)count, sizeof(sample_t), compare_total);
  tail = count / 1000 > 0 ? count / 1000 : 1;
  printf("%-40s %8s %8s %8s %10s\n", "Step (cycles)", "mean", "median", "p99.9",
         "tail mean");
  for (s = 0; s <= STEPS; s++) {
    double tail_sum = 0.0;
    double sum      = 0.0;
    for (k = 0; k < count; k++) {
      value[k] = s < STEPS ? sample[k].step[s] : sample[k].total;
      sum += value[k];
    }
    for (k = count - tail; k < count; k++) {
      tail_sum += s < STEPS ? sample[k].step[s] : sample[k].total;
    }
    printf("%-40s %8.1f %8ld %8ld %10.1f\n", s < STEPS ? step_name[s] : "Total",
           sum / count, percentile(value, count, 0.5), percentile(value, count, 0.999),
           tail_sum / tail);
  }
  printf("protected cells sampled %d, slowest %d in the tail mean\n", count, tail);
  free(sample);
  free(value);
}

/* Picks at which the first cell of a protected packet waited, for the
 * packets whose first grant came more than LONG_WAIT cycles after
 * admission */
static void report_causes(void) {
  long count[CAUSES] = {0};
  long total         = 0;
  int  p;
  int  k;
  for (p = 0; p < packet_count; p++) {
    cell_t *cell = &cells[packets[p].first_cell];
    if (packets[p].cls != 0 || !window_cell(cell) || cell->grant - cell->admit <= LONG_WAIT) {
      continue;
    }
    for (k = 0; k < CAUSES; k++) {
      count[k] += cell->wait[k];
      total += cell->wait[k];
    }
  }
  printf("Waits of first cells held over %d cycles, by pick condition\n", LONG_WAIT);
  for (k = 0; k < CAUSES; k++) {
    printf("%-40s %8.1f %%\n", cause_name[k], total ? 100.0 * count[k] / total : 0.0);
  }
}

/* Grants, delivered share of its egress and worst wait of every VOQ with
 * demand in the window, with the open wait of a VOQ still waiting at the
 * end of the span */
static void report_flows(long end) {
  int i;
  int e;
  int c;
  printf("%-8s %-7s %-6s %8s %8s %12s\n", "ingress", "egress", "class", "grants",
         "share", "worst wait (slots)");
  for (i = 0; i < cfg.ports; i++) {
    for (e = 0; e < cfg.ports; e++) {
      long total = 0;
      int  k;
      for (k = 0; k < cfg.ports; k++) {
        for (c = 0; c < REF_CLASSES; c++) {
          total += egress_ports[e].window_bytes[k][c];
        }
      }
      for (c = 0; c < REF_CLASSES; c++) {
        voq_t *voq   = &voqs[i][e][c];
        long   worst = voq->worst_wait;
        if (voq->size == 0) {
          continue;
        }
        if (voq->grant_next < voq->size &&
            cells[voq->list[voq->grant_next]].admit < end &&
            voq_wait(voq, end) > worst) {
          worst = voq_wait(voq, end);
        }
        printf("%-8d %-7d %-6d %8ld %8.4f %12ld\n", i, e, c, voq->grants,
               total ? (double)egress_ports[e].window_bytes[i][c] / (double)total : 0.0,
               worst / SLOT);
      }
    }
  }
}

static void report_share(void) {
  long total = 0;
  long bytes[REF_MAX_PORTS];
  int  i;
  int  c;
  for (i = 0; i < cfg.ports; i++) {
    bytes[i] = 0;
    for (c = 0; c < REF_CLASSES; c++) {
      bytes[i] += egress_ports[0].window_bytes[i][c];
    }
    total += bytes[i];
  }
  for (i = 0; i < 4; i++) {
    double share = total ? (double)bytes[i] / (double)total : 0.0;
    printf("share ingress %d weight %d %.4f target %.4f\n", i, i + 1, share,
           (i + 1) / 10.0);
  }
}

/* ==========================================================================
 * Quotas of the share case
 * ========================================================================== */

/* Mode 1: OTHER quota of each ingress at an egress from IN_WEIGHT as in
 * the interface specification (6.4). Mode 2: SEQ_WINDOW for the four
 * senders and 24 for the others, as share_weights sets by hand. */
static void share_quotas(void) {
  int n      = cfg.ports;
  int prot   = n == 16 ? 28 : 48;
  int window = REF_BUFFER_CELLS / n;
  int sum    = 0;
  int pool   = REF_BUFFER_CELLS - n * prot;
  int i;
  for (i = 0; i < n; i++) {
    sum += egress_ports[0].weight[i];
  }
  for (i = 0; i < n; i++) {
    int other = n == 16 ? 36 : 80;
    if (cfg.share_quota == 1) {
      other = 24 + (pool - 24 * n) * egress_ports[0].weight[i] / sum;
      other = other > window ? window : other;
    } else if (cfg.share_quota == 2) {
      other = i < 4 ? window : 24;
    }
    ref_rsv_set_quota(i, 0, prot, other);
    if (cfg.verbose) {
      printf("quota ingress %d egress 0 other %d\n", i, other);
    }
  }
}

/* ==========================================================================
 * Main loop
 * ========================================================================== */

static void usage(void) {
  fprintf(stderr,
          "usage: atq_sched_probe [-ports N] [-span cycles] [-seed s] [-load x]\n"
          "  [-prot pct] [-bytes b] [-admit-first] [-tau t] [-depth d]\n"
          "  [-class-wt hex] [-delay D] [-planes 1|2] [-pair-limit n]\n"
          "  [-reseq cycles] [-send cycles] [-egress cycles]\n"
          "  [-share quota-mode] [-case parity|all|debt|precedence|hold]\n"
          "  [-hot-load x] [-weight w] [-verbose]\n");
  exit(2);
}

static void parse(int argc, char **argv) {
  int k;
  for (k = 1; k < argc; k++) {
    const char *arg   = argv[k];
    const char *value = k + 1 < argc ? argv[k + 1] : NULL;
    if (!strcmp(arg, "-admit-first")) {
      cfg.admit_first = 1;
      continue;
    }
    if (!strcmp(arg, "-verbose")) {
      cfg.verbose = 1;
      continue;
    }
    if (value == NULL) {
      usage();
    }
    k++;
    if (!strcmp(arg, "-ports")) {
      cfg.ports = atoi(value);
    } else if (!strcmp(arg, "-span")) {
      cfg.span = atol(value);
    } else if (!strcmp(arg, "-seed")) {
      cfg.seed = atol(value);
    } else if (!strcmp(arg, "-load")) {
      cfg.load = atof(value);
    } else if (!strcmp(arg, "-prot")) {
      cfg.prot_pct = atoi(value);
    } else if (!strcmp(arg, "-bytes")) {
      cfg.bytes = atoi(value);
    } else if (!strcmp(arg, "-tau")) {
      cfg.tau = atoi(value);
    } else if (!strcmp(arg, "-depth")) {
      cfg.depth = atoi(value);
    } else if (!strcmp(arg, "-class-wt")) {
      cfg.class_wt = (int)strtol(value, NULL, 16);
    } else if (!strcmp(arg, "-delay")) {
      cfg.delay = atoi(value);
    } else if (!strcmp(arg, "-planes")) {
      cfg.planes = atoi(value);
    } else if (!strcmp(arg, "-pair-limit")) {
      cfg.pair_limit = atoi(value);
    } else if (!strcmp(arg, "-reseq")) {
      cfg.reseq_cycles = atoi(value);
    } else if (!strcmp(arg, "-send")) {
      cfg.send_cycles = atoi(value);
    } else if (!strcmp(arg, "-egress")) {
      cfg.egress_cycles = atoi(value);
    } else if (!strcmp(arg, "-share")) {
      cfg.share       = 1;
      cfg.scenario    = SCENARIO_SHARE;
      cfg.share_quota = atoi(value);
    } else if (!strcmp(arg, "-case")) {
      int found = 0;
      int s;
      for (s = SCENARIO_PARITY; s <= SCENARIO_HOLD; s++) {
        if (!strcmp(value, scenario_name[s])) {
          cfg.scenario = s;
          found        = 1;
        }
      }
      if (!found) {
        usage();
      }
    } else if (!strcmp(arg, "-hot-load")) {
      cfg.hot_load = atof(value);
    } else if (!strcmp(arg, "-weight")) {
      cfg.weight = atoi(value);
    } else {
      usage();
    }
  }
  if (cfg.scenario == SCENARIO_DEBT) {
    cfg.ports = 8;
  }
  if (cfg.ports != 16 && cfg.ports != 8) {
    usage();
  }
  if (cfg.planes != 1 && cfg.planes != 2) {
    usage();
  }
  if (cfg.weight < 1 || cfg.weight > 15) {
    usage();
  }
  cfg.stages = cfg.ports == 16 ? 4 : 3;
}

static int window_done(void) {
  int p;
  for (p = 0; p < packet_count; p++) {
    if (packets[p].out_start < 0 &&
        packets[p].cls == 0 &&
        window_cell(&cells[packets[p].first_cell])) {
      return 0;
    }
  }
  return 1;
}

int main(int argc, char **argv) {
  long now;
  long limit;
  int  i;
  int  e;

  parse(argc, argv);
  rng_state = 0x9e3779b97f4a7c15ULL ^ (unsigned long long)cfg.seed * 0x2545f4914f6cdd1dULL;
  make_traffic();

  ref_rsv_init(cfg.ports, cfg.tau, cfg.depth, cfg.class_wt, cfg.planes);
  ref_rsv_set_pair_limit(cfg.pair_limit);
  for (e = 0; e < cfg.ports; e++) {
    egress_ports[e].class_turn = 1;
    for (i = 0; i < cfg.ports; i++) {
      egress_ports[e].weight[i] = cfg.weight;
      ref_rsv_set_weight(e, i, cfg.weight);
    }
  }
  if (cfg.share) {
    for (i = 0; i < 4; i++) {
      egress_ports[0].weight[i] = i + 1;
      ref_rsv_set_weight(0, i, i + 1);
    }
    share_quotas();
  }

  limit = cfg.span * 20;
  for (now = 0; now < limit; now++) {
    long     slot  = now / SLOT;
    int      phase = (int)(now % SLOT);
    event_t *event;

    for (i = 0; i < cfg.ports; i++) {
      admit_packets(i, now);
    }

    /* Ring step, data path and planes at phase 0 */
    if (phase == 0) {
      int take = cfg.delay > 2 ? 2 : cfg.delay - 1;
      for (i = 0; i < cfg.ports; i++) {
        long head_last;
        long pending = voq_pending(i, now, &head_last);
        ref_rsv_voq(i, pending, head_last);
      }
      ref_rsv_slot((int)slot);
      for (e = 0; e < cfg.ports; e++) {
        egress_t *port   = &egress_ports[e];
        port->prot_tokens = port->prot_tokens + PROT_RATE < PROT_BURST
                                ? port->prot_tokens + PROT_RATE
                                : PROT_BURST;
      }
      for (i = 0; i < cfg.ports; i++) {
        take_entry(i, slot + take);
        send_entry(i, slot);
      }
      plane_slot(slot);
    }

    /* Picks */
    if (phase == 1 || phase == 3) {
      for (i = 0; i < cfg.ports; i++) {
        pick(i, slot, now, phase == 1);
      }
    }

    /* Credit returns */
    event                      = calendar[now % CALENDAR];
    calendar[now % CALENDAR]   = NULL;
    while (event) {
      event_t *next = event->next;
      ref_rsv_credit(event->ingress, event->egress, event->prot, 1);
      event->next = event_pool;
      event_pool  = event;
      event       = next;
    }

    for (e = 0; e < cfg.ports; e++) {
      egress_cycle(e, now);
    }
    ref_rsv_tick();

    if (cfg.scenario != SCENARIO_UNIFORM
            ? now >= cfg.span
            : now > cfg.span && now % 1000 == 0 && window_done()) {
      break;
    }
  }
  if (now >= limit) {
    printf("window cells still in the switch after %ld cycles\n", limit);
    return 1;
  }

  printf("case %s ports %d planes %d span %ld seed %ld load %.2f prot %d%% tau %d "
         "depth %d class_wt %04x D %d admit %s weight %d\n",
         scenario_name[cfg.scenario], cfg.ports, cfg.planes, cfg.span, cfg.seed, cfg.load,
         cfg.prot_pct, cfg.tau, cfg.depth, cfg.class_wt, cfg.delay,
         cfg.admit_first ? "first-cell" : "last-beat", cfg.weight);
  if (cfg.scenario == SCENARIO_SHARE) {
    report_share();
  } else if (cfg.scenario != SCENARIO_UNIFORM) {
    report_flows(now);
  } else {
    report_latency();
    report_causes();
  }
  return 0;
}
