Register block, errors, doorbells, MSI-X and local completions
==============================================================

These five units sit beside the forwarding path. ``nk_regs`` takes one register access per
side and lane per cycle from translation, in cycle 7, and hands it on in the same cycle to
the unit that owns the offset. Every owner gets an ``nk_csr_if`` with one channel per side
and lane, numbered side * LANES + lane, applies the channels in that order, and returns
read data one cycle later from a register. ``nk_regs`` keeps the route of each read for a
cycle and picks the owner's data, so a read costs no extra cycle and the owner's flop
drives the read data path. The default build has one lane, so the channels are simply host
and chassis. The x16 build and what changes in it are described at the end.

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
to SPAD_PEER[i] arrives at the chassis doorbell unit on a host channel at the SPAD_OWN[i]
offset, and a host ring arrives there as a DB_RING write on a host channel. So each
doorbell unit only has to know which channels are its own: on its own channels it serves
everything, on the peer's only the ring and the scratchpads. The two instances need no
wires between them.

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
thirteen sources away from the 32-bit counter adds. Each tracker has two sources, its
completion checks and its timeouts, so a stream of bad completions never holds a timeout
back and no report is lost.

The configuration mismatch is reported once by ``nk_regs``, with the host side and a zero
header, and is counted and logged once. The first stage then marks both sides, so the
correctable pulse and IRQ_ERROR go to both controllers and both MSI-X units, each of which
sends through its own vector map and table. ERR_MASK bit 14 masks both.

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

Each vector has one "owed" bit. A trigger sets it, a pick clears it, and the PBA shows the
owed bits of vectors that cannot send. The pick is round robin: one priority encoder looks
at the owed vectors that can send above the last one picked, a second at all of them, and
the first wins if it found one. So a busy low vector cannot starve a high one, and no
carry chain sits on the path. The pick is registered, and the
message is built from the table in the next stage into the LP output register. While LP
does not take it, the register is loaded again from the same vector's entry in every
cycle, so a message carries its entry as it was in the cycle before LP takes it, and a
rewrite of the entry while LP is full still reaches it. Once in LP a message is not
changed. The table has 32 entries of 97 bits, 3,104 bits in all, and is kept in flops.

With LP ready and nothing else owed, the message of a doorbell ring applied in cycle N is
taken by LP in cycle N + 5.

Containment drop counters
-------------------------

The bridge's own writes that a containment flush drops (log writes and MSI-X messages
toward the host, MSI-X messages toward the chassis) are counted in ``nk_regs``, per side,
in LOG_DROP and MSIX_DROP. The egress queue tells the two kinds apart by the ``tracked``
bit of the LP beat, which LP sets on MSI-X messages and which has no other use there, and
sends a registered pulse per dropped TLP, so the count shows two cycles after the drop.
Containment of the host also declares tracker overflow, which covers the lost records.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - N
     - ring applied to DB_STATUS
   * - N + 1
     - doorbell interrupt, trigger by vector
   * - N + 2
     - trigger register
   * - N + 3
     - owed bit, pick
   * - N + 4
     - pick register, message built into the output register
   * - N + 5
     - ``lp.valid``, taken by LP

Masking
~~~~~~~

No message leaves for a masked vector. A vector is masked from the cycle after its VCTRL
write is applied, and the function is masked or disabled from the cycle after the unit's
``cfg_own`` input changes, because the unit registers it. The output register is loaded
with the masks as they will be after the clock edge: the VCTRL bits with this cycle's write
already merged, and the function state from the sideband input. So ``lp.valid`` is never
high in a cycle in which its vector is masked, and LP can only take a message while its
vector can send.

A message whose vector is masked on the way is withdrawn, and its owed bit is set again
two cycles later. This happens to:

* a pick whose vector is masked now, or will be masked when it would enter the output
  register,
* a message in the output register that LP does not take in this cycle, and whose vector
  will be masked in the next.

The vector is picked again once it can send, and the message is then built from the table
as it is at that time. Triggers in between coalesce into it. The withdrawal is registered
before it sets the owed bit, to keep the VCTRL decode off the path into the owed bits, and
the PBA includes a masked pick and a registered withdrawal. So a PBA read sees the bit from
the first cycle in which the vector is masked. For example, with the ring above, a mask
written in any cycle up to N + 4 keeps the message out of LP. One written in cycle N + 5
comes too late, and the message leaves with the old table entry. While LP holds ``ready``
low, any mask withdraws the waiting message.

Withdrawing means that ``lp.valid`` can fall without a take, which the other LP sources
never do. This is safe for the LP queue, for three reasons. LP changes its state only in a
cycle in which ``valid`` and ``ready`` are both high. ``lp_msg.ready`` depends on the queue's
own state (log TLP in progress, beat and TLP room on H TX, full on C TX) and never on
``lp_msg.valid``. And on H TX the log writer waits for ``lp_log.ready``, which only rises
when the message goes away at a TLP boundary, the same as when no message was there. The
log writer holds its own beat until it is taken.

The path from a register write to ``lp.valid`` ends at the output register. It is the
VCTRL address decode followed by a 32-to-1 select of the next-cycle masks at the picked
vector and at the offered one. ``lp.valid`` stays a flop, and the queue sees no new logic
in front of it. The beat itself is loaded whenever the output register is free, so the
mask select does not reach its load enable either.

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

The x16 build
-------------

With X16_EN set, every unit here takes LANES = 2. A beat carries two halves, and both
register accesses of a beat from each BAR are applied in cycle 7 of that beat, so up to
four accesses meet in one cycle. There is no queue for a second access (design review
DR33). The four channels are applied in the order host low, host high, chassis low,
chassis high, and a read sees every write of a lower channel in its cycle. For example,
when the chassis writes SPAD_PEER[0] in the low half and reads it in the high half, the
read returns the new value, and a host read in the same beat returns the old one.

.. list-table::
   :header-rows: 1

   * - Unit
     - x16 change
   * - ``nk_regs``
     - four channels, read data per lane on ``reg_if.rdata[lane]``, counter events
       ``cnt_event_t [LANES-1:0]`` per side, each lane counting one
   * - ``nk_err``
     - ``err_event_t [NUM_ERR_SRC-1:0][LANES-1:0]`` input, counters that grow by up to 22 a
       cycle, first-error pick over source by source and lane 0 first
   * - ``nk_doorbell``, ``nk_msix``
     - all four channels, or the own side's two for MSI-X, applied in one cycle. MSI-X
       messages still leave one per cycle on a one-lane ``nk_qwr_if``
   * - ``nk_local_req``
     - two requests a cycle into a queue of 64 entries, one answer a cycle as before

Side effects of two writes in one cycle combine as they would one cycle apart. Two rings
or two clears of DB_STATUS add up, two writes of one byte leave the later channel's value,
two ERR_STATUS clears clear both sets of bits, and two VCTRL writes leave the later mask.
One exception is kept from the default build: a ring and a clear of the same doorbell bit
in one cycle leave the bit set, whatever their channels, and the ring raises its interrupt.
Otherwise the outcome would depend on which side's channel is lower, and the chassis could
lose a host ring that its own clear meets. Two CONTAIN writes in one cycle write the later
value, as two writes of any RW register do.

Read forwarding
~~~~~~~~~~~~~~~

The obvious way to let a read see lower channels' writes is to merge the writes into the
registers and read the merged copy, but that puts a chain of up to three write merges in
front of the read select of every register, including the MSI-X table with 32 entries. We
do the opposite. Each owner reads its registers as they were at the start of the cycle,
exactly as in the default build, and in parallel compares the read's quadword address
with the lower channels' write addresses. The few bytes that a lower write touched are
then replaced after the read select, just before the read data flop. How a write shows
depends on the register type:

.. list-table::
   :header-rows: 1

   * - Register
     - What a higher read sees
   * - RW (scratchpads, DB_MASK, ERR_MASK, the MSI-X table and maps)
     - the written bytes, the highest lower channel's where several wrote
   * - RW1C (DB_STATUS, ERR_STATUS)
     - the bits cleared, and on DB_STATUS the bits rung by the peer, a ring winning
   * - RC counters (ingress, drop and error counters)
     - 0 in each dword that a lower channel wrote
   * - FIRST_INFO, FIRST_HDR0 to 3, FIRST_PFX
     - 0 after a lower channel's clear of the log
   * - CONTAIN
     - the written enables, and the contained bits as the write leaves them before any
       hardware entry of the cycle
   * - PBA
     - the owed bits under the vector masks as lower VCTRL writes leave them

Hardware events of the cycle (error reports, counter events, doorbell interrupts) are not
seen by a read of the same cycle, as in the default build. The forwarding is built only
when LANES is 2. With one lane a read returns the registers as they were before the
cycle's writes, which is the release 1.1 rule and the one that the default build keeps.

The counters were the tightest paths once four channels could clear them, because the
clear decode and the events used to feed the add. The sums for every possible count are
now formed from the counter alone, and the events and clears only select one.

Local request queue
~~~~~~~~~~~~~~~~~~~

The queue is two ``nk_fifo`` banks of 32 entries, written and read in turn. The first
request of a cycle goes to the write bank and a second to the other, and the write bank
moves on when one request came. Reads work the same way, so the oldest entry is always
at the head of the read bank and two entries can enter or leave in one cycle. Each bank
is 3,872 bits of flops, under the limit above which an array goes behind the RAM
wrapper. Register read data is taken from ``reg_rdata[lane]`` of the request's own lane.
The unit still writes one completion a cycle into LC. On containment it drops two queued
requests a cycle, and ``cr_rel.np_hdr`` then releases up to three credits a cycle (two
dropped, one completion sent), which its two bits hold.

Every unit checks at elaboration that its interfaces were built with its own LANES,
because an interface with fewer channels would leave the high channels unconnected
without a warning.

Limitations
-----------

The configuration mismatch report always names the host side in the first-error log,
because no TLP is behind it.

In the x16 build a chassis read sees a host write of the same cycle, whereas in the default
build it does not. Tests that check the default rule across sides (banks and random) are
therefore not run in the x16 build, and x16_order checks the x16 rule instead.

An unmask and a mask of a set doorbell bit in one beat raise no doorbell interrupt, because
the interrupt is taken from the masks as the beat leaves them. One beat apart they would
raise one.

Checks
------

Each unit has a bound checker: one owner per access, the STATUS side read, the tracker
channel idle without the tracker, containment entry and exit causes, first-error log
stability, status bits rising only with events, rings always landing, doorbell interrupts
only for set and unmasked bits, one MSI-X pick per cycle and only of an open vector, no
MSI-X message taken for a masked vector, a message withdrawn only when masked and then
owed again, LC holding its beat until ready, no local queue overflow, both local sources
served within two free cycles, no containment exit while ``flush_busy`` is high, and a
credit for every dropped local request. For the channels, the register block checks that
each channel carries only its own side and lane's access, that each MSI-X unit sees only
its own side, and that the error, doorbell and MSI-X units answer a read with data only
in the cycle after it and only on its channel. In the x16 build the doorbell checker
compares every byte of a scratchpad read with the highest lower channel that wrote it in
the same cycle, and the error checker does the same for ERR_MASK. The local request checker keeps a ledger of NP credits (requests taken
minus credits released) and checks that the capture stage and the queue never hold more
than it and that it never exceeds 64. It also checks that each bank takes and gives at
most one entry a cycle and never past its ends.

The unit testbench in ``dv/unit/regs`` compiles ``sw/nk_ntb_regs.h`` through DPI-C and
reaches every register through the header's offsets and masks, with expectations typed in
from the register reference. Other register owners are replaced by stand-ins that answer
with a tag of their block, side, lane and address. An MSI-X reference in the testbench
follows the table and the masks from the register writes and the sideband, one cycle late
because a message carries its entry as it was in the cycle before LP takes it, and checks
that every message LP takes is the entry of a vector that can send. The build without tracker
and segment table is checked by a second register block in the same testbench. The bench
takes X16_EN and derives LANES from it, and tests named after the x16 build in
``tests.txt`` run with X16_EN set. Their reference model applies the four channels of a
cycle in order and follows the rules above.

.. csv-table::
   :header: "Test", "What it checks"
   :widths: 20, 80

   "header", "header offsets and fields against the register reference"
   "reset", "reset values on both sides, unmapped offsets, the build without tracker, a reset in mid-traffic and an access in the first cycle after it"
   "access", "RO, RW, RW1C, WO and write-clear behaviour, two-dword accesses"
   "banks", "own and peer scratchpads, per-side doorbell and MSI-X banks, same-cycle writes and reads from both sides"
   "route", "each owner block from both sides: address, data, strobes and read data; nothing else reaches them"
   "counters", "random counter events, write clear, clear with event, wrap"
   "drop_counters", "random drop pulses of both kinds on both sides, both builds, write clear of one counter, a drop in the cycle of a clear"
   "errors", "every type's status, count, severity pulse and interrupt, first-error priority, masking, containment entries and exit, link down, configuration mismatch pulsing and interrupting both sides once, and masked"
   "msix", "3-DW and 4-DW messages, coalescing, pending bits under vector mask, function mask and disable, doorbell mask, ring and clear in one cycle, LP backpressure, a DATA rewrite while LP holds the message, taken one cycle (old entry) and two cycles (new entry) after the write, all 32 vectors at once"
   "msix_mask", "a vector mask, function mask or disable in each cycle from the ring to the cycle after the take with LP ready, and from N + 3 to N + 9 with LP holding ``ready`` low; the pending bit, then a new table entry and an unmask, and exactly one message with the entry that the cycle calls for"
   "contain_exit", "a software exit held while ``flush_busy`` is high and for the settle time, a flush of the other side not holding it, a held exit cancelled by link down and by a write of 1"
   "lreq_contain", "queued requests dropped with their credits at containment, the completion already offered still sent, a register read while contained answered, a refused 4-DW read answered with UR without a credit"
   "lreq", "register read completions, UR and CA byte counts and lower addresses, timeout completions, round robin, a full queue drained under backpressure, NP credit returns"
   "random_a, random_b", "random accesses from both sides against a model of the doorbell, scratchpad, MSI-X map and mask registers"
   "errors_prefix", "the errors test over all 19 types, with the prefix types ERR_UR_PASID and ERR_UR_PREFIX"
   "first_pfx", "FIRST_INFO bit9 and FIRST_PFX of the first error with and without a prefix, kept until the log is cleared, and cleared with it"
   "\*_x", "the reset, errors, msix, msix_mask and lreq tests started from a random state of one unit"
   "x16_order", "x16: directed cycles of four accesses with reads after writes of lower channels on scratchpads, masks, the MSI-X table and doorbells, then 4,000 random cycles of four accesses over a small address set against the reference model"
   "x16_same_reg", "x16: two and four writes to one scratchpad, byte enables of two lanes merged, two rings, two clears, a ring and a clear of one bit in either channel order, two ERR_STATUS clears, two DATA and two VCTRL writes of one vector, a PBA read after a lower channel's unmask, counter events on both lanes, and a counter read after a lower channel's clear"
   "x16_spad_ring", "x16: a scratchpad write and a doorbell ring in one beat from each side, the other side's reads in the same beat (before or after by channel) and in the next one, the doorbell's MSI-X message, and two rings from both lanes of a beat with one message for each"
   "x16_lreq", "x16: 64 local requests at two per cycle behind a stalled LC, register data per lane, then drained under random backpressure in order, twice (all pairs, then a mix with lone low and high requests), with one NP credit per request, and 39 queued requests dropped two a cycle at containment with their credits"
   "x16_errors", "x16: two events of one source, a lower source's high half before a higher source's low half, all 22 source lanes in one cycle, two a cycle for two cycles, a masked low half, ERR_STATUS, ERR_CNT, STATUS and CONTAIN read after lower channels' clears and CONTAIN write, and a read of the log after a lower channel's clear"
   "\*_x16", "header, reset, access, route, counters, drop_counters, errors (all types), msix, msix_mask, lreq, contain_exit, lreq_contain and first_pfx in the x16 build with the high lanes idle"
