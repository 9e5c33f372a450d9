.. ============================================================================
.. verification.rst : test plan, targets, checks and known issues
.. ============================================================================

===============================
Electra-TM Verification Plan
===============================

1. Approach
===========

Electra-TM is verified at two levels. Each unit has self-checking tests with
a unit-level model written from the specification, and the scheduler and the
token engine have testbenches of their own. The top level is checked against
a transaction-level reference model in C, called over DPI-C, which predicts
every admit or drop decision, the free-return handles and every bucket value
at every release, and checks the scheduling discipline through the decision
monitor. The reference model and the top-level and scheduler testbenches were
written from the specification without reading the RTL.

Checkers bound to the units assert the handshakes, FIFO bounds and the
invariants of each unit: no descriptor both free and linked, queue depth
equal to chain length, one decision per slot, credits within range, results
in order, no wheel entry lost or drained early. Every test runs with the
checkers bound, on fixed seeds, and prints ``TEST PASSED checks=N`` only when
no check failed and at least one was made. A cycle watchdog ends a test that
stops making progress.

2. Checks and make targets
==========================

The checks below are run by the make targets named. ``make check`` runs the
first four and is the command of continuous integration.

=====================  ==================================================  ==================
Target                 Check                                               State
=====================  ==================================================  ==================
``make lint``          Verilator -Wall and slang on every build point,     Run in CI
                       waivers with reasons in the waiver file
``make elab``          Synthesis lint of etm_top on every build point:     Run in CI
                       no latch, loop, undriven or multiply driven net
``make test``          Every test of every test list                       Run in CI
``make mutants``       Planted one-line faults of the units whose tests    Run in CI for the
                       pass, each against the test named in its row        enabled units
``make coverage``      Line and branch coverage with Verilator             Not in CI yet
``make formal``        SymbiYosys proofs at small sizes                    Not in CI yet
``make synth``         Synthesis of every unit at the slow corner          Release only
``make pnr``           Layout of units at reduced size                     Release only
=====================  ==================================================  ==================

The mutant table holds deliberate test bugs. Each row is applied to a copy
of the tree, never to the product, and counts as killed only when the copy
passes the synthesis lint, elaborates and then fails its test. A survivor
gets a new test, or is waived with a reason (two at most).

3. Test environments
====================

The test environments are listed below. Their tests are listed in the test
list of each folder.

==============  ==================================  =========================================
Folder          Scope                               Expected values from
==============  ==================================  =========================================
dv/common       RAM, FIFO and synchronizer          Array and queue models in the testbench
                wrappers, RAM macro mapping
dv/enq          Admission alone, queue table with   Admission model, per-queue chain model
                store, the whole enqueue path
dv/deq          Dequeue and port arbiter            Cycle model of staging, budget and pause
dv/cfg          AXI4-Lite, registers, table         Register model, exact reciprocal search
                sequencer, reciprocal               over all 65,536 codes
dv/tok          Token engine                        Bucket model with exact refill arithmetic
dv/whl          Timing wheel                        Entry model: never early, never lost
dv/sch          Scheduler                           Model of the discipline with stand-ins for
                                                    every neighbouring unit
dv/sch_smoke    Scheduler main path                 Directed expectations
dv/top          Whole block                         C reference model over DPI-C
==============  ==================================  =========================================

4. Cover points
===============

The cover points below are the conditions the tests must reach. Each is
reached by the tests named, which count it in their logs or check it
directly.

==================================================  ==========================================
Cover point                                         Tests
==================================================  ==========================================
Every drop reason, every limit at its boundary,     enq_adm_directed_q4, enq_adm_random_q4,
each color, the priority reserve                    top_admission, top_free_exhaustion_prio
Enqueue and dequeue of one queue at depths 0, 1,    enq_qd_collide_q4, enq_qd_collide_q1,
2, 4, 5 at every slot offset                        top_dr01_enqueue_pick_race
Free-list exhaustion and refill, recycle FIFO       enq_qd_exhaust_q4, enq_qd_exhaust_q1
spill, chained refill reads
Free-return and dequeue backpressure, long          enq_adm_random_q4, deq_stall_dr06,
TREADY stall                                        top_dr06_tready_stall
Pause per port, both port modes, port budget at     deq_pause, deq_rate_25g, deq_rate_100g,
25G and 100G, priority bypass                       deq_prio_bypass_25g_dr12, top_long_pause
Refill over short and long gaps, cap, floor,        tok_directed, tok_random_q4, tok_sweep_*
zero and unlimited rates, refresh sweep
Releases through one node on consecutive slots      tok_one_queue, top_consecutive_slots
Committed debit only on committed service           tok_directed, top_dr10_committed_split
Wake-ups in the fine span, beyond it, beyond the    whl_fine_*, whl_coarse_*,
coarse span, stale entries, backpressure            whl_stale_*, whl_backpressure,
                                                    top_wake_beyond_fine
Two insertions and two drains per slot sustained    whl_sustained_4k, whl_sustained_coarse
Band order, priority propagation, credit class      sch_priority, sch_committed,
                                                    sch_credit_class, top_dr12_prio_latency_port3
DRR with small and large quanta and skips           sch_drr_small, sch_drr_large, sch_drr_mixed,
                                                    top_fairness, top_dr11_small_quantum_fairness
Exhaustion, parking, wake-up, return                sch_exhaust, sch_park, sch_park_many,
                                                    top_dr03_list_edit_load,
                                                    top_dr09_wheel_parking_load
Jumbo frames at headroom near one frame             sch_jumbo, top_dr05_jumbo_headroom,
                                                    top_jumbo_over_burst
Guarded table writes on busy nodes                  sch_cfg_guard, top_dr08_prio_enable_busy
AXI4-Lite timing, every register, every error       cfg_access, cfg_axi_timing, cfg_reset_values,
response, table sequencer, reciprocal codes         cfg_table, cfg_recip_all, top_registers
Reset in mid-traffic, access in the first cycle     enq_path_reset_q4, deq_random_reset_s12,
after reset, random initial state                   cfg_reset, top_reset_mid_traffic,
                                                    top_randinit
==================================================  ==========================================

5. Targets
==========

The targets of the requirements are measured at the top level by the tests
named below, which print each figure on a ``FIGURE`` line. The figures are
those of one ``make test`` run on the design as committed. A missed target is
listed again in section 6.

=====================================  ====================================  ==========  ============  ======
Target                                 Test (``make test``)                  Figure      Requirement   State
=====================================  ====================================  ==========  ============  ======
Throughput, 16,384 backlogged          top_throughput (default build)        1.000       0.999 of      Met
subscribers, 64-byte packets                                                 per slot    slots
One deep queue on every slot           top_dr02_head_cache_refill            1.000       0.999         Met
Shaped subscriber beside an unshaped   top_dr04_shaped_alone_in_group        0.955       0.999         Missed
group, slot use
Arrivals at one per slot on 64         top_dr18_class1_bank_budget           0.986       0.999         Missed
class-1 queues, slot use
Priority latency, idle port            top_prio_latency_idle                 22 cycles   32 cycles     Met
Priority latency, loaded port, 4x25G   top_prio_latency_loaded               837         1,215         Met
Priority latency, loaded port, 1x100G  top_prio_latency_100g                 154         328           Met
Priority latency after a pause with    top_dr16_prio_behind_jumbos           72          328           Met
seven jumbo frames queued
Priority latency, port 3 with ports    top_dr12_prio_latency_port3           23          32            Met
0 to 2 saturated
Rate accuracy at 10 Mb/s               top_rate_accuracy                     0.000%      0.5%          Met
Rate accuracy at 1 Gb/s                top_rate_accuracy                     0.026%      0.5%          Met
Rate accuracy at 25 Gb/s               top_rate_accuracy                     0.006%      0.5%          Met
Peak bound excess over rate x T +      top_peak_bound                        9,067       9,216 bytes   Met
burst
Fairness, 64-byte packets, 10,000      top_fairness                          0.07%       2%            Met
packets
Fairness, mixed sizes, small quanta    top_dr11_small_quantum_fairness       0.08%       2%            Met
Parking at every packet, rate error    top_dr03_list_edit_load               0.048%      0.5%          Met
=====================================  ====================================  ==========  ============  ======

The loaded-port latency targets are one 9,216-byte packet time at the port
rate (including the 20-byte wire overhead) plus 32 cycles. The peak bound is
counted in packet length bytes, as section 5.3 of the Electra-TM Interface
Specification states.

Synthesis at the slow corner (``make synth`` at the default build) gives the
worst paths below against the 2.5 ns clock and the 100 ps setup uncertainty
of the constraints. The estimate is the synthesis figure with its layout
estimate, on which timing is judged. The ideal figure is static timing with
ideal clocks and wire loads by fan-out, and is given for comparison. Slacks
are in ps.

==========  ================================================  ========  ======
Unit        Worst estimated path                              Estimate  Ideal
==========  ================================================  ========  ======
etm_adm     Subscriber occupancy RAM read to its write data   12        -35
etm_dsc     Link RAM read to the refill length output         5         -115
etm_qtb     Depth RAM read to its write data                  91        62
etm_deq     Port rate input to the port budget                52        -362
etm_tok     Group refill multiplier stages                    44        -218
etm_whl     Lane initialization to the tail RAM read enable   9         -1,324
etm_cfg     Reciprocal remainder to the reciprocal result     827       787
etm_sch     Cache length RAM read, through the pick, to the   -143      -547
            cache append RAM write data
etm_top     TOP_PATH                                          TOP_EST   TOP_ID
==========  ================================================  ========  ======

6. Known issues
===============

The issues below are open. Tests that fail stand in the known-failures list
of the test runner with the same reasons, so they run in every check and do
not fail it.

==================================  ==========================================================
Issue                               Reason or state
==================================  ==========================================================
sch_drr_small, sch_drr_large,       Slot use 0.87 to 0.99 where a decision is due on every
sch_exhaust,                        slot. Switching between deep queues breaks the store's
top_dr04_shaped_alone_in_group,     refill chain, and four cached lengths leave no slack for
top_dr18_class1_bank_budget         the delay from pick to usable length. A chain per queue in
                                    the store or a deeper cache is needed.
top_dr09_wheel_parking_load         Committed picks with the committed bucket about 45 bytes
                                    below zero, about 600 cycles early. A committed wake-up
                                    computed before a release of the same node can reach the
                                    scheduler after that release's headroom.
top_dr17_rate_raise_parked          Design review finding DR-17 is not fixed: the new rate
                                    takes effect when the old wheel entry drains.
fv_dsc_sim                          With fetch and refill reads filling the link RAM read
                                    port, the linked free list is popped too slowly, so the
                                    store can offer no descriptor while descriptors are free.
                                    Releases bound fetches through the credits, so the
                                    window is short in the block, but admission can drop a
                                    descriptor for NO_DESCRIPTOR in it.
Timing                              ``make synth``: the scheduler misses the clock by 143 ps
                                    in the estimate at the default build, from the cached
                                    length through the pick into the append RAM of the cache
                                    and the queue deficit register. Its ideal figure (-547 ps)
                                    is set by the pick outcome, which reaches the list state
                                    and the group margins in the same cycle. The estimate
                                    moved by up to 140 ps between runs after small changes of
                                    the RTL.
Layout                              ``make pnr``: etm_deq at s256_q4_d4k routes clean, meets
                                    setup and hold at both corners and is equivalent to its
                                    RTL. A unit with register-file macros (etm_tok) leaves
                                    about 4,000 spacing violations at the macro pins.
Not built                           Statistics counters, shadow tables with per-node commit,
                                    SECDED with scrubbing, error counters and the fatal
                                    pointer-error stop (DR-7). TUSER is always 0.
Activation bandwidth                One activation per slot. Under a storm of notices, table
                                    commands to the scheduler waited up to 122 cycles.
Formal depth                        ``make formal`` proves the free list, queue order and wheel
                                    conservation as bounded proofs only (depths 20, 20 and 24
                                    cycles). Induction and PDR did not finish.
Coverage                            ``make coverage`` measured 99.9% of lines and 99.8% of
                                    branches in one run made before the last scheduler
                                    changes. It is not part of the check: that run took 39
                                    minutes and fails on the tests listed above, which fail
                                    in Verilator too.
Mutants of the scheduler            Its six rows are drawn but not run in the check, because
                                    the scheduler's own tests do not all pass.
File size                           etm_tok_lane and etm_whl_lane are past 600 lines
                                    including declarations. etm_sch_sub has 672 lines, of
                                    which about 170 are its port list and declarations.
==================================  ==========================================================
