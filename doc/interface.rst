Nikko-NTB interface specification
=================================

Nikko-NTB joins two PCIe transaction-layer ports through a non-transparent bridge. The
host port (H) faces the local host, the chassis port (C) faces the accelerator and storage
chassis. A memory request that hits one of a side's eight windows is translated and
forwarded to the other side. Non-posted requests are proxied through a tag tracker, so
the completer sees the bridge as the requester. Every posted write that the chassis sends
into a tracked window is recorded at 4 KiB granularity, and at each cut the bridge writes
the pages dirtied in the closing epoch into a log ring in host memory, behind the epoch's
own data.

Directions are named by their egress port. Inbound traffic goes from C RX to H TX and
outbound traffic from H RX to C TX. Only inbound posted writes are tracked.

This document specifies what is seen at the ports and in the registers. The register map
itself is given in the Nikko-NTB register reference and in the C header that software
includes.

Clock and ports
---------------

There is one clock, ``clk``, at 533 MHz, and one synchronous active-low reset, ``rst_n``.
Every other port is named with its side prefix ``h_`` or ``c_``. The table lists the host
side; the chassis side has the same ports.

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``h_link_up``
     - in
     - 1
     - Link of this port is up. Low acts as a reset of this side only.
   * - ``h_rx_valid``, ``h_rx_sop``, ``h_rx_eop``
     - in
     - 1
     - RX beat valid, first beat of a TLP, last beat of a TLP.
   * - ``h_rx_data``
     - in
     - 512
     - RX beat, in the beat format below.
   * - ``h_rx_dw_count``
     - in
     - 5
     - Valid dwords of the last beat, counted from bit 0 (1 to 16). The header slot counts
       as four dwords, so a TLP of one beat has 4 plus its payload dwords, also with a 3-DW
       header. Ignored on other beats.
   * - ``h_rx_prefix_valid``
     - in
     - 1
     - With ``h_rx_sop``: the TLP carried one End-End TLP prefix, which the controller has
       stripped from it. Ignored on other beats.
   * - ``h_rx_prefix``
     - in
     - 32
     - The prefix dword, valid with ``h_rx_prefix_valid`` (see TLP prefixes).
   * - ``h_rx_cr_p_hdr``, ``h_rx_cr_np_hdr``, ``h_rx_cr_cpl_hdr``
     - out
     - 8
     - Header credits returned to the controller in this cycle.
   * - ``h_rx_cr_p_data``, ``h_rx_cr_np_data``, ``h_rx_cr_cpl_data``
     - out
     - 12
     - Data credits (16 bytes each) returned to the controller in this cycle.
   * - ``h_tx_valid``, ``h_tx_sop``, ``h_tx_eop``
     - out
     - 1
     - TX beat valid, first beat, last beat.
   * - ``h_tx_data``
     - out
     - 512
     - TX beat, same format as RX.
   * - ``h_tx_dw_count``
     - out
     - 5
     - Valid dwords of the last TX beat, counted as on RX (1 to 16).
   * - ``h_tx_nullify``
     - out
     - 1
     - With ``h_tx_eop``: the controller must discard the TLP.
   * - ``h_tx_prefix_valid``
     - out
     - 1
     - With ``h_tx_sop``: the controller must insert ``h_tx_prefix`` in front of the TLP.
       Low on every other beat.
   * - ``h_tx_prefix``
     - out
     - 32
     - The PASID prefix dword of the TLP, meaningful only with ``h_tx_prefix_valid``.
   * - ``h_tx_cr_p_hdr``, ``h_tx_cr_np_hdr``, ``h_tx_cr_cpl_hdr``
     - in
     - 8
     - Header credits granted by the controller in this cycle.
   * - ``h_tx_cr_p_data``, ``h_tx_cr_np_data``, ``h_tx_cr_cpl_data``
     - in
     - 12
     - Data credits granted by the controller in this cycle.
   * - ``h_tx_cr_p_hdr_inf``, ``h_tx_cr_np_hdr_inf``, ``h_tx_cr_cpl_hdr_inf``
     - in
     - 1
     - Infinite header credits for that type.
   * - ``h_tx_cr_p_data_inf``, ``h_tx_cr_np_data_inf``, ``h_tx_cr_cpl_data_inf``
     - in
     - 1
     - Infinite data credits for that type.
   * - ``h_cfg_bdf``
     - in
     - 16
     - The bridge's own bus, device and function number on this side. It is the requester
       ID of the bridge's own writes and the completer ID of its completions on this side.
   * - ``h_cfg_max_payload``, ``h_cfg_max_read_req``
     - in
     - 3
     - Max payload size and max read request size, PCIe encoding (0 is 128 bytes).
   * - ``h_cfg_bus_master_en``
     - in
     - 1
     - Bus master enable of this side. While it is clear, requests toward this side are
       refused (ERR_BME_DROP).
   * - ``h_cfg_mem_space_en``
     - in
     - 1
     - Memory space enable of this side. The register BAR is decoded only while it is set.
   * - ``h_cfg_reg_bar_base``
     - in
     - 64
     - Base of the 64 KiB register BAR on this side. Bits [15:0] are ignored.
   * - ``h_cfg_msix_en``, ``h_cfg_msix_fn_mask``
     - in
     - 1
     - MSI-X enable and function mask from the MSI-X capability.
   * - ``h_err_cor``, ``h_err_nonfatal``, ``h_err_fatal``
     - out
     - 1
     - One-cycle error pulses for the controller's error reporting.

Every port is synchronous to the rising edge of ``clk``. ``rst_n`` resets the whole bridge,
and a side's ``link_up`` acts as the reset of that side's port. While ``link_up`` is low the
side's RX inputs and TX credit inputs are ignored, its RX credit outputs are zero and its TX
is idle. The configuration inputs and the error outputs of a side keep working while its
link is down.

The configuration sideband inputs, except ``link_up``, are registered once at the top level
and act one cycle after they change. Software is expected to change them only while no
traffic depends on them.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Parameter
     - Default
     - Effect when 0
   * - ``TRACKER_EN``
     - 1
     - The dirty-page tracker (bin map, bitmap store, log writer and cut timer) is left out.
       Tracked windows behave as untracked, the tracked bit of CTRL reads 0, the tracker
       registers read 0 and ignore writes, BUILD bit 0 reads 0, no log is written and the
       tracker interrupts never fire. Forwarding latency, credits and the reset sweep time
       are the same as in the default build.
   * - ``SEGMENT_EN``
     - 1
     - The segment tables are left out. The segmented bit and segment shift of window 0 read
       0, the SEG_LO and SEG_HI registers read 0 and ignore writes, BUILD bit 1 reads 0, and
       window 0 translates as a plain window.

Beat format
-----------

At most one TLP starts per beat. The first beat carries the header in a fixed 128-bit slot
in bits [127:0]. Header dword ``i`` is ``data[32*i +: 32]``, and inside a dword the bits are
numbered as in the PCIe Base Specification, so dword 0 bits [31:29] hold Fmt, [28:24] Type
and [9:0] Length. A 3-DW header leaves dword 3 as padding, which the bridge ignores on RX
and drives to zero on TX. Payload byte ``k`` of the TLP is at ``data[128 + 8*k +: 8]`` of
the first beat for ``k < 48``, and every later beat carries 64 payload bytes. The payload
starts at the dword of the address, as on the link.

A TLP with ``L`` payload bytes takes ``1 + ceil(max(0, L - 48) / 64)`` beats. For example a
256-byte write takes five beats and a one-dword write one beat. Because the header slot is
fixed, changing a header between the 3-DW and 4-DW forms never moves payload.

The controller must send the beats of one TLP in consecutive cycles. The bridge does the
same on TX.

TLP prefixes
------------

A TLP can carry one End-End TLP prefix. The controller strips it on RX and presents it on
the prefix sideband with the first beat, and on TX it inserts the prefix that the bridge
drives with the first beat. The beat format does not change. The bridge supports only the
PASID prefix, whose dword reads as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - [31:24]
     - 0x91 (Fmt 100b, Type 1_0001b)
   * - [23]
     - Privileged Mode Requested
   * - [22]
     - Execute Requested
   * - [21:20]
     - reserved, ignored on RX and zero on TX
   * - [19:0]
     - PASID

Any other value of bits [31:24] is a prefix that the bridge does not support. What the
bridge does with a TLP that carries a prefix depends on its type.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - TLP
     - Action
   * - memory request with a PASID prefix, PASID table of the arriving side disabled
     - forwarded with the prefix unchanged but for bits [21:20], which are zero
   * - memory request with a PASID prefix, table enabled, entry hit
     - forwarded with the entry's translated PASID, with the Execute Requested and
       Privileged Mode Requested bits kept
   * - memory request with a PASID prefix, table enabled, no entry
     - unsupported request (ERR_UR_PASID): posted dropped, non-posted UR completion
   * - memory request without a prefix
     - forwarded without a prefix
   * - any TLP with a prefix that is not a PASID prefix
     - unsupported request (ERR_UR_PREFIX): posted dropped, non-posted UR completion
   * - message with a PASID prefix (a Page Request Message, for example)
     - consumed and counted as any message, prefix ignored
   * - completion with a prefix
     - malformed (ERR_MALFORMED)
   * - register BAR access with a PASID prefix
     - served as without it, prefix ignored
   * - I/O, configuration, locked or atomic request with a PASID prefix
     - UR completion (ERR_UNSUP_TYPE), as without it

TLPs that the bridge makes itself (log records, producer index and completion record
writes, MSI-X messages, and every completion) carry no prefix. Forwarded completions never
carry one either, because a completion with a prefix is malformed. A prefix adds no cycle
to the forwarding latency.

Flow control
------------

Flow control is credit-based in both directions and there is no ready signal.

On TX the controller grants credits as increments, with a header count and data in
16-byte units, per type (posted, non-posted, completion). A type may be marked infinite
for headers or data, and then the bridge does not count it. The bridge starts a TLP only
when it holds one header credit and the data credits for the whole TLP. The controller
returns no credits for a TLP sent with nullify. The bridge restores the credits it charged
for that TLP itself, when it sends the nullify.

On RX the bridge returns credits for its own buffers. After reset it returns none until the
initialization sweeps are done (see Resets, link down and containment). Then, once
``link_up`` is high, it returns the full amounts below, spread over as many cycles as the
field widths need.
Later it returns credits as its buffers free. The controller must never exceed what has
been returned.

.. list-table::
   :header-rows: 1

   * - Type
     - Header credits
     - Data credits
     - Covers
   * - Posted
     - 32
     - 256
     - the forwarded posted queue (FP) of the other port and the tracker's descriptor queue
   * - Non-posted
     - 32
     - 16
     - the non-posted queue (NP) of the other port and this port's local request queue
   * - Completion
     - 32
     - 256
     - the forwarded completion queue (FC) of the other port

A posted write returns its credits when it leaves FP, or at once when it is consumed or
dropped at ingress. A TLP of an unknown type is malformed and is counted against posted
credit. A tracked write returns its header credit only when it has left FP and
its descriptor has left the descriptor queue. While the tracker is out of bins,
descriptors stay queued and the chassis runs out of posted header credits, which is how
tracked writes are stalled. A forwarded read returns its header credit when it leaves NP
toward the other port. A request that the bridge answers itself returns its header credit
when its completion enters the local completion queue, and any data credits at once.

Forwarding and latency
----------------------

A posted write on an idle bridge with egress credit takes exactly 10 cycles from its first
beat on the RX pins to its first beat on the TX pins, in both builds and whether the
tracker hits or allocates. Forwarding is cut-through, so a TLP starts on TX while its later
beats are still arriving.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Work
   * - 0
     - RX framing
     - input register
   * - 1
     - RX framing
     - decode, checks known at the header, register BAR compare, epoch attribution
   * - 2 to 6
     - translation
     - window compares, window select, segment lookup, address add, header rewrite
   * - 7
     - egress queue
     - queue write with bypass to the head, register access
   * - 8
     - egress queue
     - arbitration and credit check
   * - 9
     - TX framing
     - output register

A completion takes the same path through the non-posted tracker instead of translation and
also enters its egress queue in cycle 7.

Payload length errors are found only at the last beat. Such a TLP has already started on
TX, so it leaves with nullify on its last beat. A TLP rejected at the header never enters a
queue.

Translation
-----------

Each side has eight windows of 4 KiB granularity. A window has a 64-bit base, an inclusive
64-bit limit, a 64-bit translated base and a control word with enable, tracked and
segmented bits. A memory request whose address lies in an enabled window is forwarded with
address = translated base + (address - base). When several windows match, the lowest
numbered one wins.

Window 0 can be put in segment mode. The window is then split into 32 segments of 2^S
bytes, where S is the segment shift in its control word. Segment ``i = (address - base) >>
S`` takes its translated base from entry ``i`` of the side's segment table, and the address
becomes entry base + ((address - base) mod 2^S). An index of 32 or more, or an invalid
entry, is a window miss.

The requester-ID table holds 32 entries of source ID and translated ID with a valid bit.
When the table is enabled, a request whose requester ID is in no valid entry is an
unsupported request, and a forwarded request carries its entry's translated ID. When the
table is disabled, a forwarded request carries the bridge's own ID on the egress side.

Each side also has a PASID table of 32 entries. An entry holds a valid bit, a source
requester ID and a source PASID as its key, a translated PASID and a guest number. The
requester ID is part of the key because a PASID is scoped per function. When the table is
enabled, a memory request with a PASID prefix looks up its original requester ID and its
PASID. On a hit it is forwarded with the entry's translated PASID, and on a miss it is an
unsupported request. When several valid entries match, the lowest numbered one wins, which
is a software error but well defined. A request without a prefix, and every request while
the table is disabled, does not look the table up. The table is only used by memory
requests. The guest number is used only on the chassis side, by the tracker (see Guests).

The forwarded header uses the 3-DW form when the translated address is below 4 GiB and
the 4-DW form otherwise. Fmt follows. Every other field is kept, except the requester ID,
and the tag of a non-posted request (see below).

Window registers are shadowed. Software writes the shadow set, and a write to the window's
control register (CTRL) commits the set. The commit takes effect between two TLPs, so every
TLP is translated wholly with the old or wholly with the new window.

A commit starts in a cycle ``S`` and governs every TLP whose first beat reaches the RX pins
in cycle ``S`` or later. Every earlier TLP is translated with the old window. A CTRL write
applied in cycle ``W`` starts its commit in ``S = W`` when no commit of that window is in
progress in ``W``, which is 7 cycles after the first beat of the CTRL write is on the RX
pins. A commit is in progress from the cycle after its CTRL write is applied to cycle
``S + 4``, and WSTATUS bit 0 reads 1 meanwhile. While it is in progress, every write to the
window is held, and a held CTRL write starts its own commit in cycle ``S + 5``, when the
commit before it has passed. A held write reaches the shadow in that cycle ``S + 5``. A
held CTRL write counts as applied in the cycle in which it is held, so WSTATUS bit 0 reads
1, and writes to the window are held, from the next cycle to cycle ``S + 4`` of its own
commit.

A read of a window register returns the shadow as it was at the start of the cycle in which
the read is applied. So it returns a write applied directly from the next cycle on, and a
held write from cycle ``S + 6`` on, ``S`` being the start of the commit that held it. For
example, a host CTRL write whose first beat is on H RX in cycle 100 is applied and starts
its commit in cycle 107. A read of that window from either side whose first beat is on its
RX pins in cycle 101 or later returns the new CTRL, and one in cycle 100 returns the old.
WSTATUS bit 0 reads 1 for reads whose first beat arrives in cycles 101 to 104 and 0 from
cycle 105 on. Every TLP whose first beat is on the RX pins in cycle 107 or later is
translated with the new window. A second CTRL write to that window applied in cycle 109 is
held and starts its commit in cycle 112. With it, WSTATUS bit 0 reads 1 for reads applied
in cycles 108 to 116 without a break.

The segment, requester-ID and PASID tables and their enables are written directly. A write
applied in cycle ``W`` governs every TLP whose first beat reaches the RX pins in cycle ``W``
or later, and a read applied in a later cycle returns it.

When window 0 is in segment mode and the segment is out of range or invalid, the request
is a window miss. Higher windows are not tried. A segment shift below 12 acts as 12 and one
above 40 as 40.

Forwarded headers have TD cleared. ECRC is not supported.

Only chassis windows can be tracked.

Ordering
--------

Each TX port has five queues. FP holds forwarded posted writes, LP the bridge's own posted
writes (log records, producer index, completion record, MSI-X), NP forwarded non-posted
requests, FC forwarded completions and LC the bridge's own completions (register read data,
UR and CA answers, timeout completions).

The bridge keeps these rules on each TX port.

* No non-posted request and no completion passes a posted write, forwarded or bridge-made,
  that entered the port's queues before it.
* No bridge-made posted write passes a forwarded posted write that entered before it.
* A timeout completion never passes a forwarded completion of the same request, nor a
  posted write that entered FP in or before the cycle in which its expiry was applied.
* Forwarded posted writes may pass blocked reads and completions, so neither side can
  deadlock the other.
* Non-posted requests and completions do not wait for each other.
* Within each queue, order is kept.

An interrupt or record caused by an ingress event (an MSI-X after a doorbell write, a log
record after a cut) enters LP only after every earlier posted write from that ingress port
toward the same TX port has entered FP.

The arbiter grants round robin among posted (FP and LP alternating), non-posted and
completions (FC and LC alternating). A head without enough credit is skipped, so a blocked
class never holds the port. Relaxed ordering and ID-based ordering attributes are carried
but not used to reorder.

Non-posted requests and completions
-----------------------------------

Each direction has a tracker of 256 tags. A forwarded read takes a tag when it leaves NP,
and waits at the head of NP while all tags are live. The forwarded request carries the
tracker tag (upper tag bits zero) and the translated requester ID. The tracker keeps the
original requester ID and 10-bit tag, traffic class, attributes, expected byte count and
lower address.

A completion arriving on the other port is matched by its tag. The completion must carry
the requester ID that the forwarded request carried, and its byte count and lower address
must continue the request in order, because the completer may split one read into several
completions and returns them in address order. A good completion is forwarded with the
original requester ID and tag and the bridge's own completer ID on the requester's side.
The tag is released by the completion that carries the last byte, or by any completion
with an error status, which is forwarded. A completion that fails a check is dropped and
logged and the tag stays live. A completion that is nullified or found short or long at its
last beat changes nothing in the tracker.

A completion with L payload dwords and lower address a covers 4L - (a mod 4) bytes. A
completion with Successful status continues its request when it carries data, its byte
count (0 meaning 4096) equals the bytes still owed, its lower address equals bits [6:0] of
the address of the next byte owed, and it covers fewer than four bytes beyond the last byte
owed. Otherwise it is a mismatch (ERR_CPL_MISMATCH). A completion with an error status is
checked on its tag and requester ID only. A completion with another requester ID, with tag
bits [9:8] set, or of a locked type (CplLk, CplDLk, which the bridge never asks for) is
unexpected whatever the state of its tag, also after an expiry. For example, a read of 3
dwords at address 0x1004 with first byte enables 0b1100 and last byte enables 0b0011 owes
8 bytes from 0x1006. A first completion with byte count 8, lower address 0x06 and one
payload dword carries 2 bytes, and the next one must have byte count 6 and lower address
0x08.

The completion timeout is programmable per direction with a prescaler and a limit in
ticks. A tag whose age reaches the limit expires, and the tracker sends a completion with
Completer Abort status and the remaining byte count to the requester. A completion that
arrives after its tag expired is late, it is dropped and logged.

At most one tag expires per cycle, and tags that are due together expire round-robin. A tag
is due while it is live, not between the first and last beat of a completion, and its age
is at least TMO_LIMIT (or a side is contained). In every cycle the tracker chooses the
candidate for the next cycle: the first due tag after the last candidate chosen, in the
cyclic order of the tracker tags 0 to 255, other than the current candidate. After a reset
the search starts at tag 0. The candidate expires in its cycle if it is still due and the
expiry has room. A candidate that is held back for room stays the candidate, so a tag that
is due in every cycle from cycle n on expires by cycle n + 256 + h, where h counts the
cycles in which the candidate was held back. Quarantined tags are freed in the same order
and are never held back.

The expiry has room when the requester's local request unit takes its timeout request.
That unit writes LC at most once a cycle, only while LC has room, and gives timeout
requests and the requests waiting in its own queue (register reads, UR and CA answers) the
write in turns. So while the requester's local request queue holds requests, a timeout
completion is written at most every second cycle, and while the requester's TX port sends
other TLPs, LC fills and the candidate is held back until LC drains. A timeout completion is
written into LC three cycles after its expiry is applied, so for an expiry applied in cycle
X it is on the requester's TX pins in cycle X + 6 when LC is empty and the port sends it at
once.

Error reporting never holds an expiry back. Each tracker reports its timeouts to the error
block on an input of their own, apart from the reports of its completion checks, so a
completer that sends a bad or unexpected completion in every cycle delays no timeout, and
every report of either kind is logged and counted.

The prescaler ticks every TMO_PRESCALE cycles and restarts after reset and after every
write to TMO_PRESCALE. A write applied in cycle N makes it tick in cycles N + P, N + 2P and
so on (P the new value, 0 counting as 1), and after reset it ticks in cycles P - 1, 2P - 1
and so on, counting cycles as in Resets, link down and containment. A tag's age counts
ticks from the cycle in which the tag goes live. That is two cycles after its request
leaves NP, the cycle in which the request's first beat is on the TX pins. For a tag that
expires alone, the expiry is applied three cycles after the tick that brings its age to
TMO_LIMIT. The boundary is stated at the RX port:

   A completion whose first beat is on the RX pins in cycle t is late if the expiry of its
   tag is applied in or before cycle t + 5, and is checked as usual otherwise.

For example, if the tick in cycle 1000 brings tag 17's age to the limit, the expiry is
applied in cycle 1003. A completion for tag 17 whose first beat is on the RX pins in cycle
997 can still complete the read, and one in cycle 998 is late. The Nikko-NTB non-posted
tracker notes, section Timeout, give the cases in which several tags expire together and
an expiry is held back for room in the timeout request queue.

A tag that was retired without its last byte is quarantined for one more timeout period
before it is reused, so a late completion is not taken as the answer to a newer request on
the same tag. The protection lasts only that long, so a completer must answer within two
timeout periods of the request. A completion later than that can be taken as the answer to
a newer request that reuses the tag.

A tag does not expire while a completion to it is between its first and last beat. The
expiry waits for the last beat and applies only if the completion was nullified or left the
tag live. A timeout completion never leaves before a completion of the same read that was
matched before the expiry.

Reads are forwarded unsplit, so both sides must run the same max payload size and the
egress side's max read request size must cover the ingress side's. A mismatch is reported
as a configuration error. A read larger than the egress side's max read request size gets a
UR completion. The read is judged by its Length field, not by its byte count. A write or
completion larger than the egress side's max payload size is dropped and logged, and the
request then times out.

Tag reuse
~~~~~~~~~

A tag is freed either by the completion that ends its read or by the end of its
quarantine, and the earliest reuse is fixed for each. Freed tags are handed out in the
order they were freed, so a tag comes back at the earliest cycle only when no other tag is
free and a read waits at the head of NP with credit. After reset the free list holds tags
0 to 255 in that order.

* Freed by a completion: when the last beat of the completion that releases the tag is on
  the RX pins in cycle e, the tag can be carried by a new request whose first beat is on the
  TX pins in cycle e + 9 or later. For example, a read whose one-beat completion arrives on
  C RX in cycle 500 frees its tag for a request that starts on C TX in cycle 509.
* Freed by the end of a quarantine: the quarantine age counts the ticks from the cycle in
  which the expiry is applied, that cycle included. A lone release is applied three cycles
  after the tick that brings the quarantine age to TMO_LIMIT, and releases that are due
  together are applied one per cycle, round-robin as for expiries, and are never held back.
  A tag released in cycle q can be carried by a new request whose first beat is on the TX
  pins in cycle q + 3 or later. For example, with TMO_PRESCALE at 100 and TMO_LIMIT at 4, a
  tag whose expiry is applied in cycle 1003 (after the tick of cycle 1000) counts the ticks
  of cycles 1100, 1200, 1300 and 1400, is released in cycle 1403 and can be on
  TX again from cycle 1406.
* With TMO_LIMIT at zero, a quarantine left by containment ends at once. The release is
  applied two cycles after the expiry, so the tag can be on TX from the expiry cycle + 5.

Register accesses
-----------------

Software on either side reaches the register file through its register BAR. A memory read
or write is a register access when ``cfg_mem_space_en`` of its side is set and its address
bits [63:16] equal those of ``cfg_reg_bar_base``. While ``cfg_mem_space_en`` is clear, such a
request is translated like any other memory request. Accesses are one dword, or two dwords
aligned to 8 bytes. Any other size or alignment is an error: a read gets a Completer Abort
completion and a write is dropped and logged. A poisoned register write is dropped and
logged as ERR_POISONED_P, and a register write found short or long at its last beat is
dropped and logged as ERR_MALFORMED. Neither is applied. A register write that is applied
is counted in none of the ingress counters, and a register read counts in LOCAL_CPL. A
register write that is dropped, for its size or alignment, poison or length, counts in
DROP_P of its side.

A register access is applied in cycle 7, the cycle in which a posted write from the same
port enters FP. So a register write takes effect no earlier than the data writes that came
before it, and a register read's completion is stamped behind them. For example, when the
chassis writes data to the host and then rings a host doorbell, a host read of the
doorbell register that sees the bit set is answered only after the data has reached the
host.

When both sides write one register in the same cycle, the host's write is applied first
and the chassis's second. The only exception is a doorbell bit, which stays set when a
ring and a clear meet in one cycle. No register has a read side effect. Read completions
wait in the local request queue until LC has room, so posted writes pass blocked register
reads.

Doorbells and MSI-X
-------------------

Each side has 32 doorbell bits, set by the peer's ring register and cleared by its own
write-1-to-clear, with a mask. Eight scratchpads per side can be read and written from
both sides. Each side has a 32-vector MSI-X table and pending-bit array in its own BAR.
Every interrupt source (each doorbell bit, epoch complete, overflow, pool full, cut
overrun, error and containment) has a programmable vector. A vector that is masked, or
whose function is masked or has MSI-X disabled, sets its pending bit instead and sends
when it becomes unmasked. Its message enters LP only while the vector can send, so a mask
also stops a message that was on its way but not yet in LP, and that message is sent on
unmask with the table entry as it is then. Triggers of one vector before its message is
sent coalesce. A message is a one-dword posted write of the vector's data to its address,
with the side's own ID as requester, queued in that side's LP.

A message carries the address and data that its vector's table entry holds in the cycle
before the message enters LP. So a table write applied in cycle W is carried by every
message of that vector that enters LP in cycle W + 2 or later. A message that entered LP in
cycle W + 1 or earlier leaves with the entry as it was before the write, however long it
then waits in LP, for example behind posted writes that lack credit. A message waits in
the MSI-X unit, and keeps taking up rewrites of its entry, only while LP has no room for
it. LP holds up to 32 TLPs and 128 beats on H TX, where a message also waits while a log
write is being written into LP, and 4 messages on C TX. For example, if the chassis rings a host
doorbell whose write is applied in cycle N, the host's message enters LP in cycle N + 5
when LP has room, and carries the entry as it was in cycle N + 4, so a rewrite of the
entry applied in cycle N + 3 or earlier is in the message and one applied in N + 4 is not.

An interrupt source sends a message only when its status goes from clear to set, so a
source that stays set sends one message however often its cause repeats. A cause that
meets software's clear of its status bit in the cycle in which the clear is applied sets
the bit anew, and that counts as going from clear to set, so software never clears a
status it will not hear about again. A guest or a
faulty peer that rings a set doorbell bit, or cuts a draining guest every cycle, raises one
message and no more until software clears the status. The statuses are these:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Source
     - Raised when
   * - doorbell bit
     - the bit is set and unmasked and was not both in the previous cycle, or a ring meets
       the owner's clear of the bit, so a ring of a set bit raises nothing, and unmasking a
       set bit raises one message
   * - overflow
     - the sticky overflow (TRK_OVF bit 0) of some guest goes from 0 to 1
   * - cut overrun
     - the sticky cut overrun (TRK_OVF bit 1) of some guest goes from 0 to 1
   * - pool full
     - the sticky pool-full status (TRK_OVF bit 4 of bank 0) goes from 0 to 1
   * - error
     - an unmasked error is reported on the side, and its ERR_STATUS bit was clear at the
       start of the cycle in which the report is applied, or is cleared in that cycle (the
       message then follows one cycle later)
   * - containment
     - the side enters containment
   * - epoch complete
     - a guest's completion record enters LP, once per epoch

On H TX the tracker's record writes and the MSI-X messages share LP. At a TLP boundary at
which both a record write and a message wait, LP takes the kind it did not take at the
last such boundary, so records and messages alternate while both wait, and a stream of
messages delays a drain by at most one message per record.

Dirty-page tracker
------------------

Guests
~~~~~~

The tracker keeps the dirty pages of up to eight guests apart (``GUESTS``, 8 in the shipped
builds). Each guest has its own epochs and cuts, its own log ring, producer index and
completion record, its own overflow and cut-overrun status and its own epoch interrupt.
Guest 0 uses the 1.0 tracker registers at 0x2000, and guest ``g`` has a bank of the same
layout at 0x2000 + 0x100 * ``g``. The bin pool is shared by all guests. Everything that
the subsections below say of an epoch, a cut, the ring or overflow holds for each guest on
its own, with the registers of that guest's bank, unless it names a shared register.

The guest of a chassis write is the guest of its PASID table entry when the write carries
a PASID prefix and the chassis PASID table is enabled (see Translation), and otherwise the
guest field of its window's CTRL. A write is tracked when TRK_CTRL bit 0 (the master
enable), the tracked bit of its window and the own enable of its guest (GUEST_EN bit
``g``) are all set. After reset only guest 0's own enable is set, so software that uses
only guest 0 sees release 1.0's tracker.

Each TLP arriving on the chassis port takes a snapshot of every guest's parity and own
enable in cycle 1, the decode cycle of its first beat, and a tracked write uses its guest's
bits of that snapshot. So every cut and every own-enable change falls at exactly one TLP
boundary in ingress order. The master enable keeps its 1.0 timing (see Details settled for
verification).

A cut names a set of guests, and all of them cut in the same cycle. A write of 1 to bit 0
of a guest's CUT register cuts that guest, and a write to GUEST_CUT cuts every guest whose
bit is set. A timer cut cuts the guests set in TIMER_GUESTS, which reads 0x01 after reset.
A cut of a guest that is still draining is refused for that guest alone. It sets that
guest's sticky cut overrun, and the other guests of
the set cut as usual.

Clearing a guest's own enable cuts that guest in the same cycle, so its last epoch drains
and its bins return to the pool. If the guest is draining, the clear is refused like a cut
(the enable stays set and the guest's cut overrun is set). Setting an own enable makes the
guest's writes tracked from the next TLP boundary on, in the epoch that the clear's cut
opened, and is not a cut. A clear and a cut of the same guest in one cycle are one cut.
Clearing the master enable causes no cut and is never refused.

When both sides write GUEST_EN in the same cycle, the chassis's value is the one written.
The host's value has no effect of its own, so it neither sets a bit nor cuts a guest. A bit
that the chassis's value clears cuts its guest, or is refused while the guest drains, as a
clear from one side would. The register then reads the chassis's value, with every bit
whose clear was refused still set. For example, with GUEST_EN at 0x09, a host write of
0x01 and a chassis write of 0x09 in one cycle leave 0x09 and cut no guest, while a host
write of 0x09 and a chassis write of 0x01 cut guest 3 and leave 0x01, or leave 0x09 and
set guest 3's cut overrun if guest 3 drains.

A cut does not depend on the own enable. A guest whose own enable is clear is cut like any
other, by its CUT register, by GUEST_CUT or by the timer, and its cut is refused only
while it drains. Its closing epoch holds no tracked write, because the guest was disabled
from reset or the clear was itself a cut and closed the last epoch that could hold one. So
the drain writes no record, but it still writes the producer index (RING_PROD, unchanged),
then the completion record and then raises the guest's epoch interrupt, as for any epoch.
The completion record carries the overflow flag only when overflow was declared for that
epoch, which for a guest without writes happens only by a host containment. EPOCH and
EPOCHS_CNT count the epoch.

The log ring base, PIDX_ADDR and CREC_ADDR that an epoch's log writes use are the values of
the guest's registers in the cycle of its cut. A write to them applied in that cycle or
later, during the drain included, is read back from the next cycle on but is used first by
the epoch that the guest's next cut closes. So every record, the producer index and the
completion record of one epoch go to the addresses that were set when it was cut.

Guests drain at the same time and complete in any order. A guest completes when its old
epoch's writes have all reached the bitmaps or been discarded, every bin it owns has been
drained for that epoch, no drain work of that guest is in flight, and every TLP decoded at
or before its cut has passed the FP write. It then writes its producer index, its
completion record and its epoch interrupt, in that order, behind its own records. Records
of two guests never share a TLP. The completion record carries the guest number in its
flags dword.

Epochs and cuts
~~~~~~~~~~~~~~~

The tracker counts epochs. Each TLP arriving on the chassis port is given the current
epoch's parity in cycle 1, the decode cycle of its first beat. A cut fires either when a
write to the CUT register is applied, or in the cycle in which the 64-bit cycle timer
equals the compare value (when compare cuts are enabled). A cut takes effect at the end of
the cycle in which it fires. So a TLP whose first beat is decoded in the firing cycle or
earlier belongs to epoch N, and every later one to N+1. Because at most one TLP starts per
cycle, the cut falls at exactly one TLP boundary. The cut time recorded for epoch N is the
timer value in the firing cycle. When CUT_PERIOD is nonzero the compare value advances by
that many cycles after each timer cut.

EPOCH reads 0 after reset and counts the cuts that were taken. A record carries bits [7:0]
of its epoch number and the completion record the whole 32-bit number.

A register cut fires in the cycle in which its CUT, GUEST_CUT or GUEST_EN write is
applied, 7 cycles after the write's first beat is on the RX pins of either port. So for a
cut write whose first beat is on the RX pins in cycle ``R``, a TLP whose first beat is on
C RX in cycle ``R + 6`` or earlier belongs to the closing epoch, and one in ``R + 7`` or
later to the new epoch. A read of EPOCH whose first beat is on the RX pins in cycle
``R + 1`` or later returns the new number.

A cut that fires while the previous epoch of its guest is still being drained is refused.
It sets the sticky cut-overrun status (TRK_OVF bit 1), which raises the cut-overrun
interrupt if it was clear, and the epoch goes on. Let ``E`` be the cycle in which the guest's completion record
enters LP. The drain lasts from the cycle after the cut to cycle ``E + 1``, and TRK_STATUS
bit 1 and the guest's bit of GUEST_DRAINING read 1 meanwhile. So a cut of that guest that
fires in cycle ``E + 1`` or earlier is refused, and one that fires in ``E + 2`` or later is
taken. EPOCHS_CNT counts the epoch at the same point, so a read applied in cycle ``E + 2``
or later sees the drain over and the epoch counted, and one applied in ``E + 1`` sees
neither. The epoch interrupt is raised after that, so its message leaves H TX after the
completion record.

The completion record is one beat, and it is on the H TX pins in cycle ``T = E + 3`` when
it waits for nothing in LP, as when H TX has had posted credit and has carried only the
guest's own log writes since its cut. Otherwise ``T`` is later. So a cut that fires in
cycle ``T - 1`` or later is always taken, and when the record waits for nothing, one that
fires in ``T - 2`` or earlier is refused. For a register cut this means that a write whose
first beat is on the RX pins in cycle ``T - 8`` or later is taken and one in ``T - 9`` or
earlier is refused. For example, if guest 7's completion record is on H TX in cycle 5000
after a drain with no other host traffic, a host GUEST_CUT write of 0x80 whose first beat
is on H RX in cycle 4992 cuts guest 7 in cycle 4999, and the same write in cycle 4991 is
refused and sets guest 7's cut overrun. The rule is the same for every guest.

What is recorded
~~~~~~~~~~~~~~~~

A posted write is recorded when it arrives on the chassis port, is tracked (see Guests),
has nonzero byte enables, is not poisoned, is forwarded and is good at
its last beat. It dirties exactly one 4 KiB page, because a TLP never crosses 4 KiB. The
page is named by the translated host address, and the record also carries the window
number. So a window that is reprogrammed within an epoch still yields records that name
the host pages that were written.

Every recorded write of epoch N appears in epoch N's log and in no other, and no unwritten
page is reported. The only exception is a declared overflow.

Log ring and records
~~~~~~~~~~~~~~~~~~~~

After a cut the tracker writes the closing epoch's dirty pages into the log ring, a
circular buffer of 16-byte slots in host memory at RING_BASE with RING_SIZE slots. The
producer index RING_PROD and the consumer index RING_CONS count slots. The ring is full
when producer + 1 equals consumer modulo the size, so it holds RING_SIZE - 1 slots.

Pages are grouped by 2 MiB region. For each region with dirty pages the tracker writes a
short record for each nonzero 64-bit word of the region's 512-bit page bitmap when fewer
than five words are nonzero, and one full record otherwise. Records are little-endian,
slot bits [7:0] at the lowest address.

.. list-table:: Short record, one slot
   :header-rows: 1

   * - Bits
     - Field
   * - [1:0]
     - type, 1
   * - [4:2]
     - word index ``w``
   * - [7:5]
     - window
   * - [15:8]
     - epoch number bits [7:0]
   * - [58:16]
     - region, translated address bits [63:21]
   * - [63:59]
     - zero
   * - [127:64]
     - bitmap word, bit ``i`` is page ``64*w + i`` of the region

.. list-table:: Full record, five slots
   :header-rows: 1

   * - Slot
     - Content
   * - 0
     - type 2 in bits [1:0], window in [7:5], epoch bits [7:0] in [15:8], region in [58:16],
       zero elsewhere
   * - 1 to 4
     - the 512-bit page bitmap, word 0 in slot 1 bits [63:0], word 1 in slot 1 bits
       [127:64], and so on

Page ``p`` of region ``r`` is the host page at address ``(r << 21) + (p << 12)``.

A region can appear in more than one record of one epoch, for example when a write lands in
a bin while the drain is reading it, and the drain comes back for the new bit. The epoch's
dirty pages are the union of its records, and software must merge them.

Records are packed into posted writes of up to the host side's max payload size, split at
the ring end and at 4 KiB boundaries. When the epoch's records are written the tracker
writes the producer index (one dword at PIDX_ADDR), then the completion record (one 32-byte
write at CREC_ADDR), then raises the epoch interrupt. All of these enter H TX's LP queue
behind every data write of the epoch, and carry ``h_cfg_bdf`` as requester ID. RING_PROD
advances as each record write enters LP, so it can run ahead of the producer index in host
memory, which is written once per epoch.

.. list-table:: Completion record
   :header-rows: 1

   * - Dword
     - Content
   * - 0
     - epoch number
   * - 1
     - flags, bit 0 overflow, bits [10:8] guest, other bits zero
   * - 2, 3
     - cut time, low dword first
   * - 4
     - producer index after the epoch's records
   * - 5 to 7
     - zero

Bins and stalls
~~~~~~~~~~~~~~~

Dirty pages are kept in a pool of 256 bins, each holding the bitmaps of one region for the
two epoch parities. A bin is taken by the first write to a region and freed when both of
its halves have been drained. When no bin is free, tracked writes wait in the descriptor
queue, the chassis runs out of posted credits, and ingress stalls until the drain frees a
bin. When this starts the sticky pool-full status (TRK_OVF bit 4) is set, which raises the
pool-full interrupt if it was clear, and TRK_STATUS bit 3 reads 1 while a write waits for a
bin. If STALL_LIMIT is nonzero and a write waits longer,
overflow is declared for the write's guest and the write is discarded. While a guest's
sticky overflow is set, a write of that guest that finds no bin is discarded at once
instead of waiting. A discarded write is forwarded as usual, but its page is not recorded,
and it is counted in its guest's DISCARD_CNT. Pool full is one status for the shared pool,
in bank 0 only.

A write to a region without a bin can also wait while bins are free. The bin map keeps
each region's key in one of four rows, one per sub-table, that the key hashes to, or else in
one of eight stash entries. When all four rows and the stash hold other keys, the write
waits as for a full pool (TRK_STATUS bit 3, the pool-full interrupt, STALL_LIMIT and the
sticky overflow apply alike) until a bin of one of those keys is freed. With 200 regions
this is rare, and it grows likely as the pool nears 256 bins.

The key of a write is 49 bits: the guest in bits [48:46], the window in bits [45:43] and
the translated address bits [63:21] in bits [42:0]. Bit b of the row in sub-table t is the
parity of the key bits that bit b of the value in the table below selects (bit 0 of the
key is bit 0 of the value). An allocation takes the first empty row in sub-table order 0
to 3, else the lowest empty stash entry, and a freed bin empties its key's row or stash
entry. So a model that replays allocations and frees in order knows exactly which keys
fill a given key's rows.

.. list-table:: Row hashes of the bin map (hexadecimal, 49 bits)
   :header-rows: 1
   :widths: 8 23 23 23 23

   * - Row bit
     - Sub-table 0
     - Sub-table 1
     - Sub-table 2
     - Sub-table 3
   * - 0
     - ``1_6A5B_3C91_D7E4``
     - ``0_DA7F_C2E5_3B90``
     - ``1_A5D8_41F3_6A9C``
     - ``1_FD3C_8F61_4A27``
   * - 1
     - ``0_DF08_6B2D_94C3``
     - ``1_B359_0E8C_D74A``
     - ``0_5B2E_976A_C035``
     - ``1_4A86_D3B9_72E4``
   * - 2
     - ``1_BC7E_A015_6F29``
     - ``1_4CE6_9B41_A58F``
     - ``0_FA60_C5D9_1EA7``
     - ``0_AE5A_0B7C_E819``
   * - 3
     - ``0_4B93_F4C6_2E35``
     - ``1_EF1B_D673_08C4``
     - ``1_4E9D_3A27_F458``
     - ``1_9395_E64F_03BA``
   * - 4
     - ``1_ED61_58B7_A3F0``
     - ``0_5690_2AFD_E57B``
     - ``0_B1F5_6C08_B2AD``
     - ``1_34E1_7A28_D6C5``
   * - 5
     - ``0_95CA_E932_0D8B``
     - ``1_38A4_E15C_97D2``
     - ``1_DC4B_F093_5D6E``
     - ``0_CF70_29D5_B84E``
   * - 6
     - ``1_3E24_7D9F_C156``
     - ``0_8753_B8A6_4CE1``
     - ``1_2687_1E4A_C9F3``
     - ``0_6B0F_C4E3_6571``

A bin belongs to one guest while it is allocated, and a region written by two guests uses
two bins. The pool can be full of another guest's bins of the epoch being recorded, which
no drain frees until that guest is cut. So when a draining guest still has a write of its
old epoch on its way, the drain has nothing left to read or free, and a write waits for a
bin, the waiting write is discarded with overflow for its own guest and epoch, as at the
stall limit. The waiting write is usually the draining guest's own, but it can be another
guest's write that the draining guest's write queues behind. The discard follows within a
few cycles of the condition, and the next waiting write is judged the same way. With guest 0 alone
this never happens, because then every allocated bin holds only the closing epoch's data.

Overflow
~~~~~~~~

Overflow tells the hypervisor to treat every tracked window as wholly dirty for the epoch.
It is declared when a record does not fit in the ring (the remaining records of that epoch
are dropped and their bits still cleared), when a write is discarded at the stall limit,
while the guest's sticky overflow is set and a write finds no bin, when a draining guest's
write is discarded as above, and when the host side enters containment. Host containment
declares it for the epoch being recorded of every guest and, for every guest whose epoch
is draining when the containment begins, for that epoch too. The flush drops the record
writes that wait in LP, but the producer index written after it still counts their slots,
which hold stale data. So the completion record of the draining epoch carries the overflow
flag, and software reads none of that epoch's records. Every slot that a kept record write
of that epoch fills holds that epoch's record data, so whatever lands names only pages
written in that epoch. But the slots of the dropped writes keep what they held before
(records of an earlier epoch, for example), and a kept write can begin inside a full
record whose first slots were dropped, so the slots under that producer index cannot be
parsed as records. Overflow is kept twice. The sticky status bit (TRK_OVF bit 0) stays set
until software clears it. A per-parity bit (TRK_OVF bit 2 or 3) records that the epoch
lost something, is reported in that epoch's completion record and is cleared only by
writing that record. So a write discarded after software cleared the sticky status is
still declared in its own epoch's record.

Counters
~~~~~~~~

Each guest counts in its own bank. RECORDS_CNT counts one for each short or full record
when the log writer takes it into the ring, that is when its slots are reserved. A record
dropped because the ring is full is not counted, and one that a host containment's flush
drops later is. EPOCHS_CNT counts one for each epoch whose completion record enters LP,
also when the flush drops that record later, and so it counts epochs, not interrupts.
DISCARD_CNT counts one for each tracked write of the guest that is discarded, at the stall
limit, for finding no bin while the guest's sticky overflow is set, or because a draining
guest's drain would otherwise wait for it (see Bins and stalls). A write dropped while the
master enable is clear is not counted.

A read applied in cycle ``N`` sees every count made in cycle ``N - 1`` or earlier, and a
write that clears a counter in the cycle of a count leaves the count of that cycle. The
records and discards of an epoch's writes are all counted before its completion record
enters LP, and the epoch itself in cycle ``E + 1`` (see Epochs and cuts). So a read
applied in or after the cycle in which a guest's completion record is on H TX counts every
record and discard of that epoch and of the earlier ones, and that epoch itself. Records
of one epoch are taken over its drain, and a record is counted at least 5 cycles before
the first beat of the TLP that carries it is on H TX.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Action
     - Error type
     - Severity
   * - posted request misses every window
     - dropped
     - ERR_UR_WIN_MISS
     - non-fatal
   * - non-posted request misses every window
     - UR completion
     - ERR_UR_WIN_MISS
     - non-fatal
   * - requester ID not in the enabled table
     - posted dropped, non-posted UR completion
     - ERR_UR_RID
     - non-fatal
   * - memory request with a PASID prefix whose requester ID and PASID are in no valid
       entry of the enabled PASID table
     - posted dropped, non-posted UR completion
     - ERR_UR_PASID
     - non-fatal
   * - TLP with a prefix that is not a PASID prefix
     - posted dropped, non-posted UR completion
     - ERR_UR_PREFIX
     - non-fatal
   * - malformed TLP (length, byte enables, 4 KiB crossing, max payload, unknown type)
     - dropped, or nullified when found at the last beat
     - ERR_MALFORMED
     - fatal
   * - poisoned posted request (memory write or message with data)
     - dropped, not tracked
     - ERR_POISONED_P
     - non-fatal
   * - poisoned completion
     - forwarded with EP
     - ERR_POISONED_CPL
     - non-fatal
   * - I/O, configuration, locked and atomic requests
     - UR completion
     - ERR_UNSUP_TYPE
     - non-fatal
   * - message
     - consumed and counted
     - none
     -
   * - register access of unsupported size or alignment
     - read CA completion, write dropped
     - ERR_REG_ACCESS
     - non-fatal
   * - completion with error status
     - forwarded, tag released
     - ERR_CPL_STATUS
     - correctable
   * - unexpected completion (tag not live, wrong requester ID)
     - dropped
     - ERR_CPL_UNEXPECTED
     - correctable
   * - completion that does not continue its request
     - dropped, tag stays live
     - ERR_CPL_MISMATCH
     - correctable
   * - late completion
     - dropped
     - ERR_CPL_LATE
     - correctable
   * - completion timeout
     - CA completion to the requester
     - ERR_CPL_TIMEOUT
     - non-fatal
   * - write or completion over the egress max payload size, read over its max read request size
     - write and completion dropped, read UR completion
     - ERR_OVERSIZE
     - fatal
   * - request toward a contained side
     - posted dropped, non-posted UR completion
     - ERR_CONTAINED_DROP
     - correctable
   * - request toward a side whose bus master enable is clear
     - posted dropped, non-posted UR completion
     - ERR_BME_DROP
     - correctable
   * - max payload or max read request sizes of the two sides mismatched
     - status, reported with a zero header, pulse and interrupt on both sides
     - ERR_CFG_MISMATCH
     - correctable
   * - link down of a side
     - that side enters containment, reported on that side with a zero header
     - ERR_LINK_DOWN
     - none

Every error type has a status bit, a mask bit and a counter. The header of the first
unmasked error is logged with its type and side until software clears the log, and so is
its prefix dword when the TLP carried one. An error found at RX framing or translation logs
the prefix as it arrived, and a forwarded TLP that the egress side drops logs the prefix it
was to be sent with. The error
pulse goes to the controller of the side on which the offending TLP arrived. A timeout is
reported on the side of the requester, which receives the CA completion. The
configuration mismatch concerns both sides, so its one report pulses both controllers and
raises the error interrupt of both sides, each through that side's own MSI-X vector, and
is counted once and logged with the host side. A masked type
is counted but raises no pulse and no interrupt. An unmasked error whose ERR_STATUS bit was
clear at the start of the cycle raises the error interrupt (IRQ_ERROR) of the side it is
reported on, and a side that enters containment raises its containment interrupt
(IRQ_CONTAIN) once. The Nikko-NTB register
reference, section Errors and containment, gives the order in which simultaneous reports
are logged.

Resets, link down and containment
---------------------------------

The global reset clears all control state. RAM contents are not reset, and every RAM bit
is written before it is read, by traffic or by an initialization sweep. After every global
reset the dirty-page tracker clears its 256 bins and each non-posted tracker fills its free
list with its 256 tags, one per cycle, and no RX credit is returned until these sweeps are
done. Counting the first cycle in which ``rst_n`` is sampled high as cycle 0, the sweeps run
in cycles 0 to 255, and the first RX credits of a port are on its credit outputs in cycle
257, or in the cycle after its ``link_up`` rises if that is later. Both builds wait the same
time. So the first TLP that the controller can send finds the sweeps done, and a tracked
write is recorded from the first one on. During reset no RX credit is returned and TX is
idle, so no port accepts a transfer while the logic behind it is in reset. The first
access after reset is served normally once ``link_up`` is high and credits have been
returned.

Link down on one port is a reset of that side only. Every RX beat that is on the pins in a
cycle with ``link_up`` high is taken, so a TLP whose last beat arrived in the last cycle
before the link fell is complete. A TLP still in progress is closed with a bad beat in
place of its first missing beat, so a TLP already cut through to the other port leaves
with nullify rather than without its end, and a tracked write is not recorded. On TX, a TLP
on the pins when the link falls is lost, and so is one granted in the last cycle with the
link up, which reaches TX framing only after the link has fallen. A read lost this way is
answered by the containment that the link drop starts (see below). The
port's RX framing and TX credit state are reset. The occupancy of every buffer is kept.
When the link comes back the controller grants its TX credits again and the bridge
returns RX credits only for the space that is free. Entries accepted before the link went
down return theirs as they leave.

Link down also puts that side in containment. Software can enter and leave containment
through the CONTAIN register, and a fatal error of a side enters it when enabled. A CONTAIN
write of 1 applied in cycle W puts the side in containment in cycle W + 1, and every TLP
whose first beat is on its RX pins in cycle W or later is handled as arriving from a
contained side. While a side is contained, its own register BAR accesses are still
served, with their completions, as long as its link is up. Everything else that arrives
from it is dropped with its credits returned. Requests toward it are dropped if posted and
answered with UR if non-posted. A request toward the side whose first beat is on the RX
pins in cycle C - 6 or later, C being the first contained cycle, is refused as toward a
contained side. An earlier one is queued and counts as forwarded, and is then sent or
flushed as described below. So with a CONTAIN write applied in cycle W, requests toward
the side are refused from cycle W - 5 on. Containment of the host side also declares
tracker overflow (see Dirty-page tracker, Overflow).

Containment also flushes what already waits toward the contained side. Its queued posted
writes, the bridge's own included, are dropped, queued reads are answered with UR to their
requester, and queued completions are dropped. Every flushed TLP returns its RX credits as
if it had left, and every dropped forwarded write and refused read is reported as
ERR_CONTAINED_DROP on the side it came from. A TLP already started on the contained
side's TX port is sent to its end. What the bridge makes for the contained side after
containment began is kept: its MSI-X messages (among them IRQ_CONTAIN) leave once the link
is up, and its completions, such as register read data, leave while the link is up and are
dropped while it is down.

Every live tag of a read toward the contained side is retired without waiting for its
timeout, by the expiry rule above (one per cycle, held back while the requester's local
request unit gives its write to a queued request or LC has no room), with a Completer Abort completion
for the remaining byte count to the requester, and is quarantined as for a timeout (it is reported and counted as one).
These tags are due from the cycle in which containment takes effect, so the first
retirement is applied in the cycle after it unless held back, and a completion that arrived
just before decides by the late boundary above. For example, with one read live toward
the chassis and nothing held back, a CONTAIN write applied in cycle W retires its tag in
W + 2. Its one-beat completion is forwarded if it is on C RX in cycle W - 4 or earlier, is
late (the read gets a CA) in W - 3 to W - 1, and arrives from a contained side from W on.
Every live tag of a read that the contained side made is quarantined without an answer.
Reads that the contained side made and that wait, in the other port's NP queue or in its
own local request queue when containment begins, are dropped with their credits returned
and get no answer. So a read queued before a link drop is never answered after the link
returns, when a new read may carry its tag. Each read dropped from the other port's NP
queue is reported as ERR_CONTAINED_DROP on the contained side. With TMO_LIMIT at zero a
quarantine ends at once.

A CONTAIN write of 0 leaves containment only when the side has been contained for at
least 15 cycles and its flush is complete, that is when nothing that the flush drops or
refuses is left toward it, none of its reads wait in the other port's NP queue or in its
local request queue, and no tag is live in either tracker. Until then the exit waits and
CONTAIN reads 1. A write of 1 or a new entry cancels a waiting exit, so software that leaves
containment polls CONTAIN.

The exit mostly waits for the trackers. Let C be the cycle in which containment takes
effect and n the larger of the two trackers' counts of tags that are live in C or were
taken before it. No read takes a tag while a side is contained. Each tracker retires its
tags one per cycle from cycle C + 1, so the last is retired in a cycle R no later than C +
n + h + 2, where h counts the cycles in which an expiry of that tracker was held back or a
completion to one of its live tags was between its first and last beat. The tracker of the
contained side's own reads retires quietly and is never held back. The tracker of reads
toward the contained side is held back only in a cycle in which the requester's local
request unit takes no timeout request, because its LC write goes to a queued request or
because LC is full while the requester's TX port sends other TLPs, drops reads of the
contained side that wait in its NP queue (each drop takes an arbiter turn as a TLP would),
lacks completion credit or holds LC behind earlier posted writes. While that port sends and
drops nothing else, has completion credit and no request is queued, no expiry is held back.
Once the rest of the flush is complete, a CONTAIN write of 0 applied in cycle W takes
effect (the bit reads 0) in cycle max(W + 1, C + 16, R + 3) at the latest. For example,
with all 256 tags toward the chassis live, an idle H TX port with completion credit, no
chassis read waiting in it and no request queued on the host side, a chassis exit written
in cycle C + 20 takes effect by cycle C + 261. If 240 chassis reads wait in H TX's NP queue
instead, the drops and the timeout completions take turns, and the exit can take about
twice as long.

Details settled for verification
--------------------------------

These points follow from the rules above but are stated here because a model has to pick
one outcome.

* Byte enables follow the PCIe rules. They must be contiguous, except in one-dword requests
  and in two-dword requests aligned to 8 bytes. Byte enables are checked on memory requests
  only (locked reads included), so an I/O or configuration request of Length 1 is answered
  with UR (ERR_UNSUP_TYPE) whatever its byte enables.
* Length follows the PCIe rules for the types the bridge refuses, too. An I/O or
  configuration request with a Length other than 1, a FetchAdd or Swap with a Length other
  than 1 or 2, and a CAS with a Length other than 2, 4 or 8 are malformed and are dropped
  without an answer.
* A request that is malformed at its header is dropped without an answer, also when it is
  non-posted.
* A TLP is reported under one error type. The checks made at the header come first, in this
  order: the arriving side contained (not for a register access), malformed, poisoned posted
  request, oversize toward the egress side (not for a register access). A request that
  passes them is refused for the first that applies of: a prefix that is not a PASID
  prefix, an I/O, configuration, locked or atomic type, a register access of unsupported
  size or alignment, the egress side contained, the egress side's bus master enable clear,
  a window miss, a requester ID missing from the enabled table, and a PASID missing from
  the enabled PASID table. A completion with any prefix is malformed. A posted TLP refused
  for its prefix, a message included, counts in DROP_P.
* A UR or CA answer counts in both DROP_NP and LOCAL_CPL of the requester's side. Timeout
  completions count in neither. A TLP that arrives from a contained side is counted as
  dropped and reported as ERR_CONTAINED_DROP on that side.
* The ingress counters count a TLP once, when the decision on it is taken at its first
  beat. A write or completion that is later nullified for its length counts as forwarded,
  and so does one that a containment flush drops later.
* The header logged with ERR_CPL_TIMEOUT is the header of the CA completion that the
  timeout produces.
* A tick of the completion timeout prescaler in the cycle in which a tag goes live counts
  toward its age.
* A TMO_LIMIT write applies to the tags already live or quarantined, with the ages they
  have. Written to zero, it stops every timeout and ends every quarantine, one tag per
  cycle as above. A TMO_PRESCALE write restarts the prescaler and keeps the ages.
* A TRK_CTRL write takes effect within 12 cycles of the cycle it is applied, so writes that
  arrive that close to it may be recorded or not.
* A TIMER_LOAD_HI, CMP_LO, CMP_HI, TIMER_CTRL or CUT_PERIOD write applied in cycle N acts on
  the cut timer from cycle N + 2 on. The timer holds a loaded value in cycle N + 2, and a
  written compare value can fire a cut in cycle N + 2 at the earliest. A read of CMP_LO or
  CMP_HI returns the written value from cycle N + 1. A RING_SIZE write applied in cycle N
  governs the log writer from cycle N + 2.
* TX credits granted on the credit inputs in cycle N can pay for a TLP whose first beat is on
  the TX pins in cycle N + 3 (header credits) and N + 4 (data credits) at the earliest. The
  credits restored for a nullified TLP can pay for a TLP whose first beat is on the TX pins
  three cycles after the nullified TLP's last beat.
* A TLP toward a side that enters containment may still start on that side's TX port up to
  3 cycles after the containment takes effect, and is then sent whole.
* Flushed completions and flushed bridge-made writes are not reported. Flushed bridge-made
  writes are counted instead, per side, in LOG_DROP (the log writer's writes) and MSIX_DROP
  (MSI-X messages), one count per TLP, as the flush drops them. The order in which
  retired tags are answered follows the expiry rule, at most one per cycle.
* A message answers the oldest trigger of its vector, and later triggers before it is sent
  may coalesce into it.
* An MSI-X message enters LP only in a cycle in which its vector can send. A VCTRL write
  applied in cycle N counts from cycle N + 1, and a change of ``msix_en`` or
  ``msix_fn_mask`` on the pins in cycle N counts from cycle N + 2. A message that entered
  LP before the mask counts is sent with the entry it was built from. The message of a
  doorbell ring applied in cycle N enters LP in cycle N + 5 at the earliest, so a mask
  applied in cycle N + 4 or earlier always stops it. A message reaches the TX pins 3 cycles
  or more after it enters LP. Its address and data are those of its entry in the cycle
  before it enters LP (see Doorbells and MSI-X).

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - both sides write one register in the same cycle
     - host's write first, chassis's second, so the chassis's bytes win
   * - one side reads a register in the cycle the other writes it
     - the read returns the value before the write
   * - a register write, then a read of it from either side in a later cycle
     - the read returns the written value
   * - a doorbell ring and a clear of the same bit in one cycle
     - the bit stays set
   * - a doorbell ring and a read of that DB_STATUS in one cycle
     - the read returns the value before the ring
   * - a doorbell ring, then a read of DB_STATUS that sees the bit
     - the read's completion reaches the owner after every posted write that arrived from
       the ringing side before the ring
   * - a segment or requester-ID table write while requests that use the entry are in
       flight
     - a request whose first beat is on the RX pins in the cycle the write is applied or
       later uses the new entry, every earlier one the old
   * - a PASID table entry or enable written while requests that use it are in flight
     - a request whose first beat is on the RX pins in the cycle the write is applied or
       later uses the new entry, every earlier one the old
   * - an untagged request and one tagged with PASID 0, in either order
     - each leaves with its own prefix state, the first without a prefix and the second
       with PASID 0
   * - a window commit while writes to that window are in flight
     - each TLP is translated wholly with the old or wholly with the new window, in
       arrival order at the first translation stage
   * - a shadow write to a window whose commit is in progress, or from the chassis in the
       cycle of a host CTRL write to the same window
     - held until the commit has passed, then applied in cycle S + 5 of the commit that
       started in S. A read of the register returns the held value from cycle S + 6 on
       and the value before it until then
   * - a read of a window register in the cycles after a CTRL write to it
     - a read applied in a later cycle returns the new shadow, and WSTATUS bit 0 reads 1
       up to cycle S + 4 of the commit. The translation uses the new window for every TLP
       whose first beat is on the RX pins in cycle S or later
   * - a CTRL write to a window whose commit is in progress, or from the chassis in the
       cycle of a host CTRL write to the same window
     - held, and committed after the first commit, so the two commits take effect in that
       order
   * - an MSI-X table write while a message of that vector is pending or in LP
     - the message carries the entry held in the cycle before it entered LP
   * - a cut in the same cycle as a tracked write's decode
     - the write belongs to the closing epoch
   * - a cut while writes of the closing epoch are still on their way to the bitmaps
     - they are recorded in the closing epoch, and its drain waits for them
   * - a register cut and a timer cut in the same cycle
     - one cut
   * - a cut while the previous epoch drains
     - refused, sticky cut overrun
   * - a cut near the end of a drain whose completion record enters LP in cycle E
     - refused if it fires in cycle E + 1 or earlier, taken from cycle E + 2 on, which is
       the cycle before the record is on H TX when it waits for nothing in LP
   * - a cut of a guest whose own enable is clear
     - taken as any cut. The empty epoch drains without records, writes the unchanged
       producer index and the completion record, raises the epoch interrupt and counts in
       EPOCH and EPOCHS_CNT
   * - GUEST_EN written by both sides in one cycle with different values
     - the chassis's value is written and the host's has no effect. A bit that the
       chassis's value clears cuts its guest, or is refused and stays set while the guest
       drains
   * - RING_BASE, PIDX_ADDR or CREC_ADDR of a guest written while the guest drains
     - read back at once. The draining epoch keeps the values of its cut, and the new
       values apply from the epoch that the next cut closes
   * - several epochs of a guest answered by one epoch interrupt message
     - EPOCHS_CNT counts every epoch
   * - a write that clears a tracker counter in the cycle of a count
     - the counter keeps the count of that cycle
   * - a cut of several guests, one of which is draining
     - the draining guest's cut is refused and sets its cut overrun, the others cut
   * - a cut of one guest in the same cycle as another guest's write that allocates a bin
     - the write belongs to its own guest's current epoch, unchanged by the cut
   * - an own-enable clear of a draining guest
     - refused, the enable stays set and the guest's cut overrun is set
   * - a bin freed by one guest's drain while another guest waits for a bin
     - the bin goes to the waiting write, with both halves empty, under its new owner
   * - two completions to one tag in consecutive cycles
     - checked in arrival order, the second against the state left by the first
   * - a completion and the expiry of its tag near the same cycle
     - late if the expiry is applied in or before cycle t + 5, t being the cycle of the
       completion's first beat on the RX pins (see Non-posted requests and completions)
   * - two reads from one requester with the same tag outstanding at once
     - not allowed to the requester by PCIe. Each read still takes its own tracker tag and
       ends with one answer, but the requester cannot tell the answers apart
   * - all 256 tags live
     - the next read waits at the head of NP, posted writes and completions keep flowing
   * - a CONTAIN write of 0 while the side's flush is in progress
     - the exit waits until the flush is complete
   * - containment while a TLP toward that side is on its TX port
     - the TLP is sent whole, and the rest of the queue is flushed
   * - containment of a completer while its completion to a live tag is arriving
     - the completion ends the read if it is matched before the tag is retired. Otherwise it
       is late, dropped, or nullified if it had started on TX, and the read gets a CA
       completion for the remaining bytes. Either way the read gets exactly one answer.
   * - host containment while an epoch drains
     - its record writes that wait in LP are dropped, and overflow is declared for it and
       for the epoch being recorded. The record slots that land hold only that epoch's
       records, but the ring under its producer index cannot be parsed
   * - the ring fills in the middle of an epoch's records
     - the rest of the epoch's records are dropped and overflow is declared for it
   * - a RING_CONS write while an epoch drains
     - records not yet placed may use the freed slots, but once a record of the epoch has
       been dropped the rest of the epoch is dropped too
   * - a host read of RING_PROD while records are written
     - the read's completion reaches the host after every record below the index it returns
   * - the bin pool is full
     - tracked writes wait and the chassis is stalled by credits

The x16 build
-------------

The x16 build (``X16_EN`` = 1) doubles the datapath for a PCIe 5.0 x16 link at the same
533 MHz clock. Every stream port carries a beat of two 512-bit halves, the low half in
bits [511:0] and the high half in bits [1023:512], and up to two TLPs can start in one
beat. Each half is laid out exactly like a beat of the default build, so a TLP that fits in
one half in the default build fits in one half here, and no payload byte ever moves within
a half. Everything that this document says of a beat in the default build holds for a
half in the x16 build, unless this section says otherwise. With ``X16_EN`` at 0 the bridge
is the default build described above, cycle for cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Parameter
     - Default
     - Meaning
   * - ``X16_EN``
     - 0
     - 1 selects the x16 build, and BUILD bit 2 reads 1. It combines with ``TRACKER_EN``
       and ``SEGMENT_EN``. The builds that are tested are the x16 build and the x16 build
       without the tracker.

Ports
~~~~~

The stream ports widen per half. Bit or field ``l`` of each port below belongs to half
``l`` (0 low, 1 high). The other ports, the credit ports among them, keep their widths and
meaning.

.. list-table::
   :header-rows: 1
   :widths: 44 12 44

   * - Port
     - Width
     - Meaning per half
   * - ``h_rx_valid``, ``h_rx_sop``, ``h_rx_eop``, ``h_rx_prefix_valid``
     - 2
     - as in the default build, for that half alone
   * - ``h_rx_data``
     - 1024
     - half ``l`` in bits ``[512*l +: 512]``
   * - ``h_rx_dw_count``
     - 10
     - half ``l`` in bits ``[5*l +: 5]``, valid dwords of the half at its eop, counted as
       in the default build
   * - ``h_rx_prefix``
     - 64
     - half ``l`` in bits ``[32*l +: 32]``, with its sop and prefix valid
   * - ``h_tx_valid``, ``h_tx_sop``, ``h_tx_eop``, ``h_tx_nullify``, ``h_tx_prefix_valid``
     - 2
     - as in the default build, for that half alone
   * - ``h_tx_data``, ``h_tx_dw_count``, ``h_tx_prefix``
     - 1024, 10, 64
     - as the RX ports

Beat format
~~~~~~~~~~~

A TLP starts only at the start of a half. Its first half holds the header in the half's
bits [127:0] and the first 48 payload bytes above it, and each later half holds 64 payload
bytes. A TLP of ``L`` payload bytes takes ``1 + ceil(max(0, L - 48) / 64)`` halves. The
halves of one TLP are contiguous in the order low half, high half, next beat's low half, on
RX (the controller must send them so) and on TX (the bridge sends them so). A half that is
not part of a TLP has its valid bit low. Such an idle half can stand only between two
TLPs, and any half can be idle. For example, a 32-byte write can stand in the low half and
a read in the high half of one beat, or a 112-byte write can start in the high half of one
beat and end in the low half of the next, with a completion starting in that beat's high
half.

The valid, sop, eop, dword count, nullify and prefix sideband of a half describe that half
alone. An eop in the low half and an sop in the high half of one beat are two TLPs. A
half with valid low is ignored whatever its other bits hold.

Flow control
~~~~~~~~~~~~

The bridge returns twice the credits of the default build, because its queues are twice
as large.

.. list-table::
   :header-rows: 1

   * - Type
     - Header credits
     - Data credits
   * - Posted
     - 64
     - 512
   * - Non-posted
     - 64
     - 32
   * - Completion
     - 64
     - 512

On TX the bridge starts two TLPs in one beat only when it holds the credits of both
together. When its credits cover the first of two TLPs that could start in a beat and not
the second, only the first is sent. The arbiter grants TLPs in the order of the default
build, at most two per beat, and no non-posted request starts in the same beat as another
non-posted request.

Forwarding and latency
~~~~~~~~~~~~~~~~~~~~~~

A posted write on an idle bridge with egress credit takes exactly 10 cycles from its first
half on the RX pins to its first half on the TX pins, as in the default build, whether it
arrives in the low or the high half, with or without the tracker, and whether the tracker
hits or allocates. It may leave in either half. A TLP's halves leave back to back, so
a TLP that arrives starting in the high half and leaves starting in the low half is held
until its second half can follow it in the same beat.

TX starts up to two TLPs per beat. Two TLPs of one queue start in the same beat only from
FP or FC, which is what lets one-half writes and completions pass at two per beat. NP, LP
and LC start at most one TLP each per beat, so two reads, two of the bridge's own writes or
two of its own completions leave in consecutive beats at the earliest.

Order within a beat
~~~~~~~~~~~~~~~~~~~

The low half of a beat comes before the high half in ingress order. Every rule of this
document that is stated in ingress order keeps that order inside a beat, and every rule
stated for the cycle in which a TLP's first beat is on the RX pins holds for both TLPs of
a beat, because both are on the pins in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case in one beat
     - Outcome
   * - a posted write in the low half, a read or a completion in the high half
     - the read or completion leaves after the write on the egress port, as if it had
       arrived one beat later
   * - a read or a completion in the low half, a posted write in the high half
     - the write may pass the read or completion, as posted writes may pass blocked reads
   * - two posted writes toward one port
     - they leave in arrival order
   * - a cut fires in the cycle in which both TLPs of a beat are in RX cycle 1
     - both belong to the closing epoch. A cut therefore always falls between two beats
   * - a window commit, a segment, requester-ID or PASID table write, or a containment
       entry takes effect
     - both TLPs of a beat see the same state, the old one or the new one
   * - two completions of one tag
     - the high half is checked against the byte count and lower address that the low half
       left
   * - the low half's completion carries the last byte of its tag, or has an error status,
       and the high half's completion has the same tag
     - the tag is released by the low half, and the high half's completion is unexpected
       (ERR_CPL_UNEXPECTED), as it would be one beat later
   * - the low half's completion leaves its tag quarantined, and the high half's completion
       has the same tag
     - the high half's completion is late (ERR_CPL_LATE)
   * - a tag expires
     - both completions of a beat in RX cycle 1 with the expiry on the same side of it, so
       a completion in the high half of the beat after the expiry is late, as is the low
       half's
   * - errors in both halves
     - the low half's error is reported and logged first
   * - link down while a TLP is in progress, in either half
     - the TLP is closed with a bad half in place of its first missing half, as in the
       default build
   * - a tracked write in each half
     - two descriptors, the low half's first, both of the beat's epoch

The tracker's bin map takes one lookup per cycle, as in the default build. Tracked writes
of 64 bytes or more start at most once per beat. Tracked writes of one half that arrive at
two per beat fill the descriptor queue, which then withholds posted header credits, so they
run at one per cycle.

Register accesses in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A register access is applied in cycle 7 in the x16 build too. Both accesses of a beat from
one BAR are applied in the same cycle, so up to four are applied in one cycle, in the order
host low half, host high half, chassis low half, chassis high half. Every access sees the
writes before it in that order, so a read in the high half that follows a write to the
same register in the low half returns the written value, and a read of WSTATUS in the high
half after a CTRL write of the same window in the low half reads the commit as in progress.
A read in the high half after a CONTAIN write of 0 in the low half may read the side as
contained or not, as a read one cycle later may. Note that this differs from the
default build for two sides: in the x16 build a chassis read sees a host write applied in
the same cycle, where in the default build it returns the value before it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Two writes from one side in one beat
     - Outcome
   * - to one register
     - the high half's bytes win
   * - two doorbell rings
     - both take effect, and each set bit that is unmasked raises its interrupt
   * - a write that unmasks a set doorbell bit, and a write that masks it again
     - no interrupt is raised, where one beat apart the unmask would raise one
   * - two CONTAIN writes
     - the high half's value wins, so a write of 1 followed by a write of 0 in one beat
       leaves the side as it was, where one beat apart the side would be contained until
       its flush ends
   * - CUT, and a window commit through the window's CTRL register
     - the cut fires in that cycle and the commit starts in that cycle, in either order of
       the halves. TLPs of the next beat on are in the new epoch and use the new window
   * - CUT naming a guest, and CUT or GUEST_CUT naming the same guest again
     - one cut. The second is refused with the guest's cut overrun, as it would be one
       cycle later while the guest drains
   * - a cut of a guest, and a write of that guest's own enable
     - applied in half order, each as it would be one cycle after the other
   * - a scratchpad write, and a posted write toward the other side
     - the scratchpad holds the value before the posted write can leave the bridge, so a
       read of the scratchpad from the other side that follows the write's arrival returns
       the new value
   * - two writes to one MSI-X table entry or mask
     - the high half's bytes win, and a message built in that cycle carries the entry as
       it was before both

Between the two sides the rules of the default build stay for side effects. A ring from
one side and a write-1-to-clear of the same bit from the other leave the bit set, and cuts
of one guest from both sides in one cycle are one cut. A cut takes the log addresses as
the writes of its own side in that cycle leave them, so a chassis cut in the cycle of a
host RING_BASE write closes the epoch with the old base. A held window write that moves
into the shadow in a cycle shows in reads from the next cycle on, also for a read of a
higher channel in that cycle.

The local request queue takes the register reads and UR and CA answers of both halves of a
beat in one cycle, the low half's first, and answers one per cycle in that order.
