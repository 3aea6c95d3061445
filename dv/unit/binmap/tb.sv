// Unit testbench of the tracker core
module tb #(
    parameter bit X16_EN = 0
);
  import nk_pkg::*;
  import binmap_tb_pkg::*;

  localparam int unsigned LANES = X16_EN ? 2 : 1;

  localparam int unsigned WATCHDOG_CYCLES = 1500000;
  localparam int unsigned RESET_CYCLES = 8;

  logic clk;
  logic rst_n;
  logic desc_left;
  string test_name;
  string hash_faults;
  binmap_env env;
  sample_t sample;
  drive_t drive;
  drive_t no_drive = '{default: 0};
  bit running;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // the core at the package's sizes, and the small build that the proofs use
  localparam int unsigned SMALL_BINS = 8;
  localparam int unsigned SMALL_SUBTABLES = 2;
  localparam int unsigned SMALL_DEPTH = 4;
  localparam int unsigned SMALL_STASH = 2;
  localparam int unsigned SMALL_FIFO = 8;

  logic small_build;
  logic desc_left_small;

  nk_desc_if #(.LANES(LANES)) desc ();
  nk_trk_if trk ();
  nk_desc_if #(.LANES(LANES)) desc_small ();
  nk_trk_if trk_small ();

  nk_trk_core #(
      .LANES(LANES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .desc(desc),
      .desc_left(desc_left),
      .trk(trk)
  );

  nk_trk_core #(
      .NUM_BINS(SMALL_BINS),
      .NUM_SUBTABLES(SMALL_SUBTABLES),
      .SUBTABLE_DEPTH(SMALL_DEPTH),
      .STASH_ENTRIES(SMALL_STASH),
      .DESC_FIFO_DEPTH(SMALL_FIFO),
      .LANES(LANES)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .desc(desc_small),
      .desc_left(desc_left_small),
      .trk(trk_small)
  );

  // inputs from the environment, to the core under test only
  function automatic void apply(virtual nk_desc_if #(.LANES(LANES)) d, virtual nk_trk_if t,
                               input drive_t v);
    for (int lane = 0; lane < LANES; lane++) begin
      d.valid[lane] = v.desc_valid[lane];
      d.guest[lane] = guest_of(v.desc_key[lane]);
      d.key[lane] = v.desc_key[lane][KEY_W-1:0];
      d.page[lane] = v.desc_page[lane];
      d.parity[lane] = v.desc_parity[lane];
      d.pend_inc[lane] = 1'b0;
      d.pend_inc_guest[lane] = '0;
      d.pend_inc_parity[lane] = 1'b0;
      d.pend_drop[lane] = 1'b0;
      d.pend_drop_guest[lane] = '0;
      d.pend_drop_parity[lane] = 1'b0;
    end
    d.pipe_busy = '0;
    t.enable = v.enable;
    t.ovf_sticky = v.ovf_sticky;
    t.stall_limit = v.stall_limit;
    t.draining = v.draining;
    t.old_parity = v.old_parity;
    t.old_pending = v.old_pending;
    t.drain_idle = v.drain_idle;
    t.rd_valid = v.rd_valid;
    t.rd_bin = v.rd_bin;
    t.rd_parity = v.rd_parity;
    t.clr_valid = v.clr_valid;
    t.clr_bin = v.clr_bin;
    t.clr_parity = v.clr_parity;
    t.clr_mask = v.clr_mask;
    t.free_valid = v.free_valid;
    t.free_bin = v.free_bin;
    t.free_key = v.free_key;
    t.free_slot = v.free_slot;
  endfunction

  always @(drive or small_build) begin
    apply(desc, trk, small_build ? no_drive : drive);
    apply(desc_small, trk_small, small_build ? drive : no_drive);
  end

  // outputs of the cycle that ends at this edge
  function automatic sample_t sample_of(virtual nk_trk_if t, input logic left);
    sample_t s;
    s.init_done = t.init_done;
    s.desc_left = left;
    s.bit_set = t.bit_set;
    s.bit_set_guest = t.bit_set_guest;
    s.bit_set_parity = t.bit_set_parity;
    s.discard = t.discard;
    s.discard_guest = t.discard_guest;
    s.discard_parity = t.discard_parity;
    s.owner = t.owner;
    s.parked = t.parked;
    s.park_start = t.park_start;
    s.nonempty = t.nonempty;
    s.free_ready = t.free_ready;
    s.free_done = t.free_done;
    s.free_taken = t.free_taken;
    s.clr_ready = t.clr_ready;
    s.clr_done = t.clr_done;
    s.rd_data_valid = t.rd_data_valid;
    s.rd_words = t.rd_words;
    s.rd_key = t.rd_key;
    s.rd_slot = t.rd_slot;
    s.unknown = $isunknown({t.init_done, left, t.bit_set, t.discard}) ||
        $isunknown({t.parked, t.park_start, t.nonempty, t.free_ready, t.free_done}) ||
        $isunknown({t.clr_ready, t.clr_done, t.rd_data_valid}) ||
        (t.bit_set === 1'b1 && $isunknown({t.bit_set_parity, t.bit_set_guest})) ||
        (t.discard === 1'b1 && $isunknown({t.discard_parity, t.discard_guest})) ||
        $isunknown(t.owner) ||
        (t.free_done === 1'b1 && $isunknown(t.free_taken));
    return s;
  endfunction

  function automatic sample_t take_sample();
    return small_build ? sample_of(trk_small, desc_left_small) : sample_of(trk, desc_left);
  endfunction

  always @(posedge clk) begin
    if (running && rst_n) begin
      drive_t next;
      env.step(take_sample(), next);
      drive <= next;
    end else begin
      drive <= '{default: 0};
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  // -------------------------------------------------------------------------------------------
  // helpers

  task automatic reset_dut(input int unsigned cycles = RESET_CYCLES);
    running = 0;
    rst_n   = 1'b0;
    repeat (cycles) @(posedge clk);
    env.reset();
    rst_n <= 1'b1;
    running = 1;
  endtask

  task automatic wait_idle(input int unsigned limit = 150000);
    int unsigned waited = 0;
    @(posedge clk);
    while (!env.idle()) begin
      @(posedge clk);
      if (++waited > limit) begin
        env.error($sformatf(
                  {
                    "environment did not become idle: %0d descriptors outstanding, ",
                    "drain state %s, %0d frees queued, parked %0d"
                  },
                  env.pending.size(),
                  env.drain_state.name(),
                  env.free_queue.size(),
                  is_parked()
                  ));
        env.dump();
        return;
      end
    end
  endtask

  function automatic bit is_parked();
    sample_t s = take_sample();
    return s.parked;
  endfunction

  function automatic bit is_init_done();
    sample_t s = take_sample();
    return s.init_done;
  endfunction

  function automatic bit flag(input int unsigned bin, input bit parity);
    sample_t s = take_sample();
    return s.nonempty[parity][bin];
  endfunction

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_init();
    while (!is_init_done()) @(posedge clk);
    @(posedge clk);
  endtask

  // cuts and drains until every descriptor has left and both parities have been drained
  // with nothing outstanding, as the cut timer would keep cutting
  task automatic flush();
    int unsigned quiet_cuts = 0;
    int unsigned cuts = 0;
    env.drain_on   = 1;
    env.cut_period = 0;
    env.guest_cut_rate = 0;
    while (quiet_cuts < 2) begin
      bit quiet = (env.pending.size() == 0);
      env.cut(MAX_GUESTS'((1 << env.guests) - 1));
      @(posedge clk);
      while (env.draining != '0 || env.cut_request != '0) @(posedge clk);
      quiet_cuts = quiet ? quiet_cuts + 1 : 0;
      if (++cuts > 1000) begin
        env.error("descriptors still outstanding after 1000 cuts");
        env.dump();
        break;
      end
    end
    wait_idle();
  endtask

  function automatic key_t random_key(input int unsigned guest = 0);
    key_t key;
    key = {$urandom(), $urandom()};
    return with_guest(key, guest);
  endfunction

  function automatic void fill_pool(input int unsigned count, output key_t keys[$],
                                    input int unsigned guest = 0);
    keys.delete();
    while (keys.size() < count) begin
      key_t key = random_key(guest);
      if (!(key inside {keys})) keys.push_back(key);
    end
  endfunction

  // keys of one guest that all get a slot when allocated in order, also in the small build
  function automatic void fill_fitting(input int unsigned count, output key_t keys[$],
                                       input int unsigned guest);
    binmap_ref scratch = new();
    keys.delete();
    while (keys.size() < count) begin
      key_t key = random_key(guest);
      if (!scratch.map.exists(key) && scratch.find_slot(key) >= 0) begin
        desc_t d;
        bit allocated;
        d.key = key;
        d.page = 0;
        d.parity = 0;
        void'(scratch.set_page(d, allocated));
        keys.push_back(key);
      end
    end
  endfunction

  function automatic void plan_desc(input int unsigned at, input key_t key, input int unsigned page,
                                    input bit parity);
    timed_desc_t item;
    item.cycle = at;
    item.desc.key = key;
    item.desc.page = page;
    item.desc.parity = parity;
    env.desc_plan.push_back(item);
  endfunction

  function automatic void plan_visit(input int unsigned at, input int unsigned bin,
                                     input bit parity);
    env.visit_plan.push_back('{cycle: at, bin: bin, parity: parity});
  endfunction

  // allocate keys one at a time, so each gets a known bin
  task automatic warm(input key_t keys[$], input bit parity);
    foreach (keys[i]) plan_desc(env.cycle, keys[i], i % 512, parity);
    wait_idle();
  endtask

  // -------------------------------------------------------------------------------------------
  // tests

  task automatic test_smoke();
    key_t keys[$];
    fill_pool(8, keys);
    env.key_pool   = keys;
    env.desc_total = 200;
    env.desc_rate  = 50;
    wait_idle();
    flush();
  endtask

  // With two lanes the FIFO must have taken descriptors in both lanes of a cycle and run out
  // of credits, which is what parks and replays at two pushes per cycle need.
  function automatic void expect_lanes_filled();
    if (LANES < 2) return;
    if (env.stat_lane_pairs == 0) env.error("no cycle pushed a descriptor in each lane");
    if (env.stat_credits_out == 0) env.error("the descriptor FIFO never took every credit");
  endfunction

  // hits at full rate: one lookup leaves every cycle
  task automatic test_rate();
    key_t keys [$];
    real  rate;
    fill_pool(64, keys);
    warm(keys, 0);
    env.expect_no_park = 1;
    env.key_pool = keys;
    env.desc_total = 2000;
    env.desc_rate = 100;
    env.lefts = 0;
    wait_idle();
    rate = real'(env.lefts - 1) / real'(env.last_left - env.first_left);
    $display("TARGET binmap_lookup_rate %0.3f 1.000 %s", rate, (rate >= 1.0) ? "PASS" : "MISS");
    expect_lanes_filled();
    flush();
  endtask

  // Writes of one half each over 200 regions at two per cycle, with a cut every 16,384
  // cycles. The lookups that leave per cycle bound the core's share of the small tracked
  // write rate, which the top level measures.
  task automatic test_small_writes();
    key_t keys[$];
    real rate;
    fill_pool(200, keys);
    env.key_pool = keys;
    env.desc_total = 60000;
    env.desc_rate = 100;
    env.cut_period = 16384;
    env.late_cycles = 8;
    env.lefts = 0;
    wait_idle();
    rate = real'(env.lefts - 1) / real'(env.last_left - env.first_left);
    $display("TARGET binmap_small_write_rate %0.3f 0.970 %s", rate,
             (rate >= 0.97) ? "PASS" : "MISS");
    env.cut_period = 0;
    expect_lanes_filled();
    flush();
  endtask

  // back-to-back writes to one region, and to a few regions in turn
  task automatic test_same_region();
    key_t keys[$];
    fill_pool(4, keys);
    for (int round = 0; round < 20; round++) begin
      key_t key = random_key();
      for (int i = 0; i < 24; i++) plan_desc(env.cycle + 1, key, $urandom_range(511), 0);
      wait_idle();
      for (int i = 0; i < 40; i++)
      plan_desc(env.cycle + 1, keys[i%2+(round%2)*2], $urandom_range(511), round % 2);
      wait_idle();
      if (round % 5 == 4) flush();
    end
    flush();
  endtask

  // two and more new keys that hash to the same rows, 0 to 3 cycles apart
  task automatic test_twins();
    for (int gap = 0; gap < 4; gap++) begin
      for (int round = 0; round < 6; round++) begin
        key_t base = random_key();
        int unsigned at = env.cycle + 2;
        for (int n = 0; n < 6; n++)
        plan_desc(at + n * gap, binmap_hash::twin(base, n * 7 + round), n, 0);
        for (int n = 0; n < 6; n++) begin
          plan_desc(at + 6 * gap + n, binmap_hash::twin(base, n * 7 + round), 100 + n, 0);
        end
        wait_idle();
        // six keys on one set of rows take four rows and two stash entries
        if (env.stat_allocs != 6)
          env.error($sformatf("%0d allocations, expected 6", env.stat_allocs));
        env.stat_allocs = 0;
        flush();
      end
    end
  endtask

  // thirteen keys with the same rows: the last one parks with bins free until a slot empties
  task automatic test_slot_full();
    key_t base = random_key();
    key_t twins[$];
    for (int n = 0; n < binmap_size::subtables + binmap_size::stash + 1; n++)
      twins.push_back(binmap_hash::twin(base, n + 1));
    env.expect_park = 1;
    for (int n = 0; n < twins.size(); n++) plan_desc(env.cycle + 1, twins[n], n, 0);
    wait_cycles(40);
    if (!is_parked()) env.error("lookup with no free slot did not park");
    if (env.pending.size() != 1) env.error("expected one descriptor waiting");
    // empty the first key's bin half and free it; the parked key takes its slot
    plan_visit(env.cycle + 1, env.model.map[twins[0]].bin, 0);
    wait_idle();
    if (is_parked()) env.error("parked lookup not woken by the free");
    if (env.stat_parks != 1) env.error($sformatf("%0d parks, expected 1", env.stat_parks));
    if (env.stat_slot_parks != 1) env.error("the park was not for a slot");
    flush();
  endtask

  // pool full with one-beat writes at full rate while the drain frees bins
  task automatic test_pool_full();
    key_t keys[$];
    fill_pool(300, keys);
    env.key_pool = keys;
    env.desc_total = 12000;
    env.desc_rate = 100;
    env.cut_period = 1500;
    env.late_cycles = 12;
    env.drain_random = 1;
    wait_idle();
    env.cut_period = 0;
    flush();
    if (env.stat_parks == 0) env.error("pool never filled");
    expect_lanes_filled();
  endtask

  // late writes bring the drain back to bins it already sent free requests for
  task automatic test_double_visit();
    key_t keys[$];
    fill_pool(24, keys);
    env.key_pool = keys;
    env.desc_total = 6000;
    env.desc_rate = 60;
    env.cut_period = 300;
    env.late_cycles = 40;
    env.late_rate = 60;
    env.duplicate_free_rate = 50;
    env.stale_free_rate = 20;
    wait_idle();
    env.cut_period = 0;
    flush();
    if (env.stat_frees_dropped == 0) env.error("no free request was dropped");
  endtask

  // the parity of a new key changes in the cycle after its allocation
  task automatic test_cut_alloc();
    for (int round = 0; round < 40; round++) begin
      key_t key = random_key();
      bit   parity = round % 2;
      plan_desc(env.cycle + 1, key, 3, parity);
      plan_desc(env.cycle + 1, key, 4, !parity);
      plan_desc(env.cycle + 1, random_key(), 5, !parity);
      wait_idle();
      if (round % 8 == 7) flush();
    end
    flush();
  endtask

  // pool full, no drain: every new key parks and is discarded after the stall limit
  task automatic test_stall_limit();
    key_t keys [$];
    key_t extra[$];
    fill_pool(binmap_size::bin_count + 6, keys);
    env.drain_on = 0;
    for (int i = 0; i < binmap_size::bin_count; i++) extra.push_back(keys[i]);
    warm(extra, 0);
    env.stall_limit = 50;
    for (int i = binmap_size::bin_count; i < keys.size(); i++)
      plan_desc(env.cycle + 1, keys[i], i, 0);
    plan_desc(env.cycle + 1, keys[0], 7, 0);
    wait_idle();
    if (env.stat_discards != 6) env.error($sformatf("%0d discards, expected 6", env.stat_discards));
    if (env.stat_parks != 6) env.error($sformatf("%0d parks, expected 6", env.stat_parks));
    env.stall_limit = 0;
    flush();
  endtask

  // sticky overflow: lookups that cannot allocate are discarded at once
  task automatic test_sticky_ovf();
    key_t keys [$];
    key_t extra[$];
    fill_pool(binmap_size::bin_count + 20, keys);
    env.drain_on = 0;
    for (int i = 0; i < binmap_size::bin_count; i++) extra.push_back(keys[i]);
    warm(extra, 1);
    env.ovf_sticky = 1;
    env.expect_no_park = 1;
    env.key_pool = keys;
    env.desc_total = 600;
    env.desc_rate = 100;
    wait_idle();
    if (env.stat_discards == 0) env.error("no discard under sticky overflow");
    env.ovf_sticky = 0;
    env.expect_no_park = 0;
    flush();
  endtask

  // tracking disabled: every descriptor is taken and discarded
  task automatic test_disabled();
    key_t keys[$];
    fill_pool(16, keys);
    env.key_pool = keys;
    env.enable = 0;
    env.desc_total = 300;
    wait_idle();
    if (env.stat_discards != 300)
      env.error($sformatf("%0d discards, expected 300", env.stat_discards));
    env.enable = 1;
    env.desc_total = 600;
    wait_idle();
    flush();
  endtask

  // a global reset in mid-traffic, then a descriptor in the first cycle after it
  task automatic test_init_reset();
    key_t keys[$];
    fill_pool(40, keys);
    for (int round = 0; round < 3; round++) begin
      env.key_pool   = keys;
      env.desc_total = 400;
      env.desc_rate  = 80;
      env.cut_period = 200;
      wait_cycles(300 + round * 37);
      reset_dut(3);
      env.key_pool = keys;
      env.desc_sent = 0;
      env.desc_total = 0;
      env.lefts = 0;
      plan_desc(0, keys[round], 9, 0);
      wait_cycles(binmap_size::init_cycles() - 2);
      if (is_init_done()) env.error("init done before the sweep could finish");
      if (env.pending.size() != 1) env.error("first descriptor not waiting in the FIFO");
      wait_init();
      wait_idle();
      flush();
    end
  endtask

  // random soak over a key pool
  task automatic test_soak(input int unsigned key_count, input int unsigned count,
                           input int unsigned cut_period);
    key_t keys[$];
    fill_pool(key_count, keys);
    env.key_pool = keys;
    env.desc_total = count;
    env.desc_rate = 70;
    env.page_span = 64;
    env.cut_period = cut_period;
    env.late_cycles = 20;
    env.drain_random = 1;
    env.duplicate_free_rate = 10;
    env.stale_free_rate = 5;
    wait_idle(600000);
    env.cut_period = 0;
    flush();
  endtask

  // at the small sizes: keys sharing their rows run out of slots while bins are free
  task automatic test_small_twins();
    key_t keys[$];
    key_t base[2];
    base[0] = random_key();
    base[1] = random_key();
    for (int n = 0; n < 6; n++) begin
      keys.push_back(binmap_hash::twin(base[0], n + 1));
      keys.push_back(binmap_hash::twin(base[1], n + 1));
    end
    env.key_pool = keys;
    env.desc_total = 3000;
    env.desc_rate = 80;
    env.page_span = 64;
    env.cut_period = 400;
    env.late_cycles = 10;
    env.drain_random = 1;
    env.duplicate_free_rate = 20;
    wait_idle(600000);
    env.cut_period = 0;
    flush();
    if (env.stat_slot_parks == 0) env.error("no lookup parked for a slot");
  endtask

  // drain reads around a page set on the same bin half, from before T2 to after the RAM write
  task automatic test_read_collision();
    key_t keys[$];
    env.free_after_visit = 0;
    fill_pool(4, keys);
    warm(keys, 0);
    for (int offset = 0; offset < 9; offset++) begin
      int unsigned at = env.cycle + 2;
      int unsigned bin = env.model.map[keys[offset%4]].bin;
      plan_desc(at, keys[offset%4], (offset * 64) % 512, 0);
      plan_visit(at + offset, bin, 0);
      wait_idle();
      // the flag keeps the bin for a second visit when the set was missed
      while (flag(
          bin, 0
      )) begin
        plan_visit(env.cycle + 1, bin, 0);
        wait_idle();
      end
    end
    if (env.stat_read_t3_kept == 0 || env.stat_read_t2_kept == 0) begin
      env.error("reads did not meet page sets in T2 and T3");
    end
    env.free_after_visit = 1;
    flush();
  endtask

  // a clear meets a page set on the same bank
  task automatic test_clear_meets_set();
    key_t keys[$];
    env.free_after_visit = 0;
    fill_pool(2, keys);
    warm(keys, 0);
    for (int offset = 0; offset < 9; offset++) begin
      int unsigned at = env.cycle + 2;
      int unsigned bin = env.model.map[keys[0]].bin;
      plan_desc(at, keys[0], 10, 0);
      plan_desc(at + 10 + offset - 4, keys[offset%2], 11 + offset, 0);
      plan_visit(at + 6, bin, 0);
      wait_idle();
      while (flag(
          bin, 0
      )) begin
        plan_visit(env.cycle + 1, bin, 0);
        wait_idle();
      end
    end
    if (env.stat_clear_waits == 0) env.error("no clear waited for a page set");
    env.free_after_visit = 1;
    flush();
  endtask

  // a lookup parks in the cycle a free request releases a bin, or just before or after
  task automatic test_wake_same_cycle();
    key_t keys  [$];
    key_t owners[$];
    fill_pool(binmap_size::bin_count + 8, keys);
    env.drain_on = 0;
    env.free_after_visit = 0;
    for (int i = 0; i < binmap_size::bin_count; i++) owners.push_back(keys[i]);
    warm(owners, 0);
    for (int offset = 0; offset < 8; offset++) begin
      key_t victim = owners[offset];
      int unsigned bin = env.model.map[victim].bin;
      free_req_t f;
      int unsigned at;
      plan_visit(env.cycle + 1, bin, 0);
      wait_idle();
      f  = '{bin: bin, key: victim, slot: env.model.map[victim].slot};
      at = env.cycle + 4;
      plan_desc(at, keys[binmap_size::bin_count+offset], 1, 0);
      env.free_plan.push_back('{cycle: at + offset - 4, req: f});
      wait_idle();
      if (is_parked()) env.error("lookup still parked after the free");
    end
    if (env.stat_wake_same_cycle == 0) env.error("no park met a free in the same cycle");
    env.free_after_visit = 1;
    flush();
  endtask

  // a stale free request of a bin reaches T2 at each cycle of a drain visit to that bin,
  // from the read to after the clear of the read page has landed
  task automatic test_stale_free_visit();
    key_t keys[$];
    env.drain_on = 0;
    env.free_after_visit = 0;
    fill_pool(1, keys);
    for (int offset = 0; offset < 10; offset++) begin
      int unsigned at;
      int unsigned bin;
      free_req_t   f;
      plan_desc(env.cycle + 2, keys[0], 38, 0);
      wait_idle();
      bin = env.model.map[keys[0]].bin;
      f   = '{bin: bin, key: keys[0], slot: env.model.map[keys[0]].slot};

      // the read is issued at at + 1 and the free reaches T2 at at + 1 + offset
      at  = env.cycle + 8;
      plan_visit(at, bin, 0);
      env.free_plan.push_back('{cycle: at + offset - 3, req: f});
      wait_idle();
    end
    if (env.stat_frees_open == 0) env.error("no free request met an open drain visit");
    env.free_after_visit = 1;
    flush();
  endtask

  // a parked lookup squashes younger hits, which then leave in order
  task automatic test_park_squash();
    key_t keys  [$];
    key_t owners[$];
    fill_pool(binmap_size::bin_count + 4, keys);
    env.drain_on = 0;
    for (int i = 0; i < binmap_size::bin_count; i++) owners.push_back(keys[i]);
    warm(owners, 0);
    for (int round = 0; round < 4; round++) begin
      int unsigned at = env.cycle + 2;
      plan_desc(at, keys[binmap_size::bin_count+round], 1, 0);
      for (int i = 0; i < 20; i++) plan_desc(at, owners[i+20*round], i, 0);
      wait_cycles(60);
      if (!is_parked()) env.error("new key did not park");
      plan_visit(env.cycle + 1, env.model.map[owners[100+round]].bin, 0);
      wait_idle();
    end
    env.drain_on = 1;
    flush();
  endtask


  // -------------------------------------------------------------------------------------------
  // guests

  // one window and region written by two guests takes two bins, one per guest; each guest is
  // cut alone and both together, so the two halves of each bin drain apart
  task automatic test_two_guests_region();
    env.guests = 2;
    env.cut_guests = 2'b11;
    for (int round = 0; round < 12; round++) begin
      key_t base = random_key();
      key_t keys[2];
      keys[0] = with_guest(base, 0);
      keys[1] = with_guest(base, 1);
      for (int i = 0; i < 24; i++) begin
        int unsigned g = (i + round) % 2;
        plan_desc(env.cycle + 1, keys[g], $urandom_range(511), env.cur_parity[g]);
      end
      wait_cycles(40);
      if (!env.model.map.exists(keys[0]) || !env.model.map.exists(keys[1]) ||
          env.model.map[keys[0]].bin == env.model.map[keys[1]].bin) begin
        env.error("two guests of one region do not have a bin each");
      end
      wait_idle();
      case (round % 3)
        0: env.cut(2'b01);
        1: env.cut(2'b10);
        default: env.cut(2'b11);
      endcase
      @(posedge clk);
      while (env.draining != '0 || env.cut_request != '0) @(posedge clk);
      if (round % 4 == 3) flush();
    end
    flush();
  endtask

  // Two guests share a pool too small for both. Cuts of single guests and of both free bins
  // that the other guest takes, with its parity equal to or different from the one that the
  // bin last held.
  task automatic test_guest_soak(input int unsigned guests, input int unsigned keys_per_guest,
                                 input int unsigned count);
    key_t keys[$];
    env.guests = guests;
    env.cut_guests = MAX_GUESTS'((1 << guests) - 1);
    for (int g = 0; g < guests; g++) begin
      key_t some[$];
      fill_pool(keys_per_guest, some, g);
      keys = {keys, some};
    end
    // the guests start with different parities
    env.cut(2'b10);
    wait_cycles(2);
    while (env.draining != '0) @(posedge clk);
    env.key_pool = keys;
    env.desc_total = count;
    env.desc_rate = 70;
    env.page_span = 64;
    env.guest_cut_rate = 40;
    env.late_cycles = 20;
    env.drain_random = 1;
    env.duplicate_free_rate = 10;
    env.stale_free_rate = 5;
    wait_idle(600000);
    env.guest_cut_rate = 0;
    flush();
    if (env.stat_owner_moves[0] == 0 || env.stat_owner_moves[1] == 0) begin
      env.error("bins did not pass between guests with both equal and different parities");
    end
  endtask

  // DR21: guest 1 sets pages of one bitmap word every cycle in the parity that guest 0
  // drains, and guest 0's clear of that word still lands within five cycles of losing
  task automatic test_clear_bubble();
    key_t victims[$];
    key_t writers[$];
    env.guests = 2;
    fill_pool(8, victims, 0);
    fill_pool(4, writers, 1);
    for (int round = 0; round < 8; round++) begin
      int unsigned at;
      bit parity;
      // guest 0 writes word 0 of its bins in the parity guest 1 is in
      if (env.cur_parity[0] != env.cur_parity[1]) begin
        env.cut(2'b10);
        wait_cycles(2);
        while (env.draining != '0) @(posedge clk);
      end
      parity = env.cur_parity[1];
      foreach (victims[i]) plan_desc(env.cycle + 1, victims[i], (i * 7 + round) % 64, parity);
      wait_idle();
      // a long burst of guest 1 into word 0, and guest 0 is cut in the middle of it
      at = env.cycle + 2;
      for (int i = 0; i < 400; i++)
      plan_desc(at, writers[i%writers.size()], (i * 13 + round) % 64, parity);
      wait_cycles(30 + round);
      env.cut(2'b01);
      wait_idle();
      flush();
    end
    $display("clear_bubble: %0d clears waited, the longest %0d cycles", env.stat_clear_waits,
             env.stat_clear_wait_max);
    if (env.stat_clear_wait_max < 4) env.error("no clear lost its bank to the burst");
  endtask

  // DR23: guest 1 holds every bin in its current epoch. A new region of guest 0 parks, then
  // guest 0 is cut, so its own write holds its drain: the write is discarded. Then the same
  // with a lookup of guest 1 parked in front of guest 0's write.
  task automatic test_hold_discard();
    key_t owners[$];
    key_t others[$];
    env.guests = 2;
    env.drain_on = 1;
    fill_fitting(binmap_size::bin_count, owners, 1);
    fill_pool(4, others, 0);
    warm(owners, env.cur_parity[1]);
    for (int round = 0; round < 2; round++) begin
      int unsigned earlier = env.stat_hold_discards;
      if (round == 0) begin
        plan_desc(env.cycle + 1, others[0], 5, env.cur_parity[0]);
      end else begin
        plan_desc(env.cycle + 1, random_key(1), 6, env.cur_parity[1]);
        plan_desc(env.cycle + 2, others[1], 7, env.cur_parity[0]);
      end
      wait_cycles(30);
      if (!is_parked()) env.error("lookup did not park with the pool full");
      env.cut(2'b01);
      wait_idle();
      if (env.stat_hold_discards != earlier + round + 1) begin
        env.error($sformatf("%0d hold discards, expected %0d", env.stat_hold_discards - earlier,
                            round + 1));
      end
    end
    flush();
  endtask

  // every key written once, then drained and freed
  task automatic write_once(input key_t keys[$]);
    foreach (keys[i]) plan_desc(env.cycle, keys[i], i % 512, env.cur_parity[guest_of(keys[i])]);
    wait_idle();
    flush();
  endtask

  // Runs of consecutive regions, as a guest's memory gives them, must each find a slot while
  // bins are free. The first round has the keys of a top-level case: guest 0 holds regions 0
  // to 216 of window 1 and guest 2 takes 39 consecutive regions of window 3. Then eight guests
  // take runs of 32 regions each at random windows and bases.
  task automatic test_region_runs();
    key_t keys[$];
    env.guests = MAX_GUESTS;
    env.cut_guests = '1;
    env.expect_no_park = 1;
    for (int r = 0; r < 217; r++) keys.push_back({3'd0, 3'd1, 43'h1_8000 + 43'(r)});
    for (int r = 0; r < 39; r++) keys.push_back({3'd2, 3'd3, 43'h1_8850 + 43'(r)});
    write_once(keys);

    for (int round = 0; round < 4; round++) begin
      keys.delete();
      for (int g = 0; g < MAX_GUESTS; g++) begin
        logic [2:0] window = 3'($urandom_range(0, 7));
        logic [42:0] base = {$urandom(), $urandom()};
        for (int r = 0; r < binmap_size::bin_count / MAX_GUESTS; r++)
          keys.push_back({3'(g), window, base + 43'(r)});
      end
      keys.shuffle();
      write_once(keys);
    end
    if (env.stat_parks != 0) env.error($sformatf("%0d lookups parked", env.stat_parks));
  endtask

  // -------------------------------------------------------------------------------------------

  initial begin
    binmap_size::lanes = LANES;
    small_build = $test$plusargs("small");
    if (small_build) begin
      binmap_size::bin_count = SMALL_BINS;
      binmap_size::subtables = SMALL_SUBTABLES;
      binmap_size::depth = SMALL_DEPTH;
      binmap_size::stash = SMALL_STASH;
      binmap_size::fifo_depth = SMALL_FIFO;
    end
    env = new();
    hash_faults = binmap_hash::check_matrix();
    if (hash_faults != "") env.error({"hash rows not linearly independent:", hash_faults});
    drive = '{default: 0};
    running = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    env.verbose = $test$plusargs("verbose");
    reset_dut();
    wait_init();
    case (test_name)
      "smoke": test_smoke();
      "rate": test_rate();
      "same_region": test_same_region();
      "twins": test_twins();
      "slot_full": test_slot_full();
      "pool_full": test_pool_full();
      "double_visit": test_double_visit();
      "cut_alloc": test_cut_alloc();
      "stall_limit": test_stall_limit();
      "sticky_ovf": test_sticky_ovf();
      "disabled": test_disabled();
      "init_reset": test_init_reset();
      "soak200": test_soak(200, 20000, 2500);
      "small_soak": test_soak(12, 4000, 500);
      "small_twins": test_small_twins();
      "soak300": test_soak(300, 20000, 2500);
      "read_collision": test_read_collision();
      "clear_meets_set": test_clear_meets_set();
      "wake_same_cycle": test_wake_same_cycle();
      "park_squash": test_park_squash();
      "stale_free_visit": test_stale_free_visit();
      "two_guests_region": test_two_guests_region();
      "guest_soak": test_guest_soak(2, 200, 20000);
      "guest_soak8": test_guest_soak(8, 40, 20000);
      "small_guest_soak": test_guest_soak(2, 6, 4000);
      "clear_bubble": test_clear_bubble();
      "hold_discard": test_hold_discard();
      "region_runs": test_region_runs();
      "small_writes": test_small_writes();
      default: env.error($sformatf("unknown test %s", test_name));
    endcase
    env.report(test_name);
    if (env.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", env.errors);
    $finish;
  end

endmodule
