/* ============================================================================
 * etm_disc.h : scheduling discipline model, internal interface
 * ============================================================================
 */
#ifndef ETM_DISC_H
#define ETM_DISC_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Registers of the reference model that the scheduler reads
 * ------------------------------------------------------------------------- */
int etm_cfg_quantum(int port);
int etm_cfg_overhead(int port);
int etm_cfg_port_rate(int port);
int etm_cfg_port_burst(int port);
int etm_cfg_mode_100g(void);
int etm_cfg_enabled(void);
int64_t etm_bucket_high(int level, int index, int committed, int64_t now);
int     etm_bucket_wake_allowed(int level, int index, int committed, int64_t now);

/* ----------------------------------------------------------------------------
 * Bucket values after a release, whole bytes, as a range
 * ------------------------------------------------------------------------- */
typedef struct {
  int64_t low[6];
  int64_t high[6];
} disc_headroom_t;

void disc_init(int subscribers, int queues_per_sub);
void disc_reset(void);
void disc_set_check(int on);
void disc_set_verbose(int level);
int  disc_count(int what);

/* Events of one cycle, then the tick of that cycle */
void disc_release_result(const disc_headroom_t *headroom);
void disc_notice(int64_t now, int queue, int length);
void disc_refill(int64_t now, int chain, int start, int queue);
void disc_sent(int64_t now, int chain);
void disc_fill(int64_t now, int queue);
void disc_release(int64_t now, int tag, int port, int prio, int debit);
void disc_budget(int64_t now, int port, int64_t ahead);
void disc_headroom(int64_t now, int tag, const int64_t value[6]);
void disc_wake(int64_t now, int level, int node, int kind, int64_t value);
int64_t disc_config(int64_t now, int level, int node, int64_t peak, int64_t committed);
void disc_request(int64_t now, int table, int write, int index, const uint32_t entry[4]);
void disc_table(int64_t now, int busy, int table, int write, int index, const uint32_t entry[4]);
void disc_append(int64_t now, int bits, int sub, int second_bits, int second_sub);
int  disc_tick(int64_t now, int valid, int spent, uint64_t low, uint64_t high);

enum { DISC_EXACT = 0, DISC_WINDOW, DISC_WRONG, DISC_SPENT, DISC_UNUSED, DISC_WITHHELD,
       DISC_BUFFERED, DISC_OVER_BOUND, DISC_COVER = 8 };

/* Turns and list rules reached: repeat group picks, excess subscribers,
 * classes and groups served alone, unlinks from the other normal list */
enum { DISC_REPEAT_PICK = 24, DISC_ALONE_SUB, DISC_ALONE_QUEUE, DISC_ALONE_GROUP, DISC_UNLINK };

/* Activation figures by queue, express first: worst wait in slots, the bound
 * of that activation, the least slack below a bound and the count served */
enum { DISC_WAIT = 32, DISC_WAIT_BOUND = 40, DISC_SLACK = 48, DISC_SERVED = 56 };

/* Situations in which a discipline fault changes a choice */
enum {
  COVER_PRIO_PORT = 0,
  COVER_NORMAL_PORT,
  COVER_PRIO_GROUP,
  COVER_COMMITTED_GROUP,
  COVER_EXCESS_GROUP,
  COVER_COMMITTED_CLASS,
  COVER_EXCESS_CLASS,
  COVER_GROUP_OWED,
  COVER_SUB_SKIP,
  COVER_QUEUE_SKIP,
  COVER_APPEND_BEHIND,
  COVER_ROTATE_BEHIND,
  COVER_TWO_APPENDS,
  DISC_COVER_COUNT
};

/* Forwarding paths of the group state reached, read at DISC_PATH + path */
enum { DISC_PATH = 64 };

/* Clamps of a pending write that lowered a value: group clamp returns,
 * group headroom returns, group wake-ups and subscriber-level reads */
enum { DISC_CLAMP_RETURN = 112, DISC_CLAMP_HEADROOM, DISC_CLAMP_WAKE, DISC_CLAMP_READ };

/* Cycles in which the append scrub held a fill that could be taken */
enum { DISC_SCRUB_HOLD = 120 };

enum {
  PATH_BACK_TO_BACK = 0,
  PATH_BACK_TO_BACK_RELEASE,
  PATH_BACK_TO_BACK_TIGHT,
  PATH_RELEASE_PICK,
  PATH_RELEASE_OUTCOME,
  PATH_RELEASE_THEN_CHECK,
  PATH_RELEASE_PICK_TIGHT,
  PATH_WAKE_RELEASE_PEAK,
  PATH_WAKE_RELEASE_IDLE,
  PATH_WAKE_RELEASE_COMMITTED,
  PATH_WAKE_AFTER_RELEASE,
  PATH_ALTERNATE_EMPTIED,
  PATH_ALTERNATE_MARGIN,
  PATH_SKIP_THEN_PICK,
  PATH_SKIP_THEN_SKIP,
  PATH_PICK_THEN_SKIP,
  PATH_APPENDS_SAME_LIST,
  PATH_APPENDS_SAME_EMPTY,
  PATH_APPENDS_OTHER_LIST,
  PATH_APPENDS_HEAD_READ,
  PATH_RELEASE_LATE_DEBIT,
  PATH_RELEASE_AFTER_RELEASE,
  PATH_SKIP_UNDER_LATE_DEBIT,
  PATH_WAKE_BEFORE_RELEASE,
  PATH_REPEAT_ROTATE,
  PATH_REPEAT_REMOVE,
  PATH_REPEAT_EMPTIED,
  PATH_REPEAT_MOVE,
  PATH_HEAD_READ_SAME_LIST,
  PATH_HEAD_READ_OTHER_LIST,
  PATH_SUCCESSOR_APPEND,
  PATH_TAIL_FROM_SECOND_BANK,
  PATH_HEAD_FROM_SECOND_BANK,
  PATH_CHECK_SECOND_BANK,
  PATH_WAKE_NEAR_RELEASE,
  PATH_LATE_RELEASE_DROP,
  PATH_ALTERNATE_AFTER_DROP,
  PATH_COUNT
};

#endif
