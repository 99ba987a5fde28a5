// Retry unit widths

package ldn_retry_pkg;
  import ldn_pkg::*;

  // A tier's wait reaches a full set's coarse expiry, dc x 2^20 with dc up to 2^25
  localparam int unsigned WAIT_W = EXPIRY_W + EXPIRY_SHIFT;

  // Reciprocal Y with 34 fraction bits, and the leading zeros of a divisor
  localparam int unsigned RECIPROCAL_W = 35;
  localparam int unsigned ZEROS_W = $clog2(COUNT_W);

endpackage
