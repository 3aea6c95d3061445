Nikko-NTB tracker core
======================

The tracker core turns each tracked write's descriptor into one page bit in a bin's bitmap.
It finds the bin of the write's key {guest, window, region} in the bin map, or allocates
one, sets the bit, and keeps a non-empty flag for every bin half. The drain reads bin halves
back, clears exactly the bits it read, and asks the core to free bins whose halves are both
empty. ``nk_trk_core`` sits in ``nk_tracker`` and talks to control and the drain through
``nk_trk_if``. The drain itself is described in the tracker control notes, section Drain.

All guests share the 256 bins. A bin belongs to one guest while it is allocated, its owner,
which is the guest of its key. Its two halves are indexed by that guest's parity, which is
the parity the descriptor carries. So a region written by guests 0 and 1 takes two bins, and
a bin freed by one guest can next hold pages of another.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Job
   * - ``nk_trk_core``
     - joins the parts below, runs the initialization sweep
   * - ``nk_desc_fifo``
     - 32 descriptors per lane in flops, with a committed and a speculative read pointer
   * - ``nk_binmap``
     - issue, stages T0 to T3, parking, the four sub-tables, the reverse table
   * - ``nk_binmap_hash``
     - the four H3 hashes of a key (constant table)
   * - ``nk_binmap_stash``
     - eight fully associative entries in flops
   * - ``nk_binmap_freelist``
     - a FIFO of free bin numbers, holding every bin after reset
   * - ``nk_bitmap``
     - 16 bitmap banks, the flags, the bin owners, the open drain visits, the drain read
       pipeline and the clear stage

Every size is a parameter with the package's value as default (``GUESTS``, ``NUM_BINS``,
``NUM_SUBTABLES``, ``SUBTABLE_DEPTH``, ``STASH_ENTRIES``, ``DESC_FIFO_DEPTH``), so the core
can be built at two guests, eight bins and two sub-tables for proofs. ``LANES`` (1, or 2 in
the x16 build) sets the descriptor lanes of ``desc`` and multiplies the FIFO depth. At smaller sizes the bin and slot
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
     - four H3 hashes of the 49-bit key, one 7-bit row per sub-table (a free request uses
       the row of its slot in every sub-table)
   * - T1
     - read the four sub-tables at those rows, compare the key with the eight stash entries
   * - T2
     - forwarding, key compares, decision (hit, allocate, park, discard, take or drop a
       free), free list pop, non-empty flag set, owner set on an allocation
   * - T3
     - write the sub-table row or stash entry and the reverse entry, write the page bit,
       push a freed bin and clear its owner, report the outcome
   * - T4
     - (T3's map write, kept one more cycle for forwarding)

A sub-table row holds a valid bit, the key and the bin (58 bits, so still one 64-bit word).
The reverse table holds the key and slot of each bin (59 bits). All five are
``nk_ram_1r1w``. The key has ``TRK_KEY_W`` (49) bits: the guest in bits [48:46] above the
descriptor's window and region (``KEY_W``, 46 bits).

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
(bit 0 of the key is bit 0 of each value). The guest bits [48:46] were picked by hand so that
the eight guests of one window and region land on eight different rows in every sub-table: in
each sub-table the three guest columns are linearly independent. Each sub-table's seven rows
are linearly independent, and so are all 28, also when the guest bits are left out. Each
sub-table also has full rank over the low seven region bits, so 128 aligned regions of one
window take 128 different rows in every sub-table. The unit testbench checks these claims by
Gaussian elimination before every test and fails if one does not hold.

Release 1.0's rows had rank six over those bits in sub-tables 0 to 2, so a run of
consecutive regions reached only 64 rows there. With one guest holding 217 consecutive
regions, another guest's run of new regions found all four rows taken, filled the stash and
parked with 15 bins free (design review DR31). One bit in one row of each of those three
sub-tables was flipped (row bit 3 of sub-table 0, row bit 4 of sub-table 1 and row bit 2 of
sub-table 2), which keeps every other claim and the XOR depth of every row. Keys of one guest that share their rows in every sub-table differ by a vector
of the 18-dimensional null space over the window and region bits (the testbench makes such
keys this way).

.. list-table::
   :header-rows: 1
   :widths: 8 23 23 23 23

   * - Row bit
     - Sub-table 0
     - Sub-table 1
     - Sub-table 2
     - Sub-table 3
   * - 0
     - ``1_6A5B_3C91_D7E4``
     - ``0_DA7F_C2E5_3B90``
     - ``1_A5D8_41F3_6A9C``
     - ``1_FD3C_8F61_4A27``
   * - 1
     - ``0_DF08_6B2D_94C3``
     - ``1_B359_0E8C_D74A``
     - ``0_5B2E_976A_C035``
     - ``1_4A86_D3B9_72E4``
   * - 2
     - ``1_BC7E_A015_6F29``
     - ``1_4CE6_9B41_A58F``
     - ``0_FA60_C5D9_1EA7``
     - ``0_AE5A_0B7C_E819``
   * - 3
     - ``0_4B93_F4C6_2E35``
     - ``1_EF1B_D673_08C4``
     - ``1_4E9D_3A27_F458``
     - ``1_9395_E64F_03BA``
   * - 4
     - ``1_ED61_58B7_A3F0``
     - ``0_5690_2AFD_E57B``
     - ``0_B1F5_6C08_B2AD``
     - ``1_34E1_7A28_D6C5``
   * - 5
     - ``0_95CA_E932_0D8B``
     - ``1_38A4_E15C_97D2``
     - ``1_DC4B_F093_5D6E``
     - ``0_CF70_29D5_B84E``
   * - 6
     - ``1_3E24_7D9F_C156``
     - ``0_8753_B8A6_4CE1``
     - ``1_2687_1E4A_C9F3``
     - ``0_6B0F_C4E3_6571``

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
forwarding source needs one extra 49-bit compare with T2's key. A stash hit takes its bin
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
     - allocate: pop the bin, set the flag and the owner, write slot, reverse entry and
       page bit at T3
   * - neither, sticky overflow of the lookup's guest set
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

A waiting lookup is discarded when tracking is disabled, when the sticky overflow of its
guest is set, or when it has been parked for more than ``stall_limit`` cycles
(``stall_limit`` of zero means no limit). A waiting lookup reaches the limit's discard
``stall_limit + 2`` cycles after its ``park_start``. A replay that passes the limit is
discarded at T2 if it still cannot allocate. Every discard reports the guest and parity of
the discarded write on ``discard_guest`` and ``discard_parity``. The guest and parity of a
parked lookup are kept in registers at the park, so the waiting discards need no read of the
FIFO.

Two descriptors per cycle
~~~~~~~~~~~~~~~~~~~~~~~~~

In the x16 build ``desc`` has two lanes, and the FIFO holds ``2 * DESC_FIFO_DEPTH`` (64)
entries, one per P header credit of the x16 build. Lane 0 goes in at the write pointer and
lane 1 behind it, or at the write pointer when lane 0 is idle, so the FIFO keeps ingress
order. Only the write side is doubled. Issue, commit and rewind still move one entry per
cycle, the speculative pointer and the count of lookups in flight work as before, and
``desc_left`` still pulses at most once per cycle. A replay after a park rewinds to the
oldest entry whichever lane wrote it.

The bin map keeps one lookup per cycle. A tracked write of 64 bytes or more takes two
halves or more, so such writes never start more than once per beat. One-half tracked
writes at two per beat fill the FIFO, which holds back P header credits, and then run at
one per cycle. A second lookup lane would double the sub-table reads, the stash compare and
the allocation for writes of 48 bytes or less, which no target needs.

The count and write pointer after two pushes are picked from sums of the registers (count
plus one and plus two, pointer plus one and plus two), so the second push adds a select
and no carry chain behind the push strobes. The flops of an entry take their write enable
from either lane's pointer compare.

Hold discard
~~~~~~~~~~~~

With several guests the pool can be full of bins that another guest fills in its current
epoch, and no drain frees them until that guest is cut. A parked lookup then blocks the
FIFO, and a draining guest whose old-parity write sits behind it never completes (design
review DR23). So a waiting lookup is also discarded when all of these hold:

* nothing has woken it;
* some draining guest has an old-parity write pending (``old_pending``);
* no bin is a drain candidate, that is no bin has a draining owner and the flag of the
  owner's old parity set;
* the drain is idle (``drain_idle``), so it holds no read, record, clear or free decision
  and has no free request waiting or in the bin map;
* no free request is in T0 to T3.

The discard takes overflow for the lookup's own guest and parity, whatever guest is
draining, and does not wait for the stall limit or depend on the sticky overflow. The next
descriptor can park and be discarded in the same way. The candidate test is an OR over all
256 bins of a mux by owner, so it is registered, and after a cut it can miss a new
candidate for one cycle. We therefore require the condition in two cycles in a row and take
the discard from a register, which puts it three cycles after the condition first holds.
Once the condition holds it stays true until a cut, because nothing else can free a bin, so
the delay only moves the discard later. With guest 0 alone it never fires: every bin then
holds only the closing epoch's pages, which the drain visits and frees.

For example, guest 1 holds all 256 bins in its current epoch and guest 0 writes a new
region, whose lookup parks. Software cuts guest 0, so the parked write is guest 0's old
epoch and its pending count is one. Guest 0 owns no bin, the drain is idle, and three cycles
later the write is discarded with overflow for guest 0's old parity. Guest 0 then completes.

Bitmap store
------------

Each parity has eight banks of ``nk_ram_1r1w_mask``, 256 entries of 64 bits, one bank per
64-bit word of the 512-bit bin bitmap. Page p of a bin is bit ``p % 64`` of word
``p / 64``. A page set at T3 is one masked write with no read. The flags are 512 flops,
exported on ``nonempty``. T2 sets a flag in the cycle it decides, so the flag is set before
the page's ``bit_set`` is reported, which carries the write's guest on ``bit_set_guest``.

The owners are 256 registers of three bits, exported on ``owner``. T2 writes the owner of
the bin it allocates, from the same decode of the bin number as the flag, and T3 clears the
owner of a bin it pushes back on the free list. A bin pushed at T3 is not on the list that
T2 pops in the same cycle, so the two writes never meet. The owner is valid while the bin is
allocated and reads 0 while it is free.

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

With guests, one guest's current parity can be another draining guest's old parity, and a
bank is shared by every bin of a parity. A guest that writes one bitmap word every cycle
would then starve the clear forever, and with it the whole drain (design review DR21). So the
first cycle in which a clear gives way makes a bubble: in the next cycle the bin map issues
no lookup, also no replay, while a free request may still go. One bubble is made per clear.
The bubble reaches T3 four cycles later, and the lookups issued before it can still win the
bank, so a clear gives way for at most five cycles in a row and is done at most seven cycles
after it was taken. The checker ``nk_bitmap_chk`` asserts that bound and one bubble per
clear, and the drain's result credits only pause reads while a clear waits (see the tracker
control notes, section Drain).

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
   * - ``ovf_sticky[g]`` high
     - a lookup of guest ``g`` that cannot allocate is discarded at T2 instead of parking,
       and a waiting parked lookup of ``g`` is discarded
   * - ``stall_limit`` nonzero
     - a lookup parked for more than that many cycles is discarded, as above
   * - ``draining``, ``old_parity``, ``old_pending``, ``drain_idle``
     - per guest: draining, its old parity, and a nonzero pending count of that parity;
       and the drain's ``idle``. Only the hold discard reads them

Bits at and above ``GUESTS`` of the guest vectors are ignored.

Timing
------

The decision at T2 with forwarding was the critical path of release 1.0. The guest adds
three bits to each of the three 49-bit key compares (RAM row, T3, T4), which widens the
last AND stage of each compare by one input and keeps its depth. The sticky overflow of
the lookup's guest is an eight-to-one mux of flops by ``t2_key``'s guest bits, in parallel
with the compares, and joins the decision at the same late AND as the 1.0 bit. The waiting
discards take the parked guest from a register, not from the FIFO read.

The owner write is the flag set's decode of the T2 bin, one more AND per bin, and the owner
clear at T3 decodes the T3 bin from a register. The bubble comes from a register and gates
``lookup_ready`` like the parked state. The hold discard's candidate test, a mux by owner of
the draining and old-parity bits and an OR over 256 bins, goes into a register, and the rest
of the condition is a few gates before the two registers of the two-cycle rule, so nothing
of it reaches the issue logic within the cycle.

Assertions
----------

The checkers are ``nk_desc_fifo_chk``, ``nk_binmap_chk``, ``nk_bitmap_chk`` and
``nk_trk_core_chk``. ``nk_binmap_chk`` keeps a shadow of every slot and bin, written at
T3.

* The FIFO is never pushed when full, so it never holds more than the credits allow, and it
  never commits, issues or rewinds past its contents. With two lanes the second push of a
  cycle must also fit. A shadow queue takes each cycle's pushes lane 0 first, its size
  must equal the FIFO count, and every issue must read the shadow entry that follows the
  lookups in flight, so two pushes per cycle keep ingress order through parks and replays.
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
* Owners: ``nk_trk_core_chk`` keeps the guest of every allocated bin's key and asserts
  that each allocated bin has that owner and each free bin none (``a_owner``,
  ``a_owner_free``), and that a hit finds a bin of its own guest. ``nk_binmap_chk`` asserts
  that T2 never allocates the bin that T3 frees, that no lookup issues in a bubble and that
  a hold discard discards the waiting lookup. ``nk_bitmap_chk`` asserts that a clear gives
  way for at most five cycles in a row, with one bubble per clear.

Verification
------------

The unit testbench is in ``dv/unit/binmap``. It holds the core twice, at the package's
sizes and at the small sizes of the proofs, and ``+small`` selects the second. Its reference
model is written from the rules above: a map from key to bin and slot, with its own copy of
the hash table, the free list in order, and the pages of every bin half, written and
recorded per guest and parity. A descriptor source drives ``desc`` under the 32 credits,
with each guest's parity. A behavioural drain cuts the guests' epochs, alone or together,
reads the flagged bins of the draining guests' old parities, lowest guest first, clears
exactly what it read, and sends free requests without waiting for their answers, sometimes
twice or long after (stale). It drives the guest state and its own idle state to the core.
The scoreboard checks, in every cycle:

* each outcome against the oldest descriptor (guest, parity, hit or allocation, discard
  only when disabled, under its guest's sticky overflow, past the stall limit or under the
  hold condition, and then only if it could not allocate);
* the owner of every allocated bin;
* that a parked lookup under the hold condition is discarded within 12 cycles, and that a
  clear is done within seven cycles of being taken;
* each read's words, key and slot against the model, including the zeroed bank, and the
  flag two cycles after the read;
* each free's answer against the model's map, the flags the core saw at T2 and the
  drain visits open then (from the cycle after the read up to the cycle of its
  ``clr_done``, or of its data if it found nothing);
* each park against the model (no bin or no slot for the head descriptor);
* at the end of each guest's drain, that the pages reported for the guest's epoch equal the
  pages written, unless a write of it was discarded, and that no bit of the old parity is
  left in the guest's bins;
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
   * - ``two_guests_region``
     - one window and region written by guests 0 and 1 in turn: two bins, one per guest,
       drained with cuts of each guest alone and of both
   * - ``guest_soak``, ``guest_soak8``, ``small_guest_soak``
     - two guests (eight in ``guest_soak8``, the small build in ``small_guest_soak``)
       sharing a pool too small for them, random cuts of single guests, late writes, stale
       frees; bins pass between guests with equal and with different parities, and the test
       fails unless both happen
   * - ``clear_bubble``
     - guest 1 writes one bitmap word every cycle in the parity that guest 0 drains, so
       guest 0's clears lose the bank; each must be done within seven cycles of being
       taken, and the test fails unless some clear lost four or more cycles (DR21)
   * - ``hold_discard``, ``small_hold_discard``
     - guest 1 holds every bin; a new region of guest 0 parks and guest 0 is cut, then a
       lookup of guest 1 parks in front of a write of guest 0 that is cut: every parked
       lookup is discarded, one and then two (DR23)
   * - ``region_runs``
     - guest 0 holds regions 0 to 216 of window 1 while guest 2 takes 39 consecutive
       regions of window 3, then eight guests take runs of 32 regions at random windows and
       bases; no lookup may park (DR31)

All 36 tests of the suite passed when the suite was run alone with ``make test TESTS=...``
after the DR31 hash change, and ``rate`` measured one lookup per cycle
(``binmap_lookup_rate`` 1.000). In ``guest_soak`` the longest clear took seven cycles from
being taken to ``clr_done``, the bound, and bins passed between the guests 926 times with
equal parities and 1,061 times with different ones.

The bench takes ``X16_EN`` and derives ``LANES``. A test line that names the x16 build after
its seed runs the core with two descriptor lanes, and the environment then offers up to one
descriptor per lane and cycle within the 64 credits, planned ones first, lane 0 older.
These tests run in that build:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``x16_smoke``, ``x16_pool_full``, ``x16_park_squash``, ``x16_soak300``,
       ``x16_guest_soak8``, ``x16_hold_discard``, ``x16_stall_limit``
     - the tests of those names with two descriptors per cycle. ``x16_pool_full`` and
       ``x16_park_squash`` fail unless some cycle pushed a descriptor in each lane and
       some cycle took every credit, so the FIFO fills with parks and replays
   * - ``x16_small_soak``, ``x16_small_random_init``
     - the small build with 16 FIFO entries, also from a random start state
   * - ``x16_init_reset``
     - reset in mid-traffic with two lanes, and a descriptor in the first cycle after
       reset
   * - ``x16_rate``
     - hits offered at two per cycle, with ``binmap_lookup_rate`` held at one per cycle
   * - ``x16_small_writes``
     - one-half writes over 200 regions at two per cycle with a cut every 16,384 cycles.
       ``binmap_small_write_rate`` gives the lookups per cycle from the first descriptor out
       to the last, against 0.97

In ``make test`` the x16 tests gave one lookup per cycle in ``x16_rate`` and 0.998 in
``x16_small_writes``. In ``x16_soak300`` 1,319 cycles pushed two descriptors while 1,676
lookups parked.

The proof harness in ``formal/binmap`` builds the core at two guests, eight bins, two
sub-tables of four rows and a two-entry stash, with any descriptor of either guest and any
guest state. Besides the 1.0 properties it proves ``bin_one_owner``: the owner of every
bin held by a slot is the guest of the slot's key, the owner of the bin that T3 allocates
is the guest of T3's key, and a bin on the free list has none. With ``key_owns_one_bin``
this gives one bin per key and one owner per bin. Both are proved by k-induction (k = 2),
so without a depth bound, and the cover tasks reach two guests owning bins at once (step
14) and an empty free list (step 21) within their 24 cycles. Their simulation twins are
``nk_binmap_formal_chk.a_key_owns_one_bin`` and ``a_bin_one_owner``, and the checker
``nk_trk_core_chk.a_owner``.

The directed tests ``twins``, ``same_region``, ``double_visit``, ``read_collision``,
``clear_meets_set``, ``wake_same_cycle``, ``pool_full`` and ``park_squash`` carry the
counterexamples of the pipeline model (see the tracker pipeline model notes).
