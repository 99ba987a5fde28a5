// Stand-in for the retry lane in the retry unit's pass-through proof: the same ports, with
// outputs left undriven, which the proof's script makes free at every step

module ldn_retry_lane
  import ldn_pkg::*;
  import ldn_retry_pkg::*;
#(
    parameter int unsigned LATENCY = 14
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        valid,
    input  rt_lane_t                    lane,
    input  logic     [EXPIRY_SHIFT-1:0] ts_fine,
    output logic     [      WAIT_W-1:0] wait_ns,
    output logic                        no_time
);
endmodule
