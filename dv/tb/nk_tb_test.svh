// Base of every top-level test: bring-up, common programming and the closing checks

class nk_test;
  string name;
  nk_env env;
  bit check_errors_at_end = 1;

  function new(string name, nk_env env);
    this.name = name;
    this.env  = env;
  endfunction

  // Reset, wait for the RX credits, and program what most tests need: MSI-X on both sides,
  // the tracker ring and a timeout long enough never to fire in ordinary traffic.
  // +DEBUG_ERRORS=<cycles>: print the bridge's error log that many cycles after bring-up
  task debug_errors();
    int unsigned delay;
    if (!$value$plusargs("DEBUG_ERRORS=%d", delay)) return;
    fork
      begin
        env.cycles(delay);
        env.print_errors("error log");
      end
    join_none
  endtask

  task bring_up(bit with_tracker = 1);
    env.phase = "bring-up";
    env.reset();
    env.wait_credits();
    env.program_msix(SIDE_H);
    env.program_msix(SIDE_C);
    if (env.tracker_en && with_tracker) env.program_tracker();
    env.sync(SIDE_H);
    env.sync(SIDE_C);
    debug_errors();
  endtask

  // A window on side s: host-facing or chassis-facing address space to the peer's.
  task open_window(side_e side, int window, bit [63:0] base, bit [63:0] size, bit [63:0] xlat,
                   bit tracked = 0);
    bit [31:0] ctrl = CTRL_ENABLE | (tracked ? CTRL_TRACKED : 0);
    env.program_window(side, window, base, size, xlat, ctrl);
  endtask

  virtual task run();
    nk_report::error(name, "test has no body");
  endtask

  task finish();
    env.phase = "final checks";
    env.wait_idle();
    env.sb.resolve_vanished();
    if (check_errors_at_end) env.check_error_registers();
    env.wait_idle();
    env.final_checks();
  endtask
endclass

// Dword values of a payload
function automatic void nk_fill(ref bit [31:0] values[$], input int unsigned dwords,
                                input bit [31:0] seed);
  values.delete();
  for (int i = 0; i < dwords; i++) values.push_back(seed ^ (32'h9E37_79B9 * (i + 1)));
endfunction
