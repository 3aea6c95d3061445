// Read throughput: 512-byte reads from the host, a completer latency of 800 cycles and one
// 512-byte completion per read, measured as read data per cycle at the host TX port

class test_read_bw extends nk_test;
  localparam real TARGET = 53.2;
  localparam int unsigned LATENCY = 800;
  localparam int unsigned READS = 1200;

  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    nk_window_plan plan = new();
    longint start_cycle;
    longint start_bytes;
    longint end_cycle;
    longint end_bytes;
    real rate;
    int unsigned sent;
    nk_backpressure(env, SIDE_H, 0, 1);
    nk_backpressure(env, SIDE_C, 0, 1);
    for (int side = 0; side < 2; side++) begin
      env.cfg[side].max_payload  = 2;
      env.cfg[side].max_read_req = 2;
    end
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    env.completer[SIDE_C].latency_min = LATENCY;
    env.completer[SIDE_C].latency_max = LATENCY;
    env.completer[SIDE_C].split = 0;
    env.completer[SIDE_C].max_payload = 512;

    env.phase = "512-byte reads";
    fork
      while (sent < READS) begin
        bit [15:0] requester = 16'h00D0 + 16'(sent % 8);
        if (env.has_tag(requester) && env.driver[SIDE_H].pending() < 16) begin
          env.send(SIDE_H, env.make_read(
                   SIDE_H, plan.address(SIDE_H, 2, 64'(sent % 2048) * 64'h200), 128, requester));
          sent++;
        end else @(posedge env.sys.clk);
      end
      begin
        // measure once the first completions flow, over the middle of the run
        while (env.sb.cpl_payload_bytes[SIDE_H] < 512 * 64) @(posedge env.sys.clk);
        start_cycle = env.now();
        start_bytes = env.sb.cpl_payload_bytes[SIDE_H];
        while (env.sb.cpl_payload_bytes[SIDE_H] < 512 * (READS - 64)) @(posedge env.sys.clk);
        end_cycle = env.now();
        end_bytes = env.sb.cpl_payload_bytes[SIDE_H];
      end
    join
    env.wait_idle();
    rate = real'(end_bytes - start_bytes) / real'(end_cycle - start_cycle);
    $display("TARGET read_bw %0.1f %0.1f %s", rate, TARGET, (rate >= TARGET) ? "PASS" : "MISS");
    if (rate < TARGET)
      nk_report::error(name, $sformatf("read data %0.1f bytes per cycle, below %0.1f", rate, TARGET
                       ));
  endtask
endclass
