Register block, errors, doorbells, MSI-X and local completions
==============================================================

These five units sit beside the forwarding path. ``nk_regs`` takes one register access per
side per cycle from translation, in cycle 7, and hands it on in the same cycle to the unit
that owns the offset. Every owner gets an ``nk_csr_if`` with one channel per side, applies
the host channel before the chassis channel, and returns read data one cycle later from a
register. ``nk_regs`` keeps the route of each read for a cycle and picks the owner's data,
so a read costs no extra cycle and the owner's flop drives the read data path.

Routing
-------

.. csv-table::
   :header: "Offsets", "Owner and channel"
   :widths: 35, 65

   "0x0000-0x01FF", "``nk_regs`` itself (ID, BUILD, STATUS, counters)"
   "0x0400-0x0BFF", "``csr_xlat_h`` or ``csr_xlat_c``, on the channel of the side that made the access"
   "0x0C00-0x0DFF", "``csr_npt_h`` or ``csr_npt_c``"
   "0x1000-0x10FF", "``csr_err``"
   "0x2000-0x20FF", "``csr_trk``, only when TRACKER_EN is set"
   "DB_RING, SPAD_PEER", "the peer's ``nk_doorbell``, on the accessing side's channel"
   "rest of 0x3000-0x30FF", "the own side's ``nk_doorbell``"
   "0x4000-0x4FFF", "the own side's ``nk_msix``"

The trick with the doorbells is that the register block does the crossing. A host access
to SPAD_PEER[i] arrives at the chassis doorbell unit on channel H at the SPAD_OWN[i]
offset, and a host ring arrives there as a DB_RING write on channel H. So each doorbell
unit only has to know which channel is its own: on its own channel it serves everything,
on the peer channel only the ring and the scratchpads. The two instances need no wires
between them.

STATUS bits 4 and 5 live in the error block. A STATUS read also sends a plain read of
CONTAIN on ``csr_err`` in the same cycle, and the two contained bits are merged into the
read data. This costs nothing because an access never needs ``csr_err`` and STATUS at
once, and it avoids a port between the two units.

Errors
------

``nk_err`` works in two stages. The first stage counts the reports of each type, finds the
severities of unmasked reports per side and picks the first-error candidate with a
priority encoder over the sources (the two link-down sources come last). The second
stage applies all of that to the status, counters and log, and the pulse and interrupt
outputs come straight from the first-stage flops. The split keeps the popcount over
eleven sources away from the 32-bit counter adds.

Containment entry from a fall of ``link_up`` uses the input directly, so the side is
contained one cycle after the fall, before any later TLP of that side could be forwarded
under a link that came back.

A CONTAIN write of 0 does not always leave containment at once. The exit is applied only
when the side has been contained for 15 cycles and its ``flush_busy`` input is low, and
until then it waits in ``exit_pending``. The 15 cycles cover a TLP translated just before
containment began, which reaches its queue up to seven cycles later, where the flush can
see it. The top level ORs ``flush_busy`` of a side from the side's own egress queue, the
peer's NP queue, its local request queue and both trackers. A write of 1 to the bit, or a
hardware entry, cancels a waiting exit. When neither waits, the exit is applied one cycle
after the write, as before.

MSI-X
-----

Each vector has one "owed" bit. A trigger sets it, a send clears it, and the PBA is the
owed bits of vectors that cannot send. The pick is round robin: one priority encoder looks
at the owed vectors that can send above the last one picked, a second at all of them, and
the first wins if it found one. So a busy low vector cannot starve a high one, and no
carry chain sits on the path. The common ``nk_rr_arb`` has two in series, and with it this
was the slowest path of the unit in a trial synthesis. The pick is registered, and the message is built from the table in the next
stage into the LP output register. MSI-X enable and function mask are registered before
use, so a change takes effect one cycle later. The table has 32 entries of 97 bits, 3,104
bits in all, and is kept in flops.

Local completions
-----------------

A local request is held in a capture stage for one cycle, because a register read's data
arrives one cycle after the request. The capture stage already holds the byte count and
lower address, so the queue entry is complete when it is pushed. The queue is an
``nk_fifo`` of 32 entries (121 bits each) in flops. Its head and the timeout port share the
LC output register, and a turn bit gives the other one priority after each grant.
``tmo.ready`` does not depend on ``tmo.valid``.

Reads refused by an egress flush arrive on ``refuse`` and wait in one register, so
``refuse.ready`` is a flop. A refused read is answered with UR, its byte count and lower
address computed from the forwarded header as for any UR answer, and with the original
requester ID and tag. It takes the turn of the timeout port when no timeout request is
waiting, and it releases no NP credit, because the egress queue released it.

When the unit's own side enters containment, the requests in the capture stage and the
queue at that moment are dropped from the head, one per cycle, each giving its NP credit
back. A completion already in the LC output register is not withdrawn. Requests that
arrive later are the side's own register accesses and are answered as usual.

Limitations
-----------

A vector that is masked after its message was picked still sends that message, even while
the message waits for LP. The PCIe rule is that a masked vector sends nothing, so the
window is the two pipeline stages plus any time LP holds ``ready`` low. Withdrawing a beat
that is already offered would break the LP handshake, so we left it.

The configuration mismatch report always names the host side, because no TLP is behind
it.

Checks
------

Each unit has a bound checker: one owner per access, the STATUS side read, the tracker
channel idle without the tracker, containment entry and exit causes, first-error log
stability, status bits rising only with events, rings always landing, doorbell interrupts
only for set and unmasked bits, one MSI-X pick per cycle and only of an open vector, LP and
LC holding their beat until ready, no local queue overflow, both local sources served
within two free cycles, no containment exit while ``flush_busy`` is high, and a credit for
every dropped local request.

The unit testbench in ``dv/unit/regs`` compiles ``sw/nk_ntb_regs.h`` through DPI-C and
reaches every register through the header's offsets and masks, with expectations typed in
from the register reference. Other register owners are replaced by stand-ins that answer
with a tag of their block, channel and address. The build without tracker and segment
table is checked by a second register block in the same testbench.

.. csv-table::
   :header: "Test", "What it checks"
   :widths: 20, 80

   "header", "header offsets and fields against the register reference"
   "reset", "reset values on both sides, unmapped offsets, the build without tracker, a reset in mid-traffic and an access in the first cycle after it"
   "access", "RO, RW, RW1C, WO and write-clear behaviour, two-dword accesses"
   "banks", "own and peer scratchpads, per-side doorbell and MSI-X banks, same-cycle writes and reads from both sides"
   "route", "each owner block from both sides: address, data, strobes and read data; nothing else reaches them"
   "counters", "random counter events, write clear, clear with event, wrap"
   "errors", "every type's status, count, severity pulse and interrupt, first-error priority, masking, containment entries and exit, link down, configuration mismatch"
   "msix", "3-DW and 4-DW messages, coalescing, pending bits under vector mask, function mask and disable, doorbell mask, ring and clear in one cycle, LP backpressure, all 32 vectors at once"
   "contain_exit", "a software exit held while ``flush_busy`` is high and for the settle time, a flush of the other side not holding it, a held exit cancelled by link down and by a write of 1"
   "lreq_contain", "queued requests dropped with their credits at containment, the completion already offered still sent, a register read while contained answered, a refused 4-DW read answered with UR without a credit"
   "lreq", "register read completions, UR and CA byte counts and lower addresses, timeout completions, round robin, a full queue drained under backpressure, NP credit returns"
   "random_a, random_b", "random accesses from both sides against a model of the doorbell, scratchpad, MSI-X map and mask registers"
   "\*_x", "the reset, errors, msix and lreq tests started from a random state of one unit"
