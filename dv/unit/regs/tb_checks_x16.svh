// x16 tests: four register channels, two local requests and two error lanes per cycle

// channels in the order the register block applies them
localparam int CH_H_LOW = 0;
localparam int CH_H_HIGH = 1;
localparam int CH_C_LOW = 2;
localparam int CH_C_HIGH = 3;

function automatic int side_of_channel(input int channel);
  return channel / 2;
endfunction

function automatic bit need_x16();
  if (LANES == 2) return 1'b1;
  check(1'b0, "an x16 test needs the x16 build (X16_EN=1)");
  return 1'b0;
endfunction

// up to four accesses in one cycle, read data of each channel one cycle later
task automatic apply4(input access_t a[4], output logic [63:0] rd[4]);
  @(negedge clk);
  for (int c = 0; c < 4; c++) begin
    int lane;
    lane = c % 2;
    if (side_of_channel(c) == H) begin
      reg_h.valid[lane] = a[c].en;
      reg_h.write[lane] = a[c].write;
      reg_h.addr[lane]  = a[c].offset[15:3];
      reg_h.strb[lane]  = a[c].strb;
      reg_h.wdata[lane] = a[c].wdata;
    end else begin
      reg_c.valid[lane] = a[c].en;
      reg_c.write[lane] = a[c].write;
      reg_c.addr[lane]  = a[c].offset[15:3];
      reg_c.strb[lane]  = a[c].strb;
      reg_c.wdata[lane] = a[c].wdata;
    end
  end
  @(negedge clk);
  for (int c = 0; c < 4; c++) begin
    rd[c] = (side_of_channel(c) == H) ? reg_h.rdata[c%2] : reg_c.rdata[c%2];
  end
  reg_h.valid = '0;
  reg_c.valid = '0;
endtask

function automatic void idle4(output access_t a[4]);
  for (int c = 0; c < 4; c++) a[c] = no_access();
endfunction

// Reference of the spec: the channels of a cycle apply in order, a read sees the writes of
// lower channels, and a ring and a clear of one doorbell bit in one cycle leave it set.
function automatic void model_reset();
  for (int s = 0; s < 2; s++) begin
    for (int i = 0; i < 8; i++) model.spad[s][i] = 0;
    model.db_status[s] = 0;
    model.db_mask[s]   = 0;
    for (int v = 0; v < 32; v++) begin
      model.addr_lo[s][v] = 0;
      model.addr_hi[s][v] = 0;
      model.data[s][v] = 0;
      model.vctrl[s][v] = 1;
      model.db_vec[s][v] = v;
    end
    for (int k = 0; k < 6; k++) model.src_vec[s][k] = k;
  end
  model.err_mask = 0;
endfunction

function automatic void model_cycle(input access_t a[4], output logic [31:0] expected[4]);
  logic [31:0] ring[2];
  logic [31:0] clear[2];
  logic [31:0] status_before[2];
  for (int s = 0; s < 2; s++) begin
    ring[s] = 0;
    clear[s] = 0;
    status_before[s] = model.db_status[s];
  end
  for (int c = 0; c < 4; c++) begin
    int side;
    side = side_of_channel(c);
    expected[c] = 0;
    if (!a[c].en) continue;
    if (!a[c].write) begin
      void'(model_read(side, a[c].offset, expected[c]));
      if (a[c].offset == nk_hdr("NK_DB_STATUS")) begin
        expected[c] = (status_before[side] & ~clear[side]) | ring[side];
      end
    end else begin
      model_write(side, a[c].offset, a[c].offset[2] ? a[c].wdata[63:32] : a[c].wdata[31:0],
                  ring, clear);
    end
  end
  for (int s = 0; s < 2; s++) model.db_status[s] = (status_before[s] & ~clear[s]) | ring[s];
endfunction

function automatic logic [15:0] random_offset_x16();
  if ($urandom_range(0, 9) == 0) return 16'(nk_hdr("NK_ERR_MASK"));
  // a small address set, so that channels of one cycle often meet on a register
  if ($urandom_range(0, 1) == 0) begin
    case ($urandom_range(0, 5))
      0: return 16'(nk_hdr_at("NK_SPAD_OWN", $urandom_range(0, 1)));
      1: return 16'(nk_hdr_at("NK_SPAD_PEER", $urandom_range(0, 1)));
      2: return 16'(nk_hdr("NK_DB_STATUS"));
      3: return 16'(nk_hdr("NK_DB_RING"));
      4: return 16'(nk_hdr("NK_DB_MASK"));
      default: return 16'(nk_hdr_at("NK_MSIX_ENTRY", $urandom_range(0, 1)) + 4 * $urandom_range(0, 3));
    endcase
  end
  return random_offset();
endfunction

function automatic string channel_name(input int c);
  case (c)
    CH_H_LOW: return "H low";
    CH_H_HIGH: return "H high";
    CH_C_LOW: return "C low";
    default: return "C high";
  endcase
endfunction

task automatic run_cycle_checked(input access_t a[4], input string what);
  logic [63:0] rd[4];
  logic [31:0] expected[4];
  model_cycle(a, expected);
  apply4(a, rd);
  for (int c = 0; c < 4; c++) begin
    if (a[c].en && !a[c].write) begin
      logic [31:0] got;
      got = a[c].offset[2] ? rd[c][63:32] : rd[c][31:0];
      check(got == expected[c], $sformatf("%s: %s read of 0x%04h gave 0x%08h, model 0x%08h", what,
                                          channel_name(c), a[c].offset, got, expected[c]));
    end
  end
endtask

// Four accesses in one cycle, reads after writes of lower channels, then random cycles of
// four accesses over a small address set against the model.
task automatic test_x16_order();
  access_t a[4];
  if (!need_x16()) return;
  @(negedge clk);
  cfg_h.msix_en = 1'b0;
  cfg_c.msix_en = 1'b0;
  model_reset();

  // H low writes, H high reads it; C low writes the same pad, C high reads it
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 1)), 32'hA1A1_0001);
  a[CH_H_HIGH] = dword_access(1'b0, 16'(nk_hdr_at("NK_SPAD_OWN", 1)), 0);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_PEER", 1)), 32'hC0C0_0002);
  a[CH_C_HIGH] = dword_access(1'b0, 16'(nk_hdr_at("NK_SPAD_PEER", 1)), 0);
  run_cycle_checked(a, "pad write and read per side");

  // reads on every channel after a write on H low; the H-side read sees it too
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_PEER", 4)), 32'h0BAD_F00D);
  a[CH_H_HIGH] = dword_access(1'b0, 16'(nk_hdr_at("NK_SPAD_PEER", 4)), 0);
  a[CH_C_LOW] = dword_access(1'b0, 16'(nk_hdr_at("NK_SPAD_OWN", 4)), 0);
  a[CH_C_HIGH] = dword_access(1'b0, 16'(nk_hdr_at("NK_SPAD_OWN", 4)), 0);
  run_cycle_checked(a, "one write, three reads");

  // a read on a lower channel than the write sees the old value
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b0, 16'(nk_hdr_at("NK_SPAD_OWN", 4)), 0);
  a[CH_H_HIGH] = dword_access(1'b0, 16'(nk_hdr_at("NK_SPAD_PEER", 5)), 0);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 5)), 32'h5555_AAAA);
  a[CH_C_HIGH] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_PEER", 4)), 32'h1234_5678);
  run_cycle_checked(a, "reads before writes");

  // mask, doorbell and MSI-X table writes read back on a higher channel of the same cycle
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_ERR_MASK")), 32'h0000_0F0F);
  a[CH_H_HIGH] = dword_access(1'b0, 16'(nk_hdr("NK_ERR_MASK")), 0);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_MSIX_ENTRY", 7) + nk_hdr("NK_MSIX_DATA")),
                             32'hDA7A_0007);
  a[CH_C_HIGH] = dword_access(1'b0, 16'(nk_hdr_at("NK_MSIX_ENTRY", 7) + nk_hdr("NK_MSIX_DATA")),
                              0);
  run_cycle_checked(a, "mask and table");

  idle4(a);
  a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h0000_0030);
  a[CH_H_HIGH] = dword_access(1'b1, 16'(nk_hdr_at("NK_MSIX_ENTRY", 2) + nk_hdr("NK_MSIX_VCTRL")),
                              32'h0);
  a[CH_C_LOW] = dword_access(1'b0, 16'(nk_hdr("NK_DB_STATUS")), 0);
  a[CH_C_HIGH] = dword_access(1'b1, 16'(nk_hdr("NK_DB_STATUS")), 32'h0000_0010);
  run_cycle_checked(a, "ring seen by the peer's read");
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b0, 16'(nk_hdr_at("NK_MSIX_ENTRY", 2) + nk_hdr("NK_MSIX_VCTRL")),
                             0);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_DB_STATUS")), 32'h0000_0020);
  a[CH_C_HIGH] = dword_access(1'b0, 16'(nk_hdr("NK_DB_STATUS")), 0);
  run_cycle_checked(a, "clear seen by a higher read");

  // a CONTAIN write read back on a higher channel of the same cycle: the fatal enables
  // without entering containment, then cleared again
  begin
    logic [63:0] rd[4];
    idle4(a);
    a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_ERR_CONTAIN")), 32'h0000_0030);
    a[CH_C_HIGH] = dword_access(1'b0, 16'(nk_hdr("NK_ERR_CONTAIN")), 0);
    apply4(a, rd);
    check(rd[CH_C_HIGH][31:0] == 32'h0000_0030, $sformatf(
          "CONTAIN read after a lower channel's write gave 0x%08h", rd[CH_C_HIGH][31:0]));
    idle4(a);
    a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_ERR_CONTAIN")), 32'h0000_0000);
    a[CH_H_HIGH] = dword_access(1'b0, 16'(nk_hdr("NK_ERR_CONTAIN")), 0);
    apply4(a, rd);
    check(rd[CH_H_HIGH][31:0] == 32'h0000_0000, $sformatf(
          "CONTAIN read after a lower channel's clear gave 0x%08h", rd[CH_H_HIGH][31:0]));
    idle(4);
  end

  // random cycles
  for (int cycle = 0; cycle < 4000; cycle++) begin
    for (int c = 0; c < 4; c++) begin
      if ($urandom_range(0, 4) == 0) a[c] = no_access();
      else a[c] = dword_access(1'($urandom_range(0, 1)), random_offset_x16(), $urandom);
    end
    run_cycle_checked(a, $sformatf("random cycle %0d", cycle));
  end
endtask

// Two writes to one register in one cycle combine as one cycle apart: the later channel's
// bytes win, clears and rings add up, and counters see both events.
task automatic test_x16_same_reg();
  access_t a[4];
  logic [63:0] rd[4];
  logic [31:0] data;
  if (!need_x16()) return;

  // same pad, both lanes of one side: the high lane wins
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 0)), 32'h1111_1111);
  a[CH_H_HIGH] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 0)), 32'h2222_2222);
  apply4(a, rd);
  expect32(C, nk_hdr_at("NK_SPAD_PEER", 0), 32'h2222_2222, "two lanes write one pad");

  // all four channels: chassis high wins
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 6)), 32'h1111_0000);
  a[CH_H_HIGH] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 6)), 32'h2222_0000);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_PEER", 6)), 32'h3333_0000);
  a[CH_C_HIGH] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_PEER", 6)), 32'h4444_0000);
  apply4(a, rd);
  expect32(H, nk_hdr_at("NK_SPAD_OWN", 6), 32'h4444_0000, "four writes to one pad");

  // byte enables of two lanes merge
  idle4(a);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 2)), 32'hAAAA_AAAA);
  a[CH_C_LOW].strb = 8'hF3;
  a[CH_C_HIGH] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 2)), 32'h5555_5555);
  a[CH_C_HIGH].strb = 8'h0C;
  apply4(a, rd);
  expect32(C, nk_hdr_at("NK_SPAD_OWN", 2), 32'h5555_AAAA, "byte enables of two lanes");
  expect32(C, nk_hdr_at("NK_SPAD_OWN", 3), 32'hAAAA_AAAA, "upper dword of the first lane");

  // two rings in one beat set both bits; two clears in one beat clear both
  idle4(a);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h0000_0101);
  a[CH_C_HIGH] = dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h0001_0100);
  apply4(a, rd);
  expect32(H, nk_hdr("NK_DB_STATUS"), 32'h0001_0101, "two rings");
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_DB_STATUS")), 32'h0000_0001);
  a[CH_H_HIGH] = dword_access(1'b1, 16'(nk_hdr("NK_DB_STATUS")), 32'h0001_0000);
  apply4(a, rd);
  expect32(H, nk_hdr("NK_DB_STATUS"), 32'h0000_0100, "two clears");

  // a ring and a clear of one bit from the two sides stay set, in either channel order
  idle4(a);
  a[CH_H_HIGH] = dword_access(1'b1, 16'(nk_hdr("NK_DB_STATUS")), 32'h0000_0100);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h0000_0100);
  apply4(a, rd);
  expect32(H, nk_hdr("NK_DB_STATUS"), 32'h0000_0100, "H clear before C ring");
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h0000_0008);
  apply4(a, rd);
  idle4(a);
  a[CH_H_HIGH] = dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h0000_0008);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_DB_STATUS")), 32'h0000_0008);
  apply4(a, rd);
  expect32(C, nk_hdr("NK_DB_STATUS"), 32'h0000_0008, "H ring before C clear");

  // two error status clears in one beat, from both lanes and both sides
  @(negedge clk);
  for (int t = 0; t < 4; t++) begin
    tb_events[t][0] = '{valid: 1'b1, etype: err_type_e'(t), side: SIDE_H, hdr: '0, default: '0};
  end
  @(negedge clk);
  tb_events = '0;
  idle(3);
  expect32(H, nk_hdr("NK_ERR_STATUS"), 32'hF, "four error types");
  idle4(a);
  a[CH_H_HIGH] = dword_access(1'b1, 16'(nk_hdr("NK_ERR_STATUS")), 32'h1);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_ERR_STATUS")), 32'h4);
  apply4(a, rd);
  expect32(C, nk_hdr("NK_ERR_STATUS"), 32'hA, "two status clears");

  // two MSI-X table writes and two mask writes of one vector: the later stays
  idle4(a);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_MSIX_ENTRY", 9) + nk_hdr("NK_MSIX_DATA")),
                             32'h0000_0009);
  a[CH_C_HIGH] = dword_access(1'b1, 16'(nk_hdr_at("NK_MSIX_ENTRY", 9) + nk_hdr("NK_MSIX_DATA")),
                              32'h9999_0009);
  a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_MSIX_ENTRY", 9) + nk_hdr("NK_MSIX_VCTRL")),
                             32'h0);
  a[CH_H_HIGH] = dword_access(1'b1, 16'(nk_hdr_at("NK_MSIX_ENTRY", 9) + nk_hdr("NK_MSIX_VCTRL")),
                              32'h1);
  apply4(a, rd);
  expect32(C, nk_hdr_at("NK_MSIX_ENTRY", 9) + nk_hdr("NK_MSIX_DATA"), 32'h9999_0009,
           "two DATA writes");
  expect32(H, nk_hdr_at("NK_MSIX_ENTRY", 9) + nk_hdr("NK_MSIX_VCTRL"), 32'h1, "unmask then mask");
  expect32(H, nk_hdr_at("NK_MSIX_ENTRY", 9) + nk_hdr("NK_MSIX_DATA"), 32'h0,
           "the other side's table untouched");

  // an unmask in the low half is seen by a PBA read in the high half
  @(negedge clk);
  cfg_h.msix_en = 1'b1;
  write32(H, nk_hdr_at("NK_MSIX_ENTRY", 12) + nk_hdr("NK_MSIX_VCTRL"), 32'h1);
  write32(H, nk_hdr_at("NK_MSIX_DB_VEC", 12), 12);
  write32(C, nk_hdr("NK_DB_RING"), 32'h0000_1000);
  idle(5);
  begin
    logic [31:0] pba;
    read32(H, nk_hdr("NK_MSIX_PBA"), pba);
    check(pba[12], "vector 12 owed while masked");
  end
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_MSIX_ENTRY", 12) + nk_hdr("NK_MSIX_VCTRL")),
                             32'h0);
  a[CH_H_HIGH] = dword_access(1'b0, 16'(nk_hdr("NK_MSIX_PBA")), 0);
  apply4(a, rd);
  check(!rd[CH_H_HIGH][12], $sformatf("PBA after a lower unmask: %h", rd[CH_H_HIGH][31:0]));
  idle(8);
  check(msg_h.size() == 1, $sformatf("%0d messages after the unmask", msg_h.size()));
  clear_monitors();

  // both counter lanes count, and two clears of one counter in a cycle leave that cycle's events
  for (int k = 0; k < 8; k++) begin
    write32(H, nk_hdr_at("NK_CNT_H", k), 0);
    write32(H, nk_hdr_at("NK_CNT_C", k), 0);
  end
  begin
    int unsigned expected[2][8];
    for (int s = 0; s < 2; s++) for (int k = 0; k < 8; k++) expected[s][k] = 0;
    for (int cycle = 0; cycle < 200; cycle++) begin
      logic [1:0][7:0] ev_h;
      logic [1:0][7:0] ev_c;
      ev_h = 16'($urandom);
      ev_c = 16'($urandom);
      @(negedge clk);
      for (int lane = 0; lane < 2; lane++) begin
        cnt_h[lane] = cnt_event_t'(ev_h[lane]);
        cnt_c[lane] = cnt_event_t'(ev_c[lane]);
        for (int k = 0; k < 8; k++) begin
          expected[H][k] += ev_h[lane][7-k];
          expected[C][k] += ev_c[lane][7-k];
        end
      end
    end
    @(negedge clk);
    cnt_h = '0;
    cnt_c = '0;
    for (int k = 0; k < 8; k++) begin
      expect32(H, nk_hdr_at("NK_CNT_H", k), expected[H][k], "H counter, two lanes");
      expect32(C, nk_hdr_at("NK_CNT_C", k), expected[C][k], "C counter, two lanes");
    end
  end
  // the clears and the reads go in the cycle of one event on each lane
  @(negedge clk);
  reg_h.valid = 2'b11;
  reg_h.write = 2'b01;
  reg_h.addr = {2{13'(nk_hdr_at("NK_CNT_C", 0) >> 3)}};
  reg_h.strb = {2{8'h0F}};
  reg_h.wdata = '0;
  reg_c.valid = 2'b11;
  reg_c.write = 2'b01;
  reg_c.addr = {2{13'(nk_hdr_at("NK_CNT_C", 0) >> 3)}};
  reg_c.strb = {8'hF0, 8'h0F};
  reg_c.wdata = '0;
  cnt_c[0].fwd_p = 1'b1;
  cnt_c[1].fwd_p = 1'b1;
  @(negedge clk);
  rd[CH_H_HIGH] = reg_h.rdata[1];
  rd[CH_C_HIGH] = reg_c.rdata[1];
  reg_h.valid = '0;
  reg_c.valid = '0;
  cnt_c = '0;
  check(rd[CH_H_HIGH][31:0] == 0, $sformatf("counter read after a lower clear: %0d",
                                            rd[CH_H_HIGH][31:0]));
  check(rd[CH_C_HIGH][63:32] != 0, "neighbour counter read after a clear of the other dword");
  read32(H, nk_hdr_at("NK_CNT_C", 0), data);
  check(data == 2, $sformatf("two clears and two events: %0d", data));
endtask

// A scratchpad write and a doorbell ring in one beat, seen by the other side in the next beat
// and by a higher channel in the same one, and the doorbell's message
task automatic test_x16_spad_ring();
  access_t a[4];
  logic [63:0] rd[4];
  logic [511:0] beats[$];
  if (!need_x16()) return;
  program_vector(H, 5, 64'h0000_0000_FEE0_0050, 32'h0000_D005, 1'b0);

  // chassis: pad in the low half, ring in the high half; host reads in the same beat see
  // neither, because the host channels come first
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b0, 16'(nk_hdr_at("NK_SPAD_OWN", 0)), 0);
  a[CH_H_HIGH] = dword_access(1'b0, 16'(nk_hdr("NK_DB_STATUS")), 0);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_PEER", 0)), 32'hF1A6_0001);
  a[CH_C_HIGH] = dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h0000_0020);
  apply4(a, rd);
  check(rd[CH_H_LOW][31:0] == 0, "host pad read in the beat of the write");
  check(rd[CH_H_HIGH][31:0] == 0, "host doorbell read in the beat of the ring");

  // the next beat sees both
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b0, 16'(nk_hdr("NK_DB_STATUS")), 0);
  a[CH_H_HIGH] = dword_access(1'b0, 16'(nk_hdr_at("NK_SPAD_OWN", 0)), 0);
  apply4(a, rd);
  check(rd[CH_H_LOW][31:0] == 32'h20, $sformatf("host doorbell after the beat: %h", rd[CH_H_LOW]));
  check(rd[CH_H_HIGH][31:0] == 32'hF1A6_0001, "host pad after the beat");
  idle(8);
  beats.push_back(expected_msg(BDF_H, 64'h0000_0000_FEE0_0050, 32'h0000_D005));
  expect_msgs(H, beats, "doorbell message after pad and ring");

  // host: pad in the low half, ring in the high half; chassis reads in the same beat see both
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 7)), 32'h7777_0007);
  a[CH_H_HIGH] = dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h8000_0000);
  a[CH_C_LOW] = dword_access(1'b0, 16'(nk_hdr("NK_DB_STATUS")), 0);
  a[CH_C_HIGH] = dword_access(1'b0, 16'(nk_hdr_at("NK_SPAD_PEER", 7)), 0);
  apply4(a, rd);
  check(rd[CH_C_LOW][31:0] == 32'h8000_0000, "chassis doorbell read after the host's ring");
  check(rd[CH_C_HIGH][63:32] == 32'h7777_0007, "chassis pad read after the host's write");

  // two rings of the chassis's doorbells from both host lanes in one beat, each bit with its
  // own open vector: two messages, one per vector, in either order
  program_vector(C, 2, 64'h0000_0000_C000_0020, 32'h0000_C002, 1'b0);
  program_vector(C, 9, 64'h0000_0001_C000_0090, 32'h0000_C009, 1'b0);
  write32(C, nk_hdr_at("NK_MSIX_DB_VEC", 17), 9);
  msg_c.delete();
  idle4(a);
  a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h0000_0004);
  a[CH_H_HIGH] = dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h0002_0000);
  apply4(a, rd);
  idle(10);
  begin
    logic [511:0] first;
    logic [511:0] second;
    first = expected_msg(BDF_C, 64'h0000_0000_C000_0020, 32'h0000_C002);
    second = expected_msg(BDF_C, 64'h0000_0001_C000_0090, 32'h0000_C009);
    check(msg_c.size() == 2, $sformatf("%0d chassis messages for two rings in one beat",
                                       msg_c.size()));
    if (msg_c.size() == 2) begin
      check((msg_c[0] == first && msg_c[1] == second) ||
            (msg_c[0] == second && msg_c[1] == first), "the two rings' messages");
    end
    msg_c.delete();
  end
  expect32(C, nk_hdr("NK_DB_STATUS"), 32'h8002_0004, "chassis doorbells of both rings");

  // a ring and a pad write from the two lanes of one side, reversed: ring low, pad high
  idle4(a);
  a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h0000_0001);
  a[CH_C_HIGH] = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_PEER", 1)), 32'h0000_0B0B);
  apply4(a, rd);
  expect32(H, nk_hdr("NK_DB_STATUS"), 32'h21, "host doorbell, ring in the low half");
  expect32(H, nk_hdr_at("NK_SPAD_OWN", 1), 32'h0000_0B0B, "host pad, write in the high half");
endtask

// Two local requests per cycle fill the queue to its 64 entries behind a stalled LC, then drain
// in arrival order, lane 0 first, each with its own lane's register data.
task automatic send_lreq2(input bit valid[2], input bit reg_read[2], input logic [63:0] addr[2],
                          input logic [15:0] req_id[2], input logic [9:0] tag[2]);
  @(negedge clk);
  for (int lane = 0; lane < 2; lane++) begin
    lreq_h.valid[lane] = valid[lane];
    lreq_h.reg_read[lane] = reg_read[lane];
    lreq_h.status[lane] = reg_read[lane] ? CPL_SC : CPL_UR;
    lreq_h.hdr[lane] = '0;
    lreq_h.hdr[lane].kind = TK_MRD;
    lreq_h.hdr[lane].fmt_type = FT_MRD32;
    lreq_h.hdr[lane].length = 10'd1;
    lreq_h.hdr[lane].first_be = 4'hF;
    lreq_h.hdr[lane].addr = addr[lane];
    lreq_h.hdr[lane].req_id = req_id[lane];
    lreq_h.hdr[lane].tag = tag[lane];
    reg_h.valid[lane] = valid[lane] && reg_read[lane];
    reg_h.write[lane] = 1'b0;
    reg_h.addr[lane] = addr[lane][15:3];
    reg_h.strb[lane] = addr[lane][2] ? 8'hF0 : 8'h0F;
  end
  @(negedge clk);
  lreq_h.valid = '0;
  reg_h.valid  = '0;
endtask

// one request of the x16 local request test
typedef struct {
  bit reg_read;
  logic [15:0] req_id;
  logic [9:0] tag;
  logic [63:0] addr;
  logic [31:0] data;
} sent_t;

task automatic test_x16_lreq();
  sent_t sent[$];
  logic [63:0] bar;
  logic [31:0] pads[8];
  if (!need_x16()) return;
  bar = 64'h0000_0040_1234_0000;
  for (int i = 0; i < 8; i++) begin
    pads[i] = 32'h5A00_0000 | (i << 8) | i;
    write32(C, nk_hdr_at("NK_SPAD_PEER", i), pads[i]);
  end
  clear_monitors();

  // two rounds: a full fill at two per cycle, then a mix with lone low and high requests
  for (int round = 0; round < 2; round++) begin
    int count;
    lc_ready = 1'b0;
    count = 0;
    while (count < 64) begin
      bit valid[2];
      bit reg_read[2];
      logic [63:0] addr[2];
      logic [15:0] req_id[2];
      logic [9:0] tag[2];
      for (int lane = 0; lane < 2; lane++) begin
        int pad;
        int index;
        index = count + (lane == 1 && valid[0]);
        pad = $urandom_range(0, 7);
        valid[lane] = ((round == 0) ? 1'b1 : 1'($urandom_range(0, 2) != 0)) && index < 64;
        reg_read[lane] = 1'($urandom_range(0, 3) != 0);
        addr[lane] = reg_read[lane] ? bar + 16'(nk_hdr_at("NK_SPAD_OWN", pad)) : 64'h4000_0000;
        req_id[lane] = 16'h0E00 + 16'(index);
        tag[lane] = 10'(sent.size() + index - count);
      end
      send_lreq2(valid, reg_read, addr, req_id, tag);
      for (int lane = 0; lane < 2; lane++) begin
        if (valid[lane]) begin
          sent_t entry;
          entry.reg_read = reg_read[lane];
          entry.req_id = req_id[lane];
          entry.tag = tag[lane];
          entry.addr = addr[lane];
          entry.data = reg_read[lane] ? pads[(addr[lane][15:0] - nk_hdr_at("NK_SPAD_OWN", 0)) / 4] : 0;
          sent.push_back(entry);
          count++;
        end
      end
    end
    idle(2);
    check(u_lreq_h.queue_count == 63,
          $sformatf("round %0d: queue holds %0d with one in LC", round, u_lreq_h.queue_count));
    check(np_credits == 0, "credit released while LC is stalled");

    // drain, with LC stalled now and then
    fork
      begin
        for (int k = 0; k < 400; k++) begin
          @(negedge clk);
          lc_ready = 1'($urandom_range(0, 3) != 0);
        end
        lc_ready = 1'b1;
      end
    join
    idle(4);
    check(cpl_hdr.size() == sent.size(), $sformatf("round %0d: %0d completions for %0d requests",
                                                   round, cpl_hdr.size(), sent.size()));
    foreach (sent[k]) begin
      logic [6:0] lower;
      lower = {sent[k].addr[6:2], 2'b00};
      if (sent[k].reg_read) begin
        expect_cpl(expected_cpl(1, CPL_SC, sent[k].req_id, sent[k].tag, 3'd0, 3'd0, 4, lower, 1),
                   {32'd0, sent[k].data}, 1, $sformatf("round %0d request %0d", round, k));
      end else begin
        expect_cpl(expected_cpl(0, CPL_UR, sent[k].req_id, sent[k].tag, 3'd0, 3'd0, 4, lower, 0),
                   '0, 0, $sformatf("round %0d request %0d", round, k));
      end
    end
    check(np_credits == sent.size(), $sformatf("round %0d: %0d NP credits for %0d requests",
                                               round, np_credits, sent.size()));
    sent.delete();
    clear_monitors();
  end

  // 40 requests behind a stalled LC, then containment: the 39 queued are dropped two a
  // cycle with their credits, and the one in LC is still sent
  lc_ready = 1'b0;
  for (int k = 0; k < 20; k++) begin
    bit valid[2];
    bit reg_read[2];
    logic [63:0] addr[2];
    logic [15:0] req_id[2];
    logic [9:0] tag[2];
    for (int lane = 0; lane < 2; lane++) begin
      valid[lane] = 1'b1;
      reg_read[lane] = 1'b0;
      addr[lane] = 64'h4000_0000;
      req_id[lane] = 16'h0F00 + 16'(2 * k + lane);
      tag[lane] = 10'(2 * k + lane);
    end
    send_lreq2(valid, reg_read, addr, req_id, tag);
  end
  idle(2);
  check(u_lreq_h.queue_count == 39, $sformatf("%0d queued before containment",
                                              u_lreq_h.queue_count));
  @(negedge clk);
  lreq_contained = 1'b1;
  idle(2);
  check(lreq_flush_busy, "discard busy with requests queued");
  idle(19);
  check(!lreq_flush_busy, "39 requests dropped within 21 cycles");
  // each credit is released in the cycle after its drop
  idle(1);
  check(np_credits == 39, $sformatf("%0d credits for 39 dropped requests", np_credits));
  @(negedge clk);
  lc_ready = 1'b1;
  idle(4);
  check(cpl_hdr.size() == 1, $sformatf("%0d completions after containment, expected 1",
                                       cpl_hdr.size()));
  expect_cpl(expected_cpl(0, CPL_UR, 16'h0F00, 10'h000, 3'd0, 3'd0, 4, 7'h00, 0), '0, 0,
             "completion offered before containment");
  check(np_credits == 40, "credit of the completion offered before containment");
  @(negedge clk);
  lreq_contained = 1'b0;
endtask

// Two error events per source per cycle: the first-error log takes the low half of the lowest
// source, counters count both, and each lane's event sets its status bit.
task automatic test_x16_errors();
  if (!need_x16()) return;

  // one source, both lanes, two types
  @(negedge clk);
  tb_events[ERR_SRC_RX_C][0] = '{valid: 1'b1, etype: ERR_UR_RID, side: SIDE_C,
                                 hdr: 128'h10, default: '0};
  tb_events[ERR_SRC_RX_C][1] = '{valid: 1'b1, etype: ERR_UR_WIN_MISS, side: SIDE_C,
                                 hdr: 128'h11, default: '0};
  @(negedge clk);
  tb_events = '0;
  idle(3);
  expect32(H, nk_hdr("NK_ERR_STATUS"), 32'h3, "both lanes' types");
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_0100 | 32'(ERR_UR_RID),
           "low half logged first");
  expect32(H, nk_hdr_at("NK_ERR_FIRST_HDR", 0), 32'h10, "low half's header");
  check(pulses[C][1] == 1 && pulses[H][1] == 0, "one non-fatal pulse for two reports");
  check(irq_error_count[C] == 1, "one error interrupt for two reports");

  // re-arm; a high-half event of a lower source beats a low-half event of a higher one
  write32(H, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_0000);
  write32(H, nk_hdr("NK_ERR_STATUS"), 32'hFFFF_FFFF);
  for (int t = 0; t < 19; t++) write32(H, nk_hdr_at("NK_ERR_CNT", t), 0);
  clear_monitors();
  @(negedge clk);
  tb_events[ERR_SRC_RX_H][1] = '{valid: 1'b1, etype: ERR_MALFORMED, side: SIDE_H,
                                 hdr: 128'h21, default: '0};
  tb_events[ERR_SRC_XLAT_H][0] = '{valid: 1'b1, etype: ERR_UR_WIN_MISS, side: SIDE_H,
                                   hdr: 128'h22, default: '0};
  @(negedge clk);
  tb_events = '0;
  idle(3);
  expect32(C, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_0000 | 32'(ERR_MALFORMED),
           "lower source's high half first");
  expect32(C, nk_hdr_at("NK_ERR_FIRST_HDR", 0), 32'h21, "its header");

  // every source on both lanes in one cycle with one type: the count takes all 22
  write32(H, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_0000);
  write32(H, nk_hdr("NK_ERR_STATUS"), 32'hFFFF_FFFF);
  @(negedge clk);
  for (int s = 0; s < NUM_ERR_SRC; s++) begin
    for (int lane = 0; lane < 2; lane++) begin
      tb_events[s][lane] = '{valid: 1'b1, etype: ERR_CPL_LATE, side: side_e'(lane),
                             hdr: 128'(16 * s + lane), default: '0};
    end
  end
  // the register block drives its own lane 0, which stays quiet here
  tb_events[ERR_SRC_REGS][0] = '0;
  @(negedge clk);
  tb_events = '0;
  idle(3);
  expect32(H, nk_hdr_at("NK_ERR_CNT", int'(ERR_CPL_LATE)), 2 * NUM_ERR_SRC - 1,
           "every source and lane counted");
  expect32(H, nk_hdr_at("NK_ERR_FIRST_HDR", 0), 32'h0, "source 0 lane 0 logged");
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_0000 | 32'(ERR_CPL_LATE),
           "type and side of source 0 lane 0");

  // two cycles of two events: the count grows by two a cycle, the log keeps the first
  write32(H, nk_hdr_at("NK_ERR_CNT", int'(ERR_CPL_LATE)), 0);
  for (int cycle = 0; cycle < 2; cycle++) begin
    @(negedge clk);
    tb_events[ERR_SRC_EGR_C][0] = '{valid: 1'b1, etype: ERR_CPL_LATE, side: SIDE_C,
                                    hdr: 128'h40 + cycle, default: '0};
    tb_events[ERR_SRC_EGR_C][1] = '{valid: 1'b1, etype: ERR_CPL_LATE, side: SIDE_C,
                                    hdr: 128'h50 + cycle, default: '0};
  end
  @(negedge clk);
  tb_events = '0;
  idle(3);
  expect32(H, nk_hdr_at("NK_ERR_CNT", int'(ERR_CPL_LATE)), 4, "two a cycle for two cycles");
  expect32(H, nk_hdr_at("NK_ERR_FIRST_HDR", 0), 32'h0, "log kept while armed");

  // a masked low half leaves the log to the high half
  write32(H, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_0000);
  write32(H, nk_hdr("NK_ERR_MASK"), 32'h1 << int'(ERR_CPL_STATUS));
  @(negedge clk);
  tb_events[ERR_SRC_NPT_OUT][0] = '{valid: 1'b1, etype: ERR_CPL_STATUS, side: SIDE_H,
                                    hdr: 128'h61, default: '0};
  tb_events[ERR_SRC_NPT_OUT][1] = '{valid: 1'b1, etype: ERR_CPL_UNEXPECTED, side: SIDE_H,
                                    hdr: 128'h62, default: '0};
  @(negedge clk);
  tb_events = '0;
  idle(3);
  expect32(H, nk_hdr_at("NK_ERR_FIRST_HDR", 0), 32'h62, "masked low half skipped");

  // status and counter clears, and a CONTAIN write, seen by higher channels of their cycle
  begin
    access_t a[4];
    logic [63:0] rd[4];
    write32(H, nk_hdr("NK_ERR_MASK"), 0);
    write32(H, nk_hdr_at("NK_ERR_CNT", 0), 0);
    write32(H, nk_hdr_at("NK_ERR_CNT", 1), 0);
    @(negedge clk);
    tb_events[ERR_SRC_RX_H][0] = '{valid: 1'b1, etype: ERR_UR_WIN_MISS, side: SIDE_H,
                                   hdr: '0, default: '0};
    tb_events[ERR_SRC_RX_H][1] = '{valid: 1'b1, etype: ERR_UR_RID, side: SIDE_H,
                                   hdr: '0, default: '0};
    @(negedge clk);
    tb_events = '0;
    idle(3);
    idle4(a);
    a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_ERR_STATUS")), 32'h1);
    a[CH_H_HIGH] = dword_access(1'b0, 16'(nk_hdr("NK_ERR_STATUS")), 0);
    a[CH_C_LOW] = dword_access(1'b1, 16'(nk_hdr_at("NK_ERR_CNT", 1)), 0);
    a[CH_C_HIGH] = dword_access(1'b0, 16'(nk_hdr_at("NK_ERR_CNT", 1)), 0);
    apply4(a, rd);
    check(rd[CH_H_HIGH][1:0] == 2'b10, $sformatf("ERR_STATUS after a lower clear: %b",
                                                 rd[CH_H_HIGH][1:0]));
    check(rd[CH_C_HIGH][63:32] == 0, "ERR_CNT after a lower clear");
    expect32(H, nk_hdr_at("NK_ERR_CNT", 0), 1, "the other counter of the qword kept");

    idle4(a);
    a[CH_H_LOW] = dword_access(1'b0, 16'(nk_hdr("NK_STATUS")), 0);
    a[CH_H_HIGH] = dword_access(1'b1, 16'(nk_hdr("NK_ERR_CONTAIN")),
                                nk_hdr("NK_ERR_CONTAIN_C_MASK"));
    a[CH_C_LOW] = dword_access(1'b0, 16'(nk_hdr("NK_STATUS")), 0);
    a[CH_C_HIGH] = dword_access(1'b0, 16'(nk_hdr("NK_ERR_CONTAIN")), 0);
    apply4(a, rd);
    check((rd[CH_H_LOW][31:0] & nk_hdr("NK_STATUS_C_CONTAINED_MASK")) == 0,
          "STATUS before the CONTAIN write");
    check((rd[CH_C_LOW][31:0] & nk_hdr("NK_STATUS_C_CONTAINED_MASK")) != 0,
          "STATUS after a lower CONTAIN write");
    check(rd[CH_C_HIGH][31:0] == nk_hdr("NK_ERR_CONTAIN_C_MASK"),
          $sformatf("CONTAIN after a lower write: %h", rd[CH_C_HIGH][31:0]));
    expect32(H, nk_hdr("NK_ERR_CONTAIN"), nk_hdr("NK_ERR_CONTAIN_C_MASK"), "C contained");
    flush_busy = '0;
    idle(16);
    write32(H, nk_hdr("NK_ERR_CONTAIN"), 0);
    idle(2);
    expect32(H, nk_hdr("NK_ERR_CONTAIN"), 0, "C released");
  end

  // a clear of the log in a low channel, and a read of it in a high one of the same cycle
  write32(H, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_0000);
  @(negedge clk);
  tb_events[ERR_SRC_EGR_H][0] = '{valid: 1'b1, etype: ERR_BME_DROP, side: SIDE_H,
                                  hdr: 128'h71, default: '0};
  @(negedge clk);
  tb_events = '0;
  idle(3);
  expect32(H, nk_hdr_at("NK_ERR_FIRST_HDR", 0), 32'h71, "logged before the clear");
  begin
    access_t a[4];
    logic [63:0] rd[4];
    idle4(a);
    a[CH_H_LOW] = dword_access(1'b1, 16'(nk_hdr("NK_ERR_FIRST_INFO")), 32'h8000_0000);
    a[CH_H_HIGH] = dword_access(1'b0, 16'(nk_hdr("NK_ERR_FIRST_INFO")), 0);
    a[CH_C_LOW] = dword_access(1'b0, 16'(nk_hdr_at("NK_ERR_FIRST_HDR", 0)), 0);
    apply4(a, rd);
    check(rd[CH_H_HIGH][31:0] == 0, "FIRST_INFO read after a lower clear");
    check(rd[CH_C_LOW][31:0] == 0, "FIRST_HDR read after a lower clear");
  end
endtask
