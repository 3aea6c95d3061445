Nikko-NTB egress queues and TX framing
======================================

Each TX port has one ``nk_egress_q`` and one ``nk_tx_frame``. The egress queue holds what
is waiting to leave on the port, keeps posted writes, reads and completions in the order
the specification asks for, and picks the next TLP among the heads that hold enough TX
credit. TX framing keeps the controller's credits, registers the beats onto the TX pins and
sets nullify. ``u_egq_h`` and ``u_txf_h`` serve H TX, ``u_egq_c`` and ``u_txf_c`` C TX.
Both builds place the same units, the x16 build with ``LANES = 2`` (see x16 build).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Job
   * - ``nk_egress_q``
     - the five queues, the TLP counters for the stamps, and the RX credit release
   * - ``nk_egress_trim``
     - write side of FP and FC: data credits on every beat, overlong TLPs closed
   * - ``nk_egress_ram_q``
     - a queue in ``nk_ram_1r1w`` with a three-entry output buffer and bypass (FP, FC, NP,
       and LP on H TX)
   * - ``nk_egress_lp``
     - LP: merge of ``lp_log`` and ``lp_msg`` into a RAM queue (``LP_RAM = 1``), or one-beat
       messages in flops (``LP_RAM = 0``)
   * - ``nk_egress_stamps``
     - the ordering stamps of one queue and their reached flags
   * - ``nk_egress_arb``
     - credit check, round robin, port hold and the output register toward TX framing
   * - ``nk_tx_frame``
     - TX credit counters, charge and restore, link handling, output register to the pins

Pipeline
--------

A posted write or completion whose first beat is on ``fp`` or ``fc`` in cycle t is on the
TX pins in t + 3 on an idle port with credit. Every later beat follows one cycle behind the
one before it.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Cycle
     - Register
     - Work
   * - t
     - queue output buffer
     - the beat is written to the RAM, or, when the queue is empty, straight into the output
       buffer
   * - t + 1
     - ``nk_tx_if`` beat register in ``nk_egress_arb``
     - stamps and credit check of every head, round robin, beat select
   * - t + 2
     - TX pins register in ``nk_tx_frame``
     - charge of the credits, nullify, link gating
   * - t + 3
     - (pins)
     -

The same three cycles hold for NP, LC and LP entries, counted from the cycle in which they
are written (for LP, the cycle of the last beat, and one more when that beat went through
LP's RAM, see LP below). The unit test ``egress_q/latency`` of ``make test`` measures 3
cycles for every queue.

Queues
------

.. list-table::
   :header-rows: 1
   :widths: 10 30 25 35

   * - Queue
     - Holds
     - Storage
     - Written from
   * - FP
     - forwarded posted writes, with their prefix state
     - 128 beats of 512 bits, RAM
     - ``fp``, cut-through
   * - FC
     - forwarded completions
     - 128 beats, RAM
     - ``fc``, cut-through
   * - LP
     - the bridge's posted writes
     - H TX: 128 beats and at most 32 TLPs, RAM; C TX: 4 one-beat messages, flops
     - ``lp_log`` and ``lp_msg``, with ready
   * - NP
     - forwarded read headers with the original requester ID, tag and prefix state
     - 32 entries, RAM
     - ``np``
   * - LC
     - the bridge's completions, a header and up to two data dwords
     - 4 entries, flops
     - ``lc``, with ready

FP, FC and NP never refuse an entry. The RX credits that the peer port has returned bound
them: at most 32 TLPs and 256 data credits of posted writes, which is at most 96 beats, and
the same for completions and reads. The checkers assert that no queue overflows.

A RAM queue reads its RAM ahead into a ring of three registers, so its head can be popped in
every cycle. An entry is read from the RAM only in a cycle after it was written, so the RAM
never reads the address it writes. The pop comes late in the cycle from the arbiter, so it
only moves the ring's read pointer and count. The third register is there because of cut-
through: a TLP that waited for credit with two beats in the ring starts while its tail is
still arriving, and with two registers the next beat would have to wait for the RAM.

The beats of a TLP arrive one per cycle without gaps and leave the same way, so a TLP can be
granted at its first beat. Its later beats are always in the queue by the time they are
needed.

Prefixes
~~~~~~~~

A forwarded write or read can carry a PASID prefix. FP and NP keep 23 bits of prefix state
with each TLP (``pfx_t``: a present bit, Privileged Mode Requested, Execute Requested and
the 20-bit PASID), taken from ``fp.pfx`` at the first beat and from ``np.pfx``. The present
bit is what keeps an untagged TLP apart from one tagged with PASID 0 (DR27). LP, FC and LC
carry no prefix, so whatever their write ports hold in ``pfx`` is ignored.

We keep the state in the queue RAMs, beside the beat in FP and beside the header in NP, and
not in a flop array indexed by the FP TLP or the NP slot. A RAM word then moves with its
entry through the read-ahead ring and through the bypass of an empty queue, so the prefix
reaches the head in the same cycle as its first beat and the latency does not change. FP
writes the prefix only with the first beat and zero with the others. The cost is small
because both words still fit the macro columns that the queues already use.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Queue
     - RAM word, bits
     - RAM macros (tiled width)
     - Flops added per port
   * - FP
     - 533 + 23 = 556
     - 9 of 128x64 (576), unchanged
     - 69, the three ring registers
   * - NP
     - 154 + 23 = 177
     - 4 of 32x46 (184), unchanged
     - 69, the three ring registers

The prefix also adds 23 flops to the ``nk_tx_if`` output register of the arbiter, the 33 of
the report on ``err`` and the 33 of ``tx_prefix_valid`` and ``tx_prefix`` in TX framing,
which were constant before. That is 227 flops per port and no RAM. The flop array would
have needed 32 entries of 23 bits for each queue, 1,472 flops per port, because FP holds at
most 32 TLPs and NP 32 requests. The counts are from the widths in the RTL; synthesis of
the unit was not run for them. Note that the FP word has 20 spare bits before it needs a
tenth macro column.

Overlong TLPs
~~~~~~~~~~~~~

RX framing checks the payload length only at the last beat, so a TLP with more beats than
its Length field allows reaches FP or FC whole, and its RX credits pay only for what the
Length allows. ``nk_egress_trim`` counts the beats of every TLP. At the last beat that the
Length allows, if that beat is not the last one, it writes the beat as the last one with
bad set and drops the rest, so the TLP leaves with nullify. A TLP that is shorter than its
Length is stored as it comes; RX framing has already marked its last beat bad.

LP
~~

On H TX, LP takes record TLPs from ``lp_log`` and one-beat MSI-X messages from ``lp_msg``
through one write port. A message is taken only between log TLPs, and a message that arrives
while a log TLP is being written waits behind it. When both wait at a boundary, LP takes the
kind it did not take at the last boundary at which both waited (a message at the first one
after reset), so records and messages alternate while both wait and a stream of messages
delays a drain by at most one message per record. For example, with three records and five
messages waiting, LP takes message, record, message, record, message, record, and then the
last two messages. ``lp_log.ready`` and ``lp_msg.ready`` are low while LP holds 128
beats or 32 TLPs. An LP TLP becomes eligible only when its last beat is in.

The turns read ``lp_log_request`` rather than ``lp_log.valid``. The log writer holds its
completion record's valid low until ``lp_log.ready`` is high, so that the record's overflow
flag can still change while it waits, and the request tells LP that the record waits all
the same. ``lp_log.ready`` does not depend on either signal. Without the request, a message
in every cycle would keep the record out. C TX ties the request low.

That is not quite enough when the last beat goes into LP's RAM rather than straight into the
ring. A beat written into the RAM in cycle n is read in n + 1 at the earliest and is at the
head in n + 3. Take a two-beat record written in cycles 7 and 8 behind a full ring. Counted
complete in cycle 9, it could be granted then, and its second beat would be due at the head
in cycle 10, a cycle before it gets there. LP therefore counts a TLP whose last beat went
into the RAM a cycle later, in n + 2, and a TLP whose last beat went into the ring at once,
in n + 1. Longer TLPs would not need the extra cycle, since their earlier beats cover the
read, but LP does not tell them apart. The containment flush counts the TLP from n + 1 in
either case and drops it once it is eligible.

The MSI-X unit may drop ``lp_msg.valid`` without a take, when the message's vector becomes
masked (see the register block notes, section MSI-X). LP keeps nothing of a beat that it
did not take, and ``lp_msg.ready`` does not depend on ``lp_msg.valid``, so a withdrawn
message leaves no trace.

On C TX, LP holds four one-beat messages of a header and up to two data dwords, and
``lp_log.ready`` is held low.

Ordering stamps
---------------

FP, LP and FC count the TLPs written (at the first beat) and the TLPs granted. Every NP, FC
and LC entry records the FP and LP write counts, every LP entry the FP write count, and
every LC entry also the FC write count. A write in the same cycle counts, so an entry
waits for every TLP of those queues whose first beat was written in or before its own
cycle. An entry is eligible once the read counts have reached its stamps. FP carries no
stamp. For example, a completion written to FC in the cycle after a one-beat posted write
becomes eligible in the cycle after that write is granted, and with credit it leaves on the
pins right behind the write.

A plain compare of a stamp with a wrapping read count fails for an entry that waits long,
for example a read without a tag while FP streams on, because the read count can pass the
stamp by half its range. ``nk_egress_stamps`` therefore keeps, next to each stamp, a flag
that is set once the registered read count equals it and stays set. Read counts move by at
most one per cycle, so an equality compare finds that cycle. The head also compares its
stamps with the read counts directly, so it is eligible in the first cycle in which they
match, one cycle before its flag is set. The head's stamps and flags are copied into
registers of their own, loaded with the entry that heads the table in the next cycle (the
next entry on a grant, the input on a write into that entry), so the head check reads no
entry by index. ``nk_egress_stamps_chk.a_head_copy`` checks the copy against the entry. The grant of the current cycle is not needed for
either compare, which keeps it off their timing path. The flags are kept per TLP in queue
order (32 for NP, FC and LP, 4 for LC), indexed by the queue's own write and grant counts.
The counters are 8 bits wide, and no queue holds more than 32 TLPs.

Arbitration
-----------

In every cycle in which no TLP holds the port, ``nk_egress_arb`` looks at the five heads. A
head requests when it is the first beat of a TLP, its stamps are reached (and, for LP, the
TLP is complete, and for NP, ``tag.avail`` is high), TX framing reports one header credit
for its type (``hdr_ok``), and the type's data is infinite (``data_inf``) or the arbiter's
``data_avail`` register holds at least the TLP's data credits. Round robin picks among posted (FP and LP,
alternating), non-posted and completions (FC and LC, alternating). A head that lacks credit
simply does not request, so a blocked class never holds the port. The credit check arrives
late in the cycle, so the round-robin state and the two alternations are decoded from
registers beforehand into one order of the five queues, and a head starts when it requests
and no head ahead of it does. The winner is popped in the same cycle and holds the port
until its last beat, one beat per cycle. So one-beat TLPs can leave in every cycle, and a
multi-beat TLP is followed directly by the next one.

A granted NP head pulses ``tag.take`` with its header, original requester ID and tag, and
leaves with ``tag.tag`` in the tag field (header dword 1 bits [15:8]) and Tag[9:8] (dword 0
bits 23 and 19) zero.

A bad last beat (``fp.bad`` or ``fc.bad`` at the last beat, or a trimmed TLP) leaves with
nullify.

The prefix state of the granted head goes into the output register with the first beat,
and ``nk_tx_if.pfx`` is zero on every other beat and for a TLP without a prefix. TX
framing registers it to the pins with the beat: ``tx_prefix_valid`` is high only on the
first beat of a sent TLP whose present bit is set, and ``tx_prefix`` is its dword
(``pfx_dword``). In reset and while the link is down ``tx_prefix_valid`` stays low, and a
TLP cut off by link down loses its prefix with its beats.

RX credit release
-----------------

The egress queue returns the peer port's RX credits on ``cr_rel`` as forwarded TLPs leave.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Release
   * - last beat of an FP TLP popped
     - P header, or a ``trk_fp_left`` pulse instead for a write written with ``fp.tracked``,
       in the next cycle; P data credits (ceil(payload bytes / 16)) one cycle later
   * - NP head granted
     - NP header in the next cycle
   * - last beat of an FC TLP popped
     - CPL header in the next cycle, CPL data credits one cycle later

The header release is therefore seen one cycle before the TLP's last beat on the TX pins.
Data credits are summed per type and sent at most 127 per cycle, the rest in the following
cycles. ``np_data`` is always zero, because forwarded reads carry no data. Nothing is
dropped from the queues in this release.

TX framing
----------

``nk_tx_frame`` keeps a header and a data counter per type (P, NP, CPL). The controller's
increments are added every cycle. The first beat of a TLP on ``nk_tx_if`` charges one header
credit and ``cr_data`` data credits of ``cr_type``. A type whose infinite flag is set is not
charged, counts as always available and keeps no count, so the increments that a
controller may still send with it cannot pile up. ``hdr_ok`` tells the arbiter what is left of the header
credits after every charge so far, including the charge of the TLP whose first beat is on
``nk_tx_if`` in the same cycle. The arbiter's grant in that cycle reaches ``nk_tx_if`` one
cycle later, so two grants in back-to-back cycles never overdraw.

Data credits go the other way round, because the credit check feeds the grant, the beat
select and, through the tag take, the non-posted tracker's free list in the same cycle, and a
subtraction ahead of it does not fit. TX framing gives the arbiter ``data_next``, its data
count of the next cycle before the charge of a TLP granted in this cycle. The arbiter forms
what each head would leave of that count before the grant is known, and the grant only
selects which one goes into its ``data_avail`` register. So the credit check compares a
register with the head's need. The TX framing checker asserts that ``data_avail`` equals the
count less ``charge_data`` in every cycle. Data credits granted or restored in a cycle are
registered and join the count in the next one, to keep the grant inputs and the restore
decode out of the path to ``data_avail``. In reset and while the link is down the counts
clear. ``data_next`` leaves that clear out and TX framing sends it separately as
``data_clear``, which the arbiter applies to ``data_avail`` after its subtraction, because
the link input arrives late in the cycle. Nothing is charged while the link is down (no
header credit is free), so the register still ends up at zero.

The arbiter registers each charge twice: as ``cr_type`` and ``cr_data``, and split by type
in ``charge`` and ``charge_data``, which are zero for the other types. The counters subtract
``charge_data`` without decoding the type. The TX framing checker asserts that both forms
agree. Each queue's charge is formed from its own grant (or, while a TLP holds the port,
from the current queue) and its head, not from the selected beat, because the beat select
drives the whole 512-bit data path and is slow.

When a TLP leaves with nullify, the controller returns no credits for it, so TX framing adds
back the header and data credits it charged for the TLP, in the cycle of its last beat on
``nk_tx_if`` (the data credits one cycle later, as for grants). Restored credits can be used
by a TLP that starts on the pins three cycles after the nullified TLP's last beat.

While ``link_up`` is low the counters and infinite flags are held at zero, and the pins stay
idle. A TLP that is on TX when the link goes down is cut off: the rest of its beats still
leave the queue, and its RX credits are still released, but they do not reach the pins,
and TX stays idle until the first beat of the next TLP after the link is up. The controller
grants its credits again at link up. During reset TX is idle.

``tx_valid`` and ``tx_prefix_valid`` are registered and then gated with the present
``link_up``. A half registered in the last cycle with the link up would otherwise be on the
pins in the first cycle with the link down. The gate keeps it off, and we treat it like the
halves after it. It has left its queue, and its charge goes with the counters, which clear at
the end of that cycle. If it was the first half of a TLP, the whole TLP is lost, as one granted
in the last cycle with the link up is. The AND gate is the only logic between the register and
the pins, because the path from the ``link_up`` pin to ``tx_valid`` has only the half of the
clock period that the port delays leave.

The counters are cleared at the end of the first cycle with ``link_up`` low, so in that cycle
they still show the credit held before. The arbiter therefore takes ``link_up`` itself and
grants nothing but drops in any cycle with the link down. It picks the winners for both
states of the link from the same heads and lets ``link_up`` select, because the input
arrives late and ANDed into ``hdr_ok`` it ran through the whole pick. Otherwise a header credit or an
infinite flag that arrives in the cycle the link falls would let a waiting read be granted,
leave NP with its tag and be dropped before the pins. The unit tests
``egress_q/link_down_grant`` and ``link_down_grant_c`` build that case. A TLP granted in the
last cycle with the link up still reaches ``nk_tx_if`` only after the link fell and is cut
off like one in progress. A read lost that way has taken its tag, and the containment that
the link fall starts retires the tag with a Completer Abort completion to the requester.

Decisions
---------

These choices bear on other units or on the testbench.

* An entry written in a cycle waits for TLPs of the stamped queues written in the same
  cycle, as the ordering model requires.
* ``hdr_ok`` and ``data_avail`` include the charge of the TLP that starts on ``nk_tx_if`` in
  the same cycle, and data credits count from the cycle after they are granted or restored
  (see TX framing).
* At an LP TLP boundary at which a message and a log TLP both wait, the kinds take turns. LP
  holds at most 32 TLPs, and the log writer and MSI-X see ready low beyond that.
* A TLP cut off by link down is not resumed, and its credits are released.
* Overlong forwarded TLPs are trimmed in the egress queue (see Overlong TLPs).
* ``err`` carries only ``ERR_CONTAINED_DROP``, one event per flushed forwarded write or read,
  with the header and the prefix the TLP was to be sent with (``pfx_valid`` the present
  bit, ``pfx`` its dword, and zero for a TLP without a prefix).
  Flushed LP writes are not reported, because the report would raise an error interrupt
  whose MSI-X message toward the contained side is flushed and reported again. They are
  counted instead: ``lp_drop_log`` and ``lp_drop_msg`` pulse one cycle after each flushed
  log TLP or message, told apart by the ``tracked`` bit that LP sets on messages.

Containment flush
-----------------

The flush reuses the arbiter. A head that is to be flushed competes like any other, but
without credit or stamps, and when it wins, its beats are popped one per cycle and kept
out of the output register (``dropping``). So a flushed TLP leaves its queue exactly as a
sent one does: the read counts and stamps move on, and the RX credits go back through the
same release logic one cycle after the last beat. A TLP that already holds the port when
containment begins is sent to its end, so the containment point on TX is a TLP boundary.

The egress queue of a port has three containment inputs: ``contained`` for its own side,
``peer_contained`` for the side its forwarded traffic comes from, and ``link_up`` of its own
side.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Queue
     - Flushed while
     - What happens to the TLP
   * - FP
     - ``contained``
     - dropped, P credits back, reported
   * - LP
     - ``contained`` and the TLP was complete when containment began
     - dropped, not reported
   * - NP
     - ``contained`` or ``peer_contained``
     - refused on ``refuse`` toward the peer's local request unit, which answers with UR;
       if the peer is contained, dropped. NP credit back, no tag taken, reported
   * - FC
     - ``contained``
     - dropped, CPL credits back
   * - LC
     - ``contained`` and either the entry was queued when containment began, or the link is
       down
     - dropped

LC keeps completions made after containment began while the link is up, because a
contained side's own register reads are still answered. LP keeps the writes made after
containment began, because they carry the side's IRQ_CONTAIN and IRQ_ERROR messages, which
leave once the link is up and grants credit. The entries queued at the start are counted,
for LC from the FIFO's occupancy and for LP from its complete TLPs, in the first contained
cycle, minus one if that queue starts in that cycle, and the count goes down with every
grant of the queue. A refused read waits at the NP
head until ``refuse.ready``, which is a register in the local request unit.

``flush_busy`` is high, one cycle late, while the port is contained and still holds
anything to flush, and ``peer_flush_busy`` while the peer is contained and NP is not empty.
The error block holds a software exit from containment while either is high (see the
register block notes).

For example, when the chassis link drops with 256 reads outstanding and a 257th waiting in
H TX's NP for a tag, the waiting read is dropped by ``u_egq_h`` under ``peer_contained``
and gives its NP credit back to C RX. It never reaches the host, so its tag 5 cannot
answer a new chassis read after the link returns.

x16 build
---------

In the x16 build a beat has two 512-bit halves. The egress queue units are the ones of the
default build, each with a ``LANES`` parameter (1 or 2) that the top sets from ``X16_EN``, and
``nk_tx_if`` takes it too. The logic is written once over arrays of ``LANES`` entries. With
``LANES = 1`` every unit reduces to the 512-bit design register for register, so the default
build keeps its timing and its cycle behaviour, and the checkers and proof twins that bind to
its internals keep working. TX framing is one unit for both widths in the same way.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - With ``LANES = 2``
   * - ``nk_egress_q``
     - the five queues with two halves in and out per cycle, the lane stamps, the start
       test of each head, containment and the RX credit release at two TLPs per beat
   * - ``nk_egress_trim``
     - the trim applied to the low and then the high half of a beat
   * - ``nk_egress_ram_q``
     - a queue of halves in two 1R1W banks (even and odd half address) with a six-entry
       output buffer and bypass (FP, FC, NP, and LP on H TX)
   * - ``nk_egress_lp``
     - the same merge, into a queue of halves, with the start test of the two-lane queues
   * - ``nk_egress_stamps``
     - ordering stamps with two pushes and up to two pops per cycle
   * - ``nk_egress_arb``
     - two starts per beat, the joint credit check and the output register
   * - ``nk_tx_frame``
     - TX credits with two charges and two restores per beat, per-half pins

A few parts are built differently at the two widths, because one width needs hardware that
the other does not or would lose timing with it:

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Unit
     - ``LANES = 1``
     - ``LANES = 2``
   * - ``nk_egress_stamps``
     - stamps reached on equal read counts, and a registered copy of the head entry
     - stamps reached at or past the read count, flags a cycle behind the counts, and a
       registered correction for the four entries from the head
   * - ``nk_egress_ram_q``
     - one RAM, its count the pointers' difference, the head read through a read index
     - two banks, a bank count register, four head entries read through one-hot selects
   * - ``nk_egress_lp``
     - a TLP whose last beat went into the RAM counts as complete a cycle late
     - the start test decides, as for FP and FC
   * - ``nk_egress_arb``
     - a TLP in progress waits for a cut-through beat that has not arrived
     - the second pick, the pair credit checks and the pair sums of the charges
   * - ``nk_egress_q``
     - every head may start when valid
     - the start test of FP and FC, with their eop counts

Ports
~~~~~

The ports keep their names at both widths. These take two lanes:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Port
     - x16 build
   * - ``fp``, ``fc``
     - ``nk_qwr_if`` with two lanes, lane 0 the low half
   * - ``np``
     - ``nk_npwr_if`` with two lanes, up to two reads per cycle, lane 0 first
   * - ``lp_log``, ``lp_msg``
     - one-lane ``nk_qwr_if``, one half per cycle
   * - ``tx``
     - ``nk_tx_if`` with ``LANES = 2``
   * - ``trk_fp_left``
     - ``[1:0]``, one bit per TX half in which a tracked write's last half left FP
   * - ``err``
     - ``err_event_t [1:0]``, one report per TX half, low half first
   * - ``cr_rel``
     - unchanged type; ``p_hdr`` and ``cpl_hdr`` count up to two TLPs per cycle
   * - ``tx_valid``, ``tx_sop``, ``tx_eop``, ``tx_nullify``, ``tx_prefix_valid``
     - ``[1:0]``, one per half
   * - ``tx_data``, ``tx_dw_count``, ``tx_prefix``
     - 1,024, 10 and 64 bits, the low half in the low bits

Half queues
~~~~~~~~~~~

FP and FC hold 256 halves, each in two banks of 128 words of 512 bits (plus the need, flags
and, in FP, the prefix). LP on H TX keeps the room of the 512-bit build, 128 halves in two
banks of 64 words and 32 TLPs. It takes no RX credit, and the specification gives its room
as 32 TLPs and 128 beats, which the x16 build counts in halves. That room decides when a
drain ends, and so which records a host containment flushes. Consecutive halves go to
alternate banks, so any two halves written or read in a cycle fall in different banks,
whatever the alignment. A TLP keeps its layout: its first half carries the header, and TX
places whole queue halves into output halves. NP holds 64 headers in two banks of 32, LC
stays a four-entry FIFO, and C TX's LP stays four one-half messages in flops.

With two lanes ``nk_egress_ram_q`` works like the 512-bit RAM queue with every count doubled. A push into an
empty queue goes straight into the six-entry output buffer and is at the head in the next
cycle. When the buffer would be full without a pop, the push goes to the banks, and so does
every later push until the banks have drained. So the first half to go to the banks has six
halves ahead of it, which leave in three beats at the most, as long as the banks take to
bring it to the head (write in n, read in n + 1, at the head in n + 3). Halves that follow it
into the banks can have fewer ahead, which the start test below allows for. The arbiter sees
the first two halves of every queue, and the start test looks at four.

The four head entries are read out of the output buffer through one-hot selects held in
registers, which rotate by the pop count, so no read pointer has to be decoded in the cycle.
The flags and the need of every entry have a copy of these selects of their own. They feed
the credit checks and the grant, which then do not wait for the buffers of the 512-bit data
select, and that was the slowest path of the x16 build in synthesis.

Starting a TLP
~~~~~~~~~~~~~~

RX can deliver a TLP starting in the high half, whose second half then comes a beat later,
while TX may want to start it in the low half, where its first two halves leave together. So
a head may start only if the halves it needs in this beat are at the head already: two for a
TLP of two or more halves starting in the low half, one otherwise. Its later halves must also
keep up, and that holds in three cases:

* the TLP is one half long;
* the TLP is written whole and its last half is at the head, or its first four halves (three
  when it starts in the high half) are held, counting the halves read from the banks in the
  last cycle;
* nothing is in the banks, on its way out of them, or going into them in this cycle. Every
  later half then comes through the bypass a cycle after it is written, which is no later
  than it is due once the first beat's halves are at the head, and the buffer does not fill
  again behind the TLP because both ends move two halves per beat. A TLP that starts in the
  high half behind another queue's TLP takes only one half of its own queue in that beat, so
  it also needs a free buffer place after this cycle's pushes.

For example, a 9-half write arrives starting in the high half of cycle 20, into an idle port
with credit. In cycle 21 only its first half is at the head, so it cannot start in the low
half. It starts in the high half of that beat and leaves the low half idle, and every later
half reaches the head one cycle before it is due. The same write arriving in the low half
starts in the low half of cycle 21. Either way the first half is on the pins in cycle 23,
three cycles after the queue input, as in the 512-bit build. ``egress_q/x16_latency``
measures 3 cycles for every queue and both halves, so the x16 build needs no alignment cycle
in the egress queues. If the same high-half write has to wait behind another TLP on the
port, it starts in the low half as soon as its second half is at the head.

The second case is what lets TLPs queued in the banks leave back to back. A half read from
the banks is at the head two cycles after the read, so when the queue streams at two halves
per beat only two halves are in the buffer and two are on their way. We therefore count the
halves in the buffer and those read in the last cycle together (``held``, a register of its
own). While that count is at least four, the buffer has room for two more reads every cycle,
so once a TLP starts with four counted (or three, if it only takes the high half of the first
beat) every later half reaches the head in time. Counting the buffer alone, a start would
wait for four halves there, which the buffer holds only after an idle beat. Writes of 256
bytes (five halves) would then leave the banks one every four cycles instead of one every two
and a half, so a posted backlog, such as the one that builds behind the log writer's records
at a cut, would never drain at the link rate. With the count, 256-byte tracked writes from
the chassis reach 101.41 bytes per cycle on H TX against 102.40 without the tracker
(``make test``, top/x16_tracked_tput and top/x16_tracked_tput_notrk).

A TLP that is still arriving while some of its halves sit in the banks waits until its last
half is in. The third case has to look at this cycle's pushes, not only at the registered
bank count. Take a 9-half write that waits with five halves in the buffer and starts in the
very cycle in which its seventh half goes into the banks. That half reaches the head in time,
but the eighth has only five halves ahead of it and would be due a cycle before the banks
deliver it. ``egress_q/x16_cut_through`` builds this case and the one that needs the free
buffer place, and fails without either condition.

Arbitration
~~~~~~~~~~~

A TLP in progress takes the halves it still needs, beginning with the low half. Every half
that is free because the TLP before it ended can take a start:

* In a free beat the first winner is picked in round robin, as in the 512-bit arbiter, among the
  heads that can start in either half. It goes into the low half, or into the high half when
  it can only start there.
* When the first winner or the TLP in progress ends in the low half, a second winner takes
  the high half. Its candidates are the first TLP of every other queue and the next TLP of
  the queue that ended, if that queue is FP or FC. NP, LP and LC start at most once per beat.
  Behind a first winner of the same beat the round robin has already moved past it, and the
  credit check covers both TLPs.

The second pick is computed for each of the five possible first queues in parallel and then
selected, so it is no longer a chain behind the first. One header credit check per type
(``hdr_ok`` bit 0 for one, bit 1 for two) and one data credit check of the summed needs cover
both TLPs of a beat when they are of one type. When credit covers only the first, only the
first goes, and a candidate without credit is skipped as in the 512-bit arbiter.

Eligibility comes from the stamp flags, which are registered from the read counts at the
start of the beat. So an NP, FC, LC or LP entry that waits for a posted write granted in the
low half of a beat goes out in the next beat at the earliest.

Stamps
~~~~~~

The lanes of one beat come from one RX port in ingress order, so an NP or FC entry written
from lane 1 is stamped with the FP writes of lane 0 and lane 1 of its beat, and one from lane
0 with those of lane 0. LP and LC entries count every FP write of their cycle, and LC every
FC write, as in the 512-bit queues. The read counts now move by up to two per cycle, so
``nk_egress_stamps`` with two lanes tests whether a read count is at or past a stamp (the difference
is below half the counter range) rather than equal to it, and keeps a sticky flag per entry
as before.

The step of the read counts is the grant, which arrives late in the cycle, so the per-entry
flags do not use it. Each flag is set from the registered read count alone and therefore
lags the old flag by one cycle: it misses exactly those stamps that the last step carried the
count onto (one or two ahead of the count before the step). Only the two heads need that
cycle, and the heads of the next cycle are always among the four entries from the current
head, because a pop moves the head by at most two. For those four entries we compute the
full compare with the step (taking the stamp from the input where the entry is written in
this cycle) and register it as a correction, along with the pop. In the next cycle the
registered pop selects the two corrections that belong to the new heads, and a head's stamp
counts as reached when its flag or its correction is set. For example, with the FP read count
at 9 and two FP TLPs granted, the count reads 11 in the next cycle, and an entry stamped 10
gets its flag one cycle after that. In the cycle in which the count reads 11, its correction
supplies the reached bit if the entry is a head by then.

This gives the same head eligibility as a flag that takes the step. The read count of the
next cycle is the count plus the step, so a stamp reached through the step alone is at or
past the next count and sets the flag one cycle later, and the correction covers that one
cycle. Reset clears the flags, the corrections and the registered pop together. With two
lanes ``nk_egress_stamps_chk.a_head_reached`` keeps flags set by the full step as a reference
and checks both heads against them in every cycle.

TX framing
~~~~~~~~~~

With ``LANES = 2``, ``nk_tx_frame`` keeps the same counters. ``charge`` counts up to two TLPs of a type and
``charge_data`` sums their data credits. ``hdr_ok`` carries two bits per type, one header
credit and two header credits left after the charges on ``nk_tx_if`` in the cycle, from
registered compares of the count with 1 to 4. Up to two nullified TLPs per beat get their
credits back. The arbiter forms what each start and each pair of starts of one type would
leave of ``data_next`` before the grant is known, as in the 512-bit arbiter. On the pins each
half has its own valid, sop, eop, dword count, nullify and prefix, and a TLP cut off by link
down stays cut off in both halves.

Containment and releases
~~~~~~~~~~~~~~~~~~~~~~~~

The flush works as in the 512-bit queues, half by half: a flushed TLP holds its halves and leaves
them idle on ``nk_tx_if``. Up to two TLPs leave FP and FC per beat, so ``cr_rel.p_hdr`` and
``cr_rel.cpl_hdr`` can be 2, and the data credits of both are summed into the same
release, at most 127 per cycle with the rest following. Reports of flushed writes and reads
go out on ``err[0]`` for a TLP started in the low half and ``err[1]`` for the high half.

Tests of the x16 build
~~~~~~~~~~~~~~~~~~~~~~

The unit testbench takes ``X16_EN``. With the x16 build named in ``tests.txt`` it runs
``egq_wide_bench``, which drives FP, FC and NP as one ingress stream of halves with random
alignment and idle halves between TLPs, and checks the pins half by half against its own
record: data, dword counts, nullify and prefix per half, the halves of each TLP back to back,
queue order, the order against posted writes counted from the start of the beat, the NP tag,
the controller's credits and every release. The two-lane properties of ``nk_egress_q_chk`` and
``nk_egress_ram_q_chk``, and ``nk_tx_frame_chk``, are bound in every run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - x16_latency, x16_latency_c
     - queue input to the pins in 3 cycles for TLPs of one, two and more halves arriving in
       either half, and the same for NP, LC and LP
   * - x16_cut_through, x16_cut_through_c
     - writes and completions of 2 to 10 halves arriving in either half get their credit
       at each cycle of their arrival; 200 writes of 3 to 12 halves behind a completion that
       ends in either half, freed at each offset from their arrival (at least 5 must leave in
       the low half after arriving in the high half, while still arriving); then 200 more
       behind one another, a random share starting in the high half
   * - x16_backlog, x16_backlog_b, x16_backlog_c
     - long writes and completions with credit trickled in and withheld, so that the queues
       fill and TLPs go into the banks while they arrive
   * - x16_two_starts
     - 2,000 single-half writes and then completions offered at two per beat leave at two
       per beat, and 400 writes and then completions of 512 bytes (nine halves) offered back
       to back leave back to back
   * - x16_pairs, x16_pairs_c
     - every pair of queues starts in one beat, and NP, LP and LC never twice
   * - x16_credit_one
     - two writes in one beat with header credit, then data credit, for one: only the first
       leaves; the same for completions
   * - x16_stamps, x16_stamps_c
     - a read and a completion in the high half behind a write in the low half of their
       beat, local entries written in the cycle of a high-half write, and two reads in one
       beat
   * - x16_containment, x16_containment_c
     - containment as a multi-half TLP starts on the pins in the low or the high half: it
       leaves whole, everything else is dropped and reported once, reads refused, credits
       back (eight rounds)
   * - x16_containment_peer
     - reads written two per beat and dropped without an answer when the peer is contained
   * - x16_containment_local, x16_containment_local_c
     - LC completions and LP writes waiting at containment are dropped (LP ones counted on
       ``lp_drop_log`` and ``lp_drop_msg``), and those made afterwards leave with credit
   * - x16_link_down, x16_link_down_c
     - link down in a TLP that started in either half
   * - x16_reset_sop, x16_reset_sop_c
     - as reset_sop, with the write's first half due in the low half alone or in the high
       half behind a one-half write that is lost with it
   * - x16_length_mismatch, x16_length_mismatch_c
     - overlong TLPs closed at the last half their Length allows, starting in either half
   * - x16_random_a, _b, _c, x16_random_init, _init_c
     - random traffic with random credits, tags, pauses and alignment, also from a random
       start state of ``nk_egress_q``

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Figure
     - Measured
     - Limit
     - Make target
   * - queue input to TX pins, either half
     - 3 cycles
     - 3
     - ``make test`` (``egress_q/x16_latency``)
   * - single-half writes at two per beat
     - 100%
     - 99%
     - ``make test`` (``egress_q/x16_two_starts``)
   * - single-half completions at two per beat
     - 100%
     - 99%
     - ``make test`` (``egress_q/x16_two_starts``)
   * - 512-byte writes, and completions, back to back (halves sent per half offered)
     - 100%
     - 99%
     - ``make test`` (``egress_q/x16_two_starts``)

Not yet done for the x16 build: the top-level tests, the proof twins of the egress ordering
proof (which bind to ``nk_egress_q``), lint and synthesis lint of a full x16 top, synthesis
by ``make synth``, layout, and line coverage by ``make coverage``, which builds the unit
benches with the parameters of the three 512-bit builds only.

Checks and tests
----------------

The checkers ``nk_egress_q_chk``, ``nk_egress_ram_q_chk`` and ``nk_tx_frame_chk`` assert,
among others: no queue overflows; no NP, FC, LC or LP TLP is granted before the posted (and,
for LC, forwarded completion) TLPs written before it, computed independently of the stamps;
no LP TLP before its last beat is in, nor before every beat can follow the one before it
in the next cycle; one sop per grant; no gap inside a TLP on
``nk_tx_if`` or on the pins; no grant while a TLP holds the port; credits never charged
beyond those free and counters never wrapping; TX idle in reset and in every cycle with the
link down;
no flushed beat on ``nk_tx_if``; no grant of a forwarded TLP toward a contained side; no read of a contained peer sent or refused; no tag for a flushed read; and
every TLP that leaves FP, NP or FC, sent or flushed, releasing its header credit exactly
once in the next cycle. For prefixes they assert that ``nk_tx_if.pfx`` is set only on the
first beat of a sent FP or NP TLP and equals what its head held, that a flushed write or
read is reported with its prefix, and, on the pins, that ``tx_prefix_valid`` comes only
with a first beat, follows the TLP's present bit, holds a PASID prefix dword, and stays low
in reset and in every cycle with the link down. The simulation twin of the proofs also
records the prefix of every FP and NP TLP as it enters and checks it when the TLP leaves,
sent or flushed.

The unit testbench in ``dv/unit/egress_q`` drives one port (``+side=c`` selects the C TX
build, with LP in flops) and checks every TLP on the pins against its own record of what
was written: beats, dword counts, nullify, prefix, queue order, order against older posted
writes, the NP tag, the controller's credit count, and every credit release. Both benches
also check that ``tx_valid`` and ``tx_prefix_valid`` are low in every cycle with the link
down and in every cycle with the reset low, the first one included. The bench gives
forwarded writes and reads no prefix, PASID 0 and a random PASID in turn, with random
mode bits, in every test. It drives stray prefix state on the later beats of FP writes and
on FC and LP, and expects none of it on TX. Its tests are listed
in ``tests.txt``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - latency
     - queue input to TX pins in exactly three cycles on an idle port with credit
   * - cut_through
     - TLPs leave while their later beats still arrive, and one that waited for credit
       leaves from the RAM without gaps while its tail is still coming in
   * - stamps
     - reads and completions wait for older posted writes, younger posted writes pass them
   * - credit_skip
     - a head without enough credit is skipped and never holds the port
   * - nullify
     - bad entries leave with nullify on their last beat, and their credits come back
   * - length_mismatch
     - an overlong TLP closed and nullified at the last beat its Length allows, a short one
       carried as it is
   * - back_to_back
     - one-beat TLPs, and one-beat writes interleaved with local completions, one per cycle
   * - lp_merge
     - log TLPs and messages merge at TLP boundaries in arrival order, behind older
       forwarded posted writes
   * - lp_flops
     - C TX's LP in flops, a full queue pushing back
   * - lp_alternate
     - six records waiting while messages are offered in every cycle: the kinds taken at the
       ports alternate, a message first, and no two messages go in a row while a record waits
   * - lp_gap
     - a log TLP whose beats all went through LP's RAM, granted as soon as it counts as
       complete, still leaves in consecutive cycles (DR20)
   * - tracked
     - a tracked write gives back its header through ``trk_fp_left``
   * - link_down, link_down_c
     - link down in the middle of a TLP on TX: the rest is dropped and the credits start
       again from zero
   * - link_down_grant, link_down_grant_c
     - a header credit or infinite flag that arrives in the cycle the link goes down lets no
       waiting read go
   * - link_down_sop, link_down_sop_c
     - the link falls in the cycle in which a 256-byte write's first beat is due on the pins:
       nothing reaches the pins, and the write's RX credits are still released
   * - reset_sop, reset_sop_c
     - the reset falls, with the link up, in the cycle in which a 256-byte write's first
       beat and its prefix are due on the pins, for resets of one to four cycles: nothing
       reaches the pins in any reset cycle, and the traffic after the reset starts with a
       first beat
   * - infinite
     - infinite credits while the controller still sends increments
   * - random_a, random_b, random_c
     - random traffic on every queue with random credits, tags and pauses
   * - random_init, random_init_c
     - random from a random start state of ``nk_egress_q``
   * - containment, containment_c
     - full FP, LP, NP, FC and LC without credit or tags; all flushed, every RX credit back,
       one report per forwarded write and read, reads refused in order with their original
       requester ID and tag, ``flush_busy`` falling; LC completions and an LP write made
       later leave while the link is up, LC completions are dropped while it is down
   * - containment_cut
     - a 26-beat write on TX when containment begins leaves whole, the write behind it is
       dropped
   * - containment_peer, containment_peer_c
     - reads waiting for a tag are dropped without a refusal or a tag when the peer is
       contained, and other traffic keeps flowing
   * - prefix, prefix_c
     - untagged, PASID 0 and other PASIDs mixed: after a wait for credit from the RAM, one
       at a time through the bypass in exactly three cycles, one-beat writes back to back,
       and a tagged write and read flushed behind a long write and reported with their
       prefixes
