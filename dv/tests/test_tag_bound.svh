// Tags reused at and near the first cycle the specification allows: one freed tag at a time
// with a read waiting for it, after a completion, and after a quarantine

class test_tag_bound extends nk_test;
  localparam bit [15:0] REQUESTER = 16'h00E0;
  localparam int unsigned WAIT_LIMIT = 20000;
  // cycles from a read's first beat on H RX to its first beat on C TX on an idle bridge
  localparam int unsigned READ_LATENCY = 10;
  nk_window_plan plan;
  int unsigned sent;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // A delay below zero holds the completion back for the test to send.
  function nk_tlp read_toward_c(int unsigned dwords, int delay);
    nk_tlp read = env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'(sent % 64) * 64'h200),
                                dwords, REQUESTER + 16'(sent / 200));
    env.completer[SIDE_C].fixed_delays.push_back(delay);
    env.send(SIDE_H, read);
    sent++;
    return read;
  endfunction

  task wait_requests(int unsigned count);
    int unsigned waited;
    while (env.completer[SIDE_C].requests.size() < count) begin
      @(posedge env.sys.clk);
      if (++waited > WAIT_LIMIT)
        nk_report::fatal(name, $sformatf(
                         "%0d reads seen on C TX, expected %0d",
                         env.completer[SIDE_C].requests.size(),
                         count
                         ));
    end
  endtask

  // the margin that the ledger gave the reuse of a request seen on C TX
  function longint margin_of(nk_tlp seen);
    return env.sb.ledger.margin_of[SIDE_C][seen.tag[7:0]];
  endfunction

  // All 256 tags toward the chassis live and one read waiting. Each round ends one read with
  // a completion, and the waiting read must take that tag exactly when it is freed, because
  // no other tag is free. A new read then waits for the next round, and two last rounds
  // send the read some cycles after the tag is freed.
  task completions();
    nk_completer completer = env.completer[SIDE_C];
    int unsigned dwords[] = '{1, 16, 64, 128, 3, 40};
    int unsigned late_margins[] = '{8, 30};
    completer.split = 0;
    for (int i = 0; i < NUM_TAGS; i++) void'(read_toward_c(dwords[i%dwords.size()], -1));
    void'(read_toward_c(1, -1));
    wait_requests(NUM_TAGS);
    env.cycles(100);
    for (int round = 0; round < 24; round++) begin
      nk_tlp held = completer.requests[round * 7];
      nk_tlp answers[$];
      nk_tlp next;
      completer.answer(held, answers);
      // every third read ends with a UR, which releases the tag too
      if (round % 3 == 2) begin
        answers[0].fmt_type = FT_CPL;
        answers[0].status = CPL_UR;
        answers[0].payload.delete();
        answers[0].length = 0;
        answers = answers[0:0];
      end
      foreach (answers[k]) env.driver[SIDE_C].send(answers[k]);
      wait_requests(NUM_TAGS + round + 1);
      next = completer.requests[NUM_TAGS+round];
      if (next.tag[7:0] != held.tag[7:0] || margin_of(next) != 0)
        nk_report::error(name, $sformatf(
                         "round %0d: waiting read took tag %0d %0d cycles past the first allowed, expected tag %0d at it (completion last beat on RX at %0d): %s",
                         round,
                         next.tag[7:0],
                         margin_of(next),
                         held.tag[7:0],
                         answers[$].eop_time,
                         next.sprint()
                         ));
      if (round != 23) void'(read_toward_c(1, -1));
      env.cycles(40);
    end

    // No read waits now. The freed tag is the only free one, and a read sent later takes it
    // 4 to 15 cycles, then 16 or more, after the first cycle allowed.
    foreach (late_margins[k]) begin
      nk_tlp held = completer.requests[(24+k)*7];
      nk_tlp answers[$];
      nk_tlp next;
      longint margin;
      completer.answer(held, answers);
      foreach (answers[n]) env.driver[SIDE_C].send(answers[n]);
      while (answers[$].eop_time < 0) @(posedge env.sys.clk);
      while (env.now() + READ_LATENCY < answers[$].eop_time + nk_tag_ledger::RELEASE_TO_TX +
             late_margins[k])
        @(posedge env.sys.clk);
      void'(read_toward_c(1, -1));
      wait_requests(NUM_TAGS + 25 + k);
      next = completer.requests[NUM_TAGS+24+k];
      margin = margin_of(next);
      if (next.tag[7:0] != held.tag[7:0] || margin < late_margins[k] - 2 ||
          margin > late_margins[k] + 2)
        nk_report::error(name, $sformatf(
                         "late round %0d: read took tag %0d %0d cycles past the first allowed, expected tag %0d about %0d cycles past: %s",
                         k,
                         next.tag[7:0],
                         margin,
                         held.tag[7:0],
                         late_margins[k],
                         next.sprint()
                         ));
      env.cycles(40);
    end

    // the rest, in one go
    for (int i = 0; i < completer.requests.size(); i++) begin
      nk_tlp answers[$];
      if (i % 7 == 0 && i / 7 < 24 + late_margins.size()) continue;
      completer.answer(completer.requests[i], answers);
      foreach (answers[k]) env.driver[SIDE_C].send(answers[k]);
    end
    env.wait_idle();
  endtask

  // All 256 tags time out, one lone expiry every other cycle. A read waiting for a tag takes
  // the first at its bound. Reads sent once the second quarantine is about to end reach C TX
  // some cycles after their tags may be reused, and must take the tags in the order the
  // quarantines freed them.
  localparam int unsigned LATE = 8;
  localparam int unsigned LATE_READS = 12;

  task quarantines();
    nk_completer completer = env.completer[SIDE_C];
    nk_tlp late[$];
    longint first_free;
    int unsigned waited;
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, 2);
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, 255);
    env.sync(SIDE_H);
    env.driver[SIDE_H].gap_min = 1;
    env.driver[SIDE_H].gap_max = 1;
    for (int i = 0; i < NUM_TAGS; i++) void'(read_toward_c(1, -1));
    wait_requests(NUM_TAGS);

    // One read waits for the first tag, which expires and is released alone, so it must
    // carry the tag at the bound itself.
    void'(read_toward_c(1, 40));
    wait_requests(NUM_TAGS + 1);
    if (completer.requests[NUM_TAGS].tag[7:0] != completer.requests[0].tag[7:0] ||
        margin_of(completer.requests[NUM_TAGS]) != 0)
      nk_report::error(name, $sformatf(
                       "waiting read took tag %0d %0d cycles past the first allowed, expected tag %0d at it",
                       completer.requests[NUM_TAGS].tag[7:0],
                       margin_of(completer.requests[NUM_TAGS]),
                       completer.requests[0].tag[7:0]
                       ));

    // the ledger knows the next bound once the second tag has expired
    while (env.sb.ledger.reuse_edge[SIDE_C][completer.requests[1].tag[7:0]] < 0) begin
      @(posedge env.sys.clk);
      if (++waited > WAIT_LIMIT) nk_report::fatal(name, "second tag never expired");
    end
    first_free = env.sb.ledger.reuse_edge[SIDE_C][completer.requests[1].tag[7:0]];
    while (env.now() + READ_LATENCY < first_free + LATE) @(posedge env.sys.clk);
    for (int i = 0; i < LATE_READS; i++) late.push_back(read_toward_c(1, 40));
    wait_requests(NUM_TAGS + 1 + LATE_READS);
    for (int i = 1; i <= LATE_READS; i++) begin
      nk_tlp seen = completer.requests[NUM_TAGS+i];
      longint margin = margin_of(seen);
      if (seen.tag[7:0] != completer.requests[i].tag[7:0])
        nk_report::error(name, $sformatf(
                         "late read %0d took tag %0d, expected tag %0d, the %0d. freed",
                         i,
                         seen.tag[7:0],
                         completer.requests[i].tag[7:0],
                         i + 1
                         ));
      if (margin < 4 || margin > 15)
        nk_report::error(name, $sformatf(
                         "late read %0d reused tag %0d %0d cycles past the first allowed, the test aims at 4 to 15",
                         i,
                         seen.tag[7:0],
                         margin
                         ));
    end
    env.wait_idle();
  endtask

  virtual task run();
    string part;
    plan = new();
    if (!$value$plusargs("PART=%s", part)) part = "";
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    case (part)
      "completion": begin
        env.phase = "tags freed by a completion, one at a time";
        completions();
      end
      "quarantine": begin
        env.phase = "tags freed by quarantines, taken late";
        quarantines();
      end
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask
endclass
