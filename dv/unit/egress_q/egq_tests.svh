// Directed and random tests of the egress queue testbench, included in tb

function automatic void give_all(int unsigned hdr, int unsigned data);
  for (int t = 0; t < 3; t++) give(t, hdr, data);
endfunction

// the second may still be waiting
task automatic expect_before(egq_tlp first, egq_tlp second);
  if (!first_sop_cycle.exists(first.id))
    nk_report::error("tb", $sformatf("%h has not reached TX", first.id));
  else if (first_sop_cycle.exists(
          second.id
      ) && first_sop_cycle[first.id] >= first_sop_cycle[second.id])
    nk_report::error("tb", $sformatf("%h was expected on TX before %h", first.id, second.id));
endtask

task automatic expect_none_sent(string why, int unsigned baseline = 0);
  if (seen_count != baseline || current != null)
    nk_report::error("tb", $sformatf("a TLP left while %s", why));
endtask

// an idle port with credit: queue input to TX pins in exactly three cycles
task automatic test_latency();
  egq_tlp fp1;
  egq_tlp fp7;
  egq_tlp fc1;
  egq_tlp fc5;
  egq_tlp np1;
  egq_tlp lc1;
  egq_tlp lp1;
  int unsigned worst;
  give_all(200, 4000);
  wait_cycles(10);
  fp1 = new_tlp(K_FP, 4);
  send(fp1);
  wait_sent();
  fp7 = new_tlp(K_FP, 100);
  send(fp7);
  wait_sent();
  fc1 = new_tlp(K_FC, 1);
  send(fc1);
  wait_sent();
  fc5 = new_tlp(K_FC, 70);
  send(fc5);
  wait_sent();
  np1 = new_tlp(K_NP, 0);
  send(np1);
  wait_sent();
  lc1 = new_tlp(K_LC, 2);
  send(lc1);
  wait_sent();
  lp1 = new_tlp(K_LP, 1);
  send(lp1);
  wait_sent();
  check_tx_pins(fp1, LATENCY_BUDGET);
  check_tx_pins(fp7, LATENCY_BUDGET);
  check_tx_pins(fc1, LATENCY_BUDGET);
  check_tx_pins(fc5, LATENCY_BUDGET);
  check_tx_pins(np1, LATENCY_BUDGET);
  check_tx_pins(lc1, LATENCY_BUDGET);
  check_tx_pins(lp1, LATENCY_BUDGET);
  worst = 0;
  foreach (expected[id]) begin
    if (first_sop_cycle.exists(id) && first_sop_cycle[id] - expected[id].write_cycle > worst)
      worst = first_sop_cycle[id] - expected[id].write_cycle;
  end
  $display("TARGET egq_input_to_tx_pins_cycles %0d %0d %s", worst, LATENCY_BUDGET,
           worst <= LATENCY_BUDGET ? "PASS" : "MISS");
endtask

// TLPs leave while their later beats still arrive, and a TLP that waited for credit leaves
// from the RAM without gaps while its tail is still coming in
task automatic test_cut_through();
  egq_tlp first[$];
  egq_tlp late;
  give(0, 50, 2000);
  give(1, 50, 0);
  wait_cycles(10);
  first.push_back(new_tlp(K_FP, 70));
  first.push_back(new_tlp(K_FP, 140));
  first.push_back(new_tlp(K_FP, 20));
  first.push_back(new_tlp(K_FP, 3));
  foreach (first[i]) send(first[i]);
  wait_sent();
  foreach (first[i]) check_tx_pins(first[i], LATENCY_BUDGET);

  late = new_tlp(K_FC, 300);
  send(late);
  while (late.write_cycle == 0) @(posedge clk);
  wait_cycles(6);
  give(2, 4, 200);
  wait_sent();
  if (!first_sop_cycle.exists(
          late.id
      ) || first_sop_cycle[late.id] < late.write_cycle + 8 ||
          first_sop_cycle[late.id] > late.write_cycle + 12)
    nk_report::error("tb", "completion did not start within a few cycles of its credit");
endtask

// reads and completions wait for older posted writes; younger posted writes pass them
task automatic test_stamps();
  egq_tlp fp_a;
  egq_tlp np_a;
  egq_tlp fc_a;
  egq_tlp lc_a;
  egq_tlp lp_a;
  egq_tlp fp_b;
  egq_tlp np_b;
  egq_tlp fp_c;
  egq_tlp fc_b;
  egq_tlp fp_d;
  egq_tlp lc_b;
  egq_tlp fp_e;
  give(1, 20, 0);
  give(2, 20, 100);
  wait_cycles(10);

  // no posted credit: everything stamped behind the posted write waits
  fp_a = new_tlp(K_FP, 40);
  send(fp_a);
  wait_cycles(2);
  lp_a = new_tlp(K_LP, 1);
  send(lp_a);
  wait_cycles(3);
  np_a = new_tlp(K_NP, 0);
  fc_a = new_tlp(K_FC, 8);
  lc_a = new_tlp(K_LC, 1);
  send(np_a);
  send(fc_a);
  send(lc_a);
  fp_b = new_tlp(K_FP, 2);
  send(fp_b);
  wait_cycles(40);
  expect_none_sent("the oldest posted write had no credit");
  give(0, 20, 200);
  wait_sent();
  expect_before(fp_a, np_a);
  expect_before(fp_a, fc_a);
  expect_before(fp_a, lc_a);
  expect_before(fp_a, lp_a);
  expect_before(lp_a, lc_a);

  // a read without a tag and a completion without credit are passed by younger writes
  vtag.avail <= 1'b0;
  np_b = new_tlp(K_NP, 0);
  send(np_b);
  wait_cycles(3);
  fp_c = new_tlp(K_FP, 16);
  send(fp_c);
  wait_cycles(20);
  expect_before(fp_c, np_b);
  fc_b = new_tlp(K_FC, 4);
  lc_b = new_tlp(K_LC, 2);
  send(fc_b);
  send(lc_b);
  wait_cycles(20);
  // completions do not wait for the read
  expect_before(fc_b, np_b);
  expect_before(fc_b, lc_b);

  // completions blocked by credit are passed by posted writes
  while (avail_hdr[2] > 0) begin
    egq_tlp filler;
    filler = new_tlp(K_LC, 0);
    send(filler);
    wait_cycles(4);
  end
  fc_b = new_tlp(K_FC, 4);
  send(fc_b);
  wait_cycles(3);
  fp_d = new_tlp(K_FP, 8);
  fp_e = new_tlp(K_FP, 1);
  send(fp_d);
  send(fp_e);
  wait_cycles(20);
  expect_before(fp_d, fc_b);
  expect_before(fp_e, fc_b);
  vtag.avail <= 1'b1;
  give(2, 10, 100);
  wait_sent();
endtask

// a head without enough credit is skipped and never holds the port
task automatic test_credit_skip();
  egq_tlp big_fc;
  egq_tlp big_fp;
  egq_tlp others [$];
  give(0, 30, 20);
  give(1, 30, 0);
  give(2, 5, 2);
  wait_cycles(10);
  big_fc = new_tlp(K_FC, 32);
  send(big_fc);
  wait_cycles(2);
  for (int i = 0; i < 3; i++) others.push_back(new_tlp(K_FP, 8));
  for (int i = 0; i < 3; i++) others.push_back(new_tlp(K_NP, 0));
  foreach (others[i]) send(others[i]);
  wait_cycles(30);
  foreach (others[i]) expect_before(others[i], big_fc);

  // a posted write needing more data credits than there are lets older reads by, which
  // were waiting for tags
  vtag.avail <= 1'b0;
  others.delete();
  for (int i = 0; i < 3; i++) others.push_back(new_tlp(K_NP, 0));
  foreach (others[i]) send(others[i]);
  wait_cycles(6);
  big_fp = new_tlp(K_FP, 200);
  send(big_fp);
  wait_cycles(6);
  vtag.avail <= 1'b1;
  wait_cycles(30);
  foreach (others[i]) expect_before(others[i], big_fp);
  if (first_sop_cycle.exists(big_fp.id)) nk_report::error("tb", "posted write overdrew");
  give(0, 0, 100);
  give(2, 0, 8);
  wait_sent();
endtask

// bad entries leave with nullify on their last beat, and their credits come back
task automatic test_nullify();
  egq_tlp tlps[$];
  return_credits = 1'b0;
  give(0, 1, 10);
  give(2, 1, 10);
  wait_cycles(10);
  tlps.push_back(new_tlp(K_FP, 40, 1'b1));
  tlps.push_back(new_tlp(K_FP, 40));
  tlps.push_back(new_tlp(K_FC, 40, 1'b1));
  tlps.push_back(new_tlp(K_FC, 40));
  foreach (tlps[i]) send(tlps[i]);
  wait_sent();

  // a one-beat nullified TLP, and a long one cut through
  give(0, 1, 4);
  wait_cycles(6);
  tlps.delete();
  tlps.push_back(new_tlp(K_FP, 3, 1'b1));
  tlps.push_back(new_tlp(K_FP, 12, 1'b1));
  tlps.push_back(new_tlp(K_FP, 12));
  foreach (tlps[i]) send(tlps[i]);
  wait_sent();
  give(0, 1, 80);
  wait_cycles(6);
  tlps.delete();
  tlps.push_back(new_tlp(K_FP, 300, 1'b1));
  tlps.push_back(new_tlp(K_FP, 300));
  foreach (tlps[i]) send(tlps[i]);
  wait_sent();
  if (avail_hdr[0] != 0 || avail_data[0] != 6)
    nk_report::error("tb", $sformatf(
                     "posted credits left %0d/%0d, expected 0/6", avail_hdr[0], avail_data[0]));
endtask

// a TLP longer than its Length is closed and nullified at the last beat the Length allows;
// a shorter one is carried as it is, nullified at its own last beat
task automatic test_length_mismatch();
  egq_tlp tlps[$];

  // with posted credit withheld, 20 overlong writes of 9 beats each would overfill FP
  give(1, 100, 0);
  give(2, 100, 3000);
  wait_cycles(10);
  for (int i = 0; i < 20; i++) begin
    egq_tlp tlp;
    tlp = new_tlp(K_FP, 12 + 16 * 8);
    tlp.payload_dw = 1 + i % 12;
    while (tlp.beats.size() > 1) begin
      tlp.extra_beats.push_front(tlp.beats.pop_back());
      void'(tlp.dw_counts.pop_back());
    end
    tlp.bad = 1'b1;
    send(tlp);
  end
  wait_cycles(250);
  expect_none_sent("posted credit was withheld");
  give(0, 100, 3000);
  wait_sent();

  // sent with 20 beats, of which the Length allows 1, 2, 5 or 9
  for (int i = 0; i < 4; i++) begin
    egq_tlp tlp;
    kind_e kind;
    int unsigned keep;
    kind = (i % 2) ? K_FC : K_FP;
    tlp = new_tlp(kind, 12 + 16 * 19);
    keep = (i == 0) ? 1 : (i == 1) ? 2 : (i == 2) ? 5 : 9;
    tlp.payload_dw = (keep == 1) ? 8 : 12 + 16 * (keep - 1) - 3;
    while (tlp.beats.size() > keep) begin
      tlp.extra_beats.push_front(tlp.beats.pop_back());
      void'(tlp.dw_counts.pop_back());
    end
    tlp.bad = 1'b1;
    tlps.push_back(tlp);
  end

  // shorter than the Length: carried as it is
  for (int i = 0; i < 2; i++) begin
    egq_tlp tlp;
    tlp = new_tlp(i ? K_FC : K_FP, 200, 1'b1);
    while (tlp.beats.size() > 3) begin
      void'(tlp.beats.pop_back());
      void'(tlp.dw_counts.pop_back());
    end
    tlps.push_back(tlp);
  end
  foreach (tlps[i]) send(tlps[i]);
  wait_sent();
endtask

// one-beat TLPs back to back leave one per cycle
task automatic test_back_to_back();
  egq_tlp burst[$];
  give_all(200, 3000);
  wait_cycles(10);
  for (int i = 0; i < 16; i++) burst.push_back(new_tlp(K_FP, 1 + i % 12));
  foreach (burst[i]) send(burst[i]);
  wait_sent();
  for (int i = 1; i < burst.size(); i++) begin
    if (first_sop_cycle[burst[i].id] != first_sop_cycle[burst[i-1].id] + 1)
      nk_report::error("tb", $sformatf(
                       "%h did not follow %h in the next cycle", burst[i].id, burst[i-1].id));
  end
  foreach (burst[i]) check_tx_pins(burst[i], LATENCY_BUDGET);

  for (kind_e kind = K_LP; kind <= K_LC; kind = kind_e'(int'(kind) + 1)) begin
    burst.delete();
    for (int i = 0; i < 4; i++) burst.push_back(new_tlp(kind, 1));
    foreach (burst[i]) send(burst[i]);
    wait_sent();
    if (kind == K_LP) continue;
    for (int i = 1; i < burst.size(); i++) begin
      if (first_sop_cycle[burst[i].id] != first_sop_cycle[burst[i-1].id] + 1)
        nk_report::error("tb", $sformatf(
                         "%h did not follow %h in the next cycle", burst[i].id, burst[i-1].id));
    end
  end

  // one-beat writes and local completions interleaved, one TLP every cycle
  burst.delete();
  for (int i = 0; i < 8; i++) burst.push_back(new_tlp(i % 2 ? K_LC : K_FP, 2));
  foreach (burst[i]) send(burst[i]);
  wait_sent();
  begin
    int unsigned first;
    int unsigned last;
    first = '1;
    last  = 0;
    foreach (burst[i]) begin
      if (first_sop_cycle[burst[i].id] < first) first = first_sop_cycle[burst[i].id];
      if (first_sop_cycle[burst[i].id] > last) last = first_sop_cycle[burst[i].id];
    end
    if (last - first != burst.size() - 1)
      nk_report::error("tb", $sformatf("8 one-beat TLPs took %0d cycles on TX", last - first + 1));
  end
endtask

// log TLPs and messages merge at TLP boundaries in arrival order
task automatic test_lp_merge();
  egq_tlp log_a;
  egq_tlp msg_a;
  egq_tlp msg_b;
  egq_tlp log_b;
  egq_tlp fp_a;
  egq_tlp lp_after;
  give_all(100, 2000);
  wait_cycles(10);
  log_gap_percent = 60;

  // a message arriving inside a log TLP queues behind it
  log_a = new_tlp(K_LP, 120);
  log_box.put(log_a);
  while (log_open != log_a) @(posedge clk);
  msg_a = new_tlp(K_LP, 1);
  msg_box.put(msg_a);
  wait_sent();
  expect_before(log_a, msg_a);
  if (first_sop_cycle[log_a.id] <= log_a.complete_cycle)
    nk_report::error("tb", "log TLP left before its last beat was in");

  // at a boundary a waiting message goes first
  msg_b = new_tlp(K_LP, 1);
  log_b = new_tlp(K_LP, 30);
  msg_box.put(msg_b);
  log_box.put(log_b);
  wait_sent();
  expect_before(msg_b, log_b);

  // an LP write waits for an older forwarded posted write
  log_gap_percent = 0;
  fp_a = new_tlp(K_FP, 200);
  send(fp_a);
  wait_cycles(1);
  lp_after = new_tlp(K_LP, 1);
  msg_box.put(lp_after);
  wait_sent();
  expect_before(fp_a, lp_after);
endtask

// H TX: records and messages share LP. Six multi-beat records wait on lp_log while twelve
// messages are offered on lp_msg in every cycle, so both wait at every TLP boundary until the
// records run out. The kinds taken at the two ports must alternate there, a message first, and
// the rest of the messages follow.
task automatic test_lp_alternate();
  egq_tlp records[$];
  egq_tlp messages[$];
  string taken;
  string expected;
  bit watching;
  bit message_turn;
  int unsigned records_left;
  int unsigned messages_left;
  if (side != 0) nk_report::fatal("tb", "lp_alternate needs LP in RAM (H TX)");
  give_all(100, 2000);
  wait_cycles(10);
  log_gap_percent = 0;

  for (int i = 0; i < 6; i++) records.push_back(new_tlp(K_LP, 40 + 16 * i));
  for (int i = 0; i < 12; i++) messages.push_back(new_tlp(K_LP, 1));

  watching = 1'b1;
  fork
    while (watching) begin
      @(posedge clk);
      if (vmsg.valid[0] && vmsg.ready) taken = {taken, "m"};
      if (vlog.valid[0] && vlog.ready && vlog.sop[0]) taken = {taken, "r"};
    end
  join_none
  foreach (records[i]) log_box.put(records[i]);
  foreach (messages[i]) msg_box.put(messages[i]);
  wait_sent();
  watching = 1'b0;

  // reference: while both kinds wait they take turns, starting with a message
  message_turn = 1'b1;
  records_left = records.size();
  messages_left = messages.size();
  while (records_left + messages_left > 0) begin
    bit both;
    both = records_left > 0 && messages_left > 0;
    if (messages_left > 0 && (records_left == 0 || message_turn)) begin
      expected = {expected, "m"};
      messages_left--;
    end else begin
      expected = {expected, "r"};
      records_left--;
    end
    if (both) message_turn = !message_turn;
  end
  $display("lp_alternate: taken %s, expected %s", taken, expected);
  if (taken != expected)
    nk_report::error("tb", $sformatf("LP took %s, expected %s", taken, expected));

  // no two messages in a row while a record still waits
  records_left = records.size();
  foreach (taken[i]) begin
    if (taken[i] == "r") records_left--;
    if (i > 0 && taken[i] == "m" && taken[i-1] == "m" && records_left > 0)
      nk_report::error("tb", $sformatf("two messages in a row at take %0d with a record waiting",
                                       i));
  end
endtask

// one beat of a log TLP written on lp_log by the test itself, while the log driver is idle
task automatic write_log_beat(egq_tlp tlp, int unsigned k);
  @(negedge clk);
  vlog.valid <= 1'b1;
  vlog.sop <= (k == 0);
  vlog.eop <= (k == tlp.beats.size() - 1);
  vlog.data <= tlp.beats[k];
  vlog.dw_count <= tlp.dw_counts[k];
  vlog.payload_dw <= 11'(tlp.payload_dw);
  vlog.bad <= 1'b0;
  vlog.tracked <= 1'b0;
  @(posedge clk);
  while (!vlog.ready) @(posedge clk);
  @(negedge clk);
  vlog.valid <= 1'b0;
  vlog.sop   <= 1'b0;
  vlog.eop   <= 1'b0;
endtask

// H TX: three messages waiting for posted credit fill LP's output buffer, so every beat of
// the log TLP behind them goes through the RAM. Credit comes, the messages leave, and the
// last beat of the log TLP is written a few cycles later, so that the TLP is granted as
// soon as it counts as complete. Its beats must still reach TX in consecutive cycles.
task automatic test_lp_gap();
  int unsigned prompt;
  if (side != 0) nk_report::fatal("tb", "lp_gap needs LP in RAM (H TX)");
  prompt = 0;
  for (int unsigned length = 2; length <= 3; length++) begin
    for (int unsigned delay = 0; delay < 8; delay++) begin
      egq_tlp msgs[$];
      egq_tlp record;
      int unsigned baseline;
      wait_cycles(10);
      baseline = seen_count;
      for (int i = 0; i < 3; i++) msgs.push_back(new_tlp(K_LP, 1));
      foreach (msgs[i]) msg_box.put(msgs[i]);
      while (msgs[2].write_cycle == 0) @(posedge clk);
      wait_cycles(2);

      record = new_tlp(K_LP, length == 2 ? 20 : 40);
      if (record.beats.size() != length) nk_report::fatal("tb", "record length");
      for (int unsigned k = 0; k + 1 < length; k++) write_log_beat(record, k);
      wait_cycles(2);
      expect_none_sent("there was no posted credit", baseline);

      give(0, 4, 40);
      wait_cycles(delay);
      write_log_beat(record, length - 1);
      wait_sent();

      foreach (msgs[i]) expect_before(msgs[i], record);
      if (last_beat_cycle[record.id] != first_sop_cycle[record.id] + length - 1)
        nk_report::error("tb", $sformatf(
                         "%0d-beat LP TLP %h took %0d cycles on TX (delay %0d)",
                         length,
                         record.id,
                         last_beat_cycle[record.id] - first_sop_cycle[record.id] + 1,
                         delay
                         ));
      $display("lp_gap %0d beats, delay %0d: last beat in %0d, TX %0d to %0d", length, delay,
               record.complete_cycle, first_sop_cycle[record.id], last_beat_cycle[record.id]);

      // the case that matters: complete while a message still waited in front of it, and
      // granted at once
      if (record.complete_cycle < first_sop_cycle[msgs[2].id] &&
          first_sop_cycle[record.id] - record.complete_cycle <= LATENCY_BUDGET + 1)
        prompt++;
    end
  end
  if (prompt == 0)
    nk_report::error("tb", "no log TLP completed behind a message and was granted at once");
endtask

// C TX keeps one-beat messages in flops; a full queue pushes back
task automatic test_lp_flops();
  egq_tlp msgs[$];
  give(1, 10, 0);
  give(2, 10, 100);
  wait_cycles(10);
  for (int i = 0; i < 10; i++) msgs.push_back(new_tlp(K_LP, 1 + i % 2));
  foreach (msgs[i]) msg_box.put(msgs[i]);
  wait_cycles(40);
  expect_none_sent("LP had no posted credit");
  give(0, 20, 100);
  wait_sent();
endtask

// a tracked write gives back its header through trk_fp_left
task automatic test_tracked();
  give_all(100, 3000);
  wait_cycles(10);
  for (int i = 0; i < 12; i++) send(new_tlp(K_FP, 1 + 17 * i % 200, 1'b0, i % 3 != 0));
  wait_sent();
  if (exp_trk != 8) nk_report::error("tb", $sformatf("%0d tracked writes left", exp_trk));
endtask

// A header credit or an infinite flag that arrives in the cycle the link goes down lets no
// waiting read go, because a read granted then would leave NP and never reach the pins
task automatic test_link_down_grant();
  egq_tlp read;
  give(0, 10, 100);
  give(2, 10, 100);
  for (int round = 0; round < 2; round++) begin
    read = new_tlp(K_NP, 0);
    send(read);
    while (read.write_cycle == 0) @(posedge clk);
    wait_cycles(5);
    expect_none_sent("the read had no credit", round);

    // the credit or flag reaches TX framing at the next edge, the link falls right after it
    if (round == 0) give(1, 1, 0);
    else hdr_inf[side][1] <= 1'b1;
    wait_cycles(1);
    link_up[side] <= 1'b0;
    wait_cycles(10);
    hdr_inf[side][1] <= 1'b0;
    expect_none_sent("the link was down", round);

    // the controller grants again at link up and the read goes
    link_up[side] <= 1'b1;
    wait_cycles(2);
    give(1, 1, 0);
    wait_sent();
  end
endtask

// link down in the middle of a TLP on TX: the rest is dropped, credits start again from zero
task automatic test_link_down();
  egq_tlp cut;
  egq_tlp after[$];
  give_all(100, 3000);
  wait_cycles(10);
  cut = new_tlp(K_FP, 400);
  send(cut);
  while (current != cut) @(posedge clk);
  wait_cycles(4);
  link_up[side] <= 1'b0;
  wait_cycles(20);
  link_up[side] <= 1'b1;
  for (int i = 0; i < 6; i++) after.push_back(new_tlp(i % 2 ? K_FC : K_FP, 30));
  foreach (after[i]) send(after[i]);
  wait_cycles(30);
  expect_none_sent("no credit had been granted since the link came up", 1);
  if (cut_count != 1) nk_report::error("tb", "the TLP on TX at link down was not cut off");
  give_all(50, 1000);
  wait_sent();
endtask

// The link falls in the cycle in which a write's first beat is due on the pins. The beat stays
// off the pins, and the write leaves its queue and releases its credits as one cut off later.
task automatic test_link_down_sop();
  egq_tlp lost;
  egq_tlp oldest;
  egq_tlp after[$];
  give_all(100, 3000);
  wait_cycles(10);
  lost = new_tlp(K_FP, 64);
  send(lost);
  while (!(vtx.valid[0] && vtx.sop[0])) @(posedge clk);
  link_up[side] <= 1'b0;
  wait_cycles(1);
  if (first_sop_cycle.exists(lost.id) || current != null)
    nk_report::error("tb", "the write reached the pins");
  oldest = written_order[K_FP].pop_front();
  if (oldest != lost) nk_report::error("tb", "the lost write was not the oldest FP write");
  fp_seen++;
  current = lost;
  cut_at_link_down();
  expected.delete(lost.id);
  wait_cycles(20);
  link_up[side] <= 1'b1;
  wait_cycles(2);
  give_all(50, 1000);
  for (int i = 0; i < 4; i++) after.push_back(new_tlp(i % 2 ? K_FC : K_FP, 64));
  foreach (after[i]) send(after[i]);
  wait_sent();
  if (cut_count != 1) nk_report::error("tb", $sformatf("%0d TLPs cut off", cut_count));
endtask

// The reset falls in the cycle in which a write's first beat, with a prefix, is due on the
// pins, while the link stays up, for resets of one to four cycles. Nothing shows on the pins
// in reset, the write is gone with the queues, and the traffic after the reset starts with a
// sop.
task automatic test_reset_sop();
  egq_tlp lost;
  egq_tlp after[$];
  int unsigned cycles_before;
  int unsigned p_data;
  int unsigned cpl_data;
  for (int unsigned length = 1; length <= 4; length++) begin
    // No TX credit is left at this point. It comes only once the whole write is in its queue,
    // so that the reset finds no input in the middle of a TLP.
    lost = new_tlp(K_FP, 64);
    lost.pfx = pick_pfx(K_FP, 2);
    send(lost);
    while (lost.write_cycle == 0) @(posedge clk);
    wait_cycles(8);
    give_all(1, 100);
    while (!(vtx.valid[0] && vtx.sop[0])) @(posedge clk);

    // The beat is due on the pins in the cycle now running. The reset changes at the falling
    // edge, as every input does. Changed at the rising edge, it would reach the checkers'
    // disable conditions at that edge, a cycle before the registers take it.
    @(negedge clk);
    cycles_before = reset_cycles;
    rst_n <= 1'b0;
    repeat (length) @(negedge clk);
    if (reset_cycles - cycles_before != length)
      nk_report::error("tb", $sformatf("%0d reset cycles seen, expected %0d",
                                       reset_cycles - cycles_before, length));
    // the bench forgets the write and its credits with the bridge
    flushed(lost);
    restart_credits();
    rst_n <= 1'b1;
    wait_cycles(2);
    if (first_sop_cycle.exists(lost.id) || current != null)
      nk_report::error("tb", "the write reached the pins");

    // exactly the credit the writes and completions after the reset take
    after.delete();
    p_data = 0;
    cpl_data = 0;
    for (int i = 0; i < 4; i++) begin
      after.push_back(new_tlp(i % 2 ? K_FC : K_FP, 20 + 30 * i));
      if (i % 2) cpl_data += after[i].cr_data();
      else p_data += after[i].cr_data();
    end
    give(0, 2, p_data);
    give(2, 2, cpl_data);
    foreach (after[i]) send(after[i]);
    wait_sent();
  end
  if (cut_count != 0) nk_report::error("tb", $sformatf("%0d TLPs cut off", cut_count));
endtask

// After a reset the peer's RX credits are whole again and no release is outstanding.
function automatic void restart_credits();
  p_hdr_cr = RX_P_HDR_CREDITS;
  p_data_cr = RX_P_DATA_CREDITS;
  np_hdr_cr = RX_NP_HDR_CREDITS;
  cpl_hdr_cr = RX_CPL_HDR_CREDITS;
  cpl_data_cr = RX_CPL_DATA_CREDITS;
  exp_p_hdr = 0;
  exp_p_data = 0;
  exp_np_hdr = 0;
  exp_cpl_hdr = 0;
  exp_cpl_data = 0;
  exp_trk = 0;
  got_p_hdr = 0;
  got_p_data = 0;
  got_np_hdr = 0;
  got_cpl_hdr = 0;
  got_cpl_data = 0;
  got_trk = 0;
endfunction

// A TLP flushed on containment never reaches TX. It leaves the bench's expectations and
// gives back the RX credits it would have given back on leaving.
function automatic void flushed(egq_tlp tlp);
  expected.delete(tlp.id);
  foreach (order[tlp.kind][i]) begin
    if (order[tlp.kind][i] == tlp) begin
      order[tlp.kind].delete(i);
      break;
    end
  end
  foreach (written_order[tlp.kind][i]) begin
    if (written_order[tlp.kind][i] == tlp) begin
      written_order[tlp.kind].delete(i);
      break;
    end
  end
  sent_count--;
  // no longer ahead of anything
  case (tlp.kind)
    K_LP: lp_seen++;
    K_FP: begin
      fp_seen++;
      if (tlp.tracked) exp_trk++;
      else exp_p_hdr++;
      exp_p_data += credits_of(tlp.payload_dw);
    end
    K_NP: exp_np_hdr++;
    K_FC: begin
      fc_seen++;
      exp_cpl_hdr++;
      exp_cpl_data += credits_of(tlp.payload_dw);
    end
    default: ;
  endcase
endfunction

// every flushed forwarded write and refused or dropped read is reported once, on its side
task automatic check_drop_reports(egq_tlp reported[$], side_e peer);
  if (drop_events.size() != reported.size())
    nk_report::error("tb", $sformatf(
                     "%0d containment reports, expected %0d", drop_events.size(), reported.size()));
  foreach (reported[i]) begin
    bit found;
    logic [HDR_W-1:0] hdr;
    side_e from;
    found = 1'b0;
    hdr = reported[i].beats[0][HDR_W-1:0];
    from = peer;
    foreach (drop_events[j]) begin
      if (!found && drop_events[j].hdr === hdr) begin
        found = 1'b1;
        if (drop_events[j].etype != ERR_CONTAINED_DROP || drop_events[j].side != from)
          nk_report::error("tb", $sformatf("%h reported as %s on side %0d", reported[i].id,
                                           drop_events[j].etype.name(), drop_events[j].side));
        if (drop_events[j].pfx_valid !== reported[i].pfx.present || drop_events[j].pfx !==
            (reported[i].pfx.present ? pfx_dword(reported[i].pfx) : PFX_W'(0)))
          nk_report::error("tb", $sformatf("%h reported with prefix %0b %h", reported[i].id,
                                           drop_events[j].pfx_valid, drop_events[j].pfx));
        drop_events.delete(j);
      end
    end
    if (!found) nk_report::error("tb", $sformatf("%h dropped without a report", reported[i].id));
  end
  drop_events.delete();
endtask

task automatic check_releases_now();
  if (got_p_hdr != exp_p_hdr || got_trk != exp_trk || got_np_hdr != exp_np_hdr ||
      got_cpl_hdr != exp_cpl_hdr || got_p_data != exp_p_data || got_cpl_data != exp_cpl_data)
    nk_report::error("tb", $sformatf(
                     "releases after the flush: P %0d/%0d+%0d/%0d tracked %0d/%0d NP %0d/%0d CPL %0d/%0d+%0d/%0d",
                     got_p_hdr,
                     exp_p_hdr,
                     got_p_data,
                     exp_p_data,
                     got_trk,
                     exp_trk,
                     got_np_hdr,
                     exp_np_hdr,
                     got_cpl_hdr,
                     exp_cpl_hdr,
                     got_cpl_data,
                     exp_cpl_data
                     ));
endtask

// Containment of the side behind this port flushes every queue. Posted writes are dropped,
// reads are refused toward their requester, completions are dropped, and every forwarded
// TLP gives back its RX credits without any TX credit. Local completions and writes made
// after containment began still leave while the link is up, and no local completion leaves
// while it is down.
task automatic test_containment();
  egq_tlp fps[$];
  egq_tlp nps[$];
  egq_tlp fcs[$];
  egq_tlp lcs[$];
  egq_tlp lps[$];
  egq_tlp reported[$];
  egq_tlp late_lc[$];
  egq_tlp after[$];
  side_e peer;
  peer = side_e'(side == 0 ? SIDE_C : SIDE_H);
  expect_drop_events = 1'b1;
  vtag.avail <= 1'b0;
  give(1, 10, 0);
  wait_cycles(10);

  // nothing can leave: no posted or completion credit, no tag
  for (int i = 0; i < 6; i++) fps.push_back(new_tlp(K_FP, 20 + 9 * i, 1'b0, i == 4));
  for (int i = 0; i < 4; i++) nps.push_back(new_tlp(K_NP, 0));
  for (int i = 0; i < 3; i++) fcs.push_back(new_tlp(K_FC, 5 + 30 * i));
  for (int i = 0; i < 3; i++) lcs.push_back(new_tlp(K_LC, i));
  for (int i = 0; i < 3; i++) lps.push_back(new_tlp(K_LP, side == 1 ? 1 : 1 + 20 * i));
  foreach (fps[i]) send(fps[i]);
  foreach (nps[i]) send(nps[i]);
  foreach (fcs[i]) send(fcs[i]);
  foreach (lcs[i]) send(lcs[i]);
  foreach (lps[i]) send(lps[i]);
  wait_cycles(60);
  expect_none_sent("nothing had credit");

  contained[side] <= 1'b1;
  wait_cycles(2);
  if (!flush_busy[side]) nk_report::error("tb", "flush not busy with full queues");
  wait_cycles(150);
  if (flush_busy[side]) nk_report::error("tb", "flush still busy with nothing left");
  expect_none_sent("everything was flushed");
  foreach (fps[i]) flushed(fps[i]);
  foreach (nps[i]) flushed(nps[i]);
  foreach (fcs[i]) flushed(fcs[i]);
  foreach (lcs[i]) flushed(lcs[i]);
  foreach (lps[i]) flushed(lps[i]);
  check_releases_now();
  if (p_hdr_cr != RX_P_HDR_CREDITS || p_data_cr != RX_P_DATA_CREDITS ||
      np_hdr_cr != RX_NP_HDR_CREDITS || cpl_hdr_cr != RX_CPL_HDR_CREDITS ||
      cpl_data_cr != RX_CPL_DATA_CREDITS)
    nk_report::error("tb", "flushed TLPs did not give back all RX credits");
  foreach (fps[i]) reported.push_back(fps[i]);
  foreach (nps[i]) reported.push_back(nps[i]);
  check_drop_reports(reported, peer);

  // reads are refused in queue order with their original requester and tag
  if (refused_hdr.size() != nps.size())
    nk_report::error("tb", $sformatf("%0d reads refused, expected %0d", refused_hdr.size(), nps.size()));
  foreach (nps[i]) begin
    if (i < refused_hdr.size() && (refused_hdr[i] !== nps[i].beats[0][HDR_W-1:0] ||
                                   refused_req_id[i] !== nps[i].orig_req_id ||
                                   refused_tag[i] !== nps[i].orig_tag))
      nk_report::error("tb", $sformatf("refusal %0d does not carry read %h", i, nps[i].id));
  end

  // completions and the bridge's own writes made while contained leave once there is
  // credit, the link being up
  for (int i = 0; i < 2; i++) late_lc.push_back(new_tlp(K_LC, i + 1));
  foreach (late_lc[i]) send(late_lc[i]);
  send(new_tlp(K_LP, 2));
  wait_cycles(20);
  give(2, 4, 10);
  give(0, 2, 10);
  wait_sent();

  // with the link down, nothing that reaches LC stays
  link_up[side] <= 1'b0;
  wait_cycles(4);
  late_lc.delete();
  for (int i = 0; i < 3; i++) late_lc.push_back(new_tlp(K_LC, i));
  foreach (late_lc[i]) send(late_lc[i]);
  wait_cycles(40);
  foreach (late_lc[i]) flushed(late_lc[i]);
  if (flush_busy[side]) nk_report::error("tb", "flush busy after LC drained");
  link_up[side] <= 1'b1;
  contained[side] <= 1'b0;
  vtag.avail <= 1'b1;
  wait_cycles(10);
  if (drop_events.size() != 0) nk_report::error("tb", "local completions were reported");

  // normal service again
  give_all(40, 800);
  for (int i = 0; i < 5; i++) after.push_back(new_tlp(kind_e'(i), 3));
  foreach (after[i]) send(after[i]);
  wait_sent();
endtask

// A TLP already on TX when containment begins leaves whole, and the one behind it is
// dropped.
task automatic test_containment_cut();
  egq_tlp long_fp;
  egq_tlp behind;
  egq_tlp reported[$];
  expect_drop_events = 1'b1;
  give(0, 10, 400);
  wait_cycles(10);
  long_fp = new_tlp(K_FP, 400);
  behind = new_tlp(K_FP, 40);
  send(long_fp);
  send(behind);
  while (current != long_fp) @(posedge clk);
  wait_cycles(3);
  contained[side] <= 1'b1;
  wait_cycles(80);
  if (!first_sop_cycle.exists(long_fp.id) || current != null)
    nk_report::error("tb", "the TLP on TX did not leave whole");
  flushed(behind);
  reported.push_back(behind);
  check_drop_reports(reported, side_e'(side == 0 ? SIDE_C : SIDE_H));
  contained[side] <= 1'b0;
  wait_sent();
endtask

// Reads of a contained peer waiting here are dropped without an answer, and the port goes
// on serving everything else.
task automatic test_containment_peer();
  egq_tlp nps[$];
  egq_tlp others[$];
  egq_tlp reported[$];
  expect_drop_events = 1'b1;
  vtag.avail <= 1'b0;
  give_all(40, 800);
  wait_cycles(10);
  for (int i = 0; i < 5; i++) nps.push_back(new_tlp(K_NP, 0));
  foreach (nps[i]) send(nps[i]);
  wait_cycles(20);
  peer_contained[side] <= 1'b1;
  wait_cycles(2);
  if (!peer_flush_busy[side]) nk_report::error("tb", "peer flush not busy with reads queued");
  wait_cycles(10);
  foreach (nps[i]) begin
    if (nps[i].taken) nk_report::error("tb", $sformatf("%h took a tag", nps[i].id));
    flushed(nps[i]);
    reported.push_back(nps[i]);
  end
  check_releases_now();
  for (int i = 0; i < 4; i++) others.push_back(new_tlp(i % 2 ? K_FC : K_FP, 10));
  foreach (others[i]) send(others[i]);
  wait_cycles(40);
  if (peer_flush_busy[side]) nk_report::error("tb", "peer flush still busy");
  if (refused_hdr.size() != 0) nk_report::error("tb", "a read of a contained peer was refused");
  check_drop_reports(reported, side_e'(side == 0 ? SIDE_C : SIDE_H));
  peer_contained[side] <= 1'b0;
  vtag.avail <= 1'b1;
  send(new_tlp(K_NP, 0));
  wait_sent();
endtask

// Untagged TLPs, PASID 0 and other PASIDs each leave with their own prefix state: after a
// wait for credit from the RAM, one at a time through the bypass of an empty queue within
// the usual three cycles, and back to back. A tagged write and read flushed on containment
// are reported with their prefixes.
task automatic test_prefix();
  egq_tlp waiting[$];
  egq_tlp alone[$];
  egq_tlp burst[$];
  egq_tlp long_fp;
  egq_tlp behind_fp;
  egq_tlp behind_np;
  egq_tlp reported[$];
  side_e peer;
  peer = side_e'(side == 0 ? SIDE_C : SIDE_H);

  // queued without credit, then sent from the RAM
  for (int i = 0; i < 9; i++) waiting.push_back(new_tlp(K_FP, 1 + 23 * i));
  for (int i = 0; i < 6; i++) waiting.push_back(new_tlp(K_NP, 0));
  for (int i = 0; i < 3; i++) waiting.push_back(new_tlp(K_FC, 4 + 10 * i));
  foreach (waiting[i]) send(waiting[i]);
  wait_cycles(60);
  expect_none_sent("nothing had credit");
  give_all(200, 4000);
  wait_sent();

  // one at a time into an empty queue
  for (int i = 0; i < 6; i++) begin
    alone.push_back(new_tlp(i < 3 ? K_FP : K_NP, 1 + 40 * i));
    send(alone[i]);
    wait_sent();
  end
  foreach (alone[i]) check_tx_pins(alone[i], LATENCY_BUDGET);

  // one-beat writes in consecutive cycles
  for (int i = 0; i < 9; i++) burst.push_back(new_tlp(K_FP, 1 + i % 4));
  foreach (burst[i]) send(burst[i]);
  wait_sent();
  check_tx_pins(burst[0], LATENCY_BUDGET);
  for (int i = 1; i < 9; i++) begin
    if (first_sop_cycle[burst[i].id] != first_sop_cycle[burst[i-1].id] + 1)
      nk_report::error("tb", $sformatf("%h did not follow the write before it", burst[i].id));
  end

  // flushed behind a long write that holds the port
  expect_drop_events = 1'b1;
  vtag.avail <= 1'b0;
  long_fp = new_tlp(K_FP, 400);
  behind_fp = new_tlp(K_FP, 8);
  behind_np = new_tlp(K_NP, 0);
  long_fp.pfx = '{present: 1'b1, priv: 1'b1, exe: 1'b1, pasid: 20'hABCDE};
  behind_fp.pfx = '{present: 1'b1, priv: 1'b0, exe: 1'b1, pasid: 20'h00001};
  behind_np.pfx = '{present: 1'b1, priv: 1'b1, exe: 1'b0, pasid: 20'h00000};
  send(long_fp);
  send(behind_fp);
  send(behind_np);
  while (current != long_fp) @(posedge clk);
  wait_cycles(3);
  contained[side] <= 1'b1;
  wait_cycles(80);
  if (!first_sop_cycle.exists(long_fp.id) || current != null)
    nk_report::error("tb", "the TLP on TX did not leave whole");
  flushed(behind_fp);
  flushed(behind_np);
  reported.push_back(behind_fp);
  reported.push_back(behind_np);
  check_drop_reports(reported, peer);
  contained[side] <= 1'b0;
  vtag.avail <= 1'b1;
  wait_sent();
endtask

// infinite credits while the controller still sends increments
task automatic test_infinite();
  set_infinite(1'b1, 1'b1);
  test_random();
endtask

// random traffic on every queue with random credits, tags and pauses
task automatic test_random();
  int unsigned count;
  if (!$value$plusargs("count=%d", count)) count = 400;
  return_credits = 1'b1;
  return_delay_max = 30;
  tag_random = 1'b1;
  log_gap_percent = 20;
  stream_gap_max = 3;
  give(0, 6, 80);
  give(1, 4, 0);
  give(2, 6, 80);
  for (int i = 0; i < count; i++) begin
    kind_e kind;
    int unsigned pick;
    egq_tlp tlp;
    pick = $urandom_range(99);
    kind = pick < 40 ? K_FP : pick < 55 ? K_FC : pick < 70 ? K_NP : pick < 85 ? K_LC : K_LP;
    case (kind)
      K_FP:
      tlp = new_tlp(kind, $urandom_range(1, 128), $urandom_range(9) == 0, $urandom_range(4) == 0);
      K_FC: tlp = new_tlp(kind, $urandom_range(1, 128), $urandom_range(9) == 0);
      K_LP: tlp = new_tlp(kind, side == 1 ? $urandom_range(1, 2) : $urandom_range(1, 64));
      default: tlp = new_tlp(kind, $urandom_range(2));
    endcase
    send(tlp);
    wait_cycles($urandom_range(3));
  end
  wait_sent(100000);
endtask

task automatic run_test(string name);
  case (name)
    "latency": test_latency();
    "link_down_grant": test_link_down_grant();
    "cut_through": test_cut_through();
    "stamps": test_stamps();
    "credit_skip": test_credit_skip();
    "nullify": test_nullify();
    "length_mismatch": test_length_mismatch();
    "back_to_back": test_back_to_back();
    "lp_merge": test_lp_merge();
    "lp_flops": test_lp_flops();
    "lp_gap": test_lp_gap();
    "lp_alternate": test_lp_alternate();
    "tracked": test_tracked();
    "link_down": test_link_down();
    "link_down_sop": test_link_down_sop();
    "reset_sop": test_reset_sop();
    "random": test_random();
    "containment": test_containment();
    "containment_cut": test_containment_cut();
    "containment_peer": test_containment_peer();
    "infinite": test_infinite();
    "prefix": test_prefix();
    default: nk_report::fatal("tb", {"no test ", name});
  endcase
endtask
