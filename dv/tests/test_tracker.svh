// Dirty-page tracking: random tracked writes with register and timer cuts, then the corner
// cases one by one. The scoreboard compares each epoch's log with the model as page sets.

class test_tracker extends nk_test;
  nk_window_plan plan;
  localparam bit [15:0] WRITER = 16'h02B0;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // one tracked write of a few dwords into page p of region r of tracked window w
  function nk_tlp tracked_write(int window, int unsigned region, int unsigned page,
                                int unsigned dwords = 1);
    bit [31:0] values[$];
    bit [63:0] offset = 64'(region) * 64'h20_0000 + 64'(page) * 64'h1000 + 64'(4 * ($urandom() % 16));
    nk_fill(values, dwords, 32'(region * 512 + page));
    return env.make_write(SIDE_C, plan.address(SIDE_C, window, offset), values, WRITER);
  endfunction

  function void send_tracked(int window, int unsigned region, int unsigned page,
                             int unsigned dwords = 1);
    env.send(SIDE_C, tracked_write(window, region, page, dwords));
  endfunction

  // A register cut once every write sent so far has gone out, then wait for the epoch to
  // complete, so that the next cut is never refused by accident.
  task cut(side_e from = SIDE_H, bit settle = 1, bit drain = 1);
    int unsigned waited;
    if (settle) env.wait_idle(10);
    env.reg_write(from, R_CUT, 1);
    if (!drain || !env.tracker_en) return;
    env.sync(from);
    while (env.model.trk.draining()) begin
      @(posedge env.sys.clk);
      if (++waited > 50000) nk_report::fatal(name, "epoch never completed");
    end
  endtask

  task wait_epochs(int unsigned count, int unsigned limit = 100000);
    int unsigned waited;
    while (env.sb.completed_logs.size() < count) begin
      @(posedge env.sys.clk);
      if (++waited > limit)
        nk_report::fatal(name, $sformatf(
                         "%0d of %0d epochs completed", env.sb.completed_logs.size(), count));
    end
  endtask

  // Tracked chassis windows 1 and 3 hold 512 regions each, windows 5 and 7 hold eight.
  task setup(int unsigned ring_slots);
    plan = new();
    plan.widen_tracked();
    bring_up(0);
    if (env.tracker_en) env.program_tracker(ring_slots);
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
  endtask

  // random writes from the chassis, tracked and not, with register cuts between bursts
  task random_epochs(int unsigned epochs);
    nk_traffic traffic = new(env, plan);
    traffic.desc.read_percent = 10;
    for (int epoch = 0; epoch < epochs; epoch++) begin
      env.phase = $sformatf("random epoch %0d", epoch);
      fork
        traffic.run($urandom_range(50, 200), 32, 1, 1);
        for (int i = 0; i < 150; i++) begin
          send_tracked(1 + 2 * $urandom_range(0, 3), $urandom_range(0, 7), $urandom_range(0, 511),
                       $urandom_range(1, 8));
          env.cycles($urandom_range(0, 6));
        end
      join
      cut(side_e'(epoch % 2), 0, 1);
      env.cycles($urandom_range(0, 40));
    end
    env.wait_idle();
  endtask

  // timer cuts every period cycles, compare set from the timer that software reads
  task timer_epochs(int unsigned epochs, int unsigned period);
    bit [63:0] timer;
    int unsigned done = env.sb.completed_logs.size();
    env.phase = "timer cuts";
    env.reg_read_wide(SIDE_H, R_TIMER_LO, timer);
    env.reg_write(SIDE_H, R_CMP_LO, 32'(timer + 64'(period)));
    env.reg_write(SIDE_H, R_CMP_HI, 32'((timer + 64'(period)) >> 32));
    env.reg_write(SIDE_H, R_CUT_PERIOD, period);
    env.reg_write(SIDE_H, R_TIMER_CTRL, 1);
    env.sync(SIDE_H);
    // without the tracker no epoch completes, so the same time is spent instead
    for (
        longint start = env.now();
        env.tracker_en ? env.sb.completed_logs.size() < done + epochs :
         env.now() < start + longint'(epochs) * period;
    ) begin
      send_tracked(1 + 2 * $urandom_range(0, 3), $urandom_range(0, 7), $urandom_range(0, 511),
                   $urandom_range(1, 4));
      env.cycles($urandom_range(2, 12));
    end
    env.reg_write(SIDE_H, R_TIMER_CTRL, 0);
    env.wait_idle();
  endtask

  // a cut that fires in the very cycle a write to a new region is decoded, by register and
  // by the timer; and one cycle either side
  task cut_meets_write();
    for (int shift = -1; shift <= 1; shift++) begin
      nk_tlp write;
      nk_tlp cut_write;
      bit [31:0] values[$];
      longint when;
      env.phase = $sformatf("register cut %0d cycles from a write's decode", shift);
      env.wait_idle(10);
      when = env.now() + 10;
      write = tracked_write(5, 6, 100 + shift + 1);
      write.not_before = when;
      values.push_back(1);
      cut_write = env.make_write(SIDE_H, H_BAR + R_CUT, values, H_SW_RID);
      // a register write applies in cycle 7 of its path, the write is decoded in cycle 1
      cut_write.not_before = when - 6 + shift;
      env.send(SIDE_C, write);
      env.send(SIDE_H, cut_write);
      env.wait_idle(10);
      if (write.rx_time != when || cut_write.rx_time != when - 6 + shift)
        nk_report::error(name, "cut and write did not meet as planned");
      send_tracked(5, 7, 3);
      cut();
      env.wait_idle();
    end
    for (int shift = -1; shift <= 1; shift++) begin
      nk_tlp write;
      bit [63:0] compare;
      longint when;
      env.phase = $sformatf("timer cut %0d cycles from a write's decode", shift);
      env.wait_idle(10);
      when = env.now() + 60;
      write = tracked_write(7, 2, 200 + shift + 1);
      write.not_before = when;
      // the timer equals the compare value in the cycle that ends at the chosen edge
      compare = env.model.trk.timer_at(when + 1 + shift);
      env.reg_write(SIDE_H, R_CMP_LO, compare[31:0]);
      env.reg_write(SIDE_H, R_CMP_HI, compare[63:32]);
      env.reg_write(SIDE_H, R_CUT_PERIOD, 0);
      env.reg_write(SIDE_H, R_TIMER_CTRL, 1);
      env.send(SIDE_C, write);
      env.wait_idle(10);
      env.reg_write(SIDE_H, R_TIMER_CTRL, 0);
      send_tracked(7, 3, 5);
      cut();
      env.wait_idle();
    end
  endtask

  // Every bin taken, the epoch cut, and writes to new regions in the new epoch while the
  // old one drains. One-beat writes at full rate.
  task pool_full();
    bit [31:0] status;
    bit [31:0] count;
    env.phase = "pool full";
    env.driver[SIDE_C].gap_max = 0;
    for (int region = 0; region < NUM_BINS; region++) send_tracked(1, region, region % 512);
    cut(SIDE_H, 1, 0);
    // new regions in the new epoch: they wait for the drain to free bins
    for (int i = 0; i < 96; i++) send_tracked(3, i, 511 - i);
    env.reg_read(SIDE_H, R_TRK_STATUS, status);
    env.wait_idle();
    cut();
    env.wait_idle();
    env.reg_read(SIDE_H, R_POOLFULL_CNT, count);
    if (count == 0) nk_report::error(name, "POOLFULL_CNT did not count the full pool");
    if (env.sb.untriggered[env.model.src_vec[SIDE_H][IRQ_POOL_FULL][4:0]] == 0)
      nk_report::error(name, "no pool-full interrupt");
  endtask

  task ring_full();
    bit [31:0] value;
    env.phase = "ring fills";
    env.sb.auto_consume = 0;
    // ten dense regions need fifty slots of a ring that has fifteen
    for (int region = 0; region < 10; region++)
      for (int word = 0; word < 8; word++) send_tracked(3, region, 64 * word + region);
    cut();
    env.wait_idle();
    env.reg_read(SIDE_H, R_TRK_OVF, value);
    if (!value[0]) nk_report::error(name, $sformatf("TRK_OVF %08h: no sticky overflow", value));
    if (env.sb.untriggered[env.model.src_vec[SIDE_H][IRQ_OVERFLOW][4:0]] == 0)
      nk_report::error(name, "no overflow interrupt");
    env.reg_write(SIDE_H, R_TRK_OVF, 1);
    env.reg_write(SIDE_H, R_RING_CONS, env.model.trk.producer);
    env.sb.auto_consume = 1;
    env.sync(SIDE_H);
    send_tracked(3, 1, 1);
    cut();
    env.wait_idle();
  endtask

  task cut_overrun();
    bit [31:0] value;
    env.phase = "cut while draining";
    for (int region = 0; region < 120; region++)
      for (int word = 0; word < 6; word++) send_tracked(1, region, 64 * word + region % 64);
    cut(SIDE_H, 1, 0);
    env.cycles(30);
    cut(SIDE_C, 0, 0);
    env.wait_idle();
    while (env.model.trk.draining()) @(posedge env.sys.clk);
    env.reg_read(SIDE_H, R_TRK_OVF, value);
    if (!value[1]) nk_report::error(name, $sformatf("TRK_OVF %08h: no cut overrun", value));
    env.reg_write(SIDE_H, R_TRK_OVF, 2);
    send_tracked(1, 0, 0);
    cut();
    env.wait_idle();
  endtask

  // records name the host pages even when the window moves within the epoch
  task window_moves();
    bit [63:0] moved = plan.xlat[SIDE_C][5] + 64'h0000_0002_0000_0000;
    env.phase = "window moved within an epoch";
    for (int i = 0; i < 20; i++) send_tracked(5, i % 3, i * 7);
    env.wait_idle(10);
    env.reg_write(SIDE_H, window_reg(SIDE_C, 5, W_XLAT_LO), moved[31:0]);
    env.reg_write(SIDE_H, window_reg(SIDE_C, 5, W_XLAT_HI), moved[63:32]);
    env.reg_write(SIDE_H, window_reg(SIDE_C, 5, W_CTRL), CTRL_ENABLE | CTRL_TRACKED);
    env.wait_commit(SIDE_C, 5);
    for (int i = 0; i < 20; i++) send_tracked(5, i % 3, i * 7);
    cut();
    env.wait_idle();
  endtask

  // The completed log of one epoch, once the scoreboard has seen its completion record
  function nk_epoch_log completed_log(int unsigned number);
    foreach (env.sb.completed_logs[i])
    if (env.sb.completed_logs[i].number == number) return env.sb.completed_logs[i];
    nk_report::error(name, $sformatf("epoch %0d has no completion record", number));
    return null;
  endfunction

  // Case: the ring fills while epoch N drains and sets the sticky overflow; all 256 bins then
  // hold pages of N+1, a write to a 257th region is discarded at once, software clears the
  // sticky status, and N+1's completion record must still declare the overflow.
  task epoch_overflow();
    bit [31:0] value;
    int unsigned first;
    int unsigned later;
    nk_epoch_log log;

    env.phase = "ring fills while epoch N drains";
    env.sb.auto_consume = 0;
    first = env.model.trk.epoch;
    // 110 dense regions need 550 slots of a ring that holds 511
    for (int region = 0; region < 110; region++)
      for (int word = 0; word < 8; word++) send_tracked(1, region, 64 * word + region % 64);
    cut();
    env.wait_idle();
    log = completed_log(first);
    if (log != null && !log.declared_overflow)
      nk_report::error(name, "epoch N filled the ring without declaring overflow");
    env.reg_read(SIDE_H, R_TRK_OVF, value);
    if (!value[0]) nk_report::error(name, $sformatf("TRK_OVF %08h: no sticky overflow", value));
    env.reg_write(SIDE_H, R_RING_CONS, env.model.trk.producer);
    env.sync(SIDE_H);

    env.phase = "every bin held by epoch N+1";
    later = env.model.trk.epoch;
    for (int region = 0; region < NUM_BINS; region++) send_tracked(3, region, region % 512);
    env.wait_idle();

    env.phase = "write to a 257th region with the sticky overflow set";
    send_tracked(3, NUM_BINS + 44, 77);
    env.wait_idle();
    if (env.model.trk.discards != 1)
      nk_report::error(name, "the model does not take the 257th region's write as discarded");
    env.reg_read(SIDE_H, R_TRK_OVF, value);
    if (!value[2+later%2])
      nk_report::error(name, $sformatf(
                       "TRK_OVF %08h: no overflow pending for parity %0d", value, later % 2));
    env.reg_read(SIDE_H, R_DISCARD_CNT, value);
    if (value != env.model.trk.discards)
      nk_report::error(name, $sformatf(
                       "DISCARD_CNT %0d, expected %0d", value, env.model.trk.discards));

    env.phase = "sticky overflow cleared before the cut";
    env.reg_write(SIDE_H, R_TRK_OVF, 1);
    env.sync(SIDE_H);
    cut();
    env.wait_idle();
    log = completed_log(later);
    if (log != null && !log.declared_overflow)
      nk_report::error(name, "epoch N+1 lost a write but its completion record has no overflow");
    env.reg_read(SIDE_H, R_TRK_OVF, value);
    if (value[3:2] != 0 || value[0])
      nk_report::error(name, $sformatf("TRK_OVF %08h after N+1's completion record", value));

    // the next epoch is clean again
    env.phase = "epoch after the overflow";
    env.reg_write(SIDE_H, R_RING_CONS, env.model.trk.producer);
    env.sb.auto_consume = 1;
    env.sync(SIDE_H);
    later = env.model.trk.epoch;
    send_tracked(3, 2, 9);
    cut();
    env.wait_idle();
    log = completed_log(later);
    if (log != null && log.declared_overflow)
      nk_report::error(name, "an epoch after the overflow still declares one");
  endtask

  // Case: tracked window 2 is retranslated from A to B under traffic between two writes of one
  // epoch. The log must name exactly host pages A + 0x1000 and B + 0x2000.
  task remap_exact();
    localparam int WINDOW = 2;
    bit [63:0] old_xlat = plan.xlat[SIDE_C][WINDOW];
    bit [63:0] new_xlat = old_xlat + 64'h0000_0000_0040_0000;
    bit [63:0] pages[$];
    bit [31:0] values[$];
    nk_traffic traffic = new(env, plan);
    int unsigned number;
    nk_epoch_log log;

    env.phase = "window 2 tracked at its first translation";
    env.program_window(SIDE_C, WINDOW, plan.base[SIDE_C][WINDOW], plan.size[SIDE_C][WINDOW],
                       old_xlat, CTRL_ENABLE | CTRL_TRACKED);
    env.wait_commit(SIDE_C, WINDOW);
    if (env.tracker_en) cut();
    number = env.model.trk.epoch;
    nk_fill(values, 4, 32'hA000_1000);
    env.send(SIDE_C, env.make_write(SIDE_C, plan.address(SIDE_C, WINDOW, 64'h1000), values, WRITER
             ));
    env.wait_idle(10);

    // untracked traffic both ways while the new translation is committed
    env.phase = "window 2 retranslated under traffic";
    traffic.desc.windows_allowed = 8'b0101_0000;
    traffic.desc.read_percent = 20;
    fork
      traffic.run(60, 16);
      begin
        env.cycles(20);
        env.reg_write(SIDE_H, window_reg(SIDE_C, WINDOW, W_XLAT_LO), new_xlat[31:0]);
        env.reg_write(SIDE_H, window_reg(SIDE_C, WINDOW, W_XLAT_HI), new_xlat[63:32]);
        env.reg_write(SIDE_H, window_reg(SIDE_C, WINDOW, W_CTRL), CTRL_ENABLE | CTRL_TRACKED);
        env.wait_commit(SIDE_C, WINDOW);
      end
    join
    nk_fill(values, 4, 32'hB000_2000);
    env.send(SIDE_C, env.make_write(SIDE_C, plan.address(SIDE_C, WINDOW, 64'h2000), values, WRITER
             ));
    cut();
    env.wait_idle();
    if (!env.tracker_en) return;

    log = completed_log(number);
    if (log == null) return;
    foreach (log.reported[key]) begin
      if (key[45:43] != WINDOW)
        nk_report::error(name, $sformatf("record names window %0d", key[45:43]));
      for (int page = 0; page < 512; page++)
      if (log.reported[key][page]) pages.push_back({key[42:0], 21'h0} + 64'(page) * 64'h1000);
    end
    if (pages.size() != 2 || !(old_xlat + 64'h1000 inside {pages}) ||
        !(new_xlat + 64'h2000 inside {pages}))
      nk_report::error(name, $sformatf(
                       "epoch %0d names host pages %p, expected %h and %h",
                       number,
                       pages,
                       old_xlat + 64'h1000,
                       new_xlat + 64'h2000
                       ));
  endtask

  // a global reset in traffic, then tracked writes as early as the bridge takes them
  task reset_then_write();
    env.phase = "tracked writes straight after a global reset";
    for (int i = 0; i < 100; i++) send_tracked(1 + 2 * (i % 4), i % 8, i);
    env.cycles(30);
    env.reset();
    // only what the first tracked writes need, so that they arrive during the tracker's
    // initialization sweep
    env.program_tracker();
    env.sync(SIDE_H);
    env.program_window(SIDE_C, 1, plan.base[SIDE_C][1], plan.size[SIDE_C][1], plan.xlat[SIDE_C][1],
                       CTRL_ENABLE | CTRL_TRACKED);
    for (int i = 0; i < 40; i++) send_tracked(1, i, 3 * i);
    env.program_msix(SIDE_H);
    env.program_msix(SIDE_C);
    plan.apply(env);
    env.wait_idle();
    cut();
    env.wait_idle();
  endtask

  virtual task run();
    string part;
    if (!$value$plusargs("PART=%s", part)) part = "random";
    if (!env.tracker_en) begin
      nk_report::info(name, "build without the tracker: tracked windows forward untracked");
    end
    setup((part == "ring") ? 16 : (part == "epoch_overflow") ? 512 : 4096);
    case (part)
      "random": begin
        random_epochs(8);
        timer_epochs(4, 3000);
      end
      "cut": cut_meets_write();
      "pool": pool_full();
      "ring": ring_full();
      "overrun": cut_overrun();
      "window": window_moves();
      "epoch_overflow": epoch_overflow();
      "remap": remap_exact();
      "reset": reset_then_write();
      default: nk_report::error(name, {"no part ", part});
    endcase

  endtask
endclass
