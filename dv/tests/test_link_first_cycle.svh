// The first cycle of link down: no RX credit return and no TX beat on the pins

// The side whose link falls is the chassis, or the host with +SIDE=h. PART=credit drops the
// link in the cycle in which its first RX credit return is due, and PART=tx in the cycles
// in which the beats of a 256-byte write from the peer are due on its TX.
class test_link_first_cycle extends nk_contain_test;
  localparam int unsigned DOWN_CYCLES = 20;
  localparam int unsigned UP_CYCLES = 30;
  localparam int unsigned LEAD = 40;
  localparam int unsigned LATENCY = 10;
  localparam int unsigned WRITE_DWORDS = 64;

  typedef struct {
    bit up;
    bit [MAX_LANES-1:0] valid;
    int hdr[NUM_CR_TYPES];
    int data[NUM_CR_TYPES];
  } pin_sample_t;

  side_e side = SIDE_C;
  side_e peer = SIDE_H;
  // what the side's pins carried in each cycle, by the cycle's number
  pin_sample_t pins[longint];

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // Pins sampled at an edge hold the values of the cycle before it.
  task record_pins();
    forever begin
      pin_sample_t sample;
      @(posedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) continue;
      sample.up = env.port[side].link_up === 1'b1;
      sample.valid = env.port[side].tx_valid;
      sample.hdr[CR_P] = env.port[side].rx_cr_p_hdr;
      sample.data[CR_P] = env.port[side].rx_cr_p_data;
      sample.hdr[CR_NP] = env.port[side].rx_cr_np_hdr;
      sample.data[CR_NP] = env.port[side].rx_cr_np_data;
      sample.hdr[CR_CPL] = env.port[side].rx_cr_cpl_hdr;
      sample.data[CR_CPL] = env.port[side].rx_cr_cpl_data;
      pins[env.now() - 1] = sample;
    end
  endtask

  // link_up of the side takes the value from the given cycle on
  task link_from(bit up, longint cycle);
    if (env.now() + 2 > cycle)
      nk_report::fatal(name, $sformatf("stimulus: link change for cycle %0d asked at %0d", cycle,
                                       env.now()));
    do @(negedge env.sys.clk); while (env.now() < cycle - 1);
    env.driver[side].link_target = up;
  endtask

  function bit returns_nothing(longint cycle);
    for (int kind = 0; kind < NUM_CR_TYPES; kind++)
      if (pins[cycle].hdr[kind] != 0 || pins[cycle].data[kind] != 0) return 0;
    return 1;
  endfunction

  function string credit_text(longint cycle);
    return $sformatf("P %0d/%0d NP %0d/%0d CPL %0d/%0d", pins[cycle].hdr[CR_P],
                     pins[cycle].data[CR_P], pins[cycle].hdr[CR_NP], pins[cycle].data[CR_NP],
                     pins[cycle].hdr[CR_CPL], pins[cycle].data[CR_CPL]);
  endfunction

  function string full_text();
    return $sformatf("P %0d/%0d NP %0d/%0d CPL %0d/%0d", nk_rx_driver::full_hdr(CR_P),
                     nk_rx_driver::full_data(CR_P), nk_rx_driver::full_hdr(CR_NP),
                     nk_rx_driver::full_data(CR_NP), nk_rx_driver::full_hdr(CR_CPL),
                     nk_rx_driver::full_data(CR_CPL));
  endfunction

  // The full amounts fit the credit fields in both builds, so an idle bridge returns them
  // all in one cycle.
  function void expect_full_return(longint cycle, string what);
    for (int kind = 0; kind < NUM_CR_TYPES; kind++)
      if (pins[cycle].hdr[kind] != int'(nk_rx_driver::full_hdr(nk_cr_type_e'(kind))) ||
          pins[cycle].data[kind] != int'(nk_rx_driver::full_data(nk_cr_type_e'(kind)))) begin
        nk_report::error(name, $sformatf("%s: cycle %0d returns %s, expected %s", what, cycle,
                                         credit_text(cycle), full_text()));
        return;
      end
  endfunction

  function void expect_nothing(longint first, longint last, string what);
    for (longint cycle = first; cycle <= last; cycle++)
      if (!returns_nothing(cycle)) begin
        nk_report::error(name, $sformatf("%s: cycle %0d returns %s with link_up %0b", what,
                                         cycle, credit_text(cycle), pins[cycle].up));
        return;
      end
  endfunction

  function void expect_idle_tx(longint first, longint last, string what);
    for (longint cycle = first; cycle <= last; cycle++)
      if (!pins[cycle].up && pins[cycle].valid != 0) begin
        nk_report::error(name, $sformatf("%s: tx_valid %b in cycle %0d with link_up low", what,
                                         pins[cycle].valid, cycle));
        return;
      end
  endfunction

  // ---------------------------------------------------------------------------------------
  // credit return due in the first cycle of link down

  // The link falls and rises 20 cycles later, so the first return is on the pins in the
  // cycle after the rise. Then it falls again, is up in one cycle alone and falls in the
  // cycle of that return, and it comes back 20 cycles later. A controller that adds whatever
  // is on the credit outputs from that fall on must end with exactly the full amounts.
  task first_return();
    longint fall = env.now() + LEAD;
    longint rise = fall + DOWN_CYCLES;
    longint fall_again = rise + UP_CYCLES;
    longint short_rise = fall_again + DOWN_CYCLES;
    longint last_rise = short_rise + 1 + DOWN_CYCLES;
    longint summed_hdr[NUM_CR_TYPES];
    longint summed_data[NUM_CR_TYPES];

    env.phase = $sformatf("%s link up for one cycle", side_name(side));
    link_from(0, fall);
    link_from(1, rise);
    link_from(0, fall_again);
    link_from(1, short_rise);
    link_from(0, short_rise + 1);
    link_from(1, last_rise);
    env.cycles(UP_CYCLES);
    if (!pins[short_rise].up || pins[short_rise - 1].up || pins[short_rise + 1].up ||
        !pins[last_rise].up)
      nk_report::fatal(name, $sformatf("stimulus: the link was not up in cycle %0d alone",
                                       short_rise));
    nk_report::info(name, $sformatf("falls %0d, %0d and %0d, rises %0d, %0d and %0d", fall,
                                    fall_again, short_rise + 1, rise, short_rise, last_rise));

    foreach (pins[cycle]) begin
      if (cycle < short_rise + 1 || cycle > last_rise + UP_CYCLES - 2) continue;
      foreach (summed_hdr[kind]) begin
        summed_hdr[kind] += pins[cycle].hdr[kind];
        summed_data[kind] += pins[cycle].data[kind];
      end
    end

    expect_nothing(fall, rise, "link down, then its rise");
    expect_full_return(rise + 1, "first return after the link rose");
    expect_nothing(fall_again, short_rise, "second link down, then its rise");
    expect_nothing(short_rise + 1, short_rise + 1, "first cycle of the third link down");
    expect_nothing(short_rise + 2, last_rise, "third link down");
    expect_full_return(last_rise + 1, "first return after the last rise");
    foreach (summed_hdr[kind])
      if (summed_hdr[kind] != nk_rx_driver::full_hdr(nk_cr_type_e'(kind)) ||
          summed_data[kind] != nk_rx_driver::full_data(nk_cr_type_e'(kind))) begin
        nk_report::error(name, $sformatf(
                         "credit outputs from cycle %0d to %0d add up to %0d/%0d of type %0d, the buffer holds %0d/%0d",
                         short_rise + 1, last_rise + UP_CYCLES - 2, summed_hdr[kind],
                         summed_data[kind], kind, nk_rx_driver::full_hdr(nk_cr_type_e'(kind)),
                         nk_rx_driver::full_data(nk_cr_type_e'(kind))));
        break;
      end

    env.wait_credits();
    env.leave_containment(peer, side);
    env.wait_idle();
    traffic_resumes(64'h4_0000);
  endtask

  // ---------------------------------------------------------------------------------------
  // TX beat due in the first cycle of link down

  // A 256-byte write of the peer, in the low half in the x16 build, whose first beat the
  // bridge samples at edge arrival
  function void send_write_at(nk_tlp write, longint arrival);
    write.not_before = arrival;
    if (env.lanes > 1) begin
      write.pack = 1;
      env.driver[peer].send_beat(write, null);
    end else env.send(peer, write);
  endfunction

  task wait_arrival(nk_tlp write, longint arrival);
    while (env.now() < arrival) @(posedge env.sys.clk);
    @(negedge env.sys.clk);
    if (write.rx_time != arrival || env.lanes > 1 && write.rx_half != 0)
      nk_report::fatal(name, $sformatf("stimulus: the write entered at %0d half %0d, meant for %0d",
                                       write.rx_time, write.rx_half, arrival));
  endtask

  // The write leaves the side's TX 10 cycles after it arrives when nothing else moves, and
  // its beats follow in consecutive cycles.
  task reference_write(output int unsigned beats);
    nk_tlp write = write_toward(peer, 64'h1_0000, WRITE_DWORDS);
    longint arrival = env.now() + LEAD;
    env.phase = $sformatf("write toward %s with the link up", side_name(side));
    send_write_at(write, arrival);
    wait_arrival(write, arrival);
    env.wait_idle();
    beats = 0;
    if (write.forwarded_as == null) begin
      nk_report::error(name, {env.phase, ": the write did not leave"});
      return;
    end
    if (write.forwarded_as.tx_time - write.rx_time != LATENCY)
      nk_report::error(name, $sformatf("%s: latency %0d, expected %0d", env.phase,
                                       write.forwarded_as.tx_time - write.rx_time, LATENCY));
    foreach (pins[cycle])
      if (cycle >= arrival - 1 + LATENCY && cycle < arrival + LATENCY + 8 && pins[cycle].valid != 0)
        beats++;
    if (beats != (env.lanes > 1 ? 3 : 5))
      nk_report::error(name, $sformatf("%s: %0d beats on TX, expected %0d", env.phase, beats,
                                       env.lanes > 1 ? 3 : 5));
  endtask

  // The link falls in the cycle in which beat k of the write is due on the side's TX. The
  // beats before it are on the pins, and nothing from that cycle on. The write is lost: it
  // never leaves whole, is not sent again after the link returns, and as it no longer waits
  // in a queue it is not reported as a containment drop.
  task beat_due(int unsigned beat);
    nk_tlp write = write_toward(peer, 64'h2_0000 + 64'(beat) * 64'h1000, WRITE_DWORDS);
    longint arrival;
    longint first_due;
    longint nullified_before = env.monitor[side].nullified_count;
    bit [31:0] drops_before;
    bit [31:0] drops_after;

    env.phase = $sformatf("%s link down at beat %0d of a write due on its TX", side_name(side),
                          beat);
    env.reg_read(peer, R_ERR_CNT + 16'(4 * ERR_CONTAINED_DROP), drops_before);
    arrival = env.now() + LEAD;
    first_due = arrival - 1 + LATENCY;
    send_write_at(write, arrival);
    wait_arrival(write, arrival);
    link_from(0, first_due + beat);
    link_from(1, first_due + beat + DOWN_CYCLES);
    if (pins[first_due + beat].up || !pins[first_due + beat - 1].up)
      nk_report::fatal(name, $sformatf("stimulus: the link did not fall in cycle %0d",
                                       first_due + beat));
    env.cycles(4);
    env.wait_credits();
    env.leave_containment(peer, side);
    env.wait_idle();

    for (longint cycle = first_due; cycle < first_due + beat; cycle++)
      if (pins[cycle].valid == 0)
        nk_report::error(name, $sformatf("%s: no beat on TX in cycle %0d, the write's beat %0d",
                                         env.phase, cycle, cycle - first_due));
    expect_idle_tx(first_due + beat, first_due + beat + DOWN_CYCLES - 1, env.phase);
    if (write.forwarded_as != null)
      nk_report::error(name, {env.phase, ": the write left whole: ",
                              write.forwarded_as.sprint()});
    if (env.monitor[side].nullified_count != nullified_before)
      nk_report::error(name, {env.phase, ": a TLP left nullified"});
    env.reg_read(peer, R_ERR_CNT + 16'(4 * ERR_CONTAINED_DROP), drops_after);
    if (drops_after != drops_before)
      nk_report::error(name, $sformatf("%s: ERR_CONTAINED_DROP moved by %0d, expected 0",
                                       env.phase, drops_after - drops_before));
    traffic_resumes(64'h5_0000 + 64'(beat) * 64'h1000);
  endtask

  // After the exit each side writes and reads the other.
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
                                " after the exit did not get through"});
      if (read[from].answer == null || read[from].answer.status != CPL_SC)
        nk_report::error(name, {env.phase, ": a read from ", side_name(side_e'(from)),
                                " after the exit was not answered"});
    end
  endtask

  virtual task run();
    string part;
    string chosen;
    int unsigned beats;
    if (!$value$plusargs("PART=%s", part)) part = "credit";
    if ($value$plusargs("SIDE=%s", chosen) && chosen == "h") begin
      side = SIDE_H;
      peer = SIDE_C;
    end
    start();
    env.wait_idle();
    fork
      record_pins();
    join_none
    case (part)
      "credit": first_return();
      "tx": begin
        reference_write(beats);
        for (int beat = 0; beat < beats; beat++) beat_due(beat);
      end
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask
endclass
