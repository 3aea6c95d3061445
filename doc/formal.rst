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

The proofs instantiate each unit with one lane, as in the default build. Two units are
also proved at two lanes, as in the x16 build: the non-posted tracker in full but for its
bounded progress property (see Two completion lanes), and the egress queues with a bounded
proof (see Egress ordering with two lanes). Translation is not yet proved at two lanes, and
its twin follows one lane, so the x16 simulations bind the tracker's twins and the two-lane
twins of the non-posted tracker and the egress queues.

Running the proofs
------------------

``make formal`` runs every task of every ``formal/*/*.sby`` file, four at a time
(``FORMAL_JOBS``), and prints one line per property, for example::

   binmap.ownership.bin_freed_once: proved (87 s, 89 s CPU)
   np_tracker.progress.live_tag_timeout_bound: bounded at depth 52 (147 s, 147 s CPU)
   binmap.reach.cover_second_free_dropped: reached at step 16 (151 s, 152 s CPU)

The times are the wall and CPU time of the property's task. The last line is
``formal: N passed, N failed, N s CPU in all tasks``. The target fails on a failed
property, on a proof that ends undecided or out of time, on a cover statement that is not reached, and
on a task that reports no property at all. A property listed in
``formal/known_failures.txt`` with its reason is printed as a known failure and does not
fail the target; a listed property that passes does. ``make formal-twins`` runs a few unit
tests of each unit with the twins of the proofs bound in (see Simulation twins).

A task whose name ends in ``_step`` runs only the induction step of a k-induction, and the
``bmc`` task of the same name without the suffix, on the same model, is its base case. The
base task's properties are printed as proved when both pass and the base case is at least
as deep as the step, for example::

   egress.progress.g_progress.head_leaves_in_time: proved (base case at depth 21, induction step at 18) (94 s, 101 s CPU)
   egress.progress_step: induction step at depth 18 proved (87 s, 89 s CPU)

A step that fails or does not finish, or whose base case is shallower, fails the target,
and its base task's properties are then printed as bounded. We split the two because ``abc bmc3`` reaches depth 21 in seconds,
where the base case on ``smtbmc`` did not finish in ten minutes.

Each harness resets the unit in its first cycle and never again. RAM contents and every
register without a reset start at arbitrary values, so a reset at cycle 0 covers a reset
at any later cycle. RAM wrappers are read in their simulation form, in which a read of the
address being written returns unknown data, and the proofs turn every unknown value into a
free input (``setundef -anyseq``).

Three engines are used. ``abc pdr`` gives a full proof where it converges, ``smtbmc
bitwuzla`` with k-induction gives a full proof where the properties are made inductive by
supporting invariants, and ``abc bmc3`` gives the bounded proof of the tracker's timeout
progress and the base case of the egress progress proof.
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
       20 cycles, not counting cycles in which the expiry candidate is held back for room
       (the round-robin pick reaches an aged-out tag within 16 picks, plus the tick and
       candidate registers).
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
16. The task assumes that no request takes a tag after completions stop. With takes left
free (the harness parameter ``TAKES_AFTER_STOP``), other tags keep going live, expiring and
coming back from quarantine while a tag waits, which is the case the round-robin pick is
there for. We tried that variant twice, and neither attempt decided it:

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Engine
     - Limit
     - Reached
   * - ``abc bmc3``, depth 52
     - 300 s
     - no counterexample up to depth 46, each further cycle about three times as long as
       the one before
   * - ``abc pdr``, full proof
     - 1,800 s
     - frame 21 without a proof or a counterexample, so the bound holds for the first 20
       cycles only

``make formal`` therefore runs the variant without takes after the stop, which passes at
depth 52. In simulation, ``nk_np_tracker_chk.a_expiry_turn`` checks the round-robin bound
with takes going on. The
waiting count starts again while the tag is busy, because the cut-out match stage may keep a
tag busy for a few cycles after the stop, until ``quiet_match_stage`` holds, and a busy tag is
not due.

Two completion lanes
~~~~~~~~~~~~~~~~~~~~

The same harness runs with two completion lanes, as in the x16 build, when its parameter
``LANES`` is 2. The tasks whose names end in ``_x16`` use it. Each completion input is then
one half of a beat, lane 0 the low half, and the register bus has four channels. RX
framing's assumptions now span the halves: a TLP goes on from the low half to the high half
and from the high half to the next beat's low half, sop first and eop last, and a half
between two TLPs may be idle. The progress assumptions stop completions in both halves, and
the timeout registers are written on the host's low channel only.

When both halves of a beat release a tag, the high half's release is pushed into the free
list beside the low half's, from a register of its own. That register is one more place of
a tag.

Each property of the one-lane proof is stated for both lanes at once (``release_of_live_tag``
and ``release_expiry_apart`` hold for each lane), and these are added:

.. list-table:: Properties at two lanes
   :header-rows: 1
   :widths: 27 33 14 26

   * - Property (task)
     - Meaning
     - Result
     - Simulation twin
   * - ``tag_one_place``, ``free_list_unique``, ``take_gets_free_tag`` (ownership_x16)
     - As at one lane, with the second release register as a place.
     - smtbmc bitwuzla, k-induction, full (k = 2), 335 s (217 s CPU)
     - as at one lane
   * - ``release_of_live_tag``, ``expiry_of_live_tag``, ``unquarantine_of_quarantined_tag``
       (match_x16)
     - A completion of either lane releases only a live tag, and expiries and quarantine
       releases act as at one lane.
     - abc pdr, full, 23 s (10 s CPU)
     - as at one lane, each lane checked
   * - ``g_two_lanes.release_once`` (match_x16)
     - Two completions of one tag in one beat release it at most once.
     - as above
     - ``nk_np_tracker_formal_chk.a_release_once``, ``nk_np_tracker_chk.a_release_once``
   * - ``g_two_lanes.high_continues_advance`` (lanes_x16)
     - The low half advances a tag, and the high half's completion of that tag passes its
       header checks with Successful status. The high half is then forwarded exactly when
       it continues the request from the low half's advance: it carries data, its byte
       count and lower address are those the advance left, and it covers fewer than four
       bytes beyond the last byte owed. The fields are taken from the high half's header at
       ingress, three cycles earlier (DR32).
     - smtbmc bitwuzla, k-induction, full (k = 5), 8 s (4 s CPU)
     - ``nk_np_tracker_formal_chk.a_high_continues_advance``
   * - ``g_two_lanes.high_unexpected_after_release`` (lanes_x16)
     - The low half releases a tag, and the high half holds a completion of that tag that
       RX framing did not refuse at its header. The high half's completion is unexpected,
       counted as such and reported as ERR_CPL_UNEXPECTED (DR34).
     - as above
     - ``nk_np_tracker_formal_chk.a_high_unexpected_after_release``
   * - ``g_two_lanes.expiry_between_beats`` (lanes_x16)
     - A completion in either half that passes its header checks in the cycle in which its
       tag expires is late, so both halves of a beat are on the same side of an expiry.
     - as above
     - ``nk_np_tracker_formal_chk.a_expiry_between_beats``
   * - ``live_tag_timeout_bound`` (progress_x16)
     - As at one lane, once completions stop in both halves.
     - abc bmc3, bounded at depth 52, 140 s (83 s CPU)
     - ``nk_np_tracker_formal_chk.a_live_tag_timeout_bound``,
       ``nk_np_tracker_chk.a_expiry_turn``

The supporting invariants of the one-lane proof are proved at two lanes in the same tasks,
and three more are added: ``g_two_lanes.advance_of_live_tag`` (match_x16, a lane advances
only a live tag that does not expire in that cycle; twin ``nk_np_tracker_chk.a_end_live``),
``g_two_lanes.live_not_quarantined`` (ownership_x16, no tag is live and quarantined; twin
``nk_np_tracker_chk.a_one_state``) and ``g_two_lanes.release_slots_in_order``
(ownership_x16, the high half's release register is set only beside the low half's; twin
``nk_np_tracker_chk.a_second_push_new``). Without the third, the induction step of
``ownership_x16`` had not finished after ten minutes in two runs on a loaded machine, and
with it the task finished in 519 seconds on the same machine.

The lane properties have a task of their own. ``lanes_x16`` cuts out the reads of the
entry and progress copies, so the entry a completion is compared with is free, and assumes
the facts of ``match_x16`` and ``live_not_quarantined`` of ``ownership_x16``, which in turn
assumes only the facts of ``match_x16``. The properties compare the high half with what the
low half left and hold whatever the entry held. On this smaller model k-induction at depth
5 proves them. With them in ``match_x16`` on the whole model, ``abc pdr`` reached frame 22
in ten minutes on a loaded machine without a result. In a copy of the design with the high half
checked against the entry from before the beat, or with the low half's release not seen by
the high half, the induction step of ``lanes_x16`` fails on ``high_continues_advance`` and
``high_unexpected_after_release`` respectively. Neither gives a trace from reset at depth 5,
because the free list is still filling then.

``reach_x16`` reaches from reset every case that the lane properties are about, within
its depth of 24: the low half's advance and the high half's release of the same tag, and a
high half's completion found unexpected after the low half's release (step 20), two
releases in one beat and the completions of both halves late at their tag's expiry (step
21), besides a release and a tag freed from quarantine. At one lane the cover of all 16
tags taken needs step 33. At two lanes ``smtbmc`` had not passed step 31 of that search
after ten minutes on a loaded machine, so ``reach_x16`` leaves it out, and no proof at two
lanes rests on it, because all but the progress bound are proved in full.

``progress_x16`` is bounded at depth 52, and the argument for one lane holds unchanged,
because no half carries a completion after the stop. ``reach_progress_x16`` runs the
progress harness's covers at two lanes: an expiry after the stop (step 21), and the expiry
of a tag that has waited at least limit × prescale + prescale + 4 cycles since the stop
(``cover_wait_behind_others``, step 30). The second shows that the depth reaches expiries
that come later than the tag's own timeout and prescale, which is the part of the bound
that its further 20 cycles are for, with 22 cycles to spare.

Bin map
-------

The harness ``formal/binmap/nk_binmap_formal.sv`` instantiates ``nk_trk_core`` at two
guests with eight bins, two sub-tables of four rows, a two-entry stash and a four-entry
descriptor FIFO, so that both a missing bin and a missing slot can park a lookup (ten slots
for eight bins). A descriptor's guest is kept below two by ``assume_guest``, and the rest of
it is free: the 46-bit window and region key, the page and the parity. Free requests, with
any bin, any slot and any 49-bit key {guest, window, region}, are free too, and so are the
settings, every guest's state (sticky overflow, draining, old parity and old pending), and
the drain reads and clears, which move the non-empty flags. The one other assumption,
``assume_free_held``, is that the drain holds a free request, unchanged, until the bin map
takes it. A free request may therefore name any bin, key and slot, which covers the drain
returning to a bin it has already freed (DR6) and much more.

A bin is in exactly one of three places: the free list, owned by a valid slot (sub-table
row or stash entry), or between its pop at T2 and its slot write at T3. Its owner register
(``owner``, exported by the core) holds the guest bits of the key in its slot, or of T3's
key while the bin is between pop and write, and reads 0 while the bin is on the free list.

.. list-table:: Properties
   :header-rows: 1
   :widths: 27 33 14 26

   * - Property (task)
     - Meaning
     - Engine
     - Simulation twin
   * - ``key_owns_one_bin`` (ownership)
     - No two valid slots hold the same key. The key carries the guest, so the same
       region of the two guests is two keys.
     - smtbmc bitwuzla, k-induction
     - ``nk_binmap_formal_chk.a_key_owns_one_bin``, ``nk_binmap_chk.a_key_once``
   * - ``bin_owned_once`` (ownership)
     - No two valid slots hold the same bin.
     - as above
     - ``nk_binmap_chk.a_bin_once``
   * - ``bin_one_owner`` (ownership)
     - The owner of every owned bin is the guest of its slot's key, the owner of the bin at
       T3 is the guest of T3's key, and every bin on the free list has owner 0.
     - as above
     - ``nk_binmap_formal_chk.a_bin_one_owner``, ``nk_trk_core_chk.a_owner``,
       ``a_owner_free``, ``a_alloc_owner``
   * - ``free_list_not_owned`` (ownership)
     - No bin on the free list is owned or being allocated.
     - as above
     - ``nk_binmap_chk.a_pop_free``, ``a_bin_once``
   * - ``bin_freed_once`` (ownership)
     - A free never pushes a bin that is already on the free list.
     - as above
     - ``nk_binmap_formal_chk.a_bin_freed_once``
   * - ``bin_freed_idle`` (ownership)
     - A free pushes a bin only if, in its T2 cycle, both flags of the bin were clear and
       no drain visit was open on it (DR6b). The visit bits come from the bitmap store,
       driven by the free reads and clears.
     - as above
     - ``nk_trk_core_chk.a_free_idle_bin``
   * - ``free_list_unique`` (ownership)
     - No two filled free-list positions hold the same bin.
     - as above
     - ``nk_binmap_formal_chk.a_free_list_unique``
   * - ``bin_one_place`` (ownership)
     - Every bin is in exactly one of the three places.
     - as above
     - ``nk_binmap_chk.a_bin_once``, ``a_take_owned``, ``a_pop_free``
   * - ``bin_total`` (ownership)
     - Supporting invariant. The free-list count, the valid slots and the bin at T3 add
       up to eight.
     - as above
     - ``nk_binmap_formal_chk.a_bin_total``
   * - ``free_list_pointers`` (ownership)
     - Supporting invariant. A full free list has equal pointers.
     - as above
     - ``nk_binmap_formal_chk.a_free_list_pointers``
   * - ``keys_in_hashed_rows`` (ownership)
     - Supporting invariant. A key sits only in its own hashed row.
     - as above
     - ``nk_binmap_chk.a_candidate``
   * - ``decision_consistent`` (ownership)
     - Supporting invariant. T3 holds either an allocation into an empty candidate slot of
       a key that is nowhere else, or a free of the slot that maps its key to its bin.
     - as above
     - ``nk_binmap_chk.a_slot_empty``, ``a_key_once``, ``a_take_owned``
   * - ``write_landed`` (ownership)
     - Supporting invariant. T4 equals what T3 wrote.
     - as above
     - none
   * - ``read_consistent`` (ownership)
     - Supporting invariant. The sub-table data and stash compare at T2 equal the stored
       slots, except where T4's write landed in the read cycle.
     - as above
     - none
   * - ``rows_consistent`` (ownership)
     - Supporting invariant. The T1 and T2 rows are the key's hashes, or the free
       request's row.
     - as above
     - none
   * - ``sweep_before_issue`` (ownership)
     - Supporting invariant. During the initialization sweep nothing is issued, the stash
       is empty, no bin has an owner, the free list holds every bin in order, and swept
       rows are invalid.
     - as above
     - ``nk_binmap_chk.a_no_issue_in_init`` (nothing issued), the rest none

The last four describe the pipeline registers and serve only the induction. The twins in
``nk_binmap_formal_chk`` are bound to ``nk_trk_core``, not to the bin map, because the
owners are registers of the core. The twin of ``key_owns_one_bin`` keeps the keys that own a
bin from the allocations and frees at T3, and the twin of ``bin_one_owner`` checks every
owned bin's owner against the guest bits of the key that allocated it.

.. list-table:: Cover statements
   :header-rows: 1
   :widths: 27 33 14 26

   * - Cover (task)
     - Reached
     - Engine
     - Simulation twin
   * - ``cover_stash_alloc`` (reach)
     - An allocation into the stash, at step 15.
     - smtbmc bitwuzla
     - none
   * - ``cover_free_taken`` (reach)
     - A free taken, at step 16.
     - as above
     - none
   * - ``cover_free_dropped`` (reach)
     - A free whose slot still maps its key to its bin, dropped because the bin has a flag
       set or a visit open, at step 13.
     - as above
     - none
   * - ``cover_second_free_dropped`` (reach)
     - A free dropped at T2 while T3 frees the same bin, at step 16.
     - as above
     - none
   * - ``cover_park`` (reach)
     - A parked lookup, at step 17.
     - as above
     - none
   * - ``cover_two_guests`` (reach)
     - An allocation at T3 for a key of guest 1 while slot 0 (row 0 of the first sub-table)
       holds a bin owned by guest 0, at step 14.
     - as above
     - none
   * - ``cover_free_dropped_open`` (reach_open)
     - A free of a matching slot dropped with both flags of its bin clear, so only because a
       drain visit is open, at step 15.
     - as above
     - none
   * - ``cover_pool_empty`` (reach_pool)
     - An empty free list, so all eight bins are allocated, at step 21. The guests of the
       bins are left free, and the cover does not ask for both guests to own one.
     - as above
     - none
   * - ``cover_pool_full_two_guests`` (reach_full)
     - A full pool of both guests: the free list is empty, no bin is between pop and slot
       write, and each guest owns at least one of the eight bins, at step 22.
     - as above
     - ``nk_binmap_formal_chk.c_pool_full_two_guests``
   * - ``cover_pool_full_drain_wait`` (reach_wait)
     - The same full pool while guest 0 drains with a bin of its old parity still flagged,
       and a lookup of guest 1's current epoch waits parked for a bin, at step 23. While
       guest 1 drains too, its current epoch is the parity that is not its old parity.
     - as above
     - ``nk_binmap_formal_chk.c_pool_full_drain_wait``

A visit bit also closes on a read that returns no set bit, so the bitmap's read data is in
the cone of every free decision since the fix of DR6b, and the cover statements are slow
to reach together. They are therefore split over five tasks: ``reach_pool``,
``reach_full``, ``reach_wait`` and ``reach_open`` hold one cover each, and ``reach`` the
rest. Alone, each is reached within its task's limit (see Results), where the single task
had not reached ``cover_pool_empty`` after 300 s. ``reach_full`` and ``reach_wait`` allow
28 and 32 steps, the other three 24. The ownership task proves all its properties,
``bin_freed_idle`` and ``bin_one_owner`` included.

The two pool covers show what the ownership proof is about at two guests. In the trace of
``cover_pool_full_drain_wait`` the sweep ends at step 9, lookups of both guests take the
eight bins at T3 between steps 13 and 22, and at step 23 every bin is in a slot. Guest 1
owns bin 0 and guest 0 the other seven. Guest 0 is draining with flagged bins of its old
parity, and the next lookup of guest 1 has found no bin and waits parked. The tracker
enable, a free input, is low in that cycle, so the lookup would be discarded in the next
one. The cover asks for the state only, not for the wait to go on. Because the ownership
properties are proved by k-induction, they hold in this state and in every state after it,
not only up to a depth. The covers add that the harness does reach the full pool with both
guests' bins, so the proof is not vacuous there.

The twins of the two covers are bound to the tracker core at its full size. They take a
full pool as an empty free list with no bin at T3, both guests as two bins with different
owners, and the drain as any draining guest with a flagged bin of its old parity, other
than the guest of the parked lookup.

The simulator does not report cover statements, so a copy of the twins with hit counters,
kept outside the project, was run on 15 top-level tests: every ``guest_*`` test of the
default build except ``guest_pasid_rewrite`` and ``guest_tput``, and ``tracker_pool``.
``c_pool_full_two_guests`` was hit in ``guest_drain`` (240 cycles) and ``guest_cut_all`` (32
cycles). ``c_pool_full_drain_wait`` was hit in none of them. ``guest_parked`` and
``guest_handover`` fill the pool with one guest's bins before the other guest's write waits,
so in simulation the wait is only seen in a pool of one guest. Of the runs here, only the
proof's cover reaches the wait in a pool of both guests.

Epoch control
-------------

The harness ``formal/epoch/nk_epoch_formal.sv`` instantiates ``nk_epoch`` at two guests and
replaces what surrounds it with a model of its timing. A TLP starts at RX framing cycle 1,
where it takes its guest, which is free, and reads the epoch parity of both guests (the
snapshot). Its beats, one to three, follow back to back, one TLP at a time. Each beat is in
the translation input one cycle later and reaches the FP write six cycles after it was
taken. As in translation, a posted write of either guest sets ``pipe_busy`` of every guest,
each at that guest's parity in the write's snapshot, while it is anywhere in those six
stages. A tracked write raises its own guest's pending count, at its own guest's parity, at
the FP write of its first beat and leaves a descriptor, or a drop if it turned bad, at the
FP write of its last beat.
The core later sets the page bit of each descriptor or discards it, one of each per cycle at
most, in any order and after any delay, and reports the descriptor's own guest and parity.
At most two descriptors of each guest and parity wait in the core (``assume_core_room``).
The log writer finishes a guest's epoch only after that guest's drain has been reported
done. Cut writes of each guest, the timer, its fire and its guest mask, the core's set and
discard timing, and each guest's ``old_clear``, ``work_idle`` and ``rec_busy`` are free.

Every property is stated once per guest, in ``g_guest[0]`` and ``g_guest[1]``, so the run
prints it twice (``epoch.accounting.g_guest[1].pending_exact``, for example). In the table,
"the guest" is the guest of the copy.

.. list-table:: Properties
   :header-rows: 1
   :widths: 27 33 14 26

   * - Property (task)
     - Meaning
     - Engine
     - Simulation twin
   * - ``pending_exact`` (accounting)
     - Each of the guest's two pending counts equals the guest's writes of that parity past
       their first FP write that have not yet been set, discarded or dropped.
     - abc pdr
     - ``nk_epoch_chk.a_no_wrap``
   * - ``pending_no_underflow`` (accounting)
     - The drops, sets and discards of the guest and a parity in one cycle never exceed
       that parity's count plus the cycle's increment.
     - abc pdr
     - ``nk_epoch_formal_chk.a_pending_no_underflow``
   * - ``drain_done_when_clear`` (accounting)
     - The guest's drain is reported done only when no write of the guest's old parity is
       outstanding, and no posted write of either guest decoded before the guest's cut
       (its snapshot holds the guest's old parity) is between RX framing and the FP
       write.
     - abc pdr
     - ``nk_epoch_formal_chk.a_drain_done_when_clear``
   * - ``new_writes_new_parity`` (accounting)
     - While the guest drains, its current parity differs from its old parity, so its new
       writes go to the other parity.
     - abc pdr
     - ``nk_epoch_formal_chk.a_new_writes_new_parity``
   * - ``parity_free_at_cut`` (accounting)
     - A cut of the guest hands its writes a parity that holds none of its writes pending,
       and no posted write of either guest in the pipeline with that parity in its
       snapshot, so no two epochs of one guest share a parity's pages.
     - abc pdr
     - ``nk_epoch_formal_chk.a_parity_free_at_cut``
   * - ``parity_moves_only_with_own_cut`` (accounting)
     - The guest's parity changes only in the cycle after its own cut, so a cut of the other
       guest never moves it.
     - abc pdr
     - ``nk_epoch_formal_chk.a_parity_moves_only_with_own_cut``, ``nk_epoch_chk.a_epoch_holds``

The twins sit in a ``g_guest`` block of their checker, one copy per guest of the build, and
``a_no_wrap`` has one more block per parity. Both checkers are bound to ``nk_epoch``.

Together with the attribution proof below, these say that every write lands in exactly
one epoch of its own guest. It is counted in its own guest's pending count of the parity it
took at decode, that parity changes only with a cut of the same guest, the guest's drain of
the parity cannot finish before the write has reached the bitmap or been discarded, and the
parity is not reused until that drain has finished. A guest's drain also waits for every
posted write of the other guest that was decoded before the cut, as the specification asks
(Nikko-NTB interface specification, Dirty-page tracker, Guests).

An earlier version of the harness set ``pipe_busy`` of a guest only for that guest's own
writes, so the proofs did not show that wait. To check that the proof now relies on the
wider barrier, the accounting task was run once on a copy of the harness that hands
``nk_epoch`` the own-guest ``pipe_busy`` while the properties keep the wider view.
``g_guest[1].drain_done_when_clear`` then failed at step 7: the drain of guest 1 was
reported done while a write of guest 0 decoded before the cut was still in the stages. The
copy is not part of ``make formal``.

The cover ``cover_drain_held_by_other_guest`` (reach) shows the case in the harness as it
stands. Guest 0 drains, its settle count has run out, nothing of its old parity is
outstanding and none of its own writes is in the stages, but ``pipe_busy`` of its old
parity is still set by a write of guest 1. It is reached at step 5. Its twin,
``nk_epoch_formal_chk.c_drain_held_by_barrier``, cannot tell whose TLP sets
``pipe_busy`` and covers a drain held by the barrier alone, with its old-parity pending
count at zero. In the probe runs described under Bin map it was hit for every guest in
``guest_drain``, ``guest_random`` and ``guest_random_2``, and for one guest in
``guest_cut_alloc``, ``guest_word_rate``, ``guest_late_park`` and
``guest_late_park_freed``.

Epoch attribution
-----------------

The harness ``formal/xlat/nk_xlat_formal.sv`` joins the chassis side's ``nk_rx_frame`` and
``nk_xlat`` (with the tracker on) and proves the pipeline timing that the epoch harness
models. Every guest is given the same epoch parity, free in every cycle, and every guest's
own enable is set. A write's guest, from its window or its PASID table entry, therefore
makes no difference to its parity and is left free. So is the TLP prefix
(``rx_prefix_valid``, ``rx_prefix``), along with every header field, the link, the
configuration and register writes. The one assumption, ``assume_rx_back_to_back`` with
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
     - ``pipe_busy`` of guest 0 is set for a parity exactly while a posted write of that
       parity, of any guest, is in one of the six stages after RX framing.
     - as above
     - ``nk_xlat_formal_chk.a_pipe_busy_covers_writes``

The supporting invariants ``beats_follow``, ``input_register_follows``,
``open_tlp_attributed``, ``holds_follow_first_beats``, ``stages_aligned`` and
``stages_carry_parity`` tie the harness's line to the beat registers and the parity and
kind holds of both units, whose every guest bit must equal the one parity. They have no
twin.

Because all guests share the parity, the proof cannot tell which guest's bit of the
snapshot a write uses. The twins do. They carry the whole snapshot from the translation
input, one stage later than the proof, because the parity read at RX framing is what RX
framing passes on with the first beat. A descriptor and each pending event must then carry
the bit of their own guest (``desc.guest``, ``pend_inc_guest``, ``pend_drop_guest``), and
``pipe_busy`` is checked for every guest, each at its own parity.

Tracking per guest
------------------

Release 1.1 shares the bin pool among the guests and gives each guest its own epochs. Three
tasks prove what that adds, all at two guests, and each of their properties is proved in
full, so none rests on a bound and no depth has to be argued. The cover statements of the
same harnesses show that the proofs reach the states they are about, above all a full pool
that holds bins of both guests. The times are from the run given under Results.

.. list-table::
   :header-rows: 1
   :widths: 16 30 16 12 18 8

   * - Task
     - What it proves for the guests
     - Engine
     - Result
     - Covers of the two-guest case, with the step reached
     - Wall, CPU (s)
   * - ``binmap.ownership``
     - One owner per bin, the guest of its key (``bin_one_owner``), and no key owning two
       bins (``key_owns_one_bin``), where the key carries the guest
     - smtbmc bitwuzla, k-induction (k = 2)
     - 16 proved
     - ``cover_two_guests`` (14), ``cover_pool_full_two_guests`` (22),
       ``cover_pool_full_drain_wait`` (23)
     - 82, 53
   * - ``epoch.accounting``
     - Each guest's pending counts, parity and drain, and that a guest's drain waits for
       every posted write of either guest decoded before its cut
     - abc pdr
     - 12 proved
     - ``cover_one_guest_cut_other_busy`` (1), ``cover_drain_held_by_other_guest`` (5),
       ``cover_guests_drain_together`` (7)
     - 6, 5
   * - ``xlat.attribution``
     - A write's parity taken from the snapshot at decode, and ``pipe_busy`` of guest 0 set
       by a posted write of any guest
     - smtbmc bitwuzla, k-induction (k = 3)
     - 9 proved
     - ``cover_descriptor_after_flip`` (8)
     - 18, 13

At eight bins the bin map reaches a full pool once the sweep has ended (step 9) and eight
lookups have taken a bin each, which ``cover_pool_full_two_guests`` does at step 22 and
``cover_pool_full_drain_wait``, with a parked write of guest 1, at step 23. Their tasks
allow 28 and 32 steps. The epoch harness has no bins, so it has no pool cover.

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

Egress ordering
---------------

The harness ``formal/egress/nk_egress_q_formal.sv`` instantiates ``nk_egress_q`` as H TX,
with LP in RAM. ``defparam`` shrinks the RAMs of FP, FC, LP and NP to two entries and the
stamp tables of FC, NP and LP to two TLPs. LC keeps its four entries. TLPs are at most
two beats long. The stamp counters keep their 8 bits, because their width is a package
constant. With ``LP_FLOPS`` defined, the same harness builds C TX instead, whose LP holds
up to four one-beat messages in flops and takes no log records. Its LP stamp table then
keeps four entries, one per message, and the ``c_*`` tasks run that build.

The room assumptions below let each RAM queue hold two beats (the harness parameter
``ROOM_BEATS``). The output buffer of ``nk_egress_ram_q`` has three places, so at two beats
every beat goes straight into the buffer and the RAM behind it is never written. The
``queue_fp_ram``, ``queue_fc_ram`` and ``queue_lp_ram`` tasks raise the room to four beats,
so that the fourth beat passes through the RAM and its read ahead, and ``reach_ram`` covers
a grant while a beat is read back. All three queues are proved there in full, by
k-induction at depth 6, with the same properties and supporting invariants as at two beats.
The LP proof covers the gap on TX that ``abc bmc3`` found at step 11 before LP's
completion count was fixed (see Known failures). A one-off run at four beats (k = 6), on
the design before the arbiter kept its free data credits in a register, also proved
``order_np``, ``order_lc``, ``arbiter`` and ``c_queue_lp``. ``make formal`` leaves those at
two beats, which keeps its time down.

Each queue has one watched TLP at a time, picked freely by the solver as it enters. Header
bit 1 marks the watched TLP on every beat and header bit 0 tells the bridge's own TLPs (LP,
LC) from forwarded ones, so a beat on ``nk_tx_if`` names its queue by its credit type and
that bit. The queues never read either bit, and the rest of every header and payload is held
at zero to keep the RAMs narrow. The harness counts the TLPs in front of the watched one,
its beats as the queue stores them (with its own model of the trim for overlong TLPs) and
its beats on TX. A TLP leaves its queue when it is granted or flushed, and its first beat is
on ``nk_tx_if`` in the next cycle.

.. list-table:: Assumptions
   :header-rows: 1
   :widths: 30 70

   * - Assumption
     - Why it is legal
   * - ``assume_fp_frame``, ``assume_fc_frame``, ``assume_log_frame``
     - RX framing and translation deliver a forwarded TLP's beats back to back, first beat
       with sop. The log writer sends a record TLP with sop first. Every beat keeps its TLP's
       marks.
   * - ``assume_legal_length``
     - A Length field gives at most 1,024 dwords.
   * - ``assume_forwarded_source``, ``assume_local_source``
     - Header bit 0 is set on the bridge's own TLPs only (a harness convention).
   * - ``assume_fp_room``, ``assume_fc_room``, ``assume_np_room``, ``assume_msg_room``,
       ``assume_log_room``
     - The RX credits returned to the peer keep what FP, FC and NP hold within their RAMs
       alone (96 of 128 beats at full size), and the LP ready does so for LP. A TLP enters
       only with room for all the beats its Length allows. The LP assumptions apply to H TX
       only, since the flops of C TX refuse a message when full.
   * - ``assume_one_watched``
     - A harness rule: a queue's next watched TLP enters after the last one has left. The
       progress tasks follow no queue, so there no TLP is marked at all.
   * - (progress only) ``assume_no_containment``
     - Neither side is contained and the link stays up.
   * - (progress only) ``assume_credit_returns``, ``assume_credit_kept``
     - Header credit and all data credits of each type, and a tag, are back within four
       cycles, and stay until a TLP of that type starts or a tag is taken. The data credits
       on ``nk_tx_if`` are those of the next cycle, so they count from the cycle after the
       input shows them.
   * - (progress only) ``assume_log_back_to_back``
     - The log writer sends the beats of a record TLP back to back.

Tags, credits, containment, the link and ``refuse.ready`` are otherwise free.

.. list-table:: Properties
   :header-rows: 1
   :widths: 27 33 14 26

   * - Property (task)
     - Meaning
     - Engine
     - Simulation twin
   * - ``read_after_posted`` (order_np)
     - No read is sent ahead of a posted write (FP or LP) that entered in or before its own
       entry cycle and has not been sent or flushed.
     - smtbmc bitwuzla, k-induction (k = 4)
     - ``nk_egress_q_formal_chk.a_after_older``, ``nk_egress_q_chk.a_np_order``
   * - ``completion_after_posted`` (order_fc)
     - The same for a forwarded completion.
     - as above
     - ``a_after_older``, ``nk_egress_q_chk.a_fc_order``
   * - ``local_completion_after_older`` (order_lc)
     - The same for a completion of the bridge, which also waits for older forwarded
       completions.
     - as above
     - ``a_after_older``, ``nk_egress_q_chk.a_lc_order``
   * - ``local_write_after_forwarded`` (order_lp)
     - A posted write of the bridge is not sent ahead of an older forwarded posted write.
     - as above
     - ``a_after_older``, ``nk_egress_q_chk.a_lp_order``
   * - ``queue_order`` (queue_fp, queue_lp, queue_np, queue_fc, queue_lc)
     - In each queue the TLP that leaves, sent or flushed, is the oldest one still in it.
       With the watched TLP free, every TLP leaves in its turn, so none is lost.
     - abc pdr for NP, smtbmc bitwuzla with k-induction (k = 4) for the other queues
     - ``nk_egress_q_formal_chk.a_queue_order``
   * - ``leaves_once`` (as above)
     - No beat of the watched TLP leaves outside its turn, so no TLP leaves twice.
     - as above
     - ``a_queue_order``
   * - ``beats_whole`` (as above)
     - The watched TLP's beats leave on consecutive cycles, sop first, exactly as many as
       the queue stored, with eop on the last.
     - as above
     - ``nk_egress_q_formal_chk.a_beats_whole``, ``nk_egress_q_chk.a_tx_no_gap``,
       ``a_lp_beats_in_time``
   * - ``tx_names_grant`` (arbiter)
     - A first beat on ``nk_tx_if`` follows each grant that is not a flush, and only those,
       and names the granted queue.
     - smtbmc bitwuzla, k-induction (k = 4)
     - ``nk_egress_q_chk.a_tx_sop_per_grant``, ``a_tx_grant_sop``
   * - ``request_served`` (arbiter_wait)
     - A head that requests in every cycle starts within 6 × 2 cycles: the TLP on the port
       and five more of the other two classes and of its class partner.
     - smtbmc bitwuzla, k-induction (k = 14)
     - ``nk_egress_q_formal_chk.a_request_served`` (6 × 65 cycles)
   * - ``head_leaves_in_time`` (progress)
     - With credits and tags back within four cycles, a head whose stamps are reached (and,
       for LP, whose last beat is in) starts within 16 cycles.
     - abc bmc3 to depth 21 (base case), smtbmc bitwuzla (induction step, k = 18)
     - none
   * - ``stamps_consistent`` (order tasks)
     - Supporting invariant, see below.
     - as for the order tasks
     - ``nk_egress_q_stamps_chk.a_stamps_within`` (the stamp bound), and
       ``nk_egress_stamps_chk.a_head_copy`` and ``a_head_ready`` (the head registers); the
       rest relates the harness's counts to the unit and has no twin
   * - ``queues_consistent`` (queue, arbiter and order tasks)
     - Supporting invariant, see below.
     - as for the task
     - ``nk_egress_q_stamps_chk.a_head_sop`` (a head lacks sop exactly while its TLP holds
       the port); the rest has no twin, as above
   * - ``marks_consistent`` (queue and arbiter tasks)
     - Supporting invariant, see below.
     - as for the task
     - none, it follows the harness's marks

Each task follows only the queues it needs, given by the harness parameter ``WATCH``: a
``queue_*`` task watches one queue, an ``order_*`` task the queue whose order it checks
and the queues that entry must wait for, and ``arbiter`` none. A queue that is not
followed still carries traffic, only none of its TLPs is watched. With all five queues in
one task, neither ``abc pdr`` nor ``abc bmc3`` got far. Split this way, ``abc pdr``
proved the NP queue, but not the other queues, the arbiter or the ordering rules: the FP
queue ran for 25 minutes and the others for about 15 without converging, and the FP queue
and the NP ordering again for 10 minutes each with the arbiter's credit check cut out. Those
tasks are proved by k-induction
at depth 4 instead, with three supporting invariants proved in the same tasks:

* ``stamps_consistent`` (ordering tasks): each source's write count minus its read count,
  modulo 256, is the number of its TLPs not yet granted, and each stamp table holds one
  entry per such TLP of its queue. A stamp that is not reached lies no further ahead of its
  source's read count than the write count, and the watched TLP's stamp of an older watched
  posted write lies beyond that write. Each table's registered head copy and head
  eligibility equal those of its head entry.
* ``queues_consistent`` (queue, arbiter and ordering tasks): the beats each queue
  holds, oldest first. A beat after an eop has sop, the first has sop unless its TLP holds
  the port, and the last has eop unless more of its TLP will be stored. The harness's beat
  and TLP counts match the queue, room was taken for the beats still to come, the first
  beat of a TLP still being written is the last beat held, and the trims and LP's own
  counts agree with the harness.
* ``marks_consistent`` (queue and arbiter tasks): a beat held is marked exactly when it
  belongs to the watched TLP, every beat carries its queue's source bit, and the watched
  TLP's beats stored equal those sent plus those still held.

Because the induction starts from any state that meets these invariants, not only from
reset, the proofs hold for full queues and for stamp counters that wrap, which a bounded
run from reset cannot reach (256 TLPs would have to pass first). The counts are compared
modulo 256 for that reason. ``request_served`` needs a longer window, because a head may
wait 11 cycles, so ``arbiter_wait`` runs the induction at depth 14 and ``arbiter`` keeps
``tx_names_grant`` at depth 4. The NP queue keeps its ``abc pdr`` proof without the
supporting invariants.

The ``c_*`` tasks repeat the LP queue, the arbiter and the four ordering rules for C TX.
FP, NP, FC and LC are the same RTL in both builds, so their queue tasks run for H TX only.

The ordering properties take a TLP as leaving when it is granted, and ``tx_names_grant``
ties the grant to the first beat on TX, so the ``order_*`` tasks need not carry the data
bits. The ``queue_*`` and ``arbiter`` tasks cut the stamp tables' outputs (``cutpoint``),
because which TLP leaves a queue does not depend on when its head becomes eligible.

The progress bound counts from the cycle in which nothing older holds the head back. A read
behind k older posted writes therefore waits for those writes in turn, each within the same
bound. A bound of 10 is too short: ``abc bmc3`` finds a completion of the bridge that
waits 11 cycles while forwarded completions that need no data credit pass it.

The progress proof is full. Each queue's wait count reaches 17 only after 17 cycles of
waiting, so at k = 18 the induction window holds the whole wait, and what the induction
needs is that the window starts in a state the queues can be in. The ``progress`` and
``progress_step`` tasks therefore keep ``queues_consistent``, ``marks_consistent`` and
``tx_names_grant`` as supporting invariants, and add two of their own:

* ``class_mask_consistent``: the arbiter's class mask holds the classes above the last
  grant (all three after reset, then 110, 100 or 000).
* ``needs_legal``: no beat held in FP, FC or LP needs more than the 256 data credits of a
  1,024-dword TLP.

Neither has a twin. The second came from the first counterexample to induction. It
started with an LP head that needed more data credits than the port ever returns, so
forwarded writes, which need fewer, took every grant of the posted class and LP waited 17
cycles. Both tasks cut the
stamp tables' outputs, as the queue tasks do. Every head may then become eligible, or stop
being eligible, in any cycle, which includes every order the stamps allow, so the bound
holds for the unit as built. ``abc pdr`` on the earlier bounded task, with the stamps in,
ran for five minutes without a result. The base case on ``smtbmc`` reached step 11 of 18
in eight minutes with bitwuzla, and step 12 with yices and step 11 with boolector in six,
which is why it runs on ``abc bmc3`` in a task of its own.

The twin of ``request_served`` takes the full-size TLP of 65 beats. It checks the
round robin alone, because a simulation does not bound when credits come back, and
``head_leaves_in_time`` has no twin for the same reason.

Egress ordering with two lanes
------------------------------

The harness ``formal/egress_x16/nk_egress_x16_formal.sv`` instantiates the x16 egress
queues of one TX port (``nk_egress_q`` with ``LANES`` at 2) at full size, as H TX with LP
in RAM, or as C TX with LP in flops when ``LP_FLOPS`` is defined. Unlike the one-lane
harness it reads nothing inside the unit: the stimulus goes in at the unit's input ports and
every property is stated on ``nk_tx_if`` and the error reports. The unit's name is the macro
``NK_EGRESS_X16_UNIT``, so the harness and its twin follow a rename by changing that macro
alone.

Each TLP carries three header bits that the queues never read. Bit 0 tells the bridge's own
TLPs (LP, LC) from forwarded ones, so a TX half names its queue by its credit type and that
bit. Bits 1 and 2 mark two watched TLPs, an older one and a younger one, which the solver
picks freely among all TLPs that enter, in any queue and either lane. The harness records
for each the queue and lane it entered from, the halves the queue stores (with its own model
of the trim, from the Length rule of the beat format), its charge and its nullify, and on
TX whether it has started, is being sent or was dropped by the flush. Because both watched
TLPs are free, every pair of TLPs is checked, and in particular two TLPs of one beat.

A TLP counts as younger when it entered in a later cycle, or in the same cycle from the high
half while the older one came from the low half. A TLP of the bridge counts as entered after
every forwarded one of its cycle, and a forwarded TLP after a write of the bridge of its
cycle, as in the one-lane harness. The younger one must not start on TX before the older one
has started or was dropped, where the pair is one of these: a read, a completion or a write
of the bridge behind a forwarded posted write, a read or a completion behind a write of the
bridge, a completion of the bridge behind a forwarded completion, and any two TLPs of one
queue. A forwarded write or read that the flush drops is reported on ``err`` with its header,
which the harness reads. LP, FC and LC drop without such a report, so for an older TLP of
those queues the pair is not checked once the side or its peer has been contained after it
entered.

The credit properties compare each beat on TX with what the arbiter saw when it granted it,
one cycle earlier: the header credits for one or two TLPs (``hdr_ok``), and the data
credits of the next cycle (``data_next``) from two cycles before, cleared while the link was
down, less the charges on TX in the grant cycle. A type that was infinite at the grant is
not counted.

.. list-table:: Assumptions
   :header-rows: 1
   :widths: 30 70

   * - Assumption
     - Why it is legal
   * - ``assume_frames``
     - RX framing and translation deliver a forwarded TLP's halves back to back in lane
       order, first half with sop, at most two halves on the input here, and the log writer
       sends a record with sop first. Every half keeps its TLP's marks. C TX has no log.
   * - ``assume_one_per_half``
     - One RX half carries at most one TLP, so at most one of FP, FC and NP takes a half of
       the same lane in a cycle.
   * - ``assume_sources``
     - Header bit 0 is set on the bridge's own TLPs only (a harness convention).
   * - ``assume_legal_length``
     - A Length field gives at most 1,024 dwords.
   * - ``assume_hdr_ok``
     - TX framing: credit for two TLPs implies credit for one, and there is none while the
       link is down. Data credits fit their 12-bit field, read zero while the link is down
       or the type is infinite, fall only by the charges on TX, and a type turns infinite or
       finite only as the link comes up, since the controller grants once per link up.
   * - ``assume_marks``
     - A harness rule: each mark is on one TLP at most, not both on one, and the younger
       TLP enters after the older.

Tags, ``refuse.ready``, containment of either side and the link are free in every cycle,
and so are the header credits and the data credits within the rule above. No room
assumption is needed, because the runs are shorter than the 32 cycles in which two TLPs a
cycle could fill a 64-entry table.

.. list-table:: Properties
   :header-rows: 1
   :widths: 27 33 14 26

   * - Property (task)
     - Meaning
     - Engine
     - Simulation twin
   * - ``read_after_posted`` (order)
     - No read starts ahead of an older posted write (FP or LP), in either output half.
     - abc bmc3
     - ``nk_egress_x16_formal_chk.a_order_kept``
   * - ``completion_after_posted`` (order)
     - The same for a forwarded completion or a completion of the bridge.
     - as above
     - ``a_order_kept``
   * - ``local_write_after_forwarded`` (order)
     - A write of the bridge does not start ahead of an older forwarded posted write.
     - as above
     - ``a_order_kept``
   * - ``local_completion_after_forwarded`` (order)
     - A completion of the bridge does not start ahead of an older forwarded completion.
     - as above
     - ``a_order_kept``
   * - ``queue_order`` (order)
     - Two TLPs of one queue leave in ingress order, the low half's before the high half's.
     - as above
     - ``a_order_kept``
   * - ``watched_whole`` (order)
     - A watched TLP starts once, from the queue it entered, with the charge its Length
       needs (none for a read, one for a completion of the bridge with data), and leaves as
       many halves as the queue stored, back to back, with eop and its nullify on the last.
       No marked half leaves outside it.
     - as above
     - ``a_watched_whole``
   * - ``halves_back_to_back`` (order)
     - On TX a TLP's halves follow each other with no idle half, in the order low, high,
       next low. A half outside a TLP is idle, and nullify comes only with an eop.
     - as above
     - ``a_halves_back_to_back``
   * - ``one_read_per_beat`` (order)
     - No two reads start in one beat.
     - as above
     - ``a_one_read_per_beat``
   * - ``header_credit`` (credit)
     - A beat starts no more TLPs of a type than the header credits the arbiter saw, so two
       only with credit for two.
     - abc bmc3
     - ``a_header_credit``
   * - ``data_credit`` (credit)
     - The data credits of all TLPs of a type that start in one beat, together, are within
       those held at the grant, unless the type is infinite.
     - as above
     - ``a_data_credit``
   * - ``charge_named`` (credit)
     - The charges of the beat on ``nk_tx_if`` (``charge``, ``charge_data``) are the count
       and the sum of the TLPs that start in it, which TX framing takes off its counts.
     - as above
     - ``a_charge_named``

The permissions of the rules are covers, in the task ``reach_h`` (H TX): a posted write that
passes a waiting read and one that passes a waiting completion, two FP TLPs and two FC
TLPs starting in one beat, an FP and an FC TLP in one beat, a two-half write that entered
in the high half and starts in the low half, a read from the high half leaving after a write
from the low half of the same beat, a write of the bridge leaving after an older forwarded
write, a beat in which two FP TLPs are whole and ready but the header credit covers one
(``cover_header_for_one``) or the data credits cover the first and not both
(``cover_data_for_one``), FP holding more than its six-entry output buffer with a completion
waiting behind a posted write (``cover_fp_beyond_buffer``), and a forwarded write dropped by
the flush followed by a younger completion of the bridge.

Three deliberate test bugs, each applied to a copy of the RTL and run once with this
harness, show that the bounded tasks can fail:

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 40 30 30

   * - Change in the copy
     - Task
     - Result
   * - NP heads eligible without their stamps (``eligible[Q_NP]`` ignores ``np_reached``)
     - ``order_h``
     - ``read_after_posted`` failed at step 3
   * - A read entered from the high half stamped with the FP count before the beat, so
       not behind a write from the low half of the same beat
     - ``order_h``
     - ``read_after_posted`` failed at step 3: a write in the low half and a read in the
       high half of step 1, no posted credit, and the read sent at step 3
   * - The arbiter's check for a second TLP of one type reads the header credit for one
       (``hdr_ok[t][0]`` in place of ``hdr_ok[t][1]``)
     - ``credit_h``
     - ``header_credit`` failed at step 3

The proofs are bounded. The unit's internal state, the stamp tables and the half queues'
pointers and buffers, is not constrained by any invariant here, so k-induction starts from
unreachable states, and the harness reads no internal signal to state one. Each task
therefore runs a bounded check from reset, with the depth stated in Results. Two
reductions keep the bounded runs within time, and both leave them exact:

* ``bound_rams.tcl`` shrinks every RAM of more than 24 words to 24 words. A queue's pointers
  start at zero at reset and a bank takes one write per cycle, so a run of fewer than 24
  cycles never reaches a word at 24 or above. Every task must stay below that depth.
* Only the header bits that mark a TLP are driven, so the unused data bits of the RAMs,
  the output buffers and the TX register are removed after flattening (``splitcells``,
  ``simplemap`` of the flip-flops and ``opt_clean -purge``), and the RAMs are mapped to
  flip-flops so that their unused columns go too.

Input TLPs have at most two halves here (the harness parameter ``MAX_HALVES``), which keeps
a TLP that starts in the high half and ends in the next beat's low half, and a TLP whose
Length allows fewer halves than arrive. At three halves the ordering task took 78 seconds
at step 5, against 19 seconds at two.

Reachability
------------

Each harness also has cover statements, run as a ``reach`` task, to show that the
assumptions leave the interesting cases possible:

* Tracker: a release, a quarantined tag returning to the free list and all tags taken,
  and at two lanes (``reach_x16`` and ``reach_progress_x16``) the cases listed in Two
  completion lanes.
* Bin map: an allocation into the stash, a free taken, a free dropped with its bin still
  flagged, one dropped with only a visit open (``reach_open``), one dropped because its bin
  was freed one cycle earlier, a parked lookup, an allocation for guest 1 beside a bin of
  guest 0, an empty pool (``reach_pool``), a full pool with bins of both guests
  (``reach_full``), and that pool while guest 0 drains and a write of guest 1 waits for a
  bin (``reach_wait``).
* Epochs: a cut with a write in flight, a completed drain, a refused cut, both guests'
  drains done in one cycle, a cut of guest 1 alone while a write of guest 0 is in flight,
  guest 1 done while guest 0 is not draining, and a drain of guest 0 held only by a write
  of guest 1 decoded before the cut.
* Cut timer: a periodic fire and a fire right after a load.
* Attribution: a descriptor, and a descriptor whose parity differs from the current one.
* Egress queues with two lanes: see Egress ordering with two lanes. All twelve covers
  are reached by step 5, within the depth of both bounded tasks.
* Egress queues: a read and a forwarded completion sent behind older posted writes, a
  posted write passing a waiting read, a trimmed write sent with nullify, a watched
  completion flushed and a write sent from a full FP, and in ``reach_ram``, at a room of
  four beats, a write sent from a full FP and a grant while a beat is read back from the
  RAM.

The steps at which each task's covers were reached are in Results.

Results
-------

The table gives the result, the wall time and the CPU time of each task in the last full
run of ``make formal`` on the present design, with two jobs (``FORMAL_JOBS=2``) on a
machine shared with other work. It gave 172 results and no failure. 139 properties were
proved, 1 was bounded at its stated depth (the timeout progress at 52 cycles) and 32 cover
statements were reached. The tasks took 1,733 seconds of CPU in all, and the whole run took
19 minutes 51 seconds, timed around ``make`` because the runner prints the wall time of
each task only. A task's wall time is above its CPU time where it waited for a core. The
counts sum the properties that each task reported, supporting invariants included.
``egress.progress_step`` reports the induction step, which is not counted as a result of
its own. For a cover task the depth column gives the steps at which its covers were
reached, and in parentheses the depth its ``.sby`` file allows.

The non-posted tracker's rows come from a later run of its file alone, ``make formal
FORMAL_SBY=formal/np_tracker/nk_np_tracker.sby FORMAL_JOBS=2``, after its harness gained
two lanes, and are not in the counts above. That run gave 46 results and no failure: 33
properties proved, 2 bounded at depth 52 and 11 cover statements reached. Its tasks took
667 seconds of CPU, and the run took 608 seconds, timed around ``make``.

The full ``make formal`` of a ``.ci/run`` on a clean clone of the integrated RTL, with
both two-lane harnesses and four jobs, gave 235 results and no failure: 159 properties
proved, 24 bounded at their stated depths (the timeout progress at 52 cycles at one and at
two lanes, and the 22 properties of the two-lane egress proof at 6 and 8 cycles) and 52
cover statements reached, in 2,130 seconds of CPU.

.. list-table::
   :header-rows: 1
   :widths: 28 24 14 16 9 9

   * - Task
     - Engine
     - Depth
     - Result
     - Wall (s)
     - CPU (s)
   * - ``np_tracker.match``
     - abc pdr
     - full
     - 6 proved
     - 14
     - 6
   * - ``np_tracker.ownership``
     - smtbmc bitwuzla, k-induction
     - full (k = 2)
     - 6 proved
     - 238
     - 121
   * - ``np_tracker.quiet``
     - abc pdr
     - full
     - 1 proved
     - 30
     - 14
   * - ``np_tracker.progress``
     - abc bmc3
     - 52 cycles
     - 1 bounded
     - 122
     - 66
   * - ``np_tracker.reach``
     - smtbmc bitwuzla
     - steps 20 to 33 (of 34)
     - 3 reached
     - 112
     - 55
   * - ``np_tracker.match_x16``
     - abc pdr
     - full
     - 8 proved
     - 23
     - 10
   * - ``np_tracker.lanes_x16``
     - smtbmc bitwuzla, k-induction
     - full (k = 5)
     - 3 proved
     - 8
     - 4
   * - ``np_tracker.ownership_x16``
     - smtbmc bitwuzla, k-induction
     - full (k = 2)
     - 8 proved
     - 335
     - 217
   * - ``np_tracker.quiet_x16``
     - abc pdr
     - full
     - 1 proved
     - 19
     - 9
   * - ``np_tracker.progress_x16``
     - abc bmc3
     - 52 cycles
     - 1 bounded
     - 140
     - 83
   * - ``np_tracker.reach_x16``
     - smtbmc bitwuzla
     - steps 20 to 23 (of 24)
     - 6 reached
     - 33
     - 16
   * - ``np_tracker.reach_progress_x16``
     - smtbmc bitwuzla
     - steps 21 and 30 (of 52)
     - 2 reached
     - 84
     - 65
   * - ``binmap.ownership``
     - smtbmc bitwuzla, k-induction
     - full (k = 2)
     - 16 proved
     - 82
     - 53
   * - ``binmap.reach``
     - smtbmc bitwuzla
     - steps 13 to 17 (of 24)
     - 6 reached
     - 144
     - 105
   * - ``binmap.reach_open``
     - smtbmc bitwuzla
     - step 15 (of 24)
     - 1 reached
     - 30
     - 25
   * - ``binmap.reach_pool``
     - smtbmc bitwuzla
     - step 21 (of 24)
     - 1 reached
     - 174
     - 118
   * - ``binmap.reach_full``
     - smtbmc bitwuzla
     - step 22 (of 28)
     - 1 reached
     - 173
     - 116
   * - ``binmap.reach_wait``
     - smtbmc bitwuzla
     - step 23 (of 32)
     - 1 reached
     - 264
     - 203
   * - ``epoch.accounting``
     - abc pdr
     - full
     - 12 proved (6 per guest)
     - 6
     - 5
   * - ``epoch.reach``
     - smtbmc yices
     - steps 1 to 15 (of 24)
     - 7 reached
     - 3
     - 2
   * - ``xlat.attribution``
     - smtbmc bitwuzla, k-induction
     - full (k = 3)
     - 9 proved
     - 18
     - 13
   * - ``xlat.reach``
     - smtbmc bitwuzla
     - step 8 (of 12)
     - 2 reached
     - 49
     - 35
   * - ``cut_timer.exact``
     - smtbmc bitwuzla, k-induction
     - full (k = 2)
     - 4 proved
     - 2
     - 1
   * - ``cut_timer.reach``
     - smtbmc yices
     - step 2 (of 8)
     - 2 reached
     - 1
     - 1
   * - ``egress.queue_np``
     - abc pdr
     - full
     - 3 proved
     - 26
     - 17
   * - ``egress.queue_fp``, ``queue_lp``, ``queue_fc``, ``queue_lc``
     - smtbmc bitwuzla, k-induction
     - full (k = 4)
     - 5 proved each
     - 14 to 27 each
     - 11 to 16 each
   * - ``egress.queue_fp_ram``, ``queue_fc_ram``, ``queue_lp_ram``
     - smtbmc bitwuzla, k-induction
     - full (k = 6)
     - 5 proved each
     - 30 to 63 each
     - 33 to 42 each
   * - ``egress.arbiter``
     - smtbmc bitwuzla, k-induction
     - full (k = 4)
     - 3 proved
     - 10
     - 8
   * - ``egress.arbiter_wait``
     - smtbmc bitwuzla, k-induction
     - full (k = 14)
     - 3 proved
     - 102
     - 82
   * - ``egress.order_lp``, ``order_np``, ``order_fc``, ``order_lc``
     - smtbmc bitwuzla, k-induction
     - full (k = 4)
     - 3 proved each
     - 21 to 28 each
     - 16 to 18 each
   * - ``egress.c_queue_lp``
     - smtbmc bitwuzla, k-induction
     - full (k = 4)
     - 5 proved
     - 13
     - 11
   * - ``egress.c_arbiter``
     - smtbmc bitwuzla, k-induction
     - full (k = 4)
     - 3 proved
     - 14
     - 11
   * - ``egress.c_arbiter_wait``
     - smtbmc bitwuzla, k-induction
     - full (k = 14)
     - 3 proved
     - 123
     - 116
   * - ``egress.c_order_lp``, ``c_order_np``, ``c_order_fc``, ``c_order_lc``
     - smtbmc bitwuzla, k-induction
     - full (k = 4)
     - 3 proved each
     - 18 to 27 each
     - 15 to 17 each
   * - ``egress.reach``
     - smtbmc bitwuzla
     - steps 3 and 4 (of 16)
     - 6 reached
     - 23
     - 16
   * - ``egress.reach_ram``
     - smtbmc bitwuzla
     - steps 5 and 6 (of 12)
     - 2 reached
     - 29
     - 19
   * - ``egress.progress``
     - abc bmc3 (base case)
     - 21 cycles
     - 6 proved with the step
     - 81
     - 65
   * - ``egress.progress_step``
     - smtbmc bitwuzla, induction step only
     - k = 18
     - step proved
     - 56
     - 48
   * - ``egress_x16.order_h``, ``order_c``
     - abc bmc3
     - 6 cycles
     - 8 bounded each
     - 102, 82
     - 112, 87
   * - ``egress_x16.credit_h``, ``credit_c``
     - abc bmc3
     - 8 cycles
     - 3 bounded each
     - 122, 105
     - 116, 91
   * - ``egress_x16.reach_h``
     - smtbmc bitwuzla
     - steps 3 to 5 (of 8)
     - 12 reached
     - 217
     - 222

The bin map, tracker and egress tasks, the two-lane egress ones included, have a limit of
600 seconds in their ``.sby`` files, the non-posted tracker's 1,800, the others 120 or 300,
and ``FORMAL_TIMEOUT`` (900 seconds) bounds each run from outside. The non-posted tracker's
limit is above the others because ``ownership_x16`` took 519 seconds of wall time (207
seconds of CPU) in a run beside heavy work on the same machine.

The ``egress_x16`` rows come from a separate run of the runner on
``formal/egress_x16/nk_egress_x16.sby`` alone, with two jobs, on the x16 egress queue
before it became one unit with the default build's. It gave 34 results and no failure: 22
properties bounded and 12 covers reached, in 629 seconds of CPU and 7 minutes of wall
time. Each task spends 50 to 80 seconds of it reading and reducing the design and writing
the model for its engine. At four jobs the five tasks add about three minutes to ``make
formal``.

Simulation twins
----------------

Twins that the RTL's bound checkers do not already hold are in ``formal/sim``, each bound
to its unit, and the bin map's to the tracker core:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - File list
     - Checkers
   * - ``formal/sim/formal_chk.f``
     - ``nk_np_tracker_formal_chk.sv``, ``nk_xlat_formal_chk.sv`` and
       ``nk_egress_q_formal_chk.sv``, for the one-lane builds
   * - ``formal/sim/formal_chk_trk.f``
     - ``nk_binmap_formal_chk.sv``, ``nk_epoch_formal_chk.sv`` and
       ``nk_cut_timer_formal_chk.sv``, for builds with the tracker
   * - ``formal/sim/formal_chk_x16.f``
     - ``nk_np_tracker_formal_chk.sv`` and ``nk_egress_x16_formal_chk.sv``, for the x16
       builds

The bin map and epoch checkers also hold cover statements (``c_pool_full_two_guests``,
``c_pool_full_drain_wait`` and ``c_drain_held_by_barrier``), the twins of the two-guest
covers. The simulator does not report cover statements, so a run shows only that they
compile and that the assertions beside them hold.

The twin of the timeout bound counts, for each live tag, the cycles without a completion
half in either lane, a take or a write to the tracker's registers, and fails when the count
passes the bound computed from the current settings.

The non-posted tracker's twin follows the build's lanes. Its two-lane assertions
(``a_release_once``, ``a_high_continues_advance``, ``a_high_unexpected_after_release`` and
``a_expiry_between_beats``) sit in a ``g_two_lanes`` block and take the high half's header
fields at ingress, three cycles before the match stage, as the harness does. In a copy in
which each of them fails whenever its case occurs (for ``a_release_once``, any two
releases in one beat), ``a_high_continues_advance`` failed in ``top/x16_dr32_equal`` and
``np_tracker/x16_same_tag``, ``a_high_unexpected_after_release`` in ``top/x16_dr34``,
``np_tracker/x16_dr34`` and ``np_tracker/x16_same_tag``, ``a_expiry_between_beats`` in
``top/x16_dr34`` and ``np_tracker/x16_dr34``, and ``a_release_once`` in
``np_tracker/x16_same_tag``. So none of them holds vacuously in those tests.

The Makefile adds ``formal/sim/formal_chk.f`` to the checkers of the one-lane builds,
``formal/sim/formal_chk_trk.f`` to those of the builds with the tracker and
``formal/sim/formal_chk_x16.f`` to those of the x16 builds, so every top-level test of
``make test`` runs with the twins bound. The non-posted tracker's unit testbench lists the
twin in its own file list, so every test of ``np_tracker`` runs with it, at one lane and at
two.

The egress twin keeps a record of every TLP in each queue (its header, the beats stored
with the same trim model, and the FP, LP and FC entries up to its own entry cycle) and
checks each TLP that leaves against the oldest record of its queue. A second checker in the
same file, ``nk_egress_q_stamps_chk``, checks the stamp bound and the head rule of the
supporting invariants on every stamp table entry that waits. Both assertions fired in
the egress queue bench's random test (``+test=random``) when changed in a copy (the bound
one short, the head rule inverted), so neither holds vacuously.

The twin of the two-lane egress proof, ``nk_egress_x16_formal_chk``, is bound to the unit
named by ``NK_EGRESS_X16_UNIT`` and, like its harness, reads only the unit's ports. It has
the framing, per-beat read and credit properties as they are in the proof, with the same
registered view of the credits at the grant. For order it keeps a record of every TLP that
enters each queue instead of two watched ones: its header, the halves the trim keeps, its
charge and nullify, and the number of FP, LP and FC TLPs that entered before it by the
same rule of ingress order. A TLP that starts on TX is matched by its credit type and its
header against the oldest record of each queue of that type. It must be found there
(``a_order_kept``), every FP, LP or FC TLP it must not pass must have started before it
(``a_order_kept``), and its halves, charge, eop and nullify must match the record
(``a_watched_whole``). The flush drops TLPs that TX never shows, and only some of the drops
are reported, so the records stop at the first cycle in which the side or its peer is
contained, until the next reset. After that only the framing and credit assertions check.
``a_order_kept`` fired in the x16 top-level test ``x16_two_starts`` when changed in a copy
to fail on every TLP that starts in the high half, so it is evaluated there. In copies that
allowed one data credit less than held, or one TLP where the header credit covered two,
``a_data_credit`` fired in the queue bench's ``x16_credit_one`` and ``a_header_credit`` in
its ``x16_two_starts``, so both are reached at their limits.

With ``formal/sim/formal_chk_x16.f`` added to the checkers of both x16 builds, these
top-level tests passed with the twin bound: ``x16_order``, ``x16_order_notrk``, the eight
``x16_order_*`` cases, ``x16_two_starts``, ``x16_two_starts_notrk``, the five
``x16_random_traffic*`` tests, ``x16_np_random``, ``x16_credit_one``,
``x16_credit_one_notrk``, ``x16_contain_half``, ``x16_guest_contain``, ``x16_latency``,
``x16_latency_notrk``, ``x16_link_half``, ``x16_link_half_notrk``, ``x16_dr32_adjacent``,
``x16_dr32_equal``, ``x16_dr33``, ``x16_dr34``, ``x16_read_bw`` and ``x16_reset_link_h``.
``x16_reset_link_c`` and ``x16_random_guest_park`` failed with the testbench's own messages
(a timeout completion passing a forwarded completion of its request, and no full pool),
and fail with the same messages without the twin. No assertion of the twin fired in them.
All 27 ``x16_*`` tests of the egress queue bench (``dv/unit/egress_q``) passed with the
twin bound, run by hand with the x16 build's parameter, because ``make formal-twins`` takes
no parameter overrides.

``make formal-twins`` runs these unit tests, under the names it prints, of which
``np_tracker/random`` is ``random_a``'s seed: ``np_tracker/expiry``, ``np_tracker/quarantine``,
``np_tracker/random`` (these three with the twin from the testbench's own list),
``xlat/track``, ``xlat/random``, ``binmap/smoke``, ``binmap/same_region``, ``binmap/rate``,
``tracker/timer``, ``tracker/random``, ``egress_q/stamps``, ``egress_q/length_mismatch``,
``egress_q/containment``, ``egress_q/random_a`` and ``egress_q/random_c`` with the matching
checkers added. The
tracker unit testbench uses a stand-in core, so there only the epoch and cut timer twins
are bound.

Known failures and open points
------------------------------

The proofs read internal signals of the units by hierarchical name. A rename in the RTL
stops the harness from elaborating, and ``make formal`` then fails rather than passing.

``formal/known_failures.txt`` lists no property. The last one listed failed on the design
until LP's completion count was fixed:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Property (task)
     - Stimulus
     - Expected
     - Observed
   * - ``beats_whole`` (queue_lp_ram)
     - H TX, LP room of four beats. Earlier records fill the output buffer, so both beats of
       a two-beat record TLP go into the RAM. Its last beat is written in cycle 8, the
       TLP counts as complete in cycle 9 and is granted at once.
     - Its second beat follows the first on TX in the next cycle (the beats of one TLP go
       in consecutive cycles, Nikko-NTB interface specification, Beat format).
     - The second beat is read from the RAM in cycle 9 and reaches the output buffer in
       cycle 11, so TX idles in cycle 11 inside the TLP (counterexample at step 11).

The LP queue counted a TLP complete when its last beat was written (``done_count``), but
that beat is at the head of the buffer only two cycles later when it went through the RAM.
A gap also lengthens the TLP on the port by a cycle, which the bound of ``request_served``
does not allow for. LP now counts such a TLP a cycle later (``stored_done``), so in this
case it is granted in cycle 10 and its beats leave in cycles 10 and 11. With that,
``queue_lp_ram`` proves the LP queue in full at four beats. The unit test ``egress_q/lp_gap``
replays the case in simulation at full size, and the checker ``a_lp_beats_in_time`` asserts
there that a granted LP TLP has its next beat at the head in every cycle.

Open points, each found while writing the proofs and not yet closed:

- The timeout progress proof assumes that no request takes a tag once completions have
  stopped. The expiry pick is round-robin, so a bound exists with takes going on, but
  neither ``abc bmc3`` (depth 46 of 52) nor ``abc pdr`` (frame 21 after 30 minutes)
  decided it with takes left free (see Non-posted tracker). That bound is checked in
  simulation only.
- At two completion lanes, no cover shows all 16 tags taken, because the search did not
  reach step 33 in ten minutes. The two-lane ownership properties are proved in full, so
  none of them depends on it.
- The progress proof is bounded at 52 cycles, at one lane and at two, and covers up to six
  live tags, as stated above.
- The epoch harness models the ingress pipeline and the core. The attribution proof shows
  that the model's timing matches RX framing and translation, but the core side (every
  descriptor is set or discarded exactly once, one of each per cycle at most) is an
  assumption. In simulation, ``nk_trk_core_chk`` checks that a descriptor leaves the core
  with exactly one page set or discard.
- The bin map and epoch proofs run at two guests, where the shipped builds have eight.
  Their properties are proved in full at that size, and the bin map's covers reach a full
  pool of both guests (see Bin map). Nothing is proved about a third guest.
- The epoch harness has no bins, so it has no cover of a full pool. The bin map harness
  has the pool, but its guest state (draining, old parity, old pending) is free rather
  than driven by epoch control.
- No top-level test of those run with the probe copy of the twins (see Bin map) has a
  write of one guest waiting in a full pool that holds bins of both guests while the other
  guest drains. ``guest_parked`` and ``guest_handover`` reach the wait only in a pool of
  one guest's bins, so the twin ``c_pool_full_drain_wait`` was not hit in those runs.
- ``cover_pool_full_drain_wait`` reaches the waiting write in a full pool of both guests,
  but no cover follows it on to a bin that guest 0's drain frees, and in its trace the
  tracker enable is low in the cover's cycle (see Bin map).
- The attribution proof gives every guest the one parity, so it cannot show that a write
  takes its own guest's bit of the snapshot, and it checks ``pipe_busy`` of guest 0 only.
  The epoch harness now sets ``pipe_busy`` of every guest for every posted write, as
  translation does, but that translation does so for guests other than 0, each at its own
  bit, is checked only by the twins in ``nk_xlat_formal_chk``, in simulation.
- The egress ordering tasks and the arbiter tasks run at a room of two beats, so the RAM
  behind each output buffer is never written there. Only the FP, FC and LP queues are
  proved at four beats, through the RAM (see Egress ordering).
- The egress progress proof runs at a room of two beats per RAM queue, with the stamp
  tables cut out, and assumes that credits and tags come back within four cycles and that
  nothing is contained (see Egress ordering).
- The harness follows two header bits of each TLP. Payloads, dword counts, nullify and the
  tag a read carries are checked by the unit testbench, not by the proofs.
- The two-lane egress proof is bounded: the ordering task at 6 cycles and the credit task
  at 8, from reset (see Results). The ordering task did not finish its seventh cycle in
  four minutes on ``abc bmc3`` nor in seven on ``smtbmc yices``, and k-induction was not
  tried, because the harness states no invariant on the unit's internal state. One-off runs
  of ``order_h`` with fewer properties went further on ``abc bmc3``: the five ordering
  properties alone passed at depth 7 (about four minutes for the seventh cycle), and
  ``halves_back_to_back`` and ``one_read_per_beat`` alone at depth 10 (185 seconds of
  solving). ``make formal`` keeps the depths of Results. Within the bound, FP takes more than its
  six-entry output buffer, so halves go into the banks, but no TLP is read back from a bank
  onto TX. That path is checked in simulation only, by the twin and the queue bench.
- The two-lane harness gives input TLPs at most two halves. Longer TLPs, in particular one
  whose first four halves decide a start (the rule of ``half_q_start``), are not reached.
- For an older TLP in LP, FC or LC, whose drops by the flush are not reported, the
  two-lane ordering properties stop once the side or its peer has been contained after it
  entered, and the twin stops its records at the first containment. Order across a
  containment is therefore checked only for older FP and NP TLPs, in the proof.
- The two-lane harness takes a forwarded TLP as entered after a write of the bridge of the
  same cycle, and a TLP of the bridge after the forwarded TLPs of its cycle, as the one-lane
  harness does. The specification does not order TLPs of one cycle from different sources.
- The twin ``nk_np_tracker_formal_chk.a_live_tag_timeout_bound`` leaves out the cycles in
  which the expiry candidate is held back for room, as the specification's bound and the
  progress property do.
