// Register file test, one tier without events or statistics

module ldn_csr_reduced_tb;

  ldn_csr_tb #(
      .NUM_TIERS  (1),
      .CTR_ENTRIES(8192),
      .HAS_EVENT  (1'b0),
      .HAS_STATS  (1'b0)
  ) u_test ();

endmodule
