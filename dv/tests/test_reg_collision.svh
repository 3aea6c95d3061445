// Register accesses from both sides that meet in one cycle

class test_reg_collision extends nk_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function nk_tlp reg_write_tlp(side_e side, bit [15:0] offset, bit [31:0] value);
    bit [31:0] values[$];
    values.push_back(value);
    return env.make_write(side, env.cfg[side].reg_bar_base + offset, values, env.sw_rid(side));
  endfunction

  // Two accesses whose first beats reach the bridge in the same cycle
  task together(nk_tlp from_h, nk_tlp from_c);
    longint when;
    env.wait_idle(10);
    when = env.now() + 8;
    from_h.not_before = when;
    from_c.not_before = when;
    env.send(SIDE_H, from_h);
    env.send(SIDE_C, from_c);
    env.wait_idle(10);
    if (from_h.rx_time != from_c.rx_time)
      nk_report::error(name, $sformatf(
                       "accesses did not meet: cycles %0d and %0d", from_h.rx_time, from_c.rx_time
                       ));
  endtask

  task expect_value(side_e side, bit [15:0] offset, bit [31:0] expected, string what);
    bit [31:0] value;
    env.reg_read(side, offset, value);
    if (value != expected)
      nk_report::error(name, $sformatf(
                       "%s: %s reads %08h, expected %08h", what, side_name(side), value, expected));
  endtask

  virtual task run();
    nk_tlp read;
    bring_up();
    env.phase = "writes that meet";

    // host's scratchpad 0 from both sides: the chassis write is applied second
    together(reg_write_tlp(SIDE_H, R_SPAD_OWN, 32'h1111_1111), reg_write_tlp(
             SIDE_C, R_SPAD_PEER, 32'h2222_2222));
    expect_value(SIDE_H, R_SPAD_OWN, 32'h2222_2222, "scratchpad written by both");
    expect_value(SIDE_C, R_SPAD_PEER, 32'h2222_2222, "scratchpad written by both");

    // a shared register
    together(reg_write_tlp(SIDE_H, window_reg(SIDE_H, 5, W_XLAT_HI), 32'h0000_00AA), reg_write_tlp(
             SIDE_C, window_reg(SIDE_H, 5, W_XLAT_HI), 32'h0000_00BB));
    expect_value(SIDE_H, window_reg(SIDE_H, 5, W_XLAT_HI), 32'h0000_00BB, "shared register");

    // a read meets a write of the other side: it sees the value before the write
    env.phase = "read meets write";
    env.reg_write(SIDE_H, R_SPAD_OWN + 4, 32'h3333_3333);
    env.sync(SIDE_H);
    read = env.make_read(SIDE_H, H_BAR + R_SPAD_OWN + 4, 1, H_SW_RID);
    together(read, reg_write_tlp(SIDE_C, R_SPAD_PEER + 4, 32'h4444_4444));
    check_read(read, 32'h3333_3333, "host read against chassis write");
    read = env.make_read(SIDE_C, C_BAR + R_SPAD_PEER + 4, 1, C_SW_RID);
    together(reg_write_tlp(SIDE_H, R_SPAD_OWN + 4, 32'h5555_5555), read);
    check_read(read, 32'h4444_4444, "chassis read against host write");
    expect_value(SIDE_C, R_SPAD_PEER + 4, 32'h5555_5555, "after both");

    // A ring and a clear of a set doorbell bit in one cycle: the bit stays set, and because it
    // was set already the ring sends no second message.
    env.phase = "ring meets clear";
    env.reg_write(SIDE_C, R_DB_RING, 32'h0000_0008);
    env.sync(SIDE_C);
    expect_value(SIDE_H, R_DB_STATUS, 32'h0000_0008, "doorbell rung");
    together(reg_write_tlp(SIDE_H, R_DB_STATUS, 32'h0000_0008), reg_write_tlp(
             SIDE_C, R_DB_RING, 32'h0000_0008));
    expect_value(SIDE_H, R_DB_STATUS, 32'h0000_0008, "doorbell rung and cleared at once");
    env.reg_write(SIDE_H, R_DB_STATUS, 32'h0000_0008);
    expect_value(SIDE_H, R_DB_STATUS, 32'h0, "doorbell cleared");

    // the other way round: host rings the chassis while the chassis clears
    env.reg_write(SIDE_H, R_DB_RING, 32'h8000_0000);
    env.sync(SIDE_H);
    together(reg_write_tlp(SIDE_H, R_DB_RING, 32'h8000_0000), reg_write_tlp(
             SIDE_C, R_DB_STATUS, 32'h8000_0000));
    expect_value(SIDE_C, R_DB_STATUS, 32'h8000_0000, "chassis doorbell rung and cleared at once");
  endtask

  task check_read(nk_tlp read, bit [31:0] expected, string what);
    bit [31:0] value;
    env.wait_idle(10);
    if (read.answer == null || read.answer.payload.size() < 4) begin
      nk_report::error(name, {what, ": no data"});
      return;
    end
    value = {
      read.answer.payload[3], read.answer.payload[2], read.answer.payload[1], read.answer.payload[0]
    };
    if (value != expected)
      nk_report::error(name, $sformatf("%s: read %08h, expected %08h", what, value, expected));
  endtask
endclass
