Nikko-NTB register reference
============================

Both register BARs map one 64 KiB register file of 32-bit registers. Most of it is shared:
the host and the chassis see the same translation, tracker, error and counter registers at
the same offsets. The doorbell, scratchpad and MSI-X banks are the exception. Each side
sees its own doorbells, its own scratchpads (and the peer's through a second window) and
its own MSI-X table at the same offsets. The C header ``sw/nk_ntb_regs.h`` gives every
offset, field mask and shift of this reference, and the layouts of the log records and the
completion record.

Accesses
--------

An access is one dword, or two dwords aligned to 8 bytes. The byte enables of the request
act per byte: a byte whose enable is clear is not written, and a write-1-to-clear or ring
register takes only the enabled bytes of the written value. Any other size or alignment is
an error (see Errors in the interface specification). Unmapped offsets read as zero and
ignore writes, and that includes the unused bits of every register. No register has a
read side effect.

An access is applied in the cycle in which it reaches the register block (cycle 7 of the
forwarding path), and its read data leaves in the next cycle. Each side can make one
access per cycle, so two accesses can meet in one cycle. Then:

- the host's write is applied first and the chassis's second, so where both write the same
  byte the chassis's value stays;
- a read returns the register as it was before either write of that cycle;
- a doorbell bit that is rung by the peer and cleared by its owner in the same cycle stays
  set.

A register write is visible to an access in the next cycle. Hardware events (an error, a
counter event, a ring) that fall in the same cycle as a write to the same register are
applied after the write, so a counter cleared in the cycle of an event reads 1 afterwards.

In the x16 build each side can make two accesses per cycle, one from each half of a beat,
so up to four accesses meet in one cycle. They are applied in the order host low half,
host high half, chassis low half, chassis high half, and then:

- a write of a byte that an earlier access of the cycle also wrote leaves the later value;
- a read returns the register as the earlier writes of the cycle leave it, and as it was
  before the later ones. A counter that an earlier access cleared reads 0, and a
  DB_STATUS read sees the earlier rings and clears;
- write-1-to-clear and ring writes of one cycle add up, and a doorbell bit that is rung
  and cleared in the same cycle stays set, whichever access comes first.

For example, a chassis write of SPAD_PEER[0] in the low half and a DB_RING write in the
high half of one beat are both seen by a host read in the next beat, and by neither host
read in the same beat.

Access types
------------

.. csv-table::
   :header: "Type", "Meaning"
   :widths: 12, 88

   "RO", "read only; writes are ignored"
   "RW", "read and write"
   "RW1C", "read; writing 1 to a bit clears it, writing 0 leaves it"
   "WO", "write only; reads return 0"
   "RC", "read only counter; any write to it clears it"

Block map
---------

.. csv-table::
   :header: "Offsets", "Block", "Seen by"
   :widths: 25, 45, 30

   "0x0000-0x00FF", "global", "both sides, shared"
   "0x0100-0x01FF", "ingress and containment drop counters", "both sides, shared"
   "0x0400-0x07FF", "host-side translation", "both sides, shared"
   "0x0800-0x0BFF", "chassis-side translation", "both sides, shared"
   "0x0C00-0x0CFF", "non-posted tracker, requests leaving H TX", "both sides, shared"
   "0x0D00-0x0DFF", "non-posted tracker, requests leaving C TX", "both sides, shared"
   "0x1000-0x10FF", "errors and containment", "both sides, shared"
   "0x2000-0x27FF", "dirty-page tracker, one bank per guest (reads 0 in the build without it)", "both sides, shared"
   "0x2800-0x28FF", "dirty-page tracker, guest set registers (reads 0 in the build without it)", "both sides, shared"
   "0x3000-0x30FF", "doorbells and scratchpads", "each side its own"
   "0x4000-0x49FF", "MSI-X table, PBA and vector map", "each side its own"
   "0x5000-0x51FF", "host-side PASID table", "both sides, shared"
   "0x5200-0x53FF", "chassis-side PASID table", "both sides, shared"

Global
------

.. csv-table::
   :header: "Offset", "Name", "Type", "Reset", "Fields"
   :widths: 9, 14, 7, 12, 58

   "0x000", "ID", "RO", "0x4E4B0102", "identity and version: bits 31:16 ""NK"" (0x4E4B), bits 15:8 major version (1), bits 7:0 minor version (2)"
   "0x004", "BUILD", "RO", "build", "bit0 tracker built (TRACKER_EN), bit1 segment table built (SEGMENT_EN), bit2 x16 build (X16_EN)"
   "0x008", "STATUS", "RO", "links", "bit0 H link up, bit1 C link up, bit2 max payload mismatch, bit3 max read request mismatch, bit4 H contained, bit5 C contained"

STATUS bits 0 and 1 follow ``link_up`` of each side. The two mismatch bits compare the
sizes in bytes of the two sides' settings, so the codes 5 to 7 (all 4096 bytes) are equal.
They are judged only while both links are up and read 0 otherwise. Bits 4 and 5 are the
contained bits of CONTAIN.

Ingress counters
----------------

Each side has eight 32-bit wrapping counters of the decisions made on TLPs that arrived
on it, the host's at 0x100 and the chassis's at 0x140. All are RC with reset 0. In the x16
build a counter can count two in one cycle, one for each TLP that starts in a beat.

.. csv-table::
   :header: "Offset in bank", "Name", "Counts"
   :widths: 15, 15, 70

   "+0x00", "FWD_P", "posted requests forwarded"
   "+0x04", "FWD_NP", "non-posted requests forwarded"
   "+0x08", "FWD_CPL", "completions forwarded"
   "+0x0C", "DROP_P", "posted requests dropped"
   "+0x10", "DROP_NP", "non-posted requests dropped or answered by the bridge with an error"
   "+0x14", "DROP_CPL", "completions dropped"
   "+0x18", "MSG", "messages consumed"
   "+0x1C", "LOCAL_CPL", "completions made by the bridge"

Containment drop counters
-------------------------

The containment flush of a side drops the bridge's own posted writes that wait toward it
(see the interface specification, section Resets, link down and containment). They are
not reported as errors, because the error interrupt's own message would be dropped and
reported again, so each side has two 32-bit wrapping counters of them, the host's at 0x180
and the chassis's at 0x188. Both are RC with reset 0 and count one per TLP. A TLP that the
flush drops in cycle d is seen by a read applied in cycle d+2. Only H TX carries log
writes, so the chassis's LOG_DROP stays 0.

.. csv-table::
   :header: "Offset in bank", "Name", "Counts"
   :widths: 15, 15, 70

   "+0x00", "LOG_DROP", "writes of the log writer (records, producer index, completion record) dropped by the flush"
   "+0x04", "MSIX_DROP", "MSI-X messages dropped by the flush"

Translation
-----------

Each side has a block at B = 0x0400 (host) or 0x0800 (chassis). Window w (0 to 7) is at
B + 0x20 * w. The base, limit and translated base are shadow registers at 4 KiB
granularity, and a write to CTRL commits the whole shadow set of the window. While a
commit is in progress (WSTATUS bit0) further shadow writes of that window are held and
reach the shadow after it. A held write is not seen by reads until it has reached the
shadow, and a held CTRL write starts its own commit in that cycle. A commit that starts in
cycle S keeps WSTATUS bit0 at 1 up to cycle S + 4 and moves the writes it held into the
shadow in cycle S + 5, as the interface specification, section Translation, describes.

.. csv-table::
   :header: "Offset", "Name", "Type", "Reset", "Fields"
   :widths: 9, 12, 7, 12, 60

   "+0x00", "BASE_LO", "RW", "0", "[31:12] base address bits 31:12, [11:0] read 0"
   "+0x04", "BASE_HI", "RW", "0", "base address bits 63:32"
   "+0x08", "LIMIT_LO", "RW", "0x00000FFF", "[31:12] limit bits 31:12, [11:0] read 0xFFF; the limit is inclusive"
   "+0x0C", "LIMIT_HI", "RW", "0", "limit bits 63:32"
   "+0x10", "XLAT_LO", "RW", "0", "[31:12] translated base bits 31:12, [11:0] read 0"
   "+0x14", "XLAT_HI", "RW", "0", "translated base bits 63:32"
   "+0x18", "CTRL", "RW", "0", "bit0 enable; bit1 tracked (chassis windows only, reads 0 on the host side and in the build without the tracker); bit2 segmented (window 0 only, and only with the segment table built); [13:8] segment shift S, 12 to 40 (window 0 only, and only with the segment table built, reads 0 otherwise); [18:16] guest of the window's tracked writes (chassis windows only, reads 0 on the host side and in the build without the tracker). A write commits the shadow set"
   "+0x1C", "WSTATUS", "RO", "0", "bit0 commit in progress"

In segment mode window 0 is split into 32 segments of 2^S bytes, and segment i is
translated through entry i of the segment table. In the build without the segment table the SEG_LO and SEG_HI
registers read 0 and ignore writes. The requester-ID table holds 32 entries.

.. csv-table::
   :header: "Offset", "Name", "Type", "Reset", "Fields"
   :widths: 14, 12, 7, 8, 59

   "B+0x100+8*i", "SEG_LO[i]", "RW", "0", "bit0 valid, [31:12] translated base bits 31:12"
   "B+0x104+8*i", "SEG_HI[i]", "RW", "0", "translated base bits 63:32"
   "B+0x200+4*i", "RID[i]", "RW", "0", "[15:0] source requester ID, [31:16] translated requester ID"
   "B+0x280", "RID_VALID", "RW", "0", "bit i: entry i valid"
   "B+0x284", "XCTRL", "RW", "0", "bit0 requester-ID table enable, bit1 PASID table enable"
   "B+0x288", "PASID_VALID", "RW", "0", "bit i: PASID table entry i valid"

The PASID table of a side holds 32 entries at P = 0x5000 (host side) or 0x5200 (chassis
side). Its valid bits are PASID_VALID and its enable is XCTRL bit1 of the side's
translation block. Entry i is at P + 16 * i.

.. csv-table::
   :header: "Offset", "Name", "Type", "Reset", "Fields"
   :widths: 14, 14, 7, 8, 57

   "P+16*i+0x0", "PASID_SRC[i]", "RW", "0", "[19:0] source PASID"
   "P+16*i+0x4", "PASID_RID[i]", "RW", "0", "[15:0] source requester ID"
   "P+16*i+0x8", "PASID_XLAT[i]", "RW", "0", "[19:0] translated PASID; [26:24] guest (chassis table only, reads 0 on the host table and in the build without the tracker)"
   "P+16*i+0xC", "", "", "", "reads 0"

Non-posted trackers
-------------------

One block per direction, named by the port that its requests leave on: 0x0C00 for
requests leaving H TX (made by the chassis) and 0x0D00 for requests leaving C TX.

.. csv-table::
   :header: "Offset", "Name", "Type", "Reset", "Fields"
   :widths: 9, 15, 7, 12, 57

   "+0x00", "TMO_PRESCALE", "RW", "53300", "[23:0] clock cycles per timeout tick; 0 means 1"
   "+0x04", "TMO_LIMIT", "RW", "100", "[7:0] age in ticks at which a tag expires; 0 disables the timeout"
   "+0x08", "LIVE", "RO", "0", "tags live, 0 to 256"
   "+0x0C", "LATE_CNT", "RC", "0", "late completions"
   "+0x10", "UNEXP_CNT", "RC", "0", "unexpected completions"
   "+0x14", "TMO_CNT", "RC", "0", "completion timeouts, counting the tags that containment retires with an answer"

The reset values give a timeout of about 10 ms at 533 MHz. Unlike the other counters of the
register file, the three counters of a tracker stop at 2^32 - 1 instead of wrapping.

Errors and containment
----------------------

.. csv-table::
   :header: "Offset", "Name", "Type", "Reset", "Fields"
   :widths: 9, 14, 7, 7, 63

   "0x1000", "ERR_STATUS", "RW1C", "0", "bit t: an error of type t occurred, masked or not"
   "0x1004", "ERR_MASK", "RW", "0", "bit t: type t is not logged as first error and raises no pulse, interrupt or containment"
   "0x1010", "FIRST_INFO", "RW1C", "0", "bit31 valid, bit9 the TLP had a prefix, bit8 side (0 host, 1 chassis), [4:0] type. Writing 1 to bit31 clears FIRST_INFO, FIRST_HDR0..3 and FIRST_PFX and re-arms the log"
   "0x1020", "FIRST_HDR0", "RO", "0", "header dword 0 of the first error"
   "0x1024", "FIRST_HDR1", "RO", "0", "header dword 1"
   "0x1028", "FIRST_HDR2", "RO", "0", "header dword 2"
   "0x102C", "FIRST_HDR3", "RO", "0", "header dword 3 (the padding slot, as reported, for a 3-DW header)"
   "0x1030", "FIRST_PFX", "RO", "0", "prefix dword of the first error's TLP, 0 when FIRST_INFO bit9 is 0"
   "0x1040+4*t", "ERR_CNT[t]", "RC", "0", "errors of type t, masked or not, wrapping at 2^32"
   "0x10C0", "CONTAIN", "RW", "0", "bit0 H contained, bit1 C contained (write 1 to enter, 0 to leave); bit4 a fatal error of H enters containment of H; bit5 the same for C"

Every error report names its type, the side on which the TLP arrived and the TLP header.
Several units can report in one cycle. ERR_STATUS, ERR_CNT, the first-error log, the pulses
toward the controllers and the error interrupt all show a report two cycles after the
reporting unit raises it. ERR_CNT[t] grows by the number of reports of type t in the cycle.
The first-error log takes the first unmasked report after it was armed. Among reports in
one cycle the lowest source wins, in this order: H RX framing, C RX framing, H
translation, C translation, the completion checks and then the timeouts of the tracker of
requests leaving H TX, the same two of the tracker of requests leaving C TX, the register
block, H egress, C egress, then link down of H and of C. In the x16 build a unit can
report once for each half of a beat, and among the reports of one source the low half's
comes first. A tracker's completion checks and
its timeouts report on separate inputs, so each can report in every cycle and no report
waits or is lost. A report raised in cycle e is seen by a read applied in cycle e+2. A
clear of FIRST_INFO applied in cycle e+1 still leaves that report logged.

An unmasked report pulses the controller's correctable, non-fatal or fatal error output of
its side by the severity in the table below. It raises that side's IRQ_ERROR interrupt
when its ERR_STATUS bit is clear at the start of the cycle in which the report is applied,
or is cleared by software in that cycle (the interrupt then follows one cycle later), so
repeated reports of a type whose bit is set raise no further message until software clears
the bit. Reports of one side in one cycle give one pulse per severity and one interrupt. The
configuration mismatch is the one report that acts on both sides: it is counted once and
logged with side 0, and it pulses the correctable output and raises IRQ_ERROR of both
sides, each interrupt through that side's own vector map and MSI-X table.

.. csv-table::
   :header: "Bit", "Type", "Severity", "Reported when"
   :widths: 6, 22, 14, 58

   "0", "ERR_UR_WIN_MISS", "non-fatal", "a request misses every enabled window"
   "1", "ERR_UR_RID", "non-fatal", "the requester ID is not in the enabled table"
   "2", "ERR_MALFORMED", "fatal", "a TLP is malformed"
   "3", "ERR_POISONED_P", "non-fatal", "a posted request is poisoned"
   "4", "ERR_POISONED_CPL", "non-fatal", "a completion is poisoned"
   "5", "ERR_UNSUP_TYPE", "non-fatal", "an I/O, configuration, locked or atomic request arrives"
   "6", "ERR_REG_ACCESS", "non-fatal", "a register access has an unsupported size or alignment"
   "7", "ERR_CPL_STATUS", "correctable", "a completion carries an error status"
   "8", "ERR_CPL_UNEXPECTED", "correctable", "a completion matches no live tag or requester"
   "9", "ERR_CPL_LATE", "correctable", "a completion arrives after its tag expired"
   "10", "ERR_CPL_TIMEOUT", "non-fatal", "a tag expires"
   "11", "ERR_OVERSIZE", "fatal", "a TLP exceeds the egress side's max payload or read request size"
   "12", "ERR_CONTAINED_DROP", "correctable", "a TLP is dropped because of containment"
   "13", "ERR_BME_DROP", "correctable", "a request is dropped because bus master enable is clear"
   "14", "ERR_CFG_MISMATCH", "correctable", "STATUS bit2 or bit3 becomes set; reported with a zero header, logged with side 0, pulse and interrupt on both sides"
   "15", "ERR_LINK_DOWN", "none", "``link_up`` of a side falls; reported on that side with a zero header"
   "16", "ERR_CPL_MISMATCH", "correctable", "a completion does not continue its request"
   "17", "ERR_UR_PASID", "non-fatal", "a memory request's requester ID and PASID are in no valid entry of the enabled PASID table"
   "18", "ERR_UR_PREFIX", "non-fatal", "a TLP carries a prefix that is not a PASID prefix"

Link down is detected by the error block itself from each side's ``link_up``, so no other
unit reports ERR_LINK_DOWN.

A side enters containment when software writes 1 to its CONTAIN bit, when an unmasked
fatal report of that side arrives while its enable bit (bit4 or bit5) is set, or when its
``link_up`` falls. It leaves only when software writes 0 to its bit, and only once its
flush is complete (see the interface specification, section Resets, link down and
containment). Until then the exit waits and the bit reads 1, so software polls CONTAIN after
writing 0. If an entry and a software exit fall in the same cycle, the side stays
contained. The contained state takes
effect one cycle after a software write or a fall of ``link_up``, and one cycle after the
registers show a fatal report. Entering containment raises the side's IRQ_CONTAIN
interrupt once. Note that a CONTAIN write sets both contained bits and both enables, so
software changes one side by reading CONTAIN first.

Dirty-page tracker
------------------

.. csv-table::
   :header: "Offset", "Name", "Type", "Reset", "Fields"
   :widths: 9, 16, 7, 7, 61

   "0x2000", "TRK_CTRL", "RW", "0", "bit0 enable"
   "0x2004", "TRK_STATUS", "RO", "0", "bit0 initialization done, bit1 draining, bit2 current parity, bit3 pool full"
   "0x2008", "RING_BASE_LO", "RW", "0", "log ring base bits 31:4; [3:0] read 0"
   "0x200C", "RING_BASE_HI", "RW", "0", "log ring base bits 63:32"
   "0x2010", "RING_SIZE", "RW", "16", "[20:0] ring size in 16-byte slots, [31:21] read 0; software writes a power of two from 16 to 2^20, and the log ring is not defined for other values"
   "0x2014", "RING_CONS", "RW", "0", "[19:0] consumer slot index, written by software, [31:20] read 0"
   "0x2018", "RING_PROD", "RO", "0", "producer slot index"
   "0x2020", "CREC_ADDR_LO", "RW", "0", "completion record address bits 31:5; [4:0] read 0"
   "0x2024", "CREC_ADDR_HI", "RW", "0", "completion record address bits 63:32"
   "0x2028", "PIDX_ADDR_LO", "RW", "0", "producer index address bits 31:2; [1:0] read 0"
   "0x202C", "PIDX_ADDR_HI", "RW", "0", "producer index address bits 63:32"
   "0x2030", "CUT", "WO", "0", "bit0: writing 1 cuts the epoch"
   "0x2034", "EPOCH", "RO", "0", "number of the epoch being recorded"
   "0x2038", "TIMER_LO", "RO", "0", "cycle timer bits 31:0"
   "0x203C", "TIMER_HI", "RO", "0", "cycle timer bits 63:32"
   "0x2040", "TIMER_LOAD_LO", "RW", "0", "load value bits 31:0"
   "0x2044", "TIMER_LOAD_HI", "RW", "0", "load value bits 63:32; a write loads the timer with {TIMER_LOAD_HI, TIMER_LOAD_LO}"
   "0x2048", "CMP_LO", "RW", "0", "compare value bits 31:0"
   "0x204C", "CMP_HI", "RW", "0", "compare value bits 63:32"
   "0x2050", "TIMER_CTRL", "RW", "0", "bit0 a cut fires in the cycle in which the timer equals the compare value"
   "0x2054", "CUT_PERIOD", "RW", "0", "if nonzero, the compare value advances by this many cycles after each timer cut"
   "0x2058", "STALL_LIMIT", "RW", "0", "cycles a lookup may stay parked before overflow is declared; 0 means no limit"
   "0x205C", "TRK_OVF", "see fields", "0", "bit0 sticky overflow (RW1C), bit1 sticky cut overrun (RW1C), bit2 and bit3 overflow pending for parity 0 and 1 (RO, cleared only when that epoch's completion record is written), bit4 sticky pool full (RW1C, bank 0 only)"
   "0x2060", "RECORDS_CNT", "RC", "0", "records taken into the ring, one per short or full record"
   "0x2064", "EPOCHS_CNT", "RC", "0", "epochs completed, one per completion record, however many interrupts were sent"
   "0x2068", "POOLFULL_CNT", "RC", "0", "times the bin pool became full"
   "0x206C", "DISCARD_CNT", "RC", "0", "tracked writes discarded"

The four counters wrap at 2^32. The interface specification, section Counters, gives when
they count. In the build without the tracker the whole block reads 0 and ignores writes.

RING_BASE, CREC_ADDR and PIDX_ADDR read back a write from the next cycle on, but the log
writer takes them at each cut of the guest, so a write during a drain applies from the
epoch that the next cut closes.

The table above is the bank of guest 0. Guest ``g`` (1 to 7) has a bank of the same layout
at 0x2000 + 0x100 * ``g``, in which the registers act on guest ``g``: TRK_STATUS bits 1
and 2, the ring, producer index and completion record registers, CUT, EPOCH, TRK_OVF,
RECORDS_CNT, EPOCHS_CNT and DISCARD_CNT. The shared registers (TRK_CTRL, the timer and
compare registers, TIMER_CTRL, CUT_PERIOD, STALL_LIMIT and POOLFULL_CNT) exist in bank 0
only and read 0 in the other banks, where writes to them are ignored. TRK_STATUS bits 0
and 3 are shared and read the same in every bank. A bank of a guest at or above
``GUESTS`` reads 0.

.. csv-table::
   :header: "Offset", "Name", "Type", "Reset", "Fields"
   :widths: 9, 16, 7, 7, 61

   "0x2800", "GUEST_EN", "RW", "0x01", "bit g: own enable of guest g. Clearing a set bit cuts guest g, and is refused while it drains, so the bit stays set"
   "0x2804", "GUEST_CUT", "WO", "0", "bit g: writing 1 cuts guest g; all guests written in one write cut in the same cycle"
   "0x2808", "TIMER_GUESTS", "RW", "0x01", "bit g: a timer cut cuts guest g"
   "0x280C", "GUEST_OVF", "RO", "0", "bit g: sticky overflow of guest g (TRK_OVF bit0 of its bank)"
   "0x2810", "GUEST_OVERRUN", "RO", "0", "bit g: sticky cut overrun of guest g (TRK_OVF bit1 of its bank)"
   "0x2814", "GUEST_DRAINING", "RO", "0", "bit g: guest g is draining (TRK_STATUS bit1 of its bank)"

A write that sets a bit of GUEST_EN, GUEST_CUT or TIMER_GUESTS at or above ``GUESTS``
has no effect, and such bits read 0. These three registers take byte 0 of a write only.

A GUEST_EN write applied in cycle N is seen by the parity and enable snapshot of a TLP
decoded in cycle N + 1 or later, and a bit that it clears cuts its guest at the end of
cycle N, as a CUT write in that cycle would. GUEST_EN is the exception to the order of two
writes in one cycle. When both sides write it, the chassis's value is written as if it were
the only write, so a bit that the host clears and the chassis sets stays set and its guest
is not cut. A TIMER_GUESTS write applied in cycle N governs
the timer cuts from cycle N + 1 on. Host containment sets the sticky overflow of every guest
below ``GUESTS``, so GUEST_OVF then reads all of them set.

Doorbells and scratchpads
-------------------------

Each side sees its own bank at 0x3000.

.. csv-table::
   :header: "Offset", "Name", "Type", "Reset", "Fields"
   :widths: 12, 14, 7, 7, 60

   "0x3000", "DB_STATUS", "RW1C", "0", "own 32 doorbell bits"
   "0x3004", "DB_MASK", "RW", "0", "bit i: doorbell i raises no interrupt"
   "0x3008", "DB_RING", "WO", "0", "sets the written bits in the peer's DB_STATUS"
   "0x3020+4*i", "SPAD_OWN[i]", "RW", "0", "own scratchpad i (0 to 7)"
   "0x3040+4*i", "SPAD_PEER[i]", "RW", "0", "the peer's scratchpad i, the same register as the peer's SPAD_OWN[i]"

Doorbell i interrupts (through its vector map entry) when its bit becomes set while
unmasked, or is unmasked while set. A ring of a bit that is already set raises nothing,
except when the owner clears that bit in the same cycle. The bit then stays set and the
ring counts as a new one. The interrupt reaches the MSI-X unit one cycle after the
register write.

MSI-X
-----

Each side has its own table, PBA and vector map.

.. csv-table::
   :header: "Offset", "Name", "Type", "Reset", "Fields"
   :widths: 14, 14, 7, 7, 58

   "0x4000+16*v", "ADDR_LO[v]", "RW", "0", "message address bits 31:2; [1:0] read 0"
   "0x4004+16*v", "ADDR_HI[v]", "RW", "0", "message address bits 63:32"
   "0x4008+16*v", "DATA[v]", "RW", "0", "message data"
   "0x400C+16*v", "VCTRL[v]", "RW", "1", "bit0 vector masked"
   "0x4800", "PBA", "RO", "0", "bit v: vector v has a message owed that it cannot send"
   "0x4900+4*s", "SRC_VEC[s]", "RW", "s", "[4:0] vector of interrupt source s"
   "0x4980+4*i", "DB_VEC[i]", "RW", "i", "[4:0] vector of doorbell i"

The interrupt sources are, in order: 0 epoch complete of guest 0, 1 overflow, 2 pool full,
3 cut overrun, 4 error, 5 containment, and 6 to 12 epoch complete of guests 1 to 7. SRC_VEC
has one entry per source, so 0x4934 is unmapped. Only the host side has tracker sources. Overflow and cut overrun are one source each for all
guests, and GUEST_OVF and GUEST_OVERRUN tell which guests they concern.

A trigger marks its vector as owed. An owed vector sends one message when it is unmasked,
the function is unmasked (``msix_fn_mask`` low) and MSI-X is enabled (``msix_en`` high).
Until then it reads 1 in the PBA. Triggers of a vector that fall before its message is
chosen coalesce into that message, and a trigger in the same cycle as the choice owes a
new one. A chosen message enters LP only while its vector can send. If the vector is
masked first, the message is withdrawn, the vector reads 1 in the PBA again, and the
message is chosen anew and built from the table once the vector can send. A VCTRL write
counts from the cycle after it is applied. Owed vectors that can send are served round
robin, one per cycle.

A message is one posted memory write of one dword, with DATA[v] as payload, requester ID
equal to the side's own ``bdf``, tag 0, TC 0, attributes 0, first byte enables 0xF and last
byte enables 0. It has a 3-DW header when ADDR_HI[v] is 0 and a 4-DW header otherwise.
For example, vector 3 with ADDR_HI = 0x1, ADDR_LO = 0x89ABCDE0 and DATA = 0xCAFE0003 on a
host whose ``bdf`` is 0x0100 gives header dwords 0x60000001, 0x0100000F, 0x00000001 and
0x89ABCDE0, and payload dword 0xCAFE0003.

Completions made by the bridge
------------------------------

Register reads, UR and CA answers and timeout completions leave through LC of the port
they answer. A register read returns a CplD with status SC and the request's Length in
data dwords (1 or 2), and its first payload dword is the register at the request address.
UR and CA answers are Cpl without data. The completer ID is the side's own ``bdf``, and
the requester ID, tag, TC and attributes are the request's.

For a memory read (including a locked read) the byte count covers the bytes from the first
enabled byte to the last enabled byte of the request, and is 1 for a one-dword read with
no byte enabled. The lower address is address bits 6:2 followed by the position of the
first enabled byte (0 when no byte is enabled). For I/O and configuration requests the
byte count is 4. For atomic requests it is the operand size, which is Length times 4 for
FetchAdd and Swap and Length times 2 for CAS. The lower address of these is 0. A byte
count of 4096 is sent as 0.

A timeout completion is a Cpl with status CA and the byte count, lower address, requester
ID, tag, TC and attributes that the non-posted tracker gives. Requests from the local
queue and timeout completions take turns when both wait. Every completion written from
the local queue returns one NP header credit, and timeout completions return none.

Log ring and completion record
------------------------------

The log ring holds 16-byte slots, each read as two little-endian 64-bit words (lo holds
slot bits 63:0, hi bits 127:64).

.. csv-table::
   :header: "Record", "Slot", "Bits", "Content"
   :widths: 12, 10, 14, 64

   "short", "0", "[1:0]", "type = 1"
   "short", "0", "[4:2]", "word index of the bitmap"
   "short", "0", "[7:5]", "window"
   "short", "0", "[15:8]", "epoch number bits 7:0"
   "short", "0", "[58:16]", "region, translated address bits 63:21"
   "short", "0", "[63:59]", "0"
   "short", "0", "[127:64]", "bitmap word: bit i is page word*64 + i of the 2 MiB region"
   "full", "0", "[1:0]", "type = 2"
   "full", "0", "[4:2]", "0"
   "full", "0", "[7:5], [15:8], [58:16]", "window, epoch bits 7:0, region, as in a short record"
   "full", "0", "[127:59]", "0"
   "full", "1 to 4", "[63:0], [127:64]", "the 512-bit bitmap, word 0 in slot 1 bits 63:0, word 1 in slot 1 bits 127:64, and so on"

The completion record is 32 bytes at CREC_ADDR: dword 0 epoch number, dword 1 flags (bit0
overflow, bits [10:8] guest), dwords 2 and 3 the 64-bit cut time (low dword first), dword 4 producer index,
dwords 5 to 7 zero. The producer index is also written alone, as one dword at PIDX_ADDR.
