// Completion record of a drain that a host containment meets near the record's LP entry

// The flag is judged from the pins alone. EPOCHS_CNT counts the epoch in E + 1, E being the
// cycle in which the record enters LP, so a read applied in N that counts it gives E <= N - 2
// and one that does not gives E >= N - 1. The record is on H TX in T >= E + 3, and one that
// starts more than 3 cycles after the containment takes effect was made after the flush.
// With the CONTAIN write applied in W the epoch drained when the containment began exactly
// when E >= W.
class test_contain_crec_ovf extends nk_contain_test;
  localparam bit [15:0] WRITER = 16'h02E4;
  localparam int TRACKED_WINDOW = 1;
  localparam int APPLY_DELAY = 7;
  localparam int START_AFTER_EFFECT = 3;
  localparam int LP_TO_TX = 3;
  localparam int unsigned WAIT_LIMIT = 20000;
  // filed case
  localparam int unsigned DENSE_REGIONS = 49;
  localparam int unsigned HOST_P_HEADERS = 8;
  localparam int unsigned HOST_P_DATA = 400;
  localparam int unsigned WAITING_WRITES = 4;
  localparam int unsigned GRANT_DELAY = 100;
  localparam int unsigned POLL_GAP = 50;
  localparam int unsigned POLLS = 40;
  // sweep
  localparam int unsigned SPARSE_REGIONS = 4;
  localparam int OFFSET_FIRST = -4;
  localparam int OFFSET_LAST = 4;
  localparam int READ_MARGIN = 3;
  localparam int unsigned DROP_WAIT = 300;
  // one record write, the producer index and the completion record
  localparam int unsigned SPARSE_LOG_WRITES = 3;

  typedef struct {
    longint applied;
    bit counted;
  } epochs_read_t;

  int unsigned required_seen;
  int unsigned excluded_seen;
  int unsigned dropped_seen;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function nk_tlp tracked_write(int unsigned region, int unsigned page);
    bit [31:0] values[$];
    nk_fill(values, 1, 32'hD5C0_0000 + 32'(region * 512 + page));
    return env.make_write(SIDE_C, plan.address(SIDE_C, TRACKED_WINDOW,
                                               64'(region) * 64'h20_0000 + 64'(page) * 64'h1000),
                          values, WRITER);
  endfunction

  function nk_tlp reg_write_at(side_e side, bit [15:0] offset, bit [31:0] value, longint rx);
    bit [31:0] values[$];
    nk_tlp tlp;
    values.push_back(value);
    tlp = env.make_write(side, env.cfg[side].reg_bar_base + offset, values, env.sw_rid(side));
    tlp.not_before = rx;
    env.send(side, tlp);
    return tlp;
  endfunction

  function nk_tlp reg_read_at(side_e side, bit [15:0] offset, longint rx);
    nk_tlp tlp = env.make_read(side, env.cfg[side].reg_bar_base + offset, 1, env.sw_rid(side));
    tlp.not_before = rx;
    env.send(side, tlp);
    return tlp;
  endfunction

  // A stimulus that missed its cycle makes the case meaningless, so it is an error here.
  function bit on_time(nk_tlp tlp, longint rx, string what);
    if (tlp.rx_time == rx) return 1;
    nk_report::error(name, $sformatf("stimulus: %s entered at %0d, meant for %0d", what,
                                     tlp.rx_time, rx));
    return 0;
  endfunction

  task wait_answers(nk_tlp reads[$]);
    int unsigned waited;
    foreach (reads[i])
      while (!reads[i].answered) begin
        @(posedge env.sys.clk);
        if (++waited > WAIT_LIMIT) begin
          nk_report::error(name, "EPOCHS_CNT read never answered");
          return;
        end
      end
  endtask

  function bit [31:0] answer_value(nk_tlp read);
    bit [31:0] value;
    if (read.answer == null || read.answer.payload.size() < 4) return '1;
    for (int b = 0; b < 4; b++) value[8*b+:8] = read.answer.payload[b];
    return value;
  endfunction

  // EPOCHS_CNT reads as the pins show them, against the count before the cut
  function void collect_reads(nk_tlp reads[$], bit [31:0] count_before, ref epochs_read_t seen[$]);
    foreach (reads[i]) begin
      epochs_read_t entry;
      bit [31:0] value = answer_value(reads[i]);
      entry.applied = reads[i].rx_time + APPLY_DELAY;
      if (value == count_before) entry.counted = 0;
      else if (value == count_before + 1) entry.counted = 1;
      else begin
        nk_report::error(name, $sformatf("EPOCHS_CNT applied in %0d reads %0d, count before %0d",
                                         entry.applied, value, count_before));
        continue;
      end
      seen.push_back(entry);
    end
  endfunction

  // Bounds on E from the reads and the record's TX cycle, and the flag they decide:
  // 1 required, 0 not declared by the containment, -1 open.
  function int expected_flag(epochs_read_t seen[$], longint contain_applied, longint tx_time,
                             output longint lowest, output longint highest);
    lowest = -1;
    highest = tx_time - LP_TO_TX;
    foreach (seen[i]) begin
      if (seen[i].counted && seen[i].applied - 2 < highest) highest = seen[i].applied - 2;
      if (!seen[i].counted && seen[i].applied - 1 > lowest) lowest = seen[i].applied - 1;
    end
    if (tx_time > contain_applied + 1 + START_AFTER_EFFECT && contain_applied > lowest)
      lowest = contain_applied;
    if (lowest > highest)
      nk_report::error(name, $sformatf(
                       "EPOCHS_CNT reads and the record on H TX at %0d disagree: %0d <= E <= %0d",
                       tx_time, lowest, highest));
    if (lowest >= contain_applied) return 1;
    if (highest <= contain_applied - 1) return 0;
    return -1;
  endfunction

  // An empty description makes a missing record no error.
  task wait_crec(nk_epoch_log log, string what, int unsigned limit);
    int unsigned waited;
    while (!log.seen_crec) begin
      @(posedge env.sys.clk);
      if (++waited > limit) begin
        if (what != "")
          nk_report::error(name, $sformatf("%s: epoch %0d sent no completion record", what,
                                           log.number));
        return;
      end
    end
  endtask

  function void check_flag(nk_epoch_log log, int expected, longint lowest, longint highest,
                           longint contain_applied, string what);
    string text = $sformatf(
        "%s: epoch %0d record on H TX at %0d, CONTAIN applied in %0d, LP entry E in %0d..%0d",
        what, log.number, log.crec_time, contain_applied, lowest, highest);
    nk_report::info(name, $sformatf("%s, overflow %0d, expected %0d, model %s", text,
                                    log.declared_overflow, expected, log.contain_verdict.name()));
    if (expected < 0) return;
    if (expected == 1) required_seen++;
    else excluded_seen++;
    if (log.declared_overflow != expected[0])
      nk_report::error(name, $sformatf("%s: overflow flag %0d, expected %0d", text,
                                       log.declared_overflow, expected));
    // The model must reach the same verdict wherever its own bounds decide.
    if (log.contain_verdict == VERDICT_REQUIRED && expected != 1 ||
        log.contain_verdict == VERDICT_EXCLUDED && expected != 0)
      nk_report::error(name, $sformatf("%s: model verdict %s", text,
                                       log.contain_verdict.name()));
  endfunction

  // record writes of one epoch's slots: full writes of the max payload size, split at
  // the ring end and at 4 KiB
  function int unsigned record_writes(bit [31:0] first_slot, int unsigned slots);
    nk_trk_model trk = env.model.trk;
    int unsigned per_write = size_code_bytes(env.cfg[SIDE_H].max_payload) / SLOT_BYTES;
    int unsigned writes;
    bit [31:0] slot = first_slot;
    while (slots != 0) begin
      bit [63:0] addr = trk.ring_base + 64'(slot) * SLOT_BYTES;
      int unsigned take = per_write;
      int unsigned to_page = (4096 - int'(addr[11:0])) / SLOT_BYTES;
      if (take > to_page) take = to_page;
      if (take > trk.ring_size - slot) take = trk.ring_size - slot;
      if (take > slots) take = slots;
      slots -= take;
      slot = (slot + take) % trk.ring_size;
      writes++;
    end
    return writes;
  endfunction

  // Case: guest 0's dense epoch fills LP with its record writes and producer index while
  // H TX has no posted credit, and the host is contained before the completion record gets
  // into LP. The flush drops what waits in LP, and the record must carry the flag.
  task filed_case();
    nk_epoch_log log;
    nk_tlp contain_write;
    nk_tlp reads[$];
    epochs_read_t seen[$];
    bit [31:0] count_before;
    bit [31:0] producer;
    bit [31:0] previous;
    bit [31:0] value;
    longint rx;
    longint contain_applied;
    longint lowest;
    longint highest;
    int unsigned writes;
    int unsigned dropped;
    int expected;

    env.phase = "dense epoch";
    env.reg_read(SIDE_C, R_RING_PROD, producer);
    env.reg_read(SIDE_C, R_EPOCHS_CNT, count_before);
    log = env.model.trk.log_of(env.model.trk.epoch);
    for (int region = 0; region < DENSE_REGIONS; region++)
      for (int word = 0; word < 8; word++)
        env.send(SIDE_C, tracked_write(region, 64 * word + region % 64));
    env.wait_idle();
    writes = record_writes(producer, DENSE_REGIONS * FULL_RECORD_SLOTS);

    env.phase = "cut with H TX stalled";
    starve_posted(SIDE_H);
    for (int i = 0; i < WAITING_WRITES; i++)
      env.send(SIDE_C, write_toward(SIDE_C, 64'hA000 + 64'(i) * 64'h40, 8));
    env.cycles(50);
    env.reg_write(SIDE_C, R_GUEST_CUT, 1);
    env.sync(SIDE_C);
    previous = producer;
    for (int poll = 0; poll < POLLS; poll++) begin
      env.cycles(POLL_GAP);
      env.reg_read(SIDE_C, R_RING_PROD, value);
      if (value == previous && value != producer) break;
      previous = value;
    end
    if (value != producer + DENSE_REGIONS * FULL_RECORD_SLOTS)
      nk_report::error(name, $sformatf("stimulus: RING_PROD %0d at the containment, expected %0d",
                                       value, producer + DENSE_REGIONS * FULL_RECORD_SLOTS));
    env.reg_read(SIDE_C, R_TRK_STATUS, value);
    if (!value[1]) nk_report::error(name, "stimulus: the drain ended before the containment");

    env.phase = "host contained while the record waits";
    // The host's own reads are those of the filing. A containment leaves their answers
    // unchecked, so chassis reads applied in W + 1 to W + 4 give the count.
    rx = env.now() + 20;
    contain_write = reg_write_at(SIDE_C, R_ERR_CONTAIN, 32'(1) << SIDE_H, rx);
    for (int i = 0; i < 4; i++) begin
      void'(reg_read_at(SIDE_H, R_EPOCHS_CNT, rx + i));
      reads.push_back(reg_read_at(SIDE_C, R_EPOCHS_CNT, rx + 1 + i));
    end
    env.cycles(GRANT_DELAY);
    release_posted(SIDE_H);
    wait_answers(reads);
    wait_crec(log, "filed case", WAIT_LIMIT);
    env.wait_idle();
    void'(on_time(contain_write, rx, "CONTAIN write"));
    foreach (reads[i]) void'(on_time(reads[i], rx + 1 + i, "EPOCHS_CNT read"));

    env.phase = "checks";
    contain_applied = contain_write.rx_time + APPLY_DELAY;
    collect_reads(reads, count_before, seen);
    expected = expected_flag(seen, contain_applied, log.crec_time, lowest, highest);
    if (expected != 1)
      nk_report::error(name, "stimulus: the pins do not show the record entering LP after W");
    check_flag(log, 1, lowest, highest, contain_applied, "filed case");

    // Every log write of the epoch that did not leave was in LP at the flush, because H TX
    // sent nothing between the cut and the containment.
    env.reg_read(SIDE_C, cdrop_reg(SIDE_H, CDROP_LOG), value);
    dropped = writes + 2 - log.writes_seen;
    nk_report::info(name, $sformatf("%0d record writes, %0d log writes seen, LOG_DROP %0d",
                                    writes, log.writes_seen, value));
    if (value != dropped)
      nk_report::error(name, $sformatf("LOG_DROP reads %0d, expected %0d", value, dropped));

    env.phase = "host released";
    env.leave_containment(SIDE_C, SIDE_H);
  endtask

  // one sparse epoch, cut by a chassis write whose first beat is on C RX in cycle rx
  task sparse_epoch(output longint rx, output nk_epoch_log log, output nk_tlp cut);
    log = env.model.trk.log_of(env.model.trk.epoch);
    for (int region = 0; region < SPARSE_REGIONS; region++)
      env.send(SIDE_C, tracked_write(region, region));
    env.wait_idle();
    rx = env.now() + 20;
    cut = reg_write_at(SIDE_C, R_GUEST_CUT, 1, rx);
  endtask

  // Case: the host contains itself a few cycles before or after the record of a sparse
  // epoch enters LP. H TX carries nothing else, so the record waits for nothing there, and
  // chassis reads of EPOCHS_CNT in every cycle around pin E down. Every offset starts from
  // reset, so that its drain takes as long as the first one, which placed the offsets.
  task sweep();
    nk_epoch_log log;
    nk_tlp cut;
    longint rx;
    longint drain;

    env.phase = "sweep: drain without containment";
    sparse_epoch(rx, log, cut);
    wait_crec(log, "first drain", WAIT_LIMIT);
    env.wait_idle();
    if (!on_time(cut, rx, "cut")) return;
    drain = log.crec_time - LP_TO_TX - (rx + APPLY_DELAY);
    nk_report::info(name, $sformatf("record on H TX %0d cycles after the cut", drain + LP_TO_TX));

    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) begin
      start();
      env.phase = $sformatf("sweep: containment at offset %0d", offset);
      sweep_offset(offset, drain);
      env.leave_containment(SIDE_H, SIDE_H);
    end
    nk_report::info(name, $sformatf("sweep: %0d records with the flag, %0d without, %0d dropped",
                                    required_seen, excluded_seen, dropped_seen));
    if (required_seen == 0 || excluded_seen == 0)
      nk_report::error(name, "the sweep did not decide records on both sides of the boundary");
  endtask

  task sweep_offset(int offset, longint drain);
    nk_epoch_log log;
    nk_tlp cut;
    nk_tlp contain_write;
    nk_tlp reads[$];
    epochs_read_t seen[$];
    bit [31:0] count_before;
    bit [31:0] value;
    longint rx;
    longint nominal;
    longint contain_applied;
    longint lowest;
    longint highest;
    int expected;

    env.reg_read(SIDE_C, R_EPOCHS_CNT, count_before);
    sparse_epoch(rx, log, cut);
    nominal = rx + APPLY_DELAY + drain;
    contain_write = reg_write_at(SIDE_H, R_ERR_CONTAIN, 32'(1) << SIDE_H,
                                 nominal + offset - APPLY_DELAY);
    for (longint applied = nominal - READ_MARGIN; applied <= nominal + READ_MARGIN + 2; applied++)
      if (applied - APPLY_DELAY > rx)
        reads.push_back(reg_read_at(SIDE_C, R_EPOCHS_CNT, applied - APPLY_DELAY));
    wait_answers(reads);
    wait_crec(log, "", DROP_WAIT);
    env.wait_idle();
    if (!on_time(cut, rx, "cut") ||
        !on_time(contain_write, nominal + offset - APPLY_DELAY, "CONTAIN write"))
      return;
    foreach (reads[i])
      if (!on_time(reads[i], reads[i].not_before, "EPOCHS_CNT read")) return;

    contain_applied = contain_write.rx_time + APPLY_DELAY;
    collect_reads(reads, count_before, seen);
    if (log.seen_crec) begin
      expected = expected_flag(seen, contain_applied, log.crec_time, lowest, highest);
      check_flag(log, expected, lowest, highest, contain_applied, $sformatf("offset %0d", offset));
      return;
    end

    // A record that did not leave waited in LP at the flush, and so did every log write of
    // the epoch that did not leave.
    dropped_seen++;
    env.reg_read(SIDE_C, R_EPOCHS_CNT, value);
    if (value != count_before + 1)
      nk_report::error(name, $sformatf("offset %0d: no record on H TX and EPOCHS_CNT %0d",
                                       offset, value));
    env.reg_read(SIDE_C, cdrop_reg(SIDE_H, CDROP_LOG), value);
    nk_report::info(name, $sformatf("offset %0d: record dropped, CONTAIN in %0d, LOG_DROP %0d",
                                    offset, contain_applied, value));
    if (value != SPARSE_LOG_WRITES - log.writes_seen)
      nk_report::error(name, $sformatf("offset %0d: LOG_DROP reads %0d, expected %0d", offset,
                                       value, SPARSE_LOG_WRITES - log.writes_seen));
  endtask

  virtual task run();
    string part;
    if (!$value$plusargs("PART=%s", part)) part = "filed";
    if (!env.tracker_en) begin
      nk_report::error(name, "needs the tracker");
      return;
    end
    plan = new();
    plan.widen_tracked();
    // no idle beat or half of the driver's own choosing between placed TLPs
    for (int side = 0; side < 2; side++) begin
      env.driver[side].gap_min = 0;
      env.driver[side].gap_max = 0;
      env.driver[side].idle_half_pct = 0;
    end
    if (part == "filed") begin
      for (int side = 0; side < 2; side++) env.cfg[side].max_payload = 0;
      env.monitor[SIDE_H].init_hdr[CR_P]  = HOST_P_HEADERS;
      env.monitor[SIDE_H].init_data[CR_P] = HOST_P_DATA;
    end
    start();
    case (part)
      "filed": filed_case();
      "sweep": sweep();
      default: nk_report::error(name, {"no part ", part});
    endcase
  endtask
endclass
