// Corner cases of the x16 build, one per +PART, each with the outcome that the
// specification's order within a beat gives. The reference model and the scoreboard check
// every TLP as usual, and each case adds the checks that the specification states for it.
//
//   order        posted write in the low half, read or completion in the high half, with the
//                egress port's posted credits held (and the halves swapped, where the write
//                may pass), on either RX port
//   cut          a tracked write in each half of the beats around the one in which a cut fires
//   cpl_pair     two completions of one tag in one beat: both good, the second stale, the
//                second with an error status, the first carrying the last byte
//   cpl_timeout  a completion in the high half of the beats around its tag's expiry
//   reg_pair     two register writes in one beat: CUT and a window commit in either order,
//                two doorbell rings, a ring and a clear of one bit, two scratchpad writes
//   commit_next  a window commit in one beat and a write through the window in each half of
//                that beat and the beats after it
//   credit_one   TX credit for exactly one of two TLPs of a beat, posted and completion
//   link_half    link down at each half of a multi-half write and of a multi-half completion
//   contain_half containment applied at each beat of a multi-half write and completion

class test_x16_corners extends nk_x16_test;
  localparam int unsigned TIMEOUT = 300;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    string part;
    if (!$value$plusargs("PART=%s", part)) part = "order";
    if (!need_x16()) return;
    case (part)
      "order": begin
        nk_backpressure(env, SIDE_H, 0);
        nk_backpressure(env, SIDE_C, 0);
        setup();
        packed_rx(SIDE_C);
        packed_rx(SIDE_H);
        for (int from = 0; from < 2; from++)
          for (int completion = 0; completion < 2; completion++)
            for (int swap = 0; swap < 2; swap++) posted_then(side_e'(from), completion, swap);
        fc_pair_behind_write();
      end
      "cut": begin
        setup();
        packed_rx(SIDE_C);
        packed_rx(SIDE_H);
        cut_in_beat();
      end
      "cpl_pair": begin
        setup();
        packed_rx(SIDE_C);
        cpl_pairs();
      end
      "cpl_timeout": begin
        setup();
        packed_rx(SIDE_C);
        cpl_timeout();
      end
      "reg_pair": begin
        setup();
        packed_rx(SIDE_C);
        packed_rx(SIDE_H);
        cut_with_commit(0);
        cut_with_commit(1);
        reg_pairs();
      end
      "commit_next": begin
        setup();
        packed_rx(SIDE_C);
        commit_next();
      end
      "credit_one": begin
        nk_backpressure(env, SIDE_H, 0);
        setup();
        packed_rx(SIDE_C);
        credit_for_one(0);
        credit_for_one(1);
      end
      "link_half": begin
        setup();
        packed_rx(SIDE_C);
        short_timeout(4000);
        link_half(0);
        link_half(1);
      end
      "contain_half": begin
        setup();
        packed_rx(SIDE_C);
        packed_rx(SIDE_H);
        short_timeout(4000);
        contain_half(0);
        contain_half(1);
      end
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask

  // ---------------------------------------------------------------------------------------
  // order within a beat

  // A read, or the completion of a read from the other side, shares a beat on the RX port
  // of side from with a posted write toward the other side, while that side's TX has no
  // posted credit. In the high half behind the write it must wait for the write; in the
  // low half ahead of it, it may go.
  task posted_then(side_e from, bit completion, bit swap);
    side_e to = other_side(from);
    bit [63:0] base = 64'h1_0000 + 64'(from) * 64'h1000 + 64'(completion) * 64'h100 +
        64'(swap) * 64'h40;
    nk_tlp write = write_to(from, 0, base, 8);
    nk_tlp other;
    string what = completion ? "completion" : "read";
    env.phase = $sformatf("%s RX: posted write in the %s half, %s in the %s half",
                          side_name(from), swap ? "high" : "low", what, swap ? "low" : "high");
    if (completion) begin
      nk_tlp answers[$];
      held_answer(read_from(to, 2, base + 64'h2000, 8), answers, to);
      other = answers[0];
    end else other = read_from(from, 2, base + 64'h3000, 8);
    starve(to, CR_P);
    if (swap) beat_at(from, other, write);
    else beat_at(from, write, other);
    wait_sent(write, "the posted write");
    env.cycles(SETTLE);
    on_time(other, write.rx_time, swap ? 0 : 1, what);
    if (!swap && other.forwarded_as != null)
      nk_report::error(name, {env.phase, ": the ", what, " left ", side_name(to),
                              " TX while the posted write ahead of it had no credit"});
    if (write.forwarded_as != null)
      nk_report::error(name, {env.phase, ": the posted write left without credit"});
    release_credits(to);
    env.wait_idle();
    if (write.forwarded_as == null || other.forwarded_as == null)
      nk_report::error(name, {env.phase, ": the write or the ", what, " never left"});
    else if (!swap && other.forwarded_as.tx_order() < write.forwarded_as.tx_order())
      nk_report::error(name, {env.phase, ": the ", what, " passed the posted write: ",
                              other.forwarded_as.sprint(), " before ", write.forwarded_as.sprint()});
  endtask

  // The model's second counterexample: a completion, then a posted write in the low half
  // and a second completion in the high half of a later beat, host posted credit held. Once
  // completion credit is plenty, the first completion may leave, the second only after the
  // write (FC may take both grants of a beat only when both entries are eligible).
  task fc_pair_behind_write();
    nk_tlp reads[2];
    nk_tlp answers[$];
    nk_tlp cpl[2];
    nk_tlp write = write_to(SIDE_C, 0, 64'h1_4000, 8);
    env.phase = "completion, then a posted write and a completion in one beat";
    for (int i = 0; i < 2; i++) begin
      nk_tlp one[$];
      reads[i] = read_from(SIDE_H, 2, 64'h2800 + 64'(i) * 64'h40, 8);
      held_answer(reads[i], one);
      cpl[i] = one[0];
    end
    starve(SIDE_H, CR_P);
    beat_at(SIDE_C, cpl[0], null);
    beat_at(SIDE_C, write, cpl[1]);
    wait_sent(cpl[1], "the second completion");
    env.cycles(SETTLE);
    if (cpl[0].forwarded_as == null)
      nk_report::error(name, {env.phase, ": the first completion, ahead of the write, is held"});
    if (cpl[1].forwarded_as != null)
      nk_report::error(name, {env.phase, ": the second completion passed the held write"});
    release_credits(SIDE_H);
    env.wait_idle();
    if (cpl[1].forwarded_as == null || write.forwarded_as == null)
      nk_report::error(name, {env.phase, ": the write or the second completion never left"});
    else if (cpl[1].forwarded_as.tx_order() < write.forwarded_as.tx_order())
      nk_report::error(name, {env.phase, ": the second completion passed the posted write"});
  endtask

  // ---------------------------------------------------------------------------------------
  // a cut at a beat

  // A CUT write on H RX in cycle R fires in R + 7: a TLP on C RX in R + 6 or earlier is in
  // the closing epoch, one in R + 7 or later in the new one. A tracked write in each half of
  // a beat on C RX in R + d must land in one epoch, the one this rule gives.
  task cut_in_beat();
    nk_tlp cuts[$];
    nk_tlp lows[$];
    nk_tlp highs[$];
    nk_trk_model g0 = guest(0);
    if (!env.tracker_en) begin
      nk_report::info(name, "no tracker in this build: the cut case is skipped");
      return;
    end
    for (int d = 3; d <= 10; d++) begin
      longint rx = env.now() + 40;
      nk_tlp cut = reg_tlp(SIDE_H, R_CUT, 1);
      nk_tlp pair[2];
      env.phase = $sformatf("tracked writes in both halves of C RX beat CUT + %0d", d);
      for (int half = 0; half < 2; half++)
        pair[half] = write_to(SIDE_C, 1, 64'(20 + d) * 64'h20_0000 + 64'(2 * d + half) * 64'h1000,
                              8);
      beat_at(SIDE_H, cut, null, rx);
      beat_at(SIDE_C, pair[0], pair[1], rx + d);
      env.wait_idle();
      wait_drained(1);
      on_time(cut, rx, 0, "CUT write");
      on_time(pair[0], rx + d, 0, "low tracked write");
      on_time(pair[1], rx + d, 1, "high tracked write");
      cuts.push_back(cut);
      lows.push_back(pair[0]);
      highs.push_back(pair[1]);
    end
    cut_guests(1);
    env.wait_idle();
    foreach (cuts[i]) begin
      int closing = -1;
      foreach (g0.logs[number]) if (g0.logs[number].cut_edge == cuts[i].rx_time + 7) closing = number;
      if (closing < 0) begin
        nk_report::error(name, $sformatf("no epoch was cut in cycle %0d", cuts[i].rx_time + 7));
        continue;
      end
      for (int half = 0; half < 2; half++) begin
        nk_tlp write = half ? highs[i] : lows[i];
        int expected = (write.rx_time <= cuts[i].rx_time + 6) ? closing : closing + 1;
        int found = epoch_of(1, write);
        if (found != expected)
          nk_report::error(name, $sformatf(
                           "write in the %s half on C RX at CUT + %0d reported in epoch %0d, expected %0d",
                           half ? "high" : "low", write.rx_time - cuts[i].rx_time, found, expected));
      end
    end
  endtask

  // the epoch of guest 0 whose log reports the page of a write through a tracked window
  function int epoch_of(int window, nk_tlp write);
    nk_trk_model g0 = guest(0);
    bit [63:0] page;
    if (write.forwarded_as == null) return -2;
    page = write.forwarded_as.addr;
    foreach (g0.logs[number]) if (page_reported(0, number, window, page)) return number;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // two completions of one tag

  // A 64-byte host read answered by two 32-byte completions, returned to the test
  task split_answer(bit [63:0] offset, output nk_tlp read, output nk_tlp first,
                    output nk_tlp second);
    nk_completer completer = env.completer[SIDE_C];
    nk_tlp answers[$];
    completer.split = 0;
    completer.rcb = 32;
    completer.max_payload = 32;
    read = read_from(SIDE_H, 2, offset, 16);
    held_answer(read, answers);
    completer.rcb = 64;
    completer.max_payload = 256;
    if (answers.size() != 2) nk_report::fatal(name, "stimulus: the read was not split in two");
    first  = answers[0];
    second = answers[1];
  endtask

  task cpl_pairs();
    nk_tlp read;
    nk_tlp first;
    nk_tlp second;
    nk_tlp extra;
    nk_tlp answers[$];
    bit [31:0] mismatch;
    bit [31:0] unexpected;
    bit [31:0] status;

    // both good: the high half is checked against what the low half left
    env.phase = "two good completions of one tag in one beat";
    split_answer(64'h4000, read, first, second);
    err_count(ERR_CPL_MISMATCH, mismatch);
    beat_at(SIDE_C, first, second);
    wait_answered(read, env.phase);
    on_time(second, first.rx_time, 1, "second completion");
    if (read.answer == null || read.answer.status != CPL_SC || first.forwarded_as == null ||
        second.forwarded_as == null)
      nk_report::error(name, {env.phase, ": the read did not complete with both completions"});
    expect_err(ERR_CPL_MISMATCH, mismatch, 0, env.phase);

    // the second checked against the entry as it was before the first: a mismatch, dropped,
    // and the tag stays live for the right completion a beat later
    env.phase = "a completion in the high half carrying the first one's byte count";
    split_answer(64'h4100, read, first, second);
    extra = first.copy();
    foreach (extra.payload[i]) extra.payload[i] = ~extra.payload[i];
    err_count(ERR_CPL_MISMATCH, mismatch);
    beat_at(SIDE_C, first, extra);
    wait_sent(extra, "the stale completion");
    env.cycles(40);
    expect_err(ERR_CPL_MISMATCH, mismatch, 1, env.phase);
    if (read.answered) nk_report::error(name, {env.phase, ": the stale completion ended the read"});
    beat_at(SIDE_C, second, null);
    wait_answered(read, env.phase);
    if (read.answer == null || read.answer.status != CPL_SC || extra.forwarded_as != null ||
        second.forwarded_as == null)
      nk_report::error(name, {env.phase, ": the read did not complete after the stale copy"});

    // the second with an error status: checked on tag and requester only, forwarded, and the
    // tag released
    env.phase = "a good partial completion, then an error status in the high half";
    split_answer(64'h4200, read, first, second);
    second.fmt_type = FT_CPL;
    second.status = CPL_UR;
    second.payload.delete();
    second.length = 0;
    err_count(ERR_CPL_STATUS, status);
    beat_at(SIDE_C, first, second);
    wait_answered(read, env.phase);
    if (read.answer == null || read.answer.status != CPL_UR)
      nk_report::error(name, {env.phase, ": the read did not end with the UR completion"});
    expect_err(ERR_CPL_STATUS, status, 1, env.phase);

    // the first carries the last byte: the tag is released by the low half, and the high
    // half's completion is unexpected
    env.phase = "the low half's completion carries the last byte, the high half has the tag";
    read = read_from(SIDE_H, 2, 64'h4300, 8);
    held_answer(read, answers);
    first = answers[0];
    extra = first.copy();
    err_count(ERR_CPL_UNEXPECTED, unexpected);
    beat_at(SIDE_C, first, extra);
    wait_answered(read, env.phase);
    wait_sent(extra, "the second completion");
    env.cycles(40);
    expect_err(ERR_CPL_UNEXPECTED, unexpected, 1, env.phase);
    if (extra.forwarded_as != null)
      nk_report::error(name, {env.phase, ": the completion after the last byte was forwarded"});
  endtask

  // ---------------------------------------------------------------------------------------
  // a completion at its tag's expiry

  // A completion on RX in cycle t is late if its tag's expiry is applied in or before t + 5.
  // Each case puts the completion of a silent read in the high half (or once the low half)
  // of a beat at t = X + rel, X the expiry, with a posted write in the other half.
  task cpl_timeout();
    int rel_list[] = '{-7, -6, -5, -4, -5};
    short_timeout(TIMEOUT);
    foreach (rel_list[i]) begin
      int rel = rel_list[i];
      bit low = (i == rel_list.size() - 1);
      nk_tlp read;
      nk_tlp request;
      nk_tlp answers[$];
      nk_tlp filler = write_to(SIDE_C, 0, 64'h1_8000 + 64'(i) * 64'h40, 8);
      bit [31:0] late;
      bit late_expected = (rel >= -5);
      longint expires;
      env.phase = $sformatf("completion in the %s half at expiry %0d", low ? "low" : "high", rel);
      err_count(ERR_CPL_LATE, late);
      env.completer[SIDE_C].fixed_delays.push_back(-1);
      read = read_from(SIDE_H, 2, 64'h5000 + 64'(i) * 64'h100, 8);
      env.send(SIDE_H, read);
      wait_forwarded(read, "the silent read");
      request = env.completer[SIDE_C].requests[$];
      env.completer[SIDE_C].answer(request, answers);
      expires = expiry_of(read);
      if (low) beat_at(SIDE_C, answers[0], filler, expires + rel);
      else beat_at(SIDE_C, filler, answers[0], expires + rel);
      wait_answered(read, env.phase, 4 * TIMEOUT);
      env.wait_idle();
      on_time(answers[0], expires + rel, low ? 0 : 1, "completion");
      expect_err(ERR_CPL_LATE, late, late_expected, env.phase);
      if (read.answer == null) continue;
      if (late_expected && read.answer.status != CPL_CA)
        nk_report::error(name, {env.phase, ": a late completion answered the read"});
      if (!late_expected && read.answer.status != CPL_SC)
        nk_report::error(name, {env.phase, ": a completion in time did not answer the read"});
      // let the quarantine pass
      env.cycles(2 * TIMEOUT);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // two register writes in one beat

  // CUT and a commit of chassis window 1 in one host beat in cycle R: a tracked write on C
  // RX in R + 6 is translated with the old window into the closing epoch, and one in R + 7
  // with the new window into the new epoch.
  task cut_with_commit(bit commit_low);
    bit [63:0] old_xlat = plan.xlat[SIDE_C][1];
    bit [63:0] new_xlat = old_xlat ^ 64'h0000_0001_0000_0000;
    longint rx;
    nk_tlp cut = reg_tlp(SIDE_H, R_CUT, 1);
    nk_tlp commit = reg_tlp(SIDE_H, window_reg(SIDE_C, 1, W_CTRL), CTRL_ENABLE | CTRL_TRACKED);
    nk_tlp writes[$];
    int closing = -1;
    env.phase = $sformatf("CUT and a window commit in one beat, the commit in the %s half",
                          commit_low ? "low" : "high");
    env.reg_write(SIDE_H, window_reg(SIDE_C, 1, W_XLAT_LO), new_xlat[31:0]);
    env.reg_write(SIDE_H, window_reg(SIDE_C, 1, W_XLAT_HI), new_xlat[63:32]);
    env.sync(SIDE_H);
    rx = env.now() + 40;
    if (commit_low) beat_at(SIDE_H, commit, cut, rx);
    else beat_at(SIDE_H, cut, commit, rx);
    for (int d = 5; d <= 8; d++) begin
      nk_tlp pair[2];
      for (int half = 0; half < 2; half++) begin
        pair[half] = write_to(SIDE_C, 1, 64'(60 + 4 * commit_low) * 64'h20_0000 +
                              64'(2 * d + half) * 64'h1000, 8);
        writes.push_back(pair[half]);
      end
      beat_at(SIDE_C, pair[0], pair[1], rx + d);
    end
    env.wait_idle();
    wait_drained(1);
    plan.xlat[SIDE_C][1] = new_xlat;
    if (env.tracker_en) cut_guests(1);
    env.wait_idle();
    if (env.tracker_en) begin
      nk_trk_model g0 = guest(0);
      foreach (g0.logs[number]) if (g0.logs[number].cut_edge == cut.rx_time + 7) closing = number;
    end
    if (env.tracker_en && closing < 0)
      nk_report::error(name, {env.phase, ": the cut did not fire 7 cycles after the CUT write"});
    foreach (writes[i]) begin
      bit is_new = writes[i].rx_time >= cut.rx_time + 7;
      bit [63:0] offset = writes[i].addr - plan.base[SIDE_C][1];
      bit [63:0] expected = (is_new ? new_xlat : old_xlat) + offset;
      on_time(writes[i], rx + 5 + i / 2, i % 2, "tracked write");
      if (writes[i].forwarded_as == null) begin
        nk_report::error(name, {env.phase, ": a tracked write was not forwarded"});
        continue;
      end
      if (writes[i].forwarded_as.addr != expected)
        nk_report::error(name, $sformatf(
                         "%s: write on C RX at CUT + %0d translated to %016h, expected the %s window's %016h",
                         env.phase, writes[i].rx_time - cut.rx_time, writes[i].forwarded_as.addr,
                         is_new ? "new" : "old", expected));
      if (env.tracker_en && closing >= 0 && epoch_of(1, writes[i]) != closing + is_new)
        nk_report::error(name, $sformatf("%s: write on C RX at CUT + %0d in epoch %0d, expected %0d",
                                         env.phase, writes[i].rx_time - cut.rx_time,
                                         epoch_of(1, writes[i]), closing + is_new));
    end
  endtask

  task expect_reg(side_e side, bit [15:0] offset, bit [31:0] expected, bit [31:0] mask,
                  string what);
    bit [31:0] value;
    env.reg_read(side, offset, value);
    if ((value & mask) != (expected & mask))
      nk_report::error(name, $sformatf("%s: %s reads %08h, expected %08h under mask %08h",
                                       env.phase, what, value, expected, mask));
  endtask

  task reg_pairs();
    longint rx;
    // two rings of the host's doorbells in one chassis beat: both bits set
    env.phase = "two doorbell rings in one beat";
    beat_at(SIDE_C, reg_tlp(SIDE_C, R_DB_RING, 32'h0000_0100), reg_tlp(SIDE_C, R_DB_RING,
                                                                         32'h0000_0200));
    env.wait_idle();
    expect_reg(SIDE_H, R_DB_STATUS, 32'h0000_0300, 32'h0000_0300, "DB_STATUS");
    // two clears in one host beat: both bits clear
    env.phase = "two doorbell clears in one beat";
    beat_at(SIDE_H, reg_tlp(SIDE_H, R_DB_STATUS, 32'h0000_0100), reg_tlp(SIDE_H, R_DB_STATUS,
                                                                           32'h0000_0200));
    env.wait_idle();
    expect_reg(SIDE_H, R_DB_STATUS, 32'h0, 32'h0000_0300, "DB_STATUS");
    // a clear from the host and a ring of the same bit from the chassis applied in one
    // cycle: the bit stays set
    env.phase = "a clear and a ring of one doorbell bit in one cycle";
    rx = env.now() + 40;
    beat_at(SIDE_H, null, reg_tlp(SIDE_H, R_DB_STATUS, 32'h0000_0400), rx);
    beat_at(SIDE_C, reg_tlp(SIDE_C, R_DB_RING, 32'h0000_0400), null, rx);
    env.wait_idle();
    expect_reg(SIDE_H, R_DB_STATUS, 32'h0000_0400, 32'h0000_0400, "DB_STATUS");
    env.reg_write(SIDE_H, R_DB_STATUS, 32'h0000_0400);
    // two writes to one scratchpad in one beat: the high half's bytes win
    env.phase = "two writes to one scratchpad in one beat";
    beat_at(SIDE_C, reg_tlp(SIDE_C, R_SPAD_OWN + 16'hC, 32'h1111_1111), reg_tlp(
            SIDE_C, R_SPAD_OWN + 16'hC, 32'h2222_2222));
    env.wait_idle();
    expect_reg(SIDE_C, R_SPAD_OWN + 16'hC, 32'h2222_2222, '1, "chassis SPAD_OWN[3]");
    expect_reg(SIDE_H, R_SPAD_PEER + 16'hC, 32'h2222_2222, '1, "host SPAD_PEER[3]");
  endtask

  // ---------------------------------------------------------------------------------------
  // a commit, and a write through the window right after it

  // The chassis commits its window 2 with a CTRL write on C RX in cycle R (low half), and
  // writes through the window in the high half of that beat or in a half of a later beat.
  // Every TLP on RX before R + 7 uses the old window, every one from R + 7 on the new one.
  task commit_next();
    for (int k = 0; k <= 9; k++) begin
      bit [63:0] old_xlat = plan.xlat[SIDE_C][2];
      bit [63:0] new_xlat = old_xlat ^ 64'h0000_0002_0000_0000;
      nk_tlp commit = reg_tlp(SIDE_C, window_reg(SIDE_C, 2, W_CTRL), CTRL_ENABLE);
      nk_tlp write = write_to(SIDE_C, 2, 64'h6000 + 64'(k) * 64'h40, 8);
      bit high = (k == 0) || (k % 2 == 0);
      bit is_new;
      bit [63:0] expected;
      longint rx;
      env.phase = $sformatf("window commit, a write through it %0d beats later", k);
      env.reg_write(SIDE_C, window_reg(SIDE_C, 2, W_XLAT_LO), new_xlat[31:0]);
      env.reg_write(SIDE_C, window_reg(SIDE_C, 2, W_XLAT_HI), new_xlat[63:32]);
      env.sync(SIDE_C);
      rx = env.now() + 40;
      if (k == 0) beat_at(SIDE_C, commit, write, rx);
      else begin
        beat_at(SIDE_C, commit, null, rx);
        if (high) beat_at(SIDE_C, null, write, rx + k);
        else beat_at(SIDE_C, write, null, rx + k);
      end
      env.wait_idle();
      env.wait_commit(SIDE_C, 2);
      plan.xlat[SIDE_C][2] = new_xlat;
      on_time(write, rx + k, high, "write through the window");
      is_new = write.rx_time >= commit.rx_time + 7;
      expected = (is_new ? new_xlat : old_xlat) + 64'h6000 + 64'(k) * 64'h40;
      if (write.forwarded_as == null)
        nk_report::error(name, {env.phase, ": the write was not forwarded"});
      else if (write.forwarded_as.addr != expected)
        nk_report::error(name, $sformatf("%s: translated to %016h, expected the %s window's %016h",
                                         env.phase, write.forwarded_as.addr,
                                         is_new ? "new" : "old", expected));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // credit for one of two

  // Two TLPs of one class in one beat toward the host while H TX has no credit of that
  // class. Credit for one lets exactly the first go, the second waits for the next credit.
  task credit_for_one(bit completions);
    nk_tlp tlps[2];
    nk_cr_type_e kind = completions ? CR_CPL : CR_P;
    env.phase = completions ? "credit for one of two completions" :
        "credit for one of two posted writes";
    for (int i = 0; i < 2; i++) begin
      if (completions) begin
        nk_tlp answers[$];
        nk_tlp read = read_from(SIDE_H, 2, 64'h7000 + 64'(i) * 64'h40, 8);
        held_answer(read, answers);
        tlps[i] = answers[0];
      end else tlps[i] = write_to(SIDE_C, 0, 64'h1_c000 + 64'(i) * 64'h40, 8);
    end
    starve(SIDE_H, kind);
    beat_at(SIDE_C, tlps[0], tlps[1]);
    wait_sent(tlps[1], "the second TLP");
    env.cycles(SETTLE);
    if (tlps[0].forwarded_as != null || tlps[1].forwarded_as != null)
      nk_report::error(name, {env.phase, ": a TLP left without credit"});
    env.monitor[SIDE_H].grant_for(tlps[0]);
    env.cycles(SETTLE);
    if (tlps[0].forwarded_as == null)
      nk_report::error(name, {env.phase, ": the first TLP did not leave with its credit"});
    if (tlps[1].forwarded_as != null)
      nk_report::error(name, {env.phase, ": the second TLP left on the first one's credit"});
    env.monitor[SIDE_H].grant_for(tlps[1]);
    env.cycles(SETTLE);
    if (tlps[1].forwarded_as == null)
      nk_report::error(name, {env.phase, ": the second TLP did not leave with its credit"});
    release_credits(SIDE_H);
    env.wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------
  // link down and containment inside a multi-half TLP

  // After the chassis link or containment returns, each side writes and reads the other.
  task traffic_resumes(bit [63:0] offset);
    for (int s = 0; s < 2; s++) begin
      nk_tlp write = write_to(side_e'(s), 0, offset, 16);
      nk_tlp read = read_from(side_e'(s), 2, offset, 16);
      env.send(side_e'(s), write);
      env.send(side_e'(s), read);
      env.wait_idle();
      if (write.forwarded_as == null)
        nk_report::error(name, {env.phase, ": a write from ", side_name(side_e'(s)),
                                " did not get through afterwards"});
      if (read.answer == null || read.answer.status != CPL_SC)
        nk_report::error(name, {env.phase, ": a read from ", side_name(side_e'(s)),
                                " was not answered afterwards"});
    end
  endtask

  // A 256-byte chassis write toward the host, or a 256-byte completion of a host read
  // (five halves each), starting in either half; the chassis link falls at each half.
  task link_half(bit completion);
    for (int start = 0; start < 2; start++) begin
      for (int k = 1; k < 5; k++) begin
        nk_tlp tlp;
        nk_tlp read;
        int unsigned waited;
        env.phase = $sformatf("chassis link down at half %0d of a %s starting in the %s half", k,
                              completion ? "completion" : "write", start ? "high" : "low");
        if (completion) begin
          nk_tlp answers[$];
          env.completer[SIDE_C].split = 0;
          read = read_from(SIDE_H, 2, 64'h8000 + 64'(8 * start + k) * 64'h100, 64);
          held_answer(read, answers);
          tlp = answers[0];
          if (answers.size() != 1 || tlp.halves() != 5)
            nk_report::fatal(name, "stimulus: the read was not answered by one 5-half completion");
        end else tlp = write_to(SIDE_C, 0, 64'h2_0000 + 64'(8 * start + k) * 64'h100, 64);
        env.driver[SIDE_C].abort_tlp = tlp;
        env.driver[SIDE_C].abort_half = k;
        if (start) beat_at(SIDE_C, null, tlp);
        else beat_at(SIDE_C, tlp, null);
        while (env.driver[SIDE_C].link_target) begin
          @(posedge env.sys.clk);
          if (++waited > WAIT_LIMIT) nk_report::fatal(name, {env.phase, ": the link never fell"});
        end
        env.cycles(30);
        env.set_link(SIDE_C, 1);
        env.wait_credits();
        if (completion) wait_answered(read, env.phase);
        env.leave_containment(SIDE_H, SIDE_C);
        env.wait_idle();
        if (!tlp.aborted) nk_report::error(name, {env.phase, ": the TLP was not cut"});
        if (tlp.forwarded_as != null)
          nk_report::error(name, {env.phase, ": the cut TLP left H TX whole"});
        if (completion && (read.answer == null || read.answer.status != CPL_CA))
          nk_report::error(name, {env.phase, ": the read was not retired with a CA completion"});
        traffic_resumes(64'h3_0000 + 64'(8 * start + k) * 64'h100);
      end
    end
  endtask

  // The host contains the chassis with a CONTAIN write applied at beat j of a 256-byte
  // chassis write or completion (before it, at each of its three beats, and after it). The
  // model gives the outcome of each, since both TLPs of a beat see one containment state.
  task contain_half(bit completion);
    for (int start = 0; start < 2; start++) begin
      for (int j = -1; j <= 3; j++) begin
        nk_tlp tlp;
        nk_tlp read;
        nk_tlp contain = reg_tlp(SIDE_H, R_ERR_CONTAIN, 32'(1) << SIDE_C);
        longint rx;
        env.phase = $sformatf("containment applied at beat %0d of a %s starting in the %s half", j,
                              completion ? "completion" : "write", start ? "high" : "low");
        if (completion) begin
          nk_tlp answers[$];
          env.completer[SIDE_C].split = 0;
          read = read_from(SIDE_H, 2, 64'h9000 + 64'(8 * start + j + 1) * 64'h100, 64);
          held_answer(read, answers);
          tlp = answers[0];
        end else tlp = write_to(SIDE_C, 0, 64'h4_0000 + 64'(8 * start + j + 1) * 64'h100, 64);
        rx = env.now() + 40;
        beat_at(SIDE_H, contain, null, rx);
        if (start) beat_at(SIDE_C, null, tlp, rx + 7 - j);
        else beat_at(SIDE_C, tlp, null, rx + 7 - j);
        if (completion) wait_answered(read, env.phase);
        env.wait_idle();
        on_time(contain, rx, 0, "CONTAIN write");
        on_time(tlp, rx + 7 - j, start, "long TLP");
        env.leave_containment(SIDE_H, SIDE_C);
        env.wait_idle();
        traffic_resumes(64'h5_0000 + 64'(8 * start + j + 1) * 64'h100);
      end
    end
  endtask
endclass
