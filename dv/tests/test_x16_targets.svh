// Targets of the x16 build, measured as the architecture's table for release 1.2 states
// them. Each prints TARGET lines named with the build.

// Posted-write latency, first half on C RX to first half on H TX, idle bridge with credit:
// untracked, tracked allocate and hit, with and without a PASID prefix, each arriving in the
// low and in the high half. Fixed, and at most 12 cycles; the x16 and x16_notrk lines give
// the figures of both builds, which must be equal.
class test_x16_latency extends nk_x16_test;
  localparam int unsigned TARGET_LATENCY = 12;
  int unsigned worst;
  int unsigned best = 1000;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // one write arriving in the low half, then one in the high half, each on an idle bridge
  task measure(bit [63:0] low_addr, bit [63:0] high_addr, string what, bit [31:0] prefix = 0);
    for (int half = 0; half < 2; half++) begin
      bit [31:0] values[$];
      nk_tlp write;
      int unsigned latency;
      nk_fill(values, 1, 32'hCAFE_1600 + 32'(half));
      write = env.make_write(SIDE_C, half ? high_addr : low_addr, values, WRITER);
      write.pfx_valid = (prefix != 0);
      write.pfx = prefix;
      if (half) beat_at(SIDE_C, null, write);
      else beat_at(SIDE_C, write, null);
      env.wait_idle();
      if (write.forwarded_as == null) begin
        nk_report::error(name, {what, ": write never reached H TX"});
        continue;
      end
      if (write.rx_half != half)
        nk_report::error(name, $sformatf("stimulus: %s write entered in half %0d", what,
                                         write.rx_half));
      latency = int'(write.forwarded_as.tx_time - write.rx_time);
      $display("latency %s, %s half: %0d cycles, left in the %s half", what, half ? "high" : "low",
               latency, write.forwarded_as.tx_half ? "high" : "low");
      if (latency > worst) worst = latency;
      if (latency < best) best = latency;
    end
  endtask

  virtual task run();
    bit [31:0] prefix = nk_pasid_prefix(PASID_FIRST + 20'd3);
    if (!need_x16()) return;
    nk_backpressure(env, SIDE_H, 0, 1);
    setup();
    packed_rx(SIDE_C);
    env.cycles(200);
    env.phase = "x16 latency";
    // regions of window 1 and 3 belong to guest 0 untagged, to guest 3 tagged
    measure(plan.address(SIDE_C, 0, 64'h40), plan.address(SIDE_C, 0, 64'h1040), "untracked");
    measure(plan.address(SIDE_C, 1, 64'h20_0040), plan.address(SIDE_C, 1, 64'h60_0040),
            "tracked, new region");
    measure(plan.address(SIDE_C, 1, 64'h20_4080), plan.address(SIDE_C, 1, 64'h60_4080),
            "tracked, same region");
    measure(plan.address(SIDE_C, 3, 64'h0), plan.address(SIDE_C, 3, 64'h40_0000),
            "tracked, new region of another window");
    measure(plan.address(SIDE_C, 0, 64'h8_0000), plan.address(SIDE_C, 0, 64'h8_1000),
            "untracked, tagged", prefix);
    measure(plan.address(SIDE_C, 1, 64'hA0_0040), plan.address(SIDE_C, 1, 64'hE0_0040),
            "tracked, new region, tagged", prefix);
    measure(plan.address(SIDE_C, 1, 64'hA0_4080), plan.address(SIDE_C, 1, 64'hE0_4080),
            "tracked, same region, tagged", prefix);
    $display("TARGET x16_posted_latency_%s %0d %0d %s", build_name(), worst, TARGET_LATENCY,
             (worst <= TARGET_LATENCY) ? "PASS" : "MISS");
    if (worst > TARGET_LATENCY)
      nk_report::error(name, $sformatf("posted-write latency %0d above %0d", worst,
                                       TARGET_LATENCY));
    if (worst != best)
      nk_report::error(name, $sformatf("latency varies from %0d to %0d cycles", best, worst));
  endtask
endclass

// Two starts per beat: 10,000 32-byte posted writes into an untracked window, offered at
// two per beat, must leave H TX at 99% of that rate or more.
class test_x16_two_starts extends nk_x16_test;
  localparam int unsigned WRITES = 10000;
  localparam real SHARE = 0.99;
  localparam real OFFERED = 2.0;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    nk_tlp writes[$];
    int unsigned sent;
    longint first_rx;
    longint last_rx;
    longint first_tx = -1;
    longint last_tx = -1;
    int unsigned forwarded;
    real offered;
    real rate;
    if (!need_x16()) return;
    nk_backpressure(env, SIDE_H, 0, 1);
    setup();
    packed_rx(SIDE_C);
    env.phase = "32-byte posted writes at two per beat";
    while (sent < WRITES) begin
      while (env.driver[SIDE_C].pending() < 32 && sent < WRITES) begin
        nk_tlp write = write_to(SIDE_C, 0, 64'(sent % 4096) * 64'h40, 8);
        env.send(SIDE_C, write);
        writes.push_back(write);
        sent++;
      end
      @(posedge env.sys.clk);
    end
    env.wait_idle();
    first_rx = writes[0].rx_time;
    last_rx  = writes[$].rx_time;
    foreach (writes[i]) begin
      if (writes[i].forwarded_as == null) continue;
      forwarded++;
      if (first_tx < 0 || writes[i].forwarded_as.tx_time < first_tx)
        first_tx = writes[i].forwarded_as.tx_time;
      if (writes[i].forwarded_as.tx_time > last_tx) last_tx = writes[i].forwarded_as.tx_time;
    end
    if (forwarded != WRITES)
      nk_report::error(name, $sformatf("%0d of %0d writes forwarded", forwarded, WRITES));
    offered = real'(WRITES) / real'(last_rx - first_rx + 1);
    rate = (last_tx >= first_tx) ? real'(forwarded) / real'(last_tx - first_tx + 1) : 0.0;
    nk_report::info(name, $sformatf("C RX %0.3f writes per cycle, H TX %0.3f", offered, rate));
    $display("TARGET x16_two_starts_writes_%s %0.3f %0.3f %s", build_name(), rate,
             SHARE * OFFERED, (rate >= SHARE * OFFERED) ? "PASS" : "MISS");
    if (rate < SHARE * OFFERED)
      nk_report::error(name, $sformatf("%0.3f writes per cycle on H TX, below %0.3f", rate,
                                       SHARE * OFFERED));
  endtask
endclass

// Tracked throughput: 256-byte writes over 200 regions, cuts from the timer every 16,384
// cycles, one guest, or with +GUESTS spread over eight guests by PASID, against 97% of the
// port's full rate (a five-half write every 2.5 cycles), which bounds the build without the
// tracker too; the x16_notrk line gives that build's figure.
class test_x16_tracked_tput extends nk_x16_test;
  localparam int unsigned REGIONS = 200;
  localparam int unsigned PERIOD = 16384;
  localparam int unsigned EPOCHS = 4;
  localparam int unsigned WRITE_BYTES = 256;
  localparam real FULL_RATE = 256.0 / 2.5;
  localparam real SHARE = 0.97;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    bit [31:0] values[$];
    bit [63:0] timer;
    longint start_cycle;
    longint start_bytes;
    real rate;
    bit guests = $test$plusargs("GUESTS");
    string what = guests ? "_guests" : "";
    if (!need_x16()) return;
    nk_backpressure(env, SIDE_H, 0, 1);
    setup();
    packed_rx(SIDE_C);
    if (env.tracker_en && guests) env.reg_write(SIDE_H, R_TIMER_GUESTS, 32'hFF);
    env.reg_read_wide(SIDE_H, R_TIMER_LO, timer);
    env.reg_write(SIDE_H, R_CMP_LO, 32'(timer + 64'(PERIOD)));
    env.reg_write(SIDE_H, R_CMP_HI, 32'((timer + 64'(PERIOD)) >> 32));
    env.reg_write(SIDE_H, R_CUT_PERIOD, PERIOD);
    // +NO_CUTS leaves the timer off, to tell the cuts' share of a shortfall
    if (!$test$plusargs("NO_CUTS")) env.reg_write(SIDE_H, R_TIMER_CTRL, 1);
    env.sync(SIDE_H);

    env.phase = "tracked 256-byte writes over 200 regions";
    nk_fill(values, WRITE_BYTES / 4, 32'h7C7C_0000);
    start_cycle = -1;
    for (longint cycle = 0; cycle < longint'(PERIOD) * (EPOCHS + 1); cycle++) begin
      while (env.driver[SIDE_C].pending() < 16) begin
        int unsigned region = $urandom_range(0, REGIONS - 1);
        bit [63:0] offset;
        nk_tlp write;
        if (guests) begin
          offset = 64'(region / 2) * 64'h20_0000 + 64'($urandom_range(0, 511)) * 64'h1000;
          write = env.make_write(SIDE_C, plan.address(SIDE_C, 1 + 2 * (region % 2), offset),
                                 values, WRITER);
          write.pfx_valid = 1;
          write.pfx = nk_pasid_prefix(PASID_FIRST + 20'(region % TRK_GUESTS));
        end else begin
          offset = 64'(region) * 64'h20_0000 + 64'($urandom_range(0, 511)) * 64'h1000;
          write = env.make_write(SIDE_C, plan.address(SIDE_C, 1 + 2 * (region % 2), offset),
                                 values, WRITER);
        end
        env.send(SIDE_C, write);
      end
      if (cycle == PERIOD) begin
        start_cycle = env.now();
        start_bytes = env.sb.fwd_payload_bytes[SIDE_H];
      end
      if (cycle % 2048 == 0)
        nk_report::info(name, $sformatf("cycle %0d: %0d payload bytes on H TX, C RX credits %s",
                                        cycle, env.sb.fwd_payload_bytes[SIDE_H],
                                        env.driver[SIDE_C].credit_text()));
      @(posedge env.sys.clk);
    end
    rate = real'(env.sb.fwd_payload_bytes[SIDE_H] - start_bytes) / real'(env.now() - start_cycle);
    env.reg_write(SIDE_H, R_TIMER_CTRL, 0);
    env.wait_idle();
    if (guests) wait_drained('1);
    $display("TARGET x16_tracked_tput%s_%s %0.2f %0.2f %s", what, build_name(), rate,
             SHARE * FULL_RATE, (rate >= SHARE * FULL_RATE) ? "PASS" : "MISS");
    if (rate < SHARE * FULL_RATE)
      nk_report::error(name, $sformatf("%0.2f bytes per cycle, below %0.2f", rate,
                                       SHARE * FULL_RATE));
  endtask
endclass

// Small tracked writes: 32-byte tracked writes offered at two per beat over 200 regions
// leave at 0.97 writes per cycle or more.
class test_x16_small_tracked extends nk_x16_test;
  localparam int unsigned REGIONS = 200;
  localparam int unsigned WRITES = 12000;
  localparam real TARGET = 0.97;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    nk_tlp writes[$];
    int unsigned sent;
    real rate;
    longint first_tx;
    longint last_tx;
    int unsigned from;
    int unsigned to;
    if (!need_x16()) return;
    nk_backpressure(env, SIDE_H, 0, 1);
    setup();
    packed_rx(SIDE_C);
    env.phase = "32-byte tracked writes at two per beat over 200 regions";
    while (sent < WRITES) begin
      while (env.driver[SIDE_C].pending() < 32 && sent < WRITES) begin
        int unsigned region = $urandom_range(0, REGIONS - 1);
        bit [63:0] offset = 64'(region) * 64'h20_0000 + 64'($urandom_range(0, 511)) * 64'h1000 +
            64'($urandom_range(0, 63)) * 64'h40;
        nk_tlp write = write_to(SIDE_C, 1 + 2 * (region % 2), offset, 8);
        env.send(SIDE_C, write);
        writes.push_back(write);
        sent++;
      end
      @(posedge env.sys.clk);
    end
    env.wait_idle();
    // the middle of the run, clear of the start and the end
    from = WRITES / 10;
    to = WRITES - WRITES / 10;
    if (writes[from].forwarded_as == null || writes[to].forwarded_as == null) begin
      nk_report::error(name, "writes of the measured span were not forwarded");
      return;
    end
    first_tx = writes[from].forwarded_as.tx_time;
    last_tx = writes[to].forwarded_as.tx_time;
    rate = real'(to - from) / real'(last_tx - first_tx);
    $display("TARGET x16_small_tracked_%s %0.3f %0.3f %s", build_name(), rate, TARGET,
             (rate >= TARGET) ? "PASS" : "MISS");
    if (rate < TARGET)
      nk_report::error(name, $sformatf("%0.3f tracked writes per cycle, below %0.3f", rate,
                                       TARGET));
  endtask
endclass

// Drain: 256 dirty bins and host-bound data at 64 bytes per cycle (a 256-byte write every
// four cycles), one cut of guest 0, or with +GUESTS one GUEST_CUT of eight guests holding 32
// bins each: the completion record and interrupt of every guest cut on H TX within 1,500
// cycles of the cut.
class test_x16_drain extends nk_x16_test;
  localparam int unsigned LIMIT = 1500;
  localparam int unsigned LOAD_PERIOD = 4;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    bit [31:0] values[$];
    bit guests = $test$plusargs("GUESTS");
    int unsigned count = guests ? TRK_GUESTS : 1;
    longint fire;
    longint last;
    longint took;
    bit stop;
    if (!need_x16()) return;
    if (!env.tracker_en) begin
      nk_report::error(name, "needs the tracker");
      return;
    end
    nk_backpressure(env, SIDE_H, 0, 1);
    setup();
    packed_rx(SIDE_C);
    env.phase = "dirtying 256 bins";
    for (int region = 0; region < NUM_BINS; region++)
      for (int word = 0; word < 8; word++)
        if (guests)
          send_guest(region % TRK_GUESTS, 1, region / TRK_GUESTS + 32 * (region % 2),
                     64 * word + region % 64);
        else
          env.send(SIDE_C, write_to(SIDE_C, 1, 64'(region) * 64'h20_0000 +
                                    64'(64 * word + region % 64) * 64'h1000, 1));
    env.wait_idle(10);

    env.phase = "cut under host-bound data at 64 bytes per cycle";
    nk_fill(values, 64, 32'h4C4C_0000);
    fork
      while (!stop) begin
        env.send(SIDE_C, env.make_write(SIDE_C, plan.address(SIDE_C, 2,
                                                             64'($urandom_range(0, 255)) * 64'h1000),
                                        values, 16'h02D1));
        env.cycles(LOAD_PERIOD);
      end
      begin
        env.cycles(200);
        if (guests) env.reg_write(SIDE_H, R_GUEST_CUT, 32'hFF);
        else env.reg_write(SIDE_H, R_CUT, 1);
        env.sync(SIDE_H);
        wait_drained('1);
        for (int g = 0; g < count; g++)
          while (log_of(g, 0) == null || !log_of(g, 0).seen_msix) @(posedge env.sys.clk);
        stop = 1;
      end
    join
    env.wait_idle();
    fire = log_of(0, 0).cut_edge;
    last = fire;
    for (int g = 0; g < count; g++) begin
      nk_epoch_log log = log_of(g, 0);
      if (log.cut_edge != fire)
        nk_report::error(name, $sformatf("guest %0d cut at %0d, guest 0 at %0d", g, log.cut_edge,
                                         fire));
      if (log.crec_time > last) last = log.crec_time;
      if (log.msix_time > last) last = log.msix_time;
      nk_report::info(name, $sformatf(
                      "guest %0d: completion record after %0d, interrupt after %0d, %0d slots", g,
                      log.crec_time - fire, log.msix_time - fire, log.record_slots));
    end
    took = last - fire;
    $display("TARGET x16_drain_cycles%s %0d %0d %s", guests ? "_guests" : "", took, LIMIT,
             (took <= LIMIT) ? "PASS" : "MISS");
    if (took > LIMIT) nk_report::error(name, $sformatf("drain took %0d cycles", took));
  endtask
endclass

// Reads: 512-byte reads from the host, completer latency 800 cycles, one 512-byte
// completion per read, at least 106.4 bytes of read data per cycle on H TX.
class test_x16_read_bw extends nk_x16_test;
  localparam real TARGET = 106.4;
  localparam int unsigned LATENCY = 800;
  localparam int unsigned READS = 1600;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    longint start_cycle;
    longint start_bytes;
    longint end_cycle;
    longint end_bytes;
    real rate;
    int unsigned sent;
    if (!need_x16()) return;
    nk_backpressure(env, SIDE_H, 0, 1);
    nk_backpressure(env, SIDE_C, 0, 1);
    for (int side = 0; side < 2; side++) begin
      env.cfg[side].max_payload  = 2;
      env.cfg[side].max_read_req = 2;
    end
    setup();
    packed_rx(SIDE_C);
    packed_rx(SIDE_H);
    env.completer[SIDE_C].latency_min = LATENCY;
    env.completer[SIDE_C].latency_max = LATENCY;
    env.completer[SIDE_C].split = 0;
    env.completer[SIDE_C].max_payload = 512;

    env.phase = "512-byte reads";
    fork
      while (sent < READS) begin
        bit [15:0] rid = 16'h00D0 + 16'(sent % 8);
        if (env.has_tag(rid) && env.driver[SIDE_H].pending() < 16) begin
          env.send(SIDE_H, env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'(sent % 2048) *
                                                              64'h200), 128, rid));
          sent++;
        end else @(posedge env.sys.clk);
      end
      begin
        while (env.sb.cpl_payload_bytes[SIDE_H] < 512 * 200) @(posedge env.sys.clk);
        start_cycle = env.now();
        start_bytes = env.sb.cpl_payload_bytes[SIDE_H];
        while (env.sb.cpl_payload_bytes[SIDE_H] < 512 * (READS - 64)) @(posedge env.sys.clk);
        end_cycle = env.now();
        end_bytes = env.sb.cpl_payload_bytes[SIDE_H];
      end
    join
    env.wait_idle();
    rate = real'(end_bytes - start_bytes) / real'(end_cycle - start_cycle);
    $display("TARGET x16_read_bw_%s %0.1f %0.1f %s", build_name(), rate, TARGET,
             (rate >= TARGET) ? "PASS" : "MISS");
    if (rate < TARGET)
      nk_report::error(name, $sformatf("read data %0.1f bytes per cycle, below %0.1f", rate,
                                       TARGET));
  endtask
endclass
