// Counter path unit test on the real counter banks

module ldn_ctr_path_bank_tb;
  ldn_ctr_path_tb #(.REAL_BANK(1'b1)) u_tb ();
endmodule
