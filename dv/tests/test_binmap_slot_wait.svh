// A write that waits for a bin map slot while bins are free

// Twelve keys of guest 2 fill the four rows of one key of guest 3 and the stash. The keys
// are built from the row hashes: every row is a parity, so a change of key bits whose rows
// are all zero keeps the rows.
class test_binmap_slot_wait extends nk_guest_test;
  localparam int unsigned HOLDER = 2;
  localparam int unsigned WAITER = 3;
  localparam int WINDOW = 1;
  // key bits [SPAN-1:0] are free to change, translated address bits up to 21 + SPAN
  localparam int SPAN = 36;
  localparam int unsigned BLOCKERS = nk_bin_map::CANDIDATES;
  localparam int unsigned WAIT_CYCLES = 300;
  localparam int unsigned FLOW_WAIT = 2000;
  localparam bit [31:0] STALL_CYCLES = 400;
  localparam int unsigned BEHIND = 64;

  bit [42:0] waiter_region;
  bit [42:0] holder_regions[$];

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  static function bit [27:0] rows_of(bit [48:0] key);
    bit [27:0] rows;
    for (int t = 0; t < nk_bin_map::TABLES; t++) rows[7*t+:7] = nk_bin_map::row_of(t, key);
    return rows;
  endfunction

  // Gaussian elimination over the rows of single key bits. Each bit that reduces to zero
  // gives a combination with zero rows, and the bits that do not span every row value.
  function void eliminate(bit [48:0] target, output bit [42:0] zero[$], output bit [42:0] reach,
                      output bit reached);
    bit [27:0] basis[28];
    bit [42:0] makes[28];
    bit have[28];
    bit [27:0] rows = rows_of(target);
    zero.delete();
    for (int j = 0; j < SPAN; j++) begin
      bit [27:0] syndrome = rows_of(49'(1) << j);
      bit [42:0] combination = 43'(1) << j;
      for (int p = 27; p >= 0 && syndrome != 0; p--) begin
        if (!syndrome[p]) continue;
        if (!have[p]) begin
          have[p] = 1;
          basis[p] = syndrome;
          makes[p] = combination;
          break;
        end
        syndrome ^= basis[p];
        combination ^= makes[p];
      end
      if (syndrome == 0) zero.push_back(combination);
    end
    reach = 0;
    for (int p = 27; p >= 0 && rows != 0; p--) begin
      if (!rows[p] || !have[p]) continue;
      rows ^= basis[p];
      reach ^= makes[p];
    end
    reached = rows == 0;
  endfunction

  function bit [48:0] key(int unsigned g, bit [42:0] region);
    return {3'(g), 3'(WINDOW), region};
  endfunction

  // Guest 3's key and twelve keys of guest 2 with the same four rows. A key of guest 2
  // differs from guest 3's in bit 46, so its region is changed by a combination with the
  // rows of bit 46, and then by a different combination with zero rows each.
  function bit build_keys();
    bit [42:0] zero[$];
    bit [42:0] reach;
    bit reached;
    waiter_region = 43'(plan.xlat[SIDE_C][WINDOW] >> 21);
    eliminate(49'(1) << 46, zero, reach, reached);
    if (!reached || zero.size() < 4) begin
      nk_report::error(name, $sformatf(
                       "key bits [%0d:0] give %0d zero combinations and %s bit 46's rows",
                       SPAN - 1, zero.size(), reached ? "reach" : "do not reach"));
      return 0;
    end
    holder_regions.delete();
    for (int n = 0; n < BLOCKERS; n++) begin
      bit [42:0] region = waiter_region ^ reach;
      for (int z = 0; z < 4; z++) if (n[z]) region ^= zero[z];
      holder_regions.push_back(region);
      if (rows_of(key(HOLDER, region)) != rows_of(key(WAITER, waiter_region))) begin
        nk_report::error(name, $sformatf("key %013h does not share the rows of %013h",
                                         key(HOLDER, region), key(WAITER, waiter_region)));
        return 0;
      end
    end
    return 1;
  endfunction

  // Window 1 is pointed at the region before each write, and the write waits out the band
  // in which it could take either translation.
  task write_region(int unsigned g, bit [42:0] region, int unsigned page);
    env.program_window(SIDE_C, WINDOW, plan.base[SIDE_C][WINDOW], plan.size[SIDE_C][WINDOW],
                       {region, 21'h0}, CTRL_ENABLE | CTRL_TRACKED);
    env.sync(SIDE_H);
    env.cycles(100);
    send_guest(g, WINDOW, 0, page);
  endtask

  task arrived(string what, output bit done);
    int unsigned waited;
    done = 1;
    while (env.driver[SIDE_C].pending() != 0) begin
      @(posedge env.sys.clk);
      if (++waited > FLOW_WAIT) begin
        nk_report::error(name, $sformatf("%s: %0d chassis writes unsent after %0d cycles", what,
                                         env.driver[SIDE_C].pending(), FLOW_WAIT));
        done = 0;
        return;
      end
    end
  endtask

  task expect_status(bit waiting, string what);
    bit [31:0] status;
    env.reg_read(SIDE_H, R_TRK_STATUS, status);
    if (status[3] != waiting)
      nk_report::error(name, $sformatf("TRK_STATUS %08h %s: bit 3 should read %0d", status, what,
                                       waiting));
  endtask

  // Twelve bins of guest 2, then guest 3's write, which must wait with 244 bins free
  task fill_and_wait(int unsigned page, output bit done);
    bit [48:0] waiter = key(WAITER, waiter_region);
    done = 0;
    foreach (holder_regions[n]) write_region(HOLDER, holder_regions[n], n);
    env.wait_idle(10);
    if (env.model.trk.bins_held() != BLOCKERS)
      nk_report::error(name, $sformatf("the model holds %0d bins, expected %0d",
                                       env.model.trk.bins_held(), BLOCKERS));
    nk_report::info(name, env.model.trk.map.describe(waiter));
    write_region(WAITER, waiter_region, page);
    env.cycles(WAIT_CYCLES);
    if (env.model.trk.parked.size() != 1) begin
      nk_report::error(name, $sformatf("%0d writes wait in the model, expected guest 3's alone",
                                       env.model.trk.parked.size()));
      return;
    end
    expect_status(1, "with twelve bins held and guest 3's write waiting");
    // writes of guest 2 to a region with a bin, queued behind the waiting one
    write_region(HOLDER, holder_regions[0], 0);
    for (int i = 1; i < BEHIND; i++) send_guest(HOLDER, WINDOW, 0, i);
    env.cycles(WAIT_CYCLES);
    nk_report::info(name, $sformatf("%0d chassis writes unsent behind guest 3's waiting write",
                                    env.driver[SIDE_C].pending()));
    done = 1;
  endtask

  function bit reported(int unsigned g, int unsigned number, bit [42:0] region, int unsigned page);
    nk_epoch_log log = log_of(g, number);
    bit [45:0] where = {3'(WINDOW), region};
    return log != null && log.reported.exists(where) && log.reported[where][page];
  endfunction

  // Guest 2's cut frees its bins, and guest 3's write takes one in guest 3's open epoch.
  task released_by_cut();
    int unsigned number = guest(WAITER).epoch;
    bit done;
    env.phase = "guest 3 waits for a slot, guest 2 cut";
    fill_and_wait(77, done);
    if (!done) return;
    cut_guests(8'h04, 0);
    arrived("after guest 2's cut", done);
    env.wait_idle();
    wait_drained(8'h04);
    expect_status(0, "after guest 2 drained");
    // Guest 2's writes decoded after its cut took bins while its drain freed others, in
    // slots the model cannot be sure of, so guest 2 is cut again.
    cut_guests(8'h0C);
    env.wait_idle();
    if (!reported(WAITER, number, waiter_region, 77))
      nk_report::error(name, $sformatf("guest 3's waiting write is not reported in its epoch %0d",
                                       number));
    if (log_of(WAITER, number) != null && log_of(WAITER, number).declared_overflow)
      nk_report::error(name, $sformatf("guest 3's epoch %0d declares overflow", number));
  endtask

  // With STALL_LIMIT set the waiting write is discarded with overflow for guest 3.
  task discarded_at_limit();
    int unsigned number = guest(WAITER).epoch;
    bit [31:0] value;
    bit done;
    env.phase = "guest 3 waits for a slot, STALL_LIMIT set";
    env.reg_write(SIDE_H, R_STALL_LIMIT, STALL_CYCLES);
    env.reg_write(SIDE_H, trk_reg(WAITER, R_DISCARD_CNT), 0);
    env.sync(SIDE_H);
    fill_and_wait(78, done);
    if (!done) return;
    arrived("after the stall limit", done);
    env.wait_idle();
    expect_status(0, "after the stall limit");
    env.reg_read(SIDE_H, trk_reg(WAITER, R_TRK_OVF), value);
    if (!value[0])
      nk_report::error(name, $sformatf("guest 3's TRK_OVF %08h: no sticky overflow", value));
    env.reg_read(SIDE_H, trk_reg(WAITER, R_DISCARD_CNT), value);
    if (value != 1)
      nk_report::error(name, $sformatf("guest 3's DISCARD_CNT %0d, expected 1", value));
    env.reg_write(SIDE_H, R_STALL_LIMIT, 0);
    cut_guests(8'h0C);
    env.wait_idle();
    if (reported(WAITER, number, waiter_region, 78))
      nk_report::error(name, $sformatf("guest 3's discarded write is reported in epoch %0d",
                                       number));
    if (log_of(WAITER, number) == null || !log_of(WAITER, number).declared_overflow)
      nk_report::error(name, $sformatf("guest 3's epoch %0d declares no overflow", number));
  endtask

  // Guest 3's sticky overflow is still set, so its write that finds no slot is discarded at
  // once and nothing waits.
  task discarded_at_once();
    int unsigned number = guest(WAITER).epoch;
    int unsigned model_discards;
    bit [31:0] value;
    bit done;
    env.phase = "guest 3 finds no slot with its sticky overflow set";
    env.reg_write(SIDE_H, trk_reg(WAITER, R_DISCARD_CNT), 0);
    env.sync(SIDE_H);
    foreach (holder_regions[n]) write_region(HOLDER, holder_regions[n], n);
    env.wait_idle(10);
    model_discards = guest(WAITER).discards;
    write_region(WAITER, waiter_region, 79);
    env.cycles(WAIT_CYCLES);
    if (guest(WAITER).discards != model_discards + 1)
      nk_report::error(name, "the model did not discard guest 3's write at once");
    write_region(HOLDER, holder_regions[0], 0);
    for (int i = 1; i < BEHIND; i++) send_guest(HOLDER, WINDOW, 0, i);
    arrived("with guest 3's sticky overflow set", done);
    env.wait_idle();
    if (env.model.trk.parked.size() != 0)
      nk_report::error(name, $sformatf("%0d writes wait in the model, expected none",
                                       env.model.trk.parked.size()));
    expect_status(0, "after guest 3's write was discarded at once");
    env.reg_read(SIDE_H, trk_reg(WAITER, R_DISCARD_CNT), value);
    if (value != 1)
      nk_report::error(name, $sformatf("guest 3's DISCARD_CNT %0d, expected 1", value));
    cut_guests(8'h0C);
    env.wait_idle();
    if (reported(WAITER, number, waiter_region, 79))
      nk_report::error(name, $sformatf("guest 3's discarded write is reported in epoch %0d",
                                       number));
    if (log_of(WAITER, number) == null || !log_of(WAITER, number).declared_overflow)
      nk_report::error(name, $sformatf("guest 3's epoch %0d declares no overflow", number));
    env.reg_write(SIDE_H, trk_reg(WAITER, R_TRK_OVF), 1);
    env.sync(SIDE_H);
  endtask

  virtual task run();
    setup();
    if (!env.tracker_en) begin
      nk_report::error(name, "needs the tracker");
      return;
    end
    if (!build_keys()) return;
    env.driver[SIDE_C].gap_max = 0;
    released_by_cut();
    discarded_at_limit();
    discarded_at_once();
    if (env.model.trk.map.predicted_waits == 0)
      nk_report::error(name, "the model predicted no wait for a slot");
  endtask
endclass
