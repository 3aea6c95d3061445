// One posted write and one read through each direction, and the ID register from both sides

class test_smoke extends nk_test;
  function new(string name, nk_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    nk_window_plan plan = new();
    bit [31:0] values[$];
    bit [31:0] id;
    nk_tlp read;

    bring_up();
    env.phase = "smoke";
    env.reg_read(SIDE_H, R_ID, id);
    if (id != ID_VALUE) nk_report::error(name, $sformatf("H reads ID %08h", id));
    env.reg_read(SIDE_C, R_ID, id);
    if (id != ID_VALUE) nk_report::error(name, $sformatf("C reads ID %08h", id));

    plan.apply(env);
    env.sync(SIDE_H);
    env.sync(SIDE_C);

    // outbound, then inbound
    for (int side = 0; side < 2; side++) begin
      side_e from = side_e'(side);
      bit [15:0] requester = (from == SIDE_H) ? 16'h0020 : 16'h0220;
      nk_fill(values, 16, 32'h5000_0000 + side);
      env.send(from, env.make_write(from, plan.address(from, 0, 64'h1000), values, requester));
      read = env.make_read(from, plan.address(from, 0, 64'h1000), 16, requester);
      env.send(from, read);
      env.wait_idle();
      if (read.answer == null) nk_report::error(name, {"read not answered: ", read.sprint()});
      else if (read.answer.payload.size() != 64)
        nk_report::error(name, {"read answer has the wrong size: ", read.answer.sprint()});
      else
        for (int i = 0; i < 16; i++)
        if ({read.answer.payload[4*i+3], read.answer.payload[4*i+2],
               read.answer.payload[4*i+1], read.answer.payload[4*i]} != values[i])
          nk_report::error(name, $sformatf("read back dword %0d differs", i));
    end
  endtask
endclass
