.. ============================================================================
.. architecture.rst : units, pipelines, tables and scheduling discipline
.. ============================================================================

========================
Electra-TM Architecture
========================

1. Design
=========

Electra-TM schedules packet descriptors from up to 65,536 queues onto up to
four egress ports through four levels: port, group, subscriber and queue. A
descriptor enters on the enqueue stream, passes admission and is linked into
its queue. The scheduler makes at most one decision every two cycles. This
two-cycle period is called a slot. A decision picks a port, a group of that
port, a subscriber of that group and a queue of that subscriber, and moves the
head descriptor of that queue into the port's output staging. The dequeue
arbiter presents staged descriptors on the dequeue stream.

The release of a packet is its dequeue handshake (TVALID and TREADY high in
the same cycle). In that cycle the packet's debit is committed to the port
byte budget, and one cycle later the release record leaves the dequeue
arbiter for the token engine, the scheduler, admission and the descriptor
store. A node whose peak bucket is negative after its last release parks in
the timing wheel of its level until the bucket is back at zero.

The block has one clock (``clk``, 400 MHz) and one active-low asynchronous
reset (``rst_n``), released synchronously inside the block. The pause inputs
are asynchronous and pass through two-flop synchronizers.

2. Build parameters
===================

The parameters below define a build. The default build is the one that ships.
It and four other sizes are built, linted and tested: 256 subscribers with
4, 2 or 1 queues each and 4,096 descriptors, and 2,048 subscribers with 8
queues each and 16,384 descriptors. Each value of QUEUES_PER_SUBSCRIBER is
built and run.

=========================  =========  ==============================
Parameter                  Default    Range
=========================  =========  ==============================
NUM_SUBSCRIBERS            16,384     256 to 16,384, power of two
QUEUES_PER_SUBSCRIBER      4          1, 2, 4, 8
NUM_DESCRIPTORS            65,536     4,096 to 65,536, power of two
NUM_GROUPS                 512        fixed
NUM_PORTS                  4          fixed
=========================  =========  ==============================

A queue number is the subscriber number times QUEUES_PER_SUBSCRIBER plus the
class. NUM_SUBSCRIBERS times QUEUES_PER_SUBSCRIBER never exceeds 65,536.
Class 0 is the strict-priority queue of a subscriber whose priority enable is
set. Every other class, and class 0 of a subscriber without priority enable,
is a DRR queue. Fields on the buses between units have the width of the
largest build, and the unused high bits are zero.

3. Units
========

Each unit owns its tables. No other unit reads or writes them except through
the unit's own interface. The units are listed below.

=====  ==========================  ===================================================
Unit   Name                        Function
=====  ==========================  ===================================================
adm    Admission                   Checks, limits, color-aware drop, free return,
                                   drop events, per-queue and per-subscriber
                                   occupancy, pool accounting, closed nodes
dsc    Descriptor store            Data RAM, free-list index FIFO, link RAM in a fetch
                                   copy and a refill copy, refill chains
qtb    Queue table                 Head, tail and depth of every queue, descriptor
                                   fetch, enqueue and dequeue collisions
sch    Scheduler                   Port select, port level, group lists, subscriber
                                   level, head-length cache with its cache-tail
                                   pointers and chain table, in-flight table,
                                   decision credit
deq    Dequeue and port arbiter    Staging per port and class, port byte budget,
                                   pause, release
tok    Token engine                Queue, subscriber and group lanes, lazy refill and
                                   debit at release, wake-up times, evaluation
whl    Timing wheel                One instance per level, fine and coarse wheel,
                                   peak and committed wake-ups
cfg    Configuration               AXI4-Lite registers, time base, table access,
                                   reciprocal, shadow tables and commits, drop
                                   events, interrupt, closed-node lists
sts    Statistics                  Sent and dropped packet and byte counters per
                                   queue and subscriber, read-and-clear
=====  ==========================  ===================================================

Memory protection covers the store, the queue table and the shadow tables
so far (see the
known-issues list of the verification plan and section 14). The RAM
wrapper has one read port and one write port with a registered read. A
read and a write of one address in the same cycle return the old data. The
scheduler's RAM wrapper forwards the write to such a read instead, and in
the list engine it also holds one buffered write (section 8.5). Two reads
and two writes per slot is the budget of every RAM. Section 13 gives the
port use of every RAM of the store and the
scheduler.

3.1 Time base
-------------

``now`` is a 32-bit cycle counter in the configuration unit. It is 0 in the
first cycle after the internal reset is released and counts every cycle. It
can be read in the TIME register.

4. Unit interfaces
==================

The interfaces below connect the units in ``etm_top``. A ``valid`` without a
``ready`` is a one-cycle event that the receiver always accepts. Records are
laid out as given in the definitions include of the RTL (decision record DEC,
fetched record FET).

4.1 Enqueue path
----------------

Admission takes one descriptor per slot. For an admitted descriptor it pops a
free descriptor number from the store (``dsc_free_valid``, ``dsc_free_desc``,
``adm_alloc``), writes the descriptor data (``adm_dsc_wr_*``: handle, length,
color) and sends the enqueue to the queue table (``adm_qtb_*``: queue,
descriptor, length), at most one per slot. The queue table links the
descriptor behind the old tail, writing the old tail's link entry
(``qtb_dsc_link_*``: successor and successor length), and then sends the
length notice to the scheduler (``qtb_sch_len_*``: queue, descriptor,
length). Notices reach the scheduler in admission order, and a notice is sent
only after its link entry has been written.

4.2 Decisions and descriptor fetch
----------------------------------

``sch_dec_valid`` with ``sch_dec_data`` (DEC) is at most one decision per
slot. The queue table dequeues the head of the decision's queue, reads its
data and link from the store, and sends the fetched record (FET: the decision
record with descriptor number, handle, color and data-error flag) to the
dequeue arbiter within six cycles, in decision order. The arbiter has room for
every decision, because the scheduler spends a decision credit of the port
and class for each one.

4.3 Head-length cache refill
----------------------------

The scheduler asks the store for link entries by refill chain. A chain
belongs to one queue while that queue has refill reads owed, and the store
follows it from the successor of its own previous read (section 9.3). The
signals are listed below. Every request is accepted.

===========================  ==========  ========================================
Signal                       Direction   Meaning
===========================  ==========  ========================================
sch_dsc_refill_valid         sch to dsc  One request in this cycle
sch_dsc_refill_chain[2:0]    sch to dsc  Chain number
sch_dsc_refill_start         sch to dsc  Start the chain at the descriptor,
                                         otherwise add reads to it
sch_dsc_refill_queue[15:0]   sch to dsc  Queue of the chain (start)
sch_dsc_refill_desc[15:0]    sch to dsc  Cache-tail of the queue (start)
sch_dsc_refill_count[3:0]    sch to dsc  Reads added, 1 to HCACHE_DEPTH
sch_dsc_refill_hold          sch to dsc  No read is issued while set (level)
dsc_sch_refill_sent          dsc to sch  A read of the chain was issued
dsc_sch_refill_sent_chain    dsc to sch  Chain of that read
dsc_sch_refill_valid         dsc to sch  One answer
dsc_sch_refill_queue[15:0]   dsc to sch  Queue of the chain
dsc_sch_refill_desc[15:0]    dsc out     Descriptor whose link was read, for the
                                         bound checker
dsc_sch_refill_next[15:0]    dsc to sch  Its successor
dsc_sch_refill_len[13:0]     dsc to sch  Length of the successor
===========================  ==========  ========================================

A start names a chain that has no reads owed. Answers of one chain are in
request order, and answers of different chains may interleave. The store
issues at most one refill read per slot. The scheduler owns the cache-tail
pointer of every queue and the chain table, because both are written by the
ordered pipeline that decides whether a length enters the cache. A refill
reads the link of a descriptor that is still linked: the cache-tail entry is
picked only after the read of its link has been issued (``sent``), and a
descriptor is freed only at its release, at least ten cycles after the pick.

4.4 Release
-----------

``deq_rel_valid`` with ``deq_rel_data`` (FET) and ``deq_rel_time`` is driven
one cycle after each dequeue handshake. ``deq_rel_time`` is ``now`` in the
handshake cycle. The store frees the descriptor, admission lowers the
occupancy of the queue, subscriber and pool, the scheduler returns the
decision credit of the port and class, the token engine updates the
buckets of the queue, subscriber and group, and the statistics unit counts
the packet.

4.5 Headroom return
-------------------

For every release the token engine returns ``tok_sch_valid`` with the
decision's tag and six headrooms (``tok_sch_hr``: queue peak, queue committed,
subscriber peak, subscriber committed, group peak, group committed, in that
order from bit 0, 26 bits each). A headroom is the bucket value after the
release in whole bytes, rounded down. A node whose committed rate code is
zero returns a committed headroom of -1, and a node whose peak rate code is
unlimited returns a peak headroom of 2^25 - 1. Results leave in release order,
within eight cycles of ``deq_rel_valid``. The scheduler applies the headrooms
and then retires the tag.

A configuration write returns the node's new headroom on the same channel,
seven cycles after it takes its lane, with ``tok_sch_cfg`` high and the node
in ``tok_sch_level`` and ``tok_sch_node``. Its two headrooms fill the fields
of its level in ``tok_sch_hr`` and follow the rules above. Release and
configuration returns leave in the order their operations took the lanes.
The scheduler applies a configuration return beside the release return of
the same slot (section 8.1).

4.6 Wheel insertion, evaluation and wake-up
--------------------------------------------

Per level, the token engine sends one request per release and kind, with
the node and the two wake-up times. An insertion (``ins_valid[0]`` peak,
``ins_valid[1]`` committed) is requested whenever the release leaves P below
zero, and whenever it leaves C below zero and the committed rate is not zero,
whether or not this release debited C, so that a node whose committed wake-up
was spent while its decisions were in flight is armed again. With
``ins_valid`` high, ``ins_pexact`` (``ins_cexact``) is low when the wait was
longer than the coarse span and the time was cut to it. With ``ins_valid``
low, a high ``ins_pexact`` (``ins_cexact``) is a cancel, sent for every other
release. A configuration write of a node's rates or bursts sends one request
with ``touch_valid``: a retime of both kinds to the times computed from the
new codes, or a cancel of the committed kind when the new committed rate is
zero. A table read or refresh that replaces an uncorrectable word sends the
same request (section 14.4). Every request of a write or release leaves the
token engine in the order the operations took its lane, and the wheel
applies them in that order.

The wheel holds at most one entry per node and kind. A request for a node
whose entry of that kind is pending marks the entry stale instead. A stale or
inexact entry is evaluated when it drains: the wheel sends ``eval_*`` (node,
kind) to the token engine, which returns ``evres_*`` with the bucket refilled
to the evaluation cycle (without writing it back), and, when it is still
negative, the new exact wake-up time. The wheel re-inserts a negative result
and sends a wake-up for a result at or above zero. A trusted entry drains as
a wake-up with headroom 0. Wake-ups go to the scheduler with ``wake_valid``
and ``wake_ready`` (node, kind, headroom).

The token engine announces every release to the wheel of each level in the
cycle the release reaches it (``notice_valid``, ``notice_node``), and every
configuration write to the wheel of its level one or two cycles after the
write takes the lane. An
evaluation result carries ``evres_stale`` when a release of its node reached
the token engine after the evaluation was issued. With these the wheel holds
back every wake-up that a later release has overtaken (section 7.1), so a
presented wake-up can be withdrawn before it is taken.

4.7 Drops
---------

Admission reports every drop decision with ``adm_evt_valid`` and
``adm_evt_data`` (queue, reason, color), at most one per slot, and gives the
packet length on ``adm_drop_len`` in the same cycle. The configuration unit
takes the drop event and counts invalid-queue drops. The statistics unit
counts every other drop.

4.8 Configuration tables
------------------------

The configuration unit drives a table request (``cfg_tbl_write``,
``cfg_tbl_id``, ``cfg_tbl_index``, ``cfg_tbl_wdata``, and for rate writes the
two reciprocal codes) with a valid per unit, and holds it until that unit
pulses its ``*_tbl_done``. Read data is the unit's own fields of the entry,
zero elsewhere, and is ORed over the units. A write to the subscriber or group
table goes to the scheduler first. The scheduler refuses it with
``sch_tbl_busy`` when a guarded field (a subscriber's group or priority
enable, a group's port) changes on a node that is not idle, and then no unit
writes anything. Otherwise the write goes to admission and the token engine.
The configuration unit checks table numbers and index ranges itself. Table
ownership is given below.

==============  ===========================================  ===============
Table           Fields                                       Unit
==============  ===========================================  ===============
Queue           enable, static maximum                       adm
Queue           weight                                       sch
Queue           rates, bursts                                tok
Subscriber      static maximum, priority enable              adm
Subscriber      group, priority enable, adjustment, weight   sch
Subscriber      rates, bursts                                tok
Group           port, weight                                 sch
Group           rates, bursts                                tok
Buckets         committed, peak, timestamp (read only)       tok
Counters        sent and dropped packets and bytes (read     sts
                only, optional clear)
==============  ===========================================  ===============

Admission also keeps a copy of each subscriber's group, written with the
subscriber entry and not returned by a read, to check the group against the
closed list (section 14.4).

A counter read carries ``cfg_tbl_clear``, the clear option of the command.
Counter tables go to the statistics unit alone. Shadow tables stay inside
the configuration unit, and a write of a configuration table also goes to
the shadow RAM of its level, which keeps the rates, bursts and weight.

One sequencer (``etm_cfg_tbl``) runs every table operation, and an arbiter
in front of it (``etm_cfg_shadow_commit``) gives it either the register
command or an operation of the commit queue. The register command is taken
only when the commit queue is empty, so commands and commits keep the
order of their AXI4-Lite handshakes. A commit takes three operations: a
read of its shadow entry, a read of its active entry from the units that
hold fields it keeps (admission for queues and subscribers, the scheduler
for subscribers and groups), and a write of the active entry with the
shadow fields put in. The write is the
same request as a register write, so the scheduler checks it first for
subscribers and groups, the token engine applies it in a background slot
of its lane, and the reciprocals come from ``etm_cfg_recip``. Because the
guarded fields are written back as they were read, and no other write can
come between the read and the write, the scheduler never refuses it. A
commit's write does not go to the shadow RAM again. When the shadow read
returns ECC_ERROR, the arbiter ends the commit there. It writes nothing,
pops the commit as applied, and sets the sticky ERROR flag with the level
and index of the commit unless the flag is already set.

Commit operations enter the sequencer like commands, so they wait in the
same way for initialization (the token engine's and the three shadow
clears). A commit queued in the first cycle after reset stays queued until
then and cannot read a shadow word that the clear has not yet reached.

The commit queue holds eight entries of level and index in flops. A new
commit is compared with every queued entry to set REPEAT, which takes eight
18-bit compares and no RAM read. The queue takes a commit in the cycle after
the register write, so it accepts one commit per slot, which is faster than
the AXI4-Lite port can issue them. A full queue holds the write response
until its head is applied, and traffic never waits on it.

4.9 Shadow RAMs
---------------

The shadow tables are three protected RAMs behind ``etm_ecc_ram``, one per
level, with one 64-bit word per node. The word holds, from bit 0, the peak
rate code (16 bits), the committed rate code (16), the peak burst code
(12), the committed burst code (12) and the weight (8). The RAMs are
cleared to the zero code word at reset like every protected table, so each
word is stored XOR the reset configuration (peak rate 0xFFFF, committed rate
0, both bursts 0xFFF, weight 1) and a cleared word reads as that
configuration. A table command waits for the three clears, which end with
the queue RAM after NUM_QUEUES cycles, no later than the queue table's own
initialization.

A shadow access takes the read port for one cycle and returns the word in
the next. The table command and the commit read never meet, because both
run through the one sequencer. Each scrubber reads in every cycle without a
table access, so a pass takes about as many cycles as its RAM has entries. The three RAMs share ECC
table 15. Their counts are added with saturation.

The captured address of table 15 is kept in its own register, in the order
in which the errors are found. Each RAM keeps its own first error, and a
RAM's capture is taken as new in the cycle in which it appears or turns
uncorrectable, and in the cycle after a clear, because a clear can replace
an uncorrectable capture with a corrected error of the clear's own cycle.
A new capture fills an empty register or replaces a corrected one when it
is uncorrectable. Captures that are new in the same cycle are ranked
uncorrectable first, then by level from the queue RAM. The register adds the
level, which the register block places in ECC_ADDR bits 29:28 of table 15.
It lags the RAMs' own captures by one cycle. The register block shows table
15 only once its status bus holds 16 tables (ECC_TABLES). With fewer, the
counts and the captured address are kept but cannot be read through the
registers.

The sequencer reports a shadow read whose word is uncorrectable with the
result ECC_ERROR (4), which widens the command result to three bits. The
word is still returned as stored.

5. Rate, burst and reciprocal codes
===================================

Rates are stored in a 16-bit floating-point code with a 5-bit exponent E and
an 11-bit fraction F and a hidden leading one. The value in bytes per cycle
is (2048 + F) x 2^(E - 29). Code 0x0000 and every code with E = 0 mean rate
zero. Code 0xFFFF and every code with E = 31 mean unlimited. The code covers
2^-17 to 2^13 bytes per cycle, which contains 256 kb/s (2^-13.6 bytes per
cycle at 400 MHz) to 100 Gb/s (31.25 bytes per cycle).

The width follows the bit-width optimisation method for fixed- and
floating-point numbers in Section 3.1 of the configurable floating-point unit
thesis. The dynamic range of the rates is 2^18.6, so an exponent of 5 bits
(32 binades) suffices. The error bound is 2^-m x 2^E for round-to-nearest
and 2^-(m-1) x 2^E for truncation, with m the significand width including the
hidden bit. With m = 12 the worst-case relative rate error is 2^-11 (0.049%)
when software truncates and 2^-12 (0.024%) when it rounds to nearest even.
Both stay below the 0.1% allotted to the code. Software is expected to round
to nearest even.

The reciprocal code has the same layout with a value of (2048 + F) x
2^(E - 19) cycles per byte. It is computed by the configuration unit from
the rate code and rounded up, so a wake-up time is never early. A rate above
2^7 bytes per cycle gets the smallest code (E = 1, F = 0). Reciprocal 0x0000
belongs to the unlimited rate and means no wait. Reciprocal 0xFFFF belongs to
the zero rate and means that the node waits until its rate is changed.

Burst sizes use a 12-bit code with a 4-bit exponent E and an 8-bit fraction
F. The value is (256 + F) x 2^E bytes, from 256 bytes to 16,744,448 bytes.

6. Buckets and the token engine
===============================

Tokens are signed bytes with 8 fraction bits (34 bits). Each queue,
subscriber and group has a committed bucket C and a peak bucket P and one
timestamp. At initialization every bucket is set to the maximum burst and
every timestamp to 0. The default configuration has the peak rate unlimited,
the committed rate zero and both bursts at the maximum.

At each release through a node the token engine computes, for both buckets,

    T := max(FLOOR, min(BURST, T + rate x (now - ts)) - debit),   ts := now

where ``now`` is the release time and FLOOR is -2^24 bytes. The refill is
truncated to 8 fraction bits. An unlimited rate refills to BURST and a zero
rate adds nothing. P is debited on every release. C is debited only when the
decision's committed flag of that level is set, and otherwise only refilled.
The debit is the packet length plus the subscriber's encapsulation adjustment
plus the port's wire overhead, at least 0. It is computed by the scheduler at
the pick and carried in the decision record.

When P is below zero the peak wake-up time is now + ceil(-P x reciprocal).
When C is below zero after a committed debit the committed wake-up time is
computed in the same way from C and the committed reciprocal. A wait beyond
the coarse span (2^28 cycles) is cut to it and marked inexact.

A release through a node and the next release through the same node one slot
later are applied in order, with forwarding in the lane's read-modify-write.
A background operation per slot and lane serves a configuration write, an
evaluation for the wheel, or the refresh sweep, which refills any node
untouched for 2^30 cycles so that the timestamp never wraps. A release always
takes the lane in the cycle it arrives, so a write is applied in a cycle
without a release.

A configuration write refills both buckets to the write cycle at the old
rates, caps them at the lower of the old and new bursts (at the new burst
when the old rate is unlimited), stores the new codes and stamps the write
cycle. Its wake-up times are computed from the
capped buckets and the new reciprocals, from the write cycle, in the same way
as for a release. A bucket at or above zero gives the write cycle itself.
The table request holds the new reciprocals until it is done, so the lane
takes them from the request rather than from the configuration RAM, whose
read in the write's own cycle still returns the old codes.

The new burst alone bounds the bucket after any write, so the scheduler can
clamp to it from the table request (section 8.1).

The capped buckets leave stage 6 as the write's configuration return, with
-1 for a zero committed rate and 2^25 - 1 for an unlimited peak rate, both
taken from the new codes. The write marks every evaluation of its node that
is in the lane when it is issued, as a release does, and the lane also marks
every evaluation of the node issued in the 16 cycles after the write. Marked
evaluations return with ``evres_stale`` (section 7.1).

7. Timing wheel
===============

Each level has a wheel of 4,096 fine slots of 16 cycles and 4,096 coarse
slots of 65,536 cycles. A wake-up time within the fine span goes to the fine
slot that is due at or after it. A later time goes to its coarse slot. When
a coarse slot falls due, its entries move to their exact fine slots. Slots
drain in time order, first in first out within a slot, at up to two entries
per slot, and accept up to two insertions per slot. A wake-up is never
earlier than its time and, for an exact trusted entry, no later than its
time plus one fine slot plus the drain backlog.

The cursor of a lane is the next fine slot to be detached. It detaches at
most one slot every two cycles, and only once the slot is due. While the
lane sweeps its tables after reset, the cursor follows the time, so the
first slot detached is the one due when the sweep ends, whatever the
length of the sweep.

Each kind has its own lane of node-indexed tables and slot lists. A node has
at most one entry per kind. The slot lists are doubly linked through two node
tables, next (successor and its slot) and previous, with a head and a tail
word per list. The tail word also holds the list's epoch, a bit that flips
every time the list is detached for draining or migration. The entry word of
a node holds its flags and, while it is listed, its list and the list's
epoch when it was appended, as the table below shows.

==========  ==================================================================
Field       Meaning
==========  ==================================================================
pending     The node has an entry, in a list, a chain, or out for evaluation
stale       The time may be wrong, so the entry is evaluated when drained
exact       The time was not cut to the coarse span
cancelled   A release left the bucket at or above zero, so no wake-up follows
retimed     Retimed while out for evaluation, so its result is evaluated again
listed      In a slot list or a chain detached from one
epoch       Epoch of the list when appended
list        Fine or coarse list number
==========  ==================================================================

A listed entry whose epoch differs from its list's tail word has been
detached with it. A fine list is detached again a full turn later and a
coarse list half a turn later, but not while the chain last detached from
it still holds entries. A coarse detach waits until the migration chain is
empty, and the cursor stops at the fine slot of a drain chain that is still
held. One bit of epoch is therefore enough. The cursor stops only when a
drain chain is held for a whole fine turn, which needs the wake-up or
evaluation queue to stay full that long.

7.1 Wake-ups and releases of one node
-------------------------------------

A wake-up carries the bucket as it was when the wake-up was computed, which
is the evaluation cycle for a result and the inserting release for a trusted
entry. A later release through the node changes the bucket, and its headroom
must not be replaced by the older wake-up. The token engine and the wheel
keep this order, and the scheduler applies what it receives.

A release whose dequeue handshake is in cycle h reaches the token engine in
r = h+1 and is noticed by the wheels in the same cycle. Its headroom leaves
in r+7 and is applied by the scheduler in r+9 or later. Its insertion or
cancel request is issued by the wheel in r+11. A wake-up taken by the
scheduler in cycle w is applied by w+1. The wheel treats a wake-up computed
before the release as follows:

* An evaluation issued in r-9 to r-1 returns with ``evres_stale``. The entry
  stays pending and stale, is queued for the next slot due and is evaluated
  again. An evaluation issued after r reads the bucket with the release in
  it, because the release takes the lane in its own cycle.
* A result that waits in the wheel's result queue or second stage when the
  notice arrives, or is pushed in the notice cycle, is handled in the same
  way.
* A wake-up that waits in the wake queue is withheld in the notice cycle and
  dropped from r+1 on. Its entry is no longer held, so the release's headroom
  stands for it, followed by the release's own insertion request when the
  bucket is still negative.
* A trusted entry whose drain is issued in r-1 to r+10 is evaluated instead
  of woken, because the release's request has not reached the entry yet. The
  notice of the release that made an entry is always older than that, so no
  entry is sent to evaluation by its own release.

The notice leaves the token engine in the cycle the release enters it, and
the wheel compares it with the node at the head of its wake queue before
``wake_valid``. This path from the dequeue unit's release register to the
scheduler's wake-up input has no register, so that a wake-up is not taken in
r. The outcome for a wake-up computed before the release depends on the
cycle in which the scheduler takes it, as the table below shows.

=================  ============================================================
Wake-up taken      Outcome
=================  ============================================================
r-2 or earlier     Applied by r-1, then replaced by the release's headroom
r-1 (cycle h)      Applied in r, then replaced by the release's headroom
r or later         Not taken: dropped, or its entry is evaluated again
=================  ============================================================

A release that leaves a bucket at or above zero, or the committed bucket of
a node whose committed rate is zero, sends a cancel for that kind. A pending
entry of the kind is flagged and stays where it is, in its list or out for
evaluation, and is dropped without a wake-up when it drains or its result
returns. An insertion that reaches a cancelled entry clears the flag and
marks it stale, so it is evaluated at its old time.

Without the cancel, a trusted entry made before such a release would still
wake the node with headroom 0, while the scheduler makes committed picks on
the release's own headroom. Such a wake-up could be taken just before the
release of one of those picks and replace C_h with 0 while C is already below
zero. With it, a pending committed entry exists only while the node's last
release left C below zero, and from nine cycles after that release the
scheduler picks no more committed decisions. A committed decision picked
earlier and released later can still meet the wake-up in the cycle of its
dequeue handshake (h in the table), which neither the token engine nor the
wheel sees.

A configuration write is kept in order with the wake-ups of its node in the
same way. A write that takes the lane in cycle K is noticed to the wheel of
its level in n = K + 1, or in n = K + 2 when a release is noticed in K + 1,
and the wheel handles the notice as a release's, with n in place of r. A
wake-up computed before the write is therefore taken by n - 1 and applied by
n, or not taken at all. The scheduler takes the configuration return in
K + 8 or K + 9 and applies it by K + 11. Evaluations of the node issued from
K - 9 to K + 16 return stale, and one issued later returns after K + 26, so
a wake-up applied after the configuration return was computed after the
write. A wake-up that the notice drops was computed from a bucket that was
at or above zero at K, so the configuration return's headroom stands for it.

7.2 Moving an entry at a rate write
-----------------------------------

A retime request takes the lane's issue stage for four cycles, and nothing
else is issued meanwhile, so no list changes under it. In the first cycle the
entry, next and previous words of the node are read. A node with no entry,
or a cancelled one, is left alone. An entry out for evaluation is flagged
retimed, and its result, which used the old codes, is sent to evaluation
again instead of being woken or appended. A listed entry is held, and in
the third cycle the tail word of its list is read:

* The list has the entry's epoch. The entry is unlinked: its predecessor's
  next word (or the list head) takes its successor, and its successor's
  previous word (or the list tail) takes its predecessor. The retime is then
  issued again as an insertion, which appends the entry at its new time.
* The list was detached as a coarse slot under migration. The link that
  leads to the entry, the migration chain's head or its predecessor's next
  word, is given the new slot, so the migration moves it to its new time.
* The list was detached as a fine slot. The entry is due and is being
  drained, so it is marked stale and evaluated with the new codes.

A wake-up that has already left its entry is taken before the write's notice
or dropped (section 7.1). The insertion queue holds eight requests, because
requests may arrive in consecutive cycles while a retime holds the issue
stage. A write reaches a lane at most once every eleven cycles, and releases
at most once a slot.

8. Scheduler
============

8.1 Node state
--------------

For every queue, subscriber and group the scheduler holds a peak headroom P_h,
a committed headroom C_h, the sum of the debits of its decisions in flight and
their count. P_h and C_h are the last values returned for the node by a
release, a configuration return or a wake-up. After reset P_h is 0 and C_h is
-1, so a node whose table entry is never written takes one decision before its
first release returns its real buckets. Every configuration write of a node's
rates or bursts sets both from its configuration return, which the scheduler
takes in a phase 0 cycle T beside the release return of that slot. At the
queue and subscriber levels it writes P_h and C_h in T + 1 through the write
ports of the wake-ups and pushes a wake-up activation. At the group level it
is applied in T + 2 as a release without a debit (section 8.10). The wheel's
wake-up of the return's level is not taken in T, which frees those ports. The
activation is pushed without the room that holds back wake-ups. The token
engine therefore starts a queue or subscriber write only while the scheduler's
registered room flag of that level is set, so each wake-up activation queue
holds at most one entry above the mark. While such a write waits, the token
engine says so in a register and the wheel's wake-ups of its level stop one
entry lower, so the next service of the queue gives the write its room. The
wake-up ready outputs of the queue and subscriber levels leave from one room
register. It is set in the phase 1 cycle before the phase 0 cycle that it
serves, from the counts of both wake-up activation queues with the pushes and
pops of that phase 1 cycle, and each output gates it only with the
configuration return of its level. A peak
wake-up is applied only to a node with no decision in flight, and sets P_h. A
committed wake-up is applied whatever is in flight and sets C_h. A group
wake-up of either kind that meets a release or a configuration return of the
same group in one cycle is dropped, because the return carries the newer
bucket. A wake-up taken in cycle w was computed after every release of its
node that reached the token engine by w-2, apart from a release that left the
bucket at or above zero (section 7.1). A decision is in flight from its pick
until the headroom of its own release has been applied.

A write of a node's rates or bursts is held in one pending register (level,
node, new peak burst B in bytes, a flag for a limited new peak rate and one
for a zero new committed rate) until the write's configuration return is
taken. A queue write is taken from the first cycle of the scheduler's table
request. A subscriber or group write is taken in S + 1, the phase 0 cycle
after the scheduler's own access S, when the access accepts it, so a refused
write leaves nothing behind. Table commands are serialized, and the return of
a write is taken before the next command starts, so one register is enough.

At the queue and subscriber levels the head read compares the register with
the head subscriber and its queues and registers one clamp flag per node. The
register alone is compared, one cycle after the start, which still covers
every subscriber level after K. The subscriber level then forms each margin
sign of B less the sum beside that of P_h less the sum, from the same
carry-save rows, and takes the AND of the two, so one gate follows the adder.
The clamp is not written to the RAMs, because the configuration return writes
the exact values. The group level takes a clamp return instead (section
8.10), and its release returns compare the register bypassed by the request
in its first cycle, because a release taken in S + 1 is applied after the
clamp return.

A node is peak-eligible when P_h minus its in-flight debits is at or above
zero. Until a decision's debit is known at the port level, the group counts
the largest debit (16,383 + 127 + 255 bytes) for it. A node with decisions in
flight that is not peak-eligible is exhausted. A node without decisions in
flight whose P_h is negative is parked.

8.2 Bands
---------

The band of a child at its parent is decided from its current state at each
pick.

=============  ==============================================================
Band           Condition
=============  ==============================================================
Priority       The child is peak-eligible and has eligible priority backlog
Committed      C_h at or above zero, peak-eligible, eligible normal backlog
Excess         C_h below zero, peak-eligible, eligible normal backlog
None           Otherwise
=============  ==============================================================

Priority backlog is a descriptor in class 0 of a subscriber with priority
enable. Backlog is eligible when every node on its path below the child is
peak-eligible. A subscriber or group with eligible priority backlog is in its
parent's priority band whatever its committed state, and it can at the same
time be in the committed or excess band for its normal backlog.

The scheduler does not search for eligible backlog. A group counts as having
it while the matching subscriber list is not empty, and a subscriber while
one of its queues has backlog in the head-length cache and is peak-eligible.
A subscriber enters a list only when it is peak-eligible, and a listed
subscriber that has lost its eligible backlog is removed when it next reaches
the head. A subscriber removed from one normal list in this way leaves the
other normal list at the same time, unless it is in debt in the excess list
and still has normal backlog. That subscriber stays in the excess list until
its debt is repaid or lapses (section 8.4).

8.3 Decision
------------

A decision is made in four steps.

1. Port select. Ports with a group in the priority band and a priority
   credit are chosen first, round robin among them. Otherwise a port with a
   group in the committed or excess band and a normal credit is chosen,
   round robin. A port takes part in normal select only while its budget
   ahead, less the debits of its normal decisions in flight, is at or above
   zero (Electra-TM Interface Specification, section 5.5). In 1x100G mode
   only port 0 takes part. The chosen band class (priority or normal) is
   carried with the decision and decides the credit it spends.
2. Port level. Within the port the highest non-empty band of the credited
   class is taken. A group is chosen round robin in the priority and
   committed bands and by DRR in the excess band.
3. Group level. Each group has a priority, a committed and an excess list of
   subscribers, each with its own link and membership bit per subscriber.
   The two normal lists also keep a predecessor per subscriber. A priority
   decision takes the head of the priority list. A normal decision takes the
   head of the committed list, or of the excess list when the committed list
   is empty.
4. Subscriber level. A priority decision serves the strict-priority queue. A
   normal decision serves the DRR queues only: committed queues round robin
   first, then excess queues by DRR. The length comes from the head-length
   cache. The debit is the length plus the subscriber's adjustment plus the
   port's wire overhead.

A decision that finds no servable work below the chosen node (a stale list
head, a DRR skip, a queue whose next length is still being refilled) is
spent. It occupies its slot and no descriptor leaves. Port select reads the
group state one cycle before the group check, so the check is made again on
the candidate. Port select also keeps an alternate, chosen with the group of
the last pick left out, because that pick's list edit lands during the check
and can empty the group, and because that pick's debit can end the group's
DRR turn. A candidate that no longer passes is replaced by the alternate, and
so is a candidate whose turn that debit ends, when the alternate passes (a
turn hand-over). The slot is left unused, without a decision, only when
both fail. The exact rules, and the cycle in which every input
reaches each step, are given in the Electra-TM Interface Specification,
Section 5.4.

8.4 Round robin and DRR
-----------------------

Priority and committed bands serve one packet per turn. After the pick the
served node moves to the tail of its list (or the round-robin pointer moves
past it).

In the excess band every node has a deficit D. Its quantum Q is its weight
(0 counts as 1) times the port's quantum unit (256 bytes or more). At a
decision the head h is examined. When D(h) is above zero, h is served and
D(h) is lowered by the debit. When D(h) is then at or below zero, h moves to
the tail and D(h) is raised by Q. When D(h) is at or below zero at the
decision, h moves to the tail with D(h) raised by Q and the decision is
spent. A subscriber starts with D = Q after it has left its excess list
without normal backlog, and otherwise keeps its deficit when it leaves the
list and when it is appended again. A queue starts with D = Q after a pick
has taken its last known descriptor, and a group after both its normal
lists have been empty. A node without a sibling at its level is served
whatever its deficit: a group alone in the excess band of its port while no
group of the port owes rounds and a subscriber alone in its excess list
start with D = Q after the service, and an excess queue that is the only
excess candidate of its subscriber has its deficit after the debit raised
by whole quanta into (0, Q], so it keeps its place in the round when a
sibling returns. An owed turn costs a slot only while a sibling can take
it. A parked group keeps its deficit, and the turns of its siblings count
against its debt while it is parked.

A group is never skipped. When its turn ends with D at or below zero, D is
raised at once by the n quanta that bring it above zero, and the group owes
n - 1 rounds of its port. A group that owes rounds is out of the excess band,
so the port select does not see it and no slot is spent on it. A round
passes the group each time the port's DRR pointer passes over it on the way
to an excess pick, and once in every slot in which the port has no group in
a normal band and no pick was made on it in the slot before. Rounds therefore
pass while the group is parked. A group
that parks after each packet is held after its wake-up only by the rounds
that its siblings have not taken yet, and one whose debt is paid during the
park is released as soon as its bucket is back at zero. A group is alone only
while no group of its port owes rounds, because the turns of a sibling that
repays rounds must be counted in quanta. For the same reason a group is not
alone in the slot after an excess pick of another group of its port, whose
update can still raise that group's owed count.

A subscriber or queue in debt, that is with D at or below zero, keeps its
turns while it is parked or exhausted. The subscriber stays in its excess
list and is skipped at each turn, and the queue stays among the excess
candidates of its subscriber while a class of it is open. The rounds that
its siblings take while it waits therefore repay its debt, so a node that
parks after every packet is held to its weight share when that share is
below its peak rate, and gets its peak rate otherwise. Each such skip spends
a slot, as every DRR skip does: a packet of debit L costs its node up to
floor(L / Q) skips, one at each turn of its siblings. A group whose excess
list holds only members in debt keeps its port's DRR pointer while they are
skipped, because a spent decision neither debits nor rotates the group.

At the port level the debit of a decision is known one slot after the pick.
It is applied to the group's deficit then, so the pick in the next slot sees
the deficit without it. The DRR pointer of the port moves past the group at
the same time, and that move takes precedence over a pick of the same group in
that cycle. An excess pick of another group on the port in that cycle keeps
its own pointer, because it has begun the next turn. The group check of the
next slot already has the debit, late in its cycle, so when it ends the
group's turn and the group is that check's candidate, the check takes the
alternate instead, the next excess group of the port in the round (a turn
hand-over). Only when the alternate does not pass does the next slot pick
the same group again. The debit of that second pick is charged to the
group's next turn, and when it takes D to zero or below, that turn is owed as
well. Every group therefore gets one quantum per turn of the pointer, and one
with siblings owes no round while its quantum is at least twice the largest
debit (Electra-TM Interface Specification, section 5.4.3).

8.5 List edits
--------------

Edits are made only at a head or a tail. After a pick the served node leaves
the list it was picked from when it has no eligible backlog of that list's
kind (priority, or normal for both normal lists) or is no longer
peak-eligible. A subscriber served from the excess list while its C_h is at
or above zero is appended to the committed list and stays at the head of the
excess list with its deficit unchanged. The append that a committed return
makes can land in the cycle of the head read, which does not see it,
because the release activation is pushed in T + 3. A removal at that point
would cost the subscriber its turn in the excess round robin each time its
C_h rises to zero. The parent's
band bits follow the emptiness of its lists. A node is appended again when a
length reaches the empty cache of one of its queues, when a release or a
wake-up makes it peak-eligible, or when its committed headroom returns to
zero or above (committed list). A node that reaches a head in a state that
does not match the list is served there if its current band permits it, and
otherwise is removed and the decision is spent. A subscriber removed from a
normal list, other than by its move to the excess list, is also unlinked
from the other normal list of its group when it is a member there, so it
cannot reach that head later with nothing to send. Commits that change
committed rates move many subscribers into the committed list while they
sit in the excess list, and without the unlink each of them would cost a
spent slot. The list engine applies one pick edit and up to two activations
per slot. An activation appends its subscriber to at most two lists, the
priority list and one normal list.
Priority activations are served first, and the pick edit of one slot is
forwarded to the group check of the next.

The two activations of a slot are taken from two different activation
queues. Both read their subscriber's state in the same phase 1 cycle and
append in the following phase 0 cycle, so the state loops keep their two
cycles and the pick edit keeps its own phase. The second activation reads
its own copies of the state that the first reads: the group and priority
enable, P_h, the sign of C_h, the flight sum, the arrivals, the departures
and the list membership. When both activations name one subscriber, the
second is ignored. Where both append to one list of one group, the link of
the first subscriber is written with the second, so the tail moves by two in
one cycle.

List storage
~~~~~~~~~~~~

A list kind is one of the three lists (priority, committed, excess) of every
group together. The non-empty flag of each list of each group is a flop,
because port select and the group check read the flags of every group in
every slot. The heads and tails are kept in RAMs indexed by group and are
read after the group check has named its group. Everything indexed by
subscriber is in plain scheduler RAMs (``etm_sch_ram``). Every RAM has one
read port and one write port. The RAMs of the list engine are listed below.

=================  ===============  ====  ======  ==========================================
RAM                Depth            Bits  Copies  Contents
=================  ===============  ====  ======  ==========================================
head, first bank   512              14    1       Head of the list, one RAM per kind
head, second bank  512              14    1       Head of the list, one RAM per kind
tail, first bank   512              14    2       Tail of the list, one RAM per kind and copy
tail, second bank  512              14    2       Tail of the list, one RAM per kind and copy
link               NUM_SUBSCRIBERS  14    1       Successor of the subscriber in its list,
                                                  one RAM per kind
predecessor        NUM_SUBSCRIBERS  14    1       Predecessor of the subscriber in its list,
                                                  one RAM per normal kind
append toggles     NUM_SUBSCRIBERS  3     4       One bit per kind, inverted by every append
removal toggles    NUM_SUBSCRIBERS  3     4       One bit per kind, inverted by every removal
                                                  and by every move into the kind
subscriber         NUM_SUBSCRIBERS  27    1       D and a fresh flag
deficit
=================  ===============  ====  ======  ==========================================

Group banks
~~~~~~~~~~~

Two activations can append to lists of one kind in two different groups in
the same phase 0 cycle, and each append can write a head and a tail. The
pick edit writes them in phase 1. The head and tail words are therefore
split by writer into two banks. The pick edit and the first append write
the first bank, and the second append writes the second bank. A bank flop
for each head and each tail of every list (a live-value table of one bit)
names the bank that holds the current word. A write to the first bank
clears it and a write to the second bank sets it. When both appends join
one list of one group, the first bank takes the head (first subscriber, when
the list was empty) and the tail (second subscriber), and the second bank
is not written. Every reader reads both banks at one address and selects
with the bank flop as it stood at the start of its read cycle. The flops
kept for every group are listed below.

==========  ====  ========================================================
Flop        Bits  Meaning
==========  ====  ========================================================
non-empty   3     One per kind, the list is not empty
head bank   3     One per kind, the head is held in the second bank
tail bank   3     One per kind, the tail is held in the second bank
==========  ====  ========================================================

The head and tail RAMs are read and written in the cycles below. A
decision's cycles are counted as in section 8.9, with its group check in
cycle 1, and activations served in cycle P append in P + 1.

====================  ===========================  ==============================  =======  =====
Access                RAMs                         Address                         Cycle    Phase
====================  ===========================  ==============================  =======  =====
check read            head banks, tail banks       alternate group                 1        1
                      (first copy)
first append read     tail banks (first copy)      group of the first activation   P + 1    0
second append read    tail banks (second copy)     group of the second activation  P + 1    0
edit write            first bank                   decision's group                3        1
first append write    first bank                   group of the first activation   P + 1    0
second append write   second bank                  group of the second activation  P + 1    0
====================  ===========================  ==============================  =======  =====

Appends fall in phase 0 and the check and the edit in phase 1, so no RAM
takes two reads or two writes in one cycle. Both copies of a tail bank are
written with the same data in the same cycle. The edit writes the head of
the list that it edits when it rotates or removes the head of a list of more
than one member, and the head of the list that it moves into when that list
is empty. It writes the tail of the list that it rotates or moves into. An
unlink writes the head of the other normal list when it takes that list's
head, and its tail when it takes the tail, in the edit cycle and to the first
bank. An append writes the tail of the list that it joins, and the head when
the list is empty. The head and tail RAMs use the plain RAM wrapper
(``etm_ram``), which returns the old word when a word is read and written in one cycle,
because an append reads the old tail of its list in the cycle in which it
writes the new one. The head and tail words are not cleared after reset. A word is used
only while its list is not empty, and the head that cycle 2 passes to the
subscriber level for an empty list is forced to zero.

The group check reads one group only, the alternate. The alternate is
chosen with the group picked one slot ahead left out, so it differs from the
candidate only when the candidate is that group, and in every other case
the one read serves both. When the candidate differs from the alternate, its
heads and tails are taken from the registers of the decision one slot ahead,
whose group it is, through the repeat group path below. The edit of that
decision writes in the cycle of the check read, at its own group, which a
valid alternate never is. The edit is laid over the candidate's heads and
tails whenever the candidate is the edited group, whichever source they come
from, so the check read needs no forwarding of its own. The read data
arrives in cycle 2. The bank select, the choice between
candidate and alternate, the choice of list and the zero of an empty list
follow the RAM output there, and the head chosen addresses the subscriber
reads of cycle 2 in the same cycle. Every select on that path is a register
of cycle 1 or a function of the non-empty flags registered in cycle 1.

Group forwarding
~~~~~~~~~~~~~~~~

Every change of a head or tail that a reader must see before it reaches the
RAM is forwarded by one of the paths below.

==============  ===================================  ==========================================
Path            In flight                            Compare and select
==============  ===================================  ==========================================
repeat group    Heads and tails of the group         In cycle 1, the candidate against the
                checked one slot ahead, with the     alternate. When they differ the candidate
                appends of its cycle 2, and its      takes the registers of the decision one
                edit, made in this cycle 1           slot ahead instead of the RAM. When the
                                                     candidate is the edited group, the edit
                                                     is laid over it. The edit's outcome
                                                     arrives late, so the new head (the
                                                     successor of the edited head, or the
                                                     edited head for an empty list that it
                                                     moves into) and a list emptied are
                                                     registered as flags, and cycle 2 selects.
                                                     The tails take the edited head for the
                                                     list rotated or moved into. An unlink is
                                                     laid over the other list in the same way,
                                                     with its successor as the new head or its
                                                     predecessor as the new tail.
head read       Appends of cycle 2 to the group of   In cycle 2, group and kind of each append
appends         the decision                         against the decision's group. The tails
                                                     kept for the edit take the appended
                                                     subscriber, the second's when both join
                                                     one list. The head of an empty list takes
                                                     the first subscriber appended to it.
successor       Link write of an append decided in   In cycle 2, when the list read has one
                cycle 2, made in cycle 3 from the    member (its tail equals its head) and an
                write stage                          append of that cycle joins it, the
                                                     successor of the head is the appended
                                                     subscriber, the first when both join, in
                                                     place of the link read.
unlink          Link and predecessor writes of       In cycle 2, when the head is the old tail
neighbours      appends decided in cycle 2 to the    of the other normal list and an append
                other normal list of the group       joins it, the head's successor there is
                                                     the first subscriber appended. When the
                                                     head itself is appended to it, its
                                                     predecessor is the old tail (the first
                                                     subscriber when the head is the second),
                                                     and its successor is the second when both
                                                     join.
two appends     First append of P + 1 to the list    In P + 1, group and kind of the second
                that the second joins                against the first. The old tail of the
                                                     second is the first subscriber, and the
                                                     second's tail read is not used.
==============  ===================================  ==========================================

The registers of the repeat group path are those that hold the heads and
tails of a decision from cycle 2 to its edit in cycle 3, so the path spans
exactly one slot. A run of picks of one group passes them from decision to
decision. The appends of P + 1 read their old tails after the edit of P has
been written, which is the order that the Electra-TM Interface
Specification, section 5.4.6, gives.

The cases that meet on one group are worked below, with the decisions
counted from their own group checks.

* One group picked in back-to-back slots. The second decision's candidate
  is the group picked one slot ahead, so its alternate is another group or
  none, and the check reads the alternate. When the first pick's debit ends
  the group's turn, the second decision hands over to a passing alternate
  and the case below for the alternate applies. The candidate takes the repeat
  group registers, in which the first decision's edit, made in the same
  cycle, sets the new head from the successor read in that decision's
  cycle 2, or empties the list. A rotation's link write, decided in that
  cycle, is made in the second decision's cycle 2, which is the cycle of its
  link read, and the wrapper returns it when the new head is the old tail.
* A release and a pick of one group in one cycle. A release changes no head,
  tail or non-empty flag. It reaches the lists only through the activation
  that it pushes, which appends like any other in a later slot.
* A wake-up and a release of one group in one cycle. The same holds, and
  when their activations are served in one slot for one subscriber, only the
  first appends.
* The alternate taken when the candidate's group has just emptied. The edit
  in the check cycle removes the only member of the candidate's list, the
  candidate fails, and the check goes on with the alternate. Its heads and
  tails are those read in that cycle. The alternate is not the edited group,
  so no write of that cycle is missing from them.
* Both activations of a slot appending to one group's lists. In one kind,
  the first bank takes the head (when the list was empty) and the second
  subscriber as the tail. The first decides the link write of the old tail
  and the second that of the first subscriber, buffered when the first
  writes a link. In two kinds, each append writes its own bank. When the
  group is in its head read in that cycle, the head read appends and the
  successor paths give the edit of the next cycle both subscribers.

No stage is added to a decision or to an activation, so the cycles of the
Electra-TM Interface Specification, section 5.4, and the latencies of
section 12 are unchanged.

Subscriber storage
~~~~~~~~~~~~~~~~~~

A subscriber is a member of a list kind when its append and removal toggles
of that kind differ. Appends write only the append toggles and the pick edit
writes only the removal toggles, so no RAM holding membership takes writes
from both. Each write inverts the bits of the kinds it changes in the word
its writer read: an activation reads the append toggles of its subscriber in
P, and the head read reads the removal toggles of the head one cycle before
the edit. No other write of the same word can fall between the read and the
write. The toggle RAMs are kept in four copies, each read by one reader and
written with the same data in the same cycle.

============  =====================================  ===============================
Copy          Reads (phase 0)                        Reads (phase 1)
============  =====================================  ===============================
list          head read of the pick                  first activation
notice        notice filter                          notice filter
source        wake-up filter                         release filter
second        none                                   second activation
============  =====================================  ===============================

The deficit RAM is written only by the subscriber level of a normal
decision. Appends write no deficit, so a subscriber keeps its deficit from
its removal to its next turn, and a removal writes it only to make it
fresh. A move from the excess list to the committed
list inverts only the committed removal toggle, makes the committed link
write of a move and writes no deficit. No subscriber word has a second bank,
and no flop says where a subscriber word's value lives.

Unlink
~~~~~~

The head read reads the link and the predecessor of the head s in both
normal kinds, beside the link read of its own list, and the subscriber level
compares s with the held head and tail of the other normal list. The unlink
is then one of four writes, all made in the edit cycle or from the link
write stage, so it adds no cycle and no RAM port.

=========  ====================================================================
Place      Writes
=========  ====================================================================
Alone      The non-empty flop of the other list is cleared
Head       Head of the other list := successor of s
Tail       Tail of the other list := predecessor of s
Middle     Link of the predecessor := successor, and predecessor of the
           successor := predecessor (a link write of the kind)
=========  ====================================================================

The predecessor RAM of a normal kind takes every link write of that kind with
address and data swapped, so a write link(a) := b is also made as
predecessor(b) := a, through the same write stage and a one-entry buffer of
its own. Its writes therefore fall in the cycles of the link writes, and its
buffer is never occupied while the link buffer flag of the kind is clear. A
head's predecessor is never read and a tail's link is never followed, so an
unlink of the head or the tail writes neither RAM. The removal toggles of
both normal kinds are inverted by one write of the word, and an unlink from
an excess list writes the deficit word only when it makes it fresh.

A subscriber's entries in both normal lists are in the list of its own
group. A change of a subscriber's group is accepted only while nothing is
stored in it, and a subscriber leaves both normal lists when its last normal
descriptor is picked, so no entry is left in the old group's lists.

Write cycles
~~~~~~~~~~~~

Each RAM has one write cycle in phase 1 and one in phase 0 of every slot.
For the slot whose activations are served in phase 1 cycle P they are used
as follows. The link writes are given in the cycle in which they are
decided.

==========================  ==========================  ==========================
RAM                         Phase 0 (P + 1)             Phase 1 (P + 2)
==========================  ==========================  ==========================
append toggles (4 copies)   First append                Second append, from a write
                                                        stage
removal toggles (4 copies)  none                        Pick edit (removal, move,
                                                        unlink)
link (per kind)             First append, or the        Pick edit (rotation, move,
                            second when the first       unlink), or the buffered
                            writes no link of the kind  write
predecessor (normal kinds)  As the link                 As the link
subscriber deficit          none                        Subscriber level of a
                                                        normal decision
==========================  ==========================  ==========================

The second append writes the append toggles one cycle after the first, from
a write stage. A read of the staged word in the stage cycle returns the
staged data, so every reader sees both appends in P + 1, the cycle in which
the non-empty flops and the head and tail banks take them.

Every link write is made one cycle after the cycle in which it is decided,
from a write stage. An append writes the link of the old tail of its list,
which is read from the tail RAM in the append's own cycle, so the address is
known only in the next cycle. The edit's link writes pass through the stage
as well, so the link RAM and its buffer see the sequence of writes of the
table, one cycle later. The read of the head read in cycle 2 sees the writes
decided in cycle 1 through the wrapper, because they are made in its own
cycle, and the appends decided in cycle 2 through the successor path. The
rules below are given in the cycles in which the writes are decided.

A pick edit writes a link when it rotates its head in a list of more than one
member, moves it to a non-empty list, or unlinks a middle entry. An append writes a link when the
list it joins is not empty before it. When both activations of a slot write a
link of one kind, the second's write enters a one-entry buffer in the link
RAM wrapper of that kind. The buffered write is made in the first later cycle
in which the RAM has no other write, which is P + 2 unless the edit of P + 2
rotates or moves into that kind. A read of a link RAM returns, in this order:

1. the data of a write made through the write port in the read cycle,
2. the data of a write entering the buffer in the read cycle,
3. the buffered data, when the buffer holds the word read,
4. the RAM data.

A write through the write port to the buffered word empties the buffer in
its own cycle, because it is the newer. The wrapper asserts that no write
enters an occupied buffer, and that a write entering the buffer and a write
through the port never name one word in the same cycle. Neither can happen
in the list engine. A write enters the buffer only in a phase 1 cycle, beside
the first append's write to the old tail of its own list, and only from a
slot whose service was not withheld. The withheld service below is decided
from a flag per kind that follows the buffer in the cycles of the decided
writes. It is set when both appends of a slot write a link of the kind and
cleared at the end of the first later cycle in which no other link write of
the kind is decided, so it equals the buffer's own flag one cycle later. The
one exception is an unlink of the subscriber whose link the buffer holds a
write for, after a later append has given it a successor: its port write to
the buffered word empties the buffer early, and the flag stays set until its
usual cycle.

Withheld service
~~~~~~~~~~~~~~~~

When a link buffer still holds its write as the service cycle P leaves it,
the service of P is withheld. That is the case when a buffer holds a write
at the start of P and the edit of P writes a link of the same kind. A withheld service
serves no second activation, and serves the first only when it comes from a
notice queue. Notices cannot be held at their source, so their queues keep
their service in every slot. No decision is held for the list engine.

A first activation served in a withheld slot writes a link of the held kind
in P + 1 only when it joins a non-empty list of that kind, and otherwise the
buffer is written in P + 1. A buffer is filled only in a slot whose service
was not withheld, and such a slot starts with every buffer empty, so one
entry never overflows.

The cases that stress the structure are worked below, with the service in
P and the list kind X.

* A pick edit and two activations on X in one slot. The edit of P writes in
  P, the first append writes its link in P + 1 and the second's link enters
  the buffer. The edit of P + 2 removes a head (the storm of enqueues into
  empty queues beside line-rate decisions), so the buffer is written in
  P + 2 and the service of P + 2 serves both activations again. Both
  membership writes of each slot take the append toggles in their own
  cycles, beside the removal toggles of the edits, so this storm runs at two
  activations and one decision per slot.
* Both activations on one group's list of X. The tail moves by two in P + 1.
  The first writes the old tail's link, and the second's link (at the first
  subscriber) is buffered. A head read of that word while it is buffered is
  answered from the buffer.
* A removal and an append of one subscriber s in one slot. The edit of P
  inverts s's removal toggle in P. The activation that read s in P reads the
  removal toggles through the wrapper's forwarding, sees s as no member and
  appends it in P + 1 by inverting the append toggle.
* A rotation in every slot. The edit of P + 2 rotates a list of X, so the
  service of P + 2 is withheld, and the buffer is written in P + 3 unless a
  notice served in P + 2 joins a non-empty list of X.

Activation service
~~~~~~~~~~~~~~~~~~

The first activation is the head of the first non-empty queue in the fixed
order class 0 notice, express, notice, release, queue wake-up, subscriber
wake-up, fill, so a class 0 notice is never behind another activation
(DR-12, DR-47). The second is the head of the express queue when it is not
empty, was not taken first and the last second activation was not taken
from it. Otherwise it is the head of the first non-empty queue other than the
first's in the cyclic order class 0 notice, notice, release, queue wake-up,
subscriber wake-up, fill, starting at a pointer that then moves past the
queue served. A table access takes the place of the first, and the only
activation of its slot is then taken in the fixed order. A table access does
not start in the slot after a withheld service. The exact rules are given in
the Electra-TM Interface Specification, Section 5.4.6.

Each activation kind has a bound on its wait, counted in slots from the
first phase 1 cycle after its push up to the one that serves it, with k the
activations ahead of it in its own queue. The facts below give them.

1. A class 0 notice is served first in every slot, withheld or not, and in
   a table access slot.
2. A withheld service follows a slot that served two activations or another
   withheld service. A table access follows a slot that served two
   activations. Apart from a withheld service that follows another, a slot
   that serves no second activation is therefore always next to one that
   does.
3. The express queue is served first when no class 0 notice waits, and
   second in at least every other slot that serves a second activation.
4. The pointer of the second activation moves past every queue it serves,
   and it is used in at least every other slot that serves a second
   activation, so a non-empty queue reached by it is served within six of
   its uses.

=======================  ==============  =======================================
Kind                     Bound (slots)   Largest k
=======================  ==============  =======================================
Class 0 notice           k + 1           31 (queue depth 32)
Express                  4 (k + 1)       3 (four entries)
Notice                   24 (k + 1)      31 (queue depth 32)
Release                  24 (k + 1)      127 (one entry per tag)
Queue or sub wake-up     24 (k + 1)      27 (the wake-up is not taken at 28)
Fill                     24 (k + 1)      15 (queue depth 16)
=======================  ==============  =======================================

A withheld service that follows another is not counted in the bounds other
than that of the class 0 notice. Such a slot serves a notice that joined a
non-empty list of the held kind in the cycle before, and its edit rotated a
list of that kind, moved a subscriber into it or unlinked a middle entry from
it. An unlink also takes its subscriber out of the other normal kind, so the
members of the held kind, less those of the other normal kind when the held
kind is a normal one, rise by at least one in every slot of such a run. A
run therefore needs a new notice activation in every slot and ends within
2 x NUM_SUBSCRIBERS slots (DR-50). While eight or more notice activations
wait no express activation is pushed, so after at most four slots a notice is
served in every slot, which is their largest arrival rate (one enqueue per
slot), and the notice queues never overflow. Releases are also bounded by the
hold of decisions while more than 16 release activations wait. The storm
tests print the largest wait of each kind.

Activation filter
~~~~~~~~~~~~~~~~~

Most events that push an activation find the subscriber already in the list
it would join, so activations are filtered at their source, and only those
that can append are queued. The filter reads copies of the toggle words and
of the priority enable, written with the lists and the table. A notice is
dropped when the subscriber is in the list of its class (the priority list
for class 0 with priority enable, a normal list otherwise). A release is
checked with the subscriber's backlog as well, from the arrival and departure
copies, and with its own new C_h, so it is queued only when the activation
would append. A subscriber wake-up is dropped when it leaves the subscriber
below zero or finds it in the lists it could open, the normal one chosen by
C_h from the headroom copy. Every event that lets a subscriber join a list
pushes its own activation, so a dropped one loses no append. With the filter,
two activations per slot cover a notice and a release in every slot, which a
storm of enqueues into empty queues beside line-rate decisions needs, and
leave room for the wake-ups.

Every filter read is issued beside the read that the source makes anyway
(the headroom read of a release or a wake-up) or in the cycle between a
notice and its activation. The notice and wake-up filters combine their
reads in the push cycle, and the appends and edit of that cycle are laid
over the membership read, the edit with the removal bit of its unlink. The release filter reads in T + 1 and combines
its reads with the new C_h in T + 2 for a return taken in T. Its result is
registered, and the release activation is pushed in T + 3, so no path runs
from the configuration read through the filter to the count of an
activation queue. The arrivals are held in a second copy for it, because the
activation reads the first copy in the same phase 1 cycle. A decision whose
subscriber level runs in T + 3 read its head with the release applied, so a
removal it makes follows from the state the release left, and a later event
pushes the activation that state needs. A release push and a wake-up push
can meet in one phase 1 cycle, and the express queue then takes the release.

8.6 Committed flags
-------------------

The committed flag of a level is set in the decision when the node of that
level was served in the committed band, or in the priority band while its
C_h was at or above zero.

8.7 Credits and in-flight table
-------------------------------

Every port has 4 priority and 16 normal decision credits. A decision spends
one of its class at the group check and the release returns it. A decision
that turns out to be spent returns its credit one slot later. The in-flight table has 128 tags. Each entry
holds the queue, group and debit of one decision that moves a descriptor,
from its subscriber level until its headroom has been applied. The
subscriber follows from the queue, and the committed flags travel in the
decision record.

8.8 Head-length cache and refill
--------------------------------

The cache holds the lengths of the first HCACHE_DEPTH (8) descriptors of
every queue, so a pick never waits on a pointer chase. Per queue it keeps
the append word and a read pointer, and per chain a register. Their fields
are given below.

==================  ======  ==================================================
Field               Bits    Meaning
==================  ======  ==================================================
write pointer       4       Lengths appended, modulo 16 (append word)
uncached            17      Descriptors of the queue behind the cached ones
                            (append word)
cache-tail          16      Last descriptor whose length is cached (append
                            word)
read pointer        4       Lengths picked, modulo 16 (written by the pick)
chain queue         16      Queue of a busy chain
owed                4       Reads requested and not yet appended
pending             4       Reads not yet requested from the store
sent                4       Reads issued by the store and not yet appended
==================  ======  ==================================================

The occupancy is the write pointer minus the read pointer. Three kinds of
operation change the cache of a queue, and all of them pass through one
ordered pipeline, so each length enters the cache exactly once:

1. A length notice appends its length directly when the queue has no
   uncached descriptor and room in the cache, and moves the cache-tail to
   the new descriptor. Otherwise it adds one to the uncached count.
2. A refill answer appends its length, moves the cache-tail to the answered
   successor and lowers uncached, owed and sent by one. An answer is
   appended even when every cached length of the queue has been picked.
3. A pick advances the read pointer.

Each operation ends with the refill decision of its queue. The room is
HCACHE_DEPTH minus the occupancy minus owed, and the unasked count is
uncached minus owed. When both are above zero the smaller of the two is
added to owed and to pending. If the queue has no busy chain, a free chain
is taken and the request starts it at the cache-tail. A chain is freed when
an answer brings owed to zero and no reads are added. One request per cycle
leaves for the store, taken round robin from the chains with pending reads.

The pipeline takes one notice or answer per cycle and notices first, because
notices cannot be held. Each reads the append word in one cycle and writes it
in the next. An operation written in phase 1 runs beside the pick of the same
slot and takes the pick's read pointer. The pick reads a copy of the append
word in phase 0 and makes its own refill decision from registers in the cycle
after it picks. That decision takes the result of the operation written
beside the pick by forwarding and is ordered ahead of the operation written
with it. A room that an operation has claimed is counted in owed, so it is
never claimed twice.

The pick's read pointer and its queue arrive late in the cycle, behind the
pick's class choice, which takes the decoded copy of the append word. The
operation written beside the pick is therefore worked out for the read
pointer of its bank and for each of the 16 values that the pick's read
pointer can take, each with its burst, its add, and the owed and pending
counts after the add. The pick's queue and read pointer only select one of
them, and the count of free chains is formed for both outcomes of the add.
A notice is likewise taken in the cycle it arrives by selecting it over the
answer that would issue without it, which is chosen beforehand.

The append word arrives from the decoder late in the write cycle, so the
refill decision keeps its arithmetic as narrow as the pointers. A burst never
exceeds the room, which is at most HCACHE_DEPTH, so the uncached count takes
part only capped at HCACHE_DEPTH, and every compare and sum of the decision
is at most five bits wide. The burst, the smaller of the room and the unasked count,
equals the smaller of HCACHE_DEPTH minus the occupancy and uncached, less owed
and not below zero. The two are therefore compared before owed is taken off,
and the burst and the owed and pending counts after the add are formed for
both outcomes of the compare.

The cache RAMs forward a write to a read of the same address in the same
cycle. An operation read in the cycle in which the operation before it
writes the same queue therefore gets the new append word, and an operation
read in the cycle of a pick gets the pick's read pointer. The append word
and its copy are encoded and written to the RAM one cycle after the
operation, from a write stage, and a read of the staged address takes the
staged word, so the order seen by the operations and the pick is unchanged.
The chain table is read and written in the write cycle of an operation.

These rules keep two facts true. Owed never exceeds uncached, so a direct
append, which needs uncached at zero, never meets a busy chain, and a chain
always starts from an exact cache-tail. Room is left unrequested only while
every uncached descriptor has been requested, so a chain is started only for
room that a pick makes, by the pick's decision or by the operation written
beside the pick. Decisions stop while fewer than three chains are free,
which keeps a chain ready for every pick in flight.

An operation or a pick that reads an uncorrectable append word or copy is
stopped by the read flag in the cycle of the read data, as section 14.4
states. The scheduler's fatal flag is registered from these read flags, so
no decoder is in front of it, and the block enters the fatal state one cycle
later than for the other pointer errors: in the third cycle after the read.

After reset the scheduler sweeps every subscriber and clears the append
word, its copy and the read pointer of every class. The lengths need no
clearing. The block accepts no enqueue until the sweep has ended, after
NUM_SUBSCRIBERS cycles (512 when that is fewer, section 8.10), and the chain
tables of the scheduler and the store are reset.

When every cached length of a queue but the cache-tail has been picked and
uncached descriptors remain, the cache-tail entry is served only when its
chain has a read sent. The answers are held in a four-entry FIFO, and the
scheduler sets ``sch_dsc_refill_hold`` while it holds two or more, which
leaves room for the answers of the reads already issued.

8.9 Pipeline
------------

A decision takes four cycles, and a new one starts every slot, so two
decisions overlap. The stages are listed below, counted from the phase 0
cycle in which the decision's port is selected.

=====  =====  ===============================================================
Cycle  Phase  Work
=====  =====  ===============================================================
0      0      Port select. The group picks of every port and band are made
              beside the port round robin, from the band bits, and the
              numbers of the candidate and the alternate are registered.
1      1      Candidate check, or the alternate's when the candidate fails
              or at a turn hand-over.
              Both groups are decoded from their numbers. The
              port's pointer moves, the group's
              credit, count and margin (less the largest debit) are decided,
              and the heads and tails of the alternate's lists are read. The
              candidate's are taken from registers when it is the group of
              the decision one slot ahead, with the edit of this cycle
              applied.
2      0      List chosen, subscriber, queue and cache state read.
3      1      Subscriber and queue choice. Every class is worked out as if it
              were chosen and the class round robin selects one. State and
              list edit are written, and the decision record is registered.
=====  =====  ===============================================================

The port select starts from registers. The margin sign and the port members
of every group are held in flops (section 8.10), and each round-robin pointer
is held as the mask of the groups at or above it. The port members are
written in every cycle from the registered port field and mode, with the
1x100G mode already applied, so the port select reads no mode flop. They
follow a table write one cycle late, which no port select sees, because the
port field is written only in phase 0 and first read by the port select of
the next phase 0 (Electra-TM Interface Specification, section 5.4.8), and
the mode changes only while scheduling is stopped and drained. The margin
signs take the pick of cycle 1 as they are written. The sign after the debit
decided in cycle 3 is held in one flop with a mask of its group and is laid
over that group's sign for the port select of cycle 4 only, so the end of the
pick drives one flop rather than all 512. The check of cycle 5 reads the
group's own flop. The port select registers only the numbers of the candidate and
its alternate. The check of cycle 1 decodes both numbers (a bit per group,
and the mask of the groups above it) early in its cycle, in parallel with
the list and margin tests, and then chooses between the decodes. The list
level keeps the heads of both groups until cycle 2 chooses. At the end of
cycle 1 the two decodes of the group checked are registered, and so is the
picked mask that leaves the group picked in cycle 1 out of the alternate of
cycle 2. Each bit of that mask takes the term that enables the write of its
group's margin sign, so the end of the check reaches these flops through
the gates that it already drives for the signs. The mask is written in
every phase 1 cycle, so a check that picks nothing clears it. The count, credit and pointer moves that the check decides
are written in cycle 2 with the other group updates of that phase 0, and the
port select of cycle 2 sees them through forwarding. For the
pointers this forwarding is an overlay of the registered move on the pointer
flops, selected by the held decodes of the group checked in cycle 1.
A pick writes no group RAM. The cycles in which a late debit, a release and
a wake-up read and write the group state are given in section 8.10.

The port select of cycle 0 therefore runs from flops through the pointer
overlay, one search of each port and band, the port round robin and the
multiplexer of the group numbers, and ends at the candidate and alternate
registers. A search works on 32 blocks of 16 groups. Each block gives
whether it holds a request and the number of its first request, and the
pointer mask enters only as one bit a block (the block lies wholly at or
above the pointer) and as the requests of the one block in which the
pointer starts. The alternate comes from the same search, because leaving
out a group that is not the candidate changes no first request. When the
candidate is the group of the last pick, the alternate is the next request
after that group, wrapping, which the search finds from its block bits and
the picked group's own block. No 512-wide decode, no mode
flop and no single flop of the pick fans out inside it. The move flags of
each port are the only flops that reach every group in that cycle, because
they are decided at the end of a check and would put that end onto 512
flops. The late sign, decided at the end of a late debit, is held in one
flop for each block of 16 groups and set only in the block of the late
group, so each copy reaches 16 groups. Layout adds about 400 ps to these
paths over the synthesis estimate, because their nets span the flops of all
512 groups. The constraints therefore give the port select's registers of
cycle 0 a maximum delay of 2,100 ps in synthesis alone, 400 ps under the
clock period, so that the netlist keeps that time for the wires. Layout
times them at the clock. Synthesis of a design that holds the scheduler
fails when the constraint finds none of these registers.

The subscriber level of cycle 3 does not multiply. In cycle 2 the unit of
the decision's port is multiplied by every nibble value, so each quantum in
cycle 3 is the sum of two table entries. The margins, deficits and flight
sums of cycle 3 are formed as carry-save rows and one parallel-prefix add.
The cache operation written beside the pick is worked out both with and
without the pick's read pointer, and the pick selects one.

The group-level effect of the debit (margin, deficit, DRR pointer, and the
count of a spent decision) is decided in cycle 3 and written in cycle 4. The
group's weight, port and fresh flag are registered at the end of cycle 2,
so the quantum and whether the debit ends the turn settle early in cycle 3,
where the check of the next decision takes them for its turn hand-over. The
port select of cycle 4 takes the group's new margin sign and DRR pointer
from the registers of that update, and whether it owes rounds from one more
flop laid over its excess-band term with the same mask, so every pick sees
the same state as the discipline of section 8.4 states. The subscriber's class pointers and the queue's deficit and read
pointer are written in cycle 4 as well. The cache's own copy of the read
pointer is written in cycle 3, so the notice or answer written beside the pick
takes it. A pick of the same subscriber reads
them in that cycle through the write forwarding of the scheduler RAM
wrapper.

The alone test of an excess head compares the held head with the held tail
of the excess list (section 8.5), both registers. The debt test of an
excess class is the sign of its deficit as read. It adds the owing classes
to the requests of the excess round robin while a class is open, and the
alone test of a class is formed from the request vector beside the round
robin. Neither enters the deficit sums. The deficit of an excess class
served as the only candidate is registered after the debit, together with its
quantum, which the pick adds from its two halves once, after the class
choice. Its raise by whole quanta is made in the cycle of the late queue
write, because the next pick of the subscriber reads the word there through
the RAM wrapper's forwarding. The remainder of the debt by Q is restored two
quotient bits at a time, in four steps of 17 bits that each try Q, 2Q and 3Q
at once, and 3Q is added from Q in parallel with the negation of the
deficit. The
alone test of a group is an at-most-one tree over each port's excess-band
bits in cycle 0, beside the find-first of the candidates, gated by an OR
tree of the port's owed flags and by the excess pick of another group in the
check before (an OR tree of the port's excess-band bits under the picked
mask), and is registered per port for the late debit. The same tree, with
the committed band's, gives the port's idle pass, registered in cycle 0 and
applied in cycle 1.

The owed flag of every group is one more flop in the excess-band term of the
port select, and nothing else of the owed rounds enters cycle 0. The find-
first of each port also registers whether it wrapped past the last group.
The pick pass of a check is applied in the next phase 0 to the groups from
the pointer flops, which still hold the pointer that the port select read,
up to the held decode of the group picked. The count of every group is a
down counter in flops beside its flag.

Activations run beside the decisions. The cycles of each source, counted
from its event in cycle 0, are listed below. The filter column gives the
cycle of the filter's reads and, after the slash, the cycle in which it
combines them. A filter sees the membership as its combining cycle leaves
it.

==============  ==========  ==========  ==============================================
Source          Filter      Push        Event
==============  ==========  ==========  ==============================================
Notice          1 / 2       2           Length notice (either phase)
Release         1 / 2       3           Headroom return taken in phase 0, the result
                                        registered in 2
Sub wake-up     0 / 1       1           Wake-up taken in phase 0
Queue wake-up   none        1           Wake-up taken in phase 0
==============  ==========  ==========  ==============================================

A release is pushed in a phase 1 cycle, like the wake-ups, and in that cycle
the express queue takes a release ahead of a subscriber wake-up, and a
subscriber wake-up ahead of a queue wake-up. The service of the activations
and the write cycles of their appends are given below, with the service in
cycle P (phase 1).

=====  =====  ===============================================================
Cycle  Phase  Work
=====  =====  ===============================================================
P      1      The queue heads are chosen, both activations read their
              subscriber's state (each from its own copies), and the pick
              edit of P writes. The service is withheld when a link buffer
              is not written in P.
P + 1  0      The queues are popped for the activations served in P. Both
              appends read their old tails and write the head and tail
              banks and the non-empty flops, and the first append's toggles
              are written. The link writes are decided. The second's toggles
              enter the write stage, and its link is buffered when the first
              writes a link of the same kind.
P + 2  1      The second's toggles and the links decided in P + 1 are
              written. A buffered link is written in P + 3 unless the edit of
              P + 2 writes a link of its kind.
=====  =====  ===============================================================

Whether the service of P is withheld depends on the link writes of the edit
of P, which are known late in P. The queue heads and the reads of P are
therefore chosen as if it were served, and the queues are popped in P + 1
from a register of the outcome. The wake-up filters take the pick edit of
their push cycle, so the releases and wake-ups pushed in a phase 1 cycle
enter their queues in the next cycle from registers as well. The counts that
the pushes and holds check take both as made.

8.10 Group state
----------------

The port level holds in flops only the group bits that the port select and
the group check read in every slot. The wide state of a group is kept in
scheduler RAMs and read after the group has been chosen. The margin of
section 8.1 is not stored. It is formed where it is needed as
M = P_h - F - 16,765 n, where F is the sum of the debits of the group's
decisions in flight whose debit is known, and n is the number of picks of the
group whose debit is not yet known. The debit of a pick made in cycle 1 is applied in cycle 4, so n is
at most two and follows from the check's own registers, and a pick writes no
RAM. C_h is used only through its sign, which is kept as one flop per group.

Every RAM below is a scheduler RAM (``etm_sch_ram``) with one read port and
one write port.

=============  =====  ====  ======  ==========================================
RAM            Depth  Bits  Copies  Contents
=============  =====  ====  ======  ==========================================
group peak     512    26    1       P_h
group flight   512    22    2       F, unsigned (at most 128 x 16,765 bytes),
                                    one copy read by configuration returns
group deficit  512    26    1       D as stored
=============  =====  ====  ======  ==========================================

The flops kept for every group are listed below.

================  ====  ========================================================
Flop              Bits  Meaning
================  ====  ========================================================
margin sign       1     M below zero
room              1     M at or above 16,765, so one more pick leaves the group
                        peak-eligible
committed sign    1     C_h below zero
peak sign         1     P_h below zero, for the idle test of a guarded field
fresh             1     D reads as Q
owed              1     O above zero, the group owes rounds
owed count        8     O, rounds owed (at most 131)
port member       4     One bit per port, port 0 alone in 1x100G mode
picked            1     Picked by the check of the last phase 1, left out of
                        the alternate
held decode       2     Checked in the last phase 1, and above the group
                        checked, for the pointer moves
port              2     Port field of the group table
weight            8     Weight field of the group table
count             8     Decisions in flight
================  ====  ========================================================

The weight and the count stay in flops. The weight is read for the
candidate, the alternate and the late debit in one slot, which would take
three copies. The count is changed by a pick, a spent decision and a release
of three groups in one cycle, and the peak wake-up tests the count of every
group for zero.

Access cycles
~~~~~~~~~~~~~

The table below gives the cycle of every access. A decision's cycles are
counted as in section 8.9, with its group check in cycle 1 and its debit
applied in cycle 4. A release is counted from the cycle T in which its
headroom return is taken, a wake-up from the cycle W in which it is taken and
a clamp return from the table access S of its write.

=====================  ==================  ===============  ======  =====
RAM                    Access              Address          Cycle   Phase
=====================  ==================  ===============  ======  =====
group peak             late read           picked group     2       0
group peak             release write       released group   T + 2   0
group peak             peak wake-up write  woken group      W + 1   1
group peak             configuration       returned group   T + 1   1
                       write
group peak             clamp read          requested group  S       1
group peak             clamp write         requested group  S + 2   1
group flight           late read           picked group     2       0
group flight           release read        released group   T + 1   1
group flight           late write          picked group     4       0
group flight           release write       released group   T + 3   1
group flight copy      configuration read  returned group   T + 1   1
group flight copy      clamp read          requested group  S + 2   1
group deficit          late read           picked group     2       0
group deficit          late write          picked group     4       0
=====================  ==================  ===============  ======  =====

The flight copy takes the same writes as the flight RAM. Late reads and late
writes fall in phase 0 and check reads in phase 1, so no RAM takes two reads
or two writes in one cycle. Group wake-ups, like the
others, are taken only in phase 0, so W + 1 is a phase 1 cycle. Every read
address except the release's is a register. The release takes its group
from the in-flight table, which is read in T and gives the group in T + 1.

After reset the port level clears the peak and flight RAMs itself, one word
a cycle for 512 cycles. The sweep of section 8.8 is not used for them,
because it covers only NUM_SUBSCRIBERS words. The scheduler reports its
initialization done when both the sweep and the clear have ended. The
block's initialization takes longer (Electra-TM Interface Specification,
section 9), so the clear cannot be seen at the ports. The deficit RAMs are
not cleared, because every group is fresh after reset and a fresh deficit
is never read.

Every update except the wake-up sets the flops of its group at the end of
its own cycle, so the check of the next cycle and the port select of the
next slot see it, as the Electra-TM Interface Specification, section 5.4.8,
requires. The wake-up sets them one cycle later and is forwarded to the
check of that cycle. The updates are as follows.

1. Pick. The check of cycle 1 decides from flops alone: the margin sign and
   the committed sign give the band. A pick sets the group's margin sign to the inverse of its
   room flag. Room is then out of date for that group until cycle 4, and the
   only check in that time that can pick the group again is the one of
   cycle 3, which uses the late read instead (repeat pick below). The
   alternate is never the group picked one slot ahead, so its room flag is
   always current.
2. Late debit. The late read of cycle 2 fetches P_h, F and D of the picked
   group. In cycle 3 the margin sign after the debit is formed for the debit
   of every class and for both cases of a pick of the same group in cycle 3,
   and the subscriber level's class selects one (section 8.9). The port
   select of cycle 4 takes it from a register laid over the group's flop. In
   cycle 4 F is raised by the
   debit of a moved decision, D of an excess pick is written, and the margin
   sign and room of the group are set. n then counts the
   pick of cycle 3 when it named the group. A spent decision leaves F as it
   is. The check of cycle 3 that picks the same group again is known in
   cycle 3 (late same), and when the debit rotates, one flop set in cycle 4
   holds that the next late debit is a repeat pick. The rotation test of
   that pick, in its own cycle 3, is gated by the flop, so it leaves the DRR
   pointer. A pick of an alone group
   (below) carries a flop from cycle 1 to cycle 3, which forces the
   rotation and makes the late write of cycle 4 set the fresh flag.
3. Owed rounds. In cycle 3 a second test per class gives whether the debit
   leaves D at or below -Q, so that the turn owes rounds (for a repeat pick,
   at or below zero). A debit of zero is charged as one byte in these tests.
   The subscriber level's class selects the test into one flop, which the
   port select of cycle 4 lays over the group's excess-band term and its
   port's alone test with the late sign's mask, so the end of cycle 3 drives
   no flag of the 512 groups. The group's count is read in cycle 3 as well. In
   cycle 4 a restoring division of the debt by Q, 15 bits wide with seven
   quotient bits, gives the quanta owed, and Q less the remainder is the D
   written. The
   count is written with the pick pass of cycle 4 applied first and the
   quanta owed added, and the group's owed flag is written with it. Passes
   lower the counts of every group they reach, a pick pass in phase 0 and an
   idle pass in phase 1, and clear the flag of a count that reaches zero. The
   idle pass of a port is registered in cycle 0 from the normal-band trees
   and from the pick flags of the check before.
4. Release. The flight sum of the group is read in T + 1. In T + 2 P_h is
   written, and the margin sign, room, committed sign and peak sign are set
   from the new P_h, F less the release's debit, and n of one when the check
   of T + 1 picked the group. The count falls in T + 2 as well. F less the
   debit is written in T + 3.
5. Wake-up. The node, kind and headroom of a group wake-up taken in W are
   registered at the end of W, together with whether a group write is
   pending and the group of a release or configuration return applied in W.
   The wake-up is applied in W + 1 from these registers, so the wake-up
   inputs end at flops. A peak wake-up is applied only to a group with
   nothing in flight (F and n are zero). The count flops of W + 1 already
   hold the picks, spent decisions and releases of W, so the test is a count
   of zero at the registered node. In W + 1 the margin sign, room and peak
   sign are set from the new P_h alone, and P_h is written. A committed
   wake-up sets the committed sign in W + 1 and writes no RAM. A group
   wake-up of either kind is dropped when a release or a configuration
   return of its group was applied in W, and the flags keep the return's
   values (Electra-TM Interface Specification, section 5.4.8). The check of
   W + 1 sees the wake-up through the wake-up to check path (Forwarding
   below). A pick of the woken group in W + 1 writes its margin sign over
   the wake-up's. Beside an applied peak wake-up, a late debit of the group
   in W can only be of a spent decision, and its flags are overwritten by
   the wake-up's in W + 1.
6. Fresh flag. The flag is set in every phase 1 cycle in which both normal
   lists of the group are empty, and by the late write of an alone pick in
   cycle 4. It is cleared by the late write of any other moved excess pick
   in cycle 4 (Electra-TM Interface Specification, section 5.4.3). The
   stored D is read only while the flag is clear. When the edit of cycle 3
   empties both lists, the late write of cycle 4 still writes D and clears
   the flag, and the flag is set again in cycle 5.
7. Configuration return. P_h is written in T + 1 on the write port of the
   peak wake-up, which is free because the wheel's group wake-up is not
   taken in T. The flight copy is read in T + 1. In T + 2 the margin sign,
   room, committed sign and peak sign are set as for a release without a
   debit or a count, with n of one when the check of T + 1 picked the
   group. A late debit of the group in T + 2 takes the change of P_h since
   its late read into its margin, in the place of a release's, and its
   flags win, because the return's F and n miss that pick. The flags of
   a configuration return are dropped when the release return taken in the
   same cycle T is of the same group, whose P_h write in T + 2 then follows.

8. Clamp return. In every phase 1 cycle the group peak RAM is read at the
   group of the table request, on the port that the late read leaves free.
   A GROUP_CFG write that the access accepts takes the lower of that P_h and
   B as a configuration return of the group in S + 1, and it goes the way of
   item 7. The wheel's group wake-up is not taken in S + 1, whether the write
   is accepted or not, because the refusal is known too late for the ready
   output. A release written in S + 1 takes the place of the read P_h, and a
   peak wake-up written in the read cycle is returned by the RAM wrapper. The
   committed sign of the return is the group's committed sign, after a
   release of S + 1, ORed with the zero committed flag. While the write is
   pending, the group part of every headroom return is lowered to B in the
   release's first stage. A group wake-up keeps its signs, because B is above
   zero, and only its room flag and its P_h write in W + 1 take B. Whether
   the pending write is of the woken group is decided in W + 1 from the
   registered node and the pending flag registered in W.

The late debit keeps its product and the sign outcomes per class in cycle 3,
because a fresh deficit reads as Q in the rotation test and the port select
of cycle 4 must see the new sign and owed flag (Electra-TM Interface
Specification, section 5.4.3), which leaves no cycle for a pipeline stage.

Forwarding
~~~~~~~~~~

The scheduler RAM wrapper returns the data of a write made in the read
cycle. This covers back-to-back picks of one group (late write of cycle 4
and late read of the next decision's cycle 2), a release and a late read of
one group in T + 2, and two releases of one group in consecutive slots. The short recurrences that
cross a cycle are forwarded by the paths below.

=====================  ============================  ===============================
Path                   In flight                     Compare and select
=====================  ============================  ===============================
repeat pick            Pick of cycle 1 whose debit   In cycle 3, check group against
                       is applied in cycle 4         picked group. The sign after
                                                     the pick is taken from the
                                                     late read as M less 16,765
                                                     instead of from room.
release to late        Flight write of a release     In cycle 3, release group of
                       in T + 3, after the late      T + 3 against picked group.
                       read of T + 2                 The release's write data
                                                     replaces the F read.
release on late group  Late write of F in T + 2,     In T + 2, late group against
                       after the release read of     released group. The late's
                       T + 1                         write data replaces the F read
                                                     for the release's own write,
                                                     and one M is formed by the
                                                     late debit with the new P_h
                                                     and the release's debit.
pass on raise          Pick pass of a check and the  In cycle 4, the passed mask at
                       late write of the owed count  the late group. The count read
                       of the same group in the      in cycle 3 is lowered before
                       next phase 0                  the quanta owed are added.
wake-up to check       Flags of a group wake-up      In W + 1, candidate and
                       taken in W, written at the    alternate against the
                       end of W + 1                  registered node. The flags
                                                     of an applied wake-up
                                                     replace the flops of its
                                                     group, margin sign and room
                                                     for a peak wake-up and the
                                                     committed sign for a
                                                     committed one.
=====================  ============================  ===============================

In the repeat pick M is formed from the late read with the release to late
path applied, and with n of one for the pick of cycle 1. The late write of
cycle 4 holds F without a release of the same cycle, and the release's own
write in T + 3 holds both, so every reader in between takes the release to
late path. The pass on raise is the rule of the Electra-TM Interface
Specification, section 5.4.3, that a pass is applied before an update of
the same cycle. A peak wake-up and a release
of one group in one cycle do not meet, because the wake-up is dropped, and a
peak wake-up never meets a late read of its group, because a group with a
pick in flight is not idle.

9. Descriptor store
===================

9.1 RAMs
--------

The store holds four RAMs of NUM_DESCRIPTORS entries. Every descriptor has
its data in the data RAM and its link in two copies, which are written
together at every link. Fetch reads the fetch copy for the next head, and
refill chains read the refill copy, so neither waits for the other. The fetch
never uses the successor length, so its copy holds the successor only. Free
descriptor numbers are kept in an index FIFO RAM. All four RAMs are protected
(section 14). Each RAM leaves one read per slot unused at line rate for its
scrubber.

The scrubber, which comes with the memory protection, reads only words
written since reset: the data RAM and both link copies below the fresh
counter, and the free-list FIFO between its pointers. At allocation a null
link is written into both link copies, so the link of a queue tail holds
valid check bits. A link request is registered at the store's port, because it
follows the queue table's check of the fetched successor, and is written to
both copies one cycle later. A fetch of the staged descriptor takes the
staged successor, so a fetch sees a link from the cycle after its request.
The refill copy needs no such path, because a chain reads a link no earlier
than the fourth cycle after its request (the length notice follows the link
by one cycle and the refill request follows the notice). That is the second write of the slot on the link copies,
so a scrub write-back waits for a slot without an allocation.

=====================  ============================  =============================
RAM                    Entry                         Use
=====================  ============================  =============================
Data                   Handle, length, color         Written at allocation, read
                                                     by fetch
Free-list FIFO         Descriptor number             Pushed at release, popped at
                                                     allocation
Link, fetch copy       Successor                     Written at link, read by fetch
Link, refill copy      Successor, successor length   Written at link, read by
                                                     refill chains
=====================  ============================  =============================

9.2 Free list
-------------

After reset every descriptor is free. Numbers that have never been used come
from a counter, so the free list itself needs no initialization. The
protected RAMs still clear themselves to the zero code word after reset
(section 14.3). A released
descriptor is pushed into the index FIFO, which is as deep as the pool, so a
release is never held back. The index FIFO is read into a four-entry prefetch
FIFO while that has room, and the free output takes the prefetch FIFO first
and a fresh number only while the prefetch FIFO is empty. Because the list is
a FIFO, a descriptor released in one slot is handed out again only after
every number released before it.

The free output holds its number until admission pops it with ``adm_alloc``
and is reloaded in the same cycle, so pops can follow on consecutive cycles.
A released descriptor with nothing queued ahead of it is offered from the
fourth cycle after its release. The free output is therefore low only while
every descriptor is allocated or was released in the last three cycles,
whatever the enqueue, fetch and refill load.

9.3 Refill chains
-----------------

The store has eight refill chains. Each holds a queue, a position (the
descriptor whose link it reads next), a flag that the position is known and
a count of reads to issue. A start request sets the queue, the position and
the count, and an added request raises the count. A chain is ready when its
count is above zero and its position is known. The store issues at most one
refill read per slot, in the refill cycle of its own slot phase, and picks
the chain round robin among the ready ones. The other cycle of the slot is
the scrubber's.

The request is registered at the store's port before any decode, because it
arrives late through the top's gate and every store input carries hold
buffers for the length of the store's clock tree. The chain table takes a
request one cycle after it arrives, and every reader of the table in that
cycle uses the table with the registered request applied.

The chain of a read is chosen in the cycle before its refill cycle, so the
round robin does not lead the RAM address, the stale-read flag of the
protected RAM or the chain counts. The choice sees the chains as the refill
cycle will: the link on the RAM output is counted in. The request of the
choice cycle is still in its port register, so the round robin is formed
over the chains without it, and the choice keeps for every chain whether a
request of that chain would come first. In the refill cycle the registered
request only selects its own entry. The choice is therefore the one a round
robin in the refill cycle would make, and no read moves by a cycle.

A read issued in cycle r leaves the link entry on the RAM output in cycle
r + 1, where it becomes the chain's position, so the chain is ready again in
cycle r + 2, the next slot. A chain therefore issues a read on every slot
from its own previous answer, and no queue waits for the answers of another.
The answer (queue, the descriptor read, successor, length) leaves in cycle
r + 2 and the sent notice in cycle r + 1. Eight chains cover the refill round
trip of five slots with room to spare.

The refill copy is protected, and its read data are valid only in cycle
r + 1, because a scrub read in that cycle replaces them. The position and the
answer are therefore both taken in cycle r + 1. When the link is
uncorrectable, the chain's position stays unknown, no answer leaves and the
store raises its fatal flag, so the chain never follows the bad successor.
The flag comes too late for the choice made in cycle r + 1, which may take
that chain again. Its read in cycle r + 2 is then dropped, and no other
chain is read in that slot.

While ``sch_dsc_refill_hold`` is set, no read is issued, and the choice is
made again for the next slot. Chains keep their state through a hold, and a
reset clears every chain, together with the scheduler's chain table.

10. Dequeue and port arbiter
============================

Each port has a priority and a normal staging FIFO, sized by the credits. The
arbiter presents at most one descriptor per slot. It chooses a port with a
staged priority descriptor first, round robin among such ports, and otherwise
round robin among the rest. A port takes part only when it is not paused and
its byte budget is at or above zero, and it offers its priority FIFO first.
A presented descriptor stays on the stream until its handshake. The byte
budget of each port is refilled every cycle by the port rate (8.8 fixed point
bytes per cycle), capped at the port burst and debited by the decision's
debit in the handshake cycle. In 1x100G mode only port 0 is used.

Every cycle the arbiter also sends the scheduler each port's budget ahead,
the budget refilled for 16 more cycles and capped at the burst, in whole
bytes. The scheduler adds the debit of each normal decision to its port's
in-flight sum one cycle after the pick, takes the debit of each normal
release off it, and compares the two in a register that the port select
reads. Without this check a paused port could collect a full set of normal
credits of jumbo frames, whose debits in flight hold a subscriber's headroom
away from its priority queue long after the pause ends.

11. Statistics
==============
Four counter banks hold the counters: sent and dropped per queue, sent and
dropped per subscriber. An entry is 128 bits, the 64-bit packet count below
the 64-bit byte count, so a read or clear always sees both counts of one
node together. The banks are listed below.

===========  ==========================  ==================  ===============
Bank         Entries                     Updated by          Table
===========  ==========================  ==================  ===============
Queue sent   NUM_SUBSCRIBERS x QUEUES    release record      6 QUEUE_STATS
Sub sent     NUM_SUBSCRIBERS             release record      7 SUB_STATS
Queue drop   NUM_SUBSCRIBERS x QUEUES    drop report         8 QUEUE_DROPS
Sub drop     NUM_SUBSCRIBERS             drop report         9 SUB_DROPS
===========  ==========================  ==================  ===============

Each bank is one RAM behind the RAM wrapper and runs a five-stage
read-modify-write. An operation enters in stage 0, where the RAM is read,
adds to the low 32 bits of both counts in stage 1, adds the carries to the
high 32 bits in stage 2 and writes the entry in stage 3. Stage 4 holds the
value written. Releases and drops update different banks, each at most once
per slot, so traffic uses one read and one write of a bank per slot, and the
other read and write of the slot are left to software.

An operation reads the RAM before the three operations ahead of it have
written it. Stage 1 therefore takes the entry from stage 3 or 4, or the low
halves from stage 2, when they hold the same node, the newest first. When the
match is in stage 2, its high halves are taken one cycle later from stage 3.
Updates of one node on consecutive slots are applied in order with no stall.
Every stage holds the value its operation writes, which is zero for a
read-and-clear, and the value a command returns is kept in a register of its
own that is never forwarded.

Release and drop reports are registered once in the unit and enter their
banks the next cycle. A table command enters its bank in a cycle without a
traffic update, which is the first or the second cycle after the command is
taken, because updates come at most once per slot. A read writes the entry
back unchanged, and a read-and-clear writes zero and returns the value it
replaced. Every update is therefore either ahead of the clear in the
pipeline, and in the value returned, or behind it, and in the cleared
counter. An update that reaches the unit in the cycle in which the command
is taken, or earlier, is in the value returned. The result leaves five or
six cycles after the command is taken.

After reset an initialization sweep writes zero to every entry, one entry
per cycle over NUM_SUBSCRIBERS x QUEUES_PER_SUBSCRIBER cycles, and the
unit's init-done joins those of the other units. Counters wrap at 2^64.

12. Latency budget
==================

The latency target is 32 cycles from the enqueue handshake of a priority
packet on an idle port to its dequeue handshake. The budget is divided as
follows.

=================================================  ======
Step                                               Cycles
=================================================  ======
Enqueue handshake to length notice (adm, qtb)      6
Length notice to decision (sch)                    14
Decision to fetched record (qtb, dsc)              6
Fetched record to dequeue handshake (deq)          4
Margin                                             2
=================================================  ======

Priority work takes precedence in port select, in the dequeue arbiter and in
the list engine, so a busy port adds no round-robin turn to this path. The
activation filter reads the notice's subscriber in the cycle between the
notice and its activation, so it adds no cycle to the step from notice to
decision.

The head-length cache must hold enough lengths for a queue picked on every
slot to be picked again before its first refill is back. The time from a
pick to the first pick that can use the length refilled for it is given
below, with the cycle of the pick as 0.

=================================================  ======
Step                                               Cycle
=================================================  ======
Pick decides in phase 1                            0
Refill decision, chain pending                     0 to 1
Request on the interface                           2 to 3
Chain ready in the store                           3 to 4
Refill read issued (refill cycle of the slot)      3 to 5
Answer at the scheduler                            5 to 7
Answer written into the cache (a notice goes       6 to 9
first)
Next phase 0 read of the pick                      7 to 9
Pick decides with the refilled length              8 to 10
=================================================  ======

The refill decision is made beside the pick when an operation of the same
queue is written in that cycle, and otherwise one cycle later. A phase 0
read sees a write of the same cycle, so the later steps meet again at the
next phase 0 read. The budget is ten cycles (five slots) when the read is
issued in the first refill cycle after the chain is ready. A queue picked on every slot from a full cache uses six lengths
in that time, so HCACHE_DEPTH is eight. The two spare lengths cover two slots
of round-robin wait among chains.

13. RAM port budget
===================

Every RAM has one read port and one write port, two reads and two writes per
slot. No RAM has a second write port. The list heads and tails are the only
state split into two banks by writer, with a bank flop per word that names
the bank holding it (section 8.5). The port use at line rate is given below
as reads and writes per slot.

==========================  =========================  ======  ======
RAM                         Clients                    Reads   Writes
==========================  =========================  ======  ======
dsc data                    fetch, allocation          1       1
dsc free-list FIFO          allocation, release        1       1
dsc link fetch copy         fetch, link                1       1
dsc link refill copy        refill chain, link         1       1
qtb depth                   enqueue, dequeue           2       2
qtb head                    dequeue                    1       2
qtb tail                    enqueue                    1       1
sch cache append            pipeline (2)               2       2
sch cache append copy       pick, pipeline (2)         1       2
sch cache read pointer      pipeline (2), pick         2       1
sch cache lengths (x8)      pick, pipeline (2)         1       2
sch cache arrivals          pipeline (2), notice       2       1
sch cache arrival copy      activation, notice         1       1
sch cache arrival copy,     release filter, notice     1       1
release
sch cache arrival copy,     second activation, notice  1       1
second
sch list link (x3)          pick, edit, appends        1       2
sch list predecessor (x2)   pick, edit, appends        1       2
sch list head (x3)          check, edit, first append  1       2
sch list head, second (x3)  check, second append       1       1
sch list tail (x3)          check, first append,       2       2
                            edit
sch list tail copy (x3)     second append, edit,       1       2
                            first append
sch list tail, second (x3)  check, first append,       2       1
                            second append
sch list tail, second       second append              1       1
copy (x3)
sch append toggles          pick, activation, appends  2       2
sch append toggles,         notice filter, appends     1       2
notice
sch append toggles,         release and wake-up        2       2
source                      filters, appends
sch append toggles,         second activation,         1       2
second                      appends
sch removal toggles         pick, activation, edit     2       1
sch removal toggles,        notice filter, edit        1       1
notice
sch removal toggles,        release and wake-up        2       1
source                      filters, edit
sch removal toggles,        second activation, edit    1       1
second
sch filter prio enable      notice filter, table       1       1
sch sub config              pick, activation, table    2       1
sch sub flight              pick, release              2       2
sch sub flight copy         pick, activation, release  2       2
sch sub headroom (x2)       pick, release, wake-up,    2       2
                            configuration
sch sub headroom copy (x2)  activation, wake-up,       2       2
                            release
sch sub deficit             pick                       1       1
sch sub pointers            pick                       1       1
sch sub departures          pick, activation           2       1
sch sub departures copy     release filter, pick       1       1
sch sub departures copy,    second activation, pick    1       1
second
sch sub group copy          second activation, table   1       1
sch sub headroom copy,      second activation,         1       2
second (x2)                 wake-up, release
sch sub flight copy,        second activation, pick,   1       2
second                      release
sch sub prio enable (x2)    release, wake-ups, table   2       1
sch queue pick              pick                       1       1
sch queue flight            pick, release              2       2
sch queue flight copy       wake-up, release, pick     1       2
sch queue headroom (x2)     pick, release, wake-up,    2       2
                            configuration
sch queue weight            pick, table                2       1
sch flight entries          return, pick               1       1
sch group peak              late debit, clamp,         2       2
                            release, wake-up,
                            configuration
sch group flight            late debit, release        2       2
sch group flight copy       configuration, clamp,      1       2
                            late debit, release
sch group deficit           late debit                 1       1
sts counters (x4)           traffic, table command     1       1
tok bucket state (x3)       lane operations            2       2
tok configuration (x3)      lane operations, table     2       1
cfg queue shadow            table command              1       1
cfg sub shadow              table command              1       1
cfg group shadow            table command              1       1
==========================  =========================  ======  ======

The list engine uses its subscriber RAMs in the cycles below, for the slot
whose activations are served in phase 1 cycle P. The phase 1 columns are the
edit's cycle P, and the phase 0 columns are P + 1. The second append writes
the append toggles from its write stage in P + 2, which is the phase 1 cycle
of the next slot. The link writes are given in the cycle in which they are
decided and are made one cycle later, and the buffered link write of section
8.5 takes a write cycle of its RAM that nothing else uses. The head and tail
RAMs are read and written in the cycles given in section 8.5.

=========================  ======================  ====================  ======================  ==================================
RAM                        Read, phase 0           Read, phase 1         Write, phase 0          Write, phase 1
=========================  ======================  ====================  ======================  ==================================
sch list link (x3)         head read of the pick   none                  first append, second    pick edit (rotation, move,
                                                                         append when the first   unlink), or the buffered write
                                                                         writes none, or the     when the edit writes none
                                                                         buffered write
sch list predecessor (x2)  head read of the pick   none                  as the link             as the link
sch append toggles         head read of the pick   first activation      first append            second append of the slot before
sch append toggles,        notice filter           notice filter         as the list copy        as the list copy
notice
sch append toggles,        wake-up filter          release filter        as the list copy        as the list copy
source
sch append toggles,        none                    second activation     as the list copy        as the list copy
second
sch removal toggles        head read of the pick   first activation      none                    pick edit (removal, move,
                                                                                                 unlink)
(and its three copies)     (copies as above)       (copies as above)
sch sub deficit            head read of the pick   none                  none                    subscriber level of a normal
                                                                                                 decision
=========================  ======================  ====================  ======================  ==================================

The port level reads and writes its group RAMs in the cycles given in
section 8.10.

The notice filter reads in the cycle after the notice, in either phase, and
at most once a slot, because notices arrive at most once a slot. The
initialization sweep writes every one of these RAMs in every cycle while no
activation or decision runs.

A counter bank takes one traffic update per slot and a table command in a
spare cycle, so software uses the second read and write only now and then.
Every store RAM keeps one read per slot for the scrubber. A token lane
issues one operation in every cycle, a release, an evaluation, a table
operation or a refresh, and each reads the bucket state and the
configuration of its node. The bucket state is written by a release and, in
the other cycle of the slot, by a configuration write or by a refresh that
refills a node untouched for 2^30 cycles. The unprotected scheduler RAMs
use the second read where it is listed. The queue depth RAM is read and
written by an enqueue and by a dequeue in every slot when both arrive at
their highest rate. Section 14.2 gives how the protected tables without a
spare read are scrubbed.
A shadow RAM sees table commands alone, and its scrubber takes the free
reads.

14. Memory protection
=====================

14.1 Protected RAM wrappers
---------------------------

Every protected table uses ``etm_ecc_ram`` in place of ``etm_ram``. Its
ports are those of ``etm_ram`` with the same one-cycle read, plus the error
flags of the read, a scrub enable from the owner, the error events, the
counter clear, the status bus and an init-done flag. Every protected table
therefore uses the same parts: an encoder on the write port, a decoder on
the read data, a write-back register, a scrubber and the error counters of
``etm_ecc_table``. The counters take up to one error per RAM in a cycle,
because the class banks of the append word are read together and count as
one table.

The wrapper has the options given below. Without any of them it reports
its errors as events and leaves the counters to its owner.

============  ==============================  ==========================================
Option        Used by                         Effect
============  ==============================  ==========================================
CLEAR         Store, queue table, shadow      Clear sweep after reset (section 14.3),
              tables                          init-done low until it ends
COUNTERS      Store, queue table, shadow      The table's counters and status bus kept
              tables                          in the wrapper, for a table of one RAM
FORWARD       Append word and its copy        Owner view of ``etm_sch_ram``
REPAIR        Token lanes                     Uncorrectable owner read replaced by the
                                              owner's word, on the read data and in the
                                              RAM
URGENT_AFTER  Append word                     Scrubber asks the owner for a free read
                                              after that many cycles without one
WRITE_STAGE   Append word and its copy        Owner word registered, then encoded and
                                              written a cycle later
============  ==============================  ==========================================

The token lanes and the scheduler's head-length cache need no clear sweep,
because they already write every word after reset, and they feed the events
of their RAMs to an ``etm_ecc_table`` of their own. With FORWARD the wrapper
behaves as ``etm_sch_ram`` towards its owner: a write is forwarded to a read
of the same address in the same cycle, and the read data hold until the
next owner read although scrub reads pass through the RAM output register in
between. WRITE_STAGE needs FORWARD, because an owner read of the staged
address takes the word from the stage. The append word and its copy use it,
so the encoder is not behind the update of an operation.

The code is an extended Hamming code (SECDED). A word of W data bits carries
C check bits, with 2^C at least W + C + 1, and one overall parity bit. The
stored word is {overall parity, check bits, data}, so the data bits are kept
as they are. Data bit k takes the k-th Hamming position that is not a power
of two, and check bit i is the parity of the data bits whose position has
bit i set. The code widths of the protected tables are given below.

====================  ==========  ==========  ==========
Table                 Data bits   Check bits  Code bits
====================  ==========  ==========  ==========
Store data            48          6           55
Free-list FIFO        16          5           22
Link, fetch copy      16          5           22
Link, refill copy     30          6           37
Queue depth           17          5           23
Queue head, tail      16          5           22
Bucket state          100         7           108
Bucket configuration  88          7           96
Append word and copy  37          6           44
Shadow entry          64          7           72
====================  ==========  ==========  ==========

The decoder forms the syndrome and the overall parity in the cycle of the read
data. Odd parity with a syndrome that names a position is a single error,
which is corrected on the read data. Even parity with a nonzero syndrome, or
odd parity with a syndrome past the last position, is uncorrectable and the
data are passed on as stored. The decoder adds about six XOR levels and a
compare to the read data path, and the encoder about six XOR levels to the
write path. The synthesis estimate at the default build leaves 12 ps of the
2.5 ns clock in the store, whose latest path runs from the data RAM read
through the decoder to the fetch data-error output, and 7 ps in the queue
table, whose latest path runs from the depth RAM read to the head RAM write
data. The
token engine meets the clock with 39 ps in the same estimate, with its latest
path in the wake-up multipliers. The append word and its copy are written
from a write stage, and the head-length cache registers its fatal flag from
the read flags, so the decoder of the append word leads only the refill
decision of a notice or answer (section 8.8). In the synthesis of etm_sch at
the default build (``make synth-one SYNTH_ONE_TOP=etm_sch
SYNTH_ONE_BUILD=default``), at ideal clocks, the 40 latest endpoints of the
cache all lie in its chain table, with slacks from -271 ps to -175 ps, and
none of their paths starts at the append RAM. They start at the round robin
of the refill requests and at the pick. The scheduler's worst path does not
pass through the protected RAMs. The
wrapper encodes the owner's data and the write-back word apart, so a late
owner write enable only selects between two code words.

14.2 Write-back and scrubbing
-----------------------------

A corrected word, found by an owner read or by the scrubber, is loaded into a
one-word write-back register and written in the next cycle in which the owner
does not write the RAM. An owner write to the same address cancels it. An owner write
of the address in the cycle in which the read data arrive also stops the
correction from being loaded, because that word is stale. A correction
that finds the register busy is dropped, and the scrubber finds that word
again on its next pass. A read that meets a write of its address in the same
cycle returns the old word, which is being replaced, so it reports no error
and is not written back. With REPAIR a read that meets the write-back of its
own word returns the written word, so a replaced word never reaches the
owner.

In the token lanes the write-back takes a cycle in which the bucket-state
RAM has no owner write. A release writes in at most one cycle of a slot, and
the sequencer issues configuration writes one at a time, at most one in
eleven cycles, so the write-back waits at most until the end of such a
write. A run of refresh writes, which follows 2^30 cycles without
traffic, can hold it longer. A refresh of the corrected node itself writes
the corrected word and cancels the write-back.

The scrubber walks the addresses in order and issues a read in every cycle in
which the owner does not read and its scrub enable is set. The refill chains
read the refill link copy only in the read cycle of their slot, so they
enable its scrubber in the other cycle alone. The store and queue table
owners hold the enable high, because an owner read always takes the port and
each table leaves one read per slot free at line rate, except the queue
depth RAM, which is read by enqueues and dequeues in both phases.

The queue table counts the cycles in which the depth RAM has an owner read.
After 65,530 such cycles in a row it pulses ``qtb_adm_hold`` and restarts the
count. Admission then holds enqueue TREADY low until three cycles have
passed without a handshake, so two handshakes around the pulse are at least
four cycles apart. An admitted enqueue reaches the depth RAM three or four
cycles after its handshake, so the phase 0 cycle after the last one before
the gap has no read, at most six cycles after the pulse, and the scrubber
reads at least once in 65,536 cycles. The cycle after a read-free cycle has
no owner write, because every depth write follows its read by one cycle, so
a waiting correction is written by the next such cycle at the latest. The
gap costs one handshake in 32,768 slots while an admitted enqueue and a
decision fill every slot, which line rate reaches only with packets of 42
bytes or less, and nothing at any lower load. The gap is kept rare for that
cost alone. A gap after 4,090 busy cycles would cost one handshake in 2,048
slots and shorten the depth table's pass under that load from 4,294,967,296
to 268,435,456 cycles (10.7 s to 0.67 s at the default build).

The token lanes have no spare read, since a lane issues an operation in every
cycle. The refresh sweep reads the state and configuration of every node in
turn and is the scrubber of both RAMs, so the wrappers' own scrubbers are
left disabled. A sweep operation is issued at least once in 16 cycles: after
15 cycles without one, evaluations and table operations wait, except a table
operation that has waited 24 cycles. A release can take every second cycle,
so the sweep moves on at least once in 20 cycles.

The append RAM of a class is read by a notice or an answer of that class,
and at line rate these can take both cycles of every slot. Its scrubber
raises ``scrub_hold`` after 4,096 cycles without a read, which holds the
answers of the head-length cache (section 8.8) until the scrubber reads.
Notices come at most once per slot, so the read follows within three
cycles. The hold costs at most three answer cycles in 4,099 on a class that
is read in every cycle, and none otherwise. The copy of the append word is
read by the pick in phase 0 only and is scrubbed in phase 1. The pass times
are given in the Electra-TM Interface Specification.

14.3 Initialization
-------------------

After reset each wrapper with CLEAR writes the zero code word, which is all
zeros, to every address, one per cycle, and raises its own init-done. The
owners take no traffic until then. The sweep replaces the depth
initialization of the queue table and gives every word of the store a valid
code, so neither the scrubber nor a read of a never-written link word (the
tail's own link) can report an error on power-up contents. Initialization
takes the larger of NUM_DESCRIPTORS and NUM_QUEUES cycles.

The token lanes and the scheduler write their initial words through the
encoder in their own sweeps and keep the scrub enable of their wrappers low
until then.

14.4 Error handling
-------------------

The owners act on the read flags as given below.

======================  ===================================  ================================
Read                    Uncorrectable error used when        Action
======================  ===================================  ================================
Store data at fetch     Always                               Data-error flag in the fetched
                                                             record, TUSER at release
Free list to prefetch   Always                               Fatal, number not pushed
Fetch link at fetch     The queue has a successor            Fatal, head not written
Refill link at a chain  Always                               Fatal, answer dropped, chain
read                                                         stopped
Queue depth             Always (a forwarded depth reports    Fatal
                        nothing)
Queue head at dequeue   Not replaced by the forwarded        Fatal
                        successor
Queue tail at enqueue   The queue is not empty               Fatal, link not written
Bucket state at a lane  Always                               Both buckets at TOKEN_LOWEST,
operation                                                    stamped with the operation's
                                                             time, written back
Configuration at a      Always                               Closed configuration, written
lane operation                                               back
Append word at a        Always                               Fatal
notice or answer
Append copy at a pick   Always                               Fatal
Shadow word at a        Always                               Commit ends without a write,
commit                                                       SHD_STATUS.ERROR set
Shadow word at a table  Always                               Result ECC_ERROR, word returned
read                                                         as stored
======================  ===================================  ================================

The fatal flags of the store, the queue table and the head-length cache set a
sticky flag in ``etm_top``. From the next cycle enqueue TREADY is held low,
no new dequeue transfer is presented and the store takes no refill request,
and the flag holds until reset. An
uncorrectable word found by the scrubber alone is counted but not fatal,
because an idle entry may never be read again.

A bucket or configuration word is not a pointer, so its loss is kept to its
node. Both buckets of a lost word are set to the constant TOKEN_LOWEST,
-335,300 bytes, the lowest value a bucket reaches in operation. A node has
at most the 20 decisions of its port's credits in flight, and each debits
at most 16,765 bytes. Every pick leaves the node's bucket, less its debits
in flight, at or above zero, and a configuration write caps a bucket at a
burst of at least 256 bytes, so no bucket falls below -20 x 16,765 bytes.
The replacement therefore never gives the node tokens it did not have, and
its peak bound of section 5.3 of the Electra-TM Interface Specification
holds across the error. The node refills from the operation's time at its
configured rate, so its next decision comes at most 335,300 bytes plus one
burst at its peak rate later than without the error.

A table read or a refresh that replaces a word also retimes the node's
wheel entries as a configuration write does (section 7.2). A pending
entry was computed from the lost word, and a trusted one would otherwise
wake a node in debt with headroom 0. A release or an evaluation that
replaces a word sends its own request for the node.

The closed configuration has zero rates, parked reciprocals and the
smallest bursts, because the configured rates are lost. The replacement
gives no configuration return, so the closed codes reach the scheduler's
headroom at the node's next release. A closed configuration found by a
table read, a refresh or an evaluation therefore leaves the node the
decisions that its headroom in the scheduler still allows. Its first
release returns a bucket below zero, and from then on the node takes no
decision until software writes its configuration again. The write follows
the usual rule of section 6 with the closed codes as the old ones.
Both replacements are written back, so the error is counted once. A
configuration error closes every node below it, so a group error stops its
subscribers.

The token engine reports its errors only through the status bus of each
table, which holds the first captured address. The configuration unit
therefore clears the capture of tables 8, 10 and 12 in every cycle in which
the bus shows one, so each error appears on the bus once, one cycle after it
is found, with its node. The unit keeps the counters and captured address of
these tables itself from that stream (``etm_ecc_err`` in ``etm_cfg``), and
every uncorrectable error among them is a closing. ``etm_cfg_closed`` holds
eight slots per level. A closing takes the lowest free slot unless its node
is listed already, and a full list counts the closing in LOST. A table write
of the node's configuration that completes with OK, or a commit of the node,
frees its slot when the sequencer finishes. A closing and an opening of one
node in one cycle leave it listed, which is the safe side.

The 24 slots go to admission as ``cfg_closed_valid`` and
``cfg_closed_index``. Admission compares the queue and the subscriber of an
enqueue with their lists in the cycle after the handshake, and the group,
which its subscriber entry now holds (written with the subscriber table),
once that entry has been read. A hit drops the descriptor with reason
CLOSED, so a closed node's queues take no descriptor from the pool.

The append word holds the cache-tail pointer, so an error in it is fatal.
The flag arrives with the read data, and an operation whose word is
uncorrectable sends no refill request, makes no direct append and no
activation. It does not write the word either, so an operation of the same
queue in the next cycle reads the bad word again rather than a forwarded
copy with a valid code. A pick that reads an uncorrectable copy makes no
refill decision, so no chain starts from a bad cache-tail. Nothing is read
through the corrupt cache-tail, which in a build with fewer descriptors than
65,536 can lie outside the store. The scheduler registers its fatal flag
from the read flags, so the block enters the fatal state in the third cycle
after the read, one cycle later than for the other pointers. The pick still
uses the bad copy for its class and length choice in the cycle of the read
data, and the stop comes before the descriptor of that decision, which is
fetched through the queue table and the store (section 4.2), reaches the
dequeue port. The top level also passes no refill request to the store in
the fatal state, so a chain table left undefined by the error cannot make
the store read links past a queue's tail.

14.5 Not protected
------------------

The scheduler RAMs other than the append word and its copy and the flop
FIFOs are not protected. Table 15 of the register block covers the three
shadow RAMs of the configuration unit (section 4.9).

15. Unit timing budgets
=======================

Every unit is laid out alone, so the maximum delays at its ports come from
its neighbours. For every connection between two units the driver's maximum
output delay and the receiver's maximum input delay add up to 2,500 ps. With
the 100 ps setup uncertainty of the 2.5 ns clock, that leaves 2,300 ps for
the two units' own parts of the path and 100 ps for the wire between them.
A path through a gate of the top level (the AND of the initialization flags,
the gate of the refill request and the gate of the dequeue stream) gets
another 100 ps for that gate. Ports of the chip keep 500 ps in and out. The
constraints choose the budgets by the name of the unit being synthesized or
laid out.

For hold, every input assumes a minimum delay of 50 ps, so every output to
another unit is held until 50 ps after the clock edge, a minimum output
delay of -30 ps with the 20 ps hold uncertainty. Outputs of the chip keep
a minimum output delay of 20 ps.

The boundary groups are listed below with the driver's and the receiver's
part of the path and the delays that the constraints give. Where a unit
passes an input on to an output in the same cycle, the driver's part
between that input and the output is given in parentheses. A port not named
in the table is a registered output, or an input fed by one, the reset
included.

=============================================  ===========  ========  ======  ======
Boundary group                                 Driver       Receiver  Output  Input
                                                                      max     max
=============================================  ===========  ========  ======  ======
Registered outputs, every unit                 600          1,700     1,800   700
Release record, deq to adm, dsc, sch, sts,     400          1,900     2,000   500
tok
Table request index, cfg to adm, sch, tok,     1,150        1,150     1,250   1,250
sts
Table request table number, write flag,        900          1,400     1,500   1,000
data, token engine valid, ECC clears, cfg
Used count, adm to cfg                         700          1,600     1,700   800
Free descriptor, adm to dsc and qtb            (150)        1,450     1,550   950
Fetch data, error flag and next pointer, dsc   1,500        800       900     1,600
to qtb
Fetch pointer error, dsc to qtb                1,400        900       1,000   1,500
Link request valid and descriptor, qtb to dsc  1,700 (200)  600       700     1,800
Fetch data, qtb to deq                         (150)        550       650     1,850
Evaluation request node and kind, whl to tok   800          1,500     1,600   900
Evaluation request valid, whl to tok           700          1,600     1,700   800
Evaluation ready and result, tok to whl        1,000        1,300     1,400   1,100
Release notice, tok to whl                     750 (250)    1,550     1,650   850
Wake-up valid, node and kind, whl to sch       1,350 (500)  950       1,050   1,450
Wake-up headroom, whl to sch                   1,900        400       500     2,000
Wake-up ready, sch to whl                      900          1,400     1,500   1,000
Initialization flags through the top AND       900          1,300     1,500   1,100
Refill request valid through the top gate      600          1,600     1,800   800
Fatal flags of dsc and sch to the top          1,900        400       500     none
register
Fatal flag of qtb to the top register          1,700 (200)  600       700     none
Decision monitor of sch, read only by the      1,900        none      500     none
testbench
Dequeue stream valid and ready through the     none         none      600     700
top gate
=============================================  ===========  ========  ======  ======

The decision monitor (Interface Specification, section 5.6) has no receiver
in etm_top, so it takes the budget of a chip output.

A registered output takes 600 ps, because the synthesis estimate of the
larger units put up to 540 ps between a register and an output, with
the unit's clock tree. An output through logic gets about its synthesized
delay, and its receivers get the rest. The store's fetch outputs cross its
RAM and decoder and take 1,400 ps to 1,500 ps.

The wheel's evaluation request and the token engine's insertion requests
leave from registers. The wheel's clock tree took 370 ps to 570 ps in its
layouts, which is too much for the 600 ps of a registered output, so its
request valid gets 700 ps. In the token engine ``eval_valid`` selects the
lane's operation and reaches the bypass compare of its configuration RAM,
a longer path than those of the node and kind, so the receiver keeps
1,600 ps of that connection.

Four paths cross more than two units in one cycle, and their splits follow
from them. A fetch pointer error stops the queue table's link request and
sets its fatal flag (dsc, qtb, dsc). The fetch data goes through the queue
table into the dequeue unit's staging (dsc, qtb, deq). A free descriptor
goes through admission to the store and the queue table (dsc, adm, dsc or
qtb). A release becomes the token engine's notice, which withholds a
waiting wake-up of the wheel in the same cycle, and the scheduler's group
level takes the wake-up's node (deq, tok, whl, sch). That path gets 400,
250, 500 and 950 ps with three wires, which is why the release record
leaves the dequeue unit at 400 ps.

15.1 Assembled timing
---------------------

The budgets hold the block together only if the units meet them and the
top level keeps to the assumptions below. ``make pnr`` therefore ends by
timing etm_top assembled from the unit layouts (``make pnr-top``). The top's
own logic is synthesized with every unit left as a black box: the AND of the
initialization flags, the gate of the refill request, the gate of the
dequeue stream, the fatal register and the reset synchronizer. That netlist
is linked with the routed netlist of every unit, and each unit's extracted
parasitics are read under its instance. The chip's constraints apply, the
clock is propagated through every unit's own tree, and setup and hold are
reported at the slow (WC) and fast (BC) corner.

Each instance is paired with the layout of its module. The scheduler is
laid out at s256_q4_d4k_rf and the other units at s256_q4_d4k, and the two
points give the same ports, so the ports of every layout are checked by name
and width against the connections of the top's netlist. The three wheels
are one module with a node count per level (1,024, 256 and 512 at
s256_q4_d4k). etm_whl is laid out at its own 256 nodes and again at 1,024
and 512, and each wheel is timed with the layout of its count. An instance
with no layout of its module and parameter values fails the step.

The top level itself (unit placement, the wires between units and the top's
clock tree) is not laid out. It is modelled by the allowances below.

==================================  ==================================  ==============
Item                                Setup                               Hold
==================================  ==================================  ==============
Clock at every unit's clock port    One time for every unit and for     Same
and at the top's registers          the top's registers
Wire between two units              Routed delay inside the units plus  Routed delay
                                    100 ps, and a 2 fF load
Wire between a unit and a cell of   Routed delay inside the unit plus   Routed delay
the top level                       50 ps, and a 2 fF load
Wire to or from a port of the chip  Routed delay inside the unit        Routed delay
Cells of the top level              Their library delays                Same
==================================  ==================================  ==============

A path through a cell of the top level has 200 ps for its two wires and the
cell, so each wire takes 50 ps and the cell its library delay. A unit at the
chip's edge has the chip's 500 ps at its port, so a wire to a chip port gets
no allowance. The 2 fF load is the load that every unit output was laid out
against. The top's clock tree must reach every unit's clock port within the
setup and hold uncertainty of the clock (100 ps and 20 ps), because that
uncertainty is all that the unit layouts leave for its skew.

Note that the units' own trees are not balanced against one another. At WC
the first register of the scheduler is clocked 453 ps after the clock port
and that of the admission unit 115 ps after it. Every unit input takes its
50 ps minimum delay against the edge at the port, so every input carries
hold buffers for the length of its own tree. Balancing the units through the
top's tree would need port delays against a clock that follows each unit's
tree at each corner, and the layout flow gives such a clock one latency for
both corners.
