// Testbench package of Axial-L2C: the agents (requester driver, monitor, coverage, DRAM model,
// APB driver, sequences), the reference model, the environment and the tests.
package axl_tb_pkg;

  import axl_pkg::*;

  `include "agents.svh"

  // Reference model
  `include "axl_ref_axi.svh"
  `include "axl_ref_map.svh"
  `include "axl_ref_amo.svh"
  `include "axl_ref_excl.svh"
  `include "axl_ref_mem.svh"

  // Environment
  `include "axl_env_cfg.svh"
  `include "axl_sb_op.svh"
  `include "axl_sb_byte_hist.svh"
  `include "axl_scoreboard.svh"
  `include "axl_env.svh"
  `include "axl_conflict_pool.svh"
  `include "axl_txn_gen.svh"

  // Tests (and the DPI-C bridge of the driver test)
  `include "axl_sw_dpi.svh"
  `include "axl_test_base.svh"
  `include "axl_test_smoke.svh"
  `include "axl_test_random.svh"
  `include "axl_test_random_amo.svh"
  `include "axl_test_random_cfg.svh"
  `include "axl_test_wlast_chk.svh"
  `include "axl_test_backpressure.svh"
  `include "axl_test_reset.svh"
  `include "axl_test_rand_init.svh"
  `include "axl_test_errors.svh"
  `include "axl_test_perf_hit_latency.svh"
  `include "axl_test_perf_hit_bw.svh"
  `include "axl_test_perf_miss_bw.svh"
  `include "axl_test_perf_miss_bw_dirty.svh"
  `include "axl_test_perf_miss_bw_steady.svh"
  `include "axl_test_perf_miss_latency.svh"
  `include "axl_test_selftest.svh"
  // Feature tests and their name lookup
  `include "axl_tests_feat.svh"
  // Race and performance tests on the feature-test base (register access)
  `include "axl_test_race_spm.svh"
  `include "axl_test_race_uncorr.svh"
  `include "axl_test_perf_hit_under_miss.svh"
  `include "axl_test_sw_driver.svh"
  `include "axl_test_port_user.svh"
  `include "axl_test_list_feat.svh"
  `include "axl_test_list.svh"

endpackage
