Foula-TSN interface specification
=================================

Foula-TSN is an eight-port 10 Gb/s store-and-forward Ethernet bridge core
with its own MACs, frame preemption, time-aware gates with hold and release,
and frame replication and elimination. Each port is an XGMII word stream
behind a 10GBASE-R PCS. This document states what is seen at the ports and
registers, and is the reference for the testbench and its model. The
*Foula-TSN register map* is part of this specification.

The core follows these standards where this document says so, and claims
conformance to none of them:

- IEEE 802.3, clause 99 (MAC merge sublayer), and clauses 46 and 49 for
  XGMII coding;
- IEEE 802.1Q, clause 8.6.8.4 and 8.6.9 (enhancements for scheduled
  traffic), and clause 6.7.2 with 12.30 (frame preemption, hold and
  release);
- IEEE 802.1CB, clauses 7.4 and 7.8 (sequence generation and recovery),
  and 7.4.4 (latent error detection).

All numbers are decimal unless written 0x. Times are in nanoseconds, and a
byte time is 0.8 ns.

Ports
-----

=====================  =====  ========  =============================================
port                   dir    width     meaning
=====================  =====  ========  =============================================
i_clk                  in     1         core clock, 425 MHz
i_rst_n                in     1         synchronous reset, active low
i_rx_valid[p]          in     8 x 1     a receive word of port p = 0..7 this cycle
i_rx_data[p]           in     8 x 64    lane n in bits 8n+7:8n
i_rx_ctrl[p]           in     8 x 8     bit n: lane n is a control character
i_tx_ready[p]          in     8 x 1     the PCS takes the transmit word this cycle
o_tx_data[p]           out    8 x 64    transmit word, lane n in bits 8n+7:8n
o_tx_ctrl[p]           out    8 x 8
i_time_ns              in     64        network time, whole ns
i_time_valid           in     1         network time is valid
i_psel ... i_pprot     in               APB4 requester signals, 16-bit address
o_prdata               out    32
o_pready               out    1
o_pslverr              out    1
o_irq                  out    1         level interrupt
=====================  =====  ========  =============================================

The ``[p]`` ports are packed arrays with port 0 in the lowest slice. All
inputs are sampled and all outputs change on the rising edge of ``i_clk``.

Reset
~~~~~

The core has one clock and one reset. While ``i_rst_n`` is low every
register takes its reset value, ``o_tx_data`` shows idle (0x07 in every lane
with every control bit set), receive words are ignored, ``o_pready`` and
``o_irq`` are low, and the buffer, queues, tables and counters are cleared.
Tables and counters are cleared by the reset itself, so an APB access in the
first cycle after ``i_rst_n`` rises is served normally. After reset a
receiver ignores every word up to the first /S/, so a frame that was on a
receive port when reset ended is neither received nor counted.

PCS contract
~~~~~~~~~~~~

The PCS crosses from its own 156.25 MHz clock. It delivers at most one
receive word a cycle, at the wire rate of one word per 6.4 ns within 100 ppm
(one per 2.72 cycles on average), with at most three words in consecutive
cycles. It takes one transmit word in each cycle in which ``i_tx_ready`` is
high, at the same average rate and with at most three takes in consecutive
cycles. ``o_tx_data`` and ``o_tx_ctrl`` always show the word that the PCS
takes next, and idle when the port has nothing to send. The core never makes
the PCS wait: a frame that has started always has its next word ready.

Time input
~~~~~~~~~~

``i_time_ns`` is the network time that the gate engine follows. It may step
forward or backward. Nothing but the gate engine uses it: the MAC merge
timers and the FRER timers run on ``i_clk``.

Frame formats
-------------

A frame is 64 to 1,528 bytes from the first byte of the destination address
to the last byte of the FCS. A VLAN tag (TPID 0x8100 at byte 12) gives PCP
(bits 15:13 of bytes 14 and 15), DEI and VID (bits 11:0). An R-TAG
(EtherType 0xF1C1) follows the VLAN tag, or the source address in an
untagged frame, and holds 16 reserved bits and a 16-bit sequence number,
most significant byte first:

========  =================================  ======
bytes     field (tagged frame)               note
========  =================================  ======
0..5      destination address (DA)
6..11     source address (SA)
12..15    VLAN tag                           optional
16..17    0xF1C1                             R-TAG, optional
18..19    reserved, sent as received
20..21    sequence number
22..      EtherType and payload
last 4    FCS
========  =================================  ======

In an untagged frame the R-TAG starts at byte 12. A VID of 0 is a priority
tag: the frame takes its port's default VID and keeps its PCP. An untagged
frame takes the port's default VID and PCP. The DA's first byte on the wire
is bits 47:40 of the 48-bit DA field in the registers, and its bit 40 is the
group bit.

XGMII coding
~~~~~~~~~~~~

=========  =====  ====================================================
character  value  use
=========  =====  ====================================================
/I/        0x07   idle
/S/        0xFB   start, in lane 0 or lane 4
/T/        0xFD   terminate, in the lane after the last FCS byte
/E/        0xFE   error
/Q/        0x9C   sequence ordered set in lane 0 or 4, lanes 1 to 3 data
=========  =====  ====================================================

A local fault ordered set is /Q/ with 0x00, 0x00, 0x01 in the next three
lanes, a remote fault ordered set the same with 0x02. A receiver takes
either start lane. The transmitter starts frames in lane 0 or lane 4 and
keeps the inter-frame gap with the deficit idle count of IEEE 802.3 clause
46: every gap is 9 to 15 bytes and they average 12.

An mPacket runs from its /S/ to the first control character after it other
than /E/, that character included, which is its /T/ or the fault that ends
it. A receiver takes an /S/ in lane 0 or lane 4 only outside an mPacket.
An /S/ inside an mPacket, in either lane and whatever lane the mPacket
started in, ends it as a fault like any other control character and starts
nothing. This holds also where the mPacket was already dropped for an
earlier fault, and then nothing more is counted. The bytes after it are
ignored up to the next /S/.

One start outside an mPacket is also ignored. When an mPacket that started
in lane 4 ends in lanes 4 to 7 of a word (its last character stands
there), an /S/ in lane 0 of the next word is not taken and opens no
mPacket, so its bytes are ignored up to the next /S/ in either lane, which
is taken. Such a start comes at most four bytes after the end of the
mPacket before it, where a transmitter keeps at least nine.

mPackets
~~~~~~~~

Every frame or fragment on the wire is an mPacket (IEEE 802.3 clause 99).
The /S/ character takes the place of the first preamble byte.

==================  ============================================  ==========================
mPacket             preamble bytes 1 to 7                         data
==================  ============================================  ==========================
express frame       six 0x55, SMD-E                               frame, FCS
start fragment      six 0x55, SMD-Sn                              frame bytes, mCRC or FCS
continuation        five 0x55, SMD-Cn, fragment count             frame bytes, mCRC or FCS
verify              six 0x55, SMD-V                               60 zero bytes, mCRC
respond             six 0x55, SMD-R                               60 zero bytes, mCRC
==================  ============================================  ==========================

====================  ===========================================
delimiter             value for n = 0, 1, 2, 3
====================  ===========================================
SMD-E                 0xD5
SMD-V                 0x07
SMD-R                 0x19
SMD-Sn                0xE6, 0x4C, 0x7F, 0xB3
SMD-Cn                0x61, 0x52, 0x9E, 0x2A
fragment count n      0xE6, 0x4C, 0x7F, 0xB3
====================  ===========================================

- n of SMD-Sn is the frame count. A transmitter advances its frame count
  by one, modulo 4, for every preemptable frame it starts, and its
  continuations repeat it in SMD-Cn.
- The first continuation of a frame carries fragment count 0, and each
  later one the next count modulo 4.
- A preemptable frame that is not preempted is one start mPacket ending
  in the frame's FCS.
- The last mPacket of a frame ends with the FCS of the whole frame. Every
  other fragment, and a verify or respond mPacket, ends with an mCRC: the
  CRC-32 of that mPacket's own data bytes, computed as an FCS, with its
  third and fourth bytes on the wire inverted (the reflected CRC value
  XOR 0xFFFF0000).

Receive MAC
-----------

The receiver classifies each mPacket by its SMD and passes frames to
forwarding as two streams, express and preemptable. An express frame may
arrive between two fragments of a preemptable frame. At most one
preemptable frame is in reassembly per port.

A frame is dropped for the first fault found in byte order, counted once
in its port's drop counter for that reason, and its cells are returned. An
/E/, a control character or a fault ordered set is a fault at its own byte,
an oversize frame at its 1,529th byte, a bad SMD or count at the SMD or
count byte. RUNT, FCS and MCRC are decided at the /T/. Where several
reasons meet at one byte, the first row of the table wins. Codes are those
of the drop counters.

The trailer of a preemptable mPacket decides what it is. A start mPacket
whose last four bytes are the FCS of its data is a whole frame, one whose
last four bytes are the mCRC starts a reassembly, and one with neither is a
frame with a bad FCS. A continuation whose last four bytes are the FCS of
the whole frame so far ends the frame, one with the mCRC continues it, and
one with neither is a bad mCRC.

====  ==============  ======================================================
code  reason          condition
====  ==============  ======================================================
1     FCS             an express frame whose FCS is wrong, or a start
                      mPacket whose trailer is neither FCS nor mCRC
2     MCRC            a continuation whose trailer is neither the frame's
                      FCS nor its own mCRC (the frame in reassembly is
                      dropped)
3     RUNT            a frame shorter than 64 bytes with FCS (the sum of
                      its fragments for a preemptable frame)
4     OVERSIZE        a frame longer than 1,528 bytes with FCS; the frame is
                      dropped at its 1,529th byte and the rest ignored
5     XGMII_ERR       /E/ or any other control character inside an mPacket
6     SMD             an SMD that is none of the table's values, a
                      preemptable SMD while the receive pMAC is disabled
                      (``MM_RX_EN`` 0), or a fragment count byte that is none
                      of the four values (the frame in reassembly is
                      dropped once and the continuation discarded)
7     FRAG_CNT        a continuation whose frame count differs from the
                      frame in reassembly, or whose fragment count is not
                      the next expected
8     NO_START        a continuation with no frame in reassembly
9     NEW_START       a start fragment while a frame is in reassembly: the
                      older frame is dropped and the new one is received
10    LINK_FAULT      a frame in reassembly, other than the one whose
                      mPacket the fault ordered set interrupts, when the
                      receiver sees a fault ordered set; the interrupted
                      mPacket's frame is dropped as XGMII_ERR
====  ==============  ======================================================

- An mPacket too short to hold its SMD and mCRC or FCS is a runt.
- Preamble bytes other than 0x55 before the SMD are an SMD fault.
- A fragment that is not the last of its frame must end on an 8-byte
  boundary of the frame. One that does not is dropped for FRAG_CNT, so a
  partner that fragments elsewhere is refused.
- A frame whose final fragment is lost stays in reassembly, holding its
  cells, until the next start fragment (NEW_START) or a link fault, since
  the receiver keeps no reassembly timer.
- A continuation dropped for FRAG_CNT or NO_START is discarded whole; a
  frame in reassembly that it does not match is dropped for FRAG_CNT.
- A verify or respond mPacket with a bad mCRC, a length other than 60
  data bytes or a fault is ignored and counted as an SMD error (MAC merge
  counter ``MM_SMD_ERR``); it is not a frame drop.
- MAC merge counters: ``MM_ASSY_OK`` counts frames reassembled from more
  than one mPacket, ``MM_ASSY_ERR`` every drop for MCRC, FRAG_CNT,
  NO_START or NEW_START, ``MM_SMD_ERR`` every drop for SMD and every bad
  verify or respond, ``MM_FRAG_RX`` every good continuation mPacket.
- A good frame counts ``RX_FRAMES`` and its length with FCS in
  ``RX_OCTETS``, before forwarding decides its fate.

A good verify mPacket makes the transmitter of the same port send one
respond mPacket, when ``MM_RX_EN`` is 1; with ``MM_RX_EN`` 0 it is ignored
and not counted. A good respond completes the transmitter's verification
if it is verifying, whatever ``MM_RX_EN`` is.

Link fault
~~~~~~~~~~

A receiver in local fault (it receives local fault ordered sets) makes its
transmitter send remote fault ordered sets in place of frames. A receiver
in remote fault makes its transmitter send idle. The state ends at the first
word that is neither a fault ordered set nor part of a sequence of them,
after at least one such set was seen (there is no sequence counter in this
core). While its receiver reports a fault, a port sends no frame: its
queues keep their frames, which are dropped by quota when the queues fill,
never lost inside the port. When the fault starts, the frame on the wire,
express or preemptable, is ended at once with /E/ and /T/, and a preemptable
frame that was preempted and waits to resume is abandoned. The rest of each
is discarded, each counts one LINK_FAULT drop on the egress port, and the
receive reassembly, frame count and fragment count are reset on both
sides.

Transmit MAC and preemption
---------------------------

The transmitter adds preamble and SMD, pads a frame shorter than 60 bytes
without FCS to 60 bytes with zeros, and appends the FCS. It keeps the gap
with the deficit idle count. It has an express and a preemptable source.

Preemption is **active** on a port when ``MM_EN`` is 1 and verification has
succeeded or is disabled (``MM_VERIFY_OFF`` 1). With preemption not active
every frame goes out as an express frame and is never preempted. The active
state changes only between preemptable frames: a frame begun as preemptable
finishes as preemptable, and a frame begun with SMD-E is never preempted.

With preemption active, an express frame waiting, or the hold, ends the
preemptable mPacket in progress at its first legal point:

- A point lies on an 8-byte boundary of the frame (frame byte offset a
  multiple of 8).
- The fragment ending there holds at least 64 x (1 + addFragSize) - 4
  frame bytes, so at least 64, 128, 192 or 256 bytes for addFragSize 0 to 3.
- At least 60 frame bytes remain, so the final fragment with its FCS is
  64 bytes or more.

A frame of D bytes without FCS can therefore be preempted only if
D >= 124, 188, 252 or 316 for addFragSize 0 to 3. After the mCRC and the
gap the express frame follows, and the preemptable frame resumes with a
continuation once no express frame waits and no hold is in force. A frame
may be preempted any number of times. Each preemption adds 24 bytes to the
wire: the mCRC, a 12-byte gap and the 8-byte continuation header.

Worst-case express wait
~~~~~~~~~~~~~~~~~~~~~~~

An express frame becomes eligible when it is at the head of its class's
queue, its gate is open and no higher class is eligible. With preemption
active, the longest wait from eligibility to the /S/ of its mPacket is the
rest of the longest preemptable frame that cannot be preempted, begun just
before: 8 bytes of preamble, 59 + 64 x (1 + addFragSize) bytes of frame, 4
bytes of FCS and a gap of up to 15 bytes. The bound adds 42 ns for the
pipeline and the PCS's take quantum:

============  ================  ==================
addFragSize   on the wire       bound
============  ================  ==================
0             150 B, 120.0 ns   162.0 ns
1             214 B, 171.2 ns   213.2 ns
2             278 B, 222.4 ns   264.4 ns
3             342 B, 273.6 ns   315.6 ns
============  ================  ==================

With preemption off the express frame waits for a whole frame: at most
8 + 1,528 + 15 bytes, 1,240.8 ns, plus the same 42 ns.
The same whole-frame wait applies once after preemption becomes active, or
after ``TC_PREEMPT`` makes a class preemptable, to a frame the express
reader took before the change.

Hold
~~~~

While the hold from the gate engine is in force, the transmitter starts no
preemptable mPacket and ends the one in progress at its first legal point.
Each rise of the hold counts ``MM_HOLD``. A hold has no effect while
preemption is not active.

Verification
~~~~~~~~~~~~

The verify procedure runs on a timer of ``o_tick`` periods: the tick is one
``i_clk`` cycle every ``TICK_DIV + 1`` cycles (1 us at reset).

==========  ==============================================================
state       meaning
==========  ==============================================================
DISABLED    ``MM_EN`` is 0, or ``MM_VERIFY_OFF`` is 1
INITIAL     waiting for the link: the receiver reports a fault
VERIFYING   verify mPackets sent, waiting for a respond
SUCCEEDED   a respond arrived while verifying
FAILED      ``MM_VERIFY_LIMIT`` verify mPackets went unanswered
==========  ==============================================================

- When ``MM_EN`` becomes 1 with ``MM_VERIFY_OFF`` 0, or ``MM_VERIFY_OFF``
  becomes 0 with ``MM_EN`` 1, or the link fault ends in any state but
  DISABLED, the procedure restarts: the state is VERIFYING and a verify
  mPacket goes out at the next frame boundary.
- Each verify mPacket starts a wait of ``MM_VERIFY_TIME`` ticks. A good
  respond during the wait moves the state to SUCCEEDED. When the wait ends
  without one, another verify goes out if fewer than ``MM_VERIFY_LIMIT``
  were sent, else the state is FAILED.
- A link fault moves any state but DISABLED to INITIAL.
- SUCCEEDED and FAILED hold until one of these events. A respond outside
  VERIFYING is ignored.
- Verify and respond mPackets go out between frames or fragments, never
  inside one, and a respond waits at most for the mPacket in progress. At
  a boundary the transmitter sends, in this order of priority, a due
  respond, a due verify, an express frame, the preempted remainder, a new
  preemptable frame.
- The transition to SUCCEEDED and to FAILED each set an interrupt cause.

Forwarding
----------

Class
~~~~~

A frame's traffic class is ``PCP_TC[PCP]`` of its ingress port, from the
frame's PCP or the port's default PCP. Classes are 0 to 7, and 7 is the
highest priority.

VLAN table and FDB
~~~~~~~~~~~~~~~~~~

The VLAN table has an entry for each VID with its member ports and whether
unknown destinations are flooded to the members or dropped. The filtering
database (FDB) holds 4,096 entries as 1,024 buckets of four ways. The
bucket of a key {VID, DA} is::

  bucket = DA[9:0] ^ DA[19:10] ^ DA[29:20] ^ DA[39:30] ^ {2'b00, DA[47:40]}
         ^ VID[9:0] ^ {8'b0, VID[11:10]}

An entry holds the key, a destination port mask and optionally a stream
handle (0 to 1,023), which is null stream identification (IEEE 802.1CB
clause 6.4). Software inserts and deletes entries by command through the
FDB window: an insert of a new key takes the lowest free way, an insert of
an existing key updates it, and an insert into a bucket whose four ways
hold other keys reports FULL and writes nothing. There is no learning.
Window formats are in the register map.

Destination and drops
~~~~~~~~~~~~~~~~~~~~~

A good frame from ingress port ``i`` with VID ``v`` is handled in this
order:

1. Port ``i`` disabled (``PORT_EN`` 0): dropped, PORT_OFF (code 18).
2. Port ``i`` not a member of VLAN ``v``: dropped, VLAN (11).
3. {v, DA} in the FDB: the mask is the entry's mask, and the frame belongs
   to the entry's stream if it has one.
4. Otherwise, a VLAN that floods: the mask is the VLAN's members; a VLAN
   that drops unknowns: dropped, UNKNOWN (12). Group addresses follow the
   same rule.
5. The ingress port, ports that are not members of VLAN ``v``, and disabled
   ports are removed from the mask. An empty mask: dropped, NO_DEST (13).

These drops are counted on the ingress port. ``PORT_EN`` is read when the
frame's first word reaches ingress, at most 10 cycles after the PCS
delivered its first byte, and a frame on a disabled port takes no lookup and
no cell. A frame that the lookup passes and that finds no cell is dropped as
NO_CELL; a frame that the lookup drops is never counted NO_CELL. DEI is
ignored, and a tagged VID of 0xFFF is used as it is.

Each VLAN write and each FDB insert or delete takes effect in one cycle
before its acknowledgement. A lookup made after the acknowledgement sees
the change, and no lookup sees half an entry. A frame's lookup is made
when its header has arrived, so a command that completes during the
frame's arrival may or may not apply to it.

Buffer and quotas
-----------------

The buffer holds 2,048 cells of 128 bytes. A frame takes one cell per 128
bytes of its length without FCS, from its first byte, so one to 12 cells.

- **Ingress quota.** The cells held by frames from port ``i`` (from the
  allocation of each cell to the release of the frame's last copy) never
  exceed ``IN_QUOTA`` of port ``i``. A frame that would exceed it, or that
  finds no free cell, is dropped, NO_CELL (14), counted on the ingress port.
- **Express reserve.** When the free cells are ``EXPRESS_RESERVE`` or fewer,
  only frames whose class is set in ``EXPRESS_TC`` may take a cell.
- **Egress quota.** The cells of copies queued for port ``e`` and class
  ``c`` (from enqueue to the release of that copy) never exceed
  ``OUT_QUOTA[c]`` of port ``e``. A copy that would exceed it is not queued
  and counted QUOTA (16) on port ``e``. Other copies of the frame are not
  affected.
- A copy leaves its queue, and returns its charge, when its last byte has
  been read from the buffer for transmission, or at once when it is dropped
  at enqueue. The ingress charge returns two cycles after the release of
  the frame's last copy, or after its drop at enqueue. The frame's cells
  reach the free pool (``FREE_CELLS``, the reserve and NO_CELL) within 112
  cycles of that release. An enqueue does not see a charge returned in the
  same cycle.
- A QUOTA drop event carries the frame's length with FCS.

Where frames from several ports meet on one quota or on the free pool near
its limit, which of them is dropped depends on the order of their cell
allocations and is not specified. The model treats a frame as predictable
only while the resource it needs is at least 12 cells from its limit for
every frame that can compete.

Commit, replication and elimination
-----------------------------------

A good frame is committed when its last byte and its lookup result are
both in. Commits are taken one a cycle in round-robin order over the ports;
frames of one ingress port are committed in the order their last bytes
arrived. The commit order is the order in which frames enter every egress
queue.

Stream table
~~~~~~~~~~~~

A frame with a stream handle reads the stream table entry: a sequence
generator, a recovery instance, and an R-TAG action for each egress port.
An entry with both a generator and a recovery instance is a configuration
error, and the window refuses to write it. A frame with no stream handle
keeps its bytes on every port. A window write to the stream table or a
generator applies to the commits taken after it. A frame dropped before
the commit (by the MAC, the lookup or its allocation) touches no generator
or recovery instance.

Sequence generation
~~~~~~~~~~~~~~~~~~~

A frame of a stream with a generator gets the generator's next sequence
number, which replaces any number the frame carried, and the generator
advances by one modulo 2^16 (IEEE 802.1CB clause 7.4.1). Software sets a
generator's next number through the window.

Sequence recovery
~~~~~~~~~~~~~~~~~

A frame of a stream with a recovery instance is passed or discarded by the
instance's algorithm before it is replicated, so copies of one number that
arrive on two ports are eliminated at the merge point. The algorithms are
those of IEEE 802.1CB clause 7.4.3.

- **Vector**, with history length ``H`` (1 to 32). The instance keeps
  RecovSeqNum, a history of H bits and TakeAny. With TakeAny set, a frame
  with number ``s`` passes, RecovSeqNum becomes ``s`` and the history
  holds only ``s``. Otherwise ``d = s - RecovSeqNum`` is taken as a signed
  16-bit difference. A frame with ``d >= H`` or ``d <= -H`` is rogue and
  discarded. A frame with ``d > 0`` passes, the history shifts by ``d``
  and ``s`` becomes RecovSeqNum. A frame with ``-H < d <= 0`` passes if its
  history bit is clear (counted out of order when ``d < 0``) and sets it,
  and is discarded if the bit is set.
- **Match.** A frame passes when TakeAny is set or ``s`` differs from
  RecovSeqNum, and RecovSeqNum becomes ``s``. TakeAny is cleared by a pass.
- **Tagless frames** (no R-TAG and no generator) pass and count TAGLESS
  when the instance's TAKE_NO_SEQ is set, else they are discarded and
  count TAGLESS.
- **Reset timeout.** An instance that passes no frame for RESET_TIMEOUT
  ticks sets TakeAny and counts RESETS.
- Counters per instance, 32 bits, saturating: PASSED, DISCARDED,
  OUT_OF_ORDER, ROGUE, LOST, TAGLESS, RESETS, and LATENT_RESETS. LOST
  counts history bits shifted out clear in the vector algorithm.
- A discarded frame counts FRER (15) on its ingress port and returns its
  cells. DISCARDED counts duplicates only, a rogue frame counts only ROGUE
  and a tagless discard only TAGLESS. PASSED includes tagless passes, and
  tagless frames leave the recovery state alone.
- Each pass of a numbered frame restarts the reset timer. The timeout
  fires at the first sweep visit at least RESET_TIMEOUT ticks after the
  last pass: it sets TakeAny and clears the history, and RecovSeqNum is
  kept. A timeout of 0 fires at the next visit.
- A window write of an instance is never refused. It sets the state as
  well as the configuration, starts the reset timer when it writes TakeAny
  clear, and restarts the latent period. History bits at or above the
  history length read as zero.

The result is that of applying one frame a cycle in commit order, also
when copies of one number commit in consecutive cycles.

Latent error detection
~~~~~~~~~~~~~~~~~~~~~~

With LATENT_EN set, every LATENT_PERIOD ticks an instance compares the
frames it passed (``P``) and discarded (``D``) in the period with its
LATENT_PATHS (``N``): when ``P x (N - 1) - D`` exceeds LATENT_DIFF, it
signals a latent error (interrupt cause ``LATENT``, with the instance
number) and counts LATENT_RESETS (IEEE 802.1CB clause 7.4.4). ``P`` and
``D`` are the PASSED and DISCARDED increments within the period, the period
restarts at the sweep visit that tests it, and LATENT_PATHS of 0 never
signals. A path failure is therefore signalled within two periods and two
sweep rounds.

The reset timeouts and latent error periods are evaluated by a sweep that
takes one pipeline slot every ``FRER_SWEEP_DIV + 1`` cycles (a divider of 0
acts as 1) and visits instances 0 to 255 in order, so every instance is
visited once every 256 x (``FRER_SWEEP_DIV + 1``) cycles, and a timer event
is seen within one sweep round of its due tick. Timers are 24-bit tick
stamps and are exact while a sweep round is shorter than 2^23 ticks. A
sweep slot holds back one commit, so a divider of 0 or 1 costs commit
throughput.

Egress
------

Each port has eight class queues, filled in commit order. Each class is
express or preemptable on its port (``TC_PREEMPT``), which decides which of
the port's two readers sends it while preemption is active.

- **queueMaxSDU.** A copy whose length after its R-TAG edit exceeds
  ``MAX_SDU[c]`` (bytes without FCS) is dropped at enqueue, counted
  MAX_SDU (17) on the egress port.
- **Selection.** A reader takes the head of the highest class that is
  eligible for it: gate open, frame fitting the guard band, and the class
  belongs to that reader. It may select its next frame while the current
  one is being sent; that frame stays at the head of its queue until the
  frame ahead has been read to its last word, and gives way to a higher
  class of the same reader that becomes eligible meanwhile. Once a reader
  offers a frame to the MAC, the offer stands until the MAC takes it. With
  preemption off an express frame therefore waits for at most the frame in
  progress.
- **Reader change.** A frame that has left its queue stays with its reader,
  also when the preemption state or ``TC_PREEMPT`` changes. Until the MAC
  starts it as an express frame or takes its last word, the other reader
  does not take its class. While the preemptable reader holds such a frame
  whose class is not preemptable at that moment (any class while
  preemption is not active), the express reader takes only classes above
  that class, so the frame goes next in strict priority as if it were
  still the head of its class. A frame that a reader has selected but not
  yet taken from its queue gives way as soon as the reader may no longer
  take its class, and until it has, the other reader takes no class at or
  below it.
- **Order.** Copies of one class leave a port in the order they were
  queued.
- **Release.** A copy is released when it has left its queue and its last
  row has been read from the buffer, before it ends on the wire. A frame
  that gave way is read from the buffer again when it is selected again. A
  MAX_SDU drop event carries the edited length with FCS.
- **R-TAG edit**, per copy from the stream table's action for that port:
  KEEP leaves the bytes; INSERT inserts an R-TAG with the frame's sequence
  number after the VLAN tag (or the SA) when the frame has none, and writes
  the number into the one it has otherwise; REMOVE deletes the R-TAG if
  there is one. The transmitter pads a frame that REMOVE made shorter than
  60 bytes.
- **Latency.** With an idle output and open gates, a frame's first
  transmit word is presented within 128 cycles of its last receive word.

Gates
~~~~~

Each port has an operational and an admin gate control list of up to 256
entries. An entry holds an operation (set-gate-states, set-and-hold,
set-and-release), the gate states of the eight classes and an interval of
at least 64 ns. A list has a cycle time, a base time and a cycle time
extension.

- Software writes the admin list and its parameters and sets
  ``GATE_CHANGE``. The change time is the admin base time if it lies ahead
  of ``i_time_ns``, else the first admin cycle start after ``i_time_ns``
  (base time + N x cycle time).
- With gates enabled, entry ``k`` of the operational list is in force from
  ``start + sum(intervals of entries 0..k-1)``. If the entries' intervals
  add up to more than the cycle time, the list is cut at the cycle end; if
  to less, the last entry's states hold to the cycle end.
- At the change time the operational cycle in progress ends. A cycle that
  starts at ``T`` is the last one before a change at ``C`` when
  ``C < T + cycle + extension``; it lasts until ``C``, so it is extended by
  up to the extension or truncated.
- The first change after gates are enabled takes effect at its change time
  with all gates in their fallback states until then.
- While ``i_time_valid`` is low, or after ``i_time_ns`` steps by more than
  ``STEP_THRESHOLD`` from one cycle to the next, the gates take the port's
  fallback states and the hold is released, until the engine has found its
  place in the cycle again (within 1,024 cycles of the time becoming valid
  or of the step). A frame selected while the time was valid can still
  start after it goes invalid, up to 426 ns later, or 548 ns for an express
  frame while preemption is active. A preemptable frame can also wait for
  the express frames sent ahead of it.
- A configuration error (an interval under 64 ns, a list length of 0 or
  over 256, a cycle time of 0) sets the gate error cause; the change is not
  made and the old list stays in force.
- A change that is installed sets the change-done cause.

Guard band. A frame of class ``c`` is selected only if the gate of ``c``
closes at least ``S + 0.8125 x (B + 64)`` ns after the network time of two
cycles before, the product rounded down to whole ns. ``B`` is the mPacket
in bytes (preamble, frame after its edit and padding, and FCS), plus 150
bytes for an express class while preemption is active, for the rest of a
preemptable fragment that cannot be cut. The 64 bytes cover the words of the
frame ahead still to leave, its gap and the preamble. ``S`` is the reader's
worst start delay, ``ceil(2.353 x (16 x min(r, 6) + 56)) + 16`` ns for a
frame of ``r`` buffer rows (``r = ceil(D / 32)`` with ``D`` its bytes
without FCS before the edit), so 224 ns for a 64-byte frame and 374 ns from
165 bytes on. A frame therefore needs 276 ns (64 bytes) to 445 ns (1,528
bytes) more than its mPacket time at 0.8 ns a byte, and windows must be
sized with it. At a close that a hold covers, a preemptable frame needs
only ``S + 0.8125 x (64 x (1 + addFragSize) + 72)`` ns when that is less,
the minimum first fragment's mPacket with the same allowance. A preemptable
frame that express frames preempt after it started may end later than
planned by the express time that preempted it, and that is the only overrun
allowed.

Hold. The hold is raised ``HOLD_ADVANCE`` ns before the start of each
set-and-hold entry and dropped at the start of each set-and-release entry.
``HOLD_ADVANCE`` must be shorter than the entry before each set-and-hold
entry.

List changes. The change time is computed once the admin list has been
read, which takes up to 800 cycles after ``GATE_CHANGE``, so an admin base
time less than about 2 us ahead is met late. The extension in force is the
one installed with the operational list. While a new list is loaded at
the change time every gate shows closed for up to four cycles. The
operational list reads back as installed, with zeros past its length and
before the first installation, and writes to it are acknowledged and
ignored.

All gate checks refer to the network time of the cycle in which the PCS
takes a word: an mPacket's /S/ word at or after the gate's opening and its
/T/ word at or before its close.

Table windows
-------------

Software reaches the tables through the window of the register map with a
128-bit entry. Bit n below is bit n of the window's data words. Every table
is cleared by reset, except that each recovery instance starts with TAKE_ANY
set, and an access is acknowledged within 64 cycles.

VLAN table (``TBL_VLAN``), address VID 0 to 4,095:

======  ===========================================================
bits    field
======  ===========================================================
7:0     member ports
8       flood unknown destinations to the members (1) or drop them
======  ===========================================================

FDB (``TBL_FDB``). A write is a command and a read returns the result of
the last command. Command fields:

======  ===========================================================
bits    field
======  ===========================================================
47:0    DA, first byte on the wire in bits 47:40
59:48   VID
67:60   destination port mask
68      stream valid
78:69   stream handle
81:80   command: 0 lookup, 1 insert, 2 delete, 3 read way
======  ===========================================================

A read-way command takes the address {bucket, way} (address bits 11:0) and
ignores the other fields. The result holds the entry's fields in the same
places, bit 79 set when the key was found (lookup, delete, insert of an
existing key) or the way holds an entry (read way), bits 81:80 the way used
or found, and bit 82 set when an insert found its bucket full. A lookup or
delete of a missing key returns the key with every other field 0 and way
0, an insert into a full bucket returns the command's fields with bit 82
set and way 0, and a read of an empty way returns zeros with bit 79 clear
and the way number. A read of ``TBL_FDB`` before any command returns 0. A
VLAN write is acknowledged with data 0.

Stream table (``TBL_STREAM``), address stream handle 0 to 1,023:

=======  ==========================================================
bits     field
=======  ==========================================================
0        generator valid
8:1      generator
9        recovery valid
17:10    recovery instance
33:18    R-TAG action of egress port p in bits 18+2p+1:18+2p (0 keep,
         1 insert, 2 remove, 3 keep)
=======  ==========================================================

A write with both bit 0 and bit 9 set is refused: nothing is written and
bit 127 of the acknowledged data is set. Sequence generators
(``TBL_SEQGEN``), address 0 to 255, hold in bits 15:0 the next number the
generator gives; a write sets it.

Gate control lists (``TBL_GCL``): address bit 11 selects the admin (0,
read and write) or operational (1, read only) list, bits 10:8 the port and
bits 7:0 the entry. Bits 1:0 hold the operation (0 set-gate-states, 1
set-and-hold, 2 set-and-release), bits 9:2 the gate states (bit c for class
c open) and bits 41:10 the interval in ns.

The recovery instance tables (``TBL_RCVY``, ``TBL_FRERCNT``) are given in
the register map with the recovery instances.

Counters
--------

Per port, 32 bits, saturating, cleared by a write:

================  =====================================================
counter           counts
================  =====================================================
RX_FRAMES         good frames received, before forwarding
RX_OCTETS         their bytes with FCS
TX_FRAMES         frames sent completely
TX_OCTETS         their bytes with FCS and padding, without preamble
DROP[r]           frames dropped for reason r = 1 to 18
MM_ASSY_OK        reassemblies of more than one mPacket
MM_ASSY_ERR       reassembly errors
MM_SMD_ERR        SMD errors and bad verify or respond mPackets
MM_FRAG_RX        continuation mPackets received good
MM_FRAG_TX        continuation mPackets sent
MM_HOLD           rises of the hold
================  =====================================================

Receive drops count on the receiving port, FRER and lookup drops on the
ingress port, QUOTA, MAX_SDU and transmit LINK_FAULT drops on the egress
port. TX_FRAMES counts at the /T/ with max(length, 60) + 4 octets.
MM_FRAG_TX counts at each continuation header, also when the continuation
is then cut by a link fault. A counter may show an event a few cycles after
the word that caused it, and always before the next frame's event on that
port.

Interrupt
---------

``o_irq`` is high while any cause bit is set with its mask bit. Causes are
set by events and cleared by writing 1. They are listed in the register map.

Targets
-------

These are the block's targets. Each result in the README names the make
target that measured it.

- Throughput: with no output oversubscribed, every port forwards 64- to
  1,528-byte frames at 10 Gb/s without loss, sustained, with preemption
  off, with preemption active and with R-TAG removal. An output is
  oversubscribed when its offered bytes, plus 6 per inserted R-TAG and 24
  per preemption counted as if every express frame preempted, exceed the
  line rate.
- Latency: as above, 128 cycles.
- Preemption: the express wait bounds above.
- Gates: with seven ports flooding every class into one output whose list
  gives class 7 an exclusive window behind a hold, every class 7 frame
  starts in its window and ends before its close, no byte of a closed class
  leaves except the preempted remainder allowed above, and no preemptable
  byte is sent in the held interval after ``HOLD_ADVANCE``.
- FRER: a stream replicated over two paths is delivered exactly once per
  sequence number with either path failed, delayed by up to the history
  length or duplicating, and with a rogue sender; a latent error is
  signalled within two periods of a path failure.
- Clock: 425 MHz on ASAP7 at the slow corner.
