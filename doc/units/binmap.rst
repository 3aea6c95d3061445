Nikko-NTB tracker core
======================

The tracker core turns each tracked write's descriptor into one page bit in a bin's bitmap.
It finds the bin of the write's region key in the bin map, or allocates one, sets the bit,
and keeps a non-empty flag for every bin half. Tracker control (the drain) reads bin halves
back, clears exactly the bits it read, and asks the core to free bins whose halves are both
empty. ``nk_trk_core`` sits in ``nk_tracker`` and talks to control through ``nk_trk_if``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Job
   * - ``nk_trk_core``
     - joins the parts below, runs the initialization sweep
   * - ``nk_desc_fifo``
     - 32 descriptors in flops, with a committed and a speculative read pointer
   * - ``nk_binmap``
     - issue, stages T0 to T3, parking, the four sub-tables, the reverse table
   * - ``nk_binmap_hash``
     - the four H3 hashes of a key (constant table)
   * - ``nk_binmap_stash``
     - eight fully associative entries in flops
   * - ``nk_binmap_freelist``
     - a FIFO of free bin numbers, holding every bin after reset
   * - ``nk_bitmap``
     - 16 bitmap banks, the flags, the open drain visits, the drain read pipeline and the
       clear stage

Every size is a parameter with the package's value as default (``NUM_BINS``,
``NUM_SUBTABLES``, ``SUBTABLE_DEPTH``, ``STASH_ENTRIES``, ``DESC_FIFO_DEPTH``), so the core
can be built at eight bins and two sub-tables for proofs. At smaller sizes the bin and slot
fields use the low bits of the ``nk_trk_if`` fields.

Lookup pipeline
---------------

One operation enters the pipeline per cycle: a lookup of the descriptor at the FIFO's
speculative pointer, or a free request from the drain. When both are waiting they take
turns, so neither can starve the other. A descriptor written into the FIFO in cycle t is
issued in t + 1 at the earliest.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - issue
     - choose a lookup or a free request, read the FIFO at the speculative pointer
   * - T0
     - four H3 hashes of the 46-bit key, one 7-bit row per sub-table (a free request uses
       the row of its slot in every sub-table)
   * - T1
     - read the four sub-tables at those rows, compare the key with the eight stash entries
   * - T2
     - forwarding, key compares, decision (hit, allocate, park, discard, take or drop a
       free), free list pop, non-empty flag set
   * - T3
     - write the sub-table row or stash entry and the reverse entry, write the page bit,
       push a freed bin, report the outcome
   * - T4
     - (T3's map write, kept one more cycle for forwarding)

A sub-table row holds a valid bit, the key and the bin (55 bits). The reverse table holds
the key and slot of each bin (56 bits). All five are ``nk_ram_1r1w``.

Slots and allocation
~~~~~~~~~~~~~~~~~~~~

A slot is ``{stash, sub-table, row}`` in 10 bits. A stash slot has sub-table 0 and its
entry number in the row field. Control only stores slots and hands them back, so the
encoding is private to the core.

A key can live only in its four hashed rows or in the stash. An allocation takes the first
empty hashed row in sub-table order (0 to 3), else the lowest empty stash entry, and the bin
at the head of the free list. A freed bin goes to the tail. With the sweep done and no frees
yet, bins are handed out as 0, 1, 2 and so on.

Row bit b of sub-table t is the XOR of the key bits selected by row b of the matrix below
(bit 0 of the key is bit 0 of each value). Each sub-table's seven rows are linearly
independent, and so are all 28, so keys that share their rows in every sub-table differ by
a vector of the 18-dimensional null space (the testbench makes such keys this way).

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 18 18

   * - Row bit
     - Sub-table 0
     - Sub-table 1
     - Sub-table 2
     - Sub-table 3
   * - 0
     - ``2A5B_3C91_D7E4``
     - ``1A7F_C2E5_3B90``
     - ``25D8_41F3_6A9C``
     - ``3D3C_8F61_4A27``
   * - 1
     - ``1F08_6B2D_94C3``
     - ``3359_0E8C_D74A``
     - ``1B2E_976A_C035``
     - ``0A86_D3B9_72E4``
   * - 2
     - ``3C7E_A015_6F29``
     - ``0CE6_9B41_A58F``
     - ``3A60_C5D9_1EB7``
     - ``2E5A_0B7C_E819``
   * - 3
     - ``0B93_F4C6_2E75``
     - ``2F1B_D673_08C4``
     - ``0E9D_3A27_F458``
     - ``1395_E64F_03BA``
   * - 4
     - ``2D61_58B7_A3F0``
     - ``1690_2AFD_E53B``
     - ``31F5_6C08_B2AD``
     - ``34E1_7A28_D6C5``
   * - 5
     - ``15CA_E932_0D8B``
     - ``38A4_E15C_97D2``
     - ``1C4B_F093_5D6E``
     - ``0F70_29D5_B84E``
   * - 6
     - ``3E24_7D9F_C156``
     - ``0753_B8A6_4CE1``
     - ``2687_1E4A_C9F3``
     - ``2B0F_C4E3_6571``

Forwarding
~~~~~~~~~~

T1 reads the RAMs one cycle before T2 decides, and T3 writes one cycle after. So an older
operation's map write has not reached what a younger one read in two cases, and T2 takes
the slot from the older operation's write data instead:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Older operation
     - Why T1 missed its write
   * - in T3 now
     - the write lands at the end of this cycle
   * - in T4 now
     - the write landed in the cycle T1 read the row, and the RAM returned unknown data
       for that row

T3 wins over T4, being younger. The rule is the same for a key inserted (an allocation),
a key removed (a free), and a slot filled, and for stash entries, whose compare at T1 also
missed both writes. So a second write to a region right behind the first hits the bin the
first one allocated, and two new keys on the same rows never take one slot. Each
forwarding source needs one extra 46-bit compare with T2's key. A stash hit takes its bin
from the flops at T2, which hold T4's write already.

Decision
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case at T2
     - Outcome
   * - tracking disabled
     - discard
   * - key found
     - hit: set the flag of (bin, parity), write the page bit at T3
   * - not found, empty slot and free bin
     - allocate: pop the bin, set the flag, write slot, reverse entry and page bit at T3
   * - neither, sticky overflow set
     - discard
   * - neither, a replay whose stall limit has passed
     - discard
   * - neither
     - park
   * - free request
     - take the bin if its slot still maps its key to its bin, both flags of the bin are
       clear and no drain visit is open on it, else drop

A descriptor leaves the FIFO when its lookup hits, allocates or is discarded at T2.
``desc_left`` is asserted in the next cycle, together with exactly one of ``bit_set`` and
``discard``, so a descriptor written in cycle t of an idle pipeline leaves in t + 5. The
pipeline sustains one lookup per cycle when nothing parks and no free request is waiting.

Parking
~~~~~~~

A lookup that can neither hit nor allocate parks. It stays at the head of the FIFO, every
younger lookup in T0, T1 or being issued is squashed, and the speculative pointer goes back
to the head. Free requests are not squashed and keep flowing. The FIFO then fills and the
chassis runs out of posted header credits, which is how ingress stalls. Because no
descriptor has left, the FIFO never needs more room than the credits allow.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - none
     - lookups issue normally
   * - waiting
     - the parked lookup sits at the FIFO head and nothing issues from the FIFO until it
       is woken
   * - replaying
     - the woken lookup and the ones behind it are in the pipeline again

Any free request that frees a bin wakes the parked lookup, including one in T3 in the cycle
the lookup parks. A replay that still finds no bin or slot parks again, in the same
episode. ``park_start`` pulses once per episode, in the cycle after the first park, and
``parked`` is high from then until the parked descriptor leaves.

A waiting lookup is discarded when tracking is disabled, when the sticky overflow is set,
or when it has been parked for more than ``stall_limit`` cycles (``stall_limit`` of zero
means no limit). A waiting lookup reaches the limit's discard ``stall_limit + 2`` cycles
after its ``park_start``. A replay that passes the limit is discarded at T2 if it still
cannot allocate.

Bitmap store
------------

Each parity has eight banks of ``nk_ram_1r1w_mask``, 256 entries of 64 bits, one bank per
64-bit word of the 512-bit bin bitmap. Page p of a bin is bit ``p % 64`` of word
``p / 64``. A page set at T3 is one masked write with no read. The flags are 512 flops,
exported on ``nonempty``. T2 sets a flag in the cycle it decides, so the flag is set before
the page's ``bit_set`` is reported.

Drain read
~~~~~~~~~~

The drain may issue one read per cycle. ``rd_data_valid`` follows ``rd_valid`` three cycles
later, with the eight words, the key and the slot.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - t
     - ``rd_valid``, ``rd_bin``, ``rd_parity`` registered
   * - t + 1
     - bank and reverse-table reads; the flag of the bin half is cleared
   * - t + 2
     - RAM data
   * - t + 3
     - ``rd_data_valid`` with the registered data

The flag is not cleared if, in cycle t + 1, a lookup at T2 sets it (the set wins) or a
lookup at T3 writes a page of the same bin half. The page written at T3 in t + 1 is not in
the data. If it lands on a bank the read is reading, that bank's RAM data is unknown, so the
core returns the bank as zero. The flag stays set in both cases and the drain comes back
for the bit. The page set is registered and compared with the read in t + 2, beside the RAM
data, because the read bin in t + 1 drives the address of every bank macro and is too
heavily loaded to start a compare. Pages written at T3 in cycle t or earlier are in the data.

A bin must not be read again, in either parity, while a visit to it is open (see below),
and the drain reads only bins with a flag set. A read that returns any set bit must be
followed by a clear of exactly those bits. The checkers assert that a clear never writes
the bin half being read, and that a read never meets the allocation of its bin, which is
when the reverse entry is written.

Masked clear
~~~~~~~~~~~~

``clr_valid`` with ``clr_ready`` loads the clear stage with the bin, parity and the 512-bit
mask of the bits the drain read. In each following cycle the stage writes every bank with
mask bits left, zeros under the mask, except a bank on which a page set of the same parity
lands in that cycle: there the set is written and the clear waits. ``clr_done`` pulses in
the cycle after the last bank write, so a clear taken in cycle t is done in t + 2 unless it
waited. A clear with an all-zero mask is done in t + 2 as well. ``clr_ready`` is high when
the stage is empty or finishes in that cycle, and never depends on ``clr_valid``.

Drain visits
~~~~~~~~~~~~

The flag of a bin half falls two cycles after the read, but the pages that were read stay
set until their clear lands, which can be many cycles later when the log writer holds the
records. In between, the flags alone would let a free through. So ``nk_bitmap`` also keeps
one visit bit per bin (256 flops, ``visit_open``), which the bin map reads at T2 beside the
flags.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Visit bit of the bin
   * - ``rd_valid`` in cycle t
     - set from t + 1
   * - ``rd_data_valid`` with all eight words zero, in cycle t
     - clear from t + 1, since there is nothing to clear
   * - ``clr_done`` in cycle t
     - clear from t + 1
   * - a read and a close in one cycle
     - the read wins

The set is decoded from ``rd_bin`` directly, and the closes from registered decodes of the
read and clear bins, in the same two halves as the flags. Together with the flag, which is
still set in t + 1, a bin with pages read and not yet cleared is never freed. At T2
the visit bit is one more 256-to-1 select of ``t2_bin``, in parallel with the two flag
selects, so the decision path gets no deeper.

For example, the drain reads bin 5 (page 38 set) in cycle t and its record waits for the
log writer, so the clear lands only in t + 20. A free request for bin 5 left over from the
previous visit reaches T2 in t + 10, when both flags are clear. The visit bit is set, so the
request is dropped. The drain sends a new request after its clear, and that one frees the
bin.

Free requests
~~~~~~~~~~~~~

A free request taken in cycle t is at T2 in t + 3, where it reads the flags and the visit
bits, and ``free_done`` with ``free_taken`` follows in t + 4. Requests are answered in
order. Control need not wait for the answer, and a request for a bin that has been freed
already, moved on to another key or visited again is dropped (design review DR6 and DR6b).
No bin is lost by a drop: the visit that blocked it ends with a clear, after which the drain
sends a request of its own.

Initialization
--------------

After every reset the core writes every sub-table row invalid and every bitmap word zero,
all RAMs in parallel, one address per cycle. The sweep takes 256 cycles, the depth of the
bitmap banks, rather than the 128 rows of a sub-table. ``init_done`` rises in the 257th cycle
after reset. Until then nothing issues from the FIFO, ``free_ready`` and ``clr_ready`` are
low, and descriptors that arrive wait in the FIFO. Stash valid bits, flags, the free list
(reset to all bins in order), the pointers and all pipeline valid bits are reset flops. The
reverse table is not swept, because it is read only for bins with a flag set, which have
been allocated since the reset.

Settings
--------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Input
     - Effect
   * - ``enable`` low
     - every lookup is discarded at T2 and a waiting parked lookup is discarded, so
       credits keep flowing and control's pending counts go down by ``discard``
   * - ``ovf_sticky`` high
     - a lookup that cannot allocate is discarded at T2 instead of parking, and a waiting
       parked lookup is discarded
   * - ``stall_limit`` nonzero
     - a lookup parked for more than that many cycles is discarded, as above

Assertions
----------

The checkers are ``nk_desc_fifo_chk``, ``nk_binmap_chk``, ``nk_bitmap_chk`` and
``nk_trk_core_chk``. ``nk_binmap_chk`` keeps a shadow of every slot and bin, written at
T3.

* The FIFO is never pushed when full, so it never holds more than the credits allow, and it
  never commits, issues or rewinds past its contents.
* An allocated key is not in any of its other slots, goes into one of its hashed rows or
  the stash, into an empty slot, with a bin that no slot owns and that is not on the free
  list. A freed slot held the key and bin of the request. The free list never hands out a
  bin that is not free. A T2 lookup matches at most one slot.
* One operation per issue, one outcome per T2 operation, no issue during the sweep, a
  rewind exactly when a lookup parks, and ``park_start`` only at the start of an episode.
* A page is set only in a half whose flag is set. Read data comes three cycles after the
  read. A clear never writes the address being read. No bitmap access during the sweep.
* ``desc_left`` comes with exactly one of ``bit_set`` and ``discard``. ``free_*`` and
  ``clr_*`` hold until taken, and every ``free_done`` and ``clr_done`` has a request.
* ``nk_trk_core_chk`` keeps its own visit bits from the ports (read, data of an empty
  read, ``clr_done`` of the clears in order) and asserts that a freed bin had both flags
  clear and no visit open in its T2 cycle (``a_free_idle_bin``), that read data follows
  three cycles after the read and that ``free_done`` follows four cycles after the
  request is taken.

Verification
------------

The unit testbench is in ``dv/unit/binmap``. It holds the core twice, at the package's
sizes and at the small sizes of the proofs, and ``+small`` selects the second. Its reference
model is written from the rules above: a map from key to bin and slot, with its own copy of the hash table, the free list in
order, and the pages of every bin half. A descriptor source drives ``desc`` under the 32
credits. A behavioural drain cuts epochs, reads flagged bins of the old parity, clears
exactly what it read, and sends free requests without waiting for their answers, sometimes
twice or long after (stale). The scoreboard checks, in every cycle:

* each outcome against the oldest descriptor (parity, hit or allocation, discard only when
  disabled, under sticky overflow or past the stall limit, and then only if it could not
  allocate);
* each read's words, key and slot against the model, including the zeroed bank, and the
  flag two cycles after the read;
* each free's answer against the model's map, the flags the core saw at T2 and the
  drain visits open then (from the cycle after the read up to the cycle of its
  ``clr_done``, or of its data if it found nothing);
* each park against the model (no bin or no slot for the head descriptor);
* at the end of each drain, that the pages reported for the epoch equal the pages written,
  and that no bit of the old parity is left;
* that no control output is ever unknown after reset.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Case
   * - ``smoke``
     - eight keys, one epoch
   * - ``rate``
     - hits at full rate; prints ``binmap_lookup_rate`` (one lookup per cycle)
   * - ``same_region``
     - back-to-back writes to one region, and to two regions in turn
   * - ``twins``
     - six new keys on the same rows, 0 to 3 cycles apart: four rows and two stash entries
   * - ``slot_full``
     - thirteen keys on the same rows: the last parks with bins free until a slot empties
   * - ``pool_full``
     - 300 keys at full rate with one-beat descriptors, the drain freeing bins (DR8)
   * - ``double_visit``
     - late writes after each cut, duplicate and stale free requests (DR6)
   * - ``cut_alloc``
     - a new key's parity changes in the cycle after its allocation
   * - ``stall_limit``
     - pool full without a drain: six new keys are each discarded after the limit
   * - ``sticky_ovf``
     - pool full under sticky overflow: discards at once, no parking
   * - ``disabled``
     - tracking disabled: every descriptor is taken and discarded
   * - ``init_reset``
     - reset in mid-traffic, a descriptor in the first cycle after reset, sweep length (DR4)
   * - ``read_collision``
     - drain reads from before T2 to after the RAM write of a page in the same bin half
   * - ``clear_meets_set``
     - clears meeting page sets on the same bank
   * - ``wake_same_cycle``
     - a lookup parks in the cycle a free releases a bin, and on either side of it
   * - ``park_squash``
     - a parked lookup with twenty hits behind it, which leave in order
   * - ``soak200``, ``soak300``
     - random soak over 200 and 300 keys with cuts, late writes and stale frees
   * - ``random_init``, ``random_init_b``
     - ``soak200`` and ``pool_full`` from a random start state of every flop and RAM
   * - ``small_soak``, ``small_random_init``
     - the small build (8 bins, two sub-tables of four rows, two stash entries, eight FIFO
       entries) under a 12-key soak, also from a random start state
   * - ``small_twins``
     - the small build with twelve keys on two sets of rows, parking for slots with bins
       free
   * - ``small_stall_limit``, ``small_init_reset``
     - those tests on the small build
   * - ``small_soak_seed1006``
     - ``small_soak`` on the seed that found DR6b
   * - ``stale_free_visit``, ``small_stale_free_visit``
     - a stale free of a bin reaches T2 at each of ten cycles from a second read of the bin
       onwards, so both flag-only and visit-only drops and the first take after the clear
       are hit (DR6b)

``make test`` ran all 28 tests of the suite with no failure, and ``rate`` measured one
lookup per cycle (``binmap_lookup_rate`` 1.000).

The directed tests ``twins``, ``same_region``, ``double_visit``, ``read_collision``,
``clear_meets_set``, ``wake_same_cycle``, ``pool_full`` and ``park_squash`` carry the
counterexamples of the pipeline model (see the tracker pipeline model notes).
