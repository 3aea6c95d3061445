// Proof harness of the tracker core's bin map at eight bins and two guests
module nk_binmap_formal
  import nk_pkg::*;
#(
    localparam int unsigned GUESTS = 2,
    localparam int unsigned BINS = 8,
    localparam int unsigned SUBTABLES = 2,
    localparam int unsigned DEPTH = 4,
    localparam int unsigned STASH = 2,
    localparam int unsigned FIFO_DEPTH = 4,
    localparam int unsigned BIN_W = $clog2(BINS),
    localparam int unsigned ROW_W = $clog2(DEPTH),
    localparam int unsigned STASH_W = $clog2(STASH),
    localparam int unsigned SLOTS = SUBTABLES * DEPTH + STASH
) (
    input logic clk,

    // descriptors from the chassis ingress pipeline
    input logic desc_valid,
    input logic [GUEST_W-1:0] desc_guest,
    input logic [KEY_W-1:0] desc_key,
    input logic [PAGE_IDX_W-1:0] desc_page,
    input logic desc_parity,

    // tracker control
    input logic enable,
    input logic [MAX_GUESTS-1:0] ovf_sticky,
    input logic [31:0] stall_limit,
    input logic [MAX_GUESTS-1:0] draining,
    input logic [MAX_GUESTS-1:0] old_parity,
    input logic [MAX_GUESTS-1:0] old_pending,
    input logic drain_idle,
    input logic rd_valid,
    input logic [BIN_W-1:0] rd_bin,
    input logic rd_parity,
    input logic clr_valid,
    input logic [BIN_W-1:0] clr_bin,
    input logic clr_parity,
    input logic [BITMAP_WORDS-1:0][63:0] clr_mask,
    input logic free_valid,
    input logic [BIN_W-1:0] free_bin,
    input logic [TRK_KEY_W-1:0] free_key,
    input logic [3:0] free_slot
);

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  nk_desc_if desc ();
  nk_trk_if trk ();
  logic desc_left;

  assign desc.valid[0] = desc_valid;
  assign desc.guest[0] = desc_guest;
  assign desc.key[0] = desc_key;
  assign desc.page[0] = desc_page;
  assign desc.parity[0] = desc_parity;
  assign desc.pend_inc[0] = 1'b0;
  assign desc.pend_inc_guest[0] = '0;
  assign desc.pend_inc_parity[0] = 1'b0;
  assign desc.pend_drop[0] = 1'b0;
  assign desc.pend_drop_guest[0] = '0;
  assign desc.pend_drop_parity[0] = 1'b0;
  assign desc.pipe_busy = '0;

  assign trk.enable = enable;
  assign trk.ovf_sticky = ovf_sticky;
  assign trk.stall_limit = stall_limit;
  assign trk.draining = draining;
  assign trk.old_parity = old_parity;
  assign trk.old_pending = old_pending;
  assign trk.drain_idle = drain_idle;
  assign trk.rd_valid = rd_valid;
  assign trk.rd_bin = 8'(rd_bin);
  assign trk.rd_parity = rd_parity;
  assign trk.clr_valid = clr_valid;
  assign trk.clr_bin = 8'(clr_bin);
  assign trk.clr_parity = clr_parity;
  assign trk.clr_mask = clr_mask;
  assign trk.free_valid = free_valid;
  assign trk.free_bin = 8'(free_bin);
  assign trk.free_key = free_key;
  assign trk.free_slot = 10'(free_slot);

  nk_trk_core #(
      .GUESTS(GUESTS),
      .NUM_BINS(BINS),
      .NUM_SUBTABLES(SUBTABLES),
      .SUBTABLE_DEPTH(DEPTH),
      .STASH_ENTRIES(STASH),
      .DESC_FIFO_DEPTH(FIFO_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .desc(desc),
      .desc_left(desc_left),
      .trk(trk.core)
  );

  // Assumptions

  // The drain holds a free request until it is taken, and the chassis sends only writes of
  // the build's guests. Every other input is left free: any descriptor, any free request,
  // any read or clear that moves the non-empty flags, and any guest state.
  logic free_wait;
  logic [BIN_W-1:0] free_bin_q;
  logic [TRK_KEY_W-1:0] free_key_q;
  logic [3:0] free_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_wait <= 1'b0;
    end else begin
      free_wait <= free_valid && !trk.free_ready;
    end
    free_bin_q  <= free_bin;
    free_key_q  <= free_key;
    free_slot_q <= free_slot;
  end

  always_comb begin
    assume_guest : assume (32'(desc_guest) < GUESTS);
    if (rst_n && free_wait) begin
      assume_free_held :
      assume (free_valid && free_bin == free_bin_q && free_key == free_key_q &&
          free_slot == free_slot_q);
    end
  end

  // Slots and bins

  logic init_done;
  logic [SLOTS-1:0] slot_valid;
  logic [TRK_KEY_W-1:0] slot_key[SLOTS];
  logic [BIN_W-1:0] slot_bin[SLOTS];

  assign init_done = u_dut.init_done;

  // sub-table rows first, then the stash
  for (genvar t = 0; t < SUBTABLES; t++) begin : g_rows
    for (genvar r = 0; r < DEPTH; r++) begin : g_row
      assign {slot_valid[t*DEPTH+r], slot_key[t*DEPTH+r], slot_bin[t*DEPTH+r]} =
          u_dut.u_binmap.g_table[t].u_ram.mem[r];
    end
  end

  for (genvar e = 0; e < STASH; e++) begin : g_stash
    assign slot_valid[SUBTABLES*DEPTH+e] = u_dut.u_binmap.u_stash.valid[e];
    assign slot_key[SUBTABLES*DEPTH+e]   = u_dut.u_binmap.u_stash.key[e];
    assign slot_bin[SUBTABLES*DEPTH+e]   = u_dut.u_binmap.u_stash.bin[e];
  end

  // free list positions that hold a bin
  logic [BIN_W-1:0] fl_store[BINS];
  logic [BIN_W-1:0] fl_rd_ptr;
  logic [BIN_W-1:0] fl_wr_ptr;
  logic fl_full;
  logic [BIN_W:0] fl_count;
  logic [BINS-1:0] filled;

  assign fl_store  = u_dut.u_binmap.u_freelist.store;
  assign fl_rd_ptr = u_dut.u_binmap.u_freelist.rd_ptr;
  assign fl_wr_ptr = u_dut.u_binmap.u_freelist.wr_ptr;
  assign fl_full   = u_dut.u_binmap.u_freelist.full;
  assign fl_count  = fl_full ? (BIN_W + 1)'(BINS) : {1'b0, BIN_W'(fl_wr_ptr - fl_rd_ptr)};

  always_comb begin
    for (int p = 0; p < BINS; p++) begin
      filled[p] = (BIN_W + 1)'(BIN_W'(p - 32'(fl_rd_ptr))) < fl_count;
    end
  end

  // a bin popped at T2 is written into its slot at T3
  logic t3_alloc;
  logic t3_take;
  logic [BIN_W-1:0] t3_bin;

  assign t3_alloc = u_dut.u_binmap.t3_alloc;
  assign t3_take  = u_dut.u_binmap.t3_take;
  assign t3_bin   = u_dut.u_binmap.t3_bin;

  // Each bin has exactly one place: on the free list, owned by a slot, or between the pop
  // and the slot write. Written as at least one and no two, with a count of all places.
  logic [BINS-1:0] listed;
  logic [BINS-1:0] owned;
  logic [BINS-1:0] allocating;
  logic [BINS-1:0] one_place;
  logic keys_apart;
  logic bins_apart;
  logic list_apart;

  always_comb begin
    listed = '0;
    owned = '0;
    allocating = '0;
    for (int p = 0; p < BINS; p++) begin
      if (filled[p]) listed[fl_store[p]] = 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid[s]) owned[slot_bin[s]] = 1'b1;
    end
    if (t3_alloc) allocating[t3_bin] = 1'b1;
    for (int b = 0; b < BINS; b++) begin
      logic [2:0] place;
      place = {listed[b], owned[b], allocating[b]};
      one_place[b] = place != '0 && (place & (place - 1'b1)) == '0;
    end
  end

  // Owners: a bin owned by a slot belongs to the guest of the slot's key, a bin between its
  // pop and its slot write to the guest of T3's key, and a bin on the free list to none.
  localparam int unsigned KEY_TOP = TRK_KEY_W - 1;

  logic [BINS-1:0][GUEST_W-1:0] owner;
  logic owners_match;

  for (genvar b = 0; b < BINS; b++) begin : g_owner
    assign owner[b] = trk.owner[b];
  end

  always_comb begin
    owners_match = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid[s] && owner[slot_bin[s]] != slot_key[s][KEY_TOP-:GUEST_W]) begin
        owners_match = 1'b0;
      end
    end
    if (t3_alloc && owner[t3_bin] != u_dut.u_binmap.t3_key[KEY_TOP-:GUEST_W]) owners_match = 1'b0;
    for (int p = 0; p < BINS; p++) begin
      if (filled[p] && owner[fl_store[p]] != '0) owners_match = 1'b0;
    end
  end

  always_comb begin
    keys_apart = 1'b1;
    bins_apart = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = i + 1; j < SLOTS; j++) begin
        if (slot_valid[i] && slot_valid[j] && slot_key[i] == slot_key[j]) keys_apart = 1'b0;
        if (slot_valid[i] && slot_valid[j] && slot_bin[i] == slot_bin[j]) bins_apart = 1'b0;
      end
    end
    list_apart = 1'b1;
    for (int p = 0; p < BINS; p++) begin
      for (int q = p + 1; q < BINS; q++) begin
        if (filled[p] && filled[q] && fl_store[p] == fl_store[q]) list_apart = 1'b0;
      end
    end
  end

  // a key sits only in its hashed row of each sub-table
  logic [SUBTABLES*DEPTH-1:0] in_hashed_row;

  for (genvar t = 0; t < SUBTABLES; t++) begin : g_hash
    for (genvar r = 0; r < DEPTH; r++) begin : g_row
      logic [SUBTABLES-1:0][ROW_W-1:0] rows;

      nk_binmap_hash #(
          .NUM_SUBTABLES (SUBTABLES),
          .SUBTABLE_DEPTH(DEPTH)
      ) u_hash (
          .key(slot_key[t*DEPTH+r]),
          .row(rows)
      );

      assign in_hashed_row[t*DEPTH+r] = !slot_valid[t*DEPTH+r] || rows[t] == ROW_W'(r);
    end
  end

  // Pipeline consistency. T3 holds one decision, T4 the map write of the cycle before,
  // T2 the sub-table data and stash compare read while T4's write was landing, and T1 and
  // T2 the rows of their key or of their free request's slot.
  localparam int unsigned SLOT_NUM_W = $clog2(SLOTS);

  function automatic logic [SLOT_NUM_W-1:0] slot_number(input logic [3:0] slot);
    if (slot[3]) return SLOT_NUM_W'(SUBTABLES * DEPTH + int'(slot[STASH_W-1:0]));
    return SLOT_NUM_W'(int'(slot[2]) * DEPTH + int'(slot[ROW_W-1:0]));
  endfunction

  logic [SUBTABLES-1:0][ROW_W-1:0] t1_hash_row;
  logic [SUBTABLES-1:0][ROW_W-1:0] t2_hash_row;
  logic [SUBTABLES-1:0][ROW_W-1:0] t3_hash_row;

  nk_binmap_hash #(
      .NUM_SUBTABLES (SUBTABLES),
      .SUBTABLE_DEPTH(DEPTH)
  ) u_t1_hash (
      .key(u_dut.u_binmap.t1_key),
      .row(t1_hash_row)
  );

  nk_binmap_hash #(
      .NUM_SUBTABLES (SUBTABLES),
      .SUBTABLE_DEPTH(DEPTH)
  ) u_t2_hash (
      .key(u_dut.u_binmap.t2_key),
      .row(t2_hash_row)
  );

  nk_binmap_hash #(
      .NUM_SUBTABLES (SUBTABLES),
      .SUBTABLE_DEPTH(DEPTH)
  ) u_t3_hash (
      .key(u_dut.u_binmap.t3_key),
      .row(t3_hash_row)
  );

  logic [3:0] t1_slot;
  logic [3:0] t2_slot;
  logic [3:0] t3_slot;
  logic [3:0] t4_slot;
  logic [SLOT_NUM_W-1:0] t3_number;
  logic [SLOT_NUM_W-1:0] t4_number;
  logic t3_ok;
  logic t4_ok;
  logic t2_ok;
  logic t1_ok;

  assign t1_slot   = u_dut.u_binmap.t1_slot;
  assign t2_slot   = u_dut.u_binmap.t2_slot;
  assign t3_slot   = u_dut.u_binmap.t3_slot;
  assign t4_slot   = u_dut.u_binmap.t4_slot;
  assign t3_number = slot_number(t3_slot);
  assign t4_number = slot_number(t4_slot);

  always_comb begin
    logic candidate;
    t3_ok = u_dut.u_binmap.t3_map_wr == (t3_alloc || t3_take) && !(t3_alloc && t3_take) &&
        u_dut.u_binmap.t3_wvalid == t3_alloc;
    if (t3_take) begin
      t3_ok &= slot_valid[t3_number] && slot_key[t3_number] == u_dut.u_binmap.t3_key &&
          slot_bin[t3_number] == t3_bin;
    end
    candidate = t3_slot[3] || t3_hash_row[t3_slot[2]] == t3_slot[ROW_W-1:0];
    if (t3_alloc) begin
      t3_ok &= !slot_valid[t3_number] && candidate;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_valid[s] && slot_key[s] == u_dut.u_binmap.t3_key) t3_ok = 1'b0;
      end
    end
  end

  always_comb begin
    t4_ok = 1'b1;
    if (u_dut.u_binmap.t4_map_wr) begin
      t4_ok = slot_valid[t4_number] == u_dut.u_binmap.t4_wvalid;
      if (u_dut.u_binmap.t4_wvalid) begin
        t4_ok &= slot_key[t4_number] == u_dut.u_binmap.t4_key &&
            slot_bin[t4_number] == u_dut.u_binmap.t4_bin;
      end
    end
  end

  always_comb begin
    t2_ok = 1'b1;
    if (u_dut.u_binmap.t2_valid) begin
      for (int t = 0; t < SUBTABLES; t++) begin
        logic [ROW_W-1:0] row;
        row = u_dut.u_binmap.t2_row[t];
        if (row != (u_dut.u_binmap.t2_free ? t2_slot[ROW_W-1:0] : t2_hash_row[t])) t2_ok = 1'b0;
        if (!(u_dut.u_binmap.t4_map_wr && !t4_slot[3] && t4_slot[2] == 1'(t) &&
              t4_slot[ROW_W-1:0] == row) &&
            u_dut.u_binmap.table_rd_data[t] != {slot_valid[t*DEPTH+row],
                                                 slot_key[t*DEPTH+row],
                                                 slot_bin[t*DEPTH+row]}) begin
          t2_ok = 1'b0;
        end
      end
      for (int e = 0; e < STASH; e++) begin
        if (!(u_dut.u_binmap.t4_map_wr && t4_slot[3] && t4_slot[STASH_W-1:0] == STASH_W'(e)) &&
            (u_dut.u_binmap.t2_stash_valid[e] != slot_valid[SUBTABLES*DEPTH+e] ||
             u_dut.u_binmap.t2_stash_match[e] != (slot_valid[SUBTABLES*DEPTH+e] &&
             slot_key[SUBTABLES*DEPTH+e] == u_dut.u_binmap.t2_key))) begin
          t2_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    t1_ok = 1'b1;
    if (u_dut.u_binmap.t1_valid) begin
      for (int t = 0; t < SUBTABLES; t++) begin
        if (u_dut.u_binmap.t1_row[t] !=
            (u_dut.u_binmap.t1_free ? t1_slot[ROW_W-1:0] : t1_hash_row[t])) begin
          t1_ok = 1'b0;
        end
      end
    end
  end

  // the sweep clears rows in order while nothing is issued and the free list is full
  logic init_shape;

  always_comb begin
    init_shape = !u_dut.u_binmap.t0_valid && !u_dut.u_binmap.t1_valid &&
        !u_dut.u_binmap.t2_valid && !u_dut.u_binmap.t3_map_wr && !u_dut.u_binmap.t4_map_wr &&
        !t3_alloc && !t3_take && u_dut.u_binmap.u_stash.valid == '0 && fl_full &&
        fl_rd_ptr == fl_wr_ptr && owner == '0;
    for (int b = 0; b < BINS; b++) begin
      if (fl_store[(32'(fl_rd_ptr)+b)%BINS] != BIN_W'(b)) init_shape = 1'b0;
    end
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int r = 0; r < DEPTH; r++) begin
        if (32'(u_dut.init_addr) > r && slot_valid[t*DEPTH+r]) init_shape = 1'b0;
      end
    end
  end

  // bins with a flag set or a drain visit open in the cycle of each T2 decision
  logic [BINS-1:0] free_blocked;

  always_ff @(posedge clk) begin
    free_blocked <= u_dut.nonempty[0] | u_dut.nonempty[1] | u_dut.visit_open;
  end

  // Properties

  always_comb begin
    if (rst_n && !init_done) begin
      sweep_before_issue : assert (init_shape);
    end
    if (rst_n && init_done) begin
      key_owns_one_bin : assert (keys_apart);
      bin_owned_once : assert (bins_apart);
      bin_one_owner : assert (owners_match);
      free_list_not_owned : assert ((listed & (owned | allocating)) == '0);
      free_list_unique : assert (list_apart);
      bin_freed_once : assert (!t3_take || !listed[t3_bin]);
      bin_freed_idle : assert (!t3_take || !free_blocked[t3_bin]);
      bin_one_place : assert (one_place == '1);
      decision_consistent : assert (t3_ok);
      write_landed : assert (t4_ok);
      read_consistent : assert (t2_ok);
      rows_consistent : assert (t1_ok);
      free_list_pointers : assert (!fl_full || fl_rd_ptr == fl_wr_ptr);
      keys_in_hashed_rows : assert (in_hashed_row == '1);
      bin_total : assert (32'(fl_count) + $countones(slot_valid) + 32'(t3_alloc) == BINS);
    end
  end

  // Reachability of the cases above

  logic dropped_free;

  assign dropped_free = u_dut.u_binmap.t2_valid && u_dut.u_binmap.t2_free &&
      !u_dut.u_binmap.free_take;

  // full pool: every bin in a slot, and each guest owns at least one
  logic [BINS-1:0] guest1_bins;
  logic pool_full_two_guests;

  always_comb begin
    for (int b = 0; b < BINS; b++) guest1_bins[b] = owner[b] == GUEST_W'(1);
  end

  assign pool_full_two_guests = fl_count == '0 && !t3_alloc && (owned & guest1_bins) != '0 &&
      (owned & ~guest1_bins) != '0;

  // Guest 0 drains with a bin of its old parity still flagged, while a write of guest 1's
  // current epoch waits parked for a bin. Every write of a guest that is not draining is of
  // its current epoch, and a draining guest's current parity is the one that is not old.
  logic guest0_drain_work;
  logic guest1_new_write_waits;

  always_comb begin
    guest0_drain_work = 1'b0;
    for (int b = 0; b < BINS; b++) begin
      if (owned[b] && !guest1_bins[b] && u_dut.nonempty[old_parity[0]][b]) begin
        guest0_drain_work = 1'b1;
      end
    end
  end

  // Yosys cannot read an enum constant by hierarchical name, so PARK_WAIT is given as 1.
  assign guest1_new_write_waits = 2'(u_dut.u_binmap.park_state) == 2'd1 &&
      u_dut.u_binmap.park_guest == GUEST_W'(1) &&
      (!draining[1] || u_dut.u_binmap.park_parity != old_parity[1]);

  always_comb begin
    if (rst_n && init_done) begin
      cover_stash_alloc : cover (t3_alloc && t3_slot[3]);
      cover_free_taken : cover (t3_take);
      cover_free_dropped : cover (dropped_free && u_dut.u_binmap.free_match);
      cover_free_dropped_open :
      cover (dropped_free && u_dut.u_binmap.free_match &&
             !u_dut.nonempty[0][u_dut.u_binmap.t2_bin] &&
             !u_dut.nonempty[1][u_dut.u_binmap.t2_bin]);
      cover_second_free_dropped :
      cover (dropped_free && t3_take && u_dut.u_binmap.t2_bin == t3_bin);
      cover_park : cover (u_dut.u_binmap.park_now);
      cover_pool_empty : cover (fl_count == '0);
      cover_two_guests :
      cover (t3_alloc && u_dut.u_binmap.t3_key[KEY_TOP-:GUEST_W] == 1 && owned != '0 &&
             owner[slot_bin[0]] == 0 && slot_valid[0]);
      cover_pool_full_two_guests : cover (pool_full_two_guests);
      cover_pool_full_drain_wait :
      cover (pool_full_two_guests && draining[0] && guest0_drain_work && guest1_new_write_waits);
    end
  end

endmodule
