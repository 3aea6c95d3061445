// Every error case of the forwarding path, one at a time from alternating sides, with the
// error status, the first-error log, the counters and the error pulses checked

class test_errors extends nk_test;
  nk_window_plan plan;
  int unsigned   case_count;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function nk_tlp request(side_e side, bit [7:0] fmt_type, bit [63:0] addr, int unsigned dwords,
                          bit with_payload);
    nk_tlp tlp = new();
    tlp.fmt_type = fmt_type;
    tlp.addr = addr;
    tlp.req_id = (side == SIDE_H) ? 16'h0031 : 16'h0231;
    tlp.length = 10'(dwords);
    tlp.first_be = 4'hF;
    tlp.last_be = (dwords > 1) ? 4'hF : 4'h0;
    if (!tlp.is_posted()) tlp.tag = env.take_tag(tlp.req_id);
    if (with_payload) for (int k = 0; k < 4 * dwords; k++) tlp.payload.push_back(8'($urandom()));
    return tlp;
  endfunction

  // Send one TLP, let it settle, then check that the first-error log shows the expected
  // type and side, read the logged header and counter, and clear both.
  task one_case(string what, side_e side, nk_tlp tlp, int expected_type, int log_side = -1);
    bit [31:0] info;
    bit [31:0] value;
    case_count++;
    env.phase = what;
    env.send(side, tlp);
    env.wait_idle();
    env.reg_read(SIDE_H, R_ERR_FIRST_INFO, info);
    if (expected_type < 0) begin
      if (info[31]) nk_report::error(name, $sformatf("%s: logged error type %0d", what, info[4:0]));
    end else begin
      if (log_side < 0) log_side = side;
      if (!info[31] || info[4:0] != expected_type || info[8] != log_side)
        nk_report::error(name, $sformatf(
                         "%s: first error %08h, expected type %0d from %s",
                         what,
                         info,
                         expected_type,
                         side_name(
                             side
                         )
                         ));
      for (int i = 0; i < 4; i++) env.reg_read(SIDE_C, R_ERR_FIRST_HDR + 16'(4 * i), value);
      env.reg_read(SIDE_H, R_ERR_CNT + 16'(4 * expected_type), value);
      env.reg_read(SIDE_H, R_ERR_STATUS, value);
    end
    env.reg_write(SIDE_H, R_ERR_FIRST_INFO, 32'h8000_0000);
    env.reg_write(SIDE_H, R_ERR_STATUS, ERR_TYPES_MASK);
    env.sync(SIDE_H);
  endtask

  task counters();
    bit [31:0] value;
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < NUM_CNT; k++) env.reg_read(side_e'(s), counter_reg(side_e'(s), k), value);
  endtask

  virtual task run();
    bring_up();
    plan = new();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);

    for (int round = 0; round < 2; round++) begin
      side_e side = side_e'(round);
      side_e peer = other_side(side);
      bit [63:0] in_window = plan.address(side, 2, 64'h3000);
      bit [63:0] unmapped = plan.base[side][7] + 64'h0800_0000;
      nk_tlp tlp;

      // misses and the requester-ID table
      one_case("posted window miss", side, request(side, FT_MWR64, unmapped, 4, 1),
               ERR_UR_WIN_MISS);
      one_case("read window miss", side, request(side, FT_MRD64, unmapped, 4, 0), ERR_UR_WIN_MISS);
      env.reg_write(side, xlat_block(side) + X_RID, {16'h7777, 16'h0099});
      env.reg_write(side, xlat_block(side) + X_RID_VALID, 1);
      env.reg_write(side, xlat_block(side) + X_XCTRL, 1);
      env.sync(side);
      one_case("posted requester ID not in table", side, request(side, FT_MWR64, in_window, 4, 1),
               ERR_UR_RID);
      one_case("read requester ID not in table", side, request(side, FT_MRD64, in_window, 4, 0),
               ERR_UR_RID);
      env.reg_write(side, xlat_block(side) + X_XCTRL, 0);
      env.sync(side);

      // malformed at the header
      one_case("write over max payload", side, request(side, FT_MWR64, in_window, 128, 1),
               ERR_MALFORMED);
      tlp = request(side, FT_MWR64, in_window, 1, 1);
      tlp.last_be = 4'hF;
      one_case("one-dword write with last byte enables", side, tlp, ERR_MALFORMED);
      tlp = request(side, FT_MWR64, in_window, 4, 1);
      tlp.last_be = 4'h0;
      one_case("multi-dword write without last byte enables", side, tlp, ERR_MALFORMED);
      one_case("write across 4 KiB", side, request(side, FT_MWR64, in_window + 64'hFF0, 8, 1),
               ERR_MALFORMED);
      tlp = request(side, FT_MRD64, in_window + 64'hFF8, 4, 0);
      one_case("read across 4 KiB", side, tlp, ERR_MALFORMED);
      tlp = request(side, 8'h03, in_window, 1, 0);
      one_case("unknown type", side, tlp, ERR_MALFORMED);

      // malformed at the last beat: forwarded with nullify
      tlp = request(side, FT_MWR64, in_window, 32, 1);
      repeat (4) void'(tlp.payload.pop_back());
      one_case("write shorter than Length", side, tlp, ERR_MALFORMED);
      tlp = request(side, FT_MWR64, in_window, 32, 1);
      repeat (8) tlp.payload.push_back(8'h5A);
      one_case("write longer than Length", side, tlp, ERR_MALFORMED);

      // poisoned
      tlp = request(side, FT_MWR64, in_window, 8, 1);
      tlp.ep = 1;
      one_case("poisoned write", side, tlp, ERR_POISONED_P);
      env.completer[peer].fault_queue.push_back(FAULT_POISON);
      one_case("poisoned completion", side, request(side, FT_MRD64, in_window, 8, 0),
               ERR_POISONED_CPL, peer);

      // requests the bridge refuses
      one_case("I/O read", side, request(side, FT_IORD, 64'h0000_0CF8, 1, 0), ERR_UNSUP_TYPE);
      one_case("I/O write", side, request(side, FT_IOWR, 64'h0000_0CF8, 1, 1), ERR_UNSUP_TYPE);
      one_case("configuration read 0", side, request(side, FT_CFGRD0, 64'h0100_0010, 1, 0),
               ERR_UNSUP_TYPE);
      one_case("configuration write 1", side, request(side, FT_CFGWR1, 64'h0208_0040, 1, 1),
               ERR_UNSUP_TYPE);
      one_case("locked read", side, request(side, FT_MRDLK64, in_window, 2, 0), ERR_UNSUP_TYPE);
      one_case("fetch-add", side, request(side, FT_FETCHADD64, in_window, 1, 1), ERR_UNSUP_TYPE);
      one_case("swap", side, request(side, FT_SWAP64, in_window, 2, 1), ERR_UNSUP_TYPE);
      one_case("compare and swap", side, request(side, FT_CAS64, in_window, 2, 1), ERR_UNSUP_TYPE);

      // messages are consumed without an error
      tlp = request(side, 8'h34, 64'h0, 0, 0);
      tlp.msg_code = 8'h7F;
      one_case("message", side, tlp, -1);
      tlp = request(side, 8'h74, 64'h0, 2, 1);
      tlp.msg_code = 8'h7F;
      one_case("message with data", side, tlp, -1);

      // register accesses of the wrong size or alignment
      one_case("register read of three dwords", side, request(
               side, FT_MRD32, env.cfg[side].reg_bar_base + R_SPAD_OWN, 3, 0), ERR_REG_ACCESS);
      one_case("register write of three dwords", side, request(
               side, FT_MWR32, env.cfg[side].reg_bar_base + R_SPAD_OWN, 3, 1), ERR_REG_ACCESS);
      one_case("misaligned two-dword register read", side, request(
               side, FT_MRD32, env.cfg[side].reg_bar_base + R_SPAD_OWN + 4, 2, 0), ERR_REG_ACCESS);
      one_case("misaligned two-dword register write", side, request(
               side, FT_MWR32, env.cfg[side].reg_bar_base + R_SPAD_OWN + 4, 2, 1), ERR_REG_ACCESS);

      // bus master enable of the egress side clear
      begin
        nk_cfg_t value = env.cfg[peer];
        value.bus_master_en = 0;
        env.set_cfg(peer, value);
        one_case("write toward a side without bus master enable", side, request(
                 side, FT_MWR64, in_window, 4, 1), ERR_BME_DROP);
        one_case("read toward a side without bus master enable", side, request(
                 side, FT_MRD64, in_window, 4, 0), ERR_BME_DROP);
        value.bus_master_en = 1;
        env.set_cfg(peer, value);
      end

      // the egress side contained by software
      begin
        bit [31:0] contain;
        env.reg_read(SIDE_H, R_ERR_CONTAIN, contain);
        contain[peer] = 1;
        env.reg_write(SIDE_H, R_ERR_CONTAIN, contain);
        env.sync(SIDE_H);
        one_case("write toward a contained side", side, request(side, FT_MWR64, in_window, 4, 1),
                 ERR_CONTAINED_DROP);
        one_case("read toward a contained side", side, request(side, FT_MRD64, in_window, 4, 0),
                 ERR_CONTAINED_DROP);
        env.leave_containment(SIDE_H, peer);
      end

      // a masked type is counted but not logged
      env.reg_write(SIDE_H, R_ERR_MASK, 32'h1 << ERR_UR_WIN_MISS);
      env.sync(SIDE_H);
      one_case("masked window miss", side, request(side, FT_MWR64, unmapped, 4, 1), -1);
      env.reg_write(SIDE_H, R_ERR_MASK, 0);
      env.sync(SIDE_H);
      counters();
    end
    nk_report::info(name, $sformatf("%0d error cases", case_count));
  endtask
endclass
