// Tracker targets: forwarding throughput of tracked writes against the port's full rate,
// and the time from a cut to its completion record and interrupt

class test_tracked_tput extends nk_test;
  localparam int unsigned REGIONS = 200;
  localparam int unsigned PERIOD = 16384;
  localparam int unsigned EPOCHS = 4;
  localparam int unsigned WRITE_BYTES = 256;
  // back-to-back five-beat writes carry 256 bytes every five cycles
  localparam real FULL_RATE = 256.0 / 5.0;
  localparam real SHARE = 0.97;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    nk_window_plan plan = new();
    bit [31:0] values[$];
    bit [63:0] timer;
    longint start_cycle;
    longint start_bytes;
    real rate;
    string build = env.tracker_en ? "default" : "notrk";
    nk_backpressure(env, SIDE_H, 0, 1);
    plan.widen_tracked();
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    env.driver[SIDE_C].gap_max = 0;

    // cuts from the timer every PERIOD cycles
    env.reg_read_wide(SIDE_H, R_TIMER_LO, timer);
    env.reg_write(SIDE_H, R_CMP_LO, 32'(timer + 64'(PERIOD)));
    env.reg_write(SIDE_H, R_CMP_HI, 32'((timer + 64'(PERIOD)) >> 32));
    env.reg_write(SIDE_H, R_CUT_PERIOD, PERIOD);
    env.reg_write(SIDE_H, R_TIMER_CTRL, 1);
    env.sync(SIDE_H);

    env.phase = "tracked 256-byte writes over 200 regions";
    nk_fill(values, WRITE_BYTES / 4, 32'h7A7A_0000);
    start_cycle = -1;
    for (longint cycle = 0; cycle < longint'(PERIOD) * (EPOCHS + 1); cycle++) begin
      while (env.driver[SIDE_C].pending() < 8) begin
        int unsigned region = $urandom_range(0, REGIONS - 1);
        bit [63:0] offset = 64'(region) * 64'h20_0000 + 64'($urandom_range(0, 511)) * 64'h1000;
        env.send(SIDE_C, env.make_write(
                 SIDE_C, plan.address(SIDE_C, 1 + 2 * (region % 2), offset), values, 16'h02C0));
      end
      if (cycle == PERIOD) begin
        start_cycle = env.now();
        start_bytes = env.sb.fwd_payload_bytes[SIDE_H];
      end
      @(posedge env.sys.clk);
    end
    rate = real'(env.sb.fwd_payload_bytes[SIDE_H] - start_bytes) / real'(env.now() - start_cycle);
    env.reg_write(SIDE_H, R_TIMER_CTRL, 0);
    env.wait_idle();
    $display("TARGET tracked_tput_%s %0.2f %0.2f %s", build, rate, SHARE * FULL_RATE,
             (rate >= SHARE * FULL_RATE) ? "PASS" : "MISS");
    if (rate < SHARE * FULL_RATE)
      nk_report::error(name, $sformatf("%0.2f bytes per cycle, below %0.2f", rate, SHARE * FULL_RATE
                       ));
  endtask
endclass

// 256 dirty bins (all dense, or a sparse mix) and host-bound data at half load: cut, then
// time the completion record and the epoch interrupt at the host TX port
class test_drain_time extends nk_test;
  localparam int unsigned LIMIT = 1500;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    nk_window_plan plan = new();
    bit [31:0] values[$];
    bit [31:0] one[$];
    nk_tlp cut_write;
    nk_epoch_log log;
    longint fire;
    longint took;
    bit sparse = $test$plusargs("SPARSE");
    bit stop;
    nk_backpressure(env, SIDE_H, 0, 1);
    plan.widen_tracked();
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);

    // dirty 256 regions: every one dense, or half of them with one to four words
    env.phase = "dirtying 256 bins";
    one.push_back(32'h1);
    for (int region = 0; region < NUM_BINS; region++) begin
      int unsigned words = (sparse && region % 2 == 1) ? 1 + region % 4 : 8;
      for (int word = 0; word < words; word++)
      env.send(SIDE_C, env.make_write(
               SIDE_C,
               plan.address(
                   SIDE_C, 1, 64'(region) * 64'h20_0000 + 64'(64 * word + region % 64) * 64'h1000
               ),
               one,
               16'h02D0
               ));
    end
    env.wait_idle(10);

    // host-bound data at half load: a five-beat write every ten cycles
    env.phase = "cut under half load";
    nk_fill(values, 64, 32'h4A4A_0000);
    fork
      while (!stop) begin
        env.send(SIDE_C, env.make_write(
                 SIDE_C,
                 plan.address(
                     SIDE_C, 2, 64'($urandom_range(0, 255)) * 64'h1000
                 ),
                 values,
                 16'h02D1
                 ));
        env.cycles(10);
      end
      begin
        env.cycles(200);
        cut_write = env.make_write(SIDE_H, H_BAR + R_CUT, one, H_SW_RID);
        env.send(SIDE_H, cut_write);
        while (!(env.model.trk.logs.exists(
            0
        ) && env.model.trk.logs[0].seen_msix))
        @(posedge env.sys.clk);
        stop = 1;
      end
    join
    env.wait_idle();
    log  = env.model.trk.logs[0];
    fire = log.cut_edge;
    took = (log.crec_time > log.msix_time) ? log.crec_time - fire : log.msix_time - fire;
    nk_report::info(name, $sformatf(
                    "cut at %0d, completion record after %0d, interrupt after %0d, %0d record slots",
                    fire,
                    log.crec_time - fire,
                    log.msix_time - fire,
                    log.record_slots
                    ));
    $display("TARGET drain_cycles %0d %0d %s", took, LIMIT, (took <= LIMIT) ? "PASS" : "MISS");
    if (took > LIMIT) nk_report::error(name, $sformatf("drain took %0d cycles", took));
  endtask
endclass
