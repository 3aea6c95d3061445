// A chassis window retranslated again and again by the host while writes to it stream in;
// every write must use the old or the new window wholly, in arrival order

class test_window_commit extends nk_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    nk_window_plan plan = new();
    nk_traffic traffic;
    bit [63:0] targets[2];
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    targets[0] = plan.xlat[SIDE_C][3];
    targets[1] = plan.xlat[SIDE_C][3] + 64'h0000_0001_0000_0000;

    traffic = new(env, plan);
    traffic.desc.windows_allowed = 8'b0000_1000;
    traffic.desc.read_percent = 20;
    traffic.desc.max_dwords = 4;
    env.driver[SIDE_C].gap_max = 1;
    env.phase = "commits under traffic";
    fork
      traffic.run(1500, 32, 0, 1);
      for (int i = 0; i < 24; i++) begin
        bit [63:0] target = targets[(i+1)%2];
        env.cycles($urandom_range(60, 120));
        env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_XLAT_LO), target[31:0]);
        env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_XLAT_HI), target[63:32]);
        env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_CTRL), CTRL_ENABLE | CTRL_TRACKED);
      end
    join
    env.wait_idle();
    env.wait_commit(SIDE_C, 3);
  endtask
endclass
