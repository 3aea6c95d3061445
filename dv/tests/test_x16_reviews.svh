// Design review rows of the x16 build, one per +PART
//
//   dr32  256 32-byte completions released by the chassis completer at two per beat, to
//         adjacent tags, or with +EQUAL as pairs of one tag in one beat (64-byte reads split
//         in two), with the two-starts target measured at H TX
//   dr33  register writes at two per beat from the chassis, then a scratchpad write and a
//         flag write toward host memory in one beat, while the host polls the scratchpad:
//         no poll that follows the flag on H TX may return the old value
//   dr34  a second completion of a tag in the high half of the beat that released the tag,
//         and one beat later: unexpected both times; the same for a tag that is quarantined,
//         late both times

class test_x16_reviews extends nk_x16_test;
  localparam int unsigned CPLS = 256;
  localparam real SHARE = 0.99;
  localparam real OFFERED = 2.0;
  localparam int unsigned TIMEOUT = 300;
  localparam int unsigned POLLS_IN_FLIGHT = 16;
  localparam bit [63:0] FLAG_OFFSET = 64'h00F0_0000;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    string part;
    if (!$value$plusargs("PART=%s", part)) part = "dr32";
    if (!need_x16()) return;
    case (part)
      "dr32": begin
        nk_backpressure(env, SIDE_H, 0, 1);
        setup();
        packed_rx(SIDE_C);
        dr32($test$plusargs("EQUAL"));
      end
      "dr33": begin
        nk_backpressure(env, SIDE_H, 0, 1);
        setup();
        packed_rx(SIDE_C);
        dr33();
      end
      "dr34": begin
        setup();
        packed_rx(SIDE_C);
        dr34();
      end
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask

  // ---------------------------------------------------------------------------------------
  // DR32

  task dr32(bit equal);
    nk_completer completer = env.completer[SIDE_C];
    nk_tlp reads[$];
    nk_tlp cpls[$];
    int unsigned count = equal ? CPLS / 2 : CPLS;
    int unsigned waited;
    longint first_rx;
    longint last_rx;
    longint first_tx;
    longint last_tx;
    int unsigned forwarded;
    real offered;
    real rate;
    string what = equal ? "equal" : "adjacent";
    env.phase = $sformatf("%0d host reads answered at two completions per beat, %s tags", count,
                          what);
    completer.split = 0;
    completer.rcb = 32;
    completer.max_payload = 32;
    completer.in_order = 1;
    completer.hold = 1;
    for (int i = 0; i < count; i++) begin
      nk_tlp read = read_from(SIDE_H, 2, 64'(i) * 64'h40, equal ? 16 : 8, HOST_RID + 16'(i % 4));
      reads.push_back(read);
      env.send(SIDE_H, read);
    end
    while (completer.requests.size() < count || completer.pending.size() != 0) begin
      @(posedge env.sys.clk);
      if (++waited > WAIT_LIMIT) nk_report::fatal(name, "the reads never all reached the chassis");
    end
    cpls = completer.held;
    completer.held.delete();
    completer.hold = 0;
    if (cpls.size() != CPLS)
      nk_report::fatal(name, $sformatf("stimulus: %0d completions held, expected %0d", cpls.size(),
                                       CPLS));
    if (equal)
      for (int i = 0; i < CPLS; i += 2)
        if (cpls[i].tag != cpls[i+1].tag)
          nk_report::fatal(name, "stimulus: the completions of one read are not adjacent");
    env.cycles(20);
    env.phase = $sformatf("%0d completions released at two per beat, %s tags", CPLS, what);
    for (int i = 0; i < CPLS; i += 2) beat_at(SIDE_C, cpls[i], cpls[i+1]);
    env.wait_idle();
    foreach (reads[i])
      if (reads[i].answer == null || reads[i].answer.status != CPL_SC)
        nk_report::error(name, {env.phase, ": a read was not completed: ", reads[i].sprint()});
    first_rx = cpls[0].rx_time;
    last_rx  = cpls[0].rx_time;
    first_tx = -1;
    last_tx  = -1;
    foreach (cpls[i]) begin
      if (cpls[i].rx_time < first_rx) first_rx = cpls[i].rx_time;
      if (cpls[i].rx_time > last_rx) last_rx = cpls[i].rx_time;
      if (cpls[i].forwarded_as == null) continue;
      forwarded++;
      if (first_tx < 0 || cpls[i].forwarded_as.tx_time < first_tx)
        first_tx = cpls[i].forwarded_as.tx_time;
      if (cpls[i].forwarded_as.tx_time > last_tx) last_tx = cpls[i].forwarded_as.tx_time;
    end
    if (forwarded != CPLS)
      nk_report::error(name, $sformatf("%s: %0d of %0d completions forwarded", env.phase,
                                       forwarded, CPLS));
    offered = real'(CPLS) / real'(last_rx - first_rx + 1);
    rate = (last_tx >= first_tx) ? real'(forwarded) / real'(last_tx - first_tx + 1) : 0.0;
    nk_report::info(name, $sformatf(
                    "%s: C RX %0.3f completions per cycle over %0d cycles, H TX %0.3f over %0d",
                    env.phase, offered, last_rx - first_rx + 1, rate, last_tx - first_tx + 1));
    $display("TARGET x16_two_starts_cpl_%s_%s %0.3f %0.3f %s", what, build_name(), rate,
             SHARE * OFFERED, (rate >= SHARE * OFFERED) ? "PASS" : "MISS");
    if (rate < SHARE * OFFERED)
      nk_report::error(name, $sformatf("%s: %0.3f completions per cycle on H TX, below %0.3f",
                                       env.phase, rate, SHARE * OFFERED));
  endtask

  // ---------------------------------------------------------------------------------------
  // DR33

  task dr33();
    int unsigned burst[] = '{0, 8, 32, 32, 2, 16};
    foreach (burst[round]) dr33_round(round, burst[round], round >= 4);
  endtask

  // With apart set, the scratchpad write is in the high half of one beat and the flag in
  // the low half of the next.
  task dr33_round(int round, int unsigned writes, bit apart);
    nk_tlp polls[$];
    nk_tlp flag;
    nk_tlp spad;
    bit [31:0] value = 32'hD330_0000 + 32'(round);
    bit stop;
    int unsigned after;
    longint first_gap = -1;
    int unsigned waited;
    env.phase = $sformatf("DR33 round %0d: %0d register writes, then scratchpad and flag", round,
                          writes);
    fork
      // the host polls its view of the chassis's scratchpad 0
      while (!stop) begin
        int unsigned open;
        foreach (polls[i]) if (!polls[i].answered) open++;
        if (open < POLLS_IN_FLIGHT) begin
          nk_tlp poll = env.make_read(SIDE_H, H_BAR + R_SPAD_PEER, 1, H_SW_RID);
          env.send(SIDE_H, poll);
          polls.push_back(poll);
        end
        @(posedge env.sys.clk);
      end
      begin
        env.cycles(30);
        for (int i = 0; i < writes; i += 2)
          beat_at(SIDE_C, reg_tlp(SIDE_C, R_SPAD_OWN + 16'(4 * (1 + i % 7)), 32'(i)),
                  reg_tlp(SIDE_C, R_SPAD_OWN + 16'(4 * (1 + (i + 1) % 7)), 32'(i + 1)));
        spad = reg_tlp(SIDE_C, R_SPAD_OWN, value);
        flag = write_to(SIDE_C, 0, FLAG_OFFSET + 64'(round) * 64'h40, 1);
        if (apart) begin
          beat_at(SIDE_C, null, spad);
          beat_at(SIDE_C, flag, null);
        end else beat_at(SIDE_C, spad, flag);
        while (flag.forwarded_as == null) begin
          @(posedge env.sys.clk);
          if (++waited > WAIT_LIMIT) nk_report::fatal(name, {env.phase, ": the flag never left"});
        end
        env.cycles(60);
        stop = 1;
      end
    join
    env.wait_idle();
    if (!apart) on_time(flag, spad.rx_time, 1, "flag write");
    else on_time(flag, spad.rx_time + 1, 0, "flag write");
    foreach (polls[i]) begin
      bit [31:0] seen;
      if (polls[i].rx_time <= flag.forwarded_as.tx_time) continue;
      if (after == 0) first_gap = polls[i].rx_time - flag.forwarded_as.tx_time;
      after++;
      if (polls[i].answer == null) begin
        nk_report::error(name, {env.phase, ": a poll got no answer"});
        continue;
      end
      for (int b = 0; b < 4; b++) seen[8*b+:8] = polls[i].answer.payload[b];
      if (seen != value)
        nk_report::error(name, $sformatf(
                         "%s: poll on H RX at %0d, after the flag left H TX at %0d, read %08h, not the new %08h",
                         env.phase, polls[i].rx_time, flag.forwarded_as.tx_time, seen, value));
    end
    nk_report::info(name, $sformatf(
                    "%s: %0d polls, %0d of them after the flag left H TX, the first %0d cycles after",
                    env.phase, polls.size(), after, first_gap));
    if (after == 0)
      nk_report::error(name, {env.phase, ": stimulus: no poll followed the flag on H TX"});
  endtask

  // ---------------------------------------------------------------------------------------
  // DR34

  // A second completion of a tag, after one that released it (the last byte, or an error
  // status): in the high half of the same beat, or in either half of the next beat. Each is
  // unexpected and none is late.
  task released_twice(int place, bit error_status);
    nk_tlp read;
    nk_tlp answers[$];
    nk_tlp first;
    nk_tlp second;
    bit [31:0] unexpected;
    bit [31:0] late;
    longint rx;
    string where = (place == 0) ? "the high half of the same beat" :
        (place == 1) ? "the low half of the next beat" : "the high half of the next beat";
    env.phase = $sformatf("DR34: a completion of a tag released by %s, then one in %s",
                          error_status ? "an error status" : "the last byte", where);
    read = read_from(SIDE_H, 2, 64'hA000 + 64'(4 * place + error_status) * 64'h40, 8);
    held_answer(read, answers);
    first  = answers[0];
    second = first.copy();
    if (error_status) begin
      first.fmt_type = FT_CPL;
      first.status = CPL_CA;
      first.payload.delete();
      first.length = 0;
    end
    err_count(ERR_CPL_UNEXPECTED, unexpected);
    err_count(ERR_CPL_LATE, late);
    rx = env.now() + 30;
    case (place)
      0: beat_at(SIDE_C, first, second, rx);
      1: begin
        beat_at(SIDE_C, first, null, rx);
        beat_at(SIDE_C, second, null, rx + 1);
      end
      default: begin
        beat_at(SIDE_C, first, null, rx);
        beat_at(SIDE_C, null, second, rx + 1);
      end
    endcase
    wait_answered(read, env.phase);
    env.wait_idle();
    on_time(second, (place == 0) ? rx : rx + 1, (place == 1) ? 0 : 1, "second completion");
    expect_err(ERR_CPL_UNEXPECTED, unexpected, 1, env.phase);
    expect_err(ERR_CPL_LATE, late, 0, env.phase);
    if (second.forwarded_as != null)
      nk_report::error(name, {env.phase, ": the second completion was forwarded"});
  endtask

  // Two completions of a tag at rel cycles from its expiry: the low half at X + rel, the
  // high half in the same beat or one beat later. At rel -6 the first is in time and
  // releases the tag, so the second is unexpected; at rel -5 or later the tag is quarantined
  // and both are late.
  task quarantined_twice(int rel, bit apart);
    nk_tlp read;
    nk_tlp request;
    nk_tlp answers[$];
    nk_tlp first;
    nk_tlp second;
    bit [31:0] unexpected;
    bit [31:0] late;
    longint expires;
    int slot;
    bit in_time = rel <= -6;
    env.phase = $sformatf("DR34: two completions of a tag at expiry %0d, %s", rel,
                          apart ? "one beat apart" : "in one beat");
    err_count(ERR_CPL_UNEXPECTED, unexpected);
    err_count(ERR_CPL_LATE, late);
    env.completer[SIDE_C].fixed_delays.push_back(-1);
    slot = rel + 16 + 32 * int'(apart);
    read = read_from(SIDE_H, 2, 64'hB000 + 64'(slot) * 64'h40, 8);
    env.send(SIDE_H, read);
    wait_forwarded(read, "the silent read");
    request = env.completer[SIDE_C].requests[$];
    env.completer[SIDE_C].answer(request, answers);
    first  = answers[0];
    second = first.copy();
    expires = expiry_of(read);
    if (apart) begin
      beat_at(SIDE_C, first, null, expires + rel);
      beat_at(SIDE_C, null, second, expires + rel + 1);
    end else beat_at(SIDE_C, first, second, expires + rel);
    wait_answered(read, env.phase, 4 * TIMEOUT);
    env.wait_idle();
    on_time(first, expires + rel, 0, "first completion");
    on_time(second, expires + rel + longint'(apart), 1, "second completion");
    expect_err(ERR_CPL_UNEXPECTED, unexpected, in_time, env.phase);
    expect_err(ERR_CPL_LATE, late, in_time ? 0 : 2, env.phase);
    if (read.answer != null && read.answer.status != (in_time ? CPL_SC : CPL_CA))
      nk_report::error(name, {env.phase, ": the read ended with the wrong status"});
    env.cycles(2 * TIMEOUT);
  endtask

  task dr34();
    for (int place = 0; place < 3; place++) begin
      released_twice(place, 0);
      released_twice(place, 1);
    end
    short_timeout(TIMEOUT);
    for (int apart = 0; apart < 2; apart++) begin
      quarantined_twice(-6, apart);
      quarantined_twice(-5, apart);
      quarantined_twice(20, apart);
    end
  endtask
endclass
