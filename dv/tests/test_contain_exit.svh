// Containment exit with every tag toward the contained chassis live, on an idle host port
// and with other TLPs leaving on H TX while the tags are retired

class test_contain_exit extends nk_contain_test;
  localparam int unsigned POLL_GAP = 4;
  localparam int unsigned POLL_LIMIT = 2000;
  localparam int unsigned HOST_READ_GAP = 2;
  localparam int unsigned RING_GAP = 6;
  localparam bit [15:0] FILL_RID = 16'h0070;
  localparam int unsigned CONTAIN_MIN_EXIT = 16;
  localparam int unsigned LONG_PRESCALE = 1000;

  nk_tlp reads[$];
  nk_tlp polls[$];
  nk_tlp host_reads[$];
  bit busy_port;
  bit retiring;
  longint entry_edge;
  longint exit_write_edge;
  // H TX beats of TLPs other than timeout completions, from the entry on
  longint other_beats;
  longint abort_beats;
  longint rings_sent;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  task count_beats();
    nk_tx_monitor host_tx = env.monitor[SIDE_H];
    forever begin
      @(negedge env.sys.clk);
      if (!retiring || host_tx.beat_edge != env.now()) continue;
      if (host_tx.beat_of_abort) abort_beats++;
      else other_beats++;
    end
  endtask

  // The host reads its own registers and the chassis rings host doorbells, so that H TX
  // carries register data and MSI-X messages between the timeout completions.
  task host_port_traffic();
    int unsigned cycle;
    while (retiring) begin
      if (cycle % HOST_READ_GAP == 0 && env.driver[SIDE_H].pending() < 4) begin
        host_reads.push_back(env.make_read(SIDE_H, H_BAR + R_ID, 1, env.sw_rid(SIDE_H)));
        env.send(SIDE_H, host_reads[$]);
      end
      if (cycle % RING_GAP == 0 && env.driver[SIDE_C].queues[CR_P].size() < 2) begin
        env.reg_write(SIDE_C, R_DB_RING, 32'h1 << (cycle / RING_GAP % 16));
        env.reg_write(SIDE_H, R_DB_STATUS, 32'hFFFF);
        rings_sent++;
      end
      cycle++;
      @(posedge env.sys.clk);
    end
  endtask

  // Chassis reads of CONTAIN, one every few cycles, until one sees the chassis released.
  task poll_exit(output nk_tlp seen_zero);
    seen_zero = null;
    for (int i = 0; i < POLL_LIMIT / POLL_GAP && seen_zero == null; i++) begin
      nk_tlp poll = env.make_read(SIDE_C, C_BAR + R_ERR_CONTAIN, 1, env.sw_rid(SIDE_C));
      env.send(SIDE_C, poll);
      polls.push_back(poll);
      env.cycles(POLL_GAP);
      foreach (polls[k]) begin
        if (polls[k].answer == null || polls[k].answer.payload.size() < 4) continue;
        if (!polls[k].answer.payload[0][SIDE_C]) begin
          seen_zero = polls[k];
          break;
        end
      end
    end
  endtask

  virtual task run();
    nk_tlp released;
    nk_tlp last_held;
    bit [31:0] value;
    bit [31:0] values[$];
    nk_tlp entry;
    nk_tlp leave;
    longint exit_latest;
    longint exit_earliest;
    longint bound;
    int unsigned late_answers;
    busy_port = $test$plusargs("TX_TRAFFIC");
    start();
    // On an idle port the timeout reports raise no error interrupt, so that H TX carries
    // the CA completions alone.
    if (!busy_port) env.reg_write(SIDE_H, R_ERR_MASK, 32'h1 << ERR_CPL_TIMEOUT);
    // no read may time out by itself before the containment
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, LONG_PRESCALE);
    env.sync(SIDE_H);

    env.phase = "every tag toward the chassis live";
    for (int i = 0; i < NUM_TAGS; i++) begin
      reads.push_back(env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'(i) * 64'h40), 1,
                                    FILL_RID + 16'(i / 128)));
      env.completer[SIDE_C].fixed_delays.push_back(-1);
      env.send(SIDE_H, reads[$]);
    end
    env.cycles(NUM_TAGS + 200);
    expect_register(SIDE_C, npt_block(SIDE_C) + N_LIVE, NUM_TAGS, "LIVE toward C");

    // The host contains the chassis and asks for the exit at once, so the exit waits only
    // for the retirement of the tags.
    env.phase = "chassis contained and released with every tag live";
    values.push_back(32'h2);
    entry = env.make_write(SIDE_H, H_BAR + R_ERR_CONTAIN, values, env.sw_rid(SIDE_H));
    values[0] = 32'h0;
    leave = env.make_write(SIDE_H, H_BAR + R_ERR_CONTAIN, values, env.sw_rid(SIDE_H));
    retiring = 1;
    fork
      count_beats();
    join_none
    env.send(SIDE_H, entry);
    env.send(SIDE_H, leave);
    if (busy_port)
      fork
        host_port_traffic();
      join_none
    env.cycles(16);
    poll_exit(released);
    retiring = 0;
    entry_edge = entry.rx_time + 7;
    exit_write_edge = leave.rx_time + 7;
    if (released == null) begin
      nk_report::error(name, $sformatf("the chassis was still contained %0d cycles after the entry",
                                       env.now() - entry_edge));
      return;
    end
    foreach (polls[k])
      if (polls[k] != released && polls[k].rx_time < released.rx_time &&
          (last_held == null || polls[k].rx_time > last_held.rx_time))
        last_held = polls[k];
    exit_latest = released.rx_time + 7 - entry_edge;
    exit_earliest = (last_held == null) ? 0 : last_held.rx_time + 8 - entry_edge;

    env.wait_idle();
    foreach (reads[i])
      if (reads[i].answer == null || reads[i].answer.status != CPL_CA) late_answers++;
    if (late_answers != 0)
      nk_report::error(name, $sformatf("%0d reads not ended with a CA", late_answers));

    bound = exit_bound(NUM_TAGS);
    nk_report::info(name, $sformatf(
                    "%s: exit %0d to %0d cycles after the entry, bound %0d; %0d beats of other TLPs and %0d of CA completions on H TX, %0d host register reads, %0d doorbell rings",
                    busy_port ? "H TX busy" : "H TX idle",
                    exit_earliest, exit_latest, bound, other_beats, abort_beats,
                    host_reads.size(), rings_sent));
    if (exit_earliest > bound)
      nk_report::error(name, $sformatf(
                       "containment exit took at least %0d cycles after the entry, bound %0d",
                       exit_earliest, bound));
    expect_register(SIDE_H, npt_block(SIDE_C) + N_TMO_CNT, NUM_TAGS, "TMO_CNT toward C");
  endtask

  // The bound of the interface specification on the exit, counted from the entry.
  function longint exit_bound(int unsigned live);
    longint turns = 0;
    foreach (host_reads[i])
      if (host_reads[i].rx_time >= entry_edge - 7) turns++;
    return CONTAIN_MIN_EXIT + live + turns + other_beats;
  endfunction
endclass
