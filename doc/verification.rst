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
at every release, and the exact outcome of every scheduling decision. The
reference model and the top-level and scheduler testbenches were written from
the specification without reading the RTL. The scheduler's list engine also
has a bench of its own, which drives the slot protocol of the Electra-TM
Architecture, section 8.5, and was written beside the RTL.

The model predicts decisions by mirroring the scheduler state of section 5.4
of the Electra-TM Interface Specification: credits and port pointers, the
port budget ahead with the normal debits in flight, the group lists, the
subscriber class pointers, deficits with their fresh flags, the owed rounds
of each group and the skip run of each excess list, headrooms and
in-flight sums, the head-length cache counts with the sent refill reads of
each queue, the append reads of each class that time the scrub hold, and the
activation queues. It takes the internal event
interfaces named there (length notices, refill requests, sent reads and
fills, releases, headroom returns, wake-ups, table command completions and
list appends) in the cycle in which they occur. The port budget is formed
from the releases and the port registers, not from the arbiter's figure. A
PORT_RATE or PORT_BURST write can take effect in any cycle from its handshake
to its response (Interface Specification, section 10), so the model carries
the budget of each of those cycles and drops each one that a presentation
rules out. A presentation is wrong when no such budget allows it. The
model steps the four decision stages four cycles behind the design, so that
the record of every decision it predicts is already known. Every field of
every record is compared with the prediction, including spent records.
Because the model follows the fills and the sent reads, the servability of
every queue and the cycle of every fill activation are exact. The only
alternative accepted is an unused slot where a decision was predicted,
because holds are not seen.

Each top-level test prints ``FIGURE discipline exact=N window=M wrong=W``. N
counts the decisions that matched the prediction, M the predicted decisions
whose slot was left unused although the candidate or its alternate would
have passed the group check (a hold), and W the wrong choices and scheduler
state errors. The mirror also checks every list append against the
activation rules, every headroom return against the bucket model, and every
applied wake-up against the bucket it claims to have refilled. Every table
write and commit of a node owes one configuration return, valid seven cycles
after the write's cycle K, which is checked against the buckets as the write
left them at K. A missing return fails the test. From the first record that
sees a configuration return, every pick of its node is checked against the
model's peak bucket less the debits in flight. A wrong choice or a failed
state check fails every top-level test.

The model holds the four counters of every queue and subscriber (Interface
Specification, section 7.3). A release is counted in its dequeue handshake
cycle and a drop in its enqueue handshake cycle. The value returned by a
counter read must hold every event up to the handshake of its TBL_CMD write
and none after the write response, and a read-and-clear leaves in the
counter exactly the events that the returned value did not hold (section
10). The top-level testbench also measures every release and drop against
the TBL_CMD handshake of each read-and-clear of its queue or subscriber and
counts the offsets reached from 8 cycles before the handshake to 24 cycles
after it, which is past the write response (13 cycles at most in these
tests). A register write is applied by the model from the cycle in which its
address and data have both been accepted. Decisions are therefore accepted
from that cycle on when the write sets CTRL.ENABLE, and for 32 cycles after
the write response when it clears it.

The scheduler testbench runs a cycle model of the discipline beside the
scheduler. From the scheduler's inputs it predicts the record of every
decision slot, a moved descriptor or a spent decision with all the fields it
holds, every unused slot and every list append, so any other choice fails the
test. Each of its tests prints the number of records checked this way on a
``FIGURE`` line.

Checkers bound to the units assert the handshakes, FIFO bounds and the
invariants of each unit: no descriptor both free and linked, queue depth
equal to chain length, one decision per slot, credits within range, every
group's margin sign and room flag equal to those of a margin that the
scheduler checker follows from the port-level events, list heads taken from
the held registers only for the group picked one slot ahead, the link buffer
one cycle behind the flag of its decided writes, the registered wake-up room
equal to the mark rule on the wake-up activation queues, results in order, no wheel
entry lost or drained early, every refill answer the link
of the queue and descriptor it names, and no write-back of a protected word
that the owner wrote in or after the cycle of the read that found its error.
Every test runs with the
checkers bound, on fixed seeds, and prints ``TEST PASSED checks=N`` only when
no check failed and at least one was made. A cycle watchdog ends a test that
stops making progress.

2. Checks and make targets
==========================

The checks below are run by the make targets named. ``make check`` runs
lint, elab, test, mutants, formal and coverage and is the command of
continuous integration.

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
``make coverage``      Line and branch coverage of the RTL with Verilator  Run in CI
                       at the default build, cover points of section 4
                       (section 4.1); fails below 90%
``make formal``        SymbiYosys proofs at small sizes                    Run in CI
``make synth``         Synthesis of every unit and etm_top at the default  Release only
                       build at the slow corner; a failed run fails it
``make pnr``           Layout of every unit at s256_q4_d4k (the scheduler  Release only
                       at s256_q4_d4k_rf), clean route, timing at both
                       corners, equivalence, then timing of the assembled
                       top (section 5.2)
``make gate``          Synthesized etm_top at the s256_q4_d4k build in     Release only
                       one top-level test and from an unknown state
=====================  ==================================================  ==================

The mutant table holds deliberate test bugs. Each row is applied to a copy
of the tree, never to the product, and counts as killed only when the copy
passes the synthesis lint, elaborates and then fails its test, by a failed
check or the cycle watchdog. A build error or a wall-clock time-out is no
kill. The tests of a row run in the order given and stop at the first
failure, so the fastest known killer is named first. ``make mutants
ROWS=REGEX`` runs only the rows whose identifier matches, whether or not
their unit is enabled. A survivor gets a new test, or is proved equivalent by
an eqy proof that the mutant run repeats on the copy (M46 of the statistics
unit, whose length operand is zero-extended whatever its padding), or is
waived with a reason (two at most).

A fault in the reset value of a register that is rewritten before it is read
cannot be proved by eqy, because the argument needs the cycles after reset.
Such a row is proved by a sequential equivalence check from reset. Two copies
of the module that owns the line, or of the smallest enclosing module that
carries the argument, one from the unmutated tree and one from the mutant
copy, are placed in a miter. They share every input, reset included, and start
from one free state. Reset is asserted in the first cycle and may be asserted
again at any time, and every output must be equal in every cycle. An output
that is read only with its valid is compared while that valid is asserted. A
RAM wrapper is replaced in both copies by a cut whose read data is free but
equal in the two copies, and the cut's enables, and its addresses and write
data while enabled, must be equal. The miter is generated on every run from
the row's file, line and text, so it follows a line that moves. A cover run
beside the proof must reach eight cycles out of reset, because a proof under
contradicting assumptions would pass. SymbiYosys proves the miter by
induction, with every register of the two copies also asserted equal, and the
mutated register from the cycle after reset. A register that the mutated one
feeds in that cycle may be named to settle one cycle later. The mutant run
repeats the proof for a survivor listed as equivalent, and a failed,
undecided or timed-out proof fails the row. ``python3 dv/mutants/seq_proof.py
ID`` runs one proof on its own.

The rows with a sequential proof are listed below. Each time is the
wall-clock time of the cover run and the proof, run two at a time on a loaded
machine. The induction depth is 3.

=====  =============  ===============================  ================================  ========
Row    Module         Size                             Argument                          Time
=====  =============  ===============================  ================================  ========
M03    etm_adm        256 subscribers, one queue each  The threshold is read only by     11 s
                                                       the decision stage, whose valid
                                                       is low in reset and in the first
                                                       cycle after it. Its reset value
                                                       reaches only the drop reason of
                                                       the event word, while the event
                                                       valid is low.
M41    etm_whl_lane   256 nodes, full wheel            The due flag is rewritten in      47 s
                                                       every cycle out of reset, and
                                                       the initialization holds back
                                                       every detach until then.
=====  =============  ===============================  ================================  ========

The proofs are not vacuous. The miter of M03 fails in the base case with the
event word compared without its valid, and without the drop reason allowed to
settle a cycle later. The miter of M41 fails with the due flag inverted. An
unbounded pdr proof of the same miters, without the extra assertions, passed
for M03 at 4 subscribers in 4 minutes and for M41 at 4 nodes and a wheel of 4
and 4 slots in 8 minutes, and did not end in 15 minutes for M03 at 256
subscribers.

The scheduler's drawn rows, the three planted faults of its discipline (P02
to P04, chosen by hand) and the row on the wheel's held drain chain are
listed below, from the mutant step of a ``make check`` with 8 jobs, and for
M154 to M157 and the rows of etm_sch_pick.v and etm_sch_sub.v (M29, M114 to
M117, P02 and M170 to M174) from ``make mutants`` with 2 jobs. Each time is
the wall-clock time of the killing test, or of the proof, on a loaded
machine. M52 left the table with the membership write it planted a fault in,
when the list engine moved to single-write RAMs.

=====  ======================  ==================================  ==========================  ========
Row    File                    Fault                               Killed by                   Time
=====  ======================  ==================================  ==========================  ========
M26    etm_sch_port.v          ``sel_valid`` set instead of        sch_smoke_mixed             9 s
                               cleared
M28    etm_sch_port_select.v   ``cand_valid`` set instead of       Waived
                               cleared
M29    etm_sch_pick.v          ``s_wr`` set instead of cleared     sch_random_3                2 min
M37    etm_sch_cache.v         Cache entry left busy               sch_line_rate               5 s
M53    etm_sch_port_select.v   Committed mask ORed with the port   sch_credit_class            2 s
M54    etm_sch_pick.v          Class loop one pass too long        Proved equivalent           4 min
M84    etm_sch_ram_buf.v       Buffered link write only with a     sch_link_hold               53 s
                               port write
M85    etm_sch_ram_buf.v       Held link forwarded at every other  sch_link_hold               55 s
                               address
M87    etm_sch_act_filter.v    Wake-up pushed when any of its      sch_link_hold               52 s
                               conditions holds
M88    etm_sch_act_filter.v    Removal toggle of the wrong list    sch_act_queues              40 s
M89    etm_sch_act.v           Second activation's margin sign     sch_link_hold               31 s
                               inverted
M90    etm_sch_act.v           Table access flag set in reset      sch_reset_traffic           6 s
M91    etm_sch_act.v           Padding of the subscriber index     Proved equivalent           90 s
                               widened
M92    etm_sch_act_filter.v    Class 0 backlog compare inverted    sch_act_queues              44 s
M95    etm_whl_chain.v         Cursor stop at the held drain       fv_whl_stall_sim            2 s
                               chain's slot inverted
M98    etm_sch_list.v          Removal toggle write enable         sch_list_repeat             68 s
                               inverted
M99    etm_sch_list.v          Second link buffered for either     sch_list_repeat             67 s
                               append's link write
M100   etm_sch_list_bank.v     First bank write sets the tail's    sch_list_repeat             70 s
                               bank flop
M101   etm_sch_list.v          Move into a kind leaves its         sch_committed_return        48 s
                               removal toggle
M111   etm_sch_port.v          Repeat pick rotates again           sch_drr_group_share         18 s
M112   etm_sch_port.v          Repeat flag set for a pick of any   sch_discipline_ports        20 s
                               group
M113   etm_sch_port.v          Pick of a lone group not marked     sch_drr_alone               4 s
M114   etm_sch_pick.v          Lone excess class skipped           sch_discipline              34 s
M115   etm_sch_pick.v          Debit of a lone excess class not    sch_drr_queue_remainder     32 s
                               charged
M116   etm_sch_pick.v          Lone excess head skipped            sch_drr_alone               3 s
M117   etm_sch_pick.v          Lone excess head not left fresh     sch_drr_alone               2 s
M118   etm_sch_port_select.v   Every port with an excess group     sch_drr_group_share         16 s
                               taken as alone
M119   etm_sch_list.v          Alone test on the committed tail    sch_drr_wake_group          13 s
M154   etm_sch_port_owed.v     Idle pass taken by a group that     sch_drr_owed_mixed          38 s
                               owes or is on an idle port
M155   etm_sch_port_owed.v     Pick pass lowers no count           sch_drr_owed_mixed          26 s
M156   etm_sch_port.v          Division step taken whenever the    sch_drr_owed_mixed          22 s
                               quantum fits
M157   etm_sch_port.v          Deficit written as the quantum      sch_drr_owed_mixed          21 s
                               plus the remainder
P04    etm_sch_port_pointer.v  Round-robin mask kept at the        sch_random_1                21 s
                               group just served
P02    etm_sch_pick.v          Deficit not replenished on a skip   sch_drr_skip                11 s
M170   etm_sch_pick.v          Parked class in debt left out of    sch_drr_park_share_queue    28 s
                               the excess candidates
M171   etm_sch_pick.v          Subscriber left in debt removed     sch_drr_park_share_sub      35 s
                               instead of rotated
M172   etm_sch_sub.v           Lone excess class made fresh        sch_drr_queue_remainder     35 s
                               instead of raised by whole quanta
M173   etm_sch_pick.v          Lone excess class not raised after  sch_drr_queue_remainder     29 s
                               its debit
M174   etm_sch_pick.v          Zero debit taken as no charge       sch_drr_sub_zero_debit      25 s
M175   etm_sch_port_select.v   Late sign of block 0 read from the  sch_fwd_repeat_pick
                               copy of block 31
M176   etm_sch_port_select.v   Group taken as alone after another  top_park_group_share_2subs  33 s
                               group's excess pick
P03    etm_sch_list.v          Append into a non-empty list        sch_smoke                   567 s
                               writes its head
M131   etm_tok_lane.v          Stale window after a write of 8     tok_directed                1 s
                               cycles
M132   etm_tok_lane.v          A write marks no evaluation ahead   tok_directed                2 s
                               of it
M133   etm_tok_lane.v          Write notice lost behind a release  tok_directed                2 s
M134   etm_tok.v               Configuration return sent as a      tok_directed                1 s
                               headroom return
M135   etm_sch_sub_ram.v       Subscriber return writes no C_h     sch_cfg_return              26 s
M136   etm_sch_sub.v           Subscriber return appends to the    sch_cfg_return              28 s
                               excess list
M137   etm_sch_port.v          Late debit beside a group return    sch_cfg_return_q1           2 min
                               misses the return's P_h
M138   etm_sch_slot.v          Subscriber wake-up taken in a       sch_cfg_return              13 s
                               return's slot
M139   etm_sch_port.v          Group return writes no P_h          sch_cfg_return              62 s
M150   etm_sch_port.v          Committed wake-up not forwarded to  sch_fwd_wake_then_check     20 s
                               the check of W + 1
M151   etm_sch_port.v          Peak wake-up's room not forwarded   sch_fwd_wake_then_check     19 s
                               to the pick of W + 1
M152   etm_sch_port.v          Peak wake-up applied with           sch_fwd_wake_then_check     18 s
                               decisions in flight
M153   etm_sch_port.v          Group wake-up kept beside a return  sch_fwd_wake_then_check     17 s
                               of its group in W
=====  ======================  ==================================  ==========================  ========

M86, M93 and P03 left the table when the list heads and tails moved from
flops into RAMs, because their lines are gone. P03 was planted again on the
first append's head write, where every append then replaces the head of its
list, and M98 to M101 were drawn on the list engine after the move. These
five rows were run with ``make mutants ROWS='^(M9[89]|M10[01]|P03)$'
JOBS=3`` on a loaded machine. M101 survived its first tests, which make no
move between the normal lists, and sch_committed_return, named first in its row since,
kills it. sch_credit_class, the killer of the old P03, does not kill the new
one.

M131 to M139 plant faults in the configuration returns and were run with
``make mutants ROWS='^M13[1-9]$' JOBS=2``.

M150 to M153 plant faults in the group wake-up, which is registered in W and
applied in W + 1, and were run with ``make mutants ROWS='^M15[0-3]$'
JOBS=2``. M139 and M144 moved to the lines that took their work and are
still killed by sch_cfg_return and sch_clamp_write. No row removes the
forwarding of a peak wake-up's margin sign. That sign can differ from the
flop only for a negative wake-up headroom, which the wheel never sends. Such
a row survived the five tests it was run with (sch_park, sch_park_many,
sch_drr_wake_group, sch_fwd_wake_release_same_group and sch_random_1).

M36 (a cache add on an empty burst) left the table because its line is gone.
The cache now chooses its add between two candidates formed early. P01 and P02 were planted again on the lines that now do the same work.
P01 left the table when the port's pointer moves were put off to the next
phase 0, and P04 plants the same fault on the pointer overlay that took its
place. The committed round-robin pointer of a port is a mask of the groups
above the one served, and P04 leaves it at the mask from that group on. P02
writes the deficit of a skipped subscriber back without its quantum.

M54 is proved equivalent at one queue per subscriber. The extra pass only
sets the keep and normal backlog flags of the class at the class count, and
the class choice can never select it, because it requests only classes below
the count. The proof leaves the loop's temporaries and these flags unmatched
and amends the class choice, its open, owing and candidate classes included,
into the partitions that read it. Without this, a cut point can
offer a class index or class pointer equal to the class count, and eqy
reports those partitions unequal.

M28 survived every test of both scheduler test lists on all four build
points, top_reset_mid_traffic, top_randinit and sch_reset_traffic (a reset of
the scheduler in mid-traffic with the enable held), and it survives the seven
tests of its row on the rewritten port stage. ``cand_valid`` is read only
where the slot phase is 1 or the alternate candidate is valid, and both are
cleared by the same reset. The register is rewritten in the first cycle after
reset, whose phase is 0, before any of its readers can act. This argument
needs the phase sequence, which an eqy partition cannot assume, because every
partition that reads the register takes the phase as a free input or starts
from an undefined state. eqy reads and prepares the port stage at 512 groups
in about 7 minutes once the loop unroll limit of the reader is raised.

A sequential proof of M28 from reset is described on etm_sch_port at 512
groups, with the slot phase assumed as the scheduler drives it: low in reset
and in the first cycle after it, then toggling. The assumption is not proved
by the check. It holds because the scheduler's phase register is reset low
and inverted in every cycle. Reading and preparing the two copies takes about
13 minutes for each of the cover run and the proof. The cover run had not
reached eight cycles after 21 minutes of solving, and the induction at depth
3 was not decided after 35 minutes of solving. M28 is therefore waived with
this argument as its reason, the only entry of the waiver list, and the
scheduler's rows run in the check. The other scheduler rows of the table
above were run again with ``make mutants ROWS=...``: each is killed by the
test named, and M54 is proved by eqy in 6 minutes.

The rows drawn for the wheel's slot removal (M57, M58), the shadow tables
(M59, M60) and the error table shared by several RAMs (M61, M62) run in the
check with their units. M57 to M61 are killed, and M62 is proved equivalent:
it changes the default of the uncorrectable address, which is read only when
an uncorrectable event is present and is then overwritten by the loop. Its
proof leaves the default unmatched and amends the address select and the
event flag into the partition that reads them.

M51 left the table with its proof, because its line went with the second
protected RAM wrapper when the two were merged. The rows drawn on the merged
wrapper were run with ``make mutants ROWS=...``, together with M50, M61 and
M62 of the same unit, which are killed or proved as before. Their results
are listed below, with the wall-clock time of the killing test.

=====  ===================  ==================================  ===================  ========
Row    File                 Fault                               Killed by            Time
=====  ===================  ==================================  ===================  ========
M63    etm_ecc_ram.v        Write stage built without its       ecc_seed1            1 s
                            option
M64    etm_ecc_ram.v        Stale read flagged for a write of   ecc_race             1 s
                            another address
M65    etm_ecc_ram.v        Uncorrectable words replaced        ecc_seed1            2 s
                            without REPAIR
M66    etm_ecc_ram.v        Repeated correction matched on      ecc_ram_owner        1 s
                            another address
=====  ===================  ==================================  ===================  ========

The rows drawn for the closed-node lists (M72 to M75, killed by cfg_closed),
for admission (M76 and M79) and for the queue table (M77 and M78) are killed.
M76 changes a generate condition that is true at four queues per
subscriber, so only enq_adm_directed_q1 kills it. One more row drawn there left the table because
it does not build: its extra pass of the closed-list loop selects past the
end of the list vectors, which slang rejects.

M96 and M97 were drawn from the lines of the store's refill chain choice
alone, with the line range of the draw script, when the choice moved one
cycle ahead of its read. ``make mutants ROWS='^M9[67]$'`` kills both with
dsc_refill_cases_q4, in 18 s and 46 s.

In sch_drr_mixed, P02 was not reported by the cycle model. It accepted 60,489
spent records through the freedom for queues that hold more than four
descriptors, and only the drain limit failed. sch_drr_skip reports it as a
model mismatch at cycle 667.

Formal proofs. ``make formal`` runs four SymbiYosys runs at small sizes
(``dv/formal/README.rst``). An undecided induction, a time-out or a crash
fails the target as a failed proof does. The free list, per-queue order and
wheel conservation are proved unbounded by k-induction, each with
strengthening invariants that relate the units' state to the checker's
shadow, and the induction proves the invariants too. The wheel's two timing
properties are checked to a bound only. The times below were measured by
``make formal`` on 8 cores with a load average of 35 to 50 from other work,
three runs in parallel: 191 s of wall-clock time and 189 s of CPU time in
all. The wheel conservation induction also passed at 4 nodes in a run
outside the target (smtbmc bitwuzla, 303 s of CPU time, 573 s of wall-clock
time at a load average of about 70), too long for it.

================  =======================  ===============  ===========  =====  ======  ======
Proof             Size                     Engine           Mode         Depth  Wall    CPU
================  =======================  ===============  ===========  =====  ======  ======
dsc_free_list     8 descriptors            smtbmc bitwuzla  k-induction  12     42 s    27 s
qtb_queue_order   2 queues, 4 descriptors  smtbmc bitwuzla  k-induction  2      27 s    16 s
whl_conservation  2 nodes, 4 fine and 4    smtbmc yices     k-induction  2      38 s    24 s
                  coarse slots of 2 and 8
                  cycles
whl_timing        4 nodes, the same slots  abc bmc3         bounded      24     163 s   122 s
================  =======================  ===============  ===========  =====  ======  ======

The queue-order invariants give every queued descriptor a rank, the number
of descriptors of its queue ahead of it, and say where each rank is: the
descriptor fetched and not yet out, then the chain from the effective head
(the successor being fetched, or the head RAM) through the links to the
tail, then the enqueue in stage e and the one in the input FIFO. With them
go the counts of each queue's descriptors and notices by place, the depth
RAM against the chain count, the words read by each stage, the slot phases
of the stages and input FIFOs, the code words of every protected RAM, the
clear after reset, and the free list of the store with the harness's
release line. The free-list invariants are those of the store alone.

The wheel invariants walk every slot list with a valid tail and the drain,
queued and migration chains from head to tail through the next words, with
the epochs, previous words and link slots of their members, and place every
listed entry in exactly one of them. With them go the entry words against
the checker's shadow, every node under evaluation in exactly one queue or
stage as the credits count, the words read by the second stage, and the
table sweep after reset. The proof also asserts that the cursor does not detach the drain chain's
list again while that chain is held, with a lemma that ties the fine slots
kept for the drain and queued chains to the lists the checker follows.
fv_whl_stall_sim holds the wake queue for a fine turn at the full geometry,
requires the cursor to wait at the held chain's slot, and retimes the held
entry (design review DR-53).

The timing properties (no early drain, the cursor never more than 3 slots
past a listed entry) do not hold at every depth at the proof's geometry.
With fine slots of 2 cycles the lane needs at least 12 cycles to detach the
6 slots of an 8-cycle fine turn, so its cursor falls behind time, and after
about 4,000 cycles the slot compares wrap. A run of the fv_whl_sim harness
at that geometry (outside the test list) failed a_never_early near cycle
10,000. A held drain chain is passed by the cursor, so a_not_passed fails
whenever a drain chain waits while the cursor detaches 3 more slots. The
bound of 24 cycles is reset, the 8-cycle sweep and 15 cycles of traffic. It
does not cover the wheel at this size, where every state would take on the
order of 73 cycles (the sweep, the longest life of an entry and a turn of
the cursor), and each cycle of depth costs about twice the one before. Past
the bound the timing properties are checked in simulation only
(fv_whl_sim, 16 nodes, full geometry, 200,000 cycles).

Every property and every invariant is also a concurrent assertion of the
same name with an ``a_`` prefix in its checker, and runs in simulation:
the free-list properties in fv_dsc_sim and fv_dsc_inv_sim, the order
properties in fv_qtb_sim, fv_qtb_sim_wide and fv_qtb_inv_sim, the wheel
properties in fv_whl_sim and fv_whl_inv_sim, the free-list invariants in
fv_dsc_inv_sim, the queue-order invariants in fv_qtb_inv_sim and the wheel
invariants, with the drain chain's premise, in
fv_whl_inv_sim (``dv/formal/tests.list``). The store and queue-order
invariant rows run at the proof sizes, and fv_whl_inv_sim at 4
nodes with the full slot geometry, which is fixed in
the include files. Each can fail: ``python3 dv/formal/plant_faults.py``
plants 39 faults, one per row, on copies of the tree (34 in the RTL, 5 in
the harnesses or the checkers' shadows), and each row's test fails with the
assertions the row names. Every assertion is named by at least one row, and
all 39 rows are caught.

3. Test environments
====================

The test environments are listed below. Their tests are listed in the test
list of each folder.

==============  ==================================  =========================================
Folder          Scope                               Expected values from
==============  ==================================  =========================================
dv/common       RAM, FIFO and synchronizer          Array and queue models in the testbench,
                wrappers, RAM macro mapping,        a textbook Hamming encoder for the
                SECDED codec, protected RAM         SECDED code
                wrapper, scrubber, error counters
dv/enq          Admission alone, queue table with   Admission model, per-queue chain model
                store, the whole enqueue path
dv/deq          Dequeue and port arbiter            Cycle model of staging, budget and pause
dv/cfg          AXI4-Lite, registers, table         Register model, exact reciprocal search
                sequencer, reciprocal               over all 65,536 codes
dv/sts          Statistics                          Counter model per node in the testbench
dv/tok          Token engine                        Bucket model with exact refill arithmetic
dv/whl          Timing wheel                        Entry model: never early, never lost
dv/sch          Scheduler                           Cycle model of every decision slot, with
                                                    stand-ins for every neighbouring unit
dv/sch_smoke    Scheduler main path                 Directed expectations
dv/dsc          Head-length cache with the store's  Per-queue descriptor order: every picked
                refill chains                       length is that of the queue's head
dv/top          Whole block                         C reference model over DPI-C
dv/gate         Synthesized etm_top                 The RTL on the same inputs with the C
                                                    reference model, known-value check of
                                                    the control outputs
==============  ==================================  =========================================

Memory faults are planted by flipping bits of the stored code words in the
RAM models, through hierarchical references from the testbench. The flop
array of ``etm_ram`` is written directly, and the register-file model has a
``flip_bit`` task. Nothing in the product is added for it.

The gate-level tests run the netlist of etm_top that synthesis writes for the
s256_q4_d4k build, with the PDK's RVT cell models at zero delay and the
project's own model of the register-file macro, in four states and with no
random initialization. ``make gate`` synthesizes the netlist again when it is
missing or older than the RTL, the constraints or the synthesis script. It
runs the tests of its list two at a time and fails on any failure, a known one
included.

The top-level testbench reads about ninety internal signals of the RTL (the
decision monitor, the event interfaces of the scheduler and the RAM arrays
that the memory tests write), and synthesis removes the decision monitor
because nothing in the block uses it. The netlist is therefore run beside the
RTL on the same inputs, bound into etm_top, and every output is compared at
each falling clock edge from the first reset on. The valid and ready signals
and the interrupt must be equal and known in every cycle, and each payload
(TDATA, TDEST and TUSER, the free-return handle, BRESP, RDATA and RRESP) while
its valid is high. The testbench, the C reference model and the bound
checkers run unchanged on the RTL, so the model checks port values that the
netlist matches in every cycle, and no checker is left out.

The reset test starts the netlist with every flop and RAM output unknown,
runs the clock for four cycles with rst_n high, asserts it for eight cycles
and releases it. From the falling edge after rst_n falls it checks in every
cycle that the enqueue TREADY, the dequeue TVALID and TDEST, the free-return
TVALID, AWREADY, WREADY, BVALID, BRESP, ARREADY, RVALID, RRESP and the
interrupt are known. A STATUS read is started one cycle after rst_n rises,
STATUS is polled until INIT_DONE, and INT_ENABLE is written and read back
before 256 more cycles. gate_reset_fault runs the same test on a copy of the
netlist in which the flop of the dequeue unit's output valid has no reset and
holds its value, and passes only when the test fails on the dequeue TVALID.

The results of the last ``make gate`` run are listed below. It ran the
netlist of the design before the scheduler's group state moved into RAMs, and
``make gate`` has not been run on the design since. That netlist has
1,443,916 cells, 280,700 of them flops, and 1,624 register-file macros of 64
words, and meets the clock in the synthesis estimate by 19.6 ps.

==================  ==================================================  ============
Test                Result                                              State
==================  ==================================================  ============
gate_top_smoke      TEST PASSED checks=525, one decision and one        Pass
                    release, 9,583 output comparisons, no mismatch
gate_reset_from_x   8,546 cycles checked, every control output known    Pass
                    in every check
gate_reset_fault    The planted fault leaves the dequeue TVALID         Pass
                    unknown in 8,543 checks and is reported
==================  ==================================================  ============

The three tests took 7.1 minutes of wall time and 11.8 minutes of CPU time
in that run of ``make gate``, after the synthesis of the netlist by the same
run, on a machine shared with other jobs. An earlier run of top_admission
against the netlist of the design before the list engine change, with the
model checking 4,100 decisions and 4,096 releases, passed (83,255 checks,
36,792 output comparisons, no mismatch). It took 11 minutes of CPU time, so
it is not in the gate-level list.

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
The pool check behind the queue's static check and  top_adm_pool_normal, top_adm_pool_prio,
ahead of the dynamic and subscriber checks, for     top_adm_no_descriptor (each drop's reason
normal and priority descriptors: POOL for a queue   and queue read from EVENT and checked,
also at its dynamic limit or a subscriber at its    the counts on FIGURE lines)
maximum, priority POOL with FREE 0, QUEUE_DYNAMIC
inside the reserve and below the pool limit,
NO_DESCRIPTOR for both classes with POOL_SIZE
above the store, the store taken again to its last
descriptor after a drain
Free-list exhaustion with priority arrivals under   top_adm_exhaustion_prio
traffic: priority admitted into the reserve while
normal arrivals drop with POOL, the store full and
both classes dropped with POOL, normal arrivals
admitted again as the store drains, the store
taken again to its last descriptor
Enqueue and dequeue of one queue at depths 0, 1,    enq_qd_collide_q4, enq_qd_collide_q1,
2, 4, 5 at every slot offset                        top_dr01_enqueue_pick_race
Free-list exhaustion and refill, chained refill     enq_qd_exhaust_q4, enq_qd_exhaust_q1
reads
Refill chains of eight queues live at once, a       enq_qd_chains_q4, enq_qd_chains_q1
chain read, start or answer in the cycle its
queue links a new tail
Pick-to-pickable latency within the cache depth     top_refill_latency, sch_refill_latency
Fills held by the append scrubber of a class read   top_cache_scrub_hold
in every cycle, beside a queue picked in every
slot whose cache drains to its tail
A notice on a live chain, an answer that ends a     dsc_refill_cases_q4, dsc_refill_cases_q1,
chain beside a pick of its queue, a chain           dsc_refill_cases_q2, dsc_refill_reset_q4
restarted by a pick within three cycles of its
end, reset in mid-traffic
Allocation, fetch and refill on every slot with     enq_qd_linerate_q4, enq_qd_linerate_q1,
no refusal while the bench counts a free            fv_dsc_sim
descriptor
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
Wake-ups due within 3,000 cycles of INIT_DONE at    top_wake_after_init (FIGURE
the default build, one node shaped at each level    wake_after_init_queue, _subscriber and
right after initialization, each 64-byte packet     _group), top_wake_after_init_s2k_q8
released within 40 cycles plus 1/2,048 of its
wait after its peak bucket is back at zero
Two insertions and two drains per slot sustained    whl_sustained_4k, whl_sustained_coarse
A release and a wake-up or evaluation of one node   tok_directed, whl_notice_256,
in the same cycle and one cycle apart, both orders  top_dr09_wheel_parking_load
A release that leaves a bucket at or above zero     whl_cancel_256, tok_random_q4,
cancels a listed entry, one out for evaluation and  top_dr09_wheel_parking_load
a result, and an insertion after the cancel
Rate writes on a parked node: raised and lowered    whl_retime_256, whl_stale_*, tok_directed,
peak and committed rates in the fine and coarse     top_dr17_rate_raise_parked
spans and across them, from and to rate zero, the
head, middle and tail of a list, an entry in
evaluation, in a draining slot and under migration
A rate write and a release of one node 0 to 3       tok_directed, whl_retime_256
cycles apart, both orders
The configuration return of every write at each     tok_directed, tok_random_q4,
level, its notice and the stale marks around it;    sch_cfg_return, sch_cfg_return_q1,
committed subscribers                               sch_random_writes, sch_random_writes_q1
written before traffic, a committed rate raised
from zero, peak rates lowered under traffic,
parked nodes woken beside returns, a subscriber
wake-up on the bus in the slot in which a
subscriber return is taken (at least 20, FIGURE
cfg_return_sub_meet), writes waiting for
activation room (FIGURE config_returns)
Band order, priority propagation, credit class      sch_priority, sch_committed,
                                                    sch_credit_class, top_dr12_prio_latency_port3
DRR with small and large quanta and skips           sch_drr_small, sch_drr_large, sch_drr_mixed,
                                                    sch_discipline, top_fairness,
                                                    top_dr11_small_quantum_fairness
A group picked again one slot after a rotating      top_group_fairness_q1500,
excess pick, a group alone on its port, a           top_group_fairness_q256,
subscriber alone in its excess list and an excess   top_wake_turns_group_rate,
class alone in its subscriber, each woken owing     top_wake_turns_queue_rate,
many quanta, unlinks from the other normal list     top_wake_turns_slot_use,
while commits move subscribers between the lists    top_commit_lists_slot_use (each rule
                                                    counted on a FIGURE turn_rule line and
                                                    checked above zero)
A group or subscriber that parks after every        top_park_group_rate_*,
packet beside a backlogged sibling, all queues      top_park_group_share,
full before the enable: rate of a peak-limited      top_park_group_share_2subs,
group, shares of a group and of a subscriber,       top_park_group_share_3subs,
rate of a peak-limited subscriber whose peak        top_park_sub_share,
burst covers its rate over 40 cycles plus the       top_park_sub_burst_sibling,
time the port takes to send its sibling's           top_park_sub_burst_sibling_512
quantum and largest debit (846 bytes), and of
the same with a 512-byte burst (figure printed
only)
One quantum per turn with repeat group picks,       sch_drr_group_share
four groups of weights 1, 8, 6 and 3 within 2%
A parked node picked within a fixed delay of its    sch_drr_wake_group, sch_drr_wake_queue,
wake-up at its rate, and nodes alone at their       sch_drr_alone
level served without DRR skips
A class turn kept across owed rounds of its group,  sch_drr_skip_turn
two classes within 5% of an even share
A group of 9,216-byte packets that parks after      sch_drr_owed_rate, sch_drr_owed_share
every packet beside a group of 64-byte packets
under a 256-byte quantum unit: its peak rate
within 0.5% below its weight share, its weight
share within 2% above it, debts paid while parked
Both groups of a port owing rounds after every      sch_drr_owed_idle
9,216-byte packet, freed by idle passes, weights
1 and 2 within 2% and no spent decision
Repeat picks that raise the owed count, pick        sch_drr_owed_mixed
passes in the cycle of their group's update, debts
paid while parked, a rotation under another
group's pick and the idle pass held after a pick
(FIGURE path lines)
Zero debits charged as one byte: a group of         sch_drr_zero_debit
zero-debit packets beside an owing group of
1,500-byte packets, which is still served
A node that parks after every packet, of weight 1   sch_drr_park_share_sub,
beside one of weight 8, held to 1/9 of the bytes    sch_drr_park_share_queue,
within 2% at the subscriber and at the queue        sch_drr_queue_weights,
level, two unshaped classes of weights 1 and 8      sch_drr_queue_park_beside
with 9,216-byte packets, and a parking class
beside one of 1,500-byte packets at equal
weights (FIGURE drr_park_share)
Two subscribers in debt in a parked group: equal    sch_drr_debt_group
bytes, at most floor(L / Q) spent decisions a
packet, the group's rate within 0.5% (FIGURE
drr_debt_group)
Many groups at the top level: eight in every block  top_group_blocks,
of 16 on four ports, the ports interleaved over     top_group_ports_interleaved,
the group numbers, 32 groups of one port at full    top_group_fairness_many,
slot rate and at 100 Gb/s, committed and excess     top_group_fairness_many_100g,
groups on every port, parking groups beside         top_group_bands, top_group_park_wake,
backlogged ones, and port fields and weights        top_group_idle_rewrite (FIGURE lines
written on idle groups under traffic                group_*)
An excess class served as the only candidate        sch_drr_queue_remainder
while a class of large weight is parked, its
deficit raised by whole quanta and carried into
its later turns
Zero debits (128-byte packets at an adjustment of   sch_drr_sub_zero_debit
-128) ending the turns of a class and its
subscriber, so that every sibling moves
Round robin and DRR with three siblings per level,  sch_discipline, sch_discipline_ports
appends to non-empty lists, committed rates
switched between none, unlimited and finite
Random weights, priority, committed and excess      sch_mix_q1, sch_mix_q2, sch_mix_q4,
traffic, parking and table writes under traffic     sch_mix_q8, sch_mix_full
on every build point
Every activation queue, the express limits, queue   sch_storm, sch_storm_q8, sch_act_queues,
and subscriber wake-ups in one cycle, release       sch_act_queues_q8
holds, table accesses taking activation slots,
fill activations
Two activations in one slot, of one subscriber,     sch_storm, sch_mix_q4, sch_mix_full,
into one list of one group, and beside a table      sch_random_2, sch_random_q1,
access (counted in the FIGURE lines)                top_discipline (cover two_appends)
Each forwarding path of the list heads and tails:   sch_list_repeat, sch_list_two_groups,
the candidate taken from the held registers of the  sch_list_two_appends, top_discipline and
pick one slot ahead, with the edit laid over them,  top_storm_parked_wake (covers sch_list_*)
appends to the group of a head read in its cycle,
the successor of a one-member list taken from such
an append, two appends to one list of one group,
appends to one kind in two groups, and a head read
from the second bank (FIGURE list_paths, and the
test fails when its own path is not reached)
A removed head unlinked from the other normal       sch_list_unlink, sch_list_unlink_q1,
list as its only member, head, tail or middle       sch_list_unlink_mix,
entry, just appended to that list in its head       sch_list_unlink_mix_q8,
read, or followed there by such an append, and      sch_list_unlink_pair
the same group picked in the next slot, and slot
use and no spent decision at a head without
backlog while committed rates are rewritten under
traffic (FIGURE list_unlink and the unlink paths,
each test failing when its own paths are not
reached)
The list engine alone against a queue model: every  sch_list_bench, sch_list_bench_wide
head read, list choice, membership read, withheld
service and non-empty flag, with random checks,
edits, unlinks and appends, a port write to a
buffered link word (directed) and to a buffered
predecessor word, and a walk of every list at the
end (FIGURE list_bench, failing when a place or
path is not reached)
The wake-up room of the activation queues alone:    sch_act_room
both wake-up queues held around the mark by random
pushes and withheld services, and the room of
every cycle against a count model, with the mark
lowered while a write waits (FIGURE act_room,
failing when a count at, below or above the mark
is not met with a push, a pop and neither)
Three or more activation queues waiting at one      sch_act_queues, sch_act_queues_q8,
service, two link writes of one list kind in one    top_storm_parked_wake,
slot, withheld services, and the wait of every      top_storm_parked_wake_s256_q4
served activation against its bound (FIGURE
list_writes and activation_wait; a wait above its
bound fails the test)
Parked subscribers woken by the wheel during a      top_storm_parked_wake,
storm of enqueues into empty queues, at their       top_storm_parked_wake_s256_q4
shaped rate
Every forwarding path of the group RAMs: a group    sch_discipline, sch_discipline_ports,
picked again before its debit is applied, a         sch_mix_q4, top_discipline_s2k_q8,
release's flight write taken into a late debit, a   top_dr14_committed_rewake (counted on
release and a late debit of one group in one        the FIGURE line group_forwarding of
cycle, and a skip raise lost under a late debit     every scheduler and top-level test)
One group picked in consecutive slots with a        sch_fwd_back_to_back_release,
return applied between the two checks, and with     sch_fwd_repeat_pick,
the margin at the second check within one pick's    top_fwd_back_to_back_release
hold of zero (repeat pick)
A return applied in the cycle after the check that  sch_fwd_release_pick_same_group,
picks its group (release to late) and in the cycle  sch_fwd_release_to_late,
of that pick's debit (late to release, release on   sch_fwd_late_to_release,
late group), one there that takes the margin below  sch_fwd_release_on_late_group,
zero before the next check, returns of one group    top_fwd_release_pick_same_group,
in consecutive slots                                top_fwd_release_on_late_group
A group wake-up taken in the cycle in which a       sch_fwd_wake_release_same_group,
return of the group is applied, peak with nothing   top_fwd_wake_release_same_group
else in flight and committed, and one slot before
and after such a return
A group wake-up followed in the next cycle by the   sch_fwd_wake_then_check
check of its group, picked after a peak wake-up
that leaves it no room and failed as an excess
candidate after a committed one
The alternate taken when the candidate is the       sch_fwd_alternate_after_empty,
group picked one slot ahead and the edit of that    top_fwd_alternate_after_empty
pick has emptied its band
Owed rounds of a group beside a group that joins    sch_fwd_skip_then_pick,
in bursts, and repeat picks of a lone group under   sch_fwd_skip_under_late_debit,
the late debit of its pick                          top_fwd_skip_then_pick,
                                                    top_fwd_skip_under_late_debit
Both activations of a slot appending to one         sch_fwd_two_appends_one_group,
group, into one list kind and into two, into an     top_fwd_two_appends_one_group
empty list, and in the group's head read
A check that picks the group whose list edit is     sch_fwd_repeat_group,
made in the same cycle, with a rotation, a          top_fwd_repeat_group
removal, a removal that empties the list and a
move (repeat group)
Appends in the head read cycle of their group,      sch_fwd_head_read_appends,
into the list read and into another list, and into  sch_fwd_successor_append,
a list read with one member (successor)             top_fwd_head_read_appends
List heads and tails written last by the second     sch_fwd_group_banks
append of a slot, read by a check, a head read and
an append
Exhaustion, parking, wake-up, return                sch_exhaust, sch_park, sch_park_many,
                                                    top_dr03_list_edit_load,
                                                    top_dr09_wheel_parking_load,
                                                    top_dr09_parking_long_window
Jumbo frames at headroom near one frame             sch_jumbo, top_dr05_jumbo_headroom,
                                                    top_jumbo_over_burst
Guarded table writes on busy nodes                  sch_cfg_guard, top_dr08_prio_enable_busy
Counter updates every slot on few and many nodes,   sts_random_few, sts_random_many,
one node on consecutive slots                       sts_random_q1, sts_random_q8, sts_one_node
Read-and-clear at every offset from an update of    sts_clear_offsets
the same node, under traffic
Read-and-clear at every offset from -8 to 24        top_sts_clear_offsets,
cycles between its TBL_CMD handshake and a release  top_sts_clear_offsets_q1
or a drop of the same queue or subscriber, alone
and on a busy node (counted in the log), a clear
issued right after a reset under traffic
Counter carry from bit 31 to 32 and 64-bit wrap     sts_carry
Counters against the ports, every drop reason,      top_statistics
refused counter commands
Every counter of every node touched against the     top_sts_drops, top_sts_drops_s256_q4,
model after drops of every reason, queues at their  top_sts_drops_s256_q2,
static and dynamic maxima, subscribers at their     top_sts_drops_s256_q1,
static maximum, the pool at the priority reserve    top_sts_drops_s2k_q8
and full, no free descriptor under normal and
priority traffic, read-and-clear of the nodes
being updated, on every build point (each reason
counted in the log and checked above zero, reason
1 except on the default build, where every queue
number is valid)
AXI4-Lite timing, every register, every error       cfg_access, cfg_axi_timing, cfg_reset_values,
response, table sequencer, reciprocal codes         cfg_table, cfg_recip_all, top_registers
Port, group and class pointers with three or        top_discipline, top_discipline_s256_q4,
more competitors, DRR skips of groups,              top_discipline_s256_q2,
subscribers and queues, appends and rotations       top_discipline_s256_q1,
behind other list members                           top_discipline_s2k_q8 (counted in the
                                                    log, each count checked above zero),
                                                    top_discipline_dense_full_pool (three
                                                    committed groups of every port filled
                                                    during a pause of all ports)
Reset in mid-traffic, access in the first cycle     enq_path_reset_q4, deq_random_reset_s12,
after reset, random initial state                   cfg_reset, top_reset_mid_traffic,
                                                    top_randinit, sch_random_ram_init,
                                                    top_dr19_reset_refilling_queue,
                                                    sts_init_reset, top_cover_reset_offered,
                                                    top_cover_reset_offered_q1
Queue or subscriber changing on every slot, one     top_slot_drr_2q, top_slot_drr_2q_q2,
queue after its cached lengths are used, notices    top_slot_drr_4q, top_slot_drr_8q,
between refill answers, enqueue into empty queues,  top_slot_16_subs,
no free descriptor at line rate                     top_slot_one_queue_after_burst,
                                                    top_dr20_refill_answers_back_to_back,
                                                    top_dr21_notice_in_pick_cycle,
                                                    top_slot_enqueue_into_empty,
                                                    top_slot_enqueue_into_empty_q2,
                                                    top_slot_pool_exhausted
RAM wrapper on register-file macros: full 64-bit    wrappers_macro, wrappers_macro_bit,
columns, a rest folded 2, 8 and 64 words to a row   wrappers_macro_fold2, wrappers_macro_wide
through the write mask, several tile rows, read
and write of one address in a cycle
Wrapper with its clear sweep and counters: every    ecc_seed1, ecc_wide,
single-bit position corrected and written back,     ecc_macro
double flips detected, scrub pass on an idle RAM,
saturation and capture of the counters, flop and
register-file macro mapping
Wrapper cleared by its owner: forwarding as the     ecc_ram_owner
scheduler RAM, also with the write stage and
single-bit errors, urgent scrubber beside an owner
that reads in every cycle, replacement of an
uncorrectable word, counters of four RAMs with
saturation and capture, a corrected and an
uncorrectable error of two classes in one cycle
Single and double flips in idle words and single    enq_qd_ecc_q4, enq_qd_ecc_q1
flips in traffic in every protected table of the
store and queue table, a data double error
flagged at fetch, a fatal double error in each
pointer table and recovery by reset
Scrub pass of every table but the depth table       enq_qd_scrub_linerate_q4,
within two cycles an entry under a full load of     enq_qd_scrub_linerate_q1
enqueues, decisions and refills
ECC registers, clears and interrupt causes          cfg_ecc
Shadow writes and reads of both copies at every     cfg_shadow, cfg_shadow_s256_q1,
level, commits with their read and write, queue     cfg_commit_wait, cfg_commit_wait_s2k,
full, a repeated node, refused commits, a table     cfg_shadow_ecc
command behind commits, shadow RAM errors, a
commit of an uncorrectable shadow word
Captured address of the shadow RAMs in time         cfg_shadow_capture
order, with the level
Commit written in the first cycle after reset,      cfg_commit_init, cfg_commit_init_s256
shadow RAMs from random contents
Committed subscribers whose tokens the scheduler    top_committed_starve_4subs,
has not seen, four and seven of one group set       top_committed_starve_7subs,
before CTRL.ENABLE, and committed groups            top_committed_starve_groups
backlogged after a committed sibling's releases
have begun, one packet a turn
A committed rate raised from zero while the         top_committed_raise_direct,
committed list of the group is never empty, by a    top_committed_raise_shadow
table write and by a commit
Peak rate and burst of a group, a subscriber and    top_peak_lower_direct,
a queue lowered under traffic from unlimited and    top_peak_lower_shadow
from a larger finite burst, on a busy and on a
drained node, by table writes and by commits
Peak rate and burst lowered many times, each        top_peak_clamp_group_direct,
close to a burst of arrivals, with every pick of    top_peak_clamp_group_shadow,
the written node from the write's cycle K on held   top_peak_clamp_sub_shadow,
to its peak bucket less its debits in flight,       top_peak_clamp_queue_direct,
except the decisions in flight at K: a group, a     top_peak_clamp_burst_lower,
subscriber and a queue from an unlimited rate, and  top_peak_clamp_committed_zero
all three from a larger finite burst, by table
writes and by commits. A committed rate set to
zero the same way, with no committed service at
the node after K
Commits under full traffic, during a pause, of      top_shadow_full_traffic,
weights and of a rate from 10 Mb/s to 1 Gb/s and    top_shadow_full_traffic_committed,
back, with every bucket predicted across them, and  top_shadow_long_pause, top_shadow_weights,
a 1,024-byte burst on an unlimited group            top_shadow_rate_change,
                                                    top_shadow_small_group_burst
Shadow RAM errors read through SHD_ECC_COUNT and    top_shadow_ecc_registers
SHD_ECC_ADDR: single flips at every level counted
once and written back, the first captured with its
level, a clear by any write, a refused write of
SHD_ECC_ADDR, an uncorrectable word counted by
every pass and by a read of its entry and not
replaced by a later corrected one, INT_STATUS
causes, repair by a shadow write and its commit
Commit of an uncorrectable shadow word under        top_shadow_ecc_commit
traffic: active entry kept, rate held at 1 Gb/s
Data double error flagged in TUSER at release,      top_dr07_data_error_flag,
fatal stop on a pointer error, recovery with an     top_ecc_pointer_fatal
access in the first cycle after reset
Dequeue TREADY held per port in long stalls,        top_deq_backpressure_s256_q4,
alternation, random and all ports released          top_deq_backpressure_s2k_q8
together, handshakes at least two cycles apart,
read-and-clear of every counter table at every
offset from -4 to +8 cycles of two close releases
of its node, counters and buckets of every touched
node against the model
A single error found by an owner or scrubber read,  ecc_race, ecc_race_wide, ecc_race_macro,
then an owner write of that word or of another      top_ecc_head_race
word 0 to 4 cycles later, with and without a busy
write port, and an enqueue into an empty queue
around the scrub read of its old head
Single flips in bucket, configuration and append    top_ecc_tok_tables
words of busy nodes corrected under traffic,
double flips in idle bucket and configuration
words replaced and counted once, a closed node
opened again by its table write
Scrub pass of every token and append table within   top_ecc_scrub_pass
its stated time with every subscriber backlogged,
timed from the error event
Double flip in the append word and in its copy,     top_ecc_cache_tail_fatal
fatal stop, no handle released twice, out of
order or skipped before the stop, no refill read
past a queue's tail after the stop, recovery
Double flip in the cache-tail and uncached count    top_ecc_cache_refill
of an append word read by a notice in the
4,096-descriptor build: no refill request, fatal
stop, assertions quiet
Double flip in the bucket word of a subscriber in   top_ecc_tok_debt,
jumbo debt, found by a table read and by the        top_ecc_tok_debt_short
lane's own reads: lowest bucket, peak bound over
every window, next release after the stated
refill
Double flip in the configuration word of an idle    top_ecc_closed_idle
subscriber with a full bucket and descriptors
stored while decisions are stopped, found by the
sweep: picks on the old headroom until the next
release, none after it, restore by a table write
Closed-node lists: closings of every level, a       cfg_closed
repeat, three in one cycle, a full list with LOST
and its clear, opening by a table write, a closing
again, lists at the admission outputs
Two queues closed in one table and a group in       top_ecc_closed_nodes
another, both queues read back, every descriptor
of their queues dropped with reason CLOSED while
decisions are stopped, pool occupancy and drop
counters against the model, a queue opened by its
write
Single flip in the next idle depth word ahead of    top_ecc_depth_full_load
the scrubber while 40-byte descriptors are
enqueued and dequeued in nearly every slot: found
within 65,536 cycles a read and written back
within 65,537 cycles more, with the admitted and
dequeued load checked above 0.95 per slot
==================================================  ==========================================

4.1 Coverage
------------

``make coverage`` (part of ``make check``, after ``make test``) measures two
things. Line and branch coverage of the RTL comes from a subset of tests run
under Verilator 5.052 at the default build. The cover points of section 4
are counted in every top-level test of ``make test`` by the simulator.

For line and branch coverage, ``dv/coverage/run_coverage.py`` builds each
testbench of the subset with line coverage and the checkers bound, runs the
tests, merges their data with ``verilator_coverage`` and counts the lines
and branches of the RTL files (``rtl/*.v``) only, after the exclusions of
``dv/coverage/exclusions.list``. Testbench files carry no coverage counters
(``dv/coverage/coverage.vlt``). The unit benches are compiled at -O0. The
top-level testbench is compiled at -O1, because top_smoke runs about five
times slower at -O0, except the generated file of its initial block (about
630,000 lines, with every test task inlined), which is compiled at -O0. The
compiles share one job server of ``JOBS`` tokens. The run fails when either
figure is below 90%, when a build or a test fails, when a test writes no
coverage data, when a file with procedural code has no coverage point, or
when no figure can be computed.

The subset (``dv/coverage/subset.list``) holds eleven tests on five
testbenches, because a build costs more than the short tests run on it.
top_smoke is the only test of the units that have no unit test at the
default build (admission, descriptor store, queue table, dequeue and token
engine). The others are cfg_table, cfg_events, cfg_ecc, cfg_closed,
cfg_commit_wait and cfg_shadow_ecc; whl_stale_4k and whl_backpressure_4k;
sch_smoke_mixed_full; sts_random_few. Each of them reaches lines or
branches that the others miss.

Exclusions:

=======================  =====  ==============================================
File                     Lines  Reason
=======================  =====  ==============================================
rtl/etm_ram_asap7.v      all    ASAP7 macro mapping of etm_ram, compiled only
                                with ETM_ASAP7_MACROS in the layout build; the
                                default build maps every RAM to flops.
                                ecc_macro and wrappers_macro run it in
                                ``make test``
=======================  =====  ==============================================

Figures printed by ``make coverage JOBS=6`` on commit 78485b4, on the logs
of the ``make test`` run of ``.ci/run`` on commit 6a8553e, whose RTL is the
same: 94.2% of lines and 91.9% of branches of the RTL over the eleven
tests, and 94 of the 100 cover points hit. On a machine shared with other
jobs the step took 811 s of wall time and 1,518 CPU-seconds, builds from
clean included.

The cover points of the table above are cover properties in
``dv/coverage/etm_top_cov.sv``, which the top-level testbench's file list
binds to etm_top. Each property is named with the unit of its row (adm, qd,
deq, sch, tok, whl, sts, cfg, rst, ecc) and the condition, counts its hits,
and prints them at the end of the run on a line ``COVER <name> <hits>``.
``make coverage`` sums these lines over the logs of the top-level tests in
``build/test`` and prints every point with its total and the tests that hit
it (``COVER``), then the points not hit (``COVER-UNHIT``). It fails when the
log of a top-level test is missing or a point's line is missing or cannot be
parsed. A point that is not hit is listed here, not failed. The bound
module added about 1% of CPU time to top_random in the simulator (62.6 s
against 61.9 s, one run each with and without it on a shared machine,
started by hand with the command of ``make test``).

Three properties need a note. Shadow tables never leave the configuration
unit, and cfg_shadow_table therefore counts register table commands on
tables 10 to 12 as they end in its table sequencer. A decision leaves in one
phase of the two-cycle slot, so sch_decision_consecutive counts decisions
two cycles apart, which are decisions of consecutive slots. rst_mid_traffic
counts a core reset that falls while an enqueue or dequeue is offered, with
descriptors stored in the cycle before, because the reset clears the
occupancy asynchronously. The dequeue TVALID is already low at that edge,
and only an enqueue offered across the reset reaches the point.
top_cover_reset_offered and top_cover_reset_offered_q1 assert ``rst_n``
half a cycle after such an edge, three times each with the dequeue stream
stalled, slow and free running. They check every stream idle from the next
edge, read TIME in the first cycle after each reset, and end with random
traffic checked by the model.

In the same check the 96 points were summed by ``make coverage`` over the
logs of the top-level tests of its ``make test``, and 90 were hit. The two
points below cannot be hit. The other four are those of a group wake-up
meeting a return of its group, which the wheel does not bring together
(section 4.2).

=========================  ====================================================
Point                      Reason
=========================  ====================================================
qd_refill_sent_and_answer  The store issues at most one refill read per slot,
                           in a fixed phase. A read's sent notice follows it by
                           one cycle and its answer by two, so a sent notice
                           and an answer are never in one cycle. The store's
                           checker asserts that no read follows another in
                           the next cycle.
qd_refill_back_to_back     Refill answers leave the store two cycles after
                           their reads, which are at least two cycles apart.
                           Back-to-back answers reach the cache pipeline only
                           from the scheduler's answer FIFO, which the point
                           does not sample.
=========================  ====================================================

whl_insert_consecutive, subscriber wheel insertions in consecutive cycles,
was hit once in an earlier run, in top_ecc_tok_tables, and not in the run of
section 5. Releases are at least two cycles apart, so the two requests left
the token engine at different delays after their releases. Which case of
the test did so was not traced.

Each of the 13 points named sch_fwd (section 4.2) is written on the decision
monitor, the headroom returns, the group wake-ups and the list appends, and
takes the group of a return from the tags of the decisions and the group of
an appended subscriber from the table writes. In the top_fwd tests the hits
of sch_fwd_release_pick, sch_fwd_release_outcome, sch_fwd_back_to_back,
sch_fwd_back_to_back_release, sch_fwd_late_to_release,
sch_fwd_release_after_release and the two append points equal the discipline model's counts of the same situations.

4.2 Group state paths
---------------------

The scheduler keeps the wide state of its groups in RAMs read after the group
choice and forwards the short recurrences between their updates (Electra-TM
Architecture, sections 8.5 and 8.10). The sch_fwd and top_fwd tests bring the
updates of one group together at each distance that a forwarding path serves.
Their models count every such situation in the cycle in which they apply the
updates: the cycle model in the scheduler testbench and the discipline model
at the top level. A test prints the count of every path it reaches
(``FIGURE ... path`` in the scheduler testbench, ``FIGURE fwd_path`` at the
top level) and fails when a path it names is reached fewer times than its
minimum. Every such test also checks the exact discipline (every record in
the scheduler testbench, wrong=0 at the top level), and the top-level tests
print the peak bound figure and read back the buckets of the nodes they load.

The paths are counted as follows. A pick is a group check that passes,
whether its decision moves a descriptor or is spent below the group, and its
cycles are those of the Electra-TM Architecture, section 8.9 (check in cycle 1,
head read in cycle 2, list edit in cycle 3, debit in cycle 4). A return is
counted in the cycle in which it is applied (T + 2).

======================  =========================================================
Path                    Situation counted
======================  =========================================================
back_to_back            Picks of one group in consecutive slots
back_to_back_release    The same, with a return of the group applied between the
                        two checks
back_to_back_tight      The same, with the margin at the second check below
                        16,765 bytes
release_pick            A return applied in cycle 2 of a pick of its group
release_pick_tight      The same, leaving the margin below zero by at most
                        16,765 bytes
release_then_check      A return applied in the cycle before a check that picks
                        its group
release_outcome         A return applied in cycle 4 of a pick of its group
release_late_debit      The same, for a pick that moved a descriptor
late_release_drop       The same, where the return takes the margin below zero
alternate_after_drop    The alternate taken in the cycle after a return that
                        took the candidate's margin below zero
release_after_release   Returns of one group in consecutive slots
wake_release_peak       A group peak wake-up taken in the cycle in which a return
                        of the group is applied (idle: nothing else in flight)
wake_release_committed  The same for a committed wake-up
wake_before_release     A group wake-up one slot before a return of the group
wake_after_release      A group wake-up one slot after a return of the group
wake_near_release       A group wake-up within eight cycles of a return of the
                        group
alternate_emptied       The alternate taken when the candidate is the group
                        picked one slot ahead and its margin is at or above zero
skip_then_pick          A DRR skip of a group and its pick in the next slot (not
                        reached, because no group is skipped)
skip_under_late_debit   A skip in the cycle after the check of an excess pick of
                        the same group that moved a descriptor (not reached)
repeat_rotate           A pick whose check meets the list edit of the same group
                        made in that cycle, a rotation (repeat_remove,
                        repeat_emptied and repeat_move: a removal, a removal of
                        the only member, a move to the other normal list)
appends_same_list       Both activations of a slot appending to one list of one
                        group (appends_other_list: to two lists of one group,
                        appends_head_read: in the group's head read)
head_read_same_list     An append in the head read cycle of its group to the
                        list read (head_read_other_list: to another list)
successor_append        The same, to a list read with one member
tail_from_second_bank   An append to a list whose tail was last written by the
                        second append of a slot (head_from_second_bank: a head
                        read of such a head, check_second_bank: a pick of a
                        group with such a list)
======================  =========================================================

The tests and their minimums are listed below with the counts reached in the
last run of each (``make test ONLY='^(sch|top)_fwd_' JOBS=2``).

===============================  ======================  =======  =======
Test                             Path                    Minimum  Reached
===============================  ======================  =======  =======
sch_fwd_alternate_after_empty    alternate_emptied         1,000    7,508
sch_fwd_back_to_back_release     back_to_back              4,000    6,827
sch_fwd_back_to_back_release     back_to_back_release      1,000    4,519
sch_fwd_back_to_back_release     back_to_back_tight           50      116
sch_fwd_group_banks              tail_from_second_bank        50    1,680
sch_fwd_group_banks              head_from_second_bank        25    3,423
sch_fwd_group_banks              check_second_bank           200    8,895
sch_fwd_head_read_appends        head_read_same_list         150    6,737
sch_fwd_head_read_appends        head_read_other_list        200    8,241
sch_fwd_late_to_release          release_outcome           1,000    5,002
sch_fwd_late_to_release          release_late_debit        1,000    4,676
sch_fwd_late_to_release          release_after_release       500    3,235
sch_fwd_release_on_late_group    release_late_debit        1,000   10,194
sch_fwd_release_on_late_group    late_release_drop             5       23
sch_fwd_release_on_late_group    alternate_after_drop          5       26
sch_fwd_release_pick_same_group  release_pick              1,000    5,578
sch_fwd_release_pick_same_group  release_outcome           1,000    4,816
sch_fwd_release_pick_same_group  release_then_check        1,000    5,047
sch_fwd_release_pick_same_group  release_pick_tight          100      300
sch_fwd_release_to_late          release_pick              1,000    5,459
sch_fwd_release_to_late          release_pick_tight          100      305
sch_fwd_repeat_group             back_to_back              3,000   12,264
sch_fwd_repeat_group             repeat_rotate             1,000    4,689
sch_fwd_repeat_group             repeat_remove               500    2,663
sch_fwd_repeat_group             repeat_emptied               50    1,117
sch_fwd_repeat_group             repeat_move                  12       14
sch_fwd_repeat_pick              back_to_back              4,000    6,880
sch_fwd_repeat_pick              back_to_back_tight           50      106
sch_fwd_successor_append         successor_append            200      273
sch_fwd_two_appends_one_group    appends_same_list            50       95
sch_fwd_two_appends_one_group    appends_other_list          120      251
sch_fwd_two_appends_one_group    appends_head_read           100      210
sch_fwd_wake_release_same_group  wake_release_peak            50      442
sch_fwd_wake_release_same_group  wake_release_idle            50      395
sch_fwd_wake_release_same_group  wake_release_committed      300    1,095
sch_fwd_wake_release_same_group  wake_after_release          150      492
sch_fwd_wake_then_check          wake_then_pick            1,000    1,585
sch_fwd_wake_then_check          wake_then_fail            1,000    1,770
top_fwd_alternate_after_empty    alternate_emptied           300      881
top_fwd_back_to_back_release     back_to_back              1,000    4,547
top_fwd_back_to_back_release     back_to_back_release        300    3,238
top_fwd_back_to_back_release     back_to_back_tight           20       87
top_fwd_head_read_appends        head_read_same_list       2,000    6,192
top_fwd_head_read_appends        head_read_other_list      1,000    3,573
top_fwd_release_on_late_group    release_late_debit        1,000   24,381
top_fwd_release_on_late_group    late_release_drop             4        8
top_fwd_release_on_late_group    alternate_after_drop          4       30
top_fwd_release_pick_same_group  release_pick                800    5,201
top_fwd_release_pick_same_group  release_outcome             800    2,816
top_fwd_release_pick_same_group  release_then_check          800    3,028
top_fwd_release_pick_same_group  release_pick_tight           20      156
top_fwd_release_pick_same_group  release_late_debit          800    2,638
top_fwd_release_pick_same_group  release_after_release       300    2,378
top_fwd_repeat_group             repeat_rotate               300    4,036
top_fwd_repeat_group             repeat_remove               200    4,651
top_fwd_repeat_group             repeat_move                  20       48
top_fwd_successor_append         successor_append            100    3,741
top_fwd_two_appends_one_group    appends_same_list            30      129
top_fwd_two_appends_one_group    appends_other_list           30      427
top_fwd_wake_release_same_group  wake_near_release           120      254
===============================  ======================  =======  =======

No group is skipped (Electra-TM Interface Specification, section 5.4.3), so
skip_then_pick, pick_then_skip and skip_under_late_debit are not reached.
sch_fwd_skip_then_pick, sch_fwd_skip_under_late_debit, top_fwd_skip_then_pick
and top_fwd_skip_under_late_debit require none of them and keep their
traffic under the cycle model. The sch counts above are from ``make test
ONLY='^sch' JOBS=2``.

No group wake-up met a return of its group at the top level.
top_fwd_wake_release_same_group took 1,649 group wake-ups, 32 of them
committed, 254 within eight cycles of a return of the group and none within
two. The wheel drops a wake-up computed before a release from the cycle in
which that release reaches the token engine, nine cycles or more before its
return is applied (Electra-TM Architecture, section 7.1), so the meeting is
not expected from the wheel, and the four cover points of the meeting
(sch_fwd_wake_release_peak, sch_fwd_wake_release_committed,
sch_fwd_wake_before_release and sch_fwd_wake_after_release) are not hit by
the top-level tests. sch_fwd_wake_release_same_group offers group
wake-ups in the cycle of a return of the group and one slot after it, and
each is checked against the drop rule of the Electra-TM Interface
Specification, section 5.4.8. Appends of two activations into one list of an
empty group's list (appends_same_empty) were reached 25 times at the top
level and 4 times in the scheduler testbench, with no minimum set.

5. Targets
==========

The targets of the requirements are measured at the top level by the tests
named below, which print each figure on a ``FIGURE`` line. The figures are
those that the tests printed in the run of ``make test`` within
``.ci/run`` on commit 6a8553e, whose RTL, testbenches and reference model
are those of this release but for the format of one line that the
windowed group DRR tests print.
``python3 dv/figures.py`` lists the figures from the logs of a run, and
fails when a figure is missing or cannot be parsed. A missed target is
listed again in section 6.

=====================================  =====================================  ================  ============  ======
Target                                 Test (``make test``)                   Figure            Requirement   State
=====================================  =====================================  ================  ============  ======
Throughput, 16,384 backlogged          top_throughput (default build)         1.0000            0.999 of      Met
subscribers, 64-byte packets                                                                    slots
One deep queue on every slot           top_dr02_head_cache_refill             1.0000            0.999         Met
Shaped subscriber beside an unshaped   top_dr04_shaped_alone_in_group         1.0000            0.999         Met
group, slot use
Arrivals at one per slot on 64         top_dr18_class1_bank_budget            1.0000            0.999         Met
class-1 queues, slot use
DRR among 2, 4 and 8 deep queues of    top_slot_drr_2q, top_slot_drr_4q,      1.0000, 1.0000,   0.999         Met
one subscriber, one packet per turn    top_slot_drr_8q, top_slot_drr_2q_q2    1.0000, 1.0000
DRR among 16 deep subscribers of one   top_slot_16_subs                       1.0000            0.999         Met
group, one packet per turn
One deep queue on every slot after     top_slot_one_queue_after_burst         1.0000            0.999         Met
its cached lengths are used up
Enqueues at one per slot into empty    top_slot_enqueue_into_empty,           1.0000, 1.0000    0.999         Met
queues while one subscriber in 32 (64  top_slot_enqueue_into_empty_q2
at most) drains a deep queue
Line rate with no free descriptor in   top_slot_pool_exhausted                0.9997            0.999         Met
the store
Slot use beside a subscriber of        top_wake_turns_slot_use                1.0000            0.999         Met
1,500-byte packets alone in its
group, shaped to 5 Gb/s
The same, unshaped                     top_wake_turns_slot_use_unshaped       1.0000            0.999         Met
Priority latency, idle port            top_prio_latency_idle                  22 cycles         32 cycles     Met
Priority latency, loaded port, 4x25G   top_prio_latency_loaded                1,176 cycles      1,215 cycles  Met
Priority latency, loaded port, 1x100G  top_prio_latency_100g                  317 cycles        328 cycles    Met
Priority latency after a pause with    top_dr16_prio_behind_jumbos            72 cycles         328 cycles    Met
seven jumbo frames queued
Priority latency, port 3 with ports 0  top_dr12_prio_latency_port3            23 cycles         32 cycles     Met
to 2 saturated
Priority latency, idle port while      top_prio_latency_notice_storm          22 cycles         32 cycles     Met
another port takes enqueues into
empty queues
Rate accuracy at 10 Mb/s               top_rate_accuracy                      0.010%            0.5%          Met
Rate accuracy at 1 Gb/s                top_rate_accuracy                      0.000%            0.5%          Met
Rate accuracy at 25 Gb/s               top_rate_accuracy                      0.036%            0.5%          Met
Rate of a group at 25 Gb/s with a      top_wake_turns_group_rate              0.001%            0.5%          Met
512-byte burst, 9,216-byte packets
The same with the queue shaped         top_wake_turns_queue_rate              0.001%            0.5%          Met
Committed share, committed 5 of 10     top_dr10_committed_split               0.000%            2%            Met
Gb/s
Peak bound excess over rate x T +      top_peak_bound                         8,938 bytes       9,216 bytes   Met
burst
Fairness, 64-byte packets, 10,000      top_fairness                           0.033%            2%            Met
packets
Fairness, mixed sizes, small quanta    top_dr11_small_quantum_fairness        0.061%            2%            Met
Fairness among five groups (weights    top_group_fairness_q1500               0.708%            2%            Met
1, 8, 6, 3, 1), one packet in ten of
9,216 bytes, PORT_QUANTUM 1,500
The same with PORT_QUANTUM 256         top_group_fairness_q256                0.663%            2%            Met
The same with PORT_QUANTUM 256 on a    top_group_fairness_windows_q256        0.961%            2%            Met
port of 245.5 bytes a cycle, every
window of 10,000 releases from the
500th to the 20,500th in steps of 500
The same with PORT_QUANTUM 1,500       top_group_fairness_windows_q1500       1.003%            2%            Met
The same at PORT_QUANTUM 256 with      top_group_fairness_windows_jumbo_q256  1.652%            2%            Met
9,216-byte packets alone in group 0
and one in twenty in the others
Share of a parking weight-1 group of   top_group_fairness_parking             0.068%            2%            Met
9,216-byte packets beside a weight-8
group of 64-byte packets
Rate of a parking group at 25 Gb/s     top_park_group_rate_w1_w2              0.002%            0.5%          Met
with a 640-byte peak burst, weight 1
beside a weight-2 group on a 100 Gb/s
port, PORT_QUANTUM 256
The same, weights 2 and 3              top_park_group_rate_w2_w3              0.002%            0.5%          Met
The same, weights 1 and 1              top_park_group_rate_w1_w1              0.016%            0.5%          Met
The same, weights 2 and 2              top_park_group_rate_w2_w2              0.002%            0.5%          Met
Share of a parking weight-1 group at   top_park_group_share                   0.081%            2%            Met
18.75 bytes a cycle beside a weight-8
group of one subscriber
The same, two subscribers              top_park_group_share_2subs             0.081%            2%            Met
The same, three subscribers            top_park_group_share_3subs             0.081%            2%            Met
Share of a parking weight-1            top_park_sub_share                     0.081%            2%            Met
subscriber beside a weight-8
subscriber of its group
Rate of a parking weight-4             top_park_sub_burst_sibling             0.049%            0.5%          Met
subscriber at 25 Gb/s with an
846-byte peak burst beside a
weight-8 subscriber of its group
Parking at every packet, rate error    top_dr03_list_edit_load                0.014%            0.5%          Met
Parking at every packet with           top_dr09_wheel_parking_load            3.434%            0.5%          Missed
committed rates, rate error
The same over 200,000 cycles           top_dr09_parking_long_window           0.339%            0.5%          Met
Rate of parked subscribers during a    top_storm_parked_wake,                 0.012%, 0.010%    0.5%          Met
storm of enqueues into empty queues    top_storm_parked_wake_s256_q4
Rate of a group limited to 60 Gb/s     top_small_burst_limited_group          0.038%            0.5%          Met
with a 16,384-byte peak burst and
64-byte packets
The same at 80 Gb/s                    top_small_burst_limited_group          16.0%             0.5%          Missed
Slot use with commits of peak rates,   top_shadow_full_traffic                1.0012            0.999         Met
bursts and weights, 256 subscribers
Slot use with commits that also        top_shadow_full_traffic_committed      1.0006            0.999         Met
change committed rates
Slot use with commits of committed     top_commit_lists_slot_use              1.0000            0.999         Met
rates every 50 cycles under one
enqueue per slot, s256_q1_d4k
Slot use with commits of the group as  top_shadow_full_traffic_group,         1.0003, 1.0014    0.999         Met
well                                   top_shadow_group_slot_loss (seed 70)
Slot use with a 1,024-byte burst on    top_shadow_small_group_burst           1.0000            0.999         Met
the unlimited group
Fairness after weights are committed   top_shadow_weights                     0.050%            2%            Met
Commit time under full traffic, mean   top_shadow_full_traffic                40.6, 41 cycles   400 cycles    Met
and longest
Rate after a commit, 10 Mb/s to 1      top_shadow_rate_change                 0.006%            0.5%          Met
Gb/s
Rate after a commit, 1 Gb/s to 10      top_shadow_rate_change                 0.000%            0.5%          Met
Mb/s
Committed turns of 4 and 7             top_committed_starve_4subs,            0.000%, 0.600%    10% of        Met
subscribers of one group, deviation    top_committed_starve_7subs                               1,000/n
from 1,000/n over 1,000 releases
Committed turns of 5 groups on one     top_committed_starve_groups            0.000%            10% of        Met
port                                                                                            1,000/n
Committed rate raised from zero under  top_committed_raise_direct             0.077%            2%            Met
load, 2.5 Gb/s by a table write
The same, 5 Gb/s by a commit           top_committed_raise_shadow             0.017%            2%            Met
Lowest peak bucket less the debits in  top_peak_lower_direct                  79 bytes          0 bytes or    Met
flight at a pick after a lowered peak                                                           more
rate or burst, table writes
The same, commits                      top_peak_lower_shadow                  22 bytes          0 bytes or    Met
                                                                                                more
Lowest peak bucket less the debits in  top_peak_clamp_group_direct            37 bytes          0 bytes or    Met
flight at every pick after a rate                                                               more
write, group from unlimited, table
writes
The same, group, commits               top_peak_clamp_group_shadow            46 bytes          0 bytes or    Met
                                                                                                more
The same, subscriber, commits          top_peak_clamp_sub_shadow              5 bytes           0 bytes or    Met
                                                                                                more
The same, queue, table writes          top_peak_clamp_queue_direct            52 bytes          0 bytes or    Met
                                                                                                more
The same, a finite burst lowered at    top_peak_clamp_burst_lower             89 bytes          0 bytes or    Met
every level                                                                                     more
=====================================  =====================================  ================  ============  ======

The loaded-port latency targets are one 9,216-byte packet time at the port
rate (including the 20-byte wire overhead) plus 32 cycles. The peak bound is
counted in packet length bytes, as section 5.3 of the Electra-TM Interface
Specification states. The fairness error is the difference between a
sibling's share of the excess bytes and its weight share, relative to the
weight share, and the figure is the largest over the siblings. A
committed-turn figure is the largest deviation of a node's releases from
1,000/n over the last 1,000 releases. Every queue holds
one packet length, so one packet a turn gives each node 1,000/n within one
release, and the 10% leaves room for a turn lost where a node joins its list
again. The raised committed rate is measured from the node's eighth release
after the write, past its 4,096-byte burst, over 400,000 cycles.

Synthesis at the slow corner gives the worst paths below against the 2.5 ns
clock and the 100 ps setup uncertainty of the constraints. The estimate is
the synthesis figure with its layout estimate, on which timing is judged.
The ideal figure is static timing with ideal clocks and wire loads by
fan-out, before any repair, and is given for comparison only. Slacks are in
ps. Every row is at the default build, with the RAMs folded onto 64-word
register files (section 5.1) and 500 ps port delays at every unit port. The
slacks under the unit port budgets are given in section 6 (Assembled block
timing). The eight other units were synthesized one after another by ``make
synth SYNTH_TOPS='etm_adm etm_dsc etm_qtb etm_deq etm_tok etm_whl etm_cfg
etm_sts' SYNTH_BUILDS=default`` (``make synth`` in the table), etm_whl again
after the cursor's stop at a held drain chain, and etm_dsc again by ``make
synth SYNTH_TOPS=etm_dsc SYNTH_BUILDS=default`` after its refill chain
choice moved one cycle ahead of the read. etm_top was synthesized before
that change. etm_sch and etm_top were each synthesized alone by ``make
synth-one SYNTH_ONE_TOP=<unit> SYNTH_ONE_BUILD=default`` (``make
synth-one``), because they need the most memory (6.6 GB and 15.6 GB at their
peak). The etm_sch and etm_top rows are the design before the scheduler's
group state moved into RAMs, when every unit and etm_top met the clock,
etm_sch by 18.0 ps and etm_top by 16.1 ps. After it, the flat runs of
etm_sch and etm_top meet the clock by 18.6 ps (6.9 ps under the unit port
budgets) and 32.1 ps (section 6, Scheduler timing).

==========  ============================================  ========  ========  =========  =========  =====================
Unit        Worst estimated path                          Estimate  Ideal     Cells      Registers  Measured by
==========  ============================================  ========  ========  =========  =========  =====================
etm_adm     Queue occupancy RAM read row, through the     17.4      46.1      30,824     704        ``make synth``
            tile multiplexer, to the write data of a
            tile
etm_dsc     Refill link RAM read to the fatal output      36.8      209.3     84,820     1,217      ``make synth``
etm_qtb     Depth RAM read to the fetch link valid        24.1      -270.0    43,792     1,177      ``make synth``
            output
etm_deq     Port rate input to the port budget            10.6      -332.5    43,077     11,684     ``make synth``
etm_tok     Peak multiplier operand to its product in     88.7      -863.0    188,162    10,245     ``make synth``
            the group lane's wait
etm_whl     Lane's initialization flag to the tail RAM    31.7      -1,441.3  35,281     7,257      ``make synth-one``
            read enable
etm_cfg     Queue shadow RAM read to the table read       11.6      -977.6    66,247     3,072      ``make synth``
            data
etm_sts     Queue drop counter RAM read row, through      5.8       78.0      235,452    2,914      ``make synth``
            the tile multiplexer, to the byte sum of a
            bank
etm_sch     Read address of the pick's copy of the        18.0      -1,643.6  1,129,046  119,562    ``make synth-one``
            append word, through the pick, to the write
            data of the notice filter's removal toggles
etm_top     Candidate group of the port select to the     16.1      -1,646.0  2,005,644  158,898    ``make synth-one``
            deficit of the skipped queue candidate in
            the port level
==========  ============================================  ========  ========  =========  =========  =====================

The five largest register groups of etm_sch are listed below, counted by
signal family in the netlist of the same ``make synth-one`` run. Together
they hold 83,968 of its 119,562 registers.

=====================  =========  =============================================
Group                  Registers  Contents
=====================  =========  =============================================
u_list.head_q          21,504     Head subscriber of each list of each group
                                  (3 x 512 x 14 bits)
u_list.tail_q          21,504     Tail subscriber of each list of each group
                                  (3 x 512 x 14 bits)
u_port.group_margin    14,336     Margin of each group (512 x 28 bits)
u_port.group_deficit   13,312     DRR deficit of each group (512 x 26 bits)
u_port.group_peak      13,312     Peak headroom of each group (512 x 26 bits)
=====================  =========  =============================================

After the rework none of these five groups is left in the netlist. The
largest register groups are then u_port.group_weight and u_port.group_count
(4,096 each, 512 x 8 bits), counted in the netlist of the run after the
rework in the next table.

The cells, registers and macros of each submodule of etm_sch are listed
below, before and after the list heads and tails and the port level's group
state moved into scheduler RAMs. Each column pair is from one run of ``make
synth-one SYNTH_ONE_TOP=etm_sch SYNTH_ONE_BUILD=default
SYNTH_REPORT_DEPTH=2``. That run keeps every module, optimized across its
borders, and counts the cells under each instance. Synthesis built the
repeated modules of that run once for all their places, so its netlist is
not the flat one. Its total differs from a flat run, and its slack by the
estimate (-133.6 ps before, -139.1 ps after) is not used as the unit's. The
pick holds no register and was merged into the subscriber and queue level,
and the rest is the logic that was grouped under etm_sch itself. The port
level's own logic is u_port without the port select and the port pointers,
which have rows of their own. The pick
alone as top is 15,023 cells and no register (``make synth-one
SYNTH_ONE_TOP=etm_sch_pick SYNTH_ONE_BUILD=default``). After the rework the
port level includes its group RAMs (u_port.u_ram, 4,703 cells, 347
registers and 16 macros).

==============================  =================  =========  =========  ======  =========  =========  ======
Submodule                       Instance           Cells,     Registers  Macros  Cells,     Registers  Macros
                                                   before     before     before  after      after      after
==============================  =================  =========  =========  ======  =========  =========  ======
Port level, own logic           u_port             294,958    55,114     0       101,224    15,910     16
Port select                     u_port.u_select    147,742    2,070      0       151,086    2,070      0
Port pointers                   u_port.u_pointer   15,729     6,293      0       15,575     6,293      0
List engine                     u_list             286,532    45,189     224     35,595     5,363      260
Activation queues and filters   u_act, u_act_copy  31,836     4,711      680     30,784     4,711      680
Subscriber and queue level      u_sub              87,541     1,919      4,264   86,668     1,882      4,264
Head-length cache               u_cache            62,960     2,855      5,184   61,221     2,865      5,184
In-flight table                 u_flight           4,893      1,433      2       5,029      1,433      2
Slot                            u_slot             412        228        0       396        228        0
Rest                            etm_sch            175,607    0          0       164,991    0          0
Total                                              1,108,210  119,812    10,354  652,569    40,755     10,406
==============================  =================  =========  =========  ======  =========  =========  ======

The pick-to-pickable latency of the head-length cache is printed by
top_refill_latency (8 cycles for one deep queue picked on every slot, with
the store) and sch_refill_latency (8 to 10 cycles with queues switching on
every slot, with the store stand-in of the scheduler testbench). Both checks
fail above 14 cycles, the time that eight cached lengths cover, and the budget
in the Electra-TM Architecture, section 12, is 10 cycles.

The smallest gap between two dequeue handshakes is printed by
top_deq_backpressure_s256_q4 and top_deq_backpressure_s2k_q8 (``FIGURE
deq_handshake_gap_min``). With TREADY held low per port and then raised, in
about 5,400 handshakes of each test, it was 2 cycles for one port and for
any two ports, and a pair of releases of one node released together from
staging was 2 cycles apart. Both tests fail on a gap of one cycle, because
the token engine and the statistics unit take at most one release per slot
(Electra-TM Architecture, sections 6 and 11).

5.1 RAM macros
--------------

In a layout build every RAM over 4,096 bits is built from ASAP7's 64-word by
64-bit register file, which has one read port, one write port and a write
mask of one bit per data bit. The 128-word register file is not used,
because its signal pins lie 24 nm from the 96 nm wide M4 power rails of its
abstract, so that every wire that reaches one of them breaks the 72 nm
wide-metal spacing. With it the router still left over 3,000 such
violations at the pins of etm_tok when it was stopped. Each full
64-bit slice of a word takes one column of tiles. A rest narrower than 64
bits is folded, 2 to 64 words to a tile row by powers of two, and written
through the write mask with the data copied into every lane, so no read is
added to a write. A 10-bit RAM of 8,192 words thus takes 32 tiles instead
of 128. The wrapper benches wrappers_macro, wrappers_macro_bit (16,384 x 1),
wrappers_macro_fold2 (2,048 x 20) and wrappers_macro_wide (1,024 x 96), and
the protected RAM benches ecc_macro and ecc_race_macro, run the wrapper on
the register-file model.

The macro count and area of each unit at the default build are listed below,
from ``make synth`` with every RAM folded. The area is that of the abstract
(8.36 um by 28.0 um a tile). The count before folding is counted from the
RAM shapes for the unfolded 128-word tiles of the wrapper before, for
comparison. That count was not made for the scheduler and etm_top, whose
list engine changed after the wrapper did.

==========  ======  ===============  =====================
Unit        Macros  Macro area, mm2  Before folding (128w)
==========  ======  ===============  =====================
etm_adm     1,280   0.300            1,280
etm_dsc     3,072   0.719            2,048
etm_qtb     1,536   0.360            1,536
etm_deq     0       0                0
etm_tok     4,508   1.055            2,576
etm_whl     332     0.078            264
etm_cfg     1,449   0.339            1,288
etm_sts     5,120   1.198            2,560
etm_sch     10,354  2.424            not counted
etm_top     33,363  7.810            not counted
==========  ======  ===============  =====================

5.2 Layout
----------

``make pnr`` lays out every unit alone at the s256_q4_d4k build, and the
scheduler at s256_q4_d4k_rf, because the units at the default build are past
40,000 cells. It runs one unit at a
time on three cores: synthesis, then the stock OpenROAD flow with the layout
settings and constraints of syn/, then the equivalence of the routed
netlist to the RTL. The equivalence is proved in two steps. The RTL is
proved equal to the synthesized netlist. The synthesized netlist is then
proved equal to the routed one instance by instance, two levels of
instances deep, with the registers paired one to one by name and every
register or macro outside the instance taken as a free input. The unit's own
registers and its output ports are checked as two more parts. A register or
macro that is missing from either netlist, or a part that is not proved, is
a failure. A unit passes when every signal net has wire, the router
leaves no DRC violation, the setup and hold slack is not negative at the
slow (WC) and fast (BC) corner at 2.5 ns, with minimum and maximum delays on
every port but the clock, and the routed netlist is proved equal. A unit
that does not finish or misses any of these is reported as failed, and the
target fails. ``make pnr-one PNR_TOP=<unit>`` lays out one unit. The register
files get a 6 um halo left and right, because their pins can only be
reached along M4 from their edge, and a 2 um halo left too little room
between facing pin edges.

The last step of ``make pnr`` is ``make pnr-top``. It synthesizes the top's
own logic with every unit a black box, links it with the routed netlist of
every unit layout, reads each unit's extracted parasitics under its
instance, and times the assembled etm_top under the chip's constraints with
the clock propagated through every unit's tree. The allowances for the top
level, which is not laid out, are those of the Electra-TM Architecture,
section 15.1. It passes when every instance has a layout of its module at
the expected build point with the ports and parameters of the instance,
and the setup and hold slack is not negative at WC and at BC. Anything
else, including a layout that is missing, fails it. For the queue-level and
group-level wheels ``make pnr`` also lays out etm_whl at 1,024 and 512
nodes (``make pnr-one PNR_TOP=etm_whl PNR_PARAMETERS=NUM_NODES=1024``).

The results of ``make pnr`` at s256_q4_d4k under the unit port budgets are
listed below, each unit laid out by ``make pnr-one PNR_TOP=<unit>``. The
flow bounds the clock tree's skew to 50 ps, repairs timing again on the
extracted routed layout, and buffers the input ports only. Cells are the
standard cells of the final layout with tap cells and without fillers.
Slacks are in ps. Every layout was made with the RTL and the layout
settings of this release: etm_sch on the RTL of commit e8e95bc, etm_deq on
that of commit c7a286e with the settings of commit 08d381f, and the other
units on commit c7a286e, whose RTL of those units and whose settings for
them are unchanged since.

==========  =======  ======  ===  ===========  ===========  ==========  ==========  ===========
Unit        Cells    Macros  DRC  Setup, WC    Setup, BC    Hold, WC    Hold, BC    Equivalence
==========  =======  ======  ===  ===========  ===========  ==========  ==========  ===========
etm_adm     12,077   20      0    133.1        142.6        12.6        5.9         Equal
etm_dsc     78,267   192     0    32.3         271.7        54.7        14.3        Equal
etm_qtb     14,185   24      0    81.8         119.8        37.1        6.4         Equal
etm_deq     59,044   0       0    3.5          204.9        48.2        12.0        Equal
etm_cfg     33,531   32      0    119.3        162.2        38.9        9.5         Equal
etm_sts     37,823   80      0    169.5        371.9        40.0        7.4         Equal
etm_tok     92,261   98      0    6.2          136.9        32.7        6.5         Equal
etm_whl     152,922  332     0    28.1         273.3        49.5        13.5        Equal
etm_sch     445,530  215     0    1.9          274.3        53.6        13.3        Equal
==========  =======  ======  ===  ===========  ===========  ==========  ==========  ===========

The wheel laid out at 512 and 1,024 nodes meets setup at WC by 2.7 ps and
5.2 ps (``make pnr-one PNR_TOP=etm_whl PNR_PARAMETERS=NUM_NODES=512``, and
1,024), with 140,090 and 152,206 cells, and both are proved equal. Every
signal net of each unit has wire. The worst setup path of etm_dsc at WC
runs from the link request inputs to the link RAM write pins, and every
input of the store carries 370 to 440 ps of hold buffers, because inputs
may change 50 ps after the ideal edge while the registers are clocked about
400 ps later.

The scheduler's synthesis for its layout gives 313,046 cells, 41,927
registers and 215 macros, and meets the clock by 80.9 ps by the estimate
(ideal -1,541.6 ps). Its flow steps took 19 minutes on five cores beside
other jobs, with 6.3 GB at the peak of detailed routing. The worst setup
path at WC runs from the port quantum inputs into the subscriber level's unit multiples, through 25
hold buffers for the length of the clock tree, which reaches the registers
410 to 500 ps after the clock pin. A registered output has 600 ps for that,
the register and its wire to the pin. Before the tree is built the clock is
ideal, so global placement of the scheduler sees every maximum output
delay raised by 450 ps (syn/place_outputs.tcl, sourced before global
placement), and every later step loads the constraints of the floorplan.
Laid out without that raise on the same RTL, 41 registered outputs (the
table read data, the decision record, the refill request, the wake-up room
and the error status) missed setup at WC by up to 67.4 ps, with their
registers up to 164 um inside the die, and a setup margin of 40 ps in the
repairs of the clock tree and global routing brought that to -22.6 ps. The
equivalence of the routed netlist is proved in two steps: the RTL against
the synthesized netlist in 14 minutes on eight threads beside the check,
and the 49 parts of the synthesized against the routed netlist. The first
step had ended undecided at its 1,800 s budget on five threads while two
other layouts and the check ran, so a loaded machine can fail it.

At s256_q4_d4k the scheduler's subscriber RAMs of 256 words hold fewer
than the 4,096 bits that the RAM wrapper maps to macros, so they are built
from flops. On an earlier RTL it synthesized there to 1,263,028 cells,
239,722 of them registers (``make synth-one SYNTH_ONE_TOP=etm_sch
SYNTH_ONE_BUILD=s256_q4_d4k``), and a layout of that netlist was stopped in
global placement at 9.5 GB.

The scheduler is therefore laid out at s256_q4_d4k_rf. That point is
s256_q4_d4k with the RAM wrapper's macro bound lowered from 4,096 to 255 bits
by the define ETM_RAM_MACRO_BITS of its file list. Every scheduler RAM of
subscriber depth is then a macro, as at the default build, down to the
256-word by 1-bit RAMs. The define acts only where RAMs are mapped to
macros, that is in synthesis and in testbenches that read in the
register-file model. A point with more subscribers would keep the layout
larger. The 1-bit subscriber RAMs stay at or under 4,096 bits up to 4,096
subscribers, so only a point of 8,192 subscribers or more would make them
macros without the define, with 32 times the macro tiles of every subscriber
RAM. sch_smoke_rf and sch_smoke_mixed_rf run the scheduler testbenches at the
point with every RAM on the register-file model. In a copy of the model with
its read data inverted, the scheduler testbench held 175 register files
outside the in-flight table at the point, against 118 at s256_q4_d4k, and
sch_smoke failed at both.
top_smoke_rf runs the top-level testbench at the point with flop RAMs,
because that testbench plants faults by path in the flop arrays of the RAMs.

6. Known issues
===============

The issues below are open. Tests that fail stand in the known-failures list
of the test runner with the same reasons, so they run in every check and do
not fail it.

==================================  ==========================================================
Issue                               Reason or state
==================================  ==========================================================
top_dr09_wheel_parking_load         No committed pick below zero is left, and every decision
                                    matches the model. The rate figure is missed: 3.43%
                                    against 0.5% in the run of section 5, in which the worst
                                    subscriber was woken 838 and 224 cycles late and picked 12
                                    and 8 cycles later, and peak wake-ups fell up to 930
                                    cycles behind their wheel slot. The figures below are from
                                    earlier traces at 3.88%, before the excess-list head that
                                    keeps its place stayed in its list (DR-52), and 2.81%
                                    before the list engine moved to single-write RAMs with
                                    bounded activation waits. The window holds 30 or 31
                                    packets per subscriber, so a subscriber's error is the
                                    difference between the tokens it had saved at the first
                                    and at the last release of the window, and 0.5% is 12
                                    bytes. The model's buckets account for the whole offset
                                    within 0.1 byte. No token is lost at the burst cap, the
                                    rate code gives -0.008% and refill truncation -0.002%. A
                                    subscriber saves its rate times the delay from its bucket
                                    reaching zero to its release, 70 to 1,120 cycles in this
                                    load. Of the worst subscriber's 3.88%, the delay of its
                                    peak wake-up behind its wheel slot (534 and 163 cycles)
                                    gives 2.25% and the list wait after the wake-up 1.65%.
                                    Over the 256 subscribers the error averages -0.27% with a
                                    standard deviation of 1.0%. With the wake-up delay taken
                                    out of the trace the list waits alone still give up to
                                    4.9%, so a window this short cannot show the long-term
                                    rate, which top_dr09_parking_long_window measures (0.34%
                                    in the run of section 5).
Subscriber wake-up backlog          The scheduler takes one subscriber wake-up per slot from
                                    the wheel, while a release that leaves both buckets below
                                    zero asks for a peak and a committed wake-up. In
                                    top_dr09_wheel_parking_load (256 subscribers at 90% of the
                                    slots) a wake-up is taken in every slot for runs of 4,000
                                    to 8,000 cycles, peak wake-ups fall 320 cycles behind
                                    their wheel slot on average and 930 at worst in the run
                                    of section 5, and in an earlier trace releases
                                    drop to 376 per 1,000 cycles while woken subscribers hold
                                    tokens. No node is lost or woken early. A node loses
                                    tokens once its delay exceeds its burst plus a packet over
                                    its rate. A 1 Gb/s subscriber with a 256-byte burst in the
                                    same load reached the cap once and lost 2 bytes, in a
                                    probe that is not in the suite.
Second activation reach             The top-level tests reach a slot in which both
                                    activations append 46 to 58 times in each of
                                    top_discipline, top_discipline_s2k_q8 and
                                    top_discipline_dry_s256_q4. A mirror that took both
                                    activations of a slot from one queue was caught by four
                                    appends in top_discipline_s256_q4 and passed
                                    top_slot_enqueue_into_empty. sch_act_queues keeps
                                    several activation queues filled together and finds
                                    three or more waiting at 56 services, with 471 slots in
                                    which both activations append (``make test
                                    ONLY=^sch_act_queues``).
Scheduler timing                    At the default build the synthesis estimate of etm_sch
                                    misses the clock by 44.9 ps (612,194 cells, 51,049
                                    registers, ``make synth``), with its port select
                                    registers held to the 2,100 ps of synthesis (Electra-TM
                                    Architecture, section 8.9). Its layout at
                                    s256_q4_d4k_rf meets it (section 5.2). The outcomes
                                    that the port level works out for every class in
                                    cycle 3, and the cache operation for each of the 16
                                    read-pointer values, are kept, so no pipeline stage
                                    replaces them.
Assembled block timing              ``make pnr-top`` times etm_top assembled from the unit
                                    layouts (section 5.2). On the layouts of this release it
                                    meets setup by 73.2 ps at WC and 1,117.3 ps at BC, and
                                    hold by 4.6 ps at WC and 5.9 ps at BC. The top's
                                    clock tree is taken to reach every unit's clock port at
                                    one time, while the units' own trees reach their
                                    registers several hundred ps later at WC and are not
                                    balanced against one another, so every input carries
                                    hold buffers for its own tree. A port clock that
                                    follows each unit's tree would let the top's tree
                                    balance the units, but the layout flow gives such a
                                    clock one latency for both corners, and etm_adm laid
                                    out that way missed hold by 64.1 ps at BC, so the
                                    budgets were left as they are. The top level is not
                                    laid out.
Priority latency margin             With the alternate port-level candidate the loaded 1x100G
                                    port is used in slots that were left empty before, and
                                    the worst priority latency seen in top_dr12 on that port
                                    rose from 24 to 309 cycles against its 328-cycle limit.
Check time                          ``.ci/run`` (``make check`` with 8 jobs) passed from a
                                    clean clone with an empty HOME on commit 78485b4 in 69.6
                                    minutes on 8 cores and 441 CPU-minutes, against the
                                    30 minutes aimed at. Of it, ``make test`` took 44.4
                                    minutes and 346.8 CPU-minutes over 408 tests, ``make
                                    mutants`` 9.4 and 65.3, ``make formal`` 2.7 and 3.8, and
                                    ``make coverage`` 11.4 and 23.4. The top-level tests take
                                    most of the time. Tests of one testbench, build and
                                    compile options share one compile, except testbenches with
                                    C sources (the top level), which the simulator does not
                                    keep. The longest test, top_dr14_committed_rewake, took
                                    384 CPU-seconds.
Shadow ECC register test            cfg_shadow_ecc_regs passes, but was seen to hang when
                                    its testbench was given one more process, even one that
                                    does nothing, which shifts the random streams of the
                                    other processes. The cause was not traced, so a latent
                                    fault of the test or of the shadow tables' error path is
                                    possible.
Layout margin of etm_dsc            ``make pnr-one PNR_TOP=etm_dsc`` passes at s256_q4_d4k
                                    with 32.3 ps of setup slack at the slow corner, on the
                                    path to the fetch valid output, after the refill and
                                    link requests are taken into registers at the store's
                                    port (281 ps of margin from the refill inputs and 104
                                    ps from the link inputs in that layout). The clock tree
                                    still reaches the 192 register files about 400 ps
                                    before the registers, so every input carries hold
                                    buffers. When a fetch and a link request meet on one
                                    descriptor in one cycle, the fetch now checks the
                                    successor word that the link replaces, so an
                                    uncorrectable error in that word can raise the fetch
                                    link error where it was not reported before. No
                                    assertion checks that a refill chain reads a link at
                                    least two cycles after its link request, on which the
                                    refill copy of the link RAM relies.
Layout margins                      ``make pnr`` passes with little setup margin at WC in
                                    three layouts: etm_sch by 1.9 ps, etm_whl at 512 nodes
                                    by 2.7 ps and etm_deq by 3.5 ps (section 5.2). The
                                    scheduler's registered outputs meet their 600 ps only
                                    because its global placement times them with the tree
                                    latency, and its inputs carry hold buffers for the length
                                    of its tree. A small change of RTL or settings can make
                                    any of the three miss.
Late sign copies                    The scheduler tests check the block copies of the late
                                    sign (Electra-TM Architecture, section 8.9) only for
                                    groups below 16. With every group reading the copy of
                                    block 0, applied to a copy of the RTL,
                                    sch_fwd_repeat_pick, sch_fwd_release_on_late_group,
                                    sch_park_many, sch_random_1 and sch_mix_full still pass.
                                    With the groups of block 0 reading the copy of block 31
                                    (mutant M175, ``make mutants ROWS='^M175$'``),
                                    sch_fwd_repeat_pick fails.
Register-file area                  The 64-word register files take 1.67 times the area per
                                    bit of the 128-word ones, whose abstract cannot be routed
                                    clean (section 5.1). etm_sts and etm_tok carry the most
                                    macro area at the default build (1.20 and 1.06 mm2).
Committed-rate commits, margin      top_shadow_full_traffic_committed meets 0.999 with little
                                    margin (1.0006 in the run of section 5, 0.9996 in an
                                    earlier run). A subscriber or group commit reads and
                                    writes the scheduler's entry, and each access takes an
                                    activation slot.
top_small_burst_limited_group       A group with a limited peak rate is picked in consecutive
                                    slots only while its peak headroom exceeds its debits in
                                    flight by 16,765 bytes, so with a peak burst below about
                                    18,000 bytes it takes at most every other slot. With
                                    64-byte packets its rate then falls short of a setting
                                    above about 67 Gb/s. The test measures a group with a
                                    16,384-byte peak burst and 16 backlogged subscribers over
                                    10,000 cycles: at 60 Gb/s it meets the rate (0.038%), at
                                    80 Gb/s it carries exactly every other slot, 21.0 bytes a
                                    cycle against 25.0 (16.0%). Every decision matches the
                                    model.
top_dr14_committed_rewake           The test measures the time from a subscriber's committed
                                    bucket returning to zero to its first committed pick,
                                    while a sibling of 1,520-byte packets keeps the committed
                                    list busy. The sibling keeps port 0 at its 25 Gb/s budget,
                                    which admits normal decisions in bursts of three every 584
                                    cycles (Electra-TM Interface Specification, section 5.5).
                                    The committed wake-up appends the subscriber soon after
                                    the zero (53 cycles in an earlier trace), and its first
                                    pick waits for the next burst: 485 cycles against 400 in
                                    the run of section 5. The figure depends on where the zero
                                    falls in that period (101 to 491 cycles in earlier traces
                                    as the sibling's feed start moved), and the set-up needs
                                    one small packet before the committed pair since the
                                    configuration return gives the committed headroom at the
                                    write. Every decision matches the model. The test checks
                                    the committed wake-up path only where the port budget does
                                    not bind.
Store bench load                    The random, reset and chains tests of the store bench queue
                                    their decisions in order, so a chain started near a queue's
                                    head can slow every decision behind it. Nothing in them
                                    checks throughput, so their load can fall in some runs
                                    without a failure. The line-rate tests pick their queues.
Memory protection, partial          The scheduler RAMs other than the append word and its
                                    copy are not protected. The ledger of planted faults in
                                    the model predicts the counters of a table only after the
                                    test has waited one stated pass, and a double flip in an
                                    append table only as a floor, since the scrubber finds it
                                    again on every pass.
Depth scrub pass                    While an admitted enqueue and a decision fill every slot,
                                    which line rate reaches only with packets of 42 bytes or
                                    less, the depth table's scrubber reads once in 65,536
                                    cycles, so its pass takes up to 10.7 s at the default
                                    build. The enqueue gap that makes this read costs one
                                    handshake in 32,768 slots. A gap after 4,090 busy cycles
                                    would cost one in 2,048 slots for a pass of 0.67 s.
Closed-node list capacity           A ninth node closed at one level is counted in LOST and
                                    not listed, so admission keeps taking descriptors into
                                    its queues until a slot is free and it closes again.
Timing with memory protection       With the SECDED decoder on the read data, the synthesis
                                    estimate at the default build meets 2.5 ns with 37 ps to
                                    spare in etm_dsc (refill link RAM read and decoder to the
                                    fatal output) and 7 ps in etm_qtb (depth RAM read to the
                                    head RAM write data, through the encoder). The refill
                                    chain counters and the stale-read flag of the refill
                                    link copy, which missed in the ideal timing of the
                                    mapped etm_dsc by 40 ps and 36 ps, no longer follow the
                                    chain arbitration, which now ends in a register one
                                    cycle ahead of the read (``make synth
                                    SYNTH_TOPS=etm_dsc SYNTH_BUILDS=default``).
Activation bandwidth                A table command to the scheduler takes the first of the
                                    two activations of a slot, and only while fewer than 16
                                    notice activations wait and the service of the slot before
                                    was not withheld. The number of slots that hold it is not
                                    bounded, so the Electra-TM Interface Specification,
                                    section 7.1, bounds the time of a command only for an
                                    access served in its first slot. Under a storm of notices
                                    such commands waited up to 122 cycles with one activation
                                    per slot, and the wait has not been measured since.
Formal depth                        ``make formal`` proves the free list, queue order and
                                    wheel conservation unbounded by k-induction, the wheel at
                                    2 nodes. The wheel's timing properties are checked to 24
                                    cycles only. At the proof's 2-cycle fine slots the cursor
                                    falls behind time and a_never_early fails near cycle
                                    10,000 in simulation, and a_not_passed fails whenever a
                                    drain chain waits while the cursor detaches 3 more slots
                                    (section 2). Past the bound they are checked in simulation
                                    only.
Coverage                            ``make coverage`` is in the check, and its figures are
                                    given in section 4.1. Two refill points cannot be reached,
                                    and the four points of a group wake-up meeting a return of
                                    its group are hit only in the scheduler testbench
                                    (sections 4.1 and 4.2).
Scheduler cycle model freedoms      The scheduler testbench does not follow refill reads. For
                                    a queue that held more than four descriptors it accepts a
                                    servable or a waiting class (``ambiguous``), and it
                                    accepts an unused slot within 64 cycles of refill traffic
                                    (``refill_holds``). Every scheduler test prints both
                                    counts (FIGURE freedoms). In the last ``make check`` the
                                    35 tests of the scheduler testbench accepted either class
                                    162 times, all in sch_act_queues (121) and
                                    sch_act_queues_q8 (41), and never accepted an unused slot.
                                    Fills and their activations, the activation service and
                                    the holds for release activations are predicted exactly.
Activation order                    The second activation takes the express queue every
                                    other time and the other queues in turn, so wake-ups no
                                    longer wait behind a storm of notices. The worst waits
                                    in sch_storm were 9 slots for express (bound 16), 1 for a
                                    class 0 notice (bound 1), 3 for a release (bound 48) and
                                    7 for a subscriber wake-up (bound 48) (``make test
                                    ONLY=^sch_storm``). In top_storm_parked_wake_s256_q4 the
                                    parked subscribers kept their 1 Gb/s within 0.0103%
                                    while a subscriber wake-up waited at most 1 slot (``make
                                    test ONLY=^top_storm``).
Mutant M28                          Waived (section 2). It changes the reset value of the port
                                    level's candidate flag, which the check overwrites before
                                    any read. Its sequential proof was not decided: the base
                                    case and the induction were still solving after 35
                                    minutes, too long for the check.
File size                           etm_sch has 621 and etm_sch_pick about 685 lines of
                                    logic (615 before its debt rules added about 70 non-blank
                                    lines), above the house limit of about 600. What is left in
                                    etm_sch is mostly the wiring of the instances that the
                                    checkers reach by path. Neither is split further.
Owed turns of subscribers and       A subscriber or queue in debt spends one decision for
queues                              each turn of its siblings, eligible or parked, while its
                                    Q is below the largest debit, up to floor(L / Q) for a
                                    packet of debit L, because a list is read one head a
                                    decision and a class choice writes one queue deficit. Its
                                    group keeps its port's DRR pointer while these decisions
                                    are made. sch_drr_debt_group counts 35.06 a packet against
                                    the bound of 36. No test measures the slot use of such a
                                    load beside other groups (DR-88).
Owed rounds of a port whose groups  While every group with normal backlog on a port owes
all owe                             rounds, one round passes in each slot and the port makes
                                    no excess decision, so a group can wait up to 40 + 2 x O
                                    cycles after its bucket is back at zero (Interface
                                    Specification, section 5.3). A slot-level sketch of the
                                    rules, outside the suite, gave 0.973 of a port's rate for
                                    two unshaped groups of 9,216-byte packets at PORT_QUANTUM
                                    256, and 0.937 for one beside a group of 1,500-byte
                                    packets. No test of the suite measures it.
==================================  ==========================================================
