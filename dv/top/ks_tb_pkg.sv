// =============================================================================
// ks_tb_pkg.sv
// Agents, scoreboard, environment and tests
// =============================================================================
package ks_tb_pkg;

  import ks_pkg::*;
  import ks_tb_model_pkg::*;

  typedef class ks_tb_corner_tests;
  typedef class ks_tb_loop_tests;
  typedef class ks_tb_idle_tests;
  typedef class ks_tb_estimate_tests;
  typedef class ks_tb_fault_tests;
  typedef class ks_tb_header_tests;
  typedef class ks_tb_sync_tests;
  typedef class ks_tb_window_tests;
  typedef class ks_tb_stream_tests;
  typedef class ks_tb_prefix_tests;
  typedef class ks_tb_prefix_case_tests;
  typedef class ks_tb_burst_tests;

  `include "ks_tb_regs.svh"
  `include "ks_tb_agents.svh"
  `include "ks_tb_scoreboard.svh"
  `include "ks_tb_env.svh"
  `include "ks_tb_tests.svh"
  `include "ks_tb_tests_corner.svh"
  `include "ks_tb_tests_loops.svh"
  `include "ks_tb_tests_idle.svh"
  `include "ks_tb_tests_estimate.svh"
  `include "ks_tb_tests_faults.svh"
  `include "ks_tb_tests_header.svh"
  `include "ks_tb_tests_sync.svh"
  `include "ks_tb_tests_window.svh"
  `include "ks_tb_tests_stream.svh"
  `include "ks_tb_tests_prefix.svh"
  `include "ks_tb_tests_prefix_cases.svh"
  `include "ks_tb_tests_burst.svh"

endpackage
