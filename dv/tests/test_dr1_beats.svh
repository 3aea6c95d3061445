// Link down and containment by software at every beat of a long write or completion, and a
// link drop inside a tracked write followed by a cut

// The side whose TLPs are cut or contained is the chassis, or the host with +SIDE=h. Its
// peer sends the reads, writes CONTAIN and reads every register. With +HELD the cut
// completion waits on the peer's TX behind a write that has no posted credit.
class test_dr1_beats extends nk_contain_test;
  localparam int unsigned DWORDS = 256;
  localparam int unsigned BEATS = 17;
  localparam int unsigned CPL_DELAY = 40;
  localparam int unsigned LEAD = 60;
  localparam int unsigned SETTLE = 80;
  localparam int unsigned ANSWER_WAIT = 4000;
  // A completion whose first beat is on RX this many cycles or more before the CONTAIN
  // write is applied escapes the retirement, which is applied two cycles after that write.
  localparam int unsigned ESCAPE_BEATS = 4;
  // from this beat on the completion is already on the peer's TX when the link falls
  localparam int unsigned ON_TX_BEATS = 10;
  localparam int unsigned HOLD = 200;

  side_e side = SIDE_C;
  side_e peer = SIDE_H;
  bit held;
  longint nullify_edge;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // 1,024-byte payloads and reads, one completion per read, TX credit without limit but on
  // a held port
  task start_long();
    for (int s = 0; s < 2; s++) begin
      env.cfg[s].max_payload  = 3;
      env.cfg[s].max_read_req = 3;
    end
    nk_backpressure(env, SIDE_H, 0, 1);
    nk_backpressure(env, SIDE_C, 0, 1);
    if (held) nk_backpressure(env, peer, 0);
    start();
    env.completer[SIDE_H].split = 0;
    env.completer[SIDE_C].split = 0;
  endtask

  function nk_tlp contain_write(longint applied);
    bit [31:0] values[$];
    nk_tlp tlp;
    bit [31:0] value = 0;
    value[side] = 1;
    values.push_back(value);
    tlp = env.make_write(peer, env.cfg[peer].reg_bar_base + R_ERR_CONTAIN, values,
                         env.sw_rid(peer));
    tlp.not_before = applied - 7;
    return tlp;
  endfunction

  // A read of 1,024 bytes from the peer, answered with one 17-beat completion whose first
  // beat is due CPL_DELAY cycles after the read left the side's TX.
  task long_read(bit [63:0] offset, output nk_tlp read, output nk_tlp cpl);
    int unsigned waited;
    env.completer[side].fixed_sent.delete();
    env.completer[side].fixed_delay = CPL_DELAY;
    read = read_toward(peer, offset, DWORDS);
    env.send(peer, read);
    while (env.completer[side].fixed_sent.size() == 0) begin
      @(posedge env.sys.clk);
      if (++waited > ANSWER_WAIT) nk_report::fatal(name, "the long read was never forwarded");
    end
    env.completer[side].fixed_delay = -1;
    cpl = env.completer[side].fixed_sent.pop_front();
    if (env.completer[side].fixed_sent.size() != 0 || cpl.beats() != BEATS)
      nk_report::error(name, "the long read was not answered with one 17-beat completion");
  endtask

  task wait_answer(nk_tlp read);
    int unsigned waited;
    while (!read.answered) begin
      @(posedge env.sys.clk);
      if (++waited > ANSWER_WAIT) begin
        nk_report::error(name, {env.phase, ": the long read got no answer"});
        return;
      end
    end
  endtask

  // Edge of the last beat of the next nullified TLP on the peer's TX. Sampled after the
  // edge's work, when the cycle count still names that edge.
  task watch_nullify(int unsigned span);
    longint count_at_start = env.monitor[peer].nullified_count;
    nullify_edge = -1;
    fork
      begin
        repeat (span) begin
          @(negedge env.sys.clk);
          if (env.monitor[peer].nullified_count > count_at_start) begin
            nullify_edge = env.now();
            break;
          end
        end
      end
    join_none
  endtask

  function int unsigned nullified_since(longint count_at_start);
    return int'(env.monitor[peer].nullified_count - count_at_start);
  endfunction

  task read_register(bit [15:0] offset, output bit [31:0] value);
    env.reg_read(peer, offset, value);
  endtask

  task expect_delta(bit [15:0] offset, bit [31:0] start_value, int unsigned delta, string what);
    bit [31:0] value;
    read_register(offset, value);
    if (value - start_value != delta)
      nk_report::error(name, $sformatf("%s: %s moved by %0d, expected %0d", env.phase, what,
                                       value - start_value, delta));
  endtask

  function string counter_name(string counter);
    return {counter, " of ", side_name(side)};
  endfunction

  // After the exit each side writes and reads the other.
  task traffic_resumes(bit [63:0] offset);
    nk_tlp write[2];
    nk_tlp read[2];
    for (int s = 0; s < 2; s++) begin
      write[s] = write_toward(side_e'(s), offset, 16);
      read[s] = read_toward(side_e'(s), offset, 16);
      env.send(side_e'(s), write[s]);
      env.send(side_e'(s), read[s]);
    end
    env.wait_idle();
    for (int s = 0; s < 2; s++) begin
      if (write[s].forwarded_as == null)
        nk_report::error(name, {env.phase, ": a write from ", side_name(side_e'(s)),
                                " after the exit did not get through"});
      if (read[s].answer == null || read[s].answer.status != CPL_SC)
        nk_report::error(name, {env.phase, ": a read from ", side_name(side_e'(s)),
                                " after the exit was not answered"});
    end
  endtask

  // Case: the side's link falls at beat k of the completion of the peer's read, which is cut
  // through to the peer's TX from its tenth cycle. The completion never leaves whole and,
  // once it has started on TX, leaves nullified. Containment then retires the tag with a CA
  // for all 1,024 bytes, after the nullified completion, counted as a timeout. The
  // specification gives no containment cycle for link down, and the testbench takes the
  // cycle after the one in which the link is seen low, as for a CONTAIN write applied then.
  // So up to beat 3 the retirement is within five cycles of the first beat and the
  // completion is late.
  task link_down_in_completion();
    bit [31:0] timeouts;
    bit [31:0] late;
    bit [31:0] link_errors;
    bit [31:0] live;
    bit [31:0] forwarded;
    bit [31:0] dropped;
    for (int beat = 1; beat < BEATS; beat++) begin
      nk_tlp read;
      nk_tlp cpl;
      longint nullified_before = env.monitor[peer].nullified_count;
      bit escapes = beat >= ESCAPE_BEATS;
      env.phase = $sformatf("%s link down at completion beat %0d", side_name(side), beat);
      read_register(npt_block(side) + N_TMO_CNT, timeouts);
      read_register(npt_block(side) + N_LATE_CNT, late);
      read_register(R_ERR_CNT + 16'(4 * ERR_LINK_DOWN), link_errors);
      read_register(counter_reg(side, CNT_FWD_CPL), forwarded);
      read_register(counter_reg(side, CNT_DROP_CPL), dropped);
      if (held) begin
        starve_posted(peer);
        env.send(side, write_toward(side, 64'h2_0000 + 64'(beat) * 64'h40, 16));
      end
      long_read(64'(beat) * 64'h400, read, cpl);
      env.driver[side].abort_tlp = cpl;
      env.driver[side].abort_beat = beat;
      watch_nullify(CPL_DELAY + HOLD + 4 * BEATS + SETTLE);
      if (held) begin
        env.cycles(HOLD);
        if (env.monitor[peer].nullified_count != nullified_before || read.answered)
          nk_report::error(name, {env.phase, ": a TLP left while the port was held"});
        release_posted(peer);
      end
      wait_answer(read);
      env.cycles(SETTLE);

      nk_report::info(name, $sformatf("%s: the completion %s, answer on TX at %0d", env.phase,
                                      (nullify_edge >= 0) ? $sformatf(
                                          "left nullified by %0d", nullify_edge) :
                                          "was dropped", read.answered && read.answer != null ?
                                          read.answer.tx_time : -1));
      if (!cpl.aborted) nk_report::error(name, {env.phase, ": the completion was not cut"});
      if (cpl.forwarded_as != null)
        nk_report::error(name, {env.phase, ": the cut completion left whole"});
      if (nullified_since(nullified_before) > 1)
        nk_report::error(name, {env.phase, ": more than one nullified TLP"});
      if (!held && beat >= ON_TX_BEATS && nullified_since(nullified_before) != 1)
        nk_report::error(name, {env.phase, ": the completion had started on TX but did not ",
                                "leave nullified"});
      if (read.answer == null || read.answer.status != CPL_CA || read.answer.has_data() ||
          read.answer.byte_count != 12'(4 * DWORDS))
        nk_report::error(name, {env.phase, ": the read did not end with a CA for 1,024 bytes: ",
                                (read.answer == null) ? "none" : read.answer.sprint()});
      else if (nullify_edge >= 0 && read.answer.tx_time <= nullify_edge)
        nk_report::error(name, $sformatf(
                         "%s: the CA started at %0d, before the nullified completion ended at %0d",
                         env.phase, read.answer.tx_time, nullify_edge));

      env.set_link(side, 1);
      env.wait_credits();
      env.leave_containment(peer, side);
      expect_delta(npt_block(side) + N_TMO_CNT, timeouts, 1, "TMO_CNT");
      expect_delta(npt_block(side) + N_LATE_CNT, late, !escapes, "LATE_CNT");
      expect_delta(R_ERR_CNT + 16'(4 * ERR_LINK_DOWN), link_errors, 1, "ERR_CNT of link down");
      expect_delta(counter_reg(side, CNT_FWD_CPL), forwarded, escapes, counter_name("FWD_CPL"));
      expect_delta(counter_reg(side, CNT_DROP_CPL), dropped, !escapes, counter_name("DROP_CPL"));
      read_register(npt_block(side) + N_LIVE, live);
      if (live != 0) nk_report::error(name, $sformatf("%s: %0d tags live after the exit",
                                                      env.phase, live));
      env.check_error_registers(peer);
      traffic_resumes(64'h8000 + 64'(beat) * 64'h100);
    end
  endtask

  // Case: the peer contains the side with a CONTAIN write applied in the cycle of beat k of
  // a 17-beat write from the side, k = 0 being its first beat and k = 17 the cycle after its
  // last. Only a TLP whose first beat is on RX in that cycle or later arrives from a
  // contained side, so the write is dropped at k = 0 and leaves whole from k = 1 on.
  task contain_in_write();
    bit [31:0] contained_drops;
    bit [31:0] forwarded;
    bit [31:0] dropped;
    for (int beat = 0; beat <= BEATS; beat++) begin
      nk_tlp write;
      nk_tlp request;
      longint first_edge;
      env.phase = $sformatf("%s contained at write beat %0d", side_name(side), beat);
      read_register(R_ERR_CNT + 16'(4 * ERR_CONTAINED_DROP), contained_drops);
      read_register(counter_reg(side, CNT_FWD_P), forwarded);
      read_register(counter_reg(side, CNT_DROP_P), dropped);
      first_edge = env.now() + LEAD;
      write = write_toward(side, 64'h1_0000 + 64'(beat) * 64'h400, DWORDS);
      write.not_before = first_edge;
      request = contain_write(first_edge + beat);
      env.send(side, write);
      env.send(peer, request);
      env.cycles(LEAD + BEATS + SETTLE);

      if (write.rx_time != first_edge || request.rx_time + 7 != first_edge + beat)
        nk_report::error(name, $sformatf(
                         "%s: write on RX at %0d and CONTAIN applied at %0d, planned %0d and %0d",
                         env.phase, write.rx_time, request.rx_time + 7, first_edge,
                         first_edge + beat));
      if (beat == 0 && write.forwarded_as != null)
        nk_report::error(name, {env.phase, ": a write from the contained side was forwarded"});
      if (beat > 0 && write.forwarded_as == null)
        nk_report::error(name, {env.phase, ": the write begun before containment did not ",
                                "leave whole"});
      expect_delta(R_ERR_CNT + 16'(4 * ERR_CONTAINED_DROP), contained_drops, beat == 0,
                   "ERR_CNT of contained drops");
      expect_delta(counter_reg(side, CNT_FWD_P), forwarded, beat != 0, counter_name("FWD_P"));
      expect_delta(counter_reg(side, CNT_DROP_P), dropped, beat == 0, counter_name("DROP_P"));

      env.leave_containment(peer, side);
      env.check_error_registers(peer);
      traffic_resumes(64'h8000 + 64'(beat) * 64'h100);
    end
  endtask

  // Case: as above for the 17-beat completion of the peer's read, with that read the only
  // one live. At k = 0 the completion arrives from a contained side, from k = 1 to 3 its
  // first beat is within five cycles of the retirement, so it is late, and both end the
  // read with a CA for all 1,024 bytes. From k = 4 on the retirement finds the completion
  // between its first and last beat, and it ends the read.
  task contain_in_completion();
    bit [31:0] timeouts;
    bit [31:0] late;
    bit [31:0] contained_drops;
    bit [31:0] forwarded;
    bit [31:0] dropped;
    for (int beat = 0; beat <= BEATS; beat++) begin
      nk_tlp read;
      nk_tlp cpl;
      nk_tlp request;
      longint nullified_before = env.monitor[peer].nullified_count;
      bit escapes = beat >= ESCAPE_BEATS;
      env.phase = $sformatf("%s contained at completion beat %0d", side_name(side), beat);
      read_register(npt_block(side) + N_TMO_CNT, timeouts);
      read_register(npt_block(side) + N_LATE_CNT, late);
      read_register(R_ERR_CNT + 16'(4 * ERR_CONTAINED_DROP), contained_drops);
      read_register(counter_reg(side, CNT_FWD_CPL), forwarded);
      read_register(counter_reg(side, CNT_DROP_CPL), dropped);
      long_read(64'(beat) * 64'h400, read, cpl);
      request = contain_write(cpl.not_before + beat);
      env.send(peer, request);
      wait_answer(read);
      env.cycles(SETTLE);

      if (cpl.rx_time != cpl.not_before || request.rx_time + 7 != cpl.not_before + beat)
        nk_report::error(name, $sformatf(
                         "%s: completion on RX at %0d and CONTAIN applied at %0d, planned %0d and %0d",
                         env.phase, cpl.rx_time, request.rx_time + 7, cpl.not_before,
                         cpl.not_before + beat));
      if (nullified_since(nullified_before) != 0)
        nk_report::error(name, {env.phase, ": a TLP left nullified"});
      if (escapes) begin
        if (cpl.forwarded_as == null || read.answer != cpl.forwarded_as)
          nk_report::error(name, {env.phase, ": the completion did not end the read: ",
                                  (read.answer == null) ? "no answer" : read.answer.sprint()});
      end else begin
        if (cpl.forwarded_as != null)
          nk_report::error(name, {env.phase, ": the completion was forwarded"});
        if (read.answer == null || read.answer.status != CPL_CA || read.answer.has_data() ||
            read.answer.byte_count != 12'(4 * DWORDS))
          nk_report::error(name, {env.phase, ": the read did not end with a CA for 1,024 ",
                                  "bytes: ", (read.answer == null) ? "none" :
                                  read.answer.sprint()});
      end
      expect_delta(npt_block(side) + N_TMO_CNT, timeouts, !escapes, "TMO_CNT");
      expect_delta(npt_block(side) + N_LATE_CNT, late, beat > 0 && !escapes, "LATE_CNT");
      expect_delta(R_ERR_CNT + 16'(4 * ERR_CONTAINED_DROP), contained_drops, beat == 0,
                   "ERR_CNT of contained drops");
      expect_delta(counter_reg(side, CNT_DROP_CPL), dropped, !escapes, counter_name("DROP_CPL"));
      expect_delta(counter_reg(side, CNT_FWD_CPL), forwarded, escapes, counter_name("FWD_CPL"));

      env.leave_containment(peer, side);
      env.check_error_registers(peer);
      traffic_resumes(64'h8000 + 64'(beat) * 64'h100);
    end
  endtask

  virtual task run();
    string part;
    string chosen;
    if (!$value$plusargs("PART=%s", part)) part = "link_down";
    if ($value$plusargs("SIDE=%s", chosen) && chosen == "h") begin
      side = SIDE_H;
      peer = SIDE_C;
    end
    held = $test$plusargs("HELD");
    start_long();
    case (part)
      "link_down": link_down_in_completion();
      "write": contain_in_write();
      "completion": contain_in_completion();
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask
endclass

// Case: a 17-beat tracked chassis write is cut by a chassis link drop at beat k, and the host
// cuts the write's guest one cycle before the link is seen low, in that cycle, one cycle
// after it or 20 cycles after it. The epoch must complete, with its producer index,
// completion record and epoch interrupt on H TX within the requirements' 1,500 cycles of
// the cut and without overflow, and the write's page is in the log only when a one-dword
// write before it dirtied the same page. Guests 0 and 2 take turns.
class test_tracked_link_cut extends nk_guest_test;
  localparam int unsigned DWORDS = 256;
  localparam int unsigned BEATS = 17;
  localparam int TRACKED_WINDOW = 1;
  localparam int unsigned LONG_PAGE = 5;
  localparam int unsigned OTHER_PAGE = 9;
  localparam int unsigned LEAD = 60;
  localparam int CUT_OFFSETS[4] = '{-1, 0, 1, 20};
  localparam int unsigned DRAIN_LIMIT = 1500;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  task wait_epoch(int unsigned g, int unsigned number);
    nk_epoch_log log;
    int unsigned waited;
    do begin
      @(posedge env.sys.clk);
      log = log_of(g, number);
      if (++waited > 4 * DRAIN_LIMIT) return;
    end while (log == null || !log.seen_crec || !log.seen_msix);
  endtask

  task check_epoch(int unsigned g, int unsigned number, int unsigned region, bit same_page);
    nk_epoch_log log = log_of(g, number);
    longint took;
    if (log == null || !log.seen_pidx || !log.seen_crec || !log.seen_msix) begin
      nk_report::error(name, $sformatf(
                       "%s: epoch %0d did not complete (index %0d, record %0d, interrupt %0d)",
                       env.phase, number, log != null && log.seen_pidx,
                       log != null && log.seen_crec, log != null && log.seen_msix));
      return;
    end
    took = completion_cycles(log);
    nk_report::info(name, $sformatf("%s: epoch %0d complete %0d cycles after its cut", env.phase,
                                    number, took));
    if (took > DRAIN_LIMIT)
      nk_report::error(name, $sformatf("%s: epoch %0d took %0d cycles, limit %0d", env.phase,
                                       number, took, DRAIN_LIMIT));
    if (log.declared_overflow)
      nk_report::error(name, {env.phase, ": the completion record declares overflow"});
    if (!page_reported(g, number, TRACKED_WINDOW, host_page(TRACKED_WINDOW, region, OTHER_PAGE)))
      nk_report::error(name, {env.phase, ": the page of the one-dword write is not in the log"});
    if (page_reported(g, number, TRACKED_WINDOW, host_page(TRACKED_WINDOW, region, LONG_PAGE)) !=
        same_page)
      nk_report::error(name, $sformatf("%s: the cut write's page is %s the log", env.phase,
                                       same_page ? "missing from" : "in"));
  endtask

  virtual task run();
    if (!env.tracker_en) begin
      nk_report::error(name, "needs the tracker");
      return;
    end
    for (int side = 0; side < 2; side++) begin
      env.cfg[side].max_payload  = 3;
      env.cfg[side].max_read_req = 3;
    end
    nk_backpressure(env, SIDE_H, 0, 1);
    setup(8'b0000_0101);

    foreach (CUT_OFFSETS[index]) begin
      for (int beat = 1; beat < BEATS; beat++) begin
        int unsigned g = (beat % 4 < 2) ? 0 : 2;
        bit same_page = (beat + index) % 2;
        int unsigned region = 4 * beat + index;
        int unsigned number = guest(g).epoch;
        longint first_edge;
        longint drop_edge;
        nk_tlp cut_short;
        nk_tlp cut;
        env.phase = $sformatf("guest %0d cut %0d cycles after a link drop at beat %0d", g,
                              CUT_OFFSETS[index], beat);
        env.send(SIDE_C, guest_write(g, TRACKED_WINDOW, region, OTHER_PAGE));
        if (same_page) env.send(SIDE_C, guest_write(g, TRACKED_WINDOW, region, LONG_PAGE));
        first_edge = env.now() + LEAD;
        drop_edge = first_edge + beat;
        cut_short = guest_write(g, TRACKED_WINDOW, region, LONG_PAGE, DWORDS);
        cut_short.not_before = first_edge;
        cut = timed_write(trk_reg(g, R_CUT), 1, drop_edge + CUT_OFFSETS[index]);
        env.driver[SIDE_C].abort_tlp = cut_short;
        env.driver[SIDE_C].abort_beat = beat;
        env.send(SIDE_C, cut_short);
        env.send(SIDE_H, cut);
        wait_epoch(g, number);

        if (cut_short.rx_time != first_edge || cut.rx_time + 7 != drop_edge + CUT_OFFSETS[index])
          nk_report::error(name, $sformatf(
                           "%s: write on C RX at %0d and cut applied at %0d, planned %0d and %0d",
                           env.phase, cut_short.rx_time, cut.rx_time + 7, first_edge,
                           drop_edge + CUT_OFFSETS[index]));
        if (!cut_short.aborted || cut_short.forwarded_as != null)
          nk_report::error(name, {env.phase, ": the long write was not cut short"});
        check_epoch(g, number, region, same_page);

        env.set_link(SIDE_C, 1);
        env.wait_credits();
        env.leave_containment(SIDE_H, SIDE_C);
      end
    end

    env.phase = "tracking goes on";
    for (int g = 0; g < 3; g += 2) begin
      int unsigned number = guest(g).epoch;
      nk_tlp write = guest_write(g, TRACKED_WINDOW, 100 + g, LONG_PAGE, DWORDS);
      env.send(SIDE_C, write);
      env.wait_idle();
      cut_guests(8'(1 << g));
      if (!page_reported(g, number, TRACKED_WINDOW, host_page(TRACKED_WINDOW, 100 + g,
                                                              LONG_PAGE)))
        nk_report::error(name, $sformatf("guest %0d: a whole write after the drops is not logged",
                                         g));
    end
  endtask
endclass
