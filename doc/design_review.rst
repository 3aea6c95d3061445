Design review
=============

The architecture plan was reviewed before any RTL was written, and a second review of the
plan followed. Each review worked concrete cases through the plan and reported only faults
that it could show with a failing case. The table keeps every finding, what was changed and
which test or run covers it. Findings DR1 to DR13 come from the first review and DR14 to DR18
from the second. DR6b is a second case of DR6 that a seed sweep of the bin map's unit tests
found in the RTL, DR19 was found by reasoning about the RTL and DR20 by a formal proof of
the egress queues. Tests are named as
``suite/test`` and run under ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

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
       nullify and its descriptor is discarded.
     - top/link_down_cut, rx_frame/link, egress_q/link_down
   * - DR2
     - Link down and up with host-bound FP entries queued. Credits are advertised in full
       again and the old entries return theirs as they leave, so FP and the descriptor
       queue overflow.
     - high
     - Link down keeps buffer occupancy. At link up only free space is advertised.
     - top/link_flap_full, rx_frame/link
   * - DR3
     - A tag expires and is reused at once. The first read's completion arrives one cycle
       after the timeout and is taken as the answer to the new read.
     - high
     - A tag retired without its last byte is quarantined for one more timeout period.
     - np_tracker/tmo_boundary, np_tracker/quarantine, top/np_timeout
   * - DR4
     - RAMs are not reset, so stale sub-table valid bits and bitmap words give false hits
       and report unwritten pages after power-up or a reset in mid-traffic.
     - high
     - The tracker writes every sub-table row invalid and every bitmap word zero after each
       global reset, before its first descriptor.
     - binmap/init_reset, top/tracker_reset
   * - DR5
     - A completion with a short payload releases its tag at the header and is then
       nullified, so the requester gets neither data nor a timeout.
     - medium
     - The header only reads, checks and marks the tag busy. Advance and release are
       committed at a good last beat.
     - np_tracker/short_long, top/np_faults
   * - DR6
     - A late write brings the drain back to a bin it already asked to free. Both requests
       find the flags clear and the bin is handed to two regions.
     - high
     - A free request carries bin, key and slot and frees only if the slot still maps the
       key to the bin and both flags are clear.
     - binmap/double_visit, the tracker pipeline model under make model
   * - DR6b
     - A late write brings the drain back to a bin it has already sent a free request for.
       The stale request reaches T2 after the second read has cleared the flag but before
       the clear of the read page lands, so it finds both flags clear and frees the bin
       with the page set. The page is later lost or reported under the next region's key.
     - high
     - The bitmap store keeps a visit bit per bin from a drain read until the clear of
       what it read is done, and a free request is also dropped while its bin has a visit
       open.
     - binmap/stale_free_visit, binmap/small_soak_seed1006, the tracker pipeline model
       under make model
   * - DR7
     - A chassis data write followed by a doorbell ring. The doorbell is written before the
       data reaches FP, so a host read sees the doorbell before the data.
     - high
     - Register accesses are applied in the cycle a posted write from the same port enters
       FP.
     - top/doorbell_order
   * - DR8
     - A parked lookup squashes younger lookups whose descriptors had already left the
       queue and returned their credits, so the queue needs more room than the credits
       allow.
     - medium
     - The descriptor queue's read pointer is speculative. A descriptor leaves, and its
       credit returns, only when it passes T2 unsquashed.
     - binmap/pool_full, binmap/park_squash, top/tracker_pool
   * - DR9
     - Host max payload 256 and chassis 512. A legal 512-byte chassis write cannot be
       forwarded.
     - medium
     - No splitting, because that needs a payload shifter in both TX paths. Equal settings
       are required, a mismatch is reported as a configuration error, and oversize TLPs are
       dropped and logged.
     - top/mps_mismatch
   * - DR10
     - A 512-byte completion takes nine beats, so 90% of the 512-bit interface cannot be
       reached.
     - high
     - Port bandwidth is the x8 link rate, 59.1 bytes per cycle, and the target 53.2 bytes
       of read data per cycle.
     - top/read_bw, np_tracker/throughput
   * - DR11
     - Records for 200 dense bins take about 316 host TX beats per cut. With cuts every
       2,000 cycles no design reaches 97% of the untracked build.
     - medium
     - The measurement condition is a cut every 16,384 cycles.
     - top/tracked_tput, top/tracked_tput_notrk
   * - DR12
     - Translation cycle 4 held a segment index select, a 32-way select and a 32-bit add,
       about 2.0 ns.
     - low
     - The segment lookup has its own stage.
     - make synth, which times the full design (its result is in the README)
   * - DR13
     - The host LP queue must hold whole record TLPs, and the tracker entry RAM is written by
       an allocation and a completion update in one cycle.
     - low
     - LP data RAM on the host TX port. The tracker keeps split-read progress in RAMs of its
       own that only completion updates write, with a flag per tag that says whether the
       progress or the entry is current, so an allocation and an update never share a write
       port. This replaced an allocation write buffer, which made reads wait for a tag while
       updates came in every cycle.
     - np_tracker/b2b, np_tracker/wbuf_hold, np_tracker/update_stream, egress_q/lp_merge
   * - DR14
     - The ring fills while epoch N drains and sets the sticky overflow. A write of N+1 is
       then discarded at once, software clears the sticky status, and N+1's record shows no
       overflow although a page is missing.
     - high
     - Overflow is also kept per epoch parity, reported in that epoch's completion record
       and cleared only by writing it.
     - top/tracker_epoch_overflow, tracker/ring_overflow
   * - DR15
     - Link down contains a side and only software can leave containment, but everything
       from a contained side is dropped, its own register write included. With both links
       down the bridge is dead until a global reset.
     - high
     - A contained side's register BAR accesses are still served while its link is up.
     - top/contain_release
   * - DR16
     - A nullified TLP's credits are never returned by the controller and never restored by
       the bridge, so the TX port runs out of credit for good.
     - high
     - The controller returns no credits for a nullified TLP and TX framing restores the
       ones it charged.
     - egress_q/nullify, top/nullify_restore
   * - DR17
     - A read from the chassis waits for a tag when the chassis link drops. It stays queued,
       and after recovery its completion answers a new read that reused its tag.
     - high
     - Containment discards the contained side's requests waiting in the opposite NP queue
       and in its local request queue, and cannot be left before that is done.
     - top/queued_read
   * - DR18
     - Records name window offsets. A window remapped within an epoch makes one record
       cover pages of two translated bases.
     - high
     - The region and page come from the translated host address, and the window number
       stays in the key.
     - top/tracker_remap, top/tracker_window
   * - DR19
     - A completer sends a bad or unexpected completion in every cycle while reads toward it
       are due. The tracker's one error output carries the drop reports, each expiry waits
       for a cycle in which it has room, and no read is answered while the stream lasts, so
       the specification's timeout bound does not hold.
     - high
     - Timeouts report to the error block on an input of their own, apart from the
       completion checks, and an expiry waits only for room in the timeout request queue.
       No report is dropped, so the error counters see every one.
     - np_tracker/err_flood, top/err_flood
   * - DR20
     - H TX with LP's output buffer full of earlier records, so both beats of a two-beat
       record go into LP's RAM. The TLP counted as complete in the cycle after its last beat
       was written and was granted at once, but that beat reached the head of the buffer a
       cycle too late, so TX idled inside the TLP.
     - high
     - LP counts a TLP complete a cycle later when its last beat went into the RAM, so it is
       granted only when every beat can follow in the next cycle. A last beat that goes
       straight into the buffer still counts at once.
     - egress_q/lp_gap, formal egress.queue_lp_ram (``beats_whole``)
