// The chassis link drops at each beat of a long write that is already going out on the host
// side: the write leaves nullified or not at all, nothing hangs, and later traffic is fine

class test_link_down_cut extends nk_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    nk_window_plan plan = new();
    nk_cfg_t setting;
    bit [31:0] values[$];
    int unsigned beats;
    nk_backpressure(env, SIDE_H, 0, 1);
    // 1024-byte writes: 17 beats, longer than the 10-cycle path
    for (int side = 0; side < 2; side++) begin
      env.cfg[side].max_payload  = 3;
      env.cfg[side].max_read_req = 3;
    end
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);

    nk_fill(values, 256, 32'hB00C_0000);
    beats = 17;
    for (int beat = 1; beat < beats; beat++) begin
      nk_tlp write;
      nk_tlp after;
      env.phase = $sformatf("link down at beat %0d", beat);
      write = env.make_write(SIDE_C, plan.address(SIDE_C, 2, 64'h4000), values, 16'h0260);
      env.driver[SIDE_C].abort_tlp = write;
      env.driver[SIDE_C].abort_beat = beat;
      env.send(SIDE_C, write);
      // host traffic meanwhile must keep flowing
      env.send(SIDE_H, env.make_write(
               SIDE_H, plan.address(SIDE_H, 2, 64'h100), values[0:15], 16'h0060));
      env.cycles(40);
      if (!write.aborted) nk_report::error(name, $sformatf("beat %0d: write was not cut", beat));
      if (write.forwarded_as != null)
        nk_report::error(name, $sformatf("beat %0d: cut write reached the host whole", beat));
      env.set_link(SIDE_C, 1);
      env.wait_credits();
      env.leave_containment(SIDE_H, SIDE_C);
      after = env.make_write(SIDE_C, plan.address(SIDE_C, 2, 64'h8000), values[0:63], 16'h0260);
      env.send(SIDE_C, after);
      env.wait_idle();
      if (after.forwarded_as == null)
        nk_report::error(name, $sformatf("beat %0d: the next write did not get through", beat));
    end
  endtask
endclass
