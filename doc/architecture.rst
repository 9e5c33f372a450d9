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
Every other point of the tested range builds, lints and passes its tests.

=========================  =========  ==============================
Parameter                  Default    Tested range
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
                                   occupancy, pool accounting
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
                                   reciprocal, drop events, interrupt
sts    Statistics                  Sent and dropped packet and byte counters per
                                   queue and subscriber, read-and-clear
=====  ==========================  ===================================================

Memory protection covers the store and the queue table so far (see the
known-issues list of the verification plan and section 14). The RAM
wrapper has one read port and one write port with a registered read. A
read and a write of one address in the same cycle return the old data. The
scheduler's RAM wrapper forwards the write to such a read instead. Two reads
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
zero returns a committed headroom of -1. Results leave in release order,
within eight cycles of ``deq_rel_valid``. The scheduler applies the headrooms
and then retires the tag.

4.6 Wheel insertion, evaluation and wake-up
--------------------------------------------

Per level, the token engine sends one insertion request per release
(``ins_valid[0]`` peak, ``ins_valid[1]`` committed, with the node and the two
wake-up times). A peak request is made whenever the release leaves P below
zero. A committed request is made whenever the release leaves C below zero
and the committed rate is not zero, whether or not this release debited C,
so that a node whose committed wake-up was spent while its decisions were in
flight is armed again. ``ins_pexact`` (``ins_cexact``) is low when the wait was longer
than the coarse span and the time was cut to it. ``touch_valid`` marks both
entries of a node as stale after a configuration write of its rates.

The wheel holds at most one entry per node and kind. A request for a node
whose entry of that kind is pending marks the entry stale instead. A stale or
inexact entry is evaluated when it drains: the wheel sends ``eval_*`` (node,
kind) to the token engine, which returns ``evres_*`` with the bucket refilled
to the evaluation cycle (without writing it back), and, when it is still
negative, the new exact wake-up time. The wheel re-inserts a negative result
and sends a wake-up for a result at or above zero. A trusted entry drains as
a wake-up with headroom 0. Wake-ups go to the scheduler with ``wake_valid``
and ``wake_ready`` (node, kind, headroom).

The token engine announces every release to the wheel of each level one
cycle after the release reaches it (``notice_valid``, ``notice_node``). An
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

A counter read carries ``cfg_tbl_clear``, the clear option of the command.
Counter tables go to the statistics unit alone.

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
A background operation per slot and lane serves a configuration write (refill
to the write cycle at the old rate, cap at the new burst, then switch to the
new codes), an evaluation for the wheel, or the refresh sweep, which refills
any node untouched for 2^30 cycles so that the timestamp never wraps.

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

7.1 Wake-ups and releases of one node
-------------------------------------

A wake-up carries the bucket as it was when the wake-up was computed, which
is the evaluation cycle for a result and the inserting release for a trusted
entry. A later release through the node changes the bucket, and its headroom
must not be replaced by the older wake-up. The token engine and the wheel
keep this order, and the scheduler applies what it receives.

A release that reaches the token engine in cycle r is noticed by the wheels
in r+1. Its headroom leaves in r+7 and is applied by the scheduler in r+9 or
later. Its insertion request is issued by the wheel in r+11. A wake-up taken
by the scheduler in cycle w is applied by w+1. The wheel treats a wake-up
computed before the release as follows:

* An evaluation issued in r-9 to r-1 returns with ``evres_stale``. The entry
  stays pending and stale, is queued for the next slot due and is evaluated
  again. An evaluation issued after r reads the bucket with the release in
  it, because the release takes the lane in its own cycle.
* A result that waits in the wheel's result queue or second stage when the
  notice arrives is handled in the same way.
* A wake-up that waits in the wake queue when the notice arrives is dropped
  from r+2 on. Its entry is no longer held, so the release's headroom stands
  for it, followed by the release's own insertion request when the bucket is
  still negative.
* A trusted entry whose drain is issued in r to r+10 is evaluated instead
  of woken, because the release's insertion request has not reached the
  entry yet. The notice of the release that made an entry is always older
  than that, so no entry is sent to evaluation by its own release.

The outcome for a wake-up computed before the release depends on the cycle
in which the scheduler takes it, as the table below shows.

=================  ============================================================
Wake-up taken      Outcome
=================  ============================================================
r-1 or earlier     Applied by r, then replaced by the release's headroom
r                  Applied in r+1, then replaced by the release's headroom
r+1                Applied in r+2, then replaced by the release's headroom
r+2 or later       Not taken: dropped, or its entry is evaluated again
=================  ============================================================

A release that leaves the bucket at or above zero sends no insertion
request. A trusted entry of that node that drains more than ten cycles later
still wakes with headroom 0. The release has already returned a headroom at
or above zero, so the committed band does not change, and a peak headroom of
0 is below the true bucket.

8. Scheduler
============

8.1 Node state
--------------

For every queue, subscriber and group the scheduler holds a peak headroom
P_h, a committed headroom C_h, the sum of the debits of its decisions in
flight and their count. P_h and C_h are the last values returned for the node
by a release or a wake-up. After reset P_h is 0 and C_h is -1, so a node
takes one decision before its first release returns its real buckets. A
configuration write of a node's rates or bursts reaches the scheduler's
headroom at the node's next release. A peak wake-up is applied only to a
node with no decision in flight, and sets P_h. A committed wake-up is
applied whatever is in flight and sets C_h. A group wake-up of either kind that
meets a release of the same group in one cycle is dropped, because the release
carries the newer bucket. A wake-up taken in cycle w was computed after every
release of its node that reached the token engine by w-2, apart from a
release that left the bucket at or above zero (section 7.1). A decision is
in flight from its pick until the headroom of its own release has been
applied.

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
the head.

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
   subscribers, each singly linked, with its own link and membership bit per
   subscriber. A priority decision takes the head of the priority list. A
   normal decision takes the head of the committed list, or of the excess
   list when the committed list is empty.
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
and can empty the group. A candidate that no longer passes is replaced by
the alternate, and the slot is left unused, without a decision, only when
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
spent. A subscriber starts with D = Q each time it is appended to an excess
list. A queue starts with D = Q after a pick has taken its last known
descriptor, and a group after both its normal lists have been empty.

At the port level the debit of a decision is known one slot after the pick.
It is applied to the group's deficit then, so the pick in the next slot sees
the deficit without it. The DRR pointer of the port moves past the group at
the same time, and that move takes precedence over a pick or skip on the
same port in that cycle.

8.5 List edits
--------------

Edits are made only at a head or a tail. After a pick the served node leaves
the list it was picked from when it has no eligible backlog of that list's
kind (priority, or normal for both normal lists) or is no longer
peak-eligible. A subscriber served from the excess list while its C_h is at
or above zero leaves it and is appended to the committed list. The parent's
band bits follow the emptiness of its lists. A node is appended again when a
length reaches the empty cache of one of its queues, when a release or a
wake-up makes it peak-eligible, or when its committed headroom returns to
zero or above (committed list). A node that reaches a head in a state that
does not match the list is served there if its current band permits it, and
otherwise is removed and the decision is spent. The list engine applies one
pick edit and one activation per slot. An activation appends its subscriber
to at most two lists, the priority list and one normal list. Activations are
served priority first, and the pick edit of one slot is forwarded to the
group check of the next.

Most events that push an activation find the subscriber already in the list
it would join, so activations are filtered at their source, and only those
that can append are queued. The filter reads copies of the membership bits
and of the priority enable, written with the lists and the table. A notice is
dropped when the subscriber is in the list of its class (the priority list
for class 0 with priority enable, a normal list otherwise). A release is
checked with the subscriber's backlog as well, from the arrival and departure
copies, and with its own new C_h, so it is queued only when the activation
would append. A subscriber wake-up is dropped when it leaves the subscriber
below zero or finds it in the lists it could open, the normal one chosen by
C_h from the headroom copy. Every event that lets a
subscriber join a list pushes its own activation, so a dropped one loses no
append. With the filter, one activation per slot covers a notice and a
release in every slot, which a storm of enqueues into empty queues beside
line-rate decisions needs.

Every filter read is issued in the cycle before the push, beside the read
that the source makes anyway (the headroom read of a release or a wake-up)
or in the cycle between a notice and its activation, so the filter adds no
cycle to any source.
The release filter combines its reads with the new C_h in the push cycle.
The arrivals are held in a second copy for it, because the activation reads
the first copy in the same phase 1 cycle. The membership write of the push
cycle is forwarded to the filter, because a pick edit in that cycle can
remove a subscriber on headroom or backlog read before the event, and the
activation must then be pushed.

8.6 Committed flags
-------------------

The committed flag of a level is set in the decision when the node of that
level was served in the committed band, or in the priority band while its
C_h was at or above zero.

8.7 Credits and in-flight table
-------------------------------

Every port has 4 priority and 16 normal decision credits. A decision spends
one of its class at the group check and the release returns it. A decision
that turns out to be spent returns its credit one slot later, and a DRR skip
at the group check spends none. The in-flight table has 128 tags. Each entry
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

The cache RAMs forward a write to a read of the same address in the same
cycle. An operation read in the cycle in which the operation before it
writes the same queue therefore gets the new append word, and an operation
read in the cycle of a pick gets the pick's read pointer. The chain table is
read and written in the write cycle of an operation.

These rules keep two facts true. Owed never exceeds uncached, so a direct
append, which needs uncached at zero, never meets a busy chain, and a chain
always starts from an exact cache-tail. Room is left unrequested only while
every uncached descriptor has been requested, so a chain is started only for
room that a pick makes, by the pick's decision or by the operation written
beside the pick. Decisions stop while fewer than three chains are free,
which keeps a chain ready for every pick in flight.

After reset the scheduler sweeps every subscriber and clears the append
word, its copy and the read pointer of every class. The lengths need no
clearing. The block accepts no enqueue until the sweep has ended, after
NUM_SUBSCRIBERS cycles, and the chain tables of the scheduler and the store
are reset.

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
              beside the port round robin, from the band bits.
1      1      Candidate check, or the alternate's when the candidate fails,
              and DRR skip. The group's credit, pointer, count and margin
              (less the largest debit) are updated, and the heads of the
              three lists of both groups are taken, the candidate's with the
              edit of this cycle applied.
2      0      List chosen, subscriber, queue and cache state read.
3      1      Subscriber and queue choice. Every class is worked out as if it
              were chosen and the class round robin selects one. State and
              list edit are written, and the decision record is registered.
=====  =====  ===============================================================

The group-level effect of the debit (margin, deficit, DRR pointer, and the
count of a spent decision) is decided in cycle 3 and written in cycle 4. The
port select of cycle 4 takes the group's new margin sign and DRR pointer
from the registers of that update, and the new deficit of a skip is written
in cycle 2, so every pick sees the same state as the discipline of section
8.4 states. The subscriber's class pointers and the queue's deficit and read
pointer are written in cycle 4 as well. The cache's own copy of the read
pointer is written in cycle 3, so the notice or answer written beside the pick
takes it. A pick of the same subscriber reads
them in that cycle through the write forwarding of the scheduler RAM
wrapper.

Activations run beside the decisions. The cycles of each source, counted
from its event in cycle 0, are listed below. A filter read sees the writes
of its own cycle, and an activation is served in the first phase 1 cycle
after its push.

==============  ==========  ==========  ==============================================
Source          Filter      Push        Event
==============  ==========  ==========  ==============================================
Notice          1           2           Length notice (either phase)
Release         1           2           Headroom return taken in phase 0
Sub wake-up     0           1           Wake-up taken in phase 0
Queue wake-up   none        1           Wake-up taken in phase 0
==============  ==========  ==========  ==============================================

The served activation reads the subscriber's state in its phase 1 cycle and
appends in the phase 0 cycle after it.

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
valid check bits. That is the second write of the slot on the link copies,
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

While ``sch_dsc_refill_hold`` is set, no read is issued. Chains keep their
state through a hold, and a reset clears every chain, together with the
scheduler's chain table.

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
slot. The port use at line rate is given below as reads and writes per slot.

==========================  =========================  ======  ======
RAM                         Clients                    Reads   Writes
==========================  =========================  ======  ======
dsc data                    fetch, allocation          1       1
dsc free-list FIFO          allocation, release        1       1
dsc link fetch copy         fetch, link                1       1
dsc link refill copy        refill chain, link         1       1
sch cache append            pipeline (2)               2       2
sch cache append copy       pick, pipeline (2)         1       2
sch cache read pointer      pipeline (2), pick         2       1
sch cache lengths (x8)      pick, pipeline (2)         1       2
sch cache arrivals          pipeline (2), notice       2       1
sch cache arrival copy      activation, notice         1       1
sch cache arrival copy,     release filter, notice     1       1
release
sch list link (x3)          pick, edit and append      1       2
sch list membership (x3)    pick, activation, edits    2       2
sch filter membership,      notice filter, edits       1       2
notice (x3)
sch filter membership,      release and wake-up        2       2
source (x3)                 filters, edits
sch filter prio enable      notice filter, table       1       1
sch sub config              pick, activation, table    2       1
sch sub flight              pick, release              2       2
sch sub flight copy         pick, activation, release  2       2
sch sub headroom (x2)       pick, release, wake-up     2       2
sch sub headroom copy (x2)  activation, wake-up,       2       2
                            release
sch sub deficit             pick, activation           1       2
sch sub pointers            pick                       1       1
sch sub departures          pick, activation           2       1
sch sub departures copy     release filter, pick       1       1
sch sub prio enable (x2)    release, wake-ups, table   2       1
sch queue pick              pick                       1       1
sch queue flight            pick, release              2       2
sch queue flight copy       wake-up, release, pick     1       2
sch queue headroom (x2)     pick, release, wake-up     2       2
sch queue weight            pick, table                2       1
sch flight entries          return, pick               1       1
sts counters (x4)           traffic, table command     1       1
==========================  =========================  ======  ======

A counter bank takes one traffic update per slot and a table command in a
spare cycle, so software uses the second read and write only now and then.
Every store RAM keeps one read per slot for the scrubber. The scheduler RAMs
are not protected and use the second read where it is listed.

14. Memory protection
=====================

14.1 Protected RAM wrapper
--------------------------

A protected table uses ``etm_ram_ecc`` in place of ``etm_ram``. Its ports are
those of ``etm_ram`` with the same one-cycle read, plus the error flags of the
read, a scrub enable from the owner, the counter clear and the status bus.
Every protected table uses the same parts: an encoder on the write port, a
decoder on the read data, a write-back register, a scrubber and an error
block with the counters.

The code is an extended Hamming code (SECDED). A word of W data bits carries
C check bits, with 2^C at least W + C + 1, and one overall parity bit. The
stored word is {overall parity, check bits, data}, so the data bits are kept
as they are. Data bit k takes the k-th Hamming position that is not a power
of two, and check bit i is the parity of the data bits whose position has
bit i set. The code widths of the protected tables are given below.

==================  ==========  ==========  ==========
Table               Data bits   Check bits  Code bits
==================  ==========  ==========  ==========
Store data          48          6           55
Free-list FIFO      16          5           22
Link, fetch copy    16          5           22
Link, refill copy   30          6           37
Queue depth         17          5           23
Queue head, tail    16          5           22
==================  ==========  ==========  ==========

The decoder forms the syndrome and the overall parity in the cycle of the read
data. Odd parity with a syndrome that names a position is a single error,
which is corrected on the read data. Even parity with a nonzero syndrome, or
odd parity with a syndrome past the last position, is uncorrectable and the
data are passed on as stored. The decoder adds about six XOR levels and a
compare to the read data path, and the encoder about six XOR levels to the
write path. The synthesis estimate at the default build leaves 22 ps of the
2.5 ns clock in the store, whose latest path runs from the refill link read
through the decoder to the fatal flag, and 29 ps in the queue table, whose
latest path runs from the depth RAM read to the head RAM write data.

14.2 Write-back and scrubbing
-----------------------------

A corrected word, found by an owner read or by the scrubber, is loaded into a
one-word write-back register and written in the next cycle in which the owner
does not write. An owner write to the same address cancels it. A correction
that finds the register busy is dropped, and the scrubber finds that word
again on its next pass. A read that meets a write of its address in the same
cycle returns the old word, which is being replaced, so it reports no error
and is not written back.

The scrubber walks the addresses in order and issues a read in every cycle in
which the owner does not read and its scrub enable is set. The refill chains
read the refill link copy only in the read cycle of their slot, so they
enable its scrubber in the other cycle alone. The other owners hold the
enable high, because an owner read always takes the port and each table
leaves one read per slot free at line rate, except the queue depth RAM,
which is read by enqueues and dequeues in both phases. The pass times are given in the Electra-TM Interface
Specification.

14.3 Initialization
-------------------

After reset each wrapper writes the zero code word, which is all zeros, to
every address, one per cycle, and raises its own init-done. The owners take
no traffic until then. The sweep replaces the depth initialization of the
queue table and gives every word of the store a valid code, so neither the
scrubber nor a read of a never-written link word (the tail's own link) can
report an error on power-up contents. Initialization takes the larger of
NUM_DESCRIPTORS and NUM_QUEUES cycles.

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
======================  ===================================  ================================

The fatal flags of the store and the queue table set a sticky flag in
``etm_top``. From the next cycle enqueue TREADY is held low and no new
dequeue transfer is presented, and the flag holds until reset. An
uncorrectable word found by the scrubber alone is counted but not fatal,
because an idle entry may never be read again.

14.5 Not protected
------------------

The token engine's bucket and configuration RAMs are not protected yet, and
table 7 of the register block is kept for them. The scheduler RAMs and the flop FIFOs are not protected.
