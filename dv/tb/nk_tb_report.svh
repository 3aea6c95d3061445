// Pass and fail bookkeeping shared by every testbench class

class nk_report;
  static int unsigned errors;
  static string first_reason = "";
  static int unsigned max_printed = 40;
  static bit verbose;
  // what the test is doing, printed with every error
  static string phase = "";

  static function void error(string where, string message);
    errors++;
    if (first_reason == "") first_reason = {where, ": ", message};
    if (errors <= max_printed) $error("%s: %s [%s]", where, message, phase);
    else if (errors == max_printed + 1) $display("further errors are counted, not printed");
  endfunction

  static function void info(string where, string message);
    $display("[%0t] %s: %s", $time, where, message);
  endfunction

  static function void debug(string where, string message);
    if (verbose) $display("[%0t] %s: %s", $time, where, message);
  endfunction

  static function void finish();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_reason, errors);
  endfunction

  // Print the closing line, then stop at once, because a hung test would never reach it.
  static function void fatal(string where, string message);
    errors++;
    if (first_reason == "") first_reason = {where, ": ", message};
    $display("TEST FAILED: %s", first_reason);
    $fatal(1, "%s: %s", where, message);
  endfunction
endclass
