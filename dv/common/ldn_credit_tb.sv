// Credit counter unit test

module ldn_credit_tb;
  timeunit 1ns; timeprecision 1ps;
  import ldn_tb_check_pkg::*;

  localparam int unsigned NUM_DUTS = 3;
  localparam int unsigned CREDIT_COUNTS[NUM_DUTS] = '{1, 3, 8};
  localparam int unsigned CYCLES = 4000;
  localparam int unsigned RESET_CYCLE = 2500;

  logic clk = 1'b0;
  logic [NUM_DUTS-1:0] done = '0;

  always #1 clk = ~clk;

  for (genvar d = 0; d < NUM_DUTS; d++) begin : g_dut
    localparam int unsigned CREDITS = CREDIT_COUNTS[d];
    localparam int unsigned AVAIL_W = $clog2(CREDITS + 1);

    logic               rst_n;
    logic               take;
    logic               give;
    logic [AVAIL_W-1:0] available;
    logic               has_credit;

    ldn_credit #(
        .CREDITS(CREDITS)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .take      (take),
        .give      (give),
        .available (available),
        .has_credit(has_credit)
    );

    initial begin
      int unsigned expected;
      int unsigned take_percent;
      int unsigned give_percent;

      rst_n = 1'b0;
      take  = 1'b0;
      give  = 1'b0;
      repeat (3) @(negedge clk);
      expected = CREDITS;

      for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
        // Change the traffic mix every 200 cycles
        if (cycle % 200 == 0) begin
          take_percent = $urandom_range(10, 95);
          give_percent = $urandom_range(10, 95);
        end

        // Use up credits before the reset
        if (cycle == RESET_CYCLE - 50) begin
          take_percent = 90;
          give_percent = 10;
        end

        // Reset in mid-traffic, with pulses still driven
        if (cycle == RESET_CYCLE) begin
          $display("credit %0d: reset with %0d available", CREDITS, expected);
          rst_n = 1'b0;
          take  = 1'($urandom);
          give  = 1'($urandom);
          @(negedge clk);
          @(negedge clk);
          expected = CREDITS;
        end
        rst_n = 1'b1;

        // Check outputs against the model
        check(available == AVAIL_W'(expected), $sformatf(
              "credit %0d: available %0d, expected %0d", CREDITS, available, expected));
        check(has_credit == (expected != 0), $sformatf("credit %0d: has_credit", CREDITS));

        // Drive the next cycle, first cycle after reset included
        take = (expected != 0) && ($urandom_range(99) < take_percent);
        give = (take || expected != CREDITS) && ($urandom_range(99) < give_percent);
        expected = expected - int'(take) + int'(give);
        @(negedge clk);
        if (cycle % 1000 == 999) begin
          $display("credit %0d: %0d cycles", CREDITS, cycle + 1);
        end
      end

      take = 1'b0;
      give = 1'b0;
      done[d] = 1'b1;
    end
  end

  // Wait for every instance
  initial begin
    wait (&done);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "timeout");
  end

endmodule
