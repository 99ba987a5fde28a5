// Policy window cover points

module ldn_policy_cover (
    input logic clk,
    input logic rst_n,
    input logic restart
);

  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) restart);

endmodule

bind ldn_policy_advance ldn_policy_cover u_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .restart(restart)
);
