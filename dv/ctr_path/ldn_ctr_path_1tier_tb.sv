// Counter path unit test, one tier

module ldn_ctr_path_1tier_tb;
  ldn_ctr_path_tb #(.NUM_TIERS(1)) u_tb ();
endmodule
