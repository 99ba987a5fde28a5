// Headroom candidates of one tier, and increments fed back to the interpolation

interface ldn_ip_if;
  import ldn_pkg::*;

  localparam int unsigned HEAD_W = 28;

  // Without and with the increment of the slot just ahead
  logic signed [ HEAD_W-1:0] head_a;
  logic signed [ HEAD_W-1:0] head_b;
  logic        [COUNT_W-1:0] prev_a;
  logic        [COUNT_W-1:0] prev_b;

  // Increment bit of the slot just past the commit stage
  logic                      done_inc;

  modport interp(output head_a, output head_b, output prev_a, output prev_b, input done_inc);
  modport commit(input head_a, input head_b, input prev_a, input prev_b, output done_inc);
endinterface
