// Window 0 with its segmented bit written, in both builds: without the segment table it must
// translate as a plain window, with it the segment table decides

class test_window0_flat extends nk_test;
  localparam int unsigned SHIFT = 16;
  localparam bit [63:0] SEGMENT = 64'h1 << SHIFT;
  localparam int unsigned SEGMENTS_TRIED = 40;
  nk_window_plan plan;
  nk_tlp reads[$];
  bit expect_miss[$];

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  // every entry valid except 5 and 17
  task fill_segment_table();
    for (int side = 0; side < 2; side++) begin
      for (int i = 0; i < NUM_SEG; i++) begin
        bit [63:0] target = plan.xlat[side][(i%4)+4] + 64'(i) * SEGMENT;
        bit valid = (i != 5 && i != 17);
        env.reg_write(side_e'(side), seg_reg(side_e'(side), i) + 4, target[63:32]);
        env.reg_write(side_e'(side), seg_reg(side_e'(side), i), target[31:0] | 32'(valid));
      end
    end
  endtask

  // Window 7 laid over window 0 from segment 32 on, so that a segment miss would find it if
  // higher windows were tried.
  task set_windows(int unsigned shift, bit segmented);
    for (int side = 0; side < 2; side++) begin
      env.program_window(side_e'(side), 0, plan.base[side][0], plan.size[side][0],
                         plan.xlat[side][0],
                         CTRL_ENABLE | (segmented ? CTRL_SEGMENTED : 0) | (32'(shift) << 8));
      env.program_window(side_e'(side), 7, plan.base[side][0] + 32 * SEGMENT, 8 * SEGMENT,
                         plan.xlat[side][7], CTRL_ENABLE);
    end
    for (int side = 0; side < 2; side++) begin
      env.wait_commit(side_e'(side), 0);
      env.wait_commit(side_e'(side), 7);
    end
  endtask

  // What the segment build must do with this offset of window 0, for the test's own count.
  function bit segment_miss(bit [63:0] offset, int unsigned shift, bit segmented);
    int unsigned clamped = (shift < 12) ? 12 : (shift > 40) ? 40 : shift;
    bit [63:0] index = offset >> clamped;
    if (!segmented || !env.segment_en) return 0;
    return index >= NUM_SEG || index == 5 || index == 17;
  endfunction

  task access(side_e from, bit [63:0] offset, int unsigned shift, bit segmented);
    bit [31:0] values[$];
    bit [15:0] requester = (from == SIDE_H) ? 16'h0030 : 16'h0230;
    bit [63:0] addr = plan.address(from, 0, offset);
    nk_tlp read;
    nk_fill(values, 1 + offset[5:2], {16'h5E60, 8'(offset >> 12), 7'h0, 1'(from)});
    env.send(from, env.make_write(from, addr, values, requester));
    read = env.make_read(from, addr, 1 + offset[4:2], requester);
    env.send(from, read);
    reads.push_back(read);
    expect_miss.push_back(segment_miss(offset, shift, segmented));
  endtask

  task check_reads(string what);
    int unsigned wrong;
    foreach (reads[i]) begin
      bit [2:0] status = expect_miss[i] ? CPL_UR : CPL_SC;
      if (reads[i].answer == null || reads[i].answer.status != status) begin
        wrong++;
        if (wrong <= 4)
          nk_report::error(name, $sformatf(
                           "%s: read expected %s: %s", what, expect_miss[i] ? "UR" : "data",
                           reads[i].sprint()));
      end
    end
    if (wrong != 0)
      nk_report::error(name, $sformatf("%s: %0d of %0d reads answered otherwise", what, wrong,
                                       reads.size()));
    reads.delete();
    expect_miss.delete();
  endtask

  task read_back();
    bit [31:0] value;
    for (int side = 0; side < 2; side++) begin
      env.reg_read(side_e'(side), R_BUILD, value);
      env.reg_read(side_e'(side), window_reg(side_e'(side), 0, W_CTRL), value);
      if (!env.segment_en && value[2])
        nk_report::error(name, $sformatf("%s window 0 CTRL reads %08h with the segmented bit",
                                         side_name(side_e'(side)), value));
      env.reg_read(side_e'(side), seg_reg(side_e'(side), 5), value);
      env.reg_read(side_e'(side), seg_reg(side_e'(side), 6), value);
    end
  endtask

  virtual task run();
    int unsigned shifts[] = '{SHIFT, 12, 5, 63};
    plan = new();
    bring_up();
    plan.apply(env);
    fill_segment_table();
    env.sync(SIDE_H);
    env.sync(SIDE_C);

    // each segment, both invalid ones and past the 32
    env.phase = "window 0 segmented, shift 16";
    set_windows(SHIFT, 1);
    read_back();
    for (int i = 0; i < SEGMENTS_TRIED; i++)
      for (int side = 0; side < 2; side++)
        access(side_e'(side), 64'(i) * SEGMENT + 64'($urandom_range(0, 200) * 16), SHIFT, 1);
    env.wait_idle();
    check_reads("shift 16");

    // the shift and its clamps change nothing without the table
    foreach (shifts[k]) begin
      env.phase = $sformatf("window 0 segmented, shift %0d", shifts[k]);
      set_windows(shifts[k], 1);
      foreach (shifts[n])
        for (int side = 0; side < 2; side++) begin
          access(side_e'(side), 64'h1 << (shifts[n] % 24), shifts[k], 1);
          access(side_e'(side), (64'h3 << (shifts[n] % 24)) + 64'h40, shifts[k], 1);
        end
      access(SIDE_H, 64'h00F0_0000, shifts[k], 1);
      access(SIDE_C, 64'h00FF_F000, shifts[k], 1);
      env.wait_idle();
      check_reads($sformatf("shift %0d", shifts[k]));
    end
    read_back();

    // plain window 0 for comparison
    env.phase = "window 0 plain";
    set_windows(SHIFT, 0);
    for (int i = 0; i < SEGMENTS_TRIED; i += 3)
      for (int side = 0; side < 2; side++)
        access(side_e'(side), 64'(i) * SEGMENT + 64'h80, SHIFT, 0);
    env.wait_idle();
    check_reads("plain");
  endtask
endclass
