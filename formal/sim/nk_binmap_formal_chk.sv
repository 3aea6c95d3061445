// Simulation twins of the bin map proofs
module nk_binmap_formal_chk #(
    parameter  int unsigned NUM_BINS = 256,
    localparam int unsigned BIN_W    = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1,
    localparam int unsigned GUEST_W  = nk_pkg::GUEST_W,
    localparam int unsigned GUESTS   = nk_pkg::MAX_GUESTS,
    localparam int unsigned KEY_W    = nk_pkg::TRK_KEY_W
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic fl_pop,
    input logic [BIN_W-1:0] fl_head,
    input logic fl_push,
    input logic [BIN_W-1:0] fl_push_bin,
    input logic [BIN_W-1:0] fl_rd_ptr,
    input logic [BIN_W-1:0] fl_wr_ptr,
    input logic fl_full,
    input logic t3_map_wr,
    input logic t3_wvalid,
    input logic t3_alloc,
    input logic t3_take,
    input logic [BIN_W-1:0] t3_bin,
    input logic [KEY_W-1:0] t3_key,
    input logic [NUM_BINS-1:0][GUEST_W-1:0] owner,
    input logic [1:0][NUM_BINS-1:0] nonempty,
    input logic [GUESTS-1:0] draining,
    input logic [GUESTS-1:0] old_parity,
    input logic [1:0] park_state,
    input logic [GUEST_W-1:0] park_guest,
    input logic park_parity
);

  // keys that own a bin, and the key of each owned bin, from the map writes at T3
  int unsigned key_bins[logic [KEY_W-1:0]];
  logic [KEY_W-1:0] bin_key[int unsigned];

  logic [KEY_W-1:0] freed_key;

  always @(posedge clk) begin
    if (!rst_n) begin
      key_bins.delete();
      bin_key.delete();
    end else if (t3_alloc) begin
      key_bins[t3_key] = key_bins.exists(t3_key) ? key_bins[t3_key] + 1 : 1;
      bin_key[int'(t3_bin)] = t3_key;
    end else if (t3_take && bin_key.exists(int'(t3_bin))) begin
      freed_key = bin_key[int'(t3_bin)];
      if (key_bins[freed_key] <= 1) key_bins.delete(freed_key);
      else key_bins[freed_key] = key_bins[freed_key] - 1;
      bin_key.delete(int'(t3_bin));
    end
  end

  function automatic bit owners_match();
    foreach (bin_key[b]) begin
      if (owner[b] != bin_key[b][KEY_W-1-:GUEST_W]) return 0;
    end
    return 1;
  endfunction

  // bins on the free list and slots that own a bin, from what enters and leaves each
  logic [NUM_BINS-1:0][1:0] copies;
  logic [NUM_BINS-1:0] listed;
  int unsigned owned_slots;
  logic [BIN_W:0] fl_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BINS; b++) copies[b] <= 2'd1;
      owned_slots <= 0;
    end else begin
      for (int b = 0; b < NUM_BINS; b++) begin
        copies[b] <= copies[b] - 2'(fl_pop && fl_head == BIN_W'(b)) +
            2'(fl_push && fl_push_bin == BIN_W'(b));
      end
      owned_slots <= owned_slots + 32'(t3_map_wr && t3_wvalid) - 32'(t3_map_wr && !t3_wvalid);
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BINS; b++) listed[b] = copies[b] != '0;
  end

  assign fl_count = fl_full ? (BIN_W + 1)'(NUM_BINS) : {1'b0, BIN_W'(fl_wr_ptr - fl_rd_ptr)};

  a_free_list_unique :
  assert property (@(posedge clk) disable iff (!rst_n) (copies & {NUM_BINS{2'b10}}) == '0);

  a_bin_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !t3_take || !listed[t3_bin]);

  a_free_list_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) !fl_full || fl_rd_ptr == fl_wr_ptr);

  a_key_owns_one_bin :
  assert property (@(posedge clk) disable iff (!rst_n) t3_alloc |-> !key_bins.exists(t3_key));

  a_bin_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) owners_match());

  a_bin_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done || 32'(fl_count) + owned_slots + 32'(t3_alloc) == NUM_BINS);

  // Full pool with bins of two guests, and that pool while one guest drains a flagged bin of
  // its old parity and a write of another guest's current epoch waits parked for a bin
  logic pool_full;
  logic park_wait;

  // the bin map's PARK_WAIT, its second park state
  assign park_wait = park_state == 2'd1;
  logic two_guests;
  logic [GUESTS-1:0] drain_work;

  assign pool_full = init_done && fl_count == '0 && !t3_alloc;

  always_comb begin
    two_guests = 1'b0;
    drain_work = '0;
    for (int b = 0; b < NUM_BINS; b++) begin
      if (owner[b] != owner[0]) two_guests = 1'b1;
      if (draining[owner[b]] && nonempty[old_parity[owner[b]]][b]) drain_work[owner[b]] = 1'b1;
    end
  end

  c_pool_full_two_guests : cover property (@(posedge clk) disable iff (!rst_n)
      pool_full && two_guests);

  c_pool_full_drain_wait : cover property (@(posedge clk) disable iff (!rst_n)
      pool_full && two_guests && park_wait &&
      (!draining[park_guest] || park_parity != old_parity[park_guest]) &&
      (drain_work & ~(GUESTS'(1) << park_guest)) != '0);

endmodule

bind nk_trk_core nk_binmap_formal_chk #(
    .NUM_BINS(NUM_BINS)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .fl_pop(u_binmap.fl_pop),
    .fl_head(u_binmap.fl_head),
    .fl_push(u_binmap.t3_take),
    .fl_push_bin(u_binmap.t3_bin),
    .fl_rd_ptr(u_binmap.u_freelist.rd_ptr),
    .fl_wr_ptr(u_binmap.u_freelist.wr_ptr),
    .fl_full(u_binmap.u_freelist.full),
    .t3_map_wr(u_binmap.t3_map_wr),
    .t3_wvalid(u_binmap.t3_wvalid),
    .t3_alloc(u_binmap.t3_alloc),
    .t3_take(u_binmap.t3_take),
    .t3_bin(u_binmap.t3_bin),
    .t3_key(u_binmap.t3_key),
    .owner(owner),
    .nonempty(nonempty),
    .draining(draining),
    .old_parity(old_parity),
    .park_state(u_binmap.park_state),
    .park_guest(u_binmap.park_guest),
    .park_parity(u_binmap.park_parity)
);
