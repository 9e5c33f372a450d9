/* ============================================================================
 * etm_model.h : Electra-TM transaction-level reference model
 * ============================================================================
 */
#ifndef ETM_MODEL_H
#define ETM_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Levels, drop reasons, bands
 * ------------------------------------------------------------------------- */
enum { ETM_LEVEL_QUEUE = 0, ETM_LEVEL_SUB = 1, ETM_LEVEL_GROUP = 2 };

enum {
  ETM_DROP_NONE = 0,
  ETM_DROP_INVALID_QUEUE,
  ETM_DROP_ZERO_LENGTH,
  ETM_DROP_OVERSIZE,
  ETM_DROP_COLOR,
  ETM_DROP_QUEUE_DISABLED,
  ETM_DROP_QUEUE_STATIC,
  ETM_DROP_QUEUE_DYNAMIC,
  ETM_DROP_SUB_STATIC,
  ETM_DROP_POOL,
  ETM_DROP_NO_DESCRIPTOR,
  ETM_DROP_CLOSED
};

enum { ETM_BAND_NONE = 0, ETM_BAND_PRIO, ETM_BAND_COMMITTED, ETM_BAND_EXCESS };

/* Admission counts for etm_model_admitted */
enum { ETM_ADM_NORMAL = 0, ETM_ADM_PRIORITY, ETM_ADM_RESERVE };

/* Statistics selectors for etm_model_stat */
enum {
  ETM_STAT_PACKETS = 0,
  ETM_STAT_DEBIT_BYTES,
  ETM_STAT_FIRST_RELEASE,
  ETM_STAT_LAST_RELEASE,
  ETM_STAT_PICKS,
  ETM_STAT_COMMITTED_PICKS,
  ETM_STAT_PEAK_EXCESS,
  ETM_STAT_DEBIT_AT_FIRST,
  ETM_STAT_WRITE_MARGIN,
  ETM_STAT_WRITE_PICKS,
  ETM_STAT_CLAMP_MARGIN,
  ETM_STAT_CLAMP_PICKS,
  ETM_STAT_CLAMP_EXEMPT,
  ETM_STAT_CLAMP_EARLY,
  ETM_STAT_CLAMP_K,
  ETM_STAT_CLAMP_ZERO
};

/* ----------------------------------------------------------------------------
 * Set-up and reset
 * ------------------------------------------------------------------------- */
int  etm_model_init(int subscribers, int queues_per_sub, int descriptors);
void etm_model_reset(void);
void etm_model_set_verbose(int level);
void etm_model_init_done(int64_t now);
void etm_model_fault_planted(void);
void etm_model_ecc_plant(int table, int addr, int flips);
void etm_model_ecc_settled(int table);
void etm_model_tok_replaced(int level, int index, int64_t earliest, int64_t latest);
int64_t etm_model_token_lowest(void);
int  etm_model_ecc_fatal(void);
int  etm_model_ecc_uncorr_floor(int table);

/* ----------------------------------------------------------------------------
 * Port events (each returns the number of mismatches found)
 * ------------------------------------------------------------------------- */
int etm_model_enqueue(int handle, int queue, int length, int color, int64_t now);
int etm_model_free(int handle, int64_t now);
int etm_model_decision(int64_t low, int64_t high, int spent, int64_t now);
int etm_model_present(int64_t low, int port, int64_t now);
int etm_model_release(int64_t low, int port, int user, int64_t now,
                      int64_t *enqueue_time);
int etm_model_pause(int port, int level, int64_t now);
int etm_model_step(int64_t now);

/* Scheduler events at the internal interfaces, in the cycle they are seen */
void etm_model_sched_notice(int64_t now, int queue, int length);
void etm_model_sched_refill(int64_t now, int chain, int start, int queue);
void etm_model_sched_sent(int64_t now, int chain);
void etm_model_sched_fill(int64_t now, int queue);
void etm_model_sched_release(int64_t now, int tag, int port, int prio, int debit);
void etm_model_sched_budget(int64_t now, int port, int64_t ahead);
void etm_model_sched_headroom(int64_t now, int tag, int64_t queue_peak, int64_t queue_committed,
                              int64_t sub_peak, int64_t sub_committed, int64_t group_peak,
                              int64_t group_committed);
void etm_model_sched_wake(int64_t now, int level, int node, int kind, int64_t value);
int  etm_model_sched_config(int64_t now, int level, int index, int64_t peak, int64_t committed);
void etm_model_sched_request(int64_t now, int table, int write, int index, int word0, int word1,
                             int word2, int word3);
void etm_model_sched_table(int64_t now, int busy, int table, int write, int index, int word0,
                           int word1, int word2, int word3);
void etm_model_sched_append(int64_t now, int bits, int sub, int second_bits, int second_sub);
void etm_model_shadow_fault(int level, int index);
int  etm_model_commit_read(int64_t end, int level, int index);
int  etm_model_commit_open(int64_t start, int level, int index);
int  etm_model_commit(int64_t start, int64_t end, int level, int index);
void etm_model_discipline_strict(int on);
int  etm_model_sched_tick(int64_t now, int valid, int spent, int64_t low, int64_t high);

/* AXI4-Lite accesses as seen: handshake cycle, response cycle, response */
void etm_model_reg_accept(int addr, int data, int strb, int64_t now);
int  etm_model_reg_write(int addr, int data, int strb, int resp,
                         int64_t start, int64_t end);
int  etm_model_reg_read(int addr, int data, int resp,
                        int64_t start, int64_t end);

/* ----------------------------------------------------------------------------
 * Queries for tests
 * ------------------------------------------------------------------------- */
int     etm_model_outstanding(int64_t now);
int     etm_model_used(int64_t now);
int     etm_model_report_outstanding(int limit);
int64_t etm_model_stat(int level, int index, int what);
int64_t etm_model_bucket(int level, int index, int committed);
int64_t etm_model_counter_total(int table, int index, int field);
int     etm_model_checks(void);
int     etm_model_last_debit(void);
int     etm_model_errors(void);
int     etm_model_drops(int reason);
int     etm_model_drops_priority(int reason);
int     etm_model_admitted(int what);
int64_t etm_model_counter(int table, int index, int field);
int     etm_model_counter_known(int table, int index);
int     etm_model_rate_code(double bytes_per_cycle);
int     etm_model_burst_code(int bytes);
double  etm_model_rate_value(int code);
void    etm_model_set_band_check(int lag);
void    etm_model_set_discipline(int on);
void    etm_model_set_write_check(int group_lag, int lag);
int     etm_model_discipline(int what);

#ifdef __cplusplus
}
#endif

#endif
