// Test sequences of the register unit testbench. Expected values are taken from the register
// map; offsets and masks come from the software header.

// map offsets, typed in from the register map
task automatic test_header();
  check(nk_hdr("NK_ID") == 32'h0000, "ID offset");
  check(nk_hdr("NK_ID_VALUE") == 32'h4E4B_0102, "ID value");
  check(nk_hdr("NK_ID_MAJOR_MASK") == 32'h0000_FF00 && nk_hdr("NK_ID_MAJOR_SHIFT") == 8,
        "ID major version field");
  check(nk_hdr("NK_ID_MINOR_MASK") == 32'h0000_00FF && nk_hdr("NK_ID_MINOR_SHIFT") == 0,
        "ID minor version field");
  check(nk_hdr("NK_BUILD") == 32'h0004, "BUILD offset");
  check(nk_hdr("NK_STATUS") == 32'h0008, "STATUS offset");
  check(nk_hdr("NK_STATUS_H_CONTAINED_MASK") == 32'h10, "STATUS H contained bit");
  check(nk_hdr("NK_STATUS_C_CONTAINED_MASK") == 32'h20, "STATUS C contained bit");
  check(nk_hdr("NK_STATUS_MRRS_MISMATCH_MASK") == 32'h08, "STATUS MRRS bit");
  check(nk_hdr_at("NK_CNT_H", 0) == 32'h0100, "H counter 0");
  check(nk_hdr_at("NK_CNT_H", 7) == 32'h011C, "H counter 7");
  check(nk_hdr_at("NK_CNT_C", 0) == 32'h0140, "C counter 0");
  check(nk_hdr_at("NK_CNT_C", 7) == 32'h015C, "C counter 7");
  check(nk_hdr("NK_CNT_LOCAL_CPL") == 7, "LOCAL_CPL index");
  check(nk_hdr_at("NK_WIN_H", 3) + nk_hdr("NK_WIN_CTRL") == 32'h0478, "H window 3 CTRL");
  check(nk_hdr_at("NK_WIN_C", 7) + nk_hdr("NK_WIN_WSTATUS") == 32'h08FC, "C window 7 WSTATUS");
  check(nk_hdr_at("NK_RID_H", 31) == 32'h067C, "H requester-ID entry 31");
  check(nk_hdr_at("NK_XCTRL_C", 0) == 32'h0A84, "C XCTRL");
  check(nk_hdr("NK_NPT_H") == 32'h0C00 && nk_hdr("NK_NPT_C") == 32'h0D00, "tracker blocks");
  check(nk_hdr("NK_NPT_TMO_CNT") == 32'h14, "TMO_CNT offset");
  check(nk_hdr("NK_ERR_STATUS") == 32'h1000 && nk_hdr("NK_ERR_MASK") == 32'h1004, "ERR offsets");
  check(nk_hdr("NK_ERR_FIRST_INFO") == 32'h1010, "FIRST_INFO offset");
  check(nk_hdr_at("NK_ERR_FIRST_HDR", 3) == 32'h102C, "FIRST_HDR3 offset");
  check(nk_hdr_at("NK_ERR_CNT", 16) == 32'h1080, "ERR_CNT 16 offset");
  check(nk_hdr("NK_ERR_CONTAIN") == 32'h10C0, "CONTAIN offset");
  check(nk_hdr("NK_ERR_FIRST_INFO_VALID_MASK") == 32'h8000_0000, "FIRST_INFO valid");
  check(nk_hdr("NK_ERR_FIRST_INFO_SIDE_SHIFT") == 8, "FIRST_INFO side");
  check(nk_hdr("NK_ERR_CONTAIN_FATAL_C_MASK") == 32'h20, "CONTAIN fatal C");
  check(nk_hdr("NK_NUM_ERR_TYPES") == NUM_ERR_TYPES, "error type count");
  check(nk_hdr("NK_ERRT_CPL_MISMATCH") == 16 && nk_hdr("NK_ERRT_LINK_DOWN") == 15, "error types");
  check(nk_hdr("NK_TRK_CTRL") == 32'h2000 && nk_hdr("NK_TRK_DISCARD_CNT") == 32'h206C,
        "tracker offsets");
  check(nk_hdr("NK_DB_STATUS") == 32'h3000 && nk_hdr("NK_DB_MASK") == 32'h3004 && nk_hdr(
        "NK_DB_RING") == 32'h3008, "doorbell offsets");
  check(nk_hdr_at("NK_SPAD_OWN", 7) == 32'h303C && nk_hdr_at("NK_SPAD_PEER", 0) == 32'h3040,
        "scratchpad offsets");
  check(nk_hdr_at("NK_MSIX_ENTRY", 31) + nk_hdr("NK_MSIX_VCTRL") == 32'h41FC, "vector 31 VCTRL");
  check(nk_hdr("NK_MSIX_PBA") == 32'h4800, "PBA offset");
  check(nk_hdr_at("NK_MSIX_SRC_VEC", 5) == 32'h4914, "source 5 vector");
  check(nk_hdr_at("NK_MSIX_DB_VEC", 31) == 32'h49FC, "doorbell 31 vector");
  check(nk_hdr("NK_IRQ_ERROR") == 4 && nk_hdr("NK_IRQ_CONTAIN") == 5, "interrupt sources");
  check(nk_hdr("NK_IRQ_EPOCH_G1") == 6 && nk_hdr("NK_NUM_IRQ_SRC") == NUM_IRQ_SRC,
        "guest epoch sources");
  check(nk_hdr("NK_TRK_BANK_STRIDE") == 32'h100 && nk_hdr("NK_TRK_GUEST_EN") == 32'h2800
            && nk_hdr("NK_TRK_GUEST_DRAINING") == 32'h2814, "tracker guest registers");
  check(nk_hdr("NK_TRK_OVF") == 32'h205C && nk_hdr("NK_TRK_OVF_POOL_FULL_MASK") == 32'h10
            && nk_hdr("NK_TRK_OVF_POOL_FULL_SHIFT") == 4, "TRK_OVF pool full");
  check(nk_hdr("NK_ERRT_UR_PASID") == 17 && nk_hdr("NK_ERRT_UR_PREFIX") == 18, "prefix error types");
  check(nk_hdr_at("NK_PASID_VALID_H", 0) == 32'h0688, "H PASID_VALID");
  check(nk_hdr("NK_XCTRL_PASID_EN_MASK") == 32'h2, "XCTRL PASID enable");
  check(nk_hdr_at("NK_PASID_ENTRY_H", 31) + nk_hdr("NK_PASID_XLAT") == 32'h51F8, "H PASID 31");
  check(nk_hdr_at("NK_PASID_ENTRY_C", 0) + nk_hdr("NK_PASID_RID") == 32'h5204, "C PASID 0");
  check(nk_hdr("NK_PASID_SRC") == 0, "PASID_SRC offset");
  check(nk_hdr("NK_WIN_CTRL_GUEST_MASK") == 32'h0007_0000, "CTRL guest");
  check(nk_hdr("NK_PASID_XLAT_GUEST_MASK") == 32'h0700_0000, "PASID guest");
endtask

// offsets that no register uses
logic [15:0] unmapped_offsets[] = '{
    16'h000C,
    16'h0010,
    16'h00FC,
    16'h0120,
    16'h0160,
    16'h01FC,
    16'h0200,
    16'h03FC,
    16'h0E00,
    16'h0FFC,
    16'h1008,
    16'h1014,
    16'h1030,
    16'h1084,
    16'h10C4,
    16'h1100,
    16'h1FFC,
    16'h2900,
    16'h2FFC,
    16'h300C,
    16'h3010,
    16'h301C,
    16'h3060,
    16'h3100,
    16'h3FFC,
    16'h4200,
    16'h4804,
    16'h4934,
    16'h4A00,
    16'h5400,
    16'h8000,
    16'hFFFC
};

// reset values from the map, on both sides
task automatic check_reset_values(input int side);
  expect32(side, nk_hdr("NK_ID"), 32'h4E4B_0102, "ID");
  expect32(side, nk_hdr("NK_BUILD"), nk_hdr("NK_BUILD_TRACKER_MASK") | nk_hdr("NK_BUILD_SEGMENT_MASK") |
                                      ((LANES > 1) ? nk_hdr("NK_BUILD_X16_MASK") : 32'h0), "BUILD");
  expect32(side, nk_hdr("NK_STATUS"), 32'h3, "STATUS");
  for (int k = 0; k < 8; k++) begin
    expect32(side, nk_hdr_at("NK_CNT_H", k), 0, "H counter");
    expect32(side, nk_hdr_at("NK_CNT_C", k), 0, "C counter");
  end
  expect32(side, nk_hdr("NK_ERR_STATUS"), 0, "ERR_STATUS");
  expect32(side, nk_hdr("NK_ERR_MASK"), 0, "ERR_MASK");
  expect32(side, nk_hdr("NK_ERR_FIRST_INFO"), 0, "FIRST_INFO");
  for (int i = 0; i < 4; i++) expect32(side, nk_hdr_at("NK_ERR_FIRST_HDR", i), 0, "FIRST_HDR");
  for (int t = 0; t < NUM_ERR_TYPES; t++) expect32(side, nk_hdr_at("NK_ERR_CNT", t), 0, "ERR_CNT");
  expect32(side, nk_hdr("NK_ERR_CONTAIN"), 0, "CONTAIN");
  expect32(side, nk_hdr("NK_DB_STATUS"), 0, "DB_STATUS");
  expect32(side, nk_hdr("NK_DB_MASK"), 0, "DB_MASK");
  expect32(side, nk_hdr("NK_DB_RING"), 0, "DB_RING");
  for (int i = 0; i < 8; i++) begin
    expect32(side, nk_hdr_at("NK_SPAD_OWN", i), 0, "SPAD_OWN");
    expect32(side, nk_hdr_at("NK_SPAD_PEER", i), 0, "SPAD_PEER");
  end
  for (int v = 0; v < 32; v++) begin
    logic [15:0] entry;
    entry = 16'(nk_hdr_at("NK_MSIX_ENTRY", v));
    expect32(side, entry + 16'(nk_hdr("NK_MSIX_ADDR_LO")), 0, "MSI-X ADDR_LO");
    expect32(side, entry + 16'(nk_hdr("NK_MSIX_ADDR_HI")), 0, "MSI-X ADDR_HI");
    expect32(side, entry + 16'(nk_hdr("NK_MSIX_DATA")), 0, "MSI-X DATA");
    expect32(side, entry + 16'(nk_hdr("NK_MSIX_VCTRL")), 1, "MSI-X VCTRL");
  end
  expect32(side, nk_hdr("NK_MSIX_PBA"), 0, "PBA");
  for (int s = 0; s < NUM_IRQ_SRC; s++) begin
    expect32(side, nk_hdr_at("NK_MSIX_SRC_VEC", s), s, "source vector");
  end
  for (int i = 0; i < 32; i++) expect32(side, nk_hdr_at("NK_MSIX_DB_VEC", i), i, "doorbell vector");

  // unmapped offsets
  foreach (unmapped_offsets[k]) expect32(side, unmapped_offsets[k], 0, "unmapped");
endtask

task automatic test_reset();
  logic [63:0] rd_h;
  logic [63:0] rd_c;

  check_reset_values(H);
  check_reset_values(C);

  // the build without tracker and segment table
  expect32(H, nk_hdr("NK_BUILD"), (LANES > 1) ? nk_hdr("NK_BUILD_X16_MASK") : 32'h0, "lite BUILD", 1'b1);
  expect32(C, nk_hdr("NK_TRK_CTRL"), 32'h0, "lite tracker", 1'b1);
  expect32(H, nk_hdr("NK_TRK_DISCARD_CNT"), 32'h0, "lite tracker", 1'b1);
  check(lite_trk_requests == 0, "lite build sent a tracker request");

  // reset in mid-traffic, then an access in the first cycle after it
  fork
    begin
      for (int k = 0; k < 40; k++) begin
        apply(dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", k % 8)), 32'hFFFF_0000 | k),
              dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h1 << (k % 32)), rd_h, rd_c);
      end
    end
    begin
      for (int k = 0; k < 40; k++) begin
        @(negedge clk);
        cnt_h = cnt_event_t'(8'hFF);
        cnt_c = cnt_event_t'(8'h0F);
      end
      cnt_h = '0;
      cnt_c = '0;
    end
    begin
      idle(23);
      rst_n = 1'b0;
    end
  join
  rst_n = 1'b1;

  // first cycle out of reset
  begin
    logic [31:0] data;
    reg_h.valid = 1'b1;
    reg_h.write = 1'b0;
    reg_h.addr  = 13'(nk_hdr_at("NK_SPAD_OWN", 0) >> 3);
    reg_h.strb  = 8'h0F;
    reg_c.valid = 1'b1;
    reg_c.write = 1'b0;
    reg_c.addr  = 13'(nk_hdr("NK_DB_STATUS") >> 3);
    reg_c.strb  = 8'h0F;
    @(negedge clk);
    reg_h.valid = 1'b0;
    reg_c.valid = 1'b0;
    check(reg_h.rdata[0][31:0] == 0, "scratchpad after mid-traffic reset");
    check(reg_c.rdata[0][31:0] == 0, "doorbells after mid-traffic reset");
  end
  check_reset_values(H);
  check_reset_values(C);
endtask

// access types
task automatic check_rw(input int side, input logic [15:0] offset, input logic [31:0] mask,
                        input string what);
  logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'hA5A5_5A5A, 32'h5A5A_A5A5, 32'h0};
  foreach (patterns[k]) begin
    write32(side, offset, patterns[k]);
    expect32(side, offset, patterns[k] & mask, what);
  end
endtask

task automatic check_ro(input int side, input logic [15:0] offset, input string what);
  logic [31:0] initial_value;
  read32(side, offset, initial_value);
  write32(side, offset, 32'hFFFF_FFFF);
  expect32(side, offset, initial_value, what);
  write32(side, offset, 32'h0);
  expect32(side, offset, initial_value, what);
endtask

task automatic test_access();
  for (int side = 0; side < 2; side++) begin
    check_ro(side, nk_hdr("NK_ID"), "ID is RO");
    check_ro(side, nk_hdr("NK_BUILD"), "BUILD is RO");
    check_ro(side, nk_hdr("NK_STATUS"), "STATUS is RO");
    check_ro(side, nk_hdr("NK_MSIX_PBA"), "PBA is RO");
    for (int i = 0; i < 4; i++) check_ro(side, nk_hdr_at("NK_ERR_FIRST_HDR", i), "FIRST_HDR is RO");
    check_rw(side, nk_hdr("NK_DB_MASK"), 32'hFFFF_FFFF, "DB_MASK is RW");
    check_rw(side, nk_hdr("NK_ERR_MASK"), nk_hdr("NK_ERR_TYPES_MASK"), "ERR_MASK is RW");
    for (int i = 0; i < 8; i++) check_rw(side, nk_hdr_at("NK_SPAD_OWN", i), '1, "SPAD_OWN is RW");
    for (int i = 0; i < 8; i++) check_rw(side, nk_hdr_at("NK_SPAD_PEER", i), '1, "SPAD_PEER is RW");
    for (int v = 0; v < 32; v += 7) begin
      logic [15:0] entry;
      entry = 16'(nk_hdr_at("NK_MSIX_ENTRY", v));
      check_rw(side, entry + 16'(nk_hdr("NK_MSIX_ADDR_LO")), nk_hdr("NK_MSIX_ADDR_LO_ADDR_MASK"),
               "ADDR_LO is RW");
      check_rw(side, entry + 16'(nk_hdr("NK_MSIX_ADDR_HI")), '1, "ADDR_HI is RW");
      check_rw(side, entry + 16'(nk_hdr("NK_MSIX_DATA")), '1, "DATA is RW");
      check_rw(side, entry + 16'(nk_hdr("NK_MSIX_VCTRL")), nk_hdr("NK_MSIX_VCTRL_MASKED_MASK"),
               "VCTRL is RW");
    end
    for (int s = 0; s < NUM_IRQ_SRC; s++) begin
      check_rw(side, nk_hdr_at("NK_MSIX_SRC_VEC", s), nk_hdr("NK_MSIX_VEC_VECTOR_MASK"),
               "source vector is RW");
    end
    for (int i = 0; i < 32; i += 5) begin
      check_rw(side, nk_hdr_at("NK_MSIX_DB_VEC", i), nk_hdr("NK_MSIX_VEC_VECTOR_MASK"),
               "doorbell vector is RW");
    end
    // only the fatal enables of CONTAIN keep what is written to them
    write32(side, nk_hdr("NK_ERR_CONTAIN"), nk_hdr("NK_ERR_CONTAIN_FATAL_H_MASK") | nk_hdr(
            "NK_ERR_CONTAIN_FATAL_C_MASK"));
    expect32(side, nk_hdr("NK_ERR_CONTAIN"), 32'h30, "CONTAIN fatal enables");
    write32(side, nk_hdr("NK_ERR_CONTAIN"), 0);
    expect32(side, nk_hdr("NK_ERR_CONTAIN"), 0, "CONTAIN cleared");
    // write-only ring reads zero
    write32(side, nk_hdr("NK_DB_RING"), 32'h8000_0001);
    expect32(side, nk_hdr("NK_DB_RING"), 0, "DB_RING reads 0");
    // W1C doorbell status: the ring above set bits 31 and 0 of the peer
    expect32(1 - side, nk_hdr("NK_DB_STATUS"), 32'h8000_0001, "ring sets peer status");
    write32(1 - side, nk_hdr("NK_DB_STATUS"), 32'h0000_0001);
    expect32(1 - side, nk_hdr("NK_DB_STATUS"), 32'h8000_0000, "W1C clears one bit");
    write32(1 - side, nk_hdr("NK_DB_STATUS"), 32'h0);
    expect32(1 - side, nk_hdr("NK_DB_STATUS"), 32'h8000_0000, "W1C zero keeps bits");
    write32(1 - side, nk_hdr("NK_DB_STATUS"), 32'hFFFF_FFFF);
    expect32(1 - side, nk_hdr("NK_DB_STATUS"), 32'h0, "W1C all");
    // the peer's own status cannot be written by a ring from itself
    expect32(side, nk_hdr("NK_DB_STATUS"), 32'h0, "own status untouched by own ring");
  end

  // two-dword accesses, aligned to 8 bytes
  begin
    logic [63:0] rd_h;
    logic [63:0] rd_c;
    access_t a;
    a = dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 4)), 0);
    a.strb = 8'hFF;
    a.wdata = 64'h0123_4567_89AB_CDEF;
    apply(a, no_access(), rd_h, rd_c);
    a.write = 1'b0;
    apply(a, no_access(), rd_h, rd_c);
    check(rd_h == 64'h0123_4567_89AB_CDEF, "two-dword scratchpad read");
    expect32(H, nk_hdr_at("NK_SPAD_OWN", 4), 32'h89AB_CDEF, "SPAD_OWN 4 low dword");
    expect32(H, nk_hdr_at("NK_SPAD_OWN", 5), 32'h0123_4567, "SPAD_OWN 5 high dword");
    a = dword_access(1'b0, 16'(nk_hdr("NK_ID")), 0);
    a.strb = 8'hFF;
    apply(no_access(), a, rd_h, rd_c);
    check(rd_c == {(LANES > 1) ? 32'h7 : 32'h3, 32'h4E4B_0102}, "two-dword ID and BUILD read");
  end
endtask

// side banks
task automatic test_banks();
  logic [63:0] rd_h;
  logic [63:0] rd_c;

  for (int i = 0; i < 8; i++) begin
    write32(H, nk_hdr_at("NK_SPAD_OWN", i), 32'h1100_0000 + i);
    write32(C, nk_hdr_at("NK_SPAD_OWN", i), 32'hCC00_0000 + i);
  end
  for (int i = 0; i < 8; i++) begin
    expect32(H, nk_hdr_at("NK_SPAD_PEER", i), 32'hCC00_0000 + i, "H sees C scratchpad");
    expect32(C, nk_hdr_at("NK_SPAD_PEER", i), 32'h1100_0000 + i, "C sees H scratchpad");
    expect32(H, nk_hdr_at("NK_SPAD_OWN", i), 32'h1100_0000 + i, "H own scratchpad");
  end
  write32(C, nk_hdr_at("NK_SPAD_PEER", 6), 32'hDEAD_0006);
  expect32(H, nk_hdr_at("NK_SPAD_OWN", 6), 32'hDEAD_0006, "C writes H scratchpad");
  expect32(C, nk_hdr_at("NK_SPAD_OWN", 6), 32'hCC00_0006, "C own scratchpad kept");

  // both sides write one scratchpad in one cycle: the host goes first
  apply(dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 2)), 32'hAAAA_0002), dword_access(
        1'b1, 16'(nk_hdr_at("NK_SPAD_PEER", 2)), 32'hBBBB_0002), rd_h, rd_c);
  expect32(H, nk_hdr_at("NK_SPAD_OWN", 2), 32'hBBBB_0002, "chassis write applied last");
  // and a read in the same cycle as the other side's write sees the old value
  apply(dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 3)), 32'hAAAA_0003), dword_access(
        1'b0, 16'(nk_hdr_at("NK_SPAD_PEER", 3)), 0), rd_h, rd_c);
  check(rd_c[63:32] == 32'h1100_0003, "read sees the value from before the cycle");
  // both halves of one scratchpad pair in one cycle
  apply(dword_access(1'b1, 16'(nk_hdr_at("NK_SPAD_OWN", 0)), 32'h0000_AAAA), dword_access(
        1'b1, 16'(nk_hdr_at("NK_SPAD_PEER", 1)), 32'h0000_BBBB), rd_h, rd_c);
  expect32(H, nk_hdr_at("NK_SPAD_OWN", 0), 32'h0000_AAAA, "pair low half");
  expect32(H, nk_hdr_at("NK_SPAD_OWN", 1), 32'h0000_BBBB, "pair high half");

  // masks and tables per side
  write32(H, nk_hdr("NK_DB_MASK"), 32'h1234_5678);
  expect32(C, nk_hdr("NK_DB_MASK"), 0, "C DB_MASK is its own");
  write32(C, nk_hdr_at("NK_MSIX_ENTRY", 9) + nk_hdr("NK_MSIX_DATA"), 32'hC0DE_0009);
  expect32(H, nk_hdr_at("NK_MSIX_ENTRY", 9) + nk_hdr("NK_MSIX_DATA"), 0, "H table is its own");
  expect32(C, nk_hdr_at("NK_MSIX_ENTRY", 9) + nk_hdr("NK_MSIX_DATA"), 32'hC0DE_0009,
           "C table entry");
  write32(H, nk_hdr_at("NK_MSIX_DB_VEC", 3), 17);
  expect32(C, nk_hdr_at("NK_MSIX_DB_VEC", 3), 3, "C vector map is its own");

  // shared blocks look the same from both sides
  write32(C, nk_hdr("NK_ERR_MASK"), 32'h0000_0F0F);
  expect32(H, nk_hdr("NK_ERR_MASK"), 32'h0000_0F0F, "ERR_MASK shared");
endtask

// routing to the other owners
task automatic check_route(input int side, input logic [15:0] offset, input int stub,
                           input logic [7:0] block);
  logic [31:0] data;
  logic [63:0] expected;
  int unsigned writes_seen;
  writes_seen = stub_writes(stub, side);
  write32(side, offset, 32'hFACE_0000 | offset);
  idle(1);
  check(stub_writes(stub, side) == writes_seen + 1, $sformatf(
        "write to 0x%04h from side %0d did not reach block %0d", offset, side, stub));
  check(stub_last_addr(stub, side) == offset[15:3], "routed write address");
  check(stub_last_wdata(stub, side) == {2{32'hFACE_0000 | 32'(offset)}}, "routed write data");
  check(stub_last_strb(stub, side) == (offset[2] ? 8'hF0 : 8'h0F), "routed write strobes");
  read32(side, offset, data);
  expected = {block, 8'(side), 16'h5A5A, 19'd0, offset[15:3]};
  check(data == (offset[2] ? expected[63:32] : expected[31:0]), $sformatf(
        "read of 0x%04h from side %0d: 0x%08h", offset, side, data));
endtask

function automatic int unsigned stub_writes(input int stub, input int side);
  case (stub)
    0: return u_stub_xlat_h.writes[side * LANES];
    1: return u_stub_xlat_c.writes[side * LANES];
    2: return u_stub_npt_h.writes[side * LANES];
    3: return u_stub_npt_c.writes[side * LANES];
    default: return u_stub_trk.writes[side * LANES];
  endcase
endfunction

function automatic logic [12:0] stub_last_addr(input int stub, input int side);
  case (stub)
    0: return u_stub_xlat_h.last_addr[side * LANES];
    1: return u_stub_xlat_c.last_addr[side * LANES];
    2: return u_stub_npt_h.last_addr[side * LANES];
    3: return u_stub_npt_c.last_addr[side * LANES];
    default: return u_stub_trk.last_addr[side * LANES];
  endcase
endfunction

function automatic logic [63:0] stub_last_wdata(input int stub, input int side);
  case (stub)
    0: return u_stub_xlat_h.last_wdata[side * LANES];
    1: return u_stub_xlat_c.last_wdata[side * LANES];
    2: return u_stub_npt_h.last_wdata[side * LANES];
    3: return u_stub_npt_c.last_wdata[side * LANES];
    default: return u_stub_trk.last_wdata[side * LANES];
  endcase
endfunction

function automatic logic [7:0] stub_last_strb(input int stub, input int side);
  case (stub)
    0: return u_stub_xlat_h.last_strb[side * LANES];
    1: return u_stub_xlat_c.last_strb[side * LANES];
    2: return u_stub_npt_h.last_strb[side * LANES];
    3: return u_stub_npt_c.last_strb[side * LANES];
    default: return u_stub_trk.last_strb[side * LANES];
  endcase
endfunction

function automatic int unsigned stub_total();
  int unsigned total;
  total = 0;
  for (int s = 0; s < CHANNELS; s++) begin
    total += u_stub_xlat_h.writes[s] + u_stub_xlat_h.reads[s];
    total += u_stub_xlat_c.writes[s] + u_stub_xlat_c.reads[s];
    total += u_stub_npt_h.writes[s] + u_stub_npt_h.reads[s];
    total += u_stub_npt_c.writes[s] + u_stub_npt_c.reads[s];
    total += u_stub_trk.writes[s] + u_stub_trk.reads[s];
  end
  return total;
endfunction

task automatic test_route();
  int unsigned touched;
  for (int side = 0; side < 2; side++) begin
    check_route(side, nk_hdr("NK_XLAT_H"), 0, 8'h41);
    check_route(side, nk_hdr_at("NK_WIN_H", 7) + nk_hdr("NK_WIN_WSTATUS"), 0, 8'h41);
    check_route(side, nk_hdr_at("NK_RID_H", 5), 0, 8'h41);
    check_route(side, 16'h07FC, 0, 8'h41);
    check_route(side, nk_hdr("NK_XLAT_C"), 1, 8'h42);
    check_route(side, nk_hdr_at("NK_XCTRL_C", 0), 1, 8'h42);
    check_route(side, 16'h0BFC, 1, 8'h42);
    check_route(side, nk_hdr("NK_PASID_H"), 0, 8'h41);
    check_route(side, nk_hdr_at("NK_PASID_ENTRY_H", 31) + nk_hdr("NK_PASID_XLAT"), 0, 8'h41);
    check_route(side, 16'h51FC, 0, 8'h41);
    check_route(side, nk_hdr("NK_PASID_C"), 1, 8'h42);
    check_route(side, nk_hdr_at("NK_PASID_ENTRY_C", 17) + nk_hdr("NK_PASID_RID"), 1, 8'h42);
    check_route(side, 16'h53FC, 1, 8'h42);
    check_route(side, nk_hdr("NK_NPT_H"), 2, 8'h43);
    check_route(side, 16'h0CFC, 2, 8'h43);
    check_route(side, nk_hdr("NK_NPT_C") + nk_hdr("NK_NPT_TMO_CNT"), 3, 8'h44);
    check_route(side, 16'h0DFC, 3, 8'h44);
    check_route(side, nk_hdr("NK_TRK_CTRL"), 4, 8'h45);
    check_route(side, nk_hdr("NK_TRK_DISCARD_CNT"), 4, 8'h45);
    check_route(side, 16'h20FC, 4, 8'h45);
    check_route(side, nk_hdr("NK_TRK_BANK_STRIDE") + nk_hdr("NK_TRK_CTRL"), 4, 8'h45);
    check_route(side, 16'h27FC, 4, 8'h45);
    check_route(side, nk_hdr("NK_TRK_GUEST_EN"), 4, 8'h45);
    check_route(side, 16'h28FC, 4, 8'h45);
  end
  // nothing outside the blocks reaches them
  touched = stub_total();
  foreach (unmapped_offsets[k]) begin
    write32(H, unmapped_offsets[k], 32'hFFFF_FFFF);
    write32(C, unmapped_offsets[k], 32'hFFFF_FFFF);
  end
  foreach (unmapped_offsets[k]) expect32(k % 2, unmapped_offsets[k], 0, "unmapped after write");
  idle(1);
  check(stub_total() == touched, "an unmapped access reached another owner");
endtask

// ingress counters
task automatic test_counters();
  int unsigned expected[2][8];
  logic [63:0] rd_h;
  logic [63:0] rd_c;
  for (int s = 0; s < 2; s++) for (int k = 0; k < 8; k++) expected[s][k] = 0;
  for (int cycle = 0; cycle < 300; cycle++) begin
    logic [7:0] ev_h;
    logic [7:0] ev_c;
    ev_h = 8'($urandom);
    ev_c = 8'($urandom);
    @(negedge clk);
    cnt_h = cnt_event_t'(ev_h);
    cnt_c = cnt_event_t'(ev_c);
    // cnt_event_t puts FWD_P in its top bit; counter k follows the map order
    for (int k = 0; k < 8; k++) begin
      expected[H][k] += ev_h[7-k];
      expected[C][k] += ev_c[7-k];
    end
  end
  @(negedge clk);
  cnt_h = '0;
  cnt_c = '0;
  for (int k = 0; k < 8; k++) begin
    expect32(H, nk_hdr_at("NK_CNT_H", k), expected[H][k], "H counter");
    expect32(C, nk_hdr_at("NK_CNT_C", k), expected[C][k], "C counter");
  end
  // named counters
  @(negedge clk);
  cnt_c[0].local_cpl = 1'b1;
  @(negedge clk);
  cnt_c[0].local_cpl = 1'b0;
  expect32(H, nk_hdr_at("NK_CNT_C", nk_hdr("NK_CNT_LOCAL_CPL")), expected[C][7] + 1, "LOCAL_CPL");
  // a write clears only the counter written, from either side
  write32(C, nk_hdr_at("NK_CNT_H", 2), 32'h1234);
  expect32(H, nk_hdr_at("NK_CNT_H", 2), 0, "cleared counter");
  expect32(H, nk_hdr_at("NK_CNT_H", 3), expected[H][3], "neighbour counter kept");
  // a clear and an event in one cycle leave a count of one
  @(negedge clk);
  reg_h.valid  = 1'b1;
  reg_h.write  = 1'b1;
  reg_h.addr   = 13'(nk_hdr_at("NK_CNT_H", 0) >> 3);
  reg_h.strb   = 8'hFF;
  reg_h.wdata  = '0;
  cnt_h[0].fwd_p  = 1'b1;
  cnt_h[0].fwd_np = 1'b1;
  @(negedge clk);
  reg_h.valid = 1'b0;
  cnt_h = '0;
  expect32(H, nk_hdr_at("NK_CNT_H", 0), 1, "clear with event");
  expect32(H, nk_hdr_at("NK_CNT_H", 1), 1, "clear with event, high dword");
  // wrap
  force u_regs.counter[1][5] = 32'hFFFF_FFFF;
  @(negedge clk);
  release u_regs.counter[1][5];
  cnt_c[0].drop_cpl = 1'b1;
  @(negedge clk);
  cnt_c = '0;
  expect32(C, nk_hdr_at("NK_CNT_C", 5), 0, "counter wraps");
endtask

// Containment drop counters: one count per pulse, per side and kind, and a clear in the cycle
// of a drop leaves one.
task automatic test_drop_counters();
  int unsigned expected[2][2];
  for (int s = 0; s < 2; s++) for (int k = 0; k < 2; k++) expected[s][k] = 0;
  for (int cycle = 0; cycle < 200; cycle++) begin
    logic [3:0] ev;
    ev = 4'($urandom);
    @(negedge clk);
    lp_drop_log = {ev[2], ev[0]};
    lp_drop_msg = {ev[3], ev[1]};
    expected[H][0] += ev[0];
    expected[H][1] += ev[1];
    expected[C][0] += ev[2];
    expected[C][1] += ev[3];
  end
  @(negedge clk);
  lp_drop_log = '0;
  lp_drop_msg = '0;
  expect32(H, nk_hdr("NK_CDROP_H") + nk_hdr("NK_CDROP_LOG"), expected[H][0], "H LOG_DROP");
  expect32(C, nk_hdr("NK_CDROP_H") + nk_hdr("NK_CDROP_MSIX"), expected[H][1], "H MSIX_DROP");
  expect32(H, nk_hdr("NK_CDROP_C") + nk_hdr("NK_CDROP_LOG"), expected[C][0], "C LOG_DROP");
  expect32(C, nk_hdr("NK_CDROP_C") + nk_hdr("NK_CDROP_MSIX"), expected[C][1], "C MSIX_DROP");
  // the lite build counts the same
  expect32(H, nk_hdr("NK_CDROP_C") + nk_hdr("NK_CDROP_MSIX"), expected[C][1], "lite C MSIX_DROP",
           1'b1);
  // a write clears only the counter written
  write32(C, nk_hdr("NK_CDROP_H") + nk_hdr("NK_CDROP_MSIX"), 32'h55);
  expect32(H, nk_hdr("NK_CDROP_H") + nk_hdr("NK_CDROP_MSIX"), 0, "cleared MSIX_DROP");
  expect32(H, nk_hdr("NK_CDROP_H") + nk_hdr("NK_CDROP_LOG"), expected[H][0], "LOG_DROP kept");
  // one more drop, then a drop in the cycle of a clear counts from zero
  @(negedge clk);
  lp_drop_msg = 2'b10;
  @(negedge clk);
  lp_drop_msg = 2'b00;
  expect32(H, nk_hdr("NK_CDROP_C") + nk_hdr("NK_CDROP_MSIX"), expected[C][1] + 1, "one more drop");
  @(negedge clk);
  reg_h.valid = 1'b1;
  reg_h.write = 1'b1;
  reg_h.addr  = 13'((nk_hdr("NK_CDROP_C") + nk_hdr("NK_CDROP_MSIX")) >> 3);
  reg_h.strb  = 8'hF0;
  reg_h.wdata = '0;
  lp_drop_msg = 2'b10;
  @(negedge clk);
  reg_h.valid = 1'b0;
  reg_h.write = 1'b0;
  lp_drop_msg = 2'b00;
  expect32(C, nk_hdr("NK_CDROP_C") + nk_hdr("NK_CDROP_MSIX"), 1, "drop in the cycle of a clear");
  expect32(C, nk_hdr("NK_CDROP_C") + nk_hdr("NK_CDROP_LOG"), expected[C][0], "C LOG_DROP kept");
endtask

// errors and containment
function automatic int severity_of(input int t);
  // 0 correctable, 1 non-fatal, 2 fatal, 3 none
  case (t)
    2, 11: return 2;
    0, 1, 3, 4, 5, 6, 10, 17, 18: return 1;
    7, 8, 9, 12, 13, 14, 16: return 0;
    default: return 3;
  endcase
endfunction

task automatic inject(input int source, input int t, input int side, input logic [127:0] hdr);
  @(negedge clk);
  tb_events[source][0].valid = 1'b1;
  tb_events[source][0].etype = err_type_e'(t);
  tb_events[source][0].side  = side_e'(side);
  tb_events[source][0].hdr   = hdr;
  @(negedge clk);
  tb_events[source][0] = '0;
endtask

task automatic test_errors();
  logic [127:0] first_hdr;
  int types;
  first_hdr = 128'h0F0E0D0C_0B0A0908_07060504_03020100;

  // every type once from the host side: status, count, severity pulse and interrupt; the
  // prefix types 17 and 18 are left to errors_prefix, which runs every type
  types = $test$plusargs("prefix_types") ? NUM_ERR_TYPES : int'(ERR_UR_PASID);
  for (int t = 0; t < types; t++) begin
    clear_monitors();
    inject(ERR_SRC_RX_H, t, H, (t == 0) ? first_hdr : {4{32'(t)}});
    idle(3);
    expect32(C, nk_hdr("NK_ERR_STATUS"), (32'h1 << (t + 1)) - 1, "ERR_STATUS accumulates");
    expect32(H, nk_hdr_at("NK_ERR_CNT", t), 1, "ERR_CNT");
    for (int k = 0; k < 3; k++) begin
      check(pulses[H][k] == ((severity_of(t) == k) ? 1 : 0), $sformatf(
            "type %0d severity pulse %0d count %0d", t, k, pulses[H][k]));
      check(pulses[C][k] == 0, "pulse on the other side");
    end
    check(irq_error_count[H] == 1 && irq_error_count[C] == 0, "error interrupt");
  end
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_0000, "first error is type 0 from H");
  for (int i = 0; i < 4; i++) begin
    expect32(H, nk_hdr_at("NK_ERR_FIRST_HDR", i), first_hdr[32*i+:32], "first header");
  end
  check(contained == 2'b00, "fatal error contained with enable clear");
  write32(H, nk_hdr("NK_ERR_STATUS"), (32'h1 << types) - 1);
  expect32(H, nk_hdr("NK_ERR_STATUS"), 0, "ERR_STATUS W1C");
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_0000, "first error kept across W1C");

  // re-arm, then two sources in one cycle: the lower source index wins
  write32(C, nk_hdr("NK_ERR_FIRST_INFO"), nk_hdr("NK_ERR_FIRST_INFO_VALID_MASK"));
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), 0, "first error cleared");
  expect32(H, nk_hdr_at("NK_ERR_FIRST_HDR", 0), 0, "first header cleared");
  @(negedge clk);
  tb_events[ERR_SRC_NPT_IN][0] = '{valid: 1'b1, etype: ERR_CPL_LATE, side: SIDE_C, hdr: '1, default: '0};
  tb_events[ERR_SRC_XLAT_C][0] = '{valid: 1'b1, etype: ERR_UR_RID, side: SIDE_C, hdr: 128'h77, default: '0};
  tb_events[ERR_SRC_EGR_C][0]  = '{valid: 1'b1, etype: ERR_UR_RID, side: SIDE_H, hdr: 128'h88, default: '0};
  @(negedge clk);
  tb_events = '0;
  idle(3);
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_0101, "lowest source index logged");
  expect32(H, nk_hdr_at("NK_ERR_FIRST_HDR", 0), 32'h77, "its header");
  expect32(H, nk_hdr_at("NK_ERR_CNT", 1), 3, "two of one type in a cycle add two");

  // a clear in the cycle in which a report reaches the registers keeps that report
  @(negedge clk);
  tb_events[ERR_SRC_EGR_H][0] = '{valid: 1'b1, etype: ERR_BME_DROP, side: SIDE_H, hdr: 128'h99, default: '0};
  @(negedge clk);
  tb_events   = '0;
  reg_c.valid = 1'b1;
  reg_c.write = 1'b1;
  reg_c.addr  = 13'(nk_hdr("NK_ERR_FIRST_INFO") >> 3);
  reg_c.strb  = 8'h0F;
  reg_c.wdata = {2{nk_hdr("NK_ERR_FIRST_INFO_VALID_MASK")}};
  @(negedge clk);
  reg_c.valid = 1'b0;
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_000D, "report logged by the clearing cycle");
  expect32(H, nk_hdr_at("NK_ERR_FIRST_HDR", 0), 32'h99, "its header");

  // a masked type is counted and shows in the status, but is not logged and raises nothing
  write32(H, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_0000);
  write32(H, nk_hdr("NK_ERR_STATUS"), 32'hFFFF_FFFF);
  write32(H, nk_hdr("NK_ERR_MASK"), 32'h1 << 11);
  clear_monitors();
  inject(ERR_SRC_RX_C, 11, C, '0);
  idle(3);
  expect32(H, nk_hdr("NK_ERR_STATUS"), 32'h1 << 11, "masked type sets status");
  expect32(H, nk_hdr_at("NK_ERR_CNT", 11), 2, "masked type counted");
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), 0, "masked type not logged");
  check(pulses[C][2] == 0 && irq_error_count[C] == 0, "masked type raised a pulse");
  write32(H, nk_hdr("NK_ERR_MASK"), 0);

  // a write clears a counter
  write32(C, nk_hdr_at("NK_ERR_CNT", 11), 0);
  expect32(C, nk_hdr_at("NK_ERR_CNT", 11), 0, "ERR_CNT write clears");
  expect32(C, nk_hdr_at("NK_ERR_CNT", 10), 1, "other ERR_CNT kept");

  // software containment
  clear_monitors();
  write32(C, nk_hdr("NK_ERR_CONTAIN"), nk_hdr("NK_ERR_CONTAIN_H_MASK"));
  idle(1);
  check(contained == 2'b01, "software enters H containment");
  expect32(H, nk_hdr("NK_STATUS"), 32'h13, "STATUS shows H contained");
  check(irq_contain_count[H] == 1 && irq_contain_count[C] == 0, "containment interrupt");
  // an exit waits until containment has lasted its settle time
  idle(16);
  write32(H, nk_hdr("NK_ERR_CONTAIN"), 0);
  idle(1);
  check(contained == 2'b00, "software leaves containment");
  expect32(C, nk_hdr("NK_STATUS"), 32'h03, "STATUS after leaving");

  // a fatal error of C with its enable set
  write32(H, nk_hdr("NK_ERR_CONTAIN"), nk_hdr("NK_ERR_CONTAIN_FATAL_C_MASK"));
  clear_monitors();
  inject(ERR_SRC_RX_H, 2, H, '0);
  idle(3);
  check(contained == 2'b00, "fatal error of H contained H without its enable");
  inject(ERR_SRC_RX_C, 2, C, '0);
  idle(3);
  check(contained == 2'b10, "fatal error of C enters containment");
  expect32(H, nk_hdr("NK_ERR_CONTAIN"), 32'h22, "CONTAIN readback");
  expect32(C, nk_hdr("NK_STATUS"), 32'h23, "STATUS shows C contained");
  check(irq_contain_count[C] == 1, "C containment interrupt");
  inject(ERR_SRC_RX_C, 11, C, '0);
  idle(3);
  check(irq_contain_count[C] == 1, "no second interrupt while contained");
  idle(16);
  write32(C, nk_hdr("NK_ERR_CONTAIN"), 32'h20);
  idle(1);
  check(contained == 2'b00, "leave C containment");

  // link down of H
  write32(H, nk_hdr("NK_ERR_STATUS"), 32'hFFFF_FFFF);
  write32(H, nk_hdr_at("NK_ERR_CNT", 15), 0);
  clear_monitors();
  @(negedge clk);
  cfg_h.link_up = 1'b0;
  idle(4);
  check(contained == 2'b01, "link down enters containment");
  expect32(C, nk_hdr("NK_ERR_STATUS"), 32'h1 << 15, "link down logged");
  expect32(C, nk_hdr_at("NK_ERR_CNT", 15), 1, "link down counted");
  expect32(C, nk_hdr("NK_STATUS"), 32'h12, "STATUS with H link down");
  check(pulses[H][0] + pulses[H][1] + pulses[H][2] == 0, "link down has no severity");
  @(negedge clk);
  cfg_h.link_up = 1'b1;
  idle(2);
  check(contained == 2'b01, "link up does not leave containment");
  write32(C, nk_hdr("NK_ERR_CONTAIN"), 0);

  // configuration mismatch
  write32(H, nk_hdr("NK_ERR_STATUS"), 32'hFFFF_FFFF);
  write32(C, nk_hdr_at("NK_ERR_CNT", 14), 0);
  write32(H, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_0000);
  clear_monitors();
  @(negedge clk);
  cfg_c.max_payload = 3'd2;
  idle(4);
  expect32(H, nk_hdr("NK_STATUS"), 32'h07, "max payload mismatch");
  expect32(H, nk_hdr("NK_ERR_STATUS"), 32'h1 << 14, "mismatch logged");
  expect32(C, nk_hdr("NK_ERR_STATUS"), 32'h1 << 14, "mismatch seen from the chassis");
  expect32(C, nk_hdr("NK_STATUS"), 32'h07, "mismatch in STATUS from the chassis");
  check(pulses[H][0] == 1, "mismatch is correctable");
  check(pulses[C][0] == 1, "mismatch pulses the chassis too");
  check(pulses[H][1] + pulses[H][2] + pulses[C][1] + pulses[C][2] == 0,
        "mismatch has no other severity");
  check(irq_error_count[H] == 1 && irq_error_count[C] == 1, "mismatch interrupts both sides");
  expect32(H, nk_hdr_at("NK_ERR_CNT", 14), 1, "mismatch counted once");
  expect32(C, nk_hdr("NK_ERR_FIRST_INFO"), 32'h8000_000E, "mismatch logged with side 0");
  @(negedge clk);
  cfg_c.max_payload  = 3'd1;
  cfg_h.max_read_req = 3'd5;
  idle(4);
  expect32(H, nk_hdr("NK_STATUS"), 32'h0B, "max read request mismatch");
  expect32(H, nk_hdr_at("NK_ERR_CNT", 14), 2, "second mismatch counted");
  // a masked mismatch is counted and pulses neither side
  write32(C, nk_hdr("NK_ERR_MASK"), 32'h1 << 14);
  clear_monitors();
  @(negedge clk);
  cfg_h.max_read_req = 3'd2;
  cfg_c.max_read_req = 3'd2;
  idle(2);
  @(negedge clk);
  cfg_c.max_payload = 3'd3;
  idle(4);
  expect32(H, nk_hdr_at("NK_ERR_CNT", 14), 3, "masked mismatch counted");
  check(pulses[H][0] == 0 && pulses[C][0] == 0, "masked mismatch pulses neither side");
  check(irq_error_count[H] == 0 && irq_error_count[C] == 0,
        "masked mismatch interrupts neither side");
  write32(H, nk_hdr("NK_ERR_MASK"), 0);
  @(negedge clk);
  cfg_c.max_payload = 3'd1;
  cfg_c.max_read_req = 3'd5;
  cfg_h.max_read_req = 3'd5;
  @(negedge clk);
  cfg_c.max_read_req = 3'd7;
  idle(4);
  expect32(H, nk_hdr("NK_STATUS"), 32'h03, "4096-byte codes compare equal");
endtask

// an ERR_STATUS clear from C, driven for the coming cycle
task automatic drive_status_clear(input logic [31:0] bits);
  reg_c.valid = 1'b1;
  reg_c.write = 1'b1;
  reg_c.addr  = 13'(nk_hdr("NK_ERR_STATUS") >> 3);
  reg_c.strb  = 8'h0F;
  reg_c.wdata = {32'h0, bits};
endtask

// The error interrupt of a side is raised only by a report whose ERR_STATUS bit is clear when
// the report is applied, the cycle after it is raised.
task automatic test_error_irq();
  logic [31:0] status;
  write32(H, nk_hdr("NK_ERR_STATUS"), 32'hFFFF_FFFF);
  clear_monitors();

  // one type twice, then on the other side, then a second type
  inject(ERR_SRC_RX_H, ERR_UR_RID, H, '0);
  idle(3);
  check(irq_error_count[H] == 1, "first report of a type interrupts");
  inject(ERR_SRC_RX_H, ERR_UR_RID, H, '0);
  idle(3);
  check(irq_error_count[H] == 1, "second report of a set type interrupts again");
  check(pulses[H][1] == 2, "every report of a set type still pulses");
  inject(ERR_SRC_RX_C, ERR_UR_RID, C, '0);
  idle(3);
  check(irq_error_count[C] == 0, "a set type interrupts the other side");
  inject(ERR_SRC_RX_H, ERR_POISONED_P, H, '0);
  idle(3);
  check(irq_error_count[H] == 2, "a second type does not interrupt");

  // two reports of one side in one cycle, one of them of a clear type: one interrupt
  @(negedge clk);
  tb_events[ERR_SRC_RX_H][0] = '{valid: 1'b1, etype: ERR_UR_RID, side: SIDE_H, default: '0};
  tb_events[ERR_SRC_EGR_H][0] = '{valid: 1'b1, etype: ERR_BME_DROP, side: SIDE_H, default: '0};
  @(negedge clk);
  tb_events = '0;
  idle(3);
  check(irq_error_count[H] == 3, "a new type beside a set one in the same cycle");

  // a clear re-arms the type
  write32(C, nk_hdr("NK_ERR_STATUS"), 32'h1 << ERR_UR_RID);
  inject(ERR_SRC_RX_H, ERR_UR_RID, H, '0);
  idle(3);
  check(irq_error_count[H] == 4, "a cleared type does not interrupt again");

  // a clear applied in the cycle in which the report is raised counts before it
  @(negedge clk);
  tb_events[ERR_SRC_RX_H][0] = '{valid: 1'b1, etype: ERR_UR_RID, side: SIDE_H, default: '0};
  drive_status_clear(32'h1 << ERR_UR_RID);
  @(negedge clk);
  tb_events = '0;
  reg_c.valid = 1'b0;
  idle(3);
  check(irq_error_count[H] == 5, "a clear in the report's own cycle did not re-arm");
  expect32(H, nk_hdr("NK_ERR_STATUS"), 32'h1 << ERR_UR_RID | 32'h1 << ERR_POISONED_P |
           32'h1 << ERR_BME_DROP, "status after a clear in the report's own cycle");

  // a clear applied in the cycle in which the report reaches ERR_STATUS meets a set bit, and
  // the report wins, so the bit is set anew and interrupts
  @(negedge clk);
  tb_events[ERR_SRC_RX_H][0] = '{valid: 1'b1, etype: ERR_UR_RID, side: SIDE_H, default: '0};
  @(negedge clk);
  tb_events = '0;
  drive_status_clear(32'h1 << ERR_UR_RID);
  @(negedge clk);
  reg_c.valid = 1'b0;
  idle(3);
  check(irq_error_count[H] == 6, "a clear as the report is applied did not re-arm it");
  expect32(H, nk_hdr("NK_ERR_STATUS"), 32'h1 << ERR_UR_RID | 32'h1 << ERR_POISONED_P |
           32'h1 << ERR_BME_DROP, "the report wins over the clear of its cycle");

  // a masked report sets the status, so the type stays quiet after the unmask
  write32(H, nk_hdr("NK_ERR_MASK"), 32'h1 << ERR_REG_ACCESS);
  inject(ERR_SRC_RX_C, ERR_REG_ACCESS, C, '0);
  idle(3);
  check(irq_error_count[C] == 0, "a masked report interrupts");
  read32(C, nk_hdr("NK_ERR_STATUS"), status);
  check(status[ERR_REG_ACCESS], "a masked report left its status clear");
  write32(H, nk_hdr("NK_ERR_MASK"), 0);
  inject(ERR_SRC_RX_C, ERR_REG_ACCESS, C, '0);
  idle(3);
  check(irq_error_count[C] == 0, "an unmasked report of a type set while masked interrupts");
  write32(H, nk_hdr("NK_ERR_STATUS"), 32'h1 << ERR_REG_ACCESS);
  inject(ERR_SRC_RX_C, ERR_REG_ACCESS, C, '0);
  idle(3);
  check(irq_error_count[C] == 1, "the cleared type does not interrupt");

  // the configuration mismatch interrupts both sides once until its bit is cleared
  clear_monitors();
  @(negedge clk);
  cfg_c.max_payload = 3'd2;
  idle(4);
  check(irq_error_count[H] == 1 && irq_error_count[C] == 1, "mismatch interrupts both sides");
  @(negedge clk);
  cfg_c.max_payload = 3'd1;
  idle(2);
  @(negedge clk);
  cfg_h.max_read_req = 3'd5;
  idle(4);
  check(pulses[H][0] == 2 && pulses[C][0] == 2, "second mismatch pulses both sides");
  check(irq_error_count[H] == 1 && irq_error_count[C] == 1,
        "second mismatch with its bit set interrupts");
  write32(H, nk_hdr("NK_ERR_STATUS"), 32'h1 << ERR_CFG_MISMATCH);
  @(negedge clk);
  cfg_h.max_read_req = 3'd2;
  idle(2);
  @(negedge clk);
  cfg_c.max_payload = 3'd3;
  idle(4);
  check(irq_error_count[H] == 2 && irq_error_count[C] == 2,
        "mismatch after the clear does not interrupt both sides");
  @(negedge clk);
  cfg_c.max_payload = 3'd1;
  idle(4);

  // a status clear applied in the first cycle after a reset finds no report held back
  @(negedge clk);
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  clear_monitors();
  rst_n = 1'b1;
  drive_status_clear(32'hFFFF_FFFF);
  @(negedge clk);
  reg_c.valid = 1'b0;
  reg_c.write = 1'b0;
  idle(4);
  check(irq_error_count[H] == 0 && irq_error_count[C] == 0,
        "a status clear in the first cycle after reset interrupts");
endtask

// doorbells and MSI-X
function automatic logic [511:0] expected_msg(input logic [15:0] bdf, input logic [63:0] addr,
                                              input logic [31:0] data);
  logic [511:0] beat;
  beat = '0;
  if (addr[63:32] == 0) begin
    beat[31:0]  = 32'h4000_0001;
    beat[95:64] = addr[31:0];
  end else begin
    beat[31:0]   = 32'h6000_0001;
    beat[95:64]  = addr[63:32];
    beat[127:96] = addr[31:0];
  end
  beat[63:32]   = {bdf, 16'h000F};
  beat[159:128] = data;
  return beat;
endfunction

// MSI-X reference of both sides, from the register reference: the table as written and
// the masks as the unit sees them. A write applied in a cycle, and the sideband in a cycle,
// count from the next cycle. Every message that LP takes must match an open vector's entry.
logic [31:0] ref_addr_lo[NUM_SIDES][NUM_VEC];
logic [31:0] ref_addr_hi[NUM_SIDES][NUM_VEC];
logic [31:0] ref_data[NUM_SIDES][NUM_VEC];
bit ref_masked[NUM_SIDES][NUM_VEC];
bit ref_function_open[NUM_SIDES];
int unsigned ref_messages[NUM_SIDES];

function automatic logic [31:0] ref_merge(input logic [31:0] old, input logic [31:0] value,
                                          input logic [3:0] enables);
  logic [31:0] result;
  for (int b = 0; b < 4; b++) result[8*b+:8] = enables[b] ? value[8*b+:8] : old[8*b+:8];
  return result;
endfunction

function automatic void ref_write(input int side, input logic [CSR_QW_ADDR_W-1:0] qword,
                                  input logic [7:0] strb, input logic [63:0] wdata);
  int unsigned base;
  int unsigned stride;
  base   = nk_hdr_at("NK_MSIX_ENTRY", 0);
  stride = nk_hdr_at("NK_MSIX_ENTRY", 1) - base;
  for (int d = 0; d < 2; d++) begin
    int unsigned offset;
    int unsigned v;
    logic [ 3:0] enables;
    logic [31:0] value;
    offset = 8 * int'(qword) + 4 * d;
    enables = strb[4*d+:4];
    value = wdata[32*d+:32];
    if (enables == 0 || offset < base || offset >= base + stride * NUM_VEC) continue;
    v = (offset - base) / stride;
    if ((offset - base) % stride == nk_hdr("NK_MSIX_ADDR_LO")) begin
      ref_addr_lo[side][v] = ref_merge(ref_addr_lo[side][v], value, enables) &
          nk_hdr("NK_MSIX_ADDR_LO_ADDR_MASK");
    end else if ((offset - base) % stride == nk_hdr("NK_MSIX_ADDR_HI")) begin
      ref_addr_hi[side][v] = ref_merge(ref_addr_hi[side][v], value, enables);
    end else if ((offset - base) % stride == nk_hdr("NK_MSIX_DATA")) begin
      ref_data[side][v] = ref_merge(ref_data[side][v], value, enables);
    end else if (enables[0]) begin
      ref_masked[side][v] = (value & nk_hdr("NK_MSIX_VCTRL_MASKED_MASK")) != 0;
    end
  end
endfunction

function automatic void ref_take(input int side, input logic [511:0] beat);
  bit matched;
  bit open;
  logic [15:0] bdf;
  bdf = (side == H) ? BDF_H : BDF_C;
  matched = 1'b0;
  open = 1'b0;
  for (int v = 0; v < NUM_VEC; v++) begin
    if (beat == expected_msg(bdf, {ref_addr_hi[side][v], ref_addr_lo[side][v]}, ref_data[side][v]))
    begin
      matched = 1'b1;
      if (!ref_masked[side][v] && ref_function_open[side]) open = 1'b1;
    end
  end
  check(matched, $sformatf("side %0d message %h matches no table entry", side, beat[159:0]));
  check(!matched || open, $sformatf("side %0d message %h of a masked vector", side, beat[159:0]));
  ref_messages[side]++;
endfunction

// A message carries its entry as it was in the cycle before LP takes it, so the reference
// table takes each write one cycle late.
logic ref_wr_valid[NUM_SIDES];
logic [CSR_QW_ADDR_W-1:0] ref_wr_addr[NUM_SIDES];
logic [7:0] ref_wr_strb[NUM_SIDES];
logic [63:0] ref_wr_data[NUM_SIDES];

always @(posedge clk) begin
  if (!rst_n) begin
    for (int s = 0; s < NUM_SIDES; s++) ref_wr_valid[s] = 1'b0;
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int v = 0; v < NUM_VEC; v++) begin
        ref_addr_lo[s][v] = '0;
        ref_addr_hi[s][v] = '0;
        ref_data[s][v] = '0;
        ref_masked[s][v] = 1'b1;
      end
      ref_function_open[s] = 1'b0;
      ref_messages[s] = 0;
    end
  end else begin
    if (lp_h.valid && lp_h.ready) ref_take(H, lp_h.data);
    if (lp_c.valid && lp_c.ready) ref_take(C, lp_c.data);
    for (int s = 0; s < NUM_SIDES; s++) begin
      if (ref_wr_valid[s]) ref_write(s, ref_wr_addr[s], ref_wr_strb[s], ref_wr_data[s]);
    end
    ref_wr_valid[H] = reg_h.valid && reg_h.write;
    ref_wr_addr[H] = reg_h.addr;
    ref_wr_strb[H] = reg_h.strb;
    ref_wr_data[H] = reg_h.wdata;
    ref_wr_valid[C] = reg_c.valid && reg_c.write;
    ref_wr_addr[C] = reg_c.addr;
    ref_wr_strb[C] = reg_c.strb;
    ref_wr_data[C] = reg_c.wdata;
    ref_function_open[H] = cfg_h.msix_en && !cfg_h.msix_fn_mask;
    ref_function_open[C] = cfg_c.msix_en && !cfg_c.msix_fn_mask;
  end
end

task automatic program_vector(input int side, input int v, input logic [63:0] addr,
                              input logic [31:0] data, input bit masked);
  logic [15:0] entry;
  entry = 16'(nk_hdr_at("NK_MSIX_ENTRY", v));
  write32(side, entry + 16'(nk_hdr("NK_MSIX_ADDR_LO")), addr[31:0]);
  write32(side, entry + 16'(nk_hdr("NK_MSIX_ADDR_HI")), addr[63:32]);
  write32(side, entry + 16'(nk_hdr("NK_MSIX_DATA")), data);
  write32(side, entry + 16'(nk_hdr("NK_MSIX_VCTRL")), 32'(masked));
endtask

task automatic expect_msgs(input int side, input logic [511:0] beats[$], input string what);
  logic [511:0] got[$];
  got = (side == H) ? msg_h : msg_c;
  check(got.size() == beats.size(), $sformatf(
        "%s: %0d messages, expected %0d", what, got.size(), beats.size()));
  for (int k = 0; k < got.size() && k < beats.size(); k++) begin
    check(got[k] == beats[k], $sformatf(
          "%s: message %0d is %h, expected %h", what, k, got[k][159:0], beats[k][159:0]));
  end
  msg_h.delete();
  msg_c.delete();
endtask

task automatic test_msix();
  logic [ 63:0] rd_h;
  logic [ 63:0] rd_c;
  logic [511:0] none  [$];
  logic [511:0] beat3;
  logic [511:0] beat4;
  logic [511:0] beat6;

  program_vector(H, 3, 64'h8000_0010_89AB_CDE0, 32'hCAFE_0003, 1'b0);
  program_vector(H, 4, 64'h0000_0000_FEE0_1000, 32'hCAFE_0004, 1'b0);
  program_vector(H, 6, 64'h0000_0000_FEE0_2000, 32'hCAFE_0006, 1'b1);
  write32(H, nk_hdr_at("NK_MSIX_DB_VEC", 5), 3);
  write32(H, nk_hdr_at("NK_MSIX_DB_VEC", 9), 4);
  beat3 = expected_msg(BDF_H, 64'h8000_0010_89AB_CDE0, 32'hCAFE_0003);
  beat4 = expected_msg(BDF_H, 64'h0000_0000_FEE0_1000, 32'hCAFE_0004);
  beat6 = expected_msg(BDF_H, 64'h0000_0000_FEE0_2000, 32'hCAFE_0006);
  clear_monitors();

  // ring from the chassis to a 64-bit and a 32-bit vector
  write32(C, nk_hdr("NK_DB_RING"), 32'h1 << 5);
  idle(6);
  expect_msgs(H, '{beat3}, "64-bit vector");
  expect32(H, nk_hdr("NK_DB_STATUS"), 32'h1 << 5, "doorbell set");
  write32(C, nk_hdr("NK_DB_RING"), 32'h1 << 5);
  idle(6);
  expect_msgs(H, none, "ring of a set bit");
  write32(C, nk_hdr("NK_DB_RING"), 32'h1 << 9);
  idle(6);
  expect_msgs(H, '{beat4}, "32-bit vector");
  expect_msgs(C, none, "nothing on the chassis side");

  // a masked vector keeps its triggers pending and sends one message on unmask
  write32(C, nk_hdr("NK_DB_RING"), 32'h1 << 6);
  idle(4);
  write32(H, nk_hdr("NK_DB_STATUS"), 32'h1 << 6);
  write32(C, nk_hdr("NK_DB_RING"), 32'h1 << 6);
  idle(4);
  expect_msgs(H, none, "masked vector");
  expect32(H, nk_hdr("NK_MSIX_PBA"), 32'h1 << 6, "pending bit");
  write32(H, nk_hdr_at("NK_MSIX_ENTRY", 6) + nk_hdr("NK_MSIX_VCTRL"), 0);
  idle(6);
  expect_msgs(H, '{beat6}, "coalesced message on unmask");
  expect32(H, nk_hdr("NK_MSIX_PBA"), 0, "pending bit cleared");

  // function mask and MSI-X enable
  write32(H, nk_hdr("NK_DB_STATUS"), 32'hFFFF_FFFF);
  @(negedge clk);
  cfg_h.msix_fn_mask = 1'b1;
  write32(C, nk_hdr("NK_DB_RING"), 32'h1 << 5);
  idle(4);
  expect_msgs(H, none, "function masked");
  expect32(H, nk_hdr("NK_MSIX_PBA"), 32'h1 << 3, "pending under function mask");
  @(negedge clk);
  cfg_h.msix_fn_mask = 1'b0;
  cfg_h.msix_en = 1'b0;
  idle(4);
  expect_msgs(H, none, "MSI-X disabled");
  expect32(H, nk_hdr("NK_MSIX_PBA"), 32'h1 << 3, "pending while disabled");
  @(negedge clk);
  cfg_h.msix_en = 1'b1;
  idle(6);
  expect_msgs(H, '{beat3}, "sent when enabled");

  // doorbell mask: no interrupt while masked, one on unmask
  write32(H, nk_hdr("NK_DB_STATUS"), 32'hFFFF_FFFF);
  write32(H, nk_hdr("NK_DB_MASK"), 32'h1 << 9);
  write32(C, nk_hdr("NK_DB_RING"), 32'h1 << 9);
  idle(6);
  expect_msgs(H, none, "masked doorbell");
  expect32(H, nk_hdr("NK_DB_STATUS"), 32'h1 << 9, "masked doorbell still sets status");
  write32(H, nk_hdr("NK_DB_MASK"), 0);
  idle(6);
  expect_msgs(H, '{beat4}, "doorbell unmasked while set");

  // a ring and a clear of one bit in one cycle leave it set
  apply(dword_access(1'b1, 16'(nk_hdr("NK_DB_STATUS")), 32'h1 << 9), dword_access(
        1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h1 << 9), rd_h, rd_c);
  expect32(H, nk_hdr("NK_DB_STATUS"), 32'h1 << 9, "set wins over clear");
  idle(6);
  expect_msgs(H, '{beat4}, "a ring that meets a clear interrupts again");

  // LP backpressure holds the message
  write32(H, nk_hdr("NK_DB_STATUS"), 32'hFFFF_FFFF);
  lp_h_ready = 1'b0;
  write32(C, nk_hdr("NK_DB_RING"), (32'h1 << 5) | (32'h1 << 9));
  idle(10);
  expect_msgs(H, none, "held by backpressure");
  lp_h_ready = 1'b1;
  idle(6);
  begin
    logic [511:0] got[$];
    got = msg_h;
    check(got.size() == 2, "two vectors after backpressure");
    check((got[0] == beat3 && got[1] == beat4) || (got[0] == beat4 && got[1] == beat3),
          "messages after backpressure");
    msg_h.delete();
  end

  // A held message is built again from its entry in every cycle. A DATA write applied in
  // cycle W is in a message that LP takes in W + 2, and not in one that LP takes in W + 1.
  for (int late = 0; late < 2; late++) begin
    logic [31:0] new_data;
    new_data = 32'hD0D0_0000 | 32'(late);
    write32(H, nk_hdr("NK_DB_STATUS"), 32'hFFFF_FFFF);
    lp_h_ready = 1'b0;
    write32(C, nk_hdr("NK_DB_RING"), 32'h1 << 5);
    idle(8);
    expect_msgs(H, none, "held for the rewrite");
    @(negedge clk);
    reg_h.valid = 1'b1;
    reg_h.write = 1'b1;
    reg_h.addr  = 13'((nk_hdr_at("NK_MSIX_ENTRY", 3) + nk_hdr("NK_MSIX_DATA")) >> 3);
    reg_h.strb  = 8'h0F;
    reg_h.wdata = {32'd0, new_data};
    @(negedge clk);
    reg_h.valid = 1'b0;
    reg_h.write = 1'b0;
    if (late == 1) @(negedge clk);
    lp_h_ready = 1'b1;
    @(negedge clk);
    idle(4);
    expect_msgs(H, '{(late == 0) ? beat3 : expected_msg(BDF_H, 64'h8000_0010_89AB_CDE0, new_data)},
                (late == 0) ? "taken the cycle after the rewrite, old entry" :
                "taken two cycles after the rewrite, new entry");
    beat3 = expected_msg(BDF_H, 64'h8000_0010_89AB_CDE0, new_data);
  end
  write32(H, nk_hdr_at("NK_MSIX_ENTRY", 3) + nk_hdr("NK_MSIX_DATA"), 32'hCAFE_0003);
  beat3 = expected_msg(BDF_H, 64'h8000_0010_89AB_CDE0, 32'hCAFE_0003);

  // the chassis side, and an error interrupt through the source map
  program_vector(C, 9, 64'h0000_0000_0000_9000, 32'h0000_C009, 1'b0);
  program_vector(C, 2, 64'h0000_0000_0000_2000, 32'h0000_C002, 1'b0);
  write32(C, nk_hdr_at("NK_MSIX_SRC_VEC", nk_hdr("NK_IRQ_ERROR")), 9);
  write32(H, nk_hdr("NK_DB_RING"), 32'h1 << 2);
  idle(6);
  expect_msgs(C, '{expected_msg(BDF_C, 64'h9000 - 64'h7000, 32'h0000_C002)}, "C doorbell");
  inject(ERR_SRC_RX_C, 8, C, '0);
  idle(8);
  expect_msgs(C, '{expected_msg(BDF_C, 64'h9000, 32'h0000_C009)}, "C error interrupt");
  expect_msgs(H, none, "no H message for a C error");

  // a vector triggered every cycle does not starve another one
  program_vector(C, 0, 64'h0000_0000_0000_0100, 32'h0000_0A00, 1'b0);
  program_vector(C, 31, 64'h0000_0000_0000_1F00, 32'h0000_0A1F, 1'b0);
  write32(C, nk_hdr_at("NK_MSIX_SRC_VEC", nk_hdr("NK_IRQ_ERROR")), 0);
  write32(C, nk_hdr_at("NK_MSIX_DB_VEC", 7), 31);
  msg_c.delete();
  irq_error_count[C] = 0;
  // An error interrupt needs a clear status bit, so two types take turns and both are
  // cleared in every cycle. Each report then lands on a clear bit and the source rises in
  // every cycle. The chassis ring of doorbell 7 goes in the eleventh cycle.
  for (int k = 0; k < 40; k++) begin
    @(negedge clk);
    tb_events[ERR_SRC_RX_C][0] = '{valid: 1'b1, etype: (k % 2 == 0) ? ERR_UR_WIN_MISS : ERR_UR_RID,
                                   side: SIDE_C, hdr: '0, default: '0};
    drive_status_clear(32'h3);
    reg_h.valid = k == 10;
    reg_h.write = 1'b1;
    reg_h.addr  = 13'(nk_hdr("NK_DB_RING") >> 3);
    reg_h.strb  = 8'h0F;
    reg_h.wdata = {32'd0, 32'h1 << 7};
  end
  @(negedge clk);
  tb_events = '0;
  reg_c.valid = 1'b0;
  reg_h.valid = 1'b0;
  idle(8);
  check(irq_error_count[C] == 40, $sformatf("%0d C error interrupts in 40 cycles of reports",
                                            irq_error_count[C]));
  begin
    int position;
    position = -1;
    foreach (msg_c[k]) if (msg_c[k][128+:32] == 32'h0000_0A1F) position = k;
    check(position >= 0, "starved vector never sent");
    check(position >= 0 && msg_c.size() - position > 10, $sformatf(
          "vector 31 sent as message %0d of %0d", position, msg_c.size()));
  end
  msg_c.delete();

  // all 32 doorbells to 32 vectors at once, with random backpressure
  for (int v = 0; v < 32; v++) program_vector(H, v, 64'hFEE0_0000 + 16 * v, 32'hD000 + v, 1'b0);
  for (int i = 0; i < 32; i++) write32(H, nk_hdr_at("NK_MSIX_DB_VEC", i), 31 - i);
  write32(H, nk_hdr("NK_DB_STATUS"), 32'hFFFF_FFFF);
  msg_h.delete();
  fork
    write32(C, nk_hdr("NK_DB_RING"), 32'hFFFF_FFFF);
    for (int k = 0; k < 200; k++) begin
      @(negedge clk);
      lp_h_ready = 1'($urandom_range(0, 1));
    end
  join
  lp_h_ready = 1'b1;
  idle(4);
  begin
    bit seen[32];
    check(msg_h.size() == 32, $sformatf("32 vectors sent %0d messages", msg_h.size()));
    foreach (msg_h[k]) begin
      int v;
      v = msg_h[k][128+:32] - 32'hD000;
      check(v >= 0 && v < 32 && !seen[v], "each vector once");
      if (v >= 0 && v < 32) begin
        seen[v] = 1'b1;
        check(msg_h[k] == expected_msg(BDF_H, 64'hFEE0_0000 + 16 * v, 32'hD000 + v),
              "message of vector");
      end
    end
  end
endtask

// Masking a vector while its message is on the way. A doorbell ring applied in cycle N gives
// a message that LP takes in cycle N + 5 at the earliest, and exactly then when LP is ready.
// So a mask that counts from cycle N + 5 or earlier withholds the message, and it must come
// once, with the table entry as it is after the unmask.
localparam int MASK_VCTRL = 0;
localparam int MASK_FUNCTION = 1;
localparam int MASK_DISABLE = 2;
localparam int RING_TO_LP = 5;

task automatic drive(input access_t a_h, input access_t a_c);
  @(negedge clk);
  reg_h.valid = a_h.en;
  reg_h.write = a_h.write;
  reg_h.addr  = a_h.offset[15:3];
  reg_h.strb  = a_h.strb;
  reg_h.wdata = a_h.wdata;
  reg_c.valid = a_c.en;
  reg_c.write = a_c.write;
  reg_c.addr  = a_c.offset[15:3];
  reg_c.strb  = a_c.strb;
  reg_c.wdata = a_c.wdata;
endtask

task automatic mask_case(input int kind, input int delay, input bit ready_low, input int id);
  localparam int VEC = 7;
  localparam int BELL = 3;
  logic [15:0] vctrl;
  logic [63:0] old_addr;
  logic [31:0] old_data;
  logic [63:0] new_addr;
  logic [31:0] new_data;
  logic [511:0] none[$];
  bit sent_early;
  string what;

  what = $sformatf("mask kind %0d in ring cycle + %0d, LP %s", kind, delay,
                   ready_low ? "not ready" : "ready");
  vctrl = 16'(nk_hdr_at("NK_MSIX_ENTRY", VEC) + nk_hdr("NK_MSIX_VCTRL"));
  old_addr = 64'hFEE0_0000 + 64'(16 * id);
  old_data = 32'hA000_0000 + 32'(id);
  new_addr = 64'h0000_0001_2340_0000 + 64'(16 * id);
  new_data = 32'hB000_0000 + 32'(id);
  sent_early = !ready_low && delay >= RING_TO_LP;

  program_vector(H, VEC, old_addr, old_data, 1'b0);
  write32(H, nk_hdr_at("NK_MSIX_DB_VEC", BELL), VEC);
  write32(H, nk_hdr("NK_DB_STATUS"), 32'h1 << BELL);
  idle(8);
  msg_h.delete();
  lp_h_ready = !ready_low;

  // ring in cycle N, mask in cycle N + delay
  for (int cycle = 0; cycle <= delay; cycle++) begin
    access_t ring;
    access_t mask;
    ring = (cycle == 0) ? dword_access(1'b1, 16'(nk_hdr("NK_DB_RING")), 32'h1 << BELL) :
        no_access();
    mask = (cycle == delay && kind == MASK_VCTRL) ? dword_access(1'b1, vctrl, 1) : no_access();
    drive(mask, ring);
    if (cycle == delay && kind == MASK_FUNCTION) cfg_h.msix_fn_mask = 1'b1;
    if (cycle == delay && kind == MASK_DISABLE) cfg_h.msix_en = 1'b0;
  end
  drive(no_access(), no_access());
  idle(10);
  if (sent_early) begin
    expect_msgs(H, '{expected_msg(BDF_H, old_addr, old_data)}, {what, ": taken before the mask"});
  end else begin
    expect_msgs(H, none, {what, ": withheld"});
  end
  expect32(H, nk_hdr("NK_MSIX_PBA"), sent_early ? 0 : 32'h1 << VEC, {what, ": pending bit"});

  // new entry while masked, then unmask, and LP ready a little later
  write32(H, nk_hdr_at("NK_MSIX_ENTRY", VEC) + nk_hdr("NK_MSIX_ADDR_LO"), new_addr[31:0]);
  write32(H, nk_hdr_at("NK_MSIX_ENTRY", VEC) + nk_hdr("NK_MSIX_ADDR_HI"), new_addr[63:32]);
  write32(H, nk_hdr_at("NK_MSIX_ENTRY", VEC) + nk_hdr("NK_MSIX_DATA"), new_data);
  @(negedge clk);
  if (kind == MASK_VCTRL) write32(H, vctrl, 0);
  cfg_h.msix_fn_mask = 1'b0;
  cfg_h.msix_en = 1'b1;
  idle(4);
  lp_h_ready = 1'b1;
  idle(10);
  if (sent_early) begin
    expect_msgs(H, none, {what, ": nothing on unmask"});
  end else begin
    expect_msgs(H, '{expected_msg(BDF_H, new_addr, new_data)}, {what, ": sent on unmask"});
  end
  expect32(H, nk_hdr("NK_MSIX_PBA"), 0, {what, ": pending bit cleared"});
endtask

task automatic test_msix_mask();
  int id;
  id = 0;
  for (int kind = MASK_VCTRL; kind <= MASK_DISABLE; kind++) begin
    for (int delay = 0; delay <= RING_TO_LP + 1; delay++) begin
      mask_case(kind, delay, 1'b0, id);
      id++;
    end
    for (int delay = RING_TO_LP - 2; delay <= RING_TO_LP + 4; delay++) begin
      mask_case(kind, delay, 1'b1, id);
      id++;
    end
  end
  check(ref_messages[H] == 3 * (RING_TO_LP + 2 + 7), $sformatf(
        "%0d messages checked by the reference", ref_messages[H]));
endtask

// local completions
function automatic int expected_byte_count(input logic [7:0] fmt_type, input logic [9:0] length,
                                           input logic [3:0] first_be, input logic [3:0] last_be);
  int dwords;
  int first;
  int last;
  // atomics answer with their operand size, which is half the payload for CAS
  if (fmt_type inside {FT_FETCHADD32, FT_FETCHADD64, FT_SWAP32, FT_SWAP64}) return 4 * length;
  if (fmt_type inside {FT_CAS32, FT_CAS64}) return 2 * length;
  if (fmt_type != FT_MRD32 && fmt_type != FT_MRD64) return 4;
  dwords = (length == 0) ? 1024 : length;
  if (dwords == 1 && first_be == 0) return 1;
  first = -1;
  last  = -1;
  for (int d = 0; d < dwords; d++) begin
    logic [3:0] be;
    be = (d == 0) ? first_be : (d == dwords - 1) ? last_be : 4'hF;
    for (int b = 0; b < 4; b++) begin
      if (be[b]) begin
        if (first < 0) first = 4 * d + b;
        last = 4 * d + b;
      end
    end
  end
  return last - first + 1;
endfunction

function automatic logic [127:0] expected_cpl(
    input bit with_data, input logic [2:0] status, input logic [15:0] req_id, input logic [9:0] tag,
    input logic [2:0] tc, input logic [2:0] attr, input int byte_count, input logic [6:0] lower,
    input int data_dw);
  logic [31:0] dw0;
  logic [31:0] dw1;
  logic [31:0] dw2;
  dw0 = '0;
  dw0[31:29] = with_data ? 3'b010 : 3'b000;
  dw0[28:24] = 5'b01010;
  dw0[23] = tag[9];
  dw0[22:20] = tc;
  dw0[19] = tag[8];
  dw0[18] = attr[2];
  dw0[13:12] = attr[1:0];
  dw0[9:0] = 10'(data_dw);
  dw1 = {BDF_H, status, 1'b0, 12'(byte_count)};
  dw2 = {req_id, tag[7:0], 1'b0, lower};
  return {32'd0, dw2, dw1, dw0};
endfunction

task automatic send_lreq(input bit reg_read, input logic [2:0] status, input logic [7:0] fmt_type,
                         input logic [9:0] length, input logic [3:0] first_be,
                         input logic [3:0] last_be, input logic [63:0] addr,
                         input logic [15:0] req_id, input logic [9:0] tag, input logic [2:0] tc,
                         input logic [2:0] attr);
  @(negedge clk);
  lreq_h.valid = 1'b1;
  lreq_h.reg_read = reg_read;
  lreq_h.status = status;
  lreq_h.hdr = '0;
  lreq_h.hdr[0].kind = TK_MRD;
  lreq_h.hdr[0].fmt_type = fmt_type;
  lreq_h.hdr[0].is_4dw = fmt_type[5];
  lreq_h.hdr[0].has_data = fmt_type[6];
  lreq_h.hdr[0].length = length;
  lreq_h.hdr[0].first_be = first_be;
  lreq_h.hdr[0].last_be = last_be;
  lreq_h.hdr[0].addr = addr;
  lreq_h.hdr[0].req_id = req_id;
  lreq_h.hdr[0].tag = tag;
  lreq_h.hdr[0].tc = tc;
  lreq_h.hdr[0].attr = attr;
  if (reg_read) begin
    // the register access goes in the same cycle
    reg_h.valid = 1'b1;
    reg_h.write = 1'b0;
    reg_h.addr  = addr[15:3];
    reg_h.strb  = (length == 2) ? 8'hFF : addr[2] ? 8'hF0 : 8'h0F;
  end
  @(negedge clk);
  lreq_h.valid = 1'b0;
  reg_h.valid  = 1'b0;
endtask

task automatic expect_cpl(input logic [127:0] hdr, input logic [63:0] data, input int data_dw,
                          input string what);
  if (cpl_hdr.size() == 0) begin
    check(1'b0, {what, ": no completion"});
    return;
  end
  check(cpl_hdr[0] == hdr, $sformatf("%s: header %h, expected %h", what, cpl_hdr[0], hdr));
  check(cpl_dw[0] == 2'(data_dw), $sformatf("%s: %0d data dwords", what, cpl_dw[0]));
  if (data_dw == 1) check(cpl_data[0][31:0] == data[31:0], {what, ": data"});
  if (data_dw == 2) check(cpl_data[0] == data, {what, ": data"});
  void'(cpl_hdr.pop_front());
  void'(cpl_data.pop_front());
  void'(cpl_dw.pop_front());
endtask

// one locally answered request of the lreq test
typedef struct {
  logic [7:0]  fmt_type;
  logic [9:0]  length;
  logic [3:0]  first_be;
  logic [3:0]  last_be;
  logic [63:0] addr;
  logic [2:0]  status;
} local_case_t;

task automatic test_lreq();
  logic [63:0] bar;
  bar = 64'h0000_0040_1234_0000;
  write32(H, nk_hdr_at("NK_SPAD_OWN", 2), 32'h1111_2222);
  write32(H, nk_hdr_at("NK_SPAD_OWN", 3), 32'h3333_4444);
  clear_monitors();

  // two-dword and one-dword register reads
  send_lreq(1'b1, CPL_SC, FT_MRD64, 10'd2, 4'hF, 4'hF, bar + 16'(nk_hdr_at("NK_SPAD_OWN", 2)),
            16'h0A0B, 10'h2C5, 3'd3, 3'b101);
  send_lreq(1'b1, CPL_SC, FT_MRD32, 10'd1, 4'hF, 4'h0, bar + 16'(nk_hdr_at("NK_SPAD_OWN", 3)),
            16'h0A0C, 10'h011, 3'd0, 3'b000);
  send_lreq(1'b1, CPL_SC, FT_MRD32, 10'd1, 4'h6, 4'h0, bar + 16'(nk_hdr("NK_ID")), 16'h0A0D,
            10'h012, 3'd0, 3'b010);
  idle(4);
  expect_cpl(expected_cpl(1, CPL_SC, 16'h0A0B, 10'h2C5, 3'd3, 3'b101, 8, 7'h28, 2),
             64'h3333_4444_1111_2222, 2, "two-dword read");
  expect_cpl(expected_cpl(1, CPL_SC, 16'h0A0C, 10'h011, 3'd0, 3'b000, 4, 7'h2C, 1), 64'h3333_4444,
             1, "one-dword read, upper half");
  expect_cpl(expected_cpl(1, CPL_SC, 16'h0A0D, 10'h012, 3'd0, 3'b010, 2, 7'h01, 1), 64'h4E4B_0102,
             1, "one-dword read with partial enables");

  // UR and CA answers follow the memory read rules
  begin
    local_case_t cases[$];
    cases.push_back('{FT_MRD32, 10'd16, 4'hF, 4'hF, 64'h1000_0040, CPL_UR});
    cases.push_back('{FT_MRD64, 10'd1, 4'h6, 4'h0, 64'h1_0000_0044, CPL_CA});
    cases.push_back('{FT_MRD64, 10'd0, 4'hF, 4'hF, 64'h2_0000_0000, CPL_UR});
    cases.push_back('{FT_MRD32, 10'd1, 4'h0, 4'h0, 64'h0000_007C, CPL_UR});
    cases.push_back('{FT_MRD32, 10'd3, 4'hC, 4'h3, 64'h0000_0104, CPL_CA});
    cases.push_back('{FT_MRD32, 10'd2, 4'h8, 4'h1, 64'h0000_0038, CPL_UR});
    cases.push_back('{FT_CFGRD0, 10'd1, 4'hF, 4'h0, 64'h0, CPL_UR});
    cases.push_back('{FT_IOWR, 10'd1, 4'h3, 4'h0, 64'h0000_0010, CPL_UR});
    cases.push_back('{FT_FETCHADD32, 10'd1, 4'hF, 4'h0, 64'h0000_0020, CPL_UR});
    cases.push_back('{FT_SWAP64, 10'd2, 4'hF, 4'hF, 64'h1_0000_0028, CPL_UR});
    cases.push_back('{FT_CAS32, 10'd4, 4'hF, 4'hF, 64'h0000_0030, CPL_UR});
    foreach (cases[k]) begin
      send_lreq(1'b0, cases[k].status, cases[k].fmt_type, cases[k].length, cases[k].first_be,
                cases[k].last_be, cases[k].addr, 16'h0B00 + k, 10'(k), 3'd0, 3'd0);
    end
    idle(4);
    foreach (cases[k]) begin
      int count;
      logic [6:0] lower;
      bit memory;
      memory = cases[k].fmt_type == FT_MRD32 || cases[k].fmt_type == FT_MRD64;
      count = expected_byte_count(cases[k].fmt_type, cases[k].length, cases[k].first_be,
                                  cases[k].last_be);
      lower = 7'(cases[k].addr);
      if (memory) begin
        for (int b = 3; b >= 0; b--) if (cases[k].first_be[b]) lower[1:0] = 2'(b);
      end else begin
        lower = '0;
      end
      expect_cpl(expected_cpl(0, cases[k].status, 16'h0B00 + k, 10'(k), 3'd0, 3'd0, count, lower, 0
                 ), '0, 0, $sformatf("local answer %0d", k));
    end
  end
  check(np_credits == 3 + 11, $sformatf("NP credits released %0d", np_credits));

  // timeout completions
  np_credits = 0;
  @(negedge clk);
  tmo_h.valid = 1'b1;
  tmo_h.req_id = 16'h1234;
  tmo_h.tag = 10'h3FF;
  tmo_h.tc = 3'd7;
  tmo_h.attr = 3'b011;
  tmo_h.byte_count = 13'd4096;
  tmo_h.lower_addr = 7'h10;
  @(negedge clk);
  check(tmo_h.ready, "timeout taken at once when LC is free");
  tmo_h.valid = 1'b0;
  idle(3);
  expect_cpl(expected_cpl(0, CPL_CA, 16'h1234, 10'h3FF, 3'd7, 3'b011, 4096, 7'h10, 0), '0, 0,
             "timeout completion");
  check(np_credits == 0, "a timeout completion released a credit");

  // queue and timeouts alternate while both wait; LC backpressure keeps order
  lc_ready = 1'b0;
  for (int k = 0; k < 6; k++) begin
    send_lreq(1'b0, CPL_UR, FT_MRD32, 10'd1, 4'hF, 4'h0, 64'h100 + 4 * k, 16'h0C00 + k, 10'(k),
              3'd0, 3'd0);
  end
  fork
    begin
      for (int k = 0; k < 6; k++) begin
        @(negedge clk);
        tmo_h.valid = 1'b1;
        tmo_h.req_id = 16'h0D00 + k;
        tmo_h.tag = 10'(k);
        tmo_h.tc = 3'd0;
        tmo_h.attr = 3'd0;
        tmo_h.byte_count = 13'd64;
        tmo_h.lower_addr = 7'h00;
        @(posedge clk);
        while (!tmo_h.ready) @(posedge clk);
      end
      @(negedge clk);
      tmo_h.valid = 1'b0;
    end
    begin
      idle(5);
      lc_ready = 1'b1;
    end
  join
  idle(6);
  begin
    int   queue_seen;
    int   timeout_seen;
    int   run;
    logic last_from_timeout;
    queue_seen = 0;
    timeout_seen = 0;
    run = 0;
    check(cpl_hdr.size() == 12, $sformatf("%0d completions after round robin", cpl_hdr.size()));
    foreach (cpl_hdr[k]) begin
      bit from_timeout;
      from_timeout = cpl_hdr[k][47:45] == CPL_CA;
      if (from_timeout) begin
        check(cpl_hdr[k][95:80] == 16'h0D00 + timeout_seen, "timeouts in order");
        timeout_seen++;
      end else begin
        check(cpl_hdr[k][95:80] == 16'h0C00 + queue_seen, "queue in order");
        queue_seen++;
      end
      run = (k > 0 && from_timeout == last_from_timeout) ? run + 1 : 1;
      if (queue_seen < 6 && timeout_seen < 6) check(run <= 1, "round robin while both wait");
      last_from_timeout = from_timeout;
    end
  end
  check(np_credits == 6, "credits for queued answers only");
  clear_monitors();

  // a full queue of 32 register reads behind a stalled LC, then drained with backpressure
  lc_ready = 1'b0;
  for (int k = 0; k < 32; k++) begin
    send_lreq(1'b1, CPL_SC, FT_MRD32, 10'd1, 4'hF, 4'h0, bar + 16'(nk_hdr_at("NK_SPAD_OWN", k % 8)),
              16'h0E00 + k, 10'(k), 3'd0, 3'd0);
  end
  fork
    for (int k = 0; k < 200; k++) begin
      @(negedge clk);
      lc_ready = 1'($urandom_range(0, 1));
    end
  join
  lc_ready = 1'b1;
  idle(4);
  check(cpl_hdr.size() == 32, "all 32 queued reads answered");
  for (int k = 0; k < 32; k++) begin
    logic [31:0] value;
    value = (k % 8 == 2) ? 32'h1111_2222 : (k % 8 == 3) ? 32'h3333_4444 : 32'h0;
    expect_cpl(
        expected_cpl(
        1, CPL_SC, 16'h0E00 + k, 10'(k), 3'd0, 3'd0, 4, 7'(nk_hdr_at("NK_SPAD_OWN", k % 8)), 1), {
        32'd0, value}, 1, "queued read");
  end
  check(np_credits == 32, "32 credits");
endtask

// random accesses from both sides against a model of the doorbell, scratchpad, MSI-X and mask
// registers
typedef struct {
  logic [31:0] spad[2][8];
  logic [31:0] db_status[2];
  logic [31:0] db_mask[2];
  logic [31:0] addr_lo[2][32];
  logic [31:0] addr_hi[2][32];
  logic [31:0] data[2][32];
  logic [31:0] vctrl[2][32];
  logic [31:0] src_vec[2][6];
  logic [31:0] db_vec[2][32];
  logic [31:0] err_mask;
} model_t;

model_t model;

function automatic bit model_read(input int side, input logic [15:0] offset,
                                  output logic [31:0] value);
  value = 0;
  for (int i = 0; i < 8; i++) begin
    if (offset == nk_hdr_at("NK_SPAD_OWN", i)) value = model.spad[side][i];
    if (offset == nk_hdr_at("NK_SPAD_PEER", i)) value = model.spad[1-side][i];
  end
  if (offset == nk_hdr("NK_DB_STATUS")) value = model.db_status[side];
  if (offset == nk_hdr("NK_DB_MASK")) value = model.db_mask[side];
  if (offset == nk_hdr("NK_ERR_MASK")) value = model.err_mask;
  for (int v = 0; v < 32; v++) begin
    logic [15:0] entry;
    entry = 16'(nk_hdr_at("NK_MSIX_ENTRY", v));
    if (offset == entry + 16'(nk_hdr("NK_MSIX_ADDR_LO"))) value = model.addr_lo[side][v];
    if (offset == entry + 16'(nk_hdr("NK_MSIX_ADDR_HI"))) value = model.addr_hi[side][v];
    if (offset == entry + 16'(nk_hdr("NK_MSIX_DATA"))) value = model.data[side][v];
    if (offset == entry + 16'(nk_hdr("NK_MSIX_VCTRL"))) value = model.vctrl[side][v];
    if (offset == nk_hdr_at("NK_MSIX_DB_VEC", v)) value = model.db_vec[side][v];
  end
  for (int s = 0; s < 6; s++) begin
    if (offset == nk_hdr_at("NK_MSIX_SRC_VEC", s)) value = model.src_vec[side][s];
  end
  return 1'b1;
endfunction

function automatic void model_write(input int side, input logic [15:0] offset,
                                    input logic [31:0] value, inout logic [31:0] ring[2],
                                    inout logic [31:0] clear[2]);
  for (int i = 0; i < 8; i++) begin
    if (offset == nk_hdr_at("NK_SPAD_OWN", i)) model.spad[side][i] = value;
    if (offset == nk_hdr_at("NK_SPAD_PEER", i)) model.spad[1-side][i] = value;
  end
  if (offset == nk_hdr("NK_DB_STATUS")) clear[side] |= value;
  if (offset == nk_hdr("NK_DB_RING")) ring[1-side] |= value;
  if (offset == nk_hdr("NK_DB_MASK")) model.db_mask[side] = value;
  if (offset == nk_hdr("NK_ERR_MASK")) model.err_mask = value & nk_hdr("NK_ERR_TYPES_MASK");
  for (int v = 0; v < 32; v++) begin
    logic [15:0] entry;
    entry = 16'(nk_hdr_at("NK_MSIX_ENTRY", v));
    if (offset == entry + 16'(nk_hdr("NK_MSIX_ADDR_LO"))) begin
      model.addr_lo[side][v] = value & nk_hdr("NK_MSIX_ADDR_LO_ADDR_MASK");
    end
    if (offset == entry + 16'(nk_hdr("NK_MSIX_ADDR_HI"))) model.addr_hi[side][v] = value;
    if (offset == entry + 16'(nk_hdr("NK_MSIX_DATA"))) model.data[side][v] = value;
    if (offset == entry + 16'(nk_hdr("NK_MSIX_VCTRL"))) begin
      model.vctrl[side][v] = value & nk_hdr("NK_MSIX_VCTRL_MASKED_MASK");
    end
    if (offset == nk_hdr_at("NK_MSIX_DB_VEC", v)) begin
      model.db_vec[side][v] = value & nk_hdr("NK_MSIX_VEC_VECTOR_MASK");
    end
  end
  for (int s = 0; s < 6; s++) begin
    if (offset == nk_hdr_at("NK_MSIX_SRC_VEC", s)) begin
      model.src_vec[side][s] = value & nk_hdr("NK_MSIX_VEC_VECTOR_MASK");
    end
  end
endfunction

function automatic logic [15:0] random_offset();
  case ($urandom_range(
      0, 7
  ))
    0: return 16'(nk_hdr_at("NK_SPAD_OWN", $urandom_range(0, 7)));
    1: return 16'(nk_hdr_at("NK_SPAD_PEER", $urandom_range(0, 7)));
    2: return 16'(nk_hdr("NK_DB_STATUS"));
    3: return 16'(nk_hdr("NK_DB_RING"));
    4: return 16'(nk_hdr("NK_DB_MASK"));
    5: return 16'(nk_hdr_at("NK_MSIX_ENTRY", $urandom_range(0, 31)) + 4 * $urandom_range(0, 3));
    6: return 16'(nk_hdr_at("NK_MSIX_DB_VEC", $urandom_range(0, 31)));
    default: return 16'(nk_hdr_at("NK_MSIX_SRC_VEC", $urandom_range(0, 5)));
  endcase
endfunction

task automatic test_random();
  // MSI-X stays off so that PBA and messages are not part of the model
  @(negedge clk);
  cfg_h.msix_en = 1'b0;
  cfg_c.msix_en = 1'b0;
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

  for (int cycle = 0; cycle < 3000; cycle++) begin
    access_t a[2];
    logic [63:0] rd[2];
    logic [31:0] expected[2];
    logic [31:0] ring[2];
    logic [31:0] clear[2];
    for (int s = 0; s < 2; s++) begin
      if ($urandom_range(0, 3) == 0) begin
        a[s] = no_access();
      end else begin
        a[s] = dword_access(1'($urandom_range(0, 1)), random_offset(), $urandom);
      end
      if (a[s].en && !a[s].write) void'(model_read(s, a[s].offset, expected[s]));
      ring[s]  = 0;
      clear[s] = 0;
    end
    for (int s = 0; s < 2; s++) begin
      if (a[s].en && a[s].write) model_write(s, a[s].offset, a[s].wdata[31:0], ring, clear);
    end
    for (int s = 0; s < 2; s++) model.db_status[s] = (model.db_status[s] & ~clear[s]) | ring[s];
    apply(a[H], a[C], rd[H], rd[C]);
    for (int s = 0; s < 2; s++) begin
      if (a[s].en && !a[s].write) begin
        logic [31:0] got;
        got = a[s].offset[2] ? rd[s][63:32] : rd[s][31:0];
        check(got == expected[s], $sformatf(
              "cycle %0d side %0d offset 0x%04h: 0x%08h, model 0x%08h",
              cycle,
              s,
              a[s].offset,
              got,
              expected[s]
              ));
      end
    end
  end
endtask

// A software exit from containment waits for the settle time and for the flush, and a
// hardware entry cancels an exit that is waiting.
task automatic test_contain_exit();
  write32(C, nk_hdr("NK_ERR_CONTAIN"), nk_hdr("NK_ERR_CONTAIN_H_MASK"));
  idle(1);
  check(contained == 2'b01, "software enters H containment");
  @(negedge clk);
  flush_busy = 2'b01;
  idle(20);
  write32(H, nk_hdr("NK_ERR_CONTAIN"), 0);
  idle(30);
  check(contained == 2'b01, "exit held while the flush is busy");
  expect32(C, nk_hdr("NK_ERR_CONTAIN"), 32'h1, "CONTAIN shows H contained while the exit waits");
  @(negedge clk);
  flush_busy = 2'b00;
  idle(2);
  check(contained == 2'b00, "held exit applied once the flush is over");

  // a flush of the other side does not hold this one
  write32(C, nk_hdr("NK_ERR_CONTAIN"), nk_hdr("NK_ERR_CONTAIN_C_MASK"));
  @(negedge clk);
  flush_busy = 2'b01;
  idle(20);
  write32(C, nk_hdr("NK_ERR_CONTAIN"), 0);
  idle(1);
  check(contained == 2'b00, "C leaves while only H is flushing");
  @(negedge clk);
  flush_busy = 2'b00;

  // an exit written right after entry waits for the settle time
  write32(C, nk_hdr("NK_ERR_CONTAIN"), nk_hdr("NK_ERR_CONTAIN_C_MASK"));
  write32(C, nk_hdr("NK_ERR_CONTAIN"), 0);
  idle(1);
  check(contained == 2'b10, "exit waits for the settle time");
  idle(20);
  check(contained == 2'b00, "exit applied after the settle time");

  // a link down cancels a held exit, and so does a write of 1
  write32(C, nk_hdr("NK_ERR_CONTAIN"), nk_hdr("NK_ERR_CONTAIN_H_MASK"));
  @(negedge clk);
  flush_busy = 2'b01;
  idle(20);
  write32(H, nk_hdr("NK_ERR_CONTAIN"), 0);
  idle(4);
  @(negedge clk);
  cfg_h.link_up = 1'b0;
  idle(4);
  @(negedge clk);
  cfg_h.link_up = 1'b1;
  flush_busy = 2'b00;
  idle(20);
  check(contained == 2'b01, "link down cancelled the held exit");
  @(negedge clk);
  flush_busy = 2'b01;
  write32(H, nk_hdr("NK_ERR_CONTAIN"), 0);
  write32(H, nk_hdr("NK_ERR_CONTAIN"), nk_hdr("NK_ERR_CONTAIN_H_MASK"));
  @(negedge clk);
  flush_busy = 2'b00;
  idle(20);
  check(contained == 2'b01, "a write of 1 cancelled the held exit");
  write32(H, nk_hdr("NK_ERR_CONTAIN"), 0);
  idle(1);
  check(contained == 2'b00, "exit with nothing to flush");
endtask

// Containment drops the requests queued at its start with their credits, answers those
// that come later, and refused reads are answered with UR without a credit.
task automatic test_lreq_contain();
  logic [63:0] bar;
  bar = 64'h0000_0040_1234_0000;
  write32(H, nk_hdr_at("NK_SPAD_OWN", 1), 32'h5555_6666);
  clear_monitors();
  np_credits = 0;

  // the first request goes to the LC register at once, four wait in the queue
  lc_ready = 1'b0;
  for (int k = 0; k < 5; k++) begin
    send_lreq(1'b1, CPL_SC, FT_MRD32, 10'd1, 4'hF, 4'h0, bar + 16'(nk_hdr_at("NK_SPAD_OWN", 1)),
              16'h0F00 + k, 10'(k), 3'd0, 3'd0);
  end
  idle(4);
  @(negedge clk);
  lreq_contained = 1'b1;
  idle(2);
  check(lreq_flush_busy, "discard busy with requests queued");
  idle(6);
  check(!lreq_flush_busy, "discard over");
  check(np_credits == 4, $sformatf("%0d credits for 4 dropped requests", np_credits));
  @(negedge clk);
  lc_ready = 1'b1;
  idle(4);
  check(cpl_hdr.size() == 1, $sformatf("%0d completions, expected the one already offered",
                                       cpl_hdr.size()));
  expect_cpl(expected_cpl(1, CPL_SC, 16'h0F00, 10'h000, 3'd0, 3'd0, 4,
                          7'(nk_hdr_at("NK_SPAD_OWN", 1)), 1), 64'h5555_6666, 1,
             "completion offered before containment");
  check(np_credits == 5, "credit of the completion offered before containment");

  // a register read made while contained is answered
  send_lreq(1'b1, CPL_SC, FT_MRD32, 10'd1, 4'hF, 4'h0, bar + 16'(nk_hdr_at("NK_SPAD_OWN", 1)),
            16'h0F10, 10'h010, 3'd0, 3'd0);
  idle(4);
  expect_cpl(expected_cpl(1, CPL_SC, 16'h0F10, 10'h010, 3'd0, 3'd0, 4,
                          7'(nk_hdr_at("NK_SPAD_OWN", 1)), 1), 64'h5555_6666, 1,
             "register read while contained");
  check(np_credits == 6, "credit of the read made while contained");

  // a read refused by a flush, 4-DW form, answered with UR and its original ID and tag
  @(negedge clk);
  refuse_h.valid = 1'b1;
  refuse_h.hdr = '0;
  refuse_h.hdr[31:24] = FT_MRD64;
  refuse_h.hdr[22:20] = 3'd2;
  refuse_h.hdr[18] = 1'b1;
  refuse_h.hdr[13:12] = 2'b01;
  refuse_h.hdr[9:0] = 10'd8;
  refuse_h.hdr[35:32] = 4'hE;
  refuse_h.hdr[39:36] = 4'h7;
  refuse_h.hdr[63:48] = 16'hBEEF;
  refuse_h.hdr[95:64] = 32'h0000_0001;
  refuse_h.hdr[127:96] = 32'h0000_1064;
  refuse_h.orig_req_id = 16'h0A55;
  refuse_h.orig_tag = 10'h2F3;
  @(posedge clk);
  check(refuse_h.ready, "refused read taken at once");
  @(negedge clk);
  refuse_h.valid = 1'b0;
  idle(4);
  expect_cpl(expected_cpl(0, CPL_UR, 16'h0A55, 10'h2F3, 3'd2, 3'b101,
                          expected_byte_count(FT_MRD64, 10'd8, 4'hE, 4'h7), 7'h65, 0), '0, 0,
             "UR for a refused read");
  check(np_credits == 6, "a refused read released a credit here");
  @(negedge clk);
  lreq_contained = 1'b0;
  idle(2);
endtask

`include "tb_checks_pfx.svh"
