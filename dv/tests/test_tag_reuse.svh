// Tags handed out again as soon as the bridge may: every tag toward the chassis live with
// reads waiting, and tags freed by long completions, by timeouts and by containment

class test_tag_reuse extends nk_test;
  localparam int unsigned WAITING = 16;
  localparam bit [15:0] REQUESTER = 16'h00D0;
  localparam int unsigned WAIT_LIMIT = 20000;
  nk_window_plan plan;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // Reads toward the chassis. A delay below zero holds the completion back for the test to
  // send, any other is the completer's fixed delay.
  task send_reads(int unsigned count, int unsigned dwords, int delays[$], ref nk_tlp reads[$]);
    for (int i = 0; i < count; i++) begin
      nk_tlp read = env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'(i % 32) * 64'h200), dwords,
                                  REQUESTER + 16'(reads.size() / 200));
      env.completer[SIDE_C].fixed_delays.push_back(delays[i%delays.size()]);
      reads.push_back(read);
      env.send(SIDE_H, read);
    end
  endtask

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

  task check_live(int unsigned expected);
    bit [31:0] live;
    env.reg_read(SIDE_C, R_NPT_C + N_LIVE, live);
    if (live != expected)
      nk_report::error(name, $sformatf("LIVE reads %0d, expected %0d", live, expected));
  endtask

  function void check_answers(nk_tlp reads[$], bit [2:0] status, string what);
    int unsigned wrong;
    foreach (reads[i]) if (!reads[i].answered || reads[i].answer == null ||
                           reads[i].answer.status != status) wrong++;
    if (wrong != 0)
      nk_report::error(name, $sformatf("%0d of %0d reads not answered with %s", wrong,
                                       reads.size(), what));
  endfunction

  // Reads of 512 bytes with a 512-byte max payload, so that most completions take nine
  // beats. The held reads are answered back to back as they reach the chassis, and each
  // completion that ends one hands its tag to a waiting read.
  task long_completions();
    nk_completer completer = env.completer[SIDE_C];
    nk_tlp reads[$];
    int delays[$] = '{-1};
    env.phase = "tags freed by nine-beat completions";
    for (int side = 0; side < 2; side++) begin
      nk_cfg_t cfg = env.cfg[side];
      cfg.max_payload = 3'd2;
      env.set_cfg(side_e'(side), cfg);
    end
    completer.requests.delete();
    send_reads(NUM_TAGS + WAITING, 128, delays, reads);
    wait_requests(NUM_TAGS);
    env.cycles(200);
    check_live(NUM_TAGS);
    for (int i = 0; i < NUM_TAGS + WAITING; i++) begin
      nk_tlp answers[$];
      wait_requests(i + 1);
      completer.split = (i % 3) == 2;
      completer.answer(completer.requests[i], answers);
      foreach (answers[k]) env.driver[SIDE_C].send(answers[k]);
    end
    env.wait_idle();
    check_answers(reads, CPL_SC, "data");
  endtask

  // No read is answered. Reads leave every other cycle, no faster than the timeouts can be
  // answered, so each expiry comes close to its lone-tag cycle. The waiting reads take the
  // tags as their quarantines end.
  task timeouts();
    nk_tlp reads[$];
    int delays[$] = '{-1};
    env.phase = "tags freed by timeouts";
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, 4);
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, 200);
    env.sync(SIDE_H);
    env.driver[SIDE_H].gap_min = 1;
    env.driver[SIDE_H].gap_max = 1;
    send_reads(NUM_TAGS + 4 * WAITING, 1, delays, reads);
    env.wait_idle();
    check_answers(reads, CPL_CA, "a timeout");
  endtask

  // The chassis contained with every tag live: the tags are retired and quarantined, and
  // the reads sent after the exit wait for the quarantine to end.
  task containment();
    nk_tlp reads[$];
    nk_tlp later[$];
    int delays[$] = '{-1};
    env.phase = "tags freed by containment";
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, 1);
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, 250);
    env.sync(SIDE_H);
    send_reads(NUM_TAGS, 1, delays, reads);
    wait_requests(NUM_TAGS);
    env.reg_write(SIDE_H, R_ERR_CONTAIN, 32'h2);
    env.sync(SIDE_H);
    env.leave_containment(SIDE_H, SIDE_C);
    env.phase = "reads after the containment exit";
    delays[0] = 40;
    send_reads(2 * WAITING, 1, delays, later);
    env.wait_idle();
    check_answers(reads, CPL_CA, "a timeout");
    check_answers(later, CPL_SC, "data");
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
      "release": long_completions();
      "timeout": timeouts();
      "contain": containment();
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask
endclass
