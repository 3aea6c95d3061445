// Padding dword and TD on forwarded headers, completions and requests from both sides

class test_fwd_headers extends nk_x16_test;
  localparam bit [31:0] PAD = 32'hCBC1_F348;

  int unsigned slot;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    setup();
    packed_rx(SIDE_H);
    packed_rx(SIDE_C);

    for (int from = 0; from < 2; from++)
      for (int half = 0; half < int'(env.lanes); half++) begin
        completion(side_e'(from), half, PAD, 0);
        completion(side_e'(from), half, 0, 1);
        completion(side_e'(from), half, PAD, 1);
      end

    for (int from = 0; from < 2; from++)
      for (int half = 0; half < int'(env.lanes); half++) begin
        request(side_e'(from), 0, 0, half, PAD, 0);
        request(side_e'(from), 0, 0, half, 0, 1);
        request(side_e'(from), 1, 0, half, PAD, 0);
        request(side_e'(from), 1, 0, half, 0, 1);
        request(side_e'(from), 0, 2, half, PAD, 1);
        request(side_e'(from), 1, 2, half, PAD, 1);
      end
  endtask

  // next 64-byte block of the test's own, so that no answer is split
  function bit [63:0] next_offset();
    return 64'h2_0000 + 64'(slot++) * 64'h100 + 64'h40;
  endfunction

  function void put(side_e side, nk_tlp tlp, int half);
    if (env.lanes == 1) env.send(side, tlp);
    else if (half == 0) beat_at(side, tlp, null);
    else beat_at(side, null, tlp);
  endfunction

  function void check_dwords(nk_tlp seen, bit [31:0] expected[4], string what);
    bit [31:0] dw[4];
    seen.header_dwords(dw);
    for (int i = 0; i < 4; i++)
      if (dw[i] !== expected[i])
        nk_report::error(name, $sformatf("%s: header dword %0d left as %08h, expected %08h: %s",
                                         what, i, dw[i], expected[i], seen.sprint()));
  endfunction

  // A 16-byte read of side from through its window 0, 3-DW on RX, answered by one CplD
  // that carries the given padding dword and TD. The forwarded completion is worked out by
  // hand: CplD of Length 4, the bridge's own ID on the requester's side, byte count 16, the
  // original requester ID and tag, and TD and the padding dword zero.
  task completion(side_e from, int half, bit [31:0] pad, bit td);
    side_e to = other_side(from);
    nk_tlp read = read_from(from, 0, next_offset(), 4);
    nk_tlp answers[$];
    nk_tlp cpl;
    bit [31:0] expected[4];
    string what = $sformatf("%s read answered by a CplD from %s in the %s half, pad %08h TD %0d",
                            side_name(from), side_name(to), half ? "high" : "low", pad, td);
    env.phase = what;

    held_answer(read, answers, from);
    if (answers.size() != 1) begin
      nk_report::error(name, $sformatf("%s: stimulus: %0d completions instead of one", what,
                                       answers.size()));
      foreach (answers[i]) env.send(to, answers[i]);
      env.wait_idle();
      return;
    end
    cpl = answers[0];
    cpl.pad_dw3 = pad;
    cpl.td = td;
    put(to, cpl, half);
    wait_forwarded(cpl, "the completion");
    on_time(cpl, cpl.rx_time, half, "completion");
    wait_answered(read, what);

    expected[0] = 32'h4A00_0004;
    expected[1] = {env.cfg[from].bdf, CPL_SC, 1'b0, 12'd16};
    expected[2] = {read.req_id, read.tag[7:0], 1'b0, read.addr[6:0]};
    expected[3] = 0;
    check_dwords(cpl.forwarded_as, expected, what);
    env.wait_idle();
  endtask

  // A 2-dword write or read of side from through window 0 (3-DW on both sides) or window 2
  // (3-DW to 4-DW) with the given padding dword and TD. The scoreboard compares the whole
  // header with the model's, and the test checks both rules on its own.
  task request(side_e from, bit is_read, int window, int half, bit [31:0] pad, bit td);
    nk_tlp tlp = is_read ? read_from(from, window, next_offset(), 2) :
        write_to(from, window, next_offset(), 2);
    nk_tlp seen;
    string what = $sformatf("%s %s through window %0d in the %s half, pad %08h TD %0d",
                            side_name(from), is_read ? "MRd" : "MWr", window,
                            half ? "high" : "low", pad, td);
    env.phase = what;
    tlp.pad_dw3 = pad;
    tlp.td = td;
    put(from, tlp, half);
    wait_forwarded(tlp, "the request");
    on_time(tlp, tlp.rx_time, half, "request");
    seen = tlp.forwarded_as;
    if (seen.td) nk_report::error(name, {what, ": forwarded with TD set: ", seen.sprint()});
    if (seen.is_4dw() != (window == 2))
      nk_report::error(name, {what, ": forwarded in the wrong header form: ", seen.sprint()});
    if (!seen.is_4dw() && seen.pad_dw3 != 0)
      nk_report::error(name, $sformatf("%s: forwarded with padding dword %08h: %s", what,
                                       seen.pad_dw3, seen.sprint()));
    if (is_read) wait_answered(tlp, what);
    env.wait_idle();
  endtask
endclass
