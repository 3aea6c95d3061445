// Mismatched max payload and max read request sizes: the configuration error, and TLPs too
// large for the egress side dropped or refused and logged

class test_mps_mismatch extends nk_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  task expect_status(bit [31:0] expected, string what);
    bit [31:0] value;
    env.reg_read(SIDE_H, R_STATUS, value);
    if ((value & 32'hC) != expected)
      nk_report::error(name, $sformatf("%s: STATUS %08h", what, value));
  endtask

  virtual task run();
    nk_window_plan plan = new();
    nk_cfg_t setting;
    bit [31:0] values[$];
    bit [31:0] info;
    nk_tlp read;
    bring_up();
    plan.apply(env);
    // a short timeout toward the host, for the read whose completion is dropped
    env.reg_write(SIDE_H, R_NPT_C + N_PRESCALE, 1);
    env.reg_write(SIDE_H, R_NPT_C + N_LIMIT, 250);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    expect_status(0, "matched settings");

    // host max payload 128 bytes, chassis 256
    env.phase = "max payload mismatch";
    setting = env.cfg[SIDE_H];
    setting.max_payload = 0;
    env.set_cfg(SIDE_H, setting);
    env.cycles(10);
    expect_status(32'h4, "max payload mismatch");
    env.reg_read(SIDE_H, R_ERR_FIRST_INFO, info);
    if (!info[31] || info[4:0] != ERR_CFG_MISMATCH || info[8] != SIDE_H)
      nk_report::error(name, $sformatf("first error %08h, expected the configuration error", info));
    env.reg_write(SIDE_H, R_ERR_FIRST_INFO, 32'h8000_0000);
    env.sync(SIDE_H);

    // a legal 256-byte chassis write cannot leave on the host side
    nk_fill(values, 64, 32'hD9D9_0000);
    env.send(SIDE_C, env.make_write(SIDE_C, plan.address(SIDE_C, 2, 64'h1000), values, 16'h0250));
    // a 128-byte one can
    nk_fill(values, 32, 32'hD8D8_0000);
    env.send(SIDE_C, env.make_write(SIDE_C, plan.address(SIDE_C, 2, 64'h2000), values, 16'h0250));
    env.wait_idle();
    env.reg_read(SIDE_H, R_ERR_FIRST_INFO, info);
    if (!info[31] || info[4:0] != ERR_OVERSIZE || info[8] != SIDE_C)
      nk_report::error(name, $sformatf("first error %08h, expected the oversize write", info));
    env.reg_write(SIDE_H, R_ERR_FIRST_INFO, 32'h8000_0000);
    env.sync(SIDE_H);

    // a host read of 256 bytes: the chassis answers with one 256-byte completion, which
    // cannot go to the host, so the read ends with a timeout completion
    env.completer[SIDE_C].split = 0;
    env.completer[SIDE_C].max_payload = 256;
    read = env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'h3000), 64, 16'h0050);
    env.send(SIDE_H, read);
    env.wait_idle();
    if (read.answer == null || read.answer.status != CPL_CA)
      nk_report::error(name, "the read with a dropped completion did not end with a timeout");

    // max read request: host 512 bytes, chassis 256, so a 512-byte host read is refused
    env.phase = "max read request mismatch";
    setting.max_payload = env.cfg[SIDE_C].max_payload;
    env.set_cfg(SIDE_H, setting);
    setting = env.cfg[SIDE_C];
    setting.max_read_req = 1;
    env.set_cfg(SIDE_C, setting);
    env.cycles(10);
    expect_status(32'h8, "max read request mismatch");
    read = env.make_read(SIDE_H, plan.address(SIDE_H, 2, 64'h4000), 128, 16'h0050);
    env.send(SIDE_H, read);
    env.wait_idle();
    if (read.answer == null || read.answer.status != CPL_UR)
      nk_report::error(name, "a read over the egress max read request size was not refused");
    setting.max_read_req = env.cfg[SIDE_H].max_read_req;
    env.set_cfg(SIDE_C, setting);
    env.cycles(10);
    expect_status(0, "matched again");
  endtask
endclass
