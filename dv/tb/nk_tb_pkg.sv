// Classes of the top-level testbench
package nk_tb_pkg;
  import nk_pkg::*;

  typedef class nk_scoreboard;

  `include "nk_tb_report.svh"
  `include "nk_tb_regmap.svh"
  `include "nk_tb_tlp.svh"
  `include "nk_tb_mem.svh"
  `include "nk_tb_expect.svh"
  `include "nk_tb_coverage.svh"
  `include "nk_tb_rx_driver.svh"
  `include "nk_tb_tx_monitor.svh"
  `include "nk_tb_completer.svh"
  `include "nk_tb_tag_ledger.svh"
  `include "nk_tb_bin_map.svh"
  `include "nk_tb_trk_model.svh"
  `include "nk_pick_ref.svh"
  `include "nk_tb_model.svh"
  `include "nk_tb_scoreboard.svh"
  `include "nk_tb_env.svh"
  `include "nk_tb_test.svh"
endpackage
