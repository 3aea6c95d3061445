// Round-robin expiry: tag 255 due while lower tags keep coming due must still expire within
// one sweep over the tracker tags

class test_expiry_fair extends nk_test;
  localparam int unsigned LIMIT = 40;
  localparam int unsigned USED_ONCE = 128;
  localparam int unsigned STREAM = 900;
  localparam int unsigned HIGH_TAG = NUM_TAGS - 1;
  // Timeout requests of expiries applied before the high tag was due may still be on their
  // way to H TX: three in the tracker's queue, the rest in the local request unit and LC.
  localparam int unsigned IN_FLIGHT = 8;
  localparam bit [15:0] REQUESTER = 16'h00E0;
  nk_window_plan plan;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function nk_tlp next_read(int unsigned index);
    return env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'(index % 64) * 64'h40), 1,
                         REQUESTER + 16'(index / 200));
  endfunction

  virtual task run();
    nk_tlp stream[$];
    nk_tlp high;
    longint due;
    int unsigned ahead;

    plan = new();
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);

    // Tags 0 to 127 are used and freed, so the stream takes 128 to 255 first, then the low
    // tags, then the tags that come back from quarantine.
    env.phase = "tags 0 to 127 used once";
    for (int i = 0; i < USED_ONCE; i++) begin
      env.completer[SIDE_C].fixed_delays.push_back(10);
      env.send(SIDE_H, next_read(i));
    end
    env.wait_idle();

    env.phase = "a stream of reads that all time out";
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, 1);
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, LIMIT);
    env.sync(SIDE_H);
    for (int i = 0; i < STREAM; i++) begin
      nk_tlp read = next_read(USED_ONCE + i);
      env.completer[SIDE_C].fixed_delays.push_back(-1);
      stream.push_back(read);
      env.send(SIDE_H, read);
    end
    env.wait_idle();

    foreach (stream[i]) begin
      if (stream[i].forwarded_as != null && stream[i].forwarded_as.tag == HIGH_TAG) begin
        high = stream[i];
        break;
      end
    end
    if (high == null) begin
      nk_report::error(name, $sformatf("no read of the stream carried tag %0d", HIGH_TAG));
      return;
    end
    if (high.answer == null || high.answer.status != CPL_CA) begin
      nk_report::error(name, {"the read on the high tag got no timeout completion: ",
                              high.sprint()});
      return;
    end

    // Due from the cycle before a lone tag's expiry. From then on every other tag expires
    // at most once before it.
    due = env.model.limit_edge(SIDE_C, high.forwarded_as.tx_time) - 1;
    foreach (stream[i]) begin
      if (stream[i] == high || stream[i].answer == null) continue;
      if (stream[i].answer.tx_time > due && stream[i].answer.tx_time < high.answer.tx_time)
        ahead++;
    end
    nk_report::info(name, $sformatf(
                    "tag %0d due at %0d, timeout completion on H TX at %0d, %0d others before it",
                    HIGH_TAG,
                    due,
                    high.answer.tx_time,
                    ahead
                    ));
    if (ahead > NUM_TAGS - 1 + IN_FLIGHT)
      nk_report::error(name, $sformatf(
                       "%0d timeout completions left between tag %0d coming due and its own, more than one sweep (%0d)",
                       ahead,
                       HIGH_TAG,
                       NUM_TAGS - 1 + IN_FLIGHT
                       ));
  endtask
endclass
