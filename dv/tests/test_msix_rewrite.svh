// A vector's MSI-X entry rewritten around the cycle its message enters LP, with the message
// held in LP behind used-up posted credits, on both sides

class test_msix_rewrite extends nk_test;
  localparam int unsigned LEAD = 30;
  localparam int unsigned HOLD = 80;
  localparam int unsigned C_LP_MESSAGES = 4;
  localparam bit [15:0] WRITER[2] = '{16'h0078, 16'h0278};
  localparam int LP_WAITER = 20;
  localparam int unsigned DRAIN_WAIT = 1600;
  localparam bit [63:0] NEW_BASE = 64'h0000_0001_FEF0_0000;
  nk_window_plan plan;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function nk_tlp reg_write_tlp(side_e side, bit [15:0] offset, bit [31:0] values[$]);
    return env.make_write(side, env.cfg[side].reg_bar_base + offset, values, env.sw_rid(side));
  endfunction

  // Stop the controller's posted credit returns and use up what the bridge holds, with
  // forwarded writes from the other side.
  task starve(side_e side);
    nk_tx_monitor monitor = env.monitor[side];
    bit [31:0] values[$];
    longint held;
    monitor.withhold = 1;
    held = monitor.granted_hdr[CR_P] - monitor.charged_hdr[CR_P];
    values.push_back(32'h5AFE_0000);
    for (longint i = 0; i < held; i++)
      env.send(other_side(side), env.make_write(other_side(side), plan.address(
               other_side(side), 4, 64'(i) * 64'h40), values, WRITER[other_side(side)]));
    env.cycles(100);
    if (monitor.granted_hdr[CR_P] != monitor.charged_hdr[CR_P])
      nk_report::error(name, "could not use up the held posted credits");
  endtask

  function bit [63:0] new_addr(int vector, int unsigned round);
    return NEW_BASE + 64'(round) * 64'h1000 + 64'(16 * vector);
  endfunction

  function bit [31:0] new_data(int vector, int unsigned round);
    return 32'hAD00_0000 + 32'(round << 8) + 32'(vector);
  endfunction

  // The peer rings doorbell bit_index of side, whose message then waits in side's LP. The
  // side rewrites the vector's address after cycles and its data one cycle later, both
  // counted from the cycle the ring is applied.
  task rewrite_in_lp(side_e side, int bit_index, int unsigned after, int unsigned round);
    side_e peer = other_side(side);
    int vector = env.model.db_vec[side][bit_index][4:0];
    bit [15:0] entry = R_MSIX_TABLE + 16'(16 * vector);
    bit [63:0] addr = new_addr(vector, round);
    bit [31:0] data = new_data(vector, round);
    bit [31:0] values[$];
    int unsigned earlier;
    longint exact_before;
    longint start;
    nk_tlp ring;
    nk_tlp addr_write;
    nk_tlp data_write;
    nk_msix_entry old_entry;
    bit [63:0] want_addr;
    bit [31:0] want_data;

    env.phase = $sformatf("%s vector %0d rewritten %0d cycles after its ring", side_name(side),
                          vector, after);
    env.wait_idle();
    old_entry.addr = env.model.vector_addr(side, vector);
    old_entry.data = env.model.msix_data[side][vector];
    starve(side);
    earlier = env.sb.messages[side][vector];
    exact_before = env.sb.msix_exact_checks[side];

    start = env.now() + LEAD;
    values = '{32'(1) << bit_index};
    ring = reg_write_tlp(peer, R_DB_RING, values);
    values = '{addr[31:0], addr[63:32]};
    addr_write = reg_write_tlp(side, entry, values);
    values = '{data, 32'h0};
    data_write = reg_write_tlp(side, entry + 16'h8, values);
    ring.not_before = start;
    addr_write.not_before = start + after;
    data_write.not_before = start + after + 1;
    env.send(peer, ring);
    env.send(side, addr_write);
    env.send(side, data_write);
    env.cycles(LEAD + HOLD);
    if (ring.rx_time != start || addr_write.rx_time != start + after ||
        data_write.rx_time != start + after + 1)
      nk_report::error(name, $sformatf(
                       "ring at %0d, address at %0d, data at %0d, chosen %0d, %0d and %0d",
                       ring.rx_time,
                       addr_write.rx_time,
                       data_write.rx_time,
                       start,
                       start + after,
                       start + after + 1
                       ));
    if (env.sb.messages[side][vector] != earlier)
      nk_report::error(name, $sformatf("vector %0d sent without posted credit", vector));

    env.monitor[side].withhold = 0;
    env.wait_idle();
    if (env.sb.messages[side][vector] != earlier + 1) begin
      nk_report::error(name, $sformatf(
                       "vector %0d sent %0d messages, expected 1",
                       vector,
                       env.sb.messages[side][vector] - earlier
                       ));
      return;
    end
    if (env.sb.msix_exact_checks[side] != exact_before + 1)
      nk_report::error(name, $sformatf(
                       "the scoreboard could not tell the cycle vector %0d entered LP", vector));

    // A message entering LP in N + 5 carries the entry of N + 4, so writes applied up to
    // N + 3 are in it.
    want_addr = (after <= 3) ? addr : old_entry.addr;
    want_data = (after + 1 <= 3) ? data : old_entry.data;
    if (env.sb.last_carried[side][vector].addr != want_addr ||
        env.sb.last_carried[side][vector].data != want_data)
      nk_report::error(name, $sformatf(
                       "vector %0d message carried %h/%h, expected %h/%h",
                       vector,
                       env.sb.last_carried[side][vector].addr,
                       env.sb.last_carried[side][vector].data,
                       want_addr,
                       want_data
                       ));
    env.reg_write(side, R_DB_STATUS, 32'(1) << bit_index);
    env.sync(side);
  endtask

  // LP of side full, so that the next message waits in the MSI-X unit and takes up a
  // rewrite of its entry until LP has room.
  task rewrite_while_lp_full(side_e side, int unsigned round);
    side_e peer = other_side(side);
    int vector = env.model.db_vec[side][LP_WAITER][4:0];
    bit [15:0] entry = R_MSIX_TABLE + 16'(16 * vector);
    bit [63:0] addr = new_addr(vector, round);
    bit [31:0] data = new_data(vector, round);
    bit [31:0] fill_bits;
    bit [31:0] values[$];
    int unsigned earlier;

    env.phase = $sformatf("%s LP full, rewrite of the waiting vector", side_name(side));
    env.wait_idle();
    if (side == SIDE_H) begin
      if (!env.tracker_en) begin
        nk_report::error(name, "the host's LP is filled with log writes, which need the tracker");
        return;
      end
      values.push_back(32'h7AC0_0001);
      env.send(SIDE_C, env.make_write(SIDE_C, plan.address(SIDE_C, 1, 64'h40), values,
                                      WRITER[SIDE_C]));
      env.wait_idle();
    end
    starve(side);
    earlier = env.sb.messages[side][vector];

    // Host: the epoch's record write, producer index, completion record and epoch interrupt
    // once the drain is done, then 28 doorbell messages, so that LP holds exactly its 32
    // TLPs. The doorbell that shares the epoch interrupt's vector is left out, so that no
    // vector is triggered twice, and so are doorbells 0 and 1.
    if (side == SIDE_H) begin
      env.reg_write(SIDE_H, R_CUT, 1);
      env.cycles(DRAIN_WAIT);
      fill_bits = ~((32'h1 << env.model.src_vec[SIDE_H][IRQ_EPOCH][4:0]) | (32'h1 << LP_WAITER) |
                    32'h3);
    end else begin
      fill_bits = 32'h000F_0000;
    end
    env.send(peer, reg_write_tlp(peer, R_DB_RING, '{fill_bits}));
    env.cycles(HOLD);
    if (env.sb.messages[side][vector] != earlier)
      nk_report::error(name, $sformatf("vector %0d sent before its ring", vector));
    env.send(peer, reg_write_tlp(peer, R_DB_RING, '{32'h1 << LP_WAITER}));
    env.cycles(HOLD);
    env.send(side, reg_write_tlp(side, entry, '{addr[31:0], addr[63:32]}));
    env.send(side, reg_write_tlp(side, entry + 16'h8, '{data, 32'h0}));
    env.cycles(HOLD);
    env.monitor[side].withhold = 0;
    env.wait_idle();
    if (env.sb.messages[side][vector] != earlier + 1)
      nk_report::error(name, $sformatf(
                       "%s vector %0d sent %0d messages, expected 1",
                       side_name(side),
                       vector,
                       env.sb.messages[side][vector] - earlier
                       ));
    else if (env.sb.last_carried[side][vector].addr != addr ||
             env.sb.last_carried[side][vector].data != data)
      nk_report::error(name, $sformatf(
                       "%s vector %0d waited for room in LP and carried %h/%h, expected the rewrite %h/%h",
                       side_name(side),
                       vector,
                       env.sb.last_carried[side][vector].addr,
                       env.sb.last_carried[side][vector].data,
                       addr,
                       data
                       ));
    env.reg_write(side, R_DB_STATUS, fill_bits | (32'h1 << LP_WAITER));
    env.sync(side);
  endtask

  virtual task run();
    int unsigned distances[] = '{2, 3, 4, 5, 12, 40};
    int unsigned round;
    env.monitor[SIDE_H].init_hdr[CR_P] = 4;
    env.monitor[SIDE_C].init_hdr[CR_P] = 4;
    plan = new();
    // the host's LP is filled with the log writer's writes
    bring_up($test$plusargs("LP_FULL_H"));
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    // +LP_FULL_H before +LP_FULL, whose name is its prefix
    if ($test$plusargs("LP_FULL_H")) begin
      rewrite_while_lp_full(SIDE_H, round);
      return;
    end
    if ($test$plusargs("LP_FULL")) begin
      rewrite_while_lp_full(SIDE_C, round);
      return;
    end
    for (int side = 0; side < 2; side++)
      foreach (distances[k])
        rewrite_in_lp(side_e'(side), 2 + k + 8 * side, distances[k], round++);
  endtask
endclass
