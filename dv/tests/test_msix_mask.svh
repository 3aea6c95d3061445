// A vector masked while the message of a doorbell ring is on its way: nothing is sent while
// it is masked, and after the unmask exactly one message, built from the table as it is then

class test_msix_mask extends nk_test;
  // A ring applied in cycle N enters LP in N + 5 at the earliest, so a mask applied up to
  // four cycles after the ring always stops its message, and so does a function mask on the
  // pins up to three cycles after it.
  localparam int unsigned MASK_AFTER_MAX = 4;
  localparam int unsigned PINS_AFTER_MAX = 3;
  localparam int unsigned APPLY_CYCLE = 7;
  localparam int unsigned LEAD = 30;
  localparam int unsigned SETTLE = 300;
  localparam bit [63:0] NEW_MSIX_BASE = 64'h0000_0000_FEE8_0000;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function nk_tlp reg_write_tlp(side_e side, bit [15:0] offset, bit [31:0] value);
    bit [31:0] values[$];
    values.push_back(value);
    return env.make_write(side, env.cfg[side].reg_bar_base + offset, values, env.sw_rid(side));
  endfunction

  // The host rings chassis doorbell bit; the chassis masks the bit's vector mask_after
  // cycles later at its own port, so both writes are applied that many cycles apart.
  task ring_then_mask(int bit_index, int unsigned mask_after);
    int vector = env.model.db_vec[SIDE_C][bit_index][4:0];
    bit [15:0] entry = R_MSIX_TABLE + 16'(16 * vector);
    bit [31:0] pba;
    bit [31:0] new_data = 32'hC0DE_0000 + 32'(vector);
    bit [63:0] new_addr = NEW_MSIX_BASE + 64'(16 * vector);
    int unsigned earlier;
    nk_tlp ring;
    nk_tlp mask;
    longint start;
    longint unmask_edge;

    env.phase = $sformatf("vector %0d masked %0d cycles after its ring", vector, mask_after);
    env.wait_idle();
    earlier = env.sb.messages[SIDE_C][vector];
    start = env.now() + LEAD;
    ring = reg_write_tlp(SIDE_H, R_DB_RING, 32'(1) << bit_index);
    mask = reg_write_tlp(SIDE_C, entry + 16'hC, 32'h1);
    ring.not_before = start;
    mask.not_before = start + mask_after;
    env.send(SIDE_H, ring);
    env.send(SIDE_C, mask);
    env.cycles(LEAD + SETTLE);
    if (ring.rx_time != start || mask.rx_time != start + mask_after)
      nk_report::error(name, $sformatf(
                       "ring arrived at %0d and mask at %0d, chosen %0d and %0d",
                       ring.rx_time,
                       mask.rx_time,
                       start,
                       start + mask_after
                       ));

    // masked: no message, and the vector is pending
    if (env.sb.messages[SIDE_C][vector] != earlier)
      nk_report::error(name, $sformatf(
                       "vector %0d sent %0d messages while masked",
                       vector,
                       env.sb.messages[SIDE_C][vector] - earlier
                       ));
    env.reg_read(SIDE_C, R_MSIX_PBA, pba);
    if (!pba[vector])
      nk_report::error(name, $sformatf("PBA %08h: vector %0d not pending while masked", pba,
                                       vector));

    // new entry, then the unmask
    env.reg_write(SIDE_C, entry, new_addr[31:0]);
    env.reg_write(SIDE_C, entry + 16'h4, new_addr[63:32]);
    env.reg_write(SIDE_C, entry + 16'h8, new_data);
    env.sync(SIDE_C);
    if (env.sb.messages[SIDE_C][vector] != earlier)
      nk_report::error(name, $sformatf("vector %0d sent a message before its unmask", vector));
    env.reg_write(SIDE_C, entry + 16'hC, 32'h0);
    unmask_edge = env.now();
    env.sync(SIDE_C);
    env.cycles(SETTLE);
    if (env.sb.messages[SIDE_C][vector] != earlier + 1)
      nk_report::error(name, $sformatf(
                       "vector %0d sent %0d messages after its unmask, expected 1",
                       vector,
                       env.sb.messages[SIDE_C][vector] - earlier
                       ));
    else if (env.sb.last_message[SIDE_C][vector] <= unmask_edge)
      nk_report::error(name, $sformatf("vector %0d message at %0d, before the unmask", vector,
                                       env.sb.last_message[SIDE_C][vector]));
    env.reg_read(SIDE_C, R_MSIX_PBA, pba);
    if (pba[vector])
      nk_report::error(name, $sformatf("PBA %08h: vector %0d still pending after its message",
                                       pba, vector));
    env.reg_write(SIDE_C, R_DB_STATUS, 32'(1) << bit_index);
    env.sync(SIDE_C);
  endtask

  // As above, with the chassis's function mask set on its pins pins_after cycles after the
  // ring is applied, and cleared after the entry is rewritten.
  task ring_then_function_mask(int bit_index, int unsigned pins_after);
    int vector = env.model.db_vec[SIDE_C][bit_index][4:0];
    bit [15:0] entry = R_MSIX_TABLE + 16'(16 * vector);
    bit [31:0] pba;
    bit [31:0] new_data = 32'hF00D_0000 + 32'(vector);
    nk_cfg_t cfg;
    int unsigned earlier;
    nk_tlp ring;
    longint start;
    longint pins_edge;
    longint unmask_edge;

    env.phase = $sformatf("function masked %0d cycles after the ring of vector %0d", pins_after,
                          vector);
    env.wait_idle();
    earlier = env.sb.messages[SIDE_C][vector];
    start = env.now() + LEAD;
    ring = reg_write_tlp(SIDE_H, R_DB_RING, 32'(1) << bit_index);
    ring.not_before = start;
    env.send(SIDE_H, ring);
    // set_cfg drives the pins after its next edge, and they are first sampled one edge later
    while (env.now() + 2 < start + APPLY_CYCLE + pins_after) @(posedge env.sys.clk);
    cfg = env.cfg[SIDE_C];
    cfg.msix_fn_mask = 1;
    env.set_cfg(SIDE_C, cfg);
    pins_edge = env.now() + 1;
    env.cycles(SETTLE);
    if (ring.rx_time != start || pins_edge != start + APPLY_CYCLE + pins_after)
      nk_report::error(name, $sformatf(
                       "ring arrived at %0d and function mask at %0d, chosen %0d and %0d",
                       ring.rx_time,
                       pins_edge,
                       start,
                       start + APPLY_CYCLE + pins_after
                       ));
    if (env.sb.messages[SIDE_C][vector] != earlier)
      nk_report::error(name, $sformatf("vector %0d sent a message while the function was masked",
                                       vector));
    env.reg_read(SIDE_C, R_MSIX_PBA, pba);
    if (!pba[vector])
      nk_report::error(name, $sformatf("PBA %08h: vector %0d not pending while masked", pba,
                                       vector));

    env.reg_write(SIDE_C, entry + 16'h8, new_data);
    env.sync(SIDE_C);
    cfg.msix_fn_mask = 0;
    env.set_cfg(SIDE_C, cfg);
    unmask_edge = env.now();
    env.cycles(SETTLE);
    if (env.sb.messages[SIDE_C][vector] != earlier + 1)
      nk_report::error(name, $sformatf(
                       "vector %0d sent %0d messages after the function unmask, expected 1",
                       vector,
                       env.sb.messages[SIDE_C][vector] - earlier
                       ));
    else if (env.sb.last_message[SIDE_C][vector] <= unmask_edge)
      nk_report::error(name, $sformatf("vector %0d message at %0d, before the unmask", vector,
                                       env.sb.last_message[SIDE_C][vector]));
    env.reg_write(SIDE_C, R_DB_STATUS, 32'(1) << bit_index);
    env.sync(SIDE_C);
  endtask

  virtual task run();
    bring_up(0);
    for (int round = 0; round < 2; round++)
      for (int unsigned after = 0; after <= MASK_AFTER_MAX; after++)
        ring_then_mask(8 + 5 * round + int'(after), after);
    for (int unsigned after = 0; after <= PINS_AFTER_MAX; after++)
      ring_then_function_mask(18 + int'(after), after);
  endtask
endclass
