// Checker reset qualifier

// The including checker must have ports named clk and rst_n.

// Check from the first reset held low on three edges in a row, by the reset as sampled at
// the edge. The unit's reset comes through two pipeline registers of the top level, which
// start unknown and can show a short low pulse before rst_n reaches them, and a disable
// condition reads the value after the edge.
logic [1:0] reset_low = '0;
logic reset_seen = 1'b0;

always @(posedge clk) begin
  reset_low  <= {reset_low[0], rst_n === 1'b0};
  reset_seen <= reset_seen || (&reset_low && rst_n === 1'b0);
end

// verilog_format: off
let checks_off = !reset_seen || !$sampled(rst_n);
// verilog_format: on

// Fail a run in which the checks never started
final begin
  if (!reset_seen) $error("no reset of three edges seen, so no check ran");
end
