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
dsc    Descriptor store            Descriptor data and link RAMs, free list behind a
                                   recycle FIFO, successor length in each link
qtb    Queue table                 Head, tail and depth of every queue, descriptor
                                   fetch, enqueue and dequeue collisions
sch    Scheduler                   Port select, port level, group lists, subscriber
                                   level, head-length cache with its cache-tail
                                   pointers, in-flight table, decision credit
deq    Dequeue and port arbiter    Staging per port and class, port byte budget,
                                   pause, release
tok    Token engine                Queue, subscriber and group lanes, lazy refill and
                                   debit at release, wake-up times, evaluation
whl    Timing wheel                One instance per level, fine and coarse wheel,
                                   peak and committed wake-ups
cfg    Configuration               AXI4-Lite registers, time base, table access,
                                   reciprocal, drop events, interrupt
=====  ==========================  ===================================================

Statistics and SECDED protection are not built yet (see the known-issues list
of the verification plan). The RAM wrapper has one read port and one write
port with a registered read. A read and a write of one address in the same
cycle return the old data. Two reads and two writes per slot is the budget of
every RAM.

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

The scheduler reads a link entry with ``sch_dsc_refill_*`` (queue, descriptor)
and receives ``dsc_sch_refill_*`` (queue echoed, successor, successor length)
in request order within four cycles, at most one request per slot. With
``sch_dsc_refill_chain`` set, the store ignores the descriptor and reads the
link of the successor returned by the previous refill request, which must
belong to the same queue. A refill returns one successor, and the next refill
of the same queue needs that successor's number, so without chaining one deep
queue gains one length per refill round trip (about six cycles). Chaining
closes that loop inside the store in two cycles, so one queue can be refilled,
and picked, on every slot. The
scheduler owns the cache-tail pointer of every queue, because it is written
by the same ordered pipeline that decides whether a length enters the cache.
A refill reads the link of a descriptor that is still linked: it is issued
no later than the pick of that descriptor, and a descriptor is freed only at
its release, at least ten cycles after the pick.

4.4 Release
-----------

``deq_rel_valid`` with ``deq_rel_data`` (FET) and ``deq_rel_time`` is driven
one cycle after each dequeue handshake. ``deq_rel_time`` is ``now`` in the
handshake cycle. The store frees the descriptor, admission lowers the
occupancy of the queue, subscriber and pool, the scheduler returns the
decision credit of the port and class, and the token engine updates the
buckets of the queue, subscriber and group.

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

4.7 Configuration tables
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
==============  ===========================================  ===============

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
node with no decision in flight, and sets P_h. A committed wake-up is always
applied and sets C_h. A decision is in flight from its pick until the
headroom of its own release has been applied.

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
head, a DRR skip) is spent: it occupies its slot and no descriptor leaves.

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
spent. A node appended to an excess list after leaving it starts with D = Q.

At the port level the debit of a decision is known one slot after the pick.
It is applied to the group's deficit then, so the pick in the next slot sees
the deficit without it.

8.5 List edits
--------------

Edits are made only at a head or a tail. After a pick the served node leaves
the list it was picked from when it has no eligible backlog of that band or
is no longer peak-eligible. The parent's band bits follow the emptiness of
its lists. A node is appended again when new backlog arrives, when a release
or a wake-up makes it peak-eligible, or when its committed headroom returns
to zero or above (committed list). A node that reaches a head in a state that
does not match the list is served there if its current band permits it, and
otherwise is removed and the decision is spent. The list engine applies one
pick edit and up to two appends per slot, priority activations first, and
forwards pending edits to the next pick.

8.6 Committed flags
-------------------

The committed flag of a level is set in the decision when the node of that
level was served in the committed band, or in the priority band while its
C_h was at or above zero.

8.7 Credits and in-flight table
-------------------------------

Every port has 4 priority and 16 normal decision credits. A decision spends
one of its class and the release returns it. The in-flight table has 128
tags. Each entry holds the queue, subscriber, group, debit and committed flags
of one decision from its pick until its headroom has been applied.

8.8 Pipeline
------------

A decision takes four cycles, and a new one starts every slot, so two
decisions overlap. The stages are listed below, counted from the phase 0
cycle in which the decision's port is selected.

=====  =====  ===============================================================
Cycle  Phase  Work
=====  =====  ===============================================================
0      0      Port select. The group picks of every port and band are made
              beside the port round robin, from the band bits.
1      1      Candidate check and DRR skip. The group's credit, pointer,
              count and margin (less the largest debit) are updated, and the
              heads of the group's three lists are taken with the edit of
              this cycle applied.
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
pointer are written in cycle 4 as well. A pick of the same subscriber reads
them in that cycle through the write forwarding of the scheduler RAM
wrapper.

9. Dequeue and port arbiter
===========================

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

10. Latency budget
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
the list engine, so a busy port adds no round-robin turn to this path.
