// ============================================================================
// etm_tb_pkg.sv : reference model imports for the top-level testbench
// ============================================================================

package etm_tb_pkg;

  // --------------------------------------------------------------------------
  // Set-up and reset
  // --------------------------------------------------------------------------
  import "DPI-C" function int etm_model_init(int subscribers, int queues_per_sub,
                                             int descriptors);
  import "DPI-C" function void etm_model_reset();
  import "DPI-C" function void etm_model_set_verbose(int level);
  import "DPI-C" function void etm_model_init_done(longint now);
  import "DPI-C" function void etm_model_fault_planted();
  import "DPI-C" function void etm_model_ecc_plant(int table_number, int addr, int flips);
  import "DPI-C" function void etm_model_ecc_settled(int table_number);
  import "DPI-C" function void etm_model_tok_replaced(int level, int index, longint earliest,
                                                     longint latest);
  import "DPI-C" function longint etm_model_token_lowest();
  import "DPI-C" function int etm_model_ecc_fatal();
  import "DPI-C" function int etm_model_ecc_uncorr_floor(int table_number);
  import "DPI-C" function void etm_model_set_band_check(int lag);
  import "DPI-C" function void etm_model_set_discipline(int on);
  import "DPI-C" function void etm_model_set_write_check(int group_lag, int lag);

  // --------------------------------------------------------------------------
  // Port events
  // --------------------------------------------------------------------------
  import "DPI-C" function int etm_model_enqueue(int handle, int queue_number, int length, int color,
                                                longint now);
  import "DPI-C" function int etm_model_free(int handle, longint now);
  import "DPI-C" function int etm_model_decision(longint low, longint high, int spent,
                                                 longint now);
  import "DPI-C" function int etm_model_present(longint low, int port, longint now);
  import "DPI-C" function int etm_model_release(longint low, int port, int user, longint now,
                                                output longint enqueue_time);
  import "DPI-C" function int etm_model_pause(int port, int level, longint now);
  import "DPI-C" function int etm_model_step(longint now);
  import "DPI-C" function void etm_model_sched_notice(longint now, int queue_number, int length);
  import "DPI-C" function void etm_model_sched_refill(longint now, int chain, int start,
                                                      int queue_number);
  import "DPI-C" function void etm_model_sched_sent(longint now, int chain);
  import "DPI-C" function void etm_model_sched_fill(longint now, int queue_number);
  import "DPI-C" function void etm_model_sched_release(longint now, int tag, int port, int prio,
                                                       int debit);
  import "DPI-C" function void etm_model_sched_budget(longint now, int port, longint ahead);
  import "DPI-C" function void etm_model_sched_headroom(longint now, int tag, longint queue_peak,
                                                        longint queue_committed,
                                                        longint sub_peak,
                                                        longint sub_committed,
                                                        longint group_peak,
                                                        longint group_committed);
  import "DPI-C" function int etm_model_sched_config(longint now, int level, int index,
                                                     longint peak, longint committed);
  import "DPI-C" function void etm_model_sched_wake(longint now, int level, int node, int kind,
                                                    longint value);
  import "DPI-C" function void etm_model_sched_request(longint now, int table_id, int write,
                                                       int index, int word0, int word1, int word2,
                                                       int word3);
  import "DPI-C" function void etm_model_sched_table(longint now, int busy, int table_id,
                                                     int write, int index, int word0, int word1,
                                                     int word2, int word3);
  import "DPI-C" function void etm_model_sched_append(longint now, int bits, int sub,
                                                     int second_bits, int second_sub);
  import "DPI-C" function void etm_model_shadow_fault(int level, int index);
  import "DPI-C" function int etm_model_commit_read(longint finish, int level, int index);
  import "DPI-C" function int etm_model_commit_open(longint start, int level, int index);
  import "DPI-C" function int etm_model_commit(longint start, longint finish, int level,
                                               int index);
  import "DPI-C" function void etm_model_discipline_strict(int on);
  import "DPI-C" function int etm_model_sched_tick(longint now, int valid, int spent,
                                                   longint low, longint high);
  import "DPI-C" function void etm_model_reg_accept(int addr, int data, int strb, longint now);
  import "DPI-C" function int etm_model_reg_write(int addr, int data, int strb, int resp,
                                                  longint start, longint finish);
  import "DPI-C" function int etm_model_reg_read(int addr, int data, int resp, longint start,
                                                 longint finish);

  // --------------------------------------------------------------------------
  // Queries
  // --------------------------------------------------------------------------
  import "DPI-C" function int etm_model_outstanding(longint now);
  import "DPI-C" function int etm_model_used(longint now);
  import "DPI-C" function int etm_model_report_outstanding(int limit);
  import "DPI-C" function longint etm_model_stat(int level, int index, int what);
  import "DPI-C" function longint etm_model_bucket(int level, int index, int committed);
  import "DPI-C" function longint etm_model_counter_total(int table_index, int index, int field);
  import "DPI-C" function int etm_model_checks();
  import "DPI-C" function int etm_model_errors();
  import "DPI-C" function int etm_model_drops(int reason);
  import "DPI-C" function int etm_model_drops_priority(int reason);
  import "DPI-C" function int etm_model_admitted(int what);
  import "DPI-C" function longint etm_model_counter(int table_index, int index, int field);
  import "DPI-C" function int etm_model_counter_known(int table_index, int index);
  import "DPI-C" function int etm_model_last_debit();
  import "DPI-C" function int etm_model_discipline(int what);
  import "DPI-C" function int etm_model_rate_code(real bytes_per_cycle);
  import "DPI-C" function int etm_model_burst_code(int bytes);
  import "DPI-C" function real etm_model_rate_value(int code);

  // --------------------------------------------------------------------------
  // Model selectors
  // --------------------------------------------------------------------------
  localparam int LVL_QUEUE = 0;
  localparam int LVL_SUB = 1;
  localparam int LVL_GROUP = 2;

  localparam int STAT_PACKETS = 0;
  localparam int STAT_DEBIT_BYTES = 1;
  localparam int STAT_FIRST_RELEASE = 2;
  localparam int STAT_LAST_RELEASE = 3;
  localparam int STAT_PICKS = 4;
  localparam int STAT_COMMITTED_PICKS = 5;
  localparam int STAT_PEAK_EXCESS = 6;
  localparam int STAT_DEBIT_AT_FIRST = 7;
  localparam int STAT_WRITE_MARGIN = 8;
  localparam int STAT_WRITE_PICKS = 9;
  localparam int STAT_CLAMP_MARGIN = 10;
  localparam int STAT_CLAMP_PICKS = 11;
  localparam int STAT_CLAMP_EXEMPT = 12;
  localparam int STAT_CLAMP_EARLY = 13;
  localparam int STAT_CLAMP_K = 14;
  localparam int STAT_CLAMP_ZERO = 15;

  // Admissions counted by etm_model_admitted
  localparam int ADM_NORMAL = 0;
  localparam int ADM_PRIORITY = 1;
  localparam int ADM_RESERVE = 2;

  localparam int DISC_EXACT = 0;
  localparam int DISC_WINDOW = 1;
  localparam int DISC_WRONG = 2;
  localparam int DISC_SPENT = 3;
  localparam int DISC_UNUSED = 4;
  localparam int DISC_COVER = 8;

  localparam int COVER_PRIO_PORT = 0;
  localparam int COVER_NORMAL_PORT = 1;
  localparam int COVER_PRIO_GROUP = 2;
  localparam int COVER_COMMITTED_GROUP = 3;
  localparam int COVER_EXCESS_GROUP = 4;
  localparam int COVER_COMMITTED_CLASS = 5;
  localparam int COVER_EXCESS_CLASS = 6;
  localparam int COVER_GROUP_OWED = 7;
  localparam int COVER_SUB_SKIP = 8;
  localparam int COVER_QUEUE_SKIP = 9;
  localparam int COVER_APPEND_BEHIND = 10;
  localparam int COVER_ROTATE_BEHIND = 11;
  localparam int COVER_TWO_APPENDS = 12;
  localparam int COVER_COUNT = 13;

  // Turn and list rules reached
  localparam int DISC_REPEAT_PICK = 24;
  localparam int DISC_ALONE_SUB = 25;
  localparam int DISC_ALONE_QUEUE = 26;
  localparam int DISC_ALONE_GROUP = 27;
  localparam int DISC_UNLINK = 28;

  // Fills held by the append scrub
  localparam int DISC_SCRUB_HOLD = 120;

  // Forwarding paths of the group state, read at DISC_PATH + path
  localparam int DISC_PATH = 64;

  // Clamps of a pending write that lowered a value
  localparam int DISC_CLAMP_RETURN = 112;
  localparam int DISC_CLAMP_HEADROOM = 113;
  localparam int DISC_CLAMP_WAKE = 114;
  localparam int DISC_CLAMP_READ = 115;
  localparam int PATH_BACK_TO_BACK = 0;
  localparam int PATH_BACK_TO_BACK_RELEASE = 1;
  localparam int PATH_BACK_TO_BACK_TIGHT = 2;
  localparam int PATH_RELEASE_PICK = 3;
  localparam int PATH_RELEASE_OUTCOME = 4;
  localparam int PATH_RELEASE_THEN_CHECK = 5;
  localparam int PATH_RELEASE_PICK_TIGHT = 6;
  localparam int PATH_WAKE_RELEASE_PEAK = 7;
  localparam int PATH_WAKE_RELEASE_IDLE = 8;
  localparam int PATH_WAKE_RELEASE_COMMITTED = 9;
  localparam int PATH_WAKE_AFTER_RELEASE = 10;
  localparam int PATH_ALTERNATE_EMPTIED = 11;
  localparam int PATH_ALTERNATE_MARGIN = 12;
  localparam int PATH_SKIP_THEN_PICK = 13;
  localparam int PATH_SKIP_THEN_SKIP = 14;
  localparam int PATH_PICK_THEN_SKIP = 15;
  localparam int PATH_APPENDS_SAME_LIST = 16;
  localparam int PATH_APPENDS_SAME_EMPTY = 17;
  localparam int PATH_APPENDS_OTHER_LIST = 18;
  localparam int PATH_APPENDS_HEAD_READ = 19;
  localparam int PATH_RELEASE_LATE_DEBIT = 20;
  localparam int PATH_RELEASE_AFTER_RELEASE = 21;
  localparam int PATH_SKIP_UNDER_LATE_DEBIT = 22;
  localparam int PATH_WAKE_BEFORE_RELEASE = 23;
  localparam int PATH_REPEAT_ROTATE = 24;
  localparam int PATH_REPEAT_REMOVE = 25;
  localparam int PATH_REPEAT_EMPTIED = 26;
  localparam int PATH_REPEAT_MOVE = 27;
  localparam int PATH_HEAD_READ_SAME_LIST = 28;
  localparam int PATH_HEAD_READ_OTHER_LIST = 29;
  localparam int PATH_SUCCESSOR_APPEND = 30;
  localparam int PATH_TAIL_FROM_SECOND_BANK = 31;
  localparam int PATH_HEAD_FROM_SECOND_BANK = 32;
  localparam int PATH_CHECK_SECOND_BANK = 33;
  localparam int PATH_WAKE_NEAR_RELEASE = 34;
  localparam int PATH_LATE_RELEASE_DROP = 35;
  localparam int PATH_ALTERNATE_AFTER_DROP = 36;

  // Rates in bytes per cycle at 400 MHz
  function automatic real gbps(real rate);
    return rate * 1.0e9 / 8.0 / 400.0e6;
  endfunction

endpackage
