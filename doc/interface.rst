Foula-TTE interface specification
=================================

Foula-TTE is an eight-port store-and-forward switch for time-triggered
Ethernet with a clock synchronization engine that acts as synchronization
master (SM), synchronization client (SC) or compression master (CM). Every
port is a 64-bit AXI4-Stream interface at the core clock behind a 10GBASE-R
MAC. Frames are time-triggered (TT), rate-constrained (RC) or best-effort
(BE), each bound to a virtual link (VL). This document states everything that
is seen at the ports and registers, and is the reference for the testbench
and its model.

The synchronization algorithm is that of *Analysis of fault-tolerant methods
for clock synchronization in time-triggered Ethernet* (Computer Engineering
and Design, 2015), sections 1.1 to 2.4. Where we fill a gap that the
document leaves, this specification says so.

All numbers are decimal unless written 0x. Times are in nanoseconds. A
64.16 value is a 64-bit integer nanosecond count with 16 fractional bits.

Ports
-----

=====================  =====  ========  =============================================
port                   dir    width     meaning
=====================  =====  ========  =============================================
i_clk                  in     1         core clock, 425 MHz
i_rst_n                in     1         synchronous reset, active low
i_rx_tvalid[p]         in     8 x 1     ingress stream p = 0..7
o_rx_tready[p]         out    8 x 1
i_rx_tdata[p]          in     8 x 64    byte 0 of a beat on bits 7:0
i_rx_tkeep[p]          in     8 x 8     all ones except on the last beat
i_rx_tlast[p]          in     8 x 1
i_rx_tuser[p]          in     8 x 1     with tlast: frame is bad (FCS error or abort)
o_tx_tvalid[p]         out    8 x 1     egress stream p
i_tx_tready[p]         in     8 x 1
o_tx_tdata[p]          out    8 x 64
o_tx_tkeep[p]          out    8 x 8
o_tx_tlast[p]          out    8 x 1
i_psel ... i_pprot     in               APB4 requester signals, 18-bit address
o_prdata               out    32
o_pready               out    1
o_pslverr              out    1
o_sync_time            out    64        synchronized time, whole ns
o_sync_valid           out    1         synchronized time is valid
o_irq                  out    1         level interrupt
=====================  =====  ========  =============================================

The ``[p]`` ports are packed arrays with port 0 in the lowest slice. All
inputs are sampled and all outputs change on the rising edge of ``i_clk``.

Streams
-------

A frame on a stream is the Ethernet frame from the first byte of the
destination address to the last byte of the payload. It carries neither
preamble nor FCS. The receive MAC checks and strips the FCS, and the transmit
MAC appends it. Frame byte ``8k + j`` travels in beat ``k`` on
``tdata[8j+7:8j]``. ``tkeep`` is all ones except on the last beat, where it
is contiguous from bit 0. A valid frame is 60 to 1,514 bytes long.

Ingress
~~~~~~~

``o_rx_tready`` is low during reset, until the post-reset initialization is
done, and when the port's staging FIFO is full. Otherwise it is high. A
frame whose last beat has ``i_rx_tuser`` set is dropped (``MAC_ERROR``).

The MAC contract: the MAC crosses from its own 156.25 MHz clock and keeps
the inter-frame gap, so a frame of L bytes is followed by the next frame's
first beat no sooner than (L + 20) x 0.8 ns after its own first beat, with
at most 32 beats of burst catch-up from the MAC's crossing FIFO. A MAC's
beats may lag its wire by up to 32 beats (204.8 ns) and then come back to
back, so a first beat may come up to 204.8 ns before that bound. The staging
FIFO holds 64 beats. Under this contract ``o_rx_tready`` never drops after
initialization.

Egress
~~~~~~

A frame's beats follow one another whenever ``i_tx_tready`` allows. While
the MAC drains the stream at no more than its 10 Gb/s line rate,
``o_tx_tvalid`` stays high from the first to the last beat of a frame. A
frame's first beat (its start) is the first-beat handshake.

The transmit MAC takes a frame's first beat only when its wire can begin
the frame within one lane alignment (3 bytes), and holds ``i_tx_tready``
low at a first beat until then. Its wire follows a 10GBASE-R MAC with the
deficit idle count, which takes L + 24 bytes per frame of L bytes on average
(preamble, FCS and a mean gap of 12 bytes). So a start is also the point at
which the frame reaches the wire, up to the MAC's fixed latency and that
alignment.

A port paces its starts so that a frame it decides to send finds the MAC
ready, or close to it. It keeps a pacing point ``p`` on the free-running
timer in units of 2^-16 ns, and never starts a frame before ``p``. When a
frame of L bytes starts at ``s`` (the free-running timer at the handshake,
in the same units, fraction below 2^-16 ns dropped):

``b = max(p, s - W)`` and then ``p := b + (L + 21) x byte_time``

where ``byte_time`` is the BYTE_TIME register and ``W = floor(PERIOD /
2^12) + 1``, one cycle. The step is the 24 bytes that the wire takes on
average less the 3 bytes by which the deficit idle count may shorten a gap,
so the MAC is never left waiting for a frame that the port holds. The first
frame after reset has no pacing point. A frame that is ready when the timer
reaches ``p`` (first words held, allowed by the order and the guard band
below, and ``i_tx_tready`` high) starts in the first cycle in which the
timer is at or past ``p``. The fraction of ``p`` is carried, and neither the
rounding of starts to whole cycles nor the start latency accumulates from
frame to frame. A start that the MAC held for more than ``W`` re-bases
``p`` on itself.

BYTE_TIME must not be longer than the byte time of the fastest wire the
port can meet, nor more than 400 ppm shorter than the byte time of the
slowest wire, both measured on the free-running timer. Its reset value,
52,418 (0.79984 ns), is 200 ppm short of 0.8 ns, which meets both bounds
for a MAC oscillator and a core oscillator each within 100 ppm. A busy port
therefore offers
frames faster than its wire takes them, and the MAC's first-beat hold sets
the rate. Once one start of a busy period has been held, the wire does not
idle until the port runs out of frames. A hold lasts at most about 7.6 ns
(2.4 ns of lane alignment, 2.4 ns of deficit idle count, one cycle for
``W`` and 400 ppm of the frame), because ``p`` re-bases on any start held
longer than ``W``.

Frames and virtual links
------------------------

The destination address (DA, bytes 0..5) of every frame is
{critical-traffic marker, VL ID}: bytes 0..3 must equal the MARKER register
(byte 0 is MARKER[31:24]) and bytes 4..5 are the 16-bit VL ID, big-endian.
The VL table has 4,096 entries indexed by VL ID[11:0]. Each entry holds
VL ID[15:12] as a tag. A frame is dropped as ``UNKNOWN_VL`` when the marker
does not match, the entry is not valid, or the tag differs.

VL entry (64 bits, written as two words):

=======  ==========  ============================================================
bits     field       meaning
=======  ==========  ============================================================
0        VALID       entry in use
2:1      CLASS       0 TT, 1 RC, 2 BE (3 is treated as invalid)
5:3      IN_PORT     the only ingress port the VL may arrive on
7:6      PCF_KIND    0 ordinary VL, 1 PCFs from one SM, 2 PCFs from a CM
12:8     SM_BIT      for PCF_KIND 1, the membership bit the PCF must carry
14:13    PRIO        RC priority, 0 highest
19:16    TAG         VL ID[15:12]
27:20    DEST_MASK   egress ports; bit p for port p
39:32    SLOT        TT slot (0..255)
49:40    POLICER     RC policer index (0..1,023)
59:50    CELL_QUOTA  cells this VL may hold, 0 for no limit
=======  ==========  ============================================================

Other bits are reserved and written as zero. A PCF VL (PCF_KIND 1 or 2) must
have class RC. A frame is delivered to every port in DEST_MASK. A VL whose
DEST_MASK includes its own ingress port is legal and sends the frame back.

PCF layout
~~~~~~~~~~

A frame on a PCF VL is a protocol control frame. Its layout after the
14-byte header is our own, big-endian:

========  ===============================================================
bytes     field
========  ===============================================================
12..13    EtherType, must equal PCF_ETYPE (reset 0x891D)
14..17    integration cycle, 0 to cluster length - 1
18..21    membership, bit i for SM i
22        sync priority
23        sync domain
24        type in bits 7:4 (IN 0x2, CS 0x4, CA 0x8), bits 3:0 zero
25..31    reserved, zero
32..39    transparent clock (TC), 48.16 ns
40..47    cluster time, whole ns
48..59    zero padding
========  ===============================================================

The cluster time is the sender's synchronized time at the start of the
integration cycle named in the frame. The reference's PCF has no such field.
We add it so that a node that integrates late agrees with the others on the
64-bit time. Every CS and CA carries cycle 0 and cluster time 0.

Fate of a frame
---------------

Each frame is either forwarded to every port of its DEST_MASK or dropped
whole for exactly one reason. The checks are made in the order of this table
and the first that fails gives the reason.

====  ==============  =======================================================
code  reason          condition
====  ==============  =======================================================
1     MAC_ERROR       ``tuser`` set with the last beat
2     RUNT            fewer than 60 bytes
3     OVERSIZE        more than 1,514 bytes
4     UNKNOWN_VL      marker mismatch, entry invalid, class 3 or tag mismatch
5     WRONG_PORT      arrived on a port other than IN_PORT
15    PCF_INVALID     PCF VL and any of: EtherType, type, domain or priority
                      wrong, cycle >= cluster length, membership zero, a CS
                      with other than one bit set
6     PCF_SOURCE      PCF_KIND 1 and membership is not exactly bit SM_BIT, or
                      PCF_KIND 2 and membership has a bit outside MASTER_MASK
16    PCF_TC          TC above its limit (below)
10    QUOTA           a cell could not be allocated because of a quota
11    BUFFER_FULL     a cell could not be allocated because none was free
8     TT_UNSYNC       class TT and the clock was not synchronized at its last beat
7     TT_WINDOW       class TT and the arrival is outside the slot's window
9     RC_CONTRACT     class RC and the frame is over its policer's contract
12    TT_OVERRUN      at egress, the TT slot already holds a frame
13    TT_AGED         at egress, the frame was not sent within its time
14    TT_LATE         at egress, the frame could not start in its start window
17    PQ_FULL         permanence queue or the port's share of it full
18    NO_PROCESS      no free compression process, or the SM bit already
                      opened a live one
====  ==============  =======================================================

The TC limit is Dmax. For a CS received while the role is SM or SC it is
2 x Dmax, because the CS was relayed by a CM and crossed two hops.

Reasons 12 to 14 drop one port's copy. The other ports still send theirs.
Reasons 17 and 18 affect only the synchronization engine's use of a PCF. A
PCF VL with a DEST_MASK is also switched like any RC frame. Cells are
allocated only when DEST_MASK is not empty, and a frame on a VL with an
empty DEST_MASK is consumed without a drop. A frame dropped for a reason
that comes before RC_CONTRACT in the table does not advance its policer, and
a frame that fails any check is not handed to the synchronization engine.

Every drop increments the per-port counter for its ingress port and reason
and, when the VL entry was found (every reason except 1 to 4), the VL's
per-link counter. The arrival time of a frame is the first-beat handshake.

TT receive window
~~~~~~~~~~~~~~~~~

The slot-timing table of the active bank gives each slot an open and a close
offset in ns within the integration cycle. A TT frame passes when the whole
ns of its arrival's cycle time ``t`` satisfy ``open <= t <= close``. When
``open > close`` the window wraps through the cycle start and ``t`` passes
when ``t >= open`` or ``t <= close``. The bank used is the one active when
the frame's last beat has been received, so a frame whose reception spans a
swap is checked against the new bank.

RC policing
~~~~~~~~~~~

Each policer runs the generic cell-rate algorithm on arrival times in whole
ns of the free-running timer, with INCR (minimum interframe interval) and
LIMIT (jitter) from the active bank of the policer table. INCR and LIMIT
come from the bank active when the frame's last beat has been received, as
for the receive window. The theoretical
arrival time TAT is 64 bits wide, so it never wraps in service, and is zero
after reset. A frame arriving at ``t`` conforms when ``TAT <= t + LIMIT``.
It then sets ``TAT = max(TAT, t) + INCR``. A frame that does not conform is
dropped and leaves TAT unchanged. Several VLs may share a policer. Each PCF
source gets its own policer to keep a babbling node within its own
contract.

Buffer and quotas
-----------------

The buffer holds 512 cells of 256 bytes. A frame takes
``ceil(L / 256)`` cells (1 to 6), allocated as its bytes arrive. Cells are
held, and counted against the quotas below, from allocation until the frame
is dropped at ingress or the buffer manager has taken the release of its
last copy at egress.
An allocation for a frame of class C from port p on VL v is refused, and the
frame dropped whole, in this order:

* QUOTA, when cells held by class C reach QUOTA_TT, QUOTA_RC or QUOTA_BE,
  or C is RC and cells held by RC frames from port p reach the port's RC
  quota, or C is BE and likewise the port's BE quota, or CELL_QUOTA of v is
  not zero and cells held by v reach it;
* BUFFER_FULL, when no cell is free, or C is not TT and the free cells are
  TT_RESERVE or fewer.

So a port, VL or class that reaches its quota loses only its own frames. A
frame dropped at ingress returns its cells at once. A copy sent or dropped at
egress puts a release into its port's release queue (512 entries), and the
buffer manager takes one release a cycle from the ports in turn. A copy
counts as sent once its last row has been read from the buffer, which can be
before the MAC takes its last beat. A port reads at most the first cell of a
frame before the MAC takes its first beat, so a frame of one cell can count
as sent while the MAC still holds it. The cells
of a frame aged at a cluster-cycle boundary therefore return up to about
2,048 cycles after it when every slot of every port ages at once, and 13
cycles later for each per-link counter access made meanwhile.

Egress scheduling
-----------------

Each port has 256 TT slots, four RC queues (one per priority), eight BE
queues (one per ingress port) and a PCF queue four descriptors deep for the
synchronization engine. An engine PCF dispatched while a port's PCF queue is
full is not sent on that port, and no counter shows it.
Frames from one ingress port to one queue leave in
arrival order. Frames from different ports to one queue leave in the order
in which they were committed, which is free between frames whose last beats
arrive within 64 cycles of each other.

TT
~~

The schedule of each port has two banks of 512 entries {cycle, offset,
slot}, sorted by (cycle, offset), with the entry count of each bank in the
port's SCHED_COUNT register. Entry {c, o, s} is an instant at cycle time
``o`` of integration cycle ``c``. At each instant the frame held in slot
``s`` of that port starts within TT_START_WIN cycles (reset 16). A frame that
cannot start within that window is dropped (TT_LATE). An empty slot leaves
the instant idle. Instants are served only while the clock is synchronized.

Each port walks its schedule in time order. The walk restarts from entry 0
at a cluster-cycle boundary unless the first entry of the new cluster cycle
is already held, and an instant still in service at the boundary is finished
first. When the clock becomes synchronized (up to five cycles late), or when
the active bank differs from the bank walked, the walk restarts instead at
the first entry whose instant had not passed at the restart. The port finds
that entry by a binary search of the sorted bank, and the entries before it
are skipped without being read.

No frame is dropped at a skipped entry. Frames in the slots of skipped
entries are settled by the state of their slots instead. A frame that was
in its slot at an instant that passed while the clock was not synchronized
never starts. It is dropped (TT_LATE) with its cells returned at the slot's
next instant, or by a sweep of the port's slots that starts at the restart
(three cycles a slot, about 768 cycles), whichever comes first. The aging
sweep also drops such a frame as TT_LATE. Every other frame stays for its
slot's next instant. A frame that entered after the skipped instant, in the
same cluster cycle, stays for the slot's instant in the next cluster cycle,
and a frame that entered in an earlier cluster cycle and whose instant lies
after the restart leaves at that instant. An instant that a
clock load or a bank change carries the clock past, without the instant
passing while the clock is not synchronized, is not served, and a frame
waiting for it leaves at its slot's next instant or ages. Any other instant
that has passed when the walk reaches it is served late: its frame starts
if the instant is less than TT_START_WIN cycles old and is dropped (TT_LATE)
with its cells returned otherwise.

Until the walk holds an instant that has not passed, or finds none left, no
PCF, RC or BE frame starts. After a restart on synchronization or a bank
change the search reads at most ten entries, and the walk holds the entry
found no later than 132 cycles after the restart, with all eight ports and
the table window reading the same bank. A PCF, RC or BE frame that is ready
and ends before that instant then starts within 16 more cycles, so after the
clock becomes synchronized no such frame is held back for more than 160
cycles (376 ns at 425 MHz) by the walk. If the instant found has passed by
the time the walk holds it, it is served late as above and the walk goes on
in time order.

A TT frame enters the slot its VL names on each of its destination ports. A
frame for an occupied slot is dropped (TT_OVERRUN). A slot is free again
from the cycle in which the port decides to start its frame, which is up to
seven cycles before the start, and earlier still by any hold of the MAC.
A frame still in its
slot at the end of the cluster cycle after the one in which it entered is
dropped (TT_AGED). A frame is in its slot at most 64 cycles after its last
beat was accepted at ingress. Schedules must leave that much between a
slot's receive-window close and its instants, and then the instant at which
a TT frame leaves is the first instant of its slot on that port after it
entered.

PCF, RC and BE
~~~~~~~~~~~~~~

Between instants a port starts, in this order of preference, the head of the
PCF queue, the head of the highest-priority non-empty RC queue, or the BE
frame chosen by deficit round robin over the eight BE queues with a quantum
of DRR_QUANTUM bytes. A frame starts only if it ends before the port's next
instant:

``now + G + (L + 27) x byte_time <= next instant``

where the next instant is the next schedule entry of the port in time,
occupied or not, and G covers the start latency and the age of the values
the decision uses: 8 x ceil(PERIOD in ns) + 1 ns, 25 ns at 425 MHz. At a
PERIOD of at most 2.4 ns, G is at least 8.2 ns longer than the seven cycles
of start latency. That covers the MAC's first-beat hold (at most about
7.6 ns, see Egress) and the 400 ppm by which BYTE_TIME may be short of the
wire's byte time, so the 27 bytes (24 on the wire and 3 for the lane
alignment) reach the latest end of the frame on the wire, gap included. An
engine step can land from the correction point (below) to 320 ns after it, so a frame must also leave Π more when
``now <= correction point + 320 ns`` and
``now + G + (L + 27) x byte_time >= correction point``, with the correction
point of the current integration cycle, or of the next one for a frame that
ends in it. The test is on ``now`` rather than on the frame's start, because
a step that lands between the decision and the start still moves the next
instant closer. It applies at every role but standalone, the CM included. A frame that does not fit waits, and a frame further
down the order that fits may go first. While no instant is scheduled the
check always passes.

Schedules must keep every instant out of the interval from the correction
point to the correction point plus Π plus 320 ns, because a forward clock
step of up to Π may land there.

The guard band allows only for the engine's own corrections. In the
standalone role, and in any state without a correction point, no Π is
added. A software step through SW_STEP applies as soon as it is written, so
software must keep it clear of TT instants and of frames on the wire.

Transparent clock
~~~~~~~~~~~~~~~~~

A PCF switched through the core leaves with
``TC_out = TC_in + (egress start - arrival) + STATIC_DELAY[q] x 2^16``
(mod 2^64), with both times on the free-running timer and q the egress port.
STATIC_DELAY covers the cable and the MAC and PHY latency that no stamp
sees. A PCF sent by the engine leaves with TC equal to the time from its
scheduled dispatch point to its start, plus STATIC_DELAY. So lateness in the
queues is carried in the TC and costs no precision.

Engine PCFs carry DA = {MARKER, PCF_VL[15:0]}, SA = {SRC_MAC_HI[15:0],
SRC_MAC_LO}, EtherType PCF_ETYPE, domain and priority from NODE, reserved
and padding bytes zero. They are 60 bytes long and go to the ports in
PCF_PORTS.

Time
----

The free-running timer starts at zero at reset and advances by PERIOD every
cycle from the fourth cycle after reset on (both time bases read zero for
the first four cycles). PERIOD is in units of 2^-28 ns (reset 0x25A5A5A6, the 425 MHz period).
A testbench emulates a drifting oscillator by programming PERIOD off its
nominal value. Arrival and departure stamps and permanence points use this
timer, which is never stepped.

The synchronized clock advances by PERIOD + RATE_TRIM every cycle and is made
of the integration cycle number (0 to cluster length - 1), the cycle time
within the integration cycle (0 to CYCLE_LEN) and the cluster time at the
start of the cycle. When the cycle time reaches CYCLE_LEN it wraps by
CYCLE_LEN, the cycle number advances and the cluster time grows by
CYCLE_LEN. The wrap of the cycle number to 0 is the cluster-cycle boundary.
``o_sync_time`` is cluster time plus the whole ns of the cycle time. It is
registered twice on the way out, so it shows the synchronized time of two
cycles earlier, and in the first six cycles after reset it reads zero.
``o_sync_valid`` is high while the protocol is in SYNC or STABLE and the
clock has taken the load of its integration or alignment, or while the role
is standalone and ENGINE_EN is set. It rises no earlier than the first
``o_sync_time`` that shows the integrated clock, and falls when the protocol
leaves SYNC and STABLE.

A clock step adds a signed amount to the cycle time and carries across the
cycle boundary in either direction, so a step of less than one integration
cycle is always exact. Steps come from the engine's corrections and from the
SW_STEP register. A SW_STEP lands in the clock two cycles after its write is
accepted and shows on ``o_sync_time`` two cycles later. An engine correction
or integration lands up to 320 ns after its decision at an SM or SC, and up
to 64 ns after it at a CM. Until a step has landed, ``o_sync_time`` may show
the clock with or without it.

A correction is TS minus the cycle time at which the best point was placed
when it was released, so a SW_STEP that lands between that placement and the
correction is kept, and a SW_STEP and a correction that land in the same
cycle move the clock by their sum. A SW_STEP that lands before a load
(integration or alignment) is replaced by the load, which sets an absolute
time.

A testbench that samples ``o_sync_time`` at a rising edge sees the value
registered at the edge before, which is the synchronized clock three cycles
earlier, truncated to whole ns. Between steps, a model that uses the same
PERIOD and RATE_TRIM advances by exactly the same amount each cycle, so drift
and period quantization add no error. A model of the clock therefore agrees
with ``o_sync_time`` to within one period (2.35 ns at 425 MHz, depending on
whether the value includes the edge's increment), plus 1 ns of truncation,
plus the drift of the oscillator over the three-cycle lag (below 0.002 ns):
4 ns in all, once the lag is applied and outside the landing window of a step.

Synchronization engine
----------------------

The engine is off while ENGINE_EN is zero (state DISABLED). When it is set
the node starts in INTEGRATE. The role is a register (SM, SC, CM, or
standalone, in which the engine stays DISABLED).

Which PCFs a node uses
~~~~~~~~~~~~~~~~~~~~~~

An SM or SC uses only PCFs that arrive on PCF_KIND 2 VLs (compressed IN and
CA, relayed CS). A CM uses only PCFs on PCF_KIND 1 VLs (an SM's IN, CS and
CA). Other PCFs are still switched but the engine ignores them.

Permanence
~~~~~~~~~~

A PCF received at ``tr`` (free-running) with transparent clock ``Dt`` becomes
permanent at ``tp = tr + Dmax - Dt``, or ``tr + 2 Dmax - Dt`` for a CS at an
SM or SC. Records wait in a 32-entry queue. Each port may hold at most
PQ_LIMIT entries. A record that finds the queue or its port's share full is
dropped (PQ_FULL). Records leave the queue in tp order once the free-running
timer passes ``tp + 256 ns``, which covers the parse latency, so every later
step sees events in time order. A released point is also placed on the
synchronized clock: its cycle time is the current cycle time minus the
free-running time elapsed since tp, to within one 2^-16 ns unit.

Compression (CM)
~~~~~~~~~~~~~~~~

Up to four compression processes run at once, each keyed by type,
integration cycle and cluster time. A released IN or CA joins the collecting
process with its key. Otherwise it opens a new process with ``tp1`` = its tp
when one of the four is free and its membership bit has not opened another
live process, and is dropped (NO_PROCESS) if not. A point whose bit is
already in the process is ignored, so a babbling SM counts once. While the
CM is synchronized only INs of its current and next cycle are compressed,
so INs with made-up cycle numbers open nothing.

Observation window i (i = 1 .. f+1) of a process covers
``[tp1 + (i-1)P, tp1 + iP)``, so a point on an edge belongs to the later
window. The process closes at the end of window 1 if it holds fewer than two
points, at the end of a later window that received no point, and at the
latest at ``tp1 + (f+1)P``. After a close, a point of the same key opens a
new process, so processes for one cycle, and for adjacent cycles across the
cycle-number wrap, can be open together.

At close the k points, as offsets from tp1, are sorted. With
``d = min(f, (k-1) div 2)`` the correction is
``tcc = (s[d] + s[k-1-d]) / 2``, which is the reference's fault-tolerant
average for k = 1 to 4 and for k >= 3f and always lies between the
(f+1)-th smallest and (f+1)-th largest points. The compression point is
``tcp = tp1 + (f+1)P + Tco + tcc``. The compressed PCF has the process's
type, cycle and cluster time, and the OR of its points' memberships.

Closed processes are sorted one a cycle, in the order they closed. When four
processes close in the same cycle, the last compressed PCF is handed to
dispatch 20 cycles (47 ns) after the timer first reaches the end of its last
window plus 352 ns (the release lag and a close margin that covers the
release of a full permanence queue). Tco must be at least 512 ns, which
covers this and the dispatch path.

Scheduled points and acceptance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An SM dispatches its IN of each cycle at cycle time DISPATCH. The expected
permanence point of the compressed IN, in cycle time, is

* at an SM or SC: ``TS = DISPATCH + 2 Dmax + (f+1)P + Tco``
* at a CM (its own compression point): ``TS = DISPATCH + Dmax + (f+1)P + Tco``

The acceptance window is ``[TS - Π, TS + Π]`` and its close, ``TS + Π``, is
the correction point. Software keeps ``TS + Π`` below CYCLE_LEN.

A point is in window when it is a compressed IN (at a CM, one of its own
compression results) of the current cycle and cluster time whose permanence
point lies in the window. Among them the best has the most membership bits,
ties going to the earliest. Every other IN point the node uses (another
cycle, another cluster time, outside the window) ORs its membership into the
asynchronous membership. At the correction point:

* with a best point, the clock steps by ``TS - tp(best)`` and RATE_TRIM
  changes by the step (in 2^-16 ns) shifted right arithmetically by
  RATE.SHIFT, saturating at +-RATE_LIMIT (RATE_LIMIT zero keeps the trim at
  zero), unless this correction point detects a clique or a sync loss;
* the sync count is the number of bits of the best point within
  MASTER_MASK (0 without one). The async count is the number of bits of the
  asynchronous membership within MASTER_MASK and outside the best point's
  membership. Removing the best point's bits keeps one node's lie from
  counting both ways;
* a clique is detected when the sync count is strictly below the async
  count;
* the cycle counts towards sync loss when the sync count is below
  INT_THRESHOLD;
* the asynchronous membership is then cleared.

The correction point of the cycle in which a node integrates or aligns is
not evaluated. Because a point is known only once its record is released,
the step of an SM or SC lands up to 320 ns after the correction point (the
256 ns release lag and the pipeline), and that of a CM up to 64 ns after it.

An SM does not send its IN when the dispatch point passed more than 256 ns
before the engine could act on it (for example after a load). A forward
clock fault larger than Π that comes after a correction point moves the
cluster's IN of the next cycle past the node's next correction point, so a
high-integrity node stays off by the fault through the next cycle and
recovers at the correction point after it. A
CM holds at most eight compressed PCFs waiting for their compression point.

States
~~~~~~

The states are DISABLED 0, INTEGRATE 1, COLD_START 2, CA_WAIT 3, SYNC 4,
STABLE 5. "Integrate on a PCF" means: set the cycle number and cluster time
from the PCF and set the cycle time so that the PCF's permanence point (its
compression point at a CM) lies at TS, then enter SYNC. "Align" means the
same with cycle 0 and cluster time 0.

SM:

* INTEGRATE: integrates on a compressed IN with at least INT_THRESHOLD
  membership bits. A relayed CS is answered: the SM sends a CA at the CS's
  permanence point + CA_OFFSET and enters CA_WAIT. After LISTEN_TIMEOUT in
  INTEGRATE it enters COLD_START.
* COLD_START: sends a CS with its own bit on entry and every CS_PERIOD.
  The dispatch points lie on a grid that starts at the entry CS and steps
  by CS_PERIOD on the free-running timer. Each periodic CS carries the
  first timer sample at or after its grid point, so less than one cycle
  after it, and the steps do not accumulate. Answers a relayed CS and enters CA_WAIT. Integrates on a compressed IN as
  in INTEGRATE.
* CA_WAIT: aligns on a compressed CA with at least INT_THRESHOLD bits whose
  permanence point lies within Π of its own CA's dispatch point +
  ``2 Dmax + (f+1)P + Tco``, and enters SYNC. After CA_TIMEOUT it returns to
  the state it came from.
* SYNC: dispatches an IN at DISPATCH in every cycle, accepts and corrects,
  and detects cliques. It enters STABLE after STABLE_CYCLES consecutive
  cycles with a sync count of at least STABLE_THRESHOLD. It ignores CS and
  CA.
* STABLE: as SYNC. It returns to SYNC when the sync count falls below
  STABLE_THRESHOLD.

A standard-integrity SM answers every relayed CS, its own included. A
high-integrity SM ignores a CS that carries its own bit, and never sends more
than one IN per integration cycle.

SC: as an SM that sends nothing, never leaves INTEGRATE by time-out and
ignores CS and CA.

CM:

* INTEGRATE: compresses INs and integrates on its own compressed IN with at
  least INT_THRESHOLD bits. A CS is relayed at once, adding its residence to
  the TC, and the CM enters COLD_START.
* COLD_START: relays every CS, compresses CAs and INs. Its compressed CA
  with at least INT_THRESHOLD bits is dispatched and aligns the CM. Only a
  CM in COLD_START dispatches a compressed CA. CA processes still open when
  it aligns or integrates are discarded, because they belong to other
  cold-start rounds and would align SMs on another cycle 0. Its
  compressed IN with at least INT_THRESHOLD bits integrates it as in
  INTEGRATE, so a CM that misses a cold start joins from the INs of a
  running cluster.
* SYNC and STABLE: compresses INs, corrects its own clock on its own
  compression points, dispatches and detects cliques, as an SM. It neither
  relays CS nor compresses CA.

A CM dispatches each compressed PCF at its compression point while it is not
synchronized, and in high-integrity mode always. A synchronized
standard-integrity CM holds its compressed INs until the correction point and
dispatches only the best. Its TC carries the hold, and Dmax must cover
it.

Any role in SYNC or STABLE leaves for INTEGRATE after LOSS_CYCLES
consecutive cycles that count towards sync loss (sync loss). On a clique a
standard-integrity SM enters COLD_START, and any other standard-integrity
node enters INTEGRATE. A high-integrity node instead integrates at once on
the asynchronous compressed IN with the most bits seen in the cycle, the
earliest on a tie, if it
has at least INT_THRESHOLD bits, and otherwise enters INTEGRATE. It then
takes one large correction and is back within the next cycle. The reference
leaves this recovery open, and the rule is ours.

Registers
---------

The APB4 port decodes 18 address bits. Registers are 32 bits wide at
word-aligned addresses. Plain registers answer in the access phase with no
wait state, with the value they held in the setup phase. A write honours ``i_pstrb`` on read-write registers and
IRQ_STATUS. An access
to an address that is not mapped or not word-aligned, and a write to a
read-only register, answer with ``o_pslverr``. Writes that clear a per-port
drop counter, CLIQUE_COUNT or LOSS_COUNT, and writes to SW_STEP, ignore the
strobes. A write answered with ``o_pslverr`` changes nothing, the table
holding register included. ``i_pprot`` is ignored. Fields not listed read
as zero.

Control and parameters
~~~~~~~~~~~~~~~~~~~~~~

=======  ==============  ====  ===========  ==============================================
offset   name            type  reset        fields
=======  ==============  ====  ===========  ==============================================
0x000    ID              RO    0x464C5454
0x004    VERSION         RO    0x00010000
0x008    CTRL            RW    0x00000013   1:0 ROLE (0 SM, 1 SC, 2 CM, 3 standalone),
                                            2 HIGH_INTEGRITY, 5:4 F (0..2), 8 ENGINE_EN
0x00C    NODE            RW    0x00000000   4:0 SM_INDEX, 15:8 DOMAIN, 23:16 PRIORITY
0x010    PCF_ETYPE       RW    0x0000891D   15:0
0x014    MARKER          RW    0x00000000   critical-traffic marker
0x018    PCF_VL          RW    0x00000000   15:0 VL ID of engine PCFs
0x01C    SRC_MAC_LO      RW    0x00000000   SA bytes 2..5
0x020    SRC_MAC_HI      RW    0x00000000   15:0 SA bytes 0..1
0x024    MASTER_MASK     RW    0xFFFFFFFF   configured SMs
0x028    PERIOD          RW    0x25A5A5A6   nominal period, 2^-28 ns
0x02C    PCF_PORTS       RW    0x00000000   7:0 egress ports of engine PCFs
0x040    OBS_WINDOW      RW    1000         P, ns
0x044    DMAX            RW    30000        ns
0x048    TCO             RW    1000         ns, at least 512
0x04C    PI              RW    1000         acceptance half-window Π, ns
0x050    CYCLE_LEN       RW    100000       integration cycle, ns
0x054    CLUSTER_LEN     RW    8            8:0 cycles per cluster cycle, 1..256
0x058    DISPATCH        RW    1000         ns in cycle
0x05C    CA_OFFSET       RW    1000         ns
0x060    CS_PERIOD       RW    100000       ns
0x064    LISTEN_TIMEOUT  RW    300000       ns
0x068    CA_TIMEOUT      RW    300000       ns
0x06C    THRESH          RW    0x04020201   5:0 INT_THRESHOLD, 13:8 STABLE_THRESHOLD,
                                            23:16 STABLE_CYCLES, 31:24 LOSS_CYCLES
0x070    RATE            RW    4            4:0 SHIFT
0x074    RATE_LIMIT      RW    0            2^-28 ns per cycle
0x078    PQ_LIMIT        RW    8            5:0 permanence-queue entries per port
0x080    BYTE_TIME       RW    52418        ns x 2^16
0x084    TT_START_WIN    RW    16           7:0 cycles
0x088    DRR_QUANTUM     RW    1536         11:0 bytes
0x08C    TT_RESERVE      RW    32           9:0 cells
0x090    QUOTA_TT        RW    512          9:0 cells
0x094    QUOTA_RC        RW    512          9:0 cells
0x098    QUOTA_BE        RW    512          9:0 cells
=======  ==============  ====  ===========  ==============================================

Per-port registers sit at 0x100 + 32 x p:

=======  ============  ====  ==========  ==============================================
offset   name          type  reset       fields
=======  ============  ====  ==========  ==============================================
+0x00    STATIC_DELAY  RW    0           ns added to the TC of PCFs sent on the port
+0x04    PORT_QUOTA    RW    0x02000200  9:0 RC cells, 25:16 BE cells
+0x08    SCHED_COUNT   RW    0           9:0 bank 0 entries, 25:16 bank 1 entries
=======  ============  ====  ==========  ==============================================

Status
~~~~~~

=======  =============  ====  ==============================================
offset   name           type  fields
=======  =============  ====  ==============================================
0x0C0    STATUS         RO    2:0 protocol state, 4 SYNCED, 5 INIT_DONE,
                              6 SWAP_PENDING, 7 ACTIVE_BANK
0x0C4    LAST_CORR      RO    last correction step, signed ns x 2^16,
                              saturated to 32 bits
0x0C8    MEMB_COUNTS    RO    5:0 sync count, 13:8 async count, at the last
                              correction point
0x0CC    CLIQUE_COUNT   RW    cliques detected, saturating, a write clears
0x0D0    LOSS_COUNT     RW    sync losses, saturating, a write clears
0x0D4    CYCLE          RO    7:0 current integration cycle
0x0D8    TIME_LO        RO    a read captures o_sync_time, returns 31:0
0x0DC    TIME_HI        RO    63:32 of the value captured by TIME_LO
0x0E0    IRQ_STATUS     W1C   see below
0x0E4    IRQ_ENABLE     RW    same bits, reset 0
0x0E8    SWAP           RW    write 1 to bit 0 to request a bank swap,
                              reads 1 while it is pending
0x0EC    SW_STEP        WO    signed ns, steps the synchronized clock,
                              reads as zero
0x0F0    RATE_TRIM      RO    signed, 2^-28 ns per cycle
0x0F4    FREE_CELLS     RO    9:0 free buffer cells
=======  =============  ====  ==============================================

SW_STEP is the one write-only register. Its magnitude must be below
CYCLE_LEN.

Interrupt status bits, each set by its event and cleared by writing one:

===  ============  ================================================
bit  name          event
===  ============  ================================================
0    DROP          a frame was dropped for any reason
1    SWAP_DONE     a bank swap took effect
2    SYNC_GAINED   entered SYNC from another state
3    SYNC_LOST     sync loss
4    CLIQUE        clique detected
5    INIT_DONE     post-reset initialization finished
===  ============  ================================================

``o_irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE.

Drop counters
~~~~~~~~~~~~~

The counter of ingress port p and reason r is at 0x400 + 128 p + 4 r
(r = 0 to 31, codes as in the fate table, unused codes read zero). Counters
are 32 bits, saturate at all ones and are cleared by any write.

The per-link counters (table window below) are kept in two RAM banks. The
egress ports update one bank (TT_OVERRUN, TT_AGED, TT_LATE) and ingress and
the synchronization engine the other. A read returns the sum of the two
halves, saturated at all ones, and a write clears both. Each bank retires one
update a cycle from a queue, and no drop event is lost at any rate the core
can produce:

* an egress drop travels with the frame's release and is counted when the
  buffer manager takes that release. The buffer manager takes at most one
  release a cycle from all ports, so the egress bank gets at most one update
  a cycle. A register access uses the bank only when no egress update is
  queued, so the egress queue holds 2;
* a drop that names a link comes from a frame of at least 60 bytes, so the
  ingress side makes at most one update a cycle over all ports, and its queue
  holds 70.

A count can trail its drop. A per-port counter shows an ingress drop to a
read that starts 68 cycles after the frame's last-beat handshake, a PQ_FULL
drop to one that starts 80 cycles after it, and a NO_PROCESS drop to one that
starts 46 cycles after the free-running timer passes the PCF's tp + 256 ns.
A per-link
update from that side can wait behind 69 others, so it shows to a read that
starts 100 cycles after the drop. An egress drop is counted only when the
buffer manager takes the frame's release, and it shows in both counters to a
read that starts 8 cycles after that. Up to 4,096 releases can wait (512
frames, each released by up to eight ports) and they are taken one a cycle,
so an egress count can trail its drop by that many cycles, and by more while
register accesses hold releases back.

A clearing write clears what has been counted. A drop counted after the
write, such as an egress drop whose release is taken later, counts from zero.
DROP in IRQ_STATUS is set when a drop is counted, so for an egress drop at
the release take.

An access to a per-link counter waits (``o_pready`` low) until no egress
update is queued. While it waits, the egress ports offer no new release, so
the wait is at most 13 cycles longer than an access with nothing queued.

Tables
~~~~~~

Tables are reached through windows of 8 bytes per entry. The low word of an
entry is at +0 and the high word at +4. A write of a low word goes to a
holding register shared by all tables. A write of a high word commits
{high word, holding register} to the entry at once, so a lookup never sees
half an entry. A read of either word reads the entry. Table writes, the
clearing writes of the link drop counters included, must set every strobe,
and a write with fewer answers ``o_pslverr``.

============  ================================  ======================================
window        address                           entry
============  ================================  ======================================
VL table      0x10000 + 8 i, i = VL ID[11:0]    VL entry
schedule      0x20000 + 0x2000 p + 0x1000 b     {cycle 39:32, slot 47:40, offset 31:0}
              + 8 e
slot timing   0x30000 + 0x800 b + 8 s           {close 63:32, open 31:0}
policers      0x34000 + 0x2000 b + 8 j          {LIMIT 63:32, INCR 31:0}
link drops    0x38000 + 4 i                     32-bit counter, a write clears
============  ================================  ======================================

A table access waits with ``o_pready`` low while the table's RAM is busy with
a lookup. The order of a table write and a lookup of the same entry in the
same cycle is free. The link drop counters are 32 bits, saturating.

Schedules, slot timing and policers have banks 0 and 1. The active bank is
ACTIVE_BANK, and software writes the other one, with the other bank's
SCHED_COUNT field. The active bank and its count are written only before the
clock is first synchronized after reset. A swap requested through SWAP
takes effect at the next cluster-cycle boundary, or, when requested in the
last integration cycle of a cluster cycle, at the boundary after it. Then the
three tables swap together, SWAP_PENDING clears and SWAP_DONE is set. A TT
frame already in a slot or on the wire is unaffected. A frame whose last
beat came before the swap is still checked against the old bank, up to 64
cycles after it, so software writes the old bank's slot-timing and policer
entries only from 64 cycles after SWAP_DONE is set. While a swap is
pending, a port's guard band in the last integration cycle before the swap
also respects the first instant of the other bank.

Reset and initialization
------------------------

The core has one clock and one reset. Reset returns every cell, empties every
queue, clears the permanence queue and the compression processes, sets the
protocol to DISABLED, the free-running timer and the synchronized clock to
zero and every register to its reset value. After reset the RAM-backed
tables (VL table, schedules, slot timing, policer state and configuration,
per-link counters) are cleared to zero by a sweep of 4,096 cycles. Until it
ends, ``o_rx_tready`` is low and table windows hold ``o_pready`` low. Other
registers answer from the first cycle after reset. ``o_tx_tvalid`` is low
during reset and initialization. A frame under way on a transmit port when
the core is reset ends without its last beat, and the MAC must abort it on
the wire. A frame that a MAC was sending when the core was reset is lost.
Its rest, which the MAC sends after initialization, is received as a frame
of its own and, with every table empty, dropped and counted (RUNT or
UNKNOWN_VL). A MAC that is itself reset in mid-frame must end the frame with
``tlast`` and ``tuser`` set, and it is dropped (MAC_ERROR).

Configuration rules
-------------------

Software must keep these, and the behaviour is undefined otherwise:

* ``TS + Π + 320 ns < CYCLE_LEN`` and ``DISPATCH > Π`` at every role;
* Dmax covers the largest link delay, plus residence, plus at a standard CM
  the hold until the correction point;
* ``(f+1) x P < 2^24`` ns and Tco at least 512 ns;
* PERIOD is at most 2.4 ns, and BYTE_TIME is as stated in the Egress
  section and changes only while every port is idle, because a frame's
  guard span is taken at its enqueue and its pacing step at its start;
* TT instants keep out of ``[correction point, correction point + Π + 320 ns]`` and
  lie at least 64 cycles plus the frame's receive time after the slot's
  receive-window close;
* CYCLE_LEN is at least 5 us, so the releases of the aging sweep at a
  cluster-cycle boundary (three cycles a slot, 768 cycles on every port at
  once, and up to 2,048 releases taken one a cycle) are taken well inside
  the cluster cycle;
* every PCF VL has class RC and its own policer;
* CA_TIMEOUT is shorter than LOSS_CYCLES x CYCLE_LEN, so a node that
  aligned alone loses sync only after every SM waiting on its round has
  aligned or timed out.
