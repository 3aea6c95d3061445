// Data writes followed by a doorbell ring or a scratchpad write from one side, with the
// other side polling that register: whoever sees the new value must already have the data

class test_doorbell_order extends nk_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  task round(nk_window_plan plan, side_e writer, int iteration, bit use_doorbell);
    side_e poller = other_side(writer);
    bit [15:0] requester = (writer == SIDE_C) ? 16'h0240 : 16'h0040;
    nk_tlp data[$];
    bit [31:0] values[$];
    bit [15:0] poll_offset;
    bit [31:0] poll_mask;
    bit [31:0] poll_value;
    int unsigned polls;

    // data first, of random sizes, into one window
    for (int i = 0; i < $urandom_range(4, 24); i++) begin
      nk_tlp write;
      nk_fill(values, $urandom_range(1, 64), 32'(iteration * 256 + i));
      write = env.make_write(writer, plan.address(writer, 4, 64'(i) * 64'h1000), values, requester);
      data.push_back(write);
      env.send(writer, write);
    end
    if (use_doorbell) begin
      env.reg_write(writer, R_DB_RING, 32'h1 << (iteration % 32));
      poll_offset = R_DB_STATUS;
      poll_mask   = 32'h1 << (iteration % 32);
      poll_value  = poll_mask;
    end else begin
      env.reg_write(writer, R_SPAD_OWN + 16'(4 * (iteration % 8)), 32'(iteration + 1));
      poll_offset = R_SPAD_PEER + 16'(4 * (iteration % 8));
      poll_mask   = '1;
      poll_value  = 32'(iteration + 1);
    end

    // poll from the other side until the new value shows
    forever begin
      nk_tlp read = env.make_read(
          poller, env.cfg[poller].reg_bar_base + poll_offset, 1, env.sw_rid(poller)
      );
      bit [31:0] value;
      env.send(poller, read);
      while (!read.answered) @(posedge env.sys.clk);
      value = {
        read.answer.payload[3],
        read.answer.payload[2],
        read.answer.payload[1],
        read.answer.payload[0]
      };
      polls++;
      if ((value & poll_mask) == poll_value) begin
        foreach (data[i])
        if (data[i].forwarded_as == null || data[i].forwarded_as.tx_time >= read.answer.tx_time)
          nk_report::error(name, $sformatf(
                           "%s saw the %s before data write %s",
                           side_name(
                               poller
                           ),
                           use_doorbell ? "doorbell" : "scratchpad",
                           data[i].sprint()
                           ));
        break;
      end
      if (polls > 2000) begin
        nk_report::error(name, "the new value never showed");
        break;
      end
    end
    if (use_doorbell) env.reg_write(poller, R_DB_STATUS, poll_mask);
    env.wait_idle(10);
  endtask

  virtual task run();
    nk_window_plan plan = new();
    nk_backpressure(env, SIDE_H, 80);
    nk_backpressure(env, SIDE_C, 80);
    bring_up();
    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    env.phase = "data then doorbell";
    for (int i = 0; i < 40; i++) round(plan, side_e'(i % 2), i, (i / 2) % 2);
  endtask
endclass
