Ingress front end
=================

Each port has its own RX framing (``nk_rx_frame``) and window translation (``nk_xlat``). A
beat that reaches the RX pins in cycle *t* is on the ingress interface in *t+2* and on the
FP, NP, register, local-request and descriptor outputs in *t+7*. Beats are never stalled and
never reordered, and every beat of a TLP travels through the same registers as its header.

RX framing
----------

The first register (``in_*``) takes the pins as they are. In the next cycle the header is
decoded (``nk_rx_decode``) and checked, the epoch parity is sampled, and the result goes to
the output register that drives ``nk_ing_if``. All header fields, ``reg_hit``, ``hdr_err``,
``hdr_err_type``, ``payload_dw`` and ``parity`` are valid on the sop beat only.

Kinds follow the Fmt and Type fields. Messages must use the 4-DW form, and every encoding
not listed below is ``TK_MALFORMED``.

.. list-table::
   :header-rows: 1

   * - kind
     - TLPs
     - credit type
   * - ``TK_MWR``
     - MWr32, MWr64
     - posted
   * - ``TK_MRD``
     - MRd32, MRd64
     - non-posted
   * - ``TK_CPL``
     - Cpl, CplD
     - completion
   * - ``TK_CPL_UNSUP``
     - CplLk, CplDLk
     - completion
   * - ``TK_MSG``
     - Msg, MsgD
     - posted
   * - ``TK_NP_UNSUP``
     - MRdLk, IORd, IOWr, CfgRd0/1, CfgWr0/1, FetchAdd, Swap, CAS
     - non-posted
   * - ``TK_MALFORMED``
     - anything else
     - posted

A TLP carries at most one header error. When several apply, the first in this order wins:

.. list-table::
   :header-rows: 1

   * - error
     - condition
   * - ``ERR_CONTAINED_DROP``
     - the side is contained and the TLP is not a register-BAR access
   * - ``ERR_MALFORMED``
     - unknown type; I/O or configuration Length not 1; FetchAdd or Swap Length not 1 or 2;
       CAS Length not 2, 4 or 8; payload above this side's max payload size; for memory
       requests (MRd, MWr, MRdLk) a byte-enable violation or a 4 KiB crossing
   * - ``ERR_POISONED_P``
     - MWr or MsgD with EP set
   * - ``ERR_OVERSIZE``
     - not a register-BAR access, and an MWr or CplD payload above the peer's max payload
       size, or an MRd Length above the peer's max read request size

The byte-enable rules are those of the PCIe Base Specification (First/Last DW Byte Enables
Rules): Last DW BE is zero for a one-dword request, neither field is zero for longer ones,
and both must be contiguous unless the request is one dword, or two dwords aligned to 8
bytes. A register-BAR hit is an MRd or MWr whose address bits [63:16] equal the BAR base
while memory space is enabled. A poisoned CplD is not a header error, but it is reported on
``err`` as ``ERR_POISONED_CPL``.

The payload length is checked at the last beat. We keep the beat index of the current TLP and
compare it, with the last beat's ``dw_count``, against what the Length field implies (the
first beat holds 12 payload dwords, every later one 16). A mismatch sets ``bad`` on the eop
beat and reports ``ERR_MALFORMED`` then, unless the TLP already had a header error. A TLP of
one beat reports its header error, its length error or its poisoned completion, in that
order. ``err`` leaves with the beat it belongs to.

Link drop
~~~~~~~~~

The input register samples ``link_up`` together with the beat, and only beats sampled with
the link up are taken. So a TLP whose last beat reached the pins in the cycle before the link
fell goes on whole. If a TLP is still open when the input register holds the first sample
with the link down, decode produces a closing beat with ``eop`` and ``bad`` set (``dw_count``
16, payload don't care) in the slot of the first missing beat, so a TLP already cut through
is nullified downstream and its descriptor is discarded. After that, beats are ignored until
a sop arrives with the link up. A drop before the sop was sampled leaves no trace on the
ingress interface.

For example, take a two-beat write whose beats are on the pins in cycles 100 and 101. If
``link_up`` is first low in cycle 102, both beats leave on the ingress interface in 102 and
103 and the write is forwarded. If it is first low in cycle 101, the first beat leaves in
102 and the closing beat in 103. The credit for a TLP whose sop was sampled in the last cycle
with the link up is taken while the link is already down, which is safe, because link down
clears only the controller's part.

Credit return
~~~~~~~~~~~~~

``nk_rx_credit`` handles one credit type. It counts the credit held by received TLPs
(consumed at the sop in decode, returned by the releases) and the credit that the controller
still holds (advertised and not yet spent). Each cycle with the link up it advertises the
difference between the buffer size and the sum of the two, capped at 255 headers and 4,095
data credits. Link down clears only the controller's part, so at link up exactly the free
space is advertised, and buffers still held return their credit as they free. RX framing
gives it the link as down while its ``credits_open`` input is low, which the top level
holds low for the 256 cycles of the initialization sweeps after reset. After reset this
gives the full ``RX_*_CREDITS`` in the first cycle with the link up and the sweeps done
(cycle 257 counting the first cycle out of reset as 0), and nothing before.

The increments are registered and then gated with the present ``link_up``, so the credit
outputs are zero in every cycle with the link down, the first one included. An increment
registered in the last cycle with the link up is therefore held back in that first cycle. It
is not missed, because the controller's part clears at the end of the same cycle and the free
space is advertised again at link up. For example, if the link comes back in cycle *U*, the
first return is on the pins in *U+1*. If the link falls again in *U+1*, the pins stay zero
and the same space goes out after the next rise. The AND gate is the only logic between the
register and the pins, because the path from the ``link_up`` pin to the credit pins has only
the half of the clock period that the port delays leave.

The buffer size less the occupancy is also kept in a register of its own (``room``). The
controller's next count is then picked from values that are ready early in the cycle, instead
of being added after the advertised amount, which is what keeps this counter within the clock.
The room less the controller's credit, which is what the controller is owed, is kept in a
third register (``slack``) and follows the same three cases as the credit. The amount to
advertise and the choice among the cases then start from a register, not from a sum of
occupancy and credit. The checker asserts that ``slack`` equals ``room`` less the credit.

The consume strobe depends on the class decode of the header and comes late in the cycle,
much later than the TLP's data credits. We therefore work out the next room, credit and slack
of each credit type twice, once with the TLP's header and data taken and once without, and let
the strobe pick one at the end. This adds no cycle, so credit return at the pins is as before.

Releases from translation, the egress queue, the local-request unit and the non-posted
tracker are added per type. A tracked write returns its P header through two pulses instead:
``trk_fp_left`` when its FP entry leaves and ``desc_left`` when its descriptor leaves the
tracker's FIFO. Both streams are in write order, so we count the pulses of each and release
one header whenever both counts are nonzero. At most one of the two counts is nonzero after
any cycle.

The x16 build
~~~~~~~~~~~~~

With ``LANES`` = 2 every half of the beat has its own lane through RX framing. The pins are
registered as in the default build, each half is decoded and checked by its own
``nk_rx_decode`` in the next cycle, and lane *l* of ``nk_ing_if`` carries half *l* of the
beat. Both halves are on the ingress interface in *t+2*, so a posted write has the same
latency whichever half it arrives in.

.. list-table::
   :header-rows: 1

   * - port
     - default build
     - x16 build
   * - ``rx_valid``, ``rx_sop``, ``rx_eop``, ``rx_prefix_valid``
     - 1
     - 2, bit *l* for half *l*
   * - ``rx_data``, ``rx_dw_count``, ``rx_prefix``
     - 512, 5, 32
     - 1024, 10, 64, half *l* in the *l*-th field
   * - ``trk_fp_left``, ``desc_left``
     - 1
     - 2, one pulse per write that leaves, in any bits
   * - ``err``
     - one ``err_event_t``
     - ``err_event_t [1:0]``, lane 0 the low half
   * - ``ing``
     - ``nk_ing_if`` with ``LANES`` = 1
     - ``nk_ing_if`` with ``LANES`` = 2

A TLP's halves follow each other in the order low, high, next beat's low, so the state of
the TLP in progress is kept once per port, not per lane. The high half continues whatever
the low half left open, or what the last beat left open if the low half is idle, and a TLP
that starts in the high half continues in the low half of the next beat. The beat index,
the expected last index and dword count, the header for error reports, the prefix and
whether a header error was reported all pass from the low half to the high half in the same
cycle. For a two-half TLP in one beat, for example, the high half is checked against the
last index and dword count that the low half's decode gives. The length check, ``bad`` and
the ``ERR_MALFORMED`` report at the eop are made per half, as for a beat in the default
build. ``ing.pfx`` of a half is the prefix of the TLP that the half belongs to.

``ing.parity`` and ``ing.track_en`` are per beat. They are sampled in RX cycle 1 whenever
either half starts a TLP, so both TLPs of a beat are in one epoch and a cut falls between
two beats.

A link drop closes the open TLP in the low half. The first missing half of a TLP is always
the low half of the first beat that was sampled with the link down, because both halves of
a beat are sampled with one ``link_up``. For example, take a six-half write that starts in
the high half of the beat on the pins in cycle 100 and ends in the low half of cycle 103.
If ``link_up`` is first low in cycle 102, the halves of cycles 100 and 101 leave on the
ingress interface in 102 and 103, and the closing half leaves in the low lane in 104. A
one-half TLP in the low half of cycle 100 goes on whole.

Each credit type advertises ``LANES`` times the package's credits (64 headers per type,
512 posted and completion data credits and 32 non-posted data credits in the x16 build).
Both lanes can consume in one cycle, so ``nk_rx_credit`` takes a consume strobe and data
count per lane and works out the next state for each of the four sets of lanes that can
consume, with the strobes picking one at the end as before. Releases stay one ``cr_rel_t``
per source and cycle. Its 2-bit header counts hold up to three headers, which covers two
TLPs per source and cycle, and each source spreads its data credits over cycles within the
7-bit counts as before, so the structure keeps its widths. The four sources and the tracked release add up to at most 14
headers, which the 4-bit release sum holds.

The tracked pulses are counted per stream as in the default build. In a cycle the smaller
of the two sums is released, which is at most two, because one of the counts is zero
before the cycle.

Window translation
------------------

Stages
~~~~~~

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - work
     - registered at its end
   * - S1
     - *t+2*
     - address bits [43:12] minus each window's base in two 16-bit chunks and bits [63:44]
       in two 10-bit chunks, bits [43:12] compared with each limit; requester-ID CAM,
       lowest matching valid entry; PASID CAM compares, lowest match of each group of four
     - 8 differences with the borrow of each chunk, 8 low limit results, ID hit and
       translated ID, 8 PASID group hits with their translated PASID and guest
   * - S2
     - *t+3*
     - each chunk's borrow taken into the chunk above, bits [63:44] compared with each
       limit; hit vector with the enables
     - 8 page offsets (52 bits each), hit vector, PASID hit, translated PASID and guest
   * - S3
     - *t+4*
     - lowest hit, its offset; segment index, in-segment offset and range check of window 0
     - window number, selected offset, segment select (one-hot), out-of-range flag,
       tracked bit, guest of the TLP
   * - S4
     - *t+5*
     - segment entry or translated base, low 20 bits of the add, top 16 bits of the add
       for both carries
     - low sum and carry, high halves of base and offset, the two top sums, miss flag
   * - S5
     - *t+6*
     - middle 16 bits of the add, header rewrite, routing, credit and counter events
     - every output (``fp``, ``np``, ``regs``, ``lreq``, ``desc``, ``cr_rel``, ``err``, ``cnt``)

Bits [11:0] of every base are zero, so both compares and the add work on the 52-bit page
number and the low 12 address bits pass through. The compares split the page number into its
low 32 and high 20 bits. The address reaches S1 with a large fan-out, so S1 subtracts the
base in independent chunks, the low 32 bits as two of 16 and the high 20 as two of 10. S2
takes each chunk's borrow out of the chunk above, where it passes on only if that chunk is
zero, so S2 has only zero detects and decrements and no carry chain. The subtraction that gives each window's offset is the same one
that gives its lower-bound compare, which is why all eight offsets exist after S2 and S3
only has to select one. A 32-bit add does not fit after the header's fan-out in S5, so S4
adds the top 16 bits of base and offset both without and with a carry in, and S5 adds the
middle 16 bits with the carry of the low sum and lets their carry pick one of the two top
sums. In S5 the 4-DW decision is taken from the operands of the high add (the sum is zero
exactly when ``a ^ b`` equals ``{(a | b)[30:0], carry}``), not from the sum, to keep it off
the carry chain. The lowest matching requester-ID entry in S1 is found by a tree of pairs in
which the lower entry wins, because the requester ID reaches all 32 compares with a large
fan-out.

Commits
~~~~~~~

Each window field is held in exactly one active copy, read by exactly one stage: base and
limit bits [43:12] by S1, base and limit bits [63:44] and the enable by S2, the tracked bit
and window 0's segment mode and shift by S3, and the translated base by S4. A write to CTRL
in cycle *W* updates the shadow and starts a token. S1's copy is loaded from the shadow at the
end of *W+1*, S2's at the end of *W+2*, and so on to S4 at *W+4*. A TLP whose sop is on the
ingress interface in cycle *W+2* or later is translated wholly with the new set, and one
that was there in *W+1* or earlier wholly with the old set.

While the token travels (and while a second commit waits), writes to that window go to a
pending copy with a dirty bit per register instead of the shadow, and ``WSTATUS`` bit 0 reads
1. Reads return the shadow. In the first cycle with no token in flight the dirty registers
move to the shadow, and if the pending copy holds a CTRL write, its commit starts then. A
chassis-channel write in the same cycle as a host-channel CTRL write to the same window is
held the same way, so a second CTRL write commits after the first. In general a channel finds
the window busy when a lower channel wrote its CTRL in the same cycle (see Register channels).

Table writes
~~~~~~~~~~~~

The segment, requester-ID and PASID tables and their enables have no shadow. Each is kept in
one copy, read by one stage: S1 reads the requester-ID and PASID tables with their valid bits
and enables, and S4 reads the segment table. A TLP whose first beat is on the RX pins in cycle
*W* is in stage S\ *k* in cycle *W+k+1*, so a write applied in cycle *W* must reach the copy
that S\ *k* reads at the end of cycle *W+k*. A write that reached the table at the end of *W*
would be used by TLPs from the pins' cycle *W-k*.

We therefore send every table write of every channel down a line of four registers, which
holds the strobes, the data and the quadword address. The requester-ID and PASID tables merge
the write when it leaves the first register and the segment table when it leaves the fourth,
with the same per-byte rule as a direct write (a higher channel's byte over a lower one's).
Writes leave the line in the order they entered, so the tables end up as if written at once.

Reads must still see a write from the next cycle on. A read of the requester-ID or PASID table
returns the table's next value, which already holds the write in the first register. A read of
a segment entry lays the writes of all four registers that address that entry over the table,
oldest first. For example, a write of SEG_LO[7] applied in cycle 100 is read back from cycle
101 on, while S4 uses the old entry up to cycle 104 and the new one from cycle 105, which is
when a TLP that was on the RX pins in cycle 100 gets there.

A second copy of each table would have cost about 1,800 flip-flops for the PASID table and
1,700 for the segment table on each side. The line holds 81 bits per channel and stage, so
648 flip-flops per side counted from the RTL. Only the first stage is read by the requester-ID
and PASID tables, and without the segment table synthesis can drop the other three.

PASID table
~~~~~~~~~~~

The PASID table (``nk_xlat_pasid``) is looked up beside the requester-ID table. Its key is
the valid bit, the original requester ID and the PASID of the prefix, 36 bits in all. S1
compares all 32 entries and already picks the lowest match within each group of four, and S2
picks the lowest of the eight groups. We split it this way because the key reaches 32
comparators from the ingress register with a large fan-out, as the requester ID does. The
36-bit compare is one AND level deeper than the 16-bit requester-ID compare, and the two
pair levels after it are three fewer than the requester-ID tree's five, so S1 stays within
what the requester-ID CAM already needs. Every table field a TLP uses is read in S1 together
with the enable, so a table write lands between two TLPs and never between the two halves of
one lookup (see Table writes for the cycle in which it lands). S2 then works on registered group results only.

S3 chooses the guest of the TLP: the entry's guest for a request with a prefix, the table
enabled and a hit, and otherwise the guest of the window that hit, from CTRL bits [18:16].
The window guest is committed with the window and its active copy is read by S3, beside the
tracked bit. S5 replaces the PASID of the forwarded prefix with the entry's when the table
is enabled and keeps the Privileged Mode and Execute Requested bits. A request without a
prefix leaves with ``pfx`` all zero, so an untagged request and one tagged with PASID 0 stay
apart by the present bit.

Counted from the RTL (no synthesis run has been made of it yet), a side adds about 2,400
flip-flops: the table holds 32 entries of 56 bits (1,792) plus 32 valid bits and the enable,
and on the tracked chassis side 96 guest bits and 72 for the window guest in the shadow,
pending and S3 copies. The lookup adds 193 flip-flops at the end of S1 and 25 at the end of
S2, the raw prefix travels with the beat through S1 to S4 (132) and the lookup result through
S3 and S4 (50). The host side and the build without the tracker hold the guest bits at zero,
so synthesis removes them.

Register channels
~~~~~~~~~~~~~~~~~

The register block hands us one channel per side and lane, numbered side times ``LANES``
plus lane: host and chassis in the default build, and host low, host high, chassis low and
chassis high in the x16 build. The channels are decoded side by side. Every register picks its
next value from all channels at once, byte by byte with a higher channel's byte over a lower
one's, rather than applying the channels one after the other. The only link between them is a
commit, which makes the window busy for every higher channel, so that a shadow write above it
is held and a second CTRL write waits for the first commit to pass. This is what keeps a
register write, from the address register in routing to the shadow, within one clock with
four channels as with two.

The result is the one that the channels would give one cycle apart, in channel order. For
example, if chassis low writes window 2's XLAT_LO and chassis high writes its CTRL in the same
cycle, the commit carries the new XLAT_LO. If chassis low writes the CTRL and chassis high the
XLAT_LO, the XLAT_LO is held and reaches the shadow after the commit has passed S4.

Routing
~~~~~~~

The decision is taken at the sop in S5 and held for the later beats. A TLP that has a payload
of at most 12 dwords but does not end in its first beat is treated as bad at the sop, because
it will be bad at its eop.

.. list-table::
   :header-rows: 1

   * - TLP
     - result
     - ``err``
     - ``cnt``
   * - ``TK_CPL``, ``TK_CPL_UNSUP``
     - nothing (the non-posted tracker takes it)
     - none
     - none
   * - header error, MRd with ``ERR_OVERSIZE``
     - lreq UR
     - none (RX framing reported it)
     - ``drop_np`` and ``local_cpl``
   * - other header error
     - dropped
     - none
     - ``drop_p`` or ``drop_np``
   * - prefix that is not a PASID prefix
     - posted dropped, non-posted lreq UR
     - ``ERR_UR_PREFIX``
     - ``drop_p``, or ``drop_np`` and ``local_cpl``
   * - ``TK_MSG``
     - consumed
     - none
     - ``msg``
   * - ``TK_NP_UNSUP``
     - lreq UR
     - ``ERR_UNSUP_TYPE``
     - ``drop_np`` and ``local_cpl``
   * - register-BAR MWr or MRd, one dword, or two dwords aligned to 8 bytes
     - ``regs`` (write), or ``regs`` and lreq SC with ``reg_read`` (read)
     - none
     - ``local_cpl`` for reads
   * - register-BAR access of another size or alignment
     - write dropped, read lreq CA
     - ``ERR_REG_ACCESS``
     - ``drop_p``, or ``drop_np`` and ``local_cpl``
   * - MWr or MRd, peer contained
     - write dropped, read lreq UR
     - ``ERR_CONTAINED_DROP``
     - ``drop_p``, or ``drop_np`` and ``local_cpl``
   * - peer bus master enable clear
     - as above
     - ``ERR_BME_DROP``
     - as above
   * - no window hit, or an invalid or out-of-range segment
     - as above
     - ``ERR_UR_WIN_MISS``
     - as above
   * - requester-ID table enabled and no valid entry matches
     - as above
     - ``ERR_UR_RID``
     - as above
   * - PASID prefix, PASID table enabled and no valid entry matches
     - as above
     - ``ERR_UR_PASID``
     - as above
   * - MWr hitting a window
     - ``fp``, header rewritten
     - none
     - ``fwd_p``
   * - MRd hitting a window
     - ``np``, header rewritten
     - none
     - ``fwd_np``

The rows are checked top to bottom. A read answered with UR or CA counts as dropped and as a
local completion, while a register read answered with data counts only as a local completion.
A bad TLP that would go anywhere but ``fp`` is dropped without an ``err`` event (RX framing
reported it). A forwarded write that is bad still goes to ``fp`` with ``bad`` on its eop beat.

The rewritten header keeps every field but these: Fmt bit 0 says 4-DW when the translated
address is at or above 4 GiB, TD is cleared (the beats carry no digest), the requester ID is
the table's translated ID (or the peer's ``bdf`` when the table is off), and the address
dwords hold the translated address with the original processing-hint bits. In the 3-DW form
dword 3 is zero. ``np`` also carries the original requester ID and tag. ``fp.pfx`` is set on
the first beat of a forwarded write and zero on every other beat, and ``np.pfx`` comes with
``np.valid``. Every ``err`` event carries the prefix dword as it arrived.

A register access of two dwords puts the payload in ``wdata[63:0]`` with strobes
``{last_be, first_be}``. A one-dword access uses the half that address bit 2 selects.

Credits released by translation go out on ``cr_rel`` at the sop in S5. Consumed and dropped
posted TLPs return their header and data credit, dropped non-posted TLPs theirs, and
non-posted TLPs sent to the local-request queue return only their data credit, since the
header comes back when the answer is made. Data above 127 credits in one cycle carries over
to the next cycles. The data credits of a TLP follow from its length alone, and the route only
decides which type takes them, so we add the owed count to the data of each subset of the
lanes ahead of the route and let the route's release flags pick one sum.

Tracking
~~~~~~~~

With ``TRACK_EN`` set, a forwarded MWr into a window whose CTRL bit 1 is set, with nonzero
byte enables and not bad at its sop, raises ``pend_inc`` with its parity at the sop. At the
eop it gives either a descriptor (and ``fp.tracked``) or, if the eop is bad, ``pend_drop``.
The key is the window number and translated address bits [63:21], the page is bits [20:12].
The guest chosen in S3 goes with the descriptor. The write is tracked only if the guest's bit
of the enable snapshot is set, and its parity is the guest's bit of the parity snapshot.
``pipe_busy[p]`` is set while any beat of an MWr of parity *p* is on the ingress interface or
in S1 to S5, the last of which is the FP write. Without ``TRACK_EN`` all descriptor outputs
are zero and CTRL bit 1 reads 0.

Registers
~~~~~~~~~

Every channel is served each cycle, in channel order, and a read returns its data in the next
cycle. In the default build a read sees the state before either channel's write of that cycle.
In the x16 build a read also sees the writes of lower channels in the same cycle, as it would
one cycle later: a table write or a shadow write shows, a write that a lower channel's commit
held does not, and WSTATUS reads 1 above a lower channel's CTRL write. Offsets outside the
block read 0.

.. list-table::
   :header-rows: 1

   * - field
     - behaviour
   * - BASE_LO, XLAT_LO, LIMIT_LO bits [11:0]
     - read 0, 0 and 0xFFF, ignore writes
   * - CTRL bit 1 (tracked)
     - exists only with ``TRACK_EN`` (chassis side of the default build)
   * - CTRL bit 2 and bits [13:8]
     - exist only in window 0 with ``SEGMENT_EN``; a shift below 12 acts as 12 and above 40
       as 40, and reads back as written
   * - SEG_LO
     - bit 0 and bits [31:12] stored, the rest read 0; the table reads 0 without
       ``SEGMENT_EN``
   * - CTRL bits [18:16] (guest)
     - exist only with ``TRACK_EN``, shadowed and committed with the window
   * - RID entries, RID_VALID, XCTRL bits 0 and 1, PASID_VALID
     - stored as written
   * - PASID entries (0x5000 host, 0x5200 chassis)
     - source PASID, source requester ID and translated PASID stored as written, the guest
       only with ``TRACK_EN``, every other bit reads 0

x16 build
~~~~~~~~~

With ``LANES`` at 2 each half of the beat has its own copy of S1 to S5: the window compares,
the requester-ID CAM, the PASID lookup, the segment select, the add and the route. Both copies
read the same window copies and tables, so the second lane adds logic beside the first and no
stage. A posted write takes the same five stages in either lane, and leaves on the lane in
which it arrived.

Because both TLPs of a beat are in the same stage in the same cycle, they read the same copy of
every window field and table. A commit therefore falls between two beats, as do table writes
and containment entry, which S5 samples for both lanes at once. The commit example above
holds per beat: TLPs whose sop is on the ingress interface in *W+1*, in either half, use the
old window, and those of *W+2* the new one.

A half that does not start a TLP takes the TLP's state from the half before it in ingress
order. Lane 1 takes it from lane 0 of the same beat, and lane 0 from the last sop of an
earlier beat. At the input this state is the kind and the parity and enable snapshots of the
sop's beat, and in S5 it is the route, the tracked flag, the key, the page, the parity and the
guest. For example, take a two-half write whose first half is in the high half of the beat on
the ingress interface in cycle 10. That half leaves on ``fp`` lane 1 in cycle 15. The second
half, in the low half of cycle 11, leaves on lane 0 in cycle 16 with the route taken for the
first, and its descriptor leaves on lane 0 with it.

The outputs are per lane, lane 0 first. Each lane has its own ``fp``, ``np``, ``regs``,
``lreq`` and ``desc`` element, ``err`` and ``cnt`` entry, so two descriptors, two register
accesses or two NP requests can leave in one cycle. Credit releases of both lanes are added
into the one ``cr_rel``, up to two headers per type in a cycle, and the owed data count is one
bit wider. ``pipe_busy`` covers the MWr halves of both lanes. The table write line carries four
channels, which doubles it to 1,296 flip-flops per side, counted from the RTL.

Design choices
--------------

These go beyond what the interface specification fixes, and the other units and the
testbench depend on them:

* Header errors are ranked containment, malformed, poisoned, oversize.
* Unknown types take posted credit, header and the data that Fmt and Length give.
* Oversize checks skip register-BAR accesses, which never reach the peer.
* An invalid or out-of-range segment is a miss of the whole request. A higher window that
  also matches is not tried.
* Peer containment and bus master enable are ranked before the window miss, and the window
  miss before the requester-ID check. Non-posted requests answered with UR for any of these
  also raise the ``err`` event.
* A valid register write is counted in none of the counters.
* A completion with any prefix is malformed at RX framing. Every other prefix check is made
  in S5 from the raw prefix dword, where the non-PASID prefix ranks first among the refusals
  after the header errors, and the PASID miss last, after the requester-ID miss.
* The link-drop closing beat raises no ``err`` event.

Unit tests
----------

``dv/unit/rx_frame`` drives the RX pins and checks every ingress beat, the decode, the errors
and the credit totals against a model in the testbench, and that the credit outputs are zero
in every cycle with the link down and in every cycle with the reset low, the first one
included. Its ``link`` test drops the link
before each beat of a six-beat write and in the cycle after its last beat, which must leave
the write whole. ``dv/unit/xlat`` drives the ingress
interface and checks every output beat and event of ``nk_xlat`` at its exact cycle against a
reference translation in the testbench, including commits at full traffic rate, where the
expected result of each TLP comes from the window set in force at its ingress cycle. Its
``counters`` test sends one read of every refusal kind, a forwarded read and a register read,
and compares the counter events with totals written into the test (7 ``drop_np``, 7
``local_cpl``, 1 ``fwd_np``).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it does
   * - rx_frame/decode
     - 1,500 random TLPs of every kind with header errors, length mismatches, changing max
       payload and read request settings, the side contained now and then, random credit
       releases
   * - rx_frame/decode_seed2
     - decode from a random start state of ``nk_rx_frame``
   * - rx_frame/link
     - the link dropped before each beat of a six-beat write and right after it, the credit
       given at link up, then traffic again
   * - rx_frame/link_return
     - the link dropped at four points of a steady credit return, then raised and dropped
       again in the cycle after, with the credit outputs checked for zero in every cycle with
       the link down
   * - rx_frame/reset_return, reset_return_x16
     - the reset low for one to four cycles, with the link up, from a cycle in which a
       return is due in a steady credit return, with the credit outputs checked for zero in
       every reset cycle and the full credit given after each reset
   * - rx_frame/tracked
     - a tracked write's posted header returned only once both its FP entry and its
       descriptor have left
   * - xlat/regs
     - every window register written from one side and read from the other, with masks
   * - xlat/windows
     - windows below and above 4 GiB translating across it, 3-DW and 4-DW forms, limits
   * - xlat/segment
     - window 0 in segment mode at four shifts, random valid and invalid segments, shifts
       outside 12 to 40
   * - xlat/rid
     - the requester-ID table with a duplicate source ID, switched on and off under traffic
   * - xlat/routing
     - register BAR accesses of every size and alignment, header errors, bad last beats,
       a contained peer, bus master enable clear, zero byte enables
   * - xlat/counters
     - one read of every refusal kind, a forwarded read and a register read, against totals
       written into the test
   * - xlat/commit
     - 24 commits of window 1 while traffic runs into it at full rate
   * - xlat/track
     - tracked and untracked windows, bad last beats and zero byte enables, checking each
       descriptor and pending count event
   * - xlat/random
     - 1,500 random requests with window changes, header errors, bad last beats and
       containment
   * - rx_frame/prefix
     - decode with prefixes on most TLPs, a quarter of them not PASID prefixes, and extra
       completions, checking the prefix on the ingress interface and in every error report
   * - xlat/pasid
     - 32 entries holding 16 keys twice with random valid bits, so that the lowest valid
       entry must win, the table on and off, misses, unsupported prefixes, the requester-ID
       miss ranked first, and messages, completions, register and unsupported types with
       both kinds of prefix
   * - xlat/pasid_edge
     - back-to-back tagged requests while the enable, a valid bit and an entry change, at
       eight offsets around the write
   * - xlat/rid_boundary
     - requester-ID entries (translated ID, source ID, a lower entry taking the ID in two
       writes), RID_VALID and XCTRL bit 0, each written in cycle *W* with a read whose
       first beat is on the RX pins in *W-2*, *W-1*, *W* or *W+1*
   * - xlat/pasid_boundary
     - the same for PASID entries (translation, guest, source PASID, requester ID, a lower
       entry taking the key in two writes), PASID_VALID and XCTRL bit 1, with tracked writes
       so that the guest is checked too
   * - xlat/segment_boundary
     - the same for a segment entry of window 0 in segment mode: the whole entry, each dword,
       single bytes, the valid bit, and two writes to the entry in consecutive cycles
   * - xlat/reset
     - three global resets, each followed by register accesses of both channels and TLPs
       from the first cycle on (see below)
   * - ``*_seed2``
     - windows, commit, random and pasid from a random start state of ``nk_xlat``
   * - ``*_noseg``
     - every test but the seed variants and segment_boundary, in the build without the segment
       table
   * - ``*_x16``
     - windows, segment, rid, routing, commit, track, random, pasid and counters in the x16
       build, with up to two idle halves before each TLP
   * - xlat/x16_tables
     - window 0 in segment mode, the requester-ID and PASID tables enabled, and 1,600
       requests sent back to back, so that both lanes look up every table in one beat; it
       requires 200 beats with two translated TLPs, 20 with two segment hits, 100 with two
       requester-ID hits and 40 with two PASID hits
   * - xlat/x16_commit
     - 24 commits of window 1, each with a TLP in the low half of a beat, a two-half write
       from the high half into the next beat and a TLP behind it, at 0 to 3 cycles from the
       commit, checking that the beats land where planned
   * - xlat/x16_regs
     - register accesses two per beat, some beside memory requests; it requires 80 cycles
       with an access in both lanes
   * - xlat/x16_desc
     - tracked writes, mostly of one half, two per beat; it requires 100 cycles with two
       descriptors
   * - xlat/x16_csr
     - all four register channels in every cycle, directed cases of a shadow write and a
       commit, two commits and a read above a write in one cycle, then 3,000 random cycles
       with TLPs through the changing windows
   * - xlat/x16_random
     - the random test with no idle halves, from a random start state of ``nk_xlat``

The testbench's model takes a table write applied in cycle *W* from the ingress interface's
cycle *W+2* on, which is the RX pins' cycle *W*. The three boundary tests also read the
written register in every cycle from *W* to *W+5*, alternating the two channels, and expect
the old value in *W* and the new one after it. Each case checks in the model that the probe's
outcome changes at *W* (and at *W+1* for the cases with two writes), so a case that cannot
tell early from late fails.

In the x16 build the testbench places each TLP in the next free halves, after a random number
of idle halves, so TLPs start in either half and run on into the next beat. Two TLPs that
start in one beat share its parity and enable snapshots. Every output is checked on its lane.
In both builds it also checks ``pipe_busy`` in every cycle against the MWr halves it has sent
in that cycle and the five before.

``xlat/x16_csr`` checks every read against the testbench's own copy of the window registers,
which holds held writes and a waiting commit per window and applies the channels in order, and
against its table image for the tables. A commit there enters the window history, so the TLPs
sent beside it are predicted with the windows that the commits made.

``xlat/reset`` counts the first cycle in which ``rst_n`` is sampled high as cycle 0. Every
read is checked against the testbench's register image, and a TLP is sent in cycle 0 and in
every second cycle after it. The first reset is asserted while a commit of window 3 travels,
with a write to that window held and the requester-ID table enabled. In cycles 0 to 3 the two
channels read the WSTATUS of all eight windows, which must be 0, the held write and the table
must read 0, and TLPs into windows 3 and 1 as they were before the reset must miss. The second
reset is followed by shadow writes in cycle 0, which must read back in cycle 1 because no
commit is in progress, and by a register BAR write and read. After the third, window 1 is
written in cycles 0 and 1 and committed in cycle 2. WSTATUS must read 1 in cycles 3 to 6 and
0 from cycle 7, and TLPs into the new window miss in cycles 0 and 2 and are translated in
cycles 4 and 6.
