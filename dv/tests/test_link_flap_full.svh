// The chassis link goes down and up while host-bound queues are full and the host withholds
// credits; then saturating traffic. Credits must come back only for free space.

class test_link_flap_full extends nk_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    nk_window_plan plan = new();
    nk_traffic traffic;
    bit [31:0] values[$];
    nk_backpressure(env, SIDE_H, 30);
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);

    // fill the host-bound queue with tracked and untracked writes
    env.phase = "filling";
    env.monitor[SIDE_H].withhold = 1;
    for (int i = 0; i < 80; i++) begin
      nk_fill(values, 16 * (1 + i % 4), 32'(i));
      env.send(SIDE_C, env.make_write(
               SIDE_C, plan.address(SIDE_C, 1 + 2 * (i % 2), 64'(i) * 64'h1000), values, 16'h0270));
    end
    env.cycles(600);
    nk_report::info(name, {
                    "C RX credits with the host withholding: ", env.driver[SIDE_C].credit_text()});

    env.phase = "link flap";
    env.set_link(SIDE_C, 0);
    env.cycles(50);
    env.set_link(SIDE_C, 1);
    env.cycles(100);
    nk_report::info(name, {"C RX credits after link up: ", env.driver[SIDE_C].credit_text()});
    env.monitor[SIDE_H].withhold = 0;
    env.leave_containment(SIDE_H, SIDE_C);
    env.wait_idle();

    env.phase = "saturating";
    traffic = new(env, plan);
    traffic.desc.read_percent = 10;
    env.driver[SIDE_C].gap_max = 0;
    traffic.run(600, 64, 0, 1);
    env.wait_idle();
  endtask
endclass
