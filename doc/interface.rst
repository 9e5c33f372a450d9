.. ============================================================================
.. interface.rst : Electra-TM datasheet, ports, registers and tables
.. ============================================================================

===================================
Electra-TM Interface Specification
===================================

1. Overview
===========

Electra-TM is a hierarchical egress traffic shaper for 100 Gb/s. It takes
packet descriptors on an AXI4-Stream enqueue port, holds them in up to
65,536 queues, and releases them on an AXI4-Stream dequeue port toward a
packet fetch engine, shaped by dual-rate token buckets at the queue,
subscriber and group levels and by a byte budget per port. Dropped
descriptors return their buffer handles on a free-return stream. Software
configures the block through AXI4-Lite.

The block runs on one clock. Every port is synchronous to ``clk`` except
``rst_n`` and ``port_pause``. The units, pipelines and the scheduling
discipline are described in the Electra-TM Architecture.

2. Ports
========

The ports of ``etm_top`` are listed below. All streams follow the AXI4-Stream
and AXI4-Lite handshake rules: a transfer takes place in a cycle in which
VALID and READY are both high, and a source holds VALID and its payload
until the transfer.

====================  ===  =====  ===========================================
Port                  Dir  Width  Function
====================  ===  =====  ===========================================
clk                   in   1      Clock, 400 MHz
rst_n                 in   1      Reset, active low, asynchronous
s_axis_enq_tvalid     in   1      Enqueue stream
s_axis_enq_tready     out  1
s_axis_enq_tdata      in   64     Descriptor (section 3.1)
m_axis_deq_tvalid     out  1      Dequeue stream
m_axis_deq_tready     in   1
m_axis_deq_tdata      out  64     Descriptor (section 3.1)
m_axis_deq_tdest      out  2      Port
m_axis_deq_tuser      out  1      Data error flag
port_pause            in   4      Pause per port, asynchronous level
m_axis_free_tvalid    out  1      Free-return stream
m_axis_free_tready    in   1
m_axis_free_tdata     out  32     Buffer handle of a dropped descriptor
s_axil_aw*            in   16     AXI4-Lite write address (AWPROT ignored)
s_axil_w*             in   32     AXI4-Lite write data with WSTRB
s_axil_b*             out  2      AXI4-Lite write response
s_axil_ar*            in   16     AXI4-Lite read address (ARPROT ignored)
s_axil_r*             out  32     AXI4-Lite read data and response
irq                   out  1      Interrupt, active high level
====================  ===  =====  ===========================================

3. Streams
==========

3.1 Descriptor format
---------------------

The enqueue and dequeue streams carry the same 64-bit descriptor, laid out
as follows.

=======  ======  ==============================================
Bits     Name    Meaning
=======  ======  ==============================================
31:0     HANDLE  Buffer handle, opaque to the block
47:32    QUEUE   Queue number
61:48    LENGTH  Packet length in bytes
63:62    COLOR   0 green, 1 yellow, 2 red, 3 invalid
=======  ======  ==============================================

A queue number is the subscriber number times the queues per subscriber
plus the class. On the dequeue stream TDATA is the descriptor as it was
enqueued and TUSER is 0. TDEST is the port that serves the queue's group
(0 in 1x100G mode). TUSER is 1 when the stored handle, length and color of
the descriptor had an uncorrectable error (section 11.4).

3.2 Enqueue
-----------

The block accepts at most one descriptor every two cycles. TREADY is low
while the block is in reset or initializing, in the fatal state (section
11.6), and while the free-return FIFO cannot take another drop. After 65,530
cycles in which admitted descriptors and decisions have filled every slot,
TREADY is also held low until three cycles have passed without a handshake,
so that the depth table is scrubbed (section 11.2). This costs at most one
handshake in 32,768 slots, and line rate reaches that load only with packets
of 42 bytes or less. Every accepted descriptor is either admitted into
its queue or dropped (section 4).

3.3 Dequeue
-----------

A descriptor presented on the dequeue stream stays presented, unchanged,
until its handshake. The handshake is the release of the packet: the token
buckets, the port byte budget and the occupancy counts are updated with the
handshake cycle as the release time. At most one descriptor is presented
every two cycles, and the next descriptor is presented no earlier than the
second cycle after a handshake, so two handshakes are at least two cycles
apart.

3.4 Free return
---------------

Every dropped descriptor's handle leaves on the free-return stream, in drop
order. A dropped handle is presented 4 cycles after its enqueue handshake,
behind the handles not yet taken. Admitted descriptors never appear there:
the packet fetch engine owns their buffers after the dequeue.

4. Admission
============

The checks below are made for every accepted descriptor in the order given.
The first that fails drops the descriptor with its reason code, so when
several drop conditions hold, the one listed first decides the reason.

======  ================  ==================================================
Reason  Name              Drop condition
======  ================  ==================================================
1       INVALID_QUEUE     QUEUE at or above the number of queues of the build
2       ZERO_LENGTH       LENGTH is 0
3       OVERSIZE          LENGTH above MAX_LEN
4       COLOR             COLOR is 3
5       QUEUE_DISABLED    The queue's enable bit is 0
11      CLOSED            The queue, its subscriber or its group is listed
                          as closed (section 11.5)
6       QUEUE_STATIC      Queue occupancy at or above its static maximum
9       POOL              USED at or above POOL_SIZE - PRIO_RESERVE (normal),
                          or at or above POOL_SIZE (priority)
7       QUEUE_DYNAMIC     Queue occupancy at or above FREE >> SHIFT(COLOR)
8       SUB_STATIC        Subscriber occupancy at or above its static maximum
10      NO_DESCRIPTOR     No free descriptor in the store
======  ================  ==================================================

The pool check comes after the queue's static check and before its dynamic
check. A descriptor that finds USED at or above its pool limit (POOL_SIZE -
PRIO_RESERVE for a normal descriptor, POOL_SIZE for a priority one) is
therefore dropped with POOL, also when its queue is at or above its dynamic
limit or its subscriber at its static maximum, and with QUEUE_STATIC when its
queue is also at its static maximum. QUEUE_DYNAMIC drops only descriptors
that pass the pool check, for which FREE is at least 1 (above PRIO_RESERVE
for a normal descriptor). A priority descriptor is dropped with POOL
when USED is at or above POOL_SIZE, whatever DYN_SHIFT holds. With POOL_SIZE
at or below the number of descriptors a full store drops every descriptor
that reaches the pool check with POOL. When POOL_SIZE is above the number of
descriptors, a full store drops the descriptors that pass every earlier
check with NO_DESCRIPTOR.

Occupancy counts descriptors admitted and not yet released. USED is the
occupancy of the whole block. FREE is POOL_SIZE minus USED, and 0 when USED
is larger. SHIFT(COLOR) is the DYN_SHIFT field of the descriptor's color. A
priority descriptor is one for class 0 of a subscriber whose priority enable
is set. Subtractions saturate at 0.

A release lowers the occupancy seen by every enqueue whose handshake is at
least two cycles after the release's dequeue handshake. A released
descriptor can be handed out again to an enqueue whose handshake is at least
eight cycles after the release. Admission decides within three cycles of the
enqueue handshake, and every decision counts for the next enqueue.

A node enters the closed list of section 11.5 within eight cycles of the
read that finds its error. An enqueue whose handshake is after that is
dropped with reason CLOSED. An enqueue whose handshake is before the
AXI4-Lite handshake of the TBL_CMD write that opens the node is dropped,
and one whose handshake is after the write response is checked as usual.
For a commit the same holds with the SHD_COMMIT handshake and the
application of the commit.

A drop sends the handle to the free-return stream, writes a drop event
(queue, reason, color) to the event FIFO and, for reason 1, counts the drop
in DROP_INVALID. Every other drop is counted in the dropped counters of its
queue and subscriber (section 7.3). An admitted descriptor is counted in the
queue, subscriber and block occupancy until its release.

5. Shaping and scheduling
=========================

5.1 Time base
-------------

Time is counted in cycles by a 32-bit counter that is 0 in the first cycle
after the internal reset is released, two cycles after ``rst_n`` rises, and
counts every cycle. The TIME register returns it. Release times are values of
this counter.

5.2 Buckets
-----------

Every queue, subscriber and group has a committed bucket C and a peak bucket
P, both in bytes with 8 fraction bits, and one timestamp. After
initialization both buckets hold the largest burst (16,744,448 bytes) and
the timestamp is 0. At each release through a node, for both buckets,

    T := max(-2^24, min(BURST, T + rate x (now - ts)) - debit),   ts := now

where ``now`` is the release time. The refill ``rate x (now - ts)`` is
truncated to 8 fraction bits. An unlimited rate refills to BURST and a zero
rate adds nothing. P is always debited. C is debited only when the decision
was served on committed tokens at that level (section 5.4), and otherwise only
refilled. A node whose committed rate is zero returns a committed headroom of
-1 and is never served on committed tokens, from reset or from the write that
sets the rate to zero (section 5.3). The debit is LENGTH plus the subscriber's
encapsulation adjustment plus the wire overhead of the port that serves the
group (port 0 in 1x100G mode), and at least 0. Rate, burst and reciprocal
codes are defined in the Electra-TM Architecture, Section 5.

A configuration write of a node's rates or bursts refills both buckets to the
cycle in which the token engine applies it at the old rate and burst, then
caps them at the new bursts, sets the timestamp to that cycle and switches
codes. That cycle K is between the write's AXI4-Lite handshake and its write
response (section 7.1). A bucket whose old rate is unlimited, peak or
committed, is set to the new burst, because its tokens were unbounded. Every
write of a queue, subscriber or group configuration that reaches the token
engine counts, a commit's write included, whether its codes change or not. In
K + 7 the token engine gives the scheduler a configuration return
(section 5.4.8) with the node's peak and committed headroom as the write left
the buckets, in whole bytes rounded down, -1 for a committed rate of zero and
2^25 - 1 for an unlimited peak rate. A node waiting for a wake-up is then
woken at the time its bucket, as the write left it, returns to zero at the new
rate, so a raised rate takes effect at once and a lowered one never wakes the
node early. A committed wake-up is dropped when the new committed rate is
zero. A node whose buckets are full stays full, so a model predicts it exactly
when rates are written before traffic or on idle full nodes. A commit of a
shadow entry (section 7.4) is such a write, and its window is given by
internal signals in section 5.6.

5.3 Eligibility
---------------

A node may be picked only while its peak headroom covers the debits of its
decisions in flight at every level of its path. Headroom is the bucket value
returned by the node's latest release, configuration return, clamp return or
wake-up (0 after reset), lowered while a write of the node is pending as
described below, so at every pick the node's peak bucket, less the debits of
its decisions in flight, is at or above zero. A released packet therefore
finds its peak buckets at or above zero before its own debit, except by the
debits of priority releases of the same node that overtook it in the dequeue
arbiter. A node whose peak bucket is negative after its last release waits
until the bucket has refilled to zero, and is eligible again no earlier than
that time. When nothing else waits, its next release follows at most 40 cycles
plus 1/2,048 of its wait after that time at every level, whatever its
deficits. The one exception is a group that was not alone at its last pick
and still owes O rounds at that time. Its release then follows at most
40 + 2 x O cycles plus 1/2,048 of its wait after that time, with O at most
131 (section 5.4.3). When nothing else waits, a node holds its rate within
0.5% when its peak burst is at least its rate times 40 cycles. Beside
backlogged siblings its release also waits for the turns of the siblings
served ahead of it, so the peak burst must also cover its rate times the time
the port takes to send each such sibling's quantum plus that sibling's largest
debit. For one sibling of quantum 2,048 bytes and 84-byte debits on a port of
31.25 bytes a cycle, a node at 7.8125 bytes a cycle needs 7.8125 x (40 +
2,132 / 31.25) = 846 bytes.

A node whose peak rate is unlimited is not held by its peak bucket once a
release or a configuration return has returned its headroom, except while a
write of a limited peak rate is pending. Such a release returns a peak
headroom of 2^25 - 1 instead of the bucket value, because the bucket is at
BURST at every release before its debit. A wake-up of such a node returns the
bucket value as usual. A group with a limited peak rate keeps the check.
Because its margin counts 16,765 bytes for a pick until the pick's debit is
known (section 5.4.2), it is picked in consecutive slots only while its peak
headroom exceeds its debits in flight by at least 16,765 bytes. At full load
of 64-byte packets this takes a peak burst of about 18,000 bytes.

A wake-up restores a node's headroom from its bucket as it was when the
wake-up was computed. A release's headroom is never replaced by a wake-up
computed before that release, nor a configuration return's by a wake-up
computed before its write, and a release that leaves a bucket at or
above zero cancels every such wake-up of that kind. The headroom of a
wake-up taken in cycle w is at most the bucket refilled to w, with every
release whose dequeue handshake is before w. A release whose handshake is in
w itself can be missing from it, and its own headroom replaces the wake-up's
when it is applied. A decision is therefore served on committed tokens at a
level only when the node's committed bucket, refilled to the pick, is at or
above zero, apart from the committed debits of releases whose headroom the
scheduler has not applied yet.

Rates and bursts count debit bytes. The output of a node in any window of T
cycles, counted in packet LENGTH bytes, is at most rate x T + burst + 9,216
bytes when the overhead plus the adjustment is at or above zero, because
every packet's debit is at least its length and the last packet picked can
overshoot the bucket by at most its own debit.

A write of a node's rates or bursts in cycle K (section 5.2) exempts only the
decisions in flight at K, whose subscriber level (group check) is at or before
K, from the rule that every pick is covered by the peak bucket less the debits
in flight, and so from the window bound above. The scheduler holds every later
decision to the bucket as the write left it. From the start of the write at
the scheduler, which is before K, until the write's configuration return is
taken, a decision reads the node's P_h as the lower of P_h and B, the new peak
burst in bytes, when the new peak rate is limited, and C_h as -1 when the new
committed rate is zero (section 5.4.8). A limited P_h is at or below the
bucket refilled to K, and the write caps the bucket at B. An unlimited old
rate leaves the bucket at B.

5.4 Discipline
--------------

5.4.1 Slot pipeline
~~~~~~~~~~~~~~~~~~~

The scheduler works on a slot of two cycles. The slot phase is 0 in the
cycles in which the time base is even and 1 when it is odd. A decision passes
through four stages, one cycle each, and a new decision starts in every slot,
so two decisions are in the pipeline at any time. The stages of a decision
reported with ``sch_mon_valid`` in cycle t are listed below.

==================  =====  =====  ==============================================
Stage               Cycle  Phase  Work
==================  =====  =====  ==============================================
Port select         t-4    0      Chooses the port, the class and a candidate
                                  group (section 5.4.3)
Group check         t-3    1      Checks the candidate again, makes the pick,
                                  spends the credit and moves the port-level
                                  pointers
Head read           t-2    0      Chooses the group's list and reads the head
                                  subscriber with its own, its queues' and
                                  their caches' state
Subscriber level    t-1    1      Chooses the queue, edits the list and writes
                                  the subscriber, queue and cache state
Report              t      0      Applies the outcome at the group and port
                                  level (section 5.4.3), ``sch_mon_valid``, and
                                  ``sch_dec_valid`` for a decision that moves a
                                  descriptor
==================  =====  =====  ==============================================

S(c) denotes the scheduler state at the start of cycle c, which holds every
update applied in the cycles before c. Each stage reads the state of its own
cycle, so the port select of a decision does not see the list edit of the
decision one slot ahead of it, which is made in the same cycle as its group
check. The group check sees that edit.

A slot is unused, and gives no record, when the port select finds no
candidate, when the candidate and its alternate both fail the group check,
while CTRL.ENABLE is 0 or initialization runs, and while decisions are held.
Decisions are held in the port select cycle while fewer than three in-flight tags are free, while
fewer than three of the eight refill chains are free (section 5.4.7), and
while more than 16 release activations wait (section 5.4.6). The release
hold is exact, and a model predicts it. Holds cannot be
seen at the ports, so a model accepts an unused slot wherever it predicts a
decision. An unused slot changes no state, so the next decision is predicted
from the state at its own cycles. The port budget is not a hold. It takes the
normal work of its own port out of the port select (section 5.5), so another
port or the priority class can use the slot.

5.4.2 State
~~~~~~~~~~~

The scheduler keeps the state below. A model that predicts every decision
mirrors all of it.

=============  ================================================  ============
Node           State                                             Reset
=============  ================================================  ============
Each port      Priority and normal decision credits              4 and 16
Each port      Debit sum of normal decisions in flight           0
               (section 5.5)
Each port      Round-robin pointers RP (priority band) and RC    0
               (committed band), DRR pointer RD (excess band),
               each a group number
Block          Port pointers PP (priority) and PN (normal)       0
Group          Peak and committed headroom P_h and C_h           0 and -1
Group          Margin and count of decisions in flight           0 and 0
Group          Deficit D and a fresh flag                        fresh
Group          Owed count O (rounds, 0 to 131)                   0
Group          Priority, committed and excess list of            empty
               subscribers, each in order
Subscriber     P_h, C_h, debit sum and count in flight           0, -1, 0, 0
Subscriber     Membership bit per list                           0
Subscriber     Deficit D and a fresh flag                        fresh
Subscriber     Committed class pointer CP and excess class       0 and 0
               pointer XP
Subscriber     Arrivals and departures, for class 0 and for      0
               the other classes together
Queue          P_h, C_h, debit sum and count in flight           0, -1, 0, 0
Queue          Deficit D and a fresh flag                        fresh
Queue          Head-length cache (section 5.4.7)                 empty
=============  ================================================  ============

P_h and C_h are the headrooms returned by the node's latest release,
configuration return, applied wake-up or clamp return (section 5.4.8). The
block also holds one pending write, with its level, node, new peak burst B in
bytes and a flag for a new committed rate of zero (section 5.4.8). The margin
of a subscriber or queue is P_h minus the debit sum in flight. The margin of a
group is P_h minus the debits of its decisions in flight, where a decision
counts the largest debit, 16,765 bytes (16,383 + 127 + 255), from its group
check until the cycle t of its record, and its own debit from t on. A spent
decision leaves the group's margin and count in t. A decision that moves a
descriptor is in flight at the group from its group check, and at the
subscriber and queue from its subscriber level, until its headroom return is
applied. A node is peak-eligible while its margin is at or above zero. A node
that is not peak-eligible is exhausted while it has decisions in flight and
parked while it has none, until a wake-up (section 5.4.8).

A deficit whose fresh flag is set reads as the node's quantum Q. Q is the
node's weight (0 counts as 1) times PORT_QUANTUM of the decision's port. Every
pointer moves cyclically: a group pointer over the 512 groups and a class
pointer over the queues per subscriber.

5.4.3 Port select and group check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The band of a group is decided from its margin, its C_h and its lists as
follows. A group can be in the priority band and in one normal band at the
same time.

=========  ============================================================
Band       Condition
=========  ============================================================
Priority   Margin at or above 0, priority list not empty
Committed  Margin at or above 0, C_h at or above 0, committed or excess
           list not empty
Excess     Margin at or above 0, C_h below 0, O of 0, committed or
           excess list not empty
=========  ============================================================

A group is on port p when its port field is p. In 1x100G mode every group is
on port 0 and only port 0 takes part. A port has priority work when one of
its groups is in the priority band and it holds a priority credit. It has
normal work when one of its groups is in the committed or excess band, it
holds a normal credit and its budget ahead covers its normal decisions in
flight (section 5.5).

The port select reads S(t-4). When a port has priority work, the port is the
first with priority work in the order PP, PP + 1, and so on modulo 4, and the
decision is of the priority class. Otherwise the port is the first with
normal work from PN, and the decision is of the normal class. The candidate
group is then taken on that port as follows:

* Priority class. The first priority-band group at or above RP[p], wrapping
  to the lowest number.
* Normal class with a committed-band group on the port. The first
  committed-band group at or above RC[p], wrapping.
* Otherwise. The first excess-band group at or above RD[p], wrapping.

The port select also takes an alternate candidate by the same rules, with the
group picked by the group check of the decision one slot ahead left out of
every band. The alternate differs from the candidate only when the candidate
is that group, whose list edit lands in the group check cycle and can take
it out of its band, and whose turn can end with the debit of that pick.

The group check reads S(t-3) with the list edit of the decision one slot ahead
applied. The candidate passes when its margin is at or above zero and it is
still in its band. A candidate that fails is replaced by the alternate, with
its own port and class, when the alternate passes the same test, and the
check goes on with the alternate. When neither passes the slot is unused.

A candidate that passes is also replaced by an alternate that passes, in a
turn hand-over, when both of the following hold:

* The candidate is in the excess band and is the group h picked by the group
  check in t-5.
* The update of that pick in t-2 rotates (see below).

The alternate is then an excess-band group on the same port, because the
candidate's port was chosen while no other port had normal work. The check
decides the rotation exactly as the update in t-2 will, from the same
inputs, all fixed in t-3: the moved flag and the debit that the subscriber
level of h's pick finds in t-3, D and the fresh flag as at t-3, Q from the
weight in S(t-3) and PORT_QUANTUM as its register held it in t-4, whether h
was alone at its pick, and whether that pick is a repeat pick. A spent pick,
a committed or priority pick and a repeat pick never hand over. The pick of
an alone group always rotates, so it hands over to a group that has joined
the band since.

The checked group is picked with the updates below. No group is skipped,
because the deficit of a group in the excess band is above zero.

* The credit of the class on port p is decremented.
* Priority class. PP is set to p + 1 and RP[p] to the group plus one.
* Committed band. PN is set to p + 1 and RC[p] to the group plus one.
* Excess band. PN is set to p + 1 and RD[p] to the group itself.
* The group's margin is lowered by 16,765 and its count raised by one.

A group in the excess band is alone when, in S(t-4) as the port select reads
it, it is the only excess-band group of its port, no group of its port has
an owed count above zero, and the group check in t-5 made no excess pick of
another group on its port. The update of that pick, which can raise the
other group's owed count, is applied only after this port select.

The owed count O of a group is the number of rounds of its port that must
pass it before it is in the excess band again. Rounds pass a group in two
ways, whatever its band, its lists and its margin, so they pass while it is
parked.

* Pick pass. An excess pick of group h on port p by the group check in
  cycle c passes every group of port p from RD[p], as the port select in
  c-1 read it, up to h cyclically, without h. When RD[p] is h no group is
  passed.
* Idle pass. A port select in a phase 0 cycle c that finds no group of port
  p in the committed or the excess band, as it reads the bands, passes every
  group of port p, unless the group check in c-1 picked a group on port p.
  This holds in every phase 0 cycle, whatever CTRL.ENABLE, the credits, the
  budget and the holds of the port. The exception is made because a pick's
  16,765 bytes can take its group out of its band for that one port select.

The groups of port p are those whose port field is p in S(c), where c is
the cycle of the check or port select that makes the pass.

A pass lowers O by one when O is above zero. It is applied in c + 1, and
S(c + 2) holds it. When an update of the group below is applied in the same
cycle, the pass is applied first.

The outcome of a pick is applied at the port level in the cycle t of its
record, after the group check of the next slot (t-1) has read the state. The
port select in t sees it. A pick that moved a descriptor raises the margin by
16,765 less its debit. A spent pick raises it by 16,765 and lowers the count
by one, and its credit is refunded one cycle earlier, in t-1. A moved pick in
the excess band lowers D by its debit, or by 1 when the debit is 0 (D read
as Q when fresh, as at t-1). Q is formed from the weight in S(t-1) and from
PORT_QUANTUM as its register held it in t-2. When D is then at or below
zero, the group's turn ends and the update rotates. D is raised by n times
Q, where n is the smallest whole number that brings D above zero, so D ends
between 1 and Q. O is raised by n - 1, and RD[p] is set to the group plus
one. The update of a pick of an alone group
always rotates, leaves D fresh and leaves O as it is. The rotation is written
after the pick of the group check in t-1. When that check made an excess
pick of another group on the same port, RD[p] keeps the value of that pick,
which has begun the next turn. Otherwise RD[p] ends with the rotation's
value.

The port select in t-2 sees neither the deficit, O nor RD after the update,
so the group check in t-1 can have the same group as its candidate. When the
update in t rotates, that check hands the slot over to the alternate as
stated above. When the alternate does not pass, the check picks the same
group once more, and when that pick is a moved excess pick of a group that
is not alone, reported in t + 2, it is a repeat pick. The update of a repeat
pick in t + 2 lowers D in the same way and does not rotate. When D is then at or below zero, D is raised
by n times Q as above and O is raised by n. The repeat pick has used the
group's next turn, and the pointer has already left the group, so that turn
is owed as well. Each update raises O by at most 66 (16,765 bytes against a
Q of 256), and no third pick of the group follows before the port select
sees the first raise, so O never exceeds 131.

A group's fresh flag is set in every phase 1 cycle c in which both its
normal lists are empty in S(c). The deficit update of a moved excess pick
clears it, or sets it for an alone group. Neither changes O. A credit comes
back in the cycle of ``deq_rel_valid`` for the decision.

A group that owes rounds takes no slot for them. Its rounds pass with the
turns of its siblings, or one in every slot while its port has no group in
a normal band and makes no pick. Owed rounds therefore keep a port from
normal decisions only while every group with normal backlog on it owes
rounds, and for at most the smallest O among them in slots. A group that is not alone takes one
quantum per turn. It is picked in the slot after the end of its turn only as
a repeat pick, while the group that follows it in the round does not pass
the check, and the repeat pick is charged to its next turn. After a turn its
deficit is therefore above Q less two debits, and it owes no round while its
Q is at least twice the largest debit. Each spent decision of
cases 3 and 5 of section 5.4.5 takes a slot. A subscriber or queue that is
not alone ends a turn with its deficit above Q less one debit, so no spent
DRR decision is made while Q of every subscriber and queue with a sibling is
at least the largest debit. Below that, a packet of debit L that leaves a
subscriber or queue in debt costs it up to floor(L / Q) spent decisions, one
at each turn of its siblings, whether it is eligible or parked (five for a
1,520-byte debit at Q = 256), and its group keeps RD[p] while they are made,
because a spent decision neither debits nor rotates the group. Slot use can
then fall below 0.999.

5.4.4 Group level
~~~~~~~~~~~~~~~~~

The head read reads S(t-2). A priority decision takes the priority list. A
normal decision takes the committed list when it is not empty and the excess
list otherwise, whatever the group's band. The decision goes on with the head
subscriber of that list. When the list is empty the decision is spent and
its record holds no subscriber.

Lists are edited by the subscriber level of a decision and appended only at
the tail. An edit either removes the head, or moves it to the tail of the
same list (a rotation), or appends it to the tail of the other normal list
(a move). A move from the committed list removes the head, and a move from
the excess list leaves the head in place. A move is made only when the
subscriber is not a member of the target list already, and otherwise the
head is only removed or left in place. A subscriber can be a member of the
committed and the excess list of its group at the same time.

A normal decision that removes its head s from its list also unlinks s from
the other normal list of the group when s is a member of it, wherever s
stands there. There are two exceptions. The first is case 1 of section 5.4.5
when the margin of s is at or above zero and a class was found or waits, in
which s is moved to the excess list or stays in it. The second is a removal
from the committed list, in any case, while s is in debt and has normal
backlog, or normal backlog left after a move. s then stays in the excess
list when it is a member, because it repays its debt there (case 3 of
section 5.4.5), and is not moved to it otherwise. An unlink from the excess
list makes the deficit of s fresh when s has no normal backlog left, and
leaves it otherwise. The unlink takes s out of the
list and joins its predecessor to its successor, and it empties the list when s was
its only member. It is part of the list edit of the decision, so it is made
in the same cycle and is seen by every reader that sees the edit.

5.4.5 Subscriber level
~~~~~~~~~~~~~~~~~~~~~~

The subscriber level reads the state of the head subscriber s and of its
queues in the head read cycle t-2, including the updates applied in that
cycle, and the sent refill reads of section 5.4.7 as counted in cycle t-1. Each
class k of s is described by the flags below.

==========  ===============================================================
Flag        Meaning
==========  ===============================================================
Normal      Not class 0 of a subscriber with priority enable
Eligible    Queue margin at or above zero
Committed   Queue C_h at or above zero
Servable    The queue's cache can give a length now (section 5.4.7)
Waiting     The queue has backlog and is not servable
==========  ===============================================================

A subscriber or queue is in debt when its D (Q when fresh) is at or below
zero. s has normal backlog when one of its normal classes is servable or
waiting.

A priority decision finds class 0 when the subscriber has priority enable
and class 0 is servable and eligible, and it waits when class 0 is waiting
and eligible instead. A normal decision looks for a committed queue first:
the first class at or after CP that is normal, servable, eligible and
committed. Failing that it takes an excess candidate. A class is open when
it is normal, eligible, not committed, and servable or waiting. A class owes
when it is normal, not eligible, not committed, servable and in debt. The excess candidates are the open classes, and also the owing classes
when a class is open. The decision takes the first
candidate at or after XP, and it finds that class when the class owes or is
servable. A normal decision waits when any normal eligible class is waiting.

A head s of the excess list is alone when it is the only member of that list
as the head read sees it, with the appends of t-2. An excess queue is alone
when it is the only excess candidate. The deficit of an alone subscriber or
queue is not checked.

The outcome is the first of the cases below that applies.

1. The list is the committed list and C_h of s is below zero. The head is
   removed and the decision is spent. When the margin of s is at or above
   zero and a class was found or waits, s is moved to the excess list.
2. The margin of s is at or above zero, no class was found and one waits.
   The decision is spent. The head rotates in the committed list and stays
   in place in the priority and excess lists.
3. The list is the excess list, s is not alone, s is in debt and s has
   normal backlog. The head rotates, D is raised by Q of s and the decision
   is spent. This case holds whatever the margin of s, so a parked or
   exhausted subscriber in debt stays in the list and repays its debt, one
   quantum for each turn of its siblings.
4. The margin of s is below zero, or no class was found. The head is
   removed and the decision is spent. A removal from the excess list makes
   the deficit of s fresh when s is alone or has no normal backlog, and
   leaves it otherwise.
5. The class chosen is an excess queue in debt that is not alone. D of the
   queue is raised by its Q, XP is set to the class plus one and the
   decision is spent. The head stays in place. A chosen class that owes
   always meets this case when no earlier case applies.
6. Otherwise the head descriptor of the class moves.

The debit of a moved descriptor is its length plus the subscriber's
adjustment plus the port's wire overhead, and 0 when that is negative. A
deficit lowered by the debit below is lowered by 1 when the debit is 0, so
that a turn ends even when every debit is 0. The move makes the updates below.

* Queue and subscriber. The debit is added to the sums in flight and the
  counts are raised by one. The departures of the class are raised by one.
* Committed queue. CP is set to the class plus one.
* Excess queue, alone. D of the queue (Q when fresh) is lowered by the
  debit and, when it is then at or below zero, raised by the smallest
  multiple of Q that brings it above zero. XP is set to the class plus one.
* Excess queue otherwise. D of the queue (Q when fresh) is lowered by the
  debit. When it is then at or below zero it is raised by Q and XP is set to
  the class plus one, otherwise XP is set to the class.
* Queue fresh flag. Set when the moved descriptor was the queue's whole
  backlog as read in t-2, and cleared otherwise. A committed or
  priority move stores the deficit as read, so a fresh deficit is stored
  as Q.

After a move the subscriber keeps its place when its margin less the debit is
at or above zero and work of the list's kind remains. For the priority list
that is class 0 servable or waiting and eligible. For the normal lists it is
any normal class servable or waiting and eligible. The moved class counts as
servable only when its backlog read in t-2 was two or more, and as eligible
only when its margin less the debit is at or above zero. In the same way s
has normal backlog left after the move when a normal class other than the
moved one is servable or waiting, or the moved class had a backlog of two or
more. The list edit is then as follows.

* Priority and committed list. The head rotates when it keeps its place and
  is removed otherwise. D of s does not change.
* Excess list, when s keeps its place and C_h of s is at or above zero. The
  head stays in place, D of s does not change, and s is moved to the
  committed list. The head is kept because s then resumes its excess turn
  with its deficit when its C_h falls below zero again, even when the append
  that put it in the committed list came too late for this decision.
* Excess list, when s keeps its place, C_h of s is below zero and s is
  alone. The head stays in place and the deficit of s becomes fresh.
* Excess list, when s does not keep its place and is alone or has no
  normal backlog left. The head is removed and the deficit of s becomes
  fresh.
* Excess list otherwise. D of s (Q when fresh) is lowered by the debit, and
  when it is then at or below zero it is raised by Q and the turn of s
  ends. When s keeps its place, the head rotates at the end of a turn and
  stays in place otherwise. When s does not keep its place, the head
  rotates when D is still at or below zero, so that s repays its debt by
  case 3, and is removed otherwise.

5.4.6 Activations
~~~~~~~~~~~~~~~~~

A subscriber enters a list through an activation. The events below push an
activation of the subscriber into one of seven activation queues, in the
cycle X given in the table, unless the source filter below drops it.

==============  ===================================================  ===========
Queue           Pushed by                                            Cycle X
==============  ===================================================  ===========
Express         A release or wake-up activation of a subscriber      as source
                with priority enable, while fewer than 8 notice
                activations and fewer than 4 express activations
                wait
Class 0 notice  A notice of a class 0 queue in cycle N that finds    N + 2
                the queue's backlog empty when it is applied
Notice          The same for the other classes                       N + 2
Release         A headroom return after which the margins of the     T + 3
                queue and the subscriber are at or above zero, when
                one of them was below zero before or C_h of the
                subscriber rises from below zero to zero or more
Queue wake-up   A peak wake-up of a queue that is applied, or a      W + 1
                configuration return of a queue
Sub wake-up     A wake-up of a subscriber that is applied with a     W + 1
                headroom at or above zero, or a configuration
                return of a subscriber whose own P_h less the
                debit sum of S(W + 1) is at or above zero
Fill            A fill taken in cycle F whose queue has no cached    F + 2
                descriptor left when it is applied (section 5.4.7)
==============  ===================================================  ===========

T, W and F are defined in section 5.4.8, and W is the cycle T in which a
configuration return is taken. Releases, wake-ups and configuration returns
are pushed in phase 1 cycles. The express queue takes one push per cycle. When
more than one of a release, a subscriber wake-up and a queue wake-up qualify
for it in one cycle, it takes the first of them in that order, and the others
go to their own queues. A push that names the same subscriber as the newest
entry still waiting in the same queue (or served in that cycle) is dropped.
The activation of a configuration return is a wake-up activation in every
respect, express routing included.

A configuration return pushes its activation whatever the room of its queue,
so the token engine starts no configuration write of a queue (subscriber) in a
cycle c unless the queue (subscriber) wake-up activation queue held fewer than
28 activations at the start of c - 1. Wake-ups of the wheel are taken only
below the same mark, and a write's return is pushed before the next write can
start, so neither queue ever holds more than 29 activations. While a queue
(subscriber) write is at the token engine and its room flag is clear, the
token engine says so to the scheduler in the next cycle (``tok_sch_wait``),
and from the cycle after that the wheel's wake-ups are taken only while that
level's queue holds fewer than 27. The queue therefore falls below the mark at
its next service, and a write waits for room at most 24 slots for each entry
above 27, apart from withheld services (below).

The source filter drops an activation that could not append its subscriber
to any list it is not a member of yet. It decides in its filter cycle Y,
which is the push cycle X for notices and wake-ups and X - 1 = T + 2 for
releases. It reads the state S(Y) at the start of Y, that is after every
update of cycle Y - 1 and before any update of cycle Y. The list membership
is the exception: the filter takes it as cycle Y leaves it, after the pick
edit or the appends of that cycle. The rules are as follows:

* Notice. Dropped when the subscriber is a member of the priority list, for
  a class 0 notice of a subscriber with priority enable, and otherwise when
  it is a member of the committed or the excess list.
* Release. Pushed in X = T + 3 when the appends listed below would append
  the subscriber to at least one list. The appends take the backlog and
  priority enable of S(Y), the membership as above, and the C_h and margin
  that the release itself leaves (the release is applied in cycle Y = T + 2,
  so S(Y) does not hold it yet).
* Sub wake-up, committed. Dropped when the margin of the subscriber in S(Y)
  is below zero, or when it is a member of the committed list.
* Sub wake-up, peak. Dropped when the subscriber is a member of the normal
  list that its C_h in S(Y) selects (committed at or above zero, excess
  below), and is a member of the priority list or has no priority enable.
* Sub wake-up of a configuration return. As a peak one, with the C_h that
  the return sets in place of that of S(Y).

The priority enable that routes a release or a subscriber wake-up to the
express queue is read in S(Y). The counts of waiting notice and express
activations that the express queue checks are those of the push cycle X,
before the pushes and the service of cycle X. Queue wake-ups and fills are not
filtered. A dropped activation loses no append, because every later event
that lets the subscriber join a list pushes an activation of its own.

Up to two activations are served per slot, both in the phase 1 cycle P. An
activation pushed in cycle X can be served from cycle X + 1, so a queue that
holds only activations pushed in P counts as empty for every choice in P.
The queues of the table above are numbered in its order, and the notice
queues are the class 0 notice and the notice queue.

* First. The head of the first non-empty queue in the order class 0 notice,
  express, notice, release, queue wake-up, sub wake-up, fill.
* Second, express. The head of the express queue when it is not empty, the
  first was not taken from it, and either the flag EX is clear or no queue
  qualifies below.
* Second, otherwise. The head of the first non-empty queue, other than the
  first's, in the cyclic order class 0 notice, notice, release, queue
  wake-up, sub wake-up, fill, starting at the queue named by the second
  pointer RA.
* RA and EX. Both are cleared by reset (RA names class 0 notice). When a
  second activation is served, EX is set if it came from the express queue
  and cleared otherwise, and in the latter case RA is set to the queue after
  the second's. They do not change in a slot without a second activation.
* Table access. A table access of the scheduler (section 7.1) takes the
  place of the first when one waits, fewer than 16 notice activations wait,
  and the service of P - 2 was not withheld. The only activation of that
  slot is then the head of the first non-empty queue in the order of the
  first, it counts as the second for the appends and the signals of
  section 5.6, and RA and EX do not change. Such an access is served in
  P = D - 2, where D is the cycle of its ``sch_tbl_done``.
* Withheld service. The service of P is withheld when, for some list kind,
  the link buffer (below) holds a write at the start of P and the subscriber
  level in P makes a link write of that kind. A withheld service serves no
  second activation, and serves the first, or the only activation of a
  table access slot, only when it comes from a notice queue. RA and EX do
  not change. A table access itself is served as in any other slot.

Each served activation reads the state of its subscriber s in cycle P,
including the decision whose subscriber level runs in P, and appends in
cycle P + 1 as follows, when the margin of s is at or above zero:

* Priority list, when s has priority enable, class 0 has backlog (arrivals
  differ from departures) and s is not a member.
* Committed list, when C_h of s is at or above zero, s has normal backlog
  (the other classes, or class 0 without priority enable) and s is not a
  member.
* Excess list, when C_h of s is below zero, s has normal backlog and s is
  not a member. The deficit of s is kept.

Neither activation of a slot sees the appends of the other. When both name
the same subscriber, only the first appends. Otherwise both append in cycle
P + 1, and where both join the same list of the same group, the subscriber
of the first is placed ahead of that of the second.

A list kind is the priority, the committed or the excess list of every group
together. Each kind has a link buffer, empty after reset, that follows the
link writes of the kind:

* The subscriber level in a phase 1 cycle makes a link write of a kind when
  it rotates its head in a list of that kind with more than one member,
  moves its head to a non-empty list of that kind (section 5.4.5), or
  unlinks a subscriber that is neither the head nor the tail of a list of
  that kind as the edit finds it (section 5.4.4).
* An append makes a link write when the list it joins is not empty before
  it. For the second activation's append, a list that the first joins in
  the same cycle counts as not empty.
* When both activations served in P make a link write of one kind in P + 1,
  the buffer of that kind holds a write from the end of P + 1. It is
  emptied at the end of the first later cycle in which no other link write
  of its kind is made.

In a withheld service the buffer holds its write through P, and no second
activation can fill a buffer in P + 1, so a buffer never holds two writes.
The buffer has no effect on the lists other than the withheld services.

Each activation kind has a bound on its wait, in slots from the first phase
1 cycle after its push up to and including the cycle P in which it is
served, with k the activations ahead of it in its own queue. The bounds hold
under any load of events. For every kind except the class 0 notice, a
withheld service whose previous service was withheld too is not counted.

=======================  ==============  =======================================
Kind                     Bound (slots)   Largest k
=======================  ==============  =======================================
Class 0 notice           k + 1           31
Express                  4 (k + 1)       3
Notice                   24 (k + 1)      31
Release                  24 (k + 1)      127
Queue or sub wake-up     24 (k + 1)      28
Fill                     24 (k + 1)      15
=======================  ==============  =======================================

A class 0 notice is served in every slot. Every slot that serves no second
activation, apart from a withheld service after another, follows a slot
that serves one. In two slots that serve a second activation while express
waits, express is served at least once, and RA is used at least once, and
RA reaches every non-empty queue within six uses. A run of withheld services
needs a notice activation that joins a non-empty list of the held kind in
every slot. The edit of each such slot rotates a list of that kind, moves a
subscriber into it or unlinks one from it, and an unlink also removes its
subscriber from the other normal kind. The members of the held kind, less
those of the other normal kind when the held kind is a normal one, therefore
rise by at least one in every slot of the run, and the run ends within
2 x NUM_SUBSCRIBERS slots. The Electra-TM Architecture, Section 8.5, gives
the argument for each kind.

An append in cycle P + 1 comes after the list edit of the decision reported
in P + 1 and before the edit of the decision reported in P + 3. It is in
S(P + 2), so the group check and the head read of the decision reported in
P + 5 see it, and the port select first sees it for the decision reported in
P + 7. Two
appends of one activation go to different lists, so their order does not
matter. Note that an activation checks only the subscriber's margin, so a
subscriber whose backlog sits in queues that are not eligible is appended
and then removed by its first decision (case 3 of section 5.4.5).

5.4.7 Head-length cache
~~~~~~~~~~~~~~~~~~~~~~~

The descriptors of a queue that have been notified and not picked are its
backlog. The oldest of them, up to eight, are cached and the rest are
uncached. A notice is cached when the queue has no uncached descriptor and
fewer than eight cached ones, and is uncached otherwise. A fill caches the
oldest uncached descriptor. A pick takes the oldest cached one. A notice is
applied in the cycle after its ``qtb_sch_len_valid``, after the pick whose
subscriber level runs in that cycle.

Fills are applied in the order of their ``dsc_sch_refill_valid``. A fill is
taken in the first cycle in which no notice arrives, fewer than 12 fill
activations wait and no append scrub is due, at the earliest in the cycle of
its ``dsc_sch_refill_valid`` and after the cycle that took the fill before
it. It is applied in the cycle after it is taken. Up to four fills wait in
this way.

The append word of class k is read in every cycle in which a notice of a
class k queue arrives or a fill of a class k queue is taken. An append scrub
is due in a cycle when the append word of some class has been read in each
of the 4,096 cycles before it, because its scrubber (section 11.2) then
needs a cycle without a read. While it is due no fill of any class is taken,
and it stops being due after the first cycle in which that class has no
read. A notice is never held, so a scrub delays the next fill by one or two
cycles.

The uncached descriptors are read from the store through eight refill chains,
each owned by one queue while it has reads owed (Electra-TM Architecture,
Section 8.8). A chain reads the link of the last cached descriptor, the
cache-tail, so while uncached descriptors remain, the cache-tail is picked
only after the read of its link has been sent. A read of a queue is
sent from the cycle after its ``dsc_sch_refill_sent`` until the cycle in
which the fill that answers it is applied, both included. The queue of a sent
read is that of the latest ``sch_dsc_refill_valid`` with
``sch_dsc_refill_start`` on the chain ``dsc_sch_refill_sent_chain``.

A queue is servable for a decision reported in t when, after the notices,
fills and picks applied up to t-2, it has two or more cached descriptors, or
exactly one and either no uncached descriptor or a read sent in cycle t-1. A
queue with backlog that is not servable is waiting. A queue that has held at
most eight descriptors of backlog since it was last empty has no uncached
descriptor, so it is servable exactly when its backlog is not zero. A model
that does not follow the fills and sent reads accepts either servable or
waiting for any other queue with backlog.

5.4.8 Timing of inputs
~~~~~~~~~~~~~~~~~~~~~~

Each input updates the scheduler state in a fixed cycle after its event, and
each stage of a decision reads the state of its own cycle (section 5.4.1).
The table below gives the cycle of each update and the first decision that
can see it, as the cycle t of its record.

===========================  ==============================  =========  ============================
Event                        Update                          Applied    First record that sees it
===========================  ==============================  =========  ============================
Notice, cycle N              Cache and arrivals of the       N + 1      t >= N + 3
(``qtb_sch_len_valid``)      queue
Notice, cycle N              Activation (section 5.4.6)      N + 2      t >= N + 10 (N even),
                                                                        N + 11 (N odd), when served
                                                                        at once
Fill, taken in F             Cache of the queue              F + 1      t >= F + 3
(``dsc_sch_refill_valid``)
Fill, taken in F             Activation (section 5.4.6)      F + 2      t >= F + 10 (F even),
                                                                        F + 11 (F odd), when served
                                                                        at once
Refill read sent, cycle S    Sent reads of the queue         S + 1      t >= S + 2
(``dsc_sch_refill_sent``)
Headroom, taken in T         Queue and subscriber P_h, C_h   T + 2      t >= T + 4
(``tok_sch_valid``)          and sums, tag freed
Headroom, taken in T         Group P_h, C_h, margin, count   T + 2      check: t >= T + 6,
                                                                        port select: t >= T + 8
Headroom, taken in T         Activation                      T + 3      t >= T + 12
Release, cycle R             Credit of the decision's port   R          t >= R + 5
(``deq_rel_valid``)          and class
Release, cycle R             Normal debits in flight of the  R          port select: t >= R + 6
                             port, for a normal decision
Group wake-up, cycle W       Group P_h or C_h and margin     W          check: t >= W + 4,
                                                                        port select: t >= W + 6
Queue or subscriber          P_h or C_h                      W + 1      t >= W + 4
wake-up, cycle W
Queue or subscriber          Activation                      W + 1      t >= W + 10
wake-up, cycle W
Configuration return,        Queue or subscriber P_h and     T + 1      t >= T + 4
taken in T                   C_h
(``tok_sch_cfg``)
Configuration return,        Group P_h, C_h and margin       T + 2      check: t >= T + 6,
taken in T                                                              port select: t >= T + 8
Configuration return,        Activation                      T + 1      t >= T + 10
taken in T
Queue write request, first   Queue or subscriber clamp       A + 1      t >= A + 3
cycle A
(``cfg_tbl_sch_valid``)
Subscriber or group write    Subscriber clamp, group         S + 2      t >= S + 4
access, cycle S              release clamp from S + 1
Group write access, cycle S  Group clamp return, taken in    S + 3      check: t >= S + 7,
                             S + 1                                      port select: t >= S + 9
Table write, done in D       Subscriber and queue fields     D - 1      t >= D + 1
(``sch_tbl_done``)
Table write, done in D       Group weight                    D - 1      group update: t >= D + 1
Table write, done in D       Group port                      D - 1      port select: t >= D + 5
Normal pick reported in t    Normal debits in flight of its  t          port select: t' >= t + 6
                             port (section 5.5)
Handshake, cycle H           Budget of its port              H          port select: t >= H + 7
===========================  ==============================  =========  ============================

A fill is taken in the cycle F given in section 5.4.7.

A headroom return is taken in T, the first phase 0 cycle at or after its
``tok_sch_valid`` in which no older headroom return waits. Headroom returns
are taken one per slot in arrival order. A configuration return is taken in
the first phase 0 cycle after its ``tok_sch_valid`` in which no older headroom
return waits, together with the headroom return taken in that cycle, if any,
which is newer. A configuration return therefore delays no headroom return,
and one taken in T is applied after every return that arrived before it and
before every return that arrives after it. In T the scheduler does not take a
wake-up of the level of the configuration return (``sch_whl_wake_ready`` low).
A configuration return sets P_h and C_h of its node, whatever is in flight,
and leaves the sums and counts. At the group level it is dropped when the
headroom return taken in the same cycle T is of the same group, because that
return carries the newer bucket. A wake-up is taken in a cycle W in which its
valid and ready are both high, which is always a phase 0 cycle. A peak wake-up
is applied only to a node with no decision in flight. For a group that is a
count of zero in W, where a spent decision reported in W no longer counts, and
no headroom return of the group applied in W. For a queue or subscriber it is
a count of zero in W, after a headroom return applied in W, and no move of the
node in W + 1. A committed wake-up is applied whatever the count. A group
wake-up of either kind is dropped when a headroom return or a configuration
return of the same group is applied in W, because the return carries the newer
bucket. An applied wake-up sets the headroom of its kind, and a peak wake-up
sets the margin to the headroom.

A write of QUEUE_CFG, SUB_CFG or GROUP_CFG whose new peak rate is limited or
whose new committed rate is zero is pending from its start to the end of the
cycle T in which its configuration return is taken. A QUEUE_CFG write starts
in A, the first cycle of ``cfg_tbl_sch_valid`` for it. The scheduler's own
access of a SUB_CFG or GROUP_CFG write is made in a phase 1 cycle S, and its
``sch_tbl_done`` follows in S + 2. Such a write starts in S + 1 when the
access does not refuse it, and a refused write is never pending. The scheduler
refuses no QUEUE_CFG write. The token engine is requested after
``sch_tbl_done`` for these tables and no earlier than A for a queue, so K >=
S + 4 and K >= A + 1, and every decision after K is held. Decisions between
the start and K are held as well. Writes are serialized, so at most one is
pending. B is the new peak burst in bytes ((256 + F) x 2^E). A pending write
edits no list, pushes no activation, spends no slot and changes no deficit.

* Queue or subscriber. A decision whose head read is after the start of the
  write and at or before T, and whose head subscriber is the node or holds the
  queue, reads the margin of that node as the lower of P_h and B (P_h for an
  unlimited new peak rate), less the debit sum. The same holds for every
  margin after the debit. C_h of the node reads as -1 when the new committed
  rate is zero. Activations and their source filter read P_h and C_h as
  stored.
* Group. A GROUP_CFG write that starts in S + 1 takes a clamp return of the
  group in S + 1. A clamp return is a configuration return taken in S + 1 in
  every respect of this section. Its P_h is P_h of S(S + 2), which holds a
  headroom return applied in S + 1, lowered to B when above it and kept as it
  is for an unlimited new peak rate. Its C_h is below zero when C_h of that
  state is below zero or the new committed rate is zero. No group wake-up is
  taken in S + 1 of a GROUP_CFG write that meets the first sentence of this
  section, whether the access refuses it or not.
* Every group headroom return and group wake-up of the pending node taken
  while the write is pending, before T, is applied with its peak headroom
  lowered to B when above it (for a limited new peak rate), and with a
  committed headroom of -1 when the new committed rate is zero.

A configuration return of the node replaces the clamp with the exact values,
and a headroom return or wake-up taken in T or later is not clamped.

A wake-up changes no deficit and no owed count. The rounds of a parent pass
a parked node, so a node that parks after each packet repays the deficit of
its last packet during the park. After its wake-up it waits only for the
rounds that its siblings have not taken yet (sections 5.4.3 and 5.4.5).

A headroom return sets P_h and C_h of the queue, subscriber and group of its
tag and lowers their sums in flight by the decision's debit and their counts
by one. Where the activation column says "when served at once", a later
record is also correct when the activation waited behind others (section
5.4.6).

Taken together, the required outcome of every slot is a function of the
events before it: the state each stage reads is the reset state updated by
every earlier decision and by every event applied before that stage's cycle,
in the cycles of the table above, and by the activations served in the
order of section 5.4.6. The only freedoms left to the design are an unused
slot while decisions are held, and the servability of a queue with uncached
descriptors, and so the cycle of a fill activation, where a model does not
follow the fills and the sent refill reads. A model that does not mirror the
activation queues takes the cycle of each append from the list appends of
section 5.6 instead.

5.5 Port budget
---------------

Each port has a signed byte budget that starts at 0 after reset, is refilled
every cycle by PORT_RATE, capped at PORT_BURST, and debited by the debit of
every release on the port in its handshake cycle. A port presents a new
descriptor only while it is not paused and its budget is at or above zero.
Pause takes effect three cycles after it is asserted (synchronizer) and
never withdraws a descriptor already presented.

The budget also holds back normal decisions, so that normal descriptors do
not pile up in staging ahead of priority work that shares their nodes. A
normal decision is made for a port only while the port's budget ahead, less
the debits of the port's normal decisions in flight, is at or above zero.
The budget ahead is the budget refilled for 16 more cycles by PORT_RATE and
capped at PORT_BURST, which is about the time from a decision to its
descriptor reaching the arbiter. A normal decision that moves a descriptor is
in flight from its record to its ``deq_rel_valid``.

For the port select in cycle c, the budget ahead is formed from the budget at
the start of cycle c-2, which holds the handshakes up to c-3, refilled by 16
times PORT_RATE, capped at PORT_BURST and rounded down to whole bytes. The
debits in flight are those of the port's normal decisions reported up to c-2
whose ``deq_rel_valid`` has not come by c-2. A decision reported in t has its
port select in t-4, so the next two normal decisions do not see its debit,
and up to two normal decisions can be made beyond the limit. The decision
credits still bound the staging FIFOs, and priority decisions are not held
by the budget.

5.6 Decision monitor
--------------------

The decision monitor is a set of internal signals of ``etm_top`` for
verification. ``sch_mon_valid`` is high for one cycle for every decision
slot used. ``sch_mon_spent`` is high with it for a decision that moves no
descriptor (a DRR skip, a wait or a head correction). ``sch_mon_data`` holds the
decision record below. ``sch_dec_valid`` and ``sch_dec_data`` carry the same
record for decisions that move a descriptor.

======  ======  ==========================================================
Bits    Name    Meaning
======  ======  ==========================================================
6:0     TAG     In-flight tag
8:7     PORT    Port
9       PRIO    Priority credit class
18:10   GROUP   Group
32:19   SUB     Subscriber
48:33   QUEUE   Queue
62:49   LEN     Packet length
77:63   DEBIT   Debit (length, adjustment and overhead)
80:78   CFLAG   Committed service at queue (78), subscriber, group (80)
82:81   GBAND   Band of the group at its port
84:83   SBAND   Band of the subscriber in its group
86:85   QBAND   Band of the queue in its subscriber
======  ======  ==========================================================

Band codes are 1 priority, 2 committed and 3 excess.

GBAND is the band of the candidate group. SBAND is priority for a priority
decision and otherwise committed when C_h of the subscriber was at or above
zero in the head read and excess when it was below, whichever list the
subscriber came from. QBAND is the band in which the queue was taken. CFLAG
bit 80 is set when C_h of the group was at or above zero at the group check
and GBAND is not excess. Bit 79 is set when C_h of the subscriber was at or
above zero, and bit 78 when C_h of the chosen queue was. The token engine
debits the committed buckets of exactly these levels (section 5.2).

A spent record holds the fields that its decision reached. A decision that
found its list empty holds PORT, PRIO, GROUP and GBAND. A decision spent at
the subscriber level adds SUB, SBAND and bit 79, and when a class was found
(cases 1, 3 and 5 of section 5.4.5) QUEUE, LEN,
DEBIT, QBAND and bit 78 as well. TAG has no meaning in a spent record.

Of the events that change the scheduler's state (section 5.4.8), only the
release is fixed to a port: ``deq_rel_valid`` follows the dequeue handshake by
one cycle. A length notice follows the enqueue handshake after a delay that
depends on admission and the queue table, a headroom return follows its
release within eight cycles, wake-ups come from the timing wheel, and a table
write reaches the scheduler some cycles after its AXI4-Lite handshake. The
internal interfaces below carry these events, so that a model can time them
exactly. They are signals of ``etm_top``, except the list appends, which are
signals of its scheduler instance ``u_sch``. Index l of the wake-up arrays and
``tok_sch_level`` are 0 for queues, 1 for subscribers and 2 for groups.

==================================  ======  ================================================
Signal                              Width   Meaning
==================================  ======  ================================================
qtb_sch_len_valid                   1       Length notice
qtb_sch_len_queue                   16      Queue of the notice
qtb_sch_len_desc                    16      Descriptor of the notice
qtb_sch_len_len                     14      Length of the notice
deq_rel_valid                       1       Release, one cycle after the dequeue handshake
deq_rel_data                        138     Fetched record, with the decision record in
                                            bits 86:0
tok_sch_valid                       1       Headroom or configuration return
tok_sch_cfg                         1       The return is a configuration return
tok_sch_level                       2       Level of a configuration return
tok_sch_node                        16      Node of a configuration return
sch_tok_room                        2       Room for a configuration return's activation,
                                            queue (bit 0) and subscriber (bit 1)
tok_sch_wait                        2       A queue (bit 0) or subscriber (bit 1) write
                                            waits for that room
tok_sch_tag                         7       Tag of the returned decision
tok_sch_hr                          156     Queue P, queue C, subscriber P, subscriber C,
                                            group P, group C headroom from bit 0, 26 bits
                                            each, signed whole bytes. A configuration
                                            return fills only the two fields of its level
whl_sch_wake_valid[l]               1       Wake-up offered
sch_whl_wake_ready[l]               1       Wake-up taken when high with valid
whl_sch_wake_node[l]                16      Node number
whl_sch_wake_kind[l]                1       0 peak, 1 committed
whl_sch_wake_hr[l]                  26      Headroom of the wake-up
sch_tbl_done                        1       Table command done at the scheduler
sch_tbl_busy                        1       Command refused for a guarded field (with done)
sch_dsc_refill_valid                1       Refill request to the store
sch_dsc_refill_chain                3       Chain of the request
sch_dsc_refill_start                1       The request starts the chain
sch_dsc_refill_queue                16      Queue of the chain, with start
dsc_sch_refill_sent                 1       Refill read issued by the store
dsc_sch_refill_sent_chain           3       Chain of that read
dsc_sch_refill_valid                1       Fill returned
dsc_sch_refill_queue                16      Queue of the fill
deq_sch_budget                      104     Budget ahead of each port, 26 bits each
                                            from port 0, signed whole bytes
u_sch.app_valid                     3       List appends of the first activation in this
                                            cycle, bit 0 priority, 1 committed, 2 excess
u_sch.aux_sub                       14      Subscriber of those appends
u_sch.app_second_valid              3       List appends of the second activation, which
                                            is the only one in the slot of a table access
u_sch.app_second_sub                14      Subscriber of those appends
cfg_tbl_write                       1       Table request is a write
cfg_tbl_id                          4       Table of the request (0 to 2 for a commit)
cfg_tbl_index                       16      Node of the request
cfg_tbl_wdata                       128     Entry written
cfg_tbl_tok_valid                   1       Table request to the token engine
cfg_tbl_sch_valid                   1       Table request to the scheduler
u_cfg.seq_commit                    1       The table request belongs to a commit
u_cfg.seq_done                      1       Table operation done at the configuration unit
==================================  ======  ================================================

The request fields are held from the first valid to the last done of an
operation, so a model reads the table write that reaches the scheduler
(``sch_tbl_done``) from them. The write of a commit starts in the first
cycle of ``cfg_tbl_tok_valid`` with ``cfg_tbl_write`` and
``u_cfg.seq_commit`` high, and ends in the cycle in which ``u_cfg.seq_done``
is high with both. The token engine applies the new codes at one cycle K of
that window. A release whose dequeue handshake is before cycle K uses the old
codes, and one whose handshake is in cycle K or later uses the new codes.
The window and the handshakes are counted in the same cycles (TIME), and no
shift between them is needed. The configuration return of the write is
valid in K + 7. The token engine stamps the write with K and a
release with its handshake cycle, and a release takes the token engine in
the cycle after its handshake, ahead of a write, so a write is never applied
in the cycle that follows the handshake of a release.

The list appends are given so that a model that does not mirror the
activation queues can place each append exactly. A model that uses them
still checks every append against the rules of section 5.4.6 and checks
that no activation it expects is missing for longer than the activation
queues can hold it.

6. Registers
============

The registers are 32 bits wide at the byte addresses below. Reading an
unmapped address returns 0 with SLVERR. Writing an unmapped address or a
read-only register returns SLVERR and changes nothing. WSTRB is honoured byte
by byte. Reserved bits read as 0.

The AXI4-Lite slave applies one write at a time. While a write is applied or
its response waits, the slave can accept one further write address and
write data, but it does not apply that write until the response of the
previous write has been taken (BVALID and BREADY high). Writes therefore take
effect, and are answered, in the order of their handshakes. Reads are
handled in the same way among themselves.

=============  ==============  ======  ==========  ===========================
Address        Name            Access  Reset       Fields
=============  ==============  ======  ==========  ===========================
0x0000         ID              RO      0x45544D10
0x0004         BUILD           RO      build       [4:0] log2 subscribers,
                                                   [11:8] queues per
                                                   subscriber, [20:16] log2
                                                   descriptors
0x0008         CTRL            RW      0           [0] ENABLE, [1] MODE_100G
0x000C         STATUS          RO      0x4         [0] INIT_DONE, [1] FATAL,
                                                   [2] DRAINED, [3] ENABLE
0x0010         MAX_LEN         RW      9216        [13:0] bytes
0x0014         POOL_SIZE       RW      build       [16:0], reset is the number of
                                                   descriptors
0x0018         PRIO_RESERVE    RW      0           [16:0]
0x001C         DYN_SHIFT       RW      0x210       [3:0] green, [7:4] yellow,
                                                   [11:8] red
0x0020         INT_STATUS      W1C     0           Interrupt causes (section 8)
0x0024         INT_ENABLE      RW      0           Same bits
0x0028         EVENT           RO      0           [31] valid, [21:20] color,
                                                   [19:16] reason, [15:0]
                                                   queue; a read pops
0x002C         EVENT_LOST      RO/WC   0           [15:0] lost events,
                                                   saturating
0x0030         DROP_INVALID    RO/WC   0           [31:0] invalid-queue drops
0x0034         TIME            RO      0           Cycle counter
0x0080         TBL_CMD         RW      0           [3:0] table, [8] write,
                                                   [9] clear
0x0084         TBL_INDEX       RW      0           [15:0] entry index
0x0088         TBL_STATUS      RO      0           [0] busy, [3:1] result
0x0090-0x009C  TBL_DATA0..3    RW      0           Entry bits 0-127
0x00A0         SHD_COMMIT      RW      0           [15:0] node, [17:16] level;
                                                   a write commits the node
0x00A4         SHD_STATUS      RO/WC   0           [3:0] QUEUED, [8] FULL,
                                                   [9] REPEAT, [10] ERROR,
                                                   [31:16] APPLIED
0x00A8         SHD_ERROR       RO      0           [15:0] node, [17:16] level
0x0100+16p     PORT_RATE       RW      0x07D0      [15:0] bytes per cycle,
                                                   8.8 fixed point
0x0104+16p     PORT_BURST      RW      16384       [23:0] bytes
0x0108+16p     PORT_OVERHEAD   RW      20          [7:0] wire overhead bytes
0x010C+16p     PORT_QUANTUM    RW      256         [15:0] DRR quantum unit
0x0200+8t      ECC_COUNT       RO/WC   0           [15:0] corrected, [31:16]
                                                   uncorrectable, saturating
0x0204+8t      ECC_ADDR        RO      0           [15:0] address, [29:28]
                                                   level (table 15), [30]
                                                   uncorrectable, [31] valid
0x0278         SHD_ECC_COUNT   RO/WC   0           ECC_COUNT of table 15:
                                                   [15:0] corrected, [31:16]
                                                   uncorrectable, each the
                                                   saturating sum over the
                                                   three shadow RAMs
0x027C         SHD_ECC_ADDR    RO      0           ECC_ADDR of table 15:
                                                   [15:0] entry index,
                                                   [29:28] level (0 queue,
                                                   1 subscriber, 2 group),
                                                   [30] uncorrectable, [31]
                                                   valid
0x0300         CLOSED_COUNT    RO/WC   0           [3:0] queues, [11:8]
                                                   subscribers, [19:16] groups
                                                   listed, [31:24] LOST,
                                                   saturating
0x0340+4n      CLOSED_NODE     RO      0           [15:0] node, [31] valid
=============  ==============  ======  ==========  ===========================

RO/WC registers are cleared by any write, which returns OKAY. In SHD_STATUS
only REPEAT and ERROR are cleared, and SHD_ERROR is cleared with ERROR.
TBL_CMD and SHD_COMMIT read back the last value written, refused or not.
CTRL.ENABLE starts and stops scheduling decisions. Descriptors are admitted whether or
not the block is enabled. A write that changes CTRL.MODE_100G while ENABLE
is 1 (before or after the write) or while STATUS.DRAINED is 0 returns SLVERR
and changes nothing. In 1x100G mode (MODE_100G = 1) every group is served on
port 0 whatever its port field, and software sets PORT_RATE of port 0 to
31.25 bytes per cycle (0x1F40). A write of PORT_QUANTUM below 256 returns
SLVERR and changes nothing. DRR decisions take no slot of their own while
every quantum is large enough for the debits on the port (section 5.4.3). STATUS.DRAINED is 1 when no descriptor is stored
or in flight. The port p registers are at 0x0100 plus 16 times p.
STATUS.FATAL is 1 in the fatal state (section 11.6). The ECC registers of
table t (section 11.1) are at 0x0200 plus 8 times t for t from 0 to 15, and
a write to ECC_COUNT clears both counters and ECC_ADDR of that table. Bits
29:28 of ECC_ADDR read as 0 for tables 0 to 14. SHD_ECC_COUNT and
SHD_ECC_ADDR are the ECC_COUNT and ECC_ADDR of table 15, the shadow RAMs of
the queue, subscriber and group levels (section 11.1). A write of any value
to SHD_ECC_COUNT clears the counters and the captured address of all three
RAMs together, and a write to SHD_ECC_ADDR returns SLVERR and changes
nothing, as for every ECC_ADDR. The counts of SHD_ECC_COUNT raise
INT_STATUS.ECC_CORR and ECC_UNCORR like those of every other table.
CLOSED_NODE n is slot n mod 8 of the closed list of level n / 8 (0 queue,
1 subscriber, 2 group), for n from 0 to 23, and a write to CLOSED_COUNT
clears LOST (section 11.5).

7. Tables
=========

7.1 Access
----------

Tables are reached through the indirect registers. Software writes
TBL_INDEX and, for a write, TBL_DATA0 to TBL_DATA3, then writes TBL_CMD with
the table number, the write bit and, for a counter read, the clear bit. The
AXI4-Lite write response of TBL_CMD
is returned when the command has completed: OKAY, or SLVERR when it was
refused. TBL_STATUS holds the result of the last command, and a read command
leaves the entry in TBL_DATA0 to TBL_DATA3. A write writes every field of the
entry. While initialization runs, commands wait. A command also waits until
every commit accepted before it has been applied (section 7.4). When the
scheduler serves the command's table access in the first slot in which it
waits, the write response of TBL_CMD is asserted within 57 cycles of the
latest of the write's address handshake, its data handshake and the previous
write response's handshake, plus that wait and every cycle in which a queue or
subscriber configuration write waits for room for its activation (section
5.4.6). The longest case is a configuration write, whose token engine access
waits for the reciprocals of its rates and then up to 25 cycles for its lane.
The scheduler holds a waiting table access in every slot in which 16 or more
notice activations wait or the service of the slot before was withheld
(section 5.4.6), and each such slot adds two cycles. The number of these
slots is not bounded, so under load the time of a command is not bounded.

=======  ===================  =======================================
Result   Name                 Cause
=======  ===================  =======================================
0        OK                   Done
1        BAD_INDEX            Index beyond the table of this build
2        NODE_BUSY            Guarded field changed on a busy node
3        BAD_TABLE            Unknown or unbuilt table, or a write to a
                              read-only table
4        ECC_ERROR            Read of a shadow entry whose word has an
                              uncorrectable error
=======  ===================  =======================================

When a command names a bad table and an index beyond it, the result is
BAD_TABLE.

A refused command writes nothing. ECC_ERROR is answered with SLVERR like a
refusal, and the entry is left in TBL_DATA0 to TBL_DATA3 as stored, which can
be wrong in any field. A guarded field is a subscriber's group or
priority enable, or a group's port. A change of a guarded field is accepted
only while the node is idle: no descriptor stored in it, no decision in
flight through it and not parked (its peak bucket at or above zero as last
seen by the scheduler).

7.2 Table numbers and entries
-----------------------------

The tables are listed below. Bit n of an entry is bit n mod 32 of
TBL_DATA(n / 32).

=====  ==============  =======  ============================
Table  Name            Index    Access
=====  ==============  =======  ============================
0      QUEUE_CFG       queue    read and write
1      SUB_CFG         sub      read and write
2      GROUP_CFG       group    read and write
3      QUEUE_BUCKET    queue    read only
4      SUB_BUCKET      sub      read only
5      GROUP_BUCKET    group    read only
6      QUEUE_STATS     queue    read only, read-and-clear
7      SUB_STATS       sub      read only, read-and-clear
8      QUEUE_DROPS     queue    read only, read-and-clear
9      SUB_DROPS       sub      read only, read-and-clear
10     QUEUE_SHADOW    queue    read and write
11     SUB_SHADOW      sub      read and write
12     GROUP_SHADOW    group    read and write
=====  ==============  =======  ============================

Tables 13 to 15 are unknown and answer BAD_TABLE.

The configuration entries hold the fields below. Every field not listed
reads as 0.

========  ======================  ===========  ==========================
Bits      Field                   Tables       Reset
========  ======================  ===========  ==========================
16:0      Static maximum          QUEUE        number of descriptors
31        Enable                  QUEUE        1
8:0       Group                   SUB          0
16        Priority enable         SUB          0
31:24     Adjustment (signed)     SUB          0
1:0       Port                    GROUP        0
47:32     Peak rate code          all three    0xFFFF (unlimited)
63:48     Committed rate code     all three    0x0000 (zero)
75:64     Peak burst code         all three    0xFFF
91:80     Committed burst code    all three    0xFFF
103:96    Weight                  all three    1 (0 acts as 1)
120:104   Static maximum          SUB          number of descriptors
========  ======================  ===========  ==========================

A shadow entry holds the peak and committed rate codes, the peak and
committed burst codes and the weight, at the bit positions of the
configuration entry. Its reset values are those of the configuration entry.
A shadow write writes these five fields and ignores the other bits, which
read as 0.

The bucket entries hold the stored state, not refilled to the read time.

========  ==========================================
Bits      Field
========  ==========================================
31:0      Committed bucket, whole bytes, signed
63:32     Peak bucket, whole bytes, signed
95:64     Timestamp
103:96    Committed bucket fraction (1/256 bytes)
111:104   Peak bucket fraction
========  ==========================================

The bucket is the whole bytes plus the fraction over 256, so -0.5 bytes
reads as -1 and 128.

7.3 Counters
------------

Every queue and every subscriber has four 64-bit counters: packets and
bytes sent, packets and bytes dropped. A release adds one packet and its
LENGTH to the sent counters of its queue and subscriber. A drop for any
reason other than INVALID_QUEUE adds one packet and its LENGTH (0 for a
ZERO_LENGTH drop) to the dropped counters of its queue and subscriber.
Counters are zero after initialization and wrap from 2^64 - 1 to 0. Their
entries are laid out as follows.

========  ======================================
Bits      Field
========  ======================================
63:0      Packets
127:64    Bytes
========  ======================================

A read with the clear bit set returns the entry and sets both counters of
the entry to zero in one operation. The clear bit is ignored by the other
tables and by writes.

7.4 Shadow tables and commits
-----------------------------

Every queue, subscriber and group has an active configuration entry (tables
0 to 2), which the block uses, and a shadow entry (tables 10 to 12). A
shadow write changes nothing that traffic sees. A commit copies the shadow
rates, bursts and weight of one node into its active entry and leaves every
other field of the entry and the shadow entry as they are. Software reads
either copy through its own table.

A write to SHD_COMMIT names one node by its level (0 queue, 1 subscriber,
2 group) and its index, and queues a commit of that node. While fewer than
eight commits are queued, the commit is counted in SHD_STATUS.QUEUED three
cycles after the AXI4-Lite handshake of the write, and BVALID with OKAY
follows two cycles later. With eight queued the response waits until the
oldest is applied. A write with level 3
or an index beyond the level's table returns SLVERR and queues nothing. The
commit queue holds eight commits and applies them one at a time in the
order of their handshakes, in the background. A commit is applied as the
configuration write of section 5.2 with the shadow fields, at the cycle K
given in section 5.6. A release whose handshake is before cycle K uses the
old codes, and one whose handshake is in cycle K or later uses the new
codes. A new weight is used from the node's next DRR quantum,
because a deficit already granted is kept. A commit never changes a guarded
field (section 7.1), so the scheduler never refuses it.

SHD_COMMIT can be written at any time after reset, including the first
cycle in which the AXI4-Lite port accepts a write. A commit written during
initialization is queued and counted in QUEUED as usual, and is applied
after initialization ends (section 9). It then reads the shadow entry as
the clear left it, so a commit written before any shadow write applies the
reset configuration.

A commit is applied within 400 cycles of the latest of its own handshake,
the end of initialization and the application of the commit before it, when
the scheduler serves its table access in the first slot in which it waits,
plus the cycles in which its token engine write waits for activation room
(section 5.4.6). Every slot that holds the access adds two cycles, and the
number of such slots is not bounded under load (section 7.1).
Under full traffic a commit takes about 50 cycles (Electra-TM Verification
Plan, section 5). A commit of a
node whose previous commit is still queued waits in the queue behind it and sets
SHD_STATUS.REPEAT, and both apply the same shadow values, because a shadow
write waits for the queue to empty. The status register is described below.

=======  ==========  ==================================================
Bits     Field       Meaning
=======  ==========  ==================================================
3:0      QUEUED      Commits accepted and not yet applied, 0 to 8
8        FULL        QUEUED is 8
9        REPEAT      A commit was queued while an earlier commit of the
                     same node was queued. Cleared by any write
10       ERROR       A commit found an uncorrectable error in its shadow
                     word and was not applied. Cleared by any write
31:16    APPLIED     Commits applied since reset, wrapping, refused
                     commits of bit 10 included
=======  ==========  ==================================================

A commit whose shadow read finds an uncorrectable error writes nothing, so
the node keeps its active entry and traffic keeps its rates. The error is
counted in ECC table 15 (section 11.1), ERROR is set, the commit counts in
APPLIED and the queue moves on to the next commit. SHD_ERROR holds the level
and index of the first such commit after ERROR was last cleared. Software
writes the shadow entry again and commits the node once more.

A write to table 0, 1 or 2 applies every field at once, as without the
shadow tables, and also writes the rates, bursts and weight into the shadow
entry of that node, so a later commit never brings back older values. A
refused write changes neither copy.

Ports have no shadow entry. A port's rate and burst are each one register,
and the port byte budget is refilled every cycle at the current value, so a
write of either takes effect in the next cycle without disturbing the budget.

8. Interrupts
=============

``irq`` is high while any bit of INT_STATUS is set together with its bit of
INT_ENABLE. A cause sets its bit, and software clears it by writing 1.

===  ============  =================================================
Bit  Name          Set when
===  ============  =================================================
0    EVENT         A drop event is written to the event FIFO
1    EVENT_LOST    A drop event is lost because the FIFO is full
2    FATAL         The block enters the fatal state
3    ECC_CORR      A protected table counts a corrected error
4    ECC_UNCORR    A protected table counts an uncorrectable error
5    INIT_DONE     Initialization has completed
===  ============  =================================================

The event FIFO holds 16 drop events. Reading EVENT pops the oldest one, and
returns 0 when the FIFO is empty.

9. Reset and initialization
===========================

``rst_n`` is asserted asynchronously and released synchronously inside the
block, two cycles after it rises. While it is asserted every stream is idle:
enqueue TREADY, dequeue TVALID and free-return TVALID are low, and the
AXI4-Lite port accepts nothing. Every register returns to its reset value and
every stored descriptor is lost (the buffer manager reclaims the handles).

After reset an initialization sequence writes every table, the counters
included, which takes about as many cycles as the larger of the queue and
descriptor counts (65,536 in the default build). The AXI4-Lite port accepts
and answers register accesses from the first cycle after the internal reset
is released. Table commands and commits wait until initialization ends,
and enqueue TREADY stays low until then. STATUS.INIT_DONE and
INT_STATUS.INIT_DONE rise when it ends. A transfer offered in the first
cycle in which TREADY is high is accepted normally.

10. Concurrent requests
=======================

The outcomes below hold where requests meet on one address or resource.

* Enqueue and pick on one queue. A descriptor can be picked once its
  enqueue has been admitted, and the queue's order is kept whatever the
  depth (0, 1, 2, 4 or more) and the cycle offset between the two.
* Releases through one node on consecutive slots. Each release refills and
  debits the buckets as of its own handshake cycle, in handshake order.
* A release and a wake-up of one node, in the same cycle or one cycle apart
  in either order. The headroom that remains is the release's, or that of a
  later wake-up that was computed after the release. A wake-up computed
  before the release is never taken after the cycle of the release's dequeue
  handshake. When the release leaves the bucket at or above zero, no wake-up
  of that kind computed before it follows at all (section 5.3).
* A configuration write against traffic on the same node. The write takes
  effect at one cycle between its AXI4-Lite handshake and its write
  response. Releases before that cycle use the old codes, releases after it
  the new ones (section 5.2). The write is applied in a cycle that no
  release takes, so a release and a write of one node are never applied
  together, even when they arrive in the same cycle or one cycle apart. The
  node's wake-up follows the later of the two: a release after the write
  computes it from the new codes, and a write after a release moves the
  release's wake-up to the time of the new codes.
* A commit and a release of one node in the same cycle or one cycle apart,
  in either order. The commit takes effect at one cycle K of the window of
  section 5.6. A release whose handshake is before cycle K refills and
  debits at the old codes, and the commit then refills the buckets from
  that release to cycle K at the old rates and caps them at the new bursts.
  A release whose handshake is in cycle K or later uses the new codes.
  Every release is applied exactly once, in handshake order.
* Two commits of one node. The second waits behind the first, both are
  applied, and REPEAT is set (section 7.4).
* A commit against a table command or another commit. Commits and table
  commands take effect in the order of their AXI4-Lite handshakes, because
  a write is applied only after the previous write was answered (section 6)
  and a table command waits until every commit before it has been applied.
* A commit written during initialization. It is queued and applied after
  initialization ends (section 7.4).
* A commit of a shadow word with an uncorrectable error. Nothing is
  written, ERROR is set and the commits behind it are applied in order
  (section 7.4).
* A PORT_OVERHEAD or PORT_QUANTUM write against decisions on the port.
  The scheduler uses the register value of the cycle before each pick, and
  the debit of a decision in flight keeps the overhead it was made with. The
  group update of a decision reported in t uses the PORT_QUANTUM value of
  t-2 (section 5.4.3).
* Mapping and priority-enable changes. Refused with SLVERR unless the node
  is idle (section 7.1), so no descriptor is reordered or stranded.
* Drop events against a full event FIFO. The event is lost and counted in
  EVENT_LOST. The drop itself (free return, counters) is never lost.
* A release and an admission on one queue in one cycle. Both are counted.
* Read-and-clear against a release or drop on the same node. The clear
  takes effect at one cycle between the AXI4-Lite handshake of TBL_CMD and
  its write response. Every release and every drop is counted exactly once,
  either in the value returned or in the counter after the clear, so the
  values returned by successive clears plus a final read equal the total.
  A release or drop whose dequeue or enqueue handshake is no later than the
  TBL_CMD handshake is in the value returned. One whose handshake follows
  the write response is in the cleared counter.
* Counter updates of one node on consecutive slots. Each is counted.
* Scrubbing against a normal access. The normal read always takes the port,
  and a corrected word is written back only in a cycle without a normal
  write. A normal write to a word whose correction is waiting cancels the
  correction, so the written value is kept.
* A normal read and a write of one protected word in one cycle. The read
  returns the old word as for an unprotected RAM, and reports no error.
* A normal write of a protected word in the cycle after a read of it, by
  the owner or the scrubber, that finds a single-bit error. The error is
  counted and the written value is kept.
* ECC_COUNT clear against a new error of that table. The new error is
  counted after the clear and, when the captured address is empty, captured.
* A configuration error found in a node and a write or commit that opens
  the same node, with the error reported in the cycle of the opening. The
  node stays listed, so software writes it again.
* An enqueue against the write that opens a closed node. The outcome
  follows the handshake order given in section 4.

11. Memory protection
=====================

11.1 Protected tables
---------------------

The tables below are protected by a SECDED code. A single-bit error is
corrected on every read and written back, and a double-bit error is detected.
Each table has its own scrubber, counters and captured address. The captured
address is the entry number, which for the append tables is the queue
number. The registers of table 15 are SHD_ECC_COUNT and SHD_ECC_ADDR
(section 6).

=====  ===============  ===============  =============  ==============
Table  Name             Entries          Word           Error class
=====  ===============  ===============  =============  ==============
0      DSC_DATA         descriptors      Handle,        Data
                                         length, color
1      DSC_FREE         descriptors      Descriptor     Pointer
2      DSC_FETCH_LINK   descriptors      Successor      Pointer
3      DSC_REFILL_LINK  descriptors      Successor and  Pointer
                                         its length
4      QTB_DEPTH        queues           Depth          Pointer
5      QTB_HEAD         queues           Head           Pointer
6      QTB_TAIL         queues           Tail           Pointer
7      TOK_Q_STATE      queues           Buckets and    Bucket
                                         timestamp
8      TOK_Q_CFG        queues           Rates and      Configuration
                                         bursts
9      TOK_S_STATE      subscribers      Buckets and    Bucket
                                         timestamp
10     TOK_S_CFG        subscribers      Rates and      Configuration
                                         bursts
11     TOK_G_STATE      groups           Buckets and    Bucket
                                         timestamp
12     TOK_G_CFG        groups           Rates and      Configuration
                                         bursts
13     SCH_APPEND       queues           Cache-tail     Pointer
                                         and counts
14     SCH_APPEND_COPY  queues           Cache-tail     Pointer
                                         and counts
15     CFG_SHADOW       queues,          Shadow rates,  Data
                        subscribers,     bursts and
                        groups           weight
=====  ===============  ===============  =============  ==============

Table 15 covers the three shadow RAMs, each with its own scrubber. Its
counts are the saturating sums of the three RAMs' counts. Its ECC_ADDR
follows the rule of section 11.3 over the three RAMs together, by the cycle
in which each error is found, and holds the level of the entry (0 queue,
1 subscriber, 2 group) in bits 29:28 with the entry index in bits 15:0.
When errors of two RAMs are found in one cycle, an uncorrectable one is
captured first and then the lowest level. ECC_ADDR of table 15 follows an
error one cycle later than its counts. A shadow word with an
uncorrectable error is returned as stored by a table read, with the result
ECC_ERROR (section 7.1), and a commit of it writes nothing (section 7.4).

11.2 Scrubbing
--------------

The scrubber of a table reads one word in every cycle in which the table has
no normal read, walking the addresses in order, and corrects a single-bit
error in place. An uncorrectable word is counted each time a pass finds it
and is left as it is. The worst-case pass times at the default build are
given below and hold at any load. Only the depth table's pass is shorter at
line rate, with 64-byte packets (148.8 million per second) and port rates
summing to at most 100 Gb/s. The store tables and the head
and tail tables are read in at most one cycle of each two-cycle slot. The
refill chains read DSC_REFILL_LINK in one fixed cycle of each slot, and its
scrubber reads only in the other cycle, so its pass takes two cycles an entry
at any load. The free list can be read on up to four cycles in a row to fill
its prefetch FIFO, which adds 8 cycles to its pass. The depth table is read
by every admitted enqueue and every decision. Its scrubber reads at least
once in every 65,536 cycles at any load, because an enqueue gap is made for
it (section 3.2), and a corrected word is written back within 65,537 cycles
of its read. A pass of the depth table therefore takes at most 65,536 cycles
an entry. At line rate its worst case is the pool filling at one enqueue per
slot while the ports dequeue at line rate, which takes 512,100 cycles
(1.28 ms).

The token tables are scrubbed by the refresh sweep of their lane, which
reads the bucket state and configuration of one node at least once in 20
cycles at any load. The append word of a class can be read in every cycle
by notices and refill answers, so its scrubber holds the refill answers
after 4,096 cycles without a free read (section 5.4.7). Its copy is read by
the scheduler in one cycle of each slot and scrubbed in the other.

===============  ==============  ==========
Table            Cycles          Time
===============  ==============  ==========
DSC_DATA         131,072         328 us
DSC_FREE         131,080         328 us
DSC_FETCH_LINK   131,072         328 us
DSC_REFILL_LINK  131,072         328 us
QTB_HEAD         131,072         328 us
QTB_TAIL         131,072         328 us
QTB_DEPTH        4,294,967,296   10.7 s
TOK_Q_STATE      1,310,720       3.28 ms
TOK_Q_CFG        1,310,720       3.28 ms
TOK_S_STATE      327,680         819 us
TOK_S_CFG        327,680         819 us
TOK_G_STATE      10,240          25.6 us
TOK_G_CFG        10,240          25.6 us
SCH_APPEND       67,158,016      168 ms
SCH_APPEND_COPY  32,768          81.9 us
===============  ==============  ==========

With no traffic a pass takes as many cycles as the table has entries, except
on DSC_REFILL_LINK. The SCH_APPEND figure applies only while one
class of queues carries a notice or a refill answer in every cycle. With the
load spread over the classes, a pass takes about two cycles an entry.

11.3 Counters and captured address
----------------------------------

ECC_COUNT holds a corrected and an uncorrectable count, each saturating at
65,535. Every error found by a normal read or by the scrubber is counted
once. A corrected word read again before its write-back is not counted
again, and neither is a replaced bucket or configuration word (section
11.5). ECC_ADDR captures the entry of the first error after a clear, and an
uncorrectable error replaces a captured corrected one. Each count raises
INT_STATUS.ECC_CORR or ECC_UNCORR.

SCH_APPEND and SCH_APPEND_COPY each cover one RAM per class, and their RAMs
can find errors in the same cycle. Every one of them is counted. Of the
errors found in one cycle, an uncorrectable one is captured before a
corrected one, and among errors of one kind the one of the lowest class.
For example, a corrected error at queue 41 (class 1) and an uncorrectable
error at queue 311 (class 3) found together after a clear leave ECC_COUNT
at one of each and ECC_ADDR at 311 with bit 30 set.

11.4 Data errors
----------------

An uncorrectable error in a descriptor's data word is found when the queue
table fetches the descriptor. The descriptor is still presented and released
in its queue's order, and its number returns to the free list. TUSER is 1 on
its transfer. TDATA carries the handle and color as read, which can be
wrong. QUEUE and LENGTH are unaffected, because they are taken from the
decision.

11.5 Bucket and configuration errors
------------------------------------

An uncorrectable bucket word of a node is replaced by a committed and a
peak bucket of -335,300 bytes each, stamped with the time of the read that
found it. This is the lowest value a bucket can reach in operation (20
decisions in flight at the largest debit of 16,765 bytes), so the node is
never given tokens it did not have and the peak bound of section 5.3 holds
across the error. The node refills from then at its configured rates. Its
next decision after the error can come up to (335,300 + peak burst) / peak
rate later than without the error, which is 2.7 ms plus one burst time at 1
Gb/s and scales inversely with the rate. Committed service waits in the
same way at the committed rate. A table read of the node's bucket returns
the replaced values.

An uncorrectable configuration word is replaced by a closed configuration,
with both rates and bursts at code 0 and the node parked. The replacement
gives no configuration return, so the closed codes reach the scheduler at
the node's next release. When a release finds the word, its own headroom already carries the
closed bucket. When a table read, the refresh sweep or an evaluation finds
it, the node can still be picked while its headroom in the scheduler
allows, until the headroom of its next release is applied. Decisions
picked until then are released normally and are not held to the closed
codes. From that headroom on, the node and every node below it send
nothing more until software writes the node's configuration again, and the
write applies as in section 5.2 with the closed codes as the old ones. A
table read of the node returns the closed codes until then.

Both replacements are written back, so each error is counted once in
ECC_COUNT, captured in ECC_ADDR with the node number and raises
INT_STATUS.ECC_UNCORR. They are not fatal and do not change the ports,
except that the node's traffic waits as described. Software restores a
closed node from its own copy of the configuration.

Every node closed in this way is entered in the closed list of its level,
which holds eight nodes and is read in CLOSED_NODE. A node takes the lowest
free slot and is listed once, however often it closes. CLOSED_COUNT gives
the number of nodes listed at each level. A closing that finds its list
full is counted in LOST and is not listed, and admission does not refuse
its descriptors. While a node is listed, admission drops every descriptor
of its queues with reason CLOSED (section 4), so a closed node takes no
descriptor from the pool. A write of the node's configuration table entry
(table 0, 1 or 2) that completes with OK, or a commit of the node, takes the
node off the list, and it is listed again if it closes again. A refused
write leaves it listed.

The counters and captured address of tables 8, 10 and 12 are kept by the
configuration unit from the errors as they are reported, and follow an
error one cycle later than those of the other tables.

11.6 Pointer errors and the fatal state
---------------------------------------

An uncorrectable error in a pointer that the block is about to use is fatal.
The pointers are a free-list entry taken for allocation, the successor of a
fetched descriptor that has one, the successor and length read by a refill of
the head-length cache, the depth of a queue at any enqueue or dequeue, the
head of a queue at a dequeue, the tail of a non-empty queue at an enqueue,
and the cache-tail word of a queue read by the scheduler at a length notice,
a refill answer or a pick. An uncorrectable pointer found by the scrubber
alone is only counted. A notice or refill answer that reads an
uncorrectable cache-tail word sends no refill request for the queue and
leaves the word as it is.

The block enters the fatal state in the second cycle after the read that
finds the error, or in the third for the cache-tail word read by the
scheduler, and stays in it until ``rst_n`` is asserted. Nothing is
written through the bad pointer, no descriptor reached through it is
released, and a refill answer that holds it does not reach the scheduler. In
the fatal state the ports behave as follows.

====================  ========================================================
Port                  Behaviour in the fatal state
====================  ========================================================
s_axis_enq_tready     Low
m_axis_deq_tvalid     A descriptor already presented stays until its
                      handshake, then low. No further descriptor is released.
m_axis_free_tvalid    Handles of descriptors accepted before the fatal state
                      and dropped still leave, then low
port_pause            No effect
s_axil_*              Normal. STATUS.FATAL is 1, INT_STATUS.FATAL is set once
irq                   As INT_STATUS and INT_ENABLE give
====================  ========================================================

Every descriptor stored or in flight is lost, as after a reset. A reset
recovers fully. The protected tables are rewritten during initialization,
the counters and captured addresses are cleared, STATUS.FATAL returns to 0
and traffic resumes when enqueue TREADY rises (section 9).
