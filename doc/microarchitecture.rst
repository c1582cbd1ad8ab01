Microarchitecture
=================

The core is eight units on one clock (``i_clk``) and one synchronous
active-low reset (``i_rst_n``). Types and field layouts live in ``fl_pkg``.
The top, ``fl_tte``, holds nothing but wiring. This note states the contracts
between units. What is seen at the ports is in the interface specification.

Units
-----

========================  ============  ==============================================
unit                      module        job
========================  ============  ==============================================
Ingress parser            fl_ingress    one per port, AXI4-Stream slave, stamps, parse,
                                        PCF checks, word gathering, cell writes, commit
Forwarding and policing   fl_forward    VL lookup and port binding, TT receive window,
                                        RC policers
Buffer manager            fl_bufmgr     four banks, bank arbitration, free list, links,
                                        metadata, reference counts, quotas, enqueue
Egress scheduler          fl_egress     schedule RAM, TT slots, RC, BE and PCF queues,
                                        guard band, frame reader, TC patch, AXI master
Local clock               fl_clock      free-running timer, synchronized clock, cycle
                                        counters
Compression engine        fl_compress   four processes, windows, sorter, FTA, tcp
Protocol state machine    fl_protocol   permanence queue, role state machines,
                                        acceptance, corrections, dispatch
Registers                 fl_regs       APB4, configuration, tables, counters, IRQ
========================  ============  ==============================================

Common modules: ``fl_ram_sp`` (one-port, registered read), ``fl_ram_1r1w``
(one write and one registered read port, old data on a same-address
collision), ``fl_fifo`` (show-ahead, flops) and ``fl_rr_arb``.

Handshake rules
---------------

Every internal channel follows one of four patterns.

* **valid/ready.** A transfer happens in a cycle where both are high. The
  source holds its payload stable while valid is high and ready is low.
  Channels: lookup, check, alloc, write, commit, read request, release, PCF
  record.
* **Pulse.** One-cycle valid, no backpressure; the sink must take it.
  Channels: lookup, check and alloc responses, read data, enqueue, released
  permanence record, compressed PCF, engine PCF descriptor, clock commands,
  drop events.
* **Table request.** The register block raises ``tbl_valid`` with a stable
  request and holds it until the owner pulses ``tbl_done`` (with ``tbl_rdata``
  for a read). ``tbl_valid`` is low for at least one cycle after ``tbl_done``.
* **Level.** Configuration, time and status. These are registered at the
  source.

Each ingress port has at most one lookup, one check and one allocation in
flight. Read requests may be pipelined; read data returns exactly
``BUF_RD_LAT`` (2) cycles after the grant, in grant order.

Time signals
------------

======================  =======  ===============================================
signal                  format   meaning
======================  =======  ===============================================
``free_time``           64.16    free-running timer, never stepped
``ctime``               32.16    synchronized time within the integration cycle
``cycle``               8 bits   integration cycle number
``cluster_time``        64.0     synchronized time at the start of this cycle
``cycle_start``         pulse    ``ctime`` wrapped to the next cycle this cycle
``cluster_start``       pulse    ``cycle`` wrapped from cluster length - 1 to 0
``synced``              level    protocol in SYNC or STABLE, or role standalone
======================  =======  ===============================================

The clock adds ``period`` (2^-28 ns) every cycle to the free-running
accumulator and ``period + rate_trim`` to the synchronized one. Carries of
the 92-bit accumulators are split and registered so that no carry chain is
longer than 32 bits in a cycle. All time outputs of one cycle are mutually
consistent.

Ingress to forwarding
---------------------

The lookup request carries the VL ID (DA bytes 4..5) once the DA is in and
the marker (DA bytes 0..3) has matched. The response gives ``hit`` and the
entry. A miss carries ``DROP_UNKNOWN_VL`` (entry invalid or tag mismatch) or
``DROP_WRONG_PORT`` (entry's ingress port differs from the requester).

The check request is sent at the end of a TT or RC frame that is still alive.
For TT it checks ``synced`` (``DROP_TT_UNSYNC``) and the slot window
``open <= arr_ctime.ns <= close`` (``DROP_TT_WINDOW``). For RC it runs the
GCRA policer (``DROP_RC_CONTRACT``). A frame dropped for any other reason
sends no check and does not advance its policer.

The request carries ``bank`` and ``synced``, the table bank and the
synchronization state at the frame's last-beat handshake. The staging FIFO
stores both with every beat and the parser takes them from the last beat into
the frame summary. The check reads the slot window and the policer's INCR and
LIMIT from this bank, and judges ``DROP_TT_UNSYNC`` from this state, rather
than from those at the grant, because a frame can wait in the FIFOs, for the
arbiter and behind a table access until after a swap.

Ingress to buffer
-----------------

Allocation returns one cell, linking it behind ``prev`` unless ``first``. The
buffer manager applies every quota and the TT reserve and answers
``DROP_QUOTA`` or ``DROP_BUFFER_FULL`` when refused. Word ``w`` of cell ``c``
is stored in bank ``(w + c) mod 4`` at address ``2c + w div 4``. The commit
carries the descriptor, destination mask and cell count. With ``drop`` set it
releases the cells held (possibly none) and undoes their quota charges.
Otherwise the reference count is set to the popcount of the mask and one
enqueue pulse carries the descriptor and mask to egress. A commit with an
empty mask is a drop without a reason.

Buffer to egress
----------------

Egress port blocks each take at most one enqueue per cycle and never refuse
one. An enqueue takes effect three cycles after its pulse, because the
frame's wire time is computed on the way in. Reads carry ``tt`` for TT prefetch. Per bank the grant order is TT
reads, other reads, then writes, round robin within each group. The read
response carries the cell's link. A release names a frame's head cell. The
buffer manager decrements the frame's reference count and, at zero, walks the
chain back to the free list and returns the quota charges.

Each port queues its releases in a RAM of 512 entries (128 words of four
behind a three-entry output stage), and the buffer manager takes at most one
release a cycle from all ports. Every queued release names the head cell of a
different frame, and that frame keeps its cells until its release is taken,
so at most 512 releases can wait and a port never finds its queue full. A
burst of TT overruns therefore stalls nothing and loses no cell.

A queued release also carries a two-bit drop tag (``fl_rel_drop_e``): sent,
or dropped as TT_OVERRUN, TT_AGED or TT_LATE. The drop is counted when the
buffer manager takes the release, not when the port decides it. At a take
with a drop tag, ``fl_egress`` reads the frame's ingress port and VL from a
RAM of frame records (512 x 15, indexed by head cell, written at every TT
enqueue) and emits the drop event two cycles after the take. Because the
buffer manager takes at most one release a cycle, egress emits at most one
drop event a cycle for all ports together. A head cell is enqueued again
only after the buffer manager has freed its chain, which is several cycles
after the last release was taken, so a record is never overwritten before it
is read.

The register block raises ``rel_hold`` while a per-link counter access waits
for the egress bank. A port that is not already offering a release then
keeps ``rel_valid`` low. An offer already made stays up until it is taken,
so the valid/ready rule holds, and the takes stop after at most one per
port.

Engine to egress
----------------

The protocol engine pushes a PCF descriptor when the free-running timer
reaches its reference time. Egress queues it on every port in the mask
(depth 4, a full queue drops it) and builds the frame at transmission:
DA = {marker, PCF VL}, SA from the register, EtherType, then the PCF fields.
The transparent clock written is ``tc_stored + stamp + static_delay`` where
``stamp`` is the egress first-beat handshake on the free-running timer. The
same patch is made to forwarded frames whose descriptor has ``pcf`` set.

Egress schedule walk and search
-------------------------------

``fl_egr_tt`` walks the port's schedule one entry at a time: it reads an
entry, holds it until its instant, serves it and reads the next. A
cluster-cycle boundary restarts the walk at entry 0. A restart on
synchronization or on a bank change instead searches the bank for the
number ``pos`` of entries whose instant lies before the restart point, the
cycle and cycle time registered at the restart. The bank is sorted by
(cycle, offset), so this is a binary search by probes of 2^9 down to 2^0
entries: the probe of step b reads entry ``pos + 2^b - 1``, and when that
entry lies before the restart point ``pos`` grows by 2^b. ``pos`` is then a
multiple of 2^b, so the probe address and the new ``pos`` are bit
operations with no carry. The first probe is the largest power of two not
above the entry count n, so a search takes at most floor(log2 n) + 1 probes,
and a later probe past the entry count is left out in one cycle without a
read. After the last step the walk fetches entry ``pos``
(or the first entry of the next cluster cycle when ``pos`` is the entry
count) as after any other entry, and that entry has not passed at the
restart. An assertion checks this of every search.

Each probe takes four registered steps: the next address, the read request
to the schedule RAM, the capture of the 40-bit {cycle, offset} of the
response, and the compare with the restart point, whose result sets
``pos``. No path goes from the RAM's output to its address in one cycle. A
request waits for the RAM's round-robin arbiter, which serves one of the
eight ports and the table window a cycle per bank, so it waits at most
eight cycles. Ten probes therefore take at most 120 cycles, and with the
last step and the fetch of the entry found the walk holds it at most 132
cycles after the restart (90 cycles measured with eight ports searching
together). The guard band has no next instant meanwhile, so no PCF, RC or
BE frame starts, and it takes the held entry as the next instant once it
has been stable for four cycles.

The search reads no skipped entry, so frames in the slots of skipped
entries are settled by the slot flags. The flag ``missed`` of a slot is set
when an instant passes while the clock is not synchronized and the slot
holds a frame, and cleared when a frame enters. A frame with the flag set
is dropped (TT_LATE) at its slot's next instant. A restart by search also
starts the slot sweep that runs after every cluster-cycle boundary, which
reads each occupied slot in three cycles and, while the clock is
synchronized, drops a flagged frame as TT_LATE as well as an aged one.
Flagged frames therefore leave their slots within about 768 cycles of the
restart, and the next frame for such a slot is not overrun. The sweep
reports an aged frame with the flag set as TT_LATE too. Any other frame in
the slot of a skipped entry is served at the slot's next instant as usual.

Egress pacing
-------------

Each port paces its starts to the wire as the interface specification
states, with the pacing point ``p`` held on the low 36 bits of the
free-running timer in 2^-16 ns. The frame reader computes the span
(L + 21) x BYTE_TIME of a frame exactly in its own ``fl_egr_wire`` while the
first beats go out. After the first-beat handshake it updates ``p`` in four
registered steps (the start ``s``, then ``s - W``, then the larger of that
and ``p``, then the sum with the span). No start is allowed from the start
decision until the compare below has seen the new point. The shortest frame
keeps the reader busy for longer than that, so the update costs no
throughput. A first beat that the MAC holds only moves the handshake, and
both the update and the transparent-clock stamp are taken from it.

A start decided in one cycle has its first beat taken in the next cycle at
the earliest, and the compare with ``p`` is registered, so the gate needs
the timer of the cycle after next. The timer drops the fraction below
2^-16 ns, and its step is floor(PERIOD / 2^12) or one unit more, which the
truncated timer cannot predict. ``fl_egress`` therefore keeps its own copy of
the low 12 bits of the clock's free-running accumulator, fed from the same
PERIOD register and reset. It knows every step three cycles before the
timer shows it and gives all ports the exact timer two cycles ahead. The
gate then opens exactly in the cycle before the first cycle at or past
``p``. This binds the clock to keep the free-running accumulator the plain
sum of the registered PERIOD from reset, and an assertion in ``fl_egress``
compares the prediction with the timer in every cycle. A testbench that
presets the timer by whole ns must move the look-ahead timer and the pacing
points by the same amount, which the top-level backdoor does.

A pacing point more than 64 ns behind the timer is dropped, because
``s - W`` is then the larger for any later start. This keeps every
difference within the 36-bit range. The span saturates at 2^34 units
(262 us), which covers a BYTE_TIME of up to 170 ns.

The guard band still uses the (L + 27) byte-time wire time in 1/16 ns that
is computed on enqueue and kept with each RC and BE queue entry. TT slots
do not keep it, because the guard band applies only to PCF, RC and BE
frames.

The reader checks the pacing with these assertions:

* a first beat is never taken before ``p``;
* the gate seen in a cycle matches whether the timer of the next cycle is
  at or past ``p``, so a ready frame is neither started early nor held past
  the first cycle at or past ``p``;
* no start is made while the gate is closed.

Protocol and compression
------------------------

Ingress sends a record for every PCF that passed its checks, whatever the
role. The protocol engine computes permanence points, releases records in
order and hands INs and CAs from SM-kind VLs to ``fl_compress`` when the role
is CM. Compressed PCFs come back as pulses before their compression point: with
Tco at its 512 ns minimum, at least 47 cycles before the cycle in which the
timer reaches it. All dispatch is done by ``fl_protocol``.

A window end W of a compression process is decided by the first record with
tp at or past W, or by the timer probe of a cycle without a record once the
timer reaches W + 352 ns. The 96 ns past the release lag cover a full
permanence queue: every record with tp below W is due at W + 256 ns, the
queue releases its 32 records one a cycle, and a released record reaches
``fl_compress`` seven cycles after the queue found it due. That is 39 cycles,
93.6 ns at the largest PERIOD of 2.4 ns, so no point of a window comes after
its close. ``fl_compress`` asserts that no record reaches it after a probe
352 ns past its tp.

An SM in COLD_START keeps its CS frames on a grid that starts at the dispatch
point of its entry CS and steps by CS_PERIOD. The CS timer holds the due time
to 2^-16 ns and adds CS_PERIOD to it at every CS, so the compare latency does
not add to the period. The dispatch point of a periodic CS is the first sample
of the free-running timer at or after its due time, which puts it less than one
clock period (2.353 ns at the nominal PERIOD) after its grid point. The request
reaches the dispatcher two cycles after that sample, and the TC carries the
difference.

Records wait in ``fl_prot_order``, an ordered set in flops that releases one
entry a cycle in key order. Its key, data and order arrays are packed, so
synthesis keeps them as registers and infers no memory from them.

Both units take parameters so that they can be laid out alone at a reduced
size. The switch uses the defaults.

===========  ===========  =======  =================  ===============================
module       parameter    default  range              meaning
===========  ===========  =======  =================  ===============================
fl_protocol  PERMQ_DEPTH  32       1 to 63            records in the permanence queue
fl_protocol  CMPQ_DEPTH   8        1 or more          compressed PCFs waiting for tcp
fl_compress  NUM_PTS      32       power of 2, 2..32  points one process can hold
===========  ===========  =======  =================  ===============================

A process must never collect more than ``NUM_PTS`` points, so a netlist with
``NUM_PTS`` below 32 is for layout only and does not meet the specification.

Compression sorter
------------------

``fl_cmp_sorter`` is the 15-level odd-even merge network over 32 offsets,
pipelined at two levels a stage. An offset is the point's distance from tp1
in 40 bits of 2^-16 ns. It keeps the full resolution of the points, because
a coarser offset can put tcc outside s[d] and s[k-1-d]. An input register
and eight stages give 9 cycles from a close to the sorted points, and a new
process can enter every cycle. Empty entries are all ones, so they sort last
and an idle network holds still. Two levels, each a compare and a select,
take 1,125 ps at the slow corner in synthesis, which leaves room for the
wiring. The sorter holds 13,275 flop bits (nine stages of 32 offsets with
their tags), against 4,448 for one bank with a two-entry queue.

A closing slot enters the sorter in its close cycle when no slot is
pending. Slots that close together stay pending and enter one a cycle,
oldest first and in slot order within a cycle, so a slot is pending for at
most three cycles. At most one slot opens a cycle, so a record that needs a
process finds a slot whenever one is idle or closing, for every P and any
record rate. ``cmp_slots`` proves both bounds.

The compression point must still be reached after the pulse when four
processes close in the same cycle. We count from cycle 0, the first cycle in
which the timer is at least the window end W plus 352 ns.

===================================================  ======  ==========
step                                                 cycles  last pulse
===================================================  ======  ==========
close decision on the timer probe                    3       3
three slots ahead of the last process                3       6
its own sort                                         9       15
FTA                                                  5       20
===================================================  ======  ==========

In cycle 0 the timer is below W + 352 ns + 2.353 ns, and tcp is at least
W + Tco, so with Tco at 512 ns the timer reaches tcp no earlier than cycle 67.
The ordered set in ``fl_protocol`` releases an entry four cycles after the
timer reaches its key, and an entry inserted up to that cycle is released at
the same time. A pulse in cycle 67 or earlier therefore leaves at its
compression point, and the last one comes 47 cycles early.

Clock commands
--------------

The protocol engine issues at most one command (step, rate, load) in any
four consecutive cycles, and none in the cycle after a load is issued. A
step or load that reaches the clock in cycle k is exact as if applied in
cycle k: the clock compensates its own pipeline, and its outputs show the
result no later than cycle k + 4. A load sets the cycle number, the cluster
time and the cycle time that the clock would have shown in cycle k. That
cycle time can lie past CYCLE_LEN, for example when a high-integrity node
integrates on an asynchronous IN of the cycle before, and the clock carries
it into the cycle number and cluster time by up to two cycle lengths. The
protocol engine registers the load's cycle time, computed from the
free-running timer of the cycle before plus one PERIOD, so the loaded cycle
time may be one 2^-16 ns unit low, because the timer is truncated to that
resolution before the add. A step adds to the cycle time with carry into the cycle number and
cluster time in either direction. A rate command sets the trim used from
the next cycle on. A software step from the register block is handled like
a protocol step; if both come in one cycle the clock applies both.

Register block
--------------

Drop events reach ``fl_regs`` from NUM_PORTS + 3 sources: one for each
ingress port, then egress, the protocol engine and the compression engine.
They are registered once and then go to both kinds of counter.

The per-port counters are flops, 18 reasons of 32 bits for every ingress
port. Several sources can hit one counter in a cycle, so the hits are first
summed per counter as bit planes and added in the next cycle.

The per-link counters are held twice, in an egress bank and in a bank for
all other sources. Each bank is an ``fl_ram_1r1w`` of 2,048 words with two
counters in a word, behind a read-modify-write pipeline that forwards the
two writes still in flight. We keep the updates in queues:

* the egress bank takes the single egress source through a two-entry FIFO;
* the other bank takes the rest through ``fl_regs_drop_queue``, which accepts
  a push from every source in the same cycle (7 rows of NUM_PORTS + 2).

A register access goes to both banks in the same cycle, ahead of queued
updates, but only when the egress FIFO is empty. The egress FIFO therefore
never holds more than one update when the next one arrives. While an access
waits, ``rel_hold`` is high, so the egress updates pause and the FIFO
empties. The access result is the sum of the two halves, saturated at all
ones, and a clear writes zero to both. After reset both banks are swept to
zero in 2,048 cycles before the window answers.

``fl_egress`` and ``fl_regs`` take a NUM_PORTS parameter, by default the
package value, so that layout can build them at reduced size. In
``fl_egress`` it sets the number of port blocks and the depth of the
schedule RAM. Each port block keeps one BE queue for every ingress port of
the package. In ``fl_regs`` it sets the ingress ports whose drops are
counted and the per-port registers.
