// The first cycle of a global reset: no RX credit return and no TX beat on the pins

// The side is the chassis, or the host with +SIDE=h. PART=tx resets the bridge in the cycle
// in which the first beat of a 256-byte write from the peer is due on the side's TX,
// PART=credit in the cycle in which the posted header credit of a 256-byte write from the
// side's own controller is due on its RX, and PART=both in a cycle in which both ports
// return credit and send a beat while writes stream both ways. rst_n stays low for 1 to 4
// cycles, one length after the other, or from +SHORTEST_RESET cycles on.
//
// We find the cycle in a reference run, then replay the same stimulus after the same reset
// and setup. The replay must show the reference's pins up to the reset, because only then
// does the reset fall in the cycle it aims at.
class test_reset_first_cycle extends nk_contain_test;
  localparam int unsigned LEAD = 40;
  localparam int unsigned WRITE_DWORDS = 64;
  localparam int unsigned LONGEST_RESET = 4;
  localparam int unsigned STREAM_WRITES = 24;
  localparam int unsigned MATCH_BEFORE = 4;
  localparam int unsigned FIRST_CREDIT_CYCLE = 257;

  typedef struct {
    bit reset;
    logic [MAX_LANES-1:0] valid;
    logic [MAX_LANES-1:0] sop;
    logic [MAX_LANES-1:0] eop;
    logic [MAX_LANES-1:0] prefix_valid;
    logic [31:0] hdr[NUM_CR_TYPES];
    logic [31:0] data[NUM_CR_TYPES];
  } pin_sample_t;

  string part = "tx";
  side_e side = SIDE_C;
  side_e peer = SIDE_H;
  // what both ports carried in each cycle, by the cycle's number
  pin_sample_t pins[2][longint];

  // the writes of PART=both, by sender: length and whether a PASID prefix goes with it
  int unsigned stream_dwords[2][STREAM_WRITES];
  bit stream_prefix[2][STREAM_WRITES];

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // Pins sampled at an edge hold the values of the cycle before it, rst_n included.
  task record_pins();
    forever begin
      @(posedge env.sys.clk);
      for (int port = 0; port < 2; port++) begin
        pin_sample_t sample;
        sample.reset = env.sys.rst_n !== 1'b1;
        sample.valid = env.port[port].tx_valid;
        sample.sop = env.port[port].tx_sop;
        sample.eop = env.port[port].tx_eop;
        sample.prefix_valid = env.port[port].tx_prefix_valid;
        sample.hdr[CR_P] = env.port[port].rx_cr_p_hdr;
        sample.data[CR_P] = env.port[port].rx_cr_p_data;
        sample.hdr[CR_NP] = env.port[port].rx_cr_np_hdr;
        sample.data[CR_NP] = env.port[port].rx_cr_np_data;
        sample.hdr[CR_CPL] = env.port[port].rx_cr_cpl_hdr;
        sample.data[CR_CPL] = env.port[port].rx_cr_cpl_data;
        pins[port][env.now() - 1] = sample;
      end
    end
  endtask

  function bit returns_credit(side_e port, longint cycle);
    for (int kind = 0; kind < NUM_CR_TYPES; kind++)
      if (pins[port][cycle].hdr[kind] !== '0 || pins[port][cycle].data[kind] !== '0) return 1;
    return 0;
  endfunction

  function bit sends_beat(side_e port, longint cycle);
    return pins[port][cycle].valid !== '0;
  endfunction

  function bit quiet(side_e port, longint cycle);
    return !returns_credit(port, cycle) && !sends_beat(port, cycle) &&
        pins[port][cycle].prefix_valid === '0;
  endfunction

  function string pin_text(side_e port, longint cycle);
    pin_sample_t sample = pins[port][cycle];
    return $sformatf(
        "tx_valid %b sop %b eop %b tx_prefix_valid %b, credits P %0d/%0d NP %0d/%0d CPL %0d/%0d",
        sample.valid, sample.sop, sample.eop, sample.prefix_valid, sample.hdr[CR_P],
        sample.data[CR_P], sample.hdr[CR_NP], sample.data[CR_NP], sample.hdr[CR_CPL],
        sample.data[CR_CPL]);
  endfunction

  function bit same_pins(side_e port, longint one, longint other);
    pin_sample_t a = pins[port][one];
    pin_sample_t b = pins[port][other];
    if (a.reset != b.reset || a.valid !== b.valid || a.sop !== b.sop || a.eop !== b.eop ||
        a.prefix_valid !== b.prefix_valid)
      return 0;
    foreach (a.hdr[kind]) if (a.hdr[kind] !== b.hdr[kind] || a.data[kind] !== b.data[kind]) return 0;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // stimulus

  // a 256-byte write with a PASID prefix, so that tx_prefix_valid goes with its first beat
  function nk_tlp long_write(side_e from, bit [63:0] offset);
    nk_tlp write = write_toward(from, offset, WRITE_DWORDS);
    write.pfx_valid = 1;
    write.pfx = nk_pasid_prefix(PASID_FIRST);
    return write;
  endfunction

  // A write whose first beat the bridge samples at edge arrival, in the low half in the x16
  // build
  function void send_write_at(side_e from, nk_tlp write, longint arrival);
    write.not_before = arrival;
    if (env.lanes > 1) begin
      write.pack = 1;
      env.driver[from].send_beat(write, null);
    end else env.send(from, write);
  endfunction

  task wait_arrival(nk_tlp write, longint arrival);
    while (env.now() < arrival) @(posedge env.sys.clk);
    @(negedge env.sys.clk);
    if (write.rx_time != arrival || env.lanes > 1 && write.rx_half != 0)
      nk_report::fatal(name, $sformatf("stimulus: the write entered at %0d half %0d, meant for %0d",
                                       write.rx_time, write.rx_half, arrival));
  endtask

  function void draw_stream();
    for (int from = 0; from < 2; from++)
      for (int i = 0; i < STREAM_WRITES; i++) begin
        stream_dwords[from][i] = $urandom_range(WRITE_DWORDS, 1);
        stream_prefix[from][i] = $urandom_range(2) == 0;
      end
  endfunction

  // The writes of both sides queue at once and go as credits allow, the first ones entering
  // at edge first.
  function void send_stream(longint first, ref nk_tlp sent[$]);
    for (int i = 0; i < STREAM_WRITES; i++)
      for (int from = 0; from < 2; from++) begin
        nk_tlp write = write_toward(side_e'(from), 64'h10_0000 + 64'(i) * 64'h1000,
                                    stream_dwords[from][i]);
        if (stream_prefix[from][i]) begin
          write.pfx_valid = 1;
          write.pfx = nk_pasid_prefix(PASID_FIRST + 20'(i));
        end
        write.not_before = first;
        env.send(side_e'(from), write);
        sent.push_back(write);
      end
  endfunction

  // The part's stimulus, entering at edge first. The TLPs are made afresh for every run.
  task stimulus(longint first, ref nk_tlp sent[$]);
    nk_tlp write;
    sent.delete();
    case (part)
      "tx": begin
        write = long_write(peer, 64'h1_0000);
        send_write_at(peer, write, first);
        sent.push_back(write);
        wait_arrival(write, first);
      end
      "credit": begin
        write = long_write(side, 64'h2_0000);
        send_write_at(side, write, first);
        sent.push_back(write);
        wait_arrival(write, first);
      end
      default: send_stream(first, sent);
    endcase
  endtask

  // ---------------------------------------------------------------------------------------
  // reference run

  // Cycles of the reference in which the part's event is due, from the cycle in which the
  // stimulus enters.
  function void find_targets(longint first, nk_tlp sent[$], ref longint targets[$]);
    targets.delete();
    for (longint cycle = first - 1; cycle < env.now() - 1; cycle++) begin
      case (part)
        "tx": if (sends_beat(side, cycle)) targets.push_back(cycle);
        "credit": if (pins[side][cycle].hdr[CR_P] !== '0) targets.push_back(cycle);
        default:
          if (sends_beat(SIDE_H, cycle) && sends_beat(SIDE_C, cycle) &&
              returns_credit(SIDE_H, cycle) && returns_credit(SIDE_C, cycle))
            targets.push_back(cycle);
      endcase
      if (part != "both" && targets.size() != 0) break;
    end
    if (targets.size() == 0)
      nk_report::fatal(name, {"stimulus: nothing due in the reference run of part ", part});

    if (part == "tx") begin
      nk_tlp write = sent[0];
      if (write.forwarded_as == null)
        nk_report::fatal(name, "stimulus: the write did not leave in the reference run");
      if (write.forwarded_as.tx_time - 1 != targets[0])
        nk_report::error(name, $sformatf("first beat on the pins in cycle %0d, monitor says %0d",
                                         targets[0], write.forwarded_as.tx_time - 1));
      if ((pins[side][targets[0]].prefix_valid & pins[side][targets[0]].sop) === '0)
        nk_report::fatal(name, "stimulus: no prefix with the first beat of the reference write");
    end
    nk_report::info(name, $sformatf("%s: stimulus enters at edge %0d, %0d cycles due from %0d",
                                    part, first, targets.size(), targets[0]));
  endfunction

  // The replay shows what the reference showed, from a few cycles before the stimulus to the
  // cycle before the reset.
  function void expect_replay(longint reference, longint first, longint cycles);
    for (longint offset = -longint'(MATCH_BEFORE); offset < cycles; offset++)
      for (int port = 0; port < 2; port++)
        if (!same_pins(side_e'(port), reference + offset, first + offset))
          nk_report::fatal(name, $sformatf(
                           "stimulus: %s pins %0d cycles after the stimulus differ from the reference: %s, reference %s",
                           side_name(side_e'(port)), offset, pin_text(side_e'(port), first + offset),
                           pin_text(side_e'(port), reference + offset)));
  endfunction

  // ---------------------------------------------------------------------------------------
  // reset and what follows

  // rst_n low in cycles first to first + length - 1
  task reset_at(longint first, int unsigned length);
    if (env.now() + 2 > first)
      nk_report::fatal(name, $sformatf("stimulus: reset for cycle %0d asked at %0d", first,
                                       env.now()));
    do @(negedge env.sys.clk); while (env.now() < first - 1);
    env.reset(length);
    env.cycles(2);
    for (longint cycle = first - 1; cycle <= first + length; cycle++)
      if (pins[side][cycle].reset != (cycle >= first && cycle < first + length))
        nk_report::fatal(name, $sformatf("stimulus: rst_n was not low in cycles %0d to %0d alone",
                                         first, first + length - 1));
  endtask

  function void expect_quiet(longint first, int unsigned length, string what);
    for (longint cycle = first; cycle < first + length; cycle++)
      for (int port = 0; port < 2; port++)
        if (!quiet(side_e'(port), cycle))
          nk_report::error(name, $sformatf("%s: %s in reset cycle %0d (cycle %0d): %s", what,
                                           side_name(side_e'(port)), cycle - first, cycle,
                                           pin_text(side_e'(port), cycle)));
  endfunction

  // Counting the first cycle with rst_n high as 0, the first credits are on the pins in
  // cycle 257, both links being up.
  function void expect_first_credit(longint high, string what);
    for (int port = 0; port < 2; port++) begin
      longint cycle = high;
      while (pins[port].exists(cycle) && !returns_credit(side_e'(port), cycle)) cycle++;
      if (!pins[port].exists(cycle))
        nk_report::error(name, $sformatf("%s: no RX credit on %s after the reset", what,
                                         side_name(side_e'(port))));
      else if (cycle - high != FIRST_CREDIT_CYCLE)
        nk_report::error(name, $sformatf("%s: first RX credit of %s in cycle %0d after the reset, expected %0d",
                                         what, side_name(side_e'(port)), cycle - high,
                                         FIRST_CREDIT_CYCLE));
    end
  endfunction

  // The setup of start(), without its reset
  task set_up_again();
    env.wait_credits();
    env.program_msix(SIDE_H);
    env.program_msix(SIDE_C);
    if (env.tracker_en) env.program_tracker();
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    plan.apply(env);
    for (int port = 0; port < 2; port++) begin
      env.reg_write(SIDE_H, npt_block(side_e'(port)) + N_PRESCALE, TIMEOUT_PRESCALE);
      env.reg_write(SIDE_H, npt_block(side_e'(port)) + N_LIMIT, TIMEOUT_LIMIT);
    end
    env.sync(SIDE_H);
    env.sync(SIDE_C);
  endtask

  // After the reset each side writes and reads the other.
  task traffic_resumes(bit [63:0] offset);
    nk_tlp write[2];
    nk_tlp read[2];
    for (int from = 0; from < 2; from++) begin
      write[from] = write_toward(side_e'(from), offset, 16);
      read[from] = read_toward(side_e'(from), offset, 16);
      env.send(side_e'(from), write[from]);
      env.send(side_e'(from), read[from]);
    end
    env.wait_idle();
    for (int from = 0; from < 2; from++) begin
      if (write[from].forwarded_as == null)
        nk_report::error(name, {env.phase, ": a write from ", side_name(side_e'(from)),
                                " after the reset did not get through"});
      if (read[from].answer == null || read[from].answer.status != CPL_SC)
        nk_report::error(name, {env.phase, ": a read from ", side_name(side_e'(from)),
                                " after the reset was not answered"});
    end
  endtask

  // ---------------------------------------------------------------------------------------

  virtual task run();
    string chosen;
    int unsigned shortest = 1;
    nk_tlp sent[$];
    longint targets[$];
    longint reference;

    void'($value$plusargs("PART=%s", part));
    if (part != "tx" && part != "credit" && part != "both") begin
      nk_report::error(name, {"no part ", part});
      return;
    end
    if ($value$plusargs("SIDE=%s", chosen) && chosen == "h") begin
      side = SIDE_H;
      peer = SIDE_C;
    end
    void'($value$plusargs("SHORTEST_RESET=%d", shortest));
    // Idle halves between TLPs are drawn at random, and a replay needs the reference's timing.
    for (int port = 0; port < 2; port++) env.driver[port].idle_half_pct = 0;
    fork
      record_pins();
    join_none
    draw_stream();

    start();
    env.wait_idle();
    env.phase = $sformatf("%s reference run for %s", part, side_name(side));
    reference = env.now() + LEAD;
    stimulus(reference, sent);
    env.wait_idle();
    find_targets(reference, sent, targets);

    for (int unsigned length = shortest; length <= LONGEST_RESET; length++) begin
      longint target;
      longint first;
      string what;
      target = targets[(part == "both") ? $urandom_range(targets.size() - 1) : 0];
      what = $sformatf("%s, %0d-cycle reset %0d cycles after the stimulus", part, length,
                       target - reference);
      env.phase = {what, ", setup"};
      start();
      env.wait_idle();
      env.phase = what;
      first = env.now() + LEAD;
      stimulus(first, sent);
      nk_report::info(name, $sformatf("%s: rst_n low from cycle %0d", what,
                                      first + target - reference));
      reset_at(first + target - reference, length);
      expect_replay(reference, first, target - reference);
      expect_quiet(first + target - reference, length, what);

      env.phase = {what, ", setup after it"};
      set_up_again();
      expect_first_credit(first + target - reference + length, what);
      traffic_resumes(64'h4_0000 + 64'(length) * 64'h1000);
      if (part == "tx" && sent[0].forwarded_as != null)
        nk_report::error(name, {what, ": the write left after the reset: ",
                                sent[0].forwarded_as.sprint()});
    end
  endtask
endclass
