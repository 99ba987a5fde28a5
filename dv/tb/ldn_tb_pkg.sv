// Loden-RL testbench classes

package ldn_tb_pkg;
  import ldn_regs_pkg::*;
  import ldn_ref_pkg::*;

  `include "ldn_req_driver.svh"
  `include "ldn_axil_driver.svh"
  `include "ldn_host_mem.svh"
  `include "ldn_csr_model.svh"
  `include "ldn_scoreboard.svh"
  `include "ldn_env.svh"

endpackage
