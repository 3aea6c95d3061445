Nikko-NTB non-posted tracker notes
==================================

Each direction has one tracker, ``nk_np_tracker``. It hands out tags to reads leaving the
NP queue, checks the completions that come back against what the read asked for, forwards
the good ones to FC with the original requester ID and tag, and answers reads that never
complete with a timeout request to the requester's side. The top level has two instances:
``u_npt_c`` (``REQ_SIDE = SIDE_H``) serves host reads that leave on C TX, and ``u_npt_h``
(``REQ_SIDE = SIDE_C``) serves chassis reads that leave on H TX.

The design is split into five modules under ``rtl/nptrk``:

* ``nk_npt_alloc`` holds the free list and builds the entry of a taken tag.
* ``nk_npt_match`` is the completion path, five register stages from ``cpl_ing`` to ``fc``.
* ``nk_npt_timeout`` holds the per-tag flags and ages and picks expiries and quarantine
  releases with two instances of ``nk_npt_pick``, a registered round-robin pick.
* ``nk_np_tracker`` joins them, holds the entry and progress RAMs, the timeout request
  queue, the error outputs, the credit release and the registers.

The number of tags is the parameter ``TAGS`` (256, a power of two, so proofs can run at 16).
``LANES`` is the number of completion lanes, one per beat half. The default build has one,
and the x16 build two, where lane 0 is the low half of the beat and comes first in ingress
order. Everything below holds for both unless a section says otherwise, and the section
Two completions per beat covers what the second lane adds.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Port
     - Type
     - Use
   * - ``cpl_ing``
     - ``nk_ing_if.dst``, ``LANES``
     - beats from RX framing of the completion side, one element per half; only TLPs of
       kind ``TK_CPL`` and ``TK_CPL_UNSUP`` are taken, everything else belongs to translation
   * - ``fc``
     - ``nk_qwr_if.src``, ``LANES``
     - forwarded completions into FC of the requester's port, each half in the lane it
       arrived in; ``ready`` is not used
   * - ``tag``
     - ``nk_tag_if.tracker``
     - tag offer to the NP queue head and the take with the request header
   * - ``tmo``
     - ``nk_tmo_if.src``
     - timeout requests to the local request unit of the requester's side
   * - ``csr``
     - ``nk_csr_if.slave``, ``LANES``
     - registers, one channel per side and lane, see Registers
   * - ``cfg_req``
     - ``cfg_side_t``
     - configuration of the requester's side; only ``bdf`` is used
   * - ``contained``
     - per side
     - containment of each side, see Containment
   * - ``cr_rel``
     - ``cr_rel_t``
     - CPL credits of dropped completions of all lanes; the other fields are zero
   * - ``err``
     - ``err_event_t [LANES-1:0]``
     - error events of the match stage, at most one per lane and cycle, lane 0 first
   * - ``tmo_err``
     - ``err_event_t``
     - ERR_CPL_TIMEOUT events, at most one per cycle
   * - ``flush_busy``
     - 1
     - a side is contained and a tag is still live or on its way to live

Tags
----

Every tag is in exactly one of four states: free (in the free list), allocating (taken,
entry being built), live (waiting for its completions) or quarantined. A tag released by a
completion spends one cycle on its way to the free list.

After reset the free list is filled with tags 0 to ``TAGS - 1``, one per cycle, and no tag is
offered until it is full. The first cycle out of reset is called r below, so the first offer
is in cycle r + ``TAGS`` and it is tag 0. ``tag.avail`` is high when the free list is not
empty, and ``tag.tag`` is the head of the list. A take in cycle c pops the head. The tag is allocating in
c + 1 and c + 2 and live from c + 3. Tags are handed out in the order they were freed. A
tag released by a completion in the match stage in cycle x is pushed at the end of x + 1 and
can be offered from x + 2. A quarantine release in cycle x is pushed at the end of x, after a
completion release pushed in the same cycle. Two releases of one beat (x16) are pushed
together, the low half's first.

The entry of a tag is built from the request header at the take and kept in the entry RAM.
It holds the translated requester ID (dword 1 of the header, as forwarded), the original
requester ID and 10-bit tag from the NP queue, the traffic class and attributes, and the
byte count and lower address that the completer will report for the first completion. Byte
count and lower address follow the PCIe rules for a memory read. For example, a read of
Length 3 at address 0x1004 with first byte enables 0b1100 and last byte enables 0b0011
has byte count 8 and lower address 0x06, and a zero-length read (Length 1, byte enables
0) has byte count 1. The request's side is not stored, because each instance serves one
side only.

The entry RAM is kept once per reader, because every reader needs it in the same cycle.
Each lane has a match copy (translated and original IDs, tag, byte count, lower address),
read by the completion headers of that lane. The retire copy (original IDs, tag, traffic
class, attributes, byte count, lower address) is read by expiries. All copies are 1R1W RAMs
written in cycle c + 2 of a take, when the tag goes live, and by nothing else. So the x16
build has three copies, two match copies and the retire copy, because an expiry and two
completion headers can read in one cycle.

A partial completion moves the byte count and lower address on. We keep that progress
apart from the entry, written only by completion updates, so allocations and updates never
meet on a write port and neither waits for the other. A flag per tag, cleared when the tag
goes live and set by its first update, tells the readers whether to take the byte count and
lower address from the progress or from the entry. Only partial completions update. A
completion that releases its tag writes nothing, so the usual one-completion read costs no
update. With one lane the progress sits in two 1R1W RAMs, one per reader. With two lanes it
has two write ports and three read ports, and we hold it in flops (256 entries of 20 bits).
A live-value table over 1R1W banks would need six banks of that size, one per write and
read port, where the flops cost one copy and three read multiplexers. The flops are split
into a byte count array and a lower address array, because synthesis refuses a flop array
over 4,096 bits. They return the old value in a cycle that writes the same entry, and the
match pipeline forwards around that exactly as it does for the RAMs. The busy flags are
flops in ``nk_npt_timeout`` in both builds, set and cleared by each lane.

Completion path
---------------

The completion path has exactly five register stages, the same as translation, so an FC
write and an FP write of TLPs that arrived in the same cycle happen in the same cycle. A
first beat on ``cpl_ing`` in cycle t0 is on ``fc`` in t0 + 5, that is seven cycles after the
RX pins. Every beat of a forwarded completion moves one stage per cycle, and the payload is
never shifted.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - t0
     - beat on ``cpl_ing``; a completion header reads the match copy at its tag
   * - t0 + 1
     - RAM data, corrected for the RAM writes of t0, with the progress taken when the tag's
       flag is set; byte span and next byte count and lower address computed from the header
       alone
   * - t0 + 2
     - newer writes forwarded into the entry: the completion update and the entry going live
       in this cycle, and the RAM writes of t0 + 1; requester ID, byte count and lower
       address compared
   * - t0 + 3
     - match stage: decision against the tag flags and the expiry of this cycle, busy mark,
       and at a good last beat the update or release; error event and credit release
   * - t0 + 4
     - header rewrite
   * - t0 + 5
     - beat on ``fc``

The header rewrite replaces the completer ID with ``cfg_req.bdf`` (the bridge's ID on the
requester's side), the requester ID with the original one, and the tag with the original
10-bit tag (T9 and T8 in dword 0, the low byte in dword 2). It also clears TD and drives
dword 3 to zero, because a completion header has three dwords and dword 3 of the slot is
padding. A completer that generates ECRC sends TD set, and we forward no digest, so the bit
must not leave set. All other bits are forwarded as received, including EP.

Because the arithmetic in t0 + 1 uses the completion's own byte count and lower address,
and they must equal the entry's for the completion to be used, the entry compare can wait
until t0 + 2, where the forwarding happens.

Checks
~~~~~~

The match stage decides one outcome for each completion header, in this order.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Condition
     - Outcome
     - Logged as
   * - ``hdr_err`` set by RX framing
     - dropped
     - not logged here, because RX framing reports it
   * - kind ``TK_CPL_UNSUP``, tag bits above the tag index nonzero
     - dropped
     - ERR_CPL_UNEXPECTED
   * - requester ID equal to the entry's, tag quarantined or expiring in this cycle
     - dropped
     - ERR_CPL_LATE
   * - requester ID equal, tag live, error status (anything but SC)
     - forwarded
     - ERR_CPL_STATUS at a good last beat
   * - requester ID equal, tag live, SC, in order
     - forwarded
     - none
   * - requester ID equal, tag live, SC, not in order
     - dropped, tag stays live
     - ERR_CPL_MISMATCH
   * - anything else (tag free or allocating, requester ID different)
     - dropped
     - ERR_CPL_UNEXPECTED

A successful completion is in order when it carries data, its byte count (0 meaning 4096)
equals the remaining byte count, its lower address equals the expected one, and its length
does not run past the last byte. With L payload dwords and lower address a, the completion
covers 4L - (a mod 4) bytes. If that is less than the remaining byte count, the completion is
a partial one. Otherwise it is the last one, and it must cover fewer than four bytes beyond
the remaining count. An error-status completion is checked on its tag and requester ID
only.

Commit at the last beat
~~~~~~~~~~~~~~~~~~~~~~~

The header only decides and marks a multi-beat completion's tag busy. The tag state changes
at the completion's last beat, in the match stage, and only if that beat is not bad. A
partial completion then sets the remaining byte count to the old one minus the bytes it
carried and the expected lower address to (a rounded down to a dword) + 4L, modulo 128. A
last completion, or any error-status completion, releases the tag to the free list. A
forwarded completion whose last beat is bad is nullified downstream, so nothing changes and
the tag stays live. Busy ends at the last beat in either case.

Two one-beat completions to one tag in consecutive cycles are checked in arrival order, the
second against the state that the first leaves. The second reads the RAM before the first
has written it, and gets the first one's update by forwarding in t0 + 2.

A completion header on ``cpl_ing`` in cycle t0 finds its tag live if the tag was taken in or
before cycle t0, and not live if it was released by a completion whose last beat was on
``cpl_ing`` before t0.

Two completions per beat
~~~~~~~~~~~~~~~~~~~~~~~~

In the x16 build each beat has two halves, and a completion can start in either. Its halves
follow low, high, next beat's low, so one that starts in the high half goes on in the low
half of the next beat. We give the match pipeline one lane per half. Stages 0 to 2 and 4 to
5 are the single-lane stages twice, and the match stage decides the low half first and the
high half against what the low half left. The rules of one lane then hold with the halves
taken in ingress order:

* The high half sees the low half's advance of byte count and lower address. Two partial
  completions of one tag in one beat (32 bytes each of a 64-byte read) are both forwarded,
  and the second is checked against byte count 32.
* After a release by the low half (its last byte, or an error status) the tag is not live,
  so a completion of that tag in the high half is unexpected, exactly as it would be one
  beat later.
* An expiry applied in a cycle holds for both halves of the beat in the match stage, so
  both halves are on the same side of the expiry. A low-half completion that meets the
  expiry is late, and so is a high-half completion of the same tag in that beat, as it
  would be one beat later when the tag is quarantined.
* A low half that ends a completion with a bad last beat changes nothing, and a high-half
  completion of the tag is checked against the state from before it.
* A completion that ends in the low half and one of the same tag that starts in the high
  half leave the tag busy. The flags are written lane by lane, low half first.

We keep the two lanes parallel rather than chained. In stage 2 the high half is compared
both against the entry after this cycle's commits and against the low half's advance of the
same beat, and the match stage only selects by the low half's commit or release. The low
half's advance is its own header arithmetic, or, when the low half continues a completion,
the entry of the completion in progress after the beat now in the match stage.

Both lanes reach ``fc`` in the lanes they arrived in, five cycles after ``cpl_ing``, so a
completion that continues from lane 1 into lane 0 of the next beat keeps its order, and a
dropped completion leaves its halves idle.

Timeout
-------

The prescaler counts cycles and ticks every ``TMO_PRESCALE`` cycles (0 counts as 1), in the
cycle in which its count reaches ``TMO_PRESCALE`` - 1. It restarts from zero after reset and
after every write to ``TMO_PRESCALE``. Every live and every quarantined tag has an 8-bit age,
which is set to zero when the tag goes live and when it expires. The tick is registered once
before it reaches the 256 age counters, so the ages of the tags that are live or quarantined
in the cycle after a tick go up by one at the end of that cycle, up to 255. ``TMO_LIMIT`` of
zero turns the timeout off.

A live tag that is not busy is due when its age is at least ``TMO_LIMIT``, and it then
expires. Due tags are served round-robin, one per cycle. In every cycle the expiry pick
chooses the candidate for the next cycle: the first due tag after the pointer in the cyclic
order 0, 1, ..., 255, 0, ..., other than the current candidate. The pointer is the last tag
picked. After reset it is tag 255, so the first search starts at tag 0, and it does not move
while no tag is due. The candidate expires in its cycle if it is still live, not busy and due
and the expiry has room (see below). A candidate that is held back for room stays the
candidate in the next cycle, and the pointer stays with it, so it keeps its turn.

So a tag that becomes due behind the pointer waits for the next sweep, however often the
tags ahead of it come due again. For example, if tags 3, 40 and 200 are due and tag 100 was
picked last, they expire in the order 200, 3, 40, and a tag 150 that becomes due once 200
is picked comes after 40. As a bound, a tag that is due in every cycle from cycle n on expires by
cycle n + 256 + h, where h is the number of cycles from n on in which the candidate was held
back. For a lone tag, the expiry is applied three cycles after the tick that brings its age
to the limit.

The pointer is kept as a 256-bit mask of the tags after it, loaded with each pick. The
pick searches the request word twice side by side, once under the mask and once whole, and
takes the masked result if it found a tag, else the whole one. Each search works on 16
groups of 16 tags: every group finds its lowest request while the group level finds the
lowest group with one, and one AND per tag joins the two, so there is no pointer mux or
index compare ahead of the search. The tags above the picked one are exactly the tags
with a request below them, so the search's prefix terms give the next mask directly.
``nk_npt_pick_chk`` checks that the mask and the one-hot candidate match the index. The
pick's own bench (``dv/unit/pick``) compares every pick of 100,000 cycles with a plain loop
over the cyclic order, for sparse, dense and wrapping request words with holds and the
second word mixed in. Containment makes every live tag that is not busy due,
and a ``TMO_LIMIT`` of zero every quarantined tag, so each of these reaches all 256
requests. Each pick therefore searches two request words, one with the aged-out flags and
one without, and containment (or the zero limit) only selects between the two results.
Each tag's aged-out flag is a register loaded from the next age and the next ``TMO_LIMIT``,
so it always equals the compare of the current ones, and neither the limit's fanout nor the
compare lies on the way to the pick.

Expiries are held back only when the timeout request queue has no room. The queue holds
three requests, and an expiry is applied in a cycle only if the requests queued plus the
one being read for the previous cycle's expiry are fewer than three. With ``tmo.ready``
held high this never holds an expiry back. Error reporting never does, because timeouts
have an error output of their own.

An applied expiry makes the tag quarantined and sets its age to zero. The retire copy and
its progress RAM are read in the same cycle, so the timeout request is on ``tmo`` two cycles after the expiry
(original requester ID and tag, traffic class, attributes, remaining byte count and lower
address). ERR_CPL_TIMEOUT is logged with the header of the CA completion that the request
will produce (completer ID ``cfg_req.bdf``, status CA, remaining byte count), on the
requester's side.

Expiries are applied in the match stage, serialized with completions there. An expiry and a
completion header for the same tag in the same cycle make the completion late. The boundary
at the RX port is therefore:

   A completion whose first beat is on the RX pins in cycle t is late if the expiry of its
   tag is applied in or before cycle t + 5, and it is checked as usual otherwise.

On ``cpl_ing`` this is a header in cycle t0 = t + 2 against an expiry in or before t0 + 3.
For example, if the tick in cycle 1000 brings tag 17's age to the limit and no other tag
expires, the expiry is applied in 1003 and the timeout request is on ``tmo`` in 1005. A
completion for tag 17 with its first beat on the RX pins in cycle 997 is checked and can
complete the read, and one on the pins in 998 is late.

A completion that reaches the match stage after the expiry finds the tag quarantined. A
quarantined tag is freed when its age reaches ``TMO_LIMIT`` again, that is after one more
timeout period counted in ticks. A second pick, which works like the first but is never held
back, frees one such tag per cycle, three cycles after that tick for a lone tag, and within
256 cycles of the cycle from which the tag qualifies. Completions to it before
then are late. While ``TMO_LIMIT`` is zero every quarantined tag counts as due for release,
so the second pick frees them one per cycle, as after a containment (pick_random writes a
zero limit while tags are quarantined).

Errors and credits
------------------

Match stage events leave on ``err`` two cycles after the match stage, with the received
header and the completion side, each lane on its own element, so the error block logs the
low half first. Timeout events leave on ``tmo_err`` two cycles after the
expiry, in the cycle in which the timeout request is on ``tmo``. The two outputs are
separate inputs of the error block, so neither kind waits for the other, nothing is
dropped, and a completer that sends a logged drop in every cycle does not delay any
expiry. The error block gives the completion checks the first-error priority when both
report in one cycle.

Every dropped completion releases one CPL header credit and ceil(payload bytes / 16) data
credits on ``cr_rel`` in the cycle after the match stage. With two lanes both drops of a
beat are in the same release, so ``cr_rel.cpl_hdr`` is 2 when both halves drop.
``cr_rel.cpl_data`` carries at most 127 per cycle, and the rest follows in later cycles.
A second drop in a beat is at most three data credits, because a completion that starts
in the high half follows one that ended in the low half, so the backlog stays under 384. Forwarded completions are released by
the egress queue when they leave FC.

Registers
---------

The block sits at 0x0C00 for ``u_npt_h`` (reads leaving on H TX) and at 0x0D00 for
``u_npt_c`` (reads leaving on C TX). Accesses come from both BARs, on one channel per side
and lane, numbered side * ``LANES`` + lane (host low, host high, chassis low, chassis high in
the x16 build). Channels are applied in that order, so the chassis's bytes win over the
host's. In the default build a read returns the value from before any write in the same
cycle. In the x16 build a read sees the writes of the lower channels in its cycle (a
counter cleared by a lower channel reads as zero), and not those of higher ones. Either way
the data is on ``csr.rdata`` one cycle after the request. Other addresses read as zero.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - TMO_PRESCALE
     - RW
     - 53300
     - [23:0] cycles per tick, 0 counts as 1; [31:24] read as zero; a write restarts the
       prescaler
   * - 0x04
     - TMO_LIMIT
     - RW
     - 100
     - [7:0] timeout in ticks, 0 turns the timeout off
   * - 0x08
     - LIVE
     - RO
     - 0
     - number of live tags
   * - 0x0C
     - LATE_CNT
     - RO, write clears
     - 0
     - late completions, saturating
   * - 0x10
     - UNEXP_CNT
     - RO, write clears
     - 0
     - unexpected completions, saturating
   * - 0x14
     - TMO_CNT
     - RO, write clears
     - 0
     - expiries, saturating

The reset values give a tick of 100 us and a timeout of 10 ms at 533 MHz. A counter write
with any byte strobe of its dword clears it, and an event in the same cycle counts from
zero. LATE_CNT and UNEXP_CNT count in the cycle after the match stage, by one for each
lane, and TMO_CNT in the cycle after the expiry.

Containment
-----------

Containment uses the expiry path. While either side is contained, every live tag that is
not busy counts as aged out, so the expiry pick retires them one per cycle, in the same
way and with the same checks as timeouts. A completion that meets such an expiry in the
match stage is late, as for a timeout.

When the completer's side is contained, each retired tag sends a timeout request and is
quarantined, exactly as if it had timed out (``ERR_CPL_TIMEOUT`` is reported and TMO_CNT
counts it). When the requester's side is contained, the expiry is quiet: the tag is
quarantined, but nothing is pushed to the timeout FIFO, no event is raised and TMO_CNT does
not count, because the requester cannot take the answer. A quiet expiry needs no room in
the timeout FIFO, so a stalled ``tmo.ready`` does not hold it back. When
both sides are contained, the expiry is quiet.

A busy tag is retired after its completion's last beat. RX framing lets a TLP that has
started finish, so this takes at most one completion. A tag taken in the cycle containment
begins goes live two cycles later and is retired then.

With ``TMO_LIMIT`` at zero a quarantined tag is freed at once, because no tick would ever
end the quarantine. ``flush_busy`` is high while a side is contained and a tag is live or
on its way to live, and the error block holds a software exit of either side's containment
while it is high.

Limitations
-----------

These follow from the design and were found by reasoning, not by a failing test:

* An expiry that sends an answer needs room in the timeout request queue, so expiries go no
  faster than the local request unit takes requests, and the bound of the pick grows by
  every cycle in which ``tmo.ready`` holds an expiry back.
* A tag quarantined while ``TMO_LIMIT`` is zero is freed at once, so it has no protection
  against a late completion.
* The high half's decision waits for the low half's commit or release only through a final
  select, but that select still follows the low half's decision, so the high half's commit
  path is a few gates longer than the low half's. ``make synth`` builds the default build
  only, so the x16 timing of the tracker has not been measured by a make target.
* Containment retires one tag per cycle, also when the requester is contained and no answer
  is sent. With all 256 tags live, a containment exit therefore waits about 260 cycles for
  the tracker, and a request that the side sends before the exit is applied is dropped at
  RX. A quiet retirement of all tags in one cycle would remove the wait.

Rules for the specification
---------------------------

These are the facts at the ports that verification relies on, for the specification:

* A completion is checked on tag, requester ID, byte count, lower address and length, with
  the outcomes in the Checks table, and error-status completions on tag and requester ID
  only.
* The tag state changes only at a good last beat. A completion with a bad last beat changes
  nothing.
* A completion whose first beat is on the RX pins in cycle t is late if the expiry of its tag
  is applied in or before cycle t + 5. The expiry of a lone tag is applied three cycles
  after the tick that brings its age to ``TMO_LIMIT``.
* A completion whose first beat is on the RX pins in cycle t finds its tag live if the tag
  was taken in or before cycle t + 2.
* Expiries are picked round-robin. The candidate of cycle n + 1 is the candidate of cycle n
  if that one was held back in cycle n, that is, the timeout request queue had no room and
  the requester's side was not contained. Otherwise it is the first
  tag after the pointer, in the cyclic order 0 to 255, that in cycle n is live, not busy and
  due (age at least ``TMO_LIMIT``, or a side contained), other than the candidate of cycle
  n, and there is none if no tag qualifies. The pointer is the last candidate chosen, 255
  after reset, and it stays while no candidate is chosen or the candidate is held. A
  candidate expires in its cycle if it is still live, not busy and due and there is room or
  the expiry is quiet, so at most one tag expires per cycle.
* Quarantine releases are picked in the same way, among quarantined tags whose age is at
  least ``TMO_LIMIT`` (every quarantined tag while it is zero), and are never held back. A
  quarantined tag is reused after one more timeout period.
* A tag that is due in every cycle from cycle n on expires by cycle n + 256 + h, where h is
  the number of cycles from n on in which an expiry candidate was held back. A tag that may
  leave quarantine in every cycle from n on leaves by n + 256.
* The completion path is five cycles from ``cpl_ing`` to ``fc``.
* With two lanes, the halves of a beat are matched in ingress order, low half first, as the
  section Two completions per beat lists, and the expiry boundary is a beat. Two releases of
  one beat enter the free list low half first, ahead of that cycle's quarantine release.
* With two lanes, a register read sees the writes of the lower channels in its cycle.

Verification
------------

The unit testbench in ``dv/unit/np_tracker`` is class-based. Its reference model was written
from the rules above. It is stepped once per cycle with the inputs of that cycle and predicts
every output cycle by cycle: ``tag.avail`` and ``tag.tag``, every ``fc`` beat with its
rewritten header, every ``tmo`` request, every ``err`` event, ``cr_rel`` and ``csr.rdata``.
The driver sends completions on ``cpl_ing`` (with posted writes mixed in, which the tracker
must ignore), takes tags for queued reads, and toggles ``tmo.ready``. The checker
``nk_np_tracker_chk`` is bound in every test. It checks, among other things, that every tag
is in exactly one state, that no tag is offered twice, that busy tags are live, that the live
count matches the flags, and that no queue overflows. For each lane it checks that a tag is
advanced or released only while live and never at its expiry, and with two lanes that a
tag is released at most once in a beat, that nothing follows a low-half release of the tag
in the high half, that two advances of one tag in a beat leave the byte count falling, and
that the halves of a TLP arrive back to back. On ``fc`` it checks that the first beat of
every forwarded completion has TD clear and a zero dword 3. At the end of every test the
model's own record is checked against the bounds of the round-robin picks: no tag waited
more than 256 cycles for its expiry, not counting held cycles, or for its quarantine
release.

The bench takes the parameter ``X16_EN`` and derives ``LANES`` from it. A test line in
``tests.txt`` that names the build ``x16`` after its seed runs with two lanes. The driver
then fills both halves of a beat from the stream of completions, low half first, and a
completion may name the half it starts in. ``+idle=N`` leaves N percent of the halves that
could start a completion idle, so alignments vary. The model steps the halves of a beat in
ingress order, each against the tag state that the half before it left, with the expiry of
the cycle applied to both, and predicts ``fc`` and ``err`` per lane.

The pick tests also compare the picks with a second reference, ``dv/tb/nk_pick_ref.svh``,
which knows only the pick rules. It is given the takes, ticks, limit, containment,
``tmo.ready`` and the busy cycles of each tag, and lists every expiry and release by cycle
and tag. A test reads the expiries off ``tmo_err``, two cycles after each. Where no tag is
free and a read waits, a release shows as the take of its tag one cycle later, and
otherwise the test compares the reference with the unit model's record of the releases,
whose order the tag offers show.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it does
   * - alloc_all
     - 300 reads for 256 tags; the rest wait and take tags as completions free them
   * - split
     - random split completions, in order per tag and out of order across tags
   * - bad_fields
     - wrong byte count, lower address, requester ID, upper tag bits, unsupported kind,
       header error, too long, no data, and tags never taken
   * - short_long
     - completions bad at the last beat, single and split, then the good ones
   * - status
     - UR and CA completions, alone and after partial completions, with and without data
   * - cpl_header, cpl_header_c, x16_cpl_header
     - 24 reads each answered by one completion with TD set in most and a nonzero dword 3 in
       all, some poisoned and some CA without data. The first is a 16-byte read answered by
       a CplD of Length 4 with dword 3 0xCBC1F348, which must leave with dword 0 0x4A000004.
       The test builds every expected header from the read and the completion it sent and
       compares it with the header on ``fc``, apart from the model's own check
   * - b2b
     - one-beat completions at full rate to one tag and alternating between two tags, takes
       in every cycle while updates come in every cycle, and completions from two cycles
       before to four cycles after the take of their tag
   * - wbuf_hold
     - a tag allocated during a stream of one-beat partial completions to another tag, while
       its own completions update it and while it expires
   * - update_stream
     - 80 one-beat partial completions to one tag in consecutive cycles while 40 reads take
       tags; no read may wait for a tag
   * - expiry
     - 64 tags expiring together, one per cycle, with ``tmo.ready`` backpressure and
       unexpected completions meeting the expiries
   * - err_flood
     - 600 unexpected completions in consecutive cycles while 64 tags come due; all 64
       expire during the flood in consecutive cycles, and every completion and every
       timeout is reported
   * - fair
     - all 256 tags due at once while reads keep taking the tags that come back, so low tags
       are due again long before the sweep reaches the high ones; tag 255 must still expire,
       and every tag expire and leave quarantine within the bound
   * - tmo_boundary
     - all tags live and a read waiting; three tags expire one tick apart, and their
       completions reach the match stage one cycle before, in, and one cycle after the
       expiry
   * - quarantine
     - one tag expires while the others churn; a late completion during quarantine, and the
       release one period later
   * - containment, containment_c
     - the completer's side contained with 80 reads outstanding, some split and one
       completion in flight: every other live tag retired with a timeout request, later
       completions late, quarantine ending one period later, tags taken again
   * - containment_off
     - as containment with the timeout off, the quarantine ending at once
   * - containment_quiet, containment_quiet_c
     - the requester's side contained with ``tmo.ready`` low: every live tag quarantined
       without a request, then both sides contained
   * - regs, regs_c
     - register widths, strobes, both channels in one cycle, counters; both instances
   * - pick_order, pick_order_c
     - 192 scattered tags (0 and 255 among them) due on one tick and the other 64 on the
       next, with ``tmo.ready`` held low long enough that the second tick falls inside the
       first sweep; a nullified three-beat completion makes a candidate busy in its own
       cycle, and releases of the first expiries meet the last expiries
   * - pick_reset
     - a reset 127 expiries into a sweep, then six scattered tags (0 and 255 among them)
       due together, which must expire and leave quarantine in tag order from tag 0
   * - pick_contain, pick_contain_c
     - with the timeout off, the completer's side contained with all 256 tags live and both
       pointers at tag 101; the sweep runs 102 to 255, 0 to 101, each tag is released two
       cycles after its expiry and taken again, and a busy candidate waits for the wrap
   * - pick_random_a, pick_random_b, pick_random_c, pick_random_long
     - random reads, one-beat completions, nullified completions of three or more beats,
       ``tmo.ready`` low in bursts, one containment and ``TMO_LIMIT`` rewritten now and then
       (to zero at times), with a timeout of a few dozen cycles
   * - random_a, random_b, random_c
     - random reads, completions, wrong completions, expiries, register accesses
   * - random_init
     - as random, from a random initial state of the tracker
   * - latency
     - measures the ``fc`` latency
   * - throughput
     - 512-byte reads, one completion each 800 cycles after the read, a read every eight
       cycles
   * - random_long
     - as random, ten times longer
   * - x16_pairs
     - x16: 256 32-byte completions at two per beat to 256 adjacent tags, then two to each
       of 128 tags, so both halves of a beat carry one tag; all forwarded, in 128 beats each
   * - x16_same_tag
     - x16: two completions of one tag in one beat, the second after a partial first with
       error status, with a stale byte count, or nullified, the second after a first that
       carries the last byte, and the second after a nullified first
   * - x16_dr34
     - x16: a second completion after a release by the low half, in the same beat and one
       beat later (both unexpected), and after the low half met the tag's expiry, in the
       same beat and one beat later (both late)
   * - x16_tmo_high
     - x16: completions in the high half one beat before, in and one beat after the expiry
       of their tag, beside another tag's completion in the low half
   * - x16_busy_pass
     - x16: a completion that ends in the low half and one of the same tag that starts in
       the high half of that beat, with the tag due; it must stay busy and not expire
   * - x16_regs
     - x16: register writes and reads on all four channels in one cycle
   * - x16_split, x16_split_idle, x16_random_a, x16_random_b, x16_random_c,
       x16_random_long, x16_bad_fields, x16_short_long, x16_status, x16_b2b, x16_expiry,
       x16_tmo_boundary, x16_quarantine, x16_containment, x16_containment_quiet,
       x16_regs_both, x16_latency, x16_throughput, x16_alloc_all, x16_update_stream,
       x16_wbuf_hold, x16_err_flood, x16_pick_random
     - the tests of the same name in the x16 build, some with idle halves

All tests run with ``make test``. The measured figures, from
``make test TESTS='np_tracker/latency np_tracker/throughput np_tracker/x16_latency
np_tracker/x16_throughput'``:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Measured
     - Requirement
   * - ``fc`` latency from ``cpl_ing``
     - 5 cycles
     - exactly 5
   * - read data at the ``fc`` output, 800-cycle completion latency
     - 56.8 bytes per cycle
     - 53.2 bytes per cycle
   * - reads in flight in that test, at most
     - 212
     - at least 93 without a read waiting for a tag
   * - ``fc`` latency from ``cpl_ing``, x16 build
     - 5 cycles
     - exactly 5
   * - read data at the ``fc`` output, 800-cycle completion latency, x16 build
     - 113.7 bytes per cycle
     - 106.4 bytes per cycle
   * - reads in flight in that test, at most, x16 build
     - 180
     - at least 166 without a read waiting for a tag

In the throughput test reads leave every eight cycles, faster than nine-beat completions can
return, so the reads in flight grow past 93 and no read waits for a tag in the measuring
window (cycles 3,000 to 9,000). The limit is the ``cpl_ing`` stream of nine-beat
completions (56.9 bytes per cycle), not the tracker. In the x16 build reads leave four and
five cycles apart in turn, as fast as completions of nine halves return (113.8 bytes per
cycle), so again the completion stream is the limit.

The tests use ``u_npt_c``'s parameters (``REQ_SIDE = SIDE_H``) except regs_c and random_c,
which drive ``u_npt_h``. The unit tests run at 256 tags only. The formal proofs run at 16
tags and are described in the Nikko-NTB formal proofs, section Non-posted tracker.
