// Unit testbench of the non-posted tracker
module tb #(
    parameter bit X16_EN = 0
);
  import nk_pkg::*;
  import npt_tb_pkg::*;
  import npt_pick_pkg::*;

  localparam int unsigned LANES = X16_EN ? 2 : 1;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RESET_CYCLES = 10;
  localparam logic [15:0] BDF_H = 16'h1a08;
  localparam logic [15:0] BDF_C = 16'h2c10;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  string test_name;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    nk_report::fatal("tb", $sformatf("watchdog after %0d cycles", WATCHDOG_CYCLES));
  end

  // one tracker for each direction; the test drives one of them
  nk_ing_if #(.LANES(LANES)) ing[2] ();
  nk_qwr_if #(.LANES(LANES)) fc[2] ();
  nk_tag_if tag[2] ();
  nk_tmo_if tmo[2] ();
  nk_csr_if #(.LANES(LANES)) csr[2] ();
  cfg_side_t cfg[2];
  cr_rel_t cr_rel[2];
  err_event_t [LANES-1:0] err[2];
  err_event_t tmo_err[2];
  logic [1:0] contained[2];
  logic flush_busy[2];

  always_comb begin
    cfg[0] = '0;
    cfg[0].bdf = BDF_H;
    cfg[0].link_up = 1'b1;
    cfg[1] = '0;
    cfg[1].bdf = BDF_C;
    cfg[1].link_up = 1'b1;
  end

  nk_np_tracker #(
      .REQ_SIDE(SIDE_H),
      .LANES(LANES)
  ) u_npt_c (
      .clk(clk),
      .rst_n(rst_n),
      .cpl_ing(ing[0]),
      .fc(fc[0]),
      .tag(tag[0]),
      .tmo(tmo[0]),
      .csr(csr[0]),
      .cfg_req(cfg[0]),
      .contained(contained[0]),
      .cr_rel(cr_rel[0]),
      .err(err[0]),
      .tmo_err(tmo_err[0]),
      .flush_busy(flush_busy[0])
  );

  nk_np_tracker #(
      .REQ_SIDE(SIDE_C),
      .LANES(LANES)
  ) u_npt_h (
      .clk(clk),
      .rst_n(rst_n),
      .cpl_ing(ing[1]),
      .fc(fc[1]),
      .tag(tag[1]),
      .tmo(tmo[1]),
      .csr(csr[1]),
      .cfg_req(cfg[1]),
      .contained(contained[1]),
      .cr_rel(cr_rel[1]),
      .err(err[1]),
      .tmo_err(tmo_err[1]),
      .flush_busy(flush_busy[1])
  );

  assign fc[0].ready = 1'b1;
  assign fc[1].ready = 1'b1;

  npt_model model;
  npt_env #(LANES) env;
  int unsigned dut;

  // the other tracker idles
  npt_model spare_model;
  npt_env #(LANES) spare;

  initial begin
    contained[0] = 2'b00;
    contained[1] = 2'b00;
  end

  // containment changes with the other inputs, so the model sees it in the same cycle
  always @(negedge clk) begin
    if (env != null) begin
      env.tick(err[dut], tmo_err[dut], cr_rel[dut]);
      contained[dut] = env.contained;
    end
  end

  // helpers
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet();
    while (env.cpl_q.size() > 0 || env.sending.size() > 0 || env.csr_q.size() > 0) @(posedge clk);
    wait_cycles(12);
  endtask

  task automatic wait_taken();
    while (env.np_q.size() > 0) @(posedge clk);
    wait_cycles(4);
  endtask

  function automatic npt_read new_read(int unsigned max_dw);
    npt_read r = new();
    r.max_dw = max_dw;
    if (!r.randomize()) nk_report::fatal("tb", "read randomization failed");
    return r;
  endfunction

  task automatic issue(int unsigned n, int unsigned max_dw = 32);
    repeat (n) env.np_q.push_back(new_read(max_dw));
  endtask

  task automatic set_timeout(int unsigned prescale, int unsigned limit);
    env.reg_write(0, 'h00, prescale);
    env.reg_write(0, 'h04, limit);
    wait_cycles(4);
  endtask

  task automatic read_all_registers();
    for (int unsigned offset = 0; offset < 'h18; offset += 8) begin
      env.reg_read(0, offset);
      env.reg_read(1, offset);
    end
    wait_cycles(10);
  endtask

  // every outstanding read answered, in random order, with random splits
  task automatic complete_all(bit split = 1'b1, int unsigned gap = 0);
    int unsigned tags[$];
    forever begin
      tags.delete();
      foreach (env.outstanding[t]) if (env.outstanding[t]) tags.push_back(t);
      if (tags.size() == 0) break;
      tags.shuffle();
      foreach (tags[i]) begin
        env.send(env.next_cpl(tags[i], split), cycle + gap);
        while (env.cpl_q.size() > 4) @(posedge clk);
      end
      wait_quiet();
    end
  endtask

  // a wrong variant of the next completion of tag t, which must not advance it
  function automatic npt_cpl wrong_cpl(int unsigned t, int unsigned kind);
    npt_cpl c = env.next_cpl(t, 1'b0, 1024, 1'b0);
    case (kind)
      0: c.byte_count = (c.byte_count + 4) % 4096;
      1: c.byte_count = (c.byte_count > 4) ? c.byte_count - 4 : c.byte_count + 8;
      2: c.lower_addr ^= 7'h04;
      3: c.req_id ^= 16'h0100;
      4: c.tag = c.tag | 10'h100;
      5: c.unsup = 1'b1;
      6: begin
        c.hdr_err = 1'b1;
        c.hdr_err_type = ERR_OVERSIZE;
      end
      7: c.payload_dw = c.payload_dw + 1;
      8: c.has_data = 1'b0;
      default: c.tag = c.tag | 10'h200;
    endcase
    return c;
  endfunction

  // tests
  task automatic test_alloc_all();
    set_timeout(100, 0);
    issue(300);
    while (env.takes < TAGS) @(posedge clk);
    wait_cycles(20);
    if (env.model.live_tags() != TAGS) nk_report::error("tb", "not every tag went live");
    if (env.np_q.size() != 300 - TAGS) nk_report::error("tb", "reads did not wait for a tag");
    read_all_registers();
    // free 20 tags one by one, each taken again by a waiting read
    for (int i = 0; i < 20; i++) begin
      int unsigned t = $urandom_range(TAGS - 1);
      while (!env.outstanding[t]) t = (t + 1) % TAGS;
      while (env.outstanding[t]) env.send(env.next_cpl(t, 1'b1));
      wait_quiet();
    end
    complete_all();
    wait_taken();
    complete_all();
    read_all_registers();
    if (env.takes != 300) nk_report::error("tb", $sformatf("%0d takes", env.takes));
  endtask

  task automatic test_split();
    set_timeout(100, 0);
    env.take_percent = 70;
    for (int round = 0; round < 12; round++) begin
      issue(48, 128);
      wait_taken();
      begin
        int unsigned tags[$];
        forever begin
          tags.delete();
          foreach (env.outstanding[t]) if (env.outstanding[t]) tags.push_back(t);
          if (tags.size() == 0) break;
          env.send(env.next_cpl(tags[$urandom_range(tags.size()-1)], 1'b1), cycle + $urandom_range(3
                   ));
          if ($urandom_range(9) == 0) env.send_other($urandom_range(40));
          while (env.cpl_q.size() > 3) @(posedge clk);
        end
      end
      wait_quiet();
    end
    read_all_registers();
  endtask

  task automatic test_bad_fields();
    set_timeout(100, 0);
    issue(40, 64);
    wait_taken();
    for (int pass = 0; pass < 3; pass++) begin
      foreach (env.outstanding[t]) begin
        if (!env.outstanding[t]) continue;
        env.send(wrong_cpl(t, $urandom_range(9)));
        env.send(env.next_cpl(t, 1'b1));
      end
      // tags that were never taken
      env.send(env.next_cpl(0, 1'b0, 1024, 1'b0));
      for (int i = 0; i < 8; i++) begin
        npt_cpl c = new();
        c.tag = 200 + i;
        c.req_id = $urandom;
        c.byte_count = 4 * (i + 1);
        c.payload_dw = i + 1;
        env.send(c);
      end
      wait_quiet();
    end
    complete_all();
    read_all_registers();
    if (env.count_outcome(
            OUT_MISMATCH
        ) == 0 || env.count_outcome(
            OUT_UNEXP
        ) == 0 || env.count_outcome(
            OUT_HDR_ERR
        ) == 0)
      nk_report::error("tb", "a kind of wrong completion was not produced");
  endtask

  task automatic test_short_long();
    set_timeout(100, 0);
    issue(48, 96);
    wait_taken();
    for (int pass = 0; pass < 4; pass++) begin
      foreach (env.outstanding[t]) begin
        npt_cpl c;
        if (!env.outstanding[t]) continue;
        c = env.next_cpl(t, pass[0], 1024, 1'b0);
        c.bad = 1'b1;
        env.send(c);
        if ($urandom_range(1)) env.send(env.next_cpl(t, 1'b1));
      end
      wait_quiet();
    end
    complete_all();
    read_all_registers();
  endtask

  task automatic test_status();
    set_timeout(100, 0);
    issue(64, 64);
    wait_taken();
    foreach (env.outstanding[t]) begin
      npt_cpl c;
      if (!env.outstanding[t]) continue;
      if (t % 3 == 1) env.send(env.next_cpl(t, 1'b1));
      c = env.next_cpl(t, 1'b0, 1024, 1'b0);
      case (t % 4)
        0: begin
          c.status   = CPL_UR;
          c.has_data = 1'b0;
        end
        1: begin
          c.status   = CPL_CA;
          c.has_data = 1'b0;
        end
        2: c.status = CPL_CA;
        default: begin
          c.status = CPL_UR;
          c.has_data = 1'b0;
          c.bad = 1'b1;
        end
      endcase
      env.send(c);
      if (!c.bad) env.consume(c);
    end
    wait_quiet();
    complete_all();
    read_all_registers();
  endtask

  // The forwarded completion header, built from the read and the completion as sent. Only
  // the IDs, the tag, TD and the padding dword differ from the completion's own header.
  function automatic logic [HDR_W-1:0] forwarded_header(npt_read r, npt_cpl c);
    logic [31:0] dw[4];
    logic [15:0] bdf = (dut == 1) ? BDF_C : BDF_H;
    dw[0] = {c.has_data ? 8'h4a : 8'h0a, r.orig_tag[9], r.tc, r.orig_tag[8], r.attr[2], 2'b00,
             1'b0, c.ep, r.attr[1:0], 2'b00, c.has_data ? 10'(c.payload_dw) : 10'd0};
    dw[1] = {bdf, c.status, 1'b0, 12'(c.byte_count)};
    dw[2] = {r.orig_rid, r.orig_tag[7:0], 1'b0, c.lower_addr};
    dw[3] = 32'h0;
    return {dw[3], dw[2], dw[1], dw[0]};
  endfunction

  // Completions that arrive with TD set or a nonzero padding dword. The first is a 16-byte
  // read answered by one CplD of Length 4, which must leave with dword 0 0x4A000004.
  task automatic test_cpl_header();
    npt_read reads[$];
    npt_cpl sent[$];
    logic [HDR_W-1:0] seen[$];
    bit watching = 1'b1;

    set_timeout(100, 0);
    for (int i = 0; i < 24; i++) begin
      npt_read r = new_read(12);
      if (i == 0) begin
        r.length = 10'd4;
        r.first_be = 4'hf;
        r.last_be = 4'hf;
        r.addr = 64'h0000_0000_8000_0100;
        r.is_4dw = 1'b0;
        r.tc = 3'd0;
        r.attr = 3'd0;
        r.orig_tag = 10'h025;
      end
      reads.push_back(r);
      env.np_q.push_back(r);
    end
    wait_taken();

    fork
      while (watching) begin
        @(negedge clk);
        for (int lane = 0; lane < LANES; lane++) begin
          if (env.fc.valid[lane] && env.fc.sop[lane]) seen.push_back(env.fc.data[lane][HDR_W-1:0]);
        end
      end
    join_none

    foreach (reads[i]) begin
      int found = -1;
      npt_cpl c;
      foreach (env.issued[t]) if (env.outstanding[t] && env.issued[t] == reads[i]) found = t;
      if (found < 0) nk_report::fatal("tb", $sformatf("read %0d was not taken", i));
      c = env.next_cpl(found, 1'b0, 1024, 1'b0);
      c.td = (i % 4 != 3);
      c.pad_given = 1'b1;
      c.pad_dw3 = (i == 0) ? 32'hcbc1f348 : ($urandom | 32'h1);
      c.ep = (i % 5 == 2);
      c.start_lane = (i % 2 == 1) ? LANES - 1 : -1;
      if (i % 6 == 5) begin
        c.status = CPL_CA;
        c.has_data = 1'b0;
      end
      env.consume(c);
      env.send(c, cycle + $urandom_range(2));
      sent.push_back(c);
    end
    wait_quiet();
    watching = 1'b0;
    wait_cycles(2);

    if (seen.size() != sent.size()) begin
      nk_report::error("tb", $sformatf("%0d completions forwarded, %0d sent", seen.size(),
                                       sent.size()));
    end else begin
      foreach (sent[i]) begin
        logic [HDR_W-1:0] want = forwarded_header(reads[i], sent[i]);
        if (seen[i] !== want)
          nk_report::error("tb", $sformatf("completion %0d left with header %h, expected %h", i,
                                           seen[i], want));
      end
      if (seen[0][31:0] !== 32'h4a000004 || seen[0][127:96] !== 32'h0)
        nk_report::error("tb", $sformatf("16-byte read answered with dword 0 %h, dword 3 %h",
                                         seen[0][31:0], seen[0][127:96]));
    end
    read_all_registers();
  endtask

  // one-beat completions at full rate to one tag, to adjacent tags, and to tags taken a
  // cycle before, while reads take tags every cycle
  task automatic test_b2b();
    set_timeout(100, 0);
    issue(8, 128);
    wait_taken();
    foreach (env.outstanding[t]) begin
      if (!env.outstanding[t]) continue;
      while (env.outstanding[t]) env.send(env.next_cpl(t, 1'b1, 12));
      wait_quiet();
    end
    issue(16, 128);
    wait_taken();
    begin
      int unsigned tags[$];
      foreach (env.outstanding[t]) if (env.outstanding[t]) tags.push_back(t);
      for (int i = 0; i + 1 < tags.size(); i += 2) begin
        while (env.outstanding[tags[i]] || env.outstanding[tags[i+1]]) begin
          if (env.outstanding[tags[i]]) env.send(env.next_cpl(tags[i], 1'b1, 12));
          if (env.outstanding[tags[i+1]]) env.send(env.next_cpl(tags[i+1], 1'b1, 12));
        end
      end
      wait_quiet();
    end
    // takes every cycle while one-beat updates hold the write port
    for (int round = 0; round < 20; round++) begin
      issue(12, 128);
      @(posedge clk);
      foreach (env.outstanding[t]) begin
        if (env.outstanding[t] && env.cpl_q.size() < 24) begin
          env.send(env.next_cpl(t, 1'b1, 12));
        end
      end
      wait_quiet();
    end
    complete_all();
    // a completion placed d cycles after the take of its tag
    for (int d = -2; d <= 4; d++) begin
      repeat (4) begin
        npt_read r = new_read(8);
        npt_cpl c = new();
        int unsigned at;
        wait_quiet();
        @(posedge clk);
        at = cycle + 2;
        c.cpl_id = $urandom;
        c.req_id = r.xlat_rid;
        c.tag = env.model.offer();
        c.tc = r.tc;
        c.attr = r.attr;
        c.byte_count = r.byte_count();
        c.lower_addr = r.lower_addr();
        c.payload_dw = (r.lower_addr() % 4 + r.byte_count() + 3) / 4;
        env.send(c, at + d);
        while (cycle < at - 1) @(posedge clk);
        env.np_q.push_back(r);
        wait_quiet();
        if (env.outstanding[c.tag]) complete_all();
      end
    end
    read_all_registers();
  endtask

  function automatic npt_read long_read();
    npt_read r = new();
    r.max_dw = 1020;
    if (!r.randomize()) nk_report::fatal("tb", "read randomization failed");
    r.length = 1020;
    r.addr[11:0] = 0;
    r.first_be = 4'hf;
    r.last_be = 4'hf;
    return r;
  endfunction

  // The newest outstanding tag other than skip.
  function automatic int unsigned newest_tag(int skip = -1);
    int unsigned newest = 0;
    int unsigned newest_cycle = 0;
    foreach (env.outstanding[t]) begin
      if (env.outstanding[t] && t != skip && env.issue_cycle[t] >= newest_cycle) begin
        newest = t;
        newest_cycle = env.issue_cycle[t];
      end
    end
    return newest;
  endfunction

  // A tag allocated during a stream of one-beat partial completions to another tag, while its
  // own completions update it, and while it expires.
  task automatic test_wbuf_hold();
    int unsigned stream;
    int unsigned held;
    set_timeout(1, 0);
    // updates of a tag allocated during the stream
    env.np_q.push_back(long_read());
    wait_taken();
    stream = newest_tag();
    for (int i = 0; i < 40; i++) env.send(env.next_cpl(stream, 1'b1, 12));
    wait_cycles(6);
    env.np_q.push_back(long_read());
    wait_taken();
    held = newest_tag(stream);
    for (int i = 0; i < 3; i++) env.send(env.next_cpl(held, 1'b1, 12));
    wait_quiet();
    wait_cycles(8);
    complete_all();
    // Expiry of a tag allocated during the stream. Every tag is live and old, and that read
    // takes tag 0, so it expires first.
    issue(TAGS - 3, 4);
    env.np_q.push_back(long_read());
    env.np_q.push_back(long_read());
    wait_taken();
    stream = newest_tag();
    if (stream == 0) stream = newest_tag(0);
    issue(1, 4);
    wait_taken();
    env.send(env.next_cpl(0, 1'b0));
    wait_quiet();
    for (int i = 0; i < 60; i++) env.send(env.next_cpl(stream, 1'b1, 12));
    wait_cycles(6);
    issue(1, 8);
    wait_taken();
    held = newest_tag(stream);
    env.reg_write(0, 'h04, 1);
    wait_cycles(8);
    if (env.model.expiries.size() == 0 || env.model.expiries[0] != held)
      nk_report::error("tb", "the tag allocated during the stream did not expire first");
    wait_cycles(300);
    read_all_registers();
  endtask

  // One-beat partial completions update a tag's progress in every cycle, in both halves in
  // the x16 build, while reads take tags. No read waits for a tag.
  task automatic test_update_stream();
    int unsigned stream;
    int unsigned takes_before;
    int unsigned no_tag_before;
    set_timeout(100, 0);
    env.np_q.push_back(long_read());
    wait_taken();
    stream = newest_tag();
    for (int i = 0; i < 80 * LANES; i++) env.send(env.next_cpl(stream, 1'b1, 12 / LANES));
    wait_cycles(6);
    takes_before  = env.takes;
    no_tag_before = env.no_tag_cycles;
    issue(40, 8);
    while (env.np_q.size() > 0) @(posedge clk);
    if (env.cpl_q.size() == 0) nk_report::error("tb", "the update stream ended before the takes");
    if (env.takes - takes_before != 40 || env.no_tag_cycles != no_tag_before)
      nk_report::error("tb", $sformatf(
                       "%0d cycles a read found no tag during the update stream",
                       env.no_tag_cycles - no_tag_before
                       ));
    wait_quiet();
    complete_all();
    read_all_registers();
  endtask

  task automatic test_expiry();
    set_timeout(2, 3);
    issue(64, 64);
    wait_taken();
    // some reads get part of their data first
    foreach (env.outstanding[t])
      if (env.outstanding[t] && t % 2 == 0) env.send(env.next_cpl(t, 1'b1));
    wait_cycles(200);
    if (env.model.tmo_count != 64 - env.model.releases)
      nk_report::error("tb", $sformatf("%0d expiries", env.model.tmo_count));
    // backpressure on the timeout port, and unexpected completions meeting expiries
    env.ready_percent = 30;
    issue(64, 64);
    wait_taken();
    for (int i = 0; i < 40; i++) begin
      npt_cpl c = new();
      c.tag = 10'h300;
      c.byte_count = 4;
      c.payload_dw = 1;
      env.send(c);
    end
    wait_cycles(400);
    env.ready_percent = 100;
    wait_cycles(100);
    begin
      int unsigned gaps = 0;
      for (int i = 1; i < env.model.expiry_cycles.size(); i++)
      if (env.model.expiry_cycles[i] == env.model.expiry_cycles[i-1] + 1) gaps++;
      nk_report::info(
          "tb", $sformatf(
          "%0d expiries, %0d in consecutive cycles", env.model.expiry_cycles.size(), gaps));
      if (gaps == 0) nk_report::error("tb", "no expiries in consecutive cycles");
    end
    read_all_registers();
  endtask

  // A completer that sends an unexpected completion in every cycle while 64 tags come due.
  // Error reporting must not hold the expiries back: all of them expire during the flood, one
  // per cycle, and every unexpected completion is reported.
  task automatic test_err_flood();
    localparam int unsigned FLOOD = 600;
    int unsigned flood_start;
    int unsigned flood_end;
    int unsigned during = 0;
    int unsigned runs = 0;
    int unsigned err_before;
    set_timeout(1, 0);
    issue(64, 8);
    wait_taken();
    wait_cycles(20);
    err_before = env.err_seen;
    for (int i = 0; i < FLOOD; i++) begin
      npt_cpl c = new();
      c.tag = 10'h300 | 10'(i % 256);
      c.req_id = 16'($urandom);
      c.byte_count = 4;
      c.payload_dw = 1;
      env.send(c);
    end
    while (env.cpl_q.size() > FLOOD - 40) @(posedge clk);
    flood_start = cycle;
    env.reg_write(0, 'h04, 8);
    while (env.cpl_q.size() > 0) @(posedge clk);
    flood_end = cycle;
    wait_quiet();
    foreach (env.model.expiry_cycles[i]) begin
      if (env.model.expiry_cycles[i] > flood_start && env.model.expiry_cycles[i] < flood_end)
        during++;
      if (i > 0 && env.model.expiry_cycles[i] == env.model.expiry_cycles[i-1] + 1) runs++;
    end
    nk_report::info("tb", $sformatf(
                    "%0d expiries during a flood of %0d cycles, %0d in consecutive cycles, %0d error events",
                    during,
                    flood_end - flood_start,
                    runs,
                    env.err_seen - err_before
                    ));
    if (during != 64) nk_report::error("tb", $sformatf("%0d of 64 expiries during the flood", during));
    if (runs != 63) nk_report::error("tb", "the expiries were not in consecutive cycles");
    if (env.err_seen - err_before != FLOOD)
      nk_report::error("tb", $sformatf("%0d error events for %0d unexpected completions",
                                       env.err_seen - err_before, FLOOD));
    if (env.tmo_err_seen != 64) nk_report::error("tb", "timeout events missing");
    read_all_registers();
  endtask

  // Every tag ages out at once while reads keep taking the tags that come back, so low tags
  // are due again long before the sweep reaches the high ones. The highest tag must still
  // expire, and leave quarantine, within the bound of the round-robin pick.
  task automatic test_fair();
    localparam int unsigned LIMIT = 16;
    int first_high = -1;
    int unsigned repeats = 0;
    int unsigned seen[TAGS];
    set_timeout(1, 0);
    issue(TAGS, 4);
    wait_taken();
    wait_cycles(LIMIT + 8);
    issue(4000, 4);
    env.reg_write(0, 'h04, LIMIT);
    wait_cycles(3 * TAGS);
    foreach (env.model.expiries[i]) begin
      int unsigned t = env.model.expiries[i];
      if (seen[t] > 0) repeats++;
      seen[t]++;
      if (t == TAGS - 1 && first_high < 0) first_high = i;
    end
    nk_report::info("tb", $sformatf(
                    "%0d expiries, %0d of tags already expired once, tag %0d after %0d",
                    env.model.expiries.size(),
                    repeats,
                    TAGS - 1,
                    first_high
                    ));
    if (first_high < 0) nk_report::error("tb", "the highest tag did not expire");
    if (repeats == 0) nk_report::error("tb", "no tag was taken and expired again");
    if (env.model.worst_expiry_wait > TAGS || env.model.worst_release_wait > TAGS)
      nk_report::error("tb", "a tag waited longer than the bound");
    // keep the churn going past a few turns of the pointer
    wait_cycles(6 * TAGS);
    env.np_q.delete();
    wait_cycles(3 * TAGS);
    read_all_registers();
  endtask

  // Three tags expire one tick apart while every tag is live and a read waits. Their
  // completions reach the match stage one cycle before, in, and one cycle after the expiry.
  task automatic test_tmo_boundary();
    localparam int unsigned PERIOD = 64;
    int unsigned expiry[3];
    int unsigned offset[3] = '{-1, 0, 1};
    outcome_e wanted[3] = '{OUT_FWD, OUT_LATE, OUT_LATE};
    set_timeout(PERIOD, 0);
    for (int i = 0; i < 3; i++) begin
      issue(1, 12);
      wait_taken();
      wait_cycles(PERIOD + 6);
    end
    foreach (expiry[i]) if (!env.outstanding[i]) nk_report::fatal("tb", "target tag not taken");
    issue(TAGS - 3 + 1, 12);
    while (env.takes < TAGS) @(posedge clk);
    wait_cycles(8);
    env.reg_write(0, 'h04, env.model.age[0] + 2);
    wait_cycles(4);
    for (int i = 0; i < 3; i++) begin
      expiry[i] = env.model.predict_expiry(i);
      nk_report::info("tb", $sformatf(
                      "tag %0d expires in cycle %0d, its completion is in the match stage in %0d",
                      i,
                      expiry[i],
                      expiry[i] + offset[i]
                      ));
      env.send(env.next_cpl(i, 1'b0), expiry[i] + offset[i] - CPL_TO_STAGE3);
    end
    wait_cycles(expiry[2] + 10 - cycle);
    for (int i = 0; i < 3; i++) begin
      if (env.find_outcome(i, expiry[i] + offset[i]) != int'(wanted[i]))
        nk_report::error("tb", $sformatf(
                         "tag %0d: completion %0d cycles from the expiry is not %s",
                         i,
                         offset[i],
                         wanted[i].name()
                         ));
    end
    if (env.model.expiries.size() != 2 || env.model.expiries[0] != 1 ||
        env.model.expiry_cycles[0] != expiry[1] || env.model.expiries[1] != 2 ||
        env.model.expiry_cycles[1] != expiry[2])
      nk_report::error("tb", "tags 1 and 2 did not expire in the predicted cycles");
    if (env.np_q.size() != 0) nk_report::error("tb", "the waiting read did not take tag 0");
    // let everything else expire and leave quarantine
    wait_cycles(PERIOD * 8);
    read_all_registers();
  endtask

  // One tag expires while the other tags churn. It leaves quarantine one timeout period
  // after its expiry and is taken again.
  task automatic test_quarantine();
    int unsigned expiry;
    int unsigned released;
    int unsigned period = 64;
    int unsigned limit = 3;
    set_timeout(period, 0);
    issue(1, 8);
    wait_taken();
    wait_cycles(70);
    env.reg_write(0, 'h04, limit);
    wait_cycles(2);
    expiry = env.model.predict_expiry(0);
    issue(TAGS, 8);
    while (cycle < expiry + period * (limit + 2) || env.issue_cycle[0] < expiry) begin
      @(posedge clk);
      foreach (env.outstanding[t]) begin
        if (t != 0 && env.outstanding[t] && cycle > env.issue_cycle[t] + 100 &&
            env.cpl_q.size() < 2)
          env.send(env.next_cpl(t, 1'b0));
      end
      if (env.np_q.size() < 2) issue(4, 8);
      if (cycle == expiry + 50) env.send(env.next_cpl(0, 1'b0, 1024, 1'b0));
    end
    if (env.model.expiries.size() == 0 || env.model.expiries[0] != 0 ||
        env.model.expiry_cycles[0] != expiry)
      nk_report::error("tb", "tag 0 did not expire as predicted");
    if (env.count_outcome(OUT_LATE) != 1) nk_report::error("tb", "no late completion");
    if (env.model.unquar_tags.size() == 0 || env.model.unquar_tags[0] != 0) begin
      nk_report::error("tb", "tag 0 did not leave quarantine");
    end else begin
      released = env.model.unquar_cycles[0];
      nk_report::info("tb", $sformatf(
                      "tag 0 expired in %0d, left quarantine in %0d, taken again in %0d",
                      expiry,
                      released,
                      env.issue_cycle[0]
                      ));
      if (released < expiry + (limit - 1) * period + 2 || released > expiry + limit * period + 2)
        nk_report::error("tb", "quarantine did not last one timeout period");
    end
    env.reg_write(0, 'h04, 0);
    env.np_q.delete();
    wait_quiet();
    complete_all(1'b0);
    read_all_registers();
  endtask

  // Containment of the completer's side retires every live tag at once with a timeout
  // request, busy tags after their completion ends, and later completions are late. With the
  // timeout off, the quarantine ends at once.
  task automatic test_containment(bit timeout_off);
    int unsigned live;
    int unsigned tags[$];
    side_e cpl_side;
    cpl_side = side_e'(dut == 0 ? SIDE_C : SIDE_H);
    set_timeout(1000, timeout_off ? 0 : 20);
    issue(80, 64);
    wait_taken();
    foreach (env.outstanding[t])
      if (env.outstanding[t] && t % 3 == 0) env.send(env.next_cpl(t, 1'b1));
    wait_quiet();
    live = env.model.live_tags();
    if (live == 0) nk_report::error("tb", "no tag live before containment");
    // a long completion in flight when containment begins
    foreach (env.outstanding[t]) if (env.outstanding[t]) tags.push_back(t);
    env.send(env.next_cpl(tags[0], 1'b0, 1024, 1'b0));
    wait_cycles(3);
    env.contained[cpl_side] = 1'b1;
    wait_cycles(400);
    if (env.model.live_tags() != 0) nk_report::error("tb", "live tags left after containment");
    if (flush_busy[dut]) nk_report::error("tb", "flush busy with no tag live");
    if (env.model.tmo_count != live - 1 || env.model.expiries.size() != live - 1)
      nk_report::error("tb", $sformatf(
                       "%0d timeout requests and %0d expiries for %0d live tags, one completed",
                       env.model.tmo_count,
                       env.model.expiries.size(),
                       live
                       ));
    if (env.tmo_seen != live - 1)
      nk_report::error("tb", $sformatf("%0d timeout requests seen", env.tmo_seen));
    // completions of retired tags are late, or unexpected once a tag is free
    for (int i = 1; i < 6; i++) env.send(env.next_cpl(tags[i], 1'b0, 1024, 1'b0));
    wait_quiet();
    if (env.count_outcome(OUT_LATE) + env.count_outcome(OUT_UNEXP) != 5)
      nk_report::error("tb", "completions of retired tags were not refused");
    if (!timeout_off && env.count_outcome(OUT_LATE) != 5)
      nk_report::error("tb", "completions in quarantine were not late");
    env.contained[cpl_side] = 1'b0;
    for (int t = 0; t < TAGS; t++) env.outstanding[t] = 1'b0;
    wait_cycles(timeout_off ? 20 : 1000 * 22);
    if (env.model.unquar_tags.size() != live - 1)
      nk_report::error("tb", $sformatf(
                       "%0d of %0d tags left quarantine", env.model.unquar_tags.size(), live - 1));
    issue(40, 16);
    wait_taken();
    complete_all();
    read_all_registers();
  endtask

  // Containment of the requester's side quarantines every live tag without a timeout
  // request, even with the timeout port held off.
  task automatic test_containment_quiet();
    int unsigned live;
    side_e req_side;
    req_side = side_e'(dut == 0 ? SIDE_H : SIDE_C);
    set_timeout(1000, 10);
    issue(50, 32);
    wait_taken();
    live = env.model.live_tags();
    env.ready_percent = 0;
    env.contained[req_side] = 1'b1;
    wait_cycles(300);
    if (env.model.live_tags() != 0) nk_report::error("tb", "live tags left after containment");
    if (env.model.quiet_expiries != live)
      nk_report::error("tb", $sformatf(
                       "%0d quiet expiries for %0d tags", env.model.quiet_expiries, live));
    if (env.model.tmo_count != 0 || env.tmo_seen != 0)
      nk_report::error("tb", "a tag of a contained requester was answered");
    if (flush_busy[dut]) nk_report::error("tb", "flush busy with no tag live");
    // both sides contained: still quiet
    env.contained = 2'b11;
    issue(10, 16);
    wait_taken();
    wait_cycles(100);
    if (env.model.tmo_count != 0)
      nk_report::error("tb", "answered while both sides were contained");
    env.contained = 2'b00;
    env.ready_percent = 100;
    for (int t = 0; t < TAGS; t++) env.outstanding[t] = 1'b0;
    issue(20, 16);
    wait_taken();
    complete_all();
    read_all_registers();
  endtask

  task automatic test_random(int unsigned completions);
    int unsigned sent = 0;
    set_timeout($urandom_range(1, 6), $urandom_range(12, 40));
    env.take_percent  = $urandom_range(50, 100);
    env.ready_percent = $urandom_range(40, 100);
    while (sent < completions) begin
      int unsigned tags[$];
      @(posedge clk);
      if (env.np_q.size() < 4) issue($urandom_range(1, 4), $urandom_range(4, 128));
      foreach (env.outstanding[t])
      if (env.outstanding[t] && cycle > env.issue_cycle[t] + 20) tags.push_back(t);
      if (tags.size() > 0 && env.cpl_q.size() < 3 && $urandom_range(3) != 0) begin
        int unsigned t = tags[$urandom_range(tags.size()-1)];
        int unsigned pick = $urandom_range(19);
        if (pick == 0) env.send(wrong_cpl(t, $urandom_range(9)));
        else if (pick == 1) begin
          npt_cpl c = env.next_cpl(t, 1'b1, 1024, 1'b0);
          c.bad = 1'b1;
          env.send(c);
        end else if (pick == 2) begin
          npt_cpl c = env.next_cpl(t, 1'b0, 1024, 1'b0);
          c.status   = CPL_CA;
          c.has_data = 1'b0;
          env.send(c);
          env.consume(c);
        end else begin
          env.send(env.next_cpl(t, 1'b1, ($urandom_range(3) == 0) ? 12 : 1024));
        end
        sent++;
      end
      if ($urandom_range(49) == 0) env.send_other($urandom_range(64));
      if ($urandom_range(99) == 0) env.reg_read($urandom_range(1), 8 * $urandom_range(2));
      if ($urandom_range(999) == 0)
        env.reg_write($urandom_range(1), 'h0c + 4 * $urandom_range(2), 0);
      if ($urandom_range(1999) == 0) env.reg_write(0, 'h04, $urandom_range(12, 40));
    end
    wait_quiet();
    env.reg_write(0, 'h04, 4);
    wait_cycles(2000);
    read_all_registers();
    nk_report::info("tb", $sformatf(
                    "%0d forwarded, %0d late, %0d unexpected, %0d mismatched, %0d expiries",
                    env.count_outcome(
                        OUT_FWD
                    ),
                    env.count_outcome(
                        OUT_LATE
                    ),
                    env.count_outcome(
                        OUT_UNEXP
                    ),
                    env.count_outcome(
                        OUT_MISMATCH
                    ),
                    env.model.tmo_count
                    ));
  endtask

  task automatic test_regs();
    // widths, strobes and both channels in one cycle
    env.reg_write(0, 'h00, 32'hffff_ffff);
    env.reg_write(1, 'h04, 32'h1234_5678, 4'b0001);
    read_all_registers();
    env.reg_write(0, 'h00, 32'h0000_0a0b, 4'b0001);
    read_all_registers();
    begin
      csr_in_t c = '0;
      int unsigned base = (env.model.req_side == SIDE_C) ? 'h0c00 : 'h0d00;
      // host and chassis channels, lane 0 of each
      c.req[0] = 1'b1;
      c.req[LANES] = 1'b1;
      c.write[0] = 1'b1;
      c.write[LANES] = 1'b1;
      c.addr[0] = CSR_QW_ADDR_W'(base >> 3);
      c.addr[LANES] = CSR_QW_ADDR_W'(base >> 3);
      c.strb[0] = 8'hff;
      c.strb[LANES] = 8'h13;
      c.wdata[0] = 64'h0000_0011_0000_0100;
      c.wdata[LANES] = 64'h0000_0022_0000_0200;
      env.csr_q.push_back(c);
      // the other block's address and a read beside a write
      c = '0;
      c.req[0] = 1'b1;
      c.req[LANES] = 1'b1;
      c.write[0] = 1'b1;
      c.addr[0] = CSR_QW_ADDR_W'((base ^ 'h0100) >> 3);
      c.addr[LANES] = CSR_QW_ADDR_W'(base >> 3);
      c.strb = '1;
      c.wdata[0] = '1;
      env.csr_q.push_back(c);
      c = '0;
      c.req[0] = 1'b1;
      c.addr[0] = CSR_QW_ADDR_W'((base ^ 'h0100) >> 3);
      env.csr_q.push_back(c);
    end
    read_all_registers();
    // counters count, and a write clears them
    set_timeout(1, 2);
    issue(8, 8);
    wait_taken();
    for (int i = 0; i < 4; i++) env.send(wrong_cpl(0, 3));
    wait_cycles(100);
    read_all_registers();
    env.reg_write(1, 'h0c, 0);
    env.reg_write(0, 'h10, 0, 4'b0010);
    env.reg_write(1, 'h14, 5);
    read_all_registers();
    env.reg_write(0, 'h08, 5);
    read_all_registers();
  endtask

  // 512-byte reads answered by one completion each, 800 cycles after the read leaves. Reads
  // leave every eight cycles, faster than nine-beat completions can return, so the
  // completion stream is the limit and the reads in flight grow past 93. In the x16 build a
  // completion takes 4.5 beats, and reads leave four and five cycles apart in turn, so
  // they come as fast as completions return and about 178 are in flight.
  task automatic test_throughput();
    localparam int unsigned WINDOW_START = 3000;
    localparam int unsigned WINDOW_END = 9000;
    localparam real TARGET = (LANES == 1) ? 53.2 : 106.4;
    localparam int unsigned IN_FLIGHT = (LANES == 1) ? 93 : 166;
    int unsigned start_bytes = 0;
    int unsigned start_no_tag = 0;
    int unsigned max_live = 0;
    real bytes_per_cycle;
    set_timeout(53300, 100);
    env.take_gap = 8 / LANES;
    for (int i = 0; i < 1200 * LANES; i++) begin
      npt_read r = new();
      if (!r.randomize()) nk_report::fatal("tb", "read randomization failed");
      r.length = 128;
      r.first_be = 4'hf;
      r.last_be = 4'hf;
      r.addr[8:0] = 0;
      env.np_q.push_back(r);
    end
    while (cycle < WINDOW_END) begin
      @(posedge clk);
      if (LANES > 1) env.take_gap = 4 + env.takes % 2;
      foreach (env.outstanding[t]) begin
        if (env.outstanding[t] && cycle == env.issue_cycle[t] + 800)
          env.send(env.next_cpl(t, 1'b0));
      end
      if (cycle == WINDOW_START) begin
        start_bytes  = env.fc_payload_bytes;
        start_no_tag = env.no_tag_cycles;
      end
      if (cycle > WINDOW_START && env.model.live_tags() > max_live)
        max_live = env.model.live_tags();
    end
    bytes_per_cycle = real'(env.fc_payload_bytes - start_bytes) / real'(WINDOW_END - WINDOW_START);
    nk_report::info("tb", $sformatf(
                    "read data %0.1f bytes a cycle, up to %0d reads in flight, %0d cycles a read found no tag",
                    bytes_per_cycle,
                    max_live,
                    env.no_tag_cycles - start_no_tag
                    ));
    if (max_live < IN_FLIGHT)
      nk_report::error("tb", $sformatf("fewer than %0d reads in flight", IN_FLIGHT));
    if (env.no_tag_cycles != start_no_tag) nk_report::error("tb", "a read waited for a tag");
    $display("TARGET npt_read_bytes_per_cycle %0.1f %0.1f %s", bytes_per_cycle, TARGET,
             (bytes_per_cycle >= TARGET) ? "PASS" : "MISS");
    env.np_q.delete();
    while (env.outstanding_count() > 0) begin
      @(posedge clk);
      foreach (env.outstanding[t]) begin
        if (env.outstanding[t] && cycle >= env.issue_cycle[t] + 800 && env.cpl_q.size() < 2)
          env.send(env.next_cpl(t, 1'b0));
      end
    end
  endtask

  task automatic test_latency();
    set_timeout(100, 0);
    issue(32, 64);
    wait_taken();
    complete_all();
    nk_report::info("tb", $sformatf(
                    "fc latency from cpl_ing %0d to %0d cycles", env.latency_min, env.latency_max));
    $display("TARGET npt_fc_latency_cycles %0d 5 %s", env.latency_max,
             (env.latency_min == 5 && env.latency_max == 5) ? "PASS" : "MISS");
  endtask

  // pick tests: reads with unique original IDs, so every timeout event names its tag
  int unsigned serial;
  int unsigned start_cycle;

  task automatic issue_unique(int unsigned n, int unsigned max_dw, int unsigned min_dw = 1);
    repeat (n) begin
      npt_read r = new_read(max_dw);
      while (r.dwords() < min_dw) r = new_read(max_dw);
      r.orig_rid = 16'h8000 | 16'(serial >> PCIE_TAG_W);
      r.orig_tag = PCIE_TAG_W'(serial);
      serial++;
      env.np_q.push_back(r);
    end
  endtask

  // next tick of the prescaler, from the model's count
  function automatic longint next_tick();
    int unsigned period = (env.model.prescale == 0) ? 1 : env.model.prescale;
    return longint'(env.model.cycle) + period - 1 - env.model.prescale_count;
  endfunction

  function automatic int tag_of(logic [15:0] rid, logic [PCIE_TAG_W-1:0] orig_tag);
    for (int i = env.take_log.size() - 1; i >= 0; i--)
    if (env.take_log[i].orig_rid == rid && env.take_log[i].orig_tag == orig_tag)
      return env.take_log[i].tag;
    return -1;
  endfunction

  // match stage cycle of the forwarded completion to tag after cycle from
  function automatic longint match_cycle(int unsigned tag, longint from);
    foreach (env.model.outcomes[i])
    if (env.model.outcomes[i].tag == tag && env.model.outcomes[i].outcome == OUT_FWD &&
        env.model.outcomes[i].cycle > from)
      return env.model.outcomes[i].cycle;
    nk_report::fatal("tb", $sformatf("no completion of tag %0d after cycle %0d", tag, from));
    return 0;
  endfunction

  // Every take since the reset is a life of its tag. ended gives, by take index, the reads
  // that a completion ends.
  function automatic void add_takes(nk_pick_ref pick, bit ended[int unsigned]);
    foreach (env.take_log[i]) begin
      longint at = env.take_log[i].cycle;
      if (at < start_cycle) continue;
      if (ended.exists(i)) pick.add_take(env.take_log[i].tag, at,
                                         match_cycle(env.take_log[i].tag, at) + 1);
      else pick.add_take(env.take_log[i].tag, at);
    end
    foreach (env.ready_low[c]) pick.ready_low[c] = 1'b1;
  endfunction

  // expiries from the timeout events, which leave two cycles after the expiry
  function automatic void seen_expiries(ref nk_pick_event_t seen[$], input longint from,
                                        input longint stop);
    seen.delete();
    foreach (env.tmo_err_log[i]) begin
      logic [HDR_W-1:0] h = env.tmo_err_log[i].hdr;
      longint at = longint'(env.tmo_err_log[i].cycle) - 2;
      if (at >= from && at < stop)
        seen.push_back('{cycle: at, tag: tag_of(h[95:80], {h[23], h[19], h[79:72]})});
    end
  endfunction

  // Releases from the takes of waiting reads. With no tag free and a read waiting, a tag
  // released in cycle x is taken in x + 1.
  function automatic void seen_takes(ref nk_pick_event_t seen[$], input longint from,
                                     input longint stop);
    seen.delete();
    foreach (env.take_log[i]) begin
      longint at = longint'(env.take_log[i].cycle) - 1;
      if (at >= from && at < stop) seen.push_back('{cycle: at, tag: env.take_log[i].tag});
    end
  endfunction

  function automatic void compare_picks(string what, nk_pick_event_t want[$], nk_pick_event_t seen[$],
                                        longint from, longint stop);
    nk_pick_event_t window[$];
    int unsigned differ = 0;
    int unsigned n;
    nk_pick_event_t shown[$];
    foreach (want[i]) if (want[i].cycle >= from && want[i].cycle < stop) window.push_back(want[i]);
    foreach (seen[i]) if (seen[i].cycle >= from && seen[i].cycle < stop) shown.push_back(seen[i]);
    seen = shown;
    n = (window.size() > seen.size()) ? window.size() : seen.size();
    for (int unsigned i = 0; i < n; i++) begin
      if (i < window.size() && i < seen.size() && window[i].cycle == seen[i].cycle &&
          window[i].tag == seen[i].tag)
        continue;
      if (differ < 6)
        nk_report::error("tb", $sformatf(
                         "%s %0d: predicted %s, seen %s",
                         what,
                         i,
                         (i < window.size()) ? $sformatf(
                             "tag %0d in cycle %0d", window[i].tag, window[i].cycle) : "none",
                         (i < seen.size()) ? $sformatf(
                             "tag %0d in cycle %0d", seen[i].tag, seen[i].cycle) : "none"
                         ));
      differ++;
    end
    nk_report::info("tb", $sformatf(
                    "%s in cycles %0d to %0d: %0d predicted, %0d seen, %0d differ",
                    what,
                    from,
                    stop - 1,
                    window.size(),
                    seen.size(),
                    differ
                    ));
    if (window.size() == 0) nk_report::error("tb", {what, ": none predicted"});
  endfunction

  function automatic void check_reference(nk_pick_ref pick);
    foreach (pick.problems[i]) nk_report::error("tb", {"pick reference: ", pick.problems[i]});
  endfunction

  // reset in the middle of a test, as at the start
  task automatic reset_again();
    @(negedge clk);
    env.active = 1'b0;
    rst_n = 1'b0;
    env.idle();
    env.np_q.delete();
    env.cpl_q.delete();
    env.sending.delete();
    env.csr_q.delete();
    env.ready_low.delete();
    env.contained = 2'b00;
    for (int t = 0; t < TAGS; t++) env.outstanding[t] = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    env.start(cycle);
    start_cycle = cycle;
    @(posedge clk);
  endtask

  // 256 reads after a reset, tags taken in order 0 to 255 before the first tick
  task automatic take_all_before_tick(longint tick, int unsigned max_dw[TAGS]);
    int unsigned first = env.take_log.size();
    for (int unsigned k = 0; k < TAGS; k++) issue_unique(1, max_dw[k]);
    while (env.take_log.size() < first + TAGS) @(posedge clk);
    for (int unsigned k = 0; k < TAGS; k++)
    if (env.take_log[first+k].tag != k) nk_report::fatal("tb", "tags not taken in order");
    if (env.take_log[first+TAGS-1].cycle + 4 >= tick)
      nk_report::fatal("tb", "the takes ran into the tick");
  endtask

  // After a reset, 192 scattered tags (0 and 255 among them) come due on one tick and the 64
  // tags 1, 5, 9, ... one tick later, because they finish their first read before the first
  // tick and take a new one after it. Timeout backpressure holds the first sweep past the
  // second tick, so late tags just ahead of the pointer go next and those behind it wait for
  // the wrap. A completion makes one candidate busy in its own cycle, and the releases of the
  // first expiries interleave with the last expiries. Every expiry and release is compared
  // by cycle and tag with the pick reference.
  task automatic test_pick_order();
    localparam longint PERIOD = 400;
    nk_pick_ref pick;
    longint tick0;
    longint stop;
    longint limit_cycle;
    longint busy_cycle = -1;
    int unsigned busy_tag;
    int unsigned max_dw[TAGS];
    bit ended[int unsigned];
    nk_pick_event_t seen[$];
    npt_cpl busy_cpl;

    while (!env.model.avail()) @(posedge clk);
    set_timeout(PERIOD, 1);
    limit_cycle = env.cycle;
    tick0 = next_tick();
    for (int unsigned k = 0; k < TAGS; k++) max_dw[k] = (k % 4 == 1) ? 8 : 64;
    take_all_before_tick(tick0, max_dw);
    for (int unsigned t = 1; t < TAGS; t += 4) begin
      ended[t] = 1'b1;
      env.send(env.next_cpl(t, 1'b0));
    end
    wait_quiet();
    if (env.cycle + 2 >= tick0) nk_report::fatal("tb", "completions ran into the first tick");
    while (env.cycle <= tick0) @(posedge clk);
    issue_unique(64 + 200, 8);
    for (longint c = tick0 + 40; c < tick0 + 340; c++) env.ready_low[c] = 1'b1;
    for (longint c = tick0 + 430; c < tick0 + 445; c++) env.ready_low[c] = 1'b1;
    wait_cycles(80);
    if (env.np_q.size() != 200) nk_report::fatal("tb", "late tags not taken again");

    // a three-beat completion, nullified, whose header is in the match stage in the cycle
    // before its tag's expiry
    stop = tick0 + 2 * PERIOD;
    pick = new(start_cycle);
    pick.set_ticks(tick0, PERIOD);
    pick.set_limit(limit_cycle, 1);
    add_takes(pick, ended);
    pick.run(stop);
    foreach (pick.expiries[i]) begin
      nk_pick_event_t e = pick.expiries[i];
      if (busy_cycle < 0 && e.cycle >= tick0 + 350 && e.tag % 4 != 1 &&
          env.issued[e.tag].dwords() > 40) begin
        busy_cycle = e.cycle;
        busy_tag = e.tag;
      end
    end
    if (busy_cycle < 0) nk_report::fatal("tb", "no candidate for the busy completion");
    busy_cpl = env.next_cpl(busy_tag, 1'b0, 1024, 1'b0);
    busy_cpl.bad = 1'b1;
    env.send(busy_cpl, busy_cycle - 1 - CPL_TO_STAGE3);
    pick.add_busy(busy_tag, busy_cycle, busy_cycle + busy_cpl.beats() - 2);

    while (env.cycle < stop + 4) @(posedge clk);
    pick = new(start_cycle);
    pick.set_ticks(tick0, PERIOD);
    pick.set_limit(limit_cycle, 1);
    add_takes(pick, ended);
    pick.add_busy(busy_tag, busy_cycle, busy_cycle + busy_cpl.beats() - 2);
    pick.run(stop);
    check_reference(pick);

    // the aims of the stimulus, in the predicted picks
    begin
      longint second = tick0 + PERIOD + 2;
      int unsigned pointer = 0;
      bit ahead = 1'b0;
      bit behind = 1'b0;
      bit together = 1'b0;
      int busy_again;
      foreach (pick.expiries[i]) if (pick.expiries[i].cycle < second) pointer = pick.expiries[i].tag;
      foreach (pick.expiries[i]) begin
        nk_pick_event_t late = pick.expiries[i];
        if (late.tag % 4 != 1 || late.cycle < second) continue;
        foreach (pick.expiries[j]) begin
          nk_pick_event_t early = pick.expiries[j];
          if (early.tag % 4 == 1 || early.cycle < second) continue;
          if (late.tag > pointer && early.tag > late.tag && late.cycle < early.cycle) ahead = 1'b1;
          if (late.tag < pointer && early.tag > pointer && late.cycle > early.cycle) behind = 1'b1;
        end
      end
      foreach (pick.expiries[i])
      foreach (pick.releases[j]) if (pick.expiries[i].cycle == pick.releases[j].cycle) together = 1'b1;
      busy_again = pick.find(pick.expiries, busy_tag, busy_cycle);
      nk_report::info("tb", $sformatf(
                      "pointer at %0d when the late tags come due, %0d holds, tag %0d busy in %0d expires in %0d",
                      pointer,
                      pick.holds,
                      busy_tag,
                      busy_cycle,
                      (busy_again < 0) ? -1 : pick.expiries[busy_again].cycle
                      ));
      if (!ahead || !behind || !together || pick.holds < 100 || busy_again < 0)
        nk_report::error("tb", $sformatf(
                         "stimulus missed its aim: ahead %b behind %b together %b holds %0d",
                         ahead,
                         behind,
                         together,
                         pick.holds
                         ));
      if (pick.expiries.size() == 0 || pick.expiries[0].tag != 0 ||
          pick.expiries[0].cycle != tick0 + 3)
        nk_report::error("tb", "the reference does not start with tag 0 three cycles after the tick");
    end

    seen_expiries(seen, start_cycle, stop);
    compare_picks("expiries", pick.expiries, seen, start_cycle, stop);
    seen_takes(seen, tick0 + 100, stop);
    compare_picks("releases", pick.releases, seen, tick0 + 100, stop);

    env.np_q.delete();
    env.ready_low.delete();
    wait_cycles(3 * PERIOD + 300);
    read_all_registers();
  endtask

  // A reset in the middle of a sweep. Afterwards the search starts at tag 0 again, so six
  // scattered tags due together expire in tag order, and leave quarantine in tag order.
  task automatic test_pick_reset();
    localparam longint PERIOD = 800;
    int unsigned kept[6] = '{0, 77, 131, 140, 200, 255};
    int unsigned max_dw[TAGS];
    nk_pick_ref pick;
    longint tick0;
    longint stop;
    longint limit_cycle;
    bit ended[int unsigned];
    nk_pick_event_t seen[$];
    nk_pick_event_t model_releases[$];
    int unsigned expired_before;

    foreach (max_dw[k]) max_dw[k] = 8;
    while (!env.model.avail()) @(posedge clk);
    set_timeout(PERIOD, 1);
    tick0 = next_tick();
    take_all_before_tick(tick0, max_dw);
    while (env.cycle < tick0 + 130) @(posedge clk);
    expired_before = env.model.expiries.size();
    nk_report::info("tb", $sformatf("reset after %0d expiries, the last of tag %0d", expired_before,
                                    env.model.expiries[expired_before-1]));
    if (env.model.expiries[expired_before-1] < 100) nk_report::fatal("tb", "the sweep is not far enough");
    reset_again();

    while (!env.model.avail()) @(posedge clk);
    set_timeout(PERIOD, 1);
    limit_cycle = env.cycle;
    tick0 = next_tick();
    take_all_before_tick(tick0, max_dw);
    begin
      int unsigned first = env.take_log.size() - TAGS;
      for (int unsigned t = 0; t < TAGS; t++) begin
        if (t inside {kept}) continue;
        ended[first+t] = 1'b1;
        env.send(env.next_cpl(t, 1'b0));
      end
    end
    wait_quiet();
    if (env.cycle + 2 >= tick0) nk_report::fatal("tb", "completions ran into the first tick");
    stop = tick0 + PERIOD + 20;
    while (env.cycle < stop + 4) @(posedge clk);

    pick = new(start_cycle);
    pick.set_ticks(tick0, PERIOD);
    pick.set_limit(limit_cycle, 1);
    add_takes(pick, ended);
    pick.run(stop);
    check_reference(pick);
    foreach (kept[i])
    if (pick.expiries.size() != 6 || pick.expiries[i].tag != kept[i] ||
        pick.expiries[i].cycle != tick0 + 3 + i || pick.releases.size() != 6 ||
        pick.releases[i].tag != kept[i] || pick.releases[i].cycle != tick0 + PERIOD + 3 + i)
      nk_report::error("tb", $sformatf("the reference does not give tag %0d its turn", kept[i]));
    seen_expiries(seen, start_cycle, stop);
    compare_picks("expiries", pick.expiries, seen, start_cycle, stop);
    foreach (env.model.unquar_tags[i])
    if (env.model.unquar_cycles[i] >= start_cycle)
      model_releases.push_back('{cycle: env.model.unquar_cycles[i], tag: env.model.unquar_tags[i]});
    compare_picks("releases in the unit model", pick.releases, model_releases, start_cycle, stop);
    // drain the free list, so the release order is compared at the tag offers
    issue_unique(TAGS, 8);
    wait_taken();
    env.reg_write(0, 'h04, 0);
    wait_cycles(10);
    complete_all(1'b0);
    read_all_registers();
  endtask

  // Containment of the completer's side with every tag live and the pointers left at tag
  // 101 by three earlier expiries and releases. All 256 tags expire from the cycle after the
  // containment, in the order 102 to 255, 0 to 101, and with the timeout off each is
  // released two cycles after its expiry and taken again by a waiting read, so it expires a
  // second time in the next sweep. A nullified completion makes one candidate busy in its
  // own cycle, so it waits for the wrap.
  task automatic test_pick_contain();
    localparam longint PERIOD = 800;
    int unsigned max_dw[TAGS];
    nk_pick_ref pick;
    longint tick0;
    longint stop;
    longint limit_cycle;
    longint off_cycle;
    longint contain_cycle;
    longint busy_cycle = -1;
    longint last_take;
    int unsigned busy_tag;
    bit ended[int unsigned];
    nk_pick_event_t seen[$];
    npt_cpl busy_cpl;
    side_e cpl_side;

    cpl_side = side_e'(dut == 0 ? SIDE_C : SIDE_H);
    foreach (max_dw[k]) max_dw[k] = 8;
    while (!env.model.avail()) @(posedge clk);
    set_timeout(PERIOD, 1);
    limit_cycle = env.cycle;
    tick0 = next_tick();
    take_all_before_tick(tick0, max_dw);
    for (int unsigned t = 0; t < TAGS; t++) begin
      if (t inside {10, 100, 101}) continue;
      ended[t] = 1'b1;
      env.send(env.next_cpl(t, 1'b0));
    end
    wait_quiet();
    if (env.cycle + 2 >= tick0) nk_report::fatal("tb", "completions ran into the first tick");
    while (env.cycle < tick0 + PERIOD + 20) @(posedge clk);
    env.reg_write(0, 'h04, 0);
    wait_cycles(6);
    off_cycle = env.cycle;
    issue_unique(TAGS, 64, 40);
    while (env.np_q.size() > 0) @(posedge clk);
    wait_cycles(10);
    contain_cycle = env.cycle + 60;

    pick = new(start_cycle);
    pick.set_ticks(tick0, PERIOD);
    pick.set_limit(limit_cycle, 1);
    pick.set_limit(off_cycle, 0);
    pick.add_containment(contain_cycle);
    add_takes(pick, ended);
    pick.run(contain_cycle + 200);
    foreach (pick.expiries[i])
    if (busy_cycle < 0 && pick.expiries[i].cycle > contain_cycle + 40) begin
      busy_cycle = pick.expiries[i].cycle;
      busy_tag = pick.expiries[i].tag;
    end
    busy_cpl = env.next_cpl(busy_tag, 1'b0, 1024, 1'b0);
    busy_cpl.bad = 1'b1;
    if (busy_cpl.beats() < 3) nk_report::fatal("tb", "busy completion too short");
    env.send(busy_cpl, busy_cycle - 1 - CPL_TO_STAGE3);

    while (env.cycle < contain_cycle) @(posedge clk);
    env.contained[cpl_side] = 1'b1;
    issue_unique(TAGS, 8);
    stop = contain_cycle + 560;
    while (env.cycle < stop + 4) @(posedge clk);
    last_take = env.take_log[env.take_log.size()-1].cycle;

    pick = new(start_cycle);
    pick.set_ticks(tick0, PERIOD);
    pick.set_limit(limit_cycle, 1);
    pick.set_limit(off_cycle, 0);
    pick.add_containment(contain_cycle);
    add_takes(pick, ended);
    pick.add_busy(busy_tag, busy_cycle, busy_cycle + busy_cpl.beats() - 2);
    pick.run(stop);
    check_reference(pick);

    // the first sweep from tag 102, and each release two cycles after its expiry
    begin
      int unsigned want[$];
      int unsigned got[$];
      bit same;
      for (int unsigned k = 0; k < TAGS; k++)
      if ((102 + k) % TAGS != busy_tag) want.push_back((102 + k) % TAGS);
      foreach (pick.expiries[i]) begin
        nk_pick_event_t e = pick.expiries[i];
        int r = pick.find(pick.releases, e.tag, e.cycle);
        if (e.cycle <= contain_cycle) continue;
        if (got.size() < TAGS - 1) got.push_back(e.tag);
        if (e.cycle + 2 < stop && (r < 0 || pick.releases[r].cycle != e.cycle + 2))
          nk_report::error("tb", $sformatf(
                           "reference: tag %0d expired in %0d is not released two cycles later",
                           e.tag,
                           e.cycle
                           ));
      end
      same = got.size() == want.size();
      foreach (want[i]) if (same && got[i] != want[i]) same = 1'b0;
      if (!same) nk_report::error("tb", "the reference's first sweep is not 102 to 255, 0 to 101");
      if (pick.expiries.size() < 3 + TAGS || pick.expiries[3].tag != 102 ||
          pick.expiries[3].cycle != contain_cycle + 1)
        nk_report::error("tb", "the reference does not start the sweep at tag 102");
      if (pick.find(pick.expiries, busy_tag, busy_cycle) < 0)
        nk_report::error("tb", "the busy tag does not expire after its completion");
    end

    seen_expiries(seen, start_cycle, stop);
    compare_picks("expiries", pick.expiries, seen, start_cycle, stop);
    seen_takes(seen, contain_cycle, last_take);
    compare_picks("releases", pick.releases, seen, contain_cycle, last_take);

    env.contained[cpl_side] = 1'b0;
    for (int t = 0; t < TAGS; t++) env.outstanding[t] = 1'b0;
    wait_cycles(300);
    read_all_registers();
  endtask

  // Random reads, one-beat completions, nullified completions of three beats or more,
  // timeout backpressure in bursts, one containment of the completer's side and TMO_LIMIT
  // rewrites, with a timeout of a few dozen cycles. Every expiry is compared by cycle and tag with the pick
  // reference, and every release with the unit model's record, whose order the tag offers
  // show.
  task automatic test_pick_random(int unsigned cycles);
    nk_pick_ref pick;
    longint limit_cycle;
    longint tick0;
    longint stop;
    longint contain_from;
    longint contain_to;
    int unsigned prescale;
    int unsigned limit;
    int unsigned first_outcome;
    int unsigned busy_count = 0;
    int unsigned ended_count = 0;
    longint limit_cycles[$];
    int unsigned limit_values[$];
    bit sent_release[$];
    int unsigned sent_beats[$];
    nk_pick_event_t seen[$];
    nk_pick_event_t model_releases[$];
    side_e cpl_side;

    cpl_side = side_e'(dut == 0 ? SIDE_C : SIDE_H);
    prescale = $urandom_range(2, 6);
    limit = $urandom_range(3, 12);
    while (!env.model.avail()) @(posedge clk);
    set_timeout(prescale, limit);
    limit_cycle = env.cycle;
    tick0 = next_tick();
    first_outcome = env.model.outcomes.size();
    env.take_percent = $urandom_range(40, 100);
    stop = env.cycle + cycles;
    contain_from = env.cycle + cycles / 2;
    contain_to = contain_from + $urandom_range(100, 400);
    for (longint c = env.cycle; c < stop; c++) begin
      if ($urandom_range(99) < 2) begin
        int unsigned length = $urandom_range(1, 30);
        for (int unsigned k = 0; k < length; k++) env.ready_low[c+k] = 1'b1;
      end
    end
    nk_report::info("tb", $sformatf(
                    "prescale %0d, limit %0d, takes %0d%%, contained in cycles %0d to %0d",
                    prescale,
                    limit,
                    env.take_percent,
                    contain_from,
                    contain_to - 1
                    ));

    while (env.cycle < stop) begin
      int unsigned tags[$];
      @(posedge clk);
      if (env.cycle == contain_from) env.contained[cpl_side] = 1'b1;
      if (env.cycle == contain_to) env.contained[cpl_side] = 1'b0;
      // TMO_LIMIT rewritten now and then, to zero at times; a write applied in cycle w
      // counts from w + 1
      if (env.csr_q.size() == 0 && $urandom_range(999) < 3) begin
        int unsigned value = ($urandom_range(99) < 15) ? 0 : $urandom_range(2, 12);
        env.reg_write(0, 'h04, value);
        limit_cycles.push_back(env.cycle + 1);
        limit_values.push_back(value);
      end
      if (env.np_q.size() < 3) issue_unique($urandom_range(1, 3), $urandom_range(1) ? 8 : 64);
      if (env.cpl_q.size() > 1 || $urandom_range(99) >= 35) continue;
      foreach (env.outstanding[t])
      if (env.outstanding[t] && env.cycle > env.issue_cycle[t] + $urandom_range(prescale * limit * 2))
        tags.push_back(t);
      if (tags.size() == 0) continue;
      begin
        int unsigned t = tags[$urandom_range(tags.size()-1)];
        npt_cpl c = env.next_cpl(t, 1'b0, 1024, 1'b0);
        if (c.beats() == 1) begin
          env.consume(c);
          sent_release.push_back(1'b1);
        end else if (c.beats() >= 3) begin
          c.bad = 1'b1;
          sent_release.push_back(1'b0);
        end else begin
          continue;
        end
        sent_beats.push_back(c.beats());
        env.send(c);
      end
    end
    env.np_q.delete();
    wait_cycles(40);
    if (env.model.outcomes.size() - first_outcome != sent_release.size())
      nk_report::fatal("tb", "completions and outcomes do not pair up");

    // lives from the takes, ended by a forwarded one-beat completion, and busy cycles of
    // the forwarded nullified ones
    pick = new(start_cycle);
    pick.set_ticks(tick0, prescale);
    pick.set_limit(limit_cycle, limit);
    foreach (limit_cycles[i]) pick.set_limit(limit_cycles[i], limit_values[i]);
    pick.add_containment(contain_from, contain_to);
    foreach (env.ready_low[c]) pick.ready_low[c] = 1'b1;
    foreach (env.take_log[i]) begin
      longint at = env.take_log[i].cycle;
      longint next = PICK_NEVER;
      longint freed = PICK_NEVER;
      int unsigned t = env.take_log[i].tag;
      if (at < start_cycle) continue;
      for (int j = i + 1; j < env.take_log.size(); j++)
      if (env.take_log[j].tag == t) begin
        next = env.take_log[j].cycle;
        break;
      end
      for (int j = first_outcome; j < env.model.outcomes.size(); j++) begin
        outcome_t o = env.model.outcomes[j];
        if (o.tag != t || o.outcome != OUT_FWD || o.cycle <= at || o.cycle >= next) continue;
        if (sent_release[j-first_outcome]) begin
          if (freed == PICK_NEVER) freed = o.cycle + 1;
        end else begin
          // busy until the beat of its last half
          pick.add_busy(t, o.cycle + 1,
                        o.cycle + (o.lane + sent_beats[j-first_outcome] - 1) / LANES);
          busy_count++;
        end
      end
      if (freed != PICK_NEVER) ended_count++;
      pick.add_take(t, at, freed);
    end
    pick.run(stop);
    check_reference(pick);
    nk_report::info("tb", $sformatf(
                    "%0d limit writes, %0d takes, %0d ended by a completion, %0d busy spans, %0d holds, %0d expiries and %0d releases predicted",
                    limit_cycles.size(),
                    env.take_log.size(),
                    ended_count,
                    busy_count,
                    pick.holds,
                    pick.expiries.size(),
                    pick.releases.size()
                    ));
    if (pick.holds == 0 || busy_count == 0 || ended_count == 0)
      nk_report::error("tb", "stimulus missed its aim");
    begin
      int unsigned freed_off = 0;
      foreach (pick.releases[i])
      if (pick.limit_at(pick.releases[i].cycle) == 0 && !pick.contained_in(pick.releases[i].cycle))
        freed_off++;
      nk_report::info("tb", $sformatf("%0d releases predicted while the timeout was off", freed_off));
    end

    seen_expiries(seen, start_cycle, stop - 4);
    compare_picks("expiries", pick.expiries, seen, start_cycle, stop - 4);
    foreach (env.model.unquar_tags[i])
    if (env.model.unquar_cycles[i] >= start_cycle)
      model_releases.push_back('{cycle: env.model.unquar_cycles[i], tag: env.model.unquar_tags[i]});
    compare_picks("releases in the unit model", pick.releases, model_releases, start_cycle, stop);

    env.ready_low.delete();
    env.reg_write(0, 'h04, 0);
    wait_cycles(10);
    complete_all(1'b0);
    // let the free list drain through takes, so the release order shows at the offers
    issue_unique(TAGS, 8);
    wait_taken();
    complete_all(1'b0);
    read_all_registers();
  endtask

  // x16 tests: two completions per beat, lane 0 the low half

  // a read of whole dwords, aligned to 64 bytes
  function automatic npt_read aligned_read(int unsigned bytes);
    npt_read r = new_read(8);
    r.length = 10'(bytes / 4);
    r.addr[11:0] = 12'($urandom_range((4096 - bytes) / 64) * 64);
    r.first_be = 4'hf;
    r.last_be = 4'hf;
    return r;
  endfunction

  // The next completion of tag t with a payload of dwords, from its current byte count and
  // lower address, to start in the given half (or the first free one).
  function automatic npt_cpl part_cpl(int unsigned t, int unsigned dwords, int lane = -1,
                                      bit advance = 1'b1);
    npt_cpl c = new();
    npt_read r = env.issued[t];
    c.cpl_id = $urandom;
    c.req_id = r.xlat_rid;
    c.tag = t;
    c.tc = r.tc;
    c.attr = r.attr;
    c.byte_count = env.remaining[t];
    c.lower_addr = env.next_la[t];
    c.payload_dw = dwords;
    c.start_lane = lane;
    if (advance) env.consume(c);
    return c;
  endfunction

  function automatic void expect_outcome(int unsigned t, int unsigned at, int unsigned lane,
                                         outcome_e wanted, string what);
    int found = -1;
    outcome_e seen;
    foreach (env.model.outcomes[i]) begin
      if (env.model.outcomes[i].tag == t && env.model.outcomes[i].cycle == at &&
          env.model.outcomes[i].lane == lane) begin
        found = int'(env.model.outcomes[i].outcome);
        seen = env.model.outcomes[i].outcome;
      end
    end
    if (found != int'(wanted))
      nk_report::error("tb", $sformatf(
                       "%s: tag %0d in lane %0d in cycle %0d is %s, not %s",
                       what,
                       t,
                       lane,
                       at,
                       (found < 0) ? "missing" : seen.name(),
                       wanted.name()
                       ));
  endfunction

  // match stage cycle and lane of the last completion of tag t
  function automatic void last_outcome(int unsigned t, output int unsigned at,
                                       output int unsigned lane);
    at = 0;
    lane = 0;
    foreach (env.model.outcomes[i]) begin
      if (env.model.outcomes[i].tag == t) begin
        at = env.model.outcomes[i].cycle;
        lane = env.model.outcomes[i].lane;
      end
    end
  endfunction

  // the error event of a match stage cycle and lane, as seen on err
  function automatic int err_of(int unsigned at, int unsigned lane);
    foreach (env.err_log[i])
    if (env.err_log[i].cycle == at + 2 && env.err_log[i].lane == lane)
      return int'(env.err_log[i].etype);
    return -1;
  endfunction

  // 256 32-byte completions at two per beat, first to 256 tags in order, so the halves of a
  // beat carry adjacent tags, then two to each of 128 tags, so they carry one tag
  task automatic test_x16_pairs();
    int unsigned first;
    int unsigned both;
    int unsigned first_fc;
    int unsigned span;
    set_timeout(1000, 0);
    if (LANES != 2) nk_report::fatal("tb", "x16 test in the default build");

    for (int i = 0; i < TAGS; i++) env.np_q.push_back(aligned_read(32));
    wait_taken();
    first = env.model.outcomes.size();
    first_fc = env.fc_sops;
    for (int t = 0; t < TAGS; t++) env.send(part_cpl(t, 8), cycle + 2);
    wait_quiet();
    both = 0;
    for (int i = first; i < env.model.outcomes.size(); i++) begin
      outcome_t o = env.model.outcomes[i];
      if (o.outcome != OUT_FWD) nk_report::error("tb", $sformatf("tag %0d not forwarded", o.tag));
      if (o.lane != o.tag % 2) nk_report::error("tb", $sformatf("tag %0d in lane %0d", o.tag, o.lane));
      if (o.lane == 1 && i > first && env.model.outcomes[i-1].cycle == o.cycle) both++;
    end
    span = env.model.outcomes[env.model.outcomes.size()-1].cycle - env.model.outcomes[first].cycle + 1;
    nk_report::info("tb", $sformatf(
                    "adjacent tags: %0d completions, %0d beats with two, %0d match stage cycles",
                    env.model.outcomes.size() - first,
                    both,
                    span
                    ));
    if (env.model.outcomes.size() - first != TAGS || both != TAGS / 2 || span != TAGS / 2)
      nk_report::error("tb", "adjacent tags did not go two per beat");
    if (env.fc_sops - first_fc != TAGS) nk_report::error("tb", "not every completion on fc");
    if (env.model.live_tags() != 0) nk_report::error("tb", "tags left live");

    for (int i = 0; i < TAGS / 2; i++) env.np_q.push_back(aligned_read(64));
    wait_taken();
    first = env.model.outcomes.size();
    foreach (env.outstanding[t]) begin
      if (!env.outstanding[t]) continue;
      env.send(part_cpl(t, 8, 0), cycle + 2);
      env.send(part_cpl(t, 8, 1), cycle + 2);
    end
    wait_quiet();
    both = 0;
    for (int i = first; i < env.model.outcomes.size(); i++) begin
      outcome_t o = env.model.outcomes[i];
      if (o.outcome != OUT_FWD) nk_report::error("tb", $sformatf("tag %0d not forwarded", o.tag));
      if (o.lane == 1 && i > first && env.model.outcomes[i-1].cycle == o.cycle &&
          env.model.outcomes[i-1].tag == o.tag)
        both++;
    end
    span = env.model.outcomes[env.model.outcomes.size()-1].cycle - env.model.outcomes[first].cycle + 1;
    nk_report::info("tb", $sformatf(
                    "equal tags: %0d completions, %0d beats with two of one tag, %0d match stage cycles",
                    env.model.outcomes.size() - first,
                    both,
                    span
                    ));
    if (env.model.outcomes.size() - first != TAGS || both != TAGS / 2 || span != TAGS / 2)
      nk_report::error("tb", "equal tags did not go two per beat");
    if (env.model.live_tags() != 0) nk_report::error("tb", "tags left live");
    read_all_registers();
  endtask

  // Two completions of one tag in one beat: the second in error after a partial first, the
  // second after a first that carries the last byte, and the second after a nullified first.
  task automatic test_x16_same_tag();
    int unsigned tags[$];
    int unsigned at;
    int unsigned lane;
    set_timeout(1000, 0);
    if (LANES != 2) nk_report::fatal("tb", "x16 test in the default build");
    for (int i = 0; i < 40; i++) env.np_q.push_back(aligned_read(64));
    wait_taken();
    foreach (env.outstanding[t]) if (env.outstanding[t]) tags.push_back(t);

    foreach (tags[i]) begin
      int unsigned t = tags[i];
      npt_cpl low;
      npt_cpl high;
      case (i % 5)
        // partial, then error status
        0: begin
          low  = part_cpl(t, 8, 0);
          high = part_cpl(t, 8, 1, 1'b0);
          high.status = CPL_CA;
          high.has_data = 1'b0;
          env.consume(high);
        end
        // partial, then a repeat of the partial's byte count, which no longer matches
        1: begin
          low  = part_cpl(t, 8, 0, 1'b0);
          high = part_cpl(t, 8, 1, 1'b0);
          env.consume(low);
        end
        // partial, then a completion in error whose payload is short at its last beat
        2: begin
          low  = part_cpl(t, 8, 0);
          high = part_cpl(t, 8, 1, 1'b0);
          high.bad = 1'b1;
        end
        // the last byte after a partial in an earlier beat, then a second completion
        3: begin
          env.send(part_cpl(t, 8), cycle + 2);
          wait_quiet();
          low  = part_cpl(t, 8, 0);
          high = part_cpl(t, 8, 1, 1'b0);
          high.byte_count = 32;
        end
        // a nullified first, then the proper one
        default: begin
          low  = part_cpl(t, 8, 0, 1'b0);
          low.bad = 1'b1;
          high = part_cpl(t, 8, 1);
        end
      endcase
      env.send(low, cycle + 2);
      env.send(high, cycle + 2);
      wait_quiet();
      last_outcome(t, at, lane);
      if (lane != 1) nk_report::error("tb", $sformatf("tag %0d: second completion not in lane 1", t));
      case (i % 5)
        0: begin
          expect_outcome(t, at, 0, OUT_FWD, "partial");
          expect_outcome(t, at, 1, OUT_FWD, "error status after a partial");
          if (err_of(at, 1) != int'(ERR_CPL_STATUS))
            nk_report::error("tb", "no completion status error in lane 1");
          if (env.model.state[t] != npt_model::S_FREE)
            nk_report::error("tb", "error status did not release the tag");
        end
        1: begin
          expect_outcome(t, at, 0, OUT_FWD, "partial");
          expect_outcome(t, at, 1, OUT_MISMATCH, "repeat of the partial");
          if (err_of(at, 1) != int'(ERR_CPL_MISMATCH))
            nk_report::error("tb", "no mismatch error in lane 1");
        end
        2: begin
          expect_outcome(t, at, 0, OUT_FWD, "partial");
          expect_outcome(t, at, 1, OUT_FWD, "nullified second");
        end
        3: begin
          expect_outcome(t, at, 0, OUT_FWD, "last byte");
          expect_outcome(t, at, 1, OUT_UNEXP, "after the last byte");
          if (err_of(at, 1) != int'(ERR_CPL_UNEXPECTED))
            nk_report::error("tb", "no unexpected completion error in lane 1");
        end
        default: begin
          expect_outcome(t, at, 0, OUT_FWD, "nullified first");
          expect_outcome(t, at, 1, OUT_FWD, "proper one after a nullified first");
        end
      endcase
    end
    complete_all(1'b0);
    read_all_registers();
  endtask

  // DR34: a second completion after the low half released its tag is unexpected, and after
  // the low half met the tag's expiry it is late, in one beat and one beat apart alike.
  task automatic test_x16_dr34();
    localparam int unsigned PERIOD = 64;
    err_type_e seen[4];
    int unsigned expiry[2];
    int unsigned at;
    int unsigned lane;
    set_timeout(PERIOD, 0);
    if (LANES != 2) nk_report::fatal("tb", "x16 test in the default build");

    // releases: tag 0 in one beat, tag 1 one beat apart
    for (int i = 0; i < 2; i++) env.np_q.push_back(aligned_read(32));
    wait_taken();
    for (int t = 0; t < 2; t++) begin
      npt_cpl first = part_cpl(t, 8, 0);
      npt_cpl second = part_cpl(t, 8, t == 0 ? 1 : 0, 1'b0);
      second.byte_count = 32;
      env.send(first, cycle + 2);
      env.send(second, cycle + 2 + t);
      wait_quiet();
      last_outcome(t, at, lane);
      expect_outcome(t, at, lane, OUT_UNEXP, "completion after the release");
      if (at != env.model.outcomes[env.model.outcomes.size()-2].cycle + t)
        nk_report::error("tb", "release pair not placed as aimed");
      seen[t] = err_type_e'(err_of(at, lane));
    end

    // expiries: tags 2 and 3 expire one tick apart while every other tag is live, and the
    // low half meets the expiry; the second completion is in the high half of that beat for
    // tag 2 and in the low half of the next beat for tag 3
    complete_all(1'b0);
    begin
      int unsigned chosen[2];
      issue(1, 8);
      wait_taken();
      chosen[0] = newest_tag();
      wait_cycles(PERIOD + 6);
      issue(1, 8);
      wait_taken();
      chosen[1] = newest_tag(chosen[0]);
      issue(TAGS - 2 + 1, 8);
      while (env.takes < TAGS + 2) @(posedge clk);
      wait_cycles(8);
      env.reg_write(0, 'h04, env.model.age[chosen[0]] + 2);
      wait_cycles(4);
      for (int i = 0; i < 2; i++) begin
        npt_cpl low = env.next_cpl(chosen[i], 1'b0, 1024, 1'b0);
        npt_cpl high = env.next_cpl(chosen[i], 1'b0, 1024, 1'b0);
        expiry[i] = env.model.predict_expiry(chosen[i]);
        low.start_lane = 0;
        high.start_lane = (i == 0) ? 1 : 0;
        env.send(low, expiry[i] - CPL_TO_STAGE3);
        env.send(high, expiry[i] - CPL_TO_STAGE3 + i);
      end
      wait_cycles(expiry[1] + 10 - cycle);
      for (int i = 0; i < 2; i++) begin
        expect_outcome(chosen[i], expiry[i], 0, OUT_LATE, "low half at the expiry");
        expect_outcome(chosen[i], expiry[i] + i, (i == 0) ? 1 : 0, OUT_LATE,
                       "second completion after the expiry");
        seen[2+i] = err_type_e'(err_of(expiry[i] + i, (i == 0) ? 1 : 0));
      end
      if (env.model.expiries.size() < 2) nk_report::error("tb", "the tags did not expire");
    end
    nk_report::info("tb", $sformatf(
                    "after a release: %s in one beat, %s one beat apart; after an expiry: %s in one beat, %s one beat apart",
                    seen[0].name(),
                    seen[1].name(),
                    seen[2].name(),
                    seen[3].name()
                    ));
    if (seen[0] != ERR_CPL_UNEXPECTED || seen[1] != seen[0])
      nk_report::error("tb", "completions after a release logged differently");
    if (seen[2] != ERR_CPL_LATE || seen[3] != seen[2])
      nk_report::error("tb", "completions after an expiry logged differently");
    env.np_q.delete();
    wait_cycles(PERIOD * 8);
    read_all_registers();
  endtask

  // Completions in the high half, with another tag in the low half: one beat before the
  // expiry of its tag, in the beat of the expiry, and in the beat after it.
  task automatic test_x16_tmo_high();
    localparam int unsigned PERIOD = 64;
    int unsigned expiry[3];
    int unsigned chosen[3];
    int offset[3] = '{-1, 0, 1};
    outcome_e wanted[3] = '{OUT_FWD, OUT_LATE, OUT_LATE};
    set_timeout(PERIOD, 0);
    if (LANES != 2) nk_report::fatal("tb", "x16 test in the default build");
    for (int i = 0; i < 3; i++) begin
      issue(1, 12);
      wait_taken();
      chosen[i] = newest_tag();
      wait_cycles(PERIOD + 6);
    end
    issue(TAGS - 3 + 1, 12);
    while (env.takes < TAGS) @(posedge clk);
    wait_cycles(8);
    env.reg_write(0, 'h04, env.model.age[chosen[0]] + 2);
    wait_cycles(4);
    for (int i = 0; i < 3; i++) begin
      int unsigned other = (chosen[i] + 128) % TAGS;
      npt_cpl low = env.next_cpl(other, 1'b0, 12);
      npt_cpl high = env.next_cpl(chosen[i], 1'b0);
      expiry[i] = env.model.predict_expiry(chosen[i]);
      low.start_lane = 0;
      high.start_lane = 1;
      env.send(low, expiry[i] + offset[i] - CPL_TO_STAGE3);
      env.send(high, expiry[i] + offset[i] - CPL_TO_STAGE3);
    end
    wait_cycles(expiry[2] + 10 - cycle);
    for (int i = 0; i < 3; i++) begin
      expect_outcome(chosen[i], expiry[i] + offset[i], 1, wanted[i], $sformatf(
                     "high half %0d beats from the expiry", offset[i]));
      expect_outcome((chosen[i] + 128) % TAGS, expiry[i] + offset[i], 0, OUT_FWD,
                     "low half beside it");
    end
    env.np_q.delete();
    wait_cycles(PERIOD * 8);
    read_all_registers();
  endtask

  // A three-half completion meets the expiry of its tag in its header beat, so the tag is
  // busy. Its last half is in the low half of the next beat, and the next completion of the
  // tag starts in the high half of that beat and runs for five halves, so the tag must stay
  // busy and not expire until that one has ended.
  task automatic test_x16_busy_pass();
    localparam int unsigned PERIOD = 64;
    int unsigned t;
    int unsigned expiry;
    npt_cpl first;
    npt_cpl second;
    set_timeout(PERIOD, 0);
    if (LANES != 2) nk_report::fatal("tb", "x16 test in the default build");
    env.np_q.push_back(aligned_read(384));
    wait_taken();
    t = newest_tag();
    wait_cycles(PERIOD + 6);
    env.reg_write(0, 'h04, env.model.age[t] + 2);
    wait_cycles(4);
    expiry = env.model.predict_expiry(t);
    first = part_cpl(t, 32, 0);
    second = part_cpl(t, 64, 1);
    env.send(first, expiry - 1 - CPL_TO_STAGE3);
    env.send(second, expiry - CPL_TO_STAGE3);
    wait_cycles(expiry + 12 - cycle);
    expect_outcome(t, expiry - 1, 0, OUT_FWD, "three halves before the expiry");
    expect_outcome(t, expiry, 1, OUT_FWD, "five halves after the first");
    if (env.model.expiries.size() != 0 || env.outstanding[t])
      nk_report::error("tb", "the tag expired or stayed live");
    read_all_registers();
  endtask

  // Register accesses on all four channels in one cycle, which apply in channel order.
  task automatic test_x16_regs();
    int unsigned base = (env.model.req_side == SIDE_C) ? 'h0c00 : 'h0d00;
    csr_in_t c;
    if (LANES != 2) nk_report::fatal("tb", "x16 test in the default build");
    set_timeout(1, 2);
    issue(8, 8);
    wait_taken();
    for (int i = 0; i < 4; i++) env.send(wrong_cpl(0, 3));
    wait_cycles(100);
    read_all_registers();
    // limit written on host low and chassis low, read on host high and chassis high
    c = '0;
    c.req = 4'b1111;
    c.write = 4'b0101;
    for (int ch = 0; ch < 4; ch++) begin
      c.addr[ch] = CSR_QW_ADDR_W'(base >> 3);
      c.strb[ch] = 8'hff;
    end
    c.wdata[0] = 64'h0000_0005_0000_0040;
    c.wdata[2] = 64'h0000_0009_0000_0050;
    env.csr_q.push_back(c);
    // counters: read on host low, cleared on host high, read on chassis low and high
    c = '0;
    c.req = 4'b1111;
    c.write = 4'b0010;
    for (int ch = 0; ch < 4; ch++) begin
      c.addr[ch] = CSR_QW_ADDR_W'((base + 'h10) >> 3);
      c.strb[ch] = 8'hff;
    end
    env.csr_q.push_back(c);
    wait_cycles(10);
    read_all_registers();
    for (int lane = 0; lane < 2; lane++) begin
      env.reg_read(0, 'h00, lane);
      env.reg_read(1, 'h08, lane);
    end
    wait_cycles(10);
  endtask

  // end of test: nothing left that the model expects
  task automatic final_checks();
    wait_quiet();
    wait_cycles(20);
    if (env.model.exp_fc.size() != 0) nk_report::error("tb", "forwarded beats missing");
    if (env.model.tmo_q.size() != 0) nk_report::error("tb", "timeout requests left");
    if (env.model.fwd_entry_cycles.size() != 0) nk_report::error("tb", "headers missing on fc");
    nk_report::info("tb", $sformatf(
                    "%0d fc beats, %0d headers, fc latency %0d..%0d, %0d timeout requests, %0d error events, %0d timeout events, %0d cpl header credits",
                    env.fc_beats,
                    env.fc_sops,
                    env.latency_min,
                    env.latency_max,
                    env.tmo_seen,
                    env.err_seen,
                    env.tmo_err_seen,
                    env.cr_hdr_total
                    ));
    if (LANES > 1) begin
      int unsigned high = 0;
      int unsigned both = 0;
      foreach (env.model.outcomes[i]) begin
        if (env.model.outcomes[i].lane == 1) high++;
        if (i > 0 && env.model.outcomes[i].lane == 1 &&
            env.model.outcomes[i-1].cycle == env.model.outcomes[i].cycle)
          both++;
      end
      nk_report::info("tb", $sformatf(
                      "%0d of %0d completions in the high half, %0d beats with two",
                      high,
                      env.model.outcomes.size(),
                      both
                      ));
    end
    if (env.fc_sops > 0 && (env.latency_min != 5 || env.latency_max != 5))
      nk_report::error("tb", "fc latency is not 5 cycles");
    if (env.model.worst_expiry_wait > TAGS || env.model.worst_release_wait > TAGS)
      nk_report::error("tb", $sformatf(
                       "a tag waited %0d cycles for its expiry and %0d for its release",
                       env.model.worst_expiry_wait,
                       env.model.worst_release_wait
                       ));
  endtask

  initial begin
    string side;
    int unsigned completions;
    int unsigned cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("side=%s", side)) side = "h";
    if (!$value$plusargs("completions=%d", completions)) completions = 3000;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 6000;
    dut = (side == "c") ? 1 : 0;
    model = new((dut == 1) ? SIDE_C : SIDE_H, (dut == 1) ? BDF_C : BDF_H, LANES);
    env = new(model);
    spare_model = new((dut == 1) ? SIDE_H : SIDE_C, 16'h0, LANES);
    spare = new(spare_model);
    if (dut == 0) begin
      env.ing = ing[0];
      env.tag_port = tag[0];
      env.tmo = tmo[0];
      env.csr = csr[0];
      env.fc = fc[0];
      spare.ing = ing[1];
      spare.tag_port = tag[1];
      spare.tmo = tmo[1];
      spare.csr = csr[1];
      spare.fc = fc[1];
    end else begin
      env.ing = ing[1];
      env.tag_port = tag[1];
      env.tmo = tmo[1];
      env.csr = csr[1];
      env.fc = fc[1];
      spare.ing = ing[0];
      spare.tag_port = tag[0];
      spare.tmo = tmo[0];
      spare.csr = csr[0];
      spare.fc = fc[0];
    end
    spare.idle();
    if ($value$plusargs("idle=%d", env.idle_percent)) begin
      nk_report::info("tb", $sformatf("%0d%% of free halves left idle", env.idle_percent));
    end

    rst_n = 1'b0;
    env.idle();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    env.start(cycle);
    start_cycle = cycle;
    @(posedge clk);

    case (test_name)
      "alloc_all": test_alloc_all();
      "split": test_split();
      "bad_fields": test_bad_fields();
      "short_long": test_short_long();
      "status": test_status();
      "cpl_header": test_cpl_header();
      "b2b": test_b2b();
      "expiry": test_expiry();
      "wbuf_hold": test_wbuf_hold();
      "update_stream": test_update_stream();
      "tmo_boundary": test_tmo_boundary();
      "fair": test_fair();
      "err_flood": test_err_flood();
      "quarantine": test_quarantine();
      "containment": test_containment(1'b0);
      "containment_off": test_containment(1'b1);
      "containment_quiet": test_containment_quiet();
      "random": test_random(completions);
      "regs": test_regs();
      "throughput": test_throughput();
      "latency": test_latency();
      "x16_pairs": test_x16_pairs();
      "x16_same_tag": test_x16_same_tag();
      "x16_dr34": test_x16_dr34();
      "x16_tmo_high": test_x16_tmo_high();
      "x16_regs": test_x16_regs();
      "x16_busy_pass": test_x16_busy_pass();
      "pick_order": test_pick_order();
      "pick_reset": test_pick_reset();
      "pick_contain": test_pick_contain();
      "pick_random": test_pick_random(cycles);
      default: nk_report::fatal("tb", {"unknown test ", test_name});
    endcase
    final_checks();
    nk_report::finish();
    $finish;
  end

endmodule
