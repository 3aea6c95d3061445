// Occupancy of the tracker's bin map: four hashed sub-tables and the stash

typedef class nk_trk_model;
typedef class nk_epoch_log;

// row hashes, [sub-table][row bit], typed from the interface specification
localparam bit [48:0] BIN_ROW_HASH[4][7] = '{
    '{49'h1_6A5B_3C91_D7E4, 49'h0_DF08_6B2D_94C3, 49'h1_BC7E_A015_6F29, 49'h0_4B93_F4C6_2E35,
      49'h1_ED61_58B7_A3F0, 49'h0_95CA_E932_0D8B, 49'h1_3E24_7D9F_C156},
    '{49'h0_DA7F_C2E5_3B90, 49'h1_B359_0E8C_D74A, 49'h1_4CE6_9B41_A58F, 49'h1_EF1B_D673_08C4,
      49'h0_5690_2AFD_E57B, 49'h1_38A4_E15C_97D2, 49'h0_8753_B8A6_4CE1},
    '{49'h1_A5D8_41F3_6A9C, 49'h0_5B2E_976A_C035, 49'h0_FA60_C5D9_1EA7, 49'h1_4E9D_3A27_F458,
      49'h0_B1F5_6C08_B2AD, 49'h1_DC4B_F093_5D6E, 49'h1_2687_1E4A_C9F3},
    '{49'h1_FD3C_8F61_4A27, 49'h1_4A86_D3B9_72E4, 49'h0_AE5A_0B7C_E819, 49'h1_9395_E64F_03BA,
      49'h1_34E1_7A28_D6C5, 49'h0_CF70_29D5_B84E, 49'h0_6B0F_C4E3_6571}
};

// The model replays allocations in ingress order and frees a key once no open or draining
// epoch of its guest holds its region. A slot is certain only when no drain may have freed
// its key and no key of unsure place could sit there, so predictions hold outside drains.
class nk_bin_map;
  localparam int TABLES = 4;
  localparam int ROWS = 128;
  localparam int ROW_BITS = 7;
  localparam int STASH = 8;
  localparam int CANDIDATES = TABLES + STASH;
  localparam int SLOTS = TABLES * ROWS + STASH;
  // A drain frees its bins before its completion record enters LP, but a write decoded
  // just before the record is seen on TX may reach the map after it, so the frees count
  // as in flight for this long after the record.
  localparam int FREE_SETTLE = 32;

  typedef enum int {
    SLOT_EMPTY,
    SLOT_TAKEN,
    SLOT_OPEN
  } slot_state_e;

  typedef enum int {
    TAKES,
    WAITS,
    EITHER
  } verdict_e;

  bit used[SLOTS];
  bit [48:0] key_at[SLOTS];
  // slot of every key that holds a bin, -1 for one the model could not place
  int place[bit [48:0]];
  // keys whose slot the model may have wrong, or that may hold no bin at all
  bit unsure[bit [48:0]];
  // keys of parked writes cut while another guest drained, held until their epoch drains
  int maybe_epoch[bit [48:0]];
  longint now;

  // counts for the tests
  int unsigned predicted_waits;
  int unsigned open_verdicts;

  function void clear();
    foreach (used[slot]) used[slot] = 0;
    place.delete();
    unsure.delete();
    maybe_epoch.delete();
    predicted_waits = 0;
    open_verdicts = 0;
  endfunction

  static function bit [6:0] row_of(int table_index, bit [48:0] key);
    bit [6:0] row;
    for (int b = 0; b < ROW_BITS; b++) row[b] = ^(key & BIN_ROW_HASH[table_index][b]);
    return row;
  endfunction

  static function bit [48:0] key_of(int unsigned guest, bit [45:0] region);
    return {3'(guest), region};
  endfunction

  // slots a key may take, in allocation order
  static function int candidate(bit [48:0] key, int index);
    if (index < TABLES) return index * ROWS + row_of(index, key);
    return TABLES * ROWS + index - TABLES;
  endfunction

  static function bit could_hold(bit [48:0] key, int slot);
    if (slot >= TABLES * ROWS) return 1;
    return row_of(slot / ROWS, key) == slot % ROWS;
  endfunction

  static function bit in_flight(nk_epoch_log log, longint at_cycle);
    if (!log.closed) return 0;
    return !log.completed || (log.crec_time >= 0 && at_cycle < log.crec_time + FREE_SETTLE);
  endfunction

  // Held by the current epoch, or only by a drain that may already have freed it (leaving)
  function void holding(nk_trk_model trk, bit [48:0] key, output bit held, output bit leaving);
    nk_trk_model own = trk.guests[key[48:46]];
    bit current = own.logs.exists(own.epoch) && own.logs[own.epoch].regions.exists(key[45:0]);
    bit draining = 0;
    if (own.epoch > 0 && own.logs.exists(own.epoch - 1)) begin
      nk_epoch_log closing = own.logs[own.epoch-1];
      if (in_flight(closing, now) &&
          (closing.regions.exists(key[45:0]) ||
           maybe_epoch.exists(key) && maybe_epoch[key] == closing.number))
        draining = 1;
    end
    held = current || draining;
    leaving = !current && draining;
  endfunction

  function void free(bit [48:0] key);
    if (place[key] >= 0) used[place[key]] = 0;
    place.delete(key);
    unsure.delete(key);
    maybe_epoch.delete(key);
  endfunction

  function void sync(nk_trk_model trk);
    bit [48:0] gone[$];
    foreach (place[key]) begin
      bit held;
      bit leaving;
      holding(trk, key, held, leaving);
      if (!held) gone.push_back(key);
    end
    foreach (gone[i]) free(gone[i]);
  endfunction

  // Whether a key still holds its slot. Frees are applied lazily, so every key that has lost
  // its bin is let go before a new one is placed.
  function bit placed(nk_trk_model trk, bit [48:0] key);
    if (place.exists(key)) begin
      bit held;
      bit leaving;
      holding(trk, key, held, leaving);
      if (held) return 1;
    end
    sync(trk);
    return 0;
  endfunction

  function slot_state_e state_of(nk_trk_model trk, int slot);
    if (used[slot]) begin
      bit held;
      bit leaving;
      holding(trk, key_at[slot], held, leaving);
      return (leaving || unsure.exists(key_at[slot])) ? SLOT_OPEN : SLOT_TAKEN;
    end
    foreach (unsure[key]) if (could_hold(key, slot)) return SLOT_OPEN;
    return SLOT_EMPTY;
  endfunction

  // Whether a key without a bin finds a slot. It waits only when all twelve slots surely
  // hold other keys.
  function verdict_e verdict(nk_trk_model trk, bit [48:0] key);
    bit open;
    for (int i = 0; i < CANDIDATES; i++) begin
      slot_state_e state = state_of(trk, candidate(key, i));
      if (state == SLOT_EMPTY) return TAKES;
      if (state == SLOT_OPEN) open = 1;
    end
    return open ? EITHER : WAITS;
  endfunction

  // First empty slot in the model. Its place is certain when every slot before it surely
  // holds a key and it is surely empty.
  function void take(nk_trk_model trk, bit [48:0] key, bit sure);
    for (int i = 0; i < CANDIDATES; i++) begin
      int slot = candidate(key, i);
      slot_state_e state = state_of(trk, slot);
      if (used[slot]) begin
        if (state != SLOT_TAKEN) sure = 0;
        continue;
      end
      if (state != SLOT_EMPTY) sure = 0;
      used[slot] = 1;
      key_at[slot] = key;
      place[key] = slot;
      if (!sure) unsure[key] = 1;
      return;
    end
    place[key] = -1;
    unsure[key] = 1;
  endfunction

  // A recorded write of a guest to a region. Returns 0 when the model cannot tell whether
  // the write waited for a slot. Behind a parked write, or in a form that may be the
  // window's old translation, the write's key takes an unsure place.
  function bit write(nk_trk_model trk, int unsigned guest, bit [45:0] region, bit sure);
    bit [48:0] key = key_of(guest, region);
    verdict_e result;
    if (placed(trk, key)) begin
      bit held;
      bit leaving;
      // a drain may have freed its bin, and the write then took a slot anew
      holding(trk, key, held, leaving);
      if (leaving) unsure[key] = 1;
      return 1;
    end
    result = verdict(trk, key);
    take(trk, key, sure && result == TAKES);
    if (result != TAKES) open_verdicts++;
    return result == TAKES;
  endfunction

  // a write to a region without a bin that surely waits for a slot
  function bit waits(nk_trk_model trk, int unsigned guest, bit [45:0] region);
    bit [48:0] key = key_of(guest, region);
    if (placed(trk, key)) return 0;
    return verdict(trk, key) == WAITS;
  endfunction

  // Parked writes of guests not cut, after cuts of one cycle that free bins: in order, each
  // gets a bin when one of its slots is empty or holds a key that a drain frees, and none
  // after the first that does not. Unsure slots count as free, and the write is then
  // counted open.
  function void settle(nk_trk_model trk, nk_expect parked[$], bit [45:0] regions[$],
                       bit [MAX_GUESTS-1:0] cut_now, bit frees, output bit proceeds[$]);
    bit blocked = !frees;
    proceeds.delete();
    sync(trk);
    foreach (parked[i]) begin
      bit [48:0] key = key_of(parked[i].guest, regions[i]);
      bit free_slot;
      bit open;
      proceeds.push_back(0);
      if (cut_now[parked[i].guest] || blocked) continue;
      if (place.exists(key)) begin
        proceeds[i] = 1;
        continue;
      end
      for (int c = 0; c < CANDIDATES; c++) begin
        int slot = candidate(key, c);
        bit held;
        bit leaving;
        if (!used[slot]) begin
          free_slot = 1;
          break;
        end
        holding(trk, key_at[slot], held, leaving);
        if (leaving) begin
          free_slot = 1;
          break;
        end
        if (unsure.exists(key_at[slot])) open = 1;
      end
      if (!free_slot && !open) begin
        blocked = 1;
        continue;
      end
      if (!free_slot) open_verdicts++;
      proceeds[i] = 1;
      take(trk, key, 0);
    end
  endfunction

  // a parked write cut while another guest drained may or may not take a bin in its epoch
  function void maybe_take(nk_trk_model trk, int unsigned guest, bit [45:0] region,
                           int unsigned number);
    bit [48:0] key = key_of(guest, region);
    if (place.exists(key)) return;
    take(trk, key, 0);
    maybe_epoch[key] = number;
  endfunction

  // guests whose keys sit in the slots of a key
  function bit [MAX_GUESTS-1:0] holders(bit [48:0] key);
    bit [MAX_GUESTS-1:0] guests;
    for (int i = 0; i < CANDIDATES; i++) begin
      int slot = candidate(key, i);
      if (used[slot]) guests[key_at[slot][48:46]] = 1;
    end
    return guests;
  endfunction

  function string describe(bit [48:0] key);
    string text = $sformatf("key %013h (guest %0d, window %0d, region %011h):", key, key[48:46],
                            key[45:43], key[42:0]);
    for (int i = 0; i < CANDIDATES; i++) begin
      int slot = candidate(key, i);
      string where = (i < TABLES) ? $sformatf("sub-table %0d row %0d", i, slot % ROWS) :
          $sformatf("stash %0d", i - TABLES);
      text = {text, $sformatf(" %s %s", where, used[slot] ?
                              $sformatf("%013h%s", key_at[slot],
                                        unsure.exists(key_at[slot]) ? " (unsure)" : "") :
                              "empty")};
      if (i != CANDIDATES - 1) text = {text, ","};
    end
    return text;
  endfunction
endclass
