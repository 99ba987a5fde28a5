// Policy divider checker

module ldn_policy_divider_checker
  import ldn_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                done,
    input logic                rate_busy,
    input logic                drain_busy,
    input logic                drain_dividing,
    input logic [WINDOW_W-1:0] drain_divisor,
    input logic [WINDOW_W-1:0] drain_remainder
);

  `include "ldn_checks_off.svh"

  // The command takes every result with the reciprocal's done
  a_rate_ready :
  assert property (@(posedge clk) disable iff (checks_off) done |-> !rate_busy);
  a_drain_ready :
  assert property (@(posedge clk) disable iff (checks_off) done |-> !drain_busy);

  // Divide by a normalized W and keep the partial remainder below it
  a_drain_normalized :
  assert property (@(posedge clk) disable iff (checks_off)
      drain_dividing |-> drain_divisor[WINDOW_W-1]);
  a_drain_remainder :
  assert property (@(posedge clk) disable iff (checks_off)
      drain_dividing |-> drain_remainder < drain_divisor);

  c_drain_done :
  cover property (@(posedge clk) disable iff (checks_off) $fell(drain_busy));

endmodule

bind ldn_policy_divider ldn_policy_divider_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .done           (done),
    .rate_busy      (rate_state != RATE_IDLE),
    .drain_busy     (drain_state != DRAIN_IDLE),
    .drain_dividing (drain_state == DRAIN_PREPARE || drain_state == DRAIN_RUN),
    .drain_divisor  (drain_divisor),
    .drain_remainder(drain_remainder)
);
