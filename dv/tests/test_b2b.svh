// One-beat TLPs back to back at full rate from both sides at once

class test_b2b extends nk_test;
  int unsigned count = 1500;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    nk_window_plan plan = new();
    nk_traffic traffic;
    nk_backpressure(env, SIDE_H, 0, 1);
    nk_backpressure(env, SIDE_C, 0, 1);
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    env.driver[SIDE_H].gap_max = 0;
    env.driver[SIDE_C].gap_max = 0;

    // one dword writes and reads only, so every TLP is one beat
    traffic = new(env, plan);
    traffic.desc.max_dwords = 1;
    traffic.desc.read_percent = 10;
    env.phase = "one-beat TLPs at full rate";
    traffic.run(count, 64);
    env.wait_idle();
    report_rate(SIDE_H);
    report_rate(SIDE_C);
  endtask

  function void report_rate(side_e side);
    nk_report::info(name, $sformatf(
                    "%s RX sent %0d TLPs in %0d beats, %s TX saw %0d beats",
                    side_name(
                        side
                    ),
                    env.driver[side].tlps_sent,
                    env.driver[side].beats_sent,
                    side_name(
                        side
                    ),
                    env.monitor[side].beats_seen
                    ));
  endfunction
endclass
