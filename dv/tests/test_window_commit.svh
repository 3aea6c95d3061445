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
    held_shadow_write(plan);
  endtask

  // A shadow write that lands while its window's commit is in progress is held, and a read
  // of the register until the commit has passed returns the value before the held write.
  // The reads are issued back to back after the commit so that WSTATUS tells whether the
  // hold happened.
  task held_shadow_write(nk_window_plan plan);
    bit [31:0] old_value = plan.xlat[SIDE_C][3][31:0];
    bit [31:0] new_value = old_value + 32'h0010_0000;
    int unsigned held;
    env.phase = "shadow write held by a commit";
    for (int trial = 0; trial < 8; trial++) begin
      nk_tlp reads[3];
      bit [31:0] seen[3];
      bit [31:0] value = (trial % 2 == 0) ? new_value : old_value;
      bit [31:0] earlier = (trial % 2 == 0) ? old_value : new_value;
      env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_CTRL), CTRL_ENABLE | CTRL_TRACKED);
      env.reg_write(SIDE_H, window_reg(SIDE_C, 3, W_XLAT_LO), value);
      reads[0] = env.make_read(SIDE_H, env.cfg[SIDE_H].reg_bar_base +
                               window_reg(SIDE_C, 3, W_XLAT_LO), 1, env.sw_rid(SIDE_H));
      reads[1] = env.make_read(SIDE_H, env.cfg[SIDE_H].reg_bar_base +
                               window_reg(SIDE_C, 3, W_WSTATUS), 1, env.sw_rid(SIDE_H));
      reads[2] = env.make_read(SIDE_H, env.cfg[SIDE_H].reg_bar_base +
                               window_reg(SIDE_C, 3, W_XLAT_LO), 1, env.sw_rid(SIDE_H));
      foreach (reads[i]) env.send(SIDE_H, reads[i]);
      env.wait_idle();
      foreach (reads[i]) begin
        seen[i] = 0;
        if (reads[i].answer != null)
          for (int b = 0; b < 4; b++) seen[i][8*b+:8] = reads[i].answer.payload[b];
      end
      nk_report::info(name, $sformatf("trial %0d: XLAT_LO %08h, WSTATUS %08h, XLAT_LO %08h",
                                      trial, seen[0], seen[1], seen[2]));
      if (seen[1][0]) begin
        held++;
        if (seen[0] != earlier)
          nk_report::error(name, $sformatf(
              "XLAT_LO read %08h during the commit, expected %08h from before the held write",
              seen[0], earlier));
      end
      env.wait_commit(SIDE_C, 3);
      env.reg_read(SIDE_H, window_reg(SIDE_C, 3, W_XLAT_LO), seen[2]);
      if (seen[2] != value)
        nk_report::error(name, $sformatf("held XLAT_LO write never applied: %08h, expected %08h",
                                         seen[2], value));
    end
    if (held == 0) nk_report::error(name, "no read saw the commit in progress");
  endtask
endclass
