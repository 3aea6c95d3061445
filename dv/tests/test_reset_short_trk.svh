// Short global resets in tracked traffic

// PART=write drops rst_n while a tracked write is in the pipeline, PART=cut around a cut
// that meets the stream, PART=drain at a beat in the middle of a log write on H TX,
// PART=pool while writes wait for bins (a small ring and a stall limit add overflow) and
// PART=contain around a host containment that begins during a drain. Writes carry a PASID
// prefix or none at random. With +GUESTS every guest is on, prefixed writes take their guest
// from the chassis PASID table and the others take their window's.
//
// A reference run gives the cycles in which the event is in flight, and each reset run
// replays the stimulus with rst_n low from one of them, as in test_reset_first_cycle.
// OFFSETS cycles are spread over the event and moved by the seed, and every reset lasts
// SHORTEST_RESET to LONGEST_RESET cycles (1 unless given). After each reset a tracked epoch
// and a write and read each way must pass the scoreboard.
class test_reset_short_trk extends test_reset_first_cycle;
  localparam bit [15:0] WRITER = 16'h02F0;
  localparam bit [63:0] RING_STRIDE = 64'h0000_0000_0100_0000;
  localparam bit [63:0] RECORD_STRIDE = 64'h0000_0000_0000_1000;
  localparam int unsigned GUEST_VECTORS = 16;
  localparam int unsigned STREAM = 48;
  localparam int unsigned DENSE_REGIONS = 40;
  localparam int unsigned POOL_EXTRA = 40;
  localparam int unsigned POOL_RING = 64;
  localparam int unsigned POOL_STALL = 96;
  localparam int unsigned LATE_WRITES = 12;
  localparam int unsigned DRAIN_WAIT = 60000;
  localparam int unsigned DRAIN_SETTLE = 2000;

  typedef struct {
    int unsigned guest;
    int window;
    int unsigned region;
    int unsigned page;
    int unsigned dwords;
    bit prefix;
    int unsigned at;
  } planned_write_t;

  bit guests;
  int unsigned offsets = 6;
  int unsigned longest = 1;
  planned_write_t planned[$];
  // host register writes of the stimulus, by cycle from its start
  int unsigned cut_at;
  int unsigned contain_at;
  int unsigned ring_slots = 4096;

  // the stimulus of the run in progress
  nk_tlp writes[$];
  nk_tlp cut_write;
  nk_tlp contain_write;
  bit contain_sent;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // ---------------------------------------------------------------------------------------
  // setup

  task program_guests();
    for (int g = 0; g < TRK_GUESTS; g++) begin
      bit [63:0] ring = RING_BASE + 64'(g) * RING_STRIDE;
      bit [63:0] crec = CREC_ADDR + 64'(g) * RECORD_STRIDE;
      bit [63:0] pidx = PIDX_ADDR + 64'(g) * RECORD_STRIDE;
      env.reg_write(SIDE_H, trk_reg(g, R_RING_BASE_LO), ring[31:0]);
      env.reg_write(SIDE_H, trk_reg(g, R_RING_BASE_HI), ring[63:32]);
      env.reg_write(SIDE_H, trk_reg(g, R_RING_SIZE), ring_slots);
      env.reg_write(SIDE_H, trk_reg(g, R_RING_CONS), 0);
      env.reg_write(SIDE_H, trk_reg(g, R_CREC_ADDR_LO), crec[31:0]);
      env.reg_write(SIDE_H, trk_reg(g, R_CREC_ADDR_HI), crec[63:32]);
      env.reg_write(SIDE_H, trk_reg(g, R_PIDX_ADDR_LO), pidx[31:0]);
      env.reg_write(SIDE_H, trk_reg(g, R_PIDX_ADDR_HI), pidx[63:32]);
    end
    for (int g = 1; g < TRK_GUESTS; g++)
      env.reg_write(SIDE_H, R_MSIX_SRC_VEC + 16'(4 * (IRQ_EPOCH_GUEST1 + g - 1)),
                    GUEST_VECTORS + g);
    env.reg_write(SIDE_H, R_GUEST_EN, (1 << TRK_GUESTS) - 1);
  endtask

  // chassis PASID entry g maps PASID_FIRST + g of the writer to guest g
  task map_pasids();
    for (int g = 0; g < TRK_GUESTS; g++) begin
      bit [19:0] pasid = PASID_FIRST + 20'(g);
      env.reg_write(SIDE_H, pasid_reg(SIDE_C, g, P_SRC), 32'(pasid));
      env.reg_write(SIDE_H, pasid_reg(SIDE_C, g, P_RID), 32'(WRITER));
      env.reg_write(SIDE_H, pasid_reg(SIDE_C, g, P_XLAT), {5'h0, 3'(g), 4'h0, pasid});
    end
    env.reg_write(SIDE_H, xlat_block(SIDE_C) + X_PASID_VALID, (1 << TRK_GUESTS) - 1);
    env.reg_write(SIDE_H, xlat_block(SIDE_C) + X_XCTRL, XCTRL_PASID);
  endtask

  // Everything after the credits: MSI-X, the tracker, the windows and the timeouts
  task program_all();
    env.program_msix(SIDE_H);
    env.program_msix(SIDE_C);
    if (env.tracker_en) begin
      if (guests) program_guests();
      else env.program_tracker(ring_slots);
      if (part == "pool") env.reg_write(SIDE_H, R_STALL_LIMIT, POOL_STALL);
      env.reg_write(SIDE_H, R_TRK_CTRL, 1);
    end
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    plan.apply(env);
    // untagged writes of tracked window w belong to guest w
    if (guests)
      for (int w = 1; w < NUM_WIN; w += 2)
        env.reg_write(SIDE_H, window_reg(SIDE_C, w, W_CTRL),
                      CTRL_ENABLE | CTRL_TRACKED | (32'(w) << CTRL_GUEST_SHIFT));
    if (guests) map_pasids();
    for (int port = 0; port < 2; port++) begin
      env.reg_write(SIDE_H, npt_block(side_e'(port)) + N_PRESCALE, TIMEOUT_PRESCALE);
      env.reg_write(SIDE_H, npt_block(side_e'(port)) + N_LIMIT, TIMEOUT_LIMIT);
    end
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    if (guests) for (int w = 1; w < NUM_WIN; w += 2) env.wait_commit(SIDE_C, w);
  endtask

  task start_trk();
    env.phase = "bring-up";
    env.reset();
    env.wait_credits();
    program_all();
  endtask

  // ---------------------------------------------------------------------------------------
  // stimulus

  function int unsigned cut_set();
    return guests ? 32'h0000_00A5 : 32'h1;
  endfunction

  // drawn once and replayed in every run
  function void draw_plan();
    int unsigned at;
    planned.delete();
    case (part)
      "drain", "contain": begin
        // dense regions, then one-dword writes of the next epoch while it drains
        for (int region = 0; region < DENSE_REGIONS; region++)
          for (int word = 0; word < 8; word++) begin
            planned_write_t write;
            write.guest = guests ? region % TRK_GUESTS : 0;
            write.window = 1;
            write.region = region;
            write.page = 64 * word + region % 64;
            write.dwords = 1;
            write.prefix = guests ? 1 : $urandom_range(1) == 0;
            write.at = 0;
            planned.push_back(write);
          end
        cut_at = DENSE_REGIONS * 8 + 80;
        for (int i = 0; i < LATE_WRITES; i++) begin
          planned_write_t write;
          write.guest = $urandom_range(TRK_GUESTS - 1);
          write.window = 3;
          write.region = $urandom_range(7);
          write.page = $urandom_range(511);
          write.dwords = 1;
          write.prefix = $urandom_range(1) == 0;
          write.at = cut_at + 20 + 8 * i;
          planned.push_back(write);
        end
        contain_at = cut_at + 4 + $urandom_range(20);
      end
      "pool": begin
        // more regions than bins, one dword each at full rate
        for (int i = 0; i < NUM_BINS + POOL_EXTRA; i++) begin
          planned_write_t write;
          write.guest = guests ? i % TRK_GUESTS : 0;
          write.window = (i % 2 == 0) ? 1 : 3;
          write.region = i / 2;
          write.page = $urandom_range(511);
          write.dwords = $urandom_range(2, 1);
          write.prefix = guests ? i % 3 != 0 : $urandom_range(1) == 0;
          write.at = 0;
          planned.push_back(write);
        end
        cut_at = NUM_BINS + POOL_EXTRA / 2 + $urandom_range(100);
      end
      default: begin
        for (int i = 0; i < STREAM; i++) begin
          planned_write_t write;
          write.guest = $urandom_range(TRK_GUESTS - 1);
          write.window = 1 + 2 * $urandom_range(3);
          write.region = $urandom_range(7);
          write.page = $urandom_range(511);
          write.dwords = $urandom_range(1) ? 1 : $urandom_range(WRITE_DWORDS, 2);
          write.prefix = $urandom_range(1) == 0;
          write.at = at;
          at += $urandom_range(3);
          planned.push_back(write);
        end
        cut_at = 30 + $urandom_range(40);
      end
    endcase
  endfunction

  function nk_tlp planned_tlp(planned_write_t write);
    bit [31:0] values[$];
    bit [63:0] offset = 64'(write.region) * 64'h20_0000 + 64'(write.page) * 64'h1000;
    nk_tlp tlp;
    nk_fill(values, write.dwords, 32'(write.guest << 24) ^ 32'(write.region * 512 + write.page));
    tlp = env.make_write(SIDE_C, plan.address(SIDE_C, write.window, offset), values, WRITER);
    if (write.prefix) begin
      tlp.pfx_valid = 1;
      tlp.pfx = nk_pasid_prefix(PASID_FIRST + 20'(guests ? write.guest : 0));
    end
    return tlp;
  endfunction

  function nk_tlp host_reg_write(side_e from, bit [15:0] offset, bit [31:0] value, longint when);
    bit [31:0] values[$];
    nk_tlp tlp;
    values.push_back(value);
    tlp = env.make_write(from, env.cfg[from].reg_bar_base + offset, values, env.sw_rid(from));
    tlp.not_before = when;
    return tlp;
  endfunction

  // The TLPs are made afresh for every run and enter from edge first on.
  function void send_plan(longint first);
    writes.delete();
    cut_write = null;
    contain_write = null;
    contain_sent = 0;
    // the chassis contains the host, as in test_contain_drain_ovf
    if (part == "contain")
      contain_write = host_reg_write(SIDE_C, R_ERR_CONTAIN, 32'(1) << SIDE_H, first + contain_at);
    foreach (planned[i]) begin
      nk_tlp tlp = planned_tlp(planned[i]);
      // The chassis queue keeps its order, so the CONTAIN write goes in among the writes
      // by its time.
      if (contain_write != null && !contain_sent && planned[i].at > contain_at)
        send_contain();
      tlp.not_before = first + planned[i].at;
      env.send(SIDE_C, tlp);
      writes.push_back(tlp);
    end
    if (contain_write != null && !contain_sent) send_contain();
    cut_write = host_reg_write(SIDE_H, guests ? R_GUEST_CUT : R_CUT, cut_set(), first + cut_at);
    env.send(SIDE_H, cut_write);
  endfunction

  function void send_contain();
    env.send(SIDE_C, contain_write);
    contain_sent = 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // reference run

  function nk_epoch_log first_log();
    return env.model.trk.log_of(0);
  endfunction

  // the cycles of the reference, from the stimulus on, in which the part's event is in flight
  function void find_events(longint first, ref longint events[$]);
    nk_epoch_log log = first_log();
    longint low;
    longint high;
    events.delete();
    if (log == null || log.cut_edge < 0)
      nk_report::fatal(name, "stimulus: no cut taken in the reference run");
    case (part)
      "write": begin
        low = writes[0].rx_time - 1;
        high = low;
        foreach (writes[i])
          if (writes[i].forwarded_as != null && writes[i].forwarded_as.tx_time > high)
            high = writes[i].forwarded_as.tx_time;
        for (longint cycle = low; cycle < high; cycle++) events.push_back(cycle);
      end
      "cut": for (longint cycle = log.cut_edge - 4; cycle <= log.cut_edge + 6; cycle++)
        events.push_back(cycle);
      "drain":
      for (longint cycle = log.cut_edge; log.seen_crec && cycle < log.crec_time; cycle++)
        if (pins[SIDE_H].exists(cycle) && (pins[SIDE_H][cycle].valid & ~pins[SIDE_H][cycle].sop) !== '0)
          events.push_back(cycle);
      "pool": begin
        low = writes[NUM_BINS - 16].rx_time - 1;
        high = log.seen_crec ? log.crec_time : log.cut_edge + 200;
        for (longint cycle = low; cycle < high; cycle++) events.push_back(cycle);
      end
      default: begin
        if (contain_write.rx_time <= 0)
          nk_report::fatal(name, "stimulus: the CONTAIN write did not enter");
        low = contain_write.rx_time + 3;
        for (longint cycle = low; cycle < low + 48; cycle++) events.push_back(cycle);
      end
    endcase
    if (events.size() == 0)
      nk_report::fatal(name, {"stimulus: nothing in flight in the reference run of part ", part});
    if (part == "pool")
      nk_report::info(name, $sformatf("pool: pool full %0b, %0d discards of guest 0, overflow declared %0b",
                                      env.model.trk.pool_full_sticky, env.model.trk.discards,
                                      log.declared_overflow));
    if (part == "contain")
      nk_report::info(name, $sformatf("contain: host contained at %0d, while epoch 0 drained %0b",
                                      contain_write.rx_time + 7 - first, log.host_contained >= 0));
    nk_report::info(name, $sformatf(
                    "%s: cut at %0d, %0d cycles in flight from %0d to %0d after the stimulus, log %s",
                    part, log.cut_edge - first, events.size(), events[0] - first,
                    events[events.size()-1] - first,
                    log.seen_crec ? $sformatf("complete at %0d", log.crec_time - first) : "open"));
  endfunction

  // OFFSETS cycles spread over the events, each moved within its share by the seed
  function void pick_targets(longint events[$], ref longint targets[$]);
    int unsigned count = (offsets < events.size()) ? offsets : events.size();
    targets.delete();
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned low = i * events.size() / count;
      int unsigned high = (i + 1) * events.size() / count - 1;
      targets.push_back(events[$urandom_range(high, low)]);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // after the reset

  task wait_drained();
    int unsigned waited;
    while (env.model.trk.any_draining()) begin
      @(posedge env.sys.clk);
      if (++waited > DRAIN_WAIT) begin
        foreach (env.model.trk.guests[g]) begin
          nk_trk_model own = env.model.trk.guests[g];
          bit [31:0] status;
          bit [31:0] epochs;
          if (own == null || !own.draining()) continue;
          env.reg_read(SIDE_H, trk_reg(g, R_TRK_STATUS), status);
          env.reg_read(SIDE_H, trk_reg(g, R_EPOCHS_CNT), epochs);
          nk_report::info(name, $sformatf(
                          "guest %0d: TRK_STATUS %08h, EPOCHS_CNT %0d, completion record address written %0b",
                          g, status, epochs,
                          env.mem[SIDE_H].written(guests ? CREC_ADDR + 64'(g) * RECORD_STRIDE : CREC_ADDR)));
          foreach (own.logs[number])
            if (own.logs[number].closed && !own.logs[number].completed)
              nk_report::info(name, $sformatf(
                              "guest %0d epoch %0d open: cut at %0d, record %0b, index %0b, completion %0b, lost in the flush %0b, host contained at %0d",
                              g, number, own.logs[number].cut_edge, own.logs[number].seen_record,
                              own.logs[number].seen_pidx, own.logs[number].seen_crec,
                              own.logs[number].lost_in_flush, own.logs[number].host_contained));
        end
        nk_report::fatal(name, "an epoch never completed");
      end
    end
  endtask

  task set_up_after();
    env.wait_credits();
    program_all();
  endtask

  // A tracked epoch with and without prefixes, cut and drained, then a write and a read
  // each way
  task epoch_after(bit [63:0] offset);
    for (int i = 0; i < 16; i++) begin
      planned_write_t write;
      write.guest = guests ? i % TRK_GUESTS : 0;
      write.window = 1 + 2 * (i % 4);
      write.region = i % 8;
      write.page = 17 * i;
      write.dwords = 1 + i % 3;
      write.prefix = i % 2;
      env.send(SIDE_C, planned_tlp(write));
    end
    env.wait_idle(10);
    env.reg_write(SIDE_H, guests ? R_GUEST_CUT : R_CUT, guests ? (1 << TRK_GUESTS) - 1 : 1);
    env.sync(SIDE_H);
    wait_drained();
    traffic_resumes(offset);
    for (int g = 0; g < (guests ? TRK_GUESTS : 1); g++)
      if (!env.model.trk.guests[g].log_of(0).seen_crec)
        nk_report::error(name, $sformatf("%s: guest %0d sent no completion record after the reset",
                                         env.phase, g));
  endtask

  // ---------------------------------------------------------------------------------------

  virtual task run();
    longint events[$];
    longint targets[$];
    longint reference;
    int unsigned shortest = 1;
    nk_tlp sent[$];

    void'($value$plusargs("PART=%s", part));
    if (!(part inside {"write", "cut", "drain", "pool", "contain"})) begin
      nk_report::error(name, {"no part ", part});
      return;
    end
    if (!env.tracker_en) begin
      nk_report::error(name, "needs the tracker");
      return;
    end
    guests = $test$plusargs("GUESTS");
    void'($value$plusargs("SHORTEST_RESET=%d", shortest));
    longest = shortest;
    void'($value$plusargs("LONGEST_RESET=%d", longest));
    void'($value$plusargs("OFFSETS=%d", offsets));
    if (part == "pool") ring_slots = POOL_RING;
    // Idle halves between TLPs are drawn at random, and a replay needs the reference's timing.
    for (int port = 0; port < 2; port++) env.driver[port].idle_half_pct = 0;
    plan = new();
    plan.widen_tracked();
    fork
      record_pins();
    join_none
    draw_plan();

    start_trk();
    env.wait_idle();
    env.phase = $sformatf("%s reference run", part);
    reference = env.now() + LEAD;
    send_plan(reference);
    env.wait_idle();
    // The flush can drop a completion record that waits in LP, and the model then leaves
    // that drain open, so the contained reference run waits a fixed time instead.
    if (part == "contain") begin
      env.leave_containment(SIDE_C, SIDE_H);
      env.cycles(DRAIN_SETTLE);
    end else wait_drained();
    env.wait_idle();
    find_events(reference, events);
    pick_targets(events, targets);

    for (int unsigned length = shortest; length <= longest; length++)
      foreach (targets[i]) begin
        longint first;
        longint at;
        string what;
        what = $sformatf("%s, %0d-cycle reset %0d cycles after the stimulus", part, length,
                         targets[i] - reference);
        env.phase = {what, ", setup"};
        start_trk();
        env.wait_idle();
        env.phase = what;
        first = env.now() + LEAD;
        send_plan(first);
        at = first + targets[i] - reference;
        nk_report::info(name, $sformatf("%s: rst_n low from cycle %0d", what, at));
        reset_at(at, length);
        expect_replay(reference, first, targets[i] - reference);
        expect_quiet(at, length, what);

        env.phase = {what, ", setup after it"};
        set_up_after();
        expect_first_credit(at + length, what);
        epoch_after(64'h4_0000 + 64'(i) * 64'h1000);
        env.wait_idle();
      end
  endtask
endclass
