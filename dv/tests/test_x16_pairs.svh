// Two TLPs from each pair of H TX queues offered to the arbiter in the same cycle

class test_x16_pairs extends nk_x16_test;
  int unsigned doorbell;
  int unsigned offset;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    string names[5] = '{"FP", "LP", "NP", "FC", "LC"};
    if (!need_x16()) return;
    setup();
    packed_rx(SIDE_C);
    packed_rx(SIDE_H);
    for (int first = 0; first < 5; first++)
      for (int second = first; second < 5; second++) begin
        // no two non-posted requests start in one beat
        if (first == 2 && second == 2) continue;
        env.phase = $sformatf("%s and %s toward H TX together", names[first], names[second]);
        pair(first, second);
      end
  endtask

  // Use up what the bridge holds of each class on H TX and grant nothing more. Chassis
  // writes take the posted credits, chassis reads the non-posted ones and host register
  // reads the completion ones.
  task starve_all();
    nk_tx_monitor monitor = env.monitor[SIDE_H];
    bit [31:0] value;
    longint held;
    monitor.withhold = 1;
    held = monitor.granted_hdr[CR_P] - monitor.charged_hdr[CR_P];
    for (longint i = 0; i < held; i++)
      env.send(SIDE_C, write_to(SIDE_C, 4, 64'(next_offset()), 1));
    held = monitor.granted_hdr[CR_NP] - monitor.charged_hdr[CR_NP];
    for (longint i = 0; i < held; i++)
      env.send(SIDE_C, read_from(SIDE_C, 4, 64'(next_offset()), 1));
    env.cycles(100);
    held = monitor.granted_hdr[CR_CPL] - monitor.charged_hdr[CR_CPL];
    for (longint i = 0; i < held; i++) env.reg_read(SIDE_H, R_ID, value);
    env.cycles(100);
    foreach (monitor.granted_hdr[kind])
      if (monitor.granted_hdr[kind] != monitor.charged_hdr[kind])
        nk_report::error(name, $sformatf("stimulus: %s credits of H TX left over",
                                         nk_cr_type_e'(kind)));
  endtask

  function int unsigned next_offset();
    offset = (offset + 1) % 4096;
    return offset * 64;
  endfunction

  // One TLP bound for H TX from the given queue: a chassis write, a doorbell ring by the
  // chassis (its MSI-X), a chassis read, a host read (its completion) and a host register
  // read (its answer). Each is 32 bytes or less, so that it fits in one half.
  function nk_tlp offer(int queue);
    nk_tlp tlp;
    side_e from = (queue < 3) ? SIDE_C : SIDE_H;
    case (queue)
      0: tlp = write_to(SIDE_C, 0, 64'h3_0000 + 64'(next_offset()), 8);
      1: begin
        tlp = reg_tlp(SIDE_C, R_DB_RING, 32'h1 << doorbell);
        doorbell = (doorbell + 1) % 24;
      end
      2: tlp = read_from(SIDE_C, 2, 64'h3_0000 + 64'(next_offset()), 8);
      3: tlp = read_from(SIDE_H, 2, 64'h3_0000 + 64'(next_offset()), 8);
      default: tlp = env.make_read(SIDE_H, env.cfg[SIDE_H].reg_bar_base + R_ID, 1,
                                   env.sw_rid(SIDE_H));
    endcase
    env.send(from, tlp);
    return tlp;
  endfunction

  // The later queue of the pair is filled first. A read or completion behind a posted write
  // that entered before it, and a bridge-made write behind a forwarded one, may not leave
  // in the same beat as that write, so the other order would only show the ordering rules.
  // Each offer is given time to reach its queue, the completion of a host read after the
  // chassis completer's latency.
  task pair(int first, int second);
    int queues[2] = '{second, first};
    nk_tlp tlps[2];
    starve_all();
    foreach (tlps[i]) begin
      tlps[i] = offer(queues[i]);
      env.cycles(400);
    end
    release_credits(SIDE_H);
    env.wait_idle();
    foreach (tlps[i]) begin
      if (tlps[i].rx_time < 0) nk_report::error(name, {env.phase, ": a TLP was never sent"});
      else if (queues[i] inside {0, 2} && tlps[i].forwarded_as == null)
        nk_report::error(name, {env.phase, ": a forwarded TLP never left H TX"});
      else if (queues[i] inside {3, 4} && !tlps[i].answered)
        nk_report::error(name, {env.phase, ": a host read got no answer"});
    end
    env.reg_write(SIDE_H, R_DB_STATUS, '1);
    env.wait_idle();
  endtask
endclass
