// Headroom candidates of one tier, and increments fed back to the interpolation

interface ldn_ip_if;
  import ldn_pkg::*;

  localparam int unsigned HEAD_W = 28;

  typedef logic signed [BKT_CMP_W-1:0] bkt_cmp_t;

  // Without and with the increment of the slot just ahead
  logic signed [ HEAD_W-1:0] head_a;
  logic signed [ HEAD_W-1:0] head_b;
  logic        [COUNT_W-1:0] prev_a;
  logic        [COUNT_W-1:0] prev_b;

  // Bucket compare values, indexed by the label low bit of the slot that gave U. An index
  // that differs from the slot's own label bit is the previous window, offset by limit.
  bkt_cmp_t    [        1:0] bkt_bound;
  bkt_cmp_t    [        1:0] bkt_drain;
  bkt_cmp_t    [        1:0] bkt_cap;

  // Bucket values in the slot's own window
  logic        [  BKT_W-1:0] bkt_restart;
  logic        [  BKT_W-1:0] bkt_full;
  logic        [  BKT_W-1:0] bkt_floor;
  logic                      bkt_cost_fits;

  // Increment bit of the slot just past the commit stage
  logic                      done_inc;

  modport interp(
      output head_a,
      output head_b,
      output prev_a,
      output prev_b,
      output bkt_bound,
      output bkt_drain,
      output bkt_cap,
      output bkt_restart,
      output bkt_full,
      output bkt_floor,
      output bkt_cost_fits,
      input done_inc
  );
  modport commit(
      input head_a,
      input head_b,
      input prev_a,
      input prev_b,
      input bkt_bound,
      input bkt_drain,
      input bkt_cap,
      input bkt_restart,
      input bkt_full,
      input bkt_floor,
      input bkt_cost_fits,
      output done_inc
  );
endinterface
