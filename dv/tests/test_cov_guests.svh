// Directed cases of tracking per guest for the cover points of the test plan

class test_cov_guests extends nk_guest_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // each guest of the set writes one page of its own region of the given window
  task write_each(bit [TRK_GUESTS-1:0] set, int window, int unsigned page);
    for (int g = 0; g < TRK_GUESTS; g++) if (set[g]) send_guest(g, window, g, page);
    env.wait_idle(10);
  endtask

  // Each guest of the set must be in the epoch it had plus the given count, in the model and
  // in its EPOCH register, and its page of the last epoch must be in that epoch's records.
  task expect_epochs(bit [TRK_GUESTS-1:0] set, int unsigned start[TRK_GUESTS], int unsigned cuts,
                     int window, int unsigned page, string what);
    for (int g = 0; g < TRK_GUESTS; g++) begin
      if (!set[g]) continue;
      if (guest(g).epoch != start[g] + cuts)
        nk_report::error(name, $sformatf("%s: the model has guest %0d in epoch %0d, expected %0d",
                                         what, g, guest(g).epoch, start[g] + cuts));
      expect_register(trk_reg(g, R_EPOCH), start[g] + cuts, '1,
                      $sformatf("%s: guest %0d's EPOCH", what, g));
      if (!page_reported(g, start[g] + cuts - 1, window, host_page(window, g, page)))
        nk_report::error(name, $sformatf("%s: guest %0d's page is not in its epoch %0d", what, g,
                                         start[g] + cuts - 1));
    end
  endtask

  // Case: guests 0 and 7 write and are cut, first each by its own CUT register, then both by
  // one GUEST_CUT write, then both by one timer cut with TIMER_GUESTS naming both.
  task first_and_last();
    localparam bit [TRK_GUESTS-1:0] PAIR = 8'h81;
    int unsigned start[TRK_GUESTS];
    bit [63:0] timer;
    for (int g = 0; g < TRK_GUESTS; g++) start[g] = guest(g).epoch;

    env.phase = "guests 0 and 7, each by its own CUT";
    write_each(PAIR, 1, 20);
    env.reg_write(SIDE_H, trk_reg(0, R_CUT), 1);
    env.sync(SIDE_H);
    wait_drained(PAIR);
    env.reg_write(SIDE_H, trk_reg(7, R_CUT), 1);
    env.sync(SIDE_H);
    wait_drained(PAIR);
    expect_epochs(PAIR, start, 1, 1, 20, "own cuts");

    env.phase = "guests 0 and 7 by one GUEST_CUT";
    write_each(PAIR, 3, 21);
    cut_guests(PAIR);
    expect_epochs(PAIR, start, 2, 3, 21, "GUEST_CUT");

    env.phase = "guests 0 and 7 by one timer cut";
    write_each(PAIR, 5, 22);
    env.reg_write(SIDE_H, R_TIMER_GUESTS, 32'(PAIR));
    env.reg_read_wide(SIDE_H, R_TIMER_LO, timer);
    env.reg_write(SIDE_H, R_CMP_LO, 32'(timer + 64'd300));
    env.reg_write(SIDE_H, R_CMP_HI, 32'((timer + 64'd300) >> 32));
    env.reg_write(SIDE_H, R_TIMER_CTRL, 1);
    env.cycles(400);
    env.reg_write(SIDE_H, R_TIMER_CTRL, 0);
    env.sync(SIDE_H);
    wait_drained(PAIR);
    expect_epochs(PAIR, start, 3, 5, 22, "timer cut");

    // the other guests were never cut
    for (int g = 1; g < TRK_GUESTS - 1; g++)
      expect_register(trk_reg(g, R_EPOCH), start[g], '1, $sformatf("guest %0d's EPOCH", g));
    env.reg_write(SIDE_H, R_TIMER_GUESTS, 1);
  endtask

  // Case: guests 2 and 5 cut together. Guest 5 has a ring of 16 slots and 40 dirty regions,
  // so its epoch must declare overflow, while guest 2's four regions fit its ring of 4,096.
  task ring_of_one();
    int unsigned numbers[TRK_GUESTS];
    nk_epoch_log log;
    bit [TRK_GUESTS-1:0] sticky;
    env.phase = "guest 5's ring of 16 slots";
    program_guest(5, 16);
    env.sync(SIDE_H);
    for (int region = 0; region < 40; region++) send_guest(5, 1, region, region);
    for (int region = 0; region < 4; region++) send_guest(2, 3, region, 2 * region);
    env.wait_idle(10);
    numbers[2] = guest(2).epoch;
    numbers[5] = guest(5).epoch;

    env.phase = "guests 2 and 5 cut together";
    cut_guests(8'h24);
    log = log_of(5, numbers[5]);
    if (log == null || !log.seen_crec || !log.declared_overflow)
      nk_report::error(name, "guest 5's epoch does not declare overflow");
    log = log_of(2, numbers[2]);
    if (log == null || !log.seen_crec || log.declared_overflow)
      nk_report::error(name, "guest 2's epoch is missing or declares overflow");
    for (int region = 0; region < 4; region++)
      if (!page_reported(2, numbers[2], 3, host_page(3, region, 2 * region)))
        nk_report::error(name, $sformatf("guest 2's region %0d is not in its epoch", region));
    for (int g = 0; g < TRK_GUESTS; g++) sticky[g] = guest(g).overflow_sticky;
    if (sticky != 8'h20)
      nk_report::error(name, $sformatf("the model's sticky overflow set is %02h, expected guest 5 alone",
                                       sticky));
    expect_register(R_GUEST_OVF, 32'(sticky), '1, "GUEST_OVF");
    env.reg_write(SIDE_H, trk_reg(5, R_TRK_OVF), 1);
    env.sync(SIDE_H);
  endtask

  // Case: the shared timer, compare and stall registers written in bank 0 and, with other
  // values, in bank 3. Bank 0 must read back its values and bank 3 must read 0, since the
  // shared registers exist in bank 0 only and writes to them in other banks are ignored.
  task shared_registers();
    localparam int unsigned OTHER = 3;
    bit [15:0] offsets[7] = '{R_TIMER_LOAD_LO, R_TIMER_LOAD_HI, R_CMP_LO, R_CMP_HI, R_TIMER_CTRL,
                               R_CUT_PERIOD, R_STALL_LIMIT};
    bit [31:0] values[7] = '{32'h0012_3400, 32'h0000_0001, 32'h0000_0000, 32'h0000_7FFF, 32'h0,
                             32'h0004_0000, 32'd5000};
    bit [31:0] value;
    env.phase = "shared registers written in banks 0 and 3";
    foreach (offsets[i]) begin
      env.reg_write(SIDE_H, trk_reg(0, offsets[i]), values[i]);
      env.reg_write(SIDE_H, trk_reg(OTHER, offsets[i]), ~values[i]);
    end
    env.sync(SIDE_H);

    env.phase = "shared registers read in banks 0 and 3";
    foreach (offsets[i]) begin
      expect_register(trk_reg(0, offsets[i]), values[i], '1,
                      $sformatf("bank 0 register %04h", offsets[i]));
      expect_register(trk_reg(OTHER, offsets[i]), 0, '1,
                      $sformatf("bank %0d register %04h", OTHER, offsets[i]));
    end
    // the timer was loaded with 0x1_0012_3400 and runs on
    env.reg_read(SIDE_H, trk_reg(0, R_TIMER_HI), value);
    if (value != 1) nk_report::error(name, $sformatf("bank 0 TIMER_HI reads %08h, expected 1", value));
    expect_register(trk_reg(OTHER, R_TIMER_LO), 0, '1, $sformatf("bank %0d TIMER_LO", OTHER));
    expect_register(trk_reg(OTHER, R_TIMER_HI), 0, '1, $sformatf("bank %0d TIMER_HI", OTHER));
    expect_register(trk_reg(OTHER, R_TRK_CTRL), 0, '1, $sformatf("bank %0d TRK_CTRL", OTHER));
    expect_register(trk_reg(OTHER, R_POOLFULL_CNT), 0, '1,
                    $sformatf("bank %0d POOLFULL_CNT", OTHER));

    env.phase = "guest 3 still tracks under the stall limit";
    write_each(8'h08, 1, 30);
    cut_guests(8'h08);
    if (!page_reported(OTHER, guest(OTHER).epoch - 1, 1, host_page(1, OTHER, 30)))
      nk_report::error(name, "guest 3's page is not in its epoch");
  endtask

  virtual task run();
    string part;
    if (!$value$plusargs("PART=%s", part)) part = "first_last";
    if (!env.tracker_en) begin
      nk_report::error(name, "needs the tracker");
      return;
    end
    setup();
    case (part)
      "first_last": first_and_last();
      "ring_of_one": ring_of_one();
      "shared_registers": shared_registers();
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask
endclass
