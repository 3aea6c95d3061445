// Non-posted traffic: random split reads, every tag live, faulty completions and
// completions with an error status

class test_np extends nk_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  task setup(nk_window_plan plan);
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
  endtask

  // random reads with split completions that come back out of order across tags
  task random_reads(nk_window_plan plan);
    nk_traffic traffic = new(env, plan);
    for (int side = 0; side < 2; side++) begin
      env.completer[side].latency_min = 20;
      env.completer[side].latency_max = 500;
      env.completer[side].split = 1;
    end
    traffic.desc.read_percent = 80;
    traffic.desc.max_dwords = 128;
    env.completer[SIDE_C].rcb = 64;
    env.completer[SIDE_H].rcb = 128;
    env.phase = "random split reads";
    traffic.run(500, 48);
    env.wait_idle();
  endtask

  // Every tag toward the chassis live with more reads waiting; posted writes must pass them.
  task all_tags(nk_window_plan plan);
    bit [31:0] values[$];
    bit [31:0] live;
    nk_tlp writes[$];
    env.phase = "every tag live";
    env.completer[SIDE_C].latency_min = 5000;
    env.completer[SIDE_C].latency_max = 5000;
    for (int i = 0; i < NUM_TAGS + 8; i++)
      env.send(SIDE_H, env.make_read(
               SIDE_H, plan.address(SIDE_H, 2, 64'(i % 64) * 64'h40), 1, 16'h0080 + 16'(i / 200)));
    env.cycles(1500);
    env.reg_read(SIDE_C, R_NPT_C + N_LIVE, live);
    if (live != NUM_TAGS)
      nk_report::error(name, $sformatf("LIVE reads %0d, expected %0d", live, NUM_TAGS));
    for (int i = 0; i < 16; i++) begin
      nk_fill(values, 8, 32'(i));
      writes.push_back(env.make_write(
                       SIDE_H, plan.address(SIDE_H, 4, 64'(i) * 64'h100), values, 16'h0090));
      env.send(SIDE_H, writes[i]);
    end
    env.cycles(300);
    foreach (writes[i])
      if (writes[i].forwarded_as == null)
        nk_report::error(name, "posted write held behind reads that wait for a tag");
    env.wait_idle();
    env.completer[SIDE_C].latency_min = 20;
    env.completer[SIDE_C].latency_max = 60;
  endtask

  // One read per fault; the faulty completion comes first and the good ones follow.
  task faults(nk_window_plan plan);
    nk_fault_e kinds[$] = '{
        FAULT_BYTE_COUNT,
        FAULT_LOWER_ADDR,
        FAULT_REQ_ID,
        FAULT_SHORT,
        FAULT_LONG,
        FAULT_UR,
        FAULT_CA,
        FAULT_POISON
    };
    env.phase = "faulty completions";
    for (int round = 0; round < 2; round++) begin
      foreach (kinds[k]) begin
        for (int side = 0; side < 2; side++) begin
          side_e requester = side_e'(side);
          side_e completer = other_side(requester);
          nk_tlp read;
          bit [63:0] addr = plan.address(requester, 2, 64'h1000 + 64'(k) * 64'h200 + 64'h24);
          env.completer[completer].split = round;
          env.completer[completer].fault_queue.push_back(kinds[k]);
          read = env.make_read(requester, addr, (round == 0) ? 16 : 100,
                               (requester == SIDE_H) ? 16'h00A0 : 16'h02A0);
          read.first_be = 4'hE;
          env.send(requester, read);
          env.wait_idle();
          if (!read.answered) nk_report::error(name, {"read not answered: ", read.sprint()});
        end
      end
    end
  endtask

  virtual task run();
    nk_window_plan plan = new();
    string part;
    if (!$value$plusargs("PART=%s", part)) part = "all";
    setup(plan);
    if (part == "all" || part == "random") random_reads(plan);
    if (part == "all" || part == "tags") all_tags(plan);
    if (part == "all" || part == "faults") faults(plan);
  endtask
endclass

// Completions near their tag's timeout. With a prescaler of 1 the timeout is exact, and a
// completion whose first beat is on the RX pins in cycle t is late when the expiry is applied
// in or before cycle t + 5.
class test_np_timeout extends nk_test;
  localparam int unsigned LIMIT = 200;
  localparam int LATE_WINDOW = 5;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // the model's expiry edge of a read that has been seen on C TX
  function longint expiry(nk_tlp read);
    return env.model.tags[SIDE_C][read.forwarded_as.tag[7:0]].expire_edge;
  endfunction

  // The age starts with the request's first beat on TX, so with one tick a cycle the expiry
  // lands LIMIT + 2 cycles after that beat.
  task boundary(nk_window_plan plan);
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, 1);
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, LIMIT);
    env.sync(SIDE_H);
    for (int offset = -3; offset <= 3; offset++) begin
      nk_tlp read;
      nk_tlp answers[$];
      longint expires;
      bit late;
      env.phase = $sformatf("completion %0d cycles from the first late cycle", offset);
      env.completer[SIDE_C].fixed_delays.push_back(-1);
      read = env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'h2000), 4, 16'h00B0);
      env.send(SIDE_H, read);
      while (read.forwarded_as == null) @(posedge env.sys.clk);
      expires = expiry(read);
      if (expires != read.forwarded_as.tx_time + LIMIT + 2)
        nk_report::error(
            name, $sformatf(
            "model expiry at %0d for a request on TX at %0d", expires, read.forwarded_as.tx_time));

      // offset 0 is the first cycle in which the completion is late
      env.completer[SIDE_C].answer(env.completer[SIDE_C].requests[$], answers);
      answers[0].not_before = expires - LATE_WINDOW + offset;
      env.driver[SIDE_C].send(answers[0]);
      late = offset >= 0;
      env.wait_idle();

      if (answers[0].rx_time != answers[0].not_before)
        nk_report::error(name, "the completion did not reach the bridge in its chosen cycle");
      if (!read.answered || read.answer == null) begin
        nk_report::error(name, "read not answered");
        continue;
      end
      nk_report::info(name, $sformatf(
                      "offset %0d: answered with status %0d", offset, read.answer.status));
      if (late && read.answer.status != CPL_CA)
        nk_report::error(name, $sformatf(
                         "completion %0d cycles past the boundary completed the read", offset));
      if (!late && read.answer.status != CPL_SC)
        nk_report::error(
            name, $sformatf(
            "completion %0d cycles before the boundary did not complete the read", -offset));
    end
  endtask

  // Design review case DR3: every tag live and a read waiting when one tag expires, and its
  // completion one cycle after the timeout. The waiting read must not take the tag and the
  // completion must not answer it.
  task waiting_read(nk_window_plan plan);
    nk_tlp first;
    nk_tlp reads[$];
    longint late_edge;
    env.phase = "tag expires with a read waiting";
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, 4);
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, LIMIT);
    env.sync(SIDE_H);
    env.completer[SIDE_C].fixed_delays.push_back(-1);
    first = env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'h3000), 2, 16'h00C0);
    env.send(SIDE_H, first);
    while (first.forwarded_as == null) @(posedge env.sys.clk);
    late_edge = expiry(first) - LATE_WINDOW + 1;
    env.cycles(40);
    // the other 255 tags, then reads that wait
    for (int i = 0; i < NUM_TAGS + 3; i++) begin
      nk_tlp read = env.make_read(
          SIDE_H,
          plan.address(
              SIDE_H, 2, 64'h4000 + 64'(i % 32) * 64'h40
          ),
          1,
          16'h00C1 + 16'(i / 200)
      );
      reads.push_back(read);
      if (i < NUM_TAGS - 1) env.completer[SIDE_C].fixed_delays.push_back(-1);
      env.send(SIDE_H, read);
    end
    env.cycles(400);
    // answer the first read one cycle too late, then the rest
    begin
      nk_tlp answers[$];
      env.completer[SIDE_C].answer(env.completer[SIDE_C].requests[0], answers);
      answers[0].not_before = late_edge;
      env.driver[SIDE_C].send(answers[0]);
      for (int i = 1; i < env.completer[SIDE_C].requests.size(); i++) begin
        nk_tlp more[$];
        env.completer[SIDE_C].answer(env.completer[SIDE_C].requests[i], more);
        foreach (more[k]) begin
          more[k].not_before = late_edge + 10;
          env.driver[SIDE_C].send(more[k]);
        end
      end
    end
    env.wait_idle();
    if (answers_missing(reads) != 0) nk_report::error(name, "reads left unanswered");
    if (first.answer == null || first.answer.status != CPL_CA)
      nk_report::error(name, "the expired read did not end with a timeout completion");
  endtask

  function int unsigned answers_missing(nk_tlp reads[$]);
    int unsigned missing;
    foreach (reads[i]) if (!reads[i].answered) missing++;
    return missing;
  endfunction

  virtual task run();
    nk_window_plan plan = new();
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    boundary(plan);
    env.completer[SIDE_C].requests.delete();
    waiting_read(plan);
  endtask
endclass
