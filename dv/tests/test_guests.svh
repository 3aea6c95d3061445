// Dirty-page tracking per guest: directed cases of guests that share the bin pool, and
// random writes, cuts and enables spread over the guests

class nk_guest_test extends nk_test;
  localparam bit [15:0] WRITER = 16'h02F0;
  localparam bit [63:0] RING_STRIDE = 64'h0000_0000_0100_0000;
  localparam bit [63:0] RECORD_STRIDE = 64'h0000_0000_0000_1000;
  // guest g's epoch vector is GUEST_VECTORS + g, clear of the vectors of the 1.0 sources
  localparam int unsigned GUEST_VECTORS = 16;
  localparam int unsigned DRAIN_WAIT = 60000;

  nk_window_plan plan;
  // reads of RECORDS_CNT and DISCARD_CNT that the model could compare
  int unsigned counter_reads[2];

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function nk_trk_model guest(int unsigned g);
    return env.model.trk.guests[g];
  endfunction

  // RECORDS_CNT and DISCARD_CNT of a guest, which the scoreboard compares with the model's
  // counts where the model can give them
  task read_counters(int unsigned g);
    bit [31:0] value;
    env.cycles(nk_trk_model::DISCARD_SETTLE + 1);
    if (!guest(g).records_open && !guest(g).draining()) counter_reads[0]++;
    env.reg_read(SIDE_H, trk_reg(g, R_RECORDS_CNT), value);
    if (!guest(g).discards_open && env.model.trk.discards_settled(env.now())) counter_reads[1]++;
    env.reg_read(SIDE_H, trk_reg(g, R_DISCARD_CNT), value);
  endtask

  // Guest g's ring, producer index and completion record, apart from every other guest's
  task program_guest(int unsigned g, int unsigned ring_slots = 4096);
    bit [63:0] ring = RING_BASE + 64'(g) * RING_STRIDE;
    bit [63:0] crec = CREC_ADDR + 64'(g) * RECORD_STRIDE;
    bit [63:0] pidx = PIDX_ADDR + 64'(g) * RECORD_STRIDE;
    env.reg_write(SIDE_H, trk_reg(g, R_RING_BASE_LO), ring[31:0]);
    env.reg_write(SIDE_H, trk_reg(g, R_RING_BASE_HI), ring[63:32]);
    env.reg_write(SIDE_H, trk_reg(g, R_RING_SIZE), ring_slots);
    env.reg_write(SIDE_H, trk_reg(g, R_RING_CONS), 0);
    env.reg_write(SIDE_H, trk_reg(g, R_CREC_ADDR_LO), crec[31:0]);
    env.reg_write(SIDE_H, trk_reg(g, R_CREC_ADDR_HI), crec[63:32]);
    env.reg_write(SIDE_H, trk_reg(g, R_PIDX_ADDR_LO), pidx[31:0]);
    env.reg_write(SIDE_H, trk_reg(g, R_PIDX_ADDR_HI), pidx[63:32]);
  endtask

  // Chassis PASID entry g maps PASID_FIRST + g of the writer to guest g, with the same PASID.
  task map_pasids();
    for (int g = 0; g < TRK_GUESTS; g++) set_pasid_guest(g, g);
    env.reg_write(SIDE_H, xlat_block(SIDE_C) + X_PASID_VALID, (1 << TRK_GUESTS) - 1);
    env.reg_write(SIDE_H, xlat_block(SIDE_C) + X_XCTRL, XCTRL_PASID);
  endtask

  task set_pasid_guest(int index, int unsigned g);
    bit [19:0] pasid = PASID_FIRST + 20'(index);
    env.reg_write(SIDE_H, pasid_reg(SIDE_C, index, P_SRC), 32'(pasid));
    env.reg_write(SIDE_H, pasid_reg(SIDE_C, index, P_RID), 32'(WRITER));
    env.reg_write(SIDE_H, pasid_reg(SIDE_C, index, P_XLAT), {5'h0, 3'(g), 4'h0, pasid});
  endtask

  // Every guest programmed, the given own enables and the master enable set. Chassis windows
  // 1 and 3 hold 512 regions each, 5 and 7 eight.
  task setup(bit [TRK_GUESTS-1:0] enables = '1, int unsigned ring_slots = 4096);
    plan = new();
    plan.widen_tracked();
    bring_up(0);
    if (env.tracker_en) begin
      for (int g = 0; g < TRK_GUESTS; g++) program_guest(g, ring_slots);
      for (int g = 1; g < TRK_GUESTS; g++)
        env.reg_write(SIDE_H, R_MSIX_SRC_VEC + 16'(4 * (IRQ_EPOCH_GUEST1 + g - 1)),
                      GUEST_VECTORS + g);
      env.reg_write(SIDE_H, R_GUEST_EN, 32'(enables));
      env.reg_write(SIDE_H, R_TRK_CTRL, 1);
    end
    plan.apply(env);
    map_pasids();
    env.sync(SIDE_H);
    env.sync(SIDE_C);
  endtask

  // A tracked write of guest g, tagged with its PASID, into page p of region r of window w
  function nk_tlp guest_write(int unsigned g, int window, int unsigned region, int unsigned page,
                              int unsigned dwords = 1);
    bit [31:0] values[$];
    bit [63:0] offset = 64'(region) * 64'h20_0000 + 64'(page) * 64'h1000;
    nk_tlp tlp;
    nk_fill(values, dwords, 32'(g << 24) ^ 32'(region * 512 + page));
    tlp = env.make_write(SIDE_C, plan.address(SIDE_C, window, offset), values, WRITER);
    tlp.pfx_valid = 1;
    tlp.pfx = nk_pasid_prefix(PASID_FIRST + 20'(g));
    return tlp;
  endfunction

  function void send_guest(int unsigned g, int window, int unsigned region, int unsigned page,
                           int unsigned dwords = 1);
    env.send(SIDE_C, guest_write(g, window, region, page, dwords));
  endfunction

  // A host register write applied at the end of the cycle that ends at the given edge
  function nk_tlp timed_write(bit [15:0] offset, bit [31:0] value, longint applied);
    bit [31:0] values[$];
    nk_tlp tlp;
    values.push_back(value);
    tlp = env.make_write(SIDE_H, H_BAR + offset, values, H_SW_RID);
    tlp.not_before = applied - 7;
    return tlp;
  endfunction

  function bit draining(bit [TRK_GUESTS-1:0] set);
    for (int g = 0; g < TRK_GUESTS; g++) if (set[g] && guest(g).draining()) return 1;
    return 0;
  endfunction

  task wait_drained(bit [TRK_GUESTS-1:0] set, int unsigned limit = DRAIN_WAIT);
    int unsigned waited;
    while (env.tracker_en && draining(set)) begin
      @(posedge env.sys.clk);
      if (++waited > limit)
        nk_report::fatal(name, $sformatf("guests %02h still draining after %0d cycles", set,
                                         limit));
    end
  endtask

  task cut_guests(bit [TRK_GUESTS-1:0] set, bit wait_done = 1);
    env.reg_write(SIDE_H, R_GUEST_CUT, 32'(set));
    env.sync(SIDE_H);
    if (wait_done) wait_drained(set);
  endtask

  task expect_register(bit [15:0] offset, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] value;
    env.reg_read(SIDE_H, offset, value);
    if ((value & mask) != (expected & mask))
      nk_report::error(name, $sformatf("%s reads %08h, expected %08h under mask %08h", what,
                                       value, expected, mask));
  endtask

  function nk_epoch_log log_of(int unsigned g, int unsigned number);
    if (!guest(g).logs.exists(number)) return null;
    return guest(g).logs[number];
  endfunction

  function bit page_reported(int unsigned g, int unsigned number, int window,
                             bit [63:0] host_page);
    nk_epoch_log log = log_of(g, number);
    bit [45:0] key = {3'(window), host_page[63:21]};
    if (log == null || !log.seen_crec || !log.reported.exists(key)) return 0;
    return log.reported[key][host_page[20:12]];
  endfunction

  function bit [63:0] host_page(int window, int unsigned region, int unsigned page);
    return plan.xlat[SIDE_C][window] + 64'(region) * 64'h20_0000 + 64'(page) * 64'h1000;
  endfunction

  // completion record and interrupt of an epoch, counted from its cut
  function longint completion_cycles(nk_epoch_log log);
    longint last = (log.crec_time > log.msix_time) ? log.crec_time : log.msix_time;
    if (!log.seen_crec || !log.seen_msix) return -1;
    return last - log.cut_edge;
  endfunction
endclass

class test_guests extends nk_guest_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // Case: guest 2 is cut by its own CUT register in the cycle in which a write of guest 1 to a
  // new region is decoded, and one cycle either side. The write stays in guest 1's epoch.
  task cut_meets_other_write();
    for (int shift = -1; shift <= 1; shift++) begin
      nk_tlp write;
      nk_tlp cut_write;
      longint when;
      int unsigned number = guest(1).epoch;
      env.phase = $sformatf("guest 2 cut %0d cycles from a guest 1 write's decode", shift);
      send_guest(2, 3, 10 + shift, 5);
      env.wait_idle(10);
      when = env.now() + 12;
      write = guest_write(1, 5, 2 + shift, 100 + shift);
      write.not_before = when;
      cut_write = timed_write(trk_reg(2, R_CUT), 1, when + 1 + shift);
      env.send(SIDE_C, write);
      env.send(SIDE_H, cut_write);
      env.wait_idle(10);
      if (write.rx_time != when || cut_write.rx_time != cut_write.not_before)
        nk_report::error(name, "cut and write did not meet as planned");
      wait_drained(8'h04);
      cut_guests(8'h02);
      if (!page_reported(1, number, 5, host_page(5, 2 + shift, 100 + shift)))
        nk_report::error(name, $sformatf("guest 1's write at shift %0d is not in its epoch %0d",
                                         shift, number));
    end
  endtask

  // Case: guest 3 holds every bin in epoch 0 and is cut, so its old parity is 0. Guest 4 has
  // never been cut, so its current parity is 0 too, and its writes to new regions take the
  // bins that guest 3's drain frees.
  task bin_handover();
    env.phase = "guest 3 fills the pool";
    env.driver[SIDE_C].gap_max = 0;
    for (int region = 0; region < NUM_BINS; region++) send_guest(3, 1, region, region % 512);
    env.wait_idle(10);
    env.phase = "guest 3 cut, guest 4 takes its bins";
    cut_guests(8'h08, 0);
    for (int region = 0; region < 96; region++) send_guest(4, 3, region, 511 - region);
    // guest 3 again in its new epoch, on some of its old regions
    for (int region = 0; region < 16; region++) send_guest(3, 1, region, 7);
    env.wait_idle();
    wait_drained(8'h08);
    cut_guests(8'h18);
  endtask

  // Case: guest 5's write to a new region parks in a pool full of guest 6's bins, then
  // guest 6 is cut and its drain frees a bin for the parked lookup.
  task parked_while_other_drains();
    bit [31:0] status;
    env.phase = "guest 6 fills the pool";
    env.driver[SIDE_C].gap_max = 0;
    for (int region = 0; region < NUM_BINS; region++) send_guest(6, 1, region, 3);
    env.wait_idle(10);
    env.phase = "guest 5 parks";
    send_guest(5, 3, 40, 41);
    env.cycles(200);
    // pool full is shared and reads the same in every bank
    env.reg_read(SIDE_H, R_TRK_STATUS, status);
    if (!status[3]) nk_report::error(name, $sformatf("TRK_STATUS %08h: no pool full", status));
    env.reg_read(SIDE_H, trk_reg(5, R_TRK_STATUS), status);
    if (!status[3])
      nk_report::error(name, $sformatf("guest 5's TRK_STATUS %08h: no pool full", status));
    env.phase = "guest 6 drains";
    cut_guests(8'h40, 0);
    env.wait_idle();
    wait_drained(8'h40);
    cut_guests(8'h60);
  endtask

  // Case: guest 2's own enable cleared while its writes are in flight. The clear cuts it, the
  // writes decoded up to the clear are in the closing epoch and the later ones untracked.
  // Setting the enable again tracks its writes in the epoch that the clear opened.
  task stop_in_flight();
    int unsigned number = guest(2).epoch;
    bit [31:0] epoch;
    env.phase = "guest 2 stopped under its own writes";
    env.driver[SIDE_C].gap_max = 0;
    fork
      for (int i = 0; i < 120; i++) send_guest(2, 1, i % 40, i, 1 + i % 3);
      begin
        env.cycles(40);
        env.reg_write(SIDE_H, R_GUEST_EN, 32'hFB);
        env.sync(SIDE_H);
      end
    join
    env.wait_idle();
    wait_drained(8'h04);
    env.reg_read(SIDE_H, trk_reg(2, R_EPOCH), epoch);
    if (epoch != number + 1)
      nk_report::error(name, $sformatf("guest 2's EPOCH %0d after the clear, expected %0d", epoch,
                                       number + 1));
    expect_register(R_GUEST_EN, 32'hFB, 32'hFF, "GUEST_EN");
    env.phase = "guest 2 started again";
    env.reg_write(SIDE_H, R_GUEST_EN, 32'hFF);
    env.sync(SIDE_H);
    expect_register(trk_reg(2, R_EPOCH), number + 1, '1, "guest 2's EPOCH after the set");
    for (int i = 0; i < 20; i++) send_guest(2, 1, i, 300 + i);
    env.wait_idle();
    cut_guests(8'h04);
  endtask

  // Case: PASID entry 1 is rewritten from guest 1 to guest 7 while writes through it are in
  // flight, one write a cycle on either side of the cycle the rewrite is applied.
  task pasid_rewrite();
    nk_tlp rewrite;
    longint applied;
    env.phase = "PASID entry 1 rewritten under its writes";
    env.wait_idle(10);
    applied = env.now() + 40;
    rewrite = timed_write(pasid_reg(SIDE_C, 1, P_XLAT), {5'h0, 3'd7, 4'h0, PASID_FIRST + 20'd1},
                          applied);
    env.send(SIDE_H, rewrite);
    for (int i = 0; i < 40; i++) begin
      nk_tlp write = guest_write(1, 3, i % 6, 2 * i);
      write.not_before = applied - 20 + i;
      env.send(SIDE_C, write);
    end
    env.wait_idle();
    if (rewrite.rx_time != rewrite.not_before)
      nk_report::error(name, "the PASID rewrite was not applied in the planned cycle");
    cut_guests(8'h82);
    set_pasid_guest(1, 1);
    env.sync(SIDE_H);
  endtask

  // Case: all 256 bins held, 32 by each guest, and every guest cut with one GUEST_CUT write.
  // New writes of every guest arrive while they drain. Guest 7's 32 records do not fit its
  // ring of 16 slots, so its epoch must declare overflow.
  task cut_all_full();
    env.phase = "every guest holds 32 bins";
    program_guest(7, 16);
    env.sync(SIDE_H);
    env.driver[SIDE_C].gap_max = 0;
    for (int region = 0; region < NUM_BINS; region++)
      send_guest(region % TRK_GUESTS, 1 + 2 * (region / 128), region % 128, region % 64, 2);
    env.wait_idle(10);
    env.phase = "every guest cut at once";
    cut_guests('1, 0);
    for (int i = 0; i < 64; i++) send_guest(i % TRK_GUESTS, 1, 200 + i, i);
    env.wait_idle();
    wait_drained('1);
    cut_guests('1);
  endtask

  // DR21: guest 1 (never cut, parity 0) writes one-beat writes back to back into the pages of
  // word 0 of one region, while guest 2, cut at epoch 0 and so draining parity 0, holds bins
  // with pages in word 0. The drain target is 1,500 cycles for 256 dense bins at half load, so
  // guest 2's 32 bins must complete within that even under full-rate writes.
  task word_at_full_rate();
    localparam int unsigned BOUND = 1500;
    localparam int unsigned BURST = 3000;
    nk_epoch_log log;
    longint took;
    bit stop;
    env.phase = "guest 2 dirties word 0 of 32 regions";
    nk_backpressure(env, SIDE_H, 0, 1);
    env.driver[SIDE_C].gap_max = 0;
    for (int region = 0; region < 32; region++)
      for (int page = 0; page < 64; page += 9) send_guest(2, 3, region, page);
    env.wait_idle(10);
    env.phase = "guest 1 at full rate on word 0 while guest 2 drains";
    fork
      for (int i = 0; !stop; i++) begin
        while (env.driver[SIDE_C].pending() >= 8) @(posedge env.sys.clk);
        send_guest(1, 5, 4, i % 64);
        if (i >= BURST) stop = 1;
      end
      begin
        env.cycles(100);
        env.reg_write(SIDE_H, trk_reg(2, R_CUT), 1);
      end
    join
    env.wait_idle();
    wait_drained(8'h06);
    log = log_of(2, 0);
    if (log == null || !log.closed) begin
      nk_report::error(name, "guest 2 was not cut");
      return;
    end
    took = completion_cycles(log);
    nk_report::info(name, $sformatf("guest 2's drain under full-rate writes: %0d cycles", took));
    if (took < 0 || took > BOUND)
      nk_report::error(name, $sformatf(
                       "guest 2's completion record and interrupt took %0d cycles from the cut, bound %0d",
                       took, BOUND));
    cut_guests(8'h02);
  endtask

  // DR22: guests 0 and 1 cut together, guest 0 with one sparse bin and guest 1 with 120
  // dense ones. Guest 0 is cut again at once and writes the same page in its next epoch of
  // the same parity, which must report it again.
  task sparse_with_dense();
    env.phase = "guest 0 sparse, guest 1 dense";
    send_guest(0, 5, 1, 17);
    for (int region = 0; region < 120; region++)
      for (int word = 0; word < 8; word++) send_guest(1, 1, region, 64 * word + region % 64);
    env.wait_idle(10);
    cut_guests(8'h03, 0);
    wait_drained(8'h01);
    if (draining(8'h02)) nk_report::info(name, "guest 0 completed while guest 1 drains");
    cut_guests(8'h01);
    send_guest(0, 5, 1, 17);
    env.wait_idle(10);
    cut_guests(8'h01);
    wait_drained(8'h03);
    if (!page_reported(0, 0, 5, host_page(5, 1, 17)) || !page_reported(0, 2, 5, host_page(5, 1, 17)))
      nk_report::error(name, "guest 0's sparse page is missing from epoch 0 or 2");
    cut_guests(8'h02);
  endtask

  // DR23: guest 1 holds every bin in its current epoch. Guest 0 is cut in the decode cycle of
  // its write W to a new region, so W is of guest 0's closing epoch and parks, and guest 0's
  // drain has nothing to read or free. W must be discarded with overflow for that epoch, and
  // guest 0 must complete without a cut of guest 1.
  task late_write_parks();
    localparam int unsigned BOUND = 2000;
    nk_tlp write;
    nk_tlp cut_write;
    nk_epoch_log log;
    longint when;
    bit [31:0] value;
    int unsigned number = guest(0).epoch;
    env.phase = "guest 1 fills the pool";
    env.driver[SIDE_C].gap_max = 0;
    for (int region = 0; region < NUM_BINS; region++) send_guest(1, 1, region, region % 512);
    env.wait_idle(10);
    env.phase = "guest 0 cut in the decode cycle of its write to a new region";
    when = env.now() + 12;
    write = guest_write(0, 3, 77, 78);
    write.not_before = when;
    cut_write = timed_write(trk_reg(0, R_CUT), 1, when + 1);
    env.send(SIDE_C, write);
    env.send(SIDE_H, cut_write);
    for (int waited = 0; !(env.tracker_en && log_of(0, number) != null &&
                           log_of(0, number).seen_crec); waited++) begin
      @(posedge env.sys.clk);
      if (waited > BOUND) begin
        nk_report::error(name, $sformatf(
                         "guest 0 did not complete within %0d cycles of the cut", BOUND));
        break;
      end
    end
    if (write.rx_time != when || cut_write.rx_time != cut_write.not_before)
      nk_report::error(name, "cut and write did not meet as planned");
    log = log_of(0, number);
    if (log != null && log.seen_crec && !log.declared_overflow)
      nk_report::error(name, "guest 0's epoch lost its parked write but declares no overflow");
    env.reg_read(SIDE_H, trk_reg(0, R_DISCARD_CNT), value);
    if (value != 1) nk_report::error(name, $sformatf("guest 0's DISCARD_CNT %0d, expected 1", value));
    env.reg_read(SIDE_H, R_GUEST_OVF, value);
    if (value[1:0] != 2'b01)
      nk_report::error(name, $sformatf("GUEST_OVF %02h, expected bit 0 alone", value));
    env.phase = "guest 1 cut";
    env.reg_write(SIDE_H, trk_reg(0, R_TRK_OVF), 1);
    cut_guests(8'h02);
    env.wait_idle();
  endtask

  // DR23 after frees: guest 0 first records a few regions and drains, so the drain has freed
  // bins before the case. Then as in DR23 guest 1 fills the pool and guest 0 is cut in the
  // decode cycle of its write W to a new region. Guest 0's closing epoch holds no bin, so the
  // requirement's drain time of 1,500 cycles bounds its completion, of which the discard of W
  // takes a few cycles.
  task late_write_parks_after_frees(int unsigned freed);
    localparam int unsigned BOUND = 1500;
    nk_tlp write;
    nk_tlp cut_write;
    nk_epoch_log log;
    longint when;
    longint took;
    bit [31:0] value;
    bit [TRK_GUESTS-1:0] sticky;
    int unsigned number;
    int unsigned other_epoch;

    env.phase = $sformatf("guest 0 records %0d regions and drains", freed);
    for (int region = 0; region < freed; region++) send_guest(0, 3, region, 3 * region);
    env.wait_idle(10);
    cut_guests(8'h01);
    log = log_of(0, guest(0).epoch - 1);
    if (log == null || !log.seen_crec || log.declared_overflow)
      nk_report::error(name, "guest 0's first epoch did not complete cleanly");

    env.phase = "guest 1 fills the pool";
    number = guest(0).epoch;
    other_epoch = guest(1).epoch;
    env.driver[SIDE_C].gap_max = 0;
    for (int region = 0; region < NUM_BINS; region++) send_guest(1, 1, region, region % 512);
    env.wait_idle(10);

    env.phase = "guest 0 cut in the decode cycle of its write to a new region";
    when = env.now() + 12;
    write = guest_write(0, 3, 77, 78);
    write.not_before = when;
    cut_write = timed_write(trk_reg(0, R_CUT), 1, when + 1);
    env.send(SIDE_C, write);
    env.send(SIDE_H, cut_write);
    while (env.now() <= when + 1 + BOUND + 10) begin
      log = log_of(0, number);
      if (log != null && log.seen_crec && log.seen_msix) break;
      @(posedge env.sys.clk);
    end
    if (write.rx_time != when || cut_write.rx_time != cut_write.not_before)
      nk_report::error(name, "cut and write did not meet as planned");

    log = log_of(0, number);
    took = (log == null) ? -1 : completion_cycles(log);
    nk_report::info(name, $sformatf("guest 0's completion after %0d frees: %0d cycles", freed,
                                    took));
    if (took < 0 || took > BOUND)
      nk_report::error(name, $sformatf(
                       "guest 0's completion record and interrupt took %0d cycles from the cut, bound %0d",
                       took, BOUND));
    if (log != null && log.seen_crec && !log.declared_overflow)
      nk_report::error(name, "guest 0's epoch lost its parked write but declares no overflow");
    if (guest(0).discards != 1)
      nk_report::error(name, $sformatf("the model discarded %0d writes of guest 0, expected 1",
                                       guest(0).discards));
    env.reg_read(SIDE_H, trk_reg(0, R_DISCARD_CNT), value);
    if (value != guest(0).discards)
      nk_report::error(name, $sformatf("guest 0's DISCARD_CNT %0d, expected %0d", value,
                                       guest(0).discards));
    for (int g = 0; g < TRK_GUESTS; g++) sticky[g] = guest(g).overflow_sticky;
    expect_register(R_GUEST_OVF, 32'(sticky), '1, "GUEST_OVF");
    if (sticky != 8'h01)
      nk_report::error(name, $sformatf("the model's sticky overflow set is %02h, expected guest 0 alone",
                                       sticky));

    // guest 1 must not have been cut for guest 0 to complete
    if (guest(1).epoch != other_epoch || draining(8'h02))
      nk_report::error(name, "guest 1 was cut during the case");
    expect_register(trk_reg(1, R_EPOCH), other_epoch, '1, "guest 1's EPOCH");

    env.phase = "guest 1 cut";
    env.reg_write(SIDE_H, trk_reg(0, R_TRK_OVF), 1);
    cut_guests(8'h02);
    env.wait_idle();
  endtask

  // DR24: the master enable keeps its 1.0 timing and never cuts; an own-enable clear cuts,
  // and is refused while its guest drains.
  task enables();
    bit [31:0] value;
    int unsigned number;
    env.phase = "reset values";
    env.reset();
    env.wait_credits();
    env.program_msix(SIDE_H);
    env.program_msix(SIDE_C);
    program_guest(0);
    plan.apply(env);
    map_pasids();
    env.sync(SIDE_H);
    expect_register(R_GUEST_EN, 32'h01, '1, "GUEST_EN after reset");
    expect_register(R_TIMER_GUESTS, 32'h01, '1, "TIMER_GUESTS after reset");
    expect_register(R_TRK_CTRL, 0, '1, "TRK_CTRL after reset");
    expect_register(trk_reg(1, R_RING_SIZE), 16, '1, "guest 1's RING_SIZE after reset");

    env.phase = "master enable clear: no tracking";
    for (int i = 0; i < 8; i++) send_guest(0, 1, i, i);
    env.wait_idle(20);
    env.reg_write(SIDE_H, R_TRK_CTRL, 1);
    env.sync(SIDE_H);
    env.cycles(20);
    for (int i = 0; i < 8; i++) send_guest(0, 1, 20 + i, i);
    env.wait_idle(20);
    env.phase = "master enable cleared: no cut";
    env.reg_write(SIDE_H, R_TRK_CTRL, 0);
    env.sync(SIDE_H);
    expect_register(R_EPOCH, 0, '1, "EPOCH after the master enable clear");
    env.cycles(20);
    for (int i = 0; i < 8; i++) send_guest(0, 1, 40 + i, i);
    env.wait_idle(20);
    env.reg_write(SIDE_H, R_TRK_CTRL, 1);
    env.sync(SIDE_H);
    env.cycles(20);
    env.reg_write(SIDE_H, R_CUT, 1);
    env.sync(SIDE_H);
    wait_drained(8'h01);

    env.phase = "own enable clear cuts";
    number = guest(0).epoch;
    for (int i = 0; i < 8; i++) send_guest(0, 1, 60 + i, i);
    env.wait_idle(20);
    env.reg_write(SIDE_H, R_GUEST_EN, 0);
    env.sync(SIDE_H);
    expect_register(R_EPOCH, number + 1, '1, "EPOCH after the own-enable clear");
    wait_drained(8'h01);
    for (int i = 0; i < 8; i++) send_guest(0, 1, 80 + i, i);
    env.wait_idle(20);
    env.reg_write(SIDE_H, R_GUEST_EN, 1);
    env.sync(SIDE_H);
    expect_register(R_EPOCH, number + 1, '1, "EPOCH after the own-enable set");

    env.phase = "own enable clear refused while draining";
    for (int region = 0; region < 120; region++)
      for (int word = 0; word < 8; word++) send_guest(0, 1, region, 64 * word + region % 64);
    env.wait_idle(10);
    env.reg_write(SIDE_H, R_CUT, 1);
    env.sync(SIDE_H);
    env.reg_write(SIDE_H, R_GUEST_EN, 0);
    env.sync(SIDE_H);
    if (!guest(0).draining()) nk_report::error(name, "the drain ended before the clear");
    expect_register(R_GUEST_EN, 1, '1, "GUEST_EN after a refused clear");
    expect_register(R_GUEST_OVERRUN, 1, '1, "GUEST_OVERRUN after a refused clear");
    expect_register(R_TRK_OVF, 2, 32'h2, "TRK_OVF cut overrun after a refused clear");
    wait_drained(8'h01);
    env.reg_write(SIDE_H, R_TRK_OVF, 2);
    env.wait_idle();
  endtask

  // writes, cuts and enables spread over the guests at random
  task random_guests(int unsigned rounds);
    nk_traffic traffic = new(env, plan);
    bit [TRK_GUESTS-1:0] enabled = '1;
    traffic.desc.read_percent = 10;
    for (int w = 1; w < NUM_WIN; w += 2)
      env.program_window(SIDE_C, w, plan.base[SIDE_C][w], plan.size[SIDE_C][w],
                         plan.xlat[SIDE_C][w],
                         CTRL_ENABLE | CTRL_TRACKED | (32'($urandom_range(0, 7)) << CTRL_GUEST_SHIFT));
    env.sync(SIDE_H);
    // without the tracker the tracked bit and the guest read 0
    for (int w = 1; w < NUM_WIN; w += 2) begin
      bit [31:0] ctrl;
      env.wait_commit(SIDE_C, w);
      env.reg_read(SIDE_H, window_reg(SIDE_C, w, W_CTRL), ctrl);
      if (!env.tracker_en && (ctrl & (CTRL_TRACKED | CTRL_GUEST)) != 0)
        nk_report::error(name, $sformatf("chassis window %0d CTRL reads %08h without the tracker",
                                         w, ctrl));
    end
    for (int round = 0; round < rounds; round++) begin
      env.phase = $sformatf("random guests, round %0d", round);
      fork
        traffic.run($urandom_range(30, 120), 32, 1, 1);
        for (int i = 0; i < 200; i++) begin
          nk_tlp write = guest_write($urandom_range(0, 7), 1 + 2 * $urandom_range(0, 3),
                                     $urandom_range(0, 7), $urandom_range(0, 511),
                                     $urandom_range(1, 8));
          // untagged writes take the guest of their window
          if ($urandom_range(0, 3) == 0) write.pfx_valid = 0;
          env.send(SIDE_C, write);
          env.cycles($urandom_range(0, 5));
        end
        // Cuts and enable changes, one at a time and only of guests that are not draining,
        // so that no cut meets the end of a drain.
        for (int action = 0; action < 6; action++) begin
          bit [TRK_GUESTS-1:0] set = TRK_GUESTS'($urandom());
          env.cycles($urandom_range(20, 200));
          for (int g = 0; g < TRK_GUESTS; g++) if (guest(g).draining()) set[g] = 0;
          if (set == 0) continue;
          case ($urandom_range(0, 3))
            0: env.reg_write(SIDE_H, trk_reg($clog2(set & -set), R_CUT), 1);
            1: env.reg_write(SIDE_H, R_GUEST_CUT, 32'(set));
            2: begin
              enabled ^= set;
              env.reg_write(SIDE_H, R_GUEST_EN, 32'(enabled));
            end
            default: begin
              bit [63:0] timer;
              env.reg_write(SIDE_H, R_TIMER_GUESTS, 32'(set));
              env.reg_read_wide(SIDE_H, R_TIMER_LO, timer);
              env.reg_write(SIDE_H, R_CMP_LO, 32'(timer + 64'd300));
              env.reg_write(SIDE_H, R_CMP_HI, 32'((timer + 64'd300) >> 32));
              env.reg_write(SIDE_H, R_TIMER_CTRL, 1);
              env.cycles(320);
              env.reg_write(SIDE_H, R_TIMER_CTRL, 0);
            end
          endcase
          env.sync(SIDE_H);
        end
      join
      env.wait_idle();
      wait_drained('1);
      for (int g = 0; g < TRK_GUESTS; g++) read_counters(g);
    end
    env.reg_write(SIDE_H, R_GUEST_EN, '1);
    cut_guests('1);
    env.wait_idle();
    for (int g = 0; g < TRK_GUESTS; g++) read_counters(g);
    nk_report::info(name, $sformatf("counter reads compared: %0d RECORDS_CNT, %0d DISCARD_CNT",
                                    counter_reads[0], counter_reads[1]));
    if (counter_reads[0] == 0 || counter_reads[1] == 0)
      nk_report::error(name, "no RECORDS_CNT or DISCARD_CNT read was compared");
  endtask

  virtual task run();
    string part;
    if (!$value$plusargs("PART=%s", part)) part = "random";
    if (!env.tracker_en) begin
      nk_report::info(name, "build without the tracker: tracked windows forward untracked");
    end
    setup((part == "enables") ? 8'h01 : 8'hFF);
    case (part)
      "cut_alloc": cut_meets_other_write();
      "handover": bin_handover();
      "parked": parked_while_other_drains();
      "stop": stop_in_flight();
      "pasid_rewrite": pasid_rewrite();
      "cut_all": cut_all_full();
      "dr21": word_at_full_rate();
      "dr22": sparse_with_dense();
      "dr23": late_write_parks();
      "dr23_freed": begin
        int unsigned freed = 5;
        void'($value$plusargs("FREED=%d", freed));
        late_write_parks_after_frees(freed);
      end
      "enables": enables();
      "random": random_guests(6);
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask
endclass

// DR25 with two guests: the host is contained while guest 1's records wait in LP behind
// writes without credit and guest 0 records its current epoch. Guest 1's completion record
// and guest 0's next one must both declare overflow.
class test_guest_contain extends test_contain_drain_ovf;
  localparam int unsigned RECORDER_REGIONS = 6;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  task program_guest1();
    bit [63:0] ring = RING_BASE + 64'h0100_0000;
    bit [63:0] crec = CREC_ADDR + 64'h1000;
    bit [63:0] pidx = PIDX_ADDR + 64'h1000;
    env.reg_write(SIDE_H, trk_reg(1, R_RING_BASE_LO), ring[31:0]);
    env.reg_write(SIDE_H, trk_reg(1, R_RING_BASE_HI), ring[63:32]);
    env.reg_write(SIDE_H, trk_reg(1, R_RING_SIZE), 4096);
    env.reg_write(SIDE_H, trk_reg(1, R_CREC_ADDR_LO), crec[31:0]);
    env.reg_write(SIDE_H, trk_reg(1, R_CREC_ADDR_HI), crec[63:32]);
    env.reg_write(SIDE_H, trk_reg(1, R_PIDX_ADDR_LO), pidx[31:0]);
    env.reg_write(SIDE_H, trk_reg(1, R_PIDX_ADDR_HI), pidx[63:32]);
    env.reg_write(SIDE_H, R_MSIX_SRC_VEC + 16'(4 * IRQ_EPOCH_GUEST1), 17);
    env.reg_write(SIDE_H, R_GUEST_EN, 32'h03);
    // tracked window 1 writes for guest 1, window 3 for guest 0
    env.program_window(SIDE_C, 1, plan.base[SIDE_C][1], plan.size[SIDE_C][1], plan.xlat[SIDE_C][1],
                       CTRL_ENABLE | CTRL_TRACKED | (32'd1 << CTRL_GUEST_SHIFT));
    env.wait_commit(SIDE_C, 1);
  endtask

  function nk_tlp recorder_write(int unsigned region, int unsigned page);
    bit [31:0] values[$];
    nk_fill(values, 1, 32'hD4B0_0000 + 32'(region * 512 + page));
    return env.make_write(SIDE_C, plan.address(SIDE_C, 3,
                                               64'(region) * 64'h20_0000 + 64'(page) * 64'h1000),
                          values, WRITER);
  endfunction

  virtual task run();
    nk_trk_model drainer;
    nk_trk_model recorder;
    nk_epoch_log log;
    bit [31:0] producer;
    int unsigned number;
    int unsigned waited;
    if (!env.tracker_en) begin
      nk_report::error(name, "needs the tracker");
      return;
    end
    plan = new();
    plan.widen_tracked();
    start();
    program_guest1();
    drainer = env.model.trk.guests[1];
    recorder = env.model.trk.guests[0];

    env.phase = "guest 1 dense, guest 0 records";
    for (int region = 0; region < REGIONS; region++)
      for (int word = 0; word < 8; word++)
        env.send(SIDE_C, tracked_write(region, 64 * word + region % 64));
    for (int region = 0; region < RECORDER_REGIONS; region++)
      env.send(SIDE_C, recorder_write(region, region));
    env.wait_idle();
    number = drainer.epoch;

    env.phase = "guest 1 cut with H TX stalled";
    starve_posted(SIDE_H);
    for (int i = 0; i < WAITING_WRITES; i++)
      env.send(SIDE_C, write_toward(SIDE_C, 64'hA000 + 64'(i) * 64'h40, 8));
    env.cycles(100);
    env.reg_write(SIDE_C, trk_reg(1, R_CUT), 1);
    env.cycles(POLL_GAP * 4);
    env.reg_read(SIDE_C, trk_reg(1, R_RING_PROD), producer);
    if (!drainer.draining()) nk_report::error(name, "guest 1's drain ended before the containment");

    env.phase = "host contained during guest 1's drain";
    contain_host(0);
    release_posted(SIDE_H);
    env.leave_containment(SIDE_C, SIDE_H);
    log = drainer.log_of(number);
    while (!log.seen_crec) begin
      @(posedge env.sys.clk);
      if (++waited > DRAIN_LIMIT) begin
        nk_report::error(name, "guest 1 sent no completion record");
        return;
      end
    end
    env.wait_idle();
    if (!log.declared_overflow)
      nk_report::error(name, "guest 1's draining epoch declares no overflow after the containment");
    check_landed_read(log);

    env.phase = "guest 0 cut after the containment";
    number = recorder.epoch;
    env.reg_write(SIDE_H, R_CUT, 1);
    env.sync(SIDE_H);
    log = recorder.log_of(number);
    waited = 0;
    while (!log.seen_crec) begin
      @(posedge env.sys.clk);
      if (++waited > DRAIN_LIMIT) begin
        nk_report::error(name, "guest 0 sent no completion record");
        return;
      end
    end
    env.wait_idle();
    if (!log.declared_overflow)
      nk_report::error(name, "guest 0's recording epoch declares no overflow after the containment");
  endtask
endclass
