// Credit counter checker

module ldn_credit_checker #(
    parameter int unsigned CREDITS = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         take,
    input logic                         give,
    input logic [$clog2(CREDITS+1)-1:0] available,
    input logic                         has_credit
);

  `include "ldn_checks_off.svh"

  localparam int unsigned AVAIL_W = $clog2(CREDITS + 1);
  localparam logic [AVAIL_W-1:0] FULL = AVAIL_W'(CREDITS);

  logic [AVAIL_W-1:0] available_prev;

  // Keep last cycle's count
  always @(posedge clk) begin
    available_prev <= available;
  end

  // Pulse rules
  a_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown({take, give}));
  a_take_needs_credit :
  assert property (@(posedge clk) disable iff (checks_off) take |-> has_credit);
  a_give_needs_taken :
  assert property (@(posedge clk) disable iff (checks_off) give && !take |-> available < FULL);

  // Count bounds and updates
  a_bound :
  assert property (@(posedge clk) disable iff (checks_off) available <= FULL);
  a_has_credit :
  assert property (@(posedge clk) disable iff (checks_off) has_credit == (available != '0));
  a_reset_full :
  assert property (@(posedge clk) !rst_n |=> available == FULL);
  a_take :
  assert property (@(posedge clk) disable iff (checks_off)
      take && !give |=> available == available_prev - 1'b1);
  a_give :
  assert property (@(posedge clk) disable iff (checks_off)
      give && !take |=> available == available_prev + 1'b1);
  a_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      take == give |=> available == available_prev);

  c_empty :
  cover property (@(posedge clk) disable iff (checks_off) !has_credit);
  c_take_give :
  cover property (@(posedge clk) disable iff (checks_off) take && give);

endmodule

bind ldn_credit ldn_credit_checker #(
    .CREDITS(CREDITS)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .take      (take),
    .give      (give),
    .available (available),
    .has_credit(has_credit)
);
