// Reference model, stimulus and drain for the tracker core testbench
package binmap_tb_pkg;
  import nk_pkg::*;

  // field widths of nk_trk_if
  localparam int unsigned BIN_W = $clog2(NUM_BINS);
  localparam int unsigned SLOT_W = 1 + $clog2(NUM_SUBTABLES) + $clog2(SUBTABLE_DEPTH);
  localparam int unsigned READ_LATENCY = 3;
  localparam int unsigned FREE_LATENCY = 4;

  // keys are {guest, window, region}
  typedef logic [TRK_KEY_W-1:0] key_t;
  typedef logic [BITMAP_WORDS-1:0][63:0] words_t;
  typedef logic [GUEST_W-1:0] guest_t;

  function automatic string hex(input key_t key);
    return $sformatf("%013h", key);
  endfunction

  function automatic guest_t guest_of(input key_t key);
    return key[TRK_KEY_W-1-:GUEST_W];
  endfunction

  function automatic key_t with_guest(input key_t key, input int unsigned guest);
    key[TRK_KEY_W-1-:GUEST_W] = guest_t'(guest);
    return key;
  endfunction

  // -----------------------------------------------------------------------------------------
  // sizes of the core under test: the package's, or the small build of the proofs

  class binmap_size;
    static int unsigned bin_count = NUM_BINS;
    static int unsigned subtables = NUM_SUBTABLES;
    static int unsigned depth = SUBTABLE_DEPTH;
    static int unsigned stash = STASH_ENTRIES;
    // descriptor FIFO depth per lane, and the lanes that push each cycle
    static int unsigned fifo_depth = DESC_FIFO_DEPTH;
    static int unsigned lanes = 1;

    static function int unsigned width(input int unsigned count);
      return (count > 1) ? $clog2(count) : 1;
    endfunction

    static function int unsigned row_w();
      return width(depth);
    endfunction

    // a stash slot keeps its entry number in the row field
    static function int unsigned index_w();
      return (width(depth) > width(stash)) ? width(depth) : width(stash);
    endfunction

    static function int unsigned stash_slot();
      return 1 << (width(subtables) + index_w());
    endfunction

    static function int unsigned init_cycles();
      return (bin_count > depth) ? bin_count : depth;
    endfunction
  endclass

  // -----------------------------------------------------------------------------------------
  // H3 hash of the bin map, from the table of the tracker core notes

  class binmap_hash;
    static
    key_t
    matrix[4][7] = '{
        '{
            49'h16A5B3C91D7E4,
            49'h0DF086B2D94C3,
            49'h1BC7EA0156F29,
            49'h04B93F4C62E35,
            49'h1ED6158B7A3F0,
            49'h095CAE9320D8B,
            49'h13E247D9FC156
        },
        '{
            49'h0DA7FC2E53B90,
            49'h1B3590E8CD74A,
            49'h14CE69B41A58F,
            49'h1EF1BD67308C4,
            49'h056902AFDE57B,
            49'h138A4E15C97D2,
            49'h08753B8A64CE1
        },
        '{
            49'h1A5D841F36A9C,
            49'h05B2E976AC035,
            49'h0FA60C5D91EA7,
            49'h14E9D3A27F458,
            49'h0B1F56C08B2AD,
            49'h1DC4BF0935D6E,
            49'h126871E4AC9F3
        },
        '{
            49'h1FD3C8F614A27,
            49'h14A86D3B972E4,
            49'h0AE5A0B7CE819,
            49'h19395E64F03BA,
            49'h134E17A28D6C5,
            49'h0CF7029D5B84E,
            49'h06B0FC4E36571
        }
    };
    static key_t null_basis[$];

    static function int unsigned row(input int unsigned table_index, input key_t key);
      int unsigned value = 0;
      for (int b = 0; b < binmap_size::row_w(); b++) begin
        value |= int'(^(key & matrix[table_index][b])) << b;
      end
      return value;
    endfunction

    // rank of a set of rows over the key bits below top, by Gaussian elimination
    static function int unsigned rank(input key_t rows[$], input int unsigned top);
      int unsigned r = 0;
      for (int c = 0; c < top && r < rows.size(); c++) begin
        int found = -1;
        for (int i = r; i < rows.size(); i++)
        if (rows[i][c]) begin
          found = i;
          break;
        end
        if (found < 0) continue;
        begin
          key_t swap = rows[r];
          rows[r] = rows[found];
          rows[found] = swap;
        end
        for (int i = 0; i < rows.size(); i++) if (i != r && rows[i][c]) rows[i] ^= rows[r];
        r++;
      end
      return r;
    endfunction

    // Each sub-table's seven rows and all 28 must be linearly independent, also over the
    // window and region bits alone, and each sub-table's rows over the low seven region bits,
    // as the hash table's notes claim. Returns the faults.
    static function string check_matrix();
      key_t all_rows[$];
      key_t low_rows[$];
      string faults = "";
      for (int t = 0; t < 4; t++) begin
        key_t rows[$];
        key_t low[$];
        key_t region_run[$];
        for (int b = 0; b < 7; b++) begin
          rows.push_back(matrix[t][b]);
          low.push_back(matrix[t][b] & key_t'({KEY_W{1'b1}}));
          region_run.push_back(matrix[t][b] & key_t'(7'h7f));
        end
        if (rank(rows, TRK_KEY_W) != 7) faults = {faults, $sformatf(" sub-table %0d", t)};
        if (rank(low, KEY_W) != 7) faults = {faults, $sformatf(" sub-table %0d low bits", t)};
        if (rank(region_run, 7) != 7)
          faults = {faults, $sformatf(" sub-table %0d region bits [6:0]", t)};
        all_rows = {all_rows, rows};
        low_rows = {low_rows, low};
      end
      if (rank(all_rows, TRK_KEY_W) != 28) faults = {faults, " all rows"};
      if (rank(low_rows, KEY_W) != 28) faults = {faults, " all rows, low bits"};
      return faults;
    endfunction

    // Keys whose difference lies in this basis hash to the same rows in every sub-table. The
    // basis leaves the guest bits alone, so twins belong to the guest of their base.
    static function void make_null_basis();
      key_t rows[$];
      int pivot_of_row[$];
      bit is_pivot[KEY_W];
      if (null_basis.size() != 0) return;
      for (int t = 0; t < binmap_size::subtables; t++)
      for (int b = 0; b < binmap_size::row_w(); b++) rows.push_back(matrix[t][b]);
      for (int c = 0; c < KEY_W; c++) is_pivot[c] = 0;
      for (int c = 0, r = 0; c < KEY_W && r < rows.size(); c++) begin
        int found = -1;
        for (int i = r; i < rows.size(); i++)
        if (rows[i][c]) begin
          found = i;
          break;
        end
        if (found < 0) continue;
        begin
          key_t swap = rows[r];
          rows[r] = rows[found];
          rows[found] = swap;
        end
        for (int i = 0; i < rows.size(); i++) if (i != r && rows[i][c]) rows[i] ^= rows[r];
        pivot_of_row.push_back(c);
        is_pivot[c] = 1;
        r++;
      end
      for (int f = 0; f < KEY_W; f++) begin
        key_t v = '0;
        if (is_pivot[f]) continue;
        v[f] = 1'b1;
        foreach (pivot_of_row[r]) if (rows[r][f]) v[pivot_of_row[r]] = 1'b1;
        null_basis.push_back(v);
      end
    endfunction

    // the n-th key with the same rows as base
    static function key_t twin(input key_t base, input int unsigned n);
      key_t key = base;
      make_null_basis();
      for (int i = 0; i < null_basis.size(); i++) if (n[i]) key ^= null_basis[i];
      return key;
    endfunction
  endclass

  // -----------------------------------------------------------------------------------------
  // reference model: map from key to bin and slot, free list, page bits per bin half

  typedef struct {
    key_t key;
    int unsigned page;
    bit parity;
    int unsigned sent;
  } desc_t;

  typedef struct {
    int unsigned bin;
    int unsigned slot;
  } place_t;

  class binmap_ref;
    place_t map[key_t];
    key_t slot_key[int unsigned];
    key_t bin_key[int unsigned];
    int unsigned bin_slot[int unsigned];
    int unsigned free_list[$];
    words_t bits[2][NUM_BINS];
    // pages per guest and parity, written and recorded
    bit written[MAX_GUESTS][2][string];
    bit reported[MAX_GUESTS][2][string];
    int unsigned overflowed[MAX_GUESTS][2];

    function new();
      reset();
    endfunction

    function void reset();
      map.delete();
      slot_key.delete();
      bin_key.delete();
      bin_slot.delete();
      free_list.delete();
      for (int b = 0; b < binmap_size::bin_count; b++) free_list.push_back(b);
      for (int p = 0; p < 2; p++) begin
        for (int b = 0; b < NUM_BINS; b++) bits[p][b] = '0;
        for (int g = 0; g < MAX_GUESTS; g++) begin
          written[g][p].delete();
          reported[g][p].delete();
          overflowed[g][p] = 0;
        end
      end
    endfunction

    static function int unsigned table_slot(input int unsigned t, input int unsigned row);
      return (t << binmap_size::index_w()) | row;
    endfunction

    // first empty candidate in sub-table order, else the first empty stash entry
    function int find_slot(input key_t key);
      for (int t = 0; t < binmap_size::subtables; t++) begin
        int unsigned s = table_slot(t, binmap_hash::row(t, key));
        if (!slot_key.exists(s)) return s;
      end
      for (int e = 0; e < binmap_size::stash; e++) begin
        int unsigned s = binmap_size::stash_slot() | e;
        if (!slot_key.exists(s)) return s;
      end
      return -1;
    endfunction

    function bit can_allocate(input key_t key, input int unsigned bins_pending);
      return free_list.size() > bins_pending && find_slot(key) >= 0;
    endfunction

    // a lookup that passed T2 with a page set; returns its bin
    function int unsigned set_page(input desc_t d, output bit allocated);
      int unsigned bin;
      allocated = 0;
      if (map.exists(d.key)) begin
        bin = map[d.key].bin;
      end else begin
        int slot = find_slot(d.key);
        if (slot < 0 || free_list.size() == 0) return NUM_BINS;
        bin = free_list.pop_front();
        map[d.key] = '{bin: bin, slot: slot};
        slot_key[slot] = d.key;
        bin_key[bin] = d.key;
        bin_slot[bin] = slot;
        allocated = 1;
      end
      bits[d.parity][bin][d.page/64][d.page%64]   = 1'b1;
      written[guest_of(d.key)][d.parity][page_name(d.key, d.page)] = 1;
      return bin;
    endfunction

    static function string page_name(input key_t key, input int unsigned page);
      return $sformatf("%s:%0d", hex(key), page);
    endfunction

    function bit maps(input key_t key, input int unsigned bin, input int unsigned slot);
      return map.exists(key) && map[key].bin == bin && map[key].slot == slot;
    endfunction

    // owner of an allocated bin
    function bit owned_by(input int unsigned bin, input int unsigned guest);
      return bin_key.exists(bin) && guest_of(bin_key[bin]) == guest_t'(guest);
    endfunction

    function void take(input int unsigned bin);
      key_t key = bin_key[bin];
      slot_key.delete(map[key].slot);
      map.delete(key);
      bin_key.delete(bin);
      bin_slot.delete(bin);
      free_list.push_back(bin);
    endfunction
  endclass

  // -----------------------------------------------------------------------------------------
  // what the testbench samples and drives each cycle

  typedef struct {
    bit init_done;
    bit desc_left;
    bit bit_set;
    guest_t bit_set_guest;
    bit bit_set_parity;
    bit discard;
    guest_t discard_guest;
    bit discard_parity;
    bit [NUM_BINS-1:0][GUEST_W-1:0] owner;
    bit parked;
    bit park_start;
    bit [1:0][NUM_BINS-1:0] nonempty;
    bit free_ready;
    bit free_done;
    bit free_taken;
    bit clr_ready;
    bit clr_done;
    bit rd_data_valid;
    words_t rd_words;
    key_t rd_key;
    logic [SLOT_W-1:0] rd_slot;
    bit unknown;
  } sample_t;

  typedef struct {
    bit [MAX_LANES-1:0] desc_valid;
    key_t [MAX_LANES-1:0] desc_key;
    bit [MAX_LANES-1:0][PAGE_IDX_W-1:0] desc_page;
    bit [MAX_LANES-1:0] desc_parity;
    bit enable;
    bit [MAX_GUESTS-1:0] ovf_sticky;
    bit [31:0] stall_limit;
    bit [MAX_GUESTS-1:0] draining;
    bit [MAX_GUESTS-1:0] old_parity;
    bit [MAX_GUESTS-1:0] old_pending;
    bit drain_idle;
    bit rd_valid;
    bit [BIN_W-1:0] rd_bin;
    bit rd_parity;
    bit clr_valid;
    bit [BIN_W-1:0] clr_bin;
    bit clr_parity;
    words_t clr_mask;
    bit free_valid;
    bit [BIN_W-1:0] free_bin;
    key_t free_key;
    bit [SLOT_W-1:0] free_slot;
  } drive_t;

  typedef struct {
    int unsigned cycle;
    desc_t desc;
  } timed_desc_t;

  typedef struct {
    int unsigned cycle;
    int unsigned bin;
    bit parity;
  } timed_visit_t;

  typedef struct {
    int unsigned bin;
    key_t key;
    int unsigned slot;
  } free_req_t;

  typedef struct {
    int unsigned cycle;
    free_req_t   req;
  } timed_free_t;

  typedef struct {
    int unsigned issued;
    int unsigned bin;
    bit parity;
    int unsigned guest;
    words_t expected;
    bit live;
    key_t key;
    int unsigned slot;
    bit flag_kept;
  } read_t;

  typedef enum {
    DRAIN_IDLE,
    DRAIN_READ,
    DRAIN_CLEAR,
    DRAIN_CLEAR_WAIT,
    DRAIN_FREE
  } drain_state_e;

  // -----------------------------------------------------------------------------------------
  // environment: descriptor source, behavioural drain, scoreboard

  class binmap_env;
    binmap_ref model;
    int unsigned cycle;
    int unsigned errors;
    int unsigned error_limit = 20;

    // knobs
    int unsigned desc_total;
    int unsigned desc_rate = 100;
    key_t key_pool[$];
    int unsigned page_span = 512;
    int unsigned late_cycles = 0;
    int unsigned late_rate = 50;
    int unsigned cut_period = 0;
    bit drain_on = 1;
    bit drain_random = 0;
    int unsigned duplicate_free_rate = 0;
    int unsigned stale_free_rate = 0;
    bit free_after_visit = 1;
    bit verbose = 0;
    bit enable = 1;
    bit [MAX_GUESTS-1:0] ovf_sticky = 0;
    int unsigned stall_limit = 0;
    bit expect_no_park = 0;
    bit expect_park = 0;
    // guests in use, and the guests that the periodic cut and flush cut
    int unsigned guests = 1;
    bit [MAX_GUESTS-1:0] cut_guests = 1;
    // chance per 10,000 cycles of a cut of one random guest
    int unsigned guest_cut_rate = 0;

    // schedule
    timed_desc_t desc_plan[$];
    timed_visit_t visit_plan[$];
    timed_free_t free_plan[$];
    bit [MAX_GUESTS-1:0] cut_request;

    // descriptor source
    int unsigned credits;
    int unsigned desc_sent;
    desc_t pending[$];
    int unsigned unresolved[MAX_GUESTS][2];
    bit [MAX_GUESTS-1:0] cur_parity;
    int unsigned late_until[MAX_GUESTS];

    // drain
    bit [MAX_GUESTS-1:0] draining;
    bit [MAX_GUESTS-1:0] old_parity;
    drain_state_e drain_state;
    int unsigned visit_bin;
    bit visit_parity;
    int unsigned visit_guest;
    int unsigned visit_started;
    words_t visit_words;
    key_t visit_key;
    int unsigned visit_slot;
    int unsigned epochs;
    free_req_t free_queue[$];
    free_req_t old_frees[$];
    free_req_t free_expect[int unsigned];
    read_t reads[$];
    bit clear_pending;
    words_t clear_mask;
    bit [NUM_BINS-1:0] visit_open;
    bit [NUM_BINS-1:0] visit_open_before;
    bit [NUM_BINS-1:0] visit_opens;
    bit [NUM_BINS-1:0] visit_closes;
    int unsigned clear_bin;
    bit clear_parity;

    // monitor state
    drive_t drive;
    drive_t prev_drive;
    sample_t prev;
    bit pushed_last;
    int unsigned set_bin_now;
    int unsigned set_page_now;
    bit set_parity_now;
    bit set_now;
    int unsigned park_since;
    bit in_park;
    guest_t park_guest;
    // last cycle in which a parked lookup would hold a draining guest (DR23)
    int hold_last = -100;
    int unsigned hold_run;

    // statistics
    int unsigned stat_sets;
    int unsigned stat_allocs;
    int unsigned stat_discards;
    int unsigned stat_parks;
    int unsigned stat_frees_taken;
    int unsigned stat_frees_dropped;
    int unsigned stat_frees_open;
    int unsigned stat_reads;
    int unsigned stat_clears;
    int unsigned stat_read_t3_kept;
    int unsigned stat_read_t2_kept;
    int unsigned stat_clear_waits;
    int unsigned stat_wake_same_cycle;
    int unsigned stat_slot_parks;
    int unsigned stat_hold_discards;
    int unsigned stat_owner_moves[2];
    int unsigned stat_clear_wait_max;
    // cycles with a descriptor in every lane, and with all credits taken
    int unsigned stat_lane_pairs;
    int unsigned stat_credits_out;
    int prev_owner[int unsigned];
    bit prev_parity[int unsigned];
    int unsigned clear_taken;
    int unsigned first_left;
    int unsigned last_left;
    int unsigned lefts;

    function new();
      model = new();
      reset();
    endfunction

    function void reset();
      model.reset();
      cycle   = 0;
      credits = binmap_size::fifo_depth * binmap_size::lanes;
      pending.delete();
      foreach (unresolved[g]) unresolved[g] = '{0, 0};
      foreach (late_until[g]) late_until[g] = 0;
      draining = 0;
      cur_parity = 0;
      old_parity = 0;
      prev_owner.delete();
      hold_last = -100;
      hold_run = 0;
      drain_state = DRAIN_IDLE;
      free_queue.delete();
      free_expect.delete();
      reads.delete();
      clear_pending = 0;
      visit_open = '0;
      visit_open_before = '0;
      visit_opens = '0;
      visit_closes = '0;
      drive = '{default: 0};
      prev_drive = '{default: 0};
      prev = '{default: 0};
      pushed_last = 0;
      in_park = 0;
      cut_request = 0;
    endfunction

    function void error(input string message);
      errors++;
      if (errors <= error_limit) $error("cycle %0d: %s", cycle, message);
    endfunction

    function bit idle();
      return desc_sent >= desc_total && desc_plan.size() == 0 && drive.desc_valid == '0 &&
          pending.size() == 0 &&
          draining == '0 && drain_state == DRAIN_IDLE && free_queue.size() == 0 &&
          free_expect.size() == 0 && reads.size() == 0 && visit_plan.size() == 0 &&
          free_plan.size() == 0;
    endfunction

    function void cut(input bit [MAX_GUESTS-1:0] which = 1);
      cut_request |= which;
    endfunction

    function bit drain_quiet();
      return drain_state == DRAIN_IDLE && free_queue.size() == 0 && free_expect.size() == 0 &&
          reads.size() == 0 && !clear_pending;
    endfunction

    // a bin the drain may visit: its owner drains and the flag of the owner's old parity is set
    function bit candidate(input sample_t s, input int unsigned bin);
      if (!model.bin_key.exists(bin)) return 0;
      begin
        int unsigned g = guest_of(model.bin_key[bin]);
        return draining[g] && s.nonempty[old_parity[g]][bin];
      end
    endfunction

    // -----------------------------------------------------------------------------------------
    // one clock edge: check what the cycle produced, then choose the next cycle's inputs

    function void step(input sample_t s, output drive_t next);
      set_now = 0;
      if (s.unknown) error("unknown value on a control output");
      // a clear done now landed in the last cycle, before this cycle's page set
      if (s.init_done) begin
        check_clear(s);
        check_outcome(s);
        check_free(s);
        check_park(s);
        check_reads(s);
      end
      pushed_last = s.free_done && s.free_taken;
      if (s.init_done) begin
        check_owners(s);
        watch_hold(s);
      end
      handshakes(s);
      update_visits();
      prev = s;
      prev_drive = drive;
      if (s.init_done) begin
        run_epoch(s);
        run_drain(s);
      end
      choose(s);
      next = drive;
      cycle++;
    endfunction

    // a descriptor leaves with its page set or its discard, oldest first
    function void check_outcome(input sample_t s);
      desc_t d;
      if (!s.desc_left && !s.bit_set && !s.discard) return;
      if (s.desc_left != (s.bit_set || s.discard)) error("descriptor left without one outcome");
      if (pending.size() == 0) begin
        error("outcome with no descriptor outstanding");
        return;
      end
      d = pending.pop_front();
      unresolved[guest_of(d.key)][d.parity]--;
      if (s.bit_set) begin
        bit allocated;
        if (s.bit_set_parity != d.parity) error("bit set with the wrong parity");
        if (s.bit_set_guest != guest_of(d.key)) error("bit set with the wrong guest");
        if (!prev_drive.enable)
          error($sformatf("key %s set while tracking was disabled", hex(d.key)));
        if (!model.map.exists(d.key) && !model.can_allocate(d.key, 0)) begin
          error($sformatf("key %s set with no bin or slot", hex(d.key)));
        end
        set_bin_now = model.set_page(d, allocated);
        if (allocated && prev_owner.exists(set_bin_now) &&
            prev_owner[set_bin_now] != int'(guest_of(d.key))) begin
          stat_owner_moves[prev_parity[set_bin_now] == d.parity]++;
        end
        prev_parity[set_bin_now] = d.parity;
        if (verbose)
          $display(
              "cycle %0d: set key %s page %0d bin %0d parity %0d",
              cycle,
              hex(
                  d.key
              ),
              d.page,
              set_bin_now,
              d.parity
          );
        set_page_now = d.page;
        set_parity_now = d.parity;
        set_now = 1;
        stat_sets++;
        if (allocated) stat_allocs++;
        in_park = 0;
      end else begin
        bit allowed;
        bit hold;
        guest_t g = guest_of(d.key);
        if (s.discard_parity != d.parity) error("discard with the wrong parity");
        if (s.discard_guest != g) error("discard with the wrong guest");
        hold = in_park && int'(cycle) - hold_last <= 4;
        allowed = !prev_drive.enable ||
            (!model.map.exists(d.key) && !model.can_allocate(d.key, pushed_last) &&
             (prev_drive.ovf_sticky[g] || (stall_limit != 0 && in_park) || hold));
        if (hold && prev_drive.enable && !prev_drive.ovf_sticky[g] && stall_limit == 0) begin
          stat_hold_discards++;
        end
        if (!allowed) error($sformatf("key %s discarded though it could be tracked", hex(d.key)));
        if (in_park && stall_limit != 0 && prev_drive.enable && !prev_drive.ovf_sticky[g] &&
            !hold) begin
          int unsigned waited = cycle - park_since;
          if (waited <= stall_limit || waited > stall_limit + 8) begin
            error($sformatf("stall discard after %0d cycles, limit %0d", waited, stall_limit));
          end
        end
        model.overflowed[g][d.parity]++;
        stat_discards++;
        in_park = 0;
      end
      if (lefts == 0) first_left = cycle;
      last_left = cycle;
      lefts++;
    endfunction

    // every allocated bin is owned by the guest of its key
    function void check_owners(input sample_t s);
      foreach (model.bin_key[b]) begin
        if (s.owner[b] != guest_of(model.bin_key[b])) begin
          error($sformatf("bin %0d owner %0d, key %s", b, s.owner[b], hex(model.bin_key[b])));
        end
        prev_owner[b] = guest_of(model.bin_key[b]);
      end
    endfunction

    // A parked lookup that nothing has woken may be discarded when some draining guest has an
    // old-parity write outstanding, no draining guest has a flagged bin, and the drain holds
    // nothing. The discard must come soon after, else the lookup would wait for an unrelated
    // cut.
    function void watch_hold(input sample_t s);
      bit held = s.parked && drain_quiet();
      bit pending_old = 0;
      for (int g = 0; g < guests; g++) begin
        if (draining[g] && unresolved[g][old_parity[g]] != 0) pending_old = 1;
      end
      for (int b = 0; b < binmap_size::bin_count && held; b++) if (candidate(s, b)) held = 0;
      held &= pending_old;
      if (held) begin
        hold_last = cycle;
        hold_run++;
        if (hold_run > 12) begin
          error("parked lookup holds a draining guest and is not discarded");
          hold_run = 0;
        end
      end else begin
        hold_run = 0;
      end
    endfunction

    // A bin is open to the bin map from the cycle after its read until the cycle after its
    // clear is done, or after its data if the read found nothing.
    function void update_visits();
      visit_open_before = visit_open;
      visit_open = (visit_open & ~visit_closes) | visit_opens;
      visit_opens = '0;
      visit_closes = '0;
    endfunction

    // a free request is decided FREE_LATENCY cycles after it is taken
    function void check_free(input sample_t s);
      free_req_t f;
      bit expected;
      if (!free_expect.exists(cycle)) begin
        if (s.free_done) error("free done with no request due");
        return;
      end
      f = free_expect[cycle];
      free_expect.delete(cycle);
      if (verbose) begin
        $display(
            "cycle %0d: free bin %0d key %s slot %0h taken %0d, maps %0d flags %0d%0d open %0d",
            cycle, f.bin, hex(f.key), f.slot, s.free_taken, model.maps(f.key, f.bin, f.slot),
            prev.nonempty[0][f.bin], prev.nonempty[1][f.bin], visit_open_before[f.bin]);
      end
      if (!s.free_done) begin
        error("free request not decided in time");
        return;
      end
      expected = model.maps(f.key, f.bin, f.slot) && !prev.nonempty[0][f.bin] &&
          !prev.nonempty[1][f.bin] && !visit_open_before[f.bin];
      if (model.maps(
              f.key, f.bin, f.slot
          ) && !prev.nonempty[0][f.bin] && !prev.nonempty[1][f.bin] &&
              visit_open_before[f.bin]) begin
        stat_frees_open++;
      end
      if (s.free_taken != expected) begin
        error($sformatf(
              "free of bin %0d key %s slot %0h: taken %0d, expected %0d",
              f.bin,
              hex(
                  f.key
              ),
              f.slot,
              s.free_taken,
              expected
              ));
      end
      if (s.free_taken && model.maps(f.key, f.bin, f.slot)) begin
        if (model.bits[0][f.bin] != '0 || model.bits[1][f.bin] != '0) begin
          error($sformatf("bin %0d freed with pages set", f.bin));
        end
        model.take(f.bin);
        stat_frees_taken++;
      end else begin
        stat_frees_dropped++;
      end
    endfunction

    // parking only when the oldest lookup can neither hit nor allocate
    function void check_park(input sample_t s);
      if (!s.park_start) return;
      stat_parks++;
      if (expect_no_park) error("lookup parked");
      if (pending.size() == 0) begin
        error("park with no descriptor outstanding");
      end else if (model.map.exists(
              pending[0].key
          ) || model.can_allocate(
              pending[0].key, prev.free_done && prev.free_taken
          )) begin
        error($sformatf("key %s parked though it could hit or allocate", hex(pending[0].key)));
      end
      in_park = 1;
      park_since = cycle;
      if (model.free_list.size() > (prev.free_done && prev.free_taken)) stat_slot_parks++;
      if (prev.free_done && prev.free_taken) stat_wake_same_cycle++;
    endfunction

    function void check_clear(input sample_t s);
      if (!s.clr_done) return;
      if (!clear_pending) begin
        error("clear done with no clear outstanding");
        return;
      end
      model.bits[clear_parity][clear_bin] &= ~clear_mask;
      visit_closes[clear_bin] = 1;
      clear_pending = 0;
      stat_clears++;
      if (cycle - clear_taken > 2) stat_clear_waits++;
      if (cycle - clear_taken > stat_clear_wait_max) stat_clear_wait_max = cycle - clear_taken;
      // taken, five cycles lost at most, then written and done (DR21)
      if (cycle - clear_taken > 7) begin
        error($sformatf("clear of bin %0d done %0d cycles after it was taken", clear_bin,
                        cycle - clear_taken));
      end
    endfunction

    // read data: the bits set up to the read cycle, less a bank written in the RAM read cycle
    function void check_reads(input sample_t s);
      foreach (reads[i]) begin
        int unsigned age = cycle - reads[i].issued;
        if (age == 1) begin
          if (set_now && set_bin_now == reads[i].bin && set_parity_now == reads[i].parity) begin
            reads[i].expected[set_page_now/64] = '0;
            reads[i].flag_kept = 1;
            stat_read_t3_kept++;
          end
        end else if (age == 2) begin
          bit set_here = set_now && set_bin_now == reads[i].bin && set_parity_now == reads[i].parity;
          if (set_here) stat_read_t2_kept++;
          if (s.nonempty[reads[i].parity][reads[i].bin] != (reads[i].flag_kept || set_here)) begin
            error($sformatf(
                  "flag of bin %0d parity %0d is %0d after the read",
                  reads[i].bin,
                  reads[i].parity,
                  s.nonempty[reads[i].parity][reads[i].bin]
                  ));
          end
        end
      end
      if (reads.size() != 0 && cycle - reads[0].issued == READ_LATENCY) begin
        read_t r = reads.pop_front();
        if (!s.rd_data_valid) error("read data missing");
        if ($isunknown({s.rd_words, s.rd_key, s.rd_slot})) error("unknown read data");
        if (s.rd_words !== r.expected) begin
          error($sformatf(
                "bin %0d parity %0d read %0h, expected %0h", r.bin, r.parity, s.rd_words, r.expected
                ));
        end
        if (r.live && (s.rd_key !== r.key || s.rd_slot !== r.slot)) begin
          error($sformatf(
                "bin %0d reverse entry %s/%0h, expected %s/%0h",
                r.bin,
                hex(
                    s.rd_key
                ),
                s.rd_slot,
                hex(
                    r.key
                ),
                r.slot
                ));
        end
        if (!r.live && s.rd_words != '0) error($sformatf("free bin %0d read with pages", r.bin));
        if (s.rd_words == '0) visit_closes[r.bin] = 1;
        on_read_data(r, s);
      end else if (s.rd_data_valid) begin
        error("read data with no read due");
      end
    endfunction

    // -----------------------------------------------------------------------------------------
    // handshakes of the cycle that just ended

    function void handshakes(input sample_t s);
      for (int lane = 0; lane < binmap_size::lanes; lane++) begin
        if (drive.desc_valid[lane]) begin
          desc_t d;
          d.key = drive.desc_key[lane];
          d.page = drive.desc_page[lane];
          d.parity = drive.desc_parity[lane];
          d.sent = cycle;
          pending.push_back(d);
          unresolved[guest_of(d.key)][d.parity]++;
        end
      end
      if (s.desc_left) credits++;
      if (drive.free_valid && s.free_ready) begin
        free_expect[cycle+FREE_LATENCY] = free_queue.pop_front();
      end
      if (drive.clr_valid && s.clr_ready) begin
        clear_pending = 1;
        clear_mask = drive.clr_mask;
        clear_bin = drive.clr_bin;
        clear_parity = drive.clr_parity;
        clear_taken = cycle;
        if (verbose) begin
          $display("cycle %0d: clear bin %0d parity %0d mask %0h", cycle, clear_bin, clear_parity,
                   clear_mask);
        end
        drain_state = DRAIN_CLEAR_WAIT;
      end
      if (drive.rd_valid) begin
        read_t r;
        r = '{default: 0};
        r.issued = cycle;
        r.bin = drive.rd_bin;
        r.parity = drive.rd_parity;
        r.expected = model.bits[r.parity][r.bin];
        r.live = model.bin_key.exists(r.bin);
        r.guest = visit_guest;
        if (r.live) begin
          r.key  = model.bin_key[r.bin];
          r.slot = model.bin_slot[r.bin];
        end
        reads.push_back(r);
        visit_opens[r.bin] = 1;
        stat_reads++;
        if (verbose) $display("cycle %0d: read bin %0d parity %0d", cycle, r.bin, r.parity);
      end
    endfunction

    // -----------------------------------------------------------------------------------------
    // epochs: a cut flips the parity of new descriptors and starts the drain of the old one

    function void run_epoch(input sample_t s);
      bit [MAX_GUESTS-1:0] cuts = cut_request;
      if (cut_period != 0 && cycle % cut_period == 0) cuts |= cut_guests;
      if ($urandom_range(9999) < guest_cut_rate) cuts[$urandom_range(guests-1)] = 1'b1;
      for (int g = 0; g < guests; g++) begin
        if (cuts[g] && !draining[g]) begin
          cut_request[g] = 0;
          old_parity[g] = cur_parity[g];
          cur_parity[g] = !cur_parity[g];
          draining[g] = drain_on;
          late_until[g] = cycle + late_cycles;
        end
      end
      for (int g = 0; g < guests; g++) begin
        bit flagged = 0;
        if (!draining[g]) continue;
        for (int b = 0; b < binmap_size::bin_count; b++) begin
          if (model.owned_by(b, g) && s.nonempty[old_parity[g]][b]) flagged = 1;
        end
        if (!flagged && unresolved[g][old_parity[g]] == 0 && cycle >= late_until[g] &&
            !visiting(g)) begin
          end_epoch(g, old_parity[g]);
          draining[g] = 0;
        end
      end
    endfunction

    // drain work of a guest from its read until its clear is done
    function bit visiting(input int unsigned guest);
      if (drain_state != DRAIN_IDLE && visit_guest == guest) return 1;
      foreach (reads[i]) if (reads[i].guest == guest) return 1;
      return 0;
    endfunction

    function void end_epoch(input int unsigned guest, input bit parity);
      for (int b = 0; b < binmap_size::bin_count; b++) begin
        if (model.owned_by(b, guest) && model.bits[parity][b] != '0)
          error($sformatf("bin %0d of guest %0d parity %0d left with pages", b, guest, parity));
      end
      begin
        bit written_pages [string] = model.written[guest][parity];
        bit reported_pages[string] = model.reported[guest][parity];
        foreach (reported_pages[name]) begin
          if (!written_pages.exists(name))
            error($sformatf("page %s reported, never written", name));
        end
        if (model.overflowed[guest][parity] == 0) begin
          foreach (written_pages[name]) begin
            if (!reported_pages.exists(name)) error($sformatf("page %s lost", name));
          end
        end
      end
      model.written[guest][parity].delete();
      model.reported[guest][parity].delete();
      model.overflowed[guest][parity] = 0;
      epochs++;
    endfunction

    // -----------------------------------------------------------------------------------------
    // drain: read a bin half, clear exactly what was read, then free the bin if both halves
    // are empty, without waiting for the free to be decided

    function void start_visit(input int unsigned bin, input bit parity);
      visit_guest = model.bin_key.exists(bin) ? guest_of(model.bin_key[bin]) : 0;
      drive.rd_valid = 1;
      drive.rd_bin = bin;
      drive.rd_parity = parity;
      visit_bin = bin;
      visit_parity = parity;
      visit_started = cycle;
      drain_state = DRAIN_READ;
    endfunction

    function void on_read_data(input read_t r, input sample_t s);
      for (int w = 0; w < BITMAP_WORDS; w++) begin
        for (int b = 0; b < 64; b++) begin
          if (s.rd_words[w][b]) begin
            model.reported[guest_of(s.rd_key)][r.parity][binmap_ref::page_name(s.rd_key, w*64+b)]
                = 1;
          end
        end
      end
      visit_words = s.rd_words;
      if (verbose) begin
        $display("cycle %0d: data bin %0d parity %0d words %0h key %s", cycle, r.bin, r.parity,
                 s.rd_words, hex(s.rd_key));
      end
      visit_key   = s.rd_key;
      visit_slot  = s.rd_slot;
      drain_state = (s.rd_words != '0) ? DRAIN_CLEAR : DRAIN_FREE;
    endfunction

    function void run_drain(input sample_t s);
      case (drain_state)
        DRAIN_CLEAR_WAIT: if (!clear_pending) drain_state = DRAIN_FREE;
        DRAIN_FREE: begin
          if (free_after_visit && !s.nonempty[0][visit_bin] && !s.nonempty[1][visit_bin]) begin
            free_req_t f = '{bin: visit_bin, key: visit_key, slot: visit_slot};
            free_queue.push_back(f);
            if ($urandom_range(99) < duplicate_free_rate) free_queue.push_back(f);
            old_frees.push_back(f);
            if (old_frees.size() > 64) void'(old_frees.pop_front());
          end
          drain_state = DRAIN_IDLE;
        end
        default: ;
      endcase
      if ($urandom_range(999) < stale_free_rate && old_frees.size() != 0) begin
        free_queue.push_back(old_frees[$urandom_range(old_frees.size()-1)]);
      end
      while (free_plan.size() != 0 && free_plan[0].cycle <= cycle) begin
        free_queue.push_back(free_plan.pop_front().req);
      end
    endfunction

    // -----------------------------------------------------------------------------------------
    // inputs of the next cycle

    function void choose(input sample_t s);
      drive.desc_valid = '0;
      drive.rd_valid = 0;
      drive.enable = enable;
      drive.ovf_sticky = ovf_sticky;
      drive.stall_limit = stall_limit;
      drive.draining = draining;
      drive.old_parity = old_parity;
      for (int g = 0; g < MAX_GUESTS; g++) begin
        drive.old_pending[g] = draining[g] && unresolved[g][old_parity[g]] != 0;
      end

      // descriptors, planned ones first, up to one per lane
      for (int lane = 0; lane < binmap_size::lanes && credits != 0; lane++) begin
        desc_t d;
        bit have = 0;
        if (desc_plan.size() != 0 && desc_plan[0].cycle <= cycle) begin
          d = desc_plan.pop_front().desc;
          have = 1;
        end else if (desc_sent < desc_total && key_pool.size() != 0 && $urandom_range(
                99
            ) < desc_rate) begin
          guest_t g;
          d.key = key_pool[$urandom_range(key_pool.size()-1)];
          d.page = $urandom_range(page_span - 1);
          g = guest_of(d.key);
          // writes of the old epoch still in the ingress pipeline come out first, in order
          d.parity = cur_parity[g];
          if (draining[g] && cycle < late_until[g] && $urandom_range(99) < late_rate) begin
            d.parity = old_parity[g];
          end else begin
            late_until[g] = cycle;
          end
          desc_sent++;
          have = 1;
        end
        if (have) begin
          drive.desc_valid[lane] = 1;
          drive.desc_key[lane] = d.key;
          drive.desc_page[lane] = d.page;
          drive.desc_parity[lane] = d.parity;
          credits--;
        end
      end

      if (drive.desc_valid == '1 && binmap_size::lanes > 1) stat_lane_pairs++;
      if (credits == 0) stat_credits_out++;

      // drain reads and clears, once the sweep is over
      if (s.init_done && drain_state == DRAIN_IDLE) begin
        if (visit_plan.size() != 0 && visit_plan[0].cycle <= cycle) begin
          timed_visit_t v = visit_plan.pop_front();
          start_visit(v.bin, v.parity);
        end else begin
          // the lowest draining guest with a flagged bin of its old parity, then any or the
          // lowest such bin
          int unsigned found[$];
          int unsigned g;
          for (g = 0; g < guests && found.size() == 0; g++) begin
            if (!draining[g]) continue;
            for (int b = 0; b < binmap_size::bin_count; b++)
            if (model.owned_by(b, g) && s.nonempty[old_parity[g]][b]) found.push_back(b);
          end
          if (found.size() != 0) begin
            start_visit(drain_random ? found[$urandom_range(found.size()-1)] : found[0],
                        old_parity[g-1]);
          end
        end
      end
      drive.clr_valid = (drain_state == DRAIN_CLEAR);
      if (drive.clr_valid) begin
        drive.clr_bin = visit_bin;
        drive.clr_parity = visit_parity;
        drive.clr_mask = visit_words;
      end

      drive.drain_idle = drain_quiet() && !drive.rd_valid && !drive.clr_valid;
      drive.free_valid = s.init_done && free_queue.size() != 0;
      if (drive.free_valid) begin
        drive.free_bin  = free_queue[0].bin;
        drive.free_key  = free_queue[0].key;
        drive.free_slot = free_queue[0].slot;
      end
    endfunction

    function void dump();
      $display("draining %0h, parity %0h, unresolved %0d/%0d, free bins %0d, flags %0h/%0h",
               draining, cur_parity, unresolved[0][0], unresolved[0][1], model.free_list.size(),
               prev.nonempty[0], prev.nonempty[1]);
      foreach (pending[i])
      $display("  waiting %s parity %0d", hex(pending[i].key), pending[i].parity);
      foreach (model.bin_key[b]) $display("  bin %0d key %s", b, hex(model.bin_key[b]));
    endfunction

    function void report(input string name);
      $display(
          "%s: %0d reads kept by a T3 set, %0d by a T2 set, %0d clears waited, %0d parks with a same-cycle free, %0d parks for a slot",
          name, stat_read_t3_kept, stat_read_t2_kept, stat_clear_waits, stat_wake_same_cycle,
          stat_slot_parks);
      $display(
          "%s: %0d hold discards, bins moved between guests %0d with equal and %0d with different parities, longest clear %0d cycles",
          name, stat_hold_discards, stat_owner_moves[1], stat_owner_moves[0],
          stat_clear_wait_max);
      $display(
          "%s: %0d descriptors, %0d sets, %0d allocations, %0d discards, %0d parks, %0d reads, %0d clears, %0d frees taken, %0d dropped, %0d epochs",
          name, lefts, stat_sets, stat_allocs, stat_discards, stat_parks, stat_reads, stat_clears,
          stat_frees_taken, stat_frees_dropped, epochs);
      $display("%s: %0d cycles with a descriptor in each lane, %0d with no credit left", name,
               stat_lane_pairs, stat_credits_out);
    endfunction
  endclass

endpackage
