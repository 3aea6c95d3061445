// Containment exit with every tag toward the contained chassis live, on an idle host port,
// with other TLPs leaving on H TX while the tags are retired, and with chassis reads queued
// toward the host

class test_contain_exit extends nk_contain_test;
  localparam int unsigned POLL_GAP = 2;
  localparam int unsigned POLL_LIMIT = 2000;
  localparam int unsigned HOST_READ_GAP = 2;
  localparam int unsigned RING_GAP = 6;
  localparam bit [15:0] FILL_RID = 16'h0070;
  localparam bit [15:0] CHASSIS_FILL_RID = 16'h0270;
  // chassis reads beyond the tags toward the host, as many as its NP credits let wait
  localparam int unsigned QUEUED = 32;
  // a register access is applied in cycle 7 of its path
  localparam int unsigned REG_STAGE = 7;
  localparam int unsigned LONG_PRESCALE = 1000;

  nk_tlp reads[$];
  nk_tlp chassis_reads[$];
  nk_tlp polls[$];
  nk_tlp host_reads[$];
  bit busy_port;
  bit queued_reads;
  bit retiring;
  // H TX beats of TLPs other than timeout completions, from just before the entry on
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

  // Every tag toward the host live and chassis reads waiting behind them in H TX's NP
  // queue, which the containment drops.
  task chassis_reads_waiting();
    int unsigned waiting;
    for (int i = 0; i < NUM_TAGS + QUEUED; i++) begin
      chassis_reads.push_back(env.make_read(SIDE_C, plan.address(SIDE_C, 2, 64'(i) * 64'h40), 1,
                                            CHASSIS_FILL_RID + 16'(i / 128)));
      env.completer[SIDE_H].fixed_delays.push_back(-1);
      env.send(SIDE_C, chassis_reads[$]);
    end
    env.cycles(NUM_TAGS + 200);
    expect_register(SIDE_H, npt_block(SIDE_H) + N_LIVE, NUM_TAGS, "LIVE toward H");
    foreach (chassis_reads[i])
      if (chassis_reads[i].rx_time >= 0 && chassis_reads[i].forwarded_as == null) waiting++;
    if (waiting == 0) nk_report::error(name, "no chassis read waits for a tag toward the host");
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
    bit [31:0] values[$];
    nk_tlp entry;
    nk_tlp leave;
    longint effect;
    longint deadline;
    longint exit_edge;
    longint last_held = -1;
    int unsigned held_bound;
    int unsigned unanswered;
    busy_port = $test$plusargs("TX_TRAFFIC");
    queued_reads = $test$plusargs("QUEUED_READS");
    start();
    // no read may time out by itself before the containment
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, LONG_PRESCALE);
    env.reg_write(SIDE_H, R_NPT_H + N_PRESCALE, LONG_PRESCALE);
    // On an idle port the timeout reports raise no error interrupt, so that H TX carries
    // the CA completions alone.
    if (!busy_port) env.reg_write(SIDE_H, R_ERR_MASK, 32'h1 << ERR_CPL_TIMEOUT);
    env.sync(SIDE_H);

    env.phase = "every tag toward the chassis live";
    for (int i = 0; i < NUM_TAGS; i++) begin
      reads.push_back(env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'(i) * 64'h40), 1,
                                    FILL_RID + 16'(i / 128)));
      env.completer[SIDE_C].fixed_delays.push_back(-1);
      env.send(SIDE_H, reads[$]);
    end
    if (queued_reads) chassis_reads_waiting();
    env.cycles(NUM_TAGS + 200);
    expect_register(SIDE_H, npt_block(SIDE_C) + N_LIVE, NUM_TAGS, "LIVE toward C");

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
    env.wait_idle();

    foreach (reads[i])
      if (reads[i].answer == null || reads[i].answer.status != CPL_CA) unanswered++;
    if (unanswered != 0)
      nk_report::error(name, $sformatf("%0d reads not ended with a CA", unanswered));
    if (released == null) begin
      nk_report::error(name, $sformatf("the chassis was still contained %0d cycles after the entry",
                                       env.now() - entry.rx_time));
      return;
    end

    // The containment takes effect in C, the cycle after the CONTAIN write is applied. Each
    // host register read may take one LC write from the timeout completions, and so may each
    // beat of another TLP on H TX, so together they bound the held expiries.
    effect = entry.rx_time + REG_STAGE + 1;
    held_bound = other_beats;
    // each chassis read dropped from H TX's NP queue takes an arbiter turn
    foreach (chassis_reads[i]) if (chassis_reads[i].forwarded_as == null) held_bound++;
    foreach (host_reads[i]) if (host_reads[i].rx_time + REG_STAGE >= effect) held_bound++;
    deadline = exit_deadline(effect, leave.rx_time + REG_STAGE, NUM_TAGS, held_bound);
    exit_edge = released.rx_time + REG_STAGE;
    foreach (polls[k]) begin
      longint applied = polls[k].rx_time + REG_STAGE;
      if (polls[k].answer == null || polls[k].answer.payload.size() < 4) continue;
      if (polls[k].answer.payload[0][SIDE_C] && applied > last_held) last_held = applied;
      if (polls[k].answer.payload[0][SIDE_C] && applied >= deadline)
        nk_report::error(name, $sformatf(
                         "CONTAIN read in C + %0d still shows the chassis contained, bound C + %0d",
                         applied - effect, deadline - effect));
    end
    nk_report::info(name, $sformatf(
                    "%s: exit in C + %0d to C + %0d, bound C + %0d with %0d tags and at most %0d held expiries; %0d beats of other TLPs and %0d of CA completions on H TX, %0d host register reads, %0d doorbell rings",
                    busy_port ? "H TX busy" : queued_reads ? "chassis reads queued" : "H TX idle",
                    last_held + 1 - effect,
                    exit_edge - effect, deadline - effect, NUM_TAGS, held_bound, other_beats,
                    abort_beats, host_reads.size(), rings_sent));
    expect_register(SIDE_H, npt_block(SIDE_C) + N_TMO_CNT, NUM_TAGS, "TMO_CNT toward C");
  endtask

  // The interface specification's latest exit: max(W + 1, C + 16, R + 3) with the last
  // tag retired in R = C + n + h + 2 at the latest.
  static function longint exit_deadline(longint effect, longint write, int unsigned tags,
                                        int unsigned held);
    longint deadline = write + 1;
    if (effect + 16 > deadline) deadline = effect + 16;
    if (effect + tags + held + 5 > deadline) deadline = effect + tags + held + 5;
    return deadline;
  endfunction
endclass
