// Common part of the x16 tests: TLPs placed in chosen halves of one beat at a chosen cycle,
// a port's credits held back, and error counts read against the specification's outcome

class nk_x16_test extends nk_guest_test;
  localparam bit [15:0] HOST_RID = 16'h00B0;
  localparam bit [15:0] CHASSIS_RID = 16'h02B0;
  localparam int unsigned SETTLE = 200;
  localparam int unsigned WAIT_LIMIT = 20000;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // halves per beat make these tests; in another build they fail at once
  function bit need_x16();
    if (env.lanes > 1) return 1;
    nk_report::error(name, "this test runs in the x16 builds only");
    return 0;
  endfunction

  function string build_name();
    return env.tracker_en ? "x16" : "x16_notrk";
  endfunction

  // TLPs of one side enter back to back, with no idle half of the driver's own choosing
  function void packed_rx(side_e side);
    env.driver[side].gap_min = 0;
    env.driver[side].gap_max = 0;
    env.driver[side].idle_half_pct = 0;
  endfunction

  function bit [15:0] requester(side_e side);
    return (side == SIDE_H) ? HOST_RID : CHASSIS_RID;
  endfunction

  function nk_tlp write_to(side_e from, int window, bit [63:0] offset, int unsigned dwords);
    bit [31:0] values[$];
    nk_fill(values, dwords, 32'h1600_0000 ^ 32'(offset));
    return env.make_write(from, plan.address(from, window, offset), values, requester(from));
  endfunction

  function nk_tlp read_from(side_e from, int window, bit [63:0] offset, int unsigned dwords,
                            bit [15:0] rid = 0);
    return env.make_read(from, plan.address(from, window, offset), dwords,
                         (rid != 0) ? rid : requester(from));
  endfunction

  // a register write of one side whose first beat is on its RX pins in cycle rx or later
  function nk_tlp reg_tlp(side_e side, bit [15:0] offset, bit [31:0] value);
    bit [31:0] values[$];
    values.push_back(value);
    return env.make_write(side, env.cfg[side].reg_bar_base + offset, values, env.sw_rid(side));
  endfunction

  // One beat with a TLP in each half (either may be null), first beat on the RX pins in
  // cycle rx, or as soon as credits allow when rx is 0. The group skips the driver's gap.
  function void beat_at(side_e side, nk_tlp low, nk_tlp high, longint rx = 0);
    if (low != null) begin
      low.not_before = rx;
      low.pack = 1;
    end
    if (high != null) begin
      high.not_before = rx;
      if (low == null) high.pack = 1;
    end
    env.driver[side].send_beat(low, high);
  endfunction

  // A stimulus that missed its cycle is a fault of the test, reported as such.
  function void on_time(nk_tlp tlp, longint rx, int unsigned half, string what);
    if (tlp.rx_time != rx || tlp.rx_half != half)
      nk_report::error(name, $sformatf(
                       "stimulus: %s entered at %0d half %0d, meant for %0d half %0d: %s", what,
                       tlp.rx_time, tlp.rx_half, rx, half, tlp.sprint()));
  endfunction

  task wait_until(longint target);
    while (env.now() < target) @(posedge env.sys.clk);
  endtask

  task wait_sent(nk_tlp tlp, string what);
    int unsigned waited;
    while (tlp.rx_time < 0) begin
      @(posedge env.sys.clk);
      if (++waited > WAIT_LIMIT) nk_report::fatal(name, {what, " never entered"});
    end
  endtask

  // Stop the controller's credit returns on a port and use up what the bridge still holds,
  // so that nothing of that class leaves until release_credits().
  task starve(side_e side, nk_cr_type_e kind);
    nk_tx_monitor monitor = env.monitor[side];
    bit [31:0] value;
    longint held;
    monitor.withhold = 1;
    held = monitor.granted_hdr[kind] - monitor.charged_hdr[kind];
    for (longint i = 0; i < held; i++) begin
      if (kind == CR_CPL) env.reg_read(side, R_ID, value);
      else env.send(other_side(side), write_to(other_side(side), 4, 64'(i % 256) * 64'h40, 1));
    end
    env.cycles(100);
    if (monitor.granted_hdr[kind] != monitor.charged_hdr[kind])
      nk_report::error(name, $sformatf("stimulus: could not use up the %s credits of %s",
                                       kind.name(), side_name(side)));
  endtask

  function void release_credits(side_e side);
    env.monitor[side].withhold = 0;
  endfunction

  // The answer of the completer behind the other side to a read from one side (the host
  // by default), kept back for the test to send.
  task held_answer(nk_tlp read, output nk_tlp answers[$], input side_e from = SIDE_H);
    nk_completer completer = env.completer[other_side(from)];
    int unsigned waited;
    int unsigned seen = completer.requests.size();
    completer.hold = 1;
    env.send(from, read);
    while (completer.requests.size() == seen) begin
      @(posedge env.sys.clk);
      if (++waited > WAIT_LIMIT) nk_report::fatal(name, "a read never reached the completer");
    end
    // answers fall due after the completer's latency
    while (completer.pending.size() != 0) @(posedge env.sys.clk);
    answers = completer.held;
    completer.held.delete();
    completer.hold = 0;
  endtask

  task wait_forwarded(nk_tlp tlp, string what);
    int unsigned waited;
    while (tlp.forwarded_as == null) begin
      @(posedge env.sys.clk);
      if (++waited > WAIT_LIMIT)
        nk_report::fatal(name, $sformatf("%s: %s never left: %s (%s)", env.phase, what,
                                         tlp.sprint(), env.busy_text()));
    end
  endtask

  task err_count(err_type_e etype, output bit [31:0] value);
    env.reg_read(SIDE_H, R_ERR_CNT + 16'(4 * etype), value);
  endtask

  task expect_err(err_type_e etype, bit [31:0] start_count, int unsigned delta, string what);
    bit [31:0] value;
    err_count(etype, value);
    if (value - start_count != delta)
      nk_report::error(name, $sformatf("%s: %s counted %0d times, expected %0d", what,
                                       etype.name(), value - start_count, delta));
  endtask

  task wait_answered(nk_tlp read, string what, int unsigned limit = WAIT_LIMIT);
    int unsigned waited;
    while (!read.answered) begin
      @(posedge env.sys.clk);
      if (++waited > limit) begin
        nk_report::error(name, {what, ": the read got no answer"});
        return;
      end
    end
  endtask

  // completion timeout of host reads toward the chassis: prescaler 1, this many cycles
  task short_timeout(int unsigned limit);
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, 1);
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, limit);
    env.sync(SIDE_H);
  endtask

  // the edge at which the model expires the tag of a forwarded host read
  function longint expiry_of(nk_tlp read);
    return env.model.tags[SIDE_C][read.forwarded_as.tag[7:0]].expire_edge;
  endfunction
endclass
