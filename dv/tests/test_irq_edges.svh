// Interrupts raised once per status: a source that stays set sends one message, and records
// and messages take turns in H TX's LP queue.

class nk_irq_test extends nk_test;
  nk_window_plan plan;
  localparam bit [15:0] WRITER = 16'h02B0;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  task setup(int unsigned ring_slots = 4096);
    plan = new();
    plan.widen_tracked();
    nk_backpressure(env, SIDE_H, 0, 1);
    bring_up(0);
    if (env.tracker_en) env.program_tracker(ring_slots);
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
  endtask

  function int vector_of(side_e side, irq_src_e source);
    return env.model.src_vec[side][source][4:0];
  endfunction

  // one-dword tracked write into page p of region r of a tracked chassis window
  function void send_tracked(int unsigned region, int unsigned page, int window = 1);
    bit [31:0] one[$];
    one.push_back(region * 512 + page);
    env.send(SIDE_C, env.make_write(SIDE_C, plan.address(SIDE_C, window, 64'(region) * 64'h20_0000 +
                                                         64'(page) * 64'h1000), one, WRITER));
  endfunction

  // every word of a region's bitmap nonzero, so each region takes a full record
  function void dirty_dense(int unsigned first, int unsigned regions, int window = 1);
    for (int region = first; region < first + regions; region++)
      for (int word = 0; word < 8; word++) send_tracked(region, 64 * word + region % 64, window);
  endfunction

  task wait_drained(int unsigned limit = 100000);
    int unsigned waited;
    while (env.model.trk.draining()) begin
      @(posedge env.sys.clk);
      if (++waited > limit) nk_report::fatal(name, "epoch never completed");
    end
  endtask

  // a cut of guest 0, once it has fired in the model
  task cut_now(side_e from = SIDE_H);
    int unsigned cuts = env.model.trk.epoch;
    env.reg_write(from, R_CUT, 1);
    while (env.model.trk.epoch == cuts) @(posedge env.sys.clk);
  endtask

  // until guest 0's epoch number has its completion record and epoch message on H TX
  task wait_completed(int unsigned number, int unsigned limit);
    int unsigned waited;
    while (!(env.model.trk.logs.exists(number) && env.model.trk.logs[number].seen_crec &&
             env.model.trk.logs[number].seen_msix) && waited++ < limit)
      @(posedge env.sys.clk);
  endtask

  function void expect_count(string what, int unsigned seen, int unsigned expected);
    if (seen != expected)
      nk_report::error(name, $sformatf("%s: %0d messages, expected %0d", what, seen, expected));
    else nk_report::info(name, $sformatf("%s: %0d messages", what, seen));
  endfunction

  // Drain of guest 0's epoch number: cycles from its cut to the later of its completion
  // record and epoch message on H TX, or -1 when either is missing.
  function longint drain_cycles(int unsigned number);
    nk_epoch_log log;
    if (!env.model.trk.logs.exists(number)) return -1;
    log = env.model.trk.logs[number];
    if (!log.seen_crec || !log.seen_msix) return -1;
    if (log.msix_time < log.crec_time)
      nk_report::error(name, $sformatf("epoch %0d: message at %0d before its record at %0d",
                                       number, log.msix_time, log.crec_time));
    return ((log.msix_time > log.crec_time) ? log.msix_time : log.crec_time) - log.cut_edge;
  endfunction
endclass

// A cut storm. While guest 0's epoch drains 256 dense bins, the chassis writes guest 0's CUT
// register in every cycle for 5,000 cycles. The first refused cut sets the sticky
// cut overrun and raises one message, and the rest raise none, because the status stays set.
//
// Drain bound: the interface specification gives none for a drain under a message stream.
// The requirements give 1,500 cycles from the cut to the completion record and epoch message
// at H TX with 256 dirty bins and host-bound data at half load. Under the LP turn rule
// (interface specification, section Doorbells and MSI-X) a stream of messages delays a drain
// by at most one message per record, and this stream is the one cut-overrun message, a
// one-beat write, so the bound is 1,501 cycles.
// H TX carries no host-bound data here, which only shortens the drain.
class test_cut_storm extends nk_irq_test;
  localparam int unsigned DRAIN_LIMIT = 1500 + 1;
  localparam int unsigned STORM_CYCLES = 5000;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int overrun_vector;
    int unsigned overruns_before;
    int unsigned first;
    int unsigned storm_writes;
    longint storm_start;
    longint storm_end;
    longint took;
    bit [31:0] value;
    nk_tlp storm[$];
    setup();
    overrun_vector = vector_of(SIDE_H, IRQ_CUT_OVERRUN);

    env.phase = "dirtying 256 bins";
    env.driver[SIDE_C].gap_max = 0;
    dirty_dense(0, NUM_BINS);
    env.wait_idle(10);

    env.phase = "cut storm from the chassis";
    env.driver[SIDE_C].idle_half_pct = 0;
    overruns_before = env.sb.messages_seen[SIDE_H][overrun_vector];
    first = env.model.trk.epoch;
    cut_now();
    storm_start = env.now();
    for (int i = 0; i < STORM_CYCLES; i++) begin
      bit [31:0] one[$];
      nk_tlp write;
      one.push_back(1);
      write = env.make_write(SIDE_C, C_BAR + R_CUT, one, C_SW_RID);
      write.not_before = storm_start + 2 + i;
      if (env.lanes > 1) write.start_half = 0;
      env.send(SIDE_C, write);
      storm.push_back(write);
    end
    while (storm[$].rx_time < 0 || env.now() <= storm[$].rx_time) @(posedge env.sys.clk);
    storm_end = storm[$].rx_time;
    foreach (storm[i]) if (i == 0 || storm[i].rx_time == storm[i-1].rx_time + 1) storm_writes++;
    nk_report::info(name, $sformatf("%0d CUT writes on C RX from cycle %0d to %0d, %0d back to back",
                                    storm.size(), storm[0].rx_time, storm_end, storm_writes));
    if (storm_writes != STORM_CYCLES)
      nk_report::error(name, "the CUT writes were not on C RX in every cycle");
    wait_completed(first, 20000);
    env.wait_idle();

    took = drain_cycles(first);
    if (took < 0) nk_report::error(name, "the drained epoch never completed");
    else begin
      nk_epoch_log log = env.model.trk.logs[first];
      nk_report::info(name, $sformatf("epoch %0d: record after %0d, message after %0d cycles",
                                      first, log.crec_time - log.cut_edge,
                                      log.msix_time - log.cut_edge));
      if (log.crec_time > storm_end)
        nk_report::error(name, "the drain completed only after the storm");
    end
    $display("TARGET storm_drain_cycles %0d %0d %s", took, DRAIN_LIMIT,
             (took >= 0 && took <= DRAIN_LIMIT) ? "PASS" : "MISS");
    if (took > DRAIN_LIMIT) nk_report::error(name, $sformatf("drain took %0d cycles", took));
    nk_report::info(name, $sformatf("%0d epochs completed during the storm",
                                    env.model.trk.epoch - first));

    expect_count("cut overrun", env.sb.messages_seen[SIDE_H][overrun_vector] - overruns_before, 1);
    env.reg_read(SIDE_H, R_TRK_OVF, value);
    if (!value[1]) nk_report::error(name, $sformatf("TRK_OVF %08h: no cut overrun", value));
  endtask
endclass

// Each source repeated while its status is set raises one message, and after software
// clears the status the next cause raises one more.
class test_irq_repeat extends nk_irq_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // Overflow: ten dense regions need 50 slots of a 16-slot ring, so each such epoch fills
  // the ring. The consumer is moved up after each epoch, and the sticky overflow is left
  // set after the first.
  task overflow();
    int vector = vector_of(SIDE_H, IRQ_OVERFLOW);
    int unsigned earlier;
    bit [31:0] value;
    env.sb.auto_consume = 0;
    for (int round = 0; round < 3; round++) begin
      env.phase = $sformatf("ring fills, round %0d", round);
      earlier = env.sb.messages_seen[SIDE_H][vector];
      if (round == 2) env.reg_write(SIDE_H, R_TRK_OVF, 1);
      env.reg_write(SIDE_H, R_RING_CONS, env.model.trk.producer);
      env.sync(SIDE_H);
      dirty_dense(20 * round, 10, 3);
      env.wait_idle(10);
      cut_now();
      wait_drained();
      env.wait_idle();
      env.reg_read(SIDE_H, R_TRK_OVF, value);
      if (!value[0]) nk_report::error(name, $sformatf("TRK_OVF %08h: no sticky overflow", value));
      expect_count($sformatf("overflow, round %0d", round), env.sb.messages_seen[SIDE_H][vector] - earlier,
                   (round == 1) ? 0 : 1);
    end
    env.reg_write(SIDE_H, R_TRK_OVF, 1);
    env.reg_write(SIDE_H, R_RING_CONS, env.model.trk.producer);
    env.sb.auto_consume = 1;
    env.sync(SIDE_H);
  endtask

  // Cut overrun: ten refused cuts from both sides early in each drain.
  task overrun();
    int vector = vector_of(SIDE_H, IRQ_CUT_OVERRUN);
    int unsigned earlier;
    bit [31:0] value;
    for (int round = 0; round < 3; round++) begin
      env.phase = $sformatf("cuts while draining, round %0d", round);
      earlier = env.sb.messages_seen[SIDE_H][vector];
      if (round == 2) env.reg_write(SIDE_H, R_TRK_OVF, 2);
      dirty_dense(0, 120);
      env.wait_idle(10);
      cut_now();
      for (int i = 0; i < 10; i++) begin
        env.reg_write(side_e'(i % 2), R_CUT, 1);
        env.cycles(5);
      end
      wait_drained();
      env.wait_idle();
      env.reg_read(SIDE_H, R_TRK_OVF, value);
      if (!value[1]) nk_report::error(name, $sformatf("TRK_OVF %08h: no cut overrun", value));
      expect_count($sformatf("cut overrun, round %0d", round), env.sb.messages_seen[SIDE_H][vector] - earlier,
                   (round == 1) ? 0 : 1);
    end
  endtask

  // Pool full: all 256 bins taken, a cut, and new regions at once, which wait for the drain
  // to free bins. Three such stalls, the sticky pool-full status cleared only earlier the
  // third, give two messages.
  task pool();
    int vector = vector_of(SIDE_H, IRQ_POOL_FULL);
    int unsigned earlier;
    int unsigned held;
    bit [31:0] value;
    env.driver[SIDE_C].gap_max = 0;
    for (int round = 0; round < 3; round++) begin
      int window = (round % 2 == 0) ? 1 : 3;
      env.phase = $sformatf("pool full, round %0d", round);
      earlier = env.sb.messages_seen[SIDE_H][vector];
      if (round == 2) begin
        env.reg_write(SIDE_H, R_TRK_OVF, 32'h10);
        env.reg_read(SIDE_H, R_TRK_OVF, value);
        if (value[4]) nk_report::error(name, $sformatf("TRK_OVF %08h: pool full not cleared", value));
      end
      // the regions of the last round's new epoch hold bins already
      for (int region = held; region < NUM_BINS; region++) send_tracked(region, region % 512, window);
      env.wait_idle(10);
      env.reg_write(SIDE_H, R_CUT, 1);
      for (int i = 0; i < 96; i++) send_tracked(i, 511 - i, 4 - window);
      held = 96;
      env.wait_idle();
      wait_drained();
      env.wait_idle();
      env.reg_read(SIDE_H, R_TRK_OVF, value);
      if (!value[4]) nk_report::error(name, $sformatf("TRK_OVF %08h: no sticky pool full", value));
      env.reg_read(SIDE_H, R_POOLFULL_CNT, value);
      if (value == 0) nk_report::error(name, $sformatf("POOLFULL_CNT did not count round %0d", round));
      expect_count($sformatf("pool full, round %0d", round), env.sb.messages_seen[SIDE_H][vector] - earlier,
                   (round == 1) ? 0 : 1);
    end
    env.reg_write(SIDE_H, R_TRK_OVF, 32'h10);
    env.sync(SIDE_H);
  endtask

  // Errors reported on the chassis side: a window miss twice, then a poisoned write, then
  // the window miss again, and after its ERR_STATUS bit is cleared once more.
  task errors();
    int vector = vector_of(SIDE_C, IRQ_ERROR);
    int unsigned earlier;
    bit [31:0] values[$];
    nk_tlp poisoned;
    values.push_back(32'h600D_F00D);
    env.reg_write(SIDE_H, R_ERR_STATUS, 32'hFFFF_FFFF);
    env.wait_idle();
    for (int step = 0; step < 5; step++) begin
      env.phase = $sformatf("error step %0d", step);
      earlier = env.sb.messages_seen[SIDE_C][vector];
      case (step)
        0, 1: env.send(SIDE_C, env.make_write(SIDE_C, 64'h0000_0000_0001_0000 + 64'(step * 64),
                                             values, WRITER));
        2: begin
          poisoned = env.make_write(SIDE_C, plan.address(SIDE_C, 0, 64'h40), values, WRITER);
          poisoned.ep = 1;
          env.send(SIDE_C, poisoned);
        end
        3: repeat (3) env.send(SIDE_C, env.make_write(SIDE_C, 64'h0000_0000_0001_0100, values,
                                                    WRITER));
        4: begin
          env.reg_write(SIDE_H, R_ERR_STATUS, 32'(1) << ERR_UR_WIN_MISS);
          env.wait_idle();
          env.send(SIDE_C, env.make_write(SIDE_C, 64'h0000_0000_0001_0200, values, WRITER));
        end
      endcase
      env.wait_idle();
      expect_count($sformatf("error, step %0d", step), env.sb.messages_seen[SIDE_C][vector] - earlier,
                   (step == 0 || step == 2 || step == 4) ? 1 : 0);
    end
  endtask

  // The chassis rings host doorbell 5: once with the bit clear, three times with it set,
  // once in the same cycle as a host clear of the set bit, and once more after a clear.
  task doorbell();
    int vector = env.model.db_vec[SIDE_H][5][4:0];
    int unsigned earlier;
    bit [31:0] value;
    for (int step = 0; step < 4; step++) begin
      env.phase = $sformatf("doorbell step %0d", step);
      earlier = env.sb.messages_seen[SIDE_H][vector];
      case (step)
        0: env.reg_write(SIDE_C, R_DB_RING, 32'h20);
        1: repeat (3) env.reg_write(SIDE_C, R_DB_RING, 32'h20);
        2: begin
          bit [31:0] bit5[$];
          nk_tlp ring;
          nk_tlp clear;
          longint when = env.now() + 10;
          bit5.push_back(32'h20);
          ring = env.make_write(SIDE_C, C_BAR + R_DB_RING, bit5, C_SW_RID);
          clear = env.make_write(SIDE_H, H_BAR + R_DB_STATUS, bit5, H_SW_RID);
          ring.not_before = when;
          clear.not_before = when;
          env.send(SIDE_C, ring);
          env.send(SIDE_H, clear);
          env.wait_idle();
          if (ring.rx_time != clear.rx_time)
            nk_report::error(name, $sformatf("ring at %0d and clear at %0d did not meet",
                                             ring.rx_time, clear.rx_time));
        end
        3: begin
          env.reg_write(SIDE_H, R_DB_STATUS, 32'h20);
          env.sync(SIDE_H);
          env.reg_write(SIDE_C, R_DB_RING, 32'h20);
        end
      endcase
      env.wait_idle();
      env.reg_read(SIDE_H, R_DB_STATUS, value);
      if (!value[5]) nk_report::error(name, $sformatf("DB_STATUS %08h: bit 5 clear", value));
      expect_count($sformatf("doorbell, step %0d", step), env.sb.messages_seen[SIDE_H][vector] - earlier,
                   (step == 0 || step == 2 || step == 3) ? 1 : 0);
    end
  endtask

  // The host puts the chassis in containment, writes the bit again while it holds, and
  // after the exit once more.
  task contain();
    int vector = vector_of(SIDE_C, IRQ_CONTAIN);
    int unsigned earlier;
    for (int step = 0; step < 3; step++) begin
      env.phase = $sformatf("containment step %0d", step);
      earlier = env.sb.messages_seen[SIDE_C][vector];
      if (step == 2) env.leave_containment(SIDE_H, SIDE_C);
      env.reg_write(SIDE_H, R_ERR_CONTAIN, 32'h2);
      env.cycles(50);
      env.wait_idle();
      expect_count($sformatf("containment, step %0d", step),
                   env.sb.messages_seen[SIDE_C][vector] - earlier, (step == 1) ? 0 : 1);
    end
    env.leave_containment(SIDE_H, SIDE_C);
  endtask

  virtual task run();
    string part;
    if (!$value$plusargs("PART=%s", part)) part = "overrun";
    setup((part == "overflow") ? 16 : 4096);
    case (part)
      "overflow": overflow();
      "overrun": overrun();
      "pool": pool();
      "errors": errors();
      "doorbell": doorbell();
      "contain": contain();
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask
endclass

// Records and messages in turn. The chassis rings host doorbells 16 to 31 and the host
// clears them, each every other cycle, so that doorbell messages wait at every TLP boundary
// of LP, while guest 0 drains 128 dense bins. Between the drain's first record write and its
// completion record, no two log writes may leave H TX back to back.
//
// Drain bound: the requirements' 1,500 cycles from the cut to the completion record, plus
// one message per log write of the epoch under the LP turn rule, one beat each. The
// epoch message is chosen among the doorbell vectors that are owed when the stream stops,
// so it gets the bound plus one message for each of the 16.
class test_irq_stream extends nk_irq_test;
  localparam int unsigned DRAIN_LIMIT = 1500;
  localparam bit [31:0] STREAM_BITS = 32'hFFFF_0000;
  // the stream stops here at the latest, so that a drain that waits for it ends the test
  localparam int unsigned STREAM_LIMIT = 4000;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int unsigned first;
    int unsigned log_writes;
    int unsigned messages_between;
    int unsigned doubled;
    int first_record = -1;
    int crec_index = -1;
    longint record_limit;
    bit stop;
    nk_epoch_log log;
    setup();
    // the tracker's sources on the lowest vectors, the streamed doorbells on 16 to 31
    for (int s = 0; s < IRQ_SOURCES_1_0; s++) env.reg_write(SIDE_H, R_MSIX_SRC_VEC + 16'(4 * s), s);
    env.sync(SIDE_H);

    env.phase = "dirtying 128 bins";
    env.driver[SIDE_C].gap_max = 0;
    env.driver[SIDE_H].gap_max = 0;
    dirty_dense(0, 128);
    env.wait_idle(10);

    env.phase = "drain under a doorbell stream";
    first = env.model.trk.epoch;
    fork
      while (!stop) begin
        env.reg_write(SIDE_C, R_DB_RING, STREAM_BITS);
        env.cycles(2);
      end
      begin
        env.cycles(1);
        while (!stop) begin
          env.reg_write(SIDE_H, R_DB_STATUS, STREAM_BITS);
          env.cycles(2);
        end
      end
      begin
        longint cut_edge;
        env.cycles(200);
        cut_now();
        cut_edge = env.now();
        while (!env.model.trk.logs[first].seen_crec && env.now() < cut_edge + STREAM_LIMIT)
          @(posedge env.sys.clk);
        stop = 1;
      end
    join
    env.wait_idle();
    log = env.model.trk.logs[first];
    if (!log.seen_crec) begin
      nk_report::error(name, $sformatf("no completion record while the stream lasted (%0d cycles)",
                                       STREAM_LIMIT));
      return;
    end

    // the epoch's log writes and the messages between them, in their order on H TX
    foreach (env.sb.lp_order[i]) begin
      if (env.sb.lp_order[i].tx_time < log.first_lp_time) continue;
      if (env.sb.lp_order[i].kind == nk_scoreboard::LP_RECORD) begin
        if (first_record < 0) first_record = i;
        log_writes++;
        if (env.sb.lp_order[i].tx_time == log.crec_time) begin
          crec_index = i;
          break;
        end
      end else if (first_record >= 0) messages_between++;
    end
    if (first_record < 0 || crec_index < 0) nk_report::error(name, "log writes of the epoch not found");
    else
      for (int i = first_record + 1; i <= crec_index; i++)
        if (env.sb.lp_order[i].kind == nk_scoreboard::LP_RECORD &&
            env.sb.lp_order[i-1].kind == nk_scoreboard::LP_RECORD) begin
          doubled++;
          nk_report::error(name, $sformatf("log writes at %0d and %0d with no message between",
                                           env.sb.lp_order[i-1].tx_time, env.sb.lp_order[i].tx_time));
        end
    nk_report::info(name, $sformatf("%0d log writes, %0d messages between them, %0d back to back",
                                    log_writes, messages_between, doubled));
    if (messages_between + 1 < log_writes)
      nk_report::error(name, "fewer messages than log writes while messages waited");

    record_limit = DRAIN_LIMIT + log_writes;
    $display("TARGET stream_drain_cycles %0d %0d %s", log.crec_time - log.cut_edge, record_limit,
             (log.crec_time - log.cut_edge <= record_limit) ? "PASS" : "MISS");
    if (log.crec_time - log.cut_edge > record_limit)
      nk_report::error(name, $sformatf("completion record %0d cycles after the cut",
                                       log.crec_time - log.cut_edge));
    if (!log.seen_msix)
      nk_report::error(name, "no epoch message");
    else if (log.msix_time - log.cut_edge > record_limit + 16)
      nk_report::error(name, $sformatf("epoch message %0d cycles after the cut",
                                       log.msix_time - log.cut_edge));
  endtask
endclass
