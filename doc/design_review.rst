Design review
=============

The architecture plan was reviewed before any RTL was written, and a second review of the
plan followed. The plan for tracking per guest was reviewed in the same way before its RTL.
Each review worked concrete cases through the plan and reported only faults that it could
show with a failing case. Findings DR1 to DR13 come from the first review, DR14 to DR18
from the second and DR21 to DR28 from the review of the per-guest plan. Six more were found
in the RTL: DR6b by a seed sweep of the bin map's unit tests, DR19 by reasoning about the
non-posted tracker, DR20 by a formal proof of the egress queues, DR29 by a test of the
PASID table, DR30 while specifying the log registers and DR31 by a top-level test of
parked writes. DR32 to DR34 come from the review of the x16 plan, and DR35 was found by a
top-level test of the x16 build.

The table keeps every finding, what was changed and the test or run that covers it. Tests
are named ``suite/test`` and run under ``make test`` (``make test TESTS='top/queued_read'``
runs one). Formal tasks are named ``folder.task`` and run under ``make formal``. Where a test
covers less than the case, the gap is stated in the row.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 27 30

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - DR1
     - Link down in the middle of a chassis write that is already cut through to the host.
       The host TX stalls mid-TLP or sends stale beats, and the tracker's pending count
       never falls, so every later cut is refused.
     - high
     - RX framing closes the TLP with a bad last beat in the same cycle, so it leaves with
       nullify and its descriptor is discarded. Containment by software takes effect on RX
       at a TLP boundary.
     - ``make test``: top/link_down_cut (link drop at each beat of a 17-beat write already
       on H TX), top/cpl_link_down and top/cpl_link_down_host (link drop at each beat of a
       17-beat completion cut through to the requester's TX), top/cpl_link_down_held (the
       same with the completion held on H TX behind a write without credit),
       top/contain_beat_write, top/contain_beat_cpl and their host variants (a CONTAIN
       write applied at each beat of a 17-beat write or completion and in the cycle after
       it), top/tracked_link_cut (link drop at each beat of a tracked 1,024-byte write, with
       a register cut of its guest from one cycle before the drop to 20 after it, whose
       epoch must complete without the write's page), rx_frame/link (drop before each beat
       of a six-beat write), xlat/track (a tracked write with a bad last beat drops its
       pending count), egress_q/link_down. top/link_down_cut runs in the default build,
       top/tracked_link_cut in the two with the tracker and the other top-level tests in all
       three. Gap: each case has one long TLP in flight on an otherwise idle bridge, and the
       late outcome of a completion cut in its first three beats rests on the testbench's
       containment cycle for link down, which the specification does not give.
   * - DR2
     - Link down and up with host-bound FP entries queued. Credits are advertised in full
       again and the old entries return theirs as they leave, so FP and the descriptor
       queue overflow.
     - high
     - Link down keeps buffer occupancy. At link up only free space is advertised.
     - ``make test``: top/link_flap_full (full queues, host credits withheld, then
       saturating traffic), rx_frame/link (credit given at link up equals the free space)
   * - DR3
     - A tag expires and is reused at once. The first read's completion arrives one cycle
       after the timeout and is taken as the answer to the new read.
     - high
     - A tag retired without its last byte is quarantined for one more timeout period.
     - ``make test``: top/np_timeout (every tag live, a read waiting, the completion one
       cycle late), np_tracker/tmo_boundary, np_tracker/quarantine
   * - DR4
     - RAMs are not reset, so stale sub-table valid bits and bitmap words give false hits
       and report unwritten pages after power-up or a reset in mid-traffic.
     - high
     - The tracker writes every sub-table row invalid and every bitmap word zero after each
       global reset, before its first descriptor. The sweep takes 256 cycles, one bin a
       cycle, where the plan gave 128, and RX credits are withheld until it ends.
     - ``make test``: top/tracker_reset (random start state, global reset in traffic,
       tracked writes during the sweep), top/reset_sweep (random start state, a tracked
       write in the first cycle the credits allow), binmap/init_reset,
       binmap/random_init
   * - DR5
     - A completion with a short payload releases its tag at the header and is then
       nullified, so the requester gets neither data nor a timeout.
     - medium
     - The header only reads, checks and marks the tag busy. Advance and release are
       committed at a good last beat.
     - ``make test``: top/np_faults (short and long payloads, single and split),
       np_tracker/short_long
   * - DR6
     - A late write brings the drain back to a bin it already asked to free. Both requests
       find the flags clear and the bin is handed to two regions.
     - high
     - A free request carries bin, key and slot and frees only if the slot still maps the
       key to the bin and both flags are clear.
     - ``make test``: binmap/double_visit. ``make formal``: binmap.ownership
       (``key_owns_one_bin``, ``bin_owned_once``, ``bin_freed_once``). ``make model``: the
       tracker pipeline model.
   * - DR6b
     - A late write brings the drain back to a bin it has already sent a free request for.
       The stale request reaches T2 after the second read has cleared the flag but before
       the clear of the read page lands, so it finds both flags clear and frees the bin
       with the page set. The page is later lost or reported under the next region's key.
     - high
     - The bitmap store keeps a visit bit per bin from a drain read until the clear of
       what it read is done, and a free request is also dropped while its bin has a visit
       open.
     - ``make test``: binmap/stale_free_visit, binmap/small_stale_free_visit,
       binmap/small_soak_seed1006. ``make formal``: binmap.ownership
       (``bin_freed_idle``). ``make model``: the tracker pipeline model, which finds the
       case when the visit check is removed.
   * - DR7
     - A chassis data write followed by a doorbell ring. The doorbell is written before the
       data reaches FP, so a host read sees the doorbell before the data.
     - high
     - Register accesses are applied in the cycle a posted write from the same port enters
       FP.
     - ``make test``: top/doorbell_order
   * - DR8
     - A parked lookup squashes younger lookups whose descriptors had already left the
       queue and returned their credits, so the queue needs more room than the credits
       allow.
     - medium
     - The descriptor queue's read pointer is speculative. A descriptor leaves, and its
       credit returns, only when it passes T2 unsquashed.
     - ``make test``: top/tracker_pool (one-beat writes at full rate into a full pool),
       binmap/pool_full, binmap/park_squash, with the descriptor queue's overflow
       assertions bound
   * - DR9
     - Host max payload 256 and chassis 512. A legal 512-byte chassis write cannot be
       forwarded.
     - medium
     - No splitting, because that needs a payload shifter in both TX paths. Equal settings
       are required, a mismatch is reported as a configuration error, and oversize TLPs are
       dropped and logged.
     - ``make test``: top/mps_mismatch, top/mps_mismatch_notrk
   * - DR10
     - A 512-byte completion takes nine beats, so 90% of the 512-bit interface cannot be
       reached.
     - high
     - Port bandwidth is the x8 link rate, 59.1 bytes per cycle, and the target 53.2 bytes
       of read data per cycle.
     - ``make test``: top/read_bw, np_tracker/throughput
   * - DR11
     - Records for 200 dense bins take about 316 host TX beats per cut. With cuts every
       2,000 cycles no design reaches 97% of the untracked build.
     - medium
     - The measurement condition is a cut every 16,384 cycles.
     - ``make test``: top/tracked_tput, top/tracked_tput_notrk
   * - DR12
     - Translation cycle 4 held a segment index select, a 32-way select and a 32-bit add,
       about 2.0 ns.
     - low
     - The segment lookup has its own stage.
     - ``make synth``, which times the full design at the slow corner. The segment select
       into the translation's add (``st3_seg_sel`` to ``st4_sum_lo``) is not among the 200
       worst endpoints, whose last has 149.7 ps of slack, and the whole design meets the
       clock with 38.5 ps to spare.
   * - DR13
     - The host LP queue must hold whole record TLPs, and the tracker entry RAM is written by
       an allocation and a completion update in one cycle.
     - low
     - LP data RAM on the host TX port. The tracker keeps split-read progress in RAMs of its
       own that only completion updates write, with a flag per tag that says whether the
       progress or the entry is current, so an allocation and an update never share a write
       port. This replaced the plan's allocation write buffer, which made reads wait for a
       tag while updates came in every cycle.
     - ``make test``: np_tracker/b2b, np_tracker/wbuf_hold (named after the write buffer it
       was first written for), np_tracker/update_stream, egress_q/lp_merge,
       egress_q/lp_gap
   * - DR14
     - The ring fills while epoch N drains and sets the sticky overflow. A write of N+1 is
       then discarded at once, software clears the sticky status, and N+1's record shows no
       overflow although a page is missing.
     - high
     - Overflow is also kept per epoch parity, reported in that epoch's completion record
       and cleared only by writing it.
     - ``make test``: top/tracker_epoch_overflow, tracker/ring_overflow
   * - DR15
     - Link down contains a side and only software can leave containment, but everything
       from a contained side is dropped, its own register write included. With both links
       down the bridge is dead until a global reset.
     - high
     - A contained side's register BAR accesses are still served while its link is up.
     - ``make test``: top/contain_release
   * - DR16
     - A nullified TLP's credits are never returned by the controller and never restored by
       the bridge, so the TX port runs out of credit for good.
     - high
     - The controller returns no credits for a nullified TLP and TX framing restores the
       ones it charged.
     - ``make test``: top/nullify_restore, top/order_nullified_credit, egress_q/nullify
   * - DR17
     - A read from the chassis waits for a tag when the chassis link drops. It stays queued,
       and after recovery its completion answers a new read that reused its tag.
     - high
     - Containment discards the contained side's requests waiting in the opposite NP queue
       and in its local request queue, and cannot be left before that is done.
     - ``make test``: top/queued_read, top/contain_exit_queued
   * - DR18
     - Records name window offsets. A window remapped within an epoch makes one record
       cover pages of two translated bases.
     - high
     - The region and page come from the translated host address, and the window number
       stays in the key.
     - ``make test``: top/tracker_remap, top/tracker_window
   * - DR19
     - A completer sends a bad or unexpected completion in every cycle while reads toward it
       are due. The tracker's one error output carries the drop reports, each expiry waits
       for a cycle in which it has room, and no read is answered while the stream lasts, so
       the specification's timeout bound does not hold.
     - high
     - Timeouts report to the error block on an input of their own, apart from the
       completion checks, and an expiry waits only for room in the timeout request queue.
       No report is dropped, so the error counters see every one.
     - ``make test``: np_tracker/err_flood, top/err_flood, top/err_flood_notrk
   * - DR20
     - H TX with LP's output buffer full of earlier records, so both beats of a two-beat
       record go into LP's RAM. The TLP counted as complete in the cycle after its last beat
       was written and was granted at once, but that beat reached the head of the buffer a
       cycle too late, so TX idled inside the TLP.
     - high
     - LP counts a TLP complete a cycle later when its last beat went into the RAM, so it is
       granted only when every beat can follow in the next cycle. A last beat that goes
       straight into the buffer still counts at once.
     - ``make test``: egress_q/lp_gap. ``make formal``: egress.queue_lp_ram
       (``beats_whole``, proved by k-induction with four beats of room).
   * - DR21
     - Guest 1's current parity equals guest 2's old parity. Guest 1 writes one-beat entries
       back to back into pages of one bitmap word, so a page set hits one bank every cycle.
       Guest 2's drain clear of that bank always loses to the set, the drain's result
       credits run out and every guest's drain stops while the traffic lasts.
     - hang
     - A page set still wins a bank over a clear, but in the cycle after a clear first
       loses the bin map issues no lookup, so the bank is free when the clear retries. The
       two-guest pipeline model shows that a clear then waits at most five cycles.
     - ``make test``: top/guest_word_rate (guest 2's completion record and interrupt within
       1,500 cycles of its cut while guest 1 writes one word at full rate),
       binmap/clear_bubble. ``make model``: nk_trk_guest, and its copy without the bubble
       (``model/nk_trk_guest_faults.sh``) fails. ``make coverage``: the bin map checker's
       ``c_lookup_bubble`` (a lookup held back by the bubble), hit by top/guest_word_rate.
   * - DR22
     - Guests 0 and 1 are cut together. Guest 0's one sparse bin is read and its flag
       clears while its record still sits in the drain or the log writer, so guest 0
       completes and its producer index leaves the record out. A variant lets guest 0's
       waiting clear land after its next epoch of that parity set the page again.
     - data corruption
     - A guest also waits until none of its own drain work is in flight (bin reads, clears
       not landed, and records not yet in LP), counted per guest.
     - ``make test``: top/guest_sparse_dense (per-guest page sets compared),
       tracker/guests_basic. ``make model``: nk_trk_guest, and its copies without the
       in-flight count fail.
   * - DR23
     - Guest 1 holds all 256 bins with current-epoch data. Guest 0 is cut in the decode
       cycle of its write to a new region, so the write belongs to the closed epoch. It
       parks, guest 0's drain has nothing to free, and guest 0's completion and all chassis
       posted traffic wait until software cuts guest 1.
     - hang
     - When a draining guest has an old-parity write pending, the drain has nothing left to
       visit or free, and a lookup is parked, the parked lookup is discarded with overflow
       for its own guest and parity.
     - ``make test``: top/guest_late_park (guest 0 completes with the overflow flag within
       2,000 cycles of its cut, with no cut of guest 1), top/guest_late_park_freed (the same
       after five bins of an earlier epoch were freed), binmap/hold_discard,
       binmap/small_hold_discard. ``make model``: nk_trk_guest, and its copy without the
       discard deadlocks. ``make coverage``: the bin map checker's ``c_hold_discard`` (a
       hold discard with tracking on), hit by both top-level tests.
   * - DR24
     - The plan made guest 0's own enable the 1.0 TRK_CTRL bit, set at reset and cutting
       when cleared. 1.0 software would see tracking on before it enables it, an extra
       epoch when it disables tracking, and a refused disable during a drain.
     - wrong result
     - TRK_CTRL bit 0 keeps its 1.0 meaning as a master enable. The own enables sit in
       GUEST_EN, and only they cut when cleared or are refused during a drain.
     - ``make test``: every 1.0 tracker test unchanged, top/guest_enables,
       tracker/guests_enable.
   * - DR25
     - Records of a draining epoch wait in H TX's LP behind host-bound writes without
       credit when the host side is contained. The flush drops them, but overflow was
       declared only for the current parity, so the producer index and completion record
       made afterwards say no overflow and cover the dropped slots. Release 1.0 had this
       fault.
     - data corruption
     - Host containment declares overflow for the current parity and, while an epoch drains,
       for the old parity too.
     - ``make test``: top/contain_drain_ovf (software containment) and
       top/contain_drain_ovf_link (host link down), both of which failed on the RTL before
       the fix, and top/guest_contain and tracker/guests_contained with two guests.
   * - DR26
     - The per-guest plan said every 1.0 test keeps passing unchanged, but the ID register's
       minor version changes and guest banks take offsets that read 0 in 1.0.
     - minor
     - Those two kinds of change to a 1.0 test are allowed, and each is listed in the test
       plan.
     - The test plan's list of changed 1.0 tests: the ID register now reads minor version 1,
       so the expected ID in the register unit tests (regs/header, regs/reset and its random
       start variants, regs/access and regs/lreq) and in the top-level register map changed
       from 0x4E4B0100 to 0x4E4B0101. No 1.0 test reads an offset that 1.1 maps.
   * - DR27
     - With 22 bits of prefix state per queued TLP, an untagged write and a write tagged
       with PASID 0 look the same, so one of them leaves with the wrong prefix.
     - wrong result
     - FP and NP keep 23 bits per TLP, with a present bit, in widened RAM words.
     - ``make test``: top/prefix_pasid0 (untagged and PASID 0 writes and reads interleaved
       back to back, both directions, table disabled and enabled) and egress_q/prefix,
       egress_q/prefix_c.
   * - DR28
     - A Page Request Message is a legal message with a PASID prefix, but the plan made
       every message with a PASID prefix malformed and fatal, which can contain the
       chassis.
     - wrong result
     - A message with a PASID prefix is consumed and counted as in 1.0. A message with a
       prefix that is not a PASID prefix is an unsupported request.
     - ``make test``: top/prefix_table (messages with and without a PASID prefix, and with
       another prefix, from each side) and rx_frame/prefix.
   * - DR29
     - Found by a test of the PASID table, not by the review. A segment, requester-ID or
       PASID table write applied in cycle W was already used by a request whose first beat
       reached the RX pins before cycle W (four cycles early for the segment table, one for
       the other two), so a request sent just before the write could be translated with
       the new entry.
     - medium
     - Table writes pass through a four-stage line, and each table takes them from the
       stage that lines its lookup up with the window commit's boundary. Register reads
       still see a write from the next cycle.
     - ``make test``: top/prefix_boundary, top/rid_boundary, top/segment_boundary,
       xlat/pasid_edge, xlat/rid_boundary, xlat/pasid_boundary, xlat/segment_boundary and
       their builds without the segment table. All of them pass in the full ``make test`` of
       the release run (``.ci/run`` on a clean clone).
   * - DR30
     - Found while specifying the log registers, not by the review. RING_BASE is written
       during a drain of its guest. The log writer read the ring base, the completion record
       address and the producer index address live, and took the two halves of the ring base
       one cycle apart, so a record went to an address in neither ring (0x81_0000_0200 after
       a change from 0x80_0000_0000 to 0x81_0010_0000).
     - data corruption
     - The three addresses of a guest are held from its cut to the end of its drain, so the
       epoch's records, producer index and completion record use the values of its cut, and
       a new value applies to the epoch that the next cut closes.
     - ``make test``: tracker/ring_base_in_drain, top/meet_log_addresses and
       top/meet_log_addresses_late, all of which failed on the RTL before the fix.
   * - DR31
     - Found by a top-level test, not by the review. Guest 0 holds regions 0 to 216 of window
       1 and guest 2 writes a run of new regions in window 3. The hash rows reached only 64
       rows of sub-tables 0 and 1 for a run of regions, so guest 2's regions found all four
       rows taken, eight of them filled the stash and the next one parked with 15 bins free.
       Chassis posted traffic then waited until a cut freed a slot on its rows.
     - hang
     - One bit of one hash row is flipped in each of sub-tables 0, 1 and 2, so every
       sub-table has full rank over the low seven region bits, so 128 aligned regions of one
       window take 128 different rows in each. A key whose four rows and the stash are all
       taken still waits with bins free, as the specification now describes with the row
       hashes.
     - ``make test``: binmap/region_runs (the failing case's keys, then runs of 32 regions
       of eight guests, with no park allowed) and top/random_guest_park_2, both of which
       failed on the RTL before the fix.
   * - DR32
     - From the review of the x16 plan. 32-byte completions for tags 3 and 4 arrive in the
       low and high halves of one beat. Both need their tag entry read in one cycle, and two
       first completions of 48 bytes both advance their byte counts, but the entry RAM has
       one read and one write port. The second lane runs at half rate or is checked against
       a stale entry, so a good completion is dropped and its read ends by timeout.
     - target missed or wrong result
     - The fields written at allocation are kept in one 1R1W copy per completion lane,
       besides the copy that expiries read. The byte count and next lower address move to
       flops with two write and three read ports in the x16 build, because a live-value
       table would need six 256-entry banks.
     - ``make test``: top/x16_dr32_adjacent and top/x16_dr32_equal (256 completions of 32
       bytes released at two per beat to adjacent and to equal tags, with the two-starts
       target), np_tracker/x16_pairs and np_tracker/x16_same_tag. ``make formal``:
       np_tracker.match_x16 (``release_once``), np_tracker.lanes_x16
       (``high_continues_advance``), both proved. ``make coverage``: the x16 cover points of
       two completions of two tags and of one tag in one RX beat, and of the second checked
       against what the first left.
   * - DR33
     - From the review of the x16 plan. The plan queued a second register access of a beat in
       a FIFO. After 32 register writes at two per beat, the chassis writes scratchpad 0 in
       the low half and a flag to host memory in the high half. The scratchpad write takes
       effect in cycle 39 but the flag is on H TX in cycle 25, so a host read of the
       scratchpad in cycles 26 to 31 returns the old value.
     - wrong result
     - No FIFO. The register block applies both accesses of a beat from each BAR in cycle 7,
       up to four in a cycle, in the order host low, host high, chassis low, chassis high.
     - ``make test``: top/x16_dr33 (register writes at two per beat, then a scratchpad write
       and a flag write in one beat while the host polls the scratchpad), regs/x16_spad_ring
       and regs/x16_order. ``make coverage``: the x16 cover point of four register accesses
       applied in one cycle.
   * - DR34
     - From the review of the x16 plan. A completion in the low half carries the last byte of
       tag 9 and a second completion of tag 9 is in the high half. The plan called it late,
       but one beat later it would be unexpected, so the error type, its counter and the
       first-error log would depend on alignment.
     - minor
     - The high half finds the tag as the low half left it. A released tag is not live, so
       its completion is unexpected, and a tag quarantined by the low half makes it late.
     - ``make test``: top/x16_dr34 and np_tracker/x16_dr34 (both cases in one beat and one
       beat apart, with the same error type). ``make formal``: np_tracker.lanes_x16
       (``high_unexpected_after_release``), proved. ``make coverage``: the x16 cover points
       of a last byte or an error status followed by an unexpected completion of the tag,
       and of two late completions of a quarantined tag.
   * - DR35
     - Found by a top-level test of the x16 build. The plan's RAM table gives H TX's LP two
       banks of 128 halves, and the x16 egress queue was built with 64 TLPs and 256 halves,
       while the specification gives LP a room of 32 TLPs and 128 beats. Guest 1 is cut
       while H TX has no posted credit and the host is contained about 400 cycles later.
       With the larger LP every record write of the drain, the producer index and the
       completion record were already in LP, so the drain had ended and the flush dropped
       the completion record, where the specification's room keeps the drain running into
       the containment.
     - minor
     - LP on H TX keeps 32 TLPs and 128 halves in the x16 build, as the specification
       states. LP is not covered by credits, and the x16 drain target holds with it.
     - ``make test``: top/x16_guest_contain, and top/x16_drain and top/x16_drain_guests for
       the drain time.

Every test named above passed in the full ``make test`` of ``.ci/run`` on a clean clone of
the released RTL, and so did every formal task named above in its ``make formal``.
``make model`` was run on the same revision and found no error in its three models, and
``make synth`` and ``make pnr`` gave the figures of DR12 and the README on that RTL. DR32 to
DR35 came later and are covered by the runs of the x16 build named in the README.
