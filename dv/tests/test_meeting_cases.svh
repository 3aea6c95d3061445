// Tracker and window cases where two events meet in the same or nearby cycles

class test_meeting_cases extends nk_guest_test;
  // guest 5's epoch vector in nk_guest_test's setup
  localparam int unsigned GUEST5_VECTOR = GUEST_VECTORS + 5;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // one-dword register write or read from a side, applied at the end of the given edge
  function nk_tlp write_at(side_e side, bit [15:0] offset, bit [31:0] value, longint applied);
    bit [31:0] values[$];
    nk_tlp tlp;
    values.push_back(value);
    tlp = env.make_write(side, env.cfg[side].reg_bar_base + offset, values, env.sw_rid(side));
    tlp.not_before = applied - 7;
    return tlp;
  endfunction

  function nk_tlp read_at(side_e side, bit [15:0] offset, longint applied);
    nk_tlp tlp = env.make_read(side, env.cfg[side].reg_bar_base + offset, 1, env.sw_rid(side));
    tlp.not_before = applied - 7;
    return tlp;
  endfunction

  function void check_planned(nk_tlp tlp, string what);
    if (tlp.rx_time != tlp.not_before)
      nk_report::error(name, $sformatf("%s arrived at %0d, planned %0d", what, tlp.rx_time,
                                       tlp.not_before));
  endfunction

  function bit [31:0] answer_of(nk_tlp read);
    bit [31:0] value;
    if (read.answer == null || read.answer.payload.size() < 4) begin
      nk_report::error(name, {"no data for ", read.sprint()});
      return 0;
    end
    for (int b = 0; b < 4; b++) value[8*b+:8] = read.answer.payload[b];
    return value;
  endfunction

  task expect_bank(int unsigned g, bit [15:0] field, bit [31:0] expected, bit [31:0] mask,
                   string what);
    expect_register(trk_reg(g, field), expected, mask, $sformatf("guest %0d %s", g, what));
  endtask

  // Case: cuts of a guest whose own enable is clear. Each closes an empty epoch that still
  // writes the unchanged producer index, its completion record and its epoch interrupt, and
  // counts in EPOCH and EPOCHS_CNT.
  task disabled_cut();
    int unsigned g = 3;
    int unsigned counted;
    env.phase = "guest 3 records, then its own enable is cleared";
    for (int region = 0; region < 6; region++) send_guest(g, 1, region, region);
    env.wait_idle(20);
    env.reg_write(SIDE_H, trk_reg(g, R_EPOCHS_CNT), 0);
    env.reg_write(SIDE_H, R_GUEST_EN, 32'hF7);
    env.sync(SIDE_H);
    wait_drained(8'h08);
    counted = 1;
    expect_register(R_GUEST_EN, 32'hF7, '1, "GUEST_EN after the clear");
    for (int region = 0; region < 4; region++) send_guest(g, 1, 20 + region, region);
    env.wait_idle(20);

    for (int way = 0; way < 3; way++) begin
      nk_epoch_log log;
      int unsigned number = guest(g).epoch;
      bit [31:0] producer = guest(g).producer;
      case (way)
        0: begin
          env.phase = "disabled guest 3 cut by its CUT register";
          env.reg_write(SIDE_H, trk_reg(g, R_CUT), 1);
        end
        1: begin
          env.phase = "disabled guest 3 cut by GUEST_CUT";
          env.reg_write(SIDE_H, R_GUEST_CUT, 32'h08);
        end
        default: begin
          bit [63:0] compare = env.model.trk.timer_at(env.now() + 300);
          env.phase = "disabled guest 3 cut by the timer";
          env.reg_write(SIDE_H, R_TIMER_GUESTS, 32'h08);
          env.reg_write(SIDE_H, R_CMP_LO, compare[31:0]);
          env.reg_write(SIDE_H, R_CMP_HI, compare[63:32]);
          env.reg_write(SIDE_H, R_CUT_PERIOD, 0);
          env.reg_write(SIDE_H, R_TIMER_CTRL, 1);
          env.sync(SIDE_H);
          env.cycles(320);
          env.reg_write(SIDE_H, R_TIMER_CTRL, 0);
          env.reg_write(SIDE_H, R_TIMER_GUESTS, 32'h01);
        end
      endcase
      env.sync(SIDE_H);
      wait_drained(8'h08);
      env.wait_idle(30);
      counted++;

      log = log_of(g, number);
      if (log == null || !log.closed) begin
        nk_report::error(name, $sformatf("%s: epoch %0d was not cut", env.phase, number));
        continue;
      end
      if (log.seen_record)
        nk_report::error(name, $sformatf("%s: the empty epoch wrote records", env.phase));
      if (!log.seen_pidx || !log.seen_crec || !log.seen_msix)
        nk_report::error(name, $sformatf(
                         "%s: producer index %0d, completion record %0d, interrupt %0d seen",
                         env.phase, log.seen_pidx, log.seen_crec, log.seen_msix));
      if (guest(g).producer != producer)
        nk_report::error(name, $sformatf("%s: producer index moved from %0d to %0d", env.phase,
                                         producer, guest(g).producer));
      if (log.declared_overflow)
        nk_report::error(name, $sformatf("%s: the empty epoch declares overflow", env.phase));
      expect_bank(g, R_EPOCH, number + 1, '1, "EPOCH");
      expect_bank(g, R_EPOCHS_CNT, counted, '1, "EPOCHS_CNT");
      expect_bank(g, R_TRK_OVF, 0, 32'h3, "TRK_OVF overflow and cut overrun");
      expect_register(R_GUEST_OVERRUN, 0, 32'h08, "GUEST_OVERRUN");
    end
  endtask

  // GUEST_EN from the host and the chassis, both applied at the given edge
  task guest_en_both(bit [7:0] from_h, bit [7:0] from_c);
    longint applied;
    nk_tlp writes[2];
    env.wait_idle(10);
    applied = env.now() + 16;
    writes[SIDE_H] = write_at(SIDE_H, R_GUEST_EN, 32'(from_h), applied);
    writes[SIDE_C] = write_at(SIDE_C, R_GUEST_EN, 32'(from_c), applied);
    env.send(SIDE_H, writes[SIDE_H]);
    env.send(SIDE_C, writes[SIDE_C]);
    env.wait_idle(10);
    check_planned(writes[SIDE_H], "host GUEST_EN write");
    check_planned(writes[SIDE_C], "chassis GUEST_EN write");
  endtask

  // Case: GUEST_EN written by both sides in one cycle with different values for guest 3,
  // with guest 3 idle and then while it drains. The chassis's value is the one written.
  task guest_en_both_sides();
    int unsigned g = 3;
    int unsigned number = guest(g).epoch;
    bit [31:0] value;

    env.phase = "GUEST_EN: host clears guest 3, chassis keeps it";
    guest_en_both(8'h01, 8'h09);
    expect_register(R_GUEST_EN, 32'h09, '1, "GUEST_EN after host 0x01 and chassis 0x09");
    expect_bank(g, R_EPOCH, number, '1, "EPOCH, no cut");

    env.phase = "GUEST_EN: chassis clears guest 3, host keeps it";
    guest_en_both(8'h09, 8'h01);
    expect_register(R_GUEST_EN, 32'h01, '1, "GUEST_EN after host 0x09 and chassis 0x01");
    expect_bank(g, R_EPOCH, number + 1, '1, "EPOCH, cut by the chassis's clear");
    number++;
    wait_drained(8'h08);
    env.reg_write(SIDE_H, R_GUEST_EN, 32'h09);
    env.sync(SIDE_H);
    expect_bank(g, R_EPOCH, number, '1, "EPOCH after the set");

    env.phase = "GUEST_EN from both sides while guest 3 drains";
    for (int region = 0; region < 120; region++)
      for (int word = 0; word < 8; word++) send_guest(g, 1, region, 64 * word + region % 64);
    env.wait_idle(10);
    env.reg_write(SIDE_H, trk_reg(g, R_CUT), 1);
    env.sync(SIDE_H);
    number++;
    guest_en_both(8'h09, 8'h01);
    expect_register(R_GUEST_EN, 32'h09, '1, "GUEST_EN after a refused chassis clear");
    expect_register(R_GUEST_OVERRUN, 32'h08, 32'h08, "GUEST_OVERRUN after a refused clear");
    expect_bank(g, R_TRK_OVF, 2, 32'h2, "TRK_OVF cut overrun after a refused clear");
    env.reg_write(SIDE_H, trk_reg(g, R_TRK_OVF), 2);
    guest_en_both(8'h01, 8'h09);
    expect_register(R_GUEST_EN, 32'h09, '1, "GUEST_EN after host 0x01 and chassis 0x09 in a drain");
    expect_bank(g, R_TRK_OVF, 0, 32'h2, "TRK_OVF, the host's clear has no effect");
    env.reg_read(SIDE_H, R_GUEST_DRAINING, value);
    if (!value[g]) nk_report::error(name, "guest 3's drain ended before the last GUEST_EN writes");
    expect_bank(g, R_EPOCH, number, '1, "EPOCH after the writes in the drain");
    wait_drained(8'h08);
  endtask

  // Case: RING_BASE, CREC_ADDR and PIDX_ADDR written while guest 2 drains. The draining
  // epoch keeps the addresses of its cut, and the next epoch uses the new ones. The writes
  // follow the cut at once, or after the given cycles, by which its records are leaving.
  task log_addresses(int unsigned delay);
    int unsigned g = 2;
    bit [63:0] old_ring = RING_BASE + 64'(g) * RING_STRIDE;
    bit [63:0] old_crec = CREC_ADDR + 64'(g) * RECORD_STRIDE;
    bit [63:0] old_pidx = PIDX_ADDR + 64'(g) * RECORD_STRIDE;
    bit [63:0] new_ring = RING_BASE + 64'h0900_0000;
    bit [63:0] new_crec = CREC_ADDR + 64'h0000_9000;
    bit [63:0] new_pidx = PIDX_ADDR + 64'h0000_9000;
    bit [31:0] value;
    bit [31:0] first_slot;
    int unsigned number;

    env.phase = "guest 2's addresses written during its drain";
    for (int region = 0; region < 64; region++)
      for (int word = 0; word < 8; word++) send_guest(g, 1, region, 64 * word + region % 64);
    env.wait_idle(10);
    number = guest(g).epoch;
    first_slot = guest(g).producer;
    env.reg_write(SIDE_H, trk_reg(g, R_CUT), 1);
    if (delay != 0) begin
      env.sync(SIDE_H);
      env.cycles(delay);
    end
    env.reg_write(SIDE_H, trk_reg(g, R_RING_BASE_LO), new_ring[31:0]);
    env.reg_write(SIDE_H, trk_reg(g, R_RING_BASE_HI), new_ring[63:32]);
    env.reg_write(SIDE_H, trk_reg(g, R_CREC_ADDR_LO), new_crec[31:0]);
    env.reg_write(SIDE_H, trk_reg(g, R_CREC_ADDR_HI), new_crec[63:32]);
    env.reg_write(SIDE_H, trk_reg(g, R_PIDX_ADDR_LO), new_pidx[31:0]);
    env.reg_write(SIDE_H, trk_reg(g, R_PIDX_ADDR_HI), new_pidx[63:32]);
    env.reg_read(SIDE_H, R_GUEST_DRAINING, value);
    if (!value[g]) nk_report::error(name, "guest 2's drain ended before its addresses were written");
    expect_bank(g, R_RING_BASE_LO, new_ring[31:0], '1, "RING_BASE_LO read back in the drain");
    expect_bank(g, R_RING_BASE_HI, new_ring[63:32], '1, "RING_BASE_HI read back in the drain");
    expect_bank(g, R_CREC_ADDR_LO, new_crec[31:0], '1, "CREC_ADDR_LO read back in the drain");
    expect_bank(g, R_PIDX_ADDR_LO, new_pidx[31:0], '1, "PIDX_ADDR_LO read back in the drain");
    wait_drained(8'h04);
    env.wait_idle(30);
    if (!log_of(g, number).seen_crec) nk_report::error(name, "the drained epoch has no record");
    if (!env.mem[SIDE_H].written(old_crec) || !env.mem[SIDE_H].written(old_pidx))
      nk_report::error(name, "the drained epoch did not write to the addresses of its cut");
    if (env.mem[SIDE_H].written(new_crec) || env.mem[SIDE_H].written(new_pidx))
      nk_report::error(name, "the drained epoch wrote to the new addresses");
    for (bit [31:0] slot = first_slot; slot != guest(g).producer; slot++) begin
      if (!env.mem[SIDE_H].written(old_ring + 64'(slot) * SLOT_BYTES) ||
          env.mem[SIDE_H].written(new_ring + 64'(slot) * SLOT_BYTES)) begin
        nk_report::error(name, $sformatf("slot %0d of the drained epoch is not at the ring of its cut",
                                         slot));
        break;
      end
    end

    env.phase = "guest 2's next epoch at the new addresses";
    number = guest(g).epoch;
    first_slot = guest(g).producer;
    for (int region = 0; region < 4; region++) send_guest(g, 1, 200 + region, region);
    env.wait_idle(20);
    env.reg_write(SIDE_H, trk_reg(g, R_CUT), 1);
    env.sync(SIDE_H);
    wait_drained(8'h04);
    env.wait_idle(30);
    if (!log_of(g, number).seen_crec) nk_report::error(name, "the next epoch has no record");
    if (!env.mem[SIDE_H].written(new_crec) || !env.mem[SIDE_H].written(new_pidx) ||
        !env.mem[SIDE_H].written(new_ring + 64'(first_slot) * SLOT_BYTES))
      nk_report::error(name, "the next epoch did not write to the new addresses");
  endtask

  // Case: three epochs of guest 5 answered by one interrupt message while its vector is
  // masked. EPOCHS_CNT counts epochs, so it reads 3, and the message adds nothing.
  task epochs_one_interrupt();
    int unsigned g = 5;
    int unsigned number = guest(g).epoch;
    int unsigned sent;
    bit [15:0] vctrl = R_MSIX_TABLE + 16'(16 * GUEST5_VECTOR + 12);
    bit [31:0] value;

    env.phase = "three epochs of guest 5 with its vector masked";
    env.reg_write(SIDE_H, vctrl, 1);
    env.reg_write(SIDE_H, trk_reg(g, R_EPOCHS_CNT), 0);
    env.sync(SIDE_H);
    sent = env.sb.messages[SIDE_H][GUEST5_VECTOR];
    for (int round = 0; round < 3; round++) begin
      send_guest(g, 3, 30 + round, round);
      env.wait_idle(20);
      env.reg_write(SIDE_H, trk_reg(g, R_CUT), 1);
      env.sync(SIDE_H);
      wait_drained(8'h20);
    end
    env.wait_idle(30);
    env.reg_read(SIDE_H, R_MSIX_PBA, value);
    if (!value[GUEST5_VECTOR]) nk_report::error(name, "guest 5's vector is not pending");
    expect_bank(g, R_EPOCH, number + 3, '1, "EPOCH after three cuts");
    expect_bank(g, R_EPOCHS_CNT, 3, '1, "EPOCHS_CNT before the message");
    expect_bank(g, R_TRK_OVF, 0, 32'h2, "TRK_OVF cut overrun");

    env.phase = "one message answers the three epochs";
    env.reg_write(SIDE_H, vctrl, 0);
    env.sync(SIDE_H);
    env.wait_idle(30);
    if (env.sb.messages[SIDE_H][GUEST5_VECTOR] != sent + 1)
      nk_report::error(name, $sformatf("%0d messages of guest 5's vector after the unmask, expected 1",
                                       env.sb.messages[SIDE_H][GUEST5_VECTOR] - sent));
    expect_bank(g, R_EPOCHS_CNT, 3, '1, "EPOCHS_CNT after the message");

    env.phase = "a fourth epoch with the vector unmasked";
    send_guest(g, 3, 40, 1);
    env.wait_idle(20);
    env.reg_write(SIDE_H, trk_reg(g, R_CUT), 1);
    env.sync(SIDE_H);
    wait_drained(8'h20);
    env.wait_idle(30);
    expect_bank(g, R_EPOCHS_CNT, 4, '1, "EPOCHS_CNT after a fourth epoch");
    if (env.sb.messages[SIDE_H][GUEST5_VECTOR] != sent + 2)
      nk_report::error(name, "the fourth epoch sent no message of its own");
  endtask

  // Case: reads of a chassis window's registers moved one cycle at a time across a host
  // CTRL write on H RX in cycle R, with a held XLAT_LO write in R + 1. A read whose first beat
  // is on the RX pins in R + k returns the new CTRL from k = 1, WSTATUS 1 for k = 1 to 4 and
  // the held XLAT_LO from k = 6.
  task commit_bound(nk_window_plan plan);
    int unsigned trial;
    env.phase = "window register reads across a commit";
    env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_XLAT_LO), plan.xlat[SIDE_C][3][31:0]);
    env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_CTRL), CTRL_ENABLE);
    env.wait_commit(SIDE_C, 3);
    for (int k = -2; k <= 8; k++) begin
      for (int what = 0; what < 3; what++) begin
        bit [15:0] offsets[3] = '{W_CTRL, W_WSTATUS, W_XLAT_LO};
        bit [31:0] ctrl = CTRL_ENABLE | ((trial % 2 == 0) ? CTRL_TRACKED : 32'h0);
        bit [31:0] old_ctrl = CTRL_ENABLE | ((trial % 2 == 0) ? 32'h0 : CTRL_TRACKED);
        bit [31:0] xlat = plan.xlat[SIDE_C][3][31:0] + ((trial % 2 == 0) ? 32'h0010_0000 : 32'h0);
        bit [31:0] old_xlat = plan.xlat[SIDE_C][3][31:0] + ((trial % 2 == 0) ? 32'h0 : 32'h0010_0000);
        bit [31:0] expected;
        longint arrival;
        nk_tlp ctrl_write;
        nk_tlp xlat_write;
        nk_tlp read;
        env.wait_idle(10);
        arrival = env.now() + 12;
        ctrl_write = write_at(SIDE_H, window_reg(SIDE_C, 3, W_CTRL), ctrl, arrival + 7);
        xlat_write = write_at(SIDE_H, window_reg(SIDE_C, 3, W_XLAT_LO), xlat, arrival + 8);
        read = read_at(SIDE_C, window_reg(SIDE_C, 3, offsets[what]), arrival + k + 7);
        env.send(SIDE_H, ctrl_write);
        env.send(SIDE_H, xlat_write);
        env.send(SIDE_C, read);
        env.wait_idle(20);
        check_planned(ctrl_write, "CTRL write");
        check_planned(xlat_write, "XLAT_LO write");
        check_planned(read, "window read");
        case (what)
          0: expected = (k >= 1) ? ctrl : old_ctrl;
          1: expected = (k >= 1 && k <= 4) ? 1 : 0;
          default: expected = (k >= 6) ? xlat : old_xlat;
        endcase
        if ((answer_of(read) & ((what == 1) ? 32'h1 : '1)) != expected)
          nk_report::error(name, $sformatf("read of offset %02h at R %0d reads %08h, expected %08h",
                                           offsets[what], k, answer_of(read), expected));
        trial++;
        // the held XLAT_LO write is committed by the next trial's CTRL, so commit it here
        env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_CTRL), ctrl);
        env.wait_commit(SIDE_C, 3);
      end
    end
    same_cycle_shadow(plan);
    commit_held_ctrl(plan);
  endtask

  // A chassis XLAT_LO write in the cycle of the host's CTRL write, both on the RX pins in R,
  // is held by that commit, so a host read in R + k returns it from k = 6.
  task same_cycle_shadow(nk_window_plan plan);
    env.phase = "a chassis shadow write in the cycle of a host CTRL write";
    env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_XLAT_LO), plan.xlat[SIDE_C][3][31:0]);
    env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_CTRL), CTRL_ENABLE);
    env.wait_commit(SIDE_C, 3);
    for (int k = 1; k <= 8; k++) begin
      bit [31:0] xlat = plan.xlat[SIDE_C][3][31:0] + 32'(k) * 32'h0010_0000;
      bit [31:0] old_xlat = plan.xlat[SIDE_C][3][31:0] + 32'(k - 1) * 32'h0010_0000;
      bit [31:0] expected = (k >= 6) ? xlat : old_xlat;
      longint arrival;
      nk_tlp ctrl_write;
      nk_tlp xlat_write;
      nk_tlp read;
      env.wait_idle(10);
      arrival = env.now() + 12;
      ctrl_write = write_at(SIDE_H, window_reg(SIDE_C, 3, W_CTRL), CTRL_ENABLE, arrival + 7);
      xlat_write = write_at(SIDE_C, window_reg(SIDE_C, 3, W_XLAT_LO), xlat, arrival + 7);
      read = read_at(SIDE_H, window_reg(SIDE_C, 3, W_XLAT_LO), arrival + k + 7);
      env.send(SIDE_H, ctrl_write);
      env.send(SIDE_C, xlat_write);
      env.send(SIDE_H, read);
      env.wait_idle(20);
      check_planned(ctrl_write, "CTRL write");
      check_planned(xlat_write, "chassis XLAT_LO write");
      check_planned(read, "XLAT_LO read");
      if (answer_of(read) != expected)
        nk_report::error(name, $sformatf("XLAT_LO read at R %0d after a chassis write in R reads %08h, expected %08h",
                                         k, answer_of(read), expected));
      env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_CTRL), CTRL_ENABLE);
      env.wait_commit(SIDE_C, 3);
    end
  endtask

  // A CTRL write held behind the commit of R starts its own in S + 5 = R + 12. Chassis writes
  // through the window on C RX in R + 10 to R + 13 use the first commit's window before it
  // and the second's from it. The second commit takes the XLAT_LO write held before it.
  task commit_held_ctrl(nk_window_plan plan);
    bit [63:0] first_xlat = plan.xlat[SIDE_C][3] + 64'h0020_0000;
    bit [63:0] second_xlat = plan.xlat[SIDE_C][3] + 64'h0040_0000;
    bit [31:0] ctrl = CTRL_ENABLE;
    longint arrival;
    nk_tlp writes[$];
    side_e sides[$];
    env.phase = "a CTRL write held behind a commit";
    env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_XLAT_LO), first_xlat[31:0]);
    env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_XLAT_HI), first_xlat[63:32]);
    env.wait_idle(20);
    arrival = env.now() + 12;
    writes.push_back(write_at(SIDE_H, window_reg(SIDE_C, 3, W_CTRL), ctrl, arrival + 7));
    writes.push_back(write_at(SIDE_H, window_reg(SIDE_C, 3, W_XLAT_LO), second_xlat[31:0],
                              arrival + 8));
    writes.push_back(write_at(SIDE_H, window_reg(SIDE_C, 3, W_CTRL), ctrl, arrival + 9));
    repeat (3) sides.push_back(SIDE_H);
    for (int i = 0; i < 4; i++) begin
      bit [31:0] values[$];
      nk_tlp data;
      nk_fill(values, 1, 32'hC0B0_0000 + 32'(i));
      data = env.make_write(SIDE_C, plan.address(SIDE_C, 3, 64'h8000 + 64'(i) * 64'h1000), values,
                            WRITER);
      data.not_before = arrival + 10 + i;
      writes.push_back(data);
      sides.push_back(SIDE_C);
    end
    foreach (writes[i]) env.send(sides[i], writes[i]);
    env.wait_idle(20);
    foreach (writes[i]) check_planned(writes[i], $sformatf("write %0d", i));
    for (int i = 0; i < 4; i++) begin
      bit [63:0] target = ((i < 2) ? first_xlat : second_xlat) + 64'h8000 + 64'(i) * 64'h1000;
      if (!env.mem[SIDE_H].written(target))
        nk_report::error(name, $sformatf("chassis write %0d on C RX in R + %0d did not reach %h",
                                         i, 10 + i, target));
    end
  endtask

  // Case: a second GUEST_CUT of guest g moved one cycle at a time across the end of the
  // drain of the first. H TX has infinite credit and carries only the guest's log writes, so
  // the completion record waits for nothing and a cut that fires in T - 1 or later is taken,
  // one in T - 2 or earlier refused. The cut-overrun vector is masked so that no message
  // goes ahead of the record. Chassis reads of EPOCHS_CNT in the cycle of the second cut and
  // of GUEST_DRAINING one cycle before sweep the same band: the epoch counts for a read
  // applied from T - 1 on, and the drain reads 1 up to T - 2. A host write that clears
  // EPOCHS_CNT one cycle after the second cut keeps the epoch's count up to T - 2. Chassis
  // reads of EPOCH and TRK_OVF one and two cycles after the second cut show its outcome.
  task drain_end(int unsigned g);
    int unsigned counted;
    int unsigned lowest = 5;
    int unsigned highest = 4;
    longint drain = 0;
    bit reached[int];
    int unsigned window = 1;
    env.phase = $sformatf("cuts of guest %0d across the end of its drain", g);
    env.reg_write(SIDE_H, R_MSIX_TABLE + 16'(16 * env.model.src_vec[SIDE_H][IRQ_CUT_OVERRUN][4:0] + 12), 1);
    env.reg_write(SIDE_H, trk_reg(g, R_EPOCHS_CNT), 0);
    env.sync(SIDE_H);
    for (int offset = -int'(lowest); offset <= int'(highest); offset++) begin
      for (int attempt = 0; attempt < 4; attempt++) begin
        nk_tlp cuts[2];
        nk_tlp probes[4];
        nk_tlp clear;
        nk_epoch_log first;
        longint cut_edge;
        longint fired;
        int unsigned number = guest(g).epoch;
        int achieved;
        bit taken;
        for (int region = 0; region < 4; region++) send_guest(g, window, region, 3 * region);
        env.wait_idle(30);
        cut_edge = env.now() + 12;
        // the first trial only measures the drain
        fired = (drain == 0) ? cut_edge + 400 : cut_edge + drain + offset;
        cuts[0] = timed_write(R_GUEST_CUT, 32'h1 << g, cut_edge);
        cuts[1] = timed_write(R_GUEST_CUT, 32'h1 << g, fired);
        clear = timed_write(trk_reg(g, R_EPOCHS_CNT), 0, fired + 1);
        probes[0] = read_at(SIDE_C, trk_reg(g, R_EPOCHS_CNT), fired);
        probes[1] = read_at(SIDE_C, R_GUEST_DRAINING, fired - 1);
        probes[2] = read_at(SIDE_C, trk_reg(g, R_EPOCH), fired + 1);
        probes[3] = read_at(SIDE_C, trk_reg(g, R_TRK_OVF), fired + 2);
        env.send(SIDE_H, cuts[0]);
        env.send(SIDE_H, cuts[1]);
        env.send(SIDE_H, clear);
        env.send(SIDE_C, probes[1]);
        env.send(SIDE_C, probes[0]);
        env.send(SIDE_C, probes[2]);
        env.send(SIDE_C, probes[3]);
        while (env.now() < fired + 4) @(posedge env.sys.clk);
        wait_drained(8'h1 << g);
        env.wait_idle(30);
        check_planned(cuts[0], "first cut");
        check_planned(cuts[1], "second cut");
        check_planned(probes[0], "EPOCHS_CNT read");
        check_planned(probes[1], "GUEST_DRAINING read");
        check_planned(probes[2], "EPOCH read");
        check_planned(probes[3], "TRK_OVF read");
        check_planned(clear, "EPOCHS_CNT clear");
        first = log_of(g, number);
        if (first == null || !first.seen_crec) begin
          nk_report::error(name, $sformatf("guest %0d epoch %0d has no completion record", g,
                                           number));
          return;
        end
        achieved = int'(fired - first.crec_time);
        taken = achieved >= -1;
        nk_report::info(name, $sformatf(
                        "guest %0d: drain %0d cycles, second cut at T %0d, %s", g,
                        first.crec_time - cut_edge, achieved, taken ? "taken" : "refused"));
        if (guest(g).epoch != number + 1 + int'(taken))
          nk_report::error(name, $sformatf("model: guest %0d at epoch %0d after a cut at T %0d",
                                           g, guest(g).epoch, achieved));
        expect_bank(g, R_EPOCH, number + 1 + int'(taken), '1,
                    $sformatf("EPOCH after a second cut at T %0d", achieved));
        expect_bank(g, R_TRK_OVF, taken ? 0 : 2, 32'h2,
                    $sformatf("TRK_OVF cut overrun after a second cut at T %0d", achieved));
        expect_register(R_GUEST_OVERRUN, taken ? 0 : 32'h1 << g, 32'h1 << g,
                        $sformatf("GUEST_OVERRUN after a cut at T %0d", achieved));
        begin
          bit [31:0] count = answer_of(probes[0]);
          bit [31:0] drains = answer_of(probes[1]);
          bit [31:0] count_expected = counted + int'(fired >= first.crec_time - 1);
          if (count != count_expected)
            nk_report::error(name, $sformatf("EPOCHS_CNT applied at T %0d reads %0d, expected %0d",
                                             achieved, count, count_expected));
          if (drains[g] != (fired - 1 <= first.crec_time - 2))
            nk_report::error(name, $sformatf("GUEST_DRAINING applied at T %0d reads %02h",
                                             achieved - 1, drains));
          if (answer_of(probes[2]) != number + 1 + int'(taken))
            nk_report::error(name, $sformatf("EPOCH read just after a cut at T %0d reads %0d",
                                             achieved, answer_of(probes[2])));
          if (answer_of(probes[3]) [1] == taken)
            nk_report::error(name, $sformatf("TRK_OVF read just after a cut at T %0d reads %08h",
                                             achieved, answer_of(probes[3])));
        end
        counted = int'(fired + 1 <= first.crec_time - 2) + int'(taken);
        expect_bank(g, R_EPOCHS_CNT, counted, '1,
                    $sformatf("EPOCHS_CNT after a clear at T %0d", achieved + 1));
        if (taken) begin
          nk_epoch_log second = log_of(g, number + 1);
          if (second == null || !second.seen_crec || second.seen_record)
            nk_report::error(name, $sformatf(
                             "the empty epoch %0d after a cut at T %0d did not complete alone",
                             number + 1, achieved));
        end
        env.reg_write(SIDE_H, trk_reg(g, R_TRK_OVF), 2);
        env.sync(SIDE_H);
        if (drain == 0 || taken) drain = first.crec_time - cut_edge;
        if (achieved >= -int'(lowest) && achieved <= int'(highest)) reached[achieved] = 1;
        if (drain != 0 && (achieved == offset || reached.exists(offset))) break;
      end
    end
    for (int offset = -int'(lowest); offset <= int'(highest); offset++)
      if (!reached.exists(offset))
        nk_report::error(name, $sformatf("no second cut of guest %0d fired at T %0d", g, offset));
  endtask

  virtual task run();
    string part;
    int unsigned g = 0;
    if (!$value$plusargs("PART=%s", part)) part = "";
    void'($value$plusargs("GUEST=%d", g));
    if (!env.tracker_en && part != "commit") begin
      nk_report::error(name, "the tracker cases need the tracker");
      return;
    end
    case (part)
      "disabled_cut": begin
        setup(8'hFF);
        disabled_cut();
      end
      "guest_en": begin
        setup(8'h09);
        guest_en_both_sides();
      end
      "log_addresses": begin
        int unsigned delay = 0;
        void'($value$plusargs("DELAY=%d", delay));
        setup(8'hFF);
        log_addresses(delay);
      end
      "epochs_irq": begin
        setup(8'hFF);
        epochs_one_interrupt();
      end
      "commit": begin
        setup(8'h01);
        commit_bound(plan);
      end
      "drain_end": begin
        env.monitor[SIDE_H].set_infinite(1);
        setup(8'h01 | (8'h1 << g));
        drain_end(g);
      end
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask
endclass
