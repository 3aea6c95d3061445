Nikko-NTB top-level verification
================================

The top-level testbench drives the bridge through its two controller ports only. It is
written from the interface specification and the register reference, not from the RTL.
Each test runs the bridge between two behavioural PCIe controllers, predicts every TLP that
must leave either TX port with a transaction-level reference model, and checks what
actually leaves against that prediction and against the ordering rules. A test ends with
exactly one line, ``TEST PASSED`` or ``TEST FAILED: <reason>``.

The testbench is plain SystemVerilog: classes, queues and a scoreboard, with no UVM. It also
runs in Verilator, which gives the line and branch coverage (see Coverage).

Environment
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - ``tb_top``
     - Clock, reset, one ``nk_port_if`` per port, the bridge (``TRACKER_EN`` and
       ``SEGMENT_EN`` passed down) and a ``nk_port_checker`` per port. The test is chosen
       with ``+TEST=<name>``. A global reset changes ``rst_n`` at the falling edge, so that
       the disable conditions of the bound assertions take it at the same rising edges as
       the registers. Changed just after a rising edge, it would disable them an edge early
       and enable them an edge before the registers leave reset.
   * - RX driver
     - The controller's transmit side. It sends TLPs from per-type queues, one start per
       beat, beats back to back, with optional idle gaps, and only within the RX credits
       that the bridge has returned. A request or completion never passes an older posted
       write. It also drives ``link_up`` and can drop the link at a chosen beat of a chosen
       TLP. Link down and reset clear the TLP on the pins, the idle gap still owed and the
       credits, so the first TLP after the link returns goes as soon as it has credit. It
       counts no credit return in a cycle with ``link_up`` or ``rst_n`` low and reports any
       it sees there as an error, because the bridge no longer counts that return either.
   * - TX monitor
     - The controller's receive side. It collects TLPs from the TX pins, checks the beat
       protocol and that the bridge never starts a TLP without credit, drops nullified
       TLPs without returning credit, and grants credits back with random delays. Credit
       types can be finite or infinite, and grants can be withheld.
   * - Completer
     - One per side. It answers forwarded reads from that side's memory, with a latency
       range, split at a read completion boundary of 64 or 128 bytes, in address order per
       request and out of order across requests. On demand it sends error status, poisoned
       data, a wrong byte count, lower address or requester ID, a short or long payload,
       late or no completions, or answers in an exact cycle. Its pending answers are
       dropped when its link falls, and a read that ends on the pins as the link falls is
       not answered.
   * - Host memory
     - A sparse byte memory that takes every posted write leaving H TX, including log
       records, producer index, completion records and MSI-X messages.
   * - Reference model
     - Predicts forwarding, translation, bridge-made completions, register contents,
       error reports, counters, tag state and timeouts, MSI-X triggers and, in the default
       build, the dirty pages and cut time of each epoch of each guest.
   * - Scoreboard
     - Matches each TLP seen on TX with the model's prediction and applies the ordering
       and one-answer rules. It expands each guest's log ring at that guest's producer
       index and compares the pages of each of its epochs with the model's as sets.

Random requests
~~~~~~~~~~~~~~~

The randomized tests draw their requests with ``nk_traffic``, one descriptor
(``nk_request_desc``) per TLP. ``randomize()`` picks only the window, among those a test
allows, the requester, TC and attributes. ``post_randomize`` then draws the rest without the solver:
read or write by the test's read percentage, the length in dwords (one dword, 2 to 16, or
17 up to the test's maximum, weighted 3 to 4 to 3), a 4 KiB page inside the window's span
and a dword offset that keeps the request within its page, the byte enables (any nonzero
pair for a two-dword request aligned to 8 bytes, contiguous otherwise), and the payload of
a write. A read whose requester has no free tag is not sent, and a new request is drawn in
the next cycle.

The split keeps both simulators on the same request mix. The solver of Verilator 5.052
ignores ``dist`` weights, fails on a constraint that indexes a state array with a random
variable, and solves a bit select of a state vector by a random index against the wrong
bit, so the window constraint is written as a shift. It is also slow on the size rules:
1,000 draws of the earlier descriptor, with those rules in its constraints, took 58 s on a
busy machine, and 2,000 of the present one take about 3 s.

Cycles
~~~~~~

The testbench counts rising clock edges. A TLP's arrival time is the edge at which the
bridge samples its first beat, and its TX time is the edge at which the controller samples
the first beat on TX. A beat that is on the RX pins in cycle ``t`` of the specification
has arrival time ``t + 1`` in this count, and likewise on TX, so differences are the
specification's cycle counts. The posted-write latency is TX time minus arrival time.

Reference model
---------------

The model sees every TLP when its first beat is driven and works through it cycle by
cycle in the order the specification gives. In each cycle it first applies register
accesses whose cycle 7 ends then (all reads of the cycle see the registers before either
write, then the host's write, then the chassis's), then fires register and timer cuts, and
then decides each TLP whose first beat is on the RX pins in that cycle. A commit or table
write applied in a cycle governs the TLPs that arrive in that cycle or later, and a cut
that fires in a TLP's arrival cycle puts it in the new epoch, because the TLP is decoded in
the next cycle.

For each TLP the model gives one outcome: forwarded (with its translated header), answered
by the bridge (register data, UR or CA), consumed (messages) or dropped, with the error
report, counter events and interrupt triggers that go with it. A forwarded TLP whose
payload does not match its Length must leave nullified. A TLP cut short by link down may
leave nullified or not at all, but never whole.

A TLP that fails more than one check is reported under the first that applies, in the
specification's order. The header checks come first: the arriving side contained (not for
a register access), malformed, poisoned posted request (a memory write or a message with
data), and oversize toward the egress side (not for a register access). A read is judged
oversize by its Length, not by its byte count. Then come the refused type, the register
access of bad size or alignment, the egress side contained, its bus master enable clear,
the window miss and the requester ID missing from the table. For example, a poisoned write
that misses every window is ERR_POISONED_P, and a read that misses toward a contained side
is ERR_CONTAINED_DROP with a UR answer. An I/O or configuration request whose Length is not
1, and an atomic request whose Length is not one its type allows, is malformed and gets no
answer. While ``cfg_mem_space_en`` of a side is clear, the model decodes no register access
there and translates the BAR range like any other address.

A completion with tag bits [9:8] set, of a locked type or with a requester ID other than
the one its tag's request carried is unexpected whatever the state of the tag, also when
the tag is quarantined. A successful completion continues its read only when it carries
data, its byte count and lower address are the ones owed, and it covers fewer than four
bytes past the last byte owed. Otherwise it is a mismatch and the tag stays live.

The model keeps the commits of each window with the cycle ``W`` in which the CTRL write
was applied and the cycle ``S`` in which its commit starts. A write to the window applied
from ``W + 1`` to ``S + 4``, or from the chassis in the cycle of a host CTRL write, is held
and reaches the shadow in ``S + 5`` of the earliest commit that holds it, and held writes
reach it in arrival order. A held CTRL write starts its own commit there, with the shadow as
the writes held before it left it, and governs the TLPs that arrive from that cycle on.
WSTATUS bit 0 reads 1 from ``W + 1`` to ``S + 4`` of any commit, also for a held one,
whose ``W`` is the cycle in which it was held. Every read of a window register is compared
exactly.

The driver presents a TLP's prefix with its first beat and puts random values on the
prefix pins of later beats and idle cycles, from a generator of its own so that the
driver's other draws stay as they were. The monitor attaches the prefix of the first beat
to each TLP it collects and reports ``tx_prefix_valid`` on any later beat. The scoreboard
compares the prefix of every TLP, so an untagged TLP and one tagged with PASID 0 differ,
and a completion, an MSI-X message or a log write with a prefix is an error.

The model forwards every request and completion with TD clear and a zero padding dword,
and the scoreboard compares the whole header slot of every TLP the model predicts, dword 3
of a 3-DW header included. The TX monitor also checks every TLP that leaves, predicted or
not: a 3-DW header must have a zero padding dword, and TD must be clear because the bridge
sends no digest. With ``+HEADER_NOISE`` the RX driver puts a random padding dword on every
3-DW header it sends and sets TD at random, and each completer does the same on the
completions it makes. Both draw from generators of their own, so a test sends the same
traffic with the plusarg as without it.

For a memory request with a PASID prefix, the model looks up the PASID table of the
arriving side when its enable (XCTRL bit 1) is set, after the window and the requester-ID
table. The key is the original requester ID and the PASID, and the lowest valid entry that
matches wins. A hit leaves with the entry's translated PASID and the request's Execute
Requested and Privileged Mode Requested bits, a miss is ERR_UR_PASID, and with the table
disabled the prefix leaves unchanged. The reserved bits [21:20] leave as zero. PASID table
and enable writes take effect like requester-ID table writes: a write applied in a cycle
governs the TLPs whose first beat is on the RX pins in that cycle or later. A prefix that
is not a PASID prefix is the first refusal after the header checks (ERR_UR_PREFIX), for
every TLP but a completion, and a completion with any prefix is malformed. A message with a
PASID prefix is consumed and counted, and a register access with one is served. The first
error log keeps the prefix as it arrived, reserved bits included, and for a TLP flushed by
containment the prefix that it was to be sent with.

Each forwarded chassis write keeps its guest: the PASID entry's guest when the write is
tagged, the chassis table is enabled and the entry hits, and otherwise the window's CTRL
guest field. A write is recorded for its guest when the master enable (TRK_CTRL bit 0), the
tracked bit of its window and the guest's own enable (GUEST_EN) are all set.

Non-posted requests are tracked from the moment the scoreboard sees the forwarded request
on TX, which gives its tracker tag. The model takes the tag as live in the cycle of that
first beat, two cycles after the request left NP, counts prescaler ticks from the last write to
``TMO_PRESCALE`` or the end of reset, and counts the ticks from the cycle the tag went live.
A tag is due from the cycle before its lone expiry cycle, which is three cycles after the
tick that brings its age to ``TMO_LIMIT``. Expiries then follow the specification's pick, one
per cycle per tracker: the model steps each tracker's pick with the same class
(``nk_pick_rr``) that the pick reference below uses, and records the cycle in which each read
expires. Quarantine releases go one per cycle as well, to the first due tag after the one
freed last.

A completion to a live tag is late when the pick expires the tag in or before the
completion's arrival cycle plus 5. When the completion arrives, the model steps a copy of
the tracker's pick through those cycles to find out. A completion that is checked leaves its
tag due up to its arrival cycle plus 5, because the bridge decides it no earlier. A tag that
the pick chooses in that last cycle is then not expired in the next one, and that cycle
passes without an expiry. For example, in ``expiry_order_probe`` tag 134 would be expired by
the pick in cycle 1840, a completion to it arrives in cycle 1834 and is forwarded, and the
next expiry of the sweep comes in cycle 1841.

The model cannot see when the bridge holds an expiry back, so its pick runs with nothing
held back and its expiry cycles are the earliest possible ones. The ordering check of a
timeout completion uses the tag's own earliest expiry. For the latest ones, the model
writes the timeout completions of each tracker as slowly as the requester's local request
unit may. Right after a timeout write, a cycle in which a register read, UR or CA answer of
the requester may wait in its local request queue goes to that answer, and the expiry is
counted as held in it. Such an answer may wait from the cycle the model queues it (cycle 7
for a register read, the arrival cycle for a UR or CA answer, the entry for a flush
refusal) until it is seen on TX, because the ports do not show its LC write. Outside
containment the model allows no held cycles for a full LC. Expired tags are quarantined
for one more period. The model does not hold an expiry back while a completion to the tag is
between its first and last beat, so the tests keep multi-beat completions away from
expiries.

A hold delays every later pick of the sweep, so a completion that the model's pick finds
late may still be forwarded by the bridge. The model knows of no hold exactly, only of what
may cause one since the tracker last had nothing due: a timeout write that gave its turn to
a queued local answer, a local answer of the requester waiting now, or a beat of any TLP
other than a timeout completion on the requester's TX port, which may fill LC (the
specification gives no LC depth). A beat in the 8 cycles before the arrival counts as well.
After any of these, a successful completion that the pick finds late and that would end its
read is taken both ways: it may be forwarded or dropped, the read may be answered with CA
for the completion's bytes, and the late, timeout and error counts and reports it moves are
left open. The test then checks the outcome itself where it needs one. A partial,
mismatched, nullified or unsuccessful completion is still taken as late in that case, so the
tests keep those away from sweeps that may be held back. In ``expiry_order_probe`` the
completion of cycle 1834 is judged exactly, and the one of cycle 1855 comes after the first
one was forwarded on H TX and is taken both ways by the model, and checked as late by the
test.

The exact order is checked apart from the scoreboard, by the pick reference in
``dv/tb/nk_pick_ref.svh``, which the ``expiry_order`` tests and the non-posted tracker's
unit bench share. It is written from the pick rules alone. Its round-robin step is the one
the model uses, so the ``expiry_order`` tests, which compare the reference's order with the
bridge's, also check the model's pick. A test gives it the cycle and tag
of every take, the ticks, the limit, any containment and the cycles in which a tag is busy
or ended by a completion, and it steps cycle by cycle from the reset and lists the cycle and
tag of every expiry and quarantine release. At the top level the ports show an expiry only
through its timeout completion on the requester's TX port. When that port carries nothing
else, every timeout completion leaves the same number of cycles after its expiry (6 cycles
in ``make test TESTS=top/expiry_order_sweep``), so a test compares both the order and that
constant delay. Where the port
is shared or the sweep is held back, only the order is compared. A quarantine release shows
when a waiting read takes the tag, in the release order, and the first such read carries it
at exactly ``q + 3``.

Besides the model's tag state, the scoreboard keeps a ledger of the tracker tags as the
ports show them and checks the tag of every forwarded read against it. A tag is held from
the first beat of the read that carries it on TX until the good last beat of the completion
that ends the read, or until the tag is retired. The ledger then allows the tag again from
the earliest cycle that the interface specification (section Tag reuse) gives:

* Freed by a completion whose last beat is on the RX pins in cycle ``e``, the tag may be
  carried by a read whose first beat is on TX in cycle ``e + 9`` or later.
* Freed by the end of a quarantine, whose release is applied in cycle ``q``, it may be on
  TX from ``q + 3``. The ports do not show ``q``, so the ledger takes the earliest one: the
  expiry no earlier than a lone tag's or than the containment entry, the quarantine age
  counting the ticks from the expiry cycle on, that cycle included, and the release three
  cycles after the tick that brings that age to TMO_LIMIT. With TMO_LIMIT at zero the
  release comes two cycles after the expiry, so the tag may be on TX from the expiry
  cycle + 5.

For example, a completion whose last beat is on C RX in cycle 500 lets a read carry its tag
on C TX from cycle 509, and a lone tag that expires in cycle 1003 with TMO_PRESCALE 100 and
TMO_LIMIT 4 is released in cycle 1403 and may be on TX from 1406. The completion bound is
exact. The quarantine bound is exact for a lone tag whose expiry was not held back, and
early by the cycles of any hold or round-robin wait, which the ports do not show. A write to
TMO_PRESCALE or TMO_LIMIT lets every quarantine of that tracker end at once, and a
completion that may have been forwarded just after a containment frees its tag as if it
had been.

``make test-bugs`` shows that the ledger sees a release one cycle early. It applies a
deliberate test bug (``dv/mutants/test_bugs.tsv``, row TB1) to a copy of the RTL: the
non-posted tracker pushes a released tag into its free list in the cycle of the release
instead of the next. ``top/tag_bound_completion`` then fails, and the first error is the
ledger's (``tag 0 carried at 904, 1 cycles before it may be reused``), which is what the
row requires. The target runs outside CI.

A message carries the address and data that its vector's table entry held in the cycle
before it entered LP, so a table write applied in cycle ``W`` reaches the messages that
enter LP in ``W + 2`` or later. The scoreboard keeps every entry of each vector with the
cycle it took effect and checks each message against the entries it may carry. The ports do
not show when a message entered LP, which is between its earliest cycle and three cycles
before its first beat on TX. For a doorbell's message the scoreboard knows the cycle
exactly when the vector and its function could send from before the ring on and LP was
empty: then the message entered LP in ``N + 5`` for a ring applied in cycle ``N`` and must
carry the entry of ``N + 4``. The scoreboard takes LP as empty when no bridge-made write has
left the port since 64 cycles before ``N + 5`` and the side is not contained. Otherwise any
entry held between the earliest cycle and the last one is accepted, and for interrupts
other than doorbells the earliest cycle is taken as 8 cycles before the model's trigger,
because their delay is not stated.

The tracker part of the model keeps one tracker per guest, each with its own epochs, cut
times, own enable, ring registers, producer index, overflow and cut-overrun status and
counters, and one log per epoch. The shared registers (the master enable, the timer and
compare, TIMER_GUESTS and STALL_LIMIT) sit with guest 0, whose tracker is the one that the
1.0 tests use, so that software that touches only TRK_CTRL and guest 0 sees the 1.0 model.
Each chassis TLP takes every guest's epoch in its decode cycle, and a tracked write uses
its guest's. A good, forwarded posted write with
nonzero byte enables that arrives on the chassis port into a tracked window is entered in
the log of its guest's epoch, and its page is taken from the translated address that the
scoreboard actually saw on H TX.

A cut names a set of guests: a bank's CUT register names its guest, GUEST_CUT the guests of
its bits and a timer cut those of TIMER_GUESTS. Each guest of the set that still drains is
refused on its own and sets its cut overrun. The refusals of one cycle raise one
cut-overrun interrupt when one of them sets its guest's cut overrun from 0, and none while
every refused guest's overrun is already set, however often the cuts repeat. A guest whose own enable is clear is cut like any other, and its
empty epoch writes the unchanged producer index, its completion record and its epoch
interrupt. Clearing an own enable cuts that guest in the same cycle, and is
refused like a cut while the guest drains (the enable stays set). A clear and a cut of one
guest in one cycle are one cut, and setting an own enable is no cut. When both sides write
GUEST_EN in one cycle, the model drops the host's write and applies the chassis's as if it
were alone. The master enable keeps its 1.0 band of 12 cycles and never cuts.

Each epoch keeps the ring base, PIDX_ADDR and CREC_ADDR that its guest's registers held at
the start of the cycle of its cut, and the scoreboard takes the log writes of a draining
epoch at those addresses. A register read returns the value written from the next cycle on.

The bridge ends a drain in ``E + 1``, ``E`` being the cycle in which the completion record
entered LP, and the record is on H TX in ``T = E + 3`` when it waits for nothing. The model
sees only ``T``. A cut of a guest whose record has not been seen is refused at once, and the
refusal is kept open. When the record is seen in ``T``, a refusal in ``T - 1`` or ``T`` is
turned into the cut that the bridge took: the overrun and its interrupt are withdrawn (when
that refusal had set the overrun, the next refusal that stands sets it and raises the
interrupt in its own cycle), the
epoch closes at the cut's cycle, and the chassis writes that arrived from that cycle on move
to the new epoch (or out of tracking, for an own-enable clear). Reads of EPOCH, TRK_OVF,
GUEST_EN and GUEST_OVERRUN applied after the cut, whose values were computed before the
record was seen, are given the values of the taken cut. A refusal in ``T - 2`` or earlier
stands. EPOCHS_CNT counts one per completion record, in ``T - 2`` as the model
takes it, so a read applied in ``T - 1`` or ``T``, whose value was computed before the record
was seen, is given the count, and a clear applied in ``T - 1`` or later leaves the register
at zero.

When a guest is cut in every cycle, as in ``cut_storm``, every cycle of the drain's end
holds a refusal, and the record may have waited in LP behind the drain's last log writes.
The bridge then took the first refused cut after ``E + 1``, which the ports do not show.
The model still opens the next epoch in ``T - 1``, and accepts a cut time in that epoch's
completion record that names an earlier refused cut of the guest after the drained epoch's
cut, as long as no chassis write of the guest's closing epoch arrived from that cycle on.

The scoreboard tells the guests' log writes apart by address: each guest's ring,
producer index address and completion record address. Guests other than 0 are looked up
only once they have been cut, so a guest left at its reset addresses cannot claim a
forwarded write. Each guest's records must come before its producer index, then its
completion record, then a message of its own epoch vector (source 0 for guest 0, source
5 + g for guest g), and its log writes must leave behind every chassis write decoded at or
before its cut. Guests complete in any order. The completion record must name its guest in
flags bits [10:8]. Each guest's ring is expanded on its own, its pages compared with its
log as sets, and its consumer index written back by the testbench after each completion
record.

When no guest drains, the bins held are exactly the regions of every guest's current
epoch, so the model predicts two cases of a full pool. A write to a new region is
discarded at once when its guest's sticky overflow is set, and otherwise parks. A parked
write of a guest that is then cut belongs to the closing epoch. When no draining guest
holds a bin, the drain has nothing to read or free, so the write is discarded with
overflow for that epoch. When a draining guest holds bins, the write may get a freed bin or
be discarded, and the scoreboard accepts exactly these two outcomes: the write's page is
reported in its epoch, or that epoch's completion record declares overflow. If neither
holds, it reports ``parked write of guest g, cut while another guest drained, is neither
reported in epoch N nor covered by its overflow``, with the write. A cut of a guest that
holds bins frees bins for the parked writes of other guests. Host containment declares
overflow for the current epoch of every guest and for the epoch of every guest that
drains.

The model also keeps the bin map as the interface specification gives it (section Bins and
stalls): four sub-tables of 128 rows and eight stash entries. The 28 row hashes are typed
into the testbench from the specification's table, and each row bit is the parity of the
key bits that its value selects. The model places a key in the first empty row in
sub-table order 0 to 3, else in the lowest empty stash entry, in the order in which it
decides tracked writes to new regions. A key is let go when no epoch of its guest holds
its region any more, that is once the completion record of the drain that freed it has
been seen and 32 cycles have passed. The frees of a drain are not timed, so while a drain
runs the model cannot say which of its keys still sit in the map. We therefore mark every
slot as taken, empty or open. A slot is open when it holds a key that a running drain will
free, when it holds a key of unsure place, or when it is empty but a key of unsure place
could sit there. A key placed past an open slot, or placed while a parked write waits, is
of unsure place until it is freed. So with no drain and no unsure key the model knows
every slot.

A write to a region without a bin waits when all twelve of its slots are taken for sure.
With no drain running it parks as for a full pool, and a write to a new region behind a
parked write parks too, because the model takes the descriptor queue as first in, first
out. The pool-full
status, STALL_LIMIT and the sticky overflow then apply as for a full pool. When a cut frees
bins, a parked write of a guest that was not cut gets a bin only if one of its slots is
empty or holds a key of a draining guest, and the writes behind the first that does not
stay parked. Where a write's slots are open and none is surely empty, the model cannot
tell whether the write waited. This happens only while a drain runs or after keys were
placed during one. The model then accepts either outcome. The write's page must be
reported in its epoch or that epoch must declare overflow, as for the parked writes above,
and a chassis stall after such a write is not an error. Where the model knows every slot
and predicts no wait, a chassis stall is an error, and ``random_guest_park`` reports it as
``the chassis stalled where the model predicts no wait``. A cut is refused while the completion record of the
previous epoch has not yet been seen on H TX, and the epoch interrupt may come later. While
the epoch vector is masked, the one message sent at the unmask answers every epoch whose
completion record went out before it, and EPOCHS_CNT still counts each of them. The model
counts the regions of the current epoch,
and when no drain runs, the sticky overflow is set and all 256 bins are held, a write to a
new region is discarded and its epoch must declare overflow. The sticky status is taken
as set once a completion record declares overflow, because the model cannot time a full
ring. Each epoch's overflow flag is cleared when its completion record is seen. The cut time is the cycle timer in the firing cycle,
with the timer counting from zero in the first cycle after reset.

Containment is modelled from the cycle in which the model enters it (the register stage
of the CONTAIN write, the fall of ``link_up`` or the fatal report). What waits toward the
contained side may still start on its TX for 3 more cycles, and is flushed otherwise. The
scoreboard resolves the flush one cycle after that band. A TLP still on the pins then is
kept and must leave whole. Every other forwarded write toward the side is dropped and
reported, every read toward it is refused with UR to its requester and reported, every
read that the contained side made and that still waits toward the peer is dropped and
reported on the contained side, and completions toward it are dropped silently. The live
tags of reads toward the side are retired in the entry cycle, each with its CA expected on
the requester's TX and counted as a timeout, and the live tags of the side's own reads are
quarantined without an answer. A completion for a read toward the side that arrived in the
five cycles before the entry keeps its tag live at the bridge until its arrival cycle plus 5,
so the model steps the round-robin retirement from C + 1 with nothing held back, over the
tags live at the entry and the tags of these completions. A completion whose tag is reached
in or before its arrival cycle plus 5 is late: it must not leave, and the read must get a CA
for the bytes still owed before it. The arrival cycle is that of the first beat, so the
parts of a split read that arrived in those cycles, of one beat or more, are late together,
and the CA then covers every byte owed before the first of them. Every other part must be
forwarded.
When an answer of the requester waits in its local request queue, or its TX port sent a
beat of a TLP other than a CA completion from 8 cycles before C on, a late one may have been
held back, and every outcome is accepted. The CA tells which one came. The first racing part
that has not left when the CA does was late with every part after it, and the CA must carry
the bytes still owed before it. If every part left and they ended the read, no CA may
follow. The reports and counters that a late completion moves are left open, and so is the
outcome of a read whose last part has more than one beat. A completion cut short by link
down leaves its tag live as before it, and when the retirement that the same link drop
starts reaches the tag in or before its arrival cycle plus 5, it was late: it counts in
DROP_CPL and LATE_CNT instead of FWD_CPL and is reported as ERR_CPL_LATE. With a possible
hold, as above, these stay open. An open request of the contained side may be answered only
if the answer starts within the band.

A CONTAIN write of 0 sets a waiting exit. The model knows the earliest cycle at which the
exit may be taken: 15 cycles after entry, after the write, once the flush is resolved and
no tag is live in either tracker. From then on the contained bit of CONTAIN and STATUS is
not compared, and a read that sees 0 takes the exit in the model. The latest cycle is the
specification's max(W + 1, C + 16, R + 3), where C is the cycle after the entry, W the
cycle in which the write of 0 is applied and R = C + n + h + 2. For n the model counts the
tags live in either tracker at the entry and adds two, because a tag taken in the two
cycles before the entry is not yet on TX. For h it counts every expiry that may have been
held since the entry, and it adds one cycle per flushed beat, which also covers the drops
of the contained side's reads that wait in the peer's NP queue. If no read has seen 0 by
then, the model takes the exit itself and a later read of 1 fails. Besides the queue
turns, every cycle since the entry in which the requester's TX port sends a beat of a TLP
other than a CA completion counts as a held expiry, because LC may then have no room (the
host's MSI-X messages between the CA completions, for example). Software in the tests
leaves containment with ``leave_containment``, which polls CONTAIN until the bit reads 0.

The flush of a side drops the bridge's own writes that wait in its LP, and the model
predicts the LOG_DROP and MSIX_DROP counters of that side at the entry. It can do so only
when the side's TX port has no posted header credit and no TLP on its pins in the last
four cycles, because otherwise a message may still start within the band. A vector with
one trigger at least 16 cycles old, no mask change since it and no message seen is then
taken as a message in LP, one per vector. On the host, an epoch whose cut fired at least 1,500 cycles
before the entry (the requirement's drain time) and whose completion record was not seen
is taken as wholly written into LP: its records, producer index and completion record,
less the ones already seen on TX, and its epoch interrupt. Its log is then closed without a
completion record, and the producer index moves past its slots. The model gives that count
only when the epoch's pages are certain and its records fit one write, and only when
everything fits LP (32 TLPs on H TX, 4 messages on C TX). Anything less settled, such as a
vector triggered twice or a drain still running, leaves the counter of that side open
until software clears it. An entry of the host declares overflow for the epoch being
recorded, whose completion record must carry the flag. It also opens the flag of an epoch
that still drains by the model's reckoning, which ends only when the completion record is
seen on H TX. That epoch drained when the containment began exactly when its record entered
LP in the entry cycle W or later (the drain lasts to E + 1, and the side is contained from
W + 1). The model never sees E, but the pins bound it. A record on H TX in T gives E <= T - 3.
An EPOCHS_CNT read of the guest applied in N gives E <= N - 2 if it counts the epoch and
E >= N - 1 if it does not. While a containment has met the drain, such a read is not
compared with a predicted count but must return one of the two values, and its answer
narrows E. The flag is then settled as follows.

.. list-table::
   :header-rows: 1

   * - What the pins show
     - Flag
   * - record on H TX after the start band (T > W + 3), so made after the flush
     - required
   * - a read applied in W + 1 or later that does not count the epoch
     - required
   * - record on H TX by W + 2, or a read applied by W + 1 that counts the epoch
     - not declared by the containment
   * - record on H TX in W + 3 with no read that decides
     - either

The last case is open because such a record entered LP in W if it waited for nothing there,
and earlier if it waited. A read answered after the record was seen settles the flag then.
A producer index that the flush dropped while the record, made after the flush, was kept is
accepted, and the record's own index stands for it. A record that the flush drops leaves
no trace but its epoch interrupt, which the model allows from the entry on. The model then
keeps that drain open, so a test that meets this case resets before it cuts the guest
again. When the producer index or the record is made after the flush, only the ring slots
that a kept log write of the epoch reached are read, because the slots of dropped record
writes hold stale data. These slots form runs between the dropped ones. A run that
starts at the epoch's first slot is read like a whole log. Any other run may start inside a
full record whose header was dropped, so it is read from each of its first five slots in
turn, and one of these readings must give well-formed records of the epoch that name only
pages written in it. A write that the flush dropped after it was counted as forwarded may
name its page in either translated form. Bitmap slots whose header was dropped name no
region and are not checked, and no page is required, since the overflow is certain. For
example, in ``contain_drain_ovf`` the flush drops the writes of slots 0 to 399, and the 16
full records in slots 400 to 479 are read from slot 400 on.

The tracker counters RECORDS_CNT and DISCARD_CNT of each guest are predicted as follows.
The specification does not say in which cycle either counts, so the model compares a read
only at a quiet point, and a write to the counter clears the model's count as well.

.. list-table::
   :header-rows: 1
   :widths: 16 30 27 27

   * - Counter
     - Model's count
     - Compared when
     - Open until the next clear when
   * - RECORDS_CNT
     - Every record (short or full, one each) that the scoreboard reads from the guest's
       ring. A record dropped for a full ring is not written and not counted.
     - The guest has no drain open, that is every cut epoch's completion record has been
       seen on H TX.
     - An epoch of the guest drained through a host containment or had its log writes
       dropped by the flush, or the counter was cleared during a drain.
   * - DISCARD_CNT
     - Writes the model discards: a write to a new region of a full pool with the guest's
       sticky overflow set, a parked write whose guest is cut while no draining guest holds
       a bin, and a parked write of the two-outcome case above whose page is missing from
       its epoch's records.
     - No guest drains, no write parks, STALL_LIMIT is 0 and no tracked write arrived in
       the last 64 cycles.
     - STALL_LIMIT was nonzero, a completion record declared an overflow that the model
       cannot account for, or a two-outcome write's page is also named by another write of
       its epoch or its epoch may have run out of ring room.

The configuration mismatch is one report: the model counts it once and logs it with the
host side, and expects a correctable pulse and an IRQ_ERROR trigger on both sides, each
through that side's own vector. Every report of a tracker's completion checks and of its
timeouts is counted, because the two report on separate inputs.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - forwarded TLPs
     - Every header field and payload byte as predicted, per class in arrival order,
       tracker tags below 256, padding dword of a 3-DW header zero.
   * - bridge completions
     - Register data (masked where the value moves, such as the timer), UR and CA answers
       and timeout completions, matched by requester ID and tag.
   * - ordering
     - No request or completion leaves before a forwarded posted write toward the same port
       that arrived earlier. A timeout completion leaves after every posted write toward
       its port that entered FP (cycle 7 of its path) by the cycle of the expiry. No MSI-X
       passes the posted writes that arrived before its trigger. No log record, producer index, completion record or epoch interrupt passes
       a data write of its epoch. A timeout completion never passes a forwarded completion
       of its request. Once a TLP used a newer window set, no later one uses an older set.
   * - MSI-X masking
     - No message of a doorbell's vector leaves while VCTRL, or the function mask or MSI-X
       enable of its side, held it back in every cycle from five cycles after the ring to
       three cycles before the message's first beat on TX, the earliest cycles in which it
       could enter LP and leave it. A VCTRL write counts from the cycle after it is applied
       and a sideband change from two cycles after it is on the pins.
   * - tag reuse
     - The tracker tag of every forwarded read is neither held by an earlier read that has
       not ended nor carried before the earliest reuse cycle of the specification (see the
       ledger above).
   * - MSI-X entry
     - Every message carries an entry its vector held in the cycle before it may have
       entered LP, and exactly the entry of ``N + 4`` when the scoreboard knows it entered
       in ``N + 5`` (see above).
   * - one answer
     - Every non-posted request ends with exactly one complete answer (all its bytes, or an
       error status) or a timeout completion, except the ones the bridge must drop.
   * - credits
     - The bridge never starts a TLP on TX without header and data credit, restores the
       credit of nullified TLPs itself, never returns more RX credit than its buffers hold,
       and holds no RX credit back once the bridge is idle.
   * - pins
     - ``nk_port_checker``: in every cycle with ``rst_n`` low, from power-up and from the
       first cycle of every reset, ``tx_valid`` and ``tx_prefix_valid`` low and every RX
       credit output zero (not unknown). TX idle and no RX credit in every cycle with
       ``link_up`` low (the first cycle of link down included), no unknown controls,
       nullify only with EOP, dword count 1 to 16. The TX monitor checks contiguous beats.
   * - errors
     - ERR_STATUS, FIRST_INFO, FIRST_HDR, ERR_CNT, the ingress counters and the containment
       drop counters read back against the model; the number of error pulses per side and
       severity between the number of report clusters and the number of reports.
   * - tracker
     - Each epoch's reported pages are a subset of the model's. Without overflow they are
       equal. The overflow flag is set when the records surely do not fit, and clear when
       they surely do. Epoch numbers, cut time, producer index and zero fields of the
       completion record. Records, producer index, completion record and interrupt in that
       order. A parked write whose guest was cut while another guest drained is reported in
       its epoch or covered by that epoch's overflow. For an epoch drained through a host
       containment, the records that landed name only pages written in it.
   * - tracker counters
     - RECORDS_CNT and DISCARD_CNT of every guest against the model, at the quiet points
       given under Reference model.
   * - containment
     - Nothing toward a contained side starts on its TX after the band. Refusals carry the
       original requester ID and tag. Retired tags end with one CA each for the remaining
       bytes. No answer reaches a contained side for a request made before the entry. The
       RX credits of every flushed TLP come back.
   * - watchdog
     - A test in which nothing moves for 20,000 cycles while something is expected, or that
       runs past its cycle limit, ends with ``$fatal``.

Where the specification leaves a point open, the model settles it as follows. A test that
finds the design otherwise reports it.

* Byte enables follow the PCIe rules: contiguous except in one-dword requests and in
  two-dword requests aligned to 8 bytes.
* A TLP of a type that PCIe does not define is charged and counted as posted.
* A write or read that is malformed at the header is dropped without an answer, also when
  it is a non-posted request.
* A tick in the cycle in which a tag goes live counts toward its age.
* A UR or CA answer counts in both DROP_NP and LOCAL_CPL of the requester's side. Timeout
  completions count in neither. A TLP arriving from a contained side is reported as
  ERR_CONTAINED_DROP on that side and counted as dropped.
* ERR_CPL_TIMEOUT carries a header that the register reference does not give, so it is
  not compared.
* The register reference does not say what the shift field of window 0's CTRL and the
  segment table read in the build without the segment table, so neither is compared there.
  The segmented bit is taken to read 0, as the bit exists only with the segment table.
* In the build without the tracker the tracked bit and the guest field of a chassis
  window's CTRL read 0, as the interface specification gives for ``TRACKER_EN`` (section
  Clock and ports), and the model keeps neither.
* TRK_CTRL may be read late in a write's path, so writes that arrive up to 12 cycles
  before tracking is switched may be recorded or not.
* A message with a prefix that is not a PASID prefix is dropped and counted in DROP_P, not
  in MSG, because the interface specification refuses any TLP with such a prefix as an
  unsupported posted request.
* The reserved prefix bits [21:20] are ignored by the PASID lookup and sent as zero, also
  when the table is disabled, and FIRST_PFX keeps them as they arrived.
* A TLP that is on the TX pins, or is due to start there, in the cycle its link goes down
  is lost. The pins show no beat in that cycle, so the TX monitor takes a TLP that had only
  its last beat (x16 build: its last one or two halves) still to come as cut at its last
  beat, as it did when the pins still showed that beat.
* A TLP toward a side that enters containment may still start on its TX up to 3 cycles
  after the model's entry cycle, because the state takes effect one cycle after its cause
  and a grant reaches the pins two cycles later.
* When a link falls, the TLP granted in the last cycle with the link up may be lost before
  the pins instead of being flushed. So after a link-down flush that kept no TLP whole, and
  in which no TLP was cut off on the pins short of its last beat, one report may be missing
  and one refused read may end with a CA instead. The ERR_CONTAINED_DROP count, the
  first-error log and the pulses of the reporting side are then no longer compared.
* The interface specification lists dropped forwarded writes and refused reads as the
  flushed TLPs that are reported. Flushed completions and bridge-made writes are not
  reported, and the bridge-made writes are counted in LOG_DROP and MSIX_DROP instead. A read that the contained side made and that waits in the peer's NP queue
  is reported on the contained side, as the register reference defines ERR_CONTAINED_DROP
  for any TLP dropped because of containment.
* A request of the contained side that waits for the bridge's own answer may sit in the
  local request queue, whose drop may be reported, or in LC, whose drop is not. The model
  cannot tell which, so such a request leaves the ERR_CONTAINED_DROP count of that side
  open. A register read that arrived before the entry may be answered or dropped.
* The header logged for a flush report may be the arriving or the forwarded form, so it is
  not compared.
* The order and cycles of the tag retirement are open. The model retires every tag in the
  entry cycle, which gives the loosest ordering check for the CA completions, and accepts
  them in any order. LIVE, TMO_CNT, LATE_CNT and the timeout count and status bit are not
  compared for 288 cycles (256 tags and 32) and one per held expiry after an entry, nor
  the containment-drop count and status bit until 288 cycles plus one per flushed beat
  after the flush.
* A one-beat completion that arrives from a side up to 5 cycles before that side is
  contained, and ends its read, is decided by the retirement cycle of its tag, as above.
  Both outcomes pass only when an answer waiting in the requester's local request queue or
  a recent beat on its TX port could have held the retirement back, and for a multi-beat
  completion. The read is then answered with CA for the completion's byte count and the
  completion is dropped, or nullified if it had started on TX. In every late case the late
  and timeout counts, the error pulses of both sides and the first-error log are no longer
  compared.
* The quiet quarantine of the contained side's tags has no stated rate. A completion for
  such a tag that arrives within 288 cycles of the entry may be late, or forwarded and then
  flushed, and its counters are left open. Later ones must be late while the quarantine
  lasts.
* MSI-X messages owed to a side before it was contained may be flushed with LP, so those
  triggers no longer need a message. IRQ_CONTAIN must come once the link is up and the
  controller grants posted credit.
* The ingress counters of TLPs that were counted as forwarded and then flushed are not
  specified, so after a flush the ingress counters are no longer compared.
* With TMO_LIMIT at 0 a quarantine ends at once.
* The overflow interrupt for host containment may or may not be sent, because the host is
  contained.
* Every other interrupt source is triggered only when its status goes from clear to set.
  A doorbell ring triggers only when the bit was clear at the start of the cycle, so a ring
  and a clear of a set bit in one cycle trigger nothing, and an unmask of a set bit
  triggers. The cut overrun triggers when some refused guest's overrun was 0, and the
  containment interrupt once per entry. An error report triggers its side's error
  interrupt only when its ERR_STATUS bit was clear at the start of the model's report
  cycle. The model's report cycle is not the bridge's, so a report within 16 cycles after
  a clear of its bit, or after a report of its type on the other side, and a report of a
  type whose count is open, may send a message or not.
* The pool-full interrupt and the overflow interrupt of a full ring are not matched to
  triggers, because the model does not time their statuses. They are bounded instead:
  one pool-full message after reset and one more for each clear of TRK_OVF bit 4, and one
  overflow message for each enabled or cut guest and one more for each clear of that
  guest's TRK_OVF bit 0. A clear while the last message may still be on its way allows a
  second one. Any message beyond these is an error. The tests that cause these statuses
  count their messages exactly. The epoch interrupt must follow its completion record.
* TRK_OVF bit 4 (pool full, bank 0) is compared only while no write can have waited for a
  bin since reset or its last clear: no wait predicted or possible, no STALL_LIMIT, and
  the regions of the epochs not yet drained at least 64 short of the pool. It then reads 0.
  In banks 1 to 7 it always reads 0.
* The scoreboard keeps the order of log writes and messages on H TX but does not check the
  LP turn in general, because the ports do not show when a write entered LP or whether a
  message waited at a boundary. ``irq_stream`` keeps messages waiting throughout a drain,
  so there records and messages must alternate.
* A message answers the oldest trigger of its vector. Later triggers before it may have
  coalesced into it. Only a trigger with no message after it is an error, and a message
  with no trigger waiting is one too, so a source that sends again while its status stays
  set fails.
* A shadow write held before a held CTRL write reaches the shadow in the cycle in which that
  CTRL write starts its commit. The model applies held writes in arrival order, so the
  commit takes the earlier write (``meet_commit_bound``).
* When the completion record may have waited in LP (H TX without posted credit, or carrying
  other TLPs since the cut), ``E`` lies earlier than ``T - 3`` by an amount that the ports do
  not show. The model then still refuses a cut that fires in ``T - 2`` or earlier and gives
  EPOCHS_CNT reads applied before ``T - 1`` no count for the epoch, while the bridge may have
  taken the cut and counted the epoch. Such a case fails rather than passes, and the tests
  that cut near the end of a drain keep H TX free of other traffic.
* A GUEST_EN write counts as a write from both sides only when each write enables byte 0.

Output signature
~~~~~~~~~~~~~~~~

At the end of every top-level test the testbench prints ``output signature <hex> over N
cycles``, a hash of every output of the bridge in every cycle after reset (credit returns,
error pulses and the TX pins, with data, dword count and prefix only in valid halves). It
checks nothing by itself. Two revisions that print the same signature for a test behaved
the same at the pins in every cycle of it, which is how the default build is compared with
release 1.1. The monitor's own process shifted the random stream of the testbench's other
processes when it was added, so every test's stimulus changed once then. Two x16 tests
failed with the new stimulus, and both were faults of the testbench
(``x16_random_guest_park`` read TRK_STATUS before its parked write reached the bin map, and
the model did not accept a completion that the specification makes late at a retirement).

With the monitor added to release 1.1's testbench as well, 166 of the 167 top-level tests
of release 1.1 printed the same signature on release 1.1's RTL and on the RTL with the x16
build, before the changes of release 1.2 to the interrupts, LP and the ID. The one left,
``reset_global``, starts from random register values, which fall differently when the set
of registers changes. Making the egress queues and TX framing one set of units for both
widths, and moving the x16-only logic of the one-lane builds into generate blocks, left
every signature of the one-lane builds unchanged.

Tests
-----

Tests are listed in ``dv/top/tests.txt`` with a fixed seed and a build: ``default``,
``notrk`` (``TRACKER_EN=0``) or ``noseg`` (``SEGMENT_EN=0``). The same test may run in
several builds, and the Build column names them (``both`` is default and notrk). Plusargs
choose a part of a test. A unit suite's ``tests.txt`` may name a build after the seed, whose
parameter overrides are then passed to the unit bench. The translation unit bench runs each
of its tests also in the ``noseg`` build.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Test
     - Build
     - Covers
   * - ``smoke``, ``smoke_random_state``
     - all three
     - One write and one read in each direction, ID from both BARs. Also from a random
       start state (default build).
   * - ``latency``
     - both
     - Posted-write latency from C RX to H TX, untracked, tracked on a new region and on the
       same region again. Each must be 10 cycles; the worst is the target figure.
   * - ``latency_pasid``, ``latency_pasid_notrk``
     - both
     - The writes of ``latency``, then writes with a PASID prefix with the chassis PASID
       table disabled and with an entry hit, into an untracked window, a tracked region
       seen before and a new tracked region. Each must take exactly 10 cycles.
   * - ``random_traffic``, ``random_traffic_inf``
     - all three
     - Random reads and writes both ways through all eight windows per side, window 0 in
       segment mode (not in ``noseg``) with two invalid segments and requests past the 32
       segments,
       3-DW and 4-DW forms both ways, requester-ID table off, on (with IDs not in it) and
       off again, random credit delays (finite), and in ``random_traffic_inf`` (default
       build) infinite credits.
   * - ``random_traffic_pasid``, ``random_traffic_pasid_inf``, ``random_traffic_pasid_notrk``, ``random_traffic_pasid_noseg``
     - all three
     - The phases of ``random_traffic`` with a quarter of the requests carrying a prefix, 8%
       of those not a PASID prefix, eight PASIDs and both PASID tables filled at
       random (about three entries in four valid, chassis entries with random guests), so
       that tagged requests hit, miss and meet duplicate keys. The PASID tables are
       enabled with the requester-ID table and disabled with it.
   * - ``random_traffic_noise``
     - default
     - ``random_traffic`` with its seed and ``+HEADER_NOISE``, so every 3-DW header on RX,
       request or completion, has a random padding dword and TD is set at random.
   * - ``fwd_headers``
     - default
     - A 16-byte read of each side (3-DW MRd) answered by one CplD whose padding dword is
       0xCBC1F348, one with TD set and no digest, and one with both. Besides the
       scoreboard's check, the test works out the forwarded header by hand (dword 0
       0x4A000004, the requester side's own ID and byte count 16, the original requester
       ID, tag and lower address, dword 3 zero). Then 2-dword writes and reads of each side
       with the same padding dword or TD, 3-DW to 3-DW (window 0) and 3-DW to 4-DW (window
       2), which must leave with TD clear and, as 3-DW headers, a zero padding dword.
   * - ``errors``
     - default
     - Each error of the forwarding path from each side: window miss (posted, read),
       requester ID not in the table, malformed at the header (size, byte enables, 4 KiB,
       unknown type), payload short and long (nullified), poisoned write and completion,
       I/O, configuration, locked and atomic requests, messages, register accesses of bad
       size or alignment, bus master enable clear, the egress side contained by software,
       a masked type. First-error log, status, counters and pulses checked per case.
   * - ``b2b``
     - default
     - One-beat TLPs at full rate from both sides at once.
   * - ``window_commit``
     - default
     - A tracked chassis window retranslated 24 times while writes and reads to it stream
       in. Then eight times a CTRL write followed at once by a write of XLAT_LO and reads of
       XLAT_LO, WSTATUS and XLAT_LO. When WSTATUS reads 1, the first read must return the
       value before the held write, and once WSTATUS reads 0 the register must hold the new
       value. At least one trial must see the commit in progress.
   * - ``err_ranking``
     - default
     - TLPs that fail two checks, from each side: a poisoned write that misses, a read and a
       write that miss toward a side without bus master enable, a read that misses toward a
       contained side, a poisoned register write of three dwords, a poisoned message with
       data (DROP_P counts 1 and MSG 0), I/O and configuration reads of two dwords, a
       FetchAdd of four dwords and a CAS of three (malformed, no answer) and a CAS of eight
       (UR). Then with the host at 128-byte payloads, a 256-byte chassis write that misses
       and a 256-byte completion to a tag that is not live, both ERR_OVERSIZE. Each case
       checks the first-error log against the type it expects.
   * - ``np_odd_completions``
     - default
     - A host read owed 5 bytes answered first by a completion of three dwords
       (ERR_CPL_MISMATCH), a read answered first by a CplDLk and a CplLk
       (ERR_CPL_UNEXPECTED), each then completed by its good completion. A read left to
       expire, then a completion with a wrong requester ID in its quarantine
       (ERR_CPL_UNEXPECTED) and one with the right ID (ERR_CPL_LATE). A read of 33 dwords
       with byte enables 0b1000 and 0b0001 (126 bytes) against a 128-byte max read request
       on both sides gets UR and ERR_OVERSIZE.
   * - ``mem_space_off``
     - default
     - ``cfg_mem_space_en`` cleared on one side at a time. On the host, whose BAR range lies
       in host window 6, a write to a scratchpad address and a read of ID are forwarded to
       the chassis (FWD_P counts 1, the read gets the chassis's data). On the chassis, whose
       BAR range is in no window, the write is ERR_UR_WIN_MISS and the read gets UR. With the
       bit set again, the scratchpad holds its old value.
   * - ``epoch_vector_masked``
     - default
     - The host's epoch vector masked, then three times a tracked write and a cut once the
       previous epoch's completion record was seen on H TX. EPOCH must grow by 3, the cut
       overrun bit of TRK_OVF stay 0 and the vector be pending in the PBA. The unmask sends
       the owed message.
   * - ``reg_collision``
     - default
     - Writes from both sides to one register in one cycle, a read meeting a write, a
       doorbell ring meeting the clear of the set bit, both ways. The bit must stay set and
       send no second message.
   * - ``doorbell_order``
     - default
     - Design review case DR7: data then doorbell or scratchpad from one side, the other
       side polling, with credit backpressure.
   * - ``mps_mismatch``
     - both
     - Design review case DR9: max payload and max read request mismatches, the
       configuration error, an oversize write dropped, an oversize completion dropped and
       its read timed out, an oversize read refused. Then the mismatch on both sides, with
       the chassis's IRQ_ERROR on a vector of its own: one count and a first-error log with
       side 0, one correctable pulse and one error message on each side for a max payload
       and for a max read request mismatch, the same with
       either side's vector masked in VCTRL (its PBA bit set, its message sent on the
       unmask), and no pulse and no message with ERR_CFG_MISMATCH masked. Each of these
       rounds clears the mismatch's ERR_STATUS bit first, and one more round without the
       clear must pulse both sides and send no message.
   * - ``link_down_cut``
     - default
     - Design review case DR1: the chassis link drops at each beat of a 17-beat write that
       is already leaving on H TX. Containment is left and the next write must pass.
   * - ``cpl_link_down``, ``cpl_link_down_host``, ``cpl_link_down_held``
     - all three
     - Design review case DR1: a host read of 1,024 bytes is answered by one 17-beat
       completion, cut through to H TX, and the chassis link drops at each beat from 1 to 16
       (in the host variant the roles of the two sides are swapped). The completion must
       never leave whole, and must leave nullified when the drop comes at beat 10 or later,
       when it is already on TX. The read must end with one CA for all 1,024 bytes, after
       the nullified completion. TMO_CNT, LATE_CNT, FWD_CPL, DROP_CPL and the link-down
       error count must move as the model says (the completion is late up to beat 3), no
       tag may stay live after the exit, and a write and a read from each side must then
       get through. In the held variant H TX has no posted credit for 200 cycles and a
       chassis write waits ahead of the completion, so the completion has not started on TX
       when the link drops. It may then leave nullified or not at all, and the CA must
       follow it.
   * - ``contain_beat_write``, ``contain_beat_write_host``
     - all three
     - Design review case DR1: the host writes CONTAIN so that it is applied in the cycle of
       beat k of a 17-beat chassis write, for k from 0 (its first beat) to 17 (the cycle after
       its last), and in the host variant the chassis contains the host under a host write.
       The write must be dropped as arriving from a contained side at k = 0 and leave whole
       from k = 1 on, with ERR_CONTAINED_DROP, FWD_P and DROP_P of the contained side
       moving to match. The side is then released and traffic must pass both ways.
   * - ``contain_beat_cpl``, ``contain_beat_cpl_host``
     - all three
     - As ``contain_beat_write`` for the 17-beat completion of a read from the other side,
       the only read live. At k = 0 the completion arrives from a contained side, from k = 1
       to 3 it is late, and both end the read with a CA for 1,024 bytes and one timeout
       count. From k = 4 the completion must end the read and no CA may follow. No TLP may
       leave nullified. These outcomes are checked by the test, because the model leaves a
       multi-beat completion that races a containment open.
   * - ``tracked_link_cut``
     - noseg, default
     - Design review case DR1: a 1,024-byte write of guest 0 or 2 into tracked chassis
       window 1 is cut by a chassis link drop at each beat from 1 to 16, and the host cuts
       the guest one cycle before the cycle in which the link is seen low, in that cycle,
       one cycle after it and 20 cycles after it (64 cases). The epoch's producer index,
       completion record and epoch interrupt must be on H TX within 1,500 cycles of the
       cut, without overflow. A one-dword write to another page of the region must be in
       the log, and the cut write's page only when a one-dword write before it dirtied that
       page (every second case). After the last drop a whole write of each guest must be
       logged.
   * - ``link_flap_full``
     - default
     - Design review case DR2: chassis link down and up with full host-bound queues and
       host credits withheld, then saturating traffic.
   * - ``link_first_credit``, ``link_first_credit_host``
     - default, x16
     - The chassis link (host link in the host variant) falls, rises 20 cycles later in
       cycle U, and the full credit amounts must be on the RX credit outputs in U + 1. After a
       second fall the link is up in one cycle U2 alone, so it falls again in U2 + 1, the
       cycle in which the first return is due. The credit outputs must read zero in every
       cycle with ``link_up`` low and carry the full amounts once in the cycle after the
       last rise. What they carry from U2 + 1 on must add up to exactly the full amounts.
       Then containment is left and a write and a read from each side must get through.
       The x16 variants are ``x16_link_first_credit`` and ``x16_link_first_credit_host``.
   * - ``link_first_tx``, ``link_first_tx_host``
     - default, x16
     - A 256-byte write from the host (from the chassis in the host variant) is first sent
       with the link up and must leave 10 cycles after it arrives, in five beats (three in
       the x16 build). Then, for each beat k of the same write, the egress side's link falls
       in the cycle in which beat k is due. The beats before k must be on the pins, TX must
       be idle from that cycle on, and the write must never leave whole or nullified, even
       after the link returns. ERR_CONTAINED_DROP must not move, because the write no
       longer waits in a queue, and the sender's RX credits must all come back. The x16
       variants are ``x16_link_first_tx`` and ``x16_link_first_tx_host``.
   * - ``reset_first_tx``, ``reset_first_credit``, ``reset_first_both`` and their ``_host``
       and ``x16_`` variants
     - default, x16
     - A global reset falls in a cycle in which something is due on the pins, and rst_n
       stays low for 1, 2, 3 and 4 cycles in turn. In ``reset_first_tx`` that is the first
       beat, with its PASID prefix, of a 256-byte write from the host on C TX (from the
       chassis on H TX in the host variant, in the low half in the x16 build). In
       ``reset_first_credit`` it is the posted header credit return of a 256-byte write
       from the chassis (from the host) on its own RX. In ``reset_first_both`` it is a cycle
       in which both ports return credit and send a beat while 24 writes of 4 to 256 bytes,
       one in three with a PASID prefix, stream each way. The cycle is taken from a
       reference run of the same stimulus after the same reset and setup, and the replay
       must show the reference's pins up to the reset. In every reset cycle both ports must
       show ``tx_valid`` and ``tx_prefix_valid`` low and every RX credit output at zero.
       After the reset the first RX credits must be on both ports in cycle 257, and a write
       and a read from each side must get through. A tx write must never leave. The rows
       ending in ``_from2`` run the same from resets of 2 cycles on, and
       ``x16_reset_first_both_from3`` from resets of 3 cycles on. ``reset_first_both_pfx``
       and ``x16_reset_first_both_pfx`` run the stream with seeds whose one-cycle reset
       meets a prefixed first half at translation's route stage, whose FP prefix register
       has no reset and keeps the prefix beside the cleared valid. No bound assertion may
       fire.
   * - ``reset_global``, ``reset_link_h``, ``reset_link_c``
     - default
     - Each reset alone in the middle of traffic, three times, and the first access in the
       first cycle the returned credits allow.
   * - ``reset_sweep``
     - both
     - Two global resets, the first from a random start state and the second after tracked
       writes to 200 regions, each with the chassis link held down through it. The first RX
       credits of the host are on its pins in cycle 257 after the reset, and its first
       register read goes in the first cycle they allow. The host programs the tracker and a
       tracked chassis window, then the chassis link comes up with a tracked write waiting:
       the chassis's first credits follow the rise of ``link_up`` by one cycle, the write goes
       in the first cycle they allow, and it is in its epoch's log. Tracking cannot be
       switched on earlier, because after a global reset the tracker is programmed by writes
       that themselves wait for credits.
   * - ``nullify_restore``
     - default
     - 120 nullified writes in a row (payload shorter than Length, cut through) against 8
       host posted header credits, then good writes. The host controller returns no credit
       for a nullified TLP, and at the end the headers it counts as charged must equal the
       ones it accepted.
   * - ``contain_release``
     - default
     - The host link goes down and up, the contained host reads its own registers, its
       writes and reads are dropped, and it leaves containment by writing 0 to its own
       CONTAIN bit. Then both links go down together and each side releases itself.
   * - ``queued_read``
     - default
     - 256 chassis reads live toward the host and one more, original tag 5, waiting for a
       tag when the chassis link drops. After retraining, the host writes 0 to the chassis
       CONTAIN bit and polls until it reads 0, and the chassis reads again with tag 5. The
       old read must never leave on H TX, its NP credit must be back at C RX, and the new
       read must get the data at its own address.
   * - ``contain_flush``
     - default
     - H TX without credit holds forwarded writes, chassis reads, completions of host reads
       and a doorbell message when the chassis contains the host. Nothing queued reaches
       the host, each queued chassis read is refused with UR, C RX gets back every credit
       before H TX moves, and ERR_CNT of ERR_CONTAINED_DROP grows by the number of dropped
       writes and refused reads. Then the contained host reads a register once its credits
       are granted, IRQ_CONTAIN reaches it, and the chassis releases it.
   * - ``contain_retire``
     - default
     - 16 host reads of 4 to 88 bytes outstanding toward the chassis when the chassis link
       drops. Each ends with a CA for its bytes, no two in one cycle, and TMO_CNT counts
       16. After the chassis is released, a completion for a retired tag is late
       (LATE_CNT 1), and after one timeout period 16 new reads are answered.
   * - ``contain_quarantine``
     - default
     - 16 chassis reads outstanding toward the host when the chassis link drops. LIVE falls
       to 0, TMO_CNT stays 0, the 16 host completions that follow are late, and no answer
       reaches the chassis after its link returns.
   * - ``contain_long_write``
     - default
     - Two 1,024-byte chassis writes wait in H's FP for a posted header credit. One credit
       is granted and the host contains itself while the first write is on H TX. The first
       leaves whole and the second never starts.
   * - ``contain_exit_idle``, ``contain_exit_busy``, ``contain_exit_queued``
     - both
     - All 256 tags toward the chassis live when the host contains the chassis and writes 0
       to CONTAIN right after. The chassis polls CONTAIN every second cycle, and every poll
       applied from the specification's latest exit cycle max(W + 1, C + 16, R + 3) on must
       read 0. With an idle H TX port (the timeout's error interrupt masked) h is 0. In the
       busy case the host reads its own registers every second cycle and the chassis rings
       host doorbells, and h is bounded by the host's reads and the beats of other TLPs on
       H TX. In the queued case 32 chassis reads wait in H TX's NP queue behind 256 live tags
       toward the host, and each drop counts in h. Every read ends with a CA and TMO_CNT
       counts 256.
   * - ``contain_drops``
     - both
     - The host contains the chassis while a chassis doorbell message waits in C TX's LP
       (posted grants withheld): MSIX_DROP of C counts 1. Then the chassis contains the host
       while an epoch's record, producer index and completion record, its epoch interrupt
       and a host doorbell message wait in H TX's LP, 1,600 cycles after the cut: LOG_DROP
       of H counts 3 and MSIX_DROP 2 (without the tracker 0 and 1). Each count must equal
       the model's, which must know it. The next epoch's completion record declares
       overflow, and a write clears each counter.
   * - ``contain_drain_ovf``, ``contain_drain_ovf_link``
     - default
     - Design review case DR25. Tracked writes to 96 dense regions of chassis window 1,
       then H TX without posted credit and four forwarded writes waiting in FP, then a cut.
       Once RING_PROD stops moving (400 slots in LP) and TRK_STATUS shows the drain still
       running, the chassis contains the host by CONTAIN, or the host link goes down and
       up. The host is released and the rest of the drain leaves. The producer index counts
       slots that the flush dropped, and the epoch's completion record must carry the
       overflow flag. The records that landed must name only pages of the epoch, and the
       test fails if none were read. The test also fails if no record write was dropped or
       the model does not require the flag. Both failed on the RTL before the fix of DR25
       with ``tracker: epoch 0 lost records but declares no overflow``.
   * - ``contain_crec_ovf``
     - default
     - Guest 0 writes one page in each bitmap word of 49 regions of chassis window 1 (49
       full records, 31 record writes of 128 bytes), H TX has 8 posted headers and 400 data
       credits and loses them to forwarded writes, and a GUEST_CUT write cuts the guest.
       Once RING_PROD stands at 245 and the drain still runs, the chassis contains the host
       while the host reads EPOCHS_CNT in the four cycles from W on. Chassis reads applied in
       W + 1 to W + 4 place E, and posted credit returns 100 cycles later. The record, made
       after the flush, must carry the overflow flag, and LOG_DROP must count every log write
       of the epoch that did not leave (32). The host's own reads are not compared, because
       the containment orphans them.
   * - ``contain_crec_sweep``
     - default
     - A drain of four short records with nothing else on H TX places E from its record's
       TX cycle. Then, each from reset, the host contains itself with the CONTAIN write
       applied from E - 4 to E + 4, while chassis reads of EPOCHS_CNT are applied in every
       cycle around E. The flag must be set when the reads and T give E >= W and clear when
       they give E <= W - 1. A record that does not leave must leave LOG_DROP at the count of
       the epoch's log writes not seen and EPOCHS_CNT counting the epoch. Both sides of the
       boundary must be decided. A record whose flag is taken when it is built, before LP
       takes it, fails both with ``tracker: epoch 0 lost records but declares no overflow``
       (the sweep at W = E - 2 and E - 1). ``x16_contain_crec_ovf``
       and ``x16_contain_crec_sweep`` run the same cases in the x16 build.
   * - ``prefix_table``, ``prefix_table_notrk``, ``prefix_table_noseg``
     - all three
     - Each row of the prefix table of the interface specification, from each side: a
       tagged write and read with the PASID table disabled (prefix unchanged), with an
       entry hit (translated PASID, Execute and Privileged bits kept, both read cases), with
       no entry and with the entry's PASID from another requester (write dropped, read UR,
       ERR_UR_PASID with FIRST_INFO bit 9 and FIRST_PFX), untagged write and read with the
       table enabled, a prefix that is not a PASID prefix on a write, a read and a message
       (ERR_UR_PREFIX), messages with a PASID prefix and without (consumed and counted), a
       completion with a PASID prefix and with another prefix (ERR_MALFORMED on the
       completer's side, the read then completed by the proper completion), a register
       write and read with a PASID prefix that misses the enabled table (served), and an
       I/O read with a PASID prefix (ERR_UNSUP_TYPE). Counters are read after the refusals
       and the messages. The default fatal enables are kept off, so no case contains a
       side.
   * - ``prefix_reserved``
     - default
     - A tagged write with reserved bits [21:20] set, from each side, with the table
       disabled and with an entry hit (bits sent as zero), and with no entry (FIRST_PFX
       holds them).
   * - ``prefix_pasid0``
     - default
     - From each side, 24 requests back to back, one read in three, alternating between
       untagged and tagged with PASID 0 in both orders, with the table disabled and then
       with an entry that maps PASID 0 to 5. Each must leave with its own prefix state.
   * - ``prefix_boundary``
     - default
     - A PASID table write from the other port in cycle S, applied in W = S + 7, and
       tagged writes whose first beat is on the RX pins in W - 2, W - 1, W and W + 1, from
       each side. The write changes the entry's translated PASID, the enable off and on,
       the entry's valid bit off and on, and the entry's source PASID. The writes before W
       must use the old state and the others the new. The test checks that every TLP
       arrived in its planned cycle.
   * - ``rid_boundary``, ``rid_boundary_noseg``
     - noseg, default
     - A requester-ID table write from the other port in cycle S, applied in W = S + 7,
       and writes, then reads, into window 2 whose first beat is on the RX pins in W - 2,
       W - 1, W and W + 1, from each side. The write changes the entry's translated ID, the
       enable (XCTRL bit 0) off and on, the entry's RID_VALID bit off and on, and the
       entry's source ID away and back. The outcome of each request (translated ID, the
       bridge's own ID or UR) comes from the model's state before the write for W - 2 and
       W - 1 and after it for the others, and the two states must give different outcomes.
       The test checks that every TLP arrived in its planned cycle and that ERR_CNT counts
       exactly the refused ones.
   * - ``segment_boundary``
     - default
     - The same probes into segment 4 of window 0 in segment mode (64 KiB segments), from
       each side. The write changes the entry's SEG_LO base, its SEG_HI base (3-DW to 4-DW
       form and back) and its valid bit off and on. Each request leaves with the model's
       old or new address as above, or is a window miss.
   * - ``prefix_duplicates``
     - default
     - Entries 3, 7 and 20 with one key and entries 0 and 1 that differ in the requester ID
       or the PASID, from each side. A write and a read must take entry 3's PASID, then 7's
       once 3 is invalid, then 20's, and miss once all three are invalid.
   * - ``prefix_guest``
     - default
     - Tracked chassis writes: window 1 with guest 0, window 3 with guest 5, PASID entries
       with guest 0 and with guests 1 to 7. Writes of guest 0 (by window or by entry) must
       be recorded in the epoch's log, and writes of guests 1 to 7 (by window, by entry, and
       by window when tagged with the table disabled or untagged with it enabled) must not.
   * - ``np_random``
     - default
     - Random reads both ways, split at 64 and 128 bytes, out of order across tags.
   * - ``np_all_tags``
     - default
     - All 256 tags live with reads waiting, LIVE read back, posted writes passing.
   * - ``np_faults``
     - default
     - Wrong byte count, lower address and requester ID, short and long payloads, UR and
       CA status and poisoned data, single and split.
   * - ``np_timeout``
     - default
     - Completions from 3 cycles before to 3 cycles after the first late cycle, prescaler 1.
       Those before it must complete the read and the others must end in a timeout
       completion. Then design review case DR3: every tag live and a read waiting, a tag
       expires and its completion arrives one cycle after the first late cycle. The late
       completion is dropped, and the waiting read takes the tag after the quarantine and
       gets its own answer.
   * - ``order_cpl_expiry``
     - default
     - A one-beat partial completion of a host read in the last cycle in which it is not
       late, host completion credits used up. The host gets the partial completion, then a
       CA for the remaining 96 bytes.
   * - ``order_posted_expiry``
     - default
     - Chassis writes that enter FP two, one and zero cycles before an expiry, host posted
       credits used up. The timeout completion leaves after all three.
   * - ``order_busy_expiry``
     - default
     - A five-beat completion whose header is checked in the cycle before its tag expires,
       good and then nullified. The good one answers the read, the nullified one leaves a
       CA for all 256 bytes.
   * - ``order_nullified_split``
     - default
     - A read split in two with the first part nullified. The second part is dropped as a
       mismatch and the read ends with a CA for all 128 bytes.
   * - ``order_cut_in_flight``
     - default
     - Tracked writes held in FP (host posted credits used up) when a register cut fires.
       Log records, producer index, completion record and epoch interrupt reach the host
       after the epoch's last data write.
   * - ``order_msix_stalled``
     - default
     - As above, with two host doorbells rung while the completion record waits. The epoch
       interrupt still follows the completion record.
   * - ``order_nullified_credit``
     - default
     - 24 nullified completions back to back with one host completion credit. Every read
       is answered after them, and the headers the controller counts as charged equal the
       ones it accepted.
   * - ``order_tag_wait``
     - default
     - Host reads waiting for a tag with all 256 live. Host writes to the chassis and the
       completions of chassis reads keep leaving on C TX.
   * - ``read_bw``
     - default
     - Read throughput target.
   * - ``tag_reuse_release``
     - default
     - 512-byte reads with a 512-byte max payload on both sides, all 256 tags live and 16
       reads waiting. The reads are answered back to back, mostly with one nine-beat
       completion each, so every waiting read takes a tag freed a few cycles earlier by a
       last beat.
   * - ``tag_reuse_timeout``
     - default
     - 320 host reads, one every other cycle, none answered, tick every 4 cycles and
       TMO_LIMIT 200. The last 64 take tags as their quarantines end, and every read ends
       with a timeout completion.
   * - ``expiry_fair``
     - default
     - Tags 0 to 127 used once, then 900 host reads that all time out, tick every cycle and
       TMO_LIMIT 40. Tags 128 to 254 come due before tag 255, and the low tags keep coming
       due while it waits. From the cycle tag 255 is due, at most 255 other timeout
       completions (and 8 already on their way) may reach H TX before its own. The bound of
       the specification counts held cycles, which the ports do not show, so the test
       counts the expiries that one sweep allows instead.
   * - ``expiry_order_sweep``
     - default
     - Tick every 1,200 cycles and TMO_LIMIT 1. 256 host reads go live before the first
       tick, and the reads on tags 1, 5, 9 and so on are answered, so 192 scattered tags
       (0 and 255 among them) come due on one tick. 124 reads sent after the tick take the
       answered tags and come due one tick later, as the first quarantines end, and the
       last 60 take released tags. The host's error vector is masked so that H TX carries
       only the timeout completions. Every timeout completion must leave in the pick
       reference's order, each the same number of cycles after its predicted expiry, and
       the released tags must be taken in the predicted release order.
   * - ``expiry_order_contain``
     - default
     - As ``expiry_order_sweep`` with 32 reads after the tick, and the chassis contained
       near the middle of the sweep. The 32 tags become due at once, so those ahead of the
       pointer expire in their turn and the others after the wrap, at the predicted cycles.
   * - ``expiry_order_hold``
     - default
     - All 256 tags due on one tick while the host withholds its credits for the first 120
       cycles of the sweep and the chassis then sends 40 writes toward the host, with the
       host's error messages left on. The sweep must take 100 cycles or more beyond 256,
       and the timeout completions must still leave in tag order.
   * - ``expiry_order_reset``
     - default
     - A global reset 100 cycles into a sweep of all 256 tags, then the scattered sweep of
       ``expiry_order_sweep``, which must start at tag 0 again.
   * - ``expiry_order_probe``
     - default
     - The scattered sweep with completions on C RX for two tags in its middle, at their
       predicted expiry cycle minus 6 (the read must complete) and minus 5 (late). A known
       issue of the model (see Reference model).
   * - ``window0_flat``, ``window0_flat_default``
     - noseg, default
     - Window 0 of both sides with its segmented bit written, shifts 16, 12, 5 and 63, a
       segment table with entries 5 and 17 invalid, and window 7 laid over window 0 from
       segment 32 on. A write and a read into each of the first 40 segments and at each
       shift's boundaries, then the same with the bit clear. Without the segment table
       every request must be translated as by a plain window 0 and every read answered
       with data. With it, the reads into invalid segments and past the 32 must get UR and
       never reach window 7. BUILD, window 0's CTRL and two segment entries are read back.
   * - ``cov_paths``, ``cov_paths_noseg``
     - all three
     - Paths the other tests left unreached (see Coverage). In ``noseg`` without its segment
       window part.
   * - ``tag_bound_completion``
     - default
     - All 256 tags toward the chassis live and one read waiting. In 24 rounds one read
       ends with a completion (one or nine beats, every third with UR status), and the
       waiting read must carry that tag at exactly ``e + 9``, because no other tag is free.
       Then two reads are sent once a tag is freed, so that they carry it about 8 and 30
       cycles after ``e + 9``.
   * - ``tag_bound_quarantine``
     - default
     - 256 host reads, one every other cycle, none answered, tick every 2 cycles and
       TMO_LIMIT 255, so every tag expires and is released alone. One read waits and must
       carry the first tag at exactly ``q + 3``. Twelve reads sent once the second release
       is due reach C TX 4 to 15 cycles after the first cycle their tags may be reused, and
       must take the tags in the order they were freed.
   * - ``msix_rewrite``
     - default
     - Posted credits of one TX port used up, a doorbell of that side rung by the peer, and
       the vector's address (two dwords) rewritten 2, 3, 4, 5, 12 and 40 cycles after the
       ring is applied, with its data one cycle later, on each side. The message waits in
       LP and, once credit returns, must carry the entry of ``N + 4``: both new at 2, new
       address with old data at 3, both old from 4 on. The scoreboard must have known the
       LP cycle of every message.
   * - ``msix_rewrite_lp_full``
     - default
     - Chassis posted credits used up, four chassis doorbells rung to fill its LP, then a
       fifth. The fifth vector's entry is rewritten while its message waits for room, and
       the message must carry the new entry.
   * - ``msix_rewrite_lp_full_h``
     - default
     - The same on H TX: host posted credits used up, a cut whose record write, producer
       index, completion record and epoch interrupt enter LP, then 28 host doorbells, so
       that LP holds exactly 32 TLPs. Doorbell 20 is rung next, its entry is rewritten while
       the message waits, and the message must carry the new entry.
   * - ``contain_race``
     - default
     - One host read live toward the chassis, whose one-beat completion is on C RX from 6
       cycles before to 1 cycle after the cycle W in which the host's CONTAIN write for the
       chassis is applied. The read must get the forwarded completion up to W - 4 and a CA
       from W - 3 on, as the interface specification's example gives it. Then the same with
       two-dword reads whose completion carries the first dword: the read must end with a
       CA for 4 bytes up to W - 4 and for 8 bytes from W - 3 on.
   * - ``err_flood``
     - both
     - The chassis sends a bad completion in every cycle for 1,200 cycles (six timeout
       periods of 200 cycles): byte counts that do not continue a live read, requester IDs
       that no read carries, tags with no read, and a TLP of an unknown type every 50th.
       Meanwhile 160 host reads toward the chassis go live in waves and time out. The
       host's error vector is masked so that nothing holds an expiry back, so each read's
       CA must be on the H TX pins exactly 6 cycles after the model's expiry, which lies
       within one sweep of the tracker tags of its earliest expiry. ERR_CNT of the unexpected, late and mismatch types adds
       up to the completions sent, UNEXP_CNT, LATE_CNT, TMO_CNT and the malformed count
       match, and the first-error log keeps the lone completion sent before the flood.
   * - ``msix_mask_in_flight``
     - default
     - The host rings a chassis doorbell and the chassis masks its vector 0 to 4 cycles
       later, twice per distance. No message leaves while the vector is masked and its PBA
       bit reads 1. The entry's address and data are rewritten, and after the unmask exactly
       one message leaves, with the new entry. Then the same with the chassis's function
       mask set on its pins 0 to 3 cycles after the ring is applied.
   * - ``tag_reuse_contain``
     - default
     - All 256 tags toward the chassis live, tick every cycle and TMO_LIMIT 250, when the
       host contains the chassis. Every read ends with a CA, the host releases the chassis,
       and 32 new reads take tags as the quarantines end.
   * - ``tracker_random``
     - both
     - Random tracked and untracked writes with register cuts from both sides, then timer
       cuts with a period.
   * - ``tracker_cut``
     - default
     - A register cut and a timer cut in the cycle a write to a new region is decoded, and
       one cycle either side.
   * - ``tracker_pool``
     - default
     - All 256 bins taken, then new regions in the next epoch while the old one drains.
   * - ``tracker_ring``
     - default
     - The ring fills in the middle of an epoch's records.
   * - ``tracker_overrun``
     - default
     - A cut while the previous epoch drains.
   * - ``tracker_window``
     - default
     - A tracked window moved within an epoch, 20 writes before and 20 after the commit.
   * - ``tracker_remap``
     - default
     - Tracked window 2 at translated base A, a write to offset 0x1000, a commit of base B
       under untracked traffic both ways, a write to offset 0x2000. The epoch's log must
       name exactly the host pages A + 0x1000 and B + 0x2000.
   * - ``tracker_epoch_overflow``
     - default
     - The ring fills while epoch N drains and sets the sticky overflow. All 256 bins then
       hold pages of N+1, and a write to a 257th region is discarded at once. Software
       clears the sticky status before the next cut, and N+1's completion record must
       still carry the overflow flag (TRK_OVF bits 2 and 3, DISCARD_CNT). The epoch after
       it must not.
   * - ``tracker_reset``
     - default
     - A global reset in traffic, then tracked writes during the tracker's initialization.
   * - ``tracked_tput``
     - both
     - Tracked throughput target.
   * - ``drain_dense``, ``drain_sparse``
     - default
     - Drain target with 256 dense bins, and with half of them sparse.
   * - ``guest_cut_alloc``
     - default
     - Guest 2 cut by its own CUT register in the decode cycle of guest 1's write to a new
       region, and one cycle either side. The write must be reported in guest 1's epoch.
   * - ``guest_handover``
     - default
     - Guest 3 holds all 256 bins in epoch 0 and is cut. Guest 4, never cut and so at the
       same parity, writes 96 new regions that take the bins guest 3's drain frees.
   * - ``guest_parked``
     - default
     - Guest 6 holds all 256 bins. A write of guest 5 to a new region parks (TRK_STATUS
       bit 3 must read 1 in banks 0 and 5), then guest 6 is cut and its drain serves it.
   * - ``guest_stop``
     - default
     - Guest 2's own enable cleared 40 cycles into a stream of 120 of its writes. EPOCH of
       bank 2 must have advanced by one and GUEST_EN read 0xFB. The enable is set again
       (EPOCH unchanged) and 20 more writes are recorded in the epoch the clear opened.
   * - ``guest_pasid_rewrite``
     - default
     - Chassis PASID entry 1 rewritten from guest 1 to guest 7 in the middle of 40 writes
       through it, one a cycle. Guests 1 and 7 are cut together and each must report
       exactly its own writes.
   * - ``guest_cut_all``
     - default
     - 32 bins for each of the eight guests, all cut with one GUEST_CUT write of 0xFF, and
       new writes of every guest during the drain. Guest 7's ring has 16 slots, so its
       epoch must overflow its ring.
   * - ``guest_word_rate``
     - default
     - DR21. Guest 2 holds 32 bins with pages in word 0 and is cut at epoch 0 while guest 1
       (parity 0) sends 3,000 one-beat writes back to back into word 0 of one region. Guest
       2's completion record and interrupt must be on H TX within 1,500 cycles of the cut.
   * - ``guest_sparse_dense``
     - default
     - DR22. Guests 0 and 1 cut together, guest 0 with one page and guest 1 with 120 dense
       bins. Guest 0 is cut again at once, writes the same page in its next epoch of the
       same parity, and both epochs must report it.
   * - ``guest_late_park``
     - default
     - DR23. Guest 1 holds all 256 bins in its current epoch, and guest 0 is cut in the
       decode cycle of its write to a new region. The write must be discarded, guest 0's
       completion record must declare overflow within 2,000 cycles of the cut without a cut
       of guest 1, DISCARD_CNT of bank 0 must read 1 and GUEST_OVF 0x01.
   * - ``guest_late_park_freed``
     - default
     - DR23 after bins have been freed. Guest 0 first records five regions and drains, so
       its five bins return to the pool. Then the ``guest_late_park`` case runs. Guest 0's
       completion record and epoch interrupt must be on H TX within 1,500 cycles of the cut
       (the requirement's drain time, since its closing epoch holds no bin) with the overflow flag, and
       EPOCH of bank 1 must be unchanged. DISCARD_CNT of bank 0 and GUEST_OVF must match the
       model (one discard, guest 0 alone). ``+FREED=n`` sets the number of regions.
   * - ``guest_enables``
     - default
     - DR24. Reset values of GUEST_EN, TIMER_GUESTS, TRK_CTRL and a bank 1 register, writes
       with the master enable clear, set and cleared again (no cut, EPOCH unchanged), an
       own-enable clear that cuts and a set that does not, and an own-enable clear while
       guest 0 drains 120 dense bins, which must be refused (GUEST_EN, GUEST_OVERRUN and
       TRK_OVF bit 1).
   * - ``guest_contain``
     - default
     - DR25 with two guests. Guest 1's dense epoch is cut while H TX has no posted credit,
       the host is contained while its records wait in LP, and guest 0 has six pages in its
       current epoch. Guest 1's completion record and guest 0's next one must both declare
       overflow. As in ``contain_drain_ovf``, the records of guest 1 that landed must be
       read and name only its written pages.
   * - ``guest_random``, ``guest_random_2``, ``guest_random_notrk``
     - both
     - Six rounds of random traffic and tagged and untagged tracked writes of all eight
       guests (window guests drawn at random), with bank cuts, GUEST_CUT writes, own-enable
       toggles and timer cuts of a random TIMER_GUESTS set between them. Only guests that
       do not drain are cut, so that no cut meets the end of a drain. After each round the
       drains are waited out and RECORDS_CNT and DISCARD_CNT of every guest are read, and at
       the start CTRL of the tracked windows is read back (without the tracker the tracked
       bit and guest must read 0). The test fails if no counter read was compared.
   * - ``random_guest_park``, ``random_guest_park_2``
     - default
     - A random filler guest holds 160 to 224 bins for the whole run. In each of eight
       cases two other guests, a drainer and a parker, take the rest of the pool (the
       parker up to 8 bins), so the pool is full with no drain. One to three writes of the
       parker to new regions then park, with a few writes of the filler to its own regions
       behind them. Once the chassis holds every posted header credit but those of these
       writes, the first parked write heads the descriptor queue, and TRK_STATUS bit 3 must
       read 1. In the x16 build the writes that filled the pool can still be queued for the
       bin map for tens of cycles after they arrive. The drainer and the parker are cut in
       one cycle, by GUEST_CUT, by clearing both own enables or by a timer cut. Each parked
       write must be reported in the parker's closing epoch or be covered by its overflow.
       After the drains the parker's sticky overflow is cleared and the counters of both
       guests are read, and at random cleared. The test prints how many parked writes met
       the case and fails if none did or no counter read was compared. Every chassis write
       before the parked ones must arrive within 4,000 cycles, unless the model parks one
       because its slots are taken. Such a write is released: the test prints its key,
       its four rows and the stash with the keys that hold them, checks TRK_STATUS bit 3,
       and cuts the guests whose keys hold its slots (other than its own guest where it
       can). After their drains it writes one page in each of their old regions again, so
       the pool is as full as before, and waits again, up to six times. The released
       write keeps its epoch, and once every guest has drained at the end, its page must
       be reported there unless that epoch declares overflow. If the chassis
       stalls where the model predicts no wait, the test reports it, cuts every guest
       twice and then writes 256 new regions of one guest, which tells a lost bin from a
       refused one. The same happens without an error after a write whose wait the model
       could not tell. The test prints the waits it released. ``+CASES=n`` sets the number
       of cases and ``+CUT_BY=n`` the kind of cut (0 GUEST_CUT, 1 own enables, 2 timer).
       It has no ``notrk`` variant, which has no tracker, and no ``noseg`` one, because it
       does not use window 0.
   * - ``binmap_slot_wait``
     - default
     - A write of guest 3 to window 1 waits for a slot with 244 bins free. The test
       finds, by Gaussian elimination over the row hashes of key bits [35:0], twelve
       keys of guest 2 with the same four rows as guest 3's key (their regions differ by
       combinations whose rows are zero, and by one that cancels the rows of the guest
       bit). Window 1's translation is set to each region before its write. The twelve
       writes fill the four rows and the stash, so the model must park guest 3's write
       and TRK_STATUS bit 3 must read 1. Then 64 writes of guest 2 to a region with a
       bin queue behind it. In the first part guest 2 is cut, and its drain frees the
       slots. The chassis writes must then all arrive, TRK_STATUS bit 3 must read 0, and
       guest 3's page must be reported in its open epoch without overflow. In the second
       part STALL_LIMIT is 400 cycles. The waiting write must be discarded, so the
       chassis writes arrive, guest 3's sticky overflow is set, its DISCARD_CNT reads 1,
       its page is missing and its epoch declares overflow. In the third part the sticky
       overflow is still set and STALL_LIMIT is 0 again, so the model discards guest 3's
       write at once, and the bridge must not wait (TRK_STATUS bit 3 reads 0, the chassis
       writes arrive), must count the discard and must declare overflow for the epoch.
   * - ``guest_tput``, ``guest_tput_notrk``
     - both
     - Tracked throughput target with eight guests.
   * - ``guest_drain``
     - default
     - Drain target of eight guests cut at once.
   * - ``meet_disabled_cut``
     - default
     - Guest 3's own enable cleared after six writes, then four writes of the disabled guest
       and a cut of it by its CUT register, by GUEST_CUT and by the timer. Each empty epoch
       must write no record, the unchanged producer index, its completion record without
       overflow and its epoch interrupt, and EPOCH and EPOCHS_CNT must each count one more.
   * - ``meet_guest_en``
     - default
     - GUEST_EN at 0x09 written by both sides in one cycle: host 0x01 and chassis 0x09 (reads
       0x09, no cut), host 0x09 and chassis 0x01 (reads 0x01, guest 3 cut). Then the same two
       pairs while guest 3 drains 120 dense bins: the chassis's clear is refused (reads
       0x09, cut overrun in GUEST_OVERRUN and TRK_OVF), and the host's clear has no effect.
       Both writes of each pair must arrive in their planned cycle, and GUEST_DRAINING must
       still read the drain after the last pair.
   * - ``meet_log_addresses``, ``meet_log_addresses_late``
     - default
     - Guest 2 cut with 64 dense bins, and its RING_BASE, CREC_ADDR and PIDX_ADDR written
       right after the cut (or 60 cycles later, when its records are leaving) and read back
       while GUEST_DRAINING shows the drain. Every record slot, the producer index and the
       completion record of the epoch must be at the addresses of the cut, and the next
       epoch's at the new ones. Known failures (see below).
   * - ``meet_epochs_irq``
     - default
     - Guest 5's epoch vector masked, EPOCHS_CNT cleared and three epochs cut one after the
       other: the vector is pending, EPOCH grows by 3 and EPOCHS_CNT reads 3. The unmask
       sends one message, after which EPOCHS_CNT still reads 3, and a fourth epoch with the
       vector unmasked gives 4 and a message of its own.
   * - ``meet_commit_bound``
     - default
     - A host CTRL write to chassis window 3 on H RX in cycle R and a held XLAT_LO write in
       R + 1, with a chassis read of CTRL, WSTATUS or XLAT_LO on C RX in R + k for k from
       -2 to 8. The read must return the new CTRL from k = 1, WSTATUS 1 for k = 1 to 4 and
       the held XLAT_LO from k = 6. The same with the XLAT_LO write from the chassis in R,
       the cycle of the host's CTRL write, and host reads in R + 1 to R + 8: the write is
       held and read from k = 6. Then a second CTRL write held behind the first (R + 2,
       with an XLAT_LO write in R + 1) and chassis writes through the window in R + 10 to
       R + 13: those before R + 12 must use the first commit's translation and the others
       the second's.
   * - ``meet_drain_end_g0``, ``meet_drain_end_g7``
     - default
     - Four writes of the guest, a GUEST_CUT, and a second GUEST_CUT that fires from five
       cycles before to four cycles after the cycle T in which the first epoch's completion
       record is on H TX, with H TX on infinite credit and the cut-overrun vector masked.
       Each second cut must be taken from T - 1 on and refused up to T - 2, as EPOCH, the
       cut overrun in TRK_OVF and GUEST_OVERRUN and the model's epoch show, and a taken one
       must complete an empty epoch. Chassis reads of EPOCHS_CNT applied in the cycle of the
       second cut must count the epoch from T - 1 on, and reads of GUEST_DRAINING applied
       one cycle earlier must show the drain up to T - 2. A host write that clears
       EPOCHS_CNT one cycle after the second cut must leave the epoch counted when it is
       applied up to T - 2 and clear it from T - 1 on, and chassis reads of EPOCH and
       TRK_OVF one and two cycles after the second cut must show its outcome. The cut is
       planned from the drain measured before, and a trial that misses its cycle is
       repeated, up to four times.
   * - ``cov_guest_first_last``
     - default
     - Guests 0 and 7 each write a page and are cut, first each by its own CUT register,
       then both by one GUEST_CUT write of 0x81, then both by one timer cut with
       TIMER_GUESTS set to 0x81. After each step both guests' EPOCH registers must have
       advanced by one and each page must be in the records of its guest's closed epoch.
       The other guests' EPOCH registers must not move.
   * - ``cov_guest_ring_of_one``
     - default
     - Guests 2 and 5 cut by one GUEST_CUT write. Guest 5 has a ring of 16 slots and 40
       dirty regions, so its epoch must declare overflow, while guest 2's four regions must
       be reported without overflow. GUEST_OVF must read 0x20.
   * - ``cov_guest_shared_registers``
     - default
     - The timer load, compare, TIMER_CTRL, CUT_PERIOD and STALL_LIMIT registers are
       written in bank 0 and with other values in bank 3. Bank 0 must read its values back
       and bank 3 must read 0 in those registers, the timer, TRK_CTRL and POOLFULL_CNT.
       Guest 3 then records a page and is cut.
   * - ``cut_storm``, ``x16_cut_storm``
     - default, x16
     - Guest 0 drains 256 dense bins while the chassis writes guest 0's CUT register in
       every cycle for 5,000 cycles, with H TX on infinite credit. Exactly one cut-overrun
       message must be on H TX, TRK_OVF bit 1 must read 1, and the epoch's completion
       record and then its message must be on H TX within 1,501 cycles of the cut and
       before the storm ends (the requirement's 1,500 plus the one message that the LP
       turn rule lets delay the drain). Later epochs cut during the storm complete empty.
   * - ``irq_repeat_overflow``
     - default
     - Three epochs of ten dense regions into a 16-slot ring, each filling it. The sticky
       overflow is left set after the first and cleared before the third, so the rounds
       must send 1, 0 and 1 overflow messages, and TRK_OVF bit 0 must read 1 after each.
   * - ``irq_repeat_overrun``
     - default
     - Three drains of 120 dense bins, each with ten cuts from both sides early in the
       drain. TRK_OVF bit 1 is cleared only before the third, so the rounds must send 1, 0
       and 1 cut-overrun messages.
   * - ``irq_repeat_pool``
     - default
     - Three stalls: all 256 bins taken, a cut, and 96 new regions at once. TRK_OVF bit 4
       is cleared only before the third (and must then read 0), so the rounds must send 1,
       0 and 1 pool-full messages. After each stall TRK_OVF bit 4 must read 1 and
       POOLFULL_CNT must have counted.
   * - ``irq_repeat_errors``
     - default
     - Chassis errors: a window miss, a second one, a poisoned write, three window misses,
       then a window miss after its ERR_STATUS bit is cleared. The chassis's error vector
       must send 1, 0, 1, 0 and 1 messages.
   * - ``irq_repeat_doorbell``
     - default
     - The chassis rings host doorbell 5 once, three times more while it is set, once in
       the same cycle as a host clear of the set bit (both on the RX pins in one cycle),
       and once after a clear. The host's vector must send 1, 0, 1 and 1 messages, since a
       ring that meets the clear sets the bit anew, and the bit must read set after each
       step.
   * - ``irq_repeat_contain``
     - default
     - The host puts the chassis in containment, writes the bit again while it holds, and
       after the exit enters it once more. The chassis's containment vector must send 1, 0
       and 1 messages.
   * - ``irq_stream``
     - default
     - Guest 0 drains 128 dense bins while the chassis rings host doorbells 16 to 31 and
       the host clears them, each every other cycle, so that doorbell messages wait at every
       TLP boundary of LP (the tracker's sources on vectors 0 to 5). Between the drain's
       first log write and its completion record no two log writes may be on H TX back to
       back, there must be at least one message fewer than log writes between them, and the
       completion record must be on H TX within 1,500 cycles plus one per log write of the
       cut. The epoch message gets 16 cycles more, for the doorbell messages owed when the
       stream stops. The stream stops after 4,000 cycles at the latest.

Corner cases
~~~~~~~~~~~~

Each corner case of the requirements has a directed test.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Case
     - Test
   * - a cut in the same cycle as a write that allocates a bin
     - ``tracker_cut`` (register and timer cut in the decode cycle of a write to a new
       region, and one cycle either side)
   * - a pool full of bins waiting on the drain while new-epoch writes arrive
     - ``tracker_pool``
   * - the ring filling mid-snapshot
     - ``tracker_ring``, ``tracker_epoch_overflow``
   * - a completion arriving one cycle after its timeout
     - ``np_timeout`` (boundary sweep and DR3), ``order_busy_expiry``
   * - a window reprogrammed with writes to it in flight
     - ``window_commit``, ``tracker_window``, ``tracker_remap``
   * - each reset alone in mid-traffic, with an access in the first cycle after it ends
     - ``reset_global``, ``reset_link_h``, ``reset_link_c`` (the first access goes in the
       first cycle the returned credits allow), ``tracker_reset``, ``reset_sweep``
   * - containment flush, held exit, and a TLP on TX at the entry
     - ``contain_flush``, ``contain_retire``, ``contain_quarantine``, ``queued_read``,
       ``contain_long_write``, ``contain_exit_*``, ``contain_drops``, ``contain_race``,
       ``contain_drain_ovf``, ``contain_drain_ovf_link``
   * - a PASID table entry or enable written while requests that use it are in flight
     - ``prefix_boundary``
   * - an untagged request and one tagged with PASID 0, in either order
     - ``prefix_pasid0``
   * - a cut of one guest in the same cycle as an allocating write of another
     - ``guest_cut_alloc``
   * - a bin freed by one guest's drain and taken by a guest whose current parity is the
       first guest's old parity
     - ``guest_handover``
   * - a parked lookup of one guest while another drains
     - ``guest_parked``, ``random_guest_park``
   * - a write that waits for a bin map slot while bins are free, released by a cut,
       discarded at the stall limit or discarded at once under the sticky overflow
     - ``binmap_slot_wait``, ``random_guest_park_2``
   * - a guest stopped while its writes are in flight
     - ``guest_stop``
   * - a PASID entry rewritten with writes through it in flight
     - ``guest_pasid_rewrite``
   * - every guest cut at once with a full pool
     - ``guest_cut_all``, ``guest_drain``

The cases of the ordering model's table (Nikko-NTB ordering model, section Tests for the
top-level testbench) map to these tests, in the table's order: ``order_cpl_expiry``,
``order_posted_expiry``, ``order_busy_expiry``, the DR3 part of ``np_timeout``,
``order_nullified_split``, ``order_cut_in_flight``, ``order_msix_stalled``,
``order_nullified_credit`` and ``order_tag_wait``. The first case names the chassis's
completion credits, but the completions in question leave on H TX, so the test uses up the
host's completion credits instead.

Unit suites
~~~~~~~~~~~

The hardest units have benches of their own, listed in ``dv/suites.txt`` beside the
top-level suite. Each bench checks its unit cycle by cycle against a reference written in
the testbench, and each of its tests is described, a line each, in the unit notes:

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Suite
     - Tests
     - Described in
   * - ``rx_frame``, ``xlat``
     - 6, 32
     - Ingress front end, section Unit tests
   * - ``np_tracker``
     - 36
     - Nikko-NTB non-posted tracker notes, section Verification
   * - ``egress_q``
     - 26
     - Nikko-NTB egress queues and TX framing, section Checks and tests
   * - ``regs``
     - 23
     - Register block, errors, doorbells, MSI-X and local completions, section Checks
   * - ``binmap``
     - 36
     - Nikko-NTB tracker core, section Verification
   * - ``tracker``
     - 28
     - Nikko-NTB dirty-page tracker control, section Verification
   * - ``pick``
     - 4
     - Nikko-NTB non-posted tracker notes, section Timeout (sparse, dense and wrapping
       request words and the second word mixed in, against a plain loop over the cyclic
       order)

The tracker control bench runs with a behavioural stand-in for the tracker core, so the
real core meets the control only in the top-level tests.

``tracker/ring_base_in_drain`` checks the rule for RING_BASE, CREC_ADDR and PIDX_ADDR
written during a drain (see Where requests meet in the interface specification). Guests 7
and 2 each drain 32 short records. Guest 7's RING_BASE is written in the cycle of its cut,
and both guests get new 64-bit values of all three registers before the first record TLP
enters LP, between record TLPs, before the producer index and before the completion
record. Guest 2 is also written while only guest 7 drains. The bench's model takes the three addresses at every cut, so each epoch's
records must land at its own cut's ring base plus 16 bytes times the slot, with its
producer index and completion record at its own cut's addresses, and the epoch after it at
the new values. The test fails unless every point was reached for both guests. It passes
on the present RTL and fails on the log writer that read the registers during the drain
(the RTL before the addresses were held), at the first record write after a new ring base.

Targets
-------

Each target test prints one line ``TARGET <name> <measured> <limit> PASS|MISS`` and fails
on a miss.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Name
     - How it is measured
   * - ``posted_latency``
     - Worst of the four writes of ``latency``, first beat on C RX to first beat on H TX,
       idle bridge, infinite host credit. Limit 12.
   * - ``read_bw``
     - 1,200 reads of 512 bytes from the host, completer latency 800 cycles, one completion
       per read, infinite credits. Completion payload bytes on H TX per cycle, from the
       64th completion to the 64th from last. Limit 53.2.
   * - ``tracked_tput_<build>``
     - 256-byte writes (five beats) at full rate from the chassis over 200 regions of two
       tracked windows, timer cuts every 16,384 cycles, infinite host credit. Forwarded
       payload bytes on H TX per cycle over four cut periods after the first.
   * - ``drain_cycles``
     - From the cycle the cut fires to the later of the first beats of the completion record
       and of the epoch interrupt on H TX. Limit 1,500.
   * - ``guest_tput_<build>``
     - As ``tracked_tput_<build>``, with each write tagged with the PASID of one of eight
       guests (chassis PASID entries 0 to 7 map to guests 0 to 7, all own enables set) and
       timer cuts of all eight guests. Region ``r`` of the 200 belongs to guest ``r`` mod 8.
   * - ``guest_drain_cycles``
     - 32 dense bins for each of eight guests (256 in all), host-bound data at half load,
       one GUEST_CUT write of 0xFF. From the cycle the cut fires to the latest first beat of
       any guest's completion record or epoch interrupt on H TX. Limit 1,500.
   * - ``storm_drain_cycles``
     - ``cut_storm`` (and ``x16_cut_storm``): from the cycle the cut fires to the later of
       the first beats of the completion record and of the epoch interrupt on H TX, while
       the chassis writes the draining guest's CUT register in every cycle. Limit 1,501.
   * - ``stream_drain_cycles``
     - ``irq_stream``: from the cycle the cut fires to the first beat of the completion
       record on H TX, under a stream of doorbell messages. Limit 1,500 plus one per log
       write of the epoch.

The tracked throughput, with one guest or eight, must be at least 97% of that of the build
without the tracker.
Both builds run the same stimulus, and each compares its own figure with 97% of the
port's full rate for this stimulus (back-to-back five-beat writes, 51.2 bytes per cycle),
which is the most that the build without the tracker can carry. Passing that limit
therefore implies the requirement. The two printed figures also give the ratio directly.

Cover points
------------

``nk_coverage`` samples the testbench's groups, and each test prints their coverage at the
end. The bin map's points are counted by ``make coverage`` alone.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Group
     - Points
   * - forwarded
     - direction by class (posted, read, completion), window 0 to 7, beats (1, 2, 3 to 5,
       6 to 17), header form in and out (3-DW to 3-DW, 3-DW to 4-DW, 4-DW to 3-DW, 4-DW to
       4-DW) by direction, segment mode, requester-ID table, nullified
   * - errors
     - every error type, side
   * - completions
     - status SC, UR, CA; split; late; timeout
   * - tracker
     - short and full records, overflow, cut refused, timer cut
   * - MSI-X
     - doorbell vectors and each interrupt source's vector, side
   * - containment
     - write dropped, read refused, completion dropped, tag retired, tag quarantined, read of
       the contained side dropped, exit held, TLP on TX sent whole; by side, by cause (link
       down or not)
   * - tag reuse
     - tag freed by a completion or by a quarantine, by the cycles between the first cycle
       the ledger allows and the reuse (0 to 3, 4 to 15, 16 or more). Every one of the six
       bins can be reached under the specification's rule: ``tag_bound_completion``
       reaches the three bins of a completion, ``tag_bound_quarantine`` a quarantine 4 to 15 cycles
       after the bound, ``tag_reuse_timeout`` one at the bound and ``tag_reuse_contain``
       one 16 or more cycles after it.
   * - guests
     - a tracked write, a cut and a completion record of guest 0 and of guest 7; a
       GUEST_CUT write of several guests and a timer cut of several guests; a write that
       waits for a bin while another guest drains a full pool; the discard of a parked
       write of a draining guest (DR23) as the model sees it; a refused own-enable clear; a
       ring overflow of guest 7; a ring overflow of one guest while another guest cut in
       the same cycle completes without overflow
   * - prefixes
     - the case of each arriving TLP (untagged memory request, PASID table disabled, entry
       hit, entry missed, a prefix that is not a PASID prefix, message with a PASID prefix,
       completion with a prefix, register access with a PASID prefix, refused type with a
       PASID prefix) by side, and posted or not for the two refusals that the
       specification answers differently by posting (entry missed, a prefix that is not a
       PASID prefix)
   * - bin map
     - in the bin map's checker: a lookup held back by the DR21 bubble, a DR23 hold discard
       with tracking on, and a bin freed by one guest and allocated by another
   * - x16
     - two starts in one TX beat by the pair of queues they left (FP, LP, NP, FC and LC,
       every pair but two non-posted requests); a forwarded TLP by the half it started in
       on RX and on TX, one half long or longer; two completions in one RX beat (two tags
       both good, one tag both good, the second stale, the second with an error status, the
       first with the last byte or an error status and the second unexpected, both late);
       register accesses applied in one cycle by side; a cut in the first cycle and in RX
       cycle 1 of a beat with a tracked write in each half; TX credit for exactly one of two
       TLPs; link down in a TLP on RX by its first half and the halves already sent, write
       and completion; the half in which a nullified TLP ends on TX; a posted write through
       a window 0, 1, 6 and 7 beats after the window's CTRL write

The bin map points are cover properties of ``nk_binmap_chk``, because the ports show
nothing of them. A gap between writes on H TX, for example, can come from the log writes as
well as from the bubble. ``c_lookup_bubble`` needs a lookup waiting in the FIFO and no
parked lookup in the cycle of the bubble, ``c_hold_discard`` a hold discard while tracking
is on and the parked lookup's guest has no sticky overflow and no stall limit has passed
(so that the discard comes from the hold alone and declares overflow), and
``c_bin_handover`` an allocation of a bin whose last free was of another guest's key.

``cov/cover_points.txt`` names the bins of each point. The points of release 1.1 and the
tests that hit them in the last ``make coverage`` run are these.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Point
     - Tests
   * - tracked write, cut and completion record of guest 0 and of guest 7
     - ``cov_guest_first_last``, ``guest_cut_all``, ``guest_drain``, ``guest_random``,
       ``guest_random_2``, ``guest_tput``
   * - GUEST_CUT write of several guests
     - ``cov_guest_first_last``, ``cov_guest_ring_of_one``, ``guest_cut_all`` and seven
       other guest tests
   * - timer cut of several guests
     - ``cov_guest_first_last``, ``guest_random``, ``guest_random_2``, ``guest_tput``
   * - write waiting for a bin while another guest drains a full pool
     - ``guest_cut_all``, ``guest_handover``
   * - DR23 discard of a parked write, as the model sees it
     - ``guest_late_park``, ``guest_late_park_freed``
   * - refused own-enable clear
     - ``guest_enables``
   * - ring overflow of guest 7
     - ``guest_cut_all``
   * - ring overflow of one guest beside a guest cut with it that completes without
       overflow
     - ``cov_guest_ring_of_one``, ``guest_cut_all``
   * - bin map: ``c_lookup_bubble``
     - ``guest_word_rate``, ``guest_random``, ``guest_tput``, ``tracked_tput``,
       ``tracker_pool``, ``tracker_random``, binmap/clear_bubble and seven other bin map
       unit tests
   * - bin map: ``c_hold_discard``
     - ``guest_late_park``, ``guest_late_park_freed``, binmap/hold_discard
   * - bin map: ``c_bin_handover``
     - ``guest_handover``, ``guest_cut_all``, ``guest_late_park_freed``, ``guest_parked``,
       ``guest_random``, ``guest_random_2``, ``guest_tput``, binmap/guest_soak,
       binmap/guest_soak8
   * - untagged memory request, by side
     - ``prefix_table`` and 132 other top-level tests
   * - PASID table disabled, entry hit and entry missed, by side
     - ``prefix_table`` and ``random_traffic_pasid``, each in all three builds,
       ``prefix_boundary`` and ``prefix_reserved``, with ``prefix_pasid0`` for the first
       two and ``prefix_duplicates`` for the last two
   * - entry missed and a prefix that is not a PASID prefix, posted and non-posted; a
       prefix that is not a PASID prefix by side
     - ``prefix_table`` and ``random_traffic_pasid``, each in all three builds
   * - message, completion, register access and refused type with a prefix, by side
     - ``prefix_table`` (all three builds)

x16 build
---------

The x16 build (``X16_EN=1``) runs in the same testbench with ``tb_top`` passing the
parameter down. The controller models then work half by half. The RX driver fills each
beat from its queues, starting up to two TLPs per beat, with random alignment and random
idle halves between TLPs, and a test can place a TLP in a chosen half, pack two TLPs into
one beat, or drop the link in the beat that carries a chosen half. The link can only fall
between beats, so halves of one beat name the same cut. The TX monitor collects each half,
checks that the halves of a TLP are back to back and that no TLP starts in a half that is
not free, charges the credits of both TLPs of a beat together, and records each TLP's start
cycle and half. The bridge advertises twice the header and data credits, and the driver
keeps within them.

The reference model changes only where the specification states timing. Both accesses of
a beat from each BAR are applied in the same cycle, in the order host low, host high,
chassis low, chassis high, and every access sees the writes before it. A cut, a window
commit, a table write and a completion timeout fall between beats, so both halves of a beat
are on the same side. Two completions of one tag in a beat are checked in half order, and
the low half's error is logged first.

The x16 tests, in ``dv/tests/test_x16_*.svh``, are listed below. The comment at the top
of the x16 part of ``dv/top/tests.txt`` gives the choice of existing tests that also run
in the x16 builds: the resets, the ordering cases, random traffic with and without PASID
prefixes and infinite credits, the random non-posted, tracker and guest tests, the
parking test, the directed guest cases and the PASID cases. The rest of the suite runs in
the default build only, to keep ``make test`` near half an hour on 8 cores.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Case
   * - ``x16_order``
     - A posted write in the low half and a read or a completion in the high half of one
       beat, on both ports, and a pair of completions that takes both grants of a beat with
       a posted write between them. The read or completion must leave after the write.
   * - ``x16_cut_beat``
     - A tracked write in each half of the beats around a register cut. Writes in RX cycle
       1 no later than the firing cycle are in the closing epoch, later ones in the next.
   * - ``x16_cpl_pair``
     - Two completions of one tag in one beat: both good, the second with a stale byte
       count, the second with an error status, and the first carrying the last byte.
   * - ``x16_cpl_timeout``
     - A completion in either half of the beats around its tag's expiry. It is late
       exactly when the expiry falls in or before its beat's RX cycle 1.
   * - ``x16_reg_pair``
     - Two register writes in one beat: CUT and a window commit in either order, two
       doorbell rings, two clears, a ring and a clear, two scratchpad writes.
   * - ``x16_commit_next``
     - A window commit in one beat and writes through the window 0 to 9 beats later.
   * - ``x16_credit_one``
     - TX credit for exactly one of two TLPs that could start in one beat, posted and
       completion. Only the first may leave.
   * - ``x16_link_half``, ``x16_contain_half``
     - Link down and containment by software at each half of a five-half write and
       completion, starting in either half.
   * - ``x16_reset_*``
     - A reset of each kind in mid-traffic, with an access in the first cycle after it
       ends. ``x16_reset_link_c_split`` is the chassis case with another seed, whose link
       drop in this revision of the testbench comes in the cycle after the second of two
       completions of one host read, the first of them three halves long. With no hold the
       retirement finds both late, and the read ends with a CA for all 210 bytes.
   * - ``x16_dr32_adjacent``, ``x16_dr32_equal``
     - Design review DR32: 256 completions of 32 bytes released by the completer at two
       per beat, to adjacent tags and to pairs of one tag, with the two-starts target.
   * - ``x16_dr33``
     - Design review DR33: register writes at two per beat, then a scratchpad write and a
       flag write to host memory in one beat, while the host polls the scratchpad with 16
       reads in flight. No poll that follows the flag may return the old value.
   * - ``x16_dr34``
     - Design review DR34: the second completion of a released tag in the same beat and one
       beat later, in each half, after a last byte and after an error status, is
       unexpected every time. A quarantined tag's completion is late both times.
   * - ``x16_queue_pairs``
     - Two TLPs bound for H TX from each pair of its queues (FP, LP, NP, FC, LC), put in
       their queues while H TX has no credit of any class and then given credit together.
       The later queue of the pair is filled first, because a read or completion behind an
       earlier posted write, or a bridge-made write behind a forwarded one, waits for the
       next beat. Every TLP must leave or be answered.
   * - ``x16_reads_after_writes``
     - A register write in the low half and a read of the same register in the high half
       of one beat: RC counters in the low and the high dword of their quadword (FWD_P,
       FWD_NP, and LATE_CNT after a late completion) read 0, and an MSI-X table address,
       DB_VEC[6] and SRC_VEC[2] read the new value.
   * - ``x16_held_high``
     - Writes and completions of two to five halves that arrive in the high half behind a
       one-half write while H TX has no credit. Once credit returns, both leave in arrival
       order with their halves back to back.
   * - ``x16_fwd_headers``
     - The cases of ``fwd_headers``, each completion or request alone in the low half of a
       beat and then in the high half.
   * - ``x16_random_traffic_noise``
     - ``x16_random_traffic`` with ``+HEADER_NOISE``.

The targets of the x16 build print ``TARGET`` lines as in the default build.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Name
     - How it is measured
   * - ``x16_posted_latency_<build>``
     - First half on C RX to first half on H TX on an idle bridge with credit, for an
       untracked write, a tracked write that allocates and one that hits, with and without
       a PASID prefix, each arriving in the low and in the high half. Limit 12, and every
       write must take the same number of cycles.
   * - ``x16_two_starts_writes_<build>``
     - 10,000 posted writes of 32 bytes into an untracked window, offered at two per beat.
       TLPs per beat on H TX. Limit 99% of 2.
   * - ``x16_two_starts_cpl_*``
     - 256 completions of 32 bytes released by the completer at two per beat. Limit 99%
       of 2.
   * - ``x16_tracked_tput_<build>``
     - 256-byte writes at full rate over 200 regions, timer cuts every 16,384 cycles,
       infinite host credit, with ``+GUESTS`` spread over eight guests by PASID. Limit 97%
       of the full rate of five-half writes, 102.4 bytes per cycle.
   * - ``x16_small_tracked``
     - 32-byte tracked writes offered at two per beat over 200 regions. Limit 0.97 writes
       per cycle.
   * - ``x16_drain_cycles``
     - 256 dirty bins, host data at 64 bytes per cycle, one guest and (``+GUESTS``) one cut
       of eight guests. Cut to the later first half of completion record and MSI-X on H
       TX. Limit 1,500.
   * - ``x16_read_bw``
     - 512-byte reads from the host, completer latency 800 cycles, one completion per read.
       Read data per cycle on H TX. Limit 106.4.

Each x16 unit has tests of its own in the x16 build, named ``x16_*`` in its suite's
``tests.txt``: RX framing, translation, the egress queues with TX framing, the non-posted
tracker, the register block and the tracker. The x16 builds bind the tracker's proof
twins and the two-lane twins of the non-posted tracker and the egress queues. The twin of
translation follows one lane and is bound only in the one-lane builds, and translation's own
bound checker covers both lanes.

x16 cover points
~~~~~~~~~~~~~~~~

The covergroups ``x16_*_cg`` of ``nk_coverage`` exist only in the x16 builds and are
sampled from the ports and the reference model, never from the design. Most points read
directly off the pins or the model: the half a TLP starts in on RX and on TX, the halves
of a TLP that the driver sent before the link fell, the half in which a nullified TLP ends,
the register accesses that the model applies in one cycle, the cycle of a cut against the
first cycle of a beat whose two halves hold tracked writes, and the beats from a window's
CTRL write on RX to a posted write through that window. A cut in RX cycle 1 of the beat
puts both writes in the closing epoch, one in the beat's first cycle both in the new one,
and a write 7 beats after the CTRL write is the first that the new window governs.

Two starts in one beat are named by the TX queues of the two TLPs. The pins tell NP apart
(a read), but not FP from LP or FC from LC. A forwarded write with the requester-ID table
off and a log record or MSI-X message both carry the bridge's own requester ID, and
forwarded and bridge-made completions both carry its completer ID. The scoreboard tells
them apart by what it matched each TLP to: a write matched to an RX write is FP, one that
goes to an MSI-X vector's address or into a guest's ring, record or producer index is LP, a
completion matched to an RX completion is FC, and one matched to the bridge's own answer
(register data, UR, CA or a timeout) is LC. A beat counts when its low half holds a whole
TLP and its high half starts the next one.

Two completions in one RX beat are named by what the model made of each: forwarded and
partial, forwarded with the last byte, forwarded with an error status, dropped as a
mismatch, unexpected, or late. The pair of one tag where the high half is checked against
what the low half left (a copy of the first completion, so its byte count is stale) is the
case of design review DR32, and the pairs where the low half releases the tag, by its
last byte or by an error status, are those of DR34.

Credit for exactly one of two TLPs is counted on a TX beat whose only start is a one-half
TLP in the low half, when the credit left after it (granted minus charged, as the TX
monitor counts it) does not cover the next TLP to leave that port, and that next TLP is a
forwarded TLP whose first half arrived at least 10 cycles before the beat. It was ready
for the free high half, and the bridge sees a grant no earlier than the monitor counts it,
so only credit kept it out.

``cov/cover_points.txt`` names the bins of each point. The tests that hit each x16 point
in the last ``make coverage`` run are these.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Point
     - Tests
   * - two starts, FP and FP
     - ``x16_two_starts``, ``x16_credit_one``, ``x16_order``, ``x16_queue_pairs`` and 37
       other x16 tests
   * - two starts, FP and LP
     - ``x16_queue_pairs``, ``x16_tracked_tput``, ``x16_drain_guests``, the random traffic
       and random guest tests and four others
   * - two starts, FP and NP; FP and FC; NP and FC
     - ``x16_queue_pairs``, ``x16_np_random``, the random traffic tests and the resets
   * - two starts, FP and LC
     - ``x16_queue_pairs``, ``x16_guest_stop``, ``x16_reset_link_c`` and the random tests
   * - two starts, LP and NP; LP and FC; LP and LC
     - ``x16_queue_pairs``, the random traffic tests, and for LP and LC also
       ``x16_order_posted_expiry``
   * - two starts, NP and LC; FC and LC
     - ``x16_queue_pairs`` and the random traffic tests
   * - two starts, FC and FC
     - ``x16_dr32_adjacent``, ``x16_dr32_equal``, ``x16_cpl_pair`` and 16 others
   * - TLP of several halves from the high half leaving in the low half
     - ``x16_held_high``, the random traffic, non-posted, tracker and guest tests,
       ``x16_tracked_tput``, ``x16_order_nullified_credit`` and the resets
   * - two completions of two tags, and of one tag, both good (DR32)
     - ``x16_dr32_adjacent``, ``x16_dr32_equal``, ``x16_cpl_pair`` and the random tests
   * - the second completion stale (DR32), or with an error status
     - ``x16_cpl_pair``
   * - the first completion with the last byte, the second unexpected (DR34)
     - ``x16_cpl_pair``, ``x16_dr34``
   * - the first completion with an error status, the second unexpected, and two late
       completions of a quarantined tag (DR34)
     - ``x16_dr34``
   * - four register accesses in one cycle, two from each side (DR33)
     - every x16 test, in bring-up, where both sides program their MSI-X tables at two
       writes per beat
   * - cut in the first cycle and in RX cycle 1 of a beat with a tracked write in each half
     - ``x16_cut_beat``, ``x16_reg_pair``
   * - credit for exactly one of two TLPs
     - ``x16_credit_one`` (both builds), ``x16_order``, ``x16_order_cpl_expiry``, the random
       traffic tests and the resets
   * - link down after each half of a TLP, write and completion
     - ``x16_link_half`` (both builds), ``x16_reset_link_c``
   * - nullified TLP ending in either half
     - ``x16_link_half``, ``x16_order_nullified_split``, ``x16_order_nullified_credit``,
       ``x16_order_busy_expiry``, ``x16_reset_link_c``
   * - a write through a window 0, 1, 6 and 7 beats after its CTRL write
     - ``x16_commit_next``, and 6 and 7 beats also ``x16_reg_pair``

Running
-------

``make test`` runs every suite. One test runs with ``make test TESTS=top/smoke``. The
runner compiles the testbench once per build with ``dv/top/tb.f`` after the design's file
lists. A run without ``+TEST`` or with a name that no test has fails. ``+VERBOSE`` prints the model's decisions, ``+DEBUG_ERRORS=<n>`` prints the
bridge's error log ``n`` cycles after bring-up, ``+QUIET_IDLE`` drives zeros instead of
random values in idle RX cycles, and ``+XLAT_BAND=<n>`` lets TLPs up to ``n`` cycles after
a window or table change use either state.

Results
-------

``make test`` ran all 650 tests of the nine suites in ``.ci/run`` on a clean clone of the
present RTL, on eight jobs, with the simulation twins of the formal proofs bound in the
top-level builds, and all 650 passed. The twelve ``reset_short_np`` tests were added after
that run and passed in ``make test TESTS=...`` of those twelve.

As a probe of the bin map model's checks, one bit of the first row hash in the testbench
was changed, and the change was not kept. ``random_guest_park_2`` then failed with ``the
chassis stalled where the model predicts no wait`` and ``binmap_slot_wait`` with TRK_STATUS
bit 3 reading 0 while guest 3's write waited.

Verilator 5.052 reads the testbench with the design without error (``--lint-only
--timing``, lint and style warnings off, and SYMRSVDWORD off for the argument named
``reference``). Every test also runs under Verilator in ``make coverage`` (see Coverage).

.. list-table:: Targets, measured by ``make test``
   :header-rows: 1
   :widths: 30 20 15 15

   * - Target
     - Measured
     - Limit
     - Result
   * - ``posted_latency``, both builds
     - 10 cycles
     - 12
     - pass
   * - ``read_bw``
     - 56.9 bytes per cycle
     - 53.2
     - pass
   * - ``tracked_tput_default``
     - 50.21 bytes per cycle
     - 49.66
     - pass
   * - ``tracked_tput_notrk``
     - 51.20 bytes per cycle
     - 49.66
     - pass
   * - ``drain_cycles``, dense
     - 828 cycles
     - 1,500
     - pass
   * - ``drain_cycles``, sparse mix
     - 668 cycles
     - 1,500
     - pass
   * - ``guest_tput_notrk``
     - 51.20 bytes per cycle
     - 49.66
     - pass
   * - ``guest_tput_default``
     - 50.15 bytes per cycle
     - 49.66
     - pass
   * - ``guest_drain_cycles``
     - 869 cycles
     - 1,500
     - pass

The interrupt tests' targets come from a later run, ``make test
TESTS='top/cut_storm top/x16_cut_storm top/irq_stream'``, with the changes for interrupts
raised once per status and for the LP turn in the design: ``storm_drain_cycles`` 428 cycles
(``cut_storm``) and 430 (``x16_cut_storm``) against 1,501, and ``stream_drain_cycles`` 268
cycles against 1,542 for its 42 log writes.

The tracked build carries 98.1% of the untracked build's throughput with one guest and
98.0% with the writes spread over eight guests. The drain figures of one guest rose by six
cycles against release 1.0 (822 and 662), because a guest's close is picked from a register
and the bin map leaves a lookup slot free after a clear loses its bank.

The containment, reset and error flood tests print what they measure. The limits are the
interface specification's, and C is the cycle after the CONTAIN write is applied.

.. list-table:: Cycles measured by ``make test``, default build
   :header-rows: 1
   :widths: 34 33 33

   * - Figure (test)
     - Measured
     - Limit
   * - Exit with 256 live tags, idle H TX (``contain_exit_idle``)
     - C + 258 to C + 259
     - C + 261
   * - Exit with 256 live tags, 290 host register reads and 661 beats of other TLPs on
       H TX (``contain_exit_busy``)
     - C + 912 to C + 913
     - C + 1,212
   * - Exit with 256 live tags and 32 chassis reads dropped from H TX's NP queue
       (``contain_exit_queued``)
     - C + 284 to C + 285
     - C + 293
   * - First RX credit after a global reset, host link up (``reset_sweep``)
     - cycle 257
     - cycle 257
   * - First RX credit of the chassis, its link up in cycle 442 (``reset_sweep``)
     - cycle 443
     - cycle 443
   * - Latest timeout completion under the error flood, after its earliest expiry
       (``err_flood``)
     - 6 cycles, each exactly 6 after the model's expiry
     - 261 cycles (255 and 6)

The chassis polls CONTAIN every second cycle, so an exit lies between the cycle after the
last poll that read 1 and the first poll that read 0. The bound of the busy case counts
every host read and every beat of another TLP as a held expiry, which is why it is loose.

Notes on the interrupt tests
----------------------------

Before LP took records and messages in turn, ``irq_stream`` failed: no completion record of
the 128-bin drain left H TX in the 4,000 cycles that the doorbell stream lasted. It now
passes with 42 log writes, 45 messages between them and none back to back.

The interrupt rules changed the expectations of the top-level tests through the model
alone, except for ``mps_mismatch``, which now clears the mismatch's ERR_STATUS bit before
each round and has one round more without the clear. On the design before the rules, 51
tests of the default, notrk and noseg builds fail only because it sends a message for a
cause whose status was already set (error reports of one type, pool-full stalls, a ring
that meets a clear), which the scoreboard reports as a message with no trigger. The ID
register reads minor version 2, so the testbench expects 0x4E4B0102.

The failures that the tests of release 1.1 found, and their fixes, follow.

``random_guest_park_2`` (seed 3) found a fault of the bin map's hash (design review DR31).
Guest 0 fills 217 bins with regions 0 to 216 of window 1. In case 2, guest 2 writes 32 new
regions of window 3 and guest 4 seven, so the pool would be full at 256. The chassis stopped
taking writes instead, when the model counted 247 bins held, with 18 writes unsent, and
nothing moved for 4,000 cycles. Debug prints in the bin map showed the bridge holding 241
bins with 15 free when guest 2's write to region 0x18869 of window 3 parked. No guest
drained. All four of its hashed rows and all eight stash entries held live keys (guest 2's
regions 0x18860 to 0x18867 filled the stash), so the write waited for a slot until the
test cut every guest about 3,900 cycles later. The hash reached only 64 rows of sub-tables
0 and 1 for a run of regions, and the interface specification (section Bins and stalls)
lets a write wait only when no bin is free. After the hash change the test passes, and so
does ``binmap/region_runs``, which failed on the old hash with the same keys.

``guest_enables`` found that a tracked write
that arrives while TRK_CTRL bit 0 is clear declared overflow for its epoch, as in release
1.0, because the bin map reported it as a discard. Such a write now leaves only the pending
count, and declares no overflow and no discard.

``prefix_boundary`` and the unit test
``xlat/pasid_edge`` had found that a PASID table write applied in cycle W was already used
by a request whose first beat reached the RX pins in cycle W - 1. The unit tests
``xlat/rid_boundary``, ``xlat/pasid_boundary`` and ``xlat/segment_boundary`` then wrote
every field and enable of the three tables with requests on the RX pins from W - 2 to W + 1.
Against the design as it was, the requester-ID and PASID tables with their valid bits and
enables were one cycle early, and the segment table four cycles early. The translation unit
now holds each table write back until the cycle that the stage reading the table needs (see
Ingress front end, section Table writes), and all five tests pass.

The ID register reads minor version 1 in release 1.1, so the register unit tests
(``header``, ``reset`` and its random start variants, ``access`` and ``lreq``) and the
top-level register map expect 0x4E4B0101 where 1.0 expected 0x4E4B0100. No other 1.0 test
was changed for release 1.1, and no 1.0 test reads an offset that 1.1 maps (the banks of guests
1 to 7, the guest set registers at 0x2800 and SRC_VEC of sources 6 to 12). The testbench
programs the vectors of the six 1.0 interrupt sources as before, and the per-guest tests
put the epoch vectors of guests 1 to 7 on vectors 17 to 23. A register cut and a timer cut
of one guest in the same cycle are one cut, and the model no longer raises a cut-overrun
interrupt for the second of them, which no 1.0 test reached. The testbench now
takes error types 17 and 18 as writable in ERR_STATUS and ERR_MASK, so ``errors`` and
``err_ranking`` clear them too when they clear the status. ``latency`` and
``random_traffic`` gained plusargs for their prefix variants, and without them send the
same stimulus as before.

Two starts in one beat from LP and LP, or from LC and LC, are not cover points, because
LP and LC start one TLP of their own per beat, as NP does (interface specification, section
The x16 build). The sampling of the pairs reports an error for two starts of NP, LP or LC
in one beat, so a test in which one happens fails. ``x16_queue_pairs`` queues two MSI-X messages, and in another case two
register read answers, for H TX while it has no credit, and each pair leaves in two
consecutive beats.

These cases are not tested, or are tested more loosely than the specification allows:

* The x16 cover point of credit for one of two TLPs takes a forwarded TLP as ready for the
  free half once its first half arrived 10 cycles before the beat, the fastest path of the
  specification. A TLP held longer than that by something other than credit (its tag, an
  ordering rule) would also be counted.

* Link down and containment by software at each beat (design review DR1) are tested with
  one long TLP in flight on an otherwise idle bridge, and only ``cpl_link_down_held`` holds
  the requester's TX port. The
  specification gives no containment cycle for link down, so the late outcome of
  ``cpl_link_down`` up to beat 3 follows the testbench's choice of the cycle after the
  link is seen low. ``tracked_link_cut`` drops only the chassis link and never cuts by the
  timer.
* A completion that races a containment is decided exactly only when the requester's TX
  port is idle and no local answer waits. Otherwise either outcome is accepted, and a
  multi-beat completion is left open (see Reference model). The tag ledger's quarantine
  bound is early by the cycles of any held expiry.
* A completion that the model's pick finds late after something that may have held the
  sweep back is taken both ways, forwarded or late, and the tests keep partial, mismatched,
  nullified and unsuccessful completions away from such sweeps (see Reference model).
* For an epoch drained through a host containment, bitmap slots whose full record header
  was dropped are not checked, and a run of landed slots passes when any of its five
  readings does, so a wrong reading that happens to look well formed could hide a bad
  record.
* DISCARD_CNT is compared only 64 cycles or more after the last tracked write, a margin
  the testbench chose because the specification gives no time from a write's arrival to
  its discard. Both counters are left open after the events listed under Reference model.
* The tracker control bench runs with a stand-in core, and the gate-level run covers the
  default build only, without delays.
* The bin map model predicts a wait for a slot only with no drain running and every slot
  known. A write whose slots are open (during a drain, or after keys were placed during
  one) is only checked to be reported in its epoch or covered by its overflow, and a
  stall after it is accepted. In ``random_guest_park_2`` 30 writes were checked this way.
  The model also takes the descriptor queue as first in, first out, which the interface
  specification implies but does not state. A write to a key whose bin a running drain
  may already have freed is taken to find a slot, although another key could have taken
  that slot first.
* ``binmap_slot_wait`` uses one set of twelve keys, found from key bits [35:0] of one
  window, and reads TRK_STATUS bit 3 within 300 cycles of the waiting write. With
  STALL_LIMIT at 400 cycles it checks the discard but not the cycle in which it
  happens.

Coverage
--------

``make coverage`` measures which lines and branches of the RTL the tests reach and checks
that the cover points above are hit. The simulator counts neither, so the run uses
Verilator 5.052: ``cov/coverage.py`` builds the top-level testbench once per shipped build
(default, ``TRACKER_EN=0``, ``SEGMENT_EN=0``, ``X16_EN=1`` and ``X16_EN=1`` with
``TRACKER_EN=0``) and each unit bench once (with the
parameter overrides of any build its tests name), with ``--coverage-line
--coverage-user``, runs every test of ``make test`` on ``COV_JOBS`` jobs (``JOBS`` unless
set), merges their data with ``verilator_coverage`` and reports per unit folder and per
build. The top-level images are built first, at ``-O1``, and the unit benches at ``-O0``
(``cov/verilator_unit.f``), since their tests take about a second each. Every file under
``rtl/`` that a shipped build compiles is measured except the bound checkers. A point
counts once per place in the source, hit when any instance of it in any build was hit.
Unit benches may add hits to those points but bring none of their own. Line and branch
figures are Verilator's: a line point is a block of statements, a branch point an arm of
an ``if``, ``case`` or ``?:``. The cover points are read from the same data: the bins of
the testbench's covergroups and the cover properties of the bound checkers, each summed
over all tests and instances.

The run fails when a figure of the total or of any build is below 90%, when a cover
point is not hit, when a test fails or times out (unless ``dv/known_issues.txt`` lists it,
and then it is reported and not counted), when an exclusion matches nothing, when the RTL
changes during the run, or when a list, log line or data file cannot be read. A miss listed
in ``cov/known_misses.txt`` is printed as a known miss instead, and the run fails once a
listed miss is met, so that the list cannot go stale. ``cov/tests.txt`` lists the tests of
``make test`` that the run leaves out, each with its reason, and a new test in
``dv/top/tests.txt`` or a unit bench's list joins the run without further change. The
report is in ``build/coverage/summary.txt`` and the annotated RTL in
``build/coverage/annotated``.

Tests
~~~~~

The run below took all 362 tests of ``make test``, and ``cov/tests.txt`` leaves none out.
Three unit benches
needed small changes to build in Verilator 5.052, which refuses a cast of an assignment
pattern to an unpacked struct type (bin map), a task called from a function (register
block) and a declaration after a statement (tracker). The randomized top-level tests run
since their requests are drawn as described under Random requests, and the non-posted
tracker's bench draws the length, page offset and byte enables of its reads in
``post_randomize`` in the same way, because Verilator's solver took minutes over its
random tests.

``cov_paths`` (both builds) was added for the gaps the other tests left: a write and a read
through every window of both sides, so each header form leaves toward each side; requests
through the requester-ID table and the segment window; window sets written again while
their commit runs; reads of every translation register and table; clears of the ingress,
error, tracker and non-posted tracker counters; the MSI-X table read back and the doorbell
vectors written; a tracker register written from the chassis; the log ring below 4 GiB; and
the cut timer loaded just below its carry. Without the tracker the tracked bit of each
chassis window's CTRL must read 0, as the interface specification gives for that build.

The three ``cov_guest`` tests were added for release 1.1. ``cov_guest_shared_registers``
closes the six branches of the tracker's register reads that no test reached: the timer
load, TIMER_CTRL and CUT_PERIOD were never read, and the timer and compare registers never
in a guest bank. ``cov_guest_first_last`` and ``cov_guest_ring_of_one`` give the cover
points of guests 0 and 7, of cuts of several guests and of a ring overflow of one guest a
directed test each, although ``guest_cut_all`` and the random guest tests already reach
them.

Figures
~~~~~~~

.. list-table:: Coverage by ``make coverage`` in ``.ci/run``, all 362 tests
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - common
     - 100.0% (13/13)
     - 100.0% (24/24)
   * - egress
     - 93.7% (89/95)
     - 100.0% (154/154)
   * - front
     - 100.0% (176/176)
     - 99.6% (249/250)
   * - nptrk
     - 93.0% (93/100)
     - 100.0% (150/150)
   * - regs
     - 91.4% (139/152)
     - 91.4% (265/290)
   * - top
     - 100.0% (5/5)
     - 100.0% (6/6)
   * - tracker
     - 92.0% (219/238)
     - 98.9% (362/366)
   * - total
     - 94.2% (734/779)
     - 97.6% (1210/1240)
   * - default build alone
     - 94.2% (732/777)
     - 97.4% (1204/1236)
   * - ``TRACKER_EN=0`` build alone
     - 95.2% (513/539)
     - 96.7% (839/868)
   * - ``SEGMENT_EN=0`` build alone
     - 94.2% (732/777)
     - 97.2% (1202/1236)

A build's own figure counts the points of its image, hit by its own top-level tests and by
the unit benches, and is held to the same 90% as the total. The builds share all but a few
points.

The run, in ``.ci/run`` on a clean clone of the released RTL, took 519 s of wall time on 8
jobs of a shared machine and 2,767 CPU seconds, 1,614 of them building the images. All 64 cover points of the plan
are hit: the 40 of release 1.0, the 13 of tracking per guest and the bin map, and the 11 of
the prefixes.

x16 builds
~~~~~~~~~~

The x16 builds were also measured alone, with ``make coverage TEST_BUILDS='x16 x16_notrk'``
and a ``COV_TESTS`` list that leaves out every top-level test of the other builds. That run
took the 67 top-level tests of the x16 builds and all 312 unit tests (379 tests), in 1,886 s
of wall time on 2 jobs of a shared machine and 2,692 CPU seconds, 1,400 of them building.

.. list-table:: Coverage of the x16 builds alone
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - common
     - 100.0% (13/13)
     - 100.0% (24/24)
   * - egress
     - 96.4% (160/166)
     - 100.0% (206/206)
   * - front
     - 100.0% (213/213)
     - 98.5% (268/272)
   * - nptrk
     - 95.3% (141/148)
     - 99.4% (169/170)
   * - regs
     - 93.6% (191/204)
     - 92.2% (345/374)
   * - top
     - 100.0% (6/6)
     - 100.0% (6/6)
   * - tracker
     - 93.6% (278/297)
     - 99.0% (408/412)
   * - total
     - 95.7% (1002/1047)
     - 97.4% (1426/1464)
   * - x16 build alone
     - 95.7% (1000/1045)
     - 97.4% (1422/1460)
   * - ``X16_EN=1``, ``TRACKER_EN=0`` build alone
     - 95.9% (717/748)
     - 92.5% (968/1046)

The full ``make coverage`` run of all five builds on the same RTL took all 560 tests, in
1,788 s of wall time for builds and tests on 2 jobs of a shared machine (30.4 minutes for
the whole command) and 3,299 CPU seconds, 1,948 of them building. It gave 95.5% of lines
(1,092 of 1,143) and 98.0% of branches (1,592 of 1,624) in total, and the same figures as
above for the two x16 builds alone. Of the one-lane builds the default build reached 90.7%
and 90.2%, the noseg build 90.7% and 90.0%, and the notrk build 91.1% and 88.1%, its known
miss. All 64 cover points of releases 1.0 and 1.1 are hit, and 31 of the 33 x16 points.
The two others, two starts of LP and LP or of LC and LC in one beat, were later taken out
of the list, because LP and LC start one TLP of their own per beat.

On the present RTL, the ``make coverage`` of a ``.ci/run`` on a clean clone counted all 650
tests of that clone in 1,731 s of wall time on 8 jobs beside other runs (9,803 CPU seconds,
5,882 of them building). The twelve ``reset_short_np`` tests were added after that run, and
passed in Verilator alone. It gave 95.8% of lines (1,088 of 1,136)
and 97.9% of branches (1,494 of 1,526) in total, and each build alone reached at least
94.8% of lines and 94.2% of branches:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Build
     - Lines
     - Branches
   * - default
     - 94.8% (940/992)
     - 96.4% (1278/1326)
   * - notrk
     - 95.5% (694/727)
     - 95.0% (901/948)
   * - noseg
     - 94.8% (940/992)
     - 96.2% (1276/1326)
   * - x16
     - 95.7% (1065/1113)
     - 97.4% (1452/1490)
   * - x16_notrk
     - 96.6% (784/812)
     - 94.2% (1014/1076)

All 95 cover points of the list are hit, so ``cov/known_misses.txt`` lists none.

Apart from the arms that end in a return, the x16 builds leave ten branches unhit. Three
need ``SEGMENT_EN=0`` (``nk_xlat.sv`` and ``nk_xlat_regs.sv``), which only the noseg build
has. Four are reached by the one-lane tests and not by an x16 test: a clear of one dword
of a containment drop counter (``nk_regs.sv``, two branches), a POOLFULL clear in the cycle
of a park (``nk_trk_regs.sv``) and the timer read in a guest bank (``nk_trk_regs.sv``).
The other three are the two gaps of release 1.0 below and the saturation of a non-posted
tracker counter at 2^32 - 1 (``nk_np_tracker.sv``), which takes that many events with no
clear. ``x16_reads_after_writes`` was added for the reads that see a write of a lower
channel in the same cycle, which no x16 test made before: LATE_CNT after its clear, a
counter in the high dword of its quadword, the address of an MSI-X table entry and an even
entry of the vector maps.

Exclusions
~~~~~~~~~~

Each is in ``cov/exclusions.txt`` with its reason, and covers something no shipped build
can do.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Reason
   * - ``rtl/*/*_chk.sv``, whole files
     - Bound checkers hold assertions only and are not synthesized.
   * - ``nk_rx_credit.sv``, the clamps of the header and data increments (``?:``)
     - Every instance's credit totals (32 headers, at most 256 data credits) are below the
       increment fields' maximum, so what is owed never exceeds the clamp.
   * - ``nk_rx_credit.sv``, the two ``if`` of the capped slack
     - ``hdr_capped`` and ``data_capped`` are tied to 0 for the same reason.
   * - ``nk_egress_ram_q.sv``, the two lines of ``ctrl_mask()``
     - The function only sets the localparam ``CTRL_BITS``, so it runs at elaboration and
       never in simulation.

Not reached
~~~~~~~~~~~

In the last run every one of the 45 lines and 28 of the 30 branches missed are arms of an
``if`` or ``case`` inside a function that end in ``return``: Verilator 5.052 places its
counter after the last statement of an arm, so it never counts one that returns
(``coverage.py`` lists them apart and leaves them in the figures, and it reads a return
that spans several lines back to its start). They are the decodes of ``nk_regs``,
``nk_local_req``, ``nk_err``, ``nk_trk_regs``, ``nk_np_tracker`` and ``nk_egress_arb``.
The other two branches are the two real gaps of release 1.0, which stay in the RTL:

* RX framing's beat index saturating past 127 beats (``nk_rx_frame.sv``), which only an
  oversized malformed TLP reaches;
* the bin map's stall counter saturating at 2^32 - 1 (``nk_binmap.sv``), which needs a
  lookup parked for 2^32 cycles with no stall limit.

No other line or branch of the RTL is left unhit, so the PASID table lookup
(``nk_xlat_pasid.sv``), the prefix paths and the per-guest tracker are reached in full
apart from those decodes and the stall counter.

The two cover points of the tag reuse group that earlier runs missed are reached by
``tag_bound_completion`` (a tag freed by a completion reused at the bound) and
``tag_bound_quarantine`` (a tag freed by a quarantine reused 4 to 15 cycles after it).

Mutants
-------

``dv/mutants/table.tsv`` holds the deliberate test bugs of the mutant run, one-line faults in
the RTL. Each row gives the old and the new text of its line and the test that must catch
it. ``dv/mutants/draw.py`` draws the lines with ``shuf`` from a fixed random source, half of
them in control logic, and picks each fault from a fixed list of operators
(``dv/mutants/operators.tsv``), so the same call draws the same rows again. ``make mutants``
applies every row to its own copy of ``rtl/`` and runs the row's test there, and
``make mutants MUTANTS='M012 M041'`` runs the named rows alone. ``make mutants-ci`` runs the
rows of the units listed in ``dv/mutants/ci_units.txt``, which holds every unit (front,
egress, nptrk, regs and tracker). A mutant is killed when its test fails, the cycle
watchdog and the bound checkers included. A build error or a wall-clock time-out is no
kill, and neither is a test that already fails on the design.

Rows are only added, and the table is committed before its new rows are run. A row leaves
the table only when it does not build or its line is gone, as M026 did when the cut timer
lost its line (M036 was drawn in its place). The table had 43 rows from three draws:

* 30 rows across the units, drawn for release 1.0.
* M037 to M040, drawn in the front end and the tracker when per-guest tracking came in.
* M041 to M050, drawn over the RTL lines that release 1.1 added or changed, with
  ``python3 dv/mutants/draw.py --count 10 --since 54decd6``. With ``--since`` the draw
  takes only the lines that ``git diff 54decd6 HEAD -- rtl/`` adds or changes (54decd6 is
  the release 1.0 commit) in the units' file lists, so the bound checkers and the shared
  package, interface and top files are left out. It had 602 control and 123 other
  candidates and drew five of each.

When the units took a lane parameter for the x16 build, M004 and M042 left the table
because their lines are gone (the local request queue's data select and the tracker
register block's compare update were rewritten per channel), so it now has 41 rows. The
lines of M006 and M015 only gained a lane index or a width-neutral literal, and those of
M043 a renamed loop index, and those rows follow the new text. When TX framing became one
unit for both widths, the end of an open TLP that M002 inverts moved into the loop over the
halves with a lane index (``else if (tx.valid[h] && tx.eop[h]) open = 1'b0;``), and M002
follows that text with its operator, as M006 does. No row has been drawn over
the x16 lines then.

M051 to M060 were drawn over the lines that release 1.2 added or changed, with
``python3 dv/mutants/draw.py --count 10 --since 7dad3e8`` (7dad3e8 is the release 1.1
commit) and tests named per unit. It had 1,705 control and 158 other candidates and drew
five of each, so the table now has 51 rows. Before the draw, the subtraction swap of
``operators.tsv`` was kept off casts and field selects, where a first trial draw had made
two lines that do not build. Three of the new rows survived their first run:

* M051 inverts the CONTAIN case of the x16 forwarding of a lower channel's write to a read
  of the same cycle in the error unit. regs/x16_order had no CONTAIN access, and it now
  writes CONTAIN on a low channel and reads it on the channel above in the same cycle,
  once setting and once clearing the fatal enables.
* M057 ties off ``table_write`` in the MSI-X unit, which only its bound checker reads. The
  checker's rule that a held message's beat changes only two cycles after a table write
  then never allows the change. regs/x16_order holds no message, so the row now names
  regs/msix, which rewrites the entry of a message held by LP backpressure and kills it.
* M059 resets the error unit's held reports (``side_held_q``) to ones. The register is
  loaded in every cycle and read only with a status clear, and at the top a register write
  cannot be applied in the first cycle after reset, because RX framing's register valid is
  a reset flop. The unit can see a clear in that cycle, so regs/error_irq now applies an
  ERR_STATUS clear in the first cycle after a reset and requires no error interrupt.

M012, M021 and M023 left the table with M010 as rows whose lines were gone, but only M010's
line was rewritten: the RID enable is now taken from the table write. The other three lines
were extended. M012's check of memory requests gained the prefix term after it, and the
plan of M021 and the reset of M023 now carry a guest index. These three rows are back at
their present lines, each with its old operator applied to the present text, and M037 to
M040 stay.

M022 swaps the sign of the count of open free requests in the drain (``frees_open``). The
4-bit count then steps down by one at every free and every ``free_done``, so after a
multiple of eight frees it is back at zero. Until now only ``top/guest_late_park_freed``
caught it, because that test frees five bins before its case, and after eight frees the
fault would have passed. The drain's checker now bounds the count. ``a_frees_depth`` asserts
that it never passes 13, the free and clear queue depths plus one that its width is sized
for, and ``a_frees_no_underflow`` that no free is done while none is open. The faulty count
goes from 0 to 15 at the first free after every return to zero, so ``a_frees_depth`` fails
at the first free of any test whatever came before. M022's row now names
``tracker/basic``, which fails there, and ``tracker/pool``, ``tracker/guests_basic``, ``tracker/random``,
``top/tracker_random`` and ``top/guest_late_park_freed`` fail on the same assertion when
M022 is run against them. ``top/smoke`` frees no bin and passes with it.

M050 resets the consumer index of every ring to all ones. Every test wrote RING_CONS in its
setup, so none saw it. ``tracker/reset_values`` reads every bank of the tracker right after
reset, before its setup writes, and compares each register with the reset value of the
register reference.

.. list-table:: Mutant results, measured by ``make mutants-ci``
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Rows
   * - killed
     - 49
   * - survived, waived
     - M014 and M032

.. list-table:: Mutant rows, measured by ``make mutants-ci``
   :header-rows: 1
   :widths: 8 26 16 30 20

   * - Row
     - File
     - Operator
     - Test
     - Result
   * - M002
     - ``nk_tx_frame.sv``
     - invert_if
     - egress_q/credit_skip
     - killed
   * - M003
     - ``nk_egress_ram_q.sv``
     - force_ones
     - egress_q/random_a
     - killed
   * - M004
     - ``nk_local_req.sv``
     - eq_to_ne
     - regs/lreq
     - killed
   * - M005
     - ``nk_binmap.sv``
     - and_to_or
     - binmap/soak300
     - killed
   * - M006
     - ``nk_xlat_route.sv``
     - drop_and_term
     - xlat/routing
     - killed
   * - M008
     - ``nk_rx_decode.sv``
     - swap_ternary
     - rx_frame/decode
     - killed
   * - M011
     - ``nk_xlat_route.sv``
     - drop_and_term
     - xlat/routing
     - killed
   * - M012
     - ``nk_rx_decode.sv``
     - and_to_or
     - rx_frame/decode
     - killed
   * - M013
     - ``nk_local_req.sv``
     - plus_to_minus
     - regs/lreq
     - killed
   * - M014
     - ``nk_npt_timeout.sv``
     - const_inc
     - np_tracker/random_long
     - survived, waived
   * - M015
     - ``nk_local_req.sv``
     - zero_to_one
     - top/smoke
     - killed
   * - M016
     - ``nk_egress_q.sv``
     - one_to_zero
     - egress_q/random_a
     - killed
   * - M017
     - ``nk_egress_q.sv``
     - one_to_zero
     - egress_q/random_a
     - killed
   * - M018
     - ``nk_xlat.sv``
     - one_to_zero
     - xlat/random
     - killed
   * - M020
     - ``nk_rx_frame.sv``
     - plus_to_minus
     - rx_frame/decode
     - killed
   * - M021
     - ``nk_logwr.sv``
     - plus_to_minus
     - tracker/random_small_ring
     - killed
   * - M022
     - ``nk_drain.sv``
     - plus_to_minus
     - tracker/basic
     - killed
   * - M023
     - ``nk_epoch.sv``
     - zero_to_one
     - tracker/random
     - killed
   * - M024
     - ``nk_err.sv``
     - one_to_zero
     - regs/errors
     - killed
   * - M025
     - ``nk_rx_frame.sv``
     - force_ones
     - rx_frame/decode
     - killed
   * - M027
     - ``nk_msix.sv``
     - force_ones
     - regs/msix
     - killed
   * - M028
     - ``nk_egress_pkg.sv``
     - one_to_zero
     - egress_q/random_a
     - killed
   * - M029
     - ``nk_xlat_route.sv``
     - force_ones
     - xlat/routing
     - killed
   * - M030
     - ``nk_egress_q.sv``
     - plus_to_minus
     - egress_q/random_a
     - killed
   * - M032
     - ``nk_bitmap.sv``
     - force_ones
     - binmap/soak300
     - survived, waived
   * - M033
     - ``nk_regs.sv``
     - plus_to_minus
     - regs/route
     - killed
   * - M034
     - ``nk_logwr.sv``
     - const_dec
     - tracker/short_epochs
     - killed
   * - M035
     - ``nk_np_tracker.sv``
     - force_ones
     - np_tracker/random_long
     - killed
   * - M036
     - ``nk_bitmap.sv``
     - eq_to_ne
     - top/tracker_random
     - killed
   * - M037
     - ``nk_xlat_route.sv``
     - and_to_or
     - xlat/random
     - killed
   * - M038
     - ``nk_xlat_regs.sv``
     - force_ones
     - xlat/reset
     - killed
   * - M039
     - ``nk_cut_timer.sv``
     - eq_to_ne
     - top/guest_random
     - killed
   * - M040
     - ``nk_epoch.sv``
     - plus_to_minus
     - top/guest_random
     - killed
   * - M041
     - ``nk_drain.sv``
     - plus_to_minus
     - tracker/guests_basic
     - killed
   * - M042
     - ``nk_trk_regs.sv``
     - ne_to_eq
     - tracker/timer
     - killed
   * - M043
     - ``nk_trk_regs.sv``
     - invert_if
     - tracker/guests_basic
     - killed
   * - M044
     - ``nk_xlat.sv``
     - const_inc
     - top/guest_random
     - killed
   * - M045
     - ``nk_tracker.sv``
     - const_inc
     - top/guest_cut_all
     - killed
   * - M046
     - ``nk_err.sv``
     - force_ones
     - regs/reset
     - killed
   * - M047
     - ``nk_epoch.sv``
     - force_ones
     - tracker/guests_basic
     - killed by the epoch checker
   * - M048
     - ``nk_epoch.sv``
     - force_ones
     - tracker/guests_basic
     - killed by the epoch checker
   * - M049
     - ``nk_trk_regs.sv``
     - zero_to_one
     - tracker/ring_overflow
     - killed
   * - M050
     - ``nk_trk_regs.sv``
     - force_ones
     - tracker/reset_values
     - killed
   * - M051
     - ``nk_err.sv``
     - invert_if
     - regs/x16_order
     - killed by the CONTAIN read added to the test
   * - M052
     - ``nk_egress_stamps.sv``
     - one_to_zero
     - egress_q/stamps
     - killed
   * - M053
     - ``nk_err.sv``
     - eq_to_ne
     - regs/x16_order
     - killed
   * - M054
     - ``nk_xlat.sv``
     - swap_ternary
     - xlat/x16_random
     - killed
   * - M055
     - ``nk_trk_regs.sv``
     - and_to_or
     - tracker/x16_regs
     - killed
   * - M056
     - ``nk_xlat_regs.sv``
     - zero_to_one
     - xlat/x16_csr
     - killed
   * - M057
     - ``nk_msix.sv``
     - one_to_zero
     - regs/msix
     - killed by the bound checker
   * - M058
     - ``nk_egress_ram_q.sv``
     - plus_to_minus
     - egress_q/x16_random_a
     - killed
   * - M059
     - ``nk_err.sv``
     - force_ones
     - regs/error_irq
     - killed by the clear after reset added to the test
   * - M060
     - ``nk_npt_alloc.sv``
     - zero_to_one
     - np_tracker/random_long
     - killed

Two rows survive. M014 and M032 are waived with reasons and are not shown equivalent:

* M014 starts the age clear of the timeout unit at tag 1, so tag 0's age keeps its old value
  through reset. Tag 0's age is cleared when the tag goes live, a free tag does not age, and
  its aged-out flag is used only under the live and quarantine masks, so the reset value
  should not reach an output. An eqy run on ``nk_npt_timeout`` at 256 tags was stopped after
  15 minutes while still partitioning.
* M032 resets the bitmap store's ``clr_pending`` to ones. It is read only while ``clr_busy``
  is set, and every accepted clear loads it, so its reset value should not reach an output.
  eqy was not run, because it matches the register by name and compares its reset value.

M047 and M048 reset a guest's ``cut_time`` and ``closing_epoch`` in the epoch unit to all
ones. Both registers are loaded at every cut of their guest and are used only for records
written after a cut, so no test at the pins can see them. The epoch checker asserts that
``closing_epoch`` is one below the guest's epoch once it has been cut and zero before,
that ``cut_time`` takes the timer in the cycle after a cut and is zero before the first
cut, and these assertions kill both rows at the first cycle after reset.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

``dv/mutants/test_bugs.tsv`` holds deliberate test bugs, faults planted in a copy of the RTL
to show that one named check of the testbench works. They are not mutants and do not count
in the mutant figures. A row has the columns of the mutant table, may replace several
consecutive lines (written with a literal ``\n`` between them) and ends with the text that
the first failure of its test must contain. ``make test-bugs`` applies each row to its own
copy under ``build/test-bugs/`` and counts it only when that check reports first. A failure
that another check reports first, a build error or a time-out does not count. The target
runs outside CI.

.. list-table::
   :header-rows: 1
   :widths: 8 40 22 30

   * - Row
     - Fault
     - Test
     - First report must contain
   * - TB1
     - the non-posted tracker frees a released tag one cycle early
     - ``top/tag_bound_completion``
     - ``before it may be reused`` (tag ledger)
   * - TB2
     - the page of a parked write that replays after a freed bin woke it is not written into
       the bitmap, while its ``bit_set`` still lowers the pending count
     - ``top/random_guest_park``
     - ``nor covered by its overflow`` (parked-write rule)

TB1 is described with the tag ledger above. TB2 loses exactly the writes that the
parked-write rule is there for. In ``random_guest_park`` every case parks writes of one
guest in a full pool and then cuts that guest together with a guest that holds bins, whose
drain frees a bin and wakes the parked lookup. The replay takes the bin, sets its flag and
reports ``bit_set``, so the guest's drain completes on time. Its page never reaches the
bitmap, so the drain reads an empty bin, writes no record for it and declares no overflow.
The row detects the replay in the copy from the bin map's state, in the cycle after the
lookup left the park (park state idle while its stall count is still nonzero), and gates the
bitmap's page write with it.

With seed 158, ``make test-bugs`` killed TB2. The first error is the scoreboard's ``parked
write of guest 4, cut while another guest drained, is neither reported in epoch 0 nor
covered by its overflow``, at the completion record of case 0, and the page-set comparison
of the same epoch (``epoch 0 misses written pages``) follows it. No assertion fired. Eight
of the 16 parked writes of the run, one in each case, lost their page, and the other eight
were reported.

Gate-level simulation
---------------------

The synthesized netlist of the full design (``make synth``) runs the top-level smoke test
with ``make gls``. The simulator reads the ASAP7 cell models without their timing and the
register-file models in ``syn/models/``, and every register starts unknown. No random start
state is given. The testbench is the one of ``make test``, unchanged. ``dv/gls/nk_ntb_top.sv``
stands in for the RTL top: it takes the testbench's parameters, refuses any build but the
default one (the netlist is that build) and places the netlist, which the recipe renames to
``nk_ntb_top_gates``. The run has no delays, so it checks function and reset, not timing.

``dv/gls/nk_gls_xcheck.sv`` watches each side's control outputs: TX valid, sop, eop and
nullify, the six RX credit returns and the three error pulses. From the first clock edge
that sees ``rst_n`` high to the end of the run, every one of them must be 0 or 1 at every
edge, whether or not TX is valid. An unknown bit is an error, which fails the test, and the
checker prints the count of cycles checked, so a run in which reset was never released also
fails. The RTL checker ``nk_port_checker`` keeps its own, looser rules (sop, eop and nullify
only while valid).

.. list-table:: Gate-level run, measured by ``make gls``
   :header-rows: 1
   :widths: 30 40

   * - Item
     - Result
   * - Netlist
     - 523,720 cells from ``make synth`` of the present RTL, and the routed netlist of
       ``make pnr`` (635,547 cells) with ``GLS_NETLIST``
   * - top/smoke
     - pass on both, 63 s and 65 s
   * - Control outputs after reset
     - 1,573 cycles checked on each side of each netlist, none unknown

Times were taken on a shared machine and vary by a factor of about three with its load.

A planted fault was run once to see the check fail. In a copy of the netlist the inverter
that drives ``h_err_cor`` was fed from an undriven net, and ``make gls GLS_NETLIST=<copy>``
failed top/smoke with ``X check H: unknown after reset ... err_cor`` from the first edge
after reset. ``make gls`` runs top/smoke alone. ``GLS_TESTS`` can name more tests, and one
run of ``make gls GLS_TESTS='top/smoke top/random_traffic top/errors top/np_random
top/tracker_cut'`` passed all five with no unknown control output (77 s in all, 8 to 29 s
of simulation each), on the netlist before the last timing changes (413,939 cells). The bound RTL checkers are not part of the run, because the netlist
holds none of the units that they bind to.

Equivalence
-----------

The design is proved unit by unit, which takes seconds to a minute per unit, where the whole
design in one piece takes minutes and more than 14 GB of memory (see below).
``make equiv EQUIV_TOP=<module> EQUIV_PARAMS='<name>=<value> ..'`` synthesizes one unit
with the same libraries and constraints as ``make synth`` and proves that netlist equal to
the unit's RTL. With ``EQUIV_NETLIST=<file>`` it proves a given netlist instead,
such as a routed one. The register-file macros are compared at their pins. Each run
writes its verdict to ``result.txt`` in ``build/equiv/<module>/<origin>[-<overrides>]/``
(``-boxes`` is added where units are kept as boxes). Only a proof counts as a pass: a
difference, a refusal and a run that ends without an answer within ``EQUIV_WALL`` seconds
(1,800 by default) all fail.

``make equiv-units`` proves every unit that the top places, once for each set of
parameters, and then the top itself with those units as boxes, so that the proofs together
cover the whole default build. ``nk_local_req`` and ``nk_tx_frame`` are placed twice with
the same parameters and proved once. The builds without the tracker and without the
segment table are not proved.

.. list-table:: Equivalence of the synthesized units, measured by ``make equiv-units``
   :header-rows: 1
   :widths: 18 26 10 12 8 12

   * - Unit
     - Parameters
     - Cells
     - Result
     - Check (s)
     - Unknowns
   * - ``nk_rx_frame``
     - ``SIDE=0``
     - 5,744
     - equivalent
     - 5
     - must agree
   * - ``nk_rx_frame``
     - ``SIDE=1``
     - 5,737
     - equivalent
     - 4
     - must agree
   * - ``nk_xlat``
     - ``SIDE=0 TRACK_EN=0``
     - 64,491
     - equivalent
     - 39
     - must agree
   * - ``nk_xlat``
     - ``SIDE=1 TRACK_EN=1``
     - 65,776
     - equivalent
     - 39
     - must agree
   * - ``nk_np_tracker``
     - ``REQ_SIDE=0``
     - 57,389
     - equivalent
     - 38
     - any value
   * - ``nk_np_tracker``
     - ``REQ_SIDE=1``
     - 57,377
     - equivalent
     - 42
     - any value
   * - ``nk_local_req``
     - (defaults)
     - 14,997
     - equivalent
     - 9
     - any value
   * - ``nk_egress_q``
     - ``SIDE=0 LP_RAM=1``
     - 37,421
     - equivalent
     - 24
     - must agree
   * - ``nk_egress_q``
     - ``SIDE=1 LP_RAM=0``
     - 33,129
     - equivalent
     - 11
     - must agree
   * - ``nk_tx_frame``
     - (defaults)
     - 1,857
     - equivalent
     - 1
     - must agree
   * - ``nk_regs``
     - (defaults)
     - 6,521
     - equivalent
     - 5
     - must agree
   * - ``nk_doorbell``
     - ``SIDE=0``
     - 2,038
     - equivalent
     - 1
     - must agree
   * - ``nk_doorbell``
     - ``SIDE=1``
     - 2,084
     - equivalent
     - 2
     - must agree
   * - ``nk_msix``
     - ``SIDE=0``
     - 17,550
     - equivalent
     - 11
     - must agree
   * - ``nk_msix``
     - ``SIDE=1``
     - 17,454
     - equivalent
     - 10
     - must agree
   * - ``nk_err``
     - (defaults)
     - 7,587
     - equivalent
     - 8
     - must agree
   * - ``nk_tracker``
     - (defaults)
     - 118,619
     - equivalent
     - 61
     - any value
   * - ``nk_ntb_top``
     - units as boxes
     - 466
     - equivalent
     - 2
     - must agree

The table is one run of ``make equiv-units`` on the present RTL, with the checker on three
threads while other jobs shared the machine. The 18 netlists hold 533,091 cells with the two
doubled units counted twice, against 523,720 in the flat netlist of ``make synth``, because
flat synthesis also simplifies across the units' ports (constant inputs and unread outputs,
for example).

The flat netlist of the whole design can also be proved in one piece, as ``make pnr`` does
for each routed netlist (``make equiv EQUIV_TOP=nk_ntb_top EQUIV_NETLIST=<netlist>``). On
the present RTL that took minutes for either build, and more than 14 GB of memory for the
default build, so it must not share the machine with a layout run. The layout document
gives the figures.

"Unknowns" tells how an x of the RTL is treated. Where synthesis's reference writer reports
an x, the job lets the netlist take any value there, and the proof then says less for those
bits. The reference writer reports such an x in ``nk_np_tracker``, ``nk_local_req`` and
``nk_tracker``, for example on the arm of an ``if``/``else if`` chain that no condition
selects, for registers that hold their value in that case (``timeout_turn`` and
``refuse_held`` in ``nk_local_req``).

Routed netlists are proved with ``make equiv EQUIV_NETLIST=<routed netlist>``, which leaves
out the pinless fill, tap and decap cells and gives their count. ``make pnr`` calls it on the
netlist of each block it lays out, and the layout document gives the figures of both
builds. The synthesized netlist of the default build passes ``make gls`` (top/smoke, 1,573
cycles a side with no unknown control output).
