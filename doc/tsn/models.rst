Foula-TSN protocol models
=========================

The MAC merge exchange between two ports is checked with a Murphi model,
``dv/tsn/model/murphi/mac_merge.m``, which was written before the merge
logic of the receive and transmit MACs and later extended with the two
egress readers that feed the transmitter. ``make tsn-model`` runs it with
Rumur (Debian package ``rumur``, the generated C compiled with ``-O2
-mcx16``) and fails unless the checker reports no error within five
minutes. The target is outside CI. The model explores about 13.5 million
states, which took 91 s with the checker limited to two threads.

MAC merge link
--------------

The model holds one transmitting MAC merge and one receiving MAC merge
joined by a link that keeps order, and a return path for respond mPackets.
The transmitter's express and preemptable sources are the port's express
and preemptable readers. The receiver reassembles preemptable frames and
delivers both classes. Every mPacket kind that can reach the receiver is
handled by an explicit case, and any other is an error.

Frames wait in class queues in the order they were queued. Classes 0 and 1
are preemptable (``TC_PREEMPT``) and class 2 is the express class. While
preemption is active, classes 0 and 1 belong to the preemptable reader and
class 2 to the express reader. While it is not active, every class belongs
to the express reader. A reader loads the head of its highest eligible
class and commits it in the same step, which takes the frame out of its
queue. The reader then holds the frame until the MAC has taken its last
word, and it holds at most two frames. The express reader offers its
oldest frame at any moment after the commit, so a frame of the preemptable
reader can be ready first. The transmitter takes the express source before
the preemptable one.

Sizes:

* class 1 with two frames of three and one chunks and class 0 with one
  frame of two chunks, all queued at reset, where a chunk boundary is a
  legal preemption point (a one-chunk frame is too short to preempt);
* one express class frame, queued at any moment;
* frame count and fragment count modulo 4;
* three mPackets in flight on the link and one respond on the way back;
* a verify limit of two.

The environment may, once per run each:

* lose an mPacket or a respond, or corrupt the CRC of an mPacket (one
  such link error per run);
* raise and drop a hold;
* clear or set the preemption enable;
* restart verification;
* fault the link, with a preemptable frame half sent or in reassembly.

One start state runs verification and the other has it disabled by
configuration.

Checks
------

* Frames of each class are delivered in the order they were queued,
  whether a preemptable class frame went as preemptable or as express.
* A frame that the preemptable reader holds while preemption is not active
  is not overtaken by a frame of its own or a lower class that the express
  reader loads after it.
* No reassembled frame contains fragments of two frames, and no chunk is
  missing or repeated.
* No frame is delivered twice, and no dropped frame is delivered.
* When the run is over, the queues and readers are empty, and every frame
  was delivered, dropped and counted, lost whole on the link, or is still
  in reassembly (see below).
* No deadlock (Rumur's stuck detection). Because every environment event
  is limited, this also shows that every held frame leaves its reader.

Rules the model fixes
---------------------

We had to decide the following. The interface specification now states
each of them, and the RTL follows them.

* A fragment ends at the first legal point once an express frame waits or
  a hold is raised, never before it holds its minimum and never while
  less than a final fragment remains.
* The transmitter reevaluates whether preemption is active only while no
  preemptable frame is in progress. A frame started as preemptable is
  finished with continuations, and may still be preempted, after
  preemption was disabled or verification restarted. While preemption is
  not active, preemptable class frames are sent with SMD-E.
* The first continuation of a frame carries fragment count 0. The frame
  count advances once per frame started with SMD-S.
* Verify and respond mPackets go only between mPackets and leave a frame
  in reassembly untouched. A respond outside verification is ignored.
* The receiver checks the frame count and fragment count of every
  continuation against the frame in reassembly. A mismatch drops the
  frame in reassembly and discards the continuation. A continuation with
  no frame in reassembly is discarded, and a new start drops the frame in
  reassembly. Each is counted.
* A link fault drops the transmitter's preemptable frame at once and
  resets its frame count. The receiver drops its reassembly when the
  fault ordered sets reach it, which is behind every mPacket already on
  the wire.

The readers follow the reader change rule of the egress specification:

* A committed frame stays with its reader until the MAC has taken its last
  word, also when the preemption state changes. A frame the transmitter
  drops at a link fault counts as taken.
* While a reader holds a frame, the other reader does not load its class.
* While preemption is not active, the express reader loads only classes
  above those of the frames the preemptable reader holds.

The specification lets a class go earlier, when its frame starts as an
express frame, since nothing can overtake that frame on the wire. The
model keeps every class until the last word, which delays loads but
reorders nothing, so it does not check that refinement.

One rule is not in the specification yet. A lost final fragment leaves its
frame in reassembly until the next start or a link fault drops it, because
the receiver has no reassembly timer. The frame holds its cells until
then.

Findings
--------

The checker found no error in the model as it stands. Three faulty
variants, each a rule above left out, give counterexamples, and each
became a directed test of the MAC unit testbench (``tsn_mac``):

* Without the fragment count check, a lost continuation gives a frame
  with a missing chunk. Test: ``rx_errors``, a continuation with fragment
  count 1 where 0 is expected, dropped as FRAG_CNT.
* A transmitter that resumes a preempted frame only while preemption is
  enabled deadlocks, which is the first fault of the review's N1 finding.
  Tests: ``disable_mid_frame`` and ``verify_restart_fail``, in which the
  remainder goes as continuations after the change.
* A receiver that keeps its reassembly across a link fault merges two
  frames when the start of the first frame after the fault is lost. Test:
  ``rx_errors``, a start, fault ordered sets, then a continuation with the
  same counts, dropped as NO_START after the reassembly was dropped as
  LINK_FAULT.

The lost final fragment is covered by ``rx_errors`` as well: the frame in
reassembly is dropped as NEW_START by the next start.

The reader change rule was checked the same way, on copies of the model
with parts of the rule taken out:

===========================================  ===========  ======  ==========================
readers                                      states       time    result
===========================================  ===========  ======  ==========================
with the rule                                13,484,235   91 s    no error
without the rule                             528          < 1 s   held frame overtaken
without the rule or the overtaking check     5,925        < 1 s   class 1 out of order
only the part on held classes                839          < 1 s   held frame overtaken
only the part for the express reader         239,837      1 s     class 1 out of order
===========================================  ===========  ======  ==========================

Without the rule, the preemptable reader commits frame 1 of class 1,
software clears the enable, the express reader commits frame 2 of class 1
and the MAC sends frame 2 first, because it takes the express source
first. With the part on held classes alone, the express reader takes the
class 0 frame in the same way. With the part for the express reader
alone, the express reader commits frame 1 before verification succeeds,
the preemptable reader commits frame 2 after it, and frame 2 is ready
first. The state counts of failing runs vary a little from run to run
with two threads.

The readers of the RTL keep a loaded frame pending at the head of its
queue until they commit it, which the model leaves out. In a copy with
pending frames, the rule does not cover a frame that the preemptable
reader has loaded but not committed when preemption stops. The express
reader can then load a lower class, and when it commits that frame after
the preemptable reader has committed its own, the lower class frame is
sent first. The delay is one frame. Counting the pending class of the
preemptable reader in the last part of the rule removes it, and that copy
passes (1,671,897 states, with link errors and faults left out). The
specification and the RTL do so: a pending frame whose reader loses its
class gives way, and until it has, the other reader takes no class at or
below it.

Left out
--------

* Byte timing, the inter-frame gap and the minimum fragment sizes, which
  the chunks stand for.
* SMD corruption into another valid SMD and corruption of the fragment
  count byte. The codes are far apart, and a corrupted code that is not
  valid is a bad SMD, which drops like a lost mPacket.
* The receive preemptable MAC disabled, runt and oversize frames.
* The verify procedure of the other direction, which is the same machine.
* The order in which the transmitter picks respond, verify and express at
  a boundary. No check depends on it.
* Time. Verify timers expire at any moment while a respond is awaited.
* Pending frames and their giving way to a higher class (see Findings).
* Gates, the guard band and writes to ``TC_PREEMPT``, which stays at
  classes 0 and 1.
* A second express class frame and preemptable class frames queued after
  reset. Either one made the run take 150 s or more on two threads.
* The five other classes. Two preemptable classes and the express class
  give every order of a held class and a later load.

Recovery pipeline
-----------------

``dv/tsn/model/murphi/frer_recovery.m`` models the sequence recovery
pipeline of the FRER unit cycle by cycle, written before its RTL. It runs
under ``make tsn-model`` like the MAC merge model and explores about
520,000 states in about one minute.

The pipeline has one operation a cycle and the stages of the RTL:

* S0 reads the state RAM (1R1W). S4 writes it at the end of its cycle, so a
  read misses the four operations ahead of it.
* S1 merges the two oldest of those from the S4 and S5 registers, S2 the
  next one from S4.
* S2 also computes, before the last forwarding is known, the number
  difference against the merged record and against the number of the op
  one ahead, and whether the reset timer and the latent period have
  expired on the merged stamps.
* S3 decides. When the op one ahead hit the same instance, S3 takes its
  record and picks the precomputed values that match what that op changed
  (its number, a restarted reset timer, a restarted period).
* The period counts of the latent test have their own read-modify-write
  stage after S4, read in S4 and added in S5 with the two results ahead
  merged. The eight counters use the same block.

Operations are commits of any number, sweep visits and configuration
writes, entering in any cycle and in any order, and the tick comes in any
cycle. The sweep thus meets a commit in every relative cycle.

Sizes:

* one recovery instance with the vector algorithm and a history of two;
* sequence numbers modulo 4, so every case of the vector algorithm occurs
  (rogue, ahead, duplicate, out of order);
* a reset timeout and a latent period of one tick, the shortest value
  whose forwarding differs from a longer one;
* period counts modulo 2;
* at most three operations in the five stages at once, which gives every
  pair and triple of forwarding sources.

Checks
------

* Every decision (pass, duplicate, rogue, out of order, lost count, reset,
  end of period) and the record written back equal those of a reference
  copy that applies the same operation alone, in order, in the decision
  cycle.
* The period counts seen at the add stage equal the reference counts, so
  no increment is lost to the clear at the end of a period.
* With the pipeline empty the RAM equals the reference.
* No deadlock.

Decisions
---------

* Timers compare tick stamps. A frame that passes stamps the reset timer
  with the tick count of its decision cycle. The sweep fires the reset when
  the count has moved on by RESET_TIMEOUT or more since the stamp, and
  restarts the latent period with the count of its visit. A stamp set by
  the op one ahead has aged by at most the one tick between the two
  decisions, which S3 evaluates directly.
* A reset clears the history and the timer and sets TakeAny; the number
  stays.
* A configuration write restarts the latent period and clears the period
  counts.

Left out
--------

* Several instances. Operations on another instance only have to miss
  the forwarding compare, and a model with two instances did not finish in
  five minutes. The unit testbench drives six instances at random.
* The match algorithm, tagless frames and table reads, which change no
  forwarded field or only the number.
* The latent test arithmetic and the counter values, which are pure
  functions of the counts the model checks.
* Timer wrap. Ages saturate at the largest timeout, which the RTL's
  24-bit stamps reach only when the sweep lags by half the counter range.
