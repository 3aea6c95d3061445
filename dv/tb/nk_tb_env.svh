// The testbench around the bridge: both controllers, the memories and completers, the
// model and the scoreboard, and the software helpers that tests call

// addresses of the test system
localparam bit [63:0] H_BAR = 64'h0000_0000_FE00_0000;
localparam bit [63:0] C_BAR = 64'h0000_0000_F000_0000;
localparam bit [63:0] MSIX_BASE = 64'h0000_0000_FEE0_0000;
localparam bit [63:0] RING_BASE = 64'h0000_0080_0000_0000;
localparam bit [63:0] CREC_ADDR = 64'h0000_0080_1000_0000;
localparam bit [63:0] PIDX_ADDR = 64'h0000_0080_1000_0100;
localparam bit [15:0] H_BDF = 16'h0300;
localparam bit [15:0] C_BDF = 16'h0800;
localparam bit [15:0] H_SW_RID = 16'h0000;
localparam bit [15:0] C_SW_RID = 16'h0100;
localparam bit [15:0] H_COMPLETER = 16'h0010;
localparam bit [15:0] C_COMPLETER = 16'h0900;
localparam int unsigned REG_READ_TIMEOUT = 20000;

class nk_env;
  virtual nk_sys_if sys;
  virtual nk_port_if port[2];
  bit tracker_en;
  bit segment_en;
  // halves per beat: 2 in the x16 build
  int unsigned lanes;

  nk_rx_driver driver[2];
  nk_tx_monitor monitor[2];
  nk_mem mem[2];
  nk_completer completer[2];
  nk_model model;
  nk_scoreboard sb;
  nk_cfg_t cfg[2];

  nk_tag_pool pools[bit [15:0]];

  longint max_cycles = 2_000_000;
  int unsigned hang_limit = 20000;
  longint last_progress;
  bit in_reset;
  // rst_n as the bridge samples it at the next rising edge, for processes woken by a falling
  // edge, at which rst_n itself changes
  bit reset_held = 1;
  longint release_edge;
  string phase = "start";

  // error pulses seen per side and severity
  int unsigned pulses_seen[2][4];

  function new(virtual nk_sys_if sys, virtual nk_port_if h_port, virtual nk_port_if c_port,
               bit tracker_en, bit segment_en = 1, int unsigned lanes = 1);
    this.sys = sys;
    port[SIDE_H] = h_port;
    port[SIDE_C] = c_port;
    this.tracker_en = tracker_en;
    this.segment_en = segment_en;
    this.lanes = lanes;
    nk_build::lanes = lanes;
    mem[SIDE_H] = new("host memory", 8'h5A);
    mem[SIDE_C] = new("chassis memory", 8'hC3);
    for (int side = 0; side < 2; side++) begin
      driver[side]  = new({side_name(side_e'(side)), " RX"}, side_e'(side), port[side], sys);
      monitor[side] = new({side_name(side_e'(side)), " TX"}, side_e'(side), port[side], sys);
      monitor[side].lanes = lanes;
      if (lanes > 1) driver[side].set_lanes(lanes);
    end
    completer[SIDE_H] = new("host completer", SIDE_H, mem[SIDE_H], driver[SIDE_H], H_COMPLETER);
    completer[SIDE_C] = new("chassis completer", SIDE_C, mem[SIDE_C], driver[SIDE_C], C_COMPLETER);
    model = new(tracker_en, segment_en);
    sb = new(mem[SIDE_H]);
    sb.model = model;
    sb.monitor = monitor;
    model.sb = sb;
    default_cfg();
  endfunction

  function void default_cfg();
    for (int side = 0; side < 2; side++) begin
      cfg[side].bdf = (side == SIDE_H) ? H_BDF : C_BDF;
      cfg[side].max_payload = 3'd1;
      cfg[side].max_read_req = 3'd2;
      cfg[side].bus_master_en = 1;
      cfg[side].mem_space_en = 1;
      cfg[side].reg_bar_base = (side == SIDE_H) ? H_BAR : C_BAR;
      cfg[side].msix_en = 1;
      cfg[side].msix_fn_mask = 0;
      cfg[side].link_up = 1;
      driver[side].link_target = 1;
    end
  endfunction

  function longint now();
    return longint'(sys.cycle);
  endfunction

  function void drive_cfg(side_e side);
    port[side].cfg_bdf <= cfg[side].bdf;
    port[side].cfg_max_payload <= cfg[side].max_payload;
    port[side].cfg_max_read_req <= cfg[side].max_read_req;
    port[side].cfg_bus_master_en <= cfg[side].bus_master_en;
    port[side].cfg_mem_space_en <= cfg[side].mem_space_en;
    port[side].cfg_reg_bar_base <= cfg[side].reg_bar_base;
    port[side].cfg_msix_en <= cfg[side].msix_en;
    port[side].cfg_msix_fn_mask <= cfg[side].msix_fn_mask;
  endfunction

  // A sideband change reaches the bridge at the next edge; the model takes it then.
  task set_cfg(side_e side, nk_cfg_t value);
    @(posedge sys.clk);
    cfg[side] = value;
    cfg[side].link_up = driver[side].link_target;
    drive_cfg(side);
    model.set_cfg(side, cfg[side], now() + 1);
    completer[side].max_payload = size_code_bytes(value.max_payload);
  endtask

  // ---------------------------------------------------------------------------------------
  // processes

  task start();
    for (int side = 0; side < 2; side++) begin
      drive_cfg(side_e'(side));
      completer[side].max_payload = size_code_bytes(cfg[side].max_payload);
    end
    sys.rst_n <= 1'b0;
    fork
      driver[SIDE_H].run();
      driver[SIDE_C].run();
      monitor[SIDE_H].run();
      monitor[SIDE_C].run();
      pulse_watch();
      link_watch();
      ticker();
    join_none
  endtask

  task pulse_watch();
    forever begin
      @(posedge sys.clk);
      if (sys.rst_n !== 1'b1) continue;
      for (int side = 0; side < 2; side++) begin
        if (port[side].err_cor === 1'b1) pulses_seen[side][SEV_COR]++;
        if (port[side].err_nonfatal === 1'b1) pulses_seen[side][SEV_NONFATAL]++;
        if (port[side].err_fatal === 1'b1) pulses_seen[side][SEV_FATAL]++;
      end
    end
  endtask

  task ticker();
    forever begin
      @(negedge sys.clk);
      tick();
    end
  endtask

  // Once per cycle, after the rising edge: arrivals into the model, the model's cycle,
  // TLPs seen on TX into the scoreboard, then completers and the watchdog.
  function void tick();
    longint at_cycle = now();
    nk_report::phase = phase;
    for (int side = 0; side < 2; side++) begin
      while (driver[side].arrivals.size() != 0) begin
        nk_tlp tlp = driver[side].arrivals.pop_front();
        if (lanes > 1) sample_half(side_e'(side), 0, tlp.rx_time, tlp.rx_half, tlp.halves());
        if (tlp.is_non_posted()) void'(sb.request_sent(tlp));
        model.arrive(tlp);
        last_progress = at_cycle;
      end
      while (driver[side].cut_short.size() != 0) begin
        nk_tlp tlp = driver[side].cut_short.pop_front();
        sb.coverage.sample_link_cut(tlp.rx_half, tlp.sent_beats, tlp.is_cpl());
      end
    end
    if (!in_reset) model.advance(at_cycle);
    for (int side = 0; side < 2; side++) begin
      while (monitor[side].cut_off.size() != 0)
      sb.cut_off(side_e'(side), monitor[side].cut_off.pop_front());
      while (monitor[side].received.size() != 0) begin
        nk_tlp tlp = monitor[side].received.pop_front();
        if (lanes > 1) sample_half(side_e'(side), 1, tlp.tx_time, tlp.tx_half, tlp.halves());
        last_progress = at_cycle;
        sb.observe(side_e'(side), tlp);
        if (lanes > 1) sample_two_starts(side_e'(side), tlp);
        if (tlp.nullified) continue;
        // A read that ended on the pins as the link fell reaches us after the completer's
        // flush. The controller lost it with the link, so it is not answered.
        if (tlp.is_mem_rd() && !model.bar_hit(side_e'(side), tlp.addr) && cfg[side].link_up)
          completer[side].request(tlp, at_cycle);
        else if (tlp.is_mem_wr() && side == SIDE_C) mem[SIDE_C].write_tlp(tlp);
      end
      completer[side].tick(at_cycle);
    end
    if (!in_reset) sb.resolve_flush(at_cycle);
    recycle_tags();
    if (sb.consume_requests != 0 && tracker_en) begin
      sb.consume_requests = 0;
      foreach (sb.consume_due[g]) begin
        if (!sb.consume_due[g]) continue;
        sb.consume_due[g] = 0;
        reg_write(SIDE_H, trk_reg(g, R_RING_CONS), sb.consume_value[g]);
        model.trk.guests[g].ring_cons = sb.consume_value[g];
      end
    end
    if (at_cycle > max_cycles)
      nk_report::fatal("watchdog", $sformatf("test ran past %0d cycles in %s", max_cycles, phase));
    if (busy() && at_cycle - last_progress > hang_limit)
      nk_report::fatal("watchdog", $sformatf(
                       "nothing moved for %0d cycles in %s: %s", hang_limit, phase, busy_text()));
    if (!busy()) last_progress = at_cycle;
  endfunction

  // start cycle and half of the last TLP per side and direction, for the beat cover point
  longint last_start[2][2] = '{'{-1, -1}, '{-1, -1}};

  function void sample_half(side_e side, bit on_tx, longint start, int unsigned half,
                            int unsigned halves);
    bit shared_beat = half == 1 && last_start[side][on_tx] == start;
    last_start[side][on_tx] = start;
    sb.coverage.sample_half(side, on_tx, half, halves, shared_beat);
  endfunction

  // The TLP in the low half of a two-start beat is one half long, so it is the one taken
  // just before the TLP that starts in the high half.
  nk_tlp last_taken[2];

  function void sample_two_starts(side_e side, nk_tlp tlp);
    nk_tlp low = last_taken[side];
    last_taken[side] = tlp;
    if (low == null || tlp.tx_half != 1 || low.tx_half != 0) return;
    if (low.tx_time != tlp.tx_time || low.tx_queue < 0 || tlp.tx_queue < 0) return;
    sb.coverage.sample_two_starts(nk_coverage::queue_e'(low.tx_queue),
                                 nk_coverage::queue_e'(tlp.tx_queue));
  endfunction

  function void recycle_tags();
    while (sb.finished.size() != 0) begin
      nk_tlp request = sb.finished.pop_front();
      if (pools.exists(request.req_id)) pools[request.req_id].give(request.tag);
    end
  endfunction

  function bit busy();
    if (!driver[SIDE_H].idle() || !driver[SIDE_C].idle()) return 1;
    if (completer[SIDE_H].pending.size() != 0 || completer[SIDE_C].pending.size() != 0) return 1;
    if (completer[SIDE_H].held.size() != 0 || completer[SIDE_C].held.size() != 0) return 1;
    for (int side = 0; side < 2; side++)
    for (int kind = 0; kind < 3; kind++)
    for (int i = 0; i < sb.forwarded[side][kind].size(); i++)
    if (!sb.forwarded[side][kind][i].src.aborted && !sb.forwarded[side][kind][i].may_vanish)
      return 1;
    if (sb.open_requests(SIDE_H) != 0 || sb.open_requests(SIDE_C) != 0) return 1;
    return 0;
  endfunction

  function string busy_text();
    return $sformatf(
        "H RX %0d queued (credits %s), C RX %0d queued (credits %s), expected on H TX %0d/%0d/%0d, on C TX %0d/%0d/%0d, open requests H %0d C %0d",
        driver[SIDE_H].pending(),
        driver[SIDE_H].credit_text(),
        driver[SIDE_C].pending(),
        driver[SIDE_C].credit_text(),
        sb.forwarded[SIDE_H][0].size(),
        sb.forwarded[SIDE_H][1].size(),
        sb.forwarded[SIDE_H][2].size(),
        sb.forwarded[SIDE_C][0].size(),
        sb.forwarded[SIDE_C][1].size(),
        sb.forwarded[SIDE_C][2].size(),
        sb.open_requests(
            SIDE_H
        ),
        sb.open_requests(
            SIDE_C
        )
    );
  endfunction

  // ---------------------------------------------------------------------------------------
  // reset and links

  // Global reset for some cycles; everything in flight is forgotten.
  // rst_n changes at the falling edge, so that the bound assertions' disable conditions take
  // it at the same rising edges as the registers. Changed just after a rising edge, it would
  // disable them an edge early and enable them an edge before the registers leave reset.
  // The change is scheduled inside the assignment, so that this process waits on rising
  // edges alone. The order of the processes woken by an edge decides whether a TLP queued at
  // that edge goes in the same cycle, and the tests' timing rests on it.
  task reset(int unsigned cycles = 10);
    @(posedge sys.clk);
    in_reset = 1;
    reset_held = 1;
    for (int side = 0; side < 2; side++) begin
      drive_cfg(side_e'(side));
      completer[side].max_payload = size_code_bytes(cfg[side].max_payload);
    end
    sys.rst_n <= @(negedge sys.clk) 1'b0;
    repeat (cycles) @(posedge sys.clk);
    flush_all();
    reset_held = 0;
    release_edge = now() + 1;
    model.reset(release_edge);
    // the model counts error reports from the reset on
    foreach (pulses_seen[side, level]) pulses_seen[side][level] = 0;
    for (int side = 0; side < 2; side++) model.set_cfg(side_e'(side), cfg[side], release_edge);
    in_reset = 0;
    sys.rst_n <= @(negedge sys.clk) 1'b1;
    @(posedge sys.clk);
  endtask

  function void flush_all();
    for (int side = 0; side < 2; side++) begin
      driver[side].drop_all();
      completer[side].flush();
    end
    sb.flush();
    pools.delete();
  endfunction

  // Wait until both controllers hold the full credits that the bridge advertises.
  task wait_credits(int unsigned limit = 1000);
    int unsigned waited;
    while (!(driver[SIDE_H].credits_full() && driver[SIDE_C].credits_full())) begin
      @(posedge sys.clk);
      if (++waited > limit)
        nk_report::fatal("env", {
                         "RX credits not returned after reset: H ",
                         driver[SIDE_H].credit_text(),
                         ", C ",
                         driver[SIDE_C].credit_text()
                         });
    end
  endtask

  // Link of one side down or up. Going down, the controller loses what it had queued and
  // the requests it had open, and its completer forgets the answers it still owed.
  task set_link(side_e side, bit up);
    @(posedge sys.clk);
    driver[side].link_target = up;
    repeat (3) @(posedge sys.clk);
  endtask

  // the driver has changed link_up; the bridge sees it at the next edge
  function void link_changed(side_e side, bit up);
    if (cfg[side].link_up == up) return;
    cfg[side].link_up = up;
    if (!up) begin
      driver[side].drop_all();
      completer[side].flush();
      sb.link_down(side, now() + 1);
    end
    model.link_event(side, up, now() + 1);
  endfunction

  // watch for a link that the driver took down by itself, at a chosen beat
  // A test that holds a link down through a global reset clears its bit here, because the
  // link then never falls.
  bit link_seen[2] = '{1, 1};

  task link_watch();
    forever begin
      @(negedge sys.clk);
      for (int side = 0; side < 2; side++) begin
        if (driver[side].link_state != link_seen[side] && !reset_held) begin
          link_seen[side] = driver[side].link_state;
          link_changed(side_e'(side), link_seen[side]);
        end
      end
    end
  endtask

  // Read CONTAIN and write it back with one side's bit clear. The exit waits for the flush,
  // so software polls until the bit reads 0.
  localparam int unsigned CONTAIN_POLLS = 100;

  task leave_containment(side_e from, side_e side);
    bit [31:0] value;
    reg_read(from, R_ERR_CONTAIN, value);
    value[side] = 0;
    reg_write(from, R_ERR_CONTAIN, value);
    for (int poll = 0; poll <= CONTAIN_POLLS; poll++) begin
      reg_read(from, R_ERR_CONTAIN, value);
      if (!value[side]) return;
    end
    nk_report::error("env", $sformatf(
                     "%s still contained after %0d polls of CONTAIN", side_name(side), CONTAIN_POLLS
                     ));
  endtask

  // ---------------------------------------------------------------------------------------
  // software on either side

  function bit [15:0] sw_rid(side_e side);
    return (side == SIDE_H) ? H_SW_RID : C_SW_RID;
  endfunction

  function bit [9:0] take_tag(bit [15:0] req_id);
    bit [9:0] tag;
    if (!pools.exists(req_id)) pools[req_id] = new(req_id);
    if (!pools[req_id].take(tag))
      nk_report::fatal("env", $sformatf("requester %04h out of tags", req_id));
    return tag;
  endfunction

  function bit has_tag(bit [15:0] req_id);
    if (!pools.exists(req_id)) pools[req_id] = new(req_id);
    return pools[req_id].free.size() != 0;
  endfunction

  function nk_tlp make_write(side_e side, bit [63:0] addr, bit [31:0] values[$], bit [15:0] req_id);
    nk_tlp tlp = new();
    tlp.fmt_type = (addr[63:32] != 0) ? FT_MWR64 : FT_MWR32;
    tlp.addr = addr;
    tlp.req_id = req_id;
    tlp.length = 10'(values.size());
    tlp.first_be = 4'hF;
    tlp.last_be = (values.size() > 1) ? 4'hF : 4'h0;
    foreach (values[i]) for (int b = 0; b < 4; b++) tlp.payload.push_back(values[i][8*b+:8]);
    return tlp;
  endfunction

  function nk_tlp make_read(side_e side, bit [63:0] addr, int unsigned dwords, bit [15:0] req_id);
    nk_tlp tlp = new();
    tlp.fmt_type = (addr[63:32] != 0) ? FT_MRD64 : FT_MRD32;
    tlp.addr = addr;
    tlp.req_id = req_id;
    tlp.tag = take_tag(req_id);
    tlp.length = 10'(dwords);
    tlp.first_be = 4'hF;
    tlp.last_be = (dwords > 1) ? 4'hF : 4'h0;
    return tlp;
  endfunction

  function void send(side_e side, nk_tlp tlp);
    driver[side].send(tlp);
  endfunction

  function void reg_write(side_e side, bit [15:0] offset, bit [31:0] value);
    bit [31:0] values[$];
    values.push_back(value);
    driver[side].send(make_write(side, cfg[side].reg_bar_base + offset, values, sw_rid(side)));
  endfunction

  function void reg_write64(side_e side, bit [15:0] offset, bit [63:0] value);
    bit [31:0] values[$];
    values.push_back(value[31:0]);
    values.push_back(value[63:32]);
    driver[side].send(make_write(side, cfg[side].reg_bar_base + offset, values, sw_rid(side)));
  endfunction

  // A register read; the scoreboard checks the value against the model, and it comes back.
  task reg_read(side_e side, bit [15:0] offset, output bit [31:0] value, input int dwords = 1);
    nk_tlp request;
    nk_tlp answer;
    bit [63:0] wide;
    reg_read_wide(side, offset, wide, dwords);
    value = wide[31:0];
  endtask

  task reg_read_wide(side_e side, bit [15:0] offset, output bit [63:0] value, input int dwords = 2);
    nk_tlp request;
    int unsigned waited;
    request = make_read(side, cfg[side].reg_bar_base + offset, dwords, sw_rid(side));
    driver[side].send(request);
    value = 0;
    while (!request.answered) begin
      @(posedge sys.clk);
      if (++waited > REG_READ_TIMEOUT)
        nk_report::fatal(
            "env", $sformatf(
            "register read of %s %04h never answered (%s)", side_name(side), offset, busy_text()));
    end
    // a read dropped by its side's containment has no answer
    if (request.answer == null) return;
    for (int k = 0; k < request.answer.payload.size() && k < 8; k++)
      value[8*k+:8] = request.answer.payload[k];
  endtask

  // Wait until everything sent has been answered or seen, then a few quiet cycles.
  task wait_idle(int unsigned quiet = 50, int unsigned limit = 200000);
    int unsigned calm;
    int unsigned waited;
    while (calm < quiet) begin
      @(posedge sys.clk);
      if (busy()) calm = 0;
      else calm++;
      if (++waited > limit) nk_report::fatal("env", {"bridge never went idle: ", busy_text()});
    end
  endtask

  task cycles(int unsigned count);
    repeat (count) @(posedge sys.clk);
  endtask

  // ---------------------------------------------------------------------------------------
  // programming helpers

  task program_window(side_e side, int window, bit [63:0] base, bit [63:0] size, bit [63:0] xlat,
                      bit [31:0] ctrl);
    bit [63:0] limit = base + size - 1;
    reg_write(side, window_reg(side, window, W_BASE_LO), base[31:0]);
    reg_write(side, window_reg(side, window, W_BASE_HI), base[63:32]);
    reg_write(side, window_reg(side, window, W_LIMIT_LO), limit[31:0]);
    reg_write(side, window_reg(side, window, W_LIMIT_HI), limit[63:32]);
    reg_write(side, window_reg(side, window, W_XLAT_LO), xlat[31:0]);
    reg_write(side, window_reg(side, window, W_XLAT_HI), xlat[63:32]);
    reg_write(side, window_reg(side, window, W_CTRL), ctrl);
  endtask

  task wait_commit(side_e side, int window);
    bit [31:0] value;
    int unsigned tries;
    do begin
      reg_read(side, window_reg(side, window, W_WSTATUS), value);
      if (++tries > 100) nk_report::fatal("env", "window commit never finished");
    end while (value[0]);
  endtask

  // MSI-X vectors: address MSIX_BASE + 16 v, data 0x1000 + v, unmasked
  task program_msix(side_e side, bit unmask = 1);
    for (int v = 0; v < NUM_VEC; v++) begin
      reg_write(side, R_MSIX_TABLE + 16'(16 * v), MSIX_BASE[31:0] + 32'(16 * v));
      reg_write(side, R_MSIX_TABLE + 16'(16 * v + 4), MSIX_BASE[63:32]);
      reg_write(side, R_MSIX_TABLE + 16'(16 * v + 8), 32'h1000 + 32'(v));
      reg_write(side, R_MSIX_TABLE + 16'(16 * v + 12), unmask ? 32'h0 : 32'h1);
    end
    // interrupt sources on vectors 24 and up, clear of the doorbell vectors' low numbers
    for (int s = 0; s < IRQ_SOURCES_1_0; s++) reg_write(side, R_MSIX_SRC_VEC + 16'(4 * s), 32'(24 + s));
  endtask

  task program_tracker(int unsigned ring_slots = 4096);
    reg_write(SIDE_H, R_RING_BASE_LO, RING_BASE[31:0]);
    reg_write(SIDE_H, R_RING_BASE_HI, RING_BASE[63:32]);
    reg_write(SIDE_H, R_RING_SIZE, ring_slots);
    reg_write(SIDE_H, R_RING_CONS, 0);
    reg_write(SIDE_H, R_CREC_ADDR_LO, CREC_ADDR[31:0]);
    reg_write(SIDE_H, R_CREC_ADDR_HI, CREC_ADDR[63:32]);
    reg_write(SIDE_H, R_PIDX_ADDR_LO, PIDX_ADDR[31:0]);
    reg_write(SIDE_H, R_PIDX_ADDR_HI, PIDX_ADDR[63:32]);
    reg_write(SIDE_H, R_TRK_CTRL, 1);
  endtask

  task sync(side_e side);
    bit [31:0] value;
    reg_read(side, R_ID, value);
  endtask

  // ---------------------------------------------------------------------------------------
  // end of test

  task final_checks();
    bit [31:0] value;
    sb.final_checks(now());
    for (int side = 0; side < 2; side++) begin
      if (driver[side].link_target && !driver[side].credits_full())
        nk_report::error("env", $sformatf(
                         "%s RX credits not all returned at the end: %s",
                         side_name(
                             side_e'(side)
                         ),
                         driver[side].credit_text()
                         ));
    end
    for (int side = 0; side < 2; side++) begin
      for (int level = 1; level < 4; level++) begin
        int unsigned fewest;
        int unsigned most;
        model.pulse_bounds(side_e'(side), err_sev_e'(level), fewest, most);
        if (pulses_seen[side][level] < fewest || pulses_seen[side][level] > most)
          nk_report::error("errors", $sformatf(
                           "%s: %0d error pulses of severity %0d, expected %0d to %0d",
                           side_name(
                               side_e'(side)
                           ),
                           pulses_seen[side][level],
                           level,
                           fewest,
                           most
                           ));
      end
    end
  endtask

  // Print what the bridge logged, for a failing test's report.
  task print_errors(string why);
    bit [31:0] status;
    bit [31:0] info;
    bit [31:0] header[4];
    bit [31:0] counts[NUM_ERR_TYPES];
    reg_read(SIDE_H, R_ERR_STATUS, status);
    reg_read(SIDE_H, R_ERR_FIRST_INFO, info);
    for (int i = 0; i < 4; i++) reg_read(SIDE_H, R_ERR_FIRST_HDR + 16'(4 * i), header[i]);
    for (int t = 0; t < NUM_ERR_TYPES; t++) reg_read(SIDE_H, R_ERR_CNT + 16'(4 * t), counts[t]);
    $display("%s: ERR_STATUS %08h FIRST_INFO %08h FIRST_HDR %08h %08h %08h %08h", why, status,
             info, header[0], header[1], header[2], header[3]);
    for (int t = 0; t < NUM_ERR_TYPES; t++)
      if (counts[t] != 0) $display("  ERR_CNT[%0d] = %0d", t, counts[t]);
  endtask

  // Read back every error register and counter; the scoreboard compares with the model.
  task check_error_registers(side_e side = SIDE_H);
    bit [31:0] value;
    reg_read(side, R_ERR_STATUS, value);
    reg_read(side, R_ERR_FIRST_INFO, value);
    for (int i = 0; i < 4; i++) reg_read(side, R_ERR_FIRST_HDR + 16'(4 * i), value);
    for (int t = 0; t < NUM_ERR_TYPES; t++) reg_read(side, R_ERR_CNT + 16'(4 * t), value);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < NUM_CNT; k++) reg_read(side, counter_reg(side_e'(s), k), value);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) reg_read(side, cdrop_reg(side_e'(s), k), value);
  endtask
endclass
