Foula-TSN registers
===================

Software reaches the core through one APB4 completer on ``i_clk`` with a
16-bit byte address. Every register is 32 bits wide at a word-aligned
address. Configuration is held in flops and drives the units directly, the
per-port counters are flops updated by a short pipeline, and the tables
behind the forwarding, FRER and egress units are reached through one
window. The C header ``sw/fl_tsn_regs.h`` carries every offset, field and
reset value below.

Bus rules
---------

We follow the rules of the Foula-TTE register port:

- A plain register answers in the access phase with no wait state. No
  access ever waits, the table window included.
- An access to an unmapped or unaligned address answers with ``o_pslverr``
  and reads zero. A write to a read-only register is ignored and answers
  with ``o_pslverr``. A write answered with ``o_pslverr`` changes nothing.
- A write to a read-write register honours ``i_pstrb`` byte by byte. A
  write-one-to-clear register clears only in the bytes whose strobe is set.
  The command bits (CTRL, GATE_CHANGE, TBL_GO) act only when the strobe of
  byte 0 is set. A clearing write to a counter ignores the strobes.
- ``i_pprot`` is ignored. Bits that no field uses read zero and ignore
  writes.
- A transfer may start in the first cycle after reset. No transfer
  completes while ``i_rst_n`` is low.

Read data are taken in the setup phase and writes take effect at the end of
the access phase.

Address map
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - range
     - contents
   * - 0x0000 to 0x00FF
     - global registers
   * - 0x0100 to 0x011F
     - table window
   * - 0x1000 + 0x200 p
     - block of port p (0 to 7), configuration at +0x000 and counters
       at +0x100

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - offset
     - name
     - type
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x464C5453
     -
   * - 0x004
     - VERSION
     - RO
     - 0x00000001
     - 31:16 major, 15:0 minor (version 0.1)
   * - 0x008
     - CTRL
     - RW
     - 0
     - 0 CLEAR_COUNTERS (a write of one clears every per-port counter,
       reads zero)
   * - 0x010
     - TICK_DIV
     - RW
     - 424
     - 15:0 timer tick period in cycles, minus one
   * - 0x014
     - EXPRESS_RESERVE
     - RW
     - 0
     - 11:0 buffer cells that only express classes may take
   * - 0x018
     - EXPRESS_TC
     - RW
     - 0
     - 7:0 classes entitled to the express reserve
   * - 0x01C
     - STEP_THRESHOLD
     - RW
     - 1000
     - 31:0 ns, a larger time step makes the gates re-derive their place
   * - 0x020
     - FRER_SWEEP_DIV
     - RW
     - 1023
     - 23:0 cycles between FRER sweep slots
   * - 0x030
     - FREE_CELLS
     - RO
     -
     - 11:0 free buffer cells
   * - 0x040
     - IRQ_CAUSE0
     - W1C
     - 0
     - 7:0 VERIFY_OK, 15:8 VERIFY_FAIL, 23:16 LINK_CHANGE, 31:24 GATE_DONE,
       bit p of each field for port p
   * - 0x044
     - IRQ_CAUSE1
     - W1C
     - 0
     - 7:0 GATE_ERR (bit p for port p), 8 LATENT
   * - 0x048
     - IRQ_MASK0
     - RW
     - 0
     - same bits as IRQ_CAUSE0
   * - 0x04C
     - IRQ_MASK1
     - RW
     - 0
     - same bits as IRQ_CAUSE1
   * - 0x050
     - LATENT_INST
     - RO
     - 0
     - 7:0 recovery instance of the latest latent error

The timer tick (``o_tick``) is a one-cycle pulse every TICK_DIV + 1 cycles,
so the reset value gives one pulse a microsecond at 425 MHz. The counter
reloads TICK_DIV one cycle before each pulse, so a new value sets the
period from the first or second pulse after the write.

Interrupts
----------

Each cause bit is set by its event and cleared by writing one to it. An
event in the same cycle as the clearing write leaves the bit set.
``o_irq`` is high in every cycle in which a bit is set in both a cause
register and its mask. A cause bit is set in the cycle after its event.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - cause
     - event
   * - VERIFY_OK
     - the port's verify state changes to succeeded, the state being taken
       as disabled at reset
   * - VERIFY_FAIL
     - the port's verify state changes to failed
   * - LINK_CHANGE
     - the port's link state (OK, local fault, remote fault) changes, the
       state being taken as OK at reset
   * - GATE_DONE
     - the port's gate engine has installed a requested admin list
   * - GATE_ERR
     - the port's gate engine found a configuration error
   * - LATENT
     - a recovery instance signalled a latent error, and LATENT_INST
       takes its number

Port registers
--------------

Port p has a block at 0x1000 + 0x200 p. The reset values let frames pass
with no configuration: the port is on, untagged frames go to VLAN 1 with
PCP 0, PCP n selects class n, gates are off and every class is open.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - offset
     - name
     - type
     - reset
     - fields
   * - +0x000
     - PORT_CTRL
     - RW
     - 0x00000309
     - 0 PORT_EN, 1 MM_EN, 2 MM_VERIFY_OFF, 3 MM_RX_EN,
       5:4 MM_ADD_FRAG (addFragSize), 11:8 MM_VERIFY_LIMIT (3),
       16 GATE_EN
   * - +0x004
     - PORT_VLAN
     - RW
     - 0x00000001
     - 11:0 DEFAULT_VID, 15:13 DEFAULT_PCP
   * - +0x008
     - PCP_TC
     - RW
     - 0x76543210
     - class of PCP n in bits 4n+2:4n
   * - +0x00C
     - TC_PREEMPT
     - RW
     - 0
     - 7:0 preemptable classes on transmit
   * - +0x010
     - MM_VERIFY_TIME
     - RW
     - 10000
     - 23:0 ticks between verify mPackets
   * - +0x014
     - IN_QUOTA
     - RW
     - 2048
     - 11:0 cells held by frames from this port
   * - +0x018
     - GATE_FALLBACK
     - RW
     - 0xFF
     - 7:0 gate states while the time is not valid
   * - +0x01C
     - HOLD_ADVANCE
     - RW
     - 0
     - 15:0 ns
   * - +0x020
     - ADMIN_BASE_LO
     - RW
     - 0
     - admin base time, ns, bits 31:0
   * - +0x024
     - ADMIN_BASE_HI
     - RW
     - 0
     - admin base time, ns, bits 63:32
   * - +0x028
     - ADMIN_CYCLE
     - RW
     - 0
     - admin cycle time, ns
   * - +0x02C
     - ADMIN_EXT
     - RW
     - 0
     - admin cycle time extension, ns
   * - +0x030
     - ADMIN_LEN
     - RW
     - 0
     - 8:0 entries of the admin list, 0 to 256
   * - +0x034
     - GATE_CHANGE
     - WO
     -
     - 0 a write of one requests an admin list change, reads zero
   * - +0x038
     - PORT_STATUS
     - RO
     -
     - 2:0 verify state, 4 preemption active, 9:8 link state
   * - +0x040 + 4c
     - MAX_SDU(c)
     - RW
     - 1524
     - 10:0 queueMaxSDU of class c, bytes without FCS after the R-TAG edit
   * - +0x060 + 4c
     - OUT_QUOTA(c)
     - RW
     - 2048
     - 11:0 cells queued for this port and class c

The verify state codes are 0 disabled, 1 initial, 2 verifying, 3 succeeded
and 4 failed. The link state codes are 0 OK, 1 local fault and 2 remote
fault.

ADMIN_BASE is the 64-bit value {ADMIN_BASE_HI, ADMIN_BASE_LO}. The gate
engine reads ADMIN_BASE_LO, ADMIN_BASE_HI, ADMIN_CYCLE, ADMIN_EXT
and ADMIN_LEN when a change is requested, so software writes them and the
admin list before it writes GATE_CHANGE. Each write of one to GATE_CHANGE
sends one request pulse to the gate engine in the cycle after the access
phase.

Counters
--------

Every counter is 32 bits, counts from zero at reset, saturates at
0xFFFFFFFF and never wraps. A write of any value clears it.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - offset
     - name
     - counts
   * - +0x100
     - RX_FRAMES
     - good frames received
   * - +0x104
     - RX_OCTETS
     - octets of those frames, FCS included
   * - +0x108
     - TX_FRAMES
     - frames sent
   * - +0x10C
     - TX_OCTETS
     - octets of those frames, FCS included
   * - +0x110
     - MM_ASSY_OK
     - frames reassembled
   * - +0x114
     - MM_ASSY_ERR
     - reassembly errors
   * - +0x118
     - MM_SMD_ERR
     - SMD errors
   * - +0x11C
     - MM_FRAG_RX
     - fragments received
   * - +0x120
     - MM_FRAG_TX
     - fragments sent
   * - +0x124
     - MM_HOLD
     - holds asserted
   * - +0x180 + 4r
     - DROP(r)
     - frames dropped for reason r (1 to 18), as listed below

The drop reasons are 1 FCS, 2 MCRC, 3 RUNT, 4 OVERSIZE, 5 XGMII_ERR,
6 SMD, 7 FRAG_CNT, 8 NO_START, 9 NEW_START, 10 LINK_FAULT, 11 VLAN,
12 UNKNOWN, 13 NO_DEST, 14 NO_CELL, 15 FRER, 16 QUOTA, 17 MAX_SDU and
18 PORT_OFF. Offset +0x180 (reason 0) is not mapped.

Each port's counters take events from eight lanes: the receive MAC's two,
ingress, the buffer manager, egress, the transmit MAC's two, and the FRER
lane when it names the port. Every event is counted, including several
events on one counter in one cycle. A frame event adds one to the frame
counter and its octets to the octet counter.

An event presented in cycle t is counted at the end of cycle t + 2, so a
read whose setup phase is in cycle t + 3 or later sees it. A clearing write
takes effect at the end of its access phase, ahead of any event counted at
the same edge. If the access phase is in cycle t + 2 or earlier, the event
counts after the clear, and if it is later, the event was counted before
and is cleared. No event is lost to a clearing write.

CLEAR_COUNTERS in CTRL acts on every counter of every port in the same way.

Table window
------------

.. list-table::
   :header-rows: 1
   :widths: 10 15 8 10 57

   * - offset
     - name
     - type
     - reset
     - fields
   * - 0x100
     - TBL_SELECT
     - RW
     - 0
     - 3:0 table, 0 VLAN, 1 FDB, 2 STREAM, 3 SEQGEN, 4 RCVY, 5 FRERCNT,
       6 GCL
   * - 0x104
     - TBL_ADDR
     - RW
     - 0
     - 15:0 entry address
   * - 0x108 + 4i
     - TBL_DATA(i)
     - RW
     - 0
     - bits 32i+31:32i of the 128-bit entry, i = 0 to 3
   * - 0x118
     - TBL_GO
     - WO
     -
     - a write starts an access, bit 0 one for a write, zero for a read
   * - 0x11C
     - TBL_STATUS
     - RO
     - 0
     - 0 BUSY, 1 REFUSED

Software sets TBL_SELECT, TBL_ADDR and, for a write or a command that
takes a key, the data words, then writes TBL_GO and polls TBL_STATUS until
BUSY is clear. The request carries the four data words for reads as well.
The window holds the request until the unit that owns the table
acknowledges it (forwarding owns VLAN and FDB, FRER owns STREAM, SEQGEN,
RCVY and FRERCNT, egress owns GCL). The owner answers within 64 cycles.

- On every acknowledgement the data words take the returned word, which
  is the entry for a read and the owning unit's answer for a write (the
  result of an FDB command, for example).
- REFUSED takes bit 127 of the word returned with a write, set when the
  owning unit refused the write, and clears on a read. Software rewrites
  the data words before each write because the answer replaces them.
- A write to TBL_SELECT, TBL_ADDR, a data word or TBL_GO in a transfer
  that starts while BUSY is set is ignored and answers with
  ``o_pslverr``. Reads are always answered.
- A write to TBL_GO while TBL_SELECT holds 7 or more is ignored and
  answers with ``o_pslverr``.

BUSY rises at the end of the TBL_GO access phase and clears at the end of
the acknowledgement cycle. The window carries 128 bits either way, and
each table uses the low bits that its entry needs.

Recovery instances
------------------

Each of the 256 recovery instances has a configuration and state entry in
``TBL_RCVY`` at address 0 to 255. Every entry is cleared by reset, except
that each instance starts with TAKE_ANY set. A write sets the whole entry,
state included, so software writes an instance with TAKE_ANY set before any
stream uses it. A read returns the configuration and the current state.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - bits
     - field
   * - 0
     - ALGORITHM, 0 vector and 1 match
   * - 5:1
     - HISTORY_LEN minus one (history of 1 to 32)
   * - 6
     - TAKE_NO_SEQ
   * - 7
     - LATENT_EN
   * - 31:8
     - RESET_TIMEOUT, ticks
   * - 55:32
     - LATENT_PERIOD, ticks
   * - 59:56
     - LATENT_PATHS
   * - 60
     - TAKE_ANY (state)
   * - 79:64
     - LATENT_DIFF
   * - 95:80
     - RecovSeqNum (state)
   * - 127:96
     - history (state), bit 96 + k for the number RecovSeqNum - k

The counters of instance i are in ``TBL_FRERCNT`` at address 8i + n, in
bits 31:0 of the entry. They are 32 bits, saturate at all ones, and a
write of any data clears the one addressed.

===  ==============
n    counter
===  ==============
0    PASSED
1    DISCARDED
2    OUT_OF_ORDER
3    ROGUE
4    LOST
5    TAGLESS
6    RESETS
7    LATENT_RESETS
===  ==============
