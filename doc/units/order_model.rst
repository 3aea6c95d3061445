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

How the model works
-------------------

Every step is one message event. Time is abstract, except for a tick that ages the tag
and the completer's response window. Arbitration is free: any queue head that is eligible
and holds credit may be sent next, so the checks hold for every arbitration order,
round robin included, and a head without credit is skipped.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Part
     - What it does in the model
   * - chassis RX
     - sends posted writes, one forwarded read and completions, one at a time, within the
       RX credits that the bridge has returned; a completion header is matched against the
       tag in the step it arrives, which is how the specification states the timeout
       boundary (at the RX port)
   * - ingress pipeline
     - an ordered queue of up to two items between RX and the queue writes; expiries join
       it in the order in which the tracker applies them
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
   * - host controller
     - holds one P and one CPL credit, returns the credits of what it accepted at any
       time, and discards a nullified TLP; the forwarded read's tag comes back at any time
       through the other direction
   * - host requester
     - issues two reads of two units each, in order, which share the one tag

A stamp is kept in the model as the number of older TLPs still queued in the stamped
queue, which is what the RTL's wrap-safe write and read counters compare.

The model runs at these sizes, the smallest at which the interesting cases meet.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Constant
     - Value
     - Why
   * - ``NPW``
     - 1
     - one posted write, before or after the cut, against which everything else is ordered
   * - ``NREQ``, ``REQ_UNITS``
     - 2, 2
     - two reads on one tag make a late completion meet a reused tag; two units allow a
       split completion and a timeout after a partial one
   * - ``TMO_LIMIT``, ``QUAR_LIMIT``
     - 1, 1
     - expiry after one tick, quarantine for one more
   * - ``RESP_LIMIT``
     - 2
     - the completer answers only within the two periods of timeout and quarantine
   * - ``PIPE_CAP``
     - 2
     - a matched completion and an expiry can be in flight together
   * - RX credits P, NP, CPL
     - 2, 1, 1
     - queue capacity of FP, NP and FC
   * - TX credits P, CPL
     - 1, 1
     - enough to block one class while another flows
   * - ``LP_CAP``, ``LC_CAP``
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
     - rumur's deadlock check, and a liveness property that from every reachable state a
       state can be reached in which everything has been sent, answered and drained; a
       finished run starts again so that its end is not a deadlock

Results
-------

``make model`` checked 1,842,038 states with no error in 41 s on 8 threads. The state is
181 bits, most of them left undefined while idle.

Every check was shown to be able to fail. ``model/nk_order_faults.py`` applies each of the
deliberate faults below to a copy of the model and expects the named error. These are test
faults, never part of the model. All twelve were caught when it was last run.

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

Rules for the specification
---------------------------

These are the decisions that the model forced, written as rules. Each of rules 1 to 8 has
a fault above that gives its counterexample. Rule 9, and the same-cycle case of rule 1, are
choices that the model had to make.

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

Tests for the top-level testbench
---------------------------------

Each counterexample becomes a top-level test case.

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

What the model leaves out
-------------------------

* The other direction. The forwarded read's tag, and the host's credits, come back at
  arbitrary times, so a deadlock that needs both directions (a host that withholds posted
  credits until its own completions leave) is not covered.
* Cycles. Cut-through, beat gaps, the three-stage egress latency, the wrap of the stamp
  counters and the exact timeout boundary belong to the RTL's assertions and unit tests.
* Data credits, multi-beat TLPs and split log TLPs. A TLP needs one credit of its type.
* Register accesses and doorbell interrupts. A register read's completion is stamped at
  its LC write like a timeout completion, and the doorbell case (DR7) is a top-level test.
  A first version of the model with them had explored 21 million states after two minutes
  without finishing.
* Error-status completions, UR answers, containment, link down and resets.
* Fairness. Any eligible head may win, so starvation under round robin is not checked.
