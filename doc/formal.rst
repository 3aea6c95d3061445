Formal proofs
=============

Simulation rarely reaches the states in which two owners meet on one resource: a tag
released and expired in the same cycle, a bin freed twice by a drain that came back, a cut
that lands while a write is between translation and the tracker. We prove those cases
with SymbiYosys at small sizes. Each proof is a harness module that instantiates one unit,
drives its inputs with every legal behaviour, and states the properties as immediate
assertions, because Yosys reads SystemVerilog through ``read_slang`` and takes only
immediate assertions or a clocked assertion of one expression. Every property is written
again as a concurrent assertion in a checker module, so the same rule is also checked in
every simulation that includes it.

Running the proofs
------------------

``make formal`` runs every task of every ``formal/*/*.sby`` file, two at a time
(``FORMAL_JOBS``), and prints one line per property, for example::

   binmap.ownership.bin_freed_once: proved (41 s)
   np_tracker.progress.live_tag_timeout_bound: bounded at depth 52 (95 s)
   binmap.reach.cover_second_free_dropped: reached at step 16 (53 s)

The last line is ``formal: N passed, N failed``. The target fails on a failed property, on
a proof that ends undecided or out of time, on a cover statement that is not reached, and
on a task that reports no property at all. A property listed in
``formal/known_failures.txt`` with its reason is printed as a known failure and does not
fail the target; a listed property that passes does. ``make formal-twins`` runs a few unit
tests of each unit with the twins of the proofs bound in (see Simulation twins).

Each harness resets the unit in its first cycle and never again. RAM contents and every
register without a reset start at arbitrary values, so a reset at cycle 0 covers a reset
at any later cycle. RAM wrappers are read in their simulation form, in which a read of the
address being written returns unknown data, and the proofs turn every unknown value into a
free input (``setundef -anyseq``).

Three engines are used. ``abc pdr`` gives a full proof where it converges, ``smtbmc
bitwuzla`` with k-induction gives a full proof where the properties are made inductive by
supporting invariants, and ``abc bmc3`` gives a bounded proof of the one progress property.
Cover statements run on ``smtbmc`` with bitwuzla or yices.
Where a proof needs a fact about another part of the unit, that fact is proved on its own
in another task and then assumed (``chformal -assert2assume``), and the part it covers is
cut out of the model (``cutpoint``). The assumed facts are proved on the same harness with
no more assumptions than the task that uses them, so the argument holds.

Non-posted tracker
------------------

The harness ``formal/np_tracker/nk_np_tracker_formal.sv`` instantiates ``nk_np_tracker`` at
16 tags. A tag is in exactly one of these places: the free-tag FIFO, the two cycles between
a take and the entry going live, live, quarantined, or the cycle between a release and its
push into the FIFO.

.. list-table:: Assumptions
   :header-rows: 1
   :widths: 30 70

   * - Assumption
     - Why it is legal
   * - ``assume_take_offered``
     - The NP queue takes a tag only while the tracker offers one.
   * - ``assume_beats_back_to_back``, ``assume_sop_first``
     - RX framing delivers the beats of a completion contiguously, first beat with sop.
       Header fields, lengths, status, bad flags and data are otherwise free.
   * - (progress only) ``assume_timeout_set``, ``assume_short_prescale``,
       ``assume_short_limit``, ``assume_timeout_strobes``, ``assume_timeout_host_only``
     - Software writes a prescale of 1 or 2 and a limit of 1 or 2 in the first cycle after
       reset, while the free list still fills and no tag can be live, and leaves both
       registers alone afterwards. Other register writes are free.
   * - (progress only) ``assume_stop_between_tlps``, ``assume_no_completion_after_stop``
     - Completions stop between two TLPs and do not resume. Before the stop everything is
       free, and takes stay free after it.
   * - (progress only) ``assume_requests_taken``
     - The local request unit takes every timeout request at once.

Register writes, configuration and the containment inputs are free in every task.

.. list-table:: Properties
   :header-rows: 1
   :widths: 27 33 14 26

   * - Property (task)
     - Meaning
     - Engine
     - Simulation twin
   * - ``tag_one_place`` (ownership)
     - Once the free list is filled, every tag is in exactly one place, so no tag is live
       twice.
     - smtbmc bitwuzla, k-induction
     - ``nk_np_tracker_chk.a_one_state``
   * - ``free_list_unique`` (ownership)
     - No two filled FIFO positions hold the same tag.
     - as above
     - ``nk_np_tracker_formal_chk.a_free_list_unique``
   * - ``take_gets_free_tag`` (ownership)
     - A take finds the FIFO not empty and takes a tag that is in no other place.
     - as above
     - ``nk_np_tracker_chk.a_take_when_avail``, ``a_offer_is_free``
   * - ``release_of_live_tag`` (match)
     - A completion releases only a live tag.
     - abc pdr
     - ``nk_np_tracker_formal_chk.a_release_of_live_tag``
   * - ``expiry_of_live_tag`` (match)
     - An expiry retires only a live tag.
     - abc pdr
     - ``nk_np_tracker_chk.a_expire_live``
   * - ``unquarantine_of_quarantined_tag`` (match)
     - A tag leaves quarantine only if it is quarantined.
     - abc pdr
     - ``nk_np_tracker_chk.a_unquar_quar``
   * - ``live_tag_timeout_bound`` (progress)
     - Once completions stop, a live tag is expired within limit × prescale + prescale +
       20 cycles, not counting cycles in which the expiry candidate is held back for room,
       while requests go on taking tags (the round-robin pick reaches an aged-out tag within
       16 picks, plus the tick and candidate registers).
     - abc bmc3, depth 52
     - ``nk_np_tracker_formal_chk.a_live_tag_timeout_bound``,
       ``nk_np_tracker_chk.a_expiry_turn``

The supporting invariants are proved with the properties and are listed here with their
twins: ``free_list_pointers`` (write pointer equals read pointer plus count, count at most
16; ``a_free_list_pointers``), ``free_list_init`` (the FIFO fills with tags in order while
nothing else moves; ``a_free_list_init``), ``tag_total`` (FIFO count, tags between places,
live and quarantined tags add up to 16; ``a_tag_total``), ``release_expiry_apart`` (a tag is
never released and expired in one cycle; ``a_release_expiry_apart``), ``busy_tags_live``
(``nk_np_tracker_chk.a_busy_live``), ``candidates_consistent`` (each expiry and quarantine
candidate's one-hot word matches its index; ``nk_np_tracker_chk.a_expire_cand_onehot``,
``a_unquar_cand_onehot``) and
``quiet_match_stage`` (five cycles after completions stop, the match stage releases,
commits and marks nothing; no twin, it only serves the progress proof).

The ownership task cuts out the completion path and the expiry picks' requests and assumes the
match task's facts in their place. The progress task cuts out the completion path and
assumes the match and quiet tasks' facts.

The progress proof is bounded. The bound is at most 26 cycles at these settings and the
first tag can go live at cycle 20, after the free list has filled, so depth 52 covers every
run in which a tag starts to wait by cycle 25. Up to six tags can be live by then, not all
16. Because takes stay free, other tags keep going live, expiring and coming back from
quarantine while a tag waits, which is the case the round-robin pick is there for. The
waiting count starts again while the tag is busy, because the cut-out match stage may keep a
tag busy for a few cycles after the stop, until ``quiet_match_stage`` holds, and a busy tag is
not due.

Bin map
-------

The harness ``formal/binmap/nk_binmap_formal.sv`` instantiates ``nk_trk_core`` with eight
bins, two sub-tables of four rows, a two-entry stash and a four-entry descriptor FIFO, so
that both a missing bin and a missing slot can park a lookup (ten slots for eight bins).
Descriptors, keys (all 46 bits), pages, parities, settings, drain reads and clears (which
move the non-empty flags) and free requests are all free. The only assumption,
``assume_free_held``, is that the drain holds a free request, unchanged, until the bin map
takes it. A free request may therefore name any bin, key and slot, which covers the drain
returning to a bin it has already freed (DR6) and much more.

A bin is in exactly one of three places: the free list, owned by a valid slot (sub-table
row or stash entry), or between its pop at T2 and its slot write at T3.

.. list-table:: Properties
   :header-rows: 1
   :widths: 27 33 14 26

   * - Property (task)
     - Meaning
     - Engine
     - Simulation twin
   * - ``key_owns_one_bin`` (ownership)
     - No two valid slots hold the same region key.
     - smtbmc bitwuzla, k-induction
     - ``nk_binmap_chk.a_key_once``
   * - ``bin_owned_once`` (ownership)
     - No two valid slots hold the same bin.
     - as above
     - ``nk_binmap_chk.a_bin_once``
   * - ``free_list_not_owned`` (ownership)
     - No bin on the free list is owned or being allocated.
     - as above
     - ``nk_binmap_chk.a_pop_free``, ``a_bin_once``
   * - ``bin_freed_once`` (ownership)
     - A free never pushes a bin that is already on the free list.
     - as above
     - ``nk_binmap_formal_chk.a_bin_freed_once``
   * - ``free_list_unique`` (ownership)
     - No two filled free-list positions hold the same bin.
     - as above
     - ``nk_binmap_formal_chk.a_free_list_unique``
   * - ``bin_one_place`` (ownership)
     - Every bin is in exactly one of the three places.
     - as above
     - ``nk_binmap_chk.a_bin_once``, ``a_take_owned``, ``a_pop_free``

The supporting invariants, proved with them, are ``bin_total`` (free-list count, valid
slots and the bin at T3 add up to eight; ``nk_binmap_formal_chk.a_bin_total``),
``free_list_pointers`` (a full free list has equal pointers; ``a_free_list_pointers``),
``keys_in_hashed_rows`` (a key sits only in its own hashed row;
``nk_binmap_chk.a_candidate``), ``decision_consistent`` (T3 holds either an allocation into
an empty candidate slot of a key that is nowhere else, or a free of the slot that maps its
key to its bin; ``nk_binmap_chk.a_slot_empty``, ``a_key_once``, ``a_take_owned``),
``write_landed`` (T4 equals what T3 wrote), ``read_consistent`` (the sub-table data and
stash compare at T2 equal the stored slots, except where T4's write landed in the read
cycle), ``rows_consistent`` (T1 and T2 rows are the key's hashes, or the free request's
row) and ``sweep_before_issue`` (during the initialization sweep nothing is issued, the
stash is empty, the free list holds every bin in order, and swept rows are invalid). The
last four have no twin; they describe the pipeline registers and serve only the induction.

Epoch control
-------------

The harness ``formal/epoch/nk_epoch_formal.sv`` instantiates ``nk_epoch`` and replaces
what surrounds it with a model of its timing. A TLP starts at RX framing cycle 1 and reads
the epoch parity there. Its beats, one to three, follow back to back. Each beat is in the
translation input one cycle later and reaches the FP write six cycles after it was taken.
``pipe_busy`` of a parity is set while a posted write of that parity is anywhere in those
six stages. A tracked write raises its pending count at the FP write of its first beat and
leaves a descriptor, or a drop if it turned bad, at the FP write of its last beat. The core
later sets the page bit of each descriptor or discards it, one of each per cycle at most,
in any order and after any delay. The log writer finishes an epoch only after the drain
has been reported done. Cuts from the register and the timer, the non-empty flags and the
drain's idle signal are free.

.. list-table:: Properties
   :header-rows: 1
   :widths: 27 33 14 26

   * - Property (task)
     - Meaning
     - Engine
     - Simulation twin
   * - ``pending_exact`` (accounting)
     - Each parity's pending count equals the writes of that parity past their first FP
       write that have not yet been set, discarded or dropped.
     - abc pdr
     - ``nk_epoch_chk.a_no_wrap``
   * - ``pending_no_underflow`` (accounting)
     - A pending count never goes below zero.
     - abc pdr
     - ``nk_epoch_formal_chk.a_pending_no_underflow``
   * - ``drain_done_when_clear`` (accounting)
     - The drain of a parity is reported done only when no write of that parity is
       pending and none is between RX framing and the FP write.
     - abc pdr
     - ``nk_epoch_formal_chk.a_drain_done_when_clear``
   * - ``new_writes_new_parity`` (accounting)
     - While a parity drains, every write is attributed to the other parity.
     - abc pdr
     - ``nk_epoch_formal_chk.a_new_writes_new_parity``
   * - ``parity_free_at_cut`` (accounting)
     - A cut hands writes a parity that holds no pending write and no write in the
       pipeline, so no two epochs ever share a parity's pages.
     - abc pdr
     - ``nk_epoch_formal_chk.a_parity_free_at_cut``

Together with the attribution proof below, these say that every write lands in exactly
one epoch: it takes the parity of the cycle in which RX framing decodes it, the parity's
drain cannot finish before the write has reached the bitmap or been discarded, and the
parity is not reused until that drain has finished.

Epoch attribution
-----------------

The harness ``formal/xlat/nk_xlat_formal.sv`` joins the chassis side's ``nk_rx_frame`` and
``nk_xlat`` (with the tracker on) and proves the pipeline timing that the epoch harness
models. Every header field, the epoch parity in every cycle, the link, the configuration
and register writes are free. The one assumption, ``assume_rx_back_to_back`` with
``assume_rx_sop_first``, is that the controller sends a TLP's beats back to back, first
beat with sop. The harness records the parity that RX framing reads when it takes a TLP's
first beat, gives it to every beat of that TLP, and carries each taken beat down a line of
six stages.

.. list-table:: Properties
   :header-rows: 1
   :widths: 27 33 14 26

   * - Property (task)
     - Meaning
     - Engine
     - Simulation twin
   * - ``descriptor_parity_attributed`` (attribution)
     - A descriptor leaves at the FP write of its TLP's last beat, six cycles after RX
       framing took it, with the parity read when the first beat was taken.
     - smtbmc bitwuzla, k-induction
     - ``nk_xlat_formal_chk.a_descriptor_parity_attributed``
   * - ``pending_parity_attributed`` (attribution)
     - The pending increment comes at the first beat's FP write and a drop at the last
       beat's, each with that parity.
     - as above
     - ``nk_xlat_formal_chk.a_pending_parity_attributed``
   * - ``pipe_busy_covers_writes`` (attribution)
     - ``pipe_busy`` of a parity is set exactly while a posted write of that parity is in
       one of the six stages after RX framing.
     - as above
     - ``nk_xlat_formal_chk.a_pipe_busy_covers_writes``

The supporting invariants ``beats_follow``, ``input_register_follows``,
``open_tlp_attributed``, ``holds_follow_first_beats``, ``stages_aligned`` and
``stages_carry_parity`` tie the harness's line to the beat registers and the parity and
kind holds of both units. They have no twin. The twins in ``nk_xlat_formal_chk`` start
their line at the translation input, one stage later than the proof, because the parity
read at RX framing is what RX framing passes on with the first beat.

Cut timer
---------

The harness ``formal/cut_timer/nk_cut_timer_formal.sv`` runs ``nk_cut_timer`` at its full
64-bit width beside a plain counter and compare: load, compare write, enable and period
are free in every cycle.

.. list-table:: Properties
   :header-rows: 1
   :widths: 27 33 14 26

   * - Property (task)
     - Meaning
     - Engine
     - Simulation twin
   * - ``fire_on_exact_cycle`` (exact)
     - The cut fires in exactly the cycles in which the timer equals the compare value
       while the compare is enabled.
     - smtbmc bitwuzla, k-induction
     - ``nk_cut_timer_chk.a_fire_exact``
   * - ``timer_counts`` (exact)
     - The timer counts by one or loads.
     - as above
     - ``nk_cut_timer_chk.a_timer_counts``, ``a_timer_loads``
   * - ``compare_advances`` (exact)
     - A compare write wins, else a fire with a nonzero period advances the compare by
       the period.
     - as above
     - ``nk_cut_timer_formal_chk.a_compare_advances``

``sums_ahead`` supports the induction: the precomputed increments and the compare plus
period equal what they stand for (``nk_cut_timer_chk.a_increments_ahead``,
``a_advance_ready``).

Reachability
------------

Each harness also has cover statements, run as a ``reach`` task, to show that the
assumptions leave the interesting cases possible: for the tracker a release, a quarantined
tag returning to the free list and all tags taken; for the bin map an allocation into the
stash, a free taken, a free dropped because its bin was freed one cycle earlier, a parked
lookup and an empty pool; for epochs a cut with a write in flight, a completed drain and a
refused cut; for the cut timer a periodic fire and a fire right after a load; for attribution a
descriptor, and a descriptor whose parity differs from the current one.

Results
-------

The table gives the result of each task and its run time, measured by ``make formal`` with
``FORMAL_JOBS=2`` on a machine shared with other jobs. The whole target took 6.5 minutes
of wall time and 616 seconds of task time.

.. list-table::
   :header-rows: 1
   :widths: 26 26 10 22 16

   * - Task
     - Engine
     - Depth
     - Result
     - Time (s)
   * - ``np_tracker.match``
     - abc pdr
     - full
     - 6 proved
     - 17
   * - ``np_tracker.ownership``
     - smtbmc bitwuzla, k-induction
     - full (k = 2)
     - 6 proved
     - 202
   * - ``np_tracker.quiet``
     - abc pdr
     - full
     - 1 proved
     - 18
   * - ``np_tracker.progress``
     - abc bmc3
     - 52 cycles
     - 1 bounded
     - 47
   * - ``np_tracker.reach``
     - smtbmc bitwuzla
     - 34 cycles
     - 3 reached
     - 182
   * - ``binmap.ownership``
     - smtbmc bitwuzla, k-induction
     - full (k = 2)
     - 14 proved
     - 33
   * - ``binmap.reach``
     - smtbmc bitwuzla
     - 24 cycles
     - 6 reached
     - 47
   * - ``epoch.accounting``
     - abc pdr
     - full
     - 5 proved
     - 3
   * - ``epoch.reach``
     - smtbmc yices
     - 24 cycles
     - 3 reached
     - 2
   * - ``xlat.attribution``
     - smtbmc bitwuzla, k-induction
     - full (k = 3)
     - 9 proved
     - 23
   * - ``xlat.reach``
     - smtbmc bitwuzla
     - 12 cycles
     - 2 reached
     - 40
   * - ``cut_timer.exact``
     - smtbmc bitwuzla, k-induction
     - full (k = 2)
     - 4 proved
     - 1
   * - ``cut_timer.reach``
     - smtbmc yices
     - 8 cycles
     - 2 reached
     - 1

Every task has a time limit of 300 seconds in its ``.sby`` file, and ``FORMAL_TIMEOUT``
(600 seconds) bounds each run from outside. No property is listed as a known failure.

Simulation twins
----------------

Twins that the designers' checkers do not already hold are in ``formal/sim``, each bound
to its unit:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - File list
     - Checkers
   * - ``formal/sim/formal_chk.f``
     - ``nk_np_tracker_formal_chk.sv`` and ``nk_xlat_formal_chk.sv``, for every build
   * - ``formal/sim/formal_chk_trk.f``
     - ``nk_binmap_formal_chk.sv``, ``nk_epoch_formal_chk.sv`` and
       ``nk_cut_timer_formal_chk.sv``, for builds with the tracker

The twin of the timeout bound counts, for each live tag, the cycles without a completion
beat, a take or a write to the tracker's registers, and fails when the count passes the
bound computed from the current settings.

``make formal-twins`` runs the unit tests ``np_tracker/expiry``, ``np_tracker/quarantine``,
``np_tracker/random``, ``xlat/track``, ``xlat/random``, ``binmap/smoke``,
``binmap/same_region``, ``binmap/rate``, ``tracker/timer`` and ``tracker/random`` with the
matching checkers added. The tracker unit
testbench uses a stand-in core, so there only the epoch and cut timer twins are bound.

Known failures and open points
------------------------------

The proofs read internal signals of the units by hierarchical name. A rename in the RTL
stops the harness from elaborating, and ``make formal`` then fails rather than passing.

Open points, each found while writing the proofs and not yet closed:

- The timeout progress proof assumes that no request takes a tag once completions have
  stopped. The expiry encoder always serves the lowest eligible tag, so while requests keep
  taking tags and timing out, a high tag waits behind every lower tag that ages out first.
  No bound on that wait is proved. Settling it would need either a proof with takes left
  free, which the bounded engine did not reach the depth for, or an expiry pick that
  rotates its starting point.
- The progress proof is bounded at 52 cycles and covers up to six live tags, as stated
  above.
- The epoch harness models the ingress pipeline and the core. The attribution proof shows
  that the model's timing matches RX framing and translation, but the core side (every
  descriptor is set or discarded exactly once, one of each per cycle at most) is an
  assumption. In simulation, ``nk_trk_core_chk`` checks that a descriptor leaves the core
  with exactly one page set or discard.
- The designers' checker files do not yet list the twins. ``formal/sim/formal_chk.f``
  belongs with the checkers of every shipped build and ``formal/sim/formal_chk_trk.f`` with
  those of the build with the tracker.
