// Checker reset qualifier

// The including checker must have ports named clk and rst_n.

// Check from the first reset on, by the reset as sampled at the edge. The unit's reset is a
// register in the top level, and a disable condition reads the value after the edge.
logic reset_seen = 1'b0;

always @(posedge clk) begin
  reset_seen <= reset_seen || (rst_n === 1'b0);
end

// verilog_format: off
let checks_off = !reset_seen || !$sampled(rst_n);
// verilog_format: on
