// Resets in the middle of traffic, each alone: the global reset, and the link of either side.
// After each, the first access goes in the first cycle the bridge allows and is served.

class test_resets extends nk_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  task background(nk_window_plan plan, int unsigned count);
    nk_traffic traffic = new(env, plan);
    traffic.desc.read_percent = 30;
    traffic.run(count, 24);
  endtask

  // queue a register read and a forwarded write, to go as soon as credits allow
  task first_access(side_e side, nk_window_plan plan, output nk_tlp read, output nk_tlp write,
                    input bit forward = 1);
    bit [31:0] values[$];
    read = env.make_read(side, env.cfg[side].reg_bar_base + R_ID, 1, env.sw_rid(side));
    env.send(side, read);
    nk_fill(values, 8, 32'hF1F1_0000);
    if (forward) begin
      write = env.make_write(side, plan.address(side, 2, 64'h7000), values, 16'h0070);
      env.send(side, write);
    end
  endtask

  task check_first(side_e side, nk_tlp read, longint allowed, string what);
    env.wait_idle();
    if (!read.answered || read.answer == null || read.answer.status != CPL_SC)
      nk_report::error(name, {what, ": first access not served"});
    else if (read.rx_time > allowed)
      nk_report::error(
          name, $sformatf(
          "%s: first access went at %0d, credits allowed %0d", what, read.rx_time, allowed));
  endtask

  virtual task run();
    nk_window_plan plan = new();
    nk_tlp read;
    nk_tlp read_h;
    nk_tlp write;
    string which;
    std::process traffic;
    if (!$value$plusargs("RESET=%s", which)) which = "global";
    nk_backpressure(env, SIDE_H, 40);
    nk_backpressure(env, SIDE_C, 40);
    bring_up();
    plan.apply(env);
    short_timeouts();

    for (int round = 0; round < 3; round++) begin
      env.phase = $sformatf("traffic before %s reset %0d", which, round);
      fork
        begin
          traffic = std::process::self();
          background(plan, 400);
        end
      join_none
      env.cycles($urandom_range(200, 900));
      if (which == "global") begin
        env.phase = "global reset";
        traffic.kill();
        env.reset($urandom_range(2, 20));
        // nothing was programmed yet, so the first access is a register read
        first_access(SIDE_H, plan, read_h, write, 0);
        first_access(SIDE_C, plan, read, write, 0);
        env.wait_credits();
        check_first(SIDE_H, read_h, first_credit_edge(SIDE_H), "H after global reset");
        check_first(SIDE_C, read, first_credit_edge(SIDE_C), "C after global reset");
        env.program_msix(SIDE_H);
        env.program_msix(SIDE_C);
        if (env.tracker_en) env.program_tracker();
        plan.apply(env);
        short_timeouts();
      end else begin
        side_e side = (which == "h") ? SIDE_H : SIDE_C;
        env.phase = {which, " link reset"};
        traffic.kill();
        env.set_link(side, 0);
        env.cycles($urandom_range(5, 60));
        first_access(side, plan, read, write, 1);
        env.set_link(side, 1);
        env.wait_credits();
        check_first(side, read, first_credit_edge(side), {which, " link reset"});
        env.leave_containment(other_side(side), side);
      end
      env.wait_idle();
    end
  endtask

  // Reads that a link reset leaves without an answer end by timeout, 3,200 cycles here.
  task short_timeouts();
    for (int side = 0; side < 2; side++) begin
      env.reg_write(SIDE_H, npt_block(side_e'(side)) + N_PRESCALE, 16);
      env.reg_write(SIDE_H, npt_block(side_e'(side)) + N_LIMIT, 200);
    end
    env.sync(SIDE_H);
    env.sync(SIDE_C);
  endtask

  // first edge at which the controller held credits for a one-dword read after the reset
  function longint first_credit_edge(side_e side);
    return env.driver[side].first_np_credit_edge;
  endfunction
endclass
