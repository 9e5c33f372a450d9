/* ============================================================================
 * etm_model.c : Electra-TM transaction-level reference model
 * ============================================================================
 */
#include "etm_model.h"
#include "etm_disc.h"

#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ----------------------------------------------------------------------------
 * Constants
 * ------------------------------------------------------------------------- */
#define NUM_GROUPS      512
#define NUM_PORTS       4
#define NUM_LEVELS      3
#define PRIO_CREDIT     4
#define NORMAL_CREDIT   16
#define EVENT_DEPTH     16
#define MAX_BURST_BYTES 16744448LL
#define TOKEN_FLOOR     (-(1LL << 32))   /* -2^24 bytes in 1/256 */
#define PEAK_ALLOWANCE  9216LL
#define PEAK_HR_TOP     ((1LL << 25) - 1)   /* peak headroom of an unlimited rate */
/* Replacement of an uncorrectable bucket word: 20 decisions in flight at the
   largest debit, the lowest bucket in operation, in 1/256 bytes */
#define TOKEN_LOWEST    (-((20LL * (16383 + 127 + 255)) << 8))

/* Releases within this many cycles of an enqueue may or may not have been
 * seen by admission, so a decision that depends on them is accepted either
 * way and resolved from the free-return stream. */
#define ADMIT_WINDOW    16

/* Enable and disable take effect within this many cycles of the response. */
#define ENABLE_LAG      32

/* A release reaches the scheduler's headroom within this many cycles. */
#define COMMIT_LAG      32

/* A configuration return is valid this many cycles after its write's cycle */
#define CONFIG_RETURN   7
#define RECENT_DEPTH    24

/* Picks of a written node kept until its configuration return gives K */
#define CLAMP_LOG       64
#define CLAMP_EARLY     16

/* Port select runs this many cycles ahead of the decision monitor, so a
 * priority credit returned in that time was not yet free at the choice. */
#define SELECT_LAG      6

#define REG_ID           0x0000
#define REG_BUILD        0x0004
#define REG_CTRL         0x0008
#define REG_STATUS       0x000C
#define REG_MAX_LEN      0x0010
#define REG_POOL_SIZE    0x0014
#define REG_PRIO_RESERVE 0x0018
#define REG_DYN_SHIFT    0x001C
#define REG_INT_STATUS   0x0020
#define REG_INT_ENABLE   0x0024
#define REG_EVENT        0x0028
#define REG_EVENT_LOST   0x002C
#define REG_DROP_INVALID 0x0030
#define REG_TIME         0x0034
#define REG_TBL_CMD      0x0080
#define REG_TBL_INDEX    0x0084
#define REG_TBL_STATUS   0x0088
#define REG_TBL_DATA0    0x0090
#define REG_SHD_COMMIT   0x00A0
#define REG_SHD_STATUS   0x00A4
#define REG_SHD_ERROR    0x00A8
#define REG_PORT_BASE    0x0100
#define REG_ECC_BASE     0x0200
#define REG_ECC_END      0x0280
#define REG_CLOSED_COUNT 0x0300
#define REG_CLOSED_NODE  0x0340
#define CLOSED_SLOTS     8
#define ECC_TABLES         16
#define ECC_TBL_TOK_QSTATE 7
#define ECC_TBL_TOK_QCFG   8
#define ECC_TBL_TOK_GCFG   12
#define ECC_TBL_SCH_APPEND 13
#define ECC_TBL_SCH_APPCPY 14
#define ECC_TBL_CFG_SHADOW 15

#define ETM_ID_VALUE     0x45544D10u

#define INT_EVENT        0
#define INT_EVENT_LOST   1
#define INT_FATAL        2
#define INT_ECC_CORR     3
#define INT_ECC_UNCORR   4
#define INT_INIT_DONE    5

#define TBL_OK           0
#define TBL_BAD_INDEX    1
#define TBL_NODE_BUSY    2
#define TBL_BAD_TABLE    3
#define TBL_ECC_ERROR    4

#define TBL_QUEUE_STATS  6
#define TBL_SUB_DROPS    9
#define TBL_QUEUE_SHADOW 10
#define TBL_GROUP_SHADOW 12

/* Commit queue: depth, SHD_STATUS fields, commits remembered while waiting */
#define SHD_DEPTH        8
#define SHD_FULL         (1u << 8)
#define SHD_REPEAT       (1u << 9)
#define SHD_ERROR        (1u << 10)
#define SHD_LIST         64
#define STAT_TABLES      4

/* Counter events are kept this long so that a table command can place the
 * ones that fall between its handshake and its response. */
#define STAT_LOG_SPAN    65536

#define RESP_OKAY        0
#define RESP_SLVERR      2
#define RESP_EITHER      (-1)

enum { D_PENDING = 0, D_ADMITTED, D_UNCERTAIN, D_DROPPED };

/* ----------------------------------------------------------------------------
 * State
 * ------------------------------------------------------------------------- */
typedef struct {
  uint32_t handle;
  int      queue;
  int      length;
  int      color;
  int64_t  t_enqueue;
  int      state;
  int      reason;        /* certain drop, or the drop of an uncertain one */
  int      may_admit;     /* uncertain: admission is one of the outcomes */
  int      in_reserve;    /* USED was at or above the normal pool limit for certain */
  int      next;          /* next entry of the queue list */
  int      picked;
  int      released;
  int      dec_port;
  int      dec_prio;
  int      dec_cflag;
  int      dec_debit;
  int64_t  t_pick;
} desc_t;

typedef struct {
  uint32_t entry[4];      /* configuration entry as written */
  uint32_t shadow[4];     /* shadow rate, burst and weight fields */
  int      shadow_bad;    /* a test planted an uncorrectable error in the shadow word */
  int      cutover;       /* open rate write, or -1 */
  int64_t  peak;          /* 1/256 bytes */
  int64_t  committed;
  int64_t  ts;
  int      ts_known;
  int      peak_exact;
  int      committed_exact;
  int64_t  peak_alt;      /* second scenario after a write applied late */
  int64_t  committed_alt;
  int64_t  ts_alt;
  int64_t  headroom_since; /* first release since reset or the last write */
  int      headroom_top;  /* the last release may have returned the top peak headroom */
  int      config_owed;   /* applied rate writes whose configuration return is still due */
  int      awaiting;      /* closed window kept until its return gives K, or -1 */
  int64_t  write_effect;  /* first record that picks on the headroom of the latest write */
  int64_t  write_margin;  /* lowest peak bucket less debits in flight at such a pick */
  int64_t  write_picks;
  int      clamp_watch;   /* written since the write check was turned on */
  int64_t  clamp_k;       /* K of the latest write, or -1 until its return */
  int64_t  clamp_k_prev;
  int      clamp_logged;
  int64_t  clamp_time[CLAMP_LOG];     /* picks waiting for K */
  int64_t  clamp_flight[CLAMP_LOG];
  int      clamp_seen[CLAMP_LOG];
  int      clamp_committed[CLAMP_LOG];
  int64_t  clamp_margin;  /* lowest peak bucket less debits in flight, from the write on */
  int64_t  clamp_picks;
  int64_t  clamp_exempt;
  int64_t  clamp_early;   /* checked picks within CLAMP_EARLY cycles of K */
  int64_t  clamp_zero;    /* picks checked for committed service at a zero committed rate */
  int64_t  bound;         /* peak bound bucket, 1/256 bytes */
  int      bound_valid;
  int64_t  recent_time[RECENT_DEPTH]; /* latest committed debits */
  int      recent_debit[RECENT_DEPTH];
  int      recent_pos;
  int64_t  bound_ts;
  int64_t  pending_debit;
  int      pending_count;
  int64_t  packets;
  int64_t  debit_bytes;
  int64_t  first_release;
  int64_t  last_release;
  int64_t  first_debit;
  int64_t  picks;
  int64_t  committed_picks;
  int64_t  peak_excess;   /* largest overshoot beyond rate x T + burst */
  int      closed_open;   /* closed by an error, picks on the old headroom */
  int      listed;        /* in the closed list, refused by admission */
  int64_t  close_time;    /* the fault was planted, found some time later */
  int64_t  open_start;    /* handshake of the write or commit that opens it */
  int64_t  open_end;      /* its response, or the end of the commit */
  int64_t  closed_first;  /* first release after the closure, -1 before it */
  int64_t  bucket_release;       /* handshake of the latest release */
  int64_t  before_high[2];       /* peak and committed refilled to it, before its debit */
  int64_t  park_release[2][2];   /* latest release that may leave the bucket below zero */
  int64_t  cancel_release[2][2]; /* latest release that leaves it at or above zero */
} node_t;

/* Faults that a test plants in a followed table, as the registers must show
   them once every planted word has been read */
typedef struct {
  int followed;
  int settled;
  int corr;
  int uncorr;
  int uncorr_repeats;     /* a double-bit word stays and is found again */
  int first_valid;
  int first_uncorr;
  int first_addr;
  int first_known;
  int singles;
  int doubles;
} ecc_ledger_t;

typedef struct {
  int head;               /* oldest entry not yet released */
  int pick;               /* oldest entry not yet picked */
  int tail;
  int occupancy;          /* admitted and released as applied to base */
} queue_list_t;

typedef struct {
  int64_t time;
  int     queue;
  int     sub;
} release_rec_t;

typedef struct {
  int *data;
  int  head;
  int  count;
  int  size;
} ring_t;

typedef struct {
  uint64_t packets;
  uint64_t bytes;
} counter_t;

typedef struct {
  int64_t time;
  int     table;
  int     index;
  int     bytes;
} counter_event_t;

/* Counter read waiting for its data words */
typedef struct {
  int      open;
  int      table;
  int      index;
  int      clear;
  int64_t  start;
  int64_t  end;
  uint32_t word[4];
  int      seen;
  int      done;
} counter_read_t;

/* A port budget for one cycle of each rate or burst write still open */
#define BUDGET_CASES  256
#define BUDGET_WRITES 4

typedef struct {
  int64_t  value;
  int64_t  time;
  uint32_t rate;
  uint32_t burst;
  int      applied;
} budget_case_t;

typedef struct {
  int      burst;
  uint32_t value;
  int64_t  start;
} budget_write_t;

typedef struct {
  budget_case_t  cases[BUDGET_CASES];
  int            count;
  budget_write_t writes[BUDGET_WRITES];
  int            write_count;
  int64_t        next_cycle;
} port_budget_t;

static struct {
  int subscribers;
  int queues_per_sub;
  int descriptors;
  int queues;
  int verbose;

  /* registers */
  uint32_t ctrl;
  uint32_t max_len;
  uint32_t pool_size;
  uint32_t prio_reserve;
  uint32_t dyn_shift;
  uint32_t int_status;
  uint32_t int_enable;
  uint32_t event_lost;
  uint32_t drop_invalid;
  uint32_t tbl_cmd;
  uint32_t tbl_index;
  uint32_t tbl_status;
  uint32_t tbl_data[4];
  uint32_t tbl_data_mask[4];
  uint32_t port_rate[NUM_PORTS];
  uint32_t port_burst[NUM_PORTS];
  uint32_t port_overhead[NUM_PORTS];
  uint32_t port_quantum[NUM_PORTS];
  int      init_done;
  int64_t  enable_change;

  /* events */
  uint32_t events[EVENT_DEPTH];
  int      event_head;
  int      event_count;
  int      event_fuzzy;
  int      int_fuzzy;
  int      fault_planted;
  ecc_ledger_t ecc[ECC_TABLES];

  /* tables */
  node_t  *nodes[NUM_LEVELS];
  int      node_count[NUM_LEVELS];

  /* descriptors and queues */
  desc_t       *desc;
  int           desc_count;
  int           desc_size;
  queue_list_t *qlist;
  int          *sub_occupancy;
  int           used;
  ring_t        pending;     /* enqueues not yet evaluated */
  ring_t        expect_free; /* drops in drop order */
  int          *uncertain;
  int           uncertain_count;
  int           uncertain_size;
  release_rec_t *releases;
  int           release_head;
  int           release_count;
  int           release_size;

  /* counter tables: sent and dropped, queue and subscriber */
  counter_t       *counters[STAT_TABLES];
  counter_t       *counter_totals[STAT_TABLES];
  unsigned char   *counter_unknown[STAT_TABLES];
  counter_event_t *counter_log;
  int              counter_log_count;
  int              counter_log_size;
  int64_t          counter_log_latest;
  counter_read_t   counter_read;

  /* shadow commits accepted and not yet applied, oldest first */
  uint32_t shd_commit;
  int      shd_level[SHD_LIST];
  int      shd_index[SHD_LIST];
  int      shd_count;
  uint32_t shd_applied;
  int      shd_repeat;
  int      shd_repeat_unknown;
  int      shd_error;
  uint32_t shd_error_node;
  int64_t  shd_event;
  int64_t  shd_repeat_event;

  /* CTRL write taken but not yet answered */
  int      ctrl_pending;
  uint32_t ctrl_pending_value;

  /* in flight and ports */
  int     credits[NUM_PORTS][2];
  int64_t credit_full_time[NUM_PORTS];
  int64_t prio_release_time[NUM_PORTS][PRIO_CREDIT];
  int     prio_release_pos[NUM_PORTS];
  port_budget_t budget[NUM_PORTS];
  int64_t pause_since[NUM_PORTS];
  int64_t last_release_time;
  int64_t last_enqueue_time;
  int     band_check_lag;
  int     clamp_lag[NUM_LEVELS];  /* write check off when negative */
  int     last_debit;
  int64_t last_step;

  /* results */
  int checks;
  int errors;
  int drops[16];
  int closed_lost;        /* closings that found their level's list full */
  int drops_priority[16];
  int admitted[2];        /* admissions of normal and priority descriptors */
  int admitted_reserve;   /* priority admissions into the reserve */
} m;

/* ----------------------------------------------------------------------------
 * Reporting
 * ------------------------------------------------------------------------- */
static int fail(int64_t now, const char *format, ...) {
  va_list args;
  m.errors++;
  if (m.errors <= 60) {
    printf("MODEL ERROR @%lld: ", (long long)now);
    va_start(args, format);
    vprintf(format, args);
    va_end(args);
    printf("\n");
    fflush(stdout);
  }
  return 1;
}

static int check(int64_t now, int good, const char *format, ...) {
  va_list args;
  m.checks++;
  if (good) return 0;
  m.errors++;
  if (m.errors <= 60) {
    printf("MODEL ERROR @%lld: ", (long long)now);
    va_start(args, format);
    vprintf(format, args);
    va_end(args);
    printf("\n");
    fflush(stdout);
  }
  return 1;
}

/* ----------------------------------------------------------------------------
 * Rings and lists
 * ------------------------------------------------------------------------- */
static void ring_clear(ring_t *ring) {
  ring->head = 0;
  ring->count = 0;
}

static void ring_push(ring_t *ring, int value) {
  if (ring->count == ring->size) {
    int  size = ring->size ? ring->size * 2 : 1024;
    int *data = (int *)malloc(sizeof(int) * size);
    for (int i = 0; i < ring->count; i++)
      data[i] = ring->data[(ring->head + i) % ring->size];
    free(ring->data);
    ring->data = data;
    ring->head = 0;
    ring->size = size;
  }
  ring->data[(ring->head + ring->count) % ring->size] = value;
  ring->count++;
}

static int ring_front(const ring_t *ring) { return ring->data[ring->head]; }

static int ring_at(const ring_t *ring, int i) {
  return ring->data[(ring->head + i) % ring->size];
}

static void ring_pop(ring_t *ring) {
  ring->head = (ring->head + 1) % ring->size;
  ring->count--;
}

/* ----------------------------------------------------------------------------
 * Codes and bucket arithmetic
 * ------------------------------------------------------------------------- */
static int64_t burst_of(uint32_t code) {
  int exponent = (code >> 8) & 0xF;
  int fraction = code & 0xFF;
  return ((int64_t)(256 + fraction) << exponent) << 8;
}

/* Refill to now, truncated to 8 fraction bits, capped at the burst */
static int64_t refill(int64_t value, int64_t burst, uint32_t code, int64_t dt) {
  int exponent = (code >> 11) & 0x1F;
  int fraction = code & 0x7FF;
  if (dt < 0) dt = 0;
  if (exponent == 31) return burst;
  if (exponent != 0) {
    int64_t product = (int64_t)(2048 + fraction) * dt;
    int     shift = exponent - 21;
    value += shift >= 0 ? (product << shift) : (product >> -shift);
  }
  return value < burst ? value : burst;
}

static uint32_t peak_rate(const node_t *n) { return n->entry[1] & 0xFFFF; }
static uint32_t committed_rate(const node_t *n) { return n->entry[1] >> 16; }
static int64_t  peak_burst(const node_t *n) { return burst_of(n->entry[2] & 0xFFF); }
static int64_t  committed_burst(const node_t *n) {
  return burst_of((n->entry[2] >> 16) & 0xFFF);
}

double etm_model_rate_value(int code) {
  int exponent = (code >> 11) & 0x1F;
  int fraction = code & 0x7FF;
  if (exponent == 0) return 0.0;
  if (exponent == 31) return 1e30;
  return (2048.0 + fraction) * ldexp(1.0, exponent - 29);
}

int etm_model_rate_code(double bytes_per_cycle) {
  int    exponent;
  double mantissa, scaled, whole;
  long   fraction;
  if (bytes_per_cycle <= 0.0) return 0;
  mantissa = frexp(bytes_per_cycle, &exponent); /* value = mantissa x 2^exp */
  exponent = exponent - 1 + 18;                 /* (2048+F) x 2^(E-29) */
  scaled = (mantissa * 2.0 - 1.0) * 2048.0;
  whole = floor(scaled);
  fraction = (long)whole;
  if (scaled - whole > 0.5 || (scaled - whole == 0.5 && (fraction & 1))) fraction++;
  if (fraction == 2048) {
    fraction = 0;
    exponent++;
  }
  if (exponent < 1) return (1 << 11);
  if (exponent > 30) return 0xF7FF;
  return (exponent << 11) | (int)fraction;
}

int etm_model_burst_code(int bytes) {
  for (int exponent = 0; exponent < 16; exponent++) {
    int64_t units = ((int64_t)bytes + (1LL << exponent) - 1) >> exponent;
    if (units <= 511) return (exponent << 8) | (units < 256 ? 0 : (int)(units - 256));
  }
  return 0xFFF;
}

/* ----------------------------------------------------------------------------
 * Configuration tables
 * ------------------------------------------------------------------------- */
static const uint32_t entry_mask[3][4] = {
    {0x8001FFFFu, 0xFFFFFFFFu, 0x0FFF0FFFu, 0x000000FFu},
    {0xFF0101FFu, 0xFFFFFFFFu, 0x0FFF0FFFu, 0x01FFFFFFu},
    {0x00000003u, 0xFFFFFFFFu, 0x0FFF0FFFu, 0x000000FFu},
};

/* Fields held by the shadow tables */
static const uint32_t shadow_mask[4] = {0x00000000u, 0xFFFFFFFFu, 0x0FFF0FFFu, 0x000000FFu};

static void node_defaults(int level, node_t *n) {
  memset(n, 0, sizeof(*n));
  n->entry[1] = 0x0000FFFFu;
  n->entry[2] = 0x0FFF0FFFu;
  n->entry[3] = 1;
  n->shadow[1] = n->entry[1];
  n->shadow[2] = n->entry[2];
  n->shadow[3] = 1;
  if (level == ETM_LEVEL_QUEUE) n->entry[0] = 0x80000000u | (uint32_t)m.descriptors;
  if (level == ETM_LEVEL_SUB) n->entry[3] |= (uint32_t)m.descriptors << 8;
  n->peak = MAX_BURST_BYTES << 8;
  n->committed = MAX_BURST_BYTES << 8;
  n->ts = 0;
  n->ts_known = 1;
  n->peak_exact = 1;
  n->committed_exact = 1;
  n->peak_alt = n->peak;
  n->committed_alt = n->committed;
  n->ts_alt = 0;
  n->headroom_since = -1;
  n->headroom_top = 0;
  n->write_effect = -1;
  n->write_margin = INT64_MAX;
  n->clamp_watch = 0;
  n->clamp_k = -1;
  n->clamp_k_prev = -1;
  n->clamp_logged = 0;
  n->clamp_margin = INT64_MAX;
  n->clamp_picks = 0;
  n->clamp_exempt = 0;
  n->clamp_early = 0;
  n->clamp_zero = 0;
  n->awaiting = -1;
  n->first_release = -1;
  n->cutover = -1;
  n->bucket_release = -1;
  for (int i = 0; i < 4; i++) {
    n->park_release[i / 2][i % 2] = -1;
    n->cancel_release[i / 2][i % 2] = -1;
  }
  for (int i = 0; i < RECENT_DEPTH; i++) n->recent_time[i] = -1000000;
  n->last_release = -1;
  n->closed_open = 0;
  n->closed_first = -1;
  n->listed = 0;
}

static int sub_of(int queue) { return queue / m.queues_per_sub; }
static void counter_reset(void);
static void cutover_reset(void);
static void owed_reset(void);
static int group_of_sub(int sub) { return m.nodes[ETM_LEVEL_SUB][sub].entry[0] & 0x1FF; }
static int port_of_group(int group) {
  if (m.ctrl & 2) return 0;
  return m.nodes[ETM_LEVEL_GROUP][group].entry[0] & 0x3;
}
static int sub_prio_enable(int sub) { return (m.nodes[ETM_LEVEL_SUB][sub].entry[0] >> 16) & 1; }
static int sub_adjust(int sub) { return (int8_t)(m.nodes[ETM_LEVEL_SUB][sub].entry[0] >> 24); }
/* ----------------------------------------------------------------------------
 * Configuration for the discipline model
 * ------------------------------------------------------------------------- */
int etm_cfg_quantum(int port) { return (int)m.port_quantum[port]; }
int etm_cfg_overhead(int port) { return (int)m.port_overhead[port]; }
int etm_cfg_port_rate(int port) { return (int)m.port_rate[port]; }
int etm_cfg_port_burst(int port) { return (int)m.port_burst[port]; }
int etm_cfg_mode_100g(void) { return (int)((m.ctrl >> 1) & 1); }
int etm_cfg_enabled(void) { return (int)(m.ctrl & 1); }

static int is_priority(int queue) {
  return (queue % m.queues_per_sub) == 0 && sub_prio_enable(sub_of(queue));
}

/* ----------------------------------------------------------------------------
 * Set-up
 * ------------------------------------------------------------------------- */
static void free_state(void) {
  for (int level = 0; level < NUM_LEVELS; level++) {
    free(m.nodes[level]);
    m.nodes[level] = NULL;
  }
  free(m.qlist);
  free(m.sub_occupancy);
  m.qlist = NULL;
  m.sub_occupancy = NULL;
}

void etm_model_reset(void) {
  int counts[NUM_LEVELS] = {m.queues, m.subscribers, NUM_GROUPS};
  free_state();
  cutover_reset();
  owed_reset();
  for (int level = 0; level < NUM_LEVELS; level++) {
    m.node_count[level] = counts[level];
    m.nodes[level] = (node_t *)malloc(sizeof(node_t) * counts[level]);
    for (int i = 0; i < counts[level]; i++) node_defaults(level, &m.nodes[level][i]);
  }
  m.qlist = (queue_list_t *)malloc(sizeof(queue_list_t) * m.queues);
  for (int q = 0; q < m.queues; q++) {
    m.qlist[q].head = -1;
    m.qlist[q].pick = -1;
    m.qlist[q].tail = -1;
    m.qlist[q].occupancy = 0;
  }
  m.sub_occupancy = (int *)calloc(m.subscribers, sizeof(int));
  m.used = 0;
  m.desc_count = 0;
  ring_clear(&m.pending);
  ring_clear(&m.expect_free);
  m.uncertain_count = 0;
  m.release_head = 0;
  m.release_count = 0;

  m.ctrl = 0;
  m.max_len = 9216;
  m.pool_size = m.descriptors;
  m.prio_reserve = 0;
  m.dyn_shift = 0x210;
  m.int_status = 0;
  m.int_enable = 0;
  m.event_lost = 0;
  m.drop_invalid = 0;
  m.tbl_cmd = 0;
  m.tbl_index = 0;
  m.tbl_status = 0;
  for (int i = 0; i < 4; i++) {
    m.tbl_data[i] = 0;
    m.tbl_data_mask[i] = 0xFFFFFFFFu;
  }
  for (int p = 0; p < NUM_PORTS; p++) {
    m.port_rate[p] = 0x07D0;
    m.port_burst[p] = 16384;
    m.port_overhead[p] = 20;
    m.port_quantum[p] = 256;
    m.credits[p][0] = 0;
    m.credits[p][1] = 0;
    m.credit_full_time[p] = -1000000;
    for (int i = 0; i < PRIO_CREDIT; i++) m.prio_release_time[p][i] = -1000000;
    m.prio_release_pos[p] = 0;
    memset(&m.budget[p], 0, sizeof m.budget[p]);
    m.budget[p].count = 1;
    m.budget[p].cases[0].rate = m.port_rate[p];
    m.budget[p].cases[0].burst = m.port_burst[p];
    m.pause_since[p] = -1;
  }
  m.init_done = 0;
  m.enable_change = 0;
  m.event_head = 0;
  m.event_count = 0;
  m.event_fuzzy = 0;
  m.int_fuzzy = 0;
  m.fault_planted = 0;
  memset(m.ecc, 0, sizeof(m.ecc));
  m.closed_lost = 0;
  m.last_release_time = -1000000;
  m.last_enqueue_time = -1000000;
  m.ctrl_pending = 0;
  m.shd_commit = 0;
  m.shd_count = 0;
  m.shd_applied = 0;
  m.shd_repeat = 0;
  m.shd_repeat_unknown = 0;
  m.shd_error = 0;
  m.shd_error_node = 0;
  m.shd_event = -1000000;
  m.shd_repeat_event = -1000000;
  counter_reset();
  disc_reset();
}

int etm_model_init(int subscribers, int queues_per_sub, int descriptors) {
  m.subscribers = subscribers;
  m.queues_per_sub = queues_per_sub;
  m.descriptors = descriptors;
  m.queues = subscribers * queues_per_sub;
  m.checks = 0;
  m.errors = 0;
  memset(m.drops, 0, sizeof(m.drops));
  memset(m.drops_priority, 0, sizeof(m.drops_priority));
  memset(m.admitted, 0, sizeof(m.admitted));
  m.admitted_reserve = 0;
  for (int level = 0; level < NUM_LEVELS; level++) m.clamp_lag[level] = -1;
  disc_init(subscribers, queues_per_sub);
  etm_model_reset();
  return 0;
}

void etm_model_set_verbose(int level) {
  m.verbose = level;
  disc_set_verbose(level);
}

void etm_model_set_band_check(int lag) {
  m.band_check_lag = lag;
}

void etm_model_set_discipline(int on) { disc_set_check(on); }

void etm_model_set_write_check(int group_lag, int lag) {
  m.clamp_lag[ETM_LEVEL_GROUP] = group_lag;
  m.clamp_lag[ETM_LEVEL_SUB] = lag;
  m.clamp_lag[ETM_LEVEL_QUEUE] = lag;
}

int etm_model_discipline(int what) { return disc_count(what); }

/* ----------------------------------------------------------------------------
 * Scheduler events, sampled every cycle
 * ------------------------------------------------------------------------- */
void etm_model_sched_notice(int64_t now, int queue, int length) {
  disc_notice(now, queue, length);
}

void etm_model_sched_refill(int64_t now, int chain, int start, int queue) {
  disc_refill(now, chain, start, queue);
}

void etm_model_sched_sent(int64_t now, int chain) { disc_sent(now, chain); }

void etm_model_sched_fill(int64_t now, int queue) { disc_fill(now, queue); }

void etm_model_sched_release(int64_t now, int tag, int port, int prio, int debit) {
  disc_release(now, tag, port, prio, debit);
}

void etm_model_sched_budget(int64_t now, int port, int64_t ahead) { disc_budget(now, port, ahead); }

void etm_model_sched_headroom(int64_t now, int tag, int64_t queue_peak, int64_t queue_committed,
                              int64_t sub_peak, int64_t sub_committed, int64_t group_peak,
                              int64_t group_committed) {
  int64_t value[6] = {queue_peak, queue_committed, sub_peak, sub_committed, group_peak,
                      group_committed};
  disc_headroom(now, tag, value);
}

void etm_model_sched_wake(int64_t now, int level, int node, int kind, int64_t value) {
  disc_wake(now, level, node, kind, value);
}

void etm_model_sched_request(int64_t now, int table, int write, int index, int word0, int word1,
                             int word2, int word3) {
  uint32_t entry[4] = {(uint32_t)word0, (uint32_t)word1, (uint32_t)word2, (uint32_t)word3};
  disc_request(now, table, write, index, entry);
}

void etm_model_sched_table(int64_t now, int busy, int table, int write, int index, int word0,
                           int word1, int word2, int word3) {
  uint32_t entry[4] = {(uint32_t)word0, (uint32_t)word1, (uint32_t)word2, (uint32_t)word3};
  disc_table(now, busy, table, write, index, entry);
}

void etm_model_sched_append(int64_t now, int bits, int sub, int second_bits, int second_sub) {
  disc_append(now, bits, sub, second_bits, second_sub);
}

/* A wrong choice fails every test unless a test turns the check off */
static int disc_strict = 1;

void etm_model_discipline_strict(int on) { disc_strict = on; }

int etm_model_sched_tick(int64_t now, int valid, int spent, int64_t low, int64_t high) {
  int errors = disc_tick(now, valid, spent, (uint64_t)low, (uint64_t)high);
  if (!disc_strict) return 0;
  m.errors += errors;
  return errors;
}

void etm_model_init_done(int64_t now) {
  (void)now;
  if (!m.init_done) m.int_status |= 1u << INT_INIT_DONE;
  m.init_done = 1;
}

int etm_model_checks(void) { return m.checks; }
int etm_model_last_debit(void) { return m.last_debit; }
int etm_model_errors(void) { return m.errors; }
int etm_model_drops(int reason) { return reason >= 0 && reason < 16 ? m.drops[reason] : 0; }
int etm_model_drops_priority(int reason) {
  return reason >= 0 && reason < 16 ? m.drops_priority[reason] : 0;
}
int etm_model_admitted(int what) {
  switch (what) {
    case ETM_ADM_NORMAL: return m.admitted[0];
    case ETM_ADM_PRIORITY: return m.admitted[1];
    case ETM_ADM_RESERVE: return m.admitted_reserve;
    default: return 0;
  }
}

/* ----------------------------------------------------------------------------
 * Admission
 * ------------------------------------------------------------------------- */
static void push_event(int queue, int reason, int color) {
  if (m.event_count < EVENT_DEPTH) {
    m.events[(m.event_head + m.event_count) % EVENT_DEPTH] =
        0x80000000u | ((uint32_t)color << 20) | ((uint32_t)reason << 16) | (queue & 0xFFFF);
    m.event_count++;
    m.int_status |= 1u << INT_EVENT;
  } else {
    if (m.event_lost < 0xFFFF) m.event_lost++;
    m.int_status |= 1u << INT_EVENT_LOST;
  }
}

/* A listed node refuses descriptors whose handshake is before the command
   that opens it and admits those after its response. In between either
   outcome is possible, which the two bounds of the check carry. A closing
   is certain once the test has waited a pass after the plant. */
static int node_closed(const node_t *n, int level, int64_t t, int worst) {
  if (!n->listed || t < n->close_time) return 0;
  if (!worst && !m.ecc[ECC_TBL_TOK_QCFG + 2 * level].settled) return 0;
  if (n->open_end < 0) return 1;
  return worst ? t <= n->open_end : t < n->open_start;
}

static int path_closed(int queue, int64_t t, int worst) {
  int sub = sub_of(queue);
  return node_closed(&m.nodes[ETM_LEVEL_QUEUE][queue], ETM_LEVEL_QUEUE, t, worst) ||
         node_closed(&m.nodes[ETM_LEVEL_SUB][sub], ETM_LEVEL_SUB, t, worst) ||
         node_closed(&m.nodes[ETM_LEVEL_GROUP][group_of_sub(sub)], ETM_LEVEL_GROUP, t, worst);
}

/* A write or commit of a node's configuration takes it off the list */
static void node_open(node_t *n, int64_t start, int64_t end) {
  if (!n->listed || n->open_end >= 0) return;
  n->open_start = start;
  n->open_end = end;
}

/* Nodes of a level listed at a time, and whether an opening around it
   leaves the count open */
static int listed_count(int level, int64_t at, int *unsure) {
  int count = 0;
  for (int i = 0; i < m.node_count[level]; i++) {
    const node_t *n = &m.nodes[level][i];
    if (!n->listed) continue;
    if (n->open_end < 0 || n->open_start > at) count++;
    else if (n->open_end > at && unsure) *unsure = 1;
  }
  return count;
}

/* A closing takes a free slot of its level's list, eight in all */
static void list_close(int level, int index, int64_t now) {
  node_t *n = &m.nodes[level][index];
  if (n->listed && n->open_end < 0) return;
  n->listed = 0;
  if (listed_count(level, now, NULL) >= CLOSED_SLOTS) {
    if (m.closed_lost < 255) m.closed_lost++;
    return;
  }
  n->listed = 1;
  n->open_end = -1;
  n->close_time = now;
}

/* Pool limit of a queue's descriptors: POOL_SIZE for a priority queue,
   POOL_SIZE - PRIO_RESERVE (saturating) for a normal one */
static uint32_t pool_limit(int queue) {
  if (is_priority(queue)) return m.pool_size;
  return m.pool_size > m.prio_reserve ? m.pool_size - m.prio_reserve : 0;
}

/* The checks of the Interface Specification, section 4, in its order: the
   pool check after the queue's static check and ahead of its dynamic
   check, so that a descriptor at its pool limit is dropped with POOL
   whatever DYN_SHIFT holds */
static int admit_check(const desc_t *d, int qocc, int socc, int used, int worst) {
  int      queue = d->queue;
  int      sub;
  uint32_t free_count, shift;
  if (queue >= m.queues) return ETM_DROP_INVALID_QUEUE;
  if (d->length == 0) return ETM_DROP_ZERO_LENGTH;
  if ((uint32_t)d->length > m.max_len) return ETM_DROP_OVERSIZE;
  if (d->color == 3) return ETM_DROP_COLOR;
  if (!(m.nodes[ETM_LEVEL_QUEUE][queue].entry[0] >> 31)) return ETM_DROP_QUEUE_DISABLED;
  if (path_closed(queue, d->t_enqueue, worst)) return ETM_DROP_CLOSED;
  if ((uint32_t)qocc >= (m.nodes[ETM_LEVEL_QUEUE][queue].entry[0] & 0x1FFFF))
    return ETM_DROP_QUEUE_STATIC;
  if ((uint32_t)used >= pool_limit(queue)) return ETM_DROP_POOL;
  free_count = (uint32_t)used < m.pool_size ? m.pool_size - (uint32_t)used : 0;
  shift = (m.dyn_shift >> (4 * d->color)) & 0xF;
  if ((uint32_t)qocc >= (free_count >> shift)) return ETM_DROP_QUEUE_DYNAMIC;
  sub = sub_of(queue);
  if ((uint32_t)socc >= ((m.nodes[ETM_LEVEL_SUB][sub].entry[3] >> 8) & 0x1FFFF))
    return ETM_DROP_SUB_STATIC;
  if (used >= m.descriptors) return ETM_DROP_NO_DESCRIPTOR;
  return ETM_DROP_NONE;
}

/* Admissions by class, and those that took the reserve: a priority
   descriptor admitted while even the lowest USED that admission can have
   seen was at or above the normal limit */
static void count_admission(const desc_t *d) {
  int prio = is_priority(d->queue);
  m.admitted[prio]++;
  if (prio && d->in_reserve) m.admitted_reserve++;
}

static void count_in(int queue, int delta) {
  m.qlist[queue].occupancy += delta;
  m.sub_occupancy[sub_of(queue)] += delta;
  m.used += delta;
}

static void list_append(int index) {
  desc_t       *d = &m.desc[index];
  queue_list_t *list = &m.qlist[d->queue];
  d->next = -1;
  if (list->tail >= 0) m.desc[list->tail].next = index;
  list->tail = index;
  if (list->head < 0) list->head = index;
  if (list->pick < 0) list->pick = index;
}

/* ----------------------------------------------------------------------------
 * Counter tables
 * ------------------------------------------------------------------------- */
static int counter_level(int table) { return (table & 1) ? ETM_LEVEL_SUB : ETM_LEVEL_QUEUE; }

static void counter_log_push(int table, int index, int bytes, int64_t time) {
  counter_event_t *e;
  if (time > m.counter_log_latest) m.counter_log_latest = time;
  if (m.counter_log_count == m.counter_log_size) {
    int kept = 0;
    for (int i = 0; i < m.counter_log_count; i++)
      if (m.counter_log[i].time >= m.counter_log_latest - STAT_LOG_SPAN)
        m.counter_log[kept++] = m.counter_log[i];
    m.counter_log_count = kept;
  }
  if (m.counter_log_count * 2 >= m.counter_log_size) {
    m.counter_log_size = m.counter_log_size ? m.counter_log_size * 2 : 4096;
    m.counter_log =
        (counter_event_t *)realloc(m.counter_log, sizeof(counter_event_t) * m.counter_log_size);
  }
  e = &m.counter_log[m.counter_log_count++];
  e->time = time;
  e->table = table;
  e->index = index;
  e->bytes = bytes;
}

/* Queue counter of table 0 (sent) or 2 (dropped), subscriber counter after it */
static void counter_add(int table, int queue, int bytes, int64_t time) {
  int ids[2] = {queue, sub_of(queue)};
  for (int i = 0; i < 2; i++) {
    counter_t *c = &m.counters[table + i][ids[i]];
    counter_t *total = &m.counter_totals[table + i][ids[i]];
    c->packets++;
    c->bytes += (uint64_t)bytes;
    total->packets++;
    total->bytes += (uint64_t)bytes;
    counter_log_push(table + i, ids[i], bytes, time);
  }
}

static void counter_reset(void) {
  int counts[STAT_TABLES] = {m.queues, m.subscribers, m.queues, m.subscribers};
  for (int t = 0; t < STAT_TABLES; t++) {
    free(m.counters[t]);
    free(m.counter_totals[t]);
    free(m.counter_unknown[t]);
    m.counters[t] = (counter_t *)calloc(counts[t], sizeof(counter_t));
    m.counter_totals[t] = (counter_t *)calloc(counts[t], sizeof(counter_t));
    m.counter_unknown[t] = (unsigned char *)calloc(counts[t], 1);
  }
  m.counter_log_count = 0;
  m.counter_log_latest = 0;
  memset(&m.counter_read, 0, sizeof(m.counter_read));
}

/* Counter events of a node after a given cycle */
static counter_t counter_since(int table, int index, int64_t after) {
  counter_t sum = {0, 0};
  for (int i = 0; i < m.counter_log_count; i++) {
    const counter_event_t *e = &m.counter_log[i];
    if (e->table != table || e->index != index || e->time <= after) continue;
    sum.packets++;
    sum.bytes += (uint64_t)e->bytes;
  }
  return sum;
}

/* Enqueues up to a cycle that may still turn out as drops on a node */
static counter_t counter_open_drops(int table, int index, int64_t until) {
  counter_t sum = {0, 0};
  if (table < 2) return sum;
  for (int i = 0; i < m.pending.count + m.uncertain_count; i++) {
    const desc_t *d = &m.desc[i < m.pending.count ? ring_at(&m.pending, i)
                                                  : m.uncertain[i - m.pending.count]];
    if (d->queue >= m.queues || d->t_enqueue > until) continue;
    if ((table & 1 ? sub_of(d->queue) : d->queue) != index) continue;
    sum.packets++;
    sum.bytes += (uint64_t)d->length;
  }
  return sum;
}

/* A clear whose returned value was never read leaves the node unknown */
static void counter_read_close(void) {
  counter_read_t *r = &m.counter_read;
  if (r->open && r->clear && r->done != 3) m.counter_unknown[r->table][r->index] = 1;
  r->open = 0;
}

static void counter_read_open(int table, int index, int clear, int64_t start, int64_t end) {
  counter_read_t *r = &m.counter_read;
  counter_t      *c = &m.counters[table][index];
  counter_read_close();
  memset(r, 0, sizeof(*r));
  r->open = !m.counter_unknown[table][index];
  r->table = table;
  r->index = index;
  r->clear = clear;
  r->start = start;
  r->end = end;
  m.tbl_data[0] = (uint32_t)c->packets;
  m.tbl_data[1] = (uint32_t)(c->packets >> 32);
  m.tbl_data[2] = (uint32_t)c->bytes;
  m.tbl_data[3] = (uint32_t)(c->bytes >> 32);
  for (int i = 0; i < 4; i++) m.tbl_data_mask[i] = 0;
}

/* Field f (0 packets, 1 bytes) read back in full: every event up to the
 * command's handshake must be in it, none after its response, and a clear
 * keeps in the counter whatever the value left out. */
static int counter_field_check(int field, int64_t now) {
  counter_read_t *r = &m.counter_read;
  counter_t      *c = &m.counters[r->table][r->index];
  counter_t       late = counter_since(r->table, r->index, r->start);
  counter_t       after = counter_since(r->table, r->index, r->end);
  counter_t       open = counter_open_drops(r->table, r->index, r->end);
  uint64_t       *value = field ? &c->bytes : &c->packets;
  uint64_t        got = (uint64_t)r->word[2 * field] | ((uint64_t)r->word[2 * field + 1] << 32);
  uint64_t        low = *value - (field ? late.bytes : late.packets);
  uint64_t        high = *value - (field ? after.bytes : after.packets) +
                  (field ? open.bytes : open.packets);
  int             errors;
  static const char *names[STAT_TABLES] = {"QUEUE_STATS", "SUB_STATS", "QUEUE_DROPS", "SUB_DROPS"};

  if (m.counter_log_latest - r->start > STAT_LOG_SPAN) {
    m.counter_unknown[r->table][r->index] = 1;
    return 0;
  }
  errors = check(now, got - low <= high - low,
                 "%s %d %s read %llu, expected %llu to %llu", names[r->table], r->index,
                 field ? "bytes" : "packets", (unsigned long long)got, (unsigned long long)low,
                 (unsigned long long)high);
  if (r->clear) {
    if (got - low > high - low) got = low;
    *value -= got;
  }
  return errors;
}

static int counter_word_read(int word, uint32_t value, int64_t now) {
  counter_read_t *r = &m.counter_read;
  int             field = word >> 1, errors = 0;
  if (!r->open) return 0;
  r->word[word] = value;
  r->seen |= 1 << word;
  if (((r->seen >> (2 * field)) & 3) == 3 && !((r->done >> field) & 1)) {
    r->done |= 1 << field;
    errors = counter_field_check(field, now);
  }
  return errors;
}

static void record_drop(desc_t *d, int reason) {
  d->state = D_DROPPED;
  d->reason = reason;
  m.drops[reason]++;
  if (d->queue < m.queues && is_priority(d->queue)) m.drops_priority[reason]++;
  if (reason == ETM_DROP_INVALID_QUEUE) m.drop_invalid++;
  else counter_add(2, d->queue, d->length, d->t_enqueue);
  push_event(d->queue, reason, d->color);
}

static void uncertain_remove(int index) {
  for (int i = 0; i < m.uncertain_count; i++) {
    if (m.uncertain[i] == index) {
      m.uncertain[i] = m.uncertain[--m.uncertain_count];
      return;
    }
  }
}

static void resolve(int index, int admitted) {
  desc_t *d = &m.desc[index];
  if (d->state != D_UNCERTAIN) return;
  uncertain_remove(index);
  if (admitted) {
    d->state = D_ADMITTED;
    count_in(d->queue, 1);
    count_admission(d);
  } else {
    record_drop(d, d->reason);
  }
}

/* Apply releases that admission has seen for certain */
static void settle_releases(int64_t before) {
  while (m.release_count > 0) {
    release_rec_t *r = &m.releases[m.release_head];
    if (r->time > before) break;
    count_in(r->queue, -1);
    m.release_head = (m.release_head + 1) % m.release_size;
    m.release_count--;
  }
}

static void evaluate(int index, int64_t now) {
  desc_t *d = &m.desc[index];
  int     qhi = 0, shi = 0, uhi, qlo, slo, ulo, hi, lo;
  int     queue = d->queue < m.queues ? d->queue : 0;
  int     sub = sub_of(queue);
  int64_t horizon = d->t_enqueue + ADMIT_WINDOW;

  settle_releases(d->t_enqueue - ADMIT_WINDOW);

  /* Bounds of the occupancy that admission can have seen */
  qhi = m.qlist[queue].occupancy;
  shi = m.sub_occupancy[sub];
  uhi = m.used;
  for (int i = 0; i < m.uncertain_count; i++) {
    desc_t *u = &m.desc[m.uncertain[i]];
    if (!u->may_admit) continue;
    if (u->queue == queue) qhi++;
    if (sub_of(u->queue) == sub) shi++;
    uhi++;
  }
  qlo = m.qlist[queue].occupancy;
  slo = m.sub_occupancy[sub];
  ulo = m.used;
  for (int i = 0; i < m.release_count; i++) {
    release_rec_t *r = &m.releases[(m.release_head + i) % m.release_size];
    if (r->time > horizon || r->time > now) break;
    if (r->queue == queue) qlo--;
    if (r->sub == sub) slo--;
    ulo--;
  }

  hi = admit_check(d, qhi, shi, uhi, 1);
  lo = admit_check(d, qlo, slo, ulo, 0);
  d->in_reserve = d->queue < m.queues && ulo >= 0 &&
                  (uint32_t)ulo >= (m.pool_size > m.prio_reserve ? m.pool_size - m.prio_reserve : 0);

  if (hi == lo && hi == ETM_DROP_NONE) {
    d->state = D_ADMITTED;
    count_in(d->queue, 1);
    count_admission(d);
    list_append(index);
  } else if (hi == lo) {
    record_drop(d, hi);
    ring_push(&m.expect_free, index);
  } else {
    /* Both outcomes are possible: keep it open until the streams tell */
    d->state = D_UNCERTAIN;
    d->reason = hi;
    d->may_admit = lo == ETM_DROP_NONE;
    if (m.uncertain_count == m.uncertain_size) {
      m.uncertain_size = m.uncertain_size ? m.uncertain_size * 2 : 64;
      m.uncertain = (int *)realloc(m.uncertain, sizeof(int) * m.uncertain_size);
    }
    m.uncertain[m.uncertain_count++] = index;
    m.event_fuzzy = 1;
    m.int_fuzzy = 1;
    if (d->may_admit) list_append(index);
    ring_push(&m.expect_free, index);
    if (m.verbose)
      printf("MODEL @%lld: admission of handle %08x on queue %d is open (%d or %d)\n",
             (long long)now, d->handle, d->queue, hi, lo);
  }
}

static void evaluate_until(int64_t time, int64_t now) {
  while (m.pending.count > 0) {
    int index = ring_front(&m.pending);
    if (m.desc[index].t_enqueue > time) break;
    ring_pop(&m.pending);
    evaluate(index, now);
  }
}

int etm_model_enqueue(int handle, int queue, int length, int color, int64_t now) {
  desc_t *d;
  if (m.desc_count == m.desc_size) {
    m.desc_size = m.desc_size ? m.desc_size * 2 : 4096;
    m.desc = (desc_t *)realloc(m.desc, sizeof(desc_t) * m.desc_size);
  }
  d = &m.desc[m.desc_count];
  memset(d, 0, sizeof(*d));
  d->handle = (uint32_t)handle;
  d->queue = queue & 0xFFFF;
  d->length = length & 0x3FFF;
  d->color = color & 3;
  d->t_enqueue = now;
  d->state = D_PENDING;
  d->next = -1;
  ring_push(&m.pending, m.desc_count);
  m.desc_count++;
  m.last_enqueue_time = now;
  return 0;
}

static int owed_check(int64_t now);

int etm_model_step(int64_t now) {
  m.last_step = now;
  evaluate_until(now - ADMIT_WINDOW - 1, now);
  return owed_check(now);
}

/* ----------------------------------------------------------------------------
 * Free return
 * ------------------------------------------------------------------------- */
int etm_model_free(int handle, int64_t now) {
  int errors = 0;
  evaluate_until(now, now);
  while (m.expect_free.count > 0) {
    int     index = ring_front(&m.expect_free);
    desc_t *d = &m.desc[index];
    if (d->handle == (uint32_t)handle) {
      ring_pop(&m.expect_free);
      if (d->state == D_UNCERTAIN) resolve(index, 0);
      m.checks++;
      if (m.verbose > 1)
        printf("MODEL @%lld: free return %08x reason %d\n", (long long)now, handle, d->reason);
      return errors;
    }
    if (d->state == D_UNCERTAIN && d->may_admit) {
      ring_pop(&m.expect_free);
      resolve(index, 1);
      continue;
    }

    /* Resolved as admitted by its pick or release in the meantime */
    if (d->state == D_ADMITTED) {
      ring_pop(&m.expect_free);
      continue;
    }
    /* A certain drop is missing: look a little ahead before giving up */
    for (int i = 1; i < m.expect_free.count && i < 64; i++) {
      desc_t *later = &m.desc[ring_at(&m.expect_free, i)];
      if (later->handle == (uint32_t)handle) {
        errors += fail(now, "free return out of order: got %08x, expected %08x (queue %d reason %d)",
                       handle, d->handle, d->queue, d->reason);
        ring_pop(&m.expect_free);
        return errors;
      }
    }
    break;
  }
  errors += fail(now, "unexpected free return of handle %08x (%d drops expected)", handle,
                 m.expect_free.count);
  return errors;
}

/* ----------------------------------------------------------------------------
 * Decisions
 * ------------------------------------------------------------------------- */
static uint32_t field(int64_t low, int64_t high, int lsb, int width) {
  uint64_t lo = (uint64_t)low, hi = (uint64_t)high;
  uint64_t value;
  if (lsb >= 64)
    value = hi >> (lsb - 64);
  else if (lsb + width <= 64)
    value = lo >> lsb;
  else
    value = (lo >> lsb) | (hi << (64 - lsb));
  return (uint32_t)(value & ((1ULL << width) - 1));
}

/* ----------------------------------------------------------------------------
 * Cut-over of a rate write
 * ------------------------------------------------------------------------- */
#define CUTOVERS          8
#define CUTOVER_RELEASES  256

/* A configuration write or a commit switches a node's codes at one cycle a
 * of its window. Every release with its handshake before a uses the old
 * codes, the write then refills to a at the old rates and caps at the new
 * bursts, and every later release uses the new codes. The model runs every
 * a of the window from both scenarios held at the opening, because the
 * bucket is not monotonic in a once a cap is involved. */
typedef struct {
  int      used, waiting, table, level, index;
  int64_t  start;
  int64_t  known;         /* the write's cycle K, once its configuration return is seen */
  uint32_t old_entry[4], new_entry[4];
  int64_t  peak[2], committed[2], ts[2];
  int      count;
  int64_t  time[CUTOVER_RELEASES];
  int      debit[CUTOVER_RELEASES];
  int      committed_flag[CUTOVER_RELEASES];
} cutover_t;

static cutover_t cutovers[CUTOVERS];

static void cutover_reset(void) { memset(cutovers, 0, sizeof(cutovers)); }

/* An unlimited peak rate, under the old or the new codes of an open write */
static int peak_unlimited(const node_t *n) { return ((peak_rate(n) >> 11) & 0x1F) == 31; }

static int peak_maybe_unlimited(const node_t *n) {
  if (peak_unlimited(n)) return 1;
  return n->cutover >= 0 && ((cutovers[n->cutover].new_entry[1] >> 11) & 0x1F) == 31;
}

static void scenario_release(const node_t *n, int64_t *peak, int64_t *comm, int64_t ts,
                             int debit, int committed, int64_t now);

/* The cap of a write at the new bursts. A bucket whose old rate is unlimited
 * is set to the new burst, because its tokens were unbounded. */
static void write_cap(const uint32_t *old_entry, const node_t *codes, int64_t *p, int64_t *c) {
  int old_peak = (old_entry[1] >> 11) & 0x1F;
  int old_committed = (old_entry[1] >> 27) & 0x1F;
  if (old_peak == 31 || *p > peak_burst(codes)) *p = peak_burst(codes);
  if (old_committed == 31 || *c > committed_burst(codes)) *c = committed_burst(codes);
}

/* Buckets at time until with the cut-over at a, or never when a < 0. Every
 * release of the window is taken, as the node's own buckets take every
 * release seen so far even when asked for an earlier cycle. */
static void cutover_path(const cutover_t *w, int scenario, int64_t a, int64_t until,
                         int after_release, int64_t *peak, int64_t *committed) {
  node_t  codes;
  int64_t p = w->peak[scenario], c = w->committed[scenario], ts = w->ts[scenario];
  int     switched = 0;
  memcpy(codes.entry, w->old_entry, sizeof(codes.entry));
  for (int i = 0; i <= w->count; i++) {
    int64_t next = i < w->count ? w->time[i] : until;
    if (!switched && a >= 0 && a <= next) {
      p = refill(p, peak_burst(&codes), peak_rate(&codes), a - ts);
      c = refill(c, committed_burst(&codes), committed_rate(&codes), a - ts);
      memcpy(codes.entry, w->new_entry, sizeof(codes.entry));
      write_cap(w->old_entry, &codes, &p, &c);
      ts = a;
      switched = 1;
    }
    if (i == w->count) break;
    scenario_release(&codes, &p, &c, ts, w->debit[i], w->committed_flag[i], w->time[i]);
    ts = w->time[i];
  }
  if (after_release && until == ts) {
    *peak = p;
    *committed = c;
    return;
  }
  *peak = refill(p, peak_burst(&codes), peak_rate(&codes), until - ts);
  *committed = refill(c, committed_burst(&codes), committed_rate(&codes), until - ts);
}

/* Smallest and largest bucket at time until over every cut-over up to
 * last, and over no cut-over yet when pending is set */
static void cutover_range(const cutover_t *w, int64_t until, int64_t last, int pending,
                          int after_release, int64_t low[2], int64_t high[2]) {
  low[0] = low[1] = INT64_MAX;
  high[0] = high[1] = INT64_MIN;
  for (int scenario = 0; scenario < 2; scenario++) {
    for (int64_t a = pending ? -1 : w->start; a <= last; a = a < 0 ? w->start : a + 1) {
      /* Once the return has given K, the write is at K or not yet */
      if (w->known >= 0 && a != (until >= w->known ? w->known : -1)) continue;
      int64_t value[2];
      cutover_path(w, scenario, a, until, after_release, &value[0], &value[1]);
      for (int k = 0; k < 2; k++) {
        if (value[k] < low[k]) low[k] = value[k];
        if (value[k] > high[k]) high[k] = value[k];
      }
    }
  }
}

/* Buckets refilled to now. Just after a release at now they are taken as
 * the release left them, since an unlimited rate would refill them to the
 * burst again. */
static void node_range(const node_t *n, int64_t now, int after_release, int64_t low[2],
                       int64_t high[2]) {
  int64_t a, b;
  if (n->cutover >= 0) {
    const cutover_t *w = &cutovers[n->cutover];
    cutover_range(w, now, now, 1, after_release, low, high);
    return;
  }
  if (!after_release) {
    a = refill(n->peak, peak_burst(n), peak_rate(n), now - n->ts);
    b = refill(n->peak_alt, peak_burst(n), peak_rate(n), now - n->ts_alt);
    low[0] = a < b ? a : b;
    high[0] = a < b ? b : a;
    a = refill(n->committed, committed_burst(n), committed_rate(n), now - n->ts);
    b = refill(n->committed_alt, committed_burst(n), committed_rate(n), now - n->ts_alt);
    low[1] = a < b ? a : b;
    high[1] = a < b ? b : a;
    return;
  }
  a = now > n->ts ? refill(n->peak, peak_burst(n), peak_rate(n), now - n->ts) : n->peak;
  b = now > n->ts_alt ? refill(n->peak_alt, peak_burst(n), peak_rate(n), now - n->ts_alt)
                      : n->peak_alt;
  low[0] = a < b ? a : b;
  high[0] = a < b ? b : a;
  a = now > n->ts ? refill(n->committed, committed_burst(n), committed_rate(n), now - n->ts)
                  : n->committed;
  b = now > n->ts_alt
          ? refill(n->committed_alt, committed_burst(n), committed_rate(n), now - n->ts_alt)
          : n->committed_alt;
  low[1] = a < b ? a : b;
  high[1] = a < b ? b : a;
}

/* Largest and smallest value over every scenario of a node */
static int64_t peak_now(const node_t *n, int64_t now) {
  int64_t low[2], high[2];
  node_range(n, now, 0, low, high);
  return high[0];
}

static int64_t peak_low(const node_t *n, int64_t now) {
  int64_t low[2], high[2];
  node_range(n, now, 0, low, high);
  return low[0];
}

static int64_t committed_now(const node_t *n, int64_t now) {
  int64_t low[2], high[2];
  node_range(n, now, 0, low, high);
  return high[1];
}

/* Largest bucket value at a wake-up, whole bytes, for the wake-up check. A
 * release whose handshake is in the wake-up's own cycle can be missing from
 * the wake-up, so the bucket before its debit is taken. */
int64_t etm_bucket_high(int level, int index, int committed, int64_t now) {
  const node_t *n;
  if (level < 0 || level >= NUM_LEVELS || index < 0 || index >= m.node_count[level]) return 0;
  n = &m.nodes[level][index];
  if (n->bucket_release == now) return n->before_high[committed ? 1 : 0] >> 8;
  return (committed ? committed_now(n, now) : peak_now(n, now)) >> 8;
}

/* A wake-up of a kind taken in cycle w needs a release before w that may
 * have left that bucket below zero, and no later release before w that left
 * it at or above zero, because such a release cancels the older wake-ups.
 * Gives 1 when allowed, 0 when cancelled, -1 with no release to judge by. */
int etm_bucket_wake_allowed(int level, int index, int committed, int64_t now) {
  const node_t *n;
  int           set, kind = committed ? 1 : 0;
  if (level < 0 || level >= NUM_LEVELS || index < 0 || index >= m.node_count[level]) return -1;
  n = &m.nodes[level][index];
  set = n->bucket_release == now ? 1 : 0;
  if (n->park_release[set][kind] < 0 && n->cancel_release[set][kind] < 0) return -1;
  return n->park_release[set][kind] > n->cancel_release[set][kind];
}

static int debit_of(int queue, int length, int port) {
  int debit = length + sub_adjust(sub_of(queue)) + (int)m.port_overhead[port];
  return debit < 0 ? 0 : debit;
}

static int next_unpicked(int queue) {
  int index = m.qlist[queue].pick;
  while (index >= 0 && (m.desc[index].state == D_DROPPED || m.desc[index].picked))
    index = m.desc[index].next;
  m.qlist[queue].pick = index;
  return index;
}

static void describe_path(int queue, int64_t now) {
  int ids[3];
  ids[ETM_LEVEL_QUEUE] = queue;
  ids[ETM_LEVEL_SUB] = sub_of(queue);
  ids[ETM_LEVEL_GROUP] = group_of_sub(sub_of(queue));
  for (int level = 0; level < NUM_LEVELS; level++) {
    node_t *n = &m.nodes[level][ids[level]];
    printf("MODEL:   level %d node %d: peak %.1f bytes now (stored %.1f at %lld), committed %.1f, "
           "%d decisions and %lld bytes in flight, %lld released, rates %04x/%04x\n",
           level, ids[level], peak_now(n, now) / 256.0, n->peak / 256.0, (long long)n->ts,
           committed_now(n, now) / 256.0, n->pending_count, (long long)n->pending_debit,
           (long long)n->packets, peak_rate(n), committed_rate(n));
  }
}

/* Peak headroom well clear of anything in flight */
static int clear_peak(const node_t *n, int64_t now) {
  int64_t margin = (int64_t)(16383 + 127 + 255) << 8;
  return peak_low(n, now) - (n->pending_debit << 8) >= margin;
}

/* Committed headroom known to be at or above zero in the scheduler */
static int clear_committed(const node_t *n, int64_t now) {
  uint32_t exponent = (committed_rate(n) >> 11) & 0x1F;
  return exponent != 0 && n->committed_exact && n->packets > 0 && n->committed >= 0 &&
         now - n->last_release > m.band_check_lag && n->pending_count == 0;
}

/* A normal descriptor of the queue waiting longer than the lag */
static int waiting_normal(int queue, int64_t now) {
  int index;
  if (is_priority(queue)) return 0;
  index = next_unpicked(queue);
  return index >= 0 && m.desc[index].state == D_ADMITTED &&
         now - m.desc[index].t_enqueue >= m.band_check_lag &&
         clear_peak(&m.nodes[ETM_LEVEL_QUEUE][queue], now);
}

static int waiting_normal_sub(int sub, int64_t now) {
  if (!clear_peak(&m.nodes[ETM_LEVEL_SUB][sub], now)) return 0;
  for (int c = 0; c < m.queues_per_sub; c++)
    if (waiting_normal(sub * m.queues_per_sub + c, now)) return 1;
  return 0;
}

/* A committed node passed over for an excess pick at the same level */
static int passed_committed(int level, int port, int group, int sub, int64_t now) {
  if (level == ETM_LEVEL_GROUP) {
    for (int s = 0; s < m.subscribers; s++) {
      int g = group_of_sub(s);
      if (port_of_group(g) != port || !clear_committed(&m.nodes[ETM_LEVEL_GROUP][g], now)) continue;
      if (clear_peak(&m.nodes[ETM_LEVEL_GROUP][g], now) && waiting_normal_sub(s, now)) return g;
    }
  } else if (level == ETM_LEVEL_SUB) {
    for (int s = 0; s < m.subscribers; s++)
      if (s != sub && group_of_sub(s) == group &&
          clear_committed(&m.nodes[ETM_LEVEL_SUB][s], now) && waiting_normal_sub(s, now))
        return s;
  } else {
    for (int c = 0; c < m.queues_per_sub; c++) {
      int q = sub * m.queues_per_sub + c;
      if (clear_committed(&m.nodes[ETM_LEVEL_QUEUE][q], now) && waiting_normal(q, now)) return q;
    }
  }
  return -1;
}

static int first_headroom_pending(const node_t *n, int64_t now) {
  if (n->headroom_since < 0) return n->pending_count > 0;
  return now - n->headroom_since <= COMMIT_LAG;
}

/* Priority work that has waited too long behind a normal decision */
static int starved_priority(int port, int64_t now) {
  int lag = m.band_check_lag;
  if (m.credits[port][1] >= PRIO_CREDIT || now - m.credit_full_time[port] < lag) return -1;
  for (int sub = 0; sub < m.subscribers; sub++) {
    int     queue, index, group;
    node_t *nq, *ns, *ng;
    int64_t margin = (int64_t)(16383 + 127 + 255) << 8;
    if (!sub_prio_enable(sub)) continue;
    group = group_of_sub(sub);
    if (port_of_group(group) != port) continue;
    queue = sub * m.queues_per_sub;
    index = next_unpicked(queue);
    if (index < 0 || m.desc[index].state != D_ADMITTED) continue;
    if (now - m.desc[index].t_enqueue < lag) continue;
    nq = &m.nodes[ETM_LEVEL_QUEUE][queue];
    ns = &m.nodes[ETM_LEVEL_SUB][sub];
    ng = &m.nodes[ETM_LEVEL_GROUP][group];
    /* Headroom is 0 until the first release of a node has been applied, so
     * a decision in flight until then makes it ineligible whatever its
     * bucket holds */
    if (first_headroom_pending(nq, now) || first_headroom_pending(ns, now) ||
        first_headroom_pending(ng, now))
      continue;
    if (peak_low(nq, now - lag) - (nq->pending_debit << 8) < margin) continue;
    if (peak_low(ns, now - lag) - (ns->pending_debit << 8) < margin) continue;
    if (peak_low(ng, now - lag) - (ng->pending_debit << 8) < margin) continue;
    return queue;
  }
  return -1;
}

/* ----------------------------------------------------------------------------
 * Peak check from a rate or burst write on
 * ------------------------------------------------------------------------- */
static cutover_t *closed_window(int slot);

static const cutover_t *clamp_window(const node_t *n) {
  if (n->cutover >= 0 && !cutovers[n->cutover].waiting) return &cutovers[n->cutover];
  if (n->awaiting >= 0) return closed_window(n->awaiting);
  return NULL;
}

/* Peak bucket at cycle t after a write at k, with the first seen releases
 * of its window, the larger of the two scenarios */
static int64_t clamp_bucket(const cutover_t *w, int64_t k, int seen, int64_t t) {
  int64_t best = INT64_MIN;
  for (int scenario = 0; scenario < 2; scenario++) {
    node_t  codes;
    int64_t p = w->peak[scenario], c = w->committed[scenario], ts = w->ts[scenario];
    int     i = 0;
    memcpy(codes.entry, w->old_entry, sizeof(codes.entry));
    for (; i < seen && w->time[i] < k; i++) {
      scenario_release(&codes, &p, &c, ts, w->debit[i], w->committed_flag[i], w->time[i]);
      ts = w->time[i];
    }
    p = refill(p, peak_burst(&codes), peak_rate(&codes), k - ts);
    memcpy(codes.entry, w->new_entry, sizeof(codes.entry));
    write_cap(w->old_entry, &codes, &p, &c);
    ts = k;
    for (; i < seen; i++) {
      scenario_release(&codes, &p, &c, ts, w->debit[i], w->committed_flag[i], w->time[i]);
      ts = w->time[i];
    }
    if (t > ts) p = refill(p, peak_burst(&codes), peak_rate(&codes), t - ts);
    if (p > best) best = p;
  }
  return best;
}

/* A write that sets the committed rate to zero ends committed service */
static int clamp_zero_judge(node_t *n, int level, int index, int64_t t, const uint32_t *entry,
                            int committed) {
  if (((entry[1] >> 27) & 0x1F) != 0) return 0;
  n->clamp_zero++;
  return check(t, !committed,
               "pick of level %d node %d served on committed tokens after the write at %lld "
               "that set its committed rate to zero",
               level, index, (long long)n->clamp_k);
}

static int clamp_judge(node_t *n, int level, int index, int64_t t, int64_t headroom) {
  n->clamp_picks++;
  if (t - n->clamp_k <= CLAMP_EARLY) n->clamp_early++;
  if (headroom < n->clamp_margin) n->clamp_margin = headroom;
  return check(t, headroom >= 0,
               "pick of level %d node %d after its rate write at %lld: peak bucket less the "
               "debits in flight is %lld/256 bytes",
               level, index, (long long)n->clamp_k, (long long)headroom);
}

/* Every pick of a written node is held to its peak bucket less its debits
 * in flight, except the decisions already in flight when the write takes
 * effect. Until the configuration return gives K the pick is kept. */
static int clamp_pick(node_t *n, int level, int index, int64_t now, int committed) {
  const cutover_t *w = clamp_window(n);
  const uint32_t  *entry = n->entry;
  int              errors;
  if (n->clamp_k < 0) {
    if (w == NULL || n->clamp_logged == CLAMP_LOG)
      return fail(now, "pick of level %d node %d not kept for its write check", level, index);
    n->clamp_time[n->clamp_logged] = now;
    n->clamp_flight[n->clamp_logged] = n->pending_debit << 8;
    n->clamp_seen[n->clamp_logged] = w->count;
    n->clamp_committed[n->clamp_logged] = committed;
    n->clamp_logged++;
    return 0;
  }
  if (now <= n->clamp_k + m.clamp_lag[level]) {
    n->clamp_exempt++;
    return 0;
  }

  /* A return that comes before the write's response leaves the window open */
  if (n->cutover >= 0 && cutovers[n->cutover].known >= 0) entry = cutovers[n->cutover].new_entry;
  errors = clamp_zero_judge(n, level, index, now, entry, committed);
  if (((entry[1] >> 11) & 0x1F) == 31) return errors;
  return errors + clamp_judge(n, level, index, now, peak_now(n, now) - (n->pending_debit << 8));
}

/* The return gives K, so the kept picks are judged */
static int clamp_return(node_t *n, int level, int index, const cutover_t *w, int64_t k) {
  int errors = 0;
  n->clamp_k = k;
  for (int i = 0; i < n->clamp_logged; i++) {
    int64_t t = n->clamp_time[i];
    if (t <= k + m.clamp_lag[level]) {
      n->clamp_exempt++;
      continue;
    }
    errors += clamp_zero_judge(n, level, index, t, w->new_entry, n->clamp_committed[i]);
    if (((w->new_entry[1] >> 11) & 0x1F) == 31) continue;
    errors += clamp_judge(n, level, index, t,
                          clamp_bucket(w, k, n->clamp_seen[i], t) - n->clamp_flight[i]);
  }
  n->clamp_logged = 0;
  return errors;
}

int etm_model_decision(int64_t low, int64_t high, int spent, int64_t now) {
  int      errors = 0;
  int      port = field(low, high, 7, 2);
  int      prio = field(low, high, 9, 1);
  int      group = field(low, high, 10, 9);
  int      sub = field(low, high, 19, 14);
  int      queue = field(low, high, 33, 16);
  int      length = field(low, high, 49, 14);
  int      debit = field(low, high, 63, 15);
  int      cflag = field(low, high, 78, 3);
  int      bands[3];
  int      index, expect_prio, expect_debit, expect_port;
  int      ids[3];
  desc_t  *d;

  bands[ETM_LEVEL_QUEUE] = field(low, high, 85, 2);
  bands[ETM_LEVEL_SUB] = field(low, high, 83, 2);
  bands[ETM_LEVEL_GROUP] = field(low, high, 81, 2);

  evaluate_until(now, now);
  errors += check(now,
                  (m.ctrl & 1) || (m.ctrl_pending && (m.ctrl_pending_value & 1)) ||
                      now - m.enable_change < ENABLE_LAG,
                  "decision while CTRL.ENABLE is 0");
  if (spent) return errors;

  if (check(now, queue < m.queues, "decision for queue %d beyond the build", queue)) return errors + 1;
  errors += check(now, sub == sub_of(queue), "decision queue %d carries subscriber %d", queue, sub);
  sub = sub_of(queue);
  errors += check(now, group == group_of_sub(sub),
                  "decision queue %d carries group %d, subscriber %d is in group %d", queue, group,
                  sub, group_of_sub(sub));
  group = group_of_sub(sub);
  expect_port = port_of_group(group);
  errors += check(now, port == expect_port, "decision queue %d on port %d, expected port %d", queue,
                  port, expect_port);
  port = expect_port;

  /* Head of the queue */
  index = next_unpicked(queue);
  if (index >= 0 && m.desc[index].state == D_UNCERTAIN && m.desc[index].may_admit) resolve(index, 1);
  if (index < 0 || m.desc[index].state != D_ADMITTED) {
    return errors + fail(now, "pick of queue %d (subscriber %d, group %d, length %d) with no "
                         "admitted descriptor left", queue, sub, group, length);
  }
  d = &m.desc[index];
  errors += check(now, length == d->length,
                  "decision length %d on queue %d, head descriptor %08x has length %d", length, queue,
                  d->handle, d->length);

  expect_debit = debit_of(queue, d->length, port);
  errors += check(now, debit == expect_debit, "decision debit %d on queue %d, expected %d", debit,
                  queue, expect_debit);

  /* Bands and committed flags */
  expect_prio = is_priority(queue);
  errors += check(now, prio == expect_prio, "decision on queue %d has priority class %d, expected %d",
                  queue, prio, expect_prio);
  for (int level = 0; level < NUM_LEVELS; level++) {
    int band = bands[level];
    int flag = (cflag >> level) & 1;
    if (expect_prio) {
      errors += check(now, band == ETM_BAND_PRIO, "priority decision on queue %d: level %d band %d",
                      queue, level, band);
    } else {
      errors += check(now, band == ETM_BAND_COMMITTED || band == ETM_BAND_EXCESS,
                      "normal decision on queue %d: level %d band %d", queue, level, band);
      errors += check(now, flag == (band == ETM_BAND_COMMITTED),
                      "decision on queue %d: level %d band %d with committed flag %d", queue, level,
                      band, flag);
    }
  }

  /* Committed service needs committed headroom, allowing for releases
   * that the scheduler has not applied yet */
  for (int level = 0; level < NUM_LEVELS; level++) {
    int     node_index = level == ETM_LEVEL_QUEUE ? queue : (level == ETM_LEVEL_SUB ? sub : group);
    node_t *n = &m.nodes[level][node_index];
    int64_t unapplied = 0;
    if (!((cflag >> level) & 1)) continue;
    for (int i = 0; i < RECENT_DEPTH; i++)
      if (now - n->recent_time[i] <= COMMIT_LAG) unapplied += (int64_t)n->recent_debit[i] << 8;
    errors += check(now, committed_now(n, now) + unapplied >= 0,
                    "committed service of queue %d: level %d node %d has committed bucket %lld/256",
                    queue, level, node_index, (long long)committed_now(n, now));
  }

  /* Peak conformance at every level, before this decision's own debit */
  ids[ETM_LEVEL_QUEUE] = queue;
  ids[ETM_LEVEL_SUB] = sub;
  ids[ETM_LEVEL_GROUP] = group;
  for (int level = 0; level < NUM_LEVELS; level++) {
    node_t *n = &m.nodes[level][ids[level]];
    /* Until the headroom of a release is applied the scheduler holds the
     * largest value after reset, or its value from before a write. */
    int seen = n->headroom_since >= 0 && now - n->headroom_since > COMMIT_LAG;
    int written = n->write_effect >= 0 && now >= n->write_effect;
    /* The top headroom of an unlimited rate holds the node to nothing */
    if ((seen || written) && !n->headroom_top) {
      int64_t headroom = peak_now(n, now) - (n->pending_debit << 8);
      errors += check(now, headroom >= 0,
                      "pick of queue %d: level %d node %d not peak-eligible (bucket %lld/256, %lld "
                      "bytes in flight%s)",
                      queue, level, ids[level], (long long)peak_now(n, now),
                      (long long)n->pending_debit, written ? ", after a rate write" : "");
      if (written) {
        n->write_picks++;
        if (headroom < n->write_margin) n->write_margin = headroom;
      }
    }
    if (n->clamp_watch) errors += clamp_pick(n, level, ids[level], now, (cflag >> level) & 1);
    n->pending_debit += expect_debit;
    n->pending_count++;
    n->picks++;
    if ((cflag >> level) & 1) n->committed_picks++;
  }

  /* Credits */
  m.credits[port][prio]++;
  errors += check(now, m.credits[port][prio] <= (prio ? PRIO_CREDIT : NORMAL_CREDIT),
                  "port %d has %d %s decisions in flight", port, m.credits[port][prio],
                  prio ? "priority" : "normal");
  if (prio && m.credits[port][1] >= PRIO_CREDIT) m.credit_full_time[port] = now;
  if (!prio) {
    int seen = m.credits[port][1];
    for (int i = 0; i < PRIO_CREDIT; i++)
      if (now - m.prio_release_time[port][i] <= SELECT_LAG) seen++;
    if (seen >= PRIO_CREDIT) m.credit_full_time[port] = now;
  }

  /* Priority first at port select */
  if (!prio && m.band_check_lag > 0) {
    int waiting = starved_priority(port, now);
    if (check(now, waiting < 0,
              "normal decision on port %d while priority queue %d has waited %d cycles", port,
              waiting, m.band_check_lag)) {
      errors++;
      describe_path(waiting, now);
      printf("MODEL: port %d has %d priority and %d normal decisions in flight\n", port,
             m.credits[port][1], m.credits[port][0]);
    }
  }

  if (errors > 0)
    printf("MODEL: decision record port %d prio %d group %d sub %d queue %d length %d debit %d "
           "cflag %d bands %d/%d/%d\n",
           port, prio, group, sub, queue, length, debit, cflag, bands[ETM_LEVEL_GROUP],
           bands[ETM_LEVEL_SUB], bands[ETM_LEVEL_QUEUE]);
  /* Committed band ahead of the excess band at every level */
  if (!prio && m.band_check_lag > 0) {
    for (int level = ETM_LEVEL_GROUP; level >= 0; level--) {
      int other;
      if (bands[level] != ETM_BAND_EXCESS) continue;
      other = passed_committed(level, port, group, sub, now);
      if (check(now, other < 0,
                "excess pick of queue %d at level %d while committed node %d has waited %d cycles",
                queue, level, other, m.band_check_lag)) {
        errors++;
        describe_path(queue, now);
      }
    }
  }

  d->picked = 1;
  d->dec_port = port;
  d->dec_prio = prio;
  d->dec_cflag = cflag;
  d->dec_debit = expect_debit;
  d->t_pick = now;
  return errors;
}

/* ----------------------------------------------------------------------------
 * Dequeue stream
 * ------------------------------------------------------------------------- */
static void case_refill(budget_case_t *c, int64_t now) {
  int64_t burst = (int64_t)c->burst << 8;
  int64_t dt = now - c->time;
  if (dt > 0) {
    int64_t value = c->value + (int64_t)c->rate * dt;
    if (c->value < burst) c->value = value < burst ? value : burst;
    c->time = now;
  }
}

/* Cases of one rate, burst and state keep their order under every refill,
 * debit and write, and a presentation keeps a case whenever it keeps a lower
 * one, so only the highest of them is kept. */
static int same_kind(const budget_case_t *a, const budget_case_t *b) {
  return a->time == b->time && a->rate == b->rate && a->burst == b->burst &&
         a->applied == b->applied;
}

static void budget_merge(port_budget_t *b) {
  int kept = 0;
  for (int i = 0; i < b->count; i++) {
    int j = 0;
    while (j < kept && !same_kind(&b->cases[j], &b->cases[i])) j++;
    if (j == kept) b->cases[kept++] = b->cases[i];
    else if (b->cases[i].value > b->cases[j].value) b->cases[j].value = b->cases[i].value;
  }
  b->count = kept;
}

/* A rate or burst write takes effect in one cycle from its handshake to its
 * response, and the block does not tell which. Each cycle of that window
 * gives a case of its own, and a presentation drops the cases it rules out. */
static void budget_to(int port, int64_t now) {
  port_budget_t *b = &m.budget[port];

  /* Cases of the oldest open write */
  if (b->write_count > 0) {
    const budget_write_t *w = &b->writes[0];
    for (int64_t k = b->next_cycle; k <= now; k++) {
      int count = b->count;
      for (int i = 0; i < count; i++) {
        budget_case_t *c = &b->cases[i];
        case_refill(c, k);
        if (c->applied) continue;
        if (b->count == BUDGET_CASES) {
          fail(now, "port %d budget has more than %d cases", port, BUDGET_CASES);
          break;
        }
        b->cases[b->count] = *c;
        if (w->burst) b->cases[b->count].burst = w->value;
        else b->cases[b->count].rate = w->value;
        b->cases[b->count].applied = 1;
        b->count++;
      }
      budget_merge(b);
    }
    if (b->next_cycle <= now) b->next_cycle = now + 1;
  }

  for (int i = 0; i < b->count; i++) case_refill(&b->cases[i], now);
  budget_merge(b);
}

static void budget_open(int port, int burst, uint32_t value, int64_t start) {
  port_budget_t *b = &m.budget[port];
  if (b->write_count == BUDGET_WRITES) {
    fail(start, "port %d has more than %d rate and burst writes open", port, BUDGET_WRITES);
    return;
  }
  b->writes[b->write_count].burst = burst;
  b->writes[b->write_count].value = value;
  b->writes[b->write_count].start = start;
  if (b->write_count++ == 0) b->next_cycle = start;
}

/* The response closes the oldest open write. The next write is applied only
 * after that response. */
static void budget_close(int port, int burst, uint32_t value, int64_t start, int64_t end) {
  port_budget_t *b = &m.budget[port];
  int kept = 0;
  if (b->write_count == 0) budget_open(port, burst, value, start);
  budget_to(port, end);
  for (int i = 0; i < b->count; i++)
    if (b->cases[i].applied) {
      b->cases[kept] = b->cases[i];
      b->cases[kept++].applied = 0;
    }
  b->count = kept;
  b->write_count--;
  memmove(&b->writes[0], &b->writes[1], sizeof b->writes[0] * (size_t)b->write_count);
  if (b->write_count > 0) b->next_cycle = b->writes[0].start > end ? b->writes[0].start : end + 1;
  budget_merge(b);
}

static void budget_debit(int port, int debit, int64_t now) {
  port_budget_t *b = &m.budget[port];
  budget_to(port, now);
  for (int i = 0; i < b->count; i++) b->cases[i].value -= (int64_t)debit << 8;
}

int etm_model_pause(int port, int level, int64_t now) {
  if (port < 0 || port >= NUM_PORTS) return 0;
  m.pause_since[port] = level ? now : -1;
  return 0;
}

int etm_model_present(int64_t low, int port, int64_t now) {
  port_budget_t *b = &m.budget[port];
  int           errors = 0, kept = 0, best = 0;
  (void)low;
  budget_to(port, now);
  for (int i = 0; i < b->count; i++) {
    if (b->cases[i].value > b->cases[best].value) best = i;
    if (b->cases[i].value + (int64_t)b->cases[i].rate + 256 >= 0) b->cases[kept++] = b->cases[i];
  }
  errors += check(now, kept > 0, "port %d presents a descriptor with byte budget %lld/256", port,
                  (long long)b->cases[best].value);
  if (kept > 0) b->count = kept;
  if (m.pause_since[port] >= 0)
    errors += check(now, now - m.pause_since[port] <= 4,
                    "port %d presents a descriptor %lld cycles into a pause", port,
                    (long long)(now - m.pause_since[port]));
  return errors;
}

static void scenario_release(const node_t *n, int64_t *peak, int64_t *comm, int64_t ts,
                             int debit, int committed, int64_t now) {
  int64_t p = refill(*peak, peak_burst(n), peak_rate(n), now - ts) - ((int64_t)debit << 8);
  int64_t c = refill(*comm, committed_burst(n), committed_rate(n), now - ts);
  if (committed) c -= (int64_t)debit << 8;
  *peak = p < TOKEN_FLOOR ? TOKEN_FLOOR : p;
  *comm = c < TOKEN_FLOOR ? TOKEN_FLOOR : c;
}

static void cutover_record(cutover_t *w, int debit, int committed, int64_t now) {
  if (w->count == CUTOVER_RELEASES) {
    fail(now, "more than %d releases inside one rate write", CUTOVER_RELEASES);
    return;
  }
  w->time[w->count] = now;
  w->debit[w->count] = debit;
  w->committed_flag[w->count] = committed;
  w->count++;
}

static void bucket_release(node_t *n, int debit, int committed, int64_t now) {
  int64_t low[2], high[2];
  node_range(n, now, 0, low, high);
  n->before_high[0] = high[0];
  n->before_high[1] = high[1];
  n->bucket_release = now;
  if (n->cutover >= 0) cutover_record(&cutovers[n->cutover], debit, committed, now);
  if (n->awaiting >= 0) cutover_record(closed_window(n->awaiting), debit, committed, now);
  scenario_release(n, &n->peak, &n->committed, n->ts, debit, committed, now);
  scenario_release(n, &n->peak_alt, &n->committed_alt, n->ts_alt, debit, committed, now);
  n->ts = now;
  n->ts_alt = now;
  n->ts_known = 1;
  if (n->headroom_since < 0) n->headroom_since = now;
  n->headroom_top = peak_maybe_unlimited(n);
  n->peak_exact = n->peak == n->peak_alt;
  n->committed_exact = n->committed == n->committed_alt;
  node_range(n, now, 1, low, high);
  for (int kind = 0; kind < 2; kind++) {
    n->park_release[1][kind] = n->park_release[0][kind];
    n->cancel_release[1][kind] = n->cancel_release[0][kind];
    if (low[kind] < 0) n->park_release[0][kind] = now;
    else n->cancel_release[0][kind] = now;
  }
  if (committed) {
    n->recent_time[n->recent_pos] = now;
    n->recent_debit[n->recent_pos] = debit;
    n->recent_pos = (n->recent_pos + 1) % RECENT_DEPTH;
  }
}

/* Whole bytes rounded down, over every scenario of a write */
static void release_headroom(const node_t *n, int level, int64_t now, disc_headroom_t *h) {
  int64_t low[2], high[2];
  int64_t plo, phi, clo, chi;
  int     committed_zero = ((committed_rate(n) >> 11) & 0x1F) == 0;
  int     either_zero = committed_zero;
  int     top = peak_maybe_unlimited(n);
  int     top_only = peak_unlimited(n);
  node_range(n, now, 1, low, high);
  plo = low[0];
  phi = high[0];
  clo = low[1];
  chi = high[1];

  /* Inside a rate write either code can hold */
  if (n->cutover >= 0) {
    int new_zero = ((cutovers[n->cutover].new_entry[1] >> 27) & 0x1F) == 0;
    int new_unlimited = ((cutovers[n->cutover].new_entry[1] >> 11) & 0x1F) == 31;
    either_zero = committed_zero || new_zero;
    committed_zero = committed_zero && new_zero;
    top_only = top_only && new_unlimited;
  }
  /* Between two scenarios the design truncates its refill at a cycle in
     between, which can land one fraction step outside either of them */
  if (plo != phi) {
    plo -= 2;
    phi += 2;
  }
  if (clo != chi) {
    clo -= 2;
    chi += 2;
  }
  /* An unlimited peak rate returns the top headroom */
  h->low[2 * level] = top_only ? PEAK_HR_TOP : plo >> 8;
  h->high[2 * level] = top ? PEAK_HR_TOP : phi >> 8;
  h->low[2 * level + 1] = committed_zero ? -1 : clo >> 8;
  h->high[2 * level + 1] = committed_zero ? -1 : chi >> 8;
  if (either_zero && !committed_zero) {
    if (h->low[2 * level + 1] > -1) h->low[2 * level + 1] = -1;
    if (h->high[2 * level + 1] < -1) h->high[2 * level + 1] = -1;
  }
}

/* Output in any window stays within rate x T + burst + one packet */
static void bound_release(node_t *n, int level, int index, int debit, int64_t now) {
  uint32_t code = peak_rate(n);
  int64_t  depth = peak_burst(n) + (PEAK_ALLOWANCE << 8);
  int64_t  excess;
  if (((code >> 11) & 0x1F) == 31) return;
  if (!n->bound_valid) {
    n->bound = depth;
    n->bound_ts = now;
    n->bound_valid = 1;
  }
  n->bound = refill(n->bound, depth, code, now - n->bound_ts);
  n->bound_ts = now;
  n->bound -= (int64_t)debit << 8;
  excess = (PEAK_ALLOWANCE << 8) - n->bound;
  if (excess > n->peak_excess) n->peak_excess = excess;
  if (n->bound < 0) {
    fail(now, "level %d node %d sent more than rate x T + burst + 9216 bytes (over by %lld bytes)",
         level, index, (long long)(-n->bound >> 8));
    n->bound = 0;
  }
}

int etm_model_release(int64_t low, int port, int user, int64_t now, int64_t *enqueue_time) {
  int      errors = 0;
  uint32_t handle = (uint32_t)low;
  int      queue = (int)((uint64_t)low >> 32) & 0xFFFF;
  int      length = (int)((uint64_t)low >> 48) & 0x3FFF;
  int      color = (int)((uint64_t)low >> 62) & 3;
  int      index, sub, group, ids[3];
  desc_t  *d;

  *enqueue_time = now;
  evaluate_until(now, now);
  errors += check(now, user == 0, "TUSER %d on the release of handle %08x", user, handle);
  if (queue >= m.queues) return errors + fail(now, "release of handle %08x on queue %d", handle, queue);

  /* Oldest unreleased descriptor of the queue */
  index = m.qlist[queue].head;
  while (index >= 0 && (m.desc[index].state == D_DROPPED || m.desc[index].released))
    index = m.desc[index].next;
  m.qlist[queue].head = index;
  if (index >= 0 && m.desc[index].state == D_UNCERTAIN && m.desc[index].handle == handle)
    resolve(index, 1);
  if (index < 0) return errors + fail(now, "release of handle %08x: queue %d holds nothing", handle, queue);
  d = &m.desc[index];
  if (d->handle != handle) {
    int later = d->next;
    while (later >= 0 && m.desc[later].handle != handle) later = m.desc[later].next;
    errors += fail(now, "release of handle %08x on queue %d out of order, expected %08x%s", handle,
                   queue, d->handle, later >= 0 ? "" : " (handle unknown)");
    if (later < 0) return errors;
    d = &m.desc[later];
    index = later;
  }
  m.checks++;
  errors += check(now, d->length == length && d->color == color,
                  "release of handle %08x: length %d color %d, enqueued with %d %d", handle, length,
                  color, d->length, d->color);
  if (!d->picked) return errors + fail(now, "release of handle %08x without a decision", handle);
  errors += check(now, port == d->dec_port, "release of handle %08x on port %d, decided for port %d",
                  handle, port, d->dec_port);
  d->released = 1;
  *enqueue_time = d->t_enqueue;
  counter_add(0, queue, d->length, now);

  /* Occupancy returns to admission */
  if (m.release_count == m.release_size) {
    int            size = m.release_size ? m.release_size * 2 : 1024;
    release_rec_t *data = (release_rec_t *)malloc(sizeof(release_rec_t) * size);
    for (int i = 0; i < m.release_count; i++)
      data[i] = m.releases[(m.release_head + i) % m.release_size];
    free(m.releases);
    m.releases = data;
    m.release_head = 0;
    m.release_size = size;
  }
  {
    release_rec_t *r = &m.releases[(m.release_head + m.release_count) % m.release_size];
    r->time = now;
    r->queue = queue;
    r->sub = sub_of(queue);
    m.release_count++;
  }
  m.last_release_time = now;
  if (m.credits[d->dec_port][d->dec_prio] > 0) m.credits[d->dec_port][d->dec_prio]--;
  if (d->dec_prio) {
    m.prio_release_time[d->dec_port][m.prio_release_pos[d->dec_port]] = now;
    m.prio_release_pos[d->dec_port] = (m.prio_release_pos[d->dec_port] + 1) % PRIO_CREDIT;
  }

  /* Buckets and bounds */
  sub = sub_of(queue);
  group = group_of_sub(sub);
  ids[ETM_LEVEL_QUEUE] = queue;
  ids[ETM_LEVEL_SUB] = sub;
  ids[ETM_LEVEL_GROUP] = group;
  for (int level = 0; level < NUM_LEVELS; level++) {
    node_t *n = &m.nodes[level][ids[level]];
    bucket_release(n, d->dec_debit, (d->dec_cflag >> level) & 1, now);
    if (n->closed_open && n->closed_first < 0) n->closed_first = now;
    if (n->closed_open && d->t_pick < n->closed_first) {
      n->bound_valid = 0;
    } else {
      n->closed_open = 0;
      bound_release(n, level, ids[level], d->dec_debit, now);
    }
    n->pending_debit -= d->dec_debit;
    n->pending_count--;
    if (n->packets == 0) {
      n->first_release = now;
      n->first_debit = d->dec_debit;
    }
    n->packets++;
    n->debit_bytes += d->dec_debit;
    n->last_release = now;
  }

  m.last_debit = d->dec_debit;

  /* Headroom as the scheduler will see it */
  {
    disc_headroom_t headroom;
    for (int level = 0; level < NUM_LEVELS; level++)
      release_headroom(&m.nodes[level][ids[level]], level, now, &headroom);
    disc_release_result(&headroom);
  }

  /* Port byte budget */
  budget_debit(port, d->dec_debit, now);
  return errors;
}

/* ----------------------------------------------------------------------------
 * Registers
 * ------------------------------------------------------------------------- */
/* Descriptors stored in a subscriber, releases not yet settled included */
static int sub_stored(int sub) {
  int stored = m.sub_occupancy[sub];
  for (int i = 0; i < m.release_count; i++)
    if (m.releases[(m.release_head + i) % m.release_size].sub == sub) stored--;
  return stored;
}

static int node_busy(int level, int index, int64_t now) {
  node_t *n = &m.nodes[level][index];
  int     stored = 0;
  if (n->pending_count > 0) return 1;
  if (level == ETM_LEVEL_SUB) stored = sub_stored(index);
  if (level == ETM_LEVEL_GROUP) {
    for (int s = 0; s < m.subscribers; s++)
      if (group_of_sub(s) == index) stored += sub_stored(s);
  }
  if (stored > 0) return 1;
  if (n->peak < 0 || n->peak_alt < 0) return peak_now(n, now) < 0 ? 1 : -1;
  if (now - m.last_release_time < 64 || now - m.last_enqueue_time < 64 || m.uncertain_count)
    return -1;
  return 0;
}

/* ----------------------------------------------------------------------------
 * Configuration returns
 * ------------------------------------------------------------------------- */
#define CLOSED_KEPT  16
#define OWED_DEPTH   64

/* Windows closed recently, for the return that may follow their end */
static cutover_t closed_windows[CLOSED_KEPT];
static int64_t   closed_end[CLOSED_KEPT];
static int       closed_pos;

/* Returns owed by applied writes, in the order their windows closed */
static struct {
  int     level[OWED_DEPTH], index[OWED_DEPTH];
  int64_t due[OWED_DEPTH];
  int     head, count;
} owed;

static int closed_keep(const cutover_t *w, int64_t end) {
  int slot = closed_pos;
  closed_windows[slot] = *w;
  closed_windows[slot].used = 1;
  closed_end[slot] = end;
  closed_pos = (closed_pos + 1) % CLOSED_KEPT;
  return slot;
}

static cutover_t *closed_window(int slot) { return &closed_windows[slot]; }

static void owed_push(int level, int index, int64_t due) {
  int slot = (owed.head + owed.count) % OWED_DEPTH;
  if (owed.count == OWED_DEPTH) {
    fail(due, "more than %d configuration returns owed", OWED_DEPTH);
    return;
  }
  owed.level[slot] = level;
  owed.index[slot] = index;
  owed.due[slot] = due;
  owed.count++;
}

/* A return owed past its due cycle is missing */
static int owed_check(int64_t now) {
  int errors = 0;
  while (owed.count > 0 && owed.due[owed.head] < now) {
    node_t *n = &m.nodes[owed.level[owed.head]][owed.index[owed.head]];
    if (n->config_owed > 0) {
      errors += fail(now, "no configuration return of level %d node %d by cycle %lld",
                     owed.level[owed.head], owed.index[owed.head], (long long)owed.due[owed.head]);
      n->config_owed--;
    }
    owed.head = (owed.head + 1) % OWED_DEPTH;
    owed.count--;
  }
  return errors;
}

static void owed_reset(void) {
  memset(&owed, 0, sizeof(owed));
  memset(closed_windows, 0, sizeof(closed_windows));
  closed_pos = 0;
}

/* Buckets as a write at k leaves them: the releases before k at the old
 * codes, the refill to k, the cap at the new bursts */
static void cutover_at(const cutover_t *w, int scenario, int64_t k, int64_t *peak,
                       int64_t *committed) {
  node_t  codes;
  int64_t p = w->peak[scenario], c = w->committed[scenario], ts = w->ts[scenario];
  memcpy(codes.entry, w->old_entry, sizeof(codes.entry));
  for (int i = 0; i < w->count && w->time[i] < k; i++) {
    scenario_release(&codes, &p, &c, ts, w->debit[i], w->committed_flag[i], w->time[i]);
    ts = w->time[i];
  }
  p = refill(p, peak_burst(&codes), peak_rate(&codes), k - ts);
  c = refill(c, committed_burst(&codes), committed_rate(&codes), k - ts);
  memcpy(codes.entry, w->new_entry, sizeof(codes.entry));
  write_cap(w->old_entry, &codes, &p, &c);
  *peak = p;
  *committed = c;
}

/* Buckets as stored after a write at k, with every release of the window
 * before the cycle before, and the cycle of their latest update */
static void cutover_stored(const cutover_t *w, int scenario, int64_t k, int64_t before,
                           int64_t *peak, int64_t *committed, int64_t *stamp) {
  node_t  codes;
  int64_t p = w->peak[scenario], c = w->committed[scenario], ts = w->ts[scenario];
  int     i = 0;
  memcpy(codes.entry, w->old_entry, sizeof(codes.entry));
  for (; i < w->count && w->time[i] < k; i++) {
    scenario_release(&codes, &p, &c, ts, w->debit[i], w->committed_flag[i], w->time[i]);
    ts = w->time[i];
  }
  p = refill(p, peak_burst(&codes), peak_rate(&codes), k - ts);
  c = refill(c, committed_burst(&codes), committed_rate(&codes), k - ts);
  memcpy(codes.entry, w->new_entry, sizeof(codes.entry));
  write_cap(w->old_entry, &codes, &p, &c);
  ts = k;
  for (; i < w->count && w->time[i] < before; i++) {
    scenario_release(&codes, &p, &c, ts, w->debit[i], w->committed_flag[i], w->time[i]);
    ts = w->time[i];
  }
  *peak = p;
  *committed = c;
  *stamp = ts;
}

/* With K known the node's buckets are those the token engine stores, and a
 * write opened on the node since then starts from them */
static void cutover_resolve(node_t *n, const cutover_t *w, int64_t k) {
  int64_t p[2], c[2], ts[2];
  for (int scenario = 0; scenario < 2; scenario++)
    cutover_stored(w, scenario, k, INT64_MAX, &p[scenario], &c[scenario], &ts[scenario]);
  n->peak = p[0];
  n->peak_alt = p[1];
  n->committed = c[0];
  n->committed_alt = c[1];
  n->ts = ts[0];
  n->ts_alt = ts[1];
  n->ts_known = ts[0] == ts[1];
  n->peak_exact = p[0] == p[1];
  n->committed_exact = c[0] == c[1];
  if (n->cutover >= 0) {
    cutover_t *next = &cutovers[n->cutover];
    for (int scenario = 0; scenario < 2; scenario++)
      cutover_stored(w, scenario, k, next->start, &next->peak[scenario],
                     &next->committed[scenario], &next->ts[scenario]);
  }
}

/* The window of the write that a return for cycle k answers */
static cutover_t *return_window(node_t *n, int level, int index, int64_t k) {
  if (n->cutover >= 0 && !cutovers[n->cutover].waiting && cutovers[n->cutover].start <= k)
    return &cutovers[n->cutover];
  for (int i = 1; i <= CLOSED_KEPT; i++) {
    int        slot = (closed_pos - i + CLOSED_KEPT) % CLOSED_KEPT;
    cutover_t *w = &closed_windows[slot];
    if (w->used && w->level == level && w->index == index && w->start <= k &&
        k <= closed_end[slot])
      return w;
  }
  return NULL;
}

int etm_model_sched_config(int64_t now, int level, int index, int64_t peak, int64_t committed) {
  int64_t          k = now - CONFIG_RETURN, taken;
  int64_t          value[2][2], low[2], high[2];
  int              errors = 0;
  node_t          *n;
  cutover_t       *w;
  evaluate_until(now, now);
  if (level < 0 || level >= NUM_LEVELS || index >= m.node_count[level])
    return fail(now, "configuration return of level %d node %d", level, index);
  n = &m.nodes[level][index];
  w = return_window(n, level, index, k);
  if (w == NULL)
    return fail(now, "configuration return of level %d node %d with no rate write open in %lld",
                level, index, (long long)k);
  n->config_owed--;

  /* Headroom as the write left the buckets, in whole bytes */
  for (int scenario = 0; scenario < 2; scenario++)
    cutover_at(w, scenario, k, &value[scenario][0], &value[scenario][1]);
  for (int kind = 0; kind < 2; kind++) {
    low[kind] = value[0][kind] < value[1][kind] ? value[0][kind] : value[1][kind];
    high[kind] = value[0][kind] < value[1][kind] ? value[1][kind] : value[0][kind];
    if (low[kind] != high[kind]) {
      low[kind] -= 2;
      high[kind] += 2;
    }
    low[kind] >>= 8;
    high[kind] >>= 8;
  }
  if (((w->new_entry[1] >> 11) & 0x1F) == 31) low[0] = high[0] = PEAK_HR_TOP;
  if (((w->new_entry[1] >> 27) & 0x1F) == 0) low[1] = high[1] = -1;
  errors += check(now, peak >= low[0] && peak <= high[0],
                  "configuration return of level %d node %d: peak %lld, bucket gives %lld to %lld",
                  level, index, (long long)peak, (long long)low[0], (long long)high[0]);
  errors += check(now, committed >= low[1] && committed <= high[1],
                  "configuration return of level %d node %d: committed %lld, bucket gives %lld to "
                  "%lld", level, index, (long long)committed, (long long)low[1], (long long)high[1]);

  if (n->clamp_watch) errors += clamp_return(n, level, index, w, k);

  /* K is now known, so the node's buckets follow the design exactly */
  if (w >= cutovers && w < cutovers + CUTOVERS) {
    w->known = k;
  } else {
    cutover_resolve(n, w, k);
    n->awaiting = -1;
  }

  /* Picks recorded once the scheduler has applied it are held to the new bucket */
  taken = disc_config(now, level, index, peak, committed);
  n->write_effect = taken + (level == ETM_LEVEL_GROUP ? 6 : 4);
  n->headroom_top = peak == PEAK_HR_TOP;
  return errors;
}

static int settled(int64_t value, int64_t burst, uint32_t code) {
  uint32_t exponent = (code >> 11) & 0x1F;
  return value >= burst || exponent == 0 || exponent == 31;
}

static void cutover_start(node_t *n, cutover_t *w, int64_t start) {
  w->waiting = 0;
  w->start = start;
  w->known = -1;
  w->count = 0;
  memcpy(w->old_entry, n->entry, sizeof(w->old_entry));
  w->peak[0] = n->peak;
  w->committed[0] = n->committed;
  w->ts[0] = n->ts;
  w->peak[1] = n->peak_alt;
  w->committed[1] = n->committed_alt;
  w->ts[1] = n->ts_alt;
  n->peak_exact = 0;
  n->committed_exact = 0;
  n->ts_known = 0;
}

/* Opens the window of a rate write at its start. The node keeps the old
 * codes, and its own buckets follow the write not yet applied. A write that
 * meets an open one on the same node waits behind it, because commits and
 * table commands are applied in handshake order. */
static void cutover_open(int level, int index, const uint32_t *new_entry, int table,
                         int64_t start) {
  node_t    *n = &m.nodes[level][index];
  cutover_t *w = NULL;
  int        slot = -1;
  for (int i = 0; i < CUTOVERS && slot < 0; i++)
    if (!cutovers[i].used) slot = i;
  if (slot < 0) {
    fail(start, "more than %d rate writes open", CUTOVERS);
    return;
  }
  w = &cutovers[slot];
  if (m.clamp_lag[level] >= 0) {
    n->clamp_watch = 1;
    n->clamp_k_prev = n->clamp_k;
    n->clamp_k = -1;
    n->clamp_logged = 0;
  }
  w->used = 1;
  w->table = table;
  w->level = level;
  w->index = index;
  memcpy(w->new_entry, new_entry, sizeof(w->new_entry));
  if (n->cutover >= 0) {
    w->waiting = 1;
    return;
  }
  n->cutover = slot;
  cutover_start(n, w, start);
}

/* Closes the window at its end. An applied write leaves the smallest and
 * the largest bucket over every cut-over cycle as the node's two scenarios,
 * which later refills and debits keep in order. */
static void cutover_close(node_t *n, int table, int64_t end, int applied) {
  cutover_t *w;
  int64_t    low[2], high[2];
  if (n->cutover < 0 || cutovers[n->cutover].table != table) return;
  w = &cutovers[n->cutover];
  n->cutover = -1;
  w->used = 0;
  if (!applied) {
    if (n->clamp_k < 0) {
      n->clamp_k = n->clamp_k_prev;
      n->clamp_logged = 0;
    }
    n->peak_exact = n->peak == n->peak_alt;
    n->committed_exact = n->committed == n->committed_alt;
  } else {
    memcpy(n->entry, w->new_entry, sizeof(n->entry));
    n->bound_valid = 0;
    n->headroom_since = -1;
    n->config_owed++;
    owed_push(w->level, w->index, end + CONFIG_RETURN);
    if (w->known >= 0) {
      cutover_resolve(n, w, w->known);
    } else {
      /* Until the return gives K the node holds the extremes over the window,
         and the buckets are not read as exact */
      cutover_range(w, end, end, 0, 0, low, high);
      n->peak = low[0];
      n->peak_alt = high[0];
      n->committed = low[1];
      n->committed_alt = high[1];
      n->ts = end;
      n->ts_alt = end;
      n->ts_known = 0;
      n->peak_exact = 0;
      n->committed_exact = 0;
      n->awaiting = closed_keep(w, end);
    }
  }

  /* A write waiting on the node opens now */
  for (int i = 0; i < CUTOVERS; i++) {
    cutover_t *next = &cutovers[i];
    if (!next->used || !next->waiting || &m.nodes[next->level][next->index] != n) continue;
    n->cutover = i;
    cutover_start(n, next, end);
    break;
  }
}

/* Every table write reaches the token engine, which refills the buckets and
 * returns them even with the codes unchanged, so its window opens at the
 * handshake */
static void cutover_accept(uint32_t command, int64_t start) {
  int      table = command & 0xF;
  int      index = m.tbl_index & 0xFFFF;
  int      level = table % 3;
  node_t  *n;
  uint32_t masked[4];
  if (!((command >> 8) & 1) || table >= 3 || index >= m.node_count[level]) return;
  n = &m.nodes[level][index];
  for (int i = 0; i < 4; i++) masked[i] = m.tbl_data[i] & entry_mask[level][i];
  masked[0] = n->entry[0];
  masked[3] = n->entry[3];
  cutover_open(level, index, masked, 1, start);
}

static int table_command(uint32_t command, int64_t start, int64_t end, int *either) {
  int      table = command & 0xF;
  int      write = (command >> 8) & 1;
  int      index = m.tbl_index & 0xFFFF;
  int      level;
  node_t  *n;
  uint32_t masked[4];
  *either = 0;
  counter_read_close();
  if (table > TBL_GROUP_SHADOW || (write && table >= 3 && table < TBL_QUEUE_SHADOW))
    return TBL_BAD_TABLE;
  if (table >= TBL_QUEUE_SHADOW) {
    level = table - TBL_QUEUE_SHADOW;
    if (index >= m.node_count[level]) return TBL_BAD_INDEX;
    if (!write) {
      /* The word is returned as stored, which the model does not follow */
      for (int i = 0; i < 4; i++) {
        m.tbl_data[i] = m.nodes[level][index].shadow[i];
        m.tbl_data_mask[i] = m.nodes[level][index].shadow_bad ? 0 : 0xFFFFFFFFu;
      }
      if (m.nodes[level][index].shadow_bad) return TBL_ECC_ERROR;
    }
    return TBL_OK;
  }
  if (table >= TBL_QUEUE_STATS) {
    table -= TBL_QUEUE_STATS;
    if (index >= m.node_count[counter_level(table)]) return TBL_BAD_INDEX;
    counter_read_open(table, index, (command >> 9) & 1, start, end);
    return TBL_OK;
  }
  level = table % 3;
  if (index >= m.node_count[level]) return TBL_BAD_INDEX;
  n = &m.nodes[level][index];

  if (!write && table < 3) {
    for (int i = 0; i < 4; i++) {
      m.tbl_data[i] = n->entry[i];
      m.tbl_data_mask[i] = 0xFFFFFFFFu;
    }
    return TBL_OK;
  }
  if (!write) {
    int64_t c = n->committed, p = n->peak;
    m.tbl_data[0] = (uint32_t)(int32_t)(c >> 8);
    m.tbl_data[1] = (uint32_t)(int32_t)(p >> 8);
    m.tbl_data[2] = (uint32_t)n->ts;
    m.tbl_data[3] = (uint32_t)(c & 0xFF) | ((uint32_t)(p & 0xFF) << 8);
    m.tbl_data_mask[0] = n->committed_exact ? 0xFFFFFFFFu : 0;
    m.tbl_data_mask[1] = n->peak_exact ? 0xFFFFFFFFu : 0;
    m.tbl_data_mask[2] = n->ts_known ? 0xFFFFFFFFu : 0;
    m.tbl_data_mask[3] = (n->committed_exact ? 0xFFu : 0) | (n->peak_exact ? 0xFF00u : 0);
    return TBL_OK;
  }

  for (int i = 0; i < 4; i++) masked[i] = m.tbl_data[i] & entry_mask[level][i];

  /* Guarded fields */
  if (level == ETM_LEVEL_SUB && ((masked[0] ^ n->entry[0]) & 0x000101FFu)) {
    int busy = node_busy(level, index, end);
    if (busy == 1) return TBL_NODE_BUSY;
    if (busy < 0) *either = 1;
  }
  if (level == ETM_LEVEL_GROUP && ((masked[0] ^ n->entry[0]) & 0x3u)) {
    int busy = node_busy(level, index, end);
    if (busy == 1) return TBL_NODE_BUSY;
    if (busy < 0) *either = 1;
  }
  return TBL_OK;
}

/* A write of a configuration table is copied into its shadow entry */
static void table_apply(uint32_t command, int64_t start, int64_t end) {
  int      table = command & 0xF;
  int      level = table >= TBL_QUEUE_SHADOW ? table - TBL_QUEUE_SHADOW : table % 3;
  int      index = m.tbl_index & 0xFFFF;
  node_t  *n = &m.nodes[level][index];
  uint32_t entry[4];
  for (int i = 0; i < 4; i++) n->shadow[i] = m.tbl_data[i] & shadow_mask[i];
  n->shadow_bad = 0;
  if (table >= TBL_QUEUE_SHADOW) return;
  for (int i = 0; i < 4; i++) entry[i] = m.tbl_data[i] & entry_mask[level][i];
  node_open(n, start, end);

  /* A write given to the model at its response only, as the model's own
     test does, opens its window here, with no release inside it */
  if (n->cutover < 0) cutover_open(level, index, entry, 1, start);
  cutover_close(n, 1, end, 1);
  memcpy(n->entry, entry, sizeof(entry));
}

/* ----------------------------------------------------------------------------
 * Shadow commits
 * ------------------------------------------------------------------------- */
static int commit_valid(uint32_t word) {
  int level = (word >> 16) & 3;
  int index = word & 0xFFFF;
  return level < NUM_LEVELS && index < m.node_count[level];
}

/* A commit is queued in the cycle after its handshake, unless the queue is full */
static void commit_accept(uint32_t word, int64_t now) {
  int level = (word >> 16) & 3;
  int index = word & 0xFFFF;
  if (!commit_valid(word)) return;
  if (m.shd_count == SHD_LIST) {
    fail(now, "more than %d commits outstanding", SHD_LIST);
    return;
  }
  for (int i = 0; i < m.shd_count; i++) {
    if (m.shd_level[i] == level && m.shd_index[i] == index) {
      m.shd_repeat = 1;
      m.shd_repeat_event = now;
    }
  }
  /* A commit that waits for room meets the queue as it is when room frees,
     so REPEAT is left unchecked until the next clear */
  if (m.shd_count >= SHD_DEPTH) m.shd_repeat_unknown = 1;
  m.shd_level[m.shd_count] = level;
  m.shd_index[m.shd_count] = index;
  m.shd_count++;
  m.shd_event = now;
}

/* A test planted an uncorrectable error in a node's shadow word */
void etm_model_shadow_fault(int level, int index) {
  m.nodes[level][index].shadow_bad = 1;
}

/* The shadow read of the oldest commit has ended. A commit of a word with an
 * uncorrectable error writes nothing, counts as applied and raises ERROR. */
int etm_model_commit_read(int64_t end, int level, int index) {
  int errors = 0;
  evaluate_until(end, end);
  if (m.shd_count == 0) return fail(end, "shadow read of level %d node %d without a commit", level, index);
  errors += check(end, m.shd_level[0] == level && m.shd_index[0] == index,
                  "shadow read of level %d node %d, expected level %d node %d", level, index,
                  m.shd_level[0], m.shd_index[0]);
  level = m.shd_level[0];
  index = m.shd_index[0];
  if (!m.nodes[level][index].shadow_bad) return errors;
  if (!m.shd_error) m.shd_error_node = ((uint32_t)level << 16) | (uint32_t)index;
  m.shd_error = 1;
  for (int i = 1; i < m.shd_count; i++) {
    m.shd_level[i - 1] = m.shd_level[i];
    m.shd_index[i - 1] = m.shd_index[i];
  }
  m.shd_count--;
  m.shd_applied = (m.shd_applied + 1) & 0xFFFF;
  m.shd_event = end;
  return errors;
}

/* The write of a commit opens at its token engine request and closes at the
 * end of the command, and the buckets take the new codes at one cycle of
 * that window (a cut-over, above). */
int etm_model_commit_open(int64_t start, int level, int index) {
  node_t  *n;
  uint32_t entry[4];
  int      errors = 0;
  evaluate_until(start, start);
  if (m.shd_count == 0) return fail(start, "commit of level %d node %d was never accepted", level, index);
  errors += check(start, m.shd_level[0] == level && m.shd_index[0] == index,
                  "commit of level %d node %d applied, expected level %d node %d", level, index,
                  m.shd_level[0], m.shd_index[0]);
  level = m.shd_level[0];
  index = m.shd_index[0];
  n = &m.nodes[level][index];
  errors += check(start, !n->shadow_bad,
                  "commit of level %d node %d wrote a shadow word with an uncorrectable error",
                  level, index);
  for (int i = 0; i < 4; i++) entry[i] = (n->entry[i] & ~shadow_mask[i]) | n->shadow[i];
  cutover_open(level, index, entry, 0, start);
  n->entry[3] = entry[3];
  n->bound_valid = 0;
  n->headroom_since = -1;
  return errors;
}

int etm_model_commit(int64_t start, int64_t end, int level, int index) {
  node_t  *n;
  uint32_t entry[4];
  evaluate_until(end, end);
  m.shd_event = end;
  if (m.shd_count == 0) return fail(end, "commit of level %d node %d closed but never opened", level, index);
  level = m.shd_level[0];
  index = m.shd_index[0];
  for (int i = 1; i < m.shd_count; i++) {
    m.shd_level[i - 1] = m.shd_level[i];
    m.shd_index[i - 1] = m.shd_index[i];
  }
  m.shd_count--;
  m.shd_applied = (m.shd_applied + 1) & 0xFFFF;
  n = &m.nodes[level][index];
  if (n->cutover < 0 || cutovers[n->cutover].table)
    return fail(end, "commit of level %d node %d closed but never opened", level, index);
  memcpy(entry, cutovers[n->cutover].new_entry, sizeof(entry));
  node_open(n, start, end);
  cutover_close(n, 0, end, 1);
  memcpy(n->entry, entry, sizeof(entry));
  return 0;
}

static uint32_t merge(uint32_t old, uint32_t data, int strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++)
    if ((strb >> i) & 1) mask |= 0xFFu << (8 * i);
  return (old & ~mask) | (data & mask);
}

/* 1 drained, 0 not, -1 too close to traffic to tell */
static int drained(int64_t now) {
  int stored;
  if (now - m.last_release_time < 32 || now - m.last_enqueue_time < 32) return -1;
  evaluate_until(now, now);
  stored = m.used + m.uncertain_count - m.release_count;
  return stored == 0;
}

/* A test that plants a memory fault says so. The model does not follow the
   faults, so the ECC registers and the fatal and ECC causes are then left
   to the test. Without a fault they must read as 0. */
void etm_model_fault_planted(void) { m.fault_planted = 1; }

static int ecc_register(int addr) {
  return addr >= REG_ECC_BASE && addr < REG_ECC_END && (addr & 3) == 0;
}

/* A planted fault of a followed table. A single-bit word is corrected and
   written back at its first read, so it is counted once. A double-bit word
   of a token table is replaced at its first read and counted once, and a
   configuration word becomes closed. One of the scheduler's append tables
   is fatal at an owner read and is found again by every scrub pass. The
   captured address is known when the order of discovery does not matter. */
void etm_model_ecc_plant(int table, int addr, int flips) {
  ecc_ledger_t *e = &m.ecc[table];
  /* The shadow table (addresses with the level in bits 29:28): once the test
     has waited a pass, the error captured so far stays, unless a corrected
     one is replaced by an uncorrectable one */
  int keep = table == ECC_TBL_CFG_SHADOW && e->settled && e->first_valid &&
             (flips == 1 || e->first_uncorr);
  e->followed = 1;
  e->settled = 0;
  if (flips == 1) {
    e->corr++;
    e->singles++;
    if (keep) {
      /* captured before */
    } else if (!e->first_uncorr) {
      e->first_valid = 1;
      e->first_addr = addr;
      e->first_known = e->singles == 1;
    }
  } else {
    e->uncorr++;
    e->doubles++;
    e->uncorr_repeats = table >= ECC_TBL_SCH_APPEND;
    if (!keep) {
      e->first_valid = 1;
      e->first_uncorr = 1;
      e->first_addr = addr;
      e->first_known = e->doubles == 1;
    }
    if (table >= ECC_TBL_TOK_QSTATE && table <= ECC_TBL_TOK_GCFG &&
        ((table - ECC_TBL_TOK_QSTATE) & 1)) {
      node_t *n = &m.nodes[(table - ECC_TBL_TOK_QSTATE) >> 1][addr];
      n->entry[1] = 0;
      n->entry[2] &= ~0x0FFF0FFFu;
      /* The scheduler keeps the old headroom until the node's next release,
         so picks are checked again only after that release, and decisions
         picked before it are not held to the closed codes */
      n->headroom_since = -1;
      n->write_effect = -1;
      n->closed_open = 1;
      n->closed_first = -1;
      list_close((table - ECC_TBL_TOK_QSTATE) >> 1, addr, m.last_step);
    }
  }
}

/* An uncorrectable bucket word of a node was replaced by a lane operation
   between two cycles. Both scenarios take the lowest bucket, one stamped at
   each end, so every check in between accepts either stamp. */
void etm_model_tok_replaced(int level, int index, int64_t earliest, int64_t latest) {
  node_t *n;
  if (level < 0 || level >= NUM_LEVELS || index < 0 || index >= m.node_count[level]) return;
  n = &m.nodes[level][index];
  n->peak = TOKEN_LOWEST;
  n->committed = TOKEN_LOWEST;
  n->peak_alt = TOKEN_LOWEST;
  n->committed_alt = TOKEN_LOWEST;
  n->ts = earliest;
  n->ts_alt = latest;
  n->ts_known = earliest == latest;
  n->peak_exact = 1;
  n->committed_exact = 1;

  /* An open cut-over starts again from the replaced word, because its own
     copies of the buckets are what the checks read until it closes */
  if (n->cutover >= 0) {
    cutover_t *w = &cutovers[n->cutover];
    w->peak[0] = w->peak[1] = TOKEN_LOWEST;
    w->committed[0] = w->committed[1] = TOKEN_LOWEST;
    w->ts[0] = earliest;
    w->ts[1] = latest;
    w->count = 0;
  }
}

int64_t etm_model_token_lowest(void) { return TOKEN_LOWEST; }

/* The test has waited longer than a scrub pass since its last plant */
void etm_model_ecc_settled(int table) { m.ecc[table].settled = 1; }

int etm_model_ecc_fatal(void) {
  return m.ecc[ECC_TBL_SCH_APPEND].doubles + m.ecc[ECC_TBL_SCH_APPCPY].doubles > 0;
}

/* Predicted COUNT and ADDR words and the bits that are known */
static void ecc_expect(int addr, uint32_t *expect, uint32_t *mask) {
  ecc_ledger_t *e = &m.ecc[(addr - REG_ECC_BASE) >> 3];
  *expect = 0;
  *mask = 0xFFFFFFFFu;
  if (!e->followed) {
    if (m.fault_planted) *mask = 0;
    return;
  }
  if (!e->settled) {
    *mask = 0;
  } else if ((addr & 4) == 0) {
    *expect = ((uint32_t)e->uncorr << 16) | (uint32_t)e->corr;
    if (e->uncorr_repeats) *mask = 0x0000FFFFu;
  } else {
    *expect = ((uint32_t)e->first_valid << 31) | ((uint32_t)e->first_uncorr << 30) |
              (uint32_t)e->first_addr;
    if (!e->first_known)
      *mask = (addr - REG_ECC_BASE) >> 3 == ECC_TBL_CFG_SHADOW ? 0xC0000000u : 0xFFFF0000u;
  }
}

int etm_model_ecc_uncorr_floor(int table) { return m.ecc[table].uncorr; }

static int ecc_followed(void) {
  for (int t = 0; t < ECC_TABLES; t++)
    if (m.ecc[t].followed) return 1;
  return 0;
}

/* A CTRL write is applied by the block in one cycle between its handshake
 * and its response, so from the handshake on a decision is accepted under
 * the ENABLE it sets. The write is settled when its response is seen. */
void etm_model_reg_accept(int addr, int data, int strb, int64_t now) {
  if (addr >= REG_PORT_BASE && addr < REG_PORT_BASE + 16 * NUM_PORTS && (addr & 0xB) == 0) {
    int port = (addr - REG_PORT_BASE) >> 4;
    if (addr & 4)
      budget_open(port, 1, merge(m.port_burst[port], (uint32_t)data, strb) & 0xFFFFFF, now);
    else
      budget_open(port, 0, merge(m.port_rate[port], (uint32_t)data, strb) & 0xFFFF, now);
    return;
  }
  if (addr == REG_SHD_COMMIT) {
    commit_accept(merge(m.shd_commit, (uint32_t)data, strb) & 0x3FFFF, now);
    return;
  }
  if (addr == REG_TBL_CMD) {
    cutover_accept(merge(m.tbl_cmd, (uint32_t)data, strb) & 0x30F, now);
    return;
  }
  if (addr != REG_CTRL) return;
  m.ctrl_pending = 1;
  m.ctrl_pending_value = merge(m.ctrl, (uint32_t)data, strb) & 3;
}

int etm_model_reg_write(int addr, int data, int strb, int resp, int64_t start, int64_t end) {
  uint32_t value = (uint32_t)data;
  int      expect = RESP_OKAY, errors = 0, either = 0;
  int      port = (addr - REG_PORT_BASE) >> 4;

  evaluate_until(end, end);
  switch (addr) {
    case REG_ID:
    case REG_BUILD:
    case REG_STATUS:
    case REG_EVENT:
    case REG_TIME:
    case REG_TBL_STATUS:
      expect = RESP_SLVERR;
      break;
    case REG_CTRL: {
      uint32_t next = merge(m.ctrl, value, strb) & 3;
      if ((next ^ m.ctrl) & 2) {
        int is_drained = drained(start);
        if ((m.ctrl & 1) || (next & 1) || is_drained == 0) expect = RESP_SLVERR;
        else if (is_drained < 0) either = 1;
      }
      if (resp == RESP_OKAY || (expect == RESP_OKAY && !either)) {
        if ((next ^ m.ctrl) & 1) m.enable_change = end;
        m.ctrl = next;
      }
      m.ctrl_pending = 0;
      break;
    }
    case REG_MAX_LEN: m.max_len = merge(m.max_len, value, strb) & 0x3FFF; break;
    case REG_POOL_SIZE: m.pool_size = merge(m.pool_size, value, strb) & 0x1FFFF; break;
    case REG_PRIO_RESERVE: m.prio_reserve = merge(m.prio_reserve, value, strb) & 0x1FFFF; break;
    case REG_DYN_SHIFT: m.dyn_shift = merge(m.dyn_shift, value, strb) & 0xFFF; break;
    case REG_INT_STATUS: m.int_status &= ~(merge(0, value, strb) & 0x3F); break;
    case REG_INT_ENABLE: m.int_enable = merge(m.int_enable, value, strb) & 0x3F; break;
    case REG_EVENT_LOST: m.event_lost = 0; break;
    case REG_DROP_INVALID: m.drop_invalid = 0; break;
    case REG_TBL_INDEX: m.tbl_index = merge(m.tbl_index, value, strb) & 0xFFFF; break;
    case REG_SHD_COMMIT:
      m.shd_commit = merge(m.shd_commit, value, strb) & 0x3FFFF;
      if (!commit_valid(m.shd_commit)) expect = RESP_SLVERR;
      break;
    case REG_SHD_STATUS:
      m.shd_repeat = 0;
      m.shd_repeat_unknown = 0;
      m.shd_repeat_event = end;
      m.shd_error = 0;
      m.shd_error_node = 0;
      break;
    case REG_SHD_ERROR:
      expect = RESP_SLVERR;
      break;
    case REG_CLOSED_COUNT: m.closed_lost = 0; break;
    case REG_TBL_DATA0:
    case REG_TBL_DATA0 + 4:
    case REG_TBL_DATA0 + 8:
    case REG_TBL_DATA0 + 12: {
      int i = (addr - REG_TBL_DATA0) >> 2;
      counter_read_close();
      m.tbl_data[i] = merge(m.tbl_data[i], value, strb);
      m.tbl_data_mask[i] = 0xFFFFFFFFu;
      break;
    }
    case REG_TBL_CMD: {
      uint32_t command = merge(m.tbl_cmd, value, strb) & 0x30F;
      int      result = table_command(command, start, end, &either);
      m.tbl_cmd = command;
      if (either && resp == RESP_SLVERR) result = TBL_NODE_BUSY;
      expect = result == TBL_OK ? RESP_OKAY : RESP_SLVERR;
      if (result == TBL_OK && ((command >> 8) & 1)) table_apply(command, start, end);
      else if (((command >> 8) & 1) && (command & 0xF) < 3 &&
               (int)(m.tbl_index & 0xFFFF) < m.node_count[(command & 0xF) % 3])
        cutover_close(&m.nodes[(command & 0xF) % 3][m.tbl_index & 0xFFFF], 1, end, 0);
      m.tbl_status = (uint32_t)result << 1;
      break;
    }
    default:
      if (addr >= REG_PORT_BASE && addr < REG_PORT_BASE + 16 * NUM_PORTS && (addr & 3) == 0) {
        switch (addr & 0xF) {
          case 0x0:
            m.port_rate[port] = merge(m.port_rate[port], value, strb) & 0xFFFF;
            budget_close(port, 0, m.port_rate[port], start, end);
            break;
          case 0x4:
            m.port_burst[port] = merge(m.port_burst[port], value, strb) & 0xFFFFFF;
            budget_close(port, 1, m.port_burst[port], start, end);
            break;
          case 0x8: m.port_overhead[port] = merge(m.port_overhead[port], value, strb) & 0xFF; break;
          default: {
            uint32_t next = merge(m.port_quantum[port], value, strb) & 0xFFFF;
            if (next < 256) expect = RESP_SLVERR;
            else m.port_quantum[port] = next;
          }
        }
      } else if (ecc_register(addr)) {
        if (addr & 4) {
          expect = RESP_SLVERR;
        } else {
          ecc_ledger_t *e = &m.ecc[(addr - REG_ECC_BASE) >> 3];
          int followed = e->followed, repeats = e->uncorr_repeats;
          memset(e, 0, sizeof(*e));
          e->followed = followed;
          e->uncorr_repeats = repeats;
          e->settled = !repeats;
        }
      } else {
        expect = RESP_SLVERR;
      }
  }
  if (either) return errors;
  errors += check(end, resp == expect, "write of %08x to register 0x%04x answered %d, expected %d",
                  value, addr, resp, expect);
  return errors;
}

int etm_model_reg_read(int addr, int data, int resp, int64_t start, int64_t end) {
  uint32_t value = (uint32_t)data, expect = 0, mask = 0xFFFFFFFFu;
  int      expect_resp = RESP_OKAY, errors = 0;
  int      port = (addr - REG_PORT_BASE) >> 4;

  evaluate_until(end, end);
  switch (addr) {
    case REG_ID: expect = ETM_ID_VALUE; break;
    case REG_BUILD: {
      int ls = 0, ld = 0;
      while ((1 << ls) < m.subscribers) ls++;
      while ((1 << ld) < m.descriptors) ld++;
      expect = (uint32_t)ls | ((uint32_t)m.queues_per_sub << 8) | ((uint32_t)ld << 16);
      break;
    }
    case REG_CTRL: expect = m.ctrl; break;
    case REG_STATUS: {
      int is_drained = drained(start);
      expect = (m.init_done ? 1u : 0u) | ((uint32_t)(is_drained == 1) << 2) | ((m.ctrl & 1) << 3);
      mask = 0xFFFFFFFAu | (m.init_done ? 1u : 0u) | (is_drained >= 0 ? 4u : 0u);
      if (m.fault_planted || ecc_followed()) mask &= ~2u;
      /* ENABLE may be read back one way or the other right after a write */
      if (start - m.enable_change < 4) mask &= ~8u;
      break;
    }
    case REG_MAX_LEN: expect = m.max_len; break;
    case REG_POOL_SIZE: expect = m.pool_size; break;
    case REG_PRIO_RESERVE: expect = m.prio_reserve; break;
    case REG_DYN_SHIFT: expect = m.dyn_shift; break;
    case REG_INT_STATUS:
      expect = m.int_status;
      if (!m.init_done) mask &= ~(1u << INT_INIT_DONE);
      if (m.int_fuzzy || m.event_fuzzy) mask &= ~3u;
      if (m.fault_planted || ecc_followed())
        mask &= ~((1u << INT_FATAL) | (1u << INT_ECC_CORR) | (1u << INT_ECC_UNCORR));
      break;
    case REG_INT_ENABLE: expect = m.int_enable; break;
    case REG_EVENT:
      if (m.event_count > 0) {
        expect = m.events[m.event_head];
        m.event_head = (m.event_head + 1) % EVENT_DEPTH;
        m.event_count--;
      }
      if (m.event_fuzzy) mask = 0;
      break;
    case REG_EVENT_LOST:
      expect = m.event_lost;
      if (m.event_fuzzy) mask = 0;
      break;
    case REG_DROP_INVALID: expect = m.drop_invalid; break;
    case REG_TIME:
      errors += check(end, (int64_t)value >= start && (int64_t)value <= end,
                      "TIME read %u outside the access window %lld..%lld", value,
                      (long long)start, (long long)end);
      mask = 0;
      break;
    case REG_TBL_CMD: expect = m.tbl_cmd; break;
    case REG_TBL_INDEX: expect = m.tbl_index; break;
    case REG_TBL_STATUS: expect = m.tbl_status; break;
    case REG_SHD_COMMIT: expect = m.shd_commit; break;
    case REG_SHD_ERROR:
      expect = m.shd_error_node;
      if (m.shd_event >= start - 4) mask = 0;
      break;
    case REG_SHD_STATUS: {
      int queued = m.shd_count < SHD_DEPTH ? m.shd_count : SHD_DEPTH;
      expect = (uint32_t)queued | (queued == SHD_DEPTH ? SHD_FULL : 0) |
               (m.shd_repeat ? SHD_REPEAT : 0) | (m.shd_error ? SHD_ERROR : 0) |
               (m.shd_applied << 16);
      /* The count and the flags move a few cycles after the model sees the event */
      if (m.shd_event >= start - 4) mask &= ~(0xFFFF010Fu | SHD_ERROR);
      if (m.shd_repeat_event >= start - 4 || m.shd_repeat_unknown) mask &= ~SHD_REPEAT;
      break;
    }
    case REG_CLOSED_COUNT:
      for (int level = 0; level < NUM_LEVELS; level++) {
        int unsure = 0;
        expect |= (uint32_t)listed_count(level, start, &unsure) << (8 * level);
        if (unsure || (m.ecc[ECC_TBL_TOK_QCFG + 2 * level].followed &&
                       !m.ecc[ECC_TBL_TOK_QCFG + 2 * level].settled)) {
          mask &= ~(0xFFu << (8 * level));
          mask &= 0x00FFFFFFu;
        }
      }
      expect |= (uint32_t)m.closed_lost << 24;
      break;
    case REG_TBL_DATA0:
    case REG_TBL_DATA0 + 4:
    case REG_TBL_DATA0 + 8:
    case REG_TBL_DATA0 + 12: {
      int i = (addr - REG_TBL_DATA0) >> 2;
      expect = m.tbl_data[i];
      mask = m.tbl_data_mask[i];
      if (resp == RESP_OKAY) errors += counter_word_read(i, value, end);
      break;
    }
    default:
      if (addr >= REG_PORT_BASE && addr < REG_PORT_BASE + 16 * NUM_PORTS && (addr & 3) == 0) {
        switch (addr & 0xF) {
          case 0x0: expect = m.port_rate[port]; break;
          case 0x4: expect = m.port_burst[port]; break;
          case 0x8: expect = m.port_overhead[port]; break;
          default: expect = m.port_quantum[port];
        }
      } else if (ecc_register(addr)) {
        ecc_expect(addr, &expect, &mask);
      } else if (addr >= REG_CLOSED_NODE && addr < REG_CLOSED_NODE + 4 * NUM_LEVELS * CLOSED_SLOTS &&
                 (addr & 3) == 0) {
        /* Slots fill in the order the errors are found, which the model
           does not follow, so the test checks the lists */
        mask = 0;
      } else {
        expect_resp = RESP_SLVERR;
      }
  }
  errors += check(end, resp == expect_resp, "read of register 0x%04x answered %d, expected %d", addr,
                  resp, expect_resp);
  errors += check(end, ((value ^ expect) & mask) == 0,
                  "read of register 0x%04x returned %08x, expected %08x (mask %08x)", addr, value,
                  expect, mask);
  return errors;
}

/* ----------------------------------------------------------------------------
 * Queries
 * ------------------------------------------------------------------------- */
/* Pool occupancy once every enqueue up to now is decided, -1 while one is
   still open */
int etm_model_used(int64_t now) {
  evaluate_until(now, now);
  return m.uncertain_count > 0 ? -1 : m.used;
}

int etm_model_outstanding(int64_t now) {
  int count = 0;
  evaluate_until(now, now);
  for (int q = 0; q < m.queues; q++) {
    for (int i = m.qlist[q].head; i >= 0; i = m.desc[i].next)
      if (m.desc[i].state != D_DROPPED && !m.desc[i].released) count++;
  }
  for (int i = 0; i < m.expect_free.count; i++)
    if (m.desc[ring_at(&m.expect_free, i)].state != D_ADMITTED) count++;
  return count;
}

int etm_model_report_outstanding(int limit) {
  int shown = 0;
  for (int q = 0; q < m.queues && shown < limit; q++) {
    for (int i = m.qlist[q].head; i >= 0 && shown < limit; i = m.desc[i].next) {
      desc_t *d = &m.desc[i];
      if (d->state == D_DROPPED || d->released) continue;
      printf("MODEL: handle %08x on queue %d enqueued @%lld %s, never released\n", d->handle,
             d->queue, (long long)d->t_enqueue, d->picked ? "picked" : "not picked");
      if (shown == 0) describe_path(q, m.last_step);
      shown++;
    }
  }
  for (int i = 0; i < m.expect_free.count && shown < limit; i++) {
    desc_t *d = &m.desc[ring_at(&m.expect_free, i)];
    if (d->state == D_ADMITTED) continue;
    shown++;
    printf("MODEL: handle %08x dropped with reason %d @%lld, never returned\n", d->handle,
           d->reason, (long long)d->t_enqueue);
  }
  return shown;
}

int64_t etm_model_stat(int level, int index, int what) {
  node_t *n;
  if (level < 0 || level >= NUM_LEVELS || index < 0 || index >= m.node_count[level]) return 0;
  n = &m.nodes[level][index];
  switch (what) {
    case ETM_STAT_PACKETS: return n->packets;
    case ETM_STAT_DEBIT_BYTES: return n->debit_bytes;
    case ETM_STAT_FIRST_RELEASE: return n->first_release;
    case ETM_STAT_LAST_RELEASE: return n->last_release;
    case ETM_STAT_PICKS: return n->picks;
    case ETM_STAT_COMMITTED_PICKS: return n->committed_picks;
    case ETM_STAT_PEAK_EXCESS: return n->peak_excess >> 8;
    case ETM_STAT_DEBIT_AT_FIRST: return n->first_debit;
    case ETM_STAT_WRITE_MARGIN: return n->write_picks ? n->write_margin >> 8 : 0;
    case ETM_STAT_WRITE_PICKS: return n->write_picks;
    case ETM_STAT_CLAMP_MARGIN: return n->clamp_picks ? n->clamp_margin >> 8 : 0;
    case ETM_STAT_CLAMP_PICKS: return n->clamp_picks;
    case ETM_STAT_CLAMP_EXEMPT: return n->clamp_exempt;
    case ETM_STAT_CLAMP_EARLY: return n->clamp_early;
    case ETM_STAT_CLAMP_K: return n->clamp_k;
    case ETM_STAT_CLAMP_ZERO: return n->clamp_zero;
    default: return 0;
  }
}

/* Counter field (0 packets, 1 bytes) of table 0 to 3 as the model holds it */
int64_t etm_model_counter(int table, int index, int field) {
  const counter_t *c;
  if (table < 0 || table >= STAT_TABLES || index < 0 ||
      index >= m.node_count[counter_level(table)])
    return 0;
  c = &m.counters[table][index];
  return (int64_t)(field ? c->bytes : c->packets);
}

/* 0 once a clear's returned value was lost, so the node can't be predicted */
int etm_model_counter_known(int table, int index) {
  if (table < 0 || table >= STAT_TABLES || index < 0 ||
      index >= m.node_count[counter_level(table)])
    return 0;
  return !m.counter_unknown[table][index];
}

/* Counts since reset, clears ignored: field 0 packets, 1 bytes */
int64_t etm_model_counter_total(int table, int index, int field) {
  int counts[STAT_TABLES] = {m.queues, m.subscribers, m.queues, m.subscribers};
  if (table < 0 || table >= STAT_TABLES || index < 0 || index >= counts[table]) return -1;
  if (!m.counter_totals[table]) return 0;
  return (int64_t)(field ? m.counter_totals[table][index].bytes
                         : m.counter_totals[table][index].packets);
}

int64_t etm_model_bucket(int level, int index, int committed) {
  node_t *n;
  if (level < 0 || level >= NUM_LEVELS || index < 0 || index >= m.node_count[level]) return 0;
  n = &m.nodes[level][index];
  return committed ? n->committed : n->peak;
}
