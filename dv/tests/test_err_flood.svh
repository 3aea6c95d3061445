// Bad completions from the chassis in every cycle while host reads toward it time out

class test_err_flood extends nk_test;
  localparam int unsigned PRESCALE = 1;
  localparam int unsigned LIMIT = 200;
  localparam int unsigned PERIOD = PRESCALE * LIMIT;
  localparam int unsigned FLOOD_CYCLES = 6 * PERIOD;
  localparam int unsigned WAVES = 10;
  localparam int unsigned WAVE_READS = 16;
  localparam int unsigned WAVE_GAP = 64;
  localparam int unsigned MALFORMED_EVERY = 50;
  localparam bit [15:0] REQUESTER = 16'h00F0;
  localparam bit [15:0] FLOOD_RID = 16'h0BAD;
  // With nothing held back, the model's expiry cycle is the bridge's, and the timeout
  // completion is on the H TX pins exactly EXPIRY_TO_TX cycles later (the interface
  // specification, section Non-posted requests and completions).
  localparam int unsigned EXPIRY_SWEEP = NUM_TAGS - 1;
  localparam int unsigned EXPIRY_TO_TX = 6;

  nk_window_plan plan;
  nk_tlp reads[$];
  int unsigned sent_match;
  int unsigned sent_malformed;
  longint flood_start;
  longint flood_end;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function nk_tlp next_read(int unsigned index);
    return env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'(index % 64) * 64'h40), 1,
                         REQUESTER + 16'(index / 200));
  endfunction

  function nk_tlp completion(bit [15:0] req_id, int tag, int unsigned byte_count,
                             bit [6:0] lower_addr);
    nk_tlp cpl = new();
    cpl.fmt_type = FT_CPLD;
    cpl.req_id = req_id;
    cpl.tag = 10'(tag);
    cpl.cpl_id = C_COMPLETER;
    cpl.status = CPL_SC;
    cpl.length = 1;
    cpl.byte_count = 12'(byte_count);
    cpl.lower_addr = lower_addr;
    for (int b = 0; b < 4; b++) cpl.payload.push_back(8'hE0 + 8'(b));
    return cpl;
  endfunction

  // A read took a tag toward the chassis not long ago, or one is about to.
  function bit takes_near();
    if (env.driver[SIDE_H].queues[CR_NP].size() != 0) return 1;
    if (env.sb.forwarded[SIDE_C][1].size() != 0) return 1;
    foreach (reads[i])
      if (reads[i].rx_time >= 0 && env.now() - reads[i].rx_time < 24) return 1;
    return 0;
  endfunction

  // A live tag whose expiry is far, or -1.
  function int live_tag_far(longint margin);
    int start = $urandom_range(0, NUM_TAGS - 1);
    for (int step = 0; step < NUM_TAGS; step++) begin
      int tag = (start + step) % NUM_TAGS;
      nk_tag_state state = env.model.tags[SIDE_C][tag];
      if (state.live && state.expire_edge > env.now() + margin) return tag;
    end
    return -1;
  endfunction

  // A tag neither live nor quarantined, or -1.
  function int idle_tag();
    int start = $urandom_range(0, NUM_TAGS - 1);
    for (int step = 0; step < NUM_TAGS; step++) begin
      int tag = (start + step) % NUM_TAGS;
      nk_tag_state state = env.model.tags[SIDE_C][tag];
      if (!state.live && !state.quarantined) return tag;
    end
    return -1;
  endfunction

  // One completion that the tracker's match stage rejects: a byte count that does not
  // continue a live read, a requester ID that no read carries, or a tag with no read.
  function nk_tlp bad_completion();
    int tag;
    int kind = $urandom_range(0, 2);
    if (kind == 0) begin
      tag = live_tag_far(40);
      if (tag >= 0) begin
        nk_tag_state state = env.model.tags[SIDE_C][tag];
        return completion(state.fwd_req_id, tag, state.remaining + 8, state.next_lower);
      end
    end
    if (kind == 1 && !takes_near()) begin
      tag = idle_tag();
      if (tag >= 0) return completion(C_BDF, tag, 4, 7'h7C);
    end
    tag = live_tag_far(40);
    if (tag < 0) tag = idle_tag();
    if (tag < 0) tag = 0;
    return completion(FLOOD_RID, tag, 4, 7'h00);
  endfunction

  function nk_tlp malformed();
    nk_tlp tlp = new();
    tlp.fmt_type = 8'h03;
    tlp.addr = 64'h0000_0000_0BAD_0000;
    tlp.req_id = FLOOD_RID;
    tlp.length = 1;
    tlp.first_be = 4'hF;
    return tlp;
  endfunction

  // Keep the chassis RX busy with one bad TLP a cycle.
  task flood();
    int unsigned count;
    flood_start = env.now();
    while (env.now() < flood_start + FLOOD_CYCLES) begin
      while (env.driver[SIDE_C].pending() < 3) begin
        count++;
        if (count % MALFORMED_EVERY == 0) begin
          env.send(SIDE_C, malformed());
          sent_malformed++;
        end else begin
          env.send(SIDE_C, bad_completion());
          sent_match++;
        end
      end
      @(posedge env.sys.clk);
    end
    flood_end = env.now();
  endtask

  task read_waves();
    for (int wave = 0; wave < WAVES; wave++) begin
      for (int i = 0; i < WAVE_READS; i++) begin
        nk_tlp read = next_read(reads.size());
        env.completer[SIDE_C].fixed_delays.push_back(-1);
        reads.push_back(read);
        env.send(SIDE_H, read);
      end
      env.cycles(WAVE_GAP);
    end
  endtask

  task set_error_vector_mask(bit masked);
    int unsigned vector = env.model.src_vec[SIDE_H][IRQ_ERROR][4:0];
    env.reg_write(SIDE_H, R_MSIX_TABLE + 16'(16 * vector + 12), {31'h0, masked});
    env.sync(SIDE_H);
  endtask

  task expect_count(bit [15:0] offset, int unsigned expected, string what);
    bit [31:0] value;
    env.reg_read(SIDE_H, offset, value);
    if (value != expected)
      nk_report::error(name, $sformatf("%s reads %0d, expected %0d", what, value, expected));
  endtask

  virtual task run();
    bit [31:0] info;
    bit [31:0] unexpected;
    bit [31:0] late;
    bit [31:0] mismatch;
    longint worst;
    int worst_index = -1;
    longint beats_before;
    longint flood_beats;
    nk_tlp first;

    plan = new();
    bring_up();
    plan.apply(env);
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, PRESCALE);
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, LIMIT);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    env.wait_idle();
    env.reg_write(SIDE_H, R_ERR_FIRST_INFO, 32'h8000_0000);
    env.sync(SIDE_H);

    // one bad completion alone, so that the first-error log has a single candidate
    env.phase = "first bad completion";
    first = completion(FLOOD_RID, 3, 4, 7'h00);
    env.send(SIDE_C, first);
    env.cycles(60);

    // The host's error interrupt waits masked, so that H TX carries the timeout completions
    // alone and nothing may hold an expiry back.
    set_error_vector_mask(1);

    env.phase = "bad completions in every cycle while reads time out";
    beats_before = env.driver[SIDE_C].beats_sent;
    fork
      flood();
      begin
        env.cycles(20);
        read_waves();
      end
    join
    flood_beats = env.driver[SIDE_C].beats_sent - beats_before;
    env.wait_idle();
    set_error_vector_mask(0);

    env.phase = "flood checks";
    if (flood_beats < longint'(flood_end - flood_start) - 16)
      nk_report::error(name, $sformatf(
                       "the flood filled only %0d of %0d cycles on C RX",
                       flood_beats, flood_end - flood_start));
    if (reads[$].rx_time < 0 || reads[$].rx_time + PERIOD + WAVE_GAP > flood_end)
      nk_report::error(name, "the last reads were not live under the flood");

    // Every read ends in a timeout completion on the pins exactly EXPIRY_TO_TX cycles after
    // the model's expiry, which lies within one sweep of the tracker tags of the earliest.
    foreach (reads[i]) begin
      longint due;
      longint late_by;
      if (reads[i].forwarded_as == null || reads[i].answer == null ||
          reads[i].answer.status != CPL_CA || reads[i].model_expiry < 0) begin
        nk_report::error(name, {"read not ended by a timeout completion: ", reads[i].sprint()});
        continue;
      end
      due = env.model.limit_edge(SIDE_C, reads[i].forwarded_as.tx_time);
      if (reads[i].model_expiry > due + EXPIRY_SWEEP)
        nk_report::error(name, $sformatf(
                         "the model expired %s in cycle %0d, after the sweep from %0d",
                         reads[i].sprint(), reads[i].model_expiry, due));
      if (reads[i].answer.tx_time != reads[i].model_expiry + EXPIRY_TO_TX)
        nk_report::error(name, $sformatf(
                         "timeout completion of %s on the pins in cycle %0d, expected %0d (expiry in %0d)",
                         reads[i].sprint(), reads[i].answer.tx_time,
                         reads[i].model_expiry + EXPIRY_TO_TX, reads[i].model_expiry));
      late_by = reads[i].answer.tx_time - due;
      if (worst_index < 0 || late_by > worst) begin
        worst = late_by;
        worst_index = i;
      end
    end
    nk_report::info(name, $sformatf(
                    "%0d reads, %0d bad completions and %0d malformed TLPs in %0d cycles; latest timeout completion %0d cycles after its earliest expiry",
                    reads.size(), sent_match + 1, sent_malformed, flood_end - flood_start, worst));

    // every bad completion counted, by the tracker and by the error block
    env.reg_read(SIDE_H, R_ERR_CNT + 16'(4 * ERR_CPL_UNEXPECTED), unexpected);
    env.reg_read(SIDE_H, R_ERR_CNT + 16'(4 * ERR_CPL_LATE), late);
    env.reg_read(SIDE_H, R_ERR_CNT + 16'(4 * ERR_CPL_MISMATCH), mismatch);
    if (unexpected + late + mismatch != sent_match + 1)
      nk_report::error(name, $sformatf(
                       "%0d unexpected, %0d late and %0d mismatched completions counted, %0d sent",
                       unexpected, late, mismatch, sent_match + 1));
    expect_count(R_NPT_C + N_UNEXP_CNT, unexpected, "UNEXP_CNT toward C");
    expect_count(R_NPT_C + N_LATE_CNT, late, "LATE_CNT toward C");
    expect_count(R_ERR_CNT + 16'(4 * ERR_MALFORMED), sent_malformed, "ERR_CNT of ERR_MALFORMED");
    expect_count(R_ERR_CNT + 16'(4 * ERR_CPL_TIMEOUT), reads.size(), "ERR_CNT of ERR_CPL_TIMEOUT");
    expect_count(R_NPT_C + N_TMO_CNT, reads.size(), "TMO_CNT toward C");

    // the first-error log keeps the lone completion
    env.reg_read(SIDE_H, R_ERR_FIRST_INFO, info);
    if (info != {1'b1, 22'h0, 1'b1, 3'h0, 5'(ERR_CPL_UNEXPECTED)})
      nk_report::error(name, $sformatf(
                       "FIRST_INFO %08h, expected the first unexpected completion from C", info));
  endtask
endclass
