Foula-TSN microarchitecture
===========================

The core is split into eight units that meet at the interfaces below. The
types are in ``rtl/tsn/fl_tsn_pkg.sv`` and the connections in
``rtl/tsn/fl_tsn.sv``. Every unit runs on ``i_clk`` and leaves reset with
the synchronous ``i_rst_n``. What the ports and registers show is specified
in the Foula-TSN interface specification; this note gives the contracts
between units, which the unit designers and the unit tests rely on.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - module
     - job
   * - ``fl_tsn_rx`` (per port)
     - XGMII decode, start on lane 0 or 4 and realignment, link fault
       sequences, SMD classification, frame and fragment counts, FCS and
       mCRC checks, length limits, FCS and mCRC stripped, two frame
       streams on one word bus, verify and respond events
   * - ``fl_tsn_ingress`` (per port)
     - header parse, lookup request per stream, one row gatherer per
       stream, cell allocation and row writes, commit or drop at the end
       of each frame
   * - ``fl_tsn_forward``
     - VLAN table, four-way hashed FDB with commands, null stream
       identification, destination mask; one lookup a cycle over 16 lanes
   * - ``fl_tsn_frer``
     - commit arbiter over the eight ports, stream table, sequence
       generators, recovery instances, latent error detection, sweep
   * - ``fl_tsn_bufmgr``
     - four banks, free list, links, reference counts, frame quotas,
       express reserve, enqueue to every destination in one cycle, reads,
       release
   * - ``fl_tsn_egress``
     - class queues, gate engine, guard band, hold, strict priority,
       queueMaxSDU, express and preemptable readers with the R-TAG edit
   * - ``fl_tsn_tx`` (per port)
     - preamble and SMD, FCS and mCRC, padding, inter-frame gap with the
       deficit idle count, preemption, hold, verify and respond, link fault
       response, XGMII encode
   * - ``fl_tsn_regs``
     - APB4, configuration, table windows, counters, interrupt, timer tick

Lanes
-----

Lane ``2p`` is the express stream of port ``p`` and lane ``2p+1`` its
preemptable stream. Lookup requests and responses carry the lane.

Receive words
-------------

``fl_tsn_rx`` drives at most one ``fl_tsn_rx_word_t`` a cycle per port with
``o_word_valid``. There is no back pressure, so ingress takes every word.

- ``pre`` selects the stream. A frame's words carry ``sop`` on the first and
  ``eop`` on the last. Every word but the ``eop`` word holds eight bytes.
- The data are the frame from the destination address to the end of the
  payload. Preamble, SMD, fragment count, mCRC and FCS are removed.
- A preemptable frame arrives as the words of its fragments in order.
  Express frames may come between two fragments, never inside an express
  frame. The last word of a fragment that is not the last is kept back
  until the next continuation brings data or ends the frame, so that a
  final continuation holding only the FCS still has a word for its
  ``eop``.
- ``err`` on the ``eop`` word is ``DROP_NONE`` for a good frame or the
  reason the MAC drops it. A dropped frame may end with an ``eop`` word
  that holds no data (``last`` and ``data`` are then don't-care), and a
  preemptable frame in reassembly that is dropped ends with such a word
  on its stream.
- The receive MAC counts its own drops. Ingress only returns the cells.

Lookup
------

Each lane holds ``o_lkp_valid`` with its ``fl_tsn_lkp_req_t`` until
``i_lkp_ready`` (one cycle). A lane has at most one lookup outstanding.
``fl_tsn_forward`` grants one lane a cycle in round-robin order and returns
each result once on the shared ``o_lkp_rsp`` bus, tagged with the lane,
within ``LKP_LATENCY`` cycles of the grant (stated by the forwarding unit,
at most 8).

Buffer writes
-------------

A cell is row ``b`` of bank ``b`` for ``b`` = 0 to 3 at the cell's address,
so a frame's bytes 32k to 32k+31 within a cell go to bank ``k``.

- Allocation, one lane a port. Ingress holds ``o_alloc_valid`` with its
  ``fl_tsn_alloc_req_t`` until ``i_alloc_ready``. In the ready cycle the
  buffer manager gives ``i_alloc_cell`` or raises ``i_alloc_fail`` (quota or
  free pool exhausted). A cell that is not the frame's first is linked
  behind ``prev`` by the buffer manager. A lane is answered within
  ``ALLOC_WAIT`` = 8 cycles, one allocation a cycle in round-robin order.
- Writes, one lane a port. Ingress holds ``o_wr_valid`` with a row until
  ``i_wr_ready``.
- Ingress keeps the rows of both streams in its own small queue.

Each bank serves 16 lanes in fixed time slots. The write lane of port ``p``
is lane ``p`` and its read lane is lane ``8 + p``. A counter ``c`` counts
cycles modulo 16 and is 0 in the first cycle after reset. Lane ``L`` owns
bank ``b`` in the cycles where ``c`` = ``L + 4b`` (mod 16), so every bank
has one owner in each cycle, and a lane owns banks ``b``, ``b+1``, ``b+2``
and ``b+3`` (mod 4) in turn, 4 cycles apart.

- A lane that requests a bank in its own slot always gets it.
- A slot whose owner does not request the bank goes to another lane that
  requests it, in round-robin order. Such a take only comes earlier than the
  lane's own slot, and it never costs an owner its slot.

The figures below hold for writes and reads alike. The move from bank ``b``
to bank ``b'`` counts ``d`` = 1 to 4 banks forward, with bank 0 following
bank 3 and the same bank counting as 4.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - figure
     - value
     - guarantee
   * - ``BUF_WAIT``
     - 16 cycles
     - any request is taken no later than 15 cycles after its first valid
       cycle
   * - ``BUF_STEP``
     - 4 cycles
     - over a run of requests, each presented in the cycle after its
       predecessor is taken, every take is no later than in the schedule
       where each request waits for the lane's own slot, and in that
       schedule a move of ``d`` banks costs exactly ``4d`` cycles
   * - cell time
     - 16 cycles
     - the rows of one cell, from bank 0, plus the move to the next cell's
       bank 0 cost 16 cycles in that schedule, whatever the number of rows

Ingress relies on the cell time. A port whose rows are each requested in
the cycle after the previous one is taken writes at least one cell per 16
cycles after its first row, which waits at most 15 cycles. Rows to
consecutive banks go at least one per 4 cycles, and rows in any order at
least one per 16 cycles. At 10 Gb/s a port needs about 27 cycles to fill a
cell with the shortest frames, a 64-byte frame with its preamble and
minimum gap. Each change between the express and preemptable streams in
the middle of a cell can cost up to 16 cycles more. Such changes come at
most once per fragment, and the row queue of ``ROW_Q_DEPTH`` = 8 rows
absorbs them.

Commit
------

Each ingress holds ``o_commit_valid`` with its ``fl_tsn_commit_t`` until
``i_commit_ready``. Good frames and dropped frames that hold cells both
pass this way; a dropped frame has ``drop`` set and only its cells matter.
``fl_tsn_frer`` takes at most one commit a cycle, round robin over the
ports, and hands one ``fl_tsn_enq_t`` a cycle to the buffer manager with
``o_enq_valid`` and ``i_enq_ready``, in the order it took the commits.

Enqueue
-------

The buffer manager applies the per-port and per-class quotas to every port
of the mask, sets the frame's reference count to the number of copies it
accepts and in the same cycle drives ``o_desc_valid[p]`` with a
``fl_tsn_desc_t`` for each accepted copy. Egress takes one descriptor a
cycle per port with no back pressure. A frame with no accepted copy, or
with ``drop`` set, has its cells returned at once.

Buffer reads
------------

Egress has one read lane a port, shared by its two readers. It holds
``o_rd_valid`` with a ``fl_tsn_rd_req_t`` until ``i_rd_ready``. The data
come back in request order ``RD_LATENCY`` = 3 cycles after the ready
cycle on ``i_rd_data`` with ``i_rd_reader`` echoed. A read of bank 0 also
returns the cell's link on ``i_rd_next``.

Reads take the bank slots of lane ``8 + p`` with the figures of the writes.
A reader that requests the rows of a frame in order, each in the cycle
after the previous take, gets at least one cell per 16 cycles, while the
port sends a row every 10.9 cycles at 10 Gb/s. Each change between the two
readers in the middle of a cell can cost up to 16 cycles more, and egress
must request far enough ahead to cover it.

Release
-------

Egress holds ``o_rel_valid`` with a ``fl_tsn_rel_t`` until
``i_rel_ready`` for every copy that has left or been dropped. The buffer
manager returns the quota charge of that port and class and, at the last
copy, every cell of the frame.

Transmit words
--------------

Egress offers frames to the transmit MAC on two sources, express and
preemptable, each a ``fl_tsn_tx_word_t`` stream with valid and ready. The
``sop`` word carries ``len``, the bytes the MAC will send before its FCS.

- Once a source shows a ``sop`` word it keeps it until the MAC takes it.
- Bytes of a word past ``last`` are undefined, and the MAC masks them.
- Once the MAC has taken a ``sop`` word, every later word of the frame
  must be valid in any cycle in which the MAC asks for it. An underrun is
  a design error, and ``fl_tsn_tx`` asserts against it.
- With ``i_mm_active`` low every class is offered on the express source.
  Egress samples ``i_mm_active`` only when it selects a frame, so a change
  takes effect at a frame boundary.
- ``o_hold`` asks the MAC to end the preemptable fragment in progress at
  its first legal point and start no new one.

Table windows
-------------

The register unit drives one ``fl_tsn_tbl_req_t`` bus. It holds ``valid``
until the unit that owns ``table_id`` answers with a one-cycle ``ack`` on
its own response bus, within 64 cycles. Forwarding owns ``TBL_VLAN`` and
``TBL_FDB``, FRER ``TBL_STREAM``, ``TBL_SEQGEN``, ``TBL_RCVY`` and
``TBL_FRERCNT``, egress ``TBL_GCL``.

Counter events
--------------

Every unit reports counter events as one-cycle ``fl_tsn_cnt_evt_t`` values
on lanes of its own: two per receive MAC, one per ingress, one per egress
port from the buffer manager and from egress, two per transmit MAC, and one
from FRER with its ingress port. The register unit counts every event in
the cycle it arrives. The ``octets`` field is defined only for the frame events. The unit that
decides a drop counts it: the receive
MAC its own reasons, ingress the lookup and allocation reasons, FRER its
discards, the buffer manager quota drops per egress port and egress
queueMaxSDU drops.

Configuration
-------------

``o_port_cfg`` and ``o_glb_cfg`` are registers that change when software
writes them. A unit that reads a field per frame reads it once per frame.
``o_tick`` is a one-cycle pulse every ``tick_div + 1`` cycles and times the
MAC merge verify procedure and the FRER timers.
