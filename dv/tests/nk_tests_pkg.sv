// Top-level tests, chosen by name
package nk_tests_pkg;
  import nk_pkg::*;
  import nk_tb_pkg::*;

  `include "nk_test_lib.svh"
  `include "test_smoke.svh"
  `include "test_latency.svh"

  function automatic nk_test create(string name, nk_env env);
    case (name)
      "smoke": begin
        test_smoke test = new(name, env);
        return test;
      end
      "latency": begin
        test_latency test = new(name, env);
        return test;
      end
      default: return null;
    endcase
  endfunction
endpackage
