// Dirty-page tracker as software sees it: per guest the epochs, cuts and the pages that each
// epoch must report, and the cycle timer and enables that the guests share

typedef enum int {
  VERDICT_NONE,
  VERDICT_REQUIRED,
  VERDICT_EXCLUDED,
  VERDICT_OPEN
} nk_contain_verdict_e;

class nk_epoch_log;
  int unsigned number;
  int unsigned guest;
  bit closed;
  bit completed;
  longint cut_edge = -1;
  bit [63:0] cut_time;
  // earliest cycle of a refused cut that may have been the one that opened this epoch
  longint cut_earliest = -1;
  nk_expect writes[$];
  bit overflow_possible;
  bit overflow_certain;
  // regions that took a bin in this epoch, as window and translated region
  bit regions[bit [45:0]];
  bit [31:0] producer_at_cut;
  bit [31:0] consumer_at_cut;
  // ring, producer index and completion record addresses taken at the cut
  bit [63:0] ring_base;
  bit [63:0] pidx_addr;
  bit [63:0] crec_addr;

  // what the bridge reported
  bit [511:0] reported[bit [45:0]];
  bit seen_record;
  bit seen_pidx;
  bit seen_crec;
  bit seen_msix;
  bit declared_overflow;
  longint first_lp_time = -1;
  longint crec_time = -1;
  // the record's place on H TX, which an x16 beat can share with the epoch interrupt
  longint crec_order = -1;
  longint msix_time = -1;
  int unsigned record_slots;
  // its log writes were dropped by a containment flush of the host
  bit lost_in_flush;
  // entry edge of a host containment that began while the epoch drained
  longint host_contained = -1;
  bit possible_before_contain;
  // an epoch interrupt allowed at that containment, for a record the flush may drop
  longint optional_irq_edge = -1;
  // bounds on the cycle E in which the record entered LP, from EPOCHS_CNT reads
  longint entry_lowest = -1;
  longint entry_highest = -1;
  // how the scoreboard settled the flag after that containment
  nk_contain_verdict_e contain_verdict = VERDICT_NONE;
  int unsigned writes_seen;
  // ring slots that a log write of this epoch reached
  bit landed[bit [31:0]];

  function new(int unsigned number, int unsigned guest = 0);
    this.number = number;
    this.guest  = guest;
  endfunction
endclass

// log addresses of a guest as they were before the writes of one cycle
typedef struct {
  longint at_cycle;
  bit [63:0] ring_base;
  bit [63:0] pidx_addr;
  bit [63:0] crec_addr;
} nk_log_addresses_t;

class nk_trk_model;
  localparam int DISCARD_SETTLE = 64;

  bit built;
  int unsigned guest;
  // Guest 0's object holds the shared registers and every guest's object, itself included.
  nk_trk_model shared;
  nk_trk_model guests[MAX_GUESTS];

  // shared registers, meaningful in guest 0's object only
  bit enable;
  bit [63:0] compare;
  bit compare_cut;
  bit [31:0] cut_period;
  bit [31:0] stall_limit;
  bit [31:0] load_lo;
  bit [MAX_GUESTS-1:0] timer_guests;
  bit pool_full_sticky;

  // timer: value in the cycle that ends at edge e is timer_value + (e - timer_edge)
  longint timer_edge;
  bit [63:0] timer_value;

  // writes that found the pool full with no drain running, and wait for a bin
  nk_expect parked[$];
  bit [45:0] parked_region[$];
  // parked writes whose guest was cut while a draining guest held bins
  int unsigned parked_cut_draining;
  // bin map slots, in guest 0's object only
  nk_bin_map map;
  // arrival edge of the last tracked write, for the quiet band of DISCARD_CNT
  longint last_tracked_edge = -1;

  // registers of the guest's own bank
  bit own_enable;
  bit [63:0] ring_base;
  bit [31:0] ring_size;
  bit [31:0] ring_cons;
  bit [63:0] crec_addr;
  bit [63:0] pidx_addr;
  bit overflow_sticky;
  bit cut_overrun;
  bit overflow_pending[2];
  longint ovf_clear_edge = -1;
  bit [31:0] epochs_count;
  longint epochs_clear_edge = -1;
  bit [31:0] discards;
  bit [31:0] records_count;
  // counts the model cannot give until software clears the counter
  bit records_open;
  bit discards_open;
  nk_log_addresses_t address_history[$];

  // Cuts refused while the completion record was not yet seen. The drain may have ended
  // in the cycle before the record's TX cycle, so these stay open until the record is seen.
  longint refused_edges[$];
  bit refused_clears[$];
  bit refused_overrun_before[$];
  // every refused cut of the last cycles, for an epoch opened earlier than the model took it
  bit refused_at[longint];

  int unsigned epoch;
  nk_epoch_log logs[int unsigned];
  int unsigned refused_cuts;
  longint last_cut_edge = -1;
  bit last_cut_taken;

  // ring slots already handed to software
  bit [31:0] producer;

  function new(bit built, int unsigned guest = 0, nk_trk_model shared = null);
    this.built = built;
    this.guest = guest;
    this.shared = (shared == null) ? this : shared;
    if (guest == 0) begin
      // Objects made here would draw on the random state of the test's stimulus.
      std::process self = std::process::self();
      string state = self.get_randstate();
      guests[0] = this;
      map = new();
      for (int g = 1; g < MAX_GUESTS; g++) guests[g] = new(built, g, this);
      self.set_randstate(state);
    end
    reset(0);
  endfunction

  function void reset(longint release_edge);
    own_enable = (guest == 0);
    ring_base = 0;
    ring_size = 16;
    ring_cons = 0;
    crec_addr = 0;
    pidx_addr = 0;
    overflow_sticky = 0;
    cut_overrun = 0;
    pool_full_sticky = 0;
    overflow_pending[0] = 0;
    overflow_pending[1] = 0;
    ovf_clear_edge = -1;
    epochs_count = 0;
    epochs_clear_edge = -1;
    discards = 0;
    records_count = 0;
    records_open = 0;
    discards_open = 0;
    address_history.delete();
    refused_edges.delete();
    refused_clears.delete();
    refused_overrun_before.delete();
    refused_at.delete();
    epoch = 0;
    logs.delete();
    refused_cuts = 0;
    producer = 0;
    last_cut_edge = -1;
    last_cut_taken = 0;
    enable = 0;
    compare = 0;
    compare_cut = 0;
    cut_period = 0;
    stall_limit = 0;
    load_lo = 0;
    timer_guests = 1;
    timer_edge = release_edge;
    timer_value = 0;
    parked.delete();
    parked_region.delete();
    parked_cut_draining = 0;
    last_tracked_edge = -1;
    if (map != null) map.clear();
    if (guest != 0) begin
      std::process self = std::process::self();
      string state = self.get_randstate();
      logs[0] = new(0, guest);
      self.set_randstate(state);
      return;
    end
    logs[0] = new(0);
    for (int g = 1; g < MAX_GUESTS; g++) if (guests[g] != null) guests[g].reset(release_edge);
  endfunction

  function bit [63:0] timer_at(longint at_cycle);
    if (shared != this) return shared.timer_at(at_cycle);
    return timer_value + 64'(at_cycle - timer_edge);
  endfunction

  function nk_epoch_log log_of(int unsigned number);
    if (!logs.exists(number)) logs[number] = new(number, guest);
    return logs[number];
  endfunction

  function bit draining();
    foreach (logs[number]) if (logs[number].closed && !logs[number].completed) return 1;
    return 0;
  endfunction

  function bit any_draining();
    foreach (shared.guests[g]) if (shared.guests[g].draining()) return 1;
    return 0;
  endfunction

  // Bins held while no drain runs: the regions of every guest's current epoch. A bin of a
  // region written in the closing and the current epoch stays, and counts in the current.
  function int unsigned bins_held();
    int unsigned held;
    bit waiting[bit [48:0]];
    foreach (shared.guests[g]) held += shared.guests[g].log_of(shared.guests[g].epoch).regions.num();
    // several parked writes can name one region
    foreach (shared.parked[i])
      waiting[nk_bin_map::key_of(shared.parked[i].guest, shared.parked_region[i])] = 1;
    return held + waiting.num();
  endfunction

  // A write to a region without a bin finds none when every bin is held. Only the case with
  // no drain running is predicted, because then the bins held are exactly the regions of the
  // current epochs. With the guest's sticky overflow set such a write is discarded at once,
  // and without it the write parks until a drain frees a bin.
  function bit pool_full_for(nk_epoch_log log, bit [45:0] region);
    if (log.number != epoch || any_draining()) return 0;
    if (log.regions.exists(region)) return 0;
    return bins_held() >= NUM_BINS || slot_taken(region);
  endfunction

  // Also without a drain, a write to a region without a bin waits when its four rows and the
  // stash surely hold other keys.
  function bit slot_taken(bit [45:0] region);
    if (!shared.map.waits(shared, guest, region)) return 0;
    shared.map.predicted_waits++;
    return 1;
  endfunction

  // The descriptor queue is taken as first in, first out: a write to a new region behind a
  // parked one parks too, whatever its own slots.
  function bit behind_parked(nk_epoch_log log, bit [45:0] region);
    if (shared.parked.size() == 0 || log.number != epoch || any_draining()) return 0;
    return !log.regions.exists(region) &&
        !shared.map.placed(shared, nk_bin_map::key_of(guest, region));
  endfunction

  function bit discards_at_once(nk_epoch_log log, bit [45:0] region);
    return overflow_sticky && pool_full_for(log, region);
  endfunction

  function bit parks(nk_epoch_log log, bit [45:0] region);
    return !overflow_sticky && (behind_parked(log, region) || pool_full_for(log, region));
  endfunction

  // A tracked write was discarded: its epoch must declare overflow, whatever software does
  // with the sticky status before the cut.
  function void discard(nk_epoch_log log);
    discards++;
    overflow_sticky = 1;
    overflow_pending[log.number%2] = 1;
    log.overflow_certain  = 1;
    log.overflow_possible = 1;
  endfunction

  // a drain that a host containment met and whose completion record has not been seen
  function nk_epoch_log contained_drain();
    foreach (logs[number])
      if (logs[number].closed && !logs[number].completed && logs[number].host_contained >= 0)
        return logs[number];
    return null;
  endfunction

  // oldest closed epoch whose completion record has not been seen
  function int oldest_open_drain();
    foreach (logs[number]) if (logs[number].closed && !logs[number].completed) return number;
    return -1;
  endfunction

  // A cut fires at the end of the cycle that ends at this edge. Returns 1 when taken. A
  // second cut of the guest in the same cycle is the same cut.
  function bit cut(longint at_cycle);
    if (!built) return 0;
    if (at_cycle == last_cut_edge) return last_cut_taken;
    last_cut_edge  = at_cycle;
    last_cut_taken = 0;
    if (draining()) begin
      refuse(at_cycle, 0);
      return 0;
    end
    close_epoch(at_cycle);
    return 1;
  endfunction

  function void refuse(longint at_cycle, bit by_clear);
    refused_edges.push_back(at_cycle);
    refused_clears.push_back(by_clear);
    refused_overrun_before.push_back(cut_overrun);
    if (refused_edges.size() > 4) begin
      void'(refused_edges.pop_front());
      void'(refused_clears.pop_front());
      void'(refused_overrun_before.pop_front());
    end
    refused_at[at_cycle] = 1;
    cut_overrun = 1;
    refused_cuts++;
  endfunction

  function void close_epoch(longint at_cycle);
    nk_epoch_log closing = log_of(epoch);
    closing.closed = 1;
    closing.producer_at_cut = producer;
    closing.consumer_at_cut = ring_cons;
    addresses_at(at_cycle, closing.ring_base, closing.pidx_addr, closing.crec_addr);
    if (overflow_sticky || shared.stall_limit != 0) closing.overflow_possible = 1;
    closing.cut_edge = at_cycle;
    closing.cut_time = timer_at(at_cycle);
    epoch++;
    void'(log_of(epoch));
    last_cut_edge  = at_cycle;
    last_cut_taken = 1;
  endfunction

  // log addresses before a write to one of them in this cycle
  function void address_write(longint at_cycle);
    nk_log_addresses_t saved;
    if (address_history.size() != 0 && address_history[$].at_cycle == at_cycle) return;
    saved.at_cycle  = at_cycle;
    saved.ring_base = ring_base;
    saved.pidx_addr = pidx_addr;
    saved.crec_addr = crec_addr;
    address_history.push_back(saved);
    if (address_history.size() > 16) void'(address_history.pop_front());
  endfunction

  // A cut takes the log addresses as they were at the start of its cycle.
  function void addresses_at(longint at_cycle, output bit [63:0] base, output bit [63:0] pidx,
                             output bit [63:0] crec);
    base = ring_base;
    pidx = pidx_addr;
    crec = crec_addr;
    foreach (address_history[i]) begin
      if (address_history[i].at_cycle < at_cycle) continue;
      base = address_history[i].ring_base;
      pidx = address_history[i].pidx_addr;
      crec = address_history[i].crec_addr;
      return;
    end
  endfunction

  // addresses that the log writes use now: the draining epoch's, or the registers
  function nk_epoch_log log_being_written();
    int number = oldest_open_drain();
    return (number < 0) ? null : logs[number];
  endfunction

  function bit [63:0] ring_base_used();
    nk_epoch_log log = log_being_written();
    return (log == null) ? ring_base : log.ring_base;
  endfunction

  function bit [63:0] pidx_used();
    nk_epoch_log log = log_being_written();
    return (log == null) ? pidx_addr : log.pidx_addr;
  endfunction

  function bit [63:0] crec_used();
    nk_epoch_log log = log_being_written();
    return (log == null) ? crec_addr : log.crec_addr;
  endfunction

  // Parked writes after the cuts of one cycle. A parked write of a guest just cut is of the
  // closing epoch. When no draining guest holds a bin, the drain has nothing to read or free,
  // so the write is discarded with overflow for its epoch. When some draining guest holds
  // bins, a freed bin may reach the write or the drain may run dry first. The write then
  // stays among the epoch's pages, and the scoreboard takes a missing page only together
  // with the epoch's overflow. A cut of a guest that holds bins frees bins for the other
  // parked writes.
  function void settle_parked(bit [MAX_GUESTS-1:0] cut_now, output int unsigned discarded);
    bit bins_draining;
    bit frees;
    bit proceeds[$];
    discarded = 0;
    foreach (shared.guests[g]) begin
      nk_trk_model other = shared.guests[g];
      foreach (other.logs[n])
      if (other.logs[n].closed && !other.logs[n].completed && other.logs[n].regions.num() != 0)
        bins_draining = 1;
      if (cut_now[g] && other.logs.exists(other.epoch - 1) &&
          other.logs[other.epoch-1].regions.num() != 0)
        frees = 1;
    end
    map.settle(this, parked, parked_region, cut_now, frees, proceeds);
    for (int i = parked.size() - 1; i >= 0; i--) begin
      nk_expect write = parked[i];
      nk_trk_model owner = guests[write.guest];
      nk_epoch_log log = owner.log_of(write.epoch);
      if (cut_now[write.guest] && log.closed) begin
        if (!bins_draining) begin
          owner.discard(log);
          discarded++;
        end else begin
          write.page_or_overflow = 1;
          log.overflow_possible = 1;
          shared.parked_cut_draining++;
          map.maybe_take(this, write.guest, parked_region[i], log.number);
        end
      end else if (!frees || !proceeds[i]) continue;
      else log.regions[parked_region[i]] = 1;
      parked.delete(i);
      parked_region.delete(i);
    end
  endfunction

  // DISCARD_CNT is compared only when no write can be on its way to a discard: no drain, no
  // parked write and no tracked write in the last DISCARD_SETTLE cycles. The specification
  // does not say how long after its arrival a write reaches the bin lookup.
  function bit discards_settled(longint at_cycle);
    if (shared != this) return shared.discards_settled(at_cycle);
    if (any_draining() || parked.size() != 0 || stall_limit != 0) return 0;
    return last_tracked_edge < 0 || at_cycle - last_tracked_edge > DISCARD_SETTLE;
  endfunction

  // compare cut in this cycle?
  function bit compare_fires(longint at_cycle);
    return built && compare_cut && timer_at(at_cycle) == compare;
  endfunction

  function void after_compare_cut();
    if (cut_period != 0) compare = compare + 64'(cut_period);
  endfunction

  function bit in_ring(bit [63:0] addr);
    bit [63:0] base = ring_base_used();
    return ring_size != 0 && addr >= base && addr < base + 64'(ring_size) * SLOT_BYTES;
  endfunction

  function bit is_local_addr(bit [63:0] addr);
    bit [63:0] crec = crec_used();
    if (!built) return 0;
    return in_ring(addr) || (addr >= crec && addr < crec + CREC_BYTES) || addr == pidx_used();
  endfunction

  // Guests other than 0 write to host memory only once they have been cut.
  function bit writes_logs();
    if (guest == 0) return 1;
    foreach (logs[n]) if (logs[n].closed) return 1;
    return 0;
  endfunction

  // The guest whose log write this is, by its address; a guest with a drain open comes first
  function int guest_of(bit [63:0] addr);
    int found = -1;
    foreach (guests[g]) begin
      if (!guests[g].writes_logs() || !guests[g].is_local_addr(addr)) continue;
      if (guests[g].oldest_open_drain() >= 0) return g;
      if (found < 0) found = g;
    end
    return found;
  endfunction

  // pages an epoch must report: key {window, region} to bitmap
  // Pages the epoch must report (pages) and may report (possible).
  function void expected_pages(nk_epoch_log log, output bit [511:0] pages[bit [45:0]],
                               output bit [511:0] possible[bit [45:0]], output int unsigned lost);
    pages.delete();
    possible.delete();
    lost = 0;
    foreach (log.writes[i]) begin
      nk_expect write = log.writes[i];
      nk_tlp form;
      bit [45:0] key;
      if (write.src.aborted || write.must_nullify || write.chosen < 0) begin
        lost++;
        continue;
      end
      form = write.seen_form();
      key  = {3'(write.seen_window()), form.addr[63:21]};
      if (!possible.exists(key)) possible[key] = '0;
      possible[key][form.addr[20:12]] = 1'b1;
      if (write.maybe_tracked) continue;
      if (!pages.exists(key)) pages[key] = '0;
      pages[key][form.addr[20:12]] = 1'b1;
    end
  endfunction

  // Log writes of an epoch, its records, producer index and completion record, when the
  // count is certain: its pages known, the ring with room, and every record in one write.
  function bit log_writes(nk_epoch_log log, int unsigned payload_bytes, output int unsigned writes,
                          output int unsigned slots);
    bit [511:0] pages[bit [45:0]];
    bit [511:0] possible[bit [45:0]];
    int unsigned lost;
    bit [63:0] first;
    bit [63:0] last;
    writes = 0;
    slots = 0;
    if (log.overflow_possible) return 0;
    expected_pages(log, pages, possible, lost);
    if (lost != 0 || pages.num() != possible.num()) return 0;
    foreach (pages[key]) begin
      if (pages[key] != possible[key]) return 0;
      slots += slots_of(pages[key]);
    end
    if (slots >= ring_free()) return 0;
    first = log.ring_base + 64'(producer) * SLOT_BYTES;
    last = first + 64'(slots) * SLOT_BYTES - 1;
    if (slots != 0 && (slots * SLOT_BYTES > payload_bytes || producer + slots > ring_size ||
                       first[63:12] != last[63:12]))
      return 0;
    writes = (slots != 0) + 2;
    return 1;
  endfunction

  static function int unsigned slots_of(bit [511:0] bitmap);
    int unsigned nonzero;
    for (int w = 0; w < 8; w++) if (bitmap[64*w+:64] != 0) nonzero++;
    return (nonzero < 5) ? nonzero : FULL_RECORD_SLOTS;
  endfunction

  function bit [31:0] ring_free();
    if (ring_size == 0) return 0;
    return (ring_cons - producer - 1) & (ring_size - 1);
  endfunction
endclass
