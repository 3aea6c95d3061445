// TLPs that fail more than one check, odd completions, the register BAR with memory space
// disabled and a cut while the epoch interrupt waits behind its mask. Every case names the
// error type that the ranking rules give and checks the first-error log against it; the
// scoreboard checks the rest against the model.

class test_err_ranking extends nk_test;
  nk_window_plan plan;
  int unsigned case_count;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function nk_tlp request(side_e side, bit [7:0] fmt_type, bit [63:0] addr, int unsigned dwords,
                          bit with_payload);
    nk_tlp tlp = new();
    tlp.fmt_type = fmt_type;
    tlp.addr = addr;
    tlp.req_id = (side == SIDE_H) ? 16'h0041 : 16'h0241;
    tlp.length = 10'(dwords);
    tlp.first_be = 4'hF;
    tlp.last_be = (dwords > 1) ? 4'hF : 4'h0;
    if (!tlp.is_posted() && !tlp.is_cpl()) tlp.tag = env.take_tag(tlp.req_id);
    if (with_payload) for (int k = 0; k < 4 * dwords; k++) tlp.payload.push_back(8'($urandom()));
    return tlp;
  endfunction

  task clear_log(side_e from = SIDE_H);
    env.reg_write(from, R_ERR_FIRST_INFO, 32'h8000_0000);
    env.reg_write(from, R_ERR_STATUS, ERR_TYPES_MASK);
    env.sync(from);
  endtask

  task expect_first(string what, int expected_type, side_e log_side);
    bit [31:0] info;
    env.reg_read(SIDE_H, R_ERR_FIRST_INFO, info);
    if (expected_type < 0) begin
      if (info[31]) nk_report::error(name, $sformatf("%s: logged error type %0d", what, info[4:0]));
    end else if (!info[31] || info[4:0] != expected_type || info[8] != log_side) begin
      nk_report::error(name, $sformatf("%s: first error %08h, expected type %0d from %s", what,
                                       info, expected_type, side_name(log_side)));
    end
  endtask

  // Send one TLP from a side that is not the one probed by the register reads, wait, check
  // the first-error log and clear it.
  task one_case(string what, side_e side, nk_tlp tlp, int expected_type, int log_side = -1);
    case_count++;
    env.phase = what;
    env.send(side, tlp);
    env.wait_idle();
    expect_first(what, expected_type, (log_side < 0) ? side : side_e'(log_side));
    clear_log();
  endtask

  task counter_delta(side_e side, int index, bit [31:0] start, int unsigned expected,
                     string what, side_e from = SIDE_H);
    bit [31:0] value;
    env.reg_read(from, counter_reg(side, index), value);
    if (value - start != expected)
      nk_report::error(name, $sformatf("%s: counter %0d of %s grew by %0d, expected %0d", what,
                                       index, side_name(side), value - start, expected));
  endtask

  task set_mps(side_e side, bit [2:0] payload, bit [2:0] read_request);
    nk_cfg_t value = env.cfg[side];
    value.max_payload = payload;
    value.max_read_req = read_request;
    env.set_cfg(side, value);
  endtask

  // ---------------------------------------------------------------------------------------
  // one error type for a TLP that fails several checks

  task ranking();
    for (int round = 0; round < 2; round++) begin
      side_e side = side_e'(round);
      side_e peer = other_side(side);
      bit [63:0] unmapped = plan.base[side][7] + 64'h0800_0000;
      bit [63:0] in_window = plan.address(side, 2, 64'h5000);
      nk_tlp tlp;
      bit [31:0] drop_p;
      bit [31:0] msg;

      tlp = request(side, FT_MWR64, unmapped, 4, 1);
      tlp.ep = 1;
      one_case("poisoned write that misses", side, tlp, ERR_POISONED_P);

      begin
        nk_cfg_t value = env.cfg[peer];
        value.bus_master_en = 0;
        env.set_cfg(peer, value);
        one_case("read that misses toward a side without bus master enable", side,
                 request(side, FT_MRD64, unmapped, 2, 0), ERR_BME_DROP);
        one_case("write that misses toward a side without bus master enable", side,
                 request(side, FT_MWR64, unmapped, 2, 1), ERR_BME_DROP);
        value.bus_master_en = 1;
        env.set_cfg(peer, value);
      end

      begin
        bit [31:0] contain;
        env.reg_read(SIDE_H, R_ERR_CONTAIN, contain);
        contain[peer] = 1;
        env.reg_write(SIDE_H, R_ERR_CONTAIN, contain);
        env.sync(SIDE_H);
        clear_log();
        one_case("read that misses toward a contained side", side,
                 request(side, FT_MRD64, unmapped, 2, 0), ERR_CONTAINED_DROP);
        env.leave_containment(SIDE_H, peer);
        clear_log();
      end

      tlp = request(side, FT_MWR32, env.cfg[side].reg_bar_base + R_SPAD_OWN, 3, 1);
      tlp.ep = 1;
      one_case("poisoned register write of three dwords", side, tlp, ERR_POISONED_P);

      // a poisoned message with data is dropped, not consumed
      env.reg_read(SIDE_H, counter_reg(side, CNT_DROP_P), drop_p);
      env.reg_read(SIDE_H, counter_reg(side, CNT_MSG), msg);
      tlp = request(side, 8'h74, 64'h0, 2, 1);
      tlp.msg_code = 8'h7F;
      tlp.ep = 1;
      one_case("poisoned message with data", side, tlp, ERR_POISONED_P);
      counter_delta(side, CNT_DROP_P, drop_p, 1, "poisoned message with data");
      counter_delta(side, CNT_MSG, msg, 0, "poisoned message with data");

      // Length rules of the refused types: malformed, dropped without an answer
      one_case("I/O read of two dwords", side, request(side, FT_IORD, 64'h0000_0CF8, 2, 0),
               ERR_MALFORMED);
      one_case("configuration read of two dwords", side,
               request(side, FT_CFGRD0, 64'h0100_0010, 2, 0), ERR_MALFORMED);
      one_case("fetch-add of four dwords", side, request(side, FT_FETCHADD64, in_window, 4, 1),
               ERR_MALFORMED);
      one_case("compare and swap of three dwords", side,
               request(side, FT_CAS64, in_window, 3, 1), ERR_MALFORMED);
      one_case("compare and swap of eight dwords", side,
               request(side, FT_CAS64, in_window, 8, 1), ERR_UNSUP_TYPE);
    end

    // Oversize toward the egress side ranks ahead of the window miss and of the completion
    // checks. The host runs 128-byte payloads and the chassis 256, which is a configuration
    // mismatch, so its report is cleared first.
    env.phase = "oversize toward the host";
    set_mps(SIDE_H, 3'd0, 3'd2);
    env.cycles(60);
    clear_log();
    begin
      bit [63:0] unmapped = plan.base[SIDE_C][7] + 64'h0800_0000;
      nk_tlp tlp;
      one_case("oversized write that misses", SIDE_C, request(SIDE_C, FT_MWR64, unmapped, 64, 1),
               ERR_OVERSIZE);
      tlp = request(SIDE_C, FT_CPLD, 64'h0, 64, 1);
      tlp.req_id = env.cfg[SIDE_C].bdf;
      tlp.tag = 10'd200;
      tlp.cpl_id = 16'h0300;
      tlp.byte_count = 12'd256;
      one_case("oversized completion to a tag that is not live", SIDE_C, tlp, ERR_OVERSIZE);
    end
    set_mps(SIDE_H, 3'd1, 3'd2);
    env.cycles(60);
    clear_log();
  endtask

  // ---------------------------------------------------------------------------------------
  // completions that the match rules refuse

  // A read from the host held at the chassis completer; returns the read and the forwarded
  // request that the completer saw.
  task held_read(bit [63:0] offset, int unsigned dwords, bit [3:0] first_be, bit [3:0] last_be,
                 output nk_tlp read, output nk_tlp seen);
    env.completer[SIDE_C].fixed_delays.push_back(-1);
    read = env.make_read(SIDE_H, plan.address(SIDE_H, 2, offset), dwords, 16'h0051);
    read.first_be = first_be;
    read.last_be = last_be;
    env.send(SIDE_H, read);
    while (read.forwarded_as == null) @(posedge env.sys.clk);
    env.cycles(4);
    seen = env.completer[SIDE_C].requests[$];
  endtask

  // The read stays open after a refused completion, so only the last one waits for idle.
  task send_cpl(nk_tlp cpl, bit last = 0);
    env.driver[SIDE_C].send(cpl);
    if (last) env.wait_idle();
    else env.cycles(80);
  endtask

  task expect_answer(string what, nk_tlp read, bit [2:0] status);
    if (!read.answered || read.answer == null)
      nk_report::error(name, {what, ": read not answered"});
    else if (read.answer.status != status)
      nk_report::error(name, $sformatf("%s: answered with status %0d, expected %0d", what,
                                       read.answer.status, status));
  endtask

  task odd_completions();
    nk_tlp read;
    nk_tlp seen;
    nk_tlp answers[$];
    nk_tlp bad;

    // covers four bytes or more past the last byte owed
    env.phase = "completion past the last byte";
    held_read(64'h0100, 2, 4'hF, 4'h1, read, seen);
    env.completer[SIDE_C].answer(seen, answers);
    bad = answers[0].copy();
    repeat (4) bad.payload.push_back(8'hC3);
    bad.length = 10'(bad.payload.size() / 4);
    send_cpl(bad);
    expect_first("completion three dwords long for five bytes", ERR_CPL_MISMATCH, SIDE_C);
    clear_log();
    send_cpl(answers[0], 1);
    expect_answer("completion past the last byte", read, CPL_SC);
    case_count++;

    // a locked completion to a live tag
    env.phase = "locked completion";
    answers.delete();
    held_read(64'h0200, 1, 4'hF, 4'h0, read, seen);
    env.completer[SIDE_C].answer(seen, answers);
    bad = answers[0].copy();
    bad.fmt_type = FT_CPLDLK;
    send_cpl(bad);
    expect_first("CplDLk to a live tag", ERR_CPL_UNEXPECTED, SIDE_C);
    clear_log();
    bad = answers[0].copy();
    bad.fmt_type = FT_CPLLK;
    bad.payload.delete();
    bad.length = 0;
    send_cpl(bad);
    expect_first("CplLk to a live tag", ERR_CPL_UNEXPECTED, SIDE_C);
    clear_log();
    send_cpl(answers[0], 1);
    expect_answer("locked completion", read, CPL_SC);
    case_count += 2;

    // a wrong requester ID to a quarantined tag is unexpected, the right one late
    env.phase = "completion to a quarantined tag";
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, 16);
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, 200);
    env.sync(SIDE_H);
    answers.delete();
    held_read(64'h0300, 1, 4'hF, 4'h0, read, seen);
    env.completer[SIDE_C].answer(seen, answers);
    while (!read.answered) @(posedge env.sys.clk);
    expect_answer("expired read", read, CPL_CA);
    env.wait_idle();
    clear_log();
    bad = answers[0].copy();
    bad.req_id = bad.req_id ^ 16'h0001;
    send_cpl(bad);
    expect_first("wrong requester ID to a quarantined tag", ERR_CPL_UNEXPECTED, SIDE_C);
    clear_log();
    send_cpl(answers[0]);
    expect_first("right requester ID to a quarantined tag", ERR_CPL_LATE, SIDE_C);
    clear_log();
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, 53300);
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, 100);
    env.sync(SIDE_H);
    case_count += 2;

    // A read of 33 dwords whose byte count (126) fits a 128-byte max read request but whose
    // Length does not. Both sides run 128 bytes, so there is no mismatch.
    env.phase = "read judged by its Length";
    set_mps(SIDE_H, 3'd1, 3'd0);
    set_mps(SIDE_C, 3'd1, 3'd0);
    env.cycles(20);
    clear_log();
    read = env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'h0400), 33, 16'h0052);
    read.first_be = 4'b1000;
    read.last_be = 4'b0001;
    env.send(SIDE_H, read);
    env.wait_idle();
    expect_first("33-dword read over a 128-byte max read request", ERR_OVERSIZE, SIDE_H);
    expect_answer("33-dword read over a 128-byte max read request", read, CPL_UR);
    clear_log();
    set_mps(SIDE_H, 3'd1, 3'd2);
    set_mps(SIDE_C, 3'd1, 3'd2);
    env.cycles(20);
    clear_log();
    case_count++;
  endtask

  // ---------------------------------------------------------------------------------------
  // the register BAR range with memory space disabled

  task mem_space_off();
    // host window 6 covers the host's register BAR
    env.program_window(SIDE_H, 6, H_BAR, 64'h1_0000, C_MEM_BASE + 64'h0300_0000, CTRL_ENABLE);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    for (int round = 0; round < 2; round++) begin
      side_e side = side_e'(round);
      side_e peer = other_side(side);
      nk_cfg_t value = env.cfg[side];
      bit [31:0] fwd_start;
      bit [31:0] probe;
      nk_tlp tlp;
      bit [31:0] values[$];

      env.reg_read(peer, counter_reg(side, CNT_FWD_P), fwd_start);
      value.mem_space_en = 0;
      env.set_cfg(side, value);
      env.cycles(4);
      env.phase = $sformatf("%s memory space disabled", side_name(side));

      values.push_back(32'h600D_F00D);
      tlp = env.make_write(side, env.cfg[side].reg_bar_base + R_SPAD_OWN, values, 16'h0061);
      tlp.req_id = (side == SIDE_H) ? 16'h0061 : 16'h0261;
      env.send(side, tlp);
      env.wait_idle();
      env.reg_read(peer, R_ERR_FIRST_INFO, probe);
      if (side == SIDE_H) begin
        if (probe[31]) nk_report::error(name, $sformatf(
            "write into the host's BAR range with memory space off logged %08h", probe));
        counter_delta(side, CNT_FWD_P, fwd_start, 1, "write into the BAR range forwarded", peer);
      end else begin
        if (!probe[31] || probe[4:0] != ERR_UR_WIN_MISS || probe[8] != side)
          nk_report::error(name, $sformatf(
              "write into the chassis BAR range with memory space off: first error %08h", probe));
      end
      clear_log(peer);

      tlp = env.make_read(side, env.cfg[side].reg_bar_base + R_ID, 1,
                          (side == SIDE_H) ? 16'h0062 : 16'h0262);
      env.send(side, tlp);
      env.wait_idle();
      if (side == SIDE_H) expect_answer("read of the host's BAR range", tlp, CPL_SC);
      else expect_answer("read of the chassis BAR range", tlp, CPL_UR);
      clear_log(peer);

      value.mem_space_en = 1;
      env.set_cfg(side, value);
      env.cycles(4);
      // the scratchpad write never reached the registers
      env.reg_read(side, R_SPAD_OWN, probe);
      if (probe == 32'h600D_F00D)
        nk_report::error(name, {side_name(side), " BAR write applied with memory space off"});
      case_count += 2;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // a cut after the completion record went out while the epoch vector is masked

  task masked_epoch();
    int unsigned vector = env.model.src_vec[SIDE_H][IRQ_EPOCH][4:0];
    bit [31:0] value;
    bit [31:0] epoch_before;
    bit [31:0] values[$];
    int unsigned waited;
    if (!env.tracker_en) return;
    env.phase = "cut with the epoch vector masked";
    env.reg_write(SIDE_H, R_MSIX_TABLE + 16'(16 * vector + 12), 32'h1);
    env.sync(SIDE_H);
    env.reg_read(SIDE_H, R_EPOCH, epoch_before);
    for (int k = 0; k < 3; k++) begin
      values.delete();
      values.push_back(32'hE0C0_0000 + k);
      env.send(SIDE_C, env.make_write(SIDE_C, plan.address(SIDE_C, 1, 64'h1000 * (k + 1)),
                                      values, 16'h0270));
      env.wait_idle(10);
      env.reg_write(SIDE_H, R_CUT, 1);
      env.sync(SIDE_H);
      // wait for the completion record on H TX, not for the interrupt
      while (env.model.trk.draining()) begin
        @(posedge env.sys.clk);
        if (++waited > 50000) nk_report::fatal(name, "completion record never sent");
      end
      env.cycles(2);
    end
    env.reg_read(SIDE_H, R_EPOCH, value);
    if (value - epoch_before != 3)
      nk_report::error(name, $sformatf("EPOCH went from %0d to %0d after three cuts",
                                       epoch_before, value));
    env.reg_read(SIDE_H, R_TRK_OVF, value);
    if (value[1]) nk_report::error(name, "cut refused while only the epoch interrupt was owed");
    env.reg_read(SIDE_H, R_MSIX_PBA, value);
    if (!value[vector]) nk_report::error(name, "epoch vector not pending while masked");
    env.reg_write(SIDE_H, R_MSIX_TABLE + 16'(16 * vector + 12), 32'h0);
    env.sync(SIDE_H);
    env.wait_idle();
    case_count++;
  endtask

  virtual task run();
    string part;
    if (!$value$plusargs("PART=%s", part)) part = "all";
    bring_up();
    plan = new();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    if (part == "all" || part == "ranking") ranking();
    if (part == "all" || part == "odd_completions") odd_completions();
    if (part == "all" || part == "mem_space_off") mem_space_off();
    if (part == "all" || part == "masked_epoch") masked_epoch();
    nk_report::info(name, $sformatf("%0d cases", case_count));
  endtask
endclass
