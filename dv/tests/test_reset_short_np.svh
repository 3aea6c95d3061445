// Short global resets while reads, completions and register traffic are in flight

// Both sides send reads (some left unanswered so that they time out), I/O writes, register
// reads and writes, doorbell rings and posted writes with and without a PASID prefix. Each
// round waits for a kind of TLP on the pins, then holds rst_n low for +LENGTH cycles (1 by
// default), starting +DELAY cycles after the cycle that follows it (random in 0 to 15 when
// not given). With +ON_PINS a kind of several beats must go on into the next cycle, so that
// the reset's first cycle has a later beat of it on the pins. The rounds take the kinds of
// +KINDS, a list of names separated by commas, or every kind. After each reset the bridge is
// set up again and the same mix runs to the end, checked by the scoreboard, and the
// registers that the mix touched are read back. +NO_RESET runs the rounds with the reset
// left out, to tell a fault of the reset from one of the mix.
class test_reset_short_np extends test_reset_first_cycle;
  localparam int unsigned LONGEST_DELAY = 15;
  localparam int unsigned SHORTEST_LEAD = 150;
  localparam int unsigned KIND_WAIT = 6000;
  localparam int unsigned NP_PRESCALE = 2;
  localparam int unsigned NP_LIMIT = 200;
  localparam bit [15:0] NP_WRITER[2] = '{16'h0031, 16'h0231};

  typedef enum int {
    K_READ_RX,
    K_READ_TX,
    K_CPL_RX,
    K_SPLIT_CPL_RX,
    K_CPL_TX,
    K_TIMEOUT_CPL_TX,
    K_NP_WRITE_RX,
    K_UR_CPL_TX,
    K_REG_READ_RX,
    K_REG_CPL_TX,
    K_REG_WRITE_RX,
    K_RING_RX,
    K_MSIX_TX,
    K_WRITE_RX,
    K_PREFIX_WRITE_RX,
    K_WRITE_TX,
    K_PREFIX_WRITE_TX,
    NUM_KINDS
  } kind_e;

  typedef bit [NUM_KINDS-1:0] kind_set_t;

  // kinds that can have more than one beat
  localparam kind_set_t MULTI_BEAT = (kind_set_t'(1) << K_CPL_RX) |
      (kind_set_t'(1) << K_SPLIT_CPL_RX) | (kind_set_t'(1) << K_CPL_TX) |
      (kind_set_t'(1) << K_WRITE_RX) | (kind_set_t'(1) << K_PREFIX_WRITE_RX) |
      (kind_set_t'(1) << K_WRITE_TX) | (kind_set_t'(1) << K_PREFIX_WRITE_TX);

  // kinds on the pins of each cycle, and those that go on into the next cycle
  kind_set_t seen[longint];
  kind_set_t going_on[longint];
  // kind of the TLP under way on each port and direction, or -1
  int current[2][2] = '{'{-1, -1}, '{-1, -1}};
  event recorded;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  static function string kind_name(int kind);
    case (kind)
      K_READ_RX: return "read_rx";
      K_READ_TX: return "read_tx";
      K_CPL_RX: return "cpl_rx";
      K_SPLIT_CPL_RX: return "split_cpl_rx";
      K_CPL_TX: return "cpl_tx";
      K_TIMEOUT_CPL_TX: return "timeout_cpl_tx";
      K_NP_WRITE_RX: return "np_write_rx";
      K_UR_CPL_TX: return "ur_cpl_tx";
      K_REG_READ_RX: return "reg_read_rx";
      K_REG_CPL_TX: return "reg_cpl_tx";
      K_REG_WRITE_RX: return "reg_write_rx";
      K_RING_RX: return "ring_rx";
      K_MSIX_TX: return "msix_tx";
      K_WRITE_RX: return "write_rx";
      K_PREFIX_WRITE_RX: return "prefix_write_rx";
      K_WRITE_TX: return "write_tx";
      K_PREFIX_WRITE_TX: return "prefix_write_tx";
      default: return "none";
    endcase
  endfunction

  function string kinds_text(kind_set_t kinds);
    string text;
    for (int kind = 0; kind < NUM_KINDS; kind++)
      if (kinds[kind]) text = {text, (text == "") ? "" : " ", kind_name(kind)};
    return (text == "") ? "nothing" : text;
  endfunction

  // ---------------------------------------------------------------------------------------
  // what is on the pins

  // The kind of a TLP from its header. Only the completer sends completions on RX, and in
  // this mix a CA completion on TX can only be the bridge's timeout answer and a UR one its
  // answer to an I/O write.
  function int classify(side_e side, bit on_tx, nk_beat_t beat, bit prefix);
    bit [31:0] dw[4];
    nk_tlp tlp = new();
    for (int i = 0; i < 4; i++) dw[i] = beat[32*i+:32];
    tlp.set_from_header(dw);
    if (tlp.is_mem_rd()) begin
      if (on_tx) return K_READ_TX;
      return env.model.bar_hit(side, tlp.addr) ? K_REG_READ_RX : K_READ_RX;
    end
    if (tlp.is_mem_wr()) begin
      if (on_tx) begin
        if (tlp.addr >= MSIX_BASE && tlp.addr < MSIX_BASE + 64'h1_0000) return K_MSIX_TX;
        return prefix ? K_PREFIX_WRITE_TX : K_WRITE_TX;
      end
      if (env.model.bar_hit(side, tlp.addr))
        return (tlp.addr[15:0] == R_DB_RING) ? K_RING_RX : K_REG_WRITE_RX;
      return prefix ? K_PREFIX_WRITE_RX : K_WRITE_RX;
    end
    if (tlp.is_cpl()) begin
      if (!on_tx) return (12'(4 * tlp.length - tlp.lower_addr[1:0]) < tlp.byte_count) ?
            K_SPLIT_CPL_RX : K_CPL_RX;
      if (tlp.status == CPL_CA) return K_TIMEOUT_CPL_TX;
      if (tlp.status == CPL_UR) return K_UR_CPL_TX;
      return (tlp.req_id == env.sw_rid(side)) ? K_REG_CPL_TX : K_CPL_TX;
    end
    if (!on_tx && (tlp.is_io() || tlp.is_cfg())) return K_NP_WRITE_RX;
    return -1;
  endfunction

  // At a falling edge both streams show the cycle under way.
  task watch_kinds();
    forever begin
      kind_set_t kinds;
      kind_set_t more;
      @(negedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) begin
        current = '{'{-1, -1}, '{-1, -1}};
        continue;
      end
      for (int port = 0; port < 2; port++)
        for (int on_tx = 0; on_tx < 2; on_tx++)
          for (int lane = 0; lane < env.lanes; lane++) begin
            bit valid = on_tx ? env.port[port].tx_valid[lane] : env.port[port].rx_valid[lane];
            bit sop = on_tx ? env.port[port].tx_sop[lane] : env.port[port].rx_sop[lane];
            bit eop = on_tx ? env.port[port].tx_eop[lane] : env.port[port].rx_eop[lane];
            bit prefix = on_tx ? env.port[port].tx_prefix_valid[lane] :
                env.port[port].rx_prefix_valid[lane];
            nk_beat_t beat = on_tx ? env.port[port].tx_data[lane*DATA_W+:DATA_W] :
                env.port[port].rx_data[lane*DATA_W+:DATA_W];
            if (valid !== 1'b1) continue;
            if (sop === 1'b1) current[port][on_tx] = classify(side_e'(port), on_tx, beat, prefix);
            if (current[port][on_tx] < 0) continue;
            kinds[current[port][on_tx]] = 1;
            // a split completion counts as a completion too
            if (current[port][on_tx] == K_SPLIT_CPL_RX) kinds[K_CPL_RX] = 1;
            if (eop === 1'b1) current[port][on_tx] = -1;
          end
      for (int port = 0; port < 2; port++)
        for (int on_tx = 0; on_tx < 2; on_tx++)
          if (current[port][on_tx] >= 0) begin
            more[current[port][on_tx]] = 1;
            if (current[port][on_tx] == K_SPLIT_CPL_RX) more[K_CPL_RX] = 1;
          end
      seen[env.now()] = kinds;
      going_on[env.now()] = more;
      ->recorded;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // stimulus

  function nk_tlp io_write(side_e from);
    nk_tlp tlp = new();
    tlp.fmt_type = FT_IOWR;
    tlp.addr = 64'h0000_0CF8;
    tlp.req_id = NP_WRITER[from];
    tlp.length = 1;
    tlp.first_be = 4'hF;
    tlp.tag = env.take_tag(tlp.req_id);
    repeat (4) tlp.payload.push_back(8'($urandom()));
    return tlp;
  endfunction

  // A read that the peer's completer never answers, so that its tag times out
  function void silent_read(side_e from);
    env.completer[other_side(from)].fault_queue.push_back(FAULT_SILENT);
    env.send(from, read_toward(from, 64'h8_0000 + 64'($urandom_range(63)) * 64'h40, 4));
  endfunction

  function void set_completers();
    for (int side = 0; side < 2; side++) begin
      env.completer[side].latency_min = 20;
      env.completer[side].latency_max = 120;
      env.completer[side].split = 1;
      env.completer[side].fault_queue.delete();
    end
    env.completer[SIDE_C].rcb = 64;
    env.completer[SIDE_H].rcb = 128;
  endfunction

  task set_timeouts();
    for (int side = 0; side < 2; side++) begin
      env.reg_write(SIDE_H, npt_block(side_e'(side)) + N_PRESCALE, NP_PRESCALE);
      env.reg_write(SIDE_H, npt_block(side_e'(side)) + N_LIMIT, NP_LIMIT);
    end
    env.sync(SIDE_H);
    env.sync(SIDE_C);
  endtask

  // Reads and writes through the windows, a quarter of them with a PASID prefix
  task window_traffic(int unsigned count);
    nk_traffic traffic = new(env, plan);
    traffic.desc.read_percent = 50;
    traffic.desc.max_dwords = 64;
    traffic.desc.prefix_percent = 25;
    traffic.desc.other_prefix_percent = 0;
    traffic.run(count, 12);
  endtask

  // Scratchpads, doorbells with their MSI-X messages, and I/O writes from one side
  task register_traffic(side_e side, int unsigned count);
    for (int i = 0; i < count; i++) begin
      bit [31:0] value;
      int unsigned pad = $urandom_range(7);
      case ($urandom_range(5))
        0: env.reg_write(side, R_SPAD_OWN + 16'(4 * pad), $urandom());
        1: env.reg_read(side, R_SPAD_PEER + 16'(4 * pad), value);
        // doorbells 24 and up share their vectors with the interrupt sources
        2: env.reg_write(side, R_DB_RING, 32'h1 << $urandom_range(23));
        3: begin
          env.reg_read(side, R_DB_STATUS, value);
          if (value != 0) env.reg_write(side, R_DB_STATUS, value);
        end
        4: env.send(side, io_write(side));
        default: env.reg_read(side, R_SPAD_OWN + 16'(4 * pad), value);
      endcase
      env.cycles($urandom_range(20));
    end
  endtask

  // Each branch of the mix keeps its handle in workers, so that stop_mix can end it. Verilator
  // ends only the process that is killed and leaves its forked branches running.
  std::process workers[$];

  task mix(int unsigned writes, int unsigned registers);
    silent_read(SIDE_H);
    silent_read(SIDE_C);
    fork
      begin
        workers.push_back(std::process::self());
        window_traffic(writes);
      end
      begin
        workers.push_back(std::process::self());
        register_traffic(SIDE_H, registers);
      end
      begin
        workers.push_back(std::process::self());
        register_traffic(SIDE_C, registers);
      end
    join
    workers.delete();
  endtask

  function void stop_mix(std::process traffic);
    foreach (workers[i]) workers[i].kill();
    workers.delete();
    traffic.kill();
  endfunction

  // ---------------------------------------------------------------------------------------
  // one round

  // Wait for the kind on the pins after the lead; the cycle comes back, or -1.
  task wait_kind(int kind, bit on_pins, longint begin_cycle, output longint found);
    found = -1;
    forever begin
      @(recorded);
      if (env.now() < begin_cycle + SHORTEST_LEAD) continue;
      if (env.now() > begin_cycle + KIND_WAIT) return;
      if (seen[env.now()][kind] && (!on_pins || !MULTI_BEAT[kind] || going_on[env.now()][kind]))
      begin
        found = env.now();
        return;
      end
    end
  endtask

  // Registers that the mix wrote, read from both sides; the scoreboard compares them with
  // the model.
  task read_back();
    bit [31:0] value;
    for (int side = 0; side < 2; side++) begin
      env.reg_read(side_e'(side), R_DB_STATUS, value);
      env.reg_read(side_e'(side), R_MSIX_PBA, value);
      for (int pad = 0; pad < 8; pad++)
        env.reg_read(side_e'(side), R_SPAD_OWN + 16'(4 * pad), value);
      for (int npt = 0; npt < 2; npt++)
        env.reg_read(side_e'(side), npt_block(side_e'(npt)) + N_LIVE, value);
    end
    for (int npt = 0; npt < 2; npt++) begin
      env.reg_read(SIDE_H, npt_block(side_e'(npt)) + N_LIVE, value);
      if (value != 0)
        nk_report::error(name, $sformatf("%s: %0d tags of the %s tracker live once idle",
                                         env.phase, value, side_name(side_e'(npt))));
    end
  endtask

  task round(int kind, int unsigned delay, int unsigned length, bit on_pins);
    std::process traffic;
    longint begin_cycle = env.now();
    longint found;
    longint first;
    string what;

    what = $sformatf("%s, %0d-cycle reset %0d cycles after it", kind_name(kind), length,
                     delay + 1);
    env.phase = {what, ", mix"};
    fork
      begin
        traffic = std::process::self();
        mix(400, 400);
      end
    join_none
    wait_kind(kind, on_pins, begin_cycle, found);
    if (found < 0) begin
      stop_mix(traffic);
      nk_report::error(name, {"stimulus: no ", kind_name(kind), " in the mix"});
      env.reset(length);
      set_up_again();
      set_timeouts();
      return;
    end
    repeat (delay) @(negedge env.sys.clk);
    if ($test$plusargs("NO_RESET")) begin
      stop_mix(traffic);
      env.wait_idle();
      mix(60, 12);
      env.wait_idle();
      read_back();
      env.wait_idle();
      return;
    end

    // a reset asked in this cycle has rst_n low from the next one
    first = env.now() + 1;
    stop_mix(traffic);
    nk_report::info(name, $sformatf(
                    "%s: %s in cycle %0d, rst_n low from cycle %0d with open requests H %0d C %0d",
                    what, kind_name(kind), found, first, env.sb.open_requests(SIDE_H),
                    env.sb.open_requests(SIDE_C)));
    env.reset(length);
    env.cycles(2);
    for (longint cycle = first - 1; cycle <= first + length; cycle++)
      if (pins[SIDE_H][cycle].reset != (cycle >= first && cycle < first + length))
        nk_report::fatal(name, $sformatf("stimulus: rst_n was not low in cycles %0d to %0d alone",
                                         first, first + length - 1));
    nk_report::info(name, $sformatf(
                    "%s: on the pins in the cycle before the reset: %s; under way in its first cycle: %s",
                    what, kinds_text(seen[first - 1]),
                    seen.exists(first) ? kinds_text(seen[first]) : "unknown"));
    expect_quiet(first, length, what);

    env.phase = {what, ", setup after it"};
    set_up_again();
    set_timeouts();
    expect_first_credit(first + length, what);

    env.phase = {what, ", mix after it"};
    mix(60, 12);
    env.wait_idle();
    env.phase = {what, ", read back"};
    read_back();
    env.wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------

  virtual task run();
    string list;
    int kinds[$];
    int chosen_delay = -1;
    int unsigned length = 1;
    bit on_pins = $test$plusargs("ON_PINS");

    if ($value$plusargs("KINDS=%s", list) && list != "all") begin
      string word;
      list = {list, ","};
      for (int i = 0; i < list.len(); i++) begin
        if (list[i] != ",") begin
          word = {word, list.substr(i, i)};
          continue;
        end
        for (int kind = 0; kind <= NUM_KINDS; kind++) begin
          if (kind == NUM_KINDS) begin
            nk_report::error(name, {"no kind ", word});
            return;
          end
          if (kind_name(kind) == word) begin
            kinds.push_back(kind);
            break;
          end
        end
        word = "";
      end
    end else
      for (int kind = 0; kind < NUM_KINDS; kind++) kinds.push_back(kind);
    void'($value$plusargs("DELAY=%d", chosen_delay));
    void'($value$plusargs("LENGTH=%d", length));
    if (length == 0) begin
      nk_report::error(name, "a reset needs at least one cycle");
      return;
    end

    fork
      record_pins();
      watch_kinds();
    join_none
    set_completers();
    start();
    set_timeouts();
    foreach (kinds[i]) begin
      int unsigned delay = (chosen_delay >= 0) ? chosen_delay : $urandom_range(LONGEST_DELAY);
      set_completers();
      round(kinds[i], delay, length, on_pins);
    end
  endtask
endclass
