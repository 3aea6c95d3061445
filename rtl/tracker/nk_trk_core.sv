// Tracker core: descriptor FIFO, bin map and bitmap store. After every reset it writes every
// sub-table row invalid and every bitmap word zero, all RAMs in parallel, and only then
// takes descriptors; those that arrive meanwhile wait in the FIFO. Bins are shared by the
// guests, and each allocated bin has one owner, the guest of its key.
module nk_trk_core #(
    parameter int unsigned GUESTS = nk_pkg::MAX_GUESTS,
    parameter int unsigned NUM_BINS = nk_pkg::NUM_BINS,
    parameter int unsigned NUM_SUBTABLES = nk_pkg::NUM_SUBTABLES,
    parameter int unsigned SUBTABLE_DEPTH = nk_pkg::SUBTABLE_DEPTH,
    parameter int unsigned STASH_ENTRIES = nk_pkg::STASH_ENTRIES,
    parameter int unsigned DESC_FIFO_DEPTH = nk_pkg::DESC_FIFO_DEPTH,
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,
    nk_desc_if.dst desc,
    output logic desc_left,
    nk_trk_if.core trk
);

  localparam int unsigned BIN_W = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1;
  localparam int unsigned ROW_W = (SUBTABLE_DEPTH > 1) ? $clog2(SUBTABLE_DEPTH) : 1;
  localparam int unsigned SUB_W = (NUM_SUBTABLES > 1) ? $clog2(NUM_SUBTABLES) : 1;
  localparam int unsigned STASH_W = (STASH_ENTRIES > 1) ? $clog2(STASH_ENTRIES) : 1;
  localparam int unsigned INDEX_W = (ROW_W > STASH_W) ? ROW_W : STASH_W;
  localparam int unsigned SLOT_W = 1 + SUB_W + INDEX_W;
  localparam int unsigned GUEST_W = nk_pkg::GUEST_W;
  localparam int unsigned MAX_GUESTS = nk_pkg::MAX_GUESTS;
  localparam int unsigned TRK_KEY_W = nk_pkg::TRK_KEY_W;
  localparam int unsigned DESC_W = TRK_KEY_W + nk_pkg::PAGE_IDX_W + 1;
  localparam logic [MAX_GUESTS-1:0] GUEST_MASK = MAX_GUESTS'((1 << GUESTS) - 1);
  localparam int unsigned INIT_COUNT = (NUM_BINS > SUBTABLE_DEPTH) ? NUM_BINS : SUBTABLE_DEPTH;
  localparam int unsigned INIT_W = (INIT_COUNT > 1) ? $clog2(INIT_COUNT) : 1;

  // the interface carries the default sizes; smaller builds use its low bits
  localparam int unsigned IF_BIN_W = $clog2(nk_pkg::NUM_BINS);
  localparam int unsigned IF_SLOT_W = 1 + $clog2(
      nk_pkg::NUM_SUBTABLES
  ) + $clog2(
      nk_pkg::SUBTABLE_DEPTH
  );

  if (BIN_W > IF_BIN_W || SLOT_W > IF_SLOT_W || NUM_BINS > nk_pkg::NUM_BINS ||
      GUESTS < 1 || GUESTS > MAX_GUESTS) begin : g_size_check
    $error("nk_trk_core: sizes exceed the tracker interface");
  end

  // ---------------------------------------------------------------------------------------
  // initialization sweep

  logic [INIT_W-1:0] init_addr;
  logic init_done;
  logic init_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_addr <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      init_addr <= init_addr + 1'b1;
      if (init_addr == INIT_W'(INIT_COUNT - 1)) init_done <= 1'b1;
    end
  end

  assign init_active   = !init_done;
  assign trk.init_done = init_done;

  // the sweep runs as long as the deeper of the bitmap banks and the sub-tables
  logic table_sweep;

  if (SUBTABLE_DEPTH < INIT_COUNT) begin : g_table_sweep_part
    assign table_sweep = init_active && init_addr < INIT_W'(SUBTABLE_DEPTH);
  end else begin : g_table_sweep_all
    assign table_sweep = init_active;
  end

  // ---------------------------------------------------------------------------------------
  // descriptor FIFO

  logic fifo_issue;
  logic fifo_valid;
  logic [DESC_W-1:0] fifo_data;
  logic fifo_commit;
  logic fifo_rewind;
  logic [TRK_KEY_W-1:0] desc_key;
  logic [nk_pkg::PAGE_IDX_W-1:0] desc_page;
  logic desc_parity;

  // one descriptor per lane and cycle, held as long as P header credits allow
  logic [LANES-1:0][DESC_W-1:0] push_data;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      push_data[lane] = {desc.guest[lane], desc.key[lane], desc.page[lane], desc.parity[lane]};
    end
  end

  nk_desc_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(LANES * DESC_FIFO_DEPTH),
      .LANES(LANES)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(desc.valid),
      .push_data(push_data),
      .issue(fifo_issue),
      .issue_valid(fifo_valid),
      .issue_data(fifo_data),
      .commit(fifo_commit),
      .rewind(fifo_rewind)
  );

  assign {desc_key, desc_page, desc_parity} = fifo_data;

  // ---------------------------------------------------------------------------------------
  // bin map

  logic flag_set;
  logic flag_alloc;
  logic [GUEST_W-1:0] flag_guest;
  logic [BIN_W-1:0] flag_bin;
  logic flag_parity;
  logic page_set;
  logic [GUEST_W-1:0] page_guest;
  logic [BIN_W-1:0] page_bin;
  logic page_parity;
  logic [nk_pkg::PAGE_IDX_W-1:0] page_index;
  logic bin_freed;
  logic [1:0][NUM_BINS-1:0] nonempty;
  logic [NUM_BINS-1:0][GUEST_W-1:0] owner;
  logic [NUM_BINS-1:0] visit_open;
  logic bubble;
  logic hold_ready;
  logic rev_rd_en;
  logic [BIN_W-1:0] rev_rd_bin;
  logic [TRK_KEY_W-1:0] rev_key;
  logic [SLOT_W-1:0] rev_slot;
  logic [BIN_W-1:0] freed_bin;

  nk_binmap #(
      .NUM_BINS(NUM_BINS),
      .NUM_SUBTABLES(NUM_SUBTABLES),
      .SUBTABLE_DEPTH(SUBTABLE_DEPTH),
      .STASH_ENTRIES(STASH_ENTRIES)
  ) u_binmap (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(table_sweep),
      .init_row(init_addr[ROW_W-1:0]),
      .init_done(init_done),
      .desc_valid(fifo_valid),
      .desc_key(desc_key),
      .desc_page(desc_page),
      .desc_parity(desc_parity),
      .desc_issue(fifo_issue),
      .desc_commit(fifo_commit),
      .desc_rewind(fifo_rewind),
      .desc_left(desc_left),
      .enable(trk.enable),
      .ovf_sticky(trk.ovf_sticky & GUEST_MASK),
      .stall_limit(trk.stall_limit),
      .hold_ready(hold_ready),
      .bubble(bubble),
      .free_valid(trk.free_valid),
      .free_bin(trk.free_bin[BIN_W-1:0]),
      .free_key(trk.free_key),
      .free_slot(trk.free_slot[SLOT_W-1:0]),
      .free_ready(trk.free_ready),
      .free_done(trk.free_done),
      .free_taken(trk.free_taken),
      .discard(trk.discard),
      .discard_guest(trk.discard_guest),
      .discard_parity(trk.discard_parity),
      .discard_off(trk.discard_off),
      .parked(trk.parked),
      .park_start(trk.park_start),
      .flag_set(flag_set),
      .flag_alloc(flag_alloc),
      .flag_guest(flag_guest),
      .flag_bin(flag_bin),
      .flag_parity(flag_parity),
      .page_set(page_set),
      .page_guest(page_guest),
      .page_bin(page_bin),
      .page_parity(page_parity),
      .page_index(page_index),
      .bin_freed(bin_freed),
      .nonempty(nonempty),
      .visit_open(visit_open),
      .rev_rd_en(rev_rd_en),
      .rev_rd_bin(rev_rd_bin),
      .rev_key(rev_key),
      .rev_slot(rev_slot)
  );

  assign trk.bit_set = page_set;
  assign trk.bit_set_guest = page_guest;
  assign trk.bit_set_parity = page_parity;

  // a freed bin's number is T3's bin, which the page set uses too
  assign freed_bin = page_bin;

  // ---------------------------------------------------------------------------------------
  // bitmap store

  logic [SLOT_W-1:0] rd_slot;

  nk_bitmap #(
      .NUM_BINS(NUM_BINS),
      .SLOT_W  (SLOT_W)
  ) u_bitmap (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .init_addr(init_addr[BIN_W-1:0]),
      .init_done(init_done),
      .flag_set(flag_set),
      .flag_alloc(flag_alloc),
      .flag_guest(flag_guest),
      .flag_bin(flag_bin),
      .flag_parity(flag_parity),
      .page_set(page_set),
      .page_bin(page_bin),
      .page_parity(page_parity),
      .page_index(page_index),
      .bin_freed(bin_freed),
      .freed_bin(freed_bin),
      .nonempty(nonempty),
      .owner(owner),
      .visit_open(visit_open),
      .bubble(bubble),
      .rd_valid(trk.rd_valid),
      .rd_bin(trk.rd_bin[BIN_W-1:0]),
      .rd_parity(trk.rd_parity),
      .rev_rd_en(rev_rd_en),
      .rev_rd_bin(rev_rd_bin),
      .rev_key(rev_key),
      .rev_slot(rev_slot),
      .rd_data_valid(trk.rd_data_valid),
      .rd_words(trk.rd_words),
      .rd_key(trk.rd_key),
      .rd_slot(rd_slot),
      .clr_valid(trk.clr_valid),
      .clr_ready(trk.clr_ready),
      .clr_bin(trk.clr_bin[BIN_W-1:0]),
      .clr_parity(trk.clr_parity),
      .clr_mask(trk.clr_mask),
      .clr_done(trk.clr_done)
  );

  assign trk.rd_slot = IF_SLOT_W'(rd_slot);

  always_comb begin
    trk.nonempty = '0;
    trk.owner = '0;
    for (int p = 0; p < 2; p++) begin
      trk.nonempty[p][NUM_BINS-1:0] = nonempty[p];
    end
    for (int b = 0; b < NUM_BINS; b++) begin
      trk.owner[b] = owner[b];
    end
  end

  // ---------------------------------------------------------------------------------------
  // hold discard terms (DR23)

  // A bin is a candidate of the drain when its owner drains and the flag of the owner's old
  // parity is set. The OR over all bins is registered. A candidate that appears in the
  // cycle of a cut is missed for one cycle, which the bin map's two-cycle rule covers.
  logic [MAX_GUESTS-1:0] draining;
  logic [MAX_GUESTS-1:0] old_parity;
  logic candidate_any;

  assign draining   = trk.draining & GUEST_MASK;
  assign old_parity = trk.old_parity & GUEST_MASK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_any <= 1'b0;
    end else begin
      logic any;
      any = 1'b0;
      for (int b = 0; b < NUM_BINS; b++) begin
        any |= draining[owner[b]] && nonempty[old_parity[owner[b]]][b];
      end
      candidate_any <= any;
    end
  end

  assign hold_ready = |(draining & trk.old_pending) && !candidate_any && trk.drain_idle;

endmodule
