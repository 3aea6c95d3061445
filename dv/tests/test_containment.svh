// Containment left by the contained side itself, and reads queued toward the other side when
// their own link drops

class test_contain_release extends nk_test;
  localparam bit [15:0] HOST_RID = 16'h0064;
  localparam bit [15:0] CHASSIS_RID = 16'h0264;

  nk_window_plan plan;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  task links(bit host, bit chassis, bit up);
    fork
      if (host) env.set_link(SIDE_H, up);
      if (chassis) env.set_link(SIDE_C, up);
    join
  endtask

  task expect_contained(side_e from, bit host, bit chassis);
    bit [31:0] status;
    env.reg_read(from, R_STATUS, status);
    if (status[4] != host || status[5] != chassis)
      nk_report::error(name, $sformatf(
                       "STATUS %08h read from %s, expected H contained %0d, C contained %0d",
                       status,
                       side_name(
                           from
                       ),
                       host,
                       chassis
                       ));
  endtask

  // A write and a read from a side through window 2; both must be dropped or both forwarded.
  task probe(side_e side, bit pass, string what);
    bit [31:0] values[$];
    nk_tlp write;
    nk_tlp read;
    bit [15:0] requester = (side == SIDE_H) ? HOST_RID : CHASSIS_RID;
    nk_fill(values, 4, 32'hC0A7_0000);
    write = env.make_write(side, plan.address(side, 2, 64'h3000), values, requester);
    read  = env.make_read(side, plan.address(side, 2, 64'h3000), 4, requester);
    env.send(side, write);
    env.send(side, read);
    env.wait_idle();
    if (pass && (write.forwarded_as == null || read.answer == null || read.answer.status != CPL_SC))
      nk_report::error(name, {what, ": traffic from ", side_name(side), " did not get through"});
    if (!pass && (write.forwarded_as != null || read.forwarded_as != null))
      nk_report::error(name, {what, ": traffic from contained ", side_name(side), " was forwarded"
                       });
    if (!pass && read.answer != null)
      nk_report::error(name, {what, ": a read from contained ", side_name(side), " was answered"});
  endtask

  virtual task run();
    bit [31:0] value;
    plan = new();
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);

    // Case: the host link goes down and comes back; the contained host reads its own
    // registers and leaves containment by writing 0 to its own bit.
    env.phase = "host link down and up";
    links(1, 0, 0);
    env.cycles(20);
    links(1, 0, 1);
    env.wait_credits();
    expect_contained(SIDE_H, 1, 0);
    env.reg_read(SIDE_H, R_ID, value);
    probe(SIDE_H, 0, "host contained");
    env.phase = "host leaves containment by itself";
    env.leave_containment(SIDE_H, SIDE_H);
    expect_contained(SIDE_H, 0, 0);
    probe(SIDE_H, 1, "host released");
    probe(SIDE_C, 1, "host released");

    // Case: both links down together, then each side releases itself.
    env.phase = "both links down";
    links(1, 1, 0);
    env.cycles(20);
    links(1, 1, 1);
    env.wait_credits();
    expect_contained(SIDE_H, 1, 1);
    expect_contained(SIDE_C, 1, 1);
    probe(SIDE_C, 0, "both contained");
    env.phase = "host leaves first";
    env.leave_containment(SIDE_H, SIDE_H);
    expect_contained(SIDE_C, 0, 1);
    probe(SIDE_C, 0, "chassis still contained");
    env.phase = "chassis leaves";
    env.leave_containment(SIDE_C, SIDE_C);
    expect_contained(SIDE_C, 0, 0);
    probe(SIDE_H, 1, "both released");
    probe(SIDE_C, 1, "both released");
  endtask
endclass

class test_queued_read extends nk_test;
  localparam bit [15:0] FILL_RID = 16'h0240;
  localparam bit [15:0] QUEUED_RID = 16'h0250;
  localparam bit [9:0] QUEUED_TAG = 10'd5;
  localparam int unsigned HOST_LATENCY = 2000;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  function nk_tlp tagged_read(nk_window_plan plan, int window, bit [63:0] offset);
    nk_tlp read = env.make_read(SIDE_C, plan.address(SIDE_C, window, offset), 1, QUEUED_RID);
    read.tag = QUEUED_TAG;
    return read;
  endfunction

  // Case: 256 chassis reads outstanding toward the host and one more, original tag 5, waiting
  // for a tracker tag; the chassis link drops and retrains and software leaves containment,
  // polling CONTAIN until the exit is taken; the restarted chassis reads again with tag 5.
  // The old read must never be forwarded after the containment, its credit must be back,
  // and the new read must get its own data.
  virtual task run();
    nk_window_plan plan = new();
    nk_tlp queued;
    nk_tlp fresh;
    bit [31:0] live;
    bit [63:0] host_addr;
    longint contained_edge;
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);

    // Reads toward the host time out after 3,200 cycles, so that tags the bridge might keep
    // for the dropped chassis come back within the watchdog's limit.
    env.reg_write(SIDE_H, R_NPT_H + N_PRESCALE, 16);
    env.reg_write(SIDE_H, R_NPT_H + N_LIMIT, 200);
    env.sync(SIDE_H);

    env.phase = "every tag toward the host live";
    env.completer[SIDE_H].latency_min = HOST_LATENCY;
    env.completer[SIDE_H].latency_max = HOST_LATENCY;
    for (int i = 0; i < NUM_TAGS; i++)
      env.send(SIDE_C, env.make_read(
               SIDE_C, plan.address(SIDE_C, 2, 64'(i % 64) * 64'h40), 1, FILL_RID + 16'(i / 200)));
    env.cycles(1200);
    env.reg_read(SIDE_H, R_NPT_H + N_LIVE, live);
    if (live != NUM_TAGS)
      nk_report::error(name, $sformatf("LIVE reads %0d, expected %0d", live, NUM_TAGS));
    queued = tagged_read(plan, 4, 64'h100);
    env.send(SIDE_C, queued);
    env.cycles(100);
    if (queued.forwarded_as != null) nk_report::error(name, "the read did not wait for a tag");

    env.phase = "chassis link drops with a read waiting";
    env.set_link(SIDE_C, 0);
    contained_edge = env.now();
    env.cycles(40);
    env.set_link(SIDE_C, 1);
    env.wait_credits();
    env.leave_containment(SIDE_H, SIDE_C);
    if (!env.driver[SIDE_C].credits_full())
      nk_report::error(
          name, {"C RX credits not all back after the exit: ", env.driver[SIDE_C].credit_text()});

    env.phase = "restarted chassis reads with the same tag";
    fresh = tagged_read(plan, 6, 64'h240);
    host_addr = plan.xlat[SIDE_C][6] + 64'h240;
    env.send(SIDE_C, fresh);
    for (int waited = 0; !fresh.answered && waited < 3 * HOST_LATENCY + 8000; waited++)
      @(posedge env.sys.clk);
    if (!fresh.answered) begin
      env.reg_read(SIDE_H, R_NPT_H + N_LIVE, live);
      nk_report::error(name, $sformatf(
                       "the new read with tag 5 got no answer, %0d tags toward the host live", live
                       ));
      return;
    end
    env.wait_idle();

    if (queued.forwarded_as != null && queued.forwarded_as.tx_time > contained_edge)
      nk_report::error(
          name, $sformatf(
          "the read queued before the link drop left on H TX at %0d", queued.forwarded_as.tx_time));
    if (fresh.answer == null || fresh.answer.status != CPL_SC) begin
      nk_report::error(name, "the new read with tag 5 was not answered");
      return;
    end
    for (int k = 0; k < 4; k++)
      if (fresh.answer.payload.size() != 4 || fresh.answer.payload[k] != env.mem[SIDE_H].read_byte(
              host_addr + k
          )) begin
        nk_report::error(name, "the new read with tag 5 got data that is not its own");
        break;
      end
  endtask
endclass
