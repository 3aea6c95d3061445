// Host containment while a dense epoch drains into a stalled H TX

// Case: 96 dense regions of tracked window 1 are cut while H TX has no posted credit and
// forwarded writes wait in FP, so the epoch's record writes pile up in LP and the drain is
// still running. The host is contained (CONTAIN write from the chassis, or host link down),
// which drops those record writes, then released. The remaining records, the producer index
// and the completion record leave later. The index counts the dropped slots, so the
// completion record must declare overflow.
class test_contain_drain_ovf extends nk_contain_test;
  localparam bit [15:0] WRITER = 16'h02E0;
  localparam int TRACKED_WINDOW = 1;
  localparam int unsigned REGIONS = 96;
  localparam int unsigned WAITING_WRITES = 4;
  localparam int unsigned POLL_GAP = 100;
  localparam int unsigned POLLS = 60;
  localparam int unsigned DRAIN_LIMIT = 50000;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function nk_tlp tracked_write(int unsigned region, int unsigned page);
    bit [31:0] values[$];
    nk_fill(values, 1, 32'hD4A0_0000 + 32'(region * 512 + page));
    return env.make_write(SIDE_C, plan.address(SIDE_C, TRACKED_WINDOW,
                                               64'(region) * 64'h20_0000 + 64'(page) * 64'h1000),
                          values, WRITER);
  endfunction

  // RING_PROD read from the chassis until it stops moving
  task wait_records_in_lp(output bit [31:0] producer);
    bit [31:0] previous;
    env.reg_read(SIDE_C, R_RING_PROD, previous);
    for (int poll = 0; poll < POLLS; poll++) begin
      env.cycles(POLL_GAP);
      env.reg_read(SIDE_C, R_RING_PROD, producer);
      if (producer != 0 && producer == previous) return;
      previous = producer;
    end
    nk_report::error(name, $sformatf("RING_PROD still moving or 0 (%0d)", producer));
  endtask

  task contain_host(bit by_link);
    if (!by_link) begin
      contain(SIDE_C, SIDE_H);
      env.cycles(100);
      return;
    end
    env.set_link(SIDE_H, 0);
    env.cycles(100);
    env.set_link(SIDE_H, 1);
    env.wait_credits();
  endtask

  // ring slots under the epoch's producer index that no log write reached
  function int unsigned unwritten_slots(nk_epoch_log log);
    nk_trk_model trk = env.model.trk;
    int unsigned count;
    for (bit [31:0] slot = log.producer_at_cut; slot != trk.producer;
         slot = (slot + 1) & (trk.ring_size - 1))
      if (!env.mem[SIDE_H].written(trk.ring_base + 64'(slot) * SLOT_BYTES))
        count++;
    return count;
  endfunction

  // The scoreboard reads the records that landed from a drain through the containment.
  function void check_landed_read(nk_epoch_log log);
    nk_report::info(name, $sformatf("%0d runs of landed slots read, naming %0d regions",
                                    env.sb.landed_runs, log.reported.num()));
    if (env.sb.landed_runs == 0 || log.reported.num() == 0)
      nk_report::error(name, "no landed record of the draining epoch was read");
  endfunction

  task drain_through_containment(bit by_link);
    nk_epoch_log log;
    bit [31:0] producer;
    bit [31:0] status;
    int unsigned number;
    int unsigned stale;
    int unsigned waited;

    env.phase = "dense epoch";
    number = env.model.trk.epoch;
    for (int region = 0; region < REGIONS; region++)
      for (int word = 0; word < 8; word++)
        env.send(SIDE_C, tracked_write(region, 64 * word + region % 64));
    env.wait_idle();

    env.phase = "epoch cut with H TX stalled";
    starve_posted(SIDE_H);
    for (int i = 0; i < WAITING_WRITES; i++)
      env.send(SIDE_C, write_toward(SIDE_C, 64'hA000 + 64'(i) * 64'h40, 8));
    env.cycles(100);
    env.reg_write(SIDE_C, R_CUT, 1);
    wait_records_in_lp(producer);
    env.reg_read(SIDE_C, R_TRK_STATUS, status);
    if (!status[1]) nk_report::error(name, "the drain ended before the containment");

    env.phase = by_link ? "host link down during the drain" : "host contained during the drain";
    contain_host(by_link);

    env.phase = "host released";
    release_posted(SIDE_H);
    env.leave_containment(SIDE_C, SIDE_H);
    log = env.model.trk.log_of(number);
    while (!log.seen_crec) begin
      @(posedge env.sys.clk);
      if (++waited > DRAIN_LIMIT) begin
        nk_report::error(name, $sformatf("epoch %0d sent no completion record", number));
        return;
      end
    end
    env.wait_idle();
    nk_report::info(name, $sformatf(
                    {"epoch %0d cut at %0d, RING_PROD %0d before the containment at %0d, ",
                     "completion record on H TX at %0d"},
                    number, log.cut_edge, producer, log.host_contained, log.crec_time));

    // The scenario must have happened: a record write dropped, and a completion record
    // made after the flush, for which the model requires the flag.
    stale = unwritten_slots(log);
    if (stale == 0) nk_report::error(name, "no record write of the epoch was dropped");
    check_landed_read(log);
    if (!log.overflow_certain)
      nk_report::error(name, "the model does not require overflow of the draining epoch");
    if (log.declared_overflow != log.overflow_certain)
      nk_report::error(name, $sformatf(
                       {"epoch %0d completion record overflow %0d, expected %0d, with %0d of ",
                        "its slots up to producer index %0d never written"},
                       number, log.declared_overflow, log.overflow_certain, stale,
                       env.model.trk.producer));
  endtask

  virtual task run();
    string part;
    if (!$value$plusargs("PART=%s", part)) part = "contain";
    if (!env.tracker_en) begin
      nk_report::error(name, "needs the tracker");
      return;
    end
    plan = new();
    plan.widen_tracked();
    start();
    case (part)
      "contain": drain_through_containment(0);
      "link_down": drain_through_containment(1);
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask
endclass
