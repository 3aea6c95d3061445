Nikko-NTB dirty-page tracker control
====================================

The tracker control turns the bitmaps that the tracker core collects into a log in host
memory, one log per guest. It owns the epochs of every guest, the cut timer, the drain of
the old parities, the log writer and the tracker registers. The core (descriptor queue, bin map, bitmap store, reverse table and
free list) sits beside it inside ``nk_tracker`` and is described in its own notes. The two
halves meet only at ``nk_trk_if``, which control uses through its ``ctl`` modport.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``nk_tracker``
     - joins the core and the control modules, and registers the interrupt pulses
   * - ``nk_trk_regs``
     - the guest banks at 0x2000 + 0x100 * ``g``, the guest set registers at 0x2800, sticky
       status and counters
   * - ``nk_cut_timer``
     - 64-bit cycle timer and the compare that fires timer cuts
   * - ``nk_epoch``
     - per guest: epoch number and parity, cut acceptance, pending counts, drain completion
   * - ``nk_drain``
     - scan of the old parity, bin reads, clears and free requests
   * - ``nk_compact``
     - builds the short or full records of one bin
   * - ``nk_logwr``
     - per-guest ring space, the shared record buffer, record TLPs, producer indices,
       completion records

Ports
-----

``nk_tracker`` has the port list fixed by the top level and two parameters, ``GUESTS`` (1 to
8, default 8) and ``LANES`` (1, or 2 in the x16 build). Vectors are ``MAX_GUESTS`` wide, and
the bits of guests at or above ``GUESTS`` read 0. ``desc`` and ``csr`` are instances with the
same ``LANES``, and ``lp`` always has one lane.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
     - Meaning
   * - ``desc``
     - in
     - descriptors and pending-count events, one of each per lane, and ``pipe_busy`` per
       beat, from the chassis ingress pipeline
   * - ``epoch_parity``
     - out
     - current parity of every guest, flop outputs, sampled by C RX framing in cycle 1
   * - ``track_enable``
     - out
     - own enable of every guest (GUEST_EN), flop outputs, sampled with the parity
   * - ``desc_left``
     - out
     - from the core, a descriptor left the queue
   * - ``csr``
     - in/out
     - register channels, one per side and lane (host low, host high, chassis low, chassis
       high)
   * - ``cfg_h``
     - in
     - host bus/device/function and max payload size (other fields unused)
   * - ``host_contained``
     - in
     - level, the host side is contained
   * - ``lp``
     - out
     - log writes into H TX's LP queue, valid and ready
   * - ``lp_request``
     - out
     - a log beat waits for LP, also while the completion record's valid is held low
   * - ``irq``
     - out
     - one-cycle pulses indexed by ``irq_src_e`` (epoch of guest 0, overflow, pool full,
       cut overrun, and ``IRQ_EPOCH_G1`` to ``IRQ_EPOCH_G7`` for guests 1 to 7)

Epochs and cuts
---------------

Every guest has its own copy of the epoch state in ``nk_epoch``, and the copies share
nothing but the timer value. The parity is bit 0 of the epoch number, so it is a flop and
both reset to 0. A cut request of guest ``g`` comes from a write of bit 0 of its bank's CUT,
from bit ``g`` of a GUEST_CUT write, from a clear of its own enable, or from the timer
compare while TIMER_GUESTS bit ``g`` is set. All requests of one cycle make one cut of each
guest named, except that in the x16 build a second request from the other lane of the same
side is refused (see The x16 build). When guest ``g`` is not draining its cut is taken at the end of that cycle:
its epoch number goes up, its old parity and closing epoch number are latched, and its cut
time is the timer value of the firing cycle. A TLP decoded in the firing cycle still sees
the old parity. For example, a GUEST_CUT write of 0x05 while guest 2 drains cuts guest 0 and
refuses the cut of guest 2, in the same cycle.

A guest's drain runs from its cut until the cycle before its epoch interrupt. A cut request
of that guest in that time is refused: its epoch goes on, its TRK_OVF bit 1 is set and
``irq[IRQ_CUT_OVERRUN]`` pulses two cycles after the request. A cut in the cycle of the
epoch interrupt is taken.

The own enables are flops in ``nk_trk_regs`` and go straight to ``track_enable``. A write
that clears a set bit raises the guest's cut request in its cycle. While the guest drains
the register keeps the bit set, and ``nk_epoch`` refuses the cut in the same cycle from the
same ``draining`` flop, so the two always agree. The master enable (TRK_CTRL bit 0) goes to
the core only, with its 1.0 timing.

For each guest and parity we count pending tracked writes: up on ``desc.pend_inc``, down on
``desc.pend_drop``, ``trk.bit_set`` and ``trk.discard``, each with its guest. With two lanes
a count can go up by two and down by four in one cycle. A guest's drain is done when, all in one registered snapshot, the drain
reports ``old_clear`` and ``work_idle`` for it, the log writer holds none of its records
(``rec_busy`` low), its old parity's pending count is zero and its ``desc.pipe_busy`` bit of
the old parity is low. No condition looks at another guest, so a guest never waits for the
drain work of others (design review DR22). We ignore ``pipe_busy`` for the first three
cycles after the cut, one more than the two in which a TLP decoded in the firing cycle is
still entering it. Once these hold they stay true, because nothing of the old epoch is left
anywhere, so a cycle of register delay on each of them is safe.

Cut timer
---------

A 64-bit increment followed by a 64-bit compare does not fit in 1.876 ns, so nothing in the
fire path adds. We keep the timer as two halves plus their increments (``timer_lo + 1`` and
``timer_hi + 1``) and a flag that the low half is at its maximum, so the next timer value
is a mux. We also keep ``cmp + CUT_PERIOD`` in parts, recomputed each cycle from the next
compare and period values. The low half is added in four 8-bit parts, each part above the
first both with and without a carry in, and the high half is incremented in two 16-bit
parts. The carries are picked where the sum is used, because the compare's select of write,
advance or hold fans out to every bit and leaves no room for a longer add in the same cycle.
The register ``fire`` is then loaded with the equality of the next timer and the next
compare, both muxed from registers, and the compare enable.

The timer is shared. Its guest mask TIMER_GUESTS is applied at the fire, in ``nk_epoch``.

The register write decode arrives late in the cycle, too late for a 32-bit adder after it, so
``nk_trk_regs`` hands TIMER_LOAD_HI, CMP, TIMER_CTRL and CUT_PERIOD writes to the timer one
cycle after they are applied, from registers. A write applied in cycle N therefore acts on
the timer in cycle N + 1: a loaded value is the timer's value in cycle N + 2, and a new compare
value, enable or period takes part in the compare from cycle N + 2. CMP reads and the byte
merge of a later CMP write see the written value from cycle N + 1, while the write is still on
its way. The ring mask follows a RING_SIZE write one cycle later in the same way.

Write order within a cycle is host then chassis. A TIMER_LOAD_HI write loads the timer with
the two load registers as they stand after the cycle's writes. A CMP write and the advance
after a timer cut can meet in one cycle at the timer; the write wins. The compare advances after every
timer cut while CUT_PERIOD is nonzero, also after one that was refused as an overrun, so a
periodic schedule keeps its phase.

The checker asserts in simulation that ``fire`` equals (enable and timer equal to compare)
in every cycle, and that the precomputed increments, the advanced compare and the sum parts
not picked always hold their defined values.

Drain
-----

The drain empties the old halves of every draining guest's bins. A bin is a candidate when
its owner is draining and the flag of the owner's old parity is set
(``nonempty[old_parity[owner]][bin]``). Guests take turns in number order: the lowest
draining guest that has a candidate goes first, then its lowest candidate bin. A draining
guest whose flags are clear, for example one that still waits for a late write, has no
candidate and never holds the drain for the others.

The pick takes two stages. The first ANDs every bin's owner decode with the flags of each
guest's old parity, ORs them per guest over all 256 bins with and without the bins already
in a visit, and registers two eight-bit results: guest ``g`` has a flagged bin (which gives
``old_clear``), and the lowest draining guest with a candidate not in a visit. The second
stage compares every bin's owner with that guest, masks the flags of its old parity and the
busy bins, and runs the 256-bit priority encoder of release 1.0 into a pick register, which
also takes the guest and its old parity. From there ``rd_*`` goes out while the encoder
already looks for the next bin, so one bin per cycle goes out. When a guest's last open bin
is picked, the second stage finds nothing in the next cycle and the first stage moves on,
so each change of guest costs one cycle. A bin is busy from its pick until its clear is
done. A late bit set that survives the masked clear keeps or brings back the flag, and the
scan visits the bin again for the remaining bits only.

The guest and the parity taken at the pick travel with the bin through the read, the
records (``rec_guest``, and the epoch tag of that guest), the clear (``clr_parity``) and the
free request. They are never looked up again, because the guest may have completed and cut
again by the time a late clear lands. A bin cannot change owner during a visit, since the
core frees no bin with a visit open.

The core cannot stall read data, so a read is issued only with a credit: reads in flight
plus results waiting may not exceed ``RESULT_DEPTH`` (4). The core's read latency must
therefore be at most three cycles for one bin per cycle. Results go through a small queue
into ``nk_compact`` and a record stage. The stage first hands its records to the log writer
(``rec_ready`` means room for five slots), then raises ``clr_valid`` with the words it read
as the mask and holds it until ``clr_ready``. Both can happen in the same cycle. Every read
is followed by a clear, an all-zero one when the read found nothing.

A clear can give way to page sets of other guests for up to five cycles (see the tracker
core notes, Masked clear). Clears are taken one at a time, so a waiting clear costs its
cycles whatever the credits. We kept four credits: while a clear waits, the four results
behind it fill the queue and reads pause, and they resume when it lands. The credits bound
the words held in flops to 2,480 bits. Eight credits would keep reads going through one
five-cycle wait, but would not raise the rate, and the result queue would then need a RAM.

Clears wait in an eight-entry queue for ``clr_done``, in issue order. When the head's clear
is done and the other half of the bin (``nonempty[!parity][bin]``, with the parity taken at
the pick) is empty, the bin, key and slot go to a four-entry free queue that drives
``free_*``. The core checks the request again (design review DR6), so a stale request is
harmless, also one that meets a later visit to the same bin (DR6b). The drain counts
``free_done`` and is idle only when every free request has been answered. Its checker
asserts that this count never passes 13 (the free and clear queue depths plus one, which
its width is sized for) and that no ``free_done`` comes while no free is open, so a count
that wraps either way fails at once.

The drain work of each guest is counted (design review DR22). The count of guest ``g`` goes
up at each read of one of its bins and down at the ``clr_done`` of its clear, and
``work_idle[g]`` is high while the count is zero and no pick of ``g`` waits for its read.
The core finishes clears in the order they were taken, with at most two taken and not done,
so a four-entry queue of guests, pushed when a clear is taken and popped at ``clr_done``,
names the guest of each ``clr_done``. Records pushed to the log writer are no longer the
drain's; the log writer keeps the guest busy through its own ``rec_busy``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Output
     - Meaning
   * - ``old_clear[g]``
     - no bin owned by ``g`` has the flag of ``g``'s old parity set, registered, so one cycle
       behind the flags; the flag of a late write is set at T2, a cycle before its
       ``bit_set`` lowers the pending count, so the two never leave a gap
   * - ``work_idle[g]``
     - no read of ``g``'s bins is picked, in flight, compacted, waiting for the log writer
       or being cleared
   * - ``rec_guest``
     - the owner of the bin whose records ``rec_push`` hands over, all of one bin at once
   * - ``idle``
     - no guest picked, no read, result, record, clear or free request anywhere, and every
       free request answered; the core uses it for the hold discard (``drain_idle``)

Bits of ``old_clear`` and ``work_idle`` at and above ``GUESTS`` are 0.

Compaction
~~~~~~~~~~

For a bin with ``n`` nonzero 64-bit words, ``n < 5`` gives ``n`` short records, packed in
word order, and ``n >= 5`` gives one full record of five slots. A bin read with no bits set
gives no records and is still cleared and offered for freeing. The layouts are in the
interface specification, section Log ring and records.

Log writer
----------

Records arrive from the drain with ``rec_guest``, and all records of one bin come in one
push. They reserve space in their guest's ring as they arrive. Each guest has a reserve
index that runs ahead of its emit index, and its free space ``(RING_CONS - reserve - 1) mod
RING_SIZE`` is registered, saturated at 15 slots and corrected by the previous cycle's
reservation, so the check at the push is a mux of eight registers and a 4-bit compare.
Short records of one bin are taken one by one, a full record only whole. The first record
of a guest that does not fit sets that guest's drop state for the rest of its epoch, its
old parity's overflow bit and its sticky overflow. Dropped records are still cleared and
their bins freed by the drain.

Accepted slots of all guests wait in one 32-slot buffer of eight lanes of four rows, so the
five writes and four reads of one cycle never meet in a lane. Beside it a queue of up to
eight runs says whose slots they are: a push of the guest of the last run extends that run,
a push of another guest opens a new run. A record TLP is the header slot followed by slots
of the head run only, four 16-byte lanes per beat, which matches the beat format: the first
beat carries the header and three slots, every later beat four. Once the head guest's
``pipe_clear`` is up (no posted write of its old epoch before FP) a TLP starts when the head
run holds the planned size, or is flushed: when another run follows it, when the buffer or
the run queue is too full to take another record, or when the drain reports no more work of
that guest. So records of two guests never share a TLP, and a partial TLP goes out when
the guest changes. The TLP's size is the smallest of the head run, 32 slots, the max
payload size, the slots to the ring end and the slots to the next 4 KiB boundary. The last
three, and the address, are computed for the head guest in two register stages from its
emit index. The plan is valid two cycles after the last TLP start and only for the guest it
was made for, so a one- or two-beat TLP, or a change of guest, leaves a bubble or two
before the next TLP. Longer TLPs stream one beat per cycle when LP is ready.

A guest's RING_PROD advances when its record TLP's last beat enters LP. ``rec_busy[g]`` is
high while the buffer holds a slot of guest ``g`` or the output register holds a beat of its
record TLP. When a guest's drain is done and none of its slots are left, the guest is a
close candidate. The lowest candidate is picked into a register, and at the next TLP
boundary the writer sends its producer index (one dword, last byte enable 0 as PCIe requires
for a one-dword write) and then its completion record (eight dwords, guest number in flags
bits [10:8]). A close goes ahead of the next record TLP, so each guest closes as soon as its
own drain ends, also while other guests' records stream. The cycle after LP takes the
record, ``epoch_done[g]`` pulses.

The record's overflow flag must be the epoch's state in the cycle in which LP takes it. The
record is built when LP takes the producer index and may then wait while LP is full, and a
host containment in that time still declares overflow for the draining epoch. So the record
drives ``lp.valid`` only in a cycle in which ``lp.ready`` is high, and its flag is the
flag it was built with ORed with ``host_contained`` of every cycle from the build to the
take. No other overflow can reach the epoch then, because its guest has no record or
pending write of that epoch left. ``lp_request`` stays high while the record waits, so LP's
turns between records and messages are those of an ungated valid. A record that waits with
valid low cannot break the rule that a refused beat is held. It clears the guest's drain state in ``nk_epoch`` and its
old parity's overflow bit, and one cycle later the guest's epoch interrupt pulses. The MSI-X
message that follows it enters LP after the record. One guest closes at a time, and a close
takes two beats, so eight guests that finish together close within about 20 cycles.

Overflow
--------

Each guest has two parity overflow bits and a sticky overflow. The parity bits are set by
a dropped record of the guest (old parity), by ``trk.discard`` of the guest (its parity) and
by ``host_contained`` (every guest's current parity, and the old parity of every guest that
is draining, every cycle it is high). Each of these also sets the guest's sticky overflow,
which drives its bit of ``trk.ovf_sticky``. A hardware set wins over a write-1-to-clear in
the same cycle. ``irq[IRQ_OVERFLOW]`` pulses when any guest's sticky bit goes from 0 to 1,
and ``irq[IRQ_POOL_FULL]`` when the sticky pool-full bit (TRK_OVF bit 4 of bank 0), which
``trk.park_start`` sets, goes from 0 to 1. The cut-overrun source follows the guests'
sticky overrun bits in the same way. A write-1-to-clear that meets a set in the same cycle
counts as a new set. GUEST_OVF and GUEST_OVERRUN show the
sticky bits of all guests.

Registers
---------

The map and reset values are in the register reference. Points that it leaves open:

* In the default build a read returns the state before the writes of its own cycle. In the
  x16 build it sees the writes of every lower channel of its cycle (see The x16 build).
* CUT, TIMER_LOAD_HI, CMP and the counters act on a write with any byte strobe of their
  dword, CUT and the TRK_OVF clears only with byte 0.
* A counter write clears it, and an event of the same cycle is counted after the clear.
  RECORDS_CNT counts records that got ring space, not dropped ones.
* RING_PROD is reset only by the global reset. Software that sets up a ring writes
  RING_CONS equal to RING_PROD.
* Bank ``g`` is decoded from address bits [10:8] of the offset, and a bank of a guest at or
  above ``GUESTS`` reads 0 and ignores writes. The shared registers are kept once and act
  only through bank 0.
* GUEST_EN, GUEST_CUT and TIMER_GUESTS use byte 0 only.

The x16 build
-------------

With ``LANES`` at 2 the chassis sends up to two TLPs per beat, and the tracker takes what
they bring in one cycle: two descriptors, two pending increments and two pending drops, and
up to four register accesses. Everything after the descriptor queue keeps one operation
per cycle. The bin map does one lookup per cycle, the drain reads one bin per cycle and the
log writer puts one half into LP per cycle, on a one-lane ``nk_qwr_if``. With ``LANES`` at 1
every module is the release 1.1 logic. ``make equiv EQUIV_TOP=nk_tracker`` with
``EQUIV_NETLIST`` set to a synthesis of ``nk_tracker`` from before the x16 changes (same
synthesis script) proved the one-lane tracker equal to that netlist, 119,027 cells in 103
seconds. The same run against a synthesis of the tracker from before reads began to
see the other side's writes proved the one-lane tracker unchanged by that step, 119,115
cells in 21 seconds.

Descriptors and pending counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Lane 0 of ``desc`` is the older in ingress order. The core's descriptor queue takes both
lanes in one cycle, lane 0 first, and holds ``LANES * DESC_FIFO_DEPTH`` entries (64), one
per P header credit. ``desc_left`` still pulses at most once per cycle. A stream of
one-half tracked writes at two per beat therefore fills the queue, which holds back P
header credits, and settles at one write per cycle. The tracker core notes describe the
queue.

Each pending count adds the increments of both lanes and subtracts the drops of both lanes
with ``bit_set`` and ``discard``, so two TLPs of one guest and parity in one beat count
twice. The checker keeps a wide shadow of every count from the same events and fails when
the two differ or the shadow goes negative.

``pipe_busy`` stays one bit per guest and parity for the whole beat, and translation sets
it for a posted write in either half. Both halves of a beat take their parity from the
snapshot of the beat's decode cycle, so a cut still falls between two beats and nothing in
the cut timing changes. The drain's last condition is that ``pipe_busy`` of the old parity
is low once the first three cycles after the cut have passed. It still holds with two TLPs
per beat, as long as translation keeps the bit set for every posted write of either half
from its decode until its FP write, with no more than three cycles from the decode to the
first cycle in which the bit is set. A TLP in the high half is then covered exactly like
one in the low half. Its descriptor or pending drop may come after its FP write (a TLP of
several halves), but its pending increment comes before, so the pending count covers the
gap.

Registers
~~~~~~~~~

The four channels are applied in the order host low, host high, chassis low, chassis high.
A byte written by more than one channel takes the value of the last. Every read sees the
writes of the channels before it in that order, from both sides, and returns the register
as a read in the next cycle would if only those writes had been made, without the hardware
events of the cycle (records, epoch completions, overflow). For example, when the host
writes RING_BASE of guest 3 in its low lane and the chassis reads it in its high lane in
the same cycle, the chassis gets the new base.

The side effects of writes follow a second rule: the two lanes of one side act as if the
high lane's access came one cycle after the low lane's, and between the two sides the
release 1.1 rules stay. So two cuts of guest 1 from the host's lanes are one cut and an
overrun, but a cut of guest 1 from each side's low lane is one cut, as it was in 1.1. A
read applies these same rules to the channels below it.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Accesses in one cycle
     - Outcome
   * - two cuts of a guest from the two lanes of one side (CUT, GUEST_CUT or an own-enable
       clear in each)
     - one cut, and the second is refused as an overrun, as a cut during the drain would
       be one cycle later
   * - cuts of a guest from both sides, or from a register and the timer
     - one cut, as in 1.1
   * - a cut in the low lane and a GUEST_EN write clearing the guest's bit in the high lane
     - the cut is taken, the clear is refused as an overrun and the bit stays set
   * - a GUEST_EN clear in the low lane and the bit set again in the high lane
     - one cut, and the bit reads 1 afterwards
   * - a GUEST_EN clear in the low lane and a cut of the guest in the high lane
     - the clear cuts and the bit is cleared, the cut is refused as an overrun
   * - GUEST_EN written by both sides
     - the chassis's writes decide and the host's have no effect, as in 1.1. The chassis's
       two lanes are taken in order
   * - RING_BASE, CREC_ADDR or PIDX_ADDR written in the low lane and a cut of the guest in
       the high lane of the same side
     - the closing epoch takes the newly written address
   * - a cut in the low lane and an address write in the high lane, or the two from
       different sides
     - the closing epoch keeps the address of before the cycle, as in 1.1
   * - a cut and a write of another unit's register (a window commit)
     - the cut is taken, and the other write is not the tracker's
   * - a write in the low lane and a read in the high lane of one side
     - the read returns the register as the low lane's write leaves it
   * - a read in the host's low lane
     - the value before the cycle's writes, as in 1.1

The reads across the sides, a host write in either lane and a chassis read in either lane
of the same cycle, come out as follows.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Host write, chassis read in one cycle
     - The chassis read returns
   * - RING_BASE, RING_SIZE, RING_CONS, CREC_ADDR, PIDX_ADDR, TRK_CTRL, the timer settings,
       STALL_LIMIT or TIMER_GUESTS
     - the host's bytes, with the bits that always read 0 still 0
   * - GUEST_EN, with no GUEST_EN write in a lower chassis lane
     - the host's value, with a clear of a draining guest refused and its bit set
   * - GUEST_EN, and a GUEST_EN write in the chassis's low lane before a high-lane read
     - the chassis's value applied to GUEST_EN as it was before the cycle, because the
       chassis's write replaces the host's as in 1.1
   * - a GUEST_EN clear, and a GUEST_EN write in the chassis's high lane after a low-lane
       read
     - the host's clear and its cut (EPOCH, the draining and parity bits), although the
       chassis's write then replaces the host's and the cut is the chassis's or none
   * - a cut of a guest (CUT, GUEST_CUT or an own-enable clear)
     - EPOCH one higher, the draining bit and GUEST_DRAINING set and the parity flipped, or
       the overrun bit set if the guest drains
   * - two cuts of a guest from the host's two lanes
     - one cut as above, and the overrun bit (TRK_OVF bit 1 and GUEST_OVERRUN) set
   * - a cut of a guest that the chassis's low lane also cuts, read in its high lane
     - one cut, with no overrun, because cuts of the two sides are one cut
   * - TRK_OVF with bit 0 or 1 set
     - those bits cleared in TRK_OVF and in GUEST_OVF or GUEST_OVERRUN, unless a cut below
       the read was refused, which sets bit 1 again
   * - any byte of RECORDS_CNT, EPOCHS_CNT, POOLFULL_CNT or DISCARD_CNT
     - 0 in the dword written
   * - RING_BASE, CREC_ADDR or PIDX_ADDR, and a chassis cut of the guest
     - the new address, while the closing epoch keeps the one before the cycle (below)

The log addresses that a cut closes its epoch with follow the lane rule alone. A cut in a
high lane takes the RING_BASE, CREC_ADDR and PIDX_ADDR that its side's low lane wrote in
the cycle, and every other cut takes the addresses before the cycle, as in 1.1. When
several channels cut a guest, the first in channel order decides, and a timer cut takes
the registers as they were before the cycle. So a chassis read can return a ring base that
the host wrote in the same cycle while a chassis cut of that cycle closes the epoch with
the old base.

``nk_trk_regs`` computes every register's next value from all channels, and for each side
the three log addresses after that side's low lane alone, which only the cut addresses use.
A read takes the registers as they stand, beside a compare of its quadword address with
the address of every lower channel's write. The highest matching channel's bytes then
replace the bits that the register stores, and zero a counter dword with any byte written.
The compare and the byte select run in parallel with the register read, so only the byte
merge and the counter clear follow the read mux. The guest state that cuts and clears move (GUEST_EN,
EPOCH, the draining, parity and TRK_OVF bits) is kept per channel as eight-bit vectors from
the same decode that the writes use, and EPOCH picks between the epoch and a precomputed
increment. A second cut of a guest from one side leaves the register block as
``cut_again`` and joins ``nk_epoch``'s overrun one cycle later in ``nk_tracker``, so the
overrun status and interrupt keep their 1.1 timing. The lane order adds two AND-OR levels
on eight bits to the GUEST_EN path, and every other register picks its bytes with one
priority select over the four channels.

Targets
~~~~~~~

Two x16 targets depend on the tracker and are measured at the top level. The unit figures
below say why the tracker should meet them, not that the top level does.

The drain target is 1,500 cycles for 256 dirty bins with host data at 64 bytes per cycle,
for one guest and for a cut of eight. The drain reads one bin per cycle, and the log writer
emits one half of record data per cycle, which is all the LP queue takes per cycle. With
host data at half of the x16 port, H TX still has about one half per cycle left for LP, so
the log writer is not held back more than in the unit bench, whose LP is ready half of the
cycles. ``make test`` gives 823 and 832 cycles for 256 dense bins (x16_dense256) and 876
and 884 for eight guests (x16_guests_dense256), from the cut to the completion record at
the LP port.

The small tracked-write target is 0.97 writes per cycle, for 32-byte writes offered at two
per beat over 200 regions. Each is a one-half write, so after the queue fills the rate is
the bin map's lookup rate. 200 regions fit the 256 bins, so after the first allocations
nothing parks, and a cut every 16,384 cycles costs a few free requests and clear bubbles.
The core bench measures 0.998 lookups per cycle in this case (binmap/x16_small_writes). The
top level must also keep the P header credit loop, from a descriptor leaving the queue to
the next descriptor arriving, shorter than the 64 credits cover. That loop lies outside the
tracker and is not measured here.

Assumptions about the core
--------------------------

Control relies on these properties of ``nk_trk_if``. The stand-in core of the unit
testbench has them, and the checker ``nk_tracker_chk`` checks the counting ones.

* One ``rd_data_valid`` per ``rd_valid``, in order, at most three cycles later.
* The read clears ``nonempty[parity][bin]`` unless a write to that half is in flight, and
  the flag is final by the time the bin's ``clr_done`` comes back.
* A write's flag is set no later than the cycle in which its ``bit_set`` is reported.
* One ``clr_done`` per accepted clear and one ``free_done`` per accepted free, in order.
* ``clr_ready`` and ``free_ready`` do not depend on the valid signals in the same cycle.
* ``bit_set_guest`` and ``discard_guest`` name the guest of the descriptor, as
  ``desc.guest`` gave it.
* The drain keeps ``work_idle[g]`` low from the read of a bin of guest ``g`` until its
  records are pushed and its clear has landed, and ``old_clear[g]`` low while a bin owned
  by ``g`` has its flag of ``g``'s old parity set. All records of one push are of one
  guest.

Verification
------------

The unit testbench is in ``dv/unit/tracker``. It has its own reference model of the timer
and compare and, per guest, of epochs, own enables, the pages written per epoch and the
ring, written from the rules above and the interface specification. A model of the chassis
pipeline drives descriptors, pending events and ``pipe_busy`` per guest with posted header
credits, and samples ``epoch_parity`` and ``track_enable`` in each TLP's decode cycle. The
core is a behavioural stand-in (``trk_core_standin.sv``, testbench only) with adjustable
read latency, bin count and ready rates, in which bins have owners. The drain is the
product's ``nk_drain``, which takes the lowest draining guest first and reports
``old_clear`` and ``work_idle`` per guest. The model also keeps every guest's RING_BASE,
CREC_ADDR and PIDX_ADDR as software wrote them, and takes a copy of the three at each cut
of the guest, before the writes of that cycle. The host memory takes every
LP write, checks the header fields, the 4 KiB, max payload and ring end limits, that each
write lands in one guest's ring and that records follow that guest's epoch data. A record
must land at the ring base of its epoch's cut plus 16 bytes times its slot, and the
producer index and completion record at that cut's PIDX_ADDR and CREC_ADDR. At each
completion record the guest's records are expanded and compared as page sets with the
model, along with the epoch number, guest number, cut time, producer index and the order of
records, producer index, completion record and that guest's interrupt.

``tb.f`` builds the bench with the stand-in core and the product's drain. The real core is
tested by the bin map's unit bench and in the top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Covers
   * - basic, basic_mps512
     - register cuts under random traffic, bad TLPs, LP backpressure
   * - exact, exact_latency4
     - cuts after quiet traffic, exact slot count from the compaction rule, read latency 4
   * - dense256, mixed256
     - 256 dirty bins (all dense, and a sparse mix) with LP ready half the time
   * - ring_overflow
     - a 64-slot ring filling mid-snapshot, overflow flag, sticky bit and interrupt
   * - overrun
     - cuts while draining, sticky overrun and its clear, overrun interrupts
   * - timer
     - a compare across the low-half carry, a register cut in the compare cycle, CUT_PERIOD
   * - pool, contained
     - parking with 16 bins, stall-limit discards, host containment
   * - random, random_small_ring, random_mps4k
     - random cut sources and LP readiness, a 32-slot ring, 4 KiB max payload at 90% load
   * - random_init
     - the random test from a random initial state of every flop in ``nk_tracker``
   * - short_epochs
     - epochs of one to eight short records, so that an epoch's last record write is one
       beat of every fill, with the producer index it leaves checked each time
   * - guests_basic, guests_random
     - eight guests, random cuts of guest sets through GUEST_CUT and the banks, timer cuts
       with TIMER_GUESTS, own-enable changes, LP readiness
   * - guests_dense256, guests_mixed256
     - one cut of all eight guests with 256 dirty bins among them, LP ready half the time
   * - guests_overrun
     - a cut of all guests while four of them drain, GUEST_OVERRUN and the banks' bits
   * - guests_enable
     - own-enable clears that cut, a clear refused while the guest drains, a set that is not
       a cut
   * - guests_timer
     - timer cuts of the TIMER_GUESTS set, with a GUEST_CUT write in the compare cycle
   * - guests_contained
     - host containment while half of the guests drain, GUEST_OVF
   * - crec_contained, guests_crec_contained, x16_crec_contained
     - LP held from a producer index on, so that the completion record waits while the host
       side is contained for three cycles, and the record must carry the overflow flag
   * - guests_small_ring, guests_random_init
     - the random guest test with a 32-slot ring and 96 bins, and from a random initial
       state of every flop in ``nk_tracker``
   * - reset_values
     - every register of the eight banks and the guest registers read right after reset,
       before the setup writes, against the register reference's reset values, then the
       basic test with all guests
   * - ring_base_in_drain
     - RING_BASE (both halves), CREC_ADDR and PIDX_ADDR of guests 7 and 2 written while
       they drain 32 short records each, at every point of the drain listed below, and
       guest 2's written while only guest 7 drains
   * - x16_basic, x16_guests_random, x16_guests_enable, x16_ring_base_in_drain,
       x16_dense256, x16_guests_dense256
     - the tests of those names in the x16 build, with TLPs of one to five halves starting
       in either half of a beat
   * - x16_pend, x16_pend_small_ring
     - one-half writes of one guest at up to two per beat, a quarter of them bad, so that
       both lanes raise and drop the same guest's and parity's count in one cycle, with
       cuts at random and right after a drain ends. The bench fails unless it saw both
       lanes' increments, drops and descriptors of one guest and parity in one cycle
   * - x16_regs, x16_regs_2
     - each row of the first table in Registers of the x16 build but the timer cut, every
       state checked against the model and through reads, with traffic on eight guests
   * - x16_cross_reads, x16_cross_reads_2
     - a chassis read in the cycle of a host write to the same register, for each pair of
       a host lane and a chassis lane: RING_BASE (both halves), a GUEST_EN clear that cuts
       and the set after it, the TRK_OVF clear of both bits, and the RECORDS_CNT and
       EPOCHS_CNT clears, each read checked against the written value and the register
       reference, with traffic on eight guests
   * - x16_timer, x16_guests_timer
     - the timer tests in the x16 build, with register cuts in the compare cycle
   * - x16_guests_random_init
     - guests_random in the x16 build from a random initial state of every flop in
       ``nk_tracker``

The bench takes ``X16_EN`` and derives ``LANES``, and a test line that names the x16 build
after its seed runs it with two lanes. All forty-three run with the stand-in core and the
product's drain in ``make test``.

In the x16 build the chassis model starts up to two TLPs per beat, one per half, and a TLP
takes as many halves as it took beats in x8. Its pending increment goes out in the lane of
its first half and its descriptor or drop in the lane of its last. The model decodes the
four register channels with the rules of the x16 build on its own, in channel order: per
side it runs the GUEST_EN sequence lane by lane, refuses a second cut of a guest from one
side, and copies the low lane's address writes into a guest's closing epoch when only the
high lane cuts it.

The bench also has a register read reference, which checks every read of every test in
both builds. It keeps the read-write registers as they read back, with the bits that read
0 dropped, and takes GUEST_EN, TIMER_GUESTS and EPOCH from the model. For a read in the x16
build it replays the writes of the lower channels of that cycle in order, with the side
rules above applied to those channels alone, and expects the stored bits of the bytes they
wrote, the GUEST_EN sequence they leave, EPOCH and the draining and parity bits after their
cuts, the TRK_OVF, GUEST_OVF and GUEST_OVERRUN bits they clear or their refused cuts set,
and 0 in a counter dword they wrote. Bits that only hardware moves (the timer, RING_PROD,
the counters and the status bits that no lower write decides) are left out of the compare.
With one lane the reference expects the state before the cycle's writes.

ring_base_in_drain writes each address as one 64-bit write, so both halves change in one
cycle, and every new set moves all three addresses (guest 7's ring base goes from
0x80_0000_0000 to 0x81_0010_0000, for example). The points are found at the LP port. After
the first record TLP of the epoch, after its last one (the slot count comes from the
compaction rule applied to the model's pages) and after the producer index, the bench
queues a new set and holds LP ready low until all of it is applied, so the next log write
comes after it. The other writes go in the cycle of the cut and the cycles just after it,
and in a second drain while LP is held with the first record TLP waiting at the port. A
guest 7 register read during the first drain must already return the new value.

At each completion record the bench sorts every address write of that guest by where it
fell, and the test fails unless each point below got all three registers (only RING_BASE
in the cut cycle) for both guests:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Point
     - Address write applied
   * - ``POINT_CUT``
     - in the cycle of the guest's cut (guest 7 only)
   * - ``POINT_BEFORE_RECORDS``
     - after the cut and before the first record TLP of the epoch enters LP
   * - ``POINT_BETWEEN_RECORDS``
     - after one record TLP of the epoch and before the next
   * - ``POINT_BEFORE_PIDX``
     - after the last record TLP and before the producer index
   * - ``POINT_BEFORE_CREC``
     - after the producer index and before the completion record

The records, producer index and completion record of each of these epochs must use the
addresses of its cut, and those of the next epoch the last set written. With the log
writer reading the registers directly, as before the addresses were held from the cut,
the test fails at the first record write after a new ring base.

Drain time from the cut to the completion record's first beat at the LP port, as the
``trk_cut_to_crec_lp_cycles`` target lines of ``make test``, and to the last guest's
completion record as the ``trk_guests_cut_to_last_crec_lp_cycles`` lines (stand-in core,
product drain, LP ready half of the cycles, 256-byte max payload, two epochs each):

.. list-table::
   :header-rows: 1

   * - Case
     - Slots
     - Cycles
   * - 256 dense bins (dense256)
     - 1280
     - 817 to 830
   * - 256 bins, sparse mix (mixed256)
     - 768
     - 503 to 518
   * - 256 dense bins among eight guests, one cut (guests_dense256)
     - 1280
     - 879 to 889
   * - 256 bins among eight guests, sparse mix, one cut (guests_mixed256)
     - 768
     - 529 to 565

The specification's figure of 1,500 cycles is measured at the host TX port in the top-level
test. These unit figures leave out the egress queue and TX framing.
