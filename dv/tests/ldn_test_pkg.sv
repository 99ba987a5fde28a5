// Loden-RL test programs

package ldn_test_pkg;
  import ldn_regs_pkg::*;
  import ldn_ref_pkg::*;
  import ldn_tb_pkg::*;

  `include "ldn_test_base.svh"
  `include "ldn_test_directed.svh"
  `include "ldn_test_system.svh"
  `include "ldn_test_bursts.svh"
  `include "ldn_test_cover.svh"
  `include "ldn_test_corners.svh"
  `include "ldn_test_bucket.svh"
  `include "ldn_test_bucket_system.svh"
  `include "ldn_test_bucket_regs.svh"
  `include "ldn_test_bucket_stress.svh"
  `include "ldn_test_bucket_exact.svh"
  `include "ldn_test_retry.svh"
  `include "ldn_test_retry_corners.svh"
  `include "ldn_test_gate.svh"
  `include "ldn_test_scrub_gate.svh"
  `include "ldn_test_tcam.svh"
  `include "ldn_test_idle_tdata.svh"
  `include "ldn_test_reset_phase.svh"
  `include "ldn_test_expired_scrub.svh"
  `include "ldn_test_traffic.svh"

endpackage
