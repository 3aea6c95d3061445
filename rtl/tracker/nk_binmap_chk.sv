// Assertions for nk_binmap, with a shadow of the slots and the free list
module nk_binmap_chk #(
    parameter int unsigned NUM_BINS = 256,
    parameter int unsigned NUM_SUBTABLES = 4,
    parameter int unsigned SUBTABLE_DEPTH = 128,
    parameter int unsigned STASH_ENTRIES = 8,
    localparam int unsigned BIN_W = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1,
    localparam int unsigned ROW_W = (SUBTABLE_DEPTH > 1) ? $clog2(SUBTABLE_DEPTH) : 1,
    localparam int unsigned SUB_W = (NUM_SUBTABLES > 1) ? $clog2(NUM_SUBTABLES) : 1,
    localparam int unsigned STASH_W = (STASH_ENTRIES > 1) ? $clog2(STASH_ENTRIES) : 1,
    localparam int unsigned INDEX_W = (ROW_W > STASH_W) ? ROW_W : STASH_W,
    localparam int unsigned SLOT_W = 1 + SUB_W + INDEX_W
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic desc_valid,
    input logic enable,
    input logic grant_free,
    input logic grant_lookup,
    input logic t0_valid,
    input logic t1_valid,
    input logic t2_valid,
    input logic t2_free,
    input logic lookup_hit,
    input logic lookup_alloc,
    input logic lookup_discard,
    input logic park_now,
    input logic free_take,
    input logic [NUM_SUBTABLES-1:0] table_match,
    input logic [STASH_ENTRIES-1:0] stash_fwd_match,
    input logic t3_map_wr,
    input logic t3_wvalid,
    input logic [nk_pkg::TRK_KEY_W-1:0] t3_key,
    input logic [BIN_W-1:0] t3_bin,
    input logic [SLOT_W-1:0] slot_bits,
    input logic fl_pop,
    input logic fl_empty,
    input logic [BIN_W-1:0] fl_head,
    input logic desc_commit,
    input logic desc_rewind,
    input logic free_valid,
    input logic free_ready,
    input logic [BIN_W-1:0] free_bin,
    input logic [nk_pkg::TRK_KEY_W-1:0] free_key,
    input logic [SLOT_W-1:0] free_slot,
    input logic free_done,
    input logic parked,
    input logic park_start,
    input logic rev_rd_en,
    input logic [BIN_W-1:0] rev_rd_bin,
    input logic t3_alloc,
    input logic t3_take,
    input logic bubble,
    input logic wait_discard,
    input logic hold_discard,
    input logic stall_expired,
    input logic [nk_pkg::MAX_GUESTS-1:0] ovf_sticky,
    input logic [nk_pkg::GUEST_W-1:0] park_guest
);

  localparam int unsigned KEY_W = nk_pkg::TRK_KEY_W;
  localparam int unsigned GUEST_W = nk_pkg::GUEST_W;

  localparam int unsigned TABLE_SLOTS = NUM_SUBTABLES * SUBTABLE_DEPTH;
  localparam int unsigned SLOTS = TABLE_SLOTS + STASH_ENTRIES;
  localparam int unsigned SHADOW_W = $clog2(SLOTS);

  // shadow of the bin map, written when T3 writes
  logic [SLOTS-1:0] shadow_valid;
  logic [KEY_W-1:0] shadow_key[SLOTS];
  logic [NUM_BINS-1:0] bin_owned;
  logic [NUM_BINS-1:0] bin_free;
  int unsigned frees_pending;

  // guest that last freed each bin
  logic [NUM_BINS-1:0] bin_freed_once;
  logic [GUEST_W-1:0] bin_freed_by[NUM_BINS];

  logic [NUM_SUBTABLES-1:0][ROW_W-1:0] t3_rows;
  logic [SHADOW_W-1:0] t3_index;
  logic alloc_candidate;
  logic alloc_key_known;
  logic alloc_slot_taken;
  logic take_matches;

  nk_binmap_hash #(
      .NUM_SUBTABLES (NUM_SUBTABLES),
      .SUBTABLE_DEPTH(SUBTABLE_DEPTH)
  ) u_hash (
      .key(t3_key),
      .row(t3_rows)
  );

  function automatic logic [SHADOW_W-1:0] shadow_index(input logic [SLOT_W-1:0] slot);
    if (slot[SLOT_W-1]) return SHADOW_W'(TABLE_SLOTS + int'(slot[STASH_W-1:0]));
    return SHADOW_W'(int'(slot[INDEX_W+:SUB_W]) * SUBTABLE_DEPTH + int'(slot[ROW_W-1:0]));
  endfunction

  // a key can only sit in one of its hashed rows or in the stash
  always_comb begin
    t3_index = shadow_index(slot_bits);
    alloc_candidate = slot_bits[SLOT_W-1];
    alloc_key_known = 1'b0;
    for (int t = 0; t < NUM_SUBTABLES; t++) begin
      logic [SHADOW_W-1:0] index;
      index = SHADOW_W'(t * SUBTABLE_DEPTH + int'(t3_rows[t]));
      if (slot_bits == SLOT_W'({1'b0, SUB_W'(t), INDEX_W'(t3_rows[t])})) alloc_candidate = 1'b1;
      if (shadow_valid[index] && shadow_key[index] == t3_key) alloc_key_known = 1'b1;
    end
    for (int e = 0; e < STASH_ENTRIES; e++) begin
      if (shadow_valid[TABLE_SLOTS+e] && shadow_key[TABLE_SLOTS+e] == t3_key) begin
        alloc_key_known = 1'b1;
      end
    end
    alloc_slot_taken = shadow_valid[t3_index];
    take_matches = shadow_valid[t3_index] && shadow_key[t3_index] == t3_key;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      bin_owned <= '0;
      bin_free <= '1;
      bin_freed_once <= '0;
      frees_pending <= 0;
    end else begin
      if (fl_pop) bin_free[fl_head] <= 1'b0;
      if (t3_map_wr && t3_wvalid) begin
        shadow_valid[t3_index] <= 1'b1;
        shadow_key[t3_index] <= t3_key;
        bin_owned[t3_bin] <= 1'b1;
      end else if (t3_map_wr) begin
        shadow_valid[t3_index] <= 1'b0;
        bin_owned[t3_bin] <= 1'b0;
        bin_free[t3_bin] <= 1'b1;
        bin_freed_once[t3_bin] <= 1'b1;
        bin_freed_by[t3_bin] <= t3_key[KEY_W-1-:GUEST_W];
      end
      frees_pending <= frees_pending + 32'(free_valid && free_ready) - 32'(free_done);
    end
  end

  // ownership
  a_key_once :
  assert property (@(posedge clk) disable iff (!rst_n) t3_map_wr && t3_wvalid |-> !alloc_key_known)
  else $error("key allocated a second slot");

  a_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) t3_map_wr && t3_wvalid |-> alloc_candidate)
  else $error("key allocated outside its rows and the stash");

  a_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n) t3_map_wr && t3_wvalid |-> !alloc_slot_taken)
  else $error("allocation into a filled slot");

  a_bin_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      t3_map_wr && t3_wvalid |-> !bin_owned[t3_bin] && !bin_free[t3_bin])
  else $error("bin owned twice, or owned while on the free list");

  a_take_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      t3_map_wr && !t3_wvalid |-> take_matches && bin_owned[t3_bin] && !bin_free[t3_bin])
  else $error("free of a slot that does not map its key to its bin");

  a_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n) fl_pop |-> !fl_empty && bin_free[fl_head])
  else $error("free list gave a bin that is not free");

  a_hit_once :
  assert property (@(posedge clk) disable iff (!rst_n) t2_valid && !t2_free |-> $onehot0(
      {table_match, stash_fwd_match}
  ))
  else $error("key found in two slots");

  a_reverse_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rev_rd_en |-> !(t3_alloc && t3_bin == rev_rd_bin))
  else $error("drain read of a bin in the cycle it is allocated");

  // T2 never takes the bin that T3 puts back on the free list in the same cycle
  a_freed_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n) !(fl_pop && t3_take && fl_head == t3_bin))
  else $error("bin freed and allocated in one cycle");

  // pipeline
  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_free && grant_lookup))
  else $error("two operations issued in one cycle");

  a_no_issue_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !grant_free && !grant_lookup && !t0_valid && !t1_valid && !t2_valid)
  else $error("operation issued before the initialization sweep ended");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {lookup_hit, lookup_alloc, lookup_discard, park_now, free_take}
  ))
  else $error("two outcomes for one operation");

  a_rewind_on_park :
  assert property (@(posedge clk) disable iff (!rst_n) desc_rewind == park_now)
  else $error("FIFO rewound without a park");

  a_commit_not_parked :
  assert property (@(posedge clk) disable iff (!rst_n) !(desc_commit && desc_rewind))
  else $error("parked lookup committed");

  a_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) bubble |-> !grant_lookup)
  else $error("lookup issued in a bubble");

  a_hold_discard_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) hold_discard |-> wait_discard && desc_commit)
  else $error("hold discard without the discard of the waiting lookup");

  a_park_start :
  assert property (@(posedge clk) disable iff (!rst_n) park_start |-> parked && !$past(parked))
  else $error("park start outside a new parking episode");

  // free request handshake
  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !free_ready |=> free_valid && $stable(
      {free_bin, free_key, free_slot}
  ))
  else $error("free request dropped or changed before it was taken");

  a_free_done :
  assert property (@(posedge clk) disable iff (!rst_n) free_done |-> frees_pending != 0)
  else $error("free done without a request");

  // cover points of the test plan
  c_lookup_bubble :
  cover property (@(posedge clk) disable iff (!rst_n) init_done && bubble && desc_valid && !parked);

  // The discard comes from the hold alone, with tracking on, so the epoch declares overflow.
  c_hold_discard :
  cover property (@(posedge clk) disable iff (!rst_n)
      hold_discard && enable && !stall_expired && !ovf_sticky[park_guest]);

  c_bin_handover :
  cover property (@(posedge clk) disable iff (!rst_n)
      t3_map_wr && t3_wvalid && bin_freed_once[t3_bin] &&
      bin_freed_by[t3_bin] != t3_key[KEY_W-1-:GUEST_W]);

endmodule

bind nk_binmap nk_binmap_chk #(
    .NUM_BINS(NUM_BINS),
    .NUM_SUBTABLES(NUM_SUBTABLES),
    .SUBTABLE_DEPTH(SUBTABLE_DEPTH),
    .STASH_ENTRIES(STASH_ENTRIES)
) u_chk (.*);
