// Classes of the top-level testbench
package sf_tb_pkg;
  import sf_pkg::*;
  import sf_phy_pkg::*;

  `include "sf_tb_report.svh"
  `include "sf_tb_regs.svh"
  `include "sf_ref_code.svh"
  `include "sf_ref_map.svh"
  `include "sf_ref_ras.svh"
  `include "sf_axi_txn.svh"
  `include "sf_replay_check.svh"
  `include "sf_refresh_watch.svh"
  `include "sf_scoreboard.svh"
  `include "sf_bus_account.svh"
  `include "sf_read_account.svh"
  `include "sf_axi_agent.svh"
  `include "sf_apb_driver.svh"
  `include "sf_firmware.svh"
  `include "sf_tb_env.svh"
  `include "sf_test_base.svh"
  `include "sf_tests_alert.svh"
  `include "sf_tests_ras.svh"
  `include "sf_tests_rebuild.svh"
  `include "sf_tests_retire.svh"
  `include "sf_tests_batch.svh"
  `include "sf_param_set.svh"
  `include "sf_tests_param.svh"
  `include "sf_tests_scrub.svh"
  `include "sf_tests_host.svh"
  `include "sf_tests_closure.svh"
  `include "sf_tests_writeback.svh"
  `include "sf_tests.svh"
endpackage
