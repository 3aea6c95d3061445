// Link down and containment by software at every beat of a long write or completion, and a
// link drop inside a tracked write followed by a cut

class test_dr1_beats extends nk_contain_test;
  localparam int unsigned DWORDS = 256;
  localparam int unsigned BEATS = 17;
  localparam int unsigned CPL_DELAY = 40;
  localparam int unsigned LEAD = 60;
  localparam int unsigned SETTLE = 80;
  localparam int unsigned ANSWER_WAIT = 4000;
  // A completion whose first beat is on C RX this many cycles or more before the CONTAIN
  // write is applied escapes the retirement, which is applied two cycles after that write.
  localparam int unsigned ESCAPE_BEATS = 4;
  // from this beat on the completion is already on H TX when the chassis link falls
  localparam int unsigned ON_TX_BEATS = 10;

  longint nullify_edge;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // 1,024-byte payloads and reads, one completion per read, host credit without limit
  task start_long();
    for (int side = 0; side < 2; side++) begin
      env.cfg[side].max_payload  = 3;
      env.cfg[side].max_read_req = 3;
    end
    nk_backpressure(env, SIDE_H, 0, 1);
    start();
    env.completer[SIDE_C].split = 0;
  endtask

  function nk_tlp contain_write(longint applied);
    bit [31:0] values[$];
    nk_tlp tlp;
    bit [31:0] value = 0;
    value[SIDE_C] = 1;
    values.push_back(value);
    tlp = env.make_write(SIDE_H, env.cfg[SIDE_H].reg_bar_base + R_ERR_CONTAIN, values,
                         env.sw_rid(SIDE_H));
    tlp.not_before = applied - 7;
    return tlp;
  endfunction

  // A host read of 1,024 bytes, answered by the chassis with one 17-beat completion whose
  // first beat is due CPL_DELAY cycles after the read left C TX.
  task long_read(bit [63:0] offset, output nk_tlp read, output nk_tlp cpl);
    int unsigned waited;
    env.completer[SIDE_C].fixed_sent.delete();
    env.completer[SIDE_C].fixed_delay = CPL_DELAY;
    read = read_toward(SIDE_H, offset, DWORDS);
    env.send(SIDE_H, read);
    while (env.completer[SIDE_C].fixed_sent.size() == 0) begin
      @(posedge env.sys.clk);
      if (++waited > ANSWER_WAIT) nk_report::fatal(name, "the long read never reached C TX");
    end
    env.completer[SIDE_C].fixed_delay = -1;
    cpl = env.completer[SIDE_C].fixed_sent.pop_front();
    if (env.completer[SIDE_C].fixed_sent.size() != 0 || cpl.beats() != BEATS)
      nk_report::error(name, "the long read was not answered with one 17-beat completion");
  endtask

  task wait_answer(nk_tlp read, string what);
    int unsigned waited;
    while (!read.answered) begin
      @(posedge env.sys.clk);
      if (++waited > ANSWER_WAIT) begin
        nk_report::error(name, {what, ": the host read got no answer"});
        return;
      end
    end
  endtask

  // Edge of the last beat of the next nullified TLP on H TX. Sampled after the edge's work,
  // when the cycle count still names that edge.
  task watch_nullify(int unsigned span);
    longint count_at_start = env.monitor[SIDE_H].nullified_count;
    nullify_edge = -1;
    fork
      begin
        repeat (span) begin
          @(negedge env.sys.clk);
          if (env.monitor[SIDE_H].nullified_count > count_at_start) begin
            nullify_edge = env.now();
            break;
          end
        end
      end
    join_none
  endtask

  function int unsigned nullified_since(longint count_at_start);
    return int'(env.monitor[SIDE_H].nullified_count - count_at_start);
  endfunction

  task read_host(bit [15:0] offset, output bit [31:0] value);
    env.reg_read(SIDE_H, offset, value);
  endtask

  task expect_delta(bit [15:0] offset, bit [31:0] start_value, int unsigned delta, string what);
    bit [31:0] value;
    read_host(offset, value);
    if (value - start_value != delta)
      nk_report::error(name, $sformatf("%s: %s moved by %0d, expected %0d", env.phase, what,
                                       value - start_value, delta));
  endtask

  // After the exit the chassis writes and reads the host and the host reads the chassis.
  task traffic_resumes(bit [63:0] offset);
    nk_tlp write = write_toward(SIDE_C, offset, 16);
    nk_tlp chassis_read = read_toward(SIDE_C, offset, 16);
    nk_tlp host_read = read_toward(SIDE_H, offset, 16);
    env.send(SIDE_C, write);
    env.send(SIDE_C, chassis_read);
    env.send(SIDE_H, host_read);
    env.wait_idle();
    if (write.forwarded_as == null)
      nk_report::error(name, {env.phase, ": a chassis write after the exit did not get through"});
    if (chassis_read.answer == null || chassis_read.answer.status != CPL_SC)
      nk_report::error(name, {env.phase, ": a chassis read after the exit was not answered"});
    if (host_read.answer == null || host_read.answer.status != CPL_SC)
      nk_report::error(name, {env.phase, ": a host read after the exit was not answered"});
  endtask

  // Case: the chassis link falls at beat k of the completion of a host read, which is cut
  // through to H TX from its tenth cycle. The completion never leaves whole and, once it has
  // started on H TX, leaves nullified. Containment then retires the tag with a CA for all
  // 1,024 bytes, after the nullified completion, counted as a timeout. The specification
  // gives no containment cycle for link down, and the testbench takes the cycle after the
  // one in which the link is seen low, as for a CONTAIN write applied then. So up to beat 3
  // the retirement is within five cycles of the first beat and the completion is late.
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
      longint nullified_before = env.monitor[SIDE_H].nullified_count;
      bit escapes = beat >= ESCAPE_BEATS;
      env.phase = $sformatf("chassis link down at completion beat %0d", beat);
      read_host(npt_block(SIDE_C) + N_TMO_CNT, timeouts);
      read_host(npt_block(SIDE_C) + N_LATE_CNT, late);
      read_host(R_ERR_CNT + 16'(4 * ERR_LINK_DOWN), link_errors);
      read_host(counter_reg(SIDE_C, CNT_FWD_CPL), forwarded);
      read_host(counter_reg(SIDE_C, CNT_DROP_CPL), dropped);
      long_read(64'(beat) * 64'h400, read, cpl);
      env.driver[SIDE_C].abort_tlp = cpl;
      env.driver[SIDE_C].abort_beat = beat;
      watch_nullify(CPL_DELAY + 4 * BEATS + SETTLE);
      wait_answer(read, env.phase);
      env.cycles(SETTLE);

      if (!cpl.aborted) nk_report::error(name, {env.phase, ": the completion was not cut"});
      if (cpl.forwarded_as != null)
        nk_report::error(name, {env.phase, ": the cut completion reached the host whole"});
      if (nullified_since(nullified_before) > 1)
        nk_report::error(name, {env.phase, ": more than one nullified TLP on H TX"});
      if (beat >= ON_TX_BEATS && nullified_since(nullified_before) != 1)
        nk_report::error(name, {env.phase, ": the completion had started on H TX but did not ",
                                "leave nullified"});
      if (read.answer == null || read.answer.status != CPL_CA || read.answer.has_data() ||
          read.answer.byte_count != 12'(4 * DWORDS))
        nk_report::error(name, {env.phase, ": the read did not end with a CA for 1,024 bytes: ",
                                (read.answer == null) ? "none" : read.answer.sprint()});
      else if (nullify_edge >= 0 && read.answer.tx_time <= nullify_edge)
        nk_report::error(name, $sformatf(
                         "%s: the CA started at %0d, before the nullified completion ended at %0d",
                         env.phase, read.answer.tx_time, nullify_edge));

      env.set_link(SIDE_C, 1);
      env.wait_credits();
      env.leave_containment(SIDE_H, SIDE_C);
      expect_delta(npt_block(SIDE_C) + N_TMO_CNT, timeouts, 1, "TMO_CNT toward C");
      expect_delta(npt_block(SIDE_C) + N_LATE_CNT, late, !escapes, "LATE_CNT toward C");
      expect_delta(R_ERR_CNT + 16'(4 * ERR_LINK_DOWN), link_errors, 1, "ERR_CNT of link down");
      expect_delta(counter_reg(SIDE_C, CNT_FWD_CPL), forwarded, escapes, "FWD_CPL of C");
      expect_delta(counter_reg(SIDE_C, CNT_DROP_CPL), dropped, !escapes, "DROP_CPL of C");
      read_host(npt_block(SIDE_C) + N_LIVE, live);
      if (live != 0) nk_report::error(name, $sformatf("%s: %0d tags live after the exit",
                                                      env.phase, live));
      env.check_error_registers();
      traffic_resumes(64'h8000 + 64'(beat) * 64'h100);
    end
  endtask

  // Case: the host contains the chassis with a CONTAIN write applied in the cycle of beat k
  // of a 17-beat chassis write, k = 0 being its first beat and k = 17 the cycle after its
  // last. Only a TLP whose first beat is on C RX in that cycle or later arrives from a
  // contained side, so the write is dropped at k = 0 and leaves whole from k = 1 on.
  task contain_in_write();
    bit [31:0] contained_drops;
    bit [31:0] forwarded;
    bit [31:0] dropped;
    for (int beat = 0; beat <= BEATS; beat++) begin
      nk_tlp write;
      nk_tlp request;
      longint first_edge;
      env.phase = $sformatf("chassis contained at write beat %0d", beat);
      read_host(R_ERR_CNT + 16'(4 * ERR_CONTAINED_DROP), contained_drops);
      read_host(counter_reg(SIDE_C, CNT_FWD_P), forwarded);
      read_host(counter_reg(SIDE_C, CNT_DROP_P), dropped);
      first_edge = env.now() + LEAD;
      write = write_toward(SIDE_C, 64'h1_0000 + 64'(beat) * 64'h400, DWORDS);
      write.not_before = first_edge;
      request = contain_write(first_edge + beat);
      env.send(SIDE_C, write);
      env.send(SIDE_H, request);
      env.cycles(LEAD + BEATS + SETTLE);

      if (write.rx_time != first_edge || request.rx_time + 7 != first_edge + beat)
        nk_report::error(name, $sformatf(
                         "%s: write on C RX at %0d and CONTAIN applied at %0d, planned %0d and %0d",
                         env.phase, write.rx_time, request.rx_time + 7, first_edge,
                         first_edge + beat));
      if (beat == 0 && write.forwarded_as != null)
        nk_report::error(name, {env.phase, ": a write from the contained chassis was forwarded"});
      if (beat > 0 && write.forwarded_as == null)
        nk_report::error(name, {env.phase, ": the write begun before containment did not ",
                                "leave whole"});
      expect_delta(R_ERR_CNT + 16'(4 * ERR_CONTAINED_DROP), contained_drops, beat == 0,
                   "ERR_CNT of contained drops");
      expect_delta(counter_reg(SIDE_C, CNT_FWD_P), forwarded, beat != 0, "FWD_P of C");
      expect_delta(counter_reg(SIDE_C, CNT_DROP_P), dropped, beat == 0, "DROP_P of C");

      env.leave_containment(SIDE_H, SIDE_C);
      env.check_error_registers();
      traffic_resumes(64'h8000 + 64'(beat) * 64'h100);
    end
  endtask

  // Case: as above for the 17-beat completion of a host read, with that read the only one
  // live. From k = 0 the completion arrives from a contained side, from k = 1 to 3 its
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
      longint nullified_before = env.monitor[SIDE_H].nullified_count;
      bit escapes = beat >= ESCAPE_BEATS;
      env.phase = $sformatf("chassis contained at completion beat %0d", beat);
      read_host(npt_block(SIDE_C) + N_TMO_CNT, timeouts);
      read_host(npt_block(SIDE_C) + N_LATE_CNT, late);
      read_host(R_ERR_CNT + 16'(4 * ERR_CONTAINED_DROP), contained_drops);
      read_host(counter_reg(SIDE_C, CNT_FWD_CPL), forwarded);
      read_host(counter_reg(SIDE_C, CNT_DROP_CPL), dropped);
      long_read(64'(beat) * 64'h400, read, cpl);
      request = contain_write(cpl.not_before + beat);
      env.send(SIDE_H, request);
      wait_answer(read, env.phase);
      env.cycles(SETTLE);

      if (cpl.rx_time != cpl.not_before || request.rx_time + 7 != cpl.not_before + beat)
        nk_report::error(name, $sformatf(
                         "%s: completion on C RX at %0d and CONTAIN applied at %0d, planned %0d and %0d",
                         env.phase, cpl.rx_time, request.rx_time + 7, cpl.not_before,
                         cpl.not_before + beat));
      if (nullified_since(nullified_before) != 0)
        nk_report::error(name, {env.phase, ": a nullified TLP on H TX"});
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
      expect_delta(npt_block(SIDE_C) + N_TMO_CNT, timeouts, !escapes, "TMO_CNT toward C");
      expect_delta(npt_block(SIDE_C) + N_LATE_CNT, late, beat > 0 && !escapes,
                   "LATE_CNT toward C");
      expect_delta(R_ERR_CNT + 16'(4 * ERR_CONTAINED_DROP), contained_drops, beat == 0,
                   "ERR_CNT of contained drops");
      expect_delta(counter_reg(SIDE_C, CNT_DROP_CPL), dropped, !escapes, "DROP_CPL of C");
      expect_delta(counter_reg(SIDE_C, CNT_FWD_CPL), forwarded, escapes, "FWD_CPL of C");

      env.leave_containment(SIDE_H, SIDE_C);
      env.check_error_registers();
      traffic_resumes(64'h8000 + 64'(beat) * 64'h100);
    end
  endtask

  virtual task run();
    string part;
    if (!$value$plusargs("PART=%s", part)) part = "link_down";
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
// cuts the write's guest while the link is still down. The epoch must complete, with its
// producer index, completion record and epoch interrupt on H TX within the requirements'
// 1,500 cycles of the cut and without overflow, and the write's page is in the log only
// when a short write before it dirtied the same page. Guests 0 and 2 take turns.
class test_tracked_link_cut extends nk_guest_test;
  localparam int unsigned DWORDS = 256;
  localparam int unsigned BEATS = 17;
  localparam int TRACKED_WINDOW = 1;
  localparam int unsigned LONG_PAGE = 5;
  localparam int unsigned OTHER_PAGE = 9;
  localparam int unsigned CUT_DELAY = 20;
  localparam int unsigned DRAIN_LIMIT = 1500;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function bit written(nk_tlp write);
    return write.forwarded_as != null;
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

    for (int beat = 1; beat < BEATS; beat++) begin
      int unsigned g = (beat % 4 < 2) ? 0 : 2;
      bit same_page = beat % 2;
      int unsigned region = beat;
      int unsigned number = guest(g).epoch;
      nk_tlp other;
      nk_tlp earlier;
      nk_tlp cut_short;
      nk_epoch_log log;
      longint took;
      env.phase = $sformatf("guest %0d write cut by link down at beat %0d", g, beat);
      other = guest_write(g, TRACKED_WINDOW, region, OTHER_PAGE);
      env.send(SIDE_C, other);
      if (same_page) begin
        earlier = guest_write(g, TRACKED_WINDOW, region, LONG_PAGE);
        env.send(SIDE_C, earlier);
      end
      cut_short = guest_write(g, TRACKED_WINDOW, region, LONG_PAGE, DWORDS);
      env.driver[SIDE_C].abort_tlp = cut_short;
      env.driver[SIDE_C].abort_beat = beat;
      env.send(SIDE_C, cut_short);
      while (env.driver[SIDE_C].link_target) @(posedge env.sys.clk);
      env.cycles(CUT_DELAY);

      env.phase = $sformatf("guest %0d cut after link down at beat %0d", g, beat);
      env.reg_write(SIDE_H, trk_reg(g, R_CUT), 1);
      wait_epoch(g, number);
      log = log_of(g, number);
      if (!cut_short.aborted || written(cut_short))
        nk_report::error(name, {env.phase, ": the long write was not cut short"});
      if (log == null || !log.seen_pidx || !log.seen_crec || !log.seen_msix) begin
        nk_report::error(name, $sformatf("%s: epoch %0d did not complete (index %0d, record %0d, interrupt %0d)",
                                         env.phase, number, log != null && log.seen_pidx,
                                         log != null && log.seen_crec,
                                         log != null && log.seen_msix));
      end else begin
        took = completion_cycles(log);
        nk_report::info(name, $sformatf("%s: epoch %0d complete %0d cycles after its cut",
                                        env.phase, number, took));
        if (took > DRAIN_LIMIT)
          nk_report::error(name, $sformatf("%s: epoch %0d took %0d cycles, limit %0d", env.phase,
                                           number, took, DRAIN_LIMIT));
        if (log.declared_overflow)
          nk_report::error(name, {env.phase, ": the completion record declares overflow"});
        if (!page_reported(g, number, TRACKED_WINDOW, host_page(TRACKED_WINDOW, region,
                                                                OTHER_PAGE)))
          nk_report::error(name, {env.phase, ": the page of the short write is not in the log"});
        if (page_reported(g, number, TRACKED_WINDOW, host_page(TRACKED_WINDOW, region,
                                                               LONG_PAGE)) != same_page)
          nk_report::error(name, $sformatf("%s: the long write's page is %s the log", env.phase,
                                           same_page ? "missing from" : "in"));
      end

      env.phase = $sformatf("chassis back after link down at beat %0d", beat);
      env.set_link(SIDE_C, 1);
      env.wait_credits();
      env.leave_containment(SIDE_H, SIDE_C);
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
