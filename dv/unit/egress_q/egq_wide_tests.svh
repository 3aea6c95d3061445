// Directed and random tests of the x16 egress queue testbench, included in egq_wide_bench

function automatic void set_infinite(bit hdr, bit data);
  hdr_inf  = {3{hdr}};
  data_inf = {3{data}};
endfunction

// An idle port with credit: queue input to TX pins in the same number of cycles whichever
// half a TLP arrives in, and no more than the x8 queues take.
task automatic test_latency();
  egq_tlp tlps[$];
  int unsigned worst;
  int unsigned best;
  int unsigned payloads[4] = '{4, 12, 13, 100};
  give_all(200, 4000);
  wait_cycles(10);
  for (int lane = 0; lane < LANES; lane++) begin
    foreach (payloads[i]) begin
      egq_tlp tlp;
      tlp = new_tlp(K_FP, payloads[i]);
      send(tlp, lane);
      tlps.push_back(tlp);
      wait_sent();
      tlp = new_tlp(K_FC, payloads[i]);
      send(tlp, lane);
      tlps.push_back(tlp);
      wait_sent();
    end
    tlps.push_back(new_tlp(K_NP, 0));
    send(tlps[$], lane);
    wait_sent();
  end
  tlps.push_back(new_tlp(K_LC, 2));
  send(tlps[$]);
  wait_sent();
  tlps.push_back(new_tlp(K_LP, 1));
  send(tlps[$]);
  wait_sent();
  worst = 0;
  best = '1;
  foreach (tlps[i]) begin
    int unsigned latency;
    expect_latency(tlps[i], LATENCY_BUDGET);
    if (first_sop_cycle.exists(tlps[i].id)) begin
      latency = first_sop_cycle[tlps[i].id] - tlps[i].write_cycle;
      if (latency > worst) worst = latency;
      if (latency < best) best = latency;
    end
  end
  $display("TARGET egq_x16_input_to_tx_pins_cycles %0d %0d %s", worst, LATENCY_BUDGET,
           worst <= LATENCY_BUDGET ? "PASS" : "MISS");
  $display("TARGET egq_x16_latency_spread_cycles %0d 0 %s", worst - best,
           worst == best ? "PASS" : "MISS");
endtask

// A write that arrives in the high half and leaves in the low half needs its second half in
// the beat of its first. Credit is given at every cycle of its arrival, so the start falls at
// each point of the tail, and behind a long TLP on the port it starts wherever that one ends.
task automatic test_cut_through();
  int unsigned lengths[4] = '{13, 29, 44, 140};
  give(1, 100, 0);
  wait_cycles(10);
  for (int lane = 0; lane < LANES; lane++) begin
    foreach (lengths[i]) begin
      for (int delay = 0; delay < 8; delay++) begin
        egq_tlp tlp;
        tlp = new_tlp((delay % 2) ? K_FC : K_FP, lengths[i]);
        send(tlp, lane);
        wait_written(tlp);
        wait_cycles(delay);
        give(kind_cr_type(tlp.kind), 1, credits_of(tlp.payload_dw));
        wait_sent();
      end
    end
  end

  // A write behind a completion that holds the port and ends in either half, with the
  // completion's credit given at each offset from the write's arrival. Arriving in the high
  // half, the write starts in the low half once the port frees and its second half is in,
  // while its tail still arrives. Behind a completion that ends in the low half it may start
  // in the high half with several of its halves waiting.
  begin
    int unsigned reached_before;
    reached_before = high_to_low_cut;
    for (int blocker_halves = 9; blocker_halves <= 10; blocker_halves++) begin
      for (int halves = 3; halves <= 12; halves++) begin
        for (int offset = 0; offset < 10; offset++) begin
          egq_tlp blocker;
          egq_tlp second;
          blocker = new_tlp(K_FC, 12 + 16 * (blocker_halves - 1));
          send(blocker, 0);
          wait_written(blocker);
          second = new_tlp(K_FP, 12 + 16 * (halves - 1));
          give(0, 1, credits_of(second.payload_dw));
          wait_cycles(8);
          give(2, 1, credits_of(blocker.payload_dw));
          wait_cycles(offset);
          send(second, offset % 2);
          wait_sent();
        end
      end
    end
    $display("cut_through: %0d of 200 writes left in the low half while still arriving",
             high_to_low_cut - reached_before);
    if (high_to_low_cut - reached_before < 5)
      nk_report::error("tb", "the high-in, low-out case while arriving was hardly reached");
  end

  // behind TLPs on the port, ending in either half
  give_all(200, 4000);
  for (int i = 0; i < 200; i++) begin
    egq_tlp tlp;
    tlp = new_tlp($urandom_range(1) ? K_FP : K_FC, $urandom_range(1, 160));
    send(tlp, $urandom_range(1) ? 1 : -1);
  end
  wait_sent();
  if (high_to_low_cut == 0)
    nk_report::error("tb", "no TLP arriving in the high half left in the low half while arriving");
endtask

// Long writes and completions with credit trickled in and withheld, so that the queues fill,
// TLPs spill into the banks while they arrive, and start from there with their tails still
// coming in.
bit sending;

task automatic test_backlog();
  int unsigned count;
  if (!$value$plusargs("count=%d", count)) count = 600;
  return_credits = 1'b0;
  sending = 1'b1;
  fork
    begin
      for (int i = 0; i < count; i++) begin
        kind_e kind;
        egq_tlp tlp;
        kind = $urandom_range(3) == 0 ? K_FC : K_FP;
        tlp = new_tlp(kind, $urandom_range(3) == 0 ? $urandom_range(1, 12) :
                      $urandom_range(13, 256), $urandom_range(15) == 0);
        send(tlp, $urandom_range(2) == 0 ? -1 : int'($urandom_range(1)));
        if ($urandom_range(7) == 0) wait_cycles($urandom_range(1, 6));
      end
      sending = 1'b0;
    end
    begin
      // the controller holds no more than 2,000 data credits of a type
      while (sending || seen_count < sent_count || ingress.size() > 0) begin
        if ($urandom_range(9) == 0) begin
          wait_cycles($urandom_range(20, 120));
        end else begin
          for (int t = 0; t < 3; t += 2) begin
            give(t, (avail_hdr[t] + pend_hdr[t] < 100) ? 1 : 0,
                 (avail_data[t] + pend_data[t] < 2000) ? $urandom_range(1, 64) : 0);
          end
          wait_cycles($urandom_range(0, 6));
        end
      end
    end
  join
  wait_sent(200000);
  $display("backlog: %0d TLPs left the port in the low half after arriving in the high half, still arriving",
           high_to_low_cut);
endtask

// single-half writes and completions offered at two per beat leave at two per beat
task automatic measure_two_starts(kind_e kind, string name);
  int unsigned count;
  int unsigned first_cycle;
  int unsigned last_cycle;
  real rate;
  egq_tlp tlps[$];
  count = 2000;
  idle_percent = 0;
  for (int i = 0; i < count; i++) begin
    tlps.push_back(new_tlp(kind, 8));
    send(tlps[$]);
  end
  wait_sent();
  first_cycle = first_sop_cycle[tlps[0].id];
  last_cycle = first_sop_cycle[tlps[$].id];
  rate = real'(count) / (2.0 * real'(last_cycle - first_cycle + 1));
  $display("TARGET %s %0.4f 0.99 %s", name, rate, rate >= 0.99 ? "PASS" : "MISS");
endtask

// 512-byte TLPs of nine halves back to back leave back to back, each starting in the half
// that the one before it frees
task automatic measure_stream(kind_e kind, string name);
  int unsigned count;
  int unsigned first_cycle;
  int unsigned last_cycle;
  real rate;
  egq_tlp tlps[$];
  count = 400;
  idle_percent = 0;
  for (int i = 0; i < count; i++) begin
    tlps.push_back(new_tlp(kind, 128));
    send(tlps[$]);
  end
  wait_sent();
  first_cycle = first_sop_cycle[tlps[0].id];
  last_cycle = first_sop_cycle[tlps[$].id];
  // halves sent over the halves that passed from the first start to the last
  rate = real'(9 * (count - 1)) / (2.0 * real'(last_cycle - first_cycle) +
                                   real'(first_sop_half[tlps[$].id]) -
                                   real'(first_sop_half[tlps[0].id]));
  $display("TARGET %s %0.4f 0.99 %s", name, rate, rate >= 0.99 ? "PASS" : "MISS");
endtask

task automatic test_two_starts();
  set_infinite(1'b1, 1'b1);
  wait_cycles(10);
  measure_two_starts(K_FP, "egq_x16_two_starts_fp_rate");
  measure_two_starts(K_FC, "egq_x16_two_starts_fc_rate");
  measure_stream(K_FP, "egq_x16_stream_512b_fp_rate");
  measure_stream(K_FC, "egq_x16_stream_512b_fc_rate");
endtask

// Single-half TLPs of two kinds at a time, with infinite credit: every pair of queues that
// may start together is seen starting in one beat, in either order, and NP, LP and LC never
// start twice in one beat.
task automatic test_pairs();
  kind_e kinds[5] = '{K_FP, K_LP, K_NP, K_FC, K_LC};
  set_infinite(1'b1, 1'b1);
  idle_percent = 0;
  wait_cycles(10);
  foreach (kinds[a]) begin
    for (int b = a; b < 5; b++) begin
      for (int i = 0; i < 200; i++) begin
        kind_e kind;
        // a long write now and then holds the port, so that heads of both kinds wait together
        if (i % 16 == 0) send(new_tlp(K_FP, 100));
        kind = $urandom_range(1) ? kinds[a] : kinds[b];
        send(new_tlp(kind, kind == K_LP ? 2 : 8));
        if (i % 16 == 15) wait_sent();
      end
      wait_sent();
    end
  end
  foreach (kinds[a]) begin
    for (int b = a; b < 5; b++) begin
      int unsigned seen;
      bit allowed;
      seen = pair_seen[kinds[a]][kinds[b]] + ((a == b) ? 0 : pair_seen[kinds[b]][kinds[a]]);
      allowed = !(a == b && (kinds[a] == K_NP || kinds[a] == K_LP || kinds[a] == K_LC));
      if (allowed && seen == 0)
        nk_report::error("tb", $sformatf("%s and %s never started in one beat", kinds[a].name(),
                                         kinds[b].name()));
      if (!allowed && seen != 0)
        nk_report::error("tb", $sformatf("%s started twice in one beat", kinds[a].name()));
    end
  end
endtask

// TX credit for exactly one of two TLPs sends only the first, by header and by data
task automatic test_credit_one();
  egq_tlp a;
  egq_tlp b;
  egq_tlp c;
  egq_tlp d;
  give(1, 20, 0);
  wait_cycles(10);

  a = new_tlp(K_FP, 8);
  b = new_tlp(K_FP, 8);
  send(a, 0);
  send(b, 1);
  wait_written(b);
  wait_cycles(20);
  expect_none_sent("there was no posted credit");
  give(0, 1, 4);
  wait_cycles(20);
  if (!first_sop_cycle.exists(a.id) || first_sop_cycle.exists(b.id))
    nk_report::error("tb", "one header credit did not send exactly the first of two writes");
  give(0, 1, 0);
  wait_sent();

  c = new_tlp(K_FP, 8);
  d = new_tlp(K_FP, 8);
  send(c, 0);
  send(d, 1);
  wait_written(d);
  wait_cycles(5);
  give(0, 2, 2);
  wait_cycles(20);
  if (!first_sop_cycle.exists(c.id) || first_sop_cycle.exists(d.id))
    nk_report::error("tb", "data credit for one write did not send exactly the first of two");
  give(0, 0, 2);
  wait_sent();
  if (avail_hdr[0] != 0 || avail_data[0] != 0)
    nk_report::error("tb", $sformatf("posted credits left %0d/%0d, expected none", avail_hdr[0],
                                     avail_data[0]));

  // completions, header credit for one
  a = new_tlp(K_FC, 3);
  b = new_tlp(K_FC, 3);
  send(a, 0);
  send(b, 1);
  wait_written(b);
  wait_cycles(10);
  give(2, 1, 10);
  wait_cycles(20);
  if (!first_sop_cycle.exists(a.id) || first_sop_cycle.exists(b.id))
    nk_report::error("tb", "one header credit did not send exactly the first of two completions");
  give(2, 1, 10);
  wait_sent();
endtask

// Stamps from both halves of one beat: an entry in the high half waits for the posted write
// in the low half, and goes out in a later beat than that write even when both are eligible
// at once. Two reads of one beat leave in two beats.
task automatic test_stamps();
  egq_tlp fp_a;
  egq_tlp np_a;
  egq_tlp fp_b;
  egq_tlp fc_b;
  egq_tlp fp_c;
  egq_tlp lc_c;
  egq_tlp lp_c;
  egq_tlp np_d;
  egq_tlp np_e;
  give(1, 40, 0);
  give(2, 40, 400);
  wait_cycles(10);

  fp_a = new_tlp(K_FP, 8);
  np_a = new_tlp(K_NP, 0);
  send(fp_a, 0);
  send(np_a, 1);
  fp_b = new_tlp(K_FP, 40);
  fc_b = new_tlp(K_FC, 8);
  send(fp_b, 0);
  send(fc_b);
  wait_written(fc_b);
  fp_c = new_tlp(K_FP, 4);
  send(fp_c, 1);
  wait_written(fp_c);
  wait_cycles(40);
  expect_none_sent("the posted writes ahead had no credit");
  give(0, 40, 400);
  wait_sent();
  expect_before(fp_a, np_a);
  expect_before(fp_b, fc_b);

  // bridge-made entries written in the cycle of a high-half write wait for it
  fp_c = new_tlp(K_FP, 4);
  lc_c = new_tlp(K_LC, 1);
  lp_c = new_tlp(K_LP, 1);
  give(0, 0, 0);
  send(fp_c, 1);
  send(lc_c);
  send(lp_c);
  wait_sent();

  // both eligible at once: the high-half read still waits a beat for the low-half write
  fp_a = new_tlp(K_FP, 8);
  np_a = new_tlp(K_NP, 0);
  send(fp_a, 0);
  send(np_a, 1);
  wait_sent();
  expect_before(fp_a, np_a);

  // two reads in one beat
  np_d = new_tlp(K_NP, 0);
  np_e = new_tlp(K_NP, 0);
  send(np_d, 0);
  send(np_e, 1);
  wait_sent();
  expect_before(np_d, np_e);
endtask

// A TLP flushed on containment never reaches TX and gives back its RX credits as if it had
// left.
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

task automatic check_drop_reports(egq_tlp reported[$]);
  side_e peer;
  peer = side_e'(side == 0 ? SIDE_C : SIDE_H);
  if (drop_events.size() != reported.size())
    nk_report::error("tb", $sformatf("%0d containment reports, expected %0d", drop_events.size(),
                                     reported.size()));
  foreach (reported[i]) begin
    bit found;
    logic [HDR_W-1:0] hdr;
    found = 1'b0;
    hdr = reported[i].beats[0][HDR_W-1:0];
    foreach (drop_events[j]) begin
      if (!found && drop_events[j].hdr === hdr) begin
        found = 1'b1;
        if (drop_events[j].etype != ERR_CONTAINED_DROP || drop_events[j].side != peer)
          nk_report::error("tb", $sformatf("%h reported as %s on side %0d", reported[i].id,
                                           drop_events[j].etype.name(), drop_events[j].side));
        if (drop_events[j].pfx_valid !== reported[i].pfx.present || drop_events[j].pfx !==
            (reported[i].pfx.present ? pfx_dword(reported[i].pfx) : PFX_W'(0)))
          nk_report::error("tb", $sformatf("%h reported with another prefix", reported[i].id));
        drop_events.delete(j);
      end
    end
    if (!found) nk_report::error("tb", $sformatf("%h dropped without a report", reported[i].id));
  end
  drop_events.delete();
endtask

// Containment while a multi-half TLP is on TX, started in either half of the beat: it leaves
// whole, everything else toward the side is dropped and reported, reads are refused, and the
// RX credits come back.
task automatic test_containment();
  egq_tlp sent[$];
  egq_tlp reported[$];
  int unsigned contain_cycle;
  expect_drop_events = 1'b1;
  give_all(400, 8000);
  wait_cycles(10);
  for (int round = 0; round < 8; round++) begin
    int unsigned wanted_half;
    int unsigned refused_before;
    int unsigned flushed_count;
    int unsigned reads_flushed;
    sent.delete();
    reported.delete();
    wanted_half = round % 2;
    for (int i = 0; i < 30; i++) begin
      kind_e kind;
      int unsigned pick;
      pick = $urandom_range(9);
      kind = pick < 6 ? K_FP : pick < 8 ? K_FC : K_NP;
      sent.push_back(new_tlp(kind, $urandom_range(13, 90), 1'b0, kind == K_FP && pick == 0));
      send(sent[$], $urandom_range(1) ? int'($urandom_range(1)) : -1);
    end
    // contain as a multi-half TLP starts on the pins in the wanted half
    do @(posedge clk);
    while (!(tx_valid[side][wanted_half] && tx_sop[side][wanted_half] &&
             !tx_eop[side][wanted_half] && (wanted_half == 1 || !tx_eop[side][1])));
    @(negedge clk);
    contained[side] = 1'b1;
    contain_cycle = cycle;
    refused_before = refused_hdr.size();
    while (ingress.size() > 0 || stream_tlp != null) @(posedge clk);
    wait_cycles(20);
    while (flush_busy[side]) @(posedge clk);
    wait_cycles(10);
    flushed_count = 0;
    reads_flushed = 0;
    foreach (sent[i]) begin
      if (first_sop_cycle.exists(sent[i].id)) begin
        if (first_sop_cycle[sent[i].id] > contain_cycle + LATENCY_BUDGET)
          nk_report::error("tb", $sformatf("%h started on TX while contained", sent[i].id));
      end else begin
        flushed(sent[i]);
        flushed_count++;
        if (sent[i].kind == K_NP) reads_flushed++;
        if (sent[i].kind != K_FC) reported.push_back(sent[i]);
      end
    end
    if (current != null) nk_report::error("tb", "the TLP on TX at containment did not end");
    $display("containment round %0d in half %0d: %0d of %0d TLPs flushed, %0d reads refused",
             round, wanted_half, flushed_count, sent.size(), refused_hdr.size() - refused_before);
    if (refused_hdr.size() - refused_before != reads_flushed)
      nk_report::error("tb", $sformatf("%0d reads refused, expected %0d",
                                       refused_hdr.size() - refused_before, reads_flushed));
    check_drop_reports(reported);
    @(negedge clk);
    contained[side] = 1'b0;
    wait_cycles(5);
    if (p_hdr_cr != P_HDR || p_data_cr != P_DATA || np_hdr_cr != NP_HDR ||
        cpl_hdr_cr != CPL_HDR || cpl_data_cr != CPL_DATA)
      nk_report::error("tb", $sformatf("round %0d: RX credits not all back", round));
  end
endtask

// Link down in the middle of a TLP on TX cuts it off, and nothing leaves after the link comes
// back until the controller grants credit again.
task automatic test_link_down();
  egq_tlp cut;
  egq_tlp after[$];
  give_all(100, 3000);
  wait_cycles(10);
  for (int lane = 0; lane < LANES; lane++) begin
    int unsigned seen_before;
    cut = new_tlp(K_FP, 400);
    send(cut, lane);
    while (current != cut) @(posedge clk);
    wait_cycles(3 + lane);
    @(negedge clk);
    link_up[side] = 1'b0;
    wait_cycles(20);
    @(negedge clk);
    link_up[side] = 1'b1;
    seen_before = seen_count;
    after.delete();
    for (int i = 0; i < 6; i++) after.push_back(new_tlp(i % 2 ? K_FC : K_FP, 8 + 30 * i));
    foreach (after[i]) send(after[i], i % 2);
    wait_cycles(30);
    expect_none_sent("no credit had been granted since the link came up", seen_before);
    give_all(50, 1000);
    wait_sent();
  end
  if (cut_count != LANES) nk_report::error("tb", $sformatf("%0d TLPs cut off at link down", cut_count));
endtask

// The reset falls in the cycle in which a write's first half, with a prefix, is due on the
// pins, in the low half alone or in the high half behind a one-half write, while the link
// stays up, for resets of one to four cycles. Nothing shows on the pins in reset, the writes
// are gone with the queues, and the traffic after the reset starts with a sop.
task automatic test_reset_sop();
  egq_tlp lost[$];
  egq_tlp after[$];
  logic [LANES-1:0] starts;
  int unsigned cycles_before;
  int unsigned p_data;
  int unsigned cpl_data;
  for (int unsigned length = 1; length <= 4; length++) begin
    for (int unsigned high = 0; high < LANES; high++) begin
      // No TX credit is left at this point. It comes only once the writes are whole in their
      // queue, so that the reset finds no input in the middle of a TLP, and both start in one
      // beat.
      lost.delete();
      if (high) lost.push_back(new_tlp(K_FP, 4));
      lost.push_back(new_tlp(K_FP, 64));
      lost[$].pfx = pick_pfx(K_FP, 2);
      foreach (lost[i]) send(lost[i]);
      while (ingress.size() > 0 || stream_tlp != null) @(posedge clk);
      wait_cycles(8);
      give_all(2, 100);
      while (granted_sop == '0) @(posedge clk);
      starts = granted_sop;
      if (starts != (high ? 2'b11 : 2'b01))
        nk_report::error("tb", $sformatf("starts %b in the beat due at the reset, expected %b",
                                         starts, high ? 2'b11 : 2'b01));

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
      // the bench forgets the writes and their credits with the bridge
      foreach (lost[i]) flushed(lost[i]);
      restart_credits();
      rst_n <= 1'b1;
      wait_cycles(2);
      foreach (lost[i]) begin
        if (first_sop_cycle.exists(lost[i].id))
          nk_report::error("tb", $sformatf("%h reached the pins", lost[i].id));
      end
      if (current != null) nk_report::error("tb", "a TLP open on TX after the reset");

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
      foreach (after[i]) send(after[i], i % 2);
      wait_sent();
    end
  end
  if (cut_count != 0) nk_report::error("tb", $sformatf("%0d TLPs cut off", cut_count));
endtask

// After a reset the peer's RX credits are whole again and no release is outstanding.
function automatic void restart_credits();
  p_hdr_cr = P_HDR;
  p_data_cr = P_DATA;
  np_hdr_cr = NP_HDR;
  cpl_hdr_cr = CPL_HDR;
  cpl_data_cr = CPL_DATA;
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

// Reads of a contained peer waiting here are dropped without an answer or a tag, two of them
// written in one beat, and the port goes on serving everything else.
task automatic test_containment_peer();
  egq_tlp nps[$];
  egq_tlp reported[$];
  expect_drop_events = 1'b1;
  tag_avail <= 1'b0;
  give_all(40, 800);
  wait_cycles(10);
  for (int i = 0; i < 6; i++) begin
    nps.push_back(new_tlp(K_NP, 0));
    send(nps[$], i % 2);
  end
  wait_cycles(20);
  @(negedge clk);
  peer_contained[side] = 1'b1;
  wait_cycles(2);
  if (!peer_flush_busy[side]) nk_report::error("tb", "peer flush not busy with reads queued");
  wait_cycles(10);
  foreach (nps[i]) begin
    if (nps[i].taken) nk_report::error("tb", $sformatf("%h took a tag", nps[i].id));
    flushed(nps[i]);
    reported.push_back(nps[i]);
  end
  for (int i = 0; i < 6; i++) send(new_tlp(i % 2 ? K_FC : K_FP, 10));
  wait_sent();
  if (peer_flush_busy[side]) nk_report::error("tb", "peer flush still busy");
  if (refused_hdr.size() != 0) nk_report::error("tb", "a read of a contained peer was refused");
  check_drop_reports(reported);
  @(negedge clk);
  peer_contained[side] = 1'b0;
  tag_avail <= 1'b1;
  send(new_tlp(K_NP, 0));
  wait_sent();
endtask

// The bridge's own completions and writes that wait when containment begins are dropped, and
// counted for LP, while those made afterwards leave once there is credit.
task automatic test_containment_local();
  egq_tlp waiting[$];
  egq_tlp later[$];
  int unsigned lp_drops;
  tag_avail <= 1'b0;
  give(1, 10, 0);
  wait_cycles(10);
  for (int i = 0; i < 3; i++) waiting.push_back(new_tlp(K_LC, i));
  for (int i = 0; i < 3; i++) waiting.push_back(new_tlp(K_LP, side == 1 ? 1 : 1 + 20 * i));
  foreach (waiting[i]) send(waiting[i]);
  wait_cycles(60);
  expect_none_sent("nothing had credit");
  @(negedge clk);
  contained[side] = 1'b1;
  lp_drops = 0;
  for (int i = 0; i < 80; i++) begin
    @(posedge clk);
    lp_drops += lp_drop_log[side] + lp_drop_msg[side];
  end
  if (flush_busy[side]) nk_report::error("tb", "flush still busy with nothing left");
  expect_none_sent("the waiting entries were flushed");
  foreach (waiting[i]) flushed(waiting[i]);
  if (lp_drops != 3) nk_report::error("tb", $sformatf("%0d LP drops counted, expected 3", lp_drops));
  for (int i = 0; i < 2; i++) later.push_back(new_tlp(K_LC, i + 1));
  later.push_back(new_tlp(K_LP, 2));
  foreach (later[i]) send(later[i]);
  wait_cycles(20);
  give(2, 4, 10);
  give(0, 2, 10);
  wait_sent();
  @(negedge clk);
  contained[side] = 1'b0;
  tag_avail <= 1'b1;
endtask

// A TLP with more halves than its Length allows is closed and nullified at the last half the
// Length allows, wherever it starts; its extra halves never reach TX. A shorter one is carried
// as it is and nullified at its own last half.
task automatic test_length_mismatch();
  int unsigned keeps[4] = '{1, 2, 5, 9};
  give_all(100, 3000);
  wait_cycles(10);
  for (int lane = 0; lane < LANES; lane++) begin
    foreach (keeps[i]) begin
      for (int kind_index = 0; kind_index < 2; kind_index++) begin
        egq_tlp tlp;
        tlp = new_tlp(kind_index ? K_FC : K_FP, 12 + 16 * 11);
        tlp.payload_dw = (keeps[i] == 1) ? 8 : 12 + 16 * (keeps[i] - 1) - 3;
        while (tlp.beats.size() > keeps[i]) begin
          tlp.extra_beats.push_front(tlp.beats.pop_back());
          void'(tlp.dw_counts.pop_back());
        end
        tlp.bad = 1'b1;
        send(tlp, lane);
      end
    end
    for (int i = 0; i < 2; i++) begin
      egq_tlp tlp;
      tlp = new_tlp(i ? K_FC : K_FP, 200, 1'b1);
      while (tlp.beats.size() > 3) begin
        void'(tlp.beats.pop_back());
        void'(tlp.dw_counts.pop_back());
      end
      send(tlp, lane);
    end
  end
  wait_sent();
endtask

// random traffic on every queue, random alignment and idle halves, random credits and tags
task automatic test_random();
  int unsigned count;
  if (!$value$plusargs("count=%d", count)) count = 1500;
  return_credits = 1'b1;
  return_delay_max = 30;
  tag_random = 1'b1;
  log_gap_percent = 20;
  idle_percent = 25;
  give(0, 8, 120);
  give(1, 6, 0);
  give(2, 8, 120);
  for (int i = 0; i < count; i++) begin
    kind_e kind;
    int unsigned pick;
    egq_tlp tlp;
    pick = $urandom_range(99);
    kind = pick < 40 ? K_FP : pick < 55 ? K_FC : pick < 70 ? K_NP : pick < 85 ? K_LC : K_LP;
    case (kind)
      K_FP:
      tlp = new_tlp(kind, $urandom_range(3) == 0 ? 8 : $urandom_range(1, 128),
                    $urandom_range(9) == 0, $urandom_range(4) == 0);
      K_FC: tlp = new_tlp(kind, $urandom_range(3) == 0 ? 8 : $urandom_range(1, 128),
                          $urandom_range(9) == 0);
      K_LP: tlp = new_tlp(kind, side == 1 ? $urandom_range(1, 2) : $urandom_range(1, 64));
      default: tlp = new_tlp(kind, $urandom_range(2));
    endcase
    send(tlp);
    if ($urandom_range(3) == 0) wait_cycles($urandom_range(2));
  end
  wait_sent(200000);
endtask

task automatic run_test(string name);
  case (name)
    "latency": test_latency();
    "cut_through": test_cut_through();
    "two_starts": test_two_starts();
    "pairs": test_pairs();
    "credit_one": test_credit_one();
    "stamps": test_stamps();
    "containment": test_containment();
    "random": test_random();
    "link_down": test_link_down();
    "reset_sop": test_reset_sop();
    "containment_peer": test_containment_peer();
    "length_mismatch": test_length_mismatch();
    "backlog": test_backlog();
    "containment_local": test_containment_local();
    default: nk_report::fatal("tb", {"no x16 test ", name});
  endcase
endtask
