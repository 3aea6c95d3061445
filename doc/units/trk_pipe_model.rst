Nikko-NTB tracker pipeline model
================================

The tracker core reads the bin map, the free list and the bitmap flags in one pipeline stage
and writes them two stages later, while the drain reads, clears and frees the same bins. We
checked that pipeline cycle by cycle in Murphi before writing its RTL. The model,
``model/nk_trk_pipe.m``, fires one rule per clock cycle. Each firing takes the chassis
inputs of that cycle (a descriptor or none, a cut or none, whether a stall limit expires,
and whether the log writer holds the drain's records) and computes the next state of every
register from the current one, as the RTL does at a clock edge.

What the model holds
--------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Model
   * - descriptor FIFO
     - two entries (the header credits), oldest first, a count of entries in flight (the
       speculative pointer) and the chassis credit counter
   * - stages
     - T0, T1 (sub-table read, stash compare), T2 (decision with forwarding), T3 (writes)
       and T4 (T3's write, kept one cycle for forwarding)
   * - bin map
     - two sub-tables of two rows and one stash entry (five slots), a constant hash table,
       two bins with their reverse entries, a free list of bin numbers
   * - bitmap store
     - one page per region, so one bit and one flag per bin half; the drain read (flag
       clear in the RAM read cycle, data one cycle later) and the clear stage
   * - parking
     - waiting, replay in flight, the wake flag, discard by the stall limit
   * - drain
     - cut and epoch parity, scan of the old parity lowest bin first, read, a record
       stage that the log writer may hold for any number of cycles, clear of the bits read,
       free request (bin, key, slot) into a one-entry register that does not wait for the
       answer
   * - ghost state
     - the key whose write set each bit, the watched key's page per parity, overflow per
       parity

Two keys share two bins. A key owns at most one bin, so with as many bins as keys a lookup
still parks when its key's bin is being freed in T3, because T2 cannot take a bin pushed in
the same cycle. Both keys map to row 0 of sub-table 0, so their lookups collide there.
Parity is a two-element scalarset, which halves the state space. Every field of an idle stage, an
empty FIFO entry, an invalid slot, a free bin's reverse entry and an idle drain is
undefined, so a read of it stops the run.

A RAM row written by T3 in the cycle T1 reads it is undefined in the snapshot that T1
passes to T2, as ``nk_ram_1r1w`` returns unknown data then. Forwarding must replace it, or
the run stops. The stash is in flops and returns the old value.

Checks
------

* No key is in two slots (an invariant, and an assertion on every T2 hit).
* Every bin is owned by exactly one slot, or allocated in T3, or on the free list once. This
  also catches a bin freed twice and a free list that hands out an owned bin.
* The chassis credits and the FIFO entries add up to the FIFO depth, so the FIFO never
  overflows under the credits.
* A bit is set in a bin half only by one key, a bin is freed only with both halves empty,
  and a read returns bits only under the key that set them.
* At the end of each drain no bit of the old parity is left, no page of the watched key is
  reported that was not written in that epoch, and every page written in the epoch was
  reported, unless a write of the epoch was discarded.
* A lookup waiting at the FIFO head has been woken whenever a bin and a slot are free for
  it (invariant).
* From every reachable state the tracker can get back to idle with an empty FIFO, no
  parked lookup and the drain finished (liveness, which rumur checks as "eventually
  reachable").

What it leaves out
------------------

* A third key. The model was first checked with three keys and two bins, so that a lookup
  could wait while the other two keys held both bins. With the log writer's wait that check
  did not finish (2.47 million states explored after 763 s on eight threads, about 100,000
  still queued), so the model now has two keys. A lookup then parks only in the cycle its
  own bin is freed, and no lookup waits for a bin that another key holds.
* FIFO depth three. With two entries a park squashes at most one younger lookup from the
  FIFO. The speculative pointer does not depend on the depth, but the case of the design
  review (DR8) with two squashed lookups is not in the checked run. A run of an earlier
  version at depth three, before the wake invariant was added, passed every safety check
  over 12.0 million states in about six minutes on four threads; its liveness pass was
  stopped after 15 minutes.
* Lookups that park for want of a slot with bins free. With two bins at most two slots are
  taken, and every key has three candidates.
* Pages and banks. Each region has one page, so a page set and a clear of the same parity
  always meet on one bank, and a read of a bin half collides with every set to it.
* Sticky overflow and tracking disabled. Their discards at T2 write nothing, and the
  waiting discard is the stall limit's path. The stall limit is an input that may expire
  in any cycle of waiting, not a counter.
* The initialization sweep. The model starts with every row invalid and every bit clear.
* The drain's own pipelining. The model's drain handles one bin at a time, waits for each
  clear, and checks only the new half before sending the free request.
* The descriptor's page and window fields, the log writer and the registers.

Rules for the specification
---------------------------

These are the decisions the model forced, written as rules. The tracker core notes state
them again with the RTL's cycle numbers.

#. A descriptor leaves the FIFO, and returns its header credit, only when its lookup passes
   T2 with a hit, an allocation or a discard. A lookup that parks does not leave. Every
   younger lookup in T0 and T1, and one being issued in the same cycle, is squashed, and
   the speculative read pointer goes back to the oldest entry, which is the parked one.
   Free requests in the pipeline are not squashed.
#. T2 sees a slot as the write of the operation in T3 if that operation writes the slot,
   else as the write of the operation in T4, else as T1 read it. T4 is needed because the
   write landed in the cycle T1 read the row, so the RAM returned unknown data. This covers
   a key inserted, a key removed by a free and a slot filled, for sub-table rows and stash
   entries alike.
#. An allocation takes the first empty candidate slot in sub-table order, else the lowest
   empty stash entry, and the bin at the head of the free list. A freed bin goes to the
   tail. T2 takes the bin, T3 pushes freed bins, so a bin freed by the operation in T3 is
   not available to the lookup in T2 in the same cycle.
#. A free request frees its bin only if, at T2 and after forwarding, its slot maps its key
   to its bin, both flags of the bin are clear and no drain visit is open on the bin (from
   its read until its clear is done). Otherwise it is dropped. A drop is normal: the drain
   may send a request twice, after the bin has moved on, or while it visits the bin again.
#. A lookup sets the flag of its bin half at T2 and writes the page bit at T3. A drain read
   clears the flag in its RAM read cycle, unless a lookup in T2 sets it in that cycle or a
   lookup in T3 writes that bin half in that cycle.
#. If a page set lands on a bank in the cycle the drain reads that bank of the same bin
   half, the read returns the bank as zero. The flag stays set by rule 5, so the drain
   comes back for the bit.
#. A clear and a page set on the same bank in one cycle: the set is written and the clear
   waits.
#. A parked lookup is woken by every free request that frees a bin, including one in T3 in
   the cycle the lookup parks. Without the same-cycle case the lookup waits for the next
   free although a bin is there.
#. A parked lookup waits at the FIFO head and is replayed from the FIFO when woken. A
   replay that still finds no bin or slot parks again in the same episode.
#. When the stall limit has passed, a waiting lookup is discarded, and a replay that
   cannot allocate is discarded at T2 instead of parking again. Each discard is reported
   with its parity, so the epoch is marked as overflowed.
#. The drain reads a bin half only after the clear of its previous visit is done, and sends
   a free request only after its clear is done. It does not wait for the answer.

Results
-------

``make model`` builds each model with rumur's default options, compiles it with ``-O2
-mcx16`` and gives it five minutes (``MODEL_TIMEOUT``). On this 8-core machine, shared with
other jobs, the tracker pipeline model checked 506,720 states with no error in 129 s,
liveness included, and the whole target took 4 minutes 14 seconds with the ordering model.
The same model with three keys did not finish (see What it leaves out).

Every check was shown to be able to fail. ``model/nk_trk_pipe_faults.sh`` applies each
fault below to a copy of the model (these are deliberate test faults, not options of the
model) and expects the run to fail. All ten fail, each within a second or two. Each fault breaks one rule, and each rule
has a directed test in the core's unit testbench that targets the same case in the RTL.
The cycle count is the length of the counterexample.

.. list-table::
   :header-rows: 1
   :widths: 20 30 30 20

   * - Fault
     - Change
     - Result
     - Unit test
   * - ``no_t4_forward``
     - T2 forwards from T3 only
     - a new key reads the unknown row of a key allocated two cycles earlier (7 cycles)
     - ``twins``
   * - ``no_t3_forward``
     - T2 forwards from T4 only
     - two keys take one slot and one bin is owned twice (7 cycles)
     - ``twins``, ``same_region``
   * - ``free_flags_only``
     - a free checks the flags only
     - a second free of a bin already freed and reallocated frees it again (16 cycles)
     - ``double_visit``
   * - ``free_no_visit``
     - a free checks the slot and the flags, not the open visit
     - a stale free of a bin reaches T2 while the drain's second visit to it holds its
       record, and the bin is freed with its bit set (12 cycles, 2,800 states). This is design
       review DR6b, which the model missed while the clear followed the read at once.
     - ``stale_free_visit``
   * - ``flag_clear_unheld``
     - the read clears the flag even with a write in T3
     - the bit lands after the read with its flag clear, and the epoch ends without it
       being reported (10 cycles)
     - ``read_collision``
   * - ``credit_at_issue``
     - the credit returns when the lookup is issued
     - the chassis holds more credits than the FIFO has room (2 cycles)
     - ``pool_full``
   * - ``late_wake_only``
     - only a free after the parking cycle wakes
     - a lookup waits with a bin free (13 cycles); the liveness check alone does not fail,
       because a later cut and drain free another bin
     - ``wake_same_cycle``
   * - ``read_collision_unknown``
     - the colliding bank is not zeroed
     - the drain reads unknown data (6 cycles)
     - ``read_collision``
   * - ``clear_beats_set``
     - the clear wins the bank
     - the page set is lost and the watched key's page is missing from its epoch (26
       cycles)
     - ``clear_meets_set``
   * - ``park_no_squash``
     - younger lookups are not squashed
     - a younger lookup commits ahead of the parked one and the count of lookups in flight
       goes below zero (15 cycles)
     - ``park_squash``
