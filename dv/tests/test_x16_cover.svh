// Cases of the x16 build that the other tests left out of the cover points and the RTL
// coverage, one per +PART:
//
//   queues  two TLPs bound for H TX from each pair of its queues, given credit together
//   reads   a register write in the low half and a read of the same register in the high
//           half of one beat, for counters, the MSI-X table and the vector maps
//   held    writes and completions of two to five halves that arrive starting in the high
//           half and wait for H TX credit behind a one-half write

class test_x16_cover extends nk_x16_test;
  localparam int unsigned TIMEOUT = 300;
  int unsigned doorbell;
  int unsigned offset;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    string part;
    if (!$value$plusargs("PART=%s", part)) part = "queues";
    if (!need_x16()) return;
    setup();
    packed_rx(SIDE_C);
    packed_rx(SIDE_H);
    case (part)
      "queues": queue_pairs();
      "reads": reads_after_writes();
      "held": held_high();
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask

  // ---------------------------------------------------------------------------------------
  // two starts in one beat from each pair of queues

  task queue_pairs();
    string names[5] = '{"FP", "LP", "NP", "FC", "LC"};
    for (int first = 0; first < 5; first++)
      for (int second = first; second < 5; second++) begin
        // no two non-posted requests start in one beat
        if (first == 2 && second == 2) continue;
        env.phase = $sformatf("%s and %s toward H TX together", names[first], names[second]);
        pair(first, second);
      end
  endtask

  // Use up what the bridge holds of each class on H TX and grant nothing more. Chassis
  // writes take the posted credits, chassis reads the non-posted ones and host register
  // reads the completion ones.
  task starve_all();
    nk_tx_monitor monitor = env.monitor[SIDE_H];
    bit [31:0] value;
    longint held;
    monitor.withhold = 1;
    held = monitor.granted_hdr[CR_P] - monitor.charged_hdr[CR_P];
    for (longint i = 0; i < held; i++)
      env.send(SIDE_C, write_to(SIDE_C, 4, 64'(next_offset()), 1));
    held = monitor.granted_hdr[CR_NP] - monitor.charged_hdr[CR_NP];
    for (longint i = 0; i < held; i++)
      env.send(SIDE_C, read_from(SIDE_C, 4, 64'(next_offset()), 1));
    env.cycles(100);
    held = monitor.granted_hdr[CR_CPL] - monitor.charged_hdr[CR_CPL];
    for (longint i = 0; i < held; i++) env.reg_read(SIDE_H, R_ID, value);
    env.cycles(100);
    foreach (monitor.granted_hdr[kind])
      if (monitor.granted_hdr[kind] != monitor.charged_hdr[kind])
        nk_report::error(name, $sformatf("stimulus: %s credits of H TX left over",
                                         nk_cr_type_e'(kind)));
  endtask

  function int unsigned next_offset();
    offset = (offset + 1) % 4096;
    return offset * 64;
  endfunction

  // One TLP bound for H TX from the given queue: a chassis write, a doorbell ring by the
  // chassis (its MSI-X), a chassis read, a host read (its completion) and a host register
  // read (its answer). Each is 32 bytes or less, so that it fits in one half.
  function nk_tlp offer(int queue);
    nk_tlp tlp;
    side_e from = (queue < 3) ? SIDE_C : SIDE_H;
    case (queue)
      0: tlp = write_to(SIDE_C, 0, 64'h3_0000 + 64'(next_offset()), 8);
      1: begin
        tlp = reg_tlp(SIDE_C, R_DB_RING, 32'h1 << doorbell);
        doorbell = (doorbell + 1) % 24;
      end
      2: tlp = read_from(SIDE_C, 2, 64'h3_0000 + 64'(next_offset()), 8);
      3: tlp = read_from(SIDE_H, 2, 64'h3_0000 + 64'(next_offset()), 8);
      default: tlp = env.make_read(SIDE_H, env.cfg[SIDE_H].reg_bar_base + R_ID, 1,
                                   env.sw_rid(SIDE_H));
    endcase
    env.send(from, tlp);
    return tlp;
  endfunction

  // The later queue of the pair is filled first. A read or completion behind a posted write
  // that entered before it, and a bridge-made write behind a forwarded one, may not leave
  // in the same beat as that write, so the other order would only show the ordering rules.
  // Each offer is given time to reach its queue, the completion of a host read after the
  // chassis completer's latency.
  task pair(int first, int second);
    int queues[2] = '{second, first};
    nk_tlp tlps[2];
    starve_all();
    foreach (tlps[i]) begin
      tlps[i] = offer(queues[i]);
      env.cycles(400);
    end
    release_credits(SIDE_H);
    env.wait_idle();
    foreach (tlps[i]) begin
      if (tlps[i].rx_time < 0) nk_report::error(name, {env.phase, ": a TLP was never sent"});
      else if (queues[i] inside {0, 2} && tlps[i].forwarded_as == null)
        nk_report::error(name, {env.phase, ": a forwarded TLP never left H TX"});
      else if (queues[i] inside {3, 4} && !tlps[i].answered)
        nk_report::error(name, {env.phase, ": a host read got no answer"});
    end
    env.reg_write(SIDE_H, R_DB_STATUS, '1);
    env.wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------
  // a read behind a write to the same register in one beat

  // The read in the high half sees the write in the low half. The scoreboard checks every
  // value against the model, and the cases that the specification spells out are checked
  // here as well.
  task read_behind(side_e side, bit [15:0] register, bit [31:0] value, bit [31:0] expected,
                   bit [31:0] mask, string what);
    nk_tlp write = reg_tlp(side, register, value);
    nk_tlp read = env.make_read(side, env.cfg[side].reg_bar_base + register, 1, env.sw_rid(side));
    bit [31:0] seen;
    env.phase = {"write and read of ", what, " in one beat"};
    beat_at(side, write, read);
    wait_answered(read, env.phase);
    on_time(read, write.rx_time, 1, "read");
    if (read.answer == null || read.answer.payload.size() < 4) return;
    seen = {read.answer.payload[3], read.answer.payload[2], read.answer.payload[1],
            read.answer.payload[0]};
    if ((seen & mask) != (expected & mask))
      nk_report::error(name, $sformatf("%s: read %08h, expected %08h under mask %08h",
                                       env.phase, seen, expected, mask));
    env.wait_idle();
  endtask

  // A completion after its tag's expiry, so that LATE_CNT of the chassis tracker is not 0.
  task late_completion();
    nk_tlp read;
    nk_tlp request;
    nk_tlp answers[$];
    short_timeout(TIMEOUT);
    env.completer[SIDE_C].fixed_delays.push_back(-1);
    read = read_from(SIDE_H, 2, 64'h5800, 8);
    env.send(SIDE_H, read);
    wait_forwarded(read, "the silent read");
    request = env.completer[SIDE_C].requests[$];
    env.completer[SIDE_C].answer(request, answers);
    wait_answered(read, "the silent read", 4 * TIMEOUT);
    env.send(SIDE_C, answers[0]);
    env.wait_idle();
  endtask

  task reads_after_writes();
    nk_tlp write = write_to(SIDE_H, 0, 64'h5000, 8);
    nk_tlp read = read_from(SIDE_H, 2, 64'h5000, 8);
    bit [31:0] value;
    // counters that are not zero: a forwarded write, a forwarded read, a late completion
    env.send(SIDE_H, write);
    env.send(SIDE_H, read);
    env.wait_idle();
    late_completion();
    env.reg_read(SIDE_H, R_NPT_C + N_LATE_CNT, value);
    if (value == 0) nk_report::error(name, "stimulus: LATE_CNT of the chassis tracker is 0");

    // RC counters in the low and in the high dword of their quadword read 0
    read_behind(SIDE_H, R_CNT_H + 16'(4 * CNT_FWD_P), 0, 0, '1, "FWD_P");
    read_behind(SIDE_H, R_CNT_H + 16'(4 * CNT_FWD_NP), 0, 0, '1, "FWD_NP");
    read_behind(SIDE_H, R_NPT_C + N_LATE_CNT, 0, 0, '1, "LATE_CNT");

    // MSI-X table address of an entry and the vector of an even doorbell: the read returns
    // the new value, and both are put back
    read_behind(SIDE_H, R_MSIX_TABLE + 16'(16 * 5), MSIX_BASE[31:0] + 32'h100,
                MSIX_BASE[31:0] + 32'h100, 32'hFFFF_FFFC, "the address of MSI-X entry 5");
    env.reg_write(SIDE_H, R_MSIX_TABLE + 16'(16 * 5), MSIX_BASE[31:0] + 32'(16 * 5));
    read_behind(SIDE_H, R_MSIX_DB_VEC + 16'(4 * 6), 9, 9, 32'h1F, "DB_VEC[6]");
    env.reg_write(SIDE_H, R_MSIX_DB_VEC + 16'(4 * 6), 6);
    read_behind(SIDE_C, R_MSIX_SRC_VEC + 16'(4 * 2), 20, 20, 32'h1F, "SRC_VEC[2]");
    env.reg_write(SIDE_C, R_MSIX_SRC_VEC + 16'(4 * 2), 26);
    env.wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------
  // a TLP of several halves that arrived in the high half, sent from its queue

  // H TX gets credit again with a one-half write queued ahead of the long TLP, so the long
  // TLP can start in the high half behind it or in the low half of the next beat. Either
  // way its halves must leave back to back, which the TX monitor checks.
  task held_high();
    for (int completion = 0; completion < 2; completion++)
      for (int halves = 2; halves <= 5; halves++) begin
        int unsigned dwords = 16 * (halves - 1);
        nk_tlp first = write_to(SIDE_C, 0, 64'h6_0000 + 64'(next_offset()), 8);
        nk_tlp long_tlp;
        env.phase = $sformatf("a %0d-half %s from the high half, held by credit", halves,
                              completion ? "completion" : "write");
        if (completion) begin
          nk_tlp answers[$];
          env.completer[SIDE_C].split = 0;
          held_answer(read_from(SIDE_H, 2, 64'h6_8000 + 64'(next_offset()), dwords), answers);
          long_tlp = answers[0];
        end else long_tlp = write_to(SIDE_C, 0, 64'h7_0000 + 64'(next_offset()), dwords);
        if (long_tlp.halves() != halves)
          nk_report::fatal(name, $sformatf("stimulus: %0d halves, meant %0d", long_tlp.halves(),
                                           halves));
        starve_all();
        beat_at(SIDE_C, first, long_tlp);
        wait_sent(long_tlp, "the long TLP");
        env.cycles(100);
        release_credits(SIDE_H);
        env.wait_idle();
        on_time(long_tlp, first.rx_time, 1, "long TLP");
        if (first.forwarded_as == null || long_tlp.forwarded_as == null)
          nk_report::error(name, {env.phase, ": a TLP never left H TX"});
        else if (long_tlp.forwarded_as.tx_order() < first.forwarded_as.tx_order())
          nk_report::error(name, {env.phase, ": the TLP from the high half passed the low half's write"});
      end
  endtask
endclass
