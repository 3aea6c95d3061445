// Directed paths for the coverage run (cov/): writes and reads through every window of both
// sides, so each header form is taken toward each side; requests through the requester-ID
// table and through the segment window; window sets written again while their commit is in
// progress; reads of the translation registers and tables; clears and reads of registers
// that the other tests only read or only write, a tracker register written from the chassis;
// the tracker's log ring, completion record and producer index below 4 GiB, so they are
// written with 3-DW headers; and the cut timer loaded just below the carry into its upper
// half. The stimulus is fixed, so no constraint solver is needed, and every read and TLP is
// checked by the scoreboard against the reference model.

class test_cov_paths extends nk_test;
  localparam bit [31:0] LOW_RING = 32'h0100_0000;
  nk_window_plan plan;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function bit [15:0] requester(side_e side, int index = 0);
    return ((side == SIDE_H) ? 16'h0020 : 16'h0220) + 16'(index);
  endfunction

  // one write of dwords and a read of the same place, from side through window w
  task write_read(side_e side, int window, bit [63:0] offset, int unsigned dwords,
                  bit [15:0] req_id);
    bit [31:0] values[$];
    nk_fill(values, dwords, {16'hC0DE, 8'(window), 7'h0, 1'(side)});
    env.send(side, env.make_write(side, plan.address(side, window, offset), values, req_id));
    env.send(side, env.make_read(side, plan.address(side, window, offset), dwords, req_id));
  endtask

  // Window w of the plan takes a 3-DW or 4-DW header in and out by its number, so the eight
  // windows of each side give the four header forms toward each side.
  task every_window();
    for (int side = 0; side < 2; side++) begin
      side_e from = side_e'(side);
      for (int w = 0; w < NUM_WIN; w++) begin
        write_read(from, w, 64'h2000 + 64'(w) * 64'h100, 1 + 3 * w, requester(from));
      end
    end
    env.wait_idle();
  endtask

  // Four entries of the requester-ID table of each side, the table switched on, requests from
  // a listed requester, then the table off again.
  task rid_table();
    for (int side = 0; side < 2; side++) begin
      for (int i = 0; i < 4; i++) begin
        env.reg_write(side_e'(side), rid_reg(side_e'(side), i), {
                      16'h7400 + 16'(side * 16'h100 + i), requester(side_e'(side), i)});
      end
      env.reg_write(side_e'(side), xlat_block(side_e'(side)) + X_RID_VALID, 32'h0000_000F);
      env.reg_write(side_e'(side), xlat_block(side_e'(side)) + X_XCTRL, 1);
      env.sync(side_e'(side));
    end
    for (int side = 0; side < 2; side++) begin
      for (int i = 0; i < 4; i++) begin
        write_read(side_e'(side), 2 * i + side, 64'h3000, 4 + i, requester(side_e'(side), i));
      end
    end
    env.wait_idle();
    for (int side = 0; side < 2; side++) begin
      env.reg_write(side_e'(side), xlat_block(side_e'(side)) + X_XCTRL, 0);
      env.sync(side_e'(side));
    end
  endtask

  // Window 0 of each side in segment mode with segments of 64 KiB, entry 3 left invalid, and
  // requests into segments 0 to 3 (the one into segment 3 misses).
  task segment_window();
    for (int side = 0; side < 2; side++) begin
      for (int i = 0; i < 4; i++) begin
        bit [63:0] target = plan.xlat[side][4+i] + 64'(i) * 64'h1_0000;
        env.reg_write(side_e'(side), seg_reg(side_e'(side), i) + 4, target[63:32]);
        env.reg_write(side_e'(side), seg_reg(side_e'(side), i), target[31:0] | 32'(i != 3));
      end
      env.program_window(side_e'(side), 0, plan.base[side][0], plan.size[side][0],
                         plan.xlat[side][0], CTRL_ENABLE | CTRL_SEGMENTED | (32'd16 << 8));
      env.sync(side_e'(side));
    end
    for (int side = 0; side < 2; side++) begin
      for (int i = 0; i < 4; i++) begin
        write_read(side_e'(side), 0, 64'(i) * 64'h1_0000 + 64'h40, 2 + i, requester(side_e'(side)));
      end
    end
    env.wait_idle();
    for (int side = 0; side < 2; side++) begin
      env.program_window(side_e'(side), 0, plan.base[side][0], plan.size[side][0],
                         plan.xlat[side][0], CTRL_ENABLE);
      env.sync(side_e'(side));
    end
  endtask

  // Window w of side, written through the register BAR of from.
  task program_from(side_e from, side_e side, int w, bit [63:0] xlat, bit [31:0] ctrl);
    bit [63:0] limit = plan.base[side][w] + plan.size[side][w] - 1;
    env.reg_write(from, window_reg(side, w, W_BASE_LO), plan.base[side][w][31:0]);
    env.reg_write(from, window_reg(side, w, W_BASE_HI), plan.base[side][w][63:32]);
    env.reg_write(from, window_reg(side, w, W_LIMIT_LO), limit[31:0]);
    env.reg_write(from, window_reg(side, w, W_LIMIT_HI), limit[63:32]);
    env.reg_write(from, window_reg(side, w, W_XLAT_LO), xlat[31:0]);
    env.reg_write(from, window_reg(side, w, W_XLAT_HI), xlat[63:32]);
    env.reg_write(from, window_reg(side, w, W_CTRL), ctrl);
  endtask

  // Window 7 of each side by its own side, and window 6 of the chassis by the host, each
  // programmed twice back to back, so the second set is written while the first commits; then
  // a write and a read through each.
  task double_commit();
    for (int round = 0; round < 2; round++) begin
      for (int side = 0; side < 2; side++) begin
        program_from(side_e'(side), side_e'(side), 7, plan.xlat[side][7] + 64'(round) * 64'h10_0000,
                     CTRL_ENABLE);
      end
      program_from(SIDE_H, SIDE_C, 6, plan.xlat[SIDE_C][6] + 64'(round) * 64'h20_0000,
                   CTRL_ENABLE | (plan.tracked[SIDE_C][6] ? CTRL_TRACKED : 0));
    end
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    env.wait_commit(SIDE_H, 7);
    env.wait_commit(SIDE_C, 7);
    env.wait_commit(SIDE_C, 6);
    write_read(SIDE_H, 7, 64'h4000, 3, requester(SIDE_H));
    write_read(SIDE_C, 7, 64'h4000, 3, requester(SIDE_C));
    write_read(SIDE_C, 6, 64'h4000, 3, requester(SIDE_C));
    env.wait_idle();
  endtask

  // Every window register, segment entry, requester-ID entry and the table controls of both
  // translation blocks, read from both sides.
  task translation_reads();
    bit [31:0] value;
    for (int reader = 0; reader < 2; reader++) begin
      side_e from = side_e'(reader);
      for (int side = 0; side < 2; side++) begin
        for (int w = 0; w < NUM_WIN; w++) begin
          for (int r = 0; r < 8; r++)
            env.reg_read(from, window_reg(side_e'(side), w, 16'(4 * r)), value);
        end
        for (int i = 0; i < NUM_SEG; i++) begin
          env.reg_read(from, seg_reg(side_e'(side), i), value);
          env.reg_read(from, seg_reg(side_e'(side), i) + 4, value);
        end
        for (int i = 0; i < NUM_RID; i++) begin
          env.reg_read(from, rid_reg(side_e'(side), i), value);
        end
        env.reg_read(from, xlat_block(side_e'(side)) + X_RID_VALID, value);
        env.reg_read(from, xlat_block(side_e'(side)) + X_XCTRL, value);
        env.reg_read(from, xlat_block(side_e'(side)) + X_XCTRL + 16'h0C, value);
      end
    end
  endtask

  // Registers cleared by a write, and tables read back, from both sides.
  task registers();
    bit [31:0] value;
    for (int side = 0; side < 2; side++) begin
      side_e from = side_e'(side);
      for (int bank = 0; bank < 2; bank++) begin
        for (int k = 0; k < NUM_CNT; k++) begin
          env.reg_read(from, counter_reg(side_e'(bank), k), value);
          env.reg_write(from, counter_reg(side_e'(bank), k), 0);
          env.reg_read(from, counter_reg(side_e'(bank), k), value);
        end
      end
      for (int v = 0; v < NUM_VEC; v++) begin
        for (int d = 0; d < 4; d++) env.reg_read(from, R_MSIX_TABLE + 16'(16 * v + 4 * d), value);
      end
      env.reg_read(from, R_MSIX_PBA, value);
      for (int s = 0; s < NUM_IRQ_SRC; s++) env.reg_read(from, R_MSIX_SRC_VEC + 16'(4 * s), value);
      for (int d = 0; d < NUM_DOORBELL; d++) begin
        env.reg_write(from, R_MSIX_DB_VEC + 16'(4 * d), 32'((d + 3 * side) % 24));
        env.reg_read(from, R_MSIX_DB_VEC + 16'(4 * d), value);
      end
      for (bit [15:0] field = N_LATE_CNT; field <= N_TMO_CNT; field += 4) begin
        env.reg_write(from, npt_block(from) + field, 0);
        env.reg_read(from, npt_block(from) + field, value);
      end
    end
    for (int t = 0; t < NUM_ERR_TYPES; t++) env.reg_write(SIDE_H, R_ERR_CNT + 16'(4 * t), 0);
    for (int t = 0; t < NUM_ERR_TYPES; t++) env.reg_read(SIDE_H, R_ERR_CNT + 16'(4 * t), value);
    if (env.tracker_en) begin
      for (bit [15:0] offset = R_RECORDS_CNT; offset <= R_DISCARD_CNT; offset += 4) begin
        env.reg_read(SIDE_H, offset, value);
        env.reg_write(SIDE_H, offset, 0);
        env.reg_read(SIDE_H, offset, value);
      end
      env.reg_read(SIDE_C, R_STALL_LIMIT, value);
      env.reg_write(SIDE_C, R_STALL_LIMIT, value);
      env.reg_read(SIDE_H, R_STALL_LIMIT, value);
    end
    env.sync(SIDE_H);
    env.sync(SIDE_C);
  endtask

  // The timer loaded 256 cycles below 2^32 and a compare cut 64 cycles past it, so the cut
  // fires after the carry into the upper half, with the model's cut time.
  task timer_carry();
    int unsigned waited;
    int unsigned epochs = env.sb.completed_logs.size();
    bit [63:0] timer;
    env.reg_write(SIDE_H, R_TIMER_LOAD_LO, 32'hFFFF_FF00);
    env.reg_write(SIDE_H, R_TIMER_LOAD_HI, 0);
    env.reg_write(SIDE_H, R_CMP_LO, 32'h0000_0040);
    env.reg_write(SIDE_H, R_CMP_HI, 1);
    env.reg_write(SIDE_H, R_CUT_PERIOD, 0);
    env.reg_write(SIDE_H, R_TIMER_CTRL, 1);
    env.reg_read_wide(SIDE_H, R_TIMER_LO, timer);
    while (env.sb.completed_logs.size() == epochs) begin
      @(posedge env.sys.clk);
      if (++waited > 20000) nk_report::fatal(name, "the compare cut after the carry never ended");
    end
    env.reg_read_wide(SIDE_H, R_TIMER_LO, timer);
    if (timer[63:32] != 1) nk_report::error(name, $sformatf("timer %016h after the carry", timer));
    env.reg_write(SIDE_H, R_TIMER_CTRL, 0);
    env.sync(SIDE_H);
  endtask

  // The tracker's ring, completion record and producer index in host memory below 4 GiB.
  task program_low_ring();
    env.reg_write(SIDE_H, R_RING_BASE_LO, LOW_RING);
    env.reg_write(SIDE_H, R_RING_BASE_HI, 0);
    env.reg_write(SIDE_H, R_RING_SIZE, 4096);
    env.reg_write(SIDE_H, R_RING_CONS, 0);
    env.reg_write(SIDE_H, R_CREC_ADDR_LO, LOW_RING + 32'h80_0000);
    env.reg_write(SIDE_H, R_CREC_ADDR_HI, 0);
    env.reg_write(SIDE_H, R_PIDX_ADDR_LO, LOW_RING + 32'h80_0100);
    env.reg_write(SIDE_H, R_PIDX_ADDR_HI, 0);
    env.reg_write(SIDE_H, R_TRK_CTRL, 1);
  endtask

  virtual task run();
    plan = new();
    bring_up(0);
    if (env.tracker_en) program_low_ring();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    env.phase = "every window";
    every_window();
    env.phase = "requester-ID table";
    rid_table();
    if (env.segment_en) begin
      env.phase = "segment window";
      segment_window();
    end
    env.phase = "window sets written during their commit";
    double_commit();
    env.phase = "translation registers read back";
    translation_reads();
    env.phase = "register clears and reads";
    registers();
    if (env.tracker_en) begin
      env.phase = "timer carry";
      timer_carry();
    end
  endtask
endclass
