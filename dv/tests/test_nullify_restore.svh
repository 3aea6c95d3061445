// Many nullified writes in a row: the host controller returns no credit for them, and the
// bridge must restore its own, so that the port does not starve

class test_nullify_restore extends nk_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    nk_window_plan plan = new();
    bit [31:0] values[$];
    nk_tlp last;
    nk_backpressure(env, SIDE_H, 20);
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    env.phase = "nullified writes";
    // more nullified writes than the host ever granted credits for
    for (int i = 0; i < 120; i++) begin
      nk_tlp write;
      nk_fill(values, 16, 32'(i));
      write =
          env.make_write(SIDE_C, plan.address(SIDE_C, 2, 64'(i % 16) * 64'h1000), values, 16'h0280);
      repeat (4) void'(write.payload.pop_back());
      env.send(SIDE_C, write);
    end
    env.wait_idle();
    if (env.monitor[SIDE_H].nullified_count < 120)
      nk_report::error(name, $sformatf(
                       "%0d of 120 writes left nullified", env.monitor[SIDE_H].nullified_count));
    env.phase = "good writes after";
    for (int i = 0; i < 40; i++) begin
      nk_fill(values, 16, 32'(1000 + i));
      last = env.make_write(SIDE_C, plan.address(SIDE_C, 2, 64'(i) * 64'h1000), values, 16'h0280);
      env.send(SIDE_C, last);
    end
    env.wait_idle();
    if (last.forwarded_as == null)
      nk_report::error(name, "writes after the nullified ones starved");
    if (env.monitor[SIDE_H].charged_hdr[CR_P] != env.monitor[SIDE_H].accepted_hdr[CR_P])
      nk_report::error(name, $sformatf(
                       "H TX posted headers charged %0d, accepted %0d",
                       env.monitor[SIDE_H].charged_hdr[CR_P],
                       env.monitor[SIDE_H].accepted_hdr[CR_P]
                       ));
  endtask
endclass
