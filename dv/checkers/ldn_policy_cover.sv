// Policy window cover points

module ldn_policy_cover (
    input logic clk,
    input logic rst_n,
    input logic restart
);

  // Check from the first reset on, by the reset as sampled at the edge. The unit's reset is a
  // register in the top level, and a disable condition reads the value after the edge.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= reset_seen || (rst_n === 1'b0);
  end

  // verilog_format: off
  let checks_off = !reset_seen || !$sampled(rst_n);
  // verilog_format: on c_restart :
  cover property (@(posedge clk) disable iff (checks_off) restart);

endmodule

bind ldn_policy_advance ldn_policy_cover u_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .restart(restart)
);
