/* ============================================================================
 * etm_disc.c : scheduler state mirror and decision prediction
 * ============================================================================
 */
#include "etm_disc.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ----------------------------------------------------------------------------
 * Constants
 * ------------------------------------------------------------------------- */
#define NUM_GROUPS     512
#define NUM_PORTS      4
#define NUM_TAGS       128
#define PRIO_CREDITS   4
#define NORMAL_CREDITS 16
#define LARGEST_DEBIT  16765
#define CACHE_DEPTH    8
#define NUM_CHAINS     8
#define FILL_WAITING   12
#define SCRUB_WAIT     4096
#define BUDGET_AHEAD   16
#define RING           16

/* The mirror runs this many cycles behind the design, so that the record of
 * every decision whose stages it steps through is already known. */
#define LAG            4

enum { LIST_PRIO = 0, LIST_COMMITTED, LIST_EXCESS, LIST_COUNT };
enum { BAND_NONE = 0, BAND_PRIO, BAND_COMMITTED, BAND_EXCESS };
enum { MAYBE = 2 };

/* Activation queues in service order */
enum { AQ_EXPRESS = 0, AQ_CLASS0, AQ_NOTICE, AQ_RELEASE, AQ_QUEUE_WAKE, AQ_SUB_WAKE, AQ_FILL,
       AQ_COUNT };

/* Timed updates, in their order within one cycle */
enum {
  EV_HEADROOM = 0,
  EV_GROUP_CONFIG,
  EV_GROUP_WAKE,
  EV_WAKE_TAKEN,
  EV_CONFIG_TAKEN,
  EV_SUB_WAKE,
  EV_QUEUE_WAKE,
  EV_NOTICE,
  EV_FILL,
  EV_SENT,
  EV_CREDIT,
  EV_HANDSHAKE,
  EV_TABLE,
  EV_PORT_FIELD,
  EV_PENDING,
  EV_PENDING_END,
  EV_CLAMP,
  EV_APPEND
};

/* Decision record fields */
#define REC_TAG(r)    ((int)((r)->low & 0x7F))
#define REC_PORT(r)   ((int)(((r)->low >> 7) & 0x3))
#define REC_PRIO(r)   ((int)(((r)->low >> 9) & 0x1))
#define REC_GROUP(r)  ((int)(((r)->low >> 10) & 0x1FF))
#define REC_SUB(r)    ((int)(((r)->low >> 19) & 0x3FFF))
#define REC_QUEUE(r)  ((int)(((r)->low >> 33) & 0xFFFF))
#define REC_LEN(r)    ((int)(((r)->low >> 49) & 0x3FFF))
#define REC_DEBIT(r)  ((int)((((r)->low >> 63) | ((r)->high << 1)) & 0x7FFF))
#define REC_CFLAG(r)  ((int)(((r)->high >> 14) & 0x7))
#define REC_GBAND(r)  ((int)(((r)->high >> 17) & 0x3))
#define REC_SBAND(r)  ((int)(((r)->high >> 19) & 0x3))
#define REC_QBAND(r)  ((int)(((r)->high >> 21) & 0x3))

/* ----------------------------------------------------------------------------
 * State
 * ------------------------------------------------------------------------- */
typedef struct {
  int64_t cycle;
  uint64_t seq;
  int     kind;
  int     a, b, c, d;
  int64_t value[6];
  uint32_t entry[4];
} event_t;

typedef struct {
  int64_t peak, committed, flight;
  int     count;
  int64_t deficit;
  int     fresh;
  int     weight;
  int     cached, uncached;
  int     first, last;      /* backlog lengths, oldest first */
  int     sent;
  int64_t moved;
} queue_t;

typedef struct {
  int64_t peak, committed, flight;
  int     count;
  int64_t deficit;
  int     fresh;
  int     weight, group, prio, adjust;
  int     member[LIST_COUNT];
  int     next[LIST_COUNT];
  int     prev[LIST_COUNT];
  int     cp, xp;
  int64_t arrivals[2], departures[2];
  int64_t moved;
} sub_t;

typedef struct {
  int64_t peak, committed, flight;
  int     count;
  int64_t deficit;
  int     fresh;
  int     weight, port;
  int     head[LIST_COUNT], tail[LIST_COUNT], size[LIST_COUNT];
  int     owed;             /* rounds owed, O */
  int     owed_raise;       /* raise of O by the update applied in owed_cycle */
  int64_t owed_cycle;
  int64_t returned;
  int64_t updated;
  int64_t rotated;          /* record of the last update that rotated */
  int64_t path_pick[2];     /* last two checks that picked the group */
  int64_t path_return;      /* last cycle a return was applied to it */
  int64_t path_wake;        /* last cycle a wake-up of it was taken */
  int64_t path_drop;        /* last return that took its margin below zero */
  int64_t path_edit[3];     /* last edit of each kind (rotate, remove, move) */
  int     path_emptied;     /* the last removal emptied its list */
  int     head_bank[LIST_COUNT];      /* the second append wrote the head last */
  int     tail_bank[LIST_COUNT];      /* the second append wrote the tail last */
  int64_t first_join[LIST_COUNT];     /* last cycle of a first append */
} group_t;

typedef struct {
  int     valid;
  int     queue, sub, group, port, prio, debit;
  int     have_range;
  disc_headroom_t range;
} tag_t;

typedef struct {
  int     sub;
  int64_t pushed;
  int     ahead;        /* activations ahead of it in its queue */
  int64_t skipped;      /* uncounted services before its wait starts */
} activation_t;

typedef struct {
  activation_t *item;
  int           head, count, size;
} aqueue_t;

typedef struct {
  int      valid, spent;
  uint64_t low, high;
} record_t;

/* One decision on its way through the stages */
typedef struct {
  int64_t  t;
  int      live;        /* the design reported a record */
  int      failed;      /* a mismatch was reported */
  int      predicted;   /* the port select found a candidate for an unused slot */
  int      port, prio, group, band;
  int      alt_port, alt_prio, alt_group, alt_band;
  int      took_alt;    /* the record holds the alternate candidate */
  int      primary_group, primary_band;
  int      picked;      /* passed the group check and took a credit */
  int      list, sub;
  int      alone;       /* the head is the only member of the excess list */
  int      alone_port[NUM_PORTS];   /* one excess-band group and none owing on the port */
  int      rd_seen[NUM_PORTS];      /* RD as the port select read it */
  int      group_alone; /* the candidate is the only excess-band group of its port */
  int      moved, debit;
  int      committed_group;
  int      clamp_sub, clamp_queue;   /* nodes of the pending write at the head read */
  record_t record;
} decision_t;

/* Write of a node's rates or bursts between its table request and its
 * configuration return */
typedef struct {
  int     valid;
  int     level, node;
  int     limited;      /* new peak rate limited, so B applies */
  int     zero;         /* new committed rate zero */
  int64_t burst;        /* B, bytes */
  int64_t start;        /* A + 1 */
  int64_t read_end;     /* first cycle of a head read that is not clamped */
  int64_t take_end;     /* first cycle of a taken return that is not clamped */
} pending_t;

typedef struct {
  int len;
  int next;
} length_t;

static struct {
  int       subscribers, queues_per_sub, queues;
  int       check, verbose;
  queue_t  *queue;
  sub_t    *sub;
  group_t   group[NUM_GROUPS];
  int       credit[NUM_PORTS][2];
  int       rp[NUM_PORTS], rc[NUM_PORTS], rd[NUM_PORTS];
  int       pp, pn;
  int       pick_pass, pick_pass_port, pick_pass_from, pick_pass_to;   /* applied next cycle */
  int64_t   check_cycle;                /* last check that picked, its port, group and band */
  int       check_port, check_group, check_band;
  int       idle_pass;                                                  /* applied next cycle */
  int       idle_group[NUM_GROUPS];     /* on a port of the idle pass as its port select read it */
  tag_t     tag[NUM_TAGS];
  pending_t pending;
  int       clamp_sub, clamp_queue;    /* clamped nodes of the subscriber level */

  event_t **heap;
  int       heap_count, heap_size;
  uint64_t  seq;

  length_t *length;
  int       length_free, length_size;

  int      *fill_queue;
  int64_t  *fill_ready;
  int       fill_head, fill_count, fill_size;
  int64_t   notice_arrived[RING];
  int       notice_class[RING];
  int       append_reads[8];            /* cycles in a row with a read, per class */
  int64_t   scrub_held;
  int       chain_queue[NUM_CHAINS];

  int64_t   budget[NUM_PORTS];          /* bytes with 8 fraction bits */
  int64_t   normal_flight[NUM_PORTS];
  int64_t   handshake_debit[NUM_PORTS];
  int64_t   ahead[RING][NUM_PORTS];     /* budget ahead less debits in flight */
  int64_t   flight_seen[RING][NUM_PORTS];
  int64_t   ahead_seen[RING][NUM_PORTS];
  int64_t   ahead_seen_cycle[RING];

  aqueue_t  act[AQ_COUNT];
  int       ra, ex;
  int       buffer[LIST_COUNT];             /* link buffer of each list kind */
  int       edit_writes[LIST_COUNT];        /* link writes of this cycle's edit */
  int       append_writes[2][LIST_COUNT];   /* link writes of this cycle's appends */
  int       withheld_last;
  int64_t   uncounted;                      /* withheld services after another */
  int       withheld, buffered, over_bound;
  int       wait_worst[AQ_COUNT], wait_bound[AQ_COUNT], wait_slack[AQ_COUNT];
  int       served[AQ_COUNT];
  int       expect_sub[2], expect_bits[2], expect_queue[2];
  int64_t   expect_cycle;
  int64_t   table_done;

  disc_headroom_t *results;
  int       result_head, result_count, result_size;
  int64_t   last_taken;

  record_t  records[RING];
  decision_t decisions[RING];
  int64_t   processed;

  int       exact, window, wrong, spent, unused;
  int       reported;
  int       cover[DISC_COVER_COUNT];
  int       turns[DISC_UNLINK - DISC_REPEAT_PICK + 1];
  int       path[PATH_COUNT];
  int       clamped[4];
} d;

/* ----------------------------------------------------------------------------
 * Reporting
 * ------------------------------------------------------------------------- */
static void describe(const decision_t *x) {
  const record_t *r = &x->record;
  printf("MODEL:   record @%lld: %s port %d prio %d group %d gband %d sub %d sband %d queue %d "
         "qband %d len %d debit %d cflag %d\n",
         (long long)x->t, r->spent ? "spent" : "moved", REC_PORT(r), REC_PRIO(r), REC_GROUP(r),
         REC_GBAND(r), REC_SUB(r), REC_SBAND(r), REC_QUEUE(r), REC_QBAND(r), REC_LEN(r),
         REC_DEBIT(r), REC_CFLAG(r));
}

static void mismatch(decision_t *x, const char *format, int expect, int seen) {
  if (x->failed) return;
  x->failed = 1;
  if (d.wrong < 40) {
    printf("MODEL ERROR @%lld: discipline: ", (long long)x->t);
    printf(format, expect, seen);
    printf("\n");
    describe(x);
    fflush(stdout);
  }
}

static int state_errors;

static void state_error(int64_t cycle, const char *format, int a, int b, int c) {
  state_errors++;
  if (state_errors <= 40) {
    printf("MODEL ERROR @%lld: scheduler state: ", (long long)cycle);
    printf(format, a, b, c);
    printf("\n");
    fflush(stdout);
  }
}

/* ----------------------------------------------------------------------------
 * Forwarding paths reached
 * ------------------------------------------------------------------------- */
enum { EDIT_ROTATE = 0, EDIT_REMOVE, EDIT_MOVE };

static int64_t path_now;

/* Checks are phase 1 cycles, and returns, wake-ups and appends phase 0. A
 * tight return leaves the group's margin below zero by less than the hold
 * of the pick it meets, so that hold decides the group's band. */
static void path_pick(group_t *g, int64_t cycle, int64_t margin) {
  if (g->path_pick[0] == cycle - 2) {
    d.path[PATH_BACK_TO_BACK]++;
    if (g->path_return == cycle - 1) {
      d.path[PATH_BACK_TO_BACK_RELEASE]++;
      if (margin < LARGEST_DEBIT) d.path[PATH_BACK_TO_BACK_TIGHT]++;
    }
  }
  if (g->path_return == cycle - 1) d.path[PATH_RELEASE_THEN_CHECK]++;

  /* The edit of the decision one slot ahead, made in this cycle */
  if (g->path_edit[EDIT_ROTATE] == cycle) d.path[PATH_REPEAT_ROTATE]++;
  if (g->path_edit[EDIT_REMOVE] == cycle) d.path[PATH_REPEAT_REMOVE]++;
  if (g->path_edit[EDIT_REMOVE] == cycle && g->path_emptied) d.path[PATH_REPEAT_EMPTIED]++;
  if (g->path_edit[EDIT_MOVE] == cycle) d.path[PATH_REPEAT_MOVE]++;
  for (int l = 0; l < LIST_COUNT; l++)
    if (g->size[l] > 0 && (g->head_bank[l] || g->tail_bank[l])) {
      d.path[PATH_CHECK_SECOND_BANK]++;
      break;
    }
  g->path_pick[1] = g->path_pick[0];
  g->path_pick[0] = cycle;
}

static void path_release(group_t *g, int64_t cycle, int64_t margin, int64_t lift) {
  if (g->path_pick[0] == cycle - 1) {
    d.path[PATH_RELEASE_PICK]++;
    if (margin + lift < 0 && margin + lift + LARGEST_DEBIT >= 0) d.path[PATH_RELEASE_PICK_TIGHT]++;
  }
  if (margin >= 0 && margin + lift < 0) g->path_drop = cycle;
  if (g->path_pick[0] == cycle - 3 || g->path_pick[1] == cycle - 3) {
    const decision_t *x = &d.decisions[cycle % RING];
    d.path[PATH_RELEASE_OUTCOME]++;
    if (x->t == cycle && x->picked && x->moved && &d.group[x->group] == g) {
      d.path[PATH_RELEASE_LATE_DEBIT]++;
      if (g->path_drop == cycle) d.path[PATH_LATE_RELEASE_DROP]++;
    }
  }
  if (g->path_return == cycle - 2) d.path[PATH_RELEASE_AFTER_RELEASE]++;
  if (g->path_wake == cycle - 2) d.path[PATH_WAKE_BEFORE_RELEASE]++;
  if (g->path_wake >= cycle - 8 && g->path_wake < cycle) d.path[PATH_WAKE_NEAR_RELEASE]++;
  g->path_return = cycle;
}

/* List edit of a subscriber level, with the list's size before it */
static void path_edit_made(group_t *g, int list, int kind, int size) {
  g->path_edit[kind] = path_now;
  if (kind == EDIT_REMOVE) g->path_emptied = size == 1;
  if (kind == EDIT_ROTATE && size > 1) g->head_bank[list] = g->tail_bank[list] = 0;
  if (kind == EDIT_REMOVE && size > 1) g->head_bank[list] = 0;
  if (kind == EDIT_MOVE) {
    g->tail_bank[list] = 0;
    if (size == 0) g->head_bank[list] = 0;
  }
}

static void path_head_read(const group_t *g, int list) {
  if (g->size[list] > 0 && g->head_bank[list]) d.path[PATH_HEAD_FROM_SECOND_BANK]++;
}

/* One append of the first (which 0) or second activation, before it joins */
static void path_join(int group, int list, int which) {
  group_t          *g = &d.group[group];
  const decision_t *head = &d.decisions[(path_now + 2) % RING];
  int               size = g->size[list];
  if (size > 0 && g->tail_bank[list]) d.path[PATH_TAIL_FROM_SECOND_BANK]++;
  if (head->t == path_now + 2 && head->live && head->picked && head->group == group) {
    if (head->list == list) {
      d.path[PATH_HEAD_READ_SAME_LIST]++;
      if (size == 1) d.path[PATH_SUCCESSOR_APPEND]++;
    } else {
      d.path[PATH_HEAD_READ_OTHER_LIST]++;
    }
  }
  if (which == 0) {
    g->first_join[list] = path_now;
    g->tail_bank[list] = 0;
    if (size == 0) g->head_bank[list] = 0;
  } else if (g->first_join[list] != path_now) {
    g->tail_bank[list] = 1;
    if (size == 0) g->head_bank[list] = 1;
  }
}

static void path_wake(group_t *g, int64_t cycle, int committed) {
  if (g->path_return == cycle) {
    if (committed) d.path[PATH_WAKE_RELEASE_COMMITTED]++;
    else {
      d.path[PATH_WAKE_RELEASE_PEAK]++;
      if (g->count == 0) d.path[PATH_WAKE_RELEASE_IDLE]++;
    }
  } else if (g->path_return == cycle - 2) {
    d.path[PATH_WAKE_AFTER_RELEASE]++;
  }
  if (g->path_return >= cycle - 8 && g->path_return < cycle) d.path[PATH_WAKE_NEAR_RELEASE]++;
  g->path_wake = cycle;
}

static void path_appends(int64_t cycle, const int *bits, const int *sub) {
  const decision_t *head;
  int group, shared;
  if (!bits[0] || !bits[1] || sub[0] == sub[1]) return;
  if (sub[0] < 0 || sub[0] >= d.subscribers || sub[1] < 0 || sub[1] >= d.subscribers) return;
  group = d.sub[sub[0]].group;
  if (d.sub[sub[1]].group != group) return;
  shared = bits[0] & bits[1];
  if (shared) {
    d.path[PATH_APPENDS_SAME_LIST]++;
    for (int l = 0; l < LIST_COUNT; l++)
      if (((shared >> l) & 1) && d.group[group].size[l] == 0) {
        d.path[PATH_APPENDS_SAME_EMPTY]++;
        break;
      }
  }
  if (bits[0] != bits[1]) d.path[PATH_APPENDS_OTHER_LIST]++;
  head = &d.decisions[(cycle + 2) % RING];
  if (head->t == cycle + 2 && head->live && head->picked && head->group == group)
    d.path[PATH_APPENDS_HEAD_READ]++;
}

/* ----------------------------------------------------------------------------
 * Timed updates
 * ------------------------------------------------------------------------- */
static int event_less(const event_t *a, const event_t *b) {
  if (a->cycle != b->cycle) return a->cycle < b->cycle;
  if (a->kind != b->kind) return a->kind < b->kind;
  return a->seq < b->seq;
}

static event_t *schedule(int64_t cycle, int kind) {
  event_t *event = (event_t *)calloc(1, sizeof(event_t));
  int      i;
  event->cycle = cycle;
  event->kind = kind;
  event->seq = d.seq++;
  if (d.heap_count == d.heap_size) {
    d.heap_size = d.heap_size ? 2 * d.heap_size : 1024;
    d.heap = (event_t **)realloc(d.heap, sizeof(event_t *) * d.heap_size);
  }
  i = d.heap_count++;
  d.heap[i] = event;
  while (i > 0 && event_less(d.heap[i], d.heap[(i - 1) / 2])) {
    event_t *swap = d.heap[i];
    d.heap[i] = d.heap[(i - 1) / 2];
    d.heap[(i - 1) / 2] = swap;
    i = (i - 1) / 2;
  }
  return event;
}

static event_t *next_event(int64_t cycle, int last_kind) {
  event_t *top;
  int      i = 0;
  if (d.heap_count == 0) return NULL;
  top = d.heap[0];
  if (top->cycle > cycle || top->kind > last_kind) return NULL;
  d.heap[0] = d.heap[--d.heap_count];
  for (;;) {
    int least = i, left = 2 * i + 1, right = 2 * i + 2;
    if (left < d.heap_count && event_less(d.heap[left], d.heap[least])) least = left;
    if (right < d.heap_count && event_less(d.heap[right], d.heap[least])) least = right;
    if (least == i) break;
    {
      event_t *swap = d.heap[i];
      d.heap[i] = d.heap[least];
      d.heap[least] = swap;
    }
    i = least;
  }
  return top;
}

/* ----------------------------------------------------------------------------
 * Backlog lengths
 * ------------------------------------------------------------------------- */
static void length_push(queue_t *q, int len) {
  int index;
  if (d.length_free < 0) {
    int size = d.length_size ? 2 * d.length_size : 8192;
    d.length = (length_t *)realloc(d.length, sizeof(length_t) * size);
    for (int i = d.length_size; i < size; i++) d.length[i].next = i + 1 < size ? i + 1 : -1;
    d.length_free = d.length_size;
    d.length_size = size;
  }
  index = d.length_free;
  d.length_free = d.length[index].next;
  d.length[index].len = len;
  d.length[index].next = -1;
  if (q->last >= 0) d.length[q->last].next = index;
  else q->first = index;
  q->last = index;
}

static int length_pop(queue_t *q) {
  int index = q->first, len;
  if (index < 0) return -1;
  len = d.length[index].len;
  q->first = d.length[index].next;
  if (q->first < 0) q->last = -1;
  d.length[index].next = d.length_free;
  d.length_free = index;
  return len;
}

/* ----------------------------------------------------------------------------
 * Nodes
 * ------------------------------------------------------------------------- */
static int64_t clamp_peak(int64_t peak) {
  return d.pending.limited && peak > d.pending.burst ? d.pending.burst : peak;
}

static int64_t margin_queue(int q) {
  int64_t peak = q == d.clamp_queue ? clamp_peak(d.queue[q].peak) : d.queue[q].peak;
  return peak - d.queue[q].flight;
}

static int64_t margin_sub(int s) {
  int64_t peak = s == d.clamp_sub ? clamp_peak(d.sub[s].peak) : d.sub[s].peak;
  return peak - d.sub[s].flight;
}

static int64_t committed_queue(int q) {
  return q == d.clamp_queue && d.pending.zero ? -1 : d.queue[q].committed;
}

static int64_t committed_sub(int s) {
  return s == d.clamp_sub && d.pending.zero ? -1 : d.sub[s].committed;
}
static int64_t margin_group(int g) { return d.group[g].peak - d.group[g].flight; }

static int     backlog(int q) { return d.queue[q].cached + d.queue[q].uncached; }
static int     class_of(int q) { return q % d.queues_per_sub; }
static int     sub_of(int q) { return q / d.queues_per_sub; }
static int     weight1(int weight) { return weight ? weight : 1; }

static int64_t quantum(int weight, int port) {
  return (int64_t)weight1(weight) * etm_cfg_quantum(port);
}

static int on_port(int g, int port) {
  if (etm_cfg_mode_100g()) return port == 0;
  return d.group[g].port == port;
}

static int normal_class(int s, int k) { return !(k == 0 && d.sub[s].prio); }

static int normal_backlog(int s) {
  sub_t *n = &d.sub[s];
  if (n->arrivals[1] != n->departures[1]) return 1;
  return !n->prio && n->arrivals[0] != n->departures[0];
}

/* ----------------------------------------------------------------------------
 * Subscriber lists of a group
 * ------------------------------------------------------------------------- */
static void list_append(int s, int list) {
  sub_t   *n = &d.sub[s];
  group_t *g = &d.group[n->group];
  if (n->member[list]) return;
  n->member[list] = 1;
  n->next[list] = -1;
  n->prev[list] = g->tail[list];
  if (g->tail[list] >= 0) d.sub[g->tail[list]].next[list] = s;
  else g->head[list] = s;
  g->tail[list] = s;
  g->size[list]++;
}

static void list_remove(int s, int list) {
  sub_t   *n = &d.sub[s];
  group_t *g = &d.group[n->group];
  if (!n->member[list]) return;
  if (n->prev[list] >= 0) d.sub[n->prev[list]].next[list] = n->next[list];
  else g->head[list] = n->next[list];
  if (n->next[list] >= 0) d.sub[n->next[list]].prev[list] = n->prev[list];
  else g->tail[list] = n->prev[list];
  n->member[list] = 0;
  g->size[list]--;
}

static void list_rotate(int s, int list) {
  list_remove(s, list);
  list_append(s, list);
}

/* Pick edits that write a link of their list kind */
static void edit_rotate(int s, int list) {
  group_t *g = &d.group[d.sub[s].group];
  if (g->size[list] > 1) d.edit_writes[list] = 1;
  path_edit_made(g, list, EDIT_ROTATE, g->size[list]);
  list_rotate(s, list);
}

static void edit_move(int s, int list) {
  group_t *g = &d.group[d.sub[s].group];
  if (d.sub[s].member[list]) return;
  if (g->size[list] > 0) d.edit_writes[list] = 1;
  path_edit_made(g, list, EDIT_MOVE, g->size[list]);
  list_append(s, list);
}

static void edit_remove(int s, int list) {
  group_t *g = &d.group[d.sub[s].group];
  if (d.sub[s].member[list]) path_edit_made(g, list, EDIT_REMOVE, g->size[list]);
  list_remove(s, list);
}

/* A removed normal head leaves the other normal list too, wherever it stands */
static void edit_unlink(int s, int list) {
  sub_t *n = &d.sub[s];
  if (!n->member[list]) return;
  if (n->prev[list] >= 0 && n->next[list] >= 0) d.edit_writes[list] = 1;
  d.turns[DISC_UNLINK - DISC_REPEAT_PICK]++;
  list_remove(s, list);
}

/* ----------------------------------------------------------------------------
 * Activations
 *
 * Every rule of the activation path is kept in this section: the push cycle
 * of each source, the source filter, the express choice, the repeated push,
 * the service order, the table slot and the appends of a served activation.
 * ------------------------------------------------------------------------- */
enum { SOURCE_NOTICE_CLASS0 = 0, SOURCE_NOTICE, SOURCE_RELEASE, SOURCE_QUEUE_WAKE,
       SOURCE_SUB_WAKE, SOURCE_FILL };

/* Push cycle after the cycle in which the source's update is applied */
static const int source_delay[] = {1, 1, 0, 0, 0, 1};

/* Own queue of each source */
static const int source_queue[] = {AQ_CLASS0, AQ_NOTICE, AQ_RELEASE, AQ_QUEUE_WAKE, AQ_SUB_WAKE,
                                   AQ_FILL};

#define PUSHES_PER_CYCLE 8
#define EXPRESS_NOTICES  8
#define EXPRESS_WAITING  4

/* An activation on its way to its queue, with the state of S(X) that the
 * filter and the express choice read */
typedef struct {
  int     source, sub;
  int     committed;    /* committed subscriber wake-up */
  int     prio;
  int64_t margin, headroom;
  int     backlog_prio, backlog_normal;
} push_t;

/* Activations of the push cycle being stepped */
static struct {
  push_t item[PUSHES_PER_CYCLE];
  int    count;
} pushes;

/* Releases filtered in their filter cycle Y, pushed in Y + 1 */
static struct {
  int64_t cycle;
  push_t  item[PUSHES_PER_CYCLE];
  int     count;
} filtered;

/* Activations waiting for their push cycle */
static struct {
  int64_t cycle[RING];
  push_t  item[RING][PUSHES_PER_CYCLE];
  int     count[RING];
} pending;

/* A queue or subscriber wake-up event that carries a configuration return */
#define WAKE_CONFIG 2

/* Subscriber wake-ups applied in the next cycle, whose filter reads S(W + 1) */
static struct {
  event_t *event[PUSHES_PER_CYCLE];
  int      count;
} wakes;

static void aq_push(int which, int s, int64_t cycle) {
  aqueue_t     *q = &d.act[which];
  activation_t *item;
  if (q->count > 0 && q->item[(q->head + q->count - 1) % q->size].sub == s) return;
  if (q->count == q->size) {
    int           size = q->size ? 2 * q->size : 64;
    activation_t *item = (activation_t *)malloc(sizeof(activation_t) * size);
    for (int i = 0; i < q->count; i++) item[i] = q->item[(q->head + i) % q->size];
    free(q->item);
    q->item = item;
    q->head = 0;
    q->size = size;
  }
  item = &q->item[(q->head + q->count) % q->size];
  item->sub = s;
  item->pushed = cycle;
  item->ahead = q->count;
  item->skipped = d.uncounted;
  q->count++;
}

/* Subscriber state that the filter and the express choice read, as it stands now */
static void read_state(push_t *p) {
  sub_t *n = &d.sub[p->sub];
  p->prio = n->prio;
  p->margin = margin_sub(p->sub);
  p->headroom = n->committed;
  p->backlog_prio = n->arrivals[0] != n->departures[0];
  p->backlog_normal = normal_backlog(p->sub);
}

static void gather_push(int64_t cycle, const push_t *p) {
  if (pushes.count == PUSHES_PER_CYCLE) {
    state_error(cycle, "more than %d activation pushes in one cycle%d%d", PUSHES_PER_CYCLE, 0, 0);
    return;
  }
  pushes.item[pushes.count++] = *p;
}

/* Called by the update that causes an activation, in the cycle it is
 * applied. A release is read here, with the margin and C_h it leaves and
 * the backlog of the start of the cycle, because the headroom return is
 * the first update of its cycle. */
static void activate(int source, int s, int64_t cycle) {
  int64_t push = cycle + source_delay[source];
  int     slot = (int)(push % RING), i;
  push_t  p;
  memset(&p, 0, sizeof(p));
  p.source = source;
  p.sub = s;
  if (source_delay[source] == 0) {
    read_state(&p);
    gather_push(cycle, &p);
    return;
  }
  if (pending.cycle[slot] != push) {
    pending.cycle[slot] = push;
    pending.count[slot] = 0;
  }
  i = pending.count[slot];
  if (i == PUSHES_PER_CYCLE) {
    state_error(cycle, "more than %d activations for one push cycle%d%d", PUSHES_PER_CYCLE, 0, 0);
    return;
  }
  pending.item[slot][i] = p;
  pending.count[slot]++;
}

/* Start of the push cycle X: the activations delayed to X and the
 * subscriber wake-ups applied in X read S(X) before any update of X. A
 * configuration return counts its own P_h against the debit sum of S(X) and
 * is filtered on its own C_h. */
static void read_pushes(int64_t cycle) {
  int slot = (int)(cycle % RING);
  for (int i = 0; i < wakes.count; i++) {
    event_t *e = wakes.event[i];
    sub_t   *n = &d.sub[e->b];
    int      config = e->d == WAKE_CONFIG;
    e->value[2] = config ? e->value[0] - n->flight : margin_sub(e->b);
    e->value[3] = config ? e->value[1] : n->committed;
    e->value[4] = n->prio;
  }
  wakes.count = 0;
  if (pending.cycle[slot] != cycle) return;
  for (int i = 0; i < pending.count[slot]; i++) {
    read_state(&pending.item[slot][i]);
    gather_push(cycle, &pending.item[slot][i]);
  }
  pending.count[slot] = 0;
  pending.cycle[slot] = -1;
}

/* Source filter. Every field comes from S(X) except the membership, which is
 * taken as cycle X leaves it, after its pick edit or its appends. */
static int filter_keeps(const push_t *p) {
  sub_t *n = &d.sub[p->sub];
  int    normal_member = n->member[LIST_COMMITTED] || n->member[LIST_EXCESS];
  switch (p->source) {
    case SOURCE_NOTICE_CLASS0:
      return p->prio ? !n->member[LIST_PRIO] : !normal_member;
    case SOURCE_NOTICE:
      return !normal_member;
    case SOURCE_RELEASE:
      if (p->margin < 0) return 0;
      if (p->prio && p->backlog_prio && !n->member[LIST_PRIO]) return 1;
      if (!p->backlog_normal) return 0;
      return !n->member[p->headroom >= 0 ? LIST_COMMITTED : LIST_EXCESS];
    case SOURCE_SUB_WAKE:
      if (p->committed) return p->margin >= 0 && !n->member[LIST_COMMITTED];
      return !(n->member[p->headroom >= 0 ? LIST_COMMITTED : LIST_EXCESS] &&
               (n->member[LIST_PRIO] || !p->prio));
    default:
      return 1;
  }
}

/* Express choice among the pushes of one cycle: release, then subscriber
 * wake-up, then queue wake-up */
static int express_rank(int source) {
  switch (source) {
    case SOURCE_RELEASE: return 0;
    case SOURCE_SUB_WAKE: return 1;
    case SOURCE_QUEUE_WAKE: return 2;
    default: return -1;
  }
}

/* End of the cycle. The express limits are those of the push cycle, before
 * its pushes and its service. A release is filtered in Y, as Y leaves the
 * lists, and pushed in Y + 1. */
static void apply_pushes(int64_t cycle) {
  int room = d.act[AQ_CLASS0].count + d.act[AQ_NOTICE].count < EXPRESS_NOTICES &&
             d.act[AQ_EXPRESS].count < EXPRESS_WAITING;
  push_t items[2 * PUSHES_PER_CYCLE];
  int    count = 0, express = -1, held = 0;

  if (filtered.count > 0 && filtered.cycle == cycle)
    for (int i = 0; i < filtered.count; i++) items[count++] = filtered.item[i];
  filtered.count = 0;

  for (int i = 0; i < pushes.count; i++) {
    const push_t *p = &pushes.item[i];
    int           keep = filter_keeps(p);
    if (d.verbose > 1 && !keep)
      printf("MODEL @%lld: activation of subscriber %d from source %d dropped\n",
             (long long)cycle, p->sub, p->source);
    if (!keep) continue;
    if (p->source == SOURCE_RELEASE) {
      filtered.item[held++] = *p;
      continue;
    }
    items[count++] = *p;
  }
  filtered.count = held;
  filtered.cycle = cycle + 1;
  pushes.count = 0;

  for (int i = 0; i < count; i++) {
    int rank = express_rank(items[i].source);
    if (!room || !items[i].prio || rank < 0) continue;
    if (express < 0 || rank < express_rank(items[express].source)) express = i;
  }

  for (int i = 0; i < count; i++) {
    int which = i == express ? AQ_EXPRESS : source_queue[items[i].source];
    if (d.verbose > 1)
      printf("MODEL @%lld: activation of subscriber %d in queue %d\n", (long long)cycle,
             items[i].sub, which);
    aq_push(which, items[i].sub, cycle);
  }
}

/* Lists an activation of s appends to, read in the cycle it is served */
static int append_bits(int s) {
  sub_t *n = &d.sub[s];
  int    bits = 0;
  if (margin_sub(s) < 0) return 0;
  if (n->prio && n->arrivals[0] != n->departures[0] && !n->member[LIST_PRIO]) bits |= 1;
  if (n->committed >= 0 && normal_backlog(s) && !n->member[LIST_COMMITTED]) bits |= 2;
  if (n->committed < 0 && normal_backlog(s) && !n->member[LIST_EXCESS]) bits |= 4;
  return bits;
}

/* A queue holding only activations pushed in the service cycle counts as empty */
static int ready(int which, int64_t cycle) {
  aqueue_t *q = &d.act[which];
  return q->count > 0 && q->item[q->head].pushed < cycle;
}

static int wait_bound(int which, int ahead) {
  switch (which) {
    case AQ_CLASS0: return ahead + 1;
    case AQ_EXPRESS: return 4 * (ahead + 1);
    default: return 24 * (ahead + 1);
  }
}

/* Wait in slots from the first phase 1 cycle after the push up to the
 * service. Withheld services after another are not counted, except for a
 * class 0 notice. */
static void count_wait(int which, const activation_t *a, int64_t cycle) {
  int64_t start = (a->pushed & 1) ? a->pushed + 2 : a->pushed + 1;
  int64_t wait = (cycle - start) / 2 + 1;
  int     bound = wait_bound(which, a->ahead);
  if (which != AQ_CLASS0) wait -= d.uncounted - a->skipped;
  d.served[which]++;
  if (wait > d.wait_worst[which]) {
    d.wait_worst[which] = (int)wait;
    d.wait_bound[which] = bound;
  }
  if (bound - wait < d.wait_slack[which]) d.wait_slack[which] = bound - (int)wait;
  if (wait > bound) {
    d.over_bound++;
    state_error(cycle, "activation of subscriber %d from queue %d waited %d slots", a->sub, which,
                (int)wait);
    if (state_errors <= 40)
      printf("MODEL:   bound %d slots, %d ahead of it at its push in cycle %lld\n", bound,
             a->ahead, (long long)a->pushed);
  }
}

/* Takes the head of a queue as the first (0) or second (1) activation */
static void serve_from(int which, int64_t cycle, int which_served) {
  aqueue_t     *q = &d.act[which];
  activation_t *a = &q->item[q->head];
  count_wait(which, a, cycle);
  d.expect_sub[which_served] = a->sub;
  d.expect_queue[which_served] = which;
  d.expect_bits[which_served] = append_bits(a->sub);
  q->head = (q->head + 1) % q->size;
  q->count--;
}

/* First in the order class 0 notice, express, then the table order */
static const int first_order[AQ_COUNT] = {AQ_CLASS0, AQ_EXPRESS, AQ_NOTICE, AQ_RELEASE,
                                          AQ_QUEUE_WAKE, AQ_SUB_WAKE, AQ_FILL};

#define RA_QUEUES (AQ_COUNT - 1)

/* Up to two activations per slot in the phase 1 cycle. Both read the state
 * of this cycle, so neither sees the appends of the other, and a second
 * activation of the first one's subscriber appends nothing. */
static void serve_activation(int64_t cycle) {
  int table = d.table_done == cycle + 2;
  int withheld = 0, first = -1, second = -1, other = -1;

  for (int i = 0; i < 2; i++) {
    d.expect_bits[i] = 0;
    d.expect_sub[i] = -1;
    d.expect_queue[i] = -1;
  }
  d.expect_cycle = cycle + 1;

  for (int l = 0; l < LIST_COUNT; l++)
    if (d.buffer[l] && d.edit_writes[l]) withheld = 1;
  if (withheld) {
    d.withheld++;
    if (d.withheld_last) d.uncounted++;
  }
  if (table) {
    int notices = d.act[AQ_CLASS0].count + d.act[AQ_NOTICE].count;
    if (d.withheld_last)
      state_error(cycle, "table access served in the slot after a withheld service%d%d%d", 0, 0, 0);
    if (notices >= 16)
      state_error(cycle, "table access served while %d notice activations wait%d%d", notices, 0, 0);
  }

  for (int i = 0; i < AQ_COUNT && first < 0; i++)
    if (ready(first_order[i], cycle)) first = first_order[i];
  if (withheld && first != AQ_CLASS0 && first != AQ_NOTICE) first = -1;

  if (table) {
    if (first >= 0) serve_from(first, cycle, 1);
  } else {
    if (first >= 0) serve_from(first, cycle, 0);
    if (!withheld) {
      for (int i = 0; i < RA_QUEUES && other < 0; i++) {
        int which = AQ_CLASS0 + (d.ra - AQ_CLASS0 + i) % RA_QUEUES;
        if (which != first && ready(which, cycle)) other = which;
      }
      if (first != AQ_EXPRESS && ready(AQ_EXPRESS, cycle) && (!d.ex || other < 0))
        second = AQ_EXPRESS;
      else
        second = other;
      if (second >= 0) {
        serve_from(second, cycle, 1);
        d.ex = second == AQ_EXPRESS;
        if (!d.ex) d.ra = AQ_CLASS0 + (second - AQ_CLASS0 + 1) % RA_QUEUES;
      }
    }
  }
  d.withheld_last = withheld;
  if (d.expect_sub[1] >= 0 && d.expect_sub[1] == d.expect_sub[0]) d.expect_bits[1] = 0;

  /* Waits of this cycle's pushes start after this service */
  for (int which = 0; which < AQ_COUNT; which++) {
    aqueue_t *q = &d.act[which];
    for (int i = q->count - 1; i >= 0; i--) {
      activation_t *a = &q->item[(q->head + i) % q->size];
      if (a->pushed != cycle) break;
      a->skipped = d.uncounted;
    }
  }

  /* A buffer is written in a cycle without another link write of its kind */
  for (int l = 0; l < LIST_COUNT; l++)
    if (!d.edit_writes[l]) d.buffer[l] = 0;

  if (d.verbose > 1) {
    if (withheld) printf("MODEL @%lld: service withheld\n", (long long)cycle);
    for (int i = 0; i < 2; i++)
      if (d.expect_sub[i] >= 0)
        printf("MODEL @%lld: serves activation of subscriber %d from queue %d, appends %d\n",
               (long long)cycle, d.expect_sub[i], d.expect_queue[i], d.expect_bits[i]);
  }
}

static void apply_appends(int bits, int s, int which) {
  group_t *g = &d.group[d.sub[s].group];
  for (int l = 0; l < LIST_COUNT; l++)
    if ((bits >> l) & 1) path_join(d.sub[s].group, l, which);
  for (int l = 0; l < LIST_COUNT; l++)
    if (((bits >> l) & 1) && g->size[l] > 0) {
      d.cover[COVER_APPEND_BEHIND]++;
      d.append_writes[which][l] = 1;
    }
  if (bits & 1) list_append(s, LIST_PRIO);
  if (bits & 2) list_append(s, LIST_COMMITTED);
  if (bits & 4) list_append(s, LIST_EXCESS);
}

static void show_sub(int s) {
  sub_t *n = &d.sub[s];
  printf("MODEL:   subscriber %d: margin %lld C_h %lld members %d%d%d arrivals %lld/%lld "
         "departures %lld/%lld\n", s, (long long)margin_sub(s), (long long)n->committed,
         n->member[0], n->member[1], n->member[2], (long long)n->arrivals[0],
         (long long)n->arrivals[1], (long long)n->departures[0], (long long)n->departures[1]);
}

/* Appends seen in this cycle against the two activations served one cycle
 * before. Where both join one list, the first is placed ahead. */
static void check_appends(int64_t cycle, const int *bits, const int *sub) {
  for (int i = 0; i < 2; i++) {
    if (d.verbose > 1 && bits[i])
      printf("MODEL @%lld: appends %d of subscriber %d to group %d\n", (long long)cycle, bits[i],
             sub[i], d.sub[sub[i]].group);
    if (bits[i] == d.expect_bits[i] && (bits[i] == 0 || sub[i] == d.expect_sub[i])) continue;
    state_error(cycle, "appends %d of subscriber %d where the activation queues give %d", bits[i],
                sub[i], d.expect_bits[i]);
    if (state_errors > 40) continue;
    printf("MODEL:   %s activation of the slot", i ? "second" : "first");
    if (d.expect_sub[i] >= 0)
      printf(", expected subscriber %d from queue %d", d.expect_sub[i], d.expect_queue[i]);
    printf("\n");
    if (bits[i] && sub[i] >= 0) show_sub(sub[i]);
    if (d.expect_sub[i] >= 0 && d.expect_sub[i] != sub[i]) show_sub(d.expect_sub[i]);
    for (int which = 0; which < AQ_COUNT; which++)
      if (d.act[which].count) printf("MODEL:   activation queue %d holds %d\n", which,
                                     d.act[which].count);
  }
  path_appends(cycle, bits, sub);
  for (int i = 0; i < 2; i++)
    if (bits[i]) apply_appends(bits[i], sub[i], i);
  if (bits[0] && bits[1]) d.cover[COVER_TWO_APPENDS]++;
  for (int i = 0; i < 2; i++) {
    d.expect_bits[i] = 0;
    d.expect_sub[i] = -1;
  }
  d.expect_cycle = -1;
}

/* ----------------------------------------------------------------------------
 * Set-up
 * ------------------------------------------------------------------------- */
void disc_init(int subscribers, int queues_per_sub) {
  d.subscribers = subscribers;
  d.queues_per_sub = queues_per_sub;
  d.queues = subscribers * queues_per_sub;
  d.check = 1;
  d.exact = d.window = d.wrong = d.spent = d.unused = 0;
  memset(d.turns, 0, sizeof(d.turns));
  memset(d.clamped, 0, sizeof(d.clamped));
  d.withheld = d.buffered = d.over_bound = 0;
  for (int i = 0; i < AQ_COUNT; i++) {
    d.wait_worst[i] = d.wait_bound[i] = d.served[i] = 0;
    d.wait_slack[i] = 1 << 30;
  }
  memset(d.cover, 0, sizeof(d.cover));
  state_errors = 0;
  d.reported = 0;
  free(d.queue);
  free(d.sub);
  d.queue = (queue_t *)calloc(d.queues, sizeof(queue_t));
  d.sub = (sub_t *)calloc(subscribers, sizeof(sub_t));
  disc_reset();
}

void disc_reset(void) {
  for (int i = 0; i < d.heap_count; i++) free(d.heap[i]);
  d.heap_count = 0;
  free(d.length);
  d.length = NULL;
  d.length_size = 0;
  d.length_free = -1;
  for (int q = 0; q < d.queues; q++) {
    queue_t *n = &d.queue[q];
    memset(n, 0, sizeof(*n));
    n->committed = -1;
    n->fresh = 1;
    n->weight = 1;
    n->first = n->last = -1;
    n->moved = -1;
  }
  for (int s = 0; s < d.subscribers; s++) {
    sub_t *n = &d.sub[s];
    memset(n, 0, sizeof(*n));
    n->committed = -1;
    n->fresh = 1;
    n->weight = 1;
    n->moved = -1;
    for (int l = 0; l < LIST_COUNT; l++) n->next[l] = n->prev[l] = -1;
  }
  for (int g = 0; g < NUM_GROUPS; g++) {
    group_t *n = &d.group[g];
    memset(n, 0, sizeof(*n));
    n->committed = -1;
    n->fresh = 1;
    n->weight = 1;
    n->returned = -1;
    n->updated = -1;
    n->owed_cycle = -1;
    n->rotated = -1000;
    n->path_pick[0] = n->path_pick[1] = n->path_return = n->path_wake = -1000;
    n->path_drop = -1000;
    for (int k = 0; k < 3; k++) n->path_edit[k] = -1000;
    for (int l = 0; l < LIST_COUNT; l++) n->first_join[l] = -1000;
    for (int l = 0; l < LIST_COUNT; l++) n->head[l] = n->tail[l] = -1;
  }
  for (int p = 0; p < NUM_PORTS; p++) {
    d.credit[p][1] = PRIO_CREDITS;
    d.credit[p][0] = NORMAL_CREDITS;
    d.rp[p] = d.rc[p] = d.rd[p] = 0;
  }
  d.pp = d.pn = 0;
  d.pick_pass = 0;
  d.idle_pass = 0;
  d.check_cycle = -1;
  memset(d.tag, 0, sizeof(d.tag));
  memset(&d.pending, 0, sizeof(d.pending));
  d.clamp_sub = d.clamp_queue = -1;
  d.fill_head = d.fill_count = 0;
  for (int i = 0; i < RING; i++) {
    d.notice_arrived[i] = -1;
    d.ahead_seen_cycle[i] = -1;
    for (int p = 0; p < NUM_PORTS; p++) d.ahead[i][p] = 0;
  }
  for (int c = 0; c < NUM_CHAINS; c++) d.chain_queue[c] = -1;
  memset(d.append_reads, 0, sizeof(d.append_reads));
  d.scrub_held = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    d.budget[p] = 0;
    d.normal_flight[p] = 0;
    d.handshake_debit[p] = 0;
  }
  pushes.count = 0;
  wakes.count = 0;
  for (int i = 0; i < RING; i++) {
    pending.cycle[i] = -1;
    pending.count[i] = 0;
  }
  for (int i = 0; i < AQ_COUNT; i++) d.act[i].head = d.act[i].count = 0;
  filtered.count = 0;
  d.ra = AQ_CLASS0;
  d.ex = 0;
  d.withheld_last = 0;
  d.uncounted = 0;
  memset(d.buffer, 0, sizeof(d.buffer));
  memset(d.edit_writes, 0, sizeof(d.edit_writes));
  memset(d.append_writes, 0, sizeof(d.append_writes));
  for (int i = 0; i < 2; i++) {
    d.expect_bits[i] = 0;
    d.expect_sub[i] = -1;
    d.expect_queue[i] = -1;
  }
  d.expect_cycle = -1;
  d.table_done = -1;
  d.result_head = d.result_count = 0;
  d.last_taken = -1000;
  memset(d.records, 0, sizeof(d.records));
  memset(d.decisions, 0, sizeof(d.decisions));
  d.processed = -1;
}

void disc_set_check(int on) { d.check = on; }
void disc_set_verbose(int level) { d.verbose = level; }

int disc_count(int what) {
  switch (what) {
    case DISC_EXACT: return d.exact;
    case DISC_WINDOW: return d.window;
    case DISC_WRONG: return d.wrong + state_errors;
    case DISC_SPENT: return d.spent;
    case DISC_UNUSED: return d.unused;
    case DISC_SCRUB_HOLD: return d.scrub_held;
    case DISC_WITHHELD: return d.withheld;
    case DISC_BUFFERED: return d.buffered;
    case DISC_OVER_BOUND: return d.over_bound;
    case DISC_REPEAT_PICK:
    case DISC_ALONE_SUB:
    case DISC_ALONE_QUEUE:
    case DISC_ALONE_GROUP:
    case DISC_UNLINK: return d.turns[what - DISC_REPEAT_PICK];
    default:
      if (what >= DISC_WAIT && what < DISC_WAIT + AQ_COUNT) return d.wait_worst[what - DISC_WAIT];
      if (what >= DISC_WAIT_BOUND && what < DISC_WAIT_BOUND + AQ_COUNT)
        return d.wait_bound[what - DISC_WAIT_BOUND];
      if (what >= DISC_SLACK && what < DISC_SLACK + AQ_COUNT) return d.wait_slack[what - DISC_SLACK];
      if (what >= DISC_SERVED && what < DISC_SERVED + AQ_COUNT) return d.served[what - DISC_SERVED];
      if (what >= DISC_PATH && what < DISC_PATH + PATH_COUNT) return d.path[what - DISC_PATH];
      if (what >= DISC_CLAMP_RETURN && what <= DISC_CLAMP_READ)
        return d.clamped[what - DISC_CLAMP_RETURN];
      return what >= DISC_COVER && what < DISC_COVER + DISC_COVER_COUNT ? d.cover[what - DISC_COVER]
                                                                       : 0;
  }
}

/* ----------------------------------------------------------------------------
 * Inputs of one cycle
 * ------------------------------------------------------------------------- */
void disc_release_result(const disc_headroom_t *headroom) {
  if (d.result_count == d.result_size) {
    int size = d.result_size ? 2 * d.result_size : 64;
    disc_headroom_t *item = (disc_headroom_t *)malloc(sizeof(disc_headroom_t) * size);
    for (int i = 0; i < d.result_count; i++)
      item[i] = d.results[(d.result_head + i) % d.result_size];
    free(d.results);
    d.results = item;
    d.result_head = 0;
    d.result_size = size;
  }
  d.results[(d.result_head + d.result_count) % d.result_size] = *headroom;
  d.result_count++;
}

void disc_notice(int64_t now, int queue, int length) {
  event_t *event = schedule(now + 1, EV_NOTICE);
  event->a = queue;
  event->b = length;
  d.notice_arrived[now % RING] = now;
  d.notice_class[now % RING] = class_of(queue);
}

/* A chain belongs to the queue of its latest start request */
void disc_refill(int64_t now, int chain, int start, int queue) {
  (void)now;
  if (start && chain >= 0 && chain < NUM_CHAINS) d.chain_queue[chain] = queue;
}

/* A read counts as sent from the cycle after the store issues it */
void disc_sent(int64_t now, int chain) {
  event_t *event = schedule(now, EV_SENT);
  event->a = chain >= 0 && chain < NUM_CHAINS ? d.chain_queue[chain] : -1;
}

void disc_fill(int64_t now, int queue) {
  if (d.fill_count == d.fill_size) {
    int      size = d.fill_size ? 2 * d.fill_size : 64;
    int     *queues = (int *)malloc(sizeof(int) * size);
    int64_t *ready = (int64_t *)malloc(sizeof(int64_t) * size);
    for (int i = 0; i < d.fill_count; i++) {
      queues[i] = d.fill_queue[(d.fill_head + i) % d.fill_size];
      ready[i] = d.fill_ready[(d.fill_head + i) % d.fill_size];
    }
    free(d.fill_queue);
    free(d.fill_ready);
    d.fill_queue = queues;
    d.fill_ready = ready;
    d.fill_head = 0;
    d.fill_size = size;
  }
  d.fill_queue[(d.fill_head + d.fill_count) % d.fill_size] = queue;
  d.fill_ready[(d.fill_head + d.fill_count) % d.fill_size] = now;
  d.fill_count++;
}

/* The release follows the dequeue handshake by one cycle */
void disc_release(int64_t now, int tag, int port, int prio, int debit) {
  event_t *event = schedule(now, EV_CREDIT);
  event->a = port;
  event->b = prio;
  event->c = debit;
  event = schedule(now - 1, EV_HANDSHAKE);
  event->a = port;
  event->c = debit;
  if (d.result_count > 0) {
    d.tag[tag].range = d.results[d.result_head];
    d.tag[tag].have_range = 1;
    d.result_head = (d.result_head + 1) % d.result_size;
    d.result_count--;
  }
}

void disc_headroom(int64_t now, int tag, const int64_t value[6]) {
  tag_t   *x = &d.tag[tag];
  int64_t  taken = (now + 1) & ~1LL;
  event_t *event;
  static const char *names[6] = {"queue peak", "queue committed", "subscriber peak",
                                 "subscriber committed", "group peak", "group committed"};
  if (taken < d.last_taken + 2) taken = d.last_taken + 2;
  d.last_taken = taken;
  if (!x->valid) {
    state_error(now, "headroom for tag %d with no decision in flight%d%d", tag, 0, 0);
    return;
  }
  if (x->have_range) {
    for (int i = 0; i < 6; i++) {
      if (value[i] >= x->range.low[i] && value[i] <= x->range.high[i]) continue;
      state_errors++;
      if (state_errors <= 40)
        printf("MODEL ERROR @%lld: headroom of tag %d (queue %d): %s %lld, bucket gives %lld to "
               "%lld\n", (long long)now, tag, x->queue, names[i], (long long)value[i],
               (long long)x->range.low[i], (long long)x->range.high[i]);
    }
  }
  event = schedule(taken + 2, EV_HEADROOM);
  event->a = x->queue;
  event->b = x->sub;
  event->c = x->group;
  event->d = x->debit;
  memcpy(event->value, value, sizeof(event->value));
  x->valid = 0;
}

void disc_wake(int64_t now, int level, int node, int kind, int64_t value) {
  event_t *event;
  if (value < 0) state_error(now, "wake-up of level %d node %d with headroom %d", level, node, (int)value);
  if (etm_bucket_wake_allowed(level, node, kind, now) == 0)
    state_error(now, "wake-up of kind %d of level %d node %d taken after a release that left its "
                "bucket at or above zero", kind, level, node);

  if (level == 2) {
    event = schedule(now, EV_GROUP_WAKE);
  } else {
    event = schedule(now, EV_WAKE_TAKEN);
  }
  event->a = level;
  event->b = node;
  event->c = kind;
  event->value[0] = value;
  event->value[1] = etm_bucket_high(level, node, kind, now);
}

/* An applied wake-up is never earlier than its bucket's return to its
 * headroom, with the bucket as it stood when the wake-up was taken */
static void check_wake(const event_t *e, int64_t cycle) {
  if (e->value[0] <= e->value[1]) return;
  state_errors++;
  if (state_errors <= 40)
    printf("MODEL ERROR @%lld: %s wake-up of level %d node %d applied with headroom %lld, the "
           "bucket holds %lld bytes\n", (long long)cycle, e->c ? "committed" : "peak", e->a, e->b,
           (long long)e->value[0], (long long)e->value[1]);
}

/* A write whose new peak rate is limited or whose new committed rate is
 * zero is pending from its start, set up by an event of the cycle before */
static void schedule_pending(int64_t start, int table, int index, const uint32_t entry[4]) {
  int      peak_exponent = (entry[1] >> 11) & 0x1F;
  int      committed_exponent = (entry[1] >> 27) & 0x1F;
  uint32_t burst = entry[2] & 0xFFF;
  event_t *event;
  if (peak_exponent == 31 && committed_exponent != 0) return;
  event = schedule(start - 1, EV_PENDING);
  event->a = table;
  event->b = index;
  event->c = peak_exponent != 31;
  event->d = committed_exponent == 0;
  event->value[0] = (int64_t)(256 + (burst & 0xFF)) << ((burst >> 8) & 0xF);
}

/* A queue write starts in A, the first cycle of the scheduler's request */
void disc_request(int64_t now, int table, int write, int index, const uint32_t entry[4]) {
  if (write && table == 0) schedule_pending(now, table, index, entry);
}

/* A subscriber or group write starts in S + 1 after an access S that does
 * not refuse it, and a group takes its clamp return in that cycle */
void disc_table(int64_t now, int busy, int table, int write, int index, const uint32_t entry[4]) {
  event_t *event;
  d.table_done = now;
  if (busy || !write || table > 2) return;
  if (table > 0) schedule_pending(now - 1, table, index, entry);
  if (table == 2) {
    event = schedule(now - 1, EV_CLAMP);
    event->a = table;
    event->b = index;
  }
  event = schedule(now - 1, EV_TABLE);
  event->a = table;
  event->b = index;
  memcpy(event->entry, entry, sizeof(event->entry));
  if (table == 2) {
    event = schedule(now - 1, EV_PORT_FIELD);
    event->b = index;
    event->c = (int)(entry[0] & 3);
  }
}

/* A configuration return is taken in the first phase 0 cycle after it in
 * which no older headroom return waits, beside the headroom return of that
 * cycle, and gives the cycle T in which it is taken */
int64_t disc_config(int64_t now, int level, int node, int64_t peak, int64_t committed) {
  int64_t  taken = (now + 2) & ~1LL;
  event_t *event;
  if (taken < d.last_taken + 2) taken = d.last_taken + 2;
  event = schedule(taken, EV_CONFIG_TAKEN);
  event->a = level;
  event->b = node;
  event->value[0] = peak;
  event->value[1] = committed;
  event = schedule(taken, EV_PENDING_END);
  event->a = level;
  event->b = node;
  event->value[0] = taken + 1;
  event->value[1] = taken;
  return taken;
}

/* Budget ahead of a port as the dequeue arbiter sends it */
void disc_budget(int64_t now, int port, int64_t ahead) {
  if (port < 0 || port >= NUM_PORTS) return;
  d.ahead_seen[now % RING][port] = ahead;
  d.ahead_seen_cycle[now % RING] = now;
}

void disc_append(int64_t now, int bits, int sub, int second_bits, int second_sub) {
  event_t *event = schedule(now, EV_APPEND);
  event->a = bits;
  event->b = sub;
  event->c = second_bits;
  event->d = second_sub;
}

/* ----------------------------------------------------------------------------
 * Updates of one cycle
 * ------------------------------------------------------------------------- */
static int pending_node(int level, int node) {
  return d.pending.valid && d.pending.level == level && d.pending.node == node;
}

/* A return or wake-up of the pending group taken in cycle taken */
static int pending_take(int group, int64_t taken) {
  return pending_node(2, group) && taken >= d.pending.start && taken < d.pending.take_end;
}

static void start_pending(const event_t *e, int64_t cycle) {
  d.pending.valid = 1;
  d.pending.level = e->a;
  d.pending.node = e->b;
  d.pending.limited = e->c;
  d.pending.zero = e->d;
  d.pending.burst = e->value[0];
  d.pending.start = cycle + 1;
  d.pending.read_end = INT64_MAX;
  d.pending.take_end = INT64_MAX;
  if (d.verbose > 2)
    printf("MODEL @%lld: write of level %d node %d pending, B %lld%s\n", (long long)cycle, e->a,
           e->b, (long long)(e->c ? e->value[0] : -1), e->d ? ", committed zero" : "");
}

static void end_pending(const event_t *e) {
  if (!pending_node(e->a, e->b) || d.pending.read_end != INT64_MAX) return;
  d.pending.read_end = e->value[0];
  d.pending.take_end = e->value[1];
}

/* The clamp return of a pending group, taken in S + 1 from the state that
 * the updates of S + 1 leave, and applied as a configuration return */
static void take_clamp(const event_t *e, int64_t cycle) {
  group_t *g = &d.group[e->b];
  event_t *next;
  if (e->a != 2 || !pending_node(2, e->b) || cycle < d.pending.start ||
      cycle >= d.pending.read_end)
    return;
  next = schedule(cycle + 2, EV_GROUP_CONFIG);
  next->b = e->b;
  next->value[0] = clamp_peak(g->peak);
  next->value[1] = d.pending.zero ? -1 : g->committed;
  if (next->value[0] != g->peak || next->value[1] != g->committed) d.clamped[0]++;
  if (d.verbose > 2)
    printf("MODEL @%lld: clamp return of group %d: %lld/%lld\n", (long long)cycle, e->b,
           (long long)next->value[0], (long long)next->value[1]);
}

static void apply_headroom(const event_t *e, int64_t cycle) {
  queue_t *q = &d.queue[e->a];
  sub_t   *s = &d.sub[e->b];
  group_t *g = &d.group[e->c];
  int64_t  queue_before = margin_queue(e->a), sub_before = margin_sub(e->b);
  int64_t  committed_before = s->committed;
  int64_t  group_peak = e->value[4], group_committed = e->value[5];

  if (pending_take(e->c, cycle - 2)) {
    group_peak = clamp_peak(group_peak);
    if (d.pending.zero) group_committed = -1;
    if (group_peak != e->value[4] || group_committed != e->value[5]) d.clamped[1]++;
  }

  path_release(g, cycle, margin_group(e->c), group_peak - g->peak + e->d);
  q->peak = e->value[0];
  q->committed = e->value[1];
  q->flight -= e->d;
  q->count--;
  s->peak = e->value[2];
  s->committed = e->value[3];
  s->flight -= e->d;
  s->count--;
  g->peak = group_peak;
  g->committed = group_committed;
  g->returned = cycle;
  if (d.verbose > 2)
    printf("MODEL @%lld: headroom of queue %d sub %d group %d: %lld/%lld %lld/%lld %lld/%lld\n",
           (long long)cycle, e->a, e->b, e->c, (long long)e->value[0], (long long)e->value[1],
           (long long)e->value[2], (long long)e->value[3], (long long)e->value[4],
           (long long)e->value[5]);
  g->flight -= e->d;
  g->count--;

  if (margin_queue(e->a) >= 0 && margin_sub(e->b) >= 0 &&
      (queue_before < 0 || sub_before < 0 || (committed_before < 0 && s->committed >= 0)))
    activate(SOURCE_RELEASE, e->b, cycle);
}

/* A group's return in T + 2 is a release without a debit, dropped beside a
 * headroom return of the same group taken in T */
static void apply_group_config(const event_t *e, int64_t cycle) {
  group_t *g = &d.group[e->b];
  if (d.verbose > 2)
    printf("MODEL @%lld: configuration return of group %d: %lld/%lld%s\n", (long long)cycle, e->b,
           (long long)e->value[0], (long long)e->value[1],
           g->returned == cycle ? ", dropped" : "");
  if (g->returned == cycle) return;
  g->peak = e->value[0];
  g->committed = e->value[1];
  g->returned = cycle;
}

/* Queue and subscriber returns taken in T apply in T + 1 on the wake-up path */
static void take_config(const event_t *e, int64_t cycle) {
  event_t *next;
  if (e->a == 2) {
    next = schedule(cycle + 2, EV_GROUP_CONFIG);
  } else {
    next = schedule(cycle + 1, e->a == 0 ? EV_QUEUE_WAKE : EV_SUB_WAKE);
    if (e->a == 1) {
      if (wakes.count == PUSHES_PER_CYCLE)
        state_error(cycle, "more than %d subscriber wake-ups in one cycle%d%d", PUSHES_PER_CYCLE,
                    0, 0);
      else
        wakes.event[wakes.count++] = next;
    }
  }
  next->a = e->a;
  next->b = e->b;
  next->d = WAKE_CONFIG;
  next->value[0] = e->value[0];
  next->value[1] = e->value[1];
}

static void apply_group_wake(const event_t *source, int64_t cycle) {
  group_t *g = &d.group[source->b];
  event_t  lowered = *source;
  const event_t *e = &lowered;
  int      zeroed = 0;
  if (pending_take(source->b, cycle)) {
    zeroed = source->c && d.pending.zero;
    if (zeroed) lowered.value[0] = -1;
    if (!source->c) lowered.value[0] = clamp_peak(source->value[0]);
    if (lowered.value[0] != source->value[0]) d.clamped[2]++;
  }
  if (d.verbose > 2)
    printf("MODEL @%lld: wake-up of group %d kind %d headroom %lld, count %d\n", (long long)cycle,
           e->b, e->c, (long long)e->value[0], g->count);
  path_wake(g, cycle, e->c);
  if (g->returned == cycle) return;
  if (e->c) {
    if (!zeroed) check_wake(e, cycle);
    g->committed = e->value[0];
  } else if (g->count == 0) {
    check_wake(e, cycle);
    g->peak = e->value[0];
    g->flight = 0;
  }
}

/* Queue and subscriber wake-ups taken in W apply in W + 1 */
static void take_wake(const event_t *e, int64_t cycle) {
  event_t *next = schedule(cycle + 1, e->a == 0 ? EV_QUEUE_WAKE : EV_SUB_WAKE);
  int      count = e->a == 0 ? d.queue[e->b].count : d.sub[e->b].count;
  next->a = e->a;
  next->b = e->b;
  next->c = e->c;
  next->d = count == 0;
  next->value[0] = e->value[0];
  next->value[1] = e->value[1];
  if (e->a == 1) {
    if (wakes.count == PUSHES_PER_CYCLE)
      state_error(cycle, "more than %d subscriber wake-ups in one cycle%d%d", PUSHES_PER_CYCLE, 0, 0);
    else
      wakes.event[wakes.count++] = next;
  }
}

static void apply_node_wake(const event_t *e, int64_t cycle) {
  int applied = 1;
  if (e->d == WAKE_CONFIG) {
    if (d.verbose > 2)
      printf("MODEL @%lld: configuration return of level %d node %d: %lld/%lld\n",
             (long long)cycle, e->a, e->b, (long long)e->value[0], (long long)e->value[1]);
    if (e->a == 0) {
      d.queue[e->b].peak = e->value[0];
      d.queue[e->b].committed = e->value[1];
      activate(SOURCE_QUEUE_WAKE, sub_of(e->b), cycle);
    } else {
      d.sub[e->b].peak = e->value[0];
      d.sub[e->b].committed = e->value[1];
      if (e->value[2] >= 0) {
        push_t p;
        memset(&p, 0, sizeof(p));
        p.source = SOURCE_SUB_WAKE;
        p.sub = e->b;
        p.margin = e->value[2];
        p.headroom = e->value[3];
        p.prio = (int)e->value[4];
        gather_push(cycle, &p);
      }
    }
    return;
  }
  if (d.verbose > 2)
    printf("MODEL @%lld: wake-up of level %d node %d kind %d headroom %lld, count zero %d\n",
           (long long)cycle, e->a, e->b, e->c, (long long)e->value[0], e->d);
  if (e->a == 0) {
    queue_t *q = &d.queue[e->b];
    int      s = sub_of(e->b);
    if (e->c) {
      check_wake(e, cycle);
      q->committed = e->value[0];
      return;
    }
    if (!e->d || q->moved == cycle) return;
    check_wake(e, cycle);
    q->peak = e->value[0];
    q->flight = 0;
    activate(SOURCE_QUEUE_WAKE, s, cycle);
  } else {
    sub_t *s = &d.sub[e->b];
    if (e->c) {
      check_wake(e, cycle);
      s->committed = e->value[0];
    } else if (e->d && s->moved != cycle) {
      check_wake(e, cycle);
      s->peak = e->value[0];
      s->flight = 0;
    } else {
      applied = 0;
    }
    if (applied && e->value[0] >= 0) {
      push_t p;
      memset(&p, 0, sizeof(p));
      p.source = SOURCE_SUB_WAKE;
      p.sub = e->b;
      p.committed = e->c;
      p.margin = e->value[2];
      p.headroom = e->value[3];
      p.prio = (int)e->value[4];
      gather_push(cycle, &p);
    }
  }
}

static void apply_notice(const event_t *e, int64_t cycle) {
  queue_t *q = &d.queue[e->a];
  int      s = sub_of(e->a), k = class_of(e->a);
  length_push(q, e->b);
  d.sub[s].arrivals[k == 0 ? 0 : 1]++;
  if (q->uncached == 0 && q->cached < CACHE_DEPTH) {
    q->cached++;
    if (q->cached == 1) activate(k == 0 ? SOURCE_NOTICE_CLASS0 : SOURCE_NOTICE, s, cycle);
  } else {
    q->uncached++;
  }
}

/* Fills are taken one per cycle in arrival order, not in a cycle in which a
 * notice arrives, and only while fewer than 12 fill activations wait */
static void take_fill(int64_t cycle) {
  event_t *event;
  int      read = -1, scrub = 0, ready;

  /* Append scrub due: a class read in each of the last 4,096 cycles */
  for (int k = 0; k < d.queues_per_sub; k++)
    if (d.append_reads[k] >= SCRUB_WAIT) scrub = 1;

  ready = d.fill_count > 0 && d.fill_ready[d.fill_head] <= cycle &&
          d.act[AQ_FILL].count < FILL_WAITING;
  if (d.notice_arrived[cycle % RING] == cycle) {
    read = d.notice_class[cycle % RING];
  } else if (ready && scrub) {
    d.scrub_held++;
  } else if (ready) {
    event = schedule(cycle + 1, EV_FILL);
    event->a = d.fill_queue[d.fill_head];
    d.fill_head = (d.fill_head + 1) % d.fill_size;
    d.fill_count--;
    if (event->a >= 0) read = class_of(event->a);
  }

  for (int k = 0; k < d.queues_per_sub; k++) {
    if (k != read) d.append_reads[k] = 0;
    else if (d.append_reads[k] < SCRUB_WAIT) d.append_reads[k]++;
  }
}

static void apply_fill(const event_t *e, int64_t cycle) {
  queue_t *q;
  if (e->a < 0 || e->a >= d.queues) return;
  q = &d.queue[e->a];
  if (q->sent > 0) q->sent--;
  else state_error(cycle, "fill of queue %d with no read sent%d%d", e->a, 0, 0);
  if (q->uncached == 0) {
    state_error(cycle, "fill of queue %d with no uncached descriptor%d%d", e->a, 0, 0);
    return;
  }
  q->uncached--;
  q->cached++;
  if (q->cached == 1) activate(SOURCE_FILL, sub_of(e->a), cycle);
}

static void apply_table(const event_t *e) {
  int table = e->a, index = e->b;
  int weight = (int)(e->entry[3] & 0xFF);
  if (table == 0 && index < d.queues) {
    d.queue[index].weight = weight;
  } else if (table == 1 && index < d.subscribers) {
    sub_t *s = &d.sub[index];
    s->weight = weight;
    s->group = (int)(e->entry[0] & 0x1FF);
    s->prio = (int)((e->entry[0] >> 16) & 1);
    s->adjust = (int8_t)(e->entry[0] >> 24);
  } else if (table == 2 && index < NUM_GROUPS) {
    d.group[index].weight = weight;
  }
}

static void updates(int64_t cycle, int last_kind) {
  event_t *e;
  while ((e = next_event(cycle, last_kind)) != NULL) {
    switch (e->kind) {
      case EV_HEADROOM: apply_headroom(e, cycle); break;
      case EV_GROUP_CONFIG: apply_group_config(e, cycle); break;
      case EV_GROUP_WAKE: apply_group_wake(e, cycle); break;
      case EV_WAKE_TAKEN: take_wake(e, cycle); break;
      case EV_CONFIG_TAKEN: take_config(e, cycle); break;
      case EV_SUB_WAKE:
      case EV_QUEUE_WAKE: apply_node_wake(e, cycle); break;
      case EV_NOTICE: apply_notice(e, cycle); break;
      case EV_FILL: apply_fill(e, cycle); break;
      case EV_SENT:
        if (e->a >= 0 && e->a < d.queues) d.queue[e->a].sent++;
        break;
      case EV_CREDIT:
        d.credit[e->a][e->b]++;
        if (!e->b) d.normal_flight[e->a] -= e->c;
        break;
      case EV_HANDSHAKE: d.handshake_debit[e->a] += e->c; break;
      case EV_TABLE: apply_table(e); break;
      case EV_PORT_FIELD: d.group[e->b].port = e->c; break;
      case EV_PENDING: start_pending(e, cycle); break;
      case EV_PENDING_END: end_pending(e); break;
      case EV_CLAMP: take_clamp(e, cycle); break;
      case EV_APPEND: {
        int bits[2] = {e->a, e->c}, sub[2] = {e->b, e->d};
        check_appends(cycle, bits, sub);
        break;
      }
      default: break;
    }
    free(e);
  }
  apply_pushes(cycle);
}

/* ----------------------------------------------------------------------------
 * Port select
 * ------------------------------------------------------------------------- */
static int group_band_ok(int g, int band) {
  group_t *n = &d.group[g];
  int      normal = n->size[LIST_COMMITTED] > 0 || n->size[LIST_EXCESS] > 0;
  if (margin_group(g) < 0) return 0;
  switch (band) {
    case BAND_PRIO: return n->size[LIST_PRIO] > 0;
    case BAND_COMMITTED: return n->committed >= 0 && normal;
    default: return n->committed < 0 && normal && n->owed == 0;
  }
}

static int groups_owing(int port) {
  for (int g = 0; g < NUM_GROUPS; g++)
    if (on_port(g, port) && d.group[g].owed > 0) return 1;
  return 0;
}

/* A round passes a group. An update of O applied in the same cycle comes
 * after the pass, so the pass sees O without that update's raise. */
static void pass_group(int g, int64_t cycle) {
  group_t *n = &d.group[g];
  int      before = n->owed - (n->owed_cycle == cycle ? n->owed_raise : 0);
  if (before > 0) n->owed--;
}

/* Pick pass of the check one cycle earlier: from RD as its port select read
 * it, up to the picked group, without it */
static void apply_pick_pass(int64_t cycle) {
  if (!d.pick_pass) return;
  d.pick_pass = 0;
  for (int g = d.pick_pass_from; g != d.pick_pass_to; g = (g + 1) % NUM_GROUPS)
    if (on_port(g, d.pick_pass_port)) pass_group(g, cycle);
}

/* Idle passes of the port select one cycle earlier, to the groups of the
 * port fields that it read */
static void apply_idle_passes(int64_t cycle) {
  if (!d.idle_pass) return;
  d.idle_pass = 0;
  for (int g = 0; g < NUM_GROUPS; g++)
    if (d.idle_group[g]) pass_group(g, cycle);
}

/* A normal decision on a port where a group is out of the excess band only
 * because it owes rounds */
static int owing_held(int port) {
  for (int g = 0; g < NUM_GROUPS; g++) {
    group_t *n = &d.group[g];
    if (on_port(g, port) && n->owed > 0 && margin_group(g) >= 0 && n->committed < 0 &&
        (n->size[LIST_COMMITTED] > 0 || n->size[LIST_EXCESS] > 0))
      return 1;
  }
  return 0;
}

/* Group left out of the port select, for the alternate candidate */
static int left_out = -1;

static int first_group(int port, int band, int from) {
  for (int i = 0; i < NUM_GROUPS; i++) {
    int g = (from + i) % NUM_GROUPS;
    if (g != left_out && on_port(g, port) && group_band_ok(g, band)) return g;
  }
  return -1;
}

/* Budget ahead less the normal debits in flight, for the port select in c */
static int64_t budget_margin(int port, int64_t cycle) { return d.ahead[cycle % RING][port]; }

static int port_work(int port, int prio, int64_t cycle) {
  if (etm_cfg_mode_100g() && port != 0) return 0;
  if (d.credit[port][prio] <= 0) return 0;
  if (prio) return first_group(port, BAND_PRIO, 0) >= 0;
  if (budget_margin(port, cycle) < 0) return 0;
  return first_group(port, BAND_COMMITTED, 0) >= 0 || first_group(port, BAND_EXCESS, 0) >= 0;
}

static int groups_in_band(int port, int band) {
  int count = 0;
  for (int g = 0; g < NUM_GROUPS; g++)
    if (on_port(g, port) && group_band_ok(g, band)) count++;
  return count;
}

static void port_select(decision_t *x, int64_t cycle) {
  int ports = 0;
  x->port = -1;
  for (int prio = 1; prio >= 0 && x->port < 0; prio--) {
    int from = prio ? d.pp : d.pn;
    for (int i = 0; i < NUM_PORTS; i++) {
      int p = (from + i) % NUM_PORTS;
      if (port_work(p, prio, cycle)) {
        x->port = p;
        x->prio = prio;
        break;
      }
    }
  }
  if (x->port < 0) return;
  for (int p = 0; p < NUM_PORTS; p++) ports += port_work(p, x->prio, cycle);
  if (x->live && ports > 1) d.cover[x->prio ? COVER_PRIO_PORT : COVER_NORMAL_PORT]++;
  if (x->prio) {
    x->band = BAND_PRIO;
    x->group = first_group(x->port, BAND_PRIO, d.rp[x->port]);
  } else {
    x->band = BAND_COMMITTED;
    x->group = first_group(x->port, BAND_COMMITTED, d.rc[x->port]);
    if (x->group < 0) {
      x->band = BAND_EXCESS;
      x->group = first_group(x->port, BAND_EXCESS, d.rd[x->port]);
    }
  }
  if (x->live && groups_in_band(x->port, x->band) > 2)
    d.cover[COVER_PRIO_GROUP + x->band - BAND_PRIO]++;
  if (x->live && !x->prio && owing_held(x->port)) d.cover[COVER_GROUP_OWED]++;
}

/* ----------------------------------------------------------------------------
 * Group check and port-level outcome
 * ------------------------------------------------------------------------- */
static int64_t read_deficit(int64_t deficit, int fresh, int64_t q) { return fresh ? q : deficit; }

/* Whether the update of pick x, decided in this cycle, ends the turn of its
 * group. The pick of an alone group always does, a repeat pick never, and
 * any other moved excess pick does when its debit takes D to zero or below. */
static int turn_ends(const decision_t *x) {
  const group_t *g = &d.group[x->group];
  int64_t        charge = x->debit > 0 ? x->debit : 1;
  if (!x->picked || !x->moved || x->band != BAND_EXCESS) return 0;
  if (x->group_alone) return 1;
  if (g->rotated == x->t - 2) return 0;
  return read_deficit(g->deficit, g->fresh, quantum(g->weight, x->port)) - charge <= 0;
}

/* Turn hand-over: a passing excess candidate that is the group picked one
 * slot ahead gives the slot to a passing alternate when that pick ends the
 * group's turn */
static int hands_over(const decision_t *x, int group, int band) {
  const decision_t *ahead = &d.decisions[(x->t - 2) % RING];
  if (band != BAND_EXCESS || !group_band_ok(group, band)) return 0;
  if (x->alt_port < 0 || x->alt_group == group || !group_band_ok(x->alt_group, x->alt_band)) return 0;
  if (ahead->t != x->t - 2 || ahead->group != group) return 0;
  return turn_ends(ahead);
}

/* Takes the second reading of a port as the state */
static void group_check(decision_t *x, int64_t cycle) {
  group_t *g = &d.group[x->group];
  int64_t  q = quantum(g->weight, x->port);
  int      hand = x->took_alt ? hands_over(x, x->primary_group, x->primary_band)
                              : hands_over(x, x->group, x->band);
  if (x->took_alt && group_band_ok(x->primary_group, x->primary_band) && !hand) {
    mismatch(x, "group check: candidate %d passes, but the alternate %d was taken",
             x->primary_group, x->group);
    return;
  }
  if (!x->took_alt && hand) {
    mismatch(x, "group check: the pick one slot ahead ends the turn of candidate %d, but the "
             "alternate %d was not taken", x->group, x->alt_group);
    return;
  }
  if (!group_band_ok(x->group, x->band)) {
    mismatch(x, "group check: candidate %d fails its check, but the slot was used (%d)",
             x->group, 0);
    return;
  }
  if (x->took_alt) {
    const decision_t *ahead = &d.decisions[(x->t - 2) % RING];
    if (ahead->t == x->t - 2 && ahead->picked && ahead->group == x->primary_group)
      d.path[margin_group(x->primary_group) >= 0 ? PATH_ALTERNATE_EMPTIED : PATH_ALTERNATE_MARGIN]++;
    if (d.group[x->primary_group].path_drop == cycle - 1) d.path[PATH_ALTERNATE_AFTER_DROP]++;
  }
  x->committed_group = g->committed >= 0 && x->band != BAND_EXCESS;
  x->group_alone = x->band == BAND_EXCESS && x->alone_port[x->port];
  if (d.verbose > 1)
    printf("MODEL @%lld: group check of %d band %d: D %lld%s O %d Q %lld margin %lld RD %d\n",
           (long long)cycle, x->group, x->band, (long long)g->deficit, g->fresh ? " fresh" : "",
           g->owed, (long long)q, (long long)margin_group(x->group), d.rd[x->port]);
  if (x->band == BAND_EXCESS) {
    d.pick_pass = 1;
    d.pick_pass_port = x->port;
    d.pick_pass_from = x->rd_seen[x->port];
    d.pick_pass_to = x->group;
  }
  x->picked = 1;
  d.check_cycle = cycle;
  d.check_port = x->port;
  d.check_group = x->group;
  d.check_band = x->band;
  path_pick(g, cycle, margin_group(x->group));
  d.credit[x->port][x->prio]--;
  if (x->prio) {
    d.pp = (x->port + 1) % NUM_PORTS;
    d.rp[x->port] = (x->group + 1) % NUM_GROUPS;
  } else if (x->band == BAND_COMMITTED) {
    d.pn = (x->port + 1) % NUM_PORTS;
    d.rc[x->port] = (x->group + 1) % NUM_GROUPS;
  } else {
    d.pn = (x->port + 1) % NUM_PORTS;
    d.rd[x->port] = x->group;
  }
  g->flight += LARGEST_DEBIT;
  g->count++;
}

static void port_outcome(decision_t *x, int64_t cycle) {
  group_t *g = &d.group[x->group];
  if (!x->picked) return;
  if (!x->moved) {
    g->flight -= LARGEST_DEBIT;
    g->count--;
    d.credit[x->port][x->prio]++;
    return;
  }
  g->flight += x->debit - LARGEST_DEBIT;
  if (d.verbose > 1)
    printf("MODEL @%lld: outcome of group %d debit %d, D %lld%s\n", (long long)cycle, x->group,
           x->debit, (long long)g->deficit, g->fresh ? " fresh" : "");
  if (x->band == BAND_EXCESS) {
    int64_t q = quantum(g->weight, x->port);
    int64_t charge = x->debit > 0 ? x->debit : 1;
    int     behind = d.check_cycle == cycle && d.check_port == x->port &&
                 d.check_band == BAND_EXCESS && d.check_group != x->group;

    g->updated = cycle;

    /* An alone group rotates and starts its next turn fresh. A turn that
     * ends at or below zero is raised into (0, Q] at once and owes the
     * rounds of the quanta beyond the first. A repeat pick, checked before
     * the rotation of the record two cycles earlier, has used the next turn
     * already, so it owes every quantum it raises. An excess pick of another
     * group on the port by the check of this cycle keeps its pointer. */
    if (x->group_alone) {
      d.turns[DISC_ALONE_GROUP - DISC_REPEAT_PICK]++;
      g->fresh = 1;
      g->rotated = x->t;
      if (!behind) d.rd[x->port] = (x->group + 1) % NUM_GROUPS;
    } else {
      int repeat = g->rotated == x->t - 2;
      g->deficit = read_deficit(g->deficit, g->fresh, q) - charge;
      g->fresh = 0;
      if (g->deficit <= 0) {
        int n = (int)(-g->deficit / q) + 1;
        g->deficit += n * q;
        g->owed_raise = repeat ? n : n - 1;
        g->owed_cycle = x->t;
        g->owed += g->owed_raise;
        if (repeat) {
          d.turns[0]++;
        } else {
          g->rotated = x->t;
          if (!behind) d.rd[x->port] = (x->group + 1) % NUM_GROUPS;
        }
      }
    }
  }
}

/* ----------------------------------------------------------------------------
 * Head read
 * ------------------------------------------------------------------------- */
static void head_read(decision_t *x) {
  group_t *g = &d.group[x->group];
  const record_t *r = &x->record;
  if (d.verbose > 1) {
    printf("MODEL @%lld: head read of group %d:", (long long)x->t - 2, x->group);
    for (int l = 0; l < LIST_COUNT; l++) {
      printf(" [");
      for (int s = g->head[l]; s >= 0; s = d.sub[s].next[l]) printf(" %d", s);
      printf(" ]");
    }
    printf("\n");
  }
  if (x->prio) x->list = LIST_PRIO;
  else x->list = g->size[LIST_COMMITTED] > 0 ? LIST_COMMITTED : LIST_EXCESS;
  x->sub = g->head[x->list];
  path_head_read(g, x->list);
  x->clamp_sub = -1;
  x->clamp_queue = -1;
  if (x->sub >= 0 && d.pending.valid && x->t - 2 > d.pending.start &&
      x->t - 2 < d.pending.read_end) {
    if (d.pending.level == 1 && d.pending.node == x->sub) x->clamp_sub = x->sub;
    if (d.pending.level == 0 && sub_of(d.pending.node) == x->sub) x->clamp_queue = d.pending.node;
  }
  if (x->sub < 0) {
    if (!r->spent || REC_SBAND(r) != 0)
      mismatch(x, "head read: list %d of the group is empty, the record has subscriber %d",
               x->list, REC_SUB(r));
    return;
  }
  if (r->spent && REC_SBAND(r) == 0)
    mismatch(x, "head read: head subscriber %d, the record is spent at the group (%d)", x->sub, 0);
  else if (REC_SUB(r) != x->sub)
    mismatch(x, "head read: head subscriber %d, the record has %d", x->sub, REC_SUB(r));
}

/* ----------------------------------------------------------------------------
 * Subscriber level
 * ------------------------------------------------------------------------- */
typedef struct {
  int found;       /* class, or -1 */
  int band;        /* band the class was taken in */
  int waits;
  int only;        /* the found excess class is alone, the only excess candidate */
  int debt;        /* the found excess class is in debt */
  int sub_debt;    /* the subscriber is in debt */
  int backlog;     /* the subscriber has normal backlog */
  int outcome;     /* case 1 to 6 */
} outcome_t;

static int64_t sub_deficit(const decision_t *x, int64_t q) {
  const sub_t *s = &d.sub[x->sub];
  return s->fresh ? q : s->deficit;
}

static void write_sub_deficit(const decision_t *x, int64_t value, int fresh) {
  sub_t *s = &d.sub[x->sub];
  s->deficit = value;
  s->fresh = fresh;
}

static int64_t queue_deficit(int q, int port) {
  const queue_t *n = &d.queue[q];
  return n->fresh ? quantum(n->weight, port) : n->deficit;
}

/* The cache-tail is served only once the read of its link has been sent */
static int servable(int q) {
  queue_t *n = &d.queue[q];
  return n->cached >= 2 || (n->cached == 1 && (n->uncached == 0 || n->sent > 0));
}

static void evaluate_sub(const decision_t *x, const int *servable, outcome_t *o) {
  sub_t *s = &d.sub[x->sub];
  int    base = x->sub * d.queues_per_sub;
  int    qps = d.queues_per_sub;
  int64_t q_sub;
  o->found = -1;
  o->band = BAND_NONE;
  o->waits = 0;
  o->only = o->debt = 0;
  o->sub_debt = o->backlog = 0;
  if (x->prio) {
    if (s->prio && margin_queue(base) >= 0) {
      if (servable[0]) {
        o->found = 0;
        o->band = BAND_PRIO;
      } else if (backlog(base) > 0) {
        o->waits = 1;
      }
    }
  } else {
    for (int i = 0; i < qps && o->found < 0; i++) {
      int k = (s->cp + i) % qps, q = base + k;
      if (normal_class(x->sub, k) && servable[k] && margin_queue(q) >= 0 &&
          committed_queue(q) >= 0) {
        o->found = k;
        o->band = BAND_COMMITTED;
      }
    }
    if (o->found < 0) {
      int open[8] = {0}, owes[8] = {0}, debt[8] = {0}, candidate[8] = {0};
      int any_open = 0;
      for (int k = 0; k < qps; k++) {
        int q = base + k;
        if (!normal_class(x->sub, k) || committed_queue(q) >= 0) continue;
        debt[k] = queue_deficit(q, x->port) <= 0;
        open[k] = margin_queue(q) >= 0 && (servable[k] || backlog(q) > 0);
        owes[k] = margin_queue(q) < 0 && servable[k] && debt[k];
        if (open[k]) any_open = 1;
      }
      for (int k = 0; k < qps; k++) candidate[k] = open[k] || (owes[k] && any_open);
      for (int i = 0; i < qps; i++) {
        int k = (s->xp + i) % qps;
        if (!candidate[k]) continue;
        if (owes[k] || servable[k]) {
          o->found = k;
          o->band = BAND_EXCESS;
        }
        break;
      }
      if (o->found >= 0) {
        o->only = 1;
        o->debt = debt[o->found];
        for (int k = 0; k < qps; k++)
          if (k != o->found && candidate[k]) o->only = 0;
      }
    }
    for (int k = 0; k < qps; k++)
      if (normal_class(x->sub, k) && margin_queue(base + k) >= 0 && !servable[k] &&
          backlog(base + k) > 0)
        o->waits = 1;
  }

  for (int k = 0; k < qps; k++)
    if (normal_class(x->sub, k) && backlog(base + k) > 0) o->backlog = 1;
  q_sub = quantum(s->weight, x->port);
  o->sub_debt = sub_deficit(x, q_sub) <= 0;
  if (x->list == LIST_COMMITTED && committed_sub(x->sub) < 0) o->outcome = 1;
  else if (margin_sub(x->sub) >= 0 && o->found < 0 && o->waits) o->outcome = 2;
  else if (x->list == LIST_EXCESS && !x->alone && o->sub_debt && o->backlog) o->outcome = 3;
  else if (margin_sub(x->sub) < 0 || o->found < 0) o->outcome = 4;
  else if (o->band == BAND_EXCESS && o->debt && !o->only) o->outcome = 5;
  else o->outcome = 6;
}

static int debit_of(int s, int len, int port) {
  int debit = len + d.sub[s].adjust + etm_cfg_overhead(port);
  return debit < 0 ? 0 : debit;
}

static int head_length(int q) {
  int index = d.queue[q].first;
  return index < 0 ? -1 : d.length[index].len;
}

static int g_list_size(const decision_t *x) { return d.group[x->group].size[x->list]; }

/* Whether the record is the outcome o: every field the record carries */
static int record_matches(const decision_t *x, const outcome_t *o) {
  const record_t *r = &x->record;
  int    sband = x->prio ? BAND_PRIO : (committed_sub(x->sub) >= 0 ? BAND_COMMITTED : BAND_EXCESS);
  int    carries_class = o->outcome == 1 || o->outcome == 3 || o->outcome == 5 || o->outcome == 6;
  if (r->spent != (o->outcome != 6)) return 0;
  if (REC_SBAND(r) != sband) return 0;
  if (((REC_CFLAG(r) >> 1) & 1) != (committed_sub(x->sub) >= 0)) return 0;
  if (carries_class && o->found >= 0) {
    int q = x->sub * d.queues_per_sub + o->found;
    if (REC_QUEUE(r) != q || REC_QBAND(r) != o->band) return 0;
    if ((REC_CFLAG(r) & 1) != (committed_queue(q) >= 0)) return 0;
  }
  return 1;
}

static void sub_level_clamped(decision_t *x, int64_t cycle);
static void sub_edit(decision_t *x, const outcome_t *o, int64_t q_sub, int64_t cycle);

/* The nodes of a write pending at the head read are read through its clamp */
static void sub_level(decision_t *x, int64_t cycle) {
  d.clamp_sub = x->clamp_sub;
  d.clamp_queue = x->clamp_queue;
  if ((x->clamp_sub >= 0 && (margin_sub(x->sub) != d.sub[x->sub].peak - d.sub[x->sub].flight ||
                             committed_sub(x->sub) != d.sub[x->sub].committed)) ||
      (x->clamp_queue >= 0 &&
       (margin_queue(x->clamp_queue) !=
            d.queue[x->clamp_queue].peak - d.queue[x->clamp_queue].flight ||
        committed_queue(x->clamp_queue) != d.queue[x->clamp_queue].committed)))
    d.clamped[3]++;
  sub_level_clamped(x, cycle);
  d.clamp_sub = -1;
  d.clamp_queue = -1;
}

static void sub_level_clamped(decision_t *x, int64_t cycle) {
  sub_t   *s = &d.sub[x->sub];
  int      base = x->sub * d.queues_per_sub;
  int      qps = d.queues_per_sub;
  int      ready[8] = {0};
  outcome_t o;

  for (int k = 0; k < qps; k++) ready[k] = servable(base + k);
  evaluate_sub(x, ready, &o);
  if (!x->prio) {
    int count[2] = {0, 0};
    for (int k = 0; k < qps; k++)
      if (normal_class(x->sub, k) && ready[k] && margin_queue(base + k) >= 0)
        count[committed_queue(base + k) >= 0]++;
    if (count[1] > 2) d.cover[COVER_COMMITTED_CLASS]++;
    if (count[0] > 2) d.cover[COVER_EXCESS_CLASS]++;
  }
  if (!record_matches(x, &o)) {
    char text[200];
    snprintf(text, sizeof(text),
             "subscriber level: expected case %%d (class %d band %d, waits %d), record differs "
             "(%%d)",
             o.found, o.band, o.waits);
    mismatch(x, text, o.outcome, 0);
    if (d.wrong < 40) {
      for (int k = 0; k < qps; k++) {
        queue_t *n = &d.queue[base + k];
        printf("MODEL:   class %d: margin %lld C_h %lld cached %d uncached %d sent %d D %lld%s\n",
               k, (long long)margin_queue(base + k), (long long)committed_queue(base + k),
               n->cached, n->uncached, n->sent, (long long)n->deficit, n->fresh ? " fresh" : "");
      }
      printf("MODEL:   subscriber %d: margin %lld C_h %lld D %lld%s CP %d XP %d list %d\n", x->sub,
             (long long)margin_sub(x->sub), (long long)committed_sub(x->sub), (long long)s->deficit,
             s->fresh ? " fresh" : "", s->cp, s->xp, x->list);
    }
  }

  /* Length and debit of a class that was found */
  if (o.found >= 0 && (o.outcome == 1 || o.outcome == 3 || o.outcome >= 5)) {
    int q = base + o.found;
    int len = head_length(q);
    int debit = debit_of(x->sub, len, x->port);
    if (REC_LEN(&x->record) != len)
      mismatch(x, "subscriber level: head length %d, the record has %d", len,
               REC_LEN(&x->record));
    else if (REC_DEBIT(&x->record) != debit)
      mismatch(x, "subscriber level: debit %d, the record has %d", debit, REC_DEBIT(&x->record));
    x->debit = debit;
  }

  sub_edit(x, &o, quantum(s->weight, x->port), cycle);
}

/* An unlink from the excess list leaves a subscriber without normal backlog
 * fresh */
static void unlink_excess(const decision_t *x, int backlog_left) {
  if (!d.sub[x->sub].member[LIST_EXCESS]) return;
  edit_unlink(x->sub, LIST_EXCESS);
  if (!backlog_left) d.sub[x->sub].fresh = 1;
}

static void sub_edit(decision_t *x, const outcome_t *o, int64_t q_sub, int64_t cycle) {
  sub_t *s = &d.sub[x->sub];
  int    base = x->sub * d.queues_per_sub;
  int    qps = d.queues_per_sub;

  switch (o->outcome) {
    case 1:
      edit_remove(x->sub, LIST_COMMITTED);
      if (margin_sub(x->sub) >= 0 && (o->found >= 0 || o->waits)) {
        if (!s->member[LIST_EXCESS]) edit_move(x->sub, LIST_EXCESS);
      } else if (!(o->sub_debt && o->backlog)) {
        unlink_excess(x, o->backlog);
      }
      break;
    case 2:
      if (x->list == LIST_COMMITTED) edit_rotate(x->sub, LIST_COMMITTED);
      break;
    case 3:
      d.cover[COVER_SUB_SKIP]++;
      edit_rotate(x->sub, LIST_EXCESS);
      write_sub_deficit(x, sub_deficit(x, q_sub) + q_sub, 0);
      break;
    case 4:
      edit_remove(x->sub, x->list);
      if (x->list == LIST_EXCESS) {
        if (x->alone || !o->backlog) s->fresh = 1;
        edit_unlink(x->sub, LIST_COMMITTED);
      } else if (x->list == LIST_COMMITTED && !(o->sub_debt && o->backlog)) {
        unlink_excess(x, o->backlog);
      }
      break;
    case 5: {
      queue_t *q = &d.queue[base + o->found];
      d.cover[COVER_QUEUE_SKIP]++;
      int64_t  q_queue = quantum(q->weight, x->port);
      q->deficit = read_deficit(q->deficit, q->fresh, q_queue) + q_queue;
      q->fresh = 0;
      s->xp = (o->found + 1) % qps;
      break;
    }
    default: {
      int      k = o->found, index = base + k;
      queue_t *q = &d.queue[index];
      int64_t  q_queue = quantum(q->weight, x->port);
      int64_t  read = read_deficit(q->deficit, q->fresh, q_queue);
      int64_t  charge = x->debit > 0 ? x->debit : 1;
      int      keep, work = 0, left = 0;
      int64_t  sub_margin = margin_sub(x->sub) - x->debit;
      int64_t  queue_margin = margin_queue(index) - x->debit;

      x->moved = 1;
      if (x->list == LIST_EXCESS && x->alone) d.turns[DISC_ALONE_SUB - DISC_REPEAT_PICK]++;
      if (o->band == BAND_EXCESS && o->only) d.turns[DISC_ALONE_QUEUE - DISC_REPEAT_PICK]++;
      q->flight += x->debit;
      q->count++;
      s->flight += x->debit;
      s->count++;
      s->departures[k == 0 ? 0 : 1]++;
      q->moved = cycle;
      s->moved = cycle;
      if (q->cached > 0) q->cached--;
      length_pop(q);
      if (o->band == BAND_COMMITTED) {
        s->cp = (k + 1) % qps;
        q->deficit = read;
      } else if (o->band == BAND_EXCESS && o->only) {
        q->deficit = read - charge;
        if (q->deficit <= 0) q->deficit += ((-q->deficit) / q_queue + 1) * q_queue;
        s->xp = (k + 1) % qps;
      } else if (o->band == BAND_EXCESS) {
        q->deficit = read - charge;
        if (q->deficit <= 0) {
          q->deficit += q_queue;
          s->xp = (k + 1) % qps;
        } else {
          s->xp = k;
        }
      } else {
        q->deficit = read;
      }
      q->fresh = backlog(index) == 0;

      /* Work of the list's kind and normal backlog after the move */
      for (int j = 0; j < qps; j++) {
        int qj = base + j;
        int has = backlog(qj) > 0;
        int eligible = j == k ? queue_margin >= 0 : margin_queue(qj) >= 0;
        if (normal_class(x->sub, j) && has) left = 1;
        if (x->list == LIST_PRIO ? j != 0 || !s->prio : !normal_class(x->sub, j)) continue;
        if (has && eligible) work = 1;
      }
      keep = sub_margin >= 0 && work;

      if (x->list != LIST_EXCESS) {
        if (keep) {
          edit_rotate(x->sub, x->list);
        } else {
          edit_remove(x->sub, x->list);
          if (x->list == LIST_COMMITTED && !(o->sub_debt && left)) unlink_excess(x, left);
        }
      } else if (keep && committed_sub(x->sub) >= 0) {
        edit_move(x->sub, LIST_COMMITTED);
      } else if (keep && x->alone) {
        s->fresh = 1;
      } else if (!keep && (x->alone || !left)) {
        s->fresh = 1;
        edit_remove(x->sub, LIST_EXCESS);
        edit_unlink(x->sub, LIST_COMMITTED);
      } else {
        int64_t deficit = sub_deficit(x, q_sub) - charge;
        int     end = deficit <= 0;
        if (end) deficit += q_sub;
        write_sub_deficit(x, deficit, 0);
        if (keep) {
          if (end) {
            if (g_list_size(x) > 1) d.cover[COVER_ROTATE_BEHIND]++;
            edit_rotate(x->sub, LIST_EXCESS);
          }
        } else if (deficit <= 0) {
          edit_rotate(x->sub, LIST_EXCESS);
        } else {
          edit_remove(x->sub, LIST_EXCESS);
          edit_unlink(x->sub, LIST_COMMITTED);
        }
      }

      /* In-flight tag of the move */
      {
        tag_t *t = &d.tag[REC_TAG(&x->record)];
        if (t->valid) state_error(cycle, "tag %d reused while in flight%d%d", REC_TAG(&x->record), 0, 0);
        t->valid = 1;
        t->have_range = 0;
        t->queue = index;
        t->sub = x->sub;
        t->group = x->group;
        t->port = x->port;
        t->prio = x->prio;
        t->debit = x->debit;
      }
    }
  }
}

/* ----------------------------------------------------------------------------
 * Stages of one cycle
 * ------------------------------------------------------------------------- */
static decision_t *slot(int64_t t) { return &d.decisions[t % RING]; }

/* The arbiter's figure is the one sent in the cycle after the budget it was
 * formed from, so it is shown only as a hint */
static void show_budgets(int64_t cycle) {
  for (int p = 0; p < NUM_PORTS; p++) {
    int64_t sent = d.ahead_seen_cycle[(cycle - 1) % RING] == cycle - 1
                       ? d.ahead_seen[(cycle - 1) % RING][p] : 0;
    printf("MODEL:   port %d: credits %d/%d, budget ahead %lld less %lld in flight, arbiter "
           "sent %lld\n", p, d.credit[p][1], d.credit[p][0],
           (long long)(budget_margin(p, cycle) + d.flight_seen[cycle % RING][p]),
           (long long)d.flight_seen[cycle % RING][p], (long long)sent);
  }
}

/* Group check of a slot that the design left unused */
static int check_passes(const decision_t *x) {
  if (group_band_ok(x->group, x->band)) return 1;
  return x->alt_port >= 0 && group_band_ok(x->alt_group, x->alt_band);
}

static void start_decision(int64_t cycle) {
  decision_t *x = slot(cycle + 4);
  const record_t *r = &d.records[(cycle + 4) % RING];
  memset(x, 0, sizeof(*x));
  x->t = cycle + 4;
  x->record = *r;
  x->live = r->valid;
  x->group = -1;
  x->sub = -1;
  x->clamp_sub = -1;
  x->clamp_queue = -1;
  {
    decision_t *ahead = slot(cycle + 2);
    decision_t  alt;
    memset(&alt, 0, sizeof(alt));
    left_out = (ahead->t == cycle + 2 && ahead->picked) ? ahead->group : -1;
    port_select(&alt, cycle);
    left_out = -1;
    x->alt_port  = alt.port;
    x->alt_prio  = alt.prio;
    x->alt_group = alt.group;
    x->alt_band  = alt.band;
  }
  port_select(x, cycle);
  {
    int idle[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) {
      int excess = groups_in_band(p, BAND_EXCESS);
      int behind = d.check_cycle == cycle - 1 && d.check_port == p &&
                   d.check_band == BAND_EXCESS && d.check_group != first_group(p, BAND_EXCESS, 0);
      x->alone_port[p] = excess == 1 && !groups_owing(p) && !behind;
      x->rd_seen[p] = d.rd[p];
      idle[p] = excess == 0 && groups_in_band(p, BAND_COMMITTED) == 0 &&
                !(d.check_cycle == cycle - 1 && d.check_port == p);
      if (idle[p]) d.idle_pass = 1;
    }
    if (d.idle_pass)
      for (int g = 0; g < NUM_GROUPS; g++) {
        d.idle_group[g] = 0;
        for (int p = 0; p < NUM_PORTS; p++)
          if (idle[p] && on_port(g, p)) d.idle_group[g] = 1;
      }
  }

  if (!x->live) {
    if (x->port >= 0 && etm_cfg_enabled()) {
      x->predicted = 1;
      d.unused++;
    }
    return;
  }
  if (x->port < 0) {
    mismatch(x, "port select finds no candidate, the record has port %d%d", REC_PORT(r), 0);
    x->live = 0;
    return;
  }
  /* The group check takes the alternate when the candidate fails, which the
   * check itself confirms */
  if (x->alt_port >= 0 && x->alt_group != x->group && REC_PORT(r) == x->alt_port &&
      REC_PRIO(r) == x->alt_prio && REC_GROUP(r) == x->alt_group && REC_GBAND(r) == x->alt_band) {
    x->took_alt      = 1;
    x->primary_group = x->group;
    x->primary_band  = x->band;
    x->port          = x->alt_port;
    x->prio          = x->alt_prio;
    x->group         = x->alt_group;
    x->band          = x->alt_band;
  }
  if (REC_PORT(r) != x->port || REC_PRIO(r) != x->prio) {
    mismatch(x, "port select: port %d class %d expected", x->port, x->prio);
    if (d.wrong < 40) show_budgets(cycle);
  } else if (REC_GROUP(r) != x->group || REC_GBAND(r) != x->band)
    mismatch(x, "port select: group %d band %d expected", x->group, x->band);

  /* After a mismatch the mirror follows the design, so that one fault is
   * reported once */
  if (x->failed) {
    x->port = REC_PORT(r);
    x->prio = REC_PRIO(r);
    x->group = REC_GROUP(r);
    x->band = REC_GBAND(r) ? REC_GBAND(r) : BAND_EXCESS;
  }
}

static void finish(decision_t *x) {
  if (!x->live) return;
  if (x->record.spent) d.spent++;
  if (x->failed) d.wrong++;
  else d.exact++;
  if (d.verbose > 1)
    printf("MODEL @%lld: decision %s port %d group %d sub %d%s%s\n", (long long)x->t,
           x->record.spent ? "spent" : "moved", x->port, x->group, x->sub,
           "", x->failed ? " (wrong)" : "");
}

/* The port select two cycles later sees the budget at the start of this
 * cycle and the normal debits in flight after this cycle. The refill is
 * capped before a handshake's debit is taken off. */
static void port_budget(int64_t cycle) {
  const record_t *r = &d.records[cycle % RING];
  int64_t        *ahead = d.ahead[(cycle + 2) % RING];

  if (r->valid && !r->spent && !REC_PRIO(r)) d.normal_flight[REC_PORT(r)] += REC_DEBIT(r);

  for (int p = 0; p < NUM_PORTS; p++) {
    int64_t burst = (int64_t)etm_cfg_port_burst(p) << 8;
    int64_t rate = etm_cfg_port_rate(p);
    int64_t full = d.budget[p] + BUDGET_AHEAD * rate;
    if (full > burst) full = burst;
    ahead[p] = (full >= 0 ? full / 256 : -((255 - full) / 256)) - d.normal_flight[p];
    d.flight_seen[(cycle + 2) % RING][p] = d.normal_flight[p];
    if (d.budget[p] < burst) d.budget[p] = d.budget[p] + rate < burst ? d.budget[p] + rate : burst;
    d.budget[p] -= d.handshake_debit[p] << 8;
    d.handshake_debit[p] = 0;
  }
}

/* Appends of a phase 0 cycle: both activations of the slot writing a link
 * of one kind fill its buffer, and a kind without a link write empties it */
static void link_buffers(int64_t cycle) {
  for (int l = 0; l < LIST_COUNT; l++) {
    int both = d.append_writes[0][l] && d.append_writes[1][l];
    if (!d.append_writes[0][l] && !d.append_writes[1][l]) d.buffer[l] = 0;
    if (both) {
      if (d.buffer[l]) state_error(cycle, "link buffer of list kind %d filled twice%d%d", l, 0, 0);
      d.buffer[l] = 1;
      d.buffered++;
    }
    d.append_writes[0][l] = d.append_writes[1][l] = 0;
  }
}

static void step(int64_t cycle) {
  path_now = cycle;
  read_pushes(cycle);
  take_fill(cycle);
  if ((cycle & 1) == 0) {
    decision_t *x;
    start_decision(cycle);
    apply_pick_pass(cycle);
    x = slot(cycle + 2);
    if (x->t == cycle + 2 && x->live) {
      if (x->picked) {
        head_read(x);
      } else {
        finish(x);
        x->live = 0;
      }
    }
    updates(cycle, EV_APPEND);
    if (x->t == cycle + 2 && x->live && x->picked && x->sub >= 0 && x->list == LIST_EXCESS)
      x->alone = d.group[x->group].size[LIST_EXCESS] == 1;
    if (d.expect_cycle == cycle) {
      static const int none[2] = {0, 0}, nobody[2] = {-1, -1};
      check_appends(cycle, none, nobody);
    }
    link_buffers(cycle);
  } else {
    decision_t *sub_stage = slot(cycle + 1);
    decision_t *check = slot(cycle + 3);
    int         empty[NUM_GROUPS];
    for (int g = 0; g < NUM_GROUPS; g++)
      empty[g] = d.group[g].size[LIST_COMMITTED] == 0 && d.group[g].size[LIST_EXCESS] == 0;

    memset(d.edit_writes, 0, sizeof(d.edit_writes));
    if (sub_stage->t == cycle + 1 && sub_stage->live && sub_stage->picked) {
      if (sub_stage->sub >= 0) sub_level(sub_stage, cycle);
    }
    if (check->t == cycle + 3 && check->live) group_check(check, cycle);
    if (check->t == cycle + 3 && check->predicted && check_passes(check)) d.window++;
    apply_idle_passes(cycle);
    if (sub_stage->t == cycle + 1 && sub_stage->live) {
      port_outcome(sub_stage, cycle);
      if (sub_stage->picked) {
        int cflag = REC_CFLAG(&sub_stage->record);
        if (((cflag >> 2) & 1) != sub_stage->committed_group)
          mismatch(sub_stage, "group committed flag %d expected, record has %d",
                   sub_stage->committed_group, (cflag >> 2) & 1);
      }
      finish(sub_stage);
      sub_stage->live = 0;
    }
    updates(cycle, EV_APPEND);
    serve_activation(cycle);
    for (int g = 0; g < NUM_GROUPS; g++)
      if (empty[g] && d.group[g].updated != cycle) d.group[g].fresh = 1;
  }
  port_budget(cycle);
}

int disc_tick(int64_t now, int valid, int spent, uint64_t low, uint64_t high) {
  int fresh;
  record_t *r = &d.records[now % RING];
  if (now < 0) return 0;
  r->valid = valid;
  r->spent = spent;
  r->low = low;
  r->high = high;
  if (valid && (now & 1)) state_error(now, "decision reported in phase 1%d%d%d", 0, 0, 0);
  if (d.processed < now - LAG - 1) d.processed = now - LAG - 1;
  while (d.processed < now - LAG) {
    d.processed++;
    if (d.processed >= 0) step(d.processed);
  }

  /* Errors raised by the inputs of this cycle, headroom returns included */
  fresh = d.wrong + state_errors - d.reported;
  d.reported = d.wrong + state_errors;
  return d.check ? fresh : 0;
}
