// First-error prefix log tests of the register unit testbench

// typed in from the register map, section Errors and containment
localparam logic [15:0] FIRST_PFX_OFFSET = 16'h1030;
localparam logic [31:0] FIRST_INFO_PFX_BIT = 32'h0000_0200;
localparam int TYPE_UR_PASID = 17;
localparam int TYPE_UR_PREFIX = 18;

task automatic inject_pfx(input int source, input int t, input int side, input logic [127:0] hdr,
                          input logic pfx_valid, input logic [31:0] pfx);
  @(negedge clk);
  tb_events[source][0] = '{
      valid: 1'b1,
      etype: err_type_e'(t),
      side: side_e'(side),
      hdr: hdr,
      pfx_valid: pfx_valid,
      pfx: pfx
  };
  @(negedge clk);
  tb_events[source][0] = '0;
endtask

function automatic logic [31:0] info_word(input int t, input int side, input bit pfx_valid);
  return 32'h8000_0000 | (pfx_valid ? FIRST_INFO_PFX_BIT : 32'h0) | (32'(side) << 8) | 32'(t);
endfunction

task automatic clear_first_error();
  write32(H, nk_hdr("NK_ERR_FIRST_INFO"), nk_hdr("NK_ERR_FIRST_INFO_VALID_MASK"));
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), 0, "first error cleared");
  expect32(H, FIRST_PFX_OFFSET, 0, "first prefix cleared");
endtask

task automatic test_first_pfx();
  logic [31:0] pasid_pfx;
  logic [31:0] other_pfx;
  pasid_pfx = 32'h91C1_2345;
  other_pfx = 32'h9100_0000;

  expect32(H, FIRST_PFX_OFFSET, 0, "FIRST_PFX after reset");
  expect32(C, FIRST_PFX_OFFSET, 0, "FIRST_PFX after reset, chassis");

  // a PASID miss with its prefix: logged, counted, non-fatal pulse and interrupt on H
  clear_monitors();
  inject_pfx(ERR_SRC_XLAT_H, TYPE_UR_PASID, H, {4{32'h1717_0000}}, 1'b1, pasid_pfx);
  idle(3);
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), info_word(TYPE_UR_PASID, H, 1'b1),
           "PASID miss logged with its prefix");
  expect32(C, FIRST_PFX_OFFSET, pasid_pfx, "its prefix dword");
  expect32(H, nk_hdr_at("NK_ERR_FIRST_HDR", 0), 32'h1717_0000, "its header");
  expect32(H, nk_hdr("NK_ERR_STATUS"), 32'h1 << TYPE_UR_PASID, "ERR_STATUS bit 17");
  expect32(H, 16'h1084, 1, "ERR_CNT[17]");
  check(pulses[H][1] == 1 && pulses[H][0] == 0 && pulses[H][2] == 0, "ERR_UR_PASID is non-fatal");
  check(pulses[C][0] + pulses[C][1] + pulses[C][2] == 0, "no pulse on the chassis side");
  check(irq_error_count[H] == 1 && irq_error_count[C] == 0, "error interrupt of H");

  // a later report does not replace the log, nor its prefix
  inject_pfx(ERR_SRC_RX_C, TYPE_UR_PREFIX, C, '0, 1'b1, other_pfx);
  idle(3);
  expect32(H, FIRST_PFX_OFFSET, pasid_pfx, "prefix kept while the log is held");
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), info_word(TYPE_UR_PASID, H, 1'b1), "log kept");

  // the prefix register is read-only
  write32(H, FIRST_PFX_OFFSET, 32'hFFFF_FFFF);
  write32(C, FIRST_PFX_OFFSET, 32'h0);
  expect32(H, FIRST_PFX_OFFSET, pasid_pfx, "FIRST_PFX is read-only");
  clear_first_error();

  // a non-PASID prefix: counted, non-fatal on C, logged with bit9 and its dword
  clear_monitors();
  write32(H, nk_hdr("NK_ERR_STATUS"), 32'hFFFF_FFFF);
  inject_pfx(ERR_SRC_RX_C, TYPE_UR_PREFIX, C, {4{32'h1818_0000}}, 1'b1, 32'h5A00_0001);
  idle(3);
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), info_word(TYPE_UR_PREFIX, C, 1'b1),
           "unsupported prefix logged");
  expect32(H, FIRST_PFX_OFFSET, 32'h5A00_0001, "unsupported prefix dword as it arrived");
  expect32(H, nk_hdr("NK_ERR_STATUS"), 32'h1 << TYPE_UR_PREFIX, "ERR_STATUS bit 18");
  expect32(H, 16'h1088, 2, "ERR_CNT[18] holds both reports");
  check(pulses[C][1] == 1 && pulses[C][0] == 0 && pulses[C][2] == 0, "ERR_UR_PREFIX is non-fatal");
  check(irq_error_count[C] == 1 && irq_error_count[H] == 0, "error interrupt of C");
  clear_first_error();

  // a report without a prefix logs zero, whatever its source drove beside it
  inject_pfx(ERR_SRC_EGR_H, ERR_CONTAINED_DROP, C, {4{32'h0C0C_0000}}, 1'b0, 32'hDEAD_BEEF);
  idle(3);
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), info_word(ERR_CONTAINED_DROP, C, 1'b0),
           "report without a prefix");
  expect32(H, FIRST_PFX_OFFSET, 0, "no prefix logged");
  clear_first_error();

  // among reports of one cycle the lowest source is logged with its own prefix
  @(negedge clk);
  tb_events[ERR_SRC_RX_C][0] = '{
      valid: 1'b1,
      etype: ERR_UR_WIN_MISS,
      side: SIDE_C,
      hdr: 128'h11,
      pfx_valid: 1'b0,
      pfx: '0
  };
  tb_events[ERR_SRC_XLAT_H][0] = '{
      valid: 1'b1,
      etype: ERR_UR_PASID,
      side: SIDE_H,
      hdr: 128'h22,
      pfx_valid: 1'b1,
      pfx: pasid_pfx
  };
  @(negedge clk);
  tb_events = '0;
  idle(3);
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), info_word(ERR_UR_WIN_MISS, C, 1'b0),
           "lower source without a prefix logged");
  expect32(H, FIRST_PFX_OFFSET, 0, "the other source's prefix not logged");
  clear_first_error();

  @(negedge clk);
  tb_events[ERR_SRC_RX_H][0] = '{
      valid: 1'b1,
      etype: ERR_UR_PASID,
      side: SIDE_H,
      hdr: 128'h33,
      pfx_valid: 1'b1,
      pfx: other_pfx
  };
  tb_events[ERR_SRC_EGR_C][0] = '{
      valid: 1'b1,
      etype: ERR_CONTAINED_DROP,
      side: SIDE_H,
      hdr: 128'h44,
      pfx_valid: 1'b1,
      pfx: pasid_pfx
  };
  @(negedge clk);
  tb_events = '0;
  idle(3);
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), info_word(ERR_UR_PASID, H, 1'b1),
           "lower source with a prefix logged");
  expect32(H, FIRST_PFX_OFFSET, other_pfx, "its prefix, PASID 0");

  // a clear in the cycle in which a tagged report reaches the registers keeps that report
  @(negedge clk);
  tb_events[ERR_SRC_EGR_H][0] = '{
      valid: 1'b1,
      etype: ERR_CONTAINED_DROP,
      side: SIDE_C,
      hdr: 128'h55,
      pfx_valid: 1'b1,
      pfx: pasid_pfx
  };
  @(negedge clk);
  tb_events   = '0;
  reg_c.valid = 1'b1;
  reg_c.write = 1'b1;
  reg_c.addr  = 13'(nk_hdr("NK_ERR_FIRST_INFO") >> 3);
  reg_c.strb  = 8'h0F;
  reg_c.wdata = {2{nk_hdr("NK_ERR_FIRST_INFO_VALID_MASK")}};
  @(negedge clk);
  reg_c.valid = 1'b0;
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), info_word(ERR_CONTAINED_DROP, C, 1'b1),
           "report logged by the clearing cycle");
  expect32(H, FIRST_PFX_OFFSET, pasid_pfx, "with its prefix");
  clear_first_error();

  // a masked PASID miss is counted but not logged
  write32(H, nk_hdr("NK_ERR_MASK"), 32'h1 << TYPE_UR_PASID);
  write32(H, 16'h1084, 0);
  clear_monitors();
  inject_pfx(ERR_SRC_XLAT_C, TYPE_UR_PASID, C, '0, 1'b1, pasid_pfx);
  idle(3);
  expect32(H, 16'h1084, 1, "masked ERR_UR_PASID counted");
  expect32(H, nk_hdr("NK_ERR_FIRST_INFO"), 0, "masked type not logged");
  expect32(H, FIRST_PFX_OFFSET, 0, "masked type's prefix not logged");
  check(pulses[C][1] == 0 && irq_error_count[C] == 0, "masked type raised a pulse");
  write32(H, nk_hdr("NK_ERR_MASK"), 0);
endtask
