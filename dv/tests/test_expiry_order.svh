// Expiry and release order of the tracker of reads toward the chassis, against the pick
// reference. Reads carry their tracker tag on C TX and come back as timeout completions on
// H TX in the order of their expiries.

class test_expiry_order extends nk_test;
  localparam bit [15:0] REQUESTER = 16'h00C0;
  localparam int unsigned WAIT_LIMIT = 20000;
  localparam longint PRESCALE = 1200;
  nk_window_plan plan;
  nk_tlp reads[$];
  // cycle from which a read's tag is no longer live, for the reads answered by the test
  longint ended[nk_tlp];
  nk_pick_ref pick;
  longint start_cycle;
  longint tick0;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // A delay below zero holds the completion back for the test to send.
  function nk_tlp read_toward_c(int delay);
    nk_tlp read = env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'(reads.size() % 64) * 64'h40),
                                1, REQUESTER + 16'(reads.size() / 200));
    env.completer[SIDE_C].fixed_delays.push_back(delay);
    env.send(SIDE_H, read);
    reads.push_back(read);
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

  // Timeout with a one-tick limit. No tag has expired since the reset, so the picks start
  // at tag 0. With quiet set the host's error vector is masked, so that no error message
  // shares H TX with the timeout completions and no expiry is held back.
  task set_timeout(bit quiet);
    if (quiet) env.reg_write(SIDE_H, R_MSIX_TABLE + 16'(16 * (24 + IRQ_ERROR) + 12), 32'h1);
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, 32'(PRESCALE));
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, 1);
    env.sync(SIDE_H);
    tick0 = env.model.tick_base[SIDE_C] + PRESCALE;
    start_cycle = env.now();
    env.driver[SIDE_H].gap_min = 1;
    env.driver[SIDE_H].gap_max = 1;
  endtask

  // 256 held reads, all live before the first tick
  task take_all();
    for (int i = 0; i < NUM_TAGS; i++) void'(read_toward_c(-1));
    wait_requests(NUM_TAGS);
    foreach (reads[i])
    if (reads[i].forwarded_as == null || reads[i].forwarded_as.tx_time + 2 >= tick0)
      nk_report::fatal(name, "the reads did not all go live before the first tick");
  endtask

  // the held reads on tags 1, 5, 9, ... answered, long before the tick
  task answer_quarter();
    nk_completer completer = env.completer[SIDE_C];
    nk_tlp last[$];
    completer.split = 0;
    foreach (completer.requests[i]) begin
      nk_tlp answers[$];
      if (completer.requests[i].tag[7:0] % 4 != 1) continue;
      completer.answer(completer.requests[i], answers);
      foreach (answers[k]) env.driver[SIDE_C].send(answers[k]);
      last.push_back(answers[$]);
    end
    foreach (last[i]) begin
      while (last[i].eop_time < 0) @(posedge env.sys.clk);
      foreach (reads[j])
      if (reads[j].forwarded_as != null && reads[j].forwarded_as.tag[7:0] == last[i].tag[7:0] &&
          !ended.exists(reads[j]))
        ended[reads[j]] = last[i].eop_time + nk_tag_ledger::RELEASE_TO_TX;
    end
    if (env.now() + 2 >= tick0) nk_report::fatal(name, "the answers ran into the first tick");
  endtask

  function void build_reference();
    pick = new(start_cycle);
    pick.set_ticks(tick0, PRESCALE);
    pick.set_limit(start_cycle, 1);
    foreach (reads[i]) begin
      nk_tlp seen = reads[i].forwarded_as;
      if (seen == null) continue;
      if (ended.exists(reads[i])) pick.add_take(seen.tag[7:0], seen.tx_time - 2, ended[reads[i]]);
      else pick.add_take(seen.tag[7:0], seen.tx_time - 2);
    end
  endfunction

  // Timeout completions on H TX in the predicted order. With nothing else on H TX, each
  // leaves the same number of cycles after its expiry.
  function void check_expiries(longint from, longint stop, bit same_delay);
    nk_tlp answered[$];
    nk_pick_event_t want[$];
    longint delay = -1;
    int unsigned differ;
    foreach (pick.problems[i]) nk_report::error(name, {"pick reference: ", pick.problems[i]});
    foreach (pick.expiries[i])
    if (pick.expiries[i].cycle >= from && pick.expiries[i].cycle < stop)
      want.push_back(pick.expiries[i]);
    foreach (reads[i])
    if (reads[i].answer != null && reads[i].answer.status == CPL_CA && reads[i].forwarded_as != null)
      answered.push_back(reads[i]);
    answered.sort(r) with (r.answer.tx_time);
    for (int i = 0; i < want.size() || i < answered.size(); i++) begin
      string expected = (i < want.size()) ?
          $sformatf("tag %0d expiring in %0d", want[i].tag, want[i].cycle) : "none";
      string seen = (i < answered.size()) ? $sformatf(
          "tag %0d on H TX at %0d",
          answered[i].forwarded_as.tag[7:0],
          answered[i].answer.tx_time
      ) : "none";
      bit wrong = i >= want.size() || i >= answered.size() ||
          answered[i].forwarded_as.tag[7:0] != want[i].tag;
      if (!wrong && same_delay) begin
        if (delay < 0) delay = answered[i].answer.tx_time - want[i].cycle;
        else if (answered[i].answer.tx_time - want[i].cycle != delay) wrong = 1;
      end
      if (wrong && differ++ < 6)
        nk_report::error(name, $sformatf("timeout completion %0d: predicted %s, seen %s", i,
                                         expected, seen));
    end
    nk_report::info(name, $sformatf(
                    "%0d expiries predicted in cycles %0d to %0d, %0d timeout completions seen, %0d differ%s",
                    want.size(),
                    from,
                    stop - 1,
                    answered.size(),
                    differ,
                    same_delay ? $sformatf(", each %0d cycles after its expiry", delay) : ""
                    ));
    if (want.size() == 0) nk_report::error(name, "no expiry predicted");
  endfunction

  // Scattered tags due on one tick, 0 and 255 among them, expire in tag order. The reads
  // sent after the tick take the answered tags, come due one tick later and expire while
  // the first quarantines end, and later reads take the released tags in release order, the
  // first of them at its earliest cycle.
  task sweep();
    int unsigned first_late;
    nk_tlp takers[$];
    nk_pick_event_t releases[$];
    int unsigned differ;
    set_timeout(1);
    take_all();
    answer_quarter();
    while (env.now() <= tick0) @(posedge env.sys.clk);
    first_late = reads.size();
    for (int i = 0; i < NUM_TAGS / 4 + 60; i++) void'(read_toward_c(-1));
    while (env.now() < tick0 + 2 * PRESCALE) @(posedge env.sys.clk);
    build_reference();
    pick.run(tick0 + 2 * PRESCALE);
    check_expiries(start_cycle, tick0 + 2 * PRESCALE, 1);

    // the reads after the first 64 late ones take released tags
    foreach (pick.releases[i])
    if (pick.releases[i].cycle < tick0 + 2 * PRESCALE) releases.push_back(pick.releases[i]);
    for (int i = first_late + NUM_TAGS / 4; i < reads.size(); i++)
    if (reads[i].forwarded_as != null) takers.push_back(reads[i]);
    takers.sort(r) with (r.forwarded_as.tx_time);
    foreach (takers[i]) begin
      nk_tlp seen = takers[i].forwarded_as;
      bit wrong = i >= releases.size() || seen.tag[7:0] != releases[i].tag ||
          seen.tx_time < releases[i].cycle + nk_tag_ledger::QUARANTINE_TO_TX ||
          i == 0 && seen.tx_time != releases[i].cycle + nk_tag_ledger::QUARANTINE_TO_TX;
      if (wrong && differ++ < 6)
        nk_report::error(name, $sformatf(
                         "read %0d after the releases took tag %0d at %0d, predicted tag %0d released at %0d",
                         i,
                         seen.tag[7:0],
                         seen.tx_time,
                         (i < releases.size()) ? releases[i].tag : -1,
                         (i < releases.size()) ? releases[i].cycle : -1
                         ));
    end
    nk_report::info(name, $sformatf(
                    "%0d releases predicted before cycle %0d, %0d reads took released tags, %0d differ",
                    releases.size(),
                    tick0 + 2 * PRESCALE,
                    takers.size(),
                    differ
                    ));
    if (takers.size() < 50) nk_report::error(name, "too few reads took released tags");
    env.wait_idle();
  endtask

  // The chassis is contained in the middle of the sweep. The reads sent after the tick,
  // which are not due yet, become due at once: those on tags ahead of the pointer expire in
  // their turn within the sweep and those behind it after the wrap.
  task contain();
    longint contain_at;
    longint stop;
    int unsigned pointer;
    set_timeout(1);
    take_all();
    answer_quarter();
    while (env.now() <= tick0) @(posedge env.sys.clk);
    for (int i = 0; i < NUM_TAGS / 8; i++) void'(read_toward_c(-1));
    wait_requests(NUM_TAGS + NUM_TAGS / 8);
    env.reg_write(SIDE_H, R_ERR_CONTAIN, 32'h2);
    while (!env.model.contained[SIDE_C]) @(posedge env.sys.clk);
    contain_at = env.model.contain_edge[SIDE_C];
    if (contain_at > tick0 + 150) nk_report::fatal(name, "the containment missed the sweep");
    stop = contain_at + NUM_TAGS + 20;
    while (env.now() < stop + 40) @(posedge env.sys.clk);
    build_reference();
    pick.add_containment(contain_at);
    pick.run(stop);
    foreach (pick.expiries[i]) if (pick.expiries[i].cycle <= contain_at) pointer = pick.expiries[i].tag;
    begin
      int unsigned ahead = 0;
      int unsigned behind = 0;
      for (int i = NUM_TAGS; i < reads.size(); i++)
      if (reads[i].forwarded_as != null) begin
        if (reads[i].forwarded_as.tag[7:0] > pointer) ahead++;
        else behind++;
      end
      nk_report::info(name, $sformatf(
                      "contained at %0d with the pointer at tag %0d, %0d later reads on tags ahead of it and %0d behind",
                      contain_at,
                      pointer,
                      ahead,
                      behind
                      ));
      if (ahead == 0 || behind == 0) nk_report::error(name, "the containment missed its aim");
    end
    check_expiries(start_cycle, stop, 1);
    env.leave_containment(SIDE_H, SIDE_C);
    env.wait_idle();
  endtask

  // Every tag due on one tick while the host withholds its credits, and later while the
  // chassis keeps H TX busy with writes. Held candidates keep their turn, so the timeout
  // completions still leave in tag order.
  task hold();
    nk_tlp writes[$];
    set_timeout(0);
    take_all();
    env.monitor[SIDE_H].withhold = 1;
    while (env.now() < tick0 + 120) @(posedge env.sys.clk);
    env.monitor[SIDE_H].withhold = 0;
    for (int i = 0; i < 40; i++) begin
      bit [31:0] values[$];
      for (int k = 0; k < 32; k++) values.push_back($urandom);
      writes.push_back(env.make_write(SIDE_C, plan.address(SIDE_C, 0, 64'(i) * 64'h80), values,
                                      env.sw_rid(SIDE_C)));
      env.send(SIDE_C, writes[$]);
    end
    while (env.now() < tick0 + 2 * PRESCALE) @(posedge env.sys.clk);
    build_reference();
    pick.run(tick0 + PRESCALE);
    check_expiries(start_cycle, tick0 + PRESCALE, 0);
    begin
      longint first = -1;
      longint last = -1;
      foreach (reads[i]) begin
        if (reads[i].answer == null) continue;
        if (first < 0 || reads[i].answer.tx_time < first) first = reads[i].answer.tx_time;
        if (reads[i].answer.tx_time > last) last = reads[i].answer.tx_time;
      end
      nk_report::info(name, $sformatf("timeout completions on H TX from %0d to %0d", first, last));
      if (last - first < NUM_TAGS + 100) nk_report::error(name, "the sweep was not held back");
    end
    env.wait_idle();
  endtask

  // Completions at the late boundary of two tags in the middle of the scattered sweep, by
  // their predicted expiry cycles e: one with its first beat on C RX in e - 6, which must
  // complete the read, and one in e - 5, which is late.
  task probe();
    localparam int LATE_WINDOW = 5;
    nk_completer completer = env.completer[SIDE_C];
    nk_tlp target[2];
    nk_tlp answers[2][$];
    longint expires[2];
    int picks[2] = '{100, 120};
    set_timeout(1);
    take_all();
    answer_quarter();
    build_reference();
    pick.run(tick0 + PRESCALE);
    foreach (picks[k]) begin
      nk_pick_event_t e = pick.expiries[picks[k]];
      expires[k] = e.cycle;
      foreach (reads[i])
      if (reads[i].forwarded_as != null && reads[i].forwarded_as.tag[7:0] == e.tag && !ended.exists(reads[i]))
        target[k] = reads[i];
      foreach (completer.requests[i])
      if (completer.requests[i].tag[7:0] == e.tag) completer.answer(completer.requests[i], answers[k]);
      answers[k][0].not_before = expires[k] - LATE_WINDOW - 1 + k;
      env.driver[SIDE_C].send(answers[k][0]);
    end
    ended[target[0]] = expires[0];
    while (env.now() < tick0 + PRESCALE) @(posedge env.sys.clk);
    foreach (picks[k]) begin
      nk_report::info(name, $sformatf(
                      "tag %0d predicted to expire in %0d, completion on C RX at %0d, answered with status %0d",
                      target[k].forwarded_as.tag[7:0],
                      expires[k],
                      answers[k][0].rx_time,
                      (target[k].answer == null) ? -1 : target[k].answer.status
                      ));
      if (answers[k][0].rx_time != answers[k][0].not_before)
        nk_report::error(name, "the completion did not reach the bridge in its chosen cycle");
    end
    if (target[0].answer == null || target[0].answer.status != CPL_SC)
      nk_report::error(name, "the completion six cycles before the expiry did not complete the read");
    if (target[1].answer == null || target[1].answer.status != CPL_CA)
      nk_report::error(name, "the completion five cycles before the expiry was not late");
    // the forwarded completion shares H TX with the timeout completions, so only their order
    // is compared
    build_reference();
    pick.run(tick0 + PRESCALE);
    check_expiries(start_cycle, tick0 + PRESCALE, 0);
    env.wait_idle();
  endtask

  // A global reset in the middle of a sweep, then the scattered sweep again. After the
  // reset the picks start at tag 0 once more.
  task reset_in_sweep();
    set_timeout(1);
    take_all();
    while (env.now() < tick0 + 100) @(posedge env.sys.clk);
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    reads.delete();
    ended.delete();
    env.completer[SIDE_C].requests.delete();
    set_timeout(1);
    take_all();
    answer_quarter();
    while (env.now() < tick0 + PRESCALE) @(posedge env.sys.clk);
    build_reference();
    pick.run(tick0 + PRESCALE);
    check_expiries(start_cycle, tick0 + PRESCALE, 1);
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
      "sweep": begin
        env.phase = "scattered tags due together";
        sweep();
      end
      "contain": begin
        env.phase = "containment in the middle of a sweep";
        contain();
      end
      "probe": begin
        env.phase = "completions at the late boundary within a sweep";
        probe();
      end
      "reset": begin
        env.phase = "a reset in the middle of a sweep";
        reset_in_sweep();
      end
      "hold": begin
        env.phase = "a sweep held back for room";
        hold();
      end
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask
endclass
