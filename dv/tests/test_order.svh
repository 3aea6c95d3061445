// The counterexamples of the ordering model as directed cases at the ports. Each case holds one
// class on the host's TX port where the rule under test matters.

class test_order extends nk_test;
  localparam int unsigned LIMIT = 300;
  localparam int LATE_WINDOW = 5;
  localparam bit [15:0] HOST_RID = 16'h0070;
  localparam bit [15:0] WRITER = 16'h0270;

  nk_window_plan plan;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // Stop the controller's credit returns and use up what the bridge still holds, so that
  // nothing of that class leaves the port until restore_credits().
  task starve(side_e side, nk_cr_type_e kind);
    nk_tx_monitor monitor = env.monitor[side];
    bit [31:0] value;
    bit [31:0] values[$];
    longint held;
    monitor.withhold = 1;
    held = monitor.granted_hdr[kind] - monitor.charged_hdr[kind];
    values.push_back(32'h5AFE_0000);
    for (longint i = 0; i < held; i++) begin
      if (kind == CR_CPL) env.reg_read(side, R_ID, value);
      else
        env.send(other_side(side), env.make_write(
                 other_side(
                     side
                 ),
                 plan.address(
                     other_side(side), 4, 64'(i) * 64'h40
                 ),
                 values,
                 (side == SIDE_H) ? WRITER : HOST_RID
                 ));
    end
    env.cycles(100);
    if (monitor.granted_hdr[kind] != monitor.charged_hdr[kind])
      nk_report::error(name, "could not use up the held credits");
  endtask

  function void restore_credits(side_e side);
    env.monitor[side].withhold = 0;
  endfunction

  task short_timeout();
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, 1);
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, LIMIT);
    env.sync(SIDE_H);
  endtask

  // A host read whose chassis completer stays silent until the test answers it
  task silent_read(int unsigned dwords, bit [63:0] offset, output nk_tlp read,
                   output nk_tlp request, output longint expires);
    env.completer[SIDE_C].fixed_delays.push_back(-1);
    read = env.make_read(SIDE_H, plan.address(SIDE_H, 2, offset), dwords, HOST_RID);
    env.send(SIDE_H, read);
    while (read.forwarded_as == null) @(posedge env.sys.clk);
    request = env.completer[SIDE_C].requests[$];
    expires = env.model.tags[SIDE_C][read.forwarded_as.tag[7:0]].expire_edge;
  endtask

  task wait_until(longint target);
    while (env.now() < target) @(posedge env.sys.clk);
  endtask

  // Case: a partial completion of a host read, then the read's expiry, with the host's
  // completion credits used up. The host gets the partial one, then the CA with the rest.
  task completion_then_expiry();
    nk_tlp  read;
    nk_tlp  request;
    nk_tlp  partial;
    longint expires;
    env.phase = "partial completion, then the expiry";
    short_timeout();
    starve(SIDE_H, CR_CPL);
    silent_read(32, 64'h5000, read, request, expires);
    // 32 of 128 bytes, in the last cycle in which it is not late
    partial = env.completer[SIDE_C].make_cpl(request, request.addr, 32, 128);
    partial.not_before = expires - LATE_WINDOW - 1;
    env.driver[SIDE_C].send(partial);
    wait_until(expires + 40);
    restore_credits(SIDE_H);
    env.wait_idle();
    if (partial.forwarded_as == null || read.answer == null) begin
      nk_report::error(name, "the partial completion or the timeout did not reach the host");
      return;
    end
    if (read.answer.status != CPL_CA || read.answer.byte_count != 96)
      nk_report::error(name, {"read did not end with a CA for 96 bytes: ", read.answer.sprint()});
    if (read.answer.tx_time <= partial.forwarded_as.tx_time)
      nk_report::error(name, "the timeout completion passed the partial completion");
  endtask

  // Case: posted writes toward the host that enter FP up to the expiry's cycle, with the
  // host's posted credits used up. The timeout completion leaves after them.
  task write_then_expiry();
    nk_tlp read;
    nk_tlp request;
    nk_tlp writes[$];
    bit [31:0] values[$];
    longint expires;
    env.phase = "posted writes, then the expiry";
    short_timeout();
    starve(SIDE_H, CR_P);
    silent_read(1, 64'h5100, read, request, expires);
    nk_fill(values, 2, 32'h0DE7_0000);
    // entering FP 2, 1 and 0 cycles before the expiry's cycle
    for (int lead = 2; lead >= 0; lead--) begin
      nk_tlp write = env.make_write(
          SIDE_C, plan.address(SIDE_C, 2, 64'h9000 + 64'(lead) * 64'h40), values, WRITER
      );
      write.not_before = expires - 7 - lead;
      writes.push_back(write);
      env.send(SIDE_C, write);
    end
    wait_until(expires + 40);
    restore_credits(SIDE_H);
    env.wait_idle();
    if (read.answer == null || read.answer.status != CPL_CA) begin
      nk_report::error(name, "the read did not end with a timeout completion");
      return;
    end
    foreach (writes[i]) begin
      if (writes[i].rx_time != writes[i].not_before)
        nk_report::error(name, "a write did not arrive in its chosen cycle");
      if (writes[i].forwarded_as == null || writes[i].forwarded_as.tx_time >= read.answer.tx_time)
        nk_report::error(name, $sformatf(
                         "the timeout completion passed a write that arrived at %0d, expiry %0d",
                         writes[i].rx_time,
                         expires
                         ));
    end
  endtask

  // Case: a five-beat completion whose header is checked in the cycle before its tag would
  // expire. Exactly one answer: the completion when it is good, the CA when it is nullified.
  task busy_at_expiry();
    for (int good = 1; good >= 0; good--) begin
      nk_tlp  read;
      nk_tlp  request;
      nk_tlp  answer;
      longint expires;
      env.phase = good ? "good completion across the expiry" : "nullified completion across the expiry";
      short_timeout();
      silent_read(64, 64'h6000 + 64'(good) * 64'h100, read, request, expires);
      answer = env.completer[SIDE_C].make_cpl(request, request.addr, 256, 256);
      if (!good) repeat (4) void'(answer.payload.pop_back());
      answer.not_before = expires - LATE_WINDOW - 1;
      env.driver[SIDE_C].send(answer);
      env.wait_idle();
      if (read.answer == null) begin
        nk_report::error(name, "read not answered");
        continue;
      end
      if (good && read.answer.status != CPL_SC)
        nk_report::error(name, {"a good completion did not answer the read: ", read.answer.sprint()
                         });
      if (!good && (read.answer.status != CPL_CA || read.answer.byte_count != 256))
        nk_report::error(
            name, {"a nullified completion did not end in a timeout: ", read.answer.sprint()});
    end
  endtask

  // Case: a read split in two, the first part nullified. The second part does not continue
  // the request and is dropped, and the read ends with a CA for all 128 bytes.
  task nullified_first_part();
    nk_tlp  read;
    nk_tlp  request;
    nk_tlp  first;
    nk_tlp  second;
    longint expires;
    env.phase = "split completion with its first part nullified";
    short_timeout();
    silent_read(32, 64'h7000, read, request, expires);
    first = env.completer[SIDE_C].make_cpl(request, request.addr, 64, 128);
    repeat (4) void'(first.payload.pop_back());
    second = env.completer[SIDE_C].make_cpl(request, request.addr + 64, 64, 64);
    env.driver[SIDE_C].send(first);
    env.driver[SIDE_C].send(second);
    env.wait_idle();
    if (second.forwarded_as != null)
      nk_report::error(name, "the second part was forwarded after a nullified first part");
    if (read.answer == null || read.answer.status != CPL_CA || read.answer.byte_count != 128)
      nk_report::error(name, "the read did not end with a CA for 128 bytes");
  endtask

  task tracked_burst(int unsigned count, int unsigned base_region);
    bit [31:0] values[$];
    for (int i = 0; i < count; i++) begin
      nk_fill(values, 4, 32'(i));
      env.send(SIDE_C, env.make_write(
               SIDE_C,
               plan.address(
                   SIDE_C, 1, 64'(base_region + i % 4) * 64'h20_0000 + 64'(i) * 64'h1000
               ),
               values,
               WRITER
               ));
    end
  endtask

  function void check_log_after_data(nk_epoch_log log);
    longint last_data = -1;
    foreach (log.writes[i])
    if (log.writes[i].src.forwarded_as != null && log.writes[i].src.forwarded_as.tx_time > last_data)
      last_data = log.writes[i].src.forwarded_as.tx_time;
    if (!log.seen_crec || !log.seen_msix) begin
      nk_report::error(name, $sformatf("epoch %0d did not complete", log.number));
      return;
    end
    if (log.first_lp_time <= last_data || log.crec_time <= last_data)
      nk_report::error(name, $sformatf(
                       "epoch %0d: log writes from %0d, completion record at %0d, last data at %0d",
                       log.number,
                       log.first_lp_time,
                       log.crec_time,
                       last_data
                       ));
    if (log.msix_time <= log.crec_time)
      nk_report::error(name, $sformatf(
                       "epoch %0d interrupt before its completion record", log.number));
  endfunction

  task wait_drained();
    int unsigned waited;
    while (env.model.trk.draining()) begin
      @(posedge env.sys.clk);
      if (++waited > 50000) nk_report::fatal(name, "epoch never completed");
    end
  endtask

  // Case: chassis writes still held in FP when a cut fires, the host's posted credits used up.
  // Producer index, completion record and interrupt reach the host after the epoch's data.
  // With a doorbell rung while the completion record waits, the epoch interrupt still follows
  // the record.
  task cut_in_flight(bit with_doorbell);
    int unsigned number = env.model.trk.epoch;
    env.phase = with_doorbell ? "doorbell while the completion record waits" :
        "cut with the epoch's writes held";
    starve(SIDE_H, CR_P);
    tracked_burst(24, 8);
    env.cycles(40);
    env.reg_write(SIDE_H, R_CUT, 1);
    if (with_doorbell) begin
      env.cycles(60);
      env.reg_write(SIDE_C, R_DB_RING, 32'h1);
      env.cycles(20);
      env.reg_write(SIDE_C, R_DB_RING, 32'h2);
    end
    env.cycles(200);
    restore_credits(SIDE_H);
    env.wait_idle();
    wait_drained();
    if (with_doorbell) env.reg_write(SIDE_H, R_DB_STATUS, 32'h3);
    env.wait_idle();
    check_log_after_data(env.model.trk.logs[number]);
  endtask

  // Case: nullified completions back to back with one host completion credit. Later ones
  // still flow, and what the controller counts as charged matches what it accepted.
  task nullified_with_one_credit();
    nk_tlp reads[$];
    env.phase = "nullified completions with one credit";
    env.completer[SIDE_C].split = 0;
    for (int i = 0; i < 24; i++) begin
      env.completer[SIDE_C].fault_queue.push_back(FAULT_SHORT);
      reads.push_back(env.make_read(
                      SIDE_H, plan.address(SIDE_H, 2, 64'h8000 + 64'(i) * 64'h80), 16, HOST_RID));
      env.send(SIDE_H, reads[i]);
    end
    env.wait_idle();
    foreach (reads[i])
      if (reads[i].answer == null || reads[i].answer.status != CPL_SC)
        nk_report::error(name, $sformatf("read %0d not answered after the nullified ones", i));
    if (env.monitor[SIDE_H].nullified_count < 24)
      nk_report::error(
          name, $sformatf(
          "%0d completions left nullified, expected 24", env.monitor[SIDE_H].nullified_count));
    if (env.monitor[SIDE_H].charged_hdr[CR_CPL] != env.monitor[SIDE_H].accepted_hdr[CR_CPL])
      nk_report::error(name, $sformatf(
                       "H TX completion headers charged %0d, accepted %0d",
                       env.monitor[SIDE_H].charged_hdr[CR_CPL],
                       env.monitor[SIDE_H].accepted_hdr[CR_CPL]
                       ));
  endtask

  // Case: a host read waits for a tag with all 256 live. Posted writes and completions to
  // the chassis's own reads keep leaving on C TX behind it.
  task tag_wait();
    bit [31:0] values[$];
    bit [31:0] live;
    nk_tlp writes[$];
    nk_tlp reads[$];
    env.phase = "reads wait for a tag";
    env.completer[SIDE_C].latency_min = 6000;
    env.completer[SIDE_C].latency_max = 6000;
    for (int i = 0; i < NUM_TAGS + 4; i++)
      env.send(SIDE_H, env.make_read(
               SIDE_H, plan.address(SIDE_H, 2, 64'(i % 64) * 64'h40), 1, 16'h0080 + 16'(i / 200)));
    env.cycles(1500);
    env.reg_read(SIDE_C, R_NPT_C + N_LIVE, live);
    if (live != NUM_TAGS)
      nk_report::error(name, $sformatf("LIVE reads %0d, expected %0d", live, NUM_TAGS));
    for (int i = 0; i < 16; i++) begin
      nk_fill(values, 8, 32'(i));
      writes.push_back(env.make_write(
                       SIDE_H, plan.address(SIDE_H, 4, 64'(i) * 64'h100), values, HOST_RID));
      env.send(SIDE_H, writes[i]);
      reads.push_back(env.make_read(SIDE_C, plan.address(SIDE_C, 2, 64'(i) * 64'h100), 8, WRITER));
      env.send(SIDE_C, reads[i]);
    end
    env.cycles(600);
    foreach (writes[i])
      if (writes[i].forwarded_as == null)
        nk_report::error(name, "a posted write waited behind reads that wait for a tag");
    foreach (reads[i])
      if (reads[i].answer == null)
        nk_report::error(name, "a completion to C waited behind reads that wait for a tag");
    env.wait_idle();
  endtask

  virtual task run();
    string part;
    plan = new();
    if (!$value$plusargs("PART=%s", part)) part = "";
    if (part == "nullified_credit") begin
      env.monitor[SIDE_H].init_hdr[CR_CPL] = 1;
      env.monitor[SIDE_H].delay_max = 8;
    end else begin
      env.monitor[SIDE_H].init_hdr[CR_CPL] = 4;
      env.monitor[SIDE_H].init_hdr[CR_P]   = 4;
    end
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    case (part)
      "cpl_expiry": completion_then_expiry();
      "posted_expiry": write_then_expiry();
      "busy_expiry": busy_at_expiry();
      "nullified_split": nullified_first_part();
      "cut_in_flight": cut_in_flight(0);
      "msix_stalled": cut_in_flight(1);
      "nullified_credit": nullified_with_one_credit();
      "tag_wait": tag_wait();
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask
endclass
