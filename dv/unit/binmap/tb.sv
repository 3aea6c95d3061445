// Unit testbench of the tracker core
module tb;
  import nk_pkg::*;
  import binmap_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1500000;
  localparam int unsigned RESET_CYCLES = 8;

  logic clk;
  logic rst_n;
  logic desc_left;
  string test_name;
  binmap_env env;
  sample_t sample;
  drive_t drive;
  bit running;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  nk_desc_if desc ();
  nk_trk_if trk ();

  nk_trk_core u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .desc(desc),
      .desc_left(desc_left),
      .trk(trk)
  );

  // inputs from the environment
  always_comb begin
    desc.valid = drive.desc_valid;
    desc.key = drive.desc_key;
    desc.page = drive.desc_page;
    desc.parity = drive.desc_parity;
    desc.pend_inc = 1'b0;
    desc.pend_inc_parity = 1'b0;
    desc.pend_drop = 1'b0;
    desc.pend_drop_parity = 1'b0;
    desc.pipe_busy = '0;
    trk.enable = drive.enable;
    trk.ovf_sticky = drive.ovf_sticky;
    trk.stall_limit = drive.stall_limit;
    trk.rd_valid = drive.rd_valid;
    trk.rd_bin = drive.rd_bin;
    trk.rd_parity = drive.rd_parity;
    trk.clr_valid = drive.clr_valid;
    trk.clr_bin = drive.clr_bin;
    trk.clr_parity = drive.clr_parity;
    trk.clr_mask = drive.clr_mask;
    trk.free_valid = drive.free_valid;
    trk.free_bin = drive.free_bin;
    trk.free_key = drive.free_key;
    trk.free_slot = drive.free_slot;
  end

  // outputs of the cycle that ends at this edge
  function automatic sample_t take_sample();
    sample_t s;
    s.init_done = trk.init_done;
    s.desc_left = desc_left;
    s.bit_set = trk.bit_set;
    s.bit_set_parity = trk.bit_set_parity;
    s.discard = trk.discard;
    s.discard_parity = trk.discard_parity;
    s.parked = trk.parked;
    s.park_start = trk.park_start;
    s.nonempty = trk.nonempty;
    s.free_ready = trk.free_ready;
    s.free_done = trk.free_done;
    s.free_taken = trk.free_taken;
    s.clr_ready = trk.clr_ready;
    s.clr_done = trk.clr_done;
    s.rd_data_valid = trk.rd_data_valid;
    s.rd_words = trk.rd_words;
    s.rd_key = trk.rd_key;
    s.rd_slot = trk.rd_slot;
    s.unknown = $isunknown({trk.init_done, desc_left, trk.bit_set, trk.discard}) ||
        $isunknown({trk.parked, trk.park_start, trk.nonempty, trk.free_ready, trk.free_done}) ||
        $isunknown({trk.clr_ready, trk.clr_done, trk.rd_data_valid}) ||
        (trk.bit_set === 1'b1 && $isunknown(trk.bit_set_parity)) ||
        (trk.discard === 1'b1 && $isunknown(trk.discard_parity)) ||
        (trk.free_done === 1'b1 && $isunknown(trk.free_taken));
    return s;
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
                  trk.parked
                  ));
        return;
      end
    end
  endtask

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_init();
    while (!trk.init_done) @(posedge clk);
    @(posedge clk);
  endtask

  // two cuts and drains, so that both parities are checked and emptied
  task automatic flush();
    for (int i = 0; i < 2; i++) begin
      env.drain_on = 1;
      env.cut();
      wait_idle();
    end
  endtask

  function automatic key_t random_key();
    key_t key;
    key = {$urandom(), $urandom()};
    return key;
  endfunction

  function automatic void fill_pool(input int unsigned count, output key_t keys[$]);
    keys.delete();
    while (keys.size() < count) begin
      key_t key = random_key();
      if (!(key inside {keys})) keys.push_back(key);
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
    for (int n = 0; n < NUM_SUBTABLES + STASH_ENTRIES + 1; n++)
      twins.push_back(binmap_hash::twin(base, n + 1));
    env.expect_park = 1;
    for (int n = 0; n < twins.size(); n++) plan_desc(env.cycle + 1, twins[n], n, 0);
    wait_cycles(40);
    if (!trk.parked) env.error("lookup with no free slot did not park");
    if (env.pending.size() != 1) env.error("expected one descriptor waiting");
    // empty the first key's bin half and free it; the parked key takes its slot
    plan_visit(env.cycle + 1, env.model.map[twins[0]].bin, 0);
    wait_idle();
    if (trk.parked) env.error("parked lookup not woken by the free");
    if (env.stat_parks != 1) env.error($sformatf("%0d parks, expected 1", env.stat_parks));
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
    fill_pool(NUM_BINS + 6, keys);
    env.drain_on = 0;
    for (int i = 0; i < NUM_BINS; i++) extra.push_back(keys[i]);
    warm(extra, 0);
    env.stall_limit = 50;
    for (int i = NUM_BINS; i < keys.size(); i++) plan_desc(env.cycle + 1, keys[i], i, 0);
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
    fill_pool(NUM_BINS + 20, keys);
    env.drain_on = 0;
    for (int i = 0; i < NUM_BINS; i++) extra.push_back(keys[i]);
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
      wait_cycles(INIT_CYCLES - 2);
      if (trk.init_done) env.error("init done before the sweep could finish");
      if (env.pending.size() != 1) env.error("first descriptor not waiting in the FIFO");
      wait_init();
      wait_idle();
      flush();
    end
  endtask

  // random soak over a key pool
  task automatic test_soak(input int unsigned key_count, input int unsigned count);
    key_t keys[$];
    fill_pool(key_count, keys);
    env.key_pool = keys;
    env.desc_total = count;
    env.desc_rate = 70;
    env.page_span = 64;
    env.cut_period = 2500;
    env.late_cycles = 20;
    env.drain_random = 1;
    env.duplicate_free_rate = 10;
    env.stale_free_rate = 5;
    wait_idle();
    env.cut_period = 0;
    flush();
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
      while (trk.nonempty[0][bin]) begin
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
      while (trk.nonempty[0][bin]) begin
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
    fill_pool(NUM_BINS + 8, keys);
    env.drain_on = 0;
    env.free_after_visit = 0;
    for (int i = 0; i < NUM_BINS; i++) owners.push_back(keys[i]);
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
      plan_desc(at, keys[NUM_BINS+offset], 1, 0);
      env.free_plan.push_back('{cycle: at + offset - 4, req: f});
      wait_idle();
      if (trk.parked) env.error("lookup still parked after the free");
    end
    if (env.stat_wake_same_cycle == 0) env.error("no park met a free in the same cycle");
    env.free_after_visit = 1;
    flush();
  endtask

  // a parked lookup squashes younger hits, which then leave in order
  task automatic test_park_squash();
    key_t keys  [$];
    key_t owners[$];
    fill_pool(NUM_BINS + 4, keys);
    env.drain_on = 0;
    for (int i = 0; i < NUM_BINS; i++) owners.push_back(keys[i]);
    warm(owners, 0);
    for (int round = 0; round < 4; round++) begin
      int unsigned at = env.cycle + 2;
      plan_desc(at, keys[NUM_BINS+round], 1, 0);
      for (int i = 0; i < 20; i++) plan_desc(at, owners[i+20*round], i, 0);
      wait_cycles(60);
      if (!trk.parked) env.error("new key did not park");
      plan_visit(env.cycle + 1, env.model.map[owners[100+round]].bin, 0);
      wait_idle();
    end
    env.drain_on = 1;
    flush();
  endtask

  // -------------------------------------------------------------------------------------------

  initial begin
    env = new();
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
      "soak200": test_soak(200, 20000);
      "soak300": test_soak(300, 20000);
      "read_collision": test_read_collision();
      "clear_meets_set": test_clear_meets_set();
      "wake_same_cycle": test_wake_same_cycle();
      "park_squash": test_park_squash();
      default: env.error($sformatf("unknown test %s", test_name));
    endcase
    env.report(test_name);
    if (env.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", env.errors);
    $finish;
  end

endmodule
