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
enqueued, TDEST is the port of the queue's group and TUSER is 0 (it is
reserved for a data error once memory protection is built).

3.2 Enqueue
-----------

The block accepts at most one descriptor every two cycles. TREADY is low
while the block is in reset or initializing, and while the free-return FIFO
cannot take another drop. Every accepted descriptor is either admitted into
its queue or dropped (section 4).

3.3 Dequeue
-----------

A descriptor presented on the dequeue stream stays presented, unchanged,
until its handshake. The handshake is the release of the packet: the token
buckets, the port byte budget and the occupancy counts are updated with the
handshake cycle as the release time. At most one descriptor is presented
every two cycles.

3.4 Free return
---------------

Every dropped descriptor's handle leaves on the free-return stream, in drop
order. Admitted descriptors never appear there: the packet fetch engine owns
their buffers after the dequeue.

4. Admission
============

The checks below are made for every accepted descriptor in the order given.
The first that fails drops the descriptor with its reason code.

======  ================  ==================================================
Reason  Name              Drop condition
======  ================  ==================================================
1       INVALID_QUEUE     QUEUE at or above the number of queues of the build
2       ZERO_LENGTH       LENGTH is 0
3       OVERSIZE          LENGTH above MAX_LEN
4       COLOR             COLOR is 3
5       QUEUE_DISABLED    The queue's enable bit is 0
6       QUEUE_STATIC      Queue occupancy at or above its static maximum
7       QUEUE_DYNAMIC     Queue occupancy at or above FREE >> SHIFT(COLOR)
8       SUB_STATIC        Subscriber occupancy at or above its static maximum
9       POOL              USED at or above POOL_SIZE - PRIO_RESERVE (normal),
                          or at or above POOL_SIZE (priority)
10      NO_DESCRIPTOR     No free descriptor in the store
======  ================  ==================================================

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

A drop sends the handle to the free-return stream, writes a drop event
(queue, reason, color) to the event FIFO and, for reason 1, counts the drop
in DROP_INVALID. An admitted descriptor is counted in the queue, subscriber
and block occupancy until its release.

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
was served on committed tokens at that level (section 5.4), and otherwise
only refilled. The debit is LENGTH plus the subscriber's encapsulation
adjustment plus the port's wire overhead, and at least 0. Rate, burst and
reciprocal codes are defined in the Electra-TM Architecture, Section 5.

A configuration write of a node's rates or bursts refills both buckets to
the cycle in which the token engine applies it, at the old rate, caps them at
the new bursts, sets the timestamp to that cycle and then switches codes.
That cycle is within a few hundred cycles of the write's AXI4-Lite
handshake and is not otherwise visible. A node whose buckets are full stays
full, so a model predicts it exactly when rates are written before traffic
or on idle full nodes.

5.3 Eligibility
---------------

A node may be picked only while its peak headroom covers the debits of its
decisions in flight at every level of its path. Headroom is the bucket value
returned by the node's latest release or wake-up (0 after reset), so at every
pick the node's peak bucket, less the debits of its decisions in flight, is
at or above zero. A released packet therefore finds its peak buckets at or
above zero before its own debit, except by the debits of priority releases
of the same node that overtook it in the dequeue arbiter. A node whose peak
bucket is negative after its last release waits until the bucket has
refilled to zero, and is eligible again no earlier than that time.

Rates and bursts count debit bytes. The output of a node in any window of T
cycles, counted in packet LENGTH bytes, is at most rate x T + burst + 9,216
bytes when the overhead plus the adjustment is at or above zero, because
every packet's debit is at least its length and the last packet picked can
overshoot the bucket by at most its own debit. Decisions in flight when a
node's rates or bursts are written are not checked against the new values.

5.4 Discipline
--------------

The scheduling discipline is given in the Electra-TM Architecture, Section 8:
port select with priority first, bands (priority, committed, excess) at each
level, round robin and DRR with skips, the port level's one-decision lag,
exhaustion, parking and wake-up, head corrections and the committed flags.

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
descriptor reaching the arbiter. A normal decision is in flight from its pick
to its handshake. The port select of a slot sees the handshakes made at least
three cycles before it and the normal decisions made at least three slots
before it, so up to two normal decisions can be made beyond the limit. The
decision credits still bound the staging FIFOs, and priority decisions are
not held by the budget.

5.6 Decision monitor
--------------------

The decision monitor is a set of internal signals of ``etm_top`` for
verification. ``sch_mon_valid`` is high for one cycle for every decision
slot used. ``sch_mon_spent`` is high with it for a decision that moves no
descriptor (a DRR skip or a head correction). ``sch_mon_data`` holds the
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

6. Registers
============

The registers are 32 bits wide at the byte addresses below. Reading an
unmapped address returns 0 with SLVERR. Writing an unmapped address or a
read-only register returns SLVERR and changes nothing. WSTRB is honoured byte
by byte. Reserved bits read as 0.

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
0x0080         TBL_CMD         RW      0           [3:0] table, [8] write
0x0084         TBL_INDEX       RW      0           [15:0] entry index
0x0088         TBL_STATUS      RO      0           [0] busy, [2:1] result
0x0090-0x009C  TBL_DATA0..3    RW      0           Entry bits 0-127
0x0100+16p     PORT_RATE       RW      0x07D0      [15:0] bytes per cycle,
                                                   8.8 fixed point
0x0104+16p     PORT_BURST      RW      16384       [23:0] bytes
0x0108+16p     PORT_OVERHEAD   RW      20          [7:0] wire overhead bytes
0x010C+16p     PORT_QUANTUM    RW      256         [15:0] DRR quantum unit
=============  ==============  ======  ==========  ===========================

RO/WC registers are cleared by any write, which returns OKAY. CTRL.ENABLE
starts and stops scheduling decisions. Descriptors are admitted whether or
not the block is enabled. A write that changes CTRL.MODE_100G while ENABLE
is 1 (before or after the write) or while STATUS.DRAINED is 0 returns SLVERR
and changes nothing. In 1x100G mode (MODE_100G = 1) every group is served on
port 0 whatever its port field, and software sets PORT_RATE of port 0 to
31.25 bytes per cycle (0x1F40). A write of PORT_QUANTUM below 256 returns
SLVERR and changes nothing. STATUS.DRAINED is 1 when no descriptor is stored
or in flight. The port p registers are at 0x0100 plus 16 times p.

7. Tables
=========

7.1 Access
----------

Tables are reached through the indirect registers. Software writes
TBL_INDEX and, for a write, TBL_DATA0 to TBL_DATA3, then writes TBL_CMD with
the table number and the write bit. The AXI4-Lite write response of TBL_CMD
is returned when the command has completed: OKAY, or SLVERR when it was
refused. TBL_STATUS holds the result of the last command, and a read command
leaves the entry in TBL_DATA0 to TBL_DATA3. A write writes every field of the
entry. While initialization runs, commands wait. Commands complete within a
few hundred cycles under full traffic.

=======  ===================  =======================================
Result   Name                 Cause
=======  ===================  =======================================
0        OK                   Done
1        BAD_INDEX            Index beyond the table of this build
2        NODE_BUSY            Guarded field changed on a busy node
3        BAD_TABLE            Unknown or unbuilt table, or a write to a
                              read-only table
=======  ===================  =======================================

A refused command writes nothing. A guarded field is a subscriber's group or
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
6      QUEUE_STATS     queue    not built (BAD_TABLE)
7      SUB_STATS       sub      not built (BAD_TABLE)
=====  ==============  =======  ============================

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

8. Interrupts
=============

``irq`` is high while any bit of INT_STATUS is set together with its bit of
INT_ENABLE. A cause sets its bit, and software clears it by writing 1.

===  ============  =================================================
Bit  Name          Set when
===  ============  =================================================
0    EVENT         A drop event is written to the event FIFO
1    EVENT_LOST    A drop event is lost because the FIFO is full
2    FATAL         Reserved for pointer errors (memory protection)
3    ECC_CORR      Reserved for corrected memory errors
4    ECC_UNCORR    Reserved for uncorrectable memory errors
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

After reset an initialization sequence writes every table, which takes about
as many cycles as there are queues (65,536 in the default build). The
AXI4-Lite port accepts and answers register accesses from the first cycle
after the internal reset is released. Table commands wait until
initialization ends, and enqueue TREADY stays low until then. STATUS.INIT_DONE
and INT_STATUS.INIT_DONE rise when it ends. A transfer offered in the first
cycle in which TREADY is high is accepted normally.

10. Concurrent requests
=======================

The outcomes below hold where requests meet on one address or resource.

* Enqueue and pick on one queue. A descriptor can be picked once its
  enqueue has been admitted, and the queue's order is kept whatever the
  depth (0, 1, 2, 4 or more) and the cycle offset between the two.
* Releases through one node on consecutive slots. Each release refills and
  debits the buckets as of its own handshake cycle, in handshake order.
* A configuration write against traffic on the same node. The write takes
  effect at one cycle between its AXI4-Lite handshake and its write
  response. Releases before that cycle use the old codes, releases after it
  the new ones (section 5.2).
* A PORT_OVERHEAD or PORT_QUANTUM write against decisions on the port.
  The scheduler uses the register value of the cycle before each pick, and
  the debit of a decision in flight keeps the overhead it was made with.
* Mapping and priority-enable changes. Refused with SLVERR unless the node
  is idle (section 7.1), so no descriptor is reordered or stranded.
* Drop events against a full event FIFO. The event is lost and counted in
  EVENT_LOST. The drop itself (free return, counters) is never lost.
* A release and an admission on one queue in one cycle. Both are counted.
* Read-and-clear against a counter update, and scrubbing against a normal
  access, concern statistics and memory protection, which are not built.
