Nikko-NTB ordering model
========================

The ordering protocol of one direction is model-checked at message level before its RTL.
The model, ``model/nk_order.m``, follows inbound traffic from C RX to H TX: posted writes,
a forwarded read, and the completions of two host reads, through the ingress pipeline, the
five stamped queues of H TX, the arbiter with the host's credits, and the tag that the two
host reads share. One cut splits the posted writes into two epochs, and the log writer
puts the epoch's completion record and its interrupt into LP. Any message that a state
does not expect stops the run with an assertion, and so does any ordering error seen by
the host. ``make model`` runs it with rumur.

The model has the x16 build's two TLP starts per beat at both ends of the direction: RX
may put a second TLP into the high half of a beat, the queue writes take a beat's two
TLPs together in half order, and H TX grants up to two TLP starts per beat. The default
build's one start per beat is the case in which every beat carries one TLP, which the
model keeps as one of its choices, so one run covers both builds.

How the model works
-------------------

Every step is one message event or one beat. Time is abstract, except for a tick that
ages the tag and the completer's response window. Arbitration is free: any set of queue
heads that is eligible and holds credit may be granted in a beat, so the checks hold for
every arbitration order, round robin included, and a head without credit is skipped.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Part
     - What it does in the model
   * - chassis RX
     - sends posted writes, one forwarded read and completions within the RX credits that
       the bridge has returned, each in the low half of a new beat or in the high half of
       the beat of the TLP before it; a completion header is matched against the tag in
       the step it arrives, which is how the specification states the timeout boundary (at
       the RX port)
   * - beat boundaries
     - a TLP may take the high half only if the TLP before it is still in the pipeline,
       took a low half, and no cut or expiry fell after it: the cut and the expiry fall
       between beats, so both halves of a beat are in one epoch and on one side of an
       expiry
   * - ingress pipeline
     - an ordered queue of up to two items between RX and the queue writes, each marked
       with its half; expiries join it in the order in which the tracker applies them
   * - queue writes
     - one beat per step: the low item and, if the next item is its high half, that item
       too, written in half order; both are stamped from the write counts at the beat's
       start, the high half's FP count raised by one if the low half is a posted write
   * - tracker
     - one tag with free, live and quarantined states, a busy flag between a completion's
       header and its last beat, the remaining byte count, an age and a quarantine age
   * - local request unit
     - takes timeout requests from the end of the pipeline and writes them to LC when LC
       has room
   * - log writer and MSI-X
     - after the cut, waits until no epoch-0 posted write is left in the pipeline, writes
       the completion record into LP, then raises the epoch interrupt, which MSI-X writes
       into LP
   * - H TX queues
     - FP, LP, NP, FC and LC as FIFOs; every NP, FC and LC entry is stamped with FP and LP,
       every LC entry also with FC, every LP entry with FP
   * - H TX arbiter
     - one beat per step with a grant for the low half and, optionally, one for the high
       half; FP and FC may take both grants, NP, LP and LC at most one; the eligibility of
       both grants, the second entry of FP or FC included, is computed from the state at
       the beat's start, and one credit check covers both (two P grants need two P
       credits, two completion grants two completion credits)
   * - host controller
     - holds two P credits and two completion credits (one in the second size), returns
       the credits of what it accepted at any time, and discards a nullified TLP; the forwarded read's tag comes back at any
       time through the other direction
   * - host requester
     - issues two reads of two units each, in order, which share the one tag (one read in
       the second size)

A stamp is kept in the model as the number of older TLPs still queued in the stamped
queue, which is what the RTL's wrap-safe write and read counters compare.

The model runs at two sizes, chosen by its two start states, the smallest at which the
interesting cases meet and the run stays well inside the five minutes that ``make model``
allows. The first has one posted write and two completion credits on each side of the
direction, so that FC takes both grants of a beat with the posted write between its two
entries. The second has two posted writes and one completion credit on each side, so that
FP takes both grants of a beat and two writes share the beat of a cut, with one host read
instead of two. One size with both was cut: it passed 60 million states without finishing
in 400 s.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 50

   * - Constant
     - First
     - Second
     - Why
   * - posted writes (``NPW``)
     - 1
     - 2
     - one posted write, before or after the cut, against which everything else is ordered,
       sharing a beat with a read or a completion in either half; two let FP take both
       grants of a beat and put two writes in the beat of a cut
   * - host reads (``NREQ``), units each (``REQ_UNITS``)
     - 2, 2
     - 1, 2
     - two reads on one tag make a late completion meet a reused tag; two units allow a
       split completion and a timeout after a partial one
   * - ``TMO_LIMIT``, ``QUAR_LIMIT``
     - 1, 1
     - 1, 1
     - expiry after one tick, quarantine for one more
   * - ``RESP_LIMIT``
     - 2
     - 2
     - the completer answers only within the two periods of timeout and quarantine
   * - ``PIPE_CAP``
     - 2
     - 2
     - a beat of two TLPs, or a matched completion and an expiry, can be in flight
       together
   * - RX credits P, NP, CPL
     - 2, 1, 2
     - 2, 1, 1
     - queue capacity of FP, NP and FC; two FC entries let FC take both grants of a beat,
       with the posted write between them
   * - TX credits P, CPL
     - 2, 2
     - 2, 1
     - enough for two grants of one class in a beat, and for one of two when one credit
       is out
   * - ``LP_CAP``, ``LC_CAP``
     - 2, 1
     - 2, 1
     - the completion record and the interrupt can be queued together

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Property
     - How it is checked
   * - no non-posted request or completion passes an older posted write
     - every read and completion carries the number of posted writes that arrived before
       it, and the host asserts that it has received at least that many when the read or
       completion arrives; a timeout completion counts the writes that arrived before its
       expiry
   * - no record precedes its epoch's data
     - the host asserts, on the completion record, that it has received every epoch-0 write
   * - the epoch interrupt follows its completion record
     - asserted by the host on the interrupt
   * - every request gets exactly one answer, with its whole byte count
     - the host counts data units and the terminating completion (last data or timeout)
       per request, asserts no second answer, no excess data, that a terminating answer
       completes the byte count, and that a completion belongs to the request whose answer
       it is taken for
   * - no queue overflows
     - asserted at every queue write, and an invariant that the returned credits cover each
       queue
   * - nothing deadlocks
     - rumur's deadlock check; a finished run starts again, so that its end is not a
       deadlock. Every rule but the restart advances a bounded measure (messages sent,
       queue positions, tag and timer states, credits owed), so the graph is acyclic apart
       from the restart, and a state from which the run cannot finish would reach a state
       with no move, which the check reports
   * - two grants of a beat
     - asserted in each grant: the queue has the entry, and the class has a credit

Results
-------

``make model`` checked 8,496,677 states with no error in 50 s on 8 threads, with other
jobs loading the machine to about 44 (one earlier run under the same load took 124 s). The
first size alone is 7,357,694 states. The state is 202 bits, most of them left undefined
while idle.

The x16 version dropped the liveness property of the first version ("from every reachable
state a state can be reached in which the run has finished"). rumur proves it after the
search in single-threaded passes over every state, and with the arbiter's 36 grant pairs
that took more than ten minutes at 2.1 million states. The deadlock check with the
acyclic graph above gives the same result.

Every check was shown to be able to fail. ``model/nk_order_faults.py`` applies each of the
deliberate faults below to a copy of the model and expects the named error. These are test
faults, never part of the model. All fifteen were caught when it was last run.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Fault
     - Change
     - Error found
   * - ``tmo_bypass``
     - a timeout request goes straight to the local request unit instead of following the
       pipeline
     - timeout completion passed an older posted write
   * - ``tmo_bypass_same_request``
     - as above, without the posted write check
     - timeout completion overtakes the partial completion of its own request
   * - ``expire_busy``
     - a tag can expire between a completion's header and its last beat
     - a second answer, or more data than requested
   * - ``no_quarantine``
     - an expired tag is freed at once
     - a late completion is taken as the answer to the next read on the tag
   * - ``release_at_header``
     - the tag advances at the header, not at a good last beat
     - a nullified partial completion leaves the read answered without all its data
   * - ``log_no_wait``
     - the log writer starts at the cut
     - completion record before its epoch's data
   * - ``irq_early``
     - the epoch interrupt is raised when the log writer starts the completion record
     - interrupt before the completion record
   * - ``lc_no_fc_stamp``
     - LC entries are not stamped with FC
     - timeout completion overtakes the partial completion
   * - ``fc_no_fp_stamp``, ``np_no_fp_stamp``, ``lp_no_fp_stamp``
     - FC, NP or LP entries are not stamped with FP
     - completion, read or record passes the posted write
   * - ``no_credit_restore``
     - TX framing keeps the credits charged for a nullified completion
     - deadlock: the lost CPL credit never comes back
   * - ``hi_stamp_beat_start``
     - the high half of a beat is stamped with the FP count of the beat's start, without
       the posted write of its low half
     - read or completion passed an older posted write
   * - ``fc_pair_head_only``
     - when FC takes both grants of a beat, only its head's stamp is checked
     - completion passed an older posted write
   * - ``credit_per_grant``
     - each grant of a beat is checked against the credit alone, not the two together
     - TX sent without credit

Rules for the specification
---------------------------

These are the decisions that the model forced, written as rules. Each of rules 1 to 8 and
10 to 12 has a fault above that gives its counterexample. Rule 9, the same-cycle case
of rule 1, rules 13 and 14 and the limits of rule 11 are choices that the model had to
make.

1. An entry is stamped in the cycle in which its first beat is written to its queue, and
   waits for every TLP of the stamped queues whose first beat was written in or before
   that cycle. A stamp is never taken earlier, for example when a request is first seen.
2. A timeout completion is written to LC no earlier than the first beat of every completion
   that the tracker matched before the expiry has been written to FC. Otherwise its LC
   stamp misses that completion, and the timeout overtakes a partial completion of the same
   read or a posted write that arrived before the expiry. With the tracker's latencies
   (FC write two cycles after the match stage, timeout request on ``tmo`` two cycles after
   the expiry) this holds for any latency of the local request unit.
3. A tag does not expire while a completion to it is between its header and its last beat.
   The expiry waits for the last beat, and applies only if the completion was nullified or
   left the tag live.
4. A tag that expired stays quarantined for one more timeout period. The bridge rejects a
   late completion only while its tag is quarantined. A completion that arrives after the
   quarantine ends, more than about two timeout periods after its request left, can be
   taken as the answer to a newer request on the same tag. The specification states this
   window as a limit on the completer.
5. The tracker advances the byte count and releases a tag only at a good last beat.
6. The log writer starts an epoch's records only when no posted write of that epoch is left
   in the chassis ingress pipeline ahead of FP, and every LP entry is stamped with FP.
7. The epoch interrupt is raised only after the last beat of the completion record has been
   accepted by LP. LP takes log TLPs and MSI-X messages in the order of their first beats,
   and a message that arrives while a log TLP is being written queues behind it.
8. TX framing restores the header and data credits it charged for a TLP that it sends with
   nullify. The controller returns none for it, and without the restore a class runs out
   of credit for good.
9. A non-posted head that has no tag, or a head without TX credit, is skipped by the
   arbiter and never holds the port.
10. The two TLPs that a beat writes to the queues are stamped in half order: an entry
    written from the high half counts a posted write written from the low half of the same
    beat as older. Stamping both halves from the write counts at the beat's start lets a
    read or completion in the high half pass the posted write in the low half.
11. When FP or FC takes both grants of a beat, the second entry's own stamps must be met
    at the beat's start, not only the head's: a posted write can sit between two FC
    entries. NP, LP and LC take at most one grant per beat in the model; allowing two of
    LP or LC would not break ordering, since they are FIFOs whose entries are checked at
    the beat's start.
12. The credit check of a beat covers both grants: two grants of one class need two
    credits of it. With credit for exactly one, one of the two goes and the other waits,
    and a grant never holds a half it cannot pay for.
13. Eligibility for both grants is computed at the beat's start, so an entry whose stamp
    waits for the TLP granted in the low half goes out in a later beat, never in the high
    half after it. This costs a beat and needs no same-cycle bypass; the model checks
    that nothing else depends on it.
14. A cut and an expiry fall between beats. The two TLPs of a beat are in one epoch, and
    on one side of an expiry; the model allows a high half only when neither fell since
    the low half.

Tests for the top-level testbench
---------------------------------

Each counterexample becomes a top-level test case. The cases of rules 10 to 12 run in
the x16 build, as the ``x16_order`` and ``x16_credit_one`` tests of the top-level list.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Expected
   * - a partial completion of a host read, then the read's expiry in the next cycle, with
       C TX completion credits withheld (rules 2 and 5)
     - the host receives the partial completion, then the CA completion with the remaining
       byte count, never the reverse
   * - a posted write, then an expiry in the next cycle, with host posted credits withheld
       (rule 2)
     - the timeout completion leaves after the posted write
   * - a multi-beat completion whose header arrives one cycle before its tag would expire
       (rule 3)
     - exactly one answer: the completion if it is good, else the timeout completion
   * - a read times out, a second read reuses the tag after quarantine, and the first
       read's completion arrives during the quarantine (rule 4, DR3)
     - the late completion is dropped and logged, the second read gets its own answer
   * - a split completion whose first part is nullified (rule 5)
     - the second part is dropped as out of order, the read ends with a timeout
       completion carrying the full byte count
   * - chassis writes in flight when a cut fires, host posted credits withheld (rule 6)
     - the producer index, completion record and epoch interrupt reach the host after the
       epoch's last data write
   * - an MSI-X message (a doorbell) arriving while the log writer's completion record is
       stalled on LP (rule 7)
     - the epoch interrupt reaches the host after the completion record
   * - nullified completions back to back with host completion credits of one (rule 8)
     - later completions still flow, and the credits the controller sees charged match
       what it accepted
   * - a forwarded read waiting for a tag with all tags live, posted writes and completions
       behind it (rule 9)
     - the posted writes and completions keep flowing
   * - a posted write in the low half and a read, and in another beat a completion, in
       the high half of one beat, host posted credits withheld (rule 10)
     - the read and the completion leave after the posted write
   * - a completion, then a posted write in the low half and a second completion in the
       high half of the next beat, host posted credits withheld, then completion credits
       for two (rule 11)
     - the first completion may leave, the second leaves only after the posted write
   * - two completions eligible, host completion credit for exactly one (rule 12)
     - one completion leaves, the other waits for the next credit, and the controller
       never sees more charged than it advertised

What the model leaves out
-------------------------

* The other direction. The forwarded read's tag, and the host's credits, come back at
  arbitrary times, so a deadlock that needs both directions (a host that withholds posted
  credits until its own completions leave) is not covered.
* Cycles. Cut-through, beat gaps, the three-stage egress latency, the wrap of the stamp
  counters and the exact timeout boundary belong to the RTL's assertions and unit tests.
  In particular the cut-through case of a TLP that arrives starting in the high half and
  leaves starting in the low half, whose later halves must follow back to back, is not
  in the model.
* Halves. A TLP is one message whatever its length, so which half a TLP ends in, and
  whether the half after it is free, are not modelled: any TLP may be followed by one in
  the high half of its beat, and any grant may take either half.
* Two posted writes with two completion credits. Each size has one of them, so FP and FC
  never both take two grants in one run, and the second size has no tag reuse (the first
  covers it). The pipeline model ``model/nk_trk_pipe.m`` has the cut's epoch attribution.
* The tracker's two completion lanes. Two completions of one tag in one beat are
  sequential here (the high half sees what the low half left), which is the rule; the
  two-port entry store that gives it is for the tracker's unit tests and tag proof.
* Data credits, multi-beat TLPs and split log TLPs. A TLP needs one credit of its type.
* Register accesses and doorbell interrupts. A register read's completion is stamped at
  its LC write like a timeout completion, and the doorbell case (DR7) and the register
  write case of the x16 build (DR33) are top-level tests. A first version of the model with
  them had explored 21 million states after two minutes without finishing.
* Error-status completions, UR answers, containment, link down and resets.
* Fairness. Any eligible set of heads may win, so starvation under round robin is not
  checked.
* The liveness property, which the deadlock check replaces as described under Checks.
