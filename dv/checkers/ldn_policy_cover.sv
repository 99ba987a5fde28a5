// Policy window cover points

module ldn_policy_cover (
    input logic clk,
    input logic rst_n,
    input logic restart
);

  `include "ldn_checks_off.svh"

  // Window restarts
  c_restart :
  cover property (@(posedge clk) disable iff (checks_off) restart);

endmodule

bind ldn_policy_advance ldn_policy_cover u_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .restart(restart)
);
