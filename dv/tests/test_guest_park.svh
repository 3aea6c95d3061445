// Parked writes of a guest cut while another guest drains, in a pool kept full by a third

// The filler holds most of the bins all along. In each case a drainer and a parker take the
// rest, the parker's writes to new regions park, and both are cut in one cycle.
class test_guest_park extends nk_guest_test;
  localparam int unsigned CASES = 8;
  localparam int unsigned ARRIVAL_WAIT = 2000;
  localparam int unsigned FLOW_WAIT = 4000;
  localparam int unsigned RELEASE_ROUNDS = 6;
  localparam int unsigned LOOKUP_SETTLE = 8;

  int unsigned filler;
  int unsigned filler_bins;
  int unsigned next_region;
  // writes that waited for a slot, and those released with their guest's epoch kept
  int unsigned slot_waits;
  int unsigned kept_epoch;
  nk_expect released[$];
  string cut_names[3] = '{"GUEST_CUT", "GUEST_EN", "the timer"};

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function int unsigned fresh_region();
    next_region = (next_region + 1) % 512;
    return next_region;
  endfunction

  function int unsigned other_guest(bit [TRK_GUESTS-1:0] taken);
    int unsigned g;
    do g = $urandom_range(0, TRK_GUESTS - 1); while (taken[g]);
    return g;
  endfunction

  // A write of the filler to one of its own regions, which needs no bin
  function void filler_hit();
    send_guest(filler, 1, $urandom_range(0, filler_bins - 1), $urandom_range(0, 511));
  endfunction

  task wait_arrived();
    int unsigned waited;
    while (env.driver[SIDE_C].pending() != 0) begin
      @(posedge env.sys.clk);
      if (++waited > ARRIVAL_WAIT) begin
        nk_report::error(name, "the chassis writes did not all arrive before the cut");
        return;
      end
    end
  endtask

  // The parked writes reach the bin map only behind every descriptor queued before them. In
  // the x16 build tracked writes arrive at two per beat and are looked up at one per cycle,
  // so the descriptor queue can still hold tens of earlier writes when the parked ones
  // arrive. A tracked write's posted header credit comes back once its descriptor has left
  // the queue, so when the chassis holds every credit but those of the writes from the first
  // parked one on, that write is at the head and waits for a bin.
  task wait_head_parked(int unsigned queued);
    int unsigned waited;
    int expected = int'(nk_rx_driver::full_hdr(CR_P)) - int'(queued);
    while (env.driver[SIDE_C].avail_hdr[CR_P] < expected) begin
      @(posedge env.sys.clk);
      if (++waited > ARRIVAL_WAIT) begin
        nk_report::error(name, $sformatf(
                         "the descriptors ahead of the parked writes still hold %0d credits",
                         expected - env.driver[SIDE_C].avail_hdr[CR_P]));
        return;
      end
    end
    env.cycles(LOOKUP_SETTLE);
    if (env.driver[SIDE_C].avail_hdr[CR_P] != expected)
      nk_report::error(name, $sformatf(
                       "%0d of the %0d writes from the first parked one on left the descriptor queue",
                       env.driver[SIDE_C].avail_hdr[CR_P] - expected, queued));
  endtask

  // Waits until every queued chassis write has arrived. Returns 0 when the chassis is still
  // stalled after FLOW_WAIT cycles.
  task flowing(output bit done);
    int unsigned waited;
    done = 1;
    while (env.driver[SIDE_C].pending() != 0) begin
      @(posedge env.sys.clk);
      if (++waited > FLOW_WAIT) begin
        done = 0;
        return;
      end
    end
  endtask

  // Writes one page in every region that the guest's closing epoch held, so that its bins
  // are taken again in the new epoch.
  function void rewrite_regions(int unsigned g, int unsigned number);
    nk_epoch_log log = log_of(g, number);
    if (log == null) return;
    foreach (log.regions[key]) begin
      int window = key[45:43];
      bit [42:0] first = 43'(plan.xlat[SIDE_C][window] >> 21);
      send_guest(g, window, int'(key[42:0] - first), $urandom_range(0, 511));
    end
  endfunction

  // The head parked write waits for a slot of the bin map. The guests whose keys fill its
  // slots are cut, other than its own where it can be, and their regions are written again
  // once they have drained, so the pool is as full as before.
  task release_wait();
    nk_trk_model trk = env.model.trk;
    nk_expect head = trk.parked[0];
    bit [48:0] key = nk_bin_map::key_of(head.guest, trk.parked_region[0]);
    bit [TRK_GUESTS-1:0] holders = TRK_GUESTS'(trk.map.holders(key));
    bit [TRK_GUESTS-1:0] cut = holders & ~(TRK_GUESTS'(1) << head.guest);
    int unsigned closing[TRK_GUESTS];
    bit [31:0] status;
    slot_waits++;
    nk_report::info(name, $sformatf(
                    "a write of guest %0d epoch %0d waits for a slot with %0d bins held, %s",
                    head.guest, head.epoch, trk.bins_held(), trk.map.describe(key)));
    env.reg_read(SIDE_H, R_TRK_STATUS, status);
    if (!status[3])
      nk_report::error(name, $sformatf("TRK_STATUS %08h: no write waits for a bin", status));
    if (cut == 0) cut = holders;
    for (int g = 0; g < TRK_GUESTS; g++) closing[g] = guest(g).epoch;
    env.phase = $sformatf("%s, guests %02h cut for a write waiting for a slot", env.phase, cut);
    cut_guests(cut);
    env.wait_idle();
    wait_drained(cut);
    if (!cut[head.guest]) begin
      kept_epoch++;
      released.push_back(head);
    end
    for (int g = 0; g < TRK_GUESTS; g++) begin
      if (!cut[g]) continue;
      env.reg_write(SIDE_H, trk_reg(g, R_TRK_OVF), 1);
      rewrite_regions(g, closing[g]);
    end
    env.sync(SIDE_H);
  endtask

  // Waits for the chassis writes like flowing, and releases each write that the model says
  // waits for a slot. Returns 0 when the chassis stays stalled.
  task flow_releasing(output bit done);
    for (int round = 0; round < RELEASE_ROUNDS; round++) begin
      flowing(done);
      if (done || env.model.trk.parked.size() == 0) return;
      release_wait();
    end
    flowing(done);
  endtask

  // The chassis stalled with the model holding fewer than 256 bins. Every guest is cut twice,
  // so the stuck writes get bins and the pool empties, and then 256 new regions of one guest
  // are written, which fit only if no bin was lost.
  task stall_probe();
    bit done;
    env.phase = "stalled: every guest cut";
    env.reg_write(SIDE_H, R_GUEST_EN, '1);
    cut_guests('1);
    env.wait_idle();
    wait_drained('1);
    cut_guests('1);
    env.wait_idle();
    env.phase = "stalled: 256 new regions of one guest after every drain";
    for (int region = 256; region < 256 + NUM_BINS; region++)
      send_guest(filler, 1, region, $urandom_range(0, 511));
    flowing(done);
    if (!done)
      nk_report::error(name, $sformatf(
                       {"after every guest drained, 256 new regions of guest %0d stall the ",
                        "chassis with %0d writes unsent, so the pool has lost bins"},
                       filler, env.driver[SIDE_C].pending()));
    else
      nk_report::info(name, "after every guest drained, 256 new regions of one guest took bins");
    cut_guests('1);
    env.wait_idle();
  endtask

  // A released write whose guest was not cut must be reported in the epoch it was decoded in.
  function void check_released();
    foreach (released[i]) begin
      nk_expect write = released[i];
      nk_epoch_log log = log_of(write.guest, write.epoch);
      nk_tlp form;
      bit [45:0] where;
      if (write.src.aborted || write.must_nullify || write.chosen < 0) continue;
      form = write.seen_form();
      where = {3'(write.seen_window()), form.addr[63:21]};
      if (log == null || !log.completed) begin
        nk_report::error(name, $sformatf(
                         "guest %0d's epoch %0d with a released write did not complete",
                         write.guest, write.epoch));
        continue;
      end
      if (log.declared_overflow) continue;
      if (!log.reported.exists(where) || !log.reported[where][form.addr[20:12]])
        nk_report::error(name, $sformatf(
                         "released write of guest %0d is not reported in its epoch %0d: %s",
                         write.guest, write.epoch, write.src.sprint()));
    end
  endfunction

  // A stall that the model does not predict is an error, unless a write met slots whose
  // keys the model could not place.
  task stalled(int unsigned open_before);
    if (env.model.trk.map.open_verdicts != open_before)
      nk_report::info(name, $sformatf(
                      {"the chassis stalled with the model holding %0d bins, after %0d writes ",
                       "whose wait the bin map model could not tell, %0d writes unsent"},
                      env.model.trk.bins_held(), env.model.trk.map.open_verdicts - open_before,
                      env.driver[SIDE_C].pending()));
    else
      nk_report::error(name, $sformatf(
                       {"the chassis stalled where the model predicts no wait: it holds %0d ",
                        "bins, %0d writes unsent"},
                       env.model.trk.bins_held(), env.driver[SIDE_C].pending()));
    stall_probe();
  endtask

  // the counters of a guest read once its drains are over, and at random cleared
  task read_and_clear(int unsigned g);
    read_counters(g);
    if ($urandom_range(0, 3) == 0) begin
      env.reg_write(SIDE_H, trk_reg(g, R_RECORDS_CNT), 0);
      env.reg_write(SIDE_H, trk_reg(g, R_DISCARD_CNT), 0);
      env.sync(SIDE_H);
    end
  endtask

  task park_case(int unsigned number, output bit done);
    bit [TRK_GUESTS-1:0] taken = TRK_GUESTS'(1) << filler;
    int unsigned drainer = other_guest(taken);
    int unsigned parker;
    int unsigned parker_bins = $urandom_range(0, 8);
    int unsigned drainer_bins = NUM_BINS - filler_bins - parker_bins;
    int unsigned parked = $urandom_range(1, 3);
    int unsigned hits;
    int unsigned earlier_cases = env.model.trk.parked_cut_draining;
    int unsigned open_before = env.model.trk.map.open_verdicts;
    int unsigned how = $urandom_range(0, 2);
    bit [TRK_GUESTS-1:0] pair;
    bit [31:0] status;

    void'($value$plusargs("CUT_BY=%d", how));
    how %= 3;
    taken[drainer] = 1;
    parker = other_guest(taken);
    pair = (TRK_GUESTS'(1) << drainer) | (TRK_GUESTS'(1) << parker);
    env.phase = $sformatf("case %0d: guest %0d drains %0d bins, guest %0d holds %0d and parks %0d",
                          number, drainer, drainer_bins, parker, parker_bins, parked);
    nk_report::info(name, $sformatf("%s, cut by %s", env.phase, cut_names[how]));

    for (int i = 0; i < drainer_bins; i++) begin
      int unsigned region = fresh_region();
      int unsigned pages = $urandom_range(1, 8);
      for (int p = 0; p < pages; p++) send_guest(drainer, 3, region, $urandom_range(0, 511));
      if ($urandom_range(0, 15) == 0) filler_hit();
    end
    for (int i = 0; i < parker_bins; i++) send_guest(parker, 3, fresh_region(), $urandom_range(0, 511));
    flow_releasing(done);
    if (!done) begin
      stalled(open_before);
      return;
    end
    env.wait_idle(10);
    if (env.model.trk.bins_held() != NUM_BINS)
      nk_report::error(name, $sformatf("the model holds %0d bins before the case, expected %0d",
                                       env.model.trk.bins_held(), NUM_BINS));

    // Every write must arrive before the cut, so that each belongs to the closing epochs.
    for (int i = 0; i < parked; i++) send_guest(parker, 3, fresh_region(), $urandom_range(0, 511));
    hits = $urandom_range(0, 2);
    repeat (hits) filler_hit();
    wait_arrived();
    env.cycles($urandom_range(20, 200));
    if (env.model.trk.parked.size() != parked)
      nk_report::error(name, $sformatf("%0d writes park in the model, expected %0d",
                                       env.model.trk.parked.size(), parked));
    wait_head_parked(parked + hits);
    env.reg_read(SIDE_H, R_TRK_STATUS, status);
    if (!status[3]) nk_report::error(name, $sformatf("TRK_STATUS %08h: no pool full", status));

    case (how)
      0: env.reg_write(SIDE_H, R_GUEST_CUT, 32'(pair));
      1: env.reg_write(SIDE_H, R_GUEST_EN, 32'(~pair));
      default: begin
        bit [63:0] timer;
        env.reg_write(SIDE_H, R_TIMER_GUESTS, 32'(pair));
        env.reg_read_wide(SIDE_H, R_TIMER_LO, timer);
        env.reg_write(SIDE_H, R_CMP_LO, 32'(timer + 64'd300));
        env.reg_write(SIDE_H, R_CMP_HI, 32'((timer + 64'd300) >> 32));
        env.reg_write(SIDE_H, R_TIMER_CTRL, 1);
        env.cycles(320);
        env.reg_write(SIDE_H, R_TIMER_CTRL, 0);
      end
    endcase
    env.sync(SIDE_H);
    if (env.model.trk.parked_cut_draining != earlier_cases + parked)
      nk_report::error(name, $sformatf("the cut of guests %02h settled %0d parked writes, expected %0d",
                                       pair, env.model.trk.parked_cut_draining - earlier_cases, parked));
    env.wait_idle();
    wait_drained(pair);

    // A discarded write set the parker's sticky overflow, which would discard the next
    // parked writes at once.
    env.reg_write(SIDE_H, trk_reg(parker, R_TRK_OVF), 1);
    if (how == 1) env.reg_write(SIDE_H, R_GUEST_EN, '1);
    env.sync(SIDE_H);
    read_and_clear(drainer);
    read_and_clear(parker);
  endtask

  virtual task run();
    int unsigned cases = CASES;
    void'($value$plusargs("CASES=%d", cases));
    setup();
    if (!env.tracker_en) begin
      nk_report::error(name, "needs the tracker");
      return;
    end
    filler = $urandom_range(0, TRK_GUESTS - 1);
    filler_bins = $urandom_range(160, 224);
    env.phase = $sformatf("guest %0d fills %0d bins", filler, filler_bins);
    nk_report::info(name, env.phase);
    env.driver[SIDE_C].gap_max = 0;
    for (int region = 0; region < filler_bins; region++)
      send_guest(filler, 1, region, $urandom_range(0, 511));
    begin
      bit done;
      flow_releasing(done);
      if (!done) begin
        stalled(0);
        return;
      end
    end
    env.wait_idle(10);

    for (int number = 0; number < cases; number++) begin
      bit done;
      park_case(number, done);
      if (!done) break;
    end

    env.phase = "every guest cut";
    read_counters(filler);
    wait_drained('1);
    cut_guests('1);
    env.wait_idle();
    for (int g = 0; g < TRK_GUESTS; g++) read_counters(g);
    check_released();

    nk_report::info(name, $sformatf(
                    {"parked writes cut while another guest drained: %0d (%0d reported, %0d ",
                     "missing under overflow); counter reads compared: %0d RECORDS_CNT, %0d DISCARD_CNT"},
                    env.model.trk.parked_cut_draining, env.sb.parked_reported,
                    env.sb.parked_discarded, counter_reads[0], counter_reads[1]));
    nk_report::info(name, $sformatf(
                    {"writes that waited for a slot: %0d predicted, %0d released with their ",
                     "epoch kept; bin map writes the model could not judge: %0d"},
                    slot_waits, kept_epoch, env.model.trk.map.open_verdicts));
    if (env.model.trk.parked_cut_draining == 0)
      nk_report::error(name, "no parked write was cut while another guest drained");
    if (counter_reads[0] == 0 || counter_reads[1] == 0)
      nk_report::error(name, "no RECORDS_CNT or DISCARD_CNT read was compared");
  endtask
endclass
