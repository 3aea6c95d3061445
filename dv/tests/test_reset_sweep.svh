// RX credits after a global reset wait for the initialization sweeps, and a tracked write in
// the first cycle that credits allow is recorded

class test_reset_sweep extends nk_test;
  // first cycle with RX credits, counting the first cycle in which rst_n is sampled high as 0
  localparam int unsigned FIRST_CREDIT_CYCLE = 257;
  localparam bit [15:0] WRITER = 16'h02C0;
  localparam int TRACKED_WINDOW = 1;

  nk_window_plan plan;
  longint reset_end;
  longint first_credit[2];
  // first edges with a posted header, a posted data and a non-posted header credit
  longint first_kind[2][3];
  longint link_rise[2];
  bit link_was_up[2];

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function bit credit_on_pins(side_e side);
    virtual nk_port_if pins = env.port[side];
    return pins.rx_cr_p_hdr != 0 || pins.rx_cr_p_data != 0 || pins.rx_cr_np_hdr != 0 ||
        pins.rx_cr_np_data != 0 || pins.rx_cr_cpl_hdr != 0 || pins.rx_cr_cpl_data != 0;
  endfunction

  // At a rising edge the pins still show the cycle that this edge ends.
  task watch_pins();
    forever begin
      @(posedge env.sys.clk);
      for (int side = 0; side < 2; side++) begin
        bit up = env.port[side].link_up === 1'b1;
        if (env.sys.rst_n !== 1'b1) begin
          link_was_up[side] = up;
          continue;
        end
        if (up && !link_was_up[side] && link_rise[side] < 0) link_rise[side] = env.now();
        link_was_up[side] = up;
        if (first_credit[side] < 0 && credit_on_pins(side_e'(side))) first_credit[side] = env.now();
        if (first_kind[side][0] < 0 && env.port[side].rx_cr_p_hdr != 0)
          first_kind[side][0] = env.now();
        if (first_kind[side][1] < 0 && env.port[side].rx_cr_p_data != 0)
          first_kind[side][1] = env.now();
        if (first_kind[side][2] < 0 && env.port[side].rx_cr_np_hdr != 0)
          first_kind[side][2] = env.now();
      end
    end
  endtask

  // Global reset with the chassis link held down through it, so that the host can program
  // the tracker before the chassis gets its first credits.
  task reset_chassis_down();
    fork
      env.reset(12);
      begin
        wait (env.sys.rst_n === 1'b0);
        foreach (first_credit[side]) begin
          first_credit[side] = -1;
          link_rise[side] = -1;
          foreach (first_kind[side][kind]) first_kind[side][kind] = -1;
        end
        env.driver[SIDE_C].link_target = 0;
        env.cfg[SIDE_C].link_up = 0;
        env.link_seen[SIDE_C] = 0;
      end
    join
    reset_end = env.release_edge;
  endtask

  function bit [63:0] page_offset(int unsigned round);
    return 64'h0004_0000 * (round + 1) + 64'h3000;
  endfunction

  task check_first_credit(side_e side, string what);
    longint expected = reset_end + FIRST_CREDIT_CYCLE;
    if (link_rise[side] >= 0 && link_rise[side] + 1 > expected) expected = link_rise[side] + 1;
    if (first_credit[side] >= 0)
      nk_report::info(name, $sformatf("%s: first RX credit of %s in cycle %0d%s", what,
                                      side_name(side), first_credit[side] - reset_end,
                                      (link_rise[side] >= 0) ? $sformatf(
                                      ", link up in cycle %0d", link_rise[side] - reset_end) : ""));
    if (first_credit[side] < 0)
      nk_report::error(name, $sformatf("%s: no RX credit on %s", what, side_name(side)));
    else if (first_credit[side] != expected)
      nk_report::error(name, $sformatf(
                       "%s: first RX credit of %s in cycle %0d, expected cycle %0d", what,
                       side_name(side), first_credit[side] - reset_end, expected - reset_end));
  endtask

  // A TLP driven after the edge that shows its credits arrives at the next edge.
  task check_first_tlp(nk_tlp tlp, side_e side, string what);
    longint allowed = tlp.is_posted() ? first_kind[side][0] : first_kind[side][2];
    if (tlp.is_posted() && first_kind[side][1] > allowed) allowed = first_kind[side][1];
    if (tlp.rx_time != allowed + 1)
      nk_report::error(name, $sformatf(
                       "%s: first TLP of %s arrived in cycle %0d, credits allowed cycle %0d", what,
                       side_name(side), tlp.rx_time - 1 - reset_end, allowed - reset_end));
  endtask

  // the tracked write must be in its epoch's log
  task check_recorded(nk_tlp write, int unsigned round);
    bit [63:0] host_addr = plan.xlat[SIDE_C][TRACKED_WINDOW] + page_offset(round);
    bit [45:0] key = {3'(TRACKED_WINDOW), host_addr[63:21]};
    int unsigned waited;
    int unsigned completed = env.sb.completed_logs.size();
    bit found;
    env.reg_write(SIDE_H, R_CUT, 1);
    while (env.sb.completed_logs.size() == completed) begin
      @(posedge env.sys.clk);
      if (++waited > 20000) begin
        nk_report::error(name, "the epoch of the first tracked write never completed");
        return;
      end
    end
    foreach (env.sb.completed_logs[i]) begin
      nk_epoch_log log = env.sb.completed_logs[i];
      if (log.number == write.epoch && log.reported.exists(key) &&
          log.reported[key][host_addr[20:12]])
        found = 1;
    end
    if (!found)
      nk_report::error(name, $sformatf(
                       "round %0d: the write in the first cycle with credit is not in the log of epoch %0d",
                       round, write.epoch));
  endtask

  task round_after_reset(int unsigned round);
    string what = $sformatf("reset %0d", round);
    nk_tlp host_first;
    nk_tlp chassis_first;
    nk_tlp chassis_read;
    bit [31:0] values[$];

    env.phase = {what, ", host programs the tracker"};
    reset_chassis_down();
    host_first = env.make_read(SIDE_H, H_BAR + R_ID, 1, env.sw_rid(SIDE_H));
    env.send(SIDE_H, host_first);
    env.program_msix(SIDE_H);
    if (env.tracker_en) env.program_tracker();
    program_chassis_window();
    wait_commit_from_host();
    check_first_credit(SIDE_H, what);
    check_first_tlp(host_first, SIDE_H, what);
    if (!host_first.answered || host_first.answer == null)
      nk_report::error(name, {what, ": the host's first register read was not served"});

    env.phase = {what, ", chassis link up with a tracked write waiting"};
    nk_fill(values, 4, 32'h5EE9_0000 + round);
    chassis_first = env.make_write(SIDE_C, plan.address(SIDE_C, TRACKED_WINDOW,
                                                        page_offset(round)), values, WRITER);
    chassis_read = env.make_read(SIDE_C, C_BAR + R_ID, 1, env.sw_rid(SIDE_C));
    env.send(SIDE_C, chassis_first);
    env.send(SIDE_C, chassis_read);
    env.set_link(SIDE_C, 1);
    env.wait_credits();
    env.wait_idle();
    check_first_credit(SIDE_C, what);
    check_first_tlp(chassis_first, SIDE_C, what);
    if (chassis_first.forwarded_as == null)
      nk_report::error(name, {what, ": the chassis's first write was not forwarded"});
    env.program_msix(SIDE_C);
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    if (env.tracker_en) check_recorded(chassis_first, round);
    env.wait_idle();
  endtask

  // The chassis window, written and read from the host while the chassis link is down.
  // Translation registers are shared by both BARs.
  task program_chassis_window();
    bit [63:0] base = plan.base[SIDE_C][TRACKED_WINDOW];
    bit [63:0] limit = base + plan.size[SIDE_C][TRACKED_WINDOW] - 1;
    bit [63:0] xlat = plan.xlat[SIDE_C][TRACKED_WINDOW];
    env.reg_write(SIDE_H, window_reg(SIDE_C, TRACKED_WINDOW, W_BASE_LO), base[31:0]);
    env.reg_write(SIDE_H, window_reg(SIDE_C, TRACKED_WINDOW, W_BASE_HI), base[63:32]);
    env.reg_write(SIDE_H, window_reg(SIDE_C, TRACKED_WINDOW, W_LIMIT_LO), limit[31:0]);
    env.reg_write(SIDE_H, window_reg(SIDE_C, TRACKED_WINDOW, W_LIMIT_HI), limit[63:32]);
    env.reg_write(SIDE_H, window_reg(SIDE_C, TRACKED_WINDOW, W_XLAT_LO), xlat[31:0]);
    env.reg_write(SIDE_H, window_reg(SIDE_C, TRACKED_WINDOW, W_XLAT_HI), xlat[63:32]);
    env.reg_write(SIDE_H, window_reg(SIDE_C, TRACKED_WINDOW, W_CTRL), CTRL_ENABLE | CTRL_TRACKED);
  endtask

  // the chassis window's commit, read from the host while the chassis link is down
  task wait_commit_from_host();
    bit [31:0] value;
    int unsigned tries;
    do begin
      env.reg_read(SIDE_H, window_reg(SIDE_C, TRACKED_WINDOW, W_WSTATUS), value);
      if (++tries > 100) nk_report::fatal(name, "window commit never finished");
    end while (value[0]);
  endtask

  // tracked writes over many regions, so that the bins hold entries when the reset comes
  task fill_bins();
    env.phase = "tracked writes before the next reset";
    for (int i = 0; i < 200; i++) begin
      bit [31:0] values[$];
      int window = (i % 2 == 0) ? 1 : 3;
      nk_fill(values, 2, 32'(i));
      env.send(SIDE_C, env.make_write(SIDE_C, plan.address(SIDE_C, window, 64'(i) * 64'h20_1000),
                                      values, WRITER));
    end
    env.cycles(200);
  endtask

  virtual task run();
    plan = new();
    plan.widen_tracked();
    fork
      watch_pins();
    join_none
    round_after_reset(0);
    fill_bins();
    round_after_reset(1);
  endtask
endclass
