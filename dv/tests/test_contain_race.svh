// The completion of the one live read toward the chassis arrives a few cycles before or
// after the host contains the chassis, as the read's whole answer or as the first half of it

class test_contain_race extends nk_test;
  localparam int unsigned LEAD = 30;
  localparam bit [15:0] REQUESTER = 16'h00F4;
  // With one live tag and nothing held back, the retirement is applied in C + 1 = W + 2, so
  // a completion on C RX in W - 4 or earlier is forwarded, one in W - 3 to W - 1 is late and
  // one from W on arrives from a contained side.
  localparam int FORWARDED_UP_TO = -4;
  nk_window_plan plan;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function nk_tlp completion(nk_tag_state state, int tag);
    nk_tlp cpl = new();
    cpl.fmt_type = FT_CPLD;
    cpl.req_id = state.fwd_req_id;
    cpl.tag = 10'(tag);
    cpl.cpl_id = C_COMPLETER;
    cpl.status = CPL_SC;
    cpl.length = 1;
    cpl.byte_count = 12'(state.remaining);
    // the first part of a split read when the read asked for two dwords
    cpl.lower_addr = state.next_lower;
    for (int b = 0; b < 4; b++) cpl.payload.push_back(8'hC0 + 8'(b));
    return cpl;
  endfunction

  // offset: the completion's first beat on C RX, counted from W, the cycle in which the
  // CONTAIN write is applied. With split, the read asks for two dwords and the completion
  // carries the first, so the read ends with a CA for 4 bytes when the part is forwarded
  // and for 8 otherwise.
  task race(int offset, int unsigned round, bit split);
    nk_tlp read;
    nk_tlp cpl;
    nk_tlp contain_write;
    nk_tag_state state;
    bit [31:0] value;
    longint start;
    longint applied;
    int tag;
    bit want_forward = offset <= FORWARDED_UP_TO;

    env.phase = $sformatf("%s at W %s %0d", split ? "first half of a read" : "completion",
                          (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset);
    env.wait_idle();
    read = env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'(round % 64) * 64'h40),
                         split ? 2 : 1, REQUESTER);
    env.completer[SIDE_C].fixed_delays.push_back(-1);
    env.send(SIDE_H, read);
    env.cycles(LEAD);
    if (read.forwarded_as == null) begin
      nk_report::error(name, {"read not forwarded: ", read.sprint()});
      return;
    end
    tag = read.forwarded_as.tag[7:0];
    state = env.model.tags[SIDE_C][tag];
    if (!state.live) begin
      nk_report::error(name, $sformatf("tag %0d of the read is not live in the model", tag));
      return;
    end

    env.reg_read(SIDE_H, R_ERR_CONTAIN, value);
    value[SIDE_C] = 1;
    contain_write = env.make_write(SIDE_H, env.cfg[SIDE_H].reg_bar_base + R_ERR_CONTAIN,
                                   '{value}, env.sw_rid(SIDE_H));
    cpl = completion(state, tag);
    start = env.now() + LEAD;
    applied = start + 7;
    contain_write.not_before = start;
    cpl.not_before = applied + offset;
    env.send(SIDE_H, contain_write);
    env.send(SIDE_C, cpl);
    env.cycles(LEAD + 60);
    if (contain_write.rx_time != start || cpl.rx_time != applied + offset)
      nk_report::error(name, $sformatf(
                       "CONTAIN write at %0d and completion at %0d, chosen %0d and %0d",
                       contain_write.rx_time, cpl.rx_time, start, applied + offset));
    env.wait_idle();
    if (read.answer == null)
      nk_report::error(name, {"read not answered: ", read.sprint()});
    else if (split && (read.answer.status != CPL_CA || read.answer.byte_count != (want_forward ? 4 : 8)))
      nk_report::error(name, $sformatf(
                       "first half at W %0d: the read ended with %s, expected a CA for %0d bytes",
                       offset, read.answer.sprint(), want_forward ? 4 : 8));
    else if (!split && (want_forward && (read.answer.status != CPL_SC || !read.answer.has_data()) ||
                        !want_forward && (read.answer.status != CPL_CA || read.answer.has_data())))
      nk_report::error(name, $sformatf(
                       "completion at W %0d: the read got %s, expected %s",
                       offset, read.answer.sprint(),
                       want_forward ? "the forwarded completion" : "a CA"));
    env.leave_containment(SIDE_H, SIDE_C);
    env.wait_idle();
  endtask

  virtual task run();
    int offsets[] = '{-6, -5, -4, -3, -2, -1, 0, 1};
    plan = new();
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    foreach (offsets[i]) race(offsets[i], i, 0);
    foreach (offsets[i]) race(offsets[i], offsets.size() + i, 1);
  endtask
endclass
