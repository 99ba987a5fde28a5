// Loden-RL testbench classes

package ldn_tb_pkg;
  import ldn_regs_pkg::*;
  import ldn_ref_pkg::*;

  // Edges that rst_n must stay low, and the edge after its rise at which the ports open
  localparam int unsigned RESET_MIN_EDGES = ldn_pkg::RESET_STAGES;
  localparam int unsigned OPEN_EDGE = ldn_pkg::RESET_STAGES;

  // Cycles from acceptance to the decision with the queue empty
  localparam int DECISION_LATENCY = ldn_pkg::DECISION_LATENCY;

  `include "ldn_req_driver.svh"
  `include "ldn_axil_driver.svh"
  `include "ldn_host_mem.svh"
  `include "ldn_csr_model.svh"
  `include "ldn_scoreboard.svh"
  `include "ldn_env.svh"

endpackage
