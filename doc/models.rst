Protocol models
===============

Two rules of the block decide ordering and ownership: the cold-start and
integration handshake of the synchronization engine, and the ownership of
buffer cells. Each is checked with a small Murphi model before its RTL
settles. ``make model`` runs both with Rumur (Debian package ``rumur``, the
generated C compiled with ``-O2 -mcx16``). The target is outside CI. Each
model must finish in five minutes, and both were cut down to do so.

Cold start
----------

``dv/model/murphi/coldstart.m`` models two SMs and one CM, fault-free, in
both integrity modes (chosen by the start state). The messages are CS,
relayed CS, CA, compressed CA, IN and compressed IN. Every message in every
state is either handled or ignored by an explicit rule, and any other
combination is an error. The SMs power up in any order, so the staggered
power-up is one of the explored orders.

It checks:

* every SM and the CM in SYNC agree on cycle 0 (the same cold-start round);
* from every reachable state all three nodes can still reach SYNC
  (a liveness property, so no node is locked out);
* no deadlock.

It leaves out time. An observation window closes at any moment after its
first point, time-outs fire at any moment in their state, and sync loss
fires only once nothing can still align the node, which stands for the rule
that CA_TIMEOUT is shorter than LOSS_CYCLES integration cycles. A cold-start
round stands for the cycle-0 alignment that CS and CA carry. The model holds
at most two rounds and five messages in flight, one IN per SM, an integrate
threshold of one and two compression processes. It runs in about 45 s.

Findings:

* A CM with two CA processes of different rounds aligned on the first and
  then dispatched the second, so an SM waiting on the second round aligned
  on another cycle 0. The specification now lets only a CM in COLD_START
  dispatch a compressed CA and discards CA processes still open when it
  aligns. Test: ``protocol/cm_coldstart``, in which a late CA opens a
  process that closes after the CM has aligned and must not be dispatched.
* A CM that aligned alone, after both SMs had timed out of CA_WAIT, stayed
  in SYNC with no way back while the SMs could only integrate on its
  compressed INs, which never came. Sync loss resolves it, which needs
  CA_TIMEOUT to be shorter than LOSS_CYCLES integration cycles, now a
  configuration rule. Test: ``cluster/staggered_power_up``, whose result is
  not known yet.

Cell ownership
--------------

``dv/model/murphi/bufown.m`` models the buffer manager cycle by cycle with
three cells, two ingress ports, two egress ports and frames of up to two
cells. Each cycle one port may allocate a cell, one frame may end (commit
with a reference count from its destination mask, or drop), one egress port
may release its copy, and the walker returns one cell to the free FIFO. The
tables are the free FIFO, the links, the reference counts and the head
metadata. The only stalls are the ones the specification states: commit and
release are valid/ready channels, and they wait while the walk queue is full.

It checks that free plus held cells always equal the total, that no cell is
both free and held, that no cell is in the free FIFO twice, and that from
every state all cells can return.

Findings:

* A mid-frame drop and the last release of another frame in the same cycle
  both started the single chain walker. Chains now wait in a walk queue.
  The buffer manager queues drops and releases for its walker, which its
  random tests exercise. The directed test ``bufmgr/drop_release_same_cycle``
  sweeps a mid-frame drop against another frame's last release at offsets
  of -3 to +4 cycles.

It runs in about 15 s and leaves out bank arbitration and data, quotas and
more than one frame per egress port.
