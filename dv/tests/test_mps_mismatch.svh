// Mismatched max payload and max read request sizes: the configuration error on both sides,
// and TLPs too large for the egress side dropped or refused and logged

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

  // One mismatch of max payload, then the match restored. The report is counted once and
  // pulses both controllers; each side's error interrupt goes through its own vector. The
  // interrupt is raised only when the ERR_STATUS bit was clear, so the round clears it
  // first unless keep_status is set.
  task mismatch_round(string what, bit pulses, bit host_message, bit chassis_message,
                      bit read_request = 0, bit keep_status = 0);
    nk_cfg_t setting;
    int unsigned vector[2];
    int unsigned pulses_before[2];
    int unsigned messages_before[2];
    bit [31:0] count_before;
    bit [31:0] count_after;
    env.phase = what;
    if (!keep_status) begin
      env.reg_write(SIDE_H, R_ERR_STATUS, 32'h1 << ERR_CFG_MISMATCH);
      env.sync(SIDE_H);
      env.cycles(20);
    end
    for (int side = 0; side < 2; side++) begin
      vector[side] = env.model.src_vec[side][IRQ_ERROR][4:0];
      pulses_before[side] = env.pulses_seen[side][SEV_COR];
      messages_before[side] = env.sb.messages[side][vector[side]];
    end
    env.reg_read(SIDE_H, R_ERR_CNT + 16'(4 * ERR_CFG_MISMATCH), count_before);
    setting = env.cfg[SIDE_C];
    if (read_request) setting.max_read_req = env.cfg[SIDE_H].max_read_req - 3'd1;
    else setting.max_payload = env.cfg[SIDE_H].max_payload + 3'd1;
    env.set_cfg(SIDE_C, setting);
    env.cycles(60);
    expect_status(read_request ? 32'h8 : 32'h4, what);
    env.reg_read(SIDE_C, R_ERR_CNT + 16'(4 * ERR_CFG_MISMATCH), count_after);
    if (count_after - count_before != 1)
      nk_report::error(name, $sformatf("%s: ERR_CNT of ERR_CFG_MISMATCH grew by %0d, expected 1",
                                       what, count_after - count_before));
    for (int side = 0; side < 2; side++) begin
      bit message = (side == SIDE_H) ? host_message : chassis_message;
      int unsigned pulses_now = env.pulses_seen[side][SEV_COR] - pulses_before[side];
      int unsigned messages_now = env.sb.messages[side][vector[side]] - messages_before[side];
      if (pulses_now != (pulses ? 1 : 0))
        nk_report::error(name, $sformatf("%s: %0d correctable pulses on %s, expected %0d", what,
                                         pulses_now, side_name(side_e'(side)), pulses ? 1 : 0));
      if (messages_now != (message ? 1 : 0))
        nk_report::error(name, $sformatf("%s: %0d error messages (vector %0d) on %s TX, expected %0d",
                                         what, messages_now, vector[side], side_name(side_e'(side)),
                                         message ? 1 : 0));
    end
    setting.max_payload = env.cfg[SIDE_H].max_payload;
    setting.max_read_req = env.cfg[SIDE_H].max_read_req;
    env.set_cfg(SIDE_C, setting);
    env.cycles(20);
    expect_status(0, {what, ", matched again"});
  endtask

  task set_vector_mask(side_e side, bit masked);
    int unsigned vector = env.model.src_vec[side][IRQ_ERROR][4:0];
    env.reg_write(side, R_MSIX_TABLE + 16'(16 * vector + 12), {31'h0, masked});
    env.sync(side);
  endtask

  task expect_pending(side_e side, bit pending, string what);
    bit [31:0] value;
    int unsigned vector = env.model.src_vec[side][IRQ_ERROR][4:0];
    env.reg_read(side, R_MSIX_PBA, value);
    if (value[vector] != pending)
      nk_report::error(name, $sformatf("%s: PBA of %s reads %08h, vector %0d expected %0d", what,
                                       side_name(side), value, vector, pending));
  endtask

  // The mismatch report on both sides: each side's vector, its VCTRL mask and ERR_MASK.
  task both_sides();
    int unsigned vector;
    int unsigned sent_before;
    bit [31:0] info;
    // the chassis takes its error interrupt on a vector of its own
    env.reg_write(SIDE_C, R_MSIX_SRC_VEC + 16'(4 * IRQ_ERROR), 32'd19);
    env.reg_write(SIDE_H, R_ERR_FIRST_INFO, 32'h8000_0000);
    env.sync(SIDE_C);
    env.sync(SIDE_H);
    mismatch_round("mismatch reported on both sides", 1, 1, 1);
    env.reg_read(SIDE_C, R_ERR_FIRST_INFO, info);
    if (info != {1'b1, 22'h0, 1'b0, 3'h0, 5'(ERR_CFG_MISMATCH)})
      nk_report::error(name, $sformatf("FIRST_INFO %08h, expected the mismatch with side 0", info));

    mismatch_round("max read request mismatch reported on both sides", 1, 1, 1, 1);
    mismatch_round("mismatch with its ERR_STATUS bit still set", 1, 0, 0, 0, 1);

    foreach (env.cfg[masked_side]) begin
      side_e side = side_e'(masked_side);
      vector = env.model.src_vec[side][IRQ_ERROR][4:0];
      set_vector_mask(side, 1);
      mismatch_round($sformatf("mismatch with the error vector of %s masked", side_name(side)), 1,
                     side != SIDE_H, side != SIDE_C);
      expect_pending(side, 1, "masked error vector");
      sent_before = env.sb.messages[side][vector];
      set_vector_mask(side, 0);
      env.cycles(40);
      if (env.sb.messages[side][vector] != sent_before + 1)
        nk_report::error(name, $sformatf("the owed error message of %s did not follow its unmask",
                                         side_name(side)));
      expect_pending(side, 0, "unmasked error vector");
    end

    env.reg_write(SIDE_H, R_ERR_MASK, 32'h1 << ERR_CFG_MISMATCH);
    env.sync(SIDE_H);
    mismatch_round("mismatch with ERR_CFG_MISMATCH masked", 0, 0, 0);
    env.reg_write(SIDE_H, R_ERR_MASK, 32'h0);
    env.sync(SIDE_H);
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
    both_sides();
  endtask
endclass
